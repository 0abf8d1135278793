Design
======

Bamburgh-ATTN works through one attention tile at a time. A tile is up to 16 query rows
of one KV head, and it is computed against every page of that head's context that one of
its rows can see. Pages come in through one 256-bit AXI4 read port and land in a pool of
eight 2 KB slots. A 16 x 32 INT8 array forms QK and PV from the slots, the softmax sits
between the two phases, and after a tile's last page the normalizer writes its rows and
log-sum-exp values. The block runs on ``i_clk`` with one synchronous active-low reset,
so there is no clock crossing anywhere.

The engine is memory bound by design. At D = 128 a page needs 130 beats on the read
port and 128 cycles in the array, so the port sets the pace and the rest of the design
is there to keep it busy. The 4-bit format is the exception. Its pages need only 68
beats, so the array sets their pace (INT4 KV format).

Units
-----

Each unit is one module under ``rtl`` with the sub-modules named in the table. Types
and stream payloads live in ``bmb_pkg``. Every boundary between units is a valid/ready
stream, a single-cycle pulse that the receiver always takes (releases, done events,
retire), or a read port with SRAM timing, where data is valid in the cycle after the
request.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Job
     - Talks to
   * - bmb_csr
     - APB registers, interrupt, IDLE and FETCH_STOPPED status
     - cmdq, ``o_irq``
   * - bmb_cmdq
     - Fetches descriptors into a 16-entry store, hands them to sched in ring order,
       decides aborts and keeps the aborted set, retires descriptors and writes
       completion records
     - csr, rdma, sched, bwalk, norm, kvapp, wdma
   * - bmb_sched (plan, seq, pend, burst, fifo)
     - Checks and tiles descriptors, cuts appends into chunks, allocates slots in
       program order, keeps the pending-append table, issues read bursts and pushes
       the consumer commands
     - cmdq, bwalk, kvbuf, rdma, qload, mac, smax, topk, norm, kvapp, wdma
   * - bmb_bwalk
     - Block-table walker with 4 lines of 16 page numbers, for the KV and the summary
       table, and the pool range check
     - sched, rdma, cmdq
   * - bmb_rdma
     - AR arbitration, 24-ID pool, ID table, beat steering and per-entry read busy
     - cmdq, bwalk, sched, kvbuf
   * - bmb_kvbuf
     - Slot pool of eight single-port banks, the shared descriptor and scale bank, slot
       states, user counts and cancel
     - sched, rdma, mac, qload, smax, kvapp
   * - bmb_qload (quant)
     - Row quantizer shared with kvapp, two Q buffers with their row scales, and the
       residual store
     - sched, kvbuf, kvapp, mac, smax
   * - bmb_mac (mac_ctrl, kvdec, mac_array, mac_score, mac_acc)
     - Phase controller, FP8 and INT4 load decoder, 16 x 32 array, two partial-score
       banks, accumulator file
     - sched, kvbuf, qload, smax, norm
   * - bmb_smax (smax_ctrl, smax_score, smax_row, smax_exp, smax_pquant, smax_cand)
     - Score scaling, masks, running maximum, four exp lanes, P quantization,
       accumulator control and the two P buffers, and the candidate keys of summary
       pages
     - sched, mac, qload, kvbuf, norm, topk
   * - bmb_topk
     - Ranked list of up to 32 candidate pages, one selection per scoring phase
     - smax, sched
   * - bmb_norm (norm_ctrl, norm_recip, norm_lanes)
     - Reciprocal and log-sum-exp per row, eight output lanes, output and LSE bursts
     - sched, smax, mac, wdma, cmdq
   * - bmb_kvapp
     - Quantizes appended K and V rows through the shared quantizer and writes the
       rows in the descriptor's format, their scales and the INT4 sub-scales, and the
       appended summary rows with their scales
     - sched, qload, kvbuf, wdma, cmdq
   * - bmb_wdma
     - AXI4 write master with a 64-beat buffer, B responses in order, per-entry write
       busy
     - norm, kvapp, cmdq, sched

All large stores go through the RAM wrappers ``bmb_ram_sp`` and ``bmb_ram_1r1w``, which
map to ASAP7 fake macros in the synthesis build.

.. list-table::
   :header-rows: 1
   :widths: 22 12 38 28

   * - Store
     - Unit
     - Organization
     - Macros
   * - Page slots
     - kvbuf
     - 8 single-port banks of 64 x 256 bits, one slot each
     - 8 x fakeram7_64x256
   * - Descriptors and scale lines
     - kvbuf
     - Single-port 64 x 256 bits, word 2e + w for descriptor word w of queue entry
       e, words 32 + 2s and 33 + 2s for the scale line of slot s
     - 1 x fakeram7_64x256
   * - Q buffers
     - qload
     - Two single-port 64 x 256 bits
     - 2 x fakeram7_64x256
   * - Q residuals
     - qload
     - 1R1W 64 x 256 bits, words 0 to 31 for Q buffer 0 and 32 to 63 for Q buffer 1
     - 4 x fakeregfile_64x64
   * - Accumulators
     - mac
     - 1R1W 64 x 1024 bits
     - 16 x fakeregfile_64x64
   * - Partial scores
     - mac
     - Two 1R1W banks of 16 x 448 bits (16 tokens of 28 bits)
     - 20 x fakeregfile_32x46
   * - P buffers
     - smax
     - 1R1W 32 x 143 bits, word 16b + r for row r of buffer b (128 bits of P and
       15 bits of accumulator control)
     - 4 x fakeregfile_32x46
   * - Write data
     - wdma
     - 1R1W 64 x 320 bits, the 256 data bits and 32 strobes of a beat (the last 32
       bits are unused)
     - 5 x fakeregfile_64x64
   * - Block-table lines
     - bwalk
     - 1R1W 32 x 256 bits, word 2l + b for beat b of line l (words 8 to 31 unused)
     - 6 x fakeregfile_32x46

That is 40,848 bytes of macros, 39.9 KB with the KB of 1,024 bytes that the slot and
store sizes above use, against the budget of 40 KB. The block-table lines use a quarter
of their six macros, because fakeregfile_32x46 is the smallest 1R1W macro of the
platform and one beat per word lets a line fill at the read port's rate. The descriptor store and the scale lines share one macro,
because each used only part of it, and the 2 KB that frees pays for the residual store
of the query rows. The Q scales and the smax row state are flops. The FP8 and INT4
formats add no store, and neither does sparse selection. Summary pages land in ordinary
slots, and the ranked list of bmb_topk and the planner's list of selected pages are
flops. FP8 token exponents are flops, and INT4 sub-scales land in slot
words that an INT4 page leaves free.

smax writes a P row into its RAM in one piece when the row's accumulator control comes
out of the row stage, seven cycles after the row's last weights. Rows issue at most one
every four cycles, so a stage of three rows holds the weights until then.

bmb_smax is wiring only. Its command stage, row issuer, P staging, P buffers and
row stream to norm are in bmb_smax_ctrl, and the candidate keys of summary pages are
made in bmb_smax_cand, so smax can be laid out as its sub-modules.
No input of bmb_smax_ctrl reaches one of its outputs through logic. Some outputs do
pass through logic after their flops (o_kscale, for example, is an 8:1 mux of the
scale registers, and o_p_rd_data is the P buffer RAM gated to zero past the page's last
row). Two paths are registered in bmb_smax_ctrl to keep inputs off the outputs. The Q
scales of the next group are selected from qload's flops one cycle early, with the
issuer's next buffer and row, which gives the same values because a buffer's scales do
not change while it is ready. The row states go to norm through an output register with
a skid register behind it. A row is read from smax_row while the port register at
smax_row's output or the skid register is free, so norm's ready never reaches smax_row
in the same cycle. A tile's first row state reaches norm three cycles after the tile's
last control word, and the next tile still waits until the last row state is in the
output register.

bmb_norm is wiring only. Its control, row factors, accumulator landing and beat packing
are in bmb_norm_ctrl, and the two pipelines are bmb_norm_recip and bmb_norm_lanes, so each
of the three can be laid out as its own unit. No input of bmb_norm_ctrl reaches one of its
outputs through logic. A taken row state is therefore registered before it enters the
reciprocal pipeline, which puts one more cycle between a row take and its factors. The
first half of an output beat waits in its own register, and the lanes hold only while that
half and a finished beat both wait. The lane stall then comes from flops, not from the
write ready of wdma, and a beat still leaves every two cycles while wdma takes it.

bmb_mac is wiring only as well, and goes to layout as bmb_mac_ctrl, bmb_kvdec, bmb_mac_array,
bmb_mac_score and bmb_mac_acc. The select of the broadcast row (the Q row, the residual
row sign-extended to bytes, or the P row twice over) is placed in bmb_mac_array just
ahead of its broadcast register, so it is timed in the array's own layout between the
array's input ports and a flop. The accumulator read ready to norm is an output of
bmb_mac_ctrl. It is made from the row tag registers that drive the accumulator update,
and is low only in a cycle where a PV row reads its old accumulator word (a row that
clears its word does not read it). No input of bmb_mac_ctrl or bmb_mac_array reaches one
of its outputs through logic.

Program order
-------------

Everything the engine does for a descriptor is laid out by bmb_sched as one sequence of
items, and the sequence of all descriptors is the program order. bmb_sched_plan checks
the descriptor (the rules are in Interface, section Descriptor) and writes records into
a two-deep FIFO: a descriptor record, the append chunks, one record per tile with its
page range, and an end record. A sparse descriptor adds summary chunks after its append
chunks and turns each tile with candidates into a scoring record and an attention record
(Sparse page selection). It also sends bmb_bwalk one walk job for the append range and
one for each tile with pages, so translations are fetched while earlier records are
still issuing. The planner takes each descriptor from cmdq into a register, when it is
idle or in the cycle its end record goes, or earlier while the last attention phase of
the descriptor before waits for its selection (Sparse page selection, Phase order). cmdq
then reads the next descriptor from its store while the current one is planned, and none
of the planner's adders starts at cmdq's port.

bmb_sched_seq turns records into steps. A step waits until everything it needs is there
at once (a free slot, its translation, room in the segment path and in every command
FIFO it writes) and then does all of it in one cycle. Steps fire strictly in program
order, so slots are allocated and consumer commands are pushed in program order. Only
the read of a page may fall behind: a K or V segment whose page still has appends owed
to it is parked, and the reads of later steps go out past it (see Run-ahead reads).

A step takes its translation from a stage register. A spare register in front of it takes
the next translation while a step still holds the stage, so the ready that bwalk sees is
"spare empty", from a flop, and never waits on a step firing. A step fires on the slot
grant from kvbuf, and a ready made from it would run from kvbuf's port to bwalk's port
in the same period.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Step
     - Needs
     - Does
   * - Append chunk
     - Translation of each new page, a pending-append entry for each page, a slot
     - Adds 4 per token (6 for INT4) to the entries, reads the BF16 rows into the slot,
       pushes a kvapp command
   * - Q rows
     - One slot, or two at D = 128 with more than 8 rows
     - Reads the BF16 Q rows, pushes qload and norm commands, and for a tile without
       pages one smax command
   * - K (page n)
     - Translation, a slot, room in the park queue if the page has appends owed
     - Reads the page (D = 64) or its K half (D = 128), its scale line and for INT4
       its sub-scales, or parks that segment, pushes QK(n) to mac and page n to smax
   * - V (page n - 1)
     - At D = 128 a slot and room in the V slot FIFO, and room in the park queue if the
       page has appends owed
     - Pushes PV(n - 1) to mac, and at D = 128 reads or parks the V half (with its
       INT4 sub-scales) into the new slot and pushes that slot to smax
   * - End
     - Room in the norm and kvapp FIFOs
     - Pushes a desc_end command to norm and to kvapp

An append chunk takes one step for each of its pages and one for its slot, and a
D = 128 tile with more than 8 rows takes a second Q step for its second slot. A chunk
holds up to 8 tokens at D = 64 and 4 at D = 128, which is 2 KB of source rows, and it
never touches more than two pages. A malformed descriptor gets only its status
and the two desc_end commands. With nothing waiting, a K step and a V step take one cycle
each, so the sequencer can issue a page every two cycles and never sets the pace.

Run-ahead reads
---------------

A page read must wait until every append write to that page by its own descriptor or an
earlier one has its B response. When a K step fires, bmb_sched_seq looks its page up in
the pending-append table. Steps fire in program order, so a live entry at that moment
almost always belongs to the reader's own descriptor or an earlier one. The exception is
an attention phase held over the next descriptor, whose page steps fire after that
descriptor's append chunks, so the table also compares queue age (Sparse page selection,
Pending appends and queue age). A page with no live entry sends its segment to the burst
stage at once. Otherwise the segment goes into a 4-entry park queue together with a
16-bit mask of the entries that block it, and the step fires all the same: the slot is
allocated and the mac and smax commands are pushed. An entry leaves every mask in the
cycle it is seen empty, so an entry that is reused later by another descriptor never
blocks an old read. A parked segment moves to the burst stage when its mask is empty,
and the burst stage takes parked segments first. A step whose segment would park waits
only while the park queue is full. A clear segment also parks when the segment FIFO is
full, which keeps the step's slot request steady while it waits. At D = 128 the V step
reuses the mask of its K half.

So while a decode step waits a whole write round trip for its own append, the port keeps
reading pages of later descriptors, of other sequences or of the same one. Their data
waits in its slots until the consumers reach it, because every consumer still takes its
commands in program order. The parked segment's slot is allocated ahead of theirs, so
the consumers never wait on a slot whose read is held behind a later one. The appends
that a parked segment waits for were pushed to kvapp before it, and their writes depend
only on reads of earlier descriptors, so the wait always ends.

For example, descriptor A of sequence 1 appends position 16 and reads pages 0 and 1, and
descriptor B of sequence 2 reads pages 5 and 6. A's read of page 1 parks until the four B
responses of its append arrive. Meanwhile B's Q rows, pages 5 and 6 and their scale
lines are read. When A's entry empties, page 1 is read, QK(1) of A runs, and the array
then goes on to B with its pages already in the pool.

Tiling
------

A tile holds TQ = floor(16 / G) query tokens, so R = G x tokens is at most 16. The
planner looks TQ up in a small table on G rather than dividing.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 20

   * - G
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6 to 8
     - 9 to 16
   * - TQ
     - 16
     - 8
     - 5
     - 4
     - 3
     - 2
     - 1

Tiles cover the query tokens in order, and row r of a tile is token r / G and head
r mod G of that tile. For example G = 3 with q_count = 12 gives tiles of 5, 5 and 2
tokens, that is 15, 15 and 6 rows, and the second tile starts at query row 15. Each
tile reads the pages from its first visible key to its last, using the range rule in
Numerics, section Masks and page ranges. Every page in range is read once per tile, so
a prefill chunk longer than TQ tokens reads its context once per tile.

A tile whose range is empty (for example W = 10, ctx_len = 100 and q_pos = 200) still
reads and quantizes its Q rows and sends smax one no_pages command. In the same step
bmb_sched_seq pushes mac one no_pages marker, which names the tile's Q buffer and no
slot, so mac sees every tile in program order even when it has nothing to compute. This
keeps the Q buffers and the accumulator halves in step across units. smax then hands
norm empty row states, and norm writes zeros and the empty log-sum-exp without reading
the accumulators.

