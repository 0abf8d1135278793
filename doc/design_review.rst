Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and
the plan. A second reading of the plan added the cases R2-1 to R2-6. The later changes
to the architecture (sequence abort, run-ahead reads with per-descriptor pending-append
entries, tile overlap and the residual query row) were reviewed the same way before
their RTL, by a reviewer who had only the requirements and the changed specification,
which added RV-1 to RV-16. A code review of the RTL found RV-18 to RV-20, and a design
review of the changes that answer them found RV-17 and RV-21 to RV-28. The plan of the
FP8 KV format was reviewed in the same way before its RTL, which added FP8-1 to FP8-3.
The 4-bit format and sparse page selection have sections of their own below. Each row
gives the failing case as it held for the reviewed text, how the design answers it, and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two queued descriptors of one sequence. The first appends into page 1 and waits
       for its B responses before reading page 1. The second reads page 1 too, appends
       only to page 2, and so bypasses the blocked item and reads stale K, V and scales.
     - High
     - A pending-append table keyed by physical page. Items are handled in program
       order, so every entry present when a read is checked belongs to the same or an
       earlier descriptor, and a read of a page with an entry waits.
     - Top-level tests same_seq_dr1, same_seq_dr1_ramp and reset_append with slow B
       responses. The testbench flags any read address that overlaps an append write
       still without its B. Directed case in tb_bmb_sched. The message model checks the
       rule with any memory order
   * - DR-2
     - Score bank chosen by page parity. A tile with an odd page count is followed by
       QK of the next tile's first page in the same bank, which overwrites rows the
       softmax has not read.
     - High
     - A running page counter, never restarted, picks the bank and travels with the
       page commands.
     - Top-level test one_page_b2b (one-page tiles back to back at D = 64 and 128 with
       16 rows), and the back-to-back single-page tiles of tb_bmb_mac
   * - DR-3
     - Q buffer chosen by tile parity with one set of Q scales. In decode every
       descriptor is tile 0, so the next descriptor's Q overwrites rows still in use.
     - High
     - A running tile counter picks the Q buffer. Each buffer keeps its row scales and
       returns to bmb_qload only after bmb_smax has finished the tile.
     - Top-level test one_page_b2b, seven queued one-page decode descriptors with
       different Q, checked bit for bit
   * - DR-4
     - Scores on a plateau 8 log2 units above the first page. Left-shifted page
       partials of up to 2^27 saturate the accumulator after about 17 pages.
     - High
     - Replaced by the accumulator exponent rule of the numerics section: the reference
       follows the page's block exponent, left shifts are limited to 8 and a bound on the
       row's magnitude forces a right shift before 2^30 is reached.
     - The plateau case of tb_bmb_smax over 32,768 tokens, checked bit for bit against
       the reference model, and the accumulator bound kept by the control rule
   * - DR-5
     - Abort while a slot has 2 of its 4 bursts issued. The slot never fills and its
       consumer hangs, and a slot freed at abort can be reused and then discarded.
     - High
     - A cancelled slot expects only the bursts rdma accepted and is freed by its own
       consumers in order. The burst stage is the only source of cancels.
     - tb_bmb_rdma_kvbuf (cancels with reads in flight and with all 24 IDs busy, then
       every slot and ID free), err_page_beat, abort_clear and the err_random tests, and
       the slot-pool proof with cancel (make formal)
   * - DR-6
     - Abort on an out-of-range page while a block-table read is in flight. The queue
       entry is reused and the late beat fills the new descriptor's translation line.
     - High
     - A descriptor keeps its queue entry and translation lines until every read has
       returned and every write has its B response.
     - Retirement waits for the entry's segments in sched, bursts in rdma, block-table
       reads in bwalk and writes in wdma. err_bt_beat, err_range_read and the err_random
       tests abort with block-table reads outstanding
   * - DR-7
     - Short-context prefill at D = 64 with 16 rows. With one accumulator set, PV of
       each tile waits about 96 cycles for bmb_norm.
     - Medium
     - Tiles with R x D of at most 1,024 alternate between the halves of the
       accumulator file.
     - Top-level test short_prefill, whose read-port use is reported in the README
   * - DR-8
     - A 64-bit descriptor store needs eight writes for two beats that arrive in two
       cycles while RREADY must stay high.
     - Medium
     - The descriptor store is a 64 x 256 single-port macro written one beat per cycle.
     - Every top-level test fetches two-beat descriptors with RREADY held high, and the
       testbench checks RREADY and every field through the outputs
   * - DR-9
     - A tile that starts from an idle array has only QK(1) as the softmax window, so
       PV(0) waits.
     - Low
     - None. Because tiles do not overlap in the array, every tile waits for the
       softmax before its first PV and after its last QK, not only one after an idle
       start. The cost is stated in the design.
     - Read-port use of short_prefill in the README
   * - R2-1
     - Two steps of one sequence share a page. A appends position 16 and reads page 1,
       B appends position 17. If B's append entry is visible to A's read, A waits for
       B's append, which waits for A's reads, and the engine hangs.
     - High
     - Items are handled in program order, so B's entry is made only after A's reads
       have issued, and B's writes wait for A's reads to return.
     - Top-level test shared_page_steps and its directed case in tb_bmb_sched. The
       issue-pipeline model shows the livelock with one shared entry per page
   * - R2-2
     - A half-size tile followed by a full-size tile. PV of the second tile writes both
       halves while bmb_norm still reads the first.
     - High
     - The first PV of a tile waits until bmb_norm has released every half the tile
       writes.
     - Directed case in tb_bmb_mac: a half-size tile followed by a full-size tile with
       a slow normalizer
   * - R2-3
     - After an abort of one step, a later step of the same sequence reads a page whose
       append never happened and completes with good status.
     - High
     - An abort covers every later descriptor of the sequence, queued or fetched
       afterwards, until the host clears it (Interface, Errors and abort).
     - err_write_append and err_app_source, where a later step that reads the appended
       page completes ABORTED
   * - R2-4
     - The accumulator reference 8 units above the maximum rounds away pages 13 log2
       units below the maximum, and ignores the V scale.
     - High
     - The reference follows the page's block exponent, which includes the V scale,
       with no offset.
     - Top-level accuracy tests accuracy_ci and accuracy_full against float64 attention
   * - R2-5
     - INT8 rounding of the query alone can exceed the 1.5 % error limit at 40-nat
       score spreads.
     - High
     - A 4-bit residual row is broadcast after each INT8 query row and the score banks
       hold a 26-bit combined dot (Numerics, Row quantizer and Scores).
     - accuracy_full (make accuracy) and accuracy_ci, with the README's figures
   * - R2-6
     - With QK of the next tile before the last PV, slot order and array order differ at
       a tile boundary, and a pool full of the next descriptor's append rows hangs.
     - High
     - Every slot of a tile is allocated before the next tile's items, and the array
       runs commands in the order they arrive, so it never waits on a later item while
       holding an earlier one. A look-ahead that let the next tile's first QK overtake
       the last PV was later removed (Design, Page pipeline).
     - prefill_chunks_d128, prefill_causal, short_prefill, mixed_dims, long_random, and
       the slow-softmax tile cases of tb_bmb_mac (with a slot that is not READY)
   * - RV-1
     - A dropped or cancelled segment of an aborted descriptor never reaches its last
       beat, so the write-after-read count stays up and kvapp waits forever on a later
       chunk.
     - High
     - The count covers a segment from its step until its bursts are accepted, and a
       drop or cancel takes it off. kvapp takes an aborted chunk's rows without the
       wait.
     - abort_clear, err_write_append and the err_random tests; the message model's
       dropped-segment variant
   * - RV-2
     - Abort between the two Q steps of a D = 128 tile of more than 8 rows leaves a
       slot without a consumer or the Q buffer never ready.
     - High
     - An item that has started finishes all its steps, with zero-burst slots when
       aborted.
     - tb_bmb_sched (mid-tile aborts at D = 128), err_q_row
   * - RV-3
     - PAGE_RANGE on the second page of an append chunk after the first page's entry
       was counted leaves the entry behind.
     - High
     - A started chunk always pushes its kvapp command with the aborted bit, and kvapp
       withdraws every count.
     - tb_bmb_sched (PAGE_RANGE on a chunk's second page), err_range_append
   * - RV-4
     - An entry retires while a block-table request of it waits for rdma, and the late
       beats land in a reused walker line.
     - High
     - Retirement also waits for bwalk's and sched's per-entry busy flags.
     - err_bt_beat, err_range_read, the err_random tests
   * - RV-5
     - The aborted set is full of host aborts whose descriptors sit behind an errored
       one, and no CLEAR is allowed.
     - Medium
     - The host may CLEAR at any time, and descriptors already aborted stay aborted.
     - abort_set_full, tb_bmb_cmdq_abort
   * - RV-6
     - A host ABORT and an error insertion enter the set in one cycle and overfill it
       or enter one sequence twice.
     - Medium
     - One insertion per cycle, host first, with a presence check that sees both.
     - tb_bmb_cmdq_abort
   * - RV-7
     - A host ABORT after the record write is issued changes the status of a record
       already in flight.
     - Medium
     - The status is frozen when the record write is issued.
     - tb_bmb_cmdq_abort, abort_after_records
   * - RV-8
     - Descriptor fetches return out of order, so a mask made at beat arrival misses an
       older entry of the sequence.
     - Medium
     - The older mask and the landing checks use an in-order landing pointer.
     - tb_bmb_cmdq_abort, four_sequences with its interleaved sequences
   * - RV-9
     - An ABORT in the cycle a descriptor of its sequence lands misses it.
     - Medium
     - ABORT bypasses into the landing check, and Interface defines the cut-off cycle.
     - tb_bmb_cmdq_abort
   * - RV-10
     - The protocol models described one shared entry per page and no park queue,
       cancel or withdraw.
     - Medium
     - Both models were rewritten with run-ahead reads, per-descriptor entries, cancel,
       withdraw and aborts, and rule-removal variants must fail.
     - make model
   * - RV-11
     - The residual clamp at 7 doubles the query error of some elements.
     - Low
     - Accepted and stated in Numerics, Error budget.
     - accuracy_full
   * - RV-12
     - The look-ahead QK can read a Q buffer that still holds the tile before.
     - High
     - A per-buffer flag, set by the last QK of a tile and cleared when qload refills
       the buffer, gates every first QK. It stays now that the look-ahead is gone, as an
       interlock that does not depend on how soon smax hands the buffer back.
     - tb_bmb_mac tile cases, one_page_b2b
   * - RV-13
     - Several cancels are needed in one cycle on one cancel port.
     - Medium
     - Every cancel comes from the burst stage, one per cycle, at most once per slot.
     - tb_bmb_sched (abort of parked segments), kvbuf assertions
   * - RV-14
     - "No further read or write" had no time bound for requests already queued in the
       masters.
     - Medium
     - Interface says that requests already taken by the read or write master still go
       out.
     - The testbench accepts them for aborted descriptors only
   * - RV-15
     - The normalizer limit in Throughput was stale after the residual change.
     - Low
     - Corrected.
     - None needed
   * - RV-16
     - Draining skip translations of a long aborted prefill holds up other sequences.
     - Low
     - bwalk emits nothing more for an aborted entry, and sched drops translations by
       queue entry.
     - tb_bmb_sched, err_random tests
   * - RV-17
     - A tile without pages pushes no mac command, yet qload's fill of its Q buffer
       clears the flag set by the last QK of the tile two before. If the next tile on
       that buffer is waiting in mac when the fill completes, or norm is held by the
       write port, that tile can start its first QK on the empty tile's queries, and the
       outputs are wrong with status OK.
     - High
     - bmb_sched_seq pushes mac one no_pages marker per tile without pages, in the step
       of its smax no_pages command. mac takes the marker on a ready buffer that is not
       spent, sets the flag and pulses smax, and smax hands the empty tile's buffer back
       only after that pulse. Every fill is then spent by one tile in mac's order
       (Design, Page pipeline). A first try without the hold in smax could spend the
       next tile's fill and hang.
     - tb_bmb_mac tiles without pages (fails without the marker), tb_bmb_sched tiles
       without pages, tb_bmb_smax empty_tiles (markers ahead of and behind the no_pages
       commands, fails without the hold), the marker assertions of bmb_mac_ctrl and
       bmb_smax, the empty_tiles_qbuf, empty_tiles_window, empty_tiles_run_ahead and
       empty_tiles_random tests (empty_tiles_qbuf, empty_tiles_qbuf_fast and
       empty_tiles_random_2 hang without the hold), and empty_tiles_first_fast,
       empty_tiles_long_run, reset_empty_tiles, empty_tiles_errors and
       empty_tiles_abort_clear, which fail without the fix (Verification)
   * - RV-18
     - The walker cache held two lines, so every tile of a prefill chunk over a context of
       up to 64 pages read its block table again (prefill_long_context read 90 beats where
       16 hold its pages).
     - Medium
     - 64 entries in 4 lines, kept for the later jobs of their descriptor, with the
       victim order and the read-once rule of Design, Block-table walker. The page
       numbers sit in a 1R1W RAM, so the flops do not grow.
     - prefill_long_context (16 of 16 beats), and the block-table beat check of every
       top-level test
   * - RV-19
     - A block table that maps two logical pages of one append to one physical page puts
       more than 16 tokens on one pending-append entry, and the 7-bit count wraps. A
       read can then pass its append, or the entry never drains and the queue stops for
       every sequence.
     - High
     - Consecutive logical pages with equal entries abort the descriptor with PAGE_ALIAS
       (status 6), and an add that would take an entry past 64 aborts it the same way,
       so a count never wraps (Interface, Repeated append pages).
     - alias_adjacent, alias_adjacent_bp, alias_far_ok, the repeated-page and full-entry
       cases of tb_bmb_sched and tb_bmb_cmdq_abort, a_add_no_overflow
   * - RV-20
     - The look-ahead that let the next tile's first QK overtake the last PV fired at
       most 5 times in a prefill run and gave no gain there beyond the spread between
       seeds.
     - Low
     - Removed from bmb_mac_ctrl, with the measurement in Design, Page pipeline.
     - Whole suite bit-exact, R2-6
   * - RV-21
     - The pending-append table keyed pages by their low 28 bits, so at D = 64 two
       distinct pages 2^28 apart shared an entry, and a correct append of more than 16
       tokens across them could end with PAGE_ALIAS or OK depending on write timing.
     - Medium
     - The key takes bit 28 of the page number at D = 64 (29 bits), so within one head
       size two keys are equal only for two pages in the same memory.
     - tb_bmb_sched case of two pages that differ in bit 28
   * - RV-22
     - Interface said that no token of a repeated page is written, which a count-limit
       abort contradicts when earlier chunks of that page were already written.
     - Medium
     - The text and the Design example now say which chunks may be written.
     - The scoreboard treats every token slot of an aborted append as unknown
   * - RV-23
     - The error record and SEQ_ABORT text did not list PAGE_ALIAS.
     - Medium
     - Added, as the RTL already records it.
     - alias_adjacent checks ERR_STATUS and SEQ_ABORT
   * - RV-24
     - The append range formula was not empty for app_count = 0, so a later page's
       entry could seem to give PAGE_RANGE.
     - Medium
     - Interface says the range is empty and no append walk job is sent.
     - Decode tests without appends in accuracy_ci and long_random
   * - RV-25
     - PAGE_RANGE and PAGE_ALIAS can be found in one step with no rule for which wins.
     - Low
     - PAGE_RANGE wins and an out-of-range page is never added.
     - tb_bmb_sched out-of-range and repeated page in one append
   * - RV-26
     - The macros total 40,848 bytes, above 40 KB if a KB is 1,000 bytes.
     - Medium
     - None in the RTL. The project counts a KB as 1,024 bytes, as for its 2 KB slots,
       and Design, Storage gives the byte count.
     - make synth
   * - RV-27
     - Throughput still said the next tile's first QK fills the wait at a tile boundary.
     - Low
     - Corrected, with the idle time stated.
     - None needed
   * - RV-28
     - The walker rule cannot be told apart at the ports for descriptors that share one
       block table.
     - Low
     - Design says the testbench checks the sum per table, and only a lower bound once
       a descriptor on it was aborted.
     - The block-table beat check
   * - FP8-1
     - D = 128, G = 8 decode of FP8 pages. V(0) is allocated after K(1), and with random
       latency its beats can land long after K(0)'s. smax folds page 0's V scales during
       QK(1) and reads V token exponents that are still the zeros written at allocation,
       so every weight of the page comes out too small, with status OK.
     - High
     - At D = 128 sched sends smax the V slot of every page, and smax holds an FP8 page
       until that slot is READY and its V exponents are read. The slot-pool argument is
       redone in Design, V slot wait.
     - fp8_v_late, fp8_v_late_fast and fp8_reset_v_late with the V halves of D = 128
       pages held back, throughput_decode_fp8, the cover point fp8_fold_waits_v_slot, and
       the FP8 case of tb_bmb_smax
   * - FP8-2
     - D = 64 FP8. mac reads the last V word of a slot and releases it, and in the next
       cycle a waiting K step gets the slot and its exponents are cleared. A decoder that
       looked the exponent up a cycle after the bank read would see 0 and decode the
       token wrongly in every row.
     - High
     - Both exponent ports of kvbuf sample the entries in the cycle of the read and
       return them from a register. kvbuf asserts that no slot is read unless it is
       READY.
     - tb_bmb_rdma_kvbuf with reads in the release cycle, which also reaches the kvbuf
       cover of a reallocation right after a load. The top-level tests fp8_slot_reuse,
       fp8_one_page_b2b and fp8_one_page_b2b_fast reuse slots quickly and pass bit-exact,
       but none of them can reach that exact cycle, because bmb_mac releases a slot in the
       cycle after its last load (Verification, Cover points)
   * - FP8-3
     - The storage table gave partial-score banks of 352 bits and 36.9 KB of macros in
       all, which suggests that 28-bit FP8 scores overflow the banks and need rounding,
       and that a macro can be added.
     - Low
     - The banks are 460 bits wide and hold 448, so no score is rounded, and the
       exponents stay in flops because the macros already total 40,848 bytes.
     - make synth: the macro count and byte total

4-bit KV format
---------------

The plan of the 4-bit KV format with group scales was reviewed by one reviewer with the
requirements, the plan and the project's documents, before design work, which added
INT4-1 to INT4-4. The reviewer also went through the one-cycle sub-scale read per block
and the decoder register, the slot words and burst counts, cancelled slots and error
responses on sub-scale bursts, INT4, INT8 and FP8 descriptors in flight together, the
read IDs and latency cover, the storage budget and the accuracy of g x q, and found no
fault there.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - INT4-1
     - An INT4 token makes six write bursts, because its sub-scales sit in other beats
       of the side entry. Counting six per token against the limit of 64, a D = 64
       prefill of tokens 0 to 15 of one page in two chunks of 8 adds 48 and then 48
       more before any B response returns, so the second chunk is turned away with
       PAGE_ALIAS on a correct block table. Counting four, a one-token append drains
       after four of its six B responses, a parked read goes out before the sub-scale
       writes land and returns stale data with status OK, and the last two responses
       take a freed entry below zero.
     - High
     - Chunks add and kvapp withdraws 6 per INT4 token, and the per-page limit for INT4
       is 96 (16 tokens), which the fold's room check also uses (Design, INT4 KV format,
       Pending appends).
     - int4_prefill_chunks2, int4_prefill_chunks2_fast, int4_prefill_chunks4 and
       int4_prefill_chunks4_fast (16 tokens of one page in two and in four chunks, with
       slow B responses), int4_decode_append_readback and
       int4_decode_append_readback_fast (a one-token append read back at once, with slow
       B responses on the sub-scale writes), all bit-exact, the INT4 cases of
       tb_bmb_sched and the pending-count assertions of bmb_sched_pend
   * - INT4-2
     - The plan replaced the read-port target with a token-rate figure for INT4 pages.
       At D = 128 and G = 8 an INT4 page is 68 beats and takes about 130 array cycles,
       of which QK alone takes 64, so the port is busy at most about 52 % and 90 %
       would need more MACs than the requirements allow.
     - High
     - The 90 % target stands. The read-port figure of the target case with INT4 pages
       is measured, reported and listed as a known miss with its bound. The token rate
       (at least 95 % of the tokens per cycle of INT8 pages) is a second check, not a
       replacement (Design, INT4 KV format, Read port and token rate).
     - throughput_decode_int4, which reports both figures
   * - INT4-3
     - The pending-append table keys a page by the address bits of a 2 KB (D = 64) or
       4 KB (D = 128) page. INT4 pages are half that, so pages 5 and 2^29 + 5 of an INT4
       pool at D = 64 share a key, and a correct block table can complete with
       PAGE_ALIAS.
     - Low
     - INT4 pages are keyed by one more bit, 30 at D = 64 and 29 at D = 128
       (Interface, Repeated append pages).
     - int4_key_pages, int4_key_pages_bp and int4_key_pages_d128, INT4 appends to two
       pages whose numbers differ only above the INT8 key, bit-exact and OK, and the
       matching case of tb_bmb_sched
   * - INT4-4
     - An all-zero row has A = 0, so every group is both all-zero (g = 0) and the group
       that holds A (g = 15), and q = x x 105 / (A g) divides by zero. The stored
       nibbles are undefined, and the reference model and the RTL can disagree.
     - Low
     - A row with A = 0 writes zero data, zero sub-scales and a zero scale (Numerics,
       INT4 encode).
     - int4_zero_tokens and int4_zero_tokens_bp, all-zero K and V tokens checked byte
       for byte in memory

