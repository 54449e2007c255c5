#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table (deliberate test bugs).

Lines are drawn once with shuf from each unit's candidate lines, half from
control logic and half from data paths. Each drawn line gets the first
operator of OPERATORS that changes it. Later draws only append rows. With
--since, only lines added or changed after that commit are drawn.
"""
import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
NOTE = "# Deliberate test bugs: each row is one fault, applied only to a copy of the tree.\n"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Unit, its files and the unit test that must catch its faults
UNITS = {
    "corr": ("rtl/chb_corr*.sv", "tb_corr_code"),
    "code": ("rtl/chb_code*.sv", "tb_code"),
    "sched": ("rtl/chb_sched*.sv", "tb_sched"),
    "fe": ("rtl/chb_fe*.sv", "tb_fe"),
    "buf": ("rtl/chb_buf*.sv", "tb_buf"),
    "time": ("rtl/chb_time*.sv", "tb_time"),
    "host": ("rtl/chb_host*.sv", "tb_host"),
    "acq": ("rtl/chb_acq*.sv", "tb_acq"),
    "fft": ("rtl/chb_fft*.sv", "tb_fft"),
    "det": ("rtl/chb_det*.sv", "tb_det"),
    "itf": ("rtl/chb_itf*.sv", "tb_itf"),
    "loop": ("rtl/chb_loop*.sv", "loop"),
}

# Fixed operator list, tried in this order on the right-hand side of a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<!\+)\+(?![+:])", "-"),
    (r"(?<![-'])-(?![->:])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&'])&(?!&)", "|"),
    (r"(?<![|'])\|(?!\|)", "&"),
    (r"\^", "|"),
]

CONTROL = re.compile(r"\b(if|case|state|\w*_(vld|valid|ready|first|last|full|empty|busy|pend|done|en|cnt|count)\w*)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|function"
                  r"|end|begin|assert|assume|cover|genvar|\w+\s*:\s*assert|$"
                  r"|(logic|wire|reg|bit|int|\w+_t)\b(?!\s*(<=|=)))")
# Lint sinks that gather unread bits drive nothing, so a fault there is equivalent by construction.
SINK = re.compile(r"^\s*assign\s+unused_\w*\s*=")


def split_rhs(text):
    """Left part kept as is, and the part an operator may change."""
    for marker in ("<=", "="):
        if marker in text and not text.lstrip().startswith(("if", "else")):
            head, sep, tail = text.partition(marker)
            return head + sep, tail
    return "", text


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def mutate(text):
    """Apply the first operator that matches outside a bit or part select."""
    head, tail = split_rhs(text)
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, tail):
            if outside_brackets(tail, match.start()):
                return head + tail[:match.start()] + replacement + tail[match.end():]
    return None


def changed_lines(commit, pattern):
    """Line numbers of the working tree that differ from commit, by file."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", pattern], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout
    lines = {}
    file = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and file:
            start, _, count = re.match(r"@@ -\S+ \+(\S+) @@", text).group(1).partition(",")
            count = int(count) if count else 1
            lines.setdefault(file, set()).update(range(int(start), int(start) + count))
    return lines


def candidates(pattern, changed=None):
    """(file, line, text, kind) of every line outside the assertions that an operator changes."""
    rows = []
    for path in sorted(ROOT.glob(pattern)):
        name = str(path.relative_to(ROOT))
        in_assertions = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            if re.match(r"\s*// ASSERTIONS", line):
                in_assertions = True
            body = line.split("//")[0].rstrip()
            if in_assertions or SKIP.match(body) or SINK.match(body) or mutate(body) is None:
                continue
            if changed is not None and number not in changed.get(name, ()):
                continue
            kind = "control" if CONTROL.search(body) or re.search(r"<=\s*1'b[01]\s*;", body) else "data"
            rows.append((name, number, body, kind))
    return rows


def shuf(keys, count, seed_name):
    seed_file = ROOT / "build/mutants" / seed_name
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((seed_name + "\n").encode() * 4096)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="".join(k + "\n" for k in keys), capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", default=list(UNITS))
    parser.add_argument("--per-unit", type=int, default=4, help="faults per unit, half control, half data")
    parser.add_argument("--seed-name", default="cahaba-mutant-draw-one")
    parser.add_argument("--since", metavar="COMMIT", help="draw only lines added or changed since this commit")
    args = parser.parse_args()

    rows = TABLE.read_text().splitlines(keepends=True) if TABLE.exists() else [NOTE, HEADER]
    taken = {tuple(r.split("\t")[2:4]) for r in rows[2:]}
    # Ids continue from the highest one, since earlier draws left gaps.
    number = max((int(r.split("\t")[0][1:]) for r in rows[2:]), default=0)
    for unit in args.units:
        pattern, test = UNITS[unit]
        changed = changed_lines(args.since, pattern) if args.since else None
        pool = {f"{f}:{n}": (t, k) for f, n, t, k in candidates(pattern, changed) if (f, str(n)) not in taken}
        for kind, count in (("control", (args.per_unit + 1) // 2), ("data", args.per_unit // 2)):
            keys = [key for key, (_, k) in pool.items() if k == kind]
            for key in shuf(keys, count, f"{args.seed_name}-{unit}-{kind}"):
                file, line = key.rsplit(":", 1)
                text = pool[key][0]
                number += 1
                rows.append(f"M{number:02d}\t{unit}\t{file}\t{line}\t{kind}\t{text.strip()}\t"
                            f"{mutate(text).strip()}\t{test}\n")
    TABLE.write_text("".join(rows))
    print(f"{len(rows) - 2} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
