// Adapter state machine of one stack

module lk_lsm_stack (
    clk,
    rst,
    tick,
    raw_state_sts,
    linkerror,
    linkerror_pending,
    linkerror_req,
    enabled,
    state_req,
    rx_active_ack,
    unacked,
    queue_empty,
    rx_req,
    rx_rsp,
    rx_pmnak,
    rx_state,
    act_rsp_valid,
    act_rsp_taken,
    ans_valid,
    ans_opc,
    ans_state,
    ans_taken,
    own_valid,
    own_state,
    own_taken,
    state_sts,
    fresh_active,
    waking,
    rx_active_req,
    pm_nak,
    tx_open,
    tx_drain,
    rx_open,
    rx_consume,
    flush,
    timeout
);
  `include "lk_defs.vh"

  // A flit issued at T1 just before the transmitter closed reaches the
  // unacked flag a few cycles later, so the flag is trusted only after this.
  localparam DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 3'd7;

  input wire clk;
  input wire rst;
  input wire tick;
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  input wire linkerror;
  input wire linkerror_pending;
  input wire linkerror_req;
  input wire enabled;
  input wire [`LK_STATE_W-1:0] state_req;
  input wire rx_active_ack;
  input wire unacked;
  input wire queue_empty;
  input wire rx_req;
  input wire rx_rsp;
  input wire rx_pmnak;
  input wire [`LK_STATE_W-1:0] rx_state;
  output wire act_rsp_valid;
  input wire act_rsp_taken;
  output wire ans_valid;
  output wire [`LK_OPC_W-1:0] ans_opc;
  output wire [`LK_STATE_W-1:0] ans_state;
  input wire ans_taken;
  output wire own_valid;
  output wire [`LK_STATE_W-1:0] own_state;
  input wire own_taken;
  output wire [`LK_STATE_W-1:0] state_sts;
  output wire fresh_active;
  output wire waking;
  output wire rx_active_req;
  output wire pm_nak;
  output wire tx_open;
  output wire tx_drain;
  output wire rx_open;
  output wire rx_consume;
  output wire flush;
  output wire timeout;

  // State classes
  function is_down;
    input [`LK_STATE_W-1:0] s;
    is_down = (s == `LK_ST_LINKRESET) || (s == `LK_ST_DISABLED);
  endfunction

  function is_power;
    input [`LK_STATE_W-1:0] s;
    is_power = (s == `LK_ST_L1) || (s == `LK_ST_L2);
  endfunction

  function is_live;
    input [`LK_STATE_W-1:0] s;
    is_live = (s == `LK_ST_ACTIVE) || (s == `LK_ST_RETRAIN) || is_power(s);
  endfunction

  // Disabled outranks LinkReset, and any other code ranks below both
  function [`LK_STATE_W-1:0] down_max;
    input [`LK_STATE_W-1:0] a;
    input [`LK_STATE_W-1:0] b;
    if ((a == `LK_ST_DISABLED) || (b == `LK_ST_DISABLED)) down_max = `LK_ST_DISABLED;
    else if ((a == `LK_ST_LINKRESET) || (b == `LK_ST_LINKRESET)) down_max = `LK_ST_LINKRESET;
    else down_max = `LK_REQ_NOP;
  endfunction

  reg [`LK_STATE_W-1:0] state_reg;
  reg [`LK_STATE_W-1:0] state_next;
  reg tx_open_reg;
  reg tx_open_next;
  reg rx_open_reg;
  reg rx_open_next;
  reg rx_active_req_reg;
  reg rx_active_req_next;
  reg peer_active_reg;
  reg peer_active_next;
  reg ans_valid_reg;
  reg ans_valid_next;
  reg ans_nak_reg;
  reg ans_nak_next;
  reg [`LK_STATE_W-1:0] ans_state_reg;
  reg [`LK_STATE_W-1:0] ans_state_next;
  reg [`LK_STATE_W-1:0] own_state_reg;
  reg [`LK_STATE_W-1:0] own_state_next;
  reg own_queued_reg;
  reg own_queued_next;
  reg own_void_reg;
  reg own_void_next;
  reg abandon;
  reg taken_down;
  reg [`LK_STATE_W-1:0] pm_state_reg;
  reg [`LK_STATE_W-1:0] pm_state_next;
  reg [DRAIN_W-1:0] pm_drain_reg;
  reg [DRAIN_W-1:0] pm_drain_next;
  reg pm_grant_reg;
  reg pm_grant_next;
  reg [`LK_STATE_W-1:0] pm_taken_reg;
  reg [`LK_STATE_W-1:0] pm_taken_next;
  reg pm_refused_reg;
  reg pm_refused_next;
  reg [`LK_STATE_W-1:0] refused_state_reg;
  reg [`LK_STATE_W-1:0] refused_state_next;
  reg [`LK_TICK_CNT_W-1:0] timer_reg;
  reg [`LK_TICK_CNT_W-1:0] timer_next;
  reg timeout_reg;
  reg timeout_next;
  reg pm_nak_reg;
  reg pm_nak_next;
  reg flush_reg;
  reg flush_next;
  reg rearmed_reg;
  reg rearmed_next;
  reg enter_down;
  reg [`LK_STATE_W-1:0] down_target;

  // An Active request counts for leaving LinkReset, Disabled or LinkError only
  // if the protocol layer dropped it after the stack entered that state.
  wire active_req_fresh = (state_req == `LK_ST_ACTIVE) && rearmed_reg;

  // Raw interface decode
  wire raw_is_active = raw_state_sts == `LK_ST_ACTIVE;
  wire raw_is_reset = raw_state_sts == `LK_ST_RESET;
  wire raw_is_down = is_down(raw_state_sts);

  // Stack decode
  wire state_down = is_down(state_reg);
  wire state_power = is_power(state_reg);
  wire own_down = is_down(own_state_reg);
  wire own_power = is_power(own_state_reg);
  wire req_down = is_down(state_req);
  wire req_power = is_power(state_req);
  wire rx_down = is_down(rx_state);

  // Answers to the partner's Active request
  // An Active request met while this stack's own LinkReset or Disabled request
  // is open waits, and entering that state refuses it. An answer now would open
  // the partner's transmitter toward a receiver that is about to close.
  wire answer_allowed = enabled && (state_reg != `LK_ST_LINKERROR) &&
      !(state_down && unacked) && !own_down;
  assign act_rsp_valid = peer_active_reg && answer_allowed && rx_active_req_reg && rx_active_ack;

  // Own Active request
  reg active_wanted;
  always @* begin
    case (state_reg)
      `LK_ST_RESET: active_wanted = state_req == `LK_ST_ACTIVE;
      `LK_ST_RETRAIN: active_wanted = !req_down;
      `LK_ST_L1, `LK_ST_L2:
      active_wanted = (state_req == `LK_ST_ACTIVE) || peer_active_reg || rx_open_reg;
      `LK_ST_LINKRESET, `LK_ST_DISABLED: active_wanted = active_req_fresh && !unacked;
      default: active_wanted = 1'b0;
    endcase
  end

  // A granted power answer goes first, and the stack enters the power state in the cycle after
  // the sideband takes it
  wire grant_rsp = ans_valid_reg && !ans_nak_reg && is_power(ans_state_reg);
  wire grant_open = grant_rsp || (pm_taken_reg != `LK_REQ_NOP);

  wire start_active = (own_state_reg == `LK_REQ_NOP) && !tx_open_reg && raw_is_active &&
      enabled && !linkerror_pending && active_wanted && !grant_open;

  // Own LinkReset or Disabled request
  // It waits while a granted power answer is still to be taken.
  wire start_down = (own_state_reg == `LK_REQ_NOP) && enabled && !linkerror_pending && req_down &&
      !grant_open && ((state_reg == `LK_ST_ACTIVE) || (state_reg == `LK_ST_RETRAIN) ||
       ((state_reg == `LK_ST_LINKRESET) && (state_req == `LK_ST_DISABLED)));

  // Power entry
  // A power request or grant goes out only once the queued lanes have left and every unit is
  // acknowledged. An own request is committed when the sideband takes it.
  wire pm_held = unacked || !queue_empty;
  wire pm_drained = (pm_drain_reg == {DRAIN_W{1'b0}}) && !pm_held;
  wire own_left = own_power && (!own_queued_reg || own_taken);
  wire pm_wanted = req_power && !pm_refused_reg && (own_state_reg == `LK_REQ_NOP) && !grant_open;
  wire pm_other = (pm_state_reg != `LK_REQ_NOP) && (pm_state_reg != rx_state);
  wire pm_grant_ok = (state_reg == `LK_ST_ACTIVE) && !start_down && (state_req == rx_state) &&
      !pm_other && !pm_grant_reg && !grant_open &&
      ((own_state_reg == `LK_REQ_NOP) || (own_state_reg == rx_state));
  wire live_entry = (state_reg == `LK_ST_ACTIVE) || (state_reg == `LK_ST_RETRAIN);

  // Answers to this stack's own request
  // An answer that names another state than the request belongs to no request and is dropped.
  // LinkReset and Disabled requests may be granted the higher of the two.
  wire own_sent = (own_state_reg != `LK_REQ_NOP) && !own_queued_reg;
  wire answer_match = (rx_state == own_state_reg) || (rx_down && own_down);
  wire answer_in = (rx_rsp || rx_pmnak) && own_sent && answer_match;
  wire rsp_down = rx_down && own_down;

  // Handshake timer
  wire timer_run = own_state_reg != `LK_REQ_NOP;

  always @* begin
    state_next = state_reg;
    tx_open_next = tx_open_reg;
    rx_open_next = rx_open_reg;
    rx_active_req_next = rx_active_req_reg;
    peer_active_next = peer_active_reg;
    ans_valid_next = ans_valid_reg;
    ans_nak_next = ans_nak_reg;
    ans_state_next = ans_state_reg;
    own_state_next = own_state_reg;
    own_queued_next = own_queued_reg;
    own_void_next = own_void_reg;
    abandon = 1'b0;
    taken_down = 1'b0;
    pm_state_next = pm_state_reg;
    pm_drain_next = pm_drain_reg;
    pm_grant_next = pm_grant_reg;
    pm_refused_next = pm_refused_reg;
    refused_state_next = refused_state_reg;
    pm_nak_next = 1'b0;
    enter_down = 1'b0;
    down_target = `LK_REQ_NOP;

    // Retire messages taken by the sideband
    if (act_rsp_taken) begin
      peer_active_next = 1'b0;
      rx_open_next = 1'b1;
    end
    if (ans_taken) ans_valid_next = 1'b0;
    if (own_taken) own_queued_next = 1'b0;

    // Refuse a grant that was still draining when the stack left Active
    // The answer register holds the granted state while the grant drains. The refusal follows
    // one cycle after the exit, so that the answer does not wait on the whole next-state decision.
    if (pm_grant_reg && (state_reg != `LK_ST_ACTIVE) && !ans_valid_reg) begin
      pm_grant_next  = 1'b0;
      ans_valid_next = 1'b1;
      ans_nak_next   = 1'b1;
    end

    // Ask the protocol layer to open its receiver
    if (peer_active_reg && answer_allowed) rx_active_req_next = 1'b1;

    // Forget a refusal once the protocol layer drops that request
    if (pm_refused_reg && (state_req != refused_state_reg)) pm_refused_next = 1'b0;

    // Start an Active handshake
    if (start_active) begin
      own_state_next  = `LK_ST_ACTIVE;
      own_queued_next = 1'b1;
    end

    // Start LinkReset or Disabled
    if (start_down) begin
      own_state_next = state_req;
      own_queued_next = 1'b1;
      tx_open_next = 1'b0;
      pm_state_next = `LK_REQ_NOP;
      pm_grant_next = 1'b0;
      if (pm_grant_reg) begin
        ans_valid_next = 1'b1;
        ans_nak_next   = 1'b1;
      end
    end

    // Step the power entry
    if ((state_reg == `LK_ST_ACTIVE) && !start_down) begin
      if (pm_state_reg == `LK_REQ_NOP) begin
        if (pm_wanted) begin
          pm_state_next = state_req;
          pm_drain_next = DRAIN_CYCLES;
          tx_open_next  = 1'b0;
        end
      end else begin
        if (pm_drain_reg != {DRAIN_W{1'b0}}) pm_drain_next = pm_drain_reg - 1'b1;

        if (pm_grant_reg) begin
          // Decide the grant once drained, or refuse it when the protocol layer moves on
          if (state_req != pm_state_reg) begin
            pm_state_next  = `LK_REQ_NOP;
            pm_grant_next  = 1'b0;
            tx_open_next   = raw_is_active;
            ans_valid_next = 1'b1;
            ans_nak_next   = 1'b1;
            ans_state_next = pm_state_reg;
          end else if (pm_drained) begin
            pm_grant_next  = 1'b0;
            ans_valid_next = 1'b1;
            ans_nak_next   = 1'b0;
            ans_state_next = pm_state_reg;
          end
        end else if (!grant_open && !own_left) begin
          // Send the own request once drained, or withdraw it before the sideband takes it
          if (state_req != pm_state_reg) begin
            pm_state_next   = `LK_REQ_NOP;
            tx_open_next    = raw_is_active;
            own_state_next  = `LK_REQ_NOP;
            own_queued_next = 1'b0;
          end else if ((own_state_reg == `LK_REQ_NOP) && pm_drained) begin
            own_state_next  = pm_state_reg;
            own_queued_next = 1'b1;
          end
        end
      end
    end

    // Go Active once both directions are open
    if ((state_reg != `LK_ST_ACTIVE) && (state_reg != `LK_ST_LINKERROR) && tx_open_reg &&
        rx_open_reg && raw_is_active && enabled)
      state_next = `LK_ST_ACTIVE;

    // Handle partner requests
    if (rx_req) begin
      case (rx_state)
        `LK_ST_ACTIVE: begin
          if (state_reg != `LK_ST_LINKERROR) peer_active_next = 1'b1;
        end
        `LK_ST_L1, `LK_ST_L2: begin
          ans_state_next = rx_state;

          // Answer at once when the stack's own request for the state has left, because it left
          // drained. Otherwise drain first, and let the answer stand in for an own request that
          // the sideband has not taken.
          if (pm_grant_ok && own_left) begin
            ans_valid_next = 1'b1;
            ans_nak_next   = 1'b0;
          end else if (pm_grant_ok) begin
            pm_state_next   = rx_state;
            pm_grant_next   = 1'b1;
            tx_open_next    = 1'b0;
            own_state_next  = `LK_REQ_NOP;
            own_queued_next = 1'b0;
            if (pm_state_reg == `LK_REQ_NOP) pm_drain_next = DRAIN_CYCLES;
          end else begin
            ans_valid_next = 1'b1;
            ans_nak_next   = 1'b1;
          end
        end
        `LK_ST_LINKRESET, `LK_ST_DISABLED: begin
          if (state_reg != `LK_ST_LINKERROR) begin
            down_target = down_max(rx_state, down_max(own_state_next, state_reg));
            ans_valid_next = 1'b1;
            ans_nak_next = 1'b0;
            ans_state_next = down_target;
            enter_down = enabled;
          end
        end
        default: ;
      endcase
    end

    // Take the answer to the open request
    // Answers come back in order and exactly one per request, so the first
    // answer after a request went out belongs to it. A void request's answer
    // is only counted.
    if (answer_in) begin
      own_state_next  = `LK_REQ_NOP;
      own_queued_next = 1'b0;
      own_void_next   = 1'b0;
    end
    if (answer_in && !own_void_reg && rx_rsp && (rx_state == own_state_reg)) begin
      if (own_state_reg == `LK_ST_ACTIVE) tx_open_next = raw_is_active;
      if (own_power && live_entry) begin
        state_next = own_state_reg;
        tx_open_next = 1'b0;
        rx_open_next = 1'b0;
        rx_active_req_next = 1'b0;
      end
    end

    // Enter the power state once the granted answer was taken
    // The take is registered first, because it comes from the message arbiter late in the cycle.
    pm_taken_next = (ans_taken && grant_rsp && live_entry) ? ans_state_reg : `LK_REQ_NOP;
    if ((pm_taken_reg != `LK_REQ_NOP) && live_entry) begin
      state_next = pm_taken_reg;
      tx_open_next = 1'b0;
      rx_open_next = 1'b0;
      rx_active_req_next = 1'b0;
    end
    if (answer_in && !own_void_reg && rx_rsp && rsp_down && (state_reg != `LK_ST_LINKERROR)) begin
      down_target = down_max(rx_state, down_max(own_state_reg, state_reg));
      enter_down  = enabled;
    end

    // Handle a refused power request
    // A refusal that crosses the stack's own grant of the state changes nothing, and one that
    // arrives in Retrain leaves the stack on its way back to Active.
    if (answer_in && !own_void_reg && rx_pmnak && own_power && (state_reg == `LK_ST_ACTIVE) &&
        !(grant_open && (ans_state_reg == own_state_reg))) begin
      pm_state_next = `LK_REQ_NOP;
      pm_refused_next = 1'b1;
      refused_state_next = own_state_reg;
      pm_nak_next = 1'b1;
      tx_open_next = raw_is_active;
    end

    // Follow a raw LinkReset or Disabled
    if (raw_is_down && enabled && (state_reg != `LK_ST_LINKERROR)) begin
      down_target = down_max(raw_state_sts, down_max(down_target, state_reg));
      enter_down  = 1'b1;
    end

    // Enter LinkReset or Disabled
    // An Active request still waiting here belongs to the closed epoch and is
    // refused, so that the partner can pair its answers.
    if (enter_down) begin
      state_next = down_target;
      if (!is_down(own_state_next) || (down_max(own_state_next, down_target) == down_target))
        abandon = 1'b1;
      if (peer_active_next && !rx_req) begin
        ans_valid_next = 1'b1;
        ans_nak_next   = 1'b1;
        ans_state_next = `LK_ST_ACTIVE;
      end
      peer_active_next = 1'b0;
      tx_open_next = 1'b0;
      rx_open_next = 1'b0;
      rx_active_req_next = 1'b0;
    end

    // Close the transmitter while raw is not Active
    // A power request that the sideband took stands through a retrain.
    if (!raw_is_active) begin
      tx_open_next = 1'b0;
      if ((own_state_next == `LK_ST_ACTIVE) || (is_power(own_state_next) && own_queued_next))
        abandon = 1'b1;
      if ((state_reg == `LK_ST_ACTIVE) && (state_next == `LK_ST_ACTIVE))
        state_next = `LK_ST_RETRAIN;
    end

    // Withdraw an abandoned request, or void it once it is out
    if (abandon && (own_state_next != `LK_REQ_NOP)) begin
      if (own_queued_next) begin
        own_state_next  = `LK_REQ_NOP;
        own_queued_next = 1'b0;
      end else begin
        own_void_next = 1'b1;
      end
    end

    // Drop to Reset on raw Reset or without a negotiated stack
    if (raw_is_reset || !enabled) begin
      own_void_next = 1'b0;
      state_next = `LK_ST_RESET;
      own_state_next = `LK_REQ_NOP;
      own_queued_next = 1'b0;
      tx_open_next = 1'b0;
      rx_open_next = 1'b0;
      rx_active_req_next = 1'b0;
      if (raw_is_reset) begin
        peer_active_next = 1'b0;
        ans_valid_next   = 1'b0;
      end
    end

    // Hold LinkError until raw Reset
    if (linkerror || ((state_reg == `LK_ST_LINKERROR) && !raw_is_reset)) begin
      state_next = `LK_ST_LINKERROR;
      own_state_next = `LK_REQ_NOP;
      own_queued_next = 1'b0;
      own_void_next = 1'b0;
      peer_active_next = 1'b0;
      ans_valid_next = 1'b0;
      tx_open_next = 1'b0;
      rx_open_next = 1'b0;
      rx_active_req_next = 1'b0;
    end

    // Rearm the Active request once the protocol layer lets go of it. A stack
    // taken down by anything but its own request ignores a held Active.
    rearmed_next = rearmed_reg || (state_req != `LK_ST_ACTIVE);
    taken_down   = (state_next == `LK_ST_LINKERROR) || (is_down(state_next) && !own_down);
    if ((state_next != state_reg) && taken_down) rearmed_next = state_req != `LK_ST_ACTIVE;

    // Drop power entry progress outside Active
    // The entry state and the refusal are cleared in the first cycle out of Active, one cycle
    // after the exit, because both are read only in Active and a clear on the next state would
    // put the whole next-state decision in front of their flops. The drain count is left as it
    // is, because every entry loads it.
    if (state_next != `LK_ST_ACTIVE) pm_nak_next = 1'b0;
    if (state_reg != `LK_ST_ACTIVE) begin
      pm_state_next   = `LK_REQ_NOP;
      pm_refused_next = 1'b0;
    end
  end

  // Count ticks while a request waits for its answer
  always @* begin
    timer_next   = {`LK_TICK_CNT_W{1'b0}};
    timeout_next = 1'b0;
    if (timer_run) begin
      timer_next = timer_reg;
      if (tick && (timer_reg != `LK_TIMEOUT_TICKS)) timer_next = timer_reg + 1'b1;
      timeout_next = tick && (timer_reg == (`LK_TIMEOUT_TICKS - 1'b1));
    end
  end

  // Pulse a flush on leaving the traffic-carrying states
  always @* begin
    flush_next = is_live(state_reg) && !is_live(state_next);
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= `LK_ST_RESET;
      tx_open_reg <= 1'b0;
      rx_open_reg <= 1'b0;
      rx_active_req_reg <= 1'b0;
      peer_active_reg <= 1'b0;
      ans_valid_reg <= 1'b0;
      ans_nak_reg <= 1'b0;
      ans_state_reg <= `LK_REQ_NOP;
      own_state_reg <= `LK_REQ_NOP;
      own_queued_reg <= 1'b0;
      own_void_reg <= 1'b0;
      pm_state_reg <= `LK_REQ_NOP;
      pm_drain_reg <= {DRAIN_W{1'b0}};
      pm_grant_reg <= 1'b0;
      pm_taken_reg <= `LK_REQ_NOP;
      pm_refused_reg <= 1'b0;
      refused_state_reg <= `LK_REQ_NOP;
      rearmed_reg <= 1'b1;
      timer_reg <= {`LK_TICK_CNT_W{1'b0}};
      timeout_reg <= 1'b0;
      pm_nak_reg <= 1'b0;
      flush_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      tx_open_reg <= tx_open_next;
      rx_open_reg <= rx_open_next;
      rx_active_req_reg <= rx_active_req_next;
      peer_active_reg <= peer_active_next;
      ans_valid_reg <= ans_valid_next;
      ans_nak_reg <= ans_nak_next;
      ans_state_reg <= ans_state_next;
      own_state_reg <= own_state_next;
      own_queued_reg <= own_queued_next;
      own_void_reg <= own_void_next;
      pm_state_reg <= pm_state_next;
      pm_drain_reg <= pm_drain_next;
      pm_grant_reg <= pm_grant_next;
      pm_taken_reg <= pm_taken_next;
      pm_refused_reg <= pm_refused_next;
      refused_state_reg <= refused_state_next;
      rearmed_reg <= rearmed_next;
      timer_reg <= timer_next;
      timeout_reg <= timeout_next;
      pm_nak_reg <= pm_nak_next;
      flush_reg <= flush_next;
    end
  end

  // Outputs
  assign ans_valid = ans_valid_reg;
  assign ans_opc = ans_nak_reg ? `LK_OPC_LM_PMNAK : `LK_OPC_LM_RSP;
  assign ans_state = ans_state_reg;
  // Hold the own request back while LinkError is requested
  assign own_valid = own_queued_reg && !(own_power && pm_held) && !linkerror_req &&
      !(unacked && state_down && (own_state_reg == `LK_ST_ACTIVE));
  assign own_state = own_state_reg;
  assign state_sts = state_reg;
  assign fresh_active = active_req_fresh;
  assign waking = (state_power && (state_req == `LK_ST_ACTIVE)) ||
      (state_down && active_req_fresh) || ((state_power || state_down) &&
      (peer_active_reg || rx_open_reg || tx_open_reg || (own_state_reg == `LK_ST_ACTIVE)));
  assign rx_active_req = rx_active_req_reg;
  assign pm_nak = pm_nak_reg;
  // Open the flit port only while Active
  // The partner's answer sets the transmit flag, but the stack is Active
  // only once its own receiver is open too.
  assign tx_open = tx_open_reg && (state_reg == `LK_ST_ACTIVE);

  // Send the queued lanes while a power request waits
  assign tx_drain = !tx_open_reg && (state_reg == `LK_ST_ACTIVE) && (pm_state_reg != `LK_REQ_NOP);
  assign rx_open = rx_open_reg;
  assign rx_consume = state_down && !rx_open_reg;
  assign flush = flush_reg;
  assign timeout = timeout_reg;

endmodule
