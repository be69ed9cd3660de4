// One-port RAM wrapper

module lk_ram_1p (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);
  parameter DEPTH = 64;
  parameter WIDTH = 2048;
  parameter ADDR_W = 6;

  input wire clk;
  input wire ce;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // Macro geometry
  localparam MACRO_DEPTH = 64;
  localparam MACRO_ADDR_W = 6;
  localparam MACRO_WIDTH = 256;
  localparam MACRO_COUNT = WIDTH / MACRO_WIDTH;

  genvar macro;

  generate
    // Refuse sizes the macro row cannot build
    if ((DEPTH != MACRO_DEPTH) || (ADDR_W != MACRO_ADDR_W) || (MACRO_COUNT * MACRO_WIDTH != WIDTH)) begin : g_bad_size
      lk_ram_1p_unsupported_size u_unsupported_size ();
    end

    // Place the macros side by side, one slice of the word each
    // Read data is valid only in the cycle after a read with ce high. The
    // macro does not hold its output, so callers must register what they keep.
    for (macro = 0; macro < MACRO_COUNT; macro = macro + 1) begin : g_macro
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata[macro*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata[macro*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  endgenerate

endmodule
