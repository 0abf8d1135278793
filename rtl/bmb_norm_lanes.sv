// Output lanes of bmb_norm. Each lane scales one 32-bit accumulator by the row's
// reciprocal, out = A * Y * 2^scale_exp, and rounds it to BF16 (nearest even, flush
// to zero, overflow to infinity). The whole pipe holds while i_advance is low.
// |A| is normalized before the multiply, so the product only needs a one-bit shift.
module bmb_norm_lanes
  import bmb_pkg::*;
  import bmb_norm_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_advance,
    input  logic                                  i_valid,
    input  logic       [NORM_LANES-1:0][ACC_W-1:0] i_acc,
    input  logic                                  i_zero,
    input  logic       [RECIP_W-1:0]               i_recip,
    input  norm_expo_t                            i_scale_exp,
    output logic                                  o_valid,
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

  logic [STAGES-1:0] valid_r;
  logic              zero_r      [STAGES];
  norm_expo_t        exp_base_r  [STAGES];
  logic [RECIP_W-1:0] recip_r     [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_advance) begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      zero_r[0]      <= i_zero;
      exp_base_r[0]  <= i_scale_exp + norm_expo_t'(RECIP_BIAS + BF16_BIAS);
      recip_r[0]     <= i_recip;
      recip_r[1]     <= recip_r[0];
      for (int stage = 1; stage < STAGES; stage++) begin
        zero_r[stage]      <= zero_r[stage-1];
        exp_base_r[stage]  <= exp_base_r[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_lane
    logic negative_r[STAGES];

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        negative_r[0] <= i_acc[lane][ACC_W-1];
        for (int stage = 1; stage < STAGES; stage++) begin
          negative_r[stage] <= negative_r[stage-1];
        end
      end
    end

    // Stage 0: magnitude
    logic [ACC_MAG_W-1:0] magnitude_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        magnitude_r <= i_acc[lane][ACC_W-1] ? ACC_MAG_W'(-i_acc[lane]) : i_acc[lane];
      end
    end

    // Stage 1: leading one at bit 31
    logic [MAG_LEAD_W-1:0] lead;
    logic [ACC_MAG_W-1:0] normalized_r;
    logic [MAG_LEAD_W-1:0] lead_r[1:3];
    logic nonzero_r[1:3];

    assign lead = MAG_LEAD_W'(leading_one(64'(magnitude_r)));

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        normalized_r <= magnitude_r << (MAG_LEAD_W'(ACC_MAG_W - 1) - lead);
        lead_r[1]    <= lead;
        nonzero_r[1] <= magnitude_r != '0;
        for (int stage = 2; stage <= 3; stage++) begin
          lead_r[stage]    <= lead_r[stage-1];
          nonzero_r[stage] <= nonzero_r[stage-1];
        end
      end
    end

    // Stage 2: two half products with Y
    logic [PART_W-1:0] part_low_r;
    logic [PART_W-1:0] part_high_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        part_low_r  <= PART_W'(normalized_r[HALF_W-1:0]) * PART_W'(recip_r[1]);
        part_high_r <= PART_W'(normalized_r[ACC_MAG_W-1:HALF_W]) * PART_W'(recip_r[1]);
      end
    end

    // Stage 3: normalized |A| * Y, in [2^46, 2^48) because Y is in [2^15, 2^16]
    logic [NORM_PROD_W-1:0] product_r;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        product_r <= (NORM_PROD_W'(part_high_r) << HALF_W) + NORM_PROD_W'(part_low_r);
      end
    end

    // Stage 4: keep 8 bits, the round bit and a sticky bit. Only the lane's own part of
    // the exponent, lead + top, rides along; the row's part is added at the end.
    logic top;
    logic [NORM_PROD_W-1:0] aligned;
    logic [MANT_W-1:0] mant_r;
    logic round_r;
    logic sticky_r;
    logic nonzero_4_r;
    logic [EXP_LANE_W-1:0] exp_4_r;

    assign top = product_r[NORM_PROD_W-1];
    assign aligned = top ? product_r : product_r << 1;

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        mant_r      <= aligned[NORM_PROD_W-1-:MANT_W];
        round_r     <= aligned[NORM_PROD_W-1-MANT_W];
        sticky_r    <= aligned[NORM_PROD_W-2-MANT_W:0] != '0;
        nonzero_4_r <= nonzero_r[3];
        exp_4_r     <= EXP_LANE_W'(lead_r[3]) + EXP_LANE_W'(top);
      end
    end

    // Stage 5: round to nearest even
    logic [MANT_W:0] rounded;
    logic [MANT_W-2:0] mant_5_r;
    logic [EXP_LANE_W-1:0] exp_5_r;
    logic nonzero_5_r;

    assign rounded = {1'b0, mant_r} + (round_r && (sticky_r || mant_r[0]));

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        if (rounded[MANT_W]) begin
          mant_5_r <= rounded[MANT_W-1:1];
          exp_5_r  <= exp_4_r + 1'b1;
        end else begin
          mant_5_r <= rounded[MANT_W-2:0];
          exp_5_r  <= exp_4_r;
        end
        nonzero_5_r <= nonzero_4_r;
      end
    end

    // Pack, flush or overflow. norm's beat register holds the result, so this last
    // step has no register of its own.
    norm_expo_t exp_6;

    assign exp_6 = exp_base_r[5] + norm_expo_t'(exp_5_r);

    always_comb begin
      if (zero_r[5] || !nonzero_5_r || exp_6 <= 0) begin
        o_bf16[lane] = '0;
      end else if (exp_6 >= norm_expo_t'(EXP_ALL_ONES)) begin
        o_bf16[lane] = {negative_r[5], 8'hff, 7'd0};
      end else begin
        o_bf16[lane] = {negative_r[5], exp_6[7:0], mant_5_r};
      end
    end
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
`endif

endmodule
