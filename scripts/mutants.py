#!/usr/bin/env python3
"""Planted one-line RTL faults, each applied to a copy of rtl/."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

TABLE = "dv/tests/cases/mutants.tsv"
TOP_LIST = "dv/tests/top_tests.txt"
TOP_KNOWN = "dv/tests/known_issues.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver", "next"]
TITLE = "# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n"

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

# the test that a newly drawn row of each unit runs against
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

# an elaboration check that fires ($error, $fatal) is a build error, not a kill
BUILD_ERRORS = ["-Werror-USERERROR", "-Werror-USERFATAL"]

# outcomes that fail the run, besides a survivor without a waiver
FAILING = {"no build", "build time-out", "time-out", "line gone", "test fails unmutated"}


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


def next_line(path, number):
    """The first nonblank line after line number, which tells apart lines of equal text."""
    lines = open(path).read().split("\n")
    for text in lines[number:]:
        if text.strip():
            return text.strip()
    return ""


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


def read_table():
    rows = list(csv.DictReader(filter(lambda l: not l.startswith("#"), open(TABLE)), delimiter="\t",
                               quoting=csv.QUOTE_NONE))
    for row in rows:
        row["waiver"] = row.get("waiver") or ""
        row["next"] = row.get("next") or ""
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write(TITLE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, quotechar=None)
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        sys.exit(f"{TABLE} exists; rows are only added with --add")
    rows = read_table() if os.path.exists(TABLE) else []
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
                     "old": text.strip(), "new": mutate(text).strip(), "test": UNIT_TESTS[unit],
                     "waiver": "", "next": next_line(path, number)})
        next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE}")


def place_rows(rows):
    """Follow each row's text to a line of its file and return the rows whose line is gone.

    An occurrence whose next line matches the row's is taken first. Where the text occurs
    more than once and no occurrence has a matching next line, the line is taken as gone,
    because an equal line elsewhere is a different fault. Rows that share a file and a
    text take distinct occurrences, nearest first."""
    gone = []
    groups = {}
    for row in rows:
        groups.setdefault((row["file"], row["old"]), []).append(row)
    for (path, old), group in groups.items():
        if not os.path.exists(path):
            gone += group
            continue
        found = [i + 1 for i, text in enumerate(open(path)) if text.strip() == old]
        pairs = []
        for row in group:
            for number in found:
                same = not row["next"] or next_line(path, number) == row["next"]
                if same or len(found) == 1:
                    pairs.append((not same, abs(number - int(row["line"])), number, int(row["id"])))
        placed = {}
        for _, _, number, ident in sorted(pairs):
            if ident not in placed and number not in placed.values():
                placed[ident] = number
        for row in group:
            if int(row["id"]) in placed:
                row["line"] = str(placed[int(row["id"])])
                row["next"] = next_line(path, placed[int(row["id"])])
            else:
                gone.append(row)
    return gone


def apply_row(row, root):
    """Copy rtl/ under root and apply the row there; False when its line is not found."""
    shutil.rmtree(os.path.join(root, "rtl"), ignore_errors=True)
    shutil.copytree("rtl", os.path.join(root, "rtl"))
    target = os.path.join(root, row["file"])
    lines = open(target).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(target, "w").write("\n".join(lines))
    return True


def builds(row, root):
    """Verilator lint of the full build with the row applied."""
    if not apply_row(row, root):
        return False
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style"] + BUILD_ERRORS
    result = subprocess.run(command + ["-F", os.path.join(root, "rtl", "bl_d2d.f"), "--top-module", "bl_d2d"],
                            capture_output=True, text=True)
    return result.returncode == 0


def replace(args):
    rows = read_table()
    gone = place_rows(rows)
    scratch = os.path.join(os.path.abspath(args.build), "mutants", "check")
    placed = [row for row in rows if row not in gone]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        built = list(pool.map(lambda row: builds(row, os.path.join(scratch, row["id"])), placed))
    broken = [row for row, ok in zip(placed, built) if not ok]
    kept = [row for row in rows if row not in gone and row not in broken]
    taken = {(row["file"], row["old"]) for row in kept}
    pool = [c for c in candidates() if (c[1], c[4].strip()) not in taken]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    added = []
    dropped = gone + broken
    for unit in sorted({row["unit"] for row in dropped}):
        for kind in ("control", "data"):
            count = sum(1 for row in dropped if row["unit"] == unit and row["kind"] == kind)
            if count == 0:
                continue
            index = {f"{c[1]}:{c[2]}": c for c in pool if c[0] == unit and c[3] == kind}
            # a drawn line that does not build is passed over for the next one in shuf order
            for key in shuf(sorted(index), len(index), args.seed):
                if count == 0:
                    break
                _, path, number, _, text = index[key]
                row = {"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                       "kind": kind, "old": text.strip(), "new": mutate(text).strip(),
                       "test": UNIT_TESTS[unit], "waiver": "", "next": next_line(path, number)}
                if not builds(row, scratch):
                    continue
                added.append(row)
                next_id += 1
                count -= 1
    for row in gone:
        print(f"row {row['id']} leaves the table: line gone from {row['file']}")
    for row in broken:
        print(f"row {row['id']} leaves the table: it does not build")
    for row in added:
        print(f"row {row['id']} added: {row['unit']} {row['kind']} {row['file']}:{row['line']}")
    write_table(kept + added)


def test_line(test):
    """Resolve kind:name[:seed] to the binary arguments of one run."""
    kind, name, *seed = test.split(":")
    listing = TOP_LIST if kind == "top" else f"dv/unit/{name}/seeds"
    for text in open(listing):
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        if kind == "top" and fields[0] == name and (not seed or fields[1] == seed[0]):
            return [f"+test={name}", f"+seed={fields[1]}", f"+verilator+seed+{fields[1]}",
                    "+verilator+rand+reset+2"] + fields[2:]
        if kind == "unit" and (not seed or fields[0] == seed[0]):
            return [f"+seed={fields[0]}", f"+verilator+seed+{fields[0]}",
                    "+verilator+rand+reset+2"] + fields[1:]
    return None


def build_model(root, test, limit):
    """Build the row's testbench on the copy under root; returns the binary or an outcome."""
    kind, name = test.split(":")[:2]
    target = "mutant-top" if kind == "top" else f"mutant-unit-{name}"
    log = os.path.join(root, "build.log")
    command = ["make", "--no-print-directory", target, f"MUTANT_DIR={root}", f"RTL_F={root}/rtl/bl_d2d.f",
               "JOBS=1"]
    with open(log, "w") as handle:
        try:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=limit, check=False)
        except subprocess.TimeoutExpired:
            return None, "build time-out"
    binary = os.path.join(root, "obj", "tb_top" if kind == "top" else f"tb_{name}")
    if not os.path.exists(binary):
        return None, "no build"
    return binary, None


