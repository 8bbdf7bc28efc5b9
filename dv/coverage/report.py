#!/usr/bin/env python3
# =============================================================================
# report.py  Line, branch and cover point report of the RTL
# =============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

BRANCH_KINDS = ("if", "else", "elsif", "case", "cond_then", "cond_else")
POINT_KINDS = ("all", "line", "default", "cover") + BRANCH_KINDS


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage .dat files")
    parser.add_argument("--root", default=".")
    parser.add_argument("--filelist", default="rtl/dgv_top.f", help="file list of the shipped design")
    parser.add_argument("--units", default="dv/coverage/units.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--summary", default="", help="test summary whose tests must each leave data")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--missed", default="", help="file for the list of missed points")
    return parser.parse_args()


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

class Point:
    def __init__(self, file, line, column, kind, comment, span):
        self.file = file
        self.line = line
        self.column = column
        self.kind = kind
        self.comment = comment
        self.span = span
        self.count = 0

    def lines(self):
        return {self.line} | self.span

    def is_branch(self):
        # A case item is recorded as a line point, but it is a branch of its case
        return self.kind == "branch" or (self.kind == "line" and self.comment == "case")


def parse_span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_data(paths, errors):
    """Points summed over tests and over instances of the same source line."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in paths:
        if not Path(path).exists():
            errors.append(f"{path}: coverage data missing")
            continue
        for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
            if not text.strip() or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                errors.append(f"{path}:{number}: line not understood")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            file = re.sub(r"^.*/(?=(rtl|dv)/)", "", fields.get("f", ""))
            kind = fields.get("t", "")
            comment = fields.get("o", "")
            line = int(fields.get("l", "0"))
            column = fields.get("n", "")
            key = (file, line, column, kind, comment)
            if key not in points:
                points[key] = Point(file, line, column, kind, comment, parse_span(fields.get("S", "")))
            points[key].count += int(match.group(2))
    return list(points.values())


def check_tests(summary, errors, notes):
    """Every test that passed must have left its data beside its log."""
    path = Path(summary)
    if not path.exists():
        errors.append(f"{summary}: test summary missing")
        return
    tests = 0
    for text in path.read_text().splitlines()[1:]:
        fields = text.split()
        if len(fields) < 7 or not fields[-1].endswith(".log"):
            continue
        tests += 1
        data = Path(fields[-1]).with_suffix(".dat")
        if data.exists():
            continue
        # A simulation that stops on an error writes no data
        if fields[4] == "KNOWN-FAIL":
            notes.append(f"{fields[1]}: known failure, no coverage data")
        else:
            errors.append(f"{fields[1]}: {fields[4]} with no coverage data ({data})")
    if tests == 0:
        errors.append(f"{summary}: no tests")


# -----------------------------------------------------------------------------
# Design files and units
# -----------------------------------------------------------------------------

def flatten(root, filelist, seen=None):
    seen = seen if seen is not None else set()
    path = root / filelist
    if path in seen or not path.exists():
        return []
    seen.add(path)
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if line.startswith(("-f ", "-F ")):
            files += flatten(root, line[3:].strip(), seen)
        elif line and not line.startswith(("-", "+")):
            files.append(line)
    return files


def read_units(root, path, files, errors):
    """Unit of each file; the first unit with a matching pattern takes it."""
    full = root / path
    if not full.exists():
        errors.append(f"{path}: unit list missing")
        return {}, []
    rules = []
    for text in full.read_text().splitlines():
        fields = text.split("#", 1)[0].split()
        if fields:
            rules.append((fields[0], fields[1:]))
    unit_of = {}
    for file in files:
        name = Path(file).name
        unit = next((u for u, patterns in rules if any(fnmatch.fnmatch(name, p) for p in patterns)),
                    None)
        if unit is None:
            errors.append(f"{file}: in no unit of {path}")
        else:
            unit_of[file] = unit
    return unit_of, [u for u, _ in rules]


def has_logic(path):
    """Only procedural code has points, so an interface of signals and assigns has none.

    The simulator places a function's points at its branches, and a function of
    plain assignments runs inside its caller's points, so it has none of its own.
    """
    text = re.sub(r"//.*", "", path.read_text())
    if re.search(r"\b(always\w*|task|initial)\b", text):
        return True
    bodies = re.findall(r"\bfunction\b(.*?)\bendfunction\b", text, re.S)
    return any(re.search(r"\b(if|case\w*)\b|\?", body) for body in bodies)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

class Exclusion:
    def __init__(self, where, file, kind, text, reason):
        self.where = where
        self.file = file
        self.kind = kind
        self.text = text
        self.reason = reason
        self.used = 0

    def matches(self, point, source_lines):
        if point.file != self.file:
            return False
        if self.kind == "cover":
            return point.kind == "user" and point.comment == self.text
        if point.kind == "user" or point.line not in source_lines:
            return False
        if self.kind in ("all", "default"):
            return True
        if self.kind == "line":
            return not point.is_branch()
        return point.is_branch() and point.comment == self.kind


def read_exclusions(root, path, errors):
    """Lines of "file | point | source text | reason"; the text picks the line."""
    exclusions = []
    full = root / path
    if not full.exists():
        errors.append(f"{path}: exclusion list missing")
        return exclusions
    for number, text in enumerate(full.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        parts = [part.strip() for part in text.split(" | ", 2)]
        if len(parts) < 3 or " | " not in parts[2]:
            errors.append(f"{where}: expected file | point | source text | reason")
            continue
        source, reason = [part.strip() for part in parts[2].rsplit(" | ", 1)]
        if parts[1] not in POINT_KINDS:
            errors.append(f"{where}: point must be one of {', '.join(POINT_KINDS)}")
        elif not reason:
            errors.append(f"{where}: an exclusion needs a reason")
        elif not (root / parts[0]).exists():
            errors.append(f"{where}: no file {parts[0]}")
        else:
            exclusions.append(Exclusion(where, parts[0], parts[1], source, reason))
    return exclusions


def source_lines_of(root, exclusion):
    """Lines the text is on; for a default, the default item of each case it heads."""
    path = root / exclusion.file
    if exclusion.kind == "cover" or not path.exists():
        return set()
    text = path.read_text().splitlines()
    wanted, _, occurrence = exclusion.text.rpartition(" #")
    if not (wanted and occurrence.isdigit()):
        wanted, occurrence = exclusion.text, ""
    lines = [number for number, line in enumerate(text, 1) if wanted in line]
    if occurrence:
        lines = lines[int(occurrence) - 1:int(occurrence)]
    lines = set(lines)
    if exclusion.kind != "default":
        return lines
    defaults = set()
    for number in lines:
        indent = len(text[number - 1]) - len(text[number - 1].lstrip())
        for index in range(number, len(text)):
            line = text[index]
            depth = len(line) - len(line.lstrip())
            if line.strip().startswith("endcase") and depth == indent:
                break
            if line.strip().startswith("default") and depth == indent + 2:
                defaults.add(index + 1)
                break
    return defaults


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

class Figures:
    def __init__(self):
        self.lines = self.lines_hit = self.branches = self.branches_hit = 0
        self.excluded_lines = self.excluded_branches = 0

    def add(self, other):
        for name in vars(self):
            setattr(self, name, getattr(self, name) + getattr(other, name))

    def line_share(self):
        return share(self.lines_hit, self.lines)

    def branch_share(self):
        return share(self.branches_hit, self.branches)

    def below(self, minimum):
        return self.line_share() < minimum or self.branch_share() < minimum

    def row(self, name, width):
        return (f"{name:{width}} {self.lines:6} {self.lines_hit:6} {self.line_share():6.1f}% "
                f"{self.branches:8} {self.branches_hit:6} {self.branch_share():6.1f}% "
                f"{self.excluded_lines:6} {self.excluded_branches:6}")


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_hits(points):
    """A line is hit when a line or branch point over it is."""
    hits = {}
    for point in points:
        if point.kind == "user":
            continue
        for line in point.lines():
            hits[line] = hits.get(line, False) or point.count > 0
    return hits


def header(name, width):
    return (f"{name:{width}} {'lines':>6} {'hit':>6} {'line %':>7} {'branches':>8} {'hit':>6} "
            f"{'br. %':>7} {'ex. l':>6} {'ex. b':>6}")


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    args = parse_args()
    root = Path(args.root).resolve()
    errors = []
    notes = []

    points = read_data(args.data, errors)
    if args.summary:
        check_tests(args.summary, errors, notes)
    shipped = [f for f in flatten(root, args.filelist) if f.startswith("rtl/")]
    if not shipped:
        errors.append(f"{args.filelist}: no RTL files")
    unit_of, units = read_units(root, args.units, shipped, errors)
    exclusions = read_exclusions(root, args.exclusions, errors)

    # Lines and branches of the shipped files, cover properties of any RTL file
    code = [p for p in points if p.kind != "user" and p.file in unit_of]
    covers = [p for p in points if p.kind == "user" and p.file.startswith("rtl/")]
    measured = {p.file for p in code} | {p.file for p in covers}

    kept = []
    removed = []
    waived = set()
    matched_lines = {id(e): source_lines_of(root, e) for e in exclusions}
    for point in code + covers:
        rule = next((e for e in exclusions if e.matches(point, matched_lines[id(e)])), None)
        if rule is None:
            kept.append(point)
            continue
        rule.used += 1
        if point.kind == "user":
            waived.add(id(point))
            kept.append(point)
        else:
            removed.append(point)
        if point.count > 0:
            errors.append(f"{rule.where}: excludes {point.file}:{point.line} ({point.comment}),"
                          f" which was hit {point.count} times")
    for rule in exclusions:
        if rule.used == 0:
            state = "a measured file" if rule.file in measured else "a file that no test measured"
            errors.append(f"{rule.where}: matches no coverage point of {rule.file}, {state}")

    by_file = defaultdict(list)
    removed_by_file = defaultdict(list)
    for point in kept:
        by_file[point.file].append(point)
    for point in removed:
        removed_by_file[point.file].append(point)

    # Per file
    file_figures = {}
    missed = []
    unmeasured = []
    no_code = []
    for file in shipped:
        if file not in unit_of:
            continue
        points_here = [p for p in by_file[file] if p.kind != "user"]
        if not points_here and not removed_by_file[file]:
            if (root / file).exists() and has_logic(root / file):
                unmeasured.append(file)
            else:
                no_code.append(Path(file).name)
            continue
        figures = Figures()
        hits = line_hits(points_here)
        all_lines = set(line_hits(points_here + removed_by_file[file]))
        branches = [p for p in points_here if p.is_branch()]
        figures.lines = len(hits)
        figures.lines_hit = sum(hits.values())
        figures.branches = len(branches)
        figures.branches_hit = sum(1 for b in branches if b.count > 0)
        figures.excluded_lines = len(all_lines - set(hits))
        figures.excluded_branches = sum(1 for p in removed_by_file[file] if p.is_branch())
        file_figures[file] = figures
        missed += [(file, line, "line", "") for line, hit in hits.items() if not hit]
        missed += [(file, b.line, b.comment, b.column) for b in branches if b.count == 0]

    # Per unit and overall
    unit_figures = {unit: Figures() for unit in units}
    for file, figures in file_figures.items():
        unit_figures[unit_of[file]].add(figures)
    total = Figures()
    for figures in unit_figures.values():
        total.add(figures)

    width = 12
    print(f"Lines and branches of {args.filelist} by unit, after exclusions")
    print(header("unit", width))
    low_units = []
    for unit in units:
        figures = unit_figures[unit]
        if figures.lines == 0 and figures.branches == 0:
            continue
        below = figures.below(args.minimum)
        if below:
            low_units.append(unit)
        print(figures.row(unit, width) + ("  BELOW" if below else ""))
    total_below = total.below(args.minimum)
    print(total.row("all units", width) + ("  BELOW" if total_below else ""))

    width = 36
    print()
    print("Lines and branches by file")
    print(header("file", width))
    for file in shipped:
        if file in file_figures:
            figures = file_figures[file]
            mark = "  below" if figures.below(args.minimum) else ""
            print(figures.row(file, width) + mark)
    for file in unmeasured:
        print(f"{file:{width}} not measured")
        errors.append(f"{file}: no coverage point, so no test built it")
    if no_code:
        print(f"Without procedural code, so without points: {', '.join(no_code)}")

    # Cover properties of the checkers and cover modules
    covers = sorted((p for p in kept if p.kind == "user"), key=lambda p: (p.file, p.line))
    unhit = [p for p in covers if p.count == 0 and id(p) not in waived]
    print()
    print(f"{'cover point':36} {'file':36} {'count':>10}")
    for point in covers:
        if id(point) in waived:
            mark = "  waived"
        else:
            mark = "" if point.count else "  MISSED"
        print(f"{point.comment:36} {point.file:36} {point.count:10}{mark}")
    print(f"{len(covers) - len(unhit) - len(waived)} of {len(covers)} cover points hit, "
          f"{len(waived)} waived")
    if not covers:
        errors.append("no cover point was measured")
    missed += [(p.file, p.line, "cover " + p.comment, "") for p in unhit]

    if args.missed:
        sources = {}
        with open(args.missed, "w") as out:
            for file, line, what, column in sorted(missed, key=lambda m: (m[0], m[1])):
                if file not in sources:
                    path = root / file
                    sources[file] = path.read_text().splitlines() if path.exists() else []
                text = sources[file][line - 1].strip() if 0 < line <= len(sources[file]) else ""
                out.write(f"{file}:{line}  {what}{'@' + column if column else ''}  {text}\n")

    print()
    for note in notes:
        print(f"coverage: {note}")
    for error in errors:
        print(f"coverage: {error}")
    if errors:
        print(f"coverage: FAILED, {len(errors)} errors")
        return 1
    if low_units or total_below or unhit:
        below = ", ".join(low_units + (["all units"] if total_below else [])) or "none"
        print(f"coverage: FAILED, below {args.minimum:g}%: {below}; {len(unhit)} cover points missed")
        return 1
    print(f"coverage: passed, every unit at {args.minimum:g}% or more and every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
