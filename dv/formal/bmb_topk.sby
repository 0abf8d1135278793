[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bmb_topk_formal bmb_pkg.sv bmb_topk.sv bmb_topk_formal.sv
prep -flatten -top bmb_topk_formal
memory_map
opt -fast

[files]
../../rtl/bmb_pkg.sv
../../rtl/bmb_topk.sv
bmb_topk_formal.sv
