#!/usr/bin/env python3
"""Area summary of a hierarchical bmb_top synthesis from the flow's synth_stat.txt."""

import argparse
import pathlib
import re
import sys

TOP = "bmb_top"
MAC_ARRAY = "bmb_mac_array"
LOGIC_RATIO_TARGET = 2.0
SRAM_KB_TARGET = 40.0

SECTION = re.compile(r"^=== (.+) ===$")
ROW = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
LOCAL_AREA = re.compile(r"^\s+Chip area for module '\\?(.+)': ([0-9.eE+-]+)$")
TOP_AREA = re.compile(r"^\s+Chip area for top module '\\?(.+)': ([0-9.eE+-]+)$")
MACRO = re.compile(r"^fake(?:ram7?|regfile)_(\d+)x(\d+)$")
FLOP = re.compile(r"^(?:ASYNC_)?DFF|^SDF|^DHL|^DLL|^ICG")

# Units as instantiated in the top; a submodule of another unit is counted with that unit
UNIT_GROUPS = {"bmb_quant": "bmb_qload"}


def fail(message):
    print(f"FAIL area: {message}")
    sys.exit(1)


def find_report(path):
    path = pathlib.Path(path)
    if path.is_file():
        return path
    reports = sorted(path.glob("**/synth_stat.txt")) if path.is_dir() else []
    if len(reports) != 1:
        fail(f"expected one synth_stat.txt under {path}, found {len(reports)}")
    return reports[0]


