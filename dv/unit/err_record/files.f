$RTL/bmb_pkg.sv
$RTL/bmb_cmdq_abort.sv
dv/unit/err_record/tb_bmb_err_record.sv
