// Descriptor planner: checks each descriptor and cuts it into scheduler records.
// We take each descriptor from cmdq into a register and work from there, so cmdq can
// hand over the next one while we plan. A descriptor record is followed by the append
// chunks and summary chunks, then by one record per tile with its page range, then by an
// end record. A sparse tile with candidates is a scoring record and an attention record
// that we hold until the next tile's scoring record is out (or that of the next
// descriptor, when it belongs to another sequence), and then send with the pages bmb_topk
// selected. Walk jobs go to bmb_bwalk from here in the order their translations are used.
module bmb_sched_plan
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Descriptors
    input  logic                                         i_desc_valid,
    output logic                                         o_desc_ready,
    input  desc_cmd_t                                    i_desc,
    input  logic      [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_older,

    // Selections
    input  logic       i_sel_valid,
    output logic       o_sel_ready,
    input  selection_t i_sel,

    // Walk jobs
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output walk_job_t o_job,

    // Records
    output logic o_rec_valid,
    input  logic i_rec_ready,
    output rec_t o_rec
);

  localparam int POS_EXT_W = POS_W + 2;
  localparam int ROW_COUNT_W = COUNT_W + ROW_W + 1;
  localparam int TILE_TOKENS_W = 5;
  localparam int CTX_POS_W = 15;
  localparam int CTX_PAGES_W = LPAGE_W + 1;
  localparam int TABLE_ALIGN_W = 5;
  localparam int LSE_ALIGN_W = 2;
  localparam int KV_CHUNK_BYTES = 2048;
  localparam int SUMMARY_CHUNK_BYTES = 1024;

  typedef enum logic [3:0] {
    P_IDLE,
    P_APPEND_JOB,
    P_CHUNK,
    P_SUMMARY_JOB,
    P_SUMMARY_CHUNK,
    P_TILE_SIZE,
    P_TILE_RANGE,
    P_TILE_PUSH,
    P_HOLD,
    P_END,
    P_HELD_RESUME,
    P_SELECT,
    P_APHASE,
    P_APHASE_JOBS,
    P_HELD_END,
    P_RESUME
  } state_e;

  // Held attention phase, with what its descriptor record, walk jobs and end need once the
  // next descriptor has taken the descriptor register
  typedef struct packed {
    qid_t qid;
    logic d128;
    logic fp8;
    logic int4;
    logic causal;
    logic [GROUP_W-1:0] group;
    logic [CTX_LEN_W-1:0] ctx_len;
    logic [AXI_ADDR_W-1:KV_ALIGN_W] kv_base;
    logic [AXI_ADDR_W-1:SCALE_ALIGN_W] scale_base;
    logic [AXI_ADDR_W-1:TABLE_ALIGN_W] bt_ptr;
    page_t pool_pages;
    logic [AXI_ADDR_W-1:OUT_ALIGN_W] out_addr;
    logic [AXI_ADDR_W-1:LSE_ALIGN_W] lse_addr;
    row_t rows_m1;
    pos_t row_pos;
    logic [LPAGE_W-1:0] first_page;
    logic [LPAGE_W-1:0] last_page;
  } held_t;

  // seq_id and the ring index are cmdq's business
  /* verilator lint_off UNUSEDSIGNAL */
  desc_cmd_t desc_cmd_r;
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic desc_valid_r;
  logic desc_take;
  logic desc_done;
  logic hoist_ready;
  logic sel_valid_r;
  logic same_seq_r;
  logic d128;
  logic causal;
  logic summary;
  logic [KV_FORMAT_W-1:0] kv_format;
  logic [GROUP_W-1:0] group;
  logic [TOPK_W-1:0] top_k;

  state_e state_r;
  state_e state_nxt;

  logic job_valid_r;
  logic job_load;
  logic [LPAGE_W-1:0] job_first;
  logic [LPAGE_W-1:0] job_last;
  logic job_summary;
  logic job_held;
  logic [LPAGE_W-1:0] job_first_r;
  logic [LPAGE_W-1:0] job_last_r;
  logic job_summary_r;
  qid_t job_qid_r;
  addr_t job_bt_ptr_r;
  page_t job_pool_pages_r;

  logic malformed;
  logic [COUNT_W-1:0] app_pos;
  logic [LPAGE_W-1:0] ctx_last_page_r;
  logic [CTX_POS_W-1:0] ctx_last_pos_r;

  logic [COUNT_W-1:0] chunk_pos_r;
  logic [COUNT_W-1:0] chunk_left_r;
  addr_t chunk_src_r;
  logic chunk_first_r;
  logic [3:0] chunk_tokens;
  logic [3:0] chunk_limit;
  logic [4:0] page_room;
  logic [3:0] page0_tokens;
  logic int4;
  logic summary_chunk;
  logic [PEND_ADD_W-1:0] add0;
  logic [PEND_ADD_W-1:0] add1;

  // Summary appends
  logic [CTX_PAGES_W-1:0] ctx_pages;
  logic [LPAGE_W-1:0] app_first_page;
  logic summary_append;
  logic [SUM_PAGE_W-1:0] summary_first;
  logic [SUM_PAGE_W-1:0] summary_last;
  addr_t summary_src;

  logic [COUNT_W-1:0] tokens_left_r;
  logic [POS_EXT_W-1:0] first_pos_r;
  logic [ROW_COUNT_W-1:0] first_row_r;
  logic [TILE_TOKENS_W-1:0] tile_tokens;
  logic [TILE_TOKENS_W-1:0] tile_tokens_r;
  logic [GROUP_W-1:0] tile_rows_r;
  logic [POS_EXT_W-1:0] last_pos;
  logic signed [POS_EXT_W-1:0] low_pos;
  logic [POS_EXT_W-1:0] low_pos_r;
  logic [CTX_POS_W-1:0] high_pos_r;
  logic no_pages;
  logic tile_last;
  logic tile_advance;

  // Candidates of a sparse tile
  logic [LPAGE_W-1:0] cand_page;
  logic [LPAGE_W:0] cand_diff;
  logic [LPAGE_W-1:0] cand_r;
  logic [SUM_PAGE_W-1:0] cand_last;
  logic sparse_tile;

  // Held attention phase and the flush that sends it
  held_t held_r;
  logic hold_r;
  logic hold_end_r;
  logic cross_r;
  logic same_seq;
  logic hoist_block;
  logic flush_start;
  state_e flush_return;
  state_e after_flush_r;

  // Selected pages
  logic sel_take;
  logic [TOPK_MAX-1:0][LPAGE_W-1:0] list_r;
  logic [TOPK_W-1:0] list_count_r;
  logic [TOPK_W-1:0] list_index_r;
  logic list_left;

  logic [ROW_COUNT_W+8-1:0] row_offset;
  rec_desc_t desc_rec;
  rec_desc_t held_desc_rec;
  rec_chunk_t chunk_rec;
  rec_tile_t tile_rec;
  rec_sphase_t sphase_rec;
  rec_aphase_t aphase_rec;

  logic rec_push;

  // Descriptor register. The planner's adders and checks would otherwise start at
  // cmdq's port. The next descriptor is taken in the cycle the end record goes, which
  // lets cmdq fetch it from its RAM while this one is planned. While the last attention
  // phase of a descriptor waits for its selection, the next one is taken early, so its
  // first items can go ahead of that phase. The early take looks at topk's valid of the
  // cycle before, to keep topk off cmdq's ready. A selection that arrives in the cycle of
  // the take still sends the held phase first, with its end, and the early descriptor then
  // waits in the register.
  assign desc_done = state_r == P_END && !hold_r && i_rec_ready && !job_valid_r;
  assign hoist_ready = state_r == P_END && hold_r && !hold_end_r && !sel_valid_r && !job_valid_r;
  assign o_desc_ready = !desc_valid_r || desc_done || hoist_ready;
  assign desc_take = i_desc_valid && o_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
    end else if (desc_take) begin
      desc_valid_r <= 1'b1;
    end else if (desc_done) begin
      desc_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= i_sel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_take) begin
      desc_cmd_r <= i_desc;
    end
  end

  assign desc    = desc_cmd_r.desc;
  assign d128    = desc.flags[DESC_FLAG_D128];
  assign causal  = desc.flags[DESC_FLAG_CAUSAL];
  assign summary = desc.flags[DESC_FLAG_SUMMARY];
  assign group   = desc.group[GROUP_W-1:0];
  assign top_k   = desc.top_k[TOPK_W-1:0];

  assign kv_format = desc.flags[DESC_FLAG_KV_FORMAT+:KV_FORMAT_W];

  // Query tokens per tile, floor(16 / G)
  // Called only from a continuous assignment, where Verilator counts no hits
  /* verilator coverage_off */
  function automatic logic [TILE_TOKENS_W-1:0] tokens_per_tile(input logic [GROUP_W-1:0] g);
    case (g)
      5'd1: return 5'd16;
      5'd2: return 5'd8;
      5'd3: return 5'd5;
      5'd4: return 5'd4;
      5'd5: return 5'd3;
      5'd6: return 5'd2;
      5'd7: return 5'd2;
      5'd8: return 5'd2;
      default: return 5'd1;
    endcase
  endfunction
  /* verilator coverage_on */

  // Descriptor checks
  always_comb begin
    malformed = 1'b0;
    if (desc.flags[7:DESC_FLAG_SUMMARY+1] != '0) malformed = 1'b1;
    if (kv_format != KV_FORMAT_INT8 && kv_format != KV_FORMAT_FP8 &&
        kv_format != KV_FORMAT_INT4) begin
      malformed = 1'b1;
    end
    if (desc.group == '0 || desc.group > 8'd16) malformed = 1'b1;
    if (desc.ctx_len == '0 || desc.ctx_len > pos_t'(MAX_CONTEXT)) malformed = 1'b1;
    if (pos_t'(desc.app_count) > desc.ctx_len) malformed = 1'b1;
    if (desc.q_ptr[4:0] != '0 || desc.out_ptr[4:0] != '0 || desc.lse_ptr[4:0] != '0) begin
      malformed = 1'b1;
    end
    if (desc.bt_ptr[4:0] != '0 || desc.app_ptr[4:0] != '0) malformed = 1'b1;
    if (desc.kv_base[11:0] != '0 || desc.scale_base[5:0] != '0) malformed = 1'b1;
    if (kv_format == KV_FORMAT_INT4 && desc.scale_base[INT4_SIDE_ALIGN_W-1]) malformed = 1'b1;
    if (desc.top_k > 8'(TOPK_MAX)) malformed = 1'b1;
    if (desc.top_k != '0 && (!summary || desc.window != '0 || desc.local_pages == '0)) begin
      malformed = 1'b1;
    end
    if (summary && desc.sum_bt_ptr[4:0] != '0) malformed = 1'b1;
  end

  assign app_pos = COUNT_W'(desc.ctx_len) - desc.app_count;

  // Summaries of the pages the appends complete, pages app_pos / 16 to ctx_len / 16 - 1
  assign ctx_pages = CTX_PAGES_W'(desc.ctx_len >> 4);
  assign app_first_page = LPAGE_W'(app_pos >> 4);
  assign summary_append = summary && ctx_pages > CTX_PAGES_W'(app_first_page);
  assign summary_first = app_first_page[LPAGE_W-1:4];
  assign summary_last = SUM_PAGE_W'(LPAGE_W'(ctx_pages - CTX_PAGES_W'(1)) >> 4);
  assign summary_src = desc.app_ptr +
      (d128 ? addr_t'({desc.app_count, 9'd0}) : addr_t'({desc.app_count, 8'd0}));

  // Append chunk, of tokens or of summary entries
  assign summary_chunk = state_r == P_SUMMARY_CHUNK;
  assign chunk_limit = d128 ? 4'(CHUNK_TOKENS_D128) : 4'(CHUNK_TOKENS_D64);
  assign chunk_tokens = (chunk_left_r < COUNT_W'(chunk_limit)) ? chunk_left_r[3:0] : chunk_limit;
  assign page_room = 5'd16 - 5'(chunk_pos_r[3:0]);
  assign page0_tokens = (5'(chunk_tokens) < page_room) ? chunk_tokens : page_room[3:0];
  assign int4 = kv_format == KV_FORMAT_INT4;
  assign add0 = pend_add(page0_tokens, int4, summary_chunk);
  assign add1 = pend_add(chunk_tokens - page0_tokens, int4, summary_chunk);

  always_comb begin
    chunk_rec = '0;
    chunk_rec.pos = pos_t'(chunk_pos_r);
    chunk_rec.tokens_m1 = 3'(chunk_tokens - 4'd1);
    chunk_rec.add0 = add0;
    chunk_rec.add1 = add1;
    chunk_rec.room0 = pend_room(add0, int4);
    chunk_rec.room1 = pend_room(add1, int4);
    chunk_rec.two_pages = chunk_tokens != page0_tokens;
    chunk_rec.new_page = chunk_first_r || chunk_pos_r[3:0] == '0;
    chunk_rec.first = chunk_first_r;
    chunk_rec.summary = summary_chunk;
    chunk_rec.src_addr = chunk_src_r;
  end

  // Tile size and page range
  assign tile_tokens = (tokens_left_r < COUNT_W'(tokens_per_tile(
      group
  ))) ? tokens_left_r[TILE_TOKENS_W-1:0] : tokens_per_tile(
      group
  );
  assign last_pos = first_pos_r + POS_EXT_W'(tile_tokens_r) - POS_EXT_W'(1);
  assign low_pos = $signed(first_pos_r + POS_EXT_W'(1) - POS_EXT_W'(desc.window));
  assign no_pages = low_pos_r > POS_EXT_W'(high_pos_r);
  assign tile_last = tokens_left_r == COUNT_W'(tile_tokens_r);

  // Candidates are the pages before the local window of the tile's first query token
  assign cand_page = (causal && first_pos_r < POS_EXT_W'(ctx_last_pos_r)) ?
      first_pos_r[CTX_POS_W-1:4] : ctx_last_pos_r[CTX_POS_W-1:4];
  assign cand_diff = {1'b0, cand_page} - (LPAGE_W + 1)'(desc.local_pages - 8'd1);
  assign cand_last = SUM_PAGE_W'((cand_r - LPAGE_W'(1)) >> 4);
  assign sparse_tile = top_k != '0 && cand_r != '0;

  assign row_offset = d128 ? {first_row_r, 8'd0} : {1'b0, first_row_r, 7'd0};

  always_comb begin
    tile_rec = '0;
    tile_rec.q_addr = desc.q_ptr + addr_t'(row_offset);
    tile_rec.out_addr = desc.out_ptr + addr_t'(row_offset);
    tile_rec.lse_addr = desc.lse_ptr + addr_t'({first_row_r, 2'd0});
    tile_rec.rows_m1 = row_t'(tile_rows_r - GROUP_W'(1));
    tile_rec.row_pos = first_pos_r[POS_W-1:0];
    tile_rec.first_page = low_pos_r[CTX_POS_W-1:4];
    tile_rec.last_page = high_pos_r[CTX_POS_W-1:4];
    tile_rec.no_pages = no_pages;
  end

  always_comb begin
    sphase_rec = '0;
    sphase_rec.q_addr = tile_rec.q_addr;
    sphase_rec.rows_m1 = tile_rec.rows_m1;
    sphase_rec.cand = cand_r;
    sphase_rec.top_k = top_k;
  end

  always_comb begin
    aphase_rec = '0;
    aphase_rec.out_addr = {held_r.out_addr, OUT_ALIGN_W'(0)};
    aphase_rec.lse_addr = {held_r.lse_addr, LSE_ALIGN_W'(0)};
    aphase_rec.rows_m1 = held_r.rows_m1;
    aphase_rec.row_pos = held_r.row_pos;
    aphase_rec.first_page = held_r.first_page;
    aphase_rec.last_page = held_r.last_page;
    aphase_rec.sel_count = list_count_r;
  end

  always_comb begin
    desc_rec = '0;
    desc_rec.qid = desc_cmd_r.qid;
    desc_rec.resume = state_r == P_RESUME;
    desc_rec.malformed = malformed;
    desc_rec.d128 = d128;
    desc_rec.fp8 = kv_format == KV_FORMAT_FP8;
    desc_rec.int4 = int4;
    desc_rec.causal = causal;
    desc_rec.group = group;
    desc_rec.ctx_len = desc.ctx_len;
    desc_rec.window = desc.window;
    desc_rec.kv_base = desc.kv_base;
    desc_rec.scale_base = desc.scale_base;
  end

  // A sparse descriptor has no window, so none is kept
  always_comb begin
    held_desc_rec = '0;
    held_desc_rec.qid = held_r.qid;
    held_desc_rec.resume = 1'b1;
    held_desc_rec.d128 = held_r.d128;
    held_desc_rec.fp8 = held_r.fp8;
    held_desc_rec.int4 = held_r.int4;
    held_desc_rec.causal = held_r.causal;
    held_desc_rec.group = held_r.group;
    held_desc_rec.ctx_len = pos_t'(held_r.ctx_len);
    held_desc_rec.kv_base = {held_r.kv_base, KV_ALIGN_W'(0)};
    held_desc_rec.scale_base = {held_r.scale_base, SCALE_ALIGN_W'(0)};
  end

  // Hoisting. The next descriptor goes ahead of the held phase only when it belongs to
  // another sequence and is well formed. It shares the held phase's sequence exactly when
  // the queue marks the held entry as older than it, because that entry is still queued.
  // We note that at the early take, so cmdq's older masks do not reach the record valid.
  // Both entries stay queued until the held phase ends, so the mask bit cannot change in
  // between.
  assign same_seq = i_older[i_desc.qid][held_r.qid];
  assign hoist_block = hold_end_r && !cross_r && (malformed || same_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_seq_r <= 1'b0;
    end else if (hoist_ready && desc_take) begin
      same_seq_r <= same_seq;
    end
  end

  // Selection list
  assign o_sel_ready = state_r == P_SELECT;
  assign sel_take = i_sel_valid && o_sel_ready;
  assign list_left = list_index_r != list_count_r;

  // Walk job register. Records must not wait for the job handshake, because a job can
  // wait behind bmb_bwalk's current one while that one emits translations. A long job
  // would otherwise fill the translation FIFO with no record to consume it. Every job
  // field comes from a flop, so nothing of cmdq's descriptor reaches bwalk directly.
  assign o_job_valid = job_valid_r;

  always_comb begin
    o_job = '0;
    o_job.qid = job_qid_r;
    o_job.summary = job_summary_r;
    o_job.first_page = page_t'(job_first_r);
    o_job.last_page = page_t'(job_last_r);
    o_job.bt_ptr = job_bt_ptr_r;
    o_job.pool_pages = job_pool_pages_r;
  end

  // Page ranges of the next job
  always_comb begin
    job_first = low_pos_r[CTX_POS_W-1:4];
    job_last = high_pos_r[CTX_POS_W-1:4];
    job_summary = 1'b0;
    job_held = 1'b0;
    case (state_r)
      P_APPEND_JOB: begin
        job_first = LPAGE_W'(chunk_pos_r[COUNT_W-1:4]);
        job_last  = ctx_last_page_r;
      end
      P_SUMMARY_JOB: begin
        job_first   = LPAGE_W'(summary_first);
        job_last    = LPAGE_W'(summary_last);
        job_summary = 1'b1;
      end
      P_TILE_PUSH: begin
        if (sparse_tile) begin
          job_first   = '0;
          job_last    = LPAGE_W'(cand_last);
          job_summary = 1'b1;
        end
      end
      P_APHASE_JOBS: begin
        job_held  = 1'b1;
        job_first = list_left ? list_r[list_index_r[TOPK_W-2:0]] : held_r.first_page;
        job_last  = list_left ? list_r[list_index_r[TOPK_W-2:0]] : held_r.last_page;
      end
      default: ;
    endcase
  end

  // Records
  always_comb begin
    o_rec_valid = 1'b0;
    o_rec = '0;
    job_load = 1'b0;
    flush_start = 1'b0;
    flush_return = P_IDLE;
    state_nxt = state_r;

    case (state_r)
      // A descriptor that may not pass the held phase waits for it
      P_IDLE: begin
        o_rec.kind = REC_DESC;
        o_rec.payload = REC_PAYLOAD_W'(desc_rec);
        if (desc_valid_r && hoist_block) begin
          flush_start  = 1'b1;
          flush_return = P_IDLE;
        end else begin
          o_rec_valid = desc_valid_r;
          if (desc_valid_r && i_rec_ready) begin
            if (malformed) state_nxt = P_END;
            else if (desc.app_count != '0) state_nxt = P_APPEND_JOB;
            else if (desc.q_count != '0) state_nxt = P_TILE_SIZE;
            else state_nxt = P_END;
          end
        end
      end

      P_APPEND_JOB: begin
        job_load = !job_valid_r;
        if (!job_valid_r) state_nxt = P_CHUNK;
      end

      P_CHUNK: begin
        o_rec_valid = 1'b1;
        o_rec.kind = REC_CHUNK;
        o_rec.payload = REC_PAYLOAD_W'(chunk_rec);
        if (i_rec_ready && chunk_left_r == COUNT_W'(chunk_tokens)) begin
          if (summary_append) state_nxt = P_SUMMARY_JOB;
          else if (desc.q_count != '0) state_nxt = P_TILE_SIZE;
          else state_nxt = P_END;
        end
      end

      P_SUMMARY_JOB: begin
        job_load = !job_valid_r;
        if (!job_valid_r) state_nxt = P_SUMMARY_CHUNK;
      end

      P_SUMMARY_CHUNK: begin
        o_rec_valid = 1'b1;
        o_rec.kind = REC_CHUNK;
        o_rec.payload = REC_PAYLOAD_W'(chunk_rec);
        if (i_rec_ready && chunk_left_r == COUNT_W'(chunk_tokens)) begin
          state_nxt = (desc.q_count != '0) ? P_TILE_SIZE : P_END;
        end
      end

      P_TILE_SIZE: state_nxt = P_TILE_RANGE;

      P_TILE_RANGE: state_nxt = P_TILE_PUSH;

      // A scoring phase goes ahead of the held attention phase, anything else after it
      P_TILE_PUSH: begin
        if (sparse_tile) begin
          o_rec_valid = !job_valid_r;
          o_rec.kind = REC_SPHASE;
          o_rec.payload = REC_PAYLOAD_W'(sphase_rec);
          job_load = i_rec_ready && !job_valid_r;
          if (i_rec_ready && o_rec_valid) begin
            if (hold_r) begin
              flush_start  = 1'b1;
              flush_return = P_HOLD;
            end else begin
              state_nxt = P_HOLD;
            end
          end
        end else if (hold_r) begin
          flush_start  = 1'b1;
          flush_return = P_TILE_PUSH;
        end else begin
          o_rec_valid = no_pages || !job_valid_r;
          o_rec.kind = REC_TILE;
          o_rec.payload = REC_PAYLOAD_W'(tile_rec);
          job_load = i_rec_ready && !no_pages && !job_valid_r;
          if (i_rec_ready && o_rec_valid) begin
            state_nxt = tile_last ? P_END : P_TILE_SIZE;
          end
        end
      end

      P_HOLD: state_nxt = tile_last ? P_END : P_TILE_SIZE;

      // The descriptor stays until its last walk job is taken. Its own held phase
      // waits here for the selection, unless the next descriptor comes first.
      P_END: begin
        o_rec.kind = REC_END;
        if (!hold_r) begin
          o_rec_valid = !job_valid_r;
          if (desc_done) state_nxt = P_IDLE;
        end else if (hold_end_r || sel_valid_r) begin
          flush_start  = 1'b1;
          flush_return = P_END;
        end else if (i_sel_valid) begin
          flush_start  = 1'b1;
          flush_return = desc_take ? P_IDLE : P_END;
        end else if (desc_take) begin
          state_nxt = P_IDLE;
        end
      end

      // Flush of the held phase
      P_HELD_RESUME: begin
        o_rec_valid = 1'b1;
        o_rec.kind = REC_DESC;
        o_rec.payload = REC_PAYLOAD_W'(held_desc_rec);
        if (i_rec_ready) state_nxt = P_SELECT;
      end

      P_SELECT: begin
        if (i_sel_valid) state_nxt = P_APHASE;
      end

      P_APHASE: begin
        o_rec_valid = 1'b1;
        o_rec.kind = REC_APHASE;
        o_rec.payload = REC_PAYLOAD_W'(aphase_rec);
        if (i_rec_ready) state_nxt = P_APHASE_JOBS;
      end

      // Selected pages one job each, then the window
      P_APHASE_JOBS: begin
        job_load = !job_valid_r;
        if (!job_valid_r && !list_left) begin
          state_nxt = hold_end_r ? P_HELD_END : after_flush_r;
        end
      end

      P_HELD_END: begin
        o_rec_valid = !job_valid_r;
        o_rec.kind  = REC_END;
        if (i_rec_ready && !job_valid_r) state_nxt = cross_r ? P_RESUME : after_flush_r;
      end

      P_RESUME: begin
        o_rec_valid = 1'b1;
        o_rec.kind = REC_DESC;
        o_rec.payload = REC_PAYLOAD_W'(desc_rec);
        if (i_rec_ready) state_nxt = after_flush_r;
      end

      default: state_nxt = P_IDLE;
    endcase

    if (flush_start) state_nxt = cross_r ? P_HELD_RESUME : P_SELECT;
  end

  assign rec_push = o_rec_valid && i_rec_ready;
  assign tile_advance = (state_r == P_TILE_PUSH && rec_push && !sparse_tile) || state_r == P_HOLD;

  // State
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= P_IDLE;
      after_flush_r <= P_IDLE;
      job_valid_r <= 1'b0;
      job_first_r <= '0;
      job_last_r <= '0;
      job_summary_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (flush_start) after_flush_r <= flush_return;
      if (job_load) begin
        job_valid_r <= 1'b1;
        job_first_r <= job_first;
        job_last_r <= job_last;
        job_summary_r <= job_summary;
      end else if (o_job_valid && i_job_ready) begin
        job_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      job_qid_r <= job_held ? held_r.qid : desc_cmd_r.qid;
      job_bt_ptr_r <= job_held ? {held_r.bt_ptr, TABLE_ALIGN_W'(0)} :
          job_summary ? desc.sum_bt_ptr : desc.bt_ptr;
      job_pool_pages_r <= job_held ? held_r.pool_pages : desc.pool_pages;
    end
  end

  // Held phase. hold_end_r marks a phase whose descriptor has reached its end, and
  // cross_r one that the next descriptor's records have passed, so resume records must
  // go around it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_end_r <= 1'b0;
      cross_r <= 1'b0;
    end else begin
      if (state_r == P_HOLD) hold_r <= 1'b1;
      else if (state_r == P_APHASE_JOBS && job_load && !list_left) hold_r <= 1'b0;

      if (hoist_ready && desc_take) hold_end_r <= 1'b1;
      else if (state_r == P_HELD_END && rec_push) hold_end_r <= 1'b0;

      if (state_r == P_IDLE && rec_push && hold_end_r) cross_r <= 1'b1;
      else if (state_r == P_RESUME && rec_push) cross_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == P_HOLD) begin
      held_r.qid <= desc_cmd_r.qid;
      held_r.d128 <= d128;
      held_r.fp8 <= kv_format == KV_FORMAT_FP8;
      held_r.int4 <= int4;
      held_r.causal <= causal;
      held_r.group <= group;
      held_r.ctx_len <= CTX_LEN_W'(desc.ctx_len);
      held_r.kv_base <= desc.kv_base[AXI_ADDR_W-1:KV_ALIGN_W];
      held_r.scale_base <= desc.scale_base[AXI_ADDR_W-1:SCALE_ALIGN_W];
      held_r.bt_ptr <= desc.bt_ptr[AXI_ADDR_W-1:TABLE_ALIGN_W];
      held_r.pool_pages <= desc.pool_pages;
      held_r.out_addr <= tile_rec.out_addr[AXI_ADDR_W-1:OUT_ALIGN_W];
      held_r.lse_addr <= tile_rec.lse_addr[AXI_ADDR_W-1:LSE_ALIGN_W];
      held_r.rows_m1 <= tile_rec.rows_m1;
      held_r.row_pos <= tile_rec.row_pos;
      held_r.first_page <= cand_r;
      held_r.last_page <= tile_rec.last_page;
    end
  end

  // Selection list
  always_ff @(posedge i_clk) begin
    if (sel_take) begin
      list_r <= i_sel.pages;
      list_count_r <= i_sel.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_index_r <= '0;
    end else if (sel_take) begin
      list_index_r <= '0;
    end else if (state_r == P_APHASE_JOBS && job_load && list_left) begin
      list_index_r <= list_index_r + TOPK_W'(1);
    end
  end

  // Working registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_last_page_r <= '0;
      ctx_last_pos_r <= '0;
      chunk_pos_r <= '0;
      chunk_left_r <= '0;
      chunk_src_r <= '0;
      chunk_first_r <= 1'b0;
      tokens_left_r <= '0;
      first_pos_r <= '0;
      first_row_r <= '0;
      tile_tokens_r <= '0;
      tile_rows_r <= '0;
      low_pos_r <= '0;
      high_pos_r <= '0;
      cand_r <= '0;
    end else begin
      // New descriptor
      if (state_r == P_IDLE && rec_push) begin
        ctx_last_pos_r <= CTX_POS_W'(desc.ctx_len - pos_t'(1));
        ctx_last_page_r <= LPAGE_W'((desc.ctx_len - pos_t'(1)) >> 4);
        chunk_pos_r <= app_pos;
        chunk_left_r <= desc.app_count;
        chunk_src_r <= desc.app_ptr;
        chunk_first_r <= 1'b1;
        tokens_left_r <= desc.q_count;
        first_pos_r <= POS_EXT_W'(desc.q_pos);
        first_row_r <= '0;
      end

      // Next chunk, 2 KB of source rows further on, or 1 KB of summary rows
      if ((state_r == P_CHUNK || state_r == P_SUMMARY_CHUNK) && rec_push) begin
        chunk_pos_r <= chunk_pos_r + COUNT_W'(chunk_tokens);
        chunk_left_r <= chunk_left_r - COUNT_W'(chunk_tokens);
        chunk_src_r   <= chunk_src_r + (summary_chunk ? addr_t'(SUMMARY_CHUNK_BYTES) :
            addr_t'(KV_CHUNK_BYTES));
        chunk_first_r <= 1'b0;
      end

      // Summary entries follow the token rows of the payload
      if (state_r == P_SUMMARY_JOB && job_load) begin
        chunk_pos_r   <= COUNT_W'(app_first_page);
        chunk_left_r  <= COUNT_W'(ctx_pages - CTX_PAGES_W'(app_first_page));
        chunk_src_r   <= summary_src;
        chunk_first_r <= 1'b1;
      end

      if (state_r == P_TILE_SIZE) begin
        tile_tokens_r <= tile_tokens;
        tile_rows_r   <= group * tile_tokens;
      end

      // Window start clamps at 0, causal end clamps at the query
      if (state_r == P_TILE_RANGE) begin
        low_pos_r <= (desc.window == '0 || low_pos < 0) ? '0 : $unsigned(low_pos);
        high_pos_r <= (causal && last_pos < POS_EXT_W'(ctx_last_pos_r)) ?
            CTX_POS_W'(last_pos) : ctx_last_pos_r;
        cand_r <= cand_diff[LPAGE_W] || cand_diff == '0 ? '0 : cand_diff[LPAGE_W-1:0];
      end

      if (tile_advance) begin
        tokens_left_r <= tokens_left_r - COUNT_W'(tile_tokens_r);
        first_pos_r   <= first_pos_r + POS_EXT_W'(tile_tokens_r);
        first_row_r   <= first_row_r + ROW_COUNT_W'(tile_rows_r);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid && !o_desc_ready |=> i_desc_valid && $stable(
      i_desc
  ))
  else $error("bmb_sched_plan: descriptor dropped or changed while held");

  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != P_IDLE |-> desc_valid_r)
  else $error("bmb_sched_plan: descriptor dropped before its end record");

  a_desc_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_take |-> !desc_valid_r || state_nxt == P_IDLE || hoist_ready && state_nxt == P_SELECT)
  else $error("bmb_sched_plan: descriptor taken over one still in work");

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ))
  else $error("bmb_sched_plan: walk job changed while waiting");

  // Jobs of a held phase carry its own descriptor's fields
  logic job_held_r;

  always_ff @(posedge i_clk) begin
    if (job_load) job_held_r <= job_held;
  end

  a_job_of_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !job_held_r |-> desc_valid_r && o_job.qid == desc_cmd_r.qid &&
      o_job.bt_ptr == (o_job.summary ? desc.sum_bt_ptr : desc.bt_ptr) &&
      o_job.pool_pages == desc.pool_pages)
  else $error("bmb_sched_plan: walk job fields differ from the descriptor in work");

  a_job_of_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && job_held_r |-> !o_job.summary && o_job.qid == held_r.qid &&
      o_job.bt_ptr == {held_r.bt_ptr, TABLE_ALIGN_W'(0)} && o_job.pool_pages == held_r.pool_pages)
  else $error("bmb_sched_plan: attention job fields differ from the held phase");

  a_tile_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_TILE_RANGE |-> tile_rows_r != '0 && tile_rows_r <= GROUP_W'(MAX_ROWS))
  else $error("bmb_sched_plan: tile of %0d rows", tile_rows_r);

  a_chunk_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {P_CHUNK, P_SUMMARY_CHUNK} |-> chunk_tokens != '0 && chunk_tokens <= chunk_limit)
  else $error("bmb_sched_plan: empty or oversized chunk");

  a_chunk_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {P_CHUNK, P_SUMMARY_CHUNK} && rec_push |->
      COUNT_W'(chunk_tokens) <= chunk_left_r)
  else $error("bmb_sched_plan: chunk of %0d tokens with %0d left", chunk_tokens, chunk_left_r);

  a_tokens_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tile_advance |-> COUNT_W'(tile_tokens_r) <= tokens_left_r)
  else $error("bmb_sched_plan: tile of %0d tokens with %0d left", tile_tokens_r, tokens_left_r);

  // Summary chunks stay inside the completed pages and their table
  a_summary_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_SUMMARY_CHUNK |-> chunk_pos_r + COUNT_W'(chunk_left_r) ==
      COUNT_W'(ctx_pages) && chunk_left_r != '0)
  else $error("bmb_sched_plan: summary chunk outside the completed pages");

  a_summary_only_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {P_SUMMARY_JOB, P_SUMMARY_CHUNK} |-> summary && !malformed)
  else $error("bmb_sched_plan: summary append without SUMMARY");

  // Sparse tiles
  a_sparse_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_TILE_PUSH && sparse_tile |-> summary && desc.window == '0 && !no_pages &&
      cand_r <= tile_rec.last_page && top_k <= TOPK_W'(TOPK_MAX))
  else $error("bmb_sched_plan: scoring phase of a tile without a valid window");

  // Held phase
  a_one_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == P_HOLD |-> !hold_r)
  else $error("bmb_sched_plan: second attention phase held");

  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {P_HELD_RESUME, P_SELECT, P_APHASE} |-> hold_r)
  else $error("bmb_sched_plan: flush without a held phase");

  a_end_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!cross_r || hold_end_r || state_r == P_RESUME) &&
      (!hold_end_r || hold_r || state_r == P_HELD_END))
  else $error("bmb_sched_plan: held phase end flags out of step");

  a_sel_take_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_take |-> hold_r)
  else $error("bmb_sched_plan: selection taken with no attention phase to flush");

  // No hoist over a descriptor of the held phase's sequence or a malformed one
  a_hoist_other_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_IDLE && rec_push && hold_r |-> hold_end_r && !malformed &&
      !i_older[desc_cmd_r.qid][held_r.qid] && desc_cmd_r.qid != held_r.qid)
  else $error("bmb_sched_plan: descriptor hoisted over a phase of its sequence");

  a_same_seq_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_IDLE && hold_end_r && !cross_r |->
      same_seq_r == i_older[desc_cmd_r.qid][held_r.qid])
  else $error("bmb_sched_plan: older mask of the early descriptor changed after its take");

  a_sel_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_END && sel_valid_r |-> i_sel_valid)
  else $error("bmb_sched_plan: selection withdrawn before it was taken");

  a_hoist_tile_other_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_TILE_PUSH && rec_push && cross_r |-> !i_older[desc_cmd_r.qid][held_r.qid])
  else $error("bmb_sched_plan: scoring phase hoisted over a phase of its sequence");

  // One selection per scoring phase, taken in order, at most two owed
  logic [2:0] sel_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_owed_r <= '0;
    end else begin
      sel_owed_r <= sel_owed_r + 3'(state_r == P_TILE_PUSH && rec_push && sparse_tile) -
          3'(sel_take);
    end
  end

  a_sel_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_owed_r <= 3'd2 && (!sel_take || sel_owed_r != '0) &&
      (state_r != P_HOLD || sel_owed_r == 3'd1) &&
      (!hold_r || state_r inside {P_APHASE, P_APHASE_JOBS} || sel_owed_r != '0))
  else $error("bmb_sched_plan: %0d selections owed", sel_owed_r);

  a_sel_none_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_IDLE && !hold_r |-> sel_owed_r == '0)
  else $error("bmb_sched_plan: selection owed with no attention phase held");

  // The list holds at most top_k candidates of the held tile, in rank order
  logic [TOPK_W-1:0] held_top_k_r;

  always_ff @(posedge i_clk) begin
    if (state_r == P_HOLD) held_top_k_r <= top_k;
  end

  function automatic logic pages_below(input selection_t sel, input logic [LPAGE_W-1:0] cand);
    for (int i = 0; i < TOPK_MAX; i++) begin
      if (i < int'(sel.count) && sel.pages[i] >= cand) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_sel_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_take |-> i_sel.count <= held_top_k_r && LPAGE_W'(i_sel.count) <= held_r.first_page &&
      pages_below(
      i_sel, held_r.first_page
  ))
  else
    $error(
        "bmb_sched_plan: selection of %0d pages for top_k %0d and %0d candidates",
        i_sel.count,
        held_top_k_r,
        held_r.first_page
    );

  // Attention jobs: one per selected page, then the window, after the phase's record
  logic [TOPK_W:0] a_jobs_r;

  always_ff @(posedge i_clk) begin
    if (state_r == P_APHASE) a_jobs_r <= '0;
    else if (state_r == P_APHASE_JOBS && job_load) a_jobs_r <= a_jobs_r + (TOPK_W + 1)'(1);
  end

  a_a_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_APHASE_JOBS && job_load |-> a_jobs_r == (TOPK_W + 1)'(list_index_r) &&
      (list_left ? job_first == job_last : job_first == held_r.first_page))
  else $error("bmb_sched_plan: attention jobs out of order");

  a_window_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_APHASE_JOBS && job_load && !list_left |->
      held_r.first_page <= held_r.last_page && a_jobs_r == (TOPK_W + 1)'(list_count_r))
  else $error("bmb_sched_plan: window job of the held phase is empty or early");

  a_job_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_load && state_r == P_TILE_PUSH |-> rec_push)
  else $error("bmb_sched_plan: tile job without its record");

  a_summary_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_load && job_summary |-> state_r == P_SUMMARY_JOB ||
      state_r == P_TILE_PUSH && o_rec.kind == REC_SPHASE)
  else $error("bmb_sched_plan: summary table job outside a summary step");

  a_held_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_HOLD |-> tile_rec.out_addr[OUT_ALIGN_W-1:0] == '0 &&
      tile_rec.lse_addr[LSE_ALIGN_W-1:0] == '0 && desc.ctx_len <= pos_t'(MAX_CONTEXT))
  else $error("bmb_sched_plan: held phase drops address bits");
`endif

endmodule
