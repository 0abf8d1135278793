// AXI4 slave memory with random latency, reordering, backpressure and SLVERR injection

class bmb_axi_burst;
  logic [AXI_ID_W-1:0] id;
  axi_addr_t addr;
  int unsigned len;
  int unsigned beat;
  longint unsigned due;
  // cycle of its AR or AW, and an error response on any of its beats
  longint unsigned issued;
  bit failed;
  // with +fault_hold a burst that answers with an error waits until the host gives its first cycle
  bit held;
  longint unsigned release_at;
  data_t data[$];
  strb_t strb[$];

  function new(logic [AXI_ID_W-1:0] id, axi_addr_t addr, int unsigned len);
    this.id = id;
    this.addr = addr;
    this.len = len;
  endfunction

  function axi_addr_t beat_addr(int unsigned n);
    return addr + axi_addr_t'(n * BEAT_BYTES);
  endfunction
endclass

class bmb_axi_mem;
  virtual bmb_axi_if vif;
  bmb_case tc;
  data_t mem[beat_t];

  // plusarg knobs
  int unsigned lat_min = 150;
  int unsigned lat_max = 300;
  int unsigned r_gap_pct = 0;
  int unsigned ar_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_delay_min = 0;
  int unsigned b_delay_max = 0;
  int unsigned w_hold_max = 0;
  int unsigned w_hold_pct = 1;
  // added to the latency of reads in the V half of a D = 128 page
  int unsigned v_lat = 0;
  // added to the B delay of appended INT4 K and V sub-scale writes
  int unsigned k_sub_b_delay = 0;
  int unsigned v_sub_b_delay = 0;
  // AR, AW and W ready stay high through reset, so a valid there or in the first cycle after is taken
  bit ready_in_reset = 0;
  bit fault_hold = 0;
  // AWREADY stays low, in reset too, until WVALID of the same burst has been seen
  bit aw_waits_w = 0;
  // Chance in percent, after each R beat of an unfinished burst, that the next beat comes from
  // a ready burst picked at random; otherwise that burst goes on. 100 picks at random for every
  // beat and 0 returns every burst whole. Draws nothing at 100, so runs without +rswitch keep
  // their stimulus.
  int unsigned r_switch_pct = 100;

  // SLVERR injection, off while limit <= base and beat number 0
  axi_addr_t rd_err_base = '0;
  axi_addr_t rd_err_limit = '0;
  longint unsigned rd_err_beat = 0;
  axi_addr_t wr_err_base = '0;
  axi_addr_t wr_err_limit = '0;

  // faults of the case still to fire, and writes that failed and so never landed
  int unsigned read_fault_left[beat_t];
  int unsigned write_fault_left[beat_t];
  bit failed_writes[beat_t];
  bit r_fault;
  bit b_fault;

  bmb_axi_burst reads[$];
  bmb_axi_burst r_current;
  bmb_axi_burst r_prev;
  bmb_axi_burst writes[$];
  bmb_axi_burst responses[$];
  bmb_axi_burst b_current;
  data_t w_data[$];
  strb_t w_strb[$];
  longint unsigned r_beats;
  int unsigned w_hold_left;
  bit in_reset;
  // bursts taken on AW, bursts whose WVALID has been seen and WLAST beats taken, since reset
  longint unsigned aw_taken;
  longint unsigned w_seen;
  longint unsigned w_lasts;

  function new(virtual bmb_axi_if vif, bmb_case tc);
    this.vif = vif;
    this.tc = tc;
    in_reset = 0;
  endfunction

  function void configure();
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("rbp=%d", r_gap_pct));
    void'($value$plusargs("arbp=%d", ar_stall_pct));
    void'($value$plusargs("wbp=%d", w_stall_pct));
    void'($value$plusargs("bdelay_min=%d", b_delay_min));
    void'($value$plusargs("bdelay=%d", b_delay_max));
    void'($value$plusargs("whold=%d", w_hold_max));
    void'($value$plusargs("whold_pct=%d", w_hold_pct));
    void'($value$plusargs("vlat=%d", v_lat));
    void'($value$plusargs("bdelay_ksub=%d", k_sub_b_delay));
    void'($value$plusargs("bdelay_vsub=%d", v_sub_b_delay));
    ready_in_reset = $test$plusargs("ready_in_reset");
    fault_hold = $test$plusargs("fault_hold");
    aw_waits_w = $test$plusargs("aw_waits_w");
    void'($value$plusargs("rswitch=%d", r_switch_pct));
    void'($value$plusargs("rd_err_base=%h", rd_err_base));
    void'($value$plusargs("rd_err_limit=%h", rd_err_limit));
    void'($value$plusargs("rd_err_beat=%d", rd_err_beat));
    void'($value$plusargs("wr_err_base=%h", wr_err_base));
    void'($value$plusargs("wr_err_limit=%h", wr_err_limit));
    if (lat_max < lat_min) lat_max = lat_min;
    if (r_switch_pct > 100) r_switch_pct = 100;
    if (b_delay_max < b_delay_min) b_delay_max = b_delay_min;
  endfunction

  // Called after the case is loaded and on every reset. A count of 0 fires on every access.
  function void arm_faults();
    foreach (tc.read_fault_count[b]) read_fault_left[b] = tc.read_fault_count[b] == 0 ? '1 : tc.read_fault_count[b];
    foreach (tc.write_fault_count[b]) write_fault_left[b] = tc.write_fault_count[b] == 0 ? '1 : tc.write_fault_count[b];
  endfunction

  function bit read_faulty(axi_addr_t addr, output logic [1:0] resp);
    beat_t b = addr[AXI_ADDR_W-1:5];
    resp = AXI_RESP_OKAY;
    if (!read_fault_left.exists(b) || read_fault_left[b] == 0) return 0;
    resp = tc.read_fault_resp[b];
    return 1;
  endfunction

  function bit read_burst_faulty(bmb_axi_burst burst);
    logic [1:0] resp;
    for (int unsigned n = 0; n <= burst.len; n++) if (read_faulty(burst.beat_addr(n), resp)) return 1;
    return 0;
  endfunction

  function bit write_burst_faulty(bmb_axi_burst burst);
    for (int unsigned n = 0; n <= burst.len; n++) begin
      beat_t b = burst.beat_addr(n) >> 5;
      if (write_fault_left.exists(b) && write_fault_left[b] != 0) return 1;
    end
    return 0;
  endfunction

  function bit waiting(bmb_axi_burst burst, longint unsigned now);
    return burst.due > now || (burst.held && (burst.release_at == 0 || burst.release_at > now));
  endfunction

  // Oldest held burst that has arrived and has no release yet, read or write
  function bmb_axi_burst held_burst(bit write, longint unsigned now);
    if (!write) begin
      foreach (reads[i]) if (reads[i].held && reads[i].release_at == 0 && reads[i].due <= now) return reads[i];
    end else begin
      foreach (responses[i]) if (responses[i].held && responses[i].release_at == 0 && responses[i].due <= now) return responses[i];
    end
    return null;
  endfunction

  function bit v_half(axi_addr_t addr);
    axi_addr_t page;
    return tc.page_of(addr, page) && tc.page_bytes[page] == 4096 && addr - page >= 2048;
  endfunction

  function bit write_failed(axi_addr_t addr);
    return failed_writes.exists(addr[AXI_ADDR_W-1:5]);
  endfunction

  function bit chance(int unsigned pct);
    return pct != 0 && $urandom_range(99, 0) < pct;
  endfunction

  function data_t peek(axi_addr_t addr);
    beat_t b = addr[AXI_ADDR_W-1:5];
    return mem.exists(b) ? mem[b] : '0;
  endfunction

  function void poke(axi_addr_t addr, data_t data, strb_t strb);
    beat_t b = addr[AXI_ADDR_W-1:5];
    data_t value = peek(addr);
    for (int i = 0; i < AXI_STRB_W; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    mem[b] = value;
  endfunction

  function data_t noise();
    data_t value;
    for (int i = 0; i < AXI_DATA_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // Everything in flight is dropped and memory goes back to the case's initial image
  function void restart();
    reads.delete();
    writes.delete();
    responses.delete();
    w_data.delete();
    w_strb.delete();
    r_current = null;
    r_prev = null;
    b_current = null;
    r_beats = 0;
    w_hold_left = 0;
    aw_taken = 0;
    w_seen = 0;
    w_lasts = 0;
    r_fault = 0;
    b_fault = 0;
    failed_writes.delete();
    arm_faults();
    mem = tc.init_mem;
  endfunction

  function void tick(longint unsigned now);
    bit w_stall;

    if (!vif.rst_n) begin
      if (!in_reset) restart();
      in_reset = 1;
      vif.arready <= ready_in_reset;
      vif.awready <= ready_in_reset && !aw_waits_w;
      vif.wready <= ready_in_reset;
      vif.rvalid <= 1'b0;
      vif.bvalid <= 1'b0;
      return;
    end
    in_reset = 0;

    // handshakes of the cycle that just ended
    if (vif.arvalid && vif.arready) begin
      bmb_axi_burst burst = new(vif.arid, vif.araddr, int'(vif.arlen));
      burst.due = now + $urandom_range(lat_max, lat_min);
      if (v_lat != 0 && v_half(burst.addr)) burst.due += v_lat;
      if (fault_hold) burst.held = read_burst_faulty(burst);
      reads.push_back(burst);
    end
    if (vif.rvalid && vif.rready) finish_r_beat();
    if (vif.awvalid && vif.awready) begin
      bmb_axi_burst burst = new(vif.awid, vif.awaddr, int'(vif.awlen));
      writes.push_back(burst);
      aw_taken++;
    end
    if (vif.wvalid && w_seen <= w_lasts) w_seen = w_lasts + 1;
    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      if (vif.wlast) w_lasts++;
    end
    collect_writes(now);
    if (vif.bvalid && vif.bready) finish_b();

    // next cycle
    vif.arready <= !chance(ar_stall_pct);
    vif.awready <= !chance(w_stall_pct) && (!aw_waits_w || aw_taken < w_seen);
    w_stall = chance(w_stall_pct);
    vif.wready <= !(hold_w() || w_stall);
    if (!(vif.rvalid && !vif.rready)) drive_r(now);
    if (!(vif.bvalid && !vif.bready)) drive_b(now);
  endfunction

  // Long WREADY-low stretches of 1 to w_hold_max cycles, each starting with a chance of
  // w_hold_pct per cycle. Draws nothing while off, so runs without +whold keep their stimulus.
  function bit hold_w();
    if (w_hold_max == 0) return 0;
    if (w_hold_left != 0) w_hold_left--;
    else if (chance(w_hold_pct)) w_hold_left = $urandom_range(w_hold_max, 1);
    return w_hold_left != 0;
  endfunction

  // Any ready burst may go next, with +rswitch deciding how often, but bursts of one ID stay in order
  function void drive_r(longint unsigned now);
    bmb_axi_burst ready[$];
    bit [2**AXI_ID_W-1:0] id_busy = '0;
    axi_addr_t addr;
    bit error;
    logic [1:0] fault_resp;

    r_current = null;
    r_fault = 0;
    if (!chance(r_gap_pct)) begin
      foreach (reads[i]) begin
        if (!id_busy[reads[i].id] && !waiting(reads[i], now)) ready.push_back(reads[i]);
        id_busy[reads[i].id] = 1'b1;
      end
    end

    // A released burst goes first and without gaps, so its RLAST comes when the host planned
    if (fault_hold) begin
      bmb_axi_burst released[$] = ready.find(r) with (r.held);
      if (released.size() != 0) ready = released;
    end
    if (ready.size() == 0) begin
      vif.rvalid <= 1'b0;
      vif.rid <= AXI_ID_W'($urandom);
      vif.rdata <= noise();
      vif.rlast <= 1'($urandom);
      return;
    end

    if (r_switch_pct < 100 && ready.find_first_index(r) with (r == r_prev).size() != 0 && !chance(r_switch_pct))
      r_current = r_prev;
    else
      r_current = ready[$urandom_range(ready.size() - 1, 0)];
    r_prev = r_current;
    addr = r_current.beat_addr(r_current.beat);
    error = (addr >= rd_err_base && addr < rd_err_limit) || (rd_err_beat != 0 && r_beats + 1 == rd_err_beat);
    r_fault = read_faulty(addr, fault_resp);
    vif.rvalid <= 1'b1;
    vif.rid <= r_current.id;
    vif.rdata <= peek(addr);
    vif.rresp <= r_fault ? fault_resp : error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    vif.rlast <= r_current.beat == r_current.len;
  endfunction

  function void finish_r_beat();
    if (r_current == null) return;
    if (r_fault) begin
      beat_t b = r_current.beat_addr(r_current.beat) >> 5;
      read_fault_left[b]--;
    end
    r_beats++;
    r_current.beat++;
    if (r_current.beat > r_current.len) begin
      foreach (reads[i]) begin
        if (reads[i] == r_current) begin
          reads.delete(i);
          break;
        end
      end
    end
    r_current = null;
  endfunction

  // W beats fill the bursts in AW order, and either may come first. A burst is complete once
  // it has its AW and awlen + 1 beats, and its B delay counts from then.
  function void collect_writes(longint unsigned now);
    while (writes.size() != 0 && w_data.size() != 0) begin
      bmb_axi_burst burst = writes[0];
      burst.data.push_back(w_data.pop_front());
      burst.strb.push_back(w_strb.pop_front());
      if (burst.data.size() == burst.len + 1) begin
        void'(writes.pop_front());
        burst.due = now + $urandom_range(b_delay_max, b_delay_min);
        if (tc.subscale_beat.exists(burst.addr >> 5))
          burst.due += tc.subscale_beat[burst.addr >> 5] ? v_sub_b_delay : k_sub_b_delay;
        if (fault_hold) burst.held = write_burst_faulty(burst);
        responses.push_back(burst);
      end
    end
  endfunction

  function void drive_b(longint unsigned now);
    bit [2**AXI_ID_W-1:0] id_busy = '0;
    bit error = 0;
    logic [1:0] resp = AXI_RESP_SLVERR;

    b_current = null;
    b_fault = 0;
    foreach (responses[i]) begin
      if (!id_busy[responses[i].id] && !waiting(responses[i], now)) begin
        b_current = responses[i];
        break;
      end
      id_busy[responses[i].id] = 1'b1;
    end
    if (b_current == null) begin
      vif.bvalid <= 1'b0;
      vif.bid <= AXI_ID_W'($urandom);
      return;
    end

    for (int unsigned n = 0; n <= b_current.len; n++) begin
      axi_addr_t addr = b_current.beat_addr(n);
      beat_t b = addr[AXI_ADDR_W-1:5];
      if (addr >= wr_err_base && addr < wr_err_limit) error = 1;
      if (write_fault_left.exists(b) && write_fault_left[b] != 0) begin
        error = 1;
        b_fault = 1;
        resp = tc.write_fault_resp[b];
      end
    end
    vif.bvalid <= 1'b1;
    vif.bid <= b_current.id;
    vif.bresp <= error ? resp : AXI_RESP_OKAY;
  endfunction

  // A write lands in memory when its B is taken, and a write that failed never lands
  function void finish_b();
    if (b_current == null) return;
    if (vif.bresp != AXI_RESP_OKAY) begin
      for (int unsigned n = 0; n <= b_current.len; n++) begin
        beat_t b = b_current.beat_addr(n) >> 5;
        failed_writes[b] = 1;
        if (b_fault && write_fault_left.exists(b) && write_fault_left[b] != 0) write_fault_left[b]--;
      end
    end else begin
      for (int unsigned n = 0; n <= b_current.len; n++) poke(b_current.beat_addr(n), b_current.data[n], b_current.strb[n]);
    end
    foreach (responses[i]) begin
      if (responses[i] == b_current) begin
        responses.delete(i);
        break;
      end
    end
    b_current = null;
  endfunction
endclass
