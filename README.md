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
- Block-table walker with a 64-entry translation cache (4 lines of 16 page numbers) that
  keeps its lines for the later tiles of a descriptor, so a context of up to 64 pages has
  its block table read once per descriptor, and never a beat past the context
- AXI4 read master with 24 IDs, any return order and beat interleaving, RREADY always
  high, and an 8-slot reorder buffer that hands pages to the array in order
- Run-ahead reads: a page read that waits for its own append parks, and later reads of any
  sequence go out past it
- AXI4 write master on one ID with gap-free W bursts
- Appends written before any read of their page by the same or a later descriptor, and
  held back while an earlier descriptor of the same sequence still has reads in flight
- Errors and abort: an error response on any read or write of a descriptor, an
  out-of-range block-table entry, or an append whose block table gives two consecutive
  logical pages one physical page, aborts that descriptor and the later ones of its
  sequence with READ_ERROR, WRITE_ERROR, PAGE_RANGE, PAGE_ALIAS or ABORTED, while other
  sequences run on. The host can abort and clear sequences, and ring errors stop the fetch until the
  host restarts the ring

## Measured results

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Read-port use, decode, D = 128, G = 8, four 4,096-token sequences, latency 150 to 300 cycles, random pages | at least 90 % | 97.8 % | `make test` (throughput_decode) |
| Read-port use, short-context prefill (32-token causal chunks with appends) | none | 53.1 % on the suite's seed (the case spreads by about 10 points between memory seeds, and its mean over 420 seeds moved by less than a point when the write and read readys were registered, and from 52.7 % to 52.5 % when the shared-bank read grants were) | `make test` (short_prefill) |
| Read-port use, short-context decode mix (12 sequences, 1 to 3 pages, one appended token each, slow B responses) | none | 51.1 % on the suite's seed (32.5 % before run-ahead reads). Registering the shared-bank read grants took the suite's seed from 52.3 %, because a descriptor handoff now starts a cycle later, and its mean over 420 seeds from 51.1 % to 51.2 % | `make test` (short_decode_mix) |
| Read-port use, decode with 16 rows, D = 64 and D = 128 | none | 64.2 % and 67.8 % | `make test` (decode_g16_d64, decode_g16_d128) |
| Accuracy, worst element error over 2,000 heads | at most 1.5 % | 0.360 % | `make accuracy` |
| Accuracy, mean error over 2,000 heads | at most 0.25 % | 0.0113 % | `make accuracy` |
| Accuracy on the 200-head CI subset, worst and mean | 1.5 % and 0.25 % | 0.234 % and 0.0100 % | `make test` (accuracy_ci) |
| Block-table beats read by prefill chunks over 63 and 64 pages, 8 and 3 tiles | none (the walker rule of Design: each beat once) | 16 of 16 (90 with the earlier two-line cache); prefill_causal 3 and prefill_chunks_d128 2, unchanged, because their contexts fit one line | `make test` (prefill_long_context, prefill_causal, prefill_chunks_d128) |
| SRAM macros | at most 40 KB | 39.9 KB (40,848 bytes, KB of 1,024 bytes) in 66 macros | `make synth` |
| Logic area outside macros over MAC array area | at most 2.0 | 1.97: 71,780 um2 of logic, 36,363 um2 of it in the array, at commit 44c0fb5 | `make synth` |
| Worst setup slack of the synthesized netlist at the slow corner, 2.5 ns clock | at least 0 | +530 ps, no failing endpoint, at commit 44c0fb5 | `make synth` (`make sta`) |
| Unit and top-level tests | all pass | 86 passed, 0 failed (78 top-level, 8 unit) | `make test` |
| Mutants | every row killed, at most 2 waived | 31 killed, none waived | `make mutants` |
| Line and branch coverage of the RTL | at least 90 % | 99.9 % of line points, 99.9 % of branch points, every cover point hit | `make coverage` |
| Formal proofs | all proved | 5 proofs pass (4 unbounded, the append hazard bounded at depth 16), 4 cover runs reach every cover | `make formal` |
| Protocol models | no error | all three passed (357,230, 5,326 and 5,528 states) with PAGE_ALIAS and the no_pages marker modelled, and the eleven rule-removal variants failed as they must | `make model` |
| Place and route, unit by unit, no DRC, no unrouted net, no negative setup or hold slack at WC and BC | every unit | 9 units or sub-modules pass, bmb_kvbuf missed setup by 162 ps before its read grants were registered, and the others are not laid out on the current RTL (table below) | `make pnr`, `make pnr-report` |
| Netlist from unknown state, every control output known after reset | no X | pass, 361 cycles after reset, on the netlist of commit 44c0fb5 | `make gls-x` |
| Netlist through a top-level test (four_sequences), bit-exact | pass | failed at cycle 7297 on the netlist of 44c0fb5, from a synthesis frontend fault in bmb_smax_row that the RTL now avoids; not run again on a new netlist (see Known issues) | `make gls` |
| Generic netlist of the synthesis frontend through the top-level tests, bit-exact | pass | 78 of 78 pass on the RTL of 433ed0e (every top-level test but accuracy_full) | `make netlist-sim` |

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
SRAM total were measured on the synthesized netlist of commit 44c0fb5, and the slack
before placement, so wires add no delay.

