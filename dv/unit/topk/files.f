$RTL/bmb_pkg.sv
$RTL/bmb_topk.sv
dv/unit/topk/tb_bmb_topk.sv
