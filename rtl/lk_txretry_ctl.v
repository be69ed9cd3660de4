// Transmit retry control

module lk_txretry_ctl #(
    parameter MODULES = 1
) (
    clk,
    rst,
    t1_valid,
    t1_kind,
    t1_stack,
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
    t2_kind,
    t2_stack,
    t2_unit,
    t2_seq,
    t2_explicit,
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
    ue_ack_window,
    fmt,
    unit_phase,
    load_t2,
    emit_nop,
    retry_on_load,
    next_seq_load,
    una_load,
    rp_ptr_load,
    ram_room,
    read_on,
    seq_unit_ready,
    seq_skip_ready,
    seq_trail_ready
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam KIND_BITS = LANES * `LK_KIND_W;
  localparam SEQ_W = `LK_SEQ_W;
  localparam WIN_W = `LK_WIN_W;
  localparam AW = `LK_RAM_AW;
  localparam DEPTH = `LK_WIN_UNITS;
  localparam TIMER_W = `LK_TIMER_W;
  localparam COUNT_W = `LK_REPLAY_CNT_W;
  localparam CHARGE_W = (MODULES > 1) ? 6 : 5;

  // Tag fields of a replay entry
  localparam TAG_KIND_LSB = 0;
  localparam TAG_STACK_LSB = KIND_BITS;
  localparam TAG_SEP = KIND_BITS + LANES;
  localparam TAG_W = KIND_BITS + LANES + 1;

  localparam FLIT_CHUNK_COUNT = `LK_CHUNKS * MODULES;
  localparam GROUP_CHUNK_COUNT = `LK_68B_GROUP_CHUNKS * MODULES;
  localparam [CHARGE_W-1:0] FLIT_CHUNKS = FLIT_CHUNK_COUNT[CHARGE_W-1:0];
  localparam [CHARGE_W-1:0] GROUP_CHUNKS = GROUP_CHUNK_COUNT[CHARGE_W-1:0];
  localparam [TIMER_W-1:0] TIMER_MAX = `LK_TIMER_MAX;

  // Number every unit of two modules explicitly
  // Module 0's header carries the number and module 1's the ack, so the alternation of one
  // module does not apply.
  localparam ALL_EXPLICIT = (MODULES > 1) ? 1'b1 : 1'b0;

  // Replay phases
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_IDLE = 2'd0;
  localparam [PHASE_W-1:0] PH_WAIT = 2'd1;
  localparam [PHASE_W-1:0] PH_LEAD = 2'd2;
  localparam [PHASE_W-1:0] PH_UNIT = 2'd3;

  input wire clk;
  input wire rst;
  input wire t1_valid;
  input wire [KIND_BITS-1:0] t1_kind;
  input wire [LANES-1:0] t1_stack;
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
  output wire [KIND_BITS-1:0] t2_kind;
  output wire [LANES-1:0] t2_stack;
  output wire t2_unit;
  output wire [SEQ_W-1:0] t2_seq;
  output wire t2_explicit;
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
  output wire [`LK_FMT_W-1:0] fmt;
  output wire unit_phase;
  output wire load_t2;
  output wire emit_nop;
  output wire retry_on_load;
  output wire [AW-1:0] next_seq_load;
  output wire [AW-1:0] una_load;
  output wire [AW-1:0] rp_ptr_load;
  output wire ram_room;
  output wire read_on;
  output wire seq_unit_ready;
  output wire seq_skip_ready;
  output wire seq_trail_ready;

  // Window
  reg [SEQ_W-1:0] next_seq_reg;
  reg [SEQ_W-1:0] una_reg;
  reg [SEQ_W-1:0] acked_reg;
  reg [WIN_W-1:0] win_used_reg;

  // Replay sequencer
  reg [PHASE_W-1:0] phase_reg;
  wire [PHASE_W-1:0] phase_next;
  reg [SEQ_W-1:0] rp_ptr_reg;
  wire [SEQ_W-1:0] rp_ptr_next;
  reg [SEQ_W-1:0] seq_ptr_idle;
  wire [SEQ_W-1:0] seq_ptr_next;
  reg rp_first_reg;
  wire rp_first_next;
  reg rp_sep_sent_reg;
  wire rp_sep_sent_next;
  reg rp_tail_reg;
  reg explicit_reg;
  wire explicit_next;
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
  reg [KIND_BITS-1:0] t2_kind_reg;
  reg [LANES-1:0] t2_stack_reg;
  reg t2_unit_reg;
  reg [SEQ_W-1:0] t2_seq_reg;
  reg t2_explicit_reg;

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
  wire seq_go_ready;
  wire seq_fill_ready;
  wire seq_nop_ready;
  wire lead_ready;
  wire sep_ready;
  wire fill_ready;
  wire seq_nop_go_idle;
  wire lead_idle;
  wire skip_idle;
  wire trail_idle;
  wire sep_idle;
  wire fill_idle;
  wire unit_idle;
  wire nop_idle;
  wire ptr_wraps;
  wire ptr_from_una;
  wire ptr_to_next;
  wire ptr_behind;
  wire ptr_at_end;
  wire [TAG_W-1:0] ptr_tag;
  wire emit_lead;
  wire emit_trail;
  wire emit_sep;
  wire emit_fill;
  wire emit_unit;
  wire do_skip;
  wire [SEQ_W-1:0] ack_off;
  wire [SEQ_W:0] win_last;
  wire ack_from_acked;
  wire ack_to_last;
  wire ack_in_window;
  wire ack_ok;
  wire progress;
  wire [WIN_W-1:0] win_kept_acked;
  wire [WIN_W-1:0] win_kept;
  wire [WIN_W-1:0] win_grown;
  wire [WIN_W-1:0] win_used_next;
  wire ack_same;
  wire ack_last;
  wire win_zero_kept;
  wire [SEQ_W-1:0] nak_from;
  wire [SEQ_W-1:0] una_next;
  wire nak_ok_moved;
  wire nak_ok_kept;
  wire [SEQ_W-1:0] rp_ptr_back;
  wire nak_repeat;
  wire nak_defer;
  reg nak_late_reg;
  wire timer_due;
  wire timer_fire;
  wire timer_clear;
  wire [COUNT_W-1:0] count_next;
  wire rollover;
  wire number_used;
  wire replay_start;
  wire resume;
  wire resume_replay;
  wire [1:0] t1_stack_hit;

  integer entry;
  integer stack;

  // Compare two sequence numbers in a tree
  // The ack checks start late in the cycle, and a ripple compare of eight bits would take most of
  // the time left, so the greater and equal terms of bit pairs are merged in three levels.
  function at_least;
    input [SEQ_W-1:0] left;
    input [SEQ_W-1:0] right;
    reg [SEQ_W-1:0] greater;
    reg [SEQ_W-1:0] equal;
    integer span;
    integer pos;
    begin
      greater = left & ~right;
      equal   = ~(left ^ right);
      for (span = 1; span < SEQ_W; span = span * 2) begin
        for (pos = 2 * span - 1; pos < SEQ_W; pos = pos + 2 * span) begin
          greater[pos] = greater[pos] || (equal[pos] && greater[pos-span]);
          equal[pos]   = equal[pos] && equal[pos-span];
        end
      end
      at_least = greater[SEQ_W-1] || equal[SEQ_W-1];
    end
  endfunction

  // Register the negotiated configuration
  // The capability exchange sets the format and retry before any stack is active, so no word
  // meets the change. The flops keep the configuration inputs off the sequencer decisions and
  // the CRC selects, and each follows its input a cycle into reset.
  reg [`LK_FMT_W-1:0] fmt_reg;
  reg retry_on_reg;

  always @(posedge clk) begin
    fmt_reg      <= cfg_fmt;
    retry_on_reg <= retry_on_load;
  end

  assign retry_on = retry_on_reg;
  assign fmt_68b = fmt_reg == `LK_FMT_68B;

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

  // Locate the replay pointer in the window
  // The window holds the numbers from the oldest unit up to next_seq, where the pointer ends a
  // replay, and a pointer outside it was left behind by acks. Tree compares of registers place
  // the pointer, so no subtraction comes before the NOP decision that gates every bit of T2.
  assign ptr_wraps = !at_least(next_seq_reg, una_reg);
  assign ptr_from_una = at_least(rp_ptr_reg, una_reg);
  assign ptr_to_next = at_least(next_seq_reg, rp_ptr_reg);
  assign ptr_behind = ptr_wraps ? !(ptr_from_una || ptr_to_next) : !(ptr_from_una && ptr_to_next);
  assign ptr_at_end = rp_ptr_reg == next_seq_reg;
  assign ptr_tag = tag_reg[rp_ptr_reg[AW-1:0]];

  // Pick the sequencer's word for this cycle
  // A replayed unit may end inside a beat, and without credit its tail would wait. The word after
  // a unit may therefore use the credit reserve, and when it is not a NOP anyway a FILL NOP goes
  // in its place. The next unit again needs credit_ok, which keeps the reserve.
  // A cycle that moves a pointer left behind by acks to the oldest unit has no unit to send, so a
  // FILL NOP goes in it. The stream then never waits behind a replayed unit's open tail, and it
  // never rests near a parity block in 68B format, where the acks of back-to-back groups can
  // leave the pointer behind in several cycles in a row.
  // A word from T1 always goes first, and its valid arrives late, so every decision is formed as
  // if T1 were empty and the valid enters only at the last gate.
  // The RAM slices take the choices without hold and add it in their last gate, so every
  // choice is formed here without hold first.
  assign seq_go_ready = retry_on && credit_ok && tx_may_send;
  assign seq_fill_ready = retry_on && !credit_ok && fill_ok && tx_may_send && rp_tail_reg;
  assign seq_nop_ready = seq_go_ready || seq_fill_ready;
  assign lead_ready = seq_nop_ready && (phase_reg == PH_LEAD);
  assign seq_skip_ready = seq_go_ready && (phase_reg == PH_UNIT) && ptr_behind;
  assign seq_trail_ready = seq_nop_ready && (phase_reg == PH_UNIT) && !ptr_behind && ptr_at_end;
  assign sep_ready = seq_nop_ready && (phase_reg == PH_UNIT) && !ptr_behind && !ptr_at_end &&
      ptr_tag[TAG_SEP] && !rp_first_reg && !rp_sep_sent_reg;
  assign fill_ready = seq_fill_ready && (phase_reg == PH_UNIT) && !seq_trail_ready && !sep_ready;
  assign seq_unit_ready = seq_go_ready && (phase_reg == PH_UNIT) && !ptr_behind && !ptr_at_end &&
      !sep_ready;

  assign seq_nop_go_idle = seq_nop_ready && !hold;
  assign lead_idle = lead_ready && !hold;
  assign skip_idle = seq_skip_ready && !hold;
  assign trail_idle = seq_trail_ready && !hold;
  assign sep_idle = sep_ready && !hold;
  assign fill_idle = fill_ready && !hold;
  assign unit_idle = seq_unit_ready && !hold;
  assign nop_idle = lead_idle || trail_idle || sep_idle || fill_idle || skip_idle;

  assign emit_lead = lead_idle && !t1_valid;
  assign do_skip = skip_idle && !t1_valid;
  assign emit_trail = trail_idle && !t1_valid;
  assign emit_sep = sep_idle && !t1_valid;
  assign emit_fill = fill_idle && !t1_valid;
  assign emit_unit = unit_idle && !t1_valid;
  assign emit_nop = nop_idle && !t1_valid;

  // Load T2 whenever the sequencer may send in the lead or unit phase
  // It then sends either a NOP or a unit, so the load, which enables every
  // bit of T2, leaves out the pointer that picks between them.
  assign load_t2 = raw_active && (t1_valid ? !hold :
      (seq_nop_go_idle && ((phase_reg == PH_LEAD) || (phase_reg == PH_UNIT))));

  // Check the partner's ack against the window
  // The window runs from the acked number to the last unit, a sum of registers with a carry where
  // it wraps. Two compares with registers place the ack number, so no subtraction comes before
  // the progress decision, which steers most of the sequencer.
  assign win_last = {1'b0, acked_reg} + {2'b00, win_used_reg};
  assign ack_from_acked = at_least(rx_ack_num, acked_reg);
  assign ack_to_last = at_least(win_last[SEQ_W-1:0], rx_ack_num);
  assign ack_in_window = win_last[SEQ_W] ? (ack_from_acked || ack_to_last) :
      (ack_from_acked && ack_to_last);
  assign ack_ok = rx_ack_valid && retry_on && ack_in_window;
  assign progress = ack_ok && (rx_ack_num != acked_reg);

  // Count the window with and without a new unit, and pick one with the late unit flag
  // An ack leaves the units after it up to the last one. An ack of the acked number leaves them
  // all, so the window count and the acked number take any ack in the window, which keeps them
  // off the progress net.
  assign win_kept_acked = win_last[WIN_W-1:0] - rx_ack_num[WIN_W-1:0];
  assign win_kept = ack_ok ? win_kept_acked : win_used_reg;
  assign win_grown = ack_ok ? win_kept_acked + 1'b1 : win_used_reg + 1'b1;
  assign win_used_next = take_unit ? win_grown : win_kept;

  // Form the replay decisions for either outcome of the ack check
  // Progress needs both window compares and is known last, so the sequencer step is formed
  // once for an ack that moves the window and once for one that does not, and progress picks
  // the step in the last gate. An ack without progress counts only when it names the acked
  // number, which an equality finds early. An ack empties the window when it names the last unit.
  assign ack_same = rx_ack_num == acked_reg;
  assign ack_last = rx_ack_num[WIN_W-1:0] == win_last[WIN_W-1:0];
  assign win_zero_kept = win_used_reg == {WIN_W{1'b0}};
  assign nak_from = rx_ack_num + 1'b1;
  assign nak_ok_moved = rx_ack_nak && raw_active && (phase_reg != PH_WAIT);
  assign nak_ok_kept = rx_ack_valid && retry_on && ack_same && nak_ok_moved;

  // Find a NAK for the unit the replay is about to send
  assign rp_ptr_back = rp_ptr_reg - 1'b1;
  assign nak_repeat = ((phase_reg == PH_LEAD) || (phase_reg == PH_UNIT)) &&
      (rp_ptr_back == rx_ack_num) && (explicit_reg || ALL_EXPLICIT);

  // Note an expired timer and a number taken at T2
  assign timer_due = retry_on && tx_may_send && (phase_reg != PH_WAIT) &&
      (win_used_reg != {WIN_W{1'b0}}) && (timer_reg >= replay_threshold);
  assign number_used = load_t2 && ((take && t1_is_unit) || emit_unit);

  // Resume after a retrain once the transmitter may send
  assign resume = retry_on && (phase_reg == PH_WAIT) && tx_may_send;

  // Step the replay sequencer
  // The pointer the sequencer alone would take also addresses the RAM, which
  // keeps the ack checks out of the address path.
  always @* begin
    seq_ptr_idle = rp_ptr_reg;
    if (unit_idle) begin
      seq_ptr_idle = rp_ptr_reg + 1'b1;
    end
    if (skip_idle) begin
      seq_ptr_idle = una_reg;
    end
  end

  assign seq_ptr_next = t1_valid ? rp_ptr_reg : seq_ptr_idle;

  // Step the sequencer for either outcome
  wire [PHASE_W-1:0] kept_phase_next;
  wire [SEQ_W-1:0] kept_rp_ptr_next;
  wire kept_rp_first_next;
  wire kept_rp_sep_sent_next;
  wire kept_explicit_next;
  wire [COUNT_W-1:0] kept_count_next;
  wire kept_timer_clear;
  wire kept_replay_start;
  wire kept_resume_replay;
  wire kept_rollover;
  wire kept_timer_fire;
  wire kept_nak_defer;
  wire [PHASE_W-1:0] moved_phase_next;
  wire [SEQ_W-1:0] moved_rp_ptr_next;
  wire moved_rp_first_next;
  wire moved_rp_sep_sent_next;
  wire moved_explicit_next;
  wire [COUNT_W-1:0] moved_count_next;
  wire moved_timer_clear;
  wire moved_replay_start;
  wire moved_resume_replay;
  wire moved_rollover;
  wire moved_timer_fire;
  wire moved_nak_defer;

  lk_txretry_step #(
      .MOVED(0)
  ) u_step_kept (
      .retry_on        (retry_on),
      .raw_active      (raw_active),
      .trail_near      (trail_near),
      .phase           (phase_reg),
      .rp_first        (rp_first_reg),
      .rp_sep_sent     (rp_sep_sent_reg),
      .rp_explicit     (explicit_reg),
      .una             (una_reg),
      .count           (count_reg),
      .win_zero        (win_zero_kept),
      .nak_ok          (nak_ok_kept),
      .nak_repeat      (nak_repeat),
      .nak_pending     (nak_late_reg),
      .nak_from        (nak_from),
      .timer_due       (timer_due),
      .take_unit       (take_unit),
      .number_used     (number_used),
      .resume          (resume),
      .emit_lead       (emit_lead),
      .emit_trail      (emit_trail),
      .emit_sep        (emit_sep),
      .emit_fill       (emit_fill),
      .do_skip         (do_skip),
      .emit_unit       (emit_unit),
      .seq_ptr_next    (seq_ptr_next),
      .phase_next      (kept_phase_next),
      .rp_ptr_next     (kept_rp_ptr_next),
      .rp_first_next   (kept_rp_first_next),
      .rp_sep_sent_next(kept_rp_sep_sent_next),
      .explicit_next   (kept_explicit_next),
      .count_next      (kept_count_next),
      .timer_clear     (kept_timer_clear),
      .replay_start    (kept_replay_start),
      .resume_replay   (kept_resume_replay),
      .rollover        (kept_rollover),
      .timer_fire      (kept_timer_fire),
      .nak_defer       (kept_nak_defer)
  );

  lk_txretry_step #(
      .MOVED(1)
  ) u_step_moved (
      .retry_on        (retry_on),
      .raw_active      (raw_active),
      .trail_near      (trail_near),
      .phase           (phase_reg),
      .rp_first        (rp_first_reg),
      .rp_sep_sent     (rp_sep_sent_reg),
      .rp_explicit     (explicit_reg),
      .una             (una_reg),
      .count           (count_reg),
      .win_zero        (ack_last),
      .nak_ok          (nak_ok_moved),
      .nak_repeat      (nak_repeat),
      .nak_pending     (nak_late_reg),
      .nak_from        (nak_from),
      .timer_due       (timer_due),
      .take_unit       (take_unit),
      .number_used     (number_used),
      .resume          (resume),
      .emit_lead       (emit_lead),
      .emit_trail      (emit_trail),
      .emit_sep        (emit_sep),
      .emit_fill       (emit_fill),
      .do_skip         (do_skip),
      .emit_unit       (emit_unit),
      .seq_ptr_next    (seq_ptr_next),
      .phase_next      (moved_phase_next),
      .rp_ptr_next     (moved_rp_ptr_next),
      .rp_first_next   (moved_rp_first_next),
      .rp_sep_sent_next(moved_rp_sep_sent_next),
      .explicit_next   (moved_explicit_next),
      .count_next      (moved_count_next),
      .timer_clear     (moved_timer_clear),
      .replay_start    (moved_replay_start),
      .resume_replay   (moved_resume_replay),
      .rollover        (moved_rollover),
      .timer_fire      (moved_timer_fire),
      .nak_defer       (moved_nak_defer)
  );

  // Pick the step of the ack
  assign phase_next = progress ? moved_phase_next : kept_phase_next;
  assign rp_ptr_next = progress ? moved_rp_ptr_next : kept_rp_ptr_next;
  assign rp_first_next = progress ? moved_rp_first_next : kept_rp_first_next;
  assign rp_sep_sent_next = progress ? moved_rp_sep_sent_next : kept_rp_sep_sent_next;
  assign explicit_next = progress ? moved_explicit_next : kept_explicit_next;
  assign una_next = progress ? nak_from : una_reg;
  assign count_next = progress ? moved_count_next : kept_count_next;
  assign timer_clear = progress ? moved_timer_clear : kept_timer_clear;
  assign replay_start = progress ? moved_replay_start : kept_replay_start;
  assign resume_replay = progress ? moved_resume_replay : kept_resume_replay;
  assign rollover = progress ? moved_rollover : kept_rollover;
  assign timer_fire = progress ? moved_timer_fire : kept_timer_fire;
  assign nak_defer = progress ? moved_nak_defer : kept_nak_defer;

  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      nak_late_reg <= 1'b0;
    end else begin
      nak_late_reg <= nak_defer;
    end
  end

  // Update the window
  // The RAM slices keep copies of the numbers that address the RAM, so the
  // numbers are formed as loads, reset included, for both.
  wire window_clear = rst || raw_reset_seen || !retry_on;
  wire [SEQ_W-1:0] next_seq_step = take_unit ? next_seq_reg + 1'b1 : next_seq_reg;
  wire [SEQ_W-1:0] una_step = progress ? una_next : una_reg;
  wire [SEQ_W-1:0] next_seq_full = window_clear ? {SEQ_W{1'b0}} : next_seq_step;
  wire [SEQ_W-1:0] una_full = window_clear ? {SEQ_W{1'b0}} : una_step;

  always @(posedge clk) begin
    next_seq_reg <= next_seq_full;
    una_reg      <= una_full;
  end

  always @(posedge clk) begin
    if (window_clear) begin
      acked_reg    <= {SEQ_W{1'b1}};
      win_used_reg <= {WIN_W{1'b0}};
    end else begin
      if (ack_ok) begin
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

  // Register the sequencer
  wire [SEQ_W-1:0] rp_ptr_full = (rst || raw_reset_seen) ? {SEQ_W{1'b0}} : rp_ptr_next;

  always @(posedge clk) begin
    rp_ptr_reg <= rp_ptr_full;
  end

  always @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      phase_reg       <= PH_IDLE;
      rp_first_reg    <= 1'b1;
      rp_sep_sent_reg <= 1'b0;
      explicit_reg    <= 1'b1;
      replay_busy_reg <= 1'b0;
    end else begin
      phase_reg       <= phase_next;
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
      if (timer_clear) begin
        timer_reg <= {TIMER_W{1'b0}};
      end else if (tx_may_send && (win_used_reg != {WIN_W{1'b0}}) && (timer_reg != TIMER_MAX)) begin
        timer_reg <= timer_reg + 1'b1;
      end

      count_reg <= count_next;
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

  assign ack_off = rx_ack_num - acked_reg;

  wire [1:0] stack_past_ack = {stack1_off >= ack_off, stack0_off >= ack_off} | {2{!ack_ok}};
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
  // The arbiter's NOP words and the sequencer's count alike, the trailing NOP of a replay
  // included, because a unit first sent behind them had NOP slots between it and the unit before
  // it, and a later replay sends a separator before it. Words reach T2 in stream order, so the
  // flag follows the stream.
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
    tag_new_reg   <= {t2_nop_seen_reg, t1_stack, t1_kind};
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (tag_we_reg && (tag_entry_reg == entry[AW-1:0])) begin
        tag_reg[entry] <= tag_new_reg;
      end
    end
  end

  // Hand the RAM port terms to the slices
  // Normal flow writes the new unit. In a replay the read port presents,
  // every cycle, the entry the sequencer will want next, so the data is
  // there again after a hold. The leading NOP's cycle gives the first read,
  // which keeps it clear of a write of a unit stored as the replay starts.
  // The full-window term never holds with a unit taken. It keeps the oldest
  // unit's entry safe and gives the RAM enable its own gate, off the control net.
  assign ram_room = t1_is_unit && !win_full;
  assign read_on = retry_on && raw_active && ((phase_reg == PH_LEAD) || (phase_reg == PH_UNIT));
  assign retry_on_load = cfg_retry && (cfg_fmt != `LK_FMT_RAW);
  assign next_seq_load = next_seq_full[AW-1:0];
  assign una_load = una_full[AW-1:0];
  assign rp_ptr_load = rp_ptr_full[AW-1:0];

  // Load T2
  wire unit_explicit = fmt_68b || ALL_EXPLICIT || explicit_reg;

  always @(posedge clk) begin
    if (rst || !raw_active) begin
      t2_valid_reg <= 1'b0;
    end else if (!hold) begin
      t2_valid_reg <= load_t2;
    end
  end

  always @(posedge clk) begin
    if (load_t2) begin
      if (emit_unit) begin
        t2_kind_reg     <= ptr_tag[TAG_KIND_LSB+:KIND_BITS];
        t2_stack_reg    <= ptr_tag[TAG_STACK_LSB+:LANES];
        t2_unit_reg     <= 1'b1;
        t2_seq_reg      <= rp_ptr_reg;
        t2_explicit_reg <= unit_explicit;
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
        t2_explicit_reg <= retry_on && t1_is_unit && unit_explicit;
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
  assign t2_kind = t2_kind_reg;
  assign t2_stack = t2_stack_reg;
  assign t2_unit = t2_unit_reg;
  assign t2_seq = t2_seq_reg;
  assign t2_explicit = t2_explicit_reg;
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
  assign fmt = fmt_reg;
  assign unit_phase = phase_reg == PH_UNIT;

endmodule
