#!/usr/bin/env python3
"""Draw mutant lines once with shuf and append them to mutants.tsv."""
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
SEED_TEXT = "berezina-mutants-first-draw"

# unit name, source folder, file pattern, test that must catch its faults (a unit testbench
# target, or tb:NAME for one top-level test)
UNITS = [
    ("front", "rtl/front", "*.sv", "unit-front"),
    ("sched", "rtl/sched", "*.sv", "unit-sched"),
    ("walker", "rtl/walk", "*.sv", "unit-walker"),
    ("qload", "rtl/qload", "*.sv", "unit-qload"),
    ("fetch", "rtl/fetch", "*.sv", "unit-fetch"),
    ("compute", "rtl/compute", "*.sv", "unit-compute"),
    ("wb", "rtl/wb", "*.sv", "unit-wb"),
    ("tracker", "rtl/append", "bza_tracker.sv", "unit-tracker"),
    ("append", "rtl/append", "bza_append*.sv", "tb:append_decode"),
]

# units of the first draw of 30, the others were added with --add
FIRST_DRAW = ("front", "sched", "walker", "qload", "fetch", "compute", "wb")

# fixed operator list, tried in order of a second shuf over the applicable ones
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("true-false", r"1'b1", "1'b0"),
    ("false-true", r"1'b0", "1'b1"),
    ("plus-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-plus", r"(?<=\s)-(?=\s)", "+"),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("drop-not", r"!(?=[a-z_(])", ""),
    ("bitand-bitor", r"(?<=\s)&(?=\s)", "|"),
]

CONTROL = re.compile(
    r"\b(if|else|case|valid|ready|state|count|full|empty|credit|kill|last|first|"
    r"grant|busy|pending|done|free|hold|retire|issue|ack|req)\w*")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|"
                  r"typedef|assert|cover|assume|`|\)|\(|end\b|begin\b)")


def shuf(items, salt):
    data = "\n".join(items) + "\n"
    out = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes '{SEED_TEXT}-{salt}')"],
        input=data, capture_output=True, text=True, check=True)
    return [line for line in out.stdout.split("\n") if line]


def candidates(units):
    rows = []
    for unit, folder, pattern, test in UNITS:
        if unit not in units:
            continue
        for path in sorted((ROOT / folder).glob(pattern)):
            if path.name.endswith("_chk.sv") or path.name.endswith("_pkg.sv"):
                continue
            if "table" in path.name:
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.match(text) or "//" in text:
                    continue
                ops = [name for name, pattern, _ in OPERATORS if re.search(pattern, text)]
                if not ops:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((unit, kind, str(path.relative_to(ROOT)), number, text, test))
    return rows


def mutant_line(index, row):
    unit, kind, file, number, text, test = row
    ops = [op for op in OPERATORS if re.search(op[1], text)]
    name, pattern, replacement = next(
        op for key in shuf([o[0] for o in ops], f"{file}:{number}") for op in ops
        if op[0] == key)
    new = re.sub(pattern, replacement, text, count=1)
    return "\t".join([f"M{index:02d}", unit, kind, file, str(number), name,
                      text.strip(), new.strip(), test])


def first_draw():
    rows = candidates(FIRST_DRAW)
    picked = []
    for kind in ("control", "data"):
        keys = [f"{r[2]}:{r[3]}" for r in rows if r[1] == kind]
        chosen = shuf(keys, kind)[:15]
        picked += [r for key in chosen for r in rows if f"{r[2]}:{r[3]}" == key]
    lines = ["id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest"]
    lines += [mutant_line(index, row) for index, row in enumerate(picked, start=1)]
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"draw.py: {len(picked)} mutants written to {TABLE.relative_to(ROOT)}")


def added_draw(shares):
    # Each unit's share is split evenly between control and data lines and drawn with its
    # own salt, so adding a unit never moves the rows drawn before.
    table = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    taken = {f"{row[3]}:{row[4]}" for row in table}
    index = max(int(row[0][1:]) for row in table)
    added = []
    for unit, count in shares:
        rows = [r for r in candidates((unit,)) if f"{r[2]}:{r[3]}" not in taken]
        for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
            keys = [f"{r[2]}:{r[3]}" for r in rows if r[1] == kind]
            chosen = shuf(keys, f"{unit}-{kind}")[:share]
            if len(chosen) < share:
                sys.exit(f"draw.py: {unit} has only {len(chosen)} {kind} lines")
            for key in chosen:
                index += 1
                row = next(r for r in rows if f"{r[2]}:{r[3]}" == key)
                added.append(mutant_line(index, row))
    with TABLE.open("a") as table_file:
        table_file.write("\n".join(added) + "\n")
    print(f"draw.py: {len(added)} mutants added to {TABLE.relative_to(ROOT)}")


def main():
    # usage: draw.py, or draw.py --add UNIT=COUNT...
    if len(sys.argv) > 2 and sys.argv[1] == "--add":
        shares = [(arg.split("=")[0], int(arg.split("=")[1])) for arg in sys.argv[2:]]
        known = {unit[0] for unit in UNITS}
        if any(unit not in known for unit, _ in shares):
            sys.exit("draw.py: unknown unit")
        added_draw(shares)
    elif TABLE.exists() and TABLE.read_text().strip():
        sys.exit("draw.py: the table exists; later draws only add rows (pass --add UNIT=COUNT)")
    else:
        first_draw()


if __name__ == "__main__":
    main()
