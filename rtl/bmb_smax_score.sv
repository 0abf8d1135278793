// Score scaling lanes of bmb_smax. Each lane turns one combined dot product into
// the fixed-point log2 score S = sign(dot) * sat(|dot| * QM * KM * 2^sh). The
// scales and the K token exponent adds come one cycle ahead of their group, with the
// score read, and are registered at the port. The wide product is formed in two
// stages, and the shift-and-round follows in three more. Groups of a scoring page leave
// on their own valid, for the candidate stage, and never reach the softmax lanes.
module bmb_smax_score
  import bmb_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  smax_grp_t                         i_grp,
    input  logic      [      SCORE_ROW_W-1:0] i_score_row,
    // Scales of the group that enters on the next cycle
    input  logic      [          QMANT_W-1:0] i_qmant,
    input  expo_t                             i_qexp,
    // Scale sign bits are always zero and not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [SMAX_LANES*BF16_W-1:0] i_kscale,
    /* verilator lint_on UNUSEDSIGNAL */
    input  exp_off_t  [       SMAX_LANES-1:0] i_kexp_off,
    output logic                              o_valid,
    output logic                              o_key_valid,
    output smax_grp_t                         o_grp,
    output score_t    [       SMAX_LANES-1:0] o_score
);

  localparam int STAGES = 6;
  localparam int SHIFT_BIAS = 128;
  localparam int SHIFT_SPAN = SCORE_PROD_W + SCORE_MAG_W;
  localparam int ROUND_W = SCORE_W;
  localparam int AMOUNT_W = 7;
  localparam wide_expo_t TOP_SHIFT = wide_expo_t'(SCORE_MAG_W - 1);
  localparam wide_expo_t LOW_SHIFT = wide_expo_t'(SCORE_MAG_W - SHIFT_SPAN);

  // Control pipe
  logic      [STAGES-1:0] valid_r;
  smax_grp_t              grp_r   [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    grp_r[0] <= i_grp;
    for (int stage = 1; stage < STAGES; stage++) begin
      grp_r[stage] <= grp_r[stage-1];
    end
  end

  assign o_valid     = valid_r[STAGES-1] && !grp_r[STAGES-1].score;
  assign o_key_valid = valid_r[STAGES-1] && grp_r[STAGES-1].score;
  assign o_grp       = grp_r[STAGES-1];

  // Q scale of the next group
  logic  [QMANT_W-1:0] qmant_r;
  expo_t               qexp_r;

  always_ff @(posedge i_clk) begin
    qmant_r <= i_qmant;
    qexp_r  <= i_qexp;
  end

  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_lane
    logic signed [SCORE_DOT_W-1:0] dot;
    logic [SCORE_DOT_W-1:0] dot_magnitude;
    logic [BF16_W-2:0] kscale_bits;
    logic [7:0] kscale_exp;
    logic [KMANT_W-1:0] kmant_r;
    logic signed [KEXP_W-1:0] kexp_r;
    wide_expo_t shift;

    // K scale of the next group, with the token exponent add
    assign kscale_bits = i_kscale[lane*BF16_W+:BF16_W-1];
    assign kscale_exp  = kscale_bits[14:7];

    always_ff @(posedge i_clk) begin
      kmant_r <= (kscale_exp == '0) ? '0 : {1'b1, kscale_bits[6:0]};
      kexp_r  <= KEXP_W'({1'b0, kscale_exp}) + KEXP_W'(i_kexp_off[lane]);
    end

    // Stage 1: magnitude, QM x KM and the shift window. The window {prod, 23 zeros}
    // is shifted right by amount = 22 - sh, and sh above 22 always saturates.
    logic [ABS_DOT_W-1:0] abs_dot_r;
    logic [SCALE_PROD_W-1:0] scale_prod_r;
    logic saturate_any_r[1:3];
    logic underflow_r[1:3];
    logic [AMOUNT_W-1:0] amount_r[1:3];
    logic negative_r[1:STAGES-1];

    assign dot = i_score_row[SCORE_DOT_W*(SMAX_LANES*i_grp.group+lane)+:SCORE_DOT_W];
    assign dot_magnitude = dot[SCORE_DOT_W-1] ? SCORE_DOT_W'(-dot) : SCORE_DOT_W'(dot);
    assign shift = WIDE_EXPO_W'(qexp_r) + WIDE_EXPO_W'(kexp_r) - WIDE_EXPO_W'(SHIFT_BIAS);

    always_ff @(posedge i_clk) begin
      abs_dot_r <= dot_magnitude[ABS_DOT_W-1:0];
      scale_prod_r <= SCALE_PROD_W'(qmant_r) * SCALE_PROD_W'(kmant_r);
      saturate_any_r[1] <= shift > TOP_SHIFT;
      underflow_r[1] <= shift < LOW_SHIFT;
      amount_r[1] <= AMOUNT_W'(TOP_SHIFT - shift);
      negative_r[1] <= dot[SCORE_DOT_W-1];
    end

    // Stage 2: |dot| x QM x KM in two parts. The low part is the multiply that INT8 dots
    // always had, and the two top bits of an FP8 dot are added a stage later, so the
    // multiply path does not grow with the dot.
    logic [SCORE_PROD_W-3:0] prod_low_r;
    logic [SCALE_PROD_W+1:0] prod_high_r;

    always_ff @(posedge i_clk) begin
      prod_low_r <= (SCORE_PROD_W - 2)'(abs_dot_r[PROD_SPLIT-1:0]) * (SCORE_PROD_W - 2)'(scale_prod_r);
      prod_high_r <= (SCALE_PROD_W + 2)'(abs_dot_r[ABS_DOT_W-1:PROD_SPLIT]) * (SCALE_PROD_W + 2)'(scale_prod_r);
      saturate_any_r[2] <= saturate_any_r[1];
      underflow_r[2] <= underflow_r[1];
      amount_r[2] <= amount_r[1];
      negative_r[2] <= negative_r[1];
    end

    // Stage 3: product sum
    logic [SCORE_PROD_W-1:0] prod_r;

    always_ff @(posedge i_clk) begin
      prod_r <= SCORE_PROD_W'(prod_low_r) + {prod_high_r, PROD_SPLIT'(0)};
      saturate_any_r[3] <= saturate_any_r[2];
      underflow_r[3] <= underflow_r[2];
      amount_r[3] <= amount_r[2];
      negative_r[3] <= negative_r[2];
    end

    // Stage 4: the leading one decides saturation, the window keeps one extra bit
    logic [ROUND_W-1:0] window;
    logic [5:0] prod_top;
    logic [ROUND_W-1:0] shifted_r;
    logic saturate_r;

    assign window   = ROUND_W'({prod_r, SCORE_MAG_W'(0)} >> amount_r[3]);
    assign prod_top = leading_one(64'(prod_r));

    always_ff @(posedge i_clk) begin
      shifted_r <= underflow_r[3] ? '0 : window;
      saturate_r <= (prod_r != '0) &&
          (saturate_any_r[3] || (!underflow_r[3] && AMOUNT_W'(prod_top) > amount_r[3]));
      negative_r[4] <= negative_r[3];
    end

    // Stage 5: round half up and clamp
    logic [ROUND_W:0] rounded;
    logic [SCORE_MAG_W-1:0] magnitude_r;

    assign rounded = {1'b0, shifted_r} + 1'b1;

    always_ff @(posedge i_clk) begin
      magnitude_r   <= (saturate_r || rounded[ROUND_W]) ? '1 : rounded[ROUND_W-1:1];
      negative_r[5] <= negative_r[4];
    end

    // Stage 6: sign
    score_t score_r;

    always_ff @(posedge i_clk) begin
      score_r <= negative_r[5] ? -score_t'({1'b0, magnitude_r}) : score_t'({1'b0, magnitude_r});
    end

    assign o_score[lane] = score_r;

  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < SMAX_LANES; lane++) begin : g_check
    a_dot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> !g_lane[lane].dot_magnitude[SCORE_DOT_W-1])
    else $error("bmb_smax_score: |dot| of lane %0d reaches 2^27", lane);
  end
`endif

endmodule
