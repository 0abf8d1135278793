# Bamburgh-ATTN

Bamburgh-ATTN is a paged-KV-cache attention engine for LLM decode and chunked prefill,
written in SystemVerilog. A host queues descriptors in a memory ring. For each one the
engine appends new K and V tokens to a paged cache of INT8, FP8 E4M3 or 4-bit values,
computes attention for up to 16 query rows per tile against every visible page, or for a
sparse descriptor against the pages whose summaries score highest and a local window, and
writes BF16 outputs, per-row log-sum-exp values and a completion record. Everything runs
on one clock with one synchronous reset. Memory is reached through one 256-bit AXI4 read
master and one AXI4 write master, and the host programs the block through APB.

The documents in `doc` describe the block: Interface (ports, registers, descriptor,
memory layouts, ordering), Numerics (every bit of the arithmetic), Design (the
microarchitecture), Verification (the testbench, the tests, the proofs and the sign-off
checks) and Design review (the reviewed failure cases and their tests).

## Status

Release 1.0 of the block holds the RTL of bmb_top and its units in `rtl`, with the file
lists, the RAM wrappers and the macro models, the register header in `include`, the
reference model, the top-level and unit testbenches, the test cases, the formal harnesses,
the protocol models and the mutant table in `dv`, the synthesis and layout configuration
in `syn`, and the documents in `doc`. It passed CI, `make synth`, `make pnr` for each of
the 21 units and sub-modules it is laid out as, `make gls` and `make gls-x`.

Since the release, main adds the FP8 E4M3 KV format, the 4-bit format with group scales
(INT4) and top-k page selection for sparse attention, the first three of the later
features. It also makes the error record take errors in the order the ports saw them, so
err_order_sweep passes, and lets the write master send a burst's W beats without waiting
for its AW, so a write slave that holds AWREADY until it sees WVALID no longer hangs the
engine. Every feature listed below is in bmb_top and runs bit-exact to the reference
model in the top-level tests, errors and abort included. The RTL of main has its
synthesis, `make sta`, `make netlist-sim`, `make gls` and `make gls-x` at commit 343aa78,
and every unit is laid out on the RTL it has in main except bmb_smax_row, whose change
since its layout is one assertion (Place and route). Known issues lists the things main
does not do or has not been shown to do. None of the known issues is a data corruption or
a hang. The measured results below each name the commit they were measured on.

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
                                 | summary keys                                     |
                                 v                                                  |
                               +-----------+  selected pages, to bmb_sched          |
                               | bmb_topk  |-------------------------------->       |
                               +-----------+                                        |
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
- FP8 E4M3 K and V, chosen per descriptor, with the same pages and scales: appended tokens
  are rounded to E4M3 against absmax / 448, and pages are decoded on their way into the
  array against each token's largest exponent (K to 10 bits, V to 8), at the same rate as
  INT8 and bit-exact to the Numerics section
- 4-bit K and V with group scales (INT4), chosen per descriptor: two elements a byte, a
  4-bit sub-scale per group of 32 elements beside each token's BF16 scale, pages and side
  entries of half and twice the INT8 size. Appended tokens get their sub-scales from the
  group maxima, and pages are decoded on their way into the array as the exact product of
  sub-scale and element, so everything after the decoder runs as for INT8, bit-exact to the
  Numerics section
