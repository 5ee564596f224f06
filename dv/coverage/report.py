#!/usr/bin/env python3
"""Per-unit line and branch table and cover point minimums from a merged coverage file."""

import argparse
import fnmatch
import pathlib
import re
import sys
from collections import defaultdict

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TARGET = 90.0

# Units by file name, first match wins
UNITS = [
    ("fl_amo.sv", "top"),
    ("fl_fabric_ingress.sv", "ingress"),
    ("fl_ingress_*", "ingress"),
    ("fl_tracker.sv", "tracker"),
    ("fl_trk_*", "tracker"),
    ("fl_line_buffer.sv", "line buffer"),
    ("fl_lb_*", "line buffer"),
    ("fl_int_alu.sv", "integer ALU"),
    ("fl_fp_*", "FP datapath"),
    ("fl_acc_*", "accumulate manager"),
    ("fl_home_*", "home interface"),
    ("fl_egress.sv", "egress"),
    ("fl_barrier.sv", "barrier"),
    ("fl_monitor*", "monitor"),
    ("fl_csr.sv", "registers"),
    ("prim/*", "primitives"),
]


def parse_point(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        points.append((parse_point(key), int(count)))
    return points


def line_list(spec):
    lines = []
    for item in spec.split(","):
        if "-" in item:
            first, last = item.split("-")
            lines += range(int(first), int(last) + 1)
        elif item:
            lines.append(int(item))
    return lines


def rtl_name(path):
    match = re.search(r"(?:^|/)rtl/(.+\.sv)$", path)
    if not match or match.group(1).startswith("chk/"):
        return None
    return match.group(1)


def unit_of(name):
    for pattern, unit in UNITS:
        if fnmatch.fnmatch(name, pattern):
            return unit
    return "other"


def read_exclusions(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r'^(\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$', text)
        if not match:
            sys.exit(f"coverage: {path}:{number}: cannot read the exclusion")
        file, first, last = match.group(1), int(match.group(2)), int(match.group(3) or match.group(2))
        # The quoted text must still be on the first line, so an edit above it shows
        source = (ROOT / file).read_text().splitlines() if (ROOT / file).exists() else []
        if first > len(source) or match.group(4) not in source[first - 1]:
            sys.exit(f"coverage: {path}:{number}: {file}:{first} no longer holds the excluded text")
        rows.append((file, first, last, match.group(5)))
    return rows


def read_minimums(path):
    """Rows of the cover point table in the test plan: pattern, case, minimum."""
    lines = path.read_text().splitlines()
    try:
        start = lines.index("Cover points of the coverage build")
    except ValueError:
        sys.exit(f"coverage: {path} has no section 'Cover points of the coverage build'")
    table = next((i for i in range(start, len(lines)) if lines[i].startswith(".. list-table::")),
                 None)
    if table is None:
        sys.exit(f"coverage: no cover point table in {path}")
    rows = []
    for line in lines[table + 1:]:
        if line and not line[0].isspace():
            break
        row = re.match(r"^\s+\* - (.*)$", line)
        cell = re.match(r"^\s+- (.*)$", line)
        if row:
            rows.append([row.group(1)])
        elif cell and rows:
            rows[-1].append(cell.group(1))
    minimums = []
    for row in rows:
        pattern = re.match(r"^``(.+)``$", row[0])
        if pattern and len(row) == 3 and row[2].strip().isdigit():
            minimums.append((pattern.group(1), int(row[2])))
    if not minimums:
        sys.exit(f"coverage: no cover point rows read from {path}")
    return minimums


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--plan", default=str(ROOT / "doc/test_plan.rst"))
    args = parser.parse_args()
    failed = False

    # Runs of the test list without a coverage file
    build = ROOT / args.build
    known = run_tests.known_failures()
    for label, _binary, _args in run_tests.jobs(build):
        if not (build / "cov" / f"{label}.dat").exists():
            base = label if label.startswith("unit.") else label.split(".")[0]
            if base in known or label in known:
                print(f"coverage: no file from {label} (known issue)")
            else:
                print(f"coverage: no file from {label}")
                failed = True

    points = read_points(pathlib.Path(args.merged))
    exclusions = read_exclusions(pathlib.Path(args.exclusions))
    used = [False] * len(exclusions)

    def excluded(name, number):
        for index, (file, first, last, _reason) in enumerate(exclusions):
            if file == f"rtl/{name}" and first <= number <= last:
                used[index] = True
                return True
        return False

    # Lines take the highest count of any block on them, branches are kept per arm
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    user_hits = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind in ("user", "covergroup"):
            user_hits[fields.get("h", "")] += count
            continue
        name = rtl_name(fields.get("f", ""))
        if name is None:
            continue
        if kind == "line":
            for number in line_list(fields.get("S", fields.get("l", ""))):
                if not excluded(name, number):
                    key = (name, number)
                    line_hits[key] = max(line_hits[key], count) if key in line_hits else count
        elif kind == "branch":
            number = int(fields["l"])
            if not excluded(name, number):
                key = (name, number, fields.get("n"), fields.get("o"))
                branch_hits[key] += count

    for index, (file, first, last, _reason) in enumerate(exclusions):
        if not used[index]:
            print(f"coverage: exclusion {file}:{first}-{last} matches no coverage point")
            failed = True

    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _number), count in line_hits.items():
        for unit in (unit_of(name), "total"):
            table[unit][0] += count > 0
            table[unit][1] += 1
    for (name, *_rest), count in branch_hits.items():
        for unit in (unit_of(name), "total"):
            table[unit][2] += count > 0
            table[unit][3] += 1
    if not table:
        sys.exit("coverage: no line or branch point of rtl/ in the merged file")

    print(f"{'Unit':<20} {'Lines':<18} {'Branches':<18}")
    for unit in sorted(table, key=lambda u: (u == "total", u)):
        hit_lines, lines, hit_branches, branches = table[unit]
        line_pct = 100.0 * hit_lines / lines if lines else 100.0
        branch_pct = 100.0 * hit_branches / branches if branches else 100.0
        low = line_pct < TARGET or branch_pct < TARGET
        failed |= low
        print(f"{unit:<20} {f'{hit_lines}/{lines}':<11}{line_pct:5.1f}%  "
              f"{f'{hit_branches}/{branches}':<11}{branch_pct:5.1f}%{'  below 90%' if low else ''}")

    # Cover points against the minimums of the test plan
    short = 0
    for pattern, minimum in read_minimums(pathlib.Path(args.plan)):
        # Only * is a wildcard, so brackets of generate blocks are plain text
        regex = re.compile("(^|.*[.])" + re.escape(pattern).replace(r"\*", ".*") + "$")
        matches = {h: c for h, c in user_hits.items() if regex.match(h)}
        if not matches:
            print(f"cover point {pattern}: not in the coverage file")
            failed = True
            continue
        for name, count in sorted(matches.items()):
            if count < minimum:
                print(f"cover point {name}: {count} hits, minimum {minimum}")
                short += 1
    print(f"cover points below their minimum: {short}")
    failed |= short != 0
    print("coverage: " + ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
