// Directed cases of the first-error record of bmb_cmdq_abort: an ERR_STATUS clear against
// errors in the cycles around it, errors of several entries in one cycle, and pairs of
// errors taken at the ports up to two cycles apart
module tb_bmb_err_record;
  import bmb_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */

  localparam int CLOCK_PERIOD = 10;
  localparam int SEQ_W = 16;
  localparam int RING_MASK = 'h003f;
  // Ring index of queue entry 0 after reset, so ERR_INDEX wraps inside the queue
  localparam int RING_START = 'h0036;
  localparam int SWEEP = 4;
  localparam int NONE = 0;
  localparam int PAGE_RANGE = int'(ST_PAGE_RANGE);
  localparam int READ_ERROR = int'(ST_READ_ERROR);
  localparam int WRITE_ERROR = int'(ST_WRITE_ERROR);
  localparam int ABORTED = int'(ST_ABORTED);
  localparam int PAGE_ALIAS = int'(ST_PAGE_ALIAS);
  localparam int FETCH_ERROR = int'(ERR_FETCH);
  localparam int CPL_ERROR = int'(ERR_CPL);

  // Cycles from an error taken at the ports to its event at the record: RLAST to the read
  // error of bmb_rdma, B to the write response of bmb_wdma or the record's cpl_error in
  // bmb_cmdq, and RLAST of a fetch to bmb_cmdq's fetch_error. A page error counts from the
  // step of bmb_sched that finds it.
  localparam int READ_LATENCY = 1;
  localparam int WRITE_LATENCY = 1;
  localparam int CPL_LATENCY = 1;
  localparam int FETCH_LATENCY = 2;
  localparam int PAGE_LATENCY = 1;
  localparam int PORT_START = 3;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // DUT ports
  logic                              alloc_valid;
  qid_t                              alloc_qid;
  logic                              seq_valid;
  qid_t                              seq_qid;
  logic [SEQ_W-1:0]                  seq;
  logic                              land_valid;
  qid_t                              land_qid;
  logic                              record_valid;
  qid_t                              issue_qid;
  logic                              issue_hold;
  status_e                           issue_status;
  logic [SEQ_W-1:0]                  issue_seq;
  logic                              retire_valid;
  qid_t                              head_qid;
  logic                              retire_abort;
  logic [COUNT_W-1:0]                head_ring;
  logic                              rd_error_valid;
  qid_t                              rd_error_qid;
  logic                              wr_resp_valid;
  wr_resp_t                          wr_resp;
  logic                              fetch_error;
  logic [COUNT_W-1:0]                fetch_error_index;
  logic                              cpl_error;
  logic                              status_valid;
  qid_t                              status_qid;
  status_e                           status;
  logic                              abort_probe;
  logic                              abort_valid;
  logic                              abort_clear;
  logic [SEQ_W-1:0]                  abort_seq;
  logic                              abort_present;
  logic                              abort_full;
  logic [4:0]                        abort_count;
  logic                              err_clear;
  logic                              err_valid;
  logic [3:0]                        err_code;
  logic [SEQ_W-1:0]                  err_seq;
  logic [COUNT_W-1:0]                err_index;
  logic [QUEUE_DEPTH-1:0]            abort;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older;

  bmb_cmdq_abort u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_qid        (alloc_qid),
      .i_seq_valid        (seq_valid),
      .i_seq_qid          (seq_qid),
      .i_seq              (seq),
      .i_land_ready       (land_valid),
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

  // Queue as the testbench drives it
  int head;
  int alloc;
  int retired;
  logic [SEQ_W-1:0] entry_seq[QUEUE_DEPTH];
  bit landed[QUEUE_DEPTH];
  bit aborted[QUEUE_DEPTH];

  // Expected record
  bit m_valid;
  int m_code;
  logic [SEQ_W-1:0] m_seq;
  int m_index;

  int cycle = 0;
  int errors = 0;
  string scenario = "";

  // Coverage
  int clear_cycle_records = 0;
  int clear_dropped = 0;
  int ring_order_picks = 0;
  int status_order_picks = 0;
  int port_pairs = 0;
  int port_ties = 0;

  // Port cases check the record against the port order only, at the end of each case
  bit port_mode = 1'b0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d, %s: %s", cycle, scenario, message);
    if (errors >= 20) $fatal(1, "FAIL tb_bmb_err_record: too many errors");
  endfunction

  function automatic int offset(int e);
    return ((e - head) % QUEUE_DEPTH + QUEUE_DEPTH) % QUEUE_DEPTH;
  endfunction

  function automatic int ring_of(int e);
    return (RING_START + retired + offset(e)) & RING_MASK;
  endfunction

  function automatic void idle_inputs();
    alloc_valid = 1'b0;
    alloc_qid = '0;
    seq_valid = 1'b0;
    seq_qid = '0;
    seq = '0;
    land_valid = 1'b0;
    land_qid = '0;
    record_valid = 1'b0;
    issue_qid = qid_t'(head);
    retire_valid = 1'b0;
    head_qid = qid_t'(head);
    head_ring = COUNT_W'((RING_START + retired) & RING_MASK);
    rd_error_valid = 1'b0;
    rd_error_qid = '0;
    wr_resp_valid = 1'b0;
    wr_resp = '0;
    fetch_error = 1'b0;
    fetch_error_index = '0;
    cpl_error = 1'b0;
    status_valid = 1'b0;
    status_qid = '0;
    status = ST_OK;
    abort_probe = 1'b0;
    abort_valid = 1'b0;
    abort_clear = 1'b0;
    err_clear = 1'b0;
  endfunction

  // Rule of Interface, Error record: per entry the status order, across entries the ring
  // order, and a clear in the same cycle leaves room for the error
  function automatic void expect_step();
    int best = QUEUE_DEPTH;
    int best_code = NONE;
    int best_entry = 0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      int st = NONE;
      if (!landed[e] || aborted[e]) continue;
      if (rd_error_valid && int'(rd_error_qid) == e) st = READ_ERROR;
      else if (wr_resp_valid && wr_resp.error && int'(wr_resp.qid) == e) st = WRITE_ERROR;
      else if (status_valid && int'(status_qid) == e) st = int'(status);
      else if (abort_valid && !abort_clear && abort_seq == entry_seq[e]) st = ABORTED;
      if (st == NONE) continue;
      aborted[e] = 1'b1;
      if (st != ABORTED && offset(e) < best) begin
        best = offset(e);
        best_code = st;
        best_entry = e;
      end
    end
    if (err_clear) m_valid = 1'b0;
    if (!m_valid && best_code != NONE) begin
      m_valid = 1'b1;
      m_code = best_code;
      m_seq = entry_seq[best_entry];
      m_index = (RING_START + retired + best) & RING_MASK;
    end
  endfunction

  function automatic void compare();
    if (err_valid != m_valid) fail($sformatf("err_valid %0b, expected %0b", err_valid, m_valid));
    else if (m_valid && (int'(err_code) != m_code || err_seq != m_seq || int'(err_index) != m_index))
      fail($sformatf("record code %0d seq %h index %0d, expected %0d %h %0d", err_code, err_seq, err_index,
                     m_code, m_seq, m_index));
    else if (!m_valid && (err_code != '0 || err_seq != '0 || err_index != '0)) fail("cleared record not zero");
  endfunction

  // One clock: the inputs set by the caller, the expected step, the edge and the check
  task automatic tick();
    if (!port_mode) expect_step();
    @(posedge clk);
    #1;
    cycle++;
    if (!port_mode) compare();
    idle_inputs();
  endtask

  task automatic do_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    head = 0;
    alloc = 0;
    retired = 0;
    m_valid = 1'b0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      landed[e] = 1'b0;
      aborted[e] = 1'b0;
      entry_seq[e] = '0;
    end
    idle_inputs();
  endtask

  // Allocates, names and lands count entries in ring order, each on a sequence of its own
  task automatic fill(int count);
    for (int n = 0; n < count; n++) begin
      int e = alloc % QUEUE_DEPTH;
      alloc_valid = 1'b1;
      alloc_qid = qid_t'(e);
      tick();
      seq_valid = 1'b1;
      seq_qid = qid_t'(e);
      seq = SEQ_W'(16'h0a00 + 16'h0011 * alloc);
      entry_seq[e] = seq;
      tick();
      land_valid = 1'b1;
      land_qid = qid_t'(e);
      tick();
      landed[e] = 1'b1;
      alloc++;
    end
  endtask

  // Issues the record of the head entry and retires it, which must carry no error
  task automatic retire_head();
    int waited = 0;
    while (issue_hold) begin
      tick();
      if (++waited > 50) begin
        fail($sformatf("entry %0d held for its record", head));
        break;
      end
    end
    record_valid = 1'b1;
    issue_qid = qid_t'(head);
    tick();
    retire_valid = 1'b1;
    head_qid = qid_t'(head);
    tick();
    landed[head] = 1'b0;
    head = (head + 1) % QUEUE_DEPTH;
    retired++;
  endtask

  // Starts from reset with the head at the given queue entry and count entries landed
  task automatic start(string name, int first, int count);
    scenario = name;
    do_reset();
    if (first != 0) begin
      fill(first);
      repeat (first) retire_head();
    end
    fill(count);
  endtask

  // Puts one error on the entry at ring offset o, in the cycle the caller is building
  function automatic void put_error(int code, int o);
    qid_t e = qid_t'((head + o) % QUEUE_DEPTH);
    case (code)
      READ_ERROR: begin
        rd_error_valid = 1'b1;
        rd_error_qid = e;
      end
      WRITE_ERROR: begin
        wr_resp_valid = 1'b1;
        wr_resp.qid = e;
        wr_resp.src = o % 2 == 0 ? SRC_NORM : SRC_KVAPP;
        wr_resp.error = 1'b1;
      end
      default: begin
        status_valid = 1'b1;
        status_qid = e;
        status = status_e'(code);
      end
    endcase
  endfunction

  task automatic expect_record(int code, int o);
    int e = (head + o) % QUEUE_DEPTH;
    if (code == NONE) begin
      if (err_valid) fail($sformatf("record code %0d index %0d, expected none", err_code, err_index));
      return;
    end
    if (!err_valid || int'(err_code) != code || err_seq != entry_seq[e] || int'(err_index) != ring_of(e))
      fail($sformatf("record valid %0b code %0d seq %h index %0d, expected %0d %h %0d", err_valid, err_code, err_seq,
                     err_index, code, entry_seq[e], ring_of(e)));
  endtask

  // Clear in cycle 0 and an error at offset 1 in cycle shift. With kept set, an error at
  // offset 0 is recorded first, so the record is valid before the clear.
  task automatic clear_sweep(int code, bit kept, int shift);
    int error_cycle = shift < 0 ? 0 : shift;
    int clear_cycle = shift < 0 ? -shift : 0;
    start($sformatf("clear sweep code %0d kept %0b shift %0d", code, kept, shift), 0, 2);
    if (kept) begin
      put_error(PAGE_RANGE, 0);
      tick();
      tick();
    end
    for (int c = 0; c <= SWEEP; c++) begin
      if (c == error_cycle) put_error(code, 1);
      if (c == clear_cycle) err_clear = 1'b1;
      tick();
    end
    if (shift >= 0) begin
      expect_record(code, 1);
      clear_cycle_records += int'(shift == 0);
    end else begin
      expect_record(NONE, 0);
      clear_dropped++;
    end
  endtask

  // Errors on the entries at the given ring offsets in one cycle, from head entry first
  task automatic same_cycle(int first, int code_a, int offset_a, int code_b, int offset_b, int code_c,
                            int offset_c, bit with_clear);
    int winner = offset_a;
    int winner_code = code_a;
    start($sformatf("one cycle head %0d: %0d at +%0d, %0d at +%0d, %0d at +%0d, clear %0b", first, code_a,
                    offset_a, code_b, offset_b, code_c, offset_c, with_clear), first, 4);
    if (with_clear) begin
      put_error(PAGE_ALIAS, 3);
      tick();
      err_clear = 1'b1;
    end
    put_error(code_a, offset_a);
    put_error(code_b, offset_b);
    if (code_c != NONE) put_error(code_c, offset_c);
    if (offset_b < winner) begin
      winner = offset_b;
      winner_code = code_b;
    end
    if (code_c != NONE && offset_c < winner) begin
      winner = offset_c;
      winner_code = code_c;
    end
    tick();
    tick();
    expect_record(winner_code, winner);
    ring_order_picks++;
  endtask

  // Several events on the entry at ring offset 1, with a host ABORT of its sequence if asked
  task automatic same_entry(int code_a, int code_b, int code_c, bit host_abort, int want);
    start($sformatf("one entry: %0d, %0d, %0d, host abort %0b", code_a, code_b, code_c, host_abort), 5, 3);
    abort_seq = entry_seq[(head + 1) % QUEUE_DEPTH];
    tick();
    if (code_a != NONE) put_error(code_a, 1);
    if (code_b != NONE) put_error(code_b, 1);
    if (code_c != NONE) put_error(code_c, 1);
    if (host_abort) begin
      abort_probe = 1'b1;
      abort_valid = 1'b1;
    end
    tick();
    tick();
    expect_record(want, 1);
    status_order_picks += int'(want != NONE && (code_b != NONE || host_abort));
  endtask

  function automatic int port_latency(int code);
    case (code)
      READ_ERROR: return READ_LATENCY;
      WRITE_ERROR: return WRITE_LATENCY;
      CPL_ERROR: return CPL_LATENCY;
      FETCH_ERROR: return FETCH_LATENCY;
      default: return PAGE_LATENCY;
    endcase
  endfunction

  // Order of errors taken in one cycle: the head's failed record, the queued entries in ring
  // order and by status on one entry, then a fetch, whose descriptor has not landed
  function automatic int tie_rank(int code, int o);
    if (code == CPL_ERROR) return -1;
    if (code == FETCH_ERROR) return 4 * QUEUE_DEPTH;
    return 4 * o + (code == READ_ERROR ? 0 : code == WRITE_ERROR ? 1 : 2);
  endfunction

  // Error a taken at the ports in cycle PORT_START and error b skew cycles later. Each
  // reaches the record after the latency of its path, and the first at the ports must be
  // recorded in the cycle after it arrives. Entries sit at ring offsets 1 to 3, a CPL_ERROR
  // is the head's record at offset 0 and a fetch error is the entry after the last landed.
  task automatic port_pair(int code_a, int offset_a, int code_b, int offset_b, int skew);
    int code[2] = '{code_a, code_b};
    int where[2] = '{offset_a, offset_b};
    int port[2];
    int first;
    int arrival;
    int want_code;
    logic [SEQ_W-1:0] want_seq;
    int want_index;
    int fetch_index;
    int head_entry;
    start($sformatf("port pair %0d at +%0d, %0d at +%0d, skew %0d", code_a, offset_a, code_b, offset_b, skew), 2, 4);
    port_mode = 1'b1;
    port[0] = PORT_START;
    port[1] = PORT_START + skew;
    head_entry = head;
    fetch_index = (RING_START + retired + 4) & RING_MASK;

    first = 0;
    if (port[1] < port[0] || port[1] == port[0] && tie_rank(code[1], where[1]) < tie_rank(code[0], where[0])) first = 1;
    arrival = port[first] + port_latency(code[first]);
    want_code = code[first];
    case (want_code)
      CPL_ERROR: begin
        want_seq = entry_seq[head_entry];
        want_index = ring_of(head_entry);
      end
      FETCH_ERROR: begin
        want_seq = '0;
        want_index = fetch_index;
      end
      default: begin
        want_seq = entry_seq[(head_entry + where[first]) % QUEUE_DEPTH];
        want_index = ring_of((head_entry + where[first]) % QUEUE_DEPTH);
      end
    endcase

    // A failed record write follows the issue of that record
    if (code_a == CPL_ERROR || code_b == CPL_ERROR) begin
      record_valid = 1'b1;
      issue_qid = qid_t'(head);
    end
    tick();

    for (int c = 0; c <= PORT_START + 2 + FETCH_LATENCY + 1; c++) begin
      bit retire_now = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (port[k] + port_latency(code[k]) != c) continue;
        if (code[k] == CPL_ERROR) begin
          retire_valid = 1'b1;
          head_qid = qid_t'(head);
          cpl_error = 1'b1;
          retire_now = 1'b1;
        end else if (code[k] == FETCH_ERROR) begin
          fetch_error = 1'b1;
          fetch_error_index = COUNT_W'(fetch_index);
        end else begin
          put_error(code[k], (head_entry + where[k] - head + QUEUE_DEPTH) % QUEUE_DEPTH);
        end
      end
      tick();
      if (retire_now) begin
        landed[head] = 1'b0;
        head = (head + 1) % QUEUE_DEPTH;
        retired++;
      end
      if (err_valid != (c >= arrival))
        fail($sformatf("record valid %0b after cycle %0d, the first error arrives in cycle %0d", err_valid, c, arrival));
    end
    if (!err_valid || int'(err_code) != want_code || err_seq != want_seq || int'(err_index) != want_index)
      fail($sformatf("record valid %0b code %0d seq %h index %0d, expected %0d %h %0d", err_valid, err_code, err_seq,
                     err_index, want_code, want_seq, want_index));
    port_mode = 1'b0;
    port_pairs++;
    port_ties += int'(skew == 0);
  endtask

  initial begin
    automatic int codes[4] = '{READ_ERROR, WRITE_ERROR, PAGE_RANGE, PAGE_ALIAS};
    idle_inputs();
    abort_seq = '0;
    repeat (2) @(posedge clk);

    // Clear against one error, with the record empty and with it holding an earlier error
    foreach (codes[k])
      for (int kept = 0; kept < 2; kept++)
        for (int shift = -3; shift <= 3; shift++) clear_sweep(codes[k], kept[0], shift);

    // Three ports on three entries, every order, with the head at entry 0 and at entry 14
    for (int first = 0; first <= 14; first += 14)
      for (int a = 0; a < 4; a++)
        for (int b = 0; b < 4; b++)
          for (int c = 0; c < 4; c++) begin
            if (a == b || b == c || a == c) continue;
            same_cycle(first, READ_ERROR, a, WRITE_ERROR, b, c % 2 == 0 ? PAGE_RANGE : PAGE_ALIAS, c, 0);
          end
    same_cycle(14, WRITE_ERROR, 2, READ_ERROR, 1, NONE, 0, 1);
    same_cycle(14, READ_ERROR, 3, PAGE_RANGE, 2, NONE, 0, 1);

    // Status order on one entry, and a host ABORT that is not recorded
    same_entry(READ_ERROR, WRITE_ERROR, PAGE_RANGE, 1, READ_ERROR);
    same_entry(READ_ERROR, WRITE_ERROR, NONE, 0, READ_ERROR);
    same_entry(READ_ERROR, PAGE_ALIAS, NONE, 0, READ_ERROR);
    same_entry(WRITE_ERROR, PAGE_RANGE, NONE, 0, WRITE_ERROR);
    same_entry(WRITE_ERROR, PAGE_ALIAS, NONE, 1, WRITE_ERROR);
    same_entry(PAGE_RANGE, NONE, NONE, 1, PAGE_RANGE);
    same_entry(PAGE_ALIAS, NONE, NONE, 1, PAGE_ALIAS);
    same_entry(NONE, NONE, NONE, 1, NONE);

    // Pairs of errors taken at the ports up to two cycles apart, each way
    for (int skew = -2; skew <= 2; skew++) begin
      port_pair(READ_ERROR, 1, WRITE_ERROR, 1, skew);
      port_pair(READ_ERROR, 2, WRITE_ERROR, 1, skew);
      port_pair(READ_ERROR, 1, WRITE_ERROR, 2, skew);
      port_pair(PAGE_RANGE, 1, READ_ERROR, 1, skew);
      port_pair(PAGE_ALIAS, 2, WRITE_ERROR, 3, skew);
      port_pair(READ_ERROR, 3, FETCH_ERROR, 0, skew);
      port_pair(WRITE_ERROR, 1, FETCH_ERROR, 0, skew);
      port_pair(READ_ERROR, 1, CPL_ERROR, 0, skew);
      port_pair(WRITE_ERROR, 2, CPL_ERROR, 0, skew);
      port_pair(FETCH_ERROR, 0, CPL_ERROR, 0, skew);
    end

    $display("coverage: %0d errors recorded in the clear cycle, %0d cleared before it", clear_cycle_records,
             clear_dropped);
    $display("coverage: %0d ring-order picks, %0d status-order picks in %0d cycles", ring_order_picks,
             status_order_picks, cycle);
    $display("coverage: %0d pairs of errors at the ports, %0d of them in one cycle", port_pairs, port_ties);
    if (errors != 0) $fatal(1, "FAIL tb_bmb_err_record: %0d errors", errors);
    $display("PASS tb_bmb_err_record");
    $finish;
  end

endmodule
