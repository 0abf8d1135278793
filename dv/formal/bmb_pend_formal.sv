// Append hazard: bmb_sched_seq with its pending-append table, fed legal planner records.
// A kvapp model turns every pushed kvapp command into the writes it will make (four per
// token, each answered by one B), tracked per table entry with the page they write.
// Reads leave as segments, and we decode the page from the segment address (kv_base 0).
module bmb_pend_formal
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Planner choices
    input logic               i_rec_go,
    input logic [        1:0] i_rec_pick,
    input qid_t               i_qid,
    input logic               i_malformed,
    input logic               i_d128,
    input logic [       15:0] i_app_pos,
    input logic [        2:0] i_chunk_tokens_m1,
    input logic [LPAGE_W-1:0] i_tile_first,
    input logic [        1:0] i_tile_span,
    input row_t               i_tile_rows_m1,
    input logic               i_tile_no_pages,

    // Walker, slot pool, segment FIFO and command FIFO choices
    input logic         i_xlat_go,
    input logic  [19:0] i_xlat_page,
    input logic         i_xlat_range,
    input logic         i_alloc_ready,
    input slot_t        i_alloc_slot,
    input logic         i_seg_ready,
    input logic  [ 4:0] i_cmd_ready,

    // Write response choices
    input logic                    i_b_go,
    input logic                    i_b_other,
    input logic [PEND_INDEX_W-1:0] i_b_tag
);

  localparam int WRITES_W = PEND_COUNT_W + 1;
  localparam int PAGE_SHIFT_D64 = 6;
  localparam int PAGE_SHIFT_D128 = 7;
  localparam int PAGE_BEATS_D64 = 64;

  // Design under test. Only the tag bits of data buses and the fields we check are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          rec_valid_r;
  rec_t                          rec_r;
  logic                          rec_ready;
  walk_xlat_t                    xlat;
  logic                          xlat_ready;
  page_t                         lookup_page;
  logic                          pend_hit;
  logic       [PEND_INDEX_W-1:0] pend_hit_index;
  logic                          pend_free_any;
  logic       [PEND_INDEX_W-1:0] pend_free_index;
  logic       [PEND_ENTRIES-1:0] pend_near_full;
  logic                          pend_add_valid;
  logic       [PEND_INDEX_W-1:0] pend_add_index;
  page_t                         pend_add_page;
  logic       [  PEND_ADD_W-1:0] pend_add_count;
  logic                          seg_valid;
  segment_t                      seg;
  logic                          mac_valid;
  mac_cmd_t                      mac;
  logic                          kvapp_valid;
  kvapp_cmd_t                    kvapp;
  logic                          wr_resp_valid;
  wr_resp_t                      wr_resp;
  logic                          alloc_valid;
  logic                          qload_valid;
  logic                          smax_valid;
  logic                          norm_valid;
  logic       [             4:0] cmd_push;
  logic                          alloc_room_r;
  logic                          seg_room_r;
  logic       [             4:0] cmd_room_r;

  always_comb begin
    xlat = '0;
    xlat.page = page_t'(i_xlat_page);
    xlat.out_of_range = i_xlat_range;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_sched_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (rec_valid_r),
      .o_rec_ready      (rec_ready),
      .i_rec            (rec_r),
      .i_xlat_valid     (i_xlat_go),
      .o_xlat_ready     (xlat_ready),
      .i_xlat           (xlat),
      .o_lookup_page    (lookup_page),
      .i_pend_hit       (pend_hit),
      .i_pend_hit_index (pend_hit_index),
      .i_pend_free_any  (pend_free_any),
      .i_pend_free_index(pend_free_index),
      .i_pend_near_full (pend_near_full),
      .o_pend_add_valid (pend_add_valid),
      .o_pend_add_index (pend_add_index),
      .o_pend_add_page  (pend_add_page),
      .o_pend_add_count (pend_add_count),
      .o_alloc_valid    (alloc_valid),
      .i_alloc_ready    (alloc_room_r),
      .o_alloc_users    (),
      .o_alloc_bursts   (),
      .i_alloc_slot     (i_alloc_slot),
      .o_seg_valid      (seg_valid),
      .i_seg_ready      (seg_room_r),
      .o_seg            (seg),
      .o_qload_valid    (qload_valid),
      .i_qload_ready    (cmd_room_r[0]),
      .o_qload          (),
      .o_mac_valid      (mac_valid),
      .i_mac_ready      (cmd_room_r[1]),
      .o_mac            (mac),
      .o_smax_valid     (smax_valid),
      .i_smax_ready     (cmd_room_r[2]),
      .o_smax           (),
      .o_norm_valid     (norm_valid),
      .i_norm_ready     (cmd_room_r[3]),
      .o_norm           (),
      .o_kvapp_valid    (kvapp_valid),
      .i_kvapp_ready    (cmd_room_r[4]),
      .o_kvapp          (kvapp),
      .o_status_valid   (),
      .o_status_qid     (),
      .o_status         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bmb_sched_pend u_pend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lookup_page  (lookup_page),
      .o_hit          (pend_hit),
      .o_hit_index    (pend_hit_index),
      .o_free_any     (pend_free_any),
      .o_free_index   (pend_free_index),
      .o_near_full    (pend_near_full),
      .i_add_valid    (pend_add_valid),
      .i_add_index    (pend_add_index),
      .i_add_page     (pend_add_page),
      .i_add_count    (pend_add_count),
      .i_wr_resp_valid(wr_resp_valid),
      .i_wr_resp      (wr_resp)
  );

  // Room in the slot pool and the FIFOs only grows until the sequencer takes some
  assign cmd_push = {kvapp_valid, norm_valid, smax_valid, mac_valid, qload_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_room_r <= 1'b0;
      seg_room_r   <= 1'b0;
      cmd_room_r   <= '0;
    end else begin
      alloc_room_r <= (alloc_room_r && !(alloc_valid && alloc_room_r)) || i_alloc_ready;
      seg_room_r   <= (seg_room_r && !seg_valid) || i_seg_ready;
      cmd_room_r   <= (cmd_room_r & ~cmd_push) | i_cmd_ready;
    end
  end

  // Planner model: descriptor, chunks, tiles, end, each record held until taken
  rec_kind_e        last_kind_r;
  logic             malformed_r;
  logic             d128_r;
  logic             first_chunk_r;
  pos_t             next_pos_r;
  logic             rec_load;
  rec_kind_e        next_kind;
  rec_desc_t        desc_rec;
  rec_chunk_t       chunk_rec;
  rec_tile_t        tile_rec;
  pos_t             chunk_pos;
  logic       [3:0] chunk_tokens;
  logic       [4:0] page_room;
  logic       [3:0] page0_tokens;

  assign rec_load = (!rec_valid_r || rec_ready) && i_rec_go;

  always_comb begin
    case (last_kind_r)
      REC_END: next_kind = REC_DESC;
      REC_DESC:
      next_kind = (malformed_r || i_rec_pick[1]) ? REC_END : (i_rec_pick[0] ? REC_TILE : REC_CHUNK);
      REC_CHUNK: next_kind = i_rec_pick[1] ? REC_END : (i_rec_pick[0] ? REC_TILE : REC_CHUNK);
      default: next_kind = i_rec_pick[1] ? REC_END : REC_TILE;
    endcase
  end

  assign chunk_pos = first_chunk_r ? pos_t'(i_app_pos) : next_pos_r;
  assign chunk_tokens = 4'(d128_r ? {1'b0, i_chunk_tokens_m1[1:0]} : i_chunk_tokens_m1) + 4'd1;
  assign page_room = 5'd16 - 5'(chunk_pos[3:0]);
  assign page0_tokens = (5'(chunk_tokens) < page_room) ? chunk_tokens : page_room[3:0];

  always_comb begin
    desc_rec = '0;
    desc_rec.qid = i_qid;
    desc_rec.malformed = i_malformed;
    desc_rec.d128 = i_d128;

    chunk_rec = '0;
    chunk_rec.pos = chunk_pos;
    chunk_rec.tokens_m1 = 3'(chunk_tokens - 4'd1);
    chunk_rec.page0_tokens = page0_tokens;
    chunk_rec.two_pages = chunk_tokens != page0_tokens;
    chunk_rec.new_page = first_chunk_r || chunk_pos[3:0] == '0;

    tile_rec = '0;
    tile_rec.rows_m1 = i_tile_rows_m1;
    tile_rec.first_page = i_tile_first;
    tile_rec.last_page = i_tile_first + LPAGE_W'(i_tile_span);
    tile_rec.no_pages = i_tile_no_pages;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_r <= '0;
      last_kind_r <= REC_END;
      malformed_r <= 1'b0;
      d128_r <= 1'b0;
      first_chunk_r <= 1'b0;
      next_pos_r <= '0;
    end else if (!rec_valid_r || rec_ready) begin
      rec_valid_r <= i_rec_go;
      if (rec_load) begin
        last_kind_r <= next_kind;
        rec_r.kind  <= next_kind;
        case (next_kind)
          REC_DESC: begin
            rec_r.payload <= REC_PAYLOAD_W'(desc_rec);
            malformed_r <= i_malformed;
            d128_r <= i_d128;
            first_chunk_r <= 1'b1;
          end
          REC_CHUNK: begin
            rec_r.payload <= REC_PAYLOAD_W'(chunk_rec);
            first_chunk_r <= 1'b0;
            next_pos_r <= chunk_pos + pos_t'(chunk_tokens);
          end
          REC_TILE: begin
            rec_r.payload <= REC_PAYLOAD_W'(tile_rec);
          end
          default: begin
            rec_r.payload <= '0;
          end
        endcase
      end
    end
  end

  // kvapp model: writes owed per table entry and the page they go to
  logic  [    WRITES_W-1:0] writes_r     [PEND_ENTRIES];
  page_t                    page_r       [PEND_ENTRIES];
  logic                     push;
  logic  [             3:0] push_tokens;
  logic  [             4:0] push_room;
  logic  [             3:0] push_tokens0;
  logic  [             3:0] push_tokens1;
  logic  [PEND_INDEX_W-1:0] push_tag0;
  logic  [PEND_INDEX_W-1:0] push_tag1;
  logic                     kvapp_b;

  assign push = kvapp_valid && !kvapp.desc_end;
  assign push_tokens = 4'(kvapp.tokens_m1) + 4'd1;
  assign push_room = 5'd16 - 5'(kvapp.pos[3:0]);
  assign push_tokens0 = (5'(push_tokens) < push_room) ? push_tokens : push_room[3:0];
  assign push_tokens1 = push_tokens - push_tokens0;
  assign push_tag0 = kvapp.tag0[PEND_INDEX_W-1:0];
  assign push_tag1 = kvapp.tag1[PEND_INDEX_W-1:0];

  // B responses come back in any order, and other sources share the channel
  assign kvapp_b = i_b_go && !i_b_other && writes_r[i_b_tag] != '0;
  assign wr_resp_valid = kvapp_b || (i_b_go && i_b_other);
  assign wr_resp = '{
          src: kvapp_b ? SRC_KVAPP : SRC_NORM,
          qid: i_qid,
          tag: WR_TAG_W'(i_b_tag),
          error: 1'b0
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < PEND_ENTRIES; e++) begin
        writes_r[e] <= '0;
        page_r[e]   <= '0;
      end
    end else begin
      for (int e = 0; e < PEND_ENTRIES; e++) begin
        logic [WRITES_W-1:0] add;
        add = '0;
        if (push && push_tag0 == PEND_INDEX_W'(e)) begin
          add = add + WRITES_W'({push_tokens0, 2'b00});
          page_r[e] <= kvapp.page0;
        end
        if (push && push_tokens1 != '0 && push_tag1 == PEND_INDEX_W'(e)) begin
          add = add + WRITES_W'({push_tokens1, 2'b00});
          page_r[e] <= kvapp.page1;
        end
        writes_r[e] <= writes_r[e] + add - WRITES_W'(kvapp_b && i_b_tag == PEND_INDEX_W'(e));
      end
    end
  end

  // Page reads leaving as segments
  logic  page_read;
  page_t read_page;

  assign page_read = seg_valid && mac_valid;

  always_comb begin
    if (!mac.d128) begin
      read_page = page_t'(seg.beat_addr >> PAGE_SHIFT_D64);
    end else if (mac.qk) begin
      read_page = page_t'(seg.beat_addr >> PAGE_SHIFT_D128);
    end else begin
      read_page = page_t'((seg.beat_addr - BEAT_ADDR_W'(PAGE_BEATS_D64)) >> PAGE_SHIFT_D128);
    end
  end

  logic [PEND_ENTRIES-1:0] owed_on_read;
  logic [PEND_ENTRIES-1:0] entry_live;

  always_comb begin
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      owed_on_read[e] = writes_r[e] != '0 && page_r[e] == read_page;
      entry_live[e]   = u_pend.count_r[e] != '0;
    end
  end


  // Proof helpers. They state what the in-order sequencer keeps true between steps, so
  // the properties become inductive, and they are checked like the properties.
  localparam logic [2:0] STATE_FIRST = 3'd0;
  localparam logic [2:0] STATE_CHUNK_PAGE1 = 3'd1;
  localparam logic [2:0] STATE_CHUNK_ISSUE = 3'd2;
  localparam logic [2:0] STATE_FETCH = 3'd4;
  localparam logic [2:0] STATE_LATE = 3'd5;
  localparam int PAGE_LIMIT_W = 20;

  typedef struct packed {
    slot_t                  slot;
    logic [BEAT_ADDR_W-1:0] base;
    logic                   bank;
    logic                   first;
    logic                   last;
  } page_ctx_t;

  logic                          desc_seen_r;
  logic                          chunk_done_r;
  logic       [             2:0] seq_state;
  rec_chunk_t                    held_chunk;
  rec_desc_t                     held_desc;
  logic       [             3:0] held_tokens;
  logic       [             4:0] held_room;
  logic       [             3:0] held_page0;
  logic       [    WRITES_W-1:0] unpushed     [PEND_ENTRIES];
  logic       [PEND_ENTRIES-1:0] entry_ok;
  logic                          seq_ok;
  logic       [            12:0] seq_check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_seen_r  <= 1'b0;
      chunk_done_r <= 1'b0;
    end else begin
      if (rec_ready && rec_r.kind == REC_DESC) desc_seen_r <= 1'b1;
      if (rec_load && next_kind == REC_DESC) chunk_done_r <= 1'b0;
      else if (rec_ready && rec_r.kind == REC_CHUNK) chunk_done_r <= 1'b1;
    end
  end

  function automatic logic page_aligned(logic [BEAT_ADDR_W-1:0] base);
    return base[BEAT_ADDR_W-1:PAGE_LIMIT_W+PAGE_SHIFT_D128] == '0 &&
        (d128_r ? base[PAGE_SHIFT_D128-1:0] == '0 : base[PAGE_SHIFT_D64-1:0] == '0);
  endfunction

  logic      [PEND_ENTRIES-1:0] late_hit;
  logic      [PEND_ENTRIES-1:0] cur_hit;
  page_ctx_t                    late_ctx;
  page_ctx_t                    cur_ctx;

  assign seq_state = u_seq.state_r;
  assign late_ctx  = page_ctx_t'(u_seq.late);
  assign cur_ctx   = page_ctx_t'(u_seq.cur_r);

  for (genvar e = 0; e < PEND_ENTRIES; e++) begin : g_base
    logic [BEAT_ADDR_W-1:0] base;

    assign base = u_seq.desc_r.d128 ? BEAT_ADDR_W'({u_pend.page_r[e], 7'd0}) :
        BEAT_ADDR_W'({u_pend.page_r[e], 6'd0});
    assign late_hit[e] = u_pend.count_r[e] != '0 && base == late_ctx.base;
    assign cur_hit[e] = u_pend.count_r[e] != '0 && base == cur_ctx.base;
  end
  assign held_chunk  = rec_chunk_t'(rec_r.payload[REC_CHUNK_W-1:0]);
  assign held_desc   = rec_desc_t'(rec_r.payload[REC_DESC_W-1:0]);
  assign held_tokens = 4'(held_chunk.tokens_m1) + 4'd1;
  assign held_room   = 5'd16 - 5'(held_chunk.pos[3:0]);
  assign held_page0  = (5'(held_tokens) < held_room) ? held_tokens : held_room[3:0];

  always_comb begin
    // Appends entered in the table whose kvapp command is not pushed yet
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      unpushed[e] = '0;
    end
    if (seq_state == STATE_CHUNK_PAGE1 || seq_state == STATE_CHUNK_ISSUE) begin
      unpushed[u_seq.tag0_r] = WRITES_W'({held_page0, 2'b00});
    end
    if (seq_state == STATE_CHUNK_ISSUE && held_chunk.two_pages) begin
      unpushed[u_seq.tag1_r] = unpushed[u_seq.tag1_r] + WRITES_W'({held_tokens - held_page0, 2'b00});
    end

    for (int e = 0; e < PEND_ENTRIES; e++) begin
      entry_ok[e] = WRITES_W'(u_pend.count_r[e]) >= writes_r[e] + unpushed[e] &&
          (u_pend.count_r[e] == '0 || u_pend.page_r[e][PAGE_W-1:PAGE_LIMIT_W] == '0);
      for (int f = e + 1; f < PEND_ENTRIES; f++) begin
        if (u_pend.count_r[e] != '0 && u_pend.count_r[f] != '0 && u_pend.page_r[e] == u_pend.page_r[f]) begin
          entry_ok[e] = 1'b0;
        end
      end
    end

    // Sequencer registers that name table entries and pages
    seq_check[0] = u_seq.xlat_page_r[PAGE_W-1:PAGE_LIMIT_W] == '0;
    seq_check[1] = u_pend.count_r[u_seq.tag0_r] == '0 || u_pend.page_r[u_seq.tag0_r] == u_seq.phys0_r;
    seq_check[2] = u_pend.count_r[u_seq.tag1_r] == '0 || u_pend.page_r[u_seq.tag1_r] == u_seq.phys1_r;
    seq_check[3] = !chunk_done_r || (u_seq.phys0_r[PAGE_W-1:PAGE_LIMIT_W] == '0 &&
                                     u_seq.phys1_r[PAGE_W-1:PAGE_LIMIT_W] == '0);
    seq_check[4] = (!(rec_valid_r && rec_r.kind == REC_CHUNK && !held_chunk.new_page) || chunk_done_r) &&
        (last_kind_r != REC_CHUNK || rec_valid_r || chunk_done_r) &&
        (last_kind_r != REC_DESC || first_chunk_r) && (last_kind_r != REC_CHUNK || !first_chunk_r);

    // Descriptor fields the environment fixed
    seq_check[5] = desc_seen_r || (seq_state == STATE_FIRST &&
        ((last_kind_r == REC_END && !rec_valid_r) || (last_kind_r == REC_DESC && rec_valid_r)));
    seq_check[6] = (!desc_seen_r || (u_seq.desc_r.kv_base == '0 &&
        ((rec_valid_r && rec_r.kind == REC_DESC) || u_seq.desc_r.d128 == d128_r))) &&
        (!rec_valid_r || rec_r.kind == last_kind_r) &&
        (!(rec_valid_r && rec_r.kind == REC_DESC) || (held_desc.kv_base == '0 && held_desc.d128 == d128_r));

    // The held record matches the step, and chunk fields agree with the position
    seq_check[7] = !(rec_valid_r && rec_r.kind == REC_CHUNK) ||
        (held_chunk.page0_tokens == held_page0 && held_chunk.two_pages == (held_tokens != held_page0) &&
         (!d128_r || !held_chunk.tokens_m1[2]));
    case (seq_state)
      STATE_FIRST: seq_check[8] = 1'b1;
      STATE_CHUNK_PAGE1:
      seq_check[8] = rec_valid_r && rec_r.kind == REC_CHUNK && last_kind_r == REC_CHUNK &&
          held_chunk.two_pages;
      STATE_CHUNK_ISSUE:
      seq_check[8] = rec_valid_r && rec_r.kind == REC_CHUNK && last_kind_r == REC_CHUNK;
      default: seq_check[8] = rec_valid_r && rec_r.kind == REC_TILE && last_kind_r == REC_TILE;
    endcase

    // Pages already read in this tile still have no appends
    seq_check[9] = seq_state != STATE_LATE || (late_hit == '0 && cur_hit == '0 && page_aligned(
                                               late_ctx.base) && page_aligned(cur_ctx.base));
    seq_check[10] = seq_state != STATE_FETCH || u_seq.fetch_first ||
        (cur_hit == '0 && page_aligned(cur_ctx.base));

    // A page named by a tag register lives in that entry only
    seq_check[11] = 1'b1;
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      if (u_pend.count_r[e] != '0 && PEND_INDEX_W'(e) != u_seq.tag0_r && u_pend.page_r[e] == u_seq.phys0_r) begin
        seq_check[11] = 1'b0;
      end
      if (u_pend.count_r[e] != '0 && PEND_INDEX_W'(e) != u_seq.tag1_r && u_pend.page_r[e] == u_seq.phys1_r) begin
        seq_check[11] = 1'b0;
      end
    end
    seq_check[12] = !(seq_state == STATE_CHUNK_PAGE1 || (seq_state == STATE_CHUNK_ISSUE && !held_chunk.two_pages)) ||
        (u_seq.tag0_r == u_seq.tag1_r && u_seq.phys0_r == u_seq.phys1_r);
    seq_ok = &seq_check;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Properties
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      h_entries : assert (entry_ok == '1);
      h_sequencer : assert (seq_ok);
      p_read_after_append : assert (!page_read || owed_on_read == '0);
      p_tags_in_table :
      assert (!push || (kvapp.tag0[WR_TAG_W-1:PEND_INDEX_W] == '0 &&
          kvapp.tag1[WR_TAG_W-1:PEND_INDEX_W] == '0));
      p_no_underflow : assert (!kvapp_b || u_pend.count_r[i_b_tag] != '0);
    end
  end

  // Reachability of the cases the properties are about
  logic blocked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= 1'b0;
    end else if (seq_state == STATE_FETCH && u_seq.xlat_valid_r && pend_hit) begin
      blocked_r <= 1'b1;
    end else if (page_read) begin
      blocked_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_read_after_wait : cover (page_read && blocked_r && mac.qk);
      c_two_page_chunk : cover (push && push_tokens1 != '0);
      c_continued_chunk :
      cover (pend_add_valid && seq_state == STATE_FIRST && !held_chunk.new_page);
      c_late_v_read : cover (page_read && !mac.qk);
    end
  end

  for (genvar e = 0; e < PEND_ENTRIES; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        p_clear_after_last_b : assert (WRITES_W'(u_pend.count_r[e]) >= writes_r[e]);
        p_entry_page : assert (writes_r[e] == '0 || u_pend.page_r[e] == page_r[e]);
      end
    end
  end
`else
  a_helper_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok == '1);

  a_helper_sequencer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_ok);

  a_read_after_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_read |-> owed_on_read == '0);

  a_tags_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> kvapp.tag0[WR_TAG_W-1:PEND_INDEX_W] == '0 && kvapp.tag1[WR_TAG_W-1:PEND_INDEX_W] == '0);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kvapp_b |-> u_pend.count_r[i_b_tag] != '0);

  for (genvar e = 0; e < PEND_ENTRIES; e++) begin : g_entry
    a_clear_after_last_b :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        entry_live[e]
    ) |-> writes_r[e] == '0 && $past(
        kvapp_b && 32'(i_b_tag) == e
    ));

    a_count_covers_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        WRITES_W'(u_pend.count_r[e]) >= writes_r[e]);

    a_entry_page :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        writes_r[e] != '0 |-> u_pend.page_r[e] == page_r[e]);
  end
`endif

endmodule
