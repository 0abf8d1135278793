// bmb_bwalk alone: random walk jobs on KV and summary tables against a block-table memory
// with random latency, read errors and aborts, and the rate of single-page jobs
module tb_bmb_bwalk;
  import bmb_pkg::*;

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int MAX_REPORTS = 10;
  localparam int CONTEXT_PAGES = MAX_CONTEXT / PAGE_TOKENS;
  localparam int SUMMARY_PAGES = CONTEXT_PAGES / PAGE_TOKENS;
  localparam int LINE_PAGES = 16;
  localparam int BEAT_PAGES = 8;
  localparam int LIVE = 3;
  localparam int RATE_JOBS = 32;
  localparam int RATE_LIMIT = 100;
  localparam int RATE_CONTEXT = 2048;

  typedef enum {
    PHASE_RATE,
    PHASE_RANDOM,
    PHASE_REUSE
  } phase_e;

  typedef struct {
    int desc;
    bit summary;
    int first;
    int last;
  } job_t;

  typedef struct {
    int desc;
    int qid;
    int lpage;
    logic [PAGE_W-1:0] page;
    bit out_of_range;
    longint beat;
    longint other_beat;
    bit counted;
  } expect_t;

  typedef struct {
    longint beat;
    int beats;
    int line;
    int word;
    int qid;
    longint due;
  } read_t;

  class descriptor;
    int index;
    int qid;
    bit rate;
    addr_t kv_bt;
    addr_t summary_bt;
    int pool;
    job_t jobs[$];
    int xlats_left;
    bit aborted;
    longint abort_at;
    int reads[longint];
    int needs[longint];
    bit lines[longint];
  endclass

  logic                          clk;
  logic                          rst_n;
  longint                        cycle;
  int                            errors;
  int unsigned                   rng_state;

  logic                          job_valid;
  logic                          job_ready;
  walk_job_t                     job;
  logic                          xlat_valid;
  logic                          xlat_ready;
  walk_xlat_t                    xlat;
  logic                          rd_req_valid;
  logic                          rd_req_ready;
  rd_req_t                       rd_req;
  logic                          walk_beat_valid;
  logic        [            1:0] walk_beat_line;
  word_addr_t                    walk_beat_word;
  logic        [ AXI_DATA_W-1:0] walk_beat_data;
  logic                          walk_done_valid;
  logic        [            1:0] walk_done_line;
  logic                          walk_done_error;
  logic                          retire_valid;
  qid_t                          retire_qid;
  logic        [QUEUE_DEPTH-1:0] abort;
  logic        [QUEUE_DEPTH-1:0] walk_busy;

  // Memory, one 32-byte beat per entry, and the beats that answer with an error
  logic        [ AXI_DATA_W-1:0] memory             [longint];
  bit                            bad_beat           [longint];
  longint                        next_table_beat;

  // Run state
  descriptor                     live               [          $];
  descriptor                     by_qid             [QUEUE_DEPTH];
  expect_t                       expected           [          $];
  read_t                         inflight           [          $];
  read_t                         sending;
  bit                            sending_valid;
  int                            sending_beat;
  job_t                          offered;
  int                            descs_made;
  int                            descs_retired;
  int                            descs_total;
  int                            lat_min;
  int                            lat_max;
  int                            req_ready_percent;
  int                            xlat_ready_percent;
  int                            job_gap_percent;
  int                            bad_per_mille;
  int                            abort_percent;
  int                            rate_trials;
  phase_e                        phase;
  bit                            check_lpage;
  longint                        xlats_seen;
  longint                        reads_seen;
  longint                        skips_seen;
  int                            aborts_made;
  int                            exact_checked;
  int                            mixed_descs;

  // Rate of single-page jobs
  longint                        rate_start;
  int                            rate_count;
  longint                        rate_total;
  longint                        rate_worst;
  longint                        rate_best;
  int                            rate_done;

  bmb_bwalk u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .o_xlat_valid     (xlat_valid),
      .i_xlat_ready     (xlat_ready),
      .o_xlat           (xlat),
      .o_rd_req_valid   (rd_req_valid),
      .i_rd_req_ready   (rd_req_ready),
      .o_rd_req         (rd_req),
      .i_walk_beat_valid(walk_beat_valid),
      .i_walk_beat_line (walk_beat_line),
      .i_walk_beat_word (walk_beat_word),
      .i_walk_beat_data (walk_beat_data),
      .i_walk_done_valid(walk_done_valid),
      .i_walk_done_line (walk_done_line),
      .i_walk_done_error(walk_done_error),
      .i_retire_valid   (retire_valid),
      .i_retire_qid     (retire_qid),
      .i_abort          (abort),
      .o_walk_busy      (walk_busy)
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

  function automatic int random_range(int low, int high);
    return low + random_below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return random_below(100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL tb_bmb_bwalk cycle %0d: %s", cycle, message);
    end
  endfunction

  // Tables
  // A table starts on any beat, so some of its lines sit on two 4 KB pages. Most entries
  // are below the pool size and a few at or above it.
  function automatic addr_t make_table(int entries, int pool);
    longint first_beat;
    first_beat = next_table_beat + longint'(random_below(200));
    if (chance(30)) begin
      first_beat = (first_beat | 127) - longint'(2 * random_below(4));
    end
    for (int b = 0; b < (entries + BEAT_PAGES - 1) / BEAT_PAGES; b++) begin
      logic [AXI_DATA_W-1:0] data;
      for (int e = 0; e < BEAT_PAGES; e++) begin
        data[e*PAGE_W+:PAGE_W] = chance(3) ? PAGE_W'(pool + random_below(3)) :
            chance(2) ? PAGE_W'(random_word() | 32'h8000_0000) : PAGE_W'(random_below(pool));
      end
      memory[first_beat+b] = data;
      if (random_below(1000) < bad_per_mille) begin
        bad_beat[first_beat+b] = 1'b1;
      end
    end
    next_table_beat = first_beat + longint'((entries + BEAT_PAGES - 1) / BEAT_PAGES) + 64;
    return addr_t'(first_beat << 5);
  endfunction

  function automatic logic [PAGE_W-1:0] table_entry(addr_t bt, int page);
    longint beat;
    beat = longint'(bt >> 5) + longint'(page / BEAT_PAGES);
    return memory[beat][(page%BEAT_PAGES)*PAGE_W+:PAGE_W];
  endfunction

  function automatic void add_job(descriptor d, bit summary, int first, int last);
    job_t j;
    j.desc = d.index;
    j.summary = summary;
    j.first = first;
    j.last = last;
    d.jobs.push_back(j);
    d.xlats_left += last - first + 1;
    for (int line = first / LINE_PAGES; line <= last / LINE_PAGES; line++) begin
      d.lines[{summary, 32'(line)}] = 1'b1;
    end
  endfunction

  // Job mixes: dense tiles, a sparse tile's summary job, single-page jobs and window, and
  // a descriptor kept within four lines across both tables, whose line numbers overlap
  function automatic descriptor make_descriptor();
    descriptor d;
    int kind;
    int pages;
    bit rate;
    rate = phase == PHASE_RATE;
    d = new();
    d.index = descs_made;
    d.qid = descs_made % QUEUE_DEPTH;
    d.rate = rate;
    d.pool = random_range(64, 100000);
    d.abort_at = -1;
    descs_made++;
    kind = rate ? 1 : phase == PHASE_REUSE ? 3 : random_below(3);
    pages = rate ? RATE_CONTEXT : chance(50) ? random_range(1, CONTEXT_PAGES) : random_range(1, 80);

    // Descriptors of one sequence share the KV table
    if (kind < 3 && !rate && descs_made > 1 && chance(25) && live.size() != 0) begin
      d.kv_bt = live[$].kv_bt;
      d.summary_bt = live[$].summary_bt;
      d.pool = live[$].pool;
      pages = 80;
    end else begin
      d.kv_bt = make_table(CONTEXT_PAGES, d.pool);
      d.summary_bt = make_table(SUMMARY_PAGES, d.pool);
    end

    case (kind)
      0: begin
        int tiles;
        if (chance(50)) begin
          int first;
          first = random_below(pages);
          add_job(d, 1'b0, first, random_range(first, pages - 1 < first + 8 ? pages - 1 : first + 8
                  ));
        end
        tiles = random_range(1, 4);
        for (int t = 0; t < tiles; t++) begin
          add_job(d, 1'b0, 0, random_range(pages / 2, pages - 1));
        end
      end
      1: begin
        int tiles;
        tiles = rate ? 1 : random_range(1, 3);
        if (pages < 2) pages = 2;
        for (int t = 0; t < tiles; t++) begin
          int cand;
          int selected;
          cand = rate ? pages - 4 : random_range(1, pages - 1);
          selected = rate ? RATE_JOBS : random_range(1, cand < 32 ? cand : 32);
          if (!rate) add_job(d, 1'b1, 0, (cand - 1) / PAGE_TOKENS);
          for (int s = 0; s < selected; s++) begin
            int page;
            page = random_below(cand);
            add_job(d, 1'b0, page, page);
          end
          add_job(d, 1'b0, cand, pages - 1);
        end
      end
      // One descriptor in sixteen fills every line, and the others of the round use one
      // line, so lines kept past retirement would be hit when the entry comes round again
      3: begin
        if (d.qid == 0) begin
          add_job(d, 1'b0, 0, 4 * LINE_PAGES - 1);
        end else begin
          add_job(d, 1'b0, random_below(LINE_PAGES), LINE_PAGES - 1);
        end
      end
      default: begin
        int kv_lines;
        int kv_first;
        int summary_lines;
        int count;
        summary_lines = random_range(0, 2);
        kv_lines = random_range(1, 4 - summary_lines);
        kv_first = random_below(CONTEXT_PAGES / LINE_PAGES - kv_lines + 1);
        if (chance(50)) kv_first = 0;
        count = random_range(2, 12);
        mixed_descs++;
        for (int n = 0; n < count; n++) begin
          int first;
          int last;
          if (summary_lines != 0 && chance(35)) begin
            first = random_below(summary_lines * LINE_PAGES);
            last  = chance(50) ? first : random_range(first, summary_lines * LINE_PAGES - 1);
            add_job(d, 1'b1, first, last);
          end else begin
            first = kv_first * LINE_PAGES + random_below(kv_lines * LINE_PAGES);
            last = chance(50) ? first : random_range(first, (kv_first + kv_lines) * LINE_PAGES - 1);
            add_job(d, 1'b0, first, last);
          end
        end
      end
    endcase

    if (!rate && chance(abort_percent)) begin
      d.abort_at = cycle + longint'(random_range(1, 3000));
    end
    live.push_back(d);
    by_qid[d.qid] = d;
    return d;
  endfunction

  // Beats of a job, counted once per job that needs them
  function automatic void job_taken(job_t j);
    descriptor d;
    addr_t bt;
    d  = by_qid[j.desc%QUEUE_DEPTH];
    bt = j.summary ? d.summary_bt : d.kv_bt;
    for (int b = j.first / BEAT_PAGES; b <= j.last / BEAT_PAGES; b++) begin
      d.needs[longint'(bt>>5)+longint'(b)] += 1;
    end
    for (int p = j.first; p <= j.last; p++) begin
      expect_t e;
      e.desc = d.index;
      e.qid = d.qid;
      e.lpage = p;
      e.page = table_entry(bt, p);
      e.out_of_range = e.page >= PAGE_W'(d.pool);
      e.beat = longint'(bt >> 5) + longint'(p / BEAT_PAGES);
      e.other_beat = longint'(bt >> 5) + longint'((p / BEAT_PAGES) ^ 1);
      e.counted = d.rate && j.first == j.last;
      expected.push_back(e);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Jobs in program order, one descriptor after another
  task automatic drive_jobs();
    if (!rst_n) begin
      job_valid <= 1'b0;
      job <= '0;
    end else begin
      if (job_valid && job_ready) begin
        job_taken(offered);
        job_valid <= 1'b0;
      end
      if (!job_valid || job_ready) begin
        descriptor d;
        d = null;
        foreach (live[i]) begin
          if (d == null && live[i].jobs.size() != 0 && !live[i].aborted) d = live[i];
        end
        if (d != null && !chance(job_gap_percent)) begin
          walk_job_t next;
          offered = d.jobs.pop_front();
          next = '0;
          next.qid = qid_t'(d.qid);
          next.summary = offered.summary;
          next.first_page = page_t'(offered.first);
          next.last_page = page_t'(offered.last);
          next.bt_ptr = offered.summary ? d.summary_bt : d.kv_bt;
          next.pool_pages = page_t'(d.pool);
          job_valid <= 1'b1;
          job <= next;
          if (d.rate && rate_count == 0 && rate_start < 0) rate_start = cycle;
        end
      end
    end
  endtask

  // Block-table memory with a random latency and one beat a cycle on the return port
  task automatic run_memory();
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      walk_beat_valid <= 1'b0;
      walk_done_valid <= 1'b0;
      sending_valid = 1'b0;
    end else begin
      walk_beat_valid <= 1'b0;
      walk_done_valid <= 1'b0;

      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        descriptor d;
        r.beat  = longint'(rd_req.addr >> 5);
        r.beats = int'(rd_req.len) + 1;
        r.line  = int'(rd_req.dest_index);
        r.word  = int'(rd_req.dest_word);
        r.qid   = int'(rd_req.qid);
        r.due   = cycle + longint'(random_range(lat_min, lat_max));
        reads_seen++;
        if (rd_req.addr[4:0] != '0 || rd_req.dest != DEST_WALK || r.beats > 2 ||
            r.line > 3 || r.word + r.beats > 2) begin
          fail($sformatf("malformed block-table read at %h len %0d", rd_req.addr, rd_req.len));
        end
        if (r.beats == 2 && (r.beat & 127) == 127) begin
          fail($sformatf("2-beat block-table read crosses 4 KB at %h", rd_req.addr));
        end
        d = by_qid[r.qid];
        for (int b = 0; b < r.beats; b++) begin
          if (d == null || !d.needs.exists(r.beat + b)) begin
            fail($sformatf(
                 "entry %0d read beat %h that none of its jobs needs", r.qid, (r.beat + b) << 5));
          end else begin
            d.reads[r.beat+b] += 1;
          end
        end
        inflight.push_back(r);
      end

      if (!sending_valid) begin
        int pick;
        pick = -1;
        foreach (inflight[i]) begin
          if (inflight[i].due <= cycle && (pick < 0 || inflight[i].due < inflight[pick].due)) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          sending = inflight[pick];
          inflight.delete(pick);
          sending_valid = 1'b1;
          sending_beat  = 0;
        end
      end

      if (sending_valid) begin
        longint beat;
        bit error;
        beat = sending.beat + longint'(sending_beat);
        walk_beat_valid <= 1'b1;
        walk_beat_line  <= 2'(sending.line);
        walk_beat_word  <= word_addr_t'(sending.word + sending_beat);
        walk_beat_data  <= memory.exists(beat) ? memory[beat] : {(AXI_DATA_W / 32) {32'hdead_beef}};
        sending_beat++;
        if (sending_beat == sending.beats) begin
          error = 1'b0;
          for (int b = 0; b < sending.beats; b++) begin
            if (bad_beat.exists(sending.beat + b)) error = 1'b1;
          end
          walk_done_valid <= 1'b1;
          walk_done_line  <= 2'(sending.line);
          walk_done_error <= error;
          sending_valid = 1'b0;
        end
      end

      rd_req_ready <= chance(req_ready_percent);
    end
  endtask

  // Translations against the tables
  task automatic take_xlats();
    if (!rst_n) begin
      xlat_ready <= 1'b0;
    end else begin
      if (xlat_valid && xlat_ready) begin
        expect_t   e;
        descriptor d;
        xlats_seen++;
        // Translations an abort dropped are skipped over. The same logical page can come
        // from both tables, so the page number must match too.
        while (expected.size() != 0 && by_qid[expected[0].qid] != null &&
               by_qid[expected[0].qid].aborted &&
               !(expected[0].qid == int'(xlat.qid) && expected[0].lpage == int'(xlat.lpage) &&
                 (xlat.skip || expected[0].page == xlat.page))) begin
          by_qid[expected[0].qid].xlats_left--;
          void'(expected.pop_front());
        end
        if (expected.size() == 0) begin
          fail($sformatf(
               "translation of entry %0d page %0d with none expected", xlat.qid, xlat.lpage));
        end else begin
          e = expected.pop_front();
          d = by_qid[e.qid];
          d.xlats_left--;
          if (int'(xlat.qid) != e.qid || check_lpage && int'(xlat.lpage) != e.lpage) begin
            fail($sformatf(
                 "translation of entry %0d page %0d, expected entry %0d page %0d",
                 xlat.qid,
                 xlat.lpage,
                 e.qid,
                 e.lpage
                 ));
          end else if (xlat.skip) begin
            skips_seen++;
            if (!bad_beat.exists(e.beat) && !bad_beat.exists(e.other_beat)) begin
              fail($sformatf("entry %0d page %0d skipped with its line read clean", e.qid, e.lpage
                   ));
            end
            // sched aborts the descriptor on a skipped translation
            if (!d.aborted && d.abort_at < 0) d.abort_at = cycle + 2;
          end else if (bad_beat.exists(e.beat)) begin
            fail($sformatf("entry %0d page %0d translated from a failed read", e.qid, e.lpage));
          end else if (xlat.page != e.page || xlat.out_of_range != e.out_of_range) begin
            fail($sformatf(
                 "entry %0d page %0d is %h range %0b, expected %h range %0b",
                 e.qid,
                 e.lpage,
                 xlat.page,
                 xlat.out_of_range,
                 e.page,
                 e.out_of_range
                 ));
          end
          if (e.counted) begin
            rate_count++;
            if (rate_count == RATE_JOBS) begin
              longint spent;
              spent = cycle - rate_start + 1;
              rate_total += spent;
              if (spent > rate_worst) rate_worst = spent;
              if (rate_best < 0 || spent < rate_best) rate_best = spent;
              rate_done++;
            end
          end
        end
      end
      xlat_ready <= phase == PHASE_RATE || chance(xlat_ready_percent);
    end
  endtask

  // Aborts, retirement in ring order and the read-count rules
  task automatic run_queue();
    if (!rst_n) begin
      abort <= '0;
      retire_valid <= 1'b0;
      retire_qid <= '0;
    end else begin
      retire_valid <= 1'b0;
      foreach (live[i]) begin
        if (!live[i].aborted && live[i].abort_at >= 0 && cycle >= live[i].abort_at) begin
          live[i].aborted = 1'b1;
          aborts_made++;
          abort[live[i].qid] <= 1'b1;
        end
      end

      if (live.size() != 0) begin
        descriptor d;
        bit offered_now;
        d = live[0];
        offered_now = job_valid && int'(job.qid) == d.qid;
        if (!retire_valid && !walk_busy[d.qid] && !offered_now &&
            (d.aborted || d.jobs.size() == 0 && d.xlats_left == 0)) begin
          retire_valid <= 1'b1;
          retire_qid   <= qid_t'(d.qid);
          abort[d.qid] <= 1'b0;
          check_reads(d);
          while (expected.size() != 0 && expected[0].desc == d.index) begin
            void'(expected.pop_front());
          end
          void'(live.pop_front());
          descs_retired++;
          if (d.rate) begin
            rate_count = 0;
            rate_start = -1;
          end
        end
      end

      if (live.size() < (phase == PHASE_RANDOM ? LIVE : 1) && descs_made < descs_total) begin
        void'(make_descriptor());
      end
    end
  endtask

  // Within four lines every needed beat is read exactly once, beyond that at most once
  // per job that needs it and at least once
  function automatic void check_reads(descriptor d);
    if (d.aborted) return;
    if (d.lines.size() <= 4) exact_checked++;
    foreach (d.needs[beat]) begin
      int reads;
      reads = d.reads.exists(beat) ? d.reads[beat] : 0;
      if (d.lines.size() <= 4 && reads != 1) begin
        fail($sformatf(
             "entry %0d (%0d lines) read beat %h %0d times", d.qid, d.lines.size(), beat << 5, reads
             ));
      end else if (reads < 1 || reads > d.needs[beat]) begin
        fail($sformatf(
             "entry %0d read beat %h %0d times for %0d jobs", d.qid, beat << 5, reads, d.needs[beat]
             ));
      end
    end
  endfunction

  // A read still to be answered keeps its entry busy
  always @(negedge clk) begin
    if (rst_n) begin
      foreach (inflight[i]) begin
        if (!walk_busy[inflight[i].qid])
          fail($sformatf("entry %0d not busy with a read out", inflight[i].qid));
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    take_xlats();
    run_memory();
    drive_jobs();
    run_queue();
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 150;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 300;
    if (!$value$plusargs("descs=%d", descs_total)) descs_total = 300;
    if (!$value$plusargs("rate_trials=%d", rate_trials)) rate_trials = 20;
    if (!$value$plusargs("bad=%d", bad_per_mille)) bad_per_mille = 3;
    if (!$value$plusargs("aborts=%d", abort_percent)) abort_percent = 8;
    check_lpage = !$test$plusargs("no_lpage");
    rng_state = seed * 32'h9e3779b9 + 1;
    req_ready_percent = 100;
    xlat_ready_percent = 100;
    job_gap_percent = 0;
    cycle = 0;
    errors = 0;
    next_table_beat = 64'h40_0000 + longint'(random_below(1000));
    descs_made = 0;
    descs_retired = 0;
    xlats_seen = 0;
    reads_seen = 0;
    skips_seen = 0;
    aborts_made = 0;
    exact_checked = 0;
    mixed_descs = 0;
    rate_start = -1;
    rate_count = 0;
    rate_total = 0;
    rate_worst = 0;
    rate_best = -1;
    rate_done = 0;

    // Rate of 32 random single-page jobs with a ready memory and sched
    phase = PHASE_RATE;
    begin
      int saved_bad;
      int saved_total;
      saved_bad = bad_per_mille;
      saved_total = descs_total;
      bad_per_mille = 0;
      descs_total = rate_trials;
      rst_n = 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      while (descs_retired < rate_trials && cycle < longint'(WATCHDOG_CYCLES)) @(negedge clk);
      bad_per_mille = saved_bad;
      descs_total   = saved_total + rate_trials;
    end
    if (rate_done != rate_trials) begin
      fail($sformatf("rate phase finished %0d of %0d trials", rate_done, rate_trials));
    end else begin
      $display("rate %0d single-page jobs, latency %0d to %0d: %0d cycles per translation",
               RATE_JOBS, lat_min, lat_max, rate_total / (RATE_JOBS * rate_trials));
      $display("rate best %0d, worst %0d cycles per translation", rate_best / RATE_JOBS,
               rate_worst / RATE_JOBS);
      if (rate_total > longint'(RATE_LIMIT * RATE_JOBS * rate_trials)) begin
        fail($sformatf("single-page jobs slower than %0d cycles per translation", RATE_LIMIT));
      end
    end

    // Random mixes with back-pressure, read errors and aborts
    phase = PHASE_RANDOM;
    req_ready_percent = 70;
    xlat_ready_percent = 80;
    job_gap_percent = 20;
    while (descs_retired < descs_total && cycle < longint'(WATCHDOG_CYCLES)) @(negedge clk);

    // Entries used again, starting the round at entry 0
    phase = PHASE_REUSE;
    descs_total = descs_made + 3 * QUEUE_DEPTH + (QUEUE_DEPTH - descs_made % QUEUE_DEPTH);
    while (descs_retired < descs_total && cycle < longint'(WATCHDOG_CYCLES)) @(negedge clk);
    if (descs_retired != descs_total) begin
      fail($sformatf("watchdog, %0d of %0d descriptors retired", descs_retired, descs_total));
    end
    repeat (4) @(negedge clk);
    if (walk_busy != '0) fail("walk_busy set after the last descriptor");
    if (mixed_descs == 0 || exact_checked == 0) fail("no descriptor within four lines checked");
    $display("tb_bmb_bwalk: %0d descriptors (%0d aborted, %0d within four lines)", descs_retired,
             aborts_made, exact_checked);
    $display("tb_bmb_bwalk: %0d translations (%0d skipped), %0d reads in %0d cycles", xlats_seen,
             skips_seen, reads_seen, cycle);
    if (errors == 0) begin
      $display("PASS tb_bmb_bwalk");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_bmb_bwalk: %0d errors", errors);
    end
  end

endmodule
