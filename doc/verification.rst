Verification
============

The engine is checked against one transaction-level reference model written from the
Interface and Numerics sections. The model (``dv/model/bmb_refmodel.py`` on top of
``dv/model/bmb_numerics.py``) processes descriptors in ring order and gives every output
byte, log-sum-exp value, appended byte and completion record bit for bit. The testbench
compares the engine's writes with it, so a test passes only if every byte the engine
writes is expected and every expected byte is written. The model takes each descriptor's
KV_FORMAT for every page it appends to or reads, with the E4M3 quantizer, the FP8 decode
against the token exponent and the exponent adds of Numerics. For INT4 pages it runs the
group encode of Numerics, INT4 encode, on every appended row, writes each token's rows,
scales and sub-scales at the addresses of Interface, INT4 pages, and decodes a page into
the products g x q that the array loads.

For a sparse descriptor the model cuts the tiles as Interface gives, finds c for each
tile, reads the summary table and summary pages as memory holds them when the
descriptor runs, scores every candidate from the tile's quantized query rows, ranks the
keys and attends over the selected pages in rank order and then the window pages. It
applies the summary appends of every earlier descriptor and of the descriptor itself
before it scores, so appended summaries are seen exactly as the ordering rules make
them visible. The model also gives every read a sparse tile must make, as below.

When a case injects errors or the host aborts a sequence, the model also decides every
completion status from the rules of Errors and abort. Where the rules leave the outcome to
timing, it gives the set of allowed statuses. A host abort written while a descriptor of the
sequence may already have completed allows OK and ABORTED, and a later descriptor that reads
the failing beat itself allows READ_ERROR and ABORTED. An append whose block table puts more
than 16 of its tokens on one page, counted as the limit of Repeated append pages counts
them, allows OK and PAGE_ALIAS, and for OK each slot must end with the last token of
the append that the slot holds in position order. The testbench then checks that the
record's status is in the set and, when it is OK, that every output of that descriptor is
bit-exact.

Top-level testbench
-------------------

The testbench in ``dv/tb`` is class-based SystemVerilog run in Verilator with assertions
on and random initial state. A Python host model (``dv/model/gen_case.py``) builds each
case from a JSON file in ``dv/tests/cases``: the descriptor ring, block tables with random
page placement, KV pages and scale lines, queries and append rows. It runs the reference
model and writes the initial memory, the expected bytes and the expected page reads.
A descriptor's ``kv_format`` is ``int8`` (the default), ``fp8`` or ``int4``, and
``kv_format_raw`` writes the field as given, 3 included. The host writes a sequence's pages
in the format of its descriptors, as Gaussian rows it quantizes with a scale per
token, and a case that mixes formats on one sequence needs ``allow_mixed_format``. For FP8
pages ``fp8_bytes: uniform`` draws every byte code with equal chance under random scales,
``fp8_exp_sweep`` gives token t of each page the largest exponent field t mod 15 + 1,
``fp8_exp_random`` gives every K and V row an absmax of 448 x 2^-k with k drawn from 0 to
14, so token exponents 1 to 15 come up at random, and ``fp8_special`` plants each listed
byte once in the K half and once in the V half of every page.

The host quantizer for INT4 pages is written apart from the engine's encode, in floating
point. It takes g = ceil(15 a / A) for each group of 32 elements, the BF16 value of
A / 105 as the token scale and the nearest q, clipped to 7. ``int4_group_spread`` scales
the groups of a row apart by up to the given number of binades, so that the sub-scales
spread below 15. ``int4_specials`` plants each listed kind in a token of its own in the K
half and in the V half of every page the host writes, away from appended tokens and
inside the context where the page has room:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Planted token
   * - ``minus8``
     - One to three nibbles of 8 (q = -8) in a group whose sub-scale is not 0
   * - ``g0``
     - A sub-scale of 0 over nonzero nibbles
   * - ``g15``
     - A sub-scale raised to 15 in a group that had less
   * - ``zero_scale``
     - A token scale of 0x0000 over nonzero nibbles and sub-scales

At D = 64 the unused bytes 16 to 31 of every sub-scale block the host writes hold random
bytes, which a read must ignore. ``int4_app_rows`` replaces the Gaussian append rows of a
descriptor by rows built for the encoder, whose group 0 holds the row absmax A. With
``ties`` up to eight elements of every other group fall exactly halfway between two values
of q. With ``boundary`` the absmax of every other group is exactly k x A / 15, or in about a
quarter of them the next BF16 value above, which takes g = k + 1. INT4 sequences take pools
of their own under ``shared_pool``, with pages of 16 x D bytes and side entries of 128
bytes. The pool of an INT8 or FP8 sequence that a descriptor reads as INT4 keeps pages of
32 x D bytes and takes side entries of 128 bytes, which leaves room for both layouts.

A case can set block-table entries after the random placement, out of range with
``bad_entries`` or to a chosen page with ``forced_entries``, which takes a page number
(``page``) or the page of another logical page of the sequence (``like``).
``physical_pages`` gives a sequence's physical pages in logical order before the others
are drawn, and can set the size of its pool. Pools above 65,536 pages draw their free
pages one at a time, so that pools of 2^29 pages stay cheap to set up. ``scale_misalign``
adds the given number of bytes to a descriptor's scale_base (64 makes an INT4 descriptor
malformed). A case can also make the completion ring smaller than its descriptor count
with ``cpl_size``, so the engine finds the ring full and must hold retirement until the
host moves CPL_HEAD. With ``ring_size`` at or below its descriptor count the descriptor
ring wraps. The host then reads RING_HEAD over APB and writes descriptor k into entry k
mod RING_SIZE only once RING_HEAD has passed the entry's previous descriptor, which keeps
at most RING_SIZE - 1 descriptors outstanding. RING_TAIL advances modulo RING_SIZE, and a
RING_HEAD that moves back or lags the records received fails the run. Such a case takes no
ring error. A scripted RING_TAIL (``first_tail`` and the ``tail`` actions) is then only
the limit up to which the host posts, so the real tail at a host action is at or below the
one the model plans with, and the statuses it allows can only be wider. The ring index of
a record and ERR_INDEX are taken as the entry, the descriptor's place in the case modulo
RING_SIZE, because the descriptor lies at ring base + 64 x index. One entry holds many
descriptors, so ERR_INDEX passes when it is the entry of any error the model allows with
that code and seq_id, and the record of one of those descriptors must not contradict it.

A descriptor with ``top_k`` and ``local`` is sparse. Every sequence with a sparse
descriptor, or with one that sets ``summary``, gets a summary table and one summary page
per 16 of its pages, drawn from its own pool apart from its KV pages. The host writes the
summary row of every page it filled itself, the mean of the page's K rows, quantized as
the engine quantizes an INT8 K row, unless the sequence's first descriptor sets
``sum_host`` false. Every SUMMARY append carries the mean rows of the pages it completes in
its payload. Four options reshape the summaries of a descriptor against its own queries:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Option
     - Summaries
   * - ``plant``
     - The listed candidates, or a number of random ones, get a row along a direction
       that every query row of the descriptor scores positively, 24 log2 units above
       every other candidate, so they must be selected
   * - ``saturate``
     - A quarter of the candidates, at least two, score 600 or 9,000 log2 units, high
       and low in turn, so that their keys clamp
   * - ``tie``
     - The entries ranked around the selection boundary of the first tile with
       candidates take the boundary entry's row, so their keys are equal and page order
       decides
   * - ``zero_summary``
     - The listed pages get an all-zero row

``bad_summary_entries`` writes summary-table entries out of range, and a fault can name a
beat of a summary page, its scale beat, a summary-table beat, or the write of a summary
row or of its scale. A random case turns a share of its sequences sparse with ``sparse``,
which draws top_k and L per descriptor.

A case can insert ``fill`` malformed descriptors (G = 0, on 256 sequences of their own) at
one place in its list. They take ring entries and records and nothing else, which makes
rings of 65,536 entries cheap to wrap.

With ``same_out`` a descriptor takes the output rows and log-sum-exp values of an earlier
one. ``out_shift`` moves both buffers of the later descriptor by a multiple of 8 of its own
rows, which keeps the log-sum-exp pointer 32-byte aligned, and ``out_room`` (also a multiple
of 8 rows) leaves free rows before and after the buffers of the earlier one. The generator
refuses a shift that leaves the earlier buffers and their room, because the shifted buffers
could then cover query rows or append sources that the engine reads. Two descriptors may write the same byte, as a rolled-back append does when the next step
of a sequence appends at positions the step before it already wrote. The model then
gives the later descriptor's value as the exact one and the earlier value as a prior
value of that byte (``P`` lines in ``cond.hex``). A write of either value is accepted as
it happens, and at the end the last value written must be the later one. Bytes of a
descriptor that cannot complete OK may take any value, so they conflict with nothing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - AXI memory
     - Read latency uniform over a range (150 to 300 cycles by default), return out of
       order across IDs with interleaved beats, random RVALID gaps, backpressure on AR, AW
       and W, and random B delay. By default every R beat comes from a ready burst picked
       at random. ``+rswitch`` gives instead the chance in percent, after each beat of an
       unfinished burst, that the next beat is picked so, and otherwise that burst goes
       on, so ``+rswitch=0`` returns every burst whole. With ``+fault_hold`` a released
       burst still goes first, even part way through another. W beats are taken before
       their AW as readily as after it, and a burst gets its B only once it has both its
       AW and its last W beat. With ``+aw_waits_w`` AWREADY stays low until the memory
       has seen WVALID of the same burst, which the AXI4 write dependencies allow a slave
       to do, and the other knobs still apply. WREADY can also be held low for long
       stretches (``+whold`` gives the longest stretch in cycles and ``+whold_pct`` the chance per
       cycle that one starts, 1 % by default). A case can make one beat answer SLVERR
       or DECERR, on every read of it or on the first n. The beat is named by address, so the error
       lands at its index inside whatever burst covers it. A write whose burst covers a
       chosen beat gets an error B and does not land in memory. For an appended INT4
       token that beat can be its K or V sub-scale beat (fault kind ``app_sub``). With
       ``+fault_hold`` a read burst or a B response that carries an error waits in the
       memory until the host gives the cycle it may go, and a released read burst then goes
       first and without gaps. The B of a write into the K or the V sub-scale block of an
       INT4 side entry waits ``+bdelay_ksub`` or ``+bdelay_vsub`` cycles beyond its random
       delay, so that one sub-scale write is the last of its token to complete
   * - APB driver and host
     - Programs the rings, raises RING_TAIL at once, in steps, at scripted points or as RING_HEAD
       frees entries of a wrapping ring, services
       the interrupt and checks every completion record (seq_id, ring index, status in the
       allowed set, zero flags and reserved bytes). It runs the case's host actions (ABORT,
       CLEAR, both bits, checks of ABORT_CTRL, of the registers, of ERR_STATUS or of the
       records received, a clear of ERR_STATUS, a pause with ENABLE clear, a check that
       STATUS.IDLE is 0 while a posted record is missing, a reset) when a
       record count, a cycle, a delay after the previous action, idle or, for an ABORT, the
       AR of a faulting read is reached. Every APB access must complete without a wait
       state. An
       ABORT marked ``check`` is followed by a read of ABORT_CTRL, whose PRESENT, FULL and
       COUNT must match the host's own view of the set. It restarts the rings after a ring
       error as Ring errors describes and checks ERR_STATUS, ERR_INDEX, INT_STATUS and
       STATUS.FETCH_STOPPED on the way. With ``keep_errors`` it clears ERR_STATUS and
       INT_STATUS only after the restart, and both must have kept their values over it.
       A record whose own write failed still counts for SEQ_ABORT when every status the
       model allows it stops its sequence. The run ends when every record is in and IDLE is
       set
   * - Scoreboard
     - Checks every strobed byte of every W beat. Bytes of descriptors that complete OK for
       certain are checked as they are written. Bytes of a descriptor whose status is open
       are checked at the end, only if its record says OK. Output rows, log-sum-exp values
       and appended slots of an aborted descriptor may take any value or stay unwritten, and
       every other byte must be exactly as expected
   * - Monitors
     - At most 24 reads outstanding, no descriptor fetch of an entry at or past RING_TAIL,
       every R beat for an open ID, every KV-pool beat read exactly as often as the tiles
       of the descriptors that complete OK need (summary pages included) and at most once
       per tile for an aborted one, none other, the scoring and attention phases of
       sparse tiles in program order (below), no read or write of a page whose
       block-table entry is out of range, no block-table beat past the last page, the
       block-table beats of each table as the walker rule allows (below), no read of a beat
       with an append write still waiting for its B (DR-1), no write to a beat with a read
       outstanding, no appended row of a descriptor that completes OK on AW while a page or
       scale read that only earlier descriptors of its sequence make is outstanding,
       completion records in ring order and only after the B of every
       write of their descriptor and the data of every read that only their descriptor or
       an earlier one can have issued, AXI burst rules, no gap between the W beats of a
       burst, no read of the Q rows or append source of a malformed descriptor, RREADY and
       BREADY high out of reset, nothing accepted or driven during reset. A W beat that
       comes before its AW waits in the monitor until the AW gives its address, and is
       then checked as any other. It keeps its own cycle, so a PAGE_RANGE or PAGE_ALIAS
       record sent ahead of its AW starts its abort bound (below) at its W beat. The log
       counts the write bursts whose W came ahead of their AW
   * - Sequence rules
     - Once a record of a sequence carries PAGE_RANGE, PAGE_ALIAS, READ_ERROR, WRITE_ERROR or
       ABORTED, no later descriptor of it completes OK until the host clears it. A
       descriptor whose fetch returned after the host's ABORT of its sequence must not
       complete OK
   * - Aborts
     - The monitor takes each ABORT and CLEAR from APB, and each read error at its RLAST and
       write error at its B. From cycle 8 of the event until the CLEAR, the descriptors it
       aborts may have at most 5 AR and 64 + 16 + D / 32 write beats on AW between them, as
       Interface, Abort latency, gives. A descriptor whose fetch completed in the cycle of
       the ABORT or later reads no Q row or append source and writes no output row or
       log-sum-exp value. Requests are attributed by address: pages, scale lines, block
       tables and scale writes to their sequence, and Q rows, append sources, outputs and
       appended rows to their descriptor when only one descriptor has them. A record with
       PAGE_RANGE or PAGE_ALIAS starts the same bound from its W beat (below)
   * - Reset
     - ``+reset_at`` or a host action resets the block in mid-traffic, checks the ports during
       reset and an APB access in the first cycle after it, then runs the whole case again.
       A host reset can wait for a point of the traffic (below)
   * - Watchdog
     - A run fails after a set number of cycles without any AXI handshake (20,000 unless
       ``+watchdog`` sets it). The failure gives the transfers still open and the valid
       and ready levels of AR, AW and W. The log gives the longest stretch without one

The monitor also counts the block-table beats read from each table (ARLEN + 1 per AR
inside it) and compares the count at the end with the sum the model gives for the
descriptors on that table. A descriptor's walk jobs are its append range and the page
range of each tile that has pages. A sparse tile with candidates has instead a job over
its summary pages on the summary table, one single-page job per selected page and the
range of its window, and summary appends add a job over the summary pages they write.
Summary tables are counted as tables of their own. When its jobs touch at most four
lines of 16 entries, of either table, the model expects every beat that holds a page of
a job exactly once. With more lines it expects each such beat at least once and at most
once per job that needs it. A descriptor whose last tile has a scoring phase, and the
next descriptor in the ring when it is well formed and of another sequence, get the
bound of more lines, because the planner may run the second one's jobs between the first
one's (Design, Block-table walker). A malformed descriptor adds nothing. For an aborted
descriptor, or one whose record write failed, only the context bound applies, so it adds
nothing to the lower limit and lifts the upper one. A table is therefore checked exactly
when every descriptor on it completes OK within four lines and no pair of this kind is
on it. Each result line shows the count and the expectation beside ``util=``, as
``bt_beats=12/12`` for an exact check, ``bt_beats=30/24-31`` for bounds and
``bt_beats=14/12+`` when an aborted descriptor left only the lower one. For example a
decode at ctx_len = 3000 appends on line 11 and reads lines 0 to 11, which is more than
four lines, so it may read the beat of its appended page twice and is checked against 24
to 25 beats.

