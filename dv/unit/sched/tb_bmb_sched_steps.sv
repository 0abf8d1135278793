// Record-level test of bmb_sched_seq with bmb_sched_pend and bmb_sched_burst: scoring and
// attention phases, their aborts, resumed descriptors and summary appends
/* verilator lint_off UNUSEDSIGNAL */
module tb_bmb_sched_steps
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam longint KV_BASE = 64'h20_0000_0000;
  localparam longint SCALE_BASE = 64'h30_0000_0000;
  localparam longint Q_BASE = 64'h40_0000_0000;
  localparam longint OUT_BASE = 64'h48_0000_0000;
  localparam longint LSE_BASE = 64'h4c_0000_0000;
  localparam longint APP_BASE = 64'h50_0000_0000;
  localparam longint SETTLE_CYCLES = 50_000;

  // Phase modes: normal, skipped or closed by an abort seen before the phase, or closed at
  // a given step (any value from 0)
  localparam int MODE_NORMAL = -1;
  localparam int MODE_ABORTED = -2;

  // Fields of a smax command that the rules leave open and the check does not compare
  localparam int LOOSE_NONE = 0;
  localparam int LOOSE_SCORE = 1;
  localparam int LOOSE_MARKER = 2;
  localparam int LOOSE_KEY = 3;

  typedef struct {
    int qid;
    bit d128;
    bit fp8;
    bit int4;
    bit causal;
    int group;
    int ctx_len;
    int window;
  } mdesc_t;

  typedef struct {
    string what;
    int qid;
    int users;
    bit zero;
    longint base;
    int beats;
    int scale_beats;
    longint scale_addr;
    bit sub;
    longint sub_addr;
    int sub_beats;
    longint phys;
    int required;
  } item_t;

  typedef struct {
    int lpage;
    longint phys;
  } page_ref_t;

  typedef struct {
    bit started;
    bit qbuf;
    bit half;
    bit full;
  } info_t;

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
    int loose;
  } exp_smax_t;

  typedef struct {
    int item;
    kvapp_cmd_t c;
  } exp_kvapp_t;

  typedef struct {
    longint page;
    int count;
    bit summary;
  } exp_add_t;

  typedef struct {
    int qid;
    status_e status;
  } exp_status_t;

  typedef struct {
    int slot;
    bit give_back;
    int delay;
  } use_t;

  typedef struct {
    int slot;
    longint due;
  } flight_t;

  typedef struct {
    longint due;
    int tag;
    longint phys;
  } bresp_t;

  typedef struct {
    int tag;
    int count;
  } withdraw_t;

  // Random numbers, apart from the main test's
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
  logic rec_valid;
  logic rec_ready;
  rec_t rec;
  logic xlat_valid;
  logic xlat_ready;
  walk_xlat_t xlat;
  logic [QUEUE_DEPTH-1:0] abort;
  logic [QUEUE_DEPTH-1:0] aborted;
  logic [PEND_PAGE_W-1:0] lookup_page;
  logic lookup_load;
  logic lookup_used;
  qid_t own_qid;
  logic pend_fresh;
  logic [PEND_ENTRIES-1:0] pend_live;
  logic [PEND_ENTRIES-1:0] pend_block;
  logic pend_hit;
  logic [PEND_INDEX_W-1:0] pend_hit_index;
  logic pend_free_any;
  logic [PEND_INDEX_W-1:0] pend_free_index;
  logic [PEND_COUNT_W-1:0] pend_hit_count;
  logic [PEND_INDEX_W-1:0] pend_tag_index;
  logic [PEND_COUNT_W-1:0] pend_tag_count;
  logic pend_add_valid;
  logic [PEND_INDEX_W-1:0] pend_add_index;
  logic [PEND_PAGE_W-1:0] pend_add_page;
  logic [PEND_ADD_W-1:0] pend_add_count;
  logic pend_add_int4;
  logic pend_add_summary;
  logic alloc_valid;
  logic alloc_ready;
  logic [SLOT_USERS_W-1:0] alloc_users;
  logic [SLOT_BURSTS_W-1:0] alloc_bursts;
  slot_t alloc_slot;
  logic seg_valid;
  logic seg_park;
  logic [PEND_ENTRIES-1:0] seg_mask;
  logic seg_ready;
  logic park_ready;
  segment_t seg;
  logic [5:0] push_valid;
  logic [5:0] push_ready;
  qload_cmd_t qload_push;
  mac_cmd_t mac_push;
  smax_cmd_t smax_push;
  slot_t vslot_push;
  norm_cmd_t norm_push;
  kvapp_cmd_t kvapp_push;
  logic qload_valid;
  logic qload_ready;
  qload_cmd_t qload;
  logic mac_valid;
  logic mac_ready;
  mac_cmd_t mac;
  logic smax_valid;
  logic smax_ready;
  smax_cmd_t smax;
  logic vslot_valid;
  logic vslot_ready;
  slot_t vslot;
  logic norm_valid;
  logic norm_ready;
  norm_cmd_t norm;
  logic kvapp_valid;
  logic kvapp_ready;
  kvapp_cmd_t kvapp;
  logic status_valid;
  qid_t status_qid;
  status_e status;
  logic wr_resp_valid;
  wr_resp_t wr_resp;
  logic withdraw_valid;
  logic [WR_TAG_W-1:0] withdraw_tag;
  logic [WITHDRAW_W-1:0] withdraw_count;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic cancel_valid;
  slot_t cancel_slot;
  logic [SLOT_BURSTS_W-1:0] cancel_bursts;
  logic [QUEUE_DEPTH-1:0] busy;

  bmb_sched_seq u_seq (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .i_xlat_valid      (xlat_valid),
      .o_xlat_ready      (xlat_ready),
      .i_xlat            (xlat),
      .i_abort           (abort),
      .i_retire_valid    (1'b0),
      .i_retire_qid      ('0),
      .o_aborted         (aborted),
      .o_lookup_page     (lookup_page),
      .o_lookup_load     (lookup_load),
      .o_lookup_used     (lookup_used),
      .o_own_qid         (own_qid),
      .i_pend_fresh      (pend_fresh),
      .i_pend_live       (pend_live),
      .i_pend_block      (pend_block),
      .i_pend_hit        (pend_hit),
      .i_pend_hit_index  (pend_hit_index),
      .i_pend_free_any   (pend_free_any),
      .i_pend_free_index (pend_free_index),
      .i_pend_hit_count  (pend_hit_count),
      .o_pend_tag_index  (pend_tag_index),
      .i_pend_tag_count  (pend_tag_count),
      .o_pend_add_valid  (pend_add_valid),
      .o_pend_add_index  (pend_add_index),
      .o_pend_add_page   (pend_add_page),
      .o_pend_add_count  (pend_add_count),
      .o_pend_add_int4   (pend_add_int4),
      .o_pend_add_summary(pend_add_summary),
      .o_alloc_valid     (alloc_valid),
      .i_alloc_ready     (alloc_ready),
      .o_alloc_users     (alloc_users),
      .o_alloc_bursts    (alloc_bursts),
      .i_alloc_slot      (alloc_slot),
      .o_seg_valid       (seg_valid),
      .o_seg_park        (seg_park),
      .o_seg_mask        (seg_mask),
      .i_seg_ready       (seg_ready),
      .i_park_ready      (park_ready),
      .o_seg             (seg),
      .o_qload_valid     (push_valid[0]),
      .i_qload_ready     (push_ready[0]),
      .o_qload           (qload_push),
      .o_mac_valid       (push_valid[1]),
      .i_mac_ready       (push_ready[1]),
      .o_mac             (mac_push),
      .o_smax_valid      (push_valid[2]),
      .i_smax_ready      (push_ready[2]),
      .o_smax            (smax_push),
      .o_vslot_valid     (push_valid[3]),
      .i_vslot_ready     (push_ready[3]),
      .o_vslot           (vslot_push),
      .o_norm_valid      (push_valid[4]),
      .i_norm_ready      (push_ready[4]),
      .o_norm            (norm_push),
      .o_kvapp_valid     (push_valid[5]),
      .i_kvapp_ready     (push_ready[5]),
      .o_kvapp           (kvapp_push),
      .o_status_valid    (status_valid),
      .o_status_qid      (status_qid),
      .o_status          (status)
  );

  // Command FIFOs of bmb_sched's depths, whose readies fall only on a push as the
  // sequencer expects
  bmb_sched_fifo #(
      .WIDTH($bits(qload_cmd_t)),
      .DEPTH(4)
  ) u_qload_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[0]),
      .o_push_ready(push_ready[0]),
      .i_push_data (qload_push),
      .o_pop_valid (qload_valid),
      .i_pop_ready (qload_ready),
      .o_pop_data  (qload)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(mac_cmd_t)),
      .DEPTH(2 * NUM_SLOTS)
  ) u_mac_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[1]),
      .o_push_ready(push_ready[1]),
      .i_push_data (mac_push),
      .o_pop_valid (mac_valid),
      .i_pop_ready (mac_ready),
      .o_pop_data  (mac)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(smax_cmd_t)),
      .DEPTH(NUM_SLOTS)
  ) u_smax_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[2]),
      .o_push_ready(push_ready[2]),
      .i_push_data (smax_push),
      .o_pop_valid (smax_valid),
      .i_pop_ready (smax_ready),
      .o_pop_data  (smax)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(slot_t)),
      .DEPTH(NUM_SLOTS / 2)
  ) u_vslot_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[3]),
      .o_push_ready(push_ready[3]),
      .i_push_data (vslot_push),
      .o_pop_valid (vslot_valid),
      .i_pop_ready (vslot_ready),
      .o_pop_data  (vslot)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(norm_cmd_t)),
      .DEPTH(4)
  ) u_norm_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[4]),
      .o_push_ready(push_ready[4]),
      .i_push_data (norm_push),
      .o_pop_valid (norm_valid),
      .i_pop_ready (norm_ready),
      .o_pop_data  (norm)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(kvapp_cmd_t)),
      .DEPTH(4)
  ) u_kvapp_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid[5]),
      .o_push_ready(push_ready[5]),
      .i_push_data (kvapp_push),
      .o_pop_valid (kvapp_valid),
      .i_pop_ready (kvapp_ready),
      .o_pop_data  (kvapp)
  );

  bmb_sched_pend u_pend (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_lookup_page   (lookup_page),
      .i_lookup_load   (lookup_load),
      .i_own_qid       (own_qid),
      .o_fresh         (pend_fresh),
      .o_live          (pend_live),
      .o_block         (pend_block),
      .o_hit           (pend_hit),
      .o_hit_index     (pend_hit_index),
      .o_free_any      (pend_free_any),
      .o_free_index    (pend_free_index),
      .o_hit_count     (pend_hit_count),
      .i_tag_index     (pend_tag_index),
      .o_tag_count     (pend_tag_count),
      .i_add_valid     (pend_add_valid),
      .i_add_index     (pend_add_index),
      .i_add_page      (pend_add_page),
      .i_add_count     (pend_add_count),
      .i_add_int4      (pend_add_int4),
      .i_wr_resp_valid (wr_resp_valid),
      .i_wr_resp       (wr_resp),
      .i_withdraw_valid(withdraw_valid),
      .i_withdraw_tag  (withdraw_tag),
      .i_withdraw_count(withdraw_count),
      .i_add_summary   (pend_add_summary),
      .i_lookup_used   (lookup_used),
      .i_queue_head    ('0),
      .i_retire_valid  (1'b0),
      .i_retire_qid    ('0)
  );

  bmb_sched_burst u_burst (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_seg_valid    (seg_valid),
      .i_seg_park     (seg_park),
      .i_seg_mask     (seg_mask),
      .i_seg          (seg),
      .o_seg_ready    (seg_ready),
      .o_park_ready   (park_ready),
      .i_live         (pend_live),
      .i_aborted      (aborted),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (rd_req_ready),
      .o_rd_req       (rd_req),
      .o_cancel_valid (cancel_valid),
      .o_cancel_slot  (cancel_slot),
      .o_cancel_bursts(cancel_bursts),
      .o_busy         (busy)
  );

  // Test state
  longint cycle = 0;
  int ready_percent = 70;
  int bdelay_min = 5;
  int bdelay_max = 60;

  rec_t recs[$];
  walk_xlat_t xlats[$];
  bit abort_r[QUEUE_DEPTH];

  item_t items[$];
  exp_qload_t exp_qload[$];
  exp_mac_t exp_mac[$];
  exp_smax_t exp_smax[$];
  int exp_vslot[$];
  norm_cmd_t exp_norm[$];
  exp_kvapp_t exp_kvapp[$];
  exp_add_t exp_add[$];
  exp_status_t exp_status[$];

  // Expected model: running bits of the sequencer, tile info of scoring phases not yet
  // attended, and the writes owed to each page
  int page_ctr = 0;
  int tile_ctr = 0;
  int half_ctr = 0;
  info_t info_model[$];
  int writes_to[longint];
  int acked[longint];

  // Slots, reads and consumers
  bit slot_busy[NUM_SLOTS];
  int slot_users[NUM_SLOTS];
  int slot_item[NUM_SLOTS];
  int slot_bursts[NUM_SLOTS];
  int slot_done[NUM_SLOTS];
  int alloc_count = 0;
  int item_slot[$];
  int item_issued[$];
  bit [63:0] item_words[$];
  bit item_scale[$];
  bit item_sub[$];
  bit item_cancel[$];
  flight_t flights[$];
  use_t qload_use[$];
  use_t mac_use[$];
  use_t smax_use[$];
  kvapp_cmd_t kvapp_q[$];
  int kvapp_wait = 0;
  bresp_t bresps[$];
  withdraw_t withdraws[$];

  // Coverage of the rules this test is for
  int cov_summary_parked = 0;
  int cov_summary_after_append = 0;
  int cov_one_beat_scale = 0;
  int cov_score_abort = 0;
  int cov_score_marker = 0;
  int cov_attention_marker = 0;
  int cov_info_full = 0;
  int cov_resume = 0;
  int cov_summary_chunk = 0;
  int cov_max_selection = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL tb_bmb_sched_steps cycle %0d: %s", cycle, msg);
  endtask

  // Geometry of the descriptor's pool
  function automatic int dim_of(mdesc_t d);
    return d.d128 ? 128 : 64;
  endfunction

  function automatic longint page_bytes(mdesc_t d);
    return longint'(d.int4 ? 16 : 32) * longint'(dim_of(d));
  endfunction

  function automatic longint side_bytes(mdesc_t d);
    return d.int4 ? 128 : 64;
  endfunction

  // Physical pages: KV pages by queue entry and logical page, summary pages apart from them
  function automatic longint kv_phys(int qid, int lpage);
    return 64'd100 + 64'd64 * longint'(qid) + longint'(lpage);
  endfunction

  function automatic longint sum_phys(int qid, int j);
    return 64'd3000 + 64'd8 * longint'(qid) + longint'(j);
  endfunction

  // Expected items, one per slot in allocation order
  function automatic int add_item(string what, int qid, int users, bit zero, longint base,
                                  int beats, int scale_beats = 0, longint scale_addr = 0,
                                  bit sub = 1'b0, longint sub_addr = 0, int sub_beats = 0,
                                  longint phys = -1);
    item_t it;
    it.what = what;
    it.qid = qid;
    it.users = users;
    it.zero = zero;
    it.base = base;
    it.beats = beats;
    it.scale_beats = scale_beats;
    it.scale_addr = scale_addr;
    it.sub = sub;
    it.sub_addr = sub_addr;
    it.sub_beats = sub_beats;
    it.phys = phys;
    it.required = (phys >= 0 && writes_to.exists(phys)) ? writes_to[phys] : 0;
    items.push_back(it);
    item_slot.push_back(-1);
    item_issued.push_back(0);
    item_words.push_back('0);
    item_scale.push_back(1'b0);
    item_sub.push_back(1'b0);
    item_cancel.push_back(1'b0);
    return items.size() - 1;
  endfunction

  function automatic int item_bursts(int it);
    longint first_beat;
    if (items[it].zero) return 0;
    first_beat = items[it].base / 32;
    return int'((first_beat + longint'(items[it].beats) - 1) / 16 - first_beat / 16) + 1 +
        int'(items[it].scale_beats != 0) + int'(items[it].sub);
  endfunction

  // Q rows of a tile or scoring phase: one slot, or two at D = 128 above 8 rows
  function automatic info_t model_q(mdesc_t d, longint q_addr, int rows);
    info_t t;
    exp_qload_t e;
    int q0, q1;
    t.full = d.d128 && rows > 8;
    if (t.full) begin
      q0 = add_item("Q", d.qid, 1, 1'b0, q_addr, 64);
      q1 = add_item("Q", d.qid, 1, 1'b0, q_addr + 2048, (rows - 8) * 8);
    end else begin
      q0 = add_item("Q", d.qid, 1, 1'b0, q_addr, rows * 2 * dim_of(d) / 32);
      q1 = q0;
    end
    t.started = 1'b1;
    t.qbuf = tile_ctr[0];
    t.half = t.full ? 1'b0 : half_ctr[0];
    tile_ctr++;
    if (!t.full) half_ctr++;
    e.item0 = q0;
    e.item1 = q1;
    e.c = '0;
    e.c.rows_m1 = row_t'(rows - 1);
    e.c.d128 = d.d128;
    e.c.qbuf = t.qbuf;
    exp_qload.push_back(e);
    return t;
  endfunction

  // Summary pages of a scoring phase: 16 D bytes of INT8 rows and one K-scale beat each,
  // QK only, ranked by smax. A phase closed at step k ends there with an empty slot.
  function automatic void model_summary(mdesc_t d, info_t t, int rows, int cand, int top_k,
                                        int close_at);
    int ns, n;
    ns = (cand + 15) / 16;
    n  = (close_at >= 0) ? close_at + 1 : ns;
    for (int j = 0; j < n; j++) begin
      bit closing;
      longint p;
      int it;
      exp_mac_t em;
      exp_smax_t es;
      closing = j == close_at;
      p = sum_phys(d.qid, j);
      it = add_item(
          "summary",
          d.qid,
          2,
          closing,
          KV_BASE + page_bytes(
              d
          ) * p,
          d.d128 ? 64 : 32,
          1,
          SCALE_BASE + side_bytes(
              d
          ) * p,
          1'b0,
          0,
          0,
          closing ? -1 : p
      );
      em.item = it;
      em.c = '0;
      em.c.qk = 1'b1;
      em.c.summary = 1'b1;
      em.c.d128 = d.d128;
      em.c.rows_m1 = row_t'(rows - 1);
      em.c.qbuf = t.qbuf;
      em.c.bank = page_ctr[0];
      em.c.tile_first = j == 0;
      em.c.tile_last = j == n - 1;
      em.c.release_slot = 1'b1;
      exp_mac.push_back(em);
      es.item = it;
      es.loose = LOOSE_SCORE;
      es.c = '0;
      es.c.d128 = d.d128;
      es.c.bank = page_ctr[0];
      es.c.qbuf = t.qbuf;
      es.c.rows_m1 = row_t'(rows - 1);
      es.c.key_pos = pos_t'(256 * j);
      es.c.tile_first = j == 0;
      es.c.tile_last = j == n - 1;
      es.c.score = 1'b1;
      es.c.score_abort = closing;
      es.c.cand = LPAGE_W'(cand);
      es.c.top_k = TOPK_W'(top_k);
      exp_smax.push_back(es);
      page_ctr++;
    end
  endfunction

  // K and V steps over a page list in the array's order K(0), K(1), V(0), K(2), ... A list
  // closed by an abort at item k ends with an empty K slot there, and at D = 128 the V steps
  // from item k - 1 on get empty slots too, because they fire after that abort.
  function automatic void model_pages(mdesc_t d, info_t t, int rows, longint row_pos,
                                      page_ref_t pages[$], int close_at, bit attention);
    int n, dim;
    int k_items[$];
    int banks  [$];
    dim = dim_of(d);
    n   = (close_at >= 0) ? close_at + 1 : pages.size();
    for (int i = 0; i <= n; i++) begin
      if (i < n) begin
        bit closing;
        longint p;
        int it;
        exp_mac_t em;
        exp_smax_t es;
        closing = i == close_at;
        p = pages[i].phys;
        it = add_item(
            "K",
            d.qid,
            2,
            closing,
            KV_BASE + p * page_bytes(
                d
            ),
            d.int4 ? 32 : 64,
            2,
            SCALE_BASE + side_bytes(
                d
            ) * p,
            d.int4,
            SCALE_BASE + 128 * p + 64,
            (dim == 64) ? 2 : 1,
            closing ? -1 : p
        );
        k_items.push_back(it);
        banks.push_back(page_ctr % 2);
        page_ctr++;
        es.item = it;
        es.loose = (attention && closing) ? LOOSE_KEY : LOOSE_NONE;
        es.c = '0;
        es.c.d128 = d.d128;
        es.c.fp8 = d.fp8;
        es.c.bank = 1'(banks[i]);
        es.c.qbuf = t.qbuf;
        es.c.rows_m1 = row_t'(rows - 1);
        es.c.group = GROUP_W'(d.group);
        es.c.row_pos = pos_t'(row_pos);
        es.c.key_pos = pos_t'(16 * pages[i].lpage);
        es.c.ctx_len = pos_t'(d.ctx_len);
        es.c.window = pos_t'(d.window);
        es.c.causal = d.causal;
        es.c.tile_first = i == 0;
        es.c.tile_last = i == n - 1;
        exp_smax.push_back(es);
        em.item = it;
        em.c = '0;
        em.c.qk = 1'b1;
        em.c.d128 = d.d128;
        em.c.fp8 = d.fp8;
        em.c.int4 = d.int4;
        em.c.rows_m1 = row_t'(rows - 1);
        em.c.qbuf = t.qbuf;
        em.c.bank = 1'(banks[i]);
        em.c.acc_half = t.half;
        em.c.acc_full = t.full;
        em.c.tile_first = i == 0;
        em.c.tile_last = i == n - 1;
        em.c.release_slot = d.d128;
        exp_mac.push_back(em);
      end
      if (i >= 1) begin
        int j, it;
        exp_mac_t em;
        j = i - 1;
        if (d.d128) begin
          bit zero;
          longint p;
          p = pages[j].phys;
          zero = close_at >= 0 && i >= close_at;
          it = add_item(
              "V",
              d.qid,
              1,
              zero,
              KV_BASE + p * page_bytes(
                  d
              ) + page_bytes(
                  d
              ) / 2,
              d.int4 ? 32 : 64,
              0,
              0,
              d.int4,
              SCALE_BASE + 128 * p + 96,
              1,
              zero ? -1 : p
          );
          exp_vslot.push_back(it);
        end else begin
          it = k_items[j];
        end
        em.item = it;
        em.c = '0;
        em.c.d128 = d.d128;
        em.c.fp8 = d.fp8;
        em.c.int4 = d.int4;
        em.c.rows_m1 = row_t'(rows - 1);
        em.c.qbuf = t.qbuf;
        em.c.bank = 1'(banks[j]);
        em.c.acc_half = t.half;
        em.c.acc_full = t.full;
        em.c.tile_first = j == 0;
        em.c.tile_last = j == n - 1;
        em.c.release_slot = 1'b1;
        exp_mac.push_back(em);
      end
    end
  endfunction

  function automatic norm_cmd_t norm_of(mdesc_t d, info_t t, int rows, longint out_addr,
                                        longint lse_addr, bit no_pages);
    norm_cmd_t nc;
    nc = '0;
    nc.qid = qid_t'(d.qid);
    nc.rows_m1 = row_t'(rows - 1);
    nc.d128 = d.d128;
    nc.out_addr = addr_t'(out_addr);
    nc.lse_addr = addr_t'(lse_addr);
    nc.acc_half = t.half;
    nc.acc_full = t.full;
    nc.no_pages = no_pages;
    return nc;
  endfunction

  // Records
  function automatic rec_t rec_of(rec_kind_e kind, logic [REC_PAYLOAD_W-1:0] payload);
    rec_t r;
    r.kind = kind;
    r.payload = payload;
    return r;
  endfunction

  task automatic push_xlat(int qid, int lpage, longint page, bit out_of_range = 1'b0);
    walk_xlat_t x;
    x.qid = qid_t'(qid);
    x.lpage = LPAGE_W'(lpage);
    x.page = page_t'(page);
    x.out_of_range = out_of_range;
    x.skip = 1'b0;
    xlats.push_back(x);
  endtask

  task automatic do_desc(mdesc_t d, bit resume = 1'b0);
    rec_desc_t r;
    r = '0;
    r.qid = qid_t'(d.qid);
    r.resume = resume;
    r.d128 = d.d128;
    r.fp8 = d.fp8;
    r.int4 = d.int4;
    r.causal = d.causal;
    r.group = GROUP_W'(d.group);
    r.ctx_len = pos_t'(d.ctx_len);
    r.window = pos_t'(d.window);
    r.kv_base = addr_t'(KV_BASE);
    r.scale_base = addr_t'(SCALE_BASE);
    recs.push_back(rec_of(REC_DESC, REC_PAYLOAD_W'(r)));
    if (resume) cov_resume++;
  endtask

  task automatic do_end(mdesc_t d);
    norm_cmd_t  nc;
    exp_kvapp_t ek;
    recs.push_back(rec_of(REC_END, '0));
    nc = '0;
    nc.desc_end = 1'b1;
    nc.qid = qid_t'(d.qid);
    exp_norm.push_back(nc);
    ek.item = -1;
    ek.c = '0;
    ek.c.desc_end = 1'b1;
    ek.c.qid = qid_t'(d.qid);
    ek.c.fp8 = d.fp8;
    ek.c.int4 = d.int4;
    exp_kvapp.push_back(ek);
  endtask

  // Append chunk of n tokens, or n summary rows, from position (logical page) pos. Each
  // page takes its writes in the table: two per summary row, four per token, six for INT4.
  task automatic do_chunk(mdesc_t d, bit summary, int pos, int n, bit first, longint p0, longint p1,
                          bit skipped = 1'b0);
    rec_chunk_t r;
    exp_kvapp_t ek;
    exp_add_t   ea;
    int per, n0, it, limit;
    bit two, new_page;
    longint src;
    per = summary ? 2 : (d.int4 ? 6 : 4);
    limit = d.int4 ? 96 : 64;
    two = (pos + n - 1) / 16 != pos / 16;
    n0 = two ? 16 - pos % 16 : n;
    new_page = first || pos % 16 == 0;
    src = APP_BASE + 32 * longint'(rand_range(0, 10000));
    r = '0;
    r.pos = pos_t'(pos);
    r.tokens_m1 = 3'(n - 1);
    r.add0 = PEND_ADD_W'(per * n0);
    r.add1 = PEND_ADD_W'(per * (n - n0));
    r.room0 = PEND_COUNT_W'(limit - per * n0);
    r.room1 = PEND_COUNT_W'(limit - per * (n - n0));
    r.two_pages = two;
    r.new_page = new_page;
    r.first = first;
    r.summary = summary;
    r.src_addr = addr_t'(src);
    recs.push_back(rec_of(REC_CHUNK, REC_PAYLOAD_W'(r)));
    if (skipped) return;
    ea = '{p0, per * n0, summary};
    exp_add.push_back(ea);
    writes_to[p0] = (writes_to.exists(p0) ? writes_to[p0] : 0) + per * n0;
    if (two) begin
      ea = '{p1, per * (n - n0), summary};
      exp_add.push_back(ea);
      writes_to[p1] = (writes_to.exists(p1) ? writes_to[p1] : 0) + per * (n - n0);
    end
    it = add_item(
        summary ? "summary rows" : "KV rows",
        d.qid,
        1,
        1'b0,
        src,
        n * (summary ? 2 : 4) * dim_of(
            d) / 32
    );
    ek.item = it;
    ek.c = '0;
    ek.c.qid = qid_t'(d.qid);
    ek.c.tokens_m1 = 3'(n - 1);
    ek.c.pos = pos_t'(pos);
    ek.c.d128 = d.d128;
    ek.c.fp8 = summary ? 1'b0 : d.fp8;
    ek.c.int4 = d.int4;
    ek.c.summary = summary;
    ek.c.kv_base = addr_t'(KV_BASE);
    ek.c.scale_base = addr_t'(SCALE_BASE);
    ek.c.page0 = page_t'(p0);
    ek.c.page1 = page_t'(two ? p1 : p0);
    exp_kvapp.push_back(ek);
    if (summary) cov_summary_chunk++;
  endtask

  // Scoring phase: Q rows, then summary pages 0 to (cand - 1) / 16
  task automatic do_sphase(mdesc_t d, int rows, int cand, int top_k, int mode);
    rec_sphase_t r;
    longint q_addr;
    q_addr = Q_BASE + 32 * longint'(rand_range(0, 10000));
    r = '0;
    r.q_addr = addr_t'(q_addr);
    r.rows_m1 = row_t'(rows - 1);
    r.cand = LPAGE_W'(cand);
    r.top_k = TOPK_W'(top_k);
    recs.push_back(rec_of(REC_SPHASE, REC_PAYLOAD_W'(r)));
    if (mode == MODE_ABORTED) begin
      exp_smax_t es;
      info_t t;
      es.item = -1;
      es.loose = LOOSE_MARKER;
      es.c = '0;
      es.c.d128 = d.d128;
      es.c.rows_m1 = row_t'(rows - 1);
      es.c.tile_first = 1'b1;
      es.c.tile_last = 1'b1;
      es.c.no_pages = 1'b1;
      es.c.score = 1'b1;
      es.c.score_abort = 1'b1;
      es.c.cand = LPAGE_W'(cand);
      es.c.top_k = TOPK_W'(top_k);
      exp_smax.push_back(es);
      t = '{1'b0, 1'b0, 1'b0, 1'b0};
      info_model.push_back(t);
    end else begin
      info_t t;
      t = model_q(d, q_addr, rows);
      info_model.push_back(t);
      model_summary(d, t, rows, cand, top_k, mode);
    end
  endtask

  task automatic sphase_xlats(mdesc_t d, int cand, int from = 0, int to = 1000, int range_at = -1);
    for (int j = from; j <= (cand - 1) / 16 && j <= to; j++) begin
      push_xlat(d.qid, j, sum_phys(d.qid, j), j == range_at);
    end
  endtask

  // Attention phase: the selected pages in rank order, then the window pages
  task automatic do_aphase(mdesc_t d, int rows, longint row_pos, int first_page, int last_page,
                           int sel[$], int mode, output page_ref_t pages[$]);
    rec_aphase_t r;
    info_t t;
    longint out_addr, lse_addr;
    pages.delete();
    foreach (sel[i]) pages.push_back('{sel[i], kv_phys(d.qid, sel[i])});
    for (int lp = first_page; lp <= last_page; lp++) pages.push_back('{lp, kv_phys(d.qid, lp)});
    out_addr = OUT_BASE + 32 * longint'(rand_range(0, 10000));
    lse_addr = LSE_BASE + 32 * longint'(rand_range(0, 10000));
    r = '0;
    r.out_addr = addr_t'(out_addr);
    r.lse_addr = addr_t'(lse_addr);
    r.rows_m1 = row_t'(rows - 1);
    r.row_pos = pos_t'(row_pos);
    r.first_page = LPAGE_W'(first_page);
    r.last_page = LPAGE_W'(last_page);
    r.sel_count = TOPK_W'(sel.size());
    recs.push_back(rec_of(REC_APHASE, REC_PAYLOAD_W'(r)));
    if (sel.size() == TOPK_MAX) cov_max_selection++;
    if (info_model.size() == 0) begin
      fail("test error: attention phase without a scoring phase");
      return;
    end
    t = info_model.pop_front();
    if (!t.started) return;
    if (mode == MODE_ABORTED) begin
      exp_mac_t  em;
      exp_smax_t es;
      em.item = -1;
      em.c = '0;
      em.c.d128 = d.d128;
      em.c.fp8 = d.fp8;
      em.c.int4 = d.int4;
      em.c.rows_m1 = row_t'(rows - 1);
      em.c.qbuf = t.qbuf;
      em.c.tile_first = 1'b1;
      em.c.tile_last = 1'b1;
      em.c.no_pages = 1'b1;
      exp_mac.push_back(em);
      es.item = -1;
      es.loose = LOOSE_NONE;
      es.c = '0;
      es.c.d128 = d.d128;
      es.c.fp8 = d.fp8;
      es.c.bank = page_ctr[0];
      es.c.qbuf = t.qbuf;
      es.c.rows_m1 = row_t'(rows - 1);
      es.c.group = GROUP_W'(d.group);
      es.c.row_pos = pos_t'(row_pos);
      es.c.ctx_len = pos_t'(d.ctx_len);
      es.c.window = pos_t'(d.window);
      es.c.causal = d.causal;
      es.c.tile_first = 1'b1;
      es.c.tile_last = 1'b1;
      es.c.no_pages = 1'b1;
      exp_smax.push_back(es);
      exp_norm.push_back(norm_of(d, t, rows, out_addr, lse_addr, 1'b1));
    end else begin
      exp_norm.push_back(norm_of(d, t, rows, out_addr, lse_addr, 1'b0));
      model_pages(d, t, rows, row_pos, pages, mode, 1'b1);
    end
  endtask

  task automatic page_xlats(mdesc_t d, page_ref_t pages[$], int from = 0, int to = 1000);
    for (int i = from; i < pages.size() && i <= to; i++) begin
      push_xlat(d.qid, pages[i].lpage, pages[i].phys);
    end
  endtask

  // Dense tile over pages first_page to last_page
  task automatic do_tile(mdesc_t d, int rows, longint row_pos, int first_page, int last_page);
    rec_tile_t r;
    info_t t;
    page_ref_t pages[$];
    longint q_addr, out_addr, lse_addr;
    q_addr   = Q_BASE + 32 * longint'(rand_range(0, 10000));
    out_addr = OUT_BASE + 32 * longint'(rand_range(0, 10000));
    lse_addr = LSE_BASE + 32 * longint'(rand_range(0, 10000));
    for (int lp = first_page; lp <= last_page; lp++) pages.push_back('{lp, kv_phys(d.qid, lp)});
    r = '0;
    r.q_addr = addr_t'(q_addr);
    r.out_addr = addr_t'(out_addr);
    r.lse_addr = addr_t'(lse_addr);
    r.rows_m1 = row_t'(rows - 1);
    r.row_pos = pos_t'(row_pos);
    r.first_page = LPAGE_W'(first_page);
    r.last_page = LPAGE_W'(last_page);
    recs.push_back(rec_of(REC_TILE, REC_PAYLOAD_W'(r)));
    t = model_q(d, q_addr, rows);
    exp_norm.push_back(norm_of(d, t, rows, out_addr, lse_addr, 1'b0));
    model_pages(d, t, rows, row_pos, pages, MODE_NORMAL, 1'b0);
    page_xlats(d, pages);
  endtask

  function automatic mdesc_t desc_of(int qid, bit d128, bit fp8, bit int4, int group);
    mdesc_t d;
    d.qid = qid;
    d.d128 = d128;
    d.fp8 = fp8;
    d.int4 = int4;
    d.causal = 1'b1;
    d.group = group;
    d.ctx_len = rand_range(700, 2000);
    d.window = 0;
    return d;
  endfunction

  function automatic bit quiet();
    return recs.size() == 0 && xlats.size() == 0 && exp_qload.size() == 0 &&
        exp_mac.size() == 0 && exp_smax.size() == 0 && exp_vslot.size() == 0 &&
        exp_norm.size() == 0 && exp_kvapp.size() == 0 && exp_add.size() == 0 &&
        exp_status.size() == 0 && flights.size() == 0 && kvapp_q.size() == 0 &&
        bresps.size() == 0 && withdraws.size() == 0 && alloc_count == items.size();
  endfunction

  task automatic settle(string name);
    longint start;
    start = cycle;
    while (!quiet() && cycle - start < SETTLE_CYCLES) @(posedge clk);
    if (!quiet()) begin
      fail($sformatf(
           "%s: stuck with %0d records, %0d translations, %0d of %0d items",
           name,
           recs.size(),
           xlats.size(),
           alloc_count,
           items.size()
           ));
      $display("tb_bmb_sched_steps: left qload %0d mac %0d smax %0d V %0d norm %0d kvapp %0d",
               exp_qload.size(), exp_mac.size(), exp_smax.size(), exp_vslot.size(),
               exp_norm.size(), exp_kvapp.size());
    end
    repeat (20) @(posedge clk);
  endtask

  // The sequencer waits for a translation in a page or summary step, with every record and
  // translation so far taken, so an abort raised now is seen by that step
  task automatic wait_for_xlat_wait(string name);
    int calm;
    longint start;
    calm  = 0;
    start = cycle;
    while (calm < 10 && cycle - start < SETTLE_CYCLES) begin
      @(posedge clk);
      if (u_seq.need_xlat && !u_seq.xlat_valid_r && xlats.size() == 0 && !xlat_valid) begin
        calm++;
      end else begin
        calm = 0;
      end
    end
    if (calm < 10) fail($sformatf("%s: the sequencer never waited for a translation", name));
  endtask

  task automatic raise_abort(int qid);
    abort_r[qid] = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Directed cases
  task automatic run_cases();
    mdesc_t d, e;
    page_ref_t pages[$];
    page_ref_t pages1[$];
    int sel[$];

    // Two scoring phases ahead of the first attention phase, which fills the tile-info FIFO,
    // then a dense tile (D = 64, INT8)
    d = desc_of(1, 1'b0, 1'b0, 1'b0, 1);
    do_desc(d);
    do_sphase(d, 16, 40, 4, MODE_NORMAL);
    sphase_xlats(d, 40);
    do_sphase(d, 16, 41, 4, MODE_NORMAL);
    sphase_xlats(d, 41);
    do_aphase(d, 16, 640, 40, 41, '{5, 33, 17}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_aphase(d, 16, 656, 41, 42, '{}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_tile(d, 16, 672, 0, 2);
    do_end(d);
    settle("two scoring phases");

    // D = 128 INT8: a full tile on two Q slots, then a tile of 5 rows
    d = desc_of(2, 1'b1, 1'b0, 1'b0, 8);
    do_desc(d);
    do_sphase(d, 16, 16, 2, MODE_NORMAL);
    sphase_xlats(d, 16);
    do_aphase(d, 16, 270, 16, 17, '{3, 9}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_sphase(d, 5, 33, 1, MODE_NORMAL);
    sphase_xlats(d, 33);
    do_aphase(d, 5, 540, 33, 33, '{20}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("full tile");

    // D = 128 INT4 pool: a summary chunk over two summary pages, which the scoring phase
    // then reads once their writes are answered
    bdelay_min = 200;
    bdelay_max = 400;
    d = desc_of(3, 1'b1, 1'b0, 1'b1, 8);
    do_desc(d);
    do_chunk(d, 1'b1, 14, 4, 1'b1, sum_phys(3, 0), sum_phys(3, 1));
    push_xlat(3, 0, sum_phys(3, 0));
    push_xlat(3, 1, sum_phys(3, 1));
    do_sphase(d, 8, 18, 2, MODE_NORMAL);
    sphase_xlats(d, 18);
    do_aphase(d, 8, 300, 18, 18, '{14, 2}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("INT4 summary chunk");

    // D = 64 FP8: a KV chunk, a summary chunk of eight rows on one page, a scoring phase
    // over it and an attention phase that reads the appended KV page
    d = desc_of(4, 1'b0, 1'b1, 1'b0, 2);
    do_desc(d);
    do_chunk(d, 1'b0, 40, 4, 1'b1, kv_phys(4, 2), kv_phys(4, 2));
    push_xlat(4, 2, kv_phys(4, 2));
    do_chunk(d, 1'b1, 2, 8, 1'b1, sum_phys(4, 0), sum_phys(4, 0));
    push_xlat(4, 0, sum_phys(4, 0));
    do_sphase(d, 16, 20, 3, MODE_NORMAL);
    sphase_xlats(d, 20);
    do_aphase(d, 16, 330, 20, 21, '{9, 2, 0}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("FP8 summary chunk");
    bdelay_min = 5;
    bdelay_max = 60;

    // A held attention phase over the next descriptor's first scoring phase: each
    // descriptor comes back with a resume record, which reports nothing
    d = desc_of(5, 1'b0, 1'b0, 1'b0, 1);
    e = desc_of(6, 1'b1, 1'b1, 1'b0, 8);
    do_desc(d);
    do_sphase(d, 16, 16, 1, MODE_NORMAL);
    sphase_xlats(d, 16);
    do_desc(e);
    do_sphase(e, 16, 20, 2, MODE_NORMAL);
    sphase_xlats(e, 20);
    do_desc(d, 1'b1);
    do_aphase(d, 16, 256, 16, 17, '{4}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_end(d);
    do_desc(e, 1'b1);
    do_aphase(e, 16, 320, 20, 20, '{1, 7}, MODE_NORMAL, pages);
    page_xlats(e, pages);
    do_end(e);
    settle("resume");

    // Abort before the scoring phase: its summary chunk and phase are skipped, smax gets
    // the scoring marker and the attention phase pushes nothing
    d = desc_of(7, 1'b0, 1'b0, 1'b0, 1);
    do_desc(d);
    settle("abort before scoring, descriptor");
    raise_abort(7);
    do_chunk(d, 1'b1, 0, 8, 1'b1, sum_phys(7, 0), sum_phys(7, 0), 1'b1);
    push_xlat(7, 0, sum_phys(7, 0));
    do_sphase(d, 16, 30, 4, MODE_ABORTED);
    sphase_xlats(d, 30);
    do_aphase(d, 16, 480, 30, 31, '{3}, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("abort before scoring");

    // Abort after the first summary step: the second closes the phase, and the attention
    // phase sends the markers of a tile without pages
    d = desc_of(8, 1'b0, 1'b0, 1'b0, 4);
    do_desc(d);
    do_sphase(d, 16, 48, 8, 1);
    sphase_xlats(d, 48, 0, 0);
    wait_for_xlat_wait("abort in scoring");
    raise_abort(8);
    sphase_xlats(d, 48, 1);
    do_aphase(d, 16, 768, 48, 48, '{7, 30}, MODE_ABORTED, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("abort in scoring");

    // Abort between the phases of a full D = 128 tile
    d = desc_of(9, 1'b1, 1'b0, 1'b0, 8);
    do_desc(d);
    do_sphase(d, 16, 20, 2, MODE_NORMAL);
    sphase_xlats(d, 20);
    settle("abort between phases, scoring");
    raise_abort(9);
    do_aphase(d, 16, 320, 20, 21, '{0, 5}, MODE_ABORTED, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("abort between phases");

    // Abort in the attention phase at D = 128: the third page step closes it
    d = desc_of(10, 1'b1, 1'b0, 1'b0, 8);
    do_desc(d);
    do_sphase(d, 16, 16, 2, MODE_NORMAL);
    sphase_xlats(d, 16);
    do_aphase(d, 16, 256, 16, 17, '{3, 7}, 2, pages);
    page_xlats(d, pages, 0, 1);
    wait_for_xlat_wait("abort in attention");
    raise_abort(10);
    page_xlats(d, pages, 2);
    do_end(d);
    settle("abort in attention");

    // A summary-table entry out of range: PAGE_RANGE, and the phase closes at that step
    d = desc_of(11, 1'b0, 1'b0, 1'b1, 1);
    do_desc(d);
    do_sphase(d, 16, 48, 8, 1);
    sphase_xlats(d, 48, 0, 1000, 1);
    exp_status.push_back('{11, ST_PAGE_RANGE});
    do_aphase(d, 16, 768, 48, 49, '{9}, MODE_ABORTED, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("summary page out of range");

    // A full selection of 32 pages
    d = desc_of(12, 1'b0, 1'b0, 1'b0, 16);
    do_desc(d);
    do_sphase(d, 16, 40, 32, MODE_NORMAL);
    sphase_xlats(d, 40);
    sel.delete();
    for (int i = 0; i < 32; i++) sel.push_back((i * 7 + 3) % 40);
    do_aphase(d, 16, 640, 40, 40, sel, MODE_NORMAL, pages);
    page_xlats(d, pages);
    do_end(d);
    settle("32 selected pages");

    // An abort of the held descriptor while the next one scores: its resume record brings
    // the abort back, and its attention phase closes with the markers
    d = desc_of(13, 1'b0, 1'b0, 1'b0, 1);
    e = desc_of(14, 1'b0, 1'b0, 1'b1, 2);
    do_desc(d);
    do_sphase(d, 16, 17, 2, MODE_NORMAL);
    sphase_xlats(d, 17);
    do_desc(e);
    do_sphase(e, 16, 33, 3, MODE_NORMAL);
    sphase_xlats(e, 33, 0, 0);
    wait_for_xlat_wait("abort of a held descriptor");
    raise_abort(13);
    sphase_xlats(e, 33, 1);
    do_desc(d, 1'b1);
    do_aphase(d, 16, 272, 17, 18, '{0, 1}, MODE_ABORTED, pages);
    page_xlats(d, pages);
    do_end(d);
    do_desc(e, 1'b1);
    do_aphase(e, 16, 528, 33, 34, '{30, 12, 1}, MODE_NORMAL, pages1);
    page_xlats(e, pages1);
    do_end(e);
    settle("abort of a held descriptor");
  endtask

  // Command checks
  task automatic check_qload(qload_cmd_t c);
    exp_qload_t e;
    if (exp_qload.size() == 0) begin
      fail($sformatf("unexpected qload command %p", c));
      return;
    end
    e = exp_qload.pop_front();
    e.c.slot0 = slot_t'(item_slot[e.item0]);
    e.c.slot1 = slot_t'(item_slot[e.item1]);
    if (c != e.c) fail($sformatf("qload command %p, expected %p", c, e.c));
    qload_use.push_back('{int'(c.slot0), 1'b1, rand_range(0, 8)});
    if (c.slot1 != c.slot0) qload_use.push_back('{int'(c.slot1), 1'b1, 0});
  endtask

  // The accumulator half of a summary QK is left open
  task automatic check_mac(mac_cmd_t c);
    exp_mac_t e;
    if (exp_mac.size() == 0) begin
      fail($sformatf("unexpected mac command %p", c));
      return;
    end
    e = exp_mac.pop_front();
    if (e.item >= 0) e.c.slot = slot_t'(item_slot[e.item]);
    if (e.c.summary) begin
      e.c.acc_half = c.acc_half;
      e.c.acc_full = c.acc_full;
    end
    if (c != e.c) fail($sformatf("mac command %p, expected %p", c, e.c));
    if (!c.no_pages) mac_use.push_back('{int'(c.slot), c.release_slot, rand_range(0, 8)});
  endtask

  // Score commands do not mask, so their row and context fields are left open, and the
  // scoring marker names no slot, bank or Q buffer
  task automatic check_smax(smax_cmd_t c);
    exp_smax_t e;
    if (exp_smax.size() == 0) begin
      fail($sformatf("unexpected smax command %p", c));
      return;
    end
    e = exp_smax.pop_front();
    if (e.item >= 0) e.c.k_slot = slot_t'(item_slot[e.item]);
    else e.c.k_slot = c.k_slot;
    if (e.loose == LOOSE_SCORE || e.loose == LOOSE_MARKER) begin
      e.c.row_pos = c.row_pos;
      e.c.group   = c.group;
      e.c.ctx_len = c.ctx_len;
      e.c.window  = c.window;
      e.c.causal  = c.causal;
    end
    if (e.loose == LOOSE_MARKER) begin
      e.c.bank = c.bank;
      e.c.qbuf = c.qbuf;
    end
    if (e.loose == LOOSE_KEY) e.c.key_pos = c.key_pos;
    if (c != e.c) fail($sformatf("smax command %p, expected %p", c, e.c));
    if (c.score && c.score_abort && !c.no_pages) cov_score_abort++;
    if (c.score && c.no_pages) cov_score_marker++;
    if (!c.no_pages) smax_use.push_back('{int'(c.k_slot), 1'b1, rand_range(0, 8)});
  endtask

  task automatic check_vslot(slot_t v);
    int it;
    if (exp_vslot.size() == 0) begin
      fail("unexpected V slot");
      return;
    end
    it = exp_vslot.pop_front();
    if (int'(v) != item_slot[it]) fail($sformatf("V slot %0d, expected %0d", v, item_slot[it]));
  endtask

  task automatic check_norm(norm_cmd_t c);
    norm_cmd_t e;
    if (exp_norm.size() == 0) begin
      fail($sformatf("unexpected norm command %p", c));
      return;
    end
    e = exp_norm.pop_front();
    if (c != e) fail($sformatf("norm command %p, expected %p", c, e));
    if (c.no_pages) cov_attention_marker++;
  endtask

  task automatic check_kvapp(kvapp_cmd_t c);
    exp_kvapp_t e;
    if (exp_kvapp.size() == 0) begin
      fail($sformatf("unexpected kvapp command %p", c));
      return;
    end
    e = exp_kvapp.pop_front();
    if (e.item >= 0) e.c.slot = slot_t'(item_slot[e.item]);
    e.c.tag0 = c.tag0;
    e.c.tag1 = c.tag1;
    if (c != e.c) fail($sformatf("kvapp command %p, expected %p", c, e.c));
    if (!c.desc_end && (c.page0 == c.page1) != (c.tag0 == c.tag1))
      fail("kvapp tags and pages apart");
    if (!c.desc_end) kvapp_q.push_back(c);
  endtask

  task automatic check_add();
    exp_add_t e;
    if (exp_add.size() == 0) begin
      fail("unexpected pending-append add");
      return;
    end
    e = exp_add.pop_front();
    if (longint'(pend_add_page) != e.page || int'(pend_add_count) != e.count ||
        pend_add_summary != e.summary) begin
      fail($sformatf(
           "add of %0d to page %0d summary %0d, expected %0d to %0d summary %0d",
           pend_add_count,
           pend_add_page,
           pend_add_summary,
           e.count,
           e.page,
           e.summary
           ));
    end
  endtask

  task automatic check_status();
    exp_status_t e;
    if (exp_status.size() == 0) begin
      fail($sformatf("unexpected status %0d for entry %0d", status, status_qid));
      return;
    end
    e = exp_status.pop_front();
    if (int'(status_qid) != e.qid || status != e.status) begin
      fail($sformatf(
           "status %0d for entry %0d, expected %0d for %0d", status, status_qid, e.status, e.qid));
    end
  endtask

  // Reads: the slot's item, its addresses, each word once, and never ahead of the writes
  // owed to its page
  task automatic check_read(rd_req_t r);
    int s, it;
    longint addr;
    addr = longint'(r.addr);
    s = int'(r.dest_index);
    if (!slot_busy[s]) begin
      fail($sformatf("read for free slot %0d", s));
      return;
    end
    it = slot_item[s];
    if (int'(r.qid) != items[it].qid) fail($sformatf("read of item %0d with entry %0d", it, r.qid));
    if (items[it].zero || item_cancel[it]) fail($sformatf("read for empty item %0d", it));
    item_issued[it]++;
    if (r.dest == DEST_SCALE) begin
      if (items[it].scale_beats == 0 || addr != items[it].scale_addr ||
          int'(r.len) != items[it].scale_beats - 1 || int'(r.dest_word) != 2 * s ||
          item_scale[it]) begin
        fail($sformatf(
             "%s item %0d: scale read %h len %0d word %0d, expected %h len %0d",
             items[it].what,
             it,
             addr,
             r.len,
             r.dest_word,
             items[it].scale_addr,
             items[it].scale_beats - 1
             ));
      end
      if (r.len == 0) cov_one_beat_scale++;
      item_scale[it] = 1'b1;
    end else if (r.dest == DEST_SLOT && items[it].sub && int'(r.dest_word) >= SUBSCALE_WORD) begin
      if (addr != items[it].sub_addr || int'(r.len) != items[it].sub_beats - 1 ||
          item_sub[it]) begin
        fail($sformatf("%s item %0d: sub-scale read %h len %0d", items[it].what, it, addr, r.len));
      end
      item_sub[it] = 1'b1;
    end else if (r.dest == DEST_SLOT) begin
      if (addr != items[it].base + 32 * longint'(r.dest_word) ||
          int'(r.dest_word) + int'(r.len) >= items[it].beats) begin
        fail($sformatf(
             "%s item %0d: read %h word %0d len %0d, base %h of %0d beats",
             items[it].what,
             it,
             addr,
             r.dest_word,
             r.len,
             items[it].base,
             items[it].beats
             ));
      end
      for (int w = int'(r.dest_word); w <= int'(r.dest_word) + int'(r.len) && w < 64; w++) begin
        if (item_words[it][w]) fail($sformatf("item %0d: word %0d read twice", it, w));
        item_words[it][w] = 1'b1;
      end
    end else begin
      fail("read with a walk or descriptor destination");
    end
    if (items[it].phys >= 0 && items[it].required != 0) begin
      int got;
      got = acked.exists(items[it].phys) ? acked[items[it].phys] : 0;
      if (got < items[it].required) begin
        fail($sformatf(
             "%s item %0d: page %0d read with %0d of %0d writes answered",
             items[it].what,
             it,
             items[it].phys,
             got,
             items[it].required
             ));
      end
      if (items[it].what == "summary") cov_summary_after_append++;
    end
  endtask

  task automatic item_complete(int it, int s);
    if (!item_cancel[it] && !items[it].zero) begin
      for (int w = 0; w < items[it].beats; w++) begin
        if (!item_words[it][w]) fail($sformatf("item %0d: word %0d never read", it, w));
      end
      if (items[it].scale_beats != 0 && !item_scale[it]) fail($sformatf("item %0d: no scale", it));
      if (items[it].sub && !item_sub[it]) fail($sformatf("item %0d: no sub-scales", it));
    end
  endtask

  function automatic bit slot_filled(int s);
    return slot_busy[s] && slot_done[s] == slot_bursts[s];
  endfunction

  task automatic free_user(int s, string who);
    if (!slot_busy[s] || slot_users[s] == 0) begin
      fail($sformatf("%s releases slot %0d that is not held", who, s));
      return;
    end
    slot_users[s]--;
    if (slot_users[s] == 0) slot_busy[s] = 1'b0;
  endtask

  task automatic run_uses(ref use_t q[$], input string who);
    if (q.size() == 0 || !slot_filled(q[0].slot)) return;
    if (q[0].delay > 0) begin
      q[0].delay--;
      return;
    end
    if (q[0].give_back) free_user(q[0].slot, who);
    void'(q.pop_front());
  endtask

  // kvapp model: read the rows, then write or give back the counts per page
  task automatic run_kvapp();
    kvapp_cmd_t c;
    int per, limit;
    if (kvapp_q.size() == 0 || !slot_filled(int'(kvapp_q[0].slot))) return;
    if (kvapp_wait > 0) begin
      kvapp_wait--;
      return;
    end
    c = kvapp_q.pop_front();
    kvapp_wait = rand_range(0, 8);
    free_user(int'(c.slot), "kvapp");
    per = c.summary ? 2 : (c.int4 ? 6 : 4);
    for (int j = 0; j <= int'(c.tokens_m1); j++) begin
      bit second;
      second = (int'(c.pos) + j) / 16 != int'(c.pos) / 16;
      if (c.aborted) begin
        withdraws.push_back('{second ? int'(c.tag1) : int'(c.tag0), per});
      end else begin
        for (int k = 0; k < per; k++) begin
          bresp_t b;
          b.due  = cycle + longint'(rand_range(bdelay_min, bdelay_max));
          b.tag  = second ? int'(c.tag1) : int'(c.tag0);
          b.phys = second ? longint'(c.page1) : longint'(c.page0);
          bresps.push_back(b);
        end
      end
    end
  endtask

  // Clocked models
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    rng_state = 64'h5851_f42d_4c95_7f2d ^ longint'(seed);
    void'(rand32());
    errors = 0;
    done = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    xlat_valid = 1'b0;
    xlat = '0;
    abort = '0;
    alloc_ready = 1'b0;
    alloc_slot = '0;
    rd_req_ready = 1'b0;
    qload_ready = 1'b0;
    mac_ready = 1'b0;
    smax_ready = 1'b0;
    vslot_ready = 1'b0;
    norm_ready = 1'b0;
    kvapp_ready = 1'b0;
    wr_resp_valid = 1'b0;
    wr_resp = '0;
    withdraw_valid = 1'b0;
    withdraw_tag = '0;
    withdraw_count = '0;
    for (int q = 0; q < QUEUE_DEPTH; q++) abort_r[q] = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_busy[s]  = 1'b0;
      slot_users[s] = 0;
    end

    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      cycle++;

      // Handshakes of the cycle that just ended
      if (rec_valid && rec_ready) void'(recs.pop_front());
      if (xlat_valid && xlat_ready) void'(xlats.pop_front());
      if (status_valid) check_status();
      if (pend_add_valid) check_add();
      if (seg_valid && seg_park && seg.scale_one) cov_summary_parked++;
      if (u_seq.info_push_ready == 1'b0) cov_info_full++;
      if (cancel_valid) begin
        int s, it;
        s  = int'(cancel_slot);
        it = slot_item[s];
        if (!slot_busy[s]) begin
          fail($sformatf("cancel of free slot %0d", s));
        end else begin
          if (!aborted[items[it].qid]) fail($sformatf("cancel of item %0d, not aborted", it));
          if (int'(cancel_bursts) != item_issued[it]) fail("cancel count is not the bursts issued");
          item_cancel[it] = 1'b1;
          slot_bursts[s]  = int'(cancel_bursts);
          if (slot_done[s] == slot_bursts[s]) item_complete(it, s);
        end
      end
      if (alloc_valid && alloc_ready) begin
        int s, it;
        s  = int'(alloc_slot);
        it = alloc_count++;
        if ($test$plusargs("trace"))
          $display(
              "steps %0d alloc item %0d slot %0d users %0d bursts %0d",
              cycle,
              alloc_count - 1,
              s,
              alloc_users,
              alloc_bursts
          );
        if (slot_busy[s]) fail($sformatf("slot %0d granted while busy", s));
        if (it >= items.size()) begin
          fail("more slots than items");
        end else begin
          if (int'(alloc_users) != items[it].users || int'(alloc_bursts) != item_bursts(it)) begin
            fail($sformatf(
                 "%s item %0d: %0d users %0d bursts, expected %0d and %0d",
                 items[it].what,
                 it,
                 alloc_users,
                 alloc_bursts,
                 items[it].users,
                 item_bursts(
                     it
                 )
                 ));
          end
          item_slot[it]  = s;
          slot_busy[s]   = 1'b1;
          slot_users[s]  = int'(alloc_users);
          slot_item[s]   = it;
          slot_bursts[s] = int'(alloc_bursts);
          slot_done[s]   = 0;
        end
      end
      if (rd_req_valid && rd_req_ready) begin
        check_read(rd_req);
        flights.push_back('{int'(rd_req.dest_index), cycle + longint'(rand_range(2, 40))});
      end
      if (qload_valid && qload_ready) check_qload(qload);
      if (mac_valid && mac_ready) check_mac(mac);
      if (smax_valid && smax_ready) check_smax(smax);
      if (vslot_valid && vslot_ready) check_vslot(vslot);
      if (norm_valid && norm_ready) check_norm(norm);
      if (kvapp_valid && kvapp_ready) check_kvapp(kvapp);

      // Read data
      for (int i = flights.size() - 1; i >= 0; i--) begin
        if (flights[i].due <= cycle) begin
          int s;
          s = flights[i].slot;
          slot_done[s]++;
          if (slot_done[s] == slot_bursts[s]) item_complete(slot_item[s], s);
          flights.delete(i);
        end
      end

      // Consumers and writes
      run_uses(qload_use, "qload");
      run_uses(mac_use, "mac");
      run_uses(smax_use, "smax");
      run_kvapp();
      wr_resp_valid <= 1'b0;
      foreach (bresps[i]) begin
        if (bresps[i].due <= cycle) begin
          wr_resp_t r;
          r = '0;
          r.src = SRC_KVAPP;
          r.tag = WR_TAG_W'(bresps[i].tag);
          wr_resp_valid <= 1'b1;
          wr_resp <= r;
          acked[bresps[i].phys] = (acked.exists(bresps[i].phys) ? acked[bresps[i].phys] : 0) + 1;
          bresps.delete(i);
          break;
        end
      end
      withdraw_valid <= 1'b0;
      if (withdraws.size() != 0) begin
        int part;
        part = (withdraws[0].count > 2) ? 2 : withdraws[0].count;
        withdraw_valid <= 1'b1;
        withdraw_tag   <= WR_TAG_W'(withdraws[0].tag);
        withdraw_count <= WITHDRAW_W'(part);
        withdraws[0].count -= part;
        if (withdraws[0].count == 0) void'(withdraws.pop_front());
      end

      // Inputs for the next cycle. A shown record or translation stays until taken.
      if (!(rec_valid && !rec_ready)) begin
        rec_valid <= recs.size() != 0 && chance(80);
        if (recs.size() != 0) rec <= recs[0];
      end
      if (!(xlat_valid && !xlat_ready)) begin
        xlat_valid <= xlats.size() != 0 && chance(ready_percent);
        if (xlats.size() != 0) xlat <= xlats[0];
      end
      for (int q = 0; q < QUEUE_DEPTH; q++) abort[q] <= abort_r[q];
      begin
        int free_slots[$];
        free_slots.delete();
        for (int s = 0; s < NUM_SLOTS; s++) if (!slot_busy[s]) free_slots.push_back(s);
        alloc_ready <= free_slots.size() != 0 && chance(ready_percent);
        if (free_slots.size() != 0)
          alloc_slot <= slot_t'(free_slots[rand_range(0, free_slots.size()-1)]);
      end
      rd_req_ready <= chance(ready_percent) && flights.size() < 16;
      qload_ready <= qload_use.size() < 3 && chance(ready_percent);
      mac_ready <= mac_use.size() < 4 && chance(ready_percent);
      smax_ready <= smax_use.size() < 4 && chance(ready_percent);
      vslot_ready <= chance(ready_percent);
      norm_ready <= chance(ready_percent);
      kvapp_ready <= kvapp_q.size() < 2 && chance(ready_percent);
    end
  end

  // Directed cases and the verdict
  initial begin
    @(posedge clk);
    while (!rst_n) @(posedge clk);
    repeat (5) @(posedge clk);
    run_cases();
    if (items.size() != alloc_count)
      fail($sformatf("%0d of %0d items allocated", alloc_count, items.size()));
    if (cov_summary_parked == 0 || cov_summary_after_append == 0 || cov_one_beat_scale == 0 ||
        cov_score_abort == 0 || cov_score_marker == 0 || cov_attention_marker == 0 ||
        cov_info_full == 0 || cov_resume == 0 || cov_summary_chunk == 0 ||
        cov_max_selection == 0) begin
      fail("a directed case was not reached");
    end
    $display("tb_bmb_sched_steps: coverage: summary reads parked %0d, after appends %0d",
             cov_summary_parked, cov_summary_after_append);
    $display("tb_bmb_sched_steps: coverage: one-beat scale bursts %0d", cov_one_beat_scale);
    $display(
        "tb_bmb_sched_steps: coverage: closing summary steps %0d, tile-info FIFO full cycles %0d",
        cov_score_abort, cov_info_full);
    $display("tb_bmb_sched_steps: %0d items, %0d cycles, %0d errors", items.size(), cycle, errors);
    done = 1'b1;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
