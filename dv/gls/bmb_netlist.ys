# Generic netlist of bmb_top through the synthesis frontend

# Options as in the flow's read_slang
read_slang -f rtl/bmb_syn.f -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top bmb_top --blackboxed-module fakeram7_64x256 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46 rtl/macros/fakeram7_64x256.sv rtl/macros/fakeregfile_64x64.sv rtl/macros/fakeregfile_32x46.sv
setattr -unset init
hierarchy -check -top bmb_top
proc
opt_clean

# Cells that write_verilog cannot express, or expresses wrongly for Verilator. A
# part-select at a variable offset comes out as one that can start below bit 0, and
# Verilator returns zero in every bit of it, so those cells are mapped to multiplexers.
bwmuxmap
techmap -map +/techmap.v t:$shift t:$shiftx
opt_clean

# The frontend passes the localparams of the macro models to their instances as parameters
setparam -unset DEPTH t:fake*
