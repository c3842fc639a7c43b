#!/usr/bin/env python3
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
DECISIONS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
AREAS_SHOWN = 20
BLOCKS = ("Crescent-TDC", "trigger engine", "acquisition controller", "acquisition decimator")


def block_of(file):
    name = Path(file).name
    if name.startswith("ctdc_trig_"):
        return BLOCKS[1]
    if name.startswith("ctdc_acq_"):
        return BLOCKS[2]
    if name.startswith("ctdc_dec_"):
        return BLOCKS[3]
    return BLOCKS[0]


def fail(message):
    print(f"error: {message}")
    sys.exit(2)


def parse_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    points = {}
    with open(path, encoding="utf-8") as handle:
        if not handle.readline().startswith("# SystemC::Coverage-3"):
            fail(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            items = [item.split("\x02", 1) for item in match[1].split("\x01") if item]
            if any(len(item) != 2 for item in items):
                fail(f"{path}:{number}: unparsed point")
            fields = dict(items)
            if not {"f", "l", "t"} <= fields.keys():
                fail(f"{path}:{number}: point without file, line or type")
            if not re.fullmatch(r"rtl/[^/]+\.sv", fields["f"]):
                continue
            # Instances and builds of the same source point are summed.
            key = (fields["f"], int(fields["l"]), fields.get("n"), fields["t"], fields.get("o", ""))
            count, lines = points.get(key, (0, set()))
            points[key] = (count + int(match[2]), lines | parse_lines(fields.get("S", "")))
    if not points:
        fail(f"{path}: no points in rtl/*.sv")
    # A build without line or user points cannot be judged against the targets.
    kinds = {key[3] for key in points}
    for kind in ("line", "branch", "user"):
        if kind not in kinds:
            fail(f"{path}: no {kind} points in rtl/*.sv")
    return points


def read_waivers(path):
    waivers = []
    for number, text in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?|(re|function|section):\S+", parts[1]):
            fail(f"{path}:{number}: expected <file> <line|first-last|re:|function:|section:> <reason>")
        waivers.append({"where": f"{path}:{number}", "file": parts[0], "selector": parts[1],
                        "lines": {}, "used": 0})
    return waivers


def selected_lines(selector, text):
    kind, _, value = selector.partition(":")
    if not value:
        return parse_lines(kind)
    if kind == "re":
        return {number for number, line in enumerate(text, 1) if re.search(value, line)}
    lines, inside = set(), False
    for number, line in enumerate(text, 1):
        if kind == "function":
            inside = inside or bool(re.search(rf"\bfunction\b.*\b{value}\s*\(", line))
            lines |= {number} if inside else set()
            inside = inside and not re.match(r"\s*endfunction\b", line)
        else:
            heading = re.fullmatch(r"\s*// ([A-Z][A-Z0-9 ]*)", line)
            inside = bool(re.search(value, heading[1])) if heading else inside
            lines |= {number} if inside else set()
    return lines


def waived(waivers, source, file, line):
    hit = False
    for waiver in waivers:
        if not fnmatch.fnmatch(file, waiver["file"]):
            continue
        if file not in waiver["lines"]:
            waiver["lines"][file] = selected_lines(waiver["selector"], source[file])
        if line in waiver["lines"][file]:
            waiver["used"] += 1
            hit = True
    return hit


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_areas(file, line_hits):
    areas = []
    for line in sorted(line_hits):
        if line_hits[line]:
            continue
        previous = areas[-1] if areas else None
        if previous and previous[0] == file and not any(
                line_hits.get(between) for between in range(previous[2] + 1, line)):
            previous[2] = line
            previous[3] += 1
        else:
            areas.append([file, line, line, 1])
    return areas


def main():
    if len(sys.argv) != 3:
        fail("usage: coverage_report.py <merged.dat> <waivers>")
    points = read_points(sys.argv[1])
    waivers = read_waivers(sys.argv[2])
    source = {}
    for file in {key[0] for key in points}:
        if not Path(file).is_file():
            fail(f"{file}: source not found")
        source[file] = Path(file).read_text(encoding="utf-8").splitlines()

    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    untaken = []
    covers = []
    waived_points = 0
    for (file, line, _, kind, comment), (count, lines) in sorted(points.items()):
        # Cover points are the test plan's own and take no waiver.
        if kind == "user":
            covers.append((file, line, comment, count))
            continue
        if waived(waivers, source, file, line):
            waived_points += 1
            continue
        for covered in lines or {line}:
            line_hits[file][covered] = line_hits[file].get(covered, False) or count > 0
        if comment in DECISIONS:
            branches[file][0] += count > 0
            branches[file][1] += 1
            if not count:
                untaken.append(f"{file}:{line} {comment}")

    unused = [waiver["where"] for waiver in waivers if not waiver["used"]]
    if unused:
        fail("waivers that match nothing: " + ", ".join(unused))

    # PER FILE
    print(f"{'file':28} {'lines':>17} {'branches':>17}")
    total = [0, 0, 0, 0]
    block_total = {block: [0, 0, 0, 0] for block in BLOCKS}
    for file in sorted({str(path) for path in Path("rtl").glob("*.sv")} | set(line_hits)):
        hits = line_hits.get(file, {})
        line_hit, line_count = sum(hits.values()), len(hits)
        branch_hit, branch_count = branches[file]
        if not line_count:
            print(f"{file:28} {'no line or branch points':>35}")
            continue
        print(f"{file:28} {line_hit:5}/{line_count:<5}{percent(line_hit, line_count):5.1f}%"
              f" {branch_hit:5}/{branch_count:<5}{percent(branch_hit, branch_count):5.1f}%")
        total = [a + b for a, b in zip(total, (line_hit, line_count, branch_hit, branch_count))]
        block = block_of(file)
        block_total[block] = [a + b for a, b in zip(block_total[block],
                                                    (line_hit, line_count, branch_hit, branch_count))]

    # UNCOVERED AREAS
    areas = [area for file in line_hits for area in uncovered_areas(file, line_hits[file])]
    areas.sort(key=lambda area: (-area[3], area[0], area[1]))
    print(f"\nlargest uncovered areas ({len(areas)} in all, annotated sources show every line)")
    for file, first, last, size in areas[:AREAS_SHOWN]:
        text = source[file][first - 1].strip()[:60]
        print(f"  {file}:{first}-{last} ({size} lines)  {text}")

    print(f"\nbranch arms never taken: {len(untaken)}")
    for arm in untaken[:AREAS_SHOWN]:
        print(f"  {arm}")

    # COVER POINTS
    missed = [cover for cover in covers if cover[3] == 0]
    print(f"\ncover points never hit: {len(missed)}")
    for file, line, name, _ in missed:
        print(f"  {file}:{line} {name}")

    # SUMMARY
    # Each block must meet the targets on its own, so one block's margin cannot hide the other.
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    below = line_total < TARGET or branch_total < TARGET or missed
    print(f"\nwaivers applied: {len(waivers)}, points waived: {waived_points}")
    for block, (line_hit, line_count, branch_hit, branch_count) in block_total.items():
        if not line_count:
            print(f"{block}: no line points")
            below = True
            continue
        block_line = percent(line_hit, line_count)
        block_branch = percent(branch_hit, branch_count)
        below = below or block_line < TARGET or block_branch < TARGET
        print(f"{block}: lines {line_hit}/{line_count} {block_line:.1f}%, "
              f"branches {branch_hit}/{branch_count} {block_branch:.1f}%")
    print(f"line coverage    {total[0]}/{total[1]} {line_total:.1f}% (target {TARGET:.0f}%)")
    print(f"branch coverage  {total[2]}/{total[3]} {branch_total:.1f}% (target {TARGET:.0f}%)")
    print(f"cover points     {len(covers) - len(missed)} of {len(covers)} hit (target all)")
    sys.exit(3 if below else 0)


main()
