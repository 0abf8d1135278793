$RTL/bmb_pkg.sv
$RTL/bmb_tables_pkg.sv
$RTL/bmb_sched_pkg.sv
$RTL/common/bmb_ram_sp.sv
$RTL/common/bmb_ram_1r1w.sv
$RTL/macros/fakeram7_64x256.sv
$RTL/bmb_quant.sv
$RTL/bmb_qload.sv
$RTL/bmb_kvapp.sv
dv/unit/quant/tb_bmb_quant.sv
