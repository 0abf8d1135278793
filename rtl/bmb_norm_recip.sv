// Per-row factors of bmb_norm. The row sum L is normalized to X, 1/X comes from the
// seed table and two Newton steps (each multiply split over two stages), and the
// log-sum-exp is interpolated from the log2 table and rounded to FP32. One row can
// enter every cycle.
// Each Newton step is done as Y + ((Y x d) >>> 31) with d = 2^31 - X x Y, which is the
// same number as (Y x (2^32 - X x Y)) >> 31. Over every X of the seed table d fits in
// 26 signed bits after the seed and in 20 unsigned bits after the first step, and Y1
// fits in 16 bits, so the multipliers are that much narrower.
module bmb_norm_recip
  import bmb_pkg::*;
  import bmb_tables_pkg::*;
  import bmb_norm_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    input  row_t       i_row,
    input  row_state_t i_state,
    output logic       o_valid,
    output row_t       o_row,
    output norm_row_t  o_factors
);

  localparam int STAGES = 11;
  localparam int LOG_INDEX_W = 5;
  localparam int LOG_FRAC_W = 10;
  localparam int LOG_W = 17;
  localparam int LOG_STEP_W = 12;
  localparam int NEWTON_W = 33;
  localparam int HALF_W = 16;
  localparam int LSE_FIX_W = 32;
  localparam int LSE_MANT_W = 24;
  localparam int ROWSUM_BIAS = ROWSUM_FRAC;
  localparam int SCALE_BIAS = 16;
  localparam int FP32_BIAS = 127;
  localparam int LOG_TABLE_SIZE = 1 << LOG_INDEX_W;
  localparam int DELTA_0_W = 26;
  localparam int DELTA_1_W = 20;
  localparam int NEWTON_SHIFT = 31;

  typedef logic [LOG_STEP_W-1:0] log_step_table_t[LOG_TABLE_SIZE];

  // Constant function, only evaluated at elaboration
  /* verilator coverage_off */
  function automatic log_step_table_t log_steps();
    log_step_table_t table_out;
    for (int index = 0; index < LOG_TABLE_SIZE; index++) begin
      table_out[index] = LOG_STEP_W'(LOG2_TABLE[index+1] - LOG2_TABLE[index]);
    end
    return table_out;
  endfunction
  /* verilator coverage_on */

  localparam log_step_table_t LOG2_STEP = log_steps();

  // Row identity and flags ride along
  logic [STAGES-1:0] valid_r;
  row_t              row_r   [STAGES];
  logic              empty_r [STAGES];
  logic              zero_r  [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[0]   <= i_row;
    empty_r[0] <= i_state.empty;
    zero_r[0]  <= i_state.empty || !i_state.started;
    for (int stage = 1; stage < STAGES; stage++) begin
      row_r[stage]   <= row_r[stage-1];
      empty_r[stage] <= empty_r[stage-1];
      zero_r[stage]  <= zero_r[stage-1];
    end
  end

  // Stage 1: leading one of L
  logic [ROWSUM_W-1:0] sum_1_r;
  logic [5:0] lead_1_r;
  expo_t row_max_1_r;
  expo_t acc_exp_1_r;

  always_ff @(posedge i_clk) begin
    sum_1_r     <= i_state.row_sum;
    lead_1_r    <= leading_one(64'(i_state.row_sum));
    row_max_1_r <= i_state.row_max;
    acc_exp_1_r <= i_state.acc_exp;
  end

  // Stage 2: X, the output exponent and the integer part of the LSE
  logic [LEAD_W-1:0] sum_aligned;
  logic [LEAD_W-1:0] lead_2_r;
  norm_expo_t scale_exp_r[2:STAGES];
  norm_expo_t lse_int_2_r;

  assign sum_aligned = LEAD_W'((sum_1_r << (6'(ROWSUM_W - 1) - lead_1_r)) >> (ROWSUM_W - LEAD_W));

  always_ff @(posedge i_clk) begin
    lead_2_r <= sum_aligned;
    scale_exp_r[2] <= norm_expo_t'(acc_exp_1_r) - norm_expo_t'(row_max_1_r) +
        norm_expo_t'(SCALE_BIAS) - norm_expo_t'(lead_1_r);
    lse_int_2_r <= norm_expo_t'(row_max_1_r) - norm_expo_t'(ROWSUM_BIAS) + norm_expo_t'(lead_1_r);
  end

  // Stage 3: table lookups
  logic [LOG_INDEX_W-1:0] table_index;
  logic [LEAD_W-1:0] lead_r[3:7];
  logic [HALF_W-1:0] seed_r;
  logic [LOG_W-1:0] log_base_r;
  logic [LOG_STEP_W-1:0] log_step_r;
  logic [LOG_FRAC_W-1:0] log_frac_r;
  norm_expo_t lse_int_3_r;

  assign table_index = lead_2_r[LEAD_W-2-:LOG_INDEX_W];

  always_ff @(posedge i_clk) begin
    lead_r[3]   <= lead_2_r;
    seed_r      <= RECIP_SEED[table_index];
    log_base_r  <= LOG2_TABLE[{1'b0, table_index}];
    log_step_r  <= LOG2_STEP[table_index];
    log_frac_r  <= lead_2_r[LOG_FRAC_W-1:0];
    lse_int_3_r <= lse_int_2_r;
  end

  // Stage 4: t0 = X * Y0, log2 interpolation
  logic [NEWTON_W-1:0] prod_x0_r;
  logic [HALF_W-1:0] seed_4_r;
  logic [LOG_W-1:0] log_r;
  norm_expo_t lse_int_4_r;
  logic [LOG_STEP_W+LOG_FRAC_W-1:0] log_prod;

  assign log_prod = (LOG_STEP_W + LOG_FRAC_W)'(log_step_r) * (LOG_STEP_W + LOG_FRAC_W)'(log_frac_r);

  always_ff @(posedge i_clk) begin
    prod_x0_r   <= NEWTON_W'(lead_r[3]) * NEWTON_W'(seed_r);
    seed_4_r    <= seed_r;
    log_r       <= log_base_r + LOG_W'((32'(log_prod) + 32'd512) >> LOG_FRAC_W);
    lse_int_4_r <= lse_int_3_r;
  end

  // Stage 5: d0 = 2^31 - t0, fixed-point LSE
  logic [NEWTON_W-1:0] err_0;
  logic signed [DELTA_0_W-1:0] delta_0_r;
  logic [HALF_W-1:0] seed_5_r;
  logic signed [LSE_FIX_W:0] lse_fix_r;

  assign err_0 = {1'b1, 32'd0} - prod_x0_r;

  always_ff @(posedge i_clk) begin
    delta_0_r <= DELTA_0_W'(err_0);
    seed_5_r  <= seed_4_r;
    lse_fix_r <= ((LSE_FIX_W + 1)'(lse_int_4_r) <<< 16) + (LSE_FIX_W + 1)'(log_r);
  end

  // Stage 6: Y0 * d0 in two halves, |F|
  localparam int DELTA_0_HIGH_W = DELTA_0_W - HALF_W;
  localparam int NEWTON_0_HIGH_W = HALF_W + DELTA_0_HIGH_W + 1;

  logic [HALF_W+HALF_W-1:0] newton_0_low_r;
  logic signed [NEWTON_0_HIGH_W-1:0] newton_0_high_r;
  logic [HALF_W-1:0] seed_6_r;
  logic lse_negative_r[6:10];
  logic [LSE_FIX_W-1:0] lse_mag_6_r;

  always_ff @(posedge i_clk) begin
    newton_0_low_r    <= (2 * HALF_W)'(seed_5_r) * (2 * HALF_W)'(delta_0_r[HALF_W-1:0]);
    newton_0_high_r   <= $signed({1'b0, seed_5_r}) * $signed(delta_0_r[DELTA_0_W-1:HALF_W]);
    seed_6_r          <= seed_5_r;
    lse_negative_r[6] <= lse_fix_r[LSE_FIX_W];
    lse_mag_6_r       <= lse_fix_r[LSE_FIX_W] ? LSE_FIX_W'(-lse_fix_r) : LSE_FIX_W'(lse_fix_r);
  end

  // Stage 7: Y1 = Y0 + (Y0 * d0 >>> 31), leading one of |F|
  localparam int NEWTON_0_W = NEWTON_SHIFT + HALF_W + 2;

  logic signed [NEWTON_0_W-1:0] newton_0_sum;
  logic [HALF_W-1:0] recip_1_r;
  logic [LSE_FIX_W-1:0] lse_mag_7_r;
  logic [5:0] lse_lead_7_r;

  assign newton_0_sum = ($signed(NEWTON_0_W'(seed_6_r)) <<< NEWTON_SHIFT) +
      (NEWTON_0_W'(newton_0_high_r) <<< HALF_W) + $signed(NEWTON_0_W'(newton_0_low_r));

  always_ff @(posedge i_clk) begin
    recip_1_r         <= HALF_W'(newton_0_sum >>> NEWTON_SHIFT);
    lse_negative_r[7] <= lse_negative_r[6];
    lse_mag_7_r       <= lse_mag_6_r;
    lse_lead_7_r      <= leading_one(64'(lse_mag_6_r));
  end

  // Stage 8: t1 = X * Y1, normalize |F|
  logic [NEWTON_W-1:0] prod_x1_r;
  logic [HALF_W-1:0] recip_1_8_r;
  logic [LSE_FIX_W-1:0] lse_aligned_r;
  logic [5:0] lse_lead_8_r;
  logic lse_zero_8_r;

  always_ff @(posedge i_clk) begin
    prod_x1_r         <= NEWTON_W'(lead_r[7]) * NEWTON_W'(recip_1_r);
    recip_1_8_r       <= recip_1_r;
    lse_aligned_r     <= lse_mag_7_r << (6'(LSE_FIX_W - 1) - lse_lead_7_r);
    lse_lead_8_r      <= lse_lead_7_r;
    lse_zero_8_r      <= lse_mag_7_r == '0;
    lse_negative_r[8] <= lse_negative_r[7];
  end

  // Stage 9: d1 = 2^31 - t1, round |F| to 24 bits
  logic [NEWTON_W-1:0] err_1;
  logic [DELTA_1_W-1:0] delta_1_r;
  logic [HALF_W-1:0] recip_1_9_r;
  logic [LSE_MANT_W:0] lse_mant_r;
  logic [7:0] lse_exp_r;
  logic lse_zero_9_r;
  logic lse_round;

  assign lse_round = lse_aligned_r[LSE_FIX_W-LSE_MANT_W-1] &&
      (lse_aligned_r[LSE_FIX_W-LSE_MANT_W-2:0] != '0 || lse_aligned_r[LSE_FIX_W-LSE_MANT_W]);

  assign err_1 = {1'b1, 32'd0} - prod_x1_r;

  always_ff @(posedge i_clk) begin
    delta_1_r         <= DELTA_1_W'(err_1);
    recip_1_9_r       <= recip_1_8_r;
    lse_mant_r        <= (LSE_MANT_W + 1)'(lse_aligned_r[LSE_FIX_W-1-:LSE_MANT_W]) + lse_round;
    lse_exp_r         <= 8'(lse_lead_8_r) - 8'(16) + 8'(FP32_BIAS);
    lse_zero_9_r      <= lse_zero_8_r;
    lse_negative_r[9] <= lse_negative_r[8];
  end

  // Stage 10: Y1 * d1 in two halves, FP32 packing
  localparam int DELTA_1_HIGH_W = DELTA_1_W - HALF_W;

  logic [HALF_W+HALF_W-1:0] newton_1_low_r;
  logic [HALF_W+DELTA_1_HIGH_W-1:0] newton_1_high_r;
  logic [HALF_W-1:0] recip_1_10_r;
  logic [FP32_W-1:0] lse_r;

  always_ff @(posedge i_clk) begin
    newton_1_low_r  <= (2 * HALF_W)'(recip_1_9_r) * (2 * HALF_W)'(delta_1_r[HALF_W-1:0]);
    newton_1_high_r <= (HALF_W + DELTA_1_HIGH_W)'(recip_1_9_r) *
        (HALF_W + DELTA_1_HIGH_W)'(delta_1_r[DELTA_1_W-1:HALF_W]);
    recip_1_10_r    <= recip_1_9_r;
    if (empty_r[8]) begin
      lse_r <= LSE_EMPTY;
    end else if (lse_zero_9_r) begin
      lse_r <= '0;
    end else if (lse_mant_r[LSE_MANT_W]) begin
      lse_r <= {lse_negative_r[9], lse_exp_r + 8'd1, 23'd0};
    end else begin
      lse_r <= {lse_negative_r[9], lse_exp_r, lse_mant_r[LSE_MANT_W-2:0]};
    end
  end

  // Stage 11: Y2 = Y1 + (Y1 * d1 >> 31)
  localparam int NEWTON_1_W = NEWTON_SHIFT + HALF_W + 1;

  logic [NEWTON_1_W-1:0] newton_1_sum;
  logic [RECIP_W-1:0] recip_2_r;
  logic [FP32_W-1:0] lse_11_r;

  assign newton_1_sum = (NEWTON_1_W'(recip_1_10_r) << NEWTON_SHIFT) +
      (NEWTON_1_W'(newton_1_high_r) << HALF_W) + NEWTON_1_W'(newton_1_low_r);

  always_ff @(posedge i_clk) begin
    recip_2_r <= RECIP_W'(newton_1_sum >> NEWTON_SHIFT);
    lse_11_r  <= lse_r;
  end

  // X and the output exponent ride along
  always_ff @(posedge i_clk) begin
    for (int stage = 4; stage <= 7; stage++) begin
      lead_r[stage] <= lead_r[stage-1];
    end
    for (int stage = 3; stage <= STAGES; stage++) begin
      scale_exp_r[stage] <= scale_exp_r[stage-1];
    end
  end

  assign o_valid             = valid_r[STAGES-1];
  assign o_row               = row_r[STAGES-1];
  assign o_factors.zero      = zero_r[STAGES-1];
  assign o_factors.recip     = recip_2_r;
  assign o_factors.scale_exp = scale_exp_r[STAGES];
  assign o_factors.lse       = lse_11_r;

  // Assertions
`ifndef SYNTHESIS
  a_sum_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_state.empty |-> i_state.row_sum != '0)
  else $error("bmb_norm_recip: row %0d has a zero sum but is not empty", i_row);

  // The widths of d0, d1 and Y1 hold for every X, so these only guard the tables
  logic [NEWTON_W-1:0] delta_0_full;

  assign delta_0_full = err_0 - NEWTON_W'(1 << NEWTON_SHIFT);

  a_delta_0_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] && !empty_r[3] |-> delta_0_full == NEWTON_W'($signed(delta_0_full[DELTA_0_W-1:0])))
  else $error("bmb_norm_recip: first Newton correction beyond %0d bits", DELTA_0_W);

  a_delta_1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[7] && !empty_r[7] |-> err_1 - NEWTON_W'(1 << NEWTON_SHIFT) < NEWTON_W'(1 << DELTA_1_W))
  else $error("bmb_norm_recip: second Newton correction beyond %0d bits", DELTA_1_W);
`endif

endmodule
