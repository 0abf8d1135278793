Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements
and the plan. A second reading of the plan added the cases R2-1 to R2-6. Each row gives
the failing case as it held for the plan, how the design answers it, and the test or run
that covers it. A row whose test has not been written says so.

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
     - A cancelled slot expects only the bursts issued and is freed by its own
       consumer. The slot pool has the cancel port. Abort itself is not built yet.
     - Not built yet
   * - DR-6
     - Abort on an out-of-range page while a block-table read is in flight. The queue
       entry is reused and the late beat fills the new descriptor's translation line.
     - High
     - A descriptor keeps its queue entry and translation lines until every read has
       returned and every write has its B response.
     - Retirement waits for the queue entry's read and write busy flags (bmb_cmdq). The
       abort that makes the case reachable is not built, so no test exercises it yet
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
     - Not built yet. The rule is in the specification: an abort covers every later
       descriptor of that sequence until the host clears it.
     - Not built yet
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
     - Open. The fix (a residual query row broadcast after each INT8 row, with wider
       score banks) changes the Q buffers, the array schedule and the SRAM budget.
     - accuracy_full (make accuracy) measures a worst error of 3.17 %, above the limit,
       so the case holds and is listed in the README
   * - R2-6
     - With QK of the next tile before the last PV, slot order and array order differ at
       a tile boundary, and a pool full of the next descriptor's append rows hangs.
     - High
     - The array does not overlap tiles, so slots are allocated in the exact order the
       array uses them.
     - Every prefill test with several tiles (prefill_causal, short_prefill,
       mixed_dims) and long_random