- Top-k page selection for sparse attention, chosen per descriptor: each tile scores the
  INT8 summary rows of its candidate pages against its queries, keeps the top_k (1 to
  32) pages by a 16-bit key with ties to the lower page, and attends to them in rank
  order and then to a local window of the newest pages, bit-exact to the Numerics
  section. The scoring of the next tile runs ahead of the attention of the current one,
  within a descriptor and across sequences. Summary rows are written by the host or
  appended by the engine with the tokens that complete a page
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
- AXI4 write master on one ID with gap-free W bursts, whose W beats do not wait for their
  AW, so a slave may hold AWREADY until it sees WVALID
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
| Read-port use, decode, D = 128, G = 8, four 4,096-token sequences, latency 150 to 300 cycles, random pages | at least 90 % | 98.2 % at commit be00129, and 95.1 % with every read burst returned whole | `make test` (throughput_decode, throughput_decode_whole) |
| The same with FP8 pages | at least 90 % | 95.9 % at commit be00129 | `make test` (throughput_decode_fp8) |
| The same with INT4 pages | at least 90 % | 52.2 % at commit be00129, a known miss that the array's load rate bounds near 52 % (Known issues) | `make test` (throughput_decode_int4) |
| Tokens per cycle of the same case with INT4 pages, against INT8 pages in the same run | at least 95 % | 101.4 % (0.1213 tokens per cycle) at commit be00129 | `make test` (throughput_decode_int4 against throughput_decode) |
| The same case with sparse selection, top_k = 32 and L = 2, summary and page reads both counted, B latency 20 to 100 cycles | at least 90 % | A known miss (Known issues). The lowest of 6,000 runs, memory seeds 1 to 1,000 in each of the return orders `+rswitch` 0, 10, 20, 30, 50 and 100, is 84.0 % (seed 247 with `+rswitch=10`, 22,306 beats in 26,540 cycles), and 5,131 of the runs are below 90 %. The lowest by order is 85.1, 84.0, 85.0, 85.4, 86.9 and 87.8 % in that order. On the suite's seeds 42, 1, 2 and 3 it is 90.1, 89.3, 89.6 and 90.4 % with a random pick on every beat, 87.4, 89.3, 89.4 and 88.4 % with a 30 % chance of a re-pick after each beat, and 88.7, 86.7, 88.9 and 89.4 % with every burst whole, at commit be00129 | `make test` (the thirteen throughput_decode_sparse lines) |
| Cycles per decode step of that sparse case against the dense case | none | On seed 42 with a random pick on every beat, 24,769 against 136,036 window cycles for the four steps, 5.5 times fewer. Tokens per cycle 0.6311, 0.6286, 0.6308 and 0.6323 on seeds 42, 1, 2 and 3 in that order, which is 527.5, 525.5, 527.3 and 528.6 % of throughput_decode (0.1196). The other sparse lines give 512.1 to 524.8 % with a 30 % re-pick chance, 512.3 to 522.4 % with whole bursts and 494.8 % on throughput_decode_sparse_lowest. Each is checked against at least 400 %, at commit be00129 | `make test` (the thirteen sparse lines against throughput_decode) |
| Read-port use, short-context prefill (32-token causal chunks with appends) | none | 54.2 % on the suite's seed at commit be00129, which spreads by about 10 points between memory seeds | `make test` (short_prefill) |
| Read-port use, short-context decode mix (12 sequences, 1 to 3 pages, one appended token each, slow B responses) | none | 51.3 % on the suite's seed at commit be00129 | `make test` (short_decode_mix) |
| Read-port use, decode with 16 rows, D = 64 and D = 128 | none | 63.6 % and 67.8 % at commit be00129 | `make test` (decode_g16_d64, decode_g16_d128) |
| Accuracy, worst element error over 2,000 heads, INT8, FP8 and INT4 | at most 1.5 % | 0.360 % (INT8), 0.460 % (FP8) and 0.370 % (INT4) at commit 5f310b7, with the BF16 and E4M3 decode of ml_dtypes. The three test lines of `make accuracy` ran with two jobs in place of the target's default | `make accuracy` (accuracy_full, accuracy_full_fp8, accuracy_full_int4) |
| Accuracy, mean error over 2,000 heads, INT8, FP8 and INT4 | at most 0.25 % | 0.0113 % (INT8), 0.0167 % (FP8) and 0.0065 % (INT4) at commit 5f310b7 | `make accuracy` |
| Accuracy on the 200-head CI subsets, worst and mean | 1.5 % and 0.25 % | INT8 0.234 % and 0.0100 %, FP8 0.245 % and 0.0106 %, INT4 0.237 % and 0.0098 %, sparse 0.294 % and 0.0144 % | `make test` (accuracy_ci, accuracy_ci_fp8, accuracy_ci_int4, accuracy_ci_sparse) |
| Accuracy over 2,000 sparse heads (random top_k and L, every head in a tile with candidates, INT8, FP8 and INT4 pools) against float64 attention over the pages the specification selects, worst and mean | 1.5 % and 0.25 % | 0.478 % and 0.0166 % at commit fcaf2fe, run on its own with two jobs | `make accuracy` (accuracy_full_sparse) |
| Recall of the selection against the float64 top-k of float64 summary scores | none | 99.14 % (2,203 of 2,222 pages over 172 tiles) in the same run, 99.57 % on the CI subset | `make accuracy` (accuracy_full_sparse) |
| Block-table beats read by prefill chunks over 63 and 64 pages, 8 and 3 tiles | none (the walker rule of Design: each beat once) | 16 of 16, and prefill_causal 3 and prefill_chunks_d128 2, whose contexts fit one line | `make test` (prefill_long_context, prefill_causal, prefill_chunks_d128) |
| SRAM macros | at most 40 KB | 39.9 KB (40,848 bytes, KB of 1,024 bytes) in 66 macros, at commit 343aa78, the same as at the release | `make synth` |
| Logic area outside macros over MAC array area | at most 2.0 | 2.00 (1.998): 87,708 um2 of logic, 43,900 um2 of it in the array, at commit 343aa78, 92 um2 under the limit (1.995 at 1fa3b49 with sparse selection, 1.93 at bcb10ec with the INT4 format, 1.98 at the release, see Area by unit and Known issues) | `make synth`, which fails when this or the SRAM target is missed |
| Worst setup slack of the synthesized netlist at the slow corner, 2.5 ns clock | at least 0 | +811.8 ps, no failing endpoint, at commit 343aa78 (+884.5 ps at 1fa3b49) | `make synth` (`make sta`) |
| Unit and top-level tests | all pass | 323 passed (312 top-level, 11 unit), 0 failed, at commit b86267a in `.ci/run` on a clean clone with an empty HOME, 40 min | `make test` (`make coverage` in CI) |
| Mutants | every row killed, at most 2 waived | 49 of 51 killed and 2 waived as equivalent (m050 and m058, see Known issues), at commit b86267a in `.ci/run`, with m008 renumbered and m025 on the rewritten W read line of bmb_wdma. No rows are drawn over the sparse lines yet (Known issues) | `make mutants` |
| Line and branch coverage of the RTL | at least 90 % | 99.8 % of line points, 99.7 % of branch points, every cover point hit, at commit b86267a | `make coverage` |
| Formal proofs | all proved | 6 proofs pass (5 unbounded, among them the new bmb_topk proof, and the append hazard, with INT4 descriptors but without summary chunks or held attention phases in its records, bounded at depth 16), 5 cover runs reach every cover, and the same properties pass as concurrent assertions in Verilator, at commit b86267a in `.ci/run` on a clean clone with an empty HOME | `make formal` |
| Protocol models | no error | all three passed (2,185,208, 41,258 and 5,528 states) with INT8 tokens of four writes and INT4 tokens of six, PAGE_ALIAS and the no_pages marker modelled, and the fourteen rule-removal variants, three of them for INT4, failed as they must, at commit c1ab3a3, in 5 min 16 s with every run under 100 s. FP8 is modelled as INT8, whose writes it shares (Design, Protocol models) | `make model` |
| Place and route, unit by unit, no DRC, no unrouted net, no negative setup or hold slack at WC and BC | every unit | 23 of the 24 layout tops pass on the RTL of main: bmb_wdma at 0ebbc95, bmb_smax_score at cd020d8, bmb_sched, bmb_smax_ctrl and bmb_mac_ctrl at fcaf2fe, the new bmb_topk and bmb_smax_cand and the changed bmb_kvapp and bmb_bwalk at 1cd2e79, bmb_mac_acc and bmb_norm_lanes at 617a9a7, bmb_qload at 5f310b7, bmb_kvdec at bcb10ec, and the rest on earlier commits whose RTL of those units is unchanged. bmb_smax_row changed in one assertion only since its layout (Place and route) | `make pnr`, `make pnr-report` |
| Netlist from unknown state, every control output known after reset | no X | pass, 361 cycles after reset, on the netlist of commit 343aa78, whose RTL is that of main, and before it on those of 1fa3b49, bcb10ec and 24b3b0b | `make gls-x` |
| Netlist through top-level tests, bit-exact | pass | pass, four_sequences (19,336 cycles), fp8_one_page_b2b (3,661 cycles), int4_app_boundary (7,327 cycles), the sparse topk3_g1_20 (9,655 cycles) and aw_waits_w_decode (671 cycles) bit-exact and in the same cycles as on the RTL, on the netlist of commit 343aa78, whose RTL is that of main, with the cell models that Yosys makes from the Liberty functions, in 41 min (Verification, Gate-level checks). The first four passed before on the netlist of 1fa3b49 | `make gls` |
| Generic netlist of the synthesis frontend through the top-level tests, bit-exact | pass | the 18 tests of `NETLIST_TESTS`, three of them FP8, three INT4 and four sparse, pass at commit 343aa78 | `make netlist-sim` |

