// Transmit arbiter unit testbench

module tb_lk_txarb;

  // Encodings from the interface specification
  localparam logic [2:0] FMT_RAW = 3'd0;
  localparam logic [2:0] FMT_STD = 3'd1;
  localparam logic [2:0] FMT_LAT = 3'd2;
  localparam logic [2:0] FMT_LATSPARE = 3'd3;
  localparam logic [2:0] FMT_68B = 3'd4;
  localparam logic [1:0] MUX_SINGLE = 2'd0;
  localparam logic [1:0] MUX_STATIC = 2'd1;
  localparam logic [1:0] MUX_DYNAMIC = 2'd2;
  localparam logic [1:0] KIND_FILL = 2'd0;
  localparam logic [1:0] KIND_ACKNOP = 2'd1;
  localparam logic [1:0] KIND_PAYLOAD = 2'd2;
  localparam int MODULES = `ifdef TB_MODULES `TB_MODULES `else 1 `endif;
  localparam int LANES = 4 * MODULES;
  localparam int FLIT_LANES = 4;
  localparam int LANE_W = 512;
  localparam int DATA_W = 2048 * MODULES;
  localparam int WINDOW = 64;
  localparam int CREDIT_DELAY = 6;
  localparam int DRAIN_LIMIT = 5000;
  localparam int PRINT_LIMIT = 30;

  typedef enum int {
    WORD_NONE,
    WORD_PAYLOAD,
    WORD_ACKNOP,
    WORD_FILL
  } word_e;

  typedef struct {
    logic [LANE_W-1:0] data;
    int unsigned serial;
    longint cycle;
  } lane_t;

  typedef struct {
    bit valid;
    word_e kind;
    int chunks;
    bit unit;
  } stage_t;

  localparam stage_t EMPTY_STAGE = '{valid: 1'b0, kind: WORD_NONE, chunks: 0, unit: 1'b0};

  typedef struct {
    logic [2:0] fmt;
    logic [1:0] mux;
    logic [1:0] stack_en;
    logic [1:0] limit;
    bit retimer;
    int credits;
    int cycles;
    int load0;
    int load1;
    bit lane_random;
    int hold_pm;
    bit hold_gearbox;
    int replay_pm;
    int retrain_pm;
    int close_pm;
    int flush_pm;
    int ack_req_pm;
    int fill_pm;
    int ack_pm;
    int drain_pm;
    int header_pm;
    int full_pm;
    bit measure;
    bit gearbox;
    bit directed;
    bit hold_tails;
    bit parity;
    logic [1:0] par_code;
    bit all_phases;
    int wide_beats;
  } phase_t;

  // Directed run: what the next issued word must be
  typedef enum int {
    DIR_IDLE,
    DIR_BURST,
    DIR_FILL
  } directed_e;

  // DUT ports
  logic clk = 1'b0;
  logic rst;
  logic s_flit0_valid;
  logic s_flit1_valid;
  logic [DATA_W-1:0] s_flit0_data;
  logic [DATA_W-1:0] s_flit1_data;
  logic [LANES-1:0] s_flit0_lane_valid;
  logic [LANES-1:0] s_flit1_lane_valid;
  logic [2:0] cfg_fmt;
  logic [1:0] cfg_mux;
  logic [1:0] cfg_stack_en;
  logic [1:0] cfg_partner_limit;
  logic cfg_retimer;
  logic [8:0] cfg_credits;
  logic cfg_valid;
  logic par_tx_en;
  logic [1:0] par_tx_n;
  logic tx_may_send;
  logic [1:0] stack_tx_open;
  logic [1:0] stack_tx_drain;
  logic [1:0] stack_flush;
  logic raw_active;
  logic hold;
  logic [6:0] win_used;
  logic replay_busy;
  logic replay_tail;
  logic trail_near;
  logic ack_req;
  logic tx_ack_done;
  logic gb_need_fill;
  logic t2_valid;
  logic t3_valid;
  logic charge_valid;
  logic [4+MODULES-1:0] charge_chunks;
  logic [MODULES-1:0] rx_credit_valid;
  logic [3*MODULES-1:0] rx_credit_low;
  logic [MODULES-1:0] rx_credit_full_valid;
  logic [16*MODULES-1:0] rx_credit_full;
  wire s_flit0_ready;
  wire s_flit1_ready;
  wire t1_valid;
  wire [DATA_W-1:0] t1_data;
  wire [2*LANES-1:0] t1_kind;
  wire [LANES-1:0] t1_stack;
  wire [1:0] t1_unit_stack;
  wire credit_ok;
  wire fill_ok;
  wire [1:0] stack_queue_empty;

  lk_txarb #(
      .MODULES(MODULES)
  ) dut (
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
      .trail_near          (trail_near),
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

  always #1 clk = ~clk;

  // Random numbers
  int unsigned prng_state;

  function automatic int unsigned rnd();
    prng_state ^= prng_state << 13;
    prng_state ^= prng_state >> 17;
    prng_state ^= prng_state << 5;
    return prng_state;
  endfunction

  function automatic bit chance(int per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  // Test state
  phase_t ph;
  string phase_name;
  longint cycle = 0;
  int errors = 0;
  bit running = 1'b0;
  bit draining = 1'b0;
  bit cfg_up = 1'b0;
  bit reoffer = 1'b0;
  bit force_full = 1'b0;
  int cfg_delay = 0;

  // Beats past a stack's part of a unit: still to offer, and taken by the port
  bit offer_wide = 1'b0;
  int wide_left[2] = '{0, 0};
  longint wide_offered[2] = '{0, 0};
  longint partial_beats[2] = '{0, 0};

  lane_t expect0[$];
  lane_t expect1[$];
  int unsigned next_serial[2];

  // Previous-cycle samples
  bit rst_q = 1'b1;
  bit hold_q = 1'b1;
  bit raw_active_q = 1'b0;
  bit tx_ack_done_q = 1'b0;
  word_e expect_word_q = WORD_NONE;
  int bypass_stack_q = -1;
  int unsigned bypass_serial_q = 0;
  bit round_robin_q = 1'b0;

  // Stream and arbiter view
  bit stream_payload;
  bit stream_stack;
  bit view_payload;
  bit view_stack;
  bit unit_payload;
  bit unit_stack;
  bit inflight;
  bit last_grant;

  // Downstream models
  stage_t stage2;
  stage_t stage3;
  int window;
  int replay_left;
  int retrain_left;
  int may_delay;
  int close_left[2];
  bit [1:0] drain_close;
  int occupancy;
  int capacity;
  int unsigned credit_history[CREDIT_DELAY][MODULES];
  int unsigned module_returned[MODULES];
  bit fill_model;
  int link_phase;
  int link_count;
  bit link_gap;
  bit link_must;
  bit tail_owed;
  bit charge_replay;
  bit [1:0] open_prev;
  bit [1:0] drain_prev;
  bit [1:0] send_open;
  bit [1:0] send_prev;
  bit replay_busy_q;
  longint blocks_placed;
  int room_q;
  bit room_known_q;
  bit [1:0] ready_due_q;
  longint st_pause_cycles;
  longint st_trail_checks;
  longint st_trail_near;
  longint st_block_nops;
  longint st_ready_checks;
  bit [15:0] dir_end_phases;

  // Directed tail checks
  directed_e dir_state;
  int dir_phase;
  int dir_words_left;
  int burst_left;
  bit ack_wanted;
  word_e dir_kind;
  bit dir_started;
  bit open_q;
  bit credit_ok_q;
  longint dir_fills;
  longint dir_fills_expected;
  longint dir_aligned_ends;
  longint dir_reserve_fills;
  longint dir_late_fills;
  bit dir_waited;
  int hold_left;

  // Statistics
  longint st_words;
  longint st_payload_words;
  longint st_acknop_words;
  longint st_fill_words;
  longint st_slots;
  longint st_payload_slots;
  longint st_lanes;
  longint st_lat_sum;
  longint st_lat_max;
  longint st_bypass_checks;
  longint st_flushes;
  longint st_replays;
  longint st_retrains;
  longint st_cycles;
  longint st_open_cycles;
  int st_max_window;
  int st_max_occupancy;
  longint st_separators;
  longint st_owed_nops;
  longint st_tail_fills;
  longint st_credit_low_cycles;
  longint st_round_robin;
  longint st_first_offers = 0;
  int settled_units;

  task automatic fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) begin
      $display("ERROR cycle %0d [%s]: %s", cycle, phase_name, message);
    end
  endtask

  function automatic bit is_68b();
    return cfg_fmt == FMT_68B;
  endfunction

  function automatic bit is_raw();
    return cfg_fmt == FMT_RAW;
  endfunction

  function automatic bit mode_static();
    return !is_raw() && cfg_mux == MUX_STATIC;
  endfunction

  function automatic bit mode_dynamic();
    return !is_raw() && cfg_mux == MUX_DYNAMIC;
  endfunction

  function automatic bit restricted(input int stack);
    return mode_static() || (mode_dynamic() && cfg_partner_limit[stack]);
  endfunction

  function automatic bit allowed(input int stack);
    if (!mode_static() && !mode_dynamic()) begin
      return (stack == 0) ? cfg_stack_en[0] : !cfg_stack_en[0];
    end
    return cfg_stack_en[stack];
  endfunction

  function automatic int queued(input int stack);
    return (stack == 0) ? expect0.size() : expect1.size();
  endfunction

  // Lanes of a beat: packed from lane 0 in 68B format, whole flits otherwise
  function automatic int lanes_of(input logic [LANES-1:0] lane_valid);
    int lanes;
    if (!is_68b()) begin
      lanes = FLIT_LANES;
      for (int flit = 1; flit < MODULES; flit++) begin
        if (lane_valid[flit*FLIT_LANES]) lanes = (flit + 1) * FLIT_LANES;
      end
      return lanes;
    end
    lanes = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane]) lanes = lane + 1;
    end
    return lanes;
  endfunction

  // Largest beat a stack may offer
  // A stack that can use only part of a unit offers at most that part: one flit in the
  // 256-byte formats and two 68B flits per module's group.
  function automatic int beat_limit(input int stack);
    if (is_raw()) return LANES;
    if (!restricted(stack)) return LANES;
    return is_68b() ? 2 * MODULES : FLIT_LANES;
  endfunction

  // Parity block spacing and size in 16-byte chunks, from the N code
  function automatic int block_data_chunks();
    return (par_tx_n == 2'd0) ? 4096 : (par_tx_n == 2'd1) ? 8192 : 16384;
  endfunction

  function automatic int block_chunks();
    return (par_tx_n == 2'd0) ? 4 : (par_tx_n == 2'd1) ? 8 : 16;
  endfunction

  // Append one word to a stream position
  // The position is the data chunk count since the last block and the phase in chunks. A block
  // is owed once block_data_chunks() data chunks have gone, and it is placed in front of the
  // next word, or inside the word that passes the boundary. The gap tells whether the word's
  // last data chunk is in a beat that the stream has not yet filled.
  task automatic stream_add(input int chunks, inout int count, inout int phase, output bit gap);
    if (par_tx_en && !is_raw() && count + chunks > block_data_chunks()) begin
      count = count + chunks - block_data_chunks();
      phase = (phase + chunks + block_chunks()) % 16;
    end else begin
      count = count + chunks;
      phase = (phase + chunks) % 16;
    end
    gap = phase != 0;
  endtask

  // Build a new beat with numbered lanes
  task automatic offer_beat(input int stack);
    logic [DATA_W-1:0] data;
    logic [LANES-1:0] lane_valid;
    int lanes;
    int limit;
    limit = beat_limit(stack);
    if (offer_wide) begin
      lanes = LANES;
    end else if (is_68b()) begin
      lanes = ph.lane_random ? 1 + int'(rnd() % limit) : limit;
    end else begin
      lanes = (ph.lane_random && !is_raw()) ? FLIT_LANES * (1 + int'(rnd() % (limit / FLIT_LANES))) :
          limit;
    end
    lane_valid = LANES'((1 << lanes) - 1);
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[word*32+:32] = rnd();
    end
    for (int lane = 0; lane < lanes; lane++) begin
      data[lane*LANE_W+:32] = next_serial[stack];
      data[lane*LANE_W+32]  = 1'(stack);
      next_serial[stack]++;
    end
    if (stack == 0) begin
      s_flit0_valid <= 1'b1;
      s_flit0_data <= data;
      s_flit0_lane_valid <= lane_valid;
    end else begin
      s_flit1_valid <= 1'b1;
      s_flit1_data <= data;
      s_flit1_lane_valid <= lane_valid;
    end
  endtask

  // Offer a new beat, now and then one past the stack's part of a unit when the phase asks
  task automatic offer_new(input int stack);
    // A beat offered in reset is renewed when the phase starts, so none is wide
    offer_wide = !rst && wide_left[stack] > 0 && chance(300);
    if (offer_wide) begin
      wide_left[stack]--;
      wide_offered[stack]++;
    end
    offer_beat(stack);
    offer_wide = 1'b0;
  endtask

  // Record the lanes of an accepted beat
  task automatic push_beat(input int stack, input logic [DATA_W-1:0] data,
                           input logic [LANES-1:0] lane_valid);
    lane_t entry;
    for (int lane = 0; lane < lanes_of(lane_valid); lane++) begin
      entry.data   = data[lane*LANE_W+:LANE_W];
      entry.serial = data[lane*LANE_W+:32];
      entry.cycle  = cycle;
      if (stack == 0) expect0.push_back(entry);
      else expect1.push_back(entry);
    end
  endtask

  // Check one payload lane against the stack's queue
  task automatic pop_lane(input int stack, input logic [LANE_W-1:0] data);
    lane_t  entry;
    longint latency;
    if (queued(stack) == 0) begin
      fail($sformatf("stack %0d lane %0h left T1 but none was queued", stack, data[31:0]));
      return;
    end
    entry = (stack == 0) ? expect0.pop_front() : expect1.pop_front();
    if (entry.data !== data) begin
      fail($sformatf(
           "stack %0d lane out of order or corrupted: expected serial %0d, got %0h",
           stack,
           entry.serial,
           data[31:0]
           ));
    end
    latency = cycle - entry.cycle;
    st_lanes++;
    st_lat_sum += latency;
    if (latency > st_lat_max) st_lat_max = latency;
  endtask

  function automatic word_e classify(input logic [2*LANES-1:0] kind);
    bit any_payload = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (kind[2*lane+:2] == KIND_PAYLOAD) any_payload = 1;
    end
    if (any_payload) return WORD_PAYLOAD;
    if (kind == {LANES{KIND_ACKNOP}}) return WORD_ACKNOP;
    if (kind == {LANES{KIND_FILL}}) return WORD_FILL;
    return WORD_NONE;
  endfunction

  // Check a word that has just appeared in T1
  task automatic check_word();
    word_e kind;
    bit found_bypass;
    int lanes_in_word;
    kind = classify(t1_kind);
    st_words++;
    if (kind == WORD_NONE) begin
      fail($sformatf("word with mixed NOP kinds %0h", t1_kind));
      return;
    end
    if (kind != expect_word_q) begin
      fail($sformatf("issued %s where the issue rules give %s", kind.name(), expect_word_q.name()));
    end
    tail_owed = kind != WORD_FILL;
    found_bypass = 0;
    lanes_in_word = is_68b() ? LANES : MODULES;
    st_slots += longint'(lanes_in_word);
    if (kind == WORD_PAYLOAD && round_robin_q) begin
      for (int slot = 0; slot < lanes_in_word; slot++) begin
        int lane;
        lane = is_68b() ? slot : slot * FLIT_LANES;
        if (t1_kind[2*lane+:2] != KIND_PAYLOAD || t1_stack[lane] != (!last_grant ^ slot[0])) begin
          fail($sformatf(
               "round robin broken: word stacks %b kinds %h after a stack %0d grant",
               t1_stack,
               t1_kind,
               last_grant
               ));
          break;
        end
      end
    end
    if (kind == WORD_PAYLOAD) begin
      st_payload_words++;
      for (int lane = 0; lane < LANES; lane++) begin
        int stack;
        int first;
        stack = int'(t1_stack[lane]);
        first = lane - lane % FLIT_LANES;
        if (!is_68b() && (t1_kind[2*lane+:2] != t1_kind[2*first+:2] ||
                          t1_stack[lane] != t1_stack[first])) begin
          fail("256-byte slot mixes lanes");
        end
        if (t1_kind[2*lane+:2] == KIND_PAYLOAD) begin
          if (is_68b() || lane % FLIT_LANES == 0) begin
            st_payload_slots++;
            if (stream_payload && stream_stack == stack[0] && restricted(stack)) begin
              fail($sformatf("stack %0d got two adjacent slots", stack));
            end
            if (!allowed(stack)) fail($sformatf("stack %0d is not allowed in this mode", stack));
            stream_payload = 1;
            stream_stack = stack[0];
            last_grant = stack[0];
          end
          if (bypass_stack_q == stack && t1_data[lane*LANE_W+:32] == bypass_serial_q) begin
            found_bypass = 1;
          end
          pop_lane(stack, t1_data[lane*LANE_W+:LANE_W]);
        end else begin
          if (!is_68b() && MODULES == 1) fail("256-byte word with a NOP lane");
          if (is_raw()) fail("raw word with a NOP lane");
          if (t1_data[lane*LANE_W+:LANE_W] != '0) fail("FILL lane carries data");
          if (t1_stack[lane]) fail("FILL lane names stack 1");
          stream_payload = 0;
        end
      end

      view_payload = stream_payload;
      view_stack   = stream_stack;
      unit_payload = stream_payload;
      unit_stack   = stream_stack;
    end else begin
      if (kind == WORD_ACKNOP) st_acknop_words++;
      else st_fill_words++;
      if (t1_data != '0) fail("NOP word carries data");
      if (t1_stack != '0) fail("NOP word names stack 1");
      stream_payload = 0;
      view_payload = 0;
    end
    if (bypass_stack_q >= 0 && !found_bypass) begin
      fail($sformatf("stack %0d beat on an idle port missed the one-cycle bypass", bypass_stack_q));
    end
  endtask

  task automatic reset_models();
    expect0.delete();
    expect1.delete();
    expect_word_q = WORD_NONE;
    bypass_stack_q = -1;
    stream_payload = 0;
    stream_stack = 0;
    view_payload = 0;
    view_stack = 0;
    unit_payload = 0;
    unit_stack = 0;
    inflight = 0;
    last_grant = 1;
    round_robin_q = 0;
    stage2 = EMPTY_STAGE;
    stage3 = EMPTY_STAGE;
    window = 0;
    replay_left = 0;
    retrain_left = 0;
    may_delay = 0;
    close_left[0] = 0;
    close_left[1] = 0;
    drain_close = 2'b00;
    occupancy = 0;
    for (int index = 0; index < CREDIT_DELAY; index++) begin
      for (int module_index = 0; module_index < MODULES; module_index++) begin
        credit_history[index][module_index] = 0;
      end
    end
    for (int module_index = 0; module_index < MODULES; module_index++) begin
      module_returned[module_index] = 0;
    end
    fill_model = 0;
    link_phase = 0;
    link_count = 0;
    link_gap = 0;
    link_must = 0;
    tail_owed = 0;
    charge_replay = 0;
    room_q = 0;
    room_known_q = 0;
    ready_due_q = 2'b00;
    dir_state = DIR_IDLE;
    dir_phase = 0;
    dir_words_left = 0;
    burst_left = 0;
    ack_wanted = 0;
    dir_kind = WORD_NONE;
    dir_started = 0;
    open_q = 0;
    credit_ok_q = 0;
    dir_waited = 0;
    hold_left = 0;
  endtask

  // Per-cycle checking and stimulus
  always @(posedge clk) begin
    bit accept0;
    bit accept1;
    bit avail0;
    bit avail1;
    bit eligible0;
    bit eligible1;
    bit blocked0;
    bit blocked1;
    bit window_ok;
    bit port_change;
    bit t1_payload;
    bit may_issue;
    bit new_word;
    word_e expect_word;
    stage_t entering;
    stage_t leaving;
    int acks;
    int window_next;
    bit unit_enter;
    int chunks;
    int end_phase;
    int end_count;
    bit end_gap;
    int room;
    bit parity_68b;
    bit group_fits;
    bit block_due;
    bit tail_due;
    bit backstop_due;
    bit separator_due;
    bit owed_due;
    word_e issued;

    cycle++;
    accept0 = s_flit0_valid && s_flit0_ready;
    accept1 = s_flit1_valid && s_flit1_ready;

    if (rst) begin
      if (s_flit0_ready || s_flit1_ready) fail("flit port ready during reset");
      reset_models();
      charge_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
    end else if (running) begin
      if (rst_q) begin
        if (s_flit0_ready || s_flit1_ready) fail("flit port ready in the first cycle after reset");
        if (t1_valid) fail("T1 valid in the first cycle after reset");
        if (s_flit0_valid || s_flit1_valid) st_first_offers++;
      end

      // Word that entered T1 this cycle
      new_word = !rst_q && !hold_q && t1_valid;
      if (new_word) begin
        check_word();
      end else if (!rst_q && !hold_q && expect_word_q != WORD_NONE) begin
        fail($sformatf("no word issued where the issue rules give %s", expect_word_q.name()));
      end
      if (!rst_q && !hold_q && bypass_stack_q >= 0 && !new_word) begin
        fail($sformatf("stack %0d beat on an idle port missed the one-cycle bypass", bypass_stack_q
             ));
      end
      if (!new_word && !raw_active_q) begin
        view_payload = unit_payload;
        view_stack   = unit_stack;
      end

      // Directed bursts: count the phase and expect one FILL behind a tail
      // The word seen in T1 now was issued two cycles back, when open_q and credit_ok_q were taken.
      if (ph.directed) begin
        issued = new_word ? classify(t1_kind) : WORD_NONE;
        case (dir_state)
          DIR_BURST: begin
            if (issued == WORD_FILL) begin
              fail("FILL issued inside a burst");
            end else if (issued != WORD_NONE) begin
              if (issued != dir_kind) begin
                fail($sformatf("burst issued %s instead of %s", issued.name(), dir_kind.name()));
              end
              if (issued == WORD_ACKNOP) ack_wanted = 0;
              dir_started = 1;
              dir_phase   = (dir_phase + 17) % 16;
              dir_words_left--;
              if (dir_words_left == 0) begin
                dir_end_phases[dir_phase] = 1'b1;
                if (dir_phase != 0) begin
                  dir_state  = DIR_FILL;
                  dir_waited = 0;
                  dir_fills_expected++;
                end else begin
                  dir_state = DIR_IDLE;
                  dir_aligned_ends++;
                end
              end
            end else if (dir_started && open_q && !ph.retimer) begin
              fail("burst groups not issued back to back");
            end
          end
          DIR_FILL: begin
            if (issued == WORD_FILL) begin
              dir_fills++;
              if (!credit_ok_q) dir_reserve_fills++;
              if (dir_waited) dir_late_fills++;
              dir_phase = (dir_phase + 17) % 16;
              dir_state = DIR_IDLE;
            end else if (issued != WORD_NONE) begin
              fail($sformatf("%s issued where a FILL must complete the tail", issued.name()));
              dir_state = DIR_IDLE;
            end else if (open_q) begin
              fail("no FILL in the first cycle open to issue after a tail");
              dir_state = DIR_IDLE;
            end else begin
              dir_waited = 1;
            end
          end
          default: begin
            if (issued != WORD_NONE) fail($sformatf("%s issued on an idle link", issued.name()));
          end
        endcase
      end
      inflight = (new_word && classify(t1_kind) == WORD_ACKNOP) ||
          (inflight && !tx_ack_done_q && raw_active_q);

      // Reference issue decision for this cycle
      t1_payload = t1_valid && classify(t1_kind) == WORD_PAYLOAD;
      // Nothing issues in the cycle after a replay cycle, where a replayed word can be charged
      may_issue = !hold && tx_may_send && !replay_busy && !replay_busy_q;
      // No payload goes in a cycle that flushes a queue or closes a stack, and a stack that
      // opens joins the placement one cycle later.
      // A draining stack sends its queued lanes with the port closed.
      send_open = stack_tx_open | stack_tx_drain;
      port_change = (|stack_flush) || (|(open_prev & ~stack_tx_open)) ||
          (|(drain_prev & ~stack_tx_drain));
      avail0 = allowed(0) && send_prev[0] && send_open[0] && !port_change &&
          (queued(0) > 0 || accept0);
      avail1 = allowed(1) && send_prev[1] && send_open[1] && !port_change &&
          (queued(1) > 0 || accept1);
      blocked0 = allowed(0) && send_open[0] && !stack_flush[0] && (queued(0) > 0 || accept0) &&
          restricted(0) && view_payload && !view_stack;
      blocked1 = allowed(1) && send_open[1] && !stack_flush[1] && (queued(1) > 0 || accept1) &&
          restricted(1) && view_payload && view_stack;
      // A unit of two modules puts a blocked flit behind a NOP slot in its first module
      eligible0 = avail0 && (is_68b() || MODULES > 1 || !blocked0);
      eligible1 = avail1 && (is_68b() || MODULES > 1 || !blocked1);
      window_ok = is_raw() || (window + int'(t1_payload) < WINDOW);

      // Stream position after every word in T1 to T3 and the gearbox
      chunks = is_68b() ? 17 : 16;
      end_phase = link_phase;
      end_count = link_count;
      end_gap = link_gap;
      if (raw_active) begin
        if (stage3.valid) stream_add(stage3.chunks, end_count, end_phase, end_gap);
        if (stage2.valid) stream_add(stage2.chunks, end_count, end_phase, end_gap);
        if (t1_valid) stream_add(chunks, end_count, end_phase, end_gap);
      end
      tail_due = tail_owed && end_gap && fill_ok;
      backstop_due = gb_need_fill && !t1_valid && !t2_valid && !t3_valid && fill_ok;
      separator_due = MODULES == 1 && !is_68b() && (blocked0 || blocked1) && credit_ok;
      // A limited stack's slot owes a NOP slot in the first cycle that could send a payload word
      owed_due = MODULES == 1 && !is_68b() && !is_raw() && view_payload &&
          restricted(int'(view_stack)) && window_ok && credit_ok && !port_change && end_phase == 0;

      // Room before the next parity block in 68B format
      // A payload group needs 17 data chunks before the block. Below 34 a NOP group goes
      // whenever no payload does, and the flit ports close in the next cycle.
      parity_68b = par_tx_en && is_68b();
      room = block_data_chunks() - end_count;
      group_fits = !parity_68b || room >= 17;
      block_due = parity_68b && room < 34 && credit_ok;

      if (may_issue && (eligible0 || eligible1) && window_ok && credit_ok && group_fits) begin
        expect_word = WORD_PAYLOAD;
      end else if (may_issue && !is_raw() && ack_req && !inflight && credit_ok) begin
        expect_word = WORD_ACKNOP;
      end else if (may_issue && !is_raw() && (tail_due || backstop_due || separator_due ||
                                                owed_due || block_due)) begin
        expect_word = WORD_FILL;
        if (separator_due) st_separators++;
        else if (owed_due && !tail_due) st_owed_nops++;
        if (tail_due) st_tail_fills++;
      end else begin
        expect_word = WORD_NONE;
      end
      if (parity_68b && room < 17 && expect_word != WORD_NONE) st_block_nops++;

      // Look-ahead for the replay sequencer
      // While a replay runs, one more word past the stream end leaves it within 34 chunks of the
      // next block exactly when trail_near is high.
      if (replay_busy && raw_active && !rst_q) begin
        int near_count;
        int near_phase;
        bit near_gap;
        bit near_expect;
        near_count = end_count;
        near_phase = end_phase;
        stream_add(chunks, near_count, near_phase, near_gap);
        near_expect = parity_68b && (block_data_chunks() - near_count < 34);
        if (trail_near !== near_expect) begin
          fail($sformatf("trail_near %0b, expected %0b with %0d chunks left after one more word",
                         trail_near, near_expect, block_data_chunks() - near_count));
        end
        st_trail_checks++;
        if (near_expect) st_trail_near++;
      end

      // Flit port ready around parity blocks
      // Ready is a register, so it follows the room at the start of the previous cycle. A
      // replayed word is counted by the arbiter only once it is charged, so that cycle is left
      // out of the check.
      if (parity_68b && room_known_q && !rst_q) begin
        if (room_q < 34 && s_flit0_ready) fail("stack 0 ready with fewer than 34 chunks left");
        if (room_q < 34 && s_flit1_ready) fail("stack 1 ready with fewer than 34 chunks left");
        if (ready_due_q[0] && stack_tx_open[0] && !s_flit0_ready) begin
          fail("stack 0 ready low with an empty queue and room before the block");
        end
        if (ready_due_q[1] && stack_tx_open[1] && !s_flit1_ready) begin
          fail("stack 1 ready low with an empty queue and room before the block");
        end
        if (room_q < 34) st_pause_cycles++;
        st_ready_checks++;
      end
      room_known_q = raw_active && !(charge_valid && charge_replay);
      room_q = room;
      ready_due_q[0] = room >= 34 && queued(0) == 0 && !accept0 && stack_tx_open[0] &&
          !stack_flush[0];
      ready_due_q[1] = room >= 34 && queued(1) == 0 && !accept1 && stack_tx_open[1] &&
          !stack_flush[1];

      // Beat on an idle port with nothing else to send must be in T1 next cycle
      bypass_stack_q = -1;
      if (expect_word == WORD_PAYLOAD) begin
        if (accept0 && queued(0) == 0 && !avail1 && eligible0) begin
          bypass_stack_q  = 0;
          bypass_serial_q = s_flit0_data[31:0];
        end else if (accept1 && queued(1) == 0 && !avail0 && eligible1) begin
          bypass_stack_q  = 1;
          bypass_serial_q = s_flit1_data[31:0];
        end
        if (bypass_stack_q >= 0) st_bypass_checks++;
      end
      expect_word_q = expect_word;
      open_q = may_issue;
      credit_ok_q = credit_ok;

      // Both stacks at 100% with data must alternate slot by slot
      round_robin_q = expect_word == WORD_PAYLOAD && mode_dynamic() && !cfg_partner_limit[0] &&
          !cfg_partner_limit[1] && (is_68b() ? (avail0 && avail1 && queued(0) >= LANES &&
          queued(1) >= LANES) : (eligible0 && eligible1));
      if (round_robin_q) st_round_robin++;

      // Accepted beats and flushes
      if (accept0) push_beat(0, s_flit0_data, s_flit0_lane_valid);
      if (accept1) push_beat(1, s_flit1_data, s_flit1_lane_valid);
      if (accept0 && lanes_of(s_flit0_lane_valid) > beat_limit(0)) partial_beats[0]++;
      if (accept1 && lanes_of(s_flit1_lane_valid) > beat_limit(1)) partial_beats[1]++;
      if (stack_flush[0]) begin
        expect0.delete();
        st_flushes++;
      end
      if (stack_flush[1]) begin
        expect1.delete();
        st_flushes++;
      end

      // Statistics
      st_cycles++;
      if (may_issue) st_open_cycles++;
      if (cfg_retimer && !credit_ok) st_credit_low_cycles++;
      if (!cfg_retimer && !rst_q && !credit_ok) fail("credit_ok low without a retimer");

      // T2, T3 and the link
      // While the raw interface is down, T2, T3 and the gearbox are dropped at the end of every
      // cycle. A T1 word that moves then is only stored, neither charged nor sent, and the replay
      // after the retrain sends it.
      entering = EMPTY_STAGE;
      leaving = EMPTY_STAGE;
      unit_enter = 0;
      if (!raw_active) begin
        // The retrain empties the retimer buffer, and its count restarts at zero
        occupancy = 0;
            stage3 = EMPTY_STAGE;
        stage2 = EMPTY_STAGE;
        link_phase = 0;
        link_count = 0;
        link_gap = 0;
        link_must = 0;
      end
      if (!hold) begin
        if (t1_valid) begin
          unit_enter = (classify(t1_kind) == WORD_PAYLOAD) && !is_raw();
          if (raw_active) begin
            entering.valid = 1;
            entering.kind = classify(t1_kind);
            entering.chunks = chunks;
            entering.unit = unit_enter;
          end
        end else if (raw_active && replay_busy && (credit_ok || (fill_ok && replay_tail)) &&
                     chance(600)) begin
          // Behind a replayed unit the sequencer may send a NOP on the credit reserve
          entering.valid = 1;
          entering.kind = (credit_ok && chance(700)) ? WORD_PAYLOAD : WORD_FILL;
          entering.chunks = chunks;
          entering.unit = 0;
          tail_owed = 0;
        end
        leaving = stage3;
        stage3  = stage2;
        stage2  = entering;
      end
      charge_replay = entering.valid && !t1_valid;
      if (leaving.valid) begin
        int count_before;
        count_before = link_count;
        stream_add(leaving.chunks, link_count, link_phase, link_gap);
        if (link_count < count_before + leaving.chunks) blocks_placed++;
        link_must = leaving.kind != WORD_FILL;
      end

      // Retimer buffer
      // The retimer keeps one pool for the link, and every word costs its size on each module.
      if (leaving.valid) begin
        occupancy += leaving.chunks * MODULES;
        if (occupancy > st_max_occupancy) st_max_occupancy = occupancy;
        if (cfg_retimer && occupancy > capacity) begin
          fail($sformatf("retimer buffer overrun: %0d of %0d units", occupancy, capacity));
        end
      end
      // The retimer forwards whole beats only, so the part of a beat that is charged but still
      // waits in the gearbox stays here until a retrain empties the buffer.
      // Each credit returns on a module picked at random, whose own count carries it.
      if (occupancy >= 16 * MODULES && chance(ph.drain_pm)) begin
        occupancy -= 16 * MODULES;
        for (int credit = 0; credit < MODULES; credit++) begin
          int module_index;
          module_index = (MODULES > 1) ? int'(rnd() % MODULES) : 0;
          module_returned[module_index]++;
        end
      end
      if (!raw_active) begin
        for (int module_index = 0; module_index < MODULES; module_index++) begin
          module_returned[module_index] = 0;
        end
      end
      for (int index = CREDIT_DELAY - 1; index > 0; index--) begin
        credit_history[index] = credit_history[index-1];
        if (!raw_active) begin
          for (int module_index = 0; module_index < MODULES; module_index++) begin
            credit_history[index][module_index] = 0;
          end
        end
      end
      credit_history[0] = module_returned;

      // Window of unacknowledged units
      acks = 0;
      if (chance(ph.ack_pm) || draining) begin
        acks = 1 + int'(rnd() % 16);
        if (acks > window - int'(stage3.valid && stage3.unit) - int'(stage2.valid && stage2.unit)) begin
          acks = window - int'(stage3.valid && stage3.unit) - int'(stage2.valid && stage2.unit);
        end
        if (acks < 0) acks = 0;
      end
      window_next = window - acks + int'(unit_enter);
      if (window_next > WINDOW) fail($sformatf("window overrun: %0d units", window_next));
      if (window_next > st_max_window) st_max_window = window_next;
      window = window_next;

      // Gearbox fill request
      if (ph.retimer) begin
        if (!raw_active) fill_model = 0;
        else if (leaving.valid && leaving.kind == WORD_FILL) fill_model = 0;
        else if (leaving.valid) fill_model = chance(500);
      end else if (chance(ph.fill_pm)) begin
        fill_model = !fill_model;
      end

      // Drive the models' outputs
      t2_valid <= stage2.valid;
      t3_valid <= stage3.valid;
      charge_valid <= entering.valid;
      charge_chunks <= (4 + MODULES)'(chunks * MODULES);
      if (!raw_active) replay_tail <= 1'b0;
      else if (!hold && entering.valid) replay_tail <= charge_replay && entering.kind == WORD_PAYLOAD;
      win_used <= 7'(window);
      if (ph.gearbox) gb_need_fill <= link_must && link_gap;
      else gb_need_fill <= draining ? 1'b0 : fill_model;
      tx_ack_done <= (leaving.valid && leaving.kind == WORD_ACKNOP) || chance(20);
      for (int module_index = 0; module_index < MODULES; module_index++) begin
        if (cfg_retimer && !raw_active) begin
          rx_credit_valid[module_index] <= 1'b0;
          rx_credit_full_valid[module_index] <= 1'b0;
        end else if (cfg_retimer) begin
          rx_credit_valid[module_index] <= chance(ph.header_pm);
          rx_credit_low[3*module_index+:3] <= 3'(credit_history[CREDIT_DELAY-1][module_index]);
          rx_credit_full_valid[module_index] <= force_full || chance(ph.full_pm);
          rx_credit_full[16*module_index+:16] <= 16'(credit_history[CREDIT_DELAY-1][module_index]);
        end else begin
          rx_credit_valid[module_index] <= chance(100);
          rx_credit_low[3*module_index+:3] <= 3'(rnd());
          rx_credit_full_valid[module_index] <= chance(100);
          rx_credit_full[16*module_index+:16] <= 16'(rnd());
        end
      end
    end

    // Configuration valid a few cycles after reset
    if (rst) begin
      cfg_up = 0;
      cfg_delay = 2;
      cfg_valid <= 1'b0;
    end else if (cfg_delay > 0) begin
      cfg_delay--;
      if (cfg_delay == 0) begin
        cfg_up = 1;
        cfg_valid <= 1'b1;
      end
    end

    // Link state episodes
    if (retrain_left > 0) begin
      retrain_left--;
      raw_active  <= 1'b0;
      tx_may_send <= 1'b0;
      if (retrain_left == 0) may_delay = int'(rnd() % 4);
    end else if (may_delay > 0) begin
      may_delay--;
      raw_active  <= 1'b1;
      tx_may_send <= 1'b0;
    end else if (cfg_up && !draining && chance(ph.retrain_pm)) begin
      retrain_left = 3 + int'(rnd() % 20);
      st_retrains++;
      raw_active  <= 1'b0;
      tx_may_send <= 1'b0;
    end else begin
      raw_active  <= cfg_up;
      tx_may_send <= cfg_up;
    end

    if (replay_left > 0) begin
      replay_left--;
      replay_busy <= replay_left > 0;
    end else if (cfg_up && !draining && chance(ph.replay_pm)) begin
      replay_left = 2 + int'(rnd() % 20);
      st_replays++;
      replay_busy <= 1'b1;
    end else begin
      replay_busy <= 1'b0;
    end

    // Hold the cycles right after a burst's last beat when asked, so the tail's FILL must wait
    if (draining) begin
      hold <= 1'b0;
    end else if (hold_left > 0) begin
      hold <= 1'b1;
      hold_left--;
    end else if (ph.hold_gearbox) begin
      hold <= (cycle % 17) == 16;
    end else begin
      hold <= chance(ph.hold_pm);
    end

    if (draining) ack_req <= 1'b0;
    else if (ph.directed) ack_req <= ack_wanted;
    else if (chance(ph.ack_req_pm)) ack_req <= !ack_req;

    // Stack open and flush
    for (int stack = 0; stack < 2; stack++) begin
      bit open;
      bit flush;
      flush = 0;
      if (close_left[stack] > 0) begin
        close_left[stack]--;
        flush = !drain_close[stack] && chance(ph.flush_pm);
      end else if (!draining && chance(ph.close_pm)) begin
        close_left[stack] = 5 + int'(rnd() % 40);
        drain_close[stack] = chance(500);
      end
      open = cfg_up && allowed(stack) && close_left[stack] == 0;
      if (!draining && open && chance(ph.flush_pm / 20)) flush = 1;
      stack_tx_open[stack]  <= open;
      stack_tx_drain[stack] <= cfg_up && allowed(stack) && close_left[stack] > 0 &&
          drain_close[stack];
      stack_flush[stack]    <= flush && !rst;
    end

    // Flit port traffic, renewing a pending beat when the format changes
    if (cycle == 1) begin
      s_flit0_valid <= 1'b0;
      s_flit1_valid <= 1'b0;
      s_flit0_lane_valid <= '1;
      s_flit1_lane_valid <= '1;
    end
    if (reoffer) begin
      reoffer = 0;
      if (s_flit0_valid && !accept0) offer_beat(0);
      if (s_flit1_valid && !accept1) offer_beat(1);
    end
    if (ph.directed && rst) begin
      s_flit0_valid <= 1'b0;
      s_flit1_valid <= 1'b0;
    end else if (ph.directed) begin
      if (!s_flit0_valid || accept0) begin
        if (burst_left > 0) begin
          offer_beat(0);
          burst_left--;
          if (burst_left == 0 && ph.hold_tails) hold_left = 1 + int'(rnd() % 3);
        end else begin
          s_flit0_valid <= 1'b0;
        end
      end
    end else if (!s_flit0_valid || accept0) begin
      if (!draining && chance(ph.load0)) offer_new(0);
      else s_flit0_valid <= 1'b0;
    end
    if (!s_flit1_valid || accept1) begin
      if (!draining && chance(ph.load1)) offer_new(1);
      else s_flit1_valid <= 1'b0;
    end
    if (draining && !allowed(0)) s_flit0_valid <= 1'b0;
    if (draining && !allowed(1)) s_flit1_valid <= 1'b0;

    // Check the queue-empty flags against the queues and the T1 word
    for (int stack = 0; stack < 2; stack++) begin
      bit t1_holds;
      bit lanes_left;
      t1_holds = 0;
      for (int lane = 0; lane < LANES; lane++)
        if (t1_valid && t1_kind[2*lane+:2] == KIND_PAYLOAD && t1_stack[lane] == stack[0]) t1_holds = 1;
      lanes_left = (stack == 0) ? (dut.u_queue0.u_ctl.count_reg != 0) : (dut.u_queue1.u_ctl.count_reg != 0);
      if (!rst && !rst_q && stack_queue_empty[stack] !== (!lanes_left && !t1_holds))
        fail($sformatf("stack %0d queue-empty flag %b, lanes queued %b, unit in T1 %b",
                       stack, stack_queue_empty[stack], lanes_left, t1_holds));
    end

    open_prev = rst ? 2'b00 : stack_tx_open;
    drain_prev = rst ? 2'b00 : stack_tx_drain;
    send_prev = open_prev | drain_prev;
    replay_busy_q = !rst && replay_busy;
    rst_q <= rst;
    hold_q <= hold;
    raw_active_q <= raw_active;
    tx_ack_done_q <= tx_ack_done;
  end

  task automatic clear_stats();
    st_words = 0;
    st_payload_words = 0;
    st_acknop_words = 0;
    st_fill_words = 0;
    st_slots = 0;
    st_payload_slots = 0;
    st_lanes = 0;
    st_lat_sum = 0;
    st_lat_max = 0;
    st_bypass_checks = 0;
    st_flushes = 0;
    st_replays = 0;
    st_retrains = 0;
    st_cycles = 0;
    st_open_cycles = 0;
    st_max_window = 0;
    st_max_occupancy = 0;
    st_separators = 0;
    st_owed_nops = 0;
    st_tail_fills = 0;
    st_credit_low_cycles = 0;
    st_round_robin = 0;
    st_pause_cycles = 0;
    st_trail_checks = 0;
    st_trail_near = 0;
    st_block_nops = 0;
    st_ready_checks = 0;
    blocks_placed = 0;
  endtask

  function automatic phase_t quiet(input logic [2:0] fmt, input logic [1:0] mux,
                                   input logic [1:0] stack_en, input logic [1:0] limit);
    phase_t p;
    p = '{default: 0};
    p.fmt = fmt;
    p.mux = mux;
    p.stack_en = stack_en;
    p.limit = limit;
    p.cycles = 3000;
    p.load0 = 1000;
    p.load1 = 1000;
    p.ack_pm = 400;
    p.drain_pm = 600;
    p.header_pm = 300;
    p.full_pm = 30;
    return p;
  endfunction

  function automatic phase_t busy(input logic [2:0] fmt, input logic [1:0] mux,
                                  input logic [1:0] stack_en, input logic [1:0] limit);
    phase_t p;
    p = quiet(fmt, mux, stack_en, limit);
    p.load0 = 200 + int'(rnd() % 800);
    p.load1 = 200 + int'(rnd() % 800);
    p.lane_random = 1;
    p.hold_pm = 150;
    p.replay_pm = 8;
    p.retrain_pm = 4;
    p.close_pm = 6;
    p.flush_pm = 60;
    p.ack_req_pm = 80;
    p.fill_pm = 60;
    p.ack_pm = 150;
    p.cycles = 4000;
    return p;
  endfunction

  // Wait for the retimer to empty, report the full count and compare the counter
  // Every charged unit has then come back except the part of a beat still in the gearbox.
  task automatic check_credit_return();
    int settle;
    int expected;
    int actual;
    settle = 0;
    while ((occupancy >= 16 * MODULES || t1_valid || stage2.valid || stage3.valid) && settle < DRAIN_LIMIT) begin
      @(posedge clk);
      settle++;
    end
    force_full = 1;
    repeat (CREDIT_DELAY + 4) @(posedge clk);
    force_full = 0;
    expected = capacity - occupancy;
    actual = int'(dut.u_credit.units_reg);
    if (actual != expected) begin
      fail($sformatf("credit count settled at %0d units, expected %0d", actual, expected));
    end
    settled_units = actual;
  endtask

  // Reset in mid-traffic, configure, run, drain and check
  task automatic run_phase(input string name, input phase_t p);
    int drain_cycles;
    phase_name = name;
    ph = p;
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    cfg_fmt <= p.fmt;
    cfg_mux <= p.mux;
    cfg_stack_en <= p.stack_en;
    cfg_partner_limit <= p.limit;
    cfg_retimer <= p.retimer;
    cfg_credits <= 9'(p.credits);
    par_tx_en <= p.parity;
    par_tx_n <= p.par_code;
    capacity = p.credits * 16;
    @(posedge clk);
    clear_stats();
    wide_left[0] = p.wide_beats;
    wide_left[1] = p.wide_beats;
    reoffer = 1;
    running = 1;
    rst <= 1'b0;
    repeat (p.cycles) @(posedge clk);
    draining = 1;
    wide_left[0] = 0;
    wide_left[1] = 0;
    drain_cycles = 0;
    while ((expect0.size() != 0 || expect1.size() != 0 || s_flit0_valid || s_flit1_valid ||
            retrain_left != 0 || may_delay != 0) && drain_cycles < DRAIN_LIMIT) begin
      @(posedge clk);
      drain_cycles++;
    end
    repeat (8) @(posedge clk);
    if (expect0.size() != 0 || expect1.size() != 0) begin
      fail($sformatf(
           "drain stalled with %0d and %0d lanes still queued", expect0.size(), expect1.size()));
    end
    if (ph.retimer) check_credit_return();
    draining = 0;
    $display("phase %-22s cycles %0d words %0d payload %0d acknop %0d fill %0d sep %0d tail %0d owed %0d",
             name, st_cycles, st_words, st_payload_words, st_acknop_words, st_fill_words,
             st_separators, st_tail_fills, st_owed_nops);
    $display("       lanes %0d latency avg %0.2f max %0d bypass checks %0d round robin checks %0d",
             st_lanes, (st_lanes != 0) ? real'(st_lat_sum) / real'(st_lanes) : 0.0, st_lat_max,
             st_bypass_checks, st_round_robin);
    $display("       flushes %0d replays %0d retrains %0d max window %0d errors so far %0d",
             st_flushes, st_replays, st_retrains, st_max_window, errors);
    if (ph.retimer) begin
      $display("       retimer buffer peak %0d of %0d units, credit-limited cycles %0d",
               st_max_occupancy, capacity, st_credit_low_cycles);
      $display("       credit count settled at %0d of %0d units", settled_units, capacity);
    end
    if (ph.parity) begin
      $display("       parity N code %0d: blocks %0d, NOP groups at a block %0d, ready checks %0d, paused %0d",
               ph.par_code, blocks_placed, st_block_nops, st_ready_checks, st_pause_cycles);
      $display("       replay look-ahead checks %0d, near a block %0d", st_trail_checks, st_trail_near);
      if (blocks_placed == 0) fail("phase placed no parity block");
      if (is_68b() && st_block_nops == 0) fail("no NOP group was issued in front of a parity block");
      if (is_68b() && st_pause_cycles == 0) fail("the flit ports never closed before a block");
    end
    if (st_payload_words == 0) fail("phase sent no payload");
    if (st_lanes == 0) fail("phase delivered no lanes");
    repeat (20 + int'(rnd() % 60)) @(posedge clk);
  endtask

  // Bursts of groups on an idle 68B link, each a count of back-to-back beats or 0 for an ACKNOP
  // Every burst that ends off a beat boundary must be followed by exactly one FILL word in the
  // first cycle open to issue, and a burst that ends on one by nothing.
  task automatic directed_phase(input string name, input phase_t p, input int plan[$]);
    int phase;
    int settle;
    longint fills;
    longint aligned;
    p.directed = 1;
    p.gearbox  = 1;
    rst <= 1'b1;
    @(posedge clk);
    phase_name = name;
    ph = p;
    repeat (2) @(posedge clk);
    if (s_flit0_valid || s_flit1_valid) fail("flit port beat left over from the previous phase");
    cfg_fmt <= p.fmt;
    cfg_mux <= p.mux;
    cfg_stack_en <= p.stack_en;
    cfg_partner_limit <= p.limit;
    cfg_retimer <= p.retimer;
    cfg_credits <= 9'(p.credits);
    par_tx_en <= 1'b0;
    capacity = p.credits * 16;
    @(posedge clk);
    clear_stats();
    dir_end_phases = '0;
    dir_fills = 0;
    dir_fills_expected = 0;
    dir_aligned_ends = 0;
    dir_reserve_fills = 0;
    dir_late_fills = 0;
    running = 1;
    rst <= 1'b0;

    // Work out the expected fills from the plan alone
    phase   = 0;
    fills   = 0;
    aligned = 0;
    foreach (plan[index]) begin
      phase = (phase + ((plan[index] > 0) ? plan[index] : 1)) % 16;
      if (phase != 0) begin
        fills++;
        phase = (phase + 1) % 16;
      end else begin
        aligned++;
      end
    end

    // Start each burst once the link is idle and, with a retimer, has credit again
    foreach (plan[index]) begin
      settle = 0;
      repeat (16) @(posedge clk);
      while ((dir_state != DIR_IDLE || !tx_may_send || !credit_ok) && settle < DRAIN_LIMIT) begin
        @(posedge clk);
        settle++;
      end
      if (settle >= DRAIN_LIMIT) fail($sformatf("burst %0d never started", index));
      dir_started = 0;
      if (plan[index] > 0) begin
        dir_kind = WORD_PAYLOAD;
        dir_words_left = plan[index];
        burst_left = plan[index];
      end else begin
        dir_kind = WORD_ACKNOP;
        dir_words_left = 1;
        ack_wanted = 1;
      end
      dir_state = DIR_BURST;
    end
    settle = 0;
    while (dir_state != DIR_IDLE && settle < DRAIN_LIMIT) begin
      @(posedge clk);
      settle++;
    end
    repeat (40) @(posedge clk);

    if (dir_fills != fills || dir_fills_expected != fills || dir_aligned_ends != aligned) begin
      fail($sformatf(
           "plan gives %0d fills and %0d aligned ends, saw %0d fills of %0d tails and %0d aligned ends",
           fills,
           aligned,
           dir_fills,
           dir_fills_expected,
           dir_aligned_ends
           ));
    end
    if (expect0.size() != 0) fail($sformatf("%0d lanes still queued", expect0.size()));
    draining = 1;
    if (ph.retimer) check_credit_return();
    draining = 0;
    $display("directed %-22s bursts %0d tails %0d fills %0d aligned ends %0d", name, plan.size(),
             dir_fills_expected, dir_fills, dir_aligned_ends);
    $display("       fills on the credit reserve %0d, fills after a hold %0d", dir_reserve_fills,
             dir_late_fills);
    $display("       words %0d payload %0d acknop %0d fill %0d errors so far %0d", st_words,
             st_payload_words, st_acknop_words, st_fill_words, errors);
    if (ph.retimer && dir_reserve_fills == 0) fail("no tail FILL was issued on the credit reserve");
    if (p.all_phases && dir_end_phases != 16'hFFFF) begin
      fail($sformatf("bursts ended at phases %b, not at all 16", dir_end_phases));
    end
    if (ph.hold_tails && dir_late_fills == 0) fail("no tail FILL had to wait for a hold");
    repeat (20) @(posedge clk);
  endtask

  // Beats past a stack's part of a unit, each of which a_partial0 or a_partial1 must flag
  // The checker counts them as expected here, and the check at every falling edge ties each
  // firing to the cycle that took such a beat.
  task automatic partial_phase(input string name, input phase_t p);
    longint taken_before[2];
    longint offered_before[2];
    longint fired_before[2];
    longint taken[2];
    longint offered[2];
    longint fired[2];
    taken_before = partial_beats;
    offered_before = wide_offered;
    for (int stack = 0; stack < 2; stack++) begin
      fired_before[stack] = longint'(dut.u_lk_txarb_chk.partial_fires[stack]);
    end
    dut.u_lk_txarb_chk.partial_expected = 2'b11;
    run_phase(name, p);
    dut.u_lk_txarb_chk.partial_expected = 2'b00;

    // Every beat offered past the part was taken, and each stack had at least one
    for (int stack = 0; stack < 2; stack++) begin
      taken[stack] = partial_beats[stack] - taken_before[stack];
      offered[stack] = wide_offered[stack] - offered_before[stack];
      fired[stack] = longint'(dut.u_lk_txarb_chk.partial_fires[stack]) - fired_before[stack];
      if (offered[stack] == 0) fail($sformatf("stack %0d was offered no beat past its part", stack));
      if (taken[stack] != offered[stack]) begin
        fail($sformatf("stack %0d: %0d beats past its part offered, %0d taken", stack,
                       offered[stack], taken[stack]));
      end
    end
    $display("       beats past the part offered %0d and %0d, taken %0d and %0d, a_partial0 fired %0d, a_partial1 fired %0d",
             offered[0], offered[1], taken[0], taken[1], fired[0], fired[1]);
  endtask

  // Full load, payload slots measured from the first cycle after warm-up
  task automatic measure_phase(input string name, input phase_t p, output real fraction,
                               output real lanes_per_cycle);
    longint slots;
    longint payload_slots;
    longint lanes;
    longint cycles;
    p.measure = 1;
    phase_name = name;
    ph = p;
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    cfg_fmt <= p.fmt;
    cfg_mux <= p.mux;
    cfg_stack_en <= p.stack_en;
    cfg_partner_limit <= p.limit;
    cfg_retimer <= p.retimer;
    cfg_credits <= 9'(p.credits);
    par_tx_en <= 1'b0;
    capacity = p.credits * 16;
    @(posedge clk);
    clear_stats();
    reoffer = 1;
    running = 1;
    rst <= 1'b0;
    repeat (200) @(posedge clk);
    slots = st_slots;
    payload_slots = st_payload_slots;
    lanes = st_lanes;
    cycles = st_cycles;
    repeat (p.cycles) @(posedge clk);
    slots = st_slots - slots;
    payload_slots = st_payload_slots - payload_slots;
    lanes = st_lanes - lanes;
    cycles = st_cycles - cycles;
    fraction = (slots != 0) ? real'(payload_slots) / real'(slots) : 0.0;
    lanes_per_cycle = (cycles != 0) ? real'(lanes) / real'(cycles) : 0.0;
    $display("measure %-22s slots %0d payload %0d fraction %0.4f payload lanes per cycle %0.3f",
             name, slots, payload_slots, fraction, lanes_per_cycle);
  endtask

  initial begin
    int unsigned seed;
    real fraction;
    real lanes_per_cycle;
    phase_t p;
    int unsigned chk_failures;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    prng_state = seed * 32'h9E3779B9 + 32'h1234567;
    if (prng_state == 0) prng_state = 1;
    $display("tb_lk_txarb seed %0d", seed);

    rst = 1'b1;
    cfg_fmt = FMT_STD;
    cfg_mux = MUX_SINGLE;
    cfg_stack_en = 2'b01;
    cfg_partner_limit = 2'b00;
    cfg_retimer = 1'b0;
    cfg_credits = 9'd0;
    cfg_valid = 1'b0;
    par_tx_en = 1'b0;
    par_tx_n = 2'd0;
    tx_may_send = 1'b0;
    stack_tx_open = 2'b00;
    stack_tx_drain = 2'b00;
    stack_flush = 2'b00;
    raw_active = 1'b0;
    hold = 1'b0;
    win_used = 7'd0;
    replay_busy = 1'b0;
    replay_tail = 1'b0;
    ack_req = 1'b0;
    tx_ack_done = 1'b0;
    gb_need_fill = 1'b0;
    t2_valid = 1'b0;
    t3_valid = 1'b0;
    charge_valid = 1'b0;
    charge_chunks = (4 + MODULES)'(16 * MODULES);
    rx_credit_valid = '0;
    rx_credit_low = '0;
    rx_credit_full_valid = '0;
    rx_credit_full = '0;
    next_serial[0] = 0;
    next_serial[1] = 32'h4000_0000;
    ph = quiet(FMT_STD, MUX_SINGLE, 2'b01, 2'b00);
    reset_models();
    repeat (4) @(posedge clk);

    // Random traffic in every mode
    run_phase("std single stack0", busy(FMT_STD, MUX_SINGLE, 2'b01, 2'b00));
    run_phase("std single stack1", busy(FMT_STD, MUX_SINGLE, 2'b10, 2'b00));
    run_phase("std static", busy(FMT_STD, MUX_STATIC, 2'b11, 2'b00));
    run_phase("std dynamic 100/100", busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00));
    run_phase("lat dynamic 50/100", busy(FMT_LAT, MUX_DYNAMIC, 2'b11, 2'b01));
    run_phase("latspare dynamic 100/50", busy(FMT_LATSPARE, MUX_DYNAMIC, 2'b11, 2'b10));
    run_phase("std dynamic 50/50", busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b11));
    run_phase("raw single", busy(FMT_RAW, MUX_SINGLE, 2'b01, 2'b00));
    run_phase("68b single stack0", busy(FMT_68B, MUX_SINGLE, 2'b01, 2'b00));
    run_phase("68b single stack1", busy(FMT_68B, MUX_SINGLE, 2'b10, 2'b00));
    run_phase("68b static", busy(FMT_68B, MUX_STATIC, 2'b11, 2'b00));
    run_phase("68b dynamic 100/100", busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b00));
    run_phase("68b dynamic 50/100", busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b01));
    run_phase("68b dynamic 100/50", busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b10));
    run_phase("68b dynamic 50/50", busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b11));

    // One stack idle, so the rules must insert NOP slots
    p = busy(FMT_STD, MUX_STATIC, 2'b11, 2'b00);
    p.load1 = 0;
    run_phase("std static one stack", p);
    p = busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b01);
    p.load1 = 0;
    run_phase("std dynamic 50 alone", p);
    p = busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b10);
    p.load0 = 0;
    run_phase("68b dynamic 50 alone", p);

    // Window pressure: acks rare and in bursts
    p = busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
    p.ack_pm = 15;
    p.load0 = 1000;
    p.load1 = 1000;
    run_phase("std window pressure", p);
    p = busy(FMT_68B, MUX_STATIC, 2'b11, 2'b00);
    p.ack_pm = 15;
    p.load0 = 1000;
    p.load1 = 1000;
    run_phase("68b window pressure", p);

    // Retimer credits, small buffers and slow drain
    p = busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
    p.retimer = 1;
    p.credits = 4 * MODULES;
    p.drain_pm = 300;
    run_phase("std retimer 4 credits", p);
    p = busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b01);
    p.retimer = 1;
    p.credits = 4 * MODULES;
    p.drain_pm = 300;
    run_phase("68b retimer 4 credits", p);
    p = busy(FMT_68B, MUX_STATIC, 2'b11, 2'b00);
    p.retimer = 1;
    p.credits = 24 * MODULES;
    p.drain_pm = 700;
    run_phase("68b retimer 24 credits", p);
    p = busy(FMT_LAT, MUX_SINGLE, 2'b01, 2'b00);
    p.retimer = 1;
    p.credits = 9 * MODULES;
    p.drain_pm = 500;
    p.retrain_pm = 10;
    run_phase("lat retimer retrains", p);
    p = busy(FMT_STD, MUX_STATIC, 2'b11, 2'b00);
    p.retimer = 1;
    p.credits = 16 * MODULES;
    p.drain_pm = 900;
    p.header_pm = 20;
    p.full_pm = 4;
    run_phase("std retimer rare headers", p);

    // Tails of lone groups and short bursts on an idle 68B link
    p = quiet(FMT_68B, MUX_SINGLE, 2'b01, 2'b00);
    p.load0 = 0;
    p.load1 = 0;
    directed_phase("68b idle bursts", p, {1, 2, 3, 7, 1, 0, 12, 3, 0, 1, 8, 1});
    p.hold_tails = 1;
    directed_phase("68b idle bursts, held tails", p, {1, 2, 3, 7, 1, 0, 12, 3, 0, 1, 8, 1});
    p.hold_tails = 0;
    p.hold_pm = 300;
    directed_phase("68b idle bursts, hold", p, {1, 2, 3, 7, 1, 0, 12, 3, 0, 1, 8, 1});
    p = quiet(FMT_68B, MUX_SINGLE, 2'b01, 2'b00);
    p.load0 = 0;
    p.load1 = 0;
    p.retimer = 1;
    p.credits = 3 * MODULES;
    directed_phase("68b idle, 3 credits", p, {1, 1, 0, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1});

    // Random traffic with the gearbox's own fill request
    p = busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b01);
    p.gearbox = 1;
    run_phase("68b gearbox request", p);
    p = busy(FMT_68B, MUX_STATIC, 2'b11, 2'b00);
    p.gearbox = 1;
    p.retimer = 1;
    p.credits = 4 * MODULES;
    p.drain_pm = 300;
    run_phase("68b gearbox, 4 credits", p);
    p = busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
    p.gearbox = 1;
    run_phase("std gearbox request", p);

    // A burst ending at every phase of the beat, from a plan worked out here
    p = quiet(FMT_68B, MUX_SINGLE, 2'b01, 2'b00);
    p.load0 = 0;
    p.load1 = 0;
    p.all_phases = 1;
    begin
      int plan[$];
      int phase;
      phase = 0;
      for (int target = 0; target < 16; target++) begin
        int groups;
        groups = (target - phase + 16) % 16;
        if (groups == 0) groups = 16;
        plan.push_back(groups);
        phase = (target == 0) ? 0 : target + 1;
      end
      directed_phase("68b tail at every phase", p, plan);
      p.hold_tails = 1;
      directed_phase("68b held tail at every phase", p, plan);
    end

    // Credit reserve against gearbox requests at any time
    p = busy(FMT_68B, MUX_SINGLE, 2'b01, 2'b00);
    p.retimer = 1;
    p.credits = 4 * MODULES;
    p.drain_pm = 200;
    p.fill_pm = 400;
    p.replay_pm = 20;
    run_phase("68b 4 credits, fill requests", p);
    p = busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
    p.retimer = 1;
    p.credits = 3 * MODULES;
    p.drain_pm = 200;
    p.fill_pm = 400;
    run_phase("std 3 credits, fill requests", p);

    // Parity blocks at N = 1, 2 and 4
    // Retrains restart the block count, so they are rare here except at N = 1.
    for (int code = 0; code < 4; code++) begin
      p = busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b00);
      p.parity = 1;
      p.par_code = 2'(code);
      p.load0 = 600;
      p.load1 = 600;
      p.hold_pm = 30;
      p.gearbox = 1;
      p.retrain_pm = (code == 0) ? 2 : 0;
      p.cycles = (code == 0) ? 4000 : 3000 * code;
      run_phase($sformatf("68b parity code %0d", code), p);
    end
    p = quiet(FMT_68B, MUX_SINGLE, 2'b01, 2'b00);
    p.parity = 1;
    p.par_code = 2'd0;
    p.load0 = 150;
    p.lane_random = 1;
    p.gearbox = 1;
    p.ack_req_pm = 50;
    p.cycles = 12000;
    run_phase("68b parity N=1 light load", p);
    p = busy(FMT_68B, MUX_STATIC, 2'b11, 2'b00);
    p.parity = 1;
    p.par_code = 2'd1;
    p.retimer = 1;
    p.credits = 6 * MODULES;
    p.drain_pm = 900;
    p.retrain_pm = 0;
    p.cycles = 8000;
    run_phase("68b parity N=2, 6 credits", p);
    for (int code = 0; code < 3; code++) begin
      p = busy(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
      p.parity = 1;
      p.par_code = 2'(code);
      p.load0 = 800;
      p.load1 = 800;
      p.gearbox = 1;
      p.retrain_pm = 0;
      p.cycles = 2000 * (code + 1);
      run_phase($sformatf("std parity code %0d", code), p);
    end

    // Beats past the part of a unit that each stack may use
    // In the 256-byte formats a one-module beat holds one flit, so it can never break the rule.
    p = busy(FMT_68B, MUX_STATIC, 2'b11, 2'b00);
    p.wide_beats = 3;
    partial_phase("68b static, wide beats", p);
    p = busy(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b11);
    p.wide_beats = 3;
    partial_phase("68b 50/50, wide beats", p);
    if (MODULES > 1) begin
      p = busy(FMT_STD, MUX_STATIC, 2'b11, 2'b00);
      p.wide_beats = 3;
      partial_phase("std static, wide beats", p);
    end

    // Full-load payload slot fraction
    p = quiet(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
    measure_phase("std dynamic 100/100", p, fraction, lanes_per_cycle);
    if (fraction < 0.999) fail("std dynamic full load left payload slots empty");
    p = quiet(FMT_STD, MUX_STATIC, 2'b11, 2'b00);
    measure_phase("std static", p, fraction, lanes_per_cycle);
    if (fraction < 0.999) fail("std static full load left payload slots empty");
    p = quiet(FMT_STD, MUX_SINGLE, 2'b01, 2'b00);
    measure_phase("std single", p, fraction, lanes_per_cycle);
    if (fraction < 0.999) fail("std single full load left payload slots empty");
    p = quiet(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b11);
    measure_phase("std dynamic 50/50", p, fraction, lanes_per_cycle);
    if (fraction < 0.999) fail("std dynamic 50/50 full load left payload slots empty");
    p = quiet(FMT_STD, MUX_DYNAMIC, 2'b11, 2'b00);
    p.hold_pm = 63;
    measure_phase("std dynamic, hold 1/16", p, fraction, lanes_per_cycle);
    if (fraction < 0.999) fail("std dynamic with hold left payload slots empty");
    p = quiet(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b00);
    p.hold_gearbox = 1;
    measure_phase("68b dynamic 100/100", p, fraction, lanes_per_cycle);
    if (lanes_per_cycle < 3.70 * MODULES) fail("68b full load below 3.70 payload flits per beat per module");
    p = quiet(FMT_68B, MUX_STATIC, 2'b11, 2'b00);
    p.hold_gearbox = 1;
    measure_phase("68b static", p, fraction, lanes_per_cycle);
    if (lanes_per_cycle < 3.70 * MODULES) begin
      fail("68b static full load below 3.70 payload flits per beat per module");
    end
    p = quiet(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b01);
    p.hold_gearbox = 1;
    measure_phase("68b dynamic 50/100", p, fraction, lanes_per_cycle);
    if (lanes_per_cycle < 3.70 * MODULES) begin
      fail("68b 50/100 full load below 3.70 payload flits per beat per module");
    end
    p = quiet(FMT_68B, MUX_DYNAMIC, 2'b11, 2'b00);
    p.hold_gearbox = 1;
    p.lane_random = 1;
    measure_phase("68b random lane valids", p, fraction, lanes_per_cycle);

    // Three credits per module in 68B format
    // A group and the reserve for its tail need 34 chunks, and the tail of a FILL word waiting in
    // the gearbox holds up to 15 charged chunks that the retimer never sees. With 48 chunks of
    // credit the link keeps going only because a word that ends on a beat boundary needs no
    // reserve. Every figure here is per module, and the pool holds the modules' sum.
    p = busy(FMT_68B, MUX_SINGLE, 2'b01, 2'b00);
    p.retimer = 1;
    p.credits = 3 * MODULES;
    p.drain_pm = 200;
    p.fill_pm = 400;
    p.replay_pm = 20;
    run_phase("68b 3 credits, fill requests", p);

    rst <= 1'b1;
    running = 0;
    repeat (3) @(posedge clk);

    chk_failures = dut.u_lk_txarb_chk.failures;
    for (int stack = 0; stack < 2; stack++) begin
      if (dut.u_lk_txarb_chk.partial_fires[stack] == 0) begin
        fail($sformatf("a_partial%0d never fired", stack));
      end
    end
    $display("beats offered in the first cycle after a reset: %0d", st_first_offers);
    if (st_first_offers == 0) fail("no beat was offered in the first cycle after a reset");
    if (errors == 0 && chk_failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d testbench errors, %0d assertion failures", errors, chk_failures);
    end
    $finish;
  end

  // Tie every firing of a_partial0 and a_partial1 to a beat past the part
  // The falling edge comes after the checker's action blocks of the rising edge.
  always @(negedge clk) begin
    for (int stack = 0; stack < 2; stack++) begin
      if (longint'(dut.u_lk_txarb_chk.partial_fires[stack]) != partial_beats[stack]) begin
        fail($sformatf("a_partial%0d fired %0d times for %0d beats past the part", stack,
                       dut.u_lk_txarb_chk.partial_fires[stack], partial_beats[stack]));
        partial_beats[stack] = longint'(dut.u_lk_txarb_chk.partial_fires[stack]);
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (700000) @(posedge clk);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
