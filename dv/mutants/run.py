#!/usr/bin/env python3
"""Plants each mutant of table.tsv in a copy of the repository and runs its test."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.txt"
PROOFS = ROOT / "dv/mutants/proofs.txt"
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)(.*)$")
MAX_WAIVERS = 2
MAX_JOBS = 8

# Files of a unit beyond rtl/<unit>.sv and rtl/<unit>_*.sv, as in draw.sh
UNIT_FILES = {
    "fl_fabric_ingress": "fl_ingress_*.sv",
    "fl_tracker": "fl_trk_*.sv",
    "fl_home_if": "fl_home_*.sv",
    "fl_line_buffer": "fl_lb_*.sv",
    "fl_fp_datapath": "fl_fp_*.sv",
    "fl_acc_manager": "fl_acc_*.sv",
}


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 8:
            sys.exit(f"bad row in {TABLE.name}: {line}")
        keys = ("id", "unit", "file", "line", "class", "old", "new", "test")
        rows.append(dict(zip(keys, fields)))
    return rows


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            mutant, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"waiver {mutant} has no reason")
            waivers[mutant] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def read_proofs():
    """Survivors to prove equivalent, as prove.sh options and arguments after the row id."""
    proofs = {}
    for row in read_list(PROOFS):
        options = [item for item in row[1:] if item.startswith("-")]
        rest = row[1 + len(options):]
        if not rest:
            sys.exit(f"proof {row[0]} names no module")
        proofs[row[0]] = (options, rest)
    return proofs


def read_list(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def top_variant(test, file=""):
    """Variant whose top runs a top-level test, the smaller I top where it serves."""
    rows = [row for path in sorted((ROOT / "dv/tests").glob("*_tests.txt"))
            for row in read_list(path) if row[0] == test]
    if not rows:
        sys.exit(f"test {test} is in no test list")
    in_f = any("F" in row[2] for row in rows)
    in_i = any("I" in row[2] for row in rows)
    # FP and accumulate files only elaborate in F, so a fault there would not be in the I top
    fp_file = file.startswith(("rtl/fl_fp_", "rtl/fl_acc_"))
    if in_i and not (in_f and fp_file):
        return "i"
    return "f"


def test_plan(test, file=""):
    """Binary in a build folder and run arguments of a test column, for a mutant of file."""
    if test.startswith("unit."):
        unit = test[len("unit."):]
        binary = f"unit_{unit}/Vfl_{unit}_tb"
        seeds = [row[0] for row in read_list(ROOT / f"dv/unit/{unit}/seeds.txt")] or ["1"]
        runs = [[f"+seed={seed}"] for seed in seeds]
        # Units with a vector generator read the vectors the Makefile writes for each seed
        if (ROOT / f"dv/unit/{unit}/gen_vectors.py").exists():
            for run, seed in zip(runs, seeds):
                run.append(f"+vectors={{build}}/unit_{unit}/vectors_s{seed}.txt")
        return binary, runs
    variant = top_variant(test, file)
    rows = [row for path in sorted((ROOT / "dv/tests").glob("*_tests.txt"))
            for row in read_list(path) if row[0] == test]
    runs = [[f"+test={test}", f"+seed={row[1]}"] + row[3:] for row in rows
            if variant.upper() in row[2]]
    return f"top_{variant}/Vfl_tb", runs


def unit_files(copy, unit):
    rtl = copy / "rtl"
    files = {rtl / f"{unit}.sv", *rtl.glob(f"{unit}_*.sv")}
    if unit in UNIT_FILES:
        files.update(rtl.glob(UNIT_FILES[unit]))
    return sorted(path for path in files if path.exists())


def plant(row, copy):
    """Replaces the old text by the new one, or says why it cannot."""
    # Spacing is compared loosely so that a reformatted line still counts
    old = " ".join(row["old"].split())
    path = copy / row["file"]
    number = int(row["line"])
    if path.exists():
        lines = path.read_text().split("\n")
        if 0 < number <= len(lines) and " ".join(lines[number - 1].split()) == old:
            return put(path, lines, number, row["new"], "")

    # A line that only moved, within its file or to another file of its unit
    # after a split, is still the same fault as long as its text is unique
    matches = [(candidate, lines, number + 1)
               for candidate in unit_files(copy, row["unit"])
               for lines in [candidate.read_text().split("\n")]
               for number, text in enumerate(lines) if " ".join(text.split()) == old]
    if len(matches) != 1:
        return "line gone"
    path, lines, number = matches[0]
    return put(path, lines, number, row["new"], f"moved to {path.relative_to(copy)}:{number}")


def put(path, lines, number, new, where):
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
    path.write_text("\n".join(lines))
    return where or None


def make_copy(name, args):
    copy = args.work / name
    if copy.exists():
        shutil.rmtree(copy)
    skip = shutil.ignore_patterns("build", ".git")
    shutil.copytree(ROOT, copy, symlinks=True,
                    ignore=lambda folder, names: skip(folder, names) if folder == str(ROOT) else [])
    (copy / "build").mkdir()
    return copy


def vectors(runs, build):
    return [arg.split("=", 1)[1].format(build=build) for run in runs for arg in run
            if arg.startswith("+vectors=")]


def build(copy, binary, args, runs):
    """Returns None when the binary and its vector files are built, otherwise the reason."""
    command = ["make", "-C", str(copy), "BUILD=build", f"JOBS={args.make_jobs}",
               f"build/{binary}"] + vectors(runs, "build")
    try:
        proc = subprocess.run(command, capture_output=True, text=True, timeout=args.build_timeout,
                              env=args.env)
    except subprocess.TimeoutExpired:
        return f"build ran past {args.build_timeout} s"
    (copy / "build.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode != 0:
        return f"see {copy}/build.log"
    return None


def run_test(folder, build, test, binary, runs, args):
    """Runs every seed of a test in folder, stopping at the first failure."""
    timed_out = unparsed = None
    for number, extra in enumerate(runs):
        label = " ".join(extra).format(build="build")
        command = [str(build / binary), "+verilator+rand+reset+2", "+verilator+seed+1",
                   "+verilator+coverage+file+/dev/null"] + [arg.format(build=build) for arg in extra]
        try:
            proc = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                  timeout=args.timeout)
        except subprocess.TimeoutExpired:
            timed_out = timed_out or label
            continue
        output = proc.stdout + proc.stderr
        (folder / f"{test}.run{number}.log").write_text(output)
        results = [RESULT.match(line.strip()) for line in output.splitlines()]
        results = [match for match in results if match]
        failures = [f"{m.group(1)}{m.group(3)}" for m in results if m.group(2) == "FAIL"]
        if failures:
            return "killed", f"{label}: {failures[0]}"
        if proc.returncode != 0:
            return "killed", f"{label}: exit code {proc.returncode}"
        if not results:
            unparsed = unparsed or label

    if timed_out:
        return "time-out", f"{timed_out} ran past {args.timeout} s"
    if unparsed:
        return "unparsed", f"{unparsed} printed no TEST line"
    return "survived", f"{len(runs)} runs passed"


def run_baseline(test, binary, runs, args):
    """Runs a test on the unchanged binary that make bins built."""
    if not (args.build_root / binary).exists():
        return "no-build", f"{args.build_root / binary} missing"
    begin = time.monotonic()
    verdict, detail = run_test(args.work / "baseline", args.build_root, test, binary, runs, args)
    return verdict, f"{detail} in {time.monotonic() - begin:.0f} s"


def run_mutant(row, args):
    copy = make_copy(row["id"], args)
    problem = plant(row, copy)
    if problem == "line gone":
        return "line gone", "old text not found in the unit's files"
    note = f"{problem}, " if problem else ""
    binary, runs = test_plan(row["test"], row["file"])

    # No RTL line changes the vectors or the FP reference, so the copy takes
    # those of the main build. copy2 keeps their times, so make takes them as
    # up to date.
    names = [path.removeprefix("build/") for path in vectors(runs, "build")]
    if names:
        names.append("fpref/libfl_fp_ref.so")
    for name in names:
        (copy / "build" / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(args.build_root / name, copy / "build" / name)

    problem = build(copy, binary, args, runs)
    if problem:
        return "no-build", note + problem
    verdict, detail = run_test(copy, copy / "build", row["test"], binary, runs, args)
    if verdict == "survived" and row["id"] in args.proofs:
        verdict, detail = prove(row, args)
    return verdict, note + detail


def stop_leftovers(folder):
    """Kills the processes still working in a proof folder after a time-out."""
    # eqy starts its solvers in sessions of their own, and when it is
    # terminated in the middle of its own output it can die without stopping
    # them, so they are found by their working folder
    folder = str(folder.resolve())
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            cwd = os.readlink(entry / "cwd")
        except OSError:
            continue
        if cwd == folder or cwd.startswith(folder + "/"):
            try:
                os.kill(int(entry.name), signal.SIGKILL)
            except OSError:
                pass


def prove(row, args):
    """Runs the equivalence proof of a surviving row on the current text."""
    options, rest = args.proofs[row["id"]]
    command = [str(ROOT / "dv/mutants/prove.sh")] + options + [row["id"]] + rest
    env = dict(args.env, BUILD=str(args.work.parent))
    log = args.work / f"{row['id']}.proof.log"
    proc = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, env=env, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=args.proof_timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            proc.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.communicate()
        stop_leftovers(args.work.parent / "proofs" / row["id"])
        return "survived", f"proof ran past {args.proof_timeout} s"
    log.write_text(output)
    if proc.returncode != 0:
        return "survived", f"not proved equivalent, see {log}"
    return "equivalent", f"eqy proves it equal to the design in {rest[0]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", default="", help="only this unit's rows")
    parser.add_argument("--id", action="append", default=[], help="only these rows")
    parser.add_argument("--jobs", type=int, default=min(os.cpu_count() or 1, MAX_JOBS),
                        help="mutants built at once")
    parser.add_argument("--make-jobs", type=int, default=2, help="threads per build")
    parser.add_argument("--timeout", type=int, default=300, help="wall clock per run, s")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--proof-timeout", type=int, default=1200)
    parser.add_argument("--keep", action="store_true", help="keep the builds of killed mutants")
    # make passes BUILD=... from its command line through the environment
    parser.add_argument("--build", type=pathlib.Path, default=os.environ.get("BUILD", "build"),
                        help="build folder, the copies go in its mutants folder")
    args = parser.parse_args()
    args.build_root = (ROOT / args.build).resolve()
    args.work = args.build_root / "mutants"
    # A mutant changes one line, so ccache serves most of each C++ build from
    # the cache that the main build filled, the Verilator runtime included
    args.env = {name: value for name, value in os.environ.items()
                if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    if shutil.which("ccache"):
        args.env.setdefault("OBJCACHE", "ccache")
        args.env.setdefault("CCACHE_DIR", str((ROOT / args.build / "ccache").resolve()))
    else:
        print("note: ccache is missing, so every mutant compiles its whole testbench", flush=True)
    if args.jobs > MAX_JOBS:
        print(f"note: {args.jobs} jobs asked, running {MAX_JOBS} at once", flush=True)
        args.jobs = MAX_JOBS
    start = time.monotonic()

    rows = read_table()
    waivers = read_waivers()
    args.proofs = read_proofs()
    both = sorted(set(waivers) & set(args.proofs))
    if both:
        sys.exit(f"{', '.join(both)} both waived and proved")
    if args.unit:
        unit = "fl_" + args.unit.removeprefix("fl_")
        rows = [row for row in rows if row["unit"] == unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        sys.exit("no mutant selected")
    (args.work / "baseline").mkdir(parents=True, exist_ok=True)

    # Every test must pass on the unchanged design, or its kills mean nothing.
    # The rows of top-level tests go first because they take longest.
    plans = {}
    for row in rows:
        row["binary"], runs = test_plan(row["test"], row["file"])
        plans[row["test"], row["binary"]] = runs
    rows.sort(key=lambda row: not row["binary"].startswith("top_"))
    baseline = {}
    passed = failed = waived = equivalent = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        checks = {pool.submit(run_baseline, *key, runs, args): key for key, runs in plans.items()}
        futures = {pool.submit(run_mutant, row, args): row for row in rows}
        for future in concurrent.futures.as_completed(checks):
            test, binary = checks[future]
            verdict, detail = future.result()
            good = baseline[test, binary] = verdict == "survived"
            result = f"passes ({detail})" if good else f"does not pass ({verdict}, {detail})"
            print(f"baseline  {test} on {binary} {result}", flush=True)
        for future, row in list(futures.items()):
            if not baseline[row["test"], row["binary"]]:
                future.cancel()
                del futures[future]
                failed += 1
                print(f"{'untested':9} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                      f"{row['test']} fails without the mutant", flush=True)
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, detail = future.result()
            if verdict == "killed":
                passed += 1
                if not args.keep:
                    shutil.rmtree(args.work / row["id"] / "build", ignore_errors=True)
            elif verdict == "equivalent":
                equivalent += 1
            elif verdict == "survived" and row["id"] in waivers:
                waived += 1
                verdict = "waived"
                detail += f" (waived: {waivers[row['id']]})"
            else:
                failed += 1
            place = f"{row['file']}:{row['line']}"
            print(f"{verdict:9} {row['id']} {row['unit']} {place} {row['test']} {detail}",
                  flush=True)

    print(f"waived: {waived}, proved equivalent: {equivalent}")
    print(f"{passed} passed, {failed} failed in {(time.monotonic() - start) / 60:.1f} min")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
