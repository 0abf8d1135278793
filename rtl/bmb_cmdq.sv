// Descriptor queue: fetches ring entries, hands them to bmb_sched and writes completion records.
// We fetch up to 16 descriptors ahead into a single-port store, writing each beat as it lands.
// Entries are allocated, land, are handed over and retire strictly in ring order, so four
// pointers (head, hand, land, alloc) and a few ring-index counters describe the whole queue.
// A descriptor retires once all its traffic has drained, and its record goes out through
// bmb_wdma.
module bmb_cmdq
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // bmb_csr
    input  logic                i_enable,
    // Base address bits below the entry size are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  addr_t               i_ring_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [COUNT_W-1:0] i_ring_mask,
    input  logic  [COUNT_W-1:0] i_ring_tail,
    output logic  [COUNT_W-1:0] o_ring_head,
    /* verilator lint_off UNUSEDSIGNAL */
    input  addr_t               i_cpl_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [COUNT_W-1:0] i_cpl_mask,
    input  logic  [COUNT_W-1:0] i_cpl_head,
    output logic  [COUNT_W-1:0] o_cpl_tail,
    output logic                o_cpl_event,
    output logic                o_fetch_error,
    output logic                o_idle,

    // bmb_rdma
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output rd_req_t                  o_rd_req,
    input  logic                     i_desc_beat_valid,
    input  qid_t                     i_desc_beat_qid,
    input  logic                     i_desc_beat_word,
    input  logic    [AXI_DATA_W-1:0] i_desc_beat_data,
    input  logic                     i_desc_done_valid,
    input  qid_t                     i_desc_done_qid,
    input  logic                     i_desc_done_error,

    // bmb_sched
    output logic      o_desc_valid,
    input  logic      i_desc_ready,
    output desc_cmd_t o_desc,
    input  logic      i_status_valid,
    input  qid_t      i_status_qid,
    input  status_e   i_status,

    // Completion inputs
    input logic                   i_norm_done_valid,
    input qid_t                   i_norm_done_qid,
    input logic                   i_kvapp_done_valid,
    input qid_t                   i_kvapp_done_qid,
    input logic [QUEUE_DEPTH-1:0] i_rd_busy,
    input logic [QUEUE_DEPTH-1:0] i_wr_busy,

    // bmb_wdma
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output wr_req_t  o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_resp_t i_wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // bmb_bwalk and bmb_sched
    output logic                   o_retire_valid,
    output qid_t                   o_retire_qid,
    output logic [QUEUE_DEPTH-1:0] o_queue_valid,
    output qid_t                   o_queue_head
);

  localparam int COUNT_PTR_W = QID_W + 1;
  localparam int STORE_DEPTH = 64;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int STATUS_BITS = 3;
  localparam int RING_SHIFT = $clog2(DESC_BYTES);
  localparam int CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int SEQ_W = 16;
  localparam int RING_INDEX_W = 32;
  localparam logic [BURST_LEN_W-1:0] DESC_LEN = BURST_LEN_W'(DESC_BYTES / BEAT_BYTES - 1);

  typedef enum logic [1:0] {
    HAND_IDLE,
    HAND_WORD0,
    HAND_WORD1
  } hand_state_e;

  // Queue pointers, one wrap bit above the entry index
  logic        [ COUNT_PTR_W-1:0] head_cnt_r;
  logic        [ COUNT_PTR_W-1:0] issue_cnt_r;
  logic        [ COUNT_PTR_W-1:0] hand_cnt_r;
  logic        [ COUNT_PTR_W-1:0] land_cnt_r;
  logic        [ COUNT_PTR_W-1:0] alloc_cnt_r;
  logic        [ COUNT_PTR_W-1:0] alloc_cnt_nxt;
  qid_t                           head_ptr;
  qid_t                           issue_ptr;
  qid_t                           hand_ptr;
  qid_t                           land_ptr;
  qid_t                           alloc_ptr;
  logic        [ COUNT_PTR_W-1:0] entries_used;
  logic        [ COUNT_PTR_W-1:0] entries_unlanded;
  logic                           land_advance;
  logic                           queue_full;

  // Ring indices
  logic                           enable_q_r;
  logic                           enable_rise;
  logic        [     COUNT_W-1:0] fetch_ring_r;
  logic        [     COUNT_W-1:0] fetch_ring_nxt;
  logic        [     COUNT_W-1:0] land_ring_r;
  logic        [     COUNT_W-1:0] hand_ring_r;
  logic        [     COUNT_W-1:0] issue_ring_r;
  logic        [     COUNT_W-1:0] cpl_issue_r;
  logic        [     COUNT_W-1:0] cpl_tail_r;
  logic                           fetch_stopped_r;

  // Per-entry state
  logic        [ QUEUE_DEPTH-1:0] fetch_busy_r;
  logic        [ QUEUE_DEPTH-1:0] fetched_r;
  logic        [ QUEUE_DEPTH-1:0] queue_valid_r;
  logic        [ QUEUE_DEPTH-1:0] norm_done_r;
  logic        [ QUEUE_DEPTH-1:0] kvapp_done_r;
  logic        [ STATUS_BITS-1:0] status_r         [QUEUE_DEPTH];
  logic        [       SEQ_W-1:0] seq_r            [QUEUE_DEPTH];

  // Fetch
  logic                           ring_pending;
  logic                           fetch_load;
  logic                           fetch_done_ok;
  logic                           fetch_error;
  qid_t                           error_offset;
  logic                           rd_req_valid_r;
  rd_req_t                        rd_req_r;
  logic                           fetch_error_r;

  // Handoff
  hand_state_e                    hand_state_r;
  hand_state_e                    hand_state_nxt;
  logic                           hand_ready;
  logic                           hand_accept;
  logic        [  AXI_DATA_W-1:0] word0_r;

  // Descriptor store
  logic                           store_ce;
  logic                           store_we;
  logic                           store_read;
  logic        [STORE_ADDR_W-1:0] store_addr;
  logic        [  AXI_DATA_W-1:0] store_rdata;

  // Completion records
  logic                           issue_ready;
  logic                           cpl_room;
  logic                           record_load;
  logic                           record_done;
  logic                           wr_req_valid_r;
  wr_req_t                        wr_req_r;
  logic                           wr_beat_valid_r;
  logic        [       SEQ_W-1:0] record_seq_r;
  logic        [ STATUS_BITS-1:0] record_status_r;
  logic        [     COUNT_W-1:0] record_index_r;
  logic                           cpl_event_r;
  logic                           retire_valid_r;
  qid_t                           retire_qid_r;
  logic                           idle_r;
  logic                           idle_nxt;

  assign head_ptr = head_cnt_r[QID_W-1:0];
  assign issue_ptr = issue_cnt_r[QID_W-1:0];
  assign hand_ptr = hand_cnt_r[QID_W-1:0];
  assign land_ptr = land_cnt_r[QID_W-1:0];
  assign alloc_ptr = alloc_cnt_r[QID_W-1:0];
  assign entries_used = alloc_cnt_r - head_cnt_r;
  assign entries_unlanded = alloc_cnt_r - land_cnt_r;
  assign queue_full = entries_used == COUNT_PTR_W'(QUEUE_DEPTH);
  assign enable_rise = i_enable && !enable_q_r;

  // Fetch
  // An error discards its entry and every later one, so the entries that reach bmb_sched
  // stay a gap-free run of the ring. Errors on entries already discarded are ignored.
  assign ring_pending = i_enable && !fetch_stopped_r && fetch_ring_r != i_ring_tail;
  assign error_offset = i_desc_done_qid - land_ptr;
  assign fetch_error = i_desc_done_valid && i_desc_done_error &&
      COUNT_PTR_W'(error_offset) < entries_unlanded;
  assign fetch_done_ok = i_desc_done_valid && !i_desc_done_error;
  assign fetch_load = ring_pending && !enable_rise && !queue_full && !fetch_error &&
      (!rd_req_valid_r || i_rd_req_ready);

  always_comb begin
    alloc_cnt_nxt  = alloc_cnt_r;
    fetch_ring_nxt = fetch_ring_r;
    if (fetch_error) begin
      alloc_cnt_nxt  = land_cnt_r + COUNT_PTR_W'(error_offset);
      fetch_ring_nxt = (land_ring_r + COUNT_W'(error_offset)) & i_ring_mask;
    end else if (fetch_load) begin
      alloc_cnt_nxt  = alloc_cnt_r + COUNT_PTR_W'(1);
      fetch_ring_nxt = (fetch_ring_r + COUNT_W'(1)) & i_ring_mask;
    end
    if (enable_rise) begin
      fetch_ring_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_valid_r <= 1'b0;
    end else if (fetch_load) begin
      rd_req_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      rd_req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      rd_req_r.addr <= {
        i_ring_base[AXI_ADDR_W-1:RING_SHIFT] + (AXI_ADDR_W - RING_SHIFT)'(fetch_ring_r),
        RING_SHIFT'(0)
      };
      rd_req_r.len <= DESC_LEN;
      rd_req_r.dest <= DEST_DESC;
      rd_req_r.dest_index <= alloc_ptr;
      rd_req_r.dest_word <= '0;
      rd_req_r.qid <= alloc_ptr;
    end
  end

  // Landing
  // Fetches complete in any order. RING_HEAD follows the oldest entry still in flight,
  // not the fetch index, so the host never rewrites an entry whose read has not returned.
  // After an error it stops on the failed entry.
  assign land_advance = land_cnt_r != alloc_cnt_r && fetched_r[land_ptr];

  // Handoff to bmb_sched
  assign hand_ready   = hand_cnt_r != land_cnt_r;
  assign hand_accept  = hand_state_r == HAND_WORD1 && i_desc_ready;

  // Beats from rdma must always be taken, so they own the store port and reads wait.
  always_comb begin
    store_read = 1'b0;
    hand_state_nxt = hand_state_r;
    case (hand_state_r)
      HAND_IDLE: begin
        if (hand_ready && !i_desc_beat_valid) begin
          store_read = 1'b1;
          hand_state_nxt = HAND_WORD0;
        end
      end
      HAND_WORD0: begin
        if (!i_desc_beat_valid) begin
          store_read = 1'b1;
          hand_state_nxt = HAND_WORD1;
        end
      end
      HAND_WORD1: begin
        if (i_desc_ready) begin
          hand_state_nxt = HAND_IDLE;
        end
      end
      default: hand_state_nxt = HAND_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hand_state_r <= HAND_IDLE;
    end else begin
      hand_state_r <= hand_state_nxt;
    end
  end

  // Word 0 stays on the store output until the word 1 read replaces it
  always_ff @(posedge i_clk) begin
    if (hand_state_r == HAND_WORD0 && store_read) begin
      word0_r <= store_rdata;
    end
  end

  assign o_desc_valid = hand_state_r == HAND_WORD1;
  assign o_desc.qid = hand_ptr;
  assign o_desc.ring_index = RING_INDEX_W'(hand_ring_r);
  assign o_desc.desc = desc_unpack({store_rdata, word0_r});

  // Descriptor store
  assign store_we = i_desc_beat_valid;
  assign store_ce = store_we || store_read;
  assign store_addr = store_we ? {1'b0, i_desc_beat_qid, i_desc_beat_word} :
      {1'b0, hand_ptr, hand_state_r == HAND_WORD0};

  bmb_ram_sp #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_ce   (store_ce),
      .i_we   (store_we),
      .i_addr (store_addr),
      .i_wdata(i_desc_beat_data),
      .o_rdata(store_rdata)
  );

  // Retirement
  assign issue_ready = issue_cnt_r != hand_cnt_r && norm_done_r[issue_ptr] &&
      kvapp_done_r[issue_ptr] && !i_rd_busy[issue_ptr] && !i_wr_busy[issue_ptr];
  assign cpl_room = ((cpl_issue_r + COUNT_W'(1)) & i_cpl_mask) != i_cpl_head;
  assign record_load = issue_ready && cpl_room && !wr_req_valid_r && !wr_beat_valid_r;

  // A record write that fails still retires its entry, because the host has no
  // way to replay it and holding the queue would stop every later descriptor.
  assign record_done = i_wr_resp_valid && i_wr_resp.src == SRC_CMDQ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_valid_r  <= 1'b0;
      wr_beat_valid_r <= 1'b0;
    end else begin
      if (record_load) begin
        wr_req_valid_r <= 1'b1;
      end else if (i_wr_req_ready) begin
        wr_req_valid_r <= 1'b0;
      end

      if (record_load) begin
        wr_beat_valid_r <= 1'b1;
      end else if (i_wr_beat_ready) begin
        wr_beat_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_load) begin
      wr_req_r.addr <= {
        i_cpl_base[AXI_ADDR_W-1:CPL_SHIFT] + (AXI_ADDR_W - CPL_SHIFT)'(cpl_issue_r), CPL_SHIFT'(0)
      };
      wr_req_r.len <= '0;
      wr_req_r.qid <= issue_ptr;
      wr_req_r.tag <= '0;
      record_seq_r <= seq_r[issue_ptr];
      record_status_r <= status_r[issue_ptr];
      record_index_r <= issue_ring_r;
    end
  end

  assign o_wr_req_valid = wr_req_valid_r;
  assign o_wr_req = wr_req_r;
  assign o_wr_beat_valid = wr_beat_valid_r;
  assign o_wr_beat.data = AXI_DATA_W'({
    RING_INDEX_W'(record_index_r), 8'h00, 8'(record_status_r), record_seq_r
  });
  assign o_wr_beat.strb = '1;
  assign o_wr_beat.last = 1'b1;

  // Pointers and ring indices
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_q_r <= 1'b0;
      head_cnt_r <= '0;
      issue_cnt_r <= '0;
      hand_cnt_r <= '0;
      land_cnt_r <= '0;
      alloc_cnt_r <= '0;
      fetch_ring_r <= '0;
      land_ring_r <= '0;
      hand_ring_r <= '0;
      issue_ring_r <= '0;
      cpl_issue_r <= '0;
      cpl_tail_r <= '0;
      fetch_stopped_r <= 1'b0;
      fetch_error_r <= 1'b0;
      cpl_event_r <= 1'b0;
      retire_valid_r <= 1'b0;
      retire_qid_r <= '0;
      idle_r <= 1'b1;
    end else begin
      enable_q_r <= i_enable;
      alloc_cnt_r <= alloc_cnt_nxt;
      fetch_ring_r <= fetch_ring_nxt;
      fetch_error_r <= fetch_error;
      cpl_event_r <= record_done;
      retire_valid_r <= record_done;
      retire_qid_r <= head_ptr;
      idle_r <= idle_nxt;

      if (fetch_error) begin
        fetch_stopped_r <= 1'b1;
      end else if (enable_rise) begin
        fetch_stopped_r <= 1'b0;
      end

      if (land_advance) begin
        land_cnt_r <= land_cnt_r + COUNT_PTR_W'(1);
      end
      if (hand_accept) begin
        hand_cnt_r <= hand_cnt_r + COUNT_PTR_W'(1);
      end
      if (record_load) begin
        issue_cnt_r <= issue_cnt_r + COUNT_PTR_W'(1);
      end
      if (record_done) begin
        head_cnt_r <= head_cnt_r + COUNT_PTR_W'(1);
      end

      // The host enables only when idle, so no entry holds an old index here
      if (enable_rise) begin
        land_ring_r  <= '0;
        hand_ring_r  <= '0;
        issue_ring_r <= '0;
        cpl_issue_r  <= '0;
        cpl_tail_r   <= '0;
      end else begin
        if (land_advance) begin
          land_ring_r <= (land_ring_r + COUNT_W'(1)) & i_ring_mask;
        end
        if (hand_accept) begin
          hand_ring_r <= (hand_ring_r + COUNT_W'(1)) & i_ring_mask;
        end
        if (record_load) begin
          issue_ring_r <= (issue_ring_r + COUNT_W'(1)) & i_ring_mask;
          cpl_issue_r  <= (cpl_issue_r + COUNT_W'(1)) & i_cpl_mask;
        end
        if (record_done) begin
          cpl_tail_r <= (cpl_tail_r + COUNT_W'(1)) & i_cpl_mask;
        end
      end
    end
  end

  // Per-entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_busy_r <= '0;
      fetched_r <= '0;
      queue_valid_r <= '0;
      norm_done_r <= '0;
      kvapp_done_r <= '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        status_r[e] <= '0;
      end
    end else begin
      if (i_desc_done_valid) begin
        fetch_busy_r[i_desc_done_qid] <= 1'b0;
      end
      if (fetch_done_ok) begin
        fetched_r[i_desc_done_qid] <= 1'b1;
        queue_valid_r[i_desc_done_qid] <= 1'b1;
      end
      if (record_done) begin
        queue_valid_r[head_ptr] <= 1'b0;
      end

      if (i_norm_done_valid) begin
        norm_done_r[i_norm_done_qid] <= 1'b1;
      end
      if (i_kvapp_done_valid) begin
        kvapp_done_r[i_kvapp_done_qid] <= 1'b1;
      end

      // The first bad status reported for a descriptor is the one recorded
      if (i_status_valid && status_r[i_status_qid] == '0) begin
        status_r[i_status_qid] <= STATUS_BITS'(i_status);
      end

      // Allocation comes last, since the entry it takes has no other event pending
      if (fetch_load) begin
        fetch_busy_r[alloc_ptr] <= 1'b1;
        fetched_r[alloc_ptr] <= 1'b0;
        norm_done_r[alloc_ptr] <= 1'b0;
        kvapp_done_r[alloc_ptr] <= 1'b0;
        status_r[alloc_ptr] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand_accept) begin
      seq_r[hand_ptr] <= word0_r[SEQ_W-1:0];
    end
  end

  // Idle
  // A ring that is about to be fetched counts as busy, so a STATUS read right after
  // a RING_TAIL write never sees a stale IDLE.
  assign idle_nxt = entries_used == '0 && fetch_busy_r == '0 && !rd_req_valid_r && !ring_pending;

  // Outputs
  assign o_rd_req_valid = rd_req_valid_r;
  assign o_rd_req = rd_req_r;
  assign o_ring_head = land_ring_r;
  assign o_cpl_tail = cpl_tail_r;
  assign o_cpl_event = cpl_event_r;
  assign o_fetch_error = fetch_error_r;
  assign o_idle = idle_r;
  assign o_retire_valid = retire_valid_r;
  assign o_retire_qid = retire_qid_r;
  assign o_queue_valid = queue_valid_r;
  assign o_queue_head = head_ptr;

  // Assertions
`ifndef SYNTHESIS
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));

  a_wr_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_wr_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ));

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cnt_r - head_cnt_r <= hand_cnt_r - head_cnt_r &&
      hand_cnt_r - head_cnt_r <= land_cnt_r - head_cnt_r &&
      land_cnt_r - head_cnt_r <= entries_used &&
      entries_used <= COUNT_PTR_W'(QUEUE_DEPTH));

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_load |-> !fetch_busy_r[alloc_ptr] && !queue_valid_r[alloc_ptr]);

  a_beat_for_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_beat_valid |-> fetch_busy_r[i_desc_beat_qid]);

  a_done_for_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_done_valid |-> fetch_busy_r[i_desc_done_qid]);

  a_status_for_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_valid |-> queue_valid_r[i_status_qid] && i_status != ST_OK &&
      32'(i_status) < (1 << STATUS_BITS));

  a_norm_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_done_valid |-> queue_valid_r[i_norm_done_qid] && !norm_done_r[i_norm_done_qid]);

  a_kvapp_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kvapp_done_valid |-> queue_valid_r[i_kvapp_done_qid] && !kvapp_done_r[i_kvapp_done_qid]);

  a_record_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_done |-> issue_cnt_r != head_cnt_r && i_wr_resp.qid == head_ptr);

  a_store_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store_read && i_desc_beat_valid));
`endif

endmodule
