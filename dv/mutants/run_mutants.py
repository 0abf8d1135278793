#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of rtl/ and run the test that should catch it."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
MUTANTS = ROOT / "dv/mutants"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]


def listed(path):
    if not path.exists():
        return []
    lines = (line.strip() for line in path.read_text().splitlines())
    return [line for line in lines if line and not line.startswith("#")]


def read_table(path):
    lines = path.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def read_tests(unit_list, top_list):
    """Command per test: unit lines are `name command...`, top-level tests go through run_tests.py."""
    tests = {}
    for line in listed(top_list):
        name = line.split()[0]
        tests[name] = f'python3 dv/run_tests.py --build "$BUILD" --rtl "$RTL" --only {name}'
    for line in listed(unit_list):
        name, _, command = line.partition(" ")
        tests[name] = command.strip()
    return tests


def run_command(command, cwd, env, deadline, log):
    """Run the test command in its own process group and kill the group at the deadline."""
    log.write(f"$ {command}\n")
    log.flush()
    proc = subprocess.Popen(["bash", "-c", command], cwd=cwd, env=env, stdout=log,
                            stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return proc.wait(timeout=max(deadline - time.monotonic(), 1))
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        return None


def prepare(work, row):
    """Fresh copy of rtl/ with the other top-level entries linked, then the one-line change."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl", symlinks=True)
    for entry in ROOT.iterdir():
        if entry.name not in ("rtl", ".git") and not work.is_relative_to(entry):
            (work / entry.name).symlink_to(entry)
    if row is None:
        return True
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not path.is_relative_to(work / "rtl") or number > len(lines) \
            or lines[number - 1].rstrip("\n") != row["old"]:
        return False
    lines[number - 1] = row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_test(work, row, command, timeout):
    """Build and run one test against work/rtl and return its outcome."""
    if not prepare(work, row):
        return "line gone"
    env = dict(os.environ, RTL=str(work / "rtl"), BUILD=str(work / "build"))
    (work / "build").mkdir()
    log_path = work / "test.log"
    with log_path.open("w") as log:
        status = run_command(command, work, env, time.monotonic() + timeout, log)
    log = log_path.read_text(errors="replace")

    # run_unit.sh and run_tests.py name a failed build, which is not a kill
    if re.search(r"^FAIL \S+: build$|testbench build failed", log, re.M):
        return "no build"
    if status is None:
        return "killed (timeout)"
    if status == 0 and not re.search(r"^(FAIL|KNOWN-FAIL|ERROR)\b", log, re.M):
        outcome = "survived"
    else:
        outcome = "killed"

    # Keep the disk use of a full run down: only a surviving mutant keeps its build
    if row is None or outcome == "killed":
        shutil.rmtree(work / "build", ignore_errors=True)
    return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, required=True)
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--table", type=pathlib.Path, default=MUTANTS / "mutants.tsv")
    parser.add_argument("--unit-tests", type=pathlib.Path, default=ROOT / "dv/tests/unit_tests.txt")
    parser.add_argument("--top-tests", type=pathlib.Path, default=ROOT / "dv/tests/tests.txt")
    parser.add_argument("--enabled", type=pathlib.Path, default=MUTANTS / "enabled.txt")
    parser.add_argument("--waivers", type=pathlib.Path, default=MUTANTS / "waivers.txt")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    build = args.build.resolve()

    if not args.table.exists():
        raise SystemExit(f"run_mutants: no table {args.table}")
    rows = read_table(args.table)
    enabled = set(listed(args.enabled))
    waivers = dict(line.partition(" ")[::2] for line in listed(args.waivers))
    if len(waivers) > 2 or not all(reason.strip() for reason in waivers.values()):
        raise SystemExit("run_mutants: at most two waivers, each with a reason")
    tests = read_tests(args.unit_tests, args.top_tests)

    rows = [r for r in rows if r["test"] in enabled and (not args.ids or r["id"] in args.ids)]
    results = {r["id"]: "waived" for r in rows if r["id"] in waivers}
    for row in rows:
        if row["id"] not in results and row["test"] not in tests:
            results[row["id"]] = "no test"
    pending = [r for r in rows if r["id"] not in results]

    # Every test must pass on the unchanged RTL first, or its mutants prove nothing
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        names = sorted({r["test"] for r in pending})
        baselines = pool.map(lambda n: run_test(build / f"base_{n}", None, tests[n], args.timeout),
                             names)
        passing = {n for n, outcome in zip(names, baselines) if outcome == "survived"}
        for row in pending:
            if row["test"] not in passing:
                results[row["id"]] = "baseline fails"
        pending = [r for r in pending if r["id"] not in results]
        outcomes = pool.map(lambda r: run_test(build / r["id"], r, tests[r["test"]], args.timeout),
                            pending)
        results.update(zip((r["id"] for r in pending), outcomes))

    for row in rows:
        note = f" ({waivers[row['id']].strip()})" if row["id"] in waivers else ""
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {row['test']}: "
              f"{results[row['id']]}{note}")

    count = {k: 0 for k in ("killed", "survived", "waived", "no build", "line gone")}
    for outcome in results.values():
        key = "killed" if outcome.startswith("killed") else outcome
        count[key] = count.get(key, 0) + 1
    print(f"mutants: {count['killed']} killed, {count['survived']} survived, "
          f"{count['waived']} waived, {count['no build']} no build, {count['line gone']} line gone")
    unrun = sum(v for k, v in count.items() if k not in ("killed", "survived", "waived"))
    if unrun:
        print(f"run_mutants: {unrun} rows could not run (no build, line gone, no test or "
              f"baseline fails)")
    if not rows:
        print("run_mutants: no enabled rows")
    raise SystemExit(1 if count["survived"] or unrun else 0)


if __name__ == "__main__":
    main()
