// The 16 x 32 multiply array with its operand registers and reduction trees. Each lane
// holds 32 stationary 10-bit operands (decoded K or V) in a shadow register, loaded one
// beat per cycle and copied to the active register on i_swap. The broadcast row is
// picked from the Q row, its sign-extended residual row or the P row twice over, and
// reaches every lane, where the lane sums its 32 products (QK) or two halves of 16
// products (PV). The sums leave four register stages after the broadcast enters. A
// layout of the array alone builds its first NUM_LANES lanes only.
module bmb_mac_array
  import bmb_pkg::*;
#(
    parameter  int NUM_LANES = LANES,
    localparam int HALF_W    = 20,
    localparam int FULL_W    = HALF_W + 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_load_valid,
    input  logic                                 i_load_transpose,
    input  logic [$clog2(LANES)-1:0]             i_load_index,
    input  logic [  STAT_BEAT_W-1:0]             i_load_data,
    input  logic                                 i_swap,
    input  logic                                 i_qk,
    input  logic                                 i_residual,
    input  logic [  LANE_MACS*8-1:0]             i_q_data,
    input  logic [  QRES_BEAT_W-1:0]             i_residual_data,
    input  logic [      P_ROW_W-1:0]             i_p_data,
    output logic [    NUM_LANES-1:0][FULL_W-1:0] o_sum_lo,
    output logic [    NUM_LANES-1:0][HALF_W-1:0] o_sum_hi
);

  localparam int HALF_MACS = LANE_MACS / 2;
  localparam int PROD_W = 17;
  localparam int SUM1_W = PROD_W + 1;
  localparam int SUM2_W = PROD_W + 2;
  localparam int SUM3_W = PROD_W + 3;
  localparam int SUM4_W = PROD_W + 4;

  // Broadcast register
  logic [LANE_MACS-1:0][7:0] residual_bytes;
  logic [LANE_MACS-1:0][7:0] bcast_data;
  logic [LANE_MACS-1:0][7:0] bcast_r;
  logic                      bcast_signed_r;
  logic                      split_s1_r;
  logic                      split_s2_r;
  logic                      split_s3_r;

  // Broadcast row select. PV sends the page's 16 P values twice over, QK the Q row
  // or its residuals sign-extended to bytes.
  for (genvar mac = 0; mac < LANE_MACS; mac++) begin : g_residual
    assign residual_bytes[mac] = 8'($signed(i_residual_data[QRES_W*mac+:QRES_W]));
  end

  always_comb begin
    if (!i_qk) begin
      bcast_data = {2{i_p_data}};
    end else if (i_residual) begin
      bcast_data = residual_bytes;
    end else begin
      bcast_data = i_q_data;
    end
  end

  always_ff @(posedge i_clk) begin
    bcast_r <= bcast_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_signed_r <= 1'b0;
      split_s1_r     <= 1'b0;
      split_s2_r     <= 1'b0;
      split_s3_r     <= 1'b0;
    end else begin
      bcast_signed_r <= i_qk;
      split_s1_r     <= !i_qk;
      split_s2_r     <= split_s1_r;
      split_s3_r     <= split_s2_r;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic        [LANE_MACS-1:0][STAT_W-1:0] shadow_r;
    logic        [LANE_MACS-1:0][STAT_W-1:0] active_r;
    logic signed [   PROD_W-1:0]             product  [  LANE_MACS];
    logic signed [   SUM1_W-1:0]             sum1     [  HALF_MACS];
    logic signed [   SUM1_W-1:0]             sum1_r   [  HALF_MACS];
    logic signed [   SUM2_W-1:0]             sum2     [LANE_MACS/4];
    logic signed [   SUM3_W-1:0]             sum3     [LANE_MACS/8];
    logic signed [   SUM3_W-1:0]             sum3_r   [LANE_MACS/8];
    logic signed [   SUM4_W-1:0]             half_lo;
    logic signed [   SUM4_W-1:0]             half_hi;
    logic signed [   FULL_W-1:0]             full;
    logic        [   FULL_W-1:0]             sum_lo_r;
    logic        [   HALF_W-1:0]             sum_hi_r;

    // Shadow load. A transposed beat holds token i_load_index of a V block, and
    // its fields 2 lane and 2 lane + 1 go to products i_load_index and
    // i_load_index + 16 of this lane.
    for (genvar mac = 0; mac < LANE_MACS; mac++) begin : g_shadow
      localparam int TOKEN = mac % HALF_MACS;
      localparam int PAIR = mac / HALF_MACS;
      logic write;
      logic [STAT_W-1:0] data;

      assign write = i_load_valid && (i_load_transpose ?
          32'(i_load_index) == TOKEN : 32'(i_load_index) == lane);
      assign data = i_load_transpose ? i_load_data[STAT_W*(2*lane+PAIR)+:STAT_W] :
          i_load_data[STAT_W*mac+:STAT_W];

      always_ff @(posedge i_clk) begin
        if (write) begin
          shadow_r[mac] <= data;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_swap) begin
        active_r <= shadow_r;
      end
    end

    // Multiply and first level
    for (genvar mac = 0; mac < LANE_MACS; mac++) begin : g_mul
      logic signed [STAT_W-1:0] stationary;
      logic signed [       8:0] broadcast;

      assign stationary = active_r[mac];
      assign broadcast = {bcast_signed_r & bcast_r[mac][7], bcast_r[mac]};
      // A query byte times a decoded K of up to 480 needs 17 bits, and PV,
      // whose V stays within 8 bits, fits 16
      assign product[mac] = PROD_W'(stationary * broadcast);
    end

    for (genvar i = 0; i < HALF_MACS; i++) begin : g_sum1
      assign sum1[i] = SUM1_W'(product[2*i]) + SUM1_W'(product[2*i+1]);

      always_ff @(posedge i_clk) begin
        sum1_r[i] <= sum1[i];
      end
    end

    // Second and third levels
    for (genvar i = 0; i < LANE_MACS / 4; i++) begin : g_sum2
      assign sum2[i] = SUM2_W'(sum1_r[2*i]) + SUM2_W'(sum1_r[2*i+1]);
    end

    for (genvar i = 0; i < LANE_MACS / 8; i++) begin : g_sum3
      assign sum3[i] = SUM3_W'(sum2[2*i]) + SUM3_W'(sum2[2*i+1]);

      always_ff @(posedge i_clk) begin
        sum3_r[i] <= sum3[i];
      end
    end

    // Halves and full sum. A PV half fits HALF_W bits, so the top bit of each
    // half is only needed by the QK sum.
    assign half_lo = SUM4_W'(sum3_r[0]) + SUM4_W'(sum3_r[1]);
    assign half_hi = SUM4_W'(sum3_r[2]) + SUM4_W'(sum3_r[3]);
    assign full = FULL_W'(half_lo) + FULL_W'(half_hi);

    always_ff @(posedge i_clk) begin
      sum_lo_r <= split_s3_r ? FULL_W'(half_lo) : full;
      sum_hi_r <= HALF_W'(half_hi);
    end

    assign o_sum_lo[lane] = sum_lo_r;
    assign o_sum_hi[lane] = sum_hi_r;
  end

  // Assertions
  if (NUM_LANES < 1 || NUM_LANES > LANES) begin : g_lanes_check
    $error("bmb_mac_array: NUM_LANES %0d is outside 1 to %0d", NUM_LANES, LANES);
  end

`ifndef SYNTHESIS
  a_load_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_load_valid))
  else $error("bmb_mac_array: load valid unknown");

  a_swap_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_swap))
  else $error("bmb_mac_array: swap unknown");

  a_index_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_valid |-> !$isunknown(
      {i_load_transpose, i_load_index}
  ))
  else $error("bmb_mac_array: load index unknown");

  a_select_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_qk, i_residual}))
  else $error("bmb_mac_array: broadcast select unknown");

  // The select gives PV priority, so a residual flag outside QK would be dropped
  a_residual_in_qk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_residual |-> i_qk)
  else $error("bmb_mac_array: residual row outside QK");
`endif

endmodule
