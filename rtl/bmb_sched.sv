// Tile scheduler: plans descriptors into records, issues slot items in program order,
// splits their reads into bursts and keeps the pending-append table. Consumer commands
// leave through one small FIFO per consumer. A page read that waits on appends parks
// beside the segment path while later reads go on, and the write-after-read rule counts
// parked and queued segments as reads in flight, next to rdma's busy flags.
module bmb_sched
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // cmdq
    input  logic                        i_desc_valid,
    output logic                        o_desc_ready,
    input  desc_cmd_t                   i_desc,
    output logic                        o_status_valid,
    output qid_t                        o_status_qid,
    output status_e                     o_status,
    input  logic      [QUEUE_DEPTH-1:0] i_queue_valid,
    input  qid_t                        i_queue_head,
    input  logic                        i_retire_valid,
    input  qid_t                        i_retire_qid,
    input  logic      [QUEUE_DEPTH-1:0] i_abort,
    input  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] i_older,

    // topk selections
    input  logic       i_sel_valid,
    output logic       o_sel_ready,
    input  selection_t i_sel,

    // kvbuf allocation
    output logic                      o_alloc_valid,
    input  logic                      i_alloc_ready,
    output logic  [ SLOT_USERS_W-1:0] o_alloc_users,
    output logic  [SLOT_BURSTS_W-1:0] o_alloc_bursts,
    input  slot_t                     i_alloc_slot,
    output logic                      o_cancel_valid,
    output slot_t                     o_cancel_slot,
    output logic  [SLOT_BURSTS_W-1:0] o_cancel_bursts,

    // bwalk
    output logic       o_job_valid,
    input  logic       i_job_ready,
    output walk_job_t  o_job,
    input  logic       i_xlat_valid,
    output logic       o_xlat_ready,
    input  walk_xlat_t i_xlat,

    // rdma
    output logic                      o_rd_req_valid,
    input  logic                      i_rd_req_ready,
    output rd_req_t                   o_rd_req,
    input  logic    [QUEUE_DEPTH-1:0] i_rd_busy,

    // Consumer commands
    output logic       o_qload_cmd_valid,
    input  logic       i_qload_cmd_ready,
    output qload_cmd_t o_qload_cmd,
    output logic       o_mac_cmd_valid,
    input  logic       i_mac_cmd_ready,
    output mac_cmd_t   o_mac_cmd,
    output logic       o_smax_cmd_valid,
    input  logic       i_smax_cmd_ready,
    output smax_cmd_t  o_smax_cmd,
    output logic       o_smax_vslot_valid,
    input  logic       i_smax_vslot_ready,
    output slot_t      o_smax_vslot,
    output logic       o_norm_cmd_valid,
    input  logic       i_norm_cmd_ready,
    output norm_cmd_t  o_norm_cmd,
    output logic       o_kvapp_cmd_valid,
    input  logic       i_kvapp_cmd_ready,
    output kvapp_cmd_t o_kvapp_cmd,

    // wdma write responses and kvapp withdraws
    input logic                    i_wr_resp_valid,
    input wr_resp_t                i_wr_resp,
    input logic                    i_withdraw_valid,
    input logic [    WR_TAG_W-1:0] i_withdraw_tag,
    input logic [  WITHDRAW_W-1:0] i_withdraw_count,

    output logic [QUEUE_DEPTH-1:0] o_war_clear,
    output logic [QUEUE_DEPTH-1:0] o_rd_pending
);

  localparam int REC_DEPTH = 2;
  localparam int CMD_DEPTH = 4;

  // The array and softmax queues must hold every page the slot pool can have in flight
  // (eight one-slot pages at D = 64), or they rather than the pool limit the read-ahead.
  localparam int MAC_CMD_DEPTH = 2 * NUM_SLOTS;
  localparam int SMAX_CMD_DEPTH = NUM_SLOTS;

  // smax pops a V slot before it sends that page's P rows, so every entry still holds its
  // V slot, and every entry behind the oldest also a K slot smax has not started on. Five
  // entries would take nine slots, so four never hold back a V step the pool would allow.
  localparam int VSLOT_DEPTH = NUM_SLOTS / 2;

  // Planner to sequencer
  logic rec_push_valid;
  logic rec_push_ready;
  rec_t rec_push;
  logic rec_valid;
  logic rec_ready;
  rec_t rec;

  // Translation lookup and table updates
  logic [PEND_PAGE_W-1:0] lookup_page;
  logic lookup_load;
  logic lookup_used;
  qid_t own_qid;
  logic pend_fresh;
  logic [PEND_ENTRIES-1:0] pend_live;
  logic [PEND_ENTRIES-1:0] pend_block;
  logic pend_hit;
  logic [PEND_INDEX_W-1:0] pend_hit_index;
  logic pend_free_any;
  logic [PEND_INDEX_W-1:0] pend_free_index;
  logic [PEND_COUNT_W-1:0] pend_hit_count;
  logic [PEND_INDEX_W-1:0] pend_tag_index;
  logic [PEND_COUNT_W-1:0] pend_tag_count;
  logic pend_add_valid;
  logic [PEND_INDEX_W-1:0] pend_add_index;
  logic [PEND_PAGE_W-1:0] pend_add_page;
  logic [PEND_ADD_W-1:0] pend_add_count;
  logic pend_add_int4;
  logic pend_add_summary;

  // Segments and abort flags
  logic seg_push_valid;
  logic seg_push_park;
  logic [PEND_ENTRIES-1:0] seg_push_mask;
  logic seg_push_ready;
  logic park_push_ready;
  segment_t seg_push;
  logic [QUEUE_DEPTH-1:0] aborted;
  logic [QUEUE_DEPTH-1:0] seg_busy;
  logic [QUEUE_DEPTH-1:0] war_clear_nxt;
  logic [QUEUE_DEPTH-1:0] war_clear_r;

  // Command FIFO inputs
  logic qload_push_valid;
  logic qload_push_ready;
  qload_cmd_t qload_push;
  logic mac_push_valid;
  logic mac_push_ready;
  mac_cmd_t mac_push;
  logic smax_push_valid;
  logic smax_push_ready;
  smax_cmd_t smax_push;
  logic vslot_push_valid;
  logic vslot_push_ready;
  slot_t vslot_push;
  logic norm_push_valid;
  logic norm_push_ready;
  norm_cmd_t norm_push;
  logic kvapp_push_valid;
  logic kvapp_push_ready;
  kvapp_cmd_t kvapp_push;
  smax_entry_t smax_entry;
  norm_entry_t norm_entry;
  kvapp_entry_t kvapp_entry;

  bmb_sched_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc_valid (i_desc_valid),
      .o_desc_ready (o_desc_ready),
      .i_desc       (i_desc),
      .i_older      (i_older),
      .i_sel_valid  (i_sel_valid),
      .o_sel_ready  (o_sel_ready),
      .i_sel        (i_sel),
      .o_job_valid  (o_job_valid),
      .i_job_ready  (i_job_ready),
      .o_job        (o_job),
      .o_rec_valid  (rec_push_valid),
      .i_rec_ready  (rec_push_ready),
      .o_rec        (rec_push)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(rec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rec_push_valid),
      .o_push_ready(rec_push_ready),
      .i_push_data (rec_push),
      .o_pop_valid (rec_valid),
      .i_pop_ready (rec_ready),
      .o_pop_data  (rec)
  );

  bmb_sched_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec            (rec),
      .i_xlat_valid     (i_xlat_valid),
      .o_xlat_ready     (o_xlat_ready),
      .i_xlat           (i_xlat),
      .i_abort          (i_abort),
      .i_retire_valid   (i_retire_valid),
      .i_retire_qid     (i_retire_qid),
      .o_aborted        (aborted),
      .o_lookup_page    (lookup_page),
      .o_lookup_load    (lookup_load),
      .o_lookup_used    (lookup_used),
      .o_own_qid        (own_qid),
      .i_pend_fresh     (pend_fresh),
      .i_pend_live      (pend_live),
      .i_pend_block     (pend_block),
      .i_pend_hit       (pend_hit),
      .i_pend_hit_index (pend_hit_index),
      .i_pend_free_any  (pend_free_any),
      .i_pend_free_index(pend_free_index),
      .i_pend_hit_count (pend_hit_count),
      .o_pend_tag_index (pend_tag_index),
      .i_pend_tag_count (pend_tag_count),
      .o_pend_add_valid (pend_add_valid),
      .o_pend_add_index (pend_add_index),
      .o_pend_add_page  (pend_add_page),
      .o_pend_add_count (pend_add_count),
      .o_pend_add_int4  (pend_add_int4),
      .o_pend_add_summary(pend_add_summary),
      .o_alloc_valid    (o_alloc_valid),
      .i_alloc_ready    (i_alloc_ready),
      .o_alloc_users    (o_alloc_users),
      .o_alloc_bursts   (o_alloc_bursts),
      .i_alloc_slot     (i_alloc_slot),
      .o_seg_valid      (seg_push_valid),
      .o_seg_park       (seg_push_park),
      .o_seg_mask       (seg_push_mask),
      .i_seg_ready      (seg_push_ready),
      .i_park_ready     (park_push_ready),
      .o_seg            (seg_push),
      .o_qload_valid    (qload_push_valid),
      .i_qload_ready    (qload_push_ready),
      .o_qload          (qload_push),
      .o_mac_valid      (mac_push_valid),
      .i_mac_ready      (mac_push_ready),
      .o_mac            (mac_push),
      .o_smax_valid     (smax_push_valid),
      .i_smax_ready     (smax_push_ready),
      .o_smax           (smax_push),
      .o_vslot_valid    (vslot_push_valid),
      .i_vslot_ready    (vslot_push_ready),
      .o_vslot          (vslot_push),
      .o_norm_valid     (norm_push_valid),
      .i_norm_ready     (norm_push_ready),
      .o_norm           (norm_push),
      .o_kvapp_valid    (kvapp_push_valid),
      .i_kvapp_ready    (kvapp_push_ready),
      .o_kvapp          (kvapp_push),
      .o_status_valid   (o_status_valid),
      .o_status_qid     (o_status_qid),
      .o_status         (o_status)
  );

  bmb_sched_pend u_pend (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_page   (lookup_page),
      .i_lookup_load   (lookup_load),
      .i_own_qid       (own_qid),
      .o_fresh         (pend_fresh),
      .o_live          (pend_live),
      .o_block         (pend_block),
      .o_hit           (pend_hit),
      .o_hit_index     (pend_hit_index),
      .o_free_any      (pend_free_any),
      .o_free_index    (pend_free_index),
      .o_hit_count     (pend_hit_count),
      .i_tag_index     (pend_tag_index),
      .o_tag_count     (pend_tag_count),
      .i_add_valid     (pend_add_valid),
      .i_add_index     (pend_add_index),
      .i_add_page      (pend_add_page),
      .i_add_count     (pend_add_count),
      .i_add_int4      (pend_add_int4),
      .i_add_summary   (pend_add_summary),
      .i_wr_resp_valid (i_wr_resp_valid),
      .i_wr_resp       (i_wr_resp),
      .i_withdraw_valid(i_withdraw_valid),
      .i_withdraw_tag  (i_withdraw_tag),
      .i_withdraw_count(i_withdraw_count),
      .i_lookup_used   (lookup_used),
      .i_queue_head    (i_queue_head),
      .i_retire_valid  (i_retire_valid),
      .i_retire_qid    (i_retire_qid)
  );

  bmb_sched_burst u_burst (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_seg_valid    (seg_push_valid),
      .i_seg_park     (seg_push_park),
      .i_seg_mask     (seg_push_mask),
      .i_seg          (seg_push),
      .o_seg_ready    (seg_push_ready),
      .o_park_ready   (park_push_ready),
      .i_live         (pend_live),
      .i_aborted      (aborted),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .o_cancel_valid (o_cancel_valid),
      .o_cancel_slot  (o_cancel_slot),
      .o_cancel_bursts(o_cancel_bursts),
      .o_busy         (seg_busy)
  );

  // Consumer command FIFOs
  bmb_sched_fifo #(
      .WIDTH($bits(qload_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_qload_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(qload_push_valid),
      .o_push_ready(qload_push_ready),
      .i_push_data (qload_push),
      .o_pop_valid (o_qload_cmd_valid),
      .i_pop_ready (i_qload_cmd_ready),
      .o_pop_data  (o_qload_cmd)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(mac_cmd_t)),
      .DEPTH(MAC_CMD_DEPTH)
  ) u_mac_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(mac_push_valid),
      .o_push_ready(mac_push_ready),
      .i_push_data (mac_push),
      .o_pop_valid (o_mac_cmd_valid),
      .i_pop_ready (i_mac_cmd_ready),
      .o_pop_data  (o_mac_cmd)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(smax_entry_t)),
      .DEPTH(SMAX_CMD_DEPTH)
  ) u_smax_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(smax_push_valid),
      .o_push_ready(smax_push_ready),
      .i_push_data (smax_pack(smax_push)),
      .o_pop_valid (o_smax_cmd_valid),
      .i_pop_ready (i_smax_cmd_ready),
      .o_pop_data  (smax_entry)
  );

  assign o_smax_cmd = smax_unpack(smax_entry);

  bmb_sched_fifo #(
      .WIDTH($bits(slot_t)),
      .DEPTH(VSLOT_DEPTH)
  ) u_vslot_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(vslot_push_valid),
      .o_push_ready(vslot_push_ready),
      .i_push_data (vslot_push),
      .o_pop_valid (o_smax_vslot_valid),
      .i_pop_ready (i_smax_vslot_ready),
      .o_pop_data  (o_smax_vslot)
  );

  bmb_sched_fifo #(
      .WIDTH($bits(norm_entry_t)),
      .DEPTH(CMD_DEPTH)
  ) u_norm_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(norm_push_valid),
      .o_push_ready(norm_push_ready),
      .i_push_data (norm_pack(norm_push)),
      .o_pop_valid (o_norm_cmd_valid),
      .i_pop_ready (i_norm_cmd_ready),
      .o_pop_data  (norm_entry)
  );

  assign o_norm_cmd = norm_unpack(norm_entry);

  bmb_sched_fifo #(
      .WIDTH($bits(kvapp_entry_t)),
      .DEPTH(CMD_DEPTH)
  ) u_kvapp_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(kvapp_push_valid),
      .o_push_ready(kvapp_push_ready),
      .i_push_data (kvapp_pack(kvapp_push)),
      .o_pop_valid (o_kvapp_cmd_valid),
      .i_pop_ready (i_kvapp_cmd_ready),
      .o_pop_data  (kvapp_entry)
  );

  assign o_kvapp_cmd = kvapp_unpack(kvapp_entry);

  // Reads in flight run from the segment push to the last beat in rdma
  assign o_rd_pending = seg_busy;

  // Write-after-read clear, registered for kvapp
  // An entry's clear only rises while its appends can write, because every older entry
  // has pushed its segments by the time the append step fires. Seeing it a cycle late
  // only holds a write back for that cycle.
  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      war_clear_nxt[q] = !(|(i_older[q] & (seg_busy | i_rd_busy)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      war_clear_r <= '0;
    end else begin
      war_clear_r <= war_clear_nxt;
    end
  end

  assign o_war_clear = war_clear_r;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic older_in_queue(input qid_t entry, input qid_t than, input qid_t head);
    return 4'(entry - head) < 4'(than - head);
  endfunction

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_war_check
    for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
      a_older_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_older[q][e] && i_queue_valid[q] && i_queue_valid[e] |->
          older_in_queue(
          qid_t'(e), qid_t'(q), i_queue_head
      ))
      else $error("bmb_sched: entry %0d marked older than %0d out of queue order", e, q);
    end
  end

  a_smax_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      smax_push_valid |-> smax_unpack(smax_pack(smax_push)) == smax_push)
  else $error("bmb_sched: smax command has bits its FIFO entry drops");

  a_norm_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_push_valid |-> norm_unpack(norm_pack(norm_push)) == norm_push)
  else $error("bmb_sched: norm command has bits its FIFO entry drops");

  a_kvapp_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kvapp_push_valid |-> kvapp_unpack(kvapp_pack(kvapp_push)) == kvapp_push)
  else $error("bmb_sched: kvapp command has bits its FIFO entry drops");

  a_desc_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid |-> i_queue_valid[i_desc.qid])
  else $error("bmb_sched: descriptor for an entry the queue does not hold");

  // Entries with an append command pushed
  logic [QUEUE_DEPTH-1:0] appending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      appending_r <= '0;
    end else begin
      if (i_retire_valid) appending_r[i_retire_qid] <= 1'b0;
      if (kvapp_push_valid && kvapp_push_ready) appending_r[kvapp_push.qid] <= 1'b1;
    end
  end

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_war_clear_check
    a_war_clear_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        appending_r[q] && war_clear_r[q] |-> war_clear_nxt[q])
    else $error("bmb_sched: write-after-read clear of entry %0d fell after its appends", q);
  end

  a_retire_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> !i_rd_busy[i_retire_qid] && !seg_busy[i_retire_qid])
  else $error("bmb_sched: entry %0d retired with reads outstanding", i_retire_qid);

  a_qload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qload_cmd_valid && !i_qload_cmd_ready |=> o_qload_cmd_valid && $stable(
      o_qload_cmd
  ))
  else $error("bmb_sched: qload command changed while waiting");

  a_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_cmd_valid && !i_mac_cmd_ready |=> o_mac_cmd_valid && $stable(
      o_mac_cmd
  ))
  else $error("bmb_sched: mac command changed while waiting");

  a_smax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smax_cmd_valid && !i_smax_cmd_ready |=> o_smax_cmd_valid && $stable(
      o_smax_cmd
  ))
  else $error("bmb_sched: smax command changed while waiting");

  a_vslot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vslot_push_valid |-> vslot_push_ready)
  else $error("bmb_sched: V slot pushed into a full FIFO");

  a_vslot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smax_vslot_valid && !i_smax_vslot_ready |=> o_smax_vslot_valid && $stable(
      o_smax_vslot
  ))
  else $error("bmb_sched: V slot to smax changed while waiting");

  a_norm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_norm_cmd_valid && !i_norm_cmd_ready |=> o_norm_cmd_valid && $stable(
      o_norm_cmd
  ))
  else $error("bmb_sched: norm command changed while waiting");

  a_kvapp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kvapp_cmd_valid && !i_kvapp_cmd_ready |=> o_kvapp_cmd_valid && $stable(
      o_kvapp_cmd
  ))
  else $error("bmb_sched: kvapp command changed while waiting");
`endif

endmodule
