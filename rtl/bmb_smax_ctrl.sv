// Control of bmb_smax. The command stage fetches each page's K and V scales and the
// token exponents of an FP8 page, the row issuer reads the page's scores four at a time
// and feeds the score lanes, and each row's P weights wait here for their control before
// going into the P buffers. At D = 128 the V stage pops the page's V slot and reads the V
// token exponents of an FP8 page once that slot is READY. At the end of a tile the row
// states go to norm through a registered stream. A scoring page reads only its K scales
// and is issued group by group, with a slot of the candidate stage claimed for each
// group. No input reaches an output through logic, because the module is laid out on its
// own with half a period on each side of its ports.
module bmb_smax_ctrl
  import bmb_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    // sched
    input  logic                                                         i_cmd_valid,
    output logic                                                         o_cmd_ready,
    input  smax_cmd_t                                                    i_cmd,
    input  logic                                                         i_vslot_valid,
    output logic                                                         o_vslot_ready,
    input  slot_t                                                        i_vslot,
    // mac scores
    input  logic        [             1:0]                               i_score_full,
    output logic                                                         o_score_rd_valid,
    output logic                                                         o_score_rd_bank,
    output row_t                                                         o_score_rd_row,
    output logic                                                         o_score_release_valid,
    output logic                                                         o_score_release_bank,
    // mac P rows
    output logic        [             1:0]                               o_p_full,
    input  logic                                                         i_p_rd_valid,
    input  logic                                                         i_p_rd_buf,
    input  row_t                                                         i_p_rd_row,
    output p_row_t                                                       o_p_rd_data,
    input  logic                                                         i_p_release_valid,
    input  logic                                                         i_p_release_buf,
    input  logic                                                         i_qbuf_marker_valid,
    // qload
    input  logic        [             1:0]                               i_qbuf_ready,
    input  logic        [             1:0][   MAX_ROWS-1:0][QMANT_W-1:0] i_qscale_mant,
    input  expo_t       [             1:0][   MAX_ROWS-1:0]              i_qscale_exp,
    output logic                                                         o_qbuf_release_valid,
    output logic                                                         o_qbuf_release_buf,
    // kvbuf
    output logic                                                         o_scale_rd_valid,
    output word_addr_t                                                   o_scale_rd_word,
    input  logic                                                         i_scale_rd_grant,
    input  logic        [  AXI_DATA_W-1:0]                               i_scale_rd_data,
    input  logic        [   NUM_SLOTS-1:0]                               i_slot_ready,
    output logic                                                         o_exp_rd_valid,
    output slot_t                                                        o_exp_rd_slot,
    output logic                                                         o_exp_rd_d128,
    output logic                                                         o_exp_rd_v,
    input  kv_exp_t     [ PAGE_TOKENS-1:0]                               i_exp_rd_data,
    output logic                                                         o_release_valid,
    output slot_t                                                        o_release_slot,
    // norm
    output logic                                                         o_row_valid,
    input  logic                                                         i_row_ready,
    output row_state_t                                                   o_row,
    // smax_score
    output logic                                                         o_grp_valid,
    output smax_grp_t                                                    o_grp,
    output logic        [     QMANT_W-1:0]                               o_qmant,
    output expo_t                                                        o_qexp,
    output logic        [  SMAX_LANES-1:0][     BF16_W-1:0]              o_kscale,
    output exp_off_t    [  SMAX_LANES-1:0]                               o_kexp_off,
    // smax_exp
    output logic        [             1:0][PAGE_TOKENS-1:0][ BF16_W-1:0] o_vscale,
    output exp_off_t    [             1:0][PAGE_TOKENS-1:0]              o_vexp_off,
    // smax_cand
    output logic                                                         o_claim_valid,
    output cand_claim_t                                                  o_claim,
    input  logic                                                         i_slot_free,
    // smax_pquant
    input  logic                                                         i_pw_valid,
    // Only the group number is needed from the P weight record
    /* verilator lint_off UNUSEDSIGNAL */
    input  smax_grp_t                                                    i_pw_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  SMAX_LANES-1:0][        P_W-1:0]              i_pw_data,
    // smax_row
    input  logic                                                         i_ctl_valid,
    // Only some fields of the control record are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  smax_grp_t                                                    i_ctl_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                         i_ctl_clear,
    input  logic        [ OLD_SHIFT_W-1:0]                               i_ctl_old_shift,
    input  logic signed [PART_SHIFT_W-1:0]                               i_ctl_part_shift,
    output logic                                                         o_state_read,
    output row_t                                                         o_state_row,
    input  row_state_t                                                   i_state
);

  localparam int SCALE_LINE_W = PAGE_TOKENS * BF16_W;
  localparam int GROUP_SCALE_W = SMAX_LANES * BF16_W;
  localparam logic [SMAX_GROUP_W-1:0] LAST_GROUP = SMAX_GROUP_W'(SMAX_GROUPS - 1);
  localparam int P_STAGE_ROWS = 3;
  localparam int P_WORDS = 2 * MAX_ROWS;
  localparam int V_QUEUE_DEPTH = 4;
  localparam int V_QUEUE_PTR_W = $clog2(V_QUEUE_DEPTH);
  localparam row_state_t EMPTY_ROW = '{
      row_sum: '0,
      row_max: '0,
      acc_exp: '0,
      empty: 1'b1,
      started: 1'b0
  };

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_WAIT,
    SETUP_KEYS,
    SETUP_VALUES,
    SETUP_LAST,
    SETUP_HAND,
    SETUP_EMPTY
  } setup_e;

  // Command stage
  setup_e                                           setup_state_r;
  // The positions become gaps as the command is taken, so their bits are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  smax_cmd_t                                        setup_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             setup_window_on_r;
  gap_t                                             setup_causal_gap_r;
  gap_t                                             setup_window_gap_r;
  gap_t                                             setup_ctx_gap_r;
  logic                                             key_data_r;
  logic                                             value_data_r;
  logic       [              1:0][SCALE_LINE_W-1:0] kscale_r;
  logic       [              1:0][SCALE_LINE_W-1:0] vscale_r;
  kv_exp_t    [              1:0][ PAGE_TOKENS-1:0] kexp_r;
  kv_exp_t    [              1:0][ PAGE_TOKENS-1:0] vexp_r;
  logic                                             setup_exp_rd;
  logic                                             setup_v_late;
  logic       [              1:0]                   bank_busy_r;
  logic       [              1:0]                   p_full_r;
  logic                                             pend_valid_r;
  smax_page_t                                       pend_page_r;
  logic                                             pend_v_wait_r;
  smax_page_t                                       setup_page;
  logic                                             setup_start;
  logic                                             setup_hand;
  logic                                             empty_start;
  logic       [              1:0]                   marker_count_r;
  logic       [       KEEP_W-1:0]                   setup_keep_r;
  logic                                             score_marker_start;

  // V stage
  logic                                             v_queue_fp8_r      [V_QUEUE_DEPTH];
  logic                                             v_queue_bank_r     [V_QUEUE_DEPTH];
  logic       [V_QUEUE_PTR_W-1:0]                   v_queue_wr_r;
  logic       [V_QUEUE_PTR_W-1:0]                   v_queue_rd_r;
  logic       [  V_QUEUE_PTR_W:0]                   v_queue_count_r;
  logic                                             v_queue_push;
  logic                                             v_queue_full;
  logic                                             vslot_pop;
  logic                                             v_wait_r;
  slot_t                                            v_slot_r;
  logic                                             v_bank_r;
  logic                                             v_ready_r;
  logic                                             v_exp_rd;
  logic                                             v_data_r;
  logic       [              1:0]                   v_done_r;

  // Row issuer
  logic                                             issue_active_r;
  smax_page_t                                       issue_page_r;
  row_t                                             issue_row_r;
  logic       [ SMAX_GROUP_W-1:0]                   issue_group_r;
  logic       [      GROUP_W-1:0]                   issue_head_r;
  logic       [     MAX_ROWS-1:0]                   inflight_r;
  logic                                             tile_hold_r;
  logic                                             issue_fire;
  logic                                             issue_row_end;
  logic                                             issue_page_end;
  logic                                             issue_load;
  logic       [   SMAX_LANES-1:0]                   issue_masked;
  logic                                             issue_qbuf_nxt;
  row_t                                             issue_row_nxt;
  logic       [      QMANT_W-1:0]                   qmant_r;
  expo_t                                            qexp_r;
  logic                                             f1_valid_r;
  smax_grp_t                                        f1_grp_r;
  logic                                             issue_last_row;
  logic       [              1:0]                   claims_r;

  // Row stream to norm
  logic                                             stream_active_r;
  logic                                             stream_empty_r;
  row_t                                             stream_row_r;
  row_t                                             stream_last_r;
  logic                                             stream_load;
  logic                                             fetch;
  logic                                             fetch_done_r;
  row_t                                             fetch_row_r;
  logic                                             port_valid_r;
  row_state_t                                       port_state;
  logic                                             skid_load;
  logic                                             skid_valid_r;
  row_state_t                                       skid_state_r;
  logic                                             out_valid_r;
  row_state_t                                       out_state_r;
  logic                                             qbuf_release_r;
  logic                                             qbuf_release_buf_r;

  // P buffers
  logic                                             page_done;
  logic                                             tile_done;
  logic       [      P_ROW_W-1:0]                   p_stage_r          [ P_STAGE_ROWS];
  logic       [              1:0]                   p_stage_wr_r;
  logic       [              1:0]                   p_stage_rd_r;
  p_row_t                                           p_wr_data;
  p_row_t                                           p_ram_rd;
  row_t       [              1:0]                   p_rows_m1_r;
  logic                                             p_rd_zero_r;

  // Command stage
  assign o_cmd_ready = setup_state_r == SETUP_IDLE;
  assign setup_start = setup_state_r == SETUP_WAIT && !setup_cmd_r.no_pages && i_score_full[setup_cmd_r.bank] &&
      i_qbuf_ready[setup_cmd_r.qbuf] && !bank_busy_r[setup_cmd_r.bank] &&
      (setup_cmd_r.score || (!p_full_r[setup_cmd_r.bank] && !(setup_cmd_r.d128 && v_queue_full)));
  assign setup_hand = setup_state_r == SETUP_HAND && (!pend_valid_r || issue_load);
  assign empty_start = setup_state_r == SETUP_EMPTY && !setup_cmd_r.score && i_qbuf_ready[setup_cmd_r.qbuf] &&
      marker_count_r != '0 && !pend_valid_r && !issue_active_r && !tile_hold_r && !stream_active_r;

  // A scoring marker sends its one candidate behind every group of the pages before it,
  // so it waits until the issuer is empty and both candidate slots are free
  assign score_marker_start = setup_state_r == SETUP_EMPTY && setup_cmd_r.score && claims_r == '0 &&
      !pend_valid_r && !issue_active_r;

  // Markers mac has taken that no no_pages start has matched yet. An empty tile's
  // buffer goes back only after its marker, and mac takes a marker only on a fresh
  // fill, so at most one per Q buffer is waiting here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_count_r <= '0;
    end else begin
      marker_count_r <= marker_count_r + 2'(i_qbuf_marker_valid) - 2'(empty_start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_state_r <= SETUP_IDLE;
    end else begin
      unique case (setup_state_r)
        SETUP_IDLE: begin
          if (i_cmd_valid) begin
            setup_state_r <= SETUP_WAIT;
          end
        end
        SETUP_WAIT: begin
          if (setup_cmd_r.no_pages) begin
            setup_state_r <= SETUP_EMPTY;
          end else if (setup_start) begin
            setup_state_r <= SETUP_KEYS;
          end
        end
        SETUP_KEYS: begin
          if (i_scale_rd_grant) begin
            setup_state_r <= setup_cmd_r.score ? SETUP_LAST : SETUP_VALUES;
          end
        end
        SETUP_VALUES: begin
          if (i_scale_rd_grant) begin
            setup_state_r <= SETUP_LAST;
          end
        end
        SETUP_LAST: begin
          setup_state_r <= SETUP_HAND;
        end
        SETUP_HAND: begin
          if (setup_hand) begin
            setup_state_r <= SETUP_IDLE;
          end
        end
        SETUP_EMPTY: begin
          if (empty_start || score_marker_start) begin
            setup_state_r <= SETUP_IDLE;
          end
        end
        // Unreachable, setup_state_r only holds the listed states
        /* verilator coverage_off */
        default: begin
          setup_state_r <= SETUP_IDLE;
        end
        /* verilator coverage_on */
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_cmd_ready && i_cmd_valid) begin
      setup_cmd_r        <= i_cmd;
      setup_window_on_r  <= i_cmd.window != '0;
      setup_causal_gap_r <= gap_t'(i_cmd.row_pos) - gap_t'(i_cmd.key_pos);
      setup_ctx_gap_r    <= gap_t'(i_cmd.ctx_len) - gap_t'(i_cmd.key_pos);
    end
  end

  // Two subtractions from sched's port left 307 ps of slack, so the window comes off the
  // causal gap a cycle later. The page is handed over in SETUP_HAND, at least four cycles later.
  always_ff @(posedge i_clk) begin
    if (setup_state_r == SETUP_WAIT) begin
      setup_window_gap_r <= setup_causal_gap_r - gap_t'(setup_cmd_r.window);
    end
  end

  // Entries of a scoring page below the candidate count, from 0 to 16
  logic [LPAGE_W:0] keep_diff;

  assign keep_diff = {1'b0, setup_cmd_r.cand} -
      {1'b0, setup_cmd_r.key_pos[SUM_PAGE_LSB+:SUM_PAGE_W], TOKEN_W'(0)};

  always_ff @(posedge i_clk) begin
    if (setup_state_r == SETUP_WAIT) begin
      if (keep_diff[LPAGE_W]) begin
        setup_keep_r <= '0;
      end else if (keep_diff[LPAGE_W-1:TOKEN_W] != '0) begin
        setup_keep_r <= KEEP_W'(PAGE_TOKENS);
      end else begin
        setup_keep_r <= KEEP_W'(keep_diff[TOKEN_W-1:0]);
      end
    end
  end

  // Scale words: K at 2*slot, V at 2*slot+1, data one cycle after the grant. A scoring
  // page has no V scales, and its slot holds only the K word.
  assign o_scale_rd_valid = setup_state_r == SETUP_KEYS || setup_state_r == SETUP_VALUES;
  assign o_scale_rd_word  = word_addr_t'({setup_cmd_r.k_slot, setup_state_r == SETUP_VALUES});
  assign o_release_valid  = setup_state_r == SETUP_LAST;
  assign o_release_slot   = setup_cmd_r.k_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_data_r   <= 1'b0;
      value_data_r <= 1'b0;
    end else begin
      key_data_r   <= setup_state_r == SETUP_KEYS && i_scale_rd_grant;
      value_data_r <= setup_state_r == SETUP_VALUES && i_scale_rd_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (key_data_r) begin
      kscale_r[setup_cmd_r.bank] <= i_scale_rd_data[SCALE_LINE_W-1:0];
    end
    if (value_data_r) begin
      vscale_r[setup_cmd_r.bank] <= i_scale_rd_data[SCALE_LINE_W-1:0];
    end
  end

  // Token exponents of an FP8 page. K comes from the K slot with the K scale read, and
  // at D = 64 V comes from the same slot with the V scale read, both before the slot is
  // released. An INT8 page keeps the biases, so its adds are 0.
  assign setup_v_late = setup_cmd_r.fp8 && setup_cmd_r.d128;
  assign setup_exp_rd = setup_cmd_r.fp8 &&
      (setup_state_r == SETUP_KEYS || (setup_state_r == SETUP_VALUES && !setup_cmd_r.d128));

  assign o_exp_rd_valid = setup_exp_rd || v_exp_rd;
  assign o_exp_rd_slot = setup_exp_rd ? setup_cmd_r.k_slot : v_slot_r;
  assign o_exp_rd_d128 = setup_exp_rd ? setup_cmd_r.d128 : 1'b1;
  assign o_exp_rd_v = setup_exp_rd && setup_state_r == SETUP_VALUES;

  always_ff @(posedge i_clk) begin
    if (key_data_r) begin
      for (int token = 0; token < PAGE_TOKENS; token++) begin
        kexp_r[setup_cmd_r.bank][token] <= setup_cmd_r.fp8 ? i_exp_rd_data[token] : kv_exp_t'(K_EXP_BIAS);
      end
    end
    if (value_data_r && !setup_v_late) begin
      for (int token = 0; token < PAGE_TOKENS; token++) begin
        vexp_r[setup_cmd_r.bank][token] <= setup_cmd_r.fp8 ? i_exp_rd_data[token] : kv_exp_t'(V_EXP_BIAS);
      end
    end
    if (v_data_r) begin
      vexp_r[v_bank_r] <= i_exp_rd_data;
    end
  end

  // V stage queue: one entry per D = 128 page from its start, in page order
  assign v_queue_push = setup_start && setup_cmd_r.d128 && !setup_cmd_r.score;
  assign v_queue_full = v_queue_count_r == (V_QUEUE_PTR_W + 1)'(V_QUEUE_DEPTH);
  assign o_vslot_ready = v_queue_count_r != '0 && !v_wait_r;
  assign vslot_pop = o_vslot_ready && i_vslot_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_queue_wr_r    <= '0;
      v_queue_rd_r    <= '0;
      v_queue_count_r <= '0;
    end else begin
      if (v_queue_push) begin
        v_queue_wr_r <= v_queue_wr_r + 1'b1;
      end
      if (vslot_pop) begin
        v_queue_rd_r <= v_queue_rd_r + 1'b1;
      end
      v_queue_count_r <= v_queue_count_r + (V_QUEUE_PTR_W + 1)'(v_queue_push) -
          (V_QUEUE_PTR_W + 1)'(vslot_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (v_queue_push) begin
      v_queue_fp8_r[v_queue_wr_r]  <= setup_cmd_r.fp8;
      v_queue_bank_r[v_queue_wr_r] <= setup_cmd_r.bank;
    end
  end

  // An INT8 page only pops its V slot. An FP8 page waits for the slot to turn READY and
  // then reads its V exponents. READY is registered before use, which is safe because
  // the popped slot was allocated before sched pushed it, and mac cannot release it
  // before PV of this page, which needs our P rows.
  assign v_exp_rd = v_wait_r && v_ready_r && !setup_exp_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_wait_r  <= 1'b0;
      v_ready_r <= 1'b0;
      v_data_r  <= 1'b0;
      v_done_r  <= '0;
    end else begin
      if (vslot_pop && v_queue_fp8_r[v_queue_rd_r]) begin
        v_wait_r <= 1'b1;
      end else if (v_exp_rd) begin
        v_wait_r <= 1'b0;
      end
      v_ready_r <= v_wait_r && i_slot_ready[v_slot_r];
      v_data_r  <= v_exp_rd;
      for (int bank = 0; bank < 2; bank++) begin
        if (v_data_r && v_bank_r == bank[0]) begin
          v_done_r[bank] <= 1'b1;
        end else if (issue_load && !pend_page_r.score && pend_page_r.bank == bank[0]) begin
          v_done_r[bank] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (vslot_pop) begin
      v_slot_r <= i_vslot;
      v_bank_r <= v_queue_bank_r[v_queue_rd_r];
    end
  end

  // Page handed to the issuer
  assign setup_page.bank          = setup_cmd_r.bank;
  assign setup_page.qbuf          = setup_cmd_r.qbuf;
  assign setup_page.rows_m1       = setup_cmd_r.rows_m1;
  assign setup_page.group         = setup_cmd_r.group;
  assign setup_page.causal        = setup_cmd_r.causal;
  assign setup_page.window_on     = setup_window_on_r;
  assign setup_page.tile_first    = setup_cmd_r.tile_first;
  assign setup_page.tile_last     = setup_cmd_r.tile_last;
  assign setup_page.fp8           = setup_cmd_r.fp8;
  assign setup_page.causal_gap    = setup_causal_gap_r;
  assign setup_page.window_gap    = setup_window_gap_r;
  assign setup_page.ctx_gap       = setup_ctx_gap_r;
  assign setup_page.score         = setup_cmd_r.score;
  assign setup_page.cand.sum_page = setup_cmd_r.key_pos[SUM_PAGE_LSB+:SUM_PAGE_W];
  assign setup_page.cand.keep     = setup_keep_r;
  assign setup_page.cand.aborted  = setup_cmd_r.score_abort;
  assign setup_page.cand.top_k    = setup_cmd_r.top_k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (setup_hand) begin
      pend_valid_r <= 1'b1;
    end else if (issue_load) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_hand) begin
      pend_page_r   <= setup_page;
      pend_v_wait_r <= setup_v_late;
    end
  end

  // Bank busy from the scale read until the page's last control write, or for a
  // scoring page until it releases its score bank, so that the next page on the bank
  // finds the bank's full flag of its own scores
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (setup_start && setup_cmd_r.bank == bank[0]) begin
          bank_busy_r[bank] <= 1'b1;
        end else if ((page_done && i_ctl_grp.bank == bank[0]) ||
                     (o_score_release_valid && f1_grp_r.score && f1_grp_r.bank == bank[0])) begin
          bank_busy_r[bank] <= 1'b0;
        end
      end
    end
  end

  // Row issuer. A row's four groups always issue back to back. Row r of a page
  // waits while row r of the previous page is still in the pipeline, because
  // the row state is read and written at several stages. An FP8 page at D = 128
  // starts only once its V exponents are in. The fold takes each row's weights as
  // they come, so letting the scores run ahead would need a store of R x 16 weights.
  //
  // A scoring page touches no row state and goes group by group instead, all rows of a
  // group in turn, and the last row of each group waits for a free candidate slot. It
  // does not wait for the row stream of the tile before.
  assign issue_last_row = issue_row_r == issue_page_r.rows_m1;
  assign issue_fire = issue_active_r && (issue_page_r.score ? (!issue_last_row || claims_r != 2'd2) :
      (issue_group_r != '0 || !inflight_r[issue_row_r]));
  assign issue_row_end = issue_fire && issue_group_r == LAST_GROUP;
  assign issue_page_end = issue_row_end && issue_last_row;
  assign issue_load = pend_valid_r && (pend_page_r.score || !tile_hold_r) &&
      (!pend_v_wait_r || v_done_r[pend_page_r.bank]) &&
      (!issue_active_r || (issue_page_end && (issue_page_r.score || !issue_page_r.tile_last)));

  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_mask
    gap_t token;

    assign token = gap_t'({issue_group_r, 2'(lane)});
    assign issue_masked[lane] = token >= issue_page_r.ctx_gap ||
        (issue_page_r.causal && token > issue_page_r.causal_gap) ||
        (issue_page_r.window_on && token <= issue_page_r.window_gap);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r <= 1'b0;
      tile_hold_r    <= 1'b0;
    end else begin
      if (issue_load) begin
        issue_active_r <= 1'b1;
      end else if (issue_page_end) begin
        issue_active_r <= 1'b0;
      end
      if ((issue_page_end && issue_page_r.tile_last && !issue_page_r.score) || empty_start) begin
        tile_hold_r <= 1'b1;
      end else if (stream_load && stream_row_r == stream_last_r) begin
        tile_hold_r <= 1'b0;
      end
    end
  end

  // Row r of the tile is query token r / G: the gaps step by one every G rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_row_r   <= '0;
      issue_group_r <= '0;
      issue_head_r  <= '0;
    end else if (issue_load) begin
      issue_row_r   <= '0;
      issue_group_r <= '0;
      issue_head_r  <= '0;
    end else if (issue_fire && issue_page_r.score) begin
      issue_row_r <= issue_last_row ? '0 : issue_row_r + 1'b1;
      if (issue_last_row) begin
        issue_group_r <= issue_group_r + 1'b1;
      end
    end else if (issue_fire) begin
      issue_group_r <= issue_group_r + 1'b1;
      if (issue_row_end) begin
        issue_row_r <= issue_row_r + 1'b1;
        if (issue_head_r == issue_page_r.group - 1'b1) begin
          issue_head_r <= '0;
        end else begin
          issue_head_r <= issue_head_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      issue_page_r <= pend_page_r;
    end else if (issue_row_end && !issue_page_r.score && issue_head_r == issue_page_r.group - 1'b1) begin
      issue_page_r.causal_gap <= issue_page_r.causal_gap + 1'b1;
      issue_page_r.window_gap <= issue_page_r.window_gap + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      for (int row = 0; row < MAX_ROWS; row++) begin
        if (issue_fire && !issue_page_r.score && issue_group_r == '0 && issue_row_r == row_t'(row)) begin
          inflight_r[row] <= 1'b1;
        end else if (i_ctl_valid && i_ctl_grp.row == row_t'(row)) begin
          inflight_r[row] <= 1'b0;
        end
      end
    end
  end

  assign o_score_rd_valid = issue_fire;
  assign o_score_rd_bank  = issue_page_r.bank;
  assign o_score_rd_row   = issue_row_r;

  // Score data arrives the cycle after the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= issue_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    f1_grp_r.row        <= issue_row_r;
    f1_grp_r.group      <= issue_group_r;
    f1_grp_r.bank       <= issue_page_r.bank;
    f1_grp_r.qbuf       <= issue_page_r.qbuf;
    f1_grp_r.last_row   <= issue_row_r == issue_page_r.rows_m1;
    f1_grp_r.tile_first <= issue_page_r.tile_first;
    f1_grp_r.tile_last  <= issue_page_r.tile_last;
    f1_grp_r.masked     <= issue_masked;
    f1_grp_r.score      <= issue_page_r.score;
  end

  // Candidate slots, one claimed by the last row of every scoring group and freed as its
  // fourth candidate leaves. A scoring marker claims one for its single beat.
  assign o_claim_valid = (issue_fire && issue_page_r.score && issue_last_row) || score_marker_start;
  assign o_claim = score_marker_start ?
      '{
          marker: 1'b1,
          group: '0,
          last: 1'b1,
          page: '{sum_page: '0, keep: '0, aborted: 1'b1, top_k: setup_cmd_r.top_k}
      } :
      '{
          marker: 1'b0,
          group: issue_group_r,
          last: issue_page_r.tile_last && issue_group_r == LAST_GROUP,
          page: issue_page_r.cand
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= '0;
    end else begin
      claims_r <= claims_r + 2'(o_claim_valid) - 2'(i_slot_free);
    end
  end

  assign o_score_release_valid = f1_valid_r && f1_grp_r.last_row && f1_grp_r.group == LAST_GROUP;
  assign o_score_release_bank = f1_grp_r.bank;

  // Scales for the score lanes. bmb_smax_score registers them at its port on the cycle
  // of the read, one cycle ahead of the group.
  assign o_grp_valid = f1_valid_r;
  assign o_grp = f1_grp_r;
  assign o_qmant = qmant_r;
  assign o_qexp = qexp_r;
  assign o_kscale = kscale_r[issue_page_r.bank][GROUP_SCALE_W*issue_group_r+:GROUP_SCALE_W];
  assign o_vscale = vscale_r;

  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_kexp_off
    assign o_kexp_off[lane] = exp_off_t'({1'b0, kexp_r[issue_page_r.bank][SMAX_LANES*issue_group_r+lane]}) -
        exp_off_t'(K_EXP_BIAS);
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_vexp_off
    for (genvar token = 0; token < PAGE_TOKENS; token++) begin : g_token
      assign o_vexp_off[bank][token] = exp_off_t'({1'b0, vexp_r[bank][token]}) - exp_off_t'(V_EXP_BIAS);
    end
  end

  // The Q scales come straight from qload's flops, so we select them a cycle early,
  // with the issuer's next buffer and row, to keep qload's outputs off the inputs of
  // bmb_smax_score. A buffer's scales hold still from its setup to its release, so the
  // value is the one the issue cycle would have selected.
  assign issue_qbuf_nxt = issue_load ? pend_page_r.qbuf : issue_page_r.qbuf;
  assign issue_row_nxt = issue_load ? '0 : !issue_page_r.score ? issue_row_r + row_t'(issue_row_end) :
      !issue_fire ? issue_row_r : issue_last_row ? '0 : issue_row_r + 1'b1;

  always_ff @(posedge i_clk) begin
    qmant_r <= i_qscale_mant[issue_qbuf_nxt][issue_row_nxt];
    qexp_r  <= i_qscale_exp[issue_qbuf_nxt][issue_row_nxt];
  end

  // P buffers: weights per group, control per row
  assign page_done = i_ctl_valid && i_ctl_grp.last_row;
  assign tile_done = page_done && i_ctl_grp.tile_last;

  // A row's weights wait here until its control comes out of the row stage, seven
  // cycles after its last group, and then go into the RAM as one word. Rows issue
  // at most one every four cycles, so three rows can be waiting at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_stage_wr_r <= '0;
      p_stage_rd_r <= '0;
    end else begin
      if (i_pw_valid && i_pw_grp.group == LAST_GROUP) begin
        p_stage_wr_r <= p_stage_wr_r == 2'(P_STAGE_ROWS - 1) ? '0 : p_stage_wr_r + 1'b1;
      end
      if (i_ctl_valid) begin
        p_stage_rd_r <= p_stage_rd_r == 2'(P_STAGE_ROWS - 1) ? '0 : p_stage_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pw_valid) begin
      p_stage_r[p_stage_wr_r][SMAX_LANES*P_W*i_pw_grp.group+:SMAX_LANES*P_W] <= i_pw_data;
    end
  end

  assign p_wr_data = '{
          p: p_stage_r[p_stage_rd_r],
          clear: i_ctl_clear,
          old_shift: i_ctl_old_shift,
          part_shift: i_ctl_part_shift
      };

  // Both buffers in one RAM, word {buffer, row}
  bmb_ram_1r1w #(
      .DEPTH(P_WORDS),
      .WIDTH($bits(p_row_t))
  ) u_p_ram (
      .i_clk  (i_clk),
      .i_re   (i_p_rd_valid),
      .i_raddr({i_p_rd_buf, i_p_rd_row}),
      .o_rdata(p_ram_rd),
      .i_we   (i_ctl_valid),
      .i_waddr({i_ctl_grp.bank, i_ctl_grp.row}),
      .i_wdata(p_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (issue_load && !pend_page_r.score) begin
      p_rows_m1_r[pend_page_r.bank] <= pend_page_r.rows_m1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_full_r <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (page_done && i_ctl_grp.bank == bank[0]) begin
          p_full_r[bank] <= 1'b1;
        end else if (i_p_release_valid && i_p_release_buf == bank[0]) begin
          p_full_r[bank] <= 1'b0;
        end
      end
    end
  end

  // Rows beyond the page's last read as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_rd_zero_r <= 1'b0;
    end else if (i_p_rd_valid) begin
      p_rd_zero_r <= i_p_rd_row > p_rows_m1_r[i_p_rd_buf];
    end
  end

  assign o_p_full     = p_full_r;
  assign o_p_rd_data  = p_rd_zero_r ? '0 : p_ram_rd;

  // Row states to norm at the end of a tile. A row read from bmb_smax_row is in its port
  // register on the next cycle and moves from there into the output register, or into the
  // skid register while norm holds the output. We read while the port register or the skid
  // register is free, so i_row_ready never reaches bmb_smax_row in the same cycle.
  assign fetch        = stream_active_r && !fetch_done_r && (!port_valid_r || !skid_valid_r);
  assign stream_load  = (!out_valid_r || i_row_ready) && (port_valid_r || skid_valid_r);
  assign skid_load    = port_valid_r && (skid_valid_r ? stream_load : !stream_load);
  assign port_state   = stream_empty_r ? EMPTY_ROW : i_state;
  assign o_state_read = fetch && !stream_empty_r;
  assign o_state_row  = fetch_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_active_r <= 1'b0;
      out_valid_r     <= 1'b0;
      qbuf_release_r  <= 1'b0;
    end else begin
      if (tile_done || empty_start) begin
        stream_active_r <= 1'b1;
      end else if (stream_load && stream_row_r == stream_last_r) begin
        stream_active_r <= 1'b0;
      end
      if (stream_load) begin
        out_valid_r <= 1'b1;
      end else if (i_row_ready) begin
        out_valid_r <= 1'b0;
      end
      qbuf_release_r <= tile_done || empty_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_empty_r     <= 1'b0;
      stream_row_r       <= '0;
      stream_last_r      <= '0;
      qbuf_release_buf_r <= 1'b0;
    end else if (tile_done) begin
      stream_empty_r     <= 1'b0;
      stream_row_r       <= '0;
      stream_last_r      <= i_ctl_grp.row;
      qbuf_release_buf_r <= i_ctl_grp.qbuf;
    end else if (empty_start) begin
      stream_empty_r     <= 1'b1;
      stream_row_r       <= '0;
      stream_last_r      <= setup_cmd_r.rows_m1;
      qbuf_release_buf_r <= setup_cmd_r.qbuf;
    end else if (stream_load) begin
      stream_row_r <= stream_row_r + 1'b1;
    end
  end

  // Reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_done_r <= 1'b0;
      fetch_row_r  <= '0;
    end else if (!stream_active_r) begin
      fetch_done_r <= 1'b0;
      fetch_row_r  <= '0;
    end else if (fetch) begin
      fetch_done_r <= fetch_row_r == stream_last_r;
      fetch_row_r  <= fetch_row_r + 1'b1;
    end
  end

  // Port and skid registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (fetch) begin
        port_valid_r <= 1'b1;
      end else if (stream_load || !skid_valid_r) begin
        port_valid_r <= 1'b0;
      end
      if (skid_load) begin
        skid_valid_r <= 1'b1;
      end else if (stream_load) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_load) begin
      skid_state_r <= port_state;
    end
    if (stream_load) begin
      out_state_r <= skid_valid_r ? skid_state_r : port_state;
    end
  end

  assign o_row_valid          = out_valid_r;
  assign o_row                = out_state_r;
  assign o_qbuf_release_valid = qbuf_release_r;
  assign o_qbuf_release_buf   = qbuf_release_buf_r;

  // Assertions
`ifndef SYNTHESIS
  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && !i_row_ready |=> o_row_valid && $stable(
      o_row
  ))
  else $error("bmb_smax_ctrl: row state changed while waiting for norm");

  a_scale_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scale_rd_valid && !i_scale_rd_grant |=> o_scale_rd_valid && $stable(
      o_scale_rd_word
  ))
  else $error("bmb_smax_ctrl: scale read dropped before its grant");

  a_window_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_hand |-> setup_window_gap_r == setup_causal_gap_r - gap_t'(setup_cmd_r.window))
  else $error("bmb_smax_ctrl: window gap not taken from the causal gap of the page");

  a_score_bank_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_score_rd_valid |-> i_score_full[o_score_rd_bank])
  else $error("bmb_smax_ctrl: score read from bank %0d that is not full", o_score_rd_bank);

  a_qscale_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire |-> i_qbuf_ready[issue_page_r.qbuf])
  else $error("bmb_smax_ctrl: Q scales of buffer %0d read while not ready", issue_page_r.qbuf);

  a_qbuf_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f1_valid_r |-> i_qbuf_ready[f1_grp_r.qbuf])
  else $error("bmb_smax_ctrl: Q scales of buffer %0d used while not ready", f1_grp_r.qbuf);

  a_p_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p_release_valid |-> p_full_r[i_p_release_buf])
  else $error("bmb_smax_ctrl: P buffer %0d released while not full", i_p_release_buf);

  a_p_full_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      page_done |-> !p_full_r[i_ctl_grp.bank] && bank_busy_r[i_ctl_grp.bank])
  else $error("bmb_smax_ctrl: P buffer %0d finished twice", i_ctl_grp.bank);

  a_inflight_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctl_valid |-> inflight_r[i_ctl_grp.row])
  else $error("bmb_smax_ctrl: control for row %0d that is not in flight", i_ctl_grp.row);

  a_stream_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tile_done || empty_start |-> !stream_active_r && !(tile_done && empty_start))
  else $error("bmb_smax_ctrl: row stream started while one is running");

  a_marker_count_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qbuf_marker_valid && !empty_start |-> marker_count_r < 2'd2)
  else $error("bmb_smax_ctrl: more than two no_pages markers waiting");

  a_marker_count_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty_start |-> marker_count_r != '0)
  else $error("bmb_smax_ctrl: no_pages start without its marker");

  // Rows between their first weights and their control
  logic [2:0] p_stage_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_stage_rows_r <= '0;
    end else begin
      p_stage_rows_r <= p_stage_rows_r + 3'(i_pw_valid && i_pw_grp.group == '0) - 3'(i_ctl_valid);
    end
  end

  a_p_stage_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_stage_rows_r <= 3'(P_STAGE_ROWS))
  else $error("bmb_smax_ctrl: more than %0d rows waiting for their control", P_STAGE_ROWS);

  a_p_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctl_valid |-> p_stage_rows_r != '0)
  else $error("bmb_smax_ctrl: control for row %0d before its weights", i_ctl_grp.row);

  a_p_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctl_valid |-> bank_busy_r[i_ctl_grp.bank] && !p_full_r[i_ctl_grp.bank])
  else $error("bmb_smax_ctrl: P row written into buffer %0d while mac may read it", i_ctl_grp.bank);

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire && !issue_page_r.score && issue_group_r != LAST_GROUP |=> issue_fire)
  else $error("bmb_smax_ctrl: gap inside a row");

  a_qscale_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire |-> qmant_r == i_qscale_mant[issue_page_r.qbuf][issue_row_r] &&
      qexp_r == i_qscale_exp[issue_page_r.qbuf][issue_row_r])
  else $error("bmb_smax_ctrl: Q scale of row %0d changed after it was selected", issue_row_r);

  a_state_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_state_read |-> tile_hold_r && !(issue_active_r && !issue_page_r.score) && !(f1_valid_r && !f1_grp_r.score))
  else $error("bmb_smax_ctrl: row state read while rows of the tile may be in the pipeline");

  a_stream_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_load && stream_row_r == stream_last_r |->
      fetch_done_r && !(port_valid_r && skid_valid_r))
  else $error("bmb_smax_ctrl: row stream ended with rows still read out");

  a_stream_rows_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_active_r |->
      row_t'(fetch_row_r - stream_row_r) == row_t'(port_valid_r) + row_t'(skid_valid_r))
  else $error("bmb_smax_ctrl: rows read and sent to norm out of step at row %0d", stream_row_r);

  a_skid_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_load && skid_valid_r |-> stream_load)
  else $error("bmb_smax_ctrl: skid register overwritten while norm holds the output");

  // A row can wait several cycles in the port register of bmb_smax_row, which must hold
  // o_state until the next read because we keep no copy of it
  a_port_state_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_valid_r && skid_valid_r && !stream_load |=> $stable(
      i_state
  ))
  else $error("bmb_smax_ctrl: row state changed in the port register of bmb_smax_row");

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("bmb_smax_ctrl: command dropped or changed while waiting");

  a_vslot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vslot_valid && !o_vslot_ready |=> i_vslot_valid && $stable(
      i_vslot
  ))
  else $error("bmb_smax_ctrl: V slot entry dropped or changed while waiting");

  // D = 128 page commands taken whose V slot entry is not popped yet
  logic [3:0] vslot_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vslot_owed_r <= '0;
    end else begin
      vslot_owed_r <= vslot_owed_r + 4'(o_cmd_ready && i_cmd_valid && i_cmd.d128 && !i_cmd.no_pages && !i_cmd.score) -
          4'(vslot_pop);
    end
  end

  a_vslot_pop_d128 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vslot_pop |-> vslot_owed_r != '0)
  else $error("bmb_smax_ctrl: V slot %0d popped without a D = 128 page", i_vslot);

  a_v_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_queue_push |-> !v_queue_full)
  else $error("bmb_smax_ctrl: V stage queue overflow");

  a_exp_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_exp_rd_valid |-> i_slot_ready[o_exp_rd_slot])
  else $error("bmb_smax_ctrl: token exponents read from slot %0d that is not READY", o_exp_rd_slot);

  a_exp_rd_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(setup_exp_rd && v_exp_rd))
  else $error("bmb_smax_ctrl: command stage and V stage read exponents in the same cycle");

  a_exp_rd_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_exp_rd |-> setup_state_r != SETUP_LAST && !o_release_valid)
  else $error("bmb_smax_ctrl: K slot exponents read as the slot is released");

  a_vexp_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v_data_r && value_data_r && !setup_v_late |-> v_bank_r != setup_cmd_r.bank)
  else $error("bmb_smax_ctrl: V exponents of bank %0d written twice in a cycle", v_bank_r);

  a_vexp_before_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_load && pend_v_wait_r |-> v_done_r[pend_page_r.bank])
  else $error("bmb_smax_ctrl: FP8 page issued before its V exponents");

  a_int8_kexp_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire && !issue_page_r.fp8 |-> o_kexp_off == '0)
  else $error("bmb_smax_ctrl: K exponent add on an INT8 page");

  a_int8_vexp_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire && !issue_page_r.fp8 && !issue_page_r.score |->
      o_vexp_off[issue_page_r.bank] == '0)
  else $error("bmb_smax_ctrl: V exponent add on an INT8 page");

  // Scoring pages
  a_score_int8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_start && setup_cmd_r.score |-> !setup_cmd_r.fp8)
  else $error("bmb_smax_ctrl: scoring page with fp8 set");

  a_score_page_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup_start && setup_cmd_r.score |-> setup_cmd_r.key_pos[SUM_PAGE_LSB-1:0] == '0 &&
      setup_cmd_r.key_pos[POS_W-1:SUM_PAGE_LSB+SUM_PAGE_W] == '0)
  else $error("bmb_smax_ctrl: scoring page at key_pos %0d", setup_cmd_r.key_pos);

  a_score_no_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scale_rd_valid && setup_cmd_r.score |-> setup_state_r == SETUP_KEYS)
  else $error("bmb_smax_ctrl: V scale word read for a scoring page");

  a_score_no_p_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctl_valid |-> !i_ctl_grp.score)
  else $error("bmb_smax_ctrl: P row and accumulator control from a scoring page");

  a_score_no_weights :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pw_valid |-> !i_pw_grp.score)
  else $error("bmb_smax_ctrl: P weights from a scoring page");

  a_score_no_v_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_queue_push |-> !setup_cmd_r.score)
  else $error("bmb_smax_ctrl: V slot queued for a scoring page");

  a_score_no_hand_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tile_done || empty_start) |-> !(empty_start && setup_cmd_r.score) && !(tile_done && i_ctl_grp.score))
  else $error("bmb_smax_ctrl: Q buffer handed back by a scoring command");

  a_claim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_valid |-> claims_r != 2'd2)
  else $error("bmb_smax_ctrl: candidate slot claimed with both in use");

  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_free |-> claims_r != '0)
  else $error("bmb_smax_ctrl: candidate slot freed without a claim");

  // One open scoring phase at most: it opens with its tile_first page and closes with the
  // last group of its tile_last page, which carries the phase's one last candidate
  logic score_phase_r;
  logic score_phase_open;

  assign score_phase_open = score_phase_r && !(issue_page_end && issue_page_r.score && issue_page_r.tile_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_phase_r <= 1'b0;
    end else if (issue_load && pend_page_r.score) begin
      score_phase_r <= 1'b1;
    end else if (issue_page_end && issue_page_r.score && issue_page_r.tile_last) begin
      score_phase_r <= 1'b0;
    end
  end

  a_score_phase_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_load && pend_page_r.score |-> pend_page_r.tile_first == !score_phase_open)
  else $error("bmb_smax_ctrl: scoring page with tile_first %0d", pend_page_r.tile_first);

  a_score_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) score_marker_start |-> !score_phase_r)
  else $error("bmb_smax_ctrl: scoring marker inside an open scoring phase");

  a_last_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_valid && o_claim.last |-> o_claim.marker ||
      (issue_page_r.tile_last && issue_group_r == LAST_GROUP && issue_last_row))
  else $error("bmb_smax_ctrl: last candidate claimed outside the phase's last group");

  fp8_fold_waits_v_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_valid_r && pend_v_wait_r && v_wait_r && v_bank_r == pend_page_r.bank &&
      !i_slot_ready[v_slot_r]);
`endif

endmodule
