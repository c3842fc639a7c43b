[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/ctdc_pkg.sv rtl/ctdc_trig_pkg.sv rtl/ctdc_dec_pkg.sv rtl/ctdc_dec_pack.sv ctdc_dec_pack_m73.sv ctdc_dec_m73_formal.sv --top ctdc_dec_m73_formal
prep -top ctdc_dec_m73_formal

[files]
rtl/include/ctdc_assert.svh ../rtl/include/ctdc_assert.svh
rtl/ctdc_pkg.sv ../rtl/ctdc_pkg.sv
rtl/ctdc_trig_pkg.sv ../rtl/ctdc_trig_pkg.sv
rtl/ctdc_dec_pkg.sv ../rtl/ctdc_dec_pkg.sv
rtl/ctdc_dec_pack.sv ../rtl/ctdc_dec_pack.sv
ctdc_dec_m73_formal.sv

# MUTANT COPY
# Row M73 of the mutant table is applied to a copy of the packing unit, whose module is renamed
# so that both copies elaborate side by side. The row's old text must be on its line, or on
# exactly one other line when the line has moved.
--pycode-begin--
import os
import re
root = os.path.dirname(os.path.dirname(os.path.abspath(sbyfile)))
row = None
for text in open(os.path.join(root, "dv/mutants/mutants.tsv")):
    fields = text.rstrip("\n").split("\t")
    if not text.startswith("#") and fields[0] == "M73":
        row = fields
if row is None:
    raise SystemExit("M73: no such row")
path, line, old, new = row[2], int(row[3]), row[5], row[6]
lines = open(os.path.join(root, path)).read().split("\n")
if line > len(lines) or old not in lines[line - 1]:
    found = [n for n, text in enumerate(lines, 1) if old in text]
    if len(found) != 1:
        raise SystemExit(f"M73: '{old}' not on {path}:{line}")
    line = found[0]
lines[line - 1] = lines[line - 1].replace(old, new, 1)
heads = [n for n, text in enumerate(lines) if text == "module ctdc_dec_pack"]
if len(heads) != 1 or any(re.match(r"^\s*\[.*\]\s*$", text) for text in lines):
    raise SystemExit(f"M73: {path} cannot be copied into the proof")
lines[heads[0]] = "module ctdc_dec_pack_m73"
output("[file ctdc_dec_pack_m73.sv]")
for text in lines:
    output(text)
--pycode-end--
