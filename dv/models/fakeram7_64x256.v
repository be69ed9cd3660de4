// Simulation model of the 64x256 RAM macro

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam DEPTH = 64;
  localparam WIDTH = 256;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  integer word;

  // Read first, then write; an unknown control corrupts every word
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ((^we_in === 1'bx) || (^addr_in === 1'bx)) begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem[word] <= {WIDTH{1'bx}};
        end
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
        if (we_in) begin
          mem[addr_in] <= wd_in;
        end
      end
    end else begin
      // Drop the output when idle, as the macro gives no hold guarantee
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
