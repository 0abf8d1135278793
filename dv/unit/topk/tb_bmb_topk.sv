// bmb_topk alone: random candidate streams against a sorting reference, with a reset mid-phase
module tb_bmb_topk;
  import bmb_pkg::*;

  localparam int PHASES = 3000;
  localparam int RESET_PHASE = PHASES / 2;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_REPORTS = 10;
  localparam int ENTRIES_PER_PAGE = 16;
  localparam int MAX_CAND = 2047;
  localparam int MIN_EVENTS = 20;
  localparam logic signed [KEY_W-1:0] KEY_MAX = 16'sh7fff;
  localparam logic signed [KEY_W-1:0] KEY_MIN = -16'sh8000;

  // Phase kinds
  localparam int PHASE_NORMAL = 0;
  localparam int PHASE_RANDOM_KEEP = 1;
  localparam int PHASE_MARKER = 2;
  localparam int PHASE_ABORT = 3;

  typedef struct {
    int count;
    int pages[TOPK_MAX];
  } expect_t;

  logic        clk;
  logic        rst_n;
  longint      cycle;
  int          errors;
  int unsigned rng_state;

  logic        cand_valid;
  logic        cand_ready;
  cand_t       cand;
  logic        sel_valid;
  logic        sel_ready;
  selection_t  sel;

  expect_t     expected           [$];
  int          sel_ready_percent;
  bit          driver_done;

  // Activity counts, so a run that checked nothing does not pass
  int          selections;
  int          full_selections;
  int          boundary_ties;
  int          saturated_selected;
  int          aborted_phases;
  int          held_offers;
  int          top_k_one;
  int          top_k_max;

  bmb_topk u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cand_valid(cand_valid),
      .o_cand_ready(cand_ready),
      .i_cand      (cand),
      .o_sel_valid (sel_valid),
      .i_sel_ready (sel_ready),
      .o_sel       (sel)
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
      $display("FAIL tb_bmb_topk cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Reference: a stable sort of the kept candidates, key descending, then page ascending
  function automatic bit ranks_before(int key_a, int page_a, int key_b, int page_b);
    return key_a > key_b || (key_a == key_b && page_a < page_b);
  endfunction

  function automatic expect_t reference(cand_t beats[$], int top_k);
    int keys[$];
    int pages[$];
    expect_t result;
    result.count = 0;
    foreach (result.pages[i]) result.pages[i] = 0;
    if (beats[beats.size()-1].aborted) return result;
    foreach (beats[b]) begin
      int at;
      if (!beats[b].keep) continue;
      at = keys.size();
      while (at > 0 && ranks_before(
          int'(beats[b].key), int'(beats[b].page), keys[at-1], pages[at-1]
      )) begin
        at--;
      end
      keys.insert(at, int'(beats[b].key));
      pages.insert(at, int'(beats[b].page));
    end
    result.count = (keys.size() < top_k) ? keys.size() : top_k;
    for (int i = 0; i < result.count; i++) begin
      result.pages[i] = pages[i];
      if (keys[i] == int'(KEY_MAX) || keys[i] == int'(KEY_MIN)) saturated_selected++;
    end
    if (result.count == top_k) begin
      full_selections++;
      if (keys.size() > top_k && keys[top_k] == keys[top_k-1]) boundary_ties++;
    end
    return result;
  endfunction

  // Keys: a few values shared by many entries, the two saturated values, or any value
  function automatic logic signed [KEY_W-1:0] pick_key(int mode, int palette[4]);
    case (mode)
      0: return KEY_W'(palette[random_below(4)]);
      1: return chance(50) ? (chance(50) ? KEY_MAX : KEY_MIN) : KEY_W'(palette[random_below(4)]);
      2: return KEY_W'(random_word());
      default: return chance(80) ? KEY_W'(palette[random_below(2)]) : KEY_W'(random_word());
    endcase
  endfunction

  // One phase as smax sends it: 16 entries per summary page, pages from 0, keep below the
  // candidate count, last on entry 15 of the last page. An aborted phase stops at any page
  // with the abort on its last entry, and a marker is a single empty beat.
  function automatic void make_phase(int kind, output cand_t beats[$], output int top_k);
    int cand_count;
    int summary_pages;
    int key_mode;
    int palette[4];
    int pick;
    cand_t beat;
    beats.delete();
    pick = random_below(5);
    case (pick)
      0: top_k = 1;
      1: top_k = TOPK_MAX;
      default: top_k = 1 + random_below(TOPK_MAX);
    endcase
    if (top_k == 1) top_k_one++;
    if (top_k == TOPK_MAX) top_k_max++;
    if (chance(70)) cand_count = 1 + random_below(64);
    else if (chance(85)) cand_count = 1 + random_below(512);
    else cand_count = 1 + random_below(MAX_CAND);
    summary_pages = (cand_count + ENTRIES_PER_PAGE - 1) / ENTRIES_PER_PAGE;
    if (kind == PHASE_ABORT) summary_pages = 1 + random_below(summary_pages);
    key_mode = random_below(4);
    foreach (palette[i]) palette[i] = int'($signed(KEY_W'(random_word())));
    if (chance(30)) palette[0] = int'(KEY_MAX);
    if (kind == PHASE_MARKER) begin
      beat = '0;
      beat.last = 1'b1;
      beat.aborted = 1'b1;
      beat.top_k = TOPK_W'(top_k);
      beats.push_back(beat);
      return;
    end
    for (int page = 0; page < summary_pages * ENTRIES_PER_PAGE; page++) begin
      beat.key = pick_key(key_mode, palette);
      beat.page = LPAGE_W'(page);
      beat.keep = (kind == PHASE_RANDOM_KEEP) ? chance(60) : page < cand_count;
      beat.last = page == summary_pages * ENTRIES_PER_PAGE - 1;
      beat.aborted = beat.last && kind == PHASE_ABORT;
      beat.top_k = TOPK_W'(top_k);
      beats.push_back(beat);
    end
  endfunction

  // smax side. We write the port at most once per time step, because Verilator kept the
  // first of two nonblocking writes that this task made in one step.
  task automatic send(cand_t beat, int gap_percent);
    cand_valid <= 1'b1;
    cand <= beat;
    @(posedge clk);
    while (!cand_ready) @(posedge clk);
    if (chance(gap_percent)) idle(gap_percent);
  endtask

  task automatic idle(int gap_percent);
    cand_valid <= 1'b0;
    cand <= cand_t'({random_word(), random_word()});
    do @(posedge clk); while (chance(gap_percent));
  endtask

  initial begin
    int unsigned seed;
    cand_t beats[$];
    int top_k;
    int kind;
    int gap_percent;
    int cut;
    int pick;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = seed * 32'h9e3779b9 + 1;
    $display("tb_bmb_topk seed %0d", seed);
    cycle = 0;
    errors = 0;
    driver_done = 1'b0;
    selections = 0;
    full_selections = 0;
    boundary_ties = 0;
    saturated_selected = 0;
    aborted_phases = 0;
    held_offers = 0;
    top_k_one = 0;
    top_k_max = 0;
    sel_ready_percent = 50;
    cand_valid = 1'b0;
    cand = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      pick = random_below(20);
      case (pick)
        0, 1: kind = PHASE_MARKER;
        2, 3: kind = PHASE_ABORT;
        4, 5, 6: kind = PHASE_RANDOM_KEEP;
        default: kind = PHASE_NORMAL;
      endcase
      make_phase(kind, beats, top_k);
      gap_percent = chance(50) ? 0 : random_below(60);
      if (phase % 50 == 0)
        sel_ready_percent = chance(30) ? 2 + random_below(10) : 10 + random_below(91);

      // A reset part way through a phase, with the selection before it possibly waiting
      if (phase == RESET_PHASE) begin
        cut = random_below(beats.size());
        for (int b = 0; b < cut; b++) send(beats[b], gap_percent);
        cand_valid <= 1'b0;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        expected.delete();
        rst_n <= 1'b1;
        @(posedge clk);
      end

      if (beats[beats.size()-1].aborted) aborted_phases++;
      expected.push_back(reference(beats, top_k));
      foreach (beats[b]) send(beats[b], gap_percent);
    end
    idle(0);
    driver_done = 1'b1;
  end

  // sched side: random backpressure, and every selection against the reference
  task automatic check_selection();
    expect_t want;
    if (expected.size() == 0) begin
      fail("selection without a phase");
      return;
    end
    want = expected.pop_front();
    selections++;
    if (int'(sel.count) != want.count) begin
      fail($sformatf("selection %0d: count %0d, expected %0d", selections, sel.count, want.count));
    end
    for (int i = 0; i < TOPK_MAX; i++) begin
      if (int'(sel.pages[i]) != (i < want.count ? want.pages[i] : 0)) begin
        fail($sformatf(
             "selection %0d: rank %0d page %0d, expected %0d",
             selections,
             i,
             sel.pages[i],
             i < want.count ? want.pages[i] : 0
             ));
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    sel_ready <= rst_n && chance(sel_ready_percent);
    if (rst_n) begin
      if (sel_valid && cand_valid) held_offers <= held_offers + 1;
      if (sel_valid && cand_ready) fail("candidate port ready while a selection waits");
      if (sel_valid && sel_ready) check_selection();
    end
  end

  // End and watchdog
  initial begin
    bit finished;
    finished = 1'b0;
    while (!finished && cycle < WATCHDOG_CYCLES) begin
      @(negedge clk);
      finished = driver_done && expected.size() == 0;
    end
    if (!finished) begin
      fail($sformatf("watchdog, %0d selections, %0d expected left", selections, expected.size()));
    end
    $display(
        "tb_bmb_topk: %0d selections, %0d full, %0d boundary ties, %0d saturated keys selected, %0d aborted, %0d cycles held with a candidate waiting, %0d cycles",
        selections, full_selections, boundary_ties, saturated_selected, aborted_phases,
        held_offers, cycle);
    if (full_selections < MIN_EVENTS || boundary_ties < MIN_EVENTS ||
        saturated_selected < MIN_EVENTS || aborted_phases < MIN_EVENTS ||
        held_offers < MIN_EVENTS || top_k_one < MIN_EVENTS || top_k_max < MIN_EVENTS) begin
      fail("too little traffic reached the checks");
    end
    if (errors == 0) begin
      $display("PASS tb_bmb_topk");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_bmb_topk: %0d errors", errors);
    end
  end

endmodule
