// Page-slot pool: eight single-port banks, one per slot, and the shared descriptor and
// scale macro. A slot is allocated with its user and burst counts, filled by bmb_rdma,
// turns READY when every expected burst is done, and goes back to FREE when its last
// user releases it. A bank is written only before READY and read only while READY,
// so the fill port and the two read ports never meet on a bank. A cancelled slot
// expects only the bursts that were issued and reads as zero. Every beat written also
// raises the slot's token exponent for its pair of words, which the load and exponent
// ports read for FP8 pages.
module bmb_kvbuf
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    input  logic                      i_alloc_valid,
    output logic                      o_alloc_ready,
    input  logic  [ SLOT_USERS_W-1:0] i_alloc_users,
    input  logic  [SLOT_BURSTS_W-1:0] i_alloc_bursts,
    output slot_t                     o_alloc_slot,

    // Fill from bmb_rdma
    input logic                        i_slot_wr_valid,
    input slot_t                       i_slot_wr_slot,
    input word_addr_t                  i_slot_wr_word,
    input logic       [AXI_DATA_W-1:0] i_slot_wr_data,
    input logic                        i_scale_wr_valid,
    input word_addr_t                  i_scale_wr_word,
    input logic       [AXI_DATA_W-1:0] i_scale_wr_data,
    input logic                        i_desc_wr_valid,
    input qid_t                        i_desc_wr_qid,
    input logic                        i_desc_wr_word,
    input logic       [AXI_DATA_W-1:0] i_desc_wr_data,
    input logic                        i_burst_done_valid,
    input slot_t                       i_burst_done_slot,
    // No consumer port carries a slot's read error, so the flag is not kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        i_burst_done_error,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [NUM_SLOTS-1:0] o_slot_ready,

    // Array load port
    input  logic                        i_load_valid,
    input  slot_t                       i_load_slot,
    input  word_addr_t                  i_load_word,
    input  logic                        i_load_d128,
    output logic       [AXI_DATA_W-1:0] o_load_data,
    output kv_exp_pair_t                o_load_exp,

    // Token exponent port
    input  logic                      i_exp_rd_valid,
    input  slot_t                     i_exp_rd_slot,
    input  logic                      i_exp_rd_d128,
    input  logic                      i_exp_rd_v,
    output kv_exp_t [PAGE_TOKENS-1:0] o_exp_rd_data,

    // Quantizer port
    input  logic                        i_quant_rd_valid,
    input  slot_t                       i_quant_rd_slot,
    input  word_addr_t                  i_quant_rd_word,
    output logic       [AXI_DATA_W-1:0] o_quant_rd_data,

    // Scale port
    input  logic                        i_scale_rd_valid,
    input  word_addr_t                  i_scale_rd_word,
    output logic                        o_scale_rd_grant,
    output logic       [AXI_DATA_W-1:0] o_scale_rd_data,

    // Descriptor port
    input  logic                        i_desc_rd_valid,
    input  word_addr_t                  i_desc_rd_word,
    output logic                        o_desc_rd_grant,
    output logic       [AXI_DATA_W-1:0] o_desc_rd_data,

    // Releases
    input logic  i_mac_release_valid,
    input slot_t i_mac_release_slot,
    input logic  i_smax_release_valid,
    input slot_t i_smax_release_slot,
    input logic  i_quant_release_valid,
    input slot_t i_quant_release_slot,

    // Cancel
    input logic                      i_cancel_valid,
    input slot_t                     i_cancel_slot,
    input logic  [SLOT_BURSTS_W-1:0] i_cancel_bursts
);

  localparam int RELEASE_W = 2;

  typedef enum logic [1:0] {
    SLOT_FREE      = 2'd0,
    SLOT_ALLOCATED = 2'd1,
    SLOT_FILLING   = 2'd2,
    SLOT_READY     = 2'd3
  } slot_state_e;

  slot_state_e                     state_r       [NUM_SLOTS];
  slot_state_e                     state_nxt     [NUM_SLOTS];
  logic        [ SLOT_USERS_W-1:0] users_r       [NUM_SLOTS];
  logic        [ SLOT_USERS_W-1:0] users_nxt     [NUM_SLOTS];
  logic        [SLOT_BURSTS_W-1:0] expected_r    [NUM_SLOTS];
  logic        [SLOT_BURSTS_W-1:0] expected_nxt  [NUM_SLOTS];
  logic        [SLOT_BURSTS_W-1:0] done_r        [NUM_SLOTS];
  logic        [SLOT_BURSTS_W-1:0] done_nxt      [NUM_SLOTS];
  logic        [    NUM_SLOTS-1:0] cancelled_r;
  logic        [    NUM_SLOTS-1:0] cancelled_nxt;

  // Per-slot events
  logic        [    NUM_SLOTS-1:0] slot_free;
  logic        [    NUM_SLOTS-1:0] alloc_hit;
  logic        [    NUM_SLOTS-1:0] write_hit;
  logic        [    NUM_SLOTS-1:0] done_hit;
  logic        [    NUM_SLOTS-1:0] cancel_hit;
  logic        [    NUM_SLOTS-1:0] load_hit;
  logic        [    NUM_SLOTS-1:0] quant_hit;
  logic        [    RELEASE_W-1:0] release_count [NUM_SLOTS];

  // Burst done, one cycle late
  // The token exponents of a beat are merged in the cycle after its write, so a burst's
  // done is held back a cycle to keep READY behind the merge of the last beat.
  logic                            done_valid_r;
  slot_t                           done_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= i_burst_done_valid;
    end
    done_slot_r <= i_burst_done_slot;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_free[s] = state_r[s] == SLOT_FREE;
      write_hit[s] = i_slot_wr_valid && i_slot_wr_slot == SLOT_W'(s);
      done_hit[s] = done_valid_r && done_slot_r == SLOT_W'(s);
      cancel_hit[s] = i_cancel_valid && i_cancel_slot == SLOT_W'(s);
      load_hit[s] = i_load_valid && i_load_slot == SLOT_W'(s);
      quant_hit[s] = i_quant_rd_valid && i_quant_rd_slot == SLOT_W'(s);
      release_count[s] = RELEASE_W'(i_mac_release_valid && i_mac_release_slot == SLOT_W'(s)) +
          RELEASE_W'(i_smax_release_valid && i_smax_release_slot == SLOT_W'(s)) +
          RELEASE_W'(i_quant_release_valid && i_quant_release_slot == SLOT_W'(s));
    end
  end

  // Lowest free slot
  always_comb begin
    o_alloc_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        o_alloc_slot = SLOT_W'(s);
      end
    end
  end

  assign o_alloc_ready = slot_free != '0;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      alloc_hit[s] = i_alloc_valid && o_alloc_ready && o_alloc_slot == SLOT_W'(s);
    end
  end

  // Slot state
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      state_nxt[s] = state_r[s];
      users_nxt[s] = users_r[s];
      expected_nxt[s] = expected_r[s];
      done_nxt[s] = done_r[s] + SLOT_BURSTS_W'(done_hit[s]);
      cancelled_nxt[s] = cancelled_r[s];

      if (cancel_hit[s]) begin
        expected_nxt[s]  = i_cancel_bursts;
        cancelled_nxt[s] = 1'b1;
      end

      case (state_r[s])
        SLOT_FREE: begin
          if (alloc_hit[s]) begin
            state_nxt[s] = i_alloc_bursts == '0 ? SLOT_READY : SLOT_ALLOCATED;
            users_nxt[s] = i_alloc_users;
            expected_nxt[s] = i_alloc_bursts;
            done_nxt[s] = '0;
            cancelled_nxt[s] = 1'b0;
          end
        end
        SLOT_ALLOCATED, SLOT_FILLING: begin
          if (done_nxt[s] == expected_nxt[s]) begin
            state_nxt[s] = SLOT_READY;
          end else if (write_hit[s] || done_hit[s]) begin
            state_nxt[s] = SLOT_FILLING;
          end
        end
        SLOT_READY: begin
          users_nxt[s] = users_r[s] - SLOT_USERS_W'(release_count[s]);
          if (users_nxt[s] == '0) begin
            state_nxt[s] = SLOT_FREE;
            cancelled_nxt[s] = 1'b0;
          end
        end
        // Unreachable, the case lists all four slot states
        /* verilator coverage_off */
        default: ;
        /* verilator coverage_on */
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_r[s] <= SLOT_FREE;
        users_r[s] <= '0;
        expected_r[s] <= '0;
        done_r[s] <= '0;
      end
      cancelled_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_r[s] <= state_nxt[s];
        users_r[s] <= users_nxt[s];
        expected_r[s] <= expected_nxt[s];
        done_r[s] <= done_nxt[s];
      end
      cancelled_r <= cancelled_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_slot_ready[s] = state_r[s] == SLOT_READY;
    end
  end

  // Slot banks
  logic [AXI_DATA_W-1:0] bank_rdata[NUM_SLOTS];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_bank
    word_addr_t bank_addr;

    always_comb begin
      if (write_hit[s]) begin
        bank_addr = i_slot_wr_word;
      end else if (load_hit[s]) begin
        bank_addr = i_load_word;
      end else begin
        bank_addr = i_quant_rd_word;
      end
    end

    bmb_ram_sp #(
        .DEPTH(SLOT_WORDS),
        .WIDTH(AXI_DATA_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_ce   (write_hit[s] || load_hit[s] || quant_hit[s]),
        .i_we   (write_hit[s]),
        .i_addr (bank_addr),
        .i_wdata(i_slot_wr_data),
        .o_rdata(bank_rdata[s])
    );
  end

  // Read data select
  // A cancelled slot holds a previous owner's words, or none at all after reset, and the
  // quantizer would take old INT8 page data as BF16 with NaN and infinity patterns. Its
  // reads return zero instead. Each read port keeps a one-hot bank select with the
  // cancelled slot's bit left clear, so the port is an AND-OR of the eight banks.
  logic [NUM_SLOTS-1:0] load_select_r;
  logic [NUM_SLOTS-1:0] quant_select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_select_r  <= '0;
      quant_select_r <= '0;
    end else begin
      if (i_load_valid) begin
        load_select_r <= load_hit & ~cancelled_r;
      end
      if (i_quant_rd_valid) begin
        quant_select_r <= quant_hit & ~cancelled_r;
      end
    end
  end

  always_comb begin
    o_load_data = '0;
    o_quant_rd_data = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_load_data = o_load_data | (bank_rdata[s] & {AXI_DATA_W{load_select_r[s]}});
      o_quant_rd_data = o_quant_rd_data | (bank_rdata[s] & {AXI_DATA_W{quant_select_r[s]}});
    end
  end

  // Token exponents
  // Entry e of a slot holds the largest effective exponent of words 2e and 2e + 1. The
  // byte exponents of a beat are registered in the cycle it is written, and their maximum
  // is merged in the next, where the burst done is also taken, so the entries are
  // complete when the slot turns READY. The entries have no reset, because a slot is
  // cleared when it is allocated and read only after that.
  localparam int ENTRY_W = $clog2(KV_EXP_ENTRIES);
  localparam int PAIRS = KV_EXP_ENTRIES / 2;
  localparam int PAIR_W = $clog2(PAIRS);

  typedef kv_exp_t [KV_EXP_ENTRIES-1:0] slot_exp_t;

  // Zero, subnormal and NaN bytes count as exponent 1
  function automatic kv_exp_t byte_exp(logic [6:0] magnitude);
    if (magnitude[6:3] == '0 || magnitude == 7'h7f) begin
      return kv_exp_t'(1);
    end
    return magnitude[6:3];
  endfunction

  function automatic kv_exp_t larger(kv_exp_t a, kv_exp_t b);
    return a > b ? a : b;
  endfunction

  slot_exp_t                 exp_r          [   NUM_SLOTS];
  slot_exp_t                 exp_nxt        [   NUM_SLOTS];
  kv_exp_t                   byte_exp_r     [  BEAT_BYTES];
  kv_exp_t                   beat_tree      [2*BEAT_BYTES];
  logic                      merge_valid_r;
  slot_t                     merge_slot_r;
  logic      [  ENTRY_W-1:0] merge_entry_r;
  kv_exp_t                   merge_exp;
  logic      [NUM_SLOTS-1:0] merge_hit;
  slot_exp_t                 merge_slot_exp;
  kv_exp_t                   merge_result;

  // Byte exponents at the write port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
    end else begin
      merge_valid_r <= i_slot_wr_valid;
    end
    merge_slot_r  <= i_slot_wr_slot;
    merge_entry_r <= i_slot_wr_word[WORD_ADDR_W-1:1];
    for (int b = 0; b < BEAT_BYTES; b++) begin
      byte_exp_r[b] <= byte_exp(i_slot_wr_data[8*b+:7]);
    end
  end

  // Beat maximum
  always_comb begin
    beat_tree[0] = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      beat_tree[BEAT_BYTES+b] = byte_exp_r[b];
    end
    for (int n = BEAT_BYTES - 1; n > 0; n--) begin
      beat_tree[n] = larger(beat_tree[2*n], beat_tree[2*n+1]);
    end
  end

  assign merge_exp = beat_tree[1];

  // Merge and clear. A slot with a merge pending is still filling, so a merge and a
  // clear never meet on one slot.
  assign merge_slot_exp = exp_r[merge_slot_r];
  assign merge_result = larger(merge_slot_exp[merge_entry_r], merge_exp);

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      merge_hit[s] = merge_valid_r && merge_slot_r == SLOT_W'(s);
      exp_nxt[s]   = exp_r[s];
      if (alloc_hit[s]) begin
        exp_nxt[s] = '0;
      end else if (merge_hit[s]) begin
        exp_nxt[s][merge_entry_r] = merge_result;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    exp_r <= exp_nxt;
  end

  // Exponent reads
  // Both ports pick their entries in the request cycle and hold them in a register, so a
  // read made in the cycle of the slot's last release is not reached by its reallocation.
  // The load port returns a D = 128 token's two entries and bmb_kvdec takes the larger,
  // because the compare does not fit between the slot input and the register.
  slot_exp_t                   load_slot_exp;
  logic      [     PAIR_W-1:0] load_pair;
  kv_exp_t                     load_low;
  kv_exp_t                     load_high;
  kv_exp_pair_t                load_exp_nxt;
  kv_exp_pair_t                load_exp_r;
  slot_exp_t                   read_slot_exp;
  kv_exp_t   [PAGE_TOKENS-1:0] read_exp_nxt;
  kv_exp_t   [PAGE_TOKENS-1:0] read_exp_r;

  assign load_slot_exp = exp_r[i_load_slot];
  assign load_pair = i_load_word[WORD_ADDR_W-1:2];
  assign load_low = load_slot_exp[2*load_pair];
  assign load_high = load_slot_exp[2*load_pair+1];

  always_comb begin
    if (i_load_d128) begin
      load_exp_nxt = {load_high, load_low};
    end else if (i_load_word[1]) begin
      load_exp_nxt = {load_high, load_high};
    end else begin
      load_exp_nxt = {load_low, load_low};
    end
  end

  // At D = 64 the 16 K tokens are entries 0 to 15 and the V tokens entries 16 to 31
  assign read_slot_exp = exp_r[i_exp_rd_slot];

  always_comb begin
    for (int j = 0; j < PAGE_TOKENS; j++) begin
      if (i_exp_rd_d128) begin
        read_exp_nxt[j] = larger(read_slot_exp[2*j], read_slot_exp[2*j+1]);
      end else begin
        read_exp_nxt[j] = read_slot_exp[{i_exp_rd_v, TOKEN_W'(j)}];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_valid) begin
      load_exp_r <= load_exp_nxt;
    end
    if (i_exp_rd_valid) begin
      read_exp_r <= read_exp_nxt;
    end
  end

  assign o_load_exp = load_exp_r;
  assign o_exp_rd_data = read_exp_r;

  // Descriptor and scale macro
  // Descriptor word w of queue entry e sits at 2e + w and the scale line of slot s at
  // 32 + 2s and 33 + 2s. Both read grants are flops, so no path runs from a port of
  // this unit to another. Every beat written here waits one cycle in a write buffer,
  // and no read is granted in the cycle that it goes into the macro.
  localparam int SHARED_DEPTH = 64;
  localparam int SCALE_INDEX_W = WORD_ADDR_W - 1;

  word_addr_t                  shared_addr;
  logic                        shared_write;
  logic                        shared_read;
  logic       [AXI_DATA_W-1:0] shared_rdata;
  slot_t                       scale_slot;
  logic                        scale_zero_r;

  // Write buffer
  logic                        write_valid;
  word_addr_t                  write_addr;
  logic                        buffer_valid_r;
  word_addr_t                  buffer_addr_r;
  logic       [AXI_DATA_W-1:0] buffer_data_r;

  assign write_valid = i_scale_wr_valid || i_desc_wr_valid;
  assign write_addr = i_scale_wr_valid ? {1'b1, i_scale_wr_word[SCALE_INDEX_W-1:0]} :
      {1'b0, i_desc_wr_qid, i_desc_wr_word};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_valid_r <= 1'b0;
    end else begin
      buffer_valid_r <= write_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    buffer_addr_r <= write_addr;
    buffer_data_r <= i_scale_wr_valid ? i_scale_wr_data : i_desc_wr_data;
  end

  // Read grants
  // The scale grant works as a ready and can be high with no scale request. The
  // descriptor grant is high only for a request, because cmdq takes it without its
  // valid. It is given a cycle ahead for a request that is held, or for the odd word
  // that both readers ask for right after an even one.
  logic scale_grant_r;
  logic scale_grant_nxt;
  logic desc_grant_r;
  logic desc_grant_nxt;
  logic scale_fire;
  logic scale_next;
  logic desc_next;

  assign scale_fire = i_scale_rd_valid && scale_grant_r;
  assign scale_next = i_scale_rd_valid && (!scale_grant_r || !i_scale_rd_word[0]);
  assign desc_next = i_desc_rd_valid && (!desc_grant_r || !i_desc_rd_word[0]);
  assign desc_grant_nxt = desc_next && !scale_next && !write_valid;
  assign scale_grant_nxt = !write_valid && !desc_grant_nxt;
  assign scale_slot = i_scale_rd_word[SLOT_W:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_grant_r <= 1'b0;
      desc_grant_r  <= 1'b0;
      scale_zero_r  <= 1'b0;
    end else begin
      scale_grant_r <= scale_grant_nxt;
      desc_grant_r  <= desc_grant_nxt;
      if (scale_fire) begin
        scale_zero_r <= cancelled_r[scale_slot];
      end
    end
  end

  assign o_scale_rd_grant = scale_grant_r;
  assign o_desc_rd_grant = desc_grant_r;

  // Macro port
  assign shared_read = scale_fire || desc_grant_r;
  assign shared_write = buffer_valid_r;

  always_comb begin
    if (scale_fire) begin
      shared_addr = {1'b1, i_scale_rd_word[SCALE_INDEX_W-1:0]};
    end else if (desc_grant_r) begin
      shared_addr = i_desc_rd_word;
    end else begin
      shared_addr = buffer_addr_r;
    end
  end

  bmb_ram_sp #(
      .DEPTH(SHARED_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_shared (
      .i_clk  (i_clk),
      .i_ce   (shared_write || shared_read),
      .i_we   (shared_write),
      .i_addr (shared_addr),
      .i_wdata(buffer_data_r),
      .o_rdata(shared_rdata)
  );

  assign o_scale_rd_data = scale_zero_r ? '0 : shared_rdata;
  assign o_desc_rd_data  = shared_rdata;

  // Assertions
`ifndef SYNTHESIS
  // Scale words 2s and 2s+1 belong to slot s
  localparam int SCALE_SLOT_WORDS = 2 * NUM_SLOTS;

  logic  scale_wr_owned;
  slot_t scale_wr_owner;

  assign scale_wr_owned = 32'(i_scale_wr_word) < SCALE_SLOT_WORDS;
  assign scale_wr_owner = i_scale_wr_word[SLOT_W:1];

  word_addr_t desc_odd_word;

  assign desc_odd_word = {i_desc_rd_word[WORD_ADDR_W-1:1], 1'b1};

  a_read_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      load_select_r
  ) && $onehot0(
      quant_select_r
  ))
  else $error("bmb_kvbuf: read port selects two banks");

  a_one_shared_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_scale_wr_valid && i_desc_wr_valid))
  else $error("bmb_kvbuf: scale and descriptor beats written in the same cycle");

  a_scale_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_scale_wr_valid || 32'(i_scale_wr_word) < SCALE_SLOT_WORDS) &&
      (!i_scale_rd_valid || 32'(i_scale_rd_word) < SCALE_SLOT_WORDS))
  else $error("bmb_kvbuf: scale word beyond the scale lines");

  a_desc_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rd_valid |-> !i_desc_rd_word[WORD_ADDR_W-1])
  else $error("bmb_kvbuf: descriptor read of word %0d in the scale lines", i_desc_rd_word);

  a_desc_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rd_valid && !o_desc_rd_grant |=> i_desc_rd_valid && $stable(
      i_desc_rd_word
  ))
  else $error("bmb_kvbuf: descriptor read dropped or changed before its grant");

  a_scale_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scale_rd_valid && !o_scale_rd_grant |=> i_scale_rd_valid && $stable(
      i_scale_rd_word
  ))
  else $error("bmb_kvbuf: scale read dropped or changed before its grant");

  a_grants_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scale_grant_r && desc_grant_r))
  else $error("bmb_kvbuf: scale and descriptor reads granted in the same cycle");

  a_desc_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_grant_r |-> i_desc_rd_valid)
  else $error("bmb_kvbuf: descriptor grant with no descriptor read");

  a_desc_odd_word_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_rd_valid && o_desc_rd_grant && !i_desc_rd_word[0] |=>
      i_desc_rd_valid && i_desc_rd_word == $past(
      desc_odd_word
  ))
  else $error("bmb_kvbuf: descriptor word %0d not followed by its odd word", $past(i_desc_rd_word));

  a_buffer_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buffer_valid_r |-> !scale_grant_r && !desc_grant_r)
  else $error("bmb_kvbuf: read granted while a write waits in the buffer");

  a_read_write_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shared_read && write_valid |-> shared_addr != write_addr)
  else $error("bmb_kvbuf: word %0d read in the cycle it arrives for writing", write_addr);

  a_scale_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_fire |-> state_r[scale_slot] == SLOT_READY)
  else
    $error("bmb_kvbuf: scale read of slot %0d in state %s", scale_slot, state_r[scale_slot].name());

  a_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && !o_alloc_ready |=>
      i_alloc_valid && $stable(
      {i_alloc_users, i_alloc_bursts}
  ))
  else $error("bmb_kvbuf: allocation request dropped or changed while stalled");

  a_alloc_users :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && o_alloc_ready |-> i_alloc_users != '0)
  else $error("bmb_kvbuf: slot allocated with no users");

  a_two_readers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load_hit & quant_hit) == '0)
  else $error("bmb_kvbuf: load and quantizer ports read one bank in the same cycle");

  a_scale_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scale_wr_valid && scale_wr_owned |-> state_r[scale_wr_owner] != SLOT_READY)
  else
    $error("bmb_kvbuf: scale write to word %0d of READY slot %0d", i_scale_wr_word, scale_wr_owner);

  // Merged beat, for the merge check
  logic    [ENTRY_W-1:0] merged_entry_r;
  kv_exp_t               merged_exp_r;

  always_ff @(posedge i_clk) begin
    merged_entry_r <= merge_entry_r;
    merged_exp_r   <= merge_exp;
  end

  a_exp_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exp_rd_valid |-> 32'(i_exp_rd_slot) < NUM_SLOTS)
  else $error("bmb_kvbuf: exponent read of slot %0d", i_exp_rd_slot);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
    a_write_before_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_hit[s] |-> state_r[s] == SLOT_ALLOCATED || state_r[s] == SLOT_FILLING)
    else $error("bmb_kvbuf: fill write to slot %0d in state %s", s, state_r[s].name());

    a_done_before_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_hit[s] |-> state_r[s] == SLOT_ALLOCATED || state_r[s] == SLOT_FILLING)
    else $error("bmb_kvbuf: burst done for slot %0d in state %s", s, state_r[s].name());

    a_done_within_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[s] != SLOT_FREE |-> done_r[s] <= expected_r[s])
    else
      $error(
          "bmb_kvbuf: slot %0d has %0d bursts done of %0d expected", s, done_r[s], expected_r[s]
      );

    a_load_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_hit[s] |-> state_r[s] == SLOT_READY)
    else $error("bmb_kvbuf: load read of slot %0d in state %s", s, state_r[s].name());

    a_quant_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        quant_hit[s] |-> state_r[s] == SLOT_READY)
    else $error("bmb_kvbuf: quantizer read of slot %0d in state %s", s, state_r[s].name());

    a_release_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_count[s] != '0 |-> state_r[s] == SLOT_READY)
    else $error("bmb_kvbuf: release of slot %0d in state %s", s, state_r[s].name());

    a_users_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_count[s] != '0 |-> 32'(release_count[s]) <= 32'(users_r[s]))
    else
      $error("bmb_kvbuf: %0d releases of slot %0d with %0d users", release_count[s], s, users_r[s]);

    a_users_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[s] != SLOT_FREE |-> users_r[s] != '0)
    else $error("bmb_kvbuf: slot %0d in use with no users", s);

    a_cancel_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cancel_hit[s] |-> !slot_free[s] && i_cancel_bursts >= done_nxt[s])
    else
      $error(
          "bmb_kvbuf: cancel of slot %0d with %0d bursts, %0d already done",
          s,
          i_cancel_bursts,
          done_nxt[s]
      );

    a_cancel_before_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cancel_hit[s] |-> state_r[s] == SLOT_ALLOCATED || state_r[s] == SLOT_FILLING)
    else $error("bmb_kvbuf: cancel of slot %0d in state %s", s, state_r[s].name());

    a_cancel_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel_hit[s] |-> !cancelled_r[s])
    else $error("bmb_kvbuf: slot %0d cancelled twice", s);

    a_cancelled_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cancelled_r[s] |-> !slot_free[s])
    else $error("bmb_kvbuf: free slot %0d still marked cancelled", s);

    a_exp_read_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_exp_rd_valid && i_exp_rd_slot == SLOT_W'(s) |-> state_r[s] == SLOT_READY)
    else $error("bmb_kvbuf: exponent read of slot %0d in state %s", s, state_r[s].name());

    a_clear_beside_merge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alloc_hit[s] && merge_hit[s]))
    else $error("bmb_kvbuf: slot %0d cleared and merged in the same cycle", s);

    // A beat is merged while its slot still fills, and its entry holds the merge in the
    // next cycle, which is the earliest the slot can be READY after that beat
    a_merge_before_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_hit[s] |-> state_r[s] == SLOT_ALLOCATED || state_r[s] == SLOT_FILLING)
    else $error("bmb_kvbuf: beat merged into slot %0d in state %s", s, state_r[s].name());

    a_merge_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_hit[s] |=> exp_r[s][merged_entry_r] >= merged_exp_r)
    else $error("bmb_kvbuf: beat of slot %0d not merged in the cycle after it", s);

    // The entries of a slot released in the cycle of a load are cleared by a reallocation in
    // the next cycle, while the load's exponent is still on its way out
    c_realloc_after_load :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        load_hit[s] && state_r[s] == SLOT_READY && state_nxt[s] == SLOT_FREE ##1 alloc_hit[s]);

    // The earliest reallocation after a load that the registered release of bmb_mac allows
    c_realloc_after_release :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        load_hit[s] ##1 (state_r[s] == SLOT_READY && state_nxt[s] == SLOT_FREE) ##1 alloc_hit[s]);
  end
`endif

endmodule
