// Capability exchange

module lk_capx #(
    parameter MODULES = 1
) (
    clk,
    rst,
    tick,
    raw_state_sts,
    raw_train_retry_ok,
    cap_en,
    ctrl_dp,
    ctrl_streaming,
    ctrl_cap_hold,
    rx_adv_cap,
    rx_fin_cap,
    rx_cap_word,
    rx_stall,
    rx_cap_restart,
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
    ue_resolve
);

  `include "lk_defs.vh"

  input wire clk;
  input wire rst;

  // Timebase and raw interface
  input wire tick;
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  input wire raw_train_retry_ok;

  // Register fields
  input wire [11:0] cap_en;
  input wire ctrl_dp;
  input wire ctrl_streaming;
  input wire ctrl_cap_hold;

  // Decoded sideband messages
  input wire rx_adv_cap;
  input wire rx_fin_cap;
  input wire [`LK_CAP_W-1:0] rx_cap_word;
  input wire rx_stall;
  input wire rx_cap_restart;

  // Sideband requests
  output wire cap_tx_valid;
  input wire cap_tx_ready;
  output wire [`LK_OPC_W-1:0] cap_tx_opc;
  output wire [`LK_CAP_W-1:0] cap_tx_word;
  output wire stall_tx_valid;
  input wire stall_tx_ready;

  // Negotiated configuration
  output wire [`LK_FMT_W-1:0] cfg_fmt;
  output wire cfg_retry;
  output wire [`LK_MUX_W-1:0] cfg_mux;
  output wire [1:0] cfg_stack_en;
  output wire [1:0] cfg_partner_limit;
  output wire [1:0] cfg_local_limit;
  output wire cfg_retimer;
  output wire [`LK_CREDIT_W-1:0] cfg_credits;
  output wire cfg_valid;

  // Failures
  output wire cap_fail;
  output wire ue_cap_timeout;
  output wire ue_resolve;

  // Exchange states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ADV = 3'd1;
  localparam [STATE_W-1:0] ST_WAIT_ADV = 3'd2;
  localparam [STATE_W-1:0] ST_WAIT_DP = 3'd3;
  localparam [STATE_W-1:0] ST_FIN = 3'd4;
  localparam [STATE_W-1:0] ST_WAIT_FIN = 3'd5;
  localparam [STATE_W-1:0] ST_DONE = 3'd6;
  localparam [STATE_W-1:0] ST_FAIL = 3'd7;

  localparam FMT_BITS = 5;

  // Module count minus one, the value of the modules bit
  localparam [0:0] MODULES_BIT = (MODULES > 1);

  // CAP_RESTART copies per restart, so that one lost copy still drops the partner's kept word
  localparam RESTART_W = 2;
  localparam [RESTART_W-1:0] RESTART_COPIES = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [`LK_CAP_W-1:0] local_reg;
  reg pend_reg;
  reg [`LK_CAP_W-1:0] pend_word_reg;
  reg verdict_reg;
  reg [`LK_TICK_CNT_W-1:0] timer_reg;
  reg [`LK_TICK_CNT_W-1:0] keep_age_reg;
  reg [`LK_TICK_CNT_W-1:0] stall_cnt_reg;
  reg cap_tx_valid_reg;
  reg [`LK_OPC_W-1:0] cap_tx_opc_reg;
  reg [`LK_CAP_W-1:0] cap_tx_word_reg;
  reg stall_tx_valid_reg;
  reg [RESTART_W-1:0] restart_left_reg;
  reg [`LK_STATE_W-1:0] raw_sts_reg;

  // Resolved result, applied once DONE is reached
  reg [`LK_FMT_W-1:0] res_fmt_reg;
  reg res_retry_reg;
  reg [`LK_MUX_W-1:0] res_mux_reg;
  reg [1:0] res_stack_en_reg;
  reg [1:0] res_partner_limit_reg;
  reg res_retimer_reg;
  reg [`LK_CREDIT_W-1:0] res_credits_reg;

  reg [`LK_FMT_W-1:0] cfg_fmt_reg;
  reg cfg_retry_reg;
  reg [`LK_MUX_W-1:0] cfg_mux_reg;
  reg [1:0] cfg_stack_en_reg;
  reg [1:0] cfg_partner_limit_reg;
  reg [1:0] cfg_local_limit_reg;
  reg cfg_retimer_reg;
  reg [`LK_CREDIT_W-1:0] cfg_credits_reg;
  reg cfg_valid_reg;

  reg fail_timeout_reg;
  reg fail_resolve_reg;

  // Register the raw status at the port
  wire raw_is_active = (raw_sts_reg == `LK_ST_ACTIVE);
  wire raw_is_reset = (raw_sts_reg == `LK_ST_RESET);
  wire raw_is_down = !raw_is_active && !raw_is_reset && (raw_sts_reg != `LK_ST_RETRAIN);
  wire raw_reset_entry = (raw_state_sts == `LK_ST_RESET) && !raw_is_reset;

  always @(posedge clk) begin
    if (rst) begin
      raw_sts_reg <= `LK_ST_RESET;
    end else begin
      raw_sts_reg <= raw_state_sts;
    end
  end

  // Build the local word, with formats other than raw only under retry
  wire retry_adv = cap_en[`LK_CAP_RETRY] && raw_train_retry_ok;
  wire [`LK_CAP_W-1:0] local_word = {
    MODULES_BIT,
    ctrl_streaming,
    ctrl_dp,
    {`LK_CREDIT_W{1'b0}},
    1'b0,
    cap_en[`LK_CAP_LIMIT1:`LK_CAP_MUX_STATIC],
    retry_adv,
    cap_en[`LK_CAP_FMT_68B:`LK_CAP_FMT_STD] & {4{retry_adv}},
    cap_en[`LK_CAP_FMT_RAW]
  };

  wire is_dp = local_reg[`LK_CAP_DP];
  wire is_streaming = local_reg[`LK_CAP_STREAMING];
  wire is_up = !is_dp && !is_streaming;

  // Resolve the local word against the partner's
  wire [`LK_CAP_STACK1:0] common = local_reg[`LK_CAP_STACK1:0] & pend_word_reg[`LK_CAP_STACK1:0];
  wire retry_both = common[`LK_CAP_RETRY];
  wire stacks_both = common[`LK_CAP_STACK0] && common[`LK_CAP_STACK1];
  wire partner_ok = is_streaming ? pend_word_reg[`LK_CAP_STREAMING] :
        (!pend_word_reg[`LK_CAP_STREAMING] && (pend_word_reg[`LK_CAP_DP] != is_dp));
  wire modules_ok = (pend_word_reg[`LK_CAP_MODULES] == MODULES_BIT);

  reg [`LK_FMT_W-1:0] new_fmt;
  reg new_fmt_ok;
  reg [`LK_MUX_W-1:0] new_mux;
  reg [1:0] new_stack_en;
  wire new_ok = partner_ok && modules_ok && new_fmt_ok && (new_stack_en != 2'b00);

  always @(*) begin
    new_fmt_ok = 1'b1;
    if (common[`LK_CAP_FMT_RAW]) begin
      new_fmt = `LK_FMT_RAW;
    end else if (common[`LK_CAP_FMT_LATSPARE] && retry_both) begin
      new_fmt = `LK_FMT_LATSPARE;
    end else if (common[`LK_CAP_FMT_LAT] && retry_both) begin
      new_fmt = `LK_FMT_LAT;
    end else if (common[`LK_CAP_FMT_STD] && retry_both) begin
      new_fmt = `LK_FMT_STD;
    end else if (common[`LK_CAP_FMT_68B] && retry_both) begin
      new_fmt = `LK_FMT_68B;
    end else begin
      new_fmt    = `LK_FMT_RAW;
      new_fmt_ok = 1'b0;
    end

    if (!common[`LK_CAP_FMT_RAW] && common[`LK_CAP_MUX_DYNAMIC] && stacks_both) begin
      new_mux      = `LK_MUX_DYNAMIC;
      new_stack_en = 2'b11;
    end else if (!common[`LK_CAP_FMT_RAW] && common[`LK_CAP_MUX_STATIC] && stacks_both) begin
      new_mux      = `LK_MUX_STATIC;
      new_stack_en = 2'b11;
    end else if (common[`LK_CAP_STACK0]) begin
      new_mux      = `LK_MUX_SINGLE;
      new_stack_en = 2'b01;
    end else if (common[`LK_CAP_STACK1]) begin
      new_mux      = `LK_MUX_SINGLE;
      new_stack_en = 2'b10;
    end else begin
      new_mux      = `LK_MUX_SINGLE;
      new_stack_en = 2'b00;
    end
  end

  // Encode the resolved result as the DP sends it in FIN_CAP
  reg [FMT_BITS-1:0] res_fmt_bits;

  always @(*) begin
    case (res_fmt_reg)
      `LK_FMT_STD:      res_fmt_bits = 5'b00010;
      `LK_FMT_LAT:      res_fmt_bits = 5'b00100;
      `LK_FMT_LATSPARE: res_fmt_bits = 5'b01000;
      `LK_FMT_68B:      res_fmt_bits = 5'b10000;
      default:          res_fmt_bits = 5'b00001;
    endcase
  end

  // FIN_CAP follows a resolution that passed, so the common modules bit is the local one
  wire [`LK_CAP_W-1:0] fin_word = {
    MODULES_BIT,
    1'b0,
    1'b1,
    {`LK_CREDIT_W{1'b0}},
    1'b0,
    2'b00,
    res_stack_en_reg,
    res_mux_reg == `LK_MUX_DYNAMIC,
    res_mux_reg == `LK_MUX_STATIC,
    res_retry_reg,
    res_fmt_bits
  };

  // Decode exchange progress. Raw LinkError, or any state but ACTIVE, RETRAIN and RESET, ends
  // a running exchange quietly, so nothing more is sent for a session that cannot finish.
  wire restart_pend = restart_left_reg != {RESTART_W{1'b0}};
  wire start = (state_reg == ST_IDLE) && raw_is_active && !cap_tx_valid_reg && !restart_pend;
  wire running = (state_reg != ST_IDLE) && (state_reg != ST_DONE) && (state_reg != ST_FAIL);
  wire holding = ctrl_cap_hold &&
        (((state_reg == ST_ADV) && !cap_tx_valid_reg) || (state_reg == ST_WAIT_DP));
  wire adv_open = (state_reg == ST_WAIT_ADV) || (state_reg == ST_WAIT_DP) ||
        ((state_reg == ST_ADV) && !is_up);
  wire idle_open = (state_reg == ST_IDLE) && (raw_is_reset || raw_is_active);
  wire pend_clear = (state_reg == ST_IDLE) ? !(raw_is_reset || raw_is_active) : raw_is_reset;
  wire keep_new = rx_adv_cap && idle_open;
  wire keeping = (state_reg == ST_IDLE) && pend_reg && raw_is_reset;
  wire keep_expired = keeping && tick && (keep_age_reg == `LK_TIMEOUT_TICKS - 1'b1);
  wire restart_drop = rx_cap_restart && (state_reg == ST_IDLE);
  wire restart_load = restart_pend && !cap_tx_valid_reg;
  wire evaluate = pend_reg && ((state_reg == ST_WAIT_ADV) || (state_reg == ST_WAIT_DP));
  wire cap_taken = cap_tx_valid_reg && cap_tx_ready;
  wire stall_taken = stall_tx_valid_reg && stall_tx_ready;
  wire send_adv = (state_reg == ST_ADV) && !ctrl_cap_hold && !cap_tx_valid_reg &&
        !stall_tx_valid_reg;
  wire send_fin = (state_reg == ST_FIN) && !cap_tx_valid_reg;
  wire timeout = running && !holding && raw_is_active && tick && !rx_stall &&
        (timer_reg == `LK_TIMEOUT_TICKS - 1'b1);
  wire stall_due = holding && tick && (stall_cnt_reg == `LK_STALL_TICKS - 1'b1);

  // Fail on a message that the state does not expect
  wire bad_adv = running && rx_adv_cap && (!adv_open || pend_reg);
  wire bad_fin = running && rx_fin_cap && (state_reg != ST_WAIT_FIN);
  wire fin_mismatch = (state_reg == ST_WAIT_FIN) && rx_fin_cap && (rx_cap_word != fin_word);
  wire resolve_fail = (evaluate && !new_ok && !is_up) || (cap_taken && (state_reg == ST_ADV) &&
        is_up && !verdict_reg) || bad_adv || bad_fin || fin_mismatch;

  always @(*) begin
    state_next = state_reg;
    if (raw_is_reset) begin
      state_next = ST_IDLE;
    end else if (running && (raw_is_down || timeout || resolve_fail)) begin
      state_next = ST_FAIL;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_next = (ctrl_dp || ctrl_streaming) ? ST_ADV : ST_WAIT_DP;
          end
        end
        ST_ADV: begin
          if (cap_taken) begin
            state_next = is_up ? ST_WAIT_FIN : ST_WAIT_ADV;
          end
        end
        ST_WAIT_ADV: begin
          if (evaluate) begin
            state_next = is_streaming ? ST_DONE : ST_FIN;
          end
        end
        ST_WAIT_DP: begin
          if (evaluate) begin
            state_next = ST_ADV;
          end
        end
        ST_FIN: begin
          if (cap_taken) begin
            state_next = ST_DONE;
          end
        end
        ST_WAIT_FIN: begin
          if (rx_fin_cap) begin
            state_next = ST_DONE;
          end
        end
        default: state_next = state_reg;
      endcase
    end
  end

  // Advance the state and keep the partner's advertisement
  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      local_reg     <= {`LK_CAP_W{1'b0}};
      pend_reg      <= 1'b0;
      pend_word_reg <= {`LK_CAP_W{1'b0}};
      verdict_reg   <= 1'b0;
    end else begin
      state_reg <= state_next;

      if (start) begin
        local_reg <= local_word;
      end

      // An ADV_CAP may come before the local raw interface is ACTIVE. It is dropped when the
      // partner announces a restart, when the raw status passes through any other state, or
      // after it waited out the partner's exchange timeout in RESET, so one from a failed or
      // abandoned session never reaches the next exchange.
      if (pend_clear) begin
        pend_reg <= 1'b0;
      end else if (rx_adv_cap && (idle_open || adv_open)) begin
        pend_reg      <= 1'b1;
        pend_word_reg <= rx_cap_word;
      end else if (evaluate || keep_expired || restart_drop) begin
        pend_reg <= 1'b0;
      end

      if (evaluate) begin
        verdict_reg <= new_ok;
      end
    end
  end

  // Keep the resolved result
  always @(posedge clk) begin
    if (rst) begin
      res_fmt_reg           <= `LK_FMT_RAW;
      res_retry_reg         <= 1'b0;
      res_mux_reg           <= `LK_MUX_SINGLE;
      res_stack_en_reg      <= 2'b00;
      res_partner_limit_reg <= 2'b00;
      res_retimer_reg       <= 1'b0;
      res_credits_reg       <= {`LK_CREDIT_W{1'b0}};
    end else if (evaluate) begin
      res_fmt_reg           <= new_fmt;
      res_retry_reg         <= retry_both && (new_fmt != `LK_FMT_RAW);
      res_mux_reg           <= new_mux;
      res_stack_en_reg      <= new_stack_en;
      res_partner_limit_reg <= pend_word_reg[`LK_CAP_LIMIT1:`LK_CAP_LIMIT0];
      res_retimer_reg       <= pend_word_reg[`LK_CAP_RETIMER];
      res_credits_reg       <= pend_word_reg[`LK_CAP_CREDITS];
    end
  end

  // Apply the result once DONE is reached and hold it until raw RESET
  always @(posedge clk) begin
    if (rst || raw_is_reset) begin
      cfg_fmt_reg           <= `LK_FMT_RAW;
      cfg_retry_reg         <= 1'b0;
      cfg_mux_reg           <= `LK_MUX_SINGLE;
      cfg_stack_en_reg      <= 2'b00;
      cfg_partner_limit_reg <= 2'b00;
      cfg_local_limit_reg   <= 2'b00;
      cfg_retimer_reg       <= 1'b0;
      cfg_credits_reg       <= {`LK_CREDIT_W{1'b0}};
      cfg_valid_reg         <= 1'b0;
    end else if ((state_reg == ST_DONE) && !cfg_valid_reg) begin
      cfg_fmt_reg           <= res_fmt_reg;
      cfg_retry_reg         <= res_retry_reg;
      cfg_mux_reg           <= res_mux_reg;
      cfg_stack_en_reg      <= res_stack_en_reg;
      cfg_partner_limit_reg <= res_partner_limit_reg;
      cfg_local_limit_reg   <= local_reg[`LK_CAP_LIMIT1:`LK_CAP_LIMIT0];
      cfg_retimer_reg       <= res_retimer_reg;
      cfg_credits_reg       <= res_credits_reg;
      cfg_valid_reg         <= 1'b1;
    end
  end

  // Count exchange ticks, restarting on partner stalls and holding at zero during a local hold
  always @(posedge clk) begin
    if (rst || !running || holding || rx_stall || timeout) begin
      timer_reg <= {`LK_TICK_CNT_W{1'b0}};
    end else if (tick && raw_is_active) begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  // Age a kept advertisement while the raw interface stays in RESET
  // The partner's exchange has timed out when the age reaches the timeout,
  // so the word is dropped then. A newer ADV_CAP restarts the age.
  always @(posedge clk) begin
    if (rst || !keeping || keep_new || keep_expired) begin
      keep_age_reg <= {`LK_TICK_CNT_W{1'b0}};
    end else if (tick) begin
      keep_age_reg <= keep_age_reg + 1'b1;
    end
  end

  // Pace stalls while the local word is held
  always @(posedge clk) begin
    if (rst || !holding || raw_is_reset) begin
      stall_cnt_reg <= {`LK_TICK_CNT_W{1'b0}};
    end else if (stall_due) begin
      stall_cnt_reg <= {`LK_TICK_CNT_W{1'b0}};
    end else if (tick) begin
      stall_cnt_reg <= stall_cnt_reg + 1'b1;
    end
  end

  // Offer requests to the sideband engine until they are taken
  // Both CAP_RESTART copies share the capability request with ADV_CAP and FIN_CAP and go ahead
  // of both, so the partner sees one before the next advertisement even if the other is lost.
  always @(posedge clk) begin
    if (rst) begin
      cap_tx_valid_reg   <= 1'b0;
      cap_tx_opc_reg     <= `LK_OPC_ADV_CAP;
      cap_tx_word_reg    <= {`LK_CAP_W{1'b0}};
      stall_tx_valid_reg <= 1'b0;
      restart_left_reg   <= RESTART_COPIES;
    end else begin
      if (raw_reset_entry) begin
        restart_left_reg <= RESTART_COPIES;
      end else if (restart_load) begin
        restart_left_reg <= restart_left_reg - 1'b1;
      end

      if (cap_taken) begin
        cap_tx_valid_reg <= 1'b0;
      end else if (restart_load) begin
        cap_tx_valid_reg <= 1'b1;
        cap_tx_opc_reg   <= `LK_OPC_CAP_RESTART;
        cap_tx_word_reg  <= {`LK_CAP_W{1'b0}};
      end else if (!raw_is_reset && !raw_is_down && !resolve_fail && !timeout && send_adv) begin
        cap_tx_valid_reg <= 1'b1;
        cap_tx_opc_reg   <= `LK_OPC_ADV_CAP;
        cap_tx_word_reg  <= local_reg;
      end else if (!raw_is_reset && !raw_is_down && !resolve_fail && !timeout && send_fin) begin
        cap_tx_valid_reg <= 1'b1;
        cap_tx_opc_reg   <= `LK_OPC_FIN_CAP;
        cap_tx_word_reg  <= fin_word;
      end

      if (stall_taken) begin
        stall_tx_valid_reg <= 1'b0;
      end else if (stall_due && !raw_is_reset && !raw_is_down) begin
        stall_tx_valid_reg <= 1'b1;
      end
    end
  end

  // Pulse the failure causes
  always @(posedge clk) begin
    if (rst) begin
      fail_timeout_reg <= 1'b0;
      fail_resolve_reg <= 1'b0;
    end else begin
      fail_timeout_reg <= !raw_is_reset && !raw_is_down && timeout && !resolve_fail;
      fail_resolve_reg <= !raw_is_reset && !raw_is_down && running && resolve_fail;
    end
  end

  assign cap_tx_valid      = cap_tx_valid_reg;
  assign cap_tx_opc        = cap_tx_opc_reg;
  assign cap_tx_word       = cap_tx_word_reg;
  assign stall_tx_valid    = stall_tx_valid_reg;

  assign cfg_fmt           = cfg_fmt_reg;
  assign cfg_retry         = cfg_retry_reg;
  assign cfg_mux           = cfg_mux_reg;
  assign cfg_stack_en      = cfg_stack_en_reg;
  assign cfg_partner_limit = cfg_partner_limit_reg;
  assign cfg_local_limit   = cfg_local_limit_reg;
  assign cfg_retimer       = cfg_retimer_reg;
  assign cfg_credits       = cfg_credits_reg;
  assign cfg_valid         = cfg_valid_reg;

  assign cap_fail          = fail_timeout_reg || fail_resolve_reg;
  assign ue_cap_timeout    = fail_timeout_reg;
  assign ue_resolve        = fail_resolve_reg;

endmodule
