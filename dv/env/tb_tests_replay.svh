// Replay tests: NAKs that reach the transmitter during a replay

// Corrupt the next payload unit on the A to B wire, and wait until the whole unit has been taken
// from the wire. A 68B group is found by the stream monitor, because its header is at byte 0 only
// at phase 0. The hit lands in its first flit, so the group is the unit after the last one that
// the monitor completed in that beat.
task automatic corrupt_next_unit(tb_env env, string who, string what, output bit done);
  int       hits_then;
  int       n;
  bit [7:0] victim;
  hits_then = env.chan[0].corrupted;
  if (env.cfg.fmt == `LK_FMT_68B) env.chan[0].add_hit(HIT_STREAM, 3);
  else env.chan[0].add_hit(HIT_NEXT_PAYLOAD);
  n = 0;
  while (env.chan[0].corrupted == hits_then && n < 200) begin
    env.cycles(1);
    n++;
  end
  done = (env.chan[0].corrupted != hits_then);
  if (!done) begin
    env.chan[0].hits.delete();
    tb_log::error(who, $sformatf("no payload unit on the wire to corrupt for %s within 200 cycles", what));
    return;
  end
  victim = env.mon[0].prev_num;
  if (env.cfg.fmt == `LK_FMT_68B) victim++;
  n = 0;
  while (env.mon[0].prev_num != victim && n < 20) begin
    env.cycles(1);
    n++;
  end
  tb_log::note(who, $sformatf("unit %0d corrupted on the wire for %s", victim, what));
endtask

// Index of the first NAK about the A to B stream at or after index from whose number differs from
// num, or -1
function automatic int other_nak(tb_monitor m, int from, bit [7:0] num);
  for (int i = from; i < m.nak_num.size(); i++)
    if (m.nak_num[i] != num) return i;
  return -1;
endfunction

