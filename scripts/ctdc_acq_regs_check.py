#!/usr/bin/env python3
import argparse
import math
import re
import shutil
import subprocess
import sys
from pathlib import Path

PACKAGES = ["rtl/ctdc_pkg.sv", "rtl/ctdc_trig_pkg.sv", "rtl/ctdc_acq_pkg.sv"]
HEADER = "sw/ctdc_acq_regs.h"
PREFIX = "CTDC_ACQ_"


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def sv_expr_to_python(expr):
    expr = expr.strip()
    expr = expr.replace("$clog2(", "clog2(")
    expr = re.sub(r"\b\w+::", "", expr)
    # Sized and unsized literals
    def literal(match):
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2).lower()]
        return str(int(match.group(3).replace("_", ""), base))
    expr = re.sub(r"(\d*)'([hHdDbBoO])([0-9a-fA-F_]+)", literal, expr)
    expr = re.sub(r"'0\b", "0", expr)
    # Width casts W'(x)
    expr = re.sub(r"(\w+)'\(", r"cast(\1, ", expr)
    expr = expr.replace("/", "//")
    return expr


def clog2(value):
    return 0 if value <= 1 else math.ceil(math.log2(value))


def cast(width, value):
    return value & ((1 << width) - 1)


def parse_packages(root):
    # Expressions see the names of every package read so far, as the packages import each other.
    params = {}
    own = {}
    widths = {"logic": 1, "bit": 1}
    structs = {}
    env = {"clog2": clog2, "cast": cast}
    for name in PACKAGES:
        path = root / name
        if not path.is_file():
            raise SystemExit(f"missing {name}")
        text = strip_comments(path.read_text())
        own[name] = {}
        for statement in text.split(";"):
            statement = " ".join(statement.split())
            match = re.search(r"localparam\s+(.*?)\b(\w+)\s*=\s*(.+)$", statement)
            if match and "(" not in match.group(1):
                try:
                    value = eval(sv_expr_to_python(match.group(3)), {**env, **params})
                except Exception:
                    continue
                if isinstance(value, int):
                    params[match.group(2)] = value
                    own[name][match.group(2)] = value
                continue
            match = re.search(r"typedef (?:logic|bit)(?: signed)? \[(.+?)-1:0\] (\w+)$", statement)
            if match:
                try:
                    widths[match.group(2)] = eval(sv_expr_to_python(match.group(1)),
                                                  {**env, **params})
                except Exception:
                    pass
                continue
            match = re.search(r"typedef (\w+) \[(.+?)-1:0\] (\w+)$", statement)
            if match and match.group(1) in widths:
                try:
                    count = eval(sv_expr_to_python(match.group(2)), {**env, **params})
                    widths[match.group(3)] = count * widths[match.group(1)]
                except Exception:
                    pass
        for match in re.finditer(r"typedef enum logic \[(\d+):0\]\s*\{[^}]*\}\s*(\w+)\s*;", text):
            widths[match.group(2)] = int(match.group(1)) + 1
        for match in re.finditer(r"typedef struct packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            fields = []
            for line in match.group(1).split(";"):
                line = " ".join(line.split())
                if not line:
                    continue
                field = re.match(r"(\w+)(?: \[(.+?):0\])? (\w+)$", line)
                if not field:
                    fields = None
                    break
                kind, msb, fname = field.groups()
                if msb is not None:
                    width = eval(sv_expr_to_python(msb), {**env, **params}) + 1
                elif kind in widths:
                    width = widths[kind]
                else:
                    fields = None
                    break
                fields.append((fname, width))
            if fields is not None:
                structs[match.group(2)] = fields
                widths[match.group(2)] = sum(width for _, width in fields)
    return own, widths, structs


def parse_header(path):
    if not path.is_file():
        raise SystemExit(f"missing {path}")
    defines = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*#define\s+(\w+)\s+(\S+)\s*$", line)
        if not match or match.group(1).endswith("_H"):
            continue
        token = match.group(2).rstrip("uU")
        try:
            defines[match.group(1)] = int(token, 0)
        except ValueError:
            raise SystemExit(f"{path}: {match.group(1)} is not a plain number")
    return defines


def snake(camel):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", camel).upper()


def mask(width, shift=0):
    return ((1 << width) - 1) << shift


def expected_defines(own, structs):
    # The controller's own names first, then the few taken from the other packages
    p = dict(own["rtl/ctdc_acq_pkg.sv"])
    p["Lanes"] = own["rtl/ctdc_trig_pkg.sv"].get("Lanes")
    p["ChW"] = own["rtl/ctdc_pkg.sv"].get("ChW")
    p = {name: value for name, value in p.items() if value is not None}
    need = [
        "AcqId", "CtrlEnable", "CtrlRdEnable", "CmdClear", "StatEnabled", "StatFilling",
        "StatPreFull", "StatRecSet", "StatFull", "StatDone", "StatReading", "StatCfgErr",
        "StatQueuedLsb", "IrqRecord", "IrqDone", "IrqFull", "IrqError", "IrqW", "TrigSrcTdcBit",
        "TrigSrcChLsb", "SegLog2Reset", "PreReset", "RecReset", "MaxCh", "MaxTdc", "Lanes",
        "MemLog2", "MemWords", "SegLog2Min", "SegLog2Max", "MaxSeg", "DelayEntries", "SegLog2W",
        "LenW", "RecCountW", "DelayW", "SegCntW", "CountW", "ChW", "ChIdxW", "RecWordsW",
        "HdrMaskLsb", "HdrBeatsLsb", "ApbDataW",
    ]
    missing = [name for name in need if name not in p]
    if missing or "header_t" not in structs:
        raise SystemExit(f"could not evaluate from the packages: {missing or ['header_t']}")

    exp = {}
    regs = {name[3:]: value for name, value in p.items()
            if name.startswith("Reg") and name[3:4].isupper()}
    for name, value in regs.items():
        exp[f"{snake(name)}_OFFSET"] = value

    # Reset and build values. The package leaves these resets to the register file, where
    # they are zero.
    exp["ID_VALUE"] = p["AcqId"]
    for name in ["CTRL", "IRQ_ENABLE", "REC_COUNT", "DELAY", "TRIG_SRC"]:
        exp[f"{name}_RESET"] = 0
    exp["SEG_LOG2_RESET"] = p["SegLog2Reset"]
    exp["PRE_RESET"] = p["PreReset"]
    exp["REC_RESET"] = p["RecReset"]

    # Limits
    exp["MAX_CH"] = p["MaxCh"]
    exp["MAX_TDC"] = p["MaxTdc"]
    exp["LANES"] = p["Lanes"]
    exp["MEM_LOG2"] = p["MemLog2"]
    exp["MEM_WORDS"] = p["MemWords"]
    exp["SEG_LOG2_MIN"] = p["SegLog2Min"]
    exp["SEG_LOG2_MAX"] = p["SegLog2Max"]
    exp["MAX_SEG"] = p["MaxSeg"]
    exp["DELAY_MAX"] = p["DelayEntries"] - 1
    exp["COUNT_MAX"] = mask(p["CountW"])

    # ID fields
    exp["ID_CODE_SHIFT"] = 16
    exp["ID_CODE_MASK"] = mask(16, 16)
    exp["ID_CODE"] = p["AcqId"] >> 16
    exp["ID_MAJOR_SHIFT"] = 8
    exp["ID_MAJOR_MASK"] = mask(8, 8)
    exp["ID_MAJOR"] = (p["AcqId"] >> 8) & 0xFF
    exp["ID_MINOR_SHIFT"] = 0
    exp["ID_MINOR_MASK"] = mask(8)
    exp["ID_MINOR"] = p["AcqId"] & 0xFF

    # Fields: name, shift, width
    fields = [
        ("CONFIG_NUM_CH", 0, 8),
        ("CONFIG_NUM_TDC", 8, 8),
        ("CONFIG_MEM_LOG2", 16, 4),
        ("CTRL_ENABLE", p["CtrlEnable"], 1),
        ("CTRL_RD_ENABLE", p["CtrlRdEnable"], 1),
        ("CMD_CLEAR", p["CmdClear"], 1),
        ("STATUS_ENABLED", p["StatEnabled"], 1),
        ("STATUS_FILLING", p["StatFilling"], 1),
        ("STATUS_PRE_FULL", p["StatPreFull"], 1),
        ("STATUS_REC_SET", p["StatRecSet"], 1),
        ("STATUS_FULL", p["StatFull"], 1),
        ("STATUS_DONE", p["StatDone"], 1),
        ("STATUS_READING", p["StatReading"], 1),
        ("STATUS_CFG_ERR", p["StatCfgErr"], 1),
        ("STATUS_QUEUED", p["StatQueuedLsb"], p["SegCntW"]),
        ("IRQ_RECORD", p["IrqRecord"], 1),
        ("IRQ_DONE", p["IrqDone"], 1),
        ("IRQ_FULL", p["IrqFull"], 1),
        ("IRQ_ERROR", p["IrqError"], 1),
        ("SEG_LOG2", 0, p["SegLog2W"]),
        ("PRE", 0, p["LenW"]),
        ("REC", 0, p["LenW"]),
        ("REC_COUNT", 0, p["RecCountW"]),
        ("DELAY", 0, p["DelayW"]),
        ("TRIG_SRC_TDC", p["TrigSrcTdcBit"], 1),
        ("TRIG_SRC_CH", p["TrigSrcChLsb"], p["ChW"]),
        ("RD_MASK", 0, p["MaxCh"]),
    ]
    for name, shift, width in fields:
        exp[f"{name}_SHIFT"] = shift
        exp[f"{name}_MASK"] = mask(width, shift)
    exp["IRQ_ALL_MASK"] = mask(p["IrqW"])
    for name in regs:
        if name.endswith("Count") and name != "RecCount":
            exp[f"{snake(name)}_MASK"] = mask(p["CountW"])

    # Header beat: the header record from bit 0 up, then the mask and the beat count
    lsb = 0
    for fname, width in reversed(structs["header_t"]):
        if fname != "reserved":
            exp[f"HDR_{fname.upper()}_LSB"] = lsb
            exp[f"HDR_{fname.upper()}_WIDTH"] = width
        lsb += width
    exp["HDR_MASK_LSB"] = p["HdrMaskLsb"]
    exp["HDR_MASK_WIDTH"] = p["MaxCh"]
    exp["HDR_BEATS_LSB"] = p["HdrBeatsLsb"]
    exp["HDR_BEATS_WIDTH"] = p["RecWordsW"]
    exp["TUSER_HEADER_MASK"] = 1
    exp["TUSER_CH_SHIFT"] = 1
    exp["TUSER_CH_MASK"] = mask(p["ChIdxW"], 1)

    return {PREFIX + name: value for name, value in exp.items()}


def compile_header(root, header):
    gcc = shutil.which("gcc")
    if gcc is None:
        print("FAIL: gcc not found")
        return False
    result = subprocess.run(
        [gcc, "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror", "-fsyntax-only", "-x", "c",
         str(header)], cwd=root, capture_output=True, text=True)
    if result.returncode != 0:
        print("FAIL: the header does not compile")
        print(result.stderr, end="")
        return False
    return True


def main():
    parser = argparse.ArgumentParser(
        description="Check the C register header against the acquisition controller's package.")
    parser.add_argument("--root", default=str(Path(__file__).resolve().parent.parent),
                        help="repository root")
    args = parser.parse_args()
    root = Path(args.root)

    own, _, structs = parse_packages(root)
    defines = parse_header(root / HEADER)
    expected = expected_defines(own, structs)

    errors = []
    for name, value in sorted(expected.items()):
        if name not in defines:
            errors.append(f"{name} missing from the header (expected {value:#x})")
        elif defines[name] != value:
            errors.append(f"{name} is {defines[name]:#x}, the package gives {value:#x}")
    for name in sorted(set(defines) - set(expected)):
        errors.append(f"{name} has no counterpart in the package")

    for error in errors:
        print(f"FAIL: {error}")
    compiled = compile_header(root, root / HEADER)
    if errors or not compiled:
        return 1
    print(f"{HEADER}: {len(expected)} defines match the package, C99 compile clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
