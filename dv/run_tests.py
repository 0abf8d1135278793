#!/usr/bin/env python3
"""Builds the bmb_top testbench, generates its cases and runs the top-level and unit test lists."""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TEST_DIR = ROOT / "dv" / "tests"
TB_FILES = ["dv/tb/bmb_axi_if.sv", "dv/tb/bmb_apb_if.sv", "dv/tb/bmb_tb_pkg.sv", "dv/tb/tb_top.sv"]
CASE_FILES = ["cfg.txt", "mem.hex", "expect.hex", "cond.hex", "rewrite.hex", "reads.txt", "faults.txt", "host.txt"]
DEFAULT_TIMEOUT = 900
LIST_FORMATS = """
tests.txt lines are `name case.json args...`. Arguments that start with + go to the simulator.
The others are options: timeout=SECONDS, accuracy (also run dv/model/accuracy.py on the
written output), manual (run only when named with --only) and rate_vs=TEST:PERCENT (fail unless
the tokens per cycle reach PERCENT of those of TEST, which must pass in the same run).
unit_tests.txt lines are `name command...`, run by bash from the repository root with $RTL set to
the RTL folder and $BUILD to a folder of that test's own. known_failures.txt lines are `name reason`.
"""


class Test:
    def __init__(self, name, kind, words):
        self.name = name
        self.kind = kind
        self.case = None
        self.plusargs = []
        self.command = None
        self.timeout = DEFAULT_TIMEOUT
        self.accuracy = False
        self.manual = False
        self.rate = None
        self.rate_vs = None
        if kind == "unit":
            self.command = " ".join(words)
            return
        self.case = words[0]
        for word in words[1:]:
            if word.startswith("+"):
                self.plusargs.append(word)
            elif word.startswith("timeout="):
                self.timeout = int(word.split("=", 1)[1])
            elif word in ("accuracy", "manual"):
                setattr(self, word, True)
            elif word.startswith("rate_vs="):
                other, percent = word.split("=", 1)[1].split(":")
                self.rate_vs = (other, float(percent))
            else:
                raise ValueError(f"{name}: unknown option {word}")

    def seed(self):
        for arg in self.plusargs:
            if arg.startswith("+seed="):
                return max(1, int(arg.split("=", 1)[1]))
        return 1


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            rows.append(words)
    return rows


def build(build_dir, rtl, jobs, coverage):
    obj = build_dir / "obj"
    cmd = ["verilator", "--binary", "--timing", "--assert", "--top-module", "tb_top",
           *(["--coverage-line", "--coverage-user"] if coverage else []),
           "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", f"-I{ROOT / 'dv/tb'}", "-j", str(jobs),
           "-MAKEFLAGS", "OPT_FAST=-O2", "--Mdir", str(obj), "-o", "Vtb",
           "-f", str(rtl / "bmb_sim.f"), *(str(ROOT / name) for name in TB_FILES)]
    log = build_dir / "build.log"
    # The file list names its sources relative to the folder that holds rtl/
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=rtl.parent, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        tail = [line for line in log.read_text().splitlines() if "%Error" in line][:3]
        return None, f"testbench build failed ({log}): " + " | ".join(tail)
    return obj / "Vtb", None


