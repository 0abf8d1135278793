// Behavioral build
rtl/bmb_pkg.sv
rtl/common/bmb_ram_1r1w.sv
rtl/common/bmb_ram_sp.sv
// units
