#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : coverage figures and verdicts from Verilator data
# =============================================================================
import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

LINE_RE = re.compile(r"^C '(.*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"
ARMS = {"if", "else", "elsif", "case"}


class ParseError(Exception):
    pass


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1:
                if text != HEADER:
                    raise ParseError(f"{path}:1: not a coverage file: {text!r}")
                continue
            match = LINE_RE.match(text)
            if not match:
                raise ParseError(f"{path}:{number}: cannot parse: {text[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep or not key:
                    raise ParseError(f"{path}:{number}: bad field {item!r}")
                fields[key] = value
            for key in ("t", "f", "l"):
                if key not in fields:
                    raise ParseError(f"{path}:{number}: no field {key}")
            if not fields["l"].isdigit():
                raise ParseError(f"{path}:{number}: bad line number {fields['l']!r}")
            points.append((fields, int(match.group(2))))
    return points


def rtl_path(name):
    if name.startswith("rtl/"):
        return name
    if "/rtl/" in name:
        return "rtl/" + name.split("/rtl/", 1)[1]
    return None


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ParseError(f"{path}:{number}: expected 'file | pattern | reason'")
            rules.append({"file": parts[0], "pattern": parts[1], "reason": parts[2],
                          "regex": None if parts[1] == "*" else re.compile(parts[1]),
                          "points": 0})
    return rules


class Sources:
    def __init__(self, root):
        self.root = root
        self.cache = {}
        self.regions = {}

    def line(self, name, number):
        if name not in self.cache:
            with open(os.path.join(self.root, name), encoding="utf-8") as handle:
                self.cache[name] = handle.read().split("\n")
        lines = self.cache[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""


# A pattern that matches a function header or an `ifdef takes the whole
# function or conditional block, so loops inside it need no rules of their own.
def region(sources, name, rule):
    key = (name, rule["file"], rule["pattern"])
    if key in sources.regions:
        return sources.regions[key]
    sources.line(name, 1)
    lines = sources.cache[name]
    taken = set()
    number = 0
    while number < len(lines):
        text = lines[number]
        number += 1
        if rule["regex"] is not None and not rule["regex"].search(text):
            continue
        taken.add(number)
        if re.match(r"\s*function\b", text):
            while number < len(lines) and not re.match(r"\s*endfunction\b", lines[number - 1]):
                number += 1
                taken.add(number)
        elif re.match(r"\s*`ifn?def\b", text):
            depth = 1
            while number < len(lines) and depth:
                number += 1
                taken.add(number)
                if re.match(r"\s*`ifn?def\b", lines[number - 1]):
                    depth += 1
                elif re.match(r"\s*`endif\b", lines[number - 1]):
                    depth -= 1
    sources.regions[key] = taken
    return taken


def excluded(rules, sources, name, number):
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["file"]):
            continue
        if rule["regex"] is None or number in region(sources, name, rule):
            rule["points"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--lines", type=float, required=True)
    parser.add_argument("--branches", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    report = []
    verdicts = {}
    tests = args.tests.split()

    try:
        merged = read_points(args.merged)
        rules = read_exclusions(args.exclusions)
    except (OSError, ParseError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 1
    sources = Sources(args.root)

    # Runs: a verdict and at least one coverage file each
    problems = []
    per_test = {}
    for test in tests:
        result = os.path.join(args.results, test + ".result")
        try:
            with open(result, encoding="utf-8") as handle:
                verdict = handle.read().split()
        except OSError:
            verdict = []
        if not verdict or verdict[0] not in ("PASS", "KNOWN"):
            problems.append(f"{test} {' '.join(verdict) or 'no verdict'}")
        folder = os.path.join(args.data, test)
        files = sorted(os.listdir(folder)) if os.path.isdir(folder) else []
        files = [name for name in files if name.endswith(".dat")]
        if not files:
            problems.append(f"{test} no coverage file")
        per_test[test] = [os.path.join(folder, name) for name in files]

    # Points of rtl/ merged over instances and builds
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    groups = defaultdict(int)
    files = set()
    seen = set()
    try:
        for fields, count in merged:
            kind = fields["t"]
            if kind == "covergroup":
                groups[fields.get("h", "")] += count
                continue
            name = rtl_path(fields["f"])
            if name is None:
                continue
            seen.add(name)
            number = int(fields["l"])
            key = (name, number, fields.get("n", ""), fields.get("o", ""))
            if kind == "user":
                covers[(name, fields.get("o", ""))] += count
                files.add(name)
                continue
            if kind not in ("line", "branch"):
                raise ParseError(f"unknown point type {kind!r} at {name}:{number}")
            if excluded(rules, sources, name, number):
                continue
            files.add(name)
            if kind == "line":
                lines[key] += count
            if kind == "branch" or fields.get("o", "") in ARMS:
                branches[key] += count
    except (OSError, ParseError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 1

    # Every source and every TK_COVER of rtl/ must be in the data
    rtl = os.path.join(args.root, "rtl")
    for entry in sorted(os.listdir(rtl)):
        if not entry.endswith(".sv"):
            continue
        name = "rtl/" + entry
        sources.line(name, 1)
        text = "\n".join(sources.cache[name])
        # A file of instances and plain assignments carries no point
        if name not in seen and re.search(r"\balways|\bfunction\b|\?", text):
            problems.append(f"{name} has no point in the data")
        for cover in re.findall(r"`TK_COVER\((\w+)", text):
            covers.setdefault((name, cover), 0)

    # Tests that reach each cover point
    reached = defaultdict(set)
    try:
        for test, paths in per_test.items():
            for path in paths:
                for fields, count in read_points(path):
                    if fields["t"] == "user" and count:
                        name = rtl_path(fields["f"])
                        if name:
                            reached[(name, fields.get("o", ""))].add(test)
                    elif fields["t"] == "covergroup" and count:
                        reached[("covergroup", fields.get("h", ""))].add(test)
    except (OSError, ParseError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 1

    # Per unit
    width = max(len(os.path.basename(name)) for name in files) if files else 10
    report.append(f"{'Unit':<{width}}  {'Lines':>15}  {'Branches':>15}  {'Cover points':>12}")
    totals = [0, 0, 0, 0, 0, 0]
    for name in sorted(files):
        line_pts = [count for key, count in lines.items() if key[0] == name]
        branch_pts = [count for key, count in branches.items() if key[0] == name]
        cover_pts = [count for key, count in covers.items() if key[0] == name]
        row = [sum(1 for c in line_pts if c), len(line_pts),
               sum(1 for c in branch_pts if c), len(branch_pts),
               sum(1 for c in cover_pts if c), len(cover_pts)]
        totals = [a + b for a, b in zip(totals, row)]
        report.append(
            f"{os.path.basename(name):<{width}}  "
            f"{row[0]:>5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}%  "
            f"{row[2]:>5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%  "
            f"{row[4]:>5}/{row[5]:<5}")
    report.append(
        f"{'block':<{width}}  "
        f"{totals[0]:>5}/{totals[1]:<5} {percent(totals[0], totals[1]):5.1f}%  "
        f"{totals[2]:>5}/{totals[3]:<5} {percent(totals[2], totals[3]):5.1f}%  "
        f"{totals[4]:>5}/{totals[5]:<5}")

    # Cover points and covergroup bins
    report.append("")
    report.append("Cover points")
    missed = []
    for key in sorted(covers):
        tests_hit = sorted(reached.get(key, ()))
        if not covers[key]:
            missed.append(f"{os.path.basename(key[0])} {key[1]}")
        report.append(f"  {os.path.basename(key[0]):<24} {key[1]:<24} {covers[key]:>10}  "
                      f"{' '.join(tests_hit) if tests_hit else '-'}")
    report.append("")
    report.append("Covergroup bins")
    bins = [key for key in groups if key.count(".") >= 2]
    for key in sorted(bins):
        tests_hit = sorted(reached.get(("covergroup", key), ()))
        if not groups[key]:
            missed.append(f"covergroup {key}")
        named = " ".join(tests_hit[:3]) + (f" and {len(tests_hit) - 3} more" if len(tests_hit) > 3 else "")
        report.append(f"  {key:<48} {groups[key]:>10}  {named or '-'}")
    if not bins:
        missed.append("covergroup: no bins in the data")

    # Exclusions and gaps
    report.append("")
    report.append("Exclusions")
    for rule in rules:
        report.append(f"  {rule['file']} | {rule['pattern']} | {rule['points']} points | "
                      f"{rule['reason']}")
        if not rule["points"]:
            problems.append(f"exclusion matches nothing: {rule['file']} | {rule['pattern']}")
    report.append("")
    report.append("Points not reached")
    for key in sorted(set(lines) | set(branches)):
        if not lines.get(key, 1) or not branches.get(key, 1):
            report.append(f"  {key[0]}:{key[1]} {key[3]}  {sources.line(key[0], key[1]).strip()}")

    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    report.append("")
    for problem in problems:
        report.append(f"problem: {problem}")
    for item in missed:
        report.append(f"not hit: {item}")
    verdicts["coverage-tests"] = ("PASS" if not problems else
                                  f"FAIL {len(problems)} runs or exclusions at fault")
    verdicts["coverage-lines"] = (
        f"{'PASS' if line_pct >= args.lines else 'FAIL'} {line_pct:.1f}% of lines, "
        f"target {args.lines:g}%")
    verdicts["coverage-branches"] = (
        f"{'PASS' if branch_pct >= args.branches else 'FAIL'} {branch_pct:.1f}% of branches, "
        f"target {args.branches:g}%")
    verdicts["coverage-points"] = (
        f"{'PASS' if not missed and covers else 'FAIL'} "
        f"{sum(1 for c in covers.values() if c)} of {len(covers)} cover points, "
        f"{sum(1 for k in bins if groups[k])} of {len(bins)} covergroup bins")
    for name, verdict in verdicts.items():
        report.append(f"TEST {name}: {verdict}")

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(line for line in report if not line.startswith("  ")))
    return 0


if __name__ == "__main__":
    sys.exit(main())
