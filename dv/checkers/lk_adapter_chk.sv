// Adapter cover points

module lk_adapter_chk #(
    parameter int MODULES = 1
) (
    clk,
    rst,
    cfg_valid,
    cfg_fmt,
    cfg_mux,
    cfg_retimer,
    raw_state_req,
    raw_linkerror_req,
    flit0_state_sts,
    flit1_state_sts,
    s_flit0_valid,
    s_flit0_ready,
    s_flit1_valid,
    s_flit1_ready,
    m_raw_valid,
    m_raw_ready,
    tx_may_send,
    credit_ok,
    replay_busy,
    rx_ack_valid,
    rx_ack_nak,
    par_rx_en,
    par_rx_n,
    rx_par_block,
    r3_valid,
    r3_lane_deliver,
    m_flit0_lane_valid,
    m_flit1_lane_valid,
    trail_repeating,
    trail_replay_start,
    cfg_partner_limit,
    hold,
    t1_valid,
    t1_kind,
    t1_stack,
    t1_unit_stack,
    t2_valid,
    t2_kind,
    t2_unit,
    rx_credit_valid,
    raw_active,
    raw_reset_seen,
    episode_start,
    episode,
    nak_pending,
    consume,
    unit_carries_ack,
    unit_nak
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic cfg_valid;
  input logic [`LK_FMT_W-1:0] cfg_fmt;
  input logic [`LK_MUX_W-1:0] cfg_mux;
  input logic cfg_retimer;
  input logic [`LK_STATE_W-1:0] raw_state_req;
  input logic raw_linkerror_req;
  input logic [`LK_STATE_W-1:0] flit0_state_sts;
  input logic [`LK_STATE_W-1:0] flit1_state_sts;
  input logic s_flit0_valid;
  input logic s_flit0_ready;
  input logic s_flit1_valid;
  input logic s_flit1_ready;
  input logic m_raw_valid;
  input logic m_raw_ready;
  input logic tx_may_send;
  input logic credit_ok;
  input logic replay_busy;
  input logic rx_ack_valid;
  input logic rx_ack_nak;
  input logic par_rx_en;
  input logic [`LK_PAR_N_W-1:0] par_rx_n;
  input logic rx_par_block;
  input logic r3_valid;
  input logic [MODULES*`LK_LANES-1:0] r3_lane_deliver;
  input logic [MODULES*`LK_LANES-1:0] m_flit0_lane_valid;
  input logic [MODULES*`LK_LANES-1:0] m_flit1_lane_valid;
  input logic trail_repeating;
  input logic trail_replay_start;
  input logic [1:0] cfg_partner_limit;
  input logic hold;
  input logic t1_valid;
  input logic [MODULES*`LK_LANES*`LK_KIND_W-1:0] t1_kind;
  input logic [MODULES*`LK_LANES-1:0] t1_stack;
  input logic [1:0] t1_unit_stack;
  input logic t2_valid;
  input logic [MODULES*`LK_LANES*`LK_KIND_W-1:0] t2_kind;
  input logic t2_unit;
  input logic [MODULES-1:0] rx_credit_valid;
  input logic raw_active;
  input logic raw_reset_seen;
  input logic episode_start;
  input logic episode;
  input logic nak_pending;
  input logic consume;
  input logic unit_carries_ack;
  input logic unit_nak;

  localparam int STREAM_BEATS = 32;

  logic [1:0][`LK_STATE_W-1:0] state;
  logic [1:0][`LK_STATE_W-1:0] state_prev;
  logic [1:0] taken;
  logic [1:0][5:0] streak_reg;
  logic [1:0] streamed_reg;

  assign state[0] = flit0_state_sts;
  assign state[1] = flit1_state_sts;
  assign taken[0] = s_flit0_valid && s_flit0_ready;
  assign taken[1] = s_flit1_valid && s_flit1_ready;

  always_ff @(posedge clk) begin
    state_prev <= state;
  end

  // A stack status change of either stack
  function automatic logic moved(input logic [`LK_STATE_W-1:0] from, input logic [`LK_STATE_W-1:0] to);
    moved = 1'b0;
    for (int stack = 0; stack < 2; stack++) begin
      if ((state_prev[stack] == from) && (state[stack] == to)) moved = 1'b1;
    end
  endfunction

  function automatic logic left(input logic [`LK_STATE_W-1:0] from);
    left = 1'b0;
    for (int stack = 0; stack < 2; stack++) begin
      if ((state_prev[stack] == from) && (state[stack] != from)) left = 1'b1;
    end
  endfunction

  // Follow the other stack's streaming while one stack is in L1
  // A stack counts as streaming at the full rate once its port took a beat in
  // STREAM_BEATS cycles in a row during the L1 stay.
  always_ff @(posedge clk) begin
    for (int stack = 0; stack < 2; stack++) begin
      if (rst || (state[stack] != `LK_ST_L1) || !taken[1-stack]) begin
        streak_reg[stack] <= '0;
      end else if (streak_reg[stack] != 6'(STREAM_BEATS)) begin
        streak_reg[stack] <= streak_reg[stack] + 6'd1;
      end
      if (rst || (state[stack] != `LK_ST_L1)) begin
        streamed_reg[stack] <= 1'b0;
      end else if (streak_reg[stack] == 6'(STREAM_BEATS)) begin
        streamed_reg[stack] <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // The receive demultiplexer delivers whole flits or halves outside 68B format, in each
  // module slot
  function automatic logic half_pattern(input logic [MODULES*`LK_LANES-1:0] lanes);
    logic [`LK_LANES-1:0] slot;
    half_pattern = 1'b1;
    for (int m = 0; m < MODULES; m++) begin
      slot = lanes[m*`LK_LANES+:`LK_LANES];
      if (!((slot == 4'b0000) || (slot == 4'b0011) || (slot == 4'b1100) || (slot == 4'b1111))) begin
        half_pattern = 1'b0;
      end
    end
  endfunction

  a_rxdemux_halves_in :
  assert property (r3_valid && cfg_fmt != `LK_FMT_68B |-> half_pattern(r3_lane_deliver));
  a_rxdemux_halves0 :
  assert property (cfg_fmt != `LK_FMT_68B |=> half_pattern(m_flit0_lane_valid));
  a_rxdemux_halves1 :
  assert property (cfg_fmt != `LK_FMT_68B |=> half_pattern(m_flit1_lane_valid));

  // Negotiated formats and modes
  c_fmt_raw :
  cover property (cfg_valid && (cfg_fmt == `LK_FMT_RAW));
  c_fmt_std :
  cover property (cfg_valid && (cfg_fmt == `LK_FMT_STD));
  c_fmt_lat :
  cover property (cfg_valid && (cfg_fmt == `LK_FMT_LAT));
  c_fmt_latspare :
  cover property (cfg_valid && (cfg_fmt == `LK_FMT_LATSPARE));
  c_fmt_68b :
  cover property (cfg_valid && (cfg_fmt == `LK_FMT_68B));
  c_mux_single :
  cover property (cfg_valid && (cfg_mux == `LK_MUX_SINGLE));
  c_mux_static :
  cover property (cfg_valid && (cfg_mux == `LK_MUX_STATIC));
  c_mux_dynamic :
  cover property (cfg_valid && (cfg_mux == `LK_MUX_DYNAMIC));

  // Stack states and transitions
  c_stack_up :
  cover property (moved(`LK_ST_RESET, `LK_ST_ACTIVE));
  c_stack_retrain :
  cover property (moved(`LK_ST_ACTIVE, `LK_ST_RETRAIN));
  c_stack_retrain_exit :
  cover property (moved(`LK_ST_RETRAIN, `LK_ST_ACTIVE));
  c_stack_l1 :
  cover property (moved(`LK_ST_ACTIVE, `LK_ST_L1));
  c_stack_l1_wake :
  cover property (moved(`LK_ST_L1, `LK_ST_ACTIVE));
  c_stack_l2 :
  cover property (moved(`LK_ST_ACTIVE, `LK_ST_L2));
  c_stack_l2_exit :
  cover property (left(`LK_ST_L2));
  c_stack_linkreset :
  cover property (moved(`LK_ST_ACTIVE, `LK_ST_LINKRESET));
  c_stack_linkreset_exit :
  cover property (left(`LK_ST_LINKRESET));
  c_stack_disabled :
  cover property (moved(`LK_ST_ACTIVE, `LK_ST_DISABLED));
  c_stack_disabled_exit :
  cover property (left(`LK_ST_DISABLED));
  c_stack_linkerror :
  cover property ((state[0] == `LK_ST_LINKERROR) && (state_prev[0] != `LK_ST_LINKERROR) ||
      (state[1] == `LK_ST_LINKERROR) && (state_prev[1] != `LK_ST_LINKERROR));
  c_stack_linkerror_exit :
  cover property (moved(`LK_ST_LINKERROR, `LK_ST_RESET));

  // Raw interface requests
  c_req_active :
  cover property (raw_state_req == `LK_ST_ACTIVE);
  c_req_retrain :
  cover property (raw_state_req == `LK_ST_RETRAIN);
  c_req_l1 :
  cover property (raw_state_req == `LK_ST_L1);
  c_req_l2 :
  cover property (raw_state_req == `LK_ST_L2);
  c_req_linkreset :
  cover property (raw_state_req == `LK_ST_LINKRESET);
  c_req_disabled :
  cover property (raw_state_req == `LK_ST_DISABLED);
  c_req_linkerror :
  cover property (raw_linkerror_req);

  // Flow control
  c_raw_backpressure :
  cover property (m_raw_valid && !m_raw_ready);
  c_credit_exhausted :
  cover property (cfg_valid && cfg_retimer && tx_may_send && !credit_ok);

  // Retry
  c_nak_in_replay :
  cover property (rx_ack_valid && rx_ack_nak && replay_busy);

  // Count the same case for the tests that must reach it
  logic [31:0] nak_in_replay_hits;

  always_ff @(posedge clk) begin
    if (rst) begin
      nak_in_replay_hits <= '0;
    end else if (rx_ack_valid && rx_ack_nak && replay_busy) begin
      nak_in_replay_hits <= nak_in_replay_hits + 32'd1;
    end
  end

  // One NAK unit per error episode
  // An episode start allows one unit with a NAK, and so does a retrain while the NAK is still
  // pending, since the unit that carried it may have been discarded. Clearing the pending NAK
  // withdraws the allowance.
  logic nak_unit;
  logic nak_allowed_reg;

  assign nak_unit = consume && unit_carries_ack && unit_nak;

  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      nak_allowed_reg <= 1'b0;
    end else begin
      nak_allowed_reg <= episode_start || (!raw_active && nak_pending) ||
          (nak_allowed_reg && nak_pending && !nak_unit);
    end
  end

  a_one_nak_per_episode :
  assert property (nak_unit |-> nak_allowed_reg);

  // Count episodes that end while their NAK is still pending
  logic episode_prev_reg;
  logic [31:0] episode_end_nak_hits;

  always_ff @(posedge clk) begin
    episode_prev_reg <= episode;
    if (rst) begin
      episode_end_nak_hits <= '0;
    end else if (episode_prev_reg && !episode && nak_pending && !raw_reset_seen) begin
      episode_end_nak_hits <= episode_end_nak_hits + 32'd1;
    end
  end

  c_episode_end_nak_pending :
  cover property (episode_prev_reg && !episode && nak_pending);

  // Replay start while credit holds a repeated trailing NOP group
  // The hold counts from the first cycle without credit in the repeat until the repeat ends.
  logic credit_held;
  logic repeat_held_reg;
  logic repeat_held_start;
  logic [31:0] repeat_held_start_hits;

  assign credit_held = cfg_valid && cfg_retimer && tx_may_send && !credit_ok;
  assign repeat_held_start = (cfg_fmt == `LK_FMT_68B) && trail_repeating && trail_replay_start &&
      (repeat_held_reg || credit_held);

  always_ff @(posedge clk) begin
    if (rst || !trail_repeating) begin
      repeat_held_reg <= 1'b0;
    end else if (credit_held) begin
      repeat_held_reg <= 1'b1;
    end
  end

  c_trail_repeat_credit_replay_start :
  cover property (repeat_held_start);

  always_ff @(posedge clk) begin
    if (rst) begin
      repeat_held_start_hits <= '0;
    end else if (repeat_held_start) begin
      repeat_held_start_hits <= repeat_held_start_hits + 32'd1;
    end
  end

  // Received parity blocks per N
  c_rx_block_n1 :
  cover property (par_rx_en && rx_par_block && (par_rx_n == `LK_PAR_N1));
  c_rx_block_n2 :
  cover property (par_rx_en && rx_par_block && (par_rx_n == `LK_PAR_N2));
  c_rx_block_n4 :
  cover property (par_rx_en && rx_par_block && (par_rx_n == `LK_PAR_N4));

  // One stack wakes from L1 after the other streamed at the full rate
  c_l1_other_streams_wake :
  cover property ((streamed_reg[0] && (state_prev[0] == `LK_ST_L1) && (state[0] == `LK_ST_ACTIVE)) ||
      (streamed_reg[1] && (state_prev[1] == `LK_ST_L1) && (state[1] == `LK_ST_ACTIVE)));

  // Two-module units, replays and credit returns
  if (MODULES > 1) begin : g_modules_cover
    logic t1_taken;
    logic [MODULES-1:0] t1_slot_payload;
    logic [MODULES-1:0] t2_slot_payload;
    logic [MODULES-1:0][1:0] t1_slot_stack;
    logic [1:0] restricted;
    logic [1:0] last_slot_reg;
    logic crossing;
    logic seq_word_reg;

    assign t1_taken = t1_valid && !hold && (t1_unit_stack != 2'b00);
    assign restricted[0] = (cfg_mux == `LK_MUX_STATIC) || ((cfg_mux == `LK_MUX_DYNAMIC) && cfg_partner_limit[0]);
    assign restricted[1] = (cfg_mux == `LK_MUX_STATIC) || ((cfg_mux == `LK_MUX_DYNAMIC) && cfg_partner_limit[1]);

    // Find the payload slots of each module and the stacks that fill them
    always_comb begin
      for (int m = 0; m < MODULES; m++) begin
        t1_slot_payload[m] = 1'b0;
        t2_slot_payload[m] = 1'b0;
        t1_slot_stack[m]   = 2'b00;
        for (int lane = m * `LK_LANES; lane < (m + 1) * `LK_LANES; lane++) begin
          if (t1_kind[lane*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_PAYLOAD) begin
            t1_slot_payload[m] = 1'b1;
            t1_slot_stack[m][t1_stack[lane]] = 1'b1;
          end
          if (t2_kind[lane*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_PAYLOAD) t2_slot_payload[m] = 1'b1;
        end
      end
    end

    // Remember the stacks of the last module slot of the last unit taken
    always_ff @(posedge clk) begin
      if (rst || !cfg_valid) begin
        last_slot_reg <= 2'b00;
      end else if (t1_taken) begin
        last_slot_reg <= t1_slot_stack[MODULES-1];
      end
    end

    assign crossing = t1_taken && cfg_fmt != `LK_FMT_RAW &&
        ((last_slot_reg & t1_slot_stack[0] & restricted) != 2'b00);

    // Mark a T2 word that the replay sequencer loaded
    // A word from T1 always goes first, so a word loaded without one came from the sequencer.
    always_ff @(posedge clk) begin
      if (rst) begin
        seq_word_reg <= 1'b0;
      end else if (!hold) begin
        seq_word_reg <= !t1_valid;
      end
    end

    c_m2_slot_crossing :
    cover property (crossing);
    c_m2_payload_nop_unit :
    cover property (t1_taken && cfg_fmt != `LK_FMT_RAW && $onehot(t1_slot_payload));
    c_m2_replay_nop_unit :
    cover property (t2_valid && t2_unit && seq_word_reg && cfg_fmt != `LK_FMT_RAW &&
        (t2_slot_payload != '1));

    c_m2_credit_module0 :
    cover property (cfg_valid && cfg_retimer && rx_credit_valid[0]);
    c_m2_credit_module1 :
    cover property (cfg_valid && cfg_retimer && rx_credit_valid[MODULES-1]);
  end

endmodule

bind lk_adapter lk_adapter_chk #(
    .MODULES(MODULES)
) u_lk_adapter_chk (
    .clk(clk),
    .rst(rst),
    .cfg_valid(cfg_valid),
    .cfg_fmt(cfg_fmt),
    .cfg_mux(cfg_mux),
    .cfg_retimer(cfg_retimer),
    .raw_state_req(raw_state_req),
    .raw_linkerror_req(raw_linkerror_req),
    .flit0_state_sts(flit0_state_sts),
    .flit1_state_sts(flit1_state_sts),
    .s_flit0_valid(s_flit0_valid),
    .s_flit0_ready(s_flit0_ready),
    .s_flit1_valid(s_flit1_valid),
    .s_flit1_ready(s_flit1_ready),
    .m_raw_valid(m_raw_valid),
    .m_raw_ready(m_raw_ready),
    .tx_may_send(tx_may_send),
    .credit_ok(credit_ok),
    .replay_busy(replay_busy),
    .rx_ack_valid(rx_ack_valid),
    .rx_ack_nak(rx_ack_nak),
    .par_rx_en(par_rx_en),
    .par_rx_n(par_rx_n),
    .rx_par_block(rx_par_block),
    .r3_valid(r3_valid),
    .r3_lane_deliver(r3_lane_deliver),
    .m_flit0_lane_valid(m_flit0_lane_valid),
    .m_flit1_lane_valid(m_flit1_lane_valid),
    .trail_repeating(u_txretry.u_lk_txretry_chk.repeating_reg),
    .trail_replay_start(u_txretry.u_lk_txretry_chk.replay_start),
    .cfg_partner_limit(cfg_partner_limit),
    .hold(hold),
    .t1_valid(t1_valid),
    .t1_kind(t1_kind),
    .t1_stack(t1_stack),
    .t1_unit_stack(t1_unit_stack),
    .t2_valid(t2_valid),
    .t2_kind(t2_kind),
    .t2_unit(t2_unit),
    .rx_credit_valid(rx_credit_valid),
    .raw_active(raw_active),
    .raw_reset_seen(raw_reset_seen),
    .episode_start(u_rxretry.episode_start),
    .episode(u_rxretry.episode_reg),
    .nak_pending(u_rxretry.nak_pending_reg),
    .consume(u_txfmt.u_gearbox.consume),
    .unit_carries_ack(u_txfmt.u_gearbox.unit_carries_ack),
    .unit_nak(u_txfmt.u_gearbox.ack_nak)
);
