// Replay RAM wrapper checker

module lk_ram_1p_chk #(
    parameter ADDR_W = 6
) (
    input logic              clk,
    input logic              ce,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // Mark the first known chip enable
  // The wrapper has no reset, so ce may be unknown until its driver has seen
  // a reset edge. From then on it must stay known.
  logic ce_live_reg = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown(ce)) begin
      ce_live_reg <= 1'b1;
    end
  end

  // Keep the macro controls known
  a_ce_known :
  assert property (@(posedge clk) ce_live_reg |-> !$isunknown(ce));
  a_control_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}));

  // Record both access kinds
  c_write :
  cover property (@(posedge clk) ce && we);
  c_read :
  cover property (@(posedge clk) ce && !we);

endmodule

bind lk_ram_1p lk_ram_1p_chk #(
    .ADDR_W(ADDR_W)
) u_lk_ram_1p_chk (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
