// Pending-append table: outstanding append writes per physical page.
// An entry is valid while its count is non-zero. The item sequencer adds 4 per
// appended token before the chunk goes to bmb_kvapp, and every kvapp B response
// takes one off the entry named by its tag. Lookups compare the staged translation
// against registered entries only, so an entry freed this cycle still blocks for one
// more cycle.
module bmb_sched_pend
  import bmb_pkg::*;
  import bmb_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup of the staged translation
    input  page_t                    i_lookup_page,
    output logic                     o_hit,
    output logic  [PEND_INDEX_W-1:0] o_hit_index,
    output logic                     o_free_any,
    output logic  [PEND_INDEX_W-1:0] o_free_index,
    output logic  [PEND_ENTRIES-1:0] o_near_full,

    // Add from an append chunk
    input logic                     i_add_valid,
    input logic  [PEND_INDEX_W-1:0] i_add_index,
    input page_t                    i_add_page,
    input logic  [  PEND_ADD_W-1:0] i_add_count,

    // Write responses, errors are left to the abort logic
    input logic     i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_resp_t i_wr_resp
    /* verilator lint_on UNUSEDSIGNAL */
);

  page_t page_r[PEND_ENTRIES];
  logic [PEND_COUNT_W-1:0] count_r[PEND_ENTRIES];
  logic [PEND_ENTRIES-1:0] valid;
  logic [PEND_ENTRIES-1:0] match;
  logic [PEND_ENTRIES-1:0] free;
  logic release_valid;
  logic [PEND_INDEX_W-1:0] release_index;

  assign release_valid = i_wr_resp_valid && i_wr_resp.src == SRC_KVAPP;
  assign release_index = i_wr_resp.tag[PEND_INDEX_W-1:0];

  // Entry compare
  always_comb begin
    for (int i = 0; i < PEND_ENTRIES; i++) begin
      valid[i] = count_r[i] != '0;
      free[i] = count_r[i] == '0;
      match[i] = valid[i] && page_r[i] == i_lookup_page;
      // Adds stop here so that 8 more tokens never overflow the count
      o_near_full[i] = &count_r[i][PEND_COUNT_W-1:PEND_COUNT_W-3];
    end
  end

  assign o_hit = |match;
  assign o_free_any = |free;

  always_comb begin
    o_hit_index  = '0;
    o_free_index = '0;
    for (int i = PEND_ENTRIES - 1; i >= 0; i--) begin
      if (match[i]) o_hit_index = PEND_INDEX_W'(i);
      if (free[i]) o_free_index = PEND_INDEX_W'(i);
    end
  end

  // Counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PEND_ENTRIES; i++) begin
        count_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < PEND_ENTRIES; i++) begin
        logic add;
        logic sub;
        add = i_add_valid && i_add_index == PEND_INDEX_W'(i);
        sub = release_valid && release_index == PEND_INDEX_W'(i);
        if (add || sub) begin
          count_r[i] <= count_r[i] + (add ? PEND_COUNT_W'(i_add_count) : '0) -
              (sub ? PEND_COUNT_W'(1) : '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PEND_ENTRIES; i++) begin
      if (i_add_valid && i_add_index == PEND_INDEX_W'(i)) begin
        page_r[i] <= i_add_page;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_release_tag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> i_wr_resp.tag[WR_TAG_W-1:PEND_INDEX_W] == '0)
  else $error("bmb_sched_pend: kvapp tag %0d beyond the table", i_wr_resp.tag);

  a_release_of_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid && !(i_add_valid && i_add_index == release_index) |->
      count_r[release_index] != '0)
  else $error("bmb_sched_pend: response for empty entry %0d", release_index);

  a_add_keeps_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid && count_r[i_add_index] != '0 |-> page_r[i_add_index] == i_add_page)
  else $error("bmb_sched_pend: add of another page to live entry %0d", i_add_index);

  a_add_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid |-> !o_near_full[i_add_index])
  else $error("bmb_sched_pend: add to a nearly full entry %0d", i_add_index);

  a_add_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add_valid |-> i_add_count != '0)
  else $error("bmb_sched_pend: add of zero");

  a_match_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match))
  else $error("bmb_sched_pend: page held by two entries");
`endif

endmodule
