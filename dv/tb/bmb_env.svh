// Builds the testbench, drives reset and decides the verdict
class bmb_env;
  virtual bmb_axi_if axi;
  virtual bmb_apb_if apb;

  bmb_case tc;
  bmb_axi_mem mem;
  bmb_scoreboard sb;
  bmb_axi_monitor mon;
  bmb_host host;

  int unsigned seed = 1;
  int unsigned watchdog = 20000;
  longint unsigned reset_at = 0;
  int unsigned reset_cycles_first = 8;
  bit reset_done;
  real min_util = 0.0;
  // read-port target that is reported, met or not
  real util_target = 0.0;
  longint unsigned last_active;
  longint unsigned longest_quiet;
  bit started;

  function new(virtual bmb_axi_if axi, virtual bmb_apb_if apb);
    string dir;
    this.axi = axi;
    this.apb = apb;
    if (!$value$plusargs("case=%s", dir)) begin
      $display("FAIL unknown: no +case=DIR");
      $fatal(1);
    end
    tc = new(dir);
    bmb_report::case_name = tc.name;
    mem = new(axi, tc);
    sb = new(tc);
    mon = new(axi, apb, tc, sb);
    mon.mem = mem;
    host = new(apb, tc, mem, mon);
    started = 0;
    reset_done = 0;
  endfunction

  function void configure();
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("min_util=%f", min_util));
    void'($value$plusargs("util_target=%f", util_target));
    void'($urandom(seed));
    mem.configure();
    host.configure();
  endfunction

  task run();
    configure();
    tc.load();
    mem.arm_faults();
    apb.rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.release_count = 0;
    started = 1;
    fork
      drive_reset();
    join_none
    host.run();

    // Nothing new may start once the ring is drained
    mon.expect_quiet = 1;
    repeat (64) @(posedge apb.clk);
    finish();
  endtask

  // Reset from time 0, then once more in mid-run at +reset_at or when a host action asks for it
  task drive_reset();
    int unsigned low;
    repeat (reset_cycles_first) @(posedge apb.clk);
    apb.rst_n <= 1'b1;
    apb.release_count++;

    forever begin
      @(posedge apb.clk);
      if (host.done) return;
      if (host.reset_request != 0) begin
        low = host.reset_request;
        host.reset_request = 0;
      end else if (reset_at != 0 && !reset_done && bmb_report::cycle >= reset_at) begin
        low = $urandom_range(12, 3);
      end else if (host.reset_armed && mon.reset_event(host.reset_event, host.reset_param, bmb_report::cycle)) begin
        low = host.reset_length;
        bmb_report::note($sformatf("reset on %s %0h", host.reset_event, host.reset_param));
      end else begin
        continue;
      end
      bmb_report::note($sformatf("reset asserted for %0d cycles, %0d of %0d records in, %s", low, host.received, tc.ndesc, mon.traffic()));
      apb.rst_n <= 1'b0;
      reset_done = 1;
      repeat (low) @(posedge apb.clk);
      apb.rst_n <= 1'b1;
      apb.release_count++;
    end
  endtask

  function void tick();
    if (!started) return;
    bmb_report::cycle++;
    mem.tick(bmb_report::cycle);
    mon.tick(bmb_report::cycle);

    if (!axi.rst_n || (axi.arvalid && axi.arready) || (axi.rvalid && axi.rready) || (axi.awvalid && axi.awready) ||
        (axi.wvalid && axi.wready) || (axi.bvalid && axi.bready))
      last_active = bmb_report::cycle;
    else if (watchdog != 0 && bmb_report::cycle - last_active > watchdog)
      bmb_report::fail($sformatf("watchdog: no AXI handshake for %0d cycles, %0d of %0d records in, host %s, %s, ARVALID %0b AWVALID %0b%s AWREADY %0b WVALID %0b WREADY %0b",
                                 watchdog, host.received, tc.ndesc, host.waiting_irq ? "waiting for IRQ" : "busy", mon.traffic(),
                                 axi.arvalid, axi.awvalid, axi.awvalid ? $sformatf(" (%010h LEN %0d)", axi.awaddr, axi.awlen) : "",
                                 axi.awready, axi.wvalid, axi.wready));
    if (bmb_report::cycle - last_active > longest_quiet) longest_quiet = bmb_report::cycle - last_active;
  endfunction

  function void finish();
    sb.write_file({tc.dir, "/written.hex"});
    if (reset_at != 0 && !reset_done) bmb_report::fail($sformatf("run ended before reset_at=%0d, reset not tested", reset_at));
    if (host.reset_armed) bmb_report::fail($sformatf("run ended before the reset on %s %0h, reset not tested", host.reset_event, host.reset_param));
    mon.final_check();
    bmb_report::note($sformatf("longest stretch without an AXI handshake %0d cycles, watchdog %0d", longest_quiet, watchdog));
    $display("%s", mon.utilization());
    $display("%s", mon.token_rate());
    if (util_target != 0.0)
      $display("target read-port utilization %.1f%% against the %.0f%% target, %s", mon.utilization_pct(), util_target,
               mon.utilization_pct() >= util_target ? "met" : "missed");
    if (mon.utilization_pct() < min_util)
      bmb_report::fail($sformatf("read-port utilization %.2f%% below %.1f%%", mon.utilization_pct(), min_util));
    if (bmb_report::failed) return;
    $display("PASS %s", tc.name);
    $fflush();
    $finish;
  endfunction
endclass
