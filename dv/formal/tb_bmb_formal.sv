// Random stimulus for the formal harnesses, so their concurrent assertions run in Verilator
module tb_bmb_formal;
  import bmb_pkg::*;
  import bmb_sched_pkg::*;

  localparam int CYCLES = 200000;
  localparam int RESET_AT = CYCLES / 2;
  localparam int MIN_EVENTS = 100;

  logic clk;
  logic rst_n;
  int   cycle;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Reorder buffer harness
  logic                                       cmdq_go;
  logic       [              3:0]             cmdq_index;
  logic                                       walk_go;
  logic       [              1:0]             walk_line;
  logic                                       walk_word;
  logic                                       walk_len;
  logic                                       sched_go;
  slot_t                                      sched_slot;
  logic                                       sched_scale;
  word_addr_t                                 sched_word;
  logic       [  BURST_LEN_W-1:0]             sched_len;
  qid_t                                       rob_qid;
  logic                                       alloc_go;
  logic       [ SLOT_USERS_W-1:0]             alloc_users;
  logic       [SLOT_BURSTS_W-1:0]             alloc_bursts;
  logic       [              2:0]             release_go;
  logic       [              2:0][SLOT_W-1:0] release_slot;
  logic                                       cancel_go;
  slot_t                                      cancel_slot;
  logic                                       arready;
  logic                                       r_go;
  logic       [     AXI_ID_W-1:0]             r_id;
  logic       [              1:0]             r_resp;

  bmb_rob_formal u_rob (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmdq_go     (cmdq_go),
      .i_cmdq_index  (cmdq_index),
      .i_walk_go     (walk_go),
      .i_walk_line   (walk_line),
      .i_walk_word   (walk_word),
      .i_walk_len    (walk_len),
      .i_sched_go    (sched_go),
      .i_sched_slot  (sched_slot),
      .i_sched_scale (sched_scale),
      .i_sched_word  (sched_word),
      .i_sched_len   (sched_len),
      .i_qid         (rob_qid),
      .i_alloc_go    (alloc_go),
      .i_alloc_users (alloc_users),
      .i_alloc_bursts(alloc_bursts),
      .i_release_go  (release_go),
      .i_release_slot(release_slot),
      .i_cancel_go   (cancel_go),
      .i_cancel_slot (cancel_slot),
      .i_arready     (arready),
      .i_r_go        (r_go),
      .i_r_id        (r_id),
      .i_r_resp      (r_resp)
  );

  // Slot side harness
  logic                                       kv_alloc_go;
  logic       [ SLOT_USERS_W-1:0]             kv_alloc_users;
  logic       [SLOT_BURSTS_W-1:0]             kv_alloc_bursts;
  logic       [              2:0]             kv_release_go;
  logic       [              2:0][SLOT_W-1:0] kv_release_slot;
  logic                                       kv_issue_go;
  slot_t                                      kv_issue_slot;
  logic                                       kv_write_go;
  slot_t                                      kv_write_slot;
  word_addr_t                                 kv_write_word;
  logic                                       kv_scale_go;
  slot_t                                      kv_scale_slot;
  logic                                       kv_scale_half;
  logic                                       kv_done_go;
  slot_t                                      kv_done_slot;
  logic                                       kv_done_error;
  logic                                       kv_cancel_go;
  slot_t                                      kv_cancel_slot;
  logic                                       kv_load_go;
  slot_t                                      kv_load_slot;
  logic                                       kv_quant_go;
  slot_t                                      kv_quant_slot;
  logic                                       kv_scale_rd_go;
  word_addr_t                                 kv_scale_rd_word;

  bmb_kvbuf_formal u_kvbuf (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alloc_go     (kv_alloc_go),
      .i_alloc_users  (kv_alloc_users),
      .i_alloc_bursts (kv_alloc_bursts),
      .i_release_go   (kv_release_go),
      .i_release_slot (kv_release_slot),
      .i_issue_go     (kv_issue_go),
      .i_issue_slot   (kv_issue_slot),
      .i_write_go     (kv_write_go),
      .i_write_slot   (kv_write_slot),
      .i_write_word   (kv_write_word),
      .i_scale_go     (kv_scale_go),
      .i_scale_slot   (kv_scale_slot),
      .i_scale_half   (kv_scale_half),
      .i_done_go      (kv_done_go),
      .i_done_slot    (kv_done_slot),
      .i_done_error   (kv_done_error),
      .i_cancel_go    (kv_cancel_go),
      .i_cancel_slot  (kv_cancel_slot),
      .i_load_go      (kv_load_go),
      .i_load_slot    (kv_load_slot),
      .i_quant_go     (kv_quant_go),
      .i_quant_slot   (kv_quant_slot),
      .i_scale_rd_go  (kv_scale_rd_go),
      .i_scale_rd_word(kv_scale_rd_word)
  );

  // Append hazard harness
  logic                     rec_go;
  logic  [             1:0] rec_pick;
  logic                     malformed;
  logic                     d128;
  logic  [            15:0] app_pos;
  logic  [             2:0] chunk_tokens_m1;
  logic  [     LPAGE_W-1:0] tile_first;
  logic  [             1:0] tile_span;
  row_t                     tile_rows_m1;
  logic                     tile_no_pages;
  logic                     xlat_go;
  logic  [            19:0] xlat_page;
  logic                     xlat_range;
  logic                     xlat_skip;
  logic                     abort_go;
  qid_t                     abort_qid;
  logic                     alloc_ready;
  slot_t                    alloc_slot;
  logic  [             4:0] cmd_ready;
  logic                     rd_ready;
  logic                     wr_go;
  logic  [PEND_INDEX_W-1:0] wr_tag;
  logic                     b_go;
  logic                     b_other;
  logic  [PEND_INDEX_W-1:0] b_tag;
  logic                     wd_go;
  logic                     wd_two;
  logic  [PEND_INDEX_W-1:0] wd_tag;

  bmb_pend_formal u_pend (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rec_go         (rec_go),
      .i_rec_pick       (rec_pick),
      .i_malformed      (malformed),
      .i_d128           (d128),
      .i_app_pos        (app_pos),
      .i_chunk_tokens_m1(chunk_tokens_m1),
      .i_tile_first     (tile_first),
      .i_tile_span      (tile_span),
      .i_tile_rows_m1   (tile_rows_m1),
      .i_tile_no_pages  (tile_no_pages),
      .i_xlat_go        (xlat_go),
      .i_xlat_page      (xlat_page),
      .i_xlat_range     (xlat_range),
      .i_xlat_skip      (xlat_skip),
      .i_abort_go       (abort_go),
      .i_abort_qid      (abort_qid),
      .i_alloc_ready    (alloc_ready),
      .i_alloc_slot     (alloc_slot),
      .i_cmd_ready      (cmd_ready),
      .i_rd_ready       (rd_ready),
      .i_wr_go          (wr_go),
      .i_wr_tag         (wr_tag),
      .i_b_go           (b_go),
      .i_b_other        (b_other),
      .i_b_tag          (b_tag),
      .i_wd_go          (wd_go),
      .i_wd_two         (wd_two),
      .i_wd_tag         (wd_tag)
  );

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Choices change on the falling edge, away from the sampling edge
  always @(negedge clk) begin
    cmdq_go <= chance(20);
    cmdq_index <= 4'($urandom);
    walk_go <= chance(20);
    walk_line <= 2'($urandom);
    walk_word <= 1'($urandom);
    walk_len <= 1'($urandom);
    sched_go <= chance(70);
    sched_slot <= slot_t'($urandom);
    sched_scale <= chance(20);
    sched_word <= word_addr_t'($urandom);
    sched_len <= BURST_LEN_W'($urandom);
    rob_qid <= qid_t'($urandom);
    alloc_go <= chance(50);
    alloc_users <= SLOT_USERS_W'($urandom);
    alloc_bursts <= SLOT_BURSTS_W'($urandom);
    for (int p = 0; p < 3; p++) begin
      release_go[p]   <= chance(30);
      release_slot[p] <= slot_t'($urandom);
    end
    cancel_go <= chance(5);
    cancel_slot <= slot_t'($urandom);
    arready <= chance(70);
    r_go <= chance(80);
    r_id <= AXI_ID_W'($urandom_range(NUM_RD_IDS - 1));
    r_resp <= chance(5) ? 2'b10 : 2'b00;

    kv_alloc_go <= chance(50);
    kv_alloc_users <= SLOT_USERS_W'($urandom);
    kv_alloc_bursts <= SLOT_BURSTS_W'($urandom);
    for (int p = 0; p < 3; p++) begin
      kv_release_go[p]   <= chance(30);
      kv_release_slot[p] <= slot_t'($urandom);
    end
    kv_issue_go <= chance(60);
    kv_issue_slot <= slot_t'($urandom);
    kv_write_go <= chance(60);
    kv_write_slot <= slot_t'($urandom);
    kv_write_word <= word_addr_t'($urandom);
    kv_scale_go <= chance(20);
    kv_scale_slot <= slot_t'($urandom);
    kv_scale_half <= 1'($urandom);
    kv_done_go <= chance(40);
    kv_done_slot <= slot_t'($urandom);
    kv_done_error <= chance(5);
    kv_cancel_go <= chance(3);
    kv_cancel_slot <= slot_t'($urandom);
    kv_load_go <= chance(30);
    kv_load_slot <= slot_t'($urandom);
    kv_quant_go <= chance(30);
    kv_quant_slot <= slot_t'($urandom);
    kv_scale_rd_go <= chance(30);
    kv_scale_rd_word <= word_addr_t'($urandom % (2 * NUM_SLOTS));

    rec_go <= chance(60);
    rec_pick <= 2'($urandom);
    malformed <= chance(5);
    d128 <= chance(50);
    app_pos <= 16'($urandom);
    chunk_tokens_m1 <= 3'($urandom);
    tile_first <= LPAGE_W'($urandom_range(8));
    tile_span <= 2'($urandom);
    tile_rows_m1 <= row_t'($urandom);
    tile_no_pages <= chance(10);
    xlat_go <= chance(60);
    xlat_page <= 20'($urandom_range(7));
    xlat_range <= chance(2);
    xlat_skip <= chance(1);
    abort_go <= chance(1);
    abort_qid <= qid_t'($urandom);
    alloc_ready <= chance(70);
    alloc_slot <= slot_t'($urandom);
    cmd_ready <= 5'($urandom) | 5'($urandom);
    rd_ready <= chance(70);
    wr_go <= chance(50);
    wr_tag <= PEND_INDEX_W'($urandom);
    b_go <= chance(40);
    b_other <= chance(10);
    b_tag <= PEND_INDEX_W'($urandom);
    wd_go <= chance(30);
    wd_two <= chance(50);
    wd_tag <= PEND_INDEX_W'($urandom);
  end

  // Activity counts, so a run that checked nothing does not pass
  int slots_ready;
  int credits;
  int page_reads;
  int kvapp_writes_done;
  int reads_near_append;
  int cancels;
  int withdraws;
  int reads_past_later;
  int retires;

  always @(posedge clk) begin
    if (rst_n) begin
      slots_ready <= slots_ready + $countones(
          u_rob.slot_ready & ~u_rob.ready_seen_r
      ) + $countones(
          u_kvbuf.slot_ready & ~u_kvbuf.ready_seen_r
      );
      credits <= credits + int'(u_rob.burst_done_valid);
      cancels <= cancels + int'(u_rob.cancel_valid) + int'(u_kvbuf.cancel_valid);
      withdraws <= withdraws + int'(u_pend.withdraw_valid);
      reads_past_later <= reads_past_later + int'(u_pend.page_read && u_pend.later_on_read != '0);
      retires <= retires + int'(u_pend.retire);
      page_reads <= page_reads + int'(u_pend.page_read);
      kvapp_writes_done <= kvapp_writes_done + int'(u_pend.kvapp_b);
      reads_near_append <= reads_near_append +
          int'(u_pend.page_read && u_pend.u_pend.count_r[0] != '0);
    end
  end

  initial begin
    rst_n = 1'b0;
    slots_ready = 0;
    credits = 0;
    page_reads = 0;
    kvapp_writes_done = 0;
    reads_near_append = 0;
    cancels = 0;
    withdraws = 0;
    reads_past_later = 0;
    retires = 0;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle == RESET_AT) rst_n <= 1'b0;
      if (cycle == RESET_AT + 3) rst_n <= 1'b1;
    end
    $display(
        "tb_bmb_formal: %0d slots ready, %0d credits, %0d cancels, %0d page reads, %0d append B, %0d reads beside an append, %0d past a later append, %0d withdraws, %0d retires",
        slots_ready, credits, cancels, page_reads, kvapp_writes_done, reads_near_append,
        reads_past_later, withdraws, retires);
    if (slots_ready < MIN_EVENTS || credits < MIN_EVENTS || cancels < MIN_EVENTS || page_reads < MIN_EVENTS ||
        withdraws < MIN_EVENTS || retires < MIN_EVENTS || reads_past_later < MIN_EVENTS ||
        kvapp_writes_done < MIN_EVENTS || reads_near_append < MIN_EVENTS) begin
      $fatal(1, "FAIL tb_bmb_formal: too little traffic reached the checks");
    end
    $display("PASS tb_bmb_formal");
    $finish;
  end

endmodule
