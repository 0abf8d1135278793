// bmb_wdma alone: three random sources against a random AXI write slave that also
// answers with SLVERR and DECERR, in runs
module tb_bmb_wdma;
  import bmb_pkg::*;

  localparam int SOURCES = 3;
  localparam int BURSTS_PER_SOURCE = 400;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_REPORTS = 10;
  localparam int MAX_B_DELAY = 40;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct {
    int src;
    addr_t addr;
    int len;
    int qid;
    int tag;
    logic [AXI_DATA_W-1:0] data[MAX_BURST_BEATS];
    logic [AXI_STRB_W-1:0] strb[MAX_BURST_BEATS];
  } burst_t;

  typedef struct {
    int src;
    int qid;
    int tag;
    bit error;
  } resp_t;

  typedef struct {
    burst_t burst;
    longint due;
    longint index;
  } b_pending_t;

  logic                          clk;
  logic                          rst_n;
  longint                        cycle;
  int                            errors;
  int unsigned                   rng_state;

  // Source side
  logic        [    SOURCES-1:0] req_valid;
  wr_req_t                       req           [    SOURCES];
  logic        [    SOURCES-1:0] req_ready;
  logic        [    SOURCES-1:0] beat_valid;
  wr_beat_t                      beat          [    SOURCES];
  logic        [    SOURCES-1:0] beat_ready;

  // AXI side
  logic                          awvalid;
  logic                          awready;
  logic        [   AXI_ID_W-1:0] awid;
  addr_t                         awaddr;
  logic        [  AXI_LEN_W-1:0] awlen;
  logic        [            2:0] awsize;
  logic        [            1:0] awburst;
  logic                          wvalid;
  logic                          wready;
  logic        [ AXI_DATA_W-1:0] wdata;
  logic        [ AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          bvalid;
  logic                          bready;
  logic        [            1:0] bresp;
  logic                          wr_resp_valid;
  wr_resp_t                      wr_resp;
  logic        [QUEUE_DEPTH-1:0] wr_busy;

  // Driver and scoreboard state
  burst_t                        current       [    SOURCES];
  bit                            current_active[    SOURCES];
  bit                            request_taken [    SOURCES];
  int                            beats_sent    [    SOURCES];
  int                            bursts_made   [    SOURCES];
  burst_t                        expect_aw     [          $];
  burst_t                        expect_w      [          $];
  b_pending_t                    pending_b     [          $];
  resp_t                         expect_resp   [          $];
  int                            busy_model    [QUEUE_DEPTH];
  int                            w_beat;
  bit                            w_in_burst;
  int                            ready_percent;
  bit                            aw_waits_w;
  longint                        aw_taken;
  longint                        w_seen;
  longint                        w_bursts;
  longint                        w_beats_total;
  longint                        resps_seen;
  longint                        error_resps;
  int                            error_run;

  bmb_wdma u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_norm_req_valid  (req_valid[SRC_NORM]),
      .o_norm_req_ready  (req_ready[SRC_NORM]),
      .i_norm_req        (req[SRC_NORM]),
      .i_norm_beat_valid (beat_valid[SRC_NORM]),
      .o_norm_beat_ready (beat_ready[SRC_NORM]),
      .i_norm_beat       (beat[SRC_NORM]),
      .i_kvapp_req_valid (req_valid[SRC_KVAPP]),
      .o_kvapp_req_ready (req_ready[SRC_KVAPP]),
      .i_kvapp_req       (req[SRC_KVAPP]),
      .i_kvapp_beat_valid(beat_valid[SRC_KVAPP]),
      .o_kvapp_beat_ready(beat_ready[SRC_KVAPP]),
      .i_kvapp_beat      (beat[SRC_KVAPP]),
      .i_cmdq_req_valid  (req_valid[SRC_CMDQ]),
      .o_cmdq_req_ready  (req_ready[SRC_CMDQ]),
      .i_cmdq_req        (req[SRC_CMDQ]),
      .i_cmdq_beat_valid (beat_valid[SRC_CMDQ]),
      .o_cmdq_beat_ready (beat_ready[SRC_CMDQ]),
      .i_cmdq_beat       (beat[SRC_CMDQ]),
      .o_awvalid         (awvalid),
      .i_awready         (awready),
      .o_awid            (awid),
      .o_awaddr          (awaddr),
      .o_awlen           (awlen),
      .o_awsize          (awsize),
      .o_awburst         (awburst),
      .o_wvalid          (wvalid),
      .i_wready          (wready),
      .o_wdata           (wdata),
      .o_wstrb           (wstrb),
      .o_wlast           (wlast),
      .i_bvalid          (bvalid),
      .o_bready          (bready),
      .i_bid             ('0),
      .i_bresp           (bresp),
      .o_wr_resp_valid   (wr_resp_valid),
      .o_wr_resp         (wr_resp),
      .o_wr_busy         (wr_busy)
  );

  // xorshift32, so every simulator gives the same run for a seed
  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(random_word() % limit);
  endfunction

  function automatic bit chance(int percent);
    return random_below(100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL tb_bmb_wdma cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic burst_t make_burst(int src);
    burst_t burst;
    burst.src = src;
    burst.addr = addr_t'({random_word(), random_word()});
    burst.addr[4:0] = '0;
    burst.len = chance(30) ? 0 : random_below(MAX_BURST_BEATS);
    burst.qid = random_below(QUEUE_DEPTH);
    burst.tag = random_below(1 << WR_TAG_W);
    for (int b = 0; b < MAX_BURST_BEATS; b++) begin
      for (int word = 0; word < AXI_DATA_W / 32; word++) begin
        burst.data[b][word*32+:32] = random_word();
      end
      burst.strb[b] = chance(70) ? '1 : random_word();
    end
    return burst;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = seed * 32'h9e3779b9 + 1;
    ready_percent = 30 + random_below(71);
    aw_waits_w = $test$plusargs("aw_waits_w");
    if (aw_waits_w) begin
      $display("tb_bmb_wdma seed %0d ready %0d%%, AWREADY waits for WVALID", seed, ready_percent);
    end else begin
      $display("tb_bmb_wdma seed %0d ready %0d%%", seed, ready_percent);
    end
    cycle = 0;
    errors = 0;
    w_beat = 0;
    w_in_burst = 1'b0;
    w_beats_total = 0;
    aw_taken = 0;
    w_seen = 0;
    w_bursts = 0;
    resps_seen = 0;
    error_resps = 0;
    error_run = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Sources
  task automatic drive_sources();
    if (!rst_n) begin
      req_valid  <= '0;
      beat_valid <= '0;
      for (int s = 0; s < SOURCES; s++) begin
        current_active[s] = 1'b0;
        bursts_made[s] = 0;
      end
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (req_valid[s] && req_ready[s]) begin
          expect_aw.push_back(current[s]);
          expect_w.push_back(current[s]);
          busy_model[current[s].qid]++;
          request_taken[s] = 1'b1;
          req_valid[s] <= 1'b0;
        end
        if (beat_valid[s] && beat_ready[s]) begin
          if (!request_taken[s]) begin
            fail($sformatf("source %0d beat taken before its request", s));
          end
          beats_sent[s]++;
          beat_valid[s] <= 1'b0;
          if (beats_sent[s] > current[s].len) begin
            current_active[s] = 1'b0;
          end
        end

        if (!current_active[s] && bursts_made[s] < BURSTS_PER_SOURCE && chance(40)) begin
          current[s] = make_burst(s);
          current_active[s] = 1'b1;
          request_taken[s] = 1'b0;
          beats_sent[s] = 0;
          bursts_made[s]++;
          req_valid[s] <= 1'b1;
          req[s] <= '{
              addr: current[s].addr,
              len: BURST_LEN_W'(current[s].len),
              qid: qid_t'(current[s].qid),
              tag: WR_TAG_W'(current[s].tag)
          };
        end

        // A beat may be offered before its request is taken
        if (current_active[s] && !(beat_valid[s] && !beat_ready[s]) && chance(70)) begin
          beat_valid[s] <= 1'b1;
          beat[s] <= '{
              data: current[s].data[beats_sent[s]],
              strb: current[s].strb[beats_sent[s]],
              last: beats_sent[s] == current[s].len
          };
        end
      end
    end
  endtask

  // Write slave. W may come before or after its AW, both in the order the bursts were admitted,
  // and a B goes out only once the burst has both. With +aw_waits_w AWREADY stays low until
  // WVALID of the same burst has been seen.
  task automatic run_slave();
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= AXI_RESP_OKAY;
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_model[q] = 0;
      end
    end else begin
      if (awvalid && awready) begin
        if (expect_aw.size() == 0) begin
          fail("AW with no burst admitted");
        end else begin
          burst_t burst;
          burst = expect_aw.pop_front();
          if (awaddr != burst.addr || int'(awlen) != burst.len || awid != '0 ||
              awsize != AXI_SIZE_32B || awburst != AXI_BURST_INCR) begin
            fail($sformatf(
                 "AW %h len %0d, expected %h len %0d", awaddr, awlen, burst.addr, burst.len));
          end
          aw_taken++;
        end
      end

      if (w_in_burst && !wvalid) begin
        fail("W gap inside a burst");
      end
      if (wvalid && w_seen <= w_bursts) begin
        w_seen = w_bursts + 1;
      end
      if (wvalid && wready) begin
        w_beats_total++;
        if (expect_w.size() == 0) begin
          fail("W beat with no burst admitted");
        end else begin
          if (wdata != expect_w[0].data[w_beat] || wstrb != expect_w[0].strb[w_beat] ||
              wlast != (w_beat == expect_w[0].len)) begin
            fail($sformatf("W beat %0d of burst at %h wrong", w_beat, expect_w[0].addr));
          end
          if (w_beat == expect_w[0].len) begin
            b_pending_t entry;
            entry.burst = expect_w.pop_front();
            entry.due   = cycle + longint'(random_below(MAX_B_DELAY));
            entry.index = w_bursts++;
            pending_b.push_back(entry);
            w_beat = 0;
            w_in_burst = 1'b0;
          end else begin
            w_beat++;
            w_in_burst = 1'b1;
          end
        end
      end

      if (bvalid && bready) begin
        resp_t resp;
        burst_t burst;
        b_pending_t entry;
        entry = pending_b.pop_front();
        burst = entry.burst;
        resp.src = burst.src;
        resp.qid = burst.qid;
        resp.tag = burst.tag;
        resp.error = bresp != AXI_RESP_OKAY;
        expect_resp.push_back(resp);
        if (resp.error) begin
          error_resps++;
        end
        bvalid <= 1'b0;
      end else if (!bvalid && pending_b.size() != 0 && pending_b[0].due <= cycle &&
                   aw_taken > pending_b[0].index) begin
        // Errors come alone or in runs, to catch a response paired with the wrong burst
        if (error_run == 0 && chance(8)) begin
          error_run = 1 + random_below(6);
        end
        bvalid <= 1'b1;
        if (error_run != 0) begin
          error_run--;
          bresp <= chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        end else begin
          bresp <= AXI_RESP_OKAY;
        end
      end

      awready <= chance(ready_percent) && (!aw_waits_w || aw_taken < w_seen);
      wready  <= chance(ready_percent);
    end
  endtask

  // Busy flags, once this edge's handshakes are in the model. A burst stays busy until
  // its response pulse, so cmdq sees a write error before the entry can retire.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (wr_busy[q] != (busy_model[q] != 0)) begin
          fail($sformatf("wr_busy[%0d] is %0b with %0d bursts open", q, wr_busy[q], busy_model[q]));
        end
      end
    end
  end

  // Response stream
  task automatic check_responses();
    if (rst_n && wr_resp_valid) begin
      resps_seen++;
      if (expect_resp.size() == 0) begin
        fail("wr_resp with no B");
      end else begin
        resp_t resp;
        resp = expect_resp.pop_front();
        busy_model[resp.qid]--;
        if (wr_busy[resp.qid] != 1'b1) begin
          fail($sformatf("wr_busy[%0d] clear while its response is shown", resp.qid));
        end
        if (int'(wr_resp.src) != resp.src || int'(wr_resp.qid) != resp.qid ||
            int'(wr_resp.tag) != resp.tag || wr_resp.error != resp.error) begin
          fail($sformatf(
               "wr_resp src %0d qid %0d tag %0d error %0b, expected %0d %0d %0d %0b",
               wr_resp.src,
               wr_resp.qid,
               wr_resp.tag,
               wr_resp.error,
               resp.src,
               resp.qid,
               resp.tag,
               resp.error
               ));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    check_responses();
    drive_sources();
    run_slave();
  end

  // End and watchdog
  initial begin
    bit finished;
    finished = 1'b0;
    while (!finished && cycle < longint'(WATCHDOG_CYCLES)) begin
      @(negedge clk);
      finished = rst_n && resps_seen == longint'(SOURCES * BURSTS_PER_SOURCE) &&
          expect_aw.size() == 0 && expect_w.size() == 0 && pending_b.size() == 0 &&
          expect_resp.size() == 0;
    end
    if (!finished) begin
      fail($sformatf("watchdog, %0d of %0d responses", resps_seen, SOURCES * BURSTS_PER_SOURCE));
    end
    if (error_resps == 0) begin
      fail("no error response in the run");
    end
    repeat (4) @(negedge clk);
    if (wr_busy != '0) begin
      fail("wr_busy set after the last response");
    end
    if (errors == 0) begin
      $display("tb_bmb_wdma: %0d bursts (%0d error responses), %0d W beats in %0d cycles",
               resps_seen, error_resps, w_beats_total, cycle);
      $display("PASS tb_bmb_wdma");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_bmb_wdma: %0d errors", errors);
    end
  end

endmodule
