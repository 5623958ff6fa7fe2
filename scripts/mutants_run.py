#!/usr/bin/env python3
# Run every row of the mutant table against its test

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

MAX_WAIVED = 2
PROOF = re.compile(r"equivalent: \S")
PROOF_TIMEOUT = 1800
SHARED = ["Makefile", "tools", "dv", "lint", "syn", "sw", "scripts"]


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 11:
                sys.exit(f"mutants: {path}:{number}: expected 11 fields, found {len(fields)}")
            keys = ["id", "unit", "file", "line", "class", "operator", "test", "seed", "waiver", "old", "new"]
            row = dict(zip(keys, fields))
            if row["waiver"].startswith("equivalent") and not PROOF.match(row["waiver"]):
                sys.exit(f"mutants: {path}:{number}: a proof is written 'equivalent: REASON'")
            rows.append(row)
    return rows


def make_copy(root, folder):
    """A copy of the RTL, with everything else linked from the repository."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    for name in SHARED:
        os.symlink(os.path.join(root, name), os.path.join(folder, name))


def make(folder, *goals):
    result = subprocess.run(["make", "--no-print-directory", "-C", folder, *goals], capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


def run_test(folder, row):
    return make(folder, "test", f"TEST={row['test']}", f"SEED={row['seed']}")


def prove_equivalent(folder, reference, row):
    """Synthesize the mutant unit and prove it equal to the unchanged RTL."""
    try:
        result = subprocess.run(["make", "--no-print-directory", "-C", folder, "mutant-equiv",
                                 f"MUTANT_UNIT={row['unit']}", f"MUTANT_REFERENCE={reference}"],
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
        status, output, errors = result.returncode, result.stdout, result.stderr
    except subprocess.TimeoutExpired:
        status, output, errors = 1, f"stopped after {PROOF_TIMEOUT} s\n", ""
    with open(os.path.join(folder, "equiv.log"), "w") as handle:
        handle.write(output + errors)
    lines = output.strip().splitlines()
    return status == 0, lines[-1] if lines else "no output"


def run_row(root, work, reference, row):
    folder = os.path.join(work, row["id"])
    make_copy(root, folder)
    start = time.time()

    # Apply the row, which must still match its line
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return row, "line gone", 0, ""
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    # A mutant that does not build is not a kill
    status, log = make(folder, "sim-check")
    if status != 0:
        return row, "not built", time.time() - start, ""
    status, log = run_test(folder, row)
    with open(os.path.join(folder, "test.log"), "w") as handle:
        handle.write(log)
    # A wall-clock time-out is no kill, while the testbench's cycle watchdog is
    if status != 0:
        if "exit 124" in log:
            return row, "timed out", time.time() - start, ""
        return row, "killed", time.time() - start, ""

    # A survivor with a proof row is proved equivalent, or the run fails
    if PROOF.match(row["waiver"]):
        proved, detail = prove_equivalent(folder, reference, row)
        return row, "equivalent" if proved else "not proved", time.time() - start, detail
    return row, "waived" if row["waiver"] != "-" else "survived", time.time() - start, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("work")
    parser.add_argument("jobs", type=int)
    args = parser.parse_args()

    root = os.getcwd()
    work = os.path.abspath(args.work)
    rows = read_table(args.table)
    if not rows:
        sys.exit(f"mutants: {args.table} has no rows")
    print(f"mutants: {len(rows)} rows, {args.jobs} at a time")

    # Every test must pass on the unchanged design first
    baseline = os.path.join(work, "baseline")
    make_copy(root, baseline)
    runs = sorted({(row["test"], row["seed"]) for row in rows})
    broken = []
    for test, seed in runs:
        status, log = run_test(baseline, {"test": test, "seed": seed})
        print(f"mutants: baseline {test} seed {seed} {'passed' if status == 0 else 'FAILED'}")
        if status != 0:
            broken.append((test, seed))
    if broken:
        sys.exit("mutants: the unchanged design fails the tests above, so no row can be judged")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, root, work, baseline, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, elapsed, detail = future.result()
            results.append((row, outcome, detail))
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} {outcome} ({elapsed:.0f} s)")
            if detail:
                print(f"mutants: {row['id']} {detail}")

    # Summary
    counts = {outcome: 0 for outcome in ["killed", "equivalent", "survived", "waived", "not proved",
                                         "timed out", "not built", "line gone"]}
    for row, outcome, detail in results:
        counts[outcome] += 1
    for row, outcome, detail in sorted(results, key=lambda item: item[0]["id"]):
        if outcome not in ("killed", "equivalent", "waived"):
            print(f"mutants: {outcome}: {row['id']} {row['file']}:{row['line']} {row['old'].strip()}")
    print(", ".join(f"{count} {outcome}" for outcome, count in counts.items()))
    failed = counts["survived"] + counts["not proved"] + counts["timed out"] + counts["not built"] + counts["line gone"]
    if counts["waived"] > MAX_WAIVED:
        print(f"mutants: {counts['waived']} rows are waived, at most {MAX_WAIVED} may be")
        failed += 1
    print(f"{counts['killed'] + counts['equivalent'] + counts['waived']} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
