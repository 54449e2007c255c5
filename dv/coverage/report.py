#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys

GOAL = 90.0
KINDS = ("line", "branch")
USER = "user"
POINT = re.compile(r"^C '(.*)' (\d+)$")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


class Failure(Exception):
    pass


def read_points(path):
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line: {text[:80]!r}")
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            name, _, value = item.partition("\002")
            fields[name] = value
        if not {"f", "l", "t"} <= fields.keys() or fields["t"] not in KINDS + (USER,):
            raise Failure(f"{path}:{number}: not a line, branch or cover point")
        points.append((fields, int(match.group(2))))
    return points


# A line counts as covered when every point attached to it was reached, as in the annotation
# summary of verilator_coverage.
def point_lines(fields):
    lines = {int(fields["l"])}
    for span in filter(None, fields.get("S", "").split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split("\t")
        if len(parts) != 4 or not parts[3].strip():
            raise Failure(f"{path}:{number}: need file, lines, kind and reason, tab-separated")
        file, span, kind, reason = parts
        first, _, last = span.partition("-")
        if kind not in KINDS + ("*",):
            raise Failure(f"{path}:{number}: kind must be line, branch or *")
        exclusions.append({"file": file, "first": int(first), "last": int(last or first),
                           "kind": kind, "where": f"{path.name}:{number}", "used": False})
    return exclusions


def excluded(exclusions, fields):
    for entry in exclusions:
        if (entry["file"] == fields["f"] and entry["kind"] in ("*", fields["t"])
                and entry["first"] <= int(fields["l"]) <= entry["last"]):
            entry["used"] = True
            return True
    return False


def check_runs(paths):
    problems = []
    for path in paths:
        result = path.with_suffix(".result")
        if not path.is_file():
            problems.append(f"{path}: missing")
        elif not result.is_file() or result.read_text().strip() != "PASS":
            problems.append(f"{path}: the test failed (log {path.with_suffix('.log')})")
    return problems


def report(build, top_runs, unit_runs, exclusions, out):
    merged = out / build / "merged.dat"
    merged.parent.mkdir(parents=True, exist_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in top_runs + unit_runs],
                   check=True)

    # The build's own points, with hits from every run
    own = {key_of(fields) for path in top_runs for fields, _ in read_points(path) if fields["t"] != USER}
    totals = collections.defaultdict(int)
    kept = {}
    dropped = collections.defaultdict(set)
    for fields, count in read_points(merged):
        key = key_of(fields)
        if fields["t"] == USER or not fields["f"].startswith("rtl/"):
            continue
        if key not in own or excluded(exclusions, fields):
            dropped["excluded" if key in own else "outside"].add(key)
            continue
        totals[key] += count
        kept[key] = fields

    # Statement lines of blocks and arms, and every arm as a branch
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for key, fields in kept.items():
        file = fields["f"]
        for line in point_lines(fields):
            lines[file][line] = lines[file].get(line, True) and totals[key] > 0
        if fields["t"] == "branch":
            branches[file][0] += totals[key] > 0
            branches[file][1] += 1

    # Filtered data for the annotated sources
    filtered = out / build / "rtl.dat"
    with filtered.open("w") as stream:
        stream.write("# SystemC::Coverage-3\n")
        for key, fields in sorted(kept.items()):
            fields = dict(fields, page=fields["page"].split("__")[0]) if "page" in fields else fields
            text = "".join(f"\001{name}\002{value}" for name, value in fields.items() if name != "h")
            stream.write(f"C '{text}\001h\002{build}' {totals[key]}\n")
    (out / "annotated").mkdir(exist_ok=True)
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated" / build), "--annotate-all",
                               "--annotate-min", "1", str(filtered)],
                              check=True, capture_output=True, text=True).stdout

    print(f"{build}: {len(top_runs)} top-level and {len(unit_runs)} unit runs, "
          f"{len(dropped['excluded'])} points excluded, {len(dropped['outside'])} unit points outside the build")
    print(f"  {'file':32} {'lines':>18} {'branches':>18}")
    line_sum = [0, 0]
    branch_sum = [0, 0]
    for file in sorted(set(lines) | set(branches)):
        line_hit = sum(lines[file].values())
        line_all = len(lines[file])
        branch_hit, branch_all = branches[file]
        print(f"  {file:32} {figure(line_hit, line_all):>18} {figure(branch_hit, branch_all):>18}")
        line_sum = [line_sum[0] + line_hit, line_sum[1] + line_all]
        branch_sum = [branch_sum[0] + branch_hit, branch_sum[1] + branch_all]
    print(f"  {'total':32} {figure(*line_sum):>18} {figure(*branch_sum):>18}")
    if not line_sum[1] or not branch_sum[1]:
        raise Failure(f"{build}: no RTL coverage points")

    # Verilator's own summary of the same points must agree
    summary = (re.search(r"branch\s*: [\d.]+% \(\s*(\d+)/\s*(\d+)\)", annotate),
               re.search(r"all attached points covered\s*: [\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", annotate))
    if None in summary or [int(n) for n in summary[0].groups() + summary[1].groups()] != branch_sum + line_sum:
        raise Failure(f"{build}: the annotation summary disagrees or was not found:\n{annotate}")
    return [100.0 * line_sum[0] / line_sum[1], 100.0 * branch_sum[0] / branch_sum[1]]


