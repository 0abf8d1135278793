#!/usr/bin/env python3
"""Sign-off table of the units laid out by make pnr."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")

# Units that are not laid out whole
SIZE_NOTES = {
    "bmb_smax_ctrl": "part of bmb_smax",
    "bmb_smax_cand": "part of bmb_smax",
    "bmb_smax_exp": "part of bmb_smax",
    "bmb_smax_pquant": "part of bmb_smax",
    "bmb_smax_row": "part of bmb_smax",
    "bmb_smax_score": "part of bmb_smax",
    "bmb_norm_ctrl": "part of bmb_norm",
    "bmb_norm_lanes": "part of bmb_norm",
    "bmb_norm_recip": "part of bmb_norm",
    "bmb_mac_acc": "part of bmb_mac",
    "bmb_mac_score": "part of bmb_mac",
    "bmb_mac_array": "part of bmb_mac",
    "bmb_mac_ctrl": "part of bmb_mac",
    "bmb_kvdec": "part of bmb_mac",
}

# Every layout top of the block, in the order of the README table
UNITS = ["bmb_csr", "bmb_cmdq", "bmb_kvapp", "bmb_wdma", "bmb_rdma", "bmb_bwalk", "bmb_kvbuf",
         "bmb_sched", "bmb_qload", "bmb_smax_ctrl", "bmb_smax_row", "bmb_smax_score", "bmb_smax_exp",
         "bmb_smax_pquant", "bmb_smax_cand", "bmb_norm_ctrl", "bmb_norm_lanes", "bmb_norm_recip",
         "bmb_mac_array", "bmb_mac_score", "bmb_mac_acc", "bmb_mac_ctrl", "bmb_kvdec", "bmb_topk"]

# The array may be laid out with fewer lanes than the block has
BLOCK_LANES = re.compile(r"localparam\s+int\s+LANES\s*=\s*([0-9]+)\s*;")
PKG = pathlib.Path(__file__).resolve().parent.parent / "rtl" / "bmb_pkg.sv"

FIGURE = re.compile(r"^(\w+) (-?[0-9]+(?:\.[0-9]+)?)$")
KEYS = ["cells", "cell_area", "macros", "macro_area", "utilization", "unrouted"]
KEYS += [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
VIOLATION = re.compile(r"^\s*violation type:")


def nickname(unit):
    return "bmb" if unit == "bmb_top" else unit


def read_unit(build, unit):
    """Figures of one unit, and the problems that fail it."""
    problems = []
    reports = build / "reports" / "asap7" / nickname(unit) / "base"
    stamp = build / f"{unit}.commit"
    if not reports.is_dir() and not stamp.is_file():
        return {}, "", [f"not laid out in {build}"]

    figures = {}
    timing = reports / "6_pnr_timing.rpt"
    if timing.is_file():
        for line in timing.read_text().splitlines():
            match = FIGURE.match(line)
            if match and match.group(1).startswith("param_"):
                figures[match.group(1)] = int(float(match.group(2)))
                continue
            if not match or match.group(1) not in KEYS:
                problems.append(f"cannot parse '{line}' in {timing.name}")
                continue
            figures[match.group(1)] = float(match.group(2))
        problems += [f"no {key} in {timing.name}" for key in KEYS if key not in figures]
    else:
        problems.append(f"no {timing.name}")

    # The router writes one block per violation, or an empty file
    drc = reports / "5_route_drc.rpt"
    if drc.is_file():
        figures["drc"] = sum(1 for line in drc.read_text().splitlines() if VIOLATION.match(line))
    else:
        problems.append(f"no {drc.name}")

    commit = stamp.read_text().strip() if stamp.is_file() else ""
    if not re.fullmatch(r"[0-9a-f]{7,40}(-dirty)?", commit):
        problems.append(f"no commit in {stamp.name}")
    elif commit.endswith("-dirty"):
        problems.append("measured with uncommitted RTL or flow changes")

    # Misses
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures.get(f"{check}_{corner}")
            if slack is not None and slack < 0:
                problems.append(f"{check} slack {slack:.1f} ps at {corner}")
    if figures.get("drc", 0):
        problems.append(f"{figures['drc']} DRC violations")
    if figures.get("unrouted", 0):
        problems.append(f"{figures['unrouted']:.0f} unrouted nets")
    return figures, commit, problems


def size(unit, figures):
    note = SIZE_NOTES.get(unit, "whole")
    lanes = figures.get("param_NUM_LANES")
    if lanes is not None:
        match = BLOCK_LANES.search(PKG.read_text()) if PKG.is_file() else None
        note += f", {lanes} of {match.group(1)} lanes" if match else f", {lanes} lanes"
    return note


def show(value, form):
    return "-" if value is None else format(value, form)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="the pnr build folder")
    parser.add_argument("units", nargs="*", help="units to report (default: every layout top)")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    units = args.units or UNITS

    columns = ["Unit", "Size", "Cells", "Cell area um2", "Macros", "Util %"]
    columns += [f"{check} {corner} ps" for corner in CORNERS for check in ("Setup", "Hold")]
    columns += ["DRC", "Unrouted", "Commit"]
    print("| " + " | ".join(columns) + " |")
    print("|" + "---|" * len(columns))

    failures = []
    for unit in units:
        figures, commit, problems = read_unit(build, unit)
        row = [unit, size(unit, figures), show(figures.get("cells"), ",.0f"),
               show(figures.get("cell_area"), ",.1f"), show(figures.get("macros"), ".0f"),
               show(figures.get("utilization"), ".1f")]
        row += [show(figures.get(f"{check}_{corner}"), ".1f") for corner in CORNERS for check in ("setup", "hold")]
        row += [show(figures.get("drc"), "d"), show(figures.get("unrouted"), ".0f"), commit or "-"]
        print("| " + " | ".join(row) + " |")
        failures += [f"{unit}: {problem}" for problem in problems]

    for failure in failures:
        print(f"FAIL pnr: {failure}")
    if failures:
        sys.exit(1)
    print(f"PASS pnr: {len(units)} units")


if __name__ == "__main__":
    main()
