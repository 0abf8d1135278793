# Timing constraints for bmb_top and for each unit laid out as its own top, times in ps
current_design $::env(DESIGN_NAME)

set clock_period 2500

# Pins of the block
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Ports between units. A path leaves one unit and enters the next in one period,
# so the two halves add up to it. The earliest a neighbour's output can change is
# one flop clock-to-Q after the edge (about 34 ps at BC), so each side assumes 30 ps
# on its inputs and holds its outputs for 30 ps, which a flop output always does.
set unit_delay_max 1250
set unit_input_delay_min 30
set unit_output_delay_min -30

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Unit budgets on every port, the reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $unit_delay_max -clock core_clock $data_inputs
set_input_delay -min $unit_input_delay_min -clock core_clock $data_inputs
set_output_delay -max $unit_delay_max -clock core_clock [all_outputs]
set_output_delay -min $unit_output_delay_min -clock core_clock [all_outputs]

# Ports that are pins of the block keep the block delays. A unit names them as
# the block does (bmb_rdma's o_araddr is the block's o_araddr), and the reset
# reaches every unit straight from its pin.
set block_pins {
  i_rst_n
  i_psel i_penable i_pwrite i_paddr i_pwdata o_prdata o_pready o_pslverr o_irq
  o_arvalid i_arready o_arid o_araddr o_arlen o_arsize o_arburst
  i_rvalid o_rready i_rid i_rdata i_rresp i_rlast
  o_awvalid i_awready o_awid o_awaddr o_awlen o_awsize o_awburst
  o_wvalid i_wready o_wdata o_wstrb o_wlast
  i_bvalid o_bready i_bid i_bresp
}
foreach pin $block_pins {
  set port [get_ports -quiet $pin]
  if {[llength $port] == 0} {
    continue
  }
  if {[string index $pin 0] eq "i"} {
    set_input_delay -max $input_delay_max -clock core_clock $port
    set_input_delay -min $input_delay_min -clock core_clock $port
  } else {
    set_output_delay -max $output_delay_max -clock core_clock $port
    set_output_delay -min $output_delay_min -clock core_clock $port
  }
}

# Port drive and load, in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
