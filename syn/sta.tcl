# Setup timing of the synthesized netlist at the slow corner
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
source $::env(PLATFORM_DIR)/setRC.tcl

# The reset has no buffer tree before placement, so its fanout would swamp every path
set_false_path -from [get_ports i_rst_n]

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary
report_worst_slack -max -digits 1
report_tns -digits 1

# No constrained path counts as a failure, as does negative slack
set worst [worst_slack -max]
if {$worst > 1e20} {
  puts "FAIL sta: no constrained path"
  exit 1
}
if {$worst < 0} {
  puts "FAIL sta: worst setup slack [format %.1f $worst] ps"
  exit 1
}
puts "PASS sta: worst setup slack [format %.1f $worst] ps"
