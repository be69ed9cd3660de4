// Timebase and PHY status inputs

module lk_linkin (
    clk,
    rst,
    tick_sync,
    raw_state_sts,
    tick,
    raw_status,
    raw_beat_active
);

  `include "lk_defs.vh"

  input wire clk;
  input wire rst;
  input wire tick_sync;
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  output wire tick;
  output wire [`LK_STATE_W-1:0] raw_status;
  output wire raw_beat_active;

  reg tick_sync_reg;
  reg [`LK_STATE_W-1:0] raw_status_reg;

  // Turn each toggle edge into a tick
  always @(posedge clk) begin
    if (rst) begin
      tick_sync_reg <= 1'b0;
    end else begin
      tick_sync_reg <= tick_sync;
    end
  end

  assign tick = tick_sync ^ tick_sync_reg;

  // Register the PHY status
  // The state machines decode it deeply, so it enters through a flop and every
  // unit sees the same copy one cycle after the PHY.
  always @(posedge clk) begin
    if (rst) begin
      raw_status_reg <= `LK_ST_RESET;
    end else begin
      raw_status_reg <= raw_state_sts;
    end
  end

  assign raw_status = raw_status_reg;

  // Take received beats by the status of their own cycle
  // The deformatter needs the unregistered status, so that a beat counts in
  // the stream exactly when the PHY shows ACTIVE with it.
  assign raw_beat_active = (raw_state_sts == `LK_ST_ACTIVE);

endmodule
