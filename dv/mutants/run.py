#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the mutant table.

Each row is applied to its own copy of the working tree under
build/mutants/<id>/ and the row's make target is run there. A failing test
kills the mutant. A copy that does not build, or whose line no longer holds
the old text, is no kill and is reported as such. A row whose target is a
mutant-equiv or mutant-reset-equiv proof is handled when the proof passes,
because no test can observe its fault. The run passes when every mutant is
killed, proved equivalent or waived.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HANDLED = ("killed", "equivalent")
PROOFS = ("mutant-equiv-", "mutant-reset-equiv-")
BUILD_MARKERS = ("FAIL build", "build failed", "FAIL build,", "%Error")


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split("\n")
    for name in files:
        if not name or name.startswith("build/"):
            continue
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(destination, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)


def apply(copy, row):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it; the row follows its text, taking the
        # occurrence nearest the recorded line
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        index = min(matches, key=lambda n: abs(n - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_one(row, timeout):
    copy = os.path.join(ROOT, "build", "mutants", f"m{int(row['id']):02d}")
    copy_tree(copy)
    if not apply(copy, row):
        return row, "gone", "line no longer holds the old text"
    results = os.path.join(copy, "build", "results")
    env = dict(os.environ, RESULTS_DIR=results, MUTANT_RUN="1", MUTANT_GOLD=ROOT)
    try:
        subprocess.run(["make", "--no-print-directory", "-C", copy, row["test"],
                        f"RESULTS_DIR={results}"], env=env, capture_output=True,
                       text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", f"wall-clock limit {timeout} s"
    verdicts = []
    if os.path.isdir(results):
        for name in sorted(os.listdir(results)):
            if name.endswith(".result"):
                with open(os.path.join(results, name)) as handle:
                    verdicts.append(handle.read().strip())
    # Drop the copy's models and sources once read, keeping only its results,
    # because 40 copies of the built tree fill a small disk
    for name in os.listdir(copy):
        path = os.path.join(copy, name)
        if name != "build":
            shutil.rmtree(path) if os.path.isdir(path) else os.remove(path)
    build = os.path.join(copy, "build")
    for name in os.listdir(build) if os.path.isdir(build) else []:
        if name != "results":
            shutil.rmtree(os.path.join(build, name), ignore_errors=True)
    if not verdicts:
        return row, "no-result", "the test left no verdict"
    # A test on the known-issue list fails without the mutant too, so its
    # failure is no kill
    known = [v for v in verdicts if v.startswith("KNOWN")]
    if known:
        return row, "known-issue", known[0]
    failed = [v for v in verdicts if v.startswith("FAIL")]
    if row["test"].startswith(PROOFS):
        if failed:
            return row, "not-proved", failed[0]
        return row, "equivalent", verdicts[-1]
    if not failed:
        return row, "survived", verdicts[-1]
    if any(marker in failed[0] for marker in BUILD_MARKERS):
        return row, "no-build", failed[0]
    return row, "killed", failed[0]


def last_time(test):
    results = os.environ.get("RESULTS_DIR", os.path.join(ROOT, "build", "results"))
    try:
        with open(os.path.join(results, f"{test}.time")) as handle:
            return int(handle.read().split()[0])
    except (OSError, ValueError, IndexError):
        return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "table.csv"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]

    # Top-level rows build the whole design and take longest, so they start
    # first. The unit rows follow, longest test first by the times that the
    # last run in this tree recorded, and fill the other workers meanwhile.
    order = sorted(rows, key=lambda r: (not r["test"].startswith("mutant-top"),
                                        -last_time(r["test"]), int(r["id"])))

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = dict((r["id"], (r, o, d)) for r, o, d in
                    pool.map(lambda r: run_one(r, args.timeout), order))
        for row, outcome, detail in (done[r["id"]] for r in rows):
            waived = bool(row.get("waiver", "").strip())
            print(f"mutant {row['id']:>2} {row['file']}:{row['line']} {row['operator']:<18} "
                  f"{outcome}{' (waived)' if waived and outcome not in HANDLED else ''}  {detail}")
            outcomes.append((row, outcome, waived))

    bad = [row["id"] for row, outcome, waived in outcomes if outcome not in HANDLED and not waived]
    killed = sum(1 for _, outcome, _ in outcomes if outcome == "killed")
    equivalent = sum(1 for _, outcome, _ in outcomes if outcome == "equivalent")
    print(f"{killed} of {len(outcomes)} mutants killed, {equivalent} proved equivalent")
    if bad:
        print(f"TEST mutants: FAIL not killed: {' '.join(bad)}")
        return 1
    print("TEST mutants: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
