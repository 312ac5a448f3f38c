#!/usr/bin/env python3
import argparse
import os
import re
import sys

LINE_FIGURE = 90.0
BRANCH_FIGURE = 90.0

COVER_RE = re.compile(r"(?:\b(\w+)\s*:\s*)?\b(?P<keyword>cover)\s+property\b")
POINT_KINDS = ("block", "case", "if", "else", "cond_then", "cond_else")
TABLE_NAME_RE = re.compile(r"^``(\w+)(?:\[(\d+):(\d+)\])?``\s")


class Failure(Exception):
    pass


# COVERAGE DATA
def parse_key(key, where):
    fields = {}
    for part in key.split("\001")[1:]:
        if "\002" not in part:
            raise Failure(f"{where}: cannot parse key field {part!r}")
        name, value = part.split("\002", 1)
        fields[name] = value
    for name in ("f", "l", "t", "o"):
        if name not in fields:
            raise Failure(f"{where}: key without field {name}")
    return fields


def read_data(path):
    points = []
    if not os.path.isfile(path):
        raise Failure(f"no coverage data {path}")
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            where = f"{path}:{number}"
            if not text or (number == 1 and text.startswith("# SystemC::Coverage")):
                continue
            match = re.fullmatch(r"C '([^']*)' (\d+)", text)
            if not match:
                raise Failure(f"{where}: cannot parse line {text[:120]!r}")
            fields = parse_key(match.group(1), where)
            points.append((fields, int(match.group(2))))
    if not points:
        raise Failure(f"{path} holds no coverage points")
    return points


def source_lines(spec, where):
    lines = set()
    if not spec:
        return lines
    for part in spec.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise Failure(f"{where}: cannot parse line list {spec!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


# Points of every instance and every build are added up by source position, so a
# point counts as hit when any instance of any build reached it.
def merge_rtl_points(points):
    merged = {}
    for fields, count in points:
        if fields["t"] not in ("line", "branch") or not fields["f"].startswith("rtl/"):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= source_lines(fields.get("S", ""), f"{fields['f']}:{fields['l']}")
    return merged


# EXCLUSIONS
def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 5 or not columns[1].isdigit() or columns[2] not in POINT_KINDS:
                raise Failure(f"{path}:{number}: expected file, line, point kind, source text and reason")
            if not columns[4].strip():
                raise Failure(f"{path}:{number}: exclusion without a reason")
            exclusions.append(
                {
                    "where": f"{path}:{number}",
                    "file": columns[0],
                    "line": int(columns[1]),
                    "kind": columns[2],
                    "text": columns[3].strip(),
                    "reason": columns[4],
                }
            )
    return exclusions


def apply_exclusions(merged, exclusions):
    for exclusion in exclusions:
        try:
            with open(exclusion["file"], encoding="utf-8") as source:
                text = source.read().splitlines()[exclusion["line"] - 1].strip()
        except (OSError, IndexError):
            raise Failure(f"{exclusion['where']}: no line {exclusion['line']} in {exclusion['file']}")
        if text != exclusion["text"]:
            raise Failure(f"{exclusion['where']}: {exclusion['file']}:{exclusion['line']} now reads {text!r}")
        keys = [
            key
            for key in merged
            if key[0] == exclusion["file"] and key[1] == exclusion["line"] and key[4] == exclusion["kind"]
        ]
        if not keys:
            raise Failure(f"{exclusion['where']}: no {exclusion['kind']} point at {exclusion['file']}:{exclusion['line']}")
        for key in keys:
            if merged[key]["count"] > 0:
                raise Failure(f"{exclusion['where']}: excluded point {key[0]}:{key[1]} {key[4]} was reached")
            merged[key]["excluded"] = exclusion["reason"]


# FIGURES
def unit_map(unit_lists):
    units = {}
    for path in unit_lists:
        name = os.path.splitext(os.path.basename(path))[0]
        with open(path, encoding="utf-8") as listing:
            for text in listing:
                text = text.strip()
                if text and not text.startswith(("#", "+", "-")):
                    units[text] = name
    return units


def unit_of(path, units):
    if path in units:
        return units[path]
    if path.startswith("rtl/lib/"):
        return "lib"
    return os.path.splitext(os.path.basename(path))[0]


def figures(merged, units):
    line_state = {}
    branches = {}
    for key, entry in merged.items():
        if "excluded" in entry:
            continue
        unit = unit_of(key[0], units)
        hit = entry["count"] > 0
        if key[3] == "branch":
            total, covered = branches.get(unit, (0, 0))
            branches[unit] = (total + 1, covered + (1 if hit else 0))
        for line in entry["lines"]:
            position = (key[0], line)
            line_state[position] = line_state.get(position, True) and hit
    lines = {}
    for (path, _), hit in line_state.items():
        unit = unit_of(path, units)
        total, covered = lines.get(unit, (0, 0))
        lines[unit] = (total + 1, covered + (1 if hit else 0))
    return lines, branches, line_state


def percent(pair):
    total, covered = pair
    return 100.0 * covered / total if total else 100.0


# COVER POINTS
def strip_comments(text):
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))

    return re.sub(r"//[^\n]*|/\*.*?\*/", blank, text, flags=re.S)


