[tasks]
ids
all
cover

[options]
ids: mode prove
ids: depth 2
all: mode prove
all: depth 3
cover: mode cover
cover: depth 16

[engines]
ids: smtbmc bitwuzla
all: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bmb_rob_formal bmb_pkg.sv bmb_ram_sp.sv bmb_rdma.sv bmb_kvbuf.sv bmb_rob_formal.sv
prep -flatten -top bmb_rob_formal
memory_map
opt -fast
ids: chformal -remove c:*g_slot* c:h_slots c:p_write_not_ready c:p_scale_not_ready c:p_credit_not_ready c:p_beat_of_owner c:p_scale_of_owner c:h_gens

[files]
../../rtl/bmb_pkg.sv
../../rtl/common/bmb_ram_sp.sv
../../rtl/bmb_rdma.sv
../../rtl/bmb_kvbuf.sv
bmb_rob_formal.sv
