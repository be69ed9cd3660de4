// Transmit replay step

module lk_txretry_step #(
    parameter MOVED = 0
) (
    retry_on,
    raw_active,
    trail_near,
    phase,
    rp_first,
    rp_sep_sent,
    rp_explicit,
    una,
    count,
    win_zero,
    nak_ok,
    nak_repeat,
    nak_pending,
    nak_from,
    timer_due,
    take_unit,
    number_used,
    resume,
    emit_lead,
    emit_trail,
    emit_sep,
    emit_fill,
    do_skip,
    emit_unit,
    seq_ptr_next,
    phase_next,
    rp_ptr_next,
    rp_first_next,
    rp_sep_sent_next,
    explicit_next,
    count_next,
    timer_clear,
    replay_start,
    resume_replay,
    rollover,
    timer_fire,
    nak_defer
);

  `include "lk_defs.vh"

  localparam SEQ_W = `LK_SEQ_W;
  localparam COUNT_W = `LK_REPLAY_CNT_W;
  localparam [COUNT_W-1:0] COUNT_LAST = {COUNT_W{1'b1}};

  // Replay phases
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_IDLE = 2'd0;
  localparam [PHASE_W-1:0] PH_WAIT = 2'd1;
  localparam [PHASE_W-1:0] PH_LEAD = 2'd2;
  localparam [PHASE_W-1:0] PH_UNIT = 2'd3;

  input wire retry_on;
  input wire raw_active;
  input wire trail_near;
  input wire [PHASE_W-1:0] phase;
  input wire rp_first;
  input wire rp_sep_sent;
  input wire rp_explicit;
  input wire [SEQ_W-1:0] una;
  input wire [COUNT_W-1:0] count;
  input wire win_zero;
  input wire nak_ok;
  input wire nak_repeat;
  input wire nak_pending;
  input wire [SEQ_W-1:0] nak_from;
  input wire timer_due;
  input wire take_unit;
  input wire number_used;
  input wire resume;
  input wire emit_lead;
  input wire emit_trail;
  input wire emit_sep;
  input wire emit_fill;
  input wire do_skip;
  input wire emit_unit;
  input wire [SEQ_W-1:0] seq_ptr_next;
  output reg [PHASE_W-1:0] phase_next;
  output reg [SEQ_W-1:0] rp_ptr_next;
  output reg rp_first_next;
  output reg rp_sep_sent_next;
  output reg explicit_next;
  output reg [COUNT_W-1:0] count_next;
  output wire timer_clear;
  output wire replay_start;
  output wire resume_replay;
  output wire rollover;
  output wire timer_fire;
  output wire nak_defer;

  wire nak_replay;
  wire nak_empty;
  wire nak_late;
  wire replay_req;
  wire [COUNT_W-1:0] count_base;
  wire [SEQ_W-1:0] replay_from;
  wire win_empty_next;
  wire [SEQ_W-1:0] una_next;

  // Move the oldest unit with the ack
  assign una_next = MOVED ? nak_from : una;

  // Decide on a NAK
  // A NAK whose replay is already under way at that unit, with an explicit
  // number still to come, would only resend the same words. Two headers can
  // carry one NAK, so the repeat is ignored.
  assign nak_replay = nak_ok && !nak_repeat && !win_zero;
  assign nak_empty = nak_ok && win_zero;

  // Defer a NAK that only the unit taken in the same cycle keeps from being empty
  // The unit flag of T1 arrives too late for the replay start, so that replay
  // starts one cycle later, from the oldest unacknowledged unit. A newer NAK in
  // that cycle decides alone.
  assign nak_defer = nak_ok && !nak_repeat && win_zero && take_unit;
  assign nak_late = nak_pending && raw_active && (phase != PH_WAIT) && !nak_ok && !win_zero;

  // Expire the replay timer, which ack progress restarts instead
  assign timer_fire = !MOVED && timer_due && !nak_ok;

  // Count replays; the start that wraps the count asks for a retrain instead
  assign replay_req = nak_replay || nak_late || timer_fire;
  assign count_base = MOVED ? {COUNT_W{1'b0}} : count;
  assign rollover = replay_req && (count_base == COUNT_LAST);
  assign replay_start = replay_req && !rollover;
  assign replay_from = nak_replay ? nak_from : una;

  // Replay after a retrain unless the window is empty
  // A new unit always leaves the window in use, since an ack in the window
  // never names it.
  assign win_empty_next = !take_unit && win_zero;
  assign resume_replay = resume && !win_empty_next;

  assign timer_clear = MOVED || replay_req || resume;

  always @* begin
    if (resume) begin
      count_next = {COUNT_W{1'b0}};
    end else if (replay_req) begin
      count_next = count_base + 1'b1;
    end else begin
      count_next = count_base;
    end
  end

  // Step the replay sequencer
  always @* begin
    phase_next = phase;
    rp_ptr_next = seq_ptr_next;
    rp_first_next = rp_first;
    rp_sep_sent_next = rp_sep_sent;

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
    explicit_next = rp_explicit;
    if (number_used) begin
      explicit_next = !rp_explicit;
    end
    if (emit_lead || do_skip || replay_start || resume || nak_empty || !raw_active) begin
      explicit_next = 1'b1;
    end
  end

endmodule
