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
is there to keep it busy.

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
       retires them and writes completion records
     - csr, rdma, sched, bwalk, norm, kvapp, wdma
   * - bmb_sched (plan, seq, pend, burst, fifo)
     - Checks and tiles descriptors, cuts appends into chunks, allocates slots in
       program order, keeps the pending-append table, issues read bursts and pushes
       the consumer commands
     - cmdq, bwalk, kvbuf, rdma, qload, mac, smax, norm, kvapp, wdma
   * - bmb_bwalk
     - Block-table walker with 4 lines of 16 page numbers and the pool range check
     - sched, rdma, cmdq
   * - bmb_rdma
     - AR arbitration, 24-ID pool, ID table, beat steering and per-entry read busy
     - cmdq, bwalk, sched, kvbuf
   * - bmb_kvbuf
     - Slot pool of eight single-port banks and the scale bank, slot states and user
       counts
     - sched, rdma, mac, qload, smax, kvapp
   * - bmb_qload (quant)
     - Row quantizer shared with kvapp, two Q buffers with their row scales
     - sched, kvbuf, kvapp, mac, smax
   * - bmb_mac (mac_ctrl, mac_array, mac_score, mac_acc)
     - Phase controller, 16 x 32 array, two partial-score banks, accumulator file
     - sched, kvbuf, qload, smax, norm
   * - bmb_smax (smax_score, smax_row, smax_exp, smax_pquant)
     - Score scaling, masks, running maximum, four exp lanes, P quantization,
       accumulator control and the two P buffers
     - sched, mac, qload, kvbuf, norm
   * - bmb_norm (norm_recip, norm_lanes)
     - Reciprocal and log-sum-exp per row, eight output lanes, output and LSE bursts
     - sched, smax, mac, wdma, cmdq
   * - bmb_kvapp
     - Quantizes appended K and V rows through the shared quantizer and writes the
       INT8 rows and their scales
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
   * - Scale lines
     - kvbuf
     - Single-port 64 x 256 bits, words 2s and 2s + 1 for slot s
     - 1 x fakeram7_64x256
   * - Q buffers
     - qload
     - Two single-port 64 x 256 bits
     - 2 x fakeram7_64x256
   * - Descriptors
     - cmdq
     - Single-port 64 x 256 bits, word 2e + w for entry e
     - 1 x fakeram7_64x256
   * - Accumulators
     - mac
     - 1R1W 64 x 1024 bits
     - 16 x fakeregfile_64x64
   * - Partial scores
     - mac
     - Two 1R1W banks of 16 x 352 bits
     - 16 x fakeregfile_32x46
   * - Write data
     - wdma
     - 1R1W 64 x 256 bits
     - 4 x fakeregfile_64x64

That is 36.9 KB of macros. The P buffers, the Q scales, the block-table lines and the
smax row state are flops.

Program order
-------------

Everything the engine does for a descriptor is laid out by bmb_sched as one sequence of
items, and the sequence of all descriptors is the program order. bmb_sched_plan checks
the descriptor (the rules are in Interface, section Descriptor) and writes records into
a two-deep FIFO: a descriptor record, the append chunks, one record per tile with its
page range, and an end record. It also sends bmb_bwalk one walk job for the append range
and one for each tile with pages, so translations are fetched while earlier records are
still issuing.

bmb_sched_seq turns records into steps. A step waits until everything it needs is there
at once (a free slot, its translation, a clear pending-append entry, room in the segment
FIFO and in every command FIFO it writes) and then does all of it in one cycle. A blocked
step holds every later one, so nothing overtakes anything.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Step
     - Needs
     - Does
   * - Append chunk
     - Translation of each new page, a pending-append entry for each page, a slot
     - Adds 4 per token to the entries, reads the BF16 rows into the slot, pushes a
       kvapp command
   * - Q rows
     - One slot, or two at D = 128 with more than 8 rows
     - Reads the BF16 Q rows, pushes qload and norm commands, and for a tile without
       pages one smax command
   * - K (page n)
     - Translation, no pending-append entry for the page, a slot
     - Reads the page (D = 64) or its K half (D = 128) and its scale line, pushes QK(n)
       to mac and page n to smax
   * - V (page n - 1)
     - At D = 128 a slot
     - Pushes PV(n - 1) to mac, and at D = 128 reads the V half into the new slot
   * - End
     - Room in the norm and kvapp FIFOs
     - Pushes a desc_end command to norm and to kvapp

