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
  idle status, the error record and sequence abort
- Descriptor ring with up to 16 descriptors queued, completion records in ring order
- Head dimension 64 or 128, grouped-query ratio from 1 to 16, tiles of up to 16 rows
- Contexts up to 32,768 tokens in 16-token pages, with causal, sliding-window and tail
  masks, and empty rows written as zeros with an empty log-sum-exp mark
- INT8 K and V with one BF16 scale per token, appended tokens quantized by absmax and
  written into the page the block table names
- INT8 query rows with a 4-bit residual row, so scores carry the query to 1/32 of an INT8
  step
- Online softmax across pages with the deferred accumulator rescale, BF16 outputs and a
  base-2 FP32 log-sum-exp per row, bit-exact to the Numerics section
- AXI4 read master with 24 IDs, any return order and beat interleaving, RREADY always
  high, and an 8-slot reorder buffer that hands pages to the array in order
- Run-ahead reads: a page read that waits for its own append parks, and later reads of any
  sequence go out past it
- AXI4 write master on one ID with gap-free W bursts
- Appends written before any read of their page by the same or a later descriptor, and
  held back while an earlier descriptor of the same sequence still has reads in flight
- Errors and abort: an error response on any read or write of a descriptor, or an
  out-of-range block-table entry, aborts that descriptor and the later ones of its
  sequence with READ_ERROR, WRITE_ERROR, PAGE_RANGE or ABORTED, while other sequences run
  on. The host can abort and clear sequences, and ring errors stop the fetch until the
  host restarts the ring

## Measured results

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Read-port use, decode, D = 128, G = 8, four 4,096-token sequences, latency 150 to 300 cycles, random pages | at least 90 % | 97.7 % | `make test` (throughput_decode) |
| Read-port use, short-context prefill (32-token causal chunks with appends) | none | 60.5 % (42.2 % before run-ahead reads, the overlap and the quantizer rework) | `make test` (short_prefill) |
| Read-port use, short-context decode mix (12 sequences, 1 to 3 pages, one appended token each, slow B responses) | none | 51.9 % (32.5 % before run-ahead reads) | `make test` (short_decode_mix) |
| Read-port use, decode with 16 rows, D = 64 and D = 128 | none | 64.2 % and 67.9 % | `make test` (decode_g16_d64, decode_g16_d128) |
| Accuracy, worst element error over 2,000 heads | at most 1.5 % | 0.360 % | `make accuracy` |
| Accuracy, mean error over 2,000 heads | at most 0.25 % | 0.0113 % | `make accuracy` |
| Accuracy on the 200-head CI subset, worst and mean | 1.5 % and 0.25 % | 0.234 % and 0.0100 % | `make test` (accuracy_ci) |
| SRAM macros | at most 40 KB | 38.8 KB in 60 macros | `make synth` |
| Logic area outside macros over MAC array area | at most 2.0 | 1.99: 72,556 um2 of logic, 36,421 um2 of it in the array | `make synth` |
| Worst setup slack of the synthesized netlist at the slow corner, 2.5 ns clock | at least 0 | +582 ps, no failing endpoint | `make synth` (`make sta`) |
| Unit and top-level tests | all pass | 64 passed, 0 failed (56 top-level, 8 unit) | `make test` |
| Mutants | every row killed, at most 2 waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Line and branch coverage of the RTL | at least 90 % | 99.9 % of line points, 99.9 % of branch points, every cover point hit | `make coverage` |
| Formal proofs | all proved | 4 proofs pass (3 unbounded, the append hazard bounded at depth 16), 3 cover runs reach every cover | `make formal` |
| Protocol models | no error | both pass (320,984 and 5,326 states), and seven rule-removal variants fail as they must | `make model` |

Verilator's line coverage counts procedural blocks and the arms of `if`, `case` and `?:`
inside them, so continuous assignments are not measured and the points cover about a
quarter of the RTL's source lines.

Code that no test can reach, such as the default arm of a case that lists every state, is
left out of coverage in the RTL itself. It is placed between `/* verilator coverage_off */`
and `/* verilator coverage_on */`, with the reason in a comment on the line above, and the
coverage report lists every such region with its reason. A marker without a reason fails
the report.

The read-port use is R-channel beats over cycles, counted from the first read of a KV
page to the last beat of a KV page read. The accuracy is the error of each output element
against float64 attention over the dequantized K and V and the BF16 queries, as a share of
the largest dequantized V magnitude of the row's visible keys. The logic area and the
SRAM total were measured on the synthesized netlist of the RTL as committed, and the
slack before placement, so wires add no delay.

## Area by unit

Cell area in um2 after `make synth`, with flops apart from the other cells. Macros are the
SRAM macros of the unit and do not count as logic.

| Unit | Flops | Other cells | Logic | Macros |
|---|---|---|---|---|
| bmb_mac_array | 5,350 | 31,071 | 36,421 | 0 |
| bmb_smax | 3,103 | 5,851 | 8,954 | 330 |
| bmb_norm | 2,178 | 5,803 | 7,981 | 0 |
| bmb_mac_acc | 711 | 3,569 | 4,279 | 3,669 |
| bmb_sched | 1,672 | 2,340 | 4,012 | 0 |
| bmb_qload with bmb_quant | 1,010 | 2,956 | 3,966 | 3,952 |
| bmb_cmdq with bmb_cmdq_abort | 647 | 1,117 | 1,765 | 0 |
| bmb_bwalk | 581 | 700 | 1,281 | 0 |
| bmb_rdma | 505 | 542 | 1,047 | 0 |
| bmb_wdma | 351 | 528 | 880 | 1,147 |
| bmb_mac_score | 3 | 572 | 576 | 1,648 |
| bmb_kvbuf | 38 | 530 | 569 | 13,657 |
| bmb_kvapp | 142 | 320 | 462 | 0 |
| bmb_csr | 58 | 92 | 150 | 0 |
| bmb_mac_ctrl | 73 | 56 | 128 | 0 |
| Top-level glue | 0 | 85 | 85 | 0 |
| Total | 16,423 | 56,133 | 72,556 | 24,403 |


## Known issues

- Tiles with more than 8 rows broadcast 32 query rows per slice (INT8 and residual), so
  the array sets the pace there: decode at G = 16 uses the read port about 65 % of the
  time, and the long random mix (long_random) went from 85.0 % to 69.5 %.
- bmb_smax needs about 39 cycles per page whatever the row count, so tiles of fewer than
  about 10 rows do not gain from their smaller size.
- The append-hazard proof over the sequencer, table, park queue and burst stage is
  bounded at depth 16, not unbounded. The reorder-buffer and slot-pool proofs are
  unbounded.
- The pending-append count of one descriptor on one page holds up to 64, enough for the
  16 tokens of a page. A block table that maps two logical pages of a descriptor's append
  to one physical page, which is a host error, would overflow it, and the engine does not
  check for it.
- Timing has only been checked on the synthesized netlist, before placement. The
  gate-level check of the netlist and place and route have not been run.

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
