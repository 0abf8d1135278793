// Normalization unit. It turns each tile's row states from bmb_smax into row factors,
// scales the tile's accumulator words from bmb_mac to BF16 and writes the rows and then
// their log-sum-exp values as bursts through bmb_wdma. This level only connects
// bmb_norm_ctrl and the two pipelines, so each of the three can be laid out alone.
module bmb_norm
  import bmb_pkg::*;
  import bmb_norm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // sched
    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  norm_cmd_t                    i_cmd,
    input  logic       [QUEUE_DEPTH-1:0] i_abort,
    // smax
    input  logic                         i_row_valid,
    output logic                         o_row_ready,
    input  row_state_t                   i_row,
    // mac
    input  logic                         i_acc_tile_done_valid,
    output logic                         o_acc_rd_valid,
    input  logic                         i_acc_rd_ready,
    output word_addr_t                   o_acc_rd_word,
    input  logic                         i_acc_rd_data_valid,
    input  logic       [ ACC_WORD_W-1:0] i_acc_rd_data,
    output logic                         o_acc_release_valid,
    output logic                         o_acc_release_half,
    output logic                         o_acc_release_full,
    // wdma
    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output wr_req_t                      o_wr_req,
    output logic                         o_wr_beat_valid,
    input  logic                         i_wr_beat_ready,
    output wr_beat_t                     o_wr_beat,
    // cmdq
    output logic                         o_done_valid,
    output qid_t                         o_done_qid
);

  logic                                    recip_in_valid;
  row_t                                    recip_in_row;
  row_state_t                              recip_in_state;
  logic                                    recip_valid;
  row_t                                    recip_row;
  norm_row_t                               recip_factors;
  logic                                    lane_advance;
  logic                                    lane_valid;
  logic       [NORM_LANES-1:0][ ACC_W-1:0] lane_acc;
  logic                                    lane_zero;
  logic       [   RECIP_W-1:0]             lane_recip;
  norm_expo_t                              lane_scale_exp;
  logic                                    out_valid;
  logic       [NORM_LANES-1:0][BF16_W-1:0] out_bf16;

  bmb_norm_ctrl u_ctrl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_valid          (i_cmd_valid),
      .o_cmd_ready          (o_cmd_ready),
      .i_cmd                (i_cmd),
      .i_abort              (i_abort),
      .i_row_valid          (i_row_valid),
      .o_row_ready          (o_row_ready),
      .i_row                (i_row),
      .o_recip_valid        (recip_in_valid),
      .o_recip_row          (recip_in_row),
      .o_recip_state        (recip_in_state),
      .i_recip_valid        (recip_valid),
      .i_recip_row          (recip_row),
      .i_recip_factors      (recip_factors),
      .o_lane_advance       (lane_advance),
      .o_lane_valid         (lane_valid),
      .o_lane_acc           (lane_acc),
      .o_lane_zero          (lane_zero),
      .o_lane_recip         (lane_recip),
      .o_lane_scale_exp     (lane_scale_exp),
      .i_lane_valid         (out_valid),
      .i_lane_bf16          (out_bf16),
      .i_acc_tile_done_valid(i_acc_tile_done_valid),
      .o_acc_rd_valid       (o_acc_rd_valid),
      .i_acc_rd_ready       (i_acc_rd_ready),
      .o_acc_rd_word        (o_acc_rd_word),
      .i_acc_rd_data_valid  (i_acc_rd_data_valid),
      .i_acc_rd_data        (i_acc_rd_data),
      .o_acc_release_valid  (o_acc_release_valid),
      .o_acc_release_half   (o_acc_release_half),
      .o_acc_release_full   (o_acc_release_full),
      .o_wr_req_valid       (o_wr_req_valid),
      .i_wr_req_ready       (i_wr_req_ready),
      .o_wr_req             (o_wr_req),
      .o_wr_beat_valid      (o_wr_beat_valid),
      .i_wr_beat_ready      (i_wr_beat_ready),
      .o_wr_beat            (o_wr_beat),
      .o_done_valid         (o_done_valid),
      .o_done_qid           (o_done_qid)
  );

  bmb_norm_recip u_recip (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (recip_in_valid),
      .i_row    (recip_in_row),
      .i_state  (recip_in_state),
      .o_valid  (recip_valid),
      .o_row    (recip_row),
      .o_factors(recip_factors)
  );

  bmb_norm_lanes u_lanes (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_advance  (lane_advance),
      .i_valid    (lane_valid),
      .i_acc      (lane_acc),
      .i_zero     (lane_zero),
      .i_recip    (lane_recip),
      .i_scale_exp(lane_scale_exp),
      .o_valid    (out_valid),
      .o_bf16     (out_bf16)
  );

endmodule
