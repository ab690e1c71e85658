#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and faults
# =============================================================================
"""Draw one-line RTL faults for the mutant table.

Candidate lines are the code lines of the named units on which at least one
operator of the fixed list applies. shuf, seeded from a fixed byte stream,
orders the control and the datapath candidates, and the first lines of each
are taken, half of them control. The operator is the first applicable one in
a rotation of the fixed list, so a draw is repeatable. New rows are appended
to the table, and existing rows are never changed.

A unit given without a count gets one row per started LINES_PER_ROW lines of
logic. Lines of logic are the code lines that the candidate filter keeps
before it looks for an operator: no blank or comment-only line, no assertion
or line that an assertion spans, no preprocessor line, and no module, import,
parameter, port, logic, typedef or for line.
"""
import argparse
import csv
import math
import os
import re
import subprocess
import sys

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("negate-condition", re.compile(r"\bif \((.*)\) begin"), r"if (!(\1)) begin"),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("lt-to-le", re.compile(r"(?<![<=])<(?![<=])(?=\s)"), "<="),
    ("ge-to-gt", re.compile(r">=(?=\s)"), ">"),
    ("plus-to-minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("xor-to-or", re.compile(r"(?<=\s)\^(?=\s)"), "|"),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|last|first|busy|free|full|empty|release|take|"
    r"\bif\b|case|done|start|phase|pointer|head|tail|verdict|cause|outcome")


def code_part(line):
    return line.split("//", 1)[0]


def logic_lines(path):
    """Code lines of a file, leaving out assertions and everything they span."""
    rows = []
    depth = 0
    in_sva_block = False
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            code = code_part(line)
            stripped = code.strip()
            if stripped.startswith("`ifdef TK_SVA_ON"):
                in_sva_block = True
                continue
            if in_sva_block:
                if stripped.startswith("`endif"):
                    in_sva_block = False
                continue
            if depth > 0 or "`TK_" in code or "assert" in code or "cover" in code:
                depth += code.count("(") - code.count(")")
                depth = max(depth, 0)
                continue
            if not stripped or stripped.startswith("`") or "$error" in code:
                continue
            if re.match(r"(module|import|parameter|localparam|input|output|logic|typedef|for)\b",
                        stripped):
                continue
            rows.append((number, line))
    return rows


def candidates(path):
    """Lines of logic on which at least one operator applies."""
    # The match runs on the line with its line end, as the first draw did, so
    # an operator at the end of a line still counts
    return [(number, line.rstrip("\n")) for number, line in logic_lines(path)
            if any(pattern.search(code_part(line)) for _, pattern, _ in OPERATORS)]


def apply(line, rotation):
    code = code_part(line)
    comment = line[len(code):]
    count = len(OPERATORS)
    for offset in range(count):
        name, pattern, replacement = OPERATORS[(rotation + offset) % count]
        if pattern.search(code):
            return name, pattern.sub(replacement, code, count=1) + comment
    return None, None


def shuffled(items, seed):
    text = "\n".join(items) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source={source}"],
        input=text, capture_output=True, text=True, check=True)
    return [item for item in result.stdout.split("\n") if item]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--unit", action="append", required=True,
                        help="FILE:TEST[:COUNT], COUNT mutants of FILE caught by TEST, "
                             "by default one per started LINES_PER_ROW lines of logic")
    parser.add_argument("--lines-per-row", type=int, default=300)
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = 1 + max([int(row["id"]) for row in existing] or [0])

    new_rows = []
    for spec in args.unit:
        fields = spec.split(":")
        if len(fields) not in (2, 3):
            parser.error(f"unit {spec} is not FILE:TEST[:COUNT]")
        path, test = fields[:2]
        logic = len(logic_lines(path))
        if len(fields) == 3:
            count = int(fields[2])
        else:
            count = math.ceil(logic / args.lines_per_row)
        lines = candidates(path)
        print(f"{path}: {logic} lines of logic, {len(lines)} candidates, {count} rows")
        control = [f"{n}" for n, text in lines if CONTROL_WORDS.search(code_part(text))]
        data = [f"{n}" for n, text in lines if not CONTROL_WORDS.search(code_part(text))]
        texts = dict(lines)
        order_control = shuffled(control, f"{args.seed}-{path}-control") if control else []
        order_data = shuffled(data, f"{args.seed}-{path}-data") if data else []
        want_control = (count + 1) // 2
        picks = order_control[:want_control]
        picks += order_data[:count - len(picks)]
        picks += [n for n in order_control[want_control:] if n not in picks][:count - len(picks)]
        for number in picks:
            if (path, number) in taken:
                continue
            old = texts[int(number)]
            name, new = apply(old, next_id)
            kind = "control" if number in control else "data"
            new_rows.append({
                "id": str(next_id), "file": path, "line": number, "kind": kind,
                "operator": name, "old": old.strip(), "new": new.strip(), "test": test, "waiver": "",
            })
            next_id += 1

    fields = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
        writer.writeheader()
        for row in existing + new_rows:
            writer.writerow(row)
    print(f"{len(new_rows)} rows added, {len(existing) + len(new_rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
