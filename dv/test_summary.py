#!/usr/bin/env python3
# ============================================================================
# test_summary.py : test results against the known issues list
# ============================================================================
"""Print one line per test and the closing count, and exit 1 on a failure.

A test named in the first column of the README's known issues table that
fails is an expected failure. It is counted as skipped, not failed.
With --known README, print only those test names, one a line.
"""

import re
import sys
from pathlib import Path

HEADING = re.compile(r"^\s*(#+\s*)?(\d+(\.\d+)*\.?\s+)?known issues\s*$", re.I)
UNDERLINE = re.compile(r"^([=\-~^\"'`#*+:.])\1{2,}\s*$")
FIRST_CELL = re.compile(r"^\s*(\|\s*|\*\s+-\s+|-\s+)?``?([A-Za-z0-9_./-]+)``?")


def known_issues(readme):
    """Test names in the first column of the known issues table."""
    names = set()
    if not readme.is_file():
        return names
    lines = readme.read_text(encoding="utf-8").splitlines()
    inside = False
    for number, line in enumerate(lines):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if HEADING.match(line):
            inside = True
            continue
        if inside:
            heading_rst = UNDERLINE.match(following) and line.strip() and \
                not line.lstrip().startswith(("|", "+", "=", "-"))
            if heading_rst or line.startswith("#"):
                break
            match = FIRST_CELL.match(line)
            if match:
                names.add(match.group(2))
    return names


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--known":
        for name in sorted(known_issues(Path(sys.argv[2]))):
            print(name)
        return 0
    results_dir = Path(sys.argv[1])
    readme = Path(sys.argv[2]) if len(sys.argv) > 2 else Path("README.rst")
    expected = known_issues(readme)

    passed = failed = skipped = 0
    for result in sorted(results_dir.rglob("*.result")):
        name = result.stem
        words = result.read_text(encoding="utf-8").strip() or "fail no result"
        status, _, reason = words.partition(" ")
        log = result.with_suffix(".log")
        if status == "pass":
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in expected else ""
            print(f"pass    {name}{note}")
        elif name in expected:
            skipped += 1
            print(f"xfail   {name}  ({status} {reason}, known issue, log {log})")
        else:
            failed += 1
            print(f"FAIL    {name}  ({status} {reason}, log {log})")

    if skipped:
        print(f"{skipped} expected failures from the known issues list are counted as skipped")
    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    print(line)
    return 1 if failed or passed + skipped == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
