// Replay RAM wrapper unit test

module tb_ram;

`ifdef TB_MODULES
  localparam MODULES = `TB_MODULES;
`else
  localparam MODULES = 1;
`endif
  localparam DEPTH = 64;
  localparam WIDTH = 2048 * MODULES;
  localparam ADDR_W = 6;
  localparam OPS = 4000;
  localparam WATCHDOG_CYCLES = 20000;

  reg clk = 1'b0;
  reg ce = 1'b0;
  reg we = 1'b0;
  reg [ADDR_W-1:0] addr = {ADDR_W{1'b0}};
  reg [WIDTH-1:0] wdata = {WIDTH{1'b0}};
  wire [WIDTH-1:0] rdata;

  lk_ram_1p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  always #5 clk = ~clk;

  reg [WIDTH-1:0] shadow[0:DEPTH-1];
  reg [DEPTH-1:0] written = {DEPTH{1'b0}};
  integer errors = 0;
  integer checks = 0;
  integer cycles = 0;

  // Stop a run that hangs
  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("tb_ram: watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic [WIDTH-1:0] random_word;
    input integer dummy;
    integer k;
    begin
      for (k = 0; k < WIDTH / 32; k = k + 1) begin
        random_word[32*k+:32] = $urandom;
      end
    end
  endfunction

  // Drive one access and check the read data a cycle later
  task automatic access;
    input do_ce;
    input do_we;
    input [ADDR_W-1:0] at;
    input [WIDTH-1:0] data;
    reg [WIDTH-1:0] expected;
    reg expect_valid;
    begin
      expect_valid = do_ce && written[at];
      expected = shadow[at];
      ce <= do_ce;
      we <= do_we;
      addr <= at;
      wdata <= data;
      @(posedge clk);
      if (do_ce && do_we) begin
        shadow[at]  = data;
        written[at] = 1'b1;
      end
      ce <= 1'b0;
      we <= 1'b0;
      #1;
      if (expect_valid) begin
        checks = checks + 1;
        if (rdata !== expected) begin
          errors = errors + 1;
          if (errors <= 5) begin
            $display("tb_ram: mismatch at address %0d (ce %0b we %0b)", at, do_ce, do_we);
          end
        end
      end
    end
  endtask

  integer seed;
  integer op;
  integer i;
  reg [31:0] draw;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_ram: seed %0d, %0d random accesses, %0d-bit words", seed, OPS, WIDTH);
    repeat (2) @(posedge clk);

    // Fill every word
    for (i = 0; i < DEPTH; i = i + 1) begin
      access (1'b1, 1'b1, i[ADDR_W-1:0], random_word(0));
    end

    // Read every word back
    for (i = 0; i < DEPTH; i = i + 1) begin
      access (1'b1, 1'b0, i[ADDR_W-1:0], random_word(0));
    end

    // Check that a write with ce low changes nothing
    access (1'b0, 1'b1, 6'd5, ~shadow[5]);
    access (1'b1, 1'b0, 6'd5, {WIDTH{1'b0}});

    // Mix reads, writes and idle cycles; a write returns the old word
    for (op = 0; op < OPS; op = op + 1) begin
      draw = $urandom;
      case (draw[ADDR_W+1:ADDR_W])
        2'd0: access (1'b1, 1'b1, draw[ADDR_W-1:0], random_word(0));
        2'd1, 2'd2: access (1'b1, 1'b0, draw[ADDR_W-1:0], random_word(0));
        default: access (1'b0, 1'b0, draw[ADDR_W-1:0], random_word(0));
      endcase
    end

    $display("tb_ram: %0d reads checked, %0d errors", checks, errors);
    if ((errors == 0) && (checks > OPS / 2)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
