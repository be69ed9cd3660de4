// Two-flop synchronizer

module lk_sync (
    clk,
    rst,
    d,
    q
);
  input wire clk;
  input wire rst;
  input wire d;
  output wire q;

  reg meta_reg;
  reg sync_reg;

  // Resample the asynchronous input twice
  always @(posedge clk) begin
    if (rst) begin
      meta_reg <= 1'b0;
      sync_reg <= 1'b0;
    end else begin
      meta_reg <= d;
      sync_reg <= meta_reg;
    end
  end

  assign q = sync_reg;

endmodule
