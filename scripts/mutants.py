#!/usr/bin/env python3
"""Planted one-line RTL faults: draw the table once, then run each row.

draw: picks lines with shuf (half control, half data) from the unit RTL and
      applies the first operator of a fixed list that matches the line.
replace: drops the rows whose line is gone from its file and draws one new
      row for each, from the same unit and of the same kind.
run:  applies each row to a copy of rtl/, builds and runs the row's test, and
      reports killed, survived or no build (a build error is never a kill).
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/tests/cases/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1'b1", "- 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\bif \(|\bcase\b|\?|valid|ready|state|grant|req|pop|push|full|empty|enable|flush")

# the test that each unit's rows run against
UNIT_TESTS = {
    "bl_ingress": "unit:ingress",
    "bl_segbuf": "unit:segbuf_alloc",
    "bl_sched": "top:rate_quad",
    "bl_flit_tx": "unit:gbn",
    "bl_flit_rx": "unit:gbn",
    "bl_rxbuf": "unit:rxbuf",
    "bl_link": "top:reset_a",
    "bl_tunnel": "top:apb_registers",
}


def unit_of(path):
    name = os.path.basename(path)
    for unit in UNIT_TESTS:
        if name == unit + ".sv" or name.startswith(unit + "_"):
            return unit
    return None


def candidates():
    lines = []
    for name in sorted(os.listdir("rtl")):
        path = os.path.join("rtl", name)
        unit = unit_of(path)
        if unit is None or not name.endswith(".sv"):
            continue
        in_checks = False
        for number, text in enumerate(open(path), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if stripped.startswith("`endif"):
                in_checks = False
            if in_checks or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|module|import|typedef)\b", stripped):
                continue
            if any(re.search(pattern, stripped) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(stripped) else "data"
                lines.append((unit, path, number, kind, text.rstrip("\n")))
    return lines


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def shuf(items, count, seed):
    source = f"/tmp/bl_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        sys.exit(f"{TABLE} exists; rows are only added with --add")
    rows = []
    if os.path.exists(TABLE):
        rows = list(csv.DictReader(filter(lambda l: not l.startswith("#"), open(TABLE)), delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates() if (c[1], str(c[2])) not in taken]
    keys = [f"{c[1]}:{c[2]}" for c in pool]
    index = {f"{c[1]}:{c[2]}": c for c in pool}
    picked = []
    for kind in ("control", "data"):
        picked += shuf([k for k in keys if index[k][3] == kind], args.count // 2, args.seed)
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for key in picked:
        unit, path, number, kind, text = index[key]
        rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number), "kind": kind,
                     "old": text.strip(), "new": mutate(text).strip(), "test": UNIT_TESTS[unit]})
        next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE}")


def read_table():
    return list(csv.DictReader(filter(lambda l: not l.startswith("#"), open(TABLE)), delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def line_gone(row):
    if not os.path.exists(row["file"]):
        return True
    return all(text.strip() != row["old"] for text in open(row["file"]))


def replace(args):
    rows = read_table()
    gone = [row for row in rows if line_gone(row)]
    kept = [row for row in rows if not line_gone(row)]
    # kept rows follow their text to its nearest line
    for row in kept:
        lines = [text.strip() for text in open(row["file"])]
        matches = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        row["line"] = str(min(matches, key=lambda n: abs(n - int(row["line"]))))
    taken = {(row["file"], row["old"]) for row in kept}
    pool = [c for c in candidates() if (c[1], c[4].strip()) not in taken]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = []
    for unit in sorted({row["unit"] for row in gone}):
        for kind in ("control", "data"):
            count = sum(1 for row in gone if row["unit"] == unit and row["kind"] == kind)
            if count == 0:
                continue
            index = {f"{c[1]}:{c[2]}": c for c in pool if c[0] == unit and c[3] == kind}
            for key in shuf(sorted(index), count, args.seed):
                _, path, number, _, text = index[key]
                added.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                              "kind": kind, "old": text.strip(), "new": mutate(text).strip(),
                              "test": UNIT_TESTS[unit]})
                next_id += 1
    for row in gone:
        print(f"row {row['id']} leaves the table: line gone from {row['file']}")
    for row in added:
        print(f"row {row['id']} added: {row['unit']} {row['kind']} {row['file']}:{row['line']}")
    write_table(kept + added)


def run_row(row, build):
    work = os.path.join(build, "mutants", f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row, "line gone"
        number = min(matches, key=lambda i: abs(i - number))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(target, "w").write("\n".join(lines))
    kind, test = row["test"].split(":")
    make = ["make", "--no-print-directory", f"BUILD={work}/build", f"RTL_F={work}/rtl/bl_d2d.f", "JOBS=4"]
    if kind == "unit":
        build_cmd = make + [f"unit-{test}"]
    else:
        build_cmd = make + ["top", f"TESTS={test}"]
    log = os.path.join(work, "run.log")
    with open(log, "w") as handle:
        result = subprocess.run(build_cmd, stdout=handle, stderr=subprocess.STDOUT, timeout=1800)
    binary = (f"{work}/build/unit/{test}/obj/tb_{test}" if kind == "unit"
              else f"{work}/build/top/obj/tb_top")
    if not os.path.exists(binary):
        return row, "no build"
    return row, "survived" if result.returncode == 0 else "killed"


def run(args):
    rows = list(csv.DictReader(filter(lambda l: not l.startswith("#"), open(TABLE)), delimiter="\t"))
    units = set(args.units.split(",")) if args.units else None
    selected = [row for row in rows if units is None or row["unit"] in units]
    waived = {}
    if os.path.exists(args.waivers):
        for line in open(args.waivers):
            if line.strip() and not line.startswith("#"):
                ident, reason = line.rstrip("\n").split("\t", 1)
                waived[ident] = reason
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_row(r, args.build), selected):
            note = ""
            if outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif outcome == "survived":
                failures += 1
            print(f"mutant {row['id']:>3} {row['unit']:<11} {outcome:<10} {row['test']:<22} "
                  f"{row['file']}:{row['line']}{note}")
    kept = sum(1 for row in selected)
    print(f"{kept} mutants run, {failures} survived without a waiver")
    sys.exit(1 if failures else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--add", action="store_true")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--waivers", default="dv/tests/cases/mutant_waivers.tsv")
    replace_parser = sub.add_parser("replace")
    replace_parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()
    {"draw": draw, "replace": replace, "run": run}[args.command](args)


if __name__ == "__main__":
    main()
