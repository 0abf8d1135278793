// Slot side of the reorder buffer: bmb_kvbuf against a fill source that keeps the bmb_rdma
// contract proven in bmb_rob_formal (beats and one credit per burst, only while the burst
// is in flight). We count bursts in flight per slot and check the slot states against it.
// The burst stage may cancel a slot it has not finished issuing, with the bursts issued.
module bmb_kvbuf_formal
  import bmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot owner choices
    input logic                                 i_alloc_go,
    input logic [ SLOT_USERS_W-1:0]             i_alloc_users,
    input logic [SLOT_BURSTS_W-1:0]             i_alloc_bursts,
    input logic [              2:0]             i_release_go,
    input logic [              2:0][SLOT_W-1:0] i_release_slot,

    // Fill source choices
    input logic       i_issue_go,
    input slot_t      i_issue_slot,
    input logic       i_write_go,
    input slot_t      i_write_slot,
    input word_addr_t i_write_word,
    input logic       i_scale_go,
    input slot_t      i_scale_slot,
    input logic       i_scale_half,
    input logic       i_done_go,
    input slot_t      i_done_slot,
    input logic       i_done_error,
    input logic       i_cancel_go,
    input slot_t      i_cancel_slot,

    // Consumer reads
    input logic       i_load_go,
    input slot_t      i_load_slot,
    input logic       i_load_d128,
    input logic       i_exp_go,
    input slot_t      i_exp_slot,
    input logic       i_exp_d128,
    input logic       i_exp_v,
    input logic       i_quant_go,
    input slot_t      i_quant_slot,
    input logic       i_scale_rd_go,
    input word_addr_t i_scale_rd_word
);

  localparam int CREDIT_W = SLOT_BURSTS_W + 1;

  // Design under test. Read data is not looked at.
  logic                           alloc_valid_r;
  logic       [ SLOT_USERS_W-1:0] alloc_users_r;
  logic       [SLOT_BURSTS_W-1:0] alloc_bursts_r;
  logic                           alloc_ready;
  slot_t                          alloc_slot;
  logic       [    NUM_SLOTS-1:0] slot_ready;
  logic       [              2:0] release_valid;
  logic                           write_valid;
  logic                           scale_valid;
  word_addr_t                     scale_word;
  logic                           done_valid;
  logic                           load_valid;
  logic                           exp_valid;
  logic                           quant_valid;
  logic                           scale_rd_valid;
  word_addr_t                     scale_rd_word;
  logic                           scale_rd_grant;
  logic                           scale_held_r;
  word_addr_t                     scale_held_word_r;
  logic                           cancel_valid;
  logic       [SLOT_BURSTS_W-1:0] cancel_bursts;

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_kvbuf u_kvbuf (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid_r),
      .o_alloc_ready        (alloc_ready),
      .i_alloc_users        (alloc_users_r),
      .i_alloc_bursts       (alloc_bursts_r),
      .o_alloc_slot         (alloc_slot),
      .i_slot_wr_valid      (write_valid),
      .i_slot_wr_slot       (i_write_slot),
      .i_slot_wr_word       (i_write_word),
      .i_slot_wr_data       ('0),
      .i_scale_wr_valid     (scale_valid),
      .i_scale_wr_word      (scale_word),
      .i_scale_wr_data      ('0),
      .i_desc_wr_valid      (1'b0),
      .i_desc_wr_qid        ('0),
      .i_desc_wr_word       (1'b0),
      .i_desc_wr_data       ('0),
      .i_burst_done_valid   (done_valid),
      .i_burst_done_slot    (i_done_slot),
      .i_burst_done_error   (i_done_error),
      .o_slot_ready         (slot_ready),
      .i_load_valid         (load_valid),
      .i_load_slot          (i_load_slot),
      .i_load_word          ('0),
      .i_load_d128          (i_load_d128),
      .o_load_data          (),
      .o_load_exp           (),
      .i_exp_rd_valid       (exp_valid),
      .i_exp_rd_slot        (i_exp_slot),
      .i_exp_rd_d128        (i_exp_d128),
      .i_exp_rd_v           (i_exp_v),
      .o_exp_rd_data        (),
      .i_quant_rd_valid     (quant_valid),
      .i_quant_rd_slot      (i_quant_slot),
      .i_quant_rd_word      ('0),
      .o_quant_rd_data      (),
      .i_scale_rd_valid     (scale_rd_valid),
      .i_scale_rd_word      (scale_rd_word),
      .o_scale_rd_grant     (scale_rd_grant),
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
  logic [     CREDIT_W-1:0] flight_r     [NUM_SLOTS];
  logic [     CREDIT_W-1:0] credited_r   [NUM_SLOTS];
  logic [    NUM_SLOTS-1:0] cancelled_r;
  logic [    NUM_SLOTS-1:0] cancel_hit;
  logic [    NUM_SLOTS-1:0] ready_seen_r;
  logic [    NUM_SLOTS-1:0] alloc_hit;
  logic [     CREDIT_W-1:0] release_count[NUM_SLOTS];
  logic                     issue;
  logic                     done_held_r;
  slot_t                    done_held_slot_r;
  logic [    NUM_SLOTS-1:0] done_held;
  logic                     beat_held_r;
  slot_t                    beat_held_slot_r;

  assign alloc_hit = (alloc_valid_r && alloc_ready) ? NUM_SLOTS'(1) << alloc_slot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_valid_r  <= 1'b0;
      alloc_users_r  <= '0;
      alloc_bursts_r <= '0;
    end else if (!alloc_valid_r || alloc_ready) begin
      alloc_valid_r <= i_alloc_go;
      alloc_users_r <= (i_alloc_users == '0) ? SLOT_USERS_W'(1) : i_alloc_users;
      alloc_bursts_r <= (i_alloc_bursts == '1) ? SLOT_BURSTS_W'(6) : i_alloc_bursts;
    end
  end

  always_comb begin
    logic [SLOT_USERS_W-1:0] left;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      release_count[s] = '0;
    end
    for (int p = 0; p < 3; p++) begin
      left = users_r[i_release_slot[p]] - SLOT_USERS_W'(release_count[i_release_slot[p]]);
      release_valid[p] = i_release_go[p] && slot_ready[i_release_slot[p]] && left != '0 &&
          !(scale_rd_valid && i_release_slot[p] == scale_rd_word[SLOT_W:1]);
      if (release_valid[p]) begin
        release_count[i_release_slot[p]] = release_count[i_release_slot[p]] + CREDIT_W'(1);
      end
    end
  end

  // Fill source: beats and credits only for a burst in flight
  assign issue = i_issue_go && owned_r[i_issue_slot] && issued_r[i_issue_slot] != expected_r[i_issue_slot] &&
      !(cancel_valid && i_cancel_slot == i_issue_slot);
  assign write_valid = i_write_go && flight_r[i_write_slot] != '0;
  assign scale_valid = i_scale_go && flight_r[i_scale_slot] != '0;
  assign scale_word = WORD_ADDR_W'({i_scale_slot, i_scale_half});
  assign done_valid = i_done_go && flight_r[i_done_slot] != '0;
  assign cancel_valid = i_cancel_go && owned_r[i_cancel_slot] && !cancelled_r[i_cancel_slot] &&
      issued_r[i_cancel_slot] != expected_r[i_cancel_slot];
  assign cancel_bursts = issued_r[i_cancel_slot];
  assign cancel_hit = cancel_valid ? NUM_SLOTS'(1) << i_cancel_slot : '0;
  assign load_valid = i_load_go && slot_ready[i_load_slot];
  assign exp_valid = i_exp_go && slot_ready[i_exp_slot];
  // smax reads the scales of a slot only while it is READY, holds a read until its grant
  // and keeps the slot until then
  assign scale_rd_word = scale_held_r ? scale_held_word_r : WORD_ADDR_W'(i_scale_rd_word[SLOT_W:0]);
  assign scale_rd_valid = scale_held_r || i_scale_rd_go && slot_ready[scale_rd_word[SLOT_W:1]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_held_r <= 1'b0;
      scale_held_word_r <= '0;
    end else begin
      scale_held_r <= scale_rd_valid && !scale_rd_grant;
      scale_held_word_r <= scale_rd_word;
    end
  end
  assign quant_valid = i_quant_go && slot_ready[i_quant_slot] && !(load_valid && i_load_slot == i_quant_slot);

  // kvbuf counts a done, and merges a beat's exponents, a cycle after it arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_held_r <= 1'b0;
      done_held_slot_r <= '0;
      beat_held_r <= 1'b0;
      beat_held_slot_r <= '0;
    end else begin
      done_held_r <= done_valid;
      done_held_slot_r <= i_done_slot;
      beat_held_r <= write_valid;
      beat_held_slot_r <= i_write_slot;
    end
  end

  assign done_held = done_held_r ? NUM_SLOTS'(1) << done_held_slot_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      cancelled_r <= '0;
      ready_seen_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        expected_r[s] <= '0;
        issued_r[s] <= '0;
        users_r[s] <= '0;
        flight_r[s] <= '0;
        credited_r[s] <= '0;
      end
    end else begin
      ready_seen_r <= slot_ready;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic issue_hit;
        logic done_hit;
        issue_hit = issue && i_issue_slot == SLOT_W'(s);
        done_hit  = done_valid && i_done_slot == SLOT_W'(s);
        if (alloc_hit[s]) begin
          owned_r[s] <= 1'b1;
          cancelled_r[s] <= 1'b0;
          expected_r[s] <= alloc_bursts_r;
          issued_r[s] <= '0;
          users_r[s] <= alloc_users_r;
          flight_r[s] <= '0;
          credited_r[s] <= '0;
        end else begin
          issued_r[s] <= issued_r[s] + SLOT_BURSTS_W'(issue_hit);
          flight_r[s] <= flight_r[s] + CREDIT_W'(issue_hit) - CREDIT_W'(done_hit);
          credited_r[s] <= credited_r[s] + CREDIT_W'(done_hit);
          users_r[s] <= users_r[s] - SLOT_USERS_W'(release_count[s]);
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

  // Proof helper: kvbuf agrees with the owner model
  logic [NUM_SLOTS-1:0] slot_ok;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_ok[s] = owned_r[s] == (u_kvbuf.state_r[s] != 2'd0) &&
          u_kvbuf.cancelled_r[s] == cancelled_r[s] && (owned_r[s] || !cancelled_r[s]) &&
          (!cancelled_r[s] || issued_r[s] == expected_r[s]) &&
          CREDIT_W'(issued_r[s]) == credited_r[s] + flight_r[s] && issued_r[s] <= expected_r[s] &&
          credited_r[s] <= CREDIT_W'(issued_r[s]) && flight_r[s] <= CREDIT_W'(issued_r[s]);
      if (owned_r[s]) begin
        slot_ok[s] = slot_ok[s] && u_kvbuf.expected_r[s] == expected_r[s] &&
            CREDIT_W'(u_kvbuf.done_r[s]) + CREDIT_W'(done_held[s]) == credited_r[s] &&
            u_kvbuf.users_r[s] == users_r[s] && users_r[s] != '0 && expected_r[s] <= 3'd6;
      end else begin
        slot_ok[s] = slot_ok[s] && flight_r[s] == '0 && !done_held[s];
      end

      // Held done and beat match kvbuf's registers, and a held beat's burst is not counted yet
      slot_ok[s] = slot_ok[s] &&
          done_held[s] == (u_kvbuf.done_valid_r && u_kvbuf.done_slot_r == SLOT_W'(s)) &&
          (beat_held_r && beat_held_slot_r == SLOT_W'(s)) ==
          (u_kvbuf.merge_valid_r && u_kvbuf.merge_slot_r == SLOT_W'(s));
      if (beat_held_r && beat_held_slot_r == SLOT_W'(s)) begin
        slot_ok[s] = slot_ok[s] && (flight_r[s] != '0 || done_held[s]);
      end
    end
  end

  // Cancelled with a burst still in flight, for the covers
  logic [NUM_SLOTS-1:0] cancel_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_flight_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (alloc_hit[s]) cancel_flight_r[s] <= 1'b0;
        else if (cancel_hit[s] && flight_r[s] != '0) cancel_flight_r[s] <= 1'b1;
      end
    end
  end

  // Load in the cycle of the slot's last release, for the covers
  logic [NUM_SLOTS-1:0] load_release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_release_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        load_release_r[s] <= load_valid && i_load_slot == SLOT_W'(s) && release_count[s] != '0 &&
            users_r[s] == SLOT_USERS_W'(release_count[s]);
      end
    end
  end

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
      h_slots : assert (slot_ok == '1);
      h_alloc :
      assert (!alloc_valid_r || (alloc_users_r != '0 && alloc_bursts_r <= 3'd6));
      p_alloc_free_slot : assert (alloc_hit == '0 || (alloc_hit & owned_r) == '0);
      p_merge_before_ready :
      assert (!beat_held_r || (owned_r[beat_held_slot_r] && !slot_ready[beat_held_slot_r]));
      c_slot_cycle : cover (alloc_hit[1] && ready_seen_r[0] && credited_r[1] == 3'd0);
      c_cancel_reused : cover (alloc_hit[0] && cancel_flight_r[0]);
      c_cancel_none_issued : cover (cancel_valid && issued_r[i_cancel_slot] == '0);
      c_realloc_after_load : cover (alloc_hit[3] && load_release_r[3]);
      c_zero_burst_ready :
      cover (owned_r[2] && expected_r[2] == '0 && slot_ready[2] && !cancelled_r[2]);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        // READY follows the last done by a cycle
        p_ready_when_done :
        assert (!owned_r[s] ||
            slot_ready[s] == (credited_r[s] == CREDIT_W'(expected_r[s]) && !done_held[s]));
        p_ready_rise :
        assert (!slot_ready[s] || ready_seen_r[s] ||
            (credited_r[s] == CREDIT_W'(expected_r[s]) && flight_r[s] == '0));
        p_not_ready_in_flight : assert (flight_r[s] == '0 || !slot_ready[s]);
        p_free_after_release : assert (owned_r[s] == (u_kvbuf.state_r[s] != 2'd0));
        p_alloc_idle : assert (!alloc_hit[s] || flight_r[s] == '0);
        p_cancel_fill :
        assert (!cancelled_r[s] || (issued_r[s] == expected_r[s] &&
            slot_ready[s] == (credited_r[s] == CREDIT_W'(issued_r[s]) && !done_held[s])));
      end
    end
  end
`else
  a_helper_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok == '1);

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_hit != '0 |-> (alloc_hit & owned_r) == '0);

  a_merge_before_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_held_r |-> owned_r[beat_held_slot_r] && !slot_ready[beat_held_slot_r]);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_ready_when_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owned_r[s] |-> slot_ready[s] == (credited_r[s] == CREDIT_W'(expected_r[s]) && !done_held[s]));

    a_ready_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        slot_ready[s]
    ) |-> credited_r[s] == CREDIT_W'(expected_r[s]) && flight_r[s] == '0);

    a_not_ready_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[s] != '0 |-> !slot_ready[s]);

    a_alloc_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_hit[s] |-> flight_r[s] == '0);

    a_cancel_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cancelled_r[s] |-> issued_r[s] == expected_r[s] &&
        slot_ready[s] == (credited_r[s] == CREDIT_W'(issued_r[s]) && !done_held[s]));

    a_free_after_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_count[s] != '0 && users_r[s] == SLOT_USERS_W'(release_count[s]) |=> !slot_ready[s] &&
        u_kvbuf.state_r[s] == 2'd0);
  end
`endif

endmodule
