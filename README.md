# Bamburgh-ATTN

Bamburgh-ATTN is a paged-KV-cache attention engine for LLM decode and chunked prefill,
written in SystemVerilog. A host queues descriptors in a memory ring. For each one the
engine appends new K and V tokens to an INT8 paged cache, computes attention for up to 16
query rows per tile against every visible page, and writes BF16 outputs, per-row
log-sum-exp values and a completion record. Everything runs on one clock with one
synchronous reset. Memory is reached through one 256-bit AXI4 read master and one AXI4
write master, and the host programs the block through APB.

The documents in `doc` describe the block: Interface (ports, registers, descriptor,
memory layouts, ordering), Numerics (every bit of the arithmetic), Design (the
microarchitecture) and Design review (the reviewed failure cases and their tests).

## Block diagram

```
                  APB, o_irq
                      |
                 +---------+        +----------+   retire    +-----------+
                 | bmb_csr |<------>| bmb_cmdq |------------>| bmb_bwalk |
                 +---------+        +----------+             +-----------+
                                     | desc ^ done, status     ^ jobs  | pages
                                     v      |                  |       v
                                    +-------------------------------------+
                                    |              bmb_sched              |
                                    |  plan -> seq -> burst, pend table   |
                                    +-------------------------------------+
                                     | alloc    | read bursts   | commands to qload,
                                     v          v               | mac, smax, norm, kvapp
  AXI4 read  <------------------- +----------------------+      |
  (AR, R, 24 IDs)                  |       bmb_rdma       |<---- cmdq, bwalk
                                   +----------------------+
                                     | slot and scale beats
                                     v
                               +-----------+   BF16 rows  +-----------+   append rows
                               | bmb_kvbuf |------------->| bmb_qload |<-------------+
                               |  8 slots  |              | quantizer |------------+ |
                               +-----------+              +-----------+   INT8     | |
                                 | K, V beats                | Q rows     rows     v |
                                 v                           v                +-----------+
                               +--------------------------------+             | bmb_kvapp |
                               |            bmb_mac             |             +-----------+
                               |  16 x 32 array, scores, accum  |                   |
                               +--------------------------------+                   |
                                 | scores  ^ P rows     | accumulators              |
                                 v         |            v                           |
                               +-----------+   rows   +----------+                  |
                               | bmb_smax  |--------->| bmb_norm |                  |
                               +-----------+          +----------+                  |
                                                          | outputs, LSE            |
                                                          v                         v
                                 completion records +----------------------------------+
                                 (bmb_cmdq) ------->|             bmb_wdma             |--> AXI4 write
                                                    +----------------------------------+    (AW, W, B)
```

## Features

- APB registers for the descriptor and completion rings, interrupt status and enable,
  and idle status
- Descriptor ring with up to 16 descriptors queued, completion records in ring order
- Head dimension 64 or 128, grouped-query ratio from 1 to 16, tiles of up to 16 rows
- Contexts up to 32,768 tokens in 16-token pages, with causal, sliding-window and tail
  masks, and empty rows written as zeros with an empty log-sum-exp mark
- INT8 K and V with one BF16 scale per token, appended tokens quantized by absmax and
  written into the page the block table names
- Online softmax across pages with the deferred accumulator rescale, BF16 outputs and a
  base-2 FP32 log-sum-exp per row, bit-exact to the Numerics section
- AXI4 read master with 24 IDs, any return order and beat interleaving, RREADY always
  high, and an 8-slot reorder buffer that hands pages to the array in order
- AXI4 write master on one ID with gap-free W bursts
- Appends written before any read of their page by the same or a later descriptor, and
  held back while an earlier descriptor of the same sequence still has reads in flight
- MALFORMED and PAGE_RANGE completion status

## Measured results

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Read-port use, decode, D = 128, G = 8, four 4,096-token sequences, latency 150 to 300 cycles, random pages | at least 90 % | 97.9 % | `make test` (throughput_decode) |
| Read-port use, short-context prefill (32-token causal chunks with appends) | none | 42.2 % | `make test` (short_prefill) |
| Accuracy, worst element error over 2,000 heads | at most 1.5 % | 3.17 % (missed) | `make accuracy` |
| Accuracy, mean error over 2,000 heads | at most 0.25 % | 0.042 % | `make accuracy` |
| Accuracy on the 200-head CI subset, worst and mean | 1.5 % and 0.25 % | 1.08 % and 0.031 % | `make test` (accuracy_ci) |
| SRAM macros | at most 40 KB | 36.9 KB in 48 macros | `make synth` |
| Logic area outside macros over MAC array area | at most 2.0 | 2.20 (missed): 79,803 um2 of logic, 36,341 um2 of it in the array | `make synth` |
| Worst setup slack of the synthesized netlist at the slow corner, 2.5 ns clock | at least 0 | +632 ps, no failing endpoint | `make synth` (`make sta`) |
| Unit and top-level tests | all pass | 37 passed, 0 failed | `make test` |
| Mutants | every row killed, at most 2 waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Line and branch coverage of the RTL | at least 90 % | 99.7 % of line points, 100 % of branch points | `make coverage` |
| Formal proofs | all proved | 4 proofs pass (3 unbounded, 1 bounded at depth 10), 3 cover runs reach every cover | `make formal` |
| Protocol models | no error | both pass (852 and 11 states) | `make model` |

