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
| Read-port use, decode, D = 128, G = 8, four 4,096-token sequences, latency 150 to 300 cycles, random pages | at least 90 % | 97.5 % | `make test` (throughput_decode) |
| Read-port use, short-context prefill (32-token causal chunks with appends) | none | 51.0 % on the suite's seed (the case spreads by about 10 points between memory seeds, and its mean over 420 seeds moved by less than a point when the write and read readys were registered, and from 52.7 % to 52.5 % when the shared-bank read grants were) | `make test` (short_prefill) |
| Read-port use, short-context decode mix (12 sequences, 1 to 3 pages, one appended token each, slow B responses) | none | 51.5 % on the suite's seed (32.5 % before run-ahead reads). Registering the shared-bank read grants took the suite's seed from 52.3 % to 51.1 %, because a descriptor handoff starts a cycle later, and its mean over 420 seeds from 51.1 % to 51.2 % | `make test` (short_decode_mix) |
| Read-port use, decode with 16 rows, D = 64 and D = 128 | none | 64.2 % and 67.8 % | `make test` (decode_g16_d64, decode_g16_d128) |
| Accuracy, worst element error over 2,000 heads | at most 1.5 % | 0.360 %, at commit 4938bcc (the arithmetic has not changed since, and accuracy_ci gives the same figures as then) | `make accuracy` |
| Accuracy, mean error over 2,000 heads | at most 0.25 % | 0.0113 % | `make accuracy` |
| Accuracy on the 200-head CI subset, worst and mean | 1.5 % and 0.25 % | 0.234 % and 0.0100 % | `make test` (accuracy_ci) |
| Block-table beats read by prefill chunks over 63 and 64 pages, 8 and 3 tiles | none (the walker rule of Design: each beat once) | 16 of 16 (90 with the earlier two-line cache); prefill_causal 3 and prefill_chunks_d128 2, unchanged, because their contexts fit one line | `make test` (prefill_long_context, prefill_causal, prefill_chunks_d128) |
| SRAM macros | at most 40 KB | 39.9 KB (40,848 bytes, KB of 1,024 bytes) in 66 macros, at commit 5c3b3db | `make synth` |
| Logic area outside macros over MAC array area | at most 2.0 | 1.99: 72,526 um2 of logic, 36,363 um2 of it in the array, at commit 5c3b3db | `make synth` |
| Worst setup slack of the synthesized netlist at the slow corner, 2.5 ns clock | at least 0 | +925 ps, no failing endpoint, at commit 5c3b3db | `make synth` (`make sta`) |
| Unit and top-level tests | all pass | 158 passed, 0 failed (150 top-level, 8 unit) | `make test` |
| Mutants | every row killed, at most 2 waived | 31 killed, none waived | `make mutants` |
| Line and branch coverage of the RTL | at least 90 % | 99.9 % of line points, 99.9 % of branch points, every cover point hit | `make coverage` |
| Formal proofs | all proved | 5 proofs pass (4 unbounded, the append hazard bounded at depth 16), 4 cover runs reach every cover | `make formal` |
| Protocol models | no error | all three passed (357,230, 5,326 and 5,528 states) with PAGE_ALIAS and the no_pages marker modelled, and the eleven rule-removal variants failed as they must | `make model` |
| Place and route, unit by unit, no DRC, no unrouted net, no negative setup or hold slack at WC and BC | every unit | 19 of the 21 units and sub-modules pass on the current RTL. bmb_qload and bmb_norm_lanes have not completed a layout. The logic in bmb_mac's parent is in no layout (see Place and route) | `make pnr`, `make pnr-report` |
| Netlist from unknown state, every control output known after reset | no X | pass, 361 cycles after reset, on the netlist of commit 5c3b3db | `make gls-x` |
| Netlist through a top-level test (four_sequences), bit-exact | pass | pass, 19,324 cycles bit-exact (as on the RTL), on the netlist of commit 5c3b3db with the cell models that Yosys makes from the Liberty functions, in 25 min and up to about 16 GB (Verification, Gate-level checks) | `make gls` |
| Generic netlist of the synthesis frontend through the top-level tests, bit-exact | pass | the 8 tests of `NETLIST_TESTS` pass on the RTL of 70a5bf2 (5 min 37 s, under 1 GB), and the 82 top-level tests of the time but accuracy_full passed on the RTL of c0983b3 | `make netlist-sim` |