Sparse tiles are checked at the ports in the form of TOPK-4. For each tile with
candidates the model lists every summary page it scores (its 16 x D bytes and the
32-byte beat of its K scales) and every selected and window page, once each, among the
page reads that the monitor's read count takes (``KV`` lines of ``reads.txt``). So the
monitor fails a run in which a beat of a page or summary page is read more or less often
than the tiles that list it need, or a page that no tile lists is read. A tile without
candidates is listed as a dense tile. ``SUMPAGE`` lines name every summary page with its
data and scale addresses, and the monitor counts their beats as INT8 for the FP8 and
INT4 cover points whatever the descriptor's format. ``SELECT`` lines give c, the last
page and the selection of each tile, and when the case loads, the testbench checks c,
the last page and the number of selected pages, min(top_k, c), against its own reading
of the descriptor fields. ``KEYS`` lines mark the tiles with a tie at the selection
boundary or a clamped key, for the cover points.

The monitor also follows the phase order of each sequence. A read of summary page 0
starts the scoring phase of the sequence's next tile with candidates, and the first read
of the tile's first selected page marks its attention phase. Program order puts S(n)
after A(n - 2), and after the last attention phase of an earlier descriptor of the same
sequence (TOPK-1). A run fails when S(n) starts before the first page read of A(n - 2),
or before that of A(n - 1) when tile n - 1 belongs to an earlier descriptor of the
sequence. A scoring phase that starts before A(n - 1) of its own descriptor is the hoist,
which the cover point ``sparse_s_hoisted`` counts. The check is made only where the order
shows at the ports. It leaves out a tile whose first selected page an append of the case
writes, because that read may park, sequences with a descriptor that may not complete
OK, and a sequence from its first abort or error on.

A host ABORT aborts every descriptor of its sequence that is in flight, so every request
of the sequence counts. An error aborts the descriptor that issued the failing burst and
the later ones of its sequence, and at the ports that descriptor is known only when the
burst belongs to one descriptor. Otherwise we take the latest descriptor of the sequence
that was in flight when the burst was issued and did not complete OK. From there, a
request of one descriptor counts when that descriptor is this one or later, and a request
of the whole sequence counts only when no earlier descriptor of it is in flight. This
never counts a request that an unaborted descriptor may have made. Because it needs the
completion statuses, the bound of an error is judged at the CLEAR, a reset or the end of
the run, and that of a host ABORT at once. PAGE_RANGE and PAGE_ALIAS have their cycle 0
inside the engine, before the failing descriptor's record. The monitor takes the W beat of
that record as a late stand-in for cycle 0, so from 8 cycles after it the later descriptors
of the sequence may still have at most the 5 reads and the write beats above. The failing
descriptor has finished by then, so its own requests are checked only by the assertion on
bmb_sched's burst stage.

The host action ``registers`` waits until every posted record is in and IDLE is set, then
checks the register rules of Interface with the engine enabled. Every register reads its
expected value, and the ring bases and sizes, written with all ones, keep their values
because ENABLE is 1. Writes of all ones to the read-only VERSION, STATUS, RING_HEAD,
CPL_TAIL and ERR_INDEX change nothing, CTRL written with all ones reads 1 and leaves
RING_HEAD and CPL_TAIL alone, and a write to ERR_STATUS with bit 31 clear keeps the
record. ABORT_SEQ keeps bits 15:0 of a write of all ones, and
a write of ABORT_CTRL with bits 1:0 clear leaves the aborted set alone. A write of 0 to
INT_STATUS clears nothing. With INT_ENABLE set to each bit alone, to all ones (read back
as 7) and to 0, ``o_irq`` must be the OR of the enabled INT_STATUS bits two cycles later.
Reads and writes of the unmapped offsets 0x00C, 0x050, 0x0A4 and 0xFFC must answer
PSLVERR and change no register.

A case directory holds the initial memory, the exact bytes (``expect.hex``), the bytes whose
check depends on a status (``cond.hex``), the appended bytes the host restores before a CLEAR
(``rewrite.hex``), the allowed reads, the faults and the host actions, all written by
``dv/model/gen_case.py`` from the JSON case.

Tests
-----