def run_model(binary, arguments, log, limit):
    with open(log, "w") as handle:
        try:
            result = subprocess.run([binary] + arguments, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=limit, check=False)
        except subprocess.TimeoutExpired:
            return "time-out"
    passed = result.returncode == 0 and re.search(r"^TEST PASSED", open(log, errors="replace").read(), re.M)
    return "passed" if passed else "failed"


def run_row(row, build, limits):
    start = time.time()
    root = os.path.join(build, "mutants", f"m{row['id']}")
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    if not apply_row(row, root):
        return row, "line gone", time.time() - start
    binary, outcome = build_model(root, row["test"], limits[0])
    if outcome:
        return row, outcome, time.time() - start
    outcome = run_model(binary, test_line(row["test"]), os.path.join(root, "run.log"), limits[1])
    shutil.rmtree(os.path.join(root, "obj"), ignore_errors=True)
    outcome = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    return row, outcome, time.time() - start


def run_base(tests, build, limits):
    """Build one testbench on an unmutated copy and run the given tests of it."""
    kind, name = tests[0].split(":")[:2]
    root = os.path.join(build, "mutants", f"base_{kind}_{name}")
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    shutil.copytree("rtl", os.path.join(root, "rtl"))
    binary, outcome = build_model(root, tests[0], limits[0])
    results = {}
    for test in tests:
        log = os.path.join(root, test.replace(":", "_") + ".log")
        results[test] = outcome or run_model(binary, test_line(test), log, limits[1])
    return results