Verilator's line coverage counts procedural blocks and the arms of `if`, `case` and `?:`
inside them, so continuous assignments are not measured and the points cover about a
quarter of the RTL's source lines.

Code that no test can reach, such as the default arm of a case that lists every state, is
left out of coverage in the RTL itself. It is placed between `/* verilator coverage_off */`
and `/* verilator coverage_on */`, with the reason in a comment on the line above, and the
coverage report lists every such region with its reason. A marker without a reason fails
the report.

The read-port use is R-channel beats over cycles, counted from the first read of a KV page
to the last beat of a KV page read. The accuracy is the error of each output element
against float64 attention over the dequantized K and V and the BF16 queries, as a share of
the largest dequantized V magnitude of the row's visible keys. The logic area, the SRAM
total and the setup slack were measured on the synthesized netlist of commit 5c3b3db,
whose RTL differs from the current main only in assertions. The slack is taken before
placement, so wires add no delay. The read-port figures and the test counts were measured
by `make test` on the current main, and every read-port figure is the same as on aa1e0eb.

## Area by unit

Cell area in um2 after `make synth`, with flops apart from the other cells. Macros are the
SRAM macros of the unit and do not count as logic.

| Unit | Flops | Other cells | Logic | Macros |
|---|---|---|---|---|
| bmb_mac_array | 5,350 | 31,013 | 36,363 | 0 |
| bmb_smax (ctrl, score, row, exp, pquant) | 3,248 | 5,831 | 9,079 | 330 |
| bmb_norm (ctrl, lanes, recip) | 2,301 | 5,886 | 8,187 | 0 |
| bmb_mac without the array (accumulators, scores, control) | 799 | 3,973 | 4,772 | 5,317 |
| bmb_sched | 1,910 | 2,545 | 4,456 | 0 |
| bmb_qload with bmb_quant | 1,035 | 2,840 | 3,875 | 3,952 |
| bmb_cmdq with bmb_cmdq_abort | 684 | 1,264 | 1,948 | 0 |
| bmb_rdma | 506 | 553 | 1,058 | 0 |
| bmb_wdma | 355 | 541 | 896 | 1,147 |
| bmb_kvbuf | 135 | 537 | 672 | 13,657 |
| bmb_kvapp | 250 | 372 | 622 | 0 |
| bmb_bwalk | 167 | 275 | 442 | 494 |
| bmb_csr | 59 | 99 | 158 | 0 |
| Top-level glue | 0 | 0 | 0 | 0 |
| Total | 16,799 | 55,727 | 72,526 | 24,897 |

These figures are from commit 5c3b3db. The RTL after it adds only assertions. Against the
synthesis of aa1e0eb the total rose by 134 um2. bmb_csr gained 6 um2 with its two
size-written flags and bmb_mac 13 um2 with the command register of bmb_mac_ctrl, while
bmb_cmdq, bmb_smax and bmb_norm came out 33 to 57 um2 larger and bmb_sched 20 um2 smaller
with no change to their logic. The ratio went from 1.97 at 44c0fb5 to 1.99 with the
registers added for layout: the port registers and descriptor copy of bmb_sched (about
320 um2), the write buffer and grant flops of bmb_kvbuf (about 100 um2), and the new
control sub-modules of bmb_smax and bmb_norm.

## Place and route

