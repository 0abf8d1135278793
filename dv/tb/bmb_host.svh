// Host program: ring setup, RING_TAIL, interrupt service and completion checks
class bmb_host;
  virtual bmb_apb_if vif;
  bmb_apb_driver apb;
  bmb_case tc;
  bmb_axi_mem mem;
  bmb_axi_monitor mon;

  bit ramp_tail = 0;
  int unsigned ramp_gap_max = 1500;
  int unsigned idle_polls = 200;

  int unsigned received;
  int unsigned tail;
  int unsigned cpl_head;
  bit waiting_irq;
  bit done;

  function new(virtual bmb_apb_if vif, bmb_case tc, bmb_axi_mem mem, bmb_axi_monitor mon);
    this.vif = vif;
    this.tc = tc;
    this.mem = mem;
    this.mon = mon;
    apb = new(vif);
    done = 0;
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
      run_case();
      if (!apb.aborted) break;
      bmb_report::note($sformatf("reset after %0d of %0d records, host starts over", received, tc.ndesc));
    end
    done = 1;
  endtask

  task run_case();
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    longint unsigned next_raise;

    received = 0;
    tail = 0;
    cpl_head = 0;

    read(REG_VERSION, value);
    if (apb.aborted) return;
    if (value != VERSION) bmb_report::fail($sformatf("VERSION reads %08h", value));
    apb.access(0, REG_UNMAPPED, '0, value, slverr);
    if (!apb.aborted && !slverr) bmb_report::fail($sformatf("no PSLVERR on the read of unmapped offset %03h", REG_UNMAPPED));

    write(REG_RING_BASE_LO, tc.ring_base[31:0]);
    write(REG_RING_BASE_HI, 32'(tc.ring_base[AXI_ADDR_W-1:32]));
    write(REG_RING_SIZE, tc.ring_size);
    write(REG_CPL_BASE_LO, tc.cpl_base[31:0]);
    write(REG_CPL_BASE_HI, 32'(tc.cpl_base[AXI_ADDR_W-1:32]));
    write(REG_CPL_SIZE, tc.cpl_size);
    write(REG_CPL_HEAD, 0);
    write(REG_INT_ENABLE, (1 << INT_CPL) | (1 << INT_FETCH_ERR));
    write(REG_CTRL, 1);
    if (apb.aborted) return;
    mon.enable_written = 1;

    next_raise = bmb_report::cycle;
    while (received < tc.ndesc) begin
      if (tail < tc.ndesc && bmb_report::cycle >= next_raise) begin
        if (ramp_tail) begin
          tail = tail + $urandom_range(3, 1);
          if (tail > tc.ndesc) tail = tc.ndesc;
          next_raise = bmb_report::cycle + $urandom_range(ramp_gap_max, 0);
        end else begin
          tail = tc.ndesc;
        end
        write(REG_RING_TAIL, tail);
        if (apb.aborted) return;
        mon.published_tail = tail;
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

    finish();
  endtask

  // Reads CPL_TAIL again after the W1C, because a record that lands in between clears with it
  task service();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] cpl_tail;

    read(REG_INT_STATUS, status);
    if (apb.aborted) return;
    if (status[INT_FETCH_ERR]) bmb_report::fail($sformatf("INT_STATUS %08h reports a descriptor fetch error", status));

    read(REG_CPL_TAIL, cpl_tail);
    while (!apb.aborted && cpl_tail != cpl_head) begin
      while (cpl_head != cpl_tail) begin
        check_record();
        cpl_head = (cpl_head + 1) & (tc.cpl_size - 1);
      end
      write(REG_CPL_HEAD, cpl_head);
      write(REG_INT_STATUS, 1 << INT_CPL);
      read(REG_CPL_TAIL, cpl_tail);
    end
  endtask

  function void check_record();
    data_t record = mem.peek(tc.cpl_base + axi_addr_t'(32 * cpl_head));
    int unsigned index = record[63:32];
    int unsigned status = record[23:16];
    if (received >= tc.ndesc) begin
      bmb_report::fail($sformatf("completion record %0d beyond the %0d descriptors", received, tc.ndesc));
      return;
    end
    if (index != received)
      bmb_report::fail($sformatf("completion record %0d carries ring index %0d", received, index));
    if (status != tc.expect_status[received])
      bmb_report::fail($sformatf("descriptor %0d completed with status %0d, expected %0d", received, status, tc.expect_status[received]));
    received++;
  endfunction

  task finish();
    logic [APB_DATA_W-1:0] value;
    int unsigned polls = 0;

    forever begin
      read(REG_STATUS, value);
      if (apb.aborted) return;
      if (value[STATUS_IDLE]) break;
      if (++polls > idle_polls) bmb_report::fail($sformatf("STATUS %08h, not IDLE after the last record", value));
    end

    read(REG_RING_HEAD, value);
    if (!apb.aborted && value != tc.ndesc) bmb_report::fail($sformatf("RING_HEAD %0d after the run, expected %0d", value, tc.ndesc));
    read(REG_CPL_TAIL, value);
    if (!apb.aborted && value != (tc.ndesc & (tc.cpl_size - 1))) bmb_report::fail($sformatf("CPL_TAIL %0d after the run", value));
    read(REG_INT_STATUS, value);
    if (!apb.aborted && value != 0) bmb_report::fail($sformatf("INT_STATUS %08h after the run", value));
  endtask
endclass
