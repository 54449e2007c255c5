#!/usr/bin/env python3
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STEPS = ("synthesis", "layout", "equivalence")
TIMING_KEYS = ("setup_wns", "setup_tns", "hold_wns", "hold_tns")


class Miss(Exception):
    pass


def read_steps(unit_dir):
    path = unit_dir / "steps.txt"
    if not path.is_file():
        raise Miss(f"{path} is missing, so the unit did not run")
    steps = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 3 or words[0] not in STEPS:
            raise Miss(f"{path}: unparsed line '{line}'")
        steps[words[0]] = (int(words[1]), int(words[2]))
    return steps


def read_metric(path, key):
    if not path.is_file():
        raise Miss(f"{path} is missing")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise Miss(f"{path} has no {key}")
    return metrics[key]


def read_signoff(path):
    if not path.is_file():
        raise Miss(f"{path} is missing")
    corners = {}
    unrouted = None
    paths = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 10 and words[0] == "corner":
            values = dict(zip(words[2::2], words[3::2]))
            if set(values) != set(TIMING_KEYS):
                raise Miss(f"{path}: unparsed line '{line}'")
            corners[words[1]] = {key: float(value) for key, value in values.items()}
        elif len(words) == 2 and words[0] == "unrouted_nets":
            unrouted = int(words[1])
        elif len(words) == 6 and words[0] == "path":
            paths.append(words[1:])
        else:
            raise Miss(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        if corner not in corners:
            raise Miss(f"{path} has no figures for the {corner} corner")
    if unrouted is None:
        raise Miss(f"{path} has no count of unrouted nets")
    return corners, unrouted, paths


def check_unit(unit_dir):
    unit = unit_dir.name
    row = {"unit": unit}
    misses = []
    steps = read_steps(unit_dir)
    row["runtime"] = sum(seconds for _, seconds in steps.values())
    for step in STEPS:
        if step not in steps:
            raise Miss(f"no {step} step was run")
        if steps[step][0] != 0:
            misses.append(f"{step} ended with exit code {steps[step][0]}")
    row["equivalence"] = "proved" if steps["equivalence"][0] == 0 else "not proved"

    logs = unit_dir / "flow" / "logs" / "asap7" / unit / "base"
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    finish = logs / "6_report.json"
    row["cells"] = read_metric(finish, "finish__design__instance__count__stdcell")
    row["macros"] = read_metric(finish, "finish__design__instance__count__macros")
    row["area"] = read_metric(finish, "finish__design__instance__area")
    row["drc"] = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    row["nets"] = read_metric(logs / "5_2_route.json", "detailedroute__route__net")
    corners, row["unrouted"], paths = read_signoff(reports / "6_signoff.rpt")
    row["corners"] = corners

    if row["drc"] != 0:
        misses.append(f"{row['drc']} router DRC violations")
    if row["unrouted"] != 0:
        misses.append(f"{row['unrouted']} unrouted nets")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = corners[corner][f"{check}_wns"]
            if slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps at {corner}")
    return row, misses, paths


def timing_cell(corners, corner, check):
    figures = corners[corner]
    return f"{figures[check + '_wns']:.1f} / {figures[check + '_tns']:.1f}"


def main():
    unit_dirs = [Path(argument) for argument in sys.argv[1:]]
    if not unit_dirs:
        print("pnr_check.py: no unit folder given")
        return 1

    header = ("unit", "cells", "macros", "area um2", "WC setup", "WC hold", "BC setup", "BC hold",
              "nets", "DRC", "unrouted", "equivalence", "runtime s", "result")
    rows = []
    notes = []
    failed = 0
    for unit_dir in unit_dirs:
        try:
            row, misses, paths = check_unit(unit_dir)
        except (Miss, ValueError, OSError) as error:
            rows.append((unit_dir.name,) + ("-",) * 12 + ("FAIL",))
            notes.append(f"{unit_dir.name}: {error}")
            failed += 1
            continue
        corners = row["corners"]
        rows.append((row["unit"], str(row["cells"]), str(row["macros"]), f"{row['area']:.0f}",
                     timing_cell(corners, "WC", "setup"), timing_cell(corners, "WC", "hold"),
                     timing_cell(corners, "BC", "setup"), timing_cell(corners, "BC", "hold"),
                     str(row["nets"]), str(row["drc"]), str(row["unrouted"]), row["equivalence"], str(row["runtime"]),
                     "FAIL" if misses else "PASS"))
        if misses:
            failed += 1
            notes.extend(f"{row['unit']}: {miss}" for miss in misses)
        for corner, delay, start, end, slack in paths:
            check = "setup" if delay == "max" else "hold"
            notes.append(f"{row['unit']}: {check} path at {corner}, {start} to {end}, slack {slack} ps")

    widths = [max(len(line[column]) for line in (header,) + tuple(rows))
              for column in range(len(header))]
    for line in (header,) + tuple(rows):
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
    print("Slacks are worst and total negative slack in ps.")
    for note in notes:
        print(note)
    print(f"pnr: {len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
