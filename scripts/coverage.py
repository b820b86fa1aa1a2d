#!/usr/bin/env python3
# points are counted per source location, merged over instances and parameter
# sets. A waiver must name text found on its first line, so a waiver left
# behind by an edit of the RTL fails the run instead of hiding new code.
import argparse
import collections
import re
import sys

COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b")
UNITS = ("bl_ingress", "bl_segbuf", "bl_sched", "bl_flit_tx", "bl_flit_rx", "bl_rxbuf", "bl_link", "bl_tunnel")


def read_points(path):
    with open(path, encoding="latin-1") as data:
        for raw in data:
            if not raw.startswith("C '"):
                continue
            key, count = raw.rstrip("\n")[3:].rsplit("' ", 1)
            fields = {}
            for part in key.split("\x01")[1:]:
                name, _, value = part.partition("\x02")
                fields[name] = value
            yield fields, int(count)


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(path, errors):
    waivers = []
    with open(path) as listing:
        for number, raw in enumerate(listing, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                errors.append(f"{path}:{number}: expected 'file:lines | text | reason'")
                continue
            place, anchor, reason = parts
            file_name, _, span = place.partition(":")
            if span == "*":
                lines = None
            else:
                first, _, last = span.partition("-")
                if not first.isdigit() or (last and not last.isdigit()):
                    errors.append(f"{path}:{number}: bad line range '{span}'")
                    continue
                lines = (int(first), int(last or first))
            waivers.append({"file": file_name, "lines": lines, "anchor": anchor,
                            "reason": reason, "where": f"{path}:{number}", "used": 0})
    return waivers


def check_anchor(waiver, errors):
    try:
        with open(waiver["file"]) as source:
            text = source.read().split("\n")
    except OSError:
        errors.append(f"{waiver['where']}: no file {waiver['file']}")
        return False
    if waiver["lines"] is None:
        found = any(waiver["anchor"] in line for line in text)
    else:
        first = waiver["lines"][0]
        found = first <= len(text) and waiver["anchor"] in text[first - 1]
    if not found:
        errors.append(f"{waiver['where']}: '{waiver['anchor']}' not found at "
                      f"{waiver['file']}:{waiver['lines'][0] if waiver['lines'] else '*'}, waiver is stale")
    return found


def waived(waivers, file_name, line):
    for waiver in waivers:
        if waiver["file"] != file_name:
            continue
        span = waiver["lines"]
        if span is None or span[0] <= line <= span[1]:
            waiver["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--cover-sources", nargs="*", default=[])
    parser.add_argument("--expect", default="", help="file listing every data file that must exist")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--uncovered", default="", help="write uncovered points here")
    args = parser.parse_args()
    errors = []

    if args.expect:
        with open(args.expect) as listing:
            for name in listing.read().split():
                try:
                    open(name).close()
                except OSError:
                    errors.append(f"missing coverage data {name}")

    rtl_files = []
    with open(args.rtl_list) as listing:
        for name in listing.read().split():
            rtl_files.append("rtl/" + name)

    waivers = read_waivers(args.waivers, errors)
    waivers = [waiver for waiver in waivers if check_anchor(waiver, errors)]

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = collections.defaultdict(int)
    for fields, count in read_points(args.data):
        file_name = fields.get("f", "")
        kind = fields.get("t", "")
        if file_name.startswith("rtl/"):
            if kind == "line":
                for line in line_set(fields.get("S", fields.get("l", ""))):
                    lines[file_name][line] = max(lines[file_name].get(line, 0), count)
            elif kind == "branch":
                key = (int(fields["l"]), int(fields["n"]), fields.get("o", ""))
                branches[file_name][key] = branches[file_name].get(key, 0) + count
        elif kind in ("user", "") and fields.get("o", "").startswith("c_"):
            covers[fields["o"]] += count

    expected_covers = []
    for source in args.cover_sources:
        with open(source) as text:
            for raw in text:
                match = COVER_LABEL.match(raw)
                if match:
                    expected_covers.append(match.group(1))

    uncovered = []
    rows = []
    totals = [0, 0, 0, 0, 0, 0]
    for file_name in rtl_files:
        line_points = lines.get(file_name, {})
        branch_points = branches.get(file_name, {})
        if not line_points and not branch_points:
            if not waived(waivers, file_name, 0):
                errors.append(f"no coverage data for {file_name}")
            continue
        line_hit = line_total = line_waived = 0
        for line, count in sorted(line_points.items()):
            if waived(waivers, file_name, line):
                line_waived += 1
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                uncovered.append(f"{file_name}:{line} line")
        branch_hit = branch_total = branch_waived = 0
        for key, count in sorted(branch_points.items()):
            if waived(waivers, file_name, key[0]):
                branch_waived += 1
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                uncovered.append(f"{file_name}:{key[0]} branch {key[2]} (column {key[1]})")
        rows.append((file_name, line_hit, line_total, branch_hit, branch_total, line_waived + branch_waived))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total, line_waived, branch_waived)):
            totals[index] += value

    for waiver in waivers:
        if not waiver["used"]:
            errors.append(f"{waiver['where']}: waiver matches no coverage point")

    print(f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'waived':>6}")
    for file_name, line_hit, line_total, branch_hit, branch_total, waived_count in rows:
        print(f"{file_name:32} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
              f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f} {waived_count:6}")

    # per unit, with the RAM and clock-gate wrappers, the CRC and the top as shared
    by_unit = collections.OrderedDict((unit, [0, 0, 0, 0]) for unit in UNITS + ("shared",))
    for file_name, line_hit, line_total, branch_hit, branch_total, _ in rows:
        stem = file_name[len("rtl/"):-len(".sv")]
        unit = next((unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")), "shared")
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            by_unit[unit][index] += value
    print()
    print(f"{'unit':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for unit, (line_hit, line_total, branch_hit, branch_total) in by_unit.items():
        print(f"{unit:32} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
              f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':32} {totals[0]:6}/{totals[1]:<6} {line_percent:6.1f} "
          f"{totals[2]:6}/{totals[3]:<6} {branch_percent:6.1f} {totals[4] + totals[5]:6}")
    print(f"waived: {totals[4]} line and {totals[5]} branch points under {len(waivers)} waivers")

    print("cover points:")
    for name in expected_covers:
        count = covers.get(name, 0)
        print(f"  {name:32} {count}")
        if name not in covers:
            errors.append(f"cover point {name} has no data")
        elif count == 0:
            errors.append(f"cover point {name} was not hit")

    if args.uncovered:
        with open(args.uncovered, "w") as listing:
            listing.write("\n".join(uncovered) + "\n")

    print(f"RESULT coverage_line {line_percent:.1f} %")
    print(f"RESULT coverage_branch {branch_percent:.1f} %")
    if line_percent < args.minimum:
        errors.append(f"line coverage {line_percent:.1f}% is below {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        errors.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum:.0f}%")
    for error in errors:
        print(f"FAIL {error}")
    if not errors:
        print("coverage PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
