// Read issue: splits each segment into bursts for bmb_rdma, one request per cycle.
// Data bursts end at every 512-byte boundary, which bounds them to 16 beats and keeps
// them inside a 4 KB page. A page segment ends with the 2-beat scale burst of its slot.
// The next segment is loaded in the cycle the last burst is accepted.
module bmb_sched_burst
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_seg_valid,
    output logic     o_seg_ready,
    input  segment_t i_seg,

    output logic    o_rd_req_valid,
    input  logic    i_rd_req_ready,
    output rd_req_t o_rd_req
);

  logic active_r;
  logic scale_phase_r;
  logic [BEAT_ADDR_W-1:0] beat_addr_r;
  logic [SEG_BEATS_W-1:0] left_m1_r;
  word_addr_t word_r;
  slot_t slot_r;
  qid_t qid_r;
  logic scale_r;
  logic [SCALE_LINE_W-1:0] scale_line_r;

  logic [3:0] room_m1;
  logic [BURST_LEN_W-1:0] len_m1;
  logic data_last;
  logic accept;
  logic finish;
  logic load;

  // Burst length up to the next 512-byte boundary
  assign room_m1 = 4'd15 - beat_addr_r[3:0];
  assign len_m1 = (left_m1_r < SEG_BEATS_W'(room_m1)) ? BURST_LEN_W'(left_m1_r) : room_m1;
  assign data_last = left_m1_r == SEG_BEATS_W'(len_m1);

  always_comb begin
    o_rd_req = '0;
    o_rd_req.qid = qid_r;
    o_rd_req.dest_index = 4'(slot_r);
    if (scale_phase_r) begin
      o_rd_req.addr = {scale_line_r, 6'd0};
      o_rd_req.len = BURST_LEN_W'(1);
      o_rd_req.dest = DEST_SCALE;
      o_rd_req.dest_word = word_addr_t'({slot_r, 1'b0});
    end else begin
      o_rd_req.addr = {beat_addr_r, 5'd0};
      o_rd_req.len = len_m1;
      o_rd_req.dest = DEST_SLOT;
      o_rd_req.dest_word = word_r;
    end
  end

  assign o_rd_req_valid = active_r;
  assign accept = active_r && i_rd_req_ready;
  assign finish = accept && (scale_phase_r || (data_last && !scale_r));
  assign o_seg_ready = !active_r || finish;
  assign load = o_seg_ready && i_seg_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      scale_phase_r <= 1'b0;
    end else begin
      if (load) begin
        active_r <= 1'b1;
        scale_phase_r <= 1'b0;
      end else if (finish) begin
        active_r <= 1'b0;
        scale_phase_r <= 1'b0;
      end else if (accept && data_last) begin
        scale_phase_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      beat_addr_r <= i_seg.beat_addr;
      left_m1_r <= i_seg.beats_m1;
      word_r <= '0;
      slot_r <= i_seg.slot;
      qid_r <= i_seg.qid;
      scale_r <= i_seg.scale;
      scale_line_r <= i_seg.scale_line;
    end else if (accept && !scale_phase_r && !data_last) begin
      beat_addr_r <= beat_addr_r + BEAT_ADDR_W'(len_m1) + BEAT_ADDR_W'(1);
      left_m1_r <= left_m1_r - SEG_BEATS_W'(len_m1) - SEG_BEATS_W'(1);
      word_r <= word_r + word_addr_t'(len_m1) + word_addr_t'(1);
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
`endif

endmodule
