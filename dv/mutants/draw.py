#!/usr/bin/env python3
# Mutant draw

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "kind", "file", "line", "old", "new", "test", "result"]
TITLE = (
    "# Deliberate bugs, each planted alone in a copy of the RTL to check that the named test"
    " catches it. None of them is ever part of the design."
)

# Unit testbench that exercises each RTL file, by file name prefix
TESTS = [
    ("rtl/common/", "gfh_common"),
    ("rtl/gfh_rx", "gfh_frontend"),
    ("rtl/gfh_dgram", "gfh_frontend"),
    ("rtl/gfh_arb", "gfh_arb"),
    ("rtl/gfh_seq", "gfh_seq"),
    ("rtl/gfh_merge", "gfh_store"),
    ("rtl/gfh_hold", "gfh_store"),
    ("rtl/gfh_out", "gfh_store"),
    ("rtl/gfh_spill", "gfh_spill"),
    ("rtl/gfh_axi", "gfh_spill"),
    ("rtl/gfh_rcv", "gfh_rcv"),
    ("rtl/gfh_rply", "gfh_rcv"),
    ("rtl/", "top_u"),
]

# Fault operators, tried in this order of preference for each line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!]) < (?!=)", " <= "),
    (r"(?<![<>=!]) > (?!=)", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\w) \+ (?=\S)", " - "),
    (r"(?<=\w) - (?=\S)", " + "),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
    (r"'1\b", "'0"),
    (r"'0\b", "'1"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|state|phase|mode|_q <= [A-Z]|\?")
SKIP = re.compile(
    r"^\s*(//|`|input|output|parameter|localparam|typedef|logic|import|module|endmodule|"
    r"function|endfunction|task|end\b|begin\b|default|\)|\.|for \(|\w+_t\s+\w+;)"
)


def test_for(path):
    for prefix, test in TESTS:
        if path.startswith(prefix):
            return test
    return "top_u"


def unit_of(path):
    name = Path(path).stem
    return "common" if "/common/" in path else "_".join(name.split("_")[:2])


def candidates():
    files = subprocess.run(
        ["git", "ls-files", "rtl/*.sv", "rtl/common/*.sv"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    ).stdout.split()
    lines = []
    for name in files:
        if name.endswith("gfh_pkg.sv"):
            continue
        in_assert = False
        for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
            if "GFH_ASSERT" in text or "GFH_COVER" in text or "GFH_ASSUME" in text:
                in_assert = True
            if in_assert:
                in_assert = not text.rstrip().endswith(")")
                continue
            if SKIP.match(text) or not any(re.search(op, text) for op, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            lines.append(f"{kind}\t{name}\t{number}")
    return lines


def shuffled(lines, seed):
    # shuf draws the lines, seeded so the draw can be repeated
    source = subprocess.run(
        ["bash", "-c", f"yes {seed} | head -c 1048576"], capture_output=True, check=True
    ).stdout
    seed_file = ROOT / "build" / "mutants" / "seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(
        ["shuf", f"--random-source={seed_file}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.split("\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        rows = [line.split("\t") for line in TABLE.read_text().splitlines()
                if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], row[3]) for row in rows}
    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1
    rng = random.Random(args.seed + len(rows))

    # Take lines unit by unit in turn, so every unit gets its share
    by_unit = {}
    for entry in shuffled(candidates(), args.seed + len(rows)):
        if entry:
            by_unit.setdefault(unit_of(entry.split("\t")[1]), []).append(entry)
    order = sorted(by_unit)
    rng.shuffle(order)

    # Keep half of the whole table in control logic, also when a later draw adds only a few rows
    have = sum(row[1] == "control" for row in rows)
    control = min(args.count, max(0, (len(rows) + args.count) // 2 - have))
    wanted = {"control": control, "data": args.count - control}
    added = []
    while any(wanted.values()) and any(by_unit.values()):
        for unit in order:
            for entry in list(by_unit[unit]):
                kind, name, number = entry.split("\t")
                by_unit[unit].remove(entry)
                if wanted[kind] == 0 or (name, number) in taken:
                    continue
                text = (ROOT / name).read_text().splitlines()[int(number) - 1]
                applicable = [(op, new) for op, new in OPERATORS if re.search(op, text)]
                op, new = rng.choice(applicable)
                match = rng.choice(list(re.finditer(op, text)))
                mutated = text[: match.start()] + new + text[match.end():]
                added.append([f"M{next_id:02d}", kind, name, number, text.strip(),
                              mutated.strip(), test_for(name), "not run"])
                next_id += 1
                wanted[kind] -= 1
                break
            if not any(wanted.values()):
                break

    # Append only, so a later draw never changes an existing row
    with TABLE.open("a" if rows else "w") as table:
        if not rows:
            table.write(TITLE + "\n" + "\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"draw: {len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
