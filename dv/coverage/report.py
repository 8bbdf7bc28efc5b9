#!/usr/bin/env python3
# =============================================================================
# report.py  Line, branch and cover point report of the RTL
# =============================================================================

import argparse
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
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--missed", default="", help="file for the list of missed points")
    parser.add_argument("--files", default="", help="regular expression of the files to report")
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


def read_data(paths):
    """Points summed over tests and over instances of the same source line."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in paths:
        for text in Path(path).read_text(errors="replace").splitlines():
            match = pattern.match(text)
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            file = re.sub(r"^.*/(?=(rtl|dv)/)", "", fields.get("f", ""))
            kind = fields.get("t", "")
            comment = fields.get("o", "")
            line = int(fields.get("l", "0"))
            column = fields.get("n", "")
            if kind == "user":
                comment = fields.get("h", comment).rsplit(".", 1)[-1]
                for code, text in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                    comment = comment.replace(code, text)
            key = (file, line, column, kind, comment)
            if key not in points:
                points[key] = Point(file, line, column, kind, comment, parse_span(fields.get("S", "")))
            points[key].count += int(match.group(2))
    return list(points.values())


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


def read_exclusions(root, path):
    """Lines of "file | point | source text | reason"; the text picks the line."""
    exclusions = []
    errors = []
    full = root / path
    if not full.exists():
        return exclusions, errors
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
        else:
            exclusions.append(Exclusion(where, parts[0], parts[1], source, reason))
    return exclusions, errors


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
# Report
# -----------------------------------------------------------------------------

def summarize(points):
    """Lines and branches of one file; a line is hit when a point over it is."""
    line_hits = {}
    for point in points:
        if point.kind == "user":
            continue
        for line in point.lines():
            line_hits[line] = line_hits.get(line, False) or point.count > 0
    branches = [point for point in points if point.is_branch()]
    return line_hits, branches


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    root = Path(args.root).resolve()
    points = read_data(args.data)
    exclusions, errors = read_exclusions(root, args.exclusions)
    chosen = re.compile(args.files) if args.files else None

    # The models of the macros are left out because they are not shipped
    def reported(file):
        return (file.startswith("rtl/") and not file.startswith("rtl/mem/")
                and (chosen is None or chosen.search(file)))

    points = [point for point in points if reported(point.file)]
    measured = {point.file for point in points}

    # Exclusions of files that were measured must still match a point
    kept = []
    excluded = defaultdict(int)
    matched_lines = {id(e): source_lines_of(root, e) for e in exclusions}
    for point in points:
        rule = next((e for e in exclusions if e.matches(point, matched_lines[id(e)])), None)
        if rule is None:
            kept.append(point)
        else:
            rule.used += 1
            excluded[point.file] += 1
            if point.count > 0 and point.kind != "user":
                errors.append(f"{rule.where}: excludes {point.file}:{point.line} ({point.comment}),"
                              f" which was hit {point.count} times")
    for rule in exclusions:
        if rule.file in measured and rule.used == 0:
            errors.append(f"{rule.where}: matches no coverage point of {rule.file}")

    by_file = defaultdict(list)
    for point in kept:
        by_file[point.file].append(point)

    header = f"{'file':44} {'lines':>6} {'hit':>6} {'line %':>7} {'branches':>9} {'hit':>6} " \
             f"{'branch %':>8} {'excluded':>8}"
    print(header)
    low = 0
    missed = []
    total_lines = total_lines_hit = total_branches = total_branches_hit = 0
    for file in sorted(measured):
        line_hits, branches = summarize(by_file[file])
        lines_hit = sum(line_hits.values())
        branches_hit = sum(1 for b in branches if b.count > 0)
        line_share = share(lines_hit, len(line_hits))
        branch_share = share(branches_hit, len(branches))
        below = line_share < args.minimum or branch_share < args.minimum
        low += below
        print(f"{file:44} {len(line_hits):6} {lines_hit:6} {line_share:6.1f}% {len(branches):9} "
              f"{branches_hit:6} {branch_share:7.1f}% {excluded[file]:8}{'  BELOW' if below else ''}")
        total_lines += len(line_hits)
        total_lines_hit += lines_hit
        total_branches += len(branches)
        total_branches_hit += branches_hit
        missed += [(file, line, "line", "") for line, hit in line_hits.items() if not hit]
        missed += [(file, b.line, b.comment, b.column) for b in branches if b.count == 0]
    print(f"{'all files':44} {total_lines:6} {total_lines_hit:6} "
          f"{share(total_lines_hit, total_lines):6.1f}% {total_branches:9} {total_branches_hit:6} "
          f"{share(total_branches_hit, total_branches):7.1f}%")

    # Cover properties of the checkers and cover modules
    covers = sorted((p for p in kept if p.kind == "user"), key=lambda p: (p.file, p.line))
    unhit = [p for p in covers if p.count == 0]
    if covers:
        print()
        print(f"{'cover point':44} {'file':36} {'count':>10}")
        for point in covers:
            print(f"{point.comment:44} {point.file:36} {point.count:10}{'  MISSED' if not point.count else ''}")
        print(f"{len(covers) - len(unhit)} of {len(covers)} cover points hit")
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

    for error in errors:
        print(f"coverage: {error}")
    if not measured:
        print("coverage: FAILED, no RTL file was measured")
        return 1
    if errors:
        print(f"coverage: FAILED, {len(errors)} errors in {args.exclusions}")
        return 1
    if low or unhit:
        print(f"coverage: FAILED, {low} files below {args.minimum:g}%, {len(unhit)} cover points missed")
        return 1
    print(f"coverage: passed, every file at {args.minimum:g}% or more and every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
