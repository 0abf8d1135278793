// Load decoder of bmb_mac. Each byte of a K or V beat of an FP8 page becomes a signed
// integer against the token exponent, the larger of the two entries that kvbuf sends
// with the beat, K to 10 bits and V to 8 bits, and INT8 bytes pass through
// sign-extended. We align and shift each byte as it arrives and register it at twice
// its value, so the rounding of the shift and the negation of a negative byte share one
// increment after the register. An INT4 load takes one half of the beat and multiplies
// its 32 nibbles by the group's sub-scale, which is picked a cycle ahead from a register
// that holds the block's sub-scale word.
module bmb_kvdec
  import bmb_pkg::*;
#(
    localparam int GROUP_INDEX_W = $clog2(AXI_DATA_W / SUBSCALE_W)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic                             i_fp8,
    input  logic                             i_int4,
    input  logic                             i_v,
    input  logic                             i_half,
    input  logic                             i_subscale_load,
    // Group of the next beat, with the slot read
    input  logic         [GROUP_INDEX_W-1:0] i_group,
    // D = 128, read by the checks only
    input  logic                             i_d128,
    input  kv_exp_pair_t                     i_exp,
    input  logic         [   AXI_DATA_W-1:0] i_data,
    output logic                             o_valid,
    output logic         [  STAT_BEAT_W-1:0] o_data
);

  localparam int ALIGN_W = 10;
  localparam int DOUBLED_W = ALIGN_W + 1;
  localparam int K_LIMIT = 480;
  localparam int V_LIMIT = 120;

  localparam int HALF_W = AXI_DATA_W / 2;
  localparam int INT4_LOW = -120;
  localparam int INT4_HIGH = 105;

  logic                     valid_r;
  kv_exp_t                  token_exp;
  logic    [AXI_DATA_W-1:0] subscale_r;
  logic    [AXI_DATA_W-1:0] subscale_word;
  logic    [SUBSCALE_W-1:0] group_subscale_r;
  logic    [    HALF_W-1:0] half_data;

  assign token_exp = i_exp[1] > i_exp[0] ? i_exp[1] : i_exp[0];

  // Sub-scale register and the group's sub-scale, data only. The group comes with the
  // slot read, a cycle before its beat, so g is registered and only the half select
  // lies ahead of the multiply. The first load of a block is requested in the cycle
  // its sub-scale word arrives, and takes g from that word.
  assign subscale_word = i_subscale_load ? i_data : subscale_r;

  always_ff @(posedge i_clk) begin
    if (i_subscale_load) begin
      subscale_r <= i_data;
    end
    group_subscale_r <= subscale_word[SUBSCALE_W*i_group+:SUBSCALE_W];
  end

  assign half_data = i_half ? i_data[HALF_W+:HALF_W] : i_data[0+:HALF_W];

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
    logic signed [   INT4_W-1:0] nibble;
    logic signed [          8:0] product;
    logic signed [DOUBLED_W-1:0] int4_doubled;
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

    // INT4 element b, g x q within -120 to 105
    assign nibble = half_data[INT4_W*b+:INT4_W];
    assign product = 9'(nibble) * 9'($signed({1'b0, group_subscale_r}));
    assign int4_doubled = DOUBLED_W'($signed({product, 1'b0}));

    always_ff @(posedge i_clk) begin
      doubled_r <= i_fp8 ? fp8_doubled : i_int4 ? int4_doubled : int8_doubled;
    end

    // Round half up on the magnitude. A negative byte holds the complement of its
    // doubled magnitude, so adding one and halving gives minus the rounded magnitude.
    assign o_data[STAT_W*b+:STAT_W] = STAT_W'((doubled_r + DOUBLED_W'(1)) >>> 1);
  end

  // Assertions
