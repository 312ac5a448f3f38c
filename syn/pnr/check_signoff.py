#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

FIGURES = [
    "cells",
    "hold_buffers",
    "setup_slack_WC_ps",
    "hold_slack_WC_ps",
    "setup_slack_BC_ps",
    "hold_slack_BC_ps",
    "drc_count",
    "unrouted_nets",
]
SLACKS = FIGURES[2:6]
CONSTRAINTS = [
    "clocks",
    "clock_period_ps",
    "ideal_clocks",
    "inputs_without_min_delay",
    "inputs_without_max_delay",
    "outputs_without_min_delay",
    "outputs_without_max_delay",
    "unconstrained_endpoints",
]
PORT_COUNTS = CONSTRAINTS[3:]
CLOCK_PERIOD_PS = 3125  # required clock of 320 MHz
NUMBER = re.compile(r"^-?[0-9]+(\.[0-9]+)?$")


class ReportError(Exception):
    pass


def read_pairs(path, keys, names=()):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or (len(words) == 2 and words[0] in names):
            continue
        if len(words) != 2 or not NUMBER.match(words[1]):
            raise ReportError(f"{path}: unparsed line '{line}'")
        values[words[0]] = float(words[1])
    for key in keys:
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return values


def count_section(path, title):
    match = re.search(rf"^{title} (\d+)$", path.read_text(), re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no section '{title}'")
    return int(match.group(1))


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    fields = dict(line.split(None, 1) for line in path.read_text().splitlines() if line.strip())
    if "tool" not in fields or "verdict" not in fields:
        raise ReportError(f"{path}: no tool or verdict")
    tool = fields["tool"].strip()
    if fields.get("golden_x", "").strip() == "dont_care":
        tool += ", RTL unknowns free"
    return tool, fields["verdict"].strip()


def check_unit(unit, args):
    reports = Path(args.reports.format(unit=unit))
    row = {"unit": unit}
    faults = []

    # FIGURES AFTER ROUTE
    figures = read_pairs(reports / "6_figures.txt", FIGURES + CONSTRAINTS)
    row.update({key: figures[key] for key in FIGURES + CONSTRAINTS})
    for key in SLACKS:
        if figures[key] < 0:
            faults.append(f"{key} {figures[key]}")
    if figures["unrouted_nets"] > 0:
        faults.append(f"{figures['unrouted_nets']:.0f} unrouted nets")

    # CONSTRAINTS AS TIMED
    if figures["clocks"] != 1:
        faults.append(f"{figures['clocks']:.0f} clocks, not one")
    if figures["clock_period_ps"] != CLOCK_PERIOD_PS:
        faults.append(f"clock period {figures['clock_period_ps']:.1f} ps, not {CLOCK_PERIOD_PS} ps")
    if figures["ideal_clocks"] > 0:
        faults.append(f"{figures['ideal_clocks']:.0f} clocks not propagated")
    for key in PORT_COUNTS:
        if figures[key] > 0:
            faults.append(f"{figures[key]:.0f} {key.replace('_', ' ')}")

    # ROUTER DRC
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise ReportError(f"{drc_report} missing")
    markers = sum(1 for line in drc_report.read_text().splitlines() if "violation type" in line.lower())
    if markers != figures["drc_count"]:
        raise ReportError(f"{drc_report}: {markers} markers, figures say {figures['drc_count']:.0f}")
    if markers > 0:
        faults.append(f"{markers} DRC violations")

    # FINAL REPORT
    finish = reports / "6_finish.rpt"
    if not finish.is_file():
        raise ReportError(f"{finish} missing")
    for kind in ("setup", "hold"):
        count = count_section(finish, f"{kind} violation count")
        if count > 0:
            faults.append(f"{count} {kind} violations in the final report")

    # EQUIVALENCE
    tool, verdict = read_equivalence(Path(args.equiv.format(unit=unit)))
    row["equivalence"] = f"{verdict} ({tool})"
    if verdict != "equivalent":
        faults.append(f"equivalence {verdict} ({tool})")

    summary = read_pairs(Path(args.summary.format(unit=unit)), ["wall_time_s"], names=("top",))
    row["wall_time_s"] = summary["wall_time_s"]
    return row, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, help="flow report folder, {unit} in place of the unit")
    parser.add_argument("--summary", required=True, help="layout summary, {unit} in place of the unit")
    parser.add_argument("--equiv", required=True, help="equivalence result, {unit} in place of the unit")
    parser.add_argument("--out", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ["unit"] + FIGURES + CONSTRAINTS + ["wall_time_s", "equivalence"]
    lines = [" ".join(columns)]
    failed = []
    for unit in args.units:
        try:
            row, faults = check_unit(unit, args)
        except (ReportError, OSError, ValueError) as error:
            failed.append(f"{unit}: {error}")
            lines.append(f"{unit} unreadable")
            continue
        numbers = FIGURES + CONSTRAINTS + ["wall_time_s"]
        decimals = SLACKS + ["clock_period_ps"]
        cells = [f"{row[key]:.1f}" if key in decimals else f"{row[key]:.0f}" for key in numbers]
        lines.append(" ".join([unit] + cells + [row["equivalence"].replace(" ", "_")]))
        failed.extend(f"{unit}: {fault}" for fault in faults)

    lines += [f"FAIL {fault}" for fault in failed]
    lines.append("sign-off " + ("failed" if failed else "passed"))
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