Verilator's line coverage counts procedural blocks and the arms of `if`, `case` and `?:`
inside them, so continuous assignments are not measured and the points cover about a
quarter of the RTL's source lines.

Code that no test can reach, such as the default arm of a case that lists every state, is
left out of coverage in the RTL itself. It is placed between `/* verilator coverage_off */`
and `/* verilator coverage_on */`, with the reason in a comment on the line above, and the
coverage report lists every such region with its reason. A marker without a reason fails
the report.

The read-port use is R-channel beats over cycles, counted from the first read of a KV page
to the last beat of a KV page read. The testbench memory returns reads out of order across
IDs and, where a row gives no other return order, takes every R beat from a ready burst
picked at random. The other orders are those of its `+rswitch` knob (Verification,
Top-level testbench). The accuracy is the error of each output element against float64 attention
over the dequantized K and V and the BF16 queries, as a share of the largest dequantized V
magnitude of the row's visible keys. The logic area, the SRAM total and the setup slack
were measured on the synthesized netlist of commit 343aa78, whose RTL is that of main, and
`make gls` and `make gls-x` ran on that netlist. `make netlist-sim` ran on the RTL of the
same commit. The slack is taken before placement, so wires add no delay. The test counts,
the coverage, the formal results and the mutants come from one `.ci/run` on a clean clone
of commit b86267a with an empty HOME, whose RTL is that of main. The read-port figures and
token rates come from `make test` at commit be00129, whose RTL is that of main, where
throughput_decode read 133,569 beats in 136,036 cycles (98.2 %).

