$RTL/bmb_pkg.sv
$RTL/common/bmb_ram_sp.sv
$RTL/bmb_rdma.sv
$RTL/bmb_kvbuf.sv
dv/unit/rdma_kvbuf/tb_bmb_rdma_kvbuf.sv
