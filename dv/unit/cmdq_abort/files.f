$RTL/bmb_pkg.sv
$RTL/bmb_cmdq_abort.sv
dv/unit/cmdq_abort/tb_bmb_cmdq_abort.sv
