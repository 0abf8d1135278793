// Absmax row quantizer shared by the Q loader and the append path
//
// We read each BF16 row from its slot twice, one word of 16 values per cycle. The
// first pass finds the largest magnitude, and the second pass multiplies every value
// by QUANT_RECIP of that mantissa. It starts right behind the first pass, because the
// absmax is registered before the first word of the second pass reaches stage 3. A
// query row goes straight to the Q loader, which always takes it. K and V beats go
// through a three-entry FIFO to the append path, and the odd word that completes such
// a beat is read only once an entry is free for it, so a slow client holds up the
// reads and never the pipeline.
// Query rows also get a 4-bit residual per element from four more bits of the product.
// K and V rows of an FP8 append go through the same multiplier with FP8_RECIP and are
// rounded to E4M3 in stage 5 beside the INT8 rounding, so they reach the FIFO as INT8 rows do.
// An INT4 row also keeps the maximum of each 32-element group in its first pass. In the
// second pass each word waits one extra stage, while its group's sub-scale and reciprocal
// are formed, and then shares the multiplier. Four words make one beat of nibbles.
module bmb_quant
  import bmb_pkg::*;
  import bmb_tables_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  quant_req_t             i_req,
    input  logic       [TAG_W-1:0] i_req_tag,

    output logic                        o_rd_valid,
    output slot_t                       o_rd_slot,
    output word_addr_t                  o_rd_word,
    input  logic       [AXI_DATA_W-1:0] i_rd_data,

    output logic  o_release_valid,
    output slot_t o_release_slot,

    output logic                    o_q_beat_valid,
    output quant_beat_t             o_q_beat,
    output logic        [TAG_W-1:0] o_q_beat_tag,

    output logic        o_app_beat_valid,
    input  logic        i_app_beat_ready,
    output quant_beat_t o_app_beat
);

  localparam int ELEMS = AXI_DATA_W / BF16_W;
  localparam int HALF_W = AXI_DATA_W / 2;
  localparam int RES_HALF_W = QRES_BEAT_W / 2;
  localparam int MAG_W = 15;
  localparam int EF_W = 8;
  localparam int FRAC_W = 7;
  localparam int MANT_W = 8;
  localparam int RECIP_W = 21;
  localparam int PROD_W = MANT_W + RECIP_W;
  localparam int FINE_LSB = 16;
  localparam int FINE_W = PROD_W - FINE_LSB;
  localparam int SHIFT_W = 4;
  localparam int INT8_W = 8;
  localparam int MAG_SUM_W = FINE_W - QRES_W + 1;
  localparam int HALF_STEP_W = QRES_W + 1;
  localparam int PAIRS = 8;
  localparam int WORD_INDEX_W = 3;
  localparam int FIFO_DEPTH = 3;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_SIZE = FIFO_COUNT_W'(FIFO_DEPTH);
  localparam logic [FIFO_PTR_W-1:0] FIFO_LAST = FIFO_PTR_W'(FIFO_DEPTH - 1);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD_D64 = 3'd3;
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD_D128 = 3'd7;
  localparam int SCALE_EXP_W = 10;
  localparam int QPROD_W = MANT_W + QMANT_W;
  localparam logic signed [SCALE_EXP_W-1:0] SCALE_BIAS = 10'sd7;
  localparam logic [QPROD_W-1:0] QPROD_HALF = 24'd128;
  localparam int QEXP_W = 9;
  localparam logic signed [QEXP_W-1:0] QEXP_OFFSET = QEXP_W'(QCONST_EXP + 8 - 134);
  localparam logic [MAG_W-1:0] MAG_ZERO = '0;
  localparam logic [QRES_W-1:0] RES_MAX = 4'd7;
  localparam logic [QRES_W-1:0] RES_STEP = 4'd8;
  localparam logic signed [SCALE_EXP_W-1:0] FP8_SCALE_BIAS = 10'sd9;
  localparam int GAP_W = 5;
  localparam logic [EF_W-1:0] FP8_ZERO_GAP = 8'd20;
  localparam int STICKY_W = FINE_LSB;
  localparam int E4M3_EXP_W = 4;
  localparam int E4M3_FRAC_W = 3;
  localparam int E4M3_N_W = E4M3_FRAC_W + 2;
  localparam int TOP_W = 7;
  localparam int TOP_LSB = FINE_W - TOP_W;
  localparam int SUB_W = 3;
  localparam logic [GAP_W-1:0] SUB_GAP_BASE = 5'd13;
  localparam logic [GAP_W-1:0] LEAD_GAP_LIMIT = 5'd13;
  localparam logic [GAP_W:0] LEAD_EXP_BASE = 6'd14;
  localparam int GROUPS = 4;
  localparam int LIMIT_W = 12;
  localparam int GROUP_PROD_W = 2 * RECIP_W;
  localparam int GROUP_SHIFT = 20;
  localparam logic [GROUP_PROD_W-1:0] GROUP_HALF = GROUP_PROD_W'(1) << (GROUP_SHIFT - 1);
  localparam int INT4_HALF_BIT = QRES_W;
  localparam int INT4_WHOLE_W = FINE_W - INT4_HALF_BIT - 1;
  localparam int INT4_WORD_W = ELEMS * INT4_W;
  localparam logic [INT4_W-1:0] INT4_MAX = 4'd7;

  typedef struct packed {
    logic                    pass2;
    logic                    first;
    logic                    last;
    logic                    odd;
    logic [WORD_INDEX_W-1:0] index;
    logic                    d128;
    logic                    q_fold;
    logic                    fp8;
    logic                    int4;
    logic [TAG_W-1:0]        tag;
  } word_ctl_t;

  typedef struct packed {
    logic              zero;
    logic [EF_W-1:0]   exponent;
    logic [FRAC_W-1:0] fraction;
    logic              d128;
    logic              q_fold;
    logic              fp8;
    logic              int4;
  } row_info_t;

  function automatic logic [MAG_W-1:0] mag_max(input logic [MAG_W-1:0] a,
                                               input logic [MAG_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Read sequencer
  logic                          seq_active_r;
  logic                          seq_pass2_r;
  logic       [WORD_INDEX_W-1:0] seq_word_r;
  quant_req_t                    seq_req_r;
  logic       [       TAG_W-1:0] seq_tag_r;
  logic       [WORD_INDEX_W-1:0] seq_word_last;
  logic                          seq_at_last;
  logic                          seq_beat_end;
  logic       [FIFO_COUNT_W-1:0] credit_r;
  logic                          credit_ok;
  logic                          rd_fire;
  logic                          row_done;
  logic                          req_fire;
  logic                          beat_pop;

  assign seq_word_last = seq_req_r.d128 ? LAST_WORD_D128 : LAST_WORD_D64;
  assign seq_at_last = seq_word_r == seq_word_last;
  assign seq_beat_end = seq_req_r.int4 ? seq_word_r[1:0] == 2'b11 : seq_word_r[0];
  assign credit_ok = seq_req_r.q_fold || !seq_beat_end || credit_r != '0;
  assign rd_fire = seq_active_r && (!seq_pass2_r || credit_ok);
  assign row_done = rd_fire && seq_pass2_r && seq_at_last;
  assign o_req_ready = !seq_active_r || row_done;
  assign req_fire = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_active_r <= 1'b0;
      seq_pass2_r <= 1'b0;
      seq_word_r <= '0;
      seq_req_r <= '0;
      seq_tag_r <= '0;
    end else if (req_fire) begin
      seq_active_r <= 1'b1;
      seq_pass2_r <= 1'b0;
      seq_word_r <= '0;
      seq_req_r <= i_req;
      seq_tag_r <= i_req_tag;
    end else if (row_done) begin
      seq_active_r <= 1'b0;
    end else if (rd_fire) begin
      if (seq_at_last) begin
        seq_pass2_r <= 1'b1;
        seq_word_r  <= '0;
      end else begin
        seq_word_r <= seq_word_r + 1'b1;
      end
    end
  end

  // FIFO credits, one taken by the word that completes a K or V beat
  logic credit_take;

  assign credit_take = rd_fire && seq_pass2_r && seq_beat_end && !seq_req_r.q_fold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= FIFO_SIZE;
    end else begin
      credit_r <= credit_r - FIFO_COUNT_W'(credit_take) + FIFO_COUNT_W'(beat_pop);
    end
  end

  assign o_rd_valid = rd_fire;
  assign o_rd_slot  = seq_req_r.slot;
  assign o_rd_word  = seq_req_r.word + WORD_ADDR_W'(seq_word_r);

  // Stage 1: slot read
  logic      rd_valid_r;
  word_ctl_t rd_ctl_r;
  logic      rd_release_r;
  slot_t     rd_slot_r;
  logic      release_r;
  slot_t     release_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_ctl_r <= '0;
      rd_release_r <= 1'b0;
      rd_slot_r <= '0;
      release_r <= 1'b0;
      release_slot_r <= '0;
    end else begin
      rd_valid_r <= rd_fire;
      if (rd_fire) begin
        rd_ctl_r.pass2 <= seq_pass2_r;
        rd_ctl_r.first <= seq_word_r == '0;
        rd_ctl_r.last <= seq_at_last;
        rd_ctl_r.odd <= seq_word_r[0];
        rd_ctl_r.index <= seq_word_r;
        rd_ctl_r.d128 <= seq_req_r.d128;
        rd_ctl_r.q_fold <= seq_req_r.q_fold;
        rd_ctl_r.fp8 <= seq_req_r.fp8;
        rd_ctl_r.int4 <= seq_req_r.int4;
        rd_ctl_r.tag <= seq_tag_r;
        rd_release_r <= seq_req_r.release_slot;
        rd_slot_r <= seq_req_r.slot;
      end

      // The last read of the row has been captured, so the slot can go
      release_r <= rd_valid_r && rd_ctl_r.pass2 && rd_ctl_r.last && rd_release_r;
      release_slot_r <= rd_slot_r;
    end
  end

  assign o_release_valid = release_r;
  assign o_release_slot  = release_slot_r;

  // Stage 2: one level of the magnitude tree, straight off the slot data
  // The slot data comes from kvbuf's macro in another unit, so only one compare sits
  // between it and a flop here. The rest of the tree is in stage 3.
  logic                       s3_valid_r;
  word_ctl_t                  s3_ctl_r;
  logic      [AXI_DATA_W-1:0] s3_data_r;
  logic      [     MAG_W-1:0] s3_pair_max_r[PAIRS];
  logic      [     MAG_W-1:0] pair_max     [PAIRS];

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_max[p] = mag_max(i_rd_data[(2*p+0)*BF16_W+:MAG_W], i_rd_data[(2*p+1)*BF16_W+:MAG_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_ctl_r   <= '0;
    end else begin
      s3_valid_r <= rd_valid_r;
      s3_ctl_r   <= rd_ctl_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r && !rd_ctl_r.pass2) begin
      s3_pair_max_r <= pair_max;
    end
    if (rd_valid_r && rd_ctl_r.pass2) begin
      s3_data_r <= i_rd_data;
    end
  end

  // Stage 3, first pass: running absmax of the row
  logic [MAG_W-1:0] word_max;
  logic [MAG_W-1:0] running_max;
  logic [MAG_W-1:0] acc_max_r;
  logic [MAG_W-1:0] row_max_r;

  assign word_max = mag_max(
      mag_max(
          mag_max(s3_pair_max_r[0], s3_pair_max_r[1]), mag_max(s3_pair_max_r[2], s3_pair_max_r[3])
      ),
      mag_max(
          mag_max(s3_pair_max_r[4], s3_pair_max_r[5]), mag_max(s3_pair_max_r[6], s3_pair_max_r[7]))
  );
  assign running_max = mag_max(s3_ctl_r.first ? MAG_ZERO : acc_max_r, word_max);

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && !s3_ctl_r.pass2) begin
      acc_max_r <= running_max;
      if (s3_ctl_r.last) begin
        row_max_r <= running_max;
      end
    end
  end

  // Stage 3, first pass of an INT4 row: the maximum of each group of two words
  logic [MAG_W-1:0] even_word_max_r;
  logic [MAG_W-1:0] group_max_r[GROUPS];

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && !s3_ctl_r.pass2 && s3_ctl_r.int4) begin
      if (!s3_ctl_r.odd) begin
        even_word_max_r <= word_max;
      end else begin
        group_max_r[s3_ctl_r.index[WORD_INDEX_W-1:1]] <= mag_max(even_word_max_r, word_max);
      end
    end
  end

  // Stage 3, second pass: exponent gap of each element and the row reciprocal.
  // Subnormal elements and gaps of 16 or more (20 or more for E4M3) enter the
  // multiplier as a zero mantissa, which gives a zero byte and residual.
  logic      [        EF_W-1:0] row_exponent;
  logic      [        EF_W-1:0] element_exponent[ELEMS];
  logic      [        EF_W-1:0] element_gap     [ELEMS];
  logic      [       ELEMS-1:0] element_far;
  logic      [      MANT_W-1:0] element_mant    [ELEMS];
  logic                         s3_direct;

  logic                         s4_valid_r;
  logic                         s4_odd_r;
  logic                         s4_last_r;
  logic                         s4_fp8_r;
  logic                         s4_int4_r;
  logic      [WORD_INDEX_W-1:0] s4_index_r;
  logic      [  SUBSCALE_W-1:0] s4_subscale_r;
  logic      [       TAG_W-1:0] s4_tag_r;
  logic      [      MANT_W-1:0] s4_mant_r       [ELEMS];
  logic      [       GAP_W-1:0] s4_gap_r        [ELEMS];
  logic      [       ELEMS-1:0] s4_sign_r;
  logic      [     RECIP_W-1:0] recip_r;
  row_info_t                    row_info_r;

  assign row_exponent = row_max_r[FRAC_W+:EF_W];

  always_comb begin
    for (int i = 0; i < ELEMS; i++) begin
      element_exponent[i] = s3_data_r[i*BF16_W+FRAC_W+:EF_W];
      element_gap[i] = row_exponent - element_exponent[i];
      if (s3_ctl_r.fp8) begin
        element_far[i] = element_gap[i] >= FP8_ZERO_GAP;
      end else begin
        element_far[i] = element_gap[i][EF_W-1:SHIFT_W] != '0;
      end
      if (element_exponent[i] == '0 || element_far[i]) begin
        element_mant[i] = '0;
      end else begin
        element_mant[i] = {1'b1, s3_data_r[i*BF16_W+:FRAC_W]};
      end
    end
  end

  // Stage 3, second pass of an INT4 row: the sub-scale of the word's group. It counts
  // the k in 1..14 with k MA 2^(EA - ej) < 15 Mj, tested as k MA <= (15 Mj - 1) >> (EA - ej),
  // plus one for k = 0 unless the group is all zero.
  logic [MAG_W-1:0] group_max;
  logic [EF_W-1:0] group_exponent;
  logic [MANT_W-1:0] group_mant;
  logic [MANT_W-1:0] row_mant;
  logic [EF_W-1:0] group_gap;
  logic [LIMIT_W-1:0] group_limit_full;
  logic [LIMIT_W-1:0] group_limit;
  logic [LIMIT_W-1:0] row_multiple[SUBSCALE_MAX];
  logic [SUBSCALE_W-1:0] below_count;
  logic [SUBSCALE_W-1:0] subscale;

  assign group_max = group_max_r[s3_ctl_r.index[WORD_INDEX_W-1:1]];
  assign group_exponent = group_max[FRAC_W+:EF_W];
  assign group_mant = (group_exponent == '0) ? '0 : {1'b1, group_max[FRAC_W-1:0]};
  assign row_mant = {1'b1, row_max_r[FRAC_W-1:0]};
  assign group_gap = row_exponent - group_exponent;
  assign group_limit_full = (LIMIT_W'(group_mant) << SUBSCALE_W) - LIMIT_W'(group_mant) - 1'b1;
  assign group_limit = (group_gap[EF_W-1:SHIFT_W] != '0) ? '0 :
      group_limit_full >> group_gap[SHIFT_W-1:0];

  always_comb begin
    below_count = '0;
    for (int k = 1; k < SUBSCALE_MAX; k++) begin
      row_multiple[k] = LIMIT_W'(k) * LIMIT_W'(row_mant);
      below_count = below_count + SUBSCALE_W'(row_multiple[k] <= group_limit);
    end
    row_multiple[0] = '0;
  end

  assign subscale  = (group_mant == '0) ? '0 : below_count + 1'b1;

  // Stage 3b, INT4 only: the word waits while RG = rshr(R4[fa] x G[g], 20) is formed
  assign s3_direct = s3_valid_r && s3_ctl_r.pass2 && !s3_ctl_r.int4;

  logic                         s3b_valid_r;
  word_ctl_t                    s3b_ctl_r;
  logic      [      MANT_W-1:0] s3b_mant_r     [ELEMS];
  logic      [     SHIFT_W-1:0] s3b_gap_r      [ELEMS];
  logic      [       ELEMS-1:0] s3b_sign_r;
  logic      [  SUBSCALE_W-1:0] s3b_subscale_r;
  logic      [     RECIP_W-1:0] row_recip_r;
  // The low bits of the group product only round
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [GROUP_PROD_W-1:0] group_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [     RECIP_W-1:0] group_recip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3b_valid_r <= 1'b0;
      s3b_ctl_r   <= '0;
    end else begin
      s3b_valid_r <= s3_valid_r && s3_ctl_r.pass2 && s3_ctl_r.int4;
      s3b_ctl_r   <= s3_ctl_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && s3_ctl_r.pass2 && s3_ctl_r.int4) begin
      for (int i = 0; i < ELEMS; i++) begin
        s3b_mant_r[i] <= element_mant[i];
        s3b_gap_r[i]  <= element_gap[i][SHIFT_W-1:0];
        s3b_sign_r[i] <= s3_data_r[i*BF16_W+BF16_W-1];
      end
      s3b_subscale_r <= subscale;
      row_recip_r <= INT4_RECIP[row_max_r[FRAC_W-1:0]];
    end
  end

  assign group_product = GROUP_PROD_W'(row_recip_r) *
      GROUP_PROD_W'(INT4_GROUP_RECIP[s3b_subscale_r]) + GROUP_HALF;
  assign group_recip = group_product[GROUP_SHIFT+:RECIP_W];

  // An INT4 word leaves stage 3b in the cycle that a word of another row would leave
  // stage 3, which never happens because the next row's first pass comes between them.
  // Stage 4 keeps only some of the fields
  /* verilator lint_off UNUSEDSIGNAL */
  word_ctl_t s4_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s4_ctl = s3b_valid_r ? s3b_ctl_r : s3_ctl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r    <= 1'b0;
      s4_odd_r      <= 1'b0;
      s4_last_r     <= 1'b0;
      s4_fp8_r      <= 1'b0;
      s4_int4_r     <= 1'b0;
      s4_index_r    <= '0;
      s4_subscale_r <= '0;
      s4_tag_r      <= '0;
    end else begin
      s4_valid_r    <= s3_direct || s3b_valid_r;
      s4_odd_r      <= s4_ctl.odd;
      s4_last_r     <= s4_ctl.last;
      s4_fp8_r      <= s4_ctl.fp8;
      s4_int4_r     <= s3b_valid_r;
      s4_index_r    <= s4_ctl.index;
      s4_subscale_r <= s3b_subscale_r;
      s4_tag_r      <= s4_ctl.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3b_valid_r) begin
      for (int i = 0; i < ELEMS; i++) begin
        s4_mant_r[i] <= s3b_mant_r[i];
        s4_gap_r[i]  <= GAP_W'(s3b_gap_r[i]);
      end
      s4_sign_r <= s3b_sign_r;
      recip_r   <= group_recip;
    end else if (s3_direct) begin
      for (int i = 0; i < ELEMS; i++) begin
        s4_mant_r[i] <= element_mant[i];
        s4_gap_r[i]  <= element_gap[i][GAP_W-1:0];
        s4_sign_r[i] <= s3_data_r[i*BF16_W+BF16_W-1];
      end
      if (s3_ctl_r.fp8) begin
        recip_r <= FP8_RECIP[row_max_r[FRAC_W-1:0]];
      end else begin
        recip_r <= QUANT_RECIP[row_max_r[FRAC_W-1:0]];
      end
    end
    if (s3_valid_r && s3_ctl_r.pass2) begin
      row_info_r.zero <= row_exponent == '0;
      row_info_r.exponent <= row_exponent;
      row_info_r.fraction <= row_max_r[FRAC_W-1:0];
      row_info_r.d128 <= s3_ctl_r.d128;
      row_info_r.q_fold <= s3_ctl_r.q_fold;
      row_info_r.fp8 <= s3_ctl_r.fp8;
      row_info_r.int4 <= s3_ctl_r.int4;
    end
  end

  // Stage 4: 8x21 multiply and the exponent gap shift. What is kept is the
  // element in 1/32 units, truncated, from which both roundings follow. An E4M3
  // element keeps the product unshifted, with the bits below as one sticky bit, and
  // an INT4 element also gathers the bits that the shift drops into it.
  logic [      PROD_W-1:0] product       [ELEMS];
  logic [     SHIFT_W-1:0] fine_shift    [ELEMS];
  logic [      FINE_W-1:0] fine          [ELEMS];
  logic [      FINE_W-1:0] fine_lost     [ELEMS];

  logic                    s5_valid_r;
  logic                    s5_odd_r;
  logic                    s5_last_r;
  logic                    s5_q_fold_r;
  logic                    s5_fp8_r;
  logic                    s5_int4_r;
  logic [WORD_INDEX_W-1:0] s5_index_r;
  logic [  SUBSCALE_W-1:0] s5_subscale_r;
  logic [       TAG_W-1:0] s5_tag_r;
  logic [      FINE_W-1:0] s5_fine_r     [ELEMS];
  logic [       ELEMS-1:0] s5_sign_r;
  logic [       ELEMS-1:0] s5_sticky_r;
  logic [       GAP_W-1:0] s5_gap_r      [ELEMS];

  always_comb begin
    for (int i = 0; i < ELEMS; i++) begin
      fine_shift[i] = s4_fp8_r ? '0 : s4_gap_r[i][SHIFT_W-1:0];
      product[i] = PROD_W'(s4_mant_r[i]) * PROD_W'(recip_r);
      fine[i] = product[i][FINE_LSB+:FINE_W] >> fine_shift[i];
      fine_lost[i] = product[i][FINE_LSB+:FINE_W] & ~({FINE_W{1'b1}} << fine_shift[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r    <= 1'b0;
      s5_odd_r      <= 1'b0;
      s5_last_r     <= 1'b0;
      s5_fp8_r      <= 1'b0;
      s5_int4_r     <= 1'b0;
      s5_index_r    <= '0;
      s5_subscale_r <= '0;
      s5_tag_r      <= '0;
    end else begin
      s5_valid_r    <= s4_valid_r;
      s5_odd_r      <= s4_odd_r;
      s5_last_r     <= s4_last_r;
      s5_fp8_r      <= s4_fp8_r;
      s5_int4_r     <= s4_int4_r;
      s5_index_r    <= s4_index_r;
      s5_subscale_r <= s4_subscale_r;
      s5_tag_r      <= s4_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_fine_r   <= fine;
      s5_sign_r   <= s4_sign_r;
      s5_q_fold_r <= row_info_r.q_fold;
    end
    if (s4_valid_r && (s4_fp8_r || s4_int4_r)) begin
      for (int i = 0; i < ELEMS; i++) begin
        s5_sticky_r[i] <= product[i][STICKY_W-1:0] != '0 || fine_lost[i] != '0;
        s5_gap_r[i] <= s4_gap_r[i];
      end
    end
  end

  // Stage 4: row scale, BF16 for K and V or mantissa and exponent for Q. The BF16
  // scale and QM share one register, and QE of a real row fits 9 bits.
  logic signed [SCALE_EXP_W-1:0] scale_exponent;
  logic        [     FRAC_W-1:0] scale_fraction;
  logic        [     BF16_W-1:0] kv_scale;
  // The low byte of the Q product only rounds
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    QPROD_W-1:0] q_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    QMANT_W-1:0] q_constant;
  logic        [     BF16_W-1:0] row_scale_r;
  logic signed [     QEXP_W-1:0] row_q_exp_r;

  always_comb begin
    if (row_info_r.fp8) begin
      scale_exponent = $signed({2'b00, row_info_r.exponent}) +
          $signed({9'b0, FP8_SCALE_STEP[row_info_r.fraction]}) - FP8_SCALE_BIAS;
      scale_fraction = FP8_SCALE_FRAC[row_info_r.fraction];
    end else if (row_info_r.int4) begin
      scale_exponent = $signed({2'b00, row_info_r.exponent}) +
          $signed({9'b0, INT4_SCALE_STEP[row_info_r.fraction]}) - SCALE_BIAS;
      scale_fraction = INT4_SCALE_FRAC[row_info_r.fraction];
    end else begin
      scale_exponent = $signed({2'b00, row_info_r.exponent}) +
          $signed({9'b0, SCALE_STEP[row_info_r.fraction]}) - SCALE_BIAS;
      scale_fraction = SCALE_FRAC[row_info_r.fraction];
    end
  end

  assign kv_scale = (row_info_r.zero || scale_exponent <= 0) ? '0 :
      {1'b0, scale_exponent[EF_W-1:0], scale_fraction};
  assign q_constant = row_info_r.d128 ? QCONST_MANT_D128 : QCONST_MANT_D64;
  assign q_product = QPROD_W'({1'b1, row_info_r.fraction}) * QPROD_W'(q_constant) + QPROD_HALF;

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      if (!row_info_r.q_fold) begin
        row_scale_r <= kv_scale;
      end else begin
        row_scale_r <= row_info_r.zero ? '0 : q_product[MANT_W+:QMANT_W];
      end
      if (!row_info_r.q_fold || row_info_r.zero) begin
        row_q_exp_r <= '0;
      end else begin
        row_q_exp_r <= $signed({1'b0, row_info_r.exponent}) + QEXP_OFFSET;
      end
    end
  end

  // Stage 5: round half up to whole and to 1/16 units, and apply the sign. The
  // magnitude never exceeds 127, because RQ rounds the absmax element to exactly
  // 127, so the INT8 clamp is left out. The residual is the rounded 1/16 value
  // minus 16 mag, which depends only on the low five bits of the 1/32 value.
  logic [  MAG_SUM_W-1:0] mag_sum      [ELEMS];
  logic [     INT8_W-1:0] mag          [ELEMS];
  logic [HALF_STEP_W-1:0] half_step    [ELEMS];
  logic [     QRES_W-1:0] step         [ELEMS];
  logic [     QRES_W-1:0] residual     [ELEMS];
  logic [     HALF_W-1:0] half_out;
  logic [ RES_HALF_W-1:0] res_half_out;

  always_comb begin
    for (int i = 0; i < ELEMS; i++) begin
      mag_sum[i] = MAG_SUM_W'(s5_fine_r[i][FINE_W-1:QRES_W]) + 1'b1;
      mag[i] = mag_sum[i][1+:INT8_W];
      half_out[i*INT8_W+:INT8_W] = s5_sign_r[i] ? -mag[i] : mag[i];

      // Distance of the 1/16 value from 16 mag, above it when bit 4 is clear
      half_step[i] = HALF_STEP_W'(s5_fine_r[i][QRES_W-1:0]) + 1'b1;
      step[i] = s5_fine_r[i][QRES_W] ? RES_STEP - half_step[i][1+:QRES_W] : half_step[i][1+:QRES_W];
      if (s5_fine_r[i][QRES_W] == s5_sign_r[i]) begin
        residual[i] = (step[i] > RES_MAX) ? RES_MAX : step[i];
      end else begin
        residual[i] = -step[i];
      end
      res_half_out[i*QRES_W+:QRES_W] = residual[i];
    end
  end

  // Stage 5, E4M3: leading one, round to nearest even and encode. The leading one
  // of a nonzero product sits at bit 10, 11 or 12 of the kept bits. A normal result
  // keeps four bits from it, and a subnormal one is placed by the exponent gap. A
  // carry out of the fraction moves up one binade, and a subnormal that rounds up
  // to 8 is the smallest normal. The clamp at 448 is left out because FP8_RECIP
  // never rounds an element above it.
  logic [     TOP_W-1:0] fp8_top    [ELEMS];
  logic [           1:0] lead_offset[ELEMS];
  logic                  fp8_normal [ELEMS];
  logic [     SUB_W-1:0] round_pos  [ELEMS];
  logic [ E4M3_FRAC_W:0] kept       [ELEMS];
  logic                  round_bit  [ELEMS];
  logic                  sticky     [ELEMS];
  logic                  round_up   [ELEMS];
  logic [       GAP_W:0] normal_exp [ELEMS];
  logic [E4M3_EXP_W-1:0] fp8_exp    [ELEMS];
  logic [  E4M3_N_W-1:0] fp8_n      [ELEMS];
  logic [    INT8_W-1:0] fp8_byte   [ELEMS];
  logic [    HALF_W-1:0] fp8_half;

  always_comb begin
    for (int i = 0; i < ELEMS; i++) begin
      fp8_top[i] = s5_fine_r[i][TOP_LSB+:TOP_W];
      if (s5_fine_r[i][FINE_W-1]) begin
        lead_offset[i] = 2'd2;
      end else if (s5_fine_r[i][FINE_W-2]) begin
        lead_offset[i] = 2'd1;
      end else begin
        lead_offset[i] = 2'd0;
      end
      fp8_normal[i] = s5_gap_r[i] <= LEAD_GAP_LIMIT + GAP_W'(lead_offset[i]);
      if (fp8_normal[i]) begin
        round_pos[i] = SUB_W'(lead_offset[i]);
      end else begin
        round_pos[i] = SUB_W'(s5_gap_r[i] - SUB_GAP_BASE);
      end

      kept[i] = (E4M3_FRAC_W + 1)'(fp8_top[i] >> round_pos[i] >> 1);
      round_bit[i] = fp8_top[i][round_pos[i]];
      sticky[i] = s5_sticky_r[i] || s5_fine_r[i][TOP_LSB-1:0] != '0 ||
          (fp8_top[i] & ((TOP_W'(1) << round_pos[i]) - 1'b1)) != '0;
      round_up[i] = round_bit[i] && (sticky[i] || kept[i][0]);
      normal_exp[i] = LEAD_EXP_BASE + (GAP_W + 1)'(lead_offset[i]) - (GAP_W + 1)'(s5_gap_r[i]);
      fp8_exp[i] = fp8_normal[i] ? normal_exp[i][E4M3_EXP_W-1:0] : E4M3_EXP_W'(1);

      fp8_n[i] = E4M3_N_W'(kept[i]) + E4M3_N_W'(round_up[i]);
      if (fp8_n[i] == '0) begin
        fp8_byte[i] = '0;
      end else if (fp8_n[i][E4M3_N_W-1]) begin
        fp8_byte[i] = {s5_sign_r[i], fp8_exp[i] + 1'b1, E4M3_FRAC_W'(0)};
      end else if (fp8_n[i][E4M3_FRAC_W]) begin
        fp8_byte[i] = {s5_sign_r[i], fp8_exp[i], fp8_n[i][E4M3_FRAC_W-1:0]};
      end else begin
        fp8_byte[i] = {s5_sign_r[i], E4M3_EXP_W'(0), fp8_n[i][E4M3_FRAC_W-1:0]};
      end
      fp8_half[i*INT8_W+:INT8_W] = fp8_byte[i];
    end
  end

  // Stage 5, INT4: round to nearest even at bit 5 of the kept value and clamp to 7
  logic [INT4_WHOLE_W-1:0] int4_whole[ELEMS];
  logic                    int4_up   [ELEMS];
  logic [      INT4_W-1:0] int4_sum  [ELEMS];
  logic [      INT4_W-1:0] int4_mag  [ELEMS];
  logic [ INT4_WORD_W-1:0] int4_word;

  always_comb begin
    for (int i = 0; i < ELEMS; i++) begin
      int4_whole[i] = s5_fine_r[i][INT4_HALF_BIT+1+:INT4_WHOLE_W];
      int4_up[i] = s5_fine_r[i][INT4_HALF_BIT] && (int4_whole[i][0] || s5_sticky_r[i] ||
          s5_fine_r[i][INT4_HALF_BIT-1:0] != '0);
      int4_sum[i] = INT4_W'(int4_whole[i][INT4_W-2:0]) + INT4_W'(int4_up[i]);
      if (int4_whole[i][INT4_WHOLE_W-1:INT4_W-1] != '0 || int4_sum[i][INT4_W-1]) begin
        int4_mag[i] = INT4_MAX;
      end else begin
        int4_mag[i] = int4_sum[i];
      end
      int4_word[i*INT4_W+:INT4_W] = s5_sign_r[i] ? -int4_mag[i] : int4_mag[i];
    end
  end

  // Word leaving stage 5
  logic [HALF_W-1:0] out_half;

  assign out_half = s5_fp8_r ? fp8_half : half_out;

  // Earlier words wait here for the word that completes their beat: the even word of
  // an INT8 or FP8 beat, or the first three of the four words of an INT4 beat
  logic [     HALF_W-1:0] even_data_r;
  logic [ RES_HALF_W-1:0] even_res_r;
  logic [INT4_WORD_W-1:0] int4_third_r;
  logic [ AXI_DATA_W-1:0] beat_data;
  logic                   beat_done;

  assign beat_done = s5_valid_r && (s5_int4_r ? s5_index_r[1:0] == 2'b11 : s5_odd_r);
  assign beat_data = s5_int4_r ? {int4_word, int4_third_r, even_data_r} : {out_half, even_data_r};

  always_ff @(posedge i_clk) begin
    if (s5_valid_r && !s5_int4_r && !s5_odd_r) begin
      even_data_r <= out_half;
      even_res_r  <= res_half_out;
    end
    if (s5_valid_r && s5_int4_r) begin
      case (s5_index_r[1:0])
        2'd0: even_data_r[0+:INT4_WORD_W] <= int4_word;
        2'd1: even_data_r[INT4_WORD_W+:INT4_WORD_W] <= int4_word;
        2'd2: int4_third_r <= int4_word;
        default: begin
        end
      endcase
    end
  end

  // Sub-scales of the row, taken from the first word of each group
  logic [SUBSCALE_ROW_W-1:0] row_subscale_r;

  always_ff @(posedge i_clk) begin
    if (s5_valid_r && s5_int4_r && !s5_odd_r) begin
      if (s5_index_r == '0) begin
        row_subscale_r <= SUBSCALE_ROW_W'(s5_subscale_r);
      end else begin
        row_subscale_r[s5_index_r[WORD_INDEX_W-1:1]*SUBSCALE_W+:SUBSCALE_W] <= s5_subscale_r;
      end
    end
  end

  // Query beats
  assign o_q_beat_valid = beat_done && s5_q_fold_r;
  assign o_q_beat.data = {half_out, even_data_r};
  assign o_q_beat.residual = {res_half_out, even_res_r};
  assign o_q_beat.last = s5_last_r;
  assign o_q_beat.scale = '0;
  assign o_q_beat.subscale = '0;
  assign o_q_beat.q_mant = row_scale_r;
  assign o_q_beat.q_exp = expo_t'(row_q_exp_r);
  assign o_q_beat_tag = s5_tag_r;

  // Append FIFO
  logic [    AXI_DATA_W-1:0] fifo_data_r    [FIFO_DEPTH];
  logic                      fifo_last_r    [FIFO_DEPTH];
  logic [        BF16_W-1:0] fifo_scale_r   [FIFO_DEPTH];
  logic [SUBSCALE_ROW_W-1:0] fifo_subscale_r[FIFO_DEPTH];
  logic [    FIFO_PTR_W-1:0] fifo_head_r;
  logic [    FIFO_PTR_W-1:0] fifo_tail_r;
  logic [  FIFO_COUNT_W-1:0] fifo_count_r;
  logic                      beat_push;

  assign beat_push = beat_done && !s5_q_fold_r;
  assign beat_pop  = o_app_beat_valid && i_app_beat_ready;

  always_ff @(posedge i_clk) begin
    if (beat_push) begin
      fifo_data_r[fifo_tail_r] <= beat_data;
      fifo_last_r[fifo_tail_r] <= s5_last_r;
      fifo_scale_r[fifo_tail_r] <= row_scale_r;
      fifo_subscale_r[fifo_tail_r] <= s5_int4_r ? row_subscale_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      if (beat_push) begin
        fifo_tail_r <= (fifo_tail_r == FIFO_LAST) ? '0 : fifo_tail_r + 1'b1;
      end
      if (beat_pop) begin
        fifo_head_r <= (fifo_head_r == FIFO_LAST) ? '0 : fifo_head_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(beat_push) - FIFO_COUNT_W'(beat_pop);
    end
  end

  assign o_app_beat_valid = fifo_count_r != '0;
  assign o_app_beat.data = fifo_data_r[fifo_head_r];
  assign o_app_beat.residual = '0;
  assign o_app_beat.last = fifo_last_r[fifo_head_r];
  assign o_app_beat.scale = fifo_scale_r[fifo_head_r];
  assign o_app_beat.subscale = fifo_subscale_r[fifo_head_r];
  assign o_app_beat.q_mant = '0;
  assign o_app_beat.q_exp = '0;

  // Assertions
`ifndef SYNTHESIS
  logic [EF_W:0] max_exponent_seen;

  always_comb begin
    max_exponent_seen = '0;
    for (int i = 0; i < ELEMS; i++) begin
      if (element_exponent[i] > row_exponent) begin
        max_exponent_seen = {1'b1, element_exponent[i]};
      end
    end
  end

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_app_beat_valid && !i_app_beat_ready |=> o_app_beat_valid && $stable(
      o_app_beat
  ))
  else $error("bmb_quant: append beat changed while stalled");

  logic half_waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_waiting_r <= 1'b0;
    end else if (s5_valid_r) begin
      half_waiting_r <= !s5_odd_r;
    end
  end

  a_beat_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_valid_r |-> s5_odd_r == half_waiting_r)
  else $error("bmb_quant: even and odd words of a beat out of turn");

  a_fp8_word_appended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_valid_r && s5_fp8_r |-> !s5_q_fold_r)
  else $error("bmb_quant: E4M3 word left stage 5 as a query word");

  a_query_not_fp8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_fire |-> !(i_req.q_fold && i_req.fp8))
  else $error("bmb_quant: query row requested as FP8");

  a_query_not_int4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_fire |-> !(i_req.int4 && (i_req.q_fold || i_req.fp8)))
  else $error("bmb_quant: INT4 row requested as a query or FP8 row");

  a_stage4_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3b_valid_r && s3_direct))
  else $error("bmb_quant: INT4 word and another word reached stage 4 together");

  a_group_below_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_ctl_r.pass2 && s3_ctl_r.int4 |-> group_max <= row_max_r)
  else $error("bmb_quant: group maximum above the row absmax");

  a_group_holding_absmax :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_ctl_r.pass2 && s3_ctl_r.int4 && group_max == row_max_r
      && group_exponent != '0 |-> subscale == SUBSCALE_W'(SUBSCALE_MAX))
  else $error("bmb_quant: group holding the absmax has sub-scale %0d", subscale);

  a_word_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_fire |-> (i_req.d128 ? i_req.word[2:0] == '0 : i_req.word[1:0] == '0))
  else $error("bmb_quant: row start word %0d is not aligned", i_req.word);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_push |-> fifo_count_r < FIFO_SIZE || beat_pop)
  else $error("bmb_quant: output FIFO overflow");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credit_r) + 32'(fifo_count_r) <= FIFO_DEPTH)
  else $error("bmb_quant: credit %0d and count %0d above the FIFO depth", credit_r, fifo_count_r);

  a_row_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_ctl_r.pass2 |-> !max_exponent_seen[EF_W])
  else $error("bmb_quant: second pass found an element above the row absmax");

  for (genvar i = 0; i < ELEMS; i++) begin : g_check
    a_mag_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s5_valid_r && !s5_fp8_r |-> mag_sum[i][MAG_SUM_W-1:INT8_W] == '0)
    else $error("bmb_quant: element %0d rounds above 127", i);

    a_int4_below_clamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s5_valid_r && s5_int4_r |-> int4_mag[i] == int4_sum[i])
    else $error("bmb_quant: element %0d rounds above 7", i);

    a_fp8_exp_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s5_valid_r && s5_fp8_r && fp8_normal[i] |-> normal_exp[i] inside {[1 : 15]})
    else $error("bmb_quant: element %0d has E4M3 exponent %0d", i, normal_exp[i]);

    a_fp8_no_carry_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s5_valid_r && s5_fp8_r && fp8_n[i][E4M3_N_W-1] |-> fp8_exp[i] != '1)
    else $error("bmb_quant: element %0d rounds above the top binade", i);

    a_fp8_byte_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s5_valid_r && s5_fp8_r |-> !(fp8_byte[i] inside {8'h7F, 8'hFF, 8'h80}))
    else $error("bmb_quant: element %0d encodes as E4M3 byte %02h", i, fp8_byte[i]);
  end

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release_valid |=> !o_release_valid)
  else $error("bmb_quant: back-to-back slot release");

  // qload arbitrates its two requesters again every cycle, so only the valid is held
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !o_req_ready |=> i_req_valid)
  else $error("bmb_quant: row request dropped while waiting");
`endif

endmodule