Page pipeline
-------------

QK is K-stationary. For each 32-dimension slice, the 16 K rows of the page are loaded
into the lanes' shadow registers, one 32-byte beat per cycle, while the previous slice
computes. The Q rows of the tile are then broadcast one per cycle from the Q buffer, and
lane t produces the partial score of the row against token t. The partials of each
slice are added into a partial-score bank.

PV is V-stationary. The load wiring spreads the 16 V beats of a block so that lane l
holds dimensions 2l and 2l + 1 of every token, which is the transpose, so pages stay
token-major in memory. P rows are broadcast twice over, the lane trees split into two
halves, and each broadcast row updates one 1024-bit accumulator word (32 dimensions) in
a read-modify-write.

Every PV block is a 16-cycle job whatever R is. A QK slice broadcasts each query row
twice, first its INT8 row and then its 4-bit residual row, sign-extended to the 9-bit
broadcast operand. The score bank adds the INT8 sums shifted left by 4 and the residual
sums as they are, which gives the combined dot of the Numerics section. For R of at most
8 the INT8 row r goes out in cycle r and its residual in cycle 8 + r, so a QK slice is
still a 16-cycle job. For R above 8 the residual row r goes out in cycle 16 + r and the
slice takes 32 cycles. The 8-cycle distance keeps the second read of a score word well
behind its first write. The compute stage always runs its 16 or 32 broadcast cycles,
and the next job's 16 loads overlap them. A page therefore takes D / 2
cycles of QK (D with more than 8 rows) and D / 2 of PV. The lane sums leave the array four register stages after
the broadcast. The score or accumulator word of a row is read one cycle before its sums
arrive, and it is written one cycle (scores) or two cycles (accumulators) after that
read.

The mac command stream runs QK of the next page before PV of the current one:

.. code-block:: text

   QK(0), QK(1), PV(0), QK(2), PV(1), ..., QK(n-1), PV(n-2), PV(n-1)

A one-page tile is QK(0), PV(0). While the array runs PV(k - 1) and QK(k + 1), smax turns
the scores of page k into P(k), so inside a tile smax gets D cycles per page. The phase
controller starts a command's first slice only when the resources below are free, and
later slices follow without a check. mac takes each command into a one-entry command
register, so its command ready comes from a flop and no path runs from the flags of
kvbuf and qload through mac into sched. The register costs one cycle when the load stage
is idle and none behind a busy load stage, where the next command waits in it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - First slice starts when
   * - Any
     - The command's slot is READY (checked when mac takes the command)
   * - QK
     - Score bank ``bank`` is not in use and Q buffer ``qbuf`` is ready
   * - PV
     - P buffer ``bank`` is full, and for the tile's first PV every accumulator half the
       tile writes is free
   * - no_pages marker
     - Q buffer ``qbuf`` is ready and not spent (taken from the command register)

Commands run in the array in the order they arrive, so the next tile's QK(0) follows the
current tile's PV(n - 1). In the command stream it comes after that PV anyway, because
every slot of a tile is allocated before the next tile's append chunks and Q rows, which
keeps slot order equal to program order. QK(0) of the next tile can still load its first
slice while PV(n - 1) computes.

A Q buffer holds the next tile only once qload has filled it again after the tile before
on that buffer. mac keeps a spent flag per buffer, which is set when the last QK of a
tile starts on it and cleared when qload's ready for it rises, and a tile's first QK
starts only on a buffer that is ready and not spent. A tile without pages has no QK, so
its no_pages marker stands in for it. mac takes the marker straight from its command
register, without the load or compute stage and without a slot check, once the marker's
buffer is ready and not spent. It then sets that buffer's flag and gives smax a
one-cycle pulse (``o_qbuf_marker_valid``).

smax hands an empty tile's buffer back only after that pulse. It counts the pulses that
no no_pages command has matched yet, and a no_pages command waits while the count is
zero. Markers and no_pages commands come in the same tile order, so a count is enough.
It never passes two, because a waiting marker keeps the fill of its own buffer until its
no_pages command hands it back. Every fill of a buffer is then consumed by exactly one
tile in mac's command order (its QKs or its marker), which makes the flag exact.

For example, take T1 and T2 with pages on buffers 0 and 1, T3 and T4 without pages on
buffers 0 and 1, and T5 with pages on buffer 0, while the write port holds norm and with
it smax's row stream. After smax hands back T1's buffer, qload fills it with T3's rows,
which clears the flag set by T1's last QK. Without the marker, T5's first QK would find
buffer 0 ready and not spent and compute its scores from T3's queries, with status OK.
With the marker, T3 spends that fill and T5 waits for its own. Without the hold in smax,
T3's buffer could go back and be filled again for T5 before mac took T3's marker, which
would then spend T5's fill and hang the engine. A marker only follows a tile's last PV
or another marker, so taking it while that PV still waits in the load stage keeps the
order.

The hold cannot close a loop. A marker waits for its tile's fill, the fill waits for
smax to hand back the tile before on that buffer, and that hand-back needs the earlier
tile's last QK or marker, which comes before this marker in mac's order. The hand-back
also waits for the row stream of the tile before it to reach norm, and qload takes its
fills one at a time in tile order, but both of these wait only on earlier tiles.

An earlier version let the next tile's first QK overtake a last PV whose P buffer was
not full yet. We took it out because it did not pay in the cases it was meant for.
Against a copy of the RTL without it, short_prefill and prefill_causal changed by +0.5
and -1.0 points of read-port use on average over seeds 1 to 20, well inside the spread of
about 10 points that memory timing alone gives one case between seeds, because it fired
at most 5 times a run. Its one real gain was 1.1 points in the long random mix
(long_random, 69.5 % against 68.4 %), and it cost 17.5 um2 of logic (18 flops) and four
assertions of its own.

Slot pool
---------

bmb_kvbuf holds eight slots, each a 64 x 256 single-port bank, so one slot is 2 KB. The
slot pool is the only landing buffer for bulk read data. Page halves, Q rows and append
source rows all arrive in slots, and none is stored twice on its way to the array or the
quantizer.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - FREE
     - No owner. The allocator grants the lowest free slot in the cycle it is asked.
   * - ALLOCATED
     - Granted with its user count and expected burst count, nothing arrived yet
   * - FILLING
     - At least one beat or burst has arrived
   * - READY
     - Bursts done equal bursts expected. Consumers may read, and each user releases
       once. The last release returns the slot to FREE.

.. list-table::
   :header-rows: 1
   :widths: 22 12 38 28

   * - Item
     - Slots
     - Users and when they release
     - Bursts
   * - Page, D = 64
     - 1
     - 2: mac after the last PV load, smax after reading the scales
     - 4 + 1 scale, INT4 2 + 1 sub-scale + 1 scale
   * - K half, D = 128
     - 1
     - 2: mac after the last QK load, smax after reading the scales
     - 4 + 1 scale, INT4 2 + 1 sub-scale + 1 scale
   * - V half, D = 128
     - 1
     - 1: mac after the last PV load
     - 4, INT4 2 + 1 sub-scale
   * - Q rows
     - 1, or 2 at D = 128 with more than 8 rows
     - 1: the quantizer, for qload, after the slot's last row
     - up to 5
   * - Append chunk
     - 1
     - 1: the quantizer, for kvapp, after the chunk's last row
     - up to 5
   * - Summary page
     - 1
     - 2: mac after the last QK load, smax after reading the K scales
     - D = 64: 2 + 1 scale, D = 128: 4 + 1 scale
   * - Summary chunk
     - 1
     - 1: the quantizer, for kvapp, after the chunk's last row
     - up to 3

Inside a slot a D = 64 page keeps K token j slice c at word 2j + c and V at words 32 to
63. A D = 128 half keeps token j slice c at word 4j + c. Q row r is at word 4r (D = 64)
or 8r (D = 128, rows 8 to 15 at 8(r - 8) in the second slot). Append token j has its K
row at word 8j and V row at 8j + 4 (D = 64), or 16j and 16j + 8 (D = 128). A summary
page keeps its 16 INT8 rows where a K page keeps its K rows (word 2t + c at D = 64, 4t + c
at D = 128), and a summary chunk keeps the BF16 row of entry j at word 4j (D = 64) or 8j
(D = 128). A page's scale line goes to words 32 + 2s (K scales) and 33 + 2s (V scales)
of the descriptor and scale macro, where s is the page slot or K slot, by a 2-beat burst
that counts toward that slot. A summary page reads only the K scales, as a 1-beat burst
into word 32 + 2s. An INT4 page uses half the data words and puts its sub-scales after
them (INT4 KV format, Slot layout).

