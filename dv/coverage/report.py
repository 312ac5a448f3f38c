#!/usr/bin/env python3
import argparse
import os
import re
import sys

LINE_FIGURE = 90.0
BRANCH_FIGURE = 90.0

COVER_RE = re.compile(r"(?:\b(\w+)\s*:\s*)?\b(?P<keyword>cover)\s+property\b")
POINT_KINDS = ("block", "case", "if", "elsif", "else", "cond_then", "cond_else")
RELEASE_TYPE = "reset_release"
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


# RESET RELEASE
# The collector clears a model's counts when its first reset ends and writes this point
# with the number of models so cleared. A run without it counted from the random state
# before reset, so its data is refused.
def released_models(points):
    return sum(count for fields, count in points if fields["t"] == RELEASE_TYPE)


def check_release(run_files, merged_points):
    total = 0
    for path in run_files:
        models = released_models(read_data(path))
        if models == 0:
            raise Failure(f"{path}: no model whose counts start at the end of its first reset")
        total += models
    merged = released_models(merged_points)
    if merged != total:
        raise Failure(f"merged data holds {merged} models cleared at reset, the run files {total}")
    return total


# TIME ZERO
# Verilator moves the counter of some points into the model's initial evaluation (a
# combinational block that it splits, a guard that it folds into the read it protects),
# so they count once at time zero and never after reset. A point that no build counts
# after time zero cannot be measured and is left out of the figures, and a point that the
# generated code does not list at all stops the report.
def read_time_zero(paths):
    state = {}
    for path in paths:
        if not os.path.isfile(path):
            raise Failure(f"no time-zero list {path}")
        with open(path, encoding="utf-8") as table:
            for number, text in enumerate(table, 1):
                columns = text.rstrip("\n").split("\t")
                if len(columns) != 6 or columns[5] not in ("runs", "time_zero", "never"):
                    raise Failure(f"{path}:{number}: cannot parse line {text.strip()!r}")
                key = (columns[0], int(columns[1]), columns[2], columns[3], columns[4])
                if columns[5] == "runs" or state.get(key) == "runs":
                    state[key] = "runs"
                elif columns[5] == "time_zero" or key not in state:
                    state[key] = columns[5]
    return state


def apply_time_zero(merged, state):
    for key, entry in merged.items():
        if key not in state:
            raise Failure(f"point {key[0]}:{key[1]} {key[4]} is in no model's generated code")
        if state[key] != "time_zero":
            continue
        if entry["count"] > 0:
            raise Failure(f"point {key[0]}:{key[1]} {key[4]} counted at time zero only was reached after reset")
        entry["time_zero"] = True


# EXCLUSIONS
def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 4 or columns[1] not in POINT_KINDS or not columns[2].strip():
                raise Failure(f"{path}:{number}: expected file, point kind, source text and reason")
            if not columns[3].strip():
                raise Failure(f"{path}:{number}: exclusion without a reason")
            exclusions.append(
                {
                    "where": f"{path}:{number}",
                    "file": columns[0],
                    "kind": columns[1],
                    "text": columns[2].strip(),
                    "reason": columns[3],
                }
            )
    return exclusions


# An exclusion is found by its source text, which must name exactly one line of its file,
# so it follows the line when code above it moves and fails when the line changes.
def apply_exclusions(merged, exclusions):
    for exclusion in exclusions:
        try:
            with open(exclusion["file"], encoding="utf-8") as source:
                text = source.read().splitlines()
        except OSError:
            raise Failure(f"{exclusion['where']}: cannot read {exclusion['file']}")
        lines = [number for number, line in enumerate(text, 1) if line.strip() == exclusion["text"]]
        if len(lines) != 1:
            raise Failure(f"{exclusion['where']}: {len(lines)} lines of {exclusion['file']} read {exclusion['text']!r}")
        line = lines[0]
        keys = [
            key for key in merged if key[0] == exclusion["file"] and key[1] == line and key[4] == exclusion["kind"]
        ]
        if not keys:
            raise Failure(f"{exclusion['where']}: no {exclusion['kind']} point at {exclusion['file']}:{line}")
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
        if "excluded" in entry or "time_zero" in entry:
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
    parser.add_argument("--runs", nargs="+", required=True)
    parser.add_argument("--time-zero", nargs="+", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--test-plan", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--sources", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    points = read_data(options.data)
    models = check_release(options.runs, points)
    merged = merge_rtl_points(points)
    if not merged:
        raise Failure("no RTL line or branch points in the coverage data")
    apply_time_zero(merged, read_time_zero(options.time_zero))
    exclusions = read_exclusions(options.exclusions)
    apply_exclusions(merged, exclusions)
    units = unit_map(options.units)
    lines, branches, line_state = figures(merged, units)

    errors = []
    out = []
    out.append(f"Coverage of rtl/ over {len(options.runs)} runs, both builds merged")
    out.append(f"Counts start at the end of the first reset of each of {models} models")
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
    out.append(f"points counted at time zero only: {sum(1 for entry in merged.values() if 'time_zero' in entry)}")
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
    for key in sorted(k for k, e in merged.items() if k[3] == "branch" and e["count"] == 0 and not ({"excluded", "time_zero"} & set(e))):
        out.append(f"  {key[0]}:{key[1]} {key[4]}")
    out.append("Lines not reached")
    for path, line in sorted(p for p, hit in line_state.items() if not hit):
        out.append(f"  {path}:{line}")

    out.append("Points counted at time zero only, left out of the figures")
    for key in sorted(k for k, e in merged.items() if "time_zero" in e):
        out.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]}")
    out.append("Excluded points")
    for key in sorted(k for k, e in merged.items() if "excluded" in e):
        out.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]}  {merged[key]['excluded']}")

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
