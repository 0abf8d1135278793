#!/usr/bin/env python3
"""Compares the generated cell models with the PDK's own models in Icarus, exhaustively on every input."""
import argparse
import pathlib
import re
import subprocess
import sys

SEQ_STEPS = 400


def modules(text):
    found = {}
    for match in re.finditer(r"^module (\w+) \((.*?)\);\n(.*?)^endmodule", text, re.M | re.S):
        ports = re.findall(r"(input|output) (\w+)", match.group(2))
        found[match.group(1)] = {
            "inputs": [name for kind, name in ports if kind == "input"],
            "outputs": [name for kind, name in ports if kind == "output"],
            "sequential": "always" in match.group(3),
        }
    return found


def checker(name, cell):
    inputs, outputs = cell["inputs"], cell["outputs"]
    width = max(len(inputs), 1)
    connect = ", ".join(f".{pin}(stim[{index}])" for index, pin in enumerate(inputs))
    gold = ", ".join(filter(None, [connect] + [f".{pin}(gold[{index}])" for index, pin in enumerate(outputs)]))
    ours = ", ".join(filter(None, [connect] + [f".{pin}(ours[{index}])" for index, pin in enumerate(outputs)]))
    count = len(outputs)
    lines = [f"  if (1) begin : check_{name}",
             f"    logic [{width - 1}:0] stim;",
             "    int known;",
             f"    wire [{count - 1}:0] gold, ours;",
             f"    {name} u_gold ({gold});",
             f"    CHECK_{name} u_ours ({ours});",
             "    initial begin",
             "      #1;"]
    if cell["sequential"]:
        # Random stimulus with the clock as one of the inputs, compared once the PDK model is known
        # The data inputs and the clock change apart, to avoid a race between them
        clock = inputs.index("CLK")
        lines += ["      stim = '0;",
                  "      known = 0;",
                  f"      for (int step = 0; step < {SEQ_STEPS}; step++) begin",
                  f"        stim = ($urandom & ~{width}'d{1 << clock}) | (stim & {width}'d{1 << clock});",
                  "        #1;",
                  f"        stim[{clock}] = ~stim[{clock}];",
                  "        #1;",
                  "        known += !$isunknown(gold);",
                  "        if (gold !== ours && !$isunknown(gold)) begin",
                  f"          $display(\"MISMATCH {name} step %0d inputs %b: PDK %b, model %b\", step, stim, gold, ours);",
                  "          errors++;",
                  "        end",
                  "      end",
                  f"      if (known < {SEQ_STEPS // 2}) begin",
                  f"        $display(\"MISMATCH {name} PDK model known in only %0d steps\", known);",
                  "          errors++;",
                  "      end"]
    else:
        lines += [f"      for (int value = 0; value < {2 ** len(inputs)}; value++) begin",
                  f"        stim = value;",
                  "        #1;",
                  "        if (gold !== ours) begin",
                  f"          $display(\"MISMATCH {name} inputs %b: PDK %b, model %b\", stim, gold, ours);",
                  "          errors++;",
                  "        end",
                  "      end"]
    lines += ["      checked++;", "    end", "  end"]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cells", required=True, help="generated cell models")
    parser.add_argument("--build", required=True)
    parser.add_argument("pdk_models", nargs="+")
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    text = pathlib.Path(args.cells).read_text()
    cells = modules(text)
    renamed = re.sub(r"^module (\w+)", r"module CHECK_\1", text, flags=re.M)
    (build / "cells_renamed.v").write_text(renamed)
    bench = ["`timescale 1ns / 10ps", "module tb_cells;", "  int errors = 0;", "  int checked = 0;"]
    bench += [checker(name, cell) for name, cell in sorted(cells.items())]
    bench += ["  initial begin",
              f"    #{max([2 * SEQ_STEPS] + [2 ** len(cell['inputs']) for cell in cells.values()]) + 10};",
              f"    if (errors == 0 && checked == {len(cells)}) $display(\"PASS %0d cell models\", checked);",
              "    else $display(\"FAIL %0d mismatches in %0d cell models\", errors, checked);",
              "    $finish;",
              "  end",
              "endmodule"]
    (build / "tb_cells.sv").write_text("\n".join(bench) + "\n")

    compile_cmd = ["iverilog", "-g2012", "-s", "tb_cells", "-o", str(build / "tb_cells.vvp"),
                   *args.pdk_models, str(build / "cells_renamed.v"), str(build / "tb_cells.sv")]
    result = subprocess.run(compile_cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        sys.exit("cell check build failed:\n" + result.stdout[-2000:])
    result = subprocess.run(["vvp", "-n", str(build / "tb_cells.vvp")], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    (build / "cells_check.log").write_text(result.stdout)
    verdict = [line for line in result.stdout.splitlines() if line.startswith(("PASS", "FAIL", "MISMATCH"))]
    print("\n".join(verdict[:20]) or "no verdict from the cell check")
    return 0 if verdict and verdict[-1].startswith("PASS") else 1


if __name__ == "__main__":
    sys.exit(main())
