#!/usr/bin/env python3
# =============================================================================
# pnr_table.py  Table of layout results per unit
# =============================================================================
"""Reads the sign-off figures and router DRC report of each unit's layout and
prints one table row per unit. Fails on a missing report or figure, on a line
it cannot parse, and on a unit that misses sign-off."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area_um2", "utilization_pct"] + [
    f"{check}_slack_ps_{corner}" for corner in CORNERS for check in ("setup", "hold")
] + ["unrouted_nets"]

# Lines of the router's DRC report other than the header of each violation
DRC_DETAIL = re.compile(r"^\s*(srcs:|bbox\s*=|congestion information:|comment:|layer:)")
DRC_HEADER = re.compile(r"^\s*violation type:")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\w+) (-?[0-9]+(?:\.[0-9]+)?)", line.strip())
        if not match or match.group(1) not in FIGURES:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        figures[match.group(1)] = float(match.group(2))
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_HEADER.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default="build/pnr", help="folder holding one layout folder per unit")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("units", nargs="+", help="top module of each unit")
    args = parser.parse_args()

    header = ("unit", "cells", "macros", "area um2", "util %",
              "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "unrouted", "result")
    rows = []
    failed = []
    for unit in args.units:
        reports = Path(args.root) / unit / "reports" / args.platform / unit / "base"
        try:
            figures = read_signoff(reports / "6_signoff.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"pnr_table: {unit}: {error}", file=sys.stderr)
            rows.append((unit,) + ("-",) * 10 + ("no report",))
            failed.append(unit)
            continue

        slacks = [figures[f"{check}_slack_ps_{corner}"] for corner in CORNERS for check in ("setup", "hold")]
        passed = drc == 0 and figures["unrouted_nets"] == 0 and min(slacks) >= 0
        if not passed:
            failed.append(unit)
        rows.append((unit, f"{figures['cells']:.0f}", f"{figures['macros']:.0f}",
                     f"{figures['area_um2']:.0f}", f"{figures['utilization_pct']:.1f}")
                    + tuple(f"{slack:+.0f}" for slack in slacks)
                    + (str(drc), f"{figures['unrouted_nets']:.0f}", "met" if passed else "missed"))

    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) if column else str(value).ljust(width)
                        for column, (value, width) in enumerate(zip(row, widths))))
    print("slack in ps, WC is the slow corner and BC the fast one")

    if failed:
        print(f"pnr_table: FAILED, {' '.join(failed)}")
        return 1
    print("pnr_table: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
