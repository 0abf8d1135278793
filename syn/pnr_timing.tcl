# Sign-off figures of a finished layout, by corner, from the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
proc square_microns {value} {
  global dbu
  return [expr {double($value) / $dbu / $dbu}]
}

# Cells and macros, without fill and tap cells
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [square_microns [expr {[$master getWidth] * [$master getHeight]}]]
  if {$type eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [square_microns [expr {[$core dx] * [$core dy]}]]

# A signal net with more than one pin must carry wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_pnr_timing.rpt w]
puts $report "cells $cells"
puts $report "cell_area [format %.1f $cell_area]"
puts $report "macros $macros"
puts $report "macro_area [format %.1f $macro_area]"
puts $report "utilization [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"
puts $report "unrouted $unrouted"
dict for {name value} [env_var_or_empty VERILOG_TOP_PARAMS] {
  puts $report "param_$name $value"
}
foreach corner $::env(CORNERS) {
  puts $report "setup_$corner [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $report "hold_$corner [format %.1f [sta::worst_slack -corner $corner -min]]"
}
close $report

# Worst paths by corner, for the failure notes. Paths that cross the unit from
# an input to an output go in their own group, because their budget is zero.
group_path -name feedthrough -from [all_inputs -no_clocks] -to [all_outputs]
foreach corner $::env(CORNERS) {
  report_checks -scenes $corner -path_delay max -group_path_count 1 -format end \
    > $::env(REPORTS_DIR)/6_pnr_groups_$corner.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 1 -format end \
    >> $::env(REPORTS_DIR)/6_pnr_groups_$corner.rpt
  report_checks -scenes $corner -path_delay max -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/6_pnr_paths_$corner.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 5 -format end \
    >> $::env(REPORTS_DIR)/6_pnr_paths_$corner.rpt
  report_checks -scenes $corner -path_delay min_max -fields {slew capacitance fanout} \
    >> $::env(REPORTS_DIR)/6_pnr_paths_$corner.rpt
}
