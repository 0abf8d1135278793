// Top-level testbench of bmb_top
module tb_top;
  import bmb_pkg::*;
  import bmb_tb_pkg::*;

  `include "bmb_top_harness.svh"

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
  desc_queue_full : cover property (@(posedge clk) events_r.desc_queue_full);

endmodule
