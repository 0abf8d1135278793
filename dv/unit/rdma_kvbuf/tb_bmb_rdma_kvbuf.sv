// Random read traffic through bmb_rdma into bmb_kvbuf, against a behavioral AXI read slave
module tb_bmb_rdma_kvbuf;
  import bmb_pkg::*;

  // Class members and partly used locals are reported as unused by the linter, so we
  // turn that check off for the testbench
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int CLOCK_PERIOD = 10;
  localparam int RESET_CYCLES = 5;
  localparam int IDLE_LIMIT = 5000;
  localparam int RUN_LIMIT = 400000;
  localparam int DRAIN_CYCLES = 8;
  localparam int CONSUMERS = 3;
  localparam int MAC = 0;
  localparam int QUANT = 1;
  localparam int SMAX = 2;
  localparam int WALK_LINES = 4;
  localparam int MAX_ITEM_BURSTS = 7;
  localparam int PAGE_BEATS = 128;
  localparam int LONG_RUN_PCT = 30;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    int seed;
    int items;
    int desc_reqs;
    int walk_reqs;
    int latency_min;
    int latency_max;
    int long_pct;
    int long_min;
    int long_max;
    int gap_pct;
    int ar_stall_pct;
    int error_per_mille;
    int request_pct;
    int consumer_gap_pct;
    int cancel_pct;
    int reset_cycle;
  } profile_t;

  // Runs share one reset except the third, which is cut by a reset mid-traffic
  localparam int RUNS = 6;
  profile_t profiles[RUNS] = '{
      '{1, 1000, 200, 200, 2, 20, 0, 0, 0, 10, 10, 4, 70, 10, 0, 0},
      '{2024, 1000, 200, 200, 20, 80, 60, 150, 600, 5, 5, 4, 90, 5, 2, 0},
      '{77, 1000, 200, 200, 5, 60, 30, 150, 400, 20, 20, 8, 80, 20, 2, 6000},
      '{31337, 1000, 200, 200, 1, 40, 20, 150, 500, 30, 15, 6, 60, 30, 5, 0},
      '{5, 800, 150, 150, 1, 10, 5, 100, 300, 60, 40, 4, 50, 50, 0, 0},
      '{8191, 600, 150, 150, 300, 600, 100, 300, 600, 0, 0, 20, 95, 0, 3, 0}
  };

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Clients
  logic                           cmdq_req_valid = 1'b0;
  logic                           cmdq_req_ready;
  rd_req_t                        cmdq_req = '0;
  logic                           walk_req_valid = 1'b0;
  logic                           walk_req_ready;
  rd_req_t                        walk_req = '0;
  logic                           sched_req_valid = 1'b0;
  logic                           sched_req_ready;
  rd_req_t                        sched_req = '0;

  // AXI read
  logic                           arvalid;
  logic                           arready = 1'b0;
  logic       [     AXI_ID_W-1:0] arid;
  addr_t                          araddr;
  logic       [    AXI_LEN_W-1:0] arlen;
  logic       [              2:0] arsize;
  logic       [              1:0] arburst;
  logic                           rvalid = 1'b0;
  logic                           rready;
  logic       [     AXI_ID_W-1:0] rid = '0;
  logic       [   AXI_DATA_W-1:0] rdata = '0;
  logic       [              1:0] rresp = '0;
  logic                           rlast = 1'b0;

  // rdma to kvbuf
  logic                           slot_wr_valid;
  slot_t                          slot_wr_slot;
  word_addr_t                     slot_wr_word;
  logic       [   AXI_DATA_W-1:0] slot_wr_data;
  logic                           scale_wr_valid;
  word_addr_t                     scale_wr_word;
  logic       [   AXI_DATA_W-1:0] scale_wr_data;
  logic                           burst_done_valid;
  slot_t                          burst_done_slot;
  logic                           burst_done_error;

  // rdma to cmdq and bwalk
  logic                           desc_beat_valid;
  qid_t                           desc_beat_qid;
  logic                           desc_beat_word;
  logic       [   AXI_DATA_W-1:0] desc_beat_data;
  logic                           desc_done_valid;
  qid_t                           desc_done_qid;
  logic                           desc_done_error;
  logic                           walk_beat_valid;
  logic       [              1:0] walk_beat_line;
  word_addr_t                     walk_beat_word;
  logic       [   AXI_DATA_W-1:0] walk_beat_data;
  logic                           walk_done_valid;
  logic       [              1:0] walk_done_line;
  logic                           walk_done_error;
  logic                           rd_error_valid;
  qid_t                           rd_error_qid;
  logic       [  QUEUE_DEPTH-1:0] rd_busy;

  // kvbuf ports
  logic                           alloc_valid = 1'b0;
  logic                           alloc_ready;
  logic       [ SLOT_USERS_W-1:0] alloc_users = '0;
  logic       [SLOT_BURSTS_W-1:0] alloc_bursts = '0;
  slot_t                          alloc_slot;
  logic       [    NUM_SLOTS-1:0] slot_ready;
  logic                           load_valid = 1'b0;
  slot_t                          load_slot = '0;
  word_addr_t                     load_word = '0;
  logic                           load_d128 = 1'b0;
  logic       [   AXI_DATA_W-1:0] load_data;
  kv_exp_pair_t                   load_exp;
  logic                           exp_rd_valid = 1'b0;
  slot_t                          exp_rd_slot = '0;
  logic                           exp_rd_d128 = 1'b0;
  logic                           exp_rd_v = 1'b0;
  kv_exp_t    [  PAGE_TOKENS-1:0] exp_rd_data;
  logic                           quant_rd_valid = 1'b0;
  slot_t                          quant_rd_slot = '0;
  word_addr_t                     quant_rd_word = '0;
  logic       [   AXI_DATA_W-1:0] quant_rd_data;
  logic                           scale_rd_valid = 1'b0;
  word_addr_t                     scale_rd_word = '0;
  logic                           scale_rd_held = 1'b0;
  logic                           scale_rd_grant;
  logic       [   AXI_DATA_W-1:0] scale_rd_data;
  logic                           desc_rd_valid = 1'b0;
  word_addr_t                     desc_rd_word = '0;
  logic                           desc_rd_grant;
  logic       [   AXI_DATA_W-1:0] desc_rd_data;
  logic                           mac_release_valid = 1'b0;
  slot_t                          mac_release_slot = '0;
  logic                           smax_release_valid = 1'b0;
  slot_t                          smax_release_slot = '0;
  logic                           quant_release_valid = 1'b0;
  slot_t                          quant_release_slot = '0;
  logic                           cancel_valid = 1'b0;
  slot_t                          cancel_slot = '0;
  logic       [SLOT_BURSTS_W-1:0] cancel_bursts = '0;

  bmb_rdma u_rdma (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cmdq_req_valid  (cmdq_req_valid),
      .o_cmdq_req_ready  (cmdq_req_ready),
      .i_cmdq_req        (cmdq_req),
      .i_walk_req_valid  (walk_req_valid),
      .o_walk_req_ready  (walk_req_ready),
      .i_walk_req        (walk_req),
      .i_sched_req_valid (sched_req_valid),
      .o_sched_req_ready (sched_req_ready),
      .i_sched_req       (sched_req),
      .o_arvalid         (arvalid),
      .i_arready         (arready),
      .o_arid            (arid),
      .o_araddr          (araddr),
      .o_arlen           (arlen),
      .o_arsize          (arsize),
      .o_arburst         (arburst),
      .i_rvalid          (rvalid),
      .o_rready          (rready),
      .i_rid             (rid),
      .i_rdata           (rdata),
      .i_rresp           (rresp),
      .i_rlast           (rlast),
      .o_slot_wr_valid   (slot_wr_valid),
      .o_slot_wr_slot    (slot_wr_slot),
      .o_slot_wr_word    (slot_wr_word),
      .o_slot_wr_data    (slot_wr_data),
      .o_scale_wr_valid  (scale_wr_valid),
      .o_scale_wr_word   (scale_wr_word),
      .o_scale_wr_data   (scale_wr_data),
      .o_burst_done_valid(burst_done_valid),
      .o_burst_done_slot (burst_done_slot),
      .o_burst_done_error(burst_done_error),
      .o_desc_beat_valid (desc_beat_valid),
      .o_desc_beat_qid   (desc_beat_qid),
      .o_desc_beat_word  (desc_beat_word),
      .o_desc_beat_data  (desc_beat_data),
      .o_desc_done_valid (desc_done_valid),
      .o_desc_done_qid   (desc_done_qid),
      .o_desc_done_error (desc_done_error),
      .o_walk_beat_valid (walk_beat_valid),
      .o_walk_beat_line  (walk_beat_line),
      .o_walk_beat_word  (walk_beat_word),
      .o_walk_beat_data  (walk_beat_data),
      .o_walk_done_valid (walk_done_valid),
      .o_walk_done_line  (walk_done_line),
      .o_walk_done_error (walk_done_error),
      .o_rd_error_valid  (rd_error_valid),
      .o_rd_error_qid    (rd_error_qid),
      .o_rd_busy         (rd_busy)
  );

  bmb_kvbuf u_kvbuf (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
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

  // Shared macro grants
  // Both grants are flops. Every write goes into the macro in the cycle after it arrives,
  // and that cycle has no grant. The descriptor grant goes to a held request or to the
  // odd word after a granted even word, unless smax has one of those, and the scale
  // grant is high whenever the descriptor grant is not.
  logic model_scale_grant;
  logic model_desc_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_scale_grant <= 1'b0;
      model_desc_grant  <= 1'b0;
    end else begin
      logic write;
      logic scale_next;
      logic desc_next;
      logic desc_grant;
      write = scale_wr_valid || desc_beat_valid;
      scale_next = scale_rd_valid && (!scale_rd_grant || !scale_rd_word[0]);
      desc_next = desc_rd_valid && (!desc_rd_grant || !desc_rd_word[0]);
      desc_grant = desc_next && !scale_next && !write;
      model_scale_grant <= !write && !desc_grant;
      model_desc_grant  <= desc_grant;
    end
  end

  // Random numbers and memory contents
  logic [63:0] rng_state;
  logic [63:0] salt;

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x = value;
    x = x ^ (x >> 30);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 27);
    x = x * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [63:0] next_random();
    rng_state = rng_state + 64'h9e37_79b9_7f4a_7c15;
    return mix64(rng_state);
  endfunction

  function automatic int rand_below(int limit);
    return int'(next_random() % 64'(limit));
  endfunction

  function automatic int rand_range(int low, int high);
    return low + rand_below(high - low + 1);
  endfunction

  function automatic bit chance(int pct);
    return rand_below(100) < pct;
  endfunction

  // Memory data depends only on the byte address and the run's salt. Taken as E4M3, most
  // beats keep their exponent fields under a limit of their own, and some get a NaN byte,
  // so that the largest exponent of a beat varies.
  function automatic logic [AXI_DATA_W-1:0] beat_data(addr_t addr);
    logic [AXI_DATA_W-1:0] data;
    logic [63:0] shape = mix64(64'(addr) ^ salt ^ 64'h3c6e_f372_fe94_f82b);
    int limit = int'(shape % 64'd18);
    for (int lane = 0; lane < AXI_DATA_W / 64; lane++) begin
      data[lane*64+:64] = mix64(64'(addr) ^ salt ^ (64'(lane) << 56));
    end
    if (limit < 16) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        data[8*b+3+:4] = 4'(int'(data[8*b+3+:4]) % (limit + 1));
      end
    end
    if (shape[40+:2] == 2'd0) begin
      data[8*int'(shape[48+:5])+:7] = 7'h7f;
    end
    return data;
  endfunction

  // Token exponent of an E4M3 byte, with zero, subnormals and NaN counted as 1
  function automatic int fp8_exponent(logic [7:0] value);
    int field = int'(value >> 3) & 15;
    bit nan = (value & 8'h7f) == 8'h7f;
    return (field == 0 || nan) ? 1 : field;
  endfunction

  function automatic int beat_exponent(logic [AXI_DATA_W-1:0] data);
    int largest = 0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      int value = fp8_exponent(data[8*b+:8]);
      if (value > largest) begin
        largest = value;
      end
    end
    return largest;
  endfunction

  int error_per_mille;

  function automatic bit beat_error(addr_t addr);
    return mix64(64'(addr) ^ ~salt) % 64'd1000 < 64'(error_per_mille);
  endfunction

  function automatic addr_t random_page();
    return addr_t'(next_random()) & ~addr_t'(12'hfff);
  endfunction

  // One slot item, as sched would allocate it
  /* verilator lint_off DECLFILENAME */
  class kv_item;
    int number;
    int slot;
    int qid;
    bit user[CONSUMERS];
    int users;
    int bursts;
    int error_bursts;
    bit has_scale;
    addr_t scale_addr;
    bit scale_error;
    int scale_writes[2];
    bit word_expected[SLOT_WORDS];
    addr_t word_addr[SLOT_WORDS];
    int word_writes[SLOT_WORDS];
    int token_exp[KV_EXP_ENTRIES];
    addr_t burst_addr[$];
    int burst_word[$];
    int burst_len[$];
    bit burst_error[$];
    int issued;
    bit cancelled;
    int dones;
    int last_done_cycle;
    int error_dones;
    int releases;
  endclass
  /* verilator lint_on DECLFILENAME */

  // Run state
  profile_t profile;
  int cycle;
  int run_cycle;
  int idle_cycles;
  int errors = 0;
  bit in_reset;
  bit rready_expected;

  int items_left;
  int item_counter;
  int desc_left;
  int walk_left;

  // Handshakes seen in a cycle take effect on the inputs only in the next one
  bit cmdq_req_taken;
  bit walk_req_taken;
  bit sched_req_taken;
  bit alloc_taken;

  kv_item pending_item;
  kv_item slot_item[NUM_SLOTS];
  int slot_ready_at[NUM_SLOTS];
  rd_req_t sched_queue[$];
  kv_item sched_owner[$];
  rd_req_t accepted_queue[$];
  int busy_model[QUEUE_DEPTH];

  bit desc_busy[QUEUE_DEPTH];
  addr_t desc_addr[QUEUE_DEPTH];
  int desc_beats[QUEUE_DEPTH];
  bit desc_error[QUEUE_DEPTH];

  // Descriptor read-back through the kvbuf port, as cmdq does after a fetch
  int desc_readback[$];
  int desc_rd_qid;
  int desc_rd_index;
  bit desc_rd_taken;
  bit desc_check_pending;
  addr_t desc_check_addr;

  bit walk_busy[WALK_LINES];
  addr_t walk_addr[WALK_LINES];
  int walk_word[WALK_LINES];
  int walk_len[WALK_LINES];
  int walk_beats[WALK_LINES];
  bit walk_error[WALK_LINES];
  int walk_req_qid[WALK_LINES];

  // Slave bursts in AR order
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    logic [BURST_LEN_W:0] beat;
    logic [31:0] ready_cycle;
  } slave_burst_t;

  slave_burst_t slave_queue[$];
  bit id_outstanding[NUM_RD_IDS];
  int slave_pick;
  int last_beat_id;

  // Consumers
  kv_item consumer_queue[CONSUMERS][$];
  int consumer_words[CONSUMERS][$];
  bit consumer_reading[CONSUMERS];
  bit consumer_releasing[CONSUMERS];
  int consumer_delay[CONSUMERS];
  bit consumer_pending[CONSUMERS];
  bit consumer_pending_zero[CONSUMERS];
  addr_t consumer_pending_addr[CONSUMERS];
  int consumer_last_number[CONSUMERS];

  // Token exponent reads, checked in the next cycle
  bit load_exp_pending;
  int load_exp_expected;
  int load_exp_slot;
  bit exp_rd_pending;
  int exp_rd_expected[PAGE_TOKENS];
  int exp_rd_checked_slot;
  bit exp_rd_was_d128;

  // Coverage
  int max_allocated = 0;
  int run_max_allocated;
  int pool_full_stalls = 0;
  int interleaves = 0;
  int out_of_order = 0;
  int error_bursts_seen = 0;
  int scale_denials = 0;
  int multi_releases = 0;
  int shared_releases = 0;
  int beats_seen = 0;
  int items_done = 0;
  int cancels = 0;
  int zero_cancels = 0;
  int busy_cancels = 0;
  int full_pool_cancels = 0;
  int cancelled_reads = 0;
  int read_error_events = 0;
  int desc_reads = 0;
  int desc_denials = 0;
  int writes_beside_reads = 0;
  int load_exp_reads[2] = '{0, 0};
  int exp_reads[2] = '{0, 0};
  int exponents_seen[16];
  int load_exp_reallocs = 0;
  int exp_rd_reallocs = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d (run seed %0d): %s", cycle, profile.seed, message);
    if (errors >= 20) begin
      $fatal(1, "FAIL tb_bmb_rdma_kvbuf: too many errors");
    end
  endfunction

  // Item generation
  function automatic kv_item make_item();
    kv_item item = new();
    int kind = rand_below(10);
    int slot_bursts;
    int word;

    item.number = item_counter++;
    item.qid = rand_below(QUEUE_DEPTH);
    item.user[MAC] = kind < 4 || kind >= 7;
    item.user[QUANT] = kind >= 4 && kind < 7;
    item.user[SMAX] = kind < 4 || kind == 9;
    item.users = int'(item.user[MAC]) + int'(item.user[QUANT]) + int'(item.user[SMAX]);
    item.has_scale = item.user[SMAX];

    // Some items carry no slot data at all, so their users race to release
    slot_bursts = chance(10) ? 0 : rand_range(1, MAX_ITEM_BURSTS - int'(item.has_scale));
    word = rand_below(8);
    for (int b = 0; b < slot_bursts; b++) begin
      int len = rand_below(MAX_BURST_BEATS);
      int offset;
      addr_t addr;
      bit error = 1'b0;
      if (word + len >= SLOT_WORDS) begin
        break;
      end
      offset = rand_below(PAGE_BEATS - len);
      addr   = random_page() + addr_t'(offset * BEAT_BYTES);
      for (int k = 0; k <= len; k++) begin
        item.word_expected[word+k] = 1'b1;
        item.word_addr[word+k] = addr + addr_t'(k * BEAT_BYTES);
        error |= beat_error(item.word_addr[word+k]);
      end
      item.burst_addr.push_back(addr);
      item.burst_word.push_back(word);
      item.burst_len.push_back(len);
      item.burst_error.push_back(error);
      item.error_bursts += int'(error);
      word += len + 1 + rand_below(4);
    end
    item.bursts = item.burst_addr.size() + int'(item.has_scale);

    if (item.has_scale) begin
      item.scale_addr = random_page() + addr_t'(rand_below(PAGE_BEATS / 2) * 2 * BEAT_BYTES);
      item.scale_error = beat_error(item.scale_addr) |
          beat_error(item.scale_addr + addr_t'(BEAT_BYTES));
      item.error_bursts += int'(item.scale_error);
    end
    return item;
  endfunction

  function automatic void start_consumer(int c);
    kv_item item;
    consumer_reading[c]   = 1'b0;
    consumer_releasing[c] = 1'b0;
    consumer_words[c].delete();
    if (consumer_queue[c].size() == 0) begin
      return;
    end
    item = consumer_queue[c][0];
    if (c == SMAX) begin
      consumer_words[c].push_back(2 * item.slot);
      consumer_words[c].push_back(2 * item.slot + 1);
    end else if (item.cancelled) begin
      // A cancelled slot reads as zero wherever its consumer looks
      for (int w = 0; w < 4; w++) begin
        consumer_words[c].push_back(rand_below(SLOT_WORDS));
      end
    end else begin
      for (int w = 0; w < SLOT_WORDS; w++) begin
        if (item.word_expected[w]) begin
          consumer_words[c].push_back(w);
        end
      end
    end
    consumer_reading[c] = 1'b1;
  endfunction

  // Clear every model, as after a reset
  function automatic void clear_state();
    pending_item = null;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_item[s] = null;
      slot_ready_at[s] = 0;
    end
    sched_queue.delete();
    sched_owner.delete();
    accepted_queue.delete();
    slave_queue.delete();
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      busy_model[q] = 0;
      desc_busy[q]  = 1'b0;
    end
    desc_readback.delete();
    desc_rd_taken = 1'b0;
    scale_rd_held = 1'b0;
    desc_check_pending = 1'b0;
    desc_rd_valid = 1'b0;
    for (int line = 0; line < WALK_LINES; line++) begin
      walk_busy[line] = 1'b0;
    end
    for (int id = 0; id < NUM_RD_IDS; id++) begin
      id_outstanding[id] = 1'b0;
    end
    for (int c = 0; c < CONSUMERS; c++) begin
      consumer_queue[c].delete();
      consumer_words[c].delete();
      consumer_reading[c] = 1'b0;
      consumer_releasing[c] = 1'b0;
      consumer_pending[c] = 1'b0;
      consumer_pending_zero[c] = 1'b0;
      consumer_last_number[c] = -1;
    end
    slave_pick = -1;
    last_beat_id = -1;
    cmdq_req_taken = 1'b0;
    walk_req_taken = 1'b0;
    sched_req_taken = 1'b0;
    alloc_taken = 1'b0;
    cmdq_req_valid = 1'b0;
    walk_req_valid = 1'b0;
    sched_req_valid = 1'b0;
    alloc_valid = 1'b0;
    arready = 1'b0;
    rvalid = 1'b0;
    load_valid = 1'b0;
    quant_rd_valid = 1'b0;
    scale_rd_valid = 1'b0;
    mac_release_valid = 1'b0;
    smax_release_valid = 1'b0;
    quant_release_valid = 1'b0;
    cancel_valid = 1'b0;
    exp_rd_valid = 1'b0;
    load_exp_pending = 1'b0;
    exp_rd_pending = 1'b0;
  endfunction

  function automatic void start_run(profile_t next);
    profile = next;
    rng_state = 64'(next.seed);
    salt = mix64(64'(next.seed) ^ 64'h5bd1_e995);
    error_per_mille = next.error_per_mille;
    items_left = next.items;
    desc_left = next.desc_reqs;
    walk_left = next.walk_reqs;
    item_counter = 0;
    run_max_allocated = 0;
    for (int c = 0; c < CONSUMERS; c++) begin
      consumer_last_number[c] = -1;
    end
    run_cycle   = 0;
    idle_cycles = 0;
  endfunction

  function automatic bit run_finished();
    if (items_left != 0 || pending_item != null || desc_left != 0 || walk_left != 0) begin
      return 1'b0;
    end
    if (sched_queue.size() != 0 || accepted_queue.size() != 0 || slave_queue.size() != 0) begin
      return 1'b0;
    end
    if (cmdq_req_valid && !cmdq_req_taken || walk_req_valid && !walk_req_taken ||
        sched_req_valid && !sched_req_taken || desc_rd_valid || desc_check_pending) begin
      return 1'b0;
    end
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (desc_busy[q]) begin
        return 1'b0;
      end
    end
    for (int line = 0; line < WALK_LINES; line++) begin
      if (walk_busy[line]) begin
        return 1'b0;
      end
    end
    for (int c = 0; c < CONSUMERS; c++) begin
      if (consumer_queue[c].size() != 0 || consumer_pending[c]) begin
        return 1'b0;
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_item[s] != null) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Inputs for the coming edge
  function automatic void drive();
    cmdq_req_valid &= !cmdq_req_taken;
    walk_req_valid &= !walk_req_taken;
    sched_req_valid &= !sched_req_taken;
    alloc_valid &= !alloc_taken;
    cmdq_req_taken = 1'b0;
    walk_req_taken = 1'b0;
    sched_req_taken = 1'b0;
    alloc_taken = 1'b0;
    mac_release_valid = 1'b0;
    smax_release_valid = 1'b0;
    quant_release_valid = 1'b0;
    load_valid = 1'b0;
    quant_rd_valid = 1'b0;
    scale_rd_valid = 1'b0;
    cancel_valid = 1'b0;
    exp_rd_valid = 1'b0;
    rvalid = 1'b0;
    slave_pick = -1;
    if (in_reset) begin
      return;
    end

    // Slave
    arready = !chance(profile.ar_stall_pct);
    if (rready && !chance(profile.gap_pct)) begin
      int candidates[$];
      for (int i = 0; i < slave_queue.size(); i++) begin
        if (slave_queue[i].ready_cycle <= 32'(cycle)) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0) begin
        slave_burst_t burst;
        addr_t addr;
        slave_pick = candidates[rand_below(candidates.size())];
        burst = slave_queue[slave_pick];
        addr = burst.addr + addr_t'(32'(burst.beat) * BEAT_BYTES);
        rvalid = 1'b1;
        rid = burst.id;
        rdata = beat_data(addr);
        rresp = beat_error(addr) ? RESP_SLVERR : AXI_RESP_OKAY;
        rlast = 32'(burst.beat) == 32'(burst.len);
      end
    end

    // Descriptor read-back holds its request until the grant
    if (desc_rd_taken) begin
      desc_rd_taken = 1'b0;
      if (desc_rd_index == 0) begin
        desc_rd_index = 1;
        desc_rd_word  = word_addr_t'(2 * desc_rd_qid + 1);
      end else begin
        desc_rd_valid = 1'b0;
        desc_busy[desc_rd_qid] = 1'b0;
      end
    end
    if (!desc_rd_valid && desc_readback.size() != 0 && chance(profile.request_pct)) begin
      desc_rd_qid   = desc_readback.pop_front();
      desc_rd_index = 0;
      desc_rd_valid = 1'b1;
      desc_rd_word  = word_addr_t'(2 * desc_rd_qid);
    end

    // cmdq client
    if (!cmdq_req_valid && desc_left != 0 && chance(profile.request_pct)) begin
      int qid = rand_below(QUEUE_DEPTH);
      if (!desc_busy[qid]) begin
        desc_left--;
        desc_busy[qid] = 1'b1;
        desc_addr[qid] = random_page() + addr_t'(rand_below(PAGE_BEATS / 2) * 2 * BEAT_BYTES);
        desc_beats[qid] = 0;
        desc_error[qid] = beat_error(desc_addr[qid]) |
            beat_error(desc_addr[qid] + addr_t'(BEAT_BYTES));
        cmdq_req_valid = 1'b1;
        cmdq_req = '{
            addr: desc_addr[qid],
            len: BURST_LEN_W'(1),
            dest: DEST_DESC,
            dest_index: 4'(qid),
            dest_word: '0,
            qid: qid_t'(qid)
        };
      end
    end

    // bwalk client
    if (!walk_req_valid && walk_left != 0 && chance(profile.request_pct)) begin
      int line = rand_below(WALK_LINES);
      if (!walk_busy[line]) begin
        int len = rand_below(4);
        int qid = rand_below(QUEUE_DEPTH);
        walk_left--;
        walk_busy[line]  = 1'b1;
        walk_addr[line]  = random_page() + addr_t'(rand_below(PAGE_BEATS - len) * BEAT_BYTES);
        walk_word[line]  = rand_below(SLOT_WORDS - len);
        walk_len[line]   = len;
        walk_beats[line] = 0;
        walk_error[line] = 1'b0;
        for (int k = 0; k <= len; k++) begin
          walk_error[line] |= beat_error(walk_addr[line] + addr_t'(k * BEAT_BYTES));
        end
        walk_req_valid = 1'b1;
        walk_req = '{
            addr: walk_addr[line],
            len: BURST_LEN_W'(len),
            dest: DEST_WALK,
            dest_index: 4'(line),
            dest_word: word_addr_t'(walk_word[line]),
            qid: qid_t'(qid)
        };
      end
    end

    // An abort withdraws the unissued bursts of the oldest item still issuing
    if (!sched_req_valid && sched_queue.size() != 0 && chance(profile.cancel_pct)) begin
      kv_item item = sched_owner[0];
      while (sched_owner.size() != 0 && sched_owner[0] == item) begin
        void'(sched_queue.pop_front());
        void'(sched_owner.pop_front());
      end
      cancel_valid  = 1'b1;
      cancel_slot   = slot_t'(item.slot);
      cancel_bursts = SLOT_BURSTS_W'(item.issued);
    end

    // sched client and allocation
    if (!sched_req_valid && sched_queue.size() != 0 && chance(profile.request_pct)) begin
      sched_req_valid = 1'b1;
      sched_req = sched_queue[0];
    end
    if (!alloc_valid && items_left != 0 && chance(profile.request_pct)) begin
      items_left--;
      pending_item = make_item();
      alloc_valid  = 1'b1;
      alloc_users  = SLOT_USERS_W'(pending_item.users);
      alloc_bursts = SLOT_BURSTS_W'(pending_item.bursts);
    end

    // Consumers
    for (int c = 0; c < CONSUMERS; c++) begin
      kv_item item;
      if (consumer_queue[c].size() == 0) begin
        continue;
      end
      item = consumer_queue[c][0];
      if (!slot_ready[item.slot]) begin
        continue;
      end
      // smax holds a scale read until it is granted, like bmb_smax_ctrl
      if (consumer_reading[c] && consumer_words[c].size() != 0 && (!chance(
              profile.consumer_gap_pct
          ) || c == SMAX && scale_rd_held)) begin
        word_addr_t word = word_addr_t'(consumer_words[c][0]);
        case (c)
          MAC: begin
            load_valid = 1'b1;
            load_slot  = slot_t'(item.slot);
            load_word  = word;
            load_d128  = chance(50);
          end
          QUANT: begin
            quant_rd_valid = 1'b1;
            quant_rd_slot  = slot_t'(item.slot);
            quant_rd_word  = word;
          end
          default: begin
            scale_rd_valid = 1'b1;
            scale_rd_word  = word;
          end
        endcase
      end
      // mac may release a slot in the cycle of its last load
      if (c == MAC && load_valid && consumer_words[c].size() == 1 && chance(30)) begin
        mac_release_valid = 1'b1;
        mac_release_slot  = slot_t'(item.slot);
      end
      if (consumer_releasing[c]) begin
        if (consumer_delay[c] != 0) begin
          consumer_delay[c]--;
        end else begin
          case (c)
            MAC: begin
              mac_release_valid = 1'b1;
              mac_release_slot  = slot_t'(item.slot);
            end
            QUANT: begin
              quant_release_valid = 1'b1;
              quant_release_slot  = slot_t'(item.slot);
            end
            default: begin
              smax_release_valid = 1'b1;
              smax_release_slot  = slot_t'(item.slot);
            end
          endcase
        end
      end
    end

    // Exponent reads of any READY slot, often one that is being released in this cycle
    if (chance(40)) begin
      int candidates[$];
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_ready[s] && slot_item[s] != null) begin
          candidates.push_back(s);
        end
      end
      if (mac_release_valid && chance(50)) begin
        candidates = '{int'(mac_release_slot)};
      end else if (quant_release_valid && chance(50)) begin
        candidates = '{int'(quant_release_slot)};
      end else if (smax_release_valid && chance(50)) begin
        candidates = '{int'(smax_release_slot)};
      end
      if (candidates.size() != 0) begin
        exp_rd_valid = 1'b1;
        exp_rd_slot  = slot_t'(candidates[rand_below(candidates.size())]);
        exp_rd_d128  = chance(50);
        exp_rd_v     = chance(50);
      end
    end
  endfunction

  // Checks of the DUT's outputs in this cycle against the models
  function automatic void check_state();
    int lowest_free = -1;
    int allocated = accepted_queue.size() + slave_queue.size();

    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_item[s] == null) begin
        lowest_free = s;
      end
    end
    if (alloc_ready != (lowest_free >= 0)) begin
      fail($sformatf("alloc_ready %0b, model has lowest free slot %0d", alloc_ready, lowest_free));
    end else if (alloc_ready && 32'(alloc_slot) != lowest_free) begin
      fail($sformatf("alloc_slot %0d, lowest free slot is %0d", alloc_slot, lowest_free));
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      bit ready = slot_item[s] != null && slot_ready_at[s] <= cycle;
      if (slot_ready[s] != ready) begin
        fail($sformatf("slot %0d ready %0b, model %0b", s, slot_ready[s], ready));
      end
    end

    // The DUT frees an ID two cycles after our slave does, so it holds at least as many
    if (allocated == NUM_RD_IDS) begin
      if (cmdq_req_ready || walk_req_ready || sched_req_ready) begin
        fail("request accepted with all 24 IDs in use");
      end
      if (cmdq_req_valid || walk_req_valid || sched_req_valid) begin
        pool_full_stalls++;
      end
    end
    if (allocated > max_allocated) begin
      max_allocated = allocated;
    end
    if (allocated > run_max_allocated) begin
      run_max_allocated = allocated;
    end
    if (rready != rready_expected) begin
      fail($sformatf("rready %0b", rready));
    end
  endfunction

  function automatic void check_consumer_data();
    for (int c = 0; c < CONSUMERS; c++) begin
      logic [AXI_DATA_W-1:0] data;
      if (!consumer_pending[c]) begin
        continue;
      end
      consumer_pending[c] = 1'b0;
      data = c == MAC ? load_data : c == QUANT ? quant_rd_data : scale_rd_data;
      if (consumer_pending_zero[c]) begin
        cancelled_reads++;
        if (data !== '0) begin
          fail($sformatf("consumer %0d read nonzero data from a cancelled slot", c));
        end
      end else if (data !== beat_data(consumer_pending_addr[c])) begin
        fail($sformatf("consumer %0d read wrong data for address %h", c, consumer_pending_addr[c]));
      end
    end
    if (desc_check_pending) begin
      desc_check_pending = 1'b0;
      if (desc_rd_data !== beat_data(desc_check_addr)) begin
        fail($sformatf("descriptor read-back wrong for address %h", desc_check_addr));
      end
    end
  endfunction

  // Exponent of token j of a page read, from the model's entries
  function automatic int token_exponent(kv_item item, bit d128, int entry);
    if (!d128) begin
      return item.token_exp[entry];
    end
    return item.token_exp[2*entry] > item.token_exp[2*entry+1] ? item.token_exp[2*entry] :
        item.token_exp[2*entry+1];
  endfunction

  // A read whose slot is allocated again in this cycle was made in the cycle of its release
  function automatic bit reallocated_now(int slot);
    return alloc_valid && alloc_ready && int'(alloc_slot) == slot;
  endfunction

  function automatic void check_exponents();
    if (load_exp_pending) begin
      // The load port returns a token's entry pair, and the decoder uses the larger
      int load_token_exp = int'(load_exp[1] > load_exp[0] ? load_exp[1] : load_exp[0]);
      load_exp_pending = 1'b0;
      load_exp_reallocs += int'(reallocated_now(load_exp_slot));
      if (load_token_exp != load_exp_expected) begin
        fail($sformatf("load exponent %0d, expected %0d", load_token_exp, load_exp_expected));
      end
    end
    if (exp_rd_pending) begin
      exp_rd_pending = 1'b0;
      exp_rd_reallocs += int'(reallocated_now(exp_rd_checked_slot));
      for (int j = 0; j < PAGE_TOKENS; j++) begin
        if (int'(exp_rd_data[j]) != exp_rd_expected[j]) begin
          fail($sformatf(
               "slot %0d token %0d exponent %0d, expected %0d (d128 %0b)",
               exp_rd_checked_slot,
               j,
               exp_rd_data[j],
               exp_rd_expected[j],
               exp_rd_was_d128
               ));
        end
      end
    end
  endfunction

  function automatic void take_exponent_reads();
    if (load_valid) begin
      kv_item item = slot_item[load_slot];
      int word = int'(load_word);
      load_exp_pending = 1'b1;
      load_exp_slot = int'(load_slot);
      load_exp_expected = load_d128 ? token_exponent(item, 1'b1, word / 4) :
          token_exponent(item, 1'b0, word / 2);
      load_exp_reads[load_d128]++;
    end
    if (exp_rd_valid) begin
      kv_item item = slot_item[exp_rd_slot];
      exp_rd_pending = 1'b1;
      exp_rd_checked_slot = int'(exp_rd_slot);
      exp_rd_was_d128 = exp_rd_d128;
      for (int j = 0; j < PAGE_TOKENS; j++) begin
        exp_rd_expected[j] = exp_rd_d128 ? token_exponent(item, 1'b1, j) :
            token_exponent(item, 1'b0, int'(exp_rd_v) * PAGE_TOKENS + j);
      end
      exp_reads[exp_rd_d128]++;
    end
  endfunction

  function automatic void take_desc_read();
    if (scale_rd_grant !== model_scale_grant) begin
      fail($sformatf("scale read grant %0b, expected %0b", scale_rd_grant, model_scale_grant));
    end
    if (desc_rd_grant !== model_desc_grant) begin
      fail($sformatf("descriptor read grant %0b, expected %0b", desc_rd_grant, model_desc_grant));
    end
    if (desc_rd_grant && !desc_rd_valid) begin
      fail("descriptor read grant with no descriptor read");
    end
    if ((scale_wr_valid || desc_beat_valid) &&
        (scale_rd_valid && scale_rd_grant || desc_rd_valid && desc_rd_grant)) begin
      writes_beside_reads++;
    end
    if (desc_rd_valid && !desc_rd_grant) begin
      desc_denials++;
    end
    if (desc_rd_valid && desc_rd_grant) begin
      desc_reads++;
      desc_check_pending = 1'b1;
      desc_check_addr = desc_addr[desc_rd_qid] + addr_t'(desc_rd_index * BEAT_BYTES);
      desc_rd_taken = 1'b1;
    end
  endfunction

  // Every failed slot, scale or walker burst raises one read error for its queue entry, in
  // the cycle before its done event
  logic read_error_last = 1'b0;
  qid_t read_error_last_qid;

  function automatic void check_read_error();
    bit expected = 1'b0;
    int qid = -1;
    if (burst_done_valid && burst_done_error && slot_item[burst_done_slot] != null) begin
      expected = 1'b1;
      qid = slot_item[burst_done_slot].qid;
    end
    if (walk_done_valid && walk_done_error) begin
      expected = 1'b1;
      qid = walk_req_qid[walk_done_line];
    end
    if (read_error_last != expected) begin
      fail($sformatf("read error event %0b, expected %0b", read_error_last, expected));
    end else if (expected && int'(read_error_last_qid) != qid) begin
      fail($sformatf("read error event for qid %0d, expected %0d", read_error_last_qid, qid));
    end
    read_error_events += int'(rd_error_valid);
    read_error_last = rd_error_valid;
    read_error_last_qid = rd_error_qid;
  endfunction

  function automatic void take_fill();
    if (slot_wr_valid) begin
      kv_item item = slot_item[slot_wr_slot];
      int word = int'(slot_wr_word);
      if (item == null) begin
        fail($sformatf("slot write to free slot %0d", slot_wr_slot));
      end else if (!item.word_expected[word]) begin
        fail($sformatf("slot %0d word %0d written but no burst covers it", slot_wr_slot, word));
      end else begin
        if (item.word_writes[word] != 0) begin
          fail($sformatf("slot %0d word %0d written twice", slot_wr_slot, word));
        end
        if (slot_wr_data !== beat_data(item.word_addr[word])) begin
          fail($sformatf(
               "slot %0d word %0d data is not from %h", slot_wr_slot, word, item.word_addr[word]));
        end
        item.word_writes[word]++;
        begin
          int value = beat_exponent(beat_data(item.word_addr[word]));
          exponents_seen[value]++;
          if (value > item.token_exp[word/2]) begin
            item.token_exp[word/2] = value;
          end
        end
      end
      beats_seen++;
    end

    if (scale_wr_valid) begin
      int word = int'(scale_wr_word);
      kv_item item = word < 2 * NUM_SLOTS ? slot_item[word/2] : null;
      if (item == null || !item.has_scale) begin
        fail($sformatf("scale write to word %0d with no scale burst", word));
      end else begin
        if (item.scale_writes[word%2] != 0) begin
          fail($sformatf("scale word %0d written twice", word));
        end
        if (scale_wr_data !== beat_data(
                item.scale_addr + (word[0] ? addr_t'(BEAT_BYTES) : addr_t'(0))
            )) begin
          fail($sformatf("scale word %0d data is wrong", word));
        end
        item.scale_writes[word%2]++;
      end
      beats_seen++;
    end

    if (burst_done_valid) begin
      kv_item item = slot_item[burst_done_slot];
      if (item == null) begin
        fail($sformatf("burst done for free slot %0d", burst_done_slot));
      end else begin
        item.dones++;
        item.last_done_cycle = cycle;
        item.error_dones += int'(burst_done_error);
        error_bursts_seen += int'(burst_done_error);
        busy_model[item.qid]--;
        if (item.dones > item.bursts) begin
          fail($sformatf("slot %0d has %0d bursts done of %0d", item.slot, item.dones, item.bursts
               ));
        end else if (item.dones == item.bursts) begin
          finish_fill(item);
        end
      end
    end
  endfunction

  function automatic void finish_fill(kv_item item);
    for (int w = 0; w < SLOT_WORDS; w++) begin
      if (item.word_expected[w] && item.word_writes[w] != 1) begin
        fail($sformatf(
             "slot %0d word %0d written %0d times by the last done",
             item.slot,
             w,
             item.word_writes[w]
             ));
      end
    end
    if (item.has_scale && (item.scale_writes[0] != 1 || item.scale_writes[1] != 1)) begin
      fail($sformatf(
           "slot %0d scale words written %0d and %0d times",
           item.slot,
           item.scale_writes[0],
           item.scale_writes[1]
           ));
    end
    if (item.error_dones != item.error_bursts) begin
      fail($sformatf(
           "slot %0d saw %0d error bursts, expected %0d",
           item.slot,
           item.error_dones,
           item.error_bursts
           ));
    end
    // kvbuf takes a burst done a cycle late, behind the merge of its last beat's exponents
    slot_ready_at[item.slot] = item.dones == 0 ? cycle + 1 :
        (cycle + 1 > item.last_done_cycle + 2 ? cycle + 1 : item.last_done_cycle + 2);
  endfunction

  // The cancelled item now expects only what was issued, and its users free it unread
  function automatic void take_cancel();
    kv_item item;
    int slot_bursts;
    if (!cancel_valid) begin
      return;
    end
    item = slot_item[cancel_slot];
    slot_bursts = item.burst_addr.size();
    cancels++;
    zero_cancels += int'(item.issued == 0);
    busy_cancels += int'(item.issued > item.dones);
    full_pool_cancels += int'(accepted_queue.size() + slave_queue.size() == NUM_RD_IDS);
    item.cancelled = 1'b1;
    item.bursts = item.issued;
    item.error_bursts = 0;
    for (int b = 0; b < slot_bursts; b++) begin
      if (b < item.issued) begin
        item.error_bursts += int'(item.burst_error[b]);
      end else begin
        for (int k = 0; k <= item.burst_len[b]; k++) begin
          item.word_expected[item.burst_word[b]+k] = 1'b0;
        end
      end
    end
    if (item.has_scale && item.issued > slot_bursts) begin
      item.error_bursts += int'(item.scale_error);
    end else begin
      item.has_scale = 1'b0;
    end
    if (item.dones == item.bursts) begin
      finish_fill(item);
    end
  endfunction

  function automatic void take_desc_and_walk();
    if (desc_beat_valid) begin
      int qid = int'(desc_beat_qid);
      if (!desc_busy[qid]) begin
        fail($sformatf("descriptor beat for idle qid %0d", qid));
      end else begin
        if (32'(desc_beat_word) != 32'(desc_beats[qid]) || desc_beats[qid] > 1) begin
          fail($sformatf("descriptor beat word %0d, expected %0d", desc_beat_word, desc_beats[qid]
               ));
        end
        if (desc_beat_data !== beat_data(
                desc_addr[qid] + addr_t'(desc_beats[qid] * BEAT_BYTES)
            )) begin
          fail($sformatf("descriptor beat %0d of qid %0d data is wrong", desc_beats[qid], qid));
        end
        desc_beats[qid]++;
      end
      beats_seen++;
    end
    if (desc_done_valid) begin
      int qid = int'(desc_done_qid);
      if (!desc_busy[qid] || desc_beats[qid] != 2) begin
        fail($sformatf("descriptor done for qid %0d after %0d beats", qid, desc_beats[qid]));
      end
      if (desc_done_error != desc_error[qid]) begin
        fail($sformatf("descriptor done error %0b, expected %0b", desc_done_error, desc_error[qid]
             ));
      end
      error_bursts_seen += int'(desc_done_error);
      if (desc_done_error) begin
        desc_busy[qid] = 1'b0;
      end else begin
        desc_readback.push_back(qid);
      end
      busy_model[qid]--;
    end

    if (walk_beat_valid) begin
      int line = int'(walk_beat_line);
      if (!walk_busy[line]) begin
        fail($sformatf("walk beat for idle line %0d", line));
      end else begin
        if (int'(walk_beat_word) != walk_word[line] + walk_beats[line] ||
            walk_beats[line] > walk_len[line]) begin
          fail(
              $sformatf(
              "walk beat word %0d, expected %0d", walk_beat_word, walk_word[line] + walk_beats[line]
              ));
        end
        if (walk_beat_data !== beat_data(
                walk_addr[line] + addr_t'(walk_beats[line] * BEAT_BYTES)
            )) begin
          fail($sformatf("walk beat %0d of line %0d data is wrong", walk_beats[line], line));
        end
        walk_beats[line]++;
      end
      beats_seen++;
    end
    if (walk_done_valid) begin
      int line = int'(walk_done_line);
      if (!walk_busy[line] || walk_beats[line] != walk_len[line] + 1) begin
        fail($sformatf("walk done for line %0d after %0d beats", line, walk_beats[line]));
      end
      if (walk_done_error != walk_error[line]) begin
        fail($sformatf("walk done error %0b, expected %0b", walk_done_error, walk_error[line]));
      end
      error_bursts_seen += int'(walk_done_error);
      walk_busy[line] = 1'b0;
      busy_model[walk_req_qid[line]]--;
    end
  endfunction

  function automatic void check_busy();
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (busy_model[q] < 0) begin
        fail($sformatf("more dones than requests for qid %0d", q));
      end
      if (rd_busy[q] != (busy_model[q] > 0)) begin
        fail($sformatf("rd_busy[%0d] %0b with %0d requests open", q, rd_busy[q], busy_model[q]));
      end
    end
  endfunction

  function automatic void take_axi();
    // R beat
    if (rvalid) begin
      slave_burst_t burst = slave_queue[slave_pick];
      if (last_beat_id >= 0 && last_beat_id != int'(burst.id)) begin
        foreach (slave_queue[i]) begin
          if (int'(slave_queue[i].id) == last_beat_id && slave_queue[i].beat != 0) begin
            interleaves++;
          end
        end
      end
      last_beat_id = int'(burst.id);
      if (32'(burst.beat) == 32'(burst.len)) begin
        if (slave_pick != 0) begin
          out_of_order++;
        end
        id_outstanding[burst.id] = 1'b0;
        slave_queue.delete(slave_pick);
        last_beat_id = -1;
      end else begin
        slave_queue[slave_pick].beat = burst.beat + 1'b1;
      end
      idle_cycles = 0;
    end

    // AR
    if (arvalid && arready) begin
      rd_req_t req;
      int latency;
      if (accepted_queue.size() == 0) begin
        fail("AR with no accepted request");
        return;
      end
      req = accepted_queue.pop_front();
      if (araddr != req.addr || 32'(arlen) != 32'(req.len)) begin
        fail($sformatf("AR %h len %0d, expected %h len %0d", araddr, arlen, req.addr, req.len));
      end
      if (arsize != AXI_SIZE_32B || arburst != AXI_BURST_INCR) begin
        fail($sformatf("AR size %0d burst %0d", arsize, arburst));
      end
      if (32'(arid) >= NUM_RD_IDS || id_outstanding[arid]) begin
        fail($sformatf("AR ID %0d is out of range or already outstanding", arid));
      end else begin
        id_outstanding[arid] = 1'b1;
      end
      latency = chance(profile.long_pct) ? rand_range(profile.long_min, profile.long_max) :
          rand_range(profile.latency_min, profile.latency_max);
      slave_queue.push_back('{id: arid, addr: araddr, len: BURST_LEN_W'(arlen), beat: '0,
                            ready_cycle: 32'(cycle + latency)});
      idle_cycles = 0;
    end
  endfunction

  function automatic void take_requests();
    if (cmdq_req_valid && cmdq_req_ready) begin
      accepted_queue.push_back(cmdq_req);
      busy_model[cmdq_req.qid]++;
      cmdq_req_taken = 1'b1;
      idle_cycles = 0;
    end
    if (walk_req_valid && walk_req_ready) begin
      accepted_queue.push_back(walk_req);
      busy_model[walk_req.qid]++;
      walk_req_qid[walk_req.dest_index[1:0]] = int'(walk_req.qid);
      walk_req_taken = 1'b1;
      idle_cycles = 0;
    end
    if (sched_req_valid && sched_req_ready) begin
      accepted_queue.push_back(sched_req);
      busy_model[sched_req.qid]++;
      void'(sched_queue.pop_front());
      sched_owner[0].issued++;
      void'(sched_owner.pop_front());
      sched_req_taken = 1'b1;
      idle_cycles = 0;
    end
    if (int'(cmdq_req_valid && cmdq_req_ready) + int'(walk_req_valid && walk_req_ready) +
        int'(sched_req_valid && sched_req_ready) > 1) begin
      fail("two requests accepted in one cycle");
    end
  endfunction

  function automatic void take_alloc();
    kv_item item = pending_item;
    if (!(alloc_valid && alloc_ready)) begin
      return;
    end
    item.slot = int'(alloc_slot);
    slot_item[item.slot] = item;
    slot_ready_at[item.slot] = item.bursts == 0 ? cycle + 1 : 32'h7fff_ffff;
    for (int b = 0; b < item.burst_addr.size(); b++) begin
      sched_queue.push_back('{addr: item.burst_addr[b], len: BURST_LEN_W'(item.burst_len[b]),
                            dest: DEST_SLOT, dest_index: 4'(item.slot),
                            dest_word: word_addr_t'(item.burst_word[b]), qid: qid_t'(item.qid)});
      sched_owner.push_back(item);
    end
    if (item.has_scale) begin
      sched_queue.push_back('{addr: item.scale_addr, len: BURST_LEN_W'(1), dest: DEST_SCALE,
                            dest_index: 4'(item.slot), dest_word: word_addr_t'(2 * item.slot),
                            qid: qid_t'(item.qid)});
      sched_owner.push_back(item);
    end
    for (int c = 0; c < CONSUMERS; c++) begin
      if (item.user[c]) begin
        consumer_queue[c].push_back(item);
        if (consumer_queue[c].size() == 1) begin
          start_consumer(c);
        end
      end
    end
    pending_item = null;
    alloc_taken  = 1'b1;
    idle_cycles  = 0;
  endfunction

  function automatic void take_consumers();
    int releases = 0;
    int release_slot [CONSUMERS];

    for (int c = 0; c < CONSUMERS; c++) begin
      kv_item item;
      bit read_fire;
      bit release_fire;
      if (consumer_queue[c].size() == 0) begin
        continue;
      end
      item = consumer_queue[c][0];
      read_fire = c == MAC ? load_valid : c == QUANT ? quant_rd_valid :
          scale_rd_valid && scale_rd_grant;
      release_fire = c == MAC ? mac_release_valid : c == QUANT ? quant_release_valid :
          smax_release_valid;
      if (c == SMAX) begin
        scale_rd_held = scale_rd_valid && !scale_rd_grant;
      end
      if (c == SMAX && scale_rd_valid && !scale_rd_grant) begin
        scale_denials++;
      end
      if (read_fire) begin
        int word = consumer_words[c].pop_front();
        consumer_pending[c] = 1'b1;
        consumer_pending_zero[c] = item.cancelled;
        consumer_pending_addr[c] = c == SMAX ?
            item.scale_addr + (word[0] ? addr_t'(BEAT_BYTES) : addr_t'(0)) : item.word_addr[word];
        if (consumer_words[c].size() == 0) begin
          consumer_reading[c] = 1'b0;
          consumer_releasing[c] = 1'b1;
          consumer_delay[c] = rand_below(3);
        end
        idle_cycles = 0;
      end else if (consumer_reading[c] && consumer_words[c].size() == 0 &&
                   slot_ready[item.slot]) begin
        consumer_reading[c] = 1'b0;
        consumer_releasing[c] = 1'b1;
        consumer_delay[c] = rand_below(3);
      end
      if (release_fire) begin
        if (item.number <= consumer_last_number[c]) begin
          fail($sformatf(
               "consumer %0d released item %0d after item %0d",
               c,
               item.number,
               consumer_last_number[c]
               ));
        end
        consumer_last_number[c]  = item.number;
        release_slot[releases++] = item.slot;
        item.releases++;
        void'(consumer_queue[c].pop_front());
        start_consumer(c);
        if (item.releases == item.users) begin
          slot_item[item.slot] = null;
          items_done++;
        end
        idle_cycles = 0;
      end
    end
    if (releases > 1) begin
      multi_releases++;
      for (int a = 0; a < releases; a++) begin
        for (int b = a + 1; b < releases; b++) begin
          if (release_slot[a] == release_slot[b]) begin
            shared_releases++;
          end
        end
      end
    end
  endfunction

  function automatic void sample ();
    if (in_reset) begin
      read_error_last = 1'b0;
      return;
    end
    check_consumer_data();
    check_exponents();
    check_read_error();
    take_desc_read();
    take_fill();
    take_cancel();
    take_desc_and_walk();
    check_busy();
    check_state();
    take_axi();
    take_requests();
    take_exponent_reads();
    take_alloc();
    take_consumers();
  endfunction

  task automatic step();
    @(posedge clk);
    cycle++;
    run_cycle++;
    idle_cycles++;
    #2;
    drive();
    #6;
    sample ();
  endtask

  task automatic apply_reset();
    in_reset = 1'b1;
    rready_expected = 1'b0;
    clear_state();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) step();
    rst_n = 1'b1;
    rready_expected = 1'b1;
    step();
    in_reset = 1'b0;
  endtask

  task automatic check_idle();
    if (rd_busy != '0 || slot_ready != '0 || !alloc_ready || alloc_slot != '0 || arvalid) begin
      fail($sformatf(
           "not idle: rd_busy %h slot_ready %h alloc_ready %0b arvalid %0b",
           rd_busy,
           slot_ready,
           alloc_ready,
           arvalid
           ));
    end

    // The ID pool has no port of its own, so we look inside for a lost ID
    if (!(&u_rdma.free_r)) begin
      fail($sformatf("IDs still allocated when idle: free mask %h", u_rdma.free_r));
    end
  endtask

  initial begin
    cycle = 0;
    apply_reset();
    for (int r = 0; r < RUNS; r++) begin
      automatic bit cut = 1'b0;
      automatic int run_errors = errors;
      automatic string note;
      start_run(profiles[r]);
      while (!run_finished()) begin
        step();
        if (profile.reset_cycle != 0 && run_cycle == profile.reset_cycle) begin
          $display("run seed %0d: reset with %0d reads outstanding", profile.seed,
                   slave_queue.size());
          apply_reset();
          check_idle();
          items_left = 0;
          desc_left = 0;
          walk_left = 0;
          cut = 1'b1;
          break;
        end
        if (idle_cycles > IDLE_LIMIT || run_cycle > RUN_LIMIT) begin
          $fatal(1, "FAIL tb_bmb_rdma_kvbuf: watchdog at cycle %0d, seed %0d (%0d items left)",
                 cycle, profile.seed, items_left);
        end
      end
      repeat (DRAIN_CYCLES) step();
      if (!cut) begin
        check_idle();
        if (profile.long_pct >= LONG_RUN_PCT && run_max_allocated != NUM_RD_IDS) begin
          fail($sformatf("only %0d IDs in use at once in a long-latency run", run_max_allocated));
        end
      end
      note = cut ? ", cut by reset" : "";
      $display("run seed %0d: %0d cycles, %0d items, %0d errors%s", profile.seed, run_cycle,
               item_counter, errors - run_errors, note);
    end

    $display("coverage: max IDs %0d, pool-full stalls %0d, interleaves %0d, out of order %0d",
             max_allocated, pool_full_stalls, interleaves, out_of_order);
    $display(
        "coverage: error bursts %0d, scale denials %0d, same-cycle releases %0d (%0d same slot)",
        error_bursts_seen, scale_denials, multi_releases, shared_releases);
    $display("coverage: %0d beats, %0d items consumed, %0d cancelled (%0d with no burst issued)",
             beats_seen, items_done, cancels, zero_cancels);
    $display(
        "coverage: %0d cancels with reads in flight, %0d with all IDs busy, %0d cancelled reads",
        busy_cancels, full_pool_cancels, cancelled_reads);
    $display("coverage: %0d read error events, %0d descriptor read-backs, %0d denied",
             read_error_events, desc_reads, desc_denials);
    $display("coverage: %0d shared macro writes in a cycle with a read", writes_beside_reads);
    $display("coverage: exponent loads %0d at D = 64 and %0d at D = 128, reads %0d and %0d",
             load_exp_reads[0], load_exp_reads[1], exp_reads[0], exp_reads[1]);
    $display("coverage: reallocated after a read in the release cycle, %0d loads, %0d reads",
             load_exp_reallocs, exp_rd_reallocs);
    $write("coverage: beat exponents");
    for (int e = 0; e < 16; e++) begin
      $write(" %0d", exponents_seen[e]);
    end
    $write("\n");
    for (int e = 1; e < 16; e++) begin
      if (exponents_seen[e] == 0) begin
        fail($sformatf("no beat had largest exponent %0d", e));
      end
    end
    if (max_allocated != NUM_RD_IDS || pool_full_stalls == 0 || interleaves == 0 ||
        out_of_order == 0 || error_bursts_seen == 0 || scale_denials == 0 ||
        multi_releases == 0 || shared_releases == 0 || cancels == 0 || zero_cancels == 0 ||
        busy_cancels == 0 || full_pool_cancels == 0 || cancelled_reads == 0 ||
        read_error_events == 0 || desc_reads == 0 || desc_denials == 0 ||
        writes_beside_reads == 0 || load_exp_reads[0] == 0 || load_exp_reads[1] == 0 ||
        exp_reads[0] == 0 || exp_reads[1] == 0 || load_exp_reallocs == 0 ||
        exp_rd_reallocs == 0) begin
      fail("a coverage target was not reached");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_bmb_rdma_kvbuf: %0d errors", errors);
    end
    $display("PASS tb_bmb_rdma_kvbuf");
    $finish;
  end

endmodule
