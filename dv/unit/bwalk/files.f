$RTL/bmb_pkg.sv
$RTL/common/bmb_ram_1r1w.sv
$RTL/macros/fakeregfile_32x46.sv
$RTL/bmb_bwalk.sv
dv/unit/bwalk/tb_bmb_bwalk.sv
