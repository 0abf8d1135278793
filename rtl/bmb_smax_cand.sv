// Candidate stage of bmb_smax. In scoring mode the row issuer reads a page's scores one
// entry group at a time, every row of the group in turn, so each of the four lanes keeps
// the running maximum of its entry's key over the rows. A finished group lands in one of
// two slots that the issuer claimed for it, and the slots go to bmb_topk one candidate a
// cycle through an output register.
module bmb_smax_cand
  import bmb_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // smax_ctrl
    input  logic                         i_claim_valid,
    input  cand_claim_t                  i_claim,
    output logic                         o_slot_free,
    // smax_score
    input  logic                         i_valid,
    // Only the row and group of the record are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  smax_grp_t                    i_grp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  score_t      [SMAX_LANES-1:0] i_score,
    // topk
    output logic                         o_cand_valid,
    input  logic                         i_cand_ready,
    output cand_t                        o_cand
);

  localparam int SLOTS = 2;
  localparam int SHIFTED_W = SCORE_W - KEY_SHIFT;
  localparam int ENTRY_W = $clog2(SMAX_LANES);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(SMAX_LANES - 1);

  typedef logic signed [KEY_W-1:0] key_t;

  localparam key_t KEY_MAX = key_t'({1'b0, {(KEY_W - 1) {1'b1}}});
  localparam key_t KEY_MIN = key_t'({1'b1, {(KEY_W - 1) {1'b0}}});

  // Keys and their running maximum over the rows of the group
  key_t [SMAX_LANES-1:0] key;
  key_t [SMAX_LANES-1:0] key_max;
  key_t [SMAX_LANES-1:0] max_r;
  logic                  group_done;

  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_key
    logic signed [SHIFTED_W-1:0] shifted;
    logic                        in_range;

    assign shifted = SHIFTED_W'(i_score[lane] >>> KEY_SHIFT);
    assign in_range = shifted[SHIFTED_W-1:KEY_W-1] == '0 || shifted[SHIFTED_W-1:KEY_W-1] == '1;
    assign key[lane] = in_range ? key_t'(shifted) : shifted[SHIFTED_W-1] ? KEY_MIN : KEY_MAX;
    assign key_max[lane] = (i_grp.row == '0 || key[lane] > max_r[lane]) ? key[lane] : max_r[lane];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      max_r <= key_max;
    end
  end

  assign group_done = i_valid && i_grp.last_row;

  // Slots. Claims, group data and sends each walk the slots in order. A marker is full
  // as it is claimed, and the issuer claims it only with both slots empty, so the data
  // pointer steps past it with the claim pointer.
  logic                         claim_ptr_r;
  logic                         data_ptr_r;
  logic                         send_ptr_r;
  logic        [     SLOTS-1:0] full_r;
  cand_claim_t                  claim_r     [SLOTS];
  key_t        [SMAX_LANES-1:0] keys_r      [SLOTS];
  logic        [   ENTRY_W-1:0] entry_r;
  logic                         send;
  logic                         slot_end;
  cand_claim_t                  send_claim;
  logic        [    KEEP_W-1:0] send_index;
  cand_t                        send_cand;
  logic                         out_valid_r;
  cand_t                        out_r;
  logic                         free_r;

  assign send_claim = claim_r[send_ptr_r];
  assign send = full_r[send_ptr_r] && (!out_valid_r || i_cand_ready);
  assign slot_end = send && (send_claim.marker || entry_r == LAST_ENTRY);
  assign send_index = {1'b0, send_claim.group, entry_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_ptr_r <= 1'b0;
      data_ptr_r  <= 1'b0;
      send_ptr_r  <= 1'b0;
      full_r      <= '0;
      entry_r     <= '0;
      free_r      <= 1'b0;
    end else begin
      if (i_claim_valid) begin
        claim_ptr_r <= !claim_ptr_r;
      end
      if (group_done || (i_claim_valid && i_claim.marker)) begin
        data_ptr_r <= !data_ptr_r;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((group_done && data_ptr_r == slot[0]) ||
            (i_claim_valid && i_claim.marker && claim_ptr_r == slot[0])) begin
          full_r[slot] <= 1'b1;
        end else if (slot_end && send_ptr_r == slot[0]) begin
          full_r[slot] <= 1'b0;
        end
      end
      if (slot_end) begin
        send_ptr_r <= !send_ptr_r;
        entry_r    <= '0;
      end else if (send) begin
        entry_r <= entry_r + 1'b1;
      end
      free_r <= slot_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_claim_valid) begin
      claim_r[claim_ptr_r] <= i_claim;
    end
    if (group_done) begin
      keys_r[data_ptr_r] <= key_max;
    end
  end

  // Output register
  assign send_cand = '{
          key: send_claim.marker ? '0 : keys_r[send_ptr_r][entry_r],
          page: send_claim.marker ? '0 : {send_claim.page.sum_page, send_claim.group, entry_r},
          keep: !send_claim.marker && send_index < send_claim.page.keep,
          last: send_claim.marker || (send_claim.last && entry_r == LAST_ENTRY),
          aborted: send_claim.marker || send_claim.page.aborted,
          top_k: send_claim.page.top_k
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (send) begin
      out_valid_r <= 1'b1;
    end else if (i_cand_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      out_r <= send_cand;
    end
  end

  assign o_cand_valid = out_valid_r;
  assign o_cand       = out_r;
  assign o_slot_free  = free_r;

  // Assertions
`ifndef SYNTHESIS
  logic [  SLOTS-1:0] claimed_r;
  logic               phase_open_r;
  logic [LPAGE_W-1:0] phase_page_r;
  logic               handshake;

  assign handshake = o_cand_valid && i_cand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claimed_r    <= '0;
      phase_open_r <= 1'b0;
      phase_page_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_claim_valid && claim_ptr_r == slot[0]) begin
          claimed_r[slot] <= 1'b1;
        end else if (slot_end && send_ptr_r == slot[0]) begin
          claimed_r[slot] <= 1'b0;
        end
      end
      if (handshake) begin
        phase_open_r <= !o_cand.last;
        phase_page_r <= o_cand.page;
      end
    end
  end

  a_cand_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid && !i_cand_ready |=> o_cand_valid && $stable(
      o_cand
  ))
  else $error("bmb_smax_cand: candidate dropped or changed while topk held it");

  a_claim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid |-> !claimed_r[claim_ptr_r])
  else $error("bmb_smax_cand: group claimed into slot %0d that is still in use", claim_ptr_r);

  a_group_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_done |-> claimed_r[data_ptr_r] && !full_r[data_ptr_r] && !claim_r[data_ptr_r].marker &&
      claim_r[data_ptr_r].group == i_grp.group)
  else $error("bmb_smax_cand: keys of group %0d without their claim", i_grp.group);

  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && i_claim.marker |-> claimed_r == '0 && data_ptr_r == claim_ptr_r)
  else $error("bmb_smax_cand: scoring marker claimed behind groups in flight");

  a_last_on_entry_15 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handshake && o_cand.last |-> o_cand.page[ENTRY_W+SMAX_GROUP_W-1:0] == '1 ||
      (o_cand.page == '0 && !phase_open_r && !o_cand.keep && o_cand.aborted))
  else $error("bmb_smax_cand: last candidate on page %0d", o_cand.page);

  // Summary pages of a phase start at 0 and go up one at a time
  a_phase_first_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handshake && !phase_open_r && !o_cand.last |-> o_cand.page == '0)
  else $error("bmb_smax_cand: scoring phase starts at page %0d", o_cand.page);

  a_phase_page_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handshake && phase_open_r |-> o_cand.page > phase_page_r)
  else
    $error(
        "bmb_smax_cand: candidate page %0d after page %0d of the phase", o_cand.page, phase_page_r
    );

  a_free_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_free |-> $past(slot_end))
  else $error("bmb_smax_cand: slot freed without its last candidate");
`endif

endmodule
