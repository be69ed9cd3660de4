// Transmit retry

module lk_txretry (
    clk,
    rst,
    t1_valid,
    t1_data,
    t1_kind,
    t1_stack,
    t1_sep,
    t1_unit_stack,
    hold,
    cfg_fmt,
    cfg_retry,
    raw_active,
    tx_may_send,
    raw_reset_seen,
    credit_ok,
    fill_ok,
    trail_near,
    rx_ack_valid,
    rx_ack_num,
    rx_ack_nak,
    replay_threshold,
    t2_valid,
    t2_data,
    t2_kind,
    t2_stack,
    t2_unit,
    t2_seq,
    t2_explicit,
    t2_crc_part,
    win_used,
    replay_busy,
    replay_tail,
    charge_valid,
    charge_chunks,
    stack_unacked,
    retrain_req,
    ev_replay,
    ce_replay_timeout,
    ce_replay_roll,
    ue_ack_window
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam PART_W = `LK_CHUNKS * 32;
  localparam SEQ_W = `LK_SEQ_W;
  localparam WIN_W = `LK_WIN_W;
  localparam AW = `LK_RAM_AW;
  localparam DEPTH = `LK_WIN_UNITS;
  localparam TIMER_W = `LK_TIMER_W;
  localparam COUNT_W = `LK_REPLAY_CNT_W;
  localparam CHARGE_W = 5;

  // Tag fields of a replay entry
  localparam TAG_KIND_LSB = 0;
  localparam TAG_STACK_LSB = KIND_BITS;
  localparam TAG_SEP = KIND_BITS + LANES;
  localparam TAG_W = KIND_BITS + LANES + 1;

  localparam [CHARGE_W-1:0] FLIT_CHUNKS = `LK_CHUNKS;
  localparam [CHARGE_W-1:0] GROUP_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam [TIMER_W-1:0] TIMER_MAX = `LK_TIMER_MAX;
  localparam [COUNT_W-1:0] COUNT_LAST = {COUNT_W{1'b1}};

  // Replay phases
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_IDLE = 2'd0;
  localparam [PHASE_W-1:0] PH_WAIT = 2'd1;
  localparam [PHASE_W-1:0] PH_LEAD = 2'd2;
  localparam [PHASE_W-1:0] PH_UNIT = 2'd3;

  input wire clk;
  input wire rst;
  input wire t1_valid;
  input wire [`LK_DATA_W-1:0] t1_data;
  input wire [KIND_BITS-1:0] t1_kind;
  input wire [LANES-1:0] t1_stack;
  input wire t1_sep;
  input wire [1:0] t1_unit_stack;
  input wire hold;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire cfg_retry;
  input wire raw_active;
  input wire tx_may_send;
  input wire raw_reset_seen;
  input wire credit_ok;
  input wire fill_ok;
  input wire trail_near;
  input wire rx_ack_valid;
  input wire [SEQ_W-1:0] rx_ack_num;
  input wire rx_ack_nak;
  input wire [TIMER_W-1:0] replay_threshold;
  output wire t2_valid;
  output wire [`LK_DATA_W-1:0] t2_data;
  output wire [KIND_BITS-1:0] t2_kind;
  output wire [LANES-1:0] t2_stack;
  output wire t2_unit;
  output wire [SEQ_W-1:0] t2_seq;
  output wire t2_explicit;
  output wire [PART_W-1:0] t2_crc_part;
  output wire [WIN_W-1:0] win_used;
  output wire replay_busy;
  output wire replay_tail;
  output wire charge_valid;
  output wire [CHARGE_W-1:0] charge_chunks;
  output wire [1:0] stack_unacked;
  output wire retrain_req;
  output wire ev_replay;
  output wire ce_replay_timeout;
  output wire ce_replay_roll;
  output wire ue_ack_window;

  // Window
  reg [SEQ_W-1:0] next_seq_reg;
  reg [SEQ_W-1:0] una_reg;
  reg [SEQ_W-1:0] acked_reg;
  reg [WIN_W-1:0] win_used_reg;

  // Replay sequencer
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg [SEQ_W-1:0] rp_ptr_reg;
  reg [SEQ_W-1:0] rp_ptr_next;
  reg [SEQ_W-1:0] seq_ptr_next;
  reg rp_first_reg;
  reg rp_first_next;
  reg rp_sep_sent_reg;
  reg rp_sep_sent_next;
  reg rp_tail_reg;
  reg explicit_reg;
  reg explicit_next;
  reg replay_busy_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg [COUNT_W-1:0] count_reg;

  // Per-stack newest unit
  reg [1:0] stack_seen_reg;
  reg [SEQ_W-1:0] stack_last_reg[0:1];

  // Entry tags
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];

  // T2 register
  reg t2_valid_reg;
  reg [`LK_DATA_W-1:0] t2_data_reg;
  reg [KIND_BITS-1:0] t2_kind_reg;
  reg [LANES-1:0] t2_stack_reg;
  reg t2_unit_reg;
  reg [SEQ_W-1:0] t2_seq_reg;
  reg t2_explicit_reg;
  reg [PART_W-1:0] t2_crc_part_reg;

  // Event pulses
  reg charge_valid_reg;
  reg [CHARGE_W-1:0] charge_chunks_reg;
  reg retrain_req_reg;
  reg ev_replay_reg;
  reg ce_replay_timeout_reg;
  reg ce_replay_roll_reg;
  reg ue_ack_window_reg;

  wire retry_on;
  wire fmt_68b;
  wire t1_is_unit;
  wire take;
  wire take_unit;
  wire store_only;
  wire seq_go;
  wire seq_fill_go;
  wire seq_nop_go;
  reg [SEQ_W-1:0] ptr_off_reg;
  reg [SEQ_W-1:0] ptr_off_next;
  wire ptr_behind;
  wire ptr_at_end;
  wire [TAG_W-1:0] ptr_tag;
  wire emit_lead;
  wire emit_trail;
  wire emit_sep;
  wire emit_fill;
  wire emit_unit;
  wire do_skip;
  wire emit_nop;
  wire load_t2;
  wire [SEQ_W-1:0] ack_off;
  wire ack_in_window;
  wire ack_ok;
  wire progress;
  wire [WIN_W-1:0] freed;
  wire [WIN_W-1:0] win_kept;
  wire [WIN_W-1:0] win_grown;
  wire [WIN_W-1:0] win_used_next;
  wire [WIN_W-1:0] win_end;
  wire win_zero_kept;
  wire win_empty_next;
  wire [SEQ_W-1:0] nak_from;
  wire [SEQ_W-1:0] una_next;
  wire nak_ok;
  wire nak_repeat;
  wire nak_replay;
  wire nak_empty;
  wire nak_defer;
  wire nak_late;
  reg nak_late_reg;
  wire timer_fire;
  wire replay_req;
  wire [COUNT_W-1:0] count_base;
  wire rollover;
  wire replay_start;
  wire [SEQ_W-1:0] replay_from;
  wire resume;
  wire resume_replay;
  wire [`LK_DATA_W-1:0] ram_rdata;
  wire ram_we;
  wire ram_rd;
  wire ram_ce;
  wire [AW-1:0] ram_addr;
  wire [`LK_DATA_W-1:0] sel_data;
  wire [PART_W-1:0] sel_crc_part;
  wire [1:0] t1_stack_hit;

  integer entry;
  integer stack;

  assign retry_on = cfg_retry && (cfg_fmt != `LK_FMT_RAW);
  assign fmt_68b = cfg_fmt == `LK_FMT_68B;

  // Classify the T1 word
  // The arbiter registers which stacks the word carries, which keeps the lane kinds out of the
  // window count.
  assign t1_is_unit = |t1_unit_stack;
  assign t1_stack_hit = t1_unit_stack;

  // Take the T1 word whenever hold is low
  // The arbiter drops its word then, so a word issued just before a replay
  // starts or the link drops is numbered and stored here. One that arrives
  // while the link is down is only stored, and the replay after the retrain
  // sends it.
  assign take = t1_valid && !hold;
  assign take_unit = take && retry_on && t1_is_unit;
  assign store_only = !raw_active;

  // Locate the replay pointer in the window
  // The offset is registered from the next pointers, which keeps the subtraction out of the
  // NOP decision that gates every bit of T2.
  assign ptr_behind = ptr_off_reg > {1'b0, win_used_reg};
  assign ptr_at_end = ptr_off_reg == {1'b0, win_used_reg};
  assign ptr_tag = tag_reg[rp_ptr_reg[AW-1:0]];

  // Pick the sequencer's word for this cycle
  // A replayed unit may end inside a beat, and without credit its tail would wait. The word after
  // a unit may therefore use the credit reserve, and when it is not a NOP anyway a FILL NOP goes
  // in its place. The next unit again needs credit_ok, which keeps the reserve.
  // A cycle that moves a pointer left behind by acks to the oldest unit has no unit to send, so a
  // FILL NOP goes in it. The stream then never waits behind a replayed unit's open tail, and it
  // never rests near a parity block in 68B format, where the acks of back-to-back groups can
  // leave the pointer behind in several cycles in a row.
  assign seq_go = retry_on && !hold && !take && credit_ok && tx_may_send;
  assign seq_fill_go = retry_on && !hold && !take && !credit_ok && fill_ok && tx_may_send &&
      rp_tail_reg;
  assign seq_nop_go = seq_go || seq_fill_go;
  assign emit_lead = seq_nop_go && (phase_reg == PH_LEAD);
  assign do_skip = seq_go && (phase_reg == PH_UNIT) && ptr_behind;
  assign emit_trail = seq_nop_go && (phase_reg == PH_UNIT) && !ptr_behind && ptr_at_end;
  assign emit_sep = seq_nop_go && (phase_reg == PH_UNIT) && !ptr_behind && !ptr_at_end &&
      ptr_tag[TAG_SEP] && !rp_first_reg && !rp_sep_sent_reg;
  assign emit_fill = seq_fill_go && (phase_reg == PH_UNIT) && !emit_trail && !emit_sep;
  assign emit_unit = seq_go && (phase_reg == PH_UNIT) && !ptr_behind && !ptr_at_end && !emit_sep;
  assign emit_nop = emit_lead || emit_trail || emit_sep || emit_fill || do_skip;
  assign load_t2 = raw_active && ((take && !store_only) || emit_nop || emit_unit);

  // Check the partner's ack against the window
  assign ack_off = rx_ack_num - acked_reg;
  assign ack_in_window = ack_off <= {1'b0, win_used_reg};
  assign ack_ok = rx_ack_valid && retry_on && ack_in_window;
  assign progress = ack_ok && (ack_off != {SEQ_W{1'b0}});
  assign freed = progress ? ack_off[WIN_W-1:0] : {WIN_W{1'b0}};

  // Count the window with and without a new unit, and pick one with the late unit flag
  assign win_kept = win_used_reg - freed;
  assign win_grown = win_used_reg + 1'b1 - freed;
  assign win_used_next = take_unit ? win_grown : win_kept;

  // Test the next count for zero
  // An ack empties the window when it names the last unit, which is compared against a sum of
  // registers to keep the subtraction of the freed units out of the replay start. A new unit
  // always leaves the window in use, since an ack in the window never names it, so the late unit
  // flag of T1 enters only at the last gate.
  assign win_end = acked_reg[WIN_W-1:0] + win_used_reg;
  assign win_zero_kept = progress ? (rx_ack_num[WIN_W-1:0] == win_end) :
      (win_used_reg == {WIN_W{1'b0}});
  assign win_empty_next = !take_unit && win_zero_kept;

  assign una_next = progress ? nak_from : una_reg;

  // Decide on a NAK
  // A NAK whose replay is already under way at that unit, with an explicit
  // number still to come, would only resend the same words. Two headers can
  // carry one NAK, so the repeat is ignored.
  assign nak_from = rx_ack_num + 1'b1;
  assign nak_ok = ack_ok && rx_ack_nak && raw_active && (phase_reg != PH_WAIT);
  assign nak_repeat = ((phase_reg == PH_LEAD) || (phase_reg == PH_UNIT)) &&
      (rp_ptr_reg == nak_from) && explicit_reg;
  assign nak_replay = nak_ok && !nak_repeat && !win_zero_kept;
  assign nak_empty = nak_ok && win_zero_kept;

  // Defer a NAK that only the unit taken in the same cycle keeps from being empty
  // The unit flag of T1 arrives too late for the replay start, so that replay
  // starts one cycle later, from the oldest unacknowledged unit. A newer NAK in
  // that cycle decides alone.
  assign nak_defer = nak_ok && !nak_repeat && win_zero_kept && take_unit;
  assign nak_late = nak_late_reg && raw_active && (phase_reg != PH_WAIT) && !nak_ok &&
      !win_zero_kept;

  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      nak_late_reg <= 1'b0;
    end else begin
      nak_late_reg <= nak_defer;
    end
  end

  // Expire the replay timer
  assign timer_fire = retry_on && tx_may_send && (phase_reg != PH_WAIT) &&
      (win_used_reg != {WIN_W{1'b0}}) && (timer_reg >= replay_threshold) && !progress && !nak_ok;

  // Count replays; the start that wraps the count asks for a retrain instead
  assign replay_req = nak_replay || nak_late || timer_fire;
  assign count_base = progress ? {COUNT_W{1'b0}} : count_reg;
  assign rollover = replay_req && (count_base == COUNT_LAST);
  assign replay_start = replay_req && !rollover;
  assign replay_from = nak_replay ? nak_from : una_reg;

  // Resume after a retrain once the transmitter may send
  assign resume = retry_on && (phase_reg == PH_WAIT) && tx_may_send;
  assign resume_replay = resume && !win_empty_next;

  // Step the replay sequencer
  // The pointer the sequencer alone would take also addresses the RAM, which
  // keeps the ack checks out of the address path.
  always @* begin
    seq_ptr_next = rp_ptr_reg;
    if (emit_unit) begin
      seq_ptr_next = rp_ptr_reg + 1'b1;
    end
    if (do_skip) begin
      seq_ptr_next = una_reg;
    end
  end

  always @* begin
    phase_next = phase_reg;
    rp_ptr_next = seq_ptr_next;
    rp_first_next = rp_first_reg;
    rp_sep_sent_next = rp_sep_sent_reg;

    if (emit_lead) begin
      phase_next = PH_UNIT;
    end
    // In 68B format with parity the trailing NOP repeats while one more word would still leave
    // the stream within 34 chunks of a block, so the arbiter takes over past the block.
    if (emit_trail && !trail_near) begin
      phase_next = PH_IDLE;
    end
    if (emit_sep || emit_fill || do_skip) begin
      rp_sep_sent_next = 1'b1;
    end
    if (emit_unit) begin
      rp_sep_sent_next = 1'b0;
    end
    if (emit_unit) begin
      rp_first_next = 1'b0;
    end

    if (replay_start) begin
      phase_next = PH_LEAD;
      rp_ptr_next = replay_from;
      rp_first_next = 1'b1;
      rp_sep_sent_next = 1'b0;
    end

    if (resume) begin
      phase_next = resume_replay ? PH_LEAD : PH_IDLE;
      rp_ptr_next = una_next;
      rp_first_next = 1'b1;
      rp_sep_sent_next = 1'b0;
    end

    if (!raw_active) begin
      phase_next = PH_WAIT;
    end
    if (!retry_on) begin
      phase_next = PH_IDLE;
    end
  end

  // Alternate explicit numbers and acks
  // Every restart of the numbering sends an explicit number first: a replay,
  // its leading NOP (a unit stored ahead of the replay may have used the
  // flag), a skip over acknowledged units, and the first unit after Active.
  always @* begin
    explicit_next = explicit_reg;
    if (load_t2 && ((take && t1_is_unit) || emit_unit)) begin
      explicit_next = !explicit_reg;
    end
    if (emit_lead || do_skip || replay_start || resume || nak_empty || !raw_active) begin
      explicit_next = 1'b1;
    end
  end

  // Update the window
  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      next_seq_reg <= {SEQ_W{1'b0}};
      una_reg      <= {SEQ_W{1'b0}};
      acked_reg    <= {SEQ_W{1'b1}};
      win_used_reg <= {WIN_W{1'b0}};
    end else begin
      if (take_unit) begin
        next_seq_reg <= next_seq_reg + 1'b1;
      end
      if (progress) begin
        una_reg   <= nak_from;
        acked_reg <= rx_ack_num;
      end
      win_used_reg <= win_used_next;
    end
  end

  // Note a unit at the stream end
  // A new unit counts as well as a replayed one. A replay that starts behind a new unit with
  // only the reserve left sends its leading NOP from the reserve, because the arbiter is stopped
  // and the unit's tail would otherwise wait.
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      rp_tail_reg <= 1'b0;
    end else if (!hold && load_t2) begin
      rp_tail_reg <= emit_unit || take_unit;
    end
  end

  // Keep the replay pointer's offset from the oldest unit
  // Every offset the sequencer step and the ack check can give is formed from registers and the
  // ack number, and the late decisions only pick one. A replay from the NAKed point or a resume
  // starts at the oldest unit, so its offset is zero. The acked number is always one behind the
  // oldest unit.
  wire [SEQ_W-1:0] ptr_off_step = ptr_off_reg + 1'b1;
  wire [SEQ_W-1:0] ptr_off_moved = rp_ptr_reg - nak_from;
  wire [SEQ_W-1:0] ptr_off_moved_step = rp_ptr_reg - rx_ack_num;
  wire [SEQ_W-1:0] una_off_moved = una_reg - nak_from;
  reg  [SEQ_W-1:0] seq_off_kept;
  reg  [SEQ_W-1:0] seq_off_moved;

  always @* begin
    if (do_skip) begin
      seq_off_kept  = {SEQ_W{1'b0}};
      seq_off_moved = una_off_moved;
    end else if (emit_unit) begin
      seq_off_kept  = ptr_off_step;
      seq_off_moved = ptr_off_moved_step;
    end else begin
      seq_off_kept  = ptr_off_reg;
      seq_off_moved = ptr_off_moved;
    end
  end

  always @* begin
    if (resume || (replay_start && nak_replay)) begin
      ptr_off_next = {SEQ_W{1'b0}};
    end else if (replay_start) begin
      ptr_off_next = progress ? una_off_moved : {SEQ_W{1'b0}};
    end else begin
      ptr_off_next = progress ? seq_off_moved : seq_off_kept;
    end
  end

  always @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      ptr_off_reg <= {SEQ_W{1'b0}};
    end else if (!retry_on) begin
      ptr_off_reg <= rp_ptr_next;
    end else begin
      ptr_off_reg <= ptr_off_next;
    end
  end

  // Register the sequencer
  always @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      phase_reg       <= PH_IDLE;
      rp_ptr_reg      <= {SEQ_W{1'b0}};
      rp_first_reg    <= 1'b1;
      rp_sep_sent_reg <= 1'b0;
      explicit_reg    <= 1'b1;
      replay_busy_reg <= 1'b0;
    end else begin
      phase_reg       <= phase_next;
      rp_ptr_reg      <= rp_ptr_next;
      rp_first_reg    <= rp_first_next;
      rp_sep_sent_reg <= rp_sep_sent_next;
      explicit_reg    <= explicit_next;
      replay_busy_reg <= phase_next != PH_IDLE;
    end
  end

  // Run the replay timer and count
  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      timer_reg <= {TIMER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (progress || replay_req || resume) begin
        timer_reg <= {TIMER_W{1'b0}};
      end else if (tx_may_send && (win_used_reg != {WIN_W{1'b0}}) && (timer_reg != TIMER_MAX)) begin
        timer_reg <= timer_reg + 1'b1;
      end

      if (resume) begin
        count_reg <= {COUNT_W{1'b0}};
      end else if (replay_req) begin
        count_reg <= count_base + 1'b1;
      end else begin
        count_reg <= count_base;
      end
    end
  end

  // Track the newest unit of each stack
  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      stack_seen_reg <= 2'b00;
    end else if (take_unit) begin
      stack_seen_reg <= stack_seen_reg | t1_stack_hit;
    end
  end

  always @(posedge clk) begin
    for (stack = 0; stack < 2; stack = stack + 1) begin
      if (take_unit && t1_stack_hit[stack]) begin
        stack_last_reg[stack] <= next_seq_reg;
      end
    end
  end

  // Flag a stack while its newest unit is in the window
  // The flag is registered from the next window, so the state machines that
  // read it see the same value as a decode of this cycle's registers. The
  // offset is taken from the registers, and an ack only removes the units
  // in front of it.
  reg [1:0] stack_unacked_reg;
  wire [SEQ_W-1:0] stack0_off = stack_last_reg[0] - una_reg;
  wire [SEQ_W-1:0] stack1_off = stack_last_reg[1] - una_reg;
  wire [1:0] stack_past_ack = {stack1_off >= ack_off, stack0_off >= ack_off} | {2{!progress}};
  wire [1:0] stack_in_kept = stack_past_ack & {
    stack1_off < {1'b0, win_used_reg}, stack0_off < {1'b0, win_used_reg}
  };
  wire [1:0] stack_in_grown = stack_past_ack & {
    stack1_off <= {1'b0, win_used_reg}, stack0_off <= {1'b0, win_used_reg}
  };

  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      stack_unacked_reg <= 2'b00;
    end else if (take_unit) begin
      stack_unacked_reg <= t1_stack_hit | (stack_seen_reg & stack_in_grown);
    end else begin
      stack_unacked_reg <= stack_seen_reg & stack_in_kept;
    end
  end

  assign stack_unacked = stack_unacked_reg;

  // Note a NOP word in the stream since the last unit
  // The arbiter flags a unit that follows its own NOP words. The sequencer's NOP words count as
  // well, the trailing NOP of a replay included, because a unit first sent behind them had NOP
  // slots between it and the unit before it, and a later replay sends a separator before it.
  // Words reach T2 in stream order, so the flag follows the stream.
  reg t2_nop_seen_reg;

  always @(posedge clk) begin
    if (rst || !raw_active) begin
      t2_nop_seen_reg <= 1'b0;
    end else if (load_t2) begin
      t2_nop_seen_reg <= emit_nop || (take && !t1_is_unit);
    end
  end

  // Store the tags of each new unit
  // The entry of the next number is free unless the window is full, so it
  // takes the T1 tags of every cycle and keeps those of the cycle in which the
  // number is used. The write lands one cycle later, which keeps the tag array
  // off the T1 kind bits. A replay reads a unit's tags two cycles after it was
  // taken at the earliest, because a take never meets the replay's unit phase
  // and the leading NOP comes first.
  wire win_full = win_used_reg[WIN_W-1];
  reg tag_we_reg;
  reg [AW-1:0] tag_entry_reg;
  reg [TAG_W-1:0] tag_new_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag_we_reg <= 1'b0;
    end else begin
      tag_we_reg <= !win_full;
    end
  end

  always @(posedge clk) begin
    tag_entry_reg <= next_seq_reg[AW-1:0];
    tag_new_reg   <= {t1_sep || t2_nop_seen_reg, t1_stack, t1_kind};
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (tag_we_reg && (tag_entry_reg == entry[AW-1:0])) begin
        tag_reg[entry] <= tag_new_reg;
      end
    end
  end

  // Store and read the replay RAM
  // Normal flow writes the new unit. In a replay the read port presents,
  // every cycle, the entry the sequencer will want next, so the data is
  // there again after a hold. The leading NOP's cycle gives the first read,
  // which keeps it clear of a write of a unit stored as the replay starts.
  // The full-window term never holds with a unit taken. It keeps the oldest
  // unit's entry safe and gives the RAM enable its own gate, off the control net.
  assign ram_we = take_unit && !win_full;
  assign ram_rd = retry_on && raw_active && !ram_we &&
      ((phase_reg == PH_LEAD) || (phase_reg == PH_UNIT)) && !emit_trail;
  assign ram_ce = ram_we || ram_rd;
  assign ram_addr = ram_we ? next_seq_reg[AW-1:0] : seq_ptr_next[AW-1:0];

  lk_ram_1p #(
      .DEPTH (DEPTH),
      .WIDTH (`LK_DATA_W),
      .ADDR_W(AW)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(t1_data),
      .rdata(ram_rdata)
  );

  // Select the word for T2 and start its CRC
  // The sequencer's NOP decision comes from the replay pointer late in the
  // cycle, so it clears the word and its CRC part after the CRC instead of
  // steering the data into it. The CRC part of a zero word is zero. Nothing
  // loads under hold, so the T1 valid alone picks the data.
  assign sel_data = t1_valid ? t1_data : ram_rdata;

  lk_crc_s1 #(
      .COVER_RESERVED(0)
  ) u_crc_s1 (
      .data(sel_data),
      .fmt (cfg_fmt),
      .part(sel_crc_part)
  );

  // Load T2
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      t2_valid_reg <= 1'b0;
    end else if (!hold) begin
      t2_valid_reg <= load_t2;
    end
  end

  always @(posedge clk) begin
    if (load_t2) begin
      t2_data_reg     <= sel_data & {`LK_DATA_W{!emit_nop}};
      t2_crc_part_reg <= sel_crc_part & {PART_W{!emit_nop}};
      if (emit_unit) begin
        t2_kind_reg     <= ptr_tag[TAG_KIND_LSB+:KIND_BITS];
        t2_stack_reg    <= ptr_tag[TAG_STACK_LSB+:LANES];
        t2_unit_reg     <= 1'b1;
        t2_seq_reg      <= rp_ptr_reg;
        t2_explicit_reg <= fmt_68b || explicit_reg;
      end else if (emit_nop) begin
        t2_kind_reg     <= {LANES{`LK_KIND_FILL}};
        t2_stack_reg    <= {LANES{1'b0}};
        t2_unit_reg     <= 1'b0;
        t2_seq_reg      <= next_seq_reg;
        t2_explicit_reg <= 1'b0;
      end else begin
        t2_kind_reg     <= t1_kind;
        t2_stack_reg    <= t1_stack;
        t2_unit_reg     <= t1_is_unit;
        t2_seq_reg      <= retry_on ? next_seq_reg : {SEQ_W{1'b0}};
        t2_explicit_reg <= retry_on && t1_is_unit && (fmt_68b || explicit_reg);
      end
    end
  end

  // Report charges and events
  always @(posedge clk) begin
    if (rst) begin
      charge_valid_reg      <= 1'b0;
      charge_chunks_reg     <= FLIT_CHUNKS;
      retrain_req_reg       <= 1'b0;
      ev_replay_reg         <= 1'b0;
      ce_replay_timeout_reg <= 1'b0;
      ce_replay_roll_reg    <= 1'b0;
      ue_ack_window_reg     <= 1'b0;
    end else begin
      charge_valid_reg      <= load_t2;
      charge_chunks_reg     <= fmt_68b ? GROUP_CHUNKS : FLIT_CHUNKS;
      retrain_req_reg       <= rollover;
      ev_replay_reg         <= replay_start || resume_replay;
      ce_replay_timeout_reg <= timer_fire;
      ce_replay_roll_reg    <= rollover;
      ue_ack_window_reg     <= rx_ack_valid && retry_on && !ack_in_window;
    end
  end

  assign t2_valid = t2_valid_reg;
  assign t2_data = t2_data_reg;
  assign t2_kind = t2_kind_reg;
  assign t2_stack = t2_stack_reg;
  assign t2_unit = t2_unit_reg;
  assign t2_seq = t2_seq_reg;
  assign t2_explicit = t2_explicit_reg;
  assign t2_crc_part = t2_crc_part_reg;
  assign win_used = win_used_reg;
  assign replay_busy = replay_busy_reg;
  assign replay_tail = rp_tail_reg;
  assign charge_valid = charge_valid_reg;
  assign charge_chunks = charge_chunks_reg;
  assign retrain_req = retrain_req_reg;
  assign ev_replay = ev_replay_reg;
  assign ce_replay_timeout = ce_replay_timeout_reg;
  assign ce_replay_roll = ce_replay_roll_reg;
  assign ue_ack_window = ue_ack_window_reg;

endmodule
