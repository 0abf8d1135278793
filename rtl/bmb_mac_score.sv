// Partial-score banks of bmb_mac with the slice read-add-write and the smax read port.
// A query row's INT8 sums enter shifted left by 4 and its residual sums as they are,
// which builds the combined dot of every token.
module bmb_mac_score
  import bmb_pkg::*;
#(
    localparam int LANE_SUM_W = 22
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Row tag at the read stage, one cycle before the lane sums
    input  logic                                   i_valid,
    input  logic                                   i_first,
    input  logic                                   i_residual,
    input  logic                                   i_bank,
    input  row_t                                   i_row,
    input  logic [      LANES-1:0][LANE_SUM_W-1:0] i_lane_sum,
    // smax
    input  logic                                   i_rd_valid,
    input  logic                                   i_rd_bank,
    input  row_t                                   i_rd_row,
    output logic [SCORE_ROW_W-1:0]                 o_rd_data
);

  logic                   wr_valid_r;
  logic                   wr_first_r;
  logic                   wr_residual_r;
  logic                   wr_bank_r;
  row_t                   wr_row_r;
  logic                   rd_bank_r;
  logic [SCORE_ROW_W-1:0] old_row;
  logic [SCORE_ROW_W-1:0] new_row;
  logic [            1:0] mac_read;
  logic [            1:0] smax_read;
  logic [SCORE_ROW_W-1:0] bank_rdata    [2];

  // Read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_first_r <= 1'b0;
      wr_residual_r <= 1'b0;
      wr_bank_r <= 1'b0;
      wr_row_r <= '0;
      rd_bank_r <= 1'b0;
    end else begin
      wr_valid_r <= i_valid;
      wr_first_r <= i_first;
      wr_residual_r <= i_residual;
      wr_bank_r <= i_bank;
      wr_row_r <= i_row;
      if (i_rd_valid) begin
        rd_bank_r <= i_rd_bank;
      end
    end
  end

  // Add and write stage
  assign old_row = bank_rdata[wr_bank_r];

  for (genvar token = 0; token < PAGE_TOKENS; token++) begin : g_token
    logic signed [SCORE_DOT_W-1:0] old_dot;
    logic signed [SCORE_DOT_W-1:0] lane_sum;
    logic signed [SCORE_DOT_W-1:0] lane_dot;

    assign old_dot = wr_first_r ? '0 : old_row[SCORE_DOT_W*token+:SCORE_DOT_W];
    assign lane_sum = SCORE_DOT_W'($signed(i_lane_sum[token]));
    assign lane_dot = wr_residual_r ? lane_sum : lane_sum <<< QRES_W;
    assign new_row[SCORE_DOT_W*token+:SCORE_DOT_W] = old_dot + lane_dot;
  end

  // Banks. A bank is read by the array while it accumulates and by smax once
  // it is full, never both.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign mac_read[bank]  = i_valid && !i_first && i_bank == bank[0];
    assign smax_read[bank] = i_rd_valid && i_rd_bank == bank[0];

    bmb_ram_1r1w #(
        .DEPTH(MAX_ROWS),
        .WIDTH(SCORE_ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (mac_read[bank] || smax_read[bank]),
        .i_raddr(mac_read[bank] ? i_row : i_rd_row),
        .o_rdata(bank_rdata[bank]),
        .i_we   (wr_valid_r && wr_bank_r == bank[0]),
        .i_waddr(wr_row_r),
        .i_wdata(new_row)
    );
  end

  assign o_rd_data = bank_rdata[rd_bank_r];

  // Assertions
`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mac_read & smax_read) == '0)
  else $error("bmb_mac_score: array and smax read the same bank");

  // A row comes around again at least 8 cycles later, well after its write
  a_no_row_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && wr_valid_r |-> i_bank != wr_bank_r || i_row != wr_row_r)
  else $error("bmb_mac_score: row %0d read before its write", i_row);
`endif

endmodule
