// Simulation model of the ASAP7 fakeram7_64x256 macro, pins as in its Liberty view
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int DEPTH = 64;

  logic [255:0] mem             [DEPTH];
  logic         control_unknown;

  // X on an enable, or on the address of an access, corrupts what it could reach
`ifdef VERILATOR
  assign control_unknown = 1'b0;
`else
  assign control_unknown = (ce_in === 1'bx) || (ce_in === 1'b1 && ^{we_in, addr_in} === 1'bx);
`endif

  // rd_out changes only on a read and holds through writes and idle cycles, as
  // on a compiled SRAM. The RAM wrappers rely on this.
  always_ff @(posedge clk) begin
    if (control_unknown) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int row = 0; row < DEPTH; row++) begin
          mem[row] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
