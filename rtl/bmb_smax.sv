// Softmax unit. The control sub-module takes each page command, fetches the page's K
// and V scales with the token exponents of an FP8 page, and issues the tile's rows of
// scores from the mac score bank, four scores a cycle, into the score, row, exp and P
// lanes. It keeps the P rows in the page's bank of the P buffers and streams the row
// states to norm at the end of a tile. A scoring page goes through the score lanes only,
// and the candidate stage sends bmb_topk one candidate a cycle, the largest key of each
// summary entry over the tile's rows.
module bmb_smax
  import bmb_pkg::*;
  import bmb_smax_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    // sched
    input  logic                                                    i_cmd_valid,
    output logic                                                    o_cmd_ready,
    input  smax_cmd_t                                               i_cmd,
    input  logic                                                    i_vslot_valid,
    output logic                                                    o_vslot_ready,
    input  slot_t                                                   i_vslot,
    // mac scores
    input  logic       [            1:0]                            i_score_full,
    output logic                                                    o_score_rd_valid,
    output logic                                                    o_score_rd_bank,
    output row_t                                                    o_score_rd_row,
    input  logic       [SCORE_ROW_W-1:0]                            i_score_rd_data,
    output logic                                                    o_score_release_valid,
    output logic                                                    o_score_release_bank,
    // mac P rows
    output logic       [            1:0]                            o_p_full,
    input  logic                                                    i_p_rd_valid,
    input  logic                                                    i_p_rd_buf,
    input  row_t                                                    i_p_rd_row,
    output p_row_t                                                  o_p_rd_data,
    input  logic                                                    i_p_release_valid,
    input  logic                                                    i_p_release_buf,
    input  logic                                                    i_qbuf_marker_valid,
    // qload
    input  logic       [            1:0]                            i_qbuf_ready,
    input  logic       [            1:0][MAX_ROWS-1:0][QMANT_W-1:0] i_qscale_mant,
    input  expo_t      [            1:0][MAX_ROWS-1:0]              i_qscale_exp,
    output logic                                                    o_qbuf_release_valid,
    output logic                                                    o_qbuf_release_buf,
    // kvbuf
    output logic                                                    o_scale_rd_valid,
    output word_addr_t                                              o_scale_rd_word,
    input  logic                                                    i_scale_rd_grant,
    input  logic       [ AXI_DATA_W-1:0]                            i_scale_rd_data,
    input  logic       [  NUM_SLOTS-1:0]                            i_slot_ready,
    output logic                                                    o_exp_rd_valid,
    output slot_t                                                   o_exp_rd_slot,
    output logic                                                    o_exp_rd_d128,
    output logic                                                    o_exp_rd_v,
    input  kv_exp_t    [PAGE_TOKENS-1:0]                            i_exp_rd_data,
    output logic                                                    o_release_valid,
    output slot_t                                                   o_release_slot,
    // norm
    output logic                                                    o_row_valid,
    input  logic                                                    i_row_ready,
    output row_state_t                                              o_row,
    // topk
    output logic                                                    o_cand_valid,
    input  logic                                                    i_cand_ready,
    output cand_t                                                   o_cand
);

  // Pipeline links
  logic                                                        grp_valid;
  smax_grp_t                                                   grp;
  logic        [          QMANT_W-1:0]                         qmant;
  expo_t                                                       qexp;
  logic        [SMAX_LANES*BF16_W-1:0]                         kscale;
  exp_off_t    [       SMAX_LANES-1:0]                         kexp_off;
  logic        [                  1:0][PAGE_TOKENS*BF16_W-1:0] vscale;
  exp_off_t    [                  1:0][       PAGE_TOKENS-1:0] vexp_off;
  logic                                                        score_valid;
  logic                                                        key_valid;
  smax_grp_t                                                   score_grp;
  score_t      [       SMAX_LANES-1:0]                         score;
  expo_t                                                       row_max;
  logic                                                        rowsum_valid;
  row_t                                                        rowsum_row;
  logic        [     ROWSUM_ROW_W-1:0]                         rowsum;
  logic                                                        vfold_valid;
  smax_grp_t                                                   vfold_grp;
  logic        [       SMAX_LANES-1:0][       VFOLD_TOP_W-1:0] vfold_top;
  expo_t       [       SMAX_LANES-1:0]                         vfold_exp;
  logic        [       SMAX_LANES-1:0]                         vfold_live;
  expo_t                                                       block_max;
  logic                                                        block_live;
  logic                                                        pw_valid;
  smax_grp_t                                                   pw_grp;
  logic        [       SMAX_LANES-1:0][               P_W-1:0] pw_data;
  logic                                                        acc_valid;
  smax_grp_t                                                   acc_grp;
  logic        [           PSUM_W-1:0]                         acc_psum;
  expo_t                                                       acc_block_max;
  logic                                                        acc_block_live;
  logic                                                        ctl_valid;
  smax_grp_t                                                   ctl_grp;
  logic                                                        ctl_clear;
  logic        [      OLD_SHIFT_W-1:0]                         ctl_old_shift;
  logic signed [     PART_SHIFT_W-1:0]                         ctl_part_shift;
  logic                                                        state_read;
  row_t                                                        state_row;
  row_state_t                                                  state;
  logic                                                        claim_valid;
  cand_claim_t                                                 claim;
  logic                                                        slot_free;

  // Commands, issue, P buffers and the row stream
  bmb_smax_ctrl u_ctrl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_valid          (i_cmd_valid),
      .o_cmd_ready          (o_cmd_ready),
      .i_cmd                (i_cmd),
      .i_vslot_valid        (i_vslot_valid),
      .o_vslot_ready        (o_vslot_ready),
      .i_vslot              (i_vslot),
      .i_score_full         (i_score_full),
      .o_score_rd_valid     (o_score_rd_valid),
      .o_score_rd_bank      (o_score_rd_bank),
      .o_score_rd_row       (o_score_rd_row),
      .o_score_release_valid(o_score_release_valid),
      .o_score_release_bank (o_score_release_bank),
      .o_p_full             (o_p_full),
      .i_p_rd_valid         (i_p_rd_valid),
      .i_p_rd_buf           (i_p_rd_buf),
      .i_p_rd_row           (i_p_rd_row),
      .o_p_rd_data          (o_p_rd_data),
      .i_p_release_valid    (i_p_release_valid),
      .i_p_release_buf      (i_p_release_buf),
      .i_qbuf_marker_valid  (i_qbuf_marker_valid),
      .i_qbuf_ready         (i_qbuf_ready),
      .i_qscale_mant        (i_qscale_mant),
      .i_qscale_exp         (i_qscale_exp),
      .o_qbuf_release_valid (o_qbuf_release_valid),
      .o_qbuf_release_buf   (o_qbuf_release_buf),
      .o_scale_rd_valid     (o_scale_rd_valid),
      .o_scale_rd_word      (o_scale_rd_word),
      .i_scale_rd_grant     (i_scale_rd_grant),
      .i_scale_rd_data      (i_scale_rd_data),
      .i_slot_ready         (i_slot_ready),
      .o_exp_rd_valid       (o_exp_rd_valid),
      .o_exp_rd_slot        (o_exp_rd_slot),
      .o_exp_rd_d128        (o_exp_rd_d128),
      .o_exp_rd_v           (o_exp_rd_v),
      .i_exp_rd_data        (i_exp_rd_data),
      .o_release_valid      (o_release_valid),
      .o_release_slot       (o_release_slot),
      .o_row_valid          (o_row_valid),
      .i_row_ready          (i_row_ready),
      .o_row                (o_row),
      .o_grp_valid          (grp_valid),
      .o_grp                (grp),
      .o_qmant              (qmant),
      .o_qexp               (qexp),
      .o_kscale             (kscale),
      .o_kexp_off           (kexp_off),
      .o_vscale             (vscale),
      .o_vexp_off           (vexp_off),
      .o_claim_valid        (claim_valid),
      .o_claim              (claim),
      .i_slot_free          (slot_free),
      .i_pw_valid           (pw_valid),
      .i_pw_grp             (pw_grp),
      .i_pw_data            (pw_data),
      .i_ctl_valid          (ctl_valid),
      .i_ctl_grp            (ctl_grp),
      .i_ctl_clear          (ctl_clear),
      .i_ctl_old_shift      (ctl_old_shift),
      .i_ctl_part_shift     (ctl_part_shift),
      .o_state_read         (state_read),
      .o_state_row          (state_row),
      .i_state              (state)
  );

  // Pipeline
  bmb_smax_score u_score (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (grp_valid),
      .i_grp      (grp),
      .i_score_row(i_score_rd_data),
      .i_qmant    (qmant),
      .i_qexp     (qexp),
      .i_kscale   (kscale),
      .i_kexp_off (kexp_off),
      .o_valid    (score_valid),
      .o_key_valid(key_valid),
      .o_grp      (score_grp),
      .o_score    (score)
  );

  bmb_smax_row u_row (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (score_valid),
      .i_grp           (score_grp),
      .i_score         (score),
      .o_row_max       (row_max),
      .i_rowsum_valid  (rowsum_valid),
      .i_rowsum_row    (rowsum_row),
      .i_rowsum        (rowsum),
      .i_acc_valid     (acc_valid),
      .i_acc_grp       (acc_grp),
      .i_psum          (acc_psum),
      .i_block_max     (acc_block_max),
      .i_block_live    (acc_block_live),
      .o_ctl_valid     (ctl_valid),
      .o_ctl_grp       (ctl_grp),
      .o_ctl_clear     (ctl_clear),
      .o_ctl_old_shift (ctl_old_shift),
      .o_ctl_part_shift(ctl_part_shift),
      .i_state_read    (state_read),
      .i_state_row     (state_row),
      .o_state         (state)
  );

  bmb_smax_exp u_exp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (score_valid),
      .i_grp         (score_grp),
      .i_score       (score),
      .i_row_max     (row_max),
      .i_vscale      (vscale),
      .i_vexp_off    (vexp_off),
      .o_rowsum_valid(rowsum_valid),
      .o_rowsum_row  (rowsum_row),
      .o_rowsum      (rowsum),
      .o_valid       (vfold_valid),
      .o_grp         (vfold_grp),
      .o_vfold_top   (vfold_top),
      .o_vfold_exp   (vfold_exp),
      .o_vfold_live  (vfold_live),
      .o_block_max   (block_max),
      .o_block_live  (block_live)
  );

  bmb_smax_pquant u_pquant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (vfold_valid),
      .i_grp           (vfold_grp),
      .i_vfold_top     (vfold_top),
      .i_vfold_exp     (vfold_exp),
      .i_vfold_live    (vfold_live),
      .i_block_max     (block_max),
      .i_block_live    (block_live),
      .o_pw_valid      (pw_valid),
      .o_pw_grp        (pw_grp),
      .o_pw_data       (pw_data),
      .o_row_valid     (acc_valid),
      .o_row_grp       (acc_grp),
      .o_row_psum      (acc_psum),
      .o_row_block_max (acc_block_max),
      .o_row_block_live(acc_block_live)
  );

  bmb_smax_cand u_cand (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_claim_valid(claim_valid),
      .i_claim      (claim),
      .o_slot_free  (slot_free),
      .i_valid      (key_valid),
      .i_grp        (score_grp),
      .i_score      (score),
      .o_cand_valid (o_cand_valid),
      .i_cand_ready (i_cand_ready),
      .o_cand       (o_cand)
  );

  // Assertions
`ifndef SYNTHESIS
  // Row state, P rows and accumulator control are made only from softmax groups
  a_score_lanes_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(score_valid && score_grp.score) && !(vfold_valid && vfold_grp.score) &&
      !(acc_valid && acc_grp.score) && !(ctl_valid && ctl_grp.score))
  else $error("bmb_smax: scores of a scoring page reached the softmax lanes");

  a_key_scoring_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) key_valid |-> score_grp.score)
  else $error("bmb_smax: softmax scores sent to the candidate stage");

  topk_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_cand_valid && !i_cand_ready && !o_cand.last);
`endif

endmodule