## Area by unit

Cell area in um2 after `make synth`, with flops apart from the other cells. Macros are the
SRAM macros of the unit and do not count as logic.

| Unit | Flops | Other cells | Logic | Macros |
|---|---|---|---|---|
| bmb_mac_array | 5,350 | 31,013 | 36,363 | 0 |
| bmb_smax | 3,162 | 5,769 | 8,931 | 330 |
| bmb_norm | 2,221 | 5,824 | 8,045 | 0 |
| bmb_mac without the array (accumulators, scores, control) | 792 | 3,979 | 4,772 | 5,317 |
| bmb_sched | 1,718 | 2,438 | 4,155 | 0 |
| bmb_qload with bmb_quant | 1,035 | 2,818 | 3,853 | 3,952 |
| bmb_cmdq with bmb_cmdq_abort | 685 | 1,239 | 1,923 | 0 |
| bmb_rdma | 506 | 552 | 1,058 | 0 |
| bmb_wdma | 355 | 540 | 895 | 1,147 |
| bmb_kvapp | 250 | 366 | 616 | 0 |
| bmb_kvbuf | 38 | 534 | 572 | 13,657 |
| bmb_bwalk | 167 | 279 | 446 | 494 |
| bmb_csr | 58 | 92 | 150 | 0 |
| Top-level glue | 0 | 0 | 0 | 0 |
| Total | 16,337 | 55,443 | 71,780 | 24,897 |

These figures are from commit 44c0fb5. The RTL changes after it move the AND gate that
refuses a full ABORT from bmb_cmdq_abort into bmb_csr, and add bmb_sched's port registers
(about 320 um2, see Place and route).

## Place and route

The block is about 570,000 cells, far past the 40,000 cells beyond which the
requirements let it be laid out unit by unit, so `make pnr UNIT=name` lays out one unit
as its own top with its macros placed, from the one `syn/config.mk` and
`syn/constraints.sdc`. A unit past about 40,000 cells goes as its sub-modules, and
bmb_mac_array goes with one of its 16 lanes (`NUM_LANES`, set by `BMB_ARRAY_LANES` in
`syn/config.mk`), because one lane is about 18,000 cells and two would not fit a layout
in the memory of one machine beside other runs. Ports that are the block's AXI and APB
pins keep the block's delays (500 ps maximum, 50 ps and 0 ps minimum), and ports
between units get 1,250 ps each way, so a path that leaves one unit and enters the next
has one period. The SDC has no timing exceptions. Slacks are in ps after routing, with
the parasitics of the layout, and each line names the commit it was laid out from.