Slots are allocated in program order only, and each consumer (mac, smax, the quantizer
for qload and for kvapp) takes its commands in program order and waits only on its own
next item. A command is pushed in the same step that allocates its slot or later, so
every command a consumer holds names slots that are already allocated. Each of those
commands depends only on earlier items (the page's own QK before its PV, the tile's Q
buffer, the previous page's P buffer), and all slots of a tile are allocated before any
item of the next tile. Therefore the work already pushed always finishes and frees its
slots without any further allocation, and a step waiting for a slot cannot deadlock the
pool. A parked read does not change this, because the appends it waits for were pushed
before it. The shared quantizer is granted per row, round-robin between qload and kvapp,
and a client asks only for a row whose slot is READY and which it can finish. qload sees
the slot flags one cycle late and offers kvapp the quantizer without waiting for kvapp's
request, so its ready comes from flops. A stale flag is harmless, because a slot's flag
falls only after its last row has been requested and no command can name the slot again
within a cycle. The last beat of a row carries the row's scale: the BF16 scale for a K or
V row with the query fields zero, and QM and QE for a query row with the BF16 field zero.
Each beat of a query row also carries the 32 residuals of its slice, 128 bits, which
qload writes into the residual store beside the INT8 beat. Query beats go from the
quantizer straight into the Q buffer, because qload takes one in every cycle. K and V
beats wait for kvapp in a three-entry FIFO, and the quantizer reads the second word of
such a beat only when an entry is free for it. A slow write path therefore holds up the
quantizer's slot reads and never its pipeline.

A slot also has a cancel port (``i_cancel_valid``, ``i_cancel_slot``,
``i_cancel_bursts``) that sets its expected bursts to the number actually issued and
marks it cancelled. The burst stage drives it when it drops the rest of a segment whose
descriptor was aborted (see Errors and abort). A cancelled slot becomes READY when the
bursts that were issued are done, or at once when none were, and its own consumers read
it and release it in order like any other slot. Its banks hold stale words, so every
read of a cancelled slot (load, quantizer and its scale words) returns zero. The array
and the quantizer then never see an old INT8 page taken as BF16, and nothing of an
aborted descriptor is written anyway. sched never frees a slot itself (DR-5).

Read path and reorder buffer
----------------------------

bmb_rdma serves three clients, cmdq (descriptors), bwalk (block-table beats) and sched
(slot segments), round-robin with one request per cycle. The client readys are
registers. Each cycle rdma picks the waiting request that goes next and raises its ready
for the following cycle, provided an ID will be free and the 2-entry AR queue will have
room then. A request is therefore taken one cycle after it appears at the earliest. When
no request is waiting, the ready goes to the last winner, so a client that keeps its
valid up is served in every cycle. A request takes the lowest free of 24 IDs, so never
more than 24 reads are outstanding. The ID table keeps, per ID, the burst length, the
destination, its index and first word, the queue entry, a running beat count and an
error flag.

R beats pass an input register and a steering register, so a beat reaches its
destination two cycles after the R handshake. The error flag is kept at the R port, from
RRESP and the flag of the beat's ID, so the read error event for cmdq leaves the input
register in the cycle after RLAST, a cycle ahead of the done event. Each beat is written at the destination's
first word plus its beat count, so IDs may return in any order and interleave their
beats. On the last beat the ID is freed and the destination's done event pulses.
``o_rready`` is high whenever the block is out of reset, because every destination is
reserved before the burst is requested.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Destination
     - Index
     - Done event
   * - DEST_SLOT
     - Slot, first word in the slot
     - Burst done for the slot
   * - DEST_SCALE
     - Slot, scale word 2s
     - Burst done for the slot
   * - DEST_DESC
     - Queue entry, word 0 or 1
     - Descriptor fetch done, with error flag
   * - DEST_WALK
     - Walker line, beat 0 or 1
     - Line fill done, with error flag

The reorder buffer is therefore split in two. The ID table places each beat, and the
per-slot expected and done burst counts in bmb_kvbuf say when a slot is complete.
Consumers take their slots in program order and wait for READY, which restores page
order without holding any data back.

bmb_sched_burst cuts each slot segment into bursts that end at every 512-byte boundary.
That bounds a burst to 16 beats and keeps it inside a 4 KB page. A page segment ends with
its 2-beat scale burst, and an INT4 segment also carries its sub-scale burst into the
slot (INT4 KV format). The segment FIFO between the sequencer and the burst stage is
two deep. ``o_rd_busy`` counts, per queue entry, the bursts accepted by rdma whose last
beat has not arrived.

Running counters
----------------

The score banks, P buffers, Q buffers and accumulator halves are picked by three
counters in bmb_sched_seq. They flip on items, not on positions inside a tile or
descriptor, and only ``i_rst_n`` clears them. Each choice travels in the commands, so no
consumer keeps its own parity.

.. list-table::
   :header-rows: 1
   :widths: 18 30 24 28

   * - Counter
     - Flips on
     - Selects
     - Carried in
   * - page_bit_r
     - Every K step (every page) and every summary step
     - Score bank and P buffer
     - mac_cmd.bank, smax_cmd.bank
   * - tile_bit_r
     - Every tile, with or without pages, at its Q step
     - Q buffer and its row scales
     - qload_cmd.qbuf, mac_cmd.qbuf, smax_cmd.qbuf
   * - half_bit_r
     - Every tile with R x D of at most 1,024, at its Q step
     - Accumulator half
     - mac_cmd.acc_half, norm_cmd.acc_half

A sparse tile with candidates has its Q step in its scoring phase, so tile_bit_r and
half_bit_r flip there, and the attention phase has no Q step of its own. It takes the Q
buffer and accumulator half that the scoring phase chose from the tile-info FIFO (Sparse
page selection), because the next tile's scoring phase may have flipped both counters in
between. A scoring phase skipped by an abort before its Q step flips neither. A summary
page takes a score bank like a K page but no P buffer, so page_bit_r flips on summary steps
as well and the banks still alternate over every QK.

The page counter is the fix for DR-2. A one-page tile on bank 0 is followed by the next
tile's first page on bank 1, although both are page 0 of their tile, so the next QK never
lands in a bank smax is still reading. The tile counter is the fix for DR-3. In decode
every descriptor is one tile, and consecutive descriptors alternate Q buffers. A buffer
keeps its own row scales, and smax hands it back to qload only after the tile's last
page, or for a tile without pages once mac has taken the tile's marker (Page pipeline),
so the next tile but one may then load it.

A tile with R x D of at most 1,024 (every D = 64 tile and every D = 128 tile of up to 8
rows) writes one half of the accumulator file, words 0 to 31 or 32 to 63. A larger tile
sets acc_full and writes the whole file. When the tile's first PV starts, mac marks the
half (or both) in use, and norm releases them after it has read the tile's last word.
Consecutive half-size tiles alternate halves, so norm reads one tile while PV of the
next writes the other half (DR-7). norm's reads take the accumulator read port in cycles
where PV does not need it. A full-size tile, or any tile after one, waits at its first
PV until norm has released every half it needs. For example a half-size tile followed
by a full-size one makes the full-size tile wait for norm to finish the half-size one
(R2-2).

Bank exclusivity
----------------

Every bank has at most one writer and one reader at a time, and the hand-over is a
state bit that both sides see. The assertions at the end of bmb_kvbuf, bmb_mac_ctrl,
bmb_mac_score, bmb_smax and bmb_qload check these rules.

.. list-table::
   :header-rows: 1
   :widths: 17 28 30 25

   * - Store
     - Written by, when
     - Read by, when
     - Handed back by
   * - Slot bank
     - rdma, while ALLOCATED or FILLING
     - mac load port or the quantizer port, while READY (a slot has one kind of
       consumer)
     - Last user release
   * - Scale bank
     - rdma, words of a slot that is filling
     - smax, the K and V words of a page whose K slot it still holds
     - Shared, see below
   * - Score bank
     - mac, from the start of QK until its last slice is written (busy, then full)
     - smax, while full
     - smax, after reading the last row
   * - P buffer
     - smax, from the page's setup until its last control word
     - mac PV, while full
     - mac, after reading the last P row of the last block
   * - Q buffer and its residual words
     - qload, from the tile's first row until its last beat
     - mac QK (rows) and smax (row scales), while ready
     - smax, at the end of the tile
   * - Accumulator half
     - mac PV, from the tile's first PV
     - norm, after the tile-done pulse
     - norm, after the tile's last word
   * - Descriptor store
     - rdma descriptor beats, into the shared descriptor and scale macro
     - cmdq through the kvbuf descriptor port, handing the descriptor to sched
     - Retirement

The scale bank is the one exception. It is one single-port macro that holds the
descriptor words (word w of queue entry e at 2e + w) and the scale lines (slot s at 32 + 2s
and 33 + 2s). rdma writes scale and descriptor beats into it, smax reads scale words and
cmdq reads descriptor words. Both read grants come from flops, because a grant made from
the valids of the same cycle is a path that enters kvbuf from rdma and leaves it for smax
or cmdq, and the port delays between units leave such a path no time.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Meaning
   * - ``scale_grant_r``
     - Drives ``o_scale_rd_grant``. It works as a ready: smax takes a read in a cycle where
       its valid and the grant are both high, and the grant may be high with no request.
       It is high in every cycle that a buffered write or a descriptor grant has not
       claimed.
   * - ``desc_grant_r``
     - Drives ``o_desc_rd_grant``. It is high only for a request, because cmdq acts on the
       grant alone. A request that was held without a grant, or the odd word that follows
       a granted even word, gets the next cycle unless smax has one of those too.
   * - ``buffer_valid_r``, ``buffer_addr_r``, ``buffer_data_r``
     - The beat that arrived in the previous cycle. It goes into the macro in this
       cycle, and both grants are low.

R-channel beats cannot be held back, so every scale and descriptor beat is taken into the
write buffer as it arrives and written in the next cycle. The grants of that cycle were
already low, because kvbuf saw the beat arrive when it set them, so each beat takes one
cycle from the readers. Only scale and descriptor beats write the macro, and both are rare
on the R channel. Each of the 16 queue entries is fetched once and not again until it
retires, so at most 32 descriptor beats can be on their way, and a page brings 2 scale
beats among at least 36 R beats (32 data beats of a D = 64 INT4 page, its sub-scale
burst and the scale burst). A reader
therefore waits a bounded time. The 24 read IDs give no such bound by themselves, because
an ID is reused as soon as its burst ends. The two readers ask for word pairs (K then V
scale, descriptor word 0 then word 1), and the odd word always follows a granted even word
in the next cycle, which lets kvbuf grant it a cycle ahead.

For example, smax asks for the K scale of slot 3 (address 38) in cycle 10 with the grant
high, so the read is taken and the data arrives in cycle 11. A descriptor beat that
arrives in cycle 10 is written in cycle 11, so the grant is low in cycle 11 and the V
scale (address 39) is read in cycle 12. A cmdq request that starts in cycle 20 is granted
in cycle 21 at the earliest, and its word 1 in cycle 22.

Reads and writes stay in order without forwarding. No read is granted while a write is in
the buffer, so every beat that arrived before a read is in the macro by then. A read and
a beat of the same word in one cycle would return the old word, and the protocol rules it
out: rdma writes a slot's scale words only before the slot is READY, smax reads them only
while it is READY, and cmdq reads a descriptor only after its fetch has completed. The
assertions at the end of bmb_kvbuf check the buffer rule, the same-word rule and the READY
rule.

A page slot is never read by both the load port and the quantizer port, because a slot
holds either page data or BF16 rows.

Block-table walker
------------------

bmb_bwalk turns each walk job (queue entry, table, first and last logical page, table
pointer, pool_pages) into one translation per page, in order. The table is the KV block
table at bt_ptr or the summary table at sum_bt_ptr, and both hold 32-bit page numbers. A
job is first taken into a register, and the lookup works from there, so the job ready
that sched sees is a flop. A new job is taken once the register is empty, which costs one
cycle per job. Its cache is 4 lines of 16 page numbers, 64 entries in all. A line is 64
bytes of a table, two beats, tagged with the queue entry, the table and the line number
(logical page / 16). A summary-table line and the KV line of the same number are
therefore two lines. The page numbers sit in a 1R1W RAM with one table beat per word, and
the tags, beat flags and fill counts are flops.

The lookup side walks the job's lines. It hits a line with the same tag or claims a
victim, and it requests only the beats that hold pages of the job and that the line
neither holds nor is already fetching. It never reads a beat before the first page or
past the last one. Beat 0 holds pages 0 to 7 of the line and beat 1 pages 8 to 15. The
two beats go as one 2-beat read unless they sit on two 4 KB pages, in which case they go
as two 1-beat reads. A line's beats become usable together once every fill into it has
finished. The emit side reads the looked-up lines from the RAM in job order, one entry per
cycle, and hands each translation to sched through a two-entry output FIFO. The lookup
side runs at most two lines ahead of the emit side for a range job, so prefetch is
bounded to two lines and never passes the job's last page. A single-page job (first page
equal to last), which an attention phase sends for each selected page, may be looked up
while any line is neither filling nor waiting to be emitted, so up to four line reads are
in flight. Random selected pages then take about 64 cycles each to translate with read
latency of 150 to 300 cycles, against about 120 with the two-line limit, and the port
needs one every 130 cycles at D = 128. Each translation carries its logical page, which
the sequencer uses for the key positions of an attention phase.

Lines stay with their queue entry until it retires, so a later job of the same
descriptor hits the lines an earlier one fetched. Walk jobs arrive in program order: the
append-range job, a summary-table job for the summaries the appends complete, then per
tile either its range job or a summary-table job for its scoring phase, and the jobs of
each attention phase, then the next descriptor. The jobs of one descriptor are
consecutive, except around an attention phase held over the next descriptor (Sparse page
selection, Phase order). We choose the victim in this order:

1. Any line that is not a good line of the job's own queue entry, which means a free
   line, a line of another entry or a line whose read failed. If every such line is
   still filling or waiting to be emitted, the lookup waits for one.
2. When all four lines belong to the job's entry, the least recently looked-up one.

A line that is filling or waiting to be emitted is never claimed. A descriptor whose
jobs touch at most four lines therefore never loses a line it has fetched, unless jobs of
another descriptor come between its own. For example,
a 48-token prefill chunk with 16-row tiles over a 1,024-token context (64 pages) sends an
append job and three tile jobs, and it reads the 8 beats of its block table once, not
once per tile. The rule that verification checks is:

   Over one descriptor that is not aborted and whose walk jobs touch at most four
   lines (a line is 16 aligned entries of the KV table or of the summary table, and
   lines of both tables count), every 32-byte table beat that holds a page of one of
   its jobs is read exactly once. A descriptor whose jobs touch more lines reads each
   such beat at least once and at most once per job that needs it. No beat outside the
   jobs' pages is ever read.

