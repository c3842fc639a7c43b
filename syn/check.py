#!/usr/bin/env python3
import json
import math
import sys
from pathlib import Path

work, nick = Path(sys.argv[1]), sys.argv[2]
logs = work / "logs" / "asap7" / nick / "base"
reports = work / "reports" / "asap7" / nick / "base"
errors = []
figures = {}


def number(source, name, text):
    try:
        value = float(text)
    except (TypeError, ValueError):
        errors.append(f"{source}: {name} is not a number: {text!r}")
        return
    if math.isnan(value):
        errors.append(f"{source}: {name} is not a number: {text!r}")
        return
    figures[name] = value


def metric(file_name, key, name):
    path = logs / file_name
    try:
        data = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        errors.append(f"{path}: {error}")
        return
    if key not in data:
        errors.append(f"{path}: no {key}")
        return
    number(path, name, data[key])


# ROUTER AND DESIGN SIZE
metric("5_2_route.json", "detailedroute__route__drc_errors", "drc_violations")
metric("6_report.json", "finish__design__instance__count__stdcell", "cells")
metric("6_report.json", "finish__design__instance__count__class:tap_cell", "tap_cells")
metric("6_report.json", "finish__design__instance__count__macros", "macros")
metric("6_report.json", "finish__design__instance__area__stdcell", "area_um2")
metric("6_report.json", "finish__design__instance__area", "area_with_macros_um2")

# TIMING AND ROUTED NETS AT BOTH CORNERS
signoff_names = ["clock_period_ps", "nets_routed", "nets_unrouted"]
for corner in ("wc", "bc"):
    for check in ("setup", "hold"):
        signoff_names += [f"{check}_wns_{corner}_ps", f"{check}_tns_{corner}_ps"]
signoff = reports / "ctdc_signoff.txt"
try:
    lines = signoff.read_text().splitlines()
except OSError as error:
    errors.append(f"{signoff}: {error}")
    lines = []
seen = {}
for line in lines:
    fields = line.split()
    if len(fields) != 2:
        errors.append(f"{signoff}: unparsed line {line!r}")
        continue
    seen[fields[0]] = fields[1]
for name in signoff_names:
    if name not in seen:
        errors.append(f"{signoff}: no {name}")
    else:
        number(signoff, name, seen[name])

for name, value in figures.items():
    print(f"{name} {value:g}")

# CRITERIA
if not errors:
    if figures["nets_unrouted"] != 0:
        errors.append("unrouted nets")
    if figures["nets_routed"] == 0:
        errors.append("no routed nets")
    if figures["drc_violations"] != 0:
        errors.append("detailed router DRC violations")
    for name, value in figures.items():
        if "_wns_" in name and value < 0:
            errors.append(f"negative slack: {name}")

for error in errors:
    print(f"FAIL {nick}: {error}")
print(f"{'FAILED' if errors else 'PASSED'} {nick}")
sys.exit(1 if errors else 0)