An append chunk takes one step for each of its pages and one for its slot, and a
D = 128 tile with more than 8 rows takes a second Q step for its second slot. A chunk
holds up to 8 tokens at D = 64 and 4 at D = 128, which is 2 KB of source rows, and it
never touches more than two pages. A malformed descriptor gets only its status
and the two desc_end commands. With nothing waiting, a K step and a V step take one cycle
each, so the sequencer can issue a page every two cycles and never sets the pace.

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
reads and quantizes its Q rows and sends smax one no_pages command. This keeps the Q
buffers and the accumulator halves in step across units. smax then hands norm empty row
states, and norm writes zeros and the empty log-sum-exp without reading the accumulators.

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

Every slice or block is a 16-cycle job whatever R is. The compute stage always runs 16
broadcast cycles, and the next job's 16 loads overlap them. A page therefore takes D / 2
cycles of QK and D / 2 of PV. The lane sums leave the array four register stages after
the broadcast. The score or accumulator word of a row is read one cycle before its sums
arrive, and it is written one cycle (scores) or two cycles (accumulators) after that
read.

The mac command stream runs QK of the next page before PV of the current one:

.. code-block:: text

   QK(0), QK(1), PV(0), QK(2), PV(1), ..., QK(n-1), PV(n-2), PV(n-1)

A one-page tile is QK(0), PV(0). While the array runs PV(k - 1) and QK(k + 1), smax turns
the scores of page k into P(k), so inside a tile smax gets D cycles per page. The phase
controller starts a command's first slice only when the resources below are free, and
later slices follow without a check.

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

Tiles do not overlap in the array. The next tile's QK(0) comes after the current tile's
PV(n - 1) in the command stream, and we keep it there because it makes slot order equal
array order. If QK(0) of the next tile ran before PV(n - 1), its slot would be allocated
after the next tile's Q slot, and possibly after the next descriptor's append chunks,
while PV(n - 1) still held its own slot. The array would then need a later slot before
it could free an earlier one, and a pool full of append chunks would hang (R2-6 in the
Design review). The price is a wait at each tile boundary, which the Throughput section
works out.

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
     - 4 + 1 scale
   * - K half, D = 128
     - 1
     - 2: mac after the last QK load, smax after reading the scales
     - 4 + 1 scale
   * - V half, D = 128
     - 1
     - 1: mac after the last PV load
     - 4
   * - Q rows
     - 1, or 2 at D = 128 with more than 8 rows
     - 1: the quantizer, for qload, after the slot's last row
     - up to 5
   * - Append chunk
     - 1
     - 1: the quantizer, for kvapp, after the chunk's last row
     - up to 5

Inside a slot a D = 64 page keeps K token j slice c at word 2j + c and V at words 32 to
63. A D = 128 half keeps token j slice c at word 4j + c. Q row r is at word 4r (D = 64)
or 8r (D = 128, rows 8 to 15 at 8(r - 8) in the second slot). Append token j has its K
row at word 8j and V row at 8j + 4 (D = 64), or 16j and 16j + 8 (D = 128). A page's scale
line goes to scale-bank words 2s (K scales) and 2s + 1 (V scales), where s is the page
slot or K slot, by a 2-beat burst that counts toward that slot.