def parse(lines):
    """Per module: local area, submodule counts and cell rows; the macro rows of
    the design totals; and the top-level area."""
    modules = {}
    totals = None
    top_area = None
    name = None
    in_submodules = False
    for line in lines:
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            in_submodules = False
            if name == "design hierarchy":
                totals = []
            else:
                modules[name] = {"area": None, "subs": {}, "cells": []}
            continue
        if name is None:
            continue
        match = TOP_AREA.match(line)
        if match:
            top_area = float(match.group(2))
            continue
        match = ROW.match(line)
        if name == "design hierarchy":
            if match and MACRO.match(match.group(3)):
                totals.append(match.groups())
            continue
        local = LOCAL_AREA.match(line)
        if local:
            modules[name]["area"] = float(local.group(2))
        elif match:
            count, area, label = match.groups()
            if label == "submodules":
                in_submodules = True
            elif in_submodules:
                modules[name]["subs"][label] = int(count)
            elif area != "-" and label != "cells":
                modules[name]["cells"].append((count, area, label))
    return modules, totals, top_area


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", help="synth_stat.txt, or a flow build folder holding one")
    parser.add_argument("--enforce", action="store_true", help="exit 3 when a target is missed")
    args = parser.parse_args()

    report = find_report(args.report)
    modules, totals, top_area = parse(report.read_text().splitlines())

    if totals is None:
        fail("no 'design hierarchy' section, so the synthesis was not hierarchical")
    if top_area is None:
        fail(f"no chip area for top module {TOP}")
    if TOP not in modules:
        fail(f"no section for module {TOP}")
    for name, module in modules.items():
        if module["area"] is None:
            fail(f"no chip area for module {name}")

    # Module instances below the top
    instances = {}

    def count_instances(name, multiple):
        if name not in modules:
            fail(f"submodule {name} has no section")
        instances[name] = instances.get(name, 0) + multiple
        for sub, count in modules[name]["subs"].items():
            count_instances(sub, multiple * count)

    count_instances(TOP, 1)

    # Area with submodules, from the exact per-module totals
    def total_area(name):
        module = modules[name]
        return module["area"] + sum(count * total_area(sub) for sub, count in module["subs"].items())

    # MAC array instances, the outermost match on each branch
    def mac_area(name, multiple):
        if name.split("$")[0] == MAC_ARRAY:
            return multiple * total_area(name), multiple
        area, instances = 0.0, 0
        for sub, count in modules[name]["subs"].items():
            sub_area, sub_instances = mac_area(sub, multiple * count)
            area += sub_area
            instances += sub_instances
        return area, instances

    mac, mac_instances = mac_area(TOP, 1)
    if mac_instances == 0 or mac <= 0.0:
        fail(f"no module {MAC_ARRAY} in the hierarchy, so it was flattened or not built")

    # Macros sit in the RAM wrappers next to a few tie cells. The report rounds
    # each cell row, so a module's macro area is its exact area less its other rows.
    macro_count = 0
    macro_area = 0.0
    sram_bits = 0
    for name, multiple in instances.items():
        module = modules[name]
        macros = [(int(count), label) for count, _, label in module["cells"] if MACRO.match(label)]
        if not macros:
            continue
        other_rows = sum(float(area) for _, area, label in module["cells"] if not MACRO.match(label))
        macro_area += multiple * (module["area"] - other_rows)
        for count, label in macros:
            depth, width = (int(value) for value in MACRO.match(label).groups())
            macro_count += multiple * count
            sram_bits += multiple * count * depth * width

    # Local area of each module split into flops, macros and the rest
    def split(name):
        module = modules[name]
        flops = sum(float(area) for _, area, label in module["cells"] if FLOP.match(label))
        other_rows = sum(float(area) for _, area, label in module["cells"] if not MACRO.match(label))
        macros = module["area"] - other_rows if any(MACRO.match(label) for _, _, label in module["cells"]) else 0.0
        return flops, module["area"] - flops - macros, macros

    # Rows per unit, with the modules below each unit summed by name
    units = {}

    def add(unit, part, name, multiple):
        row = units.setdefault(unit, {})
        row.setdefault(part, [0.0, 0.0, 0.0])
        for index, value in enumerate(split(name)):
            row[part][index] += multiple * value
        for sub, count in modules[name]["subs"].items():
            base = sub.split("$")[0]
            if base == MAC_ARRAY:
                add(MAC_ARRAY, MAC_ARRAY, sub, multiple * count)
            else:
                add(unit, base, sub, multiple * count)

    units["top glue"] = {"top glue": list(split(TOP))}
    for sub, count in modules[TOP]["subs"].items():
        base = sub.split("$")[0]
        unit = UNIT_GROUPS.get(base, base)
        add(unit, unit, sub, count)

    print(f"{'unit':<30}{'flops':>10}{'comb':>10}{'logic':>10}{'macros':>10}   um2")
    column_totals = [0.0, 0.0, 0.0]
    for unit in sorted(units, key=lambda name: (name == "top glue", name)):
        parts = units[unit]
        total = [sum(values[index] for values in parts.values()) for index in range(3)]
        column_totals = [a + b for a, b in zip(column_totals, total)]
        label = f"{unit} (rest)" if unit == "bmb_mac" else unit
        print(f"{label:<30}{total[0]:10.0f}{total[1]:10.0f}{total[0] + total[1]:10.0f}{total[2]:10.0f}")
        if len(parts) > 1:
            for part, values in sorted(parts.items()):
                print(f"  {part:<28}{values[0]:10.0f}{values[1]:10.0f}{values[0] + values[1]:10.0f}{values[2]:10.0f}")
    print(f"{'total':<30}{column_totals[0]:10.0f}{column_totals[1]:10.0f}"
          f"{column_totals[0] + column_totals[1]:10.0f}{column_totals[2]:10.0f}\n")
    if abs(sum(column_totals) - top_area) > 1.0:
        fail(f"unit rows sum to {sum(column_totals):.1f} um2, the top module to {top_area:.1f} um2")

    expected_count = sum(int(count) for count, _, _ in totals)
    if macro_count != expected_count:
        fail(f"{macro_count} macros found in the modules, {expected_count} in the design totals")
    sram_kb = sram_bits / 8 / 1024

    logic = top_area - macro_area
    other = logic - mac
    ratio = logic / mac
    ratio_met = ratio <= LOGIC_RATIO_TARGET
    sram_met = sram_kb <= SRAM_KB_TARGET

    def show(label, value):
        print(f"{label:<36}{value}")

    show("Report", report)
    show(f"MAC array ({MAC_ARRAY})", f"{mac:10.1f} um2 in {mac_instances} instance(s)")
    show("Logic outside macros and MAC array", f"{other:10.1f} um2")
    show("Logic outside macros", f"{logic:10.1f} um2")
    show("SRAM macros", f"{macro_area:10.1f} um2 in {macro_count} macros")
    show("Total", f"{top_area:10.1f} um2")
    show("Logic outside macros / MAC array",
         f"{ratio:10.2f}     target <= {LOGIC_RATIO_TARGET}  {'met' if ratio_met else 'MISSED'}")
    show("SRAM", f"{sram_kb:10.2f} KB  target <= {SRAM_KB_TARGET:.1f} {'met' if sram_met else 'MISSED'}")

    if args.enforce and not (ratio_met and sram_met):
        sys.exit(3)


if __name__ == "__main__":
    main()
