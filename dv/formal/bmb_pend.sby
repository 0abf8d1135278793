[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bmb_pend_formal bmb_pkg.sv bmb_sched_pkg.sv bmb_sched_fifo.sv bmb_sched_seq.sv bmb_sched_pend.sv bmb_sched_burst.sv bmb_pend_formal.sv
prep -flatten -top bmb_pend_formal
memory_map
opt -fast

[files]
../../rtl/bmb_pkg.sv
../../rtl/bmb_sched_pkg.sv
../../rtl/bmb_sched_fifo.sv
../../rtl/bmb_sched_seq.sv
../../rtl/bmb_sched_pend.sv
../../rtl/bmb_sched_burst.sv
bmb_pend_formal.sv
