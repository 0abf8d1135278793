// Accumulator file of bmb_mac with the PV read-modify-write and the norm read port.
// A PV row reads its word (unless it clears it), then shifts the old value and
// the page partials in one stage and adds and saturates in the next, which also
// writes the word back. norm's reads take the read port in the other cycles, and
// bmb_mac tells norm which cycles those are.
module bmb_mac_acc
  import bmb_pkg::*;
#(
    localparam int PART_W = 20,
    localparam int LANE_SUM_W = PART_W + 2
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Row tag at the read stage, one cycle before the lane sums
    input  logic                                          i_valid,
    input  word_addr_t                                    i_word,
    input  logic                                          i_clear,
    input  logic       [ OLD_SHIFT_W-1:0]                 i_old_shift,
    input  logic       [PART_SHIFT_W-1:0]                 i_part_shift,
    input  logic                                          i_tile_done,
    input  logic       [       LANES-1:0][LANE_SUM_W-1:0] i_sum_lo,
    input  logic       [       LANES-1:0][    PART_W-1:0] i_sum_hi,
    output logic                                          o_tile_done,
    // norm
    input  logic                                          i_rd_valid,
    input  word_addr_t                                    i_rd_word,
    output logic                                          o_rd_data_valid,
    output logic       [  ACC_WORD_W-1:0]                 o_rd_data
);

  localparam int MAX_LEFT_SHIFT = 8;
  localparam int SHIFTED_W = PART_W + MAX_LEFT_SHIFT;
  localparam int SUM_W = ACC_W + 1;
  localparam int SHIFT_AMOUNT_W = 5;
  localparam int PART_SPAN = SHIFTED_W + 1;
  localparam logic signed [SUM_W-1:0] ACC_MAX = $signed({2'b00, {(ACC_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] ACC_MIN = -ACC_MAX;

  logic                             pv_read;
  logic                             s1_valid_r;
  word_addr_t                       s1_word_r;
  logic                             s1_clear_r;
  logic        [   OLD_SHIFT_W-1:0] s1_old_shift_r;
  logic        [SHIFT_AMOUNT_W-1:0] s1_part_amount_r;
  logic                             s1_tile_done_r;
  logic                             s2_valid_r;
  word_addr_t                       s2_word_r;
  logic                             s2_tile_done_r;
  logic                             tile_done_r;
  logic                             rd_data_valid_r;
  logic signed [    PART_SHIFT_W:0] part_amount;
  logic        [    ACC_WORD_W-1:0] rdata;
  logic        [    ACC_WORD_W-1:0] wdata;

  // Read stage. The partial's shift becomes one right shift of the partial
  // placed MAX_LEFT_SHIFT + 1 bits up, by MAX_LEFT_SHIFT - part_shift.
  assign pv_read = i_valid && !i_clear;
  assign part_amount = (PART_SHIFT_W + 1)'(MAX_LEFT_SHIFT) - (PART_SHIFT_W + 1)'($signed(
      i_part_shift
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r       <= 1'b0;
      s1_word_r        <= '0;
      s1_clear_r       <= 1'b0;
      s1_old_shift_r   <= '0;
      s1_part_amount_r <= '0;
      s1_tile_done_r   <= 1'b0;
      s2_valid_r       <= 1'b0;
      s2_word_r        <= '0;
      s2_tile_done_r   <= 1'b0;
      tile_done_r      <= 1'b0;
      rd_data_valid_r  <= 1'b0;
    end else begin
      s1_valid_r     <= i_valid;
      s1_word_r      <= i_word;
      s1_clear_r     <= i_clear;
      s1_old_shift_r <= i_old_shift;
      if (part_amount < 0) begin
        s1_part_amount_r <= '0;
      end else if (part_amount > (PART_SHIFT_W + 1)'(PART_SPAN)) begin
        s1_part_amount_r <= SHIFT_AMOUNT_W'(PART_SPAN);
      end else begin
        s1_part_amount_r <= SHIFT_AMOUNT_W'(part_amount);
      end
      s1_tile_done_r  <= i_tile_done;
      s2_valid_r      <= s1_valid_r;
      s2_word_r       <= s1_word_r;
      s2_tile_done_r  <= s1_tile_done_r;
      tile_done_r     <= s2_tile_done_r;
      rd_data_valid_r <= i_rd_valid && !pv_read;
    end
  end

  // Shift stage and add stage, one dimension each
  for (genvar dim = 0; dim < SLICE_DIMS; dim++) begin : g_dim
    logic signed [    ACC_W-1:0] old;
    logic signed [      ACC_W:0] old_ext;
    logic signed [    ACC_W-1:0] old_term;
    logic signed [   PART_W-1:0] part;
    logic signed [PART_SPAN-1:0] part_ext;
    logic signed [PART_SPAN-1:0] part_scaled;
    logic signed [    ACC_W-1:0] old_term_r;
    logic signed [PART_SPAN-1:0] part_scaled_r;
    logic signed [    SUM_W-1:0] sum;
    logic                        above;
    logic                        below;
    logic signed [    ACC_W-1:0] saturated;

    // rshr(v, s) is v >>> s plus the last bit shifted out
    assign old = rdata[ACC_W*dim+:ACC_W];
    assign old_ext = $signed({old, 1'b0}) >>> s1_old_shift_r;
    assign old_term = s1_clear_r ? '0 : old_ext[ACC_W:1] + ACC_W'(old_ext[0]);

    if (dim % 2 == 0) begin : g_lo
      assign part = i_sum_lo[dim/2][PART_W-1:0];
    end else begin : g_hi
      assign part = i_sum_hi[dim/2];
    end

    assign part_ext = $signed({part, {(MAX_LEFT_SHIFT + 1) {1'b0}}});
    assign part_scaled = part_ext >>> s1_part_amount_r;

    always_ff @(posedge i_clk) begin
      old_term_r    <= old_term;
      part_scaled_r <= part_scaled;
    end

    // The partial's rounding bit enters this add as a carry, so the path from the
    // array ends after the shift. Saturate symmetrically, so -2^31 becomes
    // -(2^31 - 1) as well.
    assign sum = SUM_W'(old_term_r) + SUM_W'($signed(
        part_scaled_r[PART_SPAN-1:1]
    )) + SUM_W'(part_scaled_r[0]);
    assign above = !sum[ACC_W] && sum[ACC_W-1];
    assign below = sum[ACC_W] && (!sum[ACC_W-1] || sum[ACC_W-2:0] == '0);
    assign saturated = above ? ACC_W'(ACC_MAX) : below ? ACC_W'(ACC_MIN) : ACC_W'(sum);
    assign wdata[ACC_W*dim+:ACC_W] = saturated;
  end

  bmb_ram_1r1w #(
      .DEPTH(ACC_WORDS),
      .WIDTH(ACC_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (pv_read || i_rd_valid),
      .i_raddr(pv_read ? i_word : i_rd_word),
      .o_rdata(rdata),
      .i_we   (s2_valid_r),
      .i_waddr(s2_word_r),
      .i_wdata(wdata)
  );

  assign o_tile_done = tile_done_r;
  assign o_rd_data_valid = rd_data_valid_r;
  assign o_rd_data = rdata;

  // Assertions
`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && pv_read |=> i_rd_valid && $stable(
      i_rd_word
  ))
  else $error("bmb_mac_acc: norm read changed while waiting");

  // The same word comes around again D/2 cycles later, after its write
  a_no_word_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !(s1_valid_r && s1_word_r == i_word) && !(s2_valid_r && s2_word_r == i_word))
  else $error("bmb_mac_acc: word %0d read before its write", i_word);

  a_norm_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !pv_read |-> !(s2_valid_r && s2_word_r == i_rd_word))
  else $error("bmb_mac_acc: norm reads word %0d while it is written", i_rd_word);
`endif

endmodule