def check_tests(rows):
    known = set()
    if os.path.exists(TOP_KNOWN):
        known = {text.split()[0] for text in open(TOP_KNOWN) if text.strip() and not text.startswith("#")}
    problems = []
    for row in rows:
        if row["test"].count(":") not in (1, 2) or row["test"].split(":")[0] not in ("top", "unit"):
            problems.append(f"row {row['id']}: test {row['test']} is not kind:name[:seed]")
        elif test_line(row["test"]) is None:
            problems.append(f"row {row['id']}: test {row['test']} is not listed")
        elif row["test"].startswith("top:") and row["test"].split(":")[1] in known:
            problems.append(f"row {row['id']}: test {row['test']} is a known failure")
    return problems


def run(args):
    started = time.time()
    rows = read_table()
    units = set(args.units.split(",")) if args.units else None
    selected = [row for row in rows if units is None or row["unit"] in units]
    if args.rows:
        selected = [row for row in selected if row["id"] in args.rows.split(",")]
    problems = check_tests(selected)
    if sum(1 for row in rows if row["waiver"]) > 2:
        problems.append("more than two rows carry a waiver")
    for problem in problems:
        print(problem)
    if problems:
        sys.exit(1)
    gone = place_rows(selected)
    build = os.path.abspath(args.build)
    limits = (args.build_timeout, args.run_timeout)

    # every listed test must also pass on an unmutated copy, one build per testbench
    groups = {}
    for test in sorted({row["test"] for row in selected}):
        groups.setdefault("top" if test.startswith("top") else ":".join(test.split(":")[:2]), []).append(test)

    outcomes = {row["id"]: "line gone" for row in gone}
    base_results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {pool.submit(run_base, tests, build, limits): None for tests in groups.values()}
        ordered = sorted(selected, key=lambda r: (not r["test"].startswith("top"), int(r["id"])))
        for row in ordered:
            if row not in gone:
                jobs[pool.submit(run_row, row, build, limits)] = row
        for job in as_completed(jobs):
            if jobs[job] is None:
                base_results.update(job.result())
                continue
            row, outcome, seconds = job.result()
            outcomes[row["id"]] = outcome
            note = f"  waived: {row['waiver']}" if outcome == "survived" and row["waiver"] else ""
            print(f"mutant {row['id']:>3} {row['unit']:<11} {outcome:<15} {row['test']:<26} "
                  f"{row['file']}:{row['line']} {seconds:4.0f} s{note}", flush=True)

    failures = 0
    for test, result in sorted(base_results.items()):
        if result != "passed":
            print(f"test {test} on the unmutated copy: {result}")
    for row in selected:
        if base_results.get(row["test"]) != "passed" and outcomes[row["id"]] in ("killed", "survived"):
            outcomes[row["id"]] = "test fails unmutated"
        outcome = outcomes[row["id"]]
        if outcome in FAILING or (outcome == "survived" and not row["waiver"]):
            failures += 1
    counts = {}
    for outcome in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"{len(selected)} mutants in {time.time() - started:.0f} s: {summary}; {failures} failing")
    sys.exit(1 if failures else 0)


