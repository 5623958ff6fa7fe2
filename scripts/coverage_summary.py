#!/usr/bin/env python3
# Coverage summary

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def parse_points(path):
    """Yield the keys and count of every point in a Verilator coverage file."""
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                sys.exit(f"coverage: cannot parse {path} line {number}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            yield fields, int(match.group(2))


def expand_span(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions(path, source_root):
    """Return (file, first line, last line, reason) for every exclusion."""
    exclusions = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 4 or not fields[0] or not fields[3]:
            sys.exit(f"coverage: {path} line {number} needs file | from | to | reason")
        name, start, end, reason = fields
        if not start:
            if not list(source_root.glob(name)):
                sys.exit(f"coverage: {path} line {number} matches no file {name}")
            exclusions.append((name, 1, 1 << 30, reason))
            continue
        source = source_root / name
        if not source.is_file():
            sys.exit(f"coverage: {path} line {number} names a missing file {name}")

        # Find the range by its text so that the entry follows edits to the file
        text = source.read_text().splitlines()
        first = next((index for index, row in enumerate(text, 1) if re.search(start, row)), None)
        if first is None:
            sys.exit(f"coverage: {path} line {number} finds no '{start}' in {name}")
        last = first
        if end:
            last = next((index for index, row in enumerate(text, 1)
                         if index > first and re.search(end, row)), None)
            if last is None:
                sys.exit(f"coverage: {path} line {number} finds no '{end}' after '{start}' in {name}")
        exclusions.append((name, first, last, reason))
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL")
    parser.add_argument("--data", required=True, help="merged coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--runs", required=True, help="folder of run logs and coverage files")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--file-list", action="append", default=[],
                        help="file list whose sources should appear in the report")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()
    root = pathlib.Path(".")

    # Merge the points of every instance
    print(f"coverage: reading {args.data}")
    points = collections.Counter()
    spans = {}
    for fields, count in parse_points(args.data):
        name = fields.get("f", "")
        if fields.get("t") == "user" or not name.startswith(args.prefix):
            continue
        key = (name, int(fields["l"]), fields.get("n"), fields.get("o"))
        points[key] += count
        spans[key] = expand_span(fields["S"]) if fields.get("S") else set()
    if not points:
        sys.exit(f"coverage: {args.data} holds no points under {args.prefix}")

    # Drop excluded points
    exclusions = load_exclusions(args.exclusions, root)
    excluded = collections.Counter()
    for key in list(points):
        name, line = key[0], key[1]
        if any(fnmatch.fnmatch(name, file) and first <= line <= last
               for file, first, last, _ in exclusions):
            excluded[name] += 1
            del points[key]

    # Count lines and branches per file
    line_counts = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed_branches = collections.defaultdict(list)
    for key, count in points.items():
        name, line, _, kind = key
        for row in spans[key]:
            line_counts[name][row] = max(line_counts[name].get(row, 0), count)
        if kind in BRANCH_KINDS:
            branches[name][1] += 1
            if count:
                branches[name][0] += 1
            else:
                missed_branches[name].append(f"{line}:{kind}")

    # List the sources that carry no point, such as packages and pure netlists
    listed = set()
    for file_list in args.file_list:
        for entry in pathlib.Path(file_list).read_text().split():
            if entry.startswith(args.prefix) and entry.endswith(".sv"):
                listed.add(entry)
    unmeasured = sorted(listed - set(line_counts) - set(branches) - set(excluded))

    files = sorted(set(line_counts) | set(branches) | set(excluded))
    rows = []
    totals = [0, 0, 0, 0]
    for name in files:
        lines = line_counts.get(name, {})
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit, branch_total = branches[name]
        rows.append((name, line_hit, len(lines), branch_hit, branch_total, excluded[name]))
        totals[0] += line_hit
        totals[1] += len(lines)
        totals[2] += branch_hit
        totals[3] += branch_total
    rows.sort(key=lambda row: (percent(row[1], row[2]) + percent(row[3], row[4]), row[0]))

    # Check the cover points in the runs of the tests that own them
    runs = pathlib.Path(args.runs)
    cover_failures = []
    cover_rows = []
    for number, line in enumerate(pathlib.Path(args.cover_points).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        name, *tests = line.split()
        if not tests:
            sys.exit(f"coverage: {args.cover_points} line {number} names no test")
        hits = 0
        seen = False
        for test in tests:
            for log in runs.glob(f"{test}.*.log"):
                result = log.with_suffix(".result")
                if not result.is_file() or result.read_text().strip() != "PASS":
                    continue
                for match in re.finditer(rf"^cover: {name} (\d+)$", log.read_text(errors="replace"), re.M):
                    seen = True
                    hits += int(match.group(1))
                data = log.with_suffix(".dat")
                if data.is_file():
                    for fields, count in parse_points(data):
                        if fields.get("t") == "user" and fields.get("o") == name:
                            seen = True
                            hits += count
        if not seen:
            status = "no cover statement"
        elif hits == 0:
            status = "never reached"
        else:
            status = f"{hits} hits"
        if hits == 0:
            cover_failures.append(name)
        cover_rows.append((name, " ".join(tests), status))

    # Write the report
    out = []
    out.append(f"{'file':34} {'lines':>15} {'branches':>15} {'excluded':>8}")
    for name, line_hit, line_total, branch_hit, branch_total, dropped in rows:
        out.append(f"{name:34} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
                   f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}% {dropped:8}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    out.append(f"{'total':34} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}% "
               f"{totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}% {sum(excluded.values()):8}")
    if unmeasured:
        out.append("no points: " + " ".join(unmeasured))
    out.append("")
    out.append(f"{'cover point':26} {'tests':36} status")
    for name, tests, status in cover_rows:
        out.append(f"{name:26} {tests:36} {status}")
    out.append("")
    out.append("lines never run")
    for name, *_ in rows:
        missed = sorted(row for row, count in line_counts.get(name, {}).items() if not count)
        if missed:
            out.append(f"{name}: {' '.join(map(str, missed))}")
    out.append("")
    out.append("branches never taken (line:arm)")
    for name, *_ in rows:
        if missed_branches[name]:
            out.append(f"{name}: {' '.join(missed_branches[name])}")
    pathlib.Path(args.report).write_text("\n".join(out) + "\n")

    print("\n".join(out[:out.index("lines never run")]).rstrip())
    failed = False
    if line_percent < args.target or branch_percent < args.target:
        print(f"coverage: lines {line_percent:.1f}% and branches {branch_percent:.1f}%, "
              f"below the target of {args.target:.0f}%")
        failed = True
    if cover_failures:
        print(f"coverage: {len(cover_failures)} cover points not reached: {' '.join(cover_failures)}")
        failed = True
    print(f"coverage: report in {args.report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
