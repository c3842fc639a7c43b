#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv."""
import argparse
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
KNOWN = "dv/tests/known_issues.list"
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that is applied to a copy of rtl/ and\n"
          "# must be caught by the named test. The design itself never contains them.\n")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

UNITS = {
    "ingress": ["rtl/ctdc_ingress.sv"],
    "lut": ["rtl/ctdc_lut_pkg.sv", "rtl/ctdc_lut.sv", "rtl/ctdc_lut_channel.sv", "rtl/ctdc_lut_check.sv"],
    "drift": ["rtl/ctdc_drift_pkg.sv", "rtl/ctdc_drift.sv", "rtl/ctdc_gain_mul.sv", "rtl/ctdc_divider.sv",
              "rtl/ctdc_drift_acc.sv"],
    "merge": ["rtl/ctdc_merge_pkg.sv", "rtl/ctdc_merge.sv", "rtl/ctdc_lane_stage.sv", "rtl/ctdc_sort.sv",
              "rtl/ctdc_stream_fifo.sv", "rtl/ctdc_ram_2p.sv"],
    "hist": ["rtl/ctdc_hist_pkg.sv", "rtl/ctdc_hist.sv"],
    "cdf": ["rtl/ctdc_cdf_pkg.sv", "rtl/ctdc_cdf.sv"],
    "seq": ["rtl/ctdc_seq_pkg.sv", "rtl/ctdc_seq.sv", "rtl/ctdc_regs.sv", "rtl/ctdc_regs_irq.sv",
            "rtl/ctdc_regs_win.sv", "rtl/ctdc_arm.sv", "rtl/ctdc_sched.sv"],
    "trig_front": ["rtl/ctdc_trig_prefix.sv", "rtl/ctdc_trig_front.sv"],
    "trig_width": ["rtl/ctdc_trig_width.sv"],
    "trig_serial": ["rtl/ctdc_trig_serial.sv"],
    "trig_accept": ["rtl/ctdc_trig_accept.sv"],
    "trig_interp": ["rtl/ctdc_trig_interp.sv"],
    "trig_regs": ["rtl/ctdc_trig_regs.sv", "rtl/ctdc_trig_regs_stat.sv"],
    "acq_trig": ["rtl/ctdc_acq_trig.sv"],
    "acq_delay": ["rtl/ctdc_acq_delay.sv"],
    "acq_write": ["rtl/ctdc_acq_write.sv"],
    "acq_seg": ["rtl/ctdc_acq_seg.sv"],
    "acq_mem": ["rtl/ctdc_acq_mem.sv"],
    "acq_read": ["rtl/ctdc_acq_read.sv"],
    "acq_regs": ["rtl/ctdc_acq_regs.sv", "rtl/ctdc_acq_regs_stat.sv"],
}

# First test tried on each unit's mutants; the table names the test that catches each one.
UNIT_TEST = {
    "ingress": "latency small 2",
    "lut": "extrapolate small 8",
    "drift": "drift_fault small 12 +MAXCYC=1000000",
    "merge": "stream small 14 +MAXCYC=1000000",
    "hist": "unit_hist large 1",
    "cdf": "unit_hist large 1",
    "seq": "arming small 10",
    "trig_front": "unit_trig_prefix large 1",
    "trig_width": "unit_trig_prefix large 1",
    "trig_serial": "unit_trig_serial large 1",
    "trig_accept": "trig_random large 189",
    "trig_interp": "unit_trig_interp large 1",
    "trig_regs": "unit_trig_regs large 1",
    "acq_trig": "unit_acq_trig large 1",
    "acq_delay": "unit_acq_delay large 1",
    "acq_write": "unit_acq_write large 1",
    "acq_seg": "unit_acq_write large 1",
    "acq_mem": "acq_smoke large 1",
    "acq_read": "unit_acq_read large 1",
    "acq_regs": "unit_acq_regs large 1",
}

# Waived rows allowed in each block: two of Crescent-TDC's 30 rows, one of the trigger engine's and
# two of the acquisition controller's.
WAIVER_LIMIT = {"Crescent-TDC": 2, "trigger engine": 1, "acquisition controller": 2}

# Blocks whose waivers must name a proof in formal/ that exists
PROOF_BLOCKS = {"acquisition controller"}
PROOF_FILE = re.compile(r"\bformal/[\w./-]+\.(?:sby|eqy)\b")


def block_of(unit):
    if unit.startswith("trig_"):
        return "trigger engine"
    if unit.startswith("acq_"):
        return "acquisition controller"
    return "Crescent-TDC"


# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r" \+ 1", " + 2"),
    (r" - 1", " - 2"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!\s*(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|ack|busy|done|start|en|arm|last|pend|full|empty|"
                     r"swap|init|load|count|cnt)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|import|parameter|localparam|input|output|logic|typedef|"
                  r"function|endfunction|task|endtask|begin|end|else\s*$|default|assert|cover|\)|\(|case|"
                  r"endcase|generate|endgenerate|genvar|for\s*\()")


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def candidates():
    pool = {"control": [], "data": []}
    for unit, files in UNITS.items():
        for path in files:
            if not os.path.exists(path):
                continue
            with open(path) as handle:
                lines = handle.readlines()
            checker = 0
            macro = 0
            for number, text in enumerate(lines, 1):
                body = text.split("//")[0].rstrip()
                # Code that only feeds the assertions is not part of the design.
                if re.match(r"\s*`ifdef\s+CTDC_ASSERTIONS_ON", body):
                    checker += 1
                elif checker and re.match(r"\s*`if", body):
                    checker += 1
                elif checker and re.match(r"\s*`endif", body):
                    checker -= 1
                if checker:
                    continue
                # The macro branch of a RAM wrapper is never simulated, so no test could catch a fault
                # in it. Its behavioural model after `else is drawn from.
                if re.match(r"\s*`ifdef\s+CTDC_ASAP7", body):
                    macro = 1
                elif macro and re.match(r"\s*`(else|endif)", body):
                    macro = 0
                if macro:
                    continue
                if not body.strip() or SKIP.match(body) or "CTDC_" in body or ": gen_" in body \
                        or "rst_ni" in body or "|->" in body or "|=>" in body:
                    continue
                if mutate(body) is None:
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                pool[kind].append(f"{unit}\t{path}\t{number}")
    return pool


def shuf(items, count, seed_text):
    if not items:
        return []
    seed_file = f"/tmp/ctdc_mutant_seed_{os.getpid()}"
    with open(seed_file, "wb") as handle:
        handle.write((seed_text * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    os.remove(seed_file)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates()
    new_rows = []
    if args.files:
        # A draw over named files adds its rows, half of them in control logic, whatever the table
        # holds.
        named = args.files.split(",")
        unknown = [path for path in named if path not in sum(UNITS.values(), [])]
        if unknown:
            sys.exit(f"in no unit of UNITS: {', '.join(unknown)}")
        for kind, want in (("control", args.count // 2), ("data", args.count - args.count // 2)):
            fresh = [item for item in pool[kind]
                     if item.split("\t")[1] in named and tuple(item.split("\t")[1:3]) not in taken]
            chosen = shuf(fresh, want, f"crescent-files-{kind}-{len(rows)}")
            new_rows.extend(make_row(item, kind, args) for item in chosen)
    elif not rows:
        # First draw: each unit gets its share of the rows, split between the two kinds.
        units = list(UNITS)
        for position, unit in enumerate(units):
            share = args.count // len(units) + (1 if position < args.count % len(units) else 0)
            for kind_index, kind in enumerate(("control", "data")):
                want = (share + (kind_index + position) % 2) // 2 if share % 2 else share // 2
                fresh = [item for item in pool[kind]
                         if item.startswith(unit + "\t") and tuple(item.split("\t")[1:3]) not in taken]
                chosen = shuf(fresh, want, f"crescent-{unit}-{kind}-{len(rows)}")
                new_rows.extend(make_row(item, kind, args) for item in chosen)
    else:
        # Later draws refill each kind to half the table from the lines of all units.
        for kind, target in (("control", args.count // 2), ("data", args.count - args.count // 2)):
            want = target - sum(1 for row in rows if row["kind"] == kind)
            fresh = [item for item in pool[kind] if tuple(item.split("\t")[1:3]) not in taken]
            chosen = shuf(fresh, want, f"crescent-{kind}-{len(rows)}") if want > 0 else []
            new_rows.extend(make_row(item, kind, args) for item in chosen)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for row in sorted(new_rows, key=lambda r: (r["file"], int(r["line"]))):
        row["id"] = f"M{next_id:02d}"
        next_id += 1
        rows.append(row)
    write_table(rows)
    print(f"{len(new_rows)} rows added, {len(rows)} in the table")
    for row in new_rows:
        print(f"{row['id']} {row['kind']:7s} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")


def code_of_line(text):
    return text.split("//")[0].strip()


def line_map(path, since):
    """Maps a line number of path at revision since to its number now, or None if it changed."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True, text=True,
                          check=True).stdout
    hunks = []
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_len = 1 if match[2] is None else int(match[2])
        new_len = 1 if match[4] is None else int(match[4])
        hunks.append((int(match[1]), old_len, new_len))

    def mapped(number):
        shift = 0
        for old_start, old_len, new_len in hunks:
            if old_len == 0:
                # Insertion after old_start
                if old_start >= number:
                    break
                shift += new_len
                continue
            if number < old_start:
                break
            if number < old_start + old_len:
                return None
            shift += new_len - old_len
        return number + shift
    return mapped


def context_score(old_lines, old_number, new_lines, new_number, reach=4):
    score = 0
    for step in range(1, reach + 1):
        for sign in (-1, 1):
            old_index = old_number - 1 + sign * step
            new_index = new_number - 1 + sign * step
            if 0 <= old_index < len(old_lines) and 0 <= new_index < len(new_lines) \
                    and code_of_line(old_lines[old_index]) == code_of_line(new_lines[new_index]):
                score += 1
    return score


def unit_of(path, default):
    for unit, files in UNITS.items():
        if path in files:
            return unit
    return default


def follow(args):
    """Moves each row to where its line went since a revision, also into another file."""
    rows = read_table()
    sources = sorted(os.path.join(root, name) for root, _, names in os.walk("rtl") for name in names
                     if name.endswith(".sv"))
    texts = {path: open(path).readlines() for path in sources}
    keep = []
    status = 0
    for row in rows:
        number = int(row["line"])
        here = texts.get(row["file"], [])
        new_number = line_map(row["file"], args.since)(number) if row["file"] in texts else None
        if new_number is not None and new_number <= len(here) and row["old"] in here[new_number - 1]:
            if new_number != number:
                print(f"{row['id']} moved {row['file']}:{number} -> {new_number}")
            row["line"] = str(new_number)
            keep.append(row)
            continue
        old_text = subprocess.run(["git", "show", f"{args.since}:{row['file']}"], capture_output=True,
                                  text=True).stdout.splitlines(keepends=True)
        found = [(path, index + 1) for path, lines in texts.items() for index, text in enumerate(lines)
                 if code_of_line(text) == row["old"]]
        scored = sorted(((context_score(old_text, number, texts[path], line), path, line)
                         for path, line in found), reverse=True)
        if not scored:
            print(f"{row['id']} gone: {row['file']}:{number} {row['old']}")
            if args.drop_gone:
                continue
            status = 1
        elif len(scored) > 1 and scored[0][0] == scored[1][0]:
            places = ", ".join(f"{path}:{line}" for _, path, line in scored)
            print(f"{row['id']} ambiguous: {row['old']} at {places}")
            status = 1
        else:
            _, path, line = scored[0]
            print(f"{row['id']} moved {row['file']}:{number} -> {path}:{line}")
            if path not in sum(UNITS.values(), []):
                print(f"  {path} is in no unit of UNITS")
                status = 1
            row["unit"] = unit_of(path, row["unit"])
            row["file"] = path
            row["line"] = str(line)
        keep.append(row)
    if args.write:
        write_table(keep)
    return status


def make_row(item, kind, args):
    unit, path, number = item.split("\t")
    with open(path) as handle:
        text = handle.readlines()[int(number) - 1].split("//")[0].rstrip()
    return {"unit": unit, "file": path, "line": number, "kind": kind, "old": text.strip(),
            "new": mutate(text).strip(), "test": UNIT_TEST[unit], "waiver": ""}


def run_row(row, build, jobs):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "scripts", "formal"):
        shutil.copytree(item, os.path.join(work, item))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or row["old"] not in lines[number]:
        return "gone"
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    with open(os.path.join(work, "run.list"), "w") as handle:
        handle.write(row["test"] + "\n")
    # Built like the coverage run, so the compiler cache already holds every object but those of
    # the changed logic.
    env = dict(os.environ, JOBS=str(jobs), RUN_TIMEOUT="900")
    result = subprocess.run(["bash", "scripts/regress.sh", "--instrumented", "sim", "run.list"], cwd=work,
                            env=env, capture_output=True, text=True)
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if "build" in result.stdout and "FAIL (see" in result.stdout:
        outcome = "no build"
    elif "wall-clock timeout" in open_all_logs(work):
        outcome = "timeout"
    else:
        outcome = "killed" if result.returncode != 0 else "survived"
    drop_build(work)
    return outcome


def drop_build(work):
    """Keeps only the build log of each testbench folder, because the objects of all rows took 13 GB."""
    sim = os.path.join(work, "sim")
    if not os.path.isdir(sim):
        return
    for folder in os.scandir(sim):
        if not folder.is_dir() or not os.path.exists(os.path.join(folder.path, "build.log")):
            continue
        for entry in os.scandir(folder.path):
            if entry.is_dir():
                shutil.rmtree(entry.path)
            elif entry.name != "build.log":
                os.remove(entry.path)


def open_all_logs(work):
    text = ""
    log_dir = os.path.join(work, "sim", "log")
    if os.path.isdir(log_dir):
        for name in os.listdir(log_dir):
            with open(os.path.join(log_dir, name), errors="replace") as handle:
                text += handle.read()
    return text


def check(args):
    """Applies each row to a copy of rtl/ and only elaborates it, to find rows that no longer build."""
    import tempfile
    status = 0
    for row in read_table():
        with tempfile.TemporaryDirectory(prefix="ctdc_mutant_") as work:
            shutil.copytree("rtl", os.path.join(work, "rtl"))
            path = os.path.join(work, row["file"])
            lines = open(path).readlines() if os.path.exists(path) else []
            number = int(row["line"]) - 1
            if number >= len(lines) or row["old"] not in lines[number]:
                print(f"{row['id']} gone")
                status = 1
                continue
            lines[number] = lines[number].replace(row["old"], row["new"], 1)
            with open(path, "w") as handle:
                handle.writelines(lines)
            outcomes = []
            for params in (["-GNumCh=8", "-GNumEng=2"], ["-GNumCh=2", "-GNumEng=1"]):
                result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                         "-f", "rtl/ctdc.f", "--top-module", "ctdc_top"] + params,
                                        cwd=work, capture_output=True, text=True)
                outcomes.append(result.returncode == 0)
            verdict = "builds" if all(outcomes) else "no build"
            status |= 0 if all(outcomes) else 1
            print(f"{row['id']} {row['file']}:{row['line']} {verdict}")
    return status


def waiver_proofs(row):
    """Proof files in formal/ that a row's waiver names and that exist."""
    return [path for path in PROOF_FILE.findall(row["waiver"])
            if os.path.normpath(path).startswith("formal/") and os.path.isfile(path)]


def known_survivors():
    """Rows that the known-issues list names as survivors still waiting for a test or a proof."""
    ids = set()
    if os.path.exists(KNOWN):
        for text in open(KNOWN):
            fields = text.split()
            if fields and re.fullmatch(r"M\d+", fields[0]):
                ids.add(fields[0])
    return ids


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    rows = [row for row in read_table() if row["unit"] in args.units.split(",")] if args.units else read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.test:
        for row in rows:
            row["test"] = args.test
    if not rows:
        print("no mutants to run")
        return 1

    # A waiver of these blocks that names no existing proof is dropped, and the run fails.
    refused = [row for row in rows
               if row["waiver"] and block_of(row["unit"]) in PROOF_BLOCKS and not waiver_proofs(row)]
    for row in refused:
        print(f"{row['id']}: waiver refused, it names no proof file in formal/ that exists")
        row["waiver"] = ""

    # Slowest rows first: the full testbench before the unit ones, large before small, then by
    # cycle limit.
    def build_cost(row):
        test, size = (row["test"].split() + ["", ""])[:2]
        limit = re.search(r"\+MAXCYC=(\d+)", row["test"])
        return (not test.startswith("unit_"), size == "large", int(limit[1]) if limit else 0)

    # A row takes about one core: Verilator's own pass, a few cached compiles and one run.
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        order = sorted(rows, key=build_cost, reverse=True)
        done = dict(zip((row["id"] for row in order), pool.map(lambda row: run_row(row, args.build, 2), order)))
    outcomes = [done[row["id"]] for row in rows]
    known_ids = known_survivors()
    bad = 0
    waived = 0
    waived_by_block = {}
    known = 0
    for row, outcome in zip(rows, outcomes):
        note = ""
        if outcome == "survived" and row["waiver"]:
            waived += 1
            block = block_of(row["unit"])
            waived_by_block[block] = waived_by_block.get(block, 0) + 1
            note = f" (waived: {row['waiver']})"
        elif outcome == "survived" and row["id"] in known_ids:
            known += 1
            note = " (known issue, see dv/tests/known_issues.list)"
        elif outcome != "killed":
            bad += 1
        print(f"{row['id']} {row['unit']:8s} {row['file']}:{row['line']} {outcome}{note}")
    killed = sum(1 for outcome in outcomes if outcome == "killed")
    print(f"mutants: {killed} killed, {waived} waived, {known} surviving as known issues, "
          f"{bad} not killed")
    if refused:
        print(f"{len(refused)} waivers refused")
        bad += len(refused)
    for block, count in waived_by_block.items():
        if count > WAIVER_LIMIT[block]:
            print(f"{block}: {count} waivers, more than {WAIVER_LIMIT[block]}")
            bad += 1
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--files", default="", help="draw --count rows from these files only")
    follow_cmd = sub.add_parser("follow")
    follow_cmd.add_argument("--since", required=True, help="revision at which the table was last right")
    follow_cmd.add_argument("--write", action="store_true", help="update the table")
    follow_cmd.add_argument("--drop-gone", action="store_true", help="remove rows whose line is gone")
    sub.add_parser("check")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--build", default="build/mutants")
    run_cmd.add_argument("--jobs", type=int, default=os.cpu_count())
    run_cmd.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    run_cmd.add_argument("--ids", default="", help="run only these rows, for triage")
    run_cmd.add_argument("--test", default="", help="run the rows against this test instead, for triage")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "follow":
        return follow(args)
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