The top-level tests are listed in ``dv/tests/tests.txt`` with their seeds and memory
settings. Each runs one case.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - What it covers
   * - decode_ctx1, decode_ctx16, decode_ctx17, decode_ctx3000
     - Decode at the context lengths of the corner-case list and a long context
   * - four_sequences
     - Four sequences interleaved in the ring
   * - four_sequences_bp
     - four_sequences with RVALID gaps, AR and W backpressure and B delays of up to 60
       cycles
   * - prefill_causal, short_prefill
     - Chunked prefill with three or more tiles under the causal mask, and short contexts
       (DR-7)
   * - prefill_causal_fast
     - prefill_causal with read latency of 1 to 4 cycles, RVALID gaps, heavy W backpressure
       and B delays of up to 5 cycles
   * - short_prefill_ramp
     - short_prefill with RING_TAIL raised in steps of one to three descriptors, read
       latency of 5 to 30 cycles and AR backpressure
   * - window_masked
     - A sliding window that leaves rows fully masked (zeros and the empty mark)
   * - window_masked_bp
     - window_masked with RVALID gaps, W backpressure and B delays of up to 20 cycles
   * - mixed_dims
     - D = 64 and 128 with G = 1, 8 and 16 back to back
   * - mixed_dims_fast_mem
     - mixed_dims with read latency of 1 to 8 cycles and RVALID gaps
   * - mixed_dims_bp
     - mixed_dims with RVALID gaps, AR and W backpressure and B delays of up to 100 cycles
   * - append_new_page, append_new_page_bp
     - Appends that open a new page, the second run with latency of 1 to 8 cycles and slow B
       responses
   * - append_grown_table, append_grown_table_fast
     - The block table starts without the entry of the next page. The host writes it while
       earlier steps of the sequence that read its line are in flight, then posts the
       append that opens that page
   * - zero_k
     - All-zero K tokens with scale 0
   * - decode_ctx1_bp, decode_ctx16_bp, decode_ctx17_bp, zero_k_bp
     - The corner cases above with latency of 1 to 8 cycles and backpressure
   * - one_page_b2b
     - Back-to-back one-page descriptors with different queries (DR-2, DR-3)
   * - one_page_b2b_ramp
     - one_page_b2b with RING_TAIL raised in steps of one to three descriptors, W
       backpressure and B delays of up to 100 cycles
   * - same_seq_dr1, shared_page_steps
     - Two steps of one sequence on a shared page with slow B responses (DR-1 and the
       livelock case of the second review)
   * - same_seq_dr1_ramp
     - same_seq_dr1 with RING_TAIL raised in steps of one to three descriptors, read
       latency of 1 to 40 cycles and B delays of up to 300 cycles
   * - shared_page_queue
     - The shared-page steps of R2-1 with slow B responses and three decodes of other
       sequences queued behind, whose reads a sequencer that runs ahead can issue while
       the shared page waits
   * - prefill_chunks_d128
     - Two causal prefill chunks of one sequence at D = 128, the second appending 32
       tokens (R2-6)
   * - prefill_long_context
     - Causal prefill chunks of 32 and 24 tokens over contexts of 63 and 64 pages, so 8
       and 3 tiles walk the same four lines of block table and must read each beat once
       (16 beats in all, against 90 with a two-line cache)
   * - empty_tiles_qbuf, empty_tiles_qbuf_fast
     - Eight groups of five one-tile decodes at D = 64, 128 and mixed, where the third
       and fourth tiles see no key (W = 10, ctx_len = 100, q_pos = 200) and sit between
       paged tiles on the alternating Q buffers (DR-3). The write port is held for long
       stretches with slow B responses, so norm cannot finish the first tile's outputs
       while the later tiles are loaded. In the last four groups the second and fifth
       tiles are small, so the fifth tile's pages often arrive before the first tile's
       outputs are written. A second run has read latency of 1 to 8 cycles, so reads
       run far ahead
   * - empty_tiles_window, empty_tiles_window_hold
     - Six groups around the Q-buffer case of RV-17. Three are five one-tile decodes
       as in empty_tiles_qbuf, without appends, at D = 128, D = 64 and mixed. In one
       group a single descriptor holds two paged tiles and then the two tiles without
       pages, which puts the fewest norm commands between the tile norm writes and the
       next paged tile. In the other two (D = 64 with 16 rows, D = 128 with 9 rows) the
       paged tile before the empty ones reads the page that its own descriptor appends
       to and waits for slow B responses, so the next paged tile's page is read ahead
       and sits in its slot when that tile's last PV runs. Read latency of 1 to 8
       cycles and long WREADY holds, and in the second run 1 to 40 cycles with W
       backpressure
   * - empty_tiles_run_ahead
     - Eight groups of the append form above, where the paged tile before the two empty
       ones has 9, 12 or 16 rows at D = 64 and 16 rows at D = 128, with one to sixteen
       query tokens per tile. Its appended page waits for B responses of up to
       3,000 cycles, so the next paged tile's page is read thousands of cycles ahead
   * - empty_tiles_first, empty_tiles_first_fast
     - A ring that starts with two tiles without pages (D = 64 and D = 128 with 16 rows)
       before a paged D = 128 tile, so the first paged tile on Q buffer 0 finds the
       empty tile's fill there before any QK has used that buffer. Later a
       decode of 16 empty rows sits between two paged tiles. The second run has read
       latency of 1 to 8 cycles
   * - empty_tiles_long_run, empty_tiles_long_run_slow
     - Long runs of tiles without pages: 16 in one descriptor at D = 64, then four
       16-row tiles at D = 128, descriptors whose paged first tile is followed by empty
       ones (D = 64 with 4 rows per token, D = 128 with 9 rows), one with appends, and
       a descriptor of three empty tiles at the end of the ring. With read latency of 1
       to 8 cycles, W backpressure and long WREADY holds, and with the default memory.
       reset_empty_tiles runs the same case with a reset in mid-traffic
   * - malformed
     - Malformed descriptors among good ones
   * - malformed_limits
     - The malformed limits not in malformed: ctx_len 0 and 32,769, misaligned out_ptr,
       lse_ptr, bt_ptr, app_ptr and scale_base, and flag bit 7, beside the legal edge
       app_count = ctx_len with G = 16. A sequence aborted by the host before it is posted
       has a malformed descriptor, which must complete MALFORMED, then good ones, which
       complete ABORTED. No malformed descriptor may read its Q rows or append source, and
       ERR_STATUS must stay clear
   * - reg_access
     - The host action ``registers`` (above) at two idle points of a run with rings of
       65,536 entries and records, one PAGE_RANGE descriptor and the ABORTED step behind
       it, so SEQ_ABORT is pending and ERR_STATUS holds a record during the checks. STATUS
       read right after the second RING_TAIL write must not show IDLE
   * - append_rewrite, append_rewrite_fast
     - Rolled-back appends. A decode step appends position 39 and the next step of its
       sequence appends it again, and after a step that appends 40 and 41 two more steps
       write each of them again. A causal
       D = 128 prefill appends 32 to 47, the next chunk rolls back to 32 to 39, and two
       more steps rewrite 40 to 47. Every step must read its own tokens and the memory must
       end with the last value of each slot. The second run has read latency of 1 to 8
       cycles and backpressure
   * - ring_index_wrap
     - Rings of 65,536 entries and records with 65,539 descriptors, so RING_HEAD, CPL_TAIL,
       the ring index of the records and the fetch address all wrap once. Nine decodes of
       three sequences sit at the first three and the last six places, so three of them
       are fetched from the entries of the first three after the wrap, and 65,530 malformed
       descriptors fill the places between. Read latency of 1 to 8 cycles
   * - output_overlap, output_overlap_fast
     - Three pairs of adjacent descriptors that write one output and log-sum-exp buffer.
       Two pairs are of different sequences at D = 64, one writing 16 rows over a buffer of
       8 and one 16 over 16, and one pair is two causal D = 128 prefill chunks of one
       sequence. Each buffer must end with the later descriptor's values
   * - output_overlap_inside, output_overlap_inside_fast
     - Four pairs in which the earlier buffer starts before the later one and ends after it,
       for outputs and log-sum-exp values alike: two pairs of different sequences (D = 64
       and D = 128) and two of one sequence (decode steps with G of 16 and then 4, and causal
       D = 128 prefill chunks of 32 and then 8 rows). Each earlier descriptor has the longer
       context, so the later one is ready first where the sequences differ. Three of the later
       log-sum-exp buffers fill only part of a beat. The overlap must end with the later
       values and the rest of the earlier buffer with the earlier ones
   * - output_overlap_partial, output_overlap_partial_fast
     - Five pairs with a partial overlap. In two the earlier buffer starts first and ends
       inside the later one, and in three the later buffer starts first and ends inside the
       earlier one, with pairs of different sequences and of one sequence in both groups. In
       the first pair (G = 12) the earlier log-sum-exp values end half way through a beat that
       the later descriptor writes whole. The first test of each case runs with the default
       read latency, the second with 1 to 8 cycles, and both with R and W backpressure and
       random B delays
   * - enable_pause
     - The host action ``pause``: with the engine idle after three descriptors, the host
       clears ENABLE and posts the other six, and for 3,000 cycles no AXI request may appear
       and RING_HEAD may not move. The ring bases written while ENABLE is 0 must read back,
       and the 0 to 1 change of ENABLE must set RING_HEAD and CPL_TAIL to 0 before the host
       posts the six again from the new ring start
   * - stall_read_latency, stall_b_delay, stall_w_hold
     - Legal stalls just under the watchdog: read latency of 19,000 to 19,600 cycles on
       decode_ctx17, and on one_page_b2b B delays of up to 19,600 cycles or WREADY held
       low for up to 18,000 cycles
   * - aw_waits_w_decode
     - One INT8 decode at D = 64 and G = 1 over a context of 21 with one appended token,
       alone in the ring, against a write slave that holds AWREADY until it sees WVALID
       of the burst (``+aw_waits_w``) and is otherwise always ready, with B delays of up to
       4 cycles. It must complete OK and bit-exact. A write master whose W stream waits for
       its burst's AW hangs here with the appended K row on AW and WVALID low, as the RTL
       of commit 12cf4b5 does, and the watchdog fails the run
   * - aw_waits_w_mix_bp
     - Three steps of four sequences at D = 64 and D = 128, decodes with one to three
       appended tokens and causal prefill chunks of 4 and 8 tokens, with SLVERR on an
       appended V row of descriptor 5. ``+aw_waits_w`` with RVALID gaps, W backpressure and
       B delays of up to 100 cycles. Descriptor 5 completes WRITE_ERROR, the next step of
       its sequence ABORTED and the other ten OK and bit-exact
   * - long_random_aw_waits_w, empty_tiles_random_1_aw_waits_w, err_random_1_aw_waits_w,
       err_random_2_aw_waits_w, empty_tiles_err_random_aw_waits_w,
       ring_wrap_err_random_2_aw_waits_w, ring_wrap_err_random_reset_aw_waits_w,
       mixed_formats_random_aw_waits_w, mixed_formats_random_reset_aw_waits_w
     - The random test named before the suffix, on a seed of its own, with its memory
       settings and ``+aw_waits_w``. The random cases draw no slave behaviour themselves,
       so the mode is given on these lines
   * - long_random
     - A long random mix with light backpressure
   * - cpl_ring_small
     - 40 random descriptors over 8 sequences with a completion ring of two records, so
       the ring is full after every record and retirement waits on the host each time
   * - queue_full, queue_full_fast
     - 48 random descriptors over 10 sequences, posted at once into a ring of 64 entries,
       with B responses delayed by up to 2,000 cycles, and in the second run by up to
       3,000 cycles with read latency of 1 to 8 cycles and W backpressure. With
       ``+queue_full`` the monitor counts the descriptor-fetch ARs, the fetches whose last
       beat has landed and the B responses of completion records. A fetch AR that leaves
       more than 16 descriptors without the B of their record fails the run, and so does
       a run in which 16 landed descriptors are never waiting at once. A B taken in the
       cycle of the AR does not free an entry for it, because AXI allows no combinational
       path from BVALID to ARVALID
   * - ring_wrap_decode
     - 32 decodes over 6 sequences through a descriptor ring of 4 entries, each entry
       reused eight times
   * - ring_wrap_prefill
     - 24 causal prefill chunks of 4 to 16 tokens over 4 sequences, each appending 4 to 16
       tokens, through a ring of 8 entries
   * - ring_wrap_two_fast
     - 40 random descriptors through a ring of 2 entries, so one descriptor is outstanding
       at a time, with read latency of 1 to 8 cycles and AR, R and W backpressure
   * - ring_wrap_cpl_small
     - 30 random descriptors through a descriptor ring of 4 entries and a completion ring of
       2 records, with read latency of 1 to 8 cycles and W backpressure
   * - ring_wrap_read_error, ring_wrap_read_error_ramp, ring_wrap_abort_reuse,
       ring_wrap_abort_reuse_ramp, ring_wrap_cpl_status, ring_wrap_set_full,
       ring_wrap_malformed
     - Read errors, a host abort with CLEAR, error records in a completion ring of two
       records, a read error into a full aborted set and malformed descriptors, all through
       wrapping descriptor rings (below)
   * - ring_wrap_abort_sweep
     - Host aborts swept across the life of a descriptor in a wrapping ring (below)
   * - ring_wrap_reset
     - Resets in a wrapping descriptor ring (below)
   * - ring_wrap_err_random_1 to ring_wrap_err_random_4, ring_wrap_err_random_reset,
       ring_wrap_err_random_3_fast
     - Random mixes with errors and host aborts through wrapping rings (below)
   * - ctx_max
     - Contexts of 32,768 tokens: a D = 128 decode with 16 rows that appends position
       32,767 and reads all 2,048 pages, a causal D = 64 prefill of the last 16 positions
       with a window of 4,096, and a short decode of a third sequence behind them
   * - throughput_decode
     - The read-port target case, which must reach 90 %
   * - throughput_decode_whole
     - The same case with every read burst returned whole (``+rswitch=0``), which must
       also reach 90 %
   * - throughput_decode_fp8
     - The same case with FP8 pages, which must also reach 90 %
   * - throughput_decode_int4
     - The same case with INT4 pages. Its read-port figure is reported against 90 % and
       misses it by design, and its token rate must reach 95 % of that of
       throughput_decode in the same run (INT4-2 of the Design review, below)
   * - decode_g16_d64, decode_g16_d128
     - Decode with 16 rows per tile, four sequences of 4,096 tokens, for the read-port use
   * - short_decode_mix
     - Twelve sequences with contexts of one to three pages, one appended token each and
       slow B responses, for the read-port use
   * - empty_tiles_random_1, empty_tiles_random_2
     - Two random rings of 48 descriptors over 12 sequences at D = 64 and 128 with G from
       1 to 16, short contexts and small windows, and half of the query positions past
       the context. About 30 % of the tiles read no page, and runs of two or more of
       them come before a paged tile four or five times per ring. Read latency of 1 to 8
       cycles, long WREADY holds and slow B responses
   * - accuracy_ci, accuracy_full
     - 200 random heads against float64 attention. accuracy_full takes all 2,000 and runs
       only under ``make accuracy``
   * - fp8_decode_d64, fp8_decode_d64_bp, fp8_decode_d128, fp8_decode_d128_bp
     - Three decode steps of four FP8 sequences at D = 64 and four at D = 128, with G of 1,
       3, 8 and 16 and contexts of 37 to 517 tokens. The _bp runs add RVALID gaps, AR and W
       backpressure and B delays, and the D = 64 one a read latency of 1 to 8 cycles
   * - fp8_prefill_causal, fp8_prefill_causal_fast
     - Causal FP8 prefill chunks at D = 64 and D = 128 whose appended tokens are read by
       their own tiles and by the later chunks and decodes of their sequence. The second run
       has read latency of 1 to 4 cycles, heavy W backpressure and B delays of up to 5 cycles
   * - fp8_mixed_formats, fp8_mixed_formats_bp, fp8_mixed_formats_fast
     - Three INT8 and three FP8 sequences at D = 64 and D = 128, interleaved in the ring
       for three steps each. The second run has backpressure and B delays of up to 100
       cycles, the third read latency of 1 to 8 cycles
   * - fp8_special_bytes, fp8_special_bytes_bp
     - Every page holds K and V bytes of zero, negative zero, the smallest and largest
       subnormals of both signs, the smallest normal, 448 and -448, and the NaNs 0x7F and
       0xFF. All-zero K and V tokens include a whole page and two appended tokens, and two
       sequences have pages of uniformly random bytes, NaNs among them. NaN bytes read as 0
       and every descriptor completes OK
   * - fp8_exp_sweep, fp8_exp_sweep_fast
     - FP8 pages at D = 64 and D = 128 whose tokens take every token exponent from 1 to 15,
       in K and in V
   * - fp8_append_ties, fp8_append_ties_fast
     - Causal FP8 prefill chunks that append 64, 48 and 16 tokens, and decodes that read
       them back. Appended elements that fall exactly halfway between two E4M3 values must
       round to even. The case generator draws the rows at random, and such ties occur
       only in rows whose absmax has the fraction 0 or 96, where 448 / absmax is exact in
       binary. On the suite's seed five rows, in K and in V, have them
   * - fp8_malformed
     - KV_FORMAT 3 with and without appends at D = 64 and D = 128, and reserved flag bit
       5 on an FP8 descriptor, among good INT8 and FP8 descriptors of the same sequences.
       They complete MALFORMED and abort nothing. The later FP8 steps of their sequences
       read the positions the malformed descriptors would have appended, and must
       complete OK and bit-exact with the host's data there
   * - fp8_v_late, fp8_v_late_fast
     - D = 128 FP8 decodes with G of 4, 8 and 16, two of the sequences with every token
       exponent. The memory adds 400 cycles to every read in the V half of a D = 128 page
       (``+vlat``), or 80 cycles over a read latency of 1 to 8. The V half of a page then
       lands after the K half of the next page, so the softmax must wait for the V slot
       before it takes the V token exponents
   * - fp8_slot_reuse
     - Long FP8 contexts at D = 64 and D = 128 with G of 1, 2 and 16 and read latency of 1
       or 2 cycles, so slots are released and allocated again at the highest rate the
       array and the read port allow, and the exponents of each slot's last tokens must
       still reach their loads
   * - fp8_one_page_b2b, fp8_one_page_b2b_fast
     - one_page_b2b with FP8 pages and two more one-page sequences with every token
       exponent, the second run with read latency of 1 to 4 cycles
   * - fp8_err_page_beat, fp8_err_page_beat_bp, fp8_err_range, fp8_abort_clear,
       fp8_abort_clear_fast
     - Read errors, out-of-range entries and a host abort on FP8 pages (below)
   * - int4_decode_d64, int4_decode_d64_bp, int4_decode_d128, int4_decode_d128_bp
     - Three decode steps of seven INT4 sequences at D = 64, with G of 1, 2, 3, 5, 8, 12
       and 16 and contexts of 16 to 519 tokens, and of six at D = 128, with G of 1, 4, 6,
       8, 11 and 16 and contexts of 31 to 413. The _bp runs add RVALID gaps, AR and W
       backpressure and B delays, and the D = 64 one a read latency of 1 to 8 cycles
   * - int4_prefill_causal, int4_prefill_causal_fast, int4_prefill_causal_slow_b
     - Causal INT4 prefill chunks at D = 64 and D = 128 whose appended tokens are read by
       their own tiles and by the later chunks and decodes of their sequence. The second
       run has read latency of 1 to 4 cycles, heavy W backpressure and B delays of up to 5
       cycles, the third W backpressure and B delays of up to 1,500 cycles
   * - int4_mixed_formats, int4_mixed_formats_bp, int4_mixed_formats_fast
     - Four INT4, two FP8 and two INT8 sequences at D = 64 and D = 128, interleaved in
       the ring for three steps each, so that the three formats are in flight together.
       The second run has backpressure and B delays of up to 100 cycles, the third read
       latency of 1 to 8 cycles
   * - int4_specials, int4_specials_bp
     - Host pages of four sequences at D = 64 and D = 128 with the planted specials of
       ``int4_specials`` (nibbles of -8, sub-scales of 0 and 15, a token scale of 0),
       beside all-zero K and V tokens, among them a whole K page, a whole V page and
       appended tokens. Every descriptor completes OK. The second run has read latency of
       1 to 8 cycles, RVALID gaps, W backpressure and B delays
   * - int4_app_ties, int4_app_ties_fast
     - Causal INT4 prefill chunks that append 48 tokens at D = 64, 40 at D = 128 and 4
       at D = 64, and one-token decodes, all with the ``ties`` rows of ``int4_app_rows``,
       then decodes that read them back. The appended nibbles must match the model's
       encode, which rounds each tie as the table product falls (Numerics, INT4 encode).
       The second run has read latency of 1 to 8 cycles, RVALID gaps, W backpressure and B
       delays of up to 100 cycles
   * - int4_app_boundary, int4_app_boundary_fast
     - The same with the ``boundary`` rows, whose group absmaxima lie exactly on
       k x A / 15 or one BF16 step above it
   * - int4_malformed, int4_malformed_fast
     - KV_FORMAT 3 with and without appends at D = 64 and D = 128, and INT4 descriptors
       whose scale_base is 64 bytes off a 128-byte line, among good INT4, INT8 and FP8
       descriptors. These complete MALFORMED and abort nothing. INT8 and FP8 descriptors
       with such a scale_base are well-formed and must complete OK. The second run has read
       latency of 1 to 8 cycles, AR and W backpressure and B delays of up to 40 cycles
   * - int4_reads_fp8_pages
     - INT4 descriptors (KV_FORMAT 2) on two sequences whose pages the host wrote as FP8,
       one at D = 64 and one at D = 128 with four query tokens. Each appends a token as
       INT4, and a second INT4 step of its sequence reads it back, among FP8 and INT8
       descriptors of other sequences. They read other addresses than the host wrote and
       must complete OK and bit-exact to the model, with the meaningless outputs that
       Interface allows for a page read in another format. No FP8 step follows them on
       their sequences, because the engine keeps no order between overlapping pages of
       different formats
   * - int4_prefill_chunks2, int4_prefill_chunks2_fast, int4_prefill_chunks4,
       int4_prefill_chunks4_fast
     - Tokens 0 to 15 of one INT4 page appended in two causal chunks of 8 or in four of
       4, at D = 64 and D = 128, so that the page's pending count can reach 96 before any
       B response returns, then decodes that append to the next page and read both back.
       B delays of up to 2,000 cycles, and in the _fast runs up to 3,000 with read latency
       of 1 to 8 cycles and W backpressure. Every descriptor must complete OK and bit-exact
       (INT4-1)
   * - int4_decode_append_readback, int4_decode_append_readback_fast,
       int4_decode_append_readback_ksub
     - One-token INT4 decode appends at D = 64 and D = 128, each read back at once by the
       next descriptor of its sequence, with or without an append of its own. The B of
       the V sub-scale write waits 2,000 cycles more than the others (600 in the _fast run,
       with read latency of 1 to 8 cycles). In the _ksub run the K sub-scale write waits
       1,500 cycles and the V one 300. A read of the page must wait for the last of the
       token's six B responses (INT4-1)
   * - int4_key_pages, int4_key_pages_bp, int4_key_pages_d128
     - Appends of 32 INT4 tokens over two pages whose numbers differ only above the INT8
       page key, 5 and 2^29 + 5 in a pool of 2^29 + 8 pages at D = 64 (a second sequence
       takes 2^29 + 6 and 6), and 5 and 2^28 + 5 at D = 128. The appends must complete OK,
       and they and the later steps that read both pages back must be bit-exact (INT4-3).
       The _bp run has read latency of 1 to 8 cycles, backpressure and B delays of up to
       300 cycles, and the D = 128 run W backpressure and the same B delays
   * - int4_zero_tokens, int4_zero_tokens_bp
     - All-zero K and V tokens appended by causal INT4 prefills and by decodes at D = 64
       and D = 128, the first eight K rows of a D = 128 prefill among them. Their zero
       nibbles, sub-scales and scales are checked in memory byte for byte, and the later
       steps read them back (INT4-4). The second run has read latency of 1 to 8 cycles,
       backpressure and B delays of up to 200 cycles
   * - int4_err_page_beat, int4_err_page_beat_bp, int4_err_subscale, int4_err_range,
       int4_err_range_bp, int4_err_append, int4_abort_clear, int4_abort_clear_fast
     - Read errors on INT4 data and sub-scale beats, write errors on appended rows and
       sub-scales, out-of-range entries and a host abort on INT4 pages (below)
   * - mixed_formats_random, mixed_formats_random_fast, mixed_formats_random_reset
     - A random ring of INT8, FP8 and INT4 sequences with appends, read and write faults,
       two host aborts and, in the third run, a reset (below)
   * - sparse_decode_d64, sparse_decode_d64_bp
     - Five decode steps of four sparse sequences at D = 64 with G of 1, 4, 8 and 16,
       top_k of 1, 8 and 32 and L of 1, 2 and 200, over contexts of 302 to 704 tokens.
       L = 200 leaves the last sequence without candidates. The _bp run has read latency of 1
       to 8 cycles, RVALID gaps, AR and W backpressure and B delays of up to 50 cycles
   * - sparse_decode_d128, sparse_decode_d128_bp
     - The same at D = 128 with top_k of 32, 1, 8 and 32, L of 1, 2, 1 and 100 and
       contexts of 130 to 1,704 tokens. The _bp run has RVALID gaps, AR and W backpressure
       and B delays of up to 60 cycles
   * - sparse_fp8_decode, sparse_fp8_decode_fast
     - Four steps of four FP8 sequences at D = 64 and D = 128 over contexts of 40 to 903
       tokens, one with random token exponents. Their summary pages are INT8. The second
       run has read latency of 1 to 8 cycles, backpressure and B delays of up to 20 cycles
   * - sparse_int4_decode, sparse_int4_decode_bp
     - Four steps of four INT4 sequences at D = 64 and D = 128 over contexts of 130 to 903
       tokens, so INT8 summary pages sit in pools of INT4 page and side-entry sizes. The
       _bp run has backpressure and B delays of up to 100 cycles
   * - sparse_c_edges, sparse_c_edges_fast
     - Two steps of seven sequences whose contexts put c at 0, at 1, below top_k, at
       top_k, at 16 (one full summary page) and at 17 and 18 (entries on a second one).
       The second run has read latency of 1 to 4 cycles, W backpressure and B delays of up
       to 300 cycles
   * - sparse_ties
     - Three steps of four sequences, three of them with ``tie`` at top_k of 4, 8 and 32
       and one whose host writes no summaries (``sum_host`` false)
   * - sparse_saturate
     - Three steps of four sequences with ``saturate``, one of them FP8, so clamped keys
       of both signs compete for the selection
   * - sparse_planted
     - Three steps of four sequences with ``plant`` (four random, the listed pages 0, 5 and
       17, six random and three random planted pages), one of them INT4
   * - sparse_prefill_chunks, sparse_prefill_chunks_fast, sparse_prefill_chunks_slow_b
     - Causal sparse prefill chunks of 48 tokens (D = 64, G = 2) and 40 tokens (D = 128,
       G = 4) over three steps each, and a dense SUMMARY prefill of 64 tokens, then
       decodes, so the summaries that each chunk appends are read by its own later tiles
       and by the later steps. The second run has read latency of 1 to 4 cycles, heavy W
       backpressure and B delays of up to 5 cycles, the third W backpressure and B delays
       of up to 1,500 cycles
   * - sparse_multi_tile, sparse_multi_tile_fast
     - Sparse descriptors of several tiles (6 tokens at G = 8, 3 at G = 16, 12 causal
       tokens at G = 3 and 7 at G = 5), so scoring phases are hoisted over attention
       phases of their own descriptor. The second run has read latency of 1 to 8 cycles,
       W backpressure, long WREADY holds and B delays of up to 200 cycles
   * - sparse_mixed, sparse_mixed_bp, sparse_mixed_fast
     - Seven sequences in INT8, FP8 and INT4 at D = 64 and D = 128, three dense and four
       sparse (one a causal prefill of 8 tokens), interleaved for three steps. The
       second run has backpressure and B delays of up to 100 cycles, the third read
       latency of 1 to 8 cycles
   * - sparse_malformed
     - top_k of 33 and 255, top_k without SUMMARY, with W above 0 and with L = 0, a
       misaligned sum_bt_ptr on a SUMMARY descriptor and on a sparse one, and flag bit
       5, among good sparse descriptors and a dense SUMMARY descriptor that appends 17
       tokens, whose summaries a later sparse step reads. The malformed ones complete
       MALFORMED and abort nothing
   * - topk1_same_seq_prefill, topk1_same_seq_prefill_fast, topk1_same_seq_mixed
     - The case of TOPK-1: two causal sparse prefill chunks of one sequence at D = 64,
       the second appending into the KV page and the summary page that the first one's
       last tile reads, with B delays of up to 400 cycles (300 with read latency of 1 to 8
       cycles in the _fast run). The _mixed run puts dense and sparse descriptors of three
       other sequences between and after them. All complete OK and bit-exact, without a
       hang
   * - topk2_c0
     - Sparse tiles with c = 0 (the early tiles of a 64-token causal prefill at L = 2,
       a context of 20 tokens at L = 2 and one of 500 at L = 40) beside sparse tiles with
       candidates. They run as dense tiles (TOPK-2)
   * - topk3_g1_20, topk3_g3_9
     - Causal sparse prefills of 20 tokens at G = 1 (tiles of 16 and 4 tokens) and of 9
       tokens at G = 3 (5 and 4), at D = 64 and D = 128, then decodes (TOPK-3)
   * - sparse_err_sum_page, sparse_err_sum_page_bp, sparse_err_sum_scale,
       sparse_err_sum_table, sparse_err_sum_write, sparse_err_sum_range,
       topk2_err_first_sumtable
     - Read errors on summary pages, their scale beats and summary-table beats, write
       errors on appended summaries and out-of-range summary-table entries (below)
   * - sparse_abort_in_s, sparse_abort_between, sparse_abort_in_a, sparse_abort_in_a_fast,
       topk2_abort_between, sparse_abort_sweep
     - Host aborts at each phase of a sparse tile, and swept across the life of sparse
       victims (below)
   * - throughput_decode_sparse, throughput_decode_sparse_s2 to _s4,
       throughput_decode_sparse_switch30, throughput_decode_sparse_switch30_s2 to _s4,
       throughput_decode_sparse_whole, throughput_decode_sparse_whole_s2 to _s4,
       throughput_decode_sparse_lowest
     - The read-port target case with top_k = 32 and L = 2 and B latency of 20 to 100
       cycles, on memory seeds 42, 1, 2 and 3 in three R return orders, and on the seed
       and order that gave its lowest figure (below). The 90 % target is missed on most
       of them, so each test fails below the figure measured on its own seed and order,
       and its token rate must reach 400 % of that of throughput_decode in the same run
   * - accuracy_ci_sparse, accuracy_full_sparse
     - 200 random sparse heads, every tile with candidates, against float64 attention
       over the pages the selection rule picks, with the recall of the selection
       (below). accuracy_full_sparse takes 2,000 and runs only under ``make accuracy``
   * - err_page_beat, err_scale_line, err_q_row, err_app_source, err_bt_beat
     - Read errors on a page beat, a scale line, a Q row, an append source row and a
       block-table beat (below)
   * - err_write_out, err_write_append
     - Write errors on an output row and on an appended row
   * - err_range_read, err_range_append
     - Out-of-range block-table entries
   * - abort_clear, abort_after_records, abort_idle_clear, abort_set_full, abort_reset,
       abort_reset_early
     - Host aborts, CLEAR, the full aborted set and reset during an abort
   * - abort_sweep_decode, abort_sweep_prefill_even, abort_sweep_prefill_odd,
       abort_sweep_slow
     - Host aborts at every delay across the life of a descriptor (below)
   * - ring_fetch_error, ring_cpl_error
     - Ring errors and the host's restart
   * - err_random_1, err_random_2, err_random_3
     - Random mixes with errors, out-of-range entries and a host abort
   * - err_set_full
     - A read error that must enter its sequence into a full aborted set (below)
   * - empty_tiles_errors
     - Tiles without pages after a READ_ERROR, a PAGE_RANGE and a PAGE_ALIAS descriptor
       of their sequence (so they complete as ABORTED) and in other sequences around them
   * - empty_tiles_errors_default
     - The same ring with the PAGE_RANGE entry at its default value, pool_pages. The page
       just past that sequence's pool then holds its own block table, whose reads the
       monitor must not take for a read of the out-of-range page
   * - empty_tiles_abort_clear, empty_tiles_abort_clear_bp
     - A host abort of a sequence whose descriptors alternate paged and empty tiles with
       other sequences, then CLEAR and four more descriptors
   * - empty_tiles_err_random, empty_tiles_err_random_reset
     - A random ring of 48 descriptors with half of the query positions past the context,
       six errors and two host aborts, the second run with a reset in mid-traffic
   * - alias_adjacent, alias_far_ok
     - Block-table entries that map two logical pages of one append to one physical page,
       next to each other (PAGE_ALIAS) and apart (OK)
   * - alias_order, alias_order_bp, alias_high_bits
     - The examples of Repeated append pages: which page fails first, and entries that
       differ above bit 28 or 27
   * - range_in_flight, range_in_flight_bp
     - PAGE_RANGE and PAGE_ALIAS deep into long descriptors, with many requests in flight
   * - abort_set_member, restart_keeps_set, cpl_error_range
     - ABORT and CLEAR with a full set, the state kept over a ring restart, and a failed
       record that carries PAGE_RANGE
   * - err_first, abort_before_error
     - ERR_STATUS keeps the first error until the host clears it, and records no error
       response of an aborted descriptor
   * - count_limit, count_limit_fast
     - Appends that put more than 16 tokens on one page (OK or PAGE_ALIAS)

