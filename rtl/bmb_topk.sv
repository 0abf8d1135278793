// Top-k page selection of a scoring phase. The candidates from bmb_smax are ranked as they
// arrive in a list of up to ENTRIES {key, page} registers, highest key first. A kept
// candidate goes in below every entry whose key is at least its own and the entries below
// it move down one place, so equal keys stay in arrival order, which is page order, and a
// full list of top_k entries drops its last one. The last candidate of the phase freezes
// the list, which bmb_sched takes straight from these registers as the selection, and no
// candidate is taken until it has.
module bmb_topk
  import bmb_pkg::*;
#(
    parameter int ENTRIES = TOPK_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // smax candidates
    input  logic  i_cand_valid,
    output logic  o_cand_ready,
    input  cand_t i_cand,

    // sched selection
    output logic       o_sel_valid,
    input  logic       i_sel_ready,
    output selection_t o_sel
);

  // Candidate register, list and selection state
  logic                      cand_valid_r;
  cand_t                     cand_r;
  logic                      ready_r;
  logic                      sel_valid_r;
  logic        [ TOPK_W-1:0] count_r;
  logic        [ENTRIES-1:0] valid_r;
  logic signed [  KEY_W-1:0] key_r        [ENTRIES];
  logic        [LPAGE_W-1:0] page_r       [ENTRIES];

  logic                      cand_take;
  logic                      sel_take;
  logic                      finish;
  logic                      abort;
  logic                      insert;
  logic        [ENTRIES-1:0] at_or_above;
  logic        [ENTRIES-1:0] in_range;
  logic        [ENTRIES-1:0] place;
  logic        [ENTRIES-1:0] load;
  logic        [ENTRIES-1:0] upper_valid;
  logic signed [  KEY_W-1:0] upper_key    [ENTRIES];
  logic        [LPAGE_W-1:0] upper_page   [ENTRIES];

  assign cand_take = i_cand_valid && ready_r;
  assign sel_take = sel_valid_r && i_sel_ready;
  assign finish = cand_valid_r && cand_r.last;
  assign abort = finish && cand_r.aborted;
  assign insert = cand_valid_r && cand_r.keep && !abort;

  // Rank against the list. The entries at or above the candidate form a run from the top,
  // so the candidate lands where the run ends and every entry below takes the one above.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      at_or_above[i] = valid_r[i] && key_r[i] >= cand_r.key;
      in_range[i] = TOPK_W'(i) < cand_r.top_k;
      load[i] = insert && in_range[i] && !at_or_above[i];
    end
  end

  always_comb begin
    place[0] = 1'b1;
    upper_valid[0] = 1'b1;
    upper_key[0] = cand_r.key;
    upper_page[0] = cand_r.page;
    for (int i = 1; i < ENTRIES; i++) begin
      place[i] = at_or_above[i-1];
      upper_valid[i] = valid_r[i-1];
      upper_key[i] = key_r[i-1];
      upper_page[i] = page_r[i-1];
    end
  end

  // Candidate register. We rank from a register because the candidate port has half a
  // period in the unit budget and the compare fans out to every entry. A candidate is
  // taken whenever no selection is finished or waiting and is ranked in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      cand_valid_r <= cand_take;
      if (sel_valid_r) begin
        ready_r <= i_sel_ready;
      end else begin
        ready_r <= !(cand_take && i_cand.last) && !finish;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_take) begin
      cand_r <= i_cand;
    end
  end

  // List and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || sel_take || abort) begin
      valid_r <= '0;
      count_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (load[i]) valid_r[i] <= place[i] || upper_valid[i];
      end
      if (insert && count_r < cand_r.top_k) begin
        count_r <= count_r + TOPK_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (load[i]) begin
        key_r[i]  <= place[i] ? cand_r.key : upper_key[i];
        page_r[i] <= place[i] ? cand_r.page : upper_page[i];
      end
    end
  end

  // Selection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else if (finish) begin
      sel_valid_r <= 1'b1;
    end else if (sel_take) begin
      sel_valid_r <= 1'b0;
    end
  end

  assign o_cand_ready = ready_r;
  assign o_sel_valid  = sel_valid_r;

  // Pages past the count read as zero, because the registers of unused entries are not reset
  always_comb begin
    o_sel.count = count_r;
    o_sel.pages = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid_r[i]) o_sel.pages[i] = page_r[i];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam logic signed [KEY_W-1:0] KEY_MAX = {1'b0, {(KEY_W - 1) {1'b1}}};
  localparam logic signed [KEY_W-1:0] KEY_MIN = {1'b1, {(KEY_W - 1) {1'b0}}};

  // Checker state: top_k and the page of the last kept candidate of the phase, and whether
  // a last candidate is owed its selection
  logic               phase_kept_r;
  logic [ TOPK_W-1:0] phase_top_k_r;
  logic [LPAGE_W-1:0] phase_page_r;
  logic               owed_r;
  logic [ENTRIES-1:0] sorted;
  logic [ENTRIES-1:0] valid_of_count;
  logic               tie_boundary;
  logic               lands_saturated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || sel_take) begin
      phase_kept_r <= 1'b0;
    end else if (cand_take && i_cand.keep) begin
      phase_kept_r <= 1'b1;
    end
    if (cand_take && i_cand.keep) begin
      phase_top_k_r <= i_cand.top_k;
      phase_page_r  <= i_cand.page;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else if (cand_take && i_cand.last) begin
      owed_r <= 1'b1;
    end else if (sel_take) begin
      owed_r <= 1'b0;
    end
  end

  always_comb begin
    tie_boundary = 1'b0;
    lands_saturated = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      valid_of_count[i] = TOPK_W'(i) < count_r;
      sorted[i] = i == 0 || !valid_r[i] || upper_key[i] > key_r[i] ||
          (upper_key[i] == key_r[i] && upper_page[i] < page_r[i]);
      if (valid_r[i] && TOPK_W'(i + 1) == cand_r.top_k && key_r[i] == cand_r.key) begin
        tie_boundary = 1'b1;
      end
      if (load[i] && place[i] && (cand_r.key == KEY_MAX || cand_r.key == KEY_MIN)) begin
        lands_saturated = 1'b1;
      end
    end
  end

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted == '1)
  else $error("bmb_topk: list out of rank order, entries %b", ~sorted);

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == valid_of_count)
  else $error("bmb_topk: %0d entries valid as %b", count_r, valid_r);

  a_count_top_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) <= ENTRIES && (count_r == '0 || count_r <= phase_top_k_r))
  else $error("bmb_topk: %0d entries for top_k %0d", count_r, phase_top_k_r);

  a_top_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cand_valid && i_cand.keep |-> i_cand.top_k != '0 && 32'(i_cand.top_k) <= ENTRIES)
  else $error("bmb_topk: candidate with top_k %0d", i_cand.top_k);

  a_top_k_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_take && i_cand.keep && phase_kept_r |-> i_cand.top_k == phase_top_k_r)
  else $error("bmb_topk: top_k %0d changed to %0d within a phase", phase_top_k_r, i_cand.top_k);

  // Ties rank by arrival, which is the page order only if smax sends pages in order
  a_page_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_take && i_cand.keep && phase_kept_r |-> i_cand.page > phase_page_r)
  else $error("bmb_topk: page %0d after page %0d", i_cand.page, phase_page_r);

  a_cand_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cand_valid && !o_cand_ready |=> i_cand_valid && $stable(
      i_cand
  ))
  else $error("bmb_topk: candidate dropped or changed while waiting");

  a_no_cand_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r || finish |-> !o_cand_ready)
  else $error("bmb_topk: candidate taken while a selection is finished");

  a_list_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r |-> !cand_valid_r)
  else $error("bmb_topk: candidate ranked into a finished selection");

  a_one_selection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sel_valid_r || finish) == owed_r && !(owed_r && cand_take))
  else $error("bmb_topk: selection without its last candidate, or a second last candidate");

  a_selection_follows_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |=> sel_valid_r)
  else $error("bmb_topk: last candidate ranked without a selection");

  a_sel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sel_valid && !i_sel_ready |=> o_sel_valid && $stable(
      o_sel
  ))
  else $error("bmb_topk: selection dropped or changed while waiting");

  a_aborted_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |=> o_sel.count == '0)
  else $error("bmb_topk: aborted phase with %0d selected pages", o_sel.count);

  topk_hold_selection :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sel_valid && !i_sel_ready && i_cand_valid);

  topk_tie_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      insert && count_r == cand_r.top_k && tie_boundary);

  topk_saturated_key :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lands_saturated);
`endif

endmodule
