// Known control outputs of the gate netlist

`include "lk_defs.vh"

module lk_adapter_known_chk #(
    parameter int LANES     = `LK_LANES,
    parameter int CONTROL_W = 1
) (
    input logic                 clk,
    input logic                 rst,
    input logic [CONTROL_W-1:0] control
);
  int unsigned checked_cycles;
  bit          reset_seen;

  // Stop when the netlist was built at another size than the testbench
  initial begin
    if (LANES != tb_pkg::MODULES * `LK_LANES)
      $fatal(1, "%m: netlist has %0d lane valids per flit port, the testbench at MODULES=%0d has %0d", LANES,
             tb_pkg::MODULES, tb_pkg::MODULES * `LK_LANES);
    $display("%m: netlist and testbench at MODULES=%0d", tb_pkg::MODULES);
  end

  // Count the cycles out of reset after a reset was seen
  always @(posedge clk) begin
    if (rst === 1'b1) reset_seen <= 1'b1;
    else if (reset_seen && rst === 1'b0) checked_cycles <= checked_cycles + 1;
  end

  // Every control output is known from the first cycle out of reset
  a_control_known :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !reset_seen) !$isunknown(control))
  else $error("control outputs unknown out of reset: %b", control);

  // A run that never left reset checked nothing
  final begin
    if (checked_cycles == 0) $error("%m: no cycle out of reset was checked");
    else $display("%m: control outputs known in %0d cycles out of reset", checked_cycles);
  end
endmodule

bind lk_adapter lk_adapter_known_chk #(
    .LANES    ($bits(m_flit0_lane_valid)),
    .CONTROL_W(2 * (4 + $bits(m_flit0_lane_valid) + `LK_STATE_W + `LK_FMT_W + `LK_MUX_W) + `LK_STATE_W + 6)
) u_lk_adapter_known_chk (
    .clk(clk),
    .rst(rst),
    .control({
      s_flit0_ready,
      m_flit0_valid,
      m_flit0_lane_valid,
      flit0_state_sts,
      flit0_rx_active_req,
      flit0_pm_nak,
      flit0_fmt,
      flit0_mux,
      s_flit1_ready,
      m_flit1_valid,
      m_flit1_lane_valid,
      flit1_state_sts,
      flit1_rx_active_req,
      flit1_pm_nak,
      flit1_fmt,
      flit1_mux,
      m_raw_valid,
      raw_state_req,
      raw_linkerror_req,
      m_sb_valid,
      s_apb_pready,
      s_apb_pslverr,
      irq
    })
);
