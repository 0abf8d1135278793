// Control outputs of the bmb_top netlist out of an X start, run in Icarus
`timescale 1ns / 1ps

module tb_bmb_gls_x;
  import bmb_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 300;
  localparam int TAIL_CYCLES = 50;
  localparam int PREADY_TIMEOUT = 16;
  localparam int MAX_REPORTS = 20;

  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h03c;
  localparam logic [APB_DATA_W-1:0] INT_ENABLE_ALL = 32'h7;

  logic                  clk;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  rready;
  logic                  awvalid;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;
  logic                  irq;

  logic                  checking;
  int                    cycle;
  int                    unknown_cycles;
  int                    errors;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // AXI inputs stay idle and known, no memory answers
  bmb_top u_top (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr),
      .o_arvalid(arvalid),
      .i_arready(1'b1),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .i_rvalid (1'b0),
      .o_rready (rready),
      .i_rid    ('0),
      .i_rdata  ('0),
      .i_rresp  (2'b00),
      .i_rlast  (1'b0),
      .o_awvalid(awvalid),
      .i_awready(1'b1),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_wvalid (wvalid),
      .i_wready (1'b1),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .i_bvalid (1'b0),
      .o_bready (bready),
      .i_bid    ('0),
      .i_bresp  (2'b00),
      .o_irq    (irq)
  );

  // The check samples on the falling edge, when the outputs of the cycle have settled. It
  // uses a reduction XOR, because $isunknown in Icarus 13 flags a known concatenation.
  always @(negedge clk) begin
    if (checking) begin
      cycle++;
      if ((^{arvalid, rready, awvalid, wvalid, bready, pready, pslverr, irq}) === 1'bx) begin
        unknown_cycles++;
        if (unknown_cycles <= MAX_REPORTS) begin
          $display(
              "X in cycle %0d: arvalid %b rready %b awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
              cycle, arvalid, rready, awvalid, wvalid, bready, pready, pslverr, irq);
        end
      end
    end
  end

  // APB access
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data_in,
                            output logic [APB_DATA_W-1:0] data_out, output logic error);
    int waited;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data_in;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < PREADY_TIMEOUT);
    if (pready !== 1'b1) begin
      errors++;
      $display("no PREADY within %0d cycles for the access to %03h", PREADY_TIMEOUT, addr);
    end
    data_out = prdata;
    error    = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] mask,
                             input logic [APB_DATA_W-1:0] value);
    logic [APB_DATA_W-1:0] data;
    logic                  error;
    apb_access(1'b0, addr, '0, data, error);
    if (error !== 1'b0 || (data & mask) !== value) begin
      errors++;
      $display("read of %03h gave %h with PSLVERR %b, expected %h under mask %h", addr, data,
               error, value, mask);
    end
  endtask

  initial begin
    logic [APB_DATA_W-1:0] data;
    logic                  error;

    checking = 1'b0;
    cycle = 0;
    unknown_cycles = 0;
    errors = 0;

    // Reset from time 0
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    checking <= 1'b1;

    // Idle run
    repeat (IDLE_CYCLES) @(posedge clk);

    // One write and the reads
    apb_access(1'b1, REG_INT_ENABLE, INT_ENABLE_ALL, data, error);
    if (error !== 1'b0) begin
      errors++;
      $display("write of INT_ENABLE gave PSLVERR %b", error);
    end
    @(posedge clk);
    expect_read(REG_INT_ENABLE, '1, INT_ENABLE_ALL);
    @(posedge clk);
    expect_read(REG_VERSION, '1, VERSION);
    @(posedge clk);
    expect_read(REG_STATUS, 32'h1, 32'h1);
    repeat (TAIL_CYCLES) @(posedge clk);

    if (unknown_cycles != 0 || errors != 0) begin
      $display(
          "FAIL tb_bmb_gls_x: %0d of %0d cycles with an unknown control output, %0d access errors",
          unknown_cycles, cycle, errors);
      $fatal(1);
    end
    $display("PASS tb_bmb_gls_x: %0d cycles from reset release, every control output known", cycle);
    $finish;
  end

endmodule
