[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bmb_pend_formal bmb_pkg.sv bmb_sched_pkg.sv bmb_sched_seq.sv bmb_sched_pend.sv bmb_pend_formal.sv
prep -flatten -top bmb_pend_formal
memory_map
opt -fast

[files]
../../rtl/bmb_pkg.sv
../../rtl/bmb_sched_pkg.sv
../../rtl/bmb_sched_seq.sv
../../rtl/bmb_sched_pend.sv
bmb_pend_formal.sv