| Unit | Size | Cells | Cell area um2 | Macros | Util % | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bmb_csr | whole | 1,444 | 178.8 | 0 | 46.7 | 320.8 | 28.7 | 551.0 | 33.8 | 0 | 0 | 4938bccbc99e |
| bmb_kvapp | whole | 5,168 | 682.1 | 0 | 43.2 | 620.3 | 39.5 | 946.3 | 35.3 | 0 | 0 | 29027735cda1 |
| bmb_wdma | whole | 8,860 | 1,052.5 | 5 | 27.1 | 444.0 | 60.3 | 879.6 | 17.2 | 0 | 0 | 29027735cda1 |
| bmb_rdma | whole | 9,266 | 1,209.5 | 0 | 45.9 | 526.5 | 53.2 | 923.0 | 34.8 | 0 | 0 | 29027735cda1 |
| bmb_bwalk | whole | 4,641 | 536.9 | 6 | 27.5 | 433.2 | 64.8 | 881.0 | 16.1 | 0 | 0 | 327ff94e64cb |
| bmb_norm_recip | part of bmb_norm | 9,989 | 1,432.5 | 0 | 40.8 | 488.5 | 22.9 | 903.6 | 26.0 | 0 | 0 | ae4fb5725b7e |
| bmb_smax_pquant | part of bmb_smax | 2,492 | 432.1 | 0 | 43.1 | 373.1 | 19.0 | 855.1 | 24.9 | 0 | 0 | ae4fb5725b7e |
| bmb_kvbuf | whole | 11,543 | 1,170.8 | 9 | 26.0 | -161.9 | 98.1 | -80.3 | 21.7 | 0 | 0 | 5b3e64ff0b0d |
| bmb_cmdq | whole | 15,203 | 2,012.9 | 0 | 42.4 | 74.5 | 24.0 | 695.8 | 25.4 | 0 | 0 | 4938bccbc99e |
| bmb_smax_exp | part of bmb_smax | 12,310 | 2,006.1 | 0 | 42.5 | 326.2 | 21.3 | 821.5 | 25.4 | 0 | 0 | 4938bccbc99e |
The RTL of every unit in the table is the same at its commit as in the current main
(commit 29027735cda1 has the RTL of 44c0fb5), except that bmb_csr and bmb_cmdq were laid
out with a separate refusal flag from cmdq, since folded into PRESENT and FULL (one flop
and one port fewer).

Nine units or sub-modules pass and bmb_kvbuf failed. The readys of bmb_wdma and bmb_rdma and
the inputs of bmb_kvapp are now registered at the unit boundary, which cleared setup
misses of -586, -191 and -318 ps at WC in their earlier layouts, and the 20 ps hold margin
cleared wdma's hold miss of 2.8 ps at BC. bmb_csr makes the PSLVERR of a refused ABORT
from bmb_cmdq's PRESENT and FULL flags, which come from flops, and bmb_smax_exp registers its V
scales one stage before the fold, which cleared its miss of 44 ps. bmb_kvbuf was routed without DRC
but missed setup on its shared-bank read grants (o_scale_rd_grant and o_desc_rd_grant),
which were made in the same cycle from the read and write valids. The grants are now
flops, and every beat into the shared macro waits a cycle in a write buffer (Design,
Slot pool). The unit synthesis of bmb_kvbuf, timed before placement, has no path from an
input to an output, 808 ps of worst slack from an input and 913 ps to an output. The unit
has not been laid out again.

