$RTL/bmb_pkg.sv
$RTL/bmb_tables_pkg.sv
$RTL/common/bmb_ram_1r1w.sv
$RTL/bmb_norm_pkg.sv
$RTL/bmb_norm_recip.sv
$RTL/bmb_norm_lanes.sv
$RTL/bmb_norm_ctrl.sv
$RTL/bmb_norm.sv
$RTL/bmb_smax_pkg.sv
$RTL/bmb_smax_score.sv
$RTL/bmb_smax_exp.sv
$RTL/bmb_smax_pquant.sv
$RTL/bmb_smax_row.sv
$RTL/bmb_smax_cand.sv
$RTL/bmb_smax_ctrl.sv
$RTL/bmb_smax.sv
dv/unit/smax/tb_bmb_smax.sv
