#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

from report import USER, Failure, excluded, key_of, read_exclusions, read_points

WALL = re.compile(r" wall=([\d.]+) s")


def reached(path, exclusions):
    points = set()
    for fields, count in read_points(path):
        if count == 0:
            continue
        if fields["t"] == USER:
            points.add(("cover", fields.get("o", "")))
        elif fields["f"].startswith("rtl/") and not excluded(exclusions, fields):
            points.add(key_of(fields))
    return points


def cost(path):
    match = WALL.search(path.with_suffix(".log").read_text())
    if not match:
        raise Failure(f"{path.with_suffix('.log')}: no wall time")
    return float(match.group(1))


# Greedy weighted set cover, cheapest points per second first, then every kept run whose points
# the others reach all the same is dropped, most expensive first.
def choose(runs, costs, needed):
    kept = []
    left = set(needed)
    while left:
        best = max(runs, key=lambda run: len(runs[run] & left) / costs[run])
        kept.append(best)
        left -= runs[best]
    for run in sorted(kept, key=costs.get, reverse=True):
        others = set().union(*(runs[other] for other in kept if other != run))
        if needed <= others:
            kept.remove(run)
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--units", type=pathlib.Path, nargs="+", required=True)
    parser.add_argument("--build", nargs="+", action="append", required=True, metavar="NAME DAT")
    args = parser.parse_args()

    try:
        exclusions = read_exclusions(args.exclusions)
        from_units = set().union(*(reached(path, exclusions) for path in args.units))
        for build, *paths in args.build:
            runs = {pathlib.Path(path): reached(pathlib.Path(path), exclusions) for path in paths}
            costs = {path: cost(path) for path in runs}
            needed = set().union(*runs.values()) - from_units
            kept = choose(runs, costs, needed)
            print(f"{build}: {len(kept)} of {len(runs)} runs reach the {len(needed)} points "
                  f"that the unit runs miss, in {sum(costs[run] for run in kept):.0f} of "
                  f"{sum(costs.values()):.0f} s")
            for run in sorted(kept, key=costs.get):
                print(f"  keep {run.stem:36} {costs[run]:7.1f} s")
            for run in sorted(set(runs) - set(kept), key=costs.get):
                print(f"  plain {run.stem:35} {costs[run]:7.1f} s")
    except (Failure, OSError) as error:
        print(f"select: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
