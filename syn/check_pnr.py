#!/usr/bin/env python3
"""Check the sign-off figures of layout runs and print their table."""
import argparse
import json
import pathlib
import sys

SIGNOFF_INTEGERS = ("cells", "macros", "setup_violations", "hold_violations",
                    "max_slew_violations", "max_cap_violations", "unrouted_nets")
SIGNOFF_FLOATS = ("area_um2", "setup_wns_WC_ps", "hold_wns_WC_ps",
                  "setup_wns_BC_ps", "hold_wns_BC_ps")
ROUTE_KEYS = ("detailedroute__route__drc_errors",
              "detailedroute__antenna__violating__nets")


def read_signoff(path):
    figures = {}
    unrouted = []
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "design":
            figures[key] = value
        elif key == "unrouted":
            unrouted.append(value)
        elif key in SIGNOFF_INTEGERS:
            figures[key] = int(value)
        elif key in SIGNOFF_FLOATS:
            figures[key] = float(value)
        else:
            raise ValueError(f"{path}: line not understood: {line!r}")
    missing = [key for key in SIGNOFF_INTEGERS + SIGNOFF_FLOATS if key not in figures]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    figures["unrouted_names"] = unrouted
    return figures


def read_route(path):
    metrics = json.loads(path.read_text())
    missing = [key for key in ROUTE_KEYS if key not in metrics]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return {key: int(metrics[key]) for key in ROUTE_KEYS}


def problems_of(figures):
    found = []
    for key in ("setup_wns_WC_ps", "setup_wns_BC_ps", "hold_wns_WC_ps", "hold_wns_BC_ps"):
        if figures[key] < 0:
            found.append(f"{key} {figures[key]}")
    for key in ("setup_violations", "hold_violations", "max_slew_violations",
                "max_cap_violations", "unrouted_nets") + ROUTE_KEYS:
        if figures[key] != 0:
            found.append(f"{key} {figures[key]}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=pathlib.Path,
                        help="WORK_HOME of the layout runs")
    parser.add_argument("runs", nargs="+", help="runs as name:top:sizes:utilization")
    args = parser.parse_args()

    rows = []
    failed = False
    for run in args.runs:
        name, top, sizes = run.split(":")[:3]
        reports = args.work / "reports" / "asap7" / top / name
        logs = args.work / "logs" / "asap7" / top / name
        try:
            figures = read_signoff(reports / "pnr_signoff.rpt")
            figures.update(read_route(logs / "5_2_route.json"))
        except (OSError, ValueError, json.JSONDecodeError) as error:
            print(f"{name}: FAIL: {error}")
            rows.append(f"| {name} | {top} ({sizes}) | no report | | | | | | FAIL |")
            failed = True
            continue
        if figures["design"] != top:
            print(f"{name}: FAIL: report is for {figures['design']}")
            failed = True
            continue
        problems = problems_of(figures)
        for net in figures["unrouted_names"]:
            problems.append(f"unrouted {net}")
        verdict = "pass" if not problems else "FAIL"
        failed |= bool(problems)
        if problems:
            print(f"{name}: FAIL: {'; '.join(problems)}")
        rows.append(
            f"| {name} | {top} ({sizes}) | {figures['cells']:,} | {figures['area_um2']:,.0f} "
            f"| {figures['setup_wns_WC_ps']:.1f} | {figures['hold_wns_BC_ps']:.1f} "
            f"| {figures['detailedroute__route__drc_errors']} | {figures['unrouted_nets']} "
            f"| {verdict} |")

    print("| run | top (sizes) | cells | area (µm²) | WNS setup WC (ps) "
          "| WNS hold BC (ps) | DRC | unrouted | result |")
    print("|---|---|---|---|---|---|---|---|---|")
    print("\n".join(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
