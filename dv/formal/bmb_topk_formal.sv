// Top-k list of four entries: bmb_topk fed phases of up to eight candidates, whose pages
// are their arrival numbers, with keys of four bits and the two saturated keys, any keep
// and top_k pattern and aborts. We keep every candidate of the phase and one watched
// candidate, and check the list is exactly the best min(top_k, kept) of what was kept,
// with ties in arrival order, and that each last candidate yields one selection.
module bmb_topk_formal
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // smax choices
    input logic       i_cand_go,
    input logic [3:0] i_cand_key,
    input logic       i_cand_sat,
    input logic       i_cand_keep,
    input logic       i_cand_last,
    input logic       i_cand_aborted,
    input logic [1:0] i_cand_top_k,
    input logic       i_cand_watch,

    // sched choice
    input logic i_sel_go
);

  localparam int ENTRIES = 4;
  localparam int PHASE_MAX = 8;
  localparam int TAKEN_W = 4;
  localparam logic signed [KEY_W-1:0] KEY_MAX = {1'b0, {(KEY_W - 1) {1'b1}}};
  localparam logic signed [KEY_W-1:0] KEY_MIN = {1'b1, {(KEY_W - 1) {1'b0}}};

  // Design under test
  logic       cand_valid;
  logic       cand_ready;
  cand_t      cand;
  logic       sel_valid;
  selection_t sel;

  bmb_topk #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cand_valid(cand_valid),
      .o_cand_ready(cand_ready),
      .i_cand      (cand),
      .o_sel_valid (sel_valid),
      .i_sel_ready (i_sel_go),
      .o_sel       (sel)
  );

  // smax model: a candidate stays up, unchanged, until taken. A phase ends on a last
  // candidate or at its eighth.
  logic                offer_held_r;
  cand_t               offer_held_data_r;
  logic  [TAKEN_W-1:0] src_count_r;
  logic  [ TOPK_W-1:0] src_top_k_r;
  cand_t               fresh;
  logic                cand_take;
  logic                sel_take;

  always_comb begin
    fresh = '0;
    if (i_cand_sat) fresh.key = i_cand_key[3] ? KEY_MIN : KEY_MAX;
    else fresh.key = KEY_W'($signed(i_cand_key));
    fresh.page = LPAGE_W'(src_count_r);
    fresh.keep = i_cand_keep;
    fresh.last = i_cand_last || 32'(src_count_r) == PHASE_MAX - 1;
    fresh.aborted = i_cand_aborted;
    fresh.top_k = (src_count_r == '0) ? TOPK_W'(i_cand_top_k) + TOPK_W'(1) : src_top_k_r;
  end

  assign cand_valid = offer_held_r || i_cand_go;
  assign cand = offer_held_r ? offer_held_data_r : fresh;
  assign cand_take = cand_valid && cand_ready;
  assign sel_take = sel_valid && i_sel_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_held_r <= 1'b0;
      offer_held_data_r <= '0;
      src_count_r <= '0;
      src_top_k_r <= TOPK_W'(1);
    end else begin
      offer_held_r <= cand_valid && !cand_ready;
      offer_held_data_r <= cand;
      if (cand_take) begin
        src_count_r <= cand.last ? '0 : src_count_r + TAKEN_W'(1);
        src_top_k_r <= cand.top_k;
      end
    end
  end

  // Checker state of the phase in the list, cleared when its selection is taken: the
  // candidate in the input register, what was taken, and one watched kept candidate
  logic                        proc_valid_r;
  cand_t                       proc_r;
  logic        [  TAKEN_W-1:0] taken_r;
  logic        [PHASE_MAX-1:0] kept_r;
  logic signed [    KEY_W-1:0] kept_key_r   [PHASE_MAX];
  logic        [   TOPK_W-1:0] top_k_r;
  logic                        aborted_r;
  logic                        owed_r;
  logic                        watch_r;
  logic signed [    KEY_W-1:0] watch_key_r;
  logic        [  LPAGE_W-1:0] watch_page_r;
  logic                        cand_counts;

  assign cand_counts = cand.keep && !(cand.last && cand.aborted);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proc_valid_r <= 1'b0;
      proc_r <= '0;
      taken_r <= '0;
      kept_r <= '0;
      top_k_r <= TOPK_W'(1);
      aborted_r <= 1'b0;
      owed_r <= 1'b0;
      watch_r <= 1'b0;
      watch_key_r <= '0;
      watch_page_r <= '0;
      for (int p = 0; p < PHASE_MAX; p++) kept_key_r[p] <= '0;
    end else begin
      proc_valid_r <= cand_take;
      if (cand_take) proc_r <= cand;
      if (sel_take) begin
        taken_r <= '0;
        kept_r <= '0;
        aborted_r <= 1'b0;
        owed_r <= 1'b0;
        watch_r <= 1'b0;
      end else if (cand_take) begin
        taken_r <= taken_r + TAKEN_W'(1);
        if (cand_counts) begin
          kept_r[cand.page[2:0]] <= 1'b1;
          kept_key_r[cand.page[2:0]] <= cand.key;
        end
        if (taken_r == '0) top_k_r <= cand.top_k;
        if (cand.last) begin
          owed_r <= 1'b1;
          aborted_r <= cand.aborted;
        end
        if (cand_counts && i_cand_watch && !watch_r) begin
          watch_r <= 1'b1;
          watch_key_r <= cand.key;
          watch_page_r <= cand.page;
        end
      end
    end
  end

  function automatic logic ranks_before(
      input logic signed [KEY_W-1:0] key_a, input logic [LPAGE_W-1:0] page_a,
      input logic signed [KEY_W-1:0] key_b, input logic [LPAGE_W-1:0] page_b);
    return key_a > key_b || (key_a == key_b && page_a < page_b);
  endfunction

  // Kept candidates already ranked, and the entries checked against them
  logic [TAKEN_W-1:0] ranked;
  logic [TAKEN_W-1:0] expected_count;
  logic               list_cleared;
  logic               watch_ranked;
  logic               watch_in_list;
  logic               watch_outranked;
  logic [ENTRIES-1:0] sorted;
  logic [ENTRIES-1:0] genuine;
  logic [ENTRIES-1:0] valid_of_count;
  logic               sel_pages_ok;

  assign list_cleared = aborted_r && !proc_valid_r;
  assign watch_ranked = watch_r && !(proc_valid_r && proc_r.page == watch_page_r);

  always_comb begin
    ranked = TAKEN_W'($countones(kept_r));
    if (proc_valid_r && proc_r.keep && !(proc_r.last && proc_r.aborted))
      ranked = ranked - TAKEN_W'(1);
    expected_count = (32'(ranked) < 32'(top_k_r)) ? ranked : TAKEN_W'(top_k_r);
    if (list_cleared) expected_count = '0;

    watch_in_list = 1'b0;
    watch_outranked = 1'b0;
    sel_pages_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      valid_of_count[i] = TOPK_W'(i) < u_dut.count_r;
      sorted[i] = i == 0 || !u_dut.valid_r[i] ||
          ranks_before(u_dut.upper_key[i], u_dut.upper_page[i], u_dut.key_r[i], u_dut.page_r[i]);
      genuine[i] = !u_dut.valid_r[i] || (u_dut.page_r[i] < LPAGE_W'(taken_r) &&
          kept_r[u_dut.page_r[i][2:0]] && kept_key_r[u_dut.page_r[i][2:0]] == u_dut.key_r[i]);
      if (u_dut.valid_r[i] && u_dut.page_r[i] == watch_page_r) watch_in_list = 1'b1;
      if (u_dut.valid_r[i] && TOPK_W'(i + 1) == top_k_r && ranks_before(
              u_dut.key_r[i], u_dut.page_r[i], watch_key_r, watch_page_r
          )) begin
        watch_outranked = 1'b1;
      end
      if (sel.pages[i] != (u_dut.valid_r[i] ? u_dut.page_r[i] : '0)) sel_pages_ok = 1'b0;
    end
    for (int i = ENTRIES; i < TOPK_MAX; i++) begin
      if (sel.pages[i] != '0) sel_pages_ok = 1'b0;
    end
  end

  // Shadow of the input register and of the smax model, which the induction needs
  logic shadow_ok;
  logic source_ok;

  assign shadow_ok = u_dut.cand_valid_r == proc_valid_r &&
      (!proc_valid_r || (u_dut.cand_r == proc_r && proc_r.page == LPAGE_W'(taken_r - TAKEN_W'(1)) &&
      proc_r.top_k == top_k_r));
  assign source_ok = 32'(taken_r) <= PHASE_MAX && top_k_r != '0 && 32'(top_k_r) <= ENTRIES &&
      (!aborted_r || owed_r) &&
      (owed_r ? src_count_r == '0 : src_count_r == taken_r && 32'(taken_r) < PHASE_MAX) &&
      (src_count_r == '0 || src_top_k_r == top_k_r) &&
      (!offer_held_r || (offer_held_data_r.page == LPAGE_W'(src_count_r) &&
      offer_held_data_r.top_k != '0 && 32'(offer_held_data_r.top_k) <= ENTRIES &&
      (src_count_r == '0 || offer_held_data_r.top_k == src_top_k_r) &&
      (32'(src_count_r) != PHASE_MAX - 1 || offer_held_data_r.last))) &&
      (kept_r >> taken_r) == '0 &&
      (!watch_r || (kept_r[watch_page_r[2:0]] && kept_key_r[watch_page_r[2:0]] == watch_key_r &&
      watch_page_r < LPAGE_W'(taken_r)));

  // Selection handshake
  logic       hold_r;
  selection_t held_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      held_sel_r <= '0;
    end else begin
      hold_r <= sel_valid && !i_sel_go;
      held_sel_r <= sel;
    end
  end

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
      h_shadow : assert (shadow_ok);
      h_source : assert (source_ok);
      h_valid_count : assert (u_dut.valid_r == valid_of_count);
      p_sorted : assert (sorted == '1);
      p_genuine : assert (genuine == '1);
      p_count : assert (32'(u_dut.count_r) == 32'(expected_count));
      p_watched : assert (!watch_ranked || list_cleared || watch_in_list || watch_outranked);
      p_sel_pages : assert (sel_pages_ok && sel.count == u_dut.count_r);
      p_one_selection :
      assert ((sel_valid || (proc_valid_r && proc_r.last)) == owed_r && !(owed_r && cand_ready));
      p_sel_stable : assert (!hold_r || (sel_valid && sel == held_sel_r));
      c_hold_selection : cover (sel_valid && !i_sel_go && cand_valid);
      c_tie_boundary :
      cover (proc_valid_r && proc_r.keep && u_dut.count_r == top_k_r && top_k_r == TOPK_W'(3) &&
          u_dut.key_r[2] == proc_r.key);
      c_saturated_key :
      cover (sel_valid && sel.count == TOPK_W'(2) && u_dut.key_r[0] == KEY_MAX &&
          u_dut.key_r[1] == KEY_MIN);
      c_watched_dropped : cover (sel_valid && watch_r && !watch_in_list && sel.count == TOPK_W'(2));
      c_aborted_full : cover (list_cleared && owed_r && ranked == TOPK_W'(4));
    end
  end
`else
  a_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_ok);

  a_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) source_ok);

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.valid_r == valid_of_count);

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted == '1);

  a_genuine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) genuine == '1);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(u_dut.count_r) == 32'(expected_count));

  a_watched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_ranked |-> list_cleared || watch_in_list || watch_outranked);

  a_sel_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_pages_ok && sel.count == u_dut.count_r);

  a_one_selection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_valid || (proc_valid_r && proc_r.last)) == owed_r && !(owed_r && cand_ready));

  a_sel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> sel_valid && sel == held_sel_r);
`endif

endmodule
