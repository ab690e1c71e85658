#!/usr/bin/env python3
# =============================================================================
# reduce_pkg.py : package copy with reduced sizes for the proofs
# =============================================================================
import re
import sys


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: reduce_pkg.py PACKAGE OUTPUT NAME=VALUE...")
    source, target = sys.argv[1], sys.argv[2]
    text = open(source).read()
    for setting in sys.argv[3:]:
        name, value = setting.split("=", 1)
        pattern = re.compile(r"(localparam\s+int\s+unsigned\s+" + name + r"\s*=\s*)(\d+)(\s*;)")
        text, count = pattern.subn(lambda m: m.group(1) + value + m.group(3), text)
        # A renamed or removed constant must stop the proof, not run it at full size
        if count != 1:
            sys.exit(f"reduce_pkg.py: {name} found {count} times in {source}")
    with open(target, "w") as out:
        out.write(text)


if __name__ == "__main__":
    main()
