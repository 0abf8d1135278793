// Block-table walker with a 4-line translation cache of 16 page numbers per line.
// The lookup side takes the lines of the current job in order, hits or claims a line,
// and fetches only the beats the job needs that the line does not hold yet. The emit side
// follows up to four lines behind (two for a range job), reads the entries from the line
// RAM in job order and checks the pool range. Lines stay with their queue entry until it
// retires, so later jobs of the descriptor hit, and a line of the summary table is tagged
// apart from the line of the same number in the KV table.
module bmb_bwalk
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs from bmb_sched
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  walk_job_t i_job,

    // Translations in job order
    output logic       o_xlat_valid,
    input  logic       i_xlat_ready,
    output walk_xlat_t o_xlat,

    // Block-table reads
    output logic                        o_rd_req_valid,
    input  logic                        i_rd_req_ready,
    output rd_req_t                     o_rd_req,
    input  logic                        i_walk_beat_valid,
    input  logic       [           1:0] i_walk_beat_line,
    input  word_addr_t                  i_walk_beat_word,
    input  logic       [AXI_DATA_W-1:0] i_walk_beat_data,
    input  logic                        i_walk_done_valid,
    input  logic       [           1:0] i_walk_done_line,
    input  logic                        i_walk_done_error,

    input  logic                   i_retire_valid,
    input  qid_t                   i_retire_qid,
    input  logic [QUEUE_DEPTH-1:0] i_abort,
    output logic [QUEUE_DEPTH-1:0] o_walk_busy
);

  localparam int LINES = 4;
  localparam int LINE_W = 2;
  localparam int LINE_ENTRIES = 16;
  localparam int TAG_W = $clog2(MAX_CONTEXT / (PAGE_TOKENS * LINE_ENTRIES));
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int FILLS_W = 2;
  // A single-page job may be looked up while any line is out of the queue, so a run of
  // random pages keeps four reads in flight. A line that is filling or queued is never
  // claimed, so a fifth line waits until the emit side lets one go. The lines of a range
  // job run at most two ahead, which keeps the read order of dense tiles as it was.
  localparam int LOOKAHEAD = LINES;
  localparam int RANGE_LOOKAHEAD = 2;
  localparam int LQ_PTR_W = $clog2(LOOKAHEAD);
  localparam int OUT_DEPTH = 2;

  // The line RAM is declared 32 deep so that it maps onto one row of fakeregfile_32x46
  // tiles. Word 2l + b holds beat b of line l, and words 8 to 31 are never used.
  localparam int RAM_DEPTH = 32;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef struct packed {
    qid_t qid;
    logic [LINE_W-1:0] line;
    logic [3:0] first;
    logic [3:0] last;
    page_t pool_pages;
  } pending_line_t;

  // Tags and line state
  logic [LINES-1:0] tag_valid_r;
  qid_t tag_qid_r[LINES];
  logic [LINES-1:0] tag_summary_r;
  logic [TAG_W-1:0] tag_page_r[LINES];
  logic [1:0] beat_valid_r[LINES];
  logic [1:0] beat_pending_r[LINES];
  logic [FILLS_W-1:0] fills_r[LINES];
  logic [LINES-1:0] error_r;
  logic [LINES-1:0] older_r[LINES];

  // Job register
  logic job_valid_r;
  walk_job_t job_r;
  logic job_single_r;
  logic job_done;

  // Lookup side
  logic started_r;
  logic [TAG_W-1:0] next_line_r;
  logic [TAG_W-1:0] job_first_line;
  logic [TAG_W-1:0] job_last_line;
  logic [TAG_W-1:0] look_line;
  logic [3:0] look_first;
  logic [3:0] look_last;
  logic look_final;
  logic [1:0] look_beats;
  logic [LINES-1:0] hit;
  logic look_hit;
  logic [LINE_W-1:0] hit_line;
  logic [LINES-1:0] queued;
  logic [LINES-1:0] idle;
  logic [LINES-1:0] keep;
  logic [LINES-1:0] oldest;
  logic [LINES-1:0] candidate;
  logic victim_any;
  logic [LINE_W-1:0] victim;
  logic [LINE_W-1:0] look_index;
  logic [1:0] fetch_beats;
  logic lq_room;
  logic look_drop;
  logic look_fire;

  // Read requests
  logic req_valid_r;
  logic [BEAT_ADDR_W-1:0] req_addr_r;
  logic [LINE_W-1:0] req_line_r;
  logic req_word_r;
  logic req_pair_r;
  logic req_second_r;
  qid_t req_qid_r;
  logic [BEAT_ADDR_W-1:0] line_base;
  logic line_splits;
  logic req_accept;

  // Lines waiting to be emitted
  pending_line_t lq_r[LOOKAHEAD];
  logic [LOOKAHEAD-1:0] lq_valid_r;
  logic [LQ_PTR_W-1:0] lq_head_r;
  logic [LQ_PTR_W-1:0] lq_tail_r;
  logic lq_pop;
  pending_line_t lq_head;

  // Emit side
  logic emit_started_r;
  logic [3:0] emit_index_r;
  logic [3:0] emit_index;
  logic emit_drop;
  logic emit_ready;
  logic emit_fire;

  // Line RAM and its read stage
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [AXI_DATA_W-1:0] ram_rdata;
  logic read_valid_r;
  qid_t read_qid_r;
  logic [LPAGE_W-1:0] read_lpage_r;
  page_t read_pool_r;
  logic read_skip_r;
  logic read_move;
  page_t read_page;

  // Output FIFO
  walk_xlat_t out_r[OUT_DEPTH];
  logic [OUT_DEPTH-1:0] out_valid_r;
  logic out_rd_r;
  logic out_wr_r;
  logic out_room;
  logic out_pop;

  logic [FILLS_W-1:0] fills_add;

  // Job register
  // A job waits here before its lookup, so the ready that sched sees comes from flops.
  // A new job is taken only once the register is empty, which costs a cycle per job and
  // nothing per page.
  assign o_job_ready = !job_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (i_job_valid && o_job_ready) begin
      job_valid_r <= 1'b1;
    end else if (job_done) begin
      job_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      job_r <= i_job;
      job_single_r <= i_job.first_page == i_job.last_page;
    end
  end

  // Lookup of the job's next line
  assign job_first_line = job_r.first_page[4+:TAG_W];
  assign job_last_line = job_r.last_page[4+:TAG_W];
  assign look_line = started_r ? next_line_r : job_first_line;
  assign look_first = started_r ? 4'd0 : job_r.first_page[3:0];
  assign look_final = look_line == job_last_line;
  assign look_last = look_final ? job_r.last_page[3:0] : 4'hf;
  assign look_beats = {look_last[3], !look_first[3]};

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      keep[l] = tag_valid_r[l] && !error_r[l] && tag_qid_r[l] == job_r.qid;
      hit[l] = keep[l] && tag_summary_r[l] == job_r.summary && tag_page_r[l] == look_line;
      queued[l] = 1'b0;
      for (int k = 0; k < LOOKAHEAD; k++) begin
        if (lq_valid_r[k] && lq_r[k].line == LINE_W'(l)) queued[l] = 1'b1;
      end
      idle[l] = !queued[l] && fills_r[l] == '0;
    end
  end

  assign look_hit = |hit;

  always_comb begin
    hit_line = '0;
    for (int l = LINES - 1; l >= 0; l--) begin
      if (hit[l]) hit_line = LINE_W'(l);
    end
  end

  // Victim choice
  // Any line the job's own entry does not hold is taken before one of its own, and the
  // lookup waits for such a line while it is still filling or queued. A descriptor that
  // touches at most four lines then never loses a line that a later job will use. Lines
  // of both tables count as the entry's own.
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      logic [LINES-1:0] others;
      others = idle & ~(LINES'(1) << l);
      oldest[l] = idle[l] && (older_r[l] & others) == others;
    end
    candidate = |(~keep) ? idle & ~keep : oldest;
  end

  assign victim_any = |candidate;

  always_comb begin
    victim = '0;
    for (int l = LINES - 1; l >= 0; l--) begin
      if (candidate[l]) victim = LINE_W'(l);
    end
  end

  assign look_index = look_hit ? hit_line : victim;
  assign fetch_beats = look_hit ?
      look_beats & ~(beat_valid_r[hit_line] | beat_pending_r[hit_line]) : look_beats;

  assign lq_room = job_single_r ? !(&lq_valid_r) : $countones(lq_valid_r) < RANGE_LOOKAHEAD;
  assign look_drop = job_valid_r && i_abort[job_r.qid];
  assign look_fire = job_valid_r && !look_drop && lq_room && (look_hit || victim_any) &&
      (fetch_beats == '0 || !req_valid_r);
  assign job_done = look_drop || look_fire && look_final;

  // Beat 0 and beat 1 of a line are one 2-beat burst unless they sit on two 4 KB pages
  assign line_base = job_r.bt_ptr[AXI_ADDR_W-1:5] + BEAT_ADDR_W'({look_line, 1'b0});
  assign line_splits = &line_base[6:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      next_line_r <= '0;
    end else if (look_drop) begin
      started_r <= 1'b0;
    end else if (look_fire) begin
      started_r   <= !look_final;
      next_line_r <= look_line + TAG_W'(1);
    end
  end

  // Recency order, older_r[l][m] set when line l was last looked up before line m
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LINES; l++) begin
        older_r[l] <= LINES'(~((2 << l) - 1));
      end
    end else if (look_fire) begin
      for (int l = 0; l < LINES; l++) begin
        older_r[l][look_index] <= LINE_W'(l) != look_index;
        if (LINE_W'(l) == look_index) older_r[l] <= '0;
      end
    end
  end

  // Read request register
  assign o_rd_req_valid = req_valid_r;
  assign req_accept = req_valid_r && i_rd_req_ready;

  always_comb begin
    o_rd_req = '0;
    o_rd_req.addr = {req_addr_r, 5'd0};
    o_rd_req.len = req_pair_r ? BURST_LEN_W'(1) : '0;
    o_rd_req.dest = DEST_WALK;
    o_rd_req.dest_index = 4'(req_line_r);
    o_rd_req.dest_word = word_addr_t'(req_word_r);
    o_rd_req.qid = req_qid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r  <= 1'b0;
      req_second_r <= 1'b0;
    end else if (look_fire && fetch_beats != '0) begin
      req_valid_r  <= 1'b1;
      req_second_r <= fetch_beats == 2'b11 && line_splits;
    end else if (req_accept) begin
      req_valid_r  <= req_second_r;
      req_second_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_fire && fetch_beats != '0) begin
      req_addr_r <= line_base + BEAT_ADDR_W'(!fetch_beats[0]);
      req_line_r <= look_index;
      req_word_r <= !fetch_beats[0];
      req_pair_r <= fetch_beats == 2'b11 && !line_splits;
      req_qid_r  <= job_r.qid;
    end else if (req_accept && req_second_r) begin
      req_addr_r <= req_addr_r + BEAT_ADDR_W'(1);
      req_word_r <= 1'b1;
    end
  end

  // Line state
  assign fills_add = (fetch_beats == 2'b11 && line_splits) ? FILLS_W'(2) :
      (fetch_beats != '0) ? FILLS_W'(1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      tag_summary_r <= '0;
      error_r <= '0;
      for (int l = 0; l < LINES; l++) begin
        beat_valid_r[l] <= '0;
        beat_pending_r[l] <= '0;
        fills_r[l] <= '0;
        tag_qid_r[l] <= '0;
        tag_page_r[l] <= '0;
      end
    end else begin
      for (int l = 0; l < LINES; l++) begin
        logic claim;
        logic add;
        logic done;
        logic [FILLS_W-1:0] fills_nxt;
        logic [1:0] pending_nxt;
        logic [1:0] valid_nxt;
        logic error_nxt;

        claim = look_fire && !look_hit && victim == LINE_W'(l);
        add = look_fire && look_index == LINE_W'(l);
        done = i_walk_done_valid && i_walk_done_line == LINE_W'(l);

        fills_nxt = fills_r[l] + (add ? fills_add : '0) - (done ? FILLS_W'(1) : '0);
        pending_nxt = (claim ? 2'b00 : beat_pending_r[l]) | (add ? fetch_beats : 2'b00);
        valid_nxt = claim ? 2'b00 : beat_valid_r[l];
        error_nxt = (claim ? 1'b0 : error_r[l]) || (done && i_walk_done_error);

        // Beats become usable together, once every burst into the line has finished
        if (fills_nxt == '0) begin
          valid_nxt   = valid_nxt | pending_nxt;
          pending_nxt = 2'b00;
        end

        fills_r[l] <= fills_nxt;
        beat_pending_r[l] <= pending_nxt;
        beat_valid_r[l] <= valid_nxt;
        error_r[l] <= error_nxt;

        if (claim) begin
          tag_valid_r[l]   <= 1'b1;
          tag_qid_r[l]     <= job_r.qid;
          tag_summary_r[l] <= job_r.summary;
          tag_page_r[l]    <= look_line;
        end else if (i_retire_valid && tag_qid_r[l] == i_retire_qid) begin
          tag_valid_r[l] <= 1'b0;
        end
      end
    end
  end

  // Line RAM
  assign ram_raddr = RAM_ADDR_W'({lq_head.line, emit_index[3]});

  bmb_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_lines (
      .i_clk  (i_clk),
      .i_re   (emit_fire),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (i_walk_beat_valid),
      .i_waddr(RAM_ADDR_W'({i_walk_beat_line, i_walk_beat_word[0]})),
      .i_wdata(i_walk_beat_data)
  );

  // Line queue between lookup and emit
  assign lq_head = lq_r[lq_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lq_valid_r <= '0;
      lq_head_r  <= '0;
      lq_tail_r  <= '0;
    end else begin
      if (look_fire) begin
        lq_valid_r[lq_tail_r] <= 1'b1;
        lq_tail_r <= lq_tail_r + LQ_PTR_W'(1);
      end
      if (lq_pop) begin
        lq_valid_r[lq_head_r] <= 1'b0;
        lq_head_r <= lq_head_r + LQ_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_fire) begin
      lq_r[lq_tail_r].qid <= job_r.qid;
      lq_r[lq_tail_r].line <= look_index;
      lq_r[lq_tail_r].first <= look_first;
      lq_r[lq_tail_r].last <= look_last;
      lq_r[lq_tail_r].pool_pages <= job_r.pool_pages;
    end
  end

  // Emit in job order
  // A queued line of an aborted entry leaves at once, and its fill still completes.
  assign emit_index = emit_started_r ? emit_index_r : lq_head.first;
  assign emit_drop = lq_valid_r[lq_head_r] && i_abort[lq_head.qid];
  assign emit_ready = lq_valid_r[lq_head_r] && beat_valid_r[lq_head.line][emit_index[3]];
  assign read_move = read_valid_r && out_room;
  assign emit_fire = emit_ready && !emit_drop && (!read_valid_r || read_move);
  assign lq_pop = emit_drop || emit_fire && emit_index == lq_head.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_started_r <= 1'b0;
      emit_index_r   <= '0;
    end else if (emit_drop) begin
      emit_started_r <= 1'b0;
    end else if (emit_fire) begin
      emit_started_r <= !lq_pop;
      emit_index_r   <= emit_index + 4'd1;
    end
  end

  // Read stage
  // The line can leave the queue as its last entry is read, so the read stage keeps
  // what the output register needs from it. A queued line is never claimed, so its tag
  // still gives the logical page.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else if (emit_fire || read_move) begin
      read_valid_r <= emit_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_fire) begin
      read_qid_r   <= lq_head.qid;
      read_lpage_r <= LPAGE_W'({tag_page_r[lq_head.line], emit_index});
      read_pool_r  <= lq_head.pool_pages;
      read_skip_r  <= error_r[lq_head.line];
    end
  end

  assign read_page = ram_rdata[read_lpage_r[2:0]*PAGE_W+:PAGE_W];

  // Output FIFO
  // Room is taken from the registered flags only, so sched's ready never reaches the RAM
  // read or the emit side in the same cycle.
  assign out_room = !(&out_valid_r);
  assign o_xlat_valid = out_valid_r[out_rd_r];
  assign o_xlat = out_r[out_rd_r];
  assign out_pop = o_xlat_valid && i_xlat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
      out_rd_r <= 1'b0;
      out_wr_r <= 1'b0;
    end else begin
      if (read_move) begin
        out_valid_r[out_wr_r] <= 1'b1;
        out_wr_r <= !out_wr_r;
      end
      if (out_pop) begin
        out_valid_r[out_rd_r] <= 1'b0;
        out_rd_r <= !out_rd_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_move) begin
      out_r[out_wr_r].qid <= read_qid_r;
      out_r[out_wr_r].lpage <= read_lpage_r;
      out_r[out_wr_r].page <= read_page;
      out_r[out_wr_r].out_of_range <= !read_skip_r && read_page >= read_pool_r;
      out_r[out_wr_r].skip <= read_skip_r;
    end
  end

  // Busy per queue entry
  // Queued lines and the translations being read or waiting count too, so an entry never retires while
  // something tagged with it could still reach sched after the entry is reused.
  always_comb begin
    o_walk_busy = '0;
    if (job_valid_r) o_walk_busy[job_r.qid] = 1'b1;
    for (int l = 0; l < LINES; l++) begin
      if (fills_r[l] != '0) o_walk_busy[tag_qid_r[l]] = 1'b1;
    end
    for (int k = 0; k < LOOKAHEAD; k++) begin
      if (lq_valid_r[k]) o_walk_busy[lq_r[k].qid] = 1'b1;
    end
    if (read_valid_r) o_walk_busy[read_qid_r] = 1'b1;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (out_valid_r[k]) o_walk_busy[out_r[k].qid] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ))
  else $error("bmb_bwalk: job changed before it was taken");

  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r && !job_done |=> job_valid_r && $stable(
      job_r
  ))
  else $error("bmb_bwalk: job register changed before its lookup finished");

  a_job_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> i_job.first_page <= i_job.last_page)
  else $error("bmb_bwalk: job with first page past last page");

  a_job_in_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> 32'(i_job.last_page) < MAX_CONTEXT / PAGE_TOKENS)
  else $error("bmb_bwalk: job page %0d beyond the longest context", i_job.last_page);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("bmb_bwalk: read request changed while waiting");

  a_xlat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xlat_valid && !i_xlat_ready |=> o_xlat_valid && $stable(
      o_xlat
  ))
  else $error("bmb_bwalk: translation changed while waiting");

  a_no_read_when_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) look_fire |-> !i_abort[job_r.qid])
  else $error("bmb_bwalk: block-table lookup for aborted entry %0d", job_r.qid);

  a_retire_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> !o_walk_busy[i_retire_qid])
  else $error("bmb_bwalk: entry %0d retired while busy", i_retire_qid);

  a_victim_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_fire && !look_hit |-> fills_r[victim] == '0 && !queued[victim])
  else $error("bmb_bwalk: line %0d evicted while filling or queued", victim);

  a_victim_not_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_fire && !look_hit && keep[victim] |-> &keep)
  else
    $error("bmb_bwalk: line %0d of the job's entry evicted while another line was spare", victim);

  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("bmb_bwalk: two lines hold the same tag");

  a_hit_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_fire && look_hit |-> tag_valid_r[hit_line] && !error_r[hit_line] &&
      tag_qid_r[hit_line] == job_r.qid && tag_summary_r[hit_line] == job_r.summary &&
      tag_page_r[hit_line] == look_line)
  else $error("bmb_bwalk: hit on line %0d of another entry", hit_line);

  a_fetch_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_fire |->
      (!fetch_beats[0] || 32'({look_line, 4'd7}) >= job_r.first_page &&
       32'({look_line, 4'd0}) <= job_r.last_page) &&
      (!fetch_beats[1] || 32'({look_line, 4'd15}) >= job_r.first_page &&
       32'({look_line, 4'd8}) <= job_r.last_page))
  else $error("bmb_bwalk: block-table beat requested outside the job");

  a_lookup_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r && started_r |-> next_line_r > job_first_line && next_line_r <= job_last_line)
  else $error("bmb_bwalk: lookup of line %0d outside the job", next_line_r);

  a_beat_to_filling_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_beat_valid |-> fills_r[i_walk_beat_line] != '0 &&
      beat_pending_r[i_walk_beat_line][i_walk_beat_word[0]])
  else $error("bmb_bwalk: block-table beat for line %0d that is not filling", i_walk_beat_line);

  a_done_to_filling_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_done_valid |-> fills_r[i_walk_done_line] != '0)
  else $error("bmb_bwalk: fill done for idle line %0d", i_walk_done_line);

  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_fire |-> !i_walk_beat_valid || ram_raddr != RAM_ADDR_W'({
      i_walk_beat_line, i_walk_beat_word[0]
  }))
  else $error("bmb_bwalk: line RAM read of a beat being written");

  a_beat_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_beat_valid |-> i_walk_beat_word[WORD_ADDR_W-1:1] == '0)
  else $error("bmb_bwalk: block-table beat word %0d beyond the line", i_walk_beat_word);

  a_retire_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> !(i_job_valid && i_job.qid == i_retire_qid) &&
      !(job_valid_r && job_r.qid == i_retire_qid))
  else $error("bmb_bwalk: retire of entry %0d with a job waiting", i_retire_qid);

  for (genvar l = 0; l < LINES; l++) begin : g_line_check
    a_retire_not_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid && tag_valid_r[l] && tag_qid_r[l] == i_retire_qid |->
        fills_r[l] == '0 && !queued[l])
    else $error("bmb_bwalk: line %0d dropped while in use", l);

    a_retire_drops_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid && tag_qid_r[l] == i_retire_qid |=>
        !(tag_valid_r[l] && tag_qid_r[l] == $past(
        i_retire_qid
    )))
    else $error("bmb_bwalk: line %0d kept after its entry retired", l);

    // Prefetch stays within the lines waiting to be emitted, except for the fills of an
    // aborted entry, whose lines leave the queue at once.
    a_fill_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fills_r[l] != '0 |-> queued[l] || i_abort[tag_qid_r[l]])
    else $error("bmb_bwalk: line %0d filling with nothing to emit", l);

    a_claim_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        look_fire && !look_hit && victim == LINE_W'(l) |=>
        tag_summary_r[l] == $past(
        job_r.summary
    ) && tag_page_r[l] == $past(
        look_line
    ))
    else $error("bmb_bwalk: line %0d claimed with the tag of another table or line", l);

    for (genvar m = l + 1; m < LINES; m++) begin : g_pair
      a_order_total :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          older_r[l][m] != older_r[m][l] && !older_r[l][l])
      else $error("bmb_bwalk: recency order of lines %0d and %0d broken", l, m);

      a_tags_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          keep[l] && keep[m] |->
          {tag_summary_r[l], tag_page_r[l]} != {tag_summary_r[m], tag_page_r[m]})
      else $error("bmb_bwalk: lines %0d and %0d hold the same table line", l, m);
    end

  end

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_move |-> !out_valid_r[out_wr_r])
  else $error("bmb_bwalk: translation written over a waiting one");

  a_out_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_wr_r == out_rd_r) == (out_valid_r == '0 || &out_valid_r))
  else $error("bmb_bwalk: output FIFO pointers disagree with its valid bits");

  // Table of every queued line as the lookup saw it, against the line's tag at emit
  logic [LOOKAHEAD-1:0] lq_summary_r;

  always_ff @(posedge i_clk) begin
    if (look_fire) lq_summary_r[lq_tail_r] <= job_r.summary;
  end

  a_emit_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_fire |-> tag_summary_r[lq_head.line] == lq_summary_r[lq_head_r])
  else $error("bmb_bwalk: line %0d emitted for the other table", lq_head.line);

  a_lq_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lq_tail_r == lq_head_r) == (lq_valid_r == '0 || &lq_valid_r))
  else $error("bmb_bwalk: line queue pointers disagree with its valid bits");

  // Logical pages against the jobs taken. A copy of every job in flight, oldest first,
  // gives the page each translation must carry. An abort lets the walker drop any tail
  // of its entry's jobs, so the check stops while any entry is aborted and starts again
  // once the walker is empty.
  localparam int SHADOW_DEPTH = 8;
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH + 1);

  walk_job_t shadow_r[SHADOW_DEPTH];
  logic [SHADOW_W-1:0] shadow_count_r;
  logic [SHADOW_W-1:0] shadow_count_nxt;
  logic [LPAGE_W-1:0] shadow_next_r;
  logic shadow_started_r;
  logic shadow_armed_r;
  logic walker_empty;
  logic shadow_arm;
  logic shadow_push;
  logic shadow_pop;
  logic [LPAGE_W-1:0] expected_lpage;

  assign walker_empty = !job_valid_r && lq_valid_r == '0 && !read_valid_r && out_valid_r == '0;
  assign shadow_arm = shadow_armed_r || walker_empty && i_abort == '0;
  assign shadow_push = i_job_valid && o_job_ready && shadow_arm && i_abort == '0;
  assign shadow_count_nxt = shadow_count_r + SHADOW_W'(shadow_push) - SHADOW_W'(shadow_pop);
  assign expected_lpage = shadow_started_r ? shadow_next_r : LPAGE_W'(shadow_r[0].first_page);
  assign shadow_pop = shadow_armed_r && out_pop && o_xlat.lpage == LPAGE_W'(shadow_r[0].last_page);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort != '0) begin
      shadow_count_r   <= '0;
      shadow_started_r <= 1'b0;
      shadow_armed_r   <= 1'b0;
    end else begin
      shadow_armed_r <= shadow_arm;
      if (shadow_armed_r && out_pop) begin
        shadow_started_r <= !shadow_pop;
        shadow_next_r <= o_xlat.lpage + LPAGE_W'(1);
      end
      for (int k = 0; k < SHADOW_DEPTH; k++) begin
        if (shadow_pop && k < SHADOW_DEPTH - 1) shadow_r[k] <= shadow_r[k+1];
      end
      for (int k = 0; k < SHADOW_DEPTH; k++) begin
        if (shadow_push && SHADOW_W'(k + 1) == shadow_count_nxt) shadow_r[k] <= i_job;
      end
      shadow_count_r <= shadow_count_nxt;
    end
  end

  a_lpage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_armed_r && out_pop |-> shadow_count_r != '0 && o_xlat.qid == shadow_r[0].qid &&
      o_xlat.lpage == expected_lpage)
  else
    $error(
        "bmb_bwalk: translation of entry %0d page %0d, expected entry %0d page %0d",
        o_xlat.qid,
        o_xlat.lpage,
        shadow_r[0].qid,
        expected_lpage
    );

  a_shadow_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_push |-> shadow_count_r < SHADOW_W'(SHADOW_DEPTH) || shadow_pop)
  else $error("bmb_bwalk: more jobs in flight than the order check holds");
`endif

endmodule
