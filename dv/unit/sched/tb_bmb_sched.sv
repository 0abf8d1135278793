// Unit test of bmb_sched with bmb_bwalk against behavioral cmdq, kvbuf, rdma, consumers and wdma
// The models look only at the fields they check, so unused bits are expected here.
/* verilator lint_off UNUSEDSIGNAL */
module tb_bmb_sched;
  import bmb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint STALL_CYCLES = 50_000;
  localparam int SLOTS = 8;
  localparam int MAX_DESCS = 512;

  localparam longint KV_BASE = 64'h20_0000_0000;
  localparam longint SCALE_BASE = 64'h30_0000_0000;
  localparam longint BT_BASE = 64'h10_0000_0000;
  localparam longint Q_BASE = 64'h40_0000_0000;
  localparam longint OUT_BASE = 64'h48_0000_0000;
  localparam longint LSE_BASE = 64'h4c_0000_0000;
  localparam longint APP_BASE = 64'h50_0000_0000;
  localparam longint POOL_PAGES = 64'h10_0000;

  localparam int ITEM_CHUNK = 0;
  localparam int ITEM_Q = 1;
  localparam int ITEM_PAGE = 2;
  localparam int ITEM_V = 3;

  typedef struct {
    int kind;
    int desc;
    int users;
    longint base;
    int beats;
    bit scale;
    longint scale_addr;
    longint phys;
    int required;
    bit zero;
    int tile;
    int page;
    int bursts;
    bit sub;
    longint sub_addr;
    int sub_beats;
  } item_t;

  typedef struct {
    desc_t d;
    int qid;
    int seq;
    bit slow_b;
    status_e status;
    int page_items;
    int abort_mode;
    bit xlat_aborted;
    longint hold_phys;
    longint release_phys;
  } tb_desc_t;

  typedef struct {
    int item0;
    int item1;
    qload_cmd_t c;
  } exp_qload_t;

  typedef struct {
    int item;
    mac_cmd_t c;
  } exp_mac_t;

  typedef struct {
    int item;
    smax_cmd_t c;
  } exp_smax_t;

  typedef struct {
    int item;
    kvapp_cmd_t c;
  } exp_kvapp_t;

  typedef struct {
    bit walk;
    rd_req_t req;
    int beat;
    longint due;
    int item;
  } rd_flight_t;

  // vslot is -1 for none and -2 while smax still has to pop it. A D = 128 PV waits for
  // smax to finish the page whose V slot it reads (after_smax), as P rows would make it.
  typedef struct {
    int slot0;
    int slot1;
    bit release0;
    bit release1;
    int delay;
    int vslot;
    bit vslot_ready;
    bit after_smax;
  } use_t;

  typedef struct {
    int v_item;
    int k_item;
  } exp_vslot_t;

  typedef struct {
    bit last;
    int desc;
    int qid;
    int tag;
    longint phys;
    int token;
  } write_t;

  typedef struct {
    longint due;
    int qid;
    int tag;
    longint phys;
    int token;
    int desc;
  } bresp_t;

  typedef struct {
    int qid;
    int tag;
    int count;
    int patience;
  } withdraw_t;

  // Directed aborts raised by the cmdq model
  localparam int ABORT_NONE = 0;
  localparam int ABORT_AT_K1 = 1;
  localparam int ABORT_AT_CHUNK1 = 2;
  localparam int ABORT_AT_LAST_K = 3;

  // Clock, reset, random numbers
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint unsigned rng_state;
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction
  function automatic int rand_range(int lo, int hi);
    return lo + int'(rand32() % (hi - lo + 1));
  endfunction
  function automatic bit chance(int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  // DUT signals
  logic i_desc_valid;
  logic o_desc_ready;
  desc_cmd_t i_desc;
  logic o_status_valid;
  qid_t o_status_qid;
  status_e o_status;
  logic [QUEUE_DEPTH-1:0] i_queue_valid;
  qid_t i_queue_head;
  logic i_retire_valid;
  qid_t i_retire_qid;
  logic o_alloc_valid;
  logic i_alloc_ready;
  logic [SLOT_USERS_W-1:0] o_alloc_users;
  logic [SLOT_BURSTS_W-1:0] o_alloc_bursts;
  slot_t i_alloc_slot;
  logic job_valid;
  logic job_ready;
  walk_job_t job;
  logic xlat_valid;
  logic xlat_ready;
  walk_xlat_t xlat;
  logic o_rd_req_valid;
  logic i_rd_req_ready;
  rd_req_t o_rd_req;
  logic [QUEUE_DEPTH-1:0] i_rd_busy;
  logic o_qload_cmd_valid;
  logic i_qload_cmd_ready;
  qload_cmd_t o_qload_cmd;
  logic o_mac_cmd_valid;
  logic i_mac_cmd_ready;
  mac_cmd_t o_mac_cmd;
  logic o_smax_cmd_valid;
  logic i_smax_cmd_ready;
  smax_cmd_t o_smax_cmd;
  logic o_smax_vslot_valid;
  logic i_smax_vslot_ready;
  slot_t o_smax_vslot;
  logic o_norm_cmd_valid;
  logic i_norm_cmd_ready;
  norm_cmd_t o_norm_cmd;
  logic o_kvapp_cmd_valid;
  logic i_kvapp_cmd_ready;
  kvapp_cmd_t o_kvapp_cmd;
  logic i_wr_resp_valid;
  wr_resp_t i_wr_resp;
  logic [QUEUE_DEPTH-1:0] o_war_clear;
  logic [QUEUE_DEPTH-1:0] i_abort;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_older;
  logic i_withdraw_valid;
  logic [WR_TAG_W-1:0] i_withdraw_tag;
  logic [bmb_sched_pkg::WITHDRAW_W-1:0] i_withdraw_count;
  logic o_cancel_valid;
  slot_t o_cancel_slot;
  logic [SLOT_BURSTS_W-1:0] o_cancel_bursts;
  walk_xlat_t dut_xlat;
  longint skip_phys = -1;
  qid_t xlat_qid_now;
  logic walk_rd_valid;
  logic walk_rd_ready;
  rd_req_t walk_rd_req;
  logic walk_beat_valid;
  logic [1:0] walk_beat_line;
  word_addr_t walk_beat_word;
  logic [AXI_DATA_W-1:0] walk_beat_data;
  logic walk_done_valid;
  logic [1:0] walk_done_line;
  logic walk_done_error;

  bmb_sched u_sched (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_desc_valid      (i_desc_valid),
      .o_desc_ready      (o_desc_ready),
      .i_desc            (i_desc),
      .o_status_valid    (o_status_valid),
      .o_status_qid      (o_status_qid),
      .o_status          (o_status),
      .i_queue_valid     (i_queue_valid),
      .i_queue_head      (i_queue_head),
      .i_retire_valid    (i_retire_valid),
      .i_retire_qid      (i_retire_qid),
      .i_abort           (i_abort),
      .i_older           (i_older),
      .o_alloc_valid     (o_alloc_valid),
      .i_alloc_ready     (i_alloc_ready),
      .o_alloc_users     (o_alloc_users),
      .o_alloc_bursts    (o_alloc_bursts),
      .i_alloc_slot      (i_alloc_slot),
      .o_cancel_valid    (o_cancel_valid),
      .o_cancel_slot     (o_cancel_slot),
      .o_cancel_bursts   (o_cancel_bursts),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_xlat_valid      (xlat_valid),
      .o_xlat_ready      (xlat_ready),
      .i_xlat            (dut_xlat),
      .o_rd_req_valid    (o_rd_req_valid),
      .i_rd_req_ready    (i_rd_req_ready),
      .o_rd_req          (o_rd_req),
      .i_rd_busy         (i_rd_busy),
      .o_qload_cmd_valid (o_qload_cmd_valid),
      .i_qload_cmd_ready (i_qload_cmd_ready),
      .o_qload_cmd       (o_qload_cmd),
      .o_mac_cmd_valid   (o_mac_cmd_valid),
      .i_mac_cmd_ready   (i_mac_cmd_ready),
      .o_mac_cmd         (o_mac_cmd),
      .o_smax_cmd_valid  (o_smax_cmd_valid),
      .i_smax_cmd_ready  (i_smax_cmd_ready),
      .o_smax_cmd        (o_smax_cmd),
      .o_smax_vslot_valid(o_smax_vslot_valid),
      .i_smax_vslot_ready(i_smax_vslot_ready),
      .o_smax_vslot      (o_smax_vslot),
      .o_norm_cmd_valid  (o_norm_cmd_valid),
      .i_norm_cmd_ready  (i_norm_cmd_ready),
      .o_norm_cmd        (o_norm_cmd),
      .o_kvapp_cmd_valid (o_kvapp_cmd_valid),
      .i_kvapp_cmd_ready (i_kvapp_cmd_ready),
      .o_kvapp_cmd       (o_kvapp_cmd),
      .i_wr_resp_valid   (i_wr_resp_valid),
      .i_wr_resp         (i_wr_resp),
      .i_withdraw_valid  (i_withdraw_valid),
      .i_withdraw_tag    (i_withdraw_tag),
      .i_withdraw_count  (i_withdraw_count),
      .o_war_clear       (o_war_clear)
  );

  // Record-level cases of the sequencer's sparse steps run beside the descriptor-level test
  logic steps_done;
  int steps_errors;

  tb_bmb_sched_steps u_steps (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (steps_done),
      .errors(steps_errors)
  );

  // The walker here marks no translation skip and carries no queue entry, so the test
  // marks one chosen page and names the entry from the order of the walk jobs
  assign dut_xlat = '{qid: xlat_qid_now, lpage: xlat.lpage, page: xlat.page,
                      out_of_range: xlat.out_of_range, skip: longint'(xlat.page) == skip_phys};

  bmb_bwalk u_bwalk (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .o_xlat_valid     (xlat_valid),
      .i_xlat_ready     (xlat_ready),
      .o_xlat           (xlat),
      .o_rd_req_valid   (walk_rd_valid),
      .i_rd_req_ready   (walk_rd_ready),
      .o_rd_req         (walk_rd_req),
      .i_walk_beat_valid(walk_beat_valid),
      .i_walk_beat_line (walk_beat_line),
      .i_walk_beat_word (walk_beat_word),
      .i_walk_beat_data (walk_beat_data),
      .i_walk_done_valid(walk_done_valid),
      .i_walk_done_line (walk_done_line),
      .i_walk_done_error(walk_done_error),
      .i_retire_valid   (i_retire_valid),
      .i_retire_qid     (i_retire_qid)
  );

  // Test state
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int seed = 1;
  int ready_percent = 80;
  int latency_max = 60;
  int latency_min = 2;
  int consumer_delay = 10;
  bit perf = 1'b0;
  longint first_burst_cycle = -1;
  longint last_beat_cycle = 0;
  longint beats_returned = 0;

  tb_desc_t descs[$];
  item_t items[$];
  exp_qload_t exp_qload[$];
  exp_mac_t exp_mac[$];
  exp_smax_t exp_smax[$];
  exp_vslot_t exp_vslot[$];
  norm_cmd_t exp_norm[$];
  exp_kvapp_t exp_kvapp[$];

  // Queue entry of every translation in walker order, and the count through each descriptor
  int xlat_qids[$];
  int xlat_end[MAX_DESCS];

  // Block table and append bookkeeping
  longint bt_word[longint];
  int bt_first_desc[longint];
  int building_desc = 0;
  longint seq_phys[int][int];
  bit phys_used[longint];
  int app_total[longint];
  int app_done[longint];

  // Expected model running counters
  int page_counter = 0;
  int tile_counter = 0;
  int half_counter = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL tb_bmb_sched cycle %0d: %s", cycle, msg);
  endtask

  // Sequences and their block tables
  function automatic longint bt_ptr_of(int seq);
    // Odd sequences sit 32 bytes off a 64-byte line so that some lines cross 4 KB
    return BT_BASE + longint'(seq) * 64'h1_0000 + ((seq % 2 == 1) ? 64'd32 : 64'd0) +
        ((seq % 4 == 3) ? 64'hfc0 : 64'd0);
  endfunction

  function automatic longint phys_of(int seq, int lpage);
    longint p;
    if (!seq_phys.exists(seq) || !seq_phys[seq].exists(lpage)) begin
      do begin
        p = longint'(rand_range(1, 20000));
      end while (phys_used.exists(
          p
      ));
      phys_used[p] = 1'b1;
      seq_phys[seq][lpage] = p;
      bt_word[bt_ptr_of(seq)+4*longint'(lpage)] = p;
      bt_first_desc[bt_ptr_of(seq)+4*longint'(lpage)] = building_desc;
    end
    return seq_phys[seq][lpage];
  endfunction

  // Block table of a sequence from a list: -1 is a fresh page, -2 one out of range, and
  // any other value repeats the page of that logical page
  function automatic void map_pages(int seq, int spec[]);
    foreach (spec[lp]) begin
      longint p;
      if (spec[lp] == -1) begin
        void'(phys_of(seq, lp));
        continue;
      end
      p = (spec[lp] == -2) ? POOL_PAGES + 9 : seq_phys[seq][spec[lp]];
      seq_phys[seq][lp] = p;
      bt_word[bt_ptr_of(seq)+4*longint'(lp)] = p;
      bt_first_desc[bt_ptr_of(seq)+4*longint'(lp)] = 0;
    end
  endfunction

  // Reference model: items and commands of one descriptor in program order
  function automatic bit is_malformed(desc_t d);
    if (d.flags[7:5] != 0 || d.flags[3:2] == 3) return 1'b1;
    if (d.top_k > 32) return 1'b1;
    if (d.top_k != 0 && (!d.flags[4] || d.window != 0 || d.local_pages == 0)) return 1'b1;
    if (d.flags[4] && d.sum_bt_ptr % 32 != 0) return 1'b1;
    if (d.group == 0 || d.group > 16) return 1'b1;
    if (d.ctx_len == 0 || d.ctx_len > 32768) return 1'b1;
    if (longint'(d.app_count) > longint'(d.ctx_len)) return 1'b1;
    if (d.q_ptr % 32 != 0 || d.out_ptr % 32 != 0 || d.lse_ptr % 32 != 0) return 1'b1;
    if (d.bt_ptr % 32 != 0 || d.app_ptr % 32 != 0) return 1'b1;
    if (d.kv_base % 4096 != 0 || d.scale_base % 64 != 0) return 1'b1;
    if (d.flags[3:2] == 2 && d.scale_base % 128 != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int add_item(int kind, int desc, int users, longint base, int beats, bit scale,
                                  longint scale_addr, longint phys, bit zero = 1'b0, int tile = -1,
                                  int page = -1, longint sub_addr = -1, int sub_beats = 0);
    item_t it;
    longint first_beat;
    it.kind = kind;
    it.desc = desc;
    it.users = users;
    it.base = base;
    it.beats = beats;
    it.scale = scale;
    it.scale_addr = scale_addr;
    it.phys = phys;
    it.required = (kind == ITEM_PAGE || kind == ITEM_V) ?
        (app_total.exists(phys) ? app_total[phys] : 0) : 0;
    it.zero = zero;
    it.tile = tile;
    it.page = page;
    it.sub = sub_addr >= 0;
    it.sub_addr = sub_addr;
    it.sub_beats = sub_beats;
    // Data bursts end at 512-byte lines, then the sub-scale and scale bursts
    first_beat = base / 32;
    it.bursts = int'((first_beat + longint'(beats) - 1) / 16 - first_beat / 16) + 1 + int'(scale) +
        int'(it.sub);
    items.push_back(it);
    if ((kind == ITEM_PAGE || kind == ITEM_V) && !zero) descs[desc].page_items++;
    return items.size() - 1;
  endfunction

  function automatic longint translate(int di, int lpage);
    void'(phys_of(descs[di].seq, lpage));
    return bt_word[bt_ptr_of(descs[di].seq)+4*longint'(lpage)];
  endfunction

  // A translation the sequencer must not use: out of range, or marked skip by the test
  function automatic bit xlat_bad(int di, longint p);
    return p >= longint'(descs[di].d.pool_pages) || p == skip_phys;
  endfunction

  // The first bad page a step uses aborts the descriptor, and one out of range is reported
  function automatic void xlat_abort(int di, longint p, ref bit aborted);
    if (!aborted && p != skip_phys && descs[di].status == ST_OK) descs[di].status = ST_PAGE_RANGE;
    aborted = 1'b1;
    descs[di].xlat_aborted = 1'b1;
  endfunction

  // A repeated page or a full table entry aborts with PAGE_ALIAS
  function automatic void alias_abort(int di, ref bit aborted);
    if (!aborted && descs[di].status == ST_OK) descs[di].status = ST_PAGE_ALIAS;
    aborted = 1'b1;
    descs[di].xlat_aborted = 1'b1;
  endfunction

  function automatic void build_expected(int di);
    desc_t d;
    int dim, g, tq, tiles, chunk, qid;
    bit aborted;
    longint last_p1;
    int held;
    bit fp8, int4;
    int page_bytes, side_bytes;
    norm_cmd_t  nc;
    kvapp_cmd_t kc;
    d   = descs[di].d;
    fp8 = d.flags[3:2] == 2'd1;
    int4 = d.flags[3:2] == 2'd2;
    qid = descs[di].qid;
    dim = d.flags[0] ? 128 : 64;
    g   = int'(d.group);
    page_bytes = int4 ? 16 * dim : 32 * dim;
    side_bytes = int4 ? 128 : 64;
    aborted = 1'b0;
    last_p1 = 0;
    held = 0;

    if (is_malformed(d)) begin
      descs[di].status = ST_MALFORMED;
    end else begin
      // Walk jobs: the append range, then every tile with pages
      if (d.app_count != 0) begin
        for (int lp = (int'(d.ctx_len) - int'(d.app_count)) / 16; lp <= (int'(d.ctx_len) - 1) / 16;
             lp++) begin
          xlat_qids.push_back(qid);
        end
      end
      tq = 16 / g;
      tiles = (int'(d.q_count) + tq - 1) / tq;
      for (int k = 0; k < tiles; k++) begin
        longint lo, hi, pf, pl;
        int nt;
        nt = (int'(d.q_count) - k * tq < tq) ? int'(d.q_count) - k * tq : tq;
        pf = longint'(d.q_pos) + longint'(k * tq);
        pl = pf + longint'(nt) - 1;
        lo = 0;
        if (d.window != 0) lo = pf - longint'(d.window) + 1;
        if (lo < 0) lo = 0;
        hi = longint'(d.ctx_len) - 1;
        if (d.flags[1] && pl < hi) hi = pl;
        if (lo <= hi) for (longint lp = lo / 16; lp <= hi / 16; lp++) xlat_qids.push_back(qid);
      end

      // Append chunks. A chunk whose first page is bad, or repeats the page before it, is
      // skipped, and a bad or repeated second page folds the chunk into an aborted one on
      // its first page. B responses to the held page never return before the status, so
      // its entry counts every token added to it.
      chunk = (dim == 64) ? 8 : 4;
      for (int i = 0; i < int'(d.app_count); i += chunk) begin
        int n, n0, pos, it;
        bit new_page, two, fold;
        longint p0, p1;
        exp_kvapp_t ek;
        n = (int'(d.app_count) - i < chunk) ? int'(d.app_count) - i : chunk;
        pos = int'(d.ctx_len) - int'(d.app_count) + i;
        new_page = i == 0 || pos % 16 == 0;
        two = (pos + n - 1) / 16 != pos / 16;
        n0 = two ? 16 - pos % 16 : n;
        p0 = translate(di, pos / 16);
        p1 = translate(di, (pos + n - 1) / 16);
        if (aborted) continue;
        if (new_page && xlat_bad(di, p0)) begin
          xlat_abort(di, p0, aborted);
          continue;
        end
        if (new_page && i != 0 && p0 == last_p1) begin
          alias_abort(di, aborted);
          continue;
        end
        if (!new_page) p0 = last_p1;
        if (p0 == descs[di].hold_phys && held + n0 > 16) begin
          alias_abort(di, aborted);
          continue;
        end
        fold = 1'b0;
        if (two && xlat_bad(di, p1)) begin
          xlat_abort(di, p1, aborted);
          fold = 1'b1;
        end else if (two && (p1 == p0 || p1 == descs[di].hold_phys && held + n - n0 > 16)) begin
          alias_abort(di, aborted);
          fold = 1'b1;
        end
        if (!two || fold) p1 = p0;
        last_p1 = p1;
        it = add_item(ITEM_CHUNK, di, 1, longint'(d.app_ptr) + longint'(i) * 4 * dim,
                      n * 4 * dim / 32, 1'b0, 0, p0, aborted);
        kc = '0;
        kc.qid = qid_t'(qid);
        kc.aborted = aborted;
        kc.tokens_m1 = 3'(n - 1);
        kc.pos = pos_t'(pos);
        kc.d128 = d.flags[0];
        kc.fp8 = fp8;
        kc.int4 = int4;
        kc.kv_base = d.kv_base;
        kc.scale_base = d.scale_base;
        kc.page0 = page_t'(p0);
        kc.page1 = page_t'(p1);
        ek.item = it;
        ek.c = kc;
        exp_kvapp.push_back(ek);
        if (!aborted) begin
          for (int t = 0; t < n; t++) begin
            longint p;
            p = ((pos + t) / 16 == pos / 16) ? p0 : p1;
            app_total[p] = (app_total.exists(p) ? app_total[p] : 0) + 1;
            if (p == descs[di].hold_phys) held++;
          end
        end
      end

      // Tiles. A tile not started by the abort is skipped, and a started one closes at
      // its next K step with empty slots.
      tq = 16 / g;
      tiles = (int'(d.q_count) + tq - 1) / tq;
      for (int k = 0; k < tiles; k++) begin
        int nt, rows, first_row, q0, q1, npages, first_page;
        longint p_first, p_last, t_lo, t_hi;
        bit full, qbuf, half, empty;
        exp_qload_t eq;
        longint phys_list[$];
        int k_items[$];
        int banks[$];

        nt = (int'(d.q_count) - k * tq < tq) ? int'(d.q_count) - k * tq : tq;
        rows = nt * g;
        first_row = k * tq * g;
        p_first = longint'(d.q_pos) + longint'(k * tq);
        p_last = p_first + longint'(nt) - 1;
        t_lo = 0;
        if (d.window != 0) t_lo = p_first - longint'(d.window) + 1;
        if (t_lo < 0) t_lo = 0;
        t_hi = longint'(d.ctx_len) - 1;
        if (d.flags[1] && p_last < t_hi) t_hi = p_last;
        empty = t_lo > t_hi;
        first_page = int'(t_lo / 16);
        npages = empty ? 0 : int'(t_hi / 16) - first_page + 1;
        for (int i = 0; i < npages; i++) void'(translate(di, first_page + i));
        if (aborted) continue;

        // Q slots
        full  = dim == 128 && rows > 8;
        if (full) begin
          q0 = add_item(ITEM_Q, di, 1, longint'(d.q_ptr) + longint'(first_row) * 2 * dim, 64, 1'b0,
                        0, 0);
          q1 = add_item(
              ITEM_Q,
              di,
              1,
              longint'(d.q_ptr) + longint'(first_row) * 2 * dim + 2048,
              (rows - 8) * 8,
              1'b0,
              0,
              0
          );
        end else begin
          q0 = add_item(
              ITEM_Q,
              di,
              1,
              longint'(d.q_ptr) + longint'(first_row) * 2 * dim,
              rows * 2 * dim / 32,
              1'b0,
              0,
              0
          );
          q1 = q0;
        end
        qbuf = tile_counter[0];
        half = full ? 1'b0 : half_counter[0];
        tile_counter++;
        if (!full) half_counter++;

        eq.item0 = q0;
        eq.item1 = q1;
        eq.c = '0;
        eq.c.rows_m1 = row_t'(rows - 1);
        eq.c.d128 = d.flags[0];
        eq.c.qbuf = qbuf;
        exp_qload.push_back(eq);

        nc = '0;
        nc.qid = qid_t'(qid);
        nc.rows_m1 = row_t'(rows - 1);
        nc.d128 = d.flags[0];
        nc.out_addr = addr_t'(longint'(d.out_ptr) + longint'(first_row) * 2 * dim);
        nc.lse_addr = addr_t'(longint'(d.lse_ptr) + longint'(first_row) * 4);
        nc.acc_half = half;
        nc.acc_full = full;
        nc.no_pages = empty;
        exp_norm.push_back(nc);

        if (empty) begin
          exp_smax_t es;
          es.item = -1;
          es.c = '0;
          es.c.d128 = d.flags[0];
          es.c.fp8 = fp8;
          es.c.bank = page_counter[0];
          es.c.qbuf = qbuf;
          es.c.rows_m1 = row_t'(rows - 1);
          es.c.group = 5'(g);
          es.c.row_pos = pos_t'(p_first);
          es.c.ctx_len = d.ctx_len;
          es.c.window = d.window;
          es.c.causal = d.flags[1];
          es.c.tile_first = 1'b1;
          es.c.tile_last = 1'b1;
          es.c.no_pages = 1'b1;
          exp_smax.push_back(es);
          // mac gets one marker in the same step, naming the Q buffer and no slot
          begin
            exp_mac_t em;
            em.item = -1;
            em.c = '0;
            em.c.d128 = d.flags[0];
            em.c.fp8 = fp8;
            em.c.int4 = int4;
            em.c.rows_m1 = row_t'(rows - 1);
            em.c.qbuf = qbuf;
            em.c.tile_first = 1'b1;
            em.c.tile_last = 1'b1;
            em.c.no_pages = 1'b1;
            exp_mac.push_back(em);
          end
          continue;
        end

        // Pages in consumption order
        for (int i = 0; i <= npages; i++) begin
          if (i < npages) begin
            longint p;
            int it;
            bit closing;
            exp_smax_t es;
            exp_mac_t em;
            p = translate(di, first_page + i);
            closing = aborted;
            if (!aborted && xlat_bad(di, p)) begin
              xlat_abort(di, p, aborted);
              closing = 1'b1;
            end
            if (closing) npages = i + 1;
            phys_list.push_back(p);
            banks.push_back(page_counter % 2);
            page_counter++;
            // An INT4 page reads both sub-scale blocks at D = 64, the K block at D = 128
            it = add_item(
                ITEM_PAGE,
                di,
                2,
                longint'(d.kv_base) + p * longint'(page_bytes),
                int4 ? 32 : 64,
                1'b1,
                longint'(d.scale_base) + longint'(side_bytes) * p,
                p,
                closing,
                k,
                i,
                int4 ? longint'(d.scale_base) + 128 * p + 64 : -1,
                (dim == 64) ? 2 : 1
            );
            k_items.push_back(it);
            es.item = it;
            es.c = '0;
            es.c.d128 = d.flags[0];
            es.c.fp8 = fp8;
            es.c.bank = 1'(banks[i]);
            es.c.qbuf = qbuf;
            es.c.rows_m1 = row_t'(rows - 1);
            es.c.group = 5'(g);
            es.c.row_pos = pos_t'(p_first);
            es.c.key_pos = pos_t'((first_page + i) * 16);
            es.c.ctx_len = d.ctx_len;
            es.c.window = d.window;
            es.c.causal = d.flags[1];
            es.c.tile_first = i == 0;
            es.c.tile_last = i == npages - 1;
            exp_smax.push_back(es);
            em.item = it;
            em.c = '0;
            em.c.qk = 1'b1;
            em.c.d128 = d.flags[0];
            em.c.fp8 = fp8;
            em.c.int4 = int4;
            em.c.rows_m1 = row_t'(rows - 1);
            em.c.qbuf = qbuf;
            em.c.bank = 1'(banks[i]);
            em.c.acc_half = half;
            em.c.acc_full = full;
            em.c.tile_first = i == 0;
            em.c.tile_last = i == npages - 1;
            em.c.release_slot = d.flags[0];
            exp_mac.push_back(em);
            // The cmdq model raises this abort while the next slot request waits, and a
            // waiting request keeps its bursts, so the slot step after that one sees it
            if (k == 0 && i == 2 && dim == 64 && descs[di].abort_mode == ABORT_AT_K1) begin
              aborted = 1'b1;
            end
          end
          if (i >= 1) begin
            int j, it;
            exp_mac_t em;
            j = i - 1;
            if (dim == 128) begin
              it = add_item(
                  ITEM_V,
                  di,
                  1,
                  longint'(d.kv_base) + phys_list[j] * longint'(page_bytes) +
                      longint'(page_bytes / 2),
                  int4 ? 32 : 64,
                  1'b0,
                  0,
                  phys_list[j],
                  aborted,
                  k,
                  j,
                  int4 ? longint'(d.scale_base) + 128 * phys_list[j] + 96 : -1,
                  1
              );
              exp_vslot.push_back('{it, k_items[j]});
              if (k == 0 && i == 1 && descs[di].abort_mode == ABORT_AT_K1) aborted = 1'b1;
            end else begin
              it = k_items[j];
            end
            em.item = it;
            em.c = '0;
            em.c.qk = 1'b0;
            em.c.d128 = d.flags[0];
            em.c.fp8 = fp8;
            em.c.int4 = int4;
            em.c.rows_m1 = row_t'(rows - 1);
            em.c.qbuf = qbuf;
            em.c.bank = 1'(banks[j]);
            em.c.acc_half = half;
            em.c.acc_full = full;
            em.c.tile_first = j == 0;
            em.c.tile_last = j == npages - 1;
            em.c.release_slot = 1'b1;
            exp_mac.push_back(em);
          end
        end
      end
    end

    xlat_end[di] = xlat_qids.size();

    // Descriptor end
    nc = '0;
    nc.desc_end = 1'b1;
    nc.qid = qid_t'(qid);
    exp_norm.push_back(nc);
    begin
      exp_kvapp_t ek;
      kc = '0;
      kc.desc_end = 1'b1;
      kc.qid = qid_t'(qid);
      kc.fp8 = fp8;
      kc.int4 = int4;
      ek.item = -1;
      ek.c = kc;
      exp_kvapp.push_back(ek);
    end
  endfunction

  // Descriptor construction
  function automatic void add_desc(int seq, bit d128, bit causal, int group, int q_count, int q_pos,
                                   int ctx_len, int app_count, int window, bit slow_b = 1'b0,
                                   bit fp8 = 1'b0, bit int4 = 1'b0);
    tb_desc_t t;
    desc_t d;
    d = '0;
    d.seq_id = 16'(seq);
    d.flags = {4'd0, int4, fp8, causal, d128};
    d.group = 8'(group);
    d.q_count = 16'(q_count);
    d.app_count = 16'(app_count);
    d.q_pos = pos_t'(q_pos);
    d.ctx_len = pos_t'(ctx_len);
    d.window = pos_t'(window);
    d.pool_pages = page_t'(POOL_PAGES);
    d.q_ptr = addr_t'(Q_BASE + 32 * longint'(rand_range(0, 100000)));
    d.out_ptr = addr_t'(OUT_BASE + 32 * longint'(rand_range(0, 100000)));
    d.lse_ptr = addr_t'(LSE_BASE + 32 * longint'(rand_range(0, 100000)));
    d.bt_ptr = addr_t'(bt_ptr_of(seq));
    d.kv_base = addr_t'(KV_BASE);
    d.scale_base = addr_t'(SCALE_BASE);
    d.app_ptr = addr_t'(APP_BASE + 32 * longint'(rand_range(0, 100000)));
    t.d = d;
    t.qid = descs.size() % QUEUE_DEPTH;
    t.seq = seq;
    t.slow_b = slow_b;
    t.status = ST_OK;
    t.page_items = 0;
    t.abort_mode = ABORT_NONE;
    t.xlat_aborted = 1'b0;
    t.hold_phys = -1;
    t.release_phys = -1;
    descs.push_back(t);
  endfunction

  function automatic void add_raw(desc_t d);
    tb_desc_t t;
    t.d = d;
    t.qid = descs.size() % QUEUE_DEPTH;
    t.seq = int'(d.seq_id);
    t.slow_b = 1'b0;
    t.status = ST_OK;
    t.page_items = 0;
    t.abort_mode = ABORT_NONE;
    t.xlat_aborted = 1'b0;
    t.hold_phys = -1;
    t.release_phys = -1;
    descs.push_back(t);
  endfunction

  function automatic void build_cases();
    desc_t d;
    int seq_next;

    // DR-1: the second step reads page 1 while the first still appends to it
    add_desc(1, 1'b0, 1'b1, 1, 4, 28, 32, 16, 0, 1'b1);
    add_desc(1, 1'b0, 1'b1, 1, 4, 44, 48, 16, 0, 1'b1);

    // Two steps appending to one page (contexts 17 and 18)
    add_desc(2, 1'b0, 1'b1, 1, 1, 16, 17, 1, 0, 1'b1);
    add_desc(2, 1'b0, 1'b1, 1, 1, 17, 18, 1, 0, 1'b1);
    add_desc(3, 1'b1, 1'b1, 8, 1, 16, 17, 1, 0, 1'b1);
    add_desc(3, 1'b1, 1'b1, 8, 1, 17, 18, 1, 0, 1'b1);

    // Back-to-back one-page decode steps
    for (int i = 0; i < 6; i++) begin
      add_desc(4 + i % 3, i % 2 == 1, 1'b1, (i % 3 == 0) ? 1 : ((i % 3 == 1) ? 8 : 16), 1, 9 + i,
               10 + i, 1, 0);
    end

    // Contexts 1, 16 and 17
    add_desc(7, 1'b0, 1'b0, 1, 1, 0, 1, 1, 0);
    add_desc(8, 1'b1, 1'b1, 16, 1, 15, 16, 0, 0);
    add_desc(9, 1'b0, 1'b1, 8, 2, 15, 17, 2, 0);
    add_desc(10, 1'b1, 1'b0, 1, 16, 0, 17, 17, 0);

    // Windows that leave tiles without pages
    add_desc(11, 1'b0, 1'b0, 1, 32, 0, 10, 0, 3);
    add_desc(12, 1'b1, 1'b1, 16, 3, 100, 40, 0, 4);
    add_desc(13, 1'b0, 1'b1, 2, 20, 60, 80, 0, 20);

    // Mixed head sizes and groups, several tiles and pages
    add_desc(14, 1'b1, 1'b1, 1, 40, 160, 200, 40, 0);
    add_desc(15, 1'b0, 1'b1, 8, 9, 90, 99, 9, 0);
    add_desc(16, 1'b1, 1'b0, 16, 2, 0, 70, 0, 0);
    add_desc(17, 1'b1, 1'b1, 5, 7, 40, 47, 7, 32);
    add_desc(18, 1'b0, 1'b0, 3, 0, 0, 33, 33, 0);

    // Malformed descriptors
    d = '0;
    d.seq_id = 16'd20;
    d.group = 8'd0;
    d.ctx_len = 32'd10;
    d.q_count = 16'd1;
    add_raw(d);
    d.group = 8'd1;
    d.flags = 8'h08;
    d.scale_base = 40'h40;
    add_raw(d);
    d.flags = 8'h09;
    d.scale_base = 40'h1_0000_00c0;
    add_raw(d);
    d.scale_base = '0;
    d.flags = 8'h0c;
    add_raw(d);
    d.flags = 8'h25;
    add_raw(d);
    d.flags = 8'h80;
    add_raw(d);
    d.flags   = 8'h00;
    d.kv_base = 40'h1000_0800;
    add_raw(d);
    d.kv_base   = '0;
    d.app_count = 16'd11;
    add_raw(d);
    d.app_count = 16'd0;
    d.ctx_len   = 32'd40000;
    add_raw(d);

    // FP8 pages: a long D = 128 decode that keeps several V slots in flight to smax, a
    // D = 64 tile with appends, and a D = 128 tile with appends and a tile without pages
    add_desc(62, 1'b1, 1'b1, 8, 1, 399, 400, 0, 0, 1'b0, 1'b1);
    add_desc(63, 1'b0, 1'b1, 4, 6, 34, 40, 6, 0, 1'b0, 1'b1);
    add_desc(64, 1'b1, 1'b1, 2, 10, 36, 38, 5, 6, 1'b0, 1'b1);

    // Reads run ahead of a parked one: page 1 of the first waits for its own append while
    // the second, of another sequence, reads six pages
    add_desc(60, 1'b0, 1'b1, 1, 1, 16, 17, 1, 0, 1'b1);
    add_desc(61, 1'b0, 1'b1, 1, 1, 95, 96, 0, 0);

    // Block-table entries at the pool limit. The first descriptor's second page is out of
    // range, so its tile closes there with PAGE_RANGE. The second reads the last page of
    // its pool normally.
    void'(phys_of(21, 0));
    bt_word[bt_ptr_of(21)+4] = POOL_PAGES;
    bt_first_desc[bt_ptr_of(21)+4] = 0;
    seq_phys[21][1] = POOL_PAGES;
    add_desc(21, 1'b0, 1'b1, 1, 1, 31, 32, 0, 0);
    add_desc(22, 1'b1, 1'b1, 8, 1, 5, 6, 0, 0);
    descs[descs.size()-1].d.pool_pages = page_t'(phys_of(22, 0) + 1);

    // Appends that open an out-of-range page: the second page of a two-page chunk, and the
    // first page of a chunk. Neither writes anything, and both tiles are skipped.
    void'(phys_of(23, 0));
    bt_word[bt_ptr_of(23)+4] = POOL_PAGES + 5;
    bt_first_desc[bt_ptr_of(23)+4] = 0;
    seq_phys[23][1] = POOL_PAGES + 5;
    add_desc(23, 1'b0, 1'b1, 1, 1, 19, 20, 6, 0);
    void'(phys_of(24, 0));
    void'(phys_of(24, 1));
    bt_word[bt_ptr_of(24)+8] = POOL_PAGES + 7;
    bt_first_desc[bt_ptr_of(24)+8] = 0;
    seq_phys[24][2] = POOL_PAGES + 7;
    add_desc(24, 1'b1, 1'b1, 1, 1, 39, 40, 3, 0);

    // Appends whose block table repeats a page. Two logical pages in a row on one page abort
    // at the chunk that opens the second, or fold a two-page chunk (D = 128 from position 14).
    map_pages(70, '{-1, 0});
    add_desc(70, 1'b0, 1'b1, 1, 1, 31, 32, 32, 0);
    map_pages(71, '{-1, 0});
    add_desc(71, 1'b1, 1'b1, 8, 1, 19, 20, 6, 0);

    // The first event in page order wins: a repeat before an out-of-range page gives
    // PAGE_ALIAS, and an out-of-range page before its repeat gives PAGE_RANGE
    map_pages(72, '{-1, 0, -2});
    add_desc(72, 1'b0, 1'b1, 1, 1, 47, 48, 48, 0);
    map_pages(73, '{-1, -2, 1});
    add_desc(73, 1'b0, 1'b1, 1, 1, 47, 48, 48, 0);

    // A page that comes back after another one shares its table entry. Here it never holds
    // more than 16 tokens, so both logical pages are written into it and read back.
    map_pages(74, '{-1, -1, 0});
    add_desc(74, 1'b0, 1'b1, 1, 1, 46, 47, 32, 0);

    // The same with the entry full: B responses to the page are held, so its entry sits at
    // 64 when the page comes back. The add is turned away at the chunk that opens it, or at
    // the second page of a chunk, which then folds onto an entry that must drain first.
    map_pages(75, '{-1, -1, 0});
    add_desc(75, 1'b0, 1'b1, 1, 1, 47, 48, 48, 0);
    descs[descs.size()-1].hold_phys = seq_phys[75][0];
    map_pages(76, '{-1, -1, -1, 1});
    add_desc(76, 1'b0, 1'b1, 1, 1, 63, 64, 63, 0, 1'b1);
    descs[descs.size()-1].hold_phys = seq_phys[76][1];

    // Two pages 2^28 apart at D = 64 are 512 GB apart in memory and take two table entries.
    // B responses to the first page are held until every write to the second has gone out,
    // so its entry sits at 64 while the second page is appended.
    begin
      longint low_page;
      low_page = phys_of(77, 0);
      seq_phys[77][1] = low_page + 64'h1000_0000;
      phys_used[seq_phys[77][1]] = 1'b1;
      bt_word[bt_ptr_of(77)+4] = seq_phys[77][1];
      bt_first_desc[bt_ptr_of(77)+4] = 0;
      add_desc(77, 1'b0, 1'b1, 1, 1, 31, 32, 32, 0);
      descs[descs.size()-1].d.pool_pages = page_t'(64'h1000_0000 + 20001);
      descs[descs.size()-1].hold_phys = low_page;
      descs[descs.size()-1].release_phys = seq_phys[77][1];
    end

    // A translation marked skip closes the tile at page 1 without a report
    add_desc(25, 1'b1, 1'b1, 8, 1, 40, 41, 0, 0);
    skip_phys = phys_of(25, 1);

    // Abort while page 1 is being read: the next K step closes the tile
    add_desc(26, 1'b0, 1'b1, 1, 1, 95, 96, 0, 0);
    descs[descs.size()-1].abort_mode = ABORT_AT_K1;
    add_desc(27, 1'b1, 1'b1, 8, 1, 95, 96, 0, 0);
    descs[descs.size()-1].abort_mode = ABORT_AT_K1;
    add_desc(65, 1'b1, 1'b1, 8, 1, 95, 96, 0, 0, 1'b0, 1'b1);
    descs[descs.size()-1].abort_mode = ABORT_AT_K1;

    // Abort of an append-only descriptor after its second chunk is pushed, with the
    // first chunk's responses slow, so the withdraw meets a B response to the same entry
    add_desc(28, 1'b0, 1'b0, 1, 0, 0, 12, 12, 0, 1'b1);
    descs[descs.size()-1].abort_mode = ABORT_AT_CHUNK1;

    // Abort after the last K step, while that page is parked on its own append
    add_desc(29, 1'b0, 1'b1, 1, 1, 95, 96, 1, 0, 1'b1);
    descs[descs.size()-1].abort_mode = ABORT_AT_LAST_K;

    // The host grows a block table between two steps on one queue entry. The first step
    // reads a beat whose entry for page 2 is not written yet. The steps in between have no
    // work at all, so the line would survive if retire did not drop it.
    add_desc(40, 1'b0, 1'b1, 1, 1, 16, 17, 0, 0);
    for (int i = 0; i < QUEUE_DEPTH - 1; i++) add_desc(44, i % 2 == 1, 1'b0, 4, 0, 0, 5, 0, 0);
    add_desc(40, 1'b0, 1'b1, 1, 1, 39, 40, 0, 0);

    // Random steps over a few sequences, with a few long contexts
    seq_next = 30;
    for (int i = 0; i < 60; i++) begin
      int seq, ctx, app, qc, g, win, qpos;
      bit d128, causal;
      if (i == 30) add_desc(41, 1'b0, 1'b1, 1, 2, 1398, 1400, 0, 0);
      if (i == 40) add_desc(42, 1'b1, 1'b1, 8, 1, 1099, 1100, 3, 0);
      if (i == 50) add_desc(43, 1'b1, 1'b0, 16, 1, 1000, 1200, 0, 700);
      seq = seq_next + rand_range(0, 5);
      d128 = chance(50);
      causal = chance(70);
      g = (rand_range(0, 3) == 0) ? rand_range(1, 16) : ((rand_range(0, 1) == 0) ? 1 : 8);
      ctx = chance(30) ? rand_range(1, 20) : rand_range(1, 300);
      app = chance(40) ? rand_range(0, (ctx < 40) ? ctx : 40) : 0;
      qc = chance(10) ? 0 : rand_range(1, chance(70) ? 4 : 40);
      qpos = ctx - qc + rand_range(-3, 3);
      if (qpos < 0) qpos = 0;
      win = chance(25) ? rand_range(1, 64) : 0;
      add_desc(seq, d128, causal, g, qc, qpos, ctx, app, win, chance(10), chance(50));
    end

    // INT4 pages. Sixteen tokens of one page in two chunks at D = 64 and four at D = 128,
    // with slow B responses, fill an entry to 96.
    add_desc(80, 1'b0, 1'b1, 1, 4, 12, 16, 16, 0, 1'b1, 1'b0, 1'b1);
    add_desc(81, 1'b1, 1'b1, 8, 2, 14, 16, 16, 0, 1'b1, 1'b0, 1'b1);

    // One-token INT4 decode appends read back at once, with slow B responses
    add_desc(82, 1'b0, 1'b1, 1, 1, 16, 17, 1, 0, 1'b1, 1'b0, 1'b1);
    add_desc(82, 1'b0, 1'b1, 1, 1, 17, 18, 1, 0, 1'b1, 1'b0, 1'b1);
    add_desc(83, 1'b1, 1'b1, 8, 1, 16, 17, 1, 0, 1'b1, 1'b0, 1'b1);
    add_desc(83, 1'b1, 1'b1, 8, 1, 17, 18, 1, 0, 1'b1, 1'b0, 1'b1);

    // An INT4 page that comes back with its entry at 96 is turned away at the chunk that
    // opens it, or at the second page of a chunk, which then folds
    map_pages(84, '{-1, -1, 0});
    add_desc(84, 1'b0, 1'b1, 1, 1, 47, 48, 48, 0, 1'b0, 1'b0, 1'b1);
    descs[descs.size()-1].hold_phys = seq_phys[84][0];
    map_pages(85, '{-1, -1, -1, 1});
    add_desc(85, 1'b0, 1'b1, 1, 1, 63, 64, 63, 0, 1'b1, 1'b0, 1'b1);
    descs[descs.size()-1].hold_phys = seq_phys[85][1];

    // INT4 pages apart only above the INT8 key: 2^29 at D = 64 and 2^28 at D = 128. The
    // first page's B responses are held until all 96 writes to the second have gone out.
    for (int i = 0; i < 2; i++) begin
      longint low_page, high_page;
      int seq;
      seq = 86 + i;
      low_page = phys_of(seq, 0);
      high_page = low_page + ((i == 0) ? 64'h2000_0000 : 64'h1000_0000);
      seq_phys[seq][1] = high_page;
      phys_used[high_page] = 1'b1;
      bt_word[bt_ptr_of(seq)+4] = high_page;
      bt_first_desc[bt_ptr_of(seq)+4] = 0;
      add_desc(seq, i == 1, 1'b1, (i == 0) ? 1 : 8, 1, 31, 32, 32, 0, 1'b0, 1'b0, 1'b1);
      descs[descs.size()-1].d.pool_pages = page_t'(64'h2000_0000 + 20001);
      descs[descs.size()-1].hold_phys = low_page;
      descs[descs.size()-1].release_phys = high_page;
    end

    // INT4 aborts: an append-only descriptor after its second chunk, which withdraws six
    // per token, and a page read cut off after two of its bursts
    add_desc(88, 1'b0, 1'b0, 1, 0, 0, 12, 12, 0, 1'b1, 1'b0, 1'b1);
    descs[descs.size()-1].abort_mode = ABORT_AT_CHUNK1;
    add_desc(89, 1'b0, 1'b1, 1, 1, 95, 96, 0, 0, 1'b0, 1'b0, 1'b1);
    descs[descs.size()-1].abort_mode = ABORT_AT_K1;
    add_desc(90, 1'b1, 1'b1, 8, 1, 95, 96, 0, 0, 1'b0, 1'b0, 1'b1);
    descs[descs.size()-1].abort_mode = ABORT_AT_K1;

    // An INT8 side table 64 bytes off a 128-byte line stays well-formed
    add_desc(91, 1'b1, 1'b1, 8, 1, 40, 41, 1, 0);
    descs[descs.size()-1].d.scale_base = addr_t'(SCALE_BASE + 64);

    // Random steps with INT4, INT8 and FP8 descriptors in flight together
    seq_next = 92;
    for (int i = 0; i < 30; i++) begin
      int seq, ctx, app, qc, g, win, qpos, format;
      bit d128, causal;
      seq = seq_next + rand_range(0, 4);
      d128 = chance(50);
      causal = chance(70);
      g = (rand_range(0, 3) == 0) ? rand_range(1, 16) : ((rand_range(0, 1) == 0) ? 1 : 8);
      ctx = chance(30) ? rand_range(1, 20) : rand_range(1, 300);
      app = chance(40) ? rand_range(0, (ctx < 40) ? ctx : 40) : 0;
      qc = chance(10) ? 0 : rand_range(1, chance(70) ? 4 : 40);
      qpos = ctx - qc + rand_range(-3, 3);
      if (qpos < 0) qpos = 0;
      win = chance(25) ? rand_range(1, 64) : 0;
      format = chance(60) ? 2 : rand_range(0, 1);
      add_desc(seq, d128, causal, g, qc, qpos, ctx, app, win, chance(10), format == 1, format == 2);
    end
  endfunction

  // cmdq model
  int fetch_idx = 0;
  int offer_idx = 0;
  int head_idx = 0;
  bit norm_done[MAX_DESCS];
  bit kvapp_done[MAX_DESCS];
  bit status_seen[MAX_DESCS];
  status_e status_got[MAX_DESCS];
  int entry_desc[QUEUE_DEPTH];

  // kvbuf model
  bit slot_busy[SLOTS];
  int slot_users[SLOTS];
  int slot_item[SLOTS];
  int slot_bursts[SLOTS];
  int slot_done[SLOTS];
  bit vslot_read[SLOTS];
  int alloc_count = 0;
  int item_slot[$];
  int item_issued[$];
  bit [63:0] item_words[$];
  bit item_scale[$];
  bit item_sub[$];
  int item_returned[$];
  bit item_cancel[$];
  int page_open[MAX_DESCS];
  int items_open[MAX_DESCS];

  // cmdq abort model, and the grant hold that pins where a raised abort is seen
  bit abort_r[QUEUE_DEPTH];
  int abort_item = -1;
  int grant_hold = 0;
  bit req_pending = 1'b0;
  logic [QUEUE_DEPTH-1:0] abort_before = '0;

  // rdma model
  rd_flight_t flights[$];
  int rd_outstanding[QUEUE_DEPTH];
  int sched_requests = 0;
  longint jobs_pages = 0;
  longint xlats_taken = 0;

  // Coverage of the cases the test is meant to reach
  int cov_read_after_append = 0;
  int cov_hazard_wait = 0;
  int cov_walk_split = 0;
  int cov_two_page_chunk = 0;
  int cov_two_q_slots = 0;
  int cov_no_pages = 0;
  int cov_page_range = 0;
  int cov_page_alias = 0;
  int cov_alias_first = 0;
  int cov_alias_second = 0;
  int cov_backstop = 0;
  int cov_backstop_second = 0;
  int cov_fold_wait = 0;
  int cov_war_wait = 0;
  int cov_parked = 0;
  int cov_pass_other = 0;
  int cov_pass_same = 0;
  int cov_append_while_parked = 0;
  int cov_cancel_partial = 0;
  int cov_cancel_parked = 0;
  int cov_closing = 0;
  int cov_withdraw = 0;
  int cov_withdraw_with_b = 0;
  int cov_key_split = 0;
  int cov_fp8_pages = 0;
  int cov_int4_pages = 0;
  int cov_int4_sub = 0;
  int cov_int4_full = 0;
  int cov_int4_key_split = 0;
  int cov_int4_withdraw = 0;
  int cov_vslot_wait = 0;
  int cov_vslot_depth = 0;
  int cov_vslot_closing = 0;

  // Consumer models
  use_t qload_use[$];
  use_t mac_use[$];
  use_t smax_use[$];
  write_t writes[$];
  bresp_t bresps[$];
  int wr_pending[QUEUE_DEPTH];
  int token_writes[string];
  int page_writes[longint];
  longint last_b_due = 0;
  int kvapp_wait = 0;
  kvapp_cmd_t kvapp_cur;
  bit kvapp_active = 1'b0;
  withdraw_t withdraws[$];

  // Write bursts of one appended token
  function automatic int token_writes_of(bit int4);
    return int4 ? 6 : 4;
  endfunction

  function automatic bit slot_ready(int slot);
    return slot_busy[slot] && slot_done[slot] == slot_bursts[slot];
  endfunction

  task automatic release_slot(int slot, string who);
    if (!slot_busy[slot] || slot_users[slot] == 0) begin
      fail($sformatf("%s releases slot %0d that is not held", who, slot));
      return;
    end
    slot_users[slot]--;
    if (slot_users[slot] == 0) slot_busy[slot] = 1'b0;
  endtask

  // Runs one consumer queue: wait for its slots, wait a little, release them in order
  task automatic run_uses(ref use_t q[$], input string who);
    if (q.size() == 0) return;
    if (q[0].slot0 >= 0 && !slot_ready(q[0].slot0)) return;
    if (q[0].slot1 >= 0 && !slot_ready(q[0].slot1)) return;
    if (q[0].vslot == -2) return;
    if (q[0].vslot_ready && !slot_ready(q[0].vslot)) return;
    if (q[0].after_smax && !vslot_read[q[0].slot0]) return;
    if (q[0].delay > 0) begin
      q[0].delay--;
      return;
    end
    if (q[0].release0) release_slot(q[0].slot0, who);
    if (q[0].release1) release_slot(q[0].slot1, who);
    if (q[0].vslot >= 0) vslot_read[q[0].vslot] = 1'b1;
    void'(q.pop_front());
  endtask

  function automatic bit older_in_queue(int e, int q);
    return ((e - head_idx) % QUEUE_DEPTH + QUEUE_DEPTH) % QUEUE_DEPTH <
        ((q - head_idx) % QUEUE_DEPTH + QUEUE_DEPTH) % QUEUE_DEPTH;
  endfunction

  // Request checks
  task automatic check_sched_request(rd_req_t r);
    int slot, it;
    longint addr;
    addr = longint'(r.addr);
    if (addr % 32 != 0) fail($sformatf("read at %h not 32-byte aligned", addr));
    if ((addr % 4096) / 32 + longint'(r.len) >= 128)
      fail($sformatf("read at %h crosses 4 KB", addr));
    slot = int'(r.dest_index);
    if (slot >= SLOTS || !slot_busy[slot]) begin
      fail($sformatf("read for slot %0d that is not allocated", slot));
      return;
    end
    it = slot_item[slot];
    if (int'(r.qid) != descs[items[it].desc].qid) fail("read carries the wrong qid");
    if (items[it].zero || item_cancel[it]) fail($sformatf("read for empty or cancelled item %0d", it));
    // An abort may take one cycle to reach the burst stage. From the second cycle of the
    // flag on, only a burst that was already waiting may start.
    if (i_abort[r.qid] && abort_before[r.qid] && !req_pending)
      fail($sformatf("burst of item %0d started after its abort", it));
    for (int j = 0; j < it; j++) begin
      if (waiting_read(j)) begin
        if (descs[items[j].desc].seq != descs[items[it].desc].seq) cov_pass_other++;
        else cov_pass_same++;
        break;
      end
    end
    item_issued[it]++;
    if (item_issued[it] > slot_bursts[slot])
      fail($sformatf("item %0d: more bursts than allocated", it));
    if (r.dest == DEST_SLOT && items[it].sub && int'(r.dest_word) >= 32) begin
      if (addr != items[it].sub_addr || int'(r.len) != items[it].sub_beats - 1 ||
          int'(r.dest_word) != 32 || item_sub[it]) begin
        fail($sformatf("item %0d: bad sub-scale read %h len %0d word %0d, expected %h len %0d",
                       it, addr, r.len, r.dest_word, items[it].sub_addr, items[it].sub_beats - 1));
      end
      item_sub[it] = 1'b1;
      cov_int4_sub++;
    end else if (r.dest == DEST_SLOT) begin
      longint off;
      off = addr - items[it].base;
      if (off != 32 * longint'(r.dest_word)) begin
        fail($sformatf(
             "item %0d kind %0d: read %h for word %0d, item base %h",
             it,
             items[it].kind,
             addr,
             r.dest_word,
             items[it].base
             ));
      end
      if (int'(r.dest_word) + int'(r.len) >= items[it].beats) begin
        fail($sformatf("item %0d: read beyond its %0d beats", it, items[it].beats));
      end
      for (int w = int'(r.dest_word); w <= int'(r.dest_word) + int'(r.len) && w < 64; w++) begin
        if (item_words[it][w]) fail($sformatf("item %0d: word %0d read twice", it, w));
        item_words[it][w] = 1'b1;
      end
    end else if (r.dest == DEST_SCALE) begin
      if (!items[it].scale || addr != items[it].scale_addr || r.len != 1 ||
          int'(r.dest_word) != 2 * slot || item_scale[it]) begin
        fail($sformatf("item %0d: bad scale read %h len %0d word %0d", it, addr, r.len, r.dest_word
             ));
      end
      item_scale[it] = 1'b1;
    end else begin
      fail("scheduler read with a walk or descriptor destination");
    end

    // Append before read: every earlier append to this page has its B
    if (items[it].kind == ITEM_PAGE || items[it].kind == ITEM_V) begin
      int done;
      done = app_done.exists(items[it].phys) ? app_done[items[it].phys] : 0;
      if (items[it].required != 0) cov_read_after_append++;
      if (done < items[it].required) begin
        fail($sformatf(
             "page %0d read with %0d of %0d appends acknowledged",
             items[it].phys,
             done,
             items[it].required
             ));
      end
    end
  endtask

  task automatic check_walk_request(rd_req_t r);
    int di;
    longint first_beat, last_beat, limit;
    di = entry_desc[r.qid];
    first_beat = longint'(r.addr) / 32;
    last_beat = first_beat + longint'(r.len);
    limit = (longint'(descs[di].d.bt_ptr) + 4 * ((longint'(descs[di].d.ctx_len) - 1) / 16)) / 32;
    if (r.dest != DEST_WALK || r.dest_index > 3 || r.dest_word > 1) fail("bad walk request fields");
    if (longint'(r.addr) % 32 != 0 || (longint'(r.addr) % 4096) / 32 + longint'(r.len) >= 128) begin
      fail($sformatf("walk read at %h misaligned or across 4 KB", r.addr));
    end
    if (r.addr[11:5] == 7'h7f && r.dest_word == 0) cov_walk_split++;
    if (first_beat < longint'(descs[di].d.bt_ptr) / 32 || last_beat > limit) begin
      fail($sformatf("walk read at %h outside the block table of descriptor %0d", r.addr, di));
    end
  endtask

  // Command checks
  task automatic check_qload(qload_cmd_t c);
    exp_qload_t e;
    if (exp_qload.size() == 0) begin
      fail("unexpected qload command");
      return;
    end
    e = exp_qload.pop_front();
    e.c.slot0 = slot_t'(item_slot[e.item0]);
    e.c.slot1 = slot_t'(item_slot[e.item1]);
    if (c != e.c) fail($sformatf("qload command %p, expected %p", c, e.c));
    if (e.item1 != e.item0) cov_two_q_slots++;
    qload_use.push_back('{int'(c.slot0), (e.item1 != e.item0) ? int'(c.slot1) : -1, 1'b1,
                        e.item1 != e.item0, rand_range(0, consumer_delay), -1, 1'b0, 1'b0});
  endtask

  task automatic check_mac(mac_cmd_t c);
    exp_mac_t e;
    if (exp_mac.size() == 0) begin
      fail("unexpected mac command");
      return;
    end
    e = exp_mac.pop_front();
    if (e.item >= 0) e.c.slot = slot_t'(item_slot[e.item]);
    if (c != e.c) fail($sformatf("mac command %p, expected %p", c, e.c));
    if (c.int4 && !c.no_pages) cov_int4_pages++;
    if (!c.no_pages)
      mac_use.push_back('{int'(c.slot), -1, c.release_slot, 1'b0, rand_range(0, consumer_delay), -1,
                          1'b0, c.d128 && !c.qk});
  endtask

  task automatic check_smax(smax_cmd_t c);
    exp_smax_t e;
    if (exp_smax.size() == 0) begin
      fail("unexpected smax command");
      return;
    end
    e = exp_smax.pop_front();
    if (e.item >= 0) e.c.k_slot = slot_t'(item_slot[e.item]);
    else e.c.k_slot = c.k_slot;
    if (c != e.c) fail($sformatf("smax command %p, expected %p", c, e.c));
    if (c.no_pages) cov_no_pages++;
    if (!c.no_pages)
      smax_use.push_back('{int'(c.k_slot), -1, 1'b1, 1'b0, rand_range(0, consumer_delay),
                           c.d128 ? -2 : -1, c.d128 && c.fp8, 1'b0});
    if (c.fp8) cov_fp8_pages += !c.no_pages;
  endtask

  // smax pops a V slot only for the page it works on, which is the oldest page command
  // still without one
  task automatic check_vslot(slot_t v);
    exp_vslot_t e;
    if (exp_vslot.size() == 0) begin
      fail("unexpected V slot to smax");
      return;
    end
    e = exp_vslot.pop_front();
    if (int'(v) != item_slot[e.v_item]) begin
      fail($sformatf("V slot %0d to smax, expected %0d of item %0d", v, item_slot[e.v_item],
                     e.v_item));
    end
    if (smax_use.size() == 0 || smax_use[0].vslot != -2) begin
      fail("V slot to smax with no page waiting for it");
      return;
    end
    if (smax_use[0].slot0 != item_slot[e.k_item]) begin
      fail($sformatf("V slot of item %0d given to the page in K slot %0d, expected item %0d",
                     e.v_item, smax_use[0].slot0, e.k_item));
    end
    smax_use[0].vslot = int'(v);
    if (items[e.v_item].zero) cov_vslot_closing++;
  endtask

  task automatic check_norm(norm_cmd_t c);
    norm_cmd_t e;
    if (exp_norm.size() == 0) begin
      fail("unexpected norm command");
      return;
    end
    e = exp_norm.pop_front();
    if (c != e) fail($sformatf("norm command %p, expected %p", c, e));
    if (c.desc_end) norm_done[entry_desc[c.qid]] = 1'b1;
  endtask

  // kvapp model: read the chunk slot, then four writes per token with the page's tag
  task automatic check_kvapp(kvapp_cmd_t c);
    exp_kvapp_t e;
    if (exp_kvapp.size() == 0) begin
      fail("unexpected kvapp command");
      return;
    end
    e = exp_kvapp.pop_front();
    if (e.item >= 0) e.c.slot = slot_t'(item_slot[e.item]);
    e.c.tag0 = c.tag0;
    e.c.tag1 = c.tag1;
    if (c != e.c) fail($sformatf("kvapp command %p, expected %p", c, e.c));
    if (!c.desc_end && c.page0 == c.page1 && c.tag0 != c.tag1) fail("one page with two tags");
    if (!c.desc_end && c.page0 != c.page1) cov_two_page_chunk++;
    if (!c.desc_end && descs[entry_desc[c.qid]].abort_mode == ABORT_AT_CHUNK1 &&
        c.pos != pos_t'(int'(descs[entry_desc[c.qid]].d.ctx_len) - int'(descs[entry_desc[c.qid]].d.app_count))) begin
      abort_r[c.qid] = 1'b1;
    end
    kvapp_cur = c;
    kvapp_active = 1'b1;
    kvapp_wait = rand_range(0, consumer_delay);
  endtask

  task automatic run_kvapp();
    if (!kvapp_active) return;
    if (kvapp_cur.desc_end) begin
      write_t w;
      w = '{1'b1, entry_desc[kvapp_cur.qid], int'(kvapp_cur.qid), 0, 0, 0};
      writes.push_back(w);
      kvapp_active = 1'b0;
      return;
    end
    if (!slot_ready(int'(kvapp_cur.slot))) return;
    if (kvapp_wait > 0) begin
      kvapp_wait--;
      return;
    end
    release_slot(int'(kvapp_cur.slot), "kvapp");

    // An aborted chunk writes nothing and gives its counts back per tag
    if (kvapp_cur.aborted || abort_r[kvapp_cur.qid]) begin
      int first_tokens;
      first_tokens = 16 - int'(kvapp_cur.pos) % 16;
      if (first_tokens > int'(kvapp_cur.tokens_m1) + 1) first_tokens = int'(kvapp_cur.tokens_m1) + 1;
      withdraws.push_back('{int'(kvapp_cur.qid), int'(kvapp_cur.tag0),
                            token_writes_of(kvapp_cur.int4) * first_tokens, 1000});
      if (first_tokens < int'(kvapp_cur.tokens_m1) + 1) begin
        withdraws.push_back('{int'(kvapp_cur.qid), int'(kvapp_cur.tag1),
                              token_writes_of(kvapp_cur.int4) *
                              (int'(kvapp_cur.tokens_m1) + 1 - first_tokens), 1000});
      end
      if (kvapp_cur.int4) cov_int4_withdraw++;
      kvapp_active = 1'b0;
      return;
    end
    for (int t = 0; t <= int'(kvapp_cur.tokens_m1); t++) begin
      int pos;
      bit second;
      pos = int'(kvapp_cur.pos) + t;
      second = pos / 16 != int'(kvapp_cur.pos) / 16;
      for (int k = 0; k < token_writes_of(kvapp_cur.int4); k++) begin
        write_t w;
        w.last  = 1'b0;
        w.desc  = entry_desc[kvapp_cur.qid];
        w.qid   = int'(kvapp_cur.qid);
        w.tag   = second ? int'(kvapp_cur.tag1) : int'(kvapp_cur.tag0);
        w.phys  = second ? longint'(kvapp_cur.page1) : longint'(kvapp_cur.page0);
        w.token = pos;
        writes.push_back(w);
      end
    end
    kvapp_active = 1'b0;
  endtask

  // Issue one kvapp write a cycle, each waiting for the older reads of its sequence
  task automatic run_writes();
    write_t w;
    if (writes.size() == 0) return;
    w = writes[0];
    if (w.last) begin
      bit withdrawing;
      withdrawing = 1'b0;
      foreach (withdraws[i]) if (withdraws[i].qid == w.qid) withdrawing = 1'b1;
      if (wr_pending[w.qid] == 0 && !withdrawing) begin
        kvapp_done[w.desc] = 1'b1;
        void'(writes.pop_front());
      end
      return;
    end
    if (!o_war_clear[w.qid]) begin
      cov_war_wait++;
      return;
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      int de;
      de = entry_desc[e];
      if (i_queue_valid[e] && e != w.qid && older_in_queue(
              e, w.qid
          ) && descs[de].seq == descs[w.desc].seq && (page_open[de] != 0)) begin
        fail($sformatf("append of descriptor %0d overtakes page reads of descriptor %0d", w.desc, de
             ));
      end
    end
    begin
      bresp_t b;
      longint due;
      due = cycle +
          (descs[w.desc].slow_b ? longint'(rand_range(200, 400)) : longint'(rand_range(1, 30)));
      if (due <= last_b_due) due = last_b_due + 1;
      last_b_due = due;
      b = '{due, w.qid, w.tag, w.phys, w.token, w.desc};
      bresps.push_back(b);
      page_writes[w.phys] = (page_writes.exists(w.phys) ? page_writes[w.phys] : 0) + 1;
      wr_pending[w.qid]++;
      void'(writes.pop_front());
    end
  endtask

  // A slot is complete when its bursts, or the bursts left after a cancel, are done
  task automatic item_complete(int it, int slot);
    if (item_issued[it] != slot_bursts[slot]) fail($sformatf("item %0d: burst count", it));
    if (!item_cancel[it] && !items[it].zero) begin
      for (int w = 0; w < items[it].beats; w++) begin
        if (!item_words[it][w]) fail($sformatf("item %0d: word %0d never read", it, w));
      end
      if (items[it].scale && !item_scale[it]) fail($sformatf("item %0d: scale never read", it));
      if (items[it].sub && !item_sub[it]) fail($sformatf("item %0d: sub-scales never read", it));
    end
    if ((items[it].kind == ITEM_PAGE || items[it].kind == ITEM_V) && !items[it].zero)
      page_open[items[it].desc]--;
    items_open[items[it].desc]--;
  endtask

  // A page item allocated whose read has not started while it still waits on appends
  function automatic bit waiting_read(int it);
    int done;
    if (items[it].kind != ITEM_PAGE && items[it].kind != ITEM_V) return 1'b0;
    if (items[it].zero || item_cancel[it] || item_slot[it] < 0 || item_issued[it] != 0) return 1'b0;
    done = app_done.exists(items[it].phys) ? app_done[items[it].phys] : 0;
    return done < items[it].required;
  endfunction

  // Pick the next ready flight at random and return one beat of it
  task automatic run_rdma(output bit beat_walk, output rd_req_t beat_req, output int beat_index,
                          output bit beat_last);
    int ready_idx[$];
    int pick;
    beat_walk  = 1'b0;
    beat_last  = 1'b0;
    beat_index = 0;
    beat_req   = '0;
    foreach (flights[i]) if (flights[i].due <= cycle) ready_idx.push_back(i);
    if (ready_idx.size() == 0) begin
      beat_req.len = '1;
      beat_index   = -1;
      return;
    end
    pick = ready_idx[rand_range(0, ready_idx.size()-1)];
    beat_walk = flights[pick].walk;
    beat_req = flights[pick].req;
    beat_index = flights[pick].beat;
    flights[pick].beat++;
    if (flights[pick].beat > int'(flights[pick].req.len)) begin
      beat_last = 1'b1;
      rd_outstanding[flights[pick].req.qid]--;
      if (!flights[pick].walk) begin
        int slot, it;
        slot = int'(flights[pick].req.dest_index);
        it   = flights[pick].item;
        slot_done[slot]++;
        item_returned[it]++;
        if (slot_done[slot] == slot_bursts[slot]) item_complete(it, slot);
      end
      flights.delete(pick);
    end
  endtask

  // Nothing of a descriptor may be left in the table when it retires. The alias checks are
  // sampled here too, where the step's inputs for the next edge have settled.
  always @(negedge clk) begin
    if (rst_n && u_sched.u_seq.alias_abort) begin
      if (u_sched.u_seq.page_repeat) begin
        if (u_sched.u_seq.want_add) cov_alias_second++;
        else cov_alias_first++;
      end else begin
        if (u_sched.u_seq.want_add) cov_backstop_second++;
        else cov_backstop++;
      end
    end
    if (rst_n && smax_use.size() != 0 && smax_use[0].vslot == -2 && !o_smax_vslot_valid) begin
      cov_vslot_wait++;
    end
    if (rst_n && int'(u_sched.u_vslot_fifo.count_r) > cov_vslot_depth) begin
      cov_vslot_depth = int'(u_sched.u_vslot_fifo.count_r);
    end

    // Every entry still holds a V slot and every entry behind the oldest a K slot, so the
    // FIFO is full only when the pool is
    if (rst_n && u_sched.u_seq.want_vslot && !u_sched.vslot_push_ready) begin
      foreach (slot_busy[i]) begin
        if (!slot_busy[i]) begin
          fail($sformatf("V step held by a full V slot FIFO with slot %0d free", i));
          break;
        end
      end
    end
    if (rst_n && u_sched.u_seq.alias_found && u_sched.u_seq.want_add && u_sched.u_seq.hold &&
        u_sched.u_seq.tag_full) begin
      cov_fold_wait++;
    end
    if (rst_n) begin
      for (int i = 0; i < bmb_sched_pkg::PEND_ENTRIES; i++) begin
        for (int j = 0; j < bmb_sched_pkg::PEND_ENTRIES; j++) begin
          if (u_sched.u_pend.count_r[i] != 0 && u_sched.u_pend.count_r[j] != 0 &&
              u_sched.u_pend.qid_r[i] == u_sched.u_pend.qid_r[j] &&
              (u_sched.u_pend.page_r[i] ^ u_sched.u_pend.page_r[j]) == 30'h1000_0000) begin
            cov_key_split++;
          end
          // Pages apart only above the INT8 key of their head size
          if (u_sched.u_pend.count_r[i] != 0 && u_sched.u_pend.count_r[j] != 0 &&
              u_sched.u_pend.qid_r[i] == u_sched.u_pend.qid_r[j] &&
              u_sched.u_pend.int4_r[i] && u_sched.u_pend.int4_r[j] &&
              (u_sched.u_pend.page_r[i] ^ u_sched.u_pend.page_r[j]) ==
              (descs[entry_desc[u_sched.u_pend.qid_r[i]]].d.flags[0] ? 30'h1000_0000 :
                                                                       30'h2000_0000)) begin
            cov_int4_key_split++;
          end
        end
      end
    end
    if (rst_n) begin
      for (int i = 0; i < bmb_sched_pkg::PEND_ENTRIES; i++) begin
        if (u_sched.u_pend.int4_r[i] && u_sched.u_pend.count_r[i] == 96) cov_int4_full++;
      end
    end
    if (rst_n && i_retire_valid) begin
      for (int i = 0; i < bmb_sched_pkg::PEND_ENTRIES; i++) begin
        if (u_sched.u_pend.count_r[i] != 0 && u_sched.u_pend.qid_r[i] == i_retire_qid) begin
          fail($sformatf("entry %0d retires with %0d left in table entry %0d", i_retire_qid,
                         u_sched.u_pend.count_r[i], i));
        end
      end
    end
  end

  // Main cycle loop
  initial begin
    bit ok;
    int b_next;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 60;
    perf = $test$plusargs("perf");
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    void'(rand32());
    if (perf) begin
      // Decode at D128 and G8 over four 4096-token sequences, latency 150 to 300 cycles,
      // with INT4 pages under +int4
      ready_percent = 100;
      latency_min = 150;
      latency_max = 300;
      consumer_delay = 0;
      for (int i = 0; i < 4; i++) begin
        add_desc(50 + i, 1'b1, 1'b1, 8, 1, 4095, 4096, 0, 0, 1'b0, 1'b0, $test$plusargs("int4"));
      end
    end else begin
      build_cases();
    end
    for (int i = 0; i < descs.size(); i++) begin
      building_desc = i;
      build_expected(i);
    end
    for (int i = 0; i < items.size(); i++) begin
      item_slot.push_back(-1);
      item_issued.push_back(0);
      item_words.push_back('0);
      item_scale.push_back(1'b0);
      item_sub.push_back(1'b0);
      item_returned.push_back(0);
      item_cancel.push_back(1'b0);
    end
    for (int i = 0; i < descs.size(); i++) page_open[i] = descs[i].page_items;
    for (int i = 0; i < items.size(); i++) items_open[items[i].desc]++;
    $display("tb_bmb_sched: seed %0d, %0d descriptors, %0d slot items", seed, descs.size(),
             items.size());

    i_desc_valid = 1'b0;
    i_desc = '0;
    i_queue_valid = '0;
    i_queue_head = '0;
    i_retire_valid = 1'b0;
    i_retire_qid = '0;
    i_alloc_ready = 1'b0;
    i_alloc_slot = '0;
    i_rd_req_ready = 1'b0;
    i_rd_busy = '0;
    i_qload_cmd_ready = 1'b0;
    i_mac_cmd_ready = 1'b0;
    i_smax_cmd_ready = 1'b0;
    i_smax_vslot_ready = 1'b0;
    i_norm_cmd_ready = 1'b0;
    i_kvapp_cmd_ready = 1'b0;
    i_wr_resp_valid = 1'b0;
    i_wr_resp = '0;
    i_abort = '0;
    i_older = '0;
    i_withdraw_valid = 1'b0;
    i_withdraw_tag = '0;
    i_withdraw_count = '0;
    walk_rd_ready = 1'b0;
    walk_beat_valid = 1'b0;
    walk_beat_line = '0;
    walk_beat_word = '0;
    walk_beat_data = '0;
    walk_done_valid = 1'b0;
    walk_done_line = '0;
    walk_done_error = 1'b0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      rd_outstanding[q] = 0;
      wr_pending[q] = 0;
      abort_r[q] = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s]  = 1'b0;
      slot_users[s] = 0;
    end

    xlat_qid_now = '0;
    if (xlat_qids.size() != 0) xlat_qid_now = xlat_qids[0][QID_W-1:0];
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while ((head_idx < descs.size() ||
            exp_mac.size() + exp_smax.size() + exp_vslot.size() + exp_qload.size() != 0) &&
           cycle < WATCHDOG_CYCLES && errors < 20) begin
      @(posedge clk);
      cycle++;

      // Handshakes of the cycle that just ended
      if (i_desc_valid && o_desc_ready) begin
        offer_idx++;
        last_progress = cycle;
      end
      if (o_status_valid) begin
        int di;
        di = entry_desc[o_status_qid];
        if (status_seen[di]) fail($sformatf("second status for descriptor %0d", di));
        status_seen[di] = 1'b1;
        status_got[di]  = o_status;
        if (o_status == ST_PAGE_RANGE) begin
          cov_page_range++;
          abort_r[o_status_qid] = 1'b1;
        end
        if (o_status == ST_PAGE_ALIAS) begin
          cov_page_alias++;
          abort_r[o_status_qid] = 1'b1;
        end
      end

      // Cancels: the count must be the bursts taken, and the rest of the slot is dropped
      if (o_cancel_valid) begin
        int s, it;
        s = int'(o_cancel_slot);
        if (!slot_busy[s]) begin
          fail($sformatf("cancel of free slot %0d", s));
        end else begin
          it = slot_item[s];
          if (int'(o_cancel_bursts) != item_issued[it] || item_issued[it] >= slot_bursts[s]) begin
            fail($sformatf("cancel of item %0d with %0d bursts, %0d issued of %0d", it,
                           o_cancel_bursts, item_issued[it], slot_bursts[s]));
          end
          if (!descs[items[it].desc].xlat_aborted && !abort_r[descs[items[it].desc].qid]) begin
            fail($sformatf("cancel of item %0d of a descriptor that is not aborted", it));
          end
          if (o_cancel_bursts != 0) cov_cancel_partial++;
          else if (waiting_read(it)) cov_cancel_parked++;
          item_cancel[it] = 1'b1;
          slot_bursts[s] = int'(o_cancel_bursts);
          if (slot_done[s] == slot_bursts[s]) item_complete(it, s);
        end
      end
      // The K1 abort goes up after two of its bursts, once the next slot request waits
      if (abort_item >= 0 && item_issued[abort_item] == 2 && o_alloc_valid) begin
        abort_r[descs[items[abort_item].desc].qid] = 1'b1;
        grant_hold = 3;
        abort_item = -1;
      end
      if (o_alloc_valid && i_alloc_ready) begin
        int s, it;
        s  = int'(i_alloc_slot);
        it = alloc_count++;
        if ($test$plusargs("trace"))
          $display(
              "%0d alloc item %0d slot %0d users %0d bursts %0d",
              cycle,
              it,
              s,
              o_alloc_users,
              o_alloc_bursts
          );
        if (slot_busy[s]) fail($sformatf("alloc granted busy slot %0d", s));
        if (it >= items.size()) begin
          fail("more slot allocations than items");
        end else begin
          if (int'(o_alloc_users) != items[it].users) begin
            fail($sformatf(
                 "item %0d kind %0d: %0d users, expected %0d",
                 it,
                 items[it].kind,
                 o_alloc_users,
                 items[it].users
                 ));
          end
          item_slot[it]  = s;
          slot_busy[s]   = 1'b1;
          slot_users[s]  = int'(o_alloc_users);
          slot_item[s]   = it;
          slot_bursts[s] = int'(o_alloc_bursts);
          slot_done[s]   = 0;
          vslot_read[s]  = 1'b0;
          if ((o_alloc_bursts == 0) != items[it].zero) begin
            fail($sformatf("item %0d kind %0d: %0d bursts, expected empty %0d", it,
                           items[it].kind, o_alloc_bursts, items[it].zero));
          end else if (!items[it].zero && int'(o_alloc_bursts) != items[it].bursts) begin
            fail($sformatf("item %0d kind %0d: %0d bursts, expected %0d", it, items[it].kind,
                           o_alloc_bursts, items[it].bursts));
          end
          if (items[it].zero) begin
            if (items[it].kind == ITEM_PAGE) cov_closing++;
            item_complete(it, s);
          end

          // Raise the directed aborts. At K1 the slot grants stop until the abort is seen,
          // so the next K step is the one that closes the tile.
          if (descs[items[it].desc].abort_mode == ABORT_AT_K1 && items[it].kind == ITEM_PAGE &&
              items[it].tile == 0 && items[it].page == 1) begin
            abort_item = it;
            grant_hold = 1000;
          end
          if (descs[items[it].desc].abort_mode == ABORT_AT_LAST_K && items[it].kind == ITEM_PAGE &&
              items[it].required != 0) begin
            abort_r[descs[items[it].desc].qid] = 1'b1;
          end
          if (items[it].kind == ITEM_CHUNK) begin
            for (int j = 0; j < it; j++) begin
              if (waiting_read(j) && items[j].phys == items[it].phys) cov_append_while_parked++;
            end
          end
        end
        last_progress = cycle;
      end
      if (o_rd_req_valid && i_rd_req_ready) begin
        rd_flight_t f;
        check_sched_request(o_rd_req);
        f = '{
            1'b0,
            o_rd_req,
            0,
            cycle + longint'(rand_range(latency_min, latency_max)),
            slot_item[o_rd_req.dest_index[SLOT_W-1:0]]
        };
        flights.push_back(f);
        rd_outstanding[o_rd_req.qid]++;
        sched_requests++;
        if (first_burst_cycle < 0) first_burst_cycle = cycle;
        last_progress = cycle;
      end
      if (walk_rd_valid && walk_rd_ready) begin
        rd_flight_t f;
        check_walk_request(walk_rd_req);
        f = '{1'b1, walk_rd_req, 0, cycle + longint'(rand_range(latency_min, latency_max)), -1};
        flights.push_back(f);
        rd_outstanding[walk_rd_req.qid]++;
      end
      if (job_valid && job_ready) begin
        jobs_pages += longint'(job.last_page) - longint'(job.first_page) + 1;
        if ($test$plusargs("trace"))
          $display("%0d job qid %0d pages %0d..%0d", cycle, job.qid, job.first_page, job.last_page);
      end
      if (xlat_valid && xlat_ready) begin
        if ($test$plusargs("trace"))
          $display("%0d xlat %0d qid %0d page %0d range %0d", cycle, xlats_taken, dut_xlat.qid,
                   dut_xlat.page, dut_xlat.out_of_range);
        xlats_taken++;
      end
      if (xlats_taken < longint'(xlat_qids.size())) begin
        int next_qid;
        next_qid = xlat_qids[xlats_taken];
        xlat_qid_now <= next_qid[QID_W-1:0];
      end
      if (o_qload_cmd_valid && i_qload_cmd_ready) check_qload(o_qload_cmd);
      if (o_mac_cmd_valid && i_mac_cmd_ready) check_mac(o_mac_cmd);
      if (o_smax_cmd_valid && i_smax_cmd_ready) check_smax(o_smax_cmd);
      if (o_smax_vslot_valid && i_smax_vslot_ready) check_vslot(o_smax_vslot);
      if (o_norm_cmd_valid && i_norm_cmd_ready) check_norm(o_norm_cmd);
      if (o_kvapp_cmd_valid && i_kvapp_cmd_ready) check_kvapp(o_kvapp_cmd);
      req_pending = o_rd_req_valid && !i_rd_req_ready;
      abort_before = i_abort;

      // Page segments parked on appends, and cycles a page waits in the park queue
      if (u_sched.seg_push_valid && u_sched.seg_push_park) cov_parked++;
      if (u_sched.u_burst.park_count_r != 0 && !u_sched.u_burst.park_go) cov_hazard_wait++;

      // Consumers and writes
      run_uses(qload_use, "qload");
      run_uses(mac_use, "mac");
      run_uses(smax_use, "smax");
      run_kvapp();
      run_writes();

      // B responses, in order except those to a held page, and withdraws, which wait a
      // while for a B to the same entry
      i_wr_resp_valid <= 1'b0;
      i_withdraw_valid <= 1'b0;
      b_next = -1;
      foreach (bresps[i]) begin
        if (bresps[i].due > cycle) break;
        if (bresps[i].phys != descs[bresps[i].desc].hold_phys || status_seen[bresps[i].desc] ||
            page_writes.exists(descs[bresps[i].desc].release_phys) &&
            page_writes[descs[bresps[i].desc].release_phys] ==
            16 * token_writes_of(descs[bresps[i].desc].d.flags[3:2] == 2)) begin
          b_next = i;
          break;
        end
      end
      if (withdraws.size() != 0) begin
        bit same_b, b_later;
        same_b  = b_next >= 0 && bresps[b_next].tag == withdraws[0].tag;
        b_later = 1'b0;
        foreach (bresps[i]) if (bresps[i].tag == withdraws[0].tag) b_later = 1'b1;
        if (same_b || !b_later || withdraws[0].patience == 0) begin
          // kvapp gives back at most two counts a pulse, a row and its scale
          int part;
          part = withdraws[0].count > 2 ? 2 : withdraws[0].count;
          i_withdraw_valid <= 1'b1;
          i_withdraw_tag <= WR_TAG_W'(withdraws[0].tag);
          i_withdraw_count <= bmb_sched_pkg::WITHDRAW_W'(part);
          cov_withdraw++;
          if (same_b) cov_withdraw_with_b++;
          withdraws[0].count -= part;
          if (withdraws[0].count == 0) void'(withdraws.pop_front());
        end else begin
          withdraws[0].patience--;
        end
      end
      if (b_next >= 0) begin
        bresp_t b;
        string key;
        wr_resp_t r;
        b = bresps[b_next];
        bresps.delete(b_next);
        r = '0;
        r.src = SRC_KVAPP;
        r.qid = qid_t'(b.qid);
        r.tag = WR_TAG_W'(b.tag);
        i_wr_resp_valid <= 1'b1;
        i_wr_resp <= r;
        wr_pending[b.qid]--;
        key = $sformatf("%0d:%0d:%0d", b.desc, b.phys, b.token);
        token_writes[key] = (token_writes.exists(key) ? token_writes[key] : 0) + 1;
        if (token_writes[key] % token_writes_of(descs[b.desc].d.flags[3:2] == 2) == 0) begin
          app_done[b.phys] = (app_done.exists(b.phys) ? app_done[b.phys] : 0) + 1;
        end
        last_progress = cycle;
      end else if (chance(5)) begin
        // A norm response must not touch the table
        wr_resp_t r;
        r = '0;
        r.src = SRC_NORM;
        r.tag = WR_TAG_W'(rand_range(0, 15));
        i_wr_resp_valid <= 1'b1;
        i_wr_resp <= r;
      end

      // R channel, one beat a cycle
      begin
        bit beat_walk, beat_last;
        rd_req_t beat_req;
        int beat_index;
        run_rdma(beat_walk, beat_req, beat_index, beat_last);
        if (beat_index >= 0) begin
          beats_returned++;
          last_beat_cycle = cycle;
        end
        walk_beat_valid <= 1'b0;
        walk_done_valid <= 1'b0;
        if (beat_walk) begin
          logic [AXI_DATA_W-1:0] data;
          longint a;
          a = longint'(beat_req.addr) + 32 * longint'(beat_index);
          for (int k = 0; k < 8; k++) begin
            // Entries the host has not written yet read as plausible but wrong pages
            if (bt_word.exists(a + 4 * k) && bt_first_desc[a+4*k] < fetch_idx) begin
              data[32*k+:32] = 32'(bt_word[a+4*k]);
            end else begin
              data[32*k+:32] = 32'h5000 + 32'(k);
            end
          end
          walk_beat_valid <= 1'b1;
          walk_beat_line  <= beat_req.dest_index[1:0];
          walk_beat_word  <= beat_req.dest_word + word_addr_t'(beat_index);
          walk_beat_data  <= data;
          walk_done_valid <= beat_last;
          walk_done_line  <= beat_req.dest_index[1:0];
          walk_done_error <= 1'b0;
        end
      end
      for (int q = 0; q < QUEUE_DEPTH; q++) i_rd_busy[q] <= rd_outstanding[q] != 0;

      // Retire the head descriptor once all its traffic is back. Outputs depend on every
      // read of the descriptor, so norm cannot finish before they have all returned.
      i_retire_valid <= 1'b0;
      if (head_idx < fetch_idx && head_idx < offer_idx && norm_done[head_idx] &&
          items_open[head_idx] == 0 &&
          kvapp_done[head_idx] && rd_outstanding[descs[head_idx].qid] == 0 &&
          xlats_taken >= longint'(xlat_end[head_idx]) &&
          wr_pending[descs[head_idx].qid] == 0 && chance(
              50
          )) begin
        if (descs[head_idx].status != ST_OK ? !status_seen[head_idx] ||
            status_got[head_idx] != descs[head_idx].status : status_seen[head_idx]) begin
          fail($sformatf(
               "descriptor %0d: status %0d reported %0d, expected %0d",
               head_idx,
               status_got[head_idx],
               status_seen[head_idx],
               descs[head_idx].status
               ));
        end
        if (page_open[head_idx] != 0)
          fail($sformatf("descriptor %0d retires with open reads", head_idx));
        i_retire_valid <= 1'b1;
        i_retire_qid <= qid_t'(descs[head_idx].qid);
        i_queue_valid[descs[head_idx].qid] <= 1'b0;
        abort_r[descs[head_idx].qid] = 1'b0;
        head_idx++;
        last_progress = cycle;
      end else if (fetch_idx < descs.size() && fetch_idx - head_idx < QUEUE_DEPTH && chance(
              60
          ) && !(i_retire_valid && int'(i_retire_qid) == descs[fetch_idx].qid)) begin
        entry_desc[descs[fetch_idx].qid] = fetch_idx;
        i_queue_valid[descs[fetch_idx].qid] <= 1'b1;
        fetch_idx++;
      end
      i_queue_head <= qid_t'(descs[(head_idx<descs.size())?head_idx : 0].qid);

      // cmdq's flags: aborts, and the older queued entries of each entry's sequence
      begin
        logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older;
        older = '0;
        for (int a = head_idx; a < fetch_idx; a++) begin
          for (int b = a + 1; b < fetch_idx; b++) begin
            if (descs[a].seq == descs[b].seq) older[descs[b].qid][descs[a].qid] = 1'b1;
          end
        end
        i_older <= older;
        for (int q = 0; q < QUEUE_DEPTH; q++) i_abort[q] <= abort_r[q];
      end

      // Descriptor offer
      if (offer_idx < fetch_idx) begin
        desc_cmd_t dc;
        dc.qid = qid_t'(descs[offer_idx].qid);
        dc.ring_index = 32'(offer_idx);
        dc.desc = descs[offer_idx].d;
        i_desc_valid <= 1'b1;
        i_desc <= dc;
      end else begin
        i_desc_valid <= 1'b0;
      end

      // Slot grant for the next cycle
      begin
        int free_slots[$];
        free_slots.delete();
        for (int s = 0; s < SLOTS; s++) if (!slot_busy[s]) free_slots.push_back(s);
        ok = free_slots.size() != 0 && chance(ready_percent) && grant_hold == 0;
        if (grant_hold > 0 && abort_item < 0) grant_hold--;
        i_alloc_ready <= ok;
        if (ok) i_alloc_slot <= slot_t'(free_slots[rand_range(0, free_slots.size()-1)]);
      end

      // Ready of every stream
      i_rd_req_ready <= chance(ready_percent) && flights.size() < 24 &&
          !(abort_item >= 0 && item_issued[abort_item] == 2);
      walk_rd_ready <= chance(ready_percent);
      i_qload_cmd_ready <= qload_use.size() < 2 && chance(ready_percent);
      i_mac_cmd_ready <= mac_use.size() < 3 && chance(ready_percent);
      i_smax_cmd_ready <= smax_use.size() < 3 && chance(ready_percent);
      i_smax_vslot_ready <= smax_use.size() != 0 && smax_use[0].vslot == -2 &&
          chance(ready_percent);
      i_norm_cmd_ready <= chance(ready_percent);
      i_kvapp_cmd_ready <= !kvapp_active && writes.size() < 32 && chance(ready_percent);

      if (cycle - last_progress > STALL_CYCLES) begin
        $display("stall: seq state %0d rec %0d kind %0d xlat %0d alloc_v %0d park %0d flights %0d",
                 u_sched.u_seq.state_r, u_sched.rec_valid, u_sched.rec.kind,
                 u_sched.u_seq.xlat_valid_r, o_alloc_valid, u_sched.u_burst.park_count_r,
                 flights.size());
        $display(
            "stall: plan state %0d job_v %0d job_r %0d bwalk lq %b out %0d req %0d started %0d",
            u_sched.u_plan.state_r, job_valid, job_ready, u_bwalk.lq_valid_r, u_bwalk.out_valid_r,
            u_bwalk.req_valid_r, u_bwalk.started_r);
        $display("stall: job %p pages %0d taken %0d", job, jobs_pages, xlats_taken);
        $display("stall: slots busy %p uses q%0d m%0d s%0d kvapp %0d writes %0d", slot_busy,
                 qload_use.size(), mac_use.size(), smax_use.size(), kvapp_active, writes.size());
        if (smax_use.size() != 0) $display("stall: smax waits on %p", smax_use[0]);
        fail($sformatf(
             "no progress for %0d cycles, %0d of %0d descriptors retired",
             STALL_CYCLES,
             head_idx,
             descs.size()
             ));
        break;
      end
    end

    // End of test
    while (!steps_done && cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    errors += steps_errors;
    if (cycle >= WATCHDOG_CYCLES) fail("watchdog expired");
    if (head_idx < descs.size())
      fail($sformatf("%0d descriptors never retired", descs.size() - head_idx));
    if (alloc_count != items.size())
      fail($sformatf("%0d of %0d items allocated", alloc_count, items.size()));
    if (exp_qload.size() + exp_mac.size() + exp_smax.size() + exp_vslot.size() + exp_norm.size() +
        exp_kvapp.size() != 0) begin
      fail($sformatf(
           "commands missing: qload %0d mac %0d smax %0d V slots %0d norm %0d kvapp %0d",
           exp_qload.size(),
           exp_mac.size(),
           exp_smax.size(),
           exp_vslot.size(),
           exp_norm.size(),
           exp_kvapp.size()
           ));
    end
    $display("tb_bmb_sched: coverage: reads after appends %0d, hazard waits %0d, WAR waits %0d",
             cov_read_after_append, cov_hazard_wait, cov_war_wait);
    $display("tb_bmb_sched: coverage: walk 4 KB splits %0d, two-page chunks %0d, two Q slots %0d",
             cov_walk_split, cov_two_page_chunk, cov_two_q_slots);
    $display("tb_bmb_sched: coverage: tiles without pages %0d, page range reports %0d",
             cov_no_pages, cov_page_range);
    $display("tb_bmb_sched: coverage: page alias reports %0d, repeats %0d and %0d, full %0d and %0d",
             cov_page_alias, cov_alias_first, cov_alias_second, cov_backstop, cov_backstop_second);
    $display("tb_bmb_sched: coverage: cycles a fold waits for its entry %0d", cov_fold_wait);
    $display("tb_bmb_sched: coverage: parked %0d, passed another sequence %0d, same %0d",
             cov_parked, cov_pass_other, cov_pass_same);
    $display("tb_bmb_sched: coverage: appends while a read is parked %0d, closing steps %0d",
             cov_append_while_parked, cov_closing);
    $display("tb_bmb_sched: coverage: cancels partial %0d, parked %0d, withdraws %0d, with B %0d",
             cov_cancel_partial, cov_cancel_parked, cov_withdraw, cov_withdraw_with_b);
    $display("tb_bmb_sched: coverage: cycles with pages 2^28 apart in two entries %0d",
             cov_key_split);
    $display("tb_bmb_sched: coverage: FP8 pages %0d, cycles smax waits for a V slot %0d",
             cov_fp8_pages, cov_vslot_wait);
    $display("tb_bmb_sched: coverage: most V slots waiting for smax %0d, empty V slots %0d",
             cov_vslot_depth, cov_vslot_closing);
    $display("tb_bmb_sched: coverage: INT4 pages %0d, sub-scale bursts %0d, INT4 withdraws %0d",
             cov_int4_pages, cov_int4_sub, cov_int4_withdraw);
    $display("tb_bmb_sched: coverage: cycles an INT4 entry holds 96 %0d, INT4 key splits %0d",
             cov_int4_full, cov_int4_key_split);
    if (perf) begin
      $display("tb_bmb_sched: read port busy %0d of %0d cycles (%0.1f%%)", beats_returned,
               last_beat_cycle - first_burst_cycle + 1,
               100.0 * real'(beats_returned) / real'(last_beat_cycle - first_burst_cycle + 1));
    end else if (cov_read_after_append == 0 || cov_hazard_wait == 0 || cov_walk_split == 0 ||
        cov_two_page_chunk == 0 || cov_two_q_slots == 0 || cov_no_pages == 0 || cov_page_range == 0 ||
        cov_parked == 0 || cov_pass_other == 0 || cov_append_while_parked == 0 ||
        cov_cancel_partial == 0 || cov_cancel_parked == 0 || cov_closing == 0 ||
        cov_withdraw_with_b == 0 || cov_alias_first == 0 || cov_alias_second == 0 ||
        cov_backstop == 0 || cov_backstop_second == 0 || cov_fold_wait == 0 ||
        cov_key_split == 0 || cov_fp8_pages == 0 || cov_vslot_wait == 0 ||
        cov_vslot_closing == 0 || cov_int4_pages == 0 || cov_int4_sub == 0 ||
        cov_int4_withdraw == 0 || cov_int4_full == 0 || cov_int4_key_split == 0) begin
      fail("a directed case was not reached");
    end
    $display("tb_bmb_sched: %0d cycles, %0d read bursts, %0d errors", cycle, sched_requests,
             errors);
    if (errors == 0) begin
      $display("PASS tb_bmb_sched");
      $finish;
    end else begin
      $display("FAIL tb_bmb_sched");
      $fatal(1, "tb_bmb_sched failed");
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
