// Top-level testbench of bmb_top
module tb_top;
  import bmb_pkg::*;
  import bmb_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  bmb_axi_if axi (.clk(clk));
  bmb_apb_if apb (.clk(clk));

  assign axi.rst_n = apb.rst_n;

  bmb_top u_top (
      .i_clk(clk),
      .i_rst_n(apb.rst_n),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .o_prdata(apb.prdata),
      .o_pready(apb.pready),
      .o_pslverr(apb.pslverr),
      .o_arvalid(axi.arvalid),
      .i_arready(axi.arready),
      .o_arid(axi.arid),
      .o_araddr(axi.araddr),
      .o_arlen(axi.arlen),
      .o_arsize(axi.arsize),
      .o_arburst(axi.arburst),
      .i_rvalid(axi.rvalid),
      .o_rready(axi.rready),
      .i_rid(axi.rid),
      .i_rdata(axi.rdata),
      .i_rresp(axi.rresp),
      .i_rlast(axi.rlast),
      .o_awvalid(axi.awvalid),
      .i_awready(axi.awready),
      .o_awid(axi.awid),
      .o_awaddr(axi.awaddr),
      .o_awlen(axi.awlen),
      .o_awsize(axi.awsize),
      .o_awburst(axi.awburst),
      .o_wvalid(axi.wvalid),
      .i_wready(axi.wready),
      .o_wdata(axi.wdata),
      .o_wstrb(axi.wstrb),
      .o_wlast(axi.wlast),
      .i_bvalid(axi.bvalid),
      .o_bready(axi.bready),
      .i_bid(axi.bid),
      .i_bresp(axi.bresp),
      .o_irq(apb.irq)
  );

  bmb_env env;
  cover_events_t events_r;

  initial begin
    env = new(axi, apb);
    env.run();
  end

  always @(posedge clk) begin
    if (env != null) begin
      env.tick();
      events_r <= env.mon.events;
    end
  end

  function automatic void tb_fail(string reason);
    bmb_report::fail(reason);
  endfunction

  // Master channels hold valid and payload until taken
  ar_hold :
  assert property (@(posedge clk) disable iff (!apb.rst_n)
      axi.arvalid && !axi.arready |=> axi.arvalid && $stable({axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst}))
  else tb_fail("ARVALID dropped or AR payload changed while ARREADY was low");

  aw_hold :
  assert property (@(posedge clk) disable iff (!apb.rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid && $stable({axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst}))
  else tb_fail("AWVALID dropped or AW payload changed while AWREADY was low");

  w_hold :
  assert property (@(posedge clk) disable iff (!apb.rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable({axi.wdata, axi.wstrb, axi.wlast}))
  else tb_fail("WVALID dropped or W payload changed while WREADY was low");

  // Test plan cover points, one cycle after the monitor saw them
  all_read_ids_busy : cover property (@(posedge clk) events_r.all_ids_busy);
  read_out_of_order : cover property (@(posedge clk) events_r.r_out_of_order);
  read_interleaved : cover property (@(posedge clk) events_r.r_interleaved);
  rready_at_full_load : cover property (@(posedge clk) events_r.r_taken_at_full_load);
  lse_empty_row : cover property (@(posedge clk) events_r.lse_empty_row);
  append_new_page : cover property (@(posedge clk) events_r.append_new_page);
  read_after_append : cover property (@(posedge clk) events_r.read_after_append);
  one_page_back_to_back : cover property (@(posedge clk) events_r.one_page_back_to_back);
  reset_in_traffic : cover property (@(posedge clk) events_r.reset_in_traffic);
  abort_reads_in_flight : cover property (@(posedge clk) events_r.abort_reads_in_flight);
  cancelled_slot : cover property (@(posedge clk) events_r.cancelled_slot);
  withdrawn_append : cover property (@(posedge clk) events_r.withdrawn_append);

endmodule
