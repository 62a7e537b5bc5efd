#!/usr/bin/env python3
"""Print the figures of a finished layout run of the OpenROAD flow.

Usage: layout_summary.py WORK_HOME [PLATFORM/DESIGN/VARIANT]

Exits 1 when a target is missed (negative setup or hold slack at WC or BC, a
router DRC violation or an open net), when a stage result, a report or a
section of one is missing, or when a line of a section cannot be read.
"""

import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
CORNERS = ("WC", "BC")
SLACK_ROW = re.compile(r"^(\S+) \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text(errors="replace").splitlines()


def endpoint_slacks(path, empty_allowed):
    """Slack of every endpoint row of a report_checks -format end report."""
    lines = read(path)
    if empty_allowed and [line for line in lines if line.strip()] == ["No paths found."]:
        return []
    slacks = []
    groups = 0
    in_table = False
    for line in lines:
        if re.match(r"^(max|min)_delay/(setup|hold) group \S+$", line):
            groups += 1
            in_table = False
        elif line.startswith("-----"):
            in_table = True
        elif not line.strip():
            in_table = False
        elif in_table:
            match = SLACK_ROW.match(line)
            if not match:
                raise Missing(f"{path}: cannot read '{line}'")
            slacks.append(float(match.group(4)))
        elif not re.match(r"^\s*(Required|Endpoint)\b", line):
            raise Missing(f"{path}: cannot read '{line}'")
    if groups == 0 or not slacks:
        raise Missing(f"{path} has no timed endpoint")
    return slacks


def section(lines, title, path):
    """Lines of one section of a report_metrics report, after its title."""
    for index, line in enumerate(lines):
        if line.strip() == title:
            body = []
            for text in lines[index + 2:]:
                if text.startswith("====="):
                    break
                body.append(text)
            return body
    raise Missing(f"{path} has no section '{title}'")


def corner_power(lines, corner, path):
    body = section(lines, "finish report_power", path)
    for index, line in enumerate(body):
        if line.strip() == f"Corner: {corner}":
            for text in body[index + 1:]:
                if text.startswith("Corner:"):
                    break
                if text.startswith("Total"):
                    fields = text.split()
                    return float(fields[4])
    raise Missing(f"{path} has no total power at {corner}")


def cell_usage(lines, path):
    counts = {}
    for index, line in enumerate(lines):
        if line.startswith("Cell type report:"):
            counts = {}
            for text in lines[index + 1:]:
                match = re.match(r"^\s+(\S.*?)\s+(\d+)\s+([\d.]+)$", text)
                if not match:
                    break
                counts[match.group(1)] = int(match.group(2))
    if "Total" not in counts:
        raise Missing(f"{path} has no cell usage report")
    return counts


def design_area(lines, path):
    found = None
    for line in lines:
        match = re.match(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", line)
        if match:
            found = (float(match.group(1)), float(match.group(2)))
    if found is None:
        raise Missing(f"{path} has no design area")
    return found


def core_area(lines, path):
    for line in lines:
        match = re.search(r"\[INFO IFP-0102\] Core area:\s+([\d.]+) um\^2", line)
        if match:
            return float(match.group(1))
    raise Missing(f"{path} has no core area")


def route_violations(lines, path):
    count = None
    for line in lines:
        match = re.search(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", line)
        if match:
            count = int(match.group(1))
    if count is None:
        raise Missing(f"{path} has no violation count")
    return count


def unrouted_nets(lines, path):
    """Nets that global or detailed route left open, as the route log reports them."""
    opens = 0
    seen = False
    for line in lines:
        match = re.search(r"\[(?:WARNING|ERROR) (?:DRT|GRT)-\d+\].*\b(unrouted|open|not routed)\b", line, re.I)
        if match:
            opens += 1
        if re.search(r"Complete detail routing\.", line):
            seen = True
    if not seen:
        raise Missing(f"{path} does not show detailed routing complete")
    return opens


def main():
    if len(sys.argv) not in (2, 3):
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    variant = sys.argv[2] if len(sys.argv) == 3 else "asap7/lhn_layout/base"
    reports = work / "reports" / variant
    logs = work / "logs" / variant
    results = work / "results" / variant

    try:
        for stage in ("2_floorplan.odb", "3_place.odb", "4_cts.odb", "5_route.odb",
                      "6_final.odb", "6_final.v", "6_final.gds"):
            if not (results / stage).is_file():
                raise Missing(f"{results / stage} is missing, so a stage of the flow failed")

        slacks = {}
        for check in CHECKS:
            for corner in CORNERS:
                worst = endpoint_slacks(reports / f"6_{check}_{corner}_worst.rpt", False)
                failing = endpoint_slacks(reports / f"6_{check}_{corner}_failing.rpt", True)
                slacks[check, corner] = (min(worst), sum(slack for slack in failing if slack < 0))
        finish = read(reports / "6_finish.rpt")
        final_log = read(logs / "6_report.log")
        route_log = read(logs / "5_2_route.log")

        cells = cell_usage(final_log, logs / "6_report.log")
        area, utilization = design_area(final_log, logs / "6_report.log")
        core = core_area(read(logs / "2_1_floorplan.log"), logs / "2_1_floorplan.log")
        violations = route_violations(route_log, logs / "5_2_route.log")
        opens = unrouted_nets(route_log, logs / "5_2_route.log")
        power_wc = corner_power(finish, "WC", reports / "6_finish.rpt")
        power_bc = corner_power(finish, "BC", reports / "6_finish.rpt")
    except Missing as error:
        print(f"layout summary: FAILED, {error}")
        return 1

    macros = cells.get("Macro", 0)

    rows = []
    for check in CHECKS:
        for corner in CORNERS:
            worst, total = slacks[check, corner]
            rows.append((f"{check} {corner} worst slack (ps)", f"{worst:.2f}"))
            rows.append((f"{check} {corner} total negative slack (ps)", f"{total:.2f}"))
    rows += [
        ("instances without fill cells", f"{cells['Total'] - cells.get('Fill cell', 0)}"),
        ("of which taps", f"{cells.get('Tap cell', 0)}"),
        ("macros", f"{macros}"),
        ("core area (um2)", f"{core:.1f}"),
        ("instance area (um2)", f"{area:.0f}"),
        ("utilization (%)", f"{utilization:.0f}"),
        ("routing DRC violations", f"{violations}"),
        ("route warnings of open nets", f"{opens}"),
        ("power WC (W)", f"{power_wc:.4g}"),
        ("power BC (W)", f"{power_bc:.4g}"),
    ]
    for name, value in rows:
        print(f"{name:44} {value}")
    missed = [f"{check} at {corner}" for (check, corner), (worst, total) in slacks.items()
              if worst < 0 or total < 0]
    if violations:
        missed.append("router DRC")
    if opens:
        missed.append("open nets")
    if missed:
        print("layout summary: targets missed:", ", ".join(missed))
        return 1
    print("layout summary: targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
