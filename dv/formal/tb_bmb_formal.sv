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

  // Harness choices, named as their ports. The reorder buffer and slot pool harnesses
  // share no state, so they take the same slot owner choices.
  logic                                       i_alloc_go;
  logic       [ SLOT_USERS_W-1:0]             i_alloc_users;
  logic       [SLOT_BURSTS_W-1:0]             i_alloc_bursts;
  logic       [              2:0]             i_release_go;
  logic       [              2:0][SLOT_W-1:0] i_release_slot;
  logic                                       i_cancel_go;
  slot_t                                      i_cancel_slot;

  // Reorder buffer harness
  logic                                       i_cmdq_go;
  logic       [              3:0]             i_cmdq_index;
  logic                                       i_walk_go;
  logic       [              1:0]             i_walk_line;
  logic                                       i_walk_word;
  logic                                       i_walk_len;
  logic                                       i_sched_go;
  slot_t                                      i_sched_slot;
  logic                                       i_sched_scale;
  word_addr_t                                 i_sched_word;
  logic       [  BURST_LEN_W-1:0]             i_sched_len;
  qid_t                                       i_qid;
  logic                                       i_arready;
  logic                                       i_r_go;
  logic       [     AXI_ID_W-1:0]             i_r_id;
  logic       [              1:0]             i_r_resp;

  bmb_rob_formal u_rob (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .*
  );

  // Slot side harness
  logic                                       i_issue_go;
  slot_t                                      i_issue_slot;
  logic                                       i_write_go;
  slot_t                                      i_write_slot;
  word_addr_t                                 i_write_word;
  logic                                       i_scale_go;
  slot_t                                      i_scale_slot;
  logic                                       i_scale_half;
  logic                                       i_done_go;
  slot_t                                      i_done_slot;
  logic                                       i_done_error;
  logic                                       i_load_go;
  slot_t                                      i_load_slot;
  logic                                       i_load_d128;
  logic                                       i_exp_go;
  slot_t                                      i_exp_slot;
  logic                                       i_exp_d128;
  logic                                       i_exp_v;
  logic                                       i_quant_go;
  slot_t                                      i_quant_slot;
  logic                                       i_scale_rd_go;
  word_addr_t                                 i_scale_rd_word;

  bmb_kvbuf_formal u_kvbuf (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .*
  );

  // Append hazard harness
  logic                     i_rec_go;
  logic  [             1:0] i_rec_pick;
  logic                     i_malformed;
  logic                     i_d128;
  logic                     i_int4;
  logic  [            15:0] i_app_pos;
  logic  [             2:0] i_chunk_tokens_m1;
  logic  [     LPAGE_W-1:0] i_tile_first;
  logic  [             1:0] i_tile_span;
  row_t                     i_tile_rows_m1;
  logic                     i_tile_no_pages;
  logic                     i_xlat_go;
  logic  [            19:0] i_xlat_page;
  logic                     i_xlat_range;
  logic                     i_xlat_skip;
  logic                     i_abort_go;
  qid_t                     i_abort_qid;
  logic                     i_alloc_ready;
  slot_t                    i_alloc_slot;
  logic  [             4:0] i_cmd_ready;
  logic                     i_rd_ready;
  logic                     i_wr_go;
  logic  [PEND_INDEX_W-1:0] i_wr_tag;
  logic                     i_b_go;
  logic                     i_b_other;
  logic  [PEND_INDEX_W-1:0] i_b_tag;
  logic                     i_wd_go;
  logic                     i_wd_two;
  logic  [PEND_INDEX_W-1:0] i_wd_tag;

  bmb_pend_formal u_pend (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .*
  );

  // Top-k list harness
  logic       i_cand_go;
  logic [3:0] i_cand_key;
  logic       i_cand_sat;
  logic       i_cand_keep;
  logic       i_cand_last;
  logic       i_cand_aborted;
  logic [1:0] i_cand_top_k;
  logic       i_cand_watch;
  logic       i_sel_go;

  bmb_topk_formal u_topk (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .*
  );

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Choices change on the falling edge, away from the sampling edge
  always @(negedge clk) begin
    i_cmdq_go <= chance(20);
    i_cmdq_index <= 4'($urandom);
    i_walk_go <= chance(20);
    i_walk_line <= 2'($urandom);
    i_walk_word <= 1'($urandom);
    i_walk_len <= 1'($urandom);
    i_sched_go <= chance(70);
    i_sched_slot <= slot_t'($urandom);
    i_sched_scale <= chance(20);
    i_sched_word <= word_addr_t'($urandom);
    i_sched_len <= BURST_LEN_W'($urandom);
    i_qid <= qid_t'($urandom);
    i_alloc_go <= chance(50);
    i_alloc_users <= SLOT_USERS_W'($urandom);
    i_alloc_bursts <= SLOT_BURSTS_W'($urandom);
    for (int p = 0; p < 3; p++) begin
      i_release_go[p]   <= chance(30);
      i_release_slot[p] <= slot_t'($urandom);
    end
    i_cancel_go <= chance(5);
    i_cancel_slot <= slot_t'($urandom);
    i_arready <= chance(70);
    i_r_go <= chance(80);
    i_r_id <= AXI_ID_W'($urandom_range(NUM_RD_IDS - 1));
    i_r_resp <= chance(5) ? 2'b10 : 2'b00;

    i_issue_go <= chance(60);
    i_issue_slot <= slot_t'($urandom);
    i_write_go <= chance(60);
    i_write_slot <= slot_t'($urandom);
    i_write_word <= word_addr_t'($urandom);
    i_scale_go <= chance(20);
    i_scale_slot <= slot_t'($urandom);
    i_scale_half <= 1'($urandom);
    i_done_go <= chance(40);
    i_done_slot <= slot_t'($urandom);
    i_done_error <= chance(5);
    i_load_go <= chance(30);
    i_load_slot <= slot_t'($urandom);
    i_load_d128 <= chance(50);
    i_exp_go <= chance(30);
    i_exp_slot <= slot_t'($urandom);
    i_exp_d128 <= chance(50);
    i_exp_v <= chance(50);
    i_quant_go <= chance(30);
    i_quant_slot <= slot_t'($urandom);
    i_scale_rd_go <= chance(30);
    i_scale_rd_word <= word_addr_t'($urandom % (2 * NUM_SLOTS));

    i_rec_go <= chance(60);
    i_rec_pick <= 2'($urandom);
    i_malformed <= chance(5);
    i_d128 <= chance(50);
    i_int4 <= chance(50);
    i_app_pos <= 16'($urandom);
    i_chunk_tokens_m1 <= 3'($urandom);
    i_tile_first <= LPAGE_W'($urandom_range(8));
    i_tile_span <= 2'($urandom);
    i_tile_rows_m1 <= row_t'($urandom);
    i_tile_no_pages <= chance(10);
    i_xlat_go <= chance(60);
    i_xlat_page <= 20'($urandom_range(7));
    i_xlat_range <= chance(2);
    i_xlat_skip <= chance(1);
    i_abort_go <= chance(1);
    i_abort_qid <= qid_t'($urandom);
    i_alloc_ready <= chance(70);
    i_alloc_slot <= slot_t'($urandom);
    i_cmd_ready <= 5'($urandom) | 5'($urandom);
    i_rd_ready <= chance(70);
    i_wr_go <= chance(50);
    i_wr_tag <= PEND_INDEX_W'($urandom);
    i_b_go <= chance(40);
    i_b_other <= chance(10);
    i_b_tag <= PEND_INDEX_W'($urandom);
    i_wd_go <= chance(30);
    i_wd_two <= chance(50);
    i_wd_tag <= PEND_INDEX_W'($urandom);

    i_cand_go <= chance(70);
    i_cand_key <= 4'($urandom);
    i_cand_sat <= chance(10);
    i_cand_keep <= chance(80);
    i_cand_last <= chance(15);
    i_cand_aborted <= chance(15);
    i_cand_top_k <= 2'($urandom);
    i_cand_watch <= chance(30);
    i_sel_go <= chance(40);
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
  int selections;
  int watched_dropped;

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
      selections <= selections + int'(u_topk.sel_take);
      watched_dropped <= watched_dropped +
          int'(u_topk.sel_take && u_topk.watch_r && !u_topk.watch_in_list && !u_topk.aborted_r);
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
    selections = 0;
    watched_dropped = 0;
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
        "tb_bmb_formal: %0d slots ready, %0d credits, %0d cancels, %0d page reads, %0d append B, %0d reads beside an append, %0d past a later append, %0d withdraws, %0d retires, %0d selections, %0d with the watched candidate dropped",
        slots_ready, credits, cancels, page_reads, kvapp_writes_done, reads_near_append,
        reads_past_later, withdraws, retires, selections, watched_dropped);
    if (slots_ready < MIN_EVENTS || credits < MIN_EVENTS || cancels < MIN_EVENTS || page_reads < MIN_EVENTS ||
        withdraws < MIN_EVENTS || retires < MIN_EVENTS || reads_past_later < MIN_EVENTS ||
        kvapp_writes_done < MIN_EVENTS || reads_near_append < MIN_EVENTS ||
        selections < MIN_EVENTS || watched_dropped < MIN_EVENTS) begin
      $fatal(1, "FAIL tb_bmb_formal: too little traffic reached the checks");
    end
    $display("PASS tb_bmb_formal");
    $finish;
  end

endmodule