Every run prints the read-port figure (``util``) and a ``rate`` line, which gives the
context tokens of the descriptors that complete OK, the cycles from the first AR to the B
of the last completion record, and their ratio (``tokens_per_cycle``). ``+min_util`` fails
a run whose read-port figure is below the given percentage, as throughput_decode and
throughput_decode_fp8 use it with 90. ``+util_target`` fails nothing. It prints the figure
against the given target with ``met`` or ``missed``, and ``dv/run_tests.py`` adds that line
to the test's result. A test line of ``dv/tests/tests.txt`` with the option
``rate_vs=TEST:PERCENT`` is judged after every other test of the run. It fails unless its
tokens per cycle reach PERCENT % of those of TEST, and it also fails when TEST did not pass
in the same run, so that the check cannot be skipped by leaving TEST out.

throughput_decode_int4 runs the target case (four D = 128 decodes with G = 8 over 4,096
tokens) on INT4 pages with ``+util_target=90`` and ``rate_vs=throughput_decode:95``, so it
must be run together with throughput_decode (for example ``--only
throughput_decode,throughput_decode_int4``). Its read-port figure misses the 90 % target by
design. An INT4 page there is 68 beats on the port against about 130 cycles in the array,
so the array's load rate holds the port near 52 % (Design, INT4 KV format, Read port and
token rate). The test reports that figure as a known miss, and it passes or fails on its
bytes and its token rate.

The thirteen throughput_decode_sparse lines run the same four decodes with top_k = 32 and
L = 2 (Design, Sparse page selection, Throughput on the target case). Read latency and the
W channel are as in throughput_decode, and every B response waits 20 to 100 cycles after
its last W beat (``+bdelay_min=20 +bdelay=100``). ``+bdelay_min`` only raises the low end
of the B delay draw, which is 0 by default, so lines without it keep their stimulus. Each
of the memory seeds 42, 1, 2 and 3 runs with three R return orders: a random pick on
every beat as in throughput_decode, a 30 % chance of a re-pick after each beat
(``+rswitch=30``) and every burst whole (``+rswitch=0``). throughput_decode_sparse_lowest
runs seed 247 with ``+rswitch=10``, the lowest figure of the case over seeds 1 to 1,000
with ``+rswitch`` of 0, 10, 20, 30, 50 and 100. Every line has
``+util_target=90`` and ``rate_vs=throughput_decode:400``, so it must run together with
throughput_decode.

The design misses the 90 % target on most of these runs, which the README lists as a
known issue. Each line therefore holds the read-port figure measured on its own seed and
order, rounded down to 0.1 %, as a floor with ``+min_util``, which takes fractions. The
floor is that measured figure, not the target. At the measured beat counts a floor leaves
0 to 24 cycles of window, so a change that lengthens the window of one of these runs by
more fails its line.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test
     - Memory seed
     - ``+rswitch``
     - ``+min_util``
     - Target
   * - throughput_decode_sparse
     - 42
     - 100
     - 90.0
     - 90, met
   * - throughput_decode_sparse_s2
     - 1
     - 100
     - 89.3
     - 90, missed
   * - throughput_decode_sparse_s3
     - 2
     - 100
     - 89.5
     - 90, missed
   * - throughput_decode_sparse_s4
     - 3
     - 100
     - 90.4
     - 90, met
   * - throughput_decode_sparse_switch30
     - 42
     - 30
     - 87.4
     - 90, missed
   * - throughput_decode_sparse_switch30_s2
     - 1
     - 30
     - 89.3
     - 90, missed
   * - throughput_decode_sparse_switch30_s3
     - 2
     - 30
     - 89.4
     - 90, missed
   * - throughput_decode_sparse_switch30_s4
     - 3
     - 30
     - 88.4
     - 90, missed
   * - throughput_decode_sparse_whole
     - 42
     - 0
     - 88.6
     - 90, missed
   * - throughput_decode_sparse_whole_s2
     - 1
     - 0
     - 86.7
     - 90, missed
   * - throughput_decode_sparse_whole_s3
     - 2
     - 0
     - 88.9
     - 90, missed
   * - throughput_decode_sparse_whole_s4
     - 3
     - 0
     - 89.4
     - 90, missed
   * - throughput_decode_sparse_lowest
     - 247
     - 10
     - 84.0
     - 90, missed

The accuracy tests also run ``dv/model/accuracy.py`` on the written output, which decodes
the BF16 queries, scales and outputs with the ml_dtypes package (an exponent field of 0
read as zero, as in the engine) and computes the reference attention in NumPy float64.
FP8 bytes are decoded with ml_dtypes too, a NaN byte as 0, and INT4 pages as s x g x q from
their nibbles, sub-scale blocks and token scales. accuracy_ci_fp8 (200 heads) and
accuracy_full_fp8 (2,000 heads, under ``make accuracy``) repeat the INT8 sets on FP8
sequences. Half of their sequences, drawn at random, have host rows at random largest
exponents (``fp8_exp_random``), so the sets measure the error over token exponents 1 to
15 and not only near the top of the range. accuracy_ci_int4 (200 heads, in CI) and
accuracy_full_int4 (2,000 heads, under ``make accuracy``) repeat them on INT4 sequences,
with the groups of every row spread over three binades (``int4_group_spread``), so that
the sub-scales take values below 15. As in the other sets, the reference attention is
computed from the values stored in the pages, so the sets measure the engine's arithmetic
and not the loss of the format itself. The bit-exact model keeps its own integer decode
and does not import ml_dtypes.

accuracy_ci_sparse (200 heads, in CI) and accuracy_full_sparse (2,000 heads, under
``make accuracy``) draw sparse heads over contexts of 20 to 768 tokens, with top_k from
1 to 32, about 30 % of the sequences FP8 and 30 % INT4, and host summaries on every
sequence. L is drawn from 1 to 4 but no larger than the last page of the descriptor's
first tile, so that every tile has candidates (``candidates`` of ``sparse``). For a
sparse head the float64 reference attends over the pages that the selection rule picks
for the row's tile, as the model gives them, so the sets measure the arithmetic over the
chosen pages. ``accuracy.py`` also scores the tile's BF16 query rows against the
dequantized summary rows in float64, takes the top-k of the candidates (the largest
score over the rows, the lower page first on ties) and reports the share of it that the
engine's selection holds, the recall. The recall is reported and held to no target. At
commit fcaf2fe the two sets gave:

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 12 12 20

   * - Set
     - Heads
     - Worst
     - Mean
     - Worst LSE error
     - Recall
   * - accuracy_ci_sparse
     - 200 (32 FP8, 88 INT4)
     - 0.294 %
     - 0.0144 %
     - 0.0118 nats
     - 99.57 %, 231 of 232 pages in 17 tiles
   * - accuracy_full_sparse
     - 2,000 (821 FP8, 549 INT4)
     - 0.478 %
     - 0.0166 %
     - 0.0176 nats
     - 99.14 %, 2,203 of 2,222 pages in 172 tiles

Both are within the targets of 1.5 % and 0.25 %, with no empty row wrong.
``dv/model/selfcheck.py`` checks the model's E4M3 values, quantizer, FP8 scales and decode
against ml_dtypes over every absmax and element mantissa and binade distance. They agree
except where x x 448 / a is an exact tie of the E4M3 grid and RF[fa] is not exact. The
table's own rounding then picks the side, as Numerics defines it, in 690 of the 417,856
cases. For example an absmax of 1.015625 and an element of 0.76171875 give 336, which
ties-to-even takes to 320 and the quantizer to 352 (0x7B).

For INT4 the self-check holds the model's encode and decode against exact fractions and
against the worked examples of Numerics:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - What must hold
   * - Encode
     - On 600 random rows at D = 64 and 128, with groups of very different sizes, zero
       groups and subnormals, g is exactly ceil(15 a / A), q is the nearest integer to
       x x 105 / (A g) with ties to even, and the scale agrees with A / 105 rounded by
       ml_dtypes. q may differ by one only where the exact value lies within 2^-13 of a
       half, where the table product decides. A row with its signs flipped gives the
       negated nibbles and the same sub-scales and scale
   * - Worked examples
     - The two rows of Numerics, INT4 encode, give the nibbles, sub-scales, scales and
       table entries shown there
   * - Zero rows
     - All-zero and all-subnormal rows of both signs write zero nibbles, zero sub-scales
       and the scale 0x0000
   * - Sub-scale boundary
     - For every absmax mantissa and every k for which k x A / 15 is a BF16 value, at three
       exponents, a group absmax of exactly k x A / 15 gives g = k, the next BF16 value up
       k + 1 and the one below k
   * - Round trip
     - 40 pages of 16 random rows are encoded, packed into rows and a sub-scale block and
       read back through the model's page decode, which must return g x q for every
       element. Every decoded value lies within half a step of its group of the BF16
       element, plus the error of rounding A / 105 to BF16
   * - Test rows
     - The ``ties`` and ``boundary`` rows of the case generator reach at least 80 exact
       ties and 80 groups at exactly k x A / 15
   * - Decode
     - A host nibble of -8 under g = 15 reads -120, and a group with g = 0 reads zero
       whatever its nibbles

