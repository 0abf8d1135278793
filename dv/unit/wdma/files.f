$RTL/bmb_pkg.sv
$RTL/common/bmb_ram_1r1w.sv
$RTL/macros/fakeregfile_64x64.sv
$RTL/macros/fakeregfile_32x46.sv
$RTL/bmb_wdma.sv
dv/unit/wdma/tb_bmb_wdma.sv
