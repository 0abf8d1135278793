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
# on its inputs and holds its outputs for 30 ps.
set unit_delay_max 1250
set unit_input_delay_min 30
set unit_output_delay_min -30

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Ports that are pins of the block keep the block delays, the reset included. A
# unit names them as the block does (bmb_rdma's o_araddr is the block's o_araddr),
# and the reset reaches every unit straight from its pin.
set block_pins {
  i_rst_n
  i_psel i_penable i_pwrite i_paddr i_pwdata o_prdata o_pready o_pslverr o_irq
  o_arvalid i_arready o_arid o_araddr o_arlen o_arsize o_arburst
  i_rvalid o_rready i_rid i_rdata i_rresp i_rlast
  o_awvalid i_awready o_awid o_awaddr o_awlen o_awsize o_awburst
  o_wvalid i_wready o_wdata o_wstrb o_wlast
  i_bvalid o_bready i_bid i_bresp
}
set data_inputs [all_inputs -no_clocks]
set pin_inputs {}
set pin_outputs {}
set unit_inputs {}
set unit_outputs {}
foreach port $data_inputs {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  if {$name in $block_pins} {
    lappend pin_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  if {$name in $block_pins} {
    lappend pin_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# Block pins
if {[llength $pin_inputs] > 0} {
  set_input_delay -max $input_delay_max -clock core_clock $pin_inputs
  set_input_delay -min $input_delay_min -clock core_clock $pin_inputs
}
if {[llength $pin_outputs] > 0} {
  set_output_delay -max $output_delay_max -clock core_clock $pin_outputs
  set_output_delay -min $output_delay_min -clock core_clock $pin_outputs
}

# Unit ports are timed from the clock at a register of this unit, because the
# neighbour launches and captures on its own branch of the same tree. Taken from
# the ideal edge, every input would be delayed by the whole insertion delay to
# meet hold, and every output would lose it from its setup budget.
if {[llength $unit_inputs] + [llength $unit_outputs] > 0} {
  set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -max $unit_delay_max -clock core_clock -reference_pin $reference $unit_inputs
  set_input_delay -min $unit_input_delay_min -clock core_clock -reference_pin $reference $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max $unit_delay_max -clock core_clock -reference_pin $reference $unit_outputs
  set_output_delay -min $unit_output_delay_min -clock core_clock -reference_pin $reference $unit_outputs
}

# Port drive and load, in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