The block is about 570,000 cells, far past the 40,000 cells beyond which the
requirements let it be laid out unit by unit, so `make pnr UNIT=name` lays out one unit
as its own top with its macros placed, from the one `syn/config.mk` and
`syn/constraints.sdc`. bmb_smax, bmb_norm and bmb_mac are each about 60,000 cells or more,
so they go as their sub-modules. The parents of bmb_smax and bmb_norm hold only instances
and wires, and their control logic sits in bmb_smax_ctrl and bmb_norm_ctrl. The parent of
bmb_mac holds the 256-bit three-way select of the broadcast row (the Q row, the residual
row, or the P row twice over), the sign extension of the residual row, which is only
wiring, and the gate that makes the accumulator read ready to bmb_norm from bmb_mac_ctrl's
registers. No layout covers them, so they are timed only in the synthesis of the whole
block, before placement. bmb_mac_array goes with one of its 16 lanes (`NUM_LANES`, set by
`BMB_ARRAY_LANES` in `syn/config.mk`), because one lane is about 20,000 cells and two
would not fit a layout in the memory of one machine beside other runs. The one-lane
array drives its broadcast and swap nets into one lane, so their full fanout is not
timed.

Ports that are the block's AXI and APB pins keep the block's delays (500 ps maximum, 50 ps
and 0 ps minimum), and ports between units get 1,250 ps each way, so a path that leaves
one unit and enters the next has one period. The SDC has no timing exceptions. Hold is
repaired with a 20 ps margin on estimated wires, and sign-off asks for no negative slack
after routing, so a routed hold slack under 20 ps passes. Slacks are in ps after routing,
with the parasitics of the layout, and each line names the commit it was laid out from.

| Unit | Size | Cells | Cell area um2 | Macros | Util % | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bmb_csr | whole | 1,409 | 175.2 | 0 | 47.3 | 299.1 | 29.2 | 541.0 | 28.7 | 0 | 0 | 1354c0d0d909 |
| bmb_cmdq | whole | 15,500 | 2,036.5 | 0 | 42.2 | 71.2 | 21.0 | 670.7 | 23.9 | 0 | 0 | 9c05e3290262 |
| bmb_kvapp | whole | 5,168 | 682.1 | 0 | 43.2 | 620.3 | 39.5 | 946.3 | 35.3 | 0 | 0 | 29027735cda1 |
| bmb_wdma | whole | 8,860 | 1,052.5 | 5 | 27.1 | 444.0 | 60.3 | 879.6 | 17.2 | 0 | 0 | 29027735cda1 |
| bmb_rdma | whole | 9,208 | 1,204.1 | 0 | 46.0 | 526.5 | 45.7 | 924.9 | 32.7 | 0 | 0 | fcb50338b27c |
| bmb_bwalk | whole | 4,641 | 536.9 | 6 | 27.5 | 433.2 | 64.8 | 881.0 | 16.1 | 0 | 0 | 327ff94e64cb |
| bmb_kvbuf | whole | 8,583 | 963.8 | 9 | 46.0 | 468.0 | 40.4 | 855.9 | 19.4 | 0 | 0 | d5d93eeebac1 |
| bmb_sched | whole | 30,629 | 4,407.6 | 0 | 41.3 | 309.8 | 47.4 | 804.3 | 34.1 | 0 | 0 | 526a23549174 |
| bmb_smax_ctrl | part of bmb_smax | 14,320 | 1,854.4 | 4 | 44.4 | 478.9 | 54.0 | 894.4 | 19.9 | 0 | 0 | 9aaeb7da44bf |
| bmb_smax_row | part of bmb_smax | 17,446 | 2,443.7 | 0 | 40.9 | 31.5 | 13.8 | 668.4 | 20.3 | 0 | 0 | c0983b3610f0 |
| bmb_smax_score | part of bmb_smax | 21,945 | 2,730.4 | 0 | 40.5 | 74.4 | 30.8 | 686.2 | 27.8 | 0 | 0 | 0b1ae4df9d33 |
| bmb_smax_exp | part of bmb_smax | 12,310 | 2,006.1 | 0 | 42.5 | 326.2 | 21.3 | 821.5 | 25.4 | 0 | 0 | 4938bccbc99e |
| bmb_smax_pquant | part of bmb_smax | 2,492 | 432.1 | 0 | 43.1 | 373.1 | 19.0 | 855.1 | 24.9 | 0 | 0 | ae4fb5725b7e |
| bmb_norm_ctrl | part of bmb_norm | 16,631 | 2,380.3 | 0 | 43.4 | 395.8 | 58.5 | 818.5 | 33.7 | 0 | 0 | 6f3e6efaddd7 |
| bmb_norm_recip | part of bmb_norm | 9,989 | 1,432.5 | 0 | 40.8 | 488.5 | 22.9 | 903.6 | 26.0 | 0 | 0 | ae4fb5725b7e |
| bmb_mac_array | part of bmb_mac, 1 of 16 lanes | 19,775 | 2,524.0 | 0 | 40.7 | 678.1 | 22.2 | 993.2 | 24.1 | 0 | 0 | 9c05e3290262 |
| bmb_mac_score | part of bmb_mac | 7,707 | 707.6 | 20 | 21.1 | 321.6 | 54.8 | 785.2 | 34.2 | 0 | 0 | c0983b3610f0 |
| bmb_mac_acc | part of bmb_mac | 35,858 | 4,170.1 | 16 | 30.8 | 577.1 | 52.9 | 888.8 | 29.3 | 0 | 0 | fcb50338b27c |
| bmb_mac_ctrl | part of bmb_mac | 855 | 134.6 | 0 | 44.5 | 827.4 | 30.4 | 1056.0 | 32.9 | 0 | 0 | 5c3b3dbd07a8 |