A descriptor whose last attention phase is held over the next descriptor shares the four
lines with that descriptor. The two walk in turn (the held descriptor's scoring job, the
next descriptor's append and scoring jobs, then the held attention jobs), and each may
claim lines that the other has fetched and still needs, because a line of another queue
entry is the first choice of victim. The exact count therefore holds only for
descriptors that are not paired this way. Each descriptor of such a pair is held to the
bound of a descriptor with more than four lines, every beat at least once and at most
once per job that needs it. The reference model cannot tell from the ring whether the
planner took the next descriptor early, so it gives both descriptors this bound whenever
the last tile of a descriptor has a scoring phase and the next descriptor in the ring is
well formed and of another sequence.

Descriptors of one sequence usually share a block table, and at the ports their reads
cannot be told apart. The testbench therefore checks the sum over the descriptors on one
table, exactly when every one of them completed OK within four lines and none of them is
paired with a held attention phase, and only the lower bound once one of them was
aborted, because an aborted descriptor may stop after any number of its beats. A summary
table is checked in the same way, with a sum of its own.

Each translation carries out_of_range when the page number is at or above pool_pages,
or when the line's read returned an error. Lines of a queue entry are dropped when that
entry retires. Two descriptors never share a line, even for the same sequence, so a block
table that the host has just grown is always read fresh.

Appends and hazards
-------------------

An append chunk enters the pending-append table before its kvapp command is pushed. The
table (bmb_sched_pend) has 16 entries, each a physical page, the queue entry of the
descriptor that appends to it, and a 7-bit count. A chunk adds 4 per token to the entry
that already holds its page and its own queue entry, or to a free entry, and the entry
index goes to kvapp as the write tag of that page. Two descriptors appending to one page
hold two entries. kvapp writes each token as four
bursts (K row, K scale, V row, V scale), and every B response with source SRC_KVAPP takes
one off the entry named by its tag. The scale writes are single beats with a 2-byte
strobe. A well-formed append adds at most 16 tokens of one descriptor to one page, so a
count stays at or below 64 (PEND_COUNT_MAX). The sequencer enforces this for any block
table, as described under Count limit below. An INT4 token makes six writes, so INT4
chunks add 6 per token up to a limit of 96 (INT4 KV format). A summary chunk adds 2 per
summary row, its row write and its scale write (Sparse page selection, Summary appends).

A read of a page by queue entry q is blocked by every entry with the same page whose
queue entry is q or older than q in queue order, and by no other. Entries of later
descriptors never block it, although with run-ahead reads they can be made while the
read is still parked (DR-1, R2-1). The mask of Run-ahead reads, made from the page
match, the live count and the queue age of every entry, gives exactly this rule (Sparse
page selection, Pending appends and queue age).
Lookups see the registered counts only, so an entry that empties in a cycle still blocks
for that cycle. The table keys a page by its low 29 bits at D = 64 and its low 28 bits
at D = 128 (``pend_key`` in bmb_sched_pkg), which are the page bits that reach a 40-bit
address. Two pages of one head size and one pool then share a key only when they share
memory. We keep the key a page number rather than an address, so pages with the same
number in two pools (two kv_base values), or a D = 64 page and a D = 128 page, also
meet, which only adds a wait. INT4 pages are half as large and take one more bit. The
key depends on the head size and format of the current descriptor, so the sequencer
treats a new descriptor record like a new translation and waits one cycle for a fresh
compare.

For example, descriptor A appends position 16 and reads page 1, and descriptor B of the
same sequence then appends position 17. A's chunk makes an entry (page 1, A) and A's
read parks on it. B's chunk makes a second entry (page 1, B), possibly while A's read is
still parked. A's read waits only for (page 1, A), and B's writes wait for A's read to
return (the rule below), so A reads exactly its own append and nothing hangs. With one
shared entry per page, A's read would wait for B's writes, which wait for A's read. The
issue-pipeline model shows that livelock.

kvapp gives counts back without a write in two cases, through a withdraw port
(``i_withdraw_valid``, ``i_withdraw_tag``, ``i_withdraw_count``) that takes the count
off the entry in the same way as B responses. A chunk of an aborted descriptor withdraws
4 per token that it does not write (6 for INT4), and a token whose bursts were not all
issued withdraws the rest. So an aborted append never leaves an entry behind, and later reads
of its page do not wait forever.

The write-after-read rule covers the opposite order. When a descriptor arrives, bmb_sched
notes which queued entries hold the same seq_id. Those are older, because descriptors
arrive in queue order. ``o_war_clear[q]`` is low while any of them still has a read in
flight, counted from the segment push in sched to the last beat in rdma. It is a
register, so it rises one cycle after the last such read. Once q's append step has fired,
no older entry pushes another segment, so the flag cannot fall while kvapp uses it. kvapp
requests quantizer rows and issues writes for entry q only while it is high. By the time
kvapp holds a chunk of q, every older descriptor has issued its last read, so the rule
can hold the chunk back but never starve it. Two appends to one token slot are written in
descriptor order, so the later value stays.

kvapp takes one chunk command at a time. Its request side asks the quantizer for the
chunk's rows (K then V of each token) as soon as the slot is READY and the rule above
allows, while its write side drains the previous chunk with both page addresses worked
out. A row burst is requested only once its first quantized beat is waiting, so wdma is
never held by data still in the quantizer. A desc_end command reports the descriptor's
appends done to cmdq after every earlier write has been accepted by wdma.

Quantized beats wait in a one-beat register in kvapp, which takes the next beat only once
the register is empty. That is one beat in two cycles, the rate at which the quantizer's
second pass makes them. The write-after-read, abort and slot-ready flags are also
registered on the way in, so kvapp acts on each of them a cycle late.

bmb_wdma takes one burst at a time into its 64-beat buffer. Its request and beat readys
are registers. Each cycle wdma picks the source that may start a burst in the next one
(a waiting request round-robin after the last admitted source, otherwise the one it
chose before) and raises its request ready when the buffer will have room for a 16-beat
burst and a table entry is free. A burst's beats are ready from the cycle after it is
admitted, and its first beat is also ready with the request when that request was
already waiting. For example, norm asks for its next burst in the cycle after its last
beat, and that request is taken at once, because the ready stayed with norm.

Once a burst's last beat is in the buffer, its AW and its W beats go out independently,
each stepping through the burst table on a count of its own. An entry is freed only when
both counts have passed it. Neither side waits for the other, because an AXI4 slave may
hold AWREADY until it sees WVALID, and another may hold WREADY until it has taken the AW.
The response FIFO is filled at AW, so B responses still match their bursts in order.

Count limit
~~~~~~~~~~~

A block table that maps two logical pages of one append to one physical page puts both
pages' tokens on one entry, and the count could wrap. A wrapped count either frees a read
before its append is written or never drains, and an entry that never drains stops the
queue for every sequence. So the sequencer checks every add, and a chunk that fails
aborts its descriptor with PAGE_ALIAS.

- Repeated page. The chunk steps keep the append's last page in ``phys1_r`` and its
  entry in ``tag1_r`` (the second-page step finds the chunk's first page there too). A
  step that opens a page other than the append's first compares the full 32-bit page
  number with ``phys1_r``. The check sits beside the PAGE_RANGE check of the same
  translation and acts the same way. A first-page step skips its chunk, and a
  second-page step folds it, so kvapp withdraws the chunk's count.
- Full entry. An add that would take its entry above 64, or 96 for an INT4 descriptor,
  is turned away with PAGE_ALIAS in the same way. bmb_sched_pend hands the sequencer the
  two counts it may add to, listed below. This catches logical pages that come back
  after other pages, but only while enough of their writes are outstanding. An entry
  holds the tokens of one descriptor, and distinct pages of one descriptor never share a
  key, so it never fires on a correct block table.
- Fold. A fold adds the second page's count to the first page's entry, and that add
  could pass the limit as well. We let the fold wait while the entry has no room under
  the same limit. The descriptor is being aborted by then, so the entry holds only its
  own earlier tokens, whose writes or withdraws drain it, and the whole chunk needs at
  most 32 (48 for INT4).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port of bmb_sched_pend
     - Meaning
   * - ``o_hit_count``
     - Count of the entry that holds the looked-up page for the sequencer's queue
       entry, 0 without a hit, valid while ``o_fresh`` is high
   * - ``i_tag_index``, ``o_tag_count``
     - Count of the entry a chunk already holds (``tag1_r``), for a chunk that stays on
       its page and for a fold

For example, an append at D = 64 of positions 0 to 47 with entries A, B, A fills the
entry (A, q) with 64 from its first 16 tokens. The chunk at position 32 opens page A
again and would add 32. If the entry still holds more than 32 by then, the chunk is
skipped and the descriptor completes with PAGE_ALIAS. Otherwise the chunk adds to the
entry (or takes a new one once it has drained), and positions 32 to 39 are written into
page A. The chunk at position 40 then makes the same check. If it fails, the descriptor
still completes with PAGE_ALIAS, positions 32 to 39 may already be written, and 40 to 47
are not.

Descriptor queue and retirement
-------------------------------

bmb_cmdq keeps up to 16 descriptors. Fetch runs while ENABLE is set, the ring is not
empty and an entry is free, and each fetch is a 2-beat read written beat by beat into
the descriptor store. Entries are allocated, land, are handed to sched and retire in
ring order, so five counters describe the queue. RING_HEAD follows the oldest entry that
has not landed. A fetch error discards that entry and every later one, stops
fetching and sets FETCH_STOPPED. A discarded entry can still have its fetch in flight or
already returned, so an entry counts as queued only from the cycle it lands, and it is
allocated again only after its last fetch has returned.

The head entry retires when norm and kvapp have both reported its desc_end and neither
rdma nor wdma has a transfer of that entry outstanding (DR-6). Its completion record is
then written as one full-strobe beat, when the completion ring has room. On the record's
B response the entry is freed, CPL_TAIL advances, the CPL interrupt bit is set and the
retire pulse goes to sched and bwalk. Until then the descriptor keeps its queue entry and
its walker lines, so a late beat can never land in a reused entry. A record whose write
returns an error still retires, because the host cannot replay it and holding the queue
would stop every later descriptor. Records and their ordering are described in
Interface, section Ordering.

Errors and abort
----------------

An abort is decided in one place, bmb_cmdq, and carried out by the units that issue
reads and writes. The compute units (mac, smax, qload) never see it. They run the
commands that were already pushed on whatever their slots hold, which returns every Q
buffer, score bank, P buffer and accumulator half through the normal hand-over, and
nothing they compute for an aborted descriptor is ever written.

Error events reach cmdq as pulses with the queue entry:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Source
     - Event
     - Status
   * - rdma
     - The last beat of a burst with an error response on any beat, for a slot,
       scale or walker destination
     - READ_ERROR
   * - wdma
     - A B response with an error for a norm or kvapp burst
     - WRITE_ERROR
   * - sched
     - A translation at or above pool_pages, from the KV table or the summary table
     - PAGE_RANGE
   * - sched
     - An append page that repeats the page before it, or an add past the count limit
     - PAGE_ALIAS
   * - csr
     - A host ABORT of ABORT_SEQ (a CLEAR only leaves the set)
     - ABORTED

cmdq keeps, for every queue entry, its seq_id (taken from the first descriptor beat when
it arrives), the same-sequence entries older than it, an aborted flag and its status.
Descriptor fetches can return out of order, so an entry lands only when it and every
earlier entry have both beats, and the older mask (16 bits per entry, which also gives
sched its write-after-read rule) is made at that in-order landing. An event sets the
flag and status of its entry if the flag is clear, and every entry whose older mask
holds an aborted entry is aborted with ABORTED in the next cycle. One seq_id per cycle is
compared with every entry and every set member: the seq_id of the entry that lands, or
else that of a pending insertion. ABORT_SEQ has comparators of its own. In every cycle
they match it against the entries and set members as they will stand in the next cycle,
and the results are registered. csr changes ABORT_SEQ only in an APB access, and every
access has its setup cycle before it, so in the access cycle of an ABORT_CTRL read or
write the registered matches are exact. A host ABORT then marks every landed entry of its
sequence from flops, and PRESENT and the refusal of a full set are flops too. No entry
lands in an ABORT_CTRL access cycle, which costs the landing one cycle and lets an entry
that lands later see the new set. A landing descriptor is checked against the aborted set
and against older entries whose sequence still waits to enter the set. The aborted set is
16 flop entries of a seq_id and a valid bit, with one insertion per cycle. A host ABORT
takes that insertion first, and an error event leaves a pending flag on its entry that
inserts in a later cycle. A descriptor with an insertion pending does not retire. The
record status is MALFORMED for a malformed descriptor, otherwise the first abort status
or OK, and it is frozen when the record write is issued. ``o_abort`` carries the aborted
flags of all 16 entries to sched, bwalk, kvapp and norm.

The units act on the flag of the queue entry they are working for:

- sched skips the append chunks and the tiles of an aborted descriptor that it has not
  started, and pushes no command and allocates no slot for them. An item that has
  started finishes all its steps, so that every consumer gets the commands it expects.
  A chunk whose first step fired allocates its slot with no bursts and always pushes its
  kvapp command, with the aborted bit, so kvapp withdraws what the chunk entered. A
  D = 128 tile with more than 8 rows that fired its first Q step also fires the second.
  In a tile already started, the next K step becomes the tile's last page. It allocates
  its slot (and the V slot at D = 128) with no bursts, so the slot is READY at once, and
  pushes the QK, PV and smax commands with tile_last set. The end record goes out as
  usual. Translations carry their queue entry, and sched drops every translation of an
  aborted entry without waiting for any. An out-of-range translation
  aborts its descriptor inside sched at once, so the page number is never used for an
  address, and sched raises PAGE_RANGE. A repeated append page or an add past the count
  limit aborts it in the same step with PAGE_ALIAS (see Appends and hazards). Commands to kvapp carry an aborted bit, set
  when the descriptor is already aborted as the command is pushed.
- The burst stage registers the flags and checks them before every burst, so like
  kvapp it can still show a burst in the cycle a flag rises. For an aborted descriptor it
  drops the rest of the segment and cancels the slot with the count of bursts already
  issued.
  Parked segments of an aborted descriptor leave the park queue one per cycle into the
  burst stage, which cancels each with none issued. All cancels come from the burst
  stage, one per cycle at most, and a slot is cancelled at most once.
- bwalk stops reading block-table lines for an aborted entry and emits no further
  translation of it. Lines already being filled complete. Translations of a line whose
  read failed are marked skip, so sched does not report them as PAGE_RANGE and treats
  the descriptor as aborted.
- kvapp still takes the rows of an aborted chunk from the quantizer, so the slot is
  released as usual, without waiting for the write-after-read rule, but it requests no
  further write burst. It sees the flag a cycle late, so a burst it raises in the cycle
  the flag rises still goes out. It withdraws, per tag, the count of every burst it will
  not issue, and finishes its withdraws before it reports the descriptor's desc_end.
- norm still reads the accumulators of an aborted tile and releases them, but issues no
  further output or log-sum-exp burst. It reports desc_end as usual.

Sparse descriptors add no event and no status. An error response on a summary page, on
its K-scale beat or on a summary-table beat reaches cmdq from rdma like one on any slot,
scale or walker burst, and gives READ_ERROR. One on a summary row or scale write gives
WRITE_ERROR through wdma. A summary-table entry at or above pool_pages gives PAGE_RANGE
at the summary step or summary chunk step that takes its translation, and that step then
acts as a K step or chunk step with a bad page does. A summary chunk step also makes the
checks of Count limit, so a summary page whose entry repeats that of the summary page
before it gives PAGE_ALIAS. The planner never sees an abort, so it still takes one
selection per scoring phase and writes every attention record, and the sequencer and
smax turn them into the markers of Sparse page selection, Markers and aborts. An abort
that comes while an attention phase is held reaches that phase through its resume
record, which loads the abort flag of its queue entry again. kvapp withdraws 2 for every
summary row it does not write, and 1 when the abort falls between a row's write and its
scale write (Sparse page selection, Summary appends).

sched sends its PAGE_RANGE, PAGE_ALIAS and MALFORMED pulses from a register, a cycle
after the step that found them, so cmdq sees a page fault a cycle later than sched
itself. The table gives, in cycles counted from the event as in Interface, Abort
latency, the first cycle of the abort flags and the last cycle in which a new burst of an
aborted descriptor can still be requested from rdma or wdma. Each entry gives the
descriptor that the event names first and the later ones of its sequence second. norm is
the last unit in every case, because it makes its request a cycle before it shows it.
The interface allows a few cycles more, which leaves room for another register on the
way.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Event (cycle 0)
     - Flags up from
     - Last new request
   * - Host ABORT
     - 1
     - 2
   * - Error response on a read, at RLAST
     - 2 and 3
     - 3 and 4
   * - Error response on a write, at the B response
     - 2 and 3
     - 3 and 4
   * - PAGE_RANGE or PAGE_ALIAS, at the step that finds it
     - 2 and 3
     - 3 and 4

Read errors, write errors and page faults all reach cmdq one cycle after their event.
rdma registers the read error event with RLAST, from the error flag it keeps at the R
port, and wdma registers the B response. So the error record sees the errors in the
order the ports took them, and errors taken in one cycle arrive together and are
resolved by ring order and the status order. For example, a read error whose RLAST is
taken in cycle 100 and a write error of an earlier descriptor whose B is taken in cycle
101 reach cmdq in cycles 101 and 102, and READ_ERROR is recorded. A fetch error reaches
cmdq with the fetch done, two cycles after its RLAST, and a completion-record error one
cycle after its B. In one cycle the record therefore takes a fetch error first, then a
completion-record error, whose descriptor is the head, then the queued entries.

An error event comes while its entry is still busy. rdma counts a burst until the cycle
after its RLAST and wdma until the cycle after its B, so in the cycle of the event the
busy flag is still up. From the next cycle the hold on the record (``o_issue_hold``,
which takes the event in its own cycle and then the pending set insertion) keeps the
entry from retiring, so no record is issued with a status that misses its own error.

Reads and writes issued before the flag rose complete normally. The entry retires only
when norm and kvapp have reported desc_end and four per-entry busy flags are clear:
segments still in sched (``o_rd_pending``), bursts in rdma, block-table reads of bwalk
requested or in flight (``o_walk_busy``), and writes in wdma (DR-6). sched's count is
also what keeps the write-after-read rule honest for parked segments, and a cancelled or
dropped segment takes itself off it. A late beat therefore always lands in a slot that its
own consumer still owns, and the slot is released in order (DR-5).

A fetch error or a completion-record error stops the ring as Interface, section Ring
errors, describes. cmdq also keeps ERR_STATUS and ERR_INDEX and raises SEQ_ABORT with
each record whose status is an abort status. bmb_csr holds the registers and passes ABORT
and CLEAR writes to cmdq. csr gives the PSLVERR of a refused ABORT in the same access,
from cmdq's PRESENT and FULL, which come from flops set up in the setup cycle.

FP8 KV format
-------------

A descriptor with KV_FORMAT 1 appends and reads its pages as FP8 E4M3 bytes. The pages,
block tables and scale lines are laid out as for INT8, and the format travels as one bit
in every kvapp, mac and smax command of the descriptor. The array still multiplies
integers. Each FP8 byte is turned into an integer against the largest exponent of its
token (Numerics, FP8 decode) on its way from the slot to the array, and the token's
scale exponent takes the difference. So FP8 costs no read bandwidth and no array cycles,
and no data is stored twice.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - FP8 work
   * - bmb_sched
     - KV_FORMAT check, the fp8 bit in every command, and at D = 128 the V slot of
       each page to smax
   * - bmb_quant
     - E4M3 encode of appended K and V rows with their a / 448 scale
   * - bmb_kvbuf
     - Token exponents, gathered as beats land and returned with load beats and to
       smax
   * - bmb_kvdec
     - FP8 K to 10-bit and V to 8-bit signed integers, INT8 passed through
   * - bmb_mac_array
     - 10-bit stationary operand, 9 x 10 multipliers, 22-bit QK lane sums
   * - bmb_mac_score
     - 28-bit partial scores in the same 20 macros
   * - bmb_smax
     - Et - 15 added to each K scale exponent and Et - 13 to each V scale exponent

Token exponents
~~~~~~~~~~~~~~~

Each slot keeps 32 token exponents of 4 bits in flops, 1,024 flops for the pool. Entry i
covers slot words 2i and 2i + 1. The entries of a slot are cleared in the cycle it is
allocated, and every beat written into the slot raises entry word / 2 to the largest
effective exponent of its 32 bytes (the exponent field, or 1 for a zero, subnormal or NaN
byte). The byte exponents are registered in the cycle the beat is written, and their
maximum is taken and merged in the next, because the maximum tree did not fit the half
period that a unit port leaves. rdma reports a burst's done in the same cycle as its last beat, so kvbuf
registers the done as well and counts it in the cycle of the last merge. The entries are
therefore complete when the slot turns READY, which is a cycle later than it would be
without the merge, for pages of every format. Beats of INT8 and INT4 pages, Q rows and
append rows are merged as well and never read.

Both read ports take the entries in the request cycle and return them from a register
in the next cycle. A slot can be allocated again, and its entries cleared, in the cycle
after its last release, and a read made in the release cycle still returns the old
entries (FP8-2).

.. list-table::
   :header-rows: 1
   :widths: 24 34 42

   * - Port
     - Request
     - Returned in the next cycle
   * - Load (``o_load_exp``, with ``o_load_data``)
     - ``i_load_valid``, ``i_load_slot``, ``i_load_word``, ``i_load_d128``
     - A pair of entries. D = 64: entry word / 2 twice. D = 128: entries 2 (word / 4)
       and 2 (word / 4) + 1, the token's four words, of which the decoder takes the
       larger
   * - Exponent (``o_exp_rd_data``, token j at [j])
     - ``i_exp_rd_valid``, ``i_exp_rd_slot``, ``i_exp_rd_d128``, ``i_exp_rd_v``
     - D = 64: entries 0 to 15 (v = 0, K tokens) or 16 to 31 (v = 1, V tokens).
       D = 128: token j is the larger of entries 2j and 2j + 1, and v is ignored

For example, if words 6 and 7 of a D = 64 page (K token 3) have largest exponent fields
9 and 12, entry 3 holds 12. A load of either word returns 12 twice, and an exponent read
with v = 0 returns 12 for token 3.

The load port leaves the D = 128 compare to the decoder because the path from
``i_load_slot`` through the slot and pair select into the register has no room for it
within the 1,250 ps that a unit port leaves. The exponent port keeps its compare, since
its path met timing in the earlier layouts of the unit.

A slot that sched allocates with no bursts for an aborted tile turns READY at once with
its entries still 0 and stale words in its bank. Nothing computed from it is written, and
the decoder's check that a byte's exponent is within its token's leaves such slots out,
as it does cancelled slots, which read as zero bytes.

Load decoder
~~~~~~~~~~~~

Loads go through bmb_kvdec between the slot and the array. mac_ctrl tells the decoder
whether a beat belongs to an FP8 page and whether it is K or V, and kvbuf sends the
token's entry pair with the beat. The decoder takes the larger of the two as Et. Each FP8 byte becomes the signed integer of Numerics,
FP8 decode, of at most 480 for K and 120 for V, and a NaN byte becomes 0. INT8 bytes pass
through sign-extended, so an INT8 page loads exactly what it loaded before. For example,
the K byte 0x3B (e = 7, M = 11) in a token with Et = 13 has sh = -1 and decodes to
rshr(11, 1) = 6.

The decoder has one register stage. We align and shift each byte as the beat arrives and
hold it at twice its value, so the rounding and the negation of a negative byte share one
increment after the register. The array load therefore comes two cycles after the slot
read. To keep jobs back to back, mac_ctrl reads each broadcast row one cycle after its
compute cycle and swaps the stationary register in cycle 2 of a job. A job's last beat
still lands in the shadow register the cycle before the swap, and the next job's first
beat in the cycle of the swap. Throughput does not change, and a job that starts on an
idle load stage finishes one cycle later.

The stationary registers hold 10-bit signed values, and each multiplier takes the 9-bit
broadcast times a 10-bit operand. A QK product of an FP8 page is at most 128 x 480, and a
lane's QK sum over a slice stays below 2^21, so the lane sum is 22 bits. Decoded V stays
within 8 bits, so the PV halves keep their 20 bits. The score banks hold 28-bit dots, 448
bits a row, which still fit the ten 46-bit tiles of each bank, so no macro is added and
no score is rounded (FP8-3).

Scale exponents in smax
~~~~~~~~~~~~~~~~~~~~~~~

bmb_smax_ctrl keeps Et for the 16 tokens of each score bank, for K and for V, and passes
Et - 15 and Et - 13 to bmb_smax_score and bmb_smax_exp as 5-bit signed adds beside the
scale words. The score lanes add the K value to the scale exponent at their port, and the
exp lanes add the V value when they form the fold exponent. An INT8 page stores 15 and
13, so its adds are 0. The K exponents are read through kvbuf's exponent port in the
cycle of the K scale read. At D = 64 the V exponents come from the same slot with v = 1
in the cycle of the V scale read. Both reads come before smax releases the K slot, and
INT8 pages do not use the port.

The 28-bit dot makes ``|dot| x QM x KM`` two bits wider. To keep the multiply stage as it
was, we multiply the low 25 bits of ``|dot|`` as before, multiply the top two bits beside
them, and add the two products in a stage of their own, so the score lanes take six
cycles.

V slot wait
~~~~~~~~~~~

At D = 128 the V exponents are in the page's V slot, which sched allocates in the V step
after the next page's K step, so it may still be filling when the page's scores are
ready (FP8-1). The V step pushes the slot it allocates into a four-entry FIFO in
bmb_sched, and smax pops one entry for every page command with d128 set and no_pages
clear, whatever its format. The last V step of a tile closed by an abort allocates
its slot with no bursts and pushes it like any other, so no page is skipped. Each D = 128
page puts a request into a four-entry queue in smax when it starts, and smax's V stage
pops the stream in that order. An INT8 or INT4 page only drops its entry. For an FP8 page the V
stage waits for ``i_slot_ready`` of the popped slot, registered for a cycle, and then
reads the V exponents in the next cycle the command stage leaves the port free. The
page's first row does not issue until that read is in.

smax holds back the whole page, not only its weight fold. The fold takes each row's
weights as they leave the exp lanes, so letting the exponentials run ahead would need a
store of up to R x 16 weights. When the V read is the late one, such a page's P rows come
about one page time of smax (some 40 cycles) after the slot turns READY. In the steady
state the read port runs pages ahead of the array, so the V slot is READY long before
smax wants it, and the read-port figure of the target case with FP8 pages is in the
README.

The wait cannot deadlock. It begins after the page's K slot is released. smax's command
stage goes on with the next command, reads its scales, releases its K slot and holds only
at the hand-over to the row issuer. The V slot of page n is allocated by the V step after
the K step of page n + 1, and that step needs a free slot and room in smax's command FIFO
and the V slot FIFO. While it waits for a slot, only K(n) and K(n + 1) are held by work
that waits on smax. mac can still run QK(n + 1), and PV(n - 1) frees V(n - 1), because
smax already had page n - 1's V slot. Q slots and append slots do not depend on smax.
READY of the V slot depends only on its own bursts, and mac releases it after the last PV
load of page n, which needs P(n), so smax always reads the exponents before the release.
Every entry of the V slot FIFO comes from a V step that has fired, so smax can finish that
page without a further step, and the entry it needs is always the oldest. smax pops an
entry before it sends that page's P rows, so each entry still holds its V slot, and each
entry behind the oldest also holds a K slot that smax has not started on. Five entries
would need nine slots, so a depth of four never holds back a V step that the pool would
allow.

E4M3 encode
~~~~~~~~~~~

An append of an FP8 descriptor sets fp8 in its quantizer requests, and its K and V rows
take the same two passes and the same 8 x 21 multiplier as INT8 rows. Stage 3 selects
FP8_RECIP in place of QUANT_RECIP. Like QUANT_RECIP it is cut to a multiple of 8, and
``gen_tables.py`` checks with exact arithmetic that the cut changes no byte for any
mantissa at any exponent gap, and that no element reaches the saturation at 448, so the
RTL leaves the clamp out and an assertion watches for it. For an FP8 row stage 4 keeps
the product unshifted and folds the bits below the kept ones into a sticky bit. The E4M3
rounding shares stage 5 with the INT8 rounding. It finds the leading one, which is always
at bit 10, 11 or 12 of the kept bits, uses the exponent gap to decide between a normal
and a subnormal result, adds the round-to-nearest-even increment, moves a carry into the
next binade and forms the byte, all in one cycle. For example, an element with
x x 448 / a of 15.9 rounds to 16 and is written as 0x60. An FP8 beat therefore reaches the
FIFO toward kvapp in the same cycle an INT8 beat would. Elements 20 or more binades below
the absmax enter the multiplier as zero. The row scale comes from FP8_SCALE_FRAC and
FP8_SCALE_STEP with the exponent field EA - 9 + step. Query rows are never FP8.

INT4 KV format
--------------

A descriptor with KV_FORMAT 2 appends and reads its pages as 4-bit elements with a 4-bit
sub-scale for every group of 32 elements (Interface, INT4 pages). A group is exactly one
slice of the array, so the decoder can turn a loaded slice into g x q, an integer of
-120 to 105, with the one sub-scale of that slice. An INT4 page decoded this way is an
INT8 page with the same token scales, and the array, the score banks, smax and norm run
on it unchanged. The format travels as the int4 bit in every kvapp, mac and quantizer
command of the descriptor, with fp8 clear. smax gets no new bit, because an INT4 page
adds 0 to its scale exponents as an INT8 page does.

A page takes the same slots and the same steps as an INT8 page of its head size, but
only half of each slot's data words, and its sub-scale blocks are read into the words
after the data by ordinary slot bursts. No macro is added and bmb_mac_array does not
change.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - INT4 work
   * - bmb_sched
     - KV_FORMAT 2 and its 128-byte scale_base check, the int4 bit in the mac and kvapp
       commands, INT4 page addresses and the sub-scale bursts, 6 pending writes per
       token with a limit of 96, and the longer page key
   * - bmb_quant
     - INT4 encode of appended K and V rows: group maxima, sub-scales, 4-bit rounding
       and the A / 105 token scale
   * - bmb_kvapp
     - Packed rows of D / 2 bytes and six writes per token, with the sub-scale bytes
       under their strobes
   * - bmb_mac_ctrl
     - Load addresses of half-word slices, and one sub-scale word read before the
       first load of a page's K rows and of its V rows
   * - bmb_kvdec
     - 256-bit sub-scale register, nibble select and g x q for 32 elements, INT8 and
       FP8 passed through
   * - bmb_smax
     - Nothing. The page adds 0 to its scale exponents and does not wait for its V slot

Slot layout
~~~~~~~~~~~

An INT4 row is D / 2 bytes, so one 32-byte word holds one D = 64 row or half a D = 128
row, and the data of a page or page half fills words 0 to 31 of its slot. The sub-scale
blocks follow at words 32 and 33 (D = 64) or 32 (D = 128). Words 34 to 63, or 33 to 63,
are not written and not read.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Slot
     - Words
     - Contents
   * - Page, D = 64
     - 0 to 15
     - K row of token j at word j, slice 0 in bytes 0 to 15, slice 1 in bytes 16 to 31
   * -
     - 16 to 31
     - V row of token j at word 16 + j, slices as for K
   * -
     - 32, 33
     - K sub-scale block, V sub-scale block
   * - K or V half, D = 128
     - 0 to 31
     - Row of token j at words 2j (slices 0 and 1 in the low and high 16 bytes) and
       2j + 1 (slices 2 and 3)
   * -
     - 32
     - The K sub-scale block in the K slot, the V block in the V slot

Slice c of token j is therefore in word j (K) or 16 + j (V) at D = 64 and in word
2j + c / 2 at D = 128, in the low half when c is even. Its sub-scale is nibble
j x D / 32 + c of the block word, bits 4n + 3 to 4n for nibble n. For example, at
D = 128 slice 3 of token 6 is the high half of word 13 of its slot, and its sub-scale is
nibble 27, bits 111 to 108 of word 32.

Page reads
~~~~~~~~~~

bmb_sched_plan carries the format in the descriptor record, and bmb_sched_seq sets int4
in every mac and kvapp command of the descriptor, desc_end commands included. The planner
also finds KV_FORMAT 3 and an INT4 scale_base with bit 6 set malformed.

The sequencer forms a page's beat address as kv_base / 32 plus the page number shifted
left by 5 (INT4 at D = 64), 6 (INT8 or FP8 at D = 64, INT4 at D = 128) or 7 (INT8 or FP8
at D = 128). The shift is a mux on the staged translation ahead of the adder that was
there before. At D = 128 the V step reads from the K address plus 32 beats for INT4 and
64 for the other formats. The side entry of page P is two scale lines, and its token
scales are the first of them, line scale_base / 64 + 2P. That line number is always even,
so the sub-scale beat addresses (beat 2 of the entry for the K block, beat 3 for the V
block) are wired from the line address without an adder.

An INT4 segment carries 32 data beats, which go out as two 16-beat bursts. bmb_sched_burst
then sends the sub-scale burst and, if the segment has one, the 2-beat token-scale burst.

.. list-table::
   :header-rows: 1
   :widths: 18 38 14 30

   * - Step
     - Read
     - Beats
     - Lands in
   * - Page, D = 64
     - Page bytes 0 to 511 (K rows)
     - 16
     - Slot words 0 to 15
   * -
     - Page bytes 512 to 1,023 (V rows)
     - 16
     - Slot words 16 to 31
   * -
     - scale_base + 128 P + 64, both sub-scale blocks
     - 2
     - Slot words 32 and 33
   * -
     - scale_base + 128 P, token scales
     - 2
     - Scale line of the slot
   * - K half, D = 128
     - Page bytes 0 to 1,023 (K rows), two bursts
     - 32
     - K slot words 0 to 31
   * -
     - scale_base + 128 P + 64, K sub-scale block
     - 1
     - K slot word 32
   * -
     - scale_base + 128 P, token scales
     - 2
     - Scale line of the K slot
   * - V half, D = 128
     - Page bytes 1,024 to 2,047 (V rows), two bursts
     - 32
     - V slot words 0 to 31
   * -
     - scale_base + 128 P + 96, V sub-scale block
     - 1
     - V slot word 32

A D = 64 page slot therefore expects 4 bursts (2 data, 1 sub-scale, 1 scale), a D = 128
K slot 4 and a V slot 3, against 5, 5 and 4 for INT8. An INT4 page at D = 128 is 35 + 33
= 68 beats on the read port, against 130 for INT8. The sub-scale burst is a plain slot
burst, so it is counted in the slot's expected bursts, READY covers it, an error response
on it makes the page a READ_ERROR, and a cancel counts it like any other burst issued.
The side entry is 128-byte aligned, so no burst crosses a 4 KB boundary. A parked segment
keeps its address in 1 KB units with a flag for a 32-beat segment, and it keeps its
sub-scale flags, so a parked INT4 segment leaves the park queue with exactly the bursts
it would have had without the wait.

Load and decode
~~~~~~~~~~~~~~~

A mac command with int4 set loads its slices in the INT8 order, slice by slice with
tokens 0 to 15 inside a slice, but a word now holds two slices. mac_ctrl keeps its token
and slice counters and addresses the word and half that hold each slice (Slot layout),
and bmb_kvdec multiplies the slice's nibbles by their sub-scale. INT8 and FP8 commands
keep their addresses (32 v + 2j + c at D = 64, 4j + c at D = 128). The group of an INT4
load, n = j D / 32 + c, is the INT8 word address of the token and slice without the V
bit, and it selects nibble n of the sub-scale word. We call the K or the V of one page a
block here. Its sub-scale word is read once, before the block's first load, into a
256-bit register in kvdec.

The load stage of mac_ctrl has one extra state for INT4. When it takes an INT4 command,
it spends its first cycle reading the block's sub-scale word (word 32, or 33 for the V
block at D = 64) through the ordinary load port, and starts slice 0 after it. That read
loads nothing into the array. A cycle later, with the word, mac_ctrl raises
``o_dec_subscale_load`` and kvdec writes the word into its register. The load stage
finishes every slice of a command before it takes the next, so the register is written
only between blocks. The last load of the block before is requested at least one cycle
before the sub-scale read, so its beat has already passed the multipliers into the
decoder's output register when the register is written. Slot release does not change,
because mac_ctrl releases a slot a cycle after its last data load, which always comes
after the block's sub-scale read.

The read costs one load cycle per block. It stalls the array only where the loads of a
job keep exact pace with its compute, which is every block of a tile with up to 8 rows
and the K block of a larger tile. Above 8 rows a QK job takes 32 cycles, so the V
block's read hides behind it. INT8 and FP8 commands never enter the extra state, so their
timing does not change. With every input ready this gives:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Case
     - INT8, cycles per page
     - INT4, cycles per page
     - INT4 rate against INT8
   * - D = 64, R = 8
     - 64
     - 66
     - 97.0 %
   * - D = 64, R = 16
     - 96
     - 97
     - 99.0 %
   * - D = 128, R = 8
     - 128
     - 130
     - 98.5 %
   * - D = 128, R = 16
     - 192
     - 193
     - 99.5 %

Decoder
~~~~~~~

mac_ctrl sends the decoder its flags with the slot data, a cycle after the read as
before, and adds int4, the half and the sub-scale load. The group index goes out a cycle
earlier, with the read itself, so kvdec can pick and register g while the slot macro is
still reading. The path from ``i_data`` to the decoder register is then only the half
select, a 4 x 4 multiply and the format select, as short as the INT8 path and shorter
than the FP8 shift. The first load of a block is requested in the cycle its sub-scale
word arrives, so in that cycle g is taken from ``i_data`` and after it from the register.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Register
     - Bits
     - Contents
   * - ``subscale_r``
     - 256
     - The block's sub-scale word, written on ``i_subscale_load``. Data only, no reset.
       At D = 64 its upper 16 bytes come from memory and are never selected
   * - ``group_subscale_r``
     - 4
     - g of the load whose beat arrives next. Data only, no reset
   * - ``doubled_r``
     - 11 per element
     - Twice the decoded element, as for INT8 and FP8

Each of the 32 elements takes its nibble q from the selected half (element 2i in the low
nibble of byte i) and forms g x q in a signed 4 x 4 multiply with g unsigned. The product
is within -105 to 105 for elements the engine writes and reaches -120 for a host-written
q = -8 with g = 15. It is held doubled like an INT8 byte, so the increment and halving
after the register return exactly g x q. A group with g = 0 loads zeros whatever its
nibbles.

For example, take token 5, slice 3 of a D = 128 K page. mac_ctrl reads word 11
(2 x 5 + 1) of the K slot, half 1, and sends group 23 (5 x 4 + 3). If byte 11 of the
sub-scale word is 0xA7, g is 10, the high nibble because 23 is odd. If byte 16 of word 11
is 0x9F, elements 0 and 1 of the slice are q = -1 and q = -7 and load as -10 and -70.

kvdec checks every INT4 element against g x q recomputed from the registered beat and
the sub-scale register, and against its range of -120 to 105. A block state, reset and
kept for the checks only, lets it assert that the register is written only outside a
block (from the sub-scale word to the load of the block's last group, 31 at D = 64 and
63 at D = 128), that every INT4 load follows its block's sub-scale word, and that no INT8
or FP8 load falls inside an INT4 block. mac_ctrl asserts that each INT4 block starts with
exactly one sub-scale read of word 32 or 33 and that its data loads stay below word 32.
The cover point ``int4_subscale_reload`` of kvdec marks the tightest reload, a sub-scale
word written while the last beat of the block before is still in the output register.

INT4 encode
~~~~~~~~~~~

An INT4 append row takes the same two passes through the quantizer as an INT8 row, one
word of 16 BF16 values a cycle, and reads its slot as often. The first pass finds the row
absmax as before and also the maximum of each group of 32 elements. A group is two
consecutive words, so its maximum is a tap of the absmax tree. Stage 3 keeps the tree's
result for the even word, compares it with the odd word's result and writes the larger
into one of four 15-bit group registers (two used at D = 64). That adds one compare to a
path that already has one, and nothing to the tree.

In the second pass every word needs the reciprocal of its own group, which depends on the
row absmax and is known only once the first word of the second pass reaches stage 3. An
INT4 word therefore takes one stage more than an INT8 word.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - INT4 work
   * - 3
     - Mantissa, exponent gap and sign of each element, as for INT8. The sub-scale g of
       the word's group from its group register and the row absmax, and R4[fa] from the
       absmax fraction
   * - 3b
     - The group reciprocal RG = rshr(R4[fa] x G[g], 20), one 21 x 21 multiply. The
       word's 16 mantissas, 4-bit gaps and signs wait in a 208-bit register
   * - 4
     - The shared 8 x 21 multiply of each element by RG and the gap shift. The bits that
       the shift drops and the 16 bits below the kept ones form one sticky bit
   * - 5
     - Round to nearest even at bit 5 of the kept value, clamp to 7 and apply the sign.
       Four words make one beat of 64 nibbles

The sub-scale is counted without a divide (Numerics, INT4 encode). Stage 3 forms
T = (15 Mj - 1) >> (EA - ej), which is 0 for a gap of 16 or more, and compares it with
the 14 multiples k x MA, shift-and-add constants of the registered absmax. g is the number
of multiples not above T, plus one unless the group is all zero. The group register and
the multiples come from flops, and the longest path is a subtract, a shift, a 12-bit
compare and a 14-bit count.

The extra stage costs no throughput. Stage 4 takes words from stage 3b or from stage 3,
never from both in one cycle (``a_stage4_one_source``), because a word of the next row
reaches stage 4 only after that row's first pass. For the same reason the row registers
(absmax, group maxima and row information) stay valid for the extra cycle. The next
row's first pass, at least four words long, lies between the last word of one second
pass and the first of the next. Rows of every format can follow each other back to back,
and INT8, FP8 and query rows keep their latency.

An INT4 beat is four words, so the quantizer takes an output FIFO credit on every fourth
word of the second pass instead of every second. The first three words of a beat wait in
the INT8 even-word register and one 64-bit register. The sub-scales of a row are taken
from the first word of each group and leave with the row's last beat in the 16-bit
``subscale`` field of ``quant_beat_t``, group c in bits 4c + 3 to 4c, and the FIFO keeps
them with the beat. The row scale comes from INT4_SCALE_FRAC and INT4_SCALE_STEP with the
INT8 exponent bias. ``gen_tables.py`` writes INT4_RECIP (128 entries of 21 bits),
INT4_GROUP_RECIP (16 entries of 21 bits, entry 0 for an all-zero group) and the two
scale tables into the table package. An all-zero group has every mantissa zero, so its
elements come out zero whatever RG is, and an all-zero row also gets a zero scale
(INT4-4). Query rows never take the INT4 path.

Append writes
~~~~~~~~~~~~~

bmb_kvapp writes an INT4 token as six bursts at the addresses of Interface, INT4 pages,
three per row in the order row, token scale, sub-scales, K row first. All six carry the
write tag of the token's page. A dropped burst withdraws itself and the bursts of its row
still to come, 3, 2 or 1 for an INT4 row against 2 or 1 for an INT8 or FP8 row. The
sub-scale beat carries the row's sub-scale field repeated across the beat, so the strobed
bytes hold nibbles j D / 32 to j D / 32 + D / 32 - 1 of the block, low nibble first.

An INT4 row at D = 64 is a single beat, so the next row's beat can reach kvapp's beat
register before this row's scale writes are out. The token scale and the sub-scales are
therefore copied out of the beat register when the row's last beat leaves it, for every
format. When wdma takes every request and beat at once, the write side needs six cycles
per row at D = 64, against the eight cycles in which the quantizer makes the row.

Pending appends
~~~~~~~~~~~~~~~

An INT4 token makes six write bursts, so its chunk step adds 6 per token to the table
entry and kvapp withdraws 6 per token that it does not write. The limit of an entry is 96
for an INT4 descriptor and 64 otherwise, 16 tokens of one page either way, and both fit
the 7-bit count. The fold's room check uses the same limit. The sequencer works out the
room (limit minus the add) from the chunk record alone, so the table's count, which
arrives late in the cycle, meets only a compare as before. Each entry records its format,
and the assertions of bmb_sched_pend check that every add is a whole number of tokens (a
multiple of 6 or 4) and that no count passes its own limit.

For example, a prefill at D = 64 of positions 0 to 15 on one page in two chunks of 8 adds
48 and then 48, exactly 96, which is accepted while no B response has come back. Under
the INT8 limit of 64 the second chunk would be turned away with PAGE_ALIAS. Counting 4 per
token instead would let a one-token decode append drain after four of its six B
responses, so a read parked on it would go out before the sub-scale writes land, and the
last two responses would take the freed entry below zero (INT4-1).

The key of an INT4 page is one bit wider than that of an INT8 page of the same head size,
because the page is half as large: 30 bits at D = 64 and 29 at D = 128. ``pend_key``
takes the format as well as the head size, and the key register is 30 bits wide. For
example, pages 5 and 2^29 + 5 of an INT4 pool at D = 64 are 512 GB apart. Under the
29-bit INT8 key they would share an entry, and a correct block table that appends 16
tokens to each could end with PAGE_ALIAS once the first page's entry holds 96 (INT4-3).
The key is still a page number, so an INT4 page and an INT8 page of the same number also
meet, which only adds a wait.

Read port and token rate
~~~~~~~~~~~~~~~~~~~~~~~~

The array loads one token's slice per cycle whatever the format, so a page still costs
D / 2 cycles of QK (D with more than 8 rows) and D / 2 of PV, plus at most one cycle for
each of its two sub-scale reads. The port, on the other hand, has half the data to move.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - INT4 page, R up to 8
     - D = 64
     - D = 128
   * - Read beats (data, sub-scales, token scales)
     - 32 + 2 + 2
     - 64 + 2 + 2
   * - Array cycles, with the sub-scale reads (Load and decode)
     - 66
     - 130
   * - Append, write beats per token
     - 6
     - 8

On the target case (decode, D = 128, G = 8) an INT8 page is 130 beats against 128 array
cycles, so the port sets the pace. An INT4 page is 68 beats against about 130 cycles, so
the array sets it and the read port can be busy at most 68 / 130 of the time, about
52 %. QK alone takes 64 array cycles of an INT4 page at G = 8, so no load scheme would
reach the 90 % read-port target on 512 MACs, and the INT4 figure is a known miss of that
target. The top-level test throughput_decode_int4 measures it against 90 % and reports it
with this bound.

The check that INT4 loses no speed is its token rate. Both formats take about 130 cycles
a page on the target case, one on the port and the other in the array, so INT4 pages
must reach at least 95 % of the tokens per cycle that INT8 pages reach on the same case,
which throughput_decode_int4 compares with throughput_decode. Latency cover does not
change. A page still takes two slots at D = 128 and as long in the array, so as many
pages are in flight. The 300 cycles of read latency cover about 2.3 pages at 130 cycles
each, or about 16 bursts at 7 a page, so about 16 of the 24 read IDs are busy.

The area that INT4 adds, in the decoder, the quantizer and the sequencer and kvapp
control, is measured by make synth.

Sparse page selection
---------------------

A sparse descriptor (top_k above 0) splits each tile with candidates (c above 0) into two
phases. The scoring phase S(n) loads the tile's Q rows and runs QK over its summary
pages, smax turns the scores into one key per candidate, and bmb_topk keeps the best
top_k. The attention phase A(n) is an ordinary tile over the selected pages and the
window pages, in the order of Interface, Sparse page selection. A tile with c = 0 is a
dense tile and has no scoring phase. The selection of a tile depends on compute, so the
engine runs the next tile's scoring phase while it waits for this one's selection.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Sparse work
   * - bmb_sched_plan
     - New descriptor checks, c per tile, the phase order and the held attention
       phase, the selection list of 32 page indices, walk jobs on the summary table and
       single-page jobs, summary append records
   * - bmb_sched_seq
     - Summary steps, attention steps from a page count, the tile-info FIFO that pairs
       phases, phase markers, resume records, summary append chunks
   * - bmb_sched_pend, bmb_sched_burst
     - The queue-age compare of the pending-append table, summary adds of 2 per row, and
       the 1-beat K-scale burst of a summary page, parked or not
   * - bmb_bwalk
     - Lines of the summary table tagged apart, the logical page in every translation,
       and a deeper lookahead for single-page jobs
   * - bmb_mac
     - Summary pages as QK-only INT8 pages that never spend the Q buffer
   * - bmb_smax
     - The scoring mode: summary scores, their maximum over the tile's rows, the key,
       and the candidate stream (bmb_smax_cand)
   * - bmb_topk
     - Up to 32 ranked entries, one selection per scoring phase
   * - bmb_kvapp
     - Summary rows quantized as INT8 K rows and written to the summary pages

Phase order
~~~~~~~~~~~

Program order for sparse tiles is S(0), S(1), A(0), S(2), A(1), and so on. The planner
writes a REC_SPHASE record and its summary-table walk job for a tile and holds the
tile's attention phase back. When the next item is the scoring phase of another tile, it
writes that first and then the held phase. Before any other item (a dense tile, the end
record, a descriptor it may not pass) it writes the held phase at once. To write an
attention phase the planner takes the tile's selection from bmb_topk into its list,
sends bwalk one single-page job per selected page in rank order and one range job for
the window, and writes a REC_APHASE record with the number of selected pages. At most
one attention phase is held, so at most two tiles are live (tile n between S(n) and
A(n), and tile n + 1 from S(n + 1)), which the two Q buffers cover. The planner waits for
a selection only when it writes an attention phase, and selections come from bmb_topk in
the order of the scoring records, which is also the order of the attention records.

The held phase may wait across a descriptor boundary. When the held tile is the last of
descriptor D and cmdq already offers the next descriptor D', the planner takes D' into
its descriptor register and, if D' is well formed and of another sequence, lets it go
ahead, keeping what D's attention phase and end record need in registers. Otherwise the
held phase goes out first. The records then go out as D', its append chunks and its
first scoring phase, then a repeated descriptor record of D (resume), A(D), the end
record of D, a repeated record of D' and the rest of D'. If D' reaches a dense tile or
its end first, the same four records go out before it. The choice is made while the
planner waits at D's end record, so if the selection of A(D) comes before D' does, A(D)
simply goes out first. The planner takes D' early only when bmb_topk's valid was low in
the cycle before, so that topk's valid never reaches cmdq's ready. A selection that
arrives in the cycle of that take still sends A(D) and D's end record first, and D' then
waits in the descriptor register as an ordinary next descriptor. A later descriptor of
the same sequence never goes ahead, because its appends wait for D's reads under the
write-after-read rule, and its scoring phase reads the summary pages those appends
write. With it ahead of A(D) the array would wait for its scoring phase while A(D)'s
pages waited for slots, which is the hang of TOPK-1. The planner tells the sequences
apart by cmdq's older mask, which marks D as an older entry of D' exactly when both are
of one sequence, because D is still queued. It notes that bit when it takes D' early, so
the mask never reaches the record valid, and the bit cannot change while both stay
queued.

In the target case every descriptor is one decode tile of its own sequence, so the
scoring phase of the next descriptor always runs ahead, and the port reads summary pages
of one sequence while the attention pages of the one before are still being chosen.

Scoring and attention steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

bmb_sched_seq takes a scoring record as a tile whose pages are summary pages. Its Q step
is that of a dense tile (one slot, or two at D = 128 with more than 8 rows), flips
tile_bit_r and half_bit_r and pushes the tile's entry into the tile-info FIFO, but pushes
no norm command. One summary step per summary page j = 0 to ceil(c / 16) - 1 follows,
each with the translation of summary-table entry j. The attention record then pops the
tile's entry and runs page steps.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Step
     - Needs
     - Does
   * - Summary page j
     - Translation of summary-table entry j, a slot, room in the park queue if the page
       has appends owed
     - Reads the page's 16 x D bytes of summary rows and its K-scale beat, or parks that
       segment, pushes a QK to mac and a scoring command to smax
   * - Attention record
     - An entry in the tile-info FIFO
     - Pops it, and takes the tile's Q buffer and accumulator half from it, or skips or
       closes the phase (Markers and aborts)
   * - Attention page n
     - As a K step, and the V step behind it
     - As a K step and a V step of a dense tile, and the first page also pushes the
       tile's norm command
   * - Resume
     - Nothing
     - Loads the descriptor register and the abort flag of its queue entry, reports no
       status

A summary step is a K step with another segment and other commands. A summary page is a
physical page of the descriptor's pool, so its data and side entry are addressed as a KV
page of the pool's format is (kv_base + page_bytes x P, scale_base + side_bytes x P), and
its key in the pending-append table is that of a KV page with the same number, so a read
parks behind summary writes as behind any append. The segment is 32 beats at D = 64 and
64 at D = 128, followed by a 1-beat burst of the K scales (scale_one) into scale word
32 + 2s, so the slot expects 3 or 5 bursts. A parked segment keeps scale_one. The mac
command has qk, summary and release_slot set and fp8 and int4 clear. The smax command has
score set and fp8 clear, carries c and top_k, and has key_pos = 256 j, so that its key
page is 16 j, the logical page of entry 0. Both commands take the bank page_bit_r, which
the step flips, and carry tile_first on summary page 0 and tile_last on the phase's last
summary page.

The attention record's first step only takes the tile info, ahead of the pages. The page
steps then run as the K and V steps of a dense tile over sel_count + (last_page -
first_page + 1) translations, the selected pages in rank order followed by the window.
The sequencer counts the pages in lpage_r upward from first_page - sel_count, so it finds
the last page as for a dense tile, and it takes each key_pos from the logical page that
the translation carries, 16 x lpage. The norm command goes with the first page step and
not with the Q step, because norm takes its commands in program order and the next
tile's scoring phase can lie between the two.

The tile-info FIFO has two entries of four bits, {started, qbuf, acc_half, acc_full}. Two
are enough, because at most two tiles are live. At D = 128 with more than 8 rows the entry
is pushed by the second Q step. Assertions at the end of bmb_sched_seq check one push per
scoring record, one pop per attention record, a waiting entry for every attention record
and one norm command per attention phase that started.

A resume record is a descriptor record with resume set. The sequencer loads desc_r from
it, and with it the abort flag of its queue entry, so the attention phase that follows
carries the held descriptor's formats and addresses and sees an abort that came while it
was held. It reports no MALFORMED status, because the descriptor was checked when it
first came.

For example, four one-tile decodes D1 to D4 of four sequences at c = 254, each at cmdq
before the selection of the one before it, give these records. Each scoring record is a
Q step and 16 summary steps, and each attention record a step for its tile info and 34
page steps.

.. code-block:: text

   DESC D1, CHUNK D1, CHUNK D1 (summary), SPHASE D1,
   DESC D2, CHUNK D2, CHUNK D2 (summary), SPHASE D2,
   DESC D1 (resume), APHASE D1, END D1, DESC D2 (resume),
   DESC D3, CHUNK D3, CHUNK D3 (summary), SPHASE D3,
   DESC D2 (resume), APHASE D2, END D2, DESC D3 (resume), ...

Scoring in smax
~~~~~~~~~~~~~~~

A smax command with score set is a scoring page. Its command stage reads only the K scale
word of the slot, releases its slot user and hands the page to the row issuer. It reads
no V scale word and no token exponents, because a summary page is INT8 and its exponent
adds are 0, and it pops no V slot. The scores come out of bmb_smax_score as those of a K
page would, no mask is applied to them, and they go to bmb_smax_cand instead of the row
stage.

The row issuer works on a scoring page group by group. It reads the scores of entries 4g
to 4g + 3 for rows 0 to R - 1, one row a cycle, and then goes on to group g + 1, so a
summary page takes 4R issue cycles. Each of the four lanes of bmb_smax_cand turns its
score into a key (score >>> 4, clamped to 16 bits, which is monotonic in the score) and
keeps the maximum over the rows in a register. At the group's last row the four keys go
into one of two candidate slots, which the issuer claimed when it issued that row, and
the issuer holds a group's last row while both slots are full. After the last row of
group 3 smax releases the score bank. A scoring page touches no row state, so it does
not wait for the row stream of the tile before, and the floor of 39 cycles of a softmax
page does not apply.

The slots go to bmb_topk one candidate a cycle through an output register, with valid and
ready.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - key
     - The entry's key, 16 bits signed
   * - page
     - 16 j + 4g + e, the logical page of entry e of group g
   * - keep
     - Set when the page is below c. The command stage works out once per page how many
       of its entries lie below c, 0 to 16
   * - last
     - Set on entry 15 of the phase's last page
   * - aborted
     - The score_abort of the page's command, on all 16 candidates
   * - top_k
     - The descriptor's top_k

A summary page therefore sends 16 candidates in 16 cycles, takes 4R cycles in the issuer,
and D / 2 cycles of QK in mac (D with more than 8 rows). At R = 8 and D = 128 that is 64
array cycles, 32 issue cycles and 16 candidate cycles against 65 beats on the read port,
so the port sets the pace of a scoring phase as it does for attention pages.
tb_bmb_smax checks that smax starts eight-row summary pages at D = 64 no more than 32
cycles apart, the rate of the array.

A scoring marker (score and no_pages set) waits until the issuer is empty and both
candidate slots are free, so that its candidate follows every group before it. It then
claims a slot, which is full at once, and sends one candidate with keep clear and last
and aborted set. It reads nothing.

A scoring page never touches the row state, the exp lanes, P quantization, the P buffers,
accumulator control, the row stream to norm, the V scale words, the token exponents or
the V slot FIFO, and it never hands back the Q buffer, which the tile's attention phase
does. The assertions at the end of bmb_smax and bmb_smax_ctrl check each of these.

Top-k list
~~~~~~~~~~

bmb_topk keeps up to 32 entries {key, page} in flops, sorted by key with the largest first.
A candidate is first taken into a register and ranked in the next cycle, because the
candidate port has half a period of the unit's budget and the compare fans out to every
entry. Each entry compares its key with the candidate's. The list is sorted, so the
entries whose key is at least the candidate's form a run from the top. A kept candidate
goes where that run ends, every entry below it takes the one above, and no entry at or
past top_k is loaded, so a full list drops its last entry and a candidate that ranks
below a full list is lost. Equal keys end up in arrival order, and smax sends pages in
increasing order, so ties keep page order without a compare of page numbers.

For example, with top_k = 2 and keys 40, 75, 40 and 75 for pages 0 to 3, page 0 goes to
entry 0 and page 1 goes above it. Page 2 finds both entries at or above 40 and would land
at entry 2, which is not loaded. Page 3 finds only entry 0 at or above 75, lands at entry
1 and pushes page 0 out. The list is 1, 3, as Numerics, Page selection gives.

The last candidate of a phase finishes the selection, and ``o_sel_valid`` rises in the
next cycle. The planner takes the count and the 32 pages in rank order straight from the
entry registers, with pages past the count reading 0. While a finished selection waits,
``o_cand_ready`` is low, so the candidates of the next scoring phase wait in smax. Taking
the selection clears the list, and the candidate port opens again a cycle later. An
aborted last candidate clears the list at once and leaves a selection with count 0.
Within a phase the list takes one candidate every cycle.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Register
     - Flops
     - Contents
   * - ``key_r``, ``page_r``
     - 864
     - 32 entries of a 16-bit key and an 11-bit logical page
   * - ``valid_r``, ``count_r``
     - 38
     - Entry valid bits and the entry count
   * - ``cand_r``, ``cand_valid_r``
     - 37
     - The candidate being ranked
   * - ``ready_r``, ``sel_valid_r``
     - 2
     - Candidate ready and selection valid

That is 941 flops, beside 32 compares of 16 bits and a 27-bit select per entry. The
planner's list of selected pages adds 364 flops (32 pages of 11 bits, and a count and an
index of 6 bits), and the tile-info FIFO two entries of 4 bits. The area of all of it is
measured by make synth.

