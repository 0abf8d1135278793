// Simulation model of the ASAP7 fakeregfile_64x64 macro, pins as in its Liberty view
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int DEPTH = 64;

  logic [63:0] mem           [DEPTH];
  logic        read_unknown;
  logic        write_unknown;

  // X on an enable, or on the address of an access, corrupts what it could reach
`ifdef VERILATOR
  assign read_unknown  = 1'b0;
  assign write_unknown = 1'b0;
`else
  assign read_unknown  = (ren_in === 1'bx) || (ren_in === 1'b1 && ^raddr_in === 1'bx);
  assign write_unknown = (wen_in === 1'bx) || (wen_in === 1'b1 && ^waddr_in === 1'bx);
`endif

  // A set wmask_in bit writes that bit. A read of the row being written in the
  // same cycle returns the old contents.
  always_ff @(posedge wclk) begin
    if (write_unknown) begin
      for (int row = 0; row < DEPTH; row++) begin
        mem[row] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // rdata_out changes only on a read and holds otherwise. The RAM wrappers rely on this.
  always_ff @(posedge rclk) begin
    if (read_unknown) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
