// Random queue traffic, error events and host ABORT and CLEAR writes into bmb_cmdq_abort,
// checked every cycle against a model of the rules in Interface, Errors and abort
module tb_bmb_cmdq_abort;
  import bmb_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  localparam int CLOCK_PERIOD = 10;
  localparam int RESET_CYCLES = 4;
  localparam int CYCLES = 200000;
  localparam int SET_SIZE = 16;
  localparam int SEQ_W = 16;
  localparam int RING_MASK = 'h00ff;
  localparam int OK = int'(ST_OK);
  localparam int MALFORMED = int'(ST_MALFORMED);
  localparam int PAGE_RANGE = int'(ST_PAGE_RANGE);
  localparam int READ_ERROR = int'(ST_READ_ERROR);
  localparam int WRITE_ERROR = int'(ST_WRITE_ERROR);
  localparam int ABORTED = int'(ST_ABORTED);
  localparam int PAGE_ALIAS = int'(ST_PAGE_ALIAS);

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // DUT ports
  logic                                    alloc_valid = 1'b0;
  qid_t                                    alloc_qid = '0;
  logic                                    seq_valid = 1'b0;
  qid_t                                    seq_qid = '0;
  logic       [SEQ_W-1:0]                  seq = '0;
  logic                                    land_ready = 1'b0;
  logic                                    land_valid = 1'b0;
  qid_t                                    land_qid = '0;
  logic                                    record_valid = 1'b0;
  qid_t                                    issue_qid = '0;
  logic                                    issue_hold;
  status_e                                 issue_status;
  logic       [SEQ_W-1:0]                  issue_seq;
  logic                                    retire_valid = 1'b0;
  qid_t                                    head_qid = '0;
  logic                                    retire_abort;
  logic       [COUNT_W-1:0]                head_ring = '0;
  logic                                    fetch_error = 1'b0;
  logic       [COUNT_W-1:0]                fetch_error_index = '0;
  logic                                    cpl_error = 1'b0;
  logic                                    rd_error_valid = 1'b0;
  qid_t                                    rd_error_qid = '0;
  logic                                    wr_resp_valid = 1'b0;
  wr_resp_t                                wr_resp = '0;
  logic                                    status_valid = 1'b0;
  qid_t                                    status_qid = '0;
  status_e                                 status = ST_OK;
  logic                                    abort_probe = 1'b0;
  logic                                    abort_valid = 1'b0;
  logic                                    abort_clear = 1'b0;
  logic       [SEQ_W-1:0]                  abort_seq = '0;
  logic                                    abort_refused;
  logic                                    abort_present;
  logic                                    abort_full;
  logic       [4:0]                        abort_count;
  logic                                    err_clear = 1'b0;
  logic                                    err_valid;
  logic       [3:0]                        err_code;
  logic       [SEQ_W-1:0]                  err_seq;
  logic       [COUNT_W-1:0]                err_index;
  logic       [QUEUE_DEPTH-1:0]            abort;
  logic       [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older;

  bmb_cmdq_abort u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_qid        (alloc_qid),
      .i_seq_valid        (seq_valid),
      .i_seq_qid          (seq_qid),
      .i_seq              (seq),
      .i_land_ready       (land_ready),
      .i_land_valid       (land_valid),
      .i_land_qid         (land_qid),
      .i_record_valid     (record_valid),
      .i_issue_qid        (issue_qid),
      .o_issue_hold       (issue_hold),
      .o_issue_status     (issue_status),
      .o_issue_seq        (issue_seq),
      .i_retire_valid     (retire_valid),
      .i_head_qid         (head_qid),
      .o_retire_abort     (retire_abort),
      .i_head_ring        (head_ring),
      .i_ring_mask        (COUNT_W'(RING_MASK)),
      .i_fetch_error      (fetch_error),
      .i_fetch_error_index(fetch_error_index),
      .i_cpl_error        (cpl_error),
      .i_rd_error_valid   (rd_error_valid),
      .i_rd_error_qid     (rd_error_qid),
      .i_wr_resp_valid    (wr_resp_valid),
      .i_wr_resp          (wr_resp),
      .i_status_valid     (status_valid),
      .i_status_qid       (status_qid),
      .i_status           (status),
      .i_abort_probe      (abort_probe),
      .i_abort_valid      (abort_valid),
      .i_abort_clear      (abort_clear),
      .i_abort_seq        (abort_seq),
      .o_abort_present    (abort_present),
      .o_abort_full       (abort_full),
      .o_abort_count      (abort_count),
      .i_err_clear        (err_clear),
      .o_err_valid        (err_valid),
      .o_err_code         (err_code),
      .o_err_seq          (err_seq),
      .o_err_index        (err_index),
      .o_abort            (abort),
      .o_older            (older)
  );

  // bmb_csr refuses an ABORT write from PRESENT and FULL
  assign abort_refused = abort_valid && !abort_clear && !abort_present && abort_full;

  // Random numbers
  logic [63:0] rng_state;

  function automatic int rand_below(int limit);
    logic [63:0] x;
    rng_state = rng_state + 64'h9e37_79b9_7f4a_7c15;
    x = rng_state;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    return int'(x % 64'(limit));
  endfunction

  function automatic bit chance(int per_mille);
    return rand_below(1000) < per_mille;
  endfunction

  // Sequences come from a small pool, so the set fills and sequences meet in the queue
  function automatic logic [SEQ_W-1:0] random_seq();
    return SEQ_W'(rand_below(24) * 16'h0101);
  endfunction

  // Queue model: entries in ring order from head, each with the state the rules need
  int head;
  int issue;
  int land;
  int alloc;
  int ring_of_head;
  bit seq_known[QUEUE_DEPTH];
  logic [SEQ_W-1:0] m_seq[QUEUE_DEPTH];
  bit m_landed[QUEUE_DEPTH];
  bit m_aborted[QUEUE_DEPTH];
  bit m_newly[QUEUE_DEPTH];
  bit m_pending[QUEUE_DEPTH];
  bit m_malformed[QUEUE_DEPTH];
  bit m_page_sent[QUEUE_DEPTH];
  int m_status[QUEUE_DEPTH];
  bit m_older[QUEUE_DEPTH][QUEUE_DEPTH];
  bit m_record_abort[QUEUE_DEPTH];
  logic [SEQ_W-1:0] m_set[$];
  bit m_err_valid;
  int m_err_code;
  logic [SEQ_W-1:0] m_err_seq;
  int m_err_index;
  int cycle = 0;
  int errors = 0;
  bit host_write_next;
  bit host_probe_next;
  bit host_clear_next;

  // Coverage
  int host_aborts = 0;
  int refused = 0;
  int clears = 0;
  int landing_aborts = 0;
  int spread_aborts = 0;
  int full_waits = 0;
  int errors_recorded = 0;
  int records_aborted = 0;
  int alias_records = 0;
  int alias_errors = 0;
  int alias_lost = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "FAIL tb_bmb_cmdq_abort: too many errors");
  endfunction

  function automatic int offset(int e);
    return ((e - head) % QUEUE_DEPTH + QUEUE_DEPTH) % QUEUE_DEPTH;
  endfunction

  function automatic bit in_set(logic [SEQ_W-1:0] value);
    foreach (m_set[k]) if (m_set[k] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Drive one cycle of random stimulus that follows the queue's ordering rules
  function automatic void drive();
    int used = alloc - head;
    alloc_valid = 1'b0;
    seq_valid = 1'b0;
    land_valid = 1'b0;
    record_valid = 1'b0;
    retire_valid = 1'b0;
    rd_error_valid = 1'b0;
    wr_resp_valid = 1'b0;
    status_valid = 1'b0;
    abort_probe = 1'b0;
    abort_valid = 1'b0;
    err_clear = 1'b0;
    fetch_error = 1'b0;
    cpl_error = 1'b0;
    head_qid = qid_t'(head % QUEUE_DEPTH);
    issue_qid = qid_t'(issue % QUEUE_DEPTH);
    head_ring = COUNT_W'(ring_of_head & RING_MASK);

    if (used < QUEUE_DEPTH && chance(300)) begin
      alloc_valid = 1'b1;
      alloc_qid = qid_t'(alloc % QUEUE_DEPTH);
    end

    // Beat 0 of any allocated entry, in any order
    if (chance(400) && alloc > land) begin
      int e = (land + rand_below(alloc - land)) % QUEUE_DEPTH;
      if (!seq_known[e]) begin
        seq_valid = 1'b1;
        seq_qid = qid_t'(e);
        seq = random_seq();
      end
    end

    if (land < alloc && seq_known[land%QUEUE_DEPTH] && chance(500)) begin
      land_valid = 1'b1;
      land_qid = qid_t'(land % QUEUE_DEPTH);
    end

    // Events for landed entries whose record is not issued
    if (land > issue) begin
      if (chance(8)) begin
        rd_error_valid = 1'b1;
        rd_error_qid = qid_t'((issue + rand_below(land - issue)) % QUEUE_DEPTH);
      end
      if (chance(20)) begin
        wr_resp_valid = 1'b1;
        wr_resp.qid = qid_t'((issue + rand_below(land - issue)) % QUEUE_DEPTH);
        wr_resp.src = wr_src_e'(rand_below(3));
        wr_resp.error = chance(400);
      end
      if (chance(8)) begin
        int e = (issue + rand_below(land - issue)) % QUEUE_DEPTH;
        if (!m_page_sent[e]) begin
          status_valid = 1'b1;
          status_qid = qid_t'(e);
          status = chance(500) ? ST_MALFORMED : chance(500) ? ST_PAGE_RANGE : ST_PAGE_ALIAS;
          m_page_sent[e] = 1'b1;

          // A read or write error on the same entry in the same cycle must win
          if (status != ST_MALFORMED && chance(150)) begin
            rd_error_valid = 1'b1;
            rd_error_qid = qid_t'(e);
          end else if (status != ST_MALFORMED && chance(150)) begin
            wr_resp_valid = 1'b1;
            wr_resp.qid = qid_t'(e);
            wr_resp.src = SRC_KVAPP;
            wr_resp.error = 1'b1;
          end
        end
      end
    end

    // APB accesses to ABORT_CTRL are at least two cycles apart. Each one probes the set
    // with ABORT_SEQ, and nothing lands in that cycle. ABORT_SEQ is a csr register, so it
    // is chosen in the setup cycle before the access and held through it.
    if (host_write_next) begin
      abort_valid = 1'b1;
      abort_clear = host_clear_next;
    end
    abort_probe = host_write_next || host_probe_next;
    host_write_next = 1'b0;
    host_probe_next = 1'b0;
    if (!abort_probe && chance(15)) begin
      host_write_next = 1'b1;
      host_clear_next = chance(500);
      abort_seq = random_seq();
      if (host_clear_next && m_set.size() != 0 && chance(800)) begin
        abort_seq = m_set[rand_below(m_set.size())];
      end
    end else if (!abort_probe && chance(15)) begin
      abort_seq = (m_set.size() != 0 && chance(500)) ? m_set[rand_below(m_set.size())] :
          random_seq();
      host_probe_next = 1'b1;
    end
    land_ready = land_valid;
    if (abort_probe) land_valid = 1'b0;
    if (chance(3)) err_clear = 1'b1;
    if (chance(1)) begin
      fetch_error = 1'b1;
      fetch_error_index = COUNT_W'(rand_below(256));
    end

    // Records retire in order a little after they issue
    if (head < issue && chance(200)) begin
      retire_valid = 1'b1;
      cpl_error = chance(50);
    end
  endfunction

  // A record issues once the entry is quiet, which the DUT tells after the events settle
  function automatic void drive_record();
    record_valid = issue < land && !issue_hold && chance(150);
  endfunction

  // The model takes the same inputs and applies the rules to its state of the last cycle
  function automatic void model_step();
    bit new_abort[QUEUE_DEPTH];
    int new_status[QUEUE_DEPTH];
    bit host_insert = 1'b0;
    bit host_remove = 1'b0;
    int landing = land_valid ? int'(land_qid) : -1;
    int hq = int'(head_qid);
    bit record_error = 1'b0;
    int rec_code = 0;
    int rec_qid = 0;
    int rec_offset = QUEUE_DEPTH;

    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      new_abort[e] = 1'b0;
      new_status[e] = 0;
    end

    // Host write
    if (abort_valid && !abort_clear) begin
      bit present = in_set(abort_seq);
      bit exp_refused = !present && m_set.size() == SET_SIZE;
      if (abort_refused != exp_refused) fail($sformatf("refused %0b, expected %0b", abort_refused, exp_refused));
      refused += int'(exp_refused);
      host_insert = !present && !exp_refused;
      host_aborts += int'(host_insert);
    end else if (abort_refused) begin
      fail("refused without an ABORT write");
    end
    if (abort_valid && abort_clear && in_set(abort_seq)) begin
      host_remove = 1'b1;
      clears++;
    end

    // Entry events in status order, then spreading and the landing check as ABORTED
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      int st = 0;
      if (rd_error_valid && int'(rd_error_qid) == e) st = READ_ERROR;
      else if (wr_resp_valid && wr_resp.error && int'(wr_resp.qid) == e &&
               (wr_resp.src == SRC_NORM || wr_resp.src == SRC_KVAPP)) st = WRITE_ERROR;
      else if (status_valid && int'(status_qid) == e &&
               (status == ST_PAGE_RANGE || status == ST_PAGE_ALIAS)) st = int'(status);
      if (status_valid && int'(status_qid) == e && status == ST_PAGE_ALIAS && st != PAGE_ALIAS &&
          !m_aborted[e]) begin
        alias_lost++;
      end
      if (st == 0 && m_landed[e]) begin
        if (host_insert && m_seq[e] == abort_seq) st = ABORTED;
        for (int o = 0; o < QUEUE_DEPTH; o++) begin
          if (m_older[e][o] && m_newly[o]) begin
            st = ABORTED;
            spread_aborts += int'(!m_aborted[e]);
          end
        end
      end
      if (st == 0 && e == landing) begin
        bit hit = in_set(m_seq[e]) && !(host_remove && abort_seq == m_seq[e]) ||
            host_insert && abort_seq == m_seq[e];
        for (int o = 0; o < QUEUE_DEPTH; o++) begin
          if (m_landed[o] && m_pending[o] && m_seq[o] == m_seq[e]) hit = 1'b1;
        end
        if (hit) begin
          st = ABORTED;
          landing_aborts++;
        end
      end
      if (st != 0 && !m_aborted[e]) begin
        new_abort[e] = 1'b1;
        new_status[e] = st;
        if (st != ABORTED && offset(e) < rec_offset) begin
          record_error = 1'b1;
          rec_offset = offset(e);
          rec_code = st;
          rec_qid = e;
        end
      end
    end

    // Record issue, checked against what the DUT hands out
    if (record_valid) begin
      int e = int'(issue_qid);
      int expected = m_malformed[e] ? MALFORMED : m_aborted[e] ? m_status[e] : OK;
      if (int'(issue_status) != expected) fail($sformatf("entry %0d record status %0d, expected %0d", e, issue_status, expected));
      if (issue_seq != m_seq[e]) fail($sformatf("entry %0d record seq %h, expected %h", e, issue_seq, m_seq[e]));
      if (new_abort[e]) fail($sformatf("record of entry %0d issued in the cycle of its abort", e));
      m_record_abort[e] = expected >= PAGE_RANGE;
      records_aborted += int'(expected >= PAGE_RANGE);
      alias_records += int'(expected == PAGE_ALIAS);
    end
    if (retire_valid && retire_abort != m_record_abort[hq]) begin
      fail($sformatf("entry %0d retire abort %0b, expected %0b", hq, retire_abort, m_record_abort[hq]));
    end

    // Error record
    if (err_clear) m_err_valid = 1'b0;
    // A fetch error reaches the record a cycle later than the rest, so in one cycle it came
    // first, and the head's CPL_ERROR is ahead of every entry in ring order
    if (!m_err_valid) begin
      if (fetch_error) begin
        m_err_valid = 1'b1;
        m_err_code = int'(ERR_FETCH);
        m_err_seq = '0;
        m_err_index = int'(fetch_error_index);
      end else if (cpl_error && retire_valid) begin
        m_err_valid = 1'b1;
        m_err_code = int'(ERR_CPL);
        m_err_seq = m_seq[hq];
        m_err_index = ring_of_head & RING_MASK;
      end else if (record_error) begin
        m_err_valid = 1'b1;
        m_err_code = rec_code;
        m_err_seq = m_seq[rec_qid];
        m_err_index = (ring_of_head + rec_offset) & RING_MASK;
        errors_recorded++;
        alias_errors += int'(rec_code == PAGE_ALIAS);
      end
    end

    // Set: a host write, else one pending insertion in a cycle without landing
    if (host_insert) m_set.push_back(abort_seq);
    if (host_remove) begin
      foreach (m_set[k]) if (m_set[k] == abort_seq) begin
        m_set.delete(k);
        break;
      end
    end
    if (!land_valid && !abort_probe) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (m_pending[e]) begin
          if (in_set(m_seq[e])) begin
            m_pending[e] = 1'b0;
          end else if (m_set.size() < SET_SIZE) begin
            m_set.push_back(m_seq[e]);
            m_pending[e] = 1'b0;
          end else begin
            full_waits++;
          end
          break;
        end
      end
    end

    // Per-entry updates
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      m_newly[e] = new_abort[e];
      if (new_abort[e]) begin
        m_aborted[e] = 1'b1;
        m_status[e] = new_status[e];
        m_pending[e] = new_status[e] != ABORTED;
      end
      if (status_valid && int'(status_qid) == e && status == ST_MALFORMED) m_malformed[e] = 1'b1;
    end
    if (land_valid) begin
      int e = int'(land_qid);
      for (int o = 0; o < QUEUE_DEPTH; o++) begin
        m_older[e][o] = m_landed[o] && m_seq[o] == m_seq[e] && !(retire_valid && o == hq);
      end
      m_landed[e] = 1'b1;
      land++;
    end
    if (seq_valid) begin
      m_seq[seq_qid] = seq;
      seq_known[seq_qid] = 1'b1;
    end
    if (record_valid) issue++;
    if (retire_valid) begin
      if (m_pending[hq]) fail($sformatf("entry %0d retired with an insertion pending", hq));
      for (int e = 0; e < QUEUE_DEPTH; e++) m_older[e][hq] = 1'b0;
      m_landed[hq] = 1'b0;
      m_aborted[hq] = 1'b0;
      head++;
      ring_of_head++;
    end
    if (alloc_valid) begin
      int e = int'(alloc_qid);
      seq_known[e] = 1'b0;
      m_aborted[e] = 1'b0;
      m_pending[e] = 1'b0;
      m_malformed[e] = 1'b0;
      m_page_sent[e] = 1'b0;
      m_status[e] = 0;
      m_landed[e] = 1'b0;
      for (int o = 0; o < QUEUE_DEPTH; o++) m_older[e][o] = 1'b0;
      alloc++;
    end
  endfunction

  // Outputs after the edge against the model
  function automatic void compare();
    logic [SEQ_W-1:0] probe = abort_seq;
    if (abort_count != 5'(m_set.size())) fail($sformatf("set count %0d, model %0d", abort_count, m_set.size()));
    if (abort_full != (m_set.size() == SET_SIZE)) fail("FULL differs");
    if (abort_probe && abort_present != in_set(probe)) begin
      fail($sformatf("PRESENT %0b for %h", abort_present, probe));
    end
    if (err_valid != m_err_valid) fail($sformatf("err_valid %0b, model %0b", err_valid, m_err_valid));
    if (m_err_valid && (int'(err_code) != m_err_code || err_seq != m_err_seq ||
                        int'(err_index) != m_err_index)) begin
      fail($sformatf("error record %0d %h %0d, model %0d %h %0d", err_code, err_seq, err_index,
                     m_err_code, m_err_seq, m_err_index));
    end
    if (!m_err_valid && (err_code != '0 || err_seq != '0 || err_index != '0)) fail("cleared record not zero");
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (abort[e] != m_aborted[e]) fail($sformatf("entry %0d abort %0b, model %0b", e, abort[e], m_aborted[e]));
      for (int o = 0; o < QUEUE_DEPTH; o++) begin
        if (older[e][o] != m_older[e][o]) fail($sformatf("older[%0d][%0d] %0b", e, o, older[e][o]));
      end
    end
  endfunction

  initial begin
    automatic int seed_value = 1;
    void'($value$plusargs("seed=%d", seed_value));
    rng_state = 64'(seed_value);
    head = 0;
    issue = 0;
    land = 0;
    alloc = 0;
    ring_of_head = 0;
    host_write_next = 1'b0;
    host_probe_next = 1'b0;
    m_err_valid = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      seq_known[e] = 1'b0;
      m_landed[e] = 1'b0;
      m_aborted[e] = 1'b0;
      m_newly[e] = 1'b0;
      m_pending[e] = 1'b0;
      m_malformed[e] = 1'b0;
      m_record_abort[e] = 1'b0;
      for (int o = 0; o < QUEUE_DEPTH; o++) m_older[e][o] = 1'b0;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      drive();
      #1;
      drive_record();
      #1;
      model_step();
      @(posedge clk);
      #1;
      compare();
    end
    $display("coverage: %0d host aborts, %0d refused, %0d clears, %0d landing aborts, %0d spread",
             host_aborts, refused, clears, landing_aborts, spread_aborts);
    $display("coverage: %0d waits on a full set, %0d errors recorded, %0d aborted records",
             full_waits, errors_recorded, records_aborted);
    $display("coverage: %0d PAGE_ALIAS records, %0d first errors, %0d lost to a read or write error",
             alias_records, alias_errors, alias_lost);
    if (host_aborts == 0 || refused == 0 || clears == 0 || landing_aborts == 0 ||
        spread_aborts == 0 || full_waits == 0 || errors_recorded == 0 || records_aborted == 0 ||
        alias_records == 0 || alias_errors == 0 || alias_lost == 0) begin
      fail("a coverage target was not reached");
    end
    if (errors != 0) $fatal(1, "FAIL tb_bmb_cmdq_abort: %0d errors", errors);
    $display("PASS tb_bmb_cmdq_abort");
    $finish;
  end

endmodule
