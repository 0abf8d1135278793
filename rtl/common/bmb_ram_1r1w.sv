// One-read one-write RAM, flops or fakeregfile tiles
module bmb_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 1024
) (
    input  logic                     i_clk,
    // Read data is valid the cycle after i_re and held until the next read.
    // A read of the address being written in the same cycle returns the old data.
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int FLOP_LIMIT_BITS = 4096;

  // fakeregfile_64x64
  localparam int WIDE_DEPTH = 64;
  localparam int WIDE_WIDTH = 64;
  localparam int WIDE_TILES = WIDTH / WIDE_WIDTH;

  // fakeregfile_32x46
  localparam int NARROW_DEPTH = 32;
  localparam int NARROW_WIDTH = 46;
  localparam int NARROW_ADDR_WIDTH = 5;
  localparam int NARROW_TILES = (WIDTH + NARROW_WIDTH - 1) / NARROW_WIDTH;
  localparam int NARROW_PADDED = NARROW_TILES * NARROW_WIDTH;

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
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (DEPTH == WIDE_DEPTH && WIDTH % WIDE_WIDTH == 0) begin : g_regfile_wide
    for (genvar tile = 0; tile < WIDE_TILES; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata[tile*WIDE_WIDTH+:WIDE_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata[tile*WIDE_WIDTH+:WIDE_WIDTH]),
          .wmask_in ({WIDE_WIDTH{1'b1}})
      );
    end

  end else if (DEPTH <= NARROW_DEPTH) begin : g_regfile_narrow
    // Pad the data to whole tiles and the address to 5 bits. Padding bits are
    // written as 0 and their read data is dropped.
    logic [NARROW_ADDR_WIDTH-1:0] raddr;
    logic [NARROW_ADDR_WIDTH-1:0] waddr;
    logic [    NARROW_PADDED-1:0] wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    NARROW_PADDED-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign raddr   = NARROW_ADDR_WIDTH'(i_raddr);
    assign waddr   = NARROW_ADDR_WIDTH'(i_waddr);
    assign wdata   = NARROW_PADDED'(i_wdata);
    assign o_rdata = rdata[WIDTH-1:0];

    for (genvar tile = 0; tile < NARROW_TILES; tile++) begin : g_tile
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (raddr),
          .rdata_out(rdata[tile*NARROW_WIDTH+:NARROW_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (waddr),
          .wdata_in (wdata[tile*NARROW_WIDTH+:NARROW_WIDTH]),
          .wmask_in ({NARROW_WIDTH{1'b1}})
      );
    end

  end else begin : g_unmapped
    $error("bmb_ram_1r1w: no macro mapping for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

  // Assertions
`ifndef SYNTHESIS
  a_raddr_in_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH)
  else $error("bmb_ram_1r1w: read address %0d beyond depth %0d", i_raddr, DEPTH);

  a_waddr_in_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH)
  else $error("bmb_ram_1r1w: write address %0d beyond depth %0d", i_waddr, DEPTH);
`endif

endmodule