## Area by unit

Cell area in um2 after `make synth` at commit 343aa78, whose RTL is that of main, with
flops apart from the other cells. Beside it are the logic of `make synth` at commit
1fa3b49, with sparse selection but before the planner's registered early take and the
write master's change, and the logic of the release. Macros are the SRAM macros of the
unit and do not count as logic. Each entry is rounded on its own, so a column can differ
from its total by up to 3 um2.

| Unit | Flops | Other cells | Logic | Logic at 1fa3b49 | Logic at the release | Macros |
|---|---|---|---|---|---|---|
| bmb_mac_array | 6,218 | 37,682 | 43,900 | 43,900 | 36,541 | 0 |
| bmb_smax (ctrl, score, row, exp, pquant, cand) | 3,642 | 6,331 | 9,972 | 9,955 | 9,045 | 330 |
| bmb_norm (ctrl, lanes, recip) | 2,301 | 5,867 | 8,168 | 8,145 | 8,187 | 0 |
| bmb_mac without the array and the decoder (accumulators, scores, control) | 811 | 4,107 | 4,919 | 4,934 | 4,693 | 5,317 |
| bmb_sched | 2,331 | 3,252 | 5,583 | 5,549 | 4,456 | 0 |
| bmb_qload with bmb_quant | 1,250 | 4,084 | 5,334 | 5,307 | 3,875 | 3,952 |
| bmb_kvbuf | 586 | 1,576 | 2,162 | 2,135 | 672 | 13,657 |
| bmb_cmdq with bmb_cmdq_abort | 699 | 1,240 | 1,939 | 1,926 | 1,794 | 0 |
| bmb_rdma | 506 | 566 | 1,071 | 1,071 | 1,058 | 0 |
| bmb_wdma | 355 | 552 | 907 | 896 | 896 | 1,147 |
| bmb_kvdec | 223 | 1,143 | 1,366 | 1,366 | none | 0 |
| bmb_topk | 343 | 612 | 955 | 958 | none | 0 |
| bmb_kvapp | 270 | 463 | 733 | 733 | 622 | 0 |
| bmb_bwalk | 216 | 333 | 548 | 548 | 442 | 494 |
| bmb_csr | 59 | 91 | 150 | 150 | 158 | 0 |
| Total | 19,808 | 67,900 | 87,708 | 87,574 | 72,438 | 24,897 |

The W stream of bmb_wdma, which no longer waits for its burst's AW, and the table entry
that stays taken until both AW and W have passed it added 11 um2. bmb_sched, whose
planner registers its selection valid and older mask since 1fa3b49, is 34 um2 larger.
The other units differ from 1fa3b49 by up to 27 um2 with no change to their logic, as
between earlier syntheses. In all the logic outside the macros grew by 134 um2, and the
ratio rose from 1.995 to 1.998, 92 um2 under the limit. The columns of 1fa3b49 for
bmb_kvapp and bmb_bwalk are those of bcb10ec plus the sparse additions below, because the
area report of that synthesis was not kept.

Sparse selection added about 2,300 um2 of logic, all outside the array: the selection
list, the held attention phase, the summary records and the phase steps of bmb_sched
(965), bmb_topk (958), the candidate stage and scoring control of bmb_smax (259, of which
bmb_smax_cand is 272), the table tag, logical pages and deeper lookahead of bmb_bwalk
(106), and the summary writes of bmb_kvapp (10) and descriptor bytes of bmb_cmdq (19). No
macro was added. The array came out 673 um2 smaller than at bcb10ec with no change to its
RTL, so the logic outside the macros grew by 1,606 um2 in all, and the ratio rose from
1.93 to 1.995, 226 um2 under the limit.

The FP8 format added 8,005 um2 to the array, for its 10-bit stationary operands, 9 x 10
multipliers and 22-bit QK sums, and about 3,300 um2 outside it at commit 5b2b565: the
token exponents of bmb_kvbuf (1,410), bmb_kvdec (705), the exponent adds, the V slot wait
and the wider score product of bmb_smax (556), the E4M3 encode of bmb_quant (510), and the
load timing and wider score banks in bmb_mac (117). At 24b3b0b bmb_kvbuf has 87 um2 more
(the registered byte exponents and the entry pair of the load port) and bmb_kvdec 34 less.
The logic ratio falls from 1.98 to 1.89 because the array grew. That fall is the cost of
FP8 in the array, not room for anything else. bmb_cmdq, with the error-record fix, is 112
um2 above the release here and was 176 above it at 5b2b565. The smaller differences, such
as bmb_norm's, come with no change to the unit's logic, as between earlier syntheses. The
hierarchical synthesis ungroups modules below a size limit, so `syn/area.py` lists
bmb_mac_ctrl's logic as top-level glue, and the table counts it in bmb_mac.

