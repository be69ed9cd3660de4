// Transmit arbiter checker

module lk_txarb_chk #(
    parameter int MODULES = 1
) (
    input logic clk,
    input logic rst,
    input logic [2:0] cfg_fmt,
    input logic [1:0] cfg_mux,
    input logic [1:0] cfg_stack_en,
    input logic [1:0] cfg_partner_limit,
    input logic cfg_retimer,
    input logic cfg_valid,
    input logic par_tx_en,
    input logic [1:0] par_tx_n,
    input logic tx_may_send,
    input logic replay_busy,
    input logic hold,
    input logic [6:0] win_used,
    input logic ack_req,
    input logic gb_need_fill,
    input logic t2_valid,
    input logic t3_valid,
    input logic charge_valid,
    input logic [4+MODULES-1:0] charge_chunks,
    input logic [1:0] stack_tx_open,
    input logic [1:0] stack_flush,
    input logic s_flit0_valid,
    input logic s_flit0_ready,
    input logic [4*MODULES-1:0] s_flit0_lane_valid,
    input logic s_flit1_valid,
    input logic s_flit1_ready,
    input logic [4*MODULES-1:0] s_flit1_lane_valid,
    input logic [$clog2(8*MODULES):0] queue_count0,
    input logic [$clog2(8*MODULES):0] queue_count1,
    input logic [$clog2(4*MODULES+1)-1:0] head_count0,
    input logic [$clog2(4*MODULES+1)-1:0] head_count1,
    input logic [4*MODULES:0] pop_onehot0,
    input logic [4*MODULES:0] pop_onehot1,
    input logic t1_valid,
    input logic [2048*MODULES-1:0] t1_data,
    input logic [8*MODULES-1:0] t1_kind,
    input logic [4*MODULES-1:0] t1_stack,
    input logic t1_payload,
    input logic [1:0] t1_unit_stack,
    input logic issue_payload,
    input logic issue_acknop,
    input logic issue_fill,
    input logic ack_inflight,
    input logic credit_loaded,
    input logic [15:0] credit_sum,
    input logic [12:0] credit_limit,
    input logic credit_ok,
    input logic fill_ok,
    input logic raw_active,
    input logic arb_fmt_68b,
    input logic [1:0] stack_tx_drain,
    input logic port_pause,
    input logic port_change,
    input logic [2048*MODULES-1:0] s_flit0_data,
    input logic [2048*MODULES-1:0] s_flit1_data,
    input logic [2048*MODULES-1:0] head_data0,
    input logic [2048*MODULES-1:0] head_data1,
    input logic [4*MODULES:0] head_onehot0,
    input logic [4*MODULES:0] head_onehot1,
    input logic [12:0] credit_units,
    input logic [MODULES-1:0] credit_full_valid,
    input logic [MODULES-1:0] credit_full_ok,
    input logic [3:0] first_none,
    input logic [3:0] first_stack0,
    input logic [3:0] first_stack1,
    input logic allow0,
    input logic allow1,
    input logic restrict0,
    input logic restrict1,
    input logic slot_payload,
    input logic slot_stack,
    input logic slot_grant
);

  localparam int LANES = 4 * MODULES;
  localparam int FLIT_LANES = 4;
  localparam int QUEUE_LANES = 2 * LANES;
  localparam int COUNT_W = $clog2(QUEUE_LANES) + 1;
  localparam int LANE_COUNT_W = $clog2(LANES + 1);
  localparam int KIND_W = 2 * LANES;
  localparam logic [2:0] FMT_RAW = 3'd0;
  localparam logic [2:0] FMT_68B = 3'd4;
  localparam logic [1:0] MUX_STATIC = 2'd1;
  localparam logic [1:0] MUX_DYNAMIC = 2'd2;
  localparam logic [1:0] KIND_FILL = 2'd0;
  localparam logic [1:0] KIND_ACKNOP = 2'd1;
  localparam logic [1:0] KIND_PAYLOAD = 2'd2;

  int unsigned failures = 0;
  logic fmt_68b;
  logic fmt_raw;
  logic mode_static;
  logic mode_dynamic;
  logic mode_single;
  logic [1:0] restricted;
  logic [1:0] allowed;
  logic hold_q;
  logic rst_q;
  logic new_word;
  logic word_payload;
  logic word_nop;
  logic stream_payload_q;
  logic stream_stack_q;
  logic chain_payload;
  logic chain_stack;
  logic rule_break;
  logic single_break;
  logic [LANE_COUNT_W-1:0] beat_lanes0;
  logic [LANE_COUNT_W-1:0] beat_lanes1;
  logic view_payload_q;
  logic view_stack_q;
  logic unit_payload_q;
  logic unit_stack_q;
  logic separator_due;
  logic end_payload;
  logic end_stack;
  logic view_payload;
  logic view_stack;
  logic unit_payload;
  logic unit_stack;
  logic issued;
  logic t1_valid_q;
  logic [2048*MODULES-1:0] t1_data_q;
  logic [KIND_W-1:0] t1_kind_q;
  logic [LANES-1:0] t1_stack_q;
  logic t1_same;
  logic [1:0] issue_count;
  logic [1:0] open_q;
  logic [1:0] flush_q;
  logic [COUNT_W-1:0] push0;
  logic [COUNT_W-1:0] push1;
  logic [COUNT_W-1:0] count0_expect_q;
  logic [COUNT_W-1:0] count1_expect_q;
  logic moved_q;
  logic must_q;
  logic word_must;
  logic replayed;
  logic must_now;
  logic parity_on;
  int block_data;
  int block_size;
  int charged_count_q;
  int charged_phase_q;
  int charged_count;
  int charged_phase;
  int end_count;
  int end_phase;
  int word_chunks;
  logic charge_live;
  int room;
  int room_q;
  logic parity_68b;
  logic replayed_q;
  logic replay_busy_q;
  logic block_due;
  logic tail_due;

  // Read the pop counts from their one-hot form
  logic [LANE_COUNT_W-1:0] pop_count0;
  logic [LANE_COUNT_W-1:0] pop_count1;

  always_comb begin
    pop_count0 = '0;
    pop_count1 = '0;
    for (int i = 1; i <= LANES; i++) begin
      if (pop_onehot0[i]) pop_count0 = LANE_COUNT_W'(i);
      if (pop_onehot1[i]) pop_count1 = LANE_COUNT_W'(i);
    end
  end

  assign fmt_68b = (cfg_fmt == FMT_68B);
  assign fmt_raw = (cfg_fmt == FMT_RAW);
  assign mode_static = (cfg_mux == MUX_STATIC) && !fmt_raw;
  assign mode_dynamic = (cfg_mux == MUX_DYNAMIC) && !fmt_raw;
  assign mode_single = !mode_static && !mode_dynamic;
  assign restricted[0] = mode_static || (mode_dynamic && cfg_partner_limit[0]);
  assign restricted[1] = mode_static || (mode_dynamic && cfg_partner_limit[1]);
  assign allowed[0] = cfg_stack_en[0];
  assign allowed[1] = mode_single ? !cfg_stack_en[0] : cfg_stack_en[1];

  // Count lanes of an offered beat
  // A beat that is not packed from lane 0 counts as none. In the 256-byte formats the lanes go
  // by whole flits, and the one-module port carries exactly one.
  function automatic logic [LANE_COUNT_W-1:0] lanes_of(input logic [LANES-1:0] lane_valid,
                                                       input logic is_68b);
    if (!is_68b && MODULES == 1) return LANE_COUNT_W'(FLIT_LANES);
    for (int lanes = 1; lanes <= LANES; lanes++) begin
      if ((is_68b || lanes % FLIT_LANES == 0) &&
          (lane_valid == LANES'((1 << lanes) - 1))) begin
        return LANE_COUNT_W'(lanes);
      end
    end
    return '0;
  endfunction

  assign issue_count = {1'b0, issue_payload} + {1'b0, issue_acknop} + {1'b0, issue_fill};
  assign beat_lanes0 = lanes_of(s_flit0_lane_valid, fmt_68b);
  assign beat_lanes1 = lanes_of(s_flit1_lane_valid, fmt_68b);

  // Follow the slot stream as it appears in T1
  always_ff @(posedge clk) begin
    hold_q <= hold;
    rst_q  <= rst;
  end

  assign new_word = t1_valid && !hold_q && !rst_q;
  always_comb begin
    word_payload = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (t1_kind[2*lane+:2] == KIND_PAYLOAD) word_payload = 1'b1;
    end
  end

  assign word_nop = !word_payload;

  always_comb begin
    chain_payload = stream_payload_q;
    chain_stack = stream_stack_q;
    rule_break = 1'b0;
    single_break = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane % FLIT_LANES == 0 || fmt_68b) begin
        if (t1_kind[2*lane+:2] == KIND_PAYLOAD) begin
          if (chain_payload && (chain_stack == t1_stack[lane]) && restricted[t1_stack[lane]]) begin
            rule_break = 1'b1;
          end
          if (!allowed[t1_stack[lane]]) begin
            single_break = 1'b1;
          end
          chain_payload = 1'b1;
          chain_stack   = t1_stack[lane];
        end else begin
          chain_payload = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_payload_q <= 1'b0;
      stream_stack_q   <= 1'b0;
    end else if (new_word) begin
      stream_payload_q <= chain_payload;
      stream_stack_q   <= chain_stack;
    end
  end

  // Follow adjacency as the arbiter sees it, falling back to the last unit when raw drops
  // The last slot of a word is its last lane in 68B format and the last module's flit otherwise
  assign end_payload = fmt_68b ? (t1_kind[2*(LANES-1)+:2] == KIND_PAYLOAD) :
      (t1_kind[2*(LANES-FLIT_LANES)+:2] == KIND_PAYLOAD);
  assign end_stack = fmt_68b ? t1_stack[LANES-1] : t1_stack[LANES-FLIT_LANES];
  assign view_payload = new_word ? end_payload : view_payload_q;
  assign view_stack = new_word ? end_stack : view_stack_q;
  assign unit_payload = (new_word && word_payload) ? end_payload : unit_payload_q;
  assign unit_stack = (new_word && word_payload) ? end_stack : unit_stack_q;
  assign issued = issue_payload || issue_acknop || issue_fill;

  always_ff @(posedge clk) begin
    if (rst) begin
      view_payload_q <= 1'b0;
      view_stack_q   <= 1'b0;
      unit_payload_q <= 1'b0;
      unit_stack_q   <= 1'b0;
    end else begin
      view_payload_q <= (!issued && !raw_active) ? unit_payload : view_payload;
      view_stack_q   <= (!issued && !raw_active) ? unit_stack : view_stack;
      unit_payload_q <= unit_payload;
      unit_stack_q   <= unit_stack;
    end
  end

  // A unit of two modules places its own NOP slot in front of a blocked flit
  assign separator_due = (MODULES == 1) && !fmt_68b && !fmt_raw && view_payload &&
      restricted[view_stack] && ((view_stack ? head_count1 : head_count0) != '0);

  // A limited stack's slot owes a NOP slot in the first cycle that could send a payload word
  // The tail fill covers a slot that does not end on a beat boundary.
  logic owed_due;
  logic advance_ok;

  assign advance_ok = !hold && tx_may_send && !replay_busy && !replay_busy_q && credit_ok &&
      (({1'b0, win_used} + {7'b0, t1_payload}) < 8'd64) && !port_change;
  assign owed_due = (MODULES == 1) && !fmt_68b && !fmt_raw && view_payload &&
      restricted[view_stack] && advance_ok && (end_phase == 0);

  // Follow the stream phase and whether it ends in an open tail
  // The stream is rebuilt from the charges at T2, with a parity block of block_size chunks after
  // every block_data data chunks. A block whose boundary a word reaches exactly is owed and goes
  // in front of the next word. The word in T1 is added on top. A charge that no T1 word explains
  // comes from a replay, and the stream then ends with words the arbiter did not issue.
  assign parity_on = par_tx_en && !fmt_raw;
  assign parity_68b = par_tx_en && fmt_68b;
  assign block_data = (par_tx_n == 2'd0) ? 4096 : (par_tx_n == 2'd1) ? 8192 : 16384;
  assign block_size = (par_tx_n == 2'd0) ? 4 : (par_tx_n == 2'd1) ? 8 : 16;

  // Add one word to a stream end
  function automatic bit passes_block(input int count, input int chunks);
    return parity_on && (count + chunks > block_data);
  endfunction

  function automatic int count_after(input int count, input int chunks);
    return passes_block(count, chunks) ? count + chunks - block_data : count + chunks;
  endfunction

  function automatic int phase_after(input int count, input int phase, input int chunks);
    return (phase + chunks + (passes_block(count, chunks) ? block_size : 0)) % 16;
  endfunction

  assign word_must = word_payload || (t1_kind == {LANES{KIND_ACKNOP}});
  assign replayed = charge_valid && !moved_q;
  assign must_now = (new_word ? word_must : must_q) && !replayed;

  // The stream of every module moves by one slot per word, so the phase is counted per module
  assign word_chunks = fmt_68b ? 17 : 16;
  assign charge_live = raw_active && charge_valid;
  assign charged_count = charge_live ? count_after(charged_count_q, int'(charge_chunks) / MODULES) :
      charged_count_q;
  assign charged_phase = charge_live ? phase_after(charged_count_q, charged_phase_q,
                                                   int'(charge_chunks) / MODULES) : charged_phase_q;
  assign end_count = !raw_active ? 0 : t1_valid ? count_after(charged_count, word_chunks) :
      charged_count;
  assign end_phase = !raw_active ? 0 : t1_valid ? phase_after(charged_count, charged_phase,
                                                              word_chunks) : charged_phase;
  assign room = block_data - end_count;

  assign tail_due = must_now && (end_phase != 0) && !fmt_raw;
  assign block_due = parity_68b && (room < 34) && credit_ok;

  always_ff @(posedge clk) begin
    if (rst || !raw_active) begin
      charged_count_q <= 0;
      charged_phase_q <= 0;
    end else begin
      charged_count_q <= charged_count;
      charged_phase_q <= charged_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      moved_q <= 1'b0;
      must_q  <= 1'b0;
    end else begin
      moved_q <= t1_valid && !hold;
      must_q  <= must_now;
    end
  end

  always_ff @(posedge clk) begin
    room_q        <= room;
    replayed_q    <= replayed || rst;
    replay_busy_q <= replay_busy && !rst;
  end

  // Slot rules on every new word
  a_slot_rule :
  assert property (@(posedge clk) disable iff (rst) new_word |-> !rule_break)
  else begin
    failures++;
    $error("lk_txarb: restricted stack got two adjacent slots");
  end

  a_stack_allowed :
  assert property (@(posedge clk) disable iff (rst) new_word |-> !single_break)
  else begin
    failures++;
    $error("lk_txarb: slot given to a stack the mode does not allow");
  end

  // Word contents
  a_nop_word :
  assert property (@(posedge clk) disable iff (rst) new_word && word_nop |->
      (t1_stack == '0) && (t1_data == '0) &&
      ((t1_kind == {LANES{KIND_FILL}}) || (t1_kind == {LANES{KIND_ACKNOP}})))
  else begin
    failures++;
    $error("lk_txarb: NOP word with data, stack or mixed kinds");
  end

  a_idle_zero :
  assert property (@(posedge clk) disable iff (rst) !rst_q && !t1_valid |-> t1_data == '0)
  else begin
    failures++;
    $error("lk_txarb: T1 data not zero while T1 is empty");
  end

  logic fill_data;
  logic slot_mixed;
  logic raw_partial;

  always_comb begin
    fill_data = 1'b0;
    slot_mixed = 1'b0;
    raw_partial = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int first;
      first = lane - lane % FLIT_LANES;
      if (t1_kind[2*lane+:2] != KIND_PAYLOAD) begin
        if (t1_data[512*lane+:512] != '0) fill_data = 1'b1;
        if (t1_stack[lane]) slot_mixed = 1'b1;
        raw_partial = 1'b1;
      end
      if ((t1_kind[2*lane+:2] != t1_kind[2*first+:2]) || (t1_stack[lane] != t1_stack[first])) begin
        slot_mixed = 1'b1;
      end
    end
  end

  a_fill_lanes_zero :
  assert property (@(posedge clk) disable iff (rst) new_word && word_payload |-> !fill_data)
  else begin
    failures++;
    $error("lk_txarb: fill lane carries data");
  end

  a_no_raw_nop :
  assert property (@(posedge clk) disable iff (rst) new_word && fmt_raw |-> word_payload)
  else begin
    failures++;
    $error("lk_txarb: NOP in raw format");
  end

  // Each module's slot holds one whole flit or a FILL slot, and a raw word is whole
  a_whole_flit :
  assert property (@(posedge clk) disable iff (rst) new_word && !fmt_68b && word_payload |->
      !slot_mixed && !(fmt_raw && raw_partial))
  else begin
    failures++;
    $error("lk_txarb: 256-byte word mixes lanes");
  end

  // T1 holds under hold
  always_ff @(posedge clk) begin
    t1_valid_q <= t1_valid;
    t1_data_q  <= t1_data;
    t1_kind_q  <= t1_kind;
    t1_stack_q <= t1_stack;
  end

  assign t1_same = (t1_valid == t1_valid_q) && (t1_kind == t1_kind_q) &&
      (t1_stack == t1_stack_q) && (!t1_valid || t1_data == t1_data_q);

  a_t1_hold :
  assert property (@(posedge clk) disable iff (rst) hold_q && !rst_q |-> t1_same)
  else begin
    failures++;
    $error("lk_txarb: T1 changed while held");
  end

  // The registered unit flags name exactly the stacks of the payload lanes
  logic [1:0] t1_lane_stacks;

  always_comb begin
    t1_lane_stacks = 2'b00;
    for (int lane = 0; lane < LANES; lane++)
      if (t1_valid && (t1_kind[2*lane+:2] == 2'd2)) t1_lane_stacks[t1_stack[lane]] = 1'b1;
  end

  a_t1_unit_stack :
  assert property (@(posedge clk) disable iff (rst) t1_unit_stack == t1_lane_stacks)
  else begin
    failures++;
    $error("lk_txarb: T1 unit flags %b for payload lanes of stacks %b", t1_unit_stack, t1_lane_stacks);
  end

  // Issue rules
  a_issue_gate :
  assert property (@(posedge clk) disable iff (rst) (issue_payload || issue_acknop || issue_fill)
      |-> !hold && tx_may_send && !replay_busy)
  else begin
    failures++;
    $error("lk_txarb: word issued while hold, no send or replay");
  end

  a_issue_active :
  assert property (@(posedge clk) disable iff (rst) (issue_payload || issue_acknop || issue_fill)
      |-> raw_active && !replayed && !replay_busy_q)
  else begin
    failures++;
    $error("lk_txarb: word issued while the raw interface is down or a replayed word is charged");
  end

  a_charge_size :
  assert property (@(posedge clk) disable iff (rst) charge_valid && !fmt_raw |->
      int'(charge_chunks) == (fmt_68b ? 17 : 16) * MODULES)
  else begin
    failures++;
    $error("lk_txarb: charge differs from the word size of the format");
  end

  a_issue_one :
  assert property (@(posedge clk) disable iff (rst) issue_count <= 2'd1)
  else begin
    failures++;
    $error("lk_txarb: two word kinds issued at once");
  end

  a_window :
  assert property (@(posedge clk) disable iff (rst) issue_payload && !fmt_raw |->
      ({1'b0, win_used} + {7'b0, t1_payload}) < 8'd64)
  else begin
    failures++;
    $error("lk_txarb: payload word issued with the window full");
  end

  a_acknop_once :
  assert property (@(posedge clk) disable iff (rst) issue_acknop |-> ack_req && !ack_inflight)
  else begin
    failures++;
    $error("lk_txarb: ACKNOP issued without request or while one is in flight");
  end

  a_fill_reason :
  assert property (@(posedge clk) disable iff (rst) issue_fill |->
      (gb_need_fill && !t1_valid && !t2_valid && !t3_valid) || separator_due || owed_due ||
      tail_due || block_due)
  else begin
    failures++;
    $error("lk_txarb: FILL issued with no gearbox request, blocked flit or open tail");
  end

  a_fill_credit :
  assert property (@(posedge clk) disable iff (rst) issue_fill |-> fill_ok &&
      (credit_ok || !separator_due || tail_due || gb_need_fill))
  else begin
    failures++;
    $error("lk_txarb: FILL issued without credit for it");
  end

  a_tail_fill :
  assert property (@(posedge clk) disable iff (rst) tail_due && fill_ok && !hold && tx_may_send &&
      !replay_busy && !replay_busy_q && !issue_payload && !issue_acknop |-> issue_fill)
  else begin
    failures++;
    $error("lk_txarb: open tail left without a FILL while nothing else was issued");
  end

  a_owed_nop :
  assert property (@(posedge clk) disable iff (rst) owed_due && !issue_payload && !issue_acknop |->
      issue_fill)
  else begin
    failures++;
    $error("lk_txarb: limited stack's slot left without its owed NOP slot");
  end

  c_owed_nop :
  cover property (@(posedge clk) disable iff (rst) owed_due && issue_fill && !separator_due &&
      !tail_due);

  // Parity blocks in 68B format
  a_block_payload :
  assert property (@(posedge clk) disable iff (rst) issue_payload && parity_68b |-> room >= 17)
  else begin
    failures++;
    $error("lk_txarb: payload group issued with fewer than 17 data chunks before a parity block");
  end

  a_block_nop :
  assert property (@(posedge clk) disable iff (rst) block_due && !hold && tx_may_send &&
      !replay_busy && !replay_busy_q && !issue_payload |-> issue_acknop || issue_fill)
  else begin
    failures++;
    $error("lk_txarb: stream left at rest with fewer than 34 data chunks before a parity block");
  end

  a_block_ready0 :
  assert property (@(posedge clk) disable iff (rst) parity_68b && s_flit0_ready && !replayed_q |->
      room_q >= 34)
  else begin
    failures++;
    $error("lk_txarb: stack 0 ready with fewer than 34 data chunks before a parity block");
  end

  a_block_ready1 :
  assert property (@(posedge clk) disable iff (rst) parity_68b && s_flit1_ready && !replayed_q |->
      room_q >= 34)
  else begin
    failures++;
    $error("lk_txarb: stack 1 ready with fewer than 34 data chunks before a parity block");
  end

  // Queue occupancy
  a_queue0_bound :
  assert property (@(posedge clk) disable iff (rst) int'(queue_count0) <= QUEUE_LANES)
  else begin
    failures++;
    $error("lk_txarb: stack 0 queue overflow");
  end

  a_queue1_bound :
  assert property (@(posedge clk) disable iff (rst) int'(queue_count1) <= QUEUE_LANES)
  else begin
    failures++;
    $error("lk_txarb: stack 1 queue overflow");
  end

  a_queue0_pop :
  assert property (@(posedge clk) disable iff (rst) pop_count0 <= head_count0)
  else begin
    failures++;
    $error("lk_txarb: stack 0 queue underflow");
  end

  a_queue1_pop :
  assert property (@(posedge clk) disable iff (rst) pop_count1 <= head_count1)
  else begin
    failures++;
    $error("lk_txarb: stack 1 queue underflow");
  end

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot(pop_onehot0) && $onehot(pop_onehot1))
  else begin
    failures++;
    $error("lk_txarb: pop count one-hot %b %b", pop_onehot0, pop_onehot1);
  end

  // Ready is registered, never offered during or right after reset
  a_ready0_reset :
  assert property (@(posedge clk) rst |=> !s_flit0_ready)
  else begin
    failures++;
    $error("lk_txarb: stack 0 ready in the cycle after reset");
  end

  a_ready1_reset :
  assert property (@(posedge clk) rst |=> !s_flit1_ready)
  else begin
    failures++;
    $error("lk_txarb: stack 1 ready in the cycle after reset");
  end

  a_ready0_room :
  assert property (@(posedge clk) disable iff (rst) s_flit0_ready |->
      (int'(queue_count0) <= LANES) && open_q[0])
  else begin
    failures++;
    $error("lk_txarb: stack 0 ready without room for a beat or while closed");
  end

  a_ready1_room :
  assert property (@(posedge clk) disable iff (rst) s_flit1_ready |->
      (int'(queue_count1) <= LANES) && open_q[1])
  else begin
    failures++;
    $error("lk_txarb: stack 1 ready without room for a beat or while closed");
  end

  // Every accepted beat lands in the queue or in T1
  always_ff @(posedge clk) begin
    open_q <= stack_tx_open;
    flush_q <= stack_flush;
    count0_expect_q <= queue_count0 + push0 - COUNT_W'(pop_count0);
    count1_expect_q <= queue_count1 + push1 - COUNT_W'(pop_count1);
  end

  assign push0 = (s_flit0_valid && s_flit0_ready) ? COUNT_W'(beat_lanes0) : '0;
  assign push1 = (s_flit1_valid && s_flit1_ready) ? COUNT_W'(beat_lanes1) : '0;

  a_beat0_kept :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (queue_count0 == (flush_q[0] ? '0 : count0_expect_q)))
  else begin
    failures++;
    $error("lk_txarb: stack 0 beat lost or duplicated, or flush left lanes");
  end

  a_beat1_kept :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (queue_count1 == (flush_q[1] ? '0 : count1_expect_q)))
  else begin
    failures++;
    $error("lk_txarb: stack 1 beat lost or duplicated, or flush left lanes");
  end

  a_flush0 :
  assert property (@(posedge clk) disable iff (rst) stack_flush[0] |-> pop_count0 == '0)
  else begin
    failures++;
    $error("lk_txarb: stack 0 lanes issued in a flush cycle");
  end

  a_flush1 :
  assert property (@(posedge clk) disable iff (rst) stack_flush[1] |-> pop_count1 == '0)
  else begin
    failures++;
    $error("lk_txarb: stack 1 lanes issued in a flush cycle");
  end

  // Flit port lane valids
  a_lanes0 :
  assert property (@(posedge clk) disable iff (rst) s_flit0_valid && s_flit0_ready |->
      beat_lanes0 != '0)
  else begin
    failures++;
    $error("lk_txarb: stack 0 beat with lanes not packed from lane 0");
  end

  a_lanes1 :
  assert property (@(posedge clk) disable iff (rst) s_flit1_valid && s_flit1_ready |->
      beat_lanes1 != '0)
  else begin
    failures++;
    $error("lk_txarb: stack 1 beat with lanes not packed from lane 0");
  end

  // A stack that can use only part of a unit offers at most that part per beat
  // In static mode, or for a stack whose partner allows it 50% in dynamic mode, that is one flit
  // in the 256-byte formats and two 68B flits of each module's group.
  logic [1:0] partial_break;

  always_comb begin
    int part;
    part = fmt_68b ? 2 * MODULES : FLIT_LANES;
    partial_break[0] = restricted[0] && ((s_flit0_lane_valid >> part) != '0);
    partial_break[1] = restricted[1] && ((s_flit1_lane_valid >> part) != '0);
  end

  // Count every firing
  // A testbench that offers such beats on purpose sets partial_expected for the stack, and then
  // compares partial_fires with the beats it offered, so a firing counts as a failure only
  // without it.
  bit [1:0] partial_expected = 2'b00;
  int unsigned partial_fires[2] = '{0, 0};

  a_partial0 :
  assert property (@(posedge clk) disable iff (rst) s_flit0_valid && s_flit0_ready |->
      !partial_break[0])
  else begin
    partial_fires[0]++;
    if (!partial_expected[0]) begin
      failures++;
      $error("lk_txarb: stack 0 beat %b offers more than its part of a unit", s_flit0_lane_valid);
    end
  end

  a_partial1 :
  assert property (@(posedge clk) disable iff (rst) s_flit1_valid && s_flit1_ready |->
      !partial_break[1])
  else begin
    partial_fires[1]++;
    if (!partial_expected[1]) begin
      failures++;
      $error("lk_txarb: stack 1 beat %b offers more than its part of a unit", s_flit1_lane_valid);
    end
  end

  // Retimer credit count
  a_credit_range :
  assert property (@(posedge clk) disable iff (rst) cfg_retimer && cfg_valid && credit_loaded |->
      !credit_sum[15] && (credit_sum <= {3'b0, credit_limit}))
  else begin
    failures++;
    $error("lk_txarb: retimer credit count %0h went negative or past its limit %0d", credit_sum,
           credit_limit);
  end

  a_credit_free :
  assert property (@(posedge clk) disable iff (rst) !cfg_retimer && !rst_q |-> credit_ok)
  else begin
    failures++;
    $error("lk_txarb: credit limited without a retimer");
  end


  // Follow every queued lane in a reference queue
  // The head offers the queued lanes first and then the port beat, and a flush empties the queue.
  logic [1:0] port_accept;
  logic [LANE_COUNT_W-1:0] port_lanes[2];
  logic [LANE_COUNT_W-1:0] lane_pops[2];
  logic [1:0] send_open;
  logic [1:0] send_open_q;
  logic [1:0] drain_q;
  logic pause_q;
  logic [COUNT_W-1:0] ref_count[2];
  logic [LANE_COUNT_W-1:0] head_expect[2];
  logic [1:0] order_break;

  assign port_accept = {s_flit1_valid && s_flit1_ready, s_flit0_valid && s_flit0_ready};
  assign port_lanes[0] = lanes_of(s_flit0_lane_valid, arb_fmt_68b);
  assign port_lanes[1] = lanes_of(s_flit1_lane_valid, arb_fmt_68b);
  assign lane_pops[0] = pop_count0;
  assign lane_pops[1] = pop_count1;
  assign send_open = stack_tx_open | stack_tx_drain;

  always_ff @(posedge clk) begin
    send_open_q <= send_open;
    drain_q <= stack_tx_drain;
    pause_q <= port_pause;
  end

  genvar stack;
  generate
    for (stack = 0; stack < 2; stack++) begin : g_order
      logic [511:0] ref_q[QUEUE_LANES];
      logic [COUNT_W-1:0] ref_count_q;
      logic [511:0] line[QUEUE_LANES+LANES];
      logic [COUNT_W-1:0] line_count;
      logic [2048*MODULES-1:0] port_data;
      logic [2048*MODULES-1:0] head_data;

      assign port_data = (stack == 0) ? s_flit0_data : s_flit1_data;
      assign head_data = (stack == 0) ? head_data0 : head_data1;

      always_comb begin
        for (int i = 0; i < QUEUE_LANES + LANES; i++) line[i] = (i < QUEUE_LANES) ? ref_q[i] : '0;
        line_count = ref_count_q;
        if (port_accept[stack]) begin
          for (int i = 0; i < LANES; i++) begin
            if (i < int'(port_lanes[stack])) line[int'(ref_count_q)+i] = port_data[512*i+:512];
          end
          line_count = ref_count_q + COUNT_W'(port_lanes[stack]);
        end
        order_break[stack] = 1'b0;
        for (int i = 0; i < LANES; i++) begin
          if ((i < int'(lane_pops[stack])) && (head_data[512*i+:512] != line[i])) begin
            order_break[stack] = 1'b1;
          end
        end
        if (!send_open[stack] || stack_flush[stack]) head_expect[stack] = '0;
        else if (ref_count_q == '0)
          head_expect[stack] = port_accept[stack] ? port_lanes[stack] : '0;
        else if (int'(ref_count_q) >= LANES) head_expect[stack] = LANE_COUNT_W'(LANES);
        else head_expect[stack] = LANE_COUNT_W'(ref_count_q);
        ref_count[stack] = ref_count_q;
      end

      always_ff @(posedge clk) begin
        if (rst || stack_flush[stack]) begin
          ref_count_q <= '0;
        end else begin
          ref_count_q <= line_count - COUNT_W'(lane_pops[stack]);
          for (int i = 0; i < QUEUE_LANES; i++) ref_q[i] <= line[i+int'(lane_pops[stack])];
        end
      end
    end
  endgenerate

  // Every lane leaves once, in order and with its data
  a_lane_order0 :
  assert property (@(posedge clk) disable iff (rst) !order_break[0])
  else begin
    failures++;
    $error("lk_txarb: stack 0 lane left its queue out of order or with other data");
  end

  a_lane_order1 :
  assert property (@(posedge clk) disable iff (rst) !order_break[1])
  else begin
    failures++;
    $error("lk_txarb: stack 1 lane left its queue out of order or with other data");
  end

  // Every payload lane of a new word carries the head lane that control placed there
  // The head lanes of the cycle that issued the word are taken in lane order, stack by stack, so
  // the data slices are checked against the kinds and stacks of the word.
  logic [2048*MODULES-1:0] head_data0_q;
  logic [2048*MODULES-1:0] head_data1_q;
  logic [2048*MODULES-1:0] word_expect;
  int word_taken0;
  int word_taken1;

  always_ff @(posedge clk) begin
    head_data0_q <= head_data0;
    head_data1_q <= head_data1;
  end

  always_comb begin
    word_taken0 = 0;
    word_taken1 = 0;
    word_expect = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (t1_kind[2*lane+:2] == KIND_PAYLOAD) begin
        if (t1_stack[lane]) begin
          word_expect[512*lane+:512] = head_data1_q[512*word_taken1+:512];
          word_taken1++;
        end else begin
          word_expect[512*lane+:512] = head_data0_q[512*word_taken0+:512];
          word_taken0++;
        end
      end
    end
  end

  a_word_data :
  assert property (@(posedge clk) disable iff (rst) new_word && word_payload |->
      t1_data == word_expect)
  else begin
    failures++;
    $error("lk_txarb: word data differs from the head lanes that were placed");
  end

  // Head counts, their one-hot copies and the readies are exact
  a_head_count0 :
  assert property (@(posedge clk) disable iff (rst)
      (head_count0 == head_expect[0]) && (queue_count0 == ref_count[0]))
  else begin
    failures++;
    $error("lk_txarb: stack 0 head count differs from the queued lanes");
  end

  a_head_count1 :
  assert property (@(posedge clk) disable iff (rst)
      (head_count1 == head_expect[1]) && (queue_count1 == ref_count[1]))
  else begin
    failures++;
    $error("lk_txarb: stack 1 head count differs from the queued lanes");
  end

  a_head_onehot0 :
  assert property (@(posedge clk) disable iff (rst)
      !stack_flush[0] && (stack_tx_open[0] == open_q[0]) && (send_open[0] == send_open_q[0]) |->
      (head_onehot0 == ((LANES + 1)'(1) << head_count0)))
  else begin
    failures++;
    $error("lk_txarb: stack 0 one-hot head count differs from the head count");
  end

  a_head_onehot1 :
  assert property (@(posedge clk) disable iff (rst)
      !stack_flush[1] && (stack_tx_open[1] == open_q[1]) && (send_open[1] == send_open_q[1]) |->
      (head_onehot1 == ((LANES + 1)'(1) << head_count1)))
  else begin
    failures++;
    $error("lk_txarb: stack 1 one-hot head count differs from the head count");
  end

  a_head_closed0 :
  assert property (@(posedge clk) disable iff (rst) !send_open_q[0] |-> (head_onehot0 == (LANES + 1)'(1)))
  else begin
    failures++;
    $error("lk_txarb: stack 0 one-hot head count not zero after a closed cycle");
  end

  a_head_closed1 :
  assert property (@(posedge clk) disable iff (rst) !send_open_q[1] |-> (head_onehot1 == (LANES + 1)'(1)))
  else begin
    failures++;
    $error("lk_txarb: stack 1 one-hot head count not zero after a closed cycle");
  end

  a_ready0_exact :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (s_flit0_ready == (open_q[0] && stack_tx_open[0] && !pause_q && (int'(ref_count[0]) <= LANES))))
  else begin
    failures++;
    $error("lk_txarb: stack 0 ready differs from room, open and pause");
  end

  a_ready1_exact :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (s_flit1_ready == (open_q[1] && stack_tx_open[1] && !pause_q && (int'(ref_count[1]) <= LANES))))
  else begin
    failures++;
    $error("lk_txarb: stack 1 ready differs from room, open and pause");
  end

  // Dynamic mode without limits alternates while both stacks have a flit
  // The offer is what the placement saw, so a cycle that closes a stack or flushes a queue
  // does not count.
  logic both_offer_q;
  logic grant_seen_q;
  logic grant_stack_q;
  logic grant_seen;
  logic grant_stack;

  always_comb begin
    grant_seen  = grant_seen_q;
    grant_stack = grant_stack_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (((lane % FLIT_LANES == 0) || fmt_68b) && (t1_kind[2*lane+:2] == KIND_PAYLOAD)) begin
        grant_seen  = 1'b1;
        grant_stack = t1_stack[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    both_offer_q <= (head_onehot0 != (LANES + 1)'(1)) && (head_onehot1 != (LANES + 1)'(1)) &&
        !port_change;
    if (rst) begin
      grant_seen_q  <= 1'b0;
      grant_stack_q <= 1'b0;
    end else if (new_word) begin
      grant_seen_q  <= grant_seen;
      grant_stack_q <= grant_stack;
    end
  end

  a_dynamic_alternates :
  assert property (@(posedge clk) disable iff (rst)
      new_word && mode_dynamic && (cfg_partner_limit == 2'b00) && both_offer_q && grant_seen_q &&
      (t1_kind[1:0] == KIND_PAYLOAD) |-> (t1_stack[0] != grant_stack_q))
  else begin
    failures++;
    $error("lk_txarb: dynamic mode gave the first slot to the same stack twice while both waited");
  end

  // With nothing owed and nothing on the way, a word and the reserve fit
  logic credit_quiet_q;

  always_ff @(posedge clk) begin
    credit_quiet_q <= !rst && cfg_valid && credit_loaded && cfg_retimer && raw_active &&
        (credit_units == credit_limit) && !t1_valid && !charge_valid && !replay_busy &&
        !issue_payload && !issue_acknop && !issue_fill &&
        (int'(credit_limit) >= (fmt_68b ? 34 : 33) * MODULES);
  end

  a_credit_quiet :
  assert property (@(posedge clk) disable iff (rst) credit_quiet_q |-> credit_ok)
  else begin
    failures++;
    $error("lk_txarb: no credit although every credit is back and nothing is on the way");
  end

  a_credit_reload :
  assert property (@(posedge clk) disable iff (rst)
      cfg_valid && cfg_retimer && !raw_active |=> !credit_ok && !fill_ok)
  else begin
    failures++;
    $error("lk_txarb: credit granted right after the raw interface was down");
  end

  a_credit_report :
  assert property (@(posedge clk) disable iff (rst)
      cfg_retimer && cfg_valid && credit_loaded |-> (credit_full_valid & ~credit_full_ok) == '0)
  else begin
    failures++;
    $error("lk_txarb: partner's full credit count out of range");
  end

  // The first slot, registered a cycle ahead, follows the slot flops
  logic [3:0] first_none_expect;
  logic [3:0] first_stack0_expect;
  logic [3:0] first_stack1_expect;

  always_comb begin
    for (int kind = 0; kind < 4; kind++) begin
      logic may0;
      logic may1;
      may0 = kind[0] && allow0 && !(restrict0 && slot_payload && !slot_stack);
      may1 = kind[1] && allow1 && !(restrict1 && slot_payload && slot_stack);
      first_none_expect[kind] = !may0 && !may1;
      first_stack1_expect[kind] = may1 && (!may0 || !slot_grant);
      first_stack0_expect[kind] = may0 && !first_stack1_expect[kind];
    end
  end

  a_first_slot :
  assert property (@(posedge clk) disable iff (rst)
      {first_none, first_stack0, first_stack1} ==
      {first_none_expect, first_stack0_expect, first_stack1_expect})
  else begin
    failures++;
    $error("lk_txarb: registered first slot differs from the slot state");
  end

endmodule

bind lk_txarb lk_txarb_chk #(
    .MODULES(MODULES)
) u_lk_txarb_chk (
    .clk               (clk),
    .rst               (rst),
    .cfg_fmt           (cfg_fmt),
    .cfg_mux           (cfg_mux),
    .cfg_stack_en      (cfg_stack_en),
    .cfg_partner_limit (cfg_partner_limit),
    .cfg_retimer       (cfg_retimer),
    .cfg_valid         (cfg_valid),
    .par_tx_en         (par_tx_en),
    .par_tx_n          (par_tx_n),
    .tx_may_send       (tx_may_send),
    .replay_busy       (replay_busy),
    .hold              (hold),
    .win_used          (win_used),
    .ack_req           (ack_req),
    .gb_need_fill      (gb_need_fill),
    .t2_valid          (t2_valid),
    .t3_valid          (t3_valid),
    .charge_valid      (charge_valid),
    .charge_chunks     (charge_chunks),
    .stack_tx_open     (stack_tx_open),
    .stack_flush       (stack_flush),
    .s_flit0_valid     (s_flit0_valid),
    .s_flit0_ready     (s_flit0_ready),
    .s_flit0_lane_valid(s_flit0_lane_valid),
    .s_flit1_valid     (s_flit1_valid),
    .s_flit1_ready     (s_flit1_ready),
    .s_flit1_lane_valid(s_flit1_lane_valid),
    .queue_count0      (u_queue0.u_ctl.count_reg),
    .queue_count1      (u_queue1.u_ctl.count_reg),
    .head_count0       (head_count0),
    .head_count1       (head_count1),
    .pop_onehot0       (u_ctl.pop_onehot0),
    .pop_onehot1       (u_ctl.pop_onehot1),
    .t1_valid          (t1_valid),
    .t1_data           (t1_data),
    .t1_kind           (t1_kind),
    .t1_stack          (t1_stack),
    .t1_payload        (u_ctl.t1_payload_reg),
    .t1_unit_stack     (u_ctl.t1_unit_stack_reg),
    .issue_payload     (u_ctl.issue_payload),
    .issue_acknop      (u_ctl.issue_acknop),
    .issue_fill        (u_ctl.issue_fill),
    .ack_inflight      (u_ctl.ack_inflight_reg),
    .credit_loaded     (u_credit.config_seen_reg),
    .credit_sum        (u_credit.sum),
    .credit_limit      (u_credit.initial_units),
    .credit_ok         (credit_ok),
    .fill_ok           (fill_ok),
    .raw_active        (raw_active),
    .arb_fmt_68b       (fmt_68b),
    .stack_tx_drain    (stack_tx_drain),
    .port_pause        (port_pause),
    .port_change       (u_ctl.port_change),
    .s_flit0_data      (s_flit0_data),
    .s_flit1_data      (s_flit1_data),
    .head_data0        (head_data0),
    .head_data1        (head_data1),
    .head_onehot0      (head_onehot0),
    .head_onehot1      (head_onehot1),
    .credit_units      (u_credit.units_reg),
    .credit_full_valid (u_credit.full_valid_reg),
    .credit_full_ok    (u_credit.full_ok),
    .first_none        (u_ctl.first_none_reg),
    .first_stack0      (u_ctl.first_stack0_reg),
    .first_stack1      (u_ctl.first_stack1_reg),
    .allow0            (u_ctl.allow0_reg),
    .allow1            (u_ctl.allow1_reg),
    .restrict0         (u_ctl.restrict0_reg),
    .restrict1         (u_ctl.restrict1_reg),
    .slot_payload      (u_ctl.prev_payload_reg),
    .slot_stack        (u_ctl.prev_stack_reg),
    .slot_grant        (u_ctl.grant_stack_reg)
);