def generate(case, build_dir):
    source = TEST_DIR / "cases" / case
    outdir = build_dir / "cases" / pathlib.Path(case).stem
    if not source.exists():
        return f"missing case file {source}"
    result = subprocess.run([sys.executable, "dv/model/gen_case.py", str(source), str(outdir)], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        return "case generation failed: " + (result.stdout.strip().splitlines() or ["no output"])[-1]
    return None


def run_top(test, binary, build_dir, coverage):
    """Returns (status, detail) with status PASS, FAIL or ERROR."""
    casedir = build_dir / "cases" / pathlib.Path(test.case).stem
    testdir = build_dir / "tests" / test.name
    shutil.rmtree(testdir, ignore_errors=True)
    testdir.mkdir(parents=True)
    for name in CASE_FILES:
        if not (casedir / name).exists():
            return "ERROR", f"missing {casedir / name}"
        os.symlink(casedir / name, testdir / name)

    cmd = [str(binary), f"+case={testdir}", *test.plusargs,
           "+verilator+rand+reset+2", f"+verilator+seed+{test.seed()}"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{testdir / 'coverage.dat'}")
    try:
        result = subprocess.run(cmd, cwd=testdir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=test.timeout)
    except subprocess.TimeoutExpired:
        return "FAIL", f"time-out after {test.timeout} s"
    (testdir / "sim.log").write_text(result.stdout)

    lines = result.stdout.splitlines()
    verdicts = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
    util = next((line.split(" ", 2)[2] for line in lines if line.startswith("util ")), "")
    util = " ".join([util] + [line.split(" ", 1)[1] for line in lines if line.startswith("target ")]).strip()
    rate = next((line for line in lines if line.startswith("rate ")), "")
    if "tokens_per_cycle=" in rate:
        test.rate = float(rate.split("tokens_per_cycle=")[1].split()[0])
    if verdicts and verdicts[0].startswith("FAIL"):
        return "FAIL", verdicts[0].split(": ", 1)[-1]
    if result.returncode != 0 or len(verdicts) != 1:
        errors = [line for line in lines if "%Error" in line or "%Fatal" in line] or lines[-1:] or ["no output"]
        return "FAIL", f"exit code {result.returncode}, no verdict: {errors[0].strip()}"

    if test.accuracy:
        check = subprocess.run([sys.executable, "dv/model/accuracy.py", str(testdir)], cwd=ROOT,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        (testdir / "accuracy.log").write_text(check.stdout)
        summary = (check.stdout.strip().splitlines() or ["no output"])[0]
        if check.returncode != 0:
            return "FAIL", summary
        util = f"{util}; {summary}"
    return "PASS", util


def run_unit(test, build_dir, rtl, coverage):
    unit_build = build_dir / "unit" / test.name
    unit_build.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, RTL=str(rtl), BUILD=str(unit_build))
    if coverage:
        env["BMB_COVERAGE"] = "1"
    try:
        result = subprocess.run(["bash", "-c", test.command], cwd=ROOT, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace", timeout=test.timeout)
    except subprocess.TimeoutExpired:
        return "FAIL", f"time-out after {test.timeout} s"
    (unit_build / "run.log").write_text(result.stdout)
    if result.returncode != 0:
        last = (result.stdout.strip().splitlines() or ["no output"])[-1]
        return "FAIL", f"exit code {result.returncode}: {last.strip()}"
    return "PASS", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__, epilog=LIST_FORMATS,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--build", default="build/tb", help="build folder (default build/tb)")
    parser.add_argument("--only", action="append", default=[], help="run only these tests (comma list)")
    parser.add_argument("--rtl", default=os.environ.get("RTL", str(ROOT / "rtl")),
                        help="RTL folder holding bmb_sim.f (default $RTL, else rtl)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, then run the coverage report")
    args = parser.parse_args()
    build_dir = (ROOT / args.build).resolve()
    rtl = (ROOT / args.rtl).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    only = {name for item in args.only for name in item.split(",") if name}

    results = {}
    tests = []
    for kind, path in (("top", TEST_DIR / "tests.txt"), ("unit", TEST_DIR / "unit_tests.txt")):
        if not path.exists():
            results[path.name] = ("ERROR", f"missing {path}")
            continue
        for words in read_list(path):
            try:
                tests.append(Test(words[0], kind, words[1:]))
            except (ValueError, IndexError) as error:
                results[words[0]] = ("ERROR", f"bad line in {path.name}: {error}")
    known = {}
    if (TEST_DIR / "known_failures.txt").exists():
        known = {words[0]: " ".join(words[1:]) for words in read_list(TEST_DIR / "known_failures.txt")}

    if only:
        for name in only - {test.name for test in tests}:
            results[name] = ("ERROR", "no such test")
        tests = [test for test in tests if test.name in only]
    else:
        tests = [test for test in tests if not test.manual]

    def report(name, status, detail):
        results[name] = (status, detail)
        if status == "FAIL" and name in known:
            status = "KNOWN-FAIL"
        elif status == "PASS" and name in known:
            detail = f"{detail} (listed as a known failure)".strip()
        print(f"{status:10} {name:28} {detail}", flush=True)

    top = [test for test in tests if test.kind == "top"]
    units = [test for test in tests if test.kind == "unit"]
    binary = None
    problems = {}

    deferred = []

    def run(test):
        start = time.time()
        if test.kind == "unit":
            status, detail = run_unit(test, build_dir, rtl, args.coverage)
        elif problems[test.case]:
            status, detail = "ERROR", problems[test.case]
        else:
            status, detail = run_top(test, binary, build_dir, args.coverage)
        if status == "PASS":
            detail = f"{time.time() - start:.0f} s  {detail}".strip()
        if status == "PASS" and test.rate_vs:
            deferred.append((test, detail))
            return
        report(test.name, status, detail)

    # Unit testbenches compile longest, so they start beside the top-level build
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, test) for test in units]
        cases = {case: pool.submit(generate, case, build_dir) for case in sorted({test.case for test in top})}
        if top:
            start = time.time()
            binary, error = build(build_dir, rtl, args.jobs, args.coverage)
            if error:
                for test in top:
                    report(test.name, "ERROR", error)
                top = []
            else:
                print(f"testbench built in {time.time() - start:.0f} s", flush=True)
        problems.update({case: future.result() for case, future in cases.items()})
        futures += [pool.submit(run, test) for test in top]
        for future in futures:
            future.result()

    # Token rates against a test of the same run, which fail when that figure is missing
    rates = {test.name: test.rate for test in tests if results.get(test.name, ("",))[0] == "PASS"}
    for test, detail in deferred:
        other, percent = test.rate_vs
        if rates.get(other) is None or test.rate is None:
            report(test.name, "FAIL", f"{detail}; no tokens-per-cycle figure of {other if test.rate is not None else test.name} in this run")
            continue
        ratio = 100.0 * test.rate / rates[other] if rates[other] else 0.0
        verdict = "PASS" if ratio >= percent else "FAIL"
        report(test.name, verdict, f"{detail}; {test.rate:.6f} tokens per cycle, {ratio:.1f}% of {other} (at least {percent:.0f}%)")

    # The coverage run is also the test run, so the summary line stays last
    coverage_failed = False
    if args.coverage:
        sys.stdout.flush()
        check = subprocess.run([sys.executable, str(ROOT / "dv/coverage/report.py"), str(build_dir)])
        coverage_failed = check.returncode != 0

    for name, (status, detail) in results.items():
        if status == "ERROR" and not any(test.name == name for test in tests):
            print(f"{'ERROR':10} {name:28} {detail}")
    passed = sum(1 for status, _ in results.values() if status == "PASS")
    failed = len(results) - passed
    unlisted = [name for name, (status, _) in results.items()
                if status == "ERROR" or (status == "FAIL" and name not in known)]
    if coverage_failed:
        print("coverage report failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if unlisted or coverage_failed else 0


if __name__ == "__main__":
    sys.exit(main())
