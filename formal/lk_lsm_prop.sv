// Link state machine proof

module lk_lsm_prop (
    input logic clk,
    input logic rst,
    input logic tick,
    input logic ctrl_link_en,
    input logic ctrl_retrain,
    input logic [3:0] raw_state_sts,
    input logic raw_phy_retrain_req,
    input logic raw_phy_ue,
    input logic retrain_req,
    input logic ue_ack_window,
    input logic cap_fail,
    input logic par_timeout,
    input logic par_done,
    input logic cfg_valid,
    input logic [1:0] cfg_stack_en,
    input logic [1:0] stack_unacked,
    input logic [1:0] stack_queue_empty,
    input logic [3:0] flit0_state_req,
    input logic [3:0] flit1_state_req,
    input logic flit0_rx_active_ack,
    input logic flit1_rx_active_ack,
    input logic rx_lm_req,
    input logic rx_lm_rsp,
    input logic rx_lm_pmnak,
    input logic rx_lm_stack,
    input logic [3:0] rx_lm_state,
    input logic lm_tx_ready
);

  localparam [3:0] ST_RESET = 4'h0;
  localparam [3:0] ST_ACTIVE = 4'h1;
  localparam [3:0] ST_L1 = 4'h4;
  localparam [3:0] ST_L2 = 4'h8;
  localparam [3:0] ST_LINKRESET = 4'h9;
  localparam [3:0] ST_LINKERROR = 4'hA;
  localparam [3:0] ST_RETRAIN = 4'hB;
  localparam [3:0] ST_DISABLED = 4'hC;
  localparam [3:0] REQ_NOP = 4'h0;
  localparam [5:0] OPC_LM_REQ = 6'h08;
  localparam [5:0] OPC_LM_RSP = 6'h09;

  logic [3:0] raw_state_req;
  logic raw_linkerror_req;
  logic raw_active;
  logic raw_reset_seen;
  logic tx_may_send;
  logic [1:0] stack_tx_open;
  logic [1:0] stack_tx_drain;
  logic [1:0] stack_rx_open;
  logic [1:0] stack_rx_consume;
  logic [1:0] stack_flush;
  logic [3:0] flit0_state_sts;
  logic [3:0] flit1_state_sts;
  logic flit0_rx_active_req;
  logic flit1_rx_active_req;
  logic flit0_pm_nak;
  logic flit1_pm_nak;
  logic lm_tx_valid;
  logic [5:0] lm_tx_opc;
  logic lm_tx_stack;
  logic [3:0] lm_tx_state;
  logic ue_hs_timeout;

  lk_lsm u_dut (
      .clk                (clk),
      .rst                (rst),
      .tick               (tick),
      .ctrl_link_en       (ctrl_link_en),
      .ctrl_retrain       (ctrl_retrain),
      .raw_state_sts      (raw_state_sts),
      .raw_phy_retrain_req(raw_phy_retrain_req),
      .raw_phy_ue         (raw_phy_ue),
      .retrain_req        (retrain_req),
      .ue_ack_window      (ue_ack_window),
      .cap_fail           (cap_fail),
      .par_timeout        (par_timeout),
      .par_done           (par_done),
      .cfg_valid          (cfg_valid),
      .cfg_stack_en       (cfg_stack_en),
      .stack_unacked      (stack_unacked),
      .stack_queue_empty  (stack_queue_empty),
      .flit0_state_req    (flit0_state_req),
      .flit1_state_req    (flit1_state_req),
      .flit0_rx_active_ack(flit0_rx_active_ack),
      .flit1_rx_active_ack(flit1_rx_active_ack),
      .rx_lm_req          (rx_lm_req),
      .rx_lm_rsp          (rx_lm_rsp),
      .rx_lm_pmnak        (rx_lm_pmnak),
      .rx_lm_stack        (rx_lm_stack),
      .rx_lm_state        (rx_lm_state),
      .lm_tx_ready        (lm_tx_ready),
      .raw_state_req      (raw_state_req),
      .raw_linkerror_req  (raw_linkerror_req),
      .raw_active         (raw_active),
      .raw_reset_seen     (raw_reset_seen),
      .tx_may_send        (tx_may_send),
      .stack_tx_open      (stack_tx_open),
      .stack_tx_drain     (stack_tx_drain),
      .stack_rx_open      (stack_rx_open),
      .stack_rx_consume   (stack_rx_consume),
      .stack_flush        (stack_flush),
      .flit0_state_sts    (flit0_state_sts),
      .flit1_state_sts    (flit1_state_sts),
      .flit0_rx_active_req(flit0_rx_active_req),
      .flit1_rx_active_req(flit1_rx_active_req),
      .flit0_pm_nak       (flit0_pm_nak),
      .flit1_pm_nak       (flit1_pm_nak),
      .lm_tx_valid        (lm_tx_valid),
      .lm_tx_opc          (lm_tx_opc),
      .lm_tx_stack        (lm_tx_stack),
      .lm_tx_state        (lm_tx_state),
      .ue_hs_timeout      (ue_hs_timeout)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Keep the last two cycles of the inputs that the checks look back on
  logic rst_q;
  logic [3:0] raw_q;
  logic [3:0] raw_qq;
  logic cfg_valid_q;
  logic [1:0] cfg_stack_en_q;
  logic par_done_q;
  logic lm_valid_q;
  logic lm_ready_q;
  logic linkerror_req_q;

  always_ff @(posedge clk) begin
    rst_q           <= rst;
    linkerror_req_q <= raw_linkerror_req && !rst;
    lm_valid_q      <= lm_tx_valid && !rst;
    lm_ready_q      <= lm_tx_ready;
    raw_q           <= raw_state_sts;
    raw_qq          <= raw_q;
    cfg_valid_q     <= cfg_valid && !rst;
    cfg_stack_en_q  <= cfg_stack_en;
    par_done_q      <= par_done;
  end

  // Constrain the PHY, the exchange and the sideband
  // The PHY reports only the codes of its status bus and may change them in any order. The
  // negotiated configuration enables a stack, holds while valid and is cleared only two cycles
  // after a raw RESET, as the exchange registers the status once more. The sideband decodes at
  // most one link management message per cycle.
  function automatic logic raw_code(input logic [3:0] code);
    return (code == ST_RESET) || (code == ST_ACTIVE) || (code == ST_RETRAIN) ||
        (code == ST_L1) || (code == ST_L2) || (code == ST_LINKRESET) || (code == ST_DISABLED) ||
        (code == ST_LINKERROR);
  endfunction

  always_comb begin
    assume (raw_code(raw_state_sts));
    if (cfg_valid) assume (cfg_stack_en != 2'b00);
    if (started && cfg_valid && cfg_valid_q) assume (cfg_stack_en == cfg_stack_en_q);
    if (started && cfg_valid_q && !cfg_valid) assume (raw_qq == ST_RESET);
    assume ({1'b0, rx_lm_req} + {1'b0, rx_lm_rsp} + {1'b0, rx_lm_pmnak} <= 2'd1);
  end

  // Name the stack states
  logic [1:0] enabled_q;
  logic [1:0] sts_active;
  logic [1:0] sts_retrain;
  logic [1:0] sts_linkerror;
  logic [1:0] sts_linkreset;
  logic [1:0] sts_disabled;
  logic [1:0] sts_closed;
  logic [1:0] disabled_q;
  logic [1:0] linkerror_q;

  assign sts_active = {flit1_state_sts == ST_ACTIVE, flit0_state_sts == ST_ACTIVE};
  assign sts_retrain = {flit1_state_sts == ST_RETRAIN, flit0_state_sts == ST_RETRAIN};
  assign sts_linkerror = {flit1_state_sts == ST_LINKERROR, flit0_state_sts == ST_LINKERROR};
  assign sts_linkreset = {flit1_state_sts == ST_LINKRESET, flit0_state_sts == ST_LINKRESET};
  assign sts_disabled = {flit1_state_sts == ST_DISABLED, flit0_state_sts == ST_DISABLED};

  // Retrain, or a state that carries none of the stack's traffic
  // Reset counts, because a PHY that drops to RESET takes every stack out of the retrain.
  function automatic logic closed_state(input logic [3:0] state);
    return (state == ST_RETRAIN) || (state == ST_LINKERROR) || (state == ST_LINKRESET) ||
        (state == ST_DISABLED) || (state == ST_L1) || (state == ST_L2) || (state == ST_RESET);
  endfunction

  assign sts_closed = {closed_state(flit1_state_sts), closed_state(flit0_state_sts)};

  always_ff @(posedge clk) begin
    enabled_q   <= {2{cfg_valid}} & cfg_stack_en;
    disabled_q  <= sts_disabled;
    linkerror_q <= sts_linkerror;
  end

  // Follow the stacks that were Active since raw left Active, and which have reached Retrain
  logic [1:0] was_active_q;
  logic [1:0] reached_q;
  logic [1:0] was_active;
  logic [1:0] reached;
  logic [1:0] waiting_q;

  assign was_active = (raw_state_sts == ST_ACTIVE) ? 2'b00 : (was_active_q | sts_active);
  assign reached = (raw_state_sts == ST_ACTIVE) ? 2'b00 : (reached_q | sts_closed);

  always_ff @(posedge clk) begin
    if (rst) begin
      was_active_q <= 2'b00;
      reached_q    <= 2'b00;
      waiting_q    <= 2'b00;
    end else begin
      was_active_q <= was_active;
      reached_q    <= reached;
      waiting_q    <= was_active & ~reached;
    end
  end

  // Check a stack is Active only while raw is Active, one cycle behind the raw status
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (sts_active[0]) assert (raw_q == ST_ACTIVE);
      if (sts_active[1]) assert (raw_q == ST_ACTIVE);
      if (stack_tx_open != 2'b00) assert (raw_active && (raw_q == ST_ACTIVE));
      if (tx_may_send) assert (raw_q == ST_ACTIVE);
    end
  end

  // Check LinkError over Disabled over LinkReset
  // A stack enters LinkError only from the raw status. While the adapter's own request waits
  // for it the transmitter stays closed, and from the cycle after the request rises no stack
  // loads a request of its own.
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (raw_linkerror_req) begin
        assert (raw_state_req == REQ_NOP);
        assert (!tx_may_send && (stack_tx_open == 2'b00));
      end
      if (linkerror_req_q && lm_tx_valid && (!lm_valid_q || lm_ready_q)) begin
        assert (lm_tx_opc != OPC_LM_REQ);
      end
      if ((sts_linkerror & ~linkerror_q) != 2'b00) assert (raw_q == ST_LINKERROR);
      if (raw_q == ST_LINKERROR) assert (sts_linkerror == 2'b11);
      if (raw_q != ST_RESET) assert ((linkerror_q & ~sts_linkerror) == 2'b00);
      if (raw_state_req == ST_LINKRESET) assert ((disabled_q & enabled_q) == 2'b00);
      if (raw_q == ST_DISABLED) assert (sts_linkreset == 2'b00);
      assert ((disabled_q & sts_linkreset) == 2'b00);
    end
  end

  // Check the retrain exit waits for every stack that was Active
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if ((raw_state_req == ST_ACTIVE) && (raw_q == ST_RETRAIN)) begin
        assert (waiting_q == 2'b00);
        assert (par_done_q);
      end
    end
  end

  // Check that one request and its answer take a stack into a power state
  // The answering stack enters one cycle after its LM_RSP is loaded for the sideband, the
  // requesting stack one cycle after the LM_RSP for it arrives. A request is loaded only from an
  // empty lane queue with every unit acknowledged, as the unit registered those flags two cycles
  // before the load. A grant is decided on that condition some cycles before it is loaded, and
  // the free inputs here can raise the unit count behind a closed port, which the transmitter
  // cannot, so the bound checker checks grants in simulation instead.
  logic entry_valid_q;
  logic entry_ready_q;
  logic [1:0] queue_empty_q;
  logic [1:0] unacked_q;
  logic [1:0] queue_empty_qq;
  logic [1:0] unacked_qq;
  logic [1:0] rx_rsp_q;
  logic [3:0] rx_state_q;
  logic [3:0] sts_q[2];
  logic lm_load;
  logic [1:0] load_pm_req;
  logic [1:0] load_pm_rsp;
  logic [1:0] load_pm_rsp_q;
  logic [3:0] lm_state_q;
  logic [1:0] entered;
  logic [3:0] sts[2];

  function automatic logic power(input logic [3:0] state);
    return (state == ST_L1) || (state == ST_L2);
  endfunction

  function automatic logic down_or_reset(input logic [3:0] state);
    return (state == ST_LINKERROR) || (state == ST_LINKRESET) || (state == ST_DISABLED) ||
        (state == ST_RESET);
  endfunction

  always_ff @(posedge clk) begin
    entry_valid_q    <= lm_tx_valid;
    entry_ready_q    <= lm_tx_ready;
    queue_empty_q <= stack_queue_empty;
    unacked_q     <= stack_unacked;
    queue_empty_qq <= queue_empty_q;
    unacked_qq    <= unacked_q;
    rx_rsp_q      <= {rx_lm_rsp && rx_lm_stack, rx_lm_rsp && !rx_lm_stack};
    rx_state_q    <= rx_lm_state;
    sts_q[0]      <= flit0_state_sts;
    sts_q[1]      <= flit1_state_sts;
    load_pm_rsp_q <= load_pm_rsp;
    lm_state_q    <= lm_tx_state;
  end

  assign sts[0] = flit0_state_sts;
  assign sts[1] = flit1_state_sts;
  assign lm_load = lm_tx_valid && (!entry_valid_q || entry_ready_q);
  assign load_pm_req = {2{lm_load && (lm_tx_opc == OPC_LM_REQ) && power(lm_tx_state)}} &
      {lm_tx_stack, !lm_tx_stack};
  assign load_pm_rsp = {2{lm_load && (lm_tx_opc == OPC_LM_RSP) && power(lm_tx_state)}} &
      {lm_tx_stack, !lm_tx_stack};
  assign entered = {power(sts[1]) && !power(sts_q[1]), power(sts[0]) && !power(sts_q[0])};

  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      for (int n = 0; n < 2; n++) begin
        if (entered[n])
          assert ((load_pm_rsp_q[n] && (lm_state_q == sts[n])) ||
                  (rx_rsp_q[n] && (rx_state_q == sts[n])));
        if (load_pm_rsp_q[n]) assert ((sts[n] == lm_state_q) || down_or_reset(sts[n]));
        if (load_pm_req[n]) assert (queue_empty_qq[n] && !unacked_qq[n]);
      end
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      cover (sts_active == 2'b11);
      cover ((raw_state_req == ST_ACTIVE) && (raw_q == ST_RETRAIN) && (was_active_q != 2'b00));
      cover ((raw_state_req == ST_DISABLED) && (sts_linkreset != 2'b00));
      cover ((raw_state_req == ST_LINKRESET) && (raw_q == ST_ACTIVE));
      cover (raw_linkerror_req && (raw_q == ST_ACTIVE));
      cover (raw_linkerror_req && (sts_active != 2'b00));
      cover ((raw_q == ST_DISABLED) && (disabled_q == 2'b00) && (sts_disabled != 2'b00));
      cover (entered[0] && load_pm_rsp_q[0]);
      cover (entered[1] && rx_rsp_q[1] && (sts_q[1] == ST_RETRAIN));
    end
  end

endmodule
