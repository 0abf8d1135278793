Verification
============

The engine is checked against one transaction-level reference model written from the
Interface and Numerics sections. The model (``dv/model/bmb_refmodel.py`` on top of
``dv/model/bmb_numerics.py``) processes descriptors in ring order and gives every output
byte, log-sum-exp value, appended byte and completion record bit for bit. The testbench
compares the engine's writes with it, so a test passes only if every byte the engine
writes is expected and every expected byte is written.

Top-level testbench
-------------------

The testbench in ``dv/tb`` is class-based SystemVerilog run in Verilator with assertions
on and random initial state. A Python host model (``dv/model/gen_case.py``) builds each
case from a JSON file in ``dv/tests/cases``: the descriptor ring, block tables with random
page placement, KV pages and scale lines, queries and append rows. It runs the reference
model and writes the initial memory, the expected bytes and the expected page reads.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - AXI memory
     - Read latency uniform over a range (150 to 300 cycles by default), return out of
       order across IDs with interleaved beats, random RVALID gaps, backpressure on AR, AW
       and W, random B delay, and SLVERR at chosen addresses
   * - APB driver and host
     - Programs the rings, raises RING_TAIL at once or in steps, services the interrupt,
       checks record order and status, and ends when every record is in and IDLE is set
   * - Scoreboard
     - Checks every strobed byte of every W beat against the expected bytes and, at the
       end, that every expected byte was written
   * - Monitors
     - At most 24 reads outstanding, every R beat for an open ID, every KV-pool beat read
       exactly as often as the tiles need and none other, no block-table beat past the last
       page, no read of a beat with an append write still waiting for its B (DR-1), no
       write to a beat with a read outstanding, completion records in ring order and only
       after the B of every write of their descriptor, AXI burst rules, RREADY and BREADY
       high out of reset, nothing accepted or driven during reset
   * - Reset
     - ``+reset_at`` resets the block in mid-traffic, checks the ports during reset and an
       APB access in the first cycle after it, then runs the whole case again
   * - Watchdog
     - A run fails after a set number of cycles without any AXI handshake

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
     - Four sequences interleaved in the ring, also with backpressure and with resets
   * - prefill_causal, short_prefill
     - Chunked prefill with three or more tiles under the causal mask, and short contexts
       (DR-7)
   * - window_masked
     - A sliding window that leaves rows fully masked (zeros and the empty mark)
   * - mixed_dims
     - D = 64 and 128 with G = 1, 8 and 16 back to back
   * - append_new_page
     - An append that opens a page the block table has just grown
   * - zero_k
     - All-zero K tokens with scale 0
   * - one_page_b2b
     - Back-to-back one-page descriptors with different queries (DR-2, DR-3)
   * - same_seq_dr1, shared_page_steps
     - Two steps of one sequence on a shared page with slow B responses (DR-1 and the
       livelock case of the second review)
   * - shared_page_queue
     - The shared-page steps of R2-1 with slow B responses and three decodes of other
       sequences queued behind, whose reads a sequencer that runs ahead can issue while
       the shared page waits
   * - prefill_chunks_d128
     - Two causal prefill chunks of one sequence at D = 128, the second appending 32
       tokens (R2-6)
   * - malformed
     - Malformed descriptors among good ones
   * - long_random
     - A long random mix with light backpressure
   * - throughput_decode
     - The read-port target case, which must reach 90 %
   * - decode_g16_d64, decode_g16_d128
     - Decode with 16 rows per tile, four sequences of 4,096 tokens, for the read-port use
   * - short_decode_mix
     - Twelve sequences with contexts of one to three pages, one appended token each and
       slow B responses, for the read-port use
   * - accuracy_ci
     - 200 random heads against float64 attention (``make accuracy`` runs all 2,000)

Unit testbenches cover the hardest units in more detail: the read master with the slot
pool (random return order, all 24 IDs busy, reset with reads outstanding, cancel), the
sequencer with the walker (the protocol models' cases as directed tests), the MAC
(back-to-back single-page tiles, a half-size tile followed by a full-size one), the
softmax with normalization (rescale at growth 8 and 9, the plateau over 32,768 tokens,
zero scales, masks, saturation, bit-exact against the reference model), the quantizer
with the append unit, the write master and the RAM wrappers.

Cover points
------------

The testbench counts these at the ports, and ``make coverage`` reports any that stayed
at zero: all 24 read IDs outstanding, a read returned out of order, interleaved R beats,
an R beat taken with every ID busy, an empty-row log-sum-exp write, an append that opens
a page, a page read right after its append's B, back-to-back one-page descriptors, and a
reset in mid-traffic.

Formal and mutants
------------------

SymbiYosys proves the reorder buffer (ID pool, beat steering, burst credits, slot states)
and the append hazard (no page read while a write to the page is owed) at full size. The
same properties run as concurrent assertions in Verilator. Thirty one-line faults drawn
across the units are kept in ``dv/mutants/mutants.tsv``, each with the test that should
catch it.

Planned error tests
-------------------

Sequence abort is not built, so these cases are in the plan but not in the test list:
a CSR abort and SLVERR injected in the middle of a page with all 24 IDs busy, followed by
a check that every slot and ID returns to free (DR-5); an out-of-range page while a
block-table read is outstanding, with the next descriptor in the same queue entry (DR-6);
a failed append followed by a later step of the same sequence, which must complete with
a non-OK status (second review, case 3); and an append whose own source read fails, whose
pending-append entry must be withdrawn.
