// Transmit arbiter proof

module lk_txarb_prop #(
    parameter int MODULES = 1
) (
    input logic clk,
    input logic rst,
    input logic s_flit0_valid,
    input logic [2048*MODULES-1:0] s_flit0_data,
    input logic [4*MODULES-1:0] s_flit0_lane_valid,
    input logic s_flit1_valid,
    input logic [2048*MODULES-1:0] s_flit1_data,
    input logic [4*MODULES-1:0] s_flit1_lane_valid,
    input logic [2:0] cfg_fmt,
    input logic [1:0] cfg_mux,
    input logic [1:0] cfg_stack_en,
    input logic [1:0] cfg_partner_limit,
    input logic cfg_retimer,
    input logic [8:0] cfg_credits,
    input logic cfg_valid,
    input logic par_tx_en,
    input logic [1:0] par_tx_n,
    input logic tx_may_send,
    input logic [1:0] stack_tx_open,
    input logic [1:0] stack_tx_drain,
    input logic [1:0] stack_flush,
    input logic raw_active,
    input logic hold,
    input logic [6:0] win_used,
    input logic replay_busy,
    input logic replay_tail,
    input logic ack_req,
    input logic tx_ack_done,
    input logic gb_need_fill,
    input logic t2_valid,
    input logic t3_valid,
    input logic charge_valid,
    input logic [4+MODULES-1:0] charge_chunks,
    input logic [MODULES-1:0] rx_credit_valid,
    input logic [3*MODULES-1:0] rx_credit_low,
    input logic [MODULES-1:0] rx_credit_full_valid,
    input logic [16*MODULES-1:0] rx_credit_full
);

  localparam int FLIT_LANES = 4;
  localparam int LANES = FLIT_LANES * MODULES;
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam [2:0] FMT_RAW = 3'd0;
  localparam [2:0] FMT_68B = 3'd4;
  localparam [1:0] MUX_SINGLE = 2'd0;
  localparam [1:0] MUX_STATIC = 2'd1;
  localparam [1:0] MUX_DYNAMIC = 2'd2;
  localparam [1:0] KIND_FILL = 2'd0;
  localparam [1:0] KIND_ACKNOP = 2'd1;
  localparam [1:0] KIND_PAYLOAD = 2'd2;
  localparam [7:0] WIN_UNITS = 8'd64;

  logic s_flit0_ready;
  logic s_flit1_ready;
  logic t1_valid;
  logic [2048*MODULES-1:0] t1_data;
  logic [2*LANES-1:0] t1_kind;
  logic [LANES-1:0] t1_stack;
  logic credit_ok;
  logic fill_ok;
  logic [1:0] t1_unit_stack;
  logic [1:0] stack_queue_empty;

  lk_txarb #(
      .MODULES(MODULES)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_flit0_valid       (s_flit0_valid),
      .s_flit0_ready       (s_flit0_ready),
      .s_flit0_data        (s_flit0_data),
      .s_flit0_lane_valid  (s_flit0_lane_valid),
      .s_flit1_valid       (s_flit1_valid),
      .s_flit1_ready       (s_flit1_ready),
      .s_flit1_data        (s_flit1_data),
      .s_flit1_lane_valid  (s_flit1_lane_valid),
      .cfg_fmt             (cfg_fmt),
      .cfg_mux             (cfg_mux),
      .cfg_stack_en        (cfg_stack_en),
      .cfg_partner_limit   (cfg_partner_limit),
      .cfg_retimer         (cfg_retimer),
      .cfg_credits         (cfg_credits),
      .cfg_valid           (cfg_valid),
      .par_tx_en           (par_tx_en),
      .par_tx_n            (par_tx_n),
      .tx_may_send         (tx_may_send),
      .stack_tx_open       (stack_tx_open),
      .stack_tx_drain      (stack_tx_drain),
      .stack_flush         (stack_flush),
      .raw_active          (raw_active),
      .hold                (hold),
      .win_used            (win_used),
      .replay_busy         (replay_busy),
      .replay_tail         (replay_tail),
      .ack_req             (ack_req),
      .tx_ack_done         (tx_ack_done),
      .gb_need_fill        (gb_need_fill),
      .t2_valid            (t2_valid),
      .t3_valid            (t3_valid),
      .charge_valid        (charge_valid),
      .charge_chunks       (charge_chunks),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .t1_valid            (t1_valid),
      .t1_data             (t1_data),
      .t1_kind             (t1_kind),
      .t1_stack            (t1_stack),
      .t1_unit_stack       (t1_unit_stack),
      .credit_ok           (credit_ok),
      .fill_ok             (fill_ok),
      .stack_queue_empty   (stack_queue_empty)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Fix the negotiated configuration for the run
  logic [2:0] fmt_q;
  logic [1:0] mux_q;
  logic [1:0] stack_en_q;
  logic [1:0] limit_q;
  logic par_en_q;
  logic [1:0] par_n_q;

  always_ff @(posedge clk) begin
    fmt_q      <= cfg_fmt;
    mux_q      <= cfg_mux;
    stack_en_q <= cfg_stack_en;
    limit_q    <= cfg_partner_limit;
    par_en_q   <= par_tx_en;
    par_n_q    <= par_tx_n;
  end

  always_comb begin
    assume (cfg_fmt <= FMT_68B);
    assume (cfg_mux <= MUX_DYNAMIC);
    assume (cfg_stack_en != 2'b00);
    if ((cfg_mux != MUX_SINGLE) && (cfg_fmt != FMT_RAW)) assume (cfg_stack_en == 2'b11);
    if (started) begin
      assume (cfg_fmt == fmt_q);
      assume (cfg_mux == mux_q);
      assume (cfg_stack_en == stack_en_q);
      assume (cfg_partner_limit == limit_q);
      assume (par_tx_en == par_en_q);
      assume (par_tx_n == par_n_q);
    end
  end

  // Constrain the ports and the link
  logic fmt_68b;
  logic fmt_raw;

  assign fmt_68b = (cfg_fmt == FMT_68B);
  assign fmt_raw = (cfg_fmt == FMT_RAW);

  function automatic logic packed_lanes(input logic [LANES-1:0] lane_valid);
    return (lane_valid != '0) && ((lane_valid & (lane_valid + LANES'(1))) == '0);
  endfunction

  // Offer one or two whole flits per beat at two modules, and whole beats in raw format
  function automatic logic whole_lanes(input logic [LANES-1:0] lane_valid);
    return fmt_raw ? (lane_valid == '1) :
        ((lane_valid == '1) || (lane_valid == {{(LANES - FLIT_LANES) {1'b0}}, {FLIT_LANES{1'b1}}}));
  endfunction

  always_comb begin
    if (s_flit0_valid && fmt_68b) assume (packed_lanes(s_flit0_lane_valid));
    if (s_flit1_valid && fmt_68b) assume (packed_lanes(s_flit1_lane_valid));
    if ((MODULES > 1) && s_flit0_valid && !fmt_68b) assume (whole_lanes(s_flit0_lane_valid));
    if ((MODULES > 1) && s_flit1_valid && !fmt_68b) assume (whole_lanes(s_flit1_lane_valid));
    if (tx_may_send) assume (raw_active);
    assume ((stack_tx_drain & stack_tx_open) == 2'b00);
  end

  // Name the modes as the specification does
  logic mode_static;
  logic mode_dynamic;
  logic mode_single;
  logic [1:0] restricted;
  logic [1:0] allowed;

  assign mode_static = (cfg_mux == MUX_STATIC) && !fmt_raw;
  assign mode_dynamic = (cfg_mux == MUX_DYNAMIC) && !fmt_raw;
  assign mode_single = !mode_static && !mode_dynamic;
  assign restricted[0] = mode_static || (mode_dynamic && cfg_partner_limit[0]);
  assign restricted[1] = mode_static || (mode_dynamic && cfg_partner_limit[1]);
  assign allowed[0] = mode_single ? cfg_stack_en[0] : 1'b1;
  assign allowed[1] = mode_single ? !cfg_stack_en[0] : 1'b1;

  // Follow the slot stream as words enter T1
  // When the raw interface is down, words after the last unit may be lost, so the slot that
  // the next word follows is the last unit's final slot. A word's slots are its module slots in
  // module order, or its 68B flits in lane order, so the chain runs across the module boundary.
  logic hold_q;
  logic rst_q;
  logic new_word;
  logic [LANES-1:0] lane_payload;
  logic word_payload;
  logic word_acknop;
  logic word_fill;
  logic last_payload_q;
  logic last_stack_q;
  logic unit_payload_q;
  logic unit_stack_q;
  logic grant_seen_q;
  logic grant_stack_q;
  logic chain_payload;
  logic chain_stack;
  logic chain_grant_seen;
  logic chain_grant;
  logic rule_break;
  logic mode_break;
  logic alternation_break;
  logic both_ready_q;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_payload[lane] = (t1_kind[2*lane+:2] == KIND_PAYLOAD);
    end
  endgenerate

  assign new_word = started && t1_valid && !hold_q && !rst_q;
  assign word_payload = |lane_payload;
  assign word_acknop = (t1_kind == {LANES{KIND_ACKNOP}});
  assign word_fill = (t1_kind == {LANES{KIND_FILL}});

  // Note a module slot whose lanes differ in kind or stack
  logic slot_mixed;

  always_comb begin
    slot_mixed = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if ((t1_kind[2*i+:2] != t1_kind[2*(i-i%FLIT_LANES)+:2]) ||
          (t1_stack[i] != t1_stack[i-i%FLIT_LANES])) begin
        slot_mixed = 1'b1;
      end
    end
  end

  always_comb begin
    chain_payload = last_payload_q;
    chain_stack = last_stack_q;
    chain_grant_seen = grant_seen_q;
    chain_grant = grant_stack_q;
    rule_break = 1'b0;
    mode_break = 1'b0;
    alternation_break = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if ((i % FLIT_LANES == 0) || fmt_68b) begin
        if (lane_payload[i]) begin
          if (chain_payload && (chain_stack == t1_stack[i]) && restricted[t1_stack[i]]) begin
            rule_break = 1'b1;
          end
          if (!allowed[t1_stack[i]]) mode_break = 1'b1;
          if ((i == 0) && mode_dynamic && (cfg_partner_limit == 2'b00) && both_ready_q &&
              chain_grant_seen && (chain_grant == t1_stack[i])) begin
            alternation_break = 1'b1;
          end
          chain_payload = 1'b1;
          chain_stack = t1_stack[i];
          chain_grant_seen = 1'b1;
          chain_grant = t1_stack[i];
        end else begin
          chain_payload = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hold_q <= hold;
    rst_q  <= rst;
    if (rst) begin
      last_payload_q <= 1'b0;
      last_stack_q   <= 1'b0;
      unit_payload_q <= 1'b0;
      unit_stack_q   <= 1'b0;
      grant_seen_q   <= 1'b0;
      grant_stack_q  <= 1'b0;
    end else begin
      if (new_word) begin
        last_payload_q <= chain_payload;
        last_stack_q   <= chain_stack;
        grant_seen_q   <= chain_grant_seen;
        grant_stack_q  <= chain_grant;
        if (word_payload) begin
          unit_payload_q <= chain_payload;
          unit_stack_q   <= chain_stack;
        end
      end
      if (!raw_active && !(tx_may_send && !hold && !replay_busy)) begin
        last_payload_q <= (new_word && word_payload) ? chain_payload : unit_payload_q;
        last_stack_q   <= (new_word && word_payload) ? chain_stack : unit_stack_q;
      end
    end
  end

  // Note when both stacks had a flit to offer for the first slot of the word
  // The placement sees a stack that opens one cycle late and places nothing in a cycle that
  // closes a stack or flushes a queue, so the offer is taken from what the placement sees.
  always_ff @(posedge clk) begin
    both_ready_q <= (u_dut.head_onehot0 != (LANES + 1)'(1)) &&
        (u_dut.head_onehot1 != (LANES + 1)'(1)) &&
        !u_dut.u_ctl.port_change;
  end

  // Note the window and T1 in the cycle before a word enters T1
  logic [6:0] win_used_q;
  logic t1_unit_q;
  logic may_issue_q;
  logic [2*LANES-1:0] t1_kind_q;
  logic [LANES-1:0] t1_stack_q;
  logic t1_valid_q;
  logic [1:0] drain_q;

  always_ff @(posedge clk) begin
    win_used_q  <= win_used;
    t1_unit_q   <= t1_valid && word_payload;
    may_issue_q <= tx_may_send && !replay_busy && !hold;
    t1_valid_q  <= t1_valid;
    t1_kind_q   <= t1_kind;
    t1_stack_q  <= t1_stack;
    drain_q     <= stack_tx_drain;
  end

  // Check the slot rules and the window
  always_ff @(posedge clk) begin
    if (started && !rst && new_word) begin
      assert (!rule_break);
      assert (!mode_break);
      assert (!alternation_break);
      assert (may_issue_q);
      if (word_payload && !fmt_raw) begin
        assert (({1'b0, win_used_q} + {7'd0, t1_unit_q}) < WIN_UNITS);
      end
      if (!word_payload) begin
        assert (word_acknop || word_fill);
        assert ((t1_stack == '0) && !fmt_raw);
      end
      if (word_payload && !fmt_68b) begin
        assert (!slot_mixed);
        if (fmt_raw || (MODULES == 1)) assert (t1_kind == {LANES{KIND_PAYLOAD}});
      end
    end
  end

  // Read the pop counts from their one-hot form
  logic [COUNT_W-1:0] pop_count0;
  logic [COUNT_W-1:0] pop_count1;

  always_comb begin
    pop_count0 = '0;
    pop_count1 = '0;
    for (int i = 1; i <= LANES; i++) begin
      if (u_dut.pop_onehot0[i]) pop_count0 = COUNT_W'(i);
      if (u_dut.pop_onehot1[i]) pop_count1 = COUNT_W'(i);
    end
  end

  // Check that T1 holds under hold, and the queue interface
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (hold_q && !rst_q) begin
        assert ((t1_valid == t1_valid_q) && (t1_kind == t1_kind_q) && (t1_stack == t1_stack_q));
      end
      assert ((u_dut.pop_onehot0 != '0) && ((u_dut.pop_onehot0 & (u_dut.pop_onehot0 - 1'b1)) == '0));
      assert ((u_dut.pop_onehot1 != '0) && ((u_dut.pop_onehot1 & (u_dut.pop_onehot1 - 1'b1)) == '0));
      assert (pop_count0 <= u_dut.head_count0);
      assert (pop_count1 <= u_dut.head_count1);
      if (stack_flush[0]) assert (pop_count0 == '0);
      if (stack_flush[1]) assert (pop_count1 == '0);
      if (!fmt_68b) begin
        assert (pop_count0 % FLIT_LANES == 0);
        assert (pop_count1 % FLIT_LANES == 0);
      end
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && new_word) begin
      cover (mode_dynamic && (cfg_partner_limit == 2'b01) && word_payload && !last_payload_q &&
             !t1_stack[0] && fmt_68b && (t1_kind == {LANES{KIND_PAYLOAD}}));
      cover (mode_static && fmt_68b && (t1_stack == {(LANES / 2) {2'b01}}) &&
             (t1_kind == {LANES{KIND_PAYLOAD}}));
      cover (mode_dynamic && !fmt_68b && word_fill && last_payload_q);
      cover (mode_dynamic && (cfg_partner_limit == 2'b00) && both_ready_q && word_payload &&
             grant_seen_q && (t1_stack[0] != grant_stack_q));
      cover (word_payload && !fmt_raw && (win_used_q == 7'd62) && t1_unit_q);
      cover (word_acknop);
      cover (word_payload && drain_q[0] && !t1_stack[0] && (t1_kind[1:0] == KIND_PAYLOAD));
    end
  end

  // Reach a unit of two modules that crosses the module boundary and one that starts on module 1
  localparam int MODULE1 = (MODULES > 1) ? FLIT_LANES : 0;

  generate
    if (MODULES > 1) begin : g_cover_modules
      always_ff @(posedge clk) begin
        if (started && !rst && new_word) begin
          cover (mode_static && !fmt_68b && (t1_kind == {LANES{KIND_PAYLOAD}}) && last_payload_q &&
                 (t1_stack[0] != last_stack_q));
          cover (mode_dynamic && (cfg_partner_limit == 2'b01) && !fmt_68b &&
                 (t1_kind[1:0] != KIND_PAYLOAD) && (t1_kind[2*MODULE1+:2] == KIND_PAYLOAD) &&
                 !t1_stack[MODULE1]);
        end
      end
    end
  endgenerate

endmodule
