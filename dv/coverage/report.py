#!/usr/bin/env python3
"""Merges the coverage data of a test run and reports RTL line, branch and cover-point coverage."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TARGET = 90.0
COVERAGE_OFF = re.compile(r"/\*\s*verilator\s+coverage_off\s*\*/")
COVERAGE_ON = re.compile(r"/\*\s*verilator\s+coverage_on\s*\*/")
REASON = re.compile(r"^\s*//\s*(\S.*)$")
# Cover properties of the RTL that must be in the data, so that one renamed or dropped is not missed
RTL_COVERS = ("fp8_fold_waits_v_slot", "int4_subscale_reload", "c_realloc_after_release", "topk_hold_selection",
              "topk_tie_boundary", "topk_saturated_key", "topk_backpressure")
# Testbench cover points held to the same rule
TB_COVERS = ("int4_g0", "int4_g15", "int4_minus8", "int4_d64_group_0", "int4_d64_group_1",
             "int4_d128_group_0", "int4_d128_group_1", "int4_d128_group_2", "int4_d128_group_3",
             "sparse_c0_tile", "sparse_c_below_top_k", "sparse_tie_at_boundary", "sparse_saturated_key",
             "sparse_s_hoisted", "sparse_a_aborted")


class Measure(Exception):
    pass


def read_points(path):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            raise Measure(f"{path}:{number}: cannot parse coverage point")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        yield fields, int(match.group(2))


def rtl_name(path):
    """rtl/... for a file of the design, None for testbenches and macro models."""
    parts = pathlib.PurePosixPath(path).parts
    if "rtl" not in parts:
        return None
    rest = parts[len(parts) - parts[::-1].index("rtl"):]
    if not rest or rest[0] == "macros":
        return None
    return "/".join(("rtl",) + rest)


def line_set(text):
    lines = set()
    for item in filter(None, text.split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(rtl):
    """Regions between coverage_off and coverage_on markers, each with the comment line above it."""
    regions = []
    if not any(rtl_name(str(path)) for path in rtl.rglob("*.sv")):
        raise Measure(f"no RTL sources under {rtl}")
    for path in sorted(rtl.rglob("*.sv")):
        name = rtl_name(str(path))
        if name is None:
            continue
        lines = path.read_text(errors="replace").splitlines()
        start = None
        for number, line in enumerate(lines, 1):
            if COVERAGE_OFF.search(line):
                if start is not None:
                    raise Measure(f"{name}:{number}: coverage_off inside the region opened on line {start[0]}")
                reason = REASON.match(lines[number - 2]) if number > 1 else None
                if not reason:
                    raise Measure(f"{name}:{number}: coverage_off without a reason comment on the line above")
                start = (number, reason.group(1))
            elif COVERAGE_ON.search(line):
                if start is None:
                    raise Measure(f"{name}:{number}: coverage_on without a coverage_off")
                regions.append((name, start[0], number, start[1]))
                start = None
        if start is not None:
            raise Measure(f"{name}:{start[0]}: coverage_off never closed")
    return regions


def ranges(numbers):
    spans = []
    for n in sorted(numbers):
        if spans and n == spans[-1][1] + 1:
            spans[-1][1] = n
        else:
            spans.append([n, n])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="build folder of run_tests.py --coverage")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder scanned for coverage_off markers")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    out = build / "report"
    out.mkdir(parents=True, exist_ok=True)

    # Gather and merge
    data = sorted(list(build.glob("tests/*/coverage.dat")) + list(build.glob("unit/*/coverage_*.dat")))
    if not data:
        raise Measure(f"no coverage data under {build}")
    silent = [d.name for d in sorted(build.glob("tests/*")) if d.is_dir() and not (d / "coverage.dat").exists()]
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not merged.exists():
        raise Measure("verilator_coverage --write failed: " + result.stdout.strip()[-300:])

    # Instances of one module share their points, so counts are summed by source position
    counts = collections.Counter()
    attached = collections.defaultdict(set)
    branch_points = collections.defaultdict(set)
    cover_points = collections.Counter()
    rtl_lines = []
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        name = rtl_name(fields.get("f", ""))
        if kind not in ("line", "branch", "toggle", "expr"):
            where = f"{pathlib.PurePosixPath(fields.get('f', '?')).name}:{fields.get('l', '?')}"
            cover_points[(fields.get("o", "?"), where)] += count
            continue
        if name is None or kind not in ("line", "branch"):
            continue
        point = (name, kind, fields.get("l"), fields.get("n"), fields.get("o"))
        counts[point] += count
        if kind == "branch":
            branch_points[name].add(point)
        for number in line_set(fields.get("S", "")):
            attached[(name, number)].add(point)
        fields["f"] = name
        key = "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
        rtl_lines.append(f"C '{key}' {count}")
    if not attached:
        raise Measure("no RTL line coverage points in the merged data")

    # Annotated sources, resolved from the repository root
    rtl_data = out / "rtl.dat"
    rtl_data.write_text("# SystemC::Coverage-3\n" + "\n".join(rtl_lines) + "\n")
    result = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                             str(rtl_data)], cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        raise Measure("verilator_coverage --annotate failed: " + result.stdout.strip()[-300:])

    # Marked regions have no points, so they only need listing
    exclusions = read_exclusions(pathlib.Path(args.rtl).resolve())
    marked = collections.Counter()
    for name, first, last, _ in exclusions:
        marked[name] += last - first - 1
    inside = sorted(f"{name}:{number}" for name, number in attached
                    if any(name == n and first < number < last for n, first, last, _ in exclusions))
    if inside:
        raise Measure(f"coverage points inside marked regions, first at {inside[0]}")

    def line_hit(key):
        return all(counts[p] for p in attached[key])

    # Per-file table
    files = sorted({name for name, _ in attached})
    totals = [0, 0, 0, 0, 0]
    missed_lines = {}
    print(f"{'file':28} {'lines':>16} {'branches':>16} {'excluded':>9}")
    for name in files:
        lines = [key for key in attached if key[0] == name]
        lines_hit = sum(1 for key in lines if line_hit(key))
        missed_lines[name] = [n for (_, n) in lines if not line_hit((name, n))]
        branches = branch_points[name]
        branches_hit = sum(1 for p in branches if counts[p])
        row = [lines_hit, len(lines), branches_hit, len(branches), marked[name]]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:28} {lines_hit:5}/{len(lines):<5} {percent(lines_hit, len(lines)):5.1f}% "
              f"{branches_hit:5}/{len(branches):<5} {percent(branches_hit, len(branches)):5.1f}% {marked[name]:9}")
    print(f"{'total':28} {totals[0]:5}/{totals[1]:<5} {percent(totals[0], totals[1]):5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {percent(totals[2], totals[3]):5.1f}% {totals[4]:9}")

    print("\nlines not covered")
    for name, numbers in missed_lines.items():
        if numbers:
            print(f"  {name:28} {ranges(numbers)}")

    print(f"\nexcluded regions ({len(exclusions)})")
    for name, first, last, reason in exclusions:
        print(f"  {name}:{ranges(range(first + 1, last))}".ljust(36) + reason)

    # Cover points
    print(f"\ncover points ({len(cover_points)})")
    for (label, where), count in sorted(cover_points.items()):
        print(f"  {label:32} {where:24} {count}")
    missed = [label for (label, _), count in sorted(cover_points.items()) if count == 0]
    found = {name for name, _ in cover_points}
    absent = [label for label in RTL_COVERS if label not in found]
    absent_tb = [label for label in TB_COVERS if label not in found]
    print(f"cover points never hit: {', '.join(missed) if missed else 'none'}")
    print(f"RTL cover points not found: {', '.join(absent) if absent else 'none'}")
    print(f"testbench cover points not found: {', '.join(absent_tb) if absent_tb else 'none'}")
    if silent:
        print(f"warning: no coverage data from {len(silent)} top-level tests: {', '.join(silent)}")
    print(f"data: {len(data)} files, annotated sources in {out / 'annotated'}")

    print(f"branches: {percent(totals[2], totals[3]):.1f}% (target {TARGET:.0f}%)")
    print(f"coverage: lines {percent(totals[0], totals[1]):.1f}% (target {TARGET:.0f}%)")
    return 1 if missed or absent or absent_tb else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Measure, OSError, ValueError) as error:
        print(f"coverage: not measured: {error}")
        sys.exit(2)
