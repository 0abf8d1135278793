$RTL/bmb_pkg.sv
$RTL/common/bmb_ram_1r1w.sv
$RTL/bmb_sched_pkg.sv
$RTL/bmb_sched_fifo.sv
$RTL/bmb_sched_plan.sv
$RTL/bmb_sched_pend.sv
$RTL/bmb_sched_burst.sv
$RTL/bmb_sched_seq.sv
$RTL/bmb_sched.sv
$RTL/bmb_bwalk.sv
dv/unit/sched/tb_bmb_sched_steps.sv
dv/unit/sched/tb_bmb_sched.sv
