// Transmit retry proof

module lk_txretry_prop #(
    parameter int MODULES = 1
) (
    input logic clk,
    input logic rst,
    input logic t1_valid,
    input logic [2048*MODULES-1:0] t1_data,
    input logic [8*MODULES-1:0] t1_kind,
    input logic [4*MODULES-1:0] t1_stack,
    input logic hold,
    input logic [2:0] cfg_fmt,
    input logic cfg_retry,
    input logic raw_active,
    input logic tx_may_send,
    input logic raw_reset_seen,
    input logic credit_ok,
    input logic fill_ok,
    input logic trail_near,
    input logic rx_ack_valid,
    input logic [7:0] rx_ack_num,
    input logic rx_ack_nak,
    input logic [8:0] replay_threshold
);

  localparam int LANES = 4 * MODULES;
  localparam int CHARGE_W = (MODULES > 1) ? 6 : 5;
  localparam [2:0] FMT_RAW = 3'd0;
  localparam [1:0] KIND_PAYLOAD = 2'd2;
  localparam [7:0] WIN_UNITS = 8'd64;
  localparam [1:0] PH_UNIT = 2'd3;

  logic t2_valid;
  logic [2048*MODULES-1:0] t2_data;
  logic [2*LANES-1:0] t2_kind;
  logic [LANES-1:0] t2_stack;
  logic t2_unit;
  logic [7:0] t2_seq;
  logic t2_explicit;
  logic [512*MODULES-1:0] t2_crc_part;
  logic [6:0] win_used;
  logic replay_busy;
  logic [1:0] t1_unit_stack;
  logic replay_tail;
  logic charge_valid;
  logic [CHARGE_W-1:0] charge_chunks;
  logic [1:0] stack_unacked;
  logic retrain_req;
  logic ev_replay;
  logic ce_replay_timeout;
  logic ce_replay_roll;
  logic ue_ack_window;

  lk_txretry #(
      .MODULES(MODULES)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .t1_valid         (t1_valid),
      .t1_data          (t1_data),
      .t1_kind          (t1_kind),
      .t1_stack         (t1_stack),
      .t1_unit_stack    (t1_unit_stack),
      .hold             (hold),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .raw_active       (raw_active),
      .tx_may_send      (tx_may_send),
      .raw_reset_seen   (raw_reset_seen),
      .credit_ok        (credit_ok),
      .fill_ok          (fill_ok),
      .trail_near       (trail_near),
      .rx_ack_valid     (rx_ack_valid),
      .rx_ack_num       (rx_ack_num),
      .rx_ack_nak       (rx_ack_nak),
      .replay_threshold (replay_threshold),
      .t2_valid         (t2_valid),
      .t2_data          (t2_data),
      .t2_kind          (t2_kind),
      .t2_stack         (t2_stack),
      .t2_unit          (t2_unit),
      .t2_seq           (t2_seq),
      .t2_explicit      (t2_explicit),
      .t2_crc_part      (t2_crc_part),
      .win_used         (win_used),
      .replay_busy      (replay_busy),
      .replay_tail      (replay_tail),
      .charge_valid     (charge_valid),
      .charge_chunks    (charge_chunks),
      .stack_unacked    (stack_unacked),
      .retrain_req      (retrain_req),
      .ev_replay        (ev_replay),
      .ce_replay_timeout(ce_replay_timeout),
      .ce_replay_roll   (ce_replay_roll),
      .ue_ack_window    (ue_ack_window)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Fix the negotiated configuration for the run
  logic [2:0] fmt_q;
  logic retry_q;

  always_ff @(posedge clk) begin
    fmt_q   <= cfg_fmt;
    retry_q <= cfg_retry;
  end

  always_comb begin
    assume (cfg_fmt <= 3'd4);
    if (started) assume ((cfg_fmt == fmt_q) && (cfg_retry == retry_q));
  end

  // Keep to the arbiter's side of T1
  // T1 holds under hold, a new word comes only when the arbiter may issue, and a new unit only
  // while the window has room for it behind the word it replaces.
  logic hold_q;
  logic rst_q;
  logic t1_valid_q;
  logic [2*LANES-1:0] t1_kind_q;
  logic [LANES-1:0] t1_stack_q;
  logic may_issue_q;
  logic [6:0] win_used_q;
  logic t1_unit_q;
  logic [LANES-1:0] lane_payload;
  logic t1_unit;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_payload[lane] = (t1_kind[2*lane+:2] == KIND_PAYLOAD);
    end
  endgenerate

  assign t1_unit = t1_valid && (|lane_payload);

  // Stacks of the payload lanes, which the arbiter registers beside the kinds
  assign t1_unit_stack = {
    t1_valid && (|(lane_payload & t1_stack)), t1_valid && (|(lane_payload & ~t1_stack))
  };

  always_ff @(posedge clk) begin
    hold_q      <= hold;
    rst_q       <= rst;
    t1_valid_q  <= t1_valid;
    t1_kind_q   <= t1_kind;
    t1_stack_q  <= t1_stack;
    may_issue_q <= !hold && tx_may_send && !replay_busy;
    win_used_q  <= win_used;
    t1_unit_q   <= t1_unit;
  end

  always_comb begin
    if (tx_may_send) assume (raw_active);
    if (raw_reset_seen) assume (!raw_active);
    if (rst || rst_q) assume (!t1_valid);
    if (started && !rst_q) begin
      if (hold_q) begin
        assume ((t1_valid == t1_valid_q) && (t1_kind == t1_kind_q) && (t1_stack == t1_stack_q));
      end else if (t1_valid) begin
        assume (may_issue_q);
        if (t1_unit) assume (({1'b0, win_used_q} + {7'd0, t1_unit_q}) < WIN_UNITS);
      end
    end
  end

  // Follow the window by the specification's ack rule
  logic retry_on;
  logic take_unit;
  logic [7:0] next_q;
  logic [7:0] una_q;
  logic [7:0] window;
  logic [7:0] ack_off;
  logic ack_moves;
  logic [7:0] una_next;
  logic clear;

  assign retry_on = cfg_retry && (cfg_fmt != FMT_RAW);
  assign take_unit = t1_unit && !hold && retry_on;
  assign window = next_q - una_q;
  assign ack_off = rx_ack_num - (una_q - 8'd1);
  assign ack_moves = rx_ack_valid && retry_on && (ack_off <= window) && (ack_off != 8'd0);
  assign una_next = ack_moves ? (rx_ack_num + 8'd1) : una_q;
  assign clear = rst || raw_reset_seen || !retry_on;

  always_ff @(posedge clk) begin
    if (clear) begin
      next_q <= 8'd0;
      una_q  <= 8'd0;
    end else begin
      next_q <= next_q + {7'd0, take_unit};
      una_q  <= una_next;
    end
  end

  // Follow the replay
  // A replay starts at the oldest unit, and every later unit follows the one before. The
  // sequencer may jump ahead to the oldest unit only past units the partner acknowledged
  // meanwhile.
  logic run_start;
  logic [7:0] replay_next_q;
  logic [7:0] emit_seq;
  logic [7:0] replay_want;
  logic want_acked;

  assign run_start = u_dut.u_ctl.replay_start || u_dut.u_ctl.resume;
  assign emit_seq = u_dut.u_ctl.rp_ptr_reg;
  assign want_acked = (replay_next_q - una_q) > window;
  assign replay_want = want_acked ? una_q : replay_next_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      replay_next_q <= 8'd0;
    end else if (run_start) begin
      replay_next_q <= una_next;
    end else if (u_dut.u_ctl.emit_unit) begin
      replay_next_q <= emit_seq + 8'd1;
    end else if (u_dut.u_ctl.do_skip) begin
      replay_next_q <= una_q;
    end
  end

  // Check the window, the RAM and the numbers
  logic fresh_q;
  logic [7:0] fresh_seq_q;

  always_ff @(posedge clk) begin
    fresh_q     <= !clear && take_unit && raw_active;
    fresh_seq_q <= next_q;
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (window <= WIN_UNITS);
      assert ({1'b0, win_used} == window);
      assert (u_dut.g_module[0].u_slice.g_port[0].ram_we == take_unit);
      if (!clear && u_dut.g_module[0].u_slice.g_port[0].ram_we) begin
        assert (u_dut.g_module[0].u_slice.g_port[0].ram_addr == next_q[5:0]);
        assert (window < WIN_UNITS);
      end
      if (fresh_q && !rst_q) assert (t2_valid && t2_unit && (t2_seq == fresh_seq_q));
      if (!clear && u_dut.u_ctl.emit_unit) begin
        assert ((emit_seq - una_q) < window);
        assert (emit_seq == replay_want);
        assert (u_dut.g_module[0].u_slice.g_port[0].ram_addr == emit_seq[5:0] + 6'd1);
      end
      if (!clear && u_dut.u_ctl.emit_trail) assert (replay_next_q == next_q);
      if (!clear && u_dut.u_ctl.do_skip) assert (want_acked);
      if (t1_valid) assert (u_dut.u_ctl.phase_reg != PH_UNIT);

      // Number every unit of two modules explicitly
      if ((MODULES > 1) && t2_valid && t2_unit && retry_on) assert (t2_explicit);
    end
  end

  // Keep every RAM port of every slice on the first port's address and enables
  for (genvar copy_module = 0; copy_module < MODULES; copy_module++) begin : g_copy_module
    for (genvar copy_port = 0; copy_port < 4; copy_port++) begin : g_copy_port
      always_ff @(posedge clk) begin
        if (started && !rst) begin
          assert (u_dut.g_module[copy_module].u_slice.g_port[copy_port].ram_addr ==
                  u_dut.g_module[0].u_slice.g_port[0].ram_addr);
          assert (u_dut.g_module[copy_module].u_slice.g_port[copy_port].ram_ce ==
                  u_dut.g_module[0].u_slice.g_port[0].ram_ce);
          assert (u_dut.g_module[copy_module].u_slice.g_port[copy_port].ram_we ==
                  u_dut.g_module[0].u_slice.g_port[0].ram_we);
        end
      end
    end
  end

`ifdef QUIET_DATA
  // Hold the data at zero in the cover search
  // No cover looks at data, and this keeps the 2048-bit CRC stage and the replayed data out of
  // the search.
  always_comb begin
    assume (t1_data == '0);
  end

  for (genvar quiet_module = 0; quiet_module < MODULES; quiet_module++) begin : g_quiet_module
    for (genvar quiet_port = 0; quiet_port < 4; quiet_port++) begin : g_quiet_port
      always_comb begin
        assume (u_dut.g_module[quiet_module].u_slice.g_port[quiet_port].u_ram.rdata == '0);
      end
    end
  end
`endif

  // Reach the interesting cases
  // The two-module search stops at a shallower window, because its steps cost twice as much.
  localparam [7:0] DEEP = (MODULES > 1) ? 8'd4 : 8'd12;

  always_ff @(posedge clk) begin
    if (started && !rst && !clear) begin
      cover (window == DEEP);
      cover (u_dut.u_ctl.emit_unit && (emit_seq != una_q));
      cover (u_dut.u_ctl.do_skip);
      cover (u_dut.u_ctl.emit_trail && (window == 8'd2));
      cover (u_dut.g_module[0].u_slice.g_port[0].ram_we && (window == DEEP - 8'd1) && u_dut.u_ctl.replay_busy);
      cover (u_dut.u_ctl.replay_start && rx_ack_valid && rx_ack_nak && (window == 8'd3));
    end
  end

  // Reach a unit whose only payload slot is module 1's
  generate
    if (MODULES > 1) begin : g_cover_modules
      always_ff @(posedge clk) begin
        if (started && !rst && !clear) begin
          cover (u_dut.g_module[0].u_slice.g_port[0].ram_we && !lane_payload[0] && lane_payload[4] && (window == 8'd2));
        end
      end
    end
  endgenerate

  // Strengthen the induction
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_WAIT = 2'd1;

  logic replaying;

  assign replaying = (u_dut.u_ctl.phase_reg != PH_IDLE) && (u_dut.u_ctl.phase_reg != PH_WAIT);

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (u_dut.u_ctl.next_seq_reg == next_q);
      assert (u_dut.u_ctl.una_reg == una_q);
      assert (u_dut.u_ctl.acked_reg == (una_q - 8'd1));
      assert ((u_dut.u_ctl.retry_on == retry_on) && (u_dut.u_ctl.fmt_reg == cfg_fmt));
      assert (replay_busy == (u_dut.u_ctl.phase_reg != PH_IDLE));
      if (!retry_on) assert (u_dut.u_ctl.phase_reg == PH_IDLE);
      if (replaying) assert (u_dut.u_ctl.rp_ptr_reg == replay_next_q);
      if (t1_unit && !rst_q) assert (window < WIN_UNITS);
    end
  end

endmodule
