// Capability exchange checker

module lk_capx_chk #(
    parameter MODULES = 1
) (
    clk,
    rst,
    tick,
    ctrl_cap_hold,
    rx_stall,
    cap_tx_valid,
    cap_tx_ready,
    cap_tx_opc,
    cap_tx_word,
    stall_tx_valid,
    stall_tx_ready,
    cfg_fmt,
    cfg_retry,
    cfg_mux,
    cfg_stack_en,
    cfg_partner_limit,
    cfg_local_limit,
    cfg_retimer,
    cfg_credits,
    cfg_valid,
    cap_fail,
    ue_cap_timeout,
    ue_resolve,
    raw_is_reset,
    raw_is_active,
    running,
    holding,
    local_reg,
    timer_reg,
    stall_cnt_reg,
    rx_adv_cap,
    pend_reg,
    keeping,
    keep_age_reg,
    raw_reset_entry,
    rx_cap_restart,
    restart_drop,
    restart_pend,
    raw_is_down,
    rx_fin_cap,
    rx_cap_word,
    state_reg,
    evaluate,
    pend_word_reg,
    is_up
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic tick;
  input logic ctrl_cap_hold;
  input logic rx_stall;
  input logic cap_tx_valid;
  input logic cap_tx_ready;
  input logic [`LK_OPC_W-1:0] cap_tx_opc;
  input logic [`LK_CAP_W-1:0] cap_tx_word;
  input logic stall_tx_valid;
  input logic stall_tx_ready;
  input logic [`LK_FMT_W-1:0] cfg_fmt;
  input logic cfg_retry;
  input logic [`LK_MUX_W-1:0] cfg_mux;
  input logic [1:0] cfg_stack_en;
  input logic [1:0] cfg_partner_limit;
  input logic [1:0] cfg_local_limit;
  input logic cfg_retimer;
  input logic [`LK_CREDIT_W-1:0] cfg_credits;
  input logic cfg_valid;
  input logic cap_fail;
  input logic ue_cap_timeout;
  input logic ue_resolve;
  input logic raw_is_reset;
  input logic raw_is_active;
  input logic running;
  input logic holding;
  input logic [`LK_CAP_W-1:0] local_reg;
  input logic [`LK_TICK_CNT_W-1:0] timer_reg;
  input logic [`LK_TICK_CNT_W-1:0] stall_cnt_reg;
  input logic rx_adv_cap;
  input logic pend_reg;
  input logic keeping;
  input logic [`LK_TICK_CNT_W-1:0] keep_age_reg;
  input logic raw_reset_entry;
  input logic rx_cap_restart;
  input logic restart_drop;
  input logic restart_pend;
  input logic raw_is_down;
  input logic rx_fin_cap;
  input logic [`LK_CAP_W-1:0] rx_cap_word;
  input logic [2:0] state_reg;
  input logic evaluate;
  input logic [`LK_CAP_W-1:0] pend_word_reg;
  input logic is_up;

  localparam logic MODULES_BIT = (MODULES > 1);
  localparam logic [2:0] ST_WAIT_FIN = 3'd5;

  logic [`LK_CAP_W+`LK_FMT_W+`LK_MUX_W+`LK_CREDIT_W+7:0] cfg_all;

  assign cfg_all = {
    cfg_fmt,
    cfg_retry,
    cfg_mux,
    cfg_stack_en,
    cfg_partner_limit,
    cfg_local_limit,
    cfg_retimer,
    cfg_credits,
    local_reg
  };

  // Disable every property by the sampled reset, which is the value the unit's flops took at
  // the edge. With the current value, an attempt that starts on the edge releasing a reset
  // driven from a flop is checked, though the unit spent that cycle in reset.
  let rst_sampled = $sampled(
      rst
  );

  // Sideband requests hold their offer until taken
  a_cap_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && !cap_tx_ready) |=>
      (cap_tx_valid && $stable(
      cap_tx_opc
  ) && $stable(
      cap_tx_word
  )));

  a_stall_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (stall_tx_valid && !stall_tx_ready) |=> stall_tx_valid);

  a_cap_opc :
  assert property (@(posedge clk) disable iff (rst_sampled)
      cap_tx_valid |-> ((cap_tx_opc == `LK_OPC_ADV_CAP) || (cap_tx_opc == `LK_OPC_FIN_CAP) ||
                        (cap_tx_opc == `LK_OPC_CAP_RESTART)));

  // Only a DP finalizes, and nothing is advertised while cap_hold is set
  a_fin_from_dp :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && (cap_tx_opc == `LK_OPC_FIN_CAP)) |->
      (local_reg[`LK_CAP_DP] && !local_reg[`LK_CAP_STREAMING]));

  a_adv_not_held :
  assert property (@(posedge clk) disable iff (rst_sampled) ($rose(
      cap_tx_valid
  ) && (cap_tx_opc == `LK_OPC_ADV_CAP)) |-> !$past(
      ctrl_cap_hold
  ));

  a_adv_word :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && (cap_tx_opc == `LK_OPC_ADV_CAP)) |-> (cap_tx_word == local_reg));

  a_stall_when_held :
  assert property (@(posedge clk) disable iff (rst_sampled) $rose(
      stall_tx_valid
  ) |-> $past(
      holding
  ));

  // The timer never passes the limit and counts only ticks while raw is Active
  a_timer_range :
  assert property (@(posedge clk) disable iff (rst_sampled) timer_reg < `LK_TIMEOUT_TICKS);

  a_timer_step :
  assert property (@(posedge clk) disable iff (rst_sampled) (timer_reg != 0) |-> ($past(
      timer_reg
  ) == timer_reg) || (($past(
      timer_reg
  ) + 1'b1 == timer_reg) && $past(
      tick
  ) && $past(
      raw_is_active
  )));

  a_timer_stall :
  assert property (@(posedge clk) disable iff (rst_sampled) rx_stall |=> (timer_reg == 0));

  a_timer_held :
  assert property (@(posedge clk) disable iff (rst_sampled) holding |=> (timer_reg == 0));

  a_timeout_count :
  assert property (@(posedge clk) disable iff (rst_sampled) ue_cap_timeout |-> ($past(
      timer_reg
  ) == `LK_TIMEOUT_TICKS - 1) && $past(
      tick
  ));

  a_stall_range :
  assert property (@(posedge clk) disable iff (rst_sampled) stall_cnt_reg < `LK_STALL_TICKS);

  // Failure pulses
  a_fail_pulse :
  assert property (@(posedge clk) disable iff (rst_sampled) cap_fail |=> !cap_fail);

  a_fail_cause :
  assert property (@(posedge clk) disable iff (rst_sampled) cap_fail == (ue_cap_timeout || ue_resolve));

  a_fail_one_cause :
  assert property (@(posedge clk) disable iff (rst_sampled) !(ue_cap_timeout && ue_resolve));

  a_fail_not_done :
  assert property (@(posedge clk) disable iff (rst_sampled) cap_fail |-> !cfg_valid);

  // An applied result is usable and holds until raw RESET
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cfg_valid && !raw_is_reset) |=> (cfg_valid && $stable(
      cfg_all
  )));

  a_cfg_fmt :
  assert property (@(posedge clk) disable iff (rst_sampled) cfg_valid |-> (cfg_fmt <= `LK_FMT_68B));

  a_cfg_retry :
  assert property (@(posedge clk) disable iff (rst_sampled)
      cfg_valid |-> (cfg_retry == (cfg_fmt != `LK_FMT_RAW)));

  a_cfg_stacks :
  assert property (@(posedge clk) disable iff (rst_sampled)
      cfg_valid |-> ((cfg_mux == `LK_MUX_SINGLE) ? $onehot(
      cfg_stack_en
  ) : ((cfg_stack_en == 2'b11) && (cfg_fmt != `LK_FMT_RAW) && (cfg_mux != 2'd3))));

  a_cfg_not_running :
  assert property (@(posedge clk) disable iff (rst_sampled) cfg_valid |-> !running);

  // Quiet outputs in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |=> (!cap_tx_valid && !stall_tx_valid && !cfg_valid && !cap_fail));

  c_done :
  cover property (@(posedge clk) disable iff (rst_sampled) $rose(cfg_valid));

  c_timeout :
  cover property (@(posedge clk) disable iff (rst_sampled) ue_cap_timeout);

  c_resolve_fail :
  cover property (@(posedge clk) disable iff (rst_sampled) ue_resolve);

  c_stall_sent :
  cover property (@(posedge clk) disable iff (rst_sampled) stall_tx_valid && stall_tx_ready);

  c_stall_restart :
  cover property (@(posedge clk) disable iff (rst_sampled) rx_stall && running && (timer_reg != 0));

  // Count the stall restarts of the running exchange
  logic [1:0] restarts_reg;

  always_ff @(posedge clk) begin
    if (rst || !running) begin
      restarts_reg <= 2'd0;
    end else if (rx_stall && (timer_reg != 0) && (restarts_reg != 2'd3)) begin
      restarts_reg <= restarts_reg + 2'd1;
    end
  end

  c_stalls_then_timeout :
  cover property (@(posedge clk) disable iff (rst_sampled) ue_cap_timeout && (restarts_reg >= 2'd2));

  // A kept advertisement lives at most one exchange timeout in RESET
  a_keep_age_range :
  assert property (@(posedge clk) disable iff (rst_sampled) keep_age_reg < `LK_TIMEOUT_TICKS);

  a_keep_age_idle :
  assert property (@(posedge clk) disable iff (rst_sampled) !keeping |=> (keep_age_reg == 0));

  a_keep_drop :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (keeping && tick && (keep_age_reg == `LK_TIMEOUT_TICKS - 1) && !rx_adv_cap) |=> !pend_reg);

  c_keep_drop :
  cover property (@(posedge clk) disable iff (rst_sampled)
      keeping && tick && (keep_age_reg == `LK_TIMEOUT_TICKS - 1));

  // A restart is announced after reset and on every raw RESET entry, ahead of the next
  // capability message, and a received one drops the kept advertisement
  a_restart_after_reset :
  assert property (@(posedge clk) rst |=> restart_pend);

  a_restart_on_entry :
  assert property (@(posedge clk) disable iff (rst_sampled) raw_reset_entry |=> restart_pend);

  a_restart_word :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && (cap_tx_opc == `LK_OPC_CAP_RESTART)) |-> (cap_tx_word == '0));

  a_restart_first :
  assert property (@(posedge clk) disable iff (rst_sampled) ($rose(
      cap_tx_valid
  ) && (cap_tx_opc != `LK_OPC_CAP_RESTART)) |-> !$past(
      restart_pend
  ));

  a_restart_offered :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (restart_pend && !cap_tx_valid) |=>
      (cap_tx_valid && (cap_tx_opc == `LK_OPC_CAP_RESTART)));

  a_restart_drop :
  assert property (@(posedge clk) disable iff (rst_sampled) restart_drop |=> !pend_reg);

  // Two CAP_RESTART messages leave after reset and after every raw RESET entry before the next
  // ADV_CAP or FIN_CAP
  logic [1:0] restarts_owed_q;
  logic cap_taken;

  assign cap_taken = cap_tx_valid && cap_tx_ready;

  always_ff @(posedge clk) begin
    if (rst || raw_reset_entry) begin
      restarts_owed_q <= 2'd2;
    end else if (cap_taken && (cap_tx_opc == `LK_OPC_CAP_RESTART) && (restarts_owed_q != 2'd0)) begin
      restarts_owed_q <= restarts_owed_q - 2'd1;
    end
  end

  a_restart_twice :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_taken && (cap_tx_opc != `LK_OPC_CAP_RESTART)) |-> (restarts_owed_q == 2'd0));

  c_restart_second :
  cover property (@(posedge clk) disable iff (rst_sampled)
      cap_taken && (cap_tx_opc == `LK_OPC_CAP_RESTART) && (restarts_owed_q == 2'd1));

  c_restart_drop :
  cover property (@(posedge clk) disable iff (rst_sampled) restart_drop && pend_reg);

  // Every ADV_CAP and FIN_CAP carries the module count minus one
  a_adv_modules :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && (cap_tx_opc == `LK_OPC_ADV_CAP)) |->
      (cap_tx_word[`LK_CAP_MODULES] == MODULES_BIT));

  a_fin_modules :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && (cap_tx_opc == `LK_OPC_FIN_CAP)) |->
      (cap_tx_word[`LK_CAP_MODULES] == MODULES_BIT));

  // Keep the module bit of the partner word that the exchange resolved on
  logic partner_modules_q;
  logic modules_differ;

  assign modules_differ = pend_word_reg[`LK_CAP_MODULES] != MODULES_BIT;

  always_ff @(posedge clk) begin
    if (rst) begin
      partner_modules_q <= MODULES_BIT;
    end else if (evaluate) begin
      partner_modules_q <= pend_word_reg[`LK_CAP_MODULES];
    end
  end

  // A partner of the other module count fails the resolution in every role
  a_modules_apply :
  assert property (@(posedge clk) disable iff (rst_sampled) $rose(
      cfg_valid
  ) |-> (partner_modules_q == MODULES_BIT));

  a_modules_fail :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (evaluate && modules_differ && !is_up && !raw_is_reset && !raw_is_down) |=> ue_resolve);

  a_modules_up_fail :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && cap_tx_ready && (cap_tx_opc == `LK_OPC_ADV_CAP) && is_up &&
       (partner_modules_q != MODULES_BIT) && running && !raw_is_reset && !raw_is_down) |=>
      ue_resolve);

  a_fin_modules_checked :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (rx_fin_cap && (state_reg == ST_WAIT_FIN) && (rx_cap_word[`LK_CAP_MODULES] != MODULES_BIT) &&
       !raw_is_reset && !raw_is_down) |=> (ue_resolve && !cfg_valid));

  c_modules_fail :
  cover property (@(posedge clk) disable iff (rst_sampled)
      evaluate && modules_differ && !raw_is_reset && !raw_is_down);

  c_fin_modules_fail :
  cover property (@(posedge clk) disable iff (rst_sampled)
      rx_fin_cap && (state_reg == ST_WAIT_FIN) && (rx_cap_word[`LK_CAP_MODULES] != MODULES_BIT));

endmodule

bind lk_capx lk_capx_chk #(
    .MODULES(MODULES)
) u_lk_capx_chk (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .ctrl_cap_hold(ctrl_cap_hold),
    .rx_stall(rx_stall),
    .cap_tx_valid(cap_tx_valid),
    .cap_tx_ready(cap_tx_ready),
    .cap_tx_opc(cap_tx_opc),
    .cap_tx_word(cap_tx_word),
    .stall_tx_valid(stall_tx_valid),
    .stall_tx_ready(stall_tx_ready),
    .cfg_fmt(cfg_fmt),
    .cfg_retry(cfg_retry),
    .cfg_mux(cfg_mux),
    .cfg_stack_en(cfg_stack_en),
    .cfg_partner_limit(cfg_partner_limit),
    .cfg_local_limit(cfg_local_limit),
    .cfg_retimer(cfg_retimer),
    .cfg_credits(cfg_credits),
    .cfg_valid(cfg_valid),
    .cap_fail(cap_fail),
    .ue_cap_timeout(ue_cap_timeout),
    .ue_resolve(ue_resolve),
    .raw_is_reset(raw_is_reset),
    .raw_is_active(raw_is_active),
    .running(running),
    .holding(holding),
    .local_reg(local_reg),
    .timer_reg(timer_reg),
    .stall_cnt_reg(stall_cnt_reg),
    .rx_adv_cap(rx_adv_cap),
    .pend_reg(pend_reg),
    .keeping(keeping),
    .keep_age_reg(keep_age_reg),
    .raw_reset_entry(raw_reset_entry),
    .rx_cap_restart(rx_cap_restart),
    .restart_drop(restart_drop),
    .restart_pend(restart_pend),
    .raw_is_down(raw_is_down),
    .rx_fin_cap(rx_fin_cap),
    .rx_cap_word(rx_cap_word),
    .state_reg(state_reg),
    .evaluate(evaluate),
    .pend_word_reg(pend_word_reg),
    .is_up(is_up)
);