# Cover points of the bound checker, by label, summed over the build's runs and the unit runs.
# Unit builds bind only the checkers whose unit they hold.
def cover_points(build, runs, source, labels, absent):
    hits = dict.fromkeys(labels, 0)
    seen = set()
    for path in runs:
        for fields, count in read_points(path):
            if fields["t"] != USER or pathlib.Path(fields["f"]).name != source.name:
                continue
            label = fields.get("o", "")
            if label not in hits:
                raise Failure(f"{path}: cover point {label!r} is not in {source}")
            seen.add(label)
            hits[label] += count
    print(f"{build}: cover points")
    missed = []
    for label in labels:
        state = f"{hits[label]} hits" if label in seen else "not in the data"
        if label in absent:
            state += ", absent from the build"
        print(f"  {label:40} {state}")
        if not hits[label] and label not in absent:
            missed.append(f"{build} {label}")
    return missed


def key_of(fields):
    return (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))


def figure(hit, total):
    return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--units", type=pathlib.Path, nargs="+", required=True)
    parser.add_argument("--cover", type=pathlib.Path, required=True, help="source of the cover points")
    parser.add_argument("--build", nargs="+", action="append", required=True, metavar="NAME DAT")
    parser.add_argument("--absent", nargs="+", action="append", default=[], metavar="NAME LABEL",
                        help="cover points that the build cannot reach")
    args = parser.parse_args()

    try:
        exclusions = read_exclusions(args.exclusions)
        labels = LABEL.findall(args.cover.read_text())
        if not labels:
            raise Failure(f"{args.cover}: no cover points")
        missed = []
        builds = {build[0]: [pathlib.Path(path) for path in build[1:]] for build in args.build}
        absent = collections.defaultdict(set)
        for build, *names in args.absent:
            unknown = set(names) - set(labels)
            if build not in builds or unknown:
                raise Failure(f"--absent {build}: no such build or cover point {sorted(unknown)}")
            absent[build].update(names)
        problems = check_runs(args.units + [path for runs in builds.values() for path in runs])
        for problem in problems:
            print(problem)

        below = []
        units = [path for path in args.units if path.is_file()]
        for build, runs in builds.items():
            present = [path for path in runs if path.is_file()]
            line, branch = report(build, present, units, exclusions, args.out)
            missed += cover_points(build, present + units, args.cover, labels, absent[build])
            for kind, value in (("lines", line), ("branches", branch)):
                if value < GOAL:
                    below.append(f"{build} {kind} {value:.1f}%")
    except (Failure, subprocess.CalledProcessError, OSError) as error:
        print(f"coverage: {error}")
        return 1

    for entry in exclusions:
        if not entry["used"]:
            problems.append(f"{entry['where']}: exclusion matches no point")
            print(problems[-1])
    if below:
        print(f"coverage: below {GOAL:.0f}%: {', '.join(below)}")
    if missed:
        print(f"coverage: cover points not hit: {', '.join(missed)}")
    if problems or below or missed:
        print("coverage: FAIL")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
