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

  // FP8 page reads
  fp8_nan_byte : cover property (@(posedge clk) events_r.fp8_nan_byte);
  fp8_subnormal_byte : cover property (@(posedge clk) events_r.fp8_subnormal_byte);
  fp8_v_after_next_k : cover property (@(posedge clk) events_r.fp8_v_after_next_k);
  fp8_append_tie : cover property (@(posedge clk) events_r.fp8_append_tie);
  fp8_k_exp_1 : cover property (@(posedge clk) events_r.fp8_k_exp[1]);
  fp8_k_exp_2 : cover property (@(posedge clk) events_r.fp8_k_exp[2]);
  fp8_k_exp_3 : cover property (@(posedge clk) events_r.fp8_k_exp[3]);
  fp8_k_exp_4 : cover property (@(posedge clk) events_r.fp8_k_exp[4]);
  fp8_k_exp_5 : cover property (@(posedge clk) events_r.fp8_k_exp[5]);
  fp8_k_exp_6 : cover property (@(posedge clk) events_r.fp8_k_exp[6]);
  fp8_k_exp_7 : cover property (@(posedge clk) events_r.fp8_k_exp[7]);
  fp8_k_exp_8 : cover property (@(posedge clk) events_r.fp8_k_exp[8]);
  fp8_k_exp_9 : cover property (@(posedge clk) events_r.fp8_k_exp[9]);
  fp8_k_exp_10 : cover property (@(posedge clk) events_r.fp8_k_exp[10]);
  fp8_k_exp_11 : cover property (@(posedge clk) events_r.fp8_k_exp[11]);
  fp8_k_exp_12 : cover property (@(posedge clk) events_r.fp8_k_exp[12]);
  fp8_k_exp_13 : cover property (@(posedge clk) events_r.fp8_k_exp[13]);
  fp8_k_exp_14 : cover property (@(posedge clk) events_r.fp8_k_exp[14]);
  fp8_k_exp_15 : cover property (@(posedge clk) events_r.fp8_k_exp[15]);
  fp8_v_exp_1 : cover property (@(posedge clk) events_r.fp8_v_exp[1]);
  fp8_v_exp_2 : cover property (@(posedge clk) events_r.fp8_v_exp[2]);
  fp8_v_exp_3 : cover property (@(posedge clk) events_r.fp8_v_exp[3]);
  fp8_v_exp_4 : cover property (@(posedge clk) events_r.fp8_v_exp[4]);
  fp8_v_exp_5 : cover property (@(posedge clk) events_r.fp8_v_exp[5]);
  fp8_v_exp_6 : cover property (@(posedge clk) events_r.fp8_v_exp[6]);
  fp8_v_exp_7 : cover property (@(posedge clk) events_r.fp8_v_exp[7]);
  fp8_v_exp_8 : cover property (@(posedge clk) events_r.fp8_v_exp[8]);
  fp8_v_exp_9 : cover property (@(posedge clk) events_r.fp8_v_exp[9]);
  fp8_v_exp_10 : cover property (@(posedge clk) events_r.fp8_v_exp[10]);
  fp8_v_exp_11 : cover property (@(posedge clk) events_r.fp8_v_exp[11]);
  fp8_v_exp_12 : cover property (@(posedge clk) events_r.fp8_v_exp[12]);
  fp8_v_exp_13 : cover property (@(posedge clk) events_r.fp8_v_exp[13]);
  fp8_v_exp_14 : cover property (@(posedge clk) events_r.fp8_v_exp[14]);
  fp8_v_exp_15 : cover property (@(posedge clk) events_r.fp8_v_exp[15]);

  // INT4 page reads
  int4_g0 : cover property (@(posedge clk) events_r.int4_g0);
  int4_g15 : cover property (@(posedge clk) events_r.int4_g15);
  int4_minus8 : cover property (@(posedge clk) events_r.int4_minus8);
  int4_d64_group_0 : cover property (@(posedge clk) events_r.int4_d64_group[0]);
  int4_d64_group_1 : cover property (@(posedge clk) events_r.int4_d64_group[1]);
  int4_d128_group_0 : cover property (@(posedge clk) events_r.int4_d128_group[0]);
  int4_d128_group_1 : cover property (@(posedge clk) events_r.int4_d128_group[1]);
  int4_d128_group_2 : cover property (@(posedge clk) events_r.int4_d128_group[2]);
  int4_d128_group_3 : cover property (@(posedge clk) events_r.int4_d128_group[3]);

  // Sparse tiles
  sparse_c0_tile : cover property (@(posedge clk) events_r.sparse_c0_tile);
  sparse_c_below_top_k : cover property (@(posedge clk) events_r.sparse_c_below_top_k);
  sparse_tie_at_boundary : cover property (@(posedge clk) events_r.sparse_tie_at_boundary);
  sparse_saturated_key : cover property (@(posedge clk) events_r.sparse_saturated_key);
  sparse_s_hoisted : cover property (@(posedge clk) events_r.sparse_s_hoisted);
  sparse_a_aborted : cover property (@(posedge clk) events_r.sparse_a_aborted);

endmodule
