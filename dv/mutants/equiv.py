#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the RTL with eqy.

The mutants are deliberate test bugs. The module that holds the mutated line is
read twice, as it is and with the fault, with the default build's files and
without assertions (they drive no output), the RAM wrappers below it kept as
black boxes, and eqy proves the two equal with its SAT strategy, which runs each partition
inside one Yosys process and took a tenth of the CPU time of a solver run per partition. A line of a package function is proved
through every module of the default build that calls that function, each one as the
top. The outcome is "proved" only when eqy passes for every top.
A constant index past the end of an array is read as the simulator reads it, with a warning:
the write is dropped and the read gives the default value.
"""
import argparse
import pathlib
import re
import shutil
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"

EQY = """[gold]
read_slang -DSYNTHESIS --ignore-assertions -Wno-error=index-oob {boxes} {gold_files} --top {top}
hierarchy -top {top}
proc -norom
flatten
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --ignore-assertions -Wno-error=index-oob {boxes} {gate_files} --top {top}
hierarchy -top {top}
proc -norom
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 2
"""


def package_users(text, number, sources):
    """Modules of the file list that call the package function holding line number."""
    lines = text.splitlines()
    name = None
    for index in range(number, -1, -1):
        if index < number and re.match(r"\s*endfunction\b", lines[index]):
            return []
        found = re.match(r"\s*function\s+(?:automatic\s+)?.*?(\w+)\s*\(", lines[index])
        if found:
            name = found.group(1)
            break
    if name is None:
        return []
    tops = []
    for source in sources:
        if source.endswith("_pkg.sv"):
            continue
        user = (ROOT / source).read_text()
        if re.search(rf"\b{name}\s*\(", user):
            tops += re.findall(r"^module\s+(\w+)", user, re.M)
    return tops


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("--outcome", required=True)
    args = parser.parse_args()

    rows = [line.split("\t") for line in TABLE.read_text().splitlines() if line.startswith("M")]
    row = next(r for r in rows if r[0] == args.ident)
    file, old, new = row[2], row[5], row[6]
    work = WORK / f"equiv-{args.ident}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    sources = [line.strip() for line in (ROOT / "rtl/chb_default.f").read_text().splitlines()
               if line.strip().endswith(".sv")]
    copies = [str(ROOT / source) for source in sources]
    gold_text = (ROOT / file).read_text()
    lines = gold_text.splitlines(keepends=True)
    matches = [n for n, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if not matches:
        pathlib.Path(args.outcome).write_text("line gone\n")
        return 0
    number = min(matches, key=lambda n: abs(n + 1 - int(row[3])))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new + "\n"
    (work / "gate.sv").write_text("".join(lines))
    gold = str(ROOT / file)
    gate = "gate.sv"
    if file.endswith("_pkg.sv"):
        tops = package_users(gold_text, number, sources)
        if not tops:
            pathlib.Path(args.outcome).write_text("not proved (no module calls the package line)\n")
            return 0
    else:
        tops = [re.search(r"^module\s+(\w+)", gold_text, re.M).group(1)]
    # The RAM wrappers stay black boxes on both sides and are matched by instance. The frontend
    # flattens as it elaborates, so they are named to it rather than boxed afterwards.
    rams = sorted(path.stem for path in (ROOT / "rtl/common").glob("chb_ram_*.sv"))
    gold_files = " ".join(copies)
    gate_files = " ".join(gate if c == gold else c for c in copies)
    outcomes = []
    for top in tops:
        boxes = " ".join(f"--blackboxed-module {ram}" for ram in rams if ram != top)
        run = work / top if len(tops) > 1 else work
        run.mkdir(exist_ok=True)
        if run != work:
            shutil.copy(work / gate, run / gate)
        (run / "proof.eqy").write_text(EQY.format(boxes=boxes, gold_files=gold_files, gate_files=gate_files,
                                                  top=top))
        result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=run, capture_output=True, text=True)
        (run / "eqy.out").write_text(result.stdout + result.stderr)
        outcome = "proved" if result.returncode == 0 else f"not proved (eqy exit {result.returncode})"
        failed = sorted(set(re.findall(r"Could not prove equivalence of partition '([^']+)'[^:]*: (.+)",
                                       result.stdout)))
        if failed:
            outcome += "; " + ", ".join(f"{name}: {reason}" for name, reason in failed)
        outcomes.append((top, outcome))
    if len(outcomes) == 1:
        outcome = outcomes[0][1]
    elif all(result == "proved" for _, result in outcomes):
        outcome = "proved"
    else:
        outcome = "not proved (" + "; ".join(f"{top}: {result}" for top, result in outcomes) + ")"
    pathlib.Path(args.outcome).write_text(outcome + "\n")
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
