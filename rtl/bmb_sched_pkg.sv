// Types passed between the bmb_sched sub-modules
package bmb_sched_pkg;
  import bmb_pkg::*;

  // Addresses in 32-byte beats
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int SCALE_LINE_W = AXI_ADDR_W - 6;

  // Pending-append table. The key is the page number within the 40-bit address space, 29
  // bits at D = 64 and 28 at D = 128, one more for INT4 pages of half the size, so two pages
  // of one head size and format share a key only when they share memory. An entry counts
  // four writes per token, six for INT4, and holds at most 16 tokens either way.
  localparam int PEND_ENTRIES = 16;
  localparam int PEND_INDEX_W = 4;
  localparam int PEND_COUNT_MAX = 64;
  localparam int PEND_COUNT_MAX_INT4 = 96;
  localparam int PEND_COUNT_W = 7;
  localparam int PEND_ADD_W = 6;
  localparam int WITHDRAW_W = 2;
  localparam int PEND_PAGE_W = AXI_ADDR_W - 10;

  // Park queue for page segments that wait on appends
  localparam int PARK_DEPTH = 4;

  // Read segments hold at most one slot, 64 beats
  localparam int SEG_BEATS_W = 6;

  // Append chunks
  localparam int CHUNK_TOKENS_D64 = 8;
  localparam int CHUNK_TOKENS_D128 = 4;

  // A sparse tile with candidates is a scoring phase S and an attention phase A, and the
  // planner may put the next tile's S between them
  typedef enum logic [2:0] {
    REC_DESC   = 3'd0,
    REC_CHUNK  = 3'd1,
    REC_TILE   = 3'd2,
    REC_END    = 3'd3,
    REC_SPHASE = 3'd4,
    REC_APHASE = 3'd5
  } rec_kind_e;

  // resume marks a descriptor record repeated ahead of an A phase that was held over the
  // next descriptor's first items; it reports no status
  typedef struct packed {
    qid_t qid;
    logic resume;
    logic malformed;
    logic d128;
    logic fp8;
    logic int4;
    logic causal;
    logic [GROUP_W-1:0] group;
    pos_t ctx_len;
    pos_t window;
    addr_t kv_base;
    addr_t scale_base;
  } rec_desc_t;

  // add0 and add1 are the table counts of the chunk's first and second page, and room0 and
  // room1 the most each entry may hold before that add
  typedef struct packed {
    pos_t pos;
    logic [2:0] tokens_m1;
    logic [PEND_ADD_W-1:0] add0;
    logic [PEND_ADD_W-1:0] add1;
    logic [PEND_COUNT_W-1:0] room0;
    logic [PEND_COUNT_W-1:0] room1;
    logic two_pages;
    logic new_page;
    logic first;
    logic summary;
    addr_t src_addr;
  } rec_chunk_t;

  typedef struct packed {
    addr_t q_addr;
    addr_t out_addr;
    addr_t lse_addr;
    row_t rows_m1;
    pos_t row_pos;
    logic [LPAGE_W-1:0] first_page;
    logic [LPAGE_W-1:0] last_page;
    logic no_pages;
  } rec_tile_t;

  // Scoring phase: Q rows, then summary pages 0 to (cand - 1) / 16 from the summary table
  typedef struct packed {
    addr_t q_addr;
    row_t rows_m1;
    logic [LPAGE_W-1:0] cand;
    logic [TOPK_W-1:0] top_k;
  } rec_sphase_t;

  // Attention phase: sel_count selected pages in rank order, then the window pages
  // first_page to last_page, translations in that order
  typedef struct packed {
    addr_t out_addr;
    addr_t lse_addr;
    row_t rows_m1;
    pos_t row_pos;
    logic [LPAGE_W-1:0] first_page;
    logic [LPAGE_W-1:0] last_page;
    logic [TOPK_W-1:0] sel_count;
  } rec_aphase_t;

  localparam int REC_DESC_W = $bits(rec_desc_t);
  localparam int REC_CHUNK_W = $bits(rec_chunk_t);
  localparam int REC_TILE_W = $bits(rec_tile_t);
  localparam int REC_SPHASE_W = $bits(rec_sphase_t);
  localparam int REC_APHASE_W = $bits(rec_aphase_t);

  function automatic int max_width(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  localparam int REC_PAYLOAD_W = max_width(
      max_width(REC_DESC_W, REC_CHUNK_W),
      max_width(REC_TILE_W, max_width(REC_SPHASE_W, REC_APHASE_W))
  );

  typedef struct packed {
    rec_kind_e kind;
    logic [REC_PAYLOAD_W-1:0] payload;
  } rec_t;

  // One slot's worth of contiguous reads, plus the page's scale line when scale is set. An
  // INT4 page segment also reads sub-scales from its side entry (scale_line, always even
  // there) into slot word 32: the K block (sub_v clear) or the V block, one beat, or both
  // blocks in two beats when sub_two is set. A summary page reads only the K scales, the
  // first beat of its scale line (scale_one).
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [SEG_BEATS_W-1:0] beats_m1;
    slot_t slot;
    qid_t qid;
    logic scale;
    logic scale_one;
    logic sub;
    logic sub_v;
    logic sub_two;
    logic [SCALE_LINE_W-1:0] scale_line;
  } segment_t;

  // A parked page segment. Page segments are 64 beats from a 2 KB boundary, or 32 beats from
  // a 1 KB boundary for INT4 (half set), so the address is kept in 1 KB units, and mask names
  // the table entries that still block it.
  localparam int PAGE_ADDR_W = AXI_ADDR_W - 10;

  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] page_addr;
    logic half;
    slot_t slot;
    qid_t qid;
    logic scale;
    logic scale_one;
    logic sub;
    logic sub_v;
    logic sub_two;
    logic [SCALE_LINE_W-1:0] scale_line;
    logic [PEND_ENTRIES-1:0] mask;
  } park_t;

  // Table count of a page's tokens, and the room an entry needs for it. A summary entry is
  // two writes, its row and its scale.
  function automatic logic [PEND_ADD_W-1:0] pend_add(input logic [3:0] tokens, input logic int4,
                                                     input logic summary);
    if (summary) return PEND_ADD_W'({tokens, 1'd0});
    return PEND_ADD_W'({tokens, 2'd0}) + (int4 ? PEND_ADD_W'({tokens, 1'd0}) : '0);
  endfunction

  function automatic logic [PEND_COUNT_W-1:0] pend_room(input logic [PEND_ADD_W-1:0] add,
                                                        input logic int4);
    return (int4 ? PEND_COUNT_W'(PEND_COUNT_MAX_INT4) : PEND_COUNT_W'(PEND_COUNT_MAX)) -
        PEND_COUNT_W'(add);
  endfunction

  // Bursts of a segment split at 512-byte boundaries, which also keeps them inside 4 KB
  function automatic logic [SLOT_BURSTS_W-1:0] segment_bursts(
      input logic [3:0] beat_offset, input logic [SEG_BEATS_W-1:0] beats_m1, input logic scale,
      input logic sub);
    logic [SEG_BEATS_W:0] last_beat;
    last_beat = {1'b0, beats_m1} + (SEG_BEATS_W + 1)'(beat_offset);
    return SLOT_BURSTS_W'(last_beat >> 4) + SLOT_BURSTS_W'(1) + SLOT_BURSTS_W'(scale) +
        SLOT_BURSTS_W'(sub);
  endfunction

  // Beat address of a sub-scale burst: beat 2 of the side entry for K, beat 3 for V
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BEAT_ADDR_W-1:0] sub_beat_addr(
      input logic [SCALE_LINE_W-1:0] scale_line, input logic sub_v);
    return {scale_line[SCALE_LINE_W-1:1], 1'b1, sub_v};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table key of a page. The top bit is kept for INT4 at D = 64 only, and bit 28 is cleared
  // for INT8 and FP8 at D = 128, where they lie beyond the 40-bit address. The key stays a
  // page number rather than an address granule, because the testbench and the read ordering
  // treat a D = 64 and a D = 128 page of one number as one.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PEND_PAGE_W-1:0] pend_key(input page_t page, input logic d128,
                                                      input logic int4);
    return {
      page[PEND_PAGE_W-1] && int4 && !d128, page[PEND_PAGE_W-2] && (int4 || !d128),
      page[PEND_PAGE_W-3:0]
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Command FIFO entries keep only the bits a command can carry. A well-formed descriptor
  // has ctx_len at most MAX_CONTEXT, aligned bases and output rows, and append positions
  // below ctx_len, and key positions are whole logical pages. The rest is zero.
  localparam int CTX_LEN_W = $clog2(MAX_CONTEXT + 1);
  localparam int OUT_ALIGN_W = 5;
  localparam int KV_ALIGN_W = 12;
  localparam int SCALE_ALIGN_W = 6;

  typedef struct packed {
    slot_t k_slot;
    logic d128;
    logic fp8;
    logic bank;
    logic qbuf;
    row_t rows_m1;
    logic [GROUP_W-1:0] group;
    pos_t row_pos;
    logic [LPAGE_W-1:0] key_page;
    logic [CTX_LEN_W-1:0] ctx_len;
    pos_t window;
    logic causal;
    logic tile_first;
    logic tile_last;
    logic no_pages;
    logic score;
    logic score_abort;
    logic [LPAGE_W-1:0] cand;
    logic [TOPK_W-1:0] top_k;
  } smax_entry_t;

  typedef struct packed {
    logic desc_end;
    qid_t qid;
    row_t rows_m1;
    logic d128;
    logic [AXI_ADDR_W-1:OUT_ALIGN_W] out_addr;
    addr_t lse_addr;
    logic acc_half;
    logic acc_full;
    logic no_pages;
  } norm_entry_t;

  typedef struct packed {
    logic desc_end;
    logic aborted;
    qid_t qid;
    slot_t slot;
    logic [2:0] tokens_m1;
    logic [COUNT_W-1:0] pos;
    logic d128;
    logic fp8;
    logic int4;
    logic summary;
    logic [AXI_ADDR_W-1:KV_ALIGN_W] kv_base;
    logic [AXI_ADDR_W-1:SCALE_ALIGN_W] scale_base;
    page_t page0;
    page_t page1;
    logic [WR_TAG_W-1:0] tag0;
    logic [WR_TAG_W-1:0] tag1;
  } kvapp_entry_t;

  // The dropped bits are checked at the FIFO inputs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic smax_entry_t smax_pack(input smax_cmd_t cmd);
    smax_entry_t entry;
    entry.k_slot = cmd.k_slot;
    entry.d128 = cmd.d128;
    entry.fp8 = cmd.fp8;
    entry.bank = cmd.bank;
    entry.qbuf = cmd.qbuf;
    entry.rows_m1 = cmd.rows_m1;
    entry.group = cmd.group;
    entry.row_pos = cmd.row_pos;
    entry.key_page = cmd.key_pos[LPAGE_W+3:4];
    entry.ctx_len = cmd.ctx_len[CTX_LEN_W-1:0];
    entry.window = cmd.window;
    entry.causal = cmd.causal;
    entry.tile_first = cmd.tile_first;
    entry.tile_last = cmd.tile_last;
    entry.no_pages = cmd.no_pages;
    entry.score = cmd.score;
    entry.score_abort = cmd.score_abort;
    entry.cand = cmd.cand;
    entry.top_k = cmd.top_k;
    return entry;
  endfunction

  function automatic norm_entry_t norm_pack(input norm_cmd_t cmd);
    norm_entry_t entry;
    entry.desc_end = cmd.desc_end;
    entry.qid = cmd.qid;
    entry.rows_m1 = cmd.rows_m1;
    entry.d128 = cmd.d128;
    entry.out_addr = cmd.out_addr[AXI_ADDR_W-1:OUT_ALIGN_W];
    entry.lse_addr = cmd.lse_addr;
    entry.acc_half = cmd.acc_half;
    entry.acc_full = cmd.acc_full;
    entry.no_pages = cmd.no_pages;
    return entry;
  endfunction

  function automatic kvapp_entry_t kvapp_pack(input kvapp_cmd_t cmd);
    kvapp_entry_t entry;
    entry.desc_end = cmd.desc_end;
    entry.aborted = cmd.aborted;
    entry.qid = cmd.qid;
    entry.slot = cmd.slot;
    entry.tokens_m1 = cmd.tokens_m1;
    entry.pos = cmd.pos[COUNT_W-1:0];
    entry.d128 = cmd.d128;
    entry.fp8 = cmd.fp8;
    entry.int4 = cmd.int4;
    entry.summary = cmd.summary;
    entry.kv_base = cmd.kv_base[AXI_ADDR_W-1:KV_ALIGN_W];
    entry.scale_base = cmd.scale_base[AXI_ADDR_W-1:SCALE_ALIGN_W];
    entry.page0 = cmd.page0;
    entry.page1 = cmd.page1;
    entry.tag0 = cmd.tag0;
    entry.tag1 = cmd.tag1;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic smax_cmd_t smax_unpack(input smax_entry_t entry);
    smax_cmd_t cmd;
    cmd.k_slot = entry.k_slot;
    cmd.d128 = entry.d128;
    cmd.fp8 = entry.fp8;
    cmd.bank = entry.bank;
    cmd.qbuf = entry.qbuf;
    cmd.rows_m1 = entry.rows_m1;
    cmd.group = entry.group;
    cmd.row_pos = entry.row_pos;
    cmd.key_pos = pos_t'({entry.key_page, 4'd0});
    cmd.ctx_len = pos_t'(entry.ctx_len);
    cmd.window = entry.window;
    cmd.causal = entry.causal;
    cmd.tile_first = entry.tile_first;
    cmd.tile_last = entry.tile_last;
    cmd.no_pages = entry.no_pages;
    cmd.score = entry.score;
    cmd.score_abort = entry.score_abort;
    cmd.cand = entry.cand;
    cmd.top_k = entry.top_k;
    return cmd;
  endfunction

  function automatic norm_cmd_t norm_unpack(input norm_entry_t entry);
    norm_cmd_t cmd;
    cmd.desc_end = entry.desc_end;
    cmd.qid = entry.qid;
    cmd.rows_m1 = entry.rows_m1;
    cmd.d128 = entry.d128;
    cmd.out_addr = {entry.out_addr, OUT_ALIGN_W'(0)};
    cmd.lse_addr = entry.lse_addr;
    cmd.acc_half = entry.acc_half;
    cmd.acc_full = entry.acc_full;
    cmd.no_pages = entry.no_pages;
    return cmd;
  endfunction

  function automatic kvapp_cmd_t kvapp_unpack(input kvapp_entry_t entry);
    kvapp_cmd_t cmd;
    cmd.desc_end = entry.desc_end;
    cmd.aborted = entry.aborted;
    cmd.qid = entry.qid;
    cmd.slot = entry.slot;
    cmd.tokens_m1 = entry.tokens_m1;
    cmd.pos = pos_t'(entry.pos);
    cmd.d128 = entry.d128;
    cmd.fp8 = entry.fp8;
    cmd.int4 = entry.int4;
    cmd.summary = entry.summary;
    cmd.kv_base = {entry.kv_base, KV_ALIGN_W'(0)};
    cmd.scale_base = {entry.scale_base, SCALE_ALIGN_W'(0)};
    cmd.page0 = entry.page0;
    cmd.page1 = entry.page1;
    cmd.tag0 = entry.tag0;
    cmd.tag1 = entry.tag1;
    return cmd;
  endfunction

endpackage