For sparse selection it holds the model against plain implementations written apart
from it:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - What must hold
   * - Descriptor fields
     - Over 3,000 descriptors with random flags, top_k, L, W and sum_bt_ptr, the model
       packs and reads back bytes 16 to 19 and 59 to 63 and finds exactly the descriptors
       malformed that the rules of Interface, read from the raw bytes, make malformed
   * - Summary keys
     - On 150 random tiles at D = 64 and 128 with summary scales over a wide range, zero
       rows and zero scales, every key equals floor(Mx / 16), clamped, with each score
       worked out in exact fractions. Against float64 scores of the BF16 queries the key
       is within 1 % of the score span where it does not saturate, and it saturates high
       and low where the float64 score is beyond 513 log2 units
   * - Selection order
     - On 3,000 random key sets with many equal and saturated keys, the model's selection
       equals that of a list built as bmb_topk builds it, by insertion below every entry
       whose key is at least the new one's
   * - Tile span
     - c and the window of every tile over a sweep of positions, contexts, causal flags
       and L agree with the visibility rule applied page by page
   * - Summary appends
     - The pages an append completes, the addresses of their rows and scales in INT8,
       FP8 and INT4 pools, and the INT8 K-row quantizer
   * - Sparse case
     - A small sparse case through the case generator and the model, with selections
       checked against the insertion list over plainly computed keys, the reads of every
       tile against what the tile must read, and planted, tied and saturated summaries
       where the options put them

The last run of the self-check, at commit fcaf2fe, passed every check, with 2,360 of the
3,000 key sets tied across the selection boundary and 313 high and 13 low saturated keys.

The tests of RV-17 that came before the fix (empty_tiles_qbuf, empty_tiles_window,
empty_tiles_run_ahead, empty_tiles_random_1 and empty_tiles_random_2) pass without it. The
RTL before the fix fails empty_tiles_first_fast, empty_tiles_long_run, reset_empty_tiles,
empty_tiles_errors and empty_tiles_abort_clear, each on the assertion a_qbuf_ready of
bmb_mac_ctrl. In the two traced runs (empty_tiles_first_fast and empty_tiles_errors) a
paged tile waits in the load stage of mac on the Q buffer that qload is filling for a tile
without pages. Its first QK starts within a cycle of that fill becoming ready, and smax
hands the buffer back one cycle later, so the window opens without norm being held.
Without the hold in smax, empty_tiles_qbuf, empty_tiles_qbuf_fast and empty_tiles_random_2
hang.

Unit testbenches cover the hardest units in more detail. They are listed in
``dv/tests/unit_tests.txt`` and run with the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Testbench
     - What it covers
   * - tb_bmb_rdma_kvbuf
     - The read master with the slot pool: random return order, all 24 IDs busy, reset
       with reads outstanding, cancel, and both shared-bank read grants checked every
       cycle against a model of the grant rule. Each read error event must come in the
       cycle before the done event of its failed burst
   * - tb_bmb_sched
     - The sequencer with the walker, with the protocol models' cases as directed tests.
       For INT4 it checks the page and sub-scale addresses of every burst, the burst
       count of every slot, the int4 bit of the mac and kvapp commands, and six writes
       and withdraws per appended token. Directed cases fill a pending entry to 96 with
       16 tokens of one page under slow B responses, read one-token appends back at once,
       turn a chunk away at an entry that holds 96, keep pages that differ only above the
       INT8 key apart, abort an INT4 append after its second chunk and INT4 page reads after
       two of their bursts, and find an INT4 scale_base 64 bytes off a 128-byte line
       malformed and the same scale_base of an INT8 descriptor well-formed. 30 random
       steps follow with INT4, INT8 and FP8 descriptors in flight together. The run fails
       when one of the INT4 cases was not reached. Its throughput case (four D = 128
       decodes at G = 8), run by hand with ``+perf``, takes INT4 pages with ``+int4``.
       Beside it, ``tb_bmb_sched_steps`` drives bmb_sched_seq, bmb_sched_pend and
       bmb_sched_burst with records and translations and checks every slot, burst
       address and command against a model of the steps. Its directed cases are two
       scoring phases ahead of the first attention phase (a full tile-info FIFO), a
       D = 128 tile on two Q slots, summary chunks over two summary pages in an INT4 pool and
       on one page in an FP8 pool that the scoring phase then reads behind their B
       responses, a held attention phase with the resume records around it, aborts before
       a scoring phase, after its first summary step, between the phases and in an
       attention phase at D = 128, a summary-table entry out of range (PAGE_RANGE), a
       full selection of 32 pages, and an abort of the held descriptor while the next one
       scores
   * - tb_bmb_mac
     - The MAC: back-to-back single-page tiles, a half-size tile followed by a full-size
       one, and tiles without pages whose Q buffer is handed back late. INT4 tiles at
       D = 64 and 128 are laid out in the slots as Design, Slot layout, gives, with random
       bytes in the unused half of the D = 64 sub-scale words, and checked against g x q
       from an integer model. Their sub-scales are often 0 or 15 and their nibbles cover
       -8 to 7, and the extreme and saturating tiles take g = 15 with nibbles of -8 and 7,
       the largest products. Four tiles that run alone must take exactly the cycles per
       page of Design, Load and decode. The run also fails unless every INT4 page has
       exactly two sub-scale reads, no load goes past its sub-scale words, and sub-scale
       reads come right behind an INT4 block and right behind an INT8 or FP8 block.
       Sparse tiles put summary QKs of INT8 rows at D = 64 and D = 128 ahead of their
       attention pages, with the next tile's scoring phase ahead of the attention phase
       before it or not, and one-page scoring phases whose attention phase is a marker,
       where the summary QK loads while the last PV of the tile before computes. The run
       checks the load words of every summary QK, that its slot is released after the
       last QK load and that its scores are handed back with nothing else, and every
       attention phase must still find its buffer unspent
   * - tb_bmb_smax
     - The softmax with normalization: rescale at growth 8 and 9, the plateau over 32,768
       tokens, zero scales, masks, saturation, and tiles without pages whose markers come
       early or late, bit-exact against the reference model. Four cases drive the scoring
       mode, and every candidate is checked against keys from the summary key function of
       ``gen_vectors.py``, itself checked against the reference model's scores: sparse
       tiles of 1 to 16 rows at both head sizes among dense tiles, with and without the
       next scoring phase hoisted, keys at the clamps, at the floor of negative values,
       tied between rows and entries and from saturated scores, scoring markers alone,
       back to back and between the phases of a tile, and phases closed early by a
       zeroed page. topk takes the candidates with random stalls and holds of up to 150
       cycles. The run fails on a V scale or token exponent read of a scoring slot, and
       the rate case (forty eight-row summary pages at D = 64) when two summary pages
       start more than 32 cycles apart
   * - tb_bmb_quant
     - The quantizer with the append unit, Q rows through qload and K and V rows through
       kvapp. INT4 K and V rows at D = 64 and 128 are checked against an encode written
       from Numerics with exact fractions in ``gen_vectors.py``, which also checks the
       count form of g and the table form of the scale. The rows reach every absmax
       mantissa and every sub-scale from 0 to 15 at each D, groups at exactly k x A / 15
       and one BF16 step either side, exact ties, all-zero rows and groups, and scales that
       flush to zero, and the generator fails when one of these is missing. The testbench
       checks all six writes of every INT4 token, with the sub-scale bytes under their
       strobes
   * - tb_bmb_cmdq_abort
     - The abort unit of the command queue under random queue traffic, error events and
       host ABORT and CLEAR writes, checked every cycle against a model of Interface,
       Errors and abort
   * - tb_bmb_err_record
     - The error record of bmb_cmdq_abort, directed: each error kind from 3 cycles before
       to 3 cycles after an ERR_STATUS clear, with the record empty and with it holding an
       earlier error, errors on the three event ports in every order across entries, also
       with the queue head at entry 14 so that ring order wraps, and on one entry together
       with a host ABORT. Pairs of errors taken at the ports from 2 cycles apart one way to
       2 the other (a read and a write on one entry and on two, a page error, a fetch error
       and a completion-record error) are applied after the latency of each path to the
       record, and the first at the ports must be recorded in the cycle after it arrives
   * - tb_bmb_wdma
     - The write master with three random sources against a random write slave that also
       answers SLVERR and DECERR. The slave takes W beats before or after their AW and
       sends a B only once the burst has both. Its eight seeds take three slave styles in
       turn: readies drawn on their own, AWREADY held until the slave sees WVALID of the
       burst, and WREADY held until it has taken the burst's AW
   * - tb_bmb_topk
     - bmb_topk alone, 3,000 scoring phases a seed over four seeds, against a stable sort
       of the kept candidates. Phases have 1 to 2,047 candidates, top_k of 1 to 32 (1 and
       32 often), keys from a few shared values, the two clamps or any value, random keep
       patterns, aborted phases that stop at any summary page, and scoring markers. sched
       takes selections with random backpressure, at times below 10 %, and smax sends with
       random gaps. The run resets in mid-phase once, checks that the candidate port is
       never ready while a selection waits, and fails unless it saw at least 20 full
       selections, ties at the boundary, selected clamped keys, aborted phases, held
       offers, and phases at top_k = 1 and 32
   * - tb_bmb_bwalk
     - bmb_bwalk alone against a table memory with random latency, read errors (3 beats
       in 1,000) and aborts (8 % of the descriptors). Descriptors send random range and
       single-page jobs on the KV and the summary table, and every translation is checked
       for its page, its logical page, out_of_range and skip. Within four lines every
       needed beat must be read exactly once, otherwise at least once and at most once per
       job. A first phase times 20 trials of 32 random single-page jobs at 150 to 300
       cycles of latency and fails above 100 cycles per translation (63 to 64 cycles at
       commit f36f3bf). Later phases add backpressure and reuse every queue entry. Three
       seeds run with the default latency and a fourth with 1 to 12 cycles
   * - tb_bmb_ram
     - The RAM wrappers against a model array in every shape the project uses, in the
       behavioral and the macro build

Cover points
------------

The testbench counts these at the ports, and ``make coverage`` fails on any that stayed
at zero: all 24 read IDs outstanding, a read returned out of order, interleaved R beats,
an R beat taken with every ID busy, an empty-row log-sum-exp write, an append that opens
a page, a page read right after its append's B, back-to-back one-page descriptors, a
reset in mid-traffic, an abort (host or error response) while reads of the sequence are
in flight, an abort while a page of the sequence has only part of its bursts issued (a
cancelled slot), a completion after an append source read failed with none of its
appended rows written (a withdrawn append), and 16 descriptors whose fetch has landed
waiting for the B of their record (a full descriptor queue).

For FP8 pages it also counts an R beat with a NaN byte, one with a subnormal byte, each
token exponent from 1 to 15 among the K rows and among the V rows read, a V half of a
D = 128 page that lands after the whole K half of a later page of its sequence, and an
append source row of an FP8 descriptor with an element exactly halfway between two E4M3
values. A beat counts for FP8 when only FP8 descriptors read it, and the token exponent
of a row is taken from the R data once all its beats are in. The tie is found from the
BF16 source row as the quantizer scales it (``MX x RF[fa]``): a tie leaves exactly the
top one of the bits that the rounding drops set.

For INT4 pages it counts, on R beats that answer OKAY and that only INT4 descriptors read:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Beat
   * - ``int4_g0``
     - A sub-scale block beat with a sub-scale of 0
   * - ``int4_g15``
     - A sub-scale block beat with a sub-scale of 15
   * - ``int4_d64_group_0``, ``int4_d64_group_1``
     - A D = 64 sub-scale block beat in which a token has 15 in group c alone, so that
       group c by itself holds the token's largest element
   * - ``int4_d128_group_0`` to ``int4_d128_group_3``
     - The same at D = 128, for each of the four groups
   * - ``int4_minus8``
     - A data beat with a nibble of 8 (q = -8) in a group whose sub-scale, read from memory
       as it stands, is not 0

At D = 64 only the first 16 bytes of a block beat hold sub-scales, and the random bytes
after them are not counted. The report holds these nine to the rule of the RTL's own cover
properties below, so it fails when one of them stayed at zero or is missing from the data.

The report lists the RTL's own cover properties beside these and fails when one of them
stayed at zero. fp8_fold_waits_v_slot of bmb_smax (the softmax waits for a D = 128 V slot
to be READY before it reads the V token exponents) must be among them, so the report
also fails when it is missing. Every FP8 test with D = 128 pages of more than one page
per tile reaches it, fp8_v_late and throughput_decode_fp8 most often. The cover of
bmb_kvbuf for a slot allocated in the cycle after a load from it (c_realloc_after_load)
is reached only by tb_bmb_rdma_kvbuf. No top-level test can reach it. bmb_mac is the only
user of the load port, and it releases a slot from a register in the cycle after its
last load, so the last release never falls in a cycle with a load of the same slot. At
the top level a slot is allocated again two cycles after its last load at the earliest.
The FP8 tests reach that often: a cover property of that sequence, added to a copy of
bmb_kvbuf, counted 188 such reallocations in fp8_decode_d64_bp, 287 in fp8_slot_reuse
and 851 in mixed_formats_random_fast. bmb_kvbuf now carries that property as
c_realloc_after_release, and the report requires it.

int4_subscale_reload of bmb_kvdec must be among the RTL's cover properties as well. It
marks the tightest reload of the sub-scale register, a block's sub-scale word written
while the last beat of the block before is still in the decoder's output register
(Design, INT4 KV format, Decoder).

For sparse selection the testbench counts six points on descriptors that complete OK, and
the report holds them to the same rule:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``sparse_c0_tile``
     - A tile of a sparse descriptor with c = 0, which runs as a dense tile
   * - ``sparse_c_below_top_k``
     - A tile with fewer candidates than top_k, so every candidate is selected
   * - ``sparse_tie_at_boundary``
     - A tile whose last selected key equals the best key left out (``KEYS`` line)
   * - ``sparse_saturated_key``
     - A tile with a clamped key (``KEYS`` line)
   * - ``sparse_s_hoisted``
     - A scoring phase that starts before the attention phase of the tile before it in
       the same descriptor (the phase-order check above)
   * - ``sparse_a_aborted``
     - An abort or error of a sequence with a scoring phase done or running whose
       attention phase has made no page read

The report also requires four cover properties of the RTL for bmb_topk, beside
fp8_fold_waits_v_slot, int4_subscale_reload and c_realloc_after_release:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``topk_hold_selection``
     - bmb_topk holds a finished selection that the planner has not taken while smax
       offers a candidate of the next phase
   * - ``topk_tie_boundary``
     - A kept candidate arrives at a full list whose last entry has the same key, so it
       is dropped on page order
   * - ``topk_saturated_key``
     - A candidate with a clamped key (32,767 or -32,768) is inserted into the list
   * - ``topk_backpressure``
     - bmb_smax holds a candidate, not the last of its phase, that bmb_topk does not take

Formal and mutants
------------------

``make formal`` runs six SymbiYosys proofs and five cover runs, two at a time, under the
names below. A run that ends undecided or with an error counts as a failure.

