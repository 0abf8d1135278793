// Exp lanes of bmb_smax. Each lane forms E = 2^15 * 2^(-frac(d)) from the 32-entry
// table with linear interpolation, the row-sum term and the V fold Z = E * VM, whose
// exponent takes the V token exponent add of an FP8 page. The row sum and the largest
// block exponent of the row are gathered over its four groups.
module bmb_smax_exp
  import bmb_pkg::*;
  import bmb_tables_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_valid,
    input  smax_grp_t                                            i_grp,
    input  score_t    [  SMAX_LANES-1:0]                         i_score,
    input  expo_t                                                i_row_max,
    input  logic      [             1:0][PAGE_TOKENS*BF16_W-1:0] i_vscale,
    input  exp_off_t  [             1:0][       PAGE_TOKENS-1:0] i_vexp_off,
    output logic                                                 o_rowsum_valid,
    output row_t                                                 o_rowsum_row,
    output logic      [ROWSUM_ROW_W-1:0]                         o_rowsum,
    output logic                                                 o_valid,
    output smax_grp_t                                            o_grp,
    output logic      [  SMAX_LANES-1:0][       VFOLD_TOP_W-1:0] o_vfold_top,
    output expo_t     [  SMAX_LANES-1:0]                         o_vfold_exp,
    output logic      [  SMAX_LANES-1:0]                         o_vfold_live,
    output expo_t                                                o_block_max,
    output logic                                                 o_block_live
);

  // m' of a row comes out of bmb_smax_row eight cycles after the row's first
  // group goes in, and stays until the next row's m' replaces it, at least four
  // cycles later. ALIGN puts each of the row's four groups inside that window.
  localparam int ALIGN = 8;
  localparam int STAGES = 8;
  localparam int EXP_TABLE_SIZE = 1 << EXP_INDEX_W;
  localparam int VSCALE_BIAS = 134;
  localparam int VFOLD_BIAS = 15;
  localparam int ROWSUM_SHIFT = ROWSUM_TERM_W - EXP_VAL_W;
  localparam int DROP_W = DELTA_W - SCORE_FRAC;

  typedef logic [EXP_DIFF_W-1:0] exp_step_table_t[EXP_TABLE_SIZE];

  // Constant function, only evaluated at elaboration
  /* verilator coverage_off */
  function automatic exp_step_table_t exp_steps();
    exp_step_table_t table_out;
    for (int index = 0; index < EXP_TABLE_SIZE; index++) begin
      table_out[index] = EXP_DIFF_W'(EXP2_TABLE[index] - EXP2_TABLE[index+1]);
    end
    return table_out;
  endfunction
  /* verilator coverage_on */

  localparam exp_step_table_t EXP2_STEP = exp_steps();

  // Alignment delay
  logic      [     ALIGN-1:0] align_valid_r;
  smax_grp_t                  align_grp_r   [ALIGN];
  score_t    [SMAX_LANES-1:0] align_score_r [ALIGN];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= '0;
    end else begin
      align_valid_r <= {align_valid_r[ALIGN-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    align_grp_r[0]   <= i_grp;
    align_score_r[0] <= i_score;
    for (int stage = 1; stage < ALIGN; stage++) begin
      align_grp_r[stage]   <= align_grp_r[stage-1];
      align_score_r[stage] <= align_score_r[stage-1];
    end
  end

  // Control pipe of the exp stages
  logic      [STAGES-1:0] valid_r;
  smax_grp_t              grp_r   [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], align_valid_r[ALIGN-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    grp_r[0] <= align_grp_r[ALIGN-1];
    for (int stage = 1; stage < STAGES; stage++) begin
      grp_r[stage] <= grp_r[stage-1];
    end
  end

  logic [SMAX_LANES-1:0][ROWSUM_TERM_W-1:0] term_r;
  logic [SMAX_LANES-1:0][VFOLD_TOP_W-1:0] vfold_top_4_r;
  expo_t [SMAX_LANES-1:0] vfold_exp_4_r;
  logic [SMAX_LANES-1:0] vfold_live_4_r;
  expo_t [SMAX_LANES-1:0] block_exp_4_r;

  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_lane
    // Stage 0: distance below the row maximum
    logic [DELTA_W-1:0] delta;
    logic [DELTA_W-1:0] delta_r;

    assign delta = (DELTA_W'(i_row_max) << SCORE_FRAC) - DELTA_W'(align_score_r[ALIGN-1][lane]);

    always_ff @(posedge i_clk) begin
      delta_r <= delta;
    end

    // Stage 1: table lookup
    logic [DROP_W-1:0] drop_1_r;
    logic [EXP_FRAC_W-1:0] fraction_r;
    logic [EXP_VAL_W-1:0] table_value_r;
    logic [EXP_DIFF_W-1:0] table_step_r;
    logic [EXP_INDEX_W-1:0] table_index;

    assign table_index = delta_r[SCORE_FRAC-1-:EXP_INDEX_W];

    always_ff @(posedge i_clk) begin
      drop_1_r <= delta_r[DELTA_W-1:SCORE_FRAC];
      fraction_r <= delta_r[EXP_FRAC_W-1:0];
      table_value_r <= EXP2_TABLE[{1'b0, table_index}];
      table_step_r <= EXP2_STEP[table_index];
    end

    // Stage 2: interpolation, and the lane's V scale taken off the port
    logic [EXP_DIFF_W+EXP_FRAC_W-1:0] step_prod;
    logic [EXP_VAL_W-1:0] exp_value_r;
    logic [DROP_W-1:0] drop_2_r;
    logic [BF16_W-2:0] vscale_bits;
    logic [7:0] vscale_exp;
    logic [VMANT_W-1:0] vmant_r;
    logic [7:0] vscale_exp_r;
    exp_off_t vexp_off_r;

    assign step_prod = (EXP_DIFF_W + EXP_FRAC_W)'(table_step_r) * (EXP_DIFF_W + EXP_FRAC_W)'(fraction_r);
    assign vscale_bits = i_vscale[grp_r[1].bank][BF16_W*(SMAX_LANES*grp_r[1].group+lane)+:BF16_W-1];
    assign vscale_exp = vscale_bits[14:7];

    always_ff @(posedge i_clk) begin
      exp_value_r <= table_value_r - EXP_VAL_W'((step_prod + (EXP_DIFF_W + EXP_FRAC_W)'(16)) >> EXP_FRAC_W);
      drop_2_r <= drop_1_r;
      vmant_r <= (vscale_exp == '0) ? '0 : {1'b1, vscale_bits[6:0]};
      vscale_exp_r <= vscale_exp;
      vexp_off_r <= i_vexp_off[grp_r[1].bank][SMAX_LANES*grp_r[1].group+lane];
    end

    // Stage 3: V fold and row-sum term
    logic [VFOLD_W-1:0] vfold_r;
    expo_t vfold_exp_r;
    logic masked_3;

    assign masked_3 = grp_r[2].masked[lane];

    always_ff @(posedge i_clk) begin
      vfold_r <= VFOLD_W'(exp_value_r) * VFOLD_W'(vmant_r);
      vfold_exp_r <= expo_t'(vscale_exp_r) + expo_t'(vexp_off_r) - expo_t'(VSCALE_BIAS) - expo_t'(drop_2_r);
      term_r[lane] <= (masked_3 || drop_2_r >= DROP_W'(ROWSUM_TERM_W)) ? '0 :
          ({exp_value_r, ROWSUM_SHIFT'(0)} >> drop_2_r);
    end

    // Stage 4: block exponent of each weight
    logic [5:0] vfold_top_bit;

    assign vfold_top_bit = leading_one(64'(vfold_r));

    always_ff @(posedge i_clk) begin
      vfold_top_4_r[lane]  <= vfold_r[VFOLD_W-1:VFOLD_TOP_LSB];
      vfold_exp_4_r[lane]  <= vfold_exp_r;
      vfold_live_4_r[lane] <= !grp_r[3].masked[lane] && vfold_r != '0;
      block_exp_4_r[lane]  <= vfold_exp_r + expo_t'(vfold_top_bit) - expo_t'(VFOLD_BIAS);
    end

  end

  // Stage 4 also pairs the row-sum terms
  logic [ROWSUM_TERM_W:0] term_pair_r[2];

  always_ff @(posedge i_clk) begin
    term_pair_r[0] <= (ROWSUM_TERM_W + 1)'(term_r[0]) + (ROWSUM_TERM_W + 1)'(term_r[1]);
    term_pair_r[1] <= (ROWSUM_TERM_W + 1)'(term_r[2]) + (ROWSUM_TERM_W + 1)'(term_r[3]);
  end

  // Stage 5: group row-sum, pairwise block maximum
  logic [ROWSUM_GROUP_W-1:0] term_group_r;
  expo_t block_pair_r[2];
  logic block_pair_live_r[2];
  logic [SMAX_LANES-1:0][VFOLD_TOP_W-1:0] vfold_top_5_r;
  expo_t [SMAX_LANES-1:0] vfold_exp_5_r;
  logic [SMAX_LANES-1:0] vfold_live_5_r;

  always_ff @(posedge i_clk) begin
    term_group_r <= ROWSUM_GROUP_W'(term_pair_r[0]) + ROWSUM_GROUP_W'(term_pair_r[1]);
    for (int pair = 0; pair < 2; pair++) begin
      if (vfold_live_4_r[2*pair] && (!vfold_live_4_r[2*pair+1] ||
                                     block_exp_4_r[2*pair] >= block_exp_4_r[2*pair+1])) begin
        block_pair_r[pair] <= block_exp_4_r[2*pair];
      end else begin
        block_pair_r[pair] <= block_exp_4_r[2*pair+1];
      end
      block_pair_live_r[pair] <= vfold_live_4_r[2*pair] || vfold_live_4_r[2*pair+1];
    end
    vfold_top_5_r  <= vfold_top_4_r;
    vfold_exp_5_r  <= vfold_exp_4_r;
    vfold_live_5_r <= vfold_live_4_r;
  end

  // Stage 6: group block maximum, row sum
  expo_t block_group_r;
  logic block_group_live_r;
  logic [ROWSUM_ROW_W-1:0] rowsum_r;
  logic [SMAX_LANES-1:0][VFOLD_TOP_W-1:0] vfold_top_6_r;
  expo_t [SMAX_LANES-1:0] vfold_exp_6_r;
  logic [SMAX_LANES-1:0] vfold_live_6_r;

  always_ff @(posedge i_clk) begin
    if (block_pair_live_r[0] && (!block_pair_live_r[1] || block_pair_r[0] >= block_pair_r[1])) begin
      block_group_r <= block_pair_r[0];
    end else begin
      block_group_r <= block_pair_r[1];
    end
    block_group_live_r <= block_pair_live_r[0] || block_pair_live_r[1];
    if (grp_r[5].group == '0) begin
      rowsum_r <= ROWSUM_ROW_W'(term_group_r);
    end else begin
      rowsum_r <= rowsum_r + ROWSUM_ROW_W'(term_group_r);
    end
    vfold_top_6_r  <= vfold_top_5_r;
    vfold_exp_6_r  <= vfold_exp_5_r;
    vfold_live_6_r <= vfold_live_5_r;
  end

  // Stage 7: row block maximum, held for the P lanes from the row's last group on
  expo_t block_row;
  logic block_row_live;
  expo_t block_row_r;
  logic block_row_live_r;
  expo_t block_hold_r;
  logic block_hold_live_r;
  logic [SMAX_LANES-1:0][VFOLD_TOP_W-1:0] vfold_top_7_r;
  expo_t [SMAX_LANES-1:0] vfold_exp_7_r;
  logic [SMAX_LANES-1:0] vfold_live_7_r;

  always_comb begin
    block_row = block_group_r;
    block_row_live = block_group_live_r;
    if (grp_r[6].group != '0) begin
      if (!block_group_live_r || (block_row_live_r && block_row_r >= block_group_r)) begin
        block_row = block_row_r;
      end
      block_row_live = block_row_live_r || block_group_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    block_row_r <= block_row;
    block_row_live_r <= block_row_live;
    if (valid_r[6] && grp_r[6].group == SMAX_GROUP_W'(SMAX_GROUPS - 1)) begin
      block_hold_r <= block_row;
      block_hold_live_r <= block_row_live;
    end
    vfold_top_7_r  <= vfold_top_6_r;
    vfold_exp_7_r  <= vfold_exp_6_r;
    vfold_live_7_r <= vfold_live_6_r;
  end

  // Outputs
  assign o_rowsum_valid = valid_r[6] && grp_r[6].group == SMAX_GROUP_W'(SMAX_GROUPS - 1);
  assign o_rowsum_row   = grp_r[6].row;
  assign o_rowsum       = rowsum_r;

  assign o_valid        = valid_r[7];
  assign o_grp          = grp_r[7];
  assign o_vfold_top    = vfold_top_7_r;
  assign o_vfold_exp    = vfold_exp_7_r;
  assign o_vfold_live   = vfold_live_7_r;
  assign o_block_max    = block_hold_r;
  assign o_block_live   = block_hold_live_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_check
    a_delta_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[0] && !grp_r[0].masked[lane] |-> g_lane[lane].delta_r < DELTA_W'(1 << 24))
    else $error("bmb_smax_exp: distance below the row maximum out of range on lane %0d", lane);

    a_vfold_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[3] && g_lane[lane].vfold_r != '0 |-> g_lane[lane].vfold_r >= VFOLD_W'(1 << 21))
    else $error("bmb_smax_exp: V fold below 2^21 on lane %0d", lane);
  end

  a_row_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[6] && grp_r[6].group != '0 |-> valid_r[7] && grp_r[7].group == grp_r[6].group - 1'b1)
  else $error("bmb_smax_exp: groups of a row not back to back");
`endif

endmodule
