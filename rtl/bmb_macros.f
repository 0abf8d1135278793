// Simulation models of the SRAM macros, for the macro build and the netlist
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
