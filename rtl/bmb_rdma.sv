// AXI read master shared by cmdq, bwalk and sched.
// Requests are arbitrated round-robin, one per cycle, and each takes a free ID
// from a pool of 24. The readys are registers, set a cycle ahead for the client
// that goes next. The ID table keeps the burst's destination and a running beat
// count, so R beats of any ID can arrive in any order and still land by address.
// On the last beat we pulse the destination's done event and free the ID.
module bmb_rdma
  import bmb_pkg::*;
#(
    localparam int WALK_LINE_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Clients
    input  logic    i_cmdq_req_valid,
    output logic    o_cmdq_req_ready,
    input  rd_req_t i_cmdq_req,
    input  logic    i_walk_req_valid,
    output logic    o_walk_req_ready,
    input  rd_req_t i_walk_req,
    input  logic    i_sched_req_valid,
    output logic    o_sched_req_ready,
    input  rd_req_t i_sched_req,

    // AXI read address
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic  [ AXI_ID_W-1:0] o_arid,
    output addr_t                 o_araddr,
    output logic  [AXI_LEN_W-1:0] o_arlen,
    output logic  [          2:0] o_arsize,
    output logic  [          1:0] o_arburst,

    // AXI read data
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    // kvbuf fill
    output logic                        o_slot_wr_valid,
    output slot_t                       o_slot_wr_slot,
    output word_addr_t                  o_slot_wr_word,
    output logic       [AXI_DATA_W-1:0] o_slot_wr_data,
    output logic                        o_scale_wr_valid,
    output word_addr_t                  o_scale_wr_word,
    output logic       [AXI_DATA_W-1:0] o_scale_wr_data,
    output logic                        o_burst_done_valid,
    output slot_t                       o_burst_done_slot,
    output logic                        o_burst_done_error,

    // cmdq descriptor beats
    output logic                  o_desc_beat_valid,
    output qid_t                  o_desc_beat_qid,
    output logic                  o_desc_beat_word,
    output logic [AXI_DATA_W-1:0] o_desc_beat_data,
    output logic                  o_desc_done_valid,
    output qid_t                  o_desc_done_qid,
    output logic                  o_desc_done_error,

    // bwalk block-table beats
    output logic                         o_walk_beat_valid,
    output logic       [WALK_LINE_W-1:0] o_walk_beat_line,
    output word_addr_t                   o_walk_beat_word,
    output logic       [ AXI_DATA_W-1:0] o_walk_beat_data,
    output logic                         o_walk_done_valid,
    output logic       [WALK_LINE_W-1:0] o_walk_done_line,
    output logic                         o_walk_done_error,

    // bmb_cmdq read errors and busy flags
    output logic                   o_rd_error_valid,
    output qid_t                   o_rd_error_qid,
    output logic [QUEUE_DEPTH-1:0] o_rd_busy
);

  localparam int CLIENTS = 3;
  localparam int CLIENT_CMDQ = 0;
  localparam int CLIENT_WALK = 1;
  localparam int CLIENT_SCHED = 2;
  localparam int AR_QUEUE_DEPTH = 2;
  localparam int AR_PTR_W = $clog2(AR_QUEUE_DEPTH);
  localparam int AR_COUNT_W = $clog2(AR_QUEUE_DEPTH + 1);
  localparam int OUTSTANDING_W = $clog2(NUM_RD_IDS + 1);
  localparam int DEST_INDEX_W = 4;
  localparam int BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int PAGE_OFFSET_W = 12;
  localparam int PAGE_BEATS = 1 << (PAGE_OFFSET_W - BEAT_OFFSET_W);

  typedef struct packed {
    logic [BURST_LEN_W-1:0]  len;
    rd_dest_e                dest;
    logic [DEST_INDEX_W-1:0] dest_index;
    word_addr_t              dest_word;
    qid_t                    qid;
  } id_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    addr_t                  addr;
    logic [BURST_LEN_W-1:0] len;
  } ar_entry_t;

  // Round-robin arbiter
  logic    [CLIENTS-1:0] request;
  logic    [CLIENTS-1:0] taken;
  logic    [CLIENTS-1:0] waiting;
  logic    [CLIENTS-1:0] masked_waiting;
  logic    [CLIENTS-1:0] grant_pool;
  logic    [CLIENTS-1:0] last_winner;
  logic    [CLIENTS-1:0] grant_nxt;
  logic    [CLIENTS-1:0] ready_r;
  logic    [CLIENTS-1:0] priority_mask_r;
  logic    [CLIENTS-1:0] priority_mask_nxt;
  rd_req_t               client_req        [CLIENTS];
  rd_req_t               selected_req;
  logic                  can_accept;
  logic                  can_accept_nxt;
  logic                  accept;

  assign request[CLIENT_CMDQ] = i_cmdq_req_valid;
  assign request[CLIENT_WALK] = i_walk_req_valid;
  assign request[CLIENT_SCHED] = i_sched_req_valid;
  assign client_req[CLIENT_CMDQ] = i_cmdq_req;
  assign client_req[CLIENT_WALK] = i_walk_req;
  assign client_req[CLIENT_SCHED] = i_sched_req;

  assign taken = request & ready_r;
  assign accept = taken != '0;

  always_comb begin
    selected_req = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (ready_r[c]) begin
        selected_req = client_req[c];
      end
    end
  end

  // Clients above the last winner go first next time
  assign priority_mask_nxt = accept ? ~((taken << 1) - CLIENTS'(1)) : priority_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '1;
    end else begin
      priority_mask_r <= priority_mask_nxt;
    end
  end

  // The next grant goes to a request that is up and not taken now. With none waiting it
  // goes to the last winner, so a client that asks in every cycle is taken in every cycle.
  // A client that is not up is made ready only then, which lets a new request be passed
  // over once before it is granted.
  assign waiting = request & ~taken;
  assign masked_waiting = waiting & priority_mask_nxt;
  assign grant_pool = (masked_waiting != '0) ? masked_waiting : waiting;
  assign last_winner = ~priority_mask_nxt & ~(~priority_mask_nxt >> 1);
  assign grant_nxt = (waiting != '0) ? grant_pool & (~grant_pool + CLIENTS'(1)) : last_winner;

  // ID pool
  logic [NUM_RD_IDS-1:0] free_r;
  logic [NUM_RD_IDS-1:0] free_nxt;
  logic [  AXI_ID_W-1:0] alloc_id;
  logic                  id_available;

  always_comb begin
    alloc_id = '0;
    for (int id = NUM_RD_IDS - 1; id >= 0; id--) begin
      if (free_r[id]) begin
        alloc_id = AXI_ID_W'(id);
      end
    end
  end

  assign id_available = free_r != '0;

  // AR queue
  ar_entry_t                  ar_queue_r  [AR_QUEUE_DEPTH];
  logic      [  AR_PTR_W-1:0] ar_wr_ptr_r;
  logic      [  AR_PTR_W-1:0] ar_rd_ptr_r;
  logic      [AR_COUNT_W-1:0] ar_count_r;
  logic                       ar_pop;

  // The ready registers see next cycle's free IDs and queue room exactly
  assign can_accept = id_available && ar_count_r != AR_COUNT_W'(AR_QUEUE_DEPTH);
  assign can_accept_nxt = free_nxt != '0 &&
      ar_count_r + AR_COUNT_W'(accept) - AR_COUNT_W'(ar_pop) != AR_COUNT_W'(AR_QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= can_accept_nxt ? grant_nxt : '0;
    end
  end

  assign o_cmdq_req_ready = ready_r[CLIENT_CMDQ];
  assign o_walk_req_ready = ready_r[CLIENT_WALK];
  assign o_sched_req_ready = ready_r[CLIENT_SCHED];

  assign ar_pop = o_arvalid && i_arready;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      ar_queue_r[ar_wr_ptr_r] <= '{id: alloc_id, addr: selected_req.addr, len: selected_req.len};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wr_ptr_r <= '0;
      ar_rd_ptr_r <= '0;
      ar_count_r  <= '0;
    end else begin
      if (accept) begin
        ar_wr_ptr_r <= ar_wr_ptr_r + AR_PTR_W'(1);
      end
      if (ar_pop) begin
        ar_rd_ptr_r <= ar_rd_ptr_r + AR_PTR_W'(1);
      end
      ar_count_r <= ar_count_r + AR_COUNT_W'(accept) - AR_COUNT_W'(ar_pop);
    end
  end

  assign o_arvalid = ar_count_r != '0;
  assign o_arid = ar_queue_r[ar_rd_ptr_r].id;
  assign o_araddr = ar_queue_r[ar_rd_ptr_r].addr;
  assign o_arlen = AXI_LEN_W'(ar_queue_r[ar_rd_ptr_r].len);
  assign o_arsize = AXI_SIZE_32B;
  assign o_arburst = AXI_BURST_INCR;

  // ID table
  id_entry_t                   id_entry_r [NUM_RD_IDS];
  logic      [BURST_LEN_W-1:0] id_count_r [NUM_RD_IDS];
  logic      [ NUM_RD_IDS-1:0] id_error_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      id_entry_r[alloc_id] <= '{
          len: selected_req.len,
          dest: selected_req.dest,
          dest_index: selected_req.dest_index,
          dest_word: selected_req.dest_word,
          qid: selected_req.qid
      };
    end
  end

  // Error flags at the R port
  // A burst's error is gathered as its beats are taken, so the read error event leaves
  // in the cycle after RLAST, together with the B response events of bmb_wdma.
  rd_dest_e port_dest;
  qid_t     port_qid;
  logic     port_error;

  assign port_dest  = id_entry_r[i_rid].dest;
  assign port_qid   = id_entry_r[i_rid].qid;
  assign port_error = i_rresp != AXI_RESP_OKAY || id_error_r[i_rid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_error_r <= '0;
    end else if (i_rvalid) begin
      id_error_r[i_rid] <= !i_rlast && port_error;
    end
  end

  // R input register. RREADY follows the reset pin, so it is high from the first
  // cycle out of reset.
  logic                  beat_valid_r;
  logic [  AXI_ID_W-1:0] beat_id_r;
  logic [AXI_DATA_W-1:0] beat_data_r;
  logic                  beat_error_r;
  logic                  beat_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_id_r    <= '0;
      beat_error_r <= 1'b0;
      beat_last_r  <= 1'b0;
    end else begin
      beat_valid_r <= i_rvalid;
      beat_id_r    <= i_rid;
      beat_error_r <= port_error;
      beat_last_r  <= i_rlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      beat_data_r <= i_rdata;
    end
  end

  assign o_rready = i_rst_n;

  // Beat lookup
  id_entry_t                    beat_entry;
  logic       [BURST_LEN_W-1:0] beat_count;
  word_addr_t                   beat_word;
  logic                         burst_error;
  logic                         burst_last;
  logic                         burst_done;

  assign beat_entry  = id_entry_r[beat_id_r];
  assign beat_count  = id_count_r[beat_id_r];
  assign beat_word   = beat_entry.dest_word + WORD_ADDR_W'(beat_count);
  assign burst_error = beat_error_r;
  assign burst_last  = beat_count == beat_entry.len;
  assign burst_done  = beat_valid_r && burst_last;

  // The count and error flag return to zero on the last beat, ready for the next owner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < NUM_RD_IDS; id++) begin
        id_count_r[id] <= '0;
      end
    end else if (beat_valid_r) begin
      id_count_r[beat_id_r] <= burst_last ? '0 : beat_count + BURST_LEN_W'(1);
    end
  end

  always_comb begin
    free_nxt = free_r;
    if (accept) begin
      free_nxt[alloc_id] = 1'b0;
    end
    if (burst_done) begin
      free_nxt[beat_id_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  // Steered outputs
  logic                          slot_wr_r;
  logic                          scale_wr_r;
  logic                          desc_beat_r;
  logic                          walk_beat_r;
  logic                          fill_done_r;
  logic                          desc_done_r;
  logic                          walk_done_r;
  logic                          rd_error_r;
  qid_t                          rd_error_qid_r;
  logic       [DEST_INDEX_W-1:0] out_index_r;
  word_addr_t                    out_word_r;
  logic                          out_error_r;
  logic       [  AXI_DATA_W-1:0] out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_wr_r   <= 1'b0;
      scale_wr_r  <= 1'b0;
      desc_beat_r <= 1'b0;
      walk_beat_r <= 1'b0;
      fill_done_r <= 1'b0;
      desc_done_r <= 1'b0;
      walk_done_r <= 1'b0;
      rd_error_r  <= 1'b0;
      out_index_r <= '0;
      out_word_r  <= '0;
      out_error_r <= 1'b0;
    end else begin
      slot_wr_r   <= beat_valid_r && beat_entry.dest == DEST_SLOT;
      scale_wr_r  <= beat_valid_r && beat_entry.dest == DEST_SCALE;
      desc_beat_r <= beat_valid_r && beat_entry.dest == DEST_DESC;
      walk_beat_r <= beat_valid_r && beat_entry.dest == DEST_WALK;
      fill_done_r <= burst_done && (beat_entry.dest == DEST_SLOT || beat_entry.dest == DEST_SCALE);
      desc_done_r <= burst_done && beat_entry.dest == DEST_DESC;
      walk_done_r <= burst_done && beat_entry.dest == DEST_WALK;

      // A failed descriptor fetch is a ring error and goes out with desc_done instead
      rd_error_r  <= i_rvalid && i_rlast && port_error && port_dest != DEST_DESC;
      if (beat_valid_r) begin
        out_index_r <= beat_entry.dest_index;
        out_word_r  <= beat_word;
        out_error_r <= burst_error;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      out_data_r <= beat_data_r;
    end
    if (i_rvalid && i_rlast) begin
      rd_error_qid_r <= port_qid;
    end
  end

  assign o_slot_wr_valid = slot_wr_r;
  assign o_slot_wr_slot = out_index_r[SLOT_W-1:0];
  assign o_slot_wr_word = out_word_r;
  assign o_slot_wr_data = out_data_r;
  assign o_scale_wr_valid = scale_wr_r;
  assign o_scale_wr_word = out_word_r;
  assign o_scale_wr_data = out_data_r;
  assign o_burst_done_valid = fill_done_r;
  assign o_burst_done_slot = out_index_r[SLOT_W-1:0];
  assign o_burst_done_error = out_error_r;

  assign o_desc_beat_valid = desc_beat_r;
  assign o_desc_beat_qid = out_index_r;
  assign o_desc_beat_word = out_word_r[0];
  assign o_desc_beat_data = out_data_r;
  assign o_desc_done_valid = desc_done_r;
  assign o_desc_done_qid = out_index_r;
  assign o_desc_done_error = out_error_r;

  assign o_walk_beat_valid = walk_beat_r;
  assign o_walk_beat_line = out_index_r[WALK_LINE_W-1:0];
  assign o_walk_beat_word = out_word_r;
  assign o_walk_beat_data = out_data_r;
  assign o_walk_done_valid = walk_done_r;
  assign o_walk_done_line = out_index_r[WALK_LINE_W-1:0];
  assign o_walk_done_error = out_error_r;

  assign o_rd_error_valid = rd_error_r;
  assign o_rd_error_qid = rd_error_qid_r;

  // Per-queue busy counts
  logic [OUTSTANDING_W-1:0] busy_count_r[QUEUE_DEPTH];
  logic [  QUEUE_DEPTH-1:0] busy_inc;
  logic [  QUEUE_DEPTH-1:0] busy_dec;

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      busy_inc[q] = accept && selected_req.qid == QID_W'(q);
      busy_dec[q] = burst_done && beat_entry.qid == QID_W'(q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_count_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        busy_count_r[q] <= busy_count_r[q] + OUTSTANDING_W'(busy_inc[q]) - OUTSTANDING_W'(busy_dec[q]);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      o_rd_busy[q] = busy_count_r[q] != '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [OUTSTANDING_W-1:0] issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      issued_r <= issued_r + OUTSTANDING_W'(ar_pop) - OUTSTANDING_W'(burst_done);
    end
  end

  function automatic logic req_in_page(logic [PAGE_OFFSET_W-1:0] offset,
                                       logic [BURST_LEN_W-1:0] len);
    return offset[BEAT_OFFSET_W-1:0] == '0 &&
        32'(offset[PAGE_OFFSET_W-1:BEAT_OFFSET_W]) + 32'(len) < PAGE_BEATS;
  endfunction

  function automatic logic req_in_bank(rd_dest_e dest, word_addr_t word,
                                       logic [BURST_LEN_W-1:0] len);
    return dest == DEST_DESC || 32'(word) + 32'(len) < SLOT_WORDS;
  endfunction

  a_cmdq_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmdq_req_valid && !o_cmdq_req_ready |=> i_cmdq_req_valid && $stable(
      i_cmdq_req
  ))
  else $error("bmb_rdma: cmdq request dropped or changed while stalled");

  a_walk_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_req_valid && !o_walk_req_ready |=> i_walk_req_valid && $stable(
      i_walk_req
  ))
  else $error("bmb_rdma: walk request dropped or changed while stalled");

  a_sched_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sched_req_valid && !o_sched_req_ready |=> i_sched_req_valid && $stable(
      i_sched_req
  ))
  else $error("bmb_rdma: sched request dropped or changed while stalled");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen}
  ))
  else $error("bmb_rdma: AR dropped or changed while stalled");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ready_r))
  else $error("bmb_rdma: more than one client granted");

  a_ready_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r != '0 && (request & ready_r) == '0 |-> $past(
      request
  ) == '0 || $past(
      taken
  ) == $past(
      request
  ))
  else $error("bmb_rdma: ready for a client that is not up while another one waited");

  a_ready_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r != '0 |-> can_accept)
  else $error("bmb_rdma: ready with no free ID or no AR queue room");

  a_no_accept_when_pool_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> id_available)
  else $error("bmb_rdma: request accepted with no free ID");

  a_arid_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> 32'(o_arid) < NUM_RD_IDS && !free_r[o_arid])
  else $error("bmb_rdma: AR carries ID %0d that is not allocated", o_arid);

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(issued_r) <= NUM_RD_IDS)
  else $error("bmb_rdma: %0d reads outstanding", issued_r);

  a_request_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> req_in_page(
      selected_req.addr[PAGE_OFFSET_W-1:0], selected_req.len
  ))
  else
    $error(
        "bmb_rdma: request at %h len %0d misaligned or crossing 4 KB",
        selected_req.addr,
        selected_req.len
    );

  a_request_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> req_in_bank(
      selected_req.dest, selected_req.dest_word, selected_req.len
  ))
  else
    $error(
        "bmb_rdma: request word %0d len %0d runs past the bank",
        selected_req.dest_word,
        selected_req.len
    );

  a_beat_id_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r |-> 32'(beat_id_r) < NUM_RD_IDS && !free_r[beat_id_r])
  else $error("bmb_rdma: R beat for ID %0d that is not allocated", beat_id_r);

  a_rlast_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r |-> beat_last_r == burst_last)
  else
    $error(
        "bmb_rdma: RLAST %0b on ID %0d beat %0d of len %0d",
        beat_last_r,
        beat_id_r,
        beat_count,
        beat_entry.len
    );

  logic failed_done;

  assign failed_done = (o_burst_done_valid || o_walk_done_valid) && out_error_r;

  a_error_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_error_valid |=> failed_done)
  else $error("bmb_rdma: read error event without a failed slot, scale or walker burst");

  a_done_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_done |-> $past(o_rd_error_valid))
  else $error("bmb_rdma: failed slot, scale or walker burst without its read error event");

  // The entry is busy until the cycle after the event, so cmdq cannot retire it first
  a_error_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_error_valid |-> o_rd_busy[o_rd_error_qid])
  else
    $error("bmb_rdma: read error event for qid %0d that has no read outstanding", o_rd_error_qid);

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_busy_check
    a_busy_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        busy_dec[q] && !busy_inc[q] |-> busy_count_r[q] != '0)
    else $error("bmb_rdma: busy count of qid %0d underflows", q);

    a_busy_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(busy_count_r[q]) <= NUM_RD_IDS)
    else $error("bmb_rdma: busy count of qid %0d overflows", q);
  end

  a_ar_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ar_count_r) <= AR_QUEUE_DEPTH &&
      AR_PTR_W'(ar_wr_ptr_r - ar_rd_ptr_r) == AR_PTR_W'(ar_count_r))
  else $error("bmb_rdma: AR queue count %0d out of step with its pointers", ar_count_r);
`endif

endmodule