Not laid out on the current RTL: bmb_sched, bmb_qload, bmb_smax_row and
bmb_smax_score (their earlier layouts missed by 510 and 49 ps, and their new port
registers take the worst path before placement from -767 and -23 ps to +204 and
+174 ps, but a stopped run of bmb_smax_row showed only +4.9 ps after global routing on
its row-sum input), bmb_norm_lanes, bmb_norm_ctrl, bmb_smax_ctrl, bmb_mac_array at one
lane, bmb_mac_acc, bmb_mac_score, bmb_mac_ctrl, and the logic of bmb_mac outside its
sub-modules. Runs of bmb_norm_lanes, bmb_mac_score, bmb_smax_row and bmb_smax_score
were started but stopped or unfinished. Unit
synthesis timed with OpenSTA against the same SDC, before placement, shows no path between
units under 400 ps, the margin that the earlier layouts lost in routing. Everything else in bmb_cmdq, bmb_bwalk, bmb_qload, bmb_mac_acc, bmb_norm and the three
changed smax sub-modules is above 400 ps, with bmb_cmdq's error sequence (371 ps) and
bmb_mac_score's score write (491 ps) the closest. bmb_sched had four paths that ran from
one unit port to another: the abort flags into the burst request, the cancel and the
translation ready (-340, -279 and -394 ps), and the slot grant into the status valid
(-394 ps). It now registers the abort flags in its burst stage and its status to cmdq,
takes translations through a spare register and works from a registered copy of the
descriptor. Its worst port path is then 446.9 ps (the slot request's burst count), and
its unit synthesis grew from 3,960 to 4,280 um2, most of it the descriptor copy. The
one-lane array drives its broadcast and swap nets into one lane, so their full fanout is not
timed. The flow's hierarchical mode (sub-blocks laid out first and used as macros) can
lay out the parents' own logic. A dry run on bmb_norm showed that it needs a block
makefile and the per-corner library names of the abstracts, and it was not run.

## Known issues

- Tiles with more than 8 rows broadcast 32 query rows per slice (INT8 and residual), so
  the array sets the pace there: decode at G = 16 uses the read port about 65 % of the
  time, and the long random mix (long_random) went from 85.0 % to 68.5 %.
- bmb_smax needs about 39 cycles per page whatever the row count, so tiles of fewer than
  about 10 rows do not gain from their smaller size.
- The append-hazard proof over the sequencer, table, park queue and burst stage is
  bounded at depth 16, not unbounded. The reorder-buffer, slot-pool and shared-macro
  proofs are unbounded.
- A descriptor whose walk jobs touch more than four lines of block table (more than 64
  pages) reads a line again for each tile that needs it, as the walker rule allows. The
  walker's RAM has 24 unused words that could hold more lines.
- A block table that gives two non-consecutive logical pages of one append the same
  physical page is a host error that the engine does not look for. It completes OK, or
  with PAGE_ALIAS when more than 16 of the descriptor's tokens would have writes
  outstanding on that page, and which of the two depends on write timing.
- The SRAM macros hold 40,848 bytes, which is within the 40 KB budget with the KB of
  1,024 bytes that the design uses throughout, and above it if a KB is 1,000 bytes.
- Place and route does not pass yet for every unit (see Place and route). bmb_kvbuf
  has not been laid out since its read grants were registered, and several units and
  sub-modules have not been laid out on the current RTL. No release is stated until
  they pass.
- `make gls` builds and runs the full netlist (about 14 minutes to build, 4.1 GB), but
  four_sequences failed on the netlists of 44c0fb5 and 5b3e64f alike: at cycle 7297, 31
  of the 32 bytes of one output beat differ. The cause is in the synthesis frontend. It
  sign-extends a part-select of a signal declared with a signed typedef, which the
  language zero-extends, so bmb_smax_row's partial shift for a growth of 8 became -8 in
  the netlist. The RTL now zero-extends that select by hand. The other selects of signed
  typedefs in the RTL are shift amounts or concatenation operands, which the frontend
  reads correctly, and the generic netlist of `make netlist-sim` passes every top-level
  test. With the old select put back, that netlist fails four_sequences at cycle 7297
  as the synthesized one did. `make synth` and `make gls` have not been run again since,
  so the mapped netlist is not confirmed. No release is stated while this stands.
- bmb_kvapp, like bmb_norm, acts on the abort flags a cycle after they rise, so one
  append burst raised in that cycle can still be taken by the write master and appear on
  AXI after the abort. It writes only the descriptor's own token slots, which the host
  treats as unknown after an abort, but it is one burst more than Interface, Errors and
  abort, allows for.

## Tools

Verilator 5.052, slang, Yosys with the slang frontend, SymbiYosys with bitwuzla, Icarus
Verilog 13, and Python 3 with NumPy and ml-dtypes (installed by `.ci/run`). `make model`
needs rumur and gcc. `make synth`, `make pnr`, `make gls` and `make gls-x` need the OpenROAD flow scripts
with the ASAP7 platform, found through `FLOW_HOME`.

## Make targets

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioral and the macro build |
| `make test` | Runs the unit and top-level tests, which also measure the read-port use and the CI accuracy subset, and ends with `N passed, N failed` |
| `make elab` | Yosys elaboration check for latches, loops, undriven and multiply driven nets |
| `make mutants` | Applies each enabled mutant of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make formal` | SymbiYosys proofs of the reorder buffer, the slot pool and its shared macro, and the append hazard |
| `make coverage` | Builds the testbenches with coverage, runs the whole suite as `make test` does, then the coverage report, and ends with `N passed, N failed` |
| `make model` | The three rumur models of the read reorder, append hazard and Q buffer hand-over, with their rule-removal variants (not in CI) |
| `make synth` | OpenROAD synthesis on ASAP7 with the hierarchy kept, then the area report and `make sta` (not in CI) |
| `make sta` | Setup timing of the synthesized netlist at the slow corner, failing on negative slack (not in CI) |
| `make pnr UNIT=name` | Place and route of one unit as its own top (default `bmb_top`) with the stock flow, then its sign-off timing at WC and BC and its line of the table (not in CI) |
| `make pnr-report` | The sign-off table of every unit laid out in `BUILD`, failing on any miss, missing report or unparsed line |
| `make gls` | The netlist of `make synth` with every cell expanded into its Liberty function, run through the top-level testbench on `GLS_TESTS` (default four_sequences) (not in CI) |
| `make gls-x` | The netlist of `make synth` in Icarus from unknown state, checking that every control output is known from the first cycle after reset (not in CI) |
| `make netlist-sim` | A generic netlist of bmb_top from the synthesis frontend, run through the top-level testbench on `NETLIST_TESTS` (not in CI) |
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