def checker_covers(folder):
    covers = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path, encoding="utf-8") as source:
            code = strip_comments(source.read())
        for match in COVER_RE.finditer(code):
            line = code.count("\n", 0, match.start("keyword")) + 1
            covers.append((path, line, match.group(1) or ""))
    return covers


def plan_cover_names(path):
    names = []
    with open(path, encoding="utf-8") as plan:
        text = plan.read()
    start = text.find("\nCover points\n")
    if start < 0:
        raise Failure(f"{path}: no Cover points section")
    rules = 0
    for row in text[start:].splitlines():
        if row.startswith("====="):
            rules += 1
            if rules == 3:
                break
            continue
        if rules < 2:
            continue
        match = TABLE_NAME_RE.match(row)
        if not match:
            raise Failure(f"{path}: cannot parse cover point row {row!r}")
        if match.group(2):
            names += [f"{match.group(1)}_{i}" for i in range(int(match.group(2)), int(match.group(3)) + 1)]
        else:
            names.append(match.group(1))
    if not names:
        raise Failure(f"{path}: empty cover point table")
    return names


# A labelled cover is found by its label, an unlabelled one by its line.
def cover_hits(points, covers):
    by_label = {}
    by_line = {}
    for fields, count in points:
        if fields["t"] != "user":
            continue
        path = os.path.normpath(fields["f"])
        by_label.setdefault((path, fields["o"]), 0)
        by_label[(path, fields["o"])] += count
        by_line.setdefault((path, int(fields["l"])), 0)
        by_line[(path, int(fields["l"]))] += count
    hits = []
    for path, line, label in covers:
        key = os.path.normpath(path)
        count = by_label.get((key, label)) if label else by_line.get((key, line))
        hits.append((path, line, label, count))
    return hits


# REPORT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", type=int, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--test-plan", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--sources", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    points = read_data(options.data)
    merged = merge_rtl_points(points)
    if not merged:
        raise Failure("no RTL line or branch points in the coverage data")
    exclusions = read_exclusions(options.exclusions)
    apply_exclusions(merged, exclusions)
    units = unit_map(options.units)
    lines, branches, line_state = figures(merged, units)

    errors = []
    out = []
    out.append(f"Coverage of rtl/ over {options.runs} runs, both builds merged")
    out.append("")
    out.append(f"{'unit':<14}{'lines':>18}{'':>9}{'branches':>18}{'':>9}")
    names = sorted(set(lines) | set(branches))
    for name in names:
        line_pair = lines.get(name, (0, 0))
        branch_pair = branches.get(name, (0, 0))
        out.append(
            f"{name:<14}{line_pair[1]:>8} of {line_pair[0]:<6}{percent(line_pair):>8.2f}%"
            f"{branch_pair[1]:>8} of {branch_pair[0]:<6}{percent(branch_pair):>8.2f}%"
        )
    line_total = tuple(sum(pair[i] for pair in lines.values()) for i in (0, 1))
    branch_total = tuple(sum(pair[i] for pair in branches.values()) for i in (0, 1))
    out.append(
        f"{'design':<14}{line_total[1]:>8} of {line_total[0]:<6}{percent(line_total):>8.2f}%"
        f"{branch_total[1]:>8} of {branch_total[0]:<6}{percent(branch_total):>8.2f}%"
    )
    out.append(f"excluded points: {sum(1 for entry in merged.values() if 'excluded' in entry)}")
    pointless = sorted(set(options.sources) - {key[0] for key in merged})
    out.append(f"sources without line or branch points: {' '.join(pointless) if pointless else 'none'}")
    if percent(line_total) < LINE_FIGURE:
        errors.append(f"line coverage {percent(line_total):.2f}% is below {LINE_FIGURE}%")
    if percent(branch_total) < BRANCH_FIGURE:
        errors.append(f"branch coverage {percent(branch_total):.2f}% is below {BRANCH_FIGURE}%")

    # Cover points
    covers = cover_hits(points, checker_covers(options.checkers))
    labels = {label for _, _, label, _ in covers}
    out.append("")
    out.append(f"Cover points: {len(covers)} cover property statements in {options.checkers}")
    for path, line, label, count in covers:
        shown = "not built" if count is None else str(count)
        out.append(f"  {label or '(unnamed)':<34}{shown:>10}  {path}:{line}")
        if not count:
            errors.append(f"cover point {label or '(unnamed)'} at {path}:{line} not hit ({shown})")
    for name in plan_cover_names(options.test_plan):
        if name not in labels:
            errors.append(f"test plan cover point {name} has no cover property")

    # Missed points for the reader
    out.append("")
    out.append("Branches not reached")
    for key in sorted(k for k, e in merged.items() if k[3] == "branch" and e["count"] == 0 and "excluded" not in e):
        out.append(f"  {key[0]}:{key[1]} {key[4]}")
    out.append("Lines not reached")
    for path, line in sorted(p for p, hit in line_state.items() if not hit):
        out.append(f"  {path}:{line}")

    with open(options.out, "w", encoding="utf-8") as report:
        report.write("\n".join(out) + "\n")
    summary_end = out.index("Branches not reached")
    print("\n".join(out[:summary_end]))
    print(f"full report in {options.out}")
    if errors:
        for error in errors:
            print(f"FAIL {error}")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as failure:
        print(f"FAIL {failure}")
        sys.exit(1)
