#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line and branch coverage per RTL unit
# ============================================================================
import argparse
import os
import re
import sys
from collections import defaultdict

# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
# Code that only checks the design is excluded where it is guarded for
# simulation. The reasons are kept in the test plan (Coverage).
GUARD_BEGIN = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
GUARD_NEST = re.compile(r"^\s*`if(n?def)?\b")
GUARD_END = re.compile(r"^\s*`endif\b")
PROCESS = re.compile(r"^\s*always(_ff|_comb|_latch)?\b")


def guarded_lines(path):
    lines = set()
    depth = 0
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            if depth:
                lines.add(number)
                if GUARD_NEST.match(text):
                    depth += 1
                elif GUARD_END.match(text):
                    depth -= 1
            elif GUARD_BEGIN.match(text):
                lines.add(number)
                depth = 1
    return lines


# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
def list_files(list_path):
    files = []
    base = os.path.dirname(list_path)
    with open(list_path, encoding="utf-8") as listing:
        for text in listing:
            words = text.split("//")[0].split()
            if not words:
                continue
            if words[0] in ("-F", "-f"):
                files += list_files(os.path.join(base, words[1]))
            elif not words[0].startswith(("-", "+")):
                files.append(os.path.normpath(os.path.join(base, words[0])))
    return files


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------
# Each point is keyed by file, line, column and kind, so that the copies of
# one module and the runs of every test count as one point.
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = defaultdict(int)
    covers = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as database:
        for text in database:
            if not text.startswith("C "):
                continue
            match = POINT.match(text.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: unparsed line in {path}: {text.strip()}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") == "user":
                name = (os.path.normpath(fields.get("f", "")), fields.get("o", ""))
                covers[name] += int(match.group(2))
                continue
            try:
                key = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n", ""), fields.get("t", ""), fields.get("o", ""))
            except (KeyError, ValueError):
                sys.exit(f"coverage: point without file or line in {path}")
            points[key] = max(points[key], int(match.group(2)))
    return points, covers


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
# The test plan names each cover point in its table as ``c_name``.
PLAN_POINT = re.compile(r"``(c_\w+)``")


def plan_points(path):
    names = []
    with open(path, encoding="utf-8") as plan:
        for text in plan:
            for name in PLAN_POINT.findall(text):
                if name not in names:
                    names.append(name)
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root")
    parser.add_argument("database")
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", type=int, default=10)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--points", required=True)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    simulated = set()
    for listing in args.list:
        simulated.update(os.path.relpath(path, root) for path in list_files(os.path.join(root, listing)))
    units = sorted({path.split(os.sep)[1] for path in simulated if path.startswith("rtl" + os.sep)})

    guards = {path: guarded_lines(os.path.join(root, path)) for path in simulated}

    # A folder without an always block outside the guards has no points.
    processes = set()
    for path in simulated:
        with open(os.path.join(root, path), encoding="utf-8") as source:
            for number, text in enumerate(source, 1):
                if PROCESS.match(text) and number not in guards[path]:
                    processes.add(path.split(os.sep)[1])
    totals = defaultdict(lambda: [0, 0])
    kinds = defaultdict(lambda: [0, 0])
    excluded = 0
    missed = defaultdict(list)
    # The top-level builds name the sources by absolute path and the unit
    # builds by path from the root, so points join once both are relative.
    points, covers = read_points(args.database)
    joined = defaultdict(int)
    for (path, line, column, kind, comment), count in points.items():
        path = os.path.relpath(os.path.join(root, path), root)
        key = (path, line, column, kind, comment)
        joined[key] = max(joined[key], count)
    for (path, line, _, kind, _), count in joined.items():
        if path not in simulated:
            continue
        if line in guards[path]:
            excluded += 1
            continue
        unit = path.split(os.sep)[1]
        hit = count > 0
        for entry in (totals[unit], totals["total"], kinds[kind or "other"]):
            entry[0] += hit
            entry[1] += 1
        if not hit:
            missed[path].append(line)

    # ------------------------------------------------------------------------
    # Summary
    # ------------------------------------------------------------------------
    status = 0
    print(f"{'unit':<12} {'hit':>7} {'points':>7} {'percent':>8}")
    for unit in units + ["total"]:
        hit, count = totals[unit]
        if not count and unit in processes | {"total"}:
            print(f"{unit:<12} no coverage points")
            status = 1
            continue
        if not count:
            print(f"{unit:<12} {0:>7} {0:>7}  no always block")
            continue
        percent = 100.0 * hit / count
        flag = "" if percent >= args.target else "  below target"
        if percent < args.target:
            status = 1
        print(f"{unit:<12} {hit:>7} {count:>7} {percent:>7.1f}%{flag}")
    print(f"excluded     {excluded:>7} points in simulation-only code")
    print("points by kind: " + ", ".join(f"{kind} {hit}/{count}" for kind, (hit, count) in sorted(kinds.items())))

    # ------------------------------------------------------------------------
    # Largest uncovered regions
    # ------------------------------------------------------------------------
    # Missed lines closer than five apart join one region.
    regions = []
    for path, lines in missed.items():
        lines.sort()
        first = last = lines[0]
        size = 0
        for line in lines:
            if line - last > 5:
                regions.append((size, path, first, last))
                first, size = line, 0
            last = line
            size += 1
        regions.append((size, path, first, last))
    print(f"largest uncovered regions (missed points, file, lines)")
    for size, path, first, last in sorted(regions, key=lambda region: (-region[0], region[1], region[2]))[: args.uncovered]:
        print(f"  {size:>4}  {path}:{first}-{last}")

    total_hit, total_count = totals["total"]
    if any(count and 100.0 * hit / count < args.target for hit, count in totals.values()):
        print(f"coverage below the {args.target:.0f} % target")
        status = 1

    # ------------------------------------------------------------------------
    # Cover points of the test plan
    # ------------------------------------------------------------------------
    points_file = os.path.relpath(os.path.abspath(args.points), root)
    counts = {}
    for (path, name), count in covers.items():
        if os.path.relpath(os.path.join(root, path), root) == points_file:
            counts[name] = counts.get(name, 0) + count
    planned = plan_points(os.path.join(root, args.plan))
    print(f"cover points ({len(planned)} in the test plan)")
    if not planned:
        print("  the test plan names no cover point")
        status = 1
    missed_points = 0
    for name in planned:
        if name not in counts:
            print(f"  {name:<24} not in the database")
            missed_points += 1
        elif counts[name] == 0:
            print(f"  {name:<24} missed")
            missed_points += 1
        else:
            print(f"  {name:<24} hit {counts[name]:>10}")
    for name in sorted(set(counts) - set(planned)):
        print(f"  {name:<24} not in the test plan")
        missed_points += 1
    if missed_points:
        print(f"{missed_points} cover points missed or unplanned")
        status = 1
    else:
        print(f"every cover point hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
