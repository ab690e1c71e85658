#!/usr/bin/env python3
# =============================================================================
# logic_lines.py : lines of logic of every RTL module
# =============================================================================
"""Count the lines of logic of each RTL file and fail past the split limit.

Lines of logic are counted as for the mutant draw: code lines without
comments, assertions, preprocessor lines and declarations (module, import,
parameter, port, logic, typedef and for lines).
"""
import glob
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import draw  # noqa: E402

SPLIT_LIMIT = 600


def main():
    files = sorted(glob.glob(os.path.join(ROOT, "rtl", "*.sv")))
    if not files:
        print("TEST lint-size: FAIL no RTL files found")
        return 1
    counts = [(len(draw.logic_lines(path)), os.path.relpath(path, ROOT)) for path in files]
    for count, path in sorted(counts, reverse=True)[:5]:
        print(f"{count:5d}  {path}")
    over = [(count, path) for count, path in counts if count > SPLIT_LIMIT]
    for count, path in over:
        print(f"{path}: {count} lines of logic, limit {SPLIT_LIMIT}")
    verdict = "FAIL files past the limit" if over else "PASS"
    print(f"TEST lint-size: {verdict}")
    return 1 if over else 0


if __name__ == "__main__":
    sys.exit(main())
