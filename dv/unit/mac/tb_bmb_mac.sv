// bmb_mac against an integer model, with behavioral kvbuf, qload, smax and norm, on
// INT8, FP8 and INT4 pages and the summary pages of sparse tiles
module tb_bmb_mac;
  import bmb_pkg::*;

  // The behavioral models update their own state at once, so other models see
  // it in the same cycle. Integer indices use only their low bits.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int MAX_TILES = 256;
  localparam int MAX_PAGES = 1024;
  localparam int MAX_DIMS = 128;
  localparam longint CYCLE_LIMIT = 1_000_000;
  localparam longint STALL_LIMIT = 20_000;
  localparam int SEED = 32'h1bad_5eed;
  localparam int PERF_FIRST = 2;
  localparam int PERF_LAST = 10;
  localparam int PERF_TILES = 7;
  localparam int HALF_WORDS = ACC_WORDS / 2;

  // Tile kinds
  localparam int KIND_RANDOM = 0;
  localparam int KIND_SATURATE = 1;
  localparam int KIND_SHIFTS = 2;
  localparam int KIND_EXTREME = 3;

  // Backpressure, per tile
  localparam int BP_SLOT = 1;
  localparam int BP_CMD = 2;
  localparam int BP_QBUF = 4;
  localparam int BP_SMAX = 8;
  localparam int BP_P = 16;
  localparam int BP_NORM = 32;
  localparam int SLOW_SMAX = 64;
  localparam int SLOW_NORM = 128;
  localparam int SLOW_QBUF = 256;
  localparam int LATE_SLOT = 512;
  localparam int SLOW_EMPTY = 1024;
  localparam int BP_ALL = 63;

  // Directed accumulate controls
  localparam int SHIFT_CASES = 14;
  localparam int CASE_OLD[SHIFT_CASES] = '{0, 0, 0, 63, 63, 1, 8, 31, 32, 0, 2, 0, 33, 62};
  localparam int CASE_PART[SHIFT_CASES] = '{0, 8, -63, 0, 8, -1, -8, 3, -20, -19, -2, 7, 8, -62};
  localparam int OLD_LIST[10] = '{0, 0, 0, 1, 8, 9, 31, 32, 63, -1};
  localparam int PART_LIST[10] = '{0, 0, 8, -63, 1, -1, -8, -20, 5, 99};

  typedef enum int {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_READY
  } slot_state_e;

  logic clk;
  logic rst_n;
  longint cycle;
  longint last_progress;
  int progress;
  int last_progress_count;
  int errors = 0;
  int unsigned rng = SEED;

  // DUT ports
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  mac_cmd_t cmd = '0;
  logic load_valid;
  slot_t load_slot;
  word_addr_t load_word;
  logic load_d128;
  bit [AXI_DATA_W-1:0] load_data;
  kv_exp_pair_t load_exp;
  bit [NUM_SLOTS-1:0] slot_ready;
  logic release_valid;
  slot_t release_slot;
  logic qbuf_rd_valid;
  logic qbuf_rd_buf;
  word_addr_t qbuf_rd_word;
  bit [AXI_DATA_W-1:0] qbuf_rd_data;
  logic [1:0] qbuf_ready;
  logic qbuf_marker_valid;
  logic qres_rd_valid;
  logic qres_rd_buf;
  row_t qres_rd_row;
  logic [1:0] qres_rd_slice;
  bit [QRES_BEAT_W-1:0] qres_rd_data;
  logic [1:0] score_full;
  logic score_rd_valid = 1'b0;
  logic score_rd_bank = 1'b0;
  row_t score_rd_row = '0;
  logic [SCORE_ROW_W-1:0] score_rd_data;
  logic score_release_valid = 1'b0;
  logic score_release_bank = 1'b0;
  logic [1:0] p_full;
  logic p_rd_valid;
  logic p_rd_buf;
  row_t p_rd_row;
  p_row_t p_rd_data;
  logic p_release_valid;
  logic p_release_buf;
  logic acc_tile_done_valid;
  logic acc_rd_valid = 1'b0;
  logic acc_rd_ready;
  word_addr_t acc_rd_word = '0;
  logic acc_rd_data_valid;
  logic [ACC_WORD_W-1:0] acc_rd_data;
  logic acc_release_valid = 1'b0;
  logic acc_release_half = 1'b0;
  logic acc_release_full = 1'b0;

  // Scenario
  int tile_count = 0;
  int page_count = 0;
  int half_tiles = 0;
  bit tile_d128[MAX_TILES];
  bit tile_fp8[MAX_TILES];
  bit tile_int4[MAX_TILES];
  int tile_rows[MAX_TILES];
  int tile_pages[MAX_TILES];
  int tile_first_page[MAX_TILES];
  int tile_sum_pages[MAX_TILES];
  int tile_first_sum_page[MAX_TILES];
  bit tile_hoist[MAX_TILES];
  bit page_summary[MAX_PAGES];
  bit page_bank[MAX_PAGES];
  int summary_pages = 0;
  int summary_rows = 0;
  int summary_words = 0;

  // Phases in command order (a sparse tile's scoring phase, then its attention phase or
  // the dense tile), and what smax takes in that order: pages, or -1 for a marker
  int phase_count = 0;
  int phase_tile[2*MAX_TILES];
  bit phase_scoring[2*MAX_TILES];
  int smax_count = 0;
  int smax_tile[MAX_PAGES + MAX_TILES];
  int smax_page[MAX_PAGES + MAX_TILES];
  int tile_bp[MAX_TILES];
  bit tile_acc_full[MAX_TILES];
  bit tile_acc_half[MAX_TILES];
  byte q_data[MAX_TILES][MAX_ROWS][MAX_DIMS];
  byte r_data[MAX_TILES][MAX_ROWS][MAX_DIMS];
  byte k_data[MAX_PAGES][PAGE_TOKENS][MAX_DIMS];
  byte v_data[MAX_PAGES][PAGE_TOKENS][MAX_DIMS];
  int k_value[MAX_PAGES][PAGE_TOKENS][MAX_DIMS];
  int v_value[MAX_PAGES][PAGE_TOKENS][MAX_DIMS];
  int fp8_tiles = 0;
  int int4_tiles = 0;
  int int4_pages = 0;
  byte unsigned k_subscale[MAX_PAGES][PAGE_TOKENS][4];
  byte unsigned v_subscale[MAX_PAGES][PAGE_TOKENS][4];
  int perf_tile[PERF_TILES];
  int perf_tiles = 0;
  byte unsigned p_data[MAX_PAGES][MAX_ROWS][PAGE_TOKENS];
  bit p_clear[MAX_PAGES][MAX_ROWS];
  int p_old_shift[MAX_PAGES][MAX_ROWS];
  int p_part_shift[MAX_PAGES][MAX_ROWS];
  int score_expected[MAX_PAGES][MAX_ROWS][PAGE_TOKENS];
  int acc_expected[MAX_TILES][MAX_ROWS][MAX_DIMS];
  int saturations = 0;

  // Behavioral neighbours
  slot_state_e slot_state[NUM_SLOTS];
  longint slot_ready_at[NUM_SLOTS];
  int slot_wait_tiles[NUM_SLOTS];
  logic [AXI_DATA_W-1:0] kv_mem[NUM_SLOTS][SLOT_WORDS];
  kv_exp_t kv_entry[NUM_SLOTS][KV_EXP_ENTRIES];
  bit slot_d128[NUM_SLOTS];
  bit slot_int4[NUM_SLOTS];
  bit slot_summary[NUM_SLOTS];
  int summary_loads = 0;
  int subscale_reads = 0;
  int reloads_after_int4 = 0;
  int reloads_after_other = 0;
  bit last_load_valid = 1'b0;
  bit last_load_int4 = 1'b0;
  logic [AXI_DATA_W-1:0] qbuf_mem[2][SLOT_WORDS];
  logic [QRES_BEAT_W-1:0] qres_mem[2][MAX_ROWS][4];
  int qbuf_loads[2];
  int qbuf_claims[2];
  int qbuf_frees[2];
  int p_writes[2];
  int p_releases[2];
  p_row_t p_mem[2][MAX_ROWS];
  mac_cmd_t cmd_queue[$];
  int cmd_tile_queue[$];
  int score_page = 0;
  bit score_check_valid;
  int score_check_page;
  int score_check_row;
  int acc_check_queue[$];
  int tiles_done;
  bit smax_finished = 1'b0;
  bit norm_finished = 1'b0;
  int scores_checked;
  int words_checked;
  int commands_taken = 0;
  int markers_taken = 0;
  int marker_pulses = 0;
  longint qk_start[MAX_PAGES];
  int qk_starts;
  int residual_rows;

  bmb_mac u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cmd_valid          (cmd_valid),
      .o_cmd_ready          (cmd_ready),
      .i_cmd                (cmd),
      .o_load_valid         (load_valid),
      .o_load_slot          (load_slot),
      .o_load_word          (load_word),
      .o_load_d128          (load_d128),
      .i_load_data          (load_data),
      .i_load_exp           (load_exp),
      .i_slot_ready         (slot_ready),
      .o_release_valid      (release_valid),
      .o_release_slot       (release_slot),
      .o_qbuf_rd_valid      (qbuf_rd_valid),
      .o_qbuf_rd_buf        (qbuf_rd_buf),
      .o_qbuf_rd_word       (qbuf_rd_word),
      .i_qbuf_rd_data       (qbuf_rd_data),
      .i_qbuf_ready         (qbuf_ready),
      .o_qres_rd_valid      (qres_rd_valid),
      .o_qres_rd_buf        (qres_rd_buf),
      .o_qres_rd_row        (qres_rd_row),
      .o_qres_rd_slice      (qres_rd_slice),
      .i_qres_rd_data       (qres_rd_data),
      .o_qbuf_marker_valid  (qbuf_marker_valid),
      .o_score_full         (score_full),
      .i_score_rd_valid     (score_rd_valid),
      .i_score_rd_bank      (score_rd_bank),
      .i_score_rd_row       (score_rd_row),
      .o_score_rd_data      (score_rd_data),
      .i_score_release_valid(score_release_valid),
      .i_score_release_bank (score_release_bank),
      .i_p_full             (p_full),
      .o_p_rd_valid         (p_rd_valid),
      .o_p_rd_buf           (p_rd_buf),
      .o_p_rd_row           (p_rd_row),
      .i_p_rd_data          (p_rd_data),
      .o_p_release_valid    (p_release_valid),
      .o_p_release_buf      (p_release_buf),
      .o_acc_tile_done_valid(acc_tile_done_valid),
      .i_acc_rd_valid       (acc_rd_valid),
      .o_acc_rd_ready       (acc_rd_ready),
      .i_acc_rd_word        (acc_rd_word),
      .o_acc_rd_data_valid  (acc_rd_data_valid),
      .o_acc_rd_data        (acc_rd_data),
      .i_acc_release_valid  (acc_release_valid),
      .i_acc_release_half   (acc_release_half),
      .i_acc_release_full   (acc_release_full)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    assign qbuf_ready[b] = qbuf_loads[b] != qbuf_frees[b];
    assign p_full[b] = p_writes[b] != p_releases[b];
  end

  // Random numbers
  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  function automatic int pause(int tile, int mask, int longest);
    if ((tile_bp[tile] & mask) == 0 || pick(0, 1) == 0) begin
      return 0;
    end
    return pick(0, longest);
  endfunction

  task automatic fail(string message);
    errors++;
    $display("FAIL tb_bmb_mac: cycle %0d: %s", cycle, message);
  endtask

  // Reference arithmetic
  function automatic longint rshr(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    if (shift >= 64) begin
      return 0;
    end
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturate(longint value);
    longint limit = (longint'(1) << 31) - 1;
    if (value > limit) begin
      return limit;
    end
    if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // FP8 decode as Numerics gives it: the token exponent is the largest effective
  // exponent of the token's D bytes, K keeps 10 bits and V 8
  function automatic int effective_exponent(byte value);
    int field = (int'(value) >> 3) & 15;
    if (field == 0 || (field == 15 && (int'(value) & 7) == 7)) begin
      return 1;
    end
    return field;
  endfunction

  function automatic int fp8_decode(byte value, int token_exp, bit is_v);
    int field = (int'(value) >> 3) & 15;
    int fraction = int'(value) & 7;
    int mantissa = field == 0 ? fraction : 8 + fraction;
    int exponent = field == 0 ? 1 : field;
    int shift = exponent - token_exp + (is_v ? 3 : 5);
    int magnitude;
    if (field == 15 && fraction == 7) begin
      return 0;
    end
    magnitude = shift >= 0 ? mantissa << shift : int'(rshr(longint'(mantissa), -shift));
    return value < 0 ? -magnitude : magnitude;
  endfunction

  // Scenario build
  function automatic byte data_byte(int kind, int index);
    if (kind == KIND_EXTREME) begin
      return index % 3 == 0 ? 8'sd127 : -8'sd127;
    end
    return byte'(pick(-128, 127));
  endfunction

  // Query rows as the quantizer makes them: INT8 never -128, residuals -8 to 7
  function automatic byte query_byte(int kind, int row);
    if (kind == KIND_EXTREME) begin
      return row % 2 == 0 ? -8'sd127 : 8'sd127;
    end
    return byte'(pick(-127, 127));
  endfunction

  function automatic byte residual_nibble(int kind, int row);
    if (kind == KIND_EXTREME) begin
      return row % 2 == 0 ? -8'sd8 : 8'sd7;
    end
    return byte'(pick(-8, 7));
  endfunction

  // E4M3 bytes mostly within 10 binades below the token's top exponent, with NaN,
  // zero and subnormal bytes mixed in
  function automatic byte fp8_byte(int top);
    int choice = pick(0, 19);
    int field = choice == 2 ? 0 : top - pick(0, 10);
    int sign = pick(0, 1);
    if (choice == 0) begin
      return byte'(sign == 1 ? 8'hff : 8'h7f);
    end
    if (choice == 1) begin
      return byte'(sign == 1 ? 8'h80 : 8'h00);
    end
    if (field < 1 && choice != 2) begin
      field = 1;
    end
    return byte'({sign[0], field[3:0], 3'(pick(0, 7))});
  endfunction

  // INT4 sub-scales with 0 and 15 frequent, and nibbles over the whole -8 to 7, which
  // includes the -8 that only a host writes
  function automatic byte unsigned subscale_draw();
    int choice = pick(0, 7);
    return byte'(choice == 0 ? 0 : choice == 1 ? 15 : pick(0, 15));
  endfunction

  function automatic void add_tile(bit d128, int rows, int pages, int kind, int bp, bit fp8 = 1'b0,
                                   bit int4 = 1'b0, int sum_pages = 0, bit hoist = 1'b0);
    int tile = tile_count;
    int dims = d128 ? 128 : 64;
    int start_page[MAX_ROWS];

    if (tile >= MAX_TILES || page_count + sum_pages + pages > MAX_PAGES) begin
      $fatal(1, "tb_bmb_mac: scenario too large");
    end
    tile_count++;
    tile_d128[tile] = d128;
    tile_fp8[tile]  = fp8;
    tile_int4[tile] = int4;
    fp8_tiles += int'(fp8);
    int4_tiles += int'(int4);
    int4_pages += int4 ? pages : 0;
    tile_rows[tile] = rows;
    tile_pages[tile] = pages;
    tile_sum_pages[tile] = sum_pages;
    tile_hoist[tile] = hoist;
    tile_bp[tile] = bp;
    tile_acc_full[tile] = rows * dims > ACC_WORDS * SLICE_DIMS / 2;
    tile_acc_half[tile] = 1'b0;
    if (!tile_acc_full[tile]) begin
      tile_acc_half[tile] = half_tiles[0];
      half_tiles++;
    end

    for (int r = 0; r < MAX_ROWS; r++) begin
      for (int i = 0; i < MAX_DIMS; i++) begin
        q_data[tile][r][i] = query_byte(kind, r);
        r_data[tile][r][i] = residual_nibble(kind, r);
      end
      start_page[r] = (pages == 0 || pick(0, 1) == 0) ? 0 : pick(0, pages - 1);
      if (kind != KIND_RANDOM) begin
        start_page[r] = 0;
      end
    end

    // Summary pages: INT8 K rows only, ahead of the tile's attention pages
    tile_first_sum_page[tile] = page_count;
    for (int p = 0; p < sum_pages; p++) begin
      int page = page_count + p;
      page_summary[page] = 1'b1;
      for (int t = 0; t < PAGE_TOKENS; t++) begin
        for (int i = 0; i < MAX_DIMS; i++) begin
          k_data[page][t][i] = kind == KIND_EXTREME ? (t % 2 == 0 ? -8'sd127 : 8'sd127) :
              data_byte(kind, i + t);
          k_value[page][t][i] = int'(k_data[page][t][i]);
        end
      end
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int t = 0; t < PAGE_TOKENS; t++) begin
          int dot = 0;
          for (int i = 0; i < dims; i++) begin
            dot += (16 * int'(q_data[tile][r][i]) + int'(r_data[tile][r][i])) * k_value[page][t][i];
          end
          score_expected[page][r][t] = dot;
        end
      end
    end
    page_count += sum_pages;
    summary_pages += sum_pages;
    summary_rows += sum_pages * rows;
    summary_words += sum_pages * (d128 ? SLOT_WORDS : SLOT_WORDS / 2);
    tile_first_page[tile] = page_count;

    for (int p = 0; p < pages; p++) begin
      int page = page_count + p;
      for (int t = 0; t < PAGE_TOKENS; t++) begin
        for (int i = 0; i < MAX_DIMS; i++) begin
          k_data[page][t][i] = kind == KIND_EXTREME ? (t % 2 == 0 ? -8'sd127 : 8'sd127) :
              data_byte(kind, i + t);
          v_data[page][t][i] = data_byte(kind, i + t);
          if (kind == KIND_SATURATE) begin
            v_data[page][t][i] = i < dims / 2 ? 8'sd127 : -8'sd128;
          end
        end
      end

      // FP8 pages. 0x77 and 0xF7 are 15 x 2^4, the largest decoded magnitude.
      if (fp8) begin
        for (int t = 0; t < PAGE_TOKENS; t++) begin
          int k_top = pick(1, 15);
          int v_top = pick(1, 15);
          for (int i = 0; i < MAX_DIMS; i++) begin
            k_data[page][t][i] = fp8_byte(k_top);
            v_data[page][t][i] = fp8_byte(v_top);
            if (kind == KIND_EXTREME) begin
              k_data[page][t][i] = byte'(t % 2 == 0 ? 8'hf7 : 8'h77);
              v_data[page][t][i] = byte'((i + t) % 3 == 0 ? 8'h77 : 8'hf7);
            end
            if (kind == KIND_SATURATE) begin
              v_data[page][t][i] = byte'(i < dims / 2 ? 8'h77 : 8'hf7);
            end
          end
        end
      end

      // INT4 pages: k_data and v_data hold the nibbles q. The extreme tile takes
      // g = 15 with q = -8 and 7, the largest decoded magnitudes.
      if (int4) begin
        for (int t = 0; t < PAGE_TOKENS; t++) begin
          for (int c = 0; c < 4; c++) begin
            k_subscale[page][t][c] = subscale_draw();
            v_subscale[page][t][c] = subscale_draw();
            if (kind == KIND_EXTREME || kind == KIND_SATURATE) begin
              k_subscale[page][t][c] = 8'd15;
              v_subscale[page][t][c] = 8'd15;
            end
          end
          for (int i = 0; i < MAX_DIMS; i++) begin
            k_data[page][t][i] = byte'(pick(-8, 7));
            v_data[page][t][i] = byte'(pick(-8, 7));
            if (kind == KIND_EXTREME) begin
              k_data[page][t][i] = t % 2 == 0 ? -8'sd8 : 8'sd7;
              v_data[page][t][i] = (i + t) % 3 == 0 ? 8'sd7 : -8'sd8;
            end
            if (kind == KIND_SATURATE) begin
              v_data[page][t][i] = i < dims / 2 ? 8'sd7 : -8'sd8;
            end
          end
        end
      end

      for (int t = 0; t < PAGE_TOKENS; t++) begin
        int k_exp = 1;
        int v_exp = 1;
        for (int i = 0; i < dims; i++) begin
          k_exp = effective_exponent(k_data[page][t][i]) > k_exp ?
              effective_exponent(k_data[page][t][i]) : k_exp;
          v_exp = effective_exponent(v_data[page][t][i]) > v_exp ?
              effective_exponent(v_data[page][t][i]) : v_exp;
        end
        for (int i = 0; i < MAX_DIMS; i++) begin
          k_value[page][t][i] = fp8 ? fp8_decode(k_data[page][t][i], k_exp, 1'b0) :
              int'(k_data[page][t][i]);
          v_value[page][t][i] = fp8 ? fp8_decode(v_data[page][t][i], v_exp, 1'b1) :
              int'(v_data[page][t][i]);
          if (int4) begin
            k_value[page][t][i] = int'(k_subscale[page][t][i/32]) * int'(k_data[page][t][i]);
            v_value[page][t][i] = int'(v_subscale[page][t][i/32]) * int'(v_data[page][t][i]);
          end
        end
      end

      for (int r = 0; r < MAX_ROWS; r++) begin
        int pattern = pick(0, 7);
        int combo = (p * MAX_ROWS + r) % SHIFT_CASES;
        for (int t = 0; t < PAGE_TOKENS; t++) begin
          p_data[page][r][t] = pattern == 0 ? 8'd255 : pattern == 1 ? 8'd0 : 8'(pick(0, 255));
          if (kind == KIND_SATURATE || kind == KIND_EXTREME) begin
            p_data[page][r][t] = 8'd255;
          end
        end
        p_clear[page][r] = 1'b0;
        p_old_shift[page][r] = OLD_LIST[pick(0, 9)];
        p_part_shift[page][r] = PART_LIST[pick(0, 9)];
        if (p_old_shift[page][r] < 0) begin
          p_old_shift[page][r] = pick(0, 63);
        end
        if (p_part_shift[page][r] > 8) begin
          p_part_shift[page][r] = pick(-63, 8);
        end
        if (kind == KIND_SHIFTS) begin
          p_old_shift[page][r]  = CASE_OLD[combo];
          p_part_shift[page][r] = CASE_PART[combo];
        end
        if (kind == KIND_SATURATE) begin
          p_old_shift[page][r]  = 0;
          p_part_shift[page][r] = 8;
          if (p == pages - 1 && r % 3 == 0) begin
            p_old_shift[page][r]  = 1;
            p_part_shift[page][r] = -63;
          end else if (p == pages - 1 && r % 3 == 1) begin
            p_old_shift[page][r]  = 63;
            p_part_shift[page][r] = 0;
          end
        end
        if (p < start_page[r]) begin
          for (int t = 0; t < PAGE_TOKENS; t++) begin
            p_data[page][r][t] = 8'd0;
          end
          p_clear[page][r] = 1'b1;
          p_old_shift[page][r] = 0;
          p_part_shift[page][r] = 0;
        end else if (p == start_page[r]) begin
          p_clear[page][r] = 1'b1;
        end
      end
    end

    // Expected scores
    for (int p = 0; p < pages; p++) begin
      int page = page_count + p;
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int t = 0; t < PAGE_TOKENS; t++) begin
          int dot = 0;
          for (int i = 0; i < dims; i++) begin
            dot += (16 * int'(q_data[tile][r][i]) + int'(r_data[tile][r][i])) * k_value[page][t][i];
          end
          if (dot >= (1 << (SCORE_DOT_W - 1)) || dot < -(1 << (SCORE_DOT_W - 1))) begin
            $fatal(1, "tb_bmb_mac: dot product beyond the score width");
          end
          score_expected[page][r][t] = dot;
        end
      end
    end

    // Expected accumulators
    for (int r = 0; r < rows; r++) begin
      for (int j = 0; j < dims; j++) begin
        longint acc = 0;
        for (int p = 0; p < pages; p++) begin
          int page = page_count + p;
          longint part = 0;
          longint old_term;
          longint part_term;
          for (int t = 0; t < PAGE_TOKENS; t++) begin
            part += longint'(p_data[page][r][t]) * longint'(v_value[page][t][j]);
          end
          old_term = p_clear[page][r] ? 0 : rshr(acc, p_old_shift[page][r]);
          part_term = p_part_shift[page][r] >= 0 ? part <<< p_part_shift[page][r] :
              rshr(part, -p_part_shift[page][r]);
          acc = saturate(old_term + part_term);
          if (acc != old_term + part_term) begin
            saturations++;
          end
        end
        acc_expected[tile][r][j] = int'(acc);
      end
    end

    page_count += pages;
  endfunction

  function automatic void build_scenario();
    int shapes[3] = '{1, 5, 16};

    // Throughput, every input ready
    for (int tile = 0; tile < 3; tile++) begin
      perf_tile[perf_tiles++] = tile;
    end
    add_tile(1'b0, 16, 12, KIND_RANDOM, 0);
    add_tile(1'b1, 8, 12, KIND_RANDOM, 0);
    add_tile(1'b0, 16, 12, KIND_RANDOM, 0, 1'b1);

    // Row counts and sizes
    foreach (shapes[s]) begin
      add_tile(1'b0, shapes[s], 3 + s, KIND_RANDOM, BP_ALL);
      add_tile(1'b1, shapes[s], 2 + s, KIND_RANDOM, BP_ALL);
    end

    // Single-page tiles back to back with a slow smax
    for (int i = 0; i < 6; i++) begin
      add_tile(1'b0, 16, 1, KIND_RANDOM, i % 2 == 0 ? SLOW_SMAX : 0);
    end
    for (int i = 0; i < 6; i++) begin
      add_tile(1'b1, 16, 1, KIND_RANDOM, i % 2 == 0 ? SLOW_SMAX | BP_ALL : 0);
    end

    // A slow smax that frees score banks after handing back P
    add_tile(1'b0, 16, 5, KIND_RANDOM, SLOW_SMAX);
    add_tile(1'b1, 5, 4, KIND_RANDOM, SLOW_SMAX);

    // A half-size tile that norm reads slowly, then a full-size tile
    add_tile(1'b1, 8, 2, KIND_RANDOM, SLOW_NORM);
    add_tile(1'b1, 16, 4, KIND_RANDOM, 0);
    add_tile(1'b0, 16, 1, KIND_RANDOM, SLOW_NORM);
    add_tile(1'b0, 16, 1, KIND_RANDOM, 0);
    add_tile(1'b0, 16, 1, KIND_RANDOM, 0);

    // A slow smax holds each tile's last PV, and some first QK slots fill only after
    // the tile before is done
    add_tile(1'b0, 16, 2, KIND_RANDOM, SLOW_SMAX);
    add_tile(1'b0, 5, 1, KIND_RANDOM, SLOW_SMAX);
    add_tile(1'b1, 12, 2, KIND_RANDOM, SLOW_SMAX | LATE_SLOT);
    add_tile(1'b1, 3, 1, KIND_RANDOM, LATE_SLOT);
    add_tile(1'b0, 8, 3, KIND_RANDOM, SLOW_SMAX);
    add_tile(1'b0, 16, 1, KIND_RANDOM, SLOW_SMAX | LATE_SLOT);

    // One-row tiles, then Q rows that come late, so the array idles right after
    // a one-row tile-done row
    add_tile(1'b0, 1, 2, KIND_RANDOM, 0);
    add_tile(1'b1, 1, 1, KIND_RANDOM, 0);
    add_tile(1'b0, 16, 2, KIND_RANDOM, SLOW_QBUF);

    // Tiles without pages. smax holds the first one's hand-back as if norm were held
    // by the write port, so its buffer still holds its rows, ready, when the next tile
    // on that buffer reaches its first QK.
    add_tile(1'b0, 16, 3, KIND_RANDOM, 0);
    add_tile(1'b0, 16, 2, KIND_RANDOM, SLOW_NORM);
    add_tile(1'b0, 16, 0, KIND_RANDOM, SLOW_EMPTY);
    add_tile(1'b0, 16, 0, KIND_RANDOM, 0);
    add_tile(1'b0, 16, 2, KIND_RANDOM, 0);
    add_tile(1'b1, 5, 0, KIND_RANDOM, BP_ALL);
    add_tile(1'b1, 5, 1, KIND_RANDOM, BP_ALL);
    add_tile(1'b1, 12, 0, KIND_RANDOM, SLOW_EMPTY);
    add_tile(1'b1, 12, 3, KIND_RANDOM, BP_ALL);

    // Saturation, shifts and extreme operands
    add_tile(1'b0, 4, 20, KIND_SATURATE, BP_ALL);
    add_tile(1'b1, 3, 18, KIND_SATURATE, 0);
    add_tile(1'b0, 16, 6, KIND_SHIFTS, BP_ALL);
    add_tile(1'b1, 8, 4, KIND_SHIFTS, 0);
    add_tile(1'b0, 16, 2, KIND_EXTREME, 0);
    add_tile(1'b1, 16, 2, KIND_EXTREME, BP_ALL);

    // Random tiles and backpressure
    for (int i = 0; i < 40; i++) begin
      int rows = pick(0, 3) == 0 ? shapes[pick(0, 2)] : pick(1, 16);
      int bp = pick(0, BP_ALL);
      if (pick(0, 7) == 0) begin
        bp |= pick(0, 1) == 0 ? SLOW_SMAX : SLOW_NORM;
      end
      add_tile(pick(0, 1) == 1, rows, pick(1, 6), KIND_RANDOM, bp);
    end

    // FP8 pages: shapes, single pages whose slots come straight back, extreme
    // and saturating values, then INT8 and FP8 tiles mixed
    foreach (shapes[s]) begin
      add_tile(1'b0, shapes[s], 3 + s, KIND_RANDOM, BP_ALL, 1'b1);
      add_tile(1'b1, shapes[s], 2 + s, KIND_RANDOM, BP_ALL, 1'b1);
    end
    for (int i = 0; i < 8; i++) begin
      add_tile(i % 4 >= 2, i % 2 == 0 ? 16 : 3, 1, KIND_RANDOM, 0, 1'b1);
    end
    add_tile(1'b0, 16, 2, KIND_EXTREME, 0, 1'b1);
    add_tile(1'b1, 16, 2, KIND_EXTREME, BP_ALL, 1'b1);
    add_tile(1'b0, 4, 20, KIND_SATURATE, BP_ALL, 1'b1);
    add_tile(1'b1, 12, 0, KIND_RANDOM, SLOW_EMPTY, 1'b1);
    add_tile(1'b1, 16, 3, KIND_RANDOM, LATE_SLOT | SLOW_SMAX, 1'b1);
    for (int i = 0; i < 30; i++) begin
      int rows = pick(0, 3) == 0 ? shapes[pick(0, 2)] : pick(1, 16);
      int bp = pick(0, BP_ALL);
      if (pick(0, 7) == 0) begin
        bp |= pick(0, 1) == 0 ? SLOW_SMAX : SLOW_NORM;
      end
      add_tile(pick(0, 1) == 1, rows, pick(1, 6), KIND_RANDOM, bp, pick(0, 1) == 1);
    end

    // INT4 pages: throughput with one sub-scale read a block, shapes, extreme and
    // saturating values, late slots, then single pages of the three formats back to
    // back, so the sub-scale register is loaded right after a block of each format
    foreach (shapes[s]) begin
      add_tile(1'b0, shapes[s], 3 + s, KIND_RANDOM, BP_ALL, 1'b0, 1'b1);
      add_tile(1'b1, shapes[s], 2 + s, KIND_RANDOM, BP_ALL, 1'b0, 1'b1);
    end
    perf_tile[perf_tiles++] = tile_count;
    add_tile(1'b0, 16, 12, KIND_RANDOM, 0, 1'b0, 1'b1);
    perf_tile[perf_tiles++] = tile_count;
    add_tile(1'b1, 8, 12, KIND_RANDOM, 0, 1'b0, 1'b1);
    perf_tile[perf_tiles++] = tile_count;
    add_tile(1'b0, 8, 12, KIND_RANDOM, 0, 1'b0, 1'b1);
    perf_tile[perf_tiles++] = tile_count;
    add_tile(1'b1, 16, 12, KIND_RANDOM, 0, 1'b0, 1'b1);
    add_tile(1'b0, 16, 2, KIND_EXTREME, 0, 1'b0, 1'b1);
    add_tile(1'b1, 16, 2, KIND_EXTREME, BP_ALL, 1'b0, 1'b1);
    add_tile(1'b0, 4, 20, KIND_SATURATE, BP_ALL, 1'b0, 1'b1);
    add_tile(1'b1, 3, 18, KIND_SATURATE, 0, 1'b0, 1'b1);
    add_tile(1'b0, 16, 6, KIND_SHIFTS, BP_ALL, 1'b0, 1'b1);
    add_tile(1'b1, 12, 0, KIND_RANDOM, SLOW_EMPTY, 1'b0, 1'b1);
    add_tile(1'b1, 16, 3, KIND_RANDOM, LATE_SLOT | SLOW_SMAX, 1'b0, 1'b1);
    add_tile(1'b0, 5, 2, KIND_RANDOM, LATE_SLOT | SLOW_SMAX, 1'b0, 1'b1);
    for (int i = 0; i < 24; i++) begin
      add_tile((i / 3) % 2 == 1, i % 2 == 0 ? 16 : 3, 1 + (i / 6) % 2, KIND_RANDOM, 0, i % 3 == 1,
               i % 3 == 0);
    end
    for (int i = 0; i < 30; i++) begin
      int rows = pick(0, 3) == 0 ? shapes[pick(0, 2)] : pick(1, 16);
      int bp = pick(0, BP_ALL);
      int format = pick(0, 2);
      if (pick(0, 7) == 0) begin
        bp |= pick(0, 1) == 0 ? SLOW_SMAX : SLOW_NORM;
      end
      add_tile(pick(0, 1) == 1, rows, pick(1, 6), KIND_RANDOM, bp, format == 1, format == 2);
    end

    // Sparse tiles: summary QKs of INT8 rows at both head sizes, each tile's scoring phase
    // ahead of the attention phase of the sparse tile before it or not, and attention
    // phases that must still find their buffer unspent
    foreach (shapes[s]) begin
      add_tile(1'b0, shapes[s], 2 + s, KIND_RANDOM, BP_ALL, 1'b0, 1'b0, 1 + s, 1'b1);
      add_tile(1'b1, shapes[s], 1 + s, KIND_RANDOM, BP_ALL, 1'b0, 1'b0, 2, 1'b1);
    end
    add_tile(1'b0, 16, 2, KIND_EXTREME, 0, 1'b0, 1'b0, 2, 1'b0);
    add_tile(1'b1, 8, 3, KIND_RANDOM, 0, 1'b1, 1'b0, 3, 1'b1);
    add_tile(1'b0, 12, 2, KIND_RANDOM, 0, 1'b0, 1'b1, 1, 1'b1);
    add_tile(1'b1, 4, 1, KIND_RANDOM, SLOW_SMAX, 1'b0, 1'b0, 4, 1'b0);

    // One-page scoring phases whose attention phase is a marker. The summary QK loads
    // while the last PV of the tile before computes, and the marker waits behind it in
    // the command register with the same Q buffer already filled.
    add_tile(1'b0, 16, 2, KIND_RANDOM, SLOW_SMAX);
    add_tile(1'b0, 8, 0, KIND_RANDOM, 0, 1'b0, 1'b0, 1, 1'b0);
    add_tile(1'b1, 16, 1, KIND_RANDOM, 0);
    add_tile(1'b1, 5, 0, KIND_RANDOM, 0, 1'b0, 1'b0, 1, 1'b0);
    add_tile(1'b0, 16, 0, KIND_RANDOM, 0, 1'b0, 1'b0, 2, 1'b1);
    add_tile(1'b0, 3, 2, KIND_RANDOM, 0, 1'b0, 1'b0, 1, 1'b1);
    for (int i = 0; i < 16; i++) begin
      int rows = pick(0, 3) == 0 ? shapes[pick(0, 2)] : pick(1, 16);
      int bp = pick(0, BP_ALL);
      int sum_pages = pick(1, 3);
      add_tile(pick(0, 1) == 1, rows, pick(0, 4), KIND_RANDOM, bp, pick(0, 3) == 0, 1'b0, sum_pages,
               pick(0, 2) != 0);
    end
  endfunction

  // Command order. The scoring phase of a sparse tile may go ahead of the attention phase
  // of the sparse tile before it. Score banks alternate over the QK commands.
  function automatic void plan_order();
    bit placed[MAX_TILES];
    int qk_count = 0;
    for (int tile = 0; tile < tile_count; tile++) begin
      placed[tile] = 1'b0;
    end
    for (int tile = 0; tile < tile_count; tile++) begin
      if (tile_sum_pages[tile] > 0 && !placed[tile]) begin
        phase_tile[phase_count] = tile;
        phase_scoring[phase_count++] = 1'b1;
      end
      if (tile_sum_pages[tile] > 0 && tile + 1 < tile_count && tile_sum_pages[tile+1] > 0 && tile_hoist[tile+1]) begin
        phase_tile[phase_count] = tile + 1;
        phase_scoring[phase_count++] = 1'b1;
        placed[tile+1] = 1'b1;
      end
      phase_tile[phase_count] = tile;
      phase_scoring[phase_count++] = 1'b0;
    end
    for (int phase = 0; phase < phase_count; phase++) begin
      automatic int tile = phase_tile[phase];
      automatic bit scoring = phase_scoring[phase];
      automatic int first = scoring ? tile_first_sum_page[tile] : tile_first_page[tile];
      automatic int pages = scoring ? tile_sum_pages[tile] : tile_pages[tile];
      if (pages == 0) begin
        smax_tile[smax_count]   = tile;
        smax_page[smax_count++] = -1;
      end
      for (int page = first; page < first + pages; page++) begin
        page_bank[page] = qk_count[0];
        qk_count++;
        smax_tile[smax_count]   = tile;
        smax_page[smax_count++] = page;
      end
    end
  endfunction

  // Clock count and watchdog
  assign progress = commands_taken + scores_checked + words_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (progress != last_progress_count) begin
      last_progress <= cycle;
      last_progress_count <= progress;
    end
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "FAIL tb_bmb_mac: cycle limit reached");
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL tb_bmb_mac: no progress, %0d commands taken, %0d scores, %0d words checked",
               commands_taken, scores_checked, words_checked);
      $fatal(1, "FAIL tb_bmb_mac: watchdog");
    end
  end

  // Command source and slot allocation, in the array's consumption order
  task automatic allocate_slot(int tile, bit late, output int slot);
    slot = -1;
    while (slot < 0) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot < 0 && slot_state[s] == SLOT_FREE) begin
          slot = s;
        end
      end
      if (slot < 0) begin
        @(posedge clk);
      end
    end
    slot_state[slot] = SLOT_FILLING;
    slot_d128[slot] = tile_d128[tile];
    slot_int4[slot] = tile_int4[tile];
    slot_summary[slot] = 1'b0;
    for (int entry = 0; entry < KV_EXP_ENTRIES; entry++) begin
      kv_entry[slot][entry] = '0;
    end
    slot_ready_at[slot]   = cycle + 1 + longint'(pause(tile, BP_SLOT, 40));
    slot_wait_tiles[slot] = late ? tile : 0;
  endtask

  task automatic push_command(int tile, int page_in_tile, bit qk, ref int page_slot[MAX_PAGES]);
    int page = tile_first_page[tile] + page_in_tile;
    int slices = tile_d128[tile] ? 4 : 2;
    mac_cmd_t command = '0;
    int slot;

    if (qk || tile_d128[tile]) begin
      allocate_slot(tile, qk && page_in_tile == 0 && (tile_bp[tile] & LATE_SLOT) != 0, slot);
      for (int word = 0; word < SLOT_WORDS; word++) begin
        kv_mem[slot][word] = 'x;
      end
      for (int t = 0; t < PAGE_TOKENS && !tile_int4[tile]; t++) begin
        for (int c = 0; c < slices; c++) begin
          for (int i = 0; i < SLICE_DIMS; i++) begin
            if (tile_d128[tile]) begin
              kv_mem[slot][t*4+c][8*i+:8] = qk ? k_data[page][t][32*c+i] : v_data[page][t][32*c+i];
            end else begin
              kv_mem[slot][t*2+c][8*i+:8] = k_data[page][t][32*c+i];
              kv_mem[slot][32+t*2+c][8*i+:8] = v_data[page][t][32*c+i];
            end
          end
        end
      end

      // INT4 slots. D = 64: K token t in word t, V in word 16 + t, slice c in half c,
      // K sub-scales in word 32 and V in 33, with bytes 16 to 31 of each unused.
      // D = 128: token t in words 2t and 2t + 1, slice c in half c % 2 of word
      // 2t + c / 2, sub-scales in word 32. Group c of token t is nibble t D / 32 + c.
      if (tile_int4[tile]) begin
        if (!tile_d128[tile]) begin
          kv_mem[slot][32] = {8{next_random()}};
          kv_mem[slot][33] = {8{next_random()}};
        end
        for (int t = 0; t < PAGE_TOKENS; t++) begin
          for (int c = 0; c < slices; c++) begin
            for (int i = 0; i < SLICE_DIMS; i++) begin
              if (tile_d128[tile]) begin
                kv_mem[slot][2*t+c/2][128*(c%2)+4*i+:4] =
                    4'(qk ? k_data[page][t][32*c+i] : v_data[page][t][32*c+i]);
              end else begin
                kv_mem[slot][t][128*c+4*i+:4] = 4'(k_data[page][t][32*c+i]);
                kv_mem[slot][16+t][128*c+4*i+:4] = 4'(v_data[page][t][32*c+i]);
              end
            end
            if (tile_d128[tile]) begin
              kv_mem[slot][32][4*(4*t+c)+:4] =
                  4'(qk ? k_subscale[page][t][c] : v_subscale[page][t][c]);
            end else begin
              kv_mem[slot][32][4*(2*t+c)+:4] = 4'(k_subscale[page][t][c]);
              kv_mem[slot][33][4*(2*t+c)+:4] = 4'(v_subscale[page][t][c]);
            end
          end
        end
      end

      // Token exponents as kvbuf merges them, the largest of each beat into entry
      // word / 2, for INT8 pages too
      for (int word = 0; word < SLOT_WORDS; word++) begin
        for (int i = 0; i < BEAT_BYTES; i++) begin
          automatic int effective = effective_exponent(byte'(kv_mem[slot][word][8*i+:8]));
          if (effective > int'(kv_entry[slot][word/2])) begin
            kv_entry[slot][word/2] = kv_exp_t'(effective);
          end
        end
      end
      page_slot[page] = slot;
    end

    command.qk = qk;
    command.slot = slot_t'(page_slot[page]);
    command.d128 = tile_d128[tile];
    command.fp8 = tile_fp8[tile];
    command.int4 = tile_int4[tile];
    command.rows_m1 = row_t'(tile_rows[tile] - 1);
    command.qbuf = tile % 2 == 1;
    command.bank = page_bank[page];
    command.acc_half = tile_acc_half[tile];
    command.acc_full = tile_acc_full[tile];
    command.tile_first = page_in_tile == 0;
    command.tile_last = page_in_tile == tile_pages[tile] - 1;
    command.release_slot = !qk || tile_d128[tile];
    cmd_queue.push_back(command);
    cmd_tile_queue.push_back(tile);
  endtask

  // A summary page: its K rows at words 2t + c (D = 64) or 4t + c (D = 128), the V half
  // of a D = 64 slot unknown, and its slot released after the last QK load
  task automatic push_summary(int tile, int index);
    int page = tile_first_sum_page[tile] + index;
    int slices = tile_d128[tile] ? 4 : 2;
    mac_cmd_t command = '0;
    int slot;

    allocate_slot(tile, 1'b0, slot);
    slot_summary[slot] = 1'b1;
    slot_int4[slot] = 1'b0;
    for (int word = 0; word < SLOT_WORDS; word++) begin
      kv_mem[slot][word] = 'x;
    end
    for (int t = 0; t < PAGE_TOKENS; t++) begin
      for (int c = 0; c < slices; c++) begin
        for (int i = 0; i < SLICE_DIMS; i++) begin
          kv_mem[slot][t*slices+c][8*i+:8] = k_data[page][t][32*c+i];
        end
      end
    end
    for (int entry = 0; entry < KV_EXP_ENTRIES; entry++) begin
      kv_entry[slot][entry] = kv_exp_t'(entry * 7 + 1);
    end

    command.qk = 1'b1;
    command.summary = 1'b1;
    command.slot = slot_t'(slot);
    command.d128 = tile_d128[tile];
    command.rows_m1 = row_t'(tile_rows[tile] - 1);
    command.qbuf = tile % 2 == 1;
    command.bank = page_bank[page];
    command.acc_half = tile_acc_half[tile];
    command.acc_full = tile_acc_full[tile];
    command.tile_first = index == 0;
    command.tile_last = index == tile_sum_pages[tile] - 1;
    command.release_slot = 1'b1;
    cmd_queue.push_back(command);
    cmd_tile_queue.push_back(tile);
  endtask

  // A tile without pages sends one marker, which names its Q buffer and no slot
  task automatic push_marker(int tile);
    mac_cmd_t command = '0;
    command.d128 = tile_d128[tile];
    command.rows_m1 = row_t'(tile_rows[tile] - 1);
    command.qbuf = tile % 2 == 1;
    command.tile_first = 1'b1;
    command.tile_last = 1'b1;
    command.no_pages = 1'b1;
    cmd_queue.push_back(command);
    cmd_tile_queue.push_back(tile);
  endtask

  initial begin : sched_model
    int page_slot[MAX_PAGES];
    foreach (slot_state[s]) begin
      slot_state[s] = SLOT_FREE;
    end
    wait (rst_n);
    for (int phase = 0; phase < phase_count; phase++) begin
      automatic int tile = phase_tile[phase];
      automatic int pages = tile_pages[tile];
      if (phase_scoring[phase]) begin
        for (int index = 0; index < tile_sum_pages[tile]; index++) begin
          push_summary(tile, index);
        end
        continue;
      end
      if (pages == 0) begin
        push_marker(tile);
        continue;
      end
      push_command(tile, 0, 1'b1, page_slot);
      for (int p = 1; p < pages; p++) begin
        push_command(tile, p, 1'b1, page_slot);
        push_command(tile, p - 1, 1'b0, page_slot);
      end
      push_command(tile, pages - 1, 1'b0, page_slot);
    end
  end

  initial begin : command_driver
    automatic int gap = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cmd_valid && cmd_ready) begin
        markers_taken += int'(cmd.no_pages);
        void'(cmd_queue.pop_front());
        void'(cmd_tile_queue.pop_front());
        commands_taken++;
        gap = cmd_tile_queue.size() > 0 ? pause(cmd_tile_queue[0], BP_CMD, 6) : 0;
      end
      if (!(cmd_valid && !cmd_ready)) begin
        if (cmd_queue.size() > 0 && gap == 0) begin
          cmd_valid <= 1'b1;
          cmd <= cmd_queue[0];
        end else begin
          cmd_valid <= 1'b0;
          gap = gap > 0 ? gap - 1 : 0;
        end
      end
    end
  end

  // kvbuf: slot states, array load port and releases. Sub-scale reads are counted, and
  // those right behind another load are counted by the format of that load.
  always @(posedge clk) begin
    if (load_valid && slot_int4[load_slot]) begin
      automatic int last_word = load_d128 ? 32 : 33;
      if (int'(load_word) > last_word) begin
        fail($sformatf("INT4 load of word %0d of slot %0d", load_word, load_slot));
      end
      if (int'(load_word) >= 32) begin
        subscale_reads++;
        if (last_load_valid && last_load_int4) begin
          reloads_after_int4++;
        end else if (last_load_valid) begin
          reloads_after_other++;
        end
      end
    end
    last_load_valid = load_valid;
    last_load_int4  = slot_int4[load_slot];
    if (load_valid && slot_summary[load_slot]) begin
      summary_loads++;
      if (!load_d128 && int'(load_word) >= SLOT_WORDS / 2) begin
        fail($sformatf("summary load of word %0d of slot %0d at D = 64", load_word, load_slot));
      end
    end
    if (load_valid) begin
      if (slot_state[load_slot] != SLOT_READY) begin
        fail($sformatf("load from slot %0d that is not ready", load_slot));
      end
      if (load_d128 !== slot_d128[load_slot]) begin
        fail($sformatf("load from slot %0d with d128 %0b", load_slot, load_d128));
      end
      load_data <= kv_mem[load_slot][load_word];
      if (load_d128) begin
        automatic int entry = 2 * (int'(load_word) / 4);
        load_exp <= {kv_entry[load_slot][entry+1], kv_entry[load_slot][entry]};
      end else begin
        load_exp <= {2{kv_entry[load_slot][int'(load_word)/2]}};
      end
    end
    if (release_valid) begin
      if (slot_state[release_slot] != SLOT_READY) begin
        fail($sformatf("release of slot %0d that is not ready", release_slot));
      end
      slot_state[release_slot] = SLOT_FREE;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state[s] == SLOT_FILLING && cycle >= slot_ready_at[s] &&
          tiles_done >= slot_wait_tiles[s]) begin
        slot_state[s] = SLOT_READY;
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ready[s] <= slot_state[s] == SLOT_READY;
    end
  end

  // qload: Q buffers in tile order
  initial begin : qload_model
    wait (rst_n);
    for (int tile = 0; tile < tile_count; tile++) begin
      automatic int buffer = tile % 2;
      automatic int slices = tile_d128[tile] ? 4 : 2;
      while (qbuf_claims[buffer] != qbuf_frees[buffer]) begin
        @(posedge clk);
      end
      qbuf_claims[buffer]++;
      repeat (pause(tile, BP_QBUF, 60)) @(posedge clk);
      if ((tile_bp[tile] & SLOW_QBUF) != 0) begin
        repeat (300) @(posedge clk);
      end
      for (int word = 0; word < SLOT_WORDS; word++) begin
        qbuf_mem[buffer][word] = 'x;
      end
      for (int r = 0; r < MAX_ROWS; r++) begin
        for (int c = 0; c < 4; c++) begin
          qres_mem[buffer][r][c] = 'x;
        end
      end
      for (int r = 0; r < tile_rows[tile]; r++) begin
        for (int c = 0; c < slices; c++) begin
          for (int i = 0; i < SLICE_DIMS; i++) begin
            qbuf_mem[buffer][r*slices+c][8*i+:8] = q_data[tile][r][32*c+i];
            qres_mem[buffer][r][c][4*i+:4] = 4'(r_data[tile][r][32*c+i]);
          end
        end
      end
      @(posedge clk);
      qbuf_loads[buffer] <= qbuf_loads[buffer] + 1;
    end
  end

  always @(posedge clk) begin
    if (qbuf_rd_valid) begin
      if (!qbuf_ready[qbuf_rd_buf]) begin
        fail("Q read from a buffer that is not ready");
      end
      qbuf_rd_data <= qbuf_mem[qbuf_rd_buf][qbuf_rd_word];
      if (qbuf_rd_word == '0) begin
        qk_start[qk_starts] = cycle;
        qk_starts++;
      end
    end
    if (qres_rd_valid) begin
      if (!qbuf_ready[qres_rd_buf]) begin
        fail("residual read from a buffer that is not ready");
      end
      if (qbuf_rd_valid) begin
        fail("Q row and residual read in one cycle");
      end
      qres_rd_data <= qres_mem[qres_rd_buf][qres_rd_row][qres_rd_slice];
      residual_rows++;
    end
  end

  // smax: check each page's scores, then hand back its P rows
  task automatic release_scores(int tile, int bank);
    repeat (pause(tile, BP_SMAX, 10)) @(posedge clk);
    score_release_valid <= 1'b1;
    score_release_bank  <= bank % 2 == 1;
    @(posedge clk);
    score_release_valid <= 1'b0;
  endtask

  // Marker pulses come one cycle after mac takes the marker, in command order
  always @(posedge clk) begin
    if (qbuf_marker_valid) begin
      marker_pulses++;
      if (marker_pulses > markers_taken) begin
        fail("marker pulse without a marker taken");
      end
    end
  end

  initial begin : smax_model
    automatic int empty_tiles = 0;
    wait (rst_n);
    for (int item = 0; item < smax_count; item++) begin
      automatic int tile = smax_tile[item];
      automatic int page = smax_page[item];
      // No scores to check. The buffer goes back once qload has filled it and mac
      // has taken the tile's marker.
      if (page < 0) begin
        while (!qbuf_ready[tile%2] || marker_pulses <= empty_tiles) begin
          @(posedge clk);
        end
        empty_tiles++;
        if ((tile_bp[tile] & SLOW_EMPTY) != 0) begin
          repeat (400) @(posedge clk);
        end
        qbuf_frees[tile%2] <= qbuf_frees[tile%2] + 1;
        @(posedge clk);
        continue;
      end

      begin
        automatic int bank = page_bank[page];
        automatic int row = 0;
        automatic bit last_page = page == tile_first_page[tile] + tile_pages[tile] - 1;
        automatic bit late_release = pause(tile, BP_SMAX | SLOW_SMAX, 1) > 0;

        score_page = page;
        while (!score_full[bank]) begin
          @(posedge clk);
        end
        repeat (pause(tile, BP_SMAX, 20)) @(posedge clk);
        if ((tile_bp[tile] & SLOW_SMAX) != 0) begin
          repeat (200) @(posedge clk);
        end

        while (row < tile_rows[tile]) begin
          @(posedge clk);
          if (pause(tile, BP_SMAX, 2) > 0) begin
            score_rd_valid <= 1'b0;
          end else begin
            score_rd_valid <= 1'b1;
            score_rd_bank  <= bank[0];
            score_rd_row   <= row_t'(row);
            row++;
          end
        end
        @(posedge clk);
        score_rd_valid <= 1'b0;
        @(posedge clk);

        // A summary page hands back its scores and nothing else
        if (page_summary[page]) begin
          release_scores(tile, bank);
          continue;
        end
        if (!late_release) begin
          release_scores(tile, bank);
        end

        if (last_page) begin
          qbuf_frees[tile%2] <= qbuf_frees[tile%2] + 1;
        end

        while (p_full[bank]) begin
          @(posedge clk);
        end
        repeat (pause(tile, BP_P, 40)) @(posedge clk);
        for (int r = 0; r < MAX_ROWS; r++) begin
          automatic p_row_t p_row = '0;
          if (r < tile_rows[tile]) begin
            for (int t = 0; t < PAGE_TOKENS; t++) begin
              p_row.p[8*t+:8] = p_data[page][r][t];
            end
            p_row.clear = p_clear[page][r];
            p_row.old_shift = OLD_SHIFT_W'(p_old_shift[page][r]);
            p_row.part_shift = PART_SHIFT_W'(p_part_shift[page][r]);
          end
          p_mem[bank][r] = p_row;
        end
        p_writes[bank] <= p_writes[bank] + 1;

        // smax may also hand back P before it frees the score bank
        if (late_release) begin
          if ((tile_bp[tile] & SLOW_SMAX) != 0) begin
            repeat (200) @(posedge clk);
          end
          release_scores(tile, bank);
        end
      end
    end
    smax_finished = 1'b1;
  end

  always @(posedge clk) begin
    if (score_check_valid) begin
      for (int t = 0; t < PAGE_TOKENS; t++) begin
        automatic logic signed [31:0] got = 32'($signed(score_rd_data[SCORE_DOT_W*t+:SCORE_DOT_W]));
        automatic int want = score_expected[score_check_page][score_check_row][t];
        if (got !== want) begin
          fail($sformatf(
               "page %0d row %0d token %0d score %0d, expected %0d",
               score_check_page,
               score_check_row,
               t,
               got,
               want
               ));
        end
      end
      scores_checked++;
    end
    score_check_valid <= score_rd_valid;
    score_check_row   <= int'(score_rd_row);
    score_check_page  <= score_page;
  end

  always @(posedge clk) begin
    if (p_rd_valid) begin
      if (!p_full[p_rd_buf]) begin
        fail("P read from a buffer that is not full");
      end
      p_rd_data <= p_mem[p_rd_buf][p_rd_row];
    end
    if (p_release_valid) begin
      if (!p_full[p_release_buf]) begin
        fail("release of a P buffer that is not full");
      end
      p_releases[p_release_buf] <= p_releases[p_release_buf] + 1;
    end
  end

  // norm: read each finished tile, then free its accumulator half or halves
  // A tile without pages has no tile-done pulse and counts as done right after the
  // tile before it
  always @(posedge clk) begin
    if (acc_tile_done_valid) begin
      tiles_done++;
      if (tiles_done > tile_count) begin
        fail("more tile-done pulses than tiles");
      end
    end
    while (tiles_done < tile_count && tile_pages[tiles_done] == 0) begin
      tiles_done++;
    end
  end

  initial begin : norm_model
    wait (rst_n);
    for (int tile = 0; tile < tile_count; tile++) begin
      automatic int slices = tile_d128[tile] ? 4 : 2;
      automatic int words = tile_rows[tile] * slices;
      automatic int base = tile_acc_full[tile] ? 0 : (tile_acc_half[tile] ? HALF_WORDS : 0);
      automatic int word = 0;

      if (tile_pages[tile] == 0) begin
        continue;
      end
      while (tiles_done <= tile) begin
        @(posedge clk);
      end
      repeat (pause(tile, BP_NORM, 30)) @(posedge clk);
      if ((tile_bp[tile] & SLOW_NORM) != 0) begin
        repeat (300) @(posedge clk);
      end

      while (word < words) begin
        @(posedge clk);
        if (acc_rd_valid && acc_rd_ready) begin
          acc_check_queue.push_back(tile * ACC_WORDS + word);
          word++;
        end
        if (!(acc_rd_valid && !acc_rd_ready)) begin
          if (word < words && pause(tile, BP_NORM, 3) == 0) begin
            acc_rd_valid <= 1'b1;
            acc_rd_word  <= word_addr_t'(base + word);
          end else begin
            acc_rd_valid <= 1'b0;
          end
        end
      end
      acc_rd_valid <= 1'b0;
      while (acc_check_queue.size() > 0) begin
        @(posedge clk);
      end

      repeat (pause(tile, BP_NORM, 30)) @(posedge clk);
      if ((tile_bp[tile] & SLOW_NORM) != 0) begin
        repeat (100) @(posedge clk);
      end
      @(posedge clk);
      acc_release_valid <= 1'b1;
      acc_release_half  <= tile_acc_half[tile];
      acc_release_full  <= tile_acc_full[tile];
      @(posedge clk);
      acc_release_valid <= 1'b0;
    end
    norm_finished = 1'b1;
  end

  always @(posedge clk) begin
    if (acc_rd_data_valid) begin
      if (acc_check_queue.size() == 0) begin
        fail("accumulator data without a request");
      end else begin
        automatic int entry = acc_check_queue.pop_front();
        automatic int tile = entry / ACC_WORDS;
        automatic int word = entry % ACC_WORDS;
        automatic int slices = tile_d128[tile] ? 4 : 2;
        automatic int row = word / slices;
        automatic int block = word % slices;
        for (int i = 0; i < SLICE_DIMS; i++) begin
          automatic logic signed [31:0] got = acc_rd_data[ACC_W*i+:ACC_W];
          automatic int want = acc_expected[tile][row][SLICE_DIMS*block+i];
          if (got !== want) begin
            fail($sformatf(
                 "tile %0d row %0d dim %0d accumulator %0d, expected %0d",
                 tile,
                 row,
                 SLICE_DIMS * block + i,
                 got,
                 want
                 ));
          end
        end
        words_checked++;
      end
    end
  end

  // Test sequence
  initial begin : main
    automatic int score_rows = 0;
    automatic int acc_words = 0;
    automatic int broadcast_residuals = 0;

    build_scenario();
    plan_order();
    for (int tile = 0; tile < tile_count; tile++) begin
      score_rows += tile_rows[tile] * (tile_pages[tile] + tile_sum_pages[tile]);
      broadcast_residuals += tile_rows[tile] * (tile_pages[tile] + tile_sum_pages[tile]) * (tile_d128[tile] ? 4 : 2);
      if (tile_pages[tile] > 0) begin
        acc_words += tile_rows[tile] * (tile_d128[tile] ? 4 : 2);
      end
    end
    $display(
        "tb_bmb_mac: %0d tiles (%0d FP8, %0d INT4), %0d pages (%0d summary pages), %0d saturating updates",
        tile_count, fp8_tiles, int4_tiles, page_count, summary_pages, saturations);

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (norm_finished && smax_finished);
    repeat (20) @(posedge clk);

    // Throughput of the tiles that run alone. A page takes D cycles, or 3D / 2 with
    // more than 8 rows, where the residual rows double the QK slices. The sub-scale
    // read of an INT4 block costs a cycle where the block's loads would otherwise keep
    // pace with the array: both blocks up to 8 rows, only the QK block above.
    for (int index = 0; index < PERF_TILES; index++) begin
      automatic int tile = perf_tile[index];
      automatic int first = tile_first_page[tile] + PERF_FIRST;
      automatic int last = tile_first_page[tile] + PERF_LAST;
      automatic int dims = tile_d128[tile] ? 128 : 64;
      automatic int expected = tile_rows[tile] > 8 ? 3 * dims / 2 : dims;
      automatic string format = tile_int4[tile] ? "INT4" : tile_fp8[tile] ? "FP8" : "INT8";
      automatic
      real
      per_page = real'(qk_start[last] - qk_start[first]) / real'(PERF_LAST - PERF_FIRST);
      if (tile_int4[tile]) begin
        expected += tile_rows[tile] > 8 ? 1 : 2;
      end
      $display("tb_bmb_mac: D%0d R%0d %s %0.1f cycles per page (QK plus PV)", dims,
               tile_rows[tile], format, per_page);
      if (per_page != real'(expected)) begin
        fail($sformatf(
             "D%0d R%0d throughput %0.1f cycles per page, expected %0d",
             dims,
             tile_rows[tile],
             per_page,
             expected
             ));
      end
    end

    // End state
    if (scores_checked != score_rows) begin
      fail($sformatf("%0d score rows checked, expected %0d", scores_checked, score_rows));
    end
    if (words_checked != acc_words) begin
      fail($sformatf("%0d accumulator words checked, expected %0d", words_checked, acc_words));
    end
    if (tiles_done != tile_count) begin
      fail($sformatf("%0d tiles done, expected %0d", tiles_done, tile_count));
    end
    if (qk_starts != page_count) begin
      fail($sformatf("%0d QK phases, expected %0d", qk_starts, page_count));
    end
    if (residual_rows != broadcast_residuals) begin
      fail($sformatf("%0d residual rows broadcast, expected %0d", residual_rows, broadcast_residuals
           ));
    end
    foreach (slot_state[s]) begin
      if (slot_state[s] != SLOT_FREE) begin
        fail($sformatf("slot %0d not released", s));
      end
    end
    if (score_full != '0 || p_full != '0 || cmd_queue.size() != 0) begin
      fail("banks or commands left over");
    end
    if (marker_pulses != markers_taken) begin
      fail($sformatf("%0d marker pulses for %0d markers taken", marker_pulses, markers_taken));
    end
    if (summary_loads != summary_words) begin
      fail($sformatf(
           "%0d summary loads for %0d K words of %0d summary pages",
           summary_loads,
           summary_words,
           summary_pages
           ));
    end
    if (subscale_reads != 2 * int4_pages) begin
      fail($sformatf("%0d sub-scale reads for %0d INT4 pages", subscale_reads, int4_pages));
    end
    if (reloads_after_int4 == 0 || reloads_after_other == 0) begin
      fail($sformatf(
           "sub-scale reads right behind a block: %0d INT4, %0d INT8 or FP8",
           reloads_after_int4,
           reloads_after_other
           ));
    end

    $display("tb_bmb_mac: %0d commands, %0d score rows, %0d accumulator words, %0d cycles",
             commands_taken, scores_checked, words_checked, cycle);
    $display(
        "tb_bmb_mac: %0d sub-scale reads, %0d right behind an INT4 block, %0d behind INT8 or FP8",
        subscale_reads, reloads_after_int4, reloads_after_other);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_bmb_mac: %0d errors", errors);
    end
    $display("PASS tb_bmb_mac");
    $finish;
  end
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