Summary QKs in mac
~~~~~~~~~~~~~~~~~~

A mac command with summary set is a QK of INT8 rows. mac loads the summary rows as K rows
(word 2t + c at D = 64, 4t + c at D = 128), with no FP8 exponents and no sub-scale read
because fp8 and int4 are clear, and adds the partial scores into its score bank like any
QK. There is no PV, so it releases the slot after its last QK load.

The scoring and attention phases of a tile share one fill of the Q buffer. mac sets a
buffer's spent flag only on the tile's last attention QK or its marker, never on a
summary QK. The first summary QK of a phase carries tile_first, so it starts only on a
buffer that is ready and not spent, which is its own tile's fill.

Without sparse selection a no_pages marker follows only a tile's last PV or another
marker. Now it can also follow summary QKs, those of its own scoring phase when the
attention phase is aborted, or those of the next tile's scoring phase. If mac took the
marker while the first summary QK of its own tile still waited in the load stage, the
marker would spend the buffer and the QK would then wait for a fill that never comes.
mac therefore takes a marker only while its load stage holds no QK. A PV there does not
hold the marker back, as before. The wait cannot close a loop, because a QK in the load
stage needs only its score bank and its Q buffer, which depend on earlier items.

Walker
~~~~~~

The planner sends bwalk one summary-table job per scoring phase (summary pages 0 to
ceil(c / 16) - 1) and one for the summaries that a descriptor's appends complete, and the
attention phase's single-page and window jobs on the KV table. The jobs of a held
attention phase carry the queue entry, bt_ptr and pool_pages of the held descriptor from
the planner's registers. The walker tags summary-table lines apart from KV lines, hands
every translation over with its logical page, and runs up to four lines ahead for
single-page jobs (Block-table walker). The pool range check is the same on both tables.

