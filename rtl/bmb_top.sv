// Bamburgh-ATTN paged-KV-cache attention engine
module bmb_top
  import bmb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,

    // APB slave
    input  logic                      i_psel,
    input  logic                      i_penable,
    input  logic                      i_pwrite,
    input  logic [    APB_ADDR_W-1:0] i_paddr,
    input  logic [    APB_DATA_W-1:0] i_pwdata,
    output logic [    APB_DATA_W-1:0] o_prdata,
    output logic                      o_pready,
    output logic                      o_pslverr,

    // AXI4 read master
    output logic                      o_arvalid,
    input  logic                      i_arready,
    output logic [      AXI_ID_W-1:0] o_arid,
    output logic [    AXI_ADDR_W-1:0] o_araddr,
    output logic [     AXI_LEN_W-1:0] o_arlen,
    output logic [               2:0] o_arsize,
    output logic [               1:0] o_arburst,
    input  logic                      i_rvalid,
    output logic                      o_rready,
    input  logic [      AXI_ID_W-1:0] i_rid,
    input  logic [    AXI_DATA_W-1:0] i_rdata,
    input  logic [               1:0] i_rresp,
    input  logic                      i_rlast,

    // AXI4 write master
    output logic                      o_awvalid,
    input  logic                      i_awready,
    output logic [      AXI_ID_W-1:0] o_awid,
    output logic [    AXI_ADDR_W-1:0] o_awaddr,
    output logic [     AXI_LEN_W-1:0] o_awlen,
    output logic [               2:0] o_awsize,
    output logic [               1:0] o_awburst,
    output logic                      o_wvalid,
    input  logic                      i_wready,
    output logic [    AXI_DATA_W-1:0] o_wdata,
    output logic [    AXI_STRB_W-1:0] o_wstrb,
    output logic                      o_wlast,
    input  logic                      i_bvalid,
    output logic                      o_bready,
    input  logic [      AXI_ID_W-1:0] i_bid,
    input  logic [               1:0] i_bresp,

    output logic                      o_irq
);

  // csr <-> cmdq
  logic                  enable;
  addr_t                 ring_base;
  logic [          15:0] ring_mask;
  logic [          15:0] ring_tail;
  logic [          15:0] ring_head;
  addr_t                 cpl_base;
  logic [          15:0] cpl_mask;
  logic [          15:0] cpl_head;
  logic [          15:0] cpl_tail;
  logic                  cpl_event;
  logic                  seq_abort_event;
  logic                  fetch_error;
  logic                  idle;
  logic                  host_abort_probe;
  logic                  host_abort_valid;
  logic                  host_abort_clear;
  logic [          15:0] host_abort_seq;
  logic                  host_abort_present;
  logic                  host_abort_full;
  logic [           4:0] host_abort_count;
  logic                  err_clear;
  logic                  err_valid;
  logic [           3:0] err_code;
  logic [          15:0] err_seq;
  logic [          15:0] err_index;

  // abort flags and read errors
  logic [QUEUE_DEPTH-1:0] abort;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older;
  logic                  rd_error_valid;
  qid_t                  rd_error_qid;

  // read requests
  logic                  cmdq_rd_req_valid;
  logic                  cmdq_rd_req_ready;
  rd_req_t               cmdq_rd_req;
  logic                  walk_rd_req_valid;
  logic                  walk_rd_req_ready;
  rd_req_t               walk_rd_req;
  logic                  sched_rd_req_valid;
  logic                  sched_rd_req_ready;
  rd_req_t               sched_rd_req;
  logic [QUEUE_DEPTH-1:0] rd_busy;
  logic [QUEUE_DEPTH-1:0] rd_pending;
  logic [QUEUE_DEPTH-1:0] walk_busy;

  // read data steering
  logic                  slot_wr_valid;
  slot_t                 slot_wr_slot;
  word_addr_t            slot_wr_word;
  logic [AXI_DATA_W-1:0] slot_wr_data;
  logic                  scale_wr_valid;
  word_addr_t            scale_wr_word;
  logic [AXI_DATA_W-1:0] scale_wr_data;
  logic                  burst_done_valid;
  slot_t                 burst_done_slot;
  logic                  burst_done_error;
  logic                  desc_beat_valid;
  qid_t                  desc_beat_qid;
  logic                  desc_beat_word;
  logic [AXI_DATA_W-1:0] desc_beat_data;
  logic                  desc_done_valid;
  qid_t                  desc_done_qid;
  logic                  desc_done_error;
  logic                  walk_beat_valid;
  logic [           1:0] walk_beat_line;
  word_addr_t            walk_beat_word;
  logic [AXI_DATA_W-1:0] walk_beat_data;
  logic                  walk_done_valid;
  logic [           1:0] walk_done_line;
  logic                  walk_done_error;

  // cmdq <-> sched
  logic                  desc_valid;
  logic                  desc_ready;
  desc_cmd_t             desc_cmd;
  logic                  status_valid;
  qid_t                  status_qid;
  status_e               status;
  logic [QUEUE_DEPTH-1:0] queue_valid;
  qid_t                  queue_head;
  logic                  retire_valid;
  qid_t                  retire_qid;

  // slot pool
  logic                  alloc_valid;
  logic                  alloc_ready;
  logic [SLOT_USERS_W-1:0] alloc_users;
  logic [SLOT_BURSTS_W-1:0] alloc_bursts;
  slot_t                 alloc_slot;
  logic [ NUM_SLOTS-1:0] slot_ready;
  logic                  load_valid;
  slot_t                 load_slot;
  word_addr_t            load_word;
  logic                  load_d128;
  logic [AXI_DATA_W-1:0] load_data;
  kv_exp_pair_t          load_exp;
  logic                  exp_rd_valid;
  slot_t                 exp_rd_slot;
  logic                  exp_rd_d128;
  logic                  exp_rd_v;
  kv_exp_t [PAGE_TOKENS-1:0] exp_rd_data;
  logic                  quant_rd_valid;
  slot_t                 quant_rd_slot;
  word_addr_t            quant_rd_word;
  logic [AXI_DATA_W-1:0] quant_rd_data;
  logic                  scale_rd_valid;
  word_addr_t            scale_rd_word;
  logic                  scale_rd_grant;
  logic [AXI_DATA_W-1:0] scale_rd_data;
  logic                  desc_rd_valid;
  word_addr_t            desc_rd_word;
  logic                  desc_rd_grant;
  logic [AXI_DATA_W-1:0] desc_rd_data;
  logic                  mac_release_valid;
  slot_t                 mac_release_slot;
  logic                  smax_release_valid;
  slot_t                 smax_release_slot;
  logic                  quant_release_valid;
  slot_t                 quant_release_slot;

  // block-table walker
  logic                  job_valid;
  logic                  job_ready;
  walk_job_t             job;
  logic                  xlat_valid;
  logic                  xlat_ready;
  walk_xlat_t            xlat;

  // consumer commands
  logic                  qload_cmd_valid;
  logic                  qload_cmd_ready;
  qload_cmd_t            qload_cmd;
  logic                  mac_cmd_valid;
  logic                  mac_cmd_ready;
  mac_cmd_t              mac_cmd;
  logic                  smax_cmd_valid;
  logic                  smax_cmd_ready;
  smax_cmd_t             smax_cmd;
  logic                  smax_vslot_valid;
  logic                  smax_vslot_ready;
  slot_t                 smax_vslot;
  logic                  norm_cmd_valid;
  logic                  norm_cmd_ready;
  norm_cmd_t             norm_cmd;
  logic                  kvapp_cmd_valid;
  logic                  kvapp_cmd_ready;
  kvapp_cmd_t            kvapp_cmd;
  logic [QUEUE_DEPTH-1:0] war_clear;

  // quantizer client
  logic                  app_req_valid;
  logic                  app_req_ready;
  quant_req_t            app_req;
  logic                  app_beat_valid;
  logic                  app_beat_ready;
  quant_beat_t           app_beat;

  // Q buffers
  logic                  qbuf_rd_valid;
  logic                  qbuf_rd_buf;
  word_addr_t            qbuf_rd_word;
  logic [AXI_DATA_W-1:0] qbuf_rd_data;
  logic [           1:0] qbuf_ready;
  logic [1:0][MAX_ROWS-1:0][QMANT_W-1:0] qscale_mant;
  expo_t [1:0][MAX_ROWS-1:0] qscale_exp;
  logic                  qbuf_release_valid;
  logic                  qbuf_release_buf;
  logic                  qbuf_marker_valid;
  logic                  qres_rd_valid;
  logic                  qres_rd_buf;
  row_t                  qres_rd_row;
  logic [           1:0] qres_rd_slice;
  logic [QRES_BEAT_W-1:0] qres_rd_data;

  // scores and P
  logic [           1:0] score_full;
  logic                  score_rd_valid;
  logic                  score_rd_bank;
  row_t                  score_rd_row;
  logic [SCORE_ROW_W-1:0] score_rd_data;
  logic                  score_release_valid;
  logic                  score_release_bank;
  logic [           1:0] p_full;
  logic                  p_rd_valid;
  logic                  p_rd_buf;
  row_t                  p_rd_row;
  p_row_t                p_rd_data;
  logic                  p_release_valid;
  logic                  p_release_buf;

  // sparse candidates and selections
  logic                  cand_valid;
  logic                  cand_ready;
  cand_t                 cand;
  logic                  sel_valid;
  logic                  sel_ready;
  selection_t            sel;

  // accumulators and row state
  logic                  acc_tile_done_valid;
  logic                  acc_rd_valid;
  logic                  acc_rd_ready;
  word_addr_t            acc_rd_word;
  logic                  acc_rd_data_valid;
  logic [ACC_WORD_W-1:0] acc_rd_data;
  logic                  acc_release_valid;
  logic                  acc_release_half;
  logic                  acc_release_full;
  logic                  row_valid;
  logic                  row_ready;
  row_state_t            row;

  // writes
  logic                  norm_wr_req_valid;
  logic                  norm_wr_req_ready;
  wr_req_t               norm_wr_req;
  logic                  norm_wr_beat_valid;
  logic                  norm_wr_beat_ready;
  wr_beat_t              norm_wr_beat;
  logic                  kvapp_wr_req_valid;
  logic                  kvapp_wr_req_ready;
  wr_req_t               kvapp_wr_req;
  logic                  kvapp_wr_beat_valid;
  logic                  kvapp_wr_beat_ready;
  wr_beat_t              kvapp_wr_beat;
  logic                  cmdq_wr_req_valid;
  logic                  cmdq_wr_req_ready;
  wr_req_t               cmdq_wr_req;
  logic                  cmdq_wr_beat_valid;
  logic                  cmdq_wr_beat_ready;
  wr_beat_t              cmdq_wr_beat;
  logic                  wr_resp_valid;
  wr_resp_t              wr_resp;
  logic [QUEUE_DEPTH-1:0] wr_busy;

  // descriptor completion
  logic                  norm_done_valid;
  qid_t                  norm_done_qid;
  logic                  kvapp_done_valid;
  qid_t                  kvapp_done_qid;

  // slot cancel and append withdraws
  logic                  cancel_valid;
  slot_t                 cancel_slot;
  logic [SLOT_BURSTS_W-1:0] cancel_bursts;
  logic                  withdraw_valid;
  logic [WR_TAG_W-1:0]   withdraw_tag;
  logic [bmb_sched_pkg::WITHDRAW_W-1:0] withdraw_count;

  bmb_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_enable      (enable),
      .o_ring_base   (ring_base),
      .o_ring_mask   (ring_mask),
      .o_ring_tail   (ring_tail),
      .i_ring_head   (ring_head),
      .o_cpl_base    (cpl_base),
      .o_cpl_mask    (cpl_mask),
      .o_cpl_head    (cpl_head),
      .i_cpl_tail    (cpl_tail),
      .i_cpl_event   (cpl_event),
      .i_seq_abort_event(seq_abort_event),
      .i_fetch_error (fetch_error),
      .i_idle        (idle),
      .o_abort_probe (host_abort_probe),
      .o_abort_valid (host_abort_valid),
      .o_abort_clear (host_abort_clear),
      .o_abort_seq   (host_abort_seq),
      .i_abort_present(host_abort_present),
      .i_abort_full  (host_abort_full),
      .i_abort_count (host_abort_count),
      .o_err_clear   (err_clear),
      .i_err_valid   (err_valid),
      .i_err_code    (err_code),
      .i_err_seq     (err_seq),
      .i_err_index   (err_index)
  );

  bmb_cmdq u_cmdq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (enable),
      .i_ring_base        (ring_base),
      .i_ring_mask        (ring_mask),
      .i_ring_tail        (ring_tail),
      .o_ring_head        (ring_head),
      .i_cpl_base         (cpl_base),
      .i_cpl_mask         (cpl_mask),
      .i_cpl_head         (cpl_head),
      .o_cpl_tail         (cpl_tail),
      .o_cpl_event        (cpl_event),
      .o_seq_abort_event  (seq_abort_event),
      .o_fetch_error      (fetch_error),
      .o_idle             (idle),
      .i_abort_probe      (host_abort_probe),
      .i_abort_valid      (host_abort_valid),
      .i_abort_clear      (host_abort_clear),
      .i_abort_seq        (host_abort_seq),
      .o_abort_present    (host_abort_present),
      .o_abort_full       (host_abort_full),
      .o_abort_count      (host_abort_count),
      .i_err_clear        (err_clear),
      .o_err_valid        (err_valid),
      .o_err_code         (err_code),
      .o_err_seq          (err_seq),
      .o_err_index        (err_index),
      .o_rd_req_valid     (cmdq_rd_req_valid),
      .i_rd_req_ready     (cmdq_rd_req_ready),
      .o_rd_req           (cmdq_rd_req),
      .i_desc_beat_valid  (desc_beat_valid),
      .i_desc_beat_qid    (desc_beat_qid),
      .i_desc_beat_word   (desc_beat_word),
      .i_desc_beat_data   (desc_beat_data),
      .i_desc_done_valid  (desc_done_valid),
      .i_desc_done_qid    (desc_done_qid),
      .i_desc_done_error  (desc_done_error),
      .i_rd_error_valid   (rd_error_valid),
      .i_rd_error_qid     (rd_error_qid),
      .o_desc_rd_valid    (desc_rd_valid),
      .o_desc_rd_word     (desc_rd_word),
      .i_desc_rd_grant    (desc_rd_grant),
      .i_desc_rd_data     (desc_rd_data),
      .o_desc_valid       (desc_valid),
      .i_desc_ready       (desc_ready),
      .o_desc             (desc_cmd),
      .i_status_valid     (status_valid),
      .i_status_qid       (status_qid),
      .i_status           (status),
      .i_norm_done_valid  (norm_done_valid),
      .i_norm_done_qid    (norm_done_qid),
      .i_kvapp_done_valid (kvapp_done_valid),
      .i_kvapp_done_qid   (kvapp_done_qid),
      .i_rd_busy          (rd_busy),
      .i_rd_pending       (rd_pending),
      .i_walk_busy        (walk_busy),
      .i_wr_busy          (wr_busy),
      .o_wr_req_valid     (cmdq_wr_req_valid),
      .i_wr_req_ready     (cmdq_wr_req_ready),
      .o_wr_req           (cmdq_wr_req),
      .o_wr_beat_valid    (cmdq_wr_beat_valid),
      .i_wr_beat_ready    (cmdq_wr_beat_ready),
      .o_wr_beat          (cmdq_wr_beat),
      .i_wr_resp_valid    (wr_resp_valid),
      .i_wr_resp          (wr_resp),
      .o_retire_valid     (retire_valid),
      .o_retire_qid       (retire_qid),
      .o_queue_valid      (queue_valid),
      .o_queue_head       (queue_head),
      .o_abort            (abort),
      .o_older            (older)
  );

  bmb_sched u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_desc_valid       (desc_valid),
      .o_desc_ready       (desc_ready),
      .i_desc             (desc_cmd),
      .o_status_valid     (status_valid),
      .o_status_qid       (status_qid),
      .o_status           (status),
      .i_queue_valid      (queue_valid),
      .i_queue_head       (queue_head),
      .i_retire_valid     (retire_valid),
      .i_retire_qid       (retire_qid),
      .i_abort            (abort),
      .i_older            (older),
      .o_alloc_valid      (alloc_valid),
      .i_alloc_ready      (alloc_ready),
      .o_alloc_users      (alloc_users),
      .o_alloc_bursts     (alloc_bursts),
      .i_alloc_slot       (alloc_slot),
      .o_cancel_valid     (cancel_valid),
      .o_cancel_slot      (cancel_slot),
      .o_cancel_bursts    (cancel_bursts),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .i_xlat_valid       (xlat_valid),
      .o_xlat_ready       (xlat_ready),
      .i_xlat             (xlat),
      .o_rd_req_valid     (sched_rd_req_valid),
      .i_rd_req_ready     (sched_rd_req_ready),
      .o_rd_req           (sched_rd_req),
      .i_rd_busy          (rd_busy),
      .o_qload_cmd_valid  (qload_cmd_valid),
      .i_qload_cmd_ready  (qload_cmd_ready),
      .o_qload_cmd        (qload_cmd),
      .o_mac_cmd_valid    (mac_cmd_valid),
      .i_mac_cmd_ready    (mac_cmd_ready),
      .o_mac_cmd          (mac_cmd),
      .o_smax_cmd_valid   (smax_cmd_valid),
      .i_smax_cmd_ready   (smax_cmd_ready),
      .o_smax_cmd         (smax_cmd),
      .o_smax_vslot_valid (smax_vslot_valid),
      .i_smax_vslot_ready (smax_vslot_ready),
      .o_smax_vslot       (smax_vslot),
      .o_norm_cmd_valid   (norm_cmd_valid),
      .i_norm_cmd_ready   (norm_cmd_ready),
      .o_norm_cmd         (norm_cmd),
      .o_kvapp_cmd_valid  (kvapp_cmd_valid),
      .i_kvapp_cmd_ready  (kvapp_cmd_ready),
      .o_kvapp_cmd        (kvapp_cmd),
      .i_wr_resp_valid    (wr_resp_valid),
      .i_wr_resp          (wr_resp),
      .i_withdraw_valid   (withdraw_valid),
      .i_withdraw_tag     (withdraw_tag),
      .i_withdraw_count   (withdraw_count),
      .o_war_clear        (war_clear),
      .i_sel_valid        (sel_valid),
      .o_sel_ready        (sel_ready),
      .i_sel              (sel),
      .o_rd_pending       (rd_pending)
  );

  bmb_bwalk u_bwalk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .o_xlat_valid      (xlat_valid),
      .i_xlat_ready      (xlat_ready),
      .o_xlat            (xlat),
      .o_rd_req_valid    (walk_rd_req_valid),
      .i_rd_req_ready    (walk_rd_req_ready),
      .o_rd_req          (walk_rd_req),
      .i_walk_beat_valid (walk_beat_valid),
      .i_walk_beat_line  (walk_beat_line),
      .i_walk_beat_word  (walk_beat_word),
      .i_walk_beat_data  (walk_beat_data),
      .i_walk_done_valid (walk_done_valid),
      .i_walk_done_line  (walk_done_line),
      .i_walk_done_error (walk_done_error),
      .i_retire_valid    (retire_valid),
      .i_retire_qid      (retire_qid),
      .i_abort           (abort),
      .o_walk_busy       (walk_busy)
  );

  bmb_rdma u_rdma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cmdq_req_valid   (cmdq_rd_req_valid),
      .o_cmdq_req_ready   (cmdq_rd_req_ready),
      .i_cmdq_req         (cmdq_rd_req),
      .i_walk_req_valid   (walk_rd_req_valid),
      .o_walk_req_ready   (walk_rd_req_ready),
      .i_walk_req         (walk_rd_req),
      .i_sched_req_valid  (sched_rd_req_valid),
      .o_sched_req_ready  (sched_rd_req_ready),
      .i_sched_req        (sched_rd_req),
      .o_arvalid          (o_arvalid),
      .i_arready          (i_arready),
      .o_arid             (o_arid),
      .o_araddr           (o_araddr),
      .o_arlen            (o_arlen),
      .o_arsize           (o_arsize),
      .o_arburst          (o_arburst),
      .i_rvalid           (i_rvalid),
      .o_rready           (o_rready),
      .i_rid              (i_rid),
      .i_rdata            (i_rdata),
      .i_rresp            (i_rresp),
      .i_rlast            (i_rlast),
      .o_slot_wr_valid    (slot_wr_valid),
      .o_slot_wr_slot     (slot_wr_slot),
      .o_slot_wr_word     (slot_wr_word),
      .o_slot_wr_data     (slot_wr_data),
      .o_scale_wr_valid   (scale_wr_valid),
      .o_scale_wr_word    (scale_wr_word),
      .o_scale_wr_data    (scale_wr_data),
      .o_burst_done_valid (burst_done_valid),
      .o_burst_done_slot  (burst_done_slot),
      .o_burst_done_error (burst_done_error),
      .o_desc_beat_valid  (desc_beat_valid),
      .o_desc_beat_qid    (desc_beat_qid),
      .o_desc_beat_word   (desc_beat_word),
      .o_desc_beat_data   (desc_beat_data),
      .o_desc_done_valid  (desc_done_valid),
      .o_desc_done_qid    (desc_done_qid),
      .o_desc_done_error  (desc_done_error),
      .o_walk_beat_valid  (walk_beat_valid),
      .o_walk_beat_line   (walk_beat_line),
      .o_walk_beat_word   (walk_beat_word),
      .o_walk_beat_data   (walk_beat_data),
      .o_walk_done_valid  (walk_done_valid),
      .o_walk_done_line   (walk_done_line),
      .o_walk_done_error  (walk_done_error),
      .o_rd_error_valid   (rd_error_valid),
      .o_rd_error_qid     (rd_error_qid),
      .o_rd_busy          (rd_busy)
  );

  bmb_kvbuf u_kvbuf (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid),
      .o_alloc_ready        (alloc_ready),
      .i_alloc_users        (alloc_users),
      .i_alloc_bursts       (alloc_bursts),
      .o_alloc_slot         (alloc_slot),
      .i_slot_wr_valid      (slot_wr_valid),
      .i_slot_wr_slot       (slot_wr_slot),
      .i_slot_wr_word       (slot_wr_word),
      .i_slot_wr_data       (slot_wr_data),
      .i_scale_wr_valid     (scale_wr_valid),
      .i_scale_wr_word      (scale_wr_word),
      .i_scale_wr_data      (scale_wr_data),
      .i_desc_wr_valid      (desc_beat_valid),
      .i_desc_wr_qid        (desc_beat_qid),
      .i_desc_wr_word       (desc_beat_word),
      .i_desc_wr_data       (desc_beat_data),
      .i_burst_done_valid   (burst_done_valid),
      .i_burst_done_slot    (burst_done_slot),
      .i_burst_done_error   (burst_done_error),
      .o_slot_ready         (slot_ready),
      .i_load_valid         (load_valid),
      .i_load_slot          (load_slot),
      .i_load_word          (load_word),
      .i_load_d128          (load_d128),
      .o_load_data          (load_data),
      .o_load_exp           (load_exp),
      .i_exp_rd_valid       (exp_rd_valid),
      .i_exp_rd_slot        (exp_rd_slot),
      .i_exp_rd_d128        (exp_rd_d128),
      .i_exp_rd_v           (exp_rd_v),
      .o_exp_rd_data        (exp_rd_data),
      .i_quant_rd_valid     (quant_rd_valid),
      .i_quant_rd_slot      (quant_rd_slot),
      .i_quant_rd_word      (quant_rd_word),
      .o_quant_rd_data      (quant_rd_data),
      .i_scale_rd_valid     (scale_rd_valid),
      .i_scale_rd_word      (scale_rd_word),
      .o_scale_rd_grant     (scale_rd_grant),
      .o_scale_rd_data      (scale_rd_data),
      .i_desc_rd_valid      (desc_rd_valid),
      .i_desc_rd_word       (desc_rd_word),
      .o_desc_rd_grant      (desc_rd_grant),
      .o_desc_rd_data       (desc_rd_data),
      .i_mac_release_valid  (mac_release_valid),
      .i_mac_release_slot   (mac_release_slot),
      .i_smax_release_valid (smax_release_valid),
      .i_smax_release_slot  (smax_release_slot),
      .i_quant_release_valid(quant_release_valid),
      .i_quant_release_slot (quant_release_slot),
      .i_cancel_valid       (cancel_valid),
      .i_cancel_slot        (cancel_slot),
      .i_cancel_bursts      (cancel_bursts)
  );

  bmb_qload u_qload (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_valid          (qload_cmd_valid),
      .o_cmd_ready          (qload_cmd_ready),
      .i_cmd                (qload_cmd),
      .o_quant_rd_valid     (quant_rd_valid),
      .o_quant_rd_slot      (quant_rd_slot),
      .o_quant_rd_word      (quant_rd_word),
      .i_quant_rd_data      (quant_rd_data),
      .i_slot_ready         (slot_ready),
      .o_quant_release_valid(quant_release_valid),
      .o_quant_release_slot (quant_release_slot),
      .i_app_req_valid      (app_req_valid),
      .o_app_req_ready      (app_req_ready),
      .i_app_req            (app_req),
      .o_app_beat_valid     (app_beat_valid),
      .i_app_beat_ready     (app_beat_ready),
      .o_app_beat           (app_beat),
      .i_qbuf_rd_valid      (qbuf_rd_valid),
      .i_qbuf_rd_buf        (qbuf_rd_buf),
      .i_qbuf_rd_word       (qbuf_rd_word),
      .o_qbuf_rd_data       (qbuf_rd_data),
      .o_qbuf_ready         (qbuf_ready),
      .i_qres_rd_valid      (qres_rd_valid),
      .i_qres_rd_buf        (qres_rd_buf),
      .i_qres_rd_row        (qres_rd_row),
      .i_qres_rd_slice      (qres_rd_slice),
      .o_qres_rd_data       (qres_rd_data),
      .o_qscale_mant        (qscale_mant),
      .o_qscale_exp         (qscale_exp),
      .i_qbuf_release_valid (qbuf_release_valid),
      .i_qbuf_release_buf   (qbuf_release_buf)
  );

  bmb_mac u_mac (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cmd_valid           (mac_cmd_valid),
      .o_cmd_ready           (mac_cmd_ready),
      .i_cmd                 (mac_cmd),
      .o_load_valid          (load_valid),
      .o_load_slot           (load_slot),
      .o_load_word           (load_word),
      .o_load_d128           (load_d128),
      .i_load_data           (load_data),
      .i_load_exp            (load_exp),
      .i_slot_ready          (slot_ready),
      .o_release_valid       (mac_release_valid),
      .o_release_slot        (mac_release_slot),
      .o_qbuf_rd_valid       (qbuf_rd_valid),
      .o_qbuf_rd_buf         (qbuf_rd_buf),
      .o_qbuf_rd_word        (qbuf_rd_word),
      .i_qbuf_rd_data        (qbuf_rd_data),
      .i_qbuf_ready          (qbuf_ready),
      .o_qres_rd_valid       (qres_rd_valid),
      .o_qres_rd_buf         (qres_rd_buf),
      .o_qres_rd_row         (qres_rd_row),
      .o_qres_rd_slice       (qres_rd_slice),
      .i_qres_rd_data        (qres_rd_data),
      .o_qbuf_marker_valid   (qbuf_marker_valid),
      .o_score_full          (score_full),
      .i_score_rd_valid      (score_rd_valid),
      .i_score_rd_bank       (score_rd_bank),
      .i_score_rd_row        (score_rd_row),
      .o_score_rd_data       (score_rd_data),
      .i_score_release_valid (score_release_valid),
      .i_score_release_bank  (score_release_bank),
      .i_p_full              (p_full),
      .o_p_rd_valid          (p_rd_valid),
      .o_p_rd_buf            (p_rd_buf),
      .o_p_rd_row            (p_rd_row),
      .i_p_rd_data           (p_rd_data),
      .o_p_release_valid     (p_release_valid),
      .o_p_release_buf       (p_release_buf),
      .o_acc_tile_done_valid (acc_tile_done_valid),
      .i_acc_rd_valid        (acc_rd_valid),
      .o_acc_rd_ready        (acc_rd_ready),
      .i_acc_rd_word         (acc_rd_word),
      .o_acc_rd_data_valid   (acc_rd_data_valid),
      .o_acc_rd_data         (acc_rd_data),
      .i_acc_release_valid   (acc_release_valid),
      .i_acc_release_half    (acc_release_half),
      .i_acc_release_full    (acc_release_full)
  );

  bmb_smax u_smax (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_valid          (smax_cmd_valid),
      .o_cmd_ready          (smax_cmd_ready),
      .i_cmd                (smax_cmd),
      .i_vslot_valid        (smax_vslot_valid),
      .o_vslot_ready        (smax_vslot_ready),
      .i_vslot              (smax_vslot),
      .i_score_full         (score_full),
      .o_score_rd_valid     (score_rd_valid),
      .o_score_rd_bank      (score_rd_bank),
      .o_score_rd_row       (score_rd_row),
      .i_score_rd_data      (score_rd_data),
      .o_score_release_valid(score_release_valid),
      .o_score_release_bank (score_release_bank),
      .o_p_full             (p_full),
      .i_p_rd_valid         (p_rd_valid),
      .i_p_rd_buf           (p_rd_buf),
      .i_p_rd_row           (p_rd_row),
      .o_p_rd_data          (p_rd_data),
      .i_p_release_valid    (p_release_valid),
      .i_p_release_buf      (p_release_buf),
      .i_qbuf_ready         (qbuf_ready),
      .i_qscale_mant        (qscale_mant),
      .i_qscale_exp         (qscale_exp),
      .o_qbuf_release_valid (qbuf_release_valid),
      .o_qbuf_release_buf   (qbuf_release_buf),
      .i_qbuf_marker_valid  (qbuf_marker_valid),
      .o_scale_rd_valid     (scale_rd_valid),
      .o_scale_rd_word      (scale_rd_word),
      .i_scale_rd_grant     (scale_rd_grant),
      .i_scale_rd_data      (scale_rd_data),
      .i_slot_ready         (slot_ready),
      .o_exp_rd_valid       (exp_rd_valid),
      .o_exp_rd_slot        (exp_rd_slot),
      .o_exp_rd_d128        (exp_rd_d128),
      .o_exp_rd_v           (exp_rd_v),
      .i_exp_rd_data        (exp_rd_data),
      .o_release_valid      (smax_release_valid),
      .o_release_slot       (smax_release_slot),
      .o_row_valid          (row_valid),
      .i_row_ready          (row_ready),
      .o_row                (row),
      .o_cand_valid         (cand_valid),
      .i_cand_ready         (cand_ready),
      .o_cand               (cand)
  );

  bmb_topk u_topk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cand_valid(cand_valid),
      .o_cand_ready(cand_ready),
      .i_cand      (cand),
      .o_sel_valid (sel_valid),
      .i_sel_ready (sel_ready),
      .o_sel       (sel)
  );

  bmb_norm u_norm (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cmd_valid          (norm_cmd_valid),
      .o_cmd_ready          (norm_cmd_ready),
      .i_cmd                (norm_cmd),
      .i_abort              (abort),
      .i_row_valid          (row_valid),
      .o_row_ready          (row_ready),
      .i_row                (row),
      .i_acc_tile_done_valid(acc_tile_done_valid),
      .o_acc_rd_valid       (acc_rd_valid),
      .i_acc_rd_ready       (acc_rd_ready),
      .o_acc_rd_word        (acc_rd_word),
      .i_acc_rd_data_valid  (acc_rd_data_valid),
      .i_acc_rd_data        (acc_rd_data),
      .o_acc_release_valid  (acc_release_valid),
      .o_acc_release_half   (acc_release_half),
      .o_acc_release_full   (acc_release_full),
      .o_wr_req_valid       (norm_wr_req_valid),
      .i_wr_req_ready       (norm_wr_req_ready),
      .o_wr_req             (norm_wr_req),
      .o_wr_beat_valid      (norm_wr_beat_valid),
      .i_wr_beat_ready      (norm_wr_beat_ready),
      .o_wr_beat            (norm_wr_beat),
      .o_done_valid         (norm_done_valid),
      .o_done_qid           (norm_done_qid)
  );

  bmb_kvapp u_kvapp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (kvapp_cmd_valid),
      .o_cmd_ready     (kvapp_cmd_ready),
      .i_cmd           (kvapp_cmd),
      .i_war_clear     (war_clear),
      .i_abort         (abort),
      .o_req_valid     (app_req_valid),
      .i_req_ready     (app_req_ready),
      .o_req           (app_req),
      .i_beat_valid    (app_beat_valid),
      .o_beat_ready    (app_beat_ready),
      .i_beat          (app_beat),
      .i_slot_ready    (slot_ready),
      .o_wr_req_valid  (kvapp_wr_req_valid),
      .i_wr_req_ready  (kvapp_wr_req_ready),
      .o_wr_req        (kvapp_wr_req),
      .o_wr_beat_valid (kvapp_wr_beat_valid),
      .i_wr_beat_ready (kvapp_wr_beat_ready),
      .o_wr_beat       (kvapp_wr_beat),
      .o_withdraw_valid(withdraw_valid),
      .o_withdraw_tag  (withdraw_tag),
      .o_withdraw_count(withdraw_count),
      .o_done_valid    (kvapp_done_valid),
      .o_done_qid      (kvapp_done_qid)
  );

  bmb_wdma u_wdma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_norm_req_valid   (norm_wr_req_valid),
      .o_norm_req_ready   (norm_wr_req_ready),
      .i_norm_req         (norm_wr_req),
      .i_norm_beat_valid  (norm_wr_beat_valid),
      .o_norm_beat_ready  (norm_wr_beat_ready),
      .i_norm_beat        (norm_wr_beat),
      .i_kvapp_req_valid  (kvapp_wr_req_valid),
      .o_kvapp_req_ready  (kvapp_wr_req_ready),
      .i_kvapp_req        (kvapp_wr_req),
      .i_kvapp_beat_valid (kvapp_wr_beat_valid),
      .o_kvapp_beat_ready (kvapp_wr_beat_ready),
      .i_kvapp_beat       (kvapp_wr_beat),
      .i_cmdq_req_valid   (cmdq_wr_req_valid),
      .o_cmdq_req_ready   (cmdq_wr_req_ready),
      .i_cmdq_req         (cmdq_wr_req),
      .i_cmdq_beat_valid  (cmdq_wr_beat_valid),
      .o_cmdq_beat_ready  (cmdq_wr_beat_ready),
      .i_cmdq_beat        (cmdq_wr_beat),
      .o_awvalid          (o_awvalid),
      .i_awready          (i_awready),
      .o_awid             (o_awid),
      .o_awaddr           (o_awaddr),
      .o_awlen            (o_awlen),
      .o_awsize           (o_awsize),
      .o_awburst          (o_awburst),
      .o_wvalid           (o_wvalid),
      .i_wready           (i_wready),
      .o_wdata            (o_wdata),
      .o_wstrb            (o_wstrb),
      .o_wlast            (o_wlast),
      .i_bvalid           (i_bvalid),
      .o_bready           (o_bready),
      .i_bid              (i_bid),
      .i_bresp            (i_bresp),
      .o_wr_resp_valid    (wr_resp_valid),
      .o_wr_resp          (wr_resp),
      .o_wr_busy          (wr_busy)
  );

endmodule
