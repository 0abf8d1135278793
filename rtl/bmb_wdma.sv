// AXI write master shared by bmb_norm, bmb_kvapp and bmb_cmdq.
// We take one whole burst at a time from a source, round-robin per burst, into a 64-beat
// ring buffer. The readys are registers, set a cycle ahead for one source when a burst of
// the largest size fits. Once a burst's last beat is in, its AW and its W beats go out
// independently, the W beats from the buffer without gaps. Every write uses AWID 0, so a
// FIFO of issued bursts matches the B responses in order.
module bmb_wdma
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // bmb_norm
    input  logic     i_norm_req_valid,
    output logic     o_norm_req_ready,
    input  wr_req_t  i_norm_req,
    input  logic     i_norm_beat_valid,
    output logic     o_norm_beat_ready,
    input  wr_beat_t i_norm_beat,

    // bmb_kvapp
    input  logic     i_kvapp_req_valid,
    output logic     o_kvapp_req_ready,
    input  wr_req_t  i_kvapp_req,
    input  logic     i_kvapp_beat_valid,
    output logic     o_kvapp_beat_ready,
    input  wr_beat_t i_kvapp_beat,

    // bmb_cmdq
    input  logic     i_cmdq_req_valid,
    output logic     o_cmdq_req_ready,
    input  wr_req_t  i_cmdq_req,
    input  logic     i_cmdq_beat_valid,
    output logic     o_cmdq_beat_ready,
    input  wr_beat_t i_cmdq_beat,

    // AXI write address
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic  [ AXI_ID_W-1:0] o_awid,
    output addr_t                 o_awaddr,
    output logic  [AXI_LEN_W-1:0] o_awlen,
    output logic  [          2:0] o_awsize,
    output logic  [          1:0] o_awburst,

    // AXI write data
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    // AXI write response
    input  logic                i_bvalid,
    output logic                o_bready,
    // Every write uses ID 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_ID_W-1:0] i_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         1:0] i_bresp,

    // Responses and per-descriptor busy
    output logic                       o_wr_resp_valid,
    output wr_resp_t                   o_wr_resp,
    output logic     [QUEUE_DEPTH-1:0] o_wr_busy
);

  localparam int SOURCES = 3;
  localparam int BUF_DEPTH = 64;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int BUF_COUNT_W = BUF_ADDR_W + 1;
  localparam int BUF_TILE_W = 64;
  localparam int BUF_WORD_W = (AXI_DATA_W + AXI_STRB_W + BUF_TILE_W - 1) / BUF_TILE_W * BUF_TILE_W;
  localparam int BEAT_COUNT_W = BURST_LEN_W + 1;
  localparam int TABLE_DEPTH = 8;
  localparam int TABLE_PTR_W = $clog2(TABLE_DEPTH);
  localparam int TABLE_COUNT_W = TABLE_PTR_W + 1;
  localparam int RESP_DEPTH = 32;
  localparam int RESP_PTR_W = $clog2(RESP_DEPTH);
  localparam int RESP_COUNT_W = RESP_PTR_W + 1;
  localparam int BUSY_W = 6;

  typedef struct packed {
    wr_src_e src;
    qid_t qid;
    logic [WR_TAG_W-1:0] tag;
  } resp_info_t;

  // Source arrays, indexed by wr_src_e
  logic       [      SOURCES-1:0] req_valid;
  wr_req_t                        req             [    SOURCES];
  logic       [      SOURCES-1:0] beat_valid;
  wr_beat_t                       beat            [    SOURCES];
  logic       [      SOURCES-1:0] req_ready_r;
  logic       [      SOURCES-1:0] beat_ready_r;

  // Ingress
  wr_src_e                        last_src_r;
  wr_src_e                        last_src_nxt;
  logic       [      SOURCES-1:0] pending;
  wr_src_e                        next_src;
  logic                           next_waiting;
  logic                           grant_ok;
  wr_src_e                        grant_src_r;
  wr_req_t                        pick_req;
  logic                           admit;
  logic                           in_active_r;
  logic                           in_active_nxt;
  wr_src_e                        in_src_r;
  wr_src_e                        in_src_nxt;
  logic       [ BEAT_COUNT_W-1:0] in_left_r;
  logic       [ BEAT_COUNT_W-1:0] in_left_nxt;
  wr_src_e                        beat_src;
  logic                           beat_take;
  wr_beat_t                       beat_in;
  logic       [   BUF_ADDR_W-1:0] wr_addr_r;
  logic       [  BUF_COUNT_W-1:0] used_r;
  logic       [  BUF_COUNT_W-1:0] used_nxt;

  // Burst table, AW and W each walk it on their own count up to tail_cnt_r
  addr_t                          table_addr_r    [TABLE_DEPTH];
  logic       [  BURST_LEN_W-1:0] table_len_r     [TABLE_DEPTH];
  resp_info_t                     table_info_r    [TABLE_DEPTH];
  logic       [TABLE_COUNT_W-1:0] tail_cnt_r;
  logic       [TABLE_COUNT_W-1:0] aw_cnt_r;
  logic       [TABLE_COUNT_W-1:0] w_cnt_r;
  logic       [TABLE_COUNT_W-1:0] complete_cnt;
  logic       [  TABLE_PTR_W-1:0] tail_ptr;
  logic       [  TABLE_PTR_W-1:0] aw_ptr;
  logic       [  TABLE_PTR_W-1:0] w_ptr;
  logic       [TABLE_COUNT_W-1:0] aw_left_nxt;
  logic       [TABLE_COUNT_W-1:0] w_left_nxt;
  logic       [TABLE_COUNT_W-1:0] table_used_nxt;
  logic                           aw_fire;

  // W stream
  logic                           w_read;
  logic       [   BUF_ADDR_W-1:0] rd_addr_r;
  logic       [  BURST_LEN_W-1:0] rd_beat_r;
  logic                           rd_last;
  logic                           w_valid_r;
  logic                           w_last_r;
  logic       [   BUF_WORD_W-1:0] buf_wdata;
  // The padding up to whole RAM tiles is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   BUF_WORD_W-1:0] buf_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // B responses
  resp_info_t                     resp_info_r     [ RESP_DEPTH];
  logic       [ RESP_COUNT_W-1:0] resp_head_r;
  logic       [ RESP_COUNT_W-1:0] resp_tail_r;
  logic                           resp_full;
  logic                           b_fire;
  resp_info_t                     b_info;
  logic                           wr_resp_valid_r;
  wr_resp_t                       wr_resp_r;
  logic       [       BUSY_W-1:0] busy_cnt_r      [QUEUE_DEPTH];

  assign req_valid[SRC_NORM] = i_norm_req_valid;
  assign req_valid[SRC_KVAPP] = i_kvapp_req_valid;
  assign req_valid[SRC_CMDQ] = i_cmdq_req_valid;
  assign req[SRC_NORM] = i_norm_req;
  assign req[SRC_KVAPP] = i_kvapp_req;
  assign req[SRC_CMDQ] = i_cmdq_req;
  assign beat_valid[SRC_NORM] = i_norm_beat_valid;
  assign beat_valid[SRC_KVAPP] = i_kvapp_beat_valid;
  assign beat_valid[SRC_CMDQ] = i_cmdq_beat_valid;
  assign beat[SRC_NORM] = i_norm_beat;
  assign beat[SRC_KVAPP] = i_kvapp_beat;
  assign beat[SRC_CMDQ] = i_cmdq_beat;

  assign tail_ptr = tail_cnt_r[TABLE_PTR_W-1:0];
  assign aw_ptr = aw_cnt_r[TABLE_PTR_W-1:0];
  assign w_ptr = w_cnt_r[TABLE_PTR_W-1:0];

  // Admission
  // A source whose request is up when its ready is set is admitted in that cycle.
  assign admit = |(req_valid & req_ready_r);
  assign pick_req = req[grant_src_r];
  assign last_src_nxt = admit ? grant_src_r : last_src_r;

  // The first beat may come with its request
  assign beat_src = in_active_r ? in_src_r : grant_src_r;
  assign beat_in = beat[beat_src];
  assign beat_take = |(beat_valid & beat_ready_r);

  always_comb begin
    in_left_nxt = in_left_r;
    if (admit) begin
      in_left_nxt = BEAT_COUNT_W'(pick_req.len) + BEAT_COUNT_W'(1);
    end
    if (beat_take) begin
      in_left_nxt = in_left_nxt - BEAT_COUNT_W'(1);
    end
  end

  assign in_active_nxt = in_left_nxt != '0;
  assign in_src_nxt = admit ? grant_src_r : in_src_r;

  // Next cycle's grant, round-robin after the last admitted source over the requests
  // still waiting. With none waiting the grant stays, so a source that asks again right
  // after its burst is admitted at once.
  assign pending = req_valid & ~req_ready_r;

  always_comb begin
    next_src = grant_src_r;
    next_waiting = 1'b0;
    for (int offset = SOURCES; offset >= 1; offset--) begin
      int candidate;
      candidate = int'(last_src_nxt) + offset;
      if (candidate >= SOURCES) begin
        candidate -= SOURCES;
      end
      if (pending[candidate]) begin
        next_src = wr_src_e'(candidate);
        next_waiting = 1'b1;
      end
    end
  end

  // The length of a request that is not up yet is unknown, so a grant needs room for
  // the longest burst. A table entry stays taken until both AW and W have passed it,
  // because either can run ahead of the other.
  assign aw_left_nxt = tail_cnt_r - aw_cnt_r - TABLE_COUNT_W'(aw_fire);
  assign w_left_nxt = tail_cnt_r - w_cnt_r - TABLE_COUNT_W'(w_read && rd_last);
  assign table_used_nxt = TABLE_COUNT_W'(admit) + (aw_left_nxt > w_left_nxt ? aw_left_nxt :
      w_left_nxt);
  assign grant_ok = !in_active_nxt && table_used_nxt != TABLE_COUNT_W'(TABLE_DEPTH) &&
      used_nxt <= BUF_COUNT_W'(BUF_DEPTH - MAX_BURST_BEATS);

  // The first beat is made ready only with a request that is already waiting. A grant
  // that only keeps the last source could otherwise take a beat whose request is not up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_src_r  <= SRC_NORM;
      req_ready_r  <= '0;
      beat_ready_r <= '0;
    end else begin
      grant_src_r <= next_src;
      req_ready_r <= grant_ok ? SOURCES'(1) << next_src : '0;
      beat_ready_r <= grant_ok && next_waiting ? SOURCES'(1) << next_src :
          in_active_nxt ? SOURCES'(1) << in_src_nxt : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_src_r <= SRC_NORM;
      in_active_r <= 1'b0;
      in_src_r <= SRC_NORM;
      in_left_r <= '0;
      wr_addr_r <= '0;
      tail_cnt_r <= '0;
    end else begin
      last_src_r  <= last_src_nxt;
      in_left_r   <= in_left_nxt;
      in_active_r <= in_active_nxt;
      in_src_r    <= in_src_nxt;
      if (admit) begin
        tail_cnt_r <= tail_cnt_r + TABLE_COUNT_W'(1);
      end
      if (beat_take) begin
        wr_addr_r <= wr_addr_r + BUF_ADDR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit) begin
      table_addr_r[tail_ptr] <= pick_req.addr;
      table_len_r[tail_ptr] <= pick_req.len;
      table_info_r[tail_ptr].src <= grant_src_r;
      table_info_r[tail_ptr].qid <= pick_req.qid;
      table_info_r[tail_ptr].tag <= pick_req.tag;
    end
  end

  // Buffer, a beat's data and strobes in one word
  assign buf_wdata = BUF_WORD_W'({beat_in.strb, beat_in.data});

  bmb_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BUF_WORD_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_re   (w_read),
      .i_raddr(rd_addr_r),
      .o_rdata(buf_rdata),
      .i_we   (beat_take),
      .i_waddr(wr_addr_r),
      .i_wdata(buf_wdata)
  );

  // Room is reserved for the whole burst on admission and returned beat by beat
  // as the W stream reads it out.
  assign used_nxt = used_r + (admit ? BUF_COUNT_W'(pick_req.len) + BUF_COUNT_W'(1) : '0) -
      BUF_COUNT_W'(w_read);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_nxt;
    end
  end

  // Write address
  // Only the newest table entry can still be filling.
  assign complete_cnt = tail_cnt_r - TABLE_COUNT_W'(in_active_r);
  assign resp_full = resp_tail_r - resp_head_r == RESP_COUNT_W'(RESP_DEPTH);
  assign o_awvalid = aw_cnt_r != complete_cnt && !resp_full;
  assign aw_fire = o_awvalid && i_awready;
  assign o_awid = '0;
  assign o_awaddr = table_addr_r[aw_ptr];
  assign o_awlen = AXI_LEN_W'(table_len_r[aw_ptr]);
  assign o_awsize = AXI_SIZE_32B;
  assign o_awburst = AXI_BURST_INCR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_cnt_r <= '0;
    end else if (aw_fire) begin
      aw_cnt_r <= aw_cnt_r + TABLE_COUNT_W'(1);
    end
  end

  // Write data
  // The buffer output is the W register. The next beat is read in the cycle that the
  // current one is taken, which keeps W back to back while WREADY stays high. W does not
  // wait for AW, because a slave may hold AWREADY until it sees WVALID.
  assign rd_last = rd_beat_r == table_len_r[w_ptr];
  assign w_read  = w_cnt_r != complete_cnt && (!w_valid_r || i_wready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_last_r  <= 1'b0;
      rd_addr_r <= '0;
      rd_beat_r <= '0;
      w_cnt_r   <= '0;
    end else begin
      if (w_read) begin
        w_valid_r <= 1'b1;
        w_last_r  <= rd_last;
        rd_addr_r <= rd_addr_r + BUF_ADDR_W'(1);
        if (rd_last) begin
          rd_beat_r <= '0;
          w_cnt_r   <= w_cnt_r + TABLE_COUNT_W'(1);
        end else begin
          rd_beat_r <= rd_beat_r + BURST_LEN_W'(1);
        end
      end else if (i_wready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  assign o_wvalid = w_valid_r;
  assign o_wdata  = buf_rdata[AXI_DATA_W-1:0];
  assign o_wstrb  = buf_rdata[AXI_DATA_W+:AXI_STRB_W];
  assign o_wlast  = w_last_r;

  // Write response
  assign o_bready = i_rst_n;
  assign b_fire   = i_bvalid && i_rst_n;
  assign b_info   = resp_info_r[resp_head_r[RESP_PTR_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_head_r <= '0;
      resp_tail_r <= '0;
      wr_resp_valid_r <= 1'b0;
      wr_resp_r <= '0;
    end else begin
      wr_resp_valid_r <= b_fire;
      if (aw_fire) begin
        resp_tail_r <= resp_tail_r + RESP_COUNT_W'(1);
      end
      if (b_fire) begin
        resp_head_r <= resp_head_r + RESP_COUNT_W'(1);
        wr_resp_r.src <= b_info.src;
        wr_resp_r.qid <= b_info.qid;
        wr_resp_r.tag <= b_info.tag;
        wr_resp_r.error <= i_bresp != AXI_RESP_OKAY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      resp_info_r[resp_tail_r[RESP_PTR_W-1:0]] <= table_info_r[aw_ptr];
    end
  end

  assign o_wr_resp_valid = wr_resp_valid_r;
  assign o_wr_resp = wr_resp_r;

  // Busy per descriptor, from request handshake to the response pulse. A burst stays
  // busy until its response, error or not, is in front of cmdq and sched, so cmdq
  // never retires an entry a cycle before it sees that entry's write error.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_cnt_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_cnt_r[q] <= busy_cnt_r[q] + BUSY_W'(admit && pick_req.qid == qid_t'(q)) -
            BUSY_W'(wr_resp_valid_r && wr_resp_r.qid == qid_t'(q));
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      o_wr_busy[q] = busy_cnt_r[q] != '0;
    end
  end

  assign o_norm_req_ready   = req_ready_r[SRC_NORM];
  assign o_kvapp_req_ready  = req_ready_r[SRC_KVAPP];
  assign o_cmdq_req_ready   = req_ready_r[SRC_CMDQ];
  assign o_norm_beat_ready  = beat_ready_r[SRC_NORM];
  assign o_kvapp_beat_ready = beat_ready_r[SRC_KVAPP];
  assign o_cmdq_beat_ready  = beat_ready_r[SRC_CMDQ];

  // Assertions
`ifndef SYNTHESIS
  // Lengths of admitted bursts whose W beats have not all gone, and the beats held in
  // the buffer. The table can free an entry when its last beat is read, so one more burst
  // can sit in the W register than the table holds.
  localparam int CHECK_DEPTH = 2 * TABLE_DEPTH;
  localparam int CHECK_PTR_W = $clog2(CHECK_DEPTH);

  logic [BURST_LEN_W-1:0] check_len_r     [CHECK_DEPTH];
  logic [  CHECK_PTR_W:0] check_head_r;
  logic [  CHECK_PTR_W:0] check_tail_r;
  logic [BURST_LEN_W-1:0] check_beat_r;
  logic [BUF_COUNT_W-1:0] check_buffered_r;
  logic                   w_fire;

  assign w_fire = o_wvalid && i_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_head_r <= '0;
      check_tail_r <= '0;
      check_beat_r <= '0;
      check_buffered_r <= '0;
    end else begin
      check_buffered_r <= check_buffered_r + BUF_COUNT_W'(beat_take) - BUF_COUNT_W'(w_read);
      if (admit) begin
        check_len_r[check_tail_r[CHECK_PTR_W-1:0]] <= pick_req.len;
        check_tail_r <= check_tail_r + (CHECK_PTR_W + 1)'(1);
      end
      if (w_fire) begin
        if (o_wlast) begin
          check_head_r <= check_head_r + (CHECK_PTR_W + 1)'(1);
          check_beat_r <= '0;
        end else begin
          check_beat_r <= check_beat_r + BURST_LEN_W'(1);
        end
      end
    end
  end

  a_w_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid |-> check_head_r != check_tail_r);

  // A burst starts on W only with all its beats in the buffer, so W has no gaps
  a_w_burst_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_read && rd_beat_r == '0 |-> check_buffered_r > BUF_COUNT_W'(table_len_r[w_ptr]));

  // AW and W leave the table in admission order, and neither passes the filling entry
  a_aw_w_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_cnt_r - aw_cnt_r >= TABLE_COUNT_W'(in_active_r) &&
      tail_cnt_r - w_cnt_r >= TABLE_COUNT_W'(in_active_r));

  a_check_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_tail_r - check_head_r <= (CHECK_PTR_W + 1)'(TABLE_DEPTH + 1));

  a_w_within_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire |-> check_beat_r <= check_len_r[check_head_r[CHECK_PTR_W-1:0]]);

  a_wlast_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire |-> o_wlast == (check_beat_r == check_len_r[check_head_r[CHECK_PTR_W-1:0]]));

  a_b_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> resp_head_r != resp_tail_r);

  a_bid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid == '0);

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= BUF_COUNT_W'(BUF_DEPTH));

  a_table_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_cnt_r - w_cnt_r <= TABLE_COUNT_W'(TABLE_DEPTH) &&
      tail_cnt_r - aw_cnt_r <= TABLE_COUNT_W'(TABLE_DEPTH));

  a_source_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> beat_in.last == (in_left_nxt == '0));

  a_beat_with_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take |-> in_active_r || admit);

  // The registered grant admits only what the old combinational check would have
  a_admit_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> !in_active_r && tail_cnt_r - w_cnt_r != TABLE_COUNT_W'(TABLE_DEPTH) &&
      tail_cnt_r - aw_cnt_r != TABLE_COUNT_W'(TABLE_DEPTH) &&
      used_r + BUF_COUNT_W'(pick_req.len) < BUF_COUNT_W'(BUF_DEPTH))
  else $error("bmb_wdma: burst of %0d beats admitted with %0d used", pick_req.len + 1, used_r);

  a_req_ready_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_ready_r));

  a_beat_ready_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(beat_ready_r));

  // A first beat is ready only for a request that was waiting, so that request is taken
  a_first_beat_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_active_r && beat_ready_r != '0 |-> admit && beat_ready_r == req_ready_r);

  a_busy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_resp_valid_r |-> busy_cnt_r[wr_resp_r.qid] != '0);

  // Each count equals the entry's bursts in the table before AW, in the response FIFO
  // and in the response register
  logic [BUSY_W-1:0] busy_model[QUEUE_DEPTH];

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      busy_model[q] = BUSY_W'(wr_resp_valid_r && wr_resp_r.qid == qid_t'(q));
    end
    for (int e = 0; e < TABLE_DEPTH; e++) begin
      if (TABLE_COUNT_W'(e) < tail_cnt_r - aw_cnt_r) begin
        busy_model[table_info_r[aw_ptr+TABLE_PTR_W'(e)].qid] += BUSY_W'(1);
      end
    end
    for (int e = 0; e < RESP_DEPTH; e++) begin
      if (RESP_COUNT_W'(e) < resp_tail_r - resp_head_r) begin
        busy_model[resp_info_r[resp_head_r[RESP_PTR_W-1:0]+RESP_PTR_W'(e)].qid] += BUSY_W'(1);
      end
    end
  end

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_busy_check
    a_busy_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cnt_r[q] == busy_model[q])
    else $error("bmb_wdma: busy count of qid %0d is %0d, %0d bursts open", q, busy_cnt_r[q],
                busy_model[q]);
  end

  a_busy_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> busy_cnt_r[pick_req.qid] != '1);

  a_resp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_tail_r - resp_head_r <= RESP_COUNT_W'(RESP_DEPTH));

  // A response carries the source, entry and tag its burst was admitted with
  a_resp_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_resp_valid_r |-> wr_resp_r.src == SRC_NORM || wr_resp_r.src == SRC_KVAPP ||
      wr_resp_r.src == SRC_CMDQ);

  localparam int ORDER_DEPTH = 64;
  localparam int ORDER_PTR_W = $clog2(ORDER_DEPTH);

  resp_info_t             order_info_r[ORDER_DEPTH];
  logic [ORDER_PTR_W-1:0] order_head_r;
  logic [ORDER_PTR_W-1:0] order_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r <= '0;
      order_tail_r <= '0;
    end else begin
      if (admit) begin
        order_info_r[order_tail_r] <= '{src: grant_src_r, qid: pick_req.qid, tag: pick_req.tag};
        order_tail_r <= order_tail_r + ORDER_PTR_W'(1);
      end
      if (wr_resp_valid_r) begin
        order_head_r <= order_head_r + ORDER_PTR_W'(1);
      end
    end
  end

  a_resp_matches_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_resp_valid_r |-> order_head_r != order_tail_r &&
      wr_resp_r.src == order_info_r[order_head_r].src &&
      wr_resp_r.qid == order_info_r[order_head_r].qid &&
      wr_resp_r.tag == order_info_r[order_head_r].tag)
  else $error("bmb_wdma: response src %0d qid %0d tag %0d out of burst order", wr_resp_r.src,
              wr_resp_r.qid, wr_resp_r.tag);

  a_resp_follows_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |=> o_wr_resp_valid &&
      o_wr_resp.error == (($past(i_bresp)) != AXI_RESP_OKAY));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=>
      o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=>
      o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ));

  a_norm_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_req_valid && !o_norm_req_ready |=> i_norm_req_valid && $stable(
      i_norm_req
  ));

  a_kvapp_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kvapp_req_valid && !o_kvapp_req_ready |=> i_kvapp_req_valid && $stable(
      i_kvapp_req
  ));

  a_cmdq_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmdq_req_valid && !o_cmdq_req_ready |=> i_cmdq_req_valid && $stable(
      i_cmdq_req
  ));

  a_norm_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_beat_valid && !o_norm_beat_ready |=> i_norm_beat_valid && $stable(i_norm_beat))
  else $error("bmb_wdma: norm beat dropped or changed while waiting");

  a_kvapp_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kvapp_beat_valid && !o_kvapp_beat_ready |=> i_kvapp_beat_valid && $stable(i_kvapp_beat))
  else $error("bmb_wdma: kvapp beat dropped or changed while waiting");

  a_cmdq_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmdq_beat_valid && !o_cmdq_beat_ready |=> i_cmdq_beat_valid && $stable(i_cmdq_beat))
  else $error("bmb_wdma: cmdq beat dropped or changed while waiting");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> ORDER_PTR_W'(order_tail_r + ORDER_PTR_W'(1)) != order_head_r)
  else $error("bmb_wdma: more than %0d bursts waiting for their responses", ORDER_DEPTH - 1);
`endif

endmodule
