// Stack state machine checker

module lk_lsm_stack_chk (
    clk,
    rst,
    state_reg,
    pm_state_reg,
    own_state_reg
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic [`LK_STATE_W-1:0] state_reg;
  input logic [`LK_STATE_W-1:0] pm_state_reg;
  input logic [`LK_STATE_W-1:0] own_state_reg;

  function automatic logic state_code(input logic [`LK_STATE_W-1:0] code);
    return (code == `LK_ST_RESET) || (code == `LK_ST_ACTIVE) || (code == `LK_ST_RETRAIN) ||
        (code == `LK_ST_L1) || (code == `LK_ST_L2) || (code == `LK_ST_LINKRESET) ||
        (code == `LK_ST_DISABLED) || (code == `LK_ST_LINKERROR);
  endfunction

  // Keep every state register inside its encoding
  a_state_code :
  assert property (@(posedge clk) disable iff (rst) state_code(state_reg));

  a_pm_state_code :
  assert property (@(posedge clk) disable iff (rst)
      (pm_state_reg == `LK_REQ_NOP) || (pm_state_reg == `LK_ST_L1) || (pm_state_reg == `LK_ST_L2));

  a_own_state_code :
  assert property (@(posedge clk) disable iff (rst)
      (own_state_reg == `LK_REQ_NOP) || ((own_state_reg != `LK_ST_RESET) && state_code(own_state_reg)));

endmodule

bind lk_lsm_stack lk_lsm_stack_chk u_lk_lsm_stack_chk (
    .clk(clk),
    .rst(rst),
    .state_reg(state_reg),
    .pm_state_reg(pm_state_reg),
    .own_state_reg(own_state_reg)
);
