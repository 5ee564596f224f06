#!/usr/bin/env python3
"""The random top-level tests over a range of seeds, with one summary line."""

import argparse
import concurrent.futures
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--first-seed", type=int, default=1001)
    parser.add_argument("--seeds", type=int, default=7)
    parser.add_argument("--list", default="dv/regress/random_tests.txt")
    args = parser.parse_args()
    build = ROOT / args.build
    out = build / "regress"
    (out / "logs").mkdir(parents=True, exist_ok=True)
    (out / "fplog").mkdir(exist_ok=True)
    (out / "cov").mkdir(exist_ok=True)

    rows = run_tests.read_list(ROOT / args.list)
    if not rows:
        print(f"regress: FAIL no tests in {args.list}")
        return 1
    todo = []
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        for name, variants, *extra in rows:
            for variant in variants:
                label = f"{name}.{variant}.s{seed}"
                binary = build / f"top_{variant.lower()}" / "Vfl_tb"
                plusargs = [f"+test={name}", f"+seed={seed}", f"+fplog={out}/fplog/{label}.txt"]
                todo.append((label, binary, plusargs + extra, out / "cov"))

    # A known issue is listed by test name or by one run's label
    known = run_tests.known_failures()
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for label, results, _, error, output in pool.map(run_tests.run_one, todo):
            (out / "logs" / f"{label}.log").write_text(output)
            verdicts = [r for r in results if r[1] == "FAIL"]
            reason = error or (verdicts[0][2] if verdicts else "")
            if not error and results and not verdicts:
                passed += 1
            elif label in known or label.split(".")[0] in known:
                known_failed += 1
                print(f"KNOWN {label} {reason}")
            else:
                failed += 1
                print(f"FAIL  {label} {reason}")

    last = args.first_seed + args.seeds - 1
    print(f"regress: {len(todo)} runs ({len(rows)} tests, seeds {args.first_seed} to {last}), "
          f"{passed} passed, {failed} failed, {known_failed} known failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
