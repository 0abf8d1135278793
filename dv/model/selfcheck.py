#!/usr/bin/env python3
"""Runs a case through the reference model alone and measures its accuracy, as if the model were the engine."""
import argparse
import pathlib
import shutil
import sys

import accuracy
import gen_case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    outdir = pathlib.Path(args.outdir)

    gen_case.generate(args.case, outdir)

    # The model's own writes stand in for the testbench's written.hex
    shutil.copyfile(outdir / "expect.hex", outdir / "written.hex")
    tally = accuracy.Tally()
    accuracy.check_case(outdir, tally)
    return 0 if accuracy.report(tally) else 1


if __name__ == "__main__":
    sys.exit(main())
