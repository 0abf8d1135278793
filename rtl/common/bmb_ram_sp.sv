// Single-port RAM, flops or fakeram7_64x256 tiles
module bmb_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_ce,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    // Valid the cycle after a read and held until the next read
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 256;
  localparam int TILES = WIDTH / MACRO_WIDTH;

`ifdef BMB_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACROS = MACRO_BUILD && DEPTH * WIDTH > FLOP_LIMIT_BITS;

  // Flops in the behavioral build and for small arrays
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (DEPTH == MACRO_DEPTH && WIDTH % MACRO_WIDTH == 0) begin : g_fakeram
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (o_rdata[tile*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

  end else begin : g_unmapped
    $error("bmb_ram_sp: no macro mapping for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

  // Assertions
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_ce |-> 32'(i_addr) < DEPTH)
  else $error("bmb_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
