// Transmit retry unit testbench

module tb_lk_txretry;
  `include "lk_defs.vh"

`ifdef TB_MODULES
  localparam int MODULES = `TB_MODULES;
`else
  localparam int MODULES = 1;
`endif
  localparam int ModuleW = `LK_DATA_W;
  localparam int DataW = ModuleW * MODULES;
  localparam int Lanes = `LK_LANES * MODULES;
  localparam int KindW = 2 * Lanes;
  localparam int PartW = 512 * MODULES;
  localparam int ChargeW = (MODULES > 1) ? 6 : 5;
  localparam int LaneW = `LK_LANE_W;
  localparam int Window = 64;
  localparam int DrainLimit = 20000;
  localparam int PrintLimit = 20;
  localparam logic [8:0] TimerMax = 9'h1FF;

  typedef enum int {
    PH_IDLE,
    PH_WAIT,
    PH_LEAD,
    PH_UNIT
  } phase_e;

  // One stored unit, as the model keeps it
  typedef struct {
    logic [DataW-1:0] data;
    logic [KindW-1:0] kind;
    logic [Lanes-1:0] stack;
    logic sep;
    int unsigned index;
  } unit_t;

  // Inputs of one cycle, replayed into the model a cycle later
  typedef struct {
    bit take;
    bit t1_unit;
    logic [DataW-1:0] t1_data;
    logic [KindW-1:0] t1_kind;
    logic [Lanes-1:0] t1_stack;
    bit ack_valid;
    logic [7:0] ack_num;
    bit ack_nak;
    bit may_send;
    bit active;
    bit hold;
    bit credit;
    bit fill;
    bit near;
  } cycle_t;

  // A word on its way to the remote receiver
  typedef struct {
    longint due;
    bit bad;
    bit unit;
    bit expl;
    logic [7:0] seq;
    logic [DataW-1:0] data;
  } flight_t;

  // An ack header on its way back
  typedef struct {
    longint due;
    logic [7:0] num;
    bit nak;
  } ack_t;

  // Scenario settings
  typedef struct {
    string name;
    logic [2:0] fmt;
    bit retry;
    int cycles;
    int load_pm;
    int nop_pm;
    int hold_pm;
    int credit_pm;
    int corrupt_pm;
    int ack_loss_pm;
    int ack_pm;
    int twin_pm;
    int bogus_pm;
    int retrain_pm;
    int near_pm;
    logic [8:0] threshold;
    int delay;
    bit need_window;
    bit need_nak;
    bit need_repeat;
    bit need_timeout;
    bit need_replay_shape;
    bit need_roll;
    bit need_resume;
  } scenario_t;

  logic clk = 1'b0;
  logic rst;

  // DUT inputs
  logic t1_valid;
  logic [DataW-1:0] t1_data;
  logic [KindW-1:0] t1_kind;
  logic [Lanes-1:0] t1_stack;
  logic [1:0] t1_unit_stack;
  logic hold;
  logic [2:0] cfg_fmt;
  logic cfg_retry;
  logic raw_active;
  logic tx_may_send;
  logic raw_reset_seen;
  logic credit_ok;
  logic fill_ok;
  logic trail_near;
  logic replay_tail;
  logic rx_ack_valid;
  logic [7:0] rx_ack_num;
  logic rx_ack_nak;
  logic [8:0] replay_threshold;

  // DUT outputs
  logic t2_valid;
  logic [DataW-1:0] t2_data;
  logic [KindW-1:0] t2_kind;
  logic [Lanes-1:0] t2_stack;
  logic t2_unit;
  logic [7:0] t2_seq;
  logic t2_explicit;
  logic [PartW-1:0] t2_crc_part;
  logic [6:0] win_used;
  logic replay_busy;
  logic charge_valid;
  logic [ChargeW-1:0] charge_chunks;
  logic [1:0] stack_unacked;
  logic retrain_req;
  logic ev_replay;
  logic ce_replay_timeout;
  logic ce_replay_roll;
  logic ue_ack_window;

  lk_txretry #(
      .MODULES(MODULES)
  ) dut (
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

  // Stacks of the T1 word's payload lanes, as the arbiter registers them
  always_comb begin
    t1_unit_stack = 2'b00;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (t1_valid && (t1_kind[2*lane+:2] == `LK_KIND_PAYLOAD))
        t1_unit_stack[t1_stack[lane]] = 1'b1;
    end
  end

  // Stage-1 CRC partials of each module slot of the T2 word
  logic [PartW-1:0] crc_part_expect;

  for (genvar slot = 0; slot < MODULES; slot++) begin : g_slot_crc
    lk_crc_s1 #(
        .COVER_RESERVED(0)
    ) u_crc_s1 (
        .data(t2_data[slot*ModuleW+:ModuleW]),
        .fmt (cfg_fmt),
        .part(crc_part_expect[slot*512+:512])
    );
  end

  always #1 clk = ~clk;

  int errors = 0;
  longint cycle = 0;
  scenario_t sc;
  bit running = 1'b0;
  bit offering = 1'b0;

  // Report a mismatch, the first few in full
  function automatic void fail(string what);
    errors++;
    if (errors <= PrintLimit) $display("  ERROR cycle %0d [%s]: %s", cycle, sc.name, what);
  endfunction

  function automatic bit chance(int per_mille);
    return ($urandom_range(999) < per_mille);
  endfunction

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bit fmt_68b();
    return sc.fmt == `LK_FMT_68B;
  endfunction

  // Every numbered unit carries its own number in 68B format and in a two-module build
  function automatic bit all_explicit();
    return fmt_68b() || (MODULES > 1);
  endfunction

  function automatic bit retry_on();
    return sc.retry && (sc.fmt != `LK_FMT_RAW);
  endfunction

  // Module slots of a word that hold a payload flit
  function automatic logic [MODULES-1:0] slot_payload(logic [KindW-1:0] kind);
    logic [MODULES-1:0] slots = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (kind[2*lane+:2] == `LK_KIND_PAYLOAD) slots[lane/4] = 1'b1;
    end
    return slots;
  endfunction

  // One unit of two module slots with at least one payload slot
  // Either slot may be the only payload slot. A 256B payload slot is one flit of one stack, and
  // a 68B one holds one to four flits from lane 0 of its group, each of either stack.
  function automatic void slot_pair(output logic [DataW-1:0] data, output logic [KindW-1:0] kind,
                                    output logic [Lanes-1:0] stack);
    int pattern = $urandom_range(3);
    data  = random_data();
    kind  = '0;
    stack = '0;
    for (int slot = 0; slot < MODULES; slot++) begin
      bit payload = (pattern < 2) || (pattern - 2 == slot);
      int lanes = !payload ? 0 : fmt_68b() ? $urandom_range(4, 1) : 4;
      bit flit_stack = 1'($urandom_range(1));
      logic [1:0] nop_kind = (!fmt_68b() && chance(500)) ? `LK_KIND_ACKNOP : `LK_KIND_FILL;
      for (int index = 0; index < 4; index++) begin
        int lane = 4 * slot + index;
        if (index < lanes) begin
          kind[2*lane+:2] = `LK_KIND_PAYLOAD;
          stack[lane] = fmt_68b() ? 1'($urandom_range(1)) : flit_stack;
        end else begin
          kind[2*lane+:2] = nop_kind;
          data[lane*LaneW+:LaneW] = '0;
        end
      end
    end
  endfunction

  // Offered units, in the order the block took them
  logic [DataW-1:0] offered[int unsigned];
  int unsigned offered_count;
  int unsigned delivered_count;

  // Go-back-N reference model
  unit_t m_units[$];
  logic [7:0] m_next;
  logic [7:0] m_una;
  phase_e m_phase;
  logic [7:0] m_ptr;
  bit m_first;
  bit m_sep_sent;
  bit m_explicit;
  bit m_tail;
  bit m_unit_sent;
  bit m_nop_seen;
  bit m_nak_late;
  logic [8:0] m_timer;
  int m_count;
  cycle_t m_prev;
  bit m_prev_valid;

  // Expected pulses for the cycle after a step
  bit x_replay;
  bit x_timeout;
  bit x_roll;
  bit x_ue;

  // Statistics
  int st_replays;
  int st_timeouts;
  int st_rolls;
  int st_naks;
  int st_twins;
  int st_retrains;
  int st_seps;
  int st_skips;
  int st_bogus;
  int st_nak_mid;
  int st_resumes;
  int st_max_window;
  int st_tail_fills;
  int st_near_trails;
  int st_slot_units[1<<MODULES];
  int st_nop_units;
  int st_max_slots;

  function automatic void model_reset();
    m_units.delete();
    m_next = 8'd0;
    m_una = 8'd0;
    m_phase = PH_IDLE;
    m_tail = 1'b0;
    m_ptr = 8'd0;
    m_first = 1'b1;
    m_sep_sent = 1'b0;
    m_explicit = 1'b1;
    m_timer = 9'd0;
    m_count = 0;
    m_prev_valid = 1'b0;
    m_nop_seen = 1'b0;
    m_nak_late = 1'b0;
    x_replay = 1'b0;
    x_timeout = 1'b0;
    x_roll = 1'b0;
    x_ue = 1'b0;
  endfunction

  function automatic int unacked();
    return m_units.size();
  endfunction

  // Compare a loaded word with what the model expects
  function automatic void expect_word(string what, bit unit, logic [7:0] seq, bit expl,
                                      logic [DataW-1:0] data, logic [KindW-1:0] kind,
                                      logic [Lanes-1:0] stack);
    if (t2_unit !== unit) begin
      fail($sformatf("%s: t2_unit %0b, expected %0b", what, t2_unit, unit));
      return;
    end
    if (unit) begin
      if (t2_seq !== seq) fail($sformatf("%s: seq %0d, expected %0d", what, t2_seq, seq));
      if (t2_explicit !== expl)
        fail($sformatf("%s: explicit %0b, expected %0b (seq %0d)", what, t2_explicit, expl, seq));
      if (t2_data !== data) fail($sformatf("%s: data of seq %0d differs", what, seq));
      if (t2_kind !== kind) fail($sformatf("%s: kind %h, expected %h", what, t2_kind, kind));
      if (t2_stack !== stack) fail($sformatf("%s: stack %h, expected %h", what, t2_stack, stack));
    end else begin
      if (t2_kind !== kind) fail($sformatf("%s: NOP kind %h, expected %h", what, t2_kind, kind));
      if (t2_data !== data) fail($sformatf("%s: NOP data differs", what));
    end
  endfunction

  // Next word the replay sequencer owes, in a cycle where it may send
  // A pointer left behind by acks moves to the oldest unit in a cycle of its
  // own, with a FILL NOP. The trailing NOP repeats while the arbiter reports
  // the stream near a parity block.
  function automatic void replay_cycle(bit loaded, bit near);
    logic [7:0] offset;
    case (m_phase)
      PH_LEAD: begin
        if (!loaded) begin
          fail("leading NOP not loaded");
          return;
        end
        expect_word("leading NOP", 1'b0, 8'd0, 1'b0, '0, '0, '0);
        m_phase = PH_UNIT;
        m_explicit = 1'b1;
      end
      PH_UNIT: begin
        offset = m_ptr - m_una;
        if (!loaded) begin
          fail("replay word not loaded");
          return;
        end
        if (offset > 8'(unacked())) begin
          expect_word("NOP of the cycle that skips freed units", 1'b0, 8'd0, 1'b0, '0, '0, '0);
          m_ptr = m_una;
          m_explicit = 1'b1;
          m_sep_sent = 1'b1;
          st_skips++;
          return;
        end
        if (offset == 8'(unacked())) begin
          expect_word("trailing NOP", 1'b0, 8'd0, 1'b0, '0, '0, '0);
          if (near) st_near_trails++;
          else m_phase = PH_IDLE;
        end else if (m_units[offset].sep && !m_first && !m_sep_sent) begin
          expect_word("separator NOP", 1'b0, 8'd0, 1'b0, '0, '0, '0);
          m_sep_sent = 1'b1;
          st_seps++;
        end else begin
          expect_word("replayed unit", 1'b1, m_ptr, all_explicit() || m_explicit,
                      m_units[offset].data, m_units[offset].kind, m_units[offset].stack);
          m_ptr = m_ptr + 8'd1;
          m_first = 1'b0;
          m_sep_sent = 1'b0;
          m_explicit = !m_explicit;
          m_unit_sent = 1'b1;
        end
      end
      default: fail($sformatf("word loaded into T2 with no replay running (seq %0d)", t2_seq));
    endcase
  endfunction

  // Word behind a replayed unit on the credit reserve
  // Only a NOP goes, and where a unit is due a FILL NOP takes its place.
  function automatic void replay_fill_cycle(bit loaded, bit near);
    logic [7:0] offset;
    if (!loaded) begin
      fail("no word behind a replayed unit on the credit reserve");
      return;
    end
    if (m_phase == PH_LEAD) begin
      expect_word("leading NOP", 1'b0, 8'd0, 1'b0, '0, '0, '0);
      m_phase = PH_UNIT;
      m_explicit = 1'b1;
      return;
    end
    offset = m_ptr - m_una;
    if (offset == 8'(unacked())) begin
      expect_word("trailing NOP", 1'b0, 8'd0, 1'b0, '0, '0, '0);
      if (near) st_near_trails++;
      else m_phase = PH_IDLE;
    end else begin
      expect_word("FILL NOP behind a replayed unit", 1'b0, 8'd0, 1'b0, '0, '0, '0);
      m_sep_sent = 1'b1;
      st_tail_fills++;
    end
  endfunction

  function automatic void start_replay(logic [7:0] from);
    m_phase = PH_LEAD;
    m_ptr = from;
    m_first = 1'b1;
    m_sep_sent = 1'b0;
    m_explicit = 1'b1;
  endfunction

  // Step the model over cycle r, with the word (if any) that it put into T2
  function automatic void model_step(cycle_t r, bit loaded);
    phase_e phase_before = m_phase;
    logic [7:0] ptr_before = m_ptr;
    bit explicit_before = m_explicit;
    int unacked_before = unacked();
    logic [7:0] offset;
    bit in_window;
    bit progress;
    bit nak_ok;
    bit repeat_nak;
    bit nak_replay;
    bit nak_late;
    bit took_unit;
    int kept;
    logic [7:0] una_before = m_una;
    bit timer_fire;
    bit request;
    bit resume;
    int base;
    unit_t unit;

    x_replay = 1'b0;
    x_timeout = 1'b0;
    x_roll = 1'b0;
    x_ue = 1'b0;

    // Raw format: every word passes straight through
    if (!retry_on()) begin
      if (r.take && r.active) begin
        if (!loaded) fail("raw word not loaded into T2");
        else expect_word("raw word", r.t1_unit, 8'd0, 1'b0, r.t1_data, r.t1_kind, r.t1_stack);
        if (r.t1_unit) offered[offered_count++] = r.t1_data;
      end else if (loaded) fail("raw word from nowhere");
      return;
    end

    // Word from T1, numbered whenever hold is low
    if (r.take) begin
      if (r.t1_unit) begin
        if (unacked() >= Window) fail("T1 unit with a full window");
        unit.data = r.t1_data;
        unit.kind = r.t1_kind;
        unit.stack = r.t1_stack;
        unit.sep = m_nop_seen;
        unit.index = offered_count;
        offered[offered_count++] = r.t1_data;
        m_units.push_back(unit);
        st_slot_units[slot_payload(r.t1_kind)]++;
        if (r.active) begin
          m_unit_sent = 1'b1;
          if (!loaded) fail("new unit not loaded into T2");
          else
            expect_word("new unit", 1'b1, m_next, all_explicit() || m_explicit, r.t1_data,
                        r.t1_kind, r.t1_stack);
          m_explicit = !m_explicit;
        end else if (loaded) fail("unit loaded into T2 while the link is down");
        m_next = m_next + 8'd1;
      end else if (r.active) begin
        st_nop_units++;
        if (!loaded) fail("NOP word not loaded into T2");
        else expect_word("NOP word", 1'b0, 8'd0, 1'b0, r.t1_data, r.t1_kind, r.t1_stack);
      end
    end else if (!r.hold && r.credit && r.may_send && (m_phase == PH_LEAD || m_phase == PH_UNIT)) begin
      replay_cycle(loaded, r.near);
    end else if (!r.hold && r.fill && m_tail && r.may_send &&
                 (m_phase == PH_LEAD || m_phase == PH_UNIT)) begin
      replay_fill_cycle(loaded, r.near);
    end else if (loaded) begin
      fail($sformatf("word loaded into T2 with no replay word due (seq %0d)", t2_seq));
    end

    // A unit stored from here on follows a NOP word when the last word in T2 was one
    if (!r.active) m_nop_seen = 1'b0;
    else if (loaded) m_nop_seen = !t2_unit;

    // Ack or NAK
    // A NAK that only the unit taken in this cycle keeps from emptying the window starts its
    // replay a cycle later, from the oldest unit, unless a NAK of that cycle decides alone.
    took_unit = r.take && r.t1_unit;
    progress = 1'b0;
    nak_ok = 1'b0;
    nak_replay = 1'b0;
    if (r.ack_valid) begin
      offset = r.ack_num - (m_una - 8'd1);
      in_window = offset <= 8'(unacked_before);
      if (!in_window) begin
        x_ue = 1'b1;
      end else begin
        progress = offset != 8'd0;
        repeat (int'(offset)) void'(m_units.pop_front());
        m_una = m_una + offset;
        nak_ok = r.ack_nak && r.active && (phase_before != PH_WAIT);
        repeat_nak = ((phase_before == PH_LEAD) || (phase_before == PH_UNIT)) &&
            (ptr_before == m_una) && (explicit_before || (MODULES > 1));
        if (nak_ok) st_naks++;
        if (nak_ok && repeat_nak) st_twins++;
        kept = unacked() - (took_unit ? 1 : 0);
        nak_replay = nak_ok && !repeat_nak && (kept != 0);
        if (nak_replay && ((phase_before == PH_LEAD) || (phase_before == PH_UNIT))) st_nak_mid++;
        if (nak_ok && (kept == 0)) m_explicit = 1'b1;
      end
    end
    kept = unacked() - (took_unit ? 1 : 0);
    nak_late = m_nak_late && r.active && (phase_before != PH_WAIT) && !nak_ok && (kept != 0);
    m_nak_late = nak_ok && !repeat_nak && (kept == 0) && took_unit;

    // Replay timer, count and rollover
    timer_fire = r.may_send && (phase_before != PH_WAIT) && (unacked_before != 0) &&
        (m_timer >= sc.threshold) && !progress && !nak_ok;
    request = nak_replay || nak_late || timer_fire;
    base = progress ? 0 : m_count;
    resume = (phase_before == PH_WAIT) && r.may_send;
    if (timer_fire) begin
      x_timeout = 1'b1;
      st_timeouts++;
    end
    if (request && base == 3) begin
      x_roll = 1'b1;
      st_rolls++;
    end else if (request) begin
      x_replay = 1'b1;
      st_replays++;
      start_replay(nak_replay ? m_una : una_before);
    end
    if (progress || request || resume) m_timer = 9'd0;
    else if (r.may_send && (unacked_before != 0) && (m_timer != TimerMax)) m_timer = m_timer + 9'd1;
    m_count = resume ? 0 : (request ? ((base + 1) % 4) : base);

    // Link state
    if (resume) begin
      if (unacked() != 0) begin
        start_replay(m_una);
        x_replay = 1'b1;
        st_replays++;
        st_resumes++;
      end else begin
        m_phase = PH_IDLE;
        m_explicit = 1'b1;
      end
    end
    if (!r.active) begin
      m_phase = PH_WAIT;
      m_explicit = 1'b1;
    end
  endfunction

  // Remote receiver, written from the receive rules
  flight_t channel[$];
  ack_t returns[$];
  logic [7:0] r_expected;
  bit r_episode;
  bit r_last_valid;
  logic [7:0] r_last;
  bit r_nak_pending;
  bit r_ack_force;
  logic [7:0] r_done_ack;
  longint last_due;
  longint last_ack_due;

  function automatic void remote_reset();
    channel.delete();
    returns.delete();
    r_expected = 8'd0;
    r_episode = 1'b0;
    r_last_valid = 1'b0;
    r_last = 8'd0;
    r_nak_pending = 1'b0;
    r_ack_force = 1'b0;
    r_done_ack = 8'hFF;
    last_due = 0;
    last_ack_due = 0;
    delivered_count = 0;
  endfunction

  function automatic void remote_episode();
    if (!r_episode) begin
      r_episode = 1'b1;
      r_nak_pending = 1'b1;
    end
    r_last_valid = 1'b0;
  endfunction

  function automatic void remote_take(flight_t word);
    logic [7:0] number;
    logic [7:0] distance;
    if (word.bad) begin
      remote_episode();
      return;
    end
    if (!word.unit) return;
    if (!word.expl && (r_episode || !r_last_valid)) begin
      if (!r_episode) remote_episode();
      return;
    end
    number = word.expl ? word.seq : r_last + 8'd1;
    if (number !== word.seq)
      fail($sformatf("remote derived number %0d for seq %0d", number, word.seq));
    distance = number - r_expected;
    if (distance == 8'd0) begin
      if (!offered.exists(delivered_count)) fail("remote delivered a unit never offered");
      else if (word.data !== offered[delivered_count])
        fail($sformatf("remote unit %0d data differs", delivered_count));
      else offered.delete(delivered_count);
      delivered_count++;
      r_expected = r_expected + 8'd1;
      r_last = number;
      r_last_valid = 1'b1;
      r_episode = 1'b0;
    end else if (distance[7]) begin
      r_ack_force = 1'b1;
      if (!r_episode) begin
        r_last = number;
        r_last_valid = 1'b1;
      end
    end else if (!r_episode) begin
      remote_episode();
    end
  endfunction

  // Send one ack header back; it counts as sent even when the channel loses it
  function automatic void remote_send_ack(bit twin);
    ack_t header;
    header.num   = r_expected - 8'd1;
    header.nak   = r_nak_pending;
    last_ack_due = (cycle + sc.delay > last_ack_due) ? cycle + sc.delay : last_ack_due + 1;
    header.due   = last_ack_due;
    if (!chance(sc.ack_loss_pm)) begin
      returns.push_back(header);
      if (twin) begin
        header.due   = header.due + 1;
        last_ack_due = header.due;
        returns.push_back(header);
      end
    end
    r_done_ack = header.num;
    if (header.nak && (!r_episode || header.num == r_expected - 8'd1)) r_nak_pending = 1'b0;
    r_ack_force = 1'b0;
  endfunction

  // Stimulus and checks, once per clock
  int down_left;
  int up_delay;

  function automatic void drive_idle();
    t1_valid <= 1'b0;
    t1_data <= '0;
    t1_kind <= '0;
    t1_stack <= '0;
    rx_ack_valid <= 1'b0;
    rx_ack_num <= 8'h00;
    rx_ack_nak <= 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (running && !rst) begin
      cycle_t now;
      bit window_ok;
      bit issue_payload;
      bit issue_nop;
      bit may_issue;
      flight_t word;
      int lanes;
      logic [DataW-1:0] data;
      logic [KindW-1:0] kind;
      logic [Lanes-1:0] stack;
      logic [1:0] model_stacks;
      int slots;
      ack_t header;

      // Check the step of the previous cycle
      if (m_prev_valid) begin
        m_unit_sent = 1'b0;
        model_step(m_prev, charge_valid);
        if (!m_prev.active) m_tail = 1'b0;
        else if (!m_prev.hold && charge_valid) m_tail = m_unit_sent;
        if (replay_tail !== m_tail)
          fail($sformatf("replay_tail %0b, model %0b", replay_tail, m_tail));
        // A word still in T2 when the link drops is flushed with the rest
        if (charge_valid && retry_on() && raw_active) begin
          word.bad  = chance(sc.corrupt_pm);
          word.unit = t2_unit;
          word.expl = t2_explicit;
          word.seq  = t2_seq;
          word.data = t2_data;
          last_due  = (cycle + sc.delay > last_due) ? cycle + sc.delay : last_due + 1;
          word.due  = last_due;
          channel.push_back(word);
        end
        if (charge_valid && !retry_on() && t2_unit) delivered_count++;
      end

      // Compare the control outputs
      if (int'(win_used) > st_max_window) st_max_window = int'(win_used);
      if (retry_on()) begin
        if (win_used !== 7'(unacked()))
          fail($sformatf("win_used %0d, model %0d", win_used, unacked()));
        if (replay_busy !== (m_phase != PH_IDLE))
          fail($sformatf("replay_busy %0b, model phase %s", replay_busy, m_phase.name()));
        model_stacks = 2'b00;
        slots = 0;
        foreach (m_units[i]) begin
          slots += $countones(slot_payload(m_units[i].kind));
          for (int lane = 0; lane < Lanes; lane++) begin
            if (m_units[i].kind[lane*2+:2] == `LK_KIND_PAYLOAD)
              model_stacks[m_units[i].stack[lane]] = 1'b1;
          end
        end
        if (slots > st_max_slots) st_max_slots = slots;
        if (stack_unacked !== model_stacks)
          fail($sformatf("stack_unacked %b, model %b", stack_unacked, model_stacks));
      end
      if (m_prev_valid) begin
        if (ev_replay !== x_replay)
          fail($sformatf("ev_replay %0b, expected %0b", ev_replay, x_replay));
        if (ce_replay_timeout !== x_timeout)
          fail($sformatf("ce_replay_timeout %0b, expected %0b", ce_replay_timeout, x_timeout));
        if (ce_replay_roll !== x_roll)
          fail($sformatf("ce_replay_roll %0b, expected %0b", ce_replay_roll, x_roll));
        if (retrain_req !== x_roll)
          fail($sformatf("retrain_req %0b, expected %0b", retrain_req, x_roll));
        if (ue_ack_window !== x_ue)
          fail($sformatf("ue_ack_window %0b, expected %0b", ue_ack_window, x_ue));
      end
      if (charge_valid && (t2_crc_part !== crc_part_expect))
        fail("CRC partials of the T2 word differ from those of its module slots");
      if (charge_valid && (int'(charge_chunks) != (fmt_68b() ? 17 : 16) * MODULES))
        fail($sformatf("charge of %0d chunks", charge_chunks));

      // Record this cycle's inputs for the model
      now.take = t1_valid && !hold;
      now.t1_unit = t1_valid && (slot_payload(t1_kind) != '0);
      now.t1_data = t1_data;
      now.t1_kind = t1_kind;
      now.t1_stack = t1_stack;
      now.ack_valid = rx_ack_valid;
      now.ack_num = rx_ack_num;
      now.ack_nak = rx_ack_nak;
      now.may_send = tx_may_send;
      now.active = raw_active;
      now.hold = hold;
      now.credit = credit_ok;
      now.fill = fill_ok;
      now.near = trail_near;
      m_prev = now;
      m_prev_valid = 1'b1;

      // Remote receiver: take arrived words, answer with acks
      while (channel.size() != 0 && channel[0].due <= cycle) remote_take(channel.pop_front());
      if ((r_expected - 8'd1 != r_done_ack) || r_nak_pending || r_ack_force) begin
        if (chance(sc.ack_pm)) remote_send_ack(chance(sc.twin_pm));
      end

      // Deliver one ack header per cycle, or now and then one outside the window
      drive_idle();
      if (chance(sc.bogus_pm) && raw_active) begin
        rx_ack_valid <= 1'b1;
        rx_ack_num   <= m_una - 8'd2 - 8'($urandom_range(60));
        rx_ack_nak   <= 1'($urandom_range(1));
        st_bogus++;
      end else if (returns.size() != 0 && returns[0].due <= cycle && raw_active) begin
        header = returns.pop_front();
        rx_ack_valid <= 1'b1;
        rx_ack_num   <= header.num;
        rx_ack_nak   <= header.nak;
      end

      // Arbiter: T1 keeps its word only under hold
      if (!hold) begin
        may_issue = tx_may_send && !replay_busy && offering;
        window_ok = (int'(win_used) + ((t1_valid && now.t1_unit) ? 1 : 0)) < Window;
        issue_payload = may_issue && (!retry_on() || window_ok) && chance(sc.load_pm);
        issue_nop = may_issue && !issue_payload && retry_on() && chance(sc.nop_pm);
        if (issue_payload && (MODULES > 1)) begin
          slot_pair(data, kind, stack);
          t1_valid <= 1'b1;
          t1_data  <= data;
          t1_kind  <= kind;
          t1_stack <= stack;
        end else if (issue_payload) begin
          data  = random_data();
          kind  = {Lanes{`LK_KIND_PAYLOAD}};
          stack = {Lanes{1'($urandom_range(1))}};
          if (fmt_68b()) begin
            lanes = $urandom_range(4, 1);
            for (int lane = 0; lane < 4; lane++) begin
              if (lane >= lanes) begin
                kind[lane*2+:2] = `LK_KIND_FILL;
                stack[lane] = 1'b0;
                data[lane*LaneW+:LaneW] = '0;
              end else begin
                stack[lane] = 1'($urandom_range(1));
              end
            end
          end
          t1_valid <= 1'b1;
          t1_data  <= data;
          t1_kind  <= kind;
          t1_stack <= stack;
        end else if (issue_nop) begin
          t1_valid <= 1'b1;
          t1_data  <= '0;
          t1_kind  <= chance(500) ? {Lanes{`LK_KIND_ACKNOP}} : {Lanes{`LK_KIND_FILL}};
          t1_stack <= '0;
        end
      end else begin
        t1_valid <= t1_valid;
        t1_data  <= t1_data;
        t1_kind  <= t1_kind;
        t1_stack <= t1_stack;
      end

      // Output stalls and credit
      hold <= chance(sc.hold_pm);
      begin
        bit credit;
        credit = !chance(1000 - sc.credit_pm);
        credit_ok <= credit;
        fill_ok <= credit || chance(500);
        trail_near <= chance(sc.near_pm);
      end

      // Link drops: everything in flight to the partner is lost
      if (down_left > 0) begin
        down_left--;
        if (down_left == 0) begin
          raw_active <= 1'b1;
          up_delay = $urandom_range(12, 1);
        end
      end else if (up_delay > 0) begin
        up_delay--;
        if (up_delay == 0) tx_may_send <= 1'b1;
      end else if (raw_active && tx_may_send && retry_on() && (retrain_req || chance(
              sc.retrain_pm
          ))) begin
        raw_active  <= 1'b0;
        tx_may_send <= 1'b0;
        down_left = $urandom_range(40, 5);
        channel.delete();
        returns.delete();
        st_retrains++;
      end
    end
  end

  // Scenarios
  task automatic reset_all();
    running = 1'b0;
    rst <= 1'b1;
    drive_idle();
    hold <= 1'b0;
    credit_ok <= 1'b1;
    fill_ok <= 1'b1;
    trail_near <= 1'b0;
    raw_active <= 1'b0;
    tx_may_send <= 1'b0;
    raw_reset_seen <= 1'b1;
    cfg_fmt <= sc.fmt;
    cfg_retry <= sc.retry;
    replay_threshold <= sc.threshold;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    raw_reset_seen <= 1'b0;
    raw_active <= 1'b1;
    @(posedge clk);
    tx_may_send <= 1'b1;
    model_reset();
    remote_reset();
    offered.delete();
    offered_count = 0;
    down_left = 0;
    up_delay = 0;
    st_replays = 0;
    st_timeouts = 0;
    st_rolls = 0;
    st_naks = 0;
    st_twins = 0;
    st_retrains = 0;
    st_seps = 0;
    st_tail_fills = 0;
    st_near_trails = 0;
    st_skips = 0;
    st_bogus = 0;
    st_nak_mid = 0;
    st_resumes = 0;
    st_max_window = 0;
    st_max_slots = 0;
    st_nop_units = 0;
    foreach (st_slot_units[i]) st_slot_units[i] = 0;
    @(posedge clk);
    running = 1'b1;
  endtask

  task automatic run_scenario(scenario_t s);
    int start_errors = errors;
    int waited = 0;
    sc = s;
    $display("scenario %s: %0d cycles", sc.name, sc.cycles);
    reset_all();
    offering = 1'b1;
    repeat (sc.cycles) @(posedge clk);

    // Drain: stop offering and errors, then everything must be delivered
    offering = 1'b0;
    sc.corrupt_pm = 0;
    sc.ack_loss_pm = 0;
    sc.bogus_pm = 0;
    sc.retrain_pm = 0;
    while (waited < DrainLimit && (delivered_count != offered_count ||
           (retry_on() && (unacked() != 0 || m_phase != PH_IDLE)) || down_left != 0 || up_delay != 0)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= DrainLimit)
      fail($sformatf(
           "no progress: %0d of %0d units delivered, %0d unacknowledged",
           delivered_count,
           offered_count,
           unacked()
           ));
    repeat (4) @(posedge clk);
    running = 1'b0;
    $display(
        "  %0d units delivered, window up to %0d, %0d replays (%0d after a retrain), %0d timeouts, %0d rollovers",
        delivered_count, st_max_window, st_replays, st_resumes, st_timeouts, st_rolls);
    $display(
        "  %0d NAKs (%0d during a replay, %0d repeats ignored), %0d retrains, %0d separators, %0d skips, %0d acks outside the window",
        st_naks, st_nak_mid, st_twins, st_retrains, st_seps, st_skips, st_bogus);
    $display("  %0d FILL NOPs behind a replayed unit on the credit reserve", st_tail_fills);
    $display("  %0d trailing NOPs repeated near a parity block", st_near_trails);
    if (MODULES > 1)
      $display(
          "  new units: %0d with payload in module 0's slot only, %0d in module 1's only, %0d in both, %0d NOP units; up to %0d payload slots unacknowledged",
          st_slot_units[1],
          st_slot_units[2],
          st_slot_units[3],
          st_nop_units,
          st_max_slots
      );

    // The scenario must have reached the cases it is there for
    if (s.need_window && st_max_window != Window) fail("window never filled");
    if (MODULES > 1 && s.need_window && st_max_slots <= Window)
      fail("the full window of units never held more than 64 payload slots");
    if (MODULES > 1 && retry_on() &&
        (st_slot_units[1] == 0 || st_slot_units[2] == 0 || st_slot_units[3] == 0))
      fail("no new unit with payload in module 0's slot alone, in module 1's alone or in both");
    if (MODULES > 1 && retry_on() && s.nop_pm != 0 && st_nop_units == 0) fail("no NOP unit");
    if (s.need_nak && (st_naks == 0 || st_nak_mid == 0)) fail("no NAK during a replay");
    if (s.need_repeat && st_twins == 0) fail("no repeated NAK");
    if (s.need_timeout && st_timeouts == 0) fail("no timer replay");
    if (s.need_replay_shape && (st_seps == 0 || st_skips == 0))
      fail("no separator or no skip in a replay");
    if (s.need_roll && st_rolls == 0) fail("no rollover");
    if (s.near_pm != 0 && st_near_trails == 0) fail("no trailing NOP repeated near a parity block");
    if (s.need_resume && st_resumes == 0) fail("no replay after a retrain");
    if (s.bogus_pm != 0 && st_bogus == 0) fail("no ack outside the window");
    $display("  %0d errors", errors - start_errors);
  endtask

  function automatic scenario_t base(string name, logic [2:0] fmt);
    scenario_t s;
    s.name = name;
    s.fmt = fmt;
    s.retry = 1'b1;
    s.cycles = 4000;
    s.load_pm = 700;
    s.nop_pm = 150;
    s.hold_pm = 100;
    s.credit_pm = 950;
    s.corrupt_pm = 0;
    s.ack_loss_pm = 0;
    s.ack_pm = 600;
    s.twin_pm = 0;
    s.bogus_pm = 0;
    s.retrain_pm = 0;
    s.near_pm = 0;
    s.threshold = 9'h100;
    s.delay = 30;
    s.need_window = 1'b0;
    s.need_nak = 1'b0;
    s.need_repeat = 1'b0;
    s.need_timeout = 1'b0;
    s.need_replay_shape = 1'b0;
    s.need_roll = 1'b0;
    s.need_resume = 1'b0;
    return s;
  endfunction

  initial begin
    scenario_t   s;
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_lk_txretry: seed %0d", seed);
    rst = 1'b1;
    sc  = base("reset", `LK_FMT_STD);
    drive_idle();

    // Clean stream with NOP words, holds and credit gaps
    s = base("clean", `LK_FMT_STD);
    run_scenario(s);

    // Corrupted words and lost acks: NAKs, NAKs during replays, timer replays
    s = base("errors", `LK_FMT_STD);
    s.corrupt_pm = 30;
    s.ack_loss_pm = 100;
    s.threshold = 9'h040;
    s.twin_pm = 300;
    s.cycles = 12000;
    s.need_nak = 1'b1;
    s.need_repeat = 1'b1;
    s.need_timeout = 1'b1;
    s.need_replay_shape = 1'b1;
    run_scenario(s);

    // Acks held back long enough to fill the window
    s = base("window", `LK_FMT_STD);
    s.load_pm = 1000;
    s.nop_pm = 0;
    s.hold_pm = 20;
    s.delay = 90;
    s.threshold = 9'h1FF;
    s.need_window = 1'b1;
    run_scenario(s);

    // The partner goes deaf: timer replays roll the count over and retrain
    s = base("rollover", `LK_FMT_STD);
    s.threshold = 9'h020;
    s.cycles = 3000;
    s.ack_loss_pm = 1000;
    s.need_timeout = 1'b1;
    s.need_roll = 1'b1;
    s.need_resume = 1'b1;
    run_scenario(s);

    // Retrains with units outstanding
    s = base("retrain", `LK_FMT_STD);
    s.retrain_pm = 3;
    s.corrupt_pm = 5;
    s.cycles = 8000;
    s.need_resume = 1'b1;
    run_scenario(s);

    // Acks outside the window
    s = base("ack_window", `LK_FMT_STD);
    s.bogus_pm = 10;
    run_scenario(s);

    // Latency-optimized format, alternation as in the standard one
    s = base("lat", `LK_FMT_LAT);
    s.corrupt_pm = 15;
    s.ack_loss_pm = 50;
    s.threshold = 9'h080;
    run_scenario(s);

    // 68B groups: every group explicit
    s = base("68b", `LK_FMT_68B);
    s.cycles = 10000;
    s.corrupt_pm = 30;
    s.ack_loss_pm = 50;
    s.twin_pm = 300;
    s.retrain_pm = 2;
    s.near_pm = 300;
    s.threshold = 9'h080;
    s.need_nak = 1'b1;
    s.need_repeat = 1'b1;
    s.need_resume = 1'b1;
    run_scenario(s);

    // Raw format: no numbers, no replay
    s = base("raw", `LK_FMT_RAW);
    s.retry = 1'b0;
    s.nop_pm = 0;
    run_scenario(s);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