Summary appends
~~~~~~~~~~~~~~~

A descriptor with SUMMARY set whose appends complete logical pages L_first = app_pos >> 4
to L_last = (ctx_len >> 4) - 1 gets, after its KV chunks, one summary-table walk job for
summary pages L_first / 16 to L_last / 16 and then summary chunks. A summary chunk is a
REC_CHUNK record with summary set that counts summary rows where a KV chunk counts
tokens. Its pos is the logical page of its first row, it holds up to 8 rows at D = 64 and
4 at D = 128, which is 1 KB of BF16 source rows from app_ptr + 4 D app_count + 2 D i, and
it crosses into a second summary page at most once, at an entry index that is a multiple
of 16. It adds 2 per row to the pending-append entry of each summary page.

The sequencer runs a summary chunk as a KV chunk, with a source segment of 2D bytes per
row (4 beats at D = 64, 8 at D = 128). Its kvapp command has summary set and fp8 clear and
keeps the descriptor's int4 bit, kv_base and scale_base, because kvapp needs the pool's
page and side-entry sizes to place the rows. For row j of the chunk kvapp asks the
quantizer for one INT8 K row from slot word j x D / 16 and writes two bursts with the
write tag of its summary page.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Write
     - Address, with t = (pos + j) mod 16
     - Beats
   * - Summary row
     - kv_base + page_bytes x P + D x t
     - D / 32, every strobe set
   * - Its scale
     - scale_base + side_bytes x P + 2t
     - 1, a 2-byte strobe

