#!/usr/bin/env python3
import argparse
import csv
import pathlib
import re
import subprocess
import sys

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01']*)")
RECORD = re.compile(r"^C '.*' \d+$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")


def fields(record):
    return dict(FIELD.findall(record))


def passing(logs, data):
    # a top-level test that passed wrote NAME.BUILD.dat beside its log NAME.BUILD.log
    runs = {}
    for log in sorted(logs.glob("*.log")):
        lines = log.read_text(errors="replace").splitlines()
        results = [line for line in lines if line.startswith("RESULT ")]
        if results and results[-1] == "RESULT PASS" and "coverage: no model built" in lines:
            print(f"coverage: {log.name} passed without building a model, it has no data")
        elif results and results[-1] == "RESULT PASS":
            runs[log.stem] = data / f"{log.stem}.dat"
        else:
            print(f"coverage: {log.name} did not pass, its data is left out")
    return runs


def check(path):
    # a data file is its header line, then one record and count per line
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        return "has no coverage header"
    for number, line in enumerate(lines[1:], 2):
        if not RECORD.match(line):
            return f"cannot be read at line {number}"
    if len(lines) < 2:
        return "holds no records"
    return None


def normalize(source, target):
    # instances of one module share their points: the hierarchy goes, and the page keeps the module name only
    with open(source, errors="replace") as inp, open(target, "w") as out:
        for line in inp:
            if line.startswith("C '"):
                line = re.sub("\x01h\x02[^\x01']*", "", line)
                line = re.sub("(\x01page\x02v_[a-z_]+/[A-Za-z0-9_]+?)__[A-Za-z0-9_]*", r"\1", line)
            out.write(line)


def summary(dat):
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(dat)],
                            capture_output=True, text=True)
    counts = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(counts) != {"line", "branch"}:
        sys.exit(f"coverage: FAIL no line and branch summary for {dat}:\n{result.stdout}{result.stderr}")
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True, type=pathlib.Path)
    parser.add_argument("--data", required=True, type=pathlib.Path)
    parser.add_argument("--unit-data", nargs="*", default=[], type=pathlib.Path)
    parser.add_argument("--points", required=True, type=pathlib.Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--work", required=True, type=pathlib.Path)
    args = parser.parse_args()

    if not args.logs.is_dir() or not any(args.logs.glob("*.log")):
        sys.exit(f"coverage: FAIL no top-level test logs in {args.logs}")
    inputs = passing(args.logs, args.data)
    for path in args.unit_data:
        inputs[f"unit_{path.parent.name}"] = path
    if not inputs:
        sys.exit("coverage: FAIL no data files")
    broken = []
    for run, path in sorted(inputs.items()):
        problem = "is missing" if not path.is_file() else check(path)
        if problem:
            broken.append(f"{path} ({run}) {problem}")
    if broken:
        sys.exit("coverage: FAIL data files that cannot be used:\n  " + "\n  ".join(broken))
    print(f"coverage: data of {len(inputs)} runs")

    # normalize, then merge with verilator_coverage
    args.work.mkdir(parents=True, exist_ok=True)
    plain = args.work / "plain"
    plain.mkdir(exist_ok=True)
    for old in plain.glob("*.dat"):
        old.unlink()
    hits = {}
    for run, path in inputs.items():
        normalize(path, plain / f"{run}.dat")
        for line in open(path, errors="replace"):
            if "\x01t\x02user" in line and not line.endswith(" 0\n"):
                name = fields(line.rsplit(" ", 1)[0]).get("o", "")
                hits.setdefault(name, []).append(run)
    merged = args.work / "merged.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + sorted(str(p) for p in plain.glob("*.dat")),
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        sys.exit(f"coverage: FAIL verilator_coverage could not merge the data:\n{result.stdout}{result.stderr}")

    # split the rtl records by unit
    header = []
    units = {}
    user = {}
    for line in merged.read_text(errors="replace").splitlines(keepends=True):
        if not line.startswith("C '"):
            header.append(line)
            continue
        record, count = line.rsplit(" ", 1)
        info = fields(record)
        if info.get("t") == "user":
            name = info.get("o", "")
            user[name] = user.get(name, 0) + int(count)
            continue
        path = info.get("f", "")
        if not path.startswith("rtl/"):
            continue
        parts = path.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        units.setdefault(unit, []).append(line)
    if not units:
        sys.exit("coverage: FAIL no rtl records in the merged data")

    split = args.work / "units"
    split.mkdir(exist_ok=True)
    every = split / "rtl.dat"
    every.write_text("".join(header) + "".join(line for lines in units.values() for line in lines))
    print(f"{'unit':10} {'lines':>18} {'branches':>18}")
    for unit in sorted(units):
        path = split / f"{unit}.dat"
        path.write_text("".join(header) + "".join(units[unit]))
        counts = summary(path)
        line_hit, line_total = counts["line"]
        branch_hit, branch_total = counts["branch"]
        print(f"{unit:10} {percent(line_hit, line_total):6.1f}% {line_hit:5}/{line_total:<5}"
              f" {percent(branch_hit, branch_total):6.1f}% {branch_hit:5}/{branch_total:<5}")
    counts = summary(every)
    line_hit, line_total = counts["line"]
    branch_hit, branch_total = counts["branch"]
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':10} {line_percent:6.1f}% {line_hit:5}/{line_total:<5}"
          f" {branch_percent:6.1f}% {branch_hit:5}/{branch_total:<5}")

    failed = False
    if line_percent < args.target or branch_percent < args.target:
        print(f"coverage: FAIL total line or branch coverage is below {args.target:g}%")
        failed = True

    # cover points of the test plan
    with open(args.points, newline="") as table:
        listed = [row["Cover point"] for row in csv.DictReader(table)]
    for name in listed:
        if name not in user:
            print(f"coverage: FAIL cover point {name} is not in the data")
            failed = True
        elif user[name] == 0:
            print(f"coverage: FAIL cover point {name} was not hit")
            failed = True
        else:
            runs = hits.get(name, [])
            print(f"cover point {name} hit {user[name]} times in {len(runs)} runs ({', '.join(sorted(runs)[:4])})")
    for name in sorted(set(user) - set(listed)):
        print(f"cover point {name} (not in the test plan) hit {user[name]} times")
    hit = sum(1 for name in listed if user.get(name, 0) > 0)
    print(f"cover points: {hit} of {len(listed)} hit")

    if failed:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
