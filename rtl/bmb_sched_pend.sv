// Pending-append table: outstanding append writes per physical page and descriptor.
// An entry is live while its count is non-zero. The sequencer adds 4 per appended token, 6
// per INT4 token and 2 per summary row, before the chunk goes to bmb_kvapp, and kvapp B
// responses and withdraws take counts off the entry named by their tag. The page compare
// against the staged translation is registered, so a lookup is usable only while o_fresh
// says neither side has changed.
module bmb_sched_pend
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup of the staged translation
    input  logic [ PEND_PAGE_W-1:0] i_lookup_page,
    input  logic                    i_lookup_load,
    input  qid_t                    i_own_qid,
    output logic                    o_fresh,
    output logic [PEND_ENTRIES-1:0] o_live,
    output logic [PEND_ENTRIES-1:0] o_block,
    output logic                    o_hit,
    output logic [PEND_INDEX_W-1:0] o_hit_index,
    output logic                    o_free_any,
    output logic [PEND_INDEX_W-1:0] o_free_index,
    output logic [PEND_COUNT_W-1:0] o_hit_count,

    // Count of the entry a chunk already holds
    input  logic [PEND_INDEX_W-1:0] i_tag_index,
    output logic [PEND_COUNT_W-1:0] o_tag_count,

    // Add from an append chunk
    input logic                    i_add_valid,
    input logic [PEND_INDEX_W-1:0] i_add_index,
    input logic [ PEND_PAGE_W-1:0] i_add_page,
    input logic [  PEND_ADD_W-1:0] i_add_count,
    input logic                    i_add_int4,

    // Write responses, errors are left to cmdq
    input logic     i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_resp_t i_wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Counts kvapp gives back without writing
    input logic                  i_withdraw_valid,
    input logic [  WR_TAG_W-1:0] i_withdraw_tag,
    input logic [WITHDRAW_W-1:0] i_withdraw_count,

    // Queue head, for the age of an entry against the reader
    input qid_t i_queue_head,

    // Checks only
    input logic i_add_summary = 1'b0,
    input logic i_lookup_used,
    input logic i_retire_valid,
    input qid_t i_retire_qid
);

  logic [PEND_PAGE_W-1:0] page_r[PEND_ENTRIES];
  qid_t qid_r[PEND_ENTRIES];
  logic [PEND_COUNT_W-1:0] count_r[PEND_ENTRIES];
  logic [PEND_ENTRIES-1:0] match_r;
  logic [PEND_ENTRIES-1:0] earlier_r;
  logic fresh_r;
  logic [PEND_ENTRIES-1:0] own;
  logic [PEND_ENTRIES-1:0] hit;
  logic release_valid;
  logic [PEND_INDEX_W-1:0] release_index;
  logic [PEND_INDEX_W-1:0] withdraw_index;

  assign release_valid  = i_wr_resp_valid && i_wr_resp.src == SRC_KVAPP;
  assign release_index  = i_wr_resp.tag[PEND_INDEX_W-1:0];
  assign withdraw_index = i_withdraw_tag[PEND_INDEX_W-1:0];

  // Entry state
  always_comb begin
    for (int i = 0; i < PEND_ENTRIES; i++) begin
      o_live[i] = count_r[i] != '0;
      own[i] = qid_r[i] == i_own_qid;
      hit[i] = match_r[i] && o_live[i] && own[i];
      o_block[i] = match_r[i] && earlier_r[i] && o_live[i];
    end
  end

  assign o_fresh = fresh_r;
  assign o_hit = |hit;
  assign o_free_any = !(&o_live);

  always_comb begin
    o_hit_index  = '0;
    o_free_index = '0;
    o_hit_count  = '0;
    for (int i = PEND_ENTRIES - 1; i >= 0; i--) begin
      if (hit[i]) o_hit_index = PEND_INDEX_W'(i);
      if (!o_live[i]) o_free_index = PEND_INDEX_W'(i);
      o_hit_count = o_hit_count | ((match_r[i] && own[i]) ? count_r[i] : '0);
    end
  end

  assign o_tag_count = count_r[i_tag_index];

  // Entries of a later descriptor can be live when an earlier one reads, because an
  // attention phase may be held over the next descriptor's appends. Those entries must not
  // block the read, so the compare also takes the queue age. Both sides are fixed while a
  // lookup is fresh, and the head moves only past entries that have no live count.
  function automatic logic older_or_same(input qid_t entry, input qid_t than, input qid_t head);
    return QID_W'(entry - head) <= QID_W'(than - head);
  endfunction

  // Registered page compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r   <= '0;
      earlier_r <= '0;
      fresh_r   <= 1'b0;
    end else begin
      for (int i = 0; i < PEND_ENTRIES; i++) begin
        match_r[i]   <= page_r[i] == i_lookup_page;
        earlier_r[i] <= older_or_same(qid_r[i], i_own_qid, i_queue_head);
      end
      fresh_r <= !(i_lookup_load || i_add_valid);
    end
  end

  // Counts. The subtraction does not wait for the add decision, which arrives late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PEND_ENTRIES; i++) begin
        count_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < PEND_ENTRIES; i++) begin
        logic [PEND_COUNT_W-1:0] left;
        left = count_r[i] -
            ((release_valid && release_index == PEND_INDEX_W'(i)) ? PEND_COUNT_W'(1) : '0) -
            ((i_withdraw_valid && withdraw_index == PEND_INDEX_W'(i)) ?
            PEND_COUNT_W'(i_withdraw_count) : '0);
        if (i_add_valid && i_add_index == PEND_INDEX_W'(i)) begin
          count_r[i] <= left + PEND_COUNT_W'(i_add_count);
        end else begin
          count_r[i] <= left;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PEND_ENTRIES; i++) begin
      if (i_add_valid && i_add_index == PEND_INDEX_W'(i)) begin
        page_r[i] <= i_add_page;
        qid_r[i]  <= i_own_qid;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [WITHDRAW_W:0] taken[PEND_ENTRIES];
  always_comb begin
    for (int i = 0; i < PEND_ENTRIES; i++) begin
      taken[i] = ((release_valid && release_index == PEND_INDEX_W'(i)) ? (WITHDRAW_W + 1)'(1) : '0) +
          ((i_withdraw_valid && withdraw_index == PEND_INDEX_W'(i)) ?
          (WITHDRAW_W + 1)'(i_withdraw_count) : '0);
    end
  end

  a_release_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> i_wr_resp.tag[WR_TAG_W-1:PEND_INDEX_W] == '0)
  else $error("bmb_sched_pend: kvapp tag %0d beyond the table", i_wr_resp.tag);

  a_withdraw_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_withdraw_valid |-> i_withdraw_tag[WR_TAG_W-1:PEND_INDEX_W] == '0)
  else $error("bmb_sched_pend: withdraw tag %0d beyond the table", i_withdraw_tag);

  a_withdraw_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_withdraw_valid |-> i_withdraw_count != '0)
  else $error("bmb_sched_pend: withdraw of zero");

  // Adds land in the same cycle, so only the old count can cover what leaves
  a_release_of_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> count_r[release_index] != '0)
  else $error("bmb_sched_pend: response for empty entry %0d", release_index);

  a_withdraw_of_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_withdraw_valid |-> 9'(count_r[withdraw_index]) >= 9'(taken[withdraw_index]))
  else
    $error(
        "bmb_sched_pend: withdraw of %0d from entry %0d holding %0d",
        i_withdraw_count,
        withdraw_index,
        count_r[withdraw_index]
    );

  // Format of each entry, for the count checks
  logic [PEND_ENTRIES-1:0] int4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int4_r <= '0;
    end else if (i_add_valid) begin
      int4_r[i_add_index] <= i_add_int4;
    end
  end

  function automatic int count_max(input logic int4);
    return int4 ? PEND_COUNT_MAX_INT4 : PEND_COUNT_MAX;
  endfunction

  a_add_keeps_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid && count_r[i_add_index] != '0 |->
      page_r[i_add_index] == i_add_page && qid_r[i_add_index] == i_own_qid &&
      int4_r[i_add_index] == i_add_int4)
  else $error("bmb_sched_pend: add of another page or entry to live entry %0d", i_add_index);

  // The sequencer turns away any add that would pass the limit
  a_add_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid |-> 32'(count_r[i_add_index]) + 32'(i_add_count) <= count_max(
      i_add_int4
  ))
  else $error("bmb_sched_pend: add overflows entry %0d", i_add_index);

  a_add_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add_valid |-> i_add_count != '0)
  else $error("bmb_sched_pend: add of zero");

  // Whole tokens only: six writes each for INT4, four otherwise, and two per summary row
  // of a chunk of at most eight
  a_add_tokens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid |-> (i_add_summary ? !i_add_count[0] && i_add_count <= PEND_ADD_W'(16) :
      i_add_int4 ? 32'(i_add_count) % 6 == 0 && i_add_count <= PEND_ADD_W'(48) :
      i_add_count[1:0] == '0 && i_add_count <= PEND_ADD_W'(32)))
  else
    $error(
        "bmb_sched_pend: add of %0d for int4 %0d summary %0d",
        i_add_count,
        i_add_int4,
        i_add_summary
    );

  for (genvar i = 0; i < PEND_ENTRIES; i++) begin : g_count
    a_count_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r[i]) <= count_max(
        int4_r[i]
    ))
    else $error("bmb_sched_pend: entry %0d holds %0d, int4 %0d", i, count_r[i], int4_r[i]);
  end

  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_r |-> $onehot0(hit))
  else $error("bmb_sched_pend: page and entry held twice");

  // No entry of a later descriptor blocks a read
  for (genvar i = 0; i < PEND_ENTRIES; i++) begin : g_age
    a_block_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lookup_used && o_block[i] |-> older_or_same(
        qid_r[i], i_own_qid, i_queue_head
    ))
    else $error("bmb_sched_pend: entry %0d of a later descriptor blocks a read", i);
  end

  // kvapp gives back every count of an aborted chunk before the descriptor can retire
  for (genvar i = 0; i < PEND_ENTRIES; i++) begin : g_retire
    a_retire_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid && o_live[i] |-> qid_r[i] != i_retire_qid)
    else $error("bmb_sched_pend: entry %0d still counts for retired entry %0d", i, i_retire_qid);
  end

  a_lookup_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_used |-> fresh_r)
  else $error("bmb_sched_pend: lookup of a stale compare");
`endif

endmodule