P is the chunk's first summary page, or its second once t has wrapped to 0. page_bytes is
32 D (16 D in an INT4 pool) and side_bytes 64 (128 in an INT4 pool), and the row is INT8
in any pool. An all-zero source row gives zero data and the scale 0, as for any INT8 K
row.

kvapp gives back 2 for every summary row it does not write, the row and its scale, when
the abort is seen before the row's burst is requested. An abort seen after the row's
request and before the scale's withdraws 1 for the scale. That is the only odd withdraw of
a summary chunk, and it still leaves the entry with exactly the writes that went out. A
chunk whose command already carries the aborted bit withdraws 2 per row. The assertions
of bmb_kvapp check that every summary row ends with 2 writes or withdraws between them.

For example, a decode at D = 128 with ctx_len = 4,096 appends position 4,095 and so
completes logical page 255. Its payload carries the BF16 summary row at app_ptr + 512,
after the appended K and V rows. The planner sends a walk job for summary page 15 and a
summary chunk of one row at pos = 255, and kvapp writes the row at byte 1,920 of summary
page sum_bt[15] (t = 15) and its scale at bytes 30 and 31 of the page's side entry.
The descriptor's own scoring phase reads summary page 15 only after both writes have
their B responses, because that read parks on the page's entry.

Pending appends and queue age
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before sparse selection every live entry of the pending-append table at a step's lookup
belonged to the reader or to an earlier descriptor, because steps fire in program order.
A held attention phase breaks that. The next descriptor's append chunks fire before the
held phase's page steps, so their entries can be live when those steps look their pages
up. The next descriptor is of another sequence, so it never shares a page with the held
one, but the table keys pages by number (Appends and hazards), and a page of the same
number in another pool meets it. So bmb_sched_pend also compares queue age. With the page
compare it registers, for each entry, whether the entry's queue entry is the reader's own
or an older one, measured from cmdq's queue head modulo 16,

.. code-block:: text

   older_or_same = (entry - head) mod 16 <= (reader - head) mod 16

and an entry blocks a read only with a page match, a live count and that bit set. Both
sides stay fixed while a lookup is fresh, and the head moves only past retired queue
entries, which have no live table entry left (checked by the assertions of
bmb_sched_pend). An assertion there also checks that no entry of a later descriptor
ever blocks a read, so the rule of Appends and hazards stays exact.

Markers and aborts
~~~~~~~~~~~~~~~~~~

Every phase that the planner writes reaches every consumer that pairs with it, also when
it has no work. The tile-info FIFO pairs each attention phase with its scoring phase.

- A scoring phase whose descriptor is aborted before its Q step sends smax one marker
  command, pushes a tile-info entry with started clear and does nothing else. smax turns
  the marker into one candidate beat with the last and aborted flags, so bmb_topk still
  hands over one selection, an empty one.
- An abort after the Q step closes the scoring phase at its next summary step, whose slot
  has no bursts, as a K step closes a dense tile. Its smax command carries the abort. A
  summary-table entry out of range, or one whose table beat returned an error, closes
  the phase at that step in the same way.
- An attention phase whose tile never started is skipped. One whose descriptor is
  aborted sends mac the no_pages marker, smax a no_pages command and norm its command,
  which is exactly the empty tile of Tiling, so the Q buffer goes back and the tile and
  accumulator-half counters move on.

The spent flag of mac and the marker's wait for a load stage without a QK keep these
markers on the right fill of the Q buffer (Summary QKs in mac).

Deadlock freedom
~~~~~~~~~~~~~~~~

The slot-pool argument of Slot pool still holds, because slots are allocated and every
consumer takes its work in program order. The new order adds three waits, and each of
them waits only on items that come earlier in program order.

1. The planner writes A(n) only when it has the selection of tile n. The selection
   needs S(n)'s QK, scoring and ranking. S(n)'s summary slots and its Q fill were
   allocated before A(n), and its compute needs only earlier items.
