// Load decoder of bmb_mac. Each byte of a K or V beat of an FP8 page becomes a signed
// integer against the token exponent, the larger of the two entries that kvbuf sends
// with the beat, K to 10 bits and V to 8 bits, and INT8 bytes pass through sign-extended. We align and shift each byte
// as it arrives and register it at twice its value, so the rounding of the shift and
// the negation of a negative byte share one increment after the register.
module bmb_kvdec
  import bmb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_fp8,
    input  logic                      i_v,
    input  kv_exp_pair_t              i_exp,
    input  logic    [ AXI_DATA_W-1:0] i_data,
    output logic                      o_valid,
    output logic    [STAT_BEAT_W-1:0] o_data
);

  localparam int ALIGN_W = 10;
  localparam int DOUBLED_W = ALIGN_W + 1;
  localparam int K_LIMIT = 480;
  localparam int V_LIMIT = 120;

  logic    valid_r;
  kv_exp_t token_exp;

  assign token_exp = i_exp[1] > i_exp[0] ? i_exp[1] : i_exp[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  assign o_valid = valid_r;

  for (genvar b = 0; b < BEAT_BYTES; b++) begin : g_byte
    logic                        sign;
    logic        [ KV_EXP_W-1:0] field;
    logic        [          2:0] fraction;
    logic                        normal;
    logic                        nan;
    logic        [          3:0] mantissa;
    logic        [ KV_EXP_W-1:0] exponent;
    logic        [ KV_EXP_W-1:0] gap;
    logic        [  ALIGN_W-1:0] aligned;
    logic        [  ALIGN_W-1:0] shifted;
    logic signed [DOUBLED_W-1:0] fp8_doubled;
    logic signed [DOUBLED_W-1:0] int8_doubled;
    logic signed [DOUBLED_W-1:0] doubled_r;

    // Byte fields
    assign sign = i_data[8*b+7];
    assign field = i_data[8*b+3+:KV_EXP_W];
    assign fraction = i_data[8*b+:3];
    assign normal = field != '0;
    assign nan = field == '1 && fraction == '1;
    assign mantissa = {normal, fraction};
    assign exponent = normal ? field : KV_EXP_W'(1);

    // M << 5 (K) or M << 3 (V), one bit up, shifted right by Et - e. The token
    // exponent is never below the byte's, because it is the largest of its token.
    assign gap = token_exp - exponent;
    assign aligned = i_v ? {2'b00, mantissa, 4'b0000} : {mantissa, 6'b000000};
    assign shifted = aligned >> gap;
    assign fp8_doubled = nan ? '0 : sign ? ~{1'b0, shifted} : {1'b0, shifted};
    assign int8_doubled = DOUBLED_W'($signed({i_data[8*b+:8], 1'b0}));

    always_ff @(posedge i_clk) begin
      doubled_r <= i_fp8 ? fp8_doubled : int8_doubled;
    end

    // Round half up on the magnitude. A negative byte holds the complement of its
    // doubled magnitude, so adding one and halving gives minus the rounded magnitude.
    assign o_data[STAT_W*b+:STAT_W] = STAT_W'((doubled_r + DOUBLED_W'(1)) >>> 1);
  end

  // Assertions
`ifndef SYNTHESIS
  logic                  check_fp8_r;
  logic                  check_v_r;
  logic [AXI_DATA_W-1:0] check_data_r;

  always_ff @(posedge i_clk) begin
    check_fp8_r  <= i_fp8;
    check_v_r    <= i_v;
    check_data_r <= i_data;
  end

  for (genvar b = 0; b < BEAT_BYTES; b++) begin : g_check
    logic [KV_EXP_W-1:0] field;
    logic [KV_EXP_W-1:0] effective;
    int                  value;
    int                  byte_in;

    assign field = i_data[8*b+3+:KV_EXP_W];
    assign effective = field == '0 || i_data[8*b+:7] == '1 ? KV_EXP_W'(1) : field;
    assign value = int'($signed(o_data[STAT_W*b+:STAT_W]));
    assign byte_in = int'($signed(check_data_r[8*b+:8]));

    // Slots of an aborted descriptor are exempt. A cancelled slot reads as zero bytes,
    // and a slot allocated with no bursts holds stale words with every exponent 0.
    a_exp_covers_byte :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_fp8 && i_data[8*b+:8] != '0 && token_exp != '0 |-> effective <= token_exp)
    else
      $error("bmb_kvdec: byte %0d exponent %0d above the token exponent %0d", b, effective, token_exp);

    a_k_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && check_fp8_r && !check_v_r |-> value <= K_LIMIT && value >= -K_LIMIT)
    else $error("bmb_kvdec: K byte %0d decoded to %0d", b, value);

    a_v_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && check_fp8_r && check_v_r |-> value <= V_LIMIT && value >= -V_LIMIT)
    else $error("bmb_kvdec: V byte %0d decoded to %0d", b, value);

    a_int8_unchanged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && !check_fp8_r |-> value == byte_in)
    else $error("bmb_kvdec: INT8 byte %0d changed to %0d", b, value);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("bmb_kvdec: valid unknown");

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown({i_fp8, i_v}))
  else $error("bmb_kvdec: format or K/V flag unknown");

  a_valid_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_valid == $past(i_valid))
  else $error("bmb_kvdec: output valid out of step with the input");
`endif

endmodule