Sparse page selection
---------------------

The plan of top-k page selection was reviewed by one reviewer with the requirements and
the whole plan, before design work, which added TOPK-1 to TOPK-4. The reviewer also
recomputed the read-port budget of the target case with the scoring phase run ahead of
the attention phase (about 97 %) and found it sound.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TOPK-1
     - The scoring phase of the next tile runs ahead of the attention phase of the
       current one. Take two queued sparse prefill descriptors D1 and D2 of one sequence,
       where D2 appends KV page 39 and the summary page that holds page 39's summary, and
       D1's last tile reads page 39. D2's appends wait for D1's reads under the
       write-after-read rule, D2's scoring phase waits for the summary page's pending
       writes, D1's last attention phase waits for page 39 behind them, and the array
       waits for D2's scoring phase with every slot full. The engine hangs.
     - High
     - The scoring phase of a tile goes ahead of the attention phase before it only when
       both tiles belong to one descriptor or to descriptors of different sequences. A
       later descriptor of the same sequence keeps its appends and its scoring phase
       behind, and summary-page reads count as page reads for the write-after-read rule
       (Design, Sparse page selection, Phase order).
     - topk1_same_seq_prefill, topk1_same_seq_prefill_fast and topk1_same_seq_mixed,
       bit-exact, OK and without a hang, the monitor's phase-order check that no
       scoring phase of a later descriptor starts before the attention phase of an
       earlier one of its sequence, and the planner's assertions that nothing is hoisted
       over a descriptor of the same sequence
   * - TOPK-2
     - Tiles with no scoring or attention items. A sparse tile with c = 0 has no scoring
       phase, so the sequencer waits for a selection that never comes or pairs the next
       tile's selection with this one. An abort after the scoring phase and before the
       attention phase leaves no page on which smax could finish the tile, so its Q
       buffer is never handed back and every sequence hangs. An error response on the
       first summary-table beat leaves the scoring phase with no item at all.
     - High
     - A tile with c = 0 is a dense tile and expects no selection. Every scoring phase
       that the sequencer starts, or skips after an abort, sends smax at least one
       command, so bmb_topk hands over exactly one selection per scoring phase, empty
       for an aborted one. An aborted attention phase sends the marker of an empty tile,
       which hands the Q buffer back and moves the tile and accumulator-half counters on
       (Design, Sparse page selection, Markers and aborts).
     - topk2_c0, topk2_abort_between and topk2_err_first_sumtable, with the right
       status and the other sequences bit-exact, the sparse_abort and sparse_err tests,
       the assertions of bmb_sched_seq, bmb_sched_plan and bmb_topk that pair scoring
       phases with tile info and selections, and the cover points sparse_c0_tile and
       sparse_a_aborted
   * - TOPK-3
     - With selection, c and the row maximum of each summary score depend on which rows
       share a tile, so 20 query tokens at G = 1 cut as 16 + 4 or as 10 + 10 select
       different pages. Design stated TQ = floor(16 / G), and Interface did not.
     - Medium
     - Interface states the tile cut (Descriptor), and the reference model follows it.
     - topk3_g1_20 and topk3_g3_9, sparse prefill of 20 tokens at G = 1 and of 9 tokens
       at G = 3, bit-exact
   * - TOPK-4
     - The requirement that every page of the context is read exactly once per tile
       fails on every sparse tile, and the plan did not say what to check instead.
     - Low
     - For a sparse tile, each selected page and each window page exactly once, each
       summary page 0 to ceil(c / 16) - 1 exactly once, and no other page (Interface,
       Sparse page selection).
     - The testbench monitor's read check in that form, with the reads of every sparse
       tile from the reference model, on every sparse test