Each unit's RTL at its commit gives the same logic as the current main. Commit
29027735cda1 has the RTL of 44c0fb5, and d5d93eeebac1 the RTL of c0983b3 with the
macro placement and clock tree settings of bmb_kvbuf. bmb_smax_ctrl and bmb_norm_ctrl
gained assertions, comments and internal names after their layouts, and a synthesis of
both before and after gives the same cells. The packages changed after ae4fb5725b7e only
in types that bmb_norm_recip and bmb_smax_pquant do not use.

The RTL after 5c3b3db adds only assertions, and after fcb5033 it changed only in
bmb_mac_ctrl. bmb_mac_ctrl failed its first layout, on fcb5033, by 257 ps at WC on one
path from its command input to its command ready, which as a path through the unit from
one neighbour to another has no time at all. The command is now taken into a one-entry
register at the input, so the ready comes from a flop (commit 5c3b3db). This costs a cycle
only when the load stage is idle, and four_sequences still takes 19,324 cycles. Its second
layout passes.

bmb_smax_score passes at +74.4 ps of setup at WC, on its second run of this RTL. The
first was stopped in detail routing when the machine ran out of memory beside
bmb_mac_acc's detail route, which took up to 15.5 GB.

Two units, bmb_qload and bmb_norm_lanes, have not completed a layout on the current RTL.
Before placement neither has a path from an input to an output, and their worst setup
slacks in a unit synthesis timed against the same SDC are +547 and +806 ps.

bmb_kvbuf passes on its third attempt. The first two, with registered grants at 25 % and
35 % utilization, stopped at clock tree synthesis when hold repair reached the flow's
buffer limit. With the flow stopped after clock tree synthesis, the clock latency at BC
was 245.7 to 403.1 ps at the nine macro clock pins and 204.1 to 286.7 ps at the
registers, and the clock reached the write-buffer flops 154.3 ps before the shared macro
they feed. Before repair, 1,170 of the 1,277 endpoints under the 20 ps hold margin were
macro pins. The worst hold path, at -149.9 ps, ran from `buffer_data_r[5]` to `wd_in[5]` of
the shared macro, whose Liberty gives a hold time of 50 ps. The sink clustering settings
of clock tree synthesis, `-balance_levels` and `-delay_buffer_derate` changed nothing.
Clock tree synthesis with `-no_insertion_delay` alone left 150 macro pins failing, and
placing the macros by script alone left 668. Both together left none, and that is the
fix of d5d93ee. `syn/bmb_kvbuf_macros.tcl` places the nine macros as one block of three
columns of three around two channels, at 45 % utilization, and the `CTS_ARGS` of
bmb_kvbuf include `-no_insertion_delay`, so the macros are sinks of the register tree.
Hold repair then inserted 288 and later 23 buffers. After routing the worst macro pin had
+30.7 ps at BC and the unit +19.4 ps. Detail routing took 1 h 28 min and up to 10.5 GB.

