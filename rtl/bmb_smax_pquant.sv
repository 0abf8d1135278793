// P lanes of bmb_smax. Each V-folded weight is rounded to 8 bits under the row's
// block exponent, P = min(255, rshr(Z, Bmax + 8 - e)), and the page bound sum of the
// row is gathered for the accumulator control.
module bmb_smax_pquant
  import bmb_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_valid,
    input  smax_grp_t                                  i_grp,
    input  logic      [SMAX_LANES-1:0][VFOLD_TOP_W-1:0] i_vfold_top,
    input  expo_t     [SMAX_LANES-1:0]                 i_vfold_exp,
    input  logic      [SMAX_LANES-1:0]                 i_vfold_live,
    input  expo_t                                      i_block_max,
    input  logic                                       i_block_live,
    output logic                                       o_pw_valid,
    output smax_grp_t                                  o_pw_grp,
    output logic      [SMAX_LANES-1:0][P_W-1:0]        o_pw_data,
    output logic                                       o_row_valid,
    output smax_grp_t                                  o_row_grp,
    output logic      [PSUM_W-1:0]                     o_row_psum,
    output expo_t                                      o_row_block_max,
    output logic                                       o_row_block_live
);

  // The row's block maximum appears three cycles after the row's first group
  // leaves bmb_smax_exp and stays at least four cycles, so each group waits ALIGN.
  localparam int ALIGN = 3;
  localparam int STAGES = 4;
  localparam int SHIFT_W = 4;
  localparam int SHIFT_OFFSET = 6;

  // Alignment delay
  logic      [ALIGN-1:0]                       align_valid_r;
  smax_grp_t                                   align_grp_r   [ALIGN];
  logic      [SMAX_LANES-1:0][VFOLD_TOP_W-1:0] align_top_r   [ALIGN];
  expo_t     [SMAX_LANES-1:0]                  align_exp_r   [ALIGN];
  logic      [SMAX_LANES-1:0]                  align_live_r  [ALIGN];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= '0;
    end else begin
      align_valid_r <= {align_valid_r[ALIGN-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    align_grp_r[0]  <= i_grp;
    align_top_r[0]  <= i_vfold_top;
    align_exp_r[0]  <= i_vfold_exp;
    align_live_r[0] <= i_vfold_live;
    for (int stage = 1; stage < ALIGN; stage++) begin
      align_grp_r[stage]  <= align_grp_r[stage-1];
      align_top_r[stage]  <= align_top_r[stage-1];
      align_exp_r[stage]  <= align_exp_r[stage-1];
      align_live_r[stage] <= align_live_r[stage-1];
    end
  end

  // Control pipe
  logic      [STAGES-1:0] valid_r;
  smax_grp_t              grp_r          [STAGES];
  expo_t                  block_max_r    [STAGES];
  logic                   block_live_r   [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], align_valid_r[ALIGN-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    grp_r[0] <= align_grp_r[ALIGN-1];
    block_max_r[0] <= i_block_max;
    block_live_r[0] <= i_block_live;
    for (int stage = 1; stage < STAGES; stage++) begin
      grp_r[stage] <= grp_r[stage-1];
      block_max_r[stage] <= block_max_r[stage-1];
      block_live_r[stage] <= block_live_r[stage-1];
    end
  end

  logic [SMAX_LANES-1:0][P_W-1:0] p_r;

  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_lane
    // Stage 0: shift counted from 14, its floor, so Z[12:0] is never needed
    wide_expo_t shift;
    logic [SHIFT_W-1:0] shift_r;
    logic drop_r;
    logic [VFOLD_TOP_W-1:0] top_r;

    assign shift = wide_expo_t'(i_block_max) - wide_expo_t'(SHIFT_OFFSET) -
        wide_expo_t'(align_exp_r[ALIGN-1][lane]);

    always_ff @(posedge i_clk) begin
      shift_r <= SHIFT_W'(shift);
      drop_r <= !align_live_r[ALIGN-1][lane] || shift >= wide_expo_t'(VFOLD_TOP_W);
      top_r <= align_top_r[ALIGN-1][lane];
    end

    // Stage 1: round half up, clamp to 255
    logic [VFOLD_TOP_W-1:0] rounded;

    assign rounded = VFOLD_TOP_W'(({1'b0, top_r >> shift_r} + 1'b1) >> 1);

    always_ff @(posedge i_clk) begin
      if (drop_r) begin
        p_r[lane] <= '0;
      end else if (rounded[VFOLD_TOP_W-1:P_W] != '0) begin
        p_r[lane] <= '1;
      end else begin
        p_r[lane] <= rounded[P_W-1:0];
      end
    end

  end

  // Stage 2: P write, group sum
  logic [PSUM_GROUP_W-1:0] psum_group_r;

  always_ff @(posedge i_clk) begin
    psum_group_r <= PSUM_GROUP_W'(p_r[0]) + PSUM_GROUP_W'(p_r[1]) +
        PSUM_GROUP_W'(p_r[2]) + PSUM_GROUP_W'(p_r[3]);
  end

  assign o_pw_valid = valid_r[1];
  assign o_pw_grp   = grp_r[1];
  assign o_pw_data  = p_r;

  // Stage 3: row sum of P
  logic [PSUM_W-1:0] psum_row_r;

  always_ff @(posedge i_clk) begin
    if (grp_r[2].group == '0) begin
      psum_row_r <= PSUM_W'(psum_group_r);
    end else begin
      psum_row_r <= psum_row_r + PSUM_W'(psum_group_r);
    end
  end

  assign o_row_valid      = valid_r[3] && grp_r[3].group == SMAX_GROUP_W'(SMAX_GROUPS - 1);
  assign o_row_grp        = grp_r[3];
  assign o_row_psum       = psum_row_r;
  assign o_row_block_max  = block_max_r[3];
  assign o_row_block_live = block_live_r[3];

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_check
    a_shift_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        align_valid_r[ALIGN-1] && align_live_r[ALIGN-1][lane] |-> g_lane[lane].shift >= 0)
    else $error("bmb_smax_pquant: block shift below 14 on lane %0d", lane);
  end

  a_block_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_valid_r[ALIGN-1] && align_grp_r[ALIGN-1].group != '0 |-> $stable(i_block_max))
  else $error("bmb_smax_pquant: block maximum changed inside a row");
`endif

endmodule
