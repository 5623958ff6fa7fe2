#!/usr/bin/env python3
"""Unit layout summary"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def seconds(text, path):
    lines = text.rstrip().splitlines()
    time = re.match(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", lines[-1] if lines else "")
    if not time:
        raise ReportError(f"{path} does not end with the run time, so the run is not finished")
    if len(lines) > 1 and lines[-2].startswith("Command exited with non-zero status"):
        raise ReportError(f"the run of {path} failed")
    hours, minutes, secs = time.groups()
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)


def cell_usage(text, path):
    block = re.search(r"^Cell type report:\s+Count\s+Area\n(.*?)^\s+Total\s+(\d+)\s+([\d.]+)$",
                      text, re.M | re.S)
    if not block:
        raise ReportError(f"no cell type report in {path}")
    counts = {}
    for line in block.group(1).splitlines():
        row = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+([\d.]+)", line)
        if not row:
            raise ReportError(f"unparsed line in the cell type report of {path}: {line!r}")
        counts[row.group(1)] = int(row.group(2))
    total = int(block.group(2))
    if sum(counts.values()) != total:
        raise ReportError(f"cell type rows of {path} do not add up to {total}")
    cells = total - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)
    return cells, counts.get("Macro", 0)


def design_area(text, path):
    areas = re.findall(r"^Design area ([\d.]+) um\^2 [\d.]+% utilization\.$", text, re.M)
    if not areas:
        raise ReportError(f"no design area in {path}")
    return float(areas[-1])


def route_violations(text, path):
    counts = re.findall(r"DRT-0199\]\s+Number of violations = (\d+)\.", text)
    if "DRT-0198] Complete detail routing." not in text or not counts:
        raise ReportError(f"detailed routing did not complete in {path}")
    return int(counts[-1])


def timing(text, path):
    sections = {}
    parts = re.split(r"^section (\S+) (\S+)\n", text, flags=re.M)
    for corner, check, body in zip(parts[1::3], parts[2::3], parts[3::3]):
        sections[(corner, check)] = body
    if "unrouted nets" not in text:
        raise ReportError(f"no routing section in {path}")
    unrouted = re.search(r"^unrouted nets (\d+)$", text, re.M)
    if not unrouted:
        raise ReportError(f"unparsed routing section in {path}")
    slacks = {}
    for corner in CORNERS:
        for check in CHECKS:
            body = sections.get((corner, check))
            if body is None:
                raise ReportError(f"no {corner} {check} section in {path}")
            paths = re.split(r"^Startpoint: ", body, flags=re.M)[1:]
            if not paths:
                raise ReportError(f"no paths in the {corner} {check} section of {path}")
            worst = None
            for report in paths:
                start = report.split()[0]
                end = re.search(r"^Endpoint: (\S+)", report, re.M)
                slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", report, re.M)
                if not end or not slack:
                    raise ReportError(f"unparsed path in the {corner} {check} section of {path}")
                value = float(slack.group(1))
                if worst is None or value < worst[0]:
                    worst = (value, start, end.group(1))
            slacks[(corner, check)] = worst
    return slacks, int(unrouted.group(1))


def unit_figures(pnr_dir, unit):
    base = pnr_dir / unit / "flow"
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    final_log = logs / "6_report.log"
    final_text = read(final_log)
    cells, macros = cell_usage(final_text, final_log)
    area = design_area(final_text, final_log)
    route_log = logs / "5_2_route.log"
    violations = route_violations(read(route_log), route_log)
    read(reports / "5_route_drc.rpt")
    slacks, unrouted = timing(read(reports / "6_unit.rpt"), reports / "6_unit.rpt")
    run_time = 0.0
    for name in ("synth.log", "layout.log"):
        path = pnr_dir / unit / name
        run_time += seconds(read(path), path)
    return {
        "cells": cells,
        "area": area,
        "macros": macros,
        "slacks": slacks,
        "violations": violations,
        "unrouted": unrouted,
        "run_time": run_time,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr-dir", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "area um2", "macros"]
    header += [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    header += ["DRC", "unrouted", "run s", "result"]
    print("pnr: " + " | ".join(header))

    failed = 0
    total_time = 0.0
    misses = []
    for unit in args.units:
        try:
            figures = unit_figures(args.pnr_dir, unit)
        except ReportError as error:
            print(f"pnr: {unit} | FAILED, {error}")
            failed += 1
            continue
        slacks = figures["slacks"]
        passed = figures["violations"] == 0 and figures["unrouted"] == 0
        row = [unit, str(figures["cells"]), f"{figures['area']:.0f}", str(figures["macros"])]
        for corner in CORNERS:
            for check in CHECKS:
                value, start, end = slacks[(corner, check)]
                row.append(f"{value:.1f}")
                if value < 0:
                    passed = False
                    misses.append(f"pnr: {unit} {corner} {check} {value:.1f} ps, {start} -> {end}")
        row += [str(figures["violations"]), str(figures["unrouted"]), f"{figures['run_time']:.0f}"]
        row.append("passed" if passed else "FAILED")
        print("pnr: " + " | ".join(row))
        total_time += figures["run_time"]
        failed += not passed

    for line in misses:
        print(line)
    print(f"pnr: {len(args.units) - failed} of {len(args.units)} units passed, "
          f"{total_time:.0f} s of synthesis and layout")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