.. list-table::
   :header-rows: 1
   :widths: 16 22 18 44

   * - Run
     - Harness and task
     - Mode
     - What it proves
   * - rob_ids
     - bmb_rob, ids
     - Unbounded, k-induction
     - The read path of bmb_rdma into bmb_kvbuf without the slot properties: the ID pool,
       beat steering, burst credits and the client round robin
   * - rob_all
     - bmb_rob, all
     - Unbounded, k-induction
     - The same harness with every property, adding slot states, slot cancel, and that no
       beat lands in a slot owned by anyone but the issuer of its burst
   * - kvbuf
     - bmb_kvbuf, prove
     - Unbounded, k-induction
     - The slot pool with cancel and zero-burst slots, and that a beat's pending exponent
       merge always lands in a slot that is still filling
   * - kvbuf_shared
     - bmb_kvbuf_shared, prove
     - Unbounded, k-induction
     - The shared descriptor and scale macro of bmb_kvbuf
   * - pend
     - bmb_pend, bmc
     - Bounded, depth 16
     - The append hazard over the sequencer, the pending-append table, the park queue and
       the burst stage
   * - topk
     - bmb_topk, prove
     - Unbounded, k-induction
     - bmb_topk at four entries: the list is the best min(top_k, kept) candidates of the
       phase in rank order with ties in arrival order, and each last candidate gives
       exactly one selection, held unchanged until taken

The five cover runs (rob_cover, kvbuf_cover, kvbuf_shared_cover, pend_cover and
topk_cover) take the cover task of the same five harnesses and pass when every cover is
reached.

The top-k harness instantiates bmb_topk with four entries and feeds it phases of up to
eight candidates, whose pages are their arrival numbers, with keys of four bits or the two
clamped values, any keep, top_k and abort pattern, and a planner that takes selections at
any time. It keeps every candidate ranked so far and one watched kept candidate, and
proves that the list is sorted, that every entry is a candidate of the phase, that the
count is min(top_k, kept), that the watched candidate is in the list unless the list was
cleared or top_k better ones outrank it, that the selection's pages and count are the
list's, that a last candidate is owed exactly one selection and no candidate is taken
while one is owed, and that a waiting selection holds still, by k-induction at depth 4.
Its covers reach a held selection with a candidate waiting, a tie at the boundary, a
selection of the two clamped keys, a watched candidate that was dropped, and an abort of
a full list. At commit f36f3bf the proof passed in 1 s and the cover run in 2 s.

bmb_kvbuf takes a burst done a cycle after rdma reports it, so both slot harnesses count
the done that kvbuf holds. A slot is READY exactly when its credited bursts equal the
expected ones and no done is held, and the reorder-buffer harness bounds READY at three
cycles after the last beat of a slot's last burst, where it was two before the token
exponents. The slot-pool harness reads scale words only from READY slots, as smax does. In the
shared-macro harness the descriptor reader moves on the grant alone, as cmdq does, its
scale reader asks for the K then the V word of a slot, as smax does, and rdma beats arrive
freely except to a word read in the same cycle. Read data must equal a shadow copy of one
arbitrary word, a descriptor grant comes only with a request, the two grants are never
high together, and a descriptor read waits at most 3 cycles while no beat arrives. The
append-hazard harness includes aborts and withdraws, and INT4 descriptors, which owe six
writes per token against four. It checks that no page is read while a write owed to it
by its own or an older descriptor lacks its B, that every table count is accounted for,
and that no entry is left when its descriptor retires. Its walker keeps each translation
up and unchanged until the sequencer takes it, as bwalk does.

The same script also runs the properties of the bmb_rob, bmb_kvbuf, bmb_pend and bmb_topk
harnesses as concurrent assertions in Verilator under random stimulus (sva_sim). At commit
f36f3bf that run passed with 20,061 selections, 4,587 of them with the watched candidate
dropped. The shared-macro
harness has no Verilator run.

Fifty-one one-line faults drawn across the units are kept in ``dv/mutants/mutants.tsv``,
each with the test that should catch it. Rows whose line was rewritten left the table and
later draws added new rows, and a row whose line moved keeps its text with the new line
number. m025, which drops the WREADY term from the W read condition of bmb_wdma, follows
that line with the same fault since the condition compares with the complete count in
place of the AW count. Ten rows were drawn only over lines that the FP8 format added or changed, and ten
more over the lines of the INT4 format (``draw_mutants.py --since``). Of the FP8 rows,
m047, which reads a zero K scale as a nonzero one, survived the first run, so tb_bmb_smax
gained a tile whose K scales are all zero under the largest query exponent a BF16 row can
give, which kills it. Of the INT4 rows, two cannot reach an output and are the only
waivers (``dv/mutants/waivers.txt``). m050 loads the data registers of the quantizer's
INT4 reciprocal stage on every word instead of only on INT4 words, and those registers are
read only in the cycle after an INT4 word loads them. m058 sets the sub-scale field of a
query beat, which bmb_qload never reads.

The read reorder, the append hazards with PAGE_ALIAS, the abort path and the Q buffer
hand-over with no_pages markers are also model-checked with rumur (``make model``, see
Design, section Protocol models).

Reset tests
-----------

A host ``reset`` action of a JSON case can wait for a point of the traffic, named by ``on``
with a ``param``. It is armed when its trigger comes, the host carries on, and reset is
asserted at the first clock edge where the event holds. A reset that never fires fails the
run. A host ABORT can wait for a point of the traffic in the same way. Once every posted
record is in, that point can no longer come, so the ABORT then goes out at once and the log
says so. The case generator refuses a ``summary``, ``between`` or ``attend`` event of a
sequence without enough tiles with candidates (one, or two for ``attend``).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Event
     - Reset is asserted when
   * - ``fetch``
     - a descriptor read is outstanding (param 1: after its first beat)
   * - ``read``
     - a burst is part way through its R beats and at least param reads are outstanding
   * - ``write``
     - a W burst is part way while an earlier burst waits for its B
   * - ``append``
     - an appended K or V row has no B yet (param 1: part way through its W beats)
   * - ``abort``
     - param cycles have passed since the access phase of a host ABORT
   * - ``apb``
     - an access to register offset param (FFF for any) is in its setup phase, so reset
       covers its access phase
   * - ``summary``
     - a read of a summary page of sequence param is outstanding
   * - ``between``
     - a tile of sequence param has requested all its summary pages, none is outstanding
       and its attention phase has made no page read yet, or a later scoring phase of the
       sequence has begun before that read
   * - ``attend``
     - a page read of sequence param is outstanding while the attention phase of one tile
       has begun and that of the next tile, whose scoring phase has begun, has not

With ``reset_check`` the host reads the registers back after every reset. The first access
lands in the first cycle out of reset and is a write of RING_BASE_LO on every second pass
(read back later) and a read of STATUS on the others. None of these accesses may see a
wait state. ``state`` checks STATUS (IDLE),
VERSION, CTRL, RING_TAIL, RING_HEAD, CPL_HEAD, CPL_TAIL, INT_STATUS, INT_ENABLE, ERR_STATUS,
ERR_INDEX, ABORT_SEQ and ABORT_CTRL, and ``all`` adds the ring bases and sizes. In these cases
the host also writes 0xFFFF to ABORT_SEQ when it programs the rings, so that ABORT_SEQ, like
INT_ENABLE, holds a nonzero value when a reset in the traffic comes. With ``final_ok`` every record of
the run that completes must be OK, which keeps a ``once`` ABORT before a reset from widening
the allowed statuses of that run. ``+ready_in_reset`` holds ARREADY, AWREADY and WREADY high
through reset and into the first cycle after it. The monitor checks RREADY and BREADY in
every cycle out of reset, the first one included.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - reset_four_sequences
     - four_sequences with one reset at cycle 1,500 (``+reset_at``)
   * - reset_four_seq_late
     - four_sequences with one reset at cycle 14,000, late in the first pass, with W
       backpressure and B delays of up to 50 cycles
   * - reset_prefill
     - short_prefill with one reset at cycle 5,000, RVALID gaps and W backpressure
   * - reset_append
     - same_seq_dr1 with one reset at cycle 3,500 and B delays of up to 200 cycles
   * - reset_in_fetch, reset_in_fetch_fast
     - Four resets while descriptors are fetched behind others that run, with RING_TAIL
       raised in steps
   * - reset_in_read
     - Four resets with R bursts part way and 1 to 24 reads outstanding
   * - reset_in_write, reset_in_write_fast
     - Three resets with a W burst part way and B responses pending
   * - reset_in_append, reset_in_append_fast
     - Four resets with appended rows on AW without their B, two of them part way through
       their W beats
   * - reset_in_abort
     - Eight resets 0 to 12 cycles after a host ABORT with pages in flight, then a run that
       must complete OK
   * - reset_in_apb
     - Resets in the access phase of writes to RING_TAIL, CPL_HEAD and ABORT_CTRL, of an
       INT_STATUS access and of any access
   * - reset_in_setup
     - The same with one more reset while the host programs the rings after the power-on
       reset
   * - reset_in_corners
     - ctx_len 1, 16 and 17, a fully masked row, zero K and SLVERR on beat 37 of a page,
       with four resets at a fetch, a read, a write and an append
   * - reset_ring_fetch_error, reset_ring_cpl_error
     - Reset while fetch is stopped by a ring error and earlier descriptors still run
   * - ring_wrap_reset
     - 32 descriptors over 4 sequences through a ring of 4 entries, with resets at a fetch
       about 500 cycles into the run, once the ring has wrapped, at a read, at a later fetch,
       at an append and 5 cycles after a host ABORT. After every reset the host programs the
       rings again from entry 0 and checks the registers, and the last run must complete OK
   * - reset_sweep
     - Sixty resets of 1 to 12 cycles, one every 137 cycles of the run, alone or at the next
       APB access, write or read
   * - reset_registers
     - Every register read back after three resets
   * - reset_first_cycle
     - RREADY and BREADY checked in the first cycle out of reset
   * - fp8_reset_decode, fp8_reset_mixed_late, fp8_reset_prefill, fp8_reset_v_late
     - One reset in FP8 traffic: fp8_decode_d128 at cycle 1,500, fp8_mixed_formats at cycle
       9,000 with W backpressure, fp8_prefill_causal at cycle 4,000 with RVALID gaps and W
       backpressure, and fp8_v_late at cycle 3,000 with its V halves held back
   * - fp8_reset_in_append
     - Three resets while appended FP8 rows wait for their B, two of them part way through
       their W beats
   * - int4_reset_decode, int4_reset_mixed_late, int4_reset_prefill
     - One reset in INT4 traffic: int4_decode_d128 at cycle 1,500, int4_mixed_formats at
       cycle 9,000 with W backpressure and B delays of up to 50 cycles, and
       int4_prefill_causal at cycle 4,000 with RVALID gaps and W backpressure
   * - int4_reset_in_append, int4_reset_in_append_fast
     - Three resets while appended INT4 rows wait for their B, two of them part way through
       their W beats, with the engine state read back after each. The second run has read
       latency of 1 to 8 cycles, W backpressure and B delays of up to 400 cycles
   * - sparse_reset_phases
     - Four resets in the sparse phases of four sequences (a step of 4 tokens at G = 8, a
       D = 128 decode, an INT4 decode and a causal D = 128 prefill of 8 tokens): at
       ``summary`` of sequence 2, ``between`` of sequences 1 and 4 and ``attend`` of
       sequence 1, held for 2 to 5 cycles, with the engine state read back after each
   * - sparse_reset_decode, sparse_reset_prefill
     - One reset in sparse traffic: sparse_decode_d128 at cycle 3,000, and
       sparse_prefill_chunks at cycle 6,000 with RVALID gaps and W backpressure

Error tests
-----------

