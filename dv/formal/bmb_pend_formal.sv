// Append hazard: bmb_sched_seq with its pending-append table and the park queue and burst
// stage of bmb_sched_burst, fed legal planner records. A kvapp model turns every pushed
// kvapp command into the writes it owes per table entry (four per token, six for INT4),
// issues them and takes their B responses, or withdraws them once the descriptor is
// aborted. Q rows, append sources and side entries sit at address bit 38, so every other
// slot burst is a page read.
module bmb_pend_formal
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Planner choices
    input logic               i_rec_go,
    input logic [        1:0] i_rec_pick,
    input logic               i_malformed,
    input logic               i_d128,
    input logic               i_int4,
    input logic [       15:0] i_app_pos,
    input logic [        2:0] i_chunk_tokens_m1,
    input logic [LPAGE_W-1:0] i_tile_first,
    input logic [        1:0] i_tile_span,
    input row_t               i_tile_rows_m1,
    input logic               i_tile_no_pages,

    // Walker, abort, slot pool, command FIFO and read port choices
    input logic        i_xlat_go,
    input logic [19:0] i_xlat_page,
    input logic        i_xlat_range,
    input logic        i_xlat_skip,
    input logic        i_abort_go,
    input qid_t        i_abort_qid,
    input logic        i_alloc_ready,
    input slot_t       i_alloc_slot,
    input logic [ 4:0] i_cmd_ready,
    input logic        i_rd_ready,

    // kvapp choices
    input logic                    i_wr_go,
    input logic [PEND_INDEX_W-1:0] i_wr_tag,
    input logic                    i_b_go,
    input logic                    i_b_other,
    input logic [PEND_INDEX_W-1:0] i_b_tag,
    input logic                    i_wd_go,
    input logic                    i_wd_two,
    input logic [PEND_INDEX_W-1:0] i_wd_tag
);

  localparam int OWED_W = 8;
  localparam int SIDE_BIT = 38;

  // Design under test. Only the fields we check are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          rec_valid_r;
  rec_t                          rec_r;
  logic                          rec_ready;
  walk_xlat_t                    xlat;
  logic                          xlat_ready;
  logic       [QUEUE_DEPTH-1:0]  abort_r;
  logic       [QUEUE_DEPTH-1:0]  aborted;
  logic       [ PEND_PAGE_W-1:0] lookup_page;
  logic                          lookup_load;
  logic                          lookup_used;
  qid_t                          own_qid;
  logic                          pend_fresh;
  logic       [PEND_ENTRIES-1:0] pend_live;
  logic       [PEND_ENTRIES-1:0] pend_block;
  logic                          pend_hit;
  logic       [PEND_INDEX_W-1:0] pend_hit_index;
  logic                          pend_free_any;
  logic       [PEND_INDEX_W-1:0] pend_free_index;
  logic       [PEND_COUNT_W-1:0] pend_hit_count;
  logic       [PEND_INDEX_W-1:0] pend_tag_index;
  logic       [PEND_COUNT_W-1:0] pend_tag_count;
  logic                          pend_add_valid;
  logic       [PEND_INDEX_W-1:0] pend_add_index;
  logic       [ PEND_PAGE_W-1:0] pend_add_page;
  logic       [  PEND_ADD_W-1:0] pend_add_count;
  logic                          pend_add_int4;
  logic                          alloc_valid;
  logic                          seg_valid;
  logic                          seg_park;
  logic       [PEND_ENTRIES-1:0] seg_mask;
  logic                          seg_ready;
  logic                          park_ready;
  segment_t                      seg;
  logic                          qload_valid;
  logic                          mac_valid;
  logic                          smax_valid;
  logic                          vslot_valid;
  logic                          norm_valid;
  logic                          kvapp_valid;
  kvapp_cmd_t                    kvapp;
  logic                          rd_valid;
  rd_req_t                       rd_req;
  logic       [QUEUE_DEPTH-1:0]  seg_busy;
  logic                          wr_resp_valid;
  wr_resp_t                      wr_resp;
  logic                          withdraw_valid;
  logic       [    WR_TAG_W-1:0] withdraw_tag;
  logic       [  WITHDRAW_W-1:0] withdraw_count;
  logic       [             4:0] cmd_push;
  logic                          alloc_room_r;
  logic       [             4:0] cmd_room_r;
  logic                          vslot_room_r;
  qid_t                          next_qid_r;
  qid_t                          head_r;
  logic                          retire;
  logic                          status_valid;
  status_e                       status;

  // Walker model: a translation stays up, unchanged, until the sequencer takes it
  logic       xlat_valid;
  walk_xlat_t xlat_offer;
  logic       xlat_held_r;
  walk_xlat_t xlat_held_data_r;

  always_comb begin
    xlat_offer = '0;
    xlat_offer.qid = next_qid_r - qid_t'(1);
    xlat_offer.page = page_t'(i_xlat_page);
    xlat_offer.out_of_range = i_xlat_range;
    xlat_offer.skip = i_xlat_skip;
  end

  assign xlat_valid = xlat_held_r || i_xlat_go;
  assign xlat = xlat_held_r ? xlat_held_data_r : xlat_offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xlat_held_r <= 1'b0;
      xlat_held_data_r <= '0;
    end else begin
      xlat_held_r <= xlat_valid && !xlat_ready;
      xlat_held_data_r <= xlat;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_sched_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (rec_valid_r),
      .o_rec_ready      (rec_ready),
      .i_rec            (rec_r),
      .i_xlat_valid     (xlat_valid),
      .o_xlat_ready     (xlat_ready),
      .i_xlat           (xlat),
      .i_abort          (abort_r),
      .i_retire_valid   (retire),
      .i_retire_qid     (head_r),
      .o_aborted        (aborted),
      .o_lookup_page    (lookup_page),
      .o_lookup_load    (lookup_load),
      .o_lookup_used    (lookup_used),
      .o_own_qid        (own_qid),
      .i_pend_fresh     (pend_fresh),
      .i_pend_live      (pend_live),
      .i_pend_block     (pend_block),
      .i_pend_hit       (pend_hit),
      .i_pend_hit_index (pend_hit_index),
      .i_pend_free_any  (pend_free_any),
      .i_pend_free_index(pend_free_index),
      .i_pend_hit_count (pend_hit_count),
      .o_pend_tag_index (pend_tag_index),
      .i_pend_tag_count (pend_tag_count),
      .o_pend_add_valid (pend_add_valid),
      .o_pend_add_index (pend_add_index),
      .o_pend_add_page  (pend_add_page),
      .o_pend_add_count (pend_add_count),
      .o_pend_add_int4  (pend_add_int4),
      .o_pend_add_summary(),
      .o_alloc_valid    (alloc_valid),
      .i_alloc_ready    (alloc_room_r),
      .o_alloc_users    (),
      .o_alloc_bursts   (),
      .i_alloc_slot     (i_alloc_slot),
      .o_seg_valid      (seg_valid),
      .o_seg_park       (seg_park),
      .o_seg_mask       (seg_mask),
      .i_seg_ready      (seg_ready),
      .i_park_ready     (park_ready),
      .o_seg            (seg),
      .o_qload_valid    (qload_valid),
      .i_qload_ready    (cmd_room_r[0]),
      .o_qload          (),
      .o_mac_valid      (mac_valid),
      .i_mac_ready      (cmd_room_r[1]),
      .o_mac            (),
      .o_smax_valid     (smax_valid),
      .i_smax_ready     (cmd_room_r[2]),
      .o_smax           (),
      .o_vslot_valid    (vslot_valid),
      .i_vslot_ready    (vslot_room_r),
      .o_vslot          (),
      .o_norm_valid     (norm_valid),
      .i_norm_ready     (cmd_room_r[3]),
      .o_norm           (),
      .o_kvapp_valid    (kvapp_valid),
      .i_kvapp_ready    (cmd_room_r[4]),
      .o_kvapp          (kvapp),
      .o_status_valid   (status_valid),
      .o_status_qid     (),
      .o_status         (status)
  );

  bmb_sched_pend u_pend (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_page   (lookup_page),
      .i_lookup_load   (lookup_load),
      .i_own_qid       (own_qid),
      .o_fresh         (pend_fresh),
      .o_live          (pend_live),
      .o_block         (pend_block),
      .o_hit           (pend_hit),
      .o_hit_index     (pend_hit_index),
      .o_free_any      (pend_free_any),
      .o_free_index    (pend_free_index),
      .o_hit_count     (pend_hit_count),
      .i_tag_index     (pend_tag_index),
      .o_tag_count     (pend_tag_count),
      .i_add_valid     (pend_add_valid),
      .i_add_index     (pend_add_index),
      .i_add_page      (pend_add_page),
      .i_add_count     (pend_add_count),
      .i_add_int4      (pend_add_int4),
      .i_wr_resp_valid (wr_resp_valid),
      .i_wr_resp       (wr_resp),
      .i_withdraw_valid(withdraw_valid),
      .i_withdraw_tag  (withdraw_tag),
      .i_withdraw_count(withdraw_count),
      .i_lookup_used   (lookup_used),
      .i_queue_head    (head_r),
      .i_retire_valid  (retire),
      .i_retire_qid    (head_r)
  );

  bmb_sched_burst u_burst (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_seg_valid    (seg_valid),
      .i_seg_park     (seg_park),
      .i_seg_mask     (seg_mask),
      .i_seg          (seg),
      .o_seg_ready    (seg_ready),
      .o_park_ready   (park_ready),
      .i_live         (pend_live),
      .i_aborted      (aborted),
      .o_rd_req_valid (rd_valid),
      .i_rd_req_ready (i_rd_ready),
      .o_rd_req       (rd_req),
      .o_cancel_valid (),
      .o_cancel_slot  (),
      .o_cancel_bursts(),
      .o_busy         (seg_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Room in the slot pool and the command FIFOs only grows until the sequencer takes some.
  // The V slot FIFO drains with smax, so it takes the smax choice.
  assign cmd_push = {kvapp_valid, norm_valid, smax_valid, mac_valid, qload_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_room_r <= 1'b0;
      cmd_room_r   <= '0;
      vslot_room_r <= 1'b0;
    end else begin
      alloc_room_r <= (alloc_room_r && !(alloc_valid && alloc_room_r)) || i_alloc_ready;
      cmd_room_r   <= (cmd_room_r & ~cmd_push) | i_cmd_ready;
      vslot_room_r <= (vslot_room_r && !vslot_valid) || i_cmd_ready[2];
    end
  end

  function automatic logic queued(qid_t q, qid_t head, qid_t next);
    return 4'(q - head) < 4'(next - head);
  endfunction

  function automatic logic older_or_same(qid_t q, qid_t than, qid_t head);
    return 4'(q - head) <= 4'(than - head);
  endfunction

  // Aborts of queued descriptors, in any order, until they retire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (retire && head_r == qid_t'(q)) begin
          abort_r[q] <= 1'b0;
        end else if (i_abort_go && i_abort_qid == qid_t'(q) && queued(i_abort_qid, head_r, next_qid_r)) begin
          abort_r[q] <= 1'b1;
        end
      end
    end
  end

  // Planner model: descriptor, chunks, tiles, end, each record held until taken
  rec_kind_e        last_kind_r;
  logic             malformed_r;
  logic             d128_r;
  logic             int4_r;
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
  logic       [QUEUE_DEPTH-1:0] d128_of_r;
  logic       [QUEUE_DEPTH-1:0] int4_of_r;
  logic       [            4:0] appended_r;

  // A descriptor is loaded only while the queue has a free entry
  assign rec_load = (!rec_valid_r || rec_ready) && i_rec_go &&
      !(next_kind == REC_DESC && 4'(next_qid_r - head_r) == 4'(QUEUE_DEPTH - 1));

  // A descriptor appends at most 16 tokens here. Translations are free, so two of its
  // logical pages may share a physical page, and 16 tokens keep any page's count legal.
  always_comb begin
    case (last_kind_r)
      REC_END: next_kind = REC_DESC;
      REC_DESC:
      next_kind = (malformed_r || i_rec_pick[1]) ? REC_END : (i_rec_pick[0] ? REC_TILE : REC_CHUNK);
      REC_CHUNK:
      next_kind = i_rec_pick[1] ? REC_END :
          ((i_rec_pick[0] || 5'(appended_r) + 5'(chunk_tokens) > 5'd16) ? REC_TILE : REC_CHUNK);
      default: next_kind = i_rec_pick[1] ? REC_END : REC_TILE;
    endcase
  end

  assign chunk_pos = first_chunk_r ? pos_t'(i_app_pos) : next_pos_r;
  assign chunk_tokens = 4'(d128_r ? {1'b0, i_chunk_tokens_m1[1:0]} : i_chunk_tokens_m1) + 4'd1;
  assign page_room = 5'd16 - 5'(chunk_pos[3:0]);
  assign page0_tokens = (5'(chunk_tokens) < page_room) ? chunk_tokens : page_room[3:0];

  always_comb begin
    desc_rec = '0;
    desc_rec.qid = next_qid_r;
    desc_rec.malformed = i_malformed;
    desc_rec.d128 = i_d128;
    desc_rec.int4 = i_int4;
    desc_rec.scale_base = addr_t'(1) << SIDE_BIT;

    chunk_rec = '0;
    chunk_rec.pos = chunk_pos;
    chunk_rec.tokens_m1 = 3'(chunk_tokens - 4'd1);
    chunk_rec.add0 = pend_add(page0_tokens, int4_r, 1'b0);
    chunk_rec.add1 = pend_add(chunk_tokens - page0_tokens, int4_r, 1'b0);
    chunk_rec.room0 = pend_room(chunk_rec.add0, int4_r);
    chunk_rec.room1 = pend_room(chunk_rec.add1, int4_r);
    chunk_rec.two_pages = chunk_tokens != page0_tokens;
    chunk_rec.new_page = first_chunk_r || chunk_pos[3:0] == '0;
    chunk_rec.first = first_chunk_r;
    chunk_rec.src_addr = addr_t'(1) << SIDE_BIT;

    tile_rec = '0;
    tile_rec.q_addr = addr_t'(1) << SIDE_BIT;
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
      int4_r <= 1'b0;
      first_chunk_r <= 1'b0;
      next_pos_r <= '0;
      next_qid_r <= '0;
      d128_of_r <= '0;
      int4_of_r <= '0;
      appended_r <= '0;
    end else if (!rec_valid_r || rec_ready) begin
      rec_valid_r <= rec_load;
      if (rec_load) begin
        last_kind_r <= next_kind;
        rec_r.kind  <= next_kind;
        case (next_kind)
          REC_DESC: begin
            rec_r.payload <= REC_PAYLOAD_W'(desc_rec);
            malformed_r <= i_malformed;
            d128_r <= i_d128;
            int4_r <= i_int4;
            first_chunk_r <= 1'b1;
            next_qid_r <= next_qid_r + qid_t'(1);
            d128_of_r[next_qid_r] <= i_d128;
            int4_of_r[next_qid_r] <= i_int4;
            appended_r <= '0;
          end
          REC_CHUNK: begin
            rec_r.payload <= REC_PAYLOAD_W'(chunk_rec);
            first_chunk_r <= 1'b0;
            next_pos_r <= chunk_pos + pos_t'(chunk_tokens);
            appended_r <= appended_r + 5'(chunk_tokens);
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

  // kvapp model: per table entry, writes entered but not pushed, writes to issue, writes
  // waiting for their B, and the page and queue entry they belong to
  logic  [      OWED_W-1:0] unpushed_r  [PEND_ENTRIES];
  logic  [      OWED_W-1:0] to_issue_r  [PEND_ENTRIES];
  logic  [      OWED_W-1:0] in_flight_r [PEND_ENTRIES];
  page_t                    page_r      [PEND_ENTRIES];
  qid_t                     qid_r       [PEND_ENTRIES];
  logic                     push;
  logic  [             3:0] push_tokens;
  logic  [             4:0] push_room;
  logic  [             3:0] push_tokens0;
  logic  [             3:0] push_tokens1;
  logic  [      OWED_W-1:0] push_writes0;
  logic  [      OWED_W-1:0] push_writes1;
  logic  [PEND_INDEX_W-1:0] push_tag0;
  logic  [PEND_INDEX_W-1:0] push_tag1;
  logic                     write_issue;
  logic                     kvapp_b;

  assign push = kvapp_valid && !kvapp.desc_end;
  assign push_tokens = 4'(kvapp.tokens_m1) + 4'd1;
  assign push_room = 5'd16 - 5'(kvapp.pos[3:0]);
  assign push_tokens0 = (5'(push_tokens) < push_room) ? push_tokens : push_room[3:0];
  assign push_tokens1 = push_tokens - push_tokens0;
  assign push_writes0 = OWED_W'({push_tokens0, 2'b00}) +
      (kvapp.int4 ? OWED_W'({push_tokens0, 1'b0}) : '0);
  assign push_writes1 = OWED_W'({push_tokens1, 2'b00}) +
      (kvapp.int4 ? OWED_W'({push_tokens1, 1'b0}) : '0);
  assign push_tag0 = kvapp.tag0[PEND_INDEX_W-1:0];
  assign push_tag1 = kvapp.tag1[PEND_INDEX_W-1:0];

  // Writes go out only for a descriptor that is not aborted, and an aborted one gives back
  // what it has not issued, one or two at a time. B responses of other sources share the
  // channel.
  assign write_issue = i_wr_go && to_issue_r[i_wr_tag] != '0 && !aborted[qid_r[i_wr_tag]];
  assign withdraw_valid = i_wd_go && to_issue_r[i_wd_tag] != '0 && aborted[qid_r[i_wd_tag]];
  assign withdraw_tag = WR_TAG_W'(i_wd_tag);
  assign withdraw_count = (i_wd_two && to_issue_r[i_wd_tag] > OWED_W'(1)) ? WITHDRAW_W'(2) : WITHDRAW_W'(1);
  assign kvapp_b = i_b_go && !i_b_other && in_flight_r[i_b_tag] != '0;
  assign wr_resp_valid = kvapp_b || (i_b_go && i_b_other);
  assign wr_resp = '{
          src: kvapp_b ? SRC_KVAPP : SRC_NORM,
          qid: qid_r[i_b_tag],
          tag: WR_TAG_W'(i_b_tag),
          error: 1'b0
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < PEND_ENTRIES; e++) begin
        unpushed_r[e]  <= '0;
        to_issue_r[e]  <= '0;
        in_flight_r[e] <= '0;
        page_r[e]      <= '0;
        qid_r[e]       <= '0;
      end
    end else begin
      for (int e = 0; e < PEND_ENTRIES; e++) begin
        logic [OWED_W-1:0] moved;
        logic [OWED_W-1:0] issued;
        moved = '0;
        issued = OWED_W'(write_issue && i_wr_tag == PEND_INDEX_W'(e));
        if (push && push_tag0 == PEND_INDEX_W'(e)) begin
          moved = moved + push_writes0;
          page_r[e] <= kvapp.page0;
          qid_r[e]  <= kvapp.qid;
        end
        if (push && push_tokens1 != '0 && push_tag1 == PEND_INDEX_W'(e)) begin
          moved = moved + push_writes1;
          page_r[e] <= kvapp.page1;
          qid_r[e]  <= kvapp.qid;
        end
        unpushed_r[e] <= unpushed_r[e] - moved +
            ((pend_add_valid && pend_add_index == PEND_INDEX_W'(e)) ? OWED_W'(pend_add_count) : '0);
        to_issue_r[e] <= to_issue_r[e] + moved - issued -
            ((withdraw_valid && i_wd_tag == PEND_INDEX_W'(e)) ? OWED_W'(withdraw_count) : '0);
        in_flight_r[e] <= in_flight_r[e] + issued - OWED_W'(kvapp_b && i_b_tag == PEND_INDEX_W'(e));
      end
    end
  end

  // Page reads leave the burst stage as slot bursts below the side region. Pages are 2 KB
  // at D = 64 and 4 KB at D = 128, half that for INT4.
  logic  page_read;
  page_t read_page;
  qid_t  read_qid;

  assign page_read = rd_valid && i_rd_ready && rd_req.dest == DEST_SLOT && !rd_req.addr[SIDE_BIT];
  assign read_qid = rd_req.qid;

  always_comb begin
    case ({d128_of_r[read_qid], int4_of_r[read_qid]})
      2'b01:   read_page = page_t'(rd_req.addr >> 10);
      2'b10:   read_page = page_t'(rd_req.addr >> 12);
      default: read_page = page_t'(rd_req.addr >> 11);
    endcase
  end

  logic [PEND_ENTRIES-1:0] owed;
  logic [PEND_ENTRIES-1:0] owed_on_read;
  logic [PEND_ENTRIES-1:0] later_on_read;
  logic [PEND_ENTRIES-1:0] count_ok;

  always_comb begin
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      owed[e] = to_issue_r[e] != '0 || in_flight_r[e] != '0;
      owed_on_read[e] = owed[e] && page_r[e] == read_page && older_or_same(qid_r[e], read_qid, head_r);
      later_on_read[e] = owed[e] && page_r[e] == read_page && !older_or_same(qid_r[e], read_qid, head_r);
      count_ok[e] = OWED_W'(u_pend.count_r[e]) == unpushed_r[e] + to_issue_r[e] + in_flight_r[e] &&
          (!owed[e] || (u_pend.page_r[e] ==
          pend_key(page_r[e], d128_of_r[qid_r[e]], int4_of_r[qid_r[e]]) &&
          u_pend.qid_r[e] == qid_r[e]));
    end
  end

  // Retirement in queue order, once the descriptor's end record is taken, its segments are
  // issued or cancelled and kvapp owes nothing for it
  logic [QUEUE_DEPTH-1:0] ended_r;
  logic                   head_owes;
  logic [PEND_ENTRIES-1:0] left_behind;

  always_comb begin
    head_owes = 1'b0;
    for (int e = 0; e < PEND_ENTRIES; e++) begin
      if (qid_r[e] == head_r && (owed[e] || unpushed_r[e] != '0)) head_owes = 1'b1;
      left_behind[e] = pend_live[e] && u_pend.qid_r[e] == head_r;
    end
  end

  assign retire = queued(head_r, head_r, next_qid_r) && ended_r[head_r] && !seg_busy[head_r] &&
      !head_owes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
      head_r  <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (rec_valid_r && rec_ready && rec_r.kind == REC_END && qid_t'(next_qid_r - qid_t'(1)) == qid_t'(q)) begin
          ended_r[q] <= 1'b1;
        end else if (retire && head_r == qid_t'(q)) begin
          ended_r[q] <= 1'b0;
        end
      end
      if (retire) head_r <= head_r + qid_t'(1);
    end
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
      p_read_after_append : assert (!page_read || owed_on_read == '0);
      p_tags_in_table :
      assert (!push || (kvapp.tag0[WR_TAG_W-1:PEND_INDEX_W] == '0 &&
          kvapp.tag1[WR_TAG_W-1:PEND_INDEX_W] == '0));
      p_entry_count : assert (count_ok == '1);
      p_no_entry_left : assert (!retire || left_behind == '0);
    end
  end

  // Reachability of the cases the properties are about
  logic [QUEUE_DEPTH-1:0] parked_r;
  logic [QUEUE_DEPTH-1:0] withdrawn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
      withdrawn_r <= '0;
    end else begin
      if (seg_valid && seg_park) parked_r[seg.qid] <= 1'b1;
      if (withdraw_valid) withdrawn_r[qid_r[i_wd_tag]] <= 1'b1;
      if (retire) begin
        parked_r[head_r] <= 1'b0;
        withdrawn_r[head_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_read_after_park : cover (page_read && parked_r[read_qid] && !seg_valid);
      c_read_past_later_entry : cover (page_read && later_on_read != '0);
      c_withdraw : cover (withdraw_valid);
      c_withdraw_with_b : cover (withdraw_valid && kvapp_b && i_b_tag == i_wd_tag);
      c_retire_aborted_append : cover (retire && abort_r[head_r] && withdrawn_r[head_r]);
      c_alias_abort : cover (status_valid && status == ST_PAGE_ALIAS);
      c_int4_read_after_park : cover (page_read && parked_r[read_qid] && int4_of_r[read_qid]);
      c_int4_withdraw : cover (withdraw_valid && int4_of_r[qid_r[i_wd_tag]]);
    end
  end
`else
  a_read_after_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_read |-> owed_on_read == '0);

  a_tags_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> kvapp.tag0[WR_TAG_W-1:PEND_INDEX_W] == '0 && kvapp.tag1[WR_TAG_W-1:PEND_INDEX_W] == '0);

  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok == '1);

  a_no_entry_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> left_behind == '0);
`endif

endmodule
