// Transmit arbiter control

module lk_txarb_ctl #(
    parameter MODULES = 1
) (
    clk,
    rst,
    cfg_fmt,
    cfg_mux,
    cfg_stack_en,
    cfg_partner_limit,
    par_tx_en,
    par_tx_n,
    tx_may_send,
    stack_tx_open,
    stack_tx_drain,
    stack_flush,
    raw_active,
    hold,
    win_used,
    replay_busy,
    replay_tail,
    trail_near,
    ack_req,
    tx_ack_done,
    gb_need_fill,
    t2_valid,
    t3_valid,
    charge_valid,
    head_count0,
    head_count1,
    head_onehot0,
    head_onehot1,
    queue_empty,
    credit_ok,
    fill_ok,
    fmt_68b,
    port_pause,
    pop_onehot0,
    pop_onehot1,
    select_table,
    payload_gate,
    word_to_t2,
    t1_valid_next,
    word_aligned,
    t1_valid,
    t1_kind,
    t1_stack,
    t1_unit_stack,
    stack_queue_empty
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam KIND_BITS = LANES * `LK_KIND_W;
  localparam [`LK_WIN_W-1:0] WIN_FULL = `LK_WIN_UNITS;
  localparam [`LK_WIN_W-1:0] WIN_LAST = `LK_WIN_UNITS - 1;
  localparam PHASE_W = `LK_PHASE_W;
  localparam CHARGE_W = 5;
  localparam [CHARGE_W-1:0] FLIT_CHUNKS = `LK_CHUNKS;
  localparam [CHARGE_W-1:0] GROUP_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam COUNTS = LANES + 1;
  localparam KINDS = 4;
  localparam [COUNTS-1:0] POP_NONE = 1;

  // Slot states whose first slot is decided ahead: the eight that a placed word can leave, given
  // as payload, stack and grant bits, then the state after a NOP word and the state kept
  localparam WORD_SLOTS = 8;
  localparam SLOT_NOP = WORD_SLOTS;
  localparam SLOT_KEPT = WORD_SLOTS + 1;
  localparam SLOTS = WORD_SLOTS + 2;
  localparam [2:0] SLOT_RESET = 3'b001;
  localparam FIRST_W = 3 * KINDS;

  // Modes of the placement: bit 0 68B format, bits 1 and 2 stacks allowed, bits 3 and 4 stacks
  // limited to 50% of the slots
  localparam MODE_W = 5;
  localparam MODES = 1 << MODE_W;

  // Selects of one placement, a triangle of lanes and their sources
  localparam SELECT_W = LANES * (LANES + 1) / 2;
  localparam ENTRY_W = 2 * SELECT_W;
  localparam TABLE_W = COUNTS * COUNTS * ENTRY_W;

  // Parity blocks in chunks
  // The block sizes are taken modulo a beat, since only the phase they add is needed.
  localparam COUNT_W = 15;
  localparam [COUNT_W-1:0] BLOCK_DATA_N1 = 4096;
  localparam [COUNT_W-1:0] BLOCK_DATA_N2 = 8192;
  localparam [COUNT_W-1:0] BLOCK_DATA_N4 = 16384;
  localparam [PHASE_W-1:0] BLOCK_SIZE_N1 = 4;
  localparam [PHASE_W-1:0] BLOCK_SIZE_N2 = 8;
  localparam [PHASE_W-1:0] BLOCK_SIZE_N4 = 0;

  // Room before a group that leaves 17, 34 or 51 data chunks before the block
  localparam [COUNT_W-1:0] GROUP_ROOM_BEFORE = 2 * `LK_68B_GROUP_CHUNKS;
  localparam [COUNT_W-1:0] PORT_ROOM_BEFORE = 3 * `LK_68B_GROUP_CHUNKS;
  localparam [COUNT_W-1:0] ONE_PAST_ROOM_BEFORE = 4 * `LK_68B_GROUP_CHUNKS;

  input wire clk;
  input wire rst;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire [`LK_MUX_W-1:0] cfg_mux;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_partner_limit;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire tx_may_send;
  input wire [1:0] stack_tx_open;
  input wire [1:0] stack_tx_drain;
  input wire [1:0] stack_flush;
  input wire raw_active;
  input wire hold;
  input wire [`LK_WIN_W-1:0] win_used;
  input wire replay_busy;
  input wire replay_tail;
  output wire trail_near;
  input wire ack_req;
  input wire tx_ack_done;
  input wire gb_need_fill;
  input wire t2_valid;
  input wire t3_valid;
  input wire charge_valid;
  input wire [LANE_COUNT_W-1:0] head_count0;
  input wire [LANE_COUNT_W-1:0] head_count1;
  input wire [COUNTS-1:0] head_onehot0;
  input wire [COUNTS-1:0] head_onehot1;
  input wire [1:0] queue_empty;
  input wire credit_ok;
  input wire fill_ok;
  output wire fmt_68b;
  output wire port_pause;
  output wire [COUNTS-1:0] pop_onehot0;
  output wire [COUNTS-1:0] pop_onehot1;
  output wire [TABLE_W-1:0] select_table;
  output wire payload_gate;
  output wire word_to_t2;
  output wire t1_valid_next;
  output wire word_aligned;
  output wire t1_valid;
  output wire [KIND_BITS-1:0] t1_kind;
  output wire [LANES-1:0] t1_stack;
  output wire [1:0] t1_unit_stack;
  output wire [1:0] stack_queue_empty;

  reg t1_valid_reg;
  reg t1_payload_reg;
  reg [KIND_BITS-1:0] t1_kind_reg;
  reg [LANES-1:0] t1_stack_reg;
  reg [1:0] t1_unit_stack_reg;
  reg prev_payload_reg;
  reg prev_stack_reg;
  reg grant_stack_reg;
  reg unit_payload_reg;
  reg unit_stack_reg;
  reg ack_inflight_reg;
  reg t1_moved_reg;
  reg tail_open_reg;
  reg fmt_68b_reg;
  reg fmt_raw_reg;
  reg allow0_reg;
  reg allow1_reg;
  reg restrict0_reg;
  reg restrict1_reg;
  reg parity_reg;
  reg parity_68b_reg;
  reg [1:0] open_prev_reg;
  reg [1:0] drain_prev_reg;
  reg replay_busy_prev_reg;
  reg [COUNT_W-1:0] block_data_reg;
  reg [PHASE_W-1:0] block_size_reg;
  reg [PHASE_W-1:0] end_phase_reg;
  reg [COUNT_W-1:0] end_room_reg;
  reg group_fits_reg;
  reg port_room_reg;
  reg [COUNT_W-1:0] block_data_next;
  reg [MODES-1:0] mode_onehot_reg;
  reg [PHASE_W-1:0] block_size_next;

  reg [KIND_BITS-1:0] word_kind;
  reg [LANES-1:0] word_stack;
  integer pos;

  wire fmt_68b_cfg;
  wire fmt_raw_cfg;
  wire mode_static;
  wire mode_dynamic;
  wire mode_single;
  wire single_stack1;
  wire fmt_raw;
  wire allow0;
  wire allow1;
  wire restrict0;
  wire restrict1;
  wire [MODE_W-1:0] mode_next;
  wire allow0_next;
  wire allow1_next;
  wire restrict0_next;
  wire restrict1_next;
  wire [SLOTS-1:0] slot_payload;
  wire [SLOTS-1:0] slot_stack;
  wire [SLOTS-1:0] slot_grant;
  wire [SLOTS*FIRST_W-1:0] first_of_slot;
  reg [FIRST_W-1:0] first_of_word;
  integer word_slot;
  wire [FIRST_W-1:0] first_next;
  wire nop_issue;
  reg [KINDS-1:0] first_none_reg;
  reg [KINDS-1:0] first_stack0_reg;
  reg [KINDS-1:0] first_stack1_reg;
  wire [COUNTS-1:0] place_pop0;
  wire [COUNTS-1:0] place_pop1;
  wire chain_payload;
  wire chain_stack;
  wire chain_grant;
  wire [LANES-1:0] take0;
  wire [LANES-1:0] take1;
  wire send_ok;
  wire port_change;
  wire payload_ready;
  wire window_ok;
  wire may_issue;
  wire issue_gate;
  wire issue_payload;
  wire issue_acknop;
  wire issue_fill;
  wire separator_due;
  wire owed_due;
  wire fill_due;
  wire [CHARGE_W-1:0] word_step;
  wire end_advance;
  wire [COUNT_W-1:0] room_less;
  wire block_cross;
  wire [PHASE_W-1:0] data_phase;
  wire [PHASE_W-1:0] phase_after;
  wire [COUNT_W-1:0] room_after;
  wire group_fits_after;
  wire port_room_after;
  wire near_two;
  wire parity_68b;
  wire block_nop_due;
  wire foreign_charge;
  wire tail_due;
  wire issue_any;
  wire nop_wanted;

  // Decode the negotiated mode into flops
  // The configuration and the parity setting only change while nothing is sent, before the
  // stacks open or while the raw interface is down, so the decode follows them a cycle late and
  // needs no reset.
  assign fmt_68b_cfg = (cfg_fmt == `LK_FMT_68B);
  assign fmt_raw_cfg = (cfg_fmt == `LK_FMT_RAW);
  assign mode_static = (cfg_mux == `LK_MUX_STATIC) && !fmt_raw_cfg;
  assign mode_dynamic = (cfg_mux == `LK_MUX_DYNAMIC) && !fmt_raw_cfg;
  assign mode_single = !mode_static && !mode_dynamic;
  assign single_stack1 = !cfg_stack_en[0];
  assign allow0_next = mode_single ? !single_stack1 : cfg_stack_en[0];
  assign allow1_next = mode_single ? single_stack1 : cfg_stack_en[1];
  assign restrict0_next = mode_static || (mode_dynamic && cfg_partner_limit[0]);
  assign restrict1_next = mode_static || (mode_dynamic && cfg_partner_limit[1]);

  always @* begin
    case (par_tx_n)
      `LK_PAR_N1: begin
        block_data_next = BLOCK_DATA_N1;
        block_size_next = BLOCK_SIZE_N1;
      end
      `LK_PAR_N2: begin
        block_data_next = BLOCK_DATA_N2;
        block_size_next = BLOCK_SIZE_N2;
      end
      default: begin
        block_data_next = BLOCK_DATA_N4;
        block_size_next = BLOCK_SIZE_N4;
      end
    endcase
  end

  always @(posedge clk) begin
    fmt_68b_reg    <= fmt_68b_cfg;
    fmt_raw_reg    <= fmt_raw_cfg;
    allow0_reg     <= allow0_next;
    allow1_reg     <= allow1_next;
    restrict0_reg  <= restrict0_next;
    restrict1_reg  <= restrict1_next;
    parity_reg     <= par_tx_en && !fmt_raw_cfg;
    parity_68b_reg <= par_tx_en && fmt_68b_cfg;
    block_data_reg <= block_data_next;
    block_size_reg <= block_size_next;
  end

  assign fmt_68b = fmt_68b_reg;
  assign fmt_raw = fmt_raw_reg;
  assign allow0 = allow0_reg;
  assign allow1 = allow1_reg;
  assign restrict0 = restrict0_reg;
  assign restrict1 = restrict1_reg;
  assign parity_68b = parity_68b_reg;

  // Decode the mode into a one-hot
  // The placement table ORs its constants by the mode one-hot.
  assign mode_next = {restrict1_next, restrict0_next, allow1_next, allow0_next, fmt_68b_cfg};

  always @(posedge clk) begin
    mode_onehot_reg <= {{(MODES - 1) {1'b0}}, 1'b1} << mode_next;
  end

  // Decide the first slot for every kind of head counts
  // Kind k has lanes of stack 0 when bit 0 is set and of stack 1 when bit 1 is set. A stack that
  // is limited and had the last slot is passed over, and when both may go, the one that did not
  // have the last grant goes. The decision is registered, so the placement table and the T1 data
  // behind it start from flops. The slot state that it needs comes from the placement, which the
  // head counts pick late in the cycle, so it is made for every state that the cycle can leave,
  // and the issue picks one last. A NOP word clears the payload flag, and the state of the last
  // unit returns while the raw interface is down.
  assign nop_issue = may_issue && nop_wanted;
  assign slot_payload[SLOT_NOP] = 1'b0;
  assign slot_stack[SLOT_NOP] = prev_stack_reg;
  assign slot_grant[SLOT_NOP] = grant_stack_reg;
  assign slot_payload[SLOT_KEPT] = raw_active ? prev_payload_reg : unit_payload_reg;
  assign slot_stack[SLOT_KEPT] = raw_active ? prev_stack_reg : unit_stack_reg;
  assign slot_grant[SLOT_KEPT] = grant_stack_reg;

  genvar slot;
  genvar kind;
  generate
    for (slot = 0; slot < WORD_SLOTS; slot = slot + 1) begin : g_word_slot
      localparam [2:0] STATE = slot;

      assign slot_payload[slot] = STATE[2];
      assign slot_stack[slot]   = STATE[1];
      assign slot_grant[slot]   = STATE[0];
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
        wire eligible0;
        wire eligible1;
        wire pick1;

        assign eligible0 = (kind % 2 == 1) && allow0_next &&
            !(restrict0_next && slot_payload[slot] && !slot_stack[slot]);
        assign eligible1 = (kind >= 2) && allow1_next &&
            !(restrict1_next && slot_payload[slot] && slot_stack[slot]);
        assign pick1 = eligible1 && (!eligible0 || !slot_grant[slot]);
        assign first_of_slot[slot*FIRST_W+kind] = !eligible0 && !eligible1;
        assign first_of_slot[slot*FIRST_W+KINDS+kind] = eligible0 && !pick1;
        assign first_of_slot[slot*FIRST_W+2*KINDS+kind] = pick1;
      end
    end
  endgenerate

  always @* begin
    first_of_word = {FIRST_W{1'b0}};
    for (word_slot = 0; word_slot < WORD_SLOTS; word_slot = word_slot + 1) begin
      if ({chain_payload, chain_stack, chain_grant} == word_slot[2:0]) begin
        first_of_word = first_of_slot[word_slot*FIRST_W+:FIRST_W];
      end
    end
  end

  assign first_next = rst ? first_of_slot[SLOT_RESET*FIRST_W+:FIRST_W] :
      (issue_payload ? first_of_word : (nop_issue ? first_of_slot[SLOT_NOP*FIRST_W+:FIRST_W] :
      first_of_slot[SLOT_KEPT*FIRST_W+:FIRST_W]));

  always @(posedge clk) begin
    first_none_reg   <= first_next[KINDS-1:0];
    first_stack0_reg <= first_next[KINDS+:KINDS];
    first_stack1_reg <= first_next[2*KINDS+:KINDS];
  end

  // Gate the selects of the data slices
  assign send_ok = tx_may_send && !replay_busy && !replay_busy_prev_reg;
  assign port_change = (|stack_flush) || (|(open_prev_reg & ~stack_tx_open)) ||
      (|(drain_prev_reg & ~stack_tx_drain));
  assign payload_gate = send_ok && window_ok && credit_ok && group_fits_reg && !port_change;

  // Place every pair of head counts from registered state
  // The head counts of an empty queue follow the flit port's valid late in the cycle, so every
  // outcome is placed ahead of them and the counts only pick one. The data slices pick their own
  // selects from the same table.
  lk_txarb_place #(
      .MODULES(MODULES)
  ) u_place (
      .mode_onehot  (mode_onehot_reg),
      .first_none   (first_none_reg),
      .first_stack0 (first_stack0_reg),
      .first_stack1 (first_stack1_reg),
      .head_onehot0 (head_onehot0),
      .head_onehot1 (head_onehot1),
      .select_table (select_table),
      .take0        (take0),
      .take1        (take1),
      .pop0         (place_pop0),
      .pop1         (place_pop1),
      .chain_payload(chain_payload),
      .chain_stack  (chain_stack),
      .chain_grant  (chain_grant),
      .payload_ready(payload_ready)
  );

  // Pick the word to issue
  assign window_ok = fmt_raw || (t1_payload_reg ? (win_used < WIN_LAST) : (win_used < WIN_FULL));
  assign may_issue = !hold && send_ok;
  assign issue_gate = may_issue && window_ok && credit_ok && group_fits_reg && !port_change;
  assign issue_payload = issue_gate && payload_ready;

  // Separate a flit that only the adjacency rule holds back
  // In 256-byte formats a blocked stack needs one NOP slot before it can go again, so a FILL word
  // is issued for it. A 68B group places its own FILL lanes instead, and so does a unit of two
  // modules, whose second slot follows a NOP slot in the first.
  generate
    if (MODULES == 1) begin : g_separator
      wire blocked0;
      wire blocked1;

      assign blocked0 = allow0 && (head_count0 != {LANE_COUNT_W{1'b0}}) && restrict0 &&
          prev_payload_reg && !prev_stack_reg;
      assign blocked1 = allow1 && (head_count1 != {LANE_COUNT_W{1'b0}}) && restrict1 &&
          prev_payload_reg && prev_stack_reg;
      assign separator_due = !fmt_68b && (blocked0 || blocked1) && credit_ok;

      // Owe a NOP slot behind a limited stack's slot
      // A lone flit of that stack would otherwise wait a cycle for its separator. The NOP goes in
      // the first cycle in which a payload word could issue, so held and stalled cycles never
      // trigger it and a loaded link loses no slot. A tail that does not end on a beat boundary
      // gets its fill NOP from tail_due instead, paid from the reserve.
      assign owed_due = !fmt_68b && !fmt_raw && prev_payload_reg &&
          (prev_stack_reg ? restrict1 : restrict0) && window_ok && credit_ok && group_fits_reg &&
          !port_change && (end_phase_reg == {PHASE_W{1'b0}});
    end else begin : g_no_separator
      wire unused_head_counts = |{head_count0, head_count1, allow0, allow1, restrict0, restrict1};

      assign separator_due = 1'b0;
      assign owed_due = 1'b0;
    end
  endgenerate

  // Keep payload groups clear of parity blocks
  // In 68B format with parity a group placed with a block can need a third beat. With fewer than
  // 17 data chunks left before the block only a NOP group is issued, and below 34 a NOP group
  // goes whenever no payload does, so the stream never rests there. The NOP group carries the
  // block. Meanwhile the flit ports stay closed, so a beat taken later never waits for it.
  assign block_nop_due = !port_room_reg && credit_ok;
  assign port_pause = !port_room_reg;

  // Complete the last word's tail
  // A payload or ACKNOP word whose last byte sits in an unfinished beat gets one FILL word
  // straight behind it, which may use the credit reserve. A word that enters T2 from the replay
  // sequencer ends the rule, because the stream then ends with words the arbiter did not issue,
  // and the gearbox request completes any tail they leave. Both kinds of FILL need fill_ok, so
  // the reserve pays for one word at most and the count never goes below zero.
  assign tail_due = tail_open_reg && (end_phase_reg != {PHASE_W{1'b0}}) && fill_ok;
  assign fill_due = gb_need_fill && !t1_valid_reg && !t2_valid && !t3_valid && fill_ok;

  assign issue_acknop = may_issue && !issue_payload && !fmt_raw && ack_req && !ack_inflight_reg &&
      credit_ok;
  assign issue_fill = may_issue && !issue_payload && !issue_acknop && !fmt_raw &&
      (separator_due || owed_due || tail_due || fill_due || block_nop_due);
  assign nop_wanted = !fmt_raw && ((ack_req && !ack_inflight_reg && credit_ok) ||
      separator_due || owed_due || tail_due || fill_due || block_nop_due);
  assign issue_any = issue_payload || (may_issue && nop_wanted);

  // Pop the lanes that were placed
  // A placement that takes nothing pops nothing, so the pop counts follow the issue gate alone and
  // not the placement's ready, which comes later.
  assign pop_onehot0 = issue_gate ? place_pop0 : POP_NONE;
  assign pop_onehot1 = issue_gate ? place_pop1 : POP_NONE;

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
  // The data slices load the word's data under the same hold, gated by payload_gate, so a NOP
  // word and a cycle that issues nothing leave zero data.
  always @(posedge clk) begin
    if (rst) begin
      t1_valid_reg      <= 1'b0;
      t1_payload_reg    <= 1'b0;
      t1_kind_reg       <= {KIND_BITS{1'b0}};
      t1_stack_reg      <= {LANES{1'b0}};
      t1_unit_stack_reg <= 2'b00;
    end else if (!hold) begin
      t1_valid_reg      <= issue_any;
      t1_payload_reg    <= issue_payload;
      t1_kind_reg       <= word_kind;
      t1_stack_reg      <= word_stack;
      t1_unit_stack_reg <= {issue_payload && (|take1), issue_payload && (|take0)};
    end
  end

  // Track slot adjacency
  // FILL lanes inside a 68B group are part of the group, and a replay resends the group whole
  // with its lane kinds, so the adjacency across them is kept. When the raw interface drops, NOP
  // words issued since the last unit may have been flushed before reaching the link, so
  // adjacency falls back to the last unit's final slot.
  always @(posedge clk) begin
    if (rst) begin
      prev_payload_reg <= 1'b0;
      prev_stack_reg   <= 1'b0;
      grant_stack_reg  <= 1'b1;
      unit_payload_reg <= 1'b0;
      unit_stack_reg   <= 1'b0;
    end else if (issue_payload) begin
      prev_payload_reg <= chain_payload;
      prev_stack_reg   <= chain_stack;
      grant_stack_reg  <= chain_grant;
      unit_payload_reg <= chain_payload;
      unit_stack_reg   <= chain_stack;
    end else if (issue_acknop || issue_fill) begin
      prev_payload_reg <= 1'b0;
    end else if (!raw_active) begin
      prev_payload_reg <= unit_payload_reg;
      prev_stack_reg   <= unit_stack_reg;
    end
  end

  // Note the stack and replay state of the last cycle
  // The placement follows the lane queues' open flags of the last cycle, so no payload word
  // issues in a cycle that closes a stack or flushes a queue. A replayed word is charged in the
  // cycle after the sequencer sends it, always while the replay is still busy, so no word issues
  // in the cycle after a busy one and the stream end never takes two words at once.
  always @(posedge clk) begin
    if (rst) begin
      open_prev_reg        <= 2'b00;
      drain_prev_reg       <= 2'b00;
      replay_busy_prev_reg <= 1'b0;
    end else begin
      open_prev_reg        <= stack_tx_open;
      drain_prev_reg       <= stack_tx_drain;
      replay_busy_prev_reg <= replay_busy;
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

  // Follow the stream end in chunks
  // The end moves by one word when the arbiter issues one, and when a replayed word is charged.
  // No word issues in the cycle of such a charge, so the end is always that of the last word in
  // line and comes from flops. Every word of a format has the same size. The flush restarts the
  // stream at zero, because no word issues while the raw interface is down.
  assign word_step = fmt_68b ? GROUP_CHUNKS : FLIT_CHUNKS;
  assign foreign_charge = charge_valid && !t1_moved_reg;
  assign end_advance = (issue_gate && payload_ready) || (may_issue && nop_wanted) || foreign_charge;

  // Place the parity block that the next word reaches
  // end_room_reg counts the data chunks left before the next block and is zero when the block is
  // owed. The block then goes in front of the next word, or inside it where the word passes the
  // boundary, so the phase takes the block and the word together.
  assign room_less = end_room_reg - {{(COUNT_W - CHARGE_W) {1'b0}}, word_step};
  assign block_cross = parity_reg && (end_room_reg < {{(COUNT_W - CHARGE_W) {1'b0}}, word_step});
  assign room_after = block_cross ? (room_less + block_data_reg) : room_less;
  assign data_phase = end_phase_reg + word_step[PHASE_W-1:0];
  assign phase_after = block_cross ? (data_phase + block_size_reg) : data_phase;

  // Note the room before the next block
  // In 68B format with parity a payload group needs 17 data chunks before the block, and the
  // flit port closes while fewer than 34 are left. A group that passes a block leaves nearly a
  // whole block behind it, and one that does not leaves 17 chunks less than were left before it,
  // so the room before the group is compared, which keeps the subtraction out of the compare.
  assign group_fits_after = !parity_68b || block_cross || (end_room_reg >= GROUP_ROOM_BEFORE);
  assign port_room_after = !parity_68b || block_cross || (end_room_reg >= PORT_ROOM_BEFORE);

  always @(posedge clk) begin
    if (rst || !raw_active) begin
      end_phase_reg  <= {PHASE_W{1'b0}};
      end_room_reg   <= block_data_next;
      group_fits_reg <= 1'b1;
      port_room_reg  <= 1'b1;
    end else if (end_advance) begin
      end_phase_reg  <= phase_after;
      end_room_reg   <= room_after;
      group_fits_reg <= group_fits_after;
      port_room_reg  <= port_room_after;
    end
  end

  // Tell the replay sequencer whether one more word leaves the stream near a block
  // A replay that ends within 34 chunks of a block goes on with NOP words until the stream is past
  // the block, because the arbiter takes over two cycles later and the stream must not rest there.
  // While the replay runs the arbiter issues nothing, so the stream end in the registers lacks at
  // most the replayed word charged in this cycle, and the answer looks one or two words past it.
  // The room one word past the end is already at hand. Two words past it the stream is near the
  // block when one word leaves 17 to 50 chunks, since a word that starts fewer than 17 chunks
  // before the block takes it and leaves a whole block's room behind. Only registers feed it.
  assign near_two = parity_68b && group_fits_after && !block_cross &&
      (end_room_reg < ONE_PAST_ROOM_BEFORE);
  assign trail_near = foreign_charge ? near_two : !port_room_after;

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

  // Tell the credit counter what is on the way
  // A word is assumed to enter T2 next cycle whenever T1 or a replay could supply one, so the
  // registered credit_ok never admits two words on one credit. The replay sequencer sends on
  // credit_ok, and on fill_ok only for the word behind a replayed unit.
  assign t1_valid_next = hold ? t1_valid_reg : issue_any;

  // Tell the counter whether the next word ends on a beat boundary
  // It counts only while nothing is on the way, and then the stream end does not move before the
  // next word, whether the arbiter or the replay sequencer sends it.
  assign word_aligned = raw_active && (phase_after == {PHASE_W{1'b0}});
  assign word_to_t2 = !hold && (t1_valid_reg || (replay_busy && (credit_ok || (fill_ok &&
      replay_tail))));

  assign t1_valid = t1_valid_reg;
  assign t1_kind = t1_kind_reg;
  assign t1_stack = t1_stack_reg;
  assign t1_unit_stack = t1_unit_stack_reg;

  // Report a stack's queue empty only once T1 holds no unit of it
  // The retry unit flags a stack's unit as unacknowledged in the cycle after it leaves T1, so the
  // two flags together never show a stack idle while one of its units is on the way.
  assign stack_queue_empty = queue_empty & ~t1_unit_stack_reg;

endmodule
