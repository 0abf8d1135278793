// Protocol, ordering and traffic checks on the AXI and reset behaviour of bmb_top

// Writes still without B when a record's AW was taken, judged once the record's status is known
class bmb_record_check;
  int unsigned index;
  bit lack;
  bmb_axi_burst open[$];
endclass

// An appended row issued while a page read that only earlier descriptors of its sequence make was outstanding
class bmb_early_append;
  int unsigned desc;
  longint unsigned cycle;
  axi_addr_t row;
  axi_addr_t read;
  int unsigned reader;
endclass

// A read or write of a sequence from cycle 8 of an abort on, with the descriptors it may belong to
class bmb_late_request;
  longint unsigned cycle;
  axi_addr_t addr;
  bit write;
  int unsigned beats;
  int seq;
  int owner;
  int oldest_live;
endclass

// A host ABORT seen on APB, or an error response of a descriptor's read or write
class bmb_abort_window;
  int unsigned seq;
  longint unsigned cycle;
  string cause;
  string phase;
  int unsigned candidates[$];
  int first;
  bmb_late_request late[$];
  int unsigned late_reads;
  int unsigned late_beats;
endclass

class bmb_axi_monitor;
  virtual bmb_axi_if vif;
  virtual bmb_apb_if apb;
  bmb_case tc;
  bmb_scoreboard sb;
  // memory as it stands, for the sub-scale of a nibble the engine reads
  bmb_axi_mem mem;

  // Set by the host: CTRL.ENABLE written since reset, and the RING_TAIL it published
  bit enable_written;
  int unsigned published_tail;
  // Set at the end of the run, when no new request may appear
  bit expect_quiet;
  // Rings as the host programmed them after its last restart, and the descriptor at their entry 0
  axi_addr_t ring_base_now;
  axi_addr_t cpl_base_now;
  int unsigned epoch_start;
  // cycle of the last descriptor beat of each descriptor, counted from the first descriptor of the case
  longint unsigned desc_landed[int unsigned];
  // descriptor each fetched ring entry holds, taken at its AR because the host reuses entries
  int unsigned entry_desc[int unsigned];
  // cycle of the AW of each descriptor's completion record
  longint unsigned record_issued[int unsigned];

  // reads
  bmb_axi_burst rd_open[$];
  int unsigned rd_pending[beat_t];
  int unsigned kv_seen[beat_t];
  longint unsigned bt_seen[axi_addr_t];
  longint unsigned r_beats;

  // writes, in AW order until their B, and W beats taken ahead of their AW
  bmb_axi_burst wr_open[$];
  int unsigned wr_pending[beat_t];
  strb_t acked[beat_t];
  data_t w_early_data[$];
  strb_t w_early_strb[$];
  bit w_early_last[$];
  longint unsigned w_early_cycle[$];
  // requests of every sequence while W beats wait for their AW, for a record window that opens
  // at one of those beats
  bmb_late_request early_requests[$];
  // bursts on AW since reset, and those whose first W beat came before the AW
  longint unsigned aw_bursts;
  longint unsigned w_first_bursts;
  int unsigned next_cpl;
  // records issued on AW since the last ring restart, which index them once the completion ring wraps
  int unsigned records_issued;
  // descriptor of each record on AW still waiting for its W beat
  int unsigned record_desc[$];
  // an AR has covered a beat that answers with an error
  bit fault_ar_seen;
  // judged at the end against the appending descriptor's status
  bmb_early_append early_appends[$];

  // attention window
  bit window_open;
  longint unsigned window_first;
  longint unsigned window_last;
  longint unsigned window_beats_before;
  longint unsigned window_beats_through;

  int unsigned reset_cycles;
  bit trace;
  // a W burst has started and its WLAST is not yet taken
  bit w_mid_burst;
  // APB access phase of the last host ABORT since reset, 0 for none
  longint unsigned last_abort;
  // cycles of the last ERR_STATUS clear access, RLAST of a failed read and error B
  longint unsigned last_err_clear;
  longint unsigned last_read_error;
  longint unsigned last_write_error;

  // record checks that wait for the record's data, in AW order
  bmb_record_check record_checks[$];
  // latest descriptor whose output or log-sum-exp beat was written
  int unsigned last_output;

  // host aborts: ABORT_SEQ as last written, the open aborts, and requests per sequence since its last CLEAR
  int unsigned abort_seq_reg;
  bmb_abort_window aborts[$];
  int unsigned seq_reads[int unsigned];
  int unsigned seq_writes[int unsigned];
  int unsigned abort_phases[string];
  longint unsigned tail_written;
  bit abort_delays[longint unsigned];
  int unsigned most_late_reads;
  int unsigned most_late_beats;
  int unsigned error_windows;
  int unsigned error_judged;

  // descriptor queue, from the fetch AR, the last fetch beat and the record's B
  bit queue_check;
  bit queue_known;
  bit fetch_counted[int unsigned];
  int unsigned fetch_beats[int unsigned];
  int unsigned queue_fetched;
  int unsigned queue_landed;
  int unsigned queue_retired;
  int unsigned most_fetched;
  int unsigned most_landed;
  longint unsigned full_cycles;

  // cover points
  cover_events_t events;
  range_t last_append_page;
  longint unsigned last_append_b;
  int unsigned page_issued[axi_addr_t];
  bit app_source_error[int unsigned];
  bit slot_written[int unsigned];
  // FP8 rows part way in: the largest eff so far and the beats landed, by row address
  kv_exp_t row_exp[axi_addr_t];
  int unsigned row_beats[axi_addr_t];
  // D = 128 FP8 page halves: beats requested and landed, the AR cycle of the read under way, and
  // per sequence the latest AR cycle of a K half that has landed whole
  int unsigned half_issued[axi_addr_t];
  int unsigned half_landed[axi_addr_t];
  longint unsigned half_ar[axi_addr_t];
  longint unsigned k_landed_ar[int unsigned];
  // append source beats of FP8 descriptors, and the beats in of each K or V row
  data_t source_data[beat_t];
  int unsigned source_count[axi_addr_t];
  int unsigned fp8_source_rows;
  int unsigned fp8_tie_rows;

  // Sparse phases per sequence since reset: S phases started (by their read of summary page 0),
  // tiles whose attention phase has made its first page read, summary pages requested since the
  // latest S phase began, and sequences no longer followed after an abort or error
  int unsigned s_started[int unsigned];
  bit a_seen[int unsigned][int unsigned];
  int unsigned s_pages[int unsigned];
  bit phase_lost[int unsigned];

  // token rate: first AR and last record B since reset
  longint unsigned first_ar;
  longint unsigned last_record_b;

  function new(virtual bmb_axi_if vif, virtual bmb_apb_if apb, bmb_case tc, bmb_scoreboard sb);
    this.vif = vif;
    this.apb = apb;
    this.tc = tc;
    this.sb = sb;
    trace = $test$plusargs("axi_trace");
    queue_check = $test$plusargs("queue_full");
    restart();
  endfunction

  function void restart();
    enable_written = 0;
    published_tail = 0;
    expect_quiet = 0;
    ring_base_now = tc.ring_base;
    cpl_base_now = tc.cpl_base;
    epoch_start = 0;
    desc_landed.delete();
    entry_desc.delete();
    record_issued.delete();
    record_checks.delete();
    last_output = 0;
    page_issued.delete();
    app_source_error.delete();
    slot_written.delete();
    row_exp.delete();
    row_beats.delete();
    half_issued.delete();
    half_landed.delete();
    half_ar.delete();
    k_landed_ar.delete();
    source_data.delete();
    source_count.delete();
    s_started.delete();
    a_seen.delete();
    s_pages.delete();
    phase_lost.delete();
    first_ar = 0;
    last_record_b = 0;
    rd_open.delete();
    rd_pending.delete();
    kv_seen.delete();
    bt_seen.delete();
    r_beats = 0;
    wr_open.delete();
    wr_pending.delete();
    acked.delete();
    w_early_data.delete();
    w_early_strb.delete();
    w_early_last.delete();
    w_early_cycle.delete();
    early_requests.delete();
    aw_bursts = 0;
    w_first_bursts = 0;
    w_mid_burst = 0;
    next_cpl = 0;
    records_issued = 0;
    record_desc.delete();
    early_appends.delete();
    fault_ar_seen = 0;
    window_open = 0;
    window_first = 0;
    window_last = 0;
    window_beats_before = 0;
    window_beats_through = 0;
    last_append_page = '0;
    last_append_b = 0;
    abort_seq_reg = 0;
    last_abort = 0;
    foreach (aborts[i]) close_abort(i);
    aborts.delete();
    seq_reads.delete();
    seq_writes.delete();
    restart_queue();
    sb.restart();
  endfunction

  // Also called by the host when it moves the rings, with the engine idle
  function void restart_queue();
    queue_known = 1;
    fetch_counted.delete();
    fetch_beats.delete();
    queue_fetched = 0;
    queue_landed = 0;
    queue_retired = 0;
  endfunction

  function void tick(longint unsigned now);
    events = '0;
    if (!vif.rst_n) begin
      // The first cycle of reset still shows the state from before the reset edge
      if (reset_cycles != 0) check_reset_quiet();
      if (reset_cycles == 0 && (rd_open.size() != 0 || wr_open.size() != 0 || w_early_data.size() != 0)) events.reset_in_traffic = 1;
      if (reset_cycles == 0) restart();
      reset_cycles++;
      return;
    end
    reset_cycles = 0;

    if ((vif.arvalid || vif.awvalid || vif.wvalid) && !enable_written)
      bmb_report::fail("AXI request while CTRL.ENABLE has not been written since reset");
    if ((vif.arvalid || vif.awvalid || vif.wvalid) && expect_quiet)
      bmb_report::fail("AXI request after the engine reported IDLE with an empty ring");
    if (!(vif.rready && vif.bready))
      bmb_report::fail($sformatf("RREADY=%0b BREADY=%0b out of reset", vif.rready, vif.bready));

    if (w_mid_burst && !vif.wvalid) bmb_report::fail("WVALID low between the beats of a write burst");
    if (vif.wvalid && vif.wready) w_mid_burst = !vif.wlast;

    if (trace) show(now);
    if (apb.psel && apb.penable && apb.pready && apb.pwrite && !apb.pslverr) take_apb_write(now);
    if (vif.arvalid && vif.arready) take_ar(now);
    if (vif.rvalid && vif.rready) take_r(now);
    if (vif.awvalid && vif.awready) take_aw(now);
    if (vif.wvalid && vif.wready) take_w(now);
    if (vif.bvalid && vif.bready) take_b(now);
    cover_queue();
  endfunction

  // One line per handshake, for debugging a failure
  function void show(longint unsigned now);
    if (vif.arvalid && vif.arready) $display("axi %0d AR id %0d addr %010h len %0d", now, vif.arid, vif.araddr, vif.arlen);
    if (vif.rvalid && vif.rready) $display("axi %0d R id %0d resp %0d last %0b data %064h", now, vif.rid, vif.rresp, vif.rlast, vif.rdata);
    if (vif.awvalid && vif.awready) $display("axi %0d AW id %0d addr %010h len %0d", now, vif.awid, vif.awaddr, vif.awlen);
    if (vif.wvalid && vif.wready) $display("axi %0d W strb %08h last %0b data %064h", now, vif.wstrb, vif.wlast, vif.wdata);
    if (vif.bvalid && vif.bready) $display("axi %0d B id %0d resp %0d", now, vif.bid, vif.bresp);
  endfunction

  // Traffic a host reset action waits for. It is asserted at the edge where this returns 1, so
  // the engine sees it from the next cycle on.
  function bit reset_event(string name, longint unsigned param, longint unsigned now);
    bit sent = 0;
    bit mid = 0;
    if (!vif.rst_n) return 0;
    case (name)
      // descriptor fetch outstanding, with param 1 after its first beat
      "fetch":
        foreach (rd_open[i])
          if (in_ring(rd_open[i].addr) && (param == 0 || rd_open[i].beat != 0)) return 1;
      // a burst part way through its R beats with at least param reads outstanding
      "read": begin
        foreach (rd_open[i]) if (!in_ring(rd_open[i].addr) && rd_open[i].beat != 0) mid = 1;
        return mid && rd_open.size() >= param;
      end
      // a burst part way through its W beats while an earlier one waits for its B, where the
      // bursts still without AW count by their WLAST
      "write": begin
        foreach (wr_open[i]) begin
          if (wr_open[i].data.size() == wr_open[i].len + 1) sent = 1;
          else if (wr_open[i].data.size() != 0) mid = 1;
        end
        foreach (w_early_last[i]) if (w_early_last[i]) sent = 1;
        if (w_early_last.size() != 0 && !w_early_last[$]) mid = 1;
        return sent && mid;
      end
      // an appended row on AW without its B, with param 1 part way through its W beats
      "append":
        foreach (wr_open[i])
          if (tc.slot_owner.exists(wr_open[i].addr >> 5) &&
              (param == 0 || (wr_open[i].data.size() != 0 && wr_open[i].data.size() <= wr_open[i].len))) return 1;
      // param cycles after the access phase of a host ABORT
      "abort": return last_abort != 0 && now >= last_abort + param;
      // setup phase of an access to register param (FFF for any), so reset covers its access phase
      "apb": return apb.psel && !apb.penable && (param == 'hfff || apb.paddr == param[APB_ADDR_W-1:0]);
      // sparse phases of sequence param: a summary read outstanding, a tile between its summary
      // reads and its first page read, and a page read of A(n) outstanding after S(n + 1) began
      "summary": return summary_open(int'(param));
      "between": return between_phases(int'(param));
      "attend": return attend_phase(int'(param));
      default: bmb_report::fail($sformatf("host.txt: unknown reset event %s", name));
    endcase
    return 0;
  endfunction

  // What is in flight when a reset is asserted, for the log
  function string traffic();
    int unsigned fetches = 0;
    int unsigned reads_mid = 0;
    int unsigned writes_mid = 0;
    int unsigned writes_sent = 0;
    string phase = "idle";
    if (apb.psel) phase = apb.penable ? string'("access") : string'("setup");
    foreach (rd_open[i]) begin
      if (in_ring(rd_open[i].addr)) fetches++;
      if (rd_open[i].beat != 0) reads_mid++;
    end
    foreach (wr_open[i]) begin
      if (wr_open[i].data.size() == wr_open[i].len + 1) writes_sent++;
      else if (wr_open[i].data.size() != 0) writes_mid++;
    end
    return $sformatf("%0d reads open (%0d fetches, %0d part way), %0d writes open (%0d part way, %0d waiting for B), %0d W beats ahead of their AW, APB %s",
                     rd_open.size(), fetches, reads_mid, wr_open.size(), writes_mid, writes_sent, w_early_data.size(), phase);
  endfunction

  // Descriptor that the host last posted into a ring entry, -1 when the entry is at or past RING_TAIL.
  // The host keeps at most RING_SIZE - 1 outstanding, so the entries behind the tail hold distinct descriptors.
  function int posted_desc(int unsigned entry);
    int unsigned back = (published_tail - 1 - entry) & (tc.ring_size - 1);
    if (back >= tc.ring_size - 1 || back >= published_tail) return -1;
    return int'(epoch_start + published_tail - 1 - back);
  endfunction

  function bit in_ring(axi_addr_t addr);
    return addr >= tc.ring_base && addr < tc.ring_base + 64 * tc.ring_size;
  endfunction

  function void check_reset_quiet();
    if (apb.pready) bmb_report::fail("PREADY high during reset");
    if (apb.irq) bmb_report::fail("IRQ high during reset");
    if (vif.arvalid || vif.awvalid || vif.wvalid)
      bmb_report::fail($sformatf("AXI valid during reset (AR %0b AW %0b W %0b)", vif.arvalid, vif.awvalid, vif.wvalid));
    if (vif.rready || vif.bready)
      bmb_report::fail($sformatf("RREADY=%0b BREADY=%0b during reset", vif.rready, vif.bready));
  endfunction

  function void check_burst(string kind, axi_addr_t addr, logic [AXI_LEN_W-1:0] len, logic [2:0] size, logic [1:0] burst);
    if (addr[4:0] != 0) bmb_report::fail($sformatf("%s %010h not 32-byte aligned", kind, addr));
    if (len > MAX_BURST_BEATS - 1) bmb_report::fail($sformatf("%s %010h LEN %0d, more than 16 beats", kind, addr, len));
    if (32'(addr[11:0]) + 32 * (32'(len) + 1) > 4096) bmb_report::fail($sformatf("%s %010h LEN %0d crosses a 4 KB boundary", kind, addr, len));
    if (size != AXI_SIZE_32B) bmb_report::fail($sformatf("%s %010h SIZE %0d", kind, addr, size));
    if (burst != AXI_BURST_INCR) bmb_report::fail($sformatf("%s %010h BURST %0d, not INCR", kind, addr, burst));
  endfunction

  function void take_ar(longint unsigned now);
    bmb_axi_burst burst = new(vif.arid, vif.araddr, int'(vif.arlen));
    axi_addr_t start = vif.araddr;
    axi_addr_t stop = vif.araddr + axi_addr_t'(BEAT_BYTES * (int'(vif.arlen) + 1));
    bit kv = 0;

    burst.issued = now;
    if (first_ar == 0) first_ar = now;
    check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
    if (vif.arid >= NUM_RD_IDS) bmb_report::fail($sformatf("ARID %0d outside 0..%0d", vif.arid, NUM_RD_IDS - 1));
    rd_open.push_back(burst);
    if (rd_open.size() > MAX_READS_OUTSTANDING)
      bmb_report::fail($sformatf("%0d reads outstanding after AR %010h", rd_open.size(), start));
    cover_ar(now, start);
    track_phases(start);

    // block tables
    foreach (tc.tables[t]) begin
      if (start >= tc.tables[t].base && start < tc.tables[t].limit && stop > tc.tables[t].limit)
        bmb_report::fail($sformatf("AR %010h LEN %0d reads past the block-table bound %010h", start, vif.arlen, tc.tables[t].limit));
      for (axi_addr_t a = start; a < stop; a += BEAT_BYTES) begin
        if (a >= tc.tables[t].limit && a < tc.tables[t].limit + 4 * BEAT_BYTES && !tc.known_region(a))
          bmb_report::fail($sformatf("AR %010h reads beat %010h at or past the block-table bound %010h", start, a, tc.tables[t].limit));
      end
    end

    // descriptor ring, every entry the burst touches
    if (in_desc_ring(start)) begin
      for (axi_addr_t a = start; a < stop; a += BEAT_BYTES) begin
        int unsigned entry = int'((a - ring_base_now) >> 6);
        int desc;
        if (a >= tc.ring_base + 64 * tc.ring_size) begin
          bmb_report::fail($sformatf("descriptor read AR %010h LEN %0d runs past the end of the ring", start, vif.arlen));
          break;
        end
        desc = posted_desc(entry);
        if (desc < 0)
          bmb_report::fail($sformatf("descriptor read of ring entry %0d, RING_TAIL is %0d", entry, published_tail & (tc.ring_size - 1)));
        else entry_desc[entry] = desc;
        if (desc >= 0 && !fetch_counted.exists(desc)) count_fetch(desc, start);
      end
    end

    for (axi_addr_t a = start; a < stop; a += BEAT_BYTES) begin
      beat_t b = a[AXI_ADDR_W-1:5];
      axi_addr_t table_base;
      if (tc.walk_table_of(a, table_base)) bt_seen[table_base] = (bt_seen.exists(table_base) ? bt_seen[table_base] : 0) + 1;
      rd_pending[b] = (rd_pending.exists(b) ? rd_pending[b] : 0) + 1;
      if (tc.read_fault_resp.exists(b)) fault_ar_seen = 1;
      if (wr_pending.exists(b))
        bmb_report::fail($sformatf("DR-1: AR %010h reads beat %010h while a write to it waits for its B", start, a));
      if (tc.unread_owner(a) >= 0)
        bmb_report::fail($sformatf("AR %010h reads beat %010h of malformed descriptor %0d", start, a, tc.unread_owner(a)));
      if (tc.forbidden_beat(a) && !tc.kv_max.exists(b) && !tc.host_structure(a))
        bmb_report::fail($sformatf("AR %010h reads beat %010h of a page whose block-table entry is out of range", start, a));

      // KV pool: every listed beat at most as often as the tiles of its descriptors need, nothing else
      if (tc.kv_max.exists(b)) begin
        kv = 1;
        fp8_half_requested(a, now);
        kv_seen[b] = (kv_seen.exists(b) ? kv_seen[b] : 0) + 1;
        if (kv_seen[b] > tc.kv_max[b])
          bmb_report::fail($sformatf("KV-pool beat %010h read %0d times, at most %0d allowed (AR %010h)", a, kv_seen[b], tc.kv_max[b], start));
      end else if (tc.in_pool(a)) begin
        bmb_report::fail($sformatf("AR %010h reads KV-pool beat %010h that no tile or append needs", start, a));
      end
    end

    check_abort_read(now, burst);

    begin
      axi_addr_t page;
      if (kv && !tc.sum_beat.exists(start[AXI_ADDR_W-1:5]) && tc.page_of(start, page)) page_issued[page] = (page_issued.exists(page) ? page_issued[page] : 0) + int'(vif.arlen) + 1;
    end
    if (kv && !window_open) begin
      window_open = 1;
      window_first = now;
      window_beats_before = r_beats;
    end
  endfunction

  function void take_r(longint unsigned now);
    bmb_axi_burst burst = null;
    axi_addr_t a;
    beat_t b;
    int index = -1;

    foreach (rd_open[i]) begin
      if (rd_open[i].id == vif.rid) begin
        burst = rd_open[i];
        index = i;
        break;
      end
    end
    if (burst == null) begin
      bmb_report::fail($sformatf("R beat with RID %0d, which has no burst outstanding", vif.rid));
      return;
    end

    // An older burst still open means this one overtook it
    if (index != 0) events.r_out_of_order = 1;
    foreach (rd_open[i]) if (i != index && rd_open[i].beat != 0) events.r_interleaved = 1;
    if (rd_open.size() == NUM_RD_IDS) events.r_taken_at_full_load = 1;

    a = burst.beat_addr(burst.beat);
    b = a[AXI_ADDR_W-1:5];
    if (vif.rresp != AXI_RESP_OKAY) cover_read_error(a, index);
    else if (tc.app_source_desc(a) >= 0) cover_fp8_append(a, vif.rdata);
    if (in_desc_ring(a)) begin
      int unsigned entry = int'((a - ring_base_now) >> 6);
      // A fetch error discards entries that never get a record, so the count stops until the rings restart
      if (vif.rresp != AXI_RESP_OKAY) queue_known = 0;
      else if (entry_desc.exists(entry)) begin
        desc_landed[entry_desc[entry]] = now;
        count_landing(entry_desc[entry]);
      end
    end
    if (vif.rlast != (burst.beat == burst.len)) bmb_report::fail($sformatf("RLAST %0b on beat %0d of a %0d-beat burst", vif.rlast, burst.beat, burst.len + 1));
    r_beats++;
    if (rd_pending[b] == 1) rd_pending.delete(b);
    else rd_pending[b]--;
    if (tc.kv_max.exists(b)) begin
      window_last = now;
      window_beats_through = r_beats;
      cover_fp8_beat(a, vif.rdata, vif.rresp == AXI_RESP_OKAY);
      if (vif.rresp == AXI_RESP_OKAY) cover_int4_beat(a, vif.rdata);
    end
    if (vif.rresp != AXI_RESP_OKAY) burst.failed = 1;
    burst.beat++;
    if (burst.beat > burst.len) begin
      if (burst.failed) begin
        open_error_window(now, "READ_ERROR", burst, 0);
        last_read_error = now;
      end
      rd_open.delete(index);
    end
  endfunction

  function void take_aw(longint unsigned now);
    bmb_axi_burst burst = new(vif.awid, vif.awaddr, int'(vif.awlen));
    axi_addr_t start = vif.awaddr;

    burst.issued = now;
    aw_bursts++;
    if (w_early_data.size() != 0) w_first_bursts++;
    check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
    if (vif.awid != 0) bmb_report::fail($sformatf("AWID %0d, writes use ID 0", vif.awid));
    for (int unsigned n = 0; n <= burst.len; n++) begin
      axi_addr_t a = burst.beat_addr(n);
      beat_t b = a[AXI_ADDR_W-1:5];
      if (rd_pending.exists(b))
        bmb_report::fail($sformatf("write-after-read: AW %010h writes beat %010h while a read of it is outstanding", start, a));
      if (tc.forbidden_beat(a) && !tc.in_pool(a) && !tc.expect_mask.exists(b) && !tc.cond_mask.exists(b) && !tc.may_mask.exists(b))
        bmb_report::fail($sformatf("AW %010h writes beat %010h of a page whose block-table entry is out of range", start, a));
      wr_pending[b] = (wr_pending.exists(b) ? wr_pending[b] : 0) + 1;
      if (tc.page_opener.exists(b)) events.append_new_page = 1;
      if (tc.slot_owner.exists(b) && tc.sole_owner(1, a) >= 0) check_append_order(now, a, tc.sole_owner(1, a));
      if (tc.slot_owner.exists(b)) slot_written[tc.slot_owner[b]] = 1;
    end
    if (in_record_ring(start)) begin
      record_issued[epoch_start + records_issued] = now;
      record_desc.push_back(epoch_start + records_issued);
      check_record_order(epoch_start + records_issued);
      records_issued++;
    end else begin
      check_abort_write(now, burst);
    end
    wr_open.push_back(burst);

    // W beats that came ahead of their address
    while (w_early_data.size() != 0 && place_w(w_early_data[0], w_early_strb[0], w_early_last[0], w_early_cycle[0])) begin
      void'(w_early_data.pop_front());
      void'(w_early_strb.pop_front());
      void'(w_early_last.pop_front());
      void'(w_early_cycle.pop_front());
    end
    if (w_early_data.size() == 0) early_requests.delete();
  endfunction

  // An append write goes out only after every page read of the earlier queued descriptors of its
  // sequence has returned. A beat that no descriptor from this one on reads is an earlier one's read.
  function void check_append_order(longint unsigned now, axi_addr_t row, int unsigned k);
    foreach (rd_open[i]) begin
      for (int unsigned n = rd_open[i].beat; n <= rd_open[i].len; n++) begin
        beat_t b = rd_open[i].beat_addr(n) >> 5;
        if (tc.kv_max.exists(b) && tc.read_seq[b] == tc.desc_seq[k] && tc.read_last_desc[b] < k) begin
          bmb_early_append early = new();
          early.desc = k;
          early.cycle = now;
          early.row = row;
          early.read = rd_open[i].beat_addr(n);
          early.reader = tc.read_last_desc[b];
          early_appends.push_back(early);
          return;
        end
      end
    end
  endfunction

  // AXI4 lets W run ahead of AW. Such a beat waits here until its AW names its address, and
  // keeps the cycle it was taken in for the checks that time the write by its data.
  function void take_w(longint unsigned now);
    if (w_early_data.size() != 0 || !place_w(vif.wdata, vif.wstrb, vif.wlast, now)) begin
      w_early_data.push_back(vif.wdata);
      w_early_strb.push_back(vif.wstrb);
      w_early_last.push_back(vif.wlast);
      w_early_cycle.push_back(now);
    end
  endfunction

  // On a beat that two descriptors write, the strobes or the data of a lane where their values differ
  // tell the two apart. A beat that matches both is taken as the earlier one's while the order allows it.
  function int unsigned output_writer(beat_t b, data_t data, strb_t strb);
    int unsigned later = tc.output_owner[b];
    int unsigned earlier;
    strb_t earlier_bytes;
    strb_t later_bytes;
    if (!tc.output_earlier.exists(b)) return later;
    earlier = tc.output_earlier[b];
    earlier_bytes = tc.desc_regions[earlier].bytes.exists(b) ? tc.desc_regions[earlier].bytes[b] : '0;
    later_bytes = tc.desc_regions[later].bytes.exists(b) ? tc.desc_regions[later].bytes[b] : '0;
    if ((strb & ~later_bytes) != 0) return earlier;
    if ((strb & ~earlier_bytes) != 0) return later;
    if (tc.prior_mask.exists(b)) begin
      for (int i = 0; i < AXI_STRB_W; i++) begin
        if (!strb[i] || !tc.prior_mask[b][i] || tc.prior_data[b][8*i+:8] == tc.expect_data[b][8*i+:8]) continue;
        return data[8*i+:8] == tc.prior_data[b][8*i+:8] ? earlier : later;
      end
    end
    return earlier >= last_output ? earlier : later;
  endfunction

  // Gives a W beat taken in cycle w_cycle to the oldest burst still short of data, 0 when there is none yet
  function bit place_w(data_t data, strb_t strb, bit last, longint unsigned w_cycle);
    bmb_axi_burst burst = null;
    axi_addr_t a;
    foreach (wr_open[i]) begin
      if (wr_open[i].data.size() <= wr_open[i].len) begin
        burst = wr_open[i];
        break;
      end
    end
    if (burst == null) return 0;

    a = burst.beat_addr(burst.data.size());
    if (last != (burst.data.size() == burst.len))
      bmb_report::fail($sformatf("WLAST %0b on beat %0d of the %0d-beat burst at %010h", last, burst.data.size(), burst.len + 1, burst.addr));
    burst.data.push_back(data);
    burst.strb.push_back(strb);

    // outputs in descriptor order
    if (tc.output_owner.exists(a[AXI_ADDR_W-1:5])) begin
      int unsigned owner = output_writer(a[AXI_ADDR_W-1:5], data, strb);
      if (owner < last_output)
        bmb_report::fail($sformatf("output beat %010h of descriptor %0d written after outputs of descriptor %0d", a, owner, last_output));
      last_output = owner;
    end

    // completion records in ring order, one full beat each
    if (in_record_ring(a)) begin
      int unsigned index = int'((a - cpl_base_now) >> 5);
      if (index != next_cpl) bmb_report::fail($sformatf("completion record written to entry %0d, expected entry %0d", index, next_cpl));
      if (burst.len != 0 || strb != '1) bmb_report::fail($sformatf("completion record %0d not a single full-strobe beat", index));
      next_cpl = (next_cpl + 1) & (tc.cpl_size - 1);
      finish_record_order(data[23:16]);
      if (record_desc.size() != 0) begin
        int unsigned k = record_desc.pop_front();
        if (data[23:16] == CPL_OK) cover_sparse_record(k);
        if (data[23:16] inside {CPL_PAGE_RANGE, CPL_PAGE_ALIAS}) open_record_window(k, data[23:16], w_cycle);
      end
    end

    for (int lane = 0; lane < AXI_STRB_W / 4; lane++)
      if (strb[4*lane+:4] == 4'hf && data[32*lane+:32] == LSE_EMPTY && tc.in_lse(a + axi_addr_t'(4 * lane)))
        events.lse_empty_row = 1;

    sb.check_beat(a, data, strb);
    return 1;
  endfunction

  // A record goes out only after every write of its descriptor has its B. Which writes those are
  // depends on the status, and a shared scale beat may hold a later descriptor's write, so the
  // verdict waits for the record's data, when the strobes of every earlier write are known.
  function void check_record_order(int unsigned index);
    bmb_record_check check = new();
    check.index = index;

    // a read that only this or an earlier descriptor can have issued must have returned
    foreach (rd_open[i]) begin
      beat_t b = rd_open[i].addr >> 5;
      if (tc.read_last_desc.exists(b) && tc.read_last_desc[b] <= index)
        bmb_report::fail($sformatf("completion record %0d issued while the read at %010h of descriptor %0d or earlier is outstanding",
                                   index, rd_open[i].addr, tc.read_last_desc[b]));
    end

    if (tc.desc_writes.exists(index)) begin
      foreach (tc.desc_writes[index].bytes[b]) begin
        strb_t have = acked.exists(b) ? acked[b] : '0;
        if ((tc.desc_writes[index].bytes[b] & ~have) != 0) check.lack = 1;
      end
    end
    if (tc.desc_regions.exists(index)) begin
      foreach (wr_open[i]) begin
        for (int unsigned n = 0; n <= wr_open[i].len; n++) begin
          beat_t b = wr_open[i].beat_addr(n) >> 5;
          if (tc.desc_regions[index].bytes.exists(b)) begin
            check.open.push_back(wr_open[i]);
            break;
          end
        end
      end
    end
    record_checks.push_back(check);
  endfunction

  function void finish_record_order(int unsigned status);
    bmb_record_check check;
    if (record_checks.size() == 0) return;
    check = record_checks.pop_front();
    foreach (check.open[i]) begin
      for (int unsigned n = 0; n < check.open[i].strb.size(); n++) begin
        beat_t b = check.open[i].beat_addr(n) >> 5;
        // a byte that a later descriptor writes again can be that descriptor's write
        strb_t own = tc.desc_regions[check.index].bytes.exists(b) ? tc.desc_regions[check.index].bytes[b] : '0;
        if (tc.prior_mask.exists(b)) own &= ~tc.prior_mask[b];
        if ((own & check.open[i].strb[n]) != 0)
          bmb_report::fail($sformatf("completion record %0d written while its write to beat %010h waited for its B",
                                     check.index, {b, 5'b0}));
      end
    end
    if (check.lack && status == CPL_OK)
      bmb_report::fail($sformatf("completion record %0d with status OK written before the B of all its writes", check.index));
    if (tc.desc_regions.exists(check.index) && app_source_error.exists(check.index) && !slot_written.exists(check.index))
      events.withdrawn_append = 1;
  endfunction

  // Host aborts

  // ABORT_SEQ as last written, and an ABORT or CLEAR that took effect. A write with both bits set changes nothing.
  function void take_apb_write(longint unsigned now);
    if (apb.paddr == REG_RING_TAIL) tail_written = now;
    if (apb.paddr == REG_ERR_STATUS && apb.pwdata[ERR_VALID]) last_err_clear = now;
    if (apb.paddr == REG_ABORT_SEQ) abort_seq_reg = apb.pwdata[15:0];
    if (apb.paddr != REG_ABORT_CTRL) return;
    if (apb.pwdata[ABORT_BIT] && !apb.pwdata[CLEAR_BIT]) begin
      last_abort = now;
      phase_abort(abort_seq_reg);
      open_abort(now);
    end
    if (apb.pwdata[CLEAR_BIT] && !apb.pwdata[ABORT_BIT]) begin
      foreach (aborts[i]) if (aborts[i].seq == abort_seq_reg) close_abort(i);
      aborts = aborts.find(w) with (w.seq != abort_seq_reg);
      seq_reads.delete(abort_seq_reg);
      seq_writes.delete(abort_seq_reg);
    end
  endfunction

  // How far the sequence had come when the host aborted it, for the summary at the end
  function void open_abort(longint unsigned now);
    bmb_abort_window window;
    int unsigned seq = abort_seq_reg;
    bit busy = 0;
    foreach (aborts[i]) if (aborts[i].seq == seq) return;
    foreach (rd_open[i]) if (read_seq_of(rd_open[i].addr) == int'(seq)) busy = 1;
    foreach (wr_open[i]) if (write_seq_of(wr_open[i].addr) == int'(seq)) busy = 1;
    window = new();
    window.seq = seq;
    window.cycle = now;
    window.cause = "ABORT";
    window.first = 0;
    abort_delays[now - tail_written] = 1;
    if (!seq_reads.exists(seq)) window.phase = "before its first read";
    else if (!seq_writes.exists(seq)) window.phase = "while reading";
    else if (busy) window.phase = "while writing";
    else window.phase = "with nothing outstanding";
    aborts.push_back(window);
  endfunction

  function void close_abort(int index);
    bmb_abort_window window = aborts[index];
    if (window.cause != "ABORT") begin
      close_error_window(window);
      return;
    end
    abort_phases[window.phase] = (abort_phases.exists(window.phase) ? abort_phases[window.phase] : 0) + 1;
    if (window.late_reads > most_late_reads) most_late_reads = window.late_reads;
    if (window.late_beats > most_late_beats) most_late_beats = window.late_beats;
    if (trace)
      $display("abort of sequence %0d at cycle %0d %s, %0d reads and %0d write beats after it reached the request paths",
               window.seq, window.cycle, window.phase, window.late_reads, window.late_beats);
  endfunction

  // Completion-record entries of the current ring, which starts at cpl_base_now after a restart
  function bit in_desc_ring(axi_addr_t addr);
    return addr >= ring_base_now && addr < tc.ring_base + 64 * tc.ring_size;
  endfunction

  function bit in_record_ring(axi_addr_t addr);
    return addr >= cpl_base_now && addr < tc.cpl_base + 32 * tc.cpl_size;
  endfunction

  function int read_seq_of(axi_addr_t addr);
    beat_t b = addr[AXI_ADDR_W-1:5];
    return tc.read_seq.exists(b) ? int'(tc.read_seq[b]) : -1;
  endfunction

  function int write_seq_of(axi_addr_t addr);
    beat_t b = addr[AXI_ADDR_W-1:5];
    return tc.write_seq.exists(b) ? int'(tc.write_seq[b]) : -1;
  endfunction

  // Cycle in which a descriptor and every one before it in the ring had arrived, 0 while one has not
  function longint unsigned fetched_at(int unsigned index);
    longint unsigned last = 0;
    for (int unsigned j = epoch_start; j <= index; j++) begin
      if (!desc_landed.exists(j)) return 0;
      if (desc_landed[j] > last) last = desc_landed[j];
    end
    return last;
  endfunction

  // A descriptor fetched in the cycle of its sequence's ABORT or later reads and writes nothing
  function void check_fetched_after(int unsigned index, axi_addr_t addr, string kind);
    longint unsigned fetched;
    if (index < epoch_start) return;
    fetched = fetched_at(index);
    if (fetched == 0) return;
    foreach (aborts[i]) begin
      if (aborts[i].seq == tc.desc_seq[index] && fetched >= aborts[i].cycle)
        bmb_report::fail($sformatf("%s %010h of descriptor %0d, fetched at cycle %0d after the ABORT of sequence %0d at cycle %0d",
                                   kind, addr, index, fetched, aborts[i].seq, aborts[i].cycle));
    end
  endfunction

  function void check_abort_read(longint unsigned now, bmb_axi_burst burst);
    int seq = read_seq_of(burst.addr);
    beat_t b = burst.addr[AXI_ADDR_W-1:5];
    if (seq < 0) return;
    seq_reads[seq] = (seq_reads.exists(seq) ? seq_reads[seq] : 0) + 1;
    if (tc.read_desc.exists(b)) check_fetched_after(tc.read_desc[b], burst.addr, "AR");
    note_late(now, burst, 0, seq, burst_owner(0, burst));
  endfunction

  function void check_abort_write(longint unsigned now, bmb_axi_burst burst);
    int seq = write_seq_of(burst.addr);
    beat_t b = burst.addr[AXI_ADDR_W-1:5];
    if (seq < 0) return;
    seq_writes[seq] = (seq_writes.exists(seq) ? seq_writes[seq] : 0) + 1;
    if (tc.output_owner.exists(b)) check_fetched_after(tc.output_owner[b], burst.addr, "AW");
    note_late(now, burst, 1, seq, burst_owner(1, burst));
  endfunction

  // The descriptor that alone reads or writes every beat of a burst, -1 when the burst belongs to the sequence
  function int burst_owner(bit write, bmb_axi_burst burst);
    int owner = tc.sole_owner(write, burst.addr);
    for (int unsigned n = 1; n <= burst.len; n++) if (tc.sole_owner(write, burst.beat_addr(n)) != owner) return -1;
    return owner;
  endfunction

  // A descriptor is in flight from the cycle it has been fetched until the AW of its record
  function bit in_flight(int unsigned index, longint unsigned cycle);
    longint unsigned fetched;
    if (tc.desc_malformed.exists(index) && tc.desc_malformed[index]) return 0;
    fetched = fetched_at(index);
    if (fetched == 0 || fetched > cycle) return 0;
    return !(record_issued.exists(index) && record_issued[index] <= cycle);
  endfunction

  function int oldest_in_flight(int unsigned seq, longint unsigned cycle);
    for (int unsigned i = epoch_start; i < tc.ndesc; i++)
      if (tc.desc_seq[i] == seq && in_flight(i, cycle)) return int'(i);
    return -1;
  endfunction

  // Requests of an aborted sequence from cycle 8 of the abort on
  function void note_late(longint unsigned now, bmb_axi_burst burst, bit write, int seq, int owner);
    if (w_early_data.size() != 0) early_requests.push_back(late_request(now, burst.addr, write, burst.len + 1, seq, owner));
    foreach (aborts[i]) begin
      bmb_late_request request;
      if (aborts[i].seq != seq || now < aborts[i].cycle + ABORT_REACH_CYCLES) continue;
      request = late_request(now, burst.addr, write, burst.len + 1, seq, owner);
      if (aborts[i].cause == "ABORT") begin
        judge_late(aborts[i], request);
      end else begin
        aborts[i].late.push_back(request);
      end
    end
  endfunction

  function bmb_late_request late_request(longint unsigned cycle, axi_addr_t addr, bit write, int unsigned beats, int seq, int owner);
    bmb_late_request request = new();
    request.cycle = cycle;
    request.addr = addr;
    request.write = write;
    request.beats = beats;
    request.seq = seq;
    request.owner = owner;
    request.oldest_live = owner >= 0 ? owner : oldest_in_flight(seq, cycle);
    return request;
  endfunction

  // The second read of a block-table line on two 4 KB pages counts as requested with the first
  function int unsigned late_read_limit();
    return READ_ADDRESS_QUEUE + READ_REQUESTERS + 1;
  endfunction

  // Write buffer, one output burst and one append row of the widest head the sequence uses
  function int unsigned late_beat_limit(int unsigned seq);
    int unsigned row_beats = 0;
    foreach (tc.desc_seq[k])
      if (tc.desc_seq[k] == seq && tc.desc_dim.exists(k) && tc.desc_dim[k] / BEAT_BYTES > row_beats) row_beats = tc.desc_dim[k] / BEAT_BYTES;
    return WRITE_BUFFER_BEATS + MAX_BURST_BEATS + row_beats;
  endfunction

  function void judge_late(bmb_abort_window window, bmb_late_request request);
    string scope = window.cause == "ABORT" ? "" : $sformatf(" (descriptor %0d on)", window.first);
    if (window.cause != "ABORT" && request.oldest_live < window.first) return;
    if (!request.write) begin
      window.late_reads++;
      if (window.late_reads > late_read_limit())
        bmb_report::fail($sformatf("AR %010h at cycle %0d is read %0d of sequence %0d%s from cycle %0d after its %s at cycle %0d, Interface, Abort latency allows %0d",
                                   request.addr, request.cycle, window.late_reads, window.seq, scope, ABORT_REACH_CYCLES, window.cause,
                                   window.cycle, late_read_limit()));
    end else begin
      window.late_beats += request.beats;
      if (window.late_beats > late_beat_limit(window.seq))
        bmb_report::fail($sformatf("AW %010h at cycle %0d takes sequence %0d%s to %0d write beats from cycle %0d after its %s at cycle %0d, Interface, Abort latency allows %0d",
                                   request.addr, request.cycle, window.seq, scope, window.late_beats, ABORT_REACH_CYCLES, window.cause,
                                   window.cycle, late_beat_limit(window.seq)));
    end
  endfunction

  // Cycle 0 of an error is the RLAST of the failing read or its B. The descriptor it names is
  // one of those that could have issued the burst, so the check starts from the latest of them
  // that did not complete OK, which never counts a request of a descriptor the error left alone.
  function void open_error_window(longint unsigned now, string cause, bmb_axi_burst burst, bit write);
    bmb_abort_window window;
    int seq = write ? write_seq_of(burst.addr) : read_seq_of(burst.addr);
    int owner = burst_owner(write, burst);
    if (seq < 0) return;
    window = new();
    window.seq = seq;
    window.cycle = now;
    window.cause = cause;
    window.phase = "";
    window.first = -1;
    phase_abort(seq);
    if (owner >= 0) window.candidates.push_back(owner);
    else for (int unsigned i = epoch_start; i < tc.ndesc; i++) if (tc.desc_seq[i] == seq && in_flight(i, burst.issued)) window.candidates.push_back(i);
    aborts.push_back(window);
    error_windows++;
  endfunction

  // PAGE_RANGE and PAGE_ALIAS have their cycle 0 inside the engine, before the record that carries
  // them, so the W beat of that record stands in for it. This bounds what the later descriptors of
  // the sequence still request, not the failing descriptor itself, which has finished by then.
  function void open_record_window(int unsigned index, int unsigned status, longint unsigned w_cycle);
    bmb_abort_window window = new();
    window.seq = tc.desc_seq[index];
    window.cycle = w_cycle;
    window.cause = status == CPL_PAGE_RANGE ? "PAGE_RANGE record" : "PAGE_ALIAS record";
    window.phase = "";
    phase_abort(window.seq);
    window.first = -1;
    window.candidates.push_back(index);

    // A record whose W beat ran ahead of its AW opens the window only now, so the requests
    // made since cycle 8 of that beat are counted here
    foreach (early_requests[i]) begin
      bmb_late_request early = early_requests[i];
      if (early.seq != int'(window.seq) || early.cycle < window.cycle + ABORT_REACH_CYCLES) continue;
      window.late.push_back(late_request(early.cycle, early.addr, early.write, early.beats, early.seq, early.owner));
    end
    aborts.push_back(window);
    error_windows++;
  endfunction

  function void close_error_window(bmb_abort_window window);
    foreach (window.candidates[i]) begin
      int unsigned k = window.candidates[i];
      if (tc.final_status.exists(k) && tc.final_status[k] == CPL_OK) continue;
      if (int'(k) > window.first) window.first = int'(k);
    end
    if (window.first < 0) return;
    error_judged++;
    foreach (window.late[i]) judge_late(window, window.late[i]);
    if (window.late_reads > most_late_reads) most_late_reads = window.late_reads;
    if (window.late_beats > most_late_beats) most_late_beats = window.late_beats;
    if (trace)
      $display("%s of sequence %0d at cycle %0d, descriptor %0d on, %0d reads and %0d write beats from cycle %0d",
               window.cause, window.seq, window.cycle, window.first, window.late_reads, window.late_beats, ABORT_REACH_CYCLES);
  endfunction

  // Where the aborts fell, counted from the last RING_TAIL write, and the most any of them let through
  function string abort_summary();
    string text = "";
    int unsigned total = 0;
    longint unsigned last = 0;
    longint unsigned gap = 0;
    bit any = 0;
    foreach (aborts[i]) close_abort(i);
    aborts.delete();
    foreach (abort_phases[phase]) begin
      if (text != "") text = {text, ", "};
      text = {text, $sformatf("%0d %s", abort_phases[phase], phase)};
      total += abort_phases[phase];
    end
    foreach (abort_delays[delay]) begin
      if (any && delay - last > gap) gap = delay - last;
      last = delay;
      any = 1;
    end
    return $sformatf("%0d (%s), %0d delays after RING_TAIL up to %0d cycles with gaps of at most %0d, %0d error responses (%0d judged), at most %0d reads and %0d write beats from cycle %0d",
                     total, text, abort_delays.size(), last, gap, error_windows, error_judged, most_late_reads, most_late_beats, ABORT_REACH_CYCLES);
  endfunction

  // Host abort or error response: reads of that sequence in flight, and pages it has only partly requested
  function void cover_abort(int seq);
    if (seq < 0) return;
    foreach (rd_open[i]) if (tc.page_seq(rd_open[i].addr) == seq) events.abort_reads_in_flight = 1;
    foreach (page_issued[page]) begin
      int unsigned beats = tc.page_bytes[page] >> 5;
      if (tc.page_owner[page] == seq && page_issued[page] % beats != 0) events.cancelled_slot = 1;
    end
  endfunction

  function void cover_read_error(axi_addr_t addr, int index);
    int owner = tc.app_source_desc(addr);
    int seq = tc.page_seq(addr);
    if (owner >= 0) begin
      app_source_error[owner] = 1;
      seq = int'(tc.desc_seq[owner]);
    end
    cover_abort(seq);
  endfunction

  function void take_b(longint unsigned now);
    bmb_axi_burst burst = null;
    int index = -1;
    foreach (wr_open[i]) begin
      if (wr_open[i].id == vif.bid) begin
        burst = wr_open[i];
        index = i;
        break;
      end
    end
    if (burst == null) begin
      bmb_report::fail($sformatf("B with BID %0d, which has no write outstanding", vif.bid));
      return;
    end
    if (burst.data.size() != burst.len + 1) bmb_report::fail($sformatf("B for the burst at %010h before its last W beat", burst.addr));
    if (vif.bresp != AXI_RESP_OKAY && !in_record_ring(burst.addr)) begin
      open_error_window(now, "WRITE_ERROR", burst, 1);
      last_write_error = now;
    end
    if (in_record_ring(burst.addr)) begin
      queue_retired++;
      last_record_b = now;
    end
    for (int unsigned n = 0; n <= burst.len; n++) begin
      beat_t b = burst.beat_addr(n) >> 5;
      acked[b] = (acked.exists(b) ? acked[b] : '0) | burst.strb[n];
      if (tc.append_page.exists(b)) begin
        last_append_page = tc.append_page[b];
        last_append_b = now;
      end
      if (wr_pending[b] == 1) wr_pending.delete(b);
      else wr_pending[b]--;
    end
    wr_open.delete(index);
  endfunction

  // Descriptor queue

  // A fetch AR while 16 descriptors wait for the B of their record is one too many. A B taken in the
  // same cycle does not count, because AXI allows no path from BVALID to ARVALID.
  function void count_fetch(int unsigned desc, axi_addr_t addr);
    int unsigned held;
    fetch_counted[desc] = 1;
    queue_fetched++;
    if (!queue_known) return;
    held = queue_fetched - queue_retired;
    if (held > most_fetched) most_fetched = held;
    if (queue_check && held > DESC_QUEUE_DEPTH)
      bmb_report::fail($sformatf("fetch AR %010h of descriptor %0d makes %0d descriptors fetched without the B of their record, at most %0d may be queued",
                                 addr, desc, held, DESC_QUEUE_DEPTH));
  endfunction

  function void count_landing(int unsigned desc);
    fetch_beats[desc] = (fetch_beats.exists(desc) ? fetch_beats[desc] : 0) + 1;
    if (fetch_beats[desc] == DESC_BYTES / BEAT_BYTES) queue_landed++;
  endfunction

  // Descriptors whose fetch has landed and whose record has no B yet, after this cycle's B
  function void cover_queue();
    int unsigned held;
    if (!queue_known || queue_landed < queue_retired) return;
    held = queue_landed - queue_retired;
    if (held > most_landed) most_landed = held;
    if (held >= DESC_QUEUE_DEPTH) begin
      events.desc_queue_full = 1;
      full_cycles++;
    end
  endfunction

  function string queue_summary();
    return $sformatf("descriptor queue: at most %0d fetched and %0d landed without the B of their record, %0d cycles with %0d landed",
                     most_fetched, most_landed, full_cycles, DESC_QUEUE_DEPTH);
  endfunction

  // Read-side cover points of one AR
  function void cover_ar(longint unsigned now, axi_addr_t start);
    logic [NUM_RD_IDS-1:0] busy = '0;
    foreach (rd_open[i]) busy[rd_open[i].id] = 1'b1;
    if (&busy) events.all_ids_busy = 1;

    // A read of the page an append has just finished, which it had to wait for
    if (last_append_b != 0 && now - last_append_b <= APPEND_READ_WINDOW &&
        start >= last_append_page.base && start < last_append_page.limit)
      events.read_after_append = 1;

    // Page read of a one-page descriptor before the record of the one-page descriptor ahead of it
    foreach (tc.single_page[k]) begin
      if (k != 0 && tc.single_page.exists(k - 1) && next_cpl < k &&
          start >= tc.single_page[k].base && start < tc.single_page[k].limit)
        events.one_page_back_to_back = 1;
    end
  endfunction

  // Sparse phases

  function void track_phases(axi_addr_t start);
    if (tc.sum_page_seq.exists(start)) begin
      int unsigned seq = tc.sum_page_seq[start];
      if (tc.sum_first_seq.exists(start)) start_scoring(seq);
      else s_pages[seq] = (s_pages.exists(seq) ? s_pages[seq] : 0) + 1;
      return;
    end

    // The read marks the earliest tile still waiting with this first page. A page read that
    // belongs to another phase can only mark a tile early.
    foreach (tc.sparse_tiles[seq]) begin
      int unsigned started = s_started.exists(seq) ? s_started[seq] : 0;
      for (int unsigned i = 0; i < started && i < tc.sparse_tiles[seq].size(); i++) begin
        if (tc.sparse_tiles[seq][i].first != start || attended(seq, i)) continue;
        a_seen[seq][i] = 1;
        break;
      end
    end
  endfunction

  function bit attended(int unsigned seq, int unsigned i);
    return a_seen.exists(seq) && a_seen[seq].exists(i);
  endfunction

  // First page read of tile i that no append of the case can hold back, so it goes out in program order
  function bit in_order(int unsigned seq, int unsigned i);
    return tc.sparse_tiles[seq][i].first != 0 && !tc.sparse_tiles[seq][i].parks;
  endfunction

  // A read of summary page 0 starts the S phase of the sequence's next tile with candidates.
  // Program order puts S(n) after A(n - 2) and, for the first tile of a descriptor, after the
  // last A of the descriptor before it on the sequence.
  function void start_scoring(int unsigned seq);
    int unsigned n = s_started.exists(seq) ? s_started[seq] : 0;
    s_started[seq] = n + 1;
    s_pages[seq] = 1;
    if (phase_lost.exists(seq) || tc.seq_uncertain.exists(seq) || !tc.sparse_tiles.exists(seq) || n >= tc.sparse_tiles[seq].size())
      return;
    if (n >= 2 && in_order(seq, n - 2) && !attended(seq, n - 2))
      bmb_report::fail($sformatf("summary read of tile %0d of descriptor %0d before the first page read of tile %0d of descriptor %0d, two S phases earlier",
                                 tc.sparse_tiles[seq][n].tile, tc.sparse_tiles[seq][n].desc, tc.sparse_tiles[seq][n - 2].tile,
                                 tc.sparse_tiles[seq][n - 2].desc));
    if (n >= 1 && in_order(seq, n - 1) && !attended(seq, n - 1)) begin
      if (tc.sparse_tiles[seq][n].desc != tc.sparse_tiles[seq][n - 1].desc)
        bmb_report::fail($sformatf("TOPK-1: summary read of descriptor %0d before the first page read of tile %0d of descriptor %0d, an earlier descriptor of sequence %0d",
                                   tc.sparse_tiles[seq][n].desc, tc.sparse_tiles[seq][n - 1].tile, tc.sparse_tiles[seq][n - 1].desc, seq));
      else events.sparse_s_hoisted = 1;
    end
  endfunction

  // An abort or error of a sequence with an S phase done or running whose A phase has made no read
  function void phase_abort(int unsigned seq);
    int unsigned started = s_started.exists(seq) ? s_started[seq] : 0;
    if (phase_lost.exists(seq)) return;
    phase_lost[seq] = 1;
    if (!tc.sparse_tiles.exists(seq) || tc.seq_engine_error.exists(seq)) return;
    for (int unsigned i = 0; i < started && i < tc.sparse_tiles[seq].size(); i++)
      if (in_order(seq, i) && !attended(seq, i)) events.sparse_a_aborted = 1;
  endfunction

  function bit summary_open(int seq);
    foreach (rd_open[i]) begin
      beat_t b = rd_open[i].addr[AXI_ADDR_W-1:5];
      if (tc.sum_beat.exists(b) && int'(tc.sum_seq[b]) == seq) return 1;
    end
    return 0;
  endfunction

  function bit between_phases(int seq);
    int unsigned started;
    int unsigned latest;
    if (seq < 0 || phase_lost.exists(seq) || !s_started.exists(seq) || !tc.sparse_tiles.exists(seq)) return 0;
    started = s_started[seq];
    latest = started - 1;
    for (int unsigned i = 0; i < started && i < tc.sparse_tiles[seq].size(); i++) begin
      if (attended(seq, i) || tc.sparse_tiles[seq][i].first == 0) continue;
      if (i < latest || (s_pages[seq] >= tc.sparse_tiles[seq][i].sum_pages && !summary_open(seq))) return 1;
    end
    return 0;
  endfunction

  function bit attend_phase(int seq);
    int unsigned started;
    bit reading = 0;
    if (seq < 0 || phase_lost.exists(seq) || !s_started.exists(seq) || !tc.sparse_tiles.exists(seq)) return 0;
    started = s_started[seq];
    foreach (rd_open[i]) begin
      beat_t b = rd_open[i].addr[AXI_ADDR_W-1:5];
      if (tc.kv_max.exists(b) && !tc.sum_beat.exists(b) && tc.page_seq(rd_open[i].addr) == seq) reading = 1;
    end
    for (int unsigned i = 0; i + 1 < started && i + 1 < tc.sparse_tiles[seq].size(); i++)
      if (attended(seq, i) && !attended(seq, i + 1)) return reading;
    return 0;
  endfunction

  // Tiles of a descriptor that completed OK, from its fields and the model's KEYS lines
  function void cover_sparse_record(int unsigned k);
    if (tc.desc_c0.exists(k)) events.sparse_c0_tile = 1;
    if (tc.desc_c_below.exists(k)) events.sparse_c_below_top_k = 1;
    if (tc.desc_tie.exists(k) && tc.desc_tie[k]) events.sparse_tie_at_boundary = 1;
    if (tc.desc_saturated.exists(k) && tc.desc_saturated[k]) events.sparse_saturated_key = 1;
  endfunction

  // FP8 page reads

  // The read of a D = 128 page half starts with the first of its 64 beats
  function void fp8_half_requested(axi_addr_t addr, longint unsigned now);
    axi_addr_t page;
    int unsigned dim;
    axi_addr_t half = addr & ~axi_addr_t'(2047);
    if (!tc.fp8_page_of(addr, page, dim) || dim != 128) return;
    if (!half_issued.exists(half)) half_issued[half] = 0;
    if (half_issued[half] % 64 == 0) half_ar[half] = now;
    half_issued[half]++;
  endfunction

  // NaN and subnormal bytes, the token exponent of each row once all its beats are in, and a V
  // half at D = 128 that lands after the K half of a later page of its sequence
  function void cover_fp8_beat(axi_addr_t addr, data_t data, bit okay);
    axi_addr_t page;
    axi_addr_t row;
    int unsigned dim;
    kv_exp_t most = 1;
    if (!tc.fp8_page_of(addr, page, dim)) return;

    if (dim == 128) begin
      axi_addr_t half = addr & ~axi_addr_t'(2047);
      int unsigned seq = tc.page_owner[page];
      half_landed[half] = (half_landed.exists(half) ? half_landed[half] : 0) + 1;
      if (half_landed[half] % 64 == 0 && half_ar.exists(page)) begin
        if (half == page && (!k_landed_ar.exists(seq) || half_ar[page] > k_landed_ar[seq])) k_landed_ar[seq] = half_ar[page];
        if (half != page && k_landed_ar.exists(seq) && k_landed_ar[seq] > half_ar[page]) events.fp8_v_after_next_k = 1;
      end
    end
    if (!okay) return;

    for (int i = 0; i < BEAT_BYTES; i++) begin
      logic [7:0] value = data[8*i+:8];
      if (value[6:0] == 7'h7f) events.fp8_nan_byte = 1;
      else if (value[6:3] == 0 && value[2:0] != 0) events.fp8_subnormal_byte = 1;
      else if (value[6:3] > most) most = value[6:3];
    end
    row = addr & ~axi_addr_t'(dim - 1);
    if (row_exp.exists(row) && row_exp[row] > most) most = row_exp[row];
    row_exp[row] = most;
    row_beats[row] = (row_beats.exists(row) ? row_beats[row] : 0) + 1;
    if (row_beats[row] == dim / BEAT_BYTES) begin
      if (row - page < axi_addr_t'(16 * dim)) events.fp8_k_exp[most] = 1;
      else events.fp8_v_exp[most] = 1;
      row_exp.delete(row);
      row_beats.delete(row);
    end
  endfunction

  // INT4 page reads

  // Sub-scale g of group c of token j in a page's K or V block, from memory as it stands
  function logic [3:0] int4_subscale(int4_pool_t pool, longint unsigned page, bit v_block, int unsigned j, int unsigned c);
    int unsigned n = j * pool.dim / 32 + c;
    axi_addr_t a = pool.scale_base + axi_addr_t'(page * INT4_SIDE_BYTES) + axi_addr_t'(v_block ? SUBSCALE_V_OFF : SUBSCALE_K_OFF) +
                   axi_addr_t'(n / 2);
    logic [7:0] value = mem.peek(a)[8*a[4:0]+:8];
    return n % 2 == 0 ? value[3:0] : value[7:4];
  endfunction

  // Sub-scale beats give g = 0, g = 15 and the group that alone holds a token's largest
  // element, at each D. Data beats give q = -8 in a group whose g is not 0.
  function void cover_int4_beat(axi_addr_t addr, data_t data);
    int4_pool_t pool;
    longint unsigned page;
    int unsigned groups;
    if (tc.int4_side_at(addr, pool, page)) begin
      axi_addr_t offset = addr - pool.scale_base - axi_addr_t'(page * INT4_SIDE_BYTES);
      if (offset < SUBSCALE_K_OFF) return;
      groups = pool.dim / 32;
      for (int unsigned j = 0; j < PAGE_TOKENS; j++) begin
        int unsigned tops = 0;
        int unsigned top = 0;
        for (int unsigned c = 0; c < groups; c++) begin
          logic [3:0] g = data[4*(j*groups+c)+:4];
          if (g == 0) events.int4_g0 = 1;
          if (g == SUBSCALE_MAX) begin
            events.int4_g15 = 1;
            tops++;
            top = c;
          end
        end
        if (tops == 1 && pool.dim == 64) events.int4_d64_group[top] = 1;
        if (tops == 1 && pool.dim == 128) events.int4_d128_group[top] = 1;
      end
      return;
    end

    if (tc.int4_page_at(addr, pool, page)) begin
      int unsigned row = pool.dim / 2;
      int unsigned offset = int'(addr - pool.kv_base - axi_addr_t'(page * 16 * pool.dim));
      bit v_block = offset >= 8 * pool.dim;
      int unsigned j = (offset % (8 * pool.dim)) / row;
      int unsigned first = (offset % row) / 16;
      for (int unsigned i = 0; i < 2 * BEAT_BYTES; i++)
        if (data[4*i+:4] == 4'h8 && int4_subscale(pool, page, v_block, j, first + i / 32) != 0) events.int4_minus8 = 1;
    end
  endfunction

  // An FP8 append whose source row has an element exactly halfway between two E4M3 values
  function void cover_fp8_append(axi_addr_t addr, data_t data);
    foreach (tc.app_sources[i]) begin
      int unsigned k = tc.app_sources[i].seq;
      int unsigned row_bytes;
      axi_addr_t row;
      if (addr < tc.app_sources[i].base || addr >= tc.app_sources[i].limit) continue;
      if (!tc.desc_fp8[k]) return;
      row_bytes = 2 * tc.desc_dim[k];
      row = tc.app_sources[i].base + (addr - tc.app_sources[i].base) / axi_addr_t'(row_bytes) * axi_addr_t'(row_bytes);
      source_data[addr[AXI_ADDR_W-1:5]] = data;
      source_count[row] = (source_count.exists(row) ? source_count[row] : 0) + 1;
      if (source_count[row] == row_bytes / BEAT_BYTES) begin
        fp8_source_rows++;
        if (fp8_row_has_tie(row, tc.desc_dim[k])) begin
          events.fp8_append_tie = 1;
          fp8_tie_rows++;
        end
        source_count.delete(row);
        for (axi_addr_t a = row; a < row + axi_addr_t'(row_bytes); a += BEAT_BYTES) source_data.delete(a[AXI_ADDR_W-1:5]);
      end
      return;
    end
  endfunction

  // The quantizer scales x by 448 / absmax as MX x RF[fa] and rounds away s bits, so a tie
  // leaves exactly the top one of those bits set
  function bit fp8_row_has_tie(axi_addr_t row, int unsigned dim);
    logic [15:0] values[$];
    logic [15:0] top = '0;
    longint unsigned scale;
    for (int unsigned j = 0; j < dim; j++) begin
      axi_addr_t a = row + axi_addr_t'(2 * j);
      logic [15:0] value = source_data[a[AXI_ADDR_W-1:5]][8*a[4:0]+:16];
      values.push_back(value);
      if (value[14:0] > top[14:0]) top = value;
    end
    if (top[14:7] == 0) return 0;

    scale = (longint'(448) * 2 ** 23 + 128 + top[6:0]) / (2 * (128 + longint'(top[6:0])));
    foreach (values[j]) begin
      int k = int'(top[14:7]) - int'(values[j][14:7]);
      longint unsigned y = (128 + longint'(values[j][6:0])) * scale;
      int lead = 0;
      int step;
      int shift;
      if (values[j][14:7] == 0) continue;
      for (int n = 0; n < 64; n++) if (y[n]) lead = n;
      step = (lead - 22 - k > -6 ? lead - 22 - k : -6) - 3;
      shift = 22 + k + step;
      if (shift >= 1 && shift < 64 && (y & ((64'd1 << shift) - 1)) == 64'd1 << (shift - 1)) return 1;
    end
    return 0;
  endfunction

  function void final_check();
    longint unsigned differ = 0;
    string first = "";
    int unsigned least[beat_t];
    if (rd_open.size() != 0) bmb_report::fail($sformatf("%0d reads still outstanding at the end", rd_open.size()));
    if (wr_open.size() != 0) bmb_report::fail($sformatf("%0d writes still without B at the end", wr_open.size()));
    if (w_early_data.size() != 0) bmb_report::fail($sformatf("%0d W beats without an AW at the end", w_early_data.size()));
    tc.kv_min(least);
    foreach (tc.kv_max[b]) begin
      int unsigned seen = kv_seen.exists(b) ? kv_seen[b] : 0;
      int unsigned need = least.exists(b) ? least[b] : 0;
      if (seen < need || seen > tc.kv_max[b]) begin
        if (differ == 0) first = $sformatf("beat %010h read %0d times, expected %0d to %0d", {b, 5'b0}, seen, need, tc.kv_max[b]);
        differ++;
      end
    end
    if (differ != 0) bmb_report::fail($sformatf("%0d KV-pool beats read the wrong number of times, first: %s", differ, first));
    foreach (early_appends[i]) begin
      bmb_early_append early = early_appends[i];
      if (tc.final_status[early.desc] == CPL_OK)
        bmb_report::fail($sformatf("appended row %010h of descriptor %0d on AW at cycle %0d while beat %010h, read by descriptor %0d or earlier, was outstanding",
                                   early.row, early.desc, early.cycle, early.read, early.reader));
    end
    sb.final_check();
    check_walks();
    if (fp8_source_rows != 0) bmb_report::note($sformatf("FP8 append rows read: %0d, %0d of them with a rounding tie", fp8_source_rows, fp8_tie_rows));
    bmb_report::note(queue_summary());
    bmb_report::note($sformatf("write bursts: %0d on AW, %0d of them with W ahead of AW", aw_bursts, w_first_bursts));
    if (queue_check && most_landed < DESC_QUEUE_DEPTH)
      bmb_report::fail($sformatf("the engine never held %0d descriptors, %s", DESC_QUEUE_DEPTH, queue_summary()));
    if (abort_phases.size() != 0 || aborts.size() != 0 || error_windows != 0) bmb_report::note($sformatf("aborts: %s", abort_summary()));
  endfunction

  // Block-table beats per table against the sum over its descriptors
  function void check_walks();
    foreach (tc.walk_tables[base]) begin
      longint unsigned seen = bt_seen.exists(base) ? bt_seen[base] : 0;
      longint unsigned least;
      longint unsigned most;
      bit open;
      tc.walk_bounds(base, least, most, open);
      if (seen < least || (!open && seen > most))
        bmb_report::fail($sformatf("block table %010h: %0d beats read, expected %s (all tables: %s)", base, seen,
                                   bound_text(least, most, open), walk_summary()));
    end
  endfunction

  function string bound_text(longint unsigned least, longint unsigned most, bit open);
    if (open) return $sformatf("%0d+", least);
    if (least == most) return $sformatf("%0d", least);
    return $sformatf("%0d-%0d", least, most);
  endfunction

  function string walk_summary();
    longint unsigned seen = 0;
    longint unsigned least = 0;
    longint unsigned most = 0;
    bit open = 0;
    foreach (tc.walk_tables[base]) begin
      longint unsigned table_least;
      longint unsigned table_most;
      bit table_open;
      tc.walk_bounds(base, table_least, table_most, table_open);
      seen += bt_seen.exists(base) ? bt_seen[base] : 0;
      least += table_least;
      most += table_most;
      open |= table_open;
    end
    return $sformatf("bt_beats=%0d/%s", seen, bound_text(least, most, open));
  endfunction

  function string utilization();
    longint unsigned beats = 0;
    longint unsigned cycles = 0;
    if (window_open && window_last >= window_first) begin
      beats = window_beats_through - window_beats_before;
      cycles = window_last - window_first + 1;
    end
    return $sformatf("util %s beats=%0d cycles=%0d util=%.1f%% %s", tc.name, beats, cycles,
                     cycles == 0 ? 0.0 : 100.0 * real'(beats) / real'(cycles), walk_summary());
  endfunction

  // Context tokens of the descriptors that completed OK per cycle, from the first AR to the last record's B
  function string token_rate();
    longint unsigned tokens = 0;
    longint unsigned cycles = last_record_b >= first_ar && first_ar != 0 ? last_record_b - first_ar + 1 : 0;
    foreach (tc.desc_ctx[k]) if (tc.final_status[k] == CPL_OK) tokens += tc.desc_ctx[k];
    return $sformatf("rate %s tokens=%0d cycles=%0d tokens_per_cycle=%.6f", tc.name, tokens, cycles,
                     cycles == 0 ? 0.0 : real'(tokens) / real'(cycles));
  endfunction

  function real utilization_pct();
    if (!window_open || window_last < window_first) return 0.0;
    return 100.0 * real'(window_beats_through - window_beats_before) / real'(window_last - window_first + 1);
  endfunction
endclass
