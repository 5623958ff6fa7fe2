#!/usr/bin/env python3
# Draw mutation rows for the mutant table

import argparse
import os
import random
import re
import subprocess
import sys
import tempfile

HEADER = "# id\tunit\tfile\tline\tclass\toperator\ttest\tseed\twaiver\told\tnew\n"
EXCLUDED = re.compile(r"(^|/)(dif_pkg\.sv|dif_ram_[^/]*\.sv)$|(^|/)macros/")
SKIPPED = re.compile(
    r"^\s*(//|`|\$|module|endmodule|import|input|output|parameter|localparam|typedef|genvar|"
    r"end|begin|default:|else\s*$)|DIF_ASSERT|\$display|\$error|for \(|\binitial\b|rst_ni"
)
CONTROL = re.compile(
    r"\bif \(|\bcase\b|\?|&&|\|\||==|!=|valid|ready|stall|flush|full|empty|state|ptr|count|"
    r"\bhit\b|busy|grant|req|ack|_en\b|enable"
)
NUMBER = re.compile(r"(\d+)'([dbh])([0-9a-fA-F_]+)|(?<![\w'])(\d+)(?![\w'])")


def outside_brackets(text, position):
    depth = 0
    for character in text[:position]:
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
    return depth == 0


# Fixed operator list, each giving the new text or None
def swap_equality(text):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", text)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return text[: match.start()] + new + text[match.end() :]


def swap_logic(text):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return None
    new = "||" if match.group(0) == "&&" else "&&"
    return text[: match.start()] + new + text[match.end() :]


def invert_condition(text):
    start = text.find("if (")
    if start < 0:
        return None
    depth = 0
    for position in range(start + 3, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                condition = text[start + 4 : position]
                return text[: start + 4] + "!(" + condition + ")" + text[position:]
    return None


def off_by_one(text):
    for match in NUMBER.finditer(text):
        if not outside_brackets(text, match.start()):
            continue
        if match.group(4) is not None:
            value = int(match.group(4)) + 1
            return text[: match.start()] + str(value) + text[match.end() :]
        width = int(match.group(1))
        base = {"d": 10, "b": 2, "h": 16}[match.group(2)]
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
        return text[: match.start()] + f"{width}'d{value}" + text[match.end() :]
    return None


def swap_add(text):
    match = re.search(r" ([+-]) ", text)
    if not match:
        return None
    new = " - " if match.group(1) == "+" else " + "
    return text[: match.start()] + new + text[match.end() :]


def drop_term(text):
    match = re.search(r"\s*(&&|\|\||&|\|)\s*!?[A-Za-z_][\w.]*(\[[^\]]*\])*(?=\s*[);])", text)
    if not match:
        return None
    return text[: match.start()] + text[match.end() :]


def stuck_zero(text):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]: +-]+?\s*(?:<=|=)\s*)(.+);(\s*)$", text)
    if not match or match.group(2).strip() in ("'0", "1'b0", "0"):
        return None
    return match.group(1) + "'0;" + match.group(3)


OPERATORS = {
    "swap_equality": swap_equality,
    "swap_logic": swap_logic,
    "invert_condition": invert_condition,
    "off_by_one": off_by_one,
    "swap_add": swap_add,
    "drop_term": drop_term,
    "stuck_zero": stuck_zero,
}


def shuffled(items, count, generator):
    """Pick count items with shuf, fed from the seeded generator so that a draw can be repeated."""
    if not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(generator.randbytes(1 << 16))
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(str(index) for index in range(len(items))) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return [items[int(line)] for line in result.stdout.split()]


def draw_per_unit(candidates, files, generator):
    """One line of each file; shuf picks which files give a control line, to make half of them control."""
    pools = {path: {"control": [], "data": []} for path in files if not EXCLUDED.search(path)}
    for kind in ("control", "data"):
        for candidate in candidates[kind]:
            pools[candidate[0]][kind].append(candidate)
    units = list(pools)
    fixed_control = [unit for unit in units if not pools[unit]["data"]]
    fixed_data = [unit for unit in units if not pools[unit]["control"]]
    free = [unit for unit in units if unit not in fixed_control and unit not in fixed_data]
    order = shuffled(free, len(free), generator)
    need = (len(units) + 1) // 2 - len(fixed_control)
    classes = {unit: "control" for unit in fixed_control}
    classes.update({unit: "data" for unit in fixed_data})
    for index, unit in enumerate(order):
        classes[unit] = "control" if index < need else "data"
    return [shuffled(pools[unit][classes[unit]], 1, generator)[0] for unit in units if pools[unit][classes[unit]]]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    rows.append(line.rstrip("\n").split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, help="rows to draw, not needed with --per-unit")
    parser.add_argument("--test", required=True, help="test that should catch these faults")
    parser.add_argument("--seed", required=True, help="seed of that test")
    parser.add_argument("--draw-seed", type=int, default=1, help="seed of the draw itself")
    parser.add_argument("--per-unit", action="store_true", help="one row for each file, half of them in control logic")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    if args.count is None and not args.per_unit:
        parser.error("--count is needed unless --per-unit is given")

    rows = read_table(args.table)
    taken = {(row[2], row[3]) for row in rows}
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1

    # Collect candidate lines per class
    candidates = {"control": [], "data": []}
    for path in args.files:
        if EXCLUDED.search(path):
            print(f"mutants_draw: skipping {path}")
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            if "\t" in text or not text.strip() or SKIPPED.search(text) or (path, str(number)) in taken:
                continue
            operators = [name for name, operator in OPERATORS.items() if operator(text) not in (None, text)]
            if operators:
                kind = "control" if CONTROL.search(text) else "data"
                candidates[kind].append((path, number, text, operators))
    print(f"mutants_draw: {len(candidates['control'])} control and {len(candidates['data'])} data lines")
    generator = random.Random(args.draw_seed)
    if args.per_unit:
        drawn = draw_per_unit(candidates, args.files, generator)
        args.count = len(drawn)

    # Draw half of the lines from control logic
    control_count = (args.count + 1) // 2
    if not args.per_unit:
        drawn = shuffled(candidates["control"], control_count, generator)
        drawn += shuffled(candidates["data"], args.count - len(drawn), generator)
    if len(drawn) < args.count:
        print("mutants_draw: too few data lines, filling from control logic")
        rest = [candidate for candidate in candidates["control"] if candidate not in drawn]
        drawn += shuffled(rest, args.count - len(drawn), generator)
    if len(drawn) < args.count:
        sys.exit(f"mutants_draw: only {len(drawn)} lines qualify, {args.count} asked for")

    new_rows = []
    for path, number, text, operators in drawn:
        operator = shuffled(operators, 1, generator)[0]
        kind = "control" if CONTROL.search(text) else "data"
        unit = os.path.splitext(os.path.basename(path))[0]
        new_rows.append(
            [f"m{next_id:03d}", unit, path, str(number), kind, operator, args.test, args.seed, "-", text, OPERATORS[operator](text)]
        )
        next_id += 1

    # Append only, so earlier rows keep their ids
    write_header = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    with open(args.table, "a") as handle:
        if write_header:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
            print(f"mutants_draw: {row[0]} {row[2]}:{row[3]} {row[5]} ({row[4]})")
    print(f"mutants_draw: {len(new_rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