Slots are allocated in program order only, and each consumer (mac, smax, the quantizer
for qload and for kvapp) takes its commands in program order and waits only on its own
next item. A command is pushed in the same step that allocates its slot or later, so
every command a consumer holds names slots that are already allocated. Each of those
commands depends only on earlier items (the page's own QK before its PV, the tile's Q
buffer, the previous page's P buffer), and all slots of a tile are allocated before any
item of the next tile. Therefore the work already pushed always finishes and frees its
slots without any further allocation, and a step waiting for a slot cannot deadlock the
pool. The shared quantizer is granted per row, round-robin between qload and kvapp, and
a client asks only for a row whose slot is READY and which it can finish. The last beat
of a row carries the row's scale: the BF16 scale for a K or V row with the query fields
zero, and QM and QE for a query row with the BF16 field zero.

A slot also has a cancel port (``i_cancel_valid``, ``i_cancel_slot``,
``i_cancel_bursts``) that sets its expected bursts to the number actually issued and
marks it cancelled, so that its own consumer frees it in order. The port is in place and
tied off at the top, because sequence abort is not built yet.

Read path and reorder buffer
----------------------------

bmb_rdma serves three clients, cmdq (descriptors), bwalk (block-table beats) and sched
(slot segments), round-robin with one request per cycle. A request is accepted when an
ID is free and the 2-entry AR queue has room, and it takes the lowest free of 24 IDs, so
never more than 24 reads are outstanding. The ID table keeps, per ID, the burst length,
the destination, its index and first word, the queue entry, a running beat count and an
error flag.

R beats pass an input register and a steering register, so a beat reaches its
destination two cycles after the R handshake. Each beat is written at the destination's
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
its 2-beat scale burst. The segment FIFO between the sequencer and the burst stage is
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
     - Every K step (every page)
     - Score bank and P buffer
     - mac_cmd.bank, smax_cmd.bank
   * - tile_bit_r
     - Every tile, with or without pages
     - Q buffer and its row scales
     - qload_cmd.qbuf, mac_cmd.qbuf, smax_cmd.qbuf
   * - half_bit_r
     - Every tile with R x D of at most 1,024
     - Accumulator half
     - mac_cmd.acc_half, norm_cmd.acc_half

The page counter is the fix for DR-2. A one-page tile on bank 0 is followed by the next
tile's first page on bank 1, although both are page 0 of their tile, so the next QK never
lands in a bank smax is still reading. The tile counter is the fix for DR-3. In decode
every descriptor is one tile, and consecutive descriptors alternate Q buffers. A buffer
keeps its own row scales, and smax hands it back to qload only after the tile's last
page (or at once for a tile without pages), so the next tile but one may then load it.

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
   * - Q buffer
     - qload, from the tile's first row until its last beat
     - mac QK (rows) and smax (row scales), while ready
     - smax, at the end of the tile
   * - Accumulator half
     - mac PV, from the tile's first PV
     - norm, after the tile-done pulse
     - norm, after the tile's last word
   * - Descriptor store
     - rdma descriptor beats
     - cmdq, handing the descriptor to sched
     - Retirement

The scale bank is the one exception. It is a single port shared by R-channel scale
writes and smax reads of other slots' words, so a write always wins and smax repeats its
read until ``o_scale_rd_grant`` is high. The descriptor store works the same way, with
descriptor beats taking the port and the hand-over read waiting a cycle. A page slot is
never read by both the load port and the quantizer port, because a slot holds either
page data or BF16 rows.

Block-table walker
------------------

bmb_bwalk turns each walk job (queue entry, first and last logical page, bt_ptr,
pool_pages) into one translation per page, in order, through an 8-entry output FIFO.
Its cache is 4 lines of 16 page numbers. A line is 64 bytes of block table, two beats,
tagged with the queue entry and the line number (logical page / 16).

The lookup side walks the job's lines. It hits a line with the same tag or claims a
victim (a free line first, otherwise round-robin among lines that are neither filling
nor waiting to be emitted). It requests only the beats that hold pages of the job, so it
never reads a beat before the first page or past the last one. Beat 0 holds pages 0 to 7
of the line and beat 1 pages 8 to 15. The two beats go as one 2-beat read unless they sit
on two 4 KB pages, in which case they go as two 1-beat reads. A line's beats become
usable together once every fill into it has finished. The lookup side runs at most two
lines ahead of the emit side, and the emit side stops when the output FIFO is full,
which bounds prefetch to the FIFO plus two lines.

Each translation carries out_of_range when the page number is at or above pool_pages,
or when the line's read returned an error. Lines of a queue entry are dropped when that
entry retires. Two descriptors never share a line, even for the same sequence, so a block
table that the host has just grown is always read fresh.

Appends and hazards
-------------------

An append chunk enters the pending-append table before its kvapp command is pushed. The
table (bmb_sched_pend) has 16 entries of a physical page and an 8-bit count. A chunk adds
4 per token to the entry that already holds its page, or to a free entry, and the entry
index goes to kvapp as the write tag of that page. kvapp writes each token as four
bursts (K row, K scale, V row, V scale), and every B response with source SRC_KVAPP takes
one off the entry named by its tag. The scale writes are single beats with a 2-byte
strobe. Adds stop while an entry's count is 224 or more, so a chunk never overflows it.

A K step reads its page only when the staged translation hits no entry. Lookups see the
registered counts only, so an entry that empties in a cycle still blocks for that cycle.
The V half of a D = 128 page is not checked again, because no chunk step can come between
a page's K and V steps. Because steps issue strictly in program order, every entry
present when a read is checked belongs to the same or an earlier descriptor. One entry
per page, shared between descriptors, is therefore enough, and a later descriptor's
append can never block an earlier read (DR-1, R2-1).

For example, descriptor A appends position 16 and reads page 1, and descriptor B of the
same sequence then appends position 17. A's chunk enters page 1, and A's read waits for
the four B responses of A's writes. B's chunk enters page 1 only after A's read has
issued, and B's writes wait for that read to return (the rule below), so A reads exactly
its own append.

The write-after-read rule covers the opposite order. When a descriptor arrives, bmb_sched
notes which queued entries hold the same seq_id. Those are older, because descriptors
arrive in queue order. ``o_war_clear[q]`` is low while any of them still has a read in
flight, counted from the segment push in sched to the last beat in rdma. kvapp requests
quantizer rows and issues writes for entry q only while it is high. By the time kvapp
holds a chunk of q, every older descriptor has issued its last read, so the rule can hold
the chunk back but never starve it. Two appends to one token slot are written in
descriptor order, so the later value stays.

kvapp takes one chunk command at a time. Its request side asks the quantizer for the
chunk's rows (K then V of each token) as soon as the slot is READY and the rule above
allows, while its write side drains the previous chunk with both page addresses worked
out. A row burst is requested only once its first quantized beat is waiting, so wdma is
never held by data still in the quantizer. A desc_end command reports the descriptor's
appends done to cmdq after every earlier write has been accepted by wdma.

Descriptor queue and retirement
-------------------------------

bmb_cmdq keeps up to 16 descriptors. Fetch runs while ENABLE is set, the ring is not
empty and an entry is free, and each fetch is a 2-beat read written beat by beat into
the descriptor store. Entries are allocated, land, are handed to sched and retire in
ring order, so five counters describe the queue. RING_HEAD follows the oldest entry whose
fetch has not returned. A fetch error discards that entry and every later one, stops
fetching and sets FETCH_STOPPED.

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

The error handling is only partly built. What the RTL does today is this:

- A malformed descriptor gets status MALFORMED, reads and writes nothing, and completes.
- A translation marked out_of_range reports PAGE_RANGE once for its descriptor, and
  sched uses physical page 0 in its place. The descriptor then runs to completion with
  meaningless outputs. Note that an out-of-range page in an append range is also
  replaced by page 0, so the append writes into physical page 0 of the pool.
- A block-table read error marks the line, so its translations report PAGE_RANGE rather
  than READ_ERROR.
- A descriptor fetch error stops the ring as described above.

Sequence abort is not built. ABORT_SEQ and ABORT_CTRL are plain registers, SEQ_ABORT is
never set and ERR_STATUS reads 0. Read errors on slot bursts and write errors on norm and
kvapp bursts are not reported, so READ_ERROR and WRITE_ERROR never appear in a record.
Pending-append entries are never withdrawn, because every issued append is written. The
slot pool's cancel port and the retirement rule above are the parts of the abort scheme
that are in place (DR-5, DR-6).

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
   * - Read beats per page (K, V, scale line)
     - 64 + 2
     - 128 + 2
     - RTL
   * - Read bursts per page
     - 4 + 1
     - 8 + 1
     - RTL
   * - Array cycles per page, any R up to 16
     - 64
     - 128
     - RTL, 16 cycles per slice job
   * - smax cycles per page (4 scores per cycle)
     - max(4R, 39)
     - max(4R, 39)
     - Measured
   * - smax, first score read to P buffer full
     - 4R + 35
     - 4R + 35
     - Measured
   * - norm cycles per tile (8 lanes, one word in 4 cycles)
     - 8R
     - 16R
     - RTL, plus the LSE burst
   * - Quantizer cycles per row (two passes)
     - 8
     - 16
     - RTL
   * - Append, write beats per token
     - 6
     - 10
     - RTL

The floor of 39 cycles in smax comes from its row state. Row r of a page may not enter
while row r of the page before is still in the pipeline, so a page of few rows still
takes 39 cycles. Both D have at least 64 array cycles per page, so this never limits the
array.

At D = 128 the port needs 130 cycles per page and the array 128, so the port sets the
pace. At D = 64 with 16 rows the port needs 66 cycles, the array 64 and smax 64, so smax
has no slack there and must run without bubbles. 24 IDs of 16 beats keep 12 KB in
flight, against the 9.6 KB that 300 cycles of read latency needs at 32 bytes per cycle.
The read-port target of the specification (decode, D = 128, G = 8) is measured by the
top-level tests, and the README gives the figure.

Because tiles do not overlap, smax gets only D / 2 cycles of cover at each end of a
tile. At the start, PV(0) has only QK(1) in front of it, and at the end PV(n - 1) has
only PV(n - 2). Counting from the stages above, with about 6 cycles from the last QK row
to a full score bank and about 5 cycles of scale reads, each of the two waits is roughly
5R + 29 - D / 2 cycles when that is positive. That is about 75 cycles at D = 64 with 16
rows and about 45 at D = 128 with 16 rows, while at D = 128 with 8 rows (the decode case
at G = 8) it almost vanishes. These figures are estimates from the stage counts, not
measurements.

norm adds a second boundary cost. It handles one tile at a time. It takes the tile's row
states from smax only after it has written the previous tile, and smax starts no page of
the next tile until its rows have gone to norm. With alternating accumulator halves this
costs nothing while norm's 8R or 16R cycles per tile stay below the array time of a tile.
A two-page tile with 16 rows is at that limit, so runs of one-page tiles with many rows
can be held back by norm.

Protocol models
---------------

The read reorder and the append hazards were model-checked with rumur before the RTL
was written. ``make model`` compiles both models and runs each with a five-minute limit.
Each must report no error.

.. code-block:: text

   make model BUILD=build

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Model
     - What it checks
     - Size
   * - bmb_messages
     - Message level. Slots, read IDs, out-of-order read return, memory that serves
       reads and writes in any order, the pending-append count per page, the
       write-after-read rule, and read errors that abort a descriptor with cancelled
       slots. It asserts that no consumed page read returns stale or early data, that a
       slot has one owner, that everything is free at the end, and that every item
       completes.
     - Two descriptors of one sequence, two pages, five items, two slots, two IDs.
       852 states in the last run.
   * - bmb_issue_pipeline
     - Cycle level. The sched issue path as a two-stage pipeline, with appends entering
       the table in the allocate stage while an earlier read waits in the issue stage.
       It checks the same data and completion properties.
     - Two descriptors appending to and reading one page, four items, two slots, two
       IDs. 11 states in the last run.

The pipeline model found that a pipelined issue path livelocks with one shared count
per page. A appends position 16 and reads page 1, B appends position 17, and B's entry
is made while A's read still waits in the issue stage. A's read then waits for B's
append, which waits for A's read. With entries kept per descriptor, and a read waiting
only for its own and earlier descriptors, the model passes. The RTL avoids the problem
the other way round. Its sequencer is not pipelined in this sense, because a chunk's
entry is made in the chunk's own step, which cannot fire before the earlier read step.
It keeps one shared entry per page, which is the scheme of the message model. The
message model also fixed that an append whose descriptor is aborted withdraws its entry,
which belongs to the abort work that is not built yet.

Both models leave out burst splitting and scale lines (one read per item), the D = 128
split into K and V slots, translations and the walker, the QK and PV interleave of the
array, the shared quantizer, and retirement. They check one sequence only, since
different sequences never share a page.
