// Read reorder path (bmb_rdma into bmb_kvbuf) against a legal AXI slave and slot users.
// The environment turns free choices into legal traffic instead of assuming it, so the
// same harness runs under SymbiYosys and, fed by $urandom, in Verilator. Addresses and
// R data carry a tag (destination, index, word), so we can check where every beat lands.
// Slot reads also carry the slot's owner generation, which flips on every allocation, so
// a beat that outlives a cancelled owner would show up in the next owner's slot.
module bmb_rob_formal
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Client choices
    input logic                         i_cmdq_go,
    input logic       [            3:0] i_cmdq_index,
    input logic                         i_walk_go,
    input logic       [            1:0] i_walk_line,
    input logic                         i_walk_word,
    input logic                         i_walk_len,
    input logic                         i_sched_go,
    input slot_t                        i_sched_slot,
    input logic                         i_sched_scale,
    input word_addr_t                   i_sched_word,
    input logic       [BURST_LEN_W-1:0] i_sched_len,
    input qid_t                         i_qid,

    // Slot owner choices
    input logic                                 i_alloc_go,
    input logic [ SLOT_USERS_W-1:0]             i_alloc_users,
    input logic [SLOT_BURSTS_W-1:0]             i_alloc_bursts,
    input logic [              2:0]             i_release_go,
    input logic [              2:0][SLOT_W-1:0] i_release_slot,
    input logic                                 i_cancel_go,
    input slot_t                                i_cancel_slot,

    // Slave choices
    input logic                i_arready,
    input logic                i_r_go,
    input logic [AXI_ID_W-1:0] i_r_id,
    input logic [         1:0] i_r_resp
);

  localparam int ID_SPACE = 1 << AXI_ID_W;
  localparam int TAG_W = 12;
  localparam int GEN_BIT = 16;
  localparam int CREDIT_W = SLOT_BURSTS_W + 1;
  localparam int OUTSTANDING_W = AXI_ID_W + 1;
  localparam int WAIT_W = 3;
  localparam int CLIENTS = 3;

  typedef struct packed {
    rd_dest_e   dest;
    logic [3:0] index;
    word_addr_t word;
  } beat_tag_t;

  function automatic addr_t tag_addr(rd_dest_e dest, logic [3:0] index, word_addr_t word);
    addr_t addr;
    addr = '0;
    addr[22:21] = dest;
    addr[20:17] = index;
    addr[10:5] = word;
    return addr;
  endfunction

  function automatic addr_t without_gen(addr_t addr);
    addr_t bare;
    bare = addr;
    bare[GEN_BIT] = 1'b0;
    return bare;
  endfunction

  // Design under test. Only the tag bits of data buses and the fields we check are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           cmdq_valid_r;
  rd_req_t                        cmdq_req_r;
  logic                           cmdq_ready;
  logic                           walk_valid_r;
  rd_req_t                        walk_req_r;
  logic                           walk_ready;
  logic                           sched_valid_r;
  rd_req_t                        sched_req_r;
  logic                           sched_ready;

  logic                           arvalid;
  logic       [     AXI_ID_W-1:0] arid;
  addr_t                          araddr;
  logic       [    AXI_LEN_W-1:0] arlen;
  logic                           rvalid;
  logic                           rready;
  logic       [     AXI_ID_W-1:0] rid;
  logic       [   AXI_DATA_W-1:0] rdata;
  logic                           rlast;

  logic                           slot_wr_valid;
  slot_t                          slot_wr_slot;
  word_addr_t                     slot_wr_word;
  logic       [   AXI_DATA_W-1:0] slot_wr_data;
  logic                           scale_wr_valid;
  word_addr_t                     scale_wr_word;
  logic       [   AXI_DATA_W-1:0] scale_wr_data;
  logic                           burst_done_valid;
  slot_t                          burst_done_slot;
  logic                           burst_done_error;
  logic                           desc_beat_valid;
  qid_t                           desc_beat_qid;
  logic                           desc_beat_word;
  logic       [   AXI_DATA_W-1:0] desc_beat_data;
  logic                           walk_beat_valid;
  logic       [              1:0] walk_beat_line;
  word_addr_t                     walk_beat_word;
  logic       [   AXI_DATA_W-1:0] walk_beat_data;

  logic                           alloc_valid_r;
  logic       [ SLOT_USERS_W-1:0] alloc_users_r;
  logic       [SLOT_BURSTS_W-1:0] alloc_bursts_r;
  logic                           alloc_ready;
  slot_t                          alloc_slot;
  logic       [    NUM_SLOTS-1:0] slot_ready;
  logic       [              2:0] release_valid;
  logic                           cancel_valid;
  logic       [SLOT_BURSTS_W-1:0] cancel_bursts;

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_rdma u_rdma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cmdq_req_valid  (cmdq_valid_r),
      .o_cmdq_req_ready  (cmdq_ready),
      .i_cmdq_req        (cmdq_req_r),
      .i_walk_req_valid  (walk_valid_r),
      .o_walk_req_ready  (walk_ready),
      .i_walk_req        (walk_req_r),
      .i_sched_req_valid (sched_valid_r),
      .o_sched_req_ready (sched_ready),
      .i_sched_req       (sched_req_r),
      .o_arvalid         (arvalid),
      .i_arready         (i_arready),
      .o_arid            (arid),
      .o_araddr          (araddr),
      .o_arlen           (arlen),
      .o_arsize          (),
      .o_arburst         (),
      .i_rvalid          (rvalid),
      .o_rready          (rready),
      .i_rid             (rid),
      .i_rdata           (rdata),
      .i_rresp           (i_r_resp),
      .i_rlast           (rlast),
      .o_slot_wr_valid   (slot_wr_valid),
      .o_slot_wr_slot    (slot_wr_slot),
      .o_slot_wr_word    (slot_wr_word),
      .o_slot_wr_data    (slot_wr_data),
      .o_scale_wr_valid  (scale_wr_valid),
      .o_scale_wr_word   (scale_wr_word),
      .o_scale_wr_data   (scale_wr_data),
      .o_burst_done_valid(burst_done_valid),
      .o_burst_done_slot (burst_done_slot),
      .o_burst_done_error(burst_done_error),
      .o_desc_beat_valid (desc_beat_valid),
      .o_desc_beat_qid   (desc_beat_qid),
      .o_desc_beat_word  (desc_beat_word),
      .o_desc_beat_data  (desc_beat_data),
      .o_desc_done_valid (),
      .o_desc_done_qid   (),
      .o_desc_done_error (),
      .o_walk_beat_valid (walk_beat_valid),
      .o_walk_beat_line  (walk_beat_line),
      .o_walk_beat_word  (walk_beat_word),
      .o_walk_beat_data  (walk_beat_data),
      .o_walk_done_valid (),
      .o_walk_done_line  (),
      .o_walk_done_error (),
      .o_rd_error_valid  (),
      .o_rd_error_qid    (),
      .o_rd_busy         ()
  );

  // Consumers do not read the banks here
  bmb_kvbuf u_kvbuf (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid_r),
      .o_alloc_ready        (alloc_ready),
      .i_alloc_users        (alloc_users_r),
      .i_alloc_bursts       (alloc_bursts_r),
      .o_alloc_slot         (alloc_slot),
      .i_slot_wr_valid      (slot_wr_valid),
      .i_slot_wr_slot       (slot_wr_slot),
      .i_slot_wr_word       (slot_wr_word),
      .i_slot_wr_data       (slot_wr_data),
      .i_scale_wr_valid     (scale_wr_valid),
      .i_scale_wr_word      (scale_wr_word),
      .i_scale_wr_data      (scale_wr_data),
      .i_desc_wr_valid      (desc_beat_valid),
      .i_desc_wr_qid        (desc_beat_qid),
      .i_desc_wr_word       (desc_beat_word),
      .i_desc_wr_data       (desc_beat_data),
      .i_burst_done_valid   (burst_done_valid),
      .i_burst_done_slot    (burst_done_slot),
      .i_burst_done_error   (burst_done_error),
      .o_slot_ready         (slot_ready),
      .i_load_valid         (1'b0),
      .i_load_slot          ('0),
      .i_load_word          ('0),
      .i_load_d128          (1'b0),
      .o_load_data          (),
      .o_load_exp           (),
      .i_exp_rd_valid       (1'b0),
      .i_exp_rd_slot        ('0),
      .i_exp_rd_d128        (1'b0),
      .i_exp_rd_v           (1'b0),
      .o_exp_rd_data        (),
      .i_quant_rd_valid     (1'b0),
      .i_quant_rd_slot      ('0),
      .i_quant_rd_word      ('0),
      .o_quant_rd_data      (),
      .i_scale_rd_valid     (1'b0),
      .i_scale_rd_word      ('0),
      .o_scale_rd_grant     (),
      .o_scale_rd_data      (),
      .i_desc_rd_valid      (1'b0),
      .i_desc_rd_word       ('0),
      .o_desc_rd_grant      (),
      .o_desc_rd_data       (),
      .i_mac_release_valid  (release_valid[0]),
      .i_mac_release_slot   (i_release_slot[0]),
      .i_smax_release_valid (release_valid[1]),
      .i_smax_release_slot  (i_release_slot[1]),
      .i_quant_release_valid(release_valid[2]),
      .i_quant_release_slot (i_release_slot[2]),
      .i_cancel_valid       (cancel_valid),
      .i_cancel_slot        (i_cancel_slot),
      .i_cancel_bursts      (cancel_bursts)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Slot owner model
  logic [    NUM_SLOTS-1:0] owned_r;
  logic [SLOT_BURSTS_W-1:0] expected_r   [NUM_SLOTS];
  logic [SLOT_BURSTS_W-1:0] issued_r     [NUM_SLOTS];
  logic [ SLOT_USERS_W-1:0] users_r      [NUM_SLOTS];
  logic [    NUM_SLOTS-1:0] alloc_hit;
  logic [     CREDIT_W-1:0] release_count[NUM_SLOTS];
  logic [    NUM_SLOTS-1:0] issue_hit;
  logic [    NUM_SLOTS-1:0] cancelled_r;
  logic [    NUM_SLOTS-1:0] gen_r;
  logic [    NUM_SLOTS-1:0] cancel_hit;

  assign alloc_hit = (alloc_valid_r && alloc_ready) ? NUM_SLOTS'(1) << alloc_slot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r  <= 1'b0;
      alloc_users_r  <= '0;
      alloc_bursts_r <= '0;
    end else if (!alloc_valid_r || alloc_ready) begin
      alloc_valid_r <= i_alloc_go;
      alloc_users_r <= (i_alloc_users == '0) ? SLOT_USERS_W'(1) : i_alloc_users;
      alloc_bursts_r <= (i_alloc_bursts == '0) ? SLOT_BURSTS_W'(1) :
          (i_alloc_bursts == '1) ? SLOT_BURSTS_W'(6) : i_alloc_bursts;
    end
  end

  // A user releases a READY slot it still holds
  always_comb begin
    logic [SLOT_USERS_W-1:0] left;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      release_count[s] = '0;
    end
    for (int p = 0; p < 3; p++) begin
      left = users_r[i_release_slot[p]] - SLOT_USERS_W'(release_count[i_release_slot[p]]);
      release_valid[p] = i_release_go[p] && slot_ready[i_release_slot[p]] && left != '0;
      if (release_valid[p]) begin
        release_count[i_release_slot[p]] = release_count[i_release_slot[p]] + CREDIT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      cancelled_r <= '0;
      gen_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        expected_r[s] <= '0;
        issued_r[s] <= '0;
        users_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc_hit[s]) begin
          owned_r[s] <= 1'b1;
          cancelled_r[s] <= 1'b0;
          gen_r[s] <= !gen_r[s];
          expected_r[s] <= alloc_bursts_r;
          issued_r[s] <= '0;
          users_r[s] <= alloc_users_r;
        end else begin
          issued_r[s] <= issued_r[s] + SLOT_BURSTS_W'(issue_hit[s]);
          users_r[s]  <= users_r[s] - SLOT_USERS_W'(release_count[s]);
          if (cancel_hit[s]) begin
            cancelled_r[s] <= 1'b1;
            expected_r[s]  <= issued_r[s];
          end
          if (release_count[s] != '0 && users_r[s] == SLOT_USERS_W'(release_count[s])) begin
            owned_r[s] <= 1'b0;
            cancelled_r[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Clients, each holding its request until accepted
  slot_t      sched_slot;
  logic       sched_load;
  word_addr_t sched_word;

  assign sched_slot = i_sched_slot;
  assign sched_load = (!sched_valid_r || sched_ready) && i_sched_go && owned_r[sched_slot] &&
      issued_r[sched_slot] != expected_r[sched_slot];
  assign sched_word = (7'(i_sched_word) + 7'(i_sched_len) > 7'd63) ?
      word_addr_t'(6'd63 - 6'(i_sched_len)) : i_sched_word;
  assign issue_hit = sched_load ? NUM_SLOTS'(1) << sched_slot : '0;

  // The burst stage cancels a slot between bursts, never while it shows a request for it
  assign cancel_valid = i_cancel_go && owned_r[i_cancel_slot] && !cancelled_r[i_cancel_slot] &&
      issued_r[i_cancel_slot] != expected_r[i_cancel_slot] &&
      !(sched_valid_r && sched_req_r.dest_index == 4'(i_cancel_slot)) &&
      !(sched_load && sched_slot == i_cancel_slot);
  assign cancel_bursts = issued_r[i_cancel_slot];
  assign cancel_hit = cancel_valid ? NUM_SLOTS'(1) << i_cancel_slot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmdq_valid_r <= 1'b0;
      walk_valid_r <= 1'b0;
      sched_valid_r <= 1'b0;
      cmdq_req_r <= '0;
      walk_req_r <= '0;
      sched_req_r <= '0;
    end else begin
      if (!cmdq_valid_r || cmdq_ready) begin
        cmdq_valid_r <= i_cmdq_go;
        cmdq_req_r <= '{
            addr: tag_addr(DEST_DESC, i_cmdq_index, '0),
            len: BURST_LEN_W'(1),
            dest: DEST_DESC,
            dest_index: i_cmdq_index,
            dest_word: '0,
            qid: i_cmdq_index
        };
      end

      if (!walk_valid_r || walk_ready) begin
        walk_valid_r <= i_walk_go;
        walk_req_r <= '{
            addr: tag_addr(DEST_WALK, 4'(i_walk_line), WORD_ADDR_W'(i_walk_word)),
            len: BURST_LEN_W'(i_walk_len),
            dest: DEST_WALK,
            dest_index: 4'(i_walk_line),
            dest_word: WORD_ADDR_W'(i_walk_word),
            qid: i_qid
        };
      end

      // Scale bursts fill words 2s and 2s+1 of the scale bank
      if (!sched_valid_r || sched_ready) begin
        sched_valid_r <= sched_load;
        if (i_sched_scale) begin
          sched_req_r <= '{
              addr: tag_addr(DEST_SCALE, 4'(sched_slot), WORD_ADDR_W'({sched_slot, 1'b0})) |
                  (addr_t'(gen_r[sched_slot]) << GEN_BIT),
              len: BURST_LEN_W'(1),
              dest: DEST_SCALE,
              dest_index: 4'(sched_slot),
              dest_word: WORD_ADDR_W'({sched_slot, 1'b0}),
              qid: i_qid
          };
        end else begin
          sched_req_r <= '{
              addr: tag_addr(DEST_SLOT, 4'(sched_slot), sched_word) |
                  (addr_t'(gen_r[sched_slot]) << GEN_BIT),
              len: i_sched_len,
              dest: DEST_SLOT,
              dest_index: 4'(sched_slot),
              dest_word: sched_word,
              qid: i_qid
          };
        end
      end
    end
  end

  // AXI slave: any ID in flight may return its next beat in any cycle
  logic      [     ID_SPACE-1:0] flight_r;
  logic      [  BURST_LEN_W-1:0] len_r         [ID_SPACE];
  logic      [  BURST_LEN_W-1:0] beat_r        [ID_SPACE];
  beat_tag_t                     base_r        [ID_SPACE];
  logic      [     ID_SPACE-1:0] base_gen_r;
  beat_tag_t                     r_tag;
  logic                          ar_fire;
  logic                          r_fire;
  logic      [OUTSTANDING_W-1:0] outstanding_r;

  assign ar_fire = arvalid && i_arready;
  assign rvalid = i_r_go && flight_r[i_r_id];
  assign rid = i_r_id;
  assign rlast = beat_r[rid] == len_r[rid];
  assign r_tag = '{
          dest: base_r[rid].dest,
          index: base_r[rid].index,
          word: base_r[rid].word + WORD_ADDR_W'(beat_r[rid])
      };
  assign rdata = AXI_DATA_W'({base_gen_r[rid], r_tag});
  assign r_fire = rvalid && rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
      base_gen_r <= '0;
      outstanding_r <= '0;
      for (int id = 0; id < ID_SPACE; id++) begin
        len_r[id]  <= '0;
        beat_r[id] <= '0;
        base_r[id] <= '0;
      end
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(r_fire && rlast);
      if (r_fire) begin
        beat_r[rid] <= rlast ? '0 : beat_r[rid] + BURST_LEN_W'(1);
        if (rlast) flight_r[rid] <= 1'b0;
      end
      if (ar_fire) begin
        flight_r[arid] <= 1'b1;
        len_r[arid] <= BURST_LEN_W'(arlen);
        beat_r[arid] <= '0;
        base_r[arid] <= '{
            dest: rd_dest_e'(araddr[22:21]),
            index: araddr[20:17],
            word: araddr[10:5]
        };
        base_gen_r[arid] <= araddr[GEN_BIT];
      end
    end
  end

  // Credits per slot, and the last beats they should follow two cycles later. Stage 2
  // is the credit that kvbuf holds for a cycle before it counts it.
  logic                  last_fill;
  slot_t                 last_slot;
  logic  [NUM_SLOTS-1:0] last_hit;
  logic  [NUM_SLOTS-1:0] credit_hit;
  logic  [NUM_SLOTS-1:0] credit_held;
  logic  [ CREDIT_W-1:0] returned_r  [NUM_SLOTS];
  logic  [ CREDIT_W-1:0] credited_r  [NUM_SLOTS];
  logic  [          2:0] done_pipe_r;
  slot_t                 done_slot_r [        3];

  assign last_fill = r_fire && rlast && (base_r[rid].dest == DEST_SLOT || base_r[rid].dest == DEST_SCALE);
  assign last_slot = base_r[rid].index[SLOT_W-1:0];
  assign last_hit = last_fill ? NUM_SLOTS'(1) << last_slot : '0;
  assign credit_hit = burst_done_valid ? NUM_SLOTS'(1) << burst_done_slot : '0;
  assign credit_held = done_pipe_r[2] ? NUM_SLOTS'(1) << done_slot_r[2] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pipe_r <= '0;
      done_slot_r[0] <= '0;
      done_slot_r[1] <= '0;
      done_slot_r[2] <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        returned_r[s] <= '0;
        credited_r[s] <= '0;
      end
    end else begin
      done_pipe_r <= {done_pipe_r[1:0], last_fill};
      done_slot_r[0] <= last_slot;
      done_slot_r[1] <= done_slot_r[0];
      done_slot_r[2] <= done_slot_r[1];
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc_hit[s]) begin
          returned_r[s] <= '0;
          credited_r[s] <= '0;
        end else begin
          returned_r[s] <= returned_r[s] + CREDIT_W'(last_hit[s]);
          credited_r[s] <= credited_r[s] + CREDIT_W'(credit_hit[s]);
        end
      end
    end
  end

  // Progress history
  logic [NUM_SLOTS-1:0] ready_seen_r;
  logic [   WAIT_W-1:0] ready_wait_r  [NUM_SLOTS];
  logic [CLIENTS-1:0]   client_valid;
  logic [CLIENTS-1:0]   client_ready;
  logic [   WAIT_W-1:0] passed_over_r [CLIENTS];

  assign client_valid = {sched_valid_r, walk_valid_r, cmdq_valid_r};
  assign client_ready = {sched_ready, walk_ready, cmdq_ready};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_seen_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        ready_wait_r[s] <= '0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        passed_over_r[c] <= '0;
      end
    end else begin
      ready_seen_r <= slot_ready;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (owned_r[s] && !slot_ready[s] && returned_r[s] == CREDIT_W'(expected_r[s]) &&
            issued_r[s] == expected_r[s]) begin
          ready_wait_r[s] <= ready_wait_r[s] + WAIT_W'(1);
        end else begin
          ready_wait_r[s] <= '0;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (!client_valid[c] || client_ready[c]) begin
          passed_over_r[c] <= '0;
        end else if (client_ready != '0) begin
          passed_over_r[c] <= passed_over_r[c] + WAIT_W'(1);
        end
      end
    end
  end

  // Tags of the beats leaving the reorder buffer
  beat_tag_t slot_tag;
  beat_tag_t scale_tag;
  beat_tag_t desc_tag;
  beat_tag_t walk_tag;

  assign slot_tag  = beat_tag_t'(slot_wr_data[TAG_W-1:0]);
  assign scale_tag = beat_tag_t'(scale_wr_data[TAG_W-1:0]);
  assign desc_tag  = beat_tag_t'(desc_beat_data[TAG_W-1:0]);
  assign walk_tag  = beat_tag_t'(walk_beat_data[TAG_W-1:0]);


  // Proof helpers. These tie the design state to the environment's own records, which
  // makes the properties inductive, and they are checked like the properties.
  typedef struct packed {
    logic [BURST_LEN_W-1:0] len;
    rd_dest_e               dest;
    logic [3:0]             dest_index;
    word_addr_t             dest_word;
    qid_t                   qid;
  } id_entry_t;

  function automatic logic fill_dest(rd_dest_e dest);
    return dest == DEST_SLOT || dest == DEST_SCALE;
  endfunction

  function automatic logic entry_ok(rd_dest_e dest, logic [3:0] index, word_addr_t word,
                                    logic [BURST_LEN_W-1:0] len);
    case (dest)
      DEST_DESC: return word == '0 && len == BURST_LEN_W'(1);
      DEST_WALK: return index < 4'd4 && word < 6'd2 && len < 4'd2;
      DEST_SCALE:
      return index < 4'd8 && word == WORD_ADDR_W'({index[2:0], 1'b0}) && len == BURST_LEN_W'(1);
      default: return index < 4'd8 && 7'(word) + 7'(len) <= 7'd63;
    endcase
  endfunction

  // A fill read carries the generation of its slot's owner, other reads none
  function automatic logic gen_ok(rd_dest_e dest, logic [3:0] index, logic gen);
    return fill_dest(dest) ? gen == gen_r[index[SLOT_W-1:0]] : !gen;
  endfunction

  function automatic logic addr_ok(addr_t addr, rd_dest_e dest, logic [3:0] index, word_addr_t word);
    return without_gen(addr) == tag_addr(dest, index, word);
  endfunction

  function automatic logic request_ok(rd_req_t req);
    return entry_ok(req.dest, req.dest_index, req.dest_word, req.len) &&
        addr_ok(req.addr, req.dest, req.dest_index, req.dest_word);
  endfunction

  logic      [     ID_SPACE-1:0] queued;
  logic      [     ID_SPACE-1:0] staged_last;
  logic      [     ID_SPACE-1:0] id_ok;
  logic      [    NUM_SLOTS-1:0] slot_ok;
  logic      [      CLIENTS-1:0] rank_ok;
  logic                          grant_ok;
  logic                          stage_ok;
  logic                          clients_ok;
  logic                          gens_ok;
  logic      [OUTSTANDING_W-1:0] flight_count;
  logic      [OUTSTANDING_W-1:0] pending      [NUM_SLOTS];
  logic      [OUTSTANDING_W-1:0] piped        [NUM_SLOTS];
  id_entry_t                     beat_entry;
  beat_tag_t                     beat_tag;
  logic      [              1:0] rank         [CLIENTS];

  always_comb begin
    id_entry_t entry;
    logic [AXI_ID_W-1:0] head_id;
    logic [AXI_ID_W-1:0] next_id;

    head_id = u_rdma.ar_queue_r[u_rdma.ar_rd_ptr_r].id;
    next_id = u_rdma.ar_queue_r[!u_rdma.ar_rd_ptr_r].id;
    beat_entry = id_entry_t'(u_rdma.id_entry_r[u_rdma.beat_id_r]);
    beat_tag = '{
        dest: beat_entry.dest,
        index: beat_entry.dest_index,
        word: beat_entry.dest_word + WORD_ADDR_W'(u_rdma.id_count_r[u_rdma.beat_id_r])
    };
    flight_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pending[s] = OUTSTANDING_W'(sched_valid_r && sched_req_r.dest_index[SLOT_W-1:0] == SLOT_W'(s));
      piped[s] = OUTSTANDING_W'(done_pipe_r[0] && done_slot_r[0] == SLOT_W'(s)) +
          OUTSTANDING_W'(done_pipe_r[1] && done_slot_r[1] == SLOT_W'(s));
    end

    // Every ID is free, queued for AR, in flight at the slave, or has its last beat staged
    for (int id = 0; id < ID_SPACE; id++) begin
      queued[id] = (u_rdma.ar_count_r != '0 && head_id == AXI_ID_W'(id)) ||
          (u_rdma.ar_count_r == 2'd2 && next_id == AXI_ID_W'(id));
      staged_last[id] = u_rdma.beat_valid_r && u_rdma.beat_last_r && u_rdma.beat_id_r == AXI_ID_W'(id);
      flight_count = flight_count + OUTSTANDING_W'(flight_r[id]);
      if (id >= NUM_RD_IDS) begin
        id_ok[id] = !flight_r[id] && !queued[id] && !(u_rdma.beat_valid_r && u_rdma.beat_id_r == AXI_ID_W'(id));
      end else begin
        entry = id_entry_t'(u_rdma.id_entry_r[id]);
        id_ok[id] = 2'(flight_r[id]) + 2'(queued[id]) + 2'(staged_last[id]) <= 2'd1 &&
            (u_rdma.free_r[id] == !(flight_r[id] || queued[id] || staged_last[id])) &&
            (u_rdma.free_r[id] || (entry_ok(entry.dest, entry.dest_index, entry.dest_word,
                                            entry.len) && u_rdma.id_count_r[id] <= entry.len));
        if (u_rdma.free_r[id] || queued[id]) begin
          id_ok[id] = id_ok[id] && u_rdma.id_count_r[id] == '0 &&
              !(u_rdma.beat_valid_r && u_rdma.beat_id_r == AXI_ID_W'(id));
        end
        if (queued[id]) begin
          id_ok[id] = id_ok[id] &&
              (head_id != AXI_ID_W'(id) || (u_rdma.ar_queue_r[u_rdma.ar_rd_ptr_r].len == entry.len &&
               addr_ok(u_rdma.ar_queue_r[u_rdma.ar_rd_ptr_r].addr, entry.dest, entry.dest_index,
                       entry.dest_word))) &&
              (next_id != AXI_ID_W'(id) || u_rdma.ar_count_r != 2'd2 ||
               (u_rdma.ar_queue_r[!u_rdma.ar_rd_ptr_r].len == entry.len &&
                addr_ok(u_rdma.ar_queue_r[!u_rdma.ar_rd_ptr_r].addr, entry.dest, entry.dest_index,
                        entry.dest_word)));
        end
        if (flight_r[id]) begin
          id_ok[id] = id_ok[id] && len_r[id] == entry.len && beat_r[id] <= len_r[id] &&
              base_r[id] == beat_tag_t
'{entry.dest, entry.dest_index, entry.dest_word}
          && u_rdma.id_count_r[id] +
              BURST_LEN_W'(u_rdma.beat_valid_r && u_rdma.beat_id_r == AXI_ID_W'(id)) == beat_r[id];
        end
        if (staged_last[id]) begin
          id_ok[id] = id_ok[id] && u_rdma.id_count_r[id] == entry.len;
        end
        if (fill_dest(entry.dest) && !u_rdma.free_r[id]) begin
          for (int s = 0; s < NUM_SLOTS; s++) begin
            if (entry.dest_index == 4'(s) && (queued[id] || flight_r[id])) begin
              pending[s] = pending[s] + OUTSTANDING_W'(1);
            end
          end
        end
      end
    end

    // The staged beat carries the tag of its place in the burst
    stage_ok = !u_rdma.beat_valid_r || (32'(u_rdma.beat_id_r) < NUM_RD_IDS &&
        beat_tag_t'(u_rdma.beat_data_r[TAG_W-1:0]) == beat_tag &&
        u_rdma.beat_last_r == (u_rdma.id_count_r[u_rdma.beat_id_r] == beat_entry.len));
    stage_ok = stage_ok && done_pipe_r[0] == (u_rdma.beat_valid_r && u_rdma.beat_last_r &&
        fill_dest(beat_entry.dest)) &&
        (!done_pipe_r[0] || done_slot_r[0] == beat_entry.dest_index[SLOT_W-1:0]);
    stage_ok = stage_ok && u_rdma.ar_count_r <= 2'd2 &&
        u_rdma.ar_wr_ptr_r == u_rdma.ar_rd_ptr_r + u_rdma.ar_count_r[0] &&
        (u_rdma.ar_count_r != 2'd2 || head_id != next_id);


    // Slots agree with kvbuf, and every issued burst is in flight, piped or credited
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ok[s] = owned_r[s] == (u_kvbuf.state_r[s] != 2'd0) &&
          u_kvbuf.cancelled_r[s] == cancelled_r[s] && (owned_r[s] || !cancelled_r[s]) &&
          (!cancelled_r[s] || issued_r[s] == expected_r[s]);
      if (owned_r[s]) begin
        slot_ok[s] = slot_ok[s] && u_kvbuf.expected_r[s] == expected_r[s] &&
            CREDIT_W'(u_kvbuf.done_r[s]) + CREDIT_W'(credit_held[s]) == credited_r[s] &&
            u_kvbuf.users_r[s] == users_r[s] &&
            users_r[s] != '0 && (expected_r[s] != '0 || cancelled_r[s]) && expected_r[s] <= 3'd6 &&
            OUTSTANDING_W'(CREDIT_W'(issued_r[s]) - returned_r[s]) == pending[s] &&
            OUTSTANDING_W'(returned_r[s] - credited_r[s]) == piped[s] &&
            credited_r[s] <= returned_r[s] && returned_r[s] <= CREDIT_W'(issued_r[s]);
      end else begin
        slot_ok[s] = slot_ok[s] && pending[s] == '0 && piped[s] == '0 && !credit_held[s];
      end
      slot_ok[s] = slot_ok[s] &&
          credit_held[s] == (u_kvbuf.done_valid_r && u_kvbuf.done_slot_r == SLOT_W'(s));
      if (sched_valid_r && sched_req_r.dest_index == 4'(s)) begin
        slot_ok[s] = slot_ok[s] && owned_r[s];
      end

      // Written beats belong to a burst that is not credited yet
      if ((u_rdma.slot_wr_r || u_rdma.scale_wr_r) && u_rdma.out_index_r == 4'(s)) begin
        slot_ok[s] = slot_ok[s] && pending[s] + piped[s] != '0;
      end
      if (ready_wait_r[s] != '0) begin
        slot_ok[s] = slot_ok[s] && !(done_pipe_r[0] && done_slot_r[0] == SLOT_W'(s));
      end
      if (ready_wait_r[s] > WAIT_W'(1)) begin
        slot_ok[s] = slot_ok[s] && !(done_pipe_r[1] && done_slot_r[1] == SLOT_W'(s));
      end
      if (ready_wait_r[s] > WAIT_W'(2)) begin
        slot_ok[s] = slot_ok[s] && !credit_held[s];
      end
    end

    // Requests held by the clients are well formed
    clients_ok = (!cmdq_valid_r || (cmdq_req_r.dest == DEST_DESC && request_ok(cmdq_req_r))) &&
        (!walk_valid_r || (walk_req_r.dest == DEST_WALK && request_ok(walk_req_r))) &&
        (!sched_valid_r || (fill_dest(sched_req_r.dest) && request_ok(sched_req_r))) &&
        (!alloc_valid_r || (alloc_users_r != '0 && alloc_bursts_r != '0 &&
                            alloc_bursts_r <= 3'd6)) && outstanding_r == flight_count;

    // Every fill read in the path carries the generation of its slot's owner
    gens_ok = !sched_valid_r || gen_ok(sched_req_r.dest, sched_req_r.dest_index, sched_req_r.addr[GEN_BIT]);
    gens_ok = gens_ok && (!u_rdma.beat_valid_r ||
        gen_ok(beat_entry.dest, beat_entry.dest_index, u_rdma.beat_data_r[TAG_W]));
    gens_ok = gens_ok && (!(u_rdma.slot_wr_r || u_rdma.scale_wr_r) ||
        u_rdma.out_data_r[TAG_W] == gen_r[u_rdma.out_index_r[SLOT_W-1:0]]);
    for (int id = 0; id < NUM_RD_IDS; id++) begin
      entry = id_entry_t'(u_rdma.id_entry_r[id]);
      if (!u_rdma.free_r[id] && flight_r[id]) begin
        gens_ok = gens_ok && gen_ok(entry.dest, entry.dest_index, base_gen_r[id]);
      end
      if (!u_rdma.free_r[id] && u_rdma.ar_count_r != '0 && head_id == AXI_ID_W'(id)) begin
        gens_ok = gens_ok &&
            gen_ok(entry.dest, entry.dest_index, u_rdma.ar_queue_r[u_rdma.ar_rd_ptr_r].addr[GEN_BIT]);
      end
      if (!u_rdma.free_r[id] && u_rdma.ar_count_r == 2'd2 && next_id == AXI_ID_W'(id)) begin
        gens_ok = gens_ok &&
            gen_ok(entry.dest, entry.dest_index, u_rdma.ar_queue_r[!u_rdma.ar_rd_ptr_r].addr[GEN_BIT]);
      end
    end

    // Round robin: each pass-over moves a waiting client up the order
    for (int c = 0; c < CLIENTS; c++) begin
      case (u_rdma.priority_mask_r)
        3'b110:  rank[c] = 2'(c == 0 ? 2 : c - 1);
        3'b100:  rank[c] = 2'(c == 2 ? 0 : c + 1);
        default: rank[c] = 2'(c);
      endcase
      rank_ok[c] = u_rdma.priority_mask_r inside {3'b111, 3'b110, 3'b100, 3'b000} &&
          32'(passed_over_r[c]) + 32'(rank[c]) <= 2;
    end

    // A registered ready goes to one client, with an ID and an AR queue place free. It
    // goes to a client without a request only as the last winner, and ahead of a client
    // that was passed over only if it ranks above it, because that client was waiting
    // when the ready was chosen.
    grant_ok = (u_rdma.ready_r & (u_rdma.ready_r - 1'b1)) == '0 &&
        (u_rdma.ready_r == '0 || (u_rdma.free_r != '0 && u_rdma.ar_count_r != 2'd2));
    for (int c = 0; c < CLIENTS; c++) begin
      if (u_rdma.ready_r[c] && !client_valid[c]) begin
        grant_ok = grant_ok && rank[c] == 2'd2 && u_rdma.priority_mask_r != 3'b111;
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      for (int other = 0; other < CLIENTS; other++) begin
        if (other != c && u_rdma.ready_r[other] && client_valid[c] && passed_over_r[c] != '0) begin
          grant_ok = grant_ok && rank[other] < rank[c];
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Properties
`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // Outstanding reads and the ID pool
      p_outstanding_limit : assert (32'(outstanding_r) <= NUM_RD_IDS);
      p_arid_not_in_flight : assert (!ar_fire || (32'(arid) < NUM_RD_IDS && !flight_r[arid]));
      p_beat_id_allocated : assert (!r_fire || !u_rdma.free_r[rid[4:0]]);

      // Beats land where their burst said
      p_slot_beat_lands :
      assert (!slot_wr_valid || slot_tag == beat_tag_t
'{DEST_SLOT, 4'(slot_wr_slot), slot_wr_word}
      );
      p_scale_beat_lands :
      assert (!scale_wr_valid || (scale_tag.dest == DEST_SCALE && scale_tag.word == scale_wr_word));
      p_desc_beat_lands :
      assert (!desc_beat_valid || desc_tag == beat_tag_t
'{DEST_DESC, desc_beat_qid, WORD_ADDR_W'(desc_beat_word)}
      );
      p_walk_beat_lands :
      assert (!walk_beat_valid || walk_tag == beat_tag_t
'{DEST_WALK, 4'(walk_beat_line), walk_beat_word}
      );

      // Credits follow the last beat two cycles later, once each
      p_credit_once :
      assert (burst_done_valid == done_pipe_r[1] &&
          (!burst_done_valid || burst_done_slot == done_slot_r[1]));

      // Writes and credits only for an owned slot that is not READY
      p_write_not_ready :
      assert (!slot_wr_valid || (owned_r[slot_wr_slot] && !slot_ready[slot_wr_slot]));
      h_ids : assert (id_ok == '1);
      h_stage : assert (stage_ok);
      h_slots : assert (slot_ok == '1);
      h_clients : assert (clients_ok);
      h_gens : assert (gens_ok);
      h_round_robin : assert (rank_ok == '1);
      h_grant : assert (grant_ok);
      p_scale_not_ready : assert (!scale_wr_valid || !slot_ready[scale_wr_word[SLOT_W:1]]);
      p_credit_not_ready :
      assert (!burst_done_valid || (owned_r[burst_done_slot] && !slot_ready[burst_done_slot]));
      // Beats go only to the owner that issued their burst
      p_beat_of_owner :
      assert (!slot_wr_valid || (owned_r[slot_wr_slot] && slot_wr_data[TAG_W] == gen_r[slot_wr_slot]));
      p_scale_of_owner :
      assert (!scale_wr_valid || scale_wr_data[TAG_W] == gen_r[scale_wr_word[SLOT_W:1]]);
    end
  end

  // Reachability of the cases the properties are about
  logic                last_r_valid_r;
  logic [AXI_ID_W-1:0] last_r_id_r;
  logic [NUM_SLOTS-1:0] cancel_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_flight_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc_hit[s]) begin
          cancel_flight_r[s] <= 1'b0;
        end else if (cancel_hit[s] && pending[s] != '0) begin
          cancel_flight_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r_valid_r <= 1'b0;
      last_r_id_r <= '0;
    end else if (r_fire) begin
      last_r_valid_r <= !rlast;
      last_r_id_r <= rid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_interleaved_beats : cover (r_fire && last_r_valid_r && rid != last_r_id_r && last_fill);
      c_ready_two_bursts : cover (slot_ready[0] && !ready_seen_r[0] && expected_r[0] == 3'd2);
      c_scale_write : cover (scale_wr_valid && burst_done_valid);
      c_slot_reused : cover (alloc_hit[0] && credited_r[0] != '0);
      c_cancel_reused : cover (alloc_hit[0] && cancel_flight_r[0]);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        // READY follows the last credit by a cycle
        p_ready_when_done :
        assert (!owned_r[s] ||
            slot_ready[s] == (credited_r[s] == CREDIT_W'(expected_r[s]) && !credit_held[s]));
        p_ready_rise :
        assert (!slot_ready[s] || ready_seen_r[s] ||
            (returned_r[s] == CREDIT_W'(expected_r[s]) && credited_r[s] == returned_r[s]));
        p_credit_order :
        assert (credited_r[s] <= returned_r[s] &&
            returned_r[s] <= CREDIT_W'(issued_r[s]) && issued_r[s] <= expected_r[s]);
        // READY at most three cycles after the last burst of the slot is returned
        p_ready_bound : assert (ready_wait_r[s] < WAIT_W'(4));
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        p_client_served : assert (passed_over_r[c] < WAIT_W'(CLIENTS));
      end
    end
  end
`else
  a_helper_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_ok == '1);

  a_helper_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ok);

  a_helper_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok == '1);

  a_helper_clients :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clients_ok);

  a_helper_gens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gens_ok);

  a_helper_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_ok == '1);

  a_helper_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_ok);

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding_r) <= NUM_RD_IDS);

  a_arid_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_fire |-> 32'(arid) < NUM_RD_IDS && !flight_r[arid]);

  a_beat_id_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> !u_rdma.free_r[rid[4:0]]);

  a_slot_beat_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_wr_valid |-> slot_tag == beat_tag_t
'{DEST_SLOT, 4'(slot_wr_slot), slot_wr_word}
  );

  a_scale_beat_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_wr_valid |-> scale_tag.dest == DEST_SCALE && scale_tag.word == scale_wr_word);

  a_desc_beat_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_beat_valid |-> desc_tag == beat_tag_t
'{DEST_DESC, desc_beat_qid, WORD_ADDR_W'(desc_beat_word)}
  );

  a_walk_beat_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_beat_valid |-> walk_tag == beat_tag_t
'{DEST_WALK, 4'(walk_beat_line), walk_beat_word}
  );

  a_credit_follows_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_fill |-> ##2 burst_done_valid && burst_done_slot == $past(
      last_slot, 2
  ));

  a_credit_has_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_done_valid |-> $past(
      last_fill, 2
  ));

  a_write_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_wr_valid |-> owned_r[slot_wr_slot] && !slot_ready[slot_wr_slot]);

  a_scale_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_wr_valid |-> !slot_ready[scale_wr_word[SLOT_W:1]]);

  a_credit_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_done_valid |-> owned_r[burst_done_slot] && !slot_ready[burst_done_slot]);

  a_beat_of_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_wr_valid |-> owned_r[slot_wr_slot] && slot_wr_data[TAG_W] == gen_r[slot_wr_slot]);

  a_scale_of_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scale_wr_valid |-> scale_wr_data[TAG_W] == gen_r[scale_wr_word[SLOT_W:1]]);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_ready_when_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owned_r[s] |-> slot_ready[s] == (credited_r[s] == CREDIT_W'(expected_r[s]) && !credit_held[s]));

    a_ready_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        slot_ready[s]
    ) |-> returned_r[s] == CREDIT_W'(expected_r[s]) && credited_r[s] == returned_r[s]);

    a_credit_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credited_r[s] <= returned_r[s] && returned_r[s] <= CREDIT_W'(issued_r[s]) &&
        issued_r[s] <= expected_r[s]);

    a_ready_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owned_r[s] && issued_r[s] == expected_r[s] && returned_r[s] == CREDIT_W'(expected_r[s]) |->
        ##[0:3] slot_ready[s]);
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_client_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over_r[c] < WAIT_W'(CLIENTS));
  end
`endif

endmodule
