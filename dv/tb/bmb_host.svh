// Host program: ring setup, RING_TAIL, host actions, interrupt service, completion and error checks
class bmb_host;
  virtual bmb_apb_if vif;
  bmb_apb_driver apb;
  bmb_case tc;
  bmb_axi_mem mem;
  bmb_axi_monitor mon;

  bit ramp_tail = 0;
  int unsigned ramp_gap_max = 1500;
  int unsigned idle_polls = 200;
  int unsigned quiet_polls = 20000;
  int unsigned head_poll_max = 32;

  // Error sweeps: cycles from planning a release to the error, from the host's first APB call to
  // the clear's access, and for the error to reach the record
  localparam int SWEEP_LEAD = 24;
  localparam int CLEAR_ACCESS = 5;
  localparam int SWEEP_SETTLE = 64;

  int unsigned received;
  int unsigned tail;
  // RING_HEAD as last read, counted like tail, in a ring smaller than the case
  int unsigned head_seen;
  // In such a ring a scripted RING_TAIL only caps how far the host may post
  int unsigned post_limit;
  int unsigned cpl_head;
  bit waiting_irq;
  bit done;

  // Descriptor at entry 0 of the rings since the last ring restart
  int unsigned epoch_start;
  axi_addr_t ring_base_now;
  axi_addr_t cpl_base_now;

  // Host view of the aborted set, per stopped sequence the first descriptor that must not complete OK,
  // and the cycle of the last ABORT of each sequence since its CLEAR
  bit in_set[int unsigned];
  int unsigned stopped[int unsigned];
  longint unsigned abort_time[int unsigned];
  bit seq_abort_due;
  // a record that may have stopped its sequence failed its write, so SEQ_ABORT may be set or not
  bit seq_abort_open;
  bit err_cleared;
  int unsigned cpl_full_seen;
  int unsigned ring_full_seen;
  int unsigned ring_restarts;

  // Next host action, the cycle the previous one finished, and actions that ran once already
  int unsigned next_action;
  longint unsigned action_cycle;
  longint unsigned run_start;
  bit ran_once[int unsigned];
  int unsigned reset_request;

  // A reset that waits for an event of the traffic, fired by the environment
  bit reset_armed;
  string reset_event;
  longint unsigned reset_param;
  int unsigned reset_length;
  int unsigned passes;

  function new(virtual bmb_apb_if vif, bmb_case tc, bmb_axi_mem mem, bmb_axi_monitor mon);
    this.vif = vif;
    this.tc = tc;
    this.mem = mem;
    this.mon = mon;
    apb = new(vif);
    done = 0;
    reset_request = 0;
    reset_armed = 0;
    passes = 0;
  endfunction

  function void configure();
    int unsigned value;
    if ($value$plusargs("ramp_tail=%d", value)) ramp_tail = value != 0;
  endfunction

  task read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit slverr;
    apb.access(0, addr, '0, data, slverr);
    if (!apb.aborted && slverr) bmb_report::fail($sformatf("PSLVERR on the read of %03h", addr));
  endtask

  task write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    apb.access(1, addr, data, unused, slverr);
    if (!apb.aborted && slverr) bmb_report::fail($sformatf("PSLVERR on the write of %03h", addr));
  endtask

  task step();
    @(posedge vif.clk);
    if (!vif.rst_n) apb.aborted = 1;
  endtask

  // Starts in the first cycle after every reset release and repeats the whole case after a reset
  task run();
    int unsigned seen = 0;
    forever begin
      wait (vif.release_count != seen);
      seen = vif.release_count;
      apb.aborted = 0;
      run_case(seen > 1);
      if (!apb.aborted) break;
      bmb_report::note($sformatf("reset after %0d of %0d records, host starts over", received, tc.ndesc));
    end
    done = 1;
  endtask

  function bit scripted_tail();
    foreach (tc.actions[i]) if (tc.actions[i].kind == "tail") return 1;
    return tc.first_tail != tc.ndesc;
  endfunction

  task run_case(bit after_reset);
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    longint unsigned next_raise;
    bit scripted = scripted_tail();

    received = 0;
    tail = 0;
    head_seen = 0;
    cpl_head = 0;
    epoch_start = 0;
    ring_base_now = tc.ring_base;
    cpl_base_now = tc.cpl_base;
    in_set.delete();
    stopped.delete();
    abort_time.delete();
    seq_abort_due = 0;
    seq_abort_open = 0;
    err_cleared = 0;
    cpl_full_seen = 0;
    ring_full_seen = 0;
    ring_restarts = 0;
    next_action = 0;
    reset_armed = 0;
    passes++;
    for (int unsigned i = 0; i < tc.ndesc; i++) tc.final_status[i] = STATUS_UNKNOWN;

    if (after_reset && tc.reset_check) begin
      check_reset_values();
      if (apb.aborted) return;
    end

    // A reset empties the aborted set and clears the error record
    if (after_reset && tc.error_case) begin
      read(REG_ABORT_CTRL, value);
      if (apb.aborted) return;
      if (value != 0) bmb_report::fail($sformatf("ABORT_CTRL %08h in the first access after reset, expected 0", value));
      read(REG_ERR_STATUS, value);
      if (!apb.aborted && value != 0) bmb_report::fail($sformatf("ERR_STATUS %08h after reset", value));
      read(REG_INT_STATUS, value);
      if (!apb.aborted && value != 0) bmb_report::fail($sformatf("INT_STATUS %08h after reset", value));
      read(REG_STATUS, value);
      if (!apb.aborted && value[STATUS_FETCH_STOPPED]) bmb_report::fail($sformatf("STATUS %08h after reset", value));
    end

    read(REG_VERSION, value);
    if (apb.aborted) return;
    if (value != VERSION) bmb_report::fail($sformatf("VERSION reads %08h", value));
    apb.access(0, REG_UNMAPPED, '0, value, slverr);
    if (!apb.aborted && !slverr) bmb_report::fail($sformatf("no PSLVERR on the read of unmapped offset %03h", REG_UNMAPPED));

    program_rings();
    write(REG_CPL_HEAD, 0);
    write(REG_INT_ENABLE, (1 << INT_CPL) | (1 << INT_RING_ERR));
    // ABORT_SEQ is left nonzero before a reset, so the reset check can see it return to 0
    if (tc.reset_check) write(REG_ABORT_SEQ, 32'h0000_ffff);
    write(REG_CTRL, 1);
    if (apb.aborted) return;
    mon.enable_written = 1;
    run_start = bmb_report::cycle;
    action_cycle = run_start;

    post_limit = scripted ? tc.first_tail : tc.ndesc;
    if (scripted && !tc.wraps) begin
      post(tc.first_tail);
      if (apb.aborted) return;
    end

    next_raise = bmb_report::cycle;
    while (received < tc.ndesc) begin
      if ((!scripted || tc.wraps) && tail < post_limit && bmb_report::cycle >= next_raise) begin
        int unsigned next = post_limit;
        if (ramp_tail) begin
          next = tail + $urandom_range(3, 1);
          if (next > post_limit) next = post_limit;
          next_raise = bmb_report::cycle + $urandom_range(ramp_gap_max, 0);
        end
        if (tc.wraps) begin
          refill(next);
          if (tail < next) next_raise = bmb_report::cycle + $urandom_range(head_poll_max, 1);
        end else begin
          post(next);
        end
        if (apb.aborted) return;
      end else if (action_due()) begin
        run_action();
        if (apb.aborted) return;
      end else if (vif.irq) begin
        waiting_irq = 0;
        service();
        if (apb.aborted) return;
      end else begin
        waiting_irq = 1;
        step();
        if (apb.aborted) return;
      end
    end
    waiting_irq = 0;

    // Actions left once every record is in run at once, because waiting for their cycle with
    // the engine idle would trip the watchdog
    while (next_action < tc.actions.size()) begin
      skip_done();
      if (next_action < tc.actions.size()) run_action();
      if (apb.aborted) return;
    end

    finish();
  endtask

  task program_rings();
    write(REG_RING_BASE_LO, ring_base_now[31:0]);
    write(REG_RING_BASE_HI, 32'(ring_base_now[AXI_ADDR_W-1:32]));
    write(REG_RING_SIZE, tc.ring_size);
    write(REG_CPL_BASE_LO, cpl_base_now[31:0]);
    write(REG_CPL_BASE_HI, 32'(cpl_base_now[AXI_ADDR_W-1:32]));
    write(REG_CPL_SIZE, tc.cpl_size);
  endtask

  // RING_TAIL counts descriptors from the start of the case, the register from the last restart
  task post(int unsigned count);
    tail = count;
    write(REG_RING_TAIL, (tail - epoch_start) & (tc.ring_size - 1));
    if (apb.aborted) return;
    mon.published_tail = tail - epoch_start;
  endtask

  // Writes descriptors into the entries before RING_HEAD, keeping at most RING_SIZE - 1 outstanding
  task refill(int unsigned count);
    logic [APB_DATA_W-1:0] head;
    int unsigned outstanding;
    int unsigned last;
    read(REG_RING_HEAD, head);
    if (apb.aborted) return;
    outstanding = (tail - epoch_start - head) & (tc.ring_size - 1);
    if (head >= tc.ring_size || tail - outstanding < head_seen || tail - outstanding < received)
      bmb_report::fail($sformatf("RING_HEAD %0d with RING_TAIL %0d moved back, after %0d descriptors fetched and %0d records in", head,
                                 (tail - epoch_start) & (tc.ring_size - 1), head_seen, received));
    head_seen = tail - outstanding;
    if (outstanding == tc.ring_size - 1) ring_full_seen++;
    last = head_seen + tc.ring_size - 1;
    if (last > count) last = count;
    if (last <= tail) return;
    for (int unsigned k = tail; k < last; k++) begin
      axi_addr_t entry = ring_base_now + axi_addr_t'(64 * ((k - epoch_start) & (tc.ring_size - 1)));
      mem.poke(entry, tc.desc_low[k], '1);
      mem.poke(entry + 32, tc.desc_high[k], '1);
    end
    post(last);
  endtask

  // Host actions

  // Actions marked once, and resets, run in the first pass of the case only
  function void skip_done();
    while (next_action < tc.actions.size() && ran_once.exists(next_action) &&
           (tc.actions[next_action].once || tc.actions[next_action].kind == "reset")) begin
      next_action++;
      action_cycle = bmb_report::cycle;
    end
  endfunction

  function bit action_due();
    host_action_t action;
    bit due;
    skip_done();
    if (next_action >= tc.actions.size()) return 0;
    action = tc.actions[next_action];
    if (reset_armed && action.kind == "reset") return 0;
    case (action.trigger)
      "records": due = received >= action.value;
      "cycle": due = bmb_report::cycle - run_start >= action.value;
      "fault_ar": due = mon.fault_ar_seen;
      "after": due = bmb_report::cycle - action_cycle >= action.value;
      "idle": due = received >= tail;
      default: due = 1;
    endcase
    // An ABORT can wait for a point of the traffic, named as for a reset. Once every posted record
    // is in, that point can no longer come, so the ABORT goes out then.
    if (due && action.kind == "abort" && action.watch != "")
      due = mon.reset_event(action.watch, action.param, bmb_report::cycle) || received >= tail;
    return due;
  endfunction

  function string watch_note(host_action_t action);
    if (action.kind != "abort" || action.watch == "") return "";
    if (mon.reset_event(action.watch, action.param, bmb_report::cycle)) return $sformatf(" on %s %0h", action.watch, action.param);
    return $sformatf(" with every posted record in, %s %0h never came", action.watch, action.param);
  endfunction

  task run_action();
    host_action_t action = tc.actions[next_action];
    ran_once[next_action] = 1;
    next_action++;
    bmb_report::note($sformatf("host %s %0d after %0d records%s", action.kind, action.arg, received, watch_note(action)));
    case (action.kind)
      "tail":
        if (!tc.wraps) post(action.arg);
        else if (action.arg > post_limit) post_limit = action.arg;
      "abort": abort_seq(action.arg, action.refused, action.check);
      "clear": clear_seq(action.arg);
      "both": begin
        write(REG_ABORT_SEQ, action.arg);
        write(REG_ABORT_CTRL, (1 << ABORT_BIT) | (1 << CLEAR_BIT));
      end
      "check_set": begin
        wait_quiet();
        check_set();
      end
      "registers": begin
        wait_quiet();
        check_registers();
      end
      "busy": check_busy();
      "pause": begin
        wait_quiet();
        pause_rings(action.arg);
      end
      "err_record": begin
        wait_quiet();
        check_first_error(action.arg);
      end
      "err_clear": begin
        write(REG_ERR_STATUS, 1 << ERR_VALID);
        err_cleared = 1;
      end
      "clear_sweep": clear_sweep(int'(action.arg));
      "order_sweep": order_sweep(int'(action.arg));
      "pair_sweep": pair_sweep(int'(action.arg));
      "records_in":
        if (received != action.arg)
          bmb_report::fail($sformatf("%0d records in at cycle %0d, the case expects %0d here", received, bmb_report::cycle, action.arg));
      "grow": begin
        axi_addr_t addr = axi_addr_t'(action.param);
        data_t line = '0;
        line[8*addr[4:0]+:32] = action.arg;
        mem.poke(addr, line, strb_t'(4'hf) << addr[4:0]);
      end
      "reset": begin
        if (reset_armed) bmb_report::fail($sformatf("reset on %s %0h never came before the next reset action", reset_event, reset_param));
        if (action.watch == "") reset_request = action.arg;
        else begin
          reset_event = action.watch;
          reset_param = action.param;
          reset_length = action.arg;
          reset_armed = 1;
        end
      end
      default: bmb_report::fail($sformatf("host.txt: unknown action %s", action.kind));
    endcase
    action_cycle = bmb_report::cycle;
    if (action.kind == "reset" && action.watch == "") begin
      // the reset cuts the next access short and the case starts over
      while (!apb.aborted) step();
    end
  endtask

  task abort_seq(int unsigned seq, bit refused, bit check);
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] want;
    bit slverr;
    write(REG_ABORT_SEQ, seq);
    apb.access(1, REG_ABORT_CTRL, 1 << ABORT_BIT, value, slverr);
    if (apb.aborted) return;
    mon.cover_abort(int'(seq));
    if (refused && !slverr) bmb_report::fail($sformatf("ABORT of sequence %0d into a full set taken without PSLVERR", seq));
    if (!refused && slverr) bmb_report::fail($sformatf("ABORT of sequence %0d refused with PSLVERR", seq));
    if (!refused) begin
      in_set[seq] = 1;
      abort_time[seq] = bmb_report::cycle;
    end
    if (!check) return;

    // The ABORT takes effect in its own access, so the next read already shows it. Only for cases
    // whose set changes by host actions alone, because an error event would enter it at any time.
    read(REG_ABORT_CTRL, value);
    if (apb.aborted) return;
    want = '0;
    want[ABORT_PRESENT] = in_set.exists(seq);
    want[ABORT_FULL] = set_count() == ABORT_SET_SIZE;
    want[ABORT_COUNT+:5] = 5'(set_count());
    if (value != want)
      bmb_report::fail($sformatf("ABORT_CTRL %08h right after the ABORT of sequence %0d, expected %08h", value, seq, want));
  endtask

  // Restores every page an aborted append of the sequence may have touched, then clears it
  task clear_seq(int unsigned seq);
    for (int unsigned k = 0; k < tail; k++) begin
      if (tc.desc_seq[k] != seq || !tc.rewrite_mask.exists(k)) continue;
      foreach (tc.rewrite_mask[k][b]) mem.poke({b, 5'b0}, tc.rewrite_data[k][b], tc.rewrite_mask[k][b]);
    end
    write(REG_ABORT_SEQ, seq);
    write(REG_ABORT_CTRL, 1 << CLEAR_BIT);
    if (apb.aborted) return;
    in_set.delete(seq);
    stopped.delete(seq);
    abort_time.delete(seq);
  endtask

  // Every posted record in and the engine idle, so the aborted set can no longer change
  task wait_quiet();
    logic [APB_DATA_W-1:0] value;
    int unsigned polls = 0;
    forever begin
      if (vif.irq) service();
      if (apb.aborted) return;
      if (received >= tail) begin
        read(REG_STATUS, value);
        if (apb.aborted) return;
        if (value[STATUS_IDLE]) return;
      end else begin
        step();
        if (apb.aborted) return;
      end
      if (++polls > quiet_polls) bmb_report::fail($sformatf("engine not idle with %0d of %0d posted records in", received, tail));
    end
  endtask

  function int unsigned set_count();
    return in_set.size();
  endfunction

  task check_set();
    logic [APB_DATA_W-1:0] value;
    bit seqs[int unsigned];
    foreach (tc.desc_seq[k]) seqs[tc.desc_seq[k]] = 1;
    foreach (in_set[s]) seqs[s] = 1;
    foreach (seqs[s]) begin
      logic [APB_DATA_W-1:0] want = '0;
      want[ABORT_PRESENT] = in_set.exists(s);
      want[ABORT_FULL] = set_count() == ABORT_SET_SIZE;
      want[ABORT_COUNT+:5] = 5'(set_count());
      write(REG_ABORT_SEQ, s);
      read(REG_ABORT_CTRL, value);
      if (apb.aborted) return;
      if (value != want)
        bmb_report::fail($sformatf("ABORT_CTRL %08h for sequence %0d, expected %08h (PRESENT %0d, FULL %0d, COUNT %0d)", value, s,
                                   want, in_set.exists(s), set_count() == ABORT_SET_SIZE, set_count()));
    end
  endtask

  // Register access rules, run with the engine idle and enabled

  task expect_reg(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] want, string when);
    logic [APB_DATA_W-1:0] value;
    read(addr, value);
    if (!apb.aborted && value != want) bmb_report::fail($sformatf("%03h reads %08h %s, expected %08h", addr, value, when, want));
  endtask

  task expect_irq(bit want, logic [APB_DATA_W-1:0] status, logic [APB_DATA_W-1:0] enable);
    repeat (2) step();
    if (!apb.aborted && vif.irq !== want)
      bmb_report::fail($sformatf("IRQ %0b with INT_STATUS %08h and INT_ENABLE %08h", vif.irq, status, enable));
  endtask

  task check_registers();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] int_status;
    logic [APB_DATA_W-1:0] err;
    logic [APB_DATA_W-1:0] err_index;
    logic [APB_DATA_W-1:0] ring_regs[logic [APB_ADDR_W-1:0]];
    logic [APB_DATA_W-1:0] index_regs[logic [APB_ADDR_W-1:0]];
    logic [APB_ADDR_W-1:0] unmapped[$] = '{12'h00c, 12'h050, 12'h0a4, 12'hffc};
    int unsigned ring_tail = (tail - epoch_start) & (tc.ring_size - 1);
    bit slverr;

    ring_regs[REG_RING_BASE_LO] = {ring_base_now[31:6], 6'b0};
    ring_regs[REG_RING_BASE_HI] = 32'(ring_base_now[AXI_ADDR_W-1:32]);
    ring_regs[REG_RING_SIZE] = tc.ring_size;
    ring_regs[REG_CPL_BASE_LO] = {cpl_base_now[31:5], 5'b0};
    ring_regs[REG_CPL_BASE_HI] = 32'(cpl_base_now[AXI_ADDR_W-1:32]);
    ring_regs[REG_CPL_SIZE] = tc.cpl_size;
    index_regs[REG_RING_TAIL] = ring_tail;
    index_regs[REG_RING_HEAD] = ring_tail;
    index_regs[REG_CPL_HEAD] = cpl_head;
    index_regs[REG_CPL_TAIL] = cpl_head;

    expect_reg(REG_VERSION, VERSION, "");
    expect_reg(REG_CTRL, 1, "while enabled");
    expect_reg(REG_STATUS, 1 << STATUS_IDLE, "when idle");
    expect_reg(REG_INT_ENABLE, (1 << INT_CPL) | (1 << INT_RING_ERR), "");
    foreach (ring_regs[addr]) expect_reg(addr, ring_regs[addr], "");
    foreach (index_regs[addr]) expect_reg(addr, index_regs[addr], "when idle");
    read(REG_ERR_STATUS, err);
    read(REG_ERR_INDEX, err_index);
    read(REG_INT_STATUS, int_status);
    if (apb.aborted) return;
    if (err[ERR_VALID]) check_error(err, err_index);
    else if (err != 0 || err_index != 0) bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %08h with VALID clear", err, err_index));

    // Ring registers hold while ENABLE is 1
    foreach (ring_regs[addr]) write(addr, '1);
    foreach (ring_regs[addr]) expect_reg(addr, ring_regs[addr], "after a write of all ones while ENABLE is 1");

    // Read-only registers and the fields that are not listed
    write(REG_VERSION, '1);
    write(REG_STATUS, '1);
    write(REG_RING_HEAD, '1);
    write(REG_CPL_TAIL, '1);
    write(REG_ERR_INDEX, '1);
    write(REG_ERR_STATUS, 32'h7fff_ffff);
    write(REG_CTRL, '1);
    expect_reg(REG_VERSION, VERSION, "after a write of all ones");
    expect_reg(REG_STATUS, 1 << STATUS_IDLE, "after a write of all ones");
    expect_reg(REG_CTRL, 1, "after a write of all ones");
    foreach (index_regs[addr]) expect_reg(addr, index_regs[addr], "after writes of all ones to RING_HEAD, CPL_TAIL and CTRL");
    expect_reg(REG_ERR_STATUS, err, "after a write with bit 31 clear");
    expect_reg(REG_ERR_INDEX, err_index, "after a write of all ones");
    write(REG_ABORT_SEQ, '1);
    expect_reg(REG_ABORT_SEQ, 32'h0000_ffff, "after a write of all ones");
    write(REG_ABORT_CTRL, 32'hffff_fffc);
    check_set();
    if (apb.aborted) return;

    // INT_STATUS clears only the bits written 1, and o_irq is the OR of the enabled bits
    write(REG_INT_STATUS, 0);
    expect_reg(REG_INT_STATUS, int_status, "after a write of 0");
    write(REG_INT_ENABLE, '1);
    expect_reg(REG_INT_ENABLE, 32'h7, "after a write of all ones");
    expect_irq(int_status[2:0] != 0, int_status, 7);
    for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
      write(REG_INT_ENABLE, 1 << bit_index);
      expect_irq(int_status[bit_index], int_status, 1 << bit_index);
    end
    write(REG_INT_ENABLE, 0);
    expect_irq(0, int_status, 0);
    write(REG_INT_ENABLE, (1 << INT_CPL) | (1 << INT_RING_ERR));
    if (apb.aborted) return;

    // Unmapped offsets answer PSLVERR and change nothing
    foreach (unmapped[i]) begin
      apb.access(0, unmapped[i], '0, value, slverr);
      if (!apb.aborted && !slverr) bmb_report::fail($sformatf("no PSLVERR on the read of unmapped offset %03h", unmapped[i]));
      apb.access(1, unmapped[i], '1, value, slverr);
      if (!apb.aborted && !slverr) bmb_report::fail($sformatf("no PSLVERR on the write of unmapped offset %03h", unmapped[i]));
    end
    expect_reg(REG_CTRL, 1, "after writes to unmapped offsets");
    foreach (ring_regs[addr]) expect_reg(addr, ring_regs[addr], "after writes to unmapped offsets");
    foreach (index_regs[addr]) expect_reg(addr, index_regs[addr], "after writes to unmapped offsets");
    expect_reg(REG_INT_STATUS, int_status, "after writes to unmapped offsets");
    expect_reg(REG_ERR_STATUS, err, "after writes to unmapped offsets");
    expect_irq(int_status[INT_CPL] || int_status[INT_RING_ERR], int_status, (1 << INT_CPL) | (1 << INT_RING_ERR));
    bmb_report::note($sformatf("registers checked with INT_STATUS %08h and ERR_STATUS %08h", int_status, err));
  endtask

  // Reset values

  // The first access of the pass lands in the first cycle out of reset. It is a write of
  // RING_BASE_LO on every second pass and the read of STATUS on the others, and none of these
  // accesses may see a wait state. The ring bases and
  // sizes are checked only when the case asks for every register, because the host writes them
  // before any use.
  task check_reset_values();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] base_lo = '0;
    logic [APB_ADDR_W-1:0] addrs[$];
    logic [APB_DATA_W-1:0] wants[$];
    string wrong = "";

    if (passes % 2 == 0) begin
      base_lo = {ring_base_now[31:6], 6'b0};
      write(REG_RING_BASE_LO, ring_base_now[31:0]);
      if (apb.aborted) return;
      if (apb.waited != 0) wrong = {wrong, $sformatf(" write of %03h waited %0d cycles", REG_RING_BASE_LO, apb.waited)};
    end
    addrs = '{REG_STATUS, REG_VERSION, REG_CTRL, REG_RING_TAIL, REG_RING_HEAD, REG_CPL_HEAD, REG_CPL_TAIL,
              REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS, REG_ERR_INDEX, REG_ABORT_SEQ, REG_ABORT_CTRL};
    wants = '{1 << STATUS_IDLE, VERSION, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    if (passes % 2 == 0 || tc.reset_check == RESET_CHECK_ALL) begin
      addrs.push_back(REG_RING_BASE_LO);
      wants.push_back(base_lo);
    end
    if (tc.reset_check == RESET_CHECK_ALL) begin
      addrs = {addrs, REG_RING_BASE_HI, REG_RING_SIZE, REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE};
      wants = {wants, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
    end
    foreach (addrs[i]) begin
      read(addrs[i], value);
      if (apb.aborted) return;
      if (apb.waited != 0) wrong = {wrong, $sformatf(" read of %03h waited %0d cycles", addrs[i], apb.waited)};
      if (value != wants[i]) wrong = {wrong, $sformatf(" %03h=%08h (expected %08h)", addrs[i], value, wants[i])};
    end
    if (wrong != "") bmb_report::fail($sformatf("registers after reset, pass %0d:%s", passes, wrong));
    if (vif.irq) bmb_report::fail("IRQ high after reset");
  endtask

  // Interrupt service

  // Reads CPL_TAIL again after the W1C, because a record that lands in between clears with it
  task service();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] cpl_tail;

    read(REG_INT_STATUS, status);
    if (apb.aborted) return;
    if (seq_abort_due && !status[INT_SEQ_ABORT])
      bmb_report::fail($sformatf("INT_STATUS %08h lacks SEQ_ABORT after a record that stopped a sequence", status));
    if (status[INT_RING_ERR]) begin
      if (!tc.ring_fault) bmb_report::fail($sformatf("INT_STATUS %08h reports a ring error", status));
      ring_restart();
      return;
    end

    read(REG_CPL_TAIL, cpl_tail);
    while (!apb.aborted && cpl_tail != cpl_head) begin
      if (((cpl_tail + 1) & (tc.cpl_size - 1)) == cpl_head) cpl_full_seen++;
      drain(cpl_tail);
      write(REG_CPL_HEAD, cpl_head);
      write(REG_INT_STATUS, 1 << INT_CPL);
      read(REG_CPL_TAIL, cpl_tail);
    end
  endtask

  function void drain(int unsigned cpl_tail);
    while (cpl_head != cpl_tail) begin
      check_record();
      cpl_head = (cpl_head + 1) & (tc.cpl_size - 1);
    end
  endfunction

  function void check_record();
    axi_addr_t addr = cpl_base_now + axi_addr_t'(32 * cpl_head);
    data_t record = mem.peek(addr);
    int unsigned seq = record[15:0];
    int unsigned status = record[23:16];
    int unsigned flags = record[31:24];
    int unsigned index = record[63:32];
    int unsigned k = received;
    if (k >= tc.ndesc) begin
      bmb_report::fail($sformatf("completion record %0d beyond the %0d descriptors", k, tc.ndesc));
      return;
    end
    received++;

    // A record whose write failed never landed, so only its place in the ring is known. It still
    // counts for SEQ_ABORT, which must be set when every status the model allows stops the sequence.
    if (mem.write_failed(addr)) begin
      int unsigned stops = tc.status_set[k] & ~((1 << CPL_OK) | (1 << CPL_MALFORMED));
      bmb_report::note($sformatf("record of descriptor %0d failed its write, status unknown", k));
      tc.final_status[k] = STATUS_UNKNOWN;
      if (stops != 0 && stops == tc.status_set[k]) begin
        seq = tc.desc_seq[k];
        if (!stopped.exists(seq) || stopped[seq] > k + 1) stopped[seq] = k + 1;
        in_set[seq] = 1;
        seq_abort_due = 1;
      end else if (stops != 0) begin
        seq_abort_open = 1;
      end
      return;
    end

    if (index != ((k - epoch_start) & (tc.ring_size - 1)))
      bmb_report::fail($sformatf("completion record of descriptor %0d carries ring index %0d, expected %0d", k, index,
                                 (k - epoch_start) & (tc.ring_size - 1)));
    if (seq != tc.desc_seq[k])
      bmb_report::fail($sformatf("completion record of descriptor %0d carries seq_id %0d, expected %0d", k, seq, tc.desc_seq[k]));
    if (flags != 0 || record[255:64] != 0)
      bmb_report::fail($sformatf("completion record of descriptor %0d has flags or reserved bytes set: %064h", k, record));
    if (!tc.status_allowed(k, status))
      bmb_report::fail($sformatf("descriptor %0d (sequence %0d) completed with status %0d, allowed set %02h", k, seq, status, tc.status_set[k]));
    if (status == CPL_OK && stopped.exists(seq) && k >= stopped[seq])
      bmb_report::fail($sformatf("descriptor %0d completed OK after an earlier descriptor of sequence %0d was stopped", k, seq));

    // A descriptor counts as fetched once it and every descriptor before it have arrived, and one
    // fetched after the ABORT of its sequence was fetched into the aborted set. One cycle of slack
    // covers the monitor sampling the R beat and the APB access at the same edge.
    if (status == CPL_OK && abort_time.exists(seq)) begin
      longint unsigned landed = 0;
      for (int unsigned j = epoch_start; j <= k; j++) if (mon.desc_landed.exists(j) && mon.desc_landed[j] > landed) landed = mon.desc_landed[j];
      if (landed > abort_time[seq] + 1)
        bmb_report::fail($sformatf("descriptor %0d fetched at cycle %0d, after the ABORT of sequence %0d at cycle %0d, completed OK",
                                   k, landed, seq, abort_time[seq]));
    end
    tc.final_status[k] = status;
    if (stops_sequence(status)) begin
      if (!stopped.exists(seq) || stopped[seq] > k + 1) stopped[seq] = k + 1;
      in_set[seq] = 1;
      seq_abort_due = 1;
    end
  endfunction

  // Ring errors

  // Waits for IDLE, drains the records, then starts the rings again at the first descriptor not completed
  task ring_restart();
    logic [APB_DATA_W-1:0] err;
    logic [APB_DATA_W-1:0] err_index;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] cpl_tail;
    int unsigned code;
    int unsigned polls = 0;

    read(REG_ERR_STATUS, err);
    read(REG_ERR_INDEX, err_index);
    read(REG_STATUS, value);
    if (apb.aborted) return;
    code = err[27:24];
    // ERR_STATUS keeps the first error, which can be a data error recorded before the ring error
    if (!err[ERR_VALID]) bmb_report::fail($sformatf("RING_ERR with ERR_STATUS %08h, expected a recorded error", err));
    if (!value[STATUS_FETCH_STOPPED]) bmb_report::fail($sformatf("STATUS %08h lacks FETCH_STOPPED after RING_ERR", value));
    check_error(err, err_index);

    forever begin
      read(REG_CPL_TAIL, cpl_tail);
      if (apb.aborted) return;
      drain(cpl_tail);
      write(REG_CPL_HEAD, cpl_head);
      read(REG_STATUS, value);
      if (apb.aborted) return;
      if (value[STATUS_IDLE]) break;
      if (++polls > quiet_polls) bmb_report::fail($sformatf("STATUS %08h, not IDLE after a ring error", value));
      repeat (8) step();
      if (apb.aborted) return;
    end
    read(REG_CPL_TAIL, cpl_tail);
    read(REG_RING_HEAD, head);
    if (apb.aborted) return;
    drain(cpl_tail);
    if (head != cpl_tail) bmb_report::fail($sformatf("RING_HEAD %0d and CPL_TAIL %0d differ when idle after a ring error", head, cpl_tail));
    if (code == ERR_FETCH && head != err_index)
      bmb_report::fail($sformatf("RING_HEAD %0d after a fetch error at ring index %0d", head, err_index));
    if (code == ERR_CPL && head <= err_index)
      bmb_report::fail($sformatf("RING_HEAD %0d after a completion-write error at ring index %0d", head, err_index));

    if (!tc.keep_errors) clear_error_record();
    if (apb.aborted) return;

    write(REG_CTRL, 0);
    move_rings(head);
    if (apb.aborted) return;
    write(REG_CTRL, 1);

    // INT_STATUS and the error record are kept across the restart
    if (tc.keep_errors) begin
      logic [APB_DATA_W-1:0] kept;
      read(REG_ERR_STATUS, value);
      read(REG_ERR_INDEX, kept);
      if (!apb.aborted && (value != err || kept != err_index))
        bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %08h after the restart, %08h and %08h before it", value, kept, err, err_index));
      read(REG_INT_STATUS, value);
      if (!apb.aborted && !value[INT_RING_ERR]) bmb_report::fail($sformatf("INT_STATUS %08h lost RING_ERR over the restart", value));
      clear_error_record();
      if (apb.aborted) return;
    end

    read(REG_STATUS, value);
    if (!apb.aborted && value[STATUS_FETCH_STOPPED]) bmb_report::fail($sformatf("STATUS %08h keeps FETCH_STOPPED after ENABLE", value));
    read(REG_RING_HEAD, value);
    if (!apb.aborted && value != 0) bmb_report::fail($sformatf("RING_HEAD %0d after ENABLE", value));
    read(REG_CPL_TAIL, value);
    if (!apb.aborted && value != 0) bmb_report::fail($sformatf("CPL_TAIL %0d after ENABLE", value));
    read(REG_INT_STATUS, value);
    if (!apb.aborted && value[INT_RING_ERR]) bmb_report::fail($sformatf("INT_STATUS %08h keeps RING_ERR after the W1C", value));
    ring_restarts++;
    bmb_report::note($sformatf("rings restarted at descriptor %0d", epoch_start));
    if (apb.aborted) return;
    post(tail);
  endtask

  // With ENABLE at 0, both rings move on by the given descriptors and start again at entry 0
  task move_rings(int unsigned advance);
    epoch_start += advance;
    ring_base_now = tc.ring_base + axi_addr_t'(64 * epoch_start);
    cpl_base_now = tc.cpl_base + axi_addr_t'(32 * epoch_start);
    program_rings();
    write(REG_RING_TAIL, 0);
    write(REG_CPL_HEAD, 0);
    if (apb.aborted) return;
    cpl_head = 0;
    mon.published_tail = 0;
    mon.ring_base_now = ring_base_now;
    mon.cpl_base_now = cpl_base_now;
    mon.epoch_start = epoch_start;
    mon.entry_desc.delete();
    mon.next_cpl = 0;
    mon.records_issued = 0;
    mon.restart_queue();
  endtask

  // ERR_STATUS must still hold the first error since it was last cleared, that of descriptor k
  task check_first_error(int unsigned k);
    logic [APB_DATA_W-1:0] err;
    logic [APB_DATA_W-1:0] err_index;
    read(REG_ERR_STATUS, err);
    read(REG_ERR_INDEX, err_index);
    if (apb.aborted) return;
    if (!err[ERR_VALID] || err_index + epoch_start != k)
      bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %0d, expected the error of descriptor %0d", err, err_index, k));
    else check_error(err, err_index);
  endtask

  // STATUS.IDLE must be 0 while a posted descriptor has no record. CPL_TAIL is read after STATUS
  // and only moves forward, so a record still missing then was missing at the STATUS read.
  task check_busy();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] cpl_tail;
    int unsigned written;
    read(REG_STATUS, status);
    read(REG_CPL_TAIL, cpl_tail);
    if (apb.aborted) return;
    written = received + ((cpl_tail - cpl_head) & (tc.cpl_size - 1));
    if (written >= tail) bmb_report::note($sformatf("STATUS %08h read with every posted record written, IDLE not judged", status));
    else if (status[STATUS_IDLE])
      bmb_report::fail($sformatf("STATUS %08h shows IDLE with %0d of %0d posted records written", status, written, tail));
    if (status[STATUS_FETCH_STOPPED]) bmb_report::fail($sformatf("STATUS %08h shows FETCH_STOPPED without a ring error", status));
  endtask

  // With the engine idle, clears ENABLE and posts the rest of the case, which must not be fetched
  // for the given cycles. It then moves both rings to the first descriptor not yet completed, as
  // after a ring error, and sets ENABLE again.
  task pause_rings(int unsigned cycles);
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] value;
    if (tc.wraps) bmb_report::fail("a pause in a ring smaller than the case");
    read(REG_RING_HEAD, head);
    write(REG_CTRL, 0);
    if (apb.aborted) return;
    mon.enable_written = 0;
    expect_reg(REG_CTRL, 0, "after ENABLE was cleared");
    expect_reg(REG_STATUS, 1 << STATUS_IDLE, "after ENABLE was cleared");
    post(tc.ndesc);
    repeat (cycles) step();
    expect_reg(REG_RING_HEAD, head, "while ENABLE is 0 with RING_TAIL raised");
    if (apb.aborted) return;

    move_rings((head - epoch_start) & (tc.ring_size - 1));
    expect_reg(REG_RING_BASE_LO, {ring_base_now[31:6], 6'b0}, "written while ENABLE is 0");
    expect_reg(REG_CPL_BASE_LO, {cpl_base_now[31:5], 5'b0}, "written while ENABLE is 0");
    if (apb.aborted) return;
    write(REG_CTRL, 1);
    if (apb.aborted) return;
    mon.enable_written = 1;
    expect_reg(REG_RING_HEAD, 0, "after ENABLE was set again");
    expect_reg(REG_CPL_TAIL, 0, "after ENABLE was set again");
    read(REG_STATUS, value);
    if (!apb.aborted && value[STATUS_FETCH_STOPPED]) bmb_report::fail($sformatf("STATUS %08h after ENABLE was set again", value));
    bmb_report::note($sformatf("rings paused for %0d cycles and moved to descriptor %0d", cycles, epoch_start));
    post(tail);
  endtask

  // Error record against error responses that the memory holds until the host releases them

  // Waits for a held read (or write and read) burst with the records serviced meanwhile
  task wait_held(bit both, output bmb_axi_burst read_burst, output bmb_axi_burst write_burst);
    int unsigned polls = 0;
    forever begin
      read_burst = mem.held_burst(0, bmb_report::cycle);
      write_burst = mem.held_burst(1, bmb_report::cycle);
      if (read_burst != null && (!both || write_burst != null)) return;
      if (vif.irq) service();
      else step();
      if (apb.aborted) return;
      if (++polls > quiet_polls) bmb_report::fail("no faulting burst reached the memory for the error sweep");
    end
  endtask

  // Clears ERR_STATUS and checks that it reads empty, then lets the host wait until the error has arrived
  task empty_record();
    logic [APB_DATA_W-1:0] value;
    write(REG_ERR_STATUS, 1 << ERR_VALID);
    read(REG_ERR_STATUS, value);
    if (!apb.aborted && value != 0) bmb_report::fail($sformatf("ERR_STATUS %08h right after a clear with every fault held", value));
    err_cleared = 1;
  endtask

  task settle();
    repeat (SWEEP_SETTLE) begin
      if (vif.irq) service();
      else step();
      if (apb.aborted) return;
    end
  endtask

  // A valid record of a sweep step must be an error the model allows, of a sequence no earlier step recorded
  function void check_step_error(logic [APB_DATA_W-1:0] err, logic [APB_DATA_W-1:0] err_index, int unsigned code,
                                 ref bit seen[int unsigned], input string when, input bit with_index = 1);
    if (!err[ERR_VALID]) return;
    if (err[27:24] != code || seen.exists(err[15:0]))
      bmb_report::fail($sformatf("ERR_STATUS %08h %s, expected code %0d of a sequence not recorded before", err, when, code));
    if (with_index) check_error(err, err_index);
  endfunction

  // ERR_STATUS clear against a read error whose RLAST comes offset cycles after the clear's access,
  // for every offset from -half to half. ERR_STATUS is read right before the clear and again once
  // the error has surely arrived. An error at offset 0 or later must be in the second read. Below
  // that it may have been cleared, but it can be in neither read only when it reached the record
  // between the first read and the clear, which is at most two consecutive offsets.
  task clear_sweep(int half);
    bit before_valid[int];
    bit after_valid[int];
    bit seen[int unsigned];
    int lost_first = half + 1;
    int lost_last = -half - 1;
    string text = "";
    for (int planned = -half; planned <= half; planned++) begin
      bmb_axi_burst burst;
      bmb_axi_burst unused;
      logic [APB_DATA_W-1:0] first_read;
      logic [APB_DATA_W-1:0] second_read;
      logic [APB_DATA_W-1:0] second_index;
      int offset;
      wait_held(0, burst, unused);
      empty_record();
      if (apb.aborted) return;

      // first beat taken one cycle after its release
      burst.release_at = bmb_report::cycle + SWEEP_LEAD + longint'(planned) - burst.len - 1;
      repeat (SWEEP_LEAD - CLEAR_ACCESS) step();
      // nothing between the read and the clear, so the record is unseen for two cycles at most
      read(REG_ERR_STATUS, first_read);
      write(REG_ERR_STATUS, 1 << ERR_VALID);
      settle();
      read(REG_ERR_STATUS, second_read);
      read(REG_ERR_INDEX, second_index);
      if (apb.aborted) return;

      offset = int'(longint'(mon.last_read_error) - longint'(mon.last_err_clear));
      if (mon.last_read_error < burst.release_at) bmb_report::fail("the released read gave no error response");
      check_step_error(first_read, '0, CPL_READ_ERROR, seen, "before the clear", 0);
      check_step_error(second_read, second_index, CPL_READ_ERROR, seen, "after the clear");
      if (first_read[ERR_VALID] && second_read[ERR_VALID])
        bmb_report::fail($sformatf("read error at offset %0d from the ERR_STATUS clear in the record both before and after it", offset));
      if (offset >= 0 && !second_read[ERR_VALID])
        bmb_report::fail($sformatf("read error at offset %0d from the ERR_STATUS clear is not recorded, ERR_STATUS %08h", offset, second_read));
      if (first_read[ERR_VALID]) seen[first_read[15:0]] = 1;
      if (second_read[ERR_VALID]) seen[second_read[15:0]] = 1;
      if (before_valid.exists(offset) && (before_valid[offset] != first_read[ERR_VALID] || after_valid[offset] != second_read[ERR_VALID]))
        bmb_report::fail($sformatf("read error at offset %0d from the ERR_STATUS clear gave two outcomes", offset));
      before_valid[offset] = first_read[ERR_VALID];
      after_valid[offset] = second_read[ERR_VALID];
    end

    for (int offset = -half; offset <= half; offset++) begin
      if (!before_valid.exists(offset)) bmb_report::fail($sformatf("clear sweep never reached offset %0d", offset));
      text = {text, $sformatf(" %0d:%s%s", offset, before_valid[offset] ? "B" : "-", after_valid[offset] ? "A" : "-")};
      if (!before_valid[offset] && !after_valid[offset]) begin
        if (offset < lost_first) lost_first = offset;
        lost_last = offset;
      end
      if (offset > -half && before_valid[offset] && !before_valid[offset-1])
        bmb_report::fail($sformatf("read error at offset %0d in the record before the clear but not at %0d", offset, offset - 1));
      if (offset > -half && !after_valid[offset] && after_valid[offset-1])
        bmb_report::fail($sformatf("read error at offset %0d not recorded after the clear, but at %0d", offset, offset - 1));
    end
    bmb_report::note($sformatf("clear sweep, offset:before/after%s", text));
    if (lost_last >= lost_first && lost_last - lost_first + 1 > 2)
      bmb_report::fail($sformatf("read errors at offsets %0d to %0d from the ERR_STATUS clear are in neither record", lost_first, lost_last));
  endtask

  // A read error and a write error of two descriptors, with the B taken skew cycles after the
  // RLAST, for every skew from -half to half. The first of the two must be recorded, and in the
  // same cycle that of the earlier descriptor in ring order.
  task order_sweep(int half);
    bit seen[int unsigned];
    bit reached[int];
    string text = "";
    string wrong = "";
    for (int planned = -half; planned <= half; planned++) begin
      bmb_axi_burst read_burst;
      bmb_axi_burst write_burst;
      logic [APB_DATA_W-1:0] err;
      logic [APB_DATA_W-1:0] err_index;
      int skew;
      int reader;
      int writer;
      int unsigned want;
      wait_held(1, read_burst, write_burst);
      empty_record();
      if (apb.aborted) return;
      reader = mon.burst_owner(0, read_burst);
      writer = mon.burst_owner(1, write_burst);
      if (reader < 0 || writer < 0 || reader == writer) bmb_report::fail("order sweep needs a read and a write of two single descriptors");

      read_burst.release_at = bmb_report::cycle + SWEEP_LEAD;
      write_burst.release_at = read_burst.release_at + read_burst.len + longint'(planned);
      settle();
      read(REG_ERR_STATUS, err);
      read(REG_ERR_INDEX, err_index);
      if (apb.aborted) return;

      skew = int'(longint'(mon.last_write_error) - longint'(mon.last_read_error));
      if (mon.last_read_error < read_burst.release_at || mon.last_write_error < write_burst.release_at)
        bmb_report::fail("a released burst gave no error response");
      want = skew < 0 || (skew == 0 && writer < reader) ? CPL_WRITE_ERROR : CPL_READ_ERROR;
      reached[skew] = 1;
      text = {text, $sformatf(" %0d:%0d", skew, err[27:24])};
      // every skew runs before the verdict, so the log shows the whole pattern
      if (!err[ERR_VALID] || err[27:24] != want || err_index + epoch_start != (want == CPL_WRITE_ERROR ? writer : reader)) begin
        wrong = {wrong, $sformatf("; B %0d cycles after RLAST, read error of descriptor %0d, write error of descriptor %0d: ERR_STATUS %08h ERR_INDEX %0d, expected code %0d",
                                  skew, reader, writer, err, err_index, want)};
      end else begin
        check_step_error(err, err_index, want, seen, "after a read and a write error");
      end
      seen[err[15:0]] = 1;
    end
    bmb_report::note($sformatf("order sweep, skew:code%s", text));
    if (wrong != "") bmb_report::fail($sformatf("first error not recorded%s", wrong));
    for (int skew = -half; skew <= half; skew++)
      if (!reached.exists(skew)) bmb_report::fail($sformatf("order sweep never reached a skew of %0d", skew));
  endtask

  // A read error and a write error of descriptor k, with the B taken k - half cycles after the
  // RLAST. The model gives the one error that ERR_STATUS and the record of each may show.
  task pair_sweep(int half);
    bit seen[int unsigned];
    string text = "";
    for (int planned = -half; planned <= half; planned++) begin
      bmb_axi_burst read_burst;
      bmb_axi_burst write_burst;
      logic [APB_DATA_W-1:0] err;
      logic [APB_DATA_W-1:0] err_index;
      int unsigned k = epoch_start + int'(planned + half);
      int unsigned want[$];
      int skew;
      wait_held(1, read_burst, write_burst);
      empty_record();
      if (apb.aborted) return;
      // pages belong to the sequence, and every descriptor of the sweep has a sequence of its own
      if (mon.read_seq_of(read_burst.addr) != int'(tc.desc_seq[k]) || mon.burst_owner(1, write_burst) != k)
        bmb_report::fail($sformatf("pair sweep step %0d holds a read of sequence %0d and a write of descriptor %0d", k,
                                   mon.read_seq_of(read_burst.addr), mon.burst_owner(1, write_burst)));
      foreach (tc.errors[i]) if (tc.errors[i].index == k) want.push_back(tc.errors[i].code);
      if (want.size() != 1) bmb_report::fail($sformatf("the model allows %0d errors for descriptor %0d", want.size(), k));

      read_burst.release_at = bmb_report::cycle + SWEEP_LEAD;
      write_burst.release_at = read_burst.release_at + read_burst.len + longint'(planned);
      settle();
      read(REG_ERR_STATUS, err);
      read(REG_ERR_INDEX, err_index);
      if (apb.aborted || want.size() != 1) return;

      skew = int'(longint'(mon.last_write_error) - longint'(mon.last_read_error));
      if (mon.last_read_error < read_burst.release_at || mon.last_write_error < write_burst.release_at)
        bmb_report::fail("a released burst gave no error response");
      if (skew != planned) bmb_report::fail($sformatf("B taken %0d cycles after RLAST, the case plans %0d", skew, planned));
      text = {text, $sformatf(" %0d:%0d", skew, err[27:24])};
      if (!err[ERR_VALID] || err[27:24] != want[0] || err_index + epoch_start != k)
        bmb_report::fail($sformatf("B %0d cycles after RLAST on descriptor %0d: ERR_STATUS %08h ERR_INDEX %0d, expected code %0d",
                                   skew, k, err, err_index, want[0]));
      else check_step_error(err, err_index, want[0], seen, "after a read and a write error of one descriptor");
      seen[err[15:0]] = 1;
    end
    bmb_report::note($sformatf("pair sweep, skew:code%s", text));
  endtask

  // The error record stays until the host clears it
  task clear_error_record();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] err_index;
    write(REG_INT_STATUS, (1 << INT_CPL) | (1 << INT_RING_ERR));
    write(REG_ERR_STATUS, 1 << ERR_VALID);
    read(REG_ERR_STATUS, value);
    read(REG_ERR_INDEX, err_index);
    if (apb.aborted) return;
    if (value != 0 || err_index != 0) bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %08h after the host cleared them", value, err_index));
    err_cleared = 1;
  endtask

  // ERR_STATUS and ERR_INDEX must name an error the model allows, and a data error the record that shows it.
  // In a ring smaller than the case ERR_INDEX is an entry that several descriptors share, so any
  // allowed error of one of them will do, and its record must agree.
  function void check_error(logic [APB_DATA_W-1:0] err, logic [APB_DATA_W-1:0] err_index);
    int unsigned code = err[27:24];
    int unsigned seq = err[15:0];
    int unsigned candidates[$];
    bit agrees = 0;
    if (err[23:16] != 0 || err[30:28] != 0 || err_index[31:16] != 0)
      bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %08h have reserved bits set", err, err_index));
    foreach (tc.errors[i])
      if (tc.errors[i].code == code && tc.errors[i].seq == seq && tc.errors[i].index >= epoch_start &&
          ((tc.wraps && ((tc.errors[i].index - epoch_start) & (tc.ring_size - 1)) == err_index) ||
           (!tc.wraps && tc.errors[i].index - epoch_start == err_index)))
        candidates.push_back(tc.errors[i].index);
    if (candidates.size() == 0) begin
      bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %0d names an error the model does not allow", err, err_index));
      return;
    end
    if (!(code inside {CPL_PAGE_RANGE, CPL_READ_ERROR, CPL_WRITE_ERROR, CPL_PAGE_ALIAS})) return;
    foreach (candidates[i])
      if (tc.final_status[candidates[i]] == STATUS_UNKNOWN || tc.final_status[candidates[i]] == code) agrees = 1;
    if (!agrees)
      bmb_report::fail($sformatf("ERR_STATUS code %0d for descriptor %0d, whose record has status %0d", code, candidates[0],
                                 tc.final_status[candidates[0]]));
  endfunction

  // Statuses of the pass that completed, and the error record left at its end
  function void note_statuses(logic [APB_DATA_W-1:0] err, logic [APB_DATA_W-1:0] err_index);
    int unsigned counts[int unsigned];
    string text = "";
    for (int unsigned k = 0; k < tc.ndesc; k++) counts[tc.final_status[k]]++;
    foreach (counts[status]) text = {text, $sformatf(" %0d x %0d", counts[status], status)};
    bmb_report::note($sformatf("record statuses:%s, ERR_STATUS %08h ERR_INDEX %0d", text, err, err_index));
  endfunction

  task finish();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] err_index;
    int unsigned polls = 0;

    // a completion-write error can leave every record in before the host sees RING_ERR
    if (tc.ring_fault) begin
      read(REG_INT_STATUS, value);
      if (apb.aborted) return;
      if (value[INT_RING_ERR]) ring_restart();
      if (apb.aborted) return;
      if (ring_restarts == 0) bmb_report::fail("the case injects a ring error but RING_ERR never rose");
    end

    forever begin
      read(REG_STATUS, value);
      if (apb.aborted) return;
      if (value[STATUS_IDLE]) break;
      if (++polls > idle_polls) bmb_report::fail($sformatf("STATUS %08h, not IDLE after the last record", value));
    end
    if (value[STATUS_FETCH_STOPPED]) bmb_report::fail($sformatf("STATUS %08h, fetch stopped at the end", value));

    read(REG_RING_HEAD, value);
    if (!apb.aborted && value != ((tc.ndesc - epoch_start) & (tc.ring_size - 1)))
      bmb_report::fail($sformatf("RING_HEAD %0d after the run, expected %0d", value, (tc.ndesc - epoch_start) & (tc.ring_size - 1)));
    read(REG_CPL_TAIL, value);
    if (!apb.aborted && value != ((tc.ndesc - epoch_start) & (tc.cpl_size - 1))) bmb_report::fail($sformatf("CPL_TAIL %0d after the run", value));
    read(REG_INT_STATUS, value);
    if (seq_abort_open && !seq_abort_due) value[INT_SEQ_ABORT] = 1'b0;
    if (!apb.aborted && value != (seq_abort_due << INT_SEQ_ABORT))
      bmb_report::fail($sformatf("INT_STATUS %08h after the run, expected %08h", value, seq_abort_due << INT_SEQ_ABORT));

    // Aborts of earlier passes are gone with the reset, so the pass that completes runs clean
    if (tc.final_ok)
      for (int unsigned k = 0; k < tc.ndesc; k++)
        if (tc.final_status[k] != CPL_OK)
          bmb_report::fail($sformatf("descriptor %0d completed with status %0d in the last pass, expected OK", k, tc.final_status[k]));

    if (tc.cpl_size <= tc.ndesc) bmb_report::note($sformatf("completion ring of %0d records found full %0d times", tc.cpl_size, cpl_full_seen));
    if (tc.wraps) bmb_report::note($sformatf("descriptor ring of %0d entries wrapped %0d times, full at %0d reads of RING_HEAD", tc.ring_size,
                                             tc.ndesc / tc.ring_size, ring_full_seen));

    if (!tc.error_case) return;

    // error record
    read(REG_ERR_STATUS, value);
    read(REG_ERR_INDEX, err_index);
    if (apb.aborted) return;
    note_statuses(value, err_index);
    if (value[ERR_VALID]) check_error(value, err_index);
    else if (value != 0 || err_index != 0) bmb_report::fail($sformatf("ERR_STATUS %08h ERR_INDEX %08h with VALID clear", value, err_index));
    else if (tc.error_certain && !err_cleared) bmb_report::fail("ERR_STATUS not VALID after a run with an error");
    write(REG_ERR_STATUS, 1 << ERR_VALID);
    write(REG_INT_STATUS, 1 << INT_SEQ_ABORT);
    read(REG_ERR_STATUS, value);
    if (!apb.aborted && value != 0) bmb_report::fail($sformatf("ERR_STATUS %08h after the host cleared it", value));
    read(REG_INT_STATUS, value);
    if (!apb.aborted && value != 0) bmb_report::fail($sformatf("INT_STATUS %08h after the host cleared it", value));

    check_set();
  endtask
endclass