Every error test checks each completion status against the model's set and every byte of
the other sequences bit for bit. The tests run on fixed seeds, some with backpressure.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and expected outcome
   * - err_page_beat, err_page_beat_bp
     - SLVERR on beat 37 of a D = 128 page of one sequence while three other sequences are
       in flight. The first descriptor that reads the page completes READ_ERROR, the later
       ones of its sequence READ_ERROR or ABORTED, the rest OK
   * - err_scale_line
     - SLVERR on the V half of a scale line, read by every step of the sequence
   * - err_q_row
     - SLVERR on a beat of Q row 5 of one descriptor. The next step of the sequence is
       aborted
   * - err_app_source
     - SLVERR on an append source row, with slow B responses. The append must be
       withdrawn and the next step aborted
   * - err_bt_beat
     - DECERR on the block-table beat that holds the entry of logical page 9
   * - err_write_out
     - SLVERR on the B of an output row, with slow B responses. Later descriptors of the
       sequence read the page the failing one appended to and must complete ABORTED
       (R2-3 of the Design review)
   * - err_write_append
     - SLVERR on the B of an appended V row, with the same later descriptors behind it
   * - err_range_read
     - A block-table entry equal to pool_pages on a page read. Nothing is read or written
       for it, no page stands in for it, and the pool is unchanged outside the allowed bytes
   * - err_range_append
     - The same on an append that opens a new page
   * - abort_clear
     - A host ABORT in mid-traffic, a write with both bits set for another sequence, CLEAR
       once the sequence's records are in, then new descriptors of it that must run OK and
       bit-exact. ABORT_CTRL is checked before and after the CLEAR
   * - abort_after_records
     - ABORT after two records, then a descriptor posted after it, which must be ABORTED
   * - abort_idle_clear
     - ABORT of a sequence with nothing in flight, a step of it posted afterwards (ABORTED,
       nothing read or written), CLEAR, then later steps that read the positions the
       aborted step would have appended and must run OK and bit-exact
   * - abort_set_full
     - Sixteen sequences aborted by the host, a seventeenth ABORT refused with PSLVERR, a
       CLEAR, then the seventeenth accepted. Descriptors posted afterwards complete ABORTED
       for sequences in the set and OK for the cleared one
   * - abort_reset, abort_reset_early
     - Reset about ten (abort_reset) or six (abort_reset_early) cycles after an ABORT with
       pages in flight. The first APB access after reset reads ABORT_CTRL (empty set), then
       the case runs again without the abort
   * - abort_sweep_decode
     - One victim at a time, aborted by the host 0 to 1,150 cycles after the RING_TAIL write
       that posts it, in steps of one cycle. The victim is a D = 128 decode with 8 rows and
       a window of 40 that appends one token, and every third one has a second descriptor of
       its sequence behind it. A decode of another sequence follows each victim and overlaps
       the next one. Read latency of 1 to 8 cycles with AR, R and W backpressure
   * - abort_sweep_prefill_even, abort_sweep_prefill_odd
     - The same with a causal D = 64 prefill of 9 tokens in two tiles that appends 9 tokens
       across a page boundary, on even and odd delays from 0 to 1,701 cycles, with a second
       descriptor behind every fourth victim, W backpressure, WREADY holds and slow B
       responses
   * - abort_sweep_slow
     - The decode and prefill victims and a D = 128 decode with 16 rows, every 10 cycles
       from 0 to 2,400, with the default read latency and backpressure
   * - ring_fetch_error
     - SLVERR on the second beat of descriptor 3's fetch. The host waits for IDLE, checks
       FETCH_ERROR, RING_HEAD and FETCH_STOPPED, and restarts the rings at descriptor 3
   * - ring_cpl_error
     - DECERR on the completion-record write of descriptor 2 of 24. The descriptors
       already fetched complete, and the host restarts the rings at the first one not
       fetched
   * - alias_adjacent, alias_adjacent_bp
     - An append of positions 30 to 33 whose logical page 2 has the entry of page 1, among
       decodes and prefills of three other sequences. It must complete PAGE_ALIAS and the
       next step of its sequence ABORTED. A D = 128 prefill of another sequence does the
       same on pages 5 and 6 with nothing behind it. The host checks the aborted set,
       restores the touched slots and clears the first sequence, whose later steps read
       the shared page for both logical pages and must run OK and bit-exact. The _bp run
       adds backpressure, a latency of 1 to 8 cycles and slow B responses
   * - alias_far_ok
     - Appends of 28 tokens whose first and last logical pages share one physical page,
       at D = 64 and D = 128, with 12 of the descriptor's tokens on the shared page. Both
       complete OK, the tokens of both logical pages land in their slots of the shared page,
       and every output and memory byte is exact. More than 16 tokens on one page is left
       out, because the outcome then depends on write timing
   * - err_random_1 to err_random_3
     - 60 random descriptors over 8 sequences (the long_random mix) with 5 random faults
       (a read or write beat, SLVERR or DECERR, or an out-of-range entry) and one host
       abort at a random cycle, with backpressure
   * - err_set_full
     - The host fills the aborted set with 16 sequences that have nothing queued, then
       posts seven descriptors of three other sequences. SLVERR on a page beat of the
       first descriptor must hold its retirement, so no record may be in 4,000 cycles
       later. After the host clears one sequence, the failing descriptor completes
       READ_ERROR, the later steps of its sequence READ_ERROR or ABORTED and the rest OK,
       and the set is full again with the failing sequence in it
   * - ring_wrap_read_error, ring_wrap_read_error_ramp
     - 20 decodes over 4 sequences through a ring of 4 entries. In the third pass through
       the ring a beat of Q row 2 of descriptor 9 answers SLVERR and the first beat of the
       page that descriptor 10 opens answers DECERR. Both complete READ_ERROR, the next step
       of descriptor 9's sequence ABORTED, the later steps of descriptor 10's sequence, which
       read the same page, READ_ERROR or ABORTED, and the rest OK. ERR_STATUS must name one
       of the errors and ERR_INDEX its entry. The _ramp run raises RING_TAIL in steps of
       one to three descriptors
   * - ring_wrap_abort_reuse, ring_wrap_abort_reuse_ramp
     - 24 decodes over 3 sequences through a ring of 4 entries, so each entry passes from
       one sequence to the next. The host posts the first 16 descriptors, aborts the second
       sequence after 4 records, clears it once 16 records are in and then posts the last
       8. Its steps between the ABORT and the CLEAR complete OK or ABORTED. Its steps after
       the CLEAR, in entries that held its aborted steps, and every step of the other
       sequences must complete OK and bit-exact. ABORT_CTRL is checked after the ABORT and
       around the CLEAR. The _ramp run raises RING_TAIL in steps
   * - ring_wrap_malformed
     - 18 descriptors over 3 sequences through a ring of 4 entries, four of them malformed
       (G = 0, a reserved flag bit, a misaligned output pointer and a context of 40,000),
       with a host ABORT of the second sequence after 4 records and SLVERR on a Q row of
       descriptor 7 of the third. The malformed descriptors complete MALFORMED, also those
       of the aborted sequences, and abort nothing
   * - ring_wrap_cpl_status
     - 22 descriptors over 4 sequences through a descriptor ring of 4 entries and a
       completion ring of 2 records, with a PAGE_RANGE append at descriptor 10, a PAGE_ALIAS
       append at 13, SLVERR on the B of an output row of 16 and DECERR on a scale line that
       descriptor 19 reads first. The records with these statuses and the ABORTED ones behind them
       take the two slots in turn, and the host checks every record and SEQ_ABORT
   * - ring_wrap_err_random_1 to ring_wrap_err_random_3
     - 48, 48 and 40 random descriptors over 8, 8 and 7 sequences through rings of 4, 8
       and 2 entries, the second with a completion ring of 4 records. Each has 4, 5 or 3
       random faults (as in err_random) and two host aborts at random cycles, with
       backpressure. ring_wrap_err_random_reset runs the first case again with a reset at
       cycle 6,000, and ring_wrap_err_random_3_fast the third with read latency of 1 to 8
       cycles
   * - ring_wrap_err_random_4
     - 64 random descriptors over 10 sequences through a ring of 16 entries and a completion
       ring of 8 records, with 6 faults, two host aborts, long WREADY holds and slow B
       responses
   * - mixed_formats_random, mixed_formats_random_fast, mixed_formats_random_reset
     - 72 random descriptors over 12 sequences, each sequence INT8, FP8 or INT4 at
       D = 64 or D = 128 (``int4_share`` and ``fp8_share``), with contexts of up to 434
       tokens and appends of up to 16 tokens a step. On the suite's seed 30 descriptors
       are INT8, 25 FP8 and 17 INT4, every format at both head sizes. Eight random
       faults (as in err_random) hit every format: SLVERR or DECERR on output rows, a
       log-sum-exp beat, append source rows, appended token scales and the K sub-scale
       beat of an INT4 side entry. Two host aborts come at random cycles, one of them
       while its sequence writes. Every status must be in the model's set and every
       descriptor that completes OK bit-exact. The runs ended with 46 OK, 2 READ_ERROR,
       2 WRITE_ERROR and 22 ABORTED records. The first run has AR, R and W backpressure
       and B delays of up to 50 cycles, the second read latency of 1 to 8 cycles, WREADY
       holds and B delays of up to 100 cycles, and the third a reset at cycle 20,000
       with four reads open and 6 of 72 records in, after which the case runs again
   * - ring_wrap_set_full
     - err_set_full with 24 descriptors over three sequences through a ring of 4 entries.
       While the failing descriptor holds retirement, fetch stops and the host finds the
       ring full. No record may be in 4,000 cycles after the posting starts, and after the
       CLEAR the statuses are as in err_set_full
   * - ring_wrap_abort_sweep
     - The decode and prefill victims of abort_sweep_slow through a ring of 4 entries,
       aborted 0 to 1,400 cycles after the host action that lets them be posted, in steps of
       7 cycles, with a second descriptor behind every third victim and one background
       descriptor per victim. Read latency of 1 to 8 cycles with AR, R and W backpressure.
       The host writes RING_TAIL at its next read of RING_HEAD, so the delays after that
       write that the run prints differ a little from the planned ones
   * - alias_order, alias_order_bp
     - Appends of 48 tokens over logical pages 0 to 2 with entries 7, 7, 9 and 7, 7 and an
       out-of-range entry, which must complete PAGE_ALIAS, and 7, an out-of-range entry, 7,
       which must complete PAGE_RANGE. Each form runs once append-only and once as a
       causal prefill of 16 tokens that also reads the three pages, beside decodes of
       another sequence that must stay bit-exact. The next step of each failing sequence
       completes ABORTED, or PAGE_RANGE when it reads the out-of-range page itself. The
       _bp run has read latency of 1 to 8 cycles, backpressure and slow B responses
   * - alias_high_bits
     - Appends of 32 tokens at D = 64 over entries 5 and 2^28 + 5, and at D = 128 over 5 and
       2^27 + 5, with pool_pages just above the larger entry and B responses of up to
       3,000 cycles. The entries agree below bit 28 (or 27) but are two pages for the count
       limit, so both must complete OK, and decodes that read both pages must be bit-exact
   * - range_in_flight, range_in_flight_bp
     - A D = 128 decode with 16 rows over 100 pages whose entry 70 is out of range, with four
       more steps of its sequence queued that read the same page, and a causal prefill
       chunk that appends 200 tokens over logical pages 75 to 87 with page 86 repeating
       page 85, with two steps behind it, among decodes of two other sequences. The first
       completes PAGE_RANGE and the prefill PAGE_ALIAS, the steps behind PAGE_RANGE or
       ABORTED and ABORTED, and from 8 cycles after each failing record the later steps may
       have at most the requests of Abort latency. The _bp run adds AR and W backpressure,
       WREADY holds and B delays of up to 400 cycles
   * - abort_set_member
     - The host fills the aborted set, then writes ABORT for a sequence already in it
       (taken without PSLVERR, the set unchanged and FULL) and CLEAR for one not in it
       (nothing changes). Descriptors posted then complete ABORTED for the set's sequences
       and OK for the others. A second ABORT of a member is taken while the set is full, an
       ABORT of a new sequence is refused, and after a CLEAR the cleared sequence runs OK
   * - restart_keeps_set
     - A sequence aborted by the host before anything is posted, and SLVERR on the fetch of
       descriptor 3. With ``keep_errors`` the host clears ENABLE, restarts the rings and
       sets ENABLE with FETCH_ERROR still in ERR_STATUS and RING_ERR in INT_STATUS, and
       both must be unchanged after the restart. The aborted sequence's descriptors posted
       after the restart must complete ABORTED, and ABORT_CTRL must still show it at the
       end
   * - cpl_error_range
     - SLVERR on the completion-record write of a PAGE_RANGE descriptor. ERR_STATUS keeps
       PAGE_RANGE, the first error, and SEQ_ABORT must be set although the record never
       landed
   * - abort_before_error
     - The host writes ABORT for a decode's sequence as soon as the AR of a page burst that
       will answer SLVERR is taken, about 150 cycles before its R beats. The ABORT reaches
       the descriptor first, so it completes ABORTED, the error response is not recorded and
       ERR_STATUS stays clear. Later steps posted into the set complete ABORTED, and after a
       CLEAR a step that reads only the last page runs OK and bit-exact
   * - err_first
     - PAGE_RANGE in descriptor 1, then with all records in, a READ_ERROR on a Q row of
       descriptor 4. The host action ``err_record`` checks that ERR_STATUS and ERR_INDEX
       still name descriptor 1 after both. The host then clears ERR_STATUS, and DECERR on a
       Q row of descriptor 6 must be recorded
   * - err_clear_sweep
     - Thirteen decodes on sequences of their own, each with SLVERR on its Q row held by the
       memory. For each the host clears ERR_STATUS, reads it, writes the clear and reads it
       again after 64 cycles, with the RLAST placed from 6 cycles before the clear's access
       to 6 after it. The error must be in the second read from offset 0 on, and each read
       must change outcome at one offset only. An error can be in neither read only when
       it reached the record in the access of the first read or in the setup cycle of the
       clear, so at most two offsets may show neither
   * - err_order_sweep
     - Seven pairs of decodes, an error B on an output row of the first and SLVERR on a Q
       row of the second, both held. The host releases them with the B taken from 3
       cycles before the RLAST to 3 after it. ERR_STATUS must hold the error that came
       first, and the earlier descriptor's when both come in one cycle. A read error of
       the earlier descriptor against a B of the later one is not covered
   * - err_pair_sweep, err_pair_sweep_d128
     - Five decodes on sequences of their own, each with a held SLVERR on a K page read (a
       scale line at D = 128) and a held error B on a write of its appended token. The host
       releases them with the B of descriptor k taken k - 2 cycles after its RLAST, which
       the fault's ``at`` field gives the model. The model decides the status of each from
       those cycles, WRITE_ERROR for the B first and READ_ERROR for the RLAST first or both
       in one cycle, and ERR_STATUS after each step and the completion record must show it
   * - count_limit, count_limit_fast
     - A causal D = 64 prefill that appends 48 tokens over logical pages 0 to 2 and a D = 128
       prefill that appends positions 8 to 47, each with page 2 mapped to the physical page
       of page 0, so 32 and 24 of their tokens fall on one page. Each may complete OK, with
       the later position's token left in every shared slot, or PAGE_ALIAS, and the next
       step of each sequence OK or ABORTED. count_limit holds B responses for up to 3,000
       cycles, count_limit_fast has read latency of 1 to 8 cycles and immediate B responses
   * - fp8_err_page_beat, fp8_err_page_beat_bp
     - SLVERR on beat 37 of a D = 128 FP8 page (K half) and on beat 40 of a D = 64 FP8 page
       (V half) of two sequences, while two other FP8 sequences run. The first descriptor
       that reads each page completes READ_ERROR, the later ones of its sequence READ_ERROR
       or ABORTED, the rest OK
   * - fp8_err_range
     - err_range_read and err_range_append on FP8 sequences: an entry equal to pool_pages
       on a page read and on an append that opens a new page
   * - fp8_abort_clear, fp8_abort_clear_fast
     - abort_clear with FP8 pages: a host ABORT of a D = 128 sequence in mid-traffic, CLEAR
       once its records are in, then steps of it that must run OK and bit-exact. The second
       run has read latency of 1 to 8 cycles and backpressure
   * - int4_err_page_beat, int4_err_page_beat_bp
     - SLVERR on beat 21 of a D = 64 INT4 page and beat 40 of a D = 128 page (both in the V
       rows), on the V sub-scale beat of a D = 64 side entry and on the K sub-scale beat
       of a D = 128 one, in four of six INT4 sequences. The first descriptor that reads each
       beat completes READ_ERROR, the later ones of its sequence READ_ERROR or ABORTED, the
       rest OK
   * - int4_err_subscale
     - SLVERR on the K and on the V sub-scale beat of side entries at D = 64 and at D = 128,
       in four of six INT4 sequences, with read latency of 1 to 8 cycles, RVALID gaps, W
       backpressure and B delays. The statuses are as in int4_err_page_beat
   * - int4_err_range, int4_err_range_bp
     - err_range_read and err_range_append on INT4 sequences: an entry equal to pool_pages
       on a page read at D = 64 and on an append that opens a new page, and 0xFFFFFFFF on
       the last page of a D = 128 sequence, which its decodes read and append to. Each
       failing descriptor completes PAGE_RANGE and the later steps of its sequence
       PAGE_RANGE or ABORTED. The second run has read latency of 1 to 8 cycles,
       backpressure and B delays of up to 300 cycles
   * - int4_err_append
     - SLVERR on the B of the K sub-scale write of a D = 64 decode, on the V sub-scale
       writes of a D = 128 decode and of a D = 64 causal prefill of 8 tokens, and on the
       second beat of an appended D = 128 K row, with W backpressure and B delays of up to
       300 cycles. The first descriptor that writes each beat completes WRITE_ERROR, the
       later ones of its sequence WRITE_ERROR or ABORTED, the rest OK
   * - int4_abort_clear, int4_abort_clear_fast
     - abort_clear with INT4 pages: a host ABORT of a D = 128 sequence at cycle 2,500 among
       four INT4 sequences, CLEAR once twelve records are in, then four more descriptors,
       two of them steps of the aborted sequence, which must run OK and bit-exact. The
       second run has read latency of 1 to 8 cycles and backpressure
   * - sparse_err_sum_page, sparse_err_sum_page_bp
     - SLVERR on beat 37 of summary page 1 as the second descriptor reads it (D = 128,
       c = 131), among three steps of four sparse sequences. The first descriptor that
       reads the page completes READ_ERROR, the later ones of its sequence READ_ERROR or
       ABORTED, the rest OK. The _bp run adds backpressure and B delays of up to 60 cycles
   * - sparse_err_sum_scale
     - The same with SLVERR on the K-scale beat of the first descriptor's summary page 0,
       with read latency of 1 to 8 cycles
   * - sparse_err_sum_table
     - The same with SLVERR on the summary-table beat that holds entry 8 of the second
       descriptor
   * - topk2_err_first_sumtable
     - The case of TOPK-2: SLVERR on the first read of the first summary-table beat of the
       first descriptor, so its scoring phase closes at its first summary step. Statuses
       as in sparse_err_sum_page, every other descriptor bit-exact
   * - sparse_err_sum_write
     - An error B on the second beat of the summary row that a decode appends for logical
       page 12, and on the scale write of the summary appended for page 20 by a decode of
       another sequence, with W backpressure and B delays of up to 300 cycles. Each
       completes WRITE_ERROR, the later steps of its sequence WRITE_ERROR or ABORTED
   * - sparse_err_sum_range
     - Summary-table entries equal to pool_pages: entry 1 of a sequence whose scoring
       phases read summary page 1, and entry 0 of a sequence without candidates (L = 40)
       whose third step completes page 15 and appends its summary. The first failing
       descriptor of each completes PAGE_RANGE, the later ones of its sequence PAGE_RANGE
       or ABORTED
   * - sparse_abort_in_s, sparse_abort_between, sparse_abort_in_a, sparse_abort_in_a_fast
     - Four steps of four sequences, three of them sparse, with a host ABORT of the
       second (D = 128, two tiles of 16 rows) that waits for a point of its sparse phases:
       a summary read outstanding (``summary``), a tile between its summary reads and its
       first page read (``between``), or a page read of an attention phase outstanding after
       the next scoring phase began (``attend``). After 12 records the host checks the
       aborted set, clears it and posts the last four descriptors, which must complete OK.
       The _fast run has read latency of 1 to 8 cycles and backpressure
   * - topk2_abort_between
     - The case of TOPK-2: two rounds of the target-case decodes (four sequences of 4,096
       tokens, top_k = 32, L = 2) with a host ABORT of the second sequence between the
       phases of a tile, then CLEAR and one more step of it that must run OK and
       bit-exact
   * - sparse_abort_sweep
     - Host aborts swept from 0 to 1,500 cycles in steps of 2 over two sparse victims
       (D = 64 with two tiles of 16 rows, and D = 128), with sparse and dense background
       descriptors, read latency of 1 to 8 cycles and backpressure (abort sweeps, below)