2. bmb_topk refuses the candidates of S(k + 1) while it holds the selection of tile k,
   which the planner takes when its list is free and it has reached A(k). The list is
   free once A(k - 1)'s walk jobs have gone to bwalk, and bwalk takes them as A(k - 1)'s
   page steps take translations, which needs only items up to A(k - 1). The program
   order is S(k), A(k - 1), S(k + 1), A(k), so A(k - 1) comes before the scoring phase
   that waits.
3. S(n + 2)'s Q fill waits for A(n) to hand its buffer back. A(n) comes before S(n + 2).

Appends keep their rule: a parked read waits only for appends that were pushed before it.
A later descriptor of the same sequence is never hoisted, so no scoring phase that the
array needs before A(n) can wait on appends that wait for A(n)'s reads. Summary-page
reads are counted as reads of their descriptor, so the write-after-read rule covers them.
An abort in any phase leaves the pairing intact (Markers and aborts), and a reset clears
the planner, the sequencer, bmb_topk, smax and bwalk together.

Throughput on the target case
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the target case (decode, D = 128, G = 8, 4,096 tokens or 256 pages) with top_k = 32
and L = 2, a tile has c = 254 candidates. It reads 16 summary pages of 65 beats (1,040
beats) and 34 attention pages of 130 beats (the 32 selected pages and pages 254 and 255,
4,420 beats), where the dense tile reads all 256 pages (33,280 beats). The Q rows, the
appended token with its summary row, the block-table beats and the descriptor add about
120 beats to either. A sparse decode step therefore moves about a sixth of the beats of
a dense one.

throughput_decode_sparse runs four such decodes of four sequences, the case of
throughput_decode with top_k = 32 and L = 2 and B responses of 20 to 100 cycles, and
``make test`` runs both. On the suite's seed at commit be00129, with the memory picking a
ready burst at random for every beat, it read 22,314 beats in a read-port window of 24,769 cycles (from the
first AR of a KV-pool read to the last KV-pool beat), which is 90.1 % use against the 90 %
target. throughput_decode read 133,569 beats in 136,036 cycles (98.2 %), so the sparse
decodes keep the port busy for 5.5 times fewer cycles. Their token rate is 527.5 % of
throughput_decode, which the test holds to at least 400 %.

With each burst returned whole the same seed gives 88.7 %, and other seeds and return
orders land lower still, a known miss that the README gives with its cause.
While an attention phase waits for its selection, the hoisted scoring phase of the next
descriptor keeps the port busy. Nothing covers that wait for the last descriptor of a
run.

Throughput
----------

The table gives each unit's rate. Rates marked RTL follow from the structure of the
code, and the smax figures were measured in a simulation of bmb_smax alone, with every
score bank full and every scale read granted at once.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - Quantity
     - D = 64
     - D = 128
     - Source
   * - Read beats per INT8 or FP8 page (K, V, scale line)
     - 64 + 2
     - 128 + 2
     - RTL
   * - Read bursts per INT8 or FP8 page
     - 4 + 1
     - 8 + 1
     - RTL
   * - Array cycles per page, R up to 8
     - 64
     - 128
     - RTL, 16 cycles per slice job
   * - Array cycles per page, R above 8
     - 96
     - 192
     - RTL, 32 cycles per QK slice job
   * - smax cycles per page (4 scores per cycle)
     - max(4R, 39)
     - max(4R, 39)
     - Measured
   * - smax, first score read to P buffer full
     - 4R + 34
     - 4R + 34
     - Measured as 4R + 35, less the score stage removed since
   * - norm cycles per tile (8 lanes, one word in 4 cycles)
     - 8R
     - 16R
     - RTL, plus the LSE burst
   * - Quantizer cycles per row (two passes)
     - 8
     - 16
     - RTL
   * - Append, write beats per INT8 or FP8 token
     - 6
     - 10
     - RTL

The floor of 39 cycles in smax comes from its row state. Row r of a page may not enter
while row r of the page before is still in the pipeline, so a page of few rows still
takes 39 cycles. Both D have at least 64 array cycles per page, so this never limits the
array.

At D = 128 with up to 8 rows the port needs 130 cycles per page and the array 128, so
the port sets the pace. With more than 8 rows the residual broadcast makes the array
the limit, at 192 cycles per page against 130 on the port at D = 128 and 96 against 66 at
D = 64, so decode at G = 16 uses the port about 68 % of the time. We accept this because
the residual costs no array width, and the target case (G = 8) keeps its margin. 24 IDs of 16 beats keep 12 KB in
flight, against the 9.6 KB that 300 cycles of read latency needs at 32 bytes per cycle.
The read-port target of the specification (decode, D = 128, G = 8) is measured by the
top-level tests, and the README gives the figure. Sparse selection cuts the beats of a
decode step on that case to about a sixth (Sparse page selection, Throughput on the target
case).

INT4 pages turn this round. Their 68 beats at D = 128 take about 130 array cycles, so the
array sets the pace and the port can be busy at most about 52 % of the time on the target
case, a known miss of the read-port target. INT4 KV format, Read port and token rate,
gives the per-page figures and the token rate that INT4 pages are checked against as
well.

At a tile boundary the last PV waits for smax to finish the tile's last page, roughly
5R + 29 - D / 2 cycles when that is positive (about 6 cycles from the last QK row to a
full score bank and about 5 cycles of scale reads, on top of the stages above). The array
is idle for that time, because the next tile's first QK follows the last PV. In the
read-port target case (D = 128, R = 8) that is about 5 cycles per tile of 256 pages. These
figures are estimates from the stage counts. The README gives the measured read-port use of short-context cases.

norm adds a second boundary cost. It handles one tile at a time. It takes the tile's row
states from smax only after it has written the previous tile, and smax starts no page of
the next tile until its rows have gone to norm. With alternating accumulator halves this
costs nothing while norm's 8R or 16R cycles per tile stay below the array time of a tile.
With the residual broadcast a page of a tile of more than 8 rows takes 96 array cycles
at D = 64 and 192 at D = 128, so one-page tiles of 13 rows or more are still held back by
norm (8R or 16R above the array time), and tiles of two pages or more are not.

Protocol models
---------------

The read reorder, the append hazards, the abort path and the Q buffer hand-over are
model-checked with rumur. ``make model`` builds the three models and runs each with a
five-minute limit, and each must report no error. It then builds variants that each
drop one rule, and every variant must fail with the error the rule prevents, so a model
that has stopped checking something shows up as a failing variant.

.. code-block:: text

   make model BUILD=build

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Model
     - What it checks
     - Size
   * - bmb_messages
     - Message level. Steps fire in program order, allocate the lowest free slot and
       make pending-append entries per descriptor. Every burst, memory access, read
       response, write and B response is a separate event, in any order, and a write
       lands in memory as it issues. Page
       segments may issue in any order, which covers the park queue, and the first
       burst of a page read waits for the entries of its page from its own and earlier
       descriptors. Any read or B response may carry an error, the host may abort the
       sequence at any time, and the abort reaches the later descriptor as a separate
       event. An aborted descriptor skips what it has not started, closes a started
       tile with a slot that expects no burst, cancels its slots with the bursts issued
       and withdraws the appends it will not write. kvapp takes the rows of an aborted
       chunk without waiting for the write-after-read rule. A chunk step that repeats
       the page before, or whose add would take its entry past the limit, aborts its
       descriptor (PAGE_ALIAS) and is skipped. A chunk adds the writes of its format
       to its entry, four for INT8 and six for INT4, and kvapp withdraws the same
       number.
     - A appends two chunks to page 1 and reads pages 0 and 1, B of the same sequence
       appends to page 0 and reads page 1. A's second chunk is either on the next
       logical page (a repeated page) or on a later one, where only the count limit
       applies, and either A or B is INT4 and the other INT8, so four start states. Six
       items, three slots, two read IDs, two bursts per page read, chunks of one token
       and a limit of one token per entry (4 for INT8, 6 for INT4).
   * - bmb_issue_pipeline
     - Cycle level, with every decision taken on the registers of the cycle before.
       The sequencer fires one step a cycle, a blocked page read parks and its step
       fires all the same, and the park head looks the table up every cycle. Between
       segments the burst stage takes the oldest parked segment of an aborted
       descriptor first, then an unblocked park head, then the segment FIFO, and it
       checks the abort flag before every burst, so a parked segment leaves through the
       burst stage and its single cancel port. R returns one burst a cycle and B one
       response a cycle, and a withdraw and a B response can meet on one entry. An
       abort reaches the later descriptors of its sequence one cycle after it is set.
     - A and B of one sequence both append one token to page 1 and read it, and C of
       another sequence between them reads page 0. Either A or B is INT4, six writes to
       its token, and the other INT8, four writes. Five items, four slots, two read IDs,
       a park queue of 2 and a segment FIFO of 2.
   * - bmb_qbuf_handover
     - Message level. qload fills the two Q buffers in tile order, each once smax has
       handed it back. mac takes QK and PV into its load stage in order and takes a
       no_pages marker straight from its input on a buffer that is ready and not
       spent. smax hands a buffer back after the tile's page, or for a tile without
       pages after the marker pulse, and then passes the rows to norm, which may hold
       them for any time.
     - Five one-page or empty tiles on alternating buffers, in all 32 patterns.

The message and pipeline models assert the same properties:

- A slot has one owner, and an item that holds a slot is its owner (message model),
  and slots and IDs are all accounted for (pipeline model).
- No burst lands in a slot that its item no longer owns, or beyond the count the slot
  expects.
- When a descriptor retires, none of its pending-append entries is left, and if it is
  not aborted, none of its page reads saw stale or early data. A read is good when the
  page holds exactly the appends of its own and earlier descriptors, at every point
  between the read's issue and its return.
- At the end every slot, read ID and entry is free.
- Every descriptor retires.

Both models assert that no B response or withdraw takes a pending-append count below
zero. The message model also asserts that no pending-append count passes its limit, that
no chunk is turned away from an empty entry, that no token of a repeated page is
written, and that a descriptor with a repeated append page never completes without an
abort. It also checks each read's data when the read returns. Stale or early data is an
error there unless the reader or an earlier descriptor of its sequence is aborted, which
stays set. This check finds the failures of the variants in far fewer states than the
one at retirement. The hand-over model asserts that a tile's QK and a marker only ever
use their own tile's fill, that at most two markers wait in smax, and that every tile is
written.

That every descriptor retires and that every tile is written are rumur liveness
properties, which hold when the goal can still be reached from every reachable state.
An abort always lets a run finish, so with an abort possible in every state the check
would pass even over a hang. The message and pipeline models therefore have a rule that
turns further errors and host aborts off, and the check must hold after it too.

The last run, at commit c1ab3a3, gave these results:

.. list-table::
   :header-rows: 1
   :widths: 46 26 14 14

   * - Run
     - Result
     - States
     - Time
   * - bmb_messages
     - No error
     - 2,185,208
     - 99 s
   * - bmb_issue_pipeline
     - No error
     - 41,258
     - 18 s
   * - bmb_qbuf_handover
     - No error
     - 5,528
     - 0 s
   * - Pipeline, one shared entry per page
     - Livelock
     - 35,426
     - 16 s
   * - Pipeline, write-after-read rule ignores parked reads
     - Stale or early data
     - 117,200
     - 15 s
   * - Pipeline, INT4 token counted as four writes
     - Count taken below zero
     - 49
     - 0 s
   * - Messages, a read waits for its own entries only
     - Stale or early data
     - 908,919
     - 14 s
   * - Messages, no write-after-read rule
     - Stale or early data
     - 295,977
     - 3 s
   * - Messages, cancel with the bursts done instead of issued
     - Burst in a slot its item no longer owns
     - 9,709
     - 0 s
   * - Messages, dropped segment not cancelled
     - Hang
     - 1,192,620
     - 100 s
   * - Messages, no withdraw
     - Append entry left behind
     - 830
     - 0 s
   * - Messages, no repeated-page check
     - Token written to a repeated page
     - 38,236
     - 0 s
   * - Messages, no count limit
     - Pending count past its limit
     - 10
     - 0 s
   * - Messages, INT4 token counted as four writes
     - Count taken below zero
     - 99
     - 0 s
   * - Messages, INT4 entries held to the INT8 limit
     - Token turned away from an empty entry
     - 4
     - 0 s
   * - Hand-over, no marker
     - QK on another tile's queries
     - 712
     - 0 s
   * - Hand-over, no hold in smax
     - Marker took another tile's fill
     - 491
     - 0 s

The variants stop at their first error, so their state counts vary between runs. The
times were taken on a shared machine, and all of ``make model`` took 5 min 16 s, each
model and variant well inside its five-minute limit. The two INT4 variants of the
message model count four writes for an INT4 token, as INT4-1 of the Design review
describes, and hold an INT4 entry to the INT8 limit. The first takes an entry below zero
with the fifth B response of the token, and the second turns the first INT4 token of an
append away from an empty entry. The pipeline model's INT4 variant counts four as well
and fails in the same way.

The pipeline model found that run-ahead reads livelock with one shared entry per page.
A appends position 16 and its read of page 1 parks. B's chunk then adds to the same
entry, A's writes complete, and A's read waits for B's writes, which wait for A's read
under the write-after-read rule. Entries per descriptor, with a read blocked only by its
own and earlier descriptors, remove the livelock. The same model showed that a parked
read must count for the write-after-read rule from its step. If it counts only once it
reaches the burst stage, B's writes to page 1 can land while A's read is parked, and A
then reads B's token. The message model showed that a cancelled slot must expect the
bursts that rdma accepted, because with the count of bursts done a late beat lands in
the slot's next owner.

The hand-over model reproduces both failures of tiles without pages. Without the
marker, a tile's first QK finds its buffer ready and not spent while it still holds the
fill of an empty tile, and computes on that tile's queries. Without the hold in smax,
an empty tile's buffer goes back and is filled for the next tile on it before mac takes
the marker, which then spends that fill.

The models leave out burst splitting (a page read is two bursts in every format and a
chunk source read one), the sub-scale bursts of INT4 page reads, the D = 128 split into
K and V slots with the second lookup of the V half, Q rows and their slots, translations
and the walker, the QK and PV interleave of tiles with more than one page, the hand-over
of score banks, P buffers and accumulators, the shared quantizer, the two users of a
page slot, the table's capacity of 16 entries, the aborted set, fetch and ring errors,
and completion records. Aborts are modeled as flags with the later-descriptor rule,
without statuses. FP8 is left out because its pages and writes count as INT8's. A chunk
is one token, and the limit of an entry is one token of its format where the RTL allows
16, so only a repeated or aliased page can reach it. In the message model a write lands
in the step that issues it. A read that may overlap the write either waits for its B
response or, for an earlier descriptor, has returned before the write could issue, so a
later landing would add no order that the properties can see. Keeping them apart made
the model run past the five-minute limit with six writes a token. A chunk touches one
page, so the fold of a repeated second page into the chunk's first entry is left out.
The pipeline model has one chunk per descriptor, so an add never meets a B response or a
withdraw on one entry in the same cycle. The hand-over model has no aborts, because mac,
smax and qload never see them. Skipping the rest of an aborted tile has no effect on the
message model's properties, because the compute hand-over it protects is not part of
that model.
