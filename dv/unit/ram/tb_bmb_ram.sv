// Random test of bmb_ram_sp and bmb_ram_1r1w against a model array, every project shape
module tb_bmb_ram;

  localparam int CYCLES = 20000;
  localparam int MIN_CHECKS = 2000;
  localparam int MIN_COLLISIONS = 200;
  localparam int MAX_REPORTS = 10;

  // Single-port shapes: page slots and Q buffers, a two-tile width, a flop array
  localparam int SP_SHAPES = 3;
  localparam int SP_DEPTH[SP_SHAPES] = '{64, 64, 16};
  localparam int SP_WIDTH[SP_SHAPES] = '{256, 512, 64};

  // 1R1W shapes: accumulators, partial scores, write data, a flop array, all 32 rows
  localparam int DUAL_SHAPES = 5;
  localparam int DUAL_DEPTH[DUAL_SHAPES] = '{64, 16, 64, 16, 32};
  localparam int DUAL_WIDTH[DUAL_SHAPES] = '{1024, 352, 256, 32, 200};

  logic clk;
  int   errors = 0;
  int   shortfalls = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Single-port
  for (genvar s = 0; s < SP_SHAPES; s++) begin : g_sp
    localparam int DEPTH = SP_DEPTH[s];
    localparam int WIDTH = SP_WIDTH[s];
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int WORDS = (WIDTH + 31) / 32;

    logic                  ce = 1'b0;
    logic                  we = 1'b0;
    logic [ADDR_WIDTH-1:0] addr = '0;
    logic [     WIDTH-1:0] wdata = '0;
    logic [     WIDTH-1:0] rdata;

    logic [     WIDTH-1:0] model                 [DEPTH];
    bit                    written               [DEPTH];
    logic [     WIDTH-1:0] expected;
    bit                    expected_known = 1'b0;
    int                    checks = 0;

    bmb_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    // Each falling edge checks the last rising edge, then drives and models the next
    initial begin
      for (int step = 0; step <= CYCLES; step++) begin
        @(negedge clk);
        if (expected_known) begin
          checks++;
          if (rdata !== expected) begin
            errors++;
            if (errors <= MAX_REPORTS) begin
              $display("FAIL bmb_ram_sp %0dx%0d: wrong read data at step %0d", DEPTH, WIDTH, step);
            end
          end
        end

        for (int word = 0; word < WORDS; word++) begin
          wdata = WIDTH'({wdata, $urandom});
        end
        ce   = step < CYCLES && $urandom_range(3) != 0;
        we   = $urandom_range(1) != 0;
        addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));

        if (ce && we) begin
          model[addr]   = wdata;
          written[addr] = 1'b1;
        end
        if (ce && !we) begin
          expected = model[addr];
          expected_known = written[addr];
        end
      end

      if (checks < MIN_CHECKS) begin
        shortfalls++;
        $display("FAIL bmb_ram_sp %0dx%0d: only %0d checks", DEPTH, WIDTH, checks);
      end
    end
  end

  // One-read one-write
  for (genvar s = 0; s < DUAL_SHAPES; s++) begin : g_dual
    localparam int DEPTH = DUAL_DEPTH[s];
    localparam int WIDTH = DUAL_WIDTH[s];
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int WORDS = (WIDTH + 31) / 32;

    logic                  re = 1'b0;
    logic [ADDR_WIDTH-1:0] raddr = '0;
    logic [     WIDTH-1:0] rdata;
    logic                  we = 1'b0;
    logic [ADDR_WIDTH-1:0] waddr = '0;
    logic [     WIDTH-1:0] wdata = '0;

    logic [     WIDTH-1:0] model                 [DEPTH];
    bit                    written               [DEPTH];
    logic [     WIDTH-1:0] expected;
    bit                    expected_known = 1'b0;
    int                    checks = 0;
    int                    collisions = 0;

    bmb_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );

    initial begin
      for (int step = 0; step <= CYCLES; step++) begin
        @(negedge clk);
        if (expected_known) begin
          checks++;
          if (rdata !== expected) begin
            errors++;
            if (errors <= MAX_REPORTS) begin
              $display("FAIL bmb_ram_1r1w %0dx%0d: wrong read data at step %0d", DEPTH, WIDTH,
                       step);
            end
          end
        end

        for (int word = 0; word < WORDS; word++) begin
          wdata = WIDTH'({wdata, $urandom});
        end
        re = step < CYCLES && $urandom_range(4) > 1;
        we = step < CYCLES && $urandom_range(4) > 1;
        waddr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
        raddr = $urandom_range(3) == 0 ? waddr : ADDR_WIDTH'($urandom_range(DEPTH - 1));

        // A read sees the row as it was before a write to it in the same cycle
        if (re) begin
          expected = model[raddr];
          expected_known = written[raddr];
          if (we && raddr == waddr && written[raddr]) begin
            collisions++;
          end
        end
        if (we) begin
          model[waddr]   = wdata;
          written[waddr] = 1'b1;
        end
      end

      if (checks < MIN_CHECKS || collisions < MIN_COLLISIONS) begin
        shortfalls++;
        $display("FAIL bmb_ram_1r1w %0dx%0d: only %0d checks and %0d collisions", DEPTH, WIDTH,
                 checks, collisions);
      end
    end
  end

  initial begin
    repeat (CYCLES + 4) @(posedge clk);
    if (errors != 0 || shortfalls != 0) begin
      $fatal(1, "FAIL tb_bmb_ram: %0d mismatches, %0d shapes short of checks", errors, shortfalls);
    end
    $display("PASS tb_bmb_ram");
    $finish;
  end

endmodule
