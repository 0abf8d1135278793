// QK and PV engine. This level holds only the sub-modules and their wiring: the
// phase controller, the load decoder, the MAC array, the two partial-score banks and
// the accumulator file. QK holds K stationary and broadcasts each Q row and its residual row, and
// sums each slice into a score bank for smax. PV holds V stationary, broadcasts P
// rows twice over and folds each row into the accumulators.
module bmb_mac
  import bmb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // sched
    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  mac_cmd_t                     i_cmd,
    // kvbuf
    output logic                         o_load_valid,
    output slot_t                        o_load_slot,
    output word_addr_t                   o_load_word,
    output logic                         o_load_d128,
    input  logic       [ AXI_DATA_W-1:0] i_load_data,
    input  kv_exp_pair_t                 i_load_exp,
    input  logic       [  NUM_SLOTS-1:0] i_slot_ready,
    output logic                         o_release_valid,
    output slot_t                        o_release_slot,
    // qload
    output logic                         o_qbuf_rd_valid,
    output logic                         o_qbuf_rd_buf,
    output word_addr_t                   o_qbuf_rd_word,
    input  logic       [ AXI_DATA_W-1:0] i_qbuf_rd_data,
    input  logic       [            1:0] i_qbuf_ready,
    output logic                         o_qres_rd_valid,
    output logic                         o_qres_rd_buf,
    output row_t                         o_qres_rd_row,
    output logic       [            1:0] o_qres_rd_slice,
    input  logic       [QRES_BEAT_W-1:0] i_qres_rd_data,
    // smax
    output logic                         o_qbuf_marker_valid,
    output logic       [            1:0] o_score_full,
    input  logic                         i_score_rd_valid,
    input  logic                         i_score_rd_bank,
    input  row_t                         i_score_rd_row,
    output logic       [SCORE_ROW_W-1:0] o_score_rd_data,
    input  logic                         i_score_release_valid,
    input  logic                         i_score_release_bank,
    input  logic       [            1:0] i_p_full,
    output logic                         o_p_rd_valid,
    output logic                         o_p_rd_buf,
    output row_t                         o_p_rd_row,
    input  p_row_t                       i_p_rd_data,
    output logic                         o_p_release_valid,
    output logic                         o_p_release_buf,
    // norm
    output logic                         o_acc_tile_done_valid,
    input  logic                         i_acc_rd_valid,
    output logic                         o_acc_rd_ready,
    input  word_addr_t                   i_acc_rd_word,
    output logic                         o_acc_rd_data_valid,
    output logic       [ ACC_WORD_W-1:0] o_acc_rd_data,
    input  logic                         i_acc_release_valid,
    input  logic                         i_acc_release_half,
    input  logic                         i_acc_release_full
);

  localparam int PART_W = 20;
  localparam int LANE_SUM_W = PART_W + 2;
  localparam int GROUP_INDEX_W = $clog2(AXI_DATA_W / SUBSCALE_W);

  logic                                           dec_valid;
  logic                                           dec_fp8;
  logic                                           dec_int4;
  logic                                           dec_v;
  logic                                           dec_d128;
  logic                                           dec_half;
  logic       [GROUP_INDEX_W-1:0]                 dec_group;
  logic                                           dec_subscale_load;
  logic                                           dec_out_valid;
  logic       [  STAT_BEAT_W-1:0]                 dec_data;
  logic                                           array_load_valid;
  logic                                           array_load_transpose;
  logic       [$clog2(LANES)-1:0]                 array_load_index;
  logic                                           array_swap;
  logic                                           array_qk;
  logic                                           array_residual;
  logic       [        LANES-1:0][LANE_SUM_W-1:0] sum_lo;
  logic       [        LANES-1:0][    PART_W-1:0] sum_hi;
  logic                                           score_valid;
  logic                                           score_first;
  logic                                           score_residual;
  logic                                           score_bank;
  row_t                                           score_row;
  logic                                           acc_valid;
  word_addr_t                                     acc_word;
  logic                                           acc_clear;
  logic       [  OLD_SHIFT_W-1:0]                 acc_old_shift;
  logic       [ PART_SHIFT_W-1:0]                 acc_part_shift;
  logic                                           acc_tile_done;

  bmb_mac_ctrl u_ctrl (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cmd_valid           (i_cmd_valid),
      .o_cmd_ready           (o_cmd_ready),
      .i_cmd                 (i_cmd),
      .o_load_valid          (o_load_valid),
      .o_load_slot           (o_load_slot),
      .o_load_word           (o_load_word),
      .o_load_d128           (o_load_d128),
      .i_slot_ready          (i_slot_ready),
      .o_release_valid       (o_release_valid),
      .o_release_slot        (o_release_slot),
      .o_dec_valid           (dec_valid),
      .o_dec_fp8             (dec_fp8),
      .o_dec_int4            (dec_int4),
      .o_dec_v               (dec_v),
      .o_dec_d128            (dec_d128),
      .o_dec_half            (dec_half),
      .o_dec_group           (dec_group),
      .o_dec_subscale_load   (dec_subscale_load),
      .o_array_load_valid    (array_load_valid),
      .o_array_load_transpose(array_load_transpose),
      .o_array_load_index    (array_load_index),
      .o_array_swap          (array_swap),
      .o_array_qk            (array_qk),
      .o_array_residual      (array_residual),
      .o_qbuf_rd_valid       (o_qbuf_rd_valid),
      .o_qbuf_rd_buf         (o_qbuf_rd_buf),
      .o_qbuf_rd_word        (o_qbuf_rd_word),
      .i_qbuf_ready          (i_qbuf_ready),
      .o_qbuf_marker_valid   (o_qbuf_marker_valid),
      .o_qres_rd_valid       (o_qres_rd_valid),
      .o_qres_rd_buf         (o_qres_rd_buf),
      .o_qres_rd_row         (o_qres_rd_row),
      .o_qres_rd_slice       (o_qres_rd_slice),
      .i_p_full              (i_p_full),
      .o_p_rd_valid          (o_p_rd_valid),
      .o_p_rd_buf            (o_p_rd_buf),
      .o_p_rd_row            (o_p_rd_row),
      .i_p_clear             (i_p_rd_data.clear),
      .i_p_old_shift         (i_p_rd_data.old_shift),
      .i_p_part_shift        (i_p_rd_data.part_shift),
      .o_p_release_valid     (o_p_release_valid),
      .o_p_release_buf       (o_p_release_buf),
      .o_score_full          (o_score_full),
      .i_score_release_valid (i_score_release_valid),
      .i_score_release_bank  (i_score_release_bank),
      .o_score_valid         (score_valid),
      .o_score_first         (score_first),
      .o_score_residual      (score_residual),
      .o_score_bank          (score_bank),
      .o_score_row           (score_row),
      .o_acc_valid           (acc_valid),
      .o_acc_word            (acc_word),
      .o_acc_clear           (acc_clear),
      .o_acc_old_shift       (acc_old_shift),
      .o_acc_part_shift      (acc_part_shift),
      .o_acc_tile_done       (acc_tile_done),
      .o_acc_rd_ready        (o_acc_rd_ready),
      .i_acc_release_valid   (i_acc_release_valid),
      .i_acc_release_half    (i_acc_release_half),
      .i_acc_release_full    (i_acc_release_full)
  );

  bmb_kvdec u_kvdec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (dec_valid),
      .i_fp8          (dec_fp8),
      .i_int4         (dec_int4),
      .i_v            (dec_v),
      .i_d128         (dec_d128),
      .i_half         (dec_half),
      .i_group        (dec_group),
      .i_subscale_load(dec_subscale_load),
      .i_exp          (i_load_exp),
      .i_data         (i_load_data),
      .o_valid        (dec_out_valid),
      .o_data         (dec_data)
  );

  bmb_mac_array u_array (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_load_valid    (array_load_valid),
      .i_load_transpose(array_load_transpose),
      .i_load_index    (array_load_index),
      .i_load_data     (dec_data),
      .i_swap          (array_swap),
      .i_qk            (array_qk),
      .i_residual      (array_residual),
      .i_q_data        (i_qbuf_rd_data),
      .i_residual_data (i_qres_rd_data),
      .i_p_data        (i_p_rd_data.p),
      .o_sum_lo        (sum_lo),
      .o_sum_hi        (sum_hi)
  );

  bmb_mac_score u_score (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (score_valid),
      .i_first   (score_first),
      .i_residual(score_residual),
      .i_bank    (score_bank),
      .i_row     (score_row),
      .i_lane_sum(sum_lo),
      .i_rd_valid(i_score_rd_valid),
      .i_rd_bank (i_score_rd_bank),
      .i_rd_row  (i_score_rd_row),
      .o_rd_data (o_score_rd_data)
  );

  bmb_mac_acc u_acc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (acc_valid),
      .i_word         (acc_word),
      .i_clear        (acc_clear),
      .i_old_shift    (acc_old_shift),
      .i_part_shift   (acc_part_shift),
      .i_tile_done    (acc_tile_done),
      .i_sum_lo       (sum_lo),
      .i_sum_hi       (sum_hi),
      .o_tile_done    (o_acc_tile_done_valid),
      .i_rd_valid     (i_acc_rd_valid),
      .i_rd_word      (i_acc_rd_word),
      .o_rd_data_valid(o_acc_rd_data_valid),
      .o_rd_data      (o_acc_rd_data)
  );

  // Assertions
`ifndef SYNTHESIS
  a_score_read_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_score_rd_valid |-> o_score_full[i_score_rd_bank])
  else $error("bmb_mac: smax reads score bank %0d before it is full", i_score_rd_bank);

  a_kvdec_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_out_valid == array_load_valid)
  else $error("bmb_mac: decoded beat and array load out of step");

  a_acc_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acc_tile_done_valid |=> !o_acc_tile_done_valid)
  else $error("bmb_mac: tile done held for two cycles");

  a_acc_read_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_acc_rd_data_valid == $past(
      i_acc_rd_valid && o_acc_rd_ready
  ))
  else $error("bmb_mac: accumulator read data out of step with the ready");
`endif

endmodule
