// Descriptor queue: fetches ring entries, hands them to bmb_sched and writes completion records.
// We fetch up to 16 descriptors ahead into kvbuf's descriptor and scale macro, where rdma
// writes each beat as it lands. Entries are allocated, land, are handed over and retire
// strictly in ring order, so four pointers (head, hand, land, alloc) and a few ring-index
// counters describe the whole queue. A descriptor retires once all its traffic has drained
// and bmb_cmdq_abort has settled its status, and its record goes out through bmb_wdma.
module bmb_cmdq
  import bmb_pkg::*;
#(
    localparam int SEQ_ID_W = 16,
    localparam int SET_COUNT_W = 5,
    localparam int ERR_CODE_W = 4
) (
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
    // Base address bits below the record size are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  addr_t               i_cpl_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [COUNT_W-1:0] i_cpl_mask,
    input  logic  [COUNT_W-1:0] i_cpl_head,
    output logic  [COUNT_W-1:0] o_cpl_tail,
    output logic                o_cpl_event,
    output logic                o_seq_abort_event,
    output logic                o_fetch_error,
    output logic                o_idle,

    // Host abort and error record through bmb_csr
    input  logic                   i_abort_probe,
    input  logic                   i_abort_valid,
    input  logic                   i_abort_clear,
    input  logic [   SEQ_ID_W-1:0] i_abort_seq,
    output logic                   o_abort_present,
    output logic                   o_abort_full,
    output logic [SET_COUNT_W-1:0] o_abort_count,
    input  logic                   i_err_clear,
    output logic                   o_err_valid,
    output logic [ ERR_CODE_W-1:0] o_err_code,
    output logic [   SEQ_ID_W-1:0] o_err_seq,
    output logic [    COUNT_W-1:0] o_err_index,

    // bmb_rdma
    output logic                     o_rd_req_valid,
    input  logic                     i_rd_req_ready,
    output rd_req_t                  o_rd_req,
    input  logic                     i_desc_beat_valid,
    input  qid_t                     i_desc_beat_qid,
    input  logic                     i_desc_beat_word,
    // Only the seq_id of the first beat is kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [AXI_DATA_W-1:0] i_desc_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_desc_done_valid,
    input  qid_t                     i_desc_done_qid,
    input  logic                     i_desc_done_error,
    input  logic                     i_rd_error_valid,
    input  qid_t                     i_rd_error_qid,

    // bmb_kvbuf descriptor port
    output logic                        o_desc_rd_valid,
    output word_addr_t                  o_desc_rd_word,
    input  logic                        i_desc_rd_grant,
    input  logic       [AXI_DATA_W-1:0] i_desc_rd_data,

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
    input logic [QUEUE_DEPTH-1:0] i_rd_pending,
    input logic [QUEUE_DEPTH-1:0] i_walk_busy,
    input logic [QUEUE_DEPTH-1:0] i_wr_busy,

    // bmb_wdma
    output logic     o_wr_req_valid,
    input  logic     i_wr_req_ready,
    output wr_req_t  o_wr_req,
    output logic     o_wr_beat_valid,
    input  logic     i_wr_beat_ready,
    output wr_beat_t o_wr_beat,
    input  logic     i_wr_resp_valid,
    input  wr_resp_t i_wr_resp,

    // bmb_bwalk, bmb_sched, bmb_kvapp and bmb_norm
    output logic                                    o_retire_valid,
    output qid_t                                    o_retire_qid,
    output logic [QUEUE_DEPTH-1:0]                  o_queue_valid,
    output qid_t                                    o_queue_head,
    output logic [QUEUE_DEPTH-1:0]                  o_abort,
    output logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_older
);

  localparam int COUNT_PTR_W = QID_W + 1;
  localparam int RING_SHIFT = $clog2(DESC_BYTES);
  localparam int CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int RING_INDEX_W = 32;
  localparam logic [BURST_LEN_W-1:0] DESC_LEN = BURST_LEN_W'(DESC_BYTES / BEAT_BYTES - 1);

  // bmb_cmdq_abort keeps the seq_id, and sched gets zero in its place
  localparam int WORD1_USED_W = DESC_W - AXI_DATA_W;

  typedef enum logic [1:0] {
    HAND_WORD0,
    HAND_WORD1,
    HAND_LOAD,
    HAND_VALID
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
  logic                           land_ready;
  logic                           land_advance;
  logic                           queue_full;

  // Ring and completion bases
  logic        [AXI_ADDR_W-1:RING_SHIFT] ring_base_r;
  logic        [ AXI_ADDR_W-1:CPL_SHIFT] cpl_base_r;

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
  logic        [     COUNT_W-1:0] head_ring_r;
  logic                           fetch_stopped_r;

  // Per-entry state
  logic        [ QUEUE_DEPTH-1:0] fetch_busy_r;
  logic        [ QUEUE_DEPTH-1:0] fetched_r;
  logic        [ QUEUE_DEPTH-1:0] queue_valid_r;
  logic        [ QUEUE_DEPTH-1:0] norm_done_r;
  logic        [ QUEUE_DEPTH-1:0] kvapp_done_r;

  // Fetch
  logic                           ring_pending;
  logic                           fetch_load;
  logic                           fetch_done_ok;
  logic                           fetch_error;
  qid_t                           error_offset;
  logic                           rd_req_valid_r;
  rd_req_t                        rd_req_r;
  logic                           ring_error_r;
  logic                           cpl_error;

  // Handoff
  hand_state_e                    hand_state_r;
  hand_state_e                    hand_state_nxt;
  logic                           hand_ready;
  logic                           hand_accept;
  logic                           word0_load_r;
  logic        [  AXI_DATA_W-1:SEQ_ID_W] word0_r;
  logic        [WORD1_USED_W-1:0] word1_r;

  // Completion records
  logic                           issue_ready;
  logic                           cpl_room;
  logic                           record_load;
  logic                           record_done;
  logic                           wr_req_valid_r;
  wr_req_t                        wr_req_r;
  logic                           wr_beat_valid_r;
  logic        [    SEQ_ID_W-1:0] record_seq_r;
  status_e                        record_status_r;
  logic        [     COUNT_W-1:0] record_index_r;
  logic                           issue_hold;
  status_e                        issue_status;
  logic        [    SEQ_ID_W-1:0] issue_seq;
  logic                           retire_abort;
  logic                           cpl_event_r;
  logic                           seq_abort_event_r;
  logic                           retire_valid_r;
  qid_t                           retire_qid_r;
  logic                           idle_r;
  logic                           idle_nxt;

  // Bases are taken a cycle late. csr changes them only while the engine is disabled, and
  // the enable that starts a fetch comes in a later APB access.
  always_ff @(posedge i_clk) begin
    ring_base_r <= i_ring_base[AXI_ADDR_W-1:RING_SHIFT];
    cpl_base_r  <= i_cpl_base[AXI_ADDR_W-1:CPL_SHIFT];
  end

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
  // A discarded entry may still have its fetch in flight, so an entry is allocated only
  // once its last fetch has returned and no late beat can land in it.
  assign ring_pending = i_enable && !fetch_stopped_r && fetch_ring_r != i_ring_tail;
  assign error_offset = i_desc_done_qid - land_ptr;
  assign fetch_error = i_desc_done_valid && i_desc_done_error &&
      COUNT_PTR_W'(error_offset) < entries_unlanded;
  assign fetch_done_ok = i_desc_done_valid && !i_desc_done_error;
  assign fetch_load = ring_pending && !enable_rise && !queue_full && !fetch_error &&
      !fetch_busy_r[alloc_ptr] && (!rd_req_valid_r || i_rd_req_ready);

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
        ring_base_r + (AXI_ADDR_W - RING_SHIFT)'(fetch_ring_r),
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
  // After an error it stops on the failed entry. Nothing lands during an ABORT_CTRL
  // access, because the abort logic then compares ABORT_SEQ instead of the landing seq_id.
  assign land_ready = land_cnt_r != alloc_cnt_r && fetched_r[land_ptr];
  assign land_advance = land_ready && !i_abort_probe;

  // Handoff to bmb_sched
  // Both words are kept in flops, because smax reads of the shared macro replace its output.
  assign hand_ready   = hand_cnt_r != land_cnt_r;
  assign hand_accept  = hand_state_r == HAND_VALID && i_desc_ready;

  always_comb begin
    o_desc_rd_valid = 1'b0;
    hand_state_nxt  = hand_state_r;
    case (hand_state_r)
      HAND_WORD0: begin
        o_desc_rd_valid = hand_ready;
        if (i_desc_rd_grant) begin
          hand_state_nxt = HAND_WORD1;
        end
      end
      HAND_WORD1: begin
        o_desc_rd_valid = 1'b1;
        if (i_desc_rd_grant) begin
          hand_state_nxt = HAND_LOAD;
        end
      end
      HAND_LOAD: hand_state_nxt = HAND_VALID;
      HAND_VALID: begin
        if (i_desc_ready) begin
          hand_state_nxt = HAND_WORD0;
        end
      end
      default:   hand_state_nxt = HAND_WORD0;
    endcase
  end

  assign o_desc_rd_word = {1'b0, hand_ptr, hand_state_r != HAND_WORD0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hand_state_r <= HAND_WORD0;
      word0_load_r <= 1'b0;
    end else begin
      hand_state_r <= hand_state_nxt;
      word0_load_r <= hand_state_r == HAND_WORD0 && i_desc_rd_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word0_load_r) begin
      word0_r <= i_desc_rd_data[AXI_DATA_W-1:SEQ_ID_W];
    end
    if (hand_state_r == HAND_LOAD) begin
      word1_r <= i_desc_rd_data[WORD1_USED_W-1:0];
    end
  end

  assign o_desc_valid = hand_state_r == HAND_VALID;
  assign o_desc.qid = hand_ptr;
  assign o_desc.ring_index = RING_INDEX_W'(hand_ring_r);
  assign o_desc.desc = desc_unpack({word1_r, word0_r, SEQ_ID_W'(0)});

  // Retirement
  assign issue_ready = issue_cnt_r != hand_cnt_r && norm_done_r[issue_ptr] &&
      kvapp_done_r[issue_ptr] && !i_rd_busy[issue_ptr] && !i_rd_pending[issue_ptr] &&
      !i_walk_busy[issue_ptr] && !i_wr_busy[issue_ptr] && !issue_hold;
  assign cpl_room = ((cpl_issue_r + COUNT_W'(1)) & i_cpl_mask) != i_cpl_head;
  assign record_load = issue_ready && cpl_room && !wr_req_valid_r && !wr_beat_valid_r;

  // A record write that fails still retires its entry, because the host has no
  // way to replay it and holding the queue would stop every later descriptor.
  assign record_done = i_wr_resp_valid && i_wr_resp.src == SRC_CMDQ;
  assign cpl_error = record_done && i_wr_resp.error;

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
        cpl_base_r + (AXI_ADDR_W - CPL_SHIFT)'(cpl_issue_r), CPL_SHIFT'(0)
      };
      wr_req_r.len <= '0;
      wr_req_r.qid <= issue_ptr;
      wr_req_r.tag <= '0;
      record_seq_r <= issue_seq;
      record_status_r <= issue_status;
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
      head_ring_r <= '0;
      fetch_stopped_r <= 1'b0;
      ring_error_r <= 1'b0;
      cpl_event_r <= 1'b0;
      seq_abort_event_r <= 1'b0;
      retire_valid_r <= 1'b0;
      retire_qid_r <= '0;
      idle_r <= 1'b1;
    end else begin
      enable_q_r <= i_enable;
      alloc_cnt_r <= alloc_cnt_nxt;
      fetch_ring_r <= fetch_ring_nxt;
      ring_error_r <= fetch_error || cpl_error;
      cpl_event_r <= record_done;
      seq_abort_event_r <= record_done && retire_abort;
      retire_valid_r <= record_done;
      retire_qid_r <= head_ptr;
      idle_r <= idle_nxt;

      if (fetch_error || cpl_error) begin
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
        head_ring_r  <= '0;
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
          cpl_tail_r  <= (cpl_tail_r + COUNT_W'(1)) & i_cpl_mask;
          head_ring_r <= (head_ring_r + COUNT_W'(1)) & i_ring_mask;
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
    end else begin
      if (i_desc_done_valid) begin
        fetch_busy_r[i_desc_done_qid] <= 1'b0;
      end
      // An entry counts as queued from landing, because a fetch error can still
      // discard an entry whose own fetch has returned
      if (fetch_done_ok) begin
        fetched_r[i_desc_done_qid] <= 1'b1;
      end
      if (land_advance) begin
        queue_valid_r[land_ptr] <= 1'b1;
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

      // Allocation comes last, since the entry it takes has no other event pending
      if (fetch_load) begin
        fetch_busy_r[alloc_ptr] <= 1'b1;
        fetched_r[alloc_ptr] <= 1'b0;
        norm_done_r[alloc_ptr] <= 1'b0;
        kvapp_done_r[alloc_ptr] <= 1'b0;
      end
    end
  end

  // Abort decision
  bmb_cmdq_abort u_abort (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (fetch_load),
      .i_alloc_qid        (alloc_ptr),
      .i_seq_valid        (i_desc_beat_valid && !i_desc_beat_word),
      .i_seq_qid          (i_desc_beat_qid),
      .i_seq              (i_desc_beat_data[SEQ_ID_W-1:0]),
      .i_land_ready       (land_ready),
      .i_land_valid       (land_advance),
      .i_land_qid         (land_ptr),
      .i_record_valid     (record_load),
      .i_issue_qid        (issue_ptr),
      .o_issue_hold       (issue_hold),
      .o_issue_status     (issue_status),
      .o_issue_seq        (issue_seq),
      .i_retire_valid     (record_done),
      .i_head_qid         (head_ptr),
      .o_retire_abort     (retire_abort),
      .i_head_ring        (head_ring_r),
      .i_ring_mask        (i_ring_mask),
      .i_fetch_error      (fetch_error),
      .i_fetch_error_index(fetch_ring_nxt),
      .i_cpl_error        (cpl_error),
      .i_rd_error_valid   (i_rd_error_valid),
      .i_rd_error_qid     (i_rd_error_qid),
      .i_wr_resp_valid    (i_wr_resp_valid),
      .i_wr_resp          (i_wr_resp),
      .i_status_valid     (i_status_valid),
      .i_status_qid       (i_status_qid),
      .i_status           (i_status),
      .i_abort_probe      (i_abort_probe),
      .i_abort_valid      (i_abort_valid),
      .i_abort_clear      (i_abort_clear),
      .i_abort_seq        (i_abort_seq),
      .o_abort_present    (o_abort_present),
      .o_abort_full       (o_abort_full),
      .o_abort_count      (o_abort_count),
      .i_err_clear        (i_err_clear),
      .o_err_valid        (o_err_valid),
      .o_err_code         (o_err_code),
      .o_err_seq          (o_err_seq),
      .o_err_index        (o_err_index),
      .o_abort            (o_abort),
      .o_older            (o_older)
  );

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
  assign o_seq_abort_event = seq_abort_event_r;
  assign o_fetch_error = ring_error_r;
  assign o_idle = idle_r;
  assign o_retire_valid = retire_valid_r;
  assign o_retire_qid = retire_qid_r;
  assign o_queue_valid = queue_valid_r;
  assign o_queue_head = head_ptr;

  // Assertions
`ifndef SYNTHESIS
  a_bases_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable |-> ring_base_r == i_ring_base[AXI_ADDR_W-1:RING_SHIFT] &&
      cpl_base_r == i_cpl_base[AXI_ADDR_W-1:CPL_SHIFT])
  else $error("bmb_cmdq: ring or completion base changed while enabled");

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

  a_queued_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r[alloc_ptr] |-> queue_full)
  else $error("bmb_cmdq: entry %0d queued outside the allocated run", alloc_ptr);

  a_beat_for_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_beat_valid |-> fetch_busy_r[i_desc_beat_qid]);

  a_done_for_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_done_valid |-> fetch_busy_r[i_desc_done_qid]);

  a_status_for_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_valid |-> queue_valid_r[i_status_qid] && i_status != ST_OK);

  a_norm_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_norm_done_valid |-> queue_valid_r[i_norm_done_qid] && !norm_done_r[i_norm_done_qid]);

  a_kvapp_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kvapp_done_valid |-> queue_valid_r[i_kvapp_done_qid] && !kvapp_done_r[i_kvapp_done_qid]);

  a_record_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_done |-> issue_cnt_r != head_cnt_r && i_wr_resp.qid == head_ptr);

  a_desc_read_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_rd_valid |-> hand_ready)
  else $error("bmb_cmdq: descriptor read of entry %0d that has not landed", hand_ptr);

  a_ring_error_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_error || cpl_error |=> fetch_stopped_r || $past(
      enable_rise
  ))
  else $error("bmb_cmdq: ring error did not stop the fetch");

  a_desc_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_rd_valid && !i_desc_rd_grant |=> o_desc_rd_valid && $stable(o_desc_rd_word))
  else $error("bmb_cmdq: descriptor read dropped or changed before its grant");
`endif

endmodule
