#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures of every unit, one table
# ============================================================================
"""Print the sign-off figures of each layout under build/pnr.

Usage: pnr_report.py PNR_DIR UNIT...

Every layout named gets a row. A missing report or a line that cannot be
read fails the run, and so does a layout that misses a target.
"""

import re
import sys
from pathlib import Path

SIGNOFF_KEYS = {
    "setup_ws_slow_ps": float,
    "setup_tns_slow_ps": float,
    "hold_ws_fast_ps": float,
    "setup_ws_fast_ps": float,
    "hold_ws_slow_ps": float,
    "unrouted_nets": int,
    "wire_length_um": float,
    "core_area_um2": float,
    "die_area_um2": float,
    "utilization_pct": float,
    "cells": int,
    "macros": int,
    "drc_violations": int,
    "drc_at_macros": int,
}

COLUMNS = [
    ("unit", "unit", "{}"),
    ("setup_ws_slow_ps", "setup WC", "{:.1f}"),
    ("setup_tns_slow_ps", "TNS WC", "{:.0f}"),
    ("setup_ws_fast_ps", "setup BC", "{:.1f}"),
    ("hold_ws_slow_ps", "hold WC", "{:.1f}"),
    ("hold_ws_fast_ps", "hold BC", "{:.1f}"),
    ("unrouted_nets", "unrouted", "{}"),
    ("drc", "DRC", "{}"),
    ("drc_at_macros", "at macros", "{}"),
    ("core_area_um2", "core um2", "{:.0f}"),
    ("die_area_um2", "die um2", "{:.0f}"),
    ("utilization_pct", "util %", "{:.1f}"),
    ("cells", "cells", "{}"),
    ("macros", "macros", "{}"),
    ("wire_length_um", "wire um", "{:.0f}"),
    ("power_mw", "power mW", "{:.1f}"),
    ("wall_s", "time s", "{}"),
]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def signoff(path):
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != 2:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        key, value = words
        try:
            figures[key] = float(value)
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    for key, kind in SIGNOFF_KEYS.items():
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
        figures[key] = kind(figures[key])
    return figures


def drc_count(path):
    # The router lists one entry per violation, each opened by its type.
    text = read(path)
    entries = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    leftover = [line for line in text.splitlines() if line.strip()]
    if entries == 0 and leftover:
        raise ReportError(f"{path}: text but no violation entries")
    return entries


def power_mw(path):
    for line in read(path).splitlines():
        words = line.split()
        if words and words[0] == "Total" and len(words) >= 5:
            try:
                return float(words[4]) * 1e3
            except ValueError:
                break
    raise ReportError(f"{path}: no total power line")


def wall_seconds(path):
    # Seconds of synthesis and layout, a dash for a layout run without them
    if not path.is_file():
        return "-"
    total = 0
    for line in path.read_text().splitlines():
        match = re.match(r"^(synthesis|layout) (\d+) s", line)
        if match:
            total += int(match.group(2))
    return str(total)


def unit_figures(pnr_dir, unit):
    reports = pnr_dir / unit / "reports" / "asap7" / unit / "base"
    figures = signoff(reports / "6_signoff.rpt")
    figures["drc"] = drc_count(reports / "5_route_drc.rpt")
    if figures["drc"] != figures["drc_violations"]:
        raise ReportError(f"{reports}: router report and sign-off count differ")
    figures["power_mw"] = power_mw(reports / "6_signoff_power.rpt")
    figures["unit"] = unit
    figures["wall_s"] = wall_seconds(pnr_dir / unit / "times.txt")
    return figures


def misses(figures):
    found = []
    for key, name in (("setup_ws_slow_ps", "setup WC"), ("setup_ws_fast_ps", "setup BC"),
                      ("hold_ws_slow_ps", "hold WC"), ("hold_ws_fast_ps", "hold BC")):
        if figures[key] < 0:
            found.append(name)
    if figures["unrouted_nets"] > 0:
        found.append("unrouted nets")
    if figures["drc"] > 0:
        found.append("DRC")
    return found


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    pnr_dir = Path(argv[1])
    rows = []
    table = []
    failed = []
    for unit in argv[2:]:
        try:
            row = unit_figures(pnr_dir, unit)
        except ReportError as error:
            failed.append(f"{unit}: {error}")
            table.append([unit, "no figures"] + [""] * (len(COLUMNS) - 2))
            continue
        rows.append(row)
        table.append([form.format(row[key]) for key, _, form in COLUMNS])

    widths = [max([len(title), 9] + [len(cells[index]) for cells in table])
              for index, (_, title, _) in enumerate(COLUMNS)]
    print("  ".join(title.rjust(width) for (_, title, _), width in zip(COLUMNS, widths)))
    for cells in table:
        print("  ".join(cell.rjust(width) for cell, width in zip(cells, widths)))

    print("setup and hold at the slow (WC) and fast (BC) corners, 480 MHz, power at WC")
    for row in rows:
        missed = misses(row)
        if missed:
            failed.append(f"{row['unit']}: target missed ({', '.join(missed)})")
        else:
            print(f"{row['unit']}: every target met")
    for line in failed:
        print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
