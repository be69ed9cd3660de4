// Link state hierarchy

module lk_lsm (
    clk,
    rst,
    tick,
    ctrl_link_en,
    ctrl_retrain,
    raw_state_sts,
    raw_phy_retrain_req,
    raw_phy_ue,
    retrain_req,
    ue_ack_window,
    cap_fail,
    par_timeout,
    par_done,
    cfg_valid,
    cfg_stack_en,
    stack_unacked,
    stack_queue_empty,
    flit0_state_req,
    flit1_state_req,
    flit0_rx_active_ack,
    flit1_rx_active_ack,
    rx_lm_req,
    rx_lm_rsp,
    rx_lm_pmnak,
    rx_lm_stack,
    rx_lm_state,
    lm_tx_ready,
    raw_state_req,
    raw_linkerror_req,
    raw_active,
    raw_reset_seen,
    tx_may_send,
    stack_tx_open,
    stack_tx_drain,
    stack_rx_open,
    stack_rx_consume,
    stack_flush,
    flit0_state_sts,
    flit1_state_sts,
    flit0_rx_active_req,
    flit1_rx_active_req,
    flit0_pm_nak,
    flit1_pm_nak,
    lm_tx_valid,
    lm_tx_opc,
    lm_tx_stack,
    lm_tx_state,
    ue_hs_timeout
);
  `include "lk_defs.vh"

  // Retrain exit is first considered in the fourth cycle of raw Retrain, so a
  // parity unit that registers par_done from raw_active has withdrawn it by then.
  localparam RETRAIN_AGE_W = 2;
  localparam [RETRAIN_AGE_W-1:0] RETRAIN_SETTLE = 2'd3;

  input wire clk;
  input wire rst;
  input wire tick;
  input wire ctrl_link_en;
  input wire ctrl_retrain;
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  input wire raw_phy_retrain_req;
  input wire raw_phy_ue;
  input wire retrain_req;
  input wire ue_ack_window;
  input wire cap_fail;
  input wire par_timeout;
  input wire par_done;
  input wire cfg_valid;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] stack_unacked;
  input wire [1:0] stack_queue_empty;
  input wire [`LK_STATE_W-1:0] flit0_state_req;
  input wire [`LK_STATE_W-1:0] flit1_state_req;
  input wire flit0_rx_active_ack;
  input wire flit1_rx_active_ack;
  input wire rx_lm_req;
  input wire rx_lm_rsp;
  input wire rx_lm_pmnak;
  input wire rx_lm_stack;
  input wire [`LK_STATE_W-1:0] rx_lm_state;
  input wire lm_tx_ready;
  output wire [`LK_STATE_W-1:0] raw_state_req;
  output wire raw_linkerror_req;
  output wire raw_active;
  output wire raw_reset_seen;
  output wire tx_may_send;
  output wire [1:0] stack_tx_open;
  output wire [1:0] stack_tx_drain;
  output wire [1:0] stack_rx_open;
  output wire [1:0] stack_rx_consume;
  output wire [1:0] stack_flush;
  output wire [`LK_STATE_W-1:0] flit0_state_sts;
  output wire [`LK_STATE_W-1:0] flit1_state_sts;
  output wire flit0_rx_active_req;
  output wire flit1_rx_active_req;
  output wire flit0_pm_nak;
  output wire flit1_pm_nak;
  output wire lm_tx_valid;
  output wire [`LK_OPC_W-1:0] lm_tx_opc;
  output wire lm_tx_stack;
  output wire [`LK_STATE_W-1:0] lm_tx_state;
  output wire ue_hs_timeout;

  reg raw_active_reg;
  reg raw_reset_seen_reg;
  reg [RETRAIN_AGE_W-1:0] retrain_age_reg;
  reg [RETRAIN_AGE_W-1:0] retrain_age_next;
  reg retrain_pend_reg;
  reg le_active_reg;
  reg le_exit_reg;
  reg [`LK_STATE_W-1:0] raw_state_req_reg;
  reg [`LK_STATE_W-1:0] raw_state_req_next;
  reg lm_valid_reg;
  reg [`LK_OPC_W-1:0] lm_opc_reg;
  reg lm_stack_reg;
  reg [`LK_STATE_W-1:0] lm_state_reg;
  reg lm_rr_reg;
  reg [`LK_STATE_W-1:0] flit0_state_req_reg;
  reg [`LK_STATE_W-1:0] flit1_state_req_reg;
  reg flit0_rx_active_ack_reg;
  reg flit1_rx_active_ack_reg;
  reg [1:0] unacked_reg;
  reg [1:0] queue_empty_reg;
  reg phy_ue_reg;

  wire [1:0] enabled = {cfg_valid & cfg_stack_en[1], cfg_valid & cfg_stack_en[0]};
  wire [`LK_STATE_W-1:0] sts0;
  wire [`LK_STATE_W-1:0] sts1;
  wire [1:0] fresh_active;
  wire [1:0] tx_open;
  wire [1:0] waking;
  wire [1:0] timeout;
  wire [1:0] act_rsp_valid;
  wire [1:0] act_rsp_taken;
  wire [1:0] ans_valid;
  wire [1:0] ans_taken;
  wire [`LK_OPC_W-1:0] ans_opc0;
  wire [`LK_OPC_W-1:0] ans_opc1;
  wire [`LK_STATE_W-1:0] ans_state0;
  wire [`LK_STATE_W-1:0] ans_state1;
  wire [1:0] own_valid;
  wire [1:0] own_taken;
  wire [`LK_STATE_W-1:0] own_state0;
  wire [`LK_STATE_W-1:0] own_state1;

  // Raw interface decode
  wire raw_is_active = raw_state_sts == `LK_ST_ACTIVE;
  wire raw_is_retrain = raw_state_sts == `LK_ST_RETRAIN;
  wire raw_is_linkerror = raw_state_sts == `LK_ST_LINKERROR;
  wire raw_is_reset = raw_state_sts == `LK_ST_RESET;

  // Stack summaries for raw requests
  wire [1:0] sts_active = {sts1 == `LK_ST_ACTIVE, sts0 == `LK_ST_ACTIVE};
  wire [1:0] sts_retrain = {sts1 == `LK_ST_RETRAIN, sts0 == `LK_ST_RETRAIN};
  wire [1:0] sts_linkerror = {sts1 == `LK_ST_LINKERROR, sts0 == `LK_ST_LINKERROR};
  wire [1:0] sts_l2 = {sts1 == `LK_ST_L2, sts0 == `LK_ST_L2};
  wire [1:0] sts_power = {sts1 == `LK_ST_L1, sts0 == `LK_ST_L1} | sts_l2;
  wire [1:0] sts_disabled = {sts1 == `LK_ST_DISABLED, sts0 == `LK_ST_DISABLED};
  wire [1:0] sts_down = {sts1 == `LK_ST_LINKRESET, sts0 == `LK_ST_LINKRESET} | sts_disabled;
  wire any_enabled = |enabled;
  wire any_waking = |(waking & enabled);
  wire all_power = any_enabled && ((sts_power & enabled) == enabled) && !any_waking;
  wire all_l2 = (sts_l2 & enabled) == enabled;
  wire all_down = any_enabled && ((sts_down & enabled) == enabled) && !any_waking;
  wire any_disabled = |(sts_disabled & enabled);
  wire down_up = ctrl_link_en && (|(fresh_active & enabled));
  wire error_up = ctrl_link_en && (|fresh_active);

  // Retrain requests
  wire retrain_cause = retrain_req | ctrl_retrain | raw_phy_retrain_req;
  wire retrain_pend_next = raw_is_active && (retrain_pend_reg || retrain_cause);
  wire retrain_exit_ok = raw_is_retrain && (retrain_age_reg == RETRAIN_SETTLE) &&
      (sts_active == 2'b00) && par_done;

  always @* begin
    retrain_age_next = {RETRAIN_AGE_W{1'b0}};
    if (raw_is_retrain)
      retrain_age_next = (retrain_age_reg == RETRAIN_SETTLE) ? retrain_age_reg :
          retrain_age_reg + 1'b1;
  end

  // LinkError entry and exit
  wire le_exit_now = le_active_reg && raw_is_linkerror && (sts_linkerror == 2'b11) && error_up;
  wire le_early = cap_fail | par_timeout | ue_ack_window | phy_ue_reg | (|timeout);
  wire le_cause = le_early | (raw_is_linkerror && !le_exit_reg && !le_exit_now);
  // A raw-interface reset ends LinkError, even when the PHY went to RESET
  // without reporting LINKERROR first
  wire le_active_next = ((le_active_reg && !le_exit_now) || le_cause) && !raw_is_reset;
  wire le_exit_next = (le_exit_reg || le_exit_now) && raw_is_linkerror && !le_cause;
  // Start no stack request once LinkError is due
  // The stacks enter LinkError only when the raw interface reports it. Until then they keep
  // their states, and the request register holds back their own requests, so a stack whose
  // handshake timed out waits without asking again.
  wire linkerror_pending = ((le_active_reg || le_early) && !raw_is_reset) || raw_is_linkerror;

  // Raw state request
  always @* begin
    raw_state_req_next = `LK_REQ_NOP;
    if (!le_active_next) begin
      case (raw_state_sts)
        `LK_ST_RESET: begin
          if (ctrl_link_en) raw_state_req_next = `LK_ST_ACTIVE;
        end
        `LK_ST_ACTIVE: begin
          if (all_down) raw_state_req_next = any_disabled ? `LK_ST_DISABLED : `LK_ST_LINKRESET;
          else if (retrain_pend_reg || retrain_cause) raw_state_req_next = `LK_ST_RETRAIN;
          else if (all_power) raw_state_req_next = all_l2 ? `LK_ST_L2 : `LK_ST_L1;
        end
        `LK_ST_RETRAIN: begin
          if (retrain_exit_ok) raw_state_req_next = `LK_ST_ACTIVE;
        end
        `LK_ST_L1, `LK_ST_L2: begin
          if (any_waking) raw_state_req_next = `LK_ST_ACTIVE;
        end
        `LK_ST_LINKRESET, `LK_ST_DISABLED: begin
          if (down_up) raw_state_req_next = `LK_ST_ACTIVE;
        end
        `LK_ST_LINKERROR: begin
          if (le_exit_now || le_exit_reg) raw_state_req_next = `LK_ST_ACTIVE;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      raw_active_reg <= 1'b0;
      raw_reset_seen_reg <= 1'b1;
      retrain_age_reg <= {RETRAIN_AGE_W{1'b0}};
      retrain_pend_reg <= 1'b0;
      le_active_reg <= 1'b0;
      le_exit_reg <= 1'b0;
      raw_state_req_reg <= `LK_REQ_NOP;
    end else begin
      raw_active_reg <= raw_is_active;
      raw_reset_seen_reg <= raw_state_sts == `LK_ST_RESET;
      retrain_age_reg <= retrain_age_next;
      retrain_pend_reg <= retrain_pend_next;
      le_active_reg <= le_active_next;
      le_exit_reg <= le_exit_next;
      raw_state_req_reg <= raw_state_req_next;
    end
  end

  // Register the state requests, the receiver acks, the drain flags and the PHY error
  // They arrive late in the cycle from the flit port, the transmit pipeline and the PHY. Both
  // state machines decode them deeply through the LinkError entry and exit, and the drain
  // flags depend on the other stack's transmit permission through the arbiter. A closed stack
  // issues no new unit, so a flag one cycle old never shows it drained too early.
  always @(posedge clk) begin
    if (rst) begin
      unacked_reg <= 2'b00;
      queue_empty_reg <= 2'b11;
      flit0_state_req_reg <= `LK_REQ_NOP;
      flit1_state_req_reg <= `LK_REQ_NOP;
      flit0_rx_active_ack_reg <= 1'b0;
      flit1_rx_active_ack_reg <= 1'b0;
      phy_ue_reg <= 1'b0;
    end else begin
      unacked_reg <= stack_unacked;
      queue_empty_reg <= stack_queue_empty;
      flit0_state_req_reg <= flit0_state_req;
      flit1_state_req_reg <= flit1_state_req;
      flit0_rx_active_ack_reg <= flit0_rx_active_ack;
      flit1_rx_active_ack_reg <= flit1_rx_active_ack;
      phy_ue_reg <= raw_phy_ue;
    end
  end

  // Stack state machines
  lk_lsm_stack u_stack0 (
      .clk(clk),
      .rst(rst),
      .tick(tick),
      .raw_state_sts(raw_state_sts),
      .linkerror(raw_is_linkerror),
      .linkerror_pending(linkerror_pending),
      .linkerror_req(le_active_reg),
      .enabled(enabled[0]),
      .state_req(flit0_state_req_reg),
      .rx_active_ack(flit0_rx_active_ack_reg),
      .unacked(unacked_reg[0]),
      .queue_empty(queue_empty_reg[0]),
      .rx_req(rx_lm_req && !rx_lm_stack),
      .rx_rsp(rx_lm_rsp && !rx_lm_stack),
      .rx_pmnak(rx_lm_pmnak && !rx_lm_stack),
      .rx_state(rx_lm_state),
      .act_rsp_valid(act_rsp_valid[0]),
      .act_rsp_taken(act_rsp_taken[0]),
      .ans_valid(ans_valid[0]),
      .ans_opc(ans_opc0),
      .ans_state(ans_state0),
      .ans_taken(ans_taken[0]),
      .own_valid(own_valid[0]),
      .own_state(own_state0),
      .own_taken(own_taken[0]),
      .state_sts(sts0),
      .fresh_active(fresh_active[0]),
      .waking(waking[0]),
      .rx_active_req(flit0_rx_active_req),
      .pm_nak(flit0_pm_nak),
      .tx_open(tx_open[0]),
      .tx_drain(stack_tx_drain[0]),
      .rx_open(stack_rx_open[0]),
      .rx_consume(stack_rx_consume[0]),
      .flush(stack_flush[0]),
      .timeout(timeout[0])
  );

  lk_lsm_stack u_stack1 (
      .clk(clk),
      .rst(rst),
      .tick(tick),
      .raw_state_sts(raw_state_sts),
      .linkerror(raw_is_linkerror),
      .linkerror_pending(linkerror_pending),
      .linkerror_req(le_active_reg),
      .enabled(enabled[1]),
      .state_req(flit1_state_req_reg),
      .rx_active_ack(flit1_rx_active_ack_reg),
      .unacked(unacked_reg[1]),
      .queue_empty(queue_empty_reg[1]),
      .rx_req(rx_lm_req && rx_lm_stack),
      .rx_rsp(rx_lm_rsp && rx_lm_stack),
      .rx_pmnak(rx_lm_pmnak && rx_lm_stack),
      .rx_state(rx_lm_state),
      .act_rsp_valid(act_rsp_valid[1]),
      .act_rsp_taken(act_rsp_taken[1]),
      .ans_valid(ans_valid[1]),
      .ans_opc(ans_opc1),
      .ans_state(ans_state1),
      .ans_taken(ans_taken[1]),
      .own_valid(own_valid[1]),
      .own_state(own_state1),
      .own_taken(own_taken[1]),
      .state_sts(sts1),
      .fresh_active(fresh_active[1]),
      .waking(waking[1]),
      .rx_active_req(flit1_rx_active_req),
      .pm_nak(flit1_pm_nak),
      .tx_open(tx_open[1]),
      .tx_drain(stack_tx_drain[1]),
      .rx_open(stack_rx_open[1]),
      .rx_consume(stack_rx_consume[1]),
      .flush(stack_flush[1]),
      .timeout(timeout[1])
  );

  // Arbitrate link management messages
  // The stacks take turns cycle by cycle, whether or not the other has a
  // message, so that no stack's take depends on the other stack's next-state
  // logic. A message waits at most one cycle more for its turn. Inside a
  // stack, answers go ahead of the stack's own request so that the partner is
  // never kept waiting.
  wire [1:0] stack_has = act_rsp_valid | ans_valid | own_valid;
  wire pick1 = lm_rr_reg;
  wire lm_free = !lm_valid_reg || lm_tx_ready;
  wire lm_load = lm_free && stack_has[pick1];
  wire [1:0] pick = {pick1, !pick1};

  // Take from the stack whose turn it is, from its own valids alone
  assign act_rsp_taken = {2{lm_free}} & pick & act_rsp_valid;
  assign ans_taken = {2{lm_free}} & pick & ~act_rsp_valid & ans_valid;
  assign own_taken = {2{lm_free}} & pick & ~act_rsp_valid & ~ans_valid & own_valid;

  reg [  `LK_OPC_W-1:0] pick_opc;
  reg [`LK_STATE_W-1:0] pick_state;
  always @* begin
    if (act_rsp_valid[pick1]) begin
      pick_opc   = `LK_OPC_LM_RSP;
      pick_state = `LK_ST_ACTIVE;
    end else if (ans_valid[pick1]) begin
      pick_opc   = pick1 ? ans_opc1 : ans_opc0;
      pick_state = pick1 ? ans_state1 : ans_state0;
    end else begin
      pick_opc   = `LK_OPC_LM_REQ;
      pick_state = pick1 ? own_state1 : own_state0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lm_valid_reg <= 1'b0;
      lm_opc_reg <= {`LK_OPC_W{1'b0}};
      lm_stack_reg <= 1'b0;
      lm_state_reg <= `LK_REQ_NOP;
      lm_rr_reg <= 1'b0;
    end else begin
      lm_rr_reg <= !lm_rr_reg;
      if (lm_load) begin
        lm_valid_reg <= 1'b1;
        lm_opc_reg   <= pick_opc;
        lm_stack_reg <= pick1;
        lm_state_reg <= pick_state;
      end else if (lm_tx_ready) begin
        lm_valid_reg <= 1'b0;
      end
    end
  end

  // Outputs
  assign raw_state_req = raw_state_req_reg;
  assign raw_linkerror_req = le_active_reg;
  assign raw_active = raw_active_reg;
  assign raw_reset_seen = raw_reset_seen_reg;
  assign tx_may_send = raw_active_reg && !le_active_reg && (sts_retrain == 2'b00);
  assign stack_tx_open = tx_open & {2{!le_active_reg}};
  assign flit0_state_sts = sts0;
  assign flit1_state_sts = sts1;
  assign lm_tx_valid = lm_valid_reg;
  assign lm_tx_opc = lm_opc_reg;
  assign lm_tx_stack = lm_stack_reg;
  assign lm_tx_state = lm_state_reg;
  // An unanswered parity request logs and ends like a handshake timeout
  assign ue_hs_timeout = (|timeout) | par_timeout;

endmodule