Verilator's line coverage counts procedural blocks and the arms of `if`, `case` and `?:`
inside them, so continuous assignments are not measured and the points cover about a
quarter of the RTL's source lines. Of the 8 missed lines, 4 stop the descriptor fetch
after a read error, which no test injects yet, and 4 read and write ABORT_SEQ and
ABORT_CTRL, which no test touches until abort is built.

Code that no test can reach, such as the default arm of a case that lists every state, is
left out of coverage in the RTL itself. It is placed between `/* verilator coverage_off */`
and `/* verilator coverage_on */`, with the reason in a comment on the line above, and the
coverage report lists every such region with its reason. A marker without a reason fails
the report.

The read-port use is R-channel beats over cycles, counted from the first read of a KV
page to the last beat of a KV page read. The accuracy is the error of each output element
against float64 attention over the dequantized K and V and the BF16 queries, as a share of
the largest dequantized V magnitude of the row's visible keys.

## Known issues

- The worst accuracy error over 2,000 heads is 3.17 %, above the 1.5 % target. The
  reference model alone gives the same figure, and against INT8-rounded queries the worst
  error is 0.39 %, so the rounding of the query to INT8 is the cause. A residual query row
  is the planned fix.
- Sequence abort is not built. ABORT_SEQ and ABORT_CTRL are plain registers, the slot
  pool's cancel port is tied off, and the READ_ERROR, WRITE_ERROR and ABORTED status codes
  are never written.
- Read errors on page, Q and append reads and write errors on output and append writes
  are not reported. A block-table read error is reported as PAGE_RANGE.
- An out-of-range block-table entry is reported as PAGE_RANGE and replaced by physical
  page 0. For an append this writes the appended tokens into page 0 of the pool, which is
  data corruption until abort is built.
- Tiles do not overlap in the array, so every tile waits for the softmax after its last
  QK and before the next tile's first PV. Short-context prefill runs the read port at
  42 %.
- bmb_sched handles items strictly in program order, so a page read that waits for its own
  append blocks every later read. Decode of short contexts pays one write round trip per
  descriptor.
- The pending-append table keeps one entry per page, not per descriptor. That is safe only
  because the sequencer finishes each item before it looks at the next. The issue-pipeline
  model shows the livelock a sequencer that runs ahead would hit.
- bmb_smax needs about 39 cycles per page whatever the row count, so tiles of fewer than
  about 10 rows do not gain from their smaller size.
- The combined proof of the read master and the slot pool is bounded at depth 10. Its
  two halves are proved unbounded on their own.
- The logic area outside the macros is 2.20 times the MAC array's, above the 2.0 target.
  Without the array itself the rest of the logic is 1.20 times the array. The largest
  blocks outside the array are the softmax (12,100 um2 with its lanes), the normalizer
  (9,600 um2), the accumulator read-modify-write and the quantizer. `make synth` prints
  the area of every unit with flops and other cells apart.
- Timing has only been checked on the synthesized netlist, before placement, so wires add
  no delay yet. The gate-level check of the netlist and place and route have not been
  run.

## Tools

Verilator 5.052, slang, Yosys with the slang frontend, SymbiYosys with bitwuzla, Icarus
Verilog 13, and Python 3 with NumPy and ml-dtypes (installed by `.ci/run`). `make model`
needs rumur and gcc. `make synth` needs the OpenROAD flow scripts with the ASAP7 platform,
found through `FLOW_HOME`.

## Make targets

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioral and the macro build |
| `make test` | Runs the unit and top-level tests, which also measure the read-port use and the CI accuracy subset, and ends with `N passed, N failed` |
| `make elab` | Yosys elaboration check for latches, loops, undriven and multiply driven nets |
| `make mutants` | Applies each enabled mutant of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make formal` | SymbiYosys proofs of the reorder buffer and the append hazard |
| `make coverage` | Builds the testbenches with coverage, runs the whole suite as `make test` does, then the coverage report, and ends with `N passed, N failed` |
| `make model` | The two rumur models of the read reorder and append hazards (not in CI) |
| `make synth` | OpenROAD synthesis on ASAP7 with the hierarchy kept, then the area report and `make sta` (not in CI) |
| `make sta` | Setup timing of the synthesized netlist at the slow corner, failing on negative slack (not in CI) |
| `make accuracy` | The full 2,000-head accuracy run (not in CI) |
| `make tables` | Regenerates `rtl/bmb_tables_pkg.sv` from `rtl/gen_tables.py` |

Every target takes `BUILD=dir` for its outputs (default `build`). CI runs `.ci/run`,
which calls lint, elab, formal, mutants and coverage. The coverage run is also CI's test
run, so the suite runs once.

## Layout

| Path | Contents |
|---|---|
| `rtl` | Units, packages, RAM wrappers, file lists and the macro models for simulation |
| `include` | C header with register offsets and the descriptor layout |
| `dv/model` | Bit-exact reference model, case generator and accuracy check |
| `dv/tb`, `dv/unit`, `dv/tests` | Top-level testbench, unit testbenches, test lists and cases |
| `dv/protocol` | Murphi models |
| `dv/formal` | SymbiYosys harnesses |
| `dv/mutants` | Mutant table and scripts |
| `syn` | Elaboration script, OpenROAD configuration, constraints, area report and timing check |
| `doc` | Interface, Numerics, Design and Design review |
