// Abort decision of the descriptor queue: per-entry seq_id, older same-sequence mask,
// aborted flag and first status, the 16-entry aborted set and the first-error record.
// One seq_id operand per cycle is compared against every entry and every set member: a
// landing entry's, else that of a pending set insertion. ABORT_SEQ has comparators of its
// own whose results are registered from the next state, so in an ABORT_CTRL access they
// come from flops. A host ABORT acts in its APB access cycle on every landed entry, and
// an abort reaches the later queued entries of its sequence one cycle after it happens.
module bmb_cmdq_abort
  import bmb_pkg::*;
#(
    localparam int SEQ_ID_W = 16,
    localparam int SET_COUNT_W = 5,
    localparam int ERR_CODE_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry life from bmb_cmdq
    input  logic                   i_alloc_valid,
    input  qid_t                   i_alloc_qid,
    input  logic                   i_seq_valid,
    input  qid_t                   i_seq_qid,
    input  logic    [SEQ_ID_W-1:0] i_seq,
    input  logic                   i_land_ready,
    input  logic                   i_land_valid,
    input  qid_t                   i_land_qid,
    input  logic                   i_record_valid,
    input  qid_t                   i_issue_qid,
    output logic                   o_issue_hold,
    output status_e                o_issue_status,
    output logic    [SEQ_ID_W-1:0] o_issue_seq,
    input  logic                   i_retire_valid,
    input  qid_t                   i_head_qid,
    output logic                   o_retire_abort,

    // Ring position of the queue head, for ERR_INDEX
    input logic [COUNT_W-1:0] i_head_ring,
    input logic [COUNT_W-1:0] i_ring_mask,
    input logic               i_fetch_error,
    input logic [COUNT_W-1:0] i_fetch_error_index,
    input logic               i_cpl_error,

    // Error events
    input logic     i_rd_error_valid,
    input qid_t     i_rd_error_qid,
    input logic     i_wr_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_resp_t i_wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_status_valid,
    input qid_t     i_status_qid,
    input status_e  i_status,

    // Host ABORT and CLEAR through bmb_csr. PRESENT is valid only while probed, and
    // ABORT_SEQ must not change from the cycle before a probe.
    input  logic                   i_abort_probe,
    input  logic                   i_abort_valid,
    input  logic                   i_abort_clear,
    input  logic [   SEQ_ID_W-1:0] i_abort_seq,
    output logic                   o_abort_present,
    output logic                   o_abort_full,
    output logic [SET_COUNT_W-1:0] o_abort_count,

    // First-error record
    input  logic                  i_err_clear,
    output logic                  o_err_valid,
    output logic [ERR_CODE_W-1:0] o_err_code,
    output logic [  SEQ_ID_W-1:0] o_err_seq,
    output logic [   COUNT_W-1:0] o_err_index,

    // Abort flags and masks to the other units
    output logic [QUEUE_DEPTH-1:0]                  o_abort,
    output logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] o_older
);

  localparam int SET_SIZE = 16;
  localparam int SET_INDEX_W = $clog2(SET_SIZE);
  localparam int STATUS_W = 3;

  // Per-entry state
  logic [   SEQ_ID_W-1:0]                  seq_r                [QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_r;
  logic [QUEUE_DEPTH-1:0]                  landed_r;
  logic [QUEUE_DEPTH-1:0]                  aborted_r;
  logic [QUEUE_DEPTH-1:0]                  newly_aborted_r;
  logic [QUEUE_DEPTH-1:0]                  malformed_r;
  logic [QUEUE_DEPTH-1:0]                  pending_r;
  logic [QUEUE_DEPTH-1:0]                  record_abort_r;
  logic [   STATUS_W-1:0]                  status_r             [QUEUE_DEPTH];

  // Aborted set
  logic [   SET_SIZE-1:0]                  set_valid_r;
  logic [   SEQ_ID_W-1:0]                  set_seq_r            [   SET_SIZE];
  logic [SET_COUNT_W-1:0]                  set_count_r;
  logic [   SET_SIZE-1:0]                  operand_match;
  logic [SET_INDEX_W-1:0]                  set_free;
  logic                                    set_full;
  logic                                    set_hit;
  logic                                    host_insert;
  logic                                    host_remove;
  logic                                    error_insert;

  // ABORT_SEQ matches, registered from the next state
  logic [QUEUE_DEPTH-1:0]                  host_entry_eq;
  logic [   SET_SIZE-1:0]                  host_set_eq;
  logic                                    host_new_seq_eq;
  logic                                    host_insert_eq;
  logic [QUEUE_DEPTH-1:0]                  host_entry_match_nxt;
  logic [QUEUE_DEPTH-1:0]                  host_entry_match_r;
  logic [   SET_SIZE-1:0]                  host_set_match_nxt;
  logic [   SET_SIZE-1:0]                  host_set_match_r;

  // Shared seq_id operand
  logic [QUEUE_DEPTH-1:0]                  host_entry_match;
  logic                                    land_abort;
  logic                                    insert_try;
  qid_t                                    insert_qid;
  logic [   SEQ_ID_W-1:0]                  operand;
  logic [QUEUE_DEPTH-1:0]                  entry_match;

  // Events
  logic [QUEUE_DEPTH-1:0]                  retire_hit;
  logic [QUEUE_DEPTH-1:0]                  error_hit;
  logic [QUEUE_DEPTH-1:0]                  write_hit;
  logic [QUEUE_DEPTH-1:0]                  abort_hit;
  logic [QUEUE_DEPTH-1:0]                  new_abort;
  logic [   STATUS_W-1:0]                  error_status         [QUEUE_DEPTH];

  // Error record
  logic                                    read_new;
  logic                                    write_new;
  logic                                    page_new;
  qid_t                                    read_offset;
  qid_t                                    write_offset;
  qid_t                                    page_offset;
  logic                                    entry_error;
  qid_t                                    error_qid;
  logic [    COUNT_W-1:0]                  read_index;
  logic [    COUNT_W-1:0]                  write_index;
  logic [    COUNT_W-1:0]                  page_index;
  logic [COUNT_W-1:QID_W]                  head_high_inc;
  logic [    COUNT_W-1:0]                  error_index;
  logic [ ERR_CODE_W-1:0]                  error_code;
  logic                                    err_valid_r;
  logic [ ERR_CODE_W-1:0]                  err_code_r;
  logic [   SEQ_ID_W-1:0]                  err_seq_r;
  logic [    COUNT_W-1:0]                  err_index_r;

  // Set lookups
  // The shared operand serves landings and insertions only. An ABORT_CTRL access uses the
  // registered ABORT_SEQ matches, so the probe never starts a compare.
  always_comb begin
    for (int k = 0; k < SET_SIZE; k++) begin
      operand_match[k] = set_valid_r[k] && set_seq_r[k] == operand;
    end
  end

  always_comb begin
    set_free = '0;
    for (int k = SET_SIZE - 1; k >= 0; k--) begin
      if (!set_valid_r[k]) begin
        set_free = SET_INDEX_W'(k);
      end
    end
  end

  assign set_full = set_count_r == SET_COUNT_W'(SET_SIZE);
  assign set_hit = |operand_match;
  assign o_abort_present = |host_set_match_r;
  assign o_abort_full = set_full;
  assign o_abort_count = set_count_r;

  // Operand select
  // Landing takes the operand first. A pending insertion waits for a cycle without a
  // landing or a host access, so its presence check never races a host ABORT.
  always_comb begin
    insert_qid = '0;
    for (int e = QUEUE_DEPTH - 1; e >= 0; e--) begin
      if (pending_r[e]) begin
        insert_qid = QID_W'(e);
      end
    end
  end

  assign insert_try = pending_r != '0 && !i_land_ready && !i_abort_probe;

  // The operand follows the entry ready to land, probe or not, because an ABORT_CTRL
  // access uses no operand and holds both the landing and the insertion back.
  assign operand = i_land_ready ? seq_r[i_land_qid] : seq_r[insert_qid];

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      entry_match[e] = seq_r[e] == operand;
    end
  end

  assign host_entry_match = host_entry_match_r;

  // ABORT_SEQ matches
  // ABORT_SEQ is written only in an APB access, and every ABORT_CTRL access follows its
  // own setup cycle, so matches taken against the next state hold exactly in the access.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic landed_nxt;
      logic eq_nxt;
      host_entry_eq[e] = seq_r[e] == i_abort_seq;
      landed_nxt = (landed_r[e] || i_land_valid && i_land_qid == QID_W'(e)) && !retire_hit[e];
      eq_nxt = (i_seq_valid && i_seq_qid == QID_W'(e)) ? host_new_seq_eq : host_entry_eq[e];
      host_entry_match_nxt[e] = landed_nxt && eq_nxt;
    end
  end

  assign host_new_seq_eq = i_seq == i_abort_seq;
  assign host_insert_eq  = host_insert || host_entry_eq[insert_qid];

  always_comb begin
    for (int k = 0; k < SET_SIZE; k++) begin
      logic insert_here;
      logic valid_nxt;
      host_set_eq[k] = set_seq_r[k] == i_abort_seq;
      insert_here = (host_insert || error_insert) && set_free == SET_INDEX_W'(k);
      valid_nxt = insert_here || set_valid_r[k] && !(host_remove && host_set_match_r[k]);
      host_set_match_nxt[k] = valid_nxt && (insert_here ? host_insert_eq : host_set_eq[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_entry_match_r <= '0;
      host_set_match_r   <= '0;
    end else begin
      host_entry_match_r <= host_entry_match_nxt;
      host_set_match_r   <= host_set_match_nxt;
    end
  end

  // Set updates, at most one per cycle
  assign host_insert  = i_abort_valid && !i_abort_clear && !o_abort_present && !set_full;
  assign host_remove  = i_abort_valid && i_abort_clear && o_abort_present;
  assign error_insert = insert_try && !set_hit && !set_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_valid_r <= '0;
      set_count_r <= '0;
    end else begin
      if (host_insert || error_insert) begin
        set_valid_r[set_free] <= 1'b1;
        set_count_r <= set_count_r + SET_COUNT_W'(1);
      end else if (host_remove) begin
        set_valid_r <= set_valid_r & ~host_set_match_r;
        set_count_r <= set_count_r - SET_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_insert || error_insert) begin
      set_seq_r[set_free] <= host_insert ? i_abort_seq : operand;
    end
  end

  // Landing check
  // No entry lands in a host access cycle, so an ABORT or CLEAR is already in the set when
  // the next entry lands. An older entry whose error still waits to enter its sequence
  // into the set counts as a set member.
  assign land_abort = set_hit || (landed_r & pending_r & entry_match) != '0;

  // Entry events
  // Only an abort of the last cycle spreads through the older masks, so an entry that
  // lands after a CLEAR runs normally even with an aborted entry of its sequence queued.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic page_error;
      logic read_error;
      logic landing;
      page_error = i_status_valid && i_status_qid == QID_W'(e) &&
          (i_status == ST_PAGE_RANGE || i_status == ST_PAGE_ALIAS);
      read_error = i_rd_error_valid && i_rd_error_qid == QID_W'(e);
      write_hit[e] = i_wr_resp_valid && i_wr_resp.error && i_wr_resp.qid == QID_W'(e) &&
          (i_wr_resp.src == SRC_NORM || i_wr_resp.src == SRC_KVAPP);
      landing = i_land_valid && i_land_qid == QID_W'(e);

      retire_hit[e] = i_retire_valid && i_head_qid == QID_W'(e);
      error_hit[e] = page_error || read_error || write_hit[e];
      error_status[e] = read_error ? STATUS_W'(ST_READ_ERROR) :
          write_hit[e] ? STATUS_W'(ST_WRITE_ERROR) : STATUS_W'(i_status);
      abort_hit[e] = host_insert && host_entry_match[e] ||
          landed_r[e] && (older_r[e] & newly_aborted_r) != '0 || landing && land_abort;
      new_abort[e] = !aborted_r[e] && (error_hit[e] || abort_hit[e]);
    end
  end

  // Per-entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
      landed_r <= '0;
      aborted_r <= '0;
      newly_aborted_r <= '0;
      malformed_r <= '0;
      pending_r <= '0;
      record_abort_r <= '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        status_r[e] <= '0;
      end
    end else begin
      newly_aborted_r <= new_abort;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        older_r[e] <= older_r[e] & ~retire_hit;

        if (new_abort[e]) begin
          aborted_r[e] <= 1'b1;
          status_r[e]  <= error_hit[e] ? error_status[e] : STATUS_W'(ST_ABORTED);
          pending_r[e] <= error_hit[e];
        end
        if (i_status_valid && i_status_qid == QID_W'(e) && i_status == ST_MALFORMED) begin
          malformed_r[e] <= 1'b1;
        end

        if (i_land_valid && i_land_qid == QID_W'(e)) begin
          landed_r[e] <= 1'b1;
          older_r[e]  <= landed_r & entry_match & ~retire_hit;
        end

        if (retire_hit[e]) begin
          landed_r[e]  <= 1'b0;
          aborted_r[e] <= 1'b0;
        end

        // Retirement already cleared the rest, and the status is read only while aborted
        if (i_alloc_valid && i_alloc_qid == QID_W'(e)) begin
          malformed_r[e] <= 1'b0;
        end
      end

      if (insert_try && (set_hit || !set_full)) begin
        pending_r[insert_qid] <= 1'b0;
      end
      if (i_record_valid) begin
        record_abort_r[i_issue_qid] <= aborted_r[i_issue_qid] && !malformed_r[i_issue_qid];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seq_valid) begin
      seq_r[i_seq_qid] <= i_seq;
    end
  end

  // Record status and retirement
  // MALFORMED wins over an abort. An event that reaches the entry this cycle holds the
  // record back, so the status it carries is final. The entry has landed, so the landing
  // check is left out of the hold to keep it off the landing compare path.
  always_comb begin
    o_issue_status = ST_OK;
    if (malformed_r[i_issue_qid]) begin
      o_issue_status = ST_MALFORMED;
    end else if (aborted_r[i_issue_qid]) begin
      o_issue_status = status_e'(8'(status_r[i_issue_qid]));
    end
  end

  assign o_issue_hold = pending_r[i_issue_qid] || error_hit[i_issue_qid] ||
      host_insert && host_entry_match[i_issue_qid] ||
      (older_r[i_issue_qid] & newly_aborted_r) != '0;
  assign o_issue_seq = seq_r[i_issue_qid];
  assign o_retire_abort = record_abort_r[i_head_qid];

  // First-error record
  // Entry errors and CPL_ERROR arrive one cycle after their event and a fetch error two, so a
  // fetch error beside another one came first at the ports. The head's CPL_ERROR is ahead of
  // every queued entry in ring order. Each source reports one entry per cycle, so among the
  // entries we take the earliest of at most three in queue order, and the status order for one.
  assign read_new = i_rd_error_valid && !aborted_r[i_rd_error_qid];
  assign write_new = (write_hit & ~aborted_r) != '0;
  assign page_new = i_status_valid && (i_status == ST_PAGE_RANGE || i_status == ST_PAGE_ALIAS) &&
      !aborted_r[i_status_qid];
  assign read_offset = i_rd_error_qid - i_head_qid;
  assign write_offset = i_wr_resp.qid - i_head_qid;
  assign page_offset = i_status_qid - i_head_qid;

  // Ring index of each source. A queue offset only carries into the upper ring bits, so
  // the upper half is picked from the head and its increment, which are ready early.
  function automatic logic [COUNT_W-1:0] ring_index(input qid_t offset);
    logic [QID_W:0] low;
    low = {1'b0, i_head_ring[QID_W-1:0]} + {1'b0, offset};
    return {low[QID_W] ? head_high_inc : i_head_ring[COUNT_W-1:QID_W], low[QID_W-1:0]} &
        i_ring_mask;
  endfunction

  assign head_high_inc = i_head_ring[COUNT_W-1:QID_W] + (COUNT_W - QID_W)'(1);
  assign read_index = ring_index(read_offset);
  assign write_index = ring_index(write_offset);
  assign page_index = ring_index(page_offset);

  always_comb begin
    error_qid   = i_status_qid;
    error_code  = ERR_CODE_W'(i_status);
    error_index = page_index;
    if (write_new && (!page_new || write_offset <= page_offset)) begin
      error_qid   = i_wr_resp.qid;
      error_code  = ERR_CODE_W'(ST_WRITE_ERROR);
      error_index = write_index;
    end
    if (read_new && (!page_new || read_offset <= page_offset) &&
        (!write_new || read_offset <= write_offset)) begin
      error_qid   = i_rd_error_qid;
      error_code  = ERR_CODE_W'(ST_READ_ERROR);
      error_index = read_index;
    end
  end

  assign entry_error = read_new || write_new || page_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_code_r  <= '0;
      err_seq_r   <= '0;
      err_index_r <= '0;
    end else begin
      if (i_err_clear) begin
        err_valid_r <= 1'b0;
        err_code_r  <= '0;
        err_seq_r   <= '0;
        err_index_r <= '0;
      end
      if (!err_valid_r || i_err_clear) begin
        if (i_fetch_error) begin
          err_valid_r <= 1'b1;
          err_code_r  <= ERR_FETCH;
          err_seq_r   <= '0;
          err_index_r <= i_fetch_error_index;
        end else if (i_cpl_error) begin
          err_valid_r <= 1'b1;
          err_code_r  <= ERR_CPL;
          err_seq_r   <= seq_r[i_head_qid];
          err_index_r <= i_head_ring;
        end else if (entry_error) begin
          err_valid_r <= 1'b1;
          err_code_r  <= error_code;
          err_seq_r   <= seq_r[error_qid];
          err_index_r <= error_index;
        end
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_code = err_code_r;
  assign o_err_seq = err_seq_r;
  assign o_err_index = err_index_r;

  assign o_abort = aborted_r;
  assign o_older = older_r;

  // Assertions
`ifndef SYNTHESIS
  a_status_for_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_valid |-> landed_r[i_status_qid] &&
      (i_status inside {ST_PAGE_RANGE, ST_PAGE_ALIAS, ST_MALFORMED}))
  else $error("bmb_cmdq_abort: status %0d for entry %0d", i_status, i_status_qid);

  a_read_error_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_error_valid |-> landed_r[i_rd_error_qid])
  else $error("bmb_cmdq_abort: read error for entry %0d that has not landed", i_rd_error_qid);

  a_land_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_valid |-> !landed_r[i_land_qid])
  else $error("bmb_cmdq_abort: entry %0d lands twice", i_land_qid);

  a_retire_without_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> !pending_r[i_head_qid] && landed_r[i_head_qid])
  else $error("bmb_cmdq_abort: entry %0d retires with a set insertion pending", i_head_qid);

  a_record_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> !new_abort[i_issue_qid])
  else $error("bmb_cmdq_abort: record of entry %0d issued in the cycle of its abort", i_issue_qid);

  a_record_without_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_valid |-> !o_issue_hold)
  else $error("bmb_cmdq_abort: record of entry %0d issued while held", i_issue_qid);

  a_set_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_count_r == $countones(set_valid_r))
  else
    $error("bmb_cmdq_abort: set count %0d with %0d members", set_count_r, $countones(set_valid_r));

  a_set_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(operand_match))
  else $error("bmb_cmdq_abort: seq_id %0h held twice in the set", operand);

  a_abort_seq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_probe |-> $stable(i_abort_seq))
  else $error("bmb_cmdq_abort: ABORT_SEQ changed in the cycle of its probe");

  a_host_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort_probe |-> host_set_match_r == (set_valid_r & host_set_eq) &&
      host_entry_match_r == (landed_r & host_entry_eq))
  else $error("bmb_cmdq_abort: registered ABORT_SEQ matches differ from the set and entries");

  a_probe_with_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_valid |-> i_abort_probe)
  else $error("bmb_cmdq_abort: ABORT or CLEAR without its probe");

  a_land_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid == (i_land_ready && !i_abort_probe))
  else $error("bmb_cmdq_abort: landing without its ready flag");

  a_no_land_while_probed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_land_valid && i_abort_probe))
  else $error("bmb_cmdq_abort: entry %0d lands during an ABORT_CTRL access", i_land_qid);

  a_one_insertion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(host_insert && error_insert))
  else $error("bmb_cmdq_abort: two set insertions in one cycle");

  a_error_record_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_error |-> new_abort[error_qid] && error_status[error_qid] == STATUS_W'(error_code))
  else $error("bmb_cmdq_abort: recorded error does not abort entry %0d", error_qid);

  a_alloc_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !landed_r[i_alloc_qid] && !aborted_r[i_alloc_qid] &&
      !pending_r[i_alloc_qid] && older_r[i_alloc_qid] == '0)
  else $error("bmb_cmdq_abort: entry %0d allocated with state left over", i_alloc_qid);

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_check
    a_older_landed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (older_r[e] & ~landed_r) == '0)
    else $error("bmb_cmdq_abort: entry %0d older mask holds an entry that is not queued", e);

    a_older_not_self :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_r[e][e])
    else $error("bmb_cmdq_abort: entry %0d is older than itself", e);

    a_aborted_landed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) aborted_r[e] |-> landed_r[e])
    else $error("bmb_cmdq_abort: entry %0d aborted before it landed", e);
  end
`endif

endmodule
