#!/usr/bin/env python3
"""Runs the unit and top-level simulations and prints one summary line."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
RESULT = re.compile(r"^TEST (\S+) (PASS|FAIL)(.*)$")
TARGET = re.compile(r"^TARGET (\S+) (\S+) (\S+) (PASS|FAIL|INFO)")
TIMEOUT_S = 900


def read_list(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def known_failures():
    known = {}
    path = ROOT / "dv/tests/known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def jobs(build):
    runs = []
    for unit in sorted((ROOT / "dv/unit").iterdir()):
        if not (unit / "files.f").exists():
            continue
        binary = build / f"unit_{unit.name}" / f"Vfl_{unit.name}_tb"
        seeds = read_list(unit / "seeds.txt") or [["1"]]
        for row in seeds:
            args = [f"+seed={row[0]}"]
            # Units with a vector generator read the vectors the Makefile wrote for this seed
            if (unit / "gen_vectors.py").exists():
                args.append(f"+vectors={binary.parent}/vectors_s{row[0]}.txt")
            runs.append((f"unit.{unit.name}.s{row[0]}", binary, args))
    rows = []
    for path in sorted((ROOT / "dv/tests").glob("*_tests.txt")):
        rows += read_list(path)
    for name, seed, variants, *extra in rows:
        for variant in variants:
            binary = build / f"top_{variant.lower()}" / "Vfl_tb"
            label = f"{name}.{variant}.s{seed}"
            args = [f"+test={name}", f"+seed={seed}", f"+fplog={build}/fplog/{label}.txt"] + extra
            runs.append((label, binary, args))
    return runs


def read_durations(log_dir):
    return {row[0]: float(row[1]) for row in read_list(log_dir / "durations.txt")}


def longest_first(runs, log_dir):
    """Orders the runs so that the long ones start first and none is left to finish alone."""
    # Times of an earlier run in this build folder are used where there are
    # any. Otherwise a raised +max_cycles marks a long test, and the rest keep
    # their list order.
    earlier = read_durations(log_dir)

    def cycles(args):
        limits = [int(arg.split("=", 1)[1]) for arg in args if arg.startswith("+max_cycles=")]
        return max(limits, default=0)

    return sorted(runs, key=lambda run: (-earlier.get(run[0], 0.0), -cycles(run[2])))


def run_one(job):
    label, binary, args, cov_dir = job
    if not binary.exists():
        return label, [], [], f"missing binary {binary}", "", 0.0
    # Each run writes its own coverage file, and a run that dies leaves none behind
    cov_file = cov_dir / f"{label}.dat"
    cov_file.unlink(missing_ok=True)
    cmd = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1",
           f"+verilator+coverage+file+{cov_file}"] + args
    begin = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return label, [], [], f"wall-clock time-out after {TIMEOUT_S} s", "", TIMEOUT_S
    seconds = time.monotonic() - begin
    output = proc.stdout + proc.stderr
    results = []
    targets = []
    for line in output.splitlines():
        match = RESULT.match(line.strip())
        if match:
            results.append((match.group(1), match.group(2), match.group(3).strip()))
        match = TARGET.match(line.strip())
        if match:
            targets.append(line.strip())
    error = ""
    if proc.returncode != 0 and not any(r[1] == "FAIL" for r in results):
        error = f"exit code {proc.returncode}"
    if not results and not error:
        error = "no TEST line printed"
    return label, results, targets, error, output, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    build = ROOT / args.build
    known = known_failures()
    cov_dir = build / "cov"
    cov_dir.mkdir(parents=True, exist_ok=True)
    log_dir = build / "logs"
    runs = longest_first([j for j in jobs(build) if args.only in j[0]], log_dir)
    todo = [(*j, cov_dir) for j in runs]
    log_dir.mkdir(parents=True, exist_ok=True)
    (build / "fplog").mkdir(exist_ok=True)

    passed = failed = known_failed = 0
    all_targets = []
    durations = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for label, results, targets, error, output, seconds in pool.map(run_one, todo):
            (log_dir / f"{label}.log").write_text(output)
            durations.append((seconds, label))
            all_targets += targets
            base = label.split(".")[0] if not label.startswith("unit.") else label
            outcomes = [(f"{label}:{r[0]}", r[1], r[2]) for r in results]
            if error:
                outcomes.append((label, "FAIL", error))
            for name, verdict, reason in outcomes:
                if verdict == "PASS":
                    passed += 1
                    print(f"PASS  {name}")
                elif base in known or label in known:
                    known_failed += 1
                    issue = known.get(label, known.get(base))
                    print(f"KNOWN {name} {reason} (known issue: {issue})")
                else:
                    failed += 1
                    print(f"FAIL  {name} {reason}")

    for line in all_targets:
        name = line.split()[1]
        if line.endswith("FAIL") and name in known:
            known_failed += 1
            print(f"{line} (known issue: {known[name]})")
        elif line.endswith("FAIL"):
            failed += 1
            print(line)
        else:
            print(line)
    # Runs left out by --only keep their earlier times
    times = read_durations(log_dir)
    times.update((label, seconds) for seconds, label in durations)
    rows = sorted(times.items(), key=lambda item: -item[1])
    text = "".join(f"{label} {seconds:.1f}\n" for label, seconds in rows)
    (log_dir / "durations.txt").write_text(text)
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
