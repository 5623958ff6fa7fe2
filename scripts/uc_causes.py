#!/usr/bin/env python3
# Micro-op cache miss causes of several runs side by side

import argparse
import re
import sys

ROW = re.compile(r"^(uc_miss|uc_short): (\S.*?)\s+(\d+)$")
TOTAL = re.compile(r"^(uc_miss|uc_short): (\d+) ")
TITLES = {
    "uc_miss": "Committed blocks not from the micro-op cache",
    "uc_short": "Cycles of the cached path below eight micro-ops",
}


def read_log(path):
    rows = {"uc_miss": {}, "uc_short": {}}
    totals = {}
    with open(path, encoding="utf-8", errors="replace") as log:
        for line in log:
            line = line.rstrip()
            match = TOTAL.match(line)
            if match:
                totals[match.group(1)] = int(match.group(2))
                continue
            match = ROW.match(line)
            if match:
                rows[match.group(1)][match.group(2)] = int(match.group(3))
    return rows, totals


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", help="name=log of each run")
    args = parser.parse_args()

    # Read every log, and stop on one without its tables
    names = []
    tables = []
    for run in args.runs:
        name, _, path = run.partition("=")
        try:
            rows, totals = read_log(path)
        except OSError as error:
            print(f"uc_causes: {name}: {error}")
            return 1
        for kind in TITLES:
            if kind not in totals or not rows[kind]:
                print(f"uc_causes: {name} printed no {kind} table")
                return 1
            if sum(rows[kind].values()) != totals[kind]:
                print(f"uc_causes: {name} {kind} rows do not add up to {totals[kind]}")
                return 1
        names.append(name)
        tables.append((rows, totals))

    # Print one table per kind with a column per run
    width = max(len(name) for name in names) + 2
    for kind, title in TITLES.items():
        causes = list(tables[0][0][kind])
        label = max(len(cause) for cause in causes) + 2
        print(f"kernels: {title}")
        print("kernels: " + "cause".ljust(label) + "".join(n.rjust(width) for n in names))
        for cause in causes:
            counts = [rows[kind].get(cause, 0) for rows, _ in tables]
            print("kernels: " + cause.ljust(label) + "".join(str(c).rjust(width) for c in counts))
        totals = [totals[kind] for _, totals in tables]
        print("kernels: " + "total".ljust(label) + "".join(str(t).rjust(width) for t in totals))
    return 0


if __name__ == "__main__":
    sys.exit(main())
