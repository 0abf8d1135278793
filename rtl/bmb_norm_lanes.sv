// Output lanes of bmb_norm. Each lane scales one 32-bit accumulator by the row's
// reciprocal, out = A * Y * 2^scale_exp, and rounds it to BF16 (nearest even, flush
// to zero, overflow to infinity). The whole pipe holds while i_advance is low.
// |A| is normalized before the multiply, so the product only needs a one-bit shift.
// Both the inputs and the BF16 results are registered, six stages in all.
module bmb_norm_lanes
  import bmb_pkg::*;
  import bmb_norm_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_advance,
    input  logic                                    i_valid,
    input  logic       [NORM_LANES-1:0][ ACC_W-1:0] i_acc,
    input  logic                                    i_zero,
    input  logic       [   RECIP_W-1:0]             i_recip,
    input  norm_expo_t                              i_scale_exp,
    output logic                                    o_valid,
    output logic       [NORM_LANES-1:0][BF16_W-1:0] o_bf16
);

  localparam int STAGES = 6;
  localparam int HALF_W = 16;
  localparam int PART_W = HALF_W + RECIP_W;
  localparam int MANT_W = 8;
  localparam int BF16_BIAS = 127;
  localparam int EXP_ALL_ONES = 255;
  localparam int MAG_LEAD_W = 5;
  localparam int RECIP_BIAS = 15;
  localparam int EXP_LANE_W = MAG_LEAD_W + 1;

  logic       [ STAGES-1:0] valid_r;
  logic                     zero_r    [STAGES-1];
  norm_expo_t               exp_base_r[STAGES-1];
  logic       [RECIP_W-1:0] recip_r   [       3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Stage 0 takes the inputs as they are, so the ports end at a register
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      zero_r[0]     <= i_zero;
      exp_base_r[0] <= i_scale_exp + norm_expo_t'(RECIP_BIAS + BF16_BIAS);
      recip_r[0]    <= i_recip;
      recip_r[1]    <= recip_r[0];
      recip_r[2]    <= recip_r[1];
      for (int stage = 1; stage < STAGES - 1; stage++) begin
        zero_r[stage]     <= zero_r[stage-1];
        exp_base_r[stage] <= exp_base_r[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_lane
    logic [ ACC_W-1:0] acc_r;
    logic [STAGES-2:1] negative_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        acc_r <= i_acc[lane];
        negative_r[1] <= acc_r[ACC_W-1];
        for (int stage = 2; stage < STAGES - 1; stage++) begin
          negative_r[stage] <= negative_r[stage-1];
        end
      end
    end

    // Stage 1: magnitude
    logic [ACC_MAG_W-1:0] magnitude_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        magnitude_r <= acc_r[ACC_W-1] ? ACC_MAG_W'(-acc_r) : acc_r;
      end
    end

    // Stage 2: leading one at bit 31
    logic [MAG_LEAD_W-1:0] lead;
    logic [ACC_MAG_W-1:0] normalized_r;
    logic [MAG_LEAD_W-1:0] lead_r[2:4];
    logic nonzero_r[2:4];

    assign lead = MAG_LEAD_W'(leading_one(64'(magnitude_r)));

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        normalized_r <= magnitude_r << (MAG_LEAD_W'(ACC_MAG_W - 1) - lead);
        lead_r[2]    <= lead;
        nonzero_r[2] <= magnitude_r != '0;
        for (int stage = 3; stage <= 4; stage++) begin
          lead_r[stage]    <= lead_r[stage-1];
          nonzero_r[stage] <= nonzero_r[stage-1];
        end
      end
    end

    // Stage 3: two half products with Y
    logic [PART_W-1:0] part_low_r;
    logic [PART_W-1:0] part_high_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        part_low_r  <= PART_W'(normalized_r[HALF_W-1:0]) * PART_W'(recip_r[2]);
        part_high_r <= PART_W'(normalized_r[ACC_MAG_W-1:HALF_W]) * PART_W'(recip_r[2]);
      end
    end

    // Stage 4: normalized |A| * Y, in [2^46, 2^48) because Y is in [2^15, 2^16]
    logic [NORM_PROD_W-1:0] product_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        product_r <= (NORM_PROD_W'(part_high_r) << HALF_W) + NORM_PROD_W'(part_low_r);
      end
    end

    // Stage 5: keep 8 bits, round to nearest even on the round and sticky bits, add
    // the row's exponent to the lane's own (lead + top + the rounding carry), then
    // flush or overflow
    logic top;
    logic [NORM_PROD_W-1:0] aligned;
    logic [MANT_W-1:0] mant;
    logic round;
    logic sticky;
    logic [MANT_W:0] rounded;
    logic [MANT_W-2:0] mant_out;
    logic [EXP_LANE_W-1:0] exp_lane;
    norm_expo_t exp_out;
    logic [BF16_W-1:0] bf16;
    logic [BF16_W-1:0] bf16_r;

    assign top = product_r[NORM_PROD_W-1];
    assign aligned = top ? product_r : product_r << 1;
    assign mant = aligned[NORM_PROD_W-1-:MANT_W];
    assign round = aligned[NORM_PROD_W-1-MANT_W];
    assign sticky = aligned[NORM_PROD_W-2-MANT_W:0] != '0;
    assign rounded = {1'b0, mant} + (round && (sticky || mant[0]));
    assign mant_out = rounded[MANT_W] ? rounded[MANT_W-1:1] : rounded[MANT_W-2:0];
    assign exp_lane = EXP_LANE_W'(lead_r[4]) + EXP_LANE_W'(top) + EXP_LANE_W'(rounded[MANT_W]);
    assign exp_out = exp_base_r[4] + norm_expo_t'(exp_lane);

    always_comb begin
      if (zero_r[4] || !nonzero_r[4] || exp_out <= 0) begin
        bf16 = '0;
      end else if (exp_out >= norm_expo_t'(EXP_ALL_ONES)) begin
        bf16 = {negative_r[4], 8'hff, 7'd0};
      end else begin
        bf16 = {negative_r[4], exp_out[7:0], mant_out};
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        bf16_r <= bf16;
      end
    end

    assign o_bf16[lane] = bf16_r;
  end

  assign o_valid = valid_r[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  a_recip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && i_valid && !i_zero |-> i_recip >= RECIP_W'(1 << 15) && i_recip <= RECIP_W'(1 << 16))
  else $error("bmb_norm_lanes: reciprocal %0d outside [2^15, 2^16]", i_recip);

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(valid_r))
  else $error("bmb_norm_lanes: pipe moved while held");

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance && o_valid |=> $stable(
      o_bf16
  ))
  else $error("bmb_norm_lanes: output changed while held");
`endif

endmodule