A sweep case (``abort_sweep`` in its JSON file) gives the delays, the victim and
background descriptors, and how often a victim has a second descriptor behind it. The
victims take 48 sequences in turn. Every sixteen victims fill the aborted set, so
ABORT_CTRL must show FULL right after the sixteenth ABORT. The host then checks the set,
has a seventeenth ABORT refused, and clears the sixteen sequences. Each victim may complete
OK or ABORTED, and every other descriptor must complete OK and bit-exact. At the end the
run prints where the aborts fell (before the victim's first read, while it reads, while it
writes, with nothing outstanding), how many distinct delays after RING_TAIL were reached
and the largest gap between them, and the most reads and write beats any abort let through.

Tests of this list that fail on the current engine are kept in
``dv/tests/known_failures.txt`` with the reason. The other top-level tests use the same
testbench and model.

Gate-level checks
-----------------

Two checks run on the netlist that ``make synth`` writes for bmb_top at full size (the
hierarchical netlist before placement, with the SRAM macros as black boxes). Neither runs
in CI, and both take the netlist from the ``BUILD`` folder of a finished ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Target
     - Simulator
     - What it checks
   * - ``make gls``
     - Verilator
     - The top-level testbench, scoreboard and reference model run against the netlist
       in place of the RTL, with random initial state as in the RTL tests. It runs
       four_sequences, fp8_one_page_b2b, int4_app_boundary, topk3_g1_20 and
       aw_waits_w_decode unless
       ``GLS_TESTS`` names other tests (a comma list)
   * - ``make gls-x``
     - Icarus
     - ``dv/gls/tb_bmb_gls_x.sv`` starts the netlist with every flop and macro output at
       X, holds reset for 8 cycles, then runs 300 idle cycles, writes INT_ENABLE, reads
       back INT_ENABLE, VERSION and STATUS (IDLE set) and idles for 50 more cycles. From
       the first cycle after reset it fails on any X or Z on o_arvalid, o_rready,
       o_awvalid, o_wvalid, o_bready, o_pready, o_pslverr or o_irq, sampled on every
       falling edge

Both use the SRAM macro models in ``rtl/macros``, which do not initialize their outputs.
The X check and the top-level testbench include the same clock, interfaces
(``bmb_axi_if`` and ``bmb_apb_if``) and bmb_top instance from
``dv/tb/bmb_top_harness.svh``, so both drive the netlist through the same connections.

Icarus uses the PDK's own cell models. Verilator does not take their UDP tables, so for
``make gls`` Yosys first turns the netlist into plain gates and flops with
``dv/gls/bmb_gls.tcl``. It reads the five RVT slow-corner Liberty files of the platform
without ``-lib``, so that every cell becomes a module built from the ``function``, ``ff``
and ``latch`` groups of its Liberty description. The macro models are read as black boxes.
The script then reads the netlist, checks the hierarchy, flattens everything but the
macros and writes it out as Verilog. Verilator builds that netlist much as it builds the
RTL, with the macro models and the options in ``dv/gls/bmb_gls.f``. The flops come out as
plain ``reg`` variables with no initial value, so they start from random state as in the
RTL tests.

The ten clock-gate cells (ICGx1 to ICGx8DC) describe their state with a ``statetable``
and give no function for their output, which ``read_liberty`` rejects. We pass
``-ignore_miss_func``, which leaves those cells out, so a netlist that used one would stop
at ``hierarchy -check``. The platform lists them as cells not to use.

Yosys reads the other sequential cells of the library as follows.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cells
     - Model
   * - DFFHQNx1 to x3, DFFHQx4
     - Flop on the rising clock edge
   * - DFFLQNx1 to x3, DFFLQx4
     - Flop on the rising edge of the inverted clock
   * - DHLx1 to x3, DLLx1 to x3
     - Latch, open while CLK is high (DHL) or low (DLL)
   * - SDFHx1 to x4, SDFLx1 to x4
     - Flop with its scan multiplexer in front
   * - DFFASRHQNx1
     - Flop with asynchronous set and reset. When both are asserted, QN is low, as the
       ``clear_preset_var`` attributes of the cell give

Two more checks of the script were run once by hand when it was written. Neither has a
make target or a script in the repository, so neither can be repeated as it stands.

In the first, the model of each of the 192 cells was compared with the PDK model in
Icarus, on every input combination of a combinational cell and on 2,000 random steps of a
sequential one, and no difference was found. The one exception is DFFASRHQNx1 when set
and reset are released at the same instant. That is a race, which the two models settle
differently, and released one at a time the two agree. The same comparison on the unit
netlists of bmb_kvbuf, bmb_smax_row and bmb_mac_score, each run for 3,000 cycles of random
inputs and resets, found no difference on any output.

In the second, the script was run on the unit netlists that the layout runs of commit
c0983b3 left for bmb_kvbuf, bmb_smax_row, bmb_mac_acc and bmb_mac_score. They use DFFHQx4
for every flop, TIEHIx1 and TIELOx1, and no latch, clock gate or other sequential cell.
With the four flattened netlists in place of their RTL and the RTL for the rest of the
engine, the eight tests of ``NETLIST_TESTS`` passed bit-exact in that run.

The C++ compiler needs about 100 MB for every MB of the largest generated function, so
``bmb_gls.f`` splits the functions and compiles the fast code at ``-O1`` and the code that
runs once at ``-O0``.

Both checks were run on the netlist that ``make synth`` wrote for commit 2a73e2d, whose
RTL differs from the release only in assertions and comments. It has about 565,000 cells
of 69 types and the 66 SRAM macros. Its one sequential cell is DFFHQx4 (46,090 flops),
beside TIEHIx1 and TIELOx1, so the flattened netlist holds no latch or clock gate. ``make
gls`` passes four_sequences bit-exact in 19,324 cycles, the same count as on the RTL, in
25 min with a peak of 8.7 GB in one process. ``make gls-x`` passes, with every control
output known in all 361 cycles from the release of reset. Icarus warns three times that it
does not support an ``ifnone`` edge path in the flop models. These are timing paths of the
``specify`` blocks, which the check does not use. Both had passed the same way on the
netlists of fcb5033 and 5c3b3db, before the broadcast select moved into bmb_mac_array.

Later netlists were checked with the same targets. On the FP8 netlist of 5b2b565, ``make
gls`` passed four_sequences and fp8_one_page_b2b in 23 min. On the INT4 netlist of
bcb10ec it passed four_sequences, fp8_one_page_b2b and int4_app_boundary in 37 min, each
bit-exact and in the same cycles as on the RTL, and ``make gls-x`` passed there too. On
the netlist of 343aa78, with sparse selection and the write master whose W beats do not
wait for their AW, ``make gls`` passed its five default tests in 41 min, each bit-exact and
in the same cycles as on the RTL, and ``make gls-x`` passed.

Yosys and Verilator need far more memory for this netlist than for the RTL, because every
gate of a cell function becomes a net of its own. The figures below were measured on the
netlist of fcb5033 with GNU time (``time -v``) and by sampling the process tree every 2 s.

.. list-table::
   :header-rows: 1
   :widths: 14 44 16 26

   * - Target
     - Step
     - Time
     - Peak memory
   * - ``make gls``
     - Yosys, flattening into gates
     - 192 s
     - 6.4 GB
   * -
     - Verilator, elaboration and C++ output
     - 603 s
     - 8.7 GB
   * -
     - C++ compile, two jobs
     - 552 s
     - 3.6 to 3.8 GB a job
   * -
     - four_sequences
     - 65 s
     - 48 MB
   * -
     - Whole target
     - 24 min 55 s
     - up to about 16 GB
   * - ``make gls-x``
     - Icarus compile
     - about 60 s
     - 5.8 GB
   * -
     - Simulation
     - about 80 s
     - 2.1 GB
   * -
     - Whole target
     - 2 min 26 s
     - 5.8 GB

Verilator peaks at 8.7 GB and still holds about 8.4 GB while it runs the C++ compile, so
``make gls`` can hold that and two compiler jobs at once, up to about 16 GB in all. Check
that this much memory is free before starting it. The compiler figures come from compiling
two of the four large C++ files again on their own, because the sampler missed the
compiler processes of the run. On the unit netlists the memory grew about linearly with
the cell count (470 MB in Yosys and 532 MB in Verilator for the 34,172 cells of
bmb_mac_acc), which gave 6 GB and 9 GB for the full netlist before it was run.

Frontend netlist check
----------------------

``make netlist-sim`` looks for RTL that the synthesis frontend reads differently from
Verilator, without running synthesis. Yosys reads the RTL through ``read_slang`` with the
file list, defines and options of ``make synth``, and writes the elaborated design as a
generic netlist of Yosys cells with the hierarchy kept (``dv/gls/bmb_netlist.ys``). The
top-level testbench then runs on that netlist with the macro models, as in ``make gls``,
on the tests named in ``NETLIST_TESTS`` (a comma list). It does not run in CI. Yosys
writes the netlist in a few seconds, Verilator allocates about 0.9 GB to build the
testbench on it, and it simulates at a little over half the speed of the RTL.

Part-selects at a variable offset (the ``$shift`` and ``$shiftx`` cells) are mapped to
multiplexers before the netlist is written. Yosys would write them back as part-selects
that can start below bit 0, for which Verilator returns zero in every bit, so the netlist
would fail where the logic is right.

The fault this check was written for is a bit-select or part-select of a signal whose type
is a signed typedef (``expo_t``, ``score_t``, ``wide_expo_t``, ``gap_t`` and
``norm_expo_t``, also as struct fields and array elements). The language makes the
select unsigned, but the frontend gives it the sign of the typedef. Where the select is
widened, indexes an array, or meets a signed operand (an integer constant, a signed
parameter or another such select), the netlist then treats it as signed. For example, with
``expo_t e`` holding 8, ``8'(e[3:0])`` is ``8'h08`` in Verilator and ``8'hf8`` in the
netlist, and ``e[3:0] > 7`` is true in Verilator and false in the netlist. We zero-extend
such selects by hand (``{4'b0000, e[3:0]}``) or wrap them in ``$unsigned()``, which the
frontend reads correctly. A select used as a shift amount or inside a concatenation is
read the same by both tools.

Place and route
---------------

Each unit is laid out by ``make pnr UNIT=name``. It runs the stock flow from synthesis to
detail routing, then ``syn/pnr_timing.tcl``, which reports setup and hold at WC and BC on
the parasitics of the layout, and ``syn/pnr_report.py``, which prints the unit's line of
the README table and fails on a miss. We ran the layouts one or two at a time in separate
build folders, because the detail route of a 30,000-cell unit takes about an hour and 10
to 15 GB. bmb_mac_acc peaked at 15.5 GB, and one run of bmb_smax_score beside it was
stopped by the kernel when memory ran out.

Every miss of an earlier layout, and every path found before placement that runs from
one unit port to another, was fixed in the RTL, and the unit was laid out again. The misses
were on paths that cross a unit boundary, where a unit's port has only its 1,250 ps
budget.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Unit
     - Miss
     - Fix
   * - bmb_wdma, bmb_rdma, bmb_kvapp
     - Setup -586, -191 and -318 ps at WC, and wdma's hold 2.8 ps at BC
     - wdma and rdma register their readys and kvapp its inputs. The 20 ps hold margin
       cleared the hold miss
   * - bmb_csr
     - A path from the APB write decode through bmb_cmdq back to the PSLVERR of a refused
       ABORT
     - PSLVERR comes from bmb_cmdq's PRESENT and FULL flags, which are flops
   * - bmb_smax_exp
     - Setup -44 ps at WC
     - The V scales are registered one stage before the fold
   * - bmb_kvbuf
     - Setup -162 ps at WC on the shared-bank read grants, made in the same cycle from
       the read and write valids
     - The grants are flops, and every beat into the shared macro waits a cycle in a
       write buffer (Design, Slot pool). The hold at the macros is described below
   * - bmb_sched
     - Four paths from one unit port to another, -279 to -394 ps before placement
     - The burst stage registers the abort flags, the status to cmdq is registered,
       translations go through a spare register and the sequencer works from a
       registered copy of the descriptor
   * - bmb_smax, bmb_norm
     - About 60,000 cells each, too large for one layout
     - Split into sub-modules, with the Q scale select, the row stream to norm, the row
       take into the reciprocal and the first half of an output beat registered
   * - bmb_mac_ctrl
     - Setup -257 ps at WC from i_cmd to o_cmd_ready, a path through the unit with no
       time at all
     - A one-entry command register at the input, so the ready comes from a flop. It
       costs a cycle only when the load stage is idle, and four_sequences still takes
       19,324 cycles
   * - bmb_mac
     - The parent held the broadcast-row select and the accumulator read ready, which
       no layout covered
     - The select sits in bmb_mac_array in front of its broadcast register and the ready
       is an output of bmb_mac_ctrl, made from its registers. Every top-level test gives
       the same cycles
   * - bmb_kvbuf, with the FP8 token exponents
     - Setup -0.9 ps at WC from the slot write port through the beat maximum and the
       merge into the exponent entries
     - The byte exponents are registered as the beat is written, and their maximum is
       taken and merged in the next cycle, with the burst done taken a cycle late, so a
       slot turns READY a cycle later than before (Design, Token exponents). A first
       version that registered the maximum itself still left the tree behind the port's
       half period, at +1.1 ps before routing, and was not routed. The layout of the
       registered byte exponents then missed by 5.2 ps on another path, from the load
       port's slot input through the D = 128 compare to the register of ``o_load_exp``.
       The load port now returns the token's two entries and bmb_kvdec takes the larger,
       and that layout passed with +284.5 ps at WC

bmb_kvbuf passed on its third attempt. The first two, at 25 % and 35 % utilization,
stopped at clock tree synthesis when hold repair reached the flow's buffer limit. With the
flow stopped after clock tree synthesis, the clock latency at BC was 245.7 to 403.1 ps at
the nine macro clock pins and 204.1 to 286.7 ps at the registers, so the clock reached the
write-buffer flops 154.3 ps before the shared macro they feed. Before repair, 1,170 of the
1,277 endpoints under the 20 ps hold margin were macro pins. The worst hold path, at
-149.9 ps, ran from ``buffer_data_r[5]`` to ``wd_in[5]`` of the shared macro, whose Liberty
gives a hold time of 50 ps. The sink clustering settings of clock tree synthesis,
``-balance_levels`` and ``-delay_buffer_derate`` changed nothing. Clock tree synthesis
with ``-no_insertion_delay`` alone left 150 macro pins failing, and placing the macros by
script alone left 668. Both together left none. ``syn/bmb_kvbuf_macros.tcl`` places the
nine macros as one block of three columns of three around two channels, at 45 %
utilization, and the ``CTS_ARGS`` of bmb_kvbuf include ``-no_insertion_delay``, so the
macros are sinks of the register tree. Hold repair then inserted 288 and later 23 buffers.
After routing the worst macro pin had +30.7 ps at BC and the unit +19.4 ps. Its detail
route took 1 h 28 min and up to 10.5 GB.