The INT4 format added 1,921 um2 of logic in all, and its own logic is outside the array:
the sub-scale register, group select and 32 multipliers of bmb_kvdec (671), the group
maxima, sub-scale count, reciprocal stage and INT4 rounding of bmb_quant (935), the
sub-scale writes and INT4 addresses of bmb_kvapp (102), the INT4 addresses, sub-scale
bursts and pending counts of bmb_sched (125), and the INT4 word addressing of bmb_mac_ctrl
(6, in bmb_mac's glue). The array and bmb_smax differ by 27 and 56 um2 with no change to
their RTL. The logic ratio rises from 1.89 to 1.93.

## Place and route

The block is about 570,000 cells after `make synth`, far past the 40,000 cells beyond
which the requirements let it be laid out unit by unit. `make pnr UNIT=name` lays out one
unit as its own top with its macros placed, from the one `syn/config.mk` and
`syn/constraints.sdc`. bmb_smax, bmb_norm and bmb_mac are each about 60,000 cells or more,
so they go as their sub-modules, and their parents hold only instances and wires.
bmb_mac_array goes with one of its 16 lanes (`NUM_LANES`, set by `BMB_ARRAY_LANES` in
`syn/config.mk`), because one lane is about 20,000 cells and two would not fit a layout in
the memory of one machine beside other runs. Its broadcast select and register are in
that layout, but they drive one lane, so the fanout to 16 lanes is not timed after
placement.

Ports that are the block's AXI and APB pins keep the block's delays (500 ps maximum, and
50 ps minimum on inputs and 0 ps on outputs). Ports between units get 1,250 ps maximum
each way, so a path that leaves one unit and enters the next has one period, with 30 ps
minimum on inputs and -30 ps on outputs. The SDC has no timing exceptions. Hold is
repaired with a 20 ps margin on estimated wires, and sign-off asks for no negative slack
after routing, so a routed hold slack under 20 ps passes.

Each row is the line that `make pnr` printed for the unit, with slacks in ps after
routing and the commit the unit was laid out from. The layouts ran one or two at a time
in separate build folders, so the table was put together from those
lines. `make pnr-report` prints the same table from one build folder and fails on any
unit that the folder does not hold.

| Unit | Size | Cells | Cell area um2 | Macros | Util % | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bmb_csr | whole | 1,409 | 175.2 | 0 | 47.3 | 299.1 | 29.2 | 541.0 | 28.7 | 0 | 0 | 1354c0d0d909 |
| bmb_cmdq | whole | 14,975 | 2,000.3 | 0 | 42.1 | 86.7 | 20.3 | 696.8 | 21.2 | 0 | 0 | 5036020df092 |
| bmb_kvapp | whole | 6,079 | 790.1 | 0 | 43.2 | 584.9 | 48.3 | 953.1 | 35.9 | 0 | 0 | 1cd2e795fdfd |
| bmb_wdma | whole | 9,015 | 1,068.8 | 5 | 27.0 | 432.2 | 52.5 | 877.6 | 16.8 | 0 | 0 | 0ebbc95e0252 |
| bmb_rdma | whole | 9,358 | 1,216.4 | 0 | 46.0 | 528.3 | 37.2 | 935.8 | 31.6 | 0 | 0 | 5b2b5656dd99 |
| bmb_bwalk | whole | 5,403 | 655.2 | 6 | 27.1 | 423.2 | 61.9 | 870.4 | 13.2 | 0 | 0 | 1cd2e795fdfd |
| bmb_topk | whole | 6,916 | 940.4 | 0 | 41.1 | 881.0 | 68.1 | 1069.6 | 36.1 | 0 | 0 | 1cd2e795fdfd |
| bmb_kvbuf | whole | 19,698 | 2,366.7 | 9 | 45.7 | 284.5 | 56.7 | 740.6 | 8.8 | 0 | 0 | 24b3b0b17b54 |
| bmb_sched | whole | 39,309 | 5,553.0 | 0 | 41.4 | 165.3 | 54.9 | 725.5 | 30.7 | 0 | 0 | fcaf2fe59c9c |
| bmb_qload | whole | 44,926 | 5,509.2 | 6 | 41.0 | 320.5 | 37.3 | 864.1 | 29.8 | 0 | 0 | 5f310b726e27 |
| bmb_smax_ctrl | part of bmb_smax | 15,675 | 2,122.3 | 4 | 44.2 | 444.4 | 61.8 | 863.8 | 16.9 | 0 | 0 | fcaf2fe59c9c |
| bmb_smax_cand | part of bmb_smax | 2,084 | 289.7 | 0 | 41.1 | 355.9 | 35.5 | 850.3 | 34.1 | 0 | 0 | 1cd2e795fdfd |
| bmb_smax_row | part of bmb_smax | 17,446 | 2,443.7 | 0 | 40.9 | 31.5 | 13.8 | 668.4 | 20.3 | 0 | 0 | c0983b3610f0 |
| bmb_smax_score | part of bmb_smax | 23,855 | 3,055.1 | 0 | 40.6 | 66.8 | 23.6 | 662.8 | 25.3 | 0 | 0 | cd020d846682 |
| bmb_smax_exp | part of bmb_smax | 13,139 | 2,087.7 | 0 | 42.6 | 358.8 | 20.4 | 837.8 | 24.5 | 0 | 0 | 9d82e8f86352 |
| bmb_smax_pquant | part of bmb_smax | 2,492 | 432.1 | 0 | 43.1 | 373.1 | 19.0 | 855.1 | 24.9 | 0 | 0 | ae4fb5725b7e |
| bmb_norm_ctrl | part of bmb_norm | 16,631 | 2,380.3 | 0 | 43.4 | 395.8 | 58.5 | 818.5 | 33.7 | 0 | 0 | 6f3e6efaddd7 |
| bmb_norm_lanes | part of bmb_norm | 35,327 | 4,558.5 | 0 | 40.2 | 449.0 | 46.2 | 862.0 | 29.5 | 0 | 0 | 617a9a72ced1 |
| bmb_norm_recip | part of bmb_norm | 9,989 | 1,432.5 | 0 | 40.8 | 488.5 | 22.9 | 903.6 | 26.0 | 0 | 0 | ae4fb5725b7e |
| bmb_mac_array | part of bmb_mac, 1 of 16 lanes | 24,569 | 3,102.1 | 0 | 40.7 | 606.5 | 54.3 | 940.0 | 29.6 | 0 | 0 | 21911094458c |
| bmb_mac_score | part of bmb_mac | 8,773 | 806.8 | 20 | 21.2 | 351.8 | 43.8 | 816.0 | 19.3 | 0 | 0 | 9d82e8f86352 |
| bmb_mac_acc | part of bmb_mac | 35,863 | 4,167.5 | 16 | 30.8 | 584.6 | 45.1 | 896.7 | 31.6 | 0 | 0 | 617a9a72ced1 |
| bmb_mac_ctrl | part of bmb_mac | 980 | 152.7 | 0 | 43.7 | 802.3 | 24.8 | 1046.7 | 33.0 | 0 | 0 | fcaf2fe59c9c |
| bmb_kvdec | part of bmb_mac | 10,923 | 1,351.6 | 0 | 40.7 | 287.5 | 69.5 | 749.7 | 35.8 | 0 | 0 | bcb10eca20ab |

bmb_wdma passes at 0ebbc95, the RTL of main, whose W stream no longer waits for its
burst's AW. It is 9,015 cells with +432.2 ps at WC, and its hold slack at BC is 16.8 ps,
under the 20 ps margin of the estimated wires but not negative.

Sparse selection added two layout tops, bmb_topk and bmb_smax_cand, which pass at
1cd2e79, and changed bmb_kvapp and bmb_bwalk, which pass at the same commit, whose RTL of
those four units is that of main. It also changed bmb_sched, bmb_smax_ctrl and
bmb_mac_ctrl, which pass at fcaf2fe. bmb_sched at fcaf2fe differs from main only in the
order and comment of one port of bmb_sched_pend, and is now 39,309 cells with +165.3 ps at
WC. bmb_bwalk's hold slack at BC is 13.2 ps and bmb_smax_ctrl's 16.9 ps, under the 20 ps
margin of the estimated wires but not negative. bmb_smax_score passes at cd020d8, the RTL of main, with +66.8 ps at WC, and bmb_smax_row
changed in one assertion only. bmb_mac_acc and
bmb_norm_lanes now pass on the RTL of 617a9a7, which is theirs on main. bmb_qload at
5f310b7 and bmb_kvdec at bcb10ec are on the RTL of main. Eight rows come from layouts of
the FP8 format and the error-record fix (bmb_cmdq, bmb_rdma, bmb_smax_ctrl,
bmb_smax_score, bmb_smax_exp, bmb_mac_array, bmb_mac_score and bmb_kvbuf). bmb_kvbuf
missed setup at WC by 5.2 ps at 632248c, on the path from the load port's slot input
through the D = 128 exponent compare into the register of `o_load_exp`. At 24b3b0b the
load port returns the token's two exponent entries and bmb_kvdec takes the larger, and the
layout of that commit has +284.5 ps at WC. Its hold slack at BC is 8.8 ps, which is under
the 20 ps margin of the estimated wires but not negative. The other rows are those of the
release, whose RTL is unchanged since. The misses of earlier layouts, the registers added
at unit boundaries to fix them, and the macro hold fix of bmb_kvbuf are in Verification,
Place and route.

## Known issues

- Tiles with more than 8 rows broadcast 32 query rows per slice, so the array sets the
  pace there: decode at G = 16 uses the read port 63.6 % and 67.8 % of the time, and
  long_random 68.3 % (`make test`).
- bmb_smax needs about 39 cycles per page whatever the row count, so tiles of fewer than
  about 10 rows do not gain from their smaller size.
- An error that reaches the record in the cycle of the ERR_STATUS clear is checked to the
  cycle only in the unit testbench of the error record (tb_bmb_err_record). At the ports,
  err_clear_sweep requires a read error to be recorded when its RLAST is taken in the
  access phase of the clear or later, and lets the outcome change at any one offset, so it
  does not check that an RLAST taken one cycle before the access phase is recorded too, as
  Interface (Error record and interrupts) states.
- The append-hazard proof over the sequencer, table, park queue and burst stage is
  bounded at depth 16. The reorder-buffer, slot-pool and shared-macro proofs are unbounded.
- A descriptor whose walk jobs touch more than four lines of block table (more than 64
  pages) reads a line again for each tile that needs it, as the walker rule allows.
- A block table that gives two non-consecutive logical pages of one append the same
  physical page is a host error that the engine does not look for. Such an append
  completes OK or PAGE_ALIAS depending on write timing.
- The SRAM macros hold 40,848 bytes, within the 40 KB budget with the KB of 1,024 bytes
  that the design uses throughout, and above it with a KB of 1,000 bytes.
- The logic outside the macros is 1.998 times the MAC array (`make synth` at 343aa78),
  1.995 with sparse selection at 1fa3b49, 1.93 with the INT4 format at bcb10ec and 1.98 at
  the release, so only 92 um2 of logic is left under the limit of twice the array. The
  array came out 673 um2 smaller at 1fa3b49 than at bcb10ec with no change to its RTL,
  which is more than that margin, so a later synthesis of the same RTL may land just above
  2.0, and `make synth` then fails. The next feature must recover area before it adds any.
- The one-lane layout of bmb_mac_array drives its broadcast and swap nets into one lane,
  so their fanout to 16 lanes is timed only in the synthesis of the whole block.
- The synthesis frontend reads a select of a signal of a signed typedef as signed.
  Lint cannot see this, and `make netlist-sim` is the check that catches it.
- The abort latency of PAGE_RANGE and PAGE_ALIAS for the failing descriptor's own requests
  is checked only by the assertion on bmb_sched's burst stage, because the event is inside
  the engine.
- The case generator refuses a byte that three descriptors write with different values,
  so overlapping output buffers are tested with at most two writers per byte. In
  output_overlap one 16-row buffer runs past an 8-row one into memory that no case
  reserves, which is harmless on the suite's seed but not on every seed.
- `make gls` needs up to about 16 GB free, because Verilator holds about 8.4 GB while the
  C++ of the flattened netlist compiles in two jobs (Verification, Gate-level checks).
- Two descriptors whose tiles share the walker's four lines while an attention phase is
  held over the next descriptor (the held one and the next) can evict each other's lines,
  so for such a pair the walker reads a block-table beat at most once per job that needs
  it rather than once per descriptor (Design, Block-table walker). The testbench checks
  the upper bound for them.
- The sparse accuracy set has 2,000 heads in 172 tiles, every one with candidates, so the
  recall figure is measured over 172 selections. Its summary rows are the mean K row of
  each page, which ties the selection only loosely to a page's attention mass, so the
  recall measures how closely the engine's quantized keys follow float64 ranking, not how
  good a summary is.
- An aborted summary entry whose row write went out before the abort and whose scale
  write did not withdraws 1, not 2, from its pending entry (Design, Sparse page
  selection). The counts still add up to two per entry.
- The rows of Place and route come from separate layout runs in separate build folders,
  because two large detail routes do not fit the machine's memory together, so no one
  `make pnr-report` holds all 24 tops.
- An FP8 page at D = 128 whose V slot is not READY when its scores are holds back the
  whole page in bmb_smax, not only its weight fold, because holding the exponentials of a
  page would need a store of up to 256 weights (Design, V slot wait). The read-port figure
  of the target case with FP8 pages is 95.9 % against 98.2 % with INT8 pages (Measured
  results).
- The reallocation of a slot in the cycle right after a load of its last word (the case of
  FP8-2 in Design review) is reached only in the unit testbench tb_bmb_rdma_kvbuf. The
  FP8 top-level tests reuse slots quickly but none reaches that exact cycle, and none can,
  because bmb_mac releases a slot in the cycle after its last load. At the top level a
  slot comes back two cycles after its last load at the earliest, which the FP8 tests
  reach often (Verification, Cover points).
- The read-port use of the target case with INT4 pages is 52.2 % on the suite's seed, a
  miss of the 90 % target. An INT4 page at D = 128 is 68 beats but still takes 130 array
  cycles, because the array loads one token's slice per cycle whatever the format and QK
  alone takes 64 cycles a page at G = 8, so the port can be busy at most about 52 % of the
  time. Meeting 90 % would need more MACs than the requirements allow. The same case runs
  101.4 % of the tokens per cycle of INT8 pages, above the 95 % that the format must keep
  (throughput_decode_int4).
- The read-port use of the target case with sparse selection misses the 90 % target when
  B responses take 20 to 100 cycles, down to 84.0 % on the runs measured (Measured
  results). The eight read slots are handed to the array in order, so their turnover sets
  the pace of the port. A short block-table or scale-line read that waits behind other
  bursts holds back the slots behind it, and the block-table reads of an attention phase
  go out only once its selection arrives, which costs most when the memory returns bursts
  whole. The thirteen throughput_decode_sparse lines each fail below the figure measured
  on their own seed and return order, rounded down to 0.1 %, and
  throughput_decode_sparse_lowest holds the 84.0 %. Their token rates, 494.8 to 528.6 %
  of throughput_decode, stay above the 400 % they must reach.
- Each INT4 block (the K or the V of a page) costs the array one cycle for its sub-scale
  word, so an INT4 page takes 130 cycles where an INT8 page takes 128 at D = 128, and 97
  where INT8 takes 96 at D = 64 with 16 rows (tb_bmb_mac).
- INT4 pages and INT8 or FP8 pages of one pool overlap in memory, and the engine orders
  appends and reads by page number, not by address, so it keeps no order between
  overlapping pages of different formats. Interface makes this a host rule.
- No mutant rows have been drawn over the lines that sparse selection added or changed.
  The rows whose lines moved were renumbered, with their text unchanged (and one row
  re-indented). A draw over those lines, with a killing test for each row, is the next
  step of the feature's sign-off.
- Two mutants drawn over the INT4 lines are waived as equivalent (`dv/mutants/waivers.txt`):
  m050 widens the load enable of data registers that are read only in the cycle after an
  INT4 load, and m058 changes a field of the query beat that bmb_qload never reads. No
  other waiver is left.
- The bounded append-hazard proof now includes INT4 descriptors and took 21 minutes in
  `make formal` on a loaded machine, most of the formal step's time.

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
| `make synth` | OpenROAD synthesis on ASAP7 with the hierarchy kept, then the area report, which fails the target when the SRAM or the logic area target is missed, and `make sta` (not in CI) |
| `make sta` | Setup timing of the synthesized netlist at the slow corner, failing on negative slack (not in CI) |
| `make pnr UNIT=name` | Place and route of one unit as its own top (default `bmb_top`) with the stock flow, then its sign-off timing at WC and BC and its line of the table (not in CI) |
| `make pnr-report` | The sign-off table of the 24 layout tops in `BUILD`, failing on a unit not laid out there, any miss, missing report or unparsed line |
| `make gls` | The netlist of `make synth`, flattened by Yosys into the gates and flops of its Liberty cell functions, run through the top-level testbench on `GLS_TESTS` (default four_sequences, fp8_one_page_b2b, int4_app_boundary, topk3_g1_20 and aw_waits_w_decode) (not in CI) |
| `make gls-x` | The netlist of `make synth` in Icarus from unknown state, checking that every control output is known from the first cycle after reset (not in CI) |
| `make netlist-sim` | A generic netlist of bmb_top from the synthesis frontend, run through the top-level testbench on `NETLIST_TESTS` (not in CI) |
| `make accuracy` | The full 2,000-head accuracy runs of the INT8, FP8, INT4 and sparse sets (not in CI) |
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
| `dv/coverage` | Coverage report and its exclusion check |
| `dv/gls` | Netlist flows and the X-check testbench of the gate-level checks |
| `dv/protocol` | Murphi models |
| `dv/formal` | SymbiYosys harnesses |
| `dv/mutants` | Mutant table and scripts |
| `syn` | Elaboration script, OpenROAD configuration, constraints, the macro placement of bmb_kvbuf, area report, timing checks and the layout report |
| `doc` | Interface, Numerics, Design, Verification and Design review |
| `.ci` | The CI entry, `.ci/run` |
