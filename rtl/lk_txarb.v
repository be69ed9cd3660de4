// Transmit arbiter

module lk_txarb (
    clk,
    rst,
    s_flit0_valid,
    s_flit0_ready,
    s_flit0_data,
    s_flit0_lane_valid,
    s_flit1_valid,
    s_flit1_ready,
    s_flit1_data,
    s_flit1_lane_valid,
    cfg_fmt,
    cfg_mux,
    cfg_stack_en,
    cfg_partner_limit,
    cfg_retimer,
    cfg_credits,
    cfg_valid,
    tx_may_send,
    stack_tx_open,
    stack_flush,
    raw_active,
    hold,
    win_used,
    replay_busy,
    ack_req,
    tx_ack_done,
    gb_need_fill,
    t2_valid,
    t3_valid,
    charge_valid,
    charge_chunks,
    rx_credit_valid,
    rx_credit_low,
    rx_credit_full_valid,
    rx_credit_full,
    refund_valid,
    refund_chunks,
    t1_valid,
    t1_data,
    t1_kind,
    t1_stack,
    t1_sep,
    credit_ok
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES;
  localparam LANE_W = `LK_LANE_W;
  localparam LANE_COUNT_W = 3;
  localparam LANE_SEL_W = 2;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam [`LK_WIN_W-1:0] WIN_FULL = `LK_WIN_UNITS;
  localparam [`LK_WIN_W-1:0] WIN_LAST = `LK_WIN_UNITS - 1;
  localparam [LANE_COUNT_W-1:0] BEAT_LANES = `LK_LANES;
  localparam PHASE_W = `LK_PHASE_W;
  localparam CHARGE_W = 5;
  localparam [CHARGE_W-1:0] FLIT_CHUNKS = `LK_CHUNKS;
  localparam [CHARGE_W-1:0] GROUP_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam [PHASE_W-1:0] FLIT_STEP = FLIT_CHUNKS[PHASE_W-1:0];
  localparam [PHASE_W-1:0] GROUP_STEP = GROUP_CHUNKS[PHASE_W-1:0];

  input wire clk;
  input wire rst;
  input wire s_flit0_valid;
  output wire s_flit0_ready;
  input wire [`LK_DATA_W-1:0] s_flit0_data;
  input wire [`LK_LANES-1:0] s_flit0_lane_valid;
  input wire s_flit1_valid;
  output wire s_flit1_ready;
  input wire [`LK_DATA_W-1:0] s_flit1_data;
  input wire [`LK_LANES-1:0] s_flit1_lane_valid;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire [`LK_MUX_W-1:0] cfg_mux;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_partner_limit;
  input wire cfg_retimer;
  input wire [`LK_CREDIT_W-1:0] cfg_credits;
  input wire cfg_valid;
  input wire tx_may_send;
  input wire [1:0] stack_tx_open;
  input wire [1:0] stack_flush;
  input wire raw_active;
  input wire hold;
  input wire [`LK_WIN_W-1:0] win_used;
  input wire replay_busy;
  input wire ack_req;
  input wire tx_ack_done;
  input wire gb_need_fill;
  input wire t2_valid;
  input wire t3_valid;
  input wire charge_valid;
  input wire [CHARGE_W-1:0] charge_chunks;
  input wire rx_credit_valid;
  input wire [2:0] rx_credit_low;
  input wire rx_credit_full_valid;
  input wire [`LK_NOP_CREDIT_W-1:0] rx_credit_full;
  input wire refund_valid;
  input wire [8:0] refund_chunks;
  output wire t1_valid;
  output wire [`LK_DATA_W-1:0] t1_data;
  output wire [KIND_BITS-1:0] t1_kind;
  output wire [LANES-1:0] t1_stack;
  output wire t1_sep;
  output wire credit_ok;

  reg t1_valid_reg;
  reg t1_payload_reg;
  reg [`LK_DATA_W-1:0] t1_data_reg;
  reg [KIND_BITS-1:0] t1_kind_reg;
  reg [LANES-1:0] t1_stack_reg;
  reg t1_sep_reg;
  reg prev_payload_reg;
  reg prev_stack_reg;
  reg grant_stack_reg;
  reg unit_payload_reg;
  reg unit_stack_reg;
  reg sep_pending_reg;
  reg ack_inflight_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_t1_reg;
  reg t1_moved_reg;
  reg tail_open_reg;

  reg chain_payload;
  reg chain_stack;
  reg chain_grant;
  reg [LANE_COUNT_W-1:0] used0;
  reg [LANE_COUNT_W-1:0] used1;
  reg eligible0;
  reg eligible1;
  reg pick1;
  reg [LANES-1:0] take0;
  reg [LANES-1:0] take1;
  reg [LANES*LANE_SEL_W-1:0] take_index;
  reg [LANE_COUNT_W-1:0] pop_count0;
  reg [LANE_COUNT_W-1:0] pop_count1;
  reg [KIND_BITS-1:0] word_kind;
  reg [LANES-1:0] word_stack;
  integer pos;

  wire fmt_68b;
  wire fmt_raw;
  wire mode_static;
  wire mode_dynamic;
  wire mode_single;
  wire single_stack1;
  wire allow0;
  wire allow1;
  wire restrict0;
  wire restrict1;
  wire [`LK_DATA_W-1:0] head_data0;
  wire [`LK_DATA_W-1:0] head_data1;
  wire [LANE_COUNT_W-1:0] head_count0;
  wire [LANE_COUNT_W-1:0] head_count1;
  wire payload_ready;
  wire window_ok;
  wire may_issue;
  wire credit_ok_int;
  wire issue_payload;
  wire issue_acknop;
  wire issue_fill;
  wire blocked0;
  wire blocked1;
  wire separator_due;
  wire fill_due;
  wire [PHASE_W-1:0] word_step;
  wire [PHASE_W-1:0] phase_step;
  wire [PHASE_W-1:0] end_phase;
  wire foreign_charge;
  wire tail_due;
  wire issue_any;
  wire t1_valid_next;
  wire word_to_t2;
  wire [`LK_DATA_W-1:0] word_data;

  // Decode the negotiated mode
  assign fmt_68b = (cfg_fmt == `LK_FMT_68B);
  assign fmt_raw = (cfg_fmt == `LK_FMT_RAW);
  assign mode_static = (cfg_mux == `LK_MUX_STATIC) && !fmt_raw;
  assign mode_dynamic = (cfg_mux == `LK_MUX_DYNAMIC) && !fmt_raw;
  assign mode_single = !mode_static && !mode_dynamic;
  assign single_stack1 = !cfg_stack_en[0];
  assign allow0 = mode_single ? !single_stack1 : cfg_stack_en[0];
  assign allow1 = mode_single ? single_stack1 : cfg_stack_en[1];
  assign restrict0 = mode_static || (mode_dynamic && cfg_partner_limit[0]);
  assign restrict1 = mode_static || (mode_dynamic && cfg_partner_limit[1]);

  // Queue each stack's lanes
  lk_txqueue u_queue0 (
      .clk         (clk),
      .rst         (rst),
      .fmt_68b     (fmt_68b),
      .stack_open  (stack_tx_open[0]),
      .flush       (stack_flush[0]),
      .s_valid     (s_flit0_valid),
      .s_ready     (s_flit0_ready),
      .s_data      (s_flit0_data),
      .s_lane_valid(s_flit0_lane_valid),
      .pop_count   (pop_count0),
      .head_data   (head_data0),
      .head_count  (head_count0)
  );

  lk_txqueue u_queue1 (
      .clk         (clk),
      .rst         (rst),
      .fmt_68b     (fmt_68b),
      .stack_open  (stack_tx_open[1]),
      .flush       (stack_flush[1]),
      .s_valid     (s_flit1_valid),
      .s_ready     (s_flit1_ready),
      .s_data      (s_flit1_data),
      .s_lane_valid(s_flit1_lane_valid),
      .pop_count   (pop_count1),
      .head_data   (head_data1),
      .head_count  (head_count1)
  );

  // Place lanes slot by slot
  // A 256-byte flit is one slot, so only position 0 is decided and the other lanes follow it.
  always @* begin
    chain_payload = prev_payload_reg;
    chain_stack = prev_stack_reg;
    chain_grant = grant_stack_reg;
    used0 = {LANE_COUNT_W{1'b0}};
    used1 = {LANE_COUNT_W{1'b0}};
    eligible0 = 1'b0;
    eligible1 = 1'b0;
    pick1 = 1'b0;
    take0 = {LANES{1'b0}};
    take1 = {LANES{1'b0}};
    take_index = {(LANES * LANE_SEL_W) {1'b0}};
    for (pos = 0; pos < LANES; pos = pos + 1) begin
      if (pos == 0 || fmt_68b) begin
        eligible0 = allow0 && (head_count0 > used0) &&
            !(restrict0 && chain_payload && !chain_stack);
        eligible1 = allow1 && (head_count1 > used1) && !(restrict1 && chain_payload && chain_stack);
        pick1 = eligible1 && (!eligible0 || !chain_grant);
        if (eligible0 && !pick1) begin
          take0[pos] = 1'b1;
          take_index[pos*LANE_SEL_W+:LANE_SEL_W] = used0[LANE_SEL_W-1:0];
          used0 = used0 + 3'd1;
          chain_payload = 1'b1;
          chain_stack = 1'b0;
          chain_grant = 1'b0;
        end else if (pick1) begin
          take1[pos] = 1'b1;
          take_index[pos*LANE_SEL_W+:LANE_SEL_W] = used1[LANE_SEL_W-1:0];
          used1 = used1 + 3'd1;
          chain_payload = 1'b1;
          chain_stack = 1'b1;
          chain_grant = 1'b1;
        end else begin
          chain_payload = 1'b0;
        end
      end else begin
        take0[pos] = take0[0];
        take1[pos] = take1[0];
        take_index[pos*LANE_SEL_W+:LANE_SEL_W] = pos[LANE_SEL_W-1:0];
      end
    end
  end

  // Pick the word to issue
  assign payload_ready = (|take0) || (|take1);
  assign window_ok = fmt_raw || (t1_payload_reg ? (win_used < WIN_LAST) : (win_used < WIN_FULL));
  assign may_issue = !hold && tx_may_send && !replay_busy;
  assign issue_payload = may_issue && payload_ready && window_ok && credit_ok_int;

  // Separate a flit that only the adjacency rule holds back
  // In 256-byte formats a blocked stack needs one NOP slot before it can go again, so a FILL word
  // is issued for it. A 68B group places its own FILL lanes instead.
  assign blocked0 = allow0 && (head_count0 != {LANE_COUNT_W{1'b0}}) && restrict0 &&
      prev_payload_reg && !prev_stack_reg;
  assign blocked1 = allow1 && (head_count1 != {LANE_COUNT_W{1'b0}}) && restrict1 &&
      prev_payload_reg && prev_stack_reg;
  assign separator_due = !fmt_68b && (blocked0 || blocked1) && credit_ok_int;

  // Complete the last word's tail
  // A payload or ACKNOP word that ends off a beat boundary gets one FILL word straight behind it,
  // which may use the credit reserve. A word that enters T2 from the replay sequencer ends the
  // rule, because the stream then ends with words the arbiter did not issue, and the gearbox
  // request completes any tail they leave.
  assign tail_due = tail_open_reg && !foreign_charge && (end_phase != {PHASE_W{1'b0}});
  assign fill_due = gb_need_fill && !t1_valid_reg && !t2_valid && !t3_valid;

  assign issue_acknop = may_issue && !issue_payload && !fmt_raw && ack_req && !ack_inflight_reg &&
      credit_ok_int;
  assign issue_fill = may_issue && !issue_payload && !issue_acknop && !fmt_raw &&
      (separator_due || tail_due || fill_due);
  assign issue_any = issue_payload || issue_acknop || issue_fill;

  // Pop the lanes that were placed
  always @* begin
    pop_count0 = {LANE_COUNT_W{1'b0}};
    pop_count1 = {LANE_COUNT_W{1'b0}};
    if (issue_payload) begin
      if (fmt_68b) begin
        pop_count0 = used0;
        pop_count1 = used1;
      end else begin
        pop_count0 = take0[0] ? BEAT_LANES : {LANE_COUNT_W{1'b0}};
        pop_count1 = take1[0] ? BEAT_LANES : {LANE_COUNT_W{1'b0}};
      end
    end
  end

  // Steer head lanes into word positions
  genvar word_lane;
  genvar source;
  generate
    for (word_lane = 0; word_lane < LANES; word_lane = word_lane + 1) begin : g_word
      wire [LANE_SEL_W-1:0] lane_index;
      wire [LANE_W-1:0] lane_data;
      wire [LANE_W-1:0] source_data[0:word_lane];

      assign lane_index = take_index[word_lane*LANE_SEL_W+:LANE_SEL_W];

      for (source = 0; source <= word_lane; source = source + 1) begin : g_source
        wire select0;
        wire select1;
        wire [LANE_W-1:0] previous;

        assign select0 = issue_payload && take0[word_lane] && (lane_index == source);
        assign select1 = issue_payload && take1[word_lane] && (lane_index == source);
        if (source == 0) begin : g_first
          assign previous = {LANE_W{1'b0}};
        end else begin : g_next
          assign previous = source_data[source-1];
        end
        assign source_data[source] = previous |
            ({LANE_W{select0}} & head_data0[source*LANE_W+:LANE_W]) |
            ({LANE_W{select1}} & head_data1[source*LANE_W+:LANE_W]);
      end

      assign lane_data = source_data[word_lane];
      assign word_data[word_lane*LANE_W+:LANE_W] = lane_data;
    end
  endgenerate

  // Label each lane of the word
  always @* begin
    word_kind  = {KIND_BITS{1'b0}};
    word_stack = {LANES{1'b0}};
    for (pos = 0; pos < LANES; pos = pos + 1) begin
      if (issue_payload) begin
        word_kind[pos*`LK_KIND_W+:`LK_KIND_W] = (take0[pos] || take1[pos]) ?
            `LK_KIND_PAYLOAD : `LK_KIND_FILL;
        word_stack[pos] = take1[pos];
      end else if (issue_acknop) begin
        word_kind[pos*`LK_KIND_W+:`LK_KIND_W] = `LK_KIND_ACKNOP;
      end
    end
  end

  // Load T1 unless held
  always @(posedge clk) begin
    if (rst) begin
      t1_valid_reg   <= 1'b0;
      t1_payload_reg <= 1'b0;
      t1_kind_reg    <= {KIND_BITS{1'b0}};
      t1_stack_reg   <= {LANES{1'b0}};
      t1_sep_reg     <= 1'b0;
    end else if (!hold) begin
      t1_valid_reg   <= issue_any;
      t1_payload_reg <= issue_payload;
      t1_kind_reg    <= word_kind;
      t1_stack_reg   <= word_stack;
      t1_sep_reg     <= issue_payload && sep_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (!hold && issue_any) begin
      t1_data_reg <= word_data;
    end
  end

  // Track slot adjacency and separators
  // Only whole NOP words set the separator flag. FILL lanes inside a 68B group do not, because a
  // replay resends the group whole with its lane kinds, so the adjacency across them is kept.
  // When the raw interface drops, NOP words issued since the last unit may have been flushed
  // before reaching the link, so adjacency falls back to the last unit's final slot.
  always @(posedge clk) begin
    if (rst) begin
      prev_payload_reg <= 1'b0;
      prev_stack_reg   <= 1'b0;
      grant_stack_reg  <= 1'b1;
      unit_payload_reg <= 1'b0;
      unit_stack_reg   <= 1'b0;
      sep_pending_reg  <= 1'b0;
    end else if (issue_payload) begin
      prev_payload_reg <= chain_payload;
      prev_stack_reg   <= chain_stack;
      grant_stack_reg  <= chain_grant;
      unit_payload_reg <= chain_payload;
      unit_stack_reg   <= chain_stack;
      sep_pending_reg  <= 1'b0;
    end else if (issue_acknop || issue_fill) begin
      prev_payload_reg <= 1'b0;
      sep_pending_reg  <= 1'b1;
    end else if (!raw_active) begin
      prev_payload_reg <= unit_payload_reg;
      prev_stack_reg   <= unit_stack_reg;
    end
  end

  // Track the ack-carrying NOP in flight
  always @(posedge clk) begin
    if (rst) begin
      ack_inflight_reg <= 1'b0;
    end else if (issue_acknop) begin
      ack_inflight_reg <= 1'b1;
    end else if (tx_ack_done || !raw_active) begin
      ack_inflight_reg <= 1'b0;
    end
  end

  // Follow the stream phase in chunks
  // A word is charged in the cycle after it enters T2, so the end phase adds the live charge, and
  // phase_t1_reg, which already holds one word's cost, stands in while T1 holds a word. No word
  // issues while the raw interface is down, so the end phase ignores the flush. Parity blocks are
  // not counted, so with parity on the rule can miss a tail, which the gearbox request then
  // completes, or add one FILL word that was not needed.
  assign word_step = fmt_68b ? GROUP_STEP : FLIT_STEP;
  assign phase_step = charge_valid ? charge_chunks[PHASE_W-1:0] : {PHASE_W{1'b0}};
  assign foreign_charge = charge_valid && !t1_moved_reg;
  assign end_phase = (t1_valid_reg ? phase_t1_reg : phase_reg) + phase_step;

  always @(posedge clk) begin
    if (rst || !raw_active) begin
      phase_reg    <= {PHASE_W{1'b0}};
      phase_t1_reg <= word_step;
    end else begin
      phase_reg    <= phase_reg + phase_step;
      phase_t1_reg <= phase_t1_reg + phase_step;
    end
  end

  // Note whether the stream ends in an open tail
  always @(posedge clk) begin
    if (rst) begin
      t1_moved_reg  <= 1'b0;
      tail_open_reg <= 1'b0;
    end else begin
      t1_moved_reg <= !hold && t1_valid_reg;
      if (issue_payload || issue_acknop) begin
        tail_open_reg <= 1'b1;
      end else if (issue_fill || foreign_charge) begin
        tail_open_reg <= 1'b0;
      end
    end
  end

  // Count retimer credits
  // A word is assumed to enter T2 next cycle whenever T1 or a replay could supply one, so the
  // registered credit_ok never admits two words on one credit.
  assign t1_valid_next = hold ? t1_valid_reg : issue_any;
  assign word_to_t2 = !hold && (t1_valid_reg || replay_busy);

  lk_txcredit u_credit (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_valid           (cfg_valid),
      .cfg_retimer         (cfg_retimer),
      .cfg_credits         (cfg_credits),
      .fmt_68b             (fmt_68b),
      .word_to_t2          (word_to_t2),
      .t1_valid_next       (t1_valid_next),
      .charge_valid        (charge_valid),
      .charge_chunks       (charge_chunks),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .refund_valid        (refund_valid),
      .refund_chunks       (refund_chunks),
      .credit_ok           (credit_ok_int)
  );

  assign t1_valid = t1_valid_reg;
  assign t1_data = t1_data_reg;
  assign t1_kind = t1_kind_reg;
  assign t1_stack = t1_stack_reg;
  assign t1_sep = t1_sep_reg;
  assign credit_ok = credit_ok_int;

endmodule
