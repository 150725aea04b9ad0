#!/usr/bin/env python3
"""Draw mutant lines once with shuf and append them to mutants.tsv."""
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
SEED_TEXT = "berezina-mutants-first-draw"

# unit name, source folder, testbench that must catch its faults
UNITS = [
    ("front", "rtl/front", "unit-front"),
    ("sched", "rtl/sched", "unit-sched"),
    ("walker", "rtl/walk", "unit-walker"),
    ("qload", "rtl/qload", "unit-qload"),
    ("fetch", "rtl/fetch", "unit-fetch"),
    ("compute", "rtl/compute", "unit-compute"),
    ("wb", "rtl/wb", "unit-wb"),
]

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


def candidates():
    rows = []
    for unit, folder, test in UNITS:
        for path in sorted((ROOT / folder).glob("*.sv")):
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


def main():
    if TABLE.exists() and TABLE.read_text().strip():
        sys.exit("draw.py: the table exists; later draws only add rows (pass --add N)")
    rows = candidates()
    picked = []
    for kind in ("control", "data"):
        keys = [f"{r[2]}:{r[3]}" for r in rows if r[1] == kind]
        chosen = shuf(keys, kind)[:15]
        picked += [r for key in chosen for r in rows if f"{r[2]}:{r[3]}" == key]
    lines = ["id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest"]
    for index, (unit, kind, file, number, text, test) in enumerate(picked, start=1):
        ops = [op for op in OPERATORS if re.search(op[1], text)]
        name, pattern, replacement = next(
            op for key in shuf([o[0] for o in ops], f"{file}:{number}") for op in ops
            if op[0] == key)
        new = re.sub(pattern, replacement, text, count=1)
        lines.append("\t".join([f"M{index:02d}", unit, kind, file, str(number), name,
                                text.strip(), new.strip(), test]))
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"draw.py: {len(picked)} mutants written to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
