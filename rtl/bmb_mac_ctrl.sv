// Phase controller of bmb_mac. Every command is cut into slice jobs, one per 32
// dimensions. A job's 16 loads pass through the load decoder and fill the array's
// shadow register while the previous job broadcasts its rows, and the job advances into
// the compute stage once that stage is free and its phase may start. A QK job
// broadcasts every query row and then its residual row, in 16 cycles for up to 8 rows
// and 32 cycles above, and a PV job takes 16 cycles. Each broadcast row carries a tag
// down the pipeline to the score and accumulator read-modify-writes. Commands run in
// the order they arrive, so a tile's first QK follows the last PV of the tile before. A
// tile without pages sends one no_pages marker, which only retires its Q buffer fill
// and never reaches the array. An INT4 command first reads its block's sub-scale word
// into the decoder, one load cycle ahead of its first slice. A summary command is a QK
// of INT8 rows whose slot goes back after its last load.
module bmb_mac_ctrl
  import bmb_pkg::*;
#(
    localparam int SLICE_W = 2,
    localparam int GROUP_INDEX_W = $clog2(AXI_DATA_W / SUBSCALE_W)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Commands
    input  logic                           i_cmd_valid,
    output logic                           o_cmd_ready,
    input  mac_cmd_t                       i_cmd,
    // Slot loads
    output logic                           o_load_valid,
    output slot_t                          o_load_slot,
    output word_addr_t                     o_load_word,
    output logic                           o_load_d128,
    input  logic       [    NUM_SLOTS-1:0] i_slot_ready,
    output logic                           o_release_valid,
    output slot_t                          o_release_slot,
    // Load decoder, with the beat
    output logic                           o_dec_valid,
    output logic                           o_dec_fp8,
    output logic                           o_dec_int4,
    output logic                           o_dec_v,
    output logic                           o_dec_d128,
    output logic                           o_dec_half,
    output logic                           o_dec_subscale_load,
    // Load decoder, with the slot read
    output logic       [GROUP_INDEX_W-1:0] o_dec_group,
    // Array
    output logic                           o_array_load_valid,
    output logic                           o_array_load_transpose,
    output logic       [$clog2(LANES)-1:0] o_array_load_index,
    output logic                           o_array_swap,
    output logic                           o_array_qk,
    // Broadcast rows
    output logic                           o_qbuf_rd_valid,
    output logic                           o_qbuf_rd_buf,
    output word_addr_t                     o_qbuf_rd_word,
    input  logic       [              1:0] i_qbuf_ready,
    output logic                           o_qbuf_marker_valid,
    output logic                           o_qres_rd_valid,
    output logic                           o_qres_rd_buf,
    output row_t                           o_qres_rd_row,
    output logic       [      SLICE_W-1:0] o_qres_rd_slice,
    output logic                           o_array_residual,
    input  logic       [              1:0] i_p_full,
    output logic                           o_p_rd_valid,
    output logic                           o_p_rd_buf,
    output row_t                           o_p_rd_row,
    input  logic                           i_p_clear,
    input  logic       [  OLD_SHIFT_W-1:0] i_p_old_shift,
    input  logic       [ PART_SHIFT_W-1:0] i_p_part_shift,
    output logic                           o_p_release_valid,
    output logic                           o_p_release_buf,
    // Score banks
    output logic       [              1:0] o_score_full,
    input  logic                           i_score_release_valid,
    input  logic                           i_score_release_bank,
    output logic                           o_score_valid,
    output logic                           o_score_first,
    output logic                           o_score_residual,
    output logic                           o_score_bank,
    output row_t                           o_score_row,
    // Accumulators
    output logic                           o_acc_valid,
    output word_addr_t                     o_acc_word,
    output logic                           o_acc_clear,
    output logic       [  OLD_SHIFT_W-1:0] o_acc_old_shift,
    output logic       [ PART_SHIFT_W-1:0] o_acc_part_shift,
    output logic                           o_acc_tile_done,
    output logic                           o_acc_rd_ready,
    input  logic                           i_acc_release_valid,
    input  logic                           i_acc_release_half,
    input  logic                           i_acc_release_full
);

  localparam int BEAT_W = $clog2(PAGE_TOKENS);
  localparam int LAST_BEAT = PAGE_TOKENS - 1;
  localparam int CYCLE_W = BEAT_W + 1;
  localparam logic [CYCLE_W-1:0] LAST_CYCLE_SHORT = CYCLE_W'(MAX_ROWS - 1);
  localparam logic [CYCLE_W-1:0] LAST_CYCLE_LONG = CYCLE_W'(2 * MAX_ROWS - 1);
  localparam int READ_STAGE = 4;
  localparam int HALF_WORDS = ACC_WORDS / 2;

  typedef enum logic [1:0] {
    LD_IDLE,
    LD_SUBSCALE,
    LD_RUN,
    LD_FULL
  } load_state_e;

  typedef struct packed {
    logic valid;
    logic qk;
    logic residual;
    logic bank;
    row_t row;
    logic first;
    logic phase_last;
    word_addr_t acc_word;
    logic tile_done;
  } row_tag_t;

  typedef struct packed {
    logic qbuf;
    word_addr_t word;
    logic [SLICE_W-1:0] slice;
  } read_addr_t;

  typedef struct packed {
    logic clear;
    logic [OLD_SHIFT_W-1:0] old_shift;
    logic [PART_SHIFT_W-1:0] part_shift;
  } acc_ctrl_t;

  // Load stage
  load_state_e               ld_state_r;
  load_state_e               ld_state_nxt;
  mac_cmd_t                  ld_cmd_r;
  mac_cmd_t                  ld_cmd_nxt;
  logic        [SLICE_W-1:0] ld_slice_r;
  logic        [SLICE_W-1:0] ld_slice_nxt;
  logic        [ BEAT_W-1:0] ld_beat_r;
  logic        [ BEAT_W-1:0] ld_beat_nxt;
  logic                      ld_last_slice;
  logic                      ld_last_beat;
  logic                      ld_done;
  logic                      release_valid_r;
  slot_t                     release_slot_r;
  logic                      dec_valid_r;
  logic                      dec_fp8_r;
  logic                      dec_int4_r;
  logic                      dec_v_r;
  logic                      dec_d128_r;
  logic                      dec_half_r;
  logic                      dec_subscale_load_r;
  word_addr_t                data_word;
  word_addr_t                int4_word;
  word_addr_t                subscale_word;
  logic        [ BEAT_W-1:0] dec_index_r;
  logic                      array_load_valid_r;
  logic                      array_load_transpose_r;
  logic        [ BEAT_W-1:0] array_load_index_r;

  // Compute stage
  logic                      cp_active_r;
  logic        [CYCLE_W-1:0] cp_cycle_r;
  logic        [CYCLE_W-1:0] cp_cycle_last;
  logic                      cp_long;
  logic                      cp_residual;
  row_t                      cp_row;
  // The compute stage reads only some fields of the command
  /* verilator lint_off UNUSEDSIGNAL */
  mac_cmd_t                  cp_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SLICE_W-1:0] cp_slice_r;
  logic                      cp_free_next;
  logic                      cp_last_slice;
  word_addr_t                cp_row_word;

  // Command register
  logic                      cmd_full_r;
  mac_cmd_t                  cmd_r;

  // Phase start and busy state
  logic                      start_ok;
  logic                      advance;
  logic                      ld_free;
  logic                      take_cmd;
  logic                      take_marker;
  logic        [        1:0] acc_need;
  logic        [        1:0] acc_busy_r;
  logic        [        1:0] score_busy_r;
  logic        [        1:0] score_full_r;
  logic        [        1:0] acc_release;

  // Q buffer hand-over
  logic        [        1:0] qbuf_ready_prev_r;
  logic        [        1:0] qbuf_spent_r;
  logic        [        1:0] qbuf_usable;
  logic                      qbuf_marker_r;

  // Row tags
  row_tag_t                  tag0;
  row_tag_t                  tag_r                  [0:READ_STAGE + 1];
  read_addr_t                read_r;
  acc_ctrl_t                 ctrl_r                 [    2:READ_STAGE];

  // Load stage
  assign ld_last_slice = ld_cmd_r.d128 ? ld_slice_r == 2'd3 : ld_slice_r == 2'd1;
  assign ld_last_beat = ld_state_r == LD_RUN && ld_beat_r == BEAT_W'(LAST_BEAT);
  assign ld_done = ld_last_beat || ld_state_r == LD_FULL;

  assign o_load_valid = ld_state_r == LD_RUN || ld_state_r == LD_SUBSCALE;
  assign o_load_slot = ld_cmd_r.slot;
  assign o_load_d128 = ld_cmd_r.d128;

  // Slot words. INT8 and FP8: a word a slice. INT4: a token's row in one word (D = 64,
  // V after K) or two (D = 128), two slices a word, and the sub-scale block behind
  // the rows.
  assign data_word = ld_cmd_r.d128 ? {ld_beat_r, ld_slice_r} :
      {!ld_cmd_r.qk, ld_beat_r, ld_slice_r[0]};
  assign int4_word = ld_cmd_r.d128 ? {1'b0, ld_beat_r, ld_slice_r[1]} :
      {1'b0, !ld_cmd_r.qk, ld_beat_r};
  assign subscale_word = WORD_ADDR_W'(SUBSCALE_WORD) | WORD_ADDR_W'(!ld_cmd_r.d128 && !ld_cmd_r.qk);
  assign o_load_word = ld_state_r == LD_SUBSCALE ? subscale_word :
      ld_cmd_r.int4 ? int4_word : data_word;

  // Group n = j D / 32 + slice, the INT8 word address without the V bit. It goes out
  // with the read, so the decoder can register the group's sub-scale by the time the
  // word arrives.
  assign o_dec_group = ld_cmd_r.d128 ? {ld_beat_r, ld_slice_r} : {1'b0, ld_beat_r, ld_slice_r[0]};

  // Phase start conditions, checked only for the first slice
  assign acc_need = ld_cmd_r.acc_full ? 2'b11 : ld_cmd_r.acc_half ? 2'b10 : 2'b01;

  always_comb begin
    start_ok = 1'b1;
    if (ld_slice_r == '0) begin
      if (ld_cmd_r.qk) begin
        start_ok = !score_busy_r[ld_cmd_r.bank] && i_qbuf_ready[ld_cmd_r.qbuf] &&
            !(ld_cmd_r.tile_first && qbuf_spent_r[ld_cmd_r.qbuf]);
      end else begin
        start_ok = i_p_full[ld_cmd_r.bank] && !(ld_cmd_r.tile_first && |(acc_need & acc_busy_r));
      end
    end
  end

  assign cp_free_next = !cp_active_r || cp_cycle_r == cp_cycle_last;
  assign advance = ld_done && cp_free_next && start_ok;

  // Q buffer hand-over. After a tile's last QK has started, its buffer still reads
  // ready until smax hands it back, so a tile's first QK may use a buffer only once
  // qload has loaded it again. A no_pages marker consumes its tile's fill the same
  // way, so every fill is spent by exactly one tile in command order. The summary QKs
  // of a scoring phase use the fill of the attention phase that follows, so they never
  // spend it.
  assign qbuf_usable = i_qbuf_ready & ~qbuf_spent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qbuf_ready_prev_r <= '0;
      qbuf_spent_r <= '0;
    end else begin
      qbuf_ready_prev_r <= i_qbuf_ready;
      for (int buffer = 0; buffer < 2; buffer++) begin
        if ((advance && ld_cmd_r.qk && ld_slice_r == '0 && ld_cmd_r.tile_last && !ld_cmd_r.summary &&
             ld_cmd_r.qbuf == buffer[0]) || (take_marker && cmd_r.qbuf == buffer[0])) begin
          qbuf_spent_r[buffer] <= 1'b1;
        end else if (i_qbuf_ready[buffer] && !qbuf_ready_prev_r[buffer]) begin
          qbuf_spent_r[buffer] <= 1'b0;
        end
      end
    end
  end

  // Command register. The ready comes from a flop, because a ready made from the
  // command and the slot and Q buffer flags would be a path through this unit from
  // one neighbour to another.
  assign o_cmd_ready = !cmd_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_full_r <= 1'b0;
      cmd_r      <= '0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      cmd_full_r <= 1'b1;
      cmd_r      <= i_cmd;
    end else if (take_cmd || take_marker) begin
      cmd_full_r <= 1'b0;
    end
  end

  // Command take. A marker follows a tile's last PV, another marker or a summary QK,
  // and it is taken from the command register while that PV may still sit in the load
  // stage. A summary QK must start first, because it may be the first QK on the
  // marker's own buffer and would then find the buffer spent.
  assign ld_free = ld_state_r == LD_IDLE || (advance && ld_last_slice);
  assign take_cmd = ld_free && cmd_full_r && !cmd_r.no_pages && i_slot_ready[cmd_r.slot];

  // A marker waits for its tile's fill, the fill waits for smax to hand back the
  // tile before on this buffer, and that needs the earlier tile's last QK or marker,
  // which we have already taken, so the wait cannot close a loop. smax holds an empty
  // tile's hand-back until our pulse, so a marker never takes a later tile's fill.
  assign take_marker = cmd_full_r && cmd_r.no_pages && qbuf_usable[cmd_r.qbuf] &&
      !(ld_state_r != LD_IDLE && ld_cmd_r.qk);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qbuf_marker_r <= 1'b0;
    end else begin
      qbuf_marker_r <= take_marker;
    end
  end

  assign o_qbuf_marker_valid = qbuf_marker_r;

  always_comb begin
    ld_state_nxt = ld_state_r;
    ld_cmd_nxt   = ld_cmd_r;
    ld_slice_nxt = ld_slice_r;
    ld_beat_nxt  = ld_beat_r;

    if (ld_state_r == LD_SUBSCALE) begin
      ld_state_nxt = LD_RUN;
    end else if (ld_state_r == LD_RUN && !ld_last_beat) begin
      ld_beat_nxt = ld_beat_r + 1'b1;
    end else if (ld_done && advance && !ld_last_slice) begin
      ld_state_nxt = LD_RUN;
      ld_slice_nxt = ld_slice_r + 1'b1;
      ld_beat_nxt  = '0;
    end else if (ld_done && !advance) begin
      ld_state_nxt = LD_FULL;
    end else if (ld_done) begin
      ld_state_nxt = LD_IDLE;
    end

    if (take_cmd) begin
      ld_state_nxt = cmd_r.int4 ? LD_SUBSCALE : LD_RUN;
      ld_cmd_nxt   = cmd_r;
      ld_slice_nxt = '0;
      ld_beat_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_state_r <= LD_IDLE;
      ld_cmd_r   <= '0;
      ld_slice_r <= '0;
      ld_beat_r  <= '0;
    end else begin
      ld_state_r <= ld_state_nxt;
      ld_cmd_r   <= ld_cmd_nxt;
      ld_slice_r <= ld_slice_nxt;
      ld_beat_r  <= ld_beat_nxt;
    end
  end

  // Decoder flags with the slot data, one cycle after the read, and the array load
  // one cycle later, after the decoder's register. The slot goes back after its
  // last read, because kvbuf samples the token exponent with the bank read. An INT4
  // block's sub-scale word comes before its first load, so the release still follows
  // every read of the slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r            <= 1'b0;
      dec_fp8_r              <= 1'b0;
      dec_int4_r             <= 1'b0;
      dec_v_r                <= 1'b0;
      dec_d128_r             <= 1'b0;
      dec_half_r             <= 1'b0;
      dec_subscale_load_r    <= 1'b0;
      dec_index_r            <= '0;
      array_load_valid_r     <= 1'b0;
      array_load_transpose_r <= 1'b0;
      array_load_index_r     <= '0;
      release_valid_r        <= 1'b0;
      release_slot_r         <= '0;
    end else begin
      dec_valid_r            <= ld_state_r == LD_RUN;
      dec_fp8_r              <= ld_cmd_r.fp8;
      dec_int4_r             <= ld_cmd_r.int4;
      dec_v_r                <= !ld_cmd_r.qk;
      dec_d128_r             <= ld_cmd_r.d128;
      dec_half_r             <= ld_slice_r[0];
      dec_subscale_load_r    <= ld_state_r == LD_SUBSCALE;
      dec_index_r            <= ld_beat_r;
      array_load_valid_r     <= dec_valid_r;
      array_load_transpose_r <= dec_v_r;
      array_load_index_r     <= dec_index_r;
      release_valid_r        <= ld_last_beat && ld_last_slice && ld_cmd_r.release_slot;
      release_slot_r         <= ld_cmd_r.slot;
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_dec_fp8 = dec_fp8_r;
  assign o_dec_int4 = dec_int4_r;
  assign o_dec_v = dec_v_r;
  assign o_dec_d128 = dec_d128_r;
  assign o_dec_half = dec_half_r;
  assign o_dec_subscale_load = dec_subscale_load_r;
  assign o_array_load_valid = array_load_valid_r;
  assign o_array_load_transpose = array_load_transpose_r;
  assign o_array_load_index = array_load_index_r;
  assign o_release_valid = release_valid_r;
  assign o_release_slot = release_slot_r;

  // Compute stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_active_r <= 1'b0;
      cp_cycle_r  <= '0;
      cp_cmd_r    <= '0;
      cp_slice_r  <= '0;
    end else if (advance) begin
      cp_active_r <= 1'b1;
      cp_cycle_r  <= '0;
      cp_cmd_r    <= ld_cmd_r;
      cp_slice_r  <= ld_slice_r;
    end else if (cp_active_r) begin
      cp_active_r <= cp_cycle_r != cp_cycle_last;
      cp_cycle_r  <= cp_cycle_r + 1'b1;
    end
  end

  // Broadcast order. Up to 8 rows: INT8 row r in cycle r and its residual in
  // cycle 8 + r. Above 8 rows: the residual of row r in cycle 16 + r.
  assign cp_long = cp_cmd_r.qk && cp_cmd_r.rows_m1[ROW_W-1];
  assign cp_cycle_last = cp_long ? LAST_CYCLE_LONG : LAST_CYCLE_SHORT;
  assign cp_residual = cp_cmd_r.qk && (cp_long ? cp_cycle_r[BEAT_W] : cp_cycle_r[BEAT_W-1]);
  assign cp_row = (cp_cmd_r.qk && !cp_long) ? {1'b0, cp_cycle_r[ROW_W-2:0]} : cp_cycle_r[ROW_W-1:0];

  // Rows are read one cycle after their compute cycle, and the first row's operand
  // reaches the multipliers two cycles after its read, so the stationary register
  // is swapped in the cycle after that read. The job's last beat lands in the shadow
  // register one cycle before, through the decoder.
  assign o_array_swap = cp_active_r && cp_cycle_r == CYCLE_W'(2);

  assign cp_last_slice = cp_cmd_r.d128 ? cp_slice_r == 2'd3 : cp_slice_r == 2'd1;
  assign cp_row_word = cp_cmd_r.d128 ? {cp_row, cp_slice_r} : {1'b0, cp_row, cp_slice_r[0]};

  always_comb begin
    tag0.valid = cp_active_r && cp_row <= cp_cmd_r.rows_m1;
    tag0.qk = cp_cmd_r.qk;
    tag0.residual = cp_residual;
    tag0.bank = cp_cmd_r.bank;
    tag0.row = cp_row;
    tag0.first = cp_slice_r == '0 && !cp_residual;
    tag0.phase_last = cp_last_slice && cp_row == cp_cmd_r.rows_m1 && (!cp_cmd_r.qk || cp_residual);
    tag0.acc_word = cp_row_word;
    if (!cp_cmd_r.acc_full && cp_cmd_r.acc_half) begin
      tag0.acc_word = cp_row_word | WORD_ADDR_W'(HALF_WORDS);
    end
    // Gated by valid because the cycle counter rests at 0 after a job, where a
    // one-row phase would match its last row again and repeat the pulse
    tag0.tile_done = tag0.valid && !cp_cmd_r.qk && cp_cmd_r.tile_last && tag0.phase_last;
  end

  // Row reads, from the first tag register. The register puts the decoder's cycle
  // between a job's last load and its first multiply, so jobs still follow each
  // other without a gap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= '{qbuf: cp_cmd_r.qbuf, word: cp_row_word, slice: cp_slice_r};
    end
  end

  assign o_qbuf_rd_valid = tag_r[0].valid && tag_r[0].qk && !tag_r[0].residual;
  assign o_qbuf_rd_buf = read_r.qbuf;
  assign o_qbuf_rd_word = read_r.word;
  assign o_qres_rd_valid = tag_r[0].valid && tag_r[0].residual;
  assign o_qres_rd_buf = read_r.qbuf;
  assign o_qres_rd_row = tag_r[0].row;
  assign o_qres_rd_slice = read_r.slice;
  assign o_p_rd_valid = tag_r[0].valid && !tag_r[0].qk;
  assign o_p_rd_buf = tag_r[0].bank;
  assign o_p_rd_row = tag_r[0].row;

  // Row tag pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage <= READ_STAGE + 1; stage++) begin
        tag_r[stage] <= '0;
      end
      for (int stage = 2; stage <= READ_STAGE; stage++) begin
        ctrl_r[stage] <= '0;
      end
    end else begin
      tag_r[0] <= tag0;
      for (int stage = 1; stage <= READ_STAGE + 1; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
      ctrl_r[2] <= '{clear: i_p_clear, old_shift: i_p_old_shift, part_shift: i_p_part_shift};
      for (int stage = 3; stage <= READ_STAGE; stage++) begin
        ctrl_r[stage] <= ctrl_r[stage-1];
      end
    end
  end

  assign o_array_qk = tag_r[1].qk;
  assign o_array_residual = tag_r[1].residual;
  assign o_p_release_valid = tag_r[1].valid && !tag_r[1].qk && tag_r[1].phase_last;
  assign o_p_release_buf = tag_r[1].bank;

  assign o_score_valid = tag_r[READ_STAGE].valid && tag_r[READ_STAGE].qk;
  assign o_score_first = tag_r[READ_STAGE].first;
  assign o_score_residual = tag_r[READ_STAGE].residual;
  assign o_score_bank = tag_r[READ_STAGE].bank;
  assign o_score_row = tag_r[READ_STAGE].row;

  assign o_acc_valid = tag_r[READ_STAGE].valid && !tag_r[READ_STAGE].qk;
  assign o_acc_word = tag_r[READ_STAGE].acc_word;
  assign o_acc_clear = ctrl_r[READ_STAGE].clear;
  assign o_acc_old_shift = ctrl_r[READ_STAGE].old_shift;
  assign o_acc_part_shift = ctrl_r[READ_STAGE].part_shift;
  assign o_acc_tile_done = tag_r[READ_STAGE].tile_done;

  // norm gets the accumulator read port in cycles where PV reads no word. The ready
  // is made from the registers behind o_acc_valid and o_acc_clear, because in
  // bmb_mac_acc it would be a path from an input straight to an output.
  assign o_acc_rd_ready = !(tag_r[READ_STAGE].valid && !tag_r[READ_STAGE].qk &&
                            !ctrl_r[READ_STAGE].clear);

  // Busy state of score banks and accumulator halves
  assign acc_release = !i_acc_release_valid ? 2'b00 :
      i_acc_release_full ? 2'b11 : i_acc_release_half ? 2'b10 : 2'b01;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_busy_r <= '0;
      score_full_r <= '0;
      acc_busy_r   <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (i_score_release_valid && i_score_release_bank == bank[0]) begin
          score_busy_r[bank] <= 1'b0;
          score_full_r[bank] <= 1'b0;
        end
        if (advance && ld_cmd_r.qk && ld_slice_r == '0 && ld_cmd_r.bank == bank[0]) begin
          score_busy_r[bank] <= 1'b1;
        end
        if (tag_r[READ_STAGE+1].valid && tag_r[READ_STAGE+1].qk &&
            tag_r[READ_STAGE+1].phase_last && tag_r[READ_STAGE+1].bank == bank[0]) begin
          score_full_r[bank] <= 1'b1;
        end
      end
      acc_busy_r <= acc_busy_r & ~acc_release;
      if (advance && !ld_cmd_r.qk && ld_slice_r == '0 && ld_cmd_r.tile_first) begin
        acc_busy_r <= (acc_busy_r & ~acc_release) | acc_need;
      end
    end
  end

  assign o_score_full = score_full_r;

  // Assertions
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("bmb_mac_ctrl: command changed while waiting");

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_full_r && !take_cmd && !take_marker |=> cmd_full_r && $stable(
      cmd_r
  ))
  else $error("bmb_mac_ctrl: registered command lost before it was taken");

  a_load_slot_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_valid |-> i_slot_ready[o_load_slot])
  else $error("bmb_mac_ctrl: load from slot %0d that is not ready", o_load_slot);

  a_qbuf_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qbuf_rd_valid |-> i_qbuf_ready[o_qbuf_rd_buf])
  else $error("bmb_mac_ctrl: Q read from a buffer that is not ready");

  a_p_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p_rd_valid |-> i_p_full[o_p_rd_buf])
  else $error("bmb_mac_ctrl: P read from a buffer that is not full");

  a_score_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_score_release_valid |-> score_full_r[i_score_release_bank])
  else $error("bmb_mac_ctrl: release of score bank %0d that is not full", i_score_release_bank);

  a_acc_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_release_valid |-> (acc_release & ~acc_busy_r) == '0)
  else $error("bmb_mac_ctrl: release of an accumulator half that is not in use");

  // At the swap the shadow register may take only the next job's first beat
  a_swap_load_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_array_swap && o_array_load_valid |-> o_array_load_index == '0)
  else $error("bmb_mac_ctrl: shadow load of beat %0d at the swap", o_array_load_index);

  a_int4_not_fp8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_state_r != LD_IDLE && ld_cmd_r.int4 |-> !ld_cmd_r.fp8)
  else $error("bmb_mac_ctrl: INT4 command with fp8 set");

  a_subscale_int4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_state_r == LD_SUBSCALE |-> ld_cmd_r.int4 && ld_slice_r == '0 && ld_beat_r == '0)
  else $error("bmb_mac_ctrl: sub-scale read outside the start of an INT4 block");

  // One sub-scale word a block, right before its first load
  a_subscale_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_state_r == LD_RUN && ld_cmd_r.int4 && ld_slice_r == '0 && ld_beat_r == '0 |->
      $past(
      ld_state_r == LD_SUBSCALE
  ))
  else $error("bmb_mac_ctrl: INT4 block started without its sub-scale word");

  a_subscale_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_state_r == LD_SUBSCALE |->
      o_load_word == WORD_ADDR_W'(SUBSCALE_WORD + int'(!ld_cmd_r.d128 && !ld_cmd_r.qk)))
  else $error("bmb_mac_ctrl: sub-scale read of word %0d", o_load_word);

  a_int4_data_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_state_r == LD_RUN && ld_cmd_r.int4 |-> o_load_word < WORD_ADDR_W'(SUBSCALE_WORD))
  else $error("bmb_mac_ctrl: INT4 load of word %0d", o_load_word);

  a_load_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_array_load_valid |-> $past(
      o_load_valid, 2
  ))
  else $error("bmb_mac_ctrl: array load without a slot read two cycles before");

  a_half_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag0.valid && !cp_cmd_r.qk && !cp_cmd_r.acc_full |-> cp_row_word < WORD_ADDR_W'(HALF_WORDS))
  else $error("bmb_mac_ctrl: tile does not fit one accumulator half");

  a_score_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_score_valid |-> score_busy_r[o_score_bank] && !score_full_r[o_score_bank])
  else $error("bmb_mac_ctrl: score write to bank %0d that is not in use", o_score_bank);

  a_first_qk_fresh_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && ld_cmd_r.qk && ld_slice_r == '0 && ld_cmd_r.tile_first |->
      qbuf_usable[ld_cmd_r.qbuf])
  else $error("bmb_mac_ctrl: first QK on Q buffer %0d before it was loaded again", ld_cmd_r.qbuf);

  a_marker_usable_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_marker |-> i_qbuf_ready[cmd_r.qbuf] && !qbuf_spent_r[cmd_r.qbuf])
  else $error("bmb_mac_ctrl: no_pages marker on unusable Q buffer %0d", cmd_r.qbuf);

  a_marker_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_state_r != LD_IDLE |-> !ld_cmd_r.no_pages)
  else $error("bmb_mac_ctrl: no_pages marker in the load stage");

  a_marker_no_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cp_active_r |-> !cp_cmd_r.no_pages)
  else $error("bmb_mac_ctrl: no_pages marker in the compute stage");

  a_marker_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_qbuf_marker_valid |-> $past(
      cmd_full_r && cmd_r.no_pages
  ))
  else $error("bmb_mac_ctrl: marker pulse without a marker taken");

  a_marker_after_pv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_marker && ld_state_r != LD_IDLE |-> !ld_cmd_r.qk)
  else $error("bmb_mac_ctrl: no_pages marker taken behind a QK");

  a_residual_after_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qres_rd_valid |-> i_qbuf_ready[o_qres_rd_buf])
  else $error("bmb_mac_ctrl: residual read from a buffer that is not ready");

  a_tile_done_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_tile_done |-> o_acc_valid)
  else $error("bmb_mac_ctrl: tile done without an accumulator row");

  // Summary pages
  a_summary_qk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_full_r && cmd_r.summary |-> cmd_r.qk && !cmd_r.no_pages && !cmd_r.fp8 && !cmd_r.int4 &&
      cmd_r.release_slot)
  else $error("bmb_mac_ctrl: summary command that is not an INT8 QK releasing its slot");

  a_summary_k_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && ld_cmd_r.summary |->
      o_load_word == (ld_cmd_r.d128 ? {ld_beat_r, ld_slice_r} : {1'b0, ld_beat_r, ld_slice_r[0]}))
  else $error("bmb_mac_ctrl: summary load of word %0d", o_load_word);

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_spent_check
    a_summary_never_spends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        qbuf_spent_r[buffer]
    ) |-> $past(
        (take_marker && cmd_r.qbuf == buffer[0]) ||
        (advance && ld_cmd_r.qk && !ld_cmd_r.summary && ld_cmd_r.tile_last && ld_cmd_r.qbuf == buffer[0])
    ))
    else $error("bmb_mac_ctrl: Q buffer %0d spent by a summary QK", buffer);
  end

  a_part_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_valid |-> $signed(
      o_acc_part_shift
  ) <= 8)
  else $error("bmb_mac_ctrl: part_shift %0d above 8", $signed(o_acc_part_shift));
`endif

endmodule