def hunt(args):
    """Run top-level tests that pass unmutated (or those of --tests) against each named row."""
    rows = [row for row in read_table() if row["id"] in args.rows.split(",")]
    place_rows(rows)
    build = os.path.abspath(args.build)
    known = {text.split()[0] for text in open(TOP_KNOWN) if text.strip() and not text.startswith("#")}
    wanted = set(args.tests.split(",")) if args.tests else None
    tests = []
    for text in open(TOP_LIST):
        fields = text.split()
        if not fields or fields[0].startswith("#") or fields[0] in known:
            continue
        if wanted is None or fields[0] in wanted:
            tests.append(f"top:{fields[0]}:{fields[1]}")

    def hunt_row(row):
        root = os.path.join(build, "mutants", f"hunt{row['id']}")
        os.makedirs(root, exist_ok=True)
        if not apply_row(row, root):
            return row, "line gone"
        binary, outcome = build_model(root, "top:all", args.build_timeout)
        if outcome:
            return row, outcome
        results = [(test, run_model(binary, test_line(test), os.path.join(root, test.replace(":", "_") + ".log"),
                                    args.run_timeout)) for test in tests]
        killers = [test for test, result in results if result == "failed"]
        timeouts = [test for test, result in results if result == "time-out"]
        text = "killed by " + " ".join(killers) if killers else "survives every test run"
        return row, text + (" (time-out: " + " ".join(timeouts) + ")" if timeouts else "")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for job in as_completed([pool.submit(hunt_row, row) for row in rows]):
            row, text = job.result()
            print(f"mutant {row['id']}: {text}", flush=True)


def equivalence(args):
    """eqy of each named row's unit against the same unit with the row applied."""
    rows = [row for row in read_table() if row["id"] in args.rows.split(",")]
    place_rows(rows)
    build = os.path.abspath(args.build)
    for row in rows:
        root = os.path.join(build, "mutants", f"eqy{row['id']}")
        shutil.rmtree(root, ignore_errors=True)
        os.makedirs(root)
        if not apply_row(row, root):
            print(f"mutant {row['id']}: line gone")
            continue
        sides = []
        for side, listing in (("gold", os.path.abspath("rtl/bl_d2d.f")), ("gate", f"{root}/rtl/bl_d2d.f")):
            sides.append(f"[{side}]\nread_slang -D SYNTHESIS -F {listing} --top {row['unit']}\n"
                         f"prep -top {row['unit']}\nmemory_map\nopt_clean\n")
        config = os.path.join(root, "row.eqy")
        with open(config, "w") as handle:
            handle.write("\n".join(sides) + "\n[strategy sby]\nuse sby\ndepth 8\nengine smtbmc bitwuzla\n")
        log = os.path.join(root, "eqy.log")
        with open(log, "w") as handle:
            subprocess.run(["eqy", "-f", config, "-d", os.path.join(root, "work")], stdout=handle,
                           stderr=subprocess.STDOUT, check=False)
        text = open(log, errors="replace").read()
        differ = re.findall(r"Could not prove equivalence of partition '([^']+)'", text)
        if differ:
            print(f"mutant {row['id']}: not equivalent, partitions {' '.join(differ)}")
        elif "Successfully proved" in text or "PASS" in text:
            print(f"mutant {row['id']}: equivalent")
        else:
            print(f"mutant {row['id']}: eqy did not finish (log {log})")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--add", action="store_true")
    replace_parser = sub.add_parser("replace")
    replace_parser.add_argument("--seed", type=int, default=2027)
    replace_parser.add_argument("--build", default="build")
    replace_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    for name in ("run", "hunt"):
        command = sub.add_parser(name)
        command.add_argument("--build", default="build")
        command.add_argument("--jobs", type=int, default=os.cpu_count())
        command.add_argument("--rows", default="")
        command.add_argument("--units", default="")
        command.add_argument("--build-timeout", type=int, default=900)
        command.add_argument("--run-timeout", type=int, default=900)
    sub.choices["hunt"].add_argument("--tests", default="")
    eqy_parser = sub.add_parser("eqy")
    eqy_parser.add_argument("--build", default="build")
    eqy_parser.add_argument("--rows", default="")
    args = parser.parse_args()
    {"draw": draw, "replace": replace, "run": run, "hunt": hunt, "eqy": equivalence}[args.command](args)


if __name__ == "__main__":
    main()
