// Unit test of bmb_smax and bmb_norm against gen_vectors.py, with models of sched, mac, qload, kvbuf and wdma

// The models keep their own counters with blocking assignments inside clocked blocks
/* verilator lint_off BLKSEQ */
module tb_bmb_smax;

  import bmb_pkg::*;

  localparam int MAX_CASES = 32;
  localparam int MAX_CMDS = 4096;
  localparam int MAX_PAGES = 4096;
  localparam int MAX_TILES = 64;
  localparam int MAX_NORMS = 128;
  localparam int MAX_CANDS = 4096;
  localparam int CAND_HOLD_MAX = 150;
  localparam int WATCHDOG_IDLE = 20000;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_REPORTS = 20;
  localparam int QIDS = 16;
  localparam int V_READY_MAX = 300;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Vectors of the running case
  string vec_dir;
  string case_dir;
  int cmd_count;
  int page_count;
  int tile_count;
  int norm_count;
  int done_count;
  int cand_count;
  bit rate_mode;
  int rate_page_cycles;

  logic [ $bits(smax_cmd_t)-1:0] cmd_mem      [MAX_CMDS];
  logic [                 511:0] page_mem     [MAX_PAGES];
  logic [                 127:0] exp_mem      [MAX_PAGES];
  bit                            page_d128    [MAX_PAGES];
  bit                            page_last    [MAX_PAGES];
  bit                            page_score   [MAX_PAGES];
  logic [                   7:0] page_tile    [MAX_PAGES];
  logic [        $bits(cand_t):0] cand_mem     [MAX_CANDS];
  int                            d128_pages;
  logic [       SCORE_ROW_W-1:0] score_mem    [MAX_PAGES*MAX_ROWS];
  logic [                  31:0] qscale_mem   [MAX_TILES*MAX_ROWS];
  logic [    $bits(p_row_t)-1:0] pexp_mem     [MAX_PAGES*MAX_ROWS];
  logic [$bits(row_state_t)-1:0] rowexp_mem   [MAX_TILES*MAX_ROWS];
  logic [ $bits(norm_cmd_t)-1:0] norm_mem     [MAX_NORMS];
  logic [        ACC_WORD_W-1:0] acc_mem      [MAX_TILES*ACC_WORDS];
  qid_t                          done_mem     [MAX_NORMS];
  int                            tile_rows    [MAX_TILES];
  int                            tile_page_end[MAX_TILES];
  norm_cmd_t                     tile_cmd     [MAX_TILES];
  logic [        AXI_DATA_W-1:0] wexp_data    [logic [AXI_ADDR_W-1:0]];
  logic [        AXI_STRB_W-1:0] wexp_mask    [logic [AXI_ADDR_W-1:0]];
  logic [        AXI_STRB_W-1:0] wgot_mask    [logic [AXI_ADDR_W-1:0]];
  int                            qid_bytes    [QIDS];
  int                            total_bytes;

  int errors = 0;
  longint cycle;
  longint last_progress;

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL tb_bmb_smax %s cycle %0d: %s", case_dir, cycle, message);
    end
  endtask

  function automatic int meta_value(input string key);
    int handle;
    string name;
    int value;
    handle = $fopen({case_dir, "/meta.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL tb_bmb_smax: no %s/meta.txt", case_dir);
    end
    while ($fscanf(handle, "%s %d", name, value) == 2) begin
      if (name == key) begin
        $fclose(handle);
        return value;
      end
    end
    $fclose(handle);
    $fatal(1, "FAIL tb_bmb_smax: %s/meta.txt has no %s", case_dir, key);
    return 0;
  endfunction

  // Random stalls, none in rate mode
  function automatic bit chance(input int percent);
    return !rate_mode && $urandom_range(99) < percent;
  endfunction

  // DUTs
  logic                                        cmd_valid;
  logic                                        cmd_ready;
  smax_cmd_t                                   cmd;
  logic       [         1:0]                   score_full;
  logic                                        score_rd_valid;
  logic                                        score_rd_bank;
  row_t                                        score_rd_row;
  logic       [SCORE_ROW_W-1:0]                score_rd_data;
  logic                                        score_release_valid;
  logic                                        score_release_bank;
  logic       [         1:0]                   p_full;
  logic                                        p_rd_valid;
  logic                                        p_rd_buf;
  row_t                                        p_rd_row;
  p_row_t                                      p_rd_data;
  logic                                        p_release_valid;
  logic                                        p_release_buf;
  logic                                        qbuf_marker_valid;
  logic       [         1:0]                   qbuf_ready;
  logic       [         1:0][MAX_ROWS-1:0][QMANT_W-1:0] qscale_mant;
  expo_t      [         1:0][MAX_ROWS-1:0]     qscale_exp;
  logic                                        qbuf_release_valid;
  logic                                        qbuf_release_buf;
  logic                                        scale_rd_valid;
  word_addr_t                                  scale_rd_word;
  logic                                        scale_rd_grant;
  logic       [ AXI_DATA_W-1:0]                scale_rd_data;
  logic                                        release_valid;
  slot_t                                       release_slot;
  logic                                        vslot_valid;
  logic                                        vslot_ready;
  slot_t                                       vslot;
  logic       [  NUM_SLOTS-1:0]                slot_ready;
  logic                                        exp_rd_valid;
  slot_t                                       exp_rd_slot;
  logic                                        exp_rd_d128;
  logic                                        exp_rd_v;
  kv_exp_t    [PAGE_TOKENS-1:0]                exp_rd_data;
  logic                                        row_valid;
  logic                                        row_ready;
  row_state_t                                  row;
  logic                                        norm_cmd_valid;
  logic                                        norm_cmd_ready;
  norm_cmd_t                                   norm_cmd;
  logic                                        acc_tile_done_valid;
  logic                                        acc_rd_valid;
  logic                                        acc_rd_ready;
  word_addr_t                                  acc_rd_word;
  logic                                        acc_rd_data_valid;
  logic       [ ACC_WORD_W-1:0]                acc_rd_data;
  logic                                        acc_release_valid;
  logic                                        acc_release_half;
  logic                                        acc_release_full;
  logic                                        wr_req_valid;
  logic                                        wr_req_ready;
  wr_req_t                                     wr_req;
  logic                                        wr_beat_valid;
  logic                                        wr_beat_ready;
  wr_beat_t                                    wr_beat;
  logic                                        done_valid;
  qid_t                                        done_qid;
  logic                                        cand_valid;
  logic                                        cand_ready;
  cand_t                                       cand;

  bmb_smax u_smax (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cmd_valid          (cmd_valid),
      .o_cmd_ready          (cmd_ready),
      .i_cmd                (cmd),
      .i_vslot_valid        (vslot_valid),
      .o_vslot_ready        (vslot_ready),
      .i_vslot              (vslot),
      .i_score_full         (score_full),
      .o_score_rd_valid     (score_rd_valid),
      .o_score_rd_bank      (score_rd_bank),
      .o_score_rd_row       (score_rd_row),
      .i_score_rd_data      (score_rd_data),
      .o_score_release_valid(score_release_valid),
      .o_score_release_bank (score_release_bank),
      .o_p_full             (p_full),
      .i_p_rd_valid         (p_rd_valid),
      .i_p_rd_buf           (p_rd_buf),
      .i_p_rd_row           (p_rd_row),
      .o_p_rd_data          (p_rd_data),
      .i_p_release_valid    (p_release_valid),
      .i_p_release_buf      (p_release_buf),
      .i_qbuf_marker_valid  (qbuf_marker_valid),
      .i_qbuf_ready         (qbuf_ready),
      .i_qscale_mant        (qscale_mant),
      .i_qscale_exp         (qscale_exp),
      .o_qbuf_release_valid (qbuf_release_valid),
      .o_qbuf_release_buf   (qbuf_release_buf),
      .o_scale_rd_valid     (scale_rd_valid),
      .o_scale_rd_word      (scale_rd_word),
      .i_scale_rd_grant     (scale_rd_grant),
      .i_scale_rd_data      (scale_rd_data),
      .i_slot_ready         (slot_ready),
      .o_exp_rd_valid       (exp_rd_valid),
      .o_exp_rd_slot        (exp_rd_slot),
      .o_exp_rd_d128        (exp_rd_d128),
      .o_exp_rd_v           (exp_rd_v),
      .i_exp_rd_data        (exp_rd_data),
      .o_release_valid      (release_valid),
      .o_release_slot       (release_slot),
      .o_row_valid          (row_valid),
      .i_row_ready          (row_ready),
      .o_row                (row),
      .o_cand_valid         (cand_valid),
      .i_cand_ready         (cand_ready),
      .o_cand               (cand)
  );

  bmb_norm u_norm (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cmd_valid          (norm_cmd_valid),
      .o_cmd_ready          (norm_cmd_ready),
      .i_cmd                (norm_cmd),
      .i_abort              ('0),
      .i_row_valid          (row_valid),
      .o_row_ready          (row_ready),
      .i_row                (row),
      .i_acc_tile_done_valid(acc_tile_done_valid),
      .o_acc_rd_valid       (acc_rd_valid),
      .i_acc_rd_ready       (acc_rd_ready),
      .o_acc_rd_word        (acc_rd_word),
      .i_acc_rd_data_valid  (acc_rd_data_valid),
      .i_acc_rd_data        (acc_rd_data),
      .o_acc_release_valid  (acc_release_valid),
      .o_acc_release_half   (acc_release_half),
      .o_acc_release_full   (acc_release_full),
      .o_wr_req_valid       (wr_req_valid),
      .i_wr_req_ready       (wr_req_ready),
      .o_wr_req             (wr_req),
      .o_wr_beat_valid      (wr_beat_valid),
      .i_wr_beat_ready      (wr_beat_ready),
      .o_wr_beat            (wr_beat),
      .o_done_valid         (done_valid),
      .o_done_qid           (done_qid)
  );

  // sched: smax and norm commands, each in order
  int cmd_index;
  int norm_index;
  int empty_cmds;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid      <= 1'b0;
      norm_cmd_valid <= 1'b0;
      cmd_index      = 0;
      norm_index     = 0;
      empty_cmds     = 0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        cmd_index++;
        empty_cmds += int'(cmd.no_pages && !cmd.score);
      end
      if (!(cmd_valid && !cmd_ready)) begin
        cmd_valid <= cmd_index < cmd_count && !chance(30);
        cmd       <= smax_cmd_t'(cmd_mem[cmd_index]);
      end
      if (norm_cmd_valid && norm_cmd_ready) begin
        norm_index++;
      end
      if (!(norm_cmd_valid && !norm_cmd_ready)) begin
        norm_cmd_valid <= norm_index < norm_count && !chance(30);
        norm_cmd       <= norm_cmd_t'(norm_mem[norm_index]);
      end
    end
  end

  // mac QK: score banks filled page by page, with the page's scale line. The QK of a
  // scoring page waits for its tile's Q rows, which it may need before the attention
  // phase of the tile before has handed that buffer back.
  logic [SCORE_ROW_W-1:0] score_bank[2][MAX_ROWS];
  logic [ AXI_DATA_W-1:0] scale_mem [2*NUM_SLOTS];
  logic [  NUM_SLOTS-1:0] slot_busy;
  bit                     slot_score[NUM_SLOTS];
  logic [  NUM_SLOTS-1:0] v_alloc;
  logic [  NUM_SLOTS-1:0] v_ready;
  kv_exp_t [PAGE_TOKENS-1:0] exp_low[NUM_SLOTS];
  kv_exp_t [PAGE_TOKENS-1:0] exp_high[NUM_SLOTS];
  int fill_page;
  int qload_tile;
  int release_page;
  int score_release_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      score_full <= '0;
      slot_busy  <= '0;
      fill_page = 0;
      release_page = 0;
      score_release_count = 0;
    end else begin
      if (score_release_valid) begin
        if (!score_full[score_release_bank] || score_release_bank != score_release_count[0]) begin
          fail($sformatf("score release of bank %0d out of order", score_release_bank));
        end
        score_full[score_release_bank] <= 1'b0;
        score_release_count++;
      end
      if (release_valid) begin
        if (!slot_busy[release_slot] || release_slot != slot_t'(release_page % NUM_SLOTS)) begin
          fail($sformatf("slot %0d released out of order", release_slot));
        end
        slot_busy[release_slot] <= 1'b0;
        release_page++;
      end
      if (fill_page < page_count && !score_full[fill_page%2] && !slot_busy[fill_page%NUM_SLOTS] &&
          !v_alloc[fill_page%NUM_SLOTS] && (!page_score[fill_page] || qload_tile > int'(page_tile[fill_page])) &&
          !chance(40)) begin
        for (int r = 0; r < MAX_ROWS; r++) begin
          score_bank[fill_page%2][r] <= score_mem[fill_page*MAX_ROWS+r];
        end
        scale_mem[2*(fill_page%NUM_SLOTS)]   <= page_mem[fill_page][255:0];
        scale_mem[2*(fill_page%NUM_SLOTS)+1] <= page_mem[fill_page][511:256];
        slot_busy[fill_page%NUM_SLOTS] <= 1'b1;
        slot_score[fill_page%NUM_SLOTS] = page_score[fill_page];
        exp_low[fill_page%NUM_SLOTS] <= exp_mem[fill_page][63:0];
        exp_high[fill_page%NUM_SLOTS] <= exp_mem[fill_page][127:64];
        score_full[fill_page%2] <= 1'b1;
        fill_page++;
      end
    end
  end

  always @(posedge clk) begin
    if (score_rd_valid) begin
      score_rd_data <= score_bank[score_rd_bank][score_rd_row];
    end
  end

  // kvbuf scale port, refused now and then as if rdma held the bank
  assign scale_rd_grant = rate_mode || (cycle % 7 != 3);

  always @(posedge clk) begin
    if (rst_n && scale_rd_valid && scale_rd_grant) begin
      scale_rd_data <= scale_mem[scale_rd_word[3:0]];
      if (scale_rd_word[5:4] != '0 || !slot_busy[scale_rd_word[3:1]]) begin
        fail($sformatf("scale read of free slot %0d", scale_rd_word[3:1]));
      end
      if (scale_rd_word[0] && slot_score[scale_rd_word[3:1]]) begin
        fail($sformatf("V scale read of scoring slot %0d", scale_rd_word[3:1]));
      end
    end
  end

  // kvbuf exponent port: a K slot holds the page's K entries, and its V entries at D = 64.
  // The V slot of a D = 128 page holds the V entries from its allocation on.
  assign slot_ready = slot_busy | v_ready;

  always @(posedge clk) begin
    if (rst_n && exp_rd_valid) begin
      exp_rd_data <= (exp_rd_v && !exp_rd_d128) ? exp_high[exp_rd_slot] : exp_low[exp_rd_slot];
      if (slot_busy[exp_rd_slot] && slot_score[exp_rd_slot]) begin
        fail($sformatf("token exponents read from scoring slot %0d", exp_rd_slot));
      end
      if (!slot_ready[exp_rd_slot]) begin
        fail($sformatf("exponent read of slot %0d that is not READY", exp_rd_slot));
      end
    end else begin
      exp_rd_data <= 'x;
    end
  end

  // sched V slot stream: the V slot of D = 128 page n is allocated after page n + 1 is
  // filled (or with the tile's last page), at slot n xor 4, and turns READY up to
  // V_READY_MAX cycles later. mac frees it when PV of the page is done.
  int v_page;
  int vslot_pops;
  int v_ready_page[NUM_SLOTS];
  longint v_ready_cycle[NUM_SLOTS];
  slot_t v_stream[$];

  always @(posedge clk) begin
    slot_t slot;
    if (!rst_n) begin
      v_alloc     <= '0;
      v_ready     <= '0;
      vslot_valid <= 1'b0;
      v_page = 0;
      vslot_pops = 0;
      v_stream.delete();
    end else begin
      if (vslot_valid && vslot_ready) begin
        void'(v_stream.pop_front());
        vslot_pops++;
      end
      while (v_page < page_count && !page_d128[v_page]) begin
        v_page++;
      end
      slot = slot_t'((v_page % NUM_SLOTS) ^ 4);
      if (v_page < page_count && (fill_page > v_page + 1 || (page_last[v_page] && fill_page > v_page)) &&
          !slot_busy[slot] && !v_alloc[slot] && !chance(30)) begin
        v_alloc[slot] <= 1'b1;
        exp_low[slot] <= exp_mem[v_page][127:64];
        v_ready_page[slot] = v_page;
        v_ready_cycle[slot] = cycle + (chance(40) ? 0 : longint'($urandom_range(V_READY_MAX)));
        v_stream.push_back(slot);
        v_page++;
      end
      for (int index = 0; index < NUM_SLOTS; index++) begin
        if (v_alloc[index] && !v_ready[index] && cycle >= v_ready_cycle[index]) begin
          v_ready[index] <= 1'b1;
        end
        if (p_release_valid && v_alloc[index] && v_ready_page[index] == pv_released) begin
          v_alloc[index] <= 1'b0;
          v_ready[index] <= 1'b0;
        end
      end
      if (!(vslot_valid && !vslot_ready)) begin
        vslot_valid <= v_stream.size() != 0 && !chance(20);
        vslot       <= v_stream.size() != 0 ? v_stream[0] : 'x;
      end
    end
  end

  // qload: Q buffers loaded tile by tile
  int qrelease_tile;
  int marker_tile;
  int marker_wait;
  int markers_sent;
  bit marker_after_cmd;
  bit marker_sent[MAX_TILES];

  always @(posedge clk) begin
    if (!rst_n) begin
      qbuf_ready <= '0;
      qload_tile = 0;
      qrelease_tile = 0;
    end else begin
      if (qbuf_release_valid) begin
        if (!qbuf_ready[qbuf_release_buf] || qbuf_release_buf != qrelease_tile[0]) begin
          fail($sformatf("Q buffer %0d released out of order", qbuf_release_buf));
        end
        if (tile_cmd[qrelease_tile].no_pages && !marker_sent[qrelease_tile]) begin
          fail($sformatf("Q buffer of tile %0d handed back before its marker", qrelease_tile));
        end
        qbuf_ready[qbuf_release_buf] <= 1'b0;
        qrelease_tile++;
      end
      if (qload_tile < tile_count && !qbuf_ready[qload_tile%2] && !chance(50)) begin
        for (int r = 0; r < MAX_ROWS; r++) begin
          qscale_mant[qload_tile%2][r] <= qscale_mem[qload_tile*MAX_ROWS+r][15:0];
          qscale_exp[qload_tile%2][r]  <= expo_t'(qscale_mem[qload_tile*MAX_ROWS+r][31:16]);
        end
        qbuf_ready[qload_tile%2] <= 1'b1;
        qload_tile++;
      end
    end
  end

  // mac markers: one pulse per tile without pages, in tile order, once qload has
  // filled the tile's buffer. Half of them also wait for smax to take the tile's
  // no_pages command, so smax sees markers both ahead of and behind its commands.
  always @(posedge clk) begin
    if (!rst_n) begin
      qbuf_marker_valid <= 1'b0;
      marker_tile = 0;
      marker_wait = -1;
      markers_sent = 0;
      marker_after_cmd = 1'b0;
      marker_sent = '{default: 1'b0};
    end else begin
      qbuf_marker_valid <= 1'b0;
      while (marker_tile < tile_count && !tile_cmd[marker_tile].no_pages) begin
        marker_tile++;
      end
      if (marker_tile < tile_count && marker_wait < 0) begin
        marker_after_cmd = chance(50);
        marker_wait = chance(25) ? $urandom_range(200, 20) : chance(80) ? $urandom_range(8) : 0;
      end
      if (marker_tile < tile_count && qload_tile > marker_tile &&
          (!marker_after_cmd || empty_cmds > markers_sent)) begin
        if (marker_wait > 0) begin
          marker_wait--;
        end else begin
          qbuf_marker_valid <= 1'b1;
          marker_sent[marker_tile] = 1'b1;
          marker_tile++;
          markers_sent++;
          marker_wait = -1;
        end
      end
    end
  end

  // mac PV: reads and checks every P row of each page, then frees the buffer
  int pv_page;
  int pv_released;
  longint pv_release_cycle;
  int pv_row;
  int pv_wait;
  bit pv_check[2];
  int pv_check_index[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      p_rd_valid      <= 1'b0;
      p_release_valid <= 1'b0;
      pv_page = 0;
      pv_released = -1;
      pv_row = 0;
      pv_wait = 0;
      pv_check = '{1'b0, 1'b0};
    end else begin
      p_rd_valid      <= 1'b0;
      p_release_valid <= 1'b0;

      // Data of a read sampled at the last edge shows after this one
      if (pv_check[1] && p_rd_data !== p_row_t'(pexp_mem[pv_check_index[1]])) begin
        fail($sformatf("page %0d row %0d: P row %h, expected %h", pv_check_index[1] / MAX_ROWS,
                       pv_check_index[1] % MAX_ROWS, p_rd_data, pexp_mem[pv_check_index[1]]));
      end
      pv_check[1] = pv_check[0];
      pv_check_index[1] = pv_check_index[0];
      pv_check[0] = 1'b0;

      // Scoring pages have no P rows. The dense page behind them may use the bank just
      // released, whose full flag drops a cycle after smax sees the release.
      while (pv_page < page_count && page_score[pv_page] && pv_row == 0) begin
        pv_page++;
      end
      if (pv_wait > 0) begin
        pv_wait--;
      end else if (pv_page < page_count && p_full[pv_page%2] &&
                   !(pv_released >= 0 && pv_page % 2 == pv_released % 2 && cycle < pv_release_cycle + 3)) begin
        if (pv_row < MAX_ROWS) begin
          if (!chance(20)) begin
            p_rd_valid        <= 1'b1;
            p_rd_buf          <= pv_page[0];
            p_rd_row          <= row_t'(pv_row);
            pv_check[0]       = 1'b1;
            pv_check_index[0] = pv_page * MAX_ROWS + pv_row;
            pv_row++;
          end
        end else begin
          p_release_valid <= 1'b1;
          p_release_buf   <= pv_page[0];
          pv_released = pv_page;
          pv_release_cycle = cycle;
          pv_page++;
          pv_row = 0;
          pv_wait = rate_mode ? 0 : $urandom_range(6);
        end
      end
    end
  end

  // Row states from smax to norm, in tile order
  int row_tile;
  int row_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_tile = 0;
      row_index = 0;
    end else if (row_valid && row_ready) begin
      if (row_tile >= tile_count) begin
        fail("row state beyond the last tile");
      end else if (row !== row_state_t'(rowexp_mem[row_tile*MAX_ROWS+row_index])) begin
        fail($sformatf("tile %0d row %0d: state %h, expected %h", row_tile, row_index, row,
                       rowexp_mem[row_tile*MAX_ROWS+row_index]));
      end
      row_index++;
      if (row_tile < tile_count && row_index == tile_rows[row_tile]) begin
        row_index = 0;
        row_tile++;
      end
    end
  end

  // topk: candidates checked in order, with random stalls and now and then a long hold as
  // if a finished selection waited for the planner. A marker's key and page are not
  // compared.
  int cand_index;
  int cand_hold;

  always @(posedge clk) begin
    logic [$bits(cand_t):0] line;
    cand_t want;
    if (!rst_n) begin
      cand_ready <= 1'b0;
      cand_index = 0;
      cand_hold = 0;
    end else begin
      if (cand_valid && cand_ready) begin
        if (cand_index >= cand_count) begin
          fail("candidate beyond the last one expected");
        end else begin
          line = cand_mem[cand_index];
          want = cand_t'(line[$bits(cand_t)-1:0]);
          if (line[$bits(cand_t)] ? (cand.keep !== want.keep || cand.last !== want.last ||
                                      cand.aborted !== want.aborted || cand.top_k !== want.top_k) :
              cand !== want) begin
            fail($sformatf("candidate %0d: key %0d page %0d keep %0d last %0d aborted %0d top_k %0d, expected %0d %0d %0d %0d %0d %0d",
                           cand_index, cand.key, cand.page, cand.keep, cand.last, cand.aborted, cand.top_k, want.key,
                           want.page, want.keep, want.last, want.aborted, want.top_k));
          end
        end
        cand_index++;
      end
      if (cand_hold > 0) begin
        cand_hold--;
        cand_ready <= 1'b0;
      end else if (chance(1)) begin
        cand_hold = $urandom_range(CAND_HOLD_MAX, 20);
        cand_ready <= 1'b0;
      end else begin
        cand_ready <= !chance(30);
      end
    end
  end

  // mac accumulators: a tile's words land after its last PV once its halves are free
  logic [ACC_WORD_W-1:0] acc_file[ACC_WORDS];
  logic [1:0] half_busy;
  int acc_tile;
  int acc_release_tile;

  function automatic logic [1:0] tile_halves(input logic [$clog2(MAX_TILES)-1:0] tile);
    return tile_cmd[tile].acc_full ? 2'b11 : (2'b01 << tile_cmd[tile].acc_half);
  endfunction

  always @(posedge clk) begin
    logic [1:0] busy;
    if (!rst_n) begin
      half_busy <= '0;
      acc_tile_done_valid <= 1'b0;
      acc_tile = 0;
      acc_release_tile = 0;
    end else begin
      busy = half_busy;
      acc_tile_done_valid <= 1'b0;
      while (acc_release_tile < tile_count && tile_cmd[acc_release_tile].no_pages) begin
        acc_release_tile++;
      end
      if (acc_release_valid) begin
        if (acc_release_tile >= acc_tile || acc_release_full != tile_cmd[acc_release_tile].acc_full ||
            (!acc_release_full && acc_release_half != tile_cmd[acc_release_tile].acc_half)) begin
          fail($sformatf("accumulator release of tile %0d out of order", acc_release_tile));
        end
        busy &= ~tile_halves($clog2(MAX_TILES)'(acc_release_tile));
        acc_release_tile++;
      end
      while (acc_tile < tile_count && tile_cmd[acc_tile].no_pages) begin
        acc_tile++;
      end
      if (acc_tile < tile_count && pv_page >= tile_page_end[acc_tile] &&
          (busy & tile_halves($clog2(MAX_TILES)'(acc_tile))) == '0 && !chance(50)) begin
        for (int word = 0; word < ACC_WORDS; word++) begin
          if (tile_halves($clog2(MAX_TILES)'(acc_tile))[word/32]) begin
            acc_file[word] <= acc_mem[acc_tile*ACC_WORDS+word];
          end
        end
        busy |= tile_halves($clog2(MAX_TILES)'(acc_tile));
        acc_tile_done_valid <= 1'b1;
        acc_tile++;
      end
      half_busy <= busy;
    end
  end

  // Accumulator reads return in order after acc_latency cycles
  int acc_latency;
  logic [ACC_WORD_W-1:0] acc_pipe_data[4];
  logic [3:0] acc_pipe_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_pipe_valid <= '0;
      acc_rd_ready   <= 1'b0;
    end else begin
      acc_pipe_valid   <= {acc_pipe_valid[2:0], acc_rd_valid && acc_rd_ready};
      acc_pipe_data[0] <= acc_file[acc_rd_word];
      for (int stage = 1; stage < 4; stage++) begin
        acc_pipe_data[stage] <= acc_pipe_data[stage-1];
      end
      if (acc_rd_valid && acc_rd_ready && !half_busy[acc_rd_word[5]]) begin
        fail($sformatf("accumulator word %0d read while its half holds no tile", acc_rd_word));
      end
      acc_rd_ready <= !chance(25);
    end
  end

  assign acc_rd_data_valid = acc_pipe_valid[acc_latency-1];
  assign acc_rd_data       = acc_pipe_data[acc_latency-1];

  // wdma: bursts checked against the AXI rules, bytes against the expected image
  int burst_left;
  logic [AXI_ADDR_W-1:0] burst_addr;
  qid_t burst_qid;
  int done_index;
  int bytes_written;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_beat_ready <= 1'b0;
      burst_left = 0;
      done_index = 0;
      bytes_written = 0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        if (burst_left != 0) begin
          fail("write request inside an open burst");
        end
        if (wr_req.addr[4:0] != '0 || int'(wr_req.addr[11:5]) + int'(wr_req.len) >= 128 || wr_req.tag != '0) begin
          fail($sformatf("illegal burst at %h, %0d beats", wr_req.addr, wr_req.len + 1));
        end
        burst_left = int'(wr_req.len) + 1;
        burst_addr = wr_req.addr;
        burst_qid  = wr_req.qid;
      end
      if (wr_beat_valid && wr_beat_ready) begin
        if (burst_left == 0) begin
          fail("write beat outside a burst");
        end else begin
          if (wr_beat.last != (burst_left == 1)) begin
            fail($sformatf("beat at %h: last=%0d with %0d beats left", burst_addr, wr_beat.last, burst_left));
          end
          if (!wexp_mask.exists(burst_addr)) begin
            fail($sformatf("write to unexpected beat %h", burst_addr));
          end else begin
            for (int lane = 0; lane < AXI_STRB_W; lane++) begin
              if (wr_beat.strb[lane]) begin
                if (!wexp_mask[burst_addr][lane] || wgot_mask[burst_addr][lane]) begin
                  fail($sformatf("byte %h written twice or not expected", burst_addr + AXI_ADDR_W'(lane)));
                end else if (wr_beat.data[8*lane+:8] !== wexp_data[burst_addr][8*lane+:8]) begin
                  fail($sformatf("byte %h: %h, expected %h", burst_addr + AXI_ADDR_W'(lane), wr_beat.data[8*lane+:8],
                                 wexp_data[burst_addr][8*lane+:8]));
                end
                wgot_mask[burst_addr][lane] = 1'b1;
                qid_bytes[burst_qid]--;
                bytes_written++;
              end
            end
          end
          burst_left--;
          burst_addr += 32;
        end
      end
      if (done_valid) begin
        if (done_index >= done_count || done_qid != done_mem[done_index]) begin
          fail($sformatf("done for qid %0d out of order", done_qid));
        end else if (qid_bytes[done_qid] != 0) begin
          fail($sformatf("done for qid %0d with %0d bytes not written", done_qid, qid_bytes[done_qid]));
        end
        done_index++;
      end
      wr_req_ready  <= !chance(30);
      wr_beat_ready <= !chance(30);
    end
  end

  // Page rate: cycles between the first score reads of consecutive pages
  int reads;
  longint page_start[MAX_PAGES];
  longint first_full;
  longint last_byte;
  string names_current;

  initial begin
    cycle = 0;
    last_progress = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reads = 0;
      first_full = -1;
    end else begin
      if (score_rd_valid) begin
        if (reads % (4 * tile_rows[0]) == 0 && reads / (4 * tile_rows[0]) < MAX_PAGES) begin
          page_start[reads/(4*tile_rows[0])] = cycle;
        end
        reads++;
      end
      if (first_full < 0 && p_full != '0) begin
        first_full = cycle;
      end
      if (wr_beat_valid && wr_beat_ready) begin
        last_byte = cycle;
      end
    end
  end

  // Loading a case
  task automatic load_case();
    int handle;
    int tile;
    int pages;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] mask;
    qid_t owner;

    cmd_count  = meta_value("CMDS");
    page_count = meta_value("PAGES");
    tile_count = meta_value("TILES");
    norm_count = meta_value("NORMS");
    done_count = meta_value("DONES");
    cand_count = meta_value("CANDS");
    rate_mode  = meta_value("RATE") != 0;
    rate_page_cycles = meta_value("RATE_CYCLES");
    if (cmd_count > MAX_CMDS || page_count > MAX_PAGES || tile_count > MAX_TILES || norm_count > MAX_NORMS ||
        cand_count > MAX_CANDS) begin
      $fatal(1, "FAIL tb_bmb_smax: %s is larger than the testbench arrays", case_dir);
    end
    $readmemh({case_dir, "/cmd.hex"}, cmd_mem);
    $readmemh({case_dir, "/page.hex"}, page_mem);
    $readmemh({case_dir, "/exp.hex"}, exp_mem);
    $readmemh({case_dir, "/score.hex"}, score_mem);
    $readmemh({case_dir, "/qscale.hex"}, qscale_mem);
    $readmemh({case_dir, "/pexp.hex"}, pexp_mem);
    $readmemh({case_dir, "/rowexp.hex"}, rowexp_mem);
    $readmemh({case_dir, "/norm.hex"}, norm_mem);
    $readmemh({case_dir, "/acc.hex"}, acc_mem);
    $readmemh({case_dir, "/done.hex"}, done_mem);
    $readmemh({case_dir, "/cand.hex"}, cand_mem);
    $readmemh({case_dir, "/ptile.hex"}, page_tile);

    // Tiles: rows and commands from norm.hex, page counts from cmd.hex
    tile = 0;
    for (int index = 0; index < norm_count; index++) begin
      norm_cmd_t norm;
      norm = norm_cmd_t'(norm_mem[index]);
      if (!norm.desc_end) begin
        tile_rows[tile] = int'(norm.rows_m1) + 1;
        tile_cmd[tile]  = norm;
        tile++;
      end
    end
    if (tile != tile_count) begin
      $fatal(1, "FAIL tb_bmb_smax: %0d tiles in %s/norm.hex, meta says %0d", tile, case_dir, tile_count);
    end
    pages = 0;
    tile = 0;
    d128_pages = 0;
    for (int index = 0; index < cmd_count; index++) begin
      // Only the tile flags are read here
      /* verilator lint_off UNUSEDSIGNAL */
      smax_cmd_t page_cmd;
      /* verilator lint_on UNUSEDSIGNAL */
      page_cmd = smax_cmd_t'(cmd_mem[index]);
      if (!page_cmd.no_pages) begin
        page_d128[pages]  = page_cmd.d128 && !page_cmd.score;
        page_last[pages]  = page_cmd.tile_last;
        page_score[pages] = page_cmd.score;
        d128_pages += int'(page_cmd.d128 && !page_cmd.score);
      end
      pages += page_cmd.no_pages ? 0 : 1;
      if (page_cmd.tile_last && !page_cmd.score) begin
        tile_page_end[tile] = pages;
        tile++;
      end
    end

    // Expected bytes; a beat can be listed once per descriptor
    wexp_data.delete();
    wexp_mask.delete();
    wgot_mask.delete();
    qid_bytes = '{default: 0};
    total_bytes = 0;
    handle = $fopen({case_dir, "/wexp.hex"}, "r");
    while ($fscanf(handle, "%h %h %h %h", addr, data, mask, owner) == 4) begin
      if (!wexp_mask.exists(addr)) begin
        wexp_data[addr] = '0;
        wexp_mask[addr] = '0;
        wgot_mask[addr] = '0;
      end
      wexp_data[addr] |= data;
      wexp_mask[addr] |= mask;
      qid_bytes[owner] += $countones(mask);
      total_bytes += $countones(mask);
    end
    $fclose(handle);
    // The rate cases use mac's timing, a word the cycle after the grant
    acc_latency = rate_mode ? 1 : 1 + $urandom_range(3);
  endtask

  // Checks at the end of a case
  task automatic finish_case();
    foreach (wexp_mask[beat]) begin
      if (wgot_mask[beat] != wexp_mask[beat]) begin
        fail($sformatf("beat %h: bytes %h written, expected %h", beat, wgot_mask[beat], wexp_mask[beat]));
      end
    end
    if (marker_tile != tile_count) begin
      fail($sformatf("markers sent up to tile %0d of %0d", marker_tile, tile_count));
    end
    if (acc_release_tile != acc_tile) begin
      fail($sformatf("%0d accumulator releases for %0d tiles with pages", acc_release_tile, acc_tile));
    end
    if (vslot_pops != d128_pages || v_stream.size() != 0) begin
      fail($sformatf("%0d V slots popped for %0d pages at D = 128", vslot_pops, d128_pages));
    end
    if (cand_index != cand_count) begin
      fail($sformatf("%0d candidates for %0d expected", cand_index, cand_count));
    end
    if (release_page != page_count || score_release_count != page_count) begin
      fail($sformatf("%0d slot and %0d score releases for %0d pages", release_page, score_release_count, page_count));
    end
    // Page rate inside a tile, past the first two pages of the case, over the pages of the
    // kind the case starts with
    if (rate_mode) begin
      longint worst;
      int tile;
      worst = 0;
      tile = 0;
      for (int page = 1; page < page_count; page++) begin
        if (page == tile_page_end[tile]) begin
          tile++;
        end else if (page >= 2 && page_score[page] == page_score[0] && page_score[page-1] == page_score[0] &&
                     page_start[page] - page_start[page-1] > worst) begin
          worst = page_start[page] - page_start[page-1];
        end
      end
      $display("tb_bmb_smax %s: R=%0d, %0d cycles per page inside a tile, first P buffer full %0d cycles after the first read, %0d cycles per tile",
               names_current, tile_rows[0], worst, first_full - page_start[0], (last_byte - page_start[0]) / tile_count);
      if (worst > longint'(rate_page_cycles)) begin
        fail($sformatf("page rate %0d cycles, expected at most %0d", worst, rate_page_cycles));
      end
    end
  endtask

  // Run every case listed in cases.txt
  initial begin
    string names[MAX_CASES];
    int case_count;
    int passed;
    int failed;
    int handle;
    int progress;
    longint start;

    if (!$value$plusargs("vectors=%s", vec_dir)) begin
      $fatal(1, "FAIL tb_bmb_smax: +vectors=DIR missing");
    end
    handle = $fopen({vec_dir, "/cases.txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL tb_bmb_smax: no %s/cases.txt", vec_dir);
    end
    case_count = 0;
    while (case_count < MAX_CASES && $fscanf(handle, "%s", names[case_count]) == 1) begin
      case_count++;
    end
    $fclose(handle);

    passed = 0;
    failed = 0;
    for (int index = 0; index < case_count; index++) begin
      int errors_before;
      case_dir = {vec_dir, "/", names[index]};
      names_current = names[index];
      errors_before = errors;
      load_case();

      rst_n <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      start = cycle;
      last_progress = cycle;

      progress = -1;
      while (!(pv_page == page_count && row_tile == tile_count && qrelease_tile == tile_count &&
               done_index == done_count && bytes_written == total_bytes && cand_index == cand_count)) begin
        @(posedge clk);
        if (cmd_index + pv_page + row_index + row_tile + bytes_written + done_index + cand_index != progress) begin
          progress = cmd_index + pv_page + row_index + row_tile + bytes_written + done_index + cand_index;
          last_progress = cycle;
        end
        if (cycle - last_progress > longint'(WATCHDOG_IDLE)) begin
          fail($sformatf("watchdog: page %0d of %0d, tile %0d of %0d, %0d of %0d bytes, %0d of %0d candidates",
                         pv_page, page_count, row_tile, tile_count, bytes_written, total_bytes, cand_index,
                         cand_count));
          break;
        end
      end
      repeat (20) @(posedge clk);
      finish_case();

      if (errors == errors_before) begin
        passed++;
        $display("tb_bmb_smax %s: ok, %0d pages, %0d tiles, %0d output bytes, %0d cycles", names[index], page_count,
                 tile_count, bytes_written, cycle - start);
      end else begin
        failed++;
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || case_count == 0) begin
      $fatal(1, "FAIL tb_bmb_smax");
    end
    $display("PASS tb_bmb_smax");
    $finish;
  end

endmodule
