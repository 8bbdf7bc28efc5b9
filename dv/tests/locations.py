#!/usr/bin/env python3
# =============================================================================
# locations.py  Table of where each listed test runs
# =============================================================================

import argparse
import sys
from pathlib import Path

# make test runs both the CI selection and the coverage selections, in builds
# with coverage counters, and make coverage reports on that data
SELECTIONS = (
    ("make test", ["dv/tests/ci.select"]),
    ("make test (coverage selection)", ["dv/coverage/units.select", "dv/coverage/top.select"]),
    ("make test-team-sim", ["dv/tests/team_sim.select"]),
)


def names(path):
    chosen = []
    for line in path.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields:
            chosen.append(fields[0])
    return chosen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--counts", action="store_true", help="print the counts only")
    args = parser.parse_args()
    root = Path(args.root)

    # Every test of every list, in list order
    tests = []
    for path in sorted((root / "dv/tests").glob("*.list")):
        if path.name == "known_fail.list":
            continue
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if fields:
                tests.append((fields[0], fields[1]))
    listed = {name for name, _ in tests}

    where = {name: [] for name in listed}
    for label, files in SELECTIONS:
        for file in files:
            for name in names(root / file):
                if name not in listed:
                    sys.exit(f"{file} names {name}, which is in no list")
                if label not in where[name]:
                    where[name].append(label)
    for name in where:
        if not where[name]:
            where[name].append("make regress only")

    if args.counts:
        for label in [label for label, _ in SELECTIONS] + ["make regress only"]:
            count = sum(1 for name, _ in tests if label in where[name])
            print(f"{label:32} {count}")
        print(f"{'every list (make regress)':32} {len(tests)}")
        return 0

    rows = [(name, top, ", ".join(where[name])) for name, top in tests]
    header = ("test", "testbench", "runs in")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(3)]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)
    return 0


if __name__ == "__main__":
    sys.exit(main())
