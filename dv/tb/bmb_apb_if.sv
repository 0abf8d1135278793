// APB port, interrupt and reset of bmb_top as the host sees them
interface bmb_apb_if
  import bmb_pkg::*;
(
    input logic clk
);

  logic                  rst_n;

  // Counts reset releases, so the host can start an access in the first cycle out of reset
  int unsigned           release_count;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

endinterface