// Check the replay that followed a NAK: it starts at the unit after the NAKed one and cuts the
// running replay short when cut is set. Returns the index of the replay start, or -1.
task automatic check_restart(tb_env env, string who, int nak_index, bit cut, output int index);
  tb_monitor m;
  bit [7:0]  nak;
  int        due;
  int        n;
  m = env.mon[0];
  nak = m.nak_num[nak_index];
  due = m.nak_due[nak_index];
  index = -1;
  n = 0;
  while (index < 0 && n < 3000) begin
    for (int i = 0; i < m.restart_num.size(); i++)
      if (m.restart_edge[i] >= due) begin
        index = i;
        break;
      end
    if (index < 0) begin
      env.cycles(1);
      n++;
    end
  end
  if (index < 0) begin
    tb_log::error(who, $sformatf("no replay started within 3000 cycles of NAK %0d reaching A at edge %0d", nak, due));
    return;
  end
  tb_log::note(who, $sformatf("NAK %0d reached A at edge %0d, the replay from %0d started on the wire at edge %0d%s",
                              nak, due, m.restart_num[index], m.restart_edge[index],
                              m.restart_cut[index] ? " and cut the running replay short" : ""));
  if (m.restart_num[index] != 8'(nak + 1))
    tb_log::error(who, $sformatf("the replay after NAK %0d started at %0d, expected %0d", nak, m.restart_num[index],
                                 8'(nak + 1)));
  if (cut && !m.restart_cut[index])
    tb_log::error(who, $sformatf("the replay from %0d followed the end of the previous replay, so the NAK did not cut it short",
                                 m.restart_num[index]));
endtask

// A NAK that reaches the transmitter while its replay runs, in the format that the name gives. A
// corrupted flit starts a replay. A second corruption hits a unit of that replay after the one
// that ended the first error episode, and A's PHY ready is held low from then on until the second
// NAK has reached A, so the replay is still running when it arrives.
class test_nak_mid_replay extends test_traffic;
  int rounds = 2;
  int reached;

  function new(tb_env env, string name);
    super.new(env, name);
    count = 0;
    drain_limit = 40000;
    env.chan[0].mon = env.mon[0];
  endfunction

  // Keep the A to B flit port busy
  task automatic run_cycles(int n);
    for (int i = 0; i < n; i++) begin
      if (env.proto[0][0].to_send - env.proto[0][0].sent < 500) env.start_traffic(0, 0, 1000, 100);
      env.cycles(1);
    end
  endtask

  task automatic one_round(int round);
    tb_monitor   m;
    int          starts_then;
    int          naks_then;
    bit [31:0]   hits_then;
    int          n;
    int          second;
    int          index;
    bit          done;
    bit [7:0]    first;
    ready_mode_e saved;
    m = env.mon[0];
    hits_then = env.vif[0].hits_nak_in_replay;
    starts_then = m.restart_num.size();
    naks_then = m.nak_num.size();

    // First corruption and its replay
    corrupt_next_unit(env, name, "the first NAK", done);
    if (!done) return;
    n = 0;
    while (m.restart_num.size() == starts_then && n < 3000) begin
      run_cycles(1);
      n++;
    end
    if (m.restart_num.size() == starts_then) begin
      tb_log::error(name, "no replay within 3000 cycles of the first corruption");
      return;
    end
    first = 8'(m.restart_num[starts_then] - 1);
    tb_log::note(name, $sformatf("round %0d: replay from %0d with %0d units up to %0d", round, 8'(first + 1),
                                 8'(m.newest - first), m.newest));
    if (8'(m.newest - first) < 8)
      tb_log::error(name, $sformatf("the replay holds %0d units, too few to corrupt one and stall the rest",
                                    8'(m.newest - first)));

    // Second corruption inside the replay, then hold A's PHY ready low
    corrupt_next_unit(env, name, "the second NAK", done);
    if (!done) return;
    saved = env.chan[0].ready_mode;
    env.chan[0].ready_mode = READY_NEVER;
    tb_log::note(name, $sformatf("round %0d: A's PHY ready held low from edge %0d, the last unit on the wire is %0d",
                                 round, tb_log::cyc, m.prev_num));
    n = 0;
    second = other_nak(m, naks_then, first);
    while (second < 0 && n < 1000) begin
      run_cycles(1);
      n++;
      second = other_nak(m, naks_then, first);
    end
    if (second < 0) begin
      env.chan[0].ready_mode = saved;
      tb_log::error(name, $sformatf("B sent no NAK other than %0d within 1000 cycles of the second corruption", first));
      return;
    end

    // Release the PHY once the second NAK has passed A's receive pipeline
    while (tb_log::cyc < m.nak_due[second] + 16) run_cycles(1);
    env.chan[0].ready_mode = saved;
    tb_log::note(name, $sformatf("round %0d: A's PHY ready released at edge %0d, A saw %0d NAKs during a replay",
                                 round, tb_log::cyc, env.vif[0].hits_nak_in_replay - hits_then));
    if (env.vif[0].hits_nak_in_replay == hits_then)
      tb_log::error(name, $sformatf("round %0d: no NAK reached A during a replay, so the case was not reached", round));
    else reached++;
    check_restart(env, name, second, 1'b1, index);
    run_cycles(300);
  endtask

  virtual task body();
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    env.start_traffic(0, 0, 1000, 100);
    env.start_traffic(1, 0, 300, 30);
    env.proto[0][0].lanes_68b = 4;
    run_cycles(400);
    for (int r = 0; r < rounds; r++) one_round(r);

    // Stop offering, then drain
    env.proto[0][0].to_send = env.proto[0][0].sent;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    tb_log::note(name, $sformatf("%0d of %0d rounds reached a NAK during a replay, %0d replays seen on the wire",
                                 reached, rounds, env.mon[0].restart_num.size()));
  endtask
endclass

// A replay started while the trailing NOP group of the previous replay repeats near a parity
// block in 68B. Each attempt aims a replay end 17 to 50 chunks before a block, where the trailing
// NOP group repeats, checks the end from the units that the replay holds, corrupts one of its
// last groups so that a second NAK follows, and holds A's PHY ready low from a chosen number of
// groups before the replay end until that NAK has reached A. The hold stops the replay sequencer
// where it stands, so the NAK arrives during the repeat when the hold began at the right group.
// The number of groups is swept, and kept while it reaches the case at least as often as it misses.
class test_trail_restart extends test_parity_replay_end;
  int leads[6] = '{4, 3, 5, 2, 6, 1};
  int lead_index;
  int lead_hits[6];
  int lead_misses[6];
  int tries;
  int in_window;
  int reached;
  int want_reached = 3;

  function new(tb_env env, string name);
    super.new(env, name);
    block_budget[0] = 120;
  endfunction

  // Data bytes to the end of the replay whose first unit was just parsed, from the units it holds
  // and their separator NOP groups
  function longint replay_rest(bit [7:0] from);
    tb_monitor m;
    longint    rest;
    m = env.mon[0];
    rest = 0;
    for (bit [7:0] u = 8'(from + 1); u != 8'(m.newest + 1); u++)
      rest += m.store_sep[u] ? 2 * `LK_68B_GROUP_BYTES : `LK_68B_GROUP_BYTES;
    return rest;
  endfunction

  task automatic one_try(ref longint blocks_left);
    tb_monitor   m;
    longint      k;
    longint      end_at;
    longint      issue_at;
    longint      left;
    int          lead;
    int          starts_then;
    int          naks_then;
    bit [31:0]   hits_then;
    int          n;
    int          second;
    int          index;
    bit          done;
    bit [7:0]    first;
    bit [7:0]    last;
    ready_mode_e saved;
    m = env.mon[0];
    k = m.data_count / m.block_data + 1;

    // Aim the replay end at the middle of the repeat, 33 chunks before block k
    lead = leads[lead_index];
    end_at = k * m.block_data - 16 * 33;
    issue_at = end_at - distance;
    if (m.data_count > issue_at - 512) begin
      while (m.data_count / m.block_data + 1 == k) run_cycles(1);
      blocks_left--;
      return;
    end
    while (m.data_count < issue_at) run_cycles(1);
    tries++;
    starts_then = m.restart_num.size();
    naks_then = m.nak_num.size();
    hits_then = env.vif[0].hits_trail_restart;
    issue_at = m.data_count;
    corrupt_next_unit(env, name, "the first NAK", done);
    if (!done) return;
    n = 0;
    while (m.restart_num.size() == starts_then && n < 3000) begin
      run_cycles(1);
      n++;
    end
    if (m.restart_num.size() == starts_then) begin
      tb_log::error(name, "no replay within 3000 cycles of the first corruption");
      return;
    end

    // The replay's end is known once its first unit is on the wire
    first = 8'(m.restart_num[starts_then] - 1);
    last = m.newest;
    end_at = m.restart_at[starts_then] + replay_rest(8'(first + 1));
    left = k * m.block_data - end_at;
    distance = (tries == 1) ? end_at - issue_at : (3 * distance + end_at - issue_at) / 4;
    if (left < 17 * 16 || left > 50 * 16 || 8'(last - first) < lead + 8) begin
      tb_log::note(name, $sformatf("try %0d: the replay from %0d to %0d ends %0d chunks before block %0d, outside the repeat",
                                   tries, 8'(first + 1), last, left / 16, k));
      while (m.data_count / m.block_data + 1 == k) run_cycles(1);
      blocks_left--;
      return;
    end
    in_window++;

    // Corrupt a group three groups ahead of the hold, then hold A's PHY ready low
    while (m.prev_num != 8'(last - lead - 4) && m.prev_num != last && m.in_replay) run_cycles(1);
    corrupt_next_unit(env, name, "the second NAK", done);
    if (!done) return;
    while (8'(last - m.prev_num) > lead && m.in_replay) run_cycles(1);
    saved = env.chan[0].ready_mode;
    env.chan[0].ready_mode = READY_NEVER;
    n = 0;
    second = other_nak(m, naks_then, first);
    while (second < 0 && n < 1000) begin
      env.cycles(1);
      n++;
      second = other_nak(m, naks_then, first);
    end
    if (second < 0) begin
      env.chan[0].ready_mode = saved;
      tb_log::error(name, $sformatf("B sent no NAK other than %0d within 1000 cycles of the second corruption", first));
      return;
    end
    while (tb_log::cyc < m.nak_due[second] + 16) env.cycles(1);
    env.chan[0].ready_mode = saved;
    check_restart(env, name, second, 1'b0, index);
    if (index >= 0)
      tb_log::note(name, $sformatf("try %0d: replay from %0d to %0d, %0d chunks before block %0d, hold %0d groups before its end: %s, the next replay followed %s",
                                   tries, 8'(first + 1), last, left / 16, k, lead,
                                   env.vif[0].hits_trail_restart != hits_then ? "started during the repeat" : "missed the repeat",
                                   m.restart_left[index] >= 0 ? $sformatf("trailing NOP groups %0d chunks before a block", m.restart_left[index] / 16) :
                                   m.restart_cut[index] ? "a replayed unit" : "other NOP groups"));

    // Keep a hold while it reaches the case at least as often as it misses
    if (env.vif[0].hits_trail_restart != hits_then) begin
      reached++;
      lead_hits[lead_index]++;
    end else begin
      lead_misses[lead_index]++;
      if (lead_misses[lead_index] > lead_hits[lead_index]) lead_index = (lead_index + 1) % $size(leads);
    end
    while (m.data_count / m.block_data + 1 == k) run_cycles(1);
    blocks_left--;
  endtask

  virtual task body();
    longint blocks_left;
    start_reset();
    bring_up();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].enabled = 1'b1;
    env.proto[0][0].lanes_68b = 4;
    distance = 40 * `LK_68B_GROUP_BYTES;
    corrupting = 1'b1;
    for (int s = 0; s < 2; s++) program_parity(s, 1'b1, `LK_PAR_N1);
    negotiate();
    run_cycles(200);
    blocks_left = block_budget[0];
    while (blocks_left > 0 && reached < want_reached) one_try(blocks_left);

    // Stop offering flits, then drain
    env.proto[0][0].to_send = env.proto[0][0].sent;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();
    tb_log::note(name, $sformatf("%0d tries, %0d replays ending where the trailing NOP repeats, %0d replay starts during the repeat (checker count %0d)",
                                 tries, in_window, reached, env.vif[0].hits_trail_restart));
    if (reached == 0)
      tb_log::error(name, "no replay started while the trailing NOP repeated, so the case was not reached");
  endtask
endclass

// A replay started while credit holds the trailing NOP group of the previous replay near a parity
// block, against a retimer in 68B. Each try aims a replay end 17 to 50 chunks before a block, where
// the NOP group repeats, and stops the retimer's credit returns at a count that pays for the first
// trailing NOP group and not for the next. A group one to four groups before the replay end is
// corrupted on the wire, and the returns stay stopped until B's NAK has reached A, so the NAK
// arrives while the stream is held in the repeat.
class test_retimer_trail_restart extends test_parity_replay_end;
  int lead;
  int tries;
  int in_window;
  int reached;
  int want_reached = 3;

  function new(tb_env env, string name);
    super.new(env, name);
    retimer = 1'b1;
    block_budget[0] = 120;
  endfunction

  // Corrupt the next payload group on the wire while the credit hold is steered
  task automatic corrupt_held(string what, output bit done);
    int hits_then;
    int n;
    hits_then = env.chan[0].corrupted;
    env.chan[0].add_hit(HIT_STREAM, 3);
    n = 0;
    while (env.chan[0].corrupted == hits_then && n < 200) begin
      run_held(1);
      n++;
    end
    done = (env.chan[0].corrupted != hits_then);
    if (!done) begin
      env.chan[0].hits.delete();
      tb_log::error(name, $sformatf("no payload group on the wire to corrupt for %s within 200 cycles", what));
      return;
    end
    tb_log::note(name, $sformatf("group %0d corrupted on the wire for %s", 8'(env.mon[0].prev_num + 1), what));
  endtask

  // Let the stream pass block k with the returns flowing
  task automatic next_block(longint k, ref longint blocks_left);
    hold_clear();
    hold_done = 1'b1;
    while (env.mon[0].data_count / env.mon[0].block_data + 1 == k) run_cycles(1);
    blocks_left--;
  endtask

  task automatic one_try(ref longint blocks_left);
    tb_monitor m;
    longint    k;
    longint    end_at;
    longint    issue_at;
    int        starts_then;
    int        naks_then;
    bit [31:0] hits_then;
    bit [31:0] credit_hits_then;
    int        n;
    int        second;
    int        index;
    bit        done;
    bit        behind;
    int        still;
    bit [7:0]  first;
    bit [7:0]  last;
    m = env.mon[0];
    k = m.data_count / m.block_data + 1;
    lead = $urandom_range(4, 1);

    // Aim the replay end at the middle of the repeat, 33 chunks before block k
    end_at = k * m.block_data - 16 * 33;
    issue_at = end_at - distance;
    if (m.data_count > issue_at - 512) begin
      next_block(k, blocks_left);
      return;
    end
    while (m.data_count < issue_at) run_cycles(1);
    tries++;
    starts_then = m.restart_num.size();
    naks_then = m.nak_num.size();
    hits_then = env.vif[0].hits_trail_restart;
    credit_hits_then = env.vif[0].hits_trail_restart_credit;
    hold_clear();
    hold_external = 1'b1;
    issue_at = m.data_count;
    corrupt_held("the first NAK", done);
    if (!done) return;
    n = 0;
    while (m.restart_num.size() == starts_then && n < 3000) begin
      run_held(1);
      n++;
    end
    if (m.restart_num.size() == starts_then) begin
      tb_log::error(name, "no replay within 3000 cycles of the first corruption");
      next_block(k, blocks_left);
      return;
    end

    // The replay's end is known once its first unit is on the wire
    first = 8'(m.restart_num[starts_then] - 1);
    last = m.newest;
    run_held(1);
    end_at = replay_end_now();
    if (end_at >= 0) distance = (tries == 1) ? end_at - issue_at : (3 * distance + end_at - issue_at) / 4;
    if (!hold_set || 8'(last - m.prev_num) <= lead) begin
      tb_log::note(name, $sformatf("try %0d: the replay from %0d to %0d ends at data byte %0d, %0d chunks before a block, %s",
                                   tries, 8'(first + 1), last, end_at, (end_at >= 0) ? left_from(end_at) / 16 : -1,
                                   hold_set ? "too few groups left to corrupt one" : "no credit hold"));
      next_block(k, blocks_left);
      return;
    end
    in_window++;

    // Corrupt a group near the end of the replay, then keep the returns stopped until B's NAK has
    // reached A
    while (m.prev_num != 8'(last - lead - 1) && m.prev_num != last && m.in_replay) run_held(1);
    if (m.prev_num == last || !m.in_replay) begin
      tb_log::note(name, $sformatf("try %0d: the replay passed group %0d before it could be corrupted", tries,
                                   8'(last - lead)));
      next_block(k, blocks_left);
      return;
    end
    corrupt_held("the second NAK", done);
    if (!done) return;
    n = 0;
    second = other_nak(m, naks_then, first);
    while (second < 0 && n < 1000) begin
      run_held(1);
      n++;
      second = other_nak(m, naks_then, first);
    end
    if (second < 0) begin
      tb_log::error(name, $sformatf("B sent no NAK other than %0d within 1000 cycles of the second corruption", first));
      next_block(k, blocks_left);
      return;
    end
    while (tb_log::cyc < m.nak_due[second]) run_held(1);

    // Where the stream stands when the NAK reaches A
    behind = m.behind_replay_near_block() && m.newest == last;
    still = hold_still;
    while (tb_log::cyc < m.nak_due[second] + 16) run_held(1);
    tb_log::note(name, $sformatf("try %0d: group %0d corrupted, NAK %0d reached A at edge %0d with the wire %s, %0d cycles without a beat, returns stopped at %0d of %0d",
                                 tries, 8'(last - lead), m.nak_num[second], m.nak_due[second],
                                 behind ? "behind the replay's last group" : "elsewhere", still, hold_cap,
                                 env.partner[1].rt_returned));
    hold_clear();
    hold_done = 1'b1;
    check_restart(env, name, second, 1'b0, index);
    if (index >= 0)
      tb_log::note(name, $sformatf("try %0d: replay from %0d to %0d, %0d chunks before block %0d: %s, the next replay followed %s",
                                   tries, 8'(first + 1), last, left_from(hold_end) / 16, k,
                                   env.vif[0].hits_trail_restart_credit != credit_hits_then ?
                                   "started during the repeat under a credit hold" :
                                   env.vif[0].hits_trail_restart != hits_then ? "started during the repeat without a credit hold" :
                                   "missed the repeat",
                                   m.restart_left[index] >= 0 ?
                                   $sformatf("trailing NOP groups %0d chunks before a block", m.restart_left[index] / 16) :
                                   m.restart_cut[index] ? "a replayed unit" : "other NOP groups"));

    // The case is reached when the checker counts the start and the wire was held behind the replay
    if (env.vif[0].hits_trail_restart_credit != credit_hits_then && behind && still > 0) reached++;
    while (m.data_count / m.block_data + 1 == k) run_cycles(1);
    blocks_left--;
  endtask

  virtual task body();
    longint blocks_left;
    env.set_partner(1, 1'b1);
    env.partner[1].retimer = 1'b1;
    env.partner[1].credits = 24;
    env.partner[1].drain_period = 3;
    start_reset();
    bring_up();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].enabled = 1'b1;
    env.proto[0][0].lanes_68b = 4;
    distance = 40 * `LK_68B_GROUP_BYTES;
    corrupting = 1'b1;
    for (int s = 0; s < 2; s++) program_parity(s, 1'b1, `LK_PAR_N1);
    negotiate();
    run_cycles(200);
    blocks_left = block_budget[0];
    while (blocks_left > 0 && reached < want_reached) one_try(blocks_left);
    hold_clear();

    // Stop offering flits, then drain
    env.proto[0][0].to_send = env.proto[0][0].sent;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();
    tb_log::note(name, $sformatf("%0d tries, %0d replays held for credit where the trailing NOP repeats, %0d replay starts there under a credit hold (checker counts %0d during a repeat, %0d under a credit hold), flit port ready checked low in %0d stack cycles",
                                 tries, in_window, reached, env.vif[0].hits_trail_restart,
                                 env.vif[0].hits_trail_restart_credit, hold_ready_checked));
    if (reached < want_reached)
      tb_log::error(name, $sformatf("%0d replay starts while credit held the repeated trailing NOP group, the test needs %0d",
                                    reached, want_reached));
  endtask
endclass

// An error episode that ends before its NAK has left. A's payload runs at half load, so NOP units
// sit between its payload units, and B sends a unit in every cycle. Each round corrupts one NOP
// unit on the A to B wire. That starts an episode at B, and the next payload unit that A sends with
// an explicit number ends it, often while the NAK is still on its way through B's transmitter and
// B's ack moves on. Each episode must give exactly one unit with a NAK on the B to A wire, one
// count in B's NAK_CNT and one replay at A.
class test_nak_episode_end extends test_traffic;
  int rounds = 16;

  function new(tb_env env, string name);
    super.new(env, name);
    drain_limit = 40000;
    env.chan[0].mon = env.mon[0];
  endfunction

  // Keep both flit ports offering
  task automatic run_cycles(int n);
    for (int i = 0; i < n; i++) begin
      if (env.proto[0][0].to_send - env.proto[0][0].sent < 500) env.start_traffic(0, 0, 1000, 50);
      if (env.proto[1][0].to_send - env.proto[1][0].sent < 500) env.start_traffic(1, 0, 1000, 100);
      env.cycles(1);
    end
  endtask

  task automatic one_round(int round);
    int hits_then;
    int naks_then;
    int n;
    hits_then = env.chan[0].corrupted;
    naks_then = env.mon[0].nak_units;
    env.chan[0].add_hit(HIT_STREAM, 7);
    n = 0;
    while (env.chan[0].corrupted == hits_then && n < 400) begin
      run_cycles(1);
      n++;
    end
    if (env.chan[0].corrupted == hits_then) begin
      env.chan[0].hits.delete();
      tb_log::error(name, $sformatf("round %0d: no NOP unit on the A to B wire within 400 cycles", round));
      return;
    end
    run_cycles(400);
    tb_log::note(name, $sformatf("round %0d: NOP unit corrupted, B sent %0d units with a NAK", round,
                                 env.mon[0].nak_units - naks_then));
    if (env.mon[0].nak_units - naks_then != 1)
      tb_log::error(name, $sformatf("round %0d: B sent %0d units with a NAK for one episode, expected 1", round,
                                    env.mon[0].nak_units - naks_then));
  endtask

  virtual task body();
    bit [31:0] data;
    int        ended;
    env.scfg[0].replay_threshold = 9'h1FF;
    env.scfg[1].replay_threshold = 9'h1FF;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    run_cycles(400);
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data == 0, $sformatf("A started %0d replays before the case", data));
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 0, $sformatf("B sent %0d NAKs before the case", data));
    ended = env.vif[1].hits_episode_end_nak;
    for (int r = 0; r < rounds; r++) one_round(r);

    // Stop offering, then drain
    env.proto[0][0].to_send = env.proto[0][0].sent;
    env.proto[1][0].to_send = env.proto[1][0].sent;
    env.wait_delivered(drain_limit);
    env.cycles(200);

    ended = env.vif[1].hits_episode_end_nak - ended;
    tb_log::note(name, $sformatf("%0d of %0d episodes at B ended while their NAK was pending, B sent %0d units with a NAK",
                                 ended, rounds, env.mon[0].nak_units));
    expect_true(ended > 0, "no episode at B ended while its NAK was pending, so the case was not reached");
    expect_true(env.mon[0].nak_units == rounds,
                $sformatf("B sent %0d units with a NAK for %0d episodes", env.mon[0].nak_units, rounds));
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == rounds, $sformatf("B NAK_CNT %0d after %0d episodes", data, rounds));
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data == rounds, $sformatf("A REPLAY_CNT %0d after %0d NAKs", data, rounds));
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b0, "replay timer expiry at A");
  endtask
endclass

function automatic tb_test make_replay_test(tb_env env, string name);
  case (name)
    "nak_mid_replay_std", "nak_mid_replay_lat", "nak_mid_replay_68b": begin
      test_nak_mid_replay q;
      q = new(env, name);
      case (name)
        "nak_mid_replay_std": begin
          set_caps(env, 12'h122);
          q.want_fmt = `LK_FMT_STD;
        end
        "nak_mid_replay_lat": begin
          set_caps(env, 12'h124);
          q.want_fmt = `LK_FMT_LAT;
        end
        default: begin
          set_caps(env, 12'h130);
          q.want_fmt = `LK_FMT_68B;
        end
      endcase
      return q;
    end
    "nak_episode_end_std", "nak_episode_end_lat", "nak_episode_end_68b": begin
      test_nak_episode_end q;
      q = new(env, name);
      case (name)
        "nak_episode_end_std": begin
          set_caps(env, 12'h122);
          q.want_fmt = `LK_FMT_STD;
        end
        "nak_episode_end_lat": begin
          set_caps(env, 12'h124);
          q.want_fmt = `LK_FMT_LAT;
        end
        default: begin
          set_caps(env, 12'h130);
          q.want_fmt = `LK_FMT_68B;
        end
      endcase
      return q;
    end
    "retimer_parity_68b_trail_restart": begin
      test_retimer_trail_restart q;
      q = new(env, name);
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return q;
    end
    "parity_68b_trail_restart": begin
      test_trail_restart q;
      q = new(env, name);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return q;
    end
    default: return null;
  endcase
endfunction
