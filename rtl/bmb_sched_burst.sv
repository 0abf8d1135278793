// Read issue: splits the sequencer's segments into bursts for bmb_rdma, one request per cycle.
// Data bursts end at every 512-byte boundary, which keeps them to 16 beats inside a 4 KB page,
// and a page segment ends with its INT4 sub-scale burst, if it has one, and its 2-beat scale
// burst, or the 1-beat K-scale burst of a summary page. Page segments that still wait on
// appends are parked, and the park head goes first once the table entries in its mask have
// drained. Before each burst we check the abort flag of the entry, and on abort the rest of
// the segment is dropped and the slot cancelled with the bursts issued.
module bmb_sched_burst
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Segments from the sequencer, parked or straight to issue
    input  logic                    i_seg_valid,
    input  logic                    i_seg_park,
    input  logic [PEND_ENTRIES-1:0] i_seg_mask,
    input  segment_t                i_seg,
    output logic                    o_seg_ready,
    output logic                    o_park_ready,

    // Live table entries and abort flags per queue entry
    input logic [PEND_ENTRIES-1:0] i_live,
    input logic [ QUEUE_DEPTH-1:0] i_aborted,

    output logic    o_rd_req_valid,
    input  logic    i_rd_req_ready,
    output rd_req_t o_rd_req,

    output logic                     o_cancel_valid,
    output slot_t                    o_cancel_slot,
    output logic [SLOT_BURSTS_W-1:0] o_cancel_bursts,

    // Segments pushed and not yet fully issued or cancelled
    output logic [QUEUE_DEPTH-1:0] o_busy
);

  localparam int SEG_DEPTH = 2;
  localparam int PARK_INDEX_W = $clog2(PARK_DEPTH);
  localparam int PARK_COUNT_W = $clog2(PARK_DEPTH + 1);
  localparam int BUSY_W = $clog2(PARK_DEPTH + SEG_DEPTH + 2);
  localparam int PAGE_BEATS = 64;

  typedef enum logic [1:0] {
    PH_DATA,
    PH_SUB,
    PH_SCALE
  } phase_e;

  logic [QUEUE_DEPTH-1:0] aborted_r;

  // Segment FIFO
  logic fifo_push;
  logic fifo_valid;
  logic fifo_pop;
  segment_t fifo_seg;

  // Park queue, oldest at index 0, closing up behind the entry that leaves
  park_t park_r[PARK_DEPTH];
  logic [PARK_COUNT_W-1:0] park_count_r;
  logic [PARK_COUNT_W-1:0] park_kept;
  logic [PARK_DEPTH-1:0] park_valid;
  logic [PARK_DEPTH-1:0] park_aborted;
  logic park_push;
  logic park_pop;
  logic [PARK_INDEX_W-1:0] leave_index;
  park_t park_leave;
  logic park_go;
  segment_t park_seg;

  // Burst stage
  logic active_r;
  logic held_r;
  phase_e phase_r;
  logic [BEAT_ADDR_W-1:0] beat_addr_r;
  logic [SEG_BEATS_W-1:0] left_m1_r;
  word_addr_t word_r;
  slot_t slot_r;
  qid_t qid_r;
  logic scale_r;
  logic scale_one_r;
  logic sub_r;
  logic sub_v_r;
  logic sub_two_r;
  logic [SCALE_LINE_W-1:0] scale_line_r;
  logic [SLOT_BURSTS_W-1:0] issued_r;

  logic [3:0] room_m1;
  logic [BURST_LEN_W-1:0] len_m1;
  logic data_last;
  logic abort;
  logic accept;
  logic finish;
  logic next_valid;
  segment_t next_seg;
  logic load;

  logic [BUSY_W-1:0] busy_r[QUEUE_DEPTH];

  // We register the flags because they reach us late from cmdq, and the request and cancel
  // ports must leave for rdma and kvbuf early in the same period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r <= '0;
    end else begin
      aborted_r <= i_aborted;
    end
  end

  assign fifo_push = i_seg_valid && !i_seg_park;
  assign park_push = i_seg_valid && i_seg_park;

  bmb_sched_fifo #(
      .WIDTH($bits(segment_t)),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fifo_push),
      .o_push_ready(o_seg_ready),
      .i_push_data (i_seg),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_seg)
  );

  // Leaving entry: the oldest aborted one, else the head once its entries have drained
  assign o_park_ready = park_count_r != PARK_COUNT_W'(PARK_DEPTH);

  always_comb begin
    for (int k = 0; k < PARK_DEPTH; k++) begin
      park_valid[k] = PARK_COUNT_W'(k) < park_count_r;
      park_aborted[k] = park_valid[k] && aborted_r[park_r[k].qid];
    end
  end

  always_comb begin
    leave_index = '0;
    for (int k = PARK_DEPTH - 1; k >= 0; k--) begin
      if (park_aborted[k]) leave_index = PARK_INDEX_W'(k);
    end
  end

  assign park_leave = park_r[leave_index];
  assign park_go = (park_aborted != '0) || (park_valid[0] && !(|(park_r[0].mask & i_live)));

  always_comb begin
    park_seg = '0;
    park_seg.beat_addr = {park_leave.page_addr, 5'd0};
    park_seg.beats_m1 = park_leave.half ? SEG_BEATS_W'(PAGE_BEATS / 2 - 1) :
        SEG_BEATS_W'(PAGE_BEATS - 1);
    park_seg.slot = park_leave.slot;
    park_seg.qid = park_leave.qid;
    park_seg.scale = park_leave.scale;
    park_seg.scale_one = park_leave.scale_one;
    park_seg.sub = park_leave.sub;
    park_seg.sub_v = park_leave.sub_v;
    park_seg.sub_two = park_leave.sub_two;
    park_seg.scale_line = park_leave.scale_line;
  end

  // The park queue goes first
  assign next_valid = park_go || fifo_valid;
  assign next_seg = park_go ? park_seg : fifo_seg;
  assign load = next_valid && (!active_r || finish);
  assign park_pop = load && park_go;
  assign fifo_pop = load && !park_go;
  assign park_kept = park_count_r - PARK_COUNT_W'(park_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_count_r <= '0;
    end else begin
      park_count_r <= park_kept + PARK_COUNT_W'(park_push);
    end
  end

  function automatic int next_index(input int k);
    return (k < PARK_DEPTH - 1) ? k + 1 : k;
  endfunction

  // Entries drop out of a mask once they are seen empty, before a later chunk can reuse them
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PARK_DEPTH; k++) begin
      if (park_push && park_kept == PARK_COUNT_W'(k)) begin
        park_r[k].page_addr <= i_seg.beat_addr[BEAT_ADDR_W-1:5];
        park_r[k].half <= !i_seg.beats_m1[SEG_BEATS_W-1];
        park_r[k].slot <= i_seg.slot;
        park_r[k].qid <= i_seg.qid;
        park_r[k].scale <= i_seg.scale;
        park_r[k].scale_one <= i_seg.scale_one;
        park_r[k].sub <= i_seg.sub;
        park_r[k].sub_v <= i_seg.sub_v;
        park_r[k].sub_two <= i_seg.sub_two;
        park_r[k].scale_line <= i_seg.scale_line;
        park_r[k].mask <= i_seg_mask;
      end else if (park_pop && PARK_INDEX_W'(k) >= leave_index && k < PARK_DEPTH - 1) begin
        park_r[k] <= park_r[next_index(k)];
        park_r[k].mask <= park_r[next_index(k)].mask & i_live;
      end else begin
        park_r[k].mask <= park_r[k].mask & i_live;
      end
    end
  end

  // Burst length up to the next 512-byte boundary
  assign room_m1 = 4'd15 - beat_addr_r[3:0];
  assign len_m1 = (left_m1_r < SEG_BEATS_W'(room_m1)) ? BURST_LEN_W'(left_m1_r) : room_m1;
  assign data_last = left_m1_r == SEG_BEATS_W'(len_m1);

  always_comb begin
    o_rd_req = '0;
    o_rd_req.qid = qid_r;
    o_rd_req.dest_index = 4'(slot_r);
    case (phase_r)
      PH_SCALE: begin
        o_rd_req.addr = {scale_line_r, 6'd0};
        o_rd_req.len = BURST_LEN_W'(!scale_one_r);
        o_rd_req.dest = DEST_SCALE;
        o_rd_req.dest_word = word_addr_t'({slot_r, 1'b0});
      end
      PH_SUB: begin
        o_rd_req.addr = {sub_beat_addr(scale_line_r, sub_v_r), 5'd0};
        o_rd_req.len = BURST_LEN_W'(sub_two_r);
        o_rd_req.dest = DEST_SLOT;
        o_rd_req.dest_word = word_addr_t'(SUBSCALE_WORD);
      end
      default: begin
        o_rd_req.addr = {beat_addr_r, 5'd0};
        o_rd_req.len = len_m1;
        o_rd_req.dest = DEST_SLOT;
        o_rd_req.dest_word = word_r;
      end
    endcase
  end

  // A request already shown stays until it is taken, so the flag is checked only before it
  assign abort = active_r && !held_r && aborted_r[qid_r];
  assign o_rd_req_valid = active_r && !abort;
  assign accept = o_rd_req_valid && i_rd_req_ready;
  assign finish = abort || (accept && (phase_r == PH_SCALE || (phase_r == PH_SUB && !scale_r) ||
      (phase_r == PH_DATA && data_last && !sub_r && !scale_r)));

  assign o_cancel_valid = abort;
  assign o_cancel_slot = slot_r;
  assign o_cancel_bursts = issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      held_r <= 1'b0;
      phase_r <= PH_DATA;
      issued_r <= '0;
    end else begin
      held_r <= o_rd_req_valid && !i_rd_req_ready;
      if (load) begin
        active_r <= 1'b1;
        phase_r <= PH_DATA;
        issued_r <= '0;
      end else if (finish) begin
        active_r <= 1'b0;
        phase_r <= PH_DATA;
      end else if (accept) begin
        issued_r <= issued_r + SLOT_BURSTS_W'(1);
        if (phase_r == PH_SUB) phase_r <= PH_SCALE;
        else if (data_last) phase_r <= sub_r ? PH_SUB : PH_SCALE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      beat_addr_r <= next_seg.beat_addr;
      left_m1_r <= next_seg.beats_m1;
      word_r <= '0;
      slot_r <= next_seg.slot;
      qid_r <= next_seg.qid;
      scale_r <= next_seg.scale;
      scale_one_r <= next_seg.scale_one;
      sub_r <= next_seg.sub;
      sub_v_r <= next_seg.sub_v;
      sub_two_r <= next_seg.sub_two;
      scale_line_r <= next_seg.scale_line;
    end else if (accept && phase_r == PH_DATA && !data_last) begin
      beat_addr_r <= beat_addr_r + BEAT_ADDR_W'(len_m1) + BEAT_ADDR_W'(1);
      left_m1_r <= left_m1_r - SEG_BEATS_W'(len_m1) - SEG_BEATS_W'(1);
      word_r <= word_r + word_addr_t'(len_m1) + word_addr_t'(1);
    end
  end

  // Segments in flight per queue entry, for the write-after-read rule. rdma counts a burst
  // from the cycle after it takes it, which is when the finished segment leaves this count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_r[q] <= busy_r[q] + BUSY_W'(i_seg_valid && i_seg.qid == qid_t'(q)) -
            BUSY_W'(active_r && finish && qid_r == qid_t'(q));
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      o_busy[q] = busy_r[q] != '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ))
  else $error("bmb_sched_burst: request changed while waiting");

  a_req_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> 8'(o_rd_req.addr[11:5]) + 8'(o_rd_req.len) < 8'd128)
  else $error("bmb_sched_burst: burst crosses 4 KB at %h", o_rd_req.addr);

  a_word_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid |-> 7'(o_rd_req.dest_word) + 7'(o_rd_req.len) < 7'(SLOT_WORDS))
  else $error("bmb_sched_burst: burst runs past the slot");

  a_seg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> o_seg_ready)
  else $error("bmb_sched_burst: segment push without room");

  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_push |-> o_park_ready)
  else $error("bmb_sched_burst: park push without room");

  a_park_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_push |-> i_seg.beat_addr[4:0] == '0 &&
      (i_seg.beats_m1 == SEG_BEATS_W'(PAGE_BEATS / 2 - 1) ||
      i_seg.beats_m1 == SEG_BEATS_W'(PAGE_BEATS - 1) && !i_seg.beat_addr[5]))
  else $error("bmb_sched_burst: parked segment is not a page half");

  // Sub-scale bursts come from an even scale line and carry the K and V blocks whole
  a_sub_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && phase_r == PH_SUB |-> !scale_line_r[0] && !(sub_two_r && sub_v_r) &&
      o_rd_req.addr[6:5] == {1'b1, sub_v_r})
  else $error("bmb_sched_burst: sub-scale burst at %h", o_rd_req.addr);

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> (phase_r != PH_SUB || sub_r) && (phase_r != PH_SCALE || scale_r))
  else $error("bmb_sched_burst: phase %0d for a segment without it", phase_r);

  // A summary page reads only the K scales, and never sub-scales
  a_scale_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid && i_seg.scale_one |-> i_seg.scale && !i_seg.sub)
  else $error("bmb_sched_burst: one-beat scale burst on a segment of the wrong kind");

  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(park_count_r) <= PARK_DEPTH)
  else $error("bmb_sched_burst: park count %0d beyond depth", park_count_r);

  a_park_leaves_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_pop |-> aborted_r[park_leave.qid] || (park_leave.mask & i_live) == '0)
  else $error("bmb_sched_burst: parked segment left while blocked");

  a_cancel_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cancel_valid |-> issued_r < SLOT_BURSTS_W'(6))
  else $error("bmb_sched_burst: cancel after %0d bursts", issued_r);

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_entry
    a_busy_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r && finish && qid_r == qid_t'(q) |-> busy_r[q] != '0)
    else $error("bmb_sched_burst: busy count of entry %0d underflows", q);

    a_busy_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(busy_r[q]) <= PARK_DEPTH + SEG_DEPTH + 1)
    else $error("bmb_sched_burst: busy count of entry %0d overflows", q);

    // Once a flag has been up for a cycle, only a request already shown goes out for it
    a_abort_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        i_aborted[q]
    ) && active_r && !held_r && qid_r == qid_t'(q) |-> !o_rd_req_valid)
    else $error("bmb_sched_burst: new burst for entry %0d a cycle after its abort", q);
  end
`endif

endmodule
