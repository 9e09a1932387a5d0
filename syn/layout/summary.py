#!/usr/bin/env python3
"""Print one line per unit and corner from the layout reports of make pnr.

A missing report, a missing figure or a line that cannot be read fails the run.
"""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def figure_lines(path, pattern):
    """Matches of every non-empty line, or an error at the first line that does not match."""
    matches = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(pattern, line.strip())
        if match is None:
            raise ReportError(f"{path}:{number}: cannot read '{line.strip()}'")
        matches.append(match)
    return matches


def route_drc_count(log_dir):
    path = log_dir / "5_2_route.json"
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


def unit_rows(build, unit):
    unit_dir = build / unit
    reports = unit_dir / "flow" / "reports" / PLATFORM / unit / "base"
    logs = unit_dir / "flow" / "logs" / PLATFORM / unit / "base"

    build_name = read_text(unit_dir / "build.txt").split()
    if not build_name:
        raise ReportError(f"{unit_dir / 'build.txt'}: empty")
    sources = read_text(unit_dir / "sources.txt").strip()
    if not sources:
        raise ReportError(f"{unit_dir / 'sources.txt'}: empty")

    unrouted = None
    for match in figure_lines(reports / "5_route_figures.txt", r"unrouted_nets (\d+)"):
        unrouted = int(match.group(1))
    if unrouted is None:
        raise ReportError(f"{reports / '5_route_figures.txt'}: no unrouted_nets")

    slacks = {}
    cells = area = None
    pattern = r"(setup_slack|hold_slack) (\w+) (-?\d+\.\d+)|cells (\d+)|area_um2 (\d+)"
    for match in figure_lines(reports / "6_figures.txt", pattern):
        if match.group(1):
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
        elif match.group(4):
            cells = int(match.group(4))
        else:
            area = int(match.group(5))
    if cells is None or area is None:
        raise ReportError(f"{reports / '6_figures.txt'}: no cells or area")

    drc = route_drc_count(logs)

    equivalence = read_text(unit_dir / "equivalence" / "result.txt").strip()
    match = re.fullmatch(r"equivalence \S+: exit (\d+)", equivalence)
    if match is None:
        raise ReportError(f"{unit_dir / 'equivalence' / 'result.txt'}: cannot read '{equivalence}'")
    equal = "equal" if match.group(1) == "0" else f"exit {match.group(1)}"

    rows = []
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            if (kind, corner) not in slacks:
                raise ReportError(f"{reports / '6_figures.txt'}: no {kind} at {corner}")
        setup = slacks[("setup_slack", corner)]
        hold = slacks[("hold_slack", corner)]
        passed = setup >= 0 and hold >= 0 and drc == 0 and unrouted == 0 and equal == "equal"
        rows.append(
            f"{unit:<9} {build_name[0]:<8} {corner:<5} setup {setup:7.3f} hold {hold:7.3f} "
            f"drc {drc} unrouted {unrouted} cells {cells} area {area} "
            f"equivalence {equal} {'pass' if passed else 'FAIL'}"
        )
    passed = all(row.endswith("pass") for row in rows)
    return [f"{unit:<9} sources {sources}"] + rows, passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder of the unit builds")
    parser.add_argument("units", nargs="+")
    arguments = parser.parse_args()

    passed = True
    for unit in arguments.units:
        try:
            rows, unit_passed = unit_rows(arguments.build, unit)
        except ReportError as error:
            print(f"{unit:<9} ERROR {error}")
            passed = False
            continue
        for row in rows:
            print(row)
        passed = passed and unit_passed
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