The port registers added for layout are these. bmb_wdma and bmb_rdma register their
readys and bmb_kvapp its inputs, which cleared setup misses of -586, -191 and -318 ps at
WC in their earlier layouts, and the 20 ps hold margin cleared wdma's hold miss of
2.8 ps at BC. bmb_csr makes the PSLVERR of a refused ABORT from bmb_cmdq's PRESENT and
FULL flags, which come from flops, and bmb_smax_exp registers its V scales one stage
before the fold, which cleared its miss of 44 ps. bmb_kvbuf missed setup by 162 ps at WC
on its shared-bank read grants, which were made in the same cycle from the read and write
valids. Its grants are now flops, and every beat into the shared macro waits a cycle in a
write buffer (Design, Slot pool). bmb_sched had four paths from one unit port to another
(the abort flags into the burst request, the cancel and the translation ready, and the
slot grant into the status valid, -279 to -394 ps before placement). It now registers the
abort flags in its burst stage and its status to cmdq, takes translations through a spare
register and works from a registered copy of the descriptor. Splitting bmb_smax and
bmb_norm registered the Q scale select, the row stream to norm, the row take into the
reciprocal and the first half of an output beat. The unit syntheses of bmb_kvbuf,
bmb_sched, bmb_smax_ctrl and bmb_norm_ctrl have no path from an input to an output.

## Known issues

- Tiles with more than 8 rows broadcast 32 query rows per slice (INT8 and residual), so
  the array sets the pace there: decode at G = 16 uses the read port about 65 % of the
  time, and the long random mix (long_random) went from 85.0 % to 68.3 %.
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
- Place and route has not passed yet for every unit on the current RTL. bmb_qload and
  bmb_norm_lanes have not completed a layout (see Place and route), so no release is
  stated.
- The parent of bmb_mac holds the 256-bit three-way select of the broadcast row, the sign
  extension of the residual row, which is only wiring, and the gate of the accumulator
  read ready. They are in no layout and are timed only in the synthesis of the whole
  block, before placement.
- The synthesis frontend reads a bit-select or part-select of a signal of a signed
  typedef as signed and sign-extends it where the language zero-extends it. The netlist
  of 44c0fb5 failed four_sequences in `make gls` from one such select in bmb_smax_row,
  which the RTL now zero-extends by hand. The rest of the RTL was searched for such
  selects, and `make netlist-sim` runs the top-level tests on a netlist from the same
  frontend, so a new select of this kind can be caught there, though not by lint.
- The logic outside the macros is 1.99 times the MAC array, about 200 um2 under the
  limit of 2.0, after the port registers added for layout.
- The abort latency of Interface is checked at the AXI ports for host aborts and for
  read and write error responses. For PAGE_RANGE and PAGE_ALIAS the event is inside the
  engine. At the ports the monitor bounds only the later descriptors of the sequence,
  from the W beat of the failing record on, so the failing descriptor's own requests are
  checked by the assertion on bmb_sched's burst stage alone. range_in_flight gives that
  assertion many requests to count: its PAGE_RANGE entry is the 71st page of a 100-page
  decode with four more steps of the sequence queued, and its PAGE_ALIAS page comes 11
  pages into a 200-token append.
- Some rules of Interface have no top-level test: an error recorded in the cycle of the
  ERR_STATUS clear and the choice among errors that come in one cycle. Overlapping output
  buffers are tested with two descriptors on each byte, because the case generator refuses a
  byte that three descriptors write with different values.
- `make gls` needs up to about 16 GB free, because Verilator keeps about 8.7 GB while
  the C++ of the flattened netlist compiles in two jobs (Verification, Gate-level checks).

## Tools

Verilator 5.052, slang, Yosys with the slang frontend, SymbiYosys with bitwuzla, Icarus
Verilog 13, and Python 3 with NumPy and ml_dtypes (both installed by `.ci/run`). `make model`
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
| `make pnr-report` | The sign-off table of the 21 layout tops in `BUILD`, failing on a unit not laid out there, any miss, missing report or unparsed line |
| `make gls` | The netlist of `make synth`, flattened by Yosys into the gates and flops of its Liberty cell functions, run through the top-level testbench on `GLS_TESTS` (default four_sequences) (not in CI) |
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
