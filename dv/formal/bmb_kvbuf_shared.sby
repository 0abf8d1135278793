[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bmb_kvbuf_shared_formal bmb_pkg.sv bmb_ram_sp.sv bmb_kvbuf.sv bmb_kvbuf_shared_formal.sv
prep -flatten -top bmb_kvbuf_shared_formal
opt -fast

[files]
../../rtl/bmb_pkg.sv
../../rtl/common/bmb_ram_sp.sv
../../rtl/bmb_kvbuf.sv
bmb_kvbuf_shared_formal.sv