`ifndef SYNTHESIS
  typedef enum logic [1:0] {
    BLOCK_NONE,
    BLOCK_LOADED,
    BLOCK_RUN
  } block_state_e;

  logic                             check_fp8_r;
  logic                             check_int4_r;
  logic                             check_v_r;
  logic         [   AXI_DATA_W-1:0] check_data_r;
  logic         [   SUBSCALE_W-1:0] check_subscale_r;
  logic         [GROUP_INDEX_W-1:0] check_group_r;
  logic                             check_half_r;
  block_state_e                     block_r;
  logic                             block_last;

  always_ff @(posedge i_clk) begin
    check_fp8_r      <= i_fp8;
    check_int4_r     <= i_int4;
    check_v_r        <= i_v;
    check_data_r     <= i_data;
    check_subscale_r <= subscale_r[SUBSCALE_W*check_group_r+:SUBSCALE_W];
    check_group_r    <= i_group;
    check_half_r     <= i_half;
  end

  // Block state for the checks. A block is open from its sub-scale word to the load of
  // its last group (token 15 of the last slice).
  assign block_last = check_group_r == (i_d128 ? GROUP_INDEX_W'(63) : GROUP_INDEX_W'(31));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= BLOCK_NONE;
    end else if (i_subscale_load) begin
      block_r <= BLOCK_LOADED;
    end else if (i_valid && i_int4) begin
      block_r <= block_last ? BLOCK_NONE : BLOCK_RUN;
    end
  end

  for (genvar b = 0; b < BEAT_BYTES; b++) begin : g_check
    logic [KV_EXP_W-1:0] field;
    logic [KV_EXP_W-1:0] effective;
    int                  value;
    int                  byte_in;
    int                  nibble_in;

    assign field = i_data[8*b+3+:KV_EXP_W];
    assign effective = field == '0 || i_data[8*b+:7] == '1 ? KV_EXP_W'(1) : field;
    assign value = int'($signed(o_data[STAT_W*b+:STAT_W]));
    assign byte_in = int'($signed(check_data_r[8*b+:8]));
    assign nibble_in = int'($signed(check_data_r[HALF_W*check_half_r+INT4_W*b+:INT4_W]));

    // Slots of an aborted descriptor are exempt. A cancelled slot reads as zero bytes,
    // and a slot allocated with no bursts holds stale words with every exponent 0.
    a_exp_covers_byte :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_fp8 && i_data[8*b+:8] != '0 && token_exp != '0 |-> effective <= token_exp)
    else
      $error(
          "bmb_kvdec: byte %0d exponent %0d above the token exponent %0d", b, effective, token_exp
      );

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
        o_valid && !check_fp8_r && !check_int4_r |-> value == byte_in)
    else $error("bmb_kvdec: INT8 byte %0d changed to %0d", b, value);

    a_int4_product :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && check_int4_r |-> value == nibble_in * int'(check_subscale_r))
    else
      $error(
          "bmb_kvdec: INT4 element %0d decoded to %0d, nibble %0d sub-scale %0d",
          b,
          value,
          nibble_in,
          check_subscale_r
      );

    a_int4_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid && check_int4_r |-> value >= INT4_LOW && value <= INT4_HIGH)
    else $error("bmb_kvdec: INT4 element %0d decoded to %0d", b, value);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("bmb_kvdec: valid unknown");

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_fp8, i_int4, i_v}
  ))
  else $error("bmb_kvdec: format or K/V flag unknown");

  a_int4_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_int4 |-> !$isunknown(
      {i_d128, i_half, check_group_r}
  ))
  else $error("bmb_kvdec: INT4 half or group unknown");

  a_subscale_load_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_subscale_load))
  else $error("bmb_kvdec: sub-scale load unknown");

  a_one_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(i_fp8 && i_int4))
  else $error("bmb_kvdec: load marked both FP8 and INT4");

  a_subscale_not_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_subscale_load |-> !i_valid)
  else $error("bmb_kvdec: sub-scale word and load in one cycle");

  a_subscale_between_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_subscale_load |-> block_r == BLOCK_NONE)
  else $error("bmb_kvdec: sub-scale register written inside a block (%s)", block_r.name());

  a_int4_subscale_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_int4 |-> block_r != BLOCK_NONE)
  else $error("bmb_kvdec: INT4 load without the block's sub-scale word");

  a_block_not_mixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_int4 |-> block_r == BLOCK_NONE)
  else $error("bmb_kvdec: INT8 or FP8 load inside an INT4 block");

  a_int4_subscale_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_int4 |-> !$isunknown(
      group_subscale_r
  ))
  else $error("bmb_kvdec: sub-scale of group %0d unknown", check_group_r);

  // The sub-scale word written while the last load of the block before is still in the
  // output register, the tightest reload
  int4_subscale_reload :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_subscale_load && o_valid);

  a_valid_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_valid == $past(i_valid))
  else $error("bmb_kvdec: output valid out of step with the input");
`endif

endmodule
