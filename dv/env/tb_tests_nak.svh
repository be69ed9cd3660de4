// NAK episode tests

// A NOP unit from A fails its CRC directly ahead of the unit that B expects next, with both
// directions loaded. The NOP unit reaches B in cycle t and the expected unit in cycle t + 1, so the
// episode opens and ends in consecutive cycles while B sends a unit of its own in every cycle and
// its ack point moves on. B must send one NAK unit for the episode, and NAK_CNT must count it.
//
// With b_stop, B's flit port stops offering for a few cycles so that the first flit that can carry
// B's NAK is a payload flit with an ack and a NOP flit follows it. The stop is aimed from the delay
// between B's port and its wire, measured once and corrected after every round, and the test runs
// rounds until want_sharp of them reached that order on B's wire.
class test_nak_episode extends test_traffic;
  int rounds = 4;
  int max_rounds = 16;
  int a_load = 85;
  int b_load = 100;
  bit b_stop;
  int want_sharp = 3;
  int sharp;
  int drain_delay = -1;
  int aimed_last;
  int pause_from;
  int pause_until;
  int settle = 400;
  int watch = 150;
  int reached;
  int rounds_run;
  tb_unit_end b_units[$];

  function new(tb_env env, string name);
    super.new(env, name);
    count = 0;
    drain_limit = 40000;
  endfunction

  // Keep both flit ports busy, A below its link rate so that it sends NOP units
  task automatic run_cycles(int n);
    for (int i = 0; i < n; i++) begin
      for (int s = 0; s < 2; s++)
        if (env.proto[s][0].to_send - env.proto[s][0].sent < 500) env.start_traffic(s, 0, 1000, (s == 0) ? a_load : b_load);
      env.proto[1][0].load_pct = (tb_log::cyc >= pause_from && tb_log::cyc < pause_until) ? 0 : b_load;
      env.cycles(1);
      foreach (env.mon[1].unit_ends[k])
        if (env.mon[1].unit_ends[k].edge_last == tb_log::cyc) b_units.push_back(env.mon[1].unit_ends[k]);
      while (b_units.size() > 512) void'(b_units.pop_front());
    end
  endtask

  // B's unit that ended at an edge, or null
  function tb_unit_end b_unit_at(int edge_seen);
    foreach (b_units[i]) if (b_units[i].edge_last == edge_seen) return b_units[i];
    return null;
  endfunction

  // The beat taken now completes a new unit with an explicit number, and the beat taken one cycle
  // earlier completed a NOP unit, the last unit before it
  function bit nop_then_new();
    tb_unit_end last;
    tb_unit_end ahead;
    tb_monitor  m;
    m = env.mon[0];
    if (!env.chan[0].obs_valid || env.chan[0].obs_edge != tb_log::cyc || m.unit_ends.size() < 2) return 1'b0;
    last = m.unit_ends[$];
    ahead = m.unit_ends[$-1];
    return last.edge_last == tb_log::cyc && last.payload && last.explicit_num && last.is_new &&
           ahead.edge_last == tb_log::cyc - 1 && !ahead.payload;
  endfunction

  // Flip one bit of the NOP unit in the beat before the one taken now, on module 0
  function int corrupt_nop(tb_unit_end nop);
    int pos;
    int bit_index;
    int due;
    due = tb_log::cyc - 1 + env.chan[0].latency;
    pos = (nop.edge_first == nop.edge_last) ? nop.first_pos + 40 : nop.last_pos;
    foreach (env.chan[0].line[i]) begin
      if (env.chan[0].line[i].due != due) continue;
      bit_index = pos * 8 + $urandom_range(7);
      env.chan[0].line[i].data[bit_index] ^= 1'b1;
      if (!env.chan[0].line[i].corrupted) env.chan[0].corrupted++;
      env.chan[0].line[i].corrupted = 1'b1;
      env.chan[0].corrupted_slots[0]++;
      return due;
    end
    return -1;
  endfunction

  // Cycles from the first cycle without an offer at B's flit port to B's first NOP flit, with B at
  // its full rate before
  task automatic measure_drain();
    int n;
    pause_from = tb_log::cyc + 1;
    pause_until = pause_from + 40;
    n = 0;
    drain_delay = -1;
    while (drain_delay < 0 && n < 40) begin
      run_cycles(1);
      n++;
      if (env.mon[1].unit_ends.size() != 0 && env.mon[1].unit_ends[$].edge_last == tb_log::cyc &&
          !env.mon[1].unit_ends[$].payload)
        drain_delay = tb_log::cyc - pause_from;
    end
    while (tb_log::cyc < pause_until) run_cycles(1);
    tb_log::note(name, $sformatf("B's first NOP flit left %0d cycles after its flit port stopped offering", drain_delay));
    if (drain_delay < 0) tb_log::error(name, "B sent no NOP flit within 40 cycles of its flit port stopping");
  endtask

  // Stop B's offers so that its last payload flit before NOP flits carries an ack and leaves at
  // t + 5 or later. Flits alternate between an explicit number and an ack, so the kind at a later
  // cycle follows from the last flit seen while B sends one in every cycle.
  function void stop_b(int t);
    aimed_last = t + 5;
    if (env.mon[1].expect_ack_kind != ((aimed_last - tb_log::cyc) % 2 == 1)) aimed_last++;
    pause_from = aimed_last + 1 - drain_delay;
    pause_until = t + 12;
    tb_log::note(name, $sformatf("B's flit port stops offering from edge %0d, so that its last payload flit leaves at edge %0d (t+%0d) with an ack",
                                 pause_from, aimed_last, aimed_last - t));
  endfunction

  // Judge the order on B's wire after a stop, and correct the aim by the miss
  function void judge_stop(int round, int t, int first_nak);
    tb_unit_end carrier;
    tb_unit_end next;
    int         first_nop;
    first_nop = -1;
    foreach (b_units[i])
      if (b_units[i].edge_last >= pause_from && b_units[i].edge_last <= pause_until && !b_units[i].payload && first_nop < 0)
        first_nop = b_units[i].edge_last;
    if (first_nop > 0) begin
      drain_delay += first_nop - 1 - aimed_last;
      if (drain_delay < 1) drain_delay = 1;
    end
    if (first_nak < 0) return;
    carrier = b_unit_at(first_nak);
    next = b_unit_at(first_nak + 1);
    if (carrier != null && next != null && carrier.payload && !carrier.explicit_num && !next.payload) begin
      sharp++;
      tb_log::note(name, $sformatf("round %0d: B's first NAK rode a payload flit at t+%0d and a NOP flit followed", round,
                                   first_nak - t));
    end else if (first_nop < 0)
      tb_log::note(name, $sformatf("round %0d: B sent no NOP flit from edge %0d to %0d, so the stop missed", round, pause_from,
                                   pause_until));
    else
      tb_log::note(name, $sformatf("round %0d: B's last payload flit left at edge %0d, %0d cycles from the aim, so the stop missed",
                                   round, first_nop - 1, first_nop - 1 - aimed_last));
  endfunction

  task automatic one_round(int round);
    tb_nak_check chk;
    tb_unit_end  nop;
    tb_unit_end  unit;
    tb_episode   ep;
    int          n;
    int          t;
    int          found;
    int          naks;
    int          first_nak;
    string       seen;
    bit [31:0]   count_before;
    bit [31:0]   count_after;
    chk = env.naks[1];

    // Find a NOP unit directly ahead of a new unit while B has no episode open
    n = 0;
    while (n < 3000 && !(nop_then_new() && !chk.episode)) begin
      run_cycles(1);
      n++;
    end
    if (n >= 3000) begin
      tb_log::error(name, $sformatf("round %0d: no NOP unit from A directly ahead of a new unit with an explicit number within 3000 cycles",
                                    round));
      return;
    end
    nop = env.mon[0].unit_ends[$-1];
    unit = env.mon[0].unit_ends[$];
    t = corrupt_nop(nop);
    if (t < 0) begin
      tb_log::error(name, $sformatf("round %0d: the beat of the NOP unit has left the channel", round));
      return;
    end
    if (b_stop) stop_b(t);
    tb_log::note(name, $sformatf("round %0d: NOP unit of A that ends at edge %0d corrupted, unit %0d follows at edge %0d, they reach B at edges %0d and %0d",
                                 round, nop.edge_last, unit.num, unit.edge_last, t, t + 1));
    env.apb[1].read(REG_NAK_CNT, count_before);

    // Watch B's receiver and its NAK units
    while (tb_log::cyc < t + watch) run_cycles(1);
    env.apb[1].read(REG_NAK_CNT, count_after);
    found = -1;
    foreach (chk.episodes[i]) if (chk.episodes[i].start_edge == t) found = i;
    if (found < 0) begin
      tb_log::error(name, $sformatf("round %0d: B's receiver opened no error episode at edge %0d, so the case was not reached",
                                    round, t));
      return;
    end
    ep = chk.episodes[found];
    if (ep.end_edge != t + 1) begin
      tb_log::error(name, $sformatf("round %0d: the episode from edge %0d ended at edge %0d, not at edge %0d, so the case was not reached",
                                    round, t, ep.end_edge, t + 1));
      return;
    end
    naks = 0;
    first_nak = -1;
    seen = "";
    foreach (chk.nak_edges[i]) begin
      if (chk.nak_edges[i] <= t || chk.nak_edges[i] > t + watch) continue;
      naks++;
      if (first_nak < 0) first_nak = chk.nak_edges[i];
      seen = {seen, $sformatf(" %0d at t+%0d", chk.nak_nums[i], chk.nak_edges[i] - t)};
    end
    tb_log::note(name, $sformatf("round %0d: episode with ack point %0d from edge %0d to %0d, B sent %0d NAK units (NAK numbers:%s), NAK_CNT %0d to %0d",
                                 round, ep.ack_point, t, t + 1, naks, seen, count_before, count_after));
    reached++;
    if (b_stop) judge_stop(round, t, first_nak);
    expect_true(naks == 1, $sformatf("round %0d: B sent %0d NAK units for one error episode, the rule is one", round, naks));
    expect_true(count_after - count_before == naks,
                $sformatf("round %0d: NAK_CNT rose by %0d while B sent %0d NAK units", round, count_after - count_before, naks));
  endtask

  virtual task body();
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    env.proto[0][0].lanes_68b = LANES;
    env.proto[1][0].lanes_68b = LANES;
    env.proto[1][0].flits_256 = MODULES;
    run_cycles(settle);
    if (b_stop) begin
      measure_drain();
      run_cycles(settle);
    end
    for (int r = 0; r < max_rounds && (r < rounds || (b_stop && sharp < want_sharp)); r++) begin
      one_round(r);
      run_cycles(settle);
      rounds_run++;
    end

    // Stop offering, then drain
    for (int s = 0; s < 2; s++) env.proto[s][0].to_send = env.proto[s][0].sent;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    tb_log::note(name, $sformatf("%0d of %0d rounds reached an episode that ends in the cycle after it opens", reached,
                                 rounds_run));
    expect_true(reached == rounds_run, $sformatf("%0d of %0d rounds reached the case", reached, rounds_run));
    if (b_stop) begin
      tb_log::note(name, $sformatf("%0d rounds had B's NAK on a payload flit with a NOP flit behind it", sharp));
      expect_true(sharp >= want_sharp, $sformatf("%0d rounds had B's NAK on a payload flit with a NOP flit behind it, the test needs %0d",
                                                 sharp, want_sharp));
    end
  endtask
endclass

function automatic tb_test make_nak_test(tb_env env, string name);
  test_nak_episode q;
  case (name)
    "nak_episode_short_std": begin
      q = new(env, name);
      set_caps(env, 12'h122);
      q.want_fmt = `LK_FMT_STD;
    end
    "nak_episode_short_lat": begin
      q = new(env, name);
      set_caps(env, 12'h124);
      q.want_fmt = `LK_FMT_LAT;
    end
    "nak_episode_short_latspare": begin
      q = new(env, name);
      set_caps(env, 12'h128);
      q.want_fmt = `LK_FMT_LATSPARE;
    end
    "nak_episode_short_68b": begin
      q = new(env, name);
      set_caps(env, 12'h130);
      q.want_fmt = `LK_FMT_68B;
    end
    default: return null;
  endcase

  // One module in the 256B formats needs the NAK on a payload flit with a NOP flit behind it
  if (MODULES == 1 && q.want_fmt != `LK_FMT_68B) begin
    q.b_stop = 1'b1;
    q.a_load = 95;
  end
  return q;
endfunction
