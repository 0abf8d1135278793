$RTL/bmb_pkg.sv
$RTL/common/bmb_ram_1r1w.sv
$RTL/bmb_mac_array.sv
$RTL/bmb_mac_score.sv
$RTL/bmb_mac_acc.sv
$RTL/bmb_kvdec.sv
$RTL/bmb_mac_ctrl.sv
$RTL/bmb_mac.sv
dv/unit/mac/tb_bmb_mac.sv
