// Append path: quantizes a chunk of K and V rows and writes them into the KV pool
//
// The request side walks the chunk's rows (K then V for each token) and asks the
// shared quantizer for them as soon as the slot is ready and no older read of the
// same sequence is pending. The write side takes its own copy of the command with
// both page addresses worked out, so the next chunk can start quantizing while
// this one drains. Every row becomes a row burst followed by a one-beat scale write,
// and an INT4 row by a third, one-beat write of its sub-scales.
// A summary chunk has one INT8 K row per entry, the summary of one logical page, written
// with its scale into the K half of its summary page's token slot.
// A chunk of an aborted entry still takes its rows from the quantizer, but every
// burst it has not yet requested is dropped and its count withdrawn on its tag.
// Quantized beats and the flags of other units pass a register before they meet any
// logic, so no path runs through the unit from one port to another.
module bmb_kvapp
  import bmb_pkg::*;
  import bmb_sched_pkg::PEND_COUNT_W;
  import bmb_sched_pkg::WITHDRAW_W;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  kvapp_cmd_t                   i_cmd,
    input  logic       [QUEUE_DEPTH-1:0] i_war_clear,
    input  logic       [QUEUE_DEPTH-1:0] i_abort,

    output logic                        o_req_valid,
    input  logic                        i_req_ready,
    output quant_req_t                  o_req,
    input  logic                        i_beat_valid,
    output logic                        o_beat_ready,
    // The residual belongs to query rows only
    /* verilator lint_off UNUSEDSIGNAL */
    input  quant_beat_t                 i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_SLOTS-1:0] i_slot_ready,

    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output wr_req_t  o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,

    output logic                  o_withdraw_valid,
    output logic [  WR_TAG_W-1:0] o_withdraw_tag,
    output logic [WITHDRAW_W-1:0] o_withdraw_count,

    output logic o_done_valid,
    output qid_t o_done_qid
);

  localparam int TOKEN_INDEX_W = 3;
  localparam int PAGE_SHIFT_D64 = 11;
  localparam int PAGE_SHIFT_D128 = 12;
  localparam int ROW_SHIFT_D64 = 6;
  localparam int ROW_SHIFT_D128 = 7;
  localparam int SCALE_LINE_SHIFT = 6;
  localparam int SCALE_HALF_SHIFT = 5;
  localparam int PAGES = 2;
  localparam logic [BURST_LEN_W-1:0] ROW_LEN_D64 = 4'd1;
  localparam logic [BURST_LEN_W-1:0] ROW_LEN_D128 = 4'd3;
  localparam logic [AXI_STRB_W-1:0] SCALE_STRB = 32'h3;
  localparam logic [TOKEN_INDEX_W-1:0] LAST_BEAT_D64 = 3'd1;
  localparam logic [TOKEN_INDEX_W-1:0] LAST_BEAT_D128 = 3'd3;

  // INT4 pages are half the size, and their side entries twice
  localparam int INT4_PAGE_SHIFT_D64 = PAGE_SHIFT_D64 - 1;
  localparam int INT4_PAGE_SHIFT_D128 = PAGE_SHIFT_D128 - 1;
  localparam int INT4_ROW_SHIFT_D64 = ROW_SHIFT_D64 - 1;
  localparam int INT4_ROW_SHIFT_D128 = ROW_SHIFT_D128 - 1;
  localparam logic [BURST_LEN_W-1:0] INT4_ROW_LEN_D64 = 4'd0;
  localparam logic [BURST_LEN_W-1:0] INT4_ROW_LEN_D128 = 4'd1;
  localparam logic [TOKEN_INDEX_W-1:0] INT4_LAST_BEAT_D64 = 3'd0;
  localparam logic [TOKEN_INDEX_W-1:0] INT4_LAST_BEAT_D128 = 3'd1;
  localparam logic [AXI_STRB_W-1:0] SUBSCALE_STRB_D64 = 32'h1;
  localparam logic [AXI_STRB_W-1:0] SUBSCALE_STRB_D128 = 32'h3;

  localparam logic [WITHDRAW_W-1:0] ROW_WITHDRAW = WITHDRAW_W'(2);
  localparam logic [WITHDRAW_W-1:0] SCALE_WITHDRAW = WITHDRAW_W'(1);
  localparam logic [WITHDRAW_W-1:0] INT4_ROW_WITHDRAW = WITHDRAW_W'(3);
  localparam logic [WITHDRAW_W-1:0] INT4_SCALE_WITHDRAW = WITHDRAW_W'(2);
  localparam logic [WITHDRAW_W-1:0] SUBSCALE_WITHDRAW = WITHDRAW_W'(1);

  typedef enum logic [2:0] {
    WR_ROW_REQ,
    WR_ROW_BEATS,
    WR_ROW_DROP,
    WR_SCALE_REQ,
    WR_SCALE_BEAT,
    WR_SUB_REQ,
    WR_SUB_BEAT
  } wr_state_e;

  // Command held by the request side
  kvapp_cmd_t                     cmd_r;
  logic                           cmd_valid_r;
  logic                           cmd_handed_r;
  logic       [TOKEN_INDEX_W-1:0] req_token_r;
  logic                           req_value_r;
  logic                           req_done_r;
  logic                           req_entry_end;
  logic                           req_last;
  logic                           req_aborted;
  logic                           req_fire;
  logic                           handoff;
  logic                           end_fire;
  logic                           wr_active_r;
  logic                           wr_finish;

  // Flags of other units, a cycle late. A late abort only lets a burst made in that
  // cycle go out, and a late clear or slot ready only waits a cycle longer.
  logic       [  QUEUE_DEPTH-1:0] war_clear_r;
  logic       [  QUEUE_DEPTH-1:0] abort_r;
  logic       [    NUM_SLOTS-1:0] slot_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      war_clear_r  <= '0;
      abort_r      <= '0;
      slot_ready_r <= '0;
    end else begin
      war_clear_r  <= i_war_clear;
      abort_r      <= i_abort;
      slot_ready_r <= i_slot_ready;
    end
  end

  assign o_cmd_ready = !cmd_valid_r;

  // A desc_end waits until every earlier write has been taken by wdma
  assign end_fire = cmd_valid_r && cmd_r.desc_end && !wr_active_r;

  // A summary entry is one K row, a KV token a K and a V row
  assign req_entry_end = req_value_r || cmd_r.summary;
  assign req_last = req_token_r == cmd_r.tokens_m1 && req_entry_end;

  // Rows of an aborted chunk are never written, so they need not wait for the reads
  assign req_aborted = cmd_r.aborted || abort_r[cmd_r.qid];
  assign o_req_valid = cmd_valid_r && !cmd_r.desc_end && !req_done_r &&
      (war_clear_r[cmd_r.qid] || req_aborted) && slot_ready_r[cmd_r.slot];
  assign o_req.slot = cmd_r.slot;
  always_comb begin
    if (cmd_r.summary) begin
      o_req.word = cmd_r.d128 ? word_addr_t'({req_token_r[1:0], 3'b000})
                              : word_addr_t'({req_token_r, 2'b00});
    end else begin
      o_req.word = cmd_r.d128 ? {req_token_r[1:0], req_value_r, 3'b000}
                              : {req_token_r, req_value_r, 2'b00};
    end
  end

  // The int4 bit of a summary chunk names the pool format, and its rows are INT8
  assign o_req.d128 = cmd_r.d128;
  assign o_req.q_fold = 1'b0;
  assign o_req.fp8 = cmd_r.fp8 && !cmd_r.summary;
  assign o_req.int4 = cmd_r.int4 && !cmd_r.summary;
  assign o_req.release_slot = req_last;
  assign req_fire = o_req_valid && i_req_ready;

  assign handoff = cmd_valid_r && !cmd_r.desc_end && !cmd_handed_r && (!wr_active_r || wr_finish);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
      cmd_valid_r <= 1'b0;
      cmd_handed_r <= 1'b0;
      req_token_r <= '0;
      req_value_r <= 1'b0;
      req_done_r <= 1'b0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      cmd_r <= i_cmd;
      cmd_valid_r <= 1'b1;
      cmd_handed_r <= 1'b0;
      req_token_r <= '0;
      req_value_r <= 1'b0;
      req_done_r <= 1'b0;
    end else begin
      if (req_fire) begin
        req_value_r <= !req_value_r && !cmd_r.summary;
        if (req_entry_end) begin
          req_token_r <= req_token_r + 1'b1;
        end
        if (req_last) begin
          req_done_r <= 1'b1;
        end
      end
      if (handoff) begin
        cmd_handed_r <= 1'b1;
      end
      if (end_fire || (req_done_r && cmd_handed_r)) begin
        cmd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
      o_done_qid   <= '0;
    end else begin
      o_done_valid <= end_fire;
      o_done_qid   <= cmd_r.qid;
    end
  end

  // Page bases. kv_base is 4 KB aligned and scale_base 64 byte aligned (128 for
  // INT4), so the offsets inside a page or scale line are ORed in. They follow the pool
  // format, also for a summary chunk, whose rows are INT8 in an INT4 pool too.
  page_t page_number[PAGES];
  addr_t page_offset[PAGES];
  addr_t line_offset[PAGES];
  addr_t page_base  [PAGES];
  addr_t scale_line [PAGES];

  assign page_number[0] = cmd_r.page0;
  assign page_number[1] = cmd_r.page1;

  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      unique case ({
        cmd_r.int4, cmd_r.d128
      })
        2'b00:   page_offset[p] = addr_t'(page_number[p]) << PAGE_SHIFT_D64;
        2'b01:   page_offset[p] = addr_t'(page_number[p]) << PAGE_SHIFT_D128;
        2'b10:   page_offset[p] = addr_t'(page_number[p]) << INT4_PAGE_SHIFT_D64;
        default: page_offset[p] = addr_t'(page_number[p]) << INT4_PAGE_SHIFT_D128;
      endcase
      if (cmd_r.int4) begin
        line_offset[p] = addr_t'(page_number[p]) << INT4_SIDE_ALIGN_W;
      end else begin
        line_offset[p] = addr_t'(page_number[p]) << SCALE_LINE_SHIFT;
      end
      page_base[p]  = cmd_r.kv_base + page_offset[p];
      scale_line[p] = cmd_r.scale_base + line_offset[p];
    end
  end

  // Write side
  wr_state_e                      wr_state_r;
  qid_t                           wr_qid_r;
  logic                           wr_cmd_aborted_r;
  logic                           wr_d128_r;
  logic                           wr_int4_r;
  logic                           wr_summary_r;
  logic      [ TOKEN_INDEX_W-1:0] wr_tokens_m1_r;
  addr_t                          wr_page_base_r   [PAGES];
  addr_t                          wr_scale_line_r  [PAGES];
  logic      [      WR_TAG_W-1:0] wr_tag_r         [PAGES];
  logic      [ TOKEN_INDEX_W-1:0] wr_token_r;
  logic                           wr_value_r;
  logic      [       TOKEN_W-1:0] wr_slot_r;
  logic                           wr_page_r;
  logic      [        BF16_W-1:0] wr_scale_r;
  logic      [SUBSCALE_ROW_W-1:0] wr_subscale_r;
  logic                           wr_entry_end;
  logic                           wr_last_row;
  logic                           wr_clear;
  logic                           wr_aborted;
  logic                           wr_req_held_r;
  logic                           wr_drop;
  logic                           wr_row_done;
  logic                           beat_valid_r;
  logic      [    AXI_DATA_W-1:0] beat_data_r;
  logic                           beat_last_r;
  logic      [        BF16_W-1:0] beat_scale_r;
  logic      [SUBSCALE_ROW_W-1:0] beat_subscale_r;
  logic                           beat_take;
  logic                           beat_pop;
  addr_t                          row_offset;
  addr_t                          row_addr;
  addr_t                          scale_addr;
  addr_t                          subscale_addr;
  logic      [    WITHDRAW_W-1:0] drop_count;

  assign wr_entry_end = wr_value_r || wr_summary_r;
  assign wr_last_row = wr_token_r == wr_tokens_m1_r && wr_entry_end;
  assign wr_clear = war_clear_r[wr_qid_r];
  assign wr_aborted = wr_cmd_aborted_r || abort_r[wr_qid_r];

  // A request already shown to wdma stays up until taken, so only a burst not yet
  // requested can be dropped, and with it every later burst of the row
  assign wr_drop = wr_active_r && wr_aborted && !wr_req_held_r &&
      (wr_state_r == WR_ROW_REQ || wr_state_r == WR_SCALE_REQ || wr_state_r == WR_SUB_REQ);

  always_comb begin
    unique case (wr_state_r)
      WR_ROW_REQ:   drop_count = wr_int4_r ? INT4_ROW_WITHDRAW : ROW_WITHDRAW;
      WR_SCALE_REQ: drop_count = wr_int4_r ? INT4_SCALE_WITHDRAW : SCALE_WITHDRAW;
      default:      drop_count = SUBSCALE_WITHDRAW;
    endcase
  end

  always_comb begin
    unique case (wr_state_r)
      WR_ROW_DROP:   wr_row_done = beat_valid_r && beat_last_r;
      WR_SCALE_REQ:  wr_row_done = wr_drop;
      WR_SCALE_BEAT: wr_row_done = i_wr_beat_ready && !wr_int4_r;
      WR_SUB_REQ:    wr_row_done = wr_drop;
      WR_SUB_BEAT:   wr_row_done = i_wr_beat_ready;
      default:       wr_row_done = 1'b0;
    endcase
  end

  assign wr_finish = wr_active_r && wr_row_done && wr_last_row;

  always_comb begin
    if (wr_int4_r) begin
      row_offset = wr_d128_r
          ? addr_t'({wr_value_r, wr_slot_r}) << INT4_ROW_SHIFT_D128
          : addr_t'({wr_value_r, wr_slot_r}) << INT4_ROW_SHIFT_D64;
    end else begin
      row_offset = wr_d128_r
          ? addr_t'({wr_value_r, wr_slot_r}) << ROW_SHIFT_D128
          : addr_t'({wr_value_r, wr_slot_r}) << ROW_SHIFT_D64;
    end
  end

  assign row_addr = wr_page_base_r[wr_page_r] | row_offset;
  assign scale_addr = wr_scale_line_r[wr_page_r] | (addr_t'(wr_value_r) << SCALE_HALF_SHIFT);
  assign subscale_addr = wr_scale_line_r[wr_page_r] |
      (wr_value_r ? addr_t'(SUBSCALE_V_OFF) : addr_t'(SUBSCALE_K_OFF));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_active_r <= 1'b0;
      wr_state_r <= WR_ROW_REQ;
      wr_qid_r <= '0;
      wr_cmd_aborted_r <= 1'b0;
      wr_d128_r <= 1'b0;
      wr_int4_r <= 1'b0;
      wr_summary_r <= 1'b0;
      wr_tokens_m1_r <= '0;
      wr_token_r <= '0;
      wr_value_r <= 1'b0;
      wr_slot_r <= '0;
      wr_page_r <= 1'b0;
      for (int p = 0; p < PAGES; p++) begin
        wr_page_base_r[p] <= '0;
        wr_scale_line_r[p] <= '0;
        wr_tag_r[p] <= '0;
      end
    end else if (handoff) begin
      wr_active_r <= 1'b1;
      wr_state_r <= WR_ROW_REQ;
      wr_qid_r <= cmd_r.qid;
      wr_cmd_aborted_r <= cmd_r.aborted;
      wr_d128_r <= cmd_r.d128;
      wr_int4_r <= cmd_r.int4 && !cmd_r.summary;
      wr_summary_r <= cmd_r.summary;
      wr_tokens_m1_r <= cmd_r.tokens_m1;
      wr_token_r <= '0;
      wr_value_r <= 1'b0;
      wr_slot_r <= cmd_r.pos[TOKEN_W-1:0];
      wr_page_r <= 1'b0;
      wr_page_base_r <= page_base;
      wr_scale_line_r <= scale_line;
      wr_tag_r[0] <= cmd_r.tag0;
      wr_tag_r[1] <= cmd_r.tag1;
    end else if (wr_active_r) begin
      case (wr_state_r)
        WR_ROW_REQ: begin
          if (wr_drop) begin
            wr_state_r <= WR_ROW_DROP;
          end else if (o_wr_req_valid && i_wr_req_ready) begin
            wr_state_r <= WR_ROW_BEATS;
          end
        end
        WR_ROW_BEATS: begin
          if (o_wr_beat_valid && i_wr_beat_ready && beat_last_r) begin
            wr_state_r <= WR_SCALE_REQ;
          end
        end
        WR_SCALE_REQ: begin
          if (o_wr_req_valid && i_wr_req_ready) begin
            wr_state_r <= WR_SCALE_BEAT;
          end
        end
        WR_SCALE_BEAT: begin
          if (i_wr_beat_ready) begin
            wr_state_r <= WR_SUB_REQ;
          end
        end
        WR_SUB_REQ: begin
          if (o_wr_req_valid && i_wr_req_ready) begin
            wr_state_r <= WR_SUB_BEAT;
          end
        end
        default: begin
        end
      endcase

      if (wr_row_done) begin
        wr_state_r <= WR_ROW_REQ;
        wr_value_r <= !wr_value_r && !wr_summary_r;
        if (wr_entry_end) begin
          wr_token_r <= wr_token_r + 1'b1;
          wr_slot_r  <= wr_slot_r + 1'b1;
          if (wr_slot_r == '1) begin
            wr_page_r <= 1'b1;
          end
        end
        if (wr_last_row) begin
          wr_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_held_r <= 1'b0;
    end else begin
      wr_req_held_r <= o_wr_req_valid && !i_wr_req_ready;
    end
  end

  // Withdraws, one for each dropped burst and the bursts of its row that would follow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_withdraw_valid <= 1'b0;
      o_withdraw_tag   <= '0;
      o_withdraw_count <= '0;
    end else begin
      o_withdraw_valid <= wr_drop;
      o_withdraw_tag   <= wr_tag_r[wr_page_r];
      o_withdraw_count <= drop_count;
    end
  end

  // Beat register, one quantized beat. The quantizer makes one beat every two cycles
  // (four for INT4), so a register that is refilled only once it has emptied keeps up.
  assign beat_take = i_beat_valid && !beat_valid_r;
  assign beat_pop = beat_valid_r && wr_active_r &&
      (wr_state_r == WR_ROW_BEATS && i_wr_beat_ready || wr_state_r == WR_ROW_DROP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (beat_valid_r) begin
      beat_valid_r <= !beat_pop;
    end else begin
      beat_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      beat_data_r <= i_beat.data;
      beat_last_r <= i_beat.last;
      beat_scale_r <= i_beat.scale;
      beat_subscale_r <= i_beat.subscale;
    end
  end

  assign o_beat_ready = !beat_valid_r;

  // The scales are taken as the row's last beat leaves. An INT4 row at D = 64 is a
  // single beat, so the next row's beat can arrive before this row's scale writes.
  always_ff @(posedge i_clk) begin
    if (beat_pop && beat_last_r) begin
      wr_scale_r <= beat_scale_r;
      wr_subscale_r <= beat_subscale_r;
    end
  end

  // Side entry writes repeat one 16-bit field across the beat: the token scale, the two
  // sub-scale bytes of a D = 128 row, or the sub-scale byte of a D = 64 row twice
  logic [BF16_W-1:0] side_field;

  always_comb begin
    if (wr_state_r != WR_SUB_BEAT) begin
      side_field = wr_scale_r;
    end else if (wr_d128_r) begin
      side_field = wr_subscale_r;
    end else begin
      side_field = {2{wr_subscale_r[7:0]}};
    end
  end

  // Row bursts go out only once their first beat is waiting, so wdma is never
  // held on a burst whose data is still in the quantizer.
  always_comb begin
    o_wr_req_valid = 1'b0;
    o_wr_req.addr  = row_addr;
    if (wr_int4_r) begin
      o_wr_req.len = wr_d128_r ? INT4_ROW_LEN_D128 : INT4_ROW_LEN_D64;
    end else begin
      o_wr_req.len = wr_d128_r ? ROW_LEN_D128 : ROW_LEN_D64;
    end
    o_wr_req.qid = wr_qid_r;
    o_wr_req.tag = wr_tag_r[wr_page_r];
    o_wr_beat_valid = 1'b0;
    o_wr_beat.data = beat_data_r;
    o_wr_beat.strb = '1;
    o_wr_beat.last = beat_last_r;

    case (wr_state_r)
      WR_ROW_REQ: begin
        o_wr_req_valid = wr_active_r && !wr_drop && wr_clear && beat_valid_r;
      end
      WR_ROW_BEATS: begin
        o_wr_beat_valid = wr_active_r && beat_valid_r;
      end
      WR_SCALE_REQ: begin
        o_wr_req_valid = wr_active_r && !wr_drop && wr_clear;
        o_wr_req.addr  = scale_addr;
        o_wr_req.len   = '0;
      end
      WR_SCALE_BEAT: begin
        o_wr_beat_valid = wr_active_r;
        o_wr_beat.data  = {(AXI_DATA_W / BF16_W) {side_field}};
        o_wr_beat.strb  = SCALE_STRB << {wr_slot_r, 1'b0};
        o_wr_beat.last  = 1'b1;
      end
      WR_SUB_REQ: begin
        o_wr_req_valid = wr_active_r && !wr_drop && wr_clear;
        o_wr_req.addr  = subscale_addr;
        o_wr_req.len   = '0;
      end
      WR_SUB_BEAT: begin
        o_wr_beat_valid = wr_active_r;
        o_wr_beat.last  = 1'b1;
        o_wr_beat.data  = {(AXI_DATA_W / BF16_W) {side_field}};
        if (wr_d128_r) begin
          o_wr_beat.strb = SUBSCALE_STRB_D128 << {wr_slot_r, 1'b0};
        end else begin
          o_wr_beat.strb = SUBSCALE_STRB_D64 << wr_slot_r;
        end
      end
      // Unreachable, wr_state_r only holds the seven listed states
      /* verilator coverage_off */
      default: begin
      end
      /* verilator coverage_on */
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  logic [TOKEN_INDEX_W-1:0] beat_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else if (beat_pop) begin
      beat_count_r <= beat_last_r ? '0 : beat_count_r + 1'b1;
    end
  end

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("bmb_kvapp: command changed while stalled");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ))
  else $error("bmb_kvapp: quantizer request changed while stalled");

  a_wr_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("bmb_kvapp: write request changed while stalled");

  a_wr_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ))
  else $error("bmb_kvapp: write beat changed while stalled");

  a_write_after_war_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid |-> i_war_clear[o_wr_req.qid])
  else $error("bmb_kvapp: append write for qid %0d before its reads cleared", o_wr_req.qid);

  a_cmd_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !i_cmd.desc_end |->
      i_cmd.kv_base[PAGE_SHIFT_D128-1:0] == '0 && i_cmd.scale_base[SCALE_LINE_SHIFT-1:0] == '0
      && !(i_cmd.int4 && i_cmd.scale_base[INT4_SIDE_ALIGN_W-1:0] != '0))
  else $error("bmb_kvapp: kv_base or scale_base misaligned");

  a_cmd_one_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !i_cmd.desc_end |-> !(i_cmd.int4 && i_cmd.fp8))
  else $error("bmb_kvapp: chunk is both INT4 and FP8");

  a_chunk_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !i_cmd.desc_end && i_cmd.d128 |-> i_cmd.tokens_m1 < 3'd4)
  else $error("bmb_kvapp: D128 chunk of more than 4 tokens");

  logic [TOKEN_INDEX_W-1:0] last_beat;

  always_comb begin
    if (wr_int4_r) begin
      last_beat = wr_d128_r ? INT4_LAST_BEAT_D128 : INT4_LAST_BEAT_D64;
    end else begin
      last_beat = wr_d128_r ? LAST_BEAT_D128 : LAST_BEAT_D64;
    end
  end

  a_row_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_pop |-> beat_last_r == (beat_count_r == last_beat))
  else $error("bmb_kvapp: quantizer row of the wrong length");

  a_subscale_only_int4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_pop && !wr_int4_r |-> beat_subscale_r == '0)
  else $error("bmb_kvapp: INT8 or FP8 row beat carries sub-scales");

  a_int4_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_active_r && (wr_state_r == WR_SUB_REQ || wr_state_r == WR_SUB_BEAT) |-> wr_int4_r)
  else $error("bmb_kvapp: sub-scale write of an INT8 or FP8 row");

  a_beat_in_row_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_pop |-> wr_state_r == WR_ROW_BEATS || wr_state_r == WR_ROW_DROP)
  else $error("bmb_kvapp: quantizer beat taken outside a row burst");

  a_beat_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r && !beat_pop |=> beat_valid_r && $stable(
      {beat_data_r, beat_last_r}
  ))
  else $error("bmb_kvapp: held beat lost or changed");

  a_scale_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_active_r && wr_state_r inside {WR_SCALE_REQ, WR_SCALE_BEAT, WR_SUB_REQ, WR_SUB_BEAT}
      |=> $stable(
      {wr_scale_r, wr_subscale_r}
  ))
  else $error("bmb_kvapp: row scales replaced before their writes");

  // The registered flags never let a request through that the live ones would stop
  a_req_slot_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> i_slot_ready[cmd_r.slot])
  else $error("bmb_kvapp: quantizer request for slot %0d which is not ready", cmd_r.slot);

  a_req_war_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> i_war_clear[cmd_r.qid] || cmd_r.aborted || i_abort[cmd_r.qid])
  else $error("bmb_kvapp: quantizer request for qid %0d before its reads cleared", cmd_r.qid);

  a_beat_without_q_scale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && o_beat_ready |-> i_beat.q_mant == '0 && i_beat.q_exp == '0)
  else $error("bmb_kvapp: beat carries a Q scale, so it belongs to the Q loader");

  // Every burst of a chunk is either requested or withdrawn, four per token (six for INT4)
  logic [PEND_COUNT_W-1:0] chunk_bursts_r;
  logic [PEND_COUNT_W-1:0] chunk_bursts_nxt;

  assign chunk_bursts_nxt = chunk_bursts_r + PEND_COUNT_W'(o_wr_req_valid && i_wr_req_ready) +
      (wr_drop ? PEND_COUNT_W'(drop_count) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || handoff) begin
      chunk_bursts_r <= '0;
    end else begin
      chunk_bursts_r <= chunk_bursts_nxt;
    end
  end

  logic [PEND_COUNT_W-1:0] entry_writes;

  always_comb begin
    if (wr_summary_r) entry_writes = PEND_COUNT_W'(2);
    else if (wr_int4_r) entry_writes = PEND_COUNT_W'(6);
    else entry_writes = PEND_COUNT_W'(4);
  end

  a_chunk_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_finish |-> chunk_bursts_nxt == (PEND_COUNT_W'(wr_tokens_m1_r) + 1'b1) * entry_writes)
  else $error("bmb_kvapp: chunk issued and withdrew %0d bursts", chunk_bursts_nxt);

  // Summary chunks: two writes per entry, both in the K half of the slot, and a withdraw
  // of 2 for every entry not started. Only an abort between an entry's row and its scale
  // leaves an odd withdraw, the 1 of that scale.
  logic [PEND_COUNT_W-1:0] row_bursts_r;
  logic [PEND_COUNT_W-1:0] row_bursts_nxt;

  assign row_bursts_nxt = row_bursts_r + PEND_COUNT_W'(o_wr_req_valid && i_wr_req_ready) +
      (wr_drop ? PEND_COUNT_W'(drop_count) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || handoff || wr_row_done) begin
      row_bursts_r <= '0;
    end else begin
      row_bursts_r <= row_bursts_nxt;
    end
  end

  a_summary_two_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_active_r && wr_summary_r && wr_row_done |-> row_bursts_nxt == PEND_COUNT_W'(2))
  else $error("bmb_kvapp: summary entry issued and withdrew %0d writes", row_bursts_nxt);

  a_summary_k_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_active_r && wr_summary_r |-> !wr_value_r && !wr_int4_r)
  else $error("bmb_kvapp: summary entry written as a V row or an INT4 row");

  a_summary_withdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_drop && wr_summary_r |->
      wr_state_r == WR_ROW_REQ && drop_count == WITHDRAW_W'(2) ||
      wr_state_r == WR_SCALE_REQ && drop_count == WITHDRAW_W'(1) &&
      row_bursts_r == PEND_COUNT_W'(1))
  else $error("bmb_kvapp: summary withdraw of %0d in state %0d", drop_count, wr_state_r);

  a_summary_aborted_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_drop && wr_summary_r && wr_cmd_aborted_r |-> drop_count == WITHDRAW_W'(2))
  else $error("bmb_kvapp: aborted summary chunk withdrew %0d for an entry", drop_count);

  a_summary_req_int8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && cmd_r.summary |-> !o_req.fp8 && !o_req.int4 && !req_value_r)
  else $error("bmb_kvapp: summary row requested as FP8, INT4 or a V row");

  a_no_write_when_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !wr_req_held_r |-> !wr_aborted)
  else $error("bmb_kvapp: new write burst for aborted qid %0d", wr_qid_r);

  a_withdraw_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_withdraw_valid |-> o_withdraw_count != '0)
  else $error("bmb_kvapp: withdraw of %0d", o_withdraw_count);

  a_withdraw_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_fire |-> !wr_active_r && !wr_drop)
  else $error("bmb_kvapp: desc_end with withdraws still to come");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |=> !o_done_valid)
  else $error("bmb_kvapp: done held for more than a cycle");

  a_app_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ))
  else $error("bmb_kvapp: quantized beat dropped or changed while waiting");
`endif

endmodule
