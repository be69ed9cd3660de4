// State hierarchy checker

module lk_lsm_chk (
    clk,
    rst,
    raw_state_sts,
    raw_state_req,
    raw_linkerror_req,
    raw_active,
    par_done,
    tx_may_send,
    cfg_valid,
    cfg_stack_en,
    stack_tx_open,
    stack_tx_drain,
    stack_queue_empty,
    stack_unacked,
    stack_rx_open,
    stack_rx_consume,
    stack_flush,
    flit0_state_sts,
    flit1_state_sts,
    flit0_pm_nak,
    flit1_pm_nak,
    rx_lm_req,
    rx_lm_rsp,
    rx_lm_pmnak,
    rx_lm_stack,
    rx_lm_state,
    lm_tx_valid,
    lm_tx_ready,
    lm_tx_opc,
    lm_tx_stack,
    lm_tx_state
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic [`LK_STATE_W-1:0] raw_state_sts;
  input logic [`LK_STATE_W-1:0] raw_state_req;
  input logic raw_linkerror_req;
  input logic raw_active;
  input logic par_done;
  input logic tx_may_send;
  input logic cfg_valid;
  input logic [1:0] cfg_stack_en;
  input logic [1:0] stack_tx_open;
  input logic [1:0] stack_tx_drain;
  input logic [1:0] stack_queue_empty;
  input logic [1:0] stack_unacked;
  input logic [1:0] stack_rx_open;
  input logic [1:0] stack_rx_consume;
  input logic [1:0] stack_flush;
  input logic [`LK_STATE_W-1:0] flit0_state_sts;
  input logic [`LK_STATE_W-1:0] flit1_state_sts;
  input logic flit0_pm_nak;
  input logic flit1_pm_nak;
  input logic rx_lm_req;
  input logic rx_lm_rsp;
  input logic rx_lm_pmnak;
  input logic rx_lm_stack;
  input logic [`LK_STATE_W-1:0] rx_lm_state;
  input logic lm_tx_valid;
  input logic lm_tx_ready;
  input logic [`LK_OPC_W-1:0] lm_tx_opc;
  input logic lm_tx_stack;
  input logic [`LK_STATE_W-1:0] lm_tx_state;

  logic [1:0] sts_active;
  logic [1:0] sts_retrain;
  logic [1:0] sts_linkerror;
  logic [1:0] sts_closed;
  logic [1:0] formerly_active_q;
  logic [1:0] reached_retrain_q;
  logic [1:0] formerly_active;
  logic [1:0] reached_retrain;

  assign sts_active[0] = flit0_state_sts == `LK_ST_ACTIVE;
  assign sts_active[1] = flit1_state_sts == `LK_ST_ACTIVE;
  assign sts_retrain[0] = flit0_state_sts == `LK_ST_RETRAIN;
  assign sts_retrain[1] = flit1_state_sts == `LK_ST_RETRAIN;
  assign sts_linkerror[0] = flit0_state_sts == `LK_ST_LINKERROR;
  assign sts_linkerror[1] = flit1_state_sts == `LK_ST_LINKERROR;

  // Retrain, or in the same cycle a state that carries none of the stack's traffic
  // Reset counts, because a PHY that drops to RESET takes every stack out of the retrain.
  function automatic logic closed_state(logic [`LK_STATE_W-1:0] st);
    return (st == `LK_ST_RETRAIN) || (st == `LK_ST_LINKERROR) || (st == `LK_ST_LINKRESET) ||
        (st == `LK_ST_DISABLED) || (st == `LK_ST_L1) || (st == `LK_ST_L2) ||
        (st == `LK_ST_RESET);
  endfunction

  assign sts_closed[0] = closed_state(flit0_state_sts);
  assign sts_closed[1] = closed_state(flit1_state_sts);

  // Track stacks that were Active when raw left Active
  always_ff @(posedge clk) begin
    if (rst || (raw_state_sts == `LK_ST_ACTIVE)) begin
      formerly_active_q <= 2'b00;
      reached_retrain_q <= 2'b00;
    end else begin
      formerly_active_q <= formerly_active;
      reached_retrain_q <= reached_retrain;
    end
  end

  assign formerly_active = (raw_state_sts == `LK_ST_ACTIVE) ? 2'b00 :
      (formerly_active_q | sts_active);
  assign reached_retrain = (raw_state_sts == `LK_ST_ACTIVE) ? 2'b00 :
      (reached_retrain_q | sts_closed);

  // A stack is Active only while raw is Active, one cycle behind the raw status it decodes
  a_active_raw0 :
  assert property (@(posedge clk) disable iff (rst) sts_active[0] |-> ($past(
      raw_state_sts
  ) == `LK_ST_ACTIVE));

  a_active_raw1 :
  assert property (@(posedge clk) disable iff (rst) sts_active[1] |-> ($past(
      raw_state_sts
  ) == `LK_ST_ACTIVE));

  // A stack's transmit side is open only while it is Active
  a_tx_open_active :
  assert property (@(posedge clk) disable iff (rst) (stack_tx_open & ~sts_active) == 2'b00);

  // A queue drains only with its port closed, while its stack is Active
  a_drain_closed :
  assert property (@(posedge clk) disable iff (rst) (stack_tx_drain & (stack_tx_open | ~sts_active)) ==
                   2'b00);

  // A power request or grant is loaded for the sideband only from an empty lane queue
  logic [1:0] queue_empty_q;
  logic [1:0] unacked_q;
  logic lm_valid_q;
  logic lm_ready_q;
  logic lm_load;
  logic [1:0] lm_load_pm_req;
  logic [1:0] lm_load_pm_rsp;

  always_ff @(posedge clk) begin
    queue_empty_q <= stack_queue_empty;
    unacked_q <= stack_unacked;
    lm_valid_q <= lm_tx_valid;
    lm_ready_q <= lm_tx_ready;
  end

  function automatic logic power_state(logic [`LK_STATE_W-1:0] st);
    return (st == `LK_ST_L1) || (st == `LK_ST_L2);
  endfunction

  assign lm_load = lm_tx_valid && (!lm_valid_q || lm_ready_q);
  assign lm_load_pm_req[0] = lm_load && !lm_tx_stack && (lm_tx_opc == `LK_OPC_LM_REQ) &&
      power_state(lm_tx_state);
  assign lm_load_pm_req[1] = lm_load && lm_tx_stack && (lm_tx_opc == `LK_OPC_LM_REQ) &&
      power_state(lm_tx_state);
  assign lm_load_pm_rsp[0] = lm_load && !lm_tx_stack && (lm_tx_opc == `LK_OPC_LM_RSP) &&
      power_state(lm_tx_state);
  assign lm_load_pm_rsp[1] = lm_load && lm_tx_stack && (lm_tx_opc == `LK_OPC_LM_RSP) &&
      power_state(lm_tx_state);

  a_pm_request_empty :
  assert property (@(posedge clk) disable iff (rst)
      (lm_load_pm_req | lm_load_pm_rsp) != 2'b00 |->
      queue_empty_q[lm_tx_stack] && !unacked_q[lm_tx_stack]);

  // One request and its answer take a stack into a power state. The answering stack enters
  // one cycle after its LM_RSP is loaded for the sideband, the requesting stack one cycle after
  // the partner's LM_RSP for it arrives.
  logic [`LK_STATE_W-1:0] sts_q[2];
  logic [1:0] rx_pm_rsp_q;
  logic [`LK_STATE_W-1:0] rx_state_q;
  logic [1:0] lm_pm_rsp_q;
  logic [`LK_STATE_W-1:0] lm_state_q;
  logic [1:0] pm_entry;

  always_ff @(posedge clk) begin
    sts_q[0] <= flit0_state_sts;
    sts_q[1] <= flit1_state_sts;
    rx_pm_rsp_q <= {rx_lm_rsp && rx_lm_stack, rx_lm_rsp && !rx_lm_stack};
    rx_state_q <= rx_lm_state;
    lm_pm_rsp_q <= lm_load_pm_rsp;
    lm_state_q <= lm_tx_state;
  end

  assign pm_entry[0] = power_state(flit0_state_sts) && !power_state(sts_q[0]);
  assign pm_entry[1] = power_state(flit1_state_sts) && !power_state(sts_q[1]);

  a_pm_entry0 :
  assert property (@(posedge clk) disable iff (rst)
      pm_entry[0] |-> (lm_pm_rsp_q[0] && (lm_state_q == flit0_state_sts)) ||
      (rx_pm_rsp_q[0] && (rx_state_q == flit0_state_sts)));

  a_pm_entry1 :
  assert property (@(posedge clk) disable iff (rst)
      pm_entry[1] |-> (lm_pm_rsp_q[1] && (lm_state_q == flit1_state_sts)) ||
      (rx_pm_rsp_q[1] && (rx_state_q == flit1_state_sts)));

  // A stack that loaded a grant is in that state one cycle later, unless it was taken down
  function automatic logic down_or_reset(logic [`LK_STATE_W-1:0] st);
    return (st == `LK_ST_LINKERROR) || (st == `LK_ST_LINKRESET) || (st == `LK_ST_DISABLED) ||
        (st == `LK_ST_RESET);
  endfunction

  a_pm_grant_enters0 :
  assert property (@(posedge clk) disable iff (rst)
      lm_pm_rsp_q[0] |-> (flit0_state_sts == lm_state_q) || down_or_reset(flit0_state_sts));

  a_pm_grant_enters1 :
  assert property (@(posedge clk) disable iff (rst)
      lm_pm_rsp_q[1] |-> (flit1_state_sts == lm_state_q) || down_or_reset(flit1_state_sts));

  // A PM-NAK pulse answers the stack's own power request
  a_pm_nak_answer0 :
  assert property (@(posedge clk) disable iff (rst)
      flit0_pm_nak |-> $past(rx_lm_pmnak && !rx_lm_stack && power_state(rx_lm_state)));

  a_pm_nak_answer1 :
  assert property (@(posedge clk) disable iff (rst)
      flit1_pm_nak |-> $past(rx_lm_pmnak && rx_lm_stack && power_state(rx_lm_state)));

  a_active_needs_rx :
  assert property (@(posedge clk) disable iff (rst) (sts_active & ~stack_rx_open) == 2'b00);

  a_active_needs_cfg :
  assert property (@(posedge clk) disable iff (rst)
      (sts_active & ~({2{cfg_valid}} & cfg_stack_en)) == 2'b00);

  // Retrain exit waits for every formerly Active stack and for the parity negotiation
  // The request is registered, so it answers the states of the cycle before.
  a_retrain_exit :
  assert property (@(posedge clk) disable iff (rst) ((raw_state_req == `LK_ST_ACTIVE) && ($past(
      raw_state_sts
  ) == `LK_ST_RETRAIN)) |-> ($past(
      formerly_active & ~reached_retrain
  ) == 2'b00));

  a_retrain_exit_parity :
  assert property (@(posedge clk) disable iff (rst) ((raw_state_req == `LK_ST_ACTIVE) && ($past(
      raw_state_sts
  ) == `LK_ST_RETRAIN)) |-> $past(
      par_done
  ));

  // Disabled wins over LinkReset, for the raw request and for every stack
  logic [1:0] sts_linkreset;
  logic [1:0] sts_disabled;
  logic [1:0] enabled;

  assign sts_linkreset[0] = flit0_state_sts == `LK_ST_LINKRESET;
  assign sts_linkreset[1] = flit1_state_sts == `LK_ST_LINKRESET;
  assign sts_disabled[0] = flit0_state_sts == `LK_ST_DISABLED;
  assign sts_disabled[1] = flit1_state_sts == `LK_ST_DISABLED;
  assign enabled = {2{cfg_valid}} & cfg_stack_en;

  a_linkreset_req :
  assert property (@(posedge clk) disable iff (rst) (raw_state_req == `LK_ST_LINKRESET) |-> ($past(
      sts_disabled & enabled
  ) == 2'b00));

  a_raw_disabled_stacks :
  assert property (@(posedge clk) disable iff (rst)
      (raw_state_sts == `LK_ST_DISABLED) |=> (sts_linkreset == 2'b00));

  a_disabled_stays :
  assert property (@(posedge clk) disable iff (rst)
      (sts_disabled != 2'b00) |=> ((sts_linkreset & $past(
      sts_disabled
  )) == 2'b00));

  // LinkError wins over every other state
  // The stacks follow the raw status only. While the adapter's own request waits for it, the
  // transmitter stays closed, and from the cycle after the request rises no stack loads a
  // request of its own for the sideband.
  a_linkerror_req_stacks :
  assert property (@(posedge clk) disable iff (rst)
      raw_linkerror_req |-> (!tx_may_send && (stack_tx_open == 2'b00)));

  a_linkerror_req_quiet :
  assert property (@(posedge clk) disable iff (rst)
      ($past(raw_linkerror_req) && lm_tx_valid && (!lm_valid_q || lm_ready_q)) |->
      (lm_tx_opc != `LK_OPC_LM_REQ));

  a_linkerror_entry0 :
  assert property (@(posedge clk) disable iff (rst)
      (sts_linkerror[0] && !$past(sts_linkerror[0])) |-> ($past(raw_state_sts) == `LK_ST_LINKERROR));

  a_linkerror_entry1 :
  assert property (@(posedge clk) disable iff (rst)
      (sts_linkerror[1] && !$past(sts_linkerror[1])) |-> ($past(raw_state_sts) == `LK_ST_LINKERROR));

  a_linkerror_raw_stacks :
  assert property (@(posedge clk) disable iff (rst)
      (raw_state_sts == `LK_ST_LINKERROR) |=> (sts_linkerror == 2'b11));

  a_linkerror_alone :
  assert property (@(posedge clk) disable iff (rst)
      raw_linkerror_req |-> (raw_state_req == `LK_REQ_NOP));

  a_linkerror_sticky0 :
  assert property (@(posedge clk) disable iff (rst)
      ((flit0_state_sts == `LK_ST_LINKERROR) && (raw_state_sts != `LK_ST_RESET)) |=>
      (flit0_state_sts == `LK_ST_LINKERROR));

  a_linkerror_sticky1 :
  assert property (@(posedge clk) disable iff (rst)
      ((flit1_state_sts == `LK_ST_LINKERROR) && (raw_state_sts != `LK_ST_RESET)) |=>
      (flit1_state_sts == `LK_ST_LINKERROR));

  a_linkerror_closed :
  assert property (@(posedge clk) disable iff (rst)
      (sts_linkerror & (stack_tx_open | stack_rx_open | stack_rx_consume)) == 2'b00);

  // Transmit permission
  a_may_send_raw :
  assert property (@(posedge clk) disable iff (rst) tx_may_send |-> raw_active);

  a_may_send_retrain :
  assert property (@(posedge clk) disable iff (rst) tx_may_send |-> (sts_retrain == 2'b00));

  a_tx_open_raw :
  assert property (@(posedge clk) disable iff (rst) (stack_tx_open != 2'b00) |-> raw_active);

  a_open_or_consume :
  assert property (@(posedge clk) disable iff (rst) (stack_rx_open & stack_rx_consume) == 2'b00);

  // Link management message port
  a_lm_hold :
  assert property (@(posedge clk) disable iff (rst)
      (lm_tx_valid && !lm_tx_ready) |=>
      (lm_tx_valid && $stable(
      {lm_tx_opc, lm_tx_stack, lm_tx_state}
  )));

  a_lm_opc :
  assert property (@(posedge clk) disable iff (rst)
      lm_tx_valid |-> ((lm_tx_opc == `LK_OPC_LM_REQ) || (lm_tx_opc == `LK_OPC_LM_RSP) ||
                       (lm_tx_opc == `LK_OPC_LM_PMNAK)));

  a_lm_rx_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0({rx_lm_req, rx_lm_rsp, rx_lm_pmnak}));

  // Pulses
  a_flush_pulse0 :
  assert property (@(posedge clk) disable iff (rst) stack_flush[0] |=> !stack_flush[0]);

  a_flush_pulse1 :
  assert property (@(posedge clk) disable iff (rst) stack_flush[1] |=> !stack_flush[1]);

  a_pm_nak_active0 :
  assert property (@(posedge clk) disable iff (rst)
      flit0_pm_nak |-> (flit0_state_sts == `LK_ST_ACTIVE));

  a_pm_nak_active1 :
  assert property (@(posedge clk) disable iff (rst)
      flit1_pm_nak |-> (flit1_state_sts == `LK_ST_ACTIVE));

  // Quiet outputs in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |=> ((raw_state_req == `LK_REQ_NOP) && !raw_linkerror_req && !lm_tx_valid &&
               !tx_may_send && (stack_tx_open == 2'b00) && (stack_flush == 2'b00)));

endmodule

bind lk_lsm lk_lsm_chk u_lk_lsm_chk (
    .clk(clk),
    .rst(rst),
    .raw_state_sts(raw_state_sts),
    .raw_state_req(raw_state_req),
    .raw_linkerror_req(raw_linkerror_req),
    .raw_active(raw_active),
    .par_done(par_done),
    .tx_may_send(tx_may_send),
    .cfg_valid(cfg_valid),
    .cfg_stack_en(cfg_stack_en),
    .stack_tx_open(stack_tx_open),
    .stack_tx_drain(stack_tx_drain),
    .stack_queue_empty(stack_queue_empty),
    .stack_unacked(stack_unacked),
    .stack_rx_open(stack_rx_open),
    .stack_rx_consume(stack_rx_consume),
    .stack_flush(stack_flush),
    .flit0_state_sts(flit0_state_sts),
    .flit1_state_sts(flit1_state_sts),
    .flit0_pm_nak(flit0_pm_nak),
    .flit1_pm_nak(flit1_pm_nak),
    .rx_lm_req(rx_lm_req),
    .rx_lm_rsp(rx_lm_rsp),
    .rx_lm_pmnak(rx_lm_pmnak),
    .rx_lm_stack(rx_lm_stack),
    .rx_lm_state(rx_lm_state),
    .lm_tx_valid(lm_tx_valid),
    .lm_tx_ready(lm_tx_ready),
    .lm_tx_opc(lm_tx_opc),
    .lm_tx_stack(lm_tx_stack),
    .lm_tx_state(lm_tx_state)
);
