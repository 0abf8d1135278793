// Behavioral build
rtl/bmb_pkg.sv
rtl/bmb_tables_pkg.sv
rtl/bmb_norm_pkg.sv
rtl/bmb_sched_pkg.sv
rtl/bmb_smax_pkg.sv
rtl/common/bmb_ram_1r1w.sv
rtl/common/bmb_ram_sp.sv
// units
rtl/bmb_bwalk.sv
rtl/bmb_cmdq.sv
rtl/bmb_cmdq_abort.sv
rtl/bmb_csr.sv
rtl/bmb_kvapp.sv
rtl/bmb_kvbuf.sv
rtl/bmb_kvdec.sv
rtl/bmb_mac.sv
rtl/bmb_mac_acc.sv
rtl/bmb_mac_array.sv
rtl/bmb_mac_ctrl.sv
rtl/bmb_mac_score.sv
rtl/bmb_norm.sv
rtl/bmb_norm_ctrl.sv
rtl/bmb_norm_lanes.sv
rtl/bmb_norm_recip.sv
rtl/bmb_qload.sv
rtl/bmb_quant.sv
rtl/bmb_rdma.sv
rtl/bmb_sched.sv
rtl/bmb_sched_burst.sv
rtl/bmb_sched_fifo.sv
rtl/bmb_sched_pend.sv
rtl/bmb_sched_plan.sv
rtl/bmb_sched_seq.sv
rtl/bmb_smax.sv
rtl/bmb_smax_cand.sv
rtl/bmb_smax_ctrl.sv
rtl/bmb_smax_exp.sv
rtl/bmb_smax_pquant.sv
rtl/bmb_smax_row.sv
rtl/bmb_smax_score.sv
rtl/bmb_top.sv
rtl/bmb_topk.sv
rtl/bmb_wdma.sv
