#!/usr/bin/env python3
import argparse
import math
import re
import shutil
import subprocess
import sys
from pathlib import Path

BASE_PACKAGES = ["rtl/ctdc_pkg.sv", "rtl/ctdc_trig_pkg.sv"]
DEC_PKG = "rtl/ctdc_dec_pkg.sv"
ACQ_PKG = "rtl/ctdc_acq_pkg.sv"


class CheckError(Exception):
    pass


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
    return re.sub(r"\$bits\((\w+)\)", r'bits("\1")', expr)


def clog2(value):
    return 0 if value <= 1 else math.ceil(math.log2(value))


def cast(width, value):
    return value & ((1 << width) - 1)


def evaluate(expr, env, params, declared_width=None):
    if expr.strip() == "'1":
        if declared_width is None:
            raise CheckError("'1 without a declared width")
        return (1 << declared_width) - 1
    return eval(sv_expr_to_python(expr), {**env, **params})


def parse_packages(root, packages, strict):
    # Expressions see the names of every package read so far, as the packages import each other.
    # A package of the block's own register map must evaluate whole.
    params = {}
    own = {}
    widths = {"logic": 1, "bit": 1}
    structs = {}
    enums = {}
    env = {"clog2": clog2, "cast": cast, "bits": lambda name: widths[name]}
    for name in packages:
        path = root / name
        if not path.is_file():
            raise CheckError(f"missing {name}")
        text = strip_comments(path.read_text())
        own[name] = {}
        pending = []  # localparams that need the records below, such as $bits
        for statement in text.split(";"):
            statement = " ".join(statement.split())
            match = re.search(r"localparam\s+(.*?)\b(\w+)\s*=\s*(.+)$", statement)
            if match and "(" not in match.group(1):
                declared = re.search(r"\[(.+?)-1:0\]", match.group(1))
                try:
                    width = (evaluate(declared.group(1), env, params) if declared else None)
                    value = evaluate(match.group(3), env, params, width)
                except Exception:
                    value = None
                if isinstance(value, int):
                    params[match.group(2)] = value
                    own[name][match.group(2)] = value
                else:
                    pending.append(match)
                continue
            match = re.search(r"typedef (?:logic|bit)(?: signed)? \[(.+?)-1:0\] (\w+)$", statement)
            if match:
                try:
                    widths[match.group(2)] = evaluate(match.group(1), env, params)
                except Exception:
                    if name in strict:
                        raise CheckError(f"{name}: could not evaluate the width of {match.group(2)}")
                continue
            match = re.search(r"typedef (\w+) \[(.+?)-1:0\] (\w+)$", statement)
            if match and match.group(1) in widths:
                try:
                    count = evaluate(match.group(2), env, params)
                    widths[match.group(3)] = count * widths[match.group(1)]
                except Exception:
                    if name in strict:
                        raise CheckError(f"{name}: could not evaluate the width of {match.group(3)}")
        for match in re.finditer(r"typedef enum logic \[(.+?):0\]\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            try:
                width = evaluate(match.group(1), env, params) + 1
                members = {}
                for item in match.group(2).split(","):
                    member = re.fullmatch(r"\s*(\w+)\s*=\s*(\S+)\s*", item)
                    members[member.group(1)] = evaluate(member.group(2), env, params)
            except Exception:
                if name in strict:
                    raise CheckError(f"{name}: could not read the enum {match.group(3)}")
                continue
            widths[match.group(3)] = width
            enums[match.group(3)] = members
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
                    width = evaluate(msb, env, params) + 1
                elif kind in widths:
                    width = widths[kind]
                else:
                    fields = None
                    break
                fields.append((fname, width))
            if fields is not None:
                structs[match.group(2)] = fields
                widths[match.group(2)] = sum(width for _, width in fields)
            elif name in strict:
                raise CheckError(f"{name}: could not read the struct {match.group(2)}")
        for match in pending:
            try:
                value = evaluate(match.group(3), env, params)
            except Exception:
                value = None
            if isinstance(value, int):
                params[match.group(2)] = value
                own[name][match.group(2)] = value
            elif name in strict:
                raise CheckError(f"{name}: could not evaluate {match.group(2)}")
    return own, structs, enums


def parse_header(path, guard):
    # Every line is a guard, the include, a comment, a blank or a numeric define.
    if not path.is_file():
        raise CheckError(f"missing {path}")
    defines = {}
    lines = path.read_text().splitlines()
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or re.fullmatch(r"/\*.*\*/", text):
            continue
        if text in (f"#ifndef {guard}", f"#define {guard}", "#endif", "#include <stdint.h>"):
            continue
        match = re.fullmatch(r"#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|[0-9]+)[uU]?", text)
        if not match:
            raise CheckError(f"{path}:{number}: line not understood: {text}")
        if match.group(1) in defines:
            raise CheckError(f"{path}:{number}: {match.group(1)} defined twice")
        defines[match.group(1)] = int(match.group(2), 0)
    if f"#ifndef {guard}" not in [line.strip() for line in lines]:
        raise CheckError(f"{path}: include guard {guard} missing")
    return defines


def snake(camel):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", camel).upper()


def mask(width, shift=0):
    return ((1 << width) - 1) << shift


def require(p, names, extra=()):
    missing = [name for name in names if name not in p] + list(extra)
    if missing:
        raise CheckError(f"could not evaluate from the packages: {missing}")


def add_fields(exp, fields):
    for name, shift, width in fields:
        exp[f"{name}_SHIFT"] = shift
        exp[f"{name}_MASK"] = mask(width, shift)


def add_id(exp, value):
    exp["ID_VALUE"] = value
    exp["ID_CODE_SHIFT"] = 16
    exp["ID_CODE_MASK"] = mask(16, 16)
    exp["ID_CODE"] = value >> 16
    exp["ID_MAJOR_SHIFT"] = 8
    exp["ID_MAJOR_MASK"] = mask(8, 8)
    exp["ID_MAJOR"] = (value >> 8) & 0xFF
    exp["ID_MINOR_SHIFT"] = 0
    exp["ID_MINOR_MASK"] = mask(8)
    exp["ID_MINOR"] = value & 0xFF


def add_offsets(exp, p):
    regs = {name[3:]: value for name, value in p.items()
            if name.startswith("Reg") and name[3:4].isupper()}
    for name, value in regs.items():
        exp[f"{snake(name)}_OFFSET"] = value
    return regs


def add_counters(exp, regs, width, skip=()):
    for name in regs:
        if name.endswith("Count") and name not in skip:
            exp[f"{snake(name)}_MASK"] = mask(width)


def mode_values(enums, prefix):
    # DecSample gives SAMPLE, and so on
    if "dec_mode_e" not in enums:
        raise CheckError("could not read dec_mode_e from the decimator package")
    return {f"{prefix}{snake(member[3:])}": value
            for member, value in enums["dec_mode_e"].items()}


def expected_acq(own, structs, enums):
    # The controller's own names first, then the few taken from the other packages
    p = dict(own[ACQ_PKG])
    p["Lanes"] = own["rtl/ctdc_trig_pkg.sv"].get("Lanes")
    p["ChW"] = own["rtl/ctdc_pkg.sv"].get("ChW")
    p = {name: value for name, value in p.items() if value is not None}
    require(p, [
        "AcqId", "CtrlEnable", "CtrlRdEnable", "CmdClear", "StatEnabled", "StatFilling",
        "StatPreFull", "StatRecSet", "StatFull", "StatDone", "StatReading", "StatCfgErr",
        "StatQueuedLsb", "IrqRecord", "IrqDone", "IrqFull", "IrqError", "IrqW", "TrigSrcTdcBit",
        "TrigSrcChLsb", "SegLog2Reset", "PreReset", "RecReset", "MaxCh", "MaxTdc", "Lanes",
        "MemLog2", "MemWords", "SegLog2Min", "SegLog2Max", "MaxSeg", "DelayEntries", "SegLog2W",
        "LenW", "RecCountW", "DelayW", "SegCntW", "CountW", "ChW", "ChIdxW", "RecWordsW",
        "HdrMaskLsb", "HdrBeatsLsb", "ApbDataW",
    ], [] if "header_t" in structs else ["header_t"])

    exp = {}
    regs = add_offsets(exp, p)

    # Reset and build values. The package leaves these resets to the register file, where
    # they are zero.
    add_id(exp, p["AcqId"])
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

    add_fields(exp, [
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
    ])
    exp["IRQ_ALL_MASK"] = mask(p["IrqW"])
    add_counters(exp, regs, p["CountW"], skip=("RecCount",))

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

    # The decimator setting, once the controller has a DEC register
    if "Dec" in regs:
        dec = own[DEC_PKG]
        require({**p, **dec}, ["DecModeLsb", "DecKLsb", "HdrDecModeLsb", "HdrDecKLsb", "ModeW",
                               "KW", "KMax"])
        exp["DEC_RESET"] = 0
        add_fields(exp, [
            ("DEC_MODE", p["DecModeLsb"], dec["ModeW"]),
            ("DEC_K", p["DecKLsb"], dec["KW"]),
        ])
        exp.update(mode_values(enums, "DEC_MODE_"))
        exp["DEC_K_MAX"] = dec["KMax"]
        exp["HDR_DEC_MODE_LSB"] = p["HdrDecModeLsb"]
        exp["HDR_DEC_MODE_WIDTH"] = dec["ModeW"]
        exp["HDR_DEC_K_LSB"] = p["HdrDecKLsb"]
        exp["HDR_DEC_K_WIDTH"] = dec["KW"]

    return exp


def expected_dec(own, structs, enums):
    p = dict(own[DEC_PKG])
    require(p, [
        "DecId", "CtrlEnable", "StatEnabled", "StatBuilding", "StatCfgErr", "IrqDiscard",
        "IrqError", "IrqW", "ModeW", "KW", "KMax", "MaxCh", "MaxTdc", "CountW",
    ])

    exp = {}
    regs = add_offsets(exp, p)

    # Reset values, all zero in the register file
    add_id(exp, p["DecId"])
    for name in ["CTRL", "IRQ_ENABLE", "MODE", "K"]:
        exp[f"{name}_RESET"] = 0

    # Limits
    exp["MAX_CH"] = p["MaxCh"]
    exp["MAX_TDC"] = p["MaxTdc"]
    exp["K_MAX"] = p["KMax"]
    exp["COUNT_MAX"] = mask(p["CountW"])

    add_fields(exp, [
        ("CONFIG_NUM_CH", 0, 8),
        ("CONFIG_NUM_TDC", 8, 8),
        ("CTRL_ENABLE", p["CtrlEnable"], 1),
        ("STATUS_ENABLED", p["StatEnabled"], 1),
        ("STATUS_BUILDING", p["StatBuilding"], 1),
        ("STATUS_CFG_ERR", p["StatCfgErr"], 1),
        ("IRQ_DISCARD", p["IrqDiscard"], 1),
        ("IRQ_ERROR", p["IrqError"], 1),
        ("MODE", 0, p["ModeW"]),
        ("K", 0, p["KW"]),
    ])
    exp["IRQ_ALL_MASK"] = mask(p["IrqW"])
    exp.update(mode_values(enums, "MODE_"))
    add_counters(exp, regs, p["CountW"])
    return exp


# Block: packages in import order, the packages of its map, header, prefix, expected values
BLOCKS = {
    "acq": (BASE_PACKAGES + [DEC_PKG, ACQ_PKG], [DEC_PKG, ACQ_PKG], "sw/ctdc_acq_regs.h",
            "CTDC_ACQ_", expected_acq),
    "dec": (BASE_PACKAGES + [DEC_PKG], [DEC_PKG], "sw/ctdc_dec_regs.h", "CTDC_DEC_",
            expected_dec),
}


def compile_header(root, header):
    gcc = shutil.which("gcc")
    if gcc is None:
        print("FAIL: gcc not found")
        return False
    result = subprocess.run(
        [gcc, "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror", "-fsyntax-only", "-x", "c",
         str(header.resolve())], cwd=root, capture_output=True, text=True)
    if result.returncode != 0:
        print("FAIL: the header does not compile")
        print(result.stderr, end="")
        return False
    return True


def main():
    parser = argparse.ArgumentParser(
        description="Check a block's C register header against its package's register map.")
    parser.add_argument("block", choices=sorted(BLOCKS))
    parser.add_argument("--root", default=str(Path(__file__).resolve().parent.parent),
                        help="repository root")
    args = parser.parse_args()
    root = Path(args.root)
    packages, strict, header, prefix, expected_fn = BLOCKS[args.block]
    guard = Path(header).name.replace(".", "_").upper()

    try:
        own, structs, enums = parse_packages(root, packages, strict)
        defines = parse_header(root / header, guard)
        expected = {prefix + name: value for name, value in expected_fn(own, structs, enums).items()}
    except CheckError as error:
        print(f"FAIL: {error}")
        return 1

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
    compiled = compile_header(root, root / header)
    if errors or not compiled:
        return 1
    print(f"{header}: {len(expected)} defines match the package, C99 compile clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
