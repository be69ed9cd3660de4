// Parity tests

function automatic int parity_code_n(bit [1:0] code);
  return (code == `LK_PAR_N1) ? 1 : ((code == `LK_PAR_N2) ? 2 : 4);
endfunction

// PARITY code as PAR_REQ carries it
function automatic bit [1:0] parity_code_sent(bit [1:0] code);
  return (code == 2'd3) ? `LK_PAR_N4 : code;
endfunction

function automatic void set_parity(tb_env env, bit enable_a, bit [1:0] code_a, bit enable_b, bit [1:0] code_b);
  env.scfg[0].par_enable = enable_a;
  env.scfg[0].par_code = code_a;
  env.scfg[1].par_enable = enable_b;
  env.scfg[1].par_code = code_b;
endfunction

// Traffic with parity negotiated in a retrain after bring-up
class test_parity extends test_traffic;
  int       err_ppm;
  int       block_hits;        // corruptions of data bytes next to a block, per direction
  int       min_blocks = 1;
  bit       need_inside;       // 68B: a block must fall inside a group
  bit       retrain_near_block;
  bit [1:0] expect_on;
  bit       expect_given;      // the test states expect_on instead of deriving it from the enables
  bit       corrupting;        // parity bytes may be hit, so CE bit 4 is not checked
  int       req_before[2];
  int       ack_before[2];
  int       nak_before[2];

  function new(tb_env env, string name);
    super.new(env, name);
    stacks = 2'b01;
    count = 1500;
    load = 100;
    drain_limit = 150000;
    env.chan[0].mon = env.mon[0];
    env.chan[1].mon = env.mon[1];
  endfunction

  // Parity register of one side, or the partner's own knobs
  task automatic program_parity(int s, bit enable, bit [1:0] code);
    env.scfg[s].par_enable = enable;
    env.scfg[s].par_code = code;
    if (env.use_partner[s]) begin
      env.partner[s].par_enable = enable;
      env.partner[s].par_code = code;
    end else env.apb[s].write(REG_PARITY, {29'b0, code, enable});
  endtask

  // Every side sends a request in each retrain, except a scripted partner told to send none.
  // It asks for parity when its enable is set, and the partner acks when its own enable is set.
  function bit requests(int s);
    return !(env.use_partner[s] && env.partner[s].par_no_request);
  endfunction

  function bit asks(int s);
    return requests(s) && env.scfg[s].par_enable;
  endfunction

  function bit [1:0] derived_on();
    bit [1:0] on;
    for (int d = 0; d < 2; d++) on[d] = asks(d) && env.scfg[1 - d].par_enable;
    return on;
  endfunction

  // Retrain, then check the messages and the parity states
  task automatic negotiate(int limit = 40000);
    int retrains;
    for (int s = 0; s < 2; s++) begin
      req_before[s] = env.sbmon.par_req_seen[s];
      ack_before[s] = env.sbmon.par_ack_seen[s];
      nak_before[s] = env.sbmon.par_nak_seen[s];
    end
    if (!expect_given) expect_on = derived_on();
    tb_log::note(name, $sformatf("retrain to negotiate parity: A enable %0d code %0d, B enable %0d code %0d",
                                 env.scfg[0].par_enable, env.scfg[0].par_code, env.scfg[1].par_enable,
                                 env.scfg[1].par_code));
    retrains = env.phy.retrains;
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    expect_true(env.phy.retrains == retrains + 1, "no retrain for the parity negotiation");
    env.wait_link_up(limit);
    if (!expect_given) check_messages();
    check_states();
  endtask

  // One PAR_REQ per side, with the N code when its enable is set and code 3 otherwise, answered
  // by PAR_ACK when it asks for parity and the other side's enable is set, and PAR_NAK otherwise
  task automatic check_messages();
    for (int s = 0; s < 2; s++) begin
      int req;
      int ack;
      int nak;
      bit [1:0] code;
      bit grant;
      req = env.sbmon.par_req_seen[s] - req_before[s];
      ack = env.sbmon.par_ack_seen[1 - s] - ack_before[1 - s];
      nak = env.sbmon.par_nak_seen[1 - s] - nak_before[1 - s];
      code = asks(s) ? parity_code_sent(env.scfg[s].par_code) : `LK_PAR_OFF;
      grant = asks(s) && env.scfg[1 - s].par_enable;
      expect_true(req == requests(s), $sformatf("%s sent %0d PAR_REQ in the retrain, expected %0d", side_name(s),
                                                req, requests(s)));
      if (requests(s) && req == 1) begin
        expect_true(env.sbmon.par_code[s] == code,
                    $sformatf("%s PAR_REQ carries N code %0d, expected %0d with PARITY enable %0d code %0d",
                              side_name(s), env.sbmon.par_code[s], code, env.scfg[s].par_enable,
                              env.scfg[s].par_code));
        expect_true(ack == grant && nak == !grant,
                    $sformatf("%s answered %0d PAR_ACK and %0d PAR_NAK, expected %s", side_name(1 - s), ack,
                              nak, grant ? "PAR_ACK" : "PAR_NAK"));
      end
      if (!requests(s))
        expect_true(ack == 0 && nak == 0, $sformatf("%s answered a request that was not sent", side_name(1 - s)));
    end
  endtask

  // Parity states of both directions, and STATE bits 12 and 13
  task automatic check_states();
    for (int d = 0; d < 2; d++) begin
      if (env.mon[d].parity_on != expect_on[d])
        tb_log::error(name, $sformatf("%s: parity %s, the negotiation gives %s", env.mon[d].name,
                                      env.mon[d].parity_on ? "on" : "off", expect_on[d] ? "on" : "off"));
      else if (expect_on[d] && env.mon[d].parity_n != parity_code_n(env.scfg[d].par_code))
        tb_log::error(name, $sformatf("%s: blocks expected with N=%0d, requester's code %0d", env.mon[d].name,
                                      env.mon[d].parity_n, env.scfg[d].par_code));
      tb_log::note(name, $sformatf("%s: parity %s, N=%0d", env.mon[d].name, env.mon[d].parity_on ? "on" : "off",
                                   env.mon[d].parity_n));
    end
    for (int s = 0; s < 2; s++) begin
      bit [31:0] data;
      if (env.use_partner[s]) continue;
      env.apb[s].read(REG_STATE, data);
      if (data[12] != expect_on[s] || data[13] != expect_on[1 - s])
        tb_log::error(name, $sformatf("%s STATE bit 12 (insert) %0d, bit 13 (expect) %0d, expected %0d and %0d",
                                      side_name(s), data[12], data[13], expect_on[s], expect_on[1 - s]));
    end
  endtask

  function void start_all(int n, int pct);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (stacks[k] && env.cfg.stack_en[k]) env.start_traffic(s, k, n, pct);
  endfunction

  // Every direction with parity on carried checked blocks
  task automatic require_blocks();
    for (int d = 0; d < 2; d++) begin
      tb_monitor m;
      m = env.mon[d];
      tb_log::note(name, $sformatf("%s: %0d parity blocks checked, %0d inside 68B groups, %0d groups next to a block, %0d empty cycles near a block, %0d data bytes since Active",
                                   m.name, m.parity_blocks, m.blocks_in_units, m.near_block_groups, m.near_block_idles,
                                   m.data_count));
      if (!expect_on[d]) continue;
      if (m.parity_blocks < min_blocks)
        tb_log::error(name, $sformatf("%s: %0d parity blocks seen, test needs %0d", m.name, m.parity_blocks,
                                      min_blocks));
      if (need_inside && m.blocks_in_units == 0)
        tb_log::error(name, $sformatf("%s: no block fell inside a 68B group, so the case was not reached", m.name));
    end
  endtask

  // No parity mismatch logged on a link where no parity byte was hit
  task automatic check_parity_log();
    for (int s = 0; s < 2; s++) begin
      if (env.use_partner[s]) continue;
      if (corrupting) begin
        tb_log::note(name, $sformatf("%s CE bit 4 not checked, random corruption may hit parity bytes", side_name(s)));
        continue;
      end
      log_bit_expect(s, REG_CE_LOG, `LK_CE_PARITY, 1'b0, "parity mismatch log on a clean link");
    end
  endtask

  // Wait until the A to B stream is a few beats before a block, or just past one. At full load
  // the stream moves about 256 bytes a cycle, so the window ahead is wider than the delay.
  task automatic wait_near_block(bit ahead);
    int n;
    longint size;
    size = env.mon[0].block_data;
    n = 0;
    while (!(env.mon[0].data_count >= size &&
             (ahead ? env.mon[0].data_count % size > size - 5000 : env.mon[0].data_count % size < 600)) && n < 40000) begin
      env.cycles(1);
      n++;
    end
    expect_true(n < 40000, "the stream never came near a block for the retrain");
    env.cycles($urandom_range(8));
  endtask

  task automatic stop_errors();
    for (int d = 0; d < 2; d++) begin
      env.chan[d].err_ppm = 0;
      env.chan[d].hits.delete();
    end
  endtask

  virtual task body();
    start_reset();
    bring_up();
    negotiate();
    start_all(count, load);
    corrupting = (err_ppm != 0);
    for (int d = 0; d < 2; d++) begin
      env.chan[d].err_ppm = err_ppm;
      for (int i = 0; i < block_hits; i++) env.chan[d].add_hit(HIT_STREAM, 4);
    end
    for (int r = 0; r < mid_retrains; r++) begin
      if (retrain_near_block) wait_near_block(r % 2);
      else env.cycles(500 + $urandom_range(1500));
      tb_log::note(name, $sformatf("retrain in mid-traffic, %0d data bytes before the next block",
                                   env.mon[0].left_before_block()));
      negotiate();
    end
    env.wait_delivered(drain_limit);
    for (int d = 0; d < 2; d++)
      if (env.chan[d].hits.size() != 0)
        tb_log::error(name, $sformatf("%s: %0d corruptions next to a block never happened", env.chan[d].name,
                                      env.chan[d].hits.size()));
    stop_errors();
    env.cycles(200);
    require_blocks();
    check_parity_log();
  endtask
endclass

// Largest transmit and receive latency over N, phase and format
class test_parity_latency extends test_parity;
  int       all_tx;
  int       all_rx;
  int       all_half;
  int       all_flits;
  int       all_first;
  int       configs;
  int       margin = 4096;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  function void clear_figures();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.proto[s][k].tx_lat_max = 0;
        env.proto[s][k].tx_lat_n = 0;
        env.proto[s][k].tx_lat_sum = 0;
        env.sb[s][k].rx_lat_max = 0;
        env.sb[s][k].rx_lat_n = 0;
        env.sb[s][k].rx_lat_sum = 0;
        env.sb[s][k].rx_lat_half_max = 0;
      end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < 16; p++) begin
        env.mon[d].phase_units[p] = 0;
        env.mon[d].rest_phases[p] = 0;
      end
      env.mon[d].first_lat_max = 0;
      env.mon[d].first_lat_over = 0;
    end
  endfunction

  // Flits of one sparse beat. With more than one module the beat holds one flit up to all that
  // the stack may offer, in one beat so that every flit of it starts on an idle link.
  function int sparse_beat(int d);
    int n;
    if (MODULES == 1) return 1;
    n = $urandom_range(1, (env.cfg.fmt == `LK_FMT_68B) ? env.proto[d][0].max_lanes() :
                          (env.proto[d][0].partial ? 1 : MODULES));
    env.proto[d][0].flits_256 = n;
    env.proto[d][0].lanes_68b = n;
    return n;
  endfunction

  // Load one side until its stream is a margin before the target
  task automatic run_loaded(int d, longint target);
    int n;
    if (MODULES > 1) begin
      env.proto[d][0].flits_256 = 0;
      env.proto[d][0].lanes_68b = 0;
    end
    env.proto[d][0].load_pct = 100;
    env.proto[d][0].to_send = env.proto[d][0].sent + 1000000;
    n = 0;
    while (env.mon[d].data_count < target - margin && n < 100000) begin
      env.cycles(1);
      n++;
    end
    env.proto[d][0].withdraw();
    if (env.mon[d].data_count >= target - margin / 2)
      tb_log::note(name, $sformatf("%s: loaded traffic ran to %0d bytes, past %0d", env.mon[d].name,
                                   env.mon[d].data_count, target - margin / 2));
  endtask

  // Single flits from one side only, each on an idle link, until its stream passes the target by
  // a margin
  task automatic run_sparse(int d, longint target);
    int n;
    int gap;
    env.cycles(200);
    env.set_measure(1'b1);
    n = 0;
    gap = 0;
    while ((env.mon[d].data_count < target + margin || n < 600) && n < 60000) begin
      env.cycles(1);
      n++;
      if (env.proto[d][0].cur_valid || env.proto[d][0].sent < env.proto[d][0].to_send) continue;
      if (gap == 0) gap = $urandom_range(50, 20);
      gap--;
      if (gap == 0) env.start_traffic(d, 0, sparse_beat(d), 100);
    end
    env.cycles(60);
    env.set_measure(1'b0);
    if (env.mon[d].data_count < target + margin)
      tb_log::error(name, $sformatf("%s: sparse traffic did not pass data byte %0d", env.mon[d].name, target + margin));
  endtask

  // In 256B formats only a block moves the phase, so every multiple of the step is met. In 68B the
  // transmitter's fill policy decides where the stream rests, so the phases it rested at are needed.
  function bit phase_missing(int d, int step, int p);
    if (env.mon[d].phase_units[p / 16] != 0 || p % step != 0) return 1'b0;
    return env.cfg.fmt != `LK_FMT_68B || env.mon[d].rest_phases[p / 16] != 0;
  endfunction

  function bit phases_done(int d, int step, output string missing);
    missing = "";
    for (int p = 0; p < 256; p += step)
      if (phase_missing(d, step, p)) missing = {missing, $sformatf(" %0d", p)};
    return missing == "";
  endfunction

  // Single flits on an idle link until every phase is measured. Each flit moves the resting
  // phase by its own length and fill; a loaded run across a block moves it further.
  task automatic fill_phases(int d, int step, longint block);
    string missing;
    int    quiet;
    for (int r = 0; r < 12 && !phases_done(d, step, missing); r++) begin
      env.cycles(200);
      env.set_measure(1'b1);
      quiet = 0;
      for (int n = 0; n < 3000 && !phases_done(d, step, missing); n++) begin
        env.cycles(1);
        if (env.proto[d][0].cur_valid || env.proto[d][0].sent < env.proto[d][0].to_send) quiet = 0;
        else quiet++;
        if (quiet > 60) begin
          env.start_traffic(d, 0, 1, 100);
          quiet = 0;
        end
      end
      env.cycles(60);
      env.set_measure(1'b0);
      if (!phases_done(d, step, missing)) begin
        longint target;
        target = (env.mon[d].data_count / block + 1) * block;
        run_loaded(d, target);
        env.cycles(100);
        run_sparse(d, target);
      end
    end
  endtask

  task automatic run_config(bit [11:0] cap, bit [1:0] code);
    int       n;
    int       step;
    int       crossings;
    longint   block;
    int       tx;
    int       rx;
    int       half;
    int       first;
    int       flits;
    string    missing;
    string    fmt;
    env.phy.link_go = 1'b0;
    env.rst_count[0] = 8;
    env.rst_count[1] = 8;
    env.cycles(12);
    set_caps(env, cap);
    set_parity(env, 1'b1, code, 1'b1, code);
    clear_figures();
    env.configure();
    env.wait_link_up(30000);
    env.check_result();
    negotiate();
    n = parity_code_n(code);
    block = 65536 * n;
    fmt = fmt_name(env.cfg.fmt);
    step = (env.cfg.fmt == `LK_FMT_68B) ? 16 : 64 * n;
    crossings = (env.cfg.fmt == `LK_FMT_68B) ? 4 : ((n == 1) ? 4 : 2);

    // Each direction alone, so its transmitter owes no acks while it is measured
    for (int d = 0; d < 2; d++) begin
      for (int b = 0; b < crossings; b++) begin
        longint target;
        target = (env.mon[d].data_count / block + 1) * block;
        run_loaded(d, target);
        env.cycles(100);
        run_sparse(d, target);
      end
      fill_phases(d, step, block);
      if (!phases_done(d, step, missing))
        tb_log::error(name, $sformatf("%s N=%0d %s: no flit measured at phases%s (flits by phase/16 %p)", fmt, n,
                                      env.mon[d].name, missing, env.mon[d].phase_units));
      tb_log::note(name, $sformatf("%s N=%0d %s: flits measured by phase/16 %p, empty cycles by phase/16 %p", fmt, n,
                                   env.mon[d].name, env.mon[d].phase_units, env.mon[d].rest_phases));
    end
    env.wait_delivered(drain_limit);
    require_blocks();
    check_parity_log();

    // Figures of this configuration
    tx = 0;
    rx = 0;
    half = 0;
    first = 0;
    flits = 0;
    for (int s = 0; s < 2; s++) begin
      if (env.mon[s].first_lat_max > first) first = env.mon[s].first_lat_max;
      if (env.mon[s].first_lat_over > 0)
        tb_log::error(name, $sformatf("%s N=%0d %s: %0d first bytes left later than 4 cycles (5 behind a block)",
                                      fmt, n, env.mon[s].name, env.mon[s].first_lat_over));
      if (env.proto[s][0].tx_lat_max > tx) tx = env.proto[s][0].tx_lat_max;
      if (env.sb[s][0].rx_lat_max > rx) rx = env.sb[s][0].rx_lat_max;
      if (env.sb[s][0].rx_lat_half_max > half) half = env.sb[s][0].rx_lat_half_max;
      flits += env.proto[s][0].tx_lat_n;
      if (env.proto[s][0].tx_lat_n == 0 || env.sb[s][0].rx_lat_n == 0)
        tb_log::error(name, $sformatf("%s N=%0d: no latency sample from side %s", fmt, n, side_name(s)));
    end
    tb_log::note("measure", $sformatf("%s %s N=%0d: transmit max %0d (first byte %0d), receive max %0d, first half max %0d cycles over %0d flits, %0d and %0d blocks",
                                      name, fmt, n, tx, first, rx, half, flits, env.mon[0].parity_blocks,
                                      env.mon[1].parity_blocks));
    if (tx > 5) tb_log::error(name, $sformatf("%s N=%0d: transmit latency %0d above 5", fmt, n, tx));
    if (rx > 7) tb_log::error(name, $sformatf("%s N=%0d: receive latency %0d above 7", fmt, n, rx));
    if (half > 5) tb_log::error(name, $sformatf("%s N=%0d: first-half receive latency %0d above 5", fmt, n, half));
    if (tx > all_tx) all_tx = tx;
    if (first > all_first) all_first = first;
    if (rx > all_rx) all_rx = rx;
    if (env.cfg.fmt inside {`LK_FMT_LAT, `LK_FMT_LATSPARE} && half > all_half) all_half = half;
    all_flits += flits;
    configs++;
  endtask

  virtual task body();
    bit [11:0] caps[4];
    bit [1:0]  codes[3];
    caps = '{12'h122, 12'h124, 12'h128, 12'h130};
    codes = '{`LK_PAR_N1, `LK_PAR_N2, `LK_PAR_N4};
    env.max_cycles = 3000000;
    min_blocks = 2;
    start_reset();
    foreach (caps[f])
      foreach (codes[c]) begin
        run_config(caps[f], codes[c]);
        for (int d = 0; d < 2; d++) begin
          env.mon[d].parity_blocks = 0;
          env.mon[d].blocks_in_units = 0;
          env.mon[d].near_block_groups = 0;
        end
        if (tb_log::errors >= tb_log::max_errors) break;
      end
    tb_log::note("measure", $sformatf("latency_parity: transmit latency max %0d cycles (limit 5), first byte max %0d, receive latency max %0d cycles (limit 7), latency-optimized first half max %0d cycles (limit 5), %0d flits in %0d configurations",
                                      all_tx, all_first, all_rx, all_half, all_flits, configs));
    expect_true(configs == 12, $sformatf("%0d of 12 configurations ran", configs));
  endtask
endclass

// Retimer partner pacing a parity stream: credits run out at nonzero phases
class test_parity_retimer extends test_parity;
  int starved;   // cycles A sent nothing at a nonzero phase after a block, with a beat offered

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Sample at the falling edge, where the outputs of the last rising edge are settled
  task automatic watch_starved();
    forever begin
      @(negedge env.vif[0].clk);
      if (env.phy.is_active() && env.vif[0].m_raw_valid !== 1'b1 && env.vif[0].s_flit_valid[0] === 1'b1 &&
          env.mon[0].parity_blocks > 0 && env.mon[0].stream_phase() != 0)
        starved++;
    end
  endtask

  virtual task body();
    int n;
    fork
      watch_starved();
    join_none
    env.set_partner(1, 1'b1);
    env.partner[1].retimer = 1'b1;
    env.partner[1].credits = 8;
    env.partner[1].drain_period = 6;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    negotiate();
    env.start_traffic(0, 0, count, 100);
    env.start_traffic(1, 0, count / 4, 50);

    // Wait for the first block, so the phase is no longer zero
    n = 0;
    while (env.mon[0].parity_blocks == 0 && n < 40000) begin
      env.cycles(1);
      n++;
    end
    env.cycles(600);
    env.chan[0].add_hit(HIT_STREAM, (env.cfg.fmt == `LK_FMT_68B) ? 3 : 1);
    env.cycles(600);
    negotiate();
    env.wait_delivered(drain_limit);
    env.cycles(200);
    tb_log::note(name, $sformatf("retimer buffer peak %0d of %0d credits, %0d empty cycles at a nonzero phase after a block with a beat offered",
                                 env.partner[1].rt_max_fill, env.partner[1].credits, starved));
    expect_true(starved > 0, "A never ran out of credit at a nonzero phase after a block");
    expect_true(env.chan[0].corrupted > 0, "no flit was corrupted");
    require_blocks();
  endtask
endclass

// Corrupted parity bytes: logged and reported, with no other effect
class test_parity_byte_error extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 2500;
  endfunction

  // Hit one parity byte of the next block in direction d, in bits lo to hi
  task automatic hit_block(int d, int lo, int hi);
    int n;
    int hits_then;
    hits_then = env.chan[d].corrupted;
    env.chan[d].add_hit(HIT_STREAM, 0, $urandom_range(63), lo, hi);
    n = 0;
    while (env.chan[d].corrupted == hits_then && n < 20000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.chan[d].corrupted > hits_then, $sformatf("%s: no parity byte was hit", env.chan[d].name));
    env.cycles(env.chan[d].latency + 40);
  endtask

  // Counters and logs that a parity mismatch must leave alone
  task automatic read_quiet(output bit [31:0] values[2][3]);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_REPLAY_CNT, values[s][0]);
      env.apb[s].read(REG_NAK_CNT, values[s][1]);
      env.apb[s].read(REG_CE_LOG, values[s][2]);
    end
  endtask

  virtual task body();
    bit [31:0] quiet_then[2][3];
    bit [31:0] quiet_now[2][3];
    int        retrains;
    int        replayed;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    negotiate();
    env.apb[1].write(REG_CE_IRQ_EN, 32'h1 << `LK_CE_PARITY);
    start_all(count, load);
    corrupting = 1'b1;
    read_quiet(quiet_then);
    retrains = env.phy.retrains;
    replayed = env.mon[0].replayed_units + env.mon[1].replayed_units;

    tb_log::note(name, "bit 0 of a parity byte from A to B");
    expect_true(env.vif[1].irq === 1'b0, "B irq high before the mismatch");
    hit_block(0, 0, 0);
    log_bit_expect(1, REG_CE_LOG, `LK_CE_PARITY, 1'b1, "parity mismatch log");
    expect_true(env.vif[1].irq === 1'b1, "B irq low with CE bit 4 set and enabled");
    env.apb[1].write(REG_CE_LOG, 32'h1 << `LK_CE_PARITY);
    env.cycles(3);
    log_bit_expect(1, REG_CE_LOG, `LK_CE_PARITY, 1'b0, "parity mismatch log after clearing");
    expect_true(env.vif[1].irq === 1'b0, "B irq still high after the log was cleared");

    tb_log::note(name, "bits 7 to 1 of a parity byte from B to A, with A's interrupt not enabled");
    hit_block(1, 1, 7);
    log_bit_expect(0, REG_CE_LOG, `LK_CE_PARITY, 1'b1, "parity log for a nonzero upper bit");
    expect_true(env.vif[0].irq === 1'b0, "A irq high with CE bit 4 not enabled");
    env.apb[0].write(REG_CE_IRQ_EN, 32'h1 << `LK_CE_PARITY);
    env.cycles(3);
    expect_true(env.vif[0].irq === 1'b1, "A irq low after CE bit 4 was enabled");

    // No replay, NAK, retrain or other log
    read_quiet(quiet_now);
    for (int s = 0; s < 2; s++) begin
      expect_true(quiet_now[s][0] == quiet_then[s][0], $sformatf("%s REPLAY_CNT moved from %0d to %0d", side_name(s),
                                                          quiet_then[s][0], quiet_now[s][0]));
      expect_true(quiet_now[s][1] == quiet_then[s][1], $sformatf("%s NAK_CNT moved from %0d to %0d", side_name(s),
                                                          quiet_then[s][1], quiet_now[s][1]));
      expect_true((quiet_now[s][2] & ~(32'h1 << `LK_CE_PARITY)) == (quiet_then[s][2] & ~(32'h1 << `LK_CE_PARITY)),
                  $sformatf("%s CE_LOG %h after a parity mismatch, %h before", side_name(s), quiet_now[s][2],
                            quiet_then[s][2]));
    end
    expect_true(env.phy.retrains == retrains, "a parity mismatch caused a retrain");
    expect_true(env.mon[0].replayed_units + env.mon[1].replayed_units == replayed,
                "a parity mismatch caused a replay on the wire");
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
  endtask
endclass

// Negotiation outcomes: refused, one side enabled, mixed N, lost messages, a request met in ACTIVE
class test_parity_negotiation extends test_parity;
  int scenario;   // 0 scripted partner, 1 two adapters
  int blocks_seen[2];

  function new(tb_env env, string name, int scenario);
    super.new(env, name);
    this.scenario = scenario;

    // A beat of several modules carries as many flits, so the streams need as many times the count
    count = 1200 * MODULES;
  endfunction

  // Traffic both ways, enough that each side's own N would have placed a block
  task automatic round_traffic();
    longint need[2];
    start_all(count, load);
    env.wait_delivered(drain_limit);
    env.cycles(100);
    for (int d = 0; d < 2; d++) begin
      need[d] = 65536 * parity_code_n(env.scfg[d].par_code);
      expect_true(env.mon[d].data_count >= need[d],
                  $sformatf("%s carried %0d data bytes, fewer than one block period (%0d)", env.mon[d].name,
                            env.mon[d].data_count, need[d]));
      if (expect_on[d])
        expect_true(env.mon[d].parity_blocks > blocks_seen[d],
                    $sformatf("%s: no parity block in this round", env.mon[d].name));
      else
        expect_true(env.mon[d].parity_blocks == blocks_seen[d],
                    $sformatf("%s: parity blocks checked with parity off", env.mon[d].name));
      blocks_seen[d] = env.mon[d].parity_blocks;
    end
  endtask

  task automatic round(string what, bit enable_a, bit [1:0] code_a, bit enable_b, bit [1:0] code_b);
    tb_log::note(name, what);
    program_parity(0, enable_a, code_a);
    program_parity(1, enable_b, code_b);
    negotiate();
    round_traffic();
  endtask

  // Both enabled, and the first sideband message of one kind from side s is corrupted
  task automatic lost_message(int s, bit [5:0] opc);
    int start_tick;
    int requester;
    int requests;
    int answers;
    requester = (opc == `LK_OPC_PAR_REQ) ? s : 1 - s;
    tb_log::note(name, $sformatf("both enabled, the first %s from %s lost on the sideband", opc_name(opc),
                                 side_name(s)));
    program_parity(0, 1'b1, `LK_PAR_N1);
    program_parity(1, 1'b1, `LK_PAR_N2);
    env.sbc[s].corrupt_opc = opc;
    env.sbc[s].corrupt_opc_en = 1'b1;
    env.sbc[s].corrupt_bit = 20;
    requests = env.sbmon.par_req_seen[requester];
    answers = env.sbmon.par_ack_seen[1 - requester];
    expect_given = 1'b1;
    expect_on = 2'b11;
    start_tick = env.ticks;
    negotiate(80000);
    expect_given = 1'b0;
    requests = env.sbmon.par_req_seen[requester] - requests;
    answers = env.sbmon.par_ack_seen[1 - requester] - answers;
    tb_log::note(name, $sformatf("retrain took %0d ticks, %s sent %0d requests and got %0d PAR_ACK",
                                 env.active_tick - start_tick, side_name(requester), requests, answers));
    expect_true(env.sbc[s].corrupted > 0, "the message was not corrupted");
    expect_true(requests == 2, $sformatf("%s sent %0d PAR_REQ, expected one resend", side_name(requester), requests));
    expect_true(answers == ((opc == `LK_OPC_PAR_REQ) ? 1 : 2),
                $sformatf("%s answered %0d times", side_name(1 - requester), answers));
    expect_true(env.active_tick - start_tick >= 2048,
                $sformatf("Active again %0d ticks after the retrain began, before the 2048-tick resend",
                          env.active_tick - start_tick));
    log_bit_expect(1 - s, REG_CE_LOG, `LK_CE_SB, 1'b1, "sideband error log for the lost message");
    env.sbc[s].corrupted = 0;
    round_traffic();
  endtask

  virtual task body();
    env.max_cycles = 1000000;
    if (scenario == 0) env.set_partner(1, 1'b1);
    start_reset();
    bring_up();
    if (scenario == 0) begin
      int acks;
      int answers;
      round("A enabled, partner not: the partner answers PAR_NAK", 1'b1, `LK_PAR_N1, 1'b0, `LK_PAR_N1);
      round("partner enabled with code 2, A not: A answers PAR_NAK", 1'b0, `LK_PAR_N1, 1'b1, `LK_PAR_N4);
      env.partner[1].par_no_request = 1'b1;
      round("partner enabled but sending no request: parity from A to B only", 1'b1, `LK_PAR_N4, 1'b1, `LK_PAR_N1);
      env.partner[1].par_no_request = 1'b0;
      round("both enabled, A N=2, partner N=1", 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N1);

      // A request met in ACTIVE is held and answered when RETRAIN is entered
      tb_log::note(name, "PAR_REQ from the partner while A is Active");
      acks = env.sbmon.par_ack_seen[0];
      answers = acks + env.sbmon.par_nak_seen[0];
      env.partner[1].inject_q.push_back(sb_encode(`LK_OPC_PAR_REQ, 0, {54'b0, `LK_PAR_N1}));
      env.cycles(3000);
      expect_true(env.sbmon.par_ack_seen[0] + env.sbmon.par_nak_seen[0] == answers,
                  "A answered a PAR_REQ while its raw interface was Active");
      check_states();
      expect_given = 1'b1;
      expect_on = 2'b11;
      negotiate();
      expect_given = 1'b0;
      acks = env.sbmon.par_ack_seen[0] - acks;
      expect_true(acks == 2, $sformatf("A sent %0d PAR_ACK in the retrain, expected 2 (held request and new one)", acks));
      round_traffic();
    end else begin
      round("A enabled, B not", 1'b1, `LK_PAR_N2, 1'b0, `LK_PAR_N1);
      round("B enabled, A not", 1'b0, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      round("both enabled, A code 0 (N=1), B code 3 (sent as 2, N=4)", 1'b1, `LK_PAR_N1, 1'b1, 2'd3);
      read_expect(1, REG_PARITY, 32'h7, 32'h7, "PARITY with code 3");
      lost_message(1, `LK_OPC_PAR_REQ);
      lost_message(0, `LK_OPC_PAR_ACK);
    end
    check_parity_log();
  endtask
endclass

// Unanswered requests: resent every 2048 ticks, then LINKERROR and a handshake timeout
class test_parity_no_answer extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int start_tick;
    int error_tick;
    int requests;
    int n;
    env.max_cycles = 400000;
    env.set_partner(1, 1'b1);
    env.partner[1].par_mute = 1'b1;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b0, `LK_PAR_N1);
    start_reset();
    bring_up();
    requests = env.sbmon.par_req_seen[0];
    start_tick = env.ticks;
    env.phy.force_retrain = 1'b1;
    env.cycles(5);
    error_tick = -1;
    n = 0;
    while (n < 100000) begin
      env.cycles(1);
      n++;
      if (env.vif[0].raw_linkerror_req === 1'b1) begin
        error_tick = env.ticks;
        break;
      end
      if (env.phy.state == PHY_ACTIVE) begin
        tb_log::error(name, "the link left RETRAIN with A's parity request unanswered");
        break;
      end
    end
    requests = env.sbmon.par_req_seen[0] - requests;
    tb_log::note(name, $sformatf("A sent %0d PAR_REQ in the retrain", requests));
    expect_true(error_tick >= 0, "no LINKERROR request after the unanswered parity request");
    if (error_tick >= 0)
      expect_true(error_tick - start_tick >= 8192 && error_tick - start_tick <= 8192 + 8,
                  $sformatf("LINKERROR requested %0d ticks into the retrain, expected 8192", error_tick - start_tick));
    // The resend at 8192 ticks meets the timeout, so four or five requests are accepted
    expect_true(requests == 4 || requests == 5, $sformatf("%0d PAR_REQ in 8192 ticks, expected one per 2048", requests));
    log_bit_expect(0, REG_UE_LOG, `LK_UE_HS_TIMEOUT, 1'b1, "handshake timeout log");
  endtask
endclass

// Block positions restart at every Active entry
class test_parity_origin extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 5000;
  endfunction

  // Retrain when the A to B stream is between lo and hi bytes into its block period
  task automatic retrain_at(longint lo, longint hi);
    int n;
    int blocks[2];
    n = 0;
    while (!(env.mon[0].data_count % 65536 >= lo && env.mon[0].data_count % 65536 < hi &&
             env.mon[0].data_count >= 65536) && n < 40000) begin
      env.cycles(1);
      n++;
    end
    tb_log::note(name, $sformatf("retrain %0d data bytes into the block period", env.mon[0].data_count % 65536));
    expect_true(n < 40000, "the retrain position was not reached");
    negotiate();
    for (int d = 0; d < 2; d++) blocks[d] = env.mon[d].parity_blocks;
    n = 0;
    while ((env.mon[0].parity_blocks == blocks[0] || env.mon[1].parity_blocks == blocks[1]) && n < 40000) begin
      env.cycles(1);
      n++;
    end
    for (int d = 0; d < 2; d++)
      expect_true(env.mon[d].parity_blocks > blocks[d], $sformatf("%s: no block after the retrain", env.mon[d].name));
  endtask

  virtual task body();
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    negotiate();
    start_all(count, load);
    retrain_at(40000, 48000);
    retrain_at(256, 4096);
    retrain_at(62000, 65000);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();
  endtask
endclass

// Ack-carrying NOPs at phases 64, 128 and 192 on a one-way link
class test_parity_ack_nop extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bit [31:0] data;
    string     phases;
    phases = "";
    env.scfg[0].replay_threshold = 9'h080;
    env.scfg[1].replay_threshold = 9'h080;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    negotiate();
    for (int k = 1; k <= 3; k++) begin
      int n;
      int phase;

      // Both ways until the B to A stream has passed k blocks
      env.start_traffic(0, 0, 100000, 100);
      env.start_traffic(1, 0, 100000, 100);
      n = 0;
      while (env.mon[1].parity_blocks < k && n < 60000) begin
        env.cycles(1);
        n++;
      end
      for (int s = 0; s < 2; s++) env.proto[s][0].withdraw();
      env.wait_delivered(drain_limit);
      env.cycles(300);
      phase = env.mon[1].stream_phase();
      tb_log::note(name, $sformatf("B to A stream rests at phase %0d after %0d blocks", phase,
                                   env.mon[1].parity_blocks));
      if (phase != 0) phases = {phases, $sformatf(" %0d", phase)};
      env.apb[0].write(REG_REPLAY_CNT, 32'h0);
      env.apb[0].write(REG_CE_LOG, 32'h1 << `LK_CE_REPLAY_TIMEOUT);

      // Short bursts from A alone, each followed by a gap longer than the replay threshold
      for (int burst = 0; burst < 8; burst++) begin
        env.start_traffic(0, 0, 1 + $urandom_range(4), 100);
        env.wait_delivered(drain_limit);
        env.cycles(600);
      end
      env.apb[0].read(REG_REPLAY_CNT, data);
      expect_true(data == 0, $sformatf("phase %0d: A started %0d replays, so an ack was not completed", phase, data));
      log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b0, "replay timeout log at A");
      expect_true(env.phy.retrains == 1, $sformatf("%0d retrains, only the negotiation expected", env.phy.retrains));
    end
    tb_log::note(name, $sformatf("ack NOP bursts ran with B to A resting at phases%s", phases));
    expect_true(phases != "", "B to A never rested at a nonzero phase, so no ack NOP could wait for its tail");
    require_blocks();
    check_parity_log();
  endtask
endclass

// Latency-optimized halves of two flits in one beat at phase 128
class test_parity_lat_split extends test_parity;
  int joined;       // receive port beats that finish one flit and begin the next
  int split_half;   // receive port beats with a first half alone

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Count port beats as the scoreboard will judge them; the scoreboard state still precedes this beat
  // Each module slot of a beat is judged on its own, against the open flit of that slot.
  task automatic watch_port();
    forever begin
      @(negedge env.vif[1].clk);
      if (env.vif[1].m_flit_valid[0] === 1'b1) begin
        for (int m = 0; m < MODULES; m++) begin
          bit [SLOT_LANES-1:0] lanes;
          bit open;
          lanes = env.vif[1].m_flit_lane_valid[0][m*SLOT_LANES+:SLOT_LANES];
          open = (MODULES > 1) ? (env.sb[0][0].open_item[m] != null) : env.sb[0][0].half_open;
          if (lanes == 4'b1111 && open) joined++;
          if (lanes == 4'b0011) split_half++;
        end
      end
    end
  endtask

  virtual task body();
    fork
      watch_port();
    join_none
    super.body();
    tb_log::note(name, $sformatf("A to B: %0d flits started at a nonzero phase, B port beats joining two flits %0d, first halves alone %0d",
                                 env.mon[0].split_flits, joined, split_half));
    expect_true(env.mon[0].split_flits > 0, "no flit started at phase 128, so the case was not reached");
    expect_true(joined > 0, "no receive port beat carried halves of two flits");
    expect_true(env.sb[0][0].first_halves > 0, "no first half reached B's port ahead of its second half");
  endtask
endclass

// Error episodes around latency-optimized halves, whole and split across beats. The first half
// decides a flit: the expected first half is released even inside an episode and ends it, so a
// later second-half failure starts a new episode with its own NAK.
class test_parity_lat_episode extends test_parity;
  int naks_then;
  int replays_then;

  function new(tb_env env, string name);
    super.new(env, name);
    count = 1500;
  endfunction

  // Corrupt the next target in the A to B stream, then wait until it was hit
  task automatic hit(int what);
    int n;
    int hits_then;
    hits_then = env.chan[0].corrupted;
    env.chan[0].add_hit(HIT_STREAM, what);
    n = 0;
    while (env.chan[0].corrupted == hits_then && n < 3000) begin
      env.cycles(1);
      n++;
    end
    if (env.chan[0].corrupted == hits_then) begin
      env.chan[0].hits.delete();
      tb_log::error(name, $sformatf("target %0d never seen in the A to B stream", what));
    end
  endtask

  // Wait for B's NAK, so that the next payload flit on the A to B wire is the replay
  task automatic wait_nak(int naks);
    int n;
    n = 0;
    while (env.mon[0].naks == naks && n < 400) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.mon[0].naks > naks, "no NAK within 400 cycles of the corruption");
  endtask

  task automatic case_start(string what);
    bit [31:0] data;
    tb_log::note(name, $sformatf("%s, A to B at phase %0d", what, env.mon[0].stream_phase()));
    env.apb[0].write(REG_CE_LOG, 32'h1 << `LK_CE_REPLAY_TIMEOUT);
    env.apb[1].read(REG_NAK_CNT, data);
    naks_then = data;
    env.apb[0].read(REG_REPLAY_CNT, data);
    replays_then = data;
  endtask

  // One NAK per episode (a NAK header repeated in the same beat may count twice), replays only
  // for NAKs and none from the timer
  task automatic case_end(int naks, int replays_min, int replays_max);
    bit [31:0] data;
    env.wait_delivered(drain_limit);
    env.cycles(300);
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data - naks_then >= naks && data - naks_then <= 2 * naks,
                $sformatf("B counted %0d NAKs, the case has %0d episodes", data - naks_then, naks));
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data - replays_then >= replays_min && data - replays_then <= replays_max,
                $sformatf("A started %0d replays, the case expects %0d to %0d", data - replays_then, replays_min,
                          replays_max));
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b0, "replay timer log at A");
  endtask

  // First half of the head flit of a burst: the replayed flit ends the episode
  task automatic first_half();
    case_start("first-half failure at the head of a burst");
    env.chan[0].add_hit(HIT_STREAM, 1);
    env.start_traffic(0, 0, 4, 100);
    case_end(1, 1, 1);
  endtask

  // Second half of a lone flit, then again of its replay: two episodes, no timer
  task automatic second_half_twice();
    int naks;
    case_start("second-half failure of a lone flit and of its replay");
    naks = env.mon[0].naks;
    env.start_traffic(0, 0, 1, 100);
    hit(5);
    wait_nak(naks);
    hit(5);
    case_end(2, 2, 2);
  endtask

  // First half of a lone flit, then the second half of its replay
  task automatic first_then_second();
    int naks;
    case_start("first-half failure of a lone flit, then second-half failure of its replay");
    naks = env.mon[0].naks;
    env.start_traffic(0, 0, 1, 100);
    hit(1);
    wait_nak(naks);
    hit(5);
    case_end(2, 2, 2);
  endtask

  // A corrupted NOP opens an episode with nothing to replay; the next flit fails in its second half
  task automatic nop_then_second();
    int naks;
    case_start("NOP failure, then second-half failure of the next flit");
    naks = env.mon[0].naks;
    env.start_traffic(0, 0, 1, 100);
    env.start_traffic(1, 0, 1, 100);
    hit(6);
    wait_nak(naks);
    env.cycles(env.chan[1].latency + 40);
    env.start_traffic(0, 0, 1, 100);
    hit(5);
    case_end(2, 1, 2);
  endtask

  // Second half of a lone flit whose first half came in an earlier beat
  task automatic split_second_half();
    case_start("second-half failure of a split lone flit");
    env.start_traffic(0, 0, 1, 100);
    hit(2);
    case_end(1, 1, 1);
  endtask

  // Load both ways until the A to B stream has passed its next block
  task automatic next_block();
    int blocks;
    blocks = env.mon[0].parity_blocks;
    env.start_traffic(0, 0, 100000, 100);
    env.start_traffic(1, 0, 100000, 100);
    while (env.mon[0].parity_blocks == blocks && env.mon[0].data_count < 400000) env.cycles(1);
    for (int s = 0; s < 2; s++) env.proto[s][0].withdraw();
    env.wait_delivered(drain_limit);
    expect_true(env.mon[0].parity_blocks > blocks, "the A to B stream passed no block");
  endtask

  virtual task body();
    env.scfg[0].replay_threshold = 9'h1FF;
    env.scfg[1].replay_threshold = 9'h1FF;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    negotiate();
    corrupting = 1'b1;

    // Whole flits at phase 0, then split flits at phases 64 and 128
    second_half_twice();
    nop_then_second();
    first_then_second();
    next_block();
    first_half();
    second_half_twice();
    nop_then_second();
    first_then_second();
    next_block();
    split_second_half();
    first_half();
    second_half_twice();

    tb_log::note(name, $sformatf("%0d first halves reached B's port ahead of their second half",
                                 env.sb[0][0].first_halves));
    expect_true(env.sb[0][0].first_halves > 0, "no first half reached B's port ahead of its second half");

    // Random errors both ways
    start_all(count, load);
    env.chan[0].err_ppm = 2000;
    env.chan[1].err_ppm = 2000;
    env.wait_delivered(drain_limit);
    stop_errors();
    env.cycles(200);
    require_blocks();
  endtask
endclass

// Retrains that cut a flit between its released first half and its second half
class test_parity_lat_retrain extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 4000;
  endfunction

  virtual task body();
    int cut;
    set_parity(env, 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N2);
    start_reset();
    bring_up();
    negotiate();
    start_all(count, load);
    cut = 0;
    for (int r = 0; r < 4; r++) begin
      int n;

      // Retrain while the stream is at phase 128, between its first and second block
      n = 0;
      while (!(env.mon[0].data_count > 131072 + 1024 && env.mon[0].data_count < 2 * 131072 - 8192) && n < 20000) begin
        env.cycles(1);
        n++;
      end
      env.cycles($urandom_range(100));
      tb_log::note(name, $sformatf("retrain in mid-traffic at phase %0d", env.mon[0].stream_phase()));
      fork
        negotiate();
        begin
          env.cycles(12);
          if (env.sb[0][0].half_open) cut++;
        end
      join
    end
    env.wait_delivered(drain_limit);
    env.cycles(200);
    tb_log::note(name, $sformatf("%0d of 4 retrains found a first half released and its second half pending", cut));
    expect_true(cut > 0, "no retrain came between the halves of a flit");
    expect_true(env.sb[0][0].first_halves > 0, "no first half reached B's port ahead of its second half");
    for (int s = 0; s < 2; s++) read_expect(s, REG_NAK_CNT, 32'h0, '1, $sformatf("NAK_CNT of %s", side_name(s)));
    require_blocks();
    check_parity_log();
  endtask
endclass

// L1 clears the parity states; the wake passes through RETRAIN, which negotiates them again
class test_parity_l1 extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 1200;
  endfunction

  virtual task body();
    int n;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    negotiate();
    start_all(count, load);
    env.wait_delivered(drain_limit);

    tb_log::note(name, "both protocol layers request L1");
    for (int s = 0; s < 2; s++) env.proto[s][0].want_state = `LK_ST_L1;
    n = 0;
    while (env.phy.state != PHY_L1 && n < 20000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.phy.state == PHY_L1, "the raw interface did not reach L1");
    env.cycles(100);
    for (int s = 0; s < 2; s++)
      read_expect(s, REG_STATE, 32'h0, 32'h3000, $sformatf("STATE parity bits of %s in L1", side_name(s)));

    tb_log::note(name, "both protocol layers request ACTIVE");
    for (int s = 0; s < 2; s++) begin
      req_before[s] = env.sbmon.par_req_seen[s];
      ack_before[s] = env.sbmon.par_ack_seen[s];
      nak_before[s] = env.sbmon.par_nak_seen[s];
      env.proto[s][0].want_state = `LK_ST_ACTIVE;
    end
    env.wait_link_up(40000);
    tb_log::note(name, $sformatf("%0d raw retrains so far, PAR_REQ from A %0d and B %0d during the wake",
                                 env.phy.retrains, env.sbmon.par_req_seen[0] - req_before[0],
                                 env.sbmon.par_req_seen[1] - req_before[1]));
    expect_on = derived_on();
    check_messages();
    check_states();
    for (int d = 0; d < 2; d++) env.mon[d].parity_blocks = 0;
    start_all(count, load);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();
  endtask
endclass

// Testbench self-test: a partner on each side, A with a planted parity fault that its stream
// monitor must report
class test_parity_selftest extends test_parity;
  int fault;

  function new(tb_env env, string name, int fault);
    super.new(env, name);
    this.fault = fault;
  endfunction

  virtual task body();
    env.set_partner(0, 1'b1);
    env.set_partner(1, 1'b1);
    env.partner[0].fault = fault;
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    if (fault == 11) set_caps(env, 12'h130);

    // The partner keeps its flit port ready up near blocks, which the ready rule must report
    if (fault == 0) begin
      set_caps(env, 12'h130);
      env.watch_partner_port[0] = 1'b1;
      env.mon[0].ready_rule = 1'b1;
    end
    tb_log::expect_who = "mon A>B";
    start_reset();
    bring_up();
    negotiate();
    start_all(count, load);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    tb_log::note(name, $sformatf("planted fault %0d reported %0d times, %0d parity blocks", fault,
                                 tb_log::expected_hits, env.mon[0].parity_blocks));
    expect_true(env.mon[0].parity_blocks > 0, "no parity block from A");
    expect_true(tb_log::expected_hits > 0, $sformatf("planted fault %0d not reported by mon A>B", fault));
    if (fault == 0)
      expect_true(env.mon[0].ready_checked > 0, "the flit port ready was never checked near a block");
    tb_log::expect_who = "";
  endtask
endclass

// Raw format carries no parity, whatever the enables
class test_parity_raw extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 800;
  endfunction

  virtual task body();
    int acks;
    set_caps(env, CAP_RAW_ONLY);
    set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    acks = env.sbmon.par_ack_seen[0] + env.sbmon.par_ack_seen[1];
    expect_given = 1'b1;
    expect_on = 2'b00;
    negotiate();
    expect_true(env.sbmon.par_ack_seen[0] + env.sbmon.par_ack_seen[1] == acks, "a parity request was acked in raw format");
    start_all(count, load);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    for (int d = 0; d < 2; d++)
      expect_true(env.mon[d].beats >= 65536 / 256, $sformatf("%s carried %0d beats, fewer than one block period",
                                                             env.mon[d].name, env.mon[d].beats));
    check_parity_log();
  endtask
endclass

// Light traffic in 68B with N=1: A sends one full group per flit port beat, at most one beat in
// three cycles, and both PHYs take every beat. The lane queue never fills, so near each block
// the flit port rule is what holds the readies low.
class test_parity_ready_light extends test_parity;
  int want_blocks = 8;
  int beat_gap = 3;

  function new(tb_env env, string name);
    super.new(env, name);
    count = 12000;
  endfunction

  virtual task body();
    int n;
    int low_cycles;
    int held_cycles;
    tb_monitor m;
    m = env.mon[0];
    low_cycles = 0;
    held_cycles = 0;
    start_reset();
    bring_up();
    negotiate();

    // Offer the traffic and count the cycles in which A's ready was low while stack 0 was Active
    tb_log::note(name, $sformatf("A sends full groups, one flit port beat at most every %0d cycles, until %0d blocks",
                                 beat_gap, want_blocks));
    env.proto[0][0].lanes_68b = 4;
    env.proto[0][0].min_gap = beat_gap;
    env.start_traffic(0, 0, count, 100);
    n = 0;
    while (m.parity_blocks < want_blocks && n < 60000) begin
      env.cycles(1);
      n++;
      if (env.vif[0].flit_state_sts[0] != `LK_ST_ACTIVE) continue;
      if (env.vif[0].s_flit_ready[0] !== 1'b1) begin
        low_cycles++;
        if (env.vif[0].s_flit_valid[0] === 1'b1) held_cycles++;
      end
    end
    env.proto[0][0].withdraw();
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();

    // Every block of the A to B stream must have been checked with stack 0 Active
    tb_log::note(name, $sformatf("%s: %0d blocks, %0d checked, %0d cycles with both readies low in their windows, %0d cycles with stack 0's ready low while Active in all, %0d of them with a beat offered",
                                 m.name, m.parity_blocks, m.ready_checked, m.ready_low_cycles, low_cycles,
                                 held_cycles));
    expect_true(m.parity_blocks >= want_blocks, $sformatf("%s carried %0d blocks, the test needs %0d", m.name,
                                                          m.parity_blocks, want_blocks));
    expect_true(m.ready_checked == m.parity_blocks,
                $sformatf("%s: readies checked at %0d of %0d blocks", m.name, m.ready_checked, m.parity_blocks));
    expect_true(env.chan[0].ready_cycles > 0 && env.chan[0].ready_mode == READY_ALWAYS,
                "the A to B PHY did not take every beat");
  endtask
endclass

// Build a parity test by name, or return null
// Replays of the A to B stream that end a few chunks before a parity block, in 68B with N of 1, 2
// and 4. A group boundary lies a fixed number of chunks modulo 17 before each block, so every block
// allows one residue, and one corruption per block is timed from the running mean of the
// distance between the corruption and the replay end. On the other blocks a second corruption
// follows at a random delay, so that some NAKs arrive while a replay ends. With a retimer as B,
// only N=1 is run over fewer blocks, and each replay that ends where its NOP group repeats is held
// there by stopping the retimer's credit returns (steer_hold). The second corruption is left out
// once the hold is aimed at the replay end, because it would move that end.
class test_parity_replay_end extends test_parity;
  int targets[10] = '{0, 1, 16, 17, 18, 33, 34, 35, 50, 51};
  int block_budget[3] = '{200, 120, 70};
  bit [1:0] codes[3] = '{`LK_PAR_N1, `LK_PAR_N2, `LK_PAR_N4};
  int reached[int];
  bit [9:0] reached_n[3];
  int attempts;
  int replay_ends;
  longint distance;
  int     samples;
  int     end_cycles;      // running mean of the cycles from a corruption to its replay end
  int     doubles;
  bit     retimer;
  int     min_reached = 6;
  int     modes = 3;

  // Credit hold against a retimer
  int     hold_cycles = 24;  // cycles without a beat that end a hold
  int     hold_ahead = 2048; // data bytes that the returns are fed ahead of the wire before the aim
  int     hold_limit = 400;  // cycles without a beat that end a hold short of the replay end
  bit     hold_external;     // the test ends a hold behind the replay itself
  bit     hold_set;
  bit     hold_done;
  longint hold_end;          // replay end that the hold is aimed at
  int     hold_cap;
  int     hold_still;
  int     hold_beats;
  longint hold_stop;
  int     hold_stop_len;
  bit     hold_behind;       // the wire stopped behind the last replayed unit near a block
  int     hold_starts;       // replay starts seen when the wire stopped
  int     hold_aimed;
  int     hold_stopped;
  int     hold_late;
  int     hold_reached;
  int     hold_kept;         // second corruptions left out to keep an aimed replay end
  int     hold_ready_checked;
  int     hold_ready_high;
  int     min_held = 3;

  function new(tb_env env, string name);
    super.new(env, name);
    stacks = 2'b01;
    count = 0;
    drain_limit = 60000;
  endfunction

  // Keep the A to B flit port busy
  task automatic run_cycles(int n);
    for (int i = 0; i < n; i++) begin
      if (env.proto[0][0].to_send - env.proto[0][0].sent < 2000) env.start_traffic(0, 0, 4000, 100);
      env.cycles(1);
    end
  endtask

  // Chunks before a block at the group boundaries that lead to block k
  function int block_residue(longint k);
    return int'((k * env.mon[0].block_data) % `LK_68B_GROUP_BYTES) / 16;
  endfunction

  function bit useful(longint k);
    foreach (targets[i])
      if (targets[i] % 17 == block_residue(k)) return 1'b1;
    return 1'b0;
  endfunction

  // Target for block k: an unreached position of its residue first, else a position for calibration
  function int pick_target(longint k, int attempt);
    int r;
    int pick;
    r = block_residue(k);

    // Against a retimer, the position nearest the middle of the repeat, for the credit hold
    if (retimer) return (r < 8) ? r + 34 : r + 17;
    pick = -1;
    foreach (targets[i])
      if (targets[i] % 17 == r && (pick < 0 || (reached.exists(pick) && !reached.exists(targets[i])))) pick = targets[i];
    if (pick < 0) pick = r + 17 * (attempt % 3);
    return pick;
  endfunction

  // Data bytes up to the end of the running replay, from the units that it has still to send and
  // their separator NOP groups, or -1 outside a replay
  function longint replay_end_now();
    tb_monitor m;
    longint    at;
    m = env.mon[0];
    if (!m.in_replay || !m.have_prev) return -1;
    if (m.prev_num == m.newest && m.nops_since_payload > 0) return m.trail_at;
    at = m.data_count - m.ub_len;
    for (bit [7:0] u = 8'(m.prev_num + 1); u != 8'(m.newest + 1); u++)
      at += (m.store_sep[u] && !(u == 8'(m.prev_num + 1) && m.nops_since_payload > 0)) ? 2 * `LK_68B_GROUP_BYTES :
            `LK_68B_GROUP_BYTES;
    return at;
  endfunction

  // Data bytes from a stream position to the next block
  function longint left_from(longint at);
    return env.mon[0].block_data - (at % env.mon[0].block_data);
  endfunction

  function void hold_clear();
    env.partner[1].credit_cap = -1;
    hold_set = 1'b0;
    hold_done = 1'b0;
    hold_still = 0;
    hold_stop = -1;
  endfunction

  // Stop the retimer's credit returns at a count that pays for the first trailing NOP group of the
  // replay and not for the next, when the replay ends where its NOP group repeats. Until that end is
  // known the returns are fed only hold_ahead data bytes ahead of the wire, so the count is not yet
  // spent when the end becomes known. The count follows the replay end as the replayed units reach
  // the wire, and the hold ends after hold_cycles cycles without a beat.
  function void steer_hold();
    tb_monitor m;
    tb_partner p;
    longint    e;
    longint    pay;
    int        cap;
    m = env.mon[0];
    p = env.partner[1];
    if (hold_done) return;
    if (hold_set) begin
      if (m.beats == hold_beats) hold_still++;
      else begin
        hold_still = 0;
        hold_beats = m.beats;
      end
      if (hold_still == 1) begin
        hold_stop = m.data_count;
        hold_stop_len = m.ub_len;
        hold_behind = m.behind_replay_near_block();
        hold_starts = m.restart_num.size();
      end

      // The flit port ready stays low while credit holds the stream where the NOP group repeats
      if (hold_behind && hold_still >= 3)
        for (int k = 0; k < 2; k++)
          if (env.vif[0].flit_state_sts[k] == `LK_ST_ACTIVE) begin
            hold_ready_checked++;
            if (env.vif[0].s_flit_ready[k] !== 1'b0) begin
              hold_ready_high++;
              if (hold_ready_high <= 3)
                tb_log::error(name, $sformatf("A's stack %0d flit port ready high at edge %0d while credit held the stream behind a trailing NOP group near a block",
                                              k, tb_log::cyc));
            end
          end

      // End the hold behind the replay, or a long stop anywhere else
      if ((hold_behind && hold_still >= hold_cycles && !hold_external) || hold_still >= hold_limit) begin
        tb_log::note(name, $sformatf("credit hold: replay end %0d (%0d chunks before a block), returns stopped at %0d (%0d data bytes), wire stopped at %0d with %0d bytes of a unit %s, released at edge %0d",
                                     hold_end, left_from(hold_end) / 16, hold_cap, 256 * (hold_cap + p.credits),
                                     hold_stop, hold_stop_len, hold_behind ? "behind the replay" : "elsewhere",
                                     tb_log::cyc));
        p.credit_cap = -1;
        hold_done = 1'b1;
        hold_stopped++;
        return;
      end
    end

    // Aim at the replay end when it lies where the NOP group repeats, else feed the returns
    e = replay_end_now();
    if (e < 0 || left_from(e) < 17 * 16 || left_from(e) > 50 * 16) begin
      if (hold_set) tb_log::note(name, $sformatf("credit hold dropped, the replay end moved to data byte %0d", e));
      hold_set = 1'b0;
      p.credit_cap = int'((m.data_count + hold_ahead) / 256) - p.credits;
      return;
    end
    pay = ((e + `LK_68B_GROUP_BYTES + 255) / 256) * 256;
    cap = int'(pay / 256) - p.credits;
    if (cap < p.rt_returned) begin
      hold_late++;
      tb_log::note(name, $sformatf("credit hold too late: the replay end at data byte %0d needs a count of %0d, %0d returned",
                                   e, cap, p.rt_returned));
      p.credit_cap = -1;
      hold_set = 1'b0;
      hold_done = 1'b1;
      return;
    end
    if (!hold_set) begin
      hold_aimed++;
      hold_beats = m.beats;
      hold_still = 0;
    end
    hold_set = 1'b1;
    hold_end = e;
    hold_cap = cap;
    p.credit_cap = cap;
  endfunction

  // Run cycles, steering the credit hold against a retimer
  task automatic run_held(int n);
    for (int i = 0; i < n; i++) begin
      if (retimer) steer_hold();
      run_cycles(1);
    end
  endtask

  // Corrupt a group so that its replay ends near the next suitable block, and record where it ended
  task automatic one_block(int ni, ref longint blocks_left);
    tb_monitor m;
    longint    k;
    longint    end_at;
    longint    issue_at;
    longint    left;
    int        target;
    int        ends_then;
    int        hits_then;
    int        held_then;
    int        stopped_then;
    int        n;
    int        delay;
    bit        second;
    m = env.mon[0];
    k = m.data_count / m.block_data + 1;
    target = pick_target(k, attempts);
    end_at = k * m.block_data - 16 * target;
    issue_at = end_at - distance;

    // Skip a block that is already too close
    if (m.data_count > issue_at - 512) begin
      run_cycles(1);
      while (m.data_count / m.block_data + 1 == k) run_cycles(1);
      blocks_left--;
      return;
    end
    while (m.data_count < issue_at) run_cycles(1);
    attempts++;
    ends_then = m.replay_end_left.size();
    hits_then = env.chan[0].corrupted;
    if (retimer) hold_clear();
    held_then = m.trail_repeats_held;
    stopped_then = hold_stopped;
    env.chan[0].add_hit(HIT_STREAM, 3);
    n = 0;
    while (env.chan[0].corrupted == hits_then && n < 200) begin
      run_held(1);
      n++;
    end
    if (env.chan[0].corrupted == hits_then) begin
      env.chan[0].hits.delete();
      tb_log::error(name, "no payload group to corrupt within 200 cycles");
      return;
    end
    issue_at = m.data_count;
    n = 0;

    // Corrupt a replayed group, or one sent after the replay, unless the credit hold aims at the replay
    second = !useful(k) && samples > 0;
    if (second) begin
      delay = $urandom_range(end_cycles, end_cycles / 4);
      run_held(delay);
      n = delay;
      if (hold_set) begin
        second = 1'b0;
        hold_kept++;
      end
    end
    if (second) begin
      hits_then = env.chan[0].corrupted;
      env.chan[0].add_hit(HIT_STREAM, 3);
      while (env.chan[0].corrupted == hits_then && n < delay + 200) begin
        run_held(1);
        n++;
      end
      if (env.chan[0].corrupted == hits_then) env.chan[0].hits.delete();
      else doubles++;
    end
    while (m.replay_end_left.size() == ends_then && n < 4000) begin
      run_held(1);
      n++;
    end
    if (retimer) hold_clear();

    // A stream held behind the last replayed unit repeats its NOP group after the release
    if (hold_stopped != stopped_then && hold_behind && m.restart_num.size() == hold_starts) begin
      if (m.trail_repeats_held == held_then)
        tb_log::error(name, $sformatf("the stream was held for credit behind the replay ending at data byte %0d and no repeated NOP group followed",
                                      hold_end));
      else hold_reached++;
    end
    if (m.replay_end_left.size() == ends_then) begin
      tb_log::error(name, $sformatf("no replay ended within 4000 cycles of the corruption at data byte %0d", issue_at));
      return;
    end
    replay_ends++;
    left = m.replay_end_left[$];
    if (!second) begin
      distance = (samples == 0) ? m.replay_end_at[$] - issue_at : (3 * distance + m.replay_end_at[$] - issue_at) / 4;
      end_cycles = (samples == 0) ? n : (3 * end_cycles + n) / 4;
      samples++;
    end
    tb_log::note(name, $sformatf("N=%0d block %0d: aimed at %0d chunks, replay ended %0d bytes (%0d chunks) before a block",
                                 m.parity_n, k, target, left, left / 16));
    foreach (targets[i])
      if (left == 16 * targets[i]) begin
        if (!reached.exists(targets[i])) reached[targets[i]] = 0;
        reached[targets[i]]++;
        reached_n[ni][i] = 1'b1;
      end

    // Let the replay and its NOP groups settle before the next block
    while (m.data_count / m.block_data + 1 == k) run_cycles(1);
    blocks_left--;
  endtask

  virtual task body();
    string list;
    if (retimer) begin
      env.set_partner(1, 1'b1);
      env.partner[1].retimer = 1'b1;
      env.partner[1].credits = 24;
      env.partner[1].drain_period = 3;
      modes = 1;
      block_budget[0] = 40;
      min_reached = 0;
    end
    start_reset();
    bring_up();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].enabled = 1'b1;
    distance = 40 * `LK_68B_GROUP_BYTES;
    corrupting = 1'b1;
    for (int ni = 0; ni < modes; ni++) begin
      longint blocks_left;
      for (int s = 0; s < 2; s++) program_parity(s, 1'b1, codes[ni]);
      negotiate();
      run_cycles(200);
      blocks_left = block_budget[ni];
      while (blocks_left > 0) one_block(ni, blocks_left);
      tb_log::note(name, $sformatf("N=%0d: %0d of the 10 positions reached", parity_code_n(codes[ni]),
                                   $countones(reached_n[ni])));
    end
    // Stop offering flits, then drain
    env.proto[0][0].to_send = env.proto[0][0].sent;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();

    // Report the positions and the repeated NOP groups
    list = "";
    foreach (targets[i]) list = {list, $sformatf(" %0d:%0d", targets[i], reached.exists(targets[i]) ? reached[targets[i]] : 0)};
    tb_log::note(name, $sformatf("%0d corruptions (%0d with a second one), %0d replay ends, %0d of 10 positions reached (chunks:hits)%s",
                                 attempts, doubles, replay_ends, reached.num(), list));
    tb_log::note(name, $sformatf("%s: %0d replay ends with a repeated NOP group, %0d with a NAK, %0d with an ack, %0d with an empty cycle at a group boundary, %0d held near a block, %0d NAKs behind a replay",
                                 env.mon[0].name, env.mon[0].trail_repeats, env.mon[0].trail_repeats_nak,
                                 env.mon[0].trail_repeats_ack, env.mon[0].trail_repeats_idle,
                                 env.mon[0].trail_repeats_held, env.mon[0].trail_naks));
    if (retimer) begin
      tb_log::note(name, $sformatf("credit holds: %0d aimed, %0d too late, %0d stopped the stream, %0d held a repeating NOP group, %0d second corruptions left out for them, flit port ready checked low in %0d stack cycles",
                                   hold_aimed, hold_late, hold_stopped, hold_reached, hold_kept, hold_ready_checked));
      expect_true(hold_ready_checked > 0, "the flit port ready was never checked during a credit hold");
      expect_true(env.mon[0].trail_repeats_held > 0, "no repeated NOP group behind a replay with the stream held for credit");
      expect_true(hold_reached >= min_held, $sformatf("%0d replay ends held for credit while the NOP group repeated, the test needs %0d",
                                                      hold_reached, min_held));
    end
    expect_true(reached.num() >= min_reached, $sformatf("%0d of the 10 replay end positions reached, the test needs %0d",
                                                        reached.num(), min_reached));
    if (reached.exists(17) || reached.exists(18) || reached.exists(33) || reached.exists(34) || reached.exists(35) ||
        reached.exists(50))
      expect_true(env.mon[0].trail_repeats > 0, "a replay ended within two groups of a block and no NOP group was repeated");
  endtask
endclass

// Parity messages that wait in the sideband through a retrain. The B to A sideband takes 2300 to
// 3800 ticks, longer than the 2048-tick resend period, so a request from one side or an answer of
// B goes out twice in the first retrain and the second copy reaches A during the second retrain.
// The enables change between the two retrains, so the late copy says the opposite of what the
// second retrain negotiates.
//   stale_ack      A requests in both. B acks in the first and naks in the second, and the
//                  stall starts after B's own request has left, so only A's answers are late.
//   stale_nak      A requests in both. B naks in the first and acks in the second.
//   stale_request  B requests in the first only, and A naks it. A's enable is set for the
//                  second, in which B's late resend reaches A.
class test_parity_stale extends test_parity;
  int        mode;               // 0 stale_ack, 1 stale_nak, 2 stale_request
  int        stall_cycles;
  bit [1:0]  first_enable;       // per side, in the first retrain
  bit [1:0]  second_enable;
  bit        stall_on;
  int        second_entry = -1;  // edge of the second retrain's entry
  int        second_request = -1;
  int        second_exit = -1;
  int        stale_edge = -1;
  int        fresh_edge = -1;
  bit [7:0]  stale_num;
  bit [7:0]  fresh_num;
  int        linkerror_req_cycles[2];

  function new(tb_env env, string name, int mode);
    super.new(env, name);
    this.mode = mode;
    count = 800;
    stall_cycles = 4600 + $urandom_range(3000);
    case (mode)
      0: begin
        first_enable = 2'b11;
        second_enable = 2'b01;
      end
      1: begin
        first_enable = 2'b01;
        second_enable = 2'b11;
      end
      default: begin
        first_enable = 2'b10;
        second_enable = 2'b01;
      end
    endcase
    set_parity(env, first_enable[0], `LK_PAR_N1, first_enable[1], `LK_PAR_N1);
  endfunction

  // Start the stall, note the second retrain's messages at A's ports and every LINKERROR request
  task automatic watch();
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (!stall_on && env.phy.retrains == 1 && (mode != 0 || (env.sbc[1].obs_valid &&
          env.sbc[1].obs_msg[`LK_SB_OPC] == `LK_OPC_PAR_REQ))) begin
        env.sbc[1].delay = stall_cycles;
        stall_on = 1'b1;
        tb_log::note(name, $sformatf("B to A sideband messages now take %0d cycles", stall_cycles));
      end
      if (env.phy.retrains == 2 && second_entry < 0) second_entry = tb_log::cyc;
      if (second_entry >= 0 && second_request < 0 && env.sbc[0].obs_valid &&
          env.sbc[0].obs_msg[`LK_SB_OPC] == `LK_OPC_PAR_REQ)
        second_request = tb_log::cyc;
      if (second_entry >= 0 && second_exit < 0 && env.vif[0].raw_state_sts == `LK_ST_ACTIVE) second_exit = tb_log::cyc;
      if (env.vif[0].s_sb_valid === 1'b1 && second_entry >= 0) note_arrival(env.vif[0].s_sb_data);
      for (int s = 0; s < 2; s++)
        if (!env.vif[s].rst && env.vif[s].raw_linkerror_req === 1'b1) linkerror_req_cycles[s]++;
    end
  endtask

  // Classify a parity message reaching A after the second retrain began
  function void note_arrival(sbmsg_t msg);
    bit [5:0] opc;
    bit       in_retrain;
    opc = msg[`LK_SB_OPC];
    in_retrain = (env.vif[0].raw_state_sts == `LK_ST_RETRAIN);
    if (!(opc inside {`LK_OPC_PAR_REQ, `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK})) return;
    tb_log::note(name, $sformatf("%s number %0d reaches A in raw %s", opc_name(opc), msg[16:9],
                                 state_name(env.vif[0].raw_state_sts)));
    case (mode)
      0, 1: begin
        bit [5:0] stale_opc;
        stale_opc = (mode == 0) ? `LK_OPC_PAR_ACK : `LK_OPC_PAR_NAK;
        if (opc == stale_opc && in_retrain && second_request >= 0 && stale_edge < 0 && fresh_edge < 0) begin
          stale_edge = tb_log::cyc;
          stale_num = msg[16:9];
        end else if (opc != stale_opc && opc != `LK_OPC_PAR_REQ && fresh_edge < 0) begin
          fresh_edge = tb_log::cyc;
          fresh_num = msg[16:9];
        end
      end
      default: begin
        if (opc == `LK_OPC_PAR_REQ && in_retrain && stale_edge < 0) begin
          stale_edge = tb_log::cyc;
          stale_num = msg[16:9];
        end
      end
    endcase
  endfunction

  task automatic wait_exchange_done(int limit);
    bit [31:0] data[2];
    int n;
    n = 0;
    do begin
      env.cycles(50);
      n += 50;
      for (int s = 0; s < 2; s++) env.apb[s].read(REG_RESULT, data[s]);
    end while (!(data[0][31] && data[1][31]) && n < limit);
    expect_true(data[0][31] && data[1][31], "the capability exchange did not finish");
  endtask

  // Retrain and wait for ACTIVE, with no stack up
  task automatic retrain(int limit);
    int retrains;
    int n;
    retrains = env.phy.retrains;
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    expect_true(env.phy.retrains == retrains + 1, "no retrain happened");
    n = 0;
    while (env.phy.state != PHY_ACTIVE && n < limit) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.phy.state == PHY_ACTIVE, $sformatf("the retrain did not end in %0d cycles (raw %s)", limit,
                                                        env.phy.state.name()));
  endtask

  virtual task body();
    bit [31:0] data;
    int n;
    start_reset();
    env.configure();

    // Keep the stacks down, so only parity messages cross the stalled sideband
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].enabled = 1'b0;
    fork
      watch();
    join_none
    wait_exchange_done(20000);

    tb_log::note(name, $sformatf("first retrain: A enable %0d, B enable %0d", first_enable[0], first_enable[1]));
    retrain(30000);
    expect_on = derived_on();
    expect_given = 1'b1;
    check_states();

    // Change the enables and retrain at once, with the late copies still in the sideband
    for (int s = 0; s < 2; s++)
      if (second_enable[s] != first_enable[s]) program_parity(s, second_enable[s], `LK_PAR_N1);
    tb_log::note(name, $sformatf("second retrain: A enable %0d, B enable %0d, %0d B to A messages in flight",
                                 second_enable[0], second_enable[1], env.sbc[1].line.size()));
    retrain(30000);
    expect_on = derived_on();
    check_states();
    env.sbc[1].delay = 16;

    // Check that the case was reached
    if (mode != 2) begin
      expect_true(stale_edge >= 0, "no stale answer reached A in the second retrain, so the case was not reached");
      expect_true(fresh_edge > stale_edge, "the answer to A's second request did not follow the stale answer");
      tb_log::note(name, $sformatf("stale answer number %0d at edge %0d, fresh answer number %0d at edge %0d",
                                   stale_num, stale_edge, fresh_num, fresh_edge));
      tb_log::note(name, $sformatf("A showed ACTIVE again at edge %0d", second_exit));
      expect_true(second_exit > fresh_edge, "A left the second retrain before the answer to its own request arrived");
    end else begin
      expect_true(stale_edge >= 0, "B's resend did not reach A in the second retrain, so the case was not reached");
      tb_log::note(name, $sformatf("B's late request number %0d reached A at edge %0d", stale_num, stale_edge));
    end

    // Drain the sideband, bring the stacks up and send traffic
    n = 0;
    while (env.sbc[1].line.size() != 0 && n < 20000) begin
      env.cycles(1);
      n++;
    end
    env.enable_stacks();
    env.wait_link_up(40000);
    start_all(count, load);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    check_states();
    require_blocks();
    check_parity_log();
    for (int s = 0; s < 2; s++) begin
      log_bit_expect(s, REG_CE_LOG, `LK_CE_CRC, 1'b0, "CRC failure log");
      log_bit_expect(s, REG_CE_LOG, `LK_CE_SB, 1'b0, "sideband error log");
      env.apb[s].read(REG_UE_LOG, data);
      expect_true(data == 0, $sformatf("%s UE_LOG reads %h", side_name(s), data));
      expect_true(linkerror_req_cycles[s] == 0, $sformatf("%s requested LINKERROR in %0d cycles", side_name(s),
                                                          linkerror_req_cycles[s]));
    end
  endtask
endclass

// Held PAR_REQ rules and an acked request for no parity, against a scripted partner in place of B
//   held_partner_reset  B's PAR_REQ 0 with code 3 reaches A in ACTIVE, then two CAP_RESTART as
//                       from a partner whose reset has ended, then in the retrain B's new
//                       request 0 asks for parity. A must answer only the new one.
//   held_in_reset       B's PAR_REQ reaches A while A's raw status is RESET, after B's
//                       CAP_RESTART messages, and must go unanswered in the next retrain.
//   ack_no_parity       A's enable is clear, and B answers A's code-3 PAR_REQ with PAR_ACK.
class test_parity_held extends test_parity;
  int       mode;                  // 0 held_partner_reset, 1 held_in_reset, 2 ack_no_parity
  bit       recording;
  bit [5:0] answer_opc[$];         // A's parity answers while recording
  bit [7:0] answer_num[$];
  int       a_requests;            // A's PAR_REQ while recording
  bit [1:0] a_request_code;
  bit [7:0] a_request_num;
  int       b_requests;            // B's PAR_REQ while recording
  bit [1:0] b_request_code;
  bit [7:0] b_request_num;
  int       arrivals[bit [5:0]];   // messages reaching A, by opcode, since the last clear
  bit [3:0] last_par_req_sts;      // A's raw status when the last PAR_REQ reached it
  bit [7:0] last_par_req_num;
  bit       ack_armed;             // answer A's next PAR_REQ with PAR_ACK
  int       ack_edge = -1;         // the injected PAR_ACK reaches A
  int       exit_edge = -1;        // A requests ACTIVE in RETRAIN after that
  int       retrain_tick;

  function new(tb_env env, string name, int mode);
    super.new(env, name);
    this.mode = mode;
    count = 600 * MODULES;
  endfunction

  // Note A's answers and requests, the messages that reach A and A's exit request
  task automatic watch();
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (env.sbc[0].obs_valid) begin
        sbmsg_t msg;
        msg = env.sbc[0].obs_msg;
        if (recording && msg[`LK_SB_OPC] inside {`LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK}) begin
          answer_opc.push_back(msg[`LK_SB_OPC]);
          answer_num.push_back(msg[16:9]);
          tb_log::note(name, $sformatf("A sends %s number %0d", opc_name(msg[`LK_SB_OPC]), msg[16:9]));
        end
        if (recording && msg[`LK_SB_OPC] == `LK_OPC_PAR_REQ) begin
          a_requests++;
          a_request_code = msg[8:7];
          a_request_num = msg[16:9];
          if (ack_armed) begin
            ack_armed = 1'b0;
            env.partner[1].inject_q.push_back(sb_encode(`LK_OPC_PAR_ACK, 1'b0, {46'b0, msg[16:9], 2'b00}));
            tb_log::note(name, $sformatf("B answers A's PAR_REQ number %0d code %0d with PAR_ACK", msg[16:9], msg[8:7]));
          end
        end
      end
      if (recording && env.sbc[1].obs_valid && env.sbc[1].obs_msg[`LK_SB_OPC] == `LK_OPC_PAR_REQ) begin
        b_requests++;
        b_request_code = env.sbc[1].obs_msg[8:7];
        b_request_num = env.sbc[1].obs_msg[16:9];
      end
      if (env.vif[0].s_sb_valid === 1'b1) begin
        bit [5:0] opc;
        opc = env.vif[0].s_sb_data[`LK_SB_OPC];
        if (arrivals.exists(opc)) arrivals[opc]++;
        else arrivals[opc] = 1;
        if (opc == `LK_OPC_PAR_REQ) begin
          last_par_req_sts = env.vif[0].raw_state_sts;
          last_par_req_num = env.vif[0].s_sb_data[16:9];
          tb_log::note(name, $sformatf("PAR_REQ number %0d code %0d reaches A in raw %s", last_par_req_num,
                                       env.vif[0].s_sb_data[8:7], state_name(last_par_req_sts)));
        end
        if (opc == `LK_OPC_PAR_ACK && recording && ack_edge < 0) ack_edge = tb_log::cyc;
      end
      if (ack_edge >= 0 && exit_edge < 0 && env.vif[0].raw_state_sts == `LK_ST_RETRAIN &&
          env.vif[0].raw_state_req == `LK_ST_ACTIVE)
        exit_edge = tb_log::cyc;
    end
  endtask

  function int arrived(bit [5:0] opc);
    return arrivals.exists(opc) ? arrivals[opc] : 0;
  endfunction

  // Wait for n messages of one kind to reach A since the last clear
  task automatic wait_arrivals(bit [5:0] opc, int n, int limit);
    int k;
    k = 0;
    while (arrived(opc) < n && k < limit) begin
      env.cycles(1);
      k++;
    end
    expect_true(arrived(opc) >= n, $sformatf("%0d %s reached A in %0d cycles, the case needs %0d", arrived(opc),
                                             opc_name(opc), limit, n));
  endtask

  // Retrain with A's answers recorded from before the entry until after the exit
  task automatic recorded_retrain(bit [1:0] on);
    answer_opc.delete();
    answer_num.delete();
    a_requests = 0;
    b_requests = 0;
    retrain_tick = env.ticks;
    recording = 1'b1;
    expect_given = 1'b1;
    expect_on = on;
    negotiate();
    env.cycles(200);
    recording = 1'b0;
    tb_log::note(name, $sformatf("retrain: A sent %0d PAR_REQ and %0d answers, B sent %0d PAR_REQ, Active again after %0d ticks",
                                 a_requests, answer_opc.size(), b_requests, env.active_tick - retrain_tick));
    expect_true(b_requests >= 1, "B sent no PAR_REQ in the retrain");
  endtask

  // A's answers in the retrain are exactly one, of this kind and number
  function void expect_one_answer(bit [5:0] opc, bit [7:0] num);
    string seen;
    seen = "";
    foreach (answer_opc[i]) seen = {seen, $sformatf(" %s %0d", opc_name(answer_opc[i]), answer_num[i])};
    if (answer_opc.size() != 1 || answer_opc[0] != opc || answer_num[0] != num)
      tb_log::error(name, $sformatf("A answered%s in the retrain, expected only %s %0d",
                                    seen == "" ? " nothing" : seen, opc_name(opc), num));
  endfunction

  task automatic traffic_round();
    start_all(count, load);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
    check_parity_log();
  endtask

  // B's PAR_REQ reaches A in ACTIVE and is followed by B's two CAP_RESTART
  task automatic held_then_restart(bit [7:0] num, bit [1:0] code);
    tb_log::note(name, $sformatf("B sends PAR_REQ number %0d code %0d while A is Active", num, code));
    arrivals.delete();
    env.partner[1].inject_q.push_back(sb_encode(`LK_OPC_PAR_REQ, 1'b0, {46'b0, num, code}));
    wait_arrivals(`LK_OPC_PAR_REQ, 1, 1000);
    expect_true(last_par_req_sts == `LK_ST_ACTIVE,
                $sformatf("the held request reached A in raw %s, the case needs ACTIVE", state_name(last_par_req_sts)));
    tb_log::note(name, "B sends CAP_RESTART twice, as after the end of its reset");
    repeat (2) env.partner[1].inject_q.push_back(sb_encode(`LK_OPC_CAP_RESTART, 1'b0, 56'b0));
    wait_arrivals(`LK_OPC_CAP_RESTART, 2, 1000);
    expect_true(env.vif[0].raw_state_sts == `LK_ST_ACTIVE, "A left ACTIVE before the retrain");
    env.cycles(20);
  endtask

  // B's PAR_REQ 0 with code 3 held in ACTIVE, B's restart, then B's new request 0. A second
  // round holds a request that asks for parity and carries the number of B's next request, so
  // an answer to it would be a second PAR_ACK of that number.
  task automatic held_partner_reset();
    held_then_restart(8'd0, `LK_PAR_OFF);
    recorded_retrain(2'b11);
    expect_true(b_request_num == 0 && b_request_code != `LK_PAR_OFF,
                $sformatf("B's request in the retrain carries number %0d code %0d, the case needs number 0 asking for parity",
                          b_request_num, b_request_code));
    expect_one_answer(`LK_OPC_PAR_ACK, 8'd0);
    traffic_round();

    held_then_restart(8'd1, `LK_PAR_N1);
    recorded_retrain(2'b11);
    expect_true(b_request_num == 1, $sformatf("B's request in the second retrain carries number %0d, the case needs 1",
                                              b_request_num));
    expect_one_answer(`LK_OPC_PAR_ACK, 8'd1);
    traffic_round();
  endtask

  // B's PAR_REQ reaches A in RESET, after B's CAP_RESTART messages of the RESET entry
  task automatic held_in_reset();
    bit [7:0] stray;
    stray = 8'h5A;
    tb_log::note(name, "raw RESET held by the PHY");
    env.phy.link_go = 1'b0;
    env.phy.force_reset = 1'b1;
    env.cycles(4);
    expect_true(env.vif[0].raw_state_sts == `LK_ST_RESET, "A's raw status is not RESET");
    arrivals.delete();
    wait_arrivals(`LK_OPC_CAP_RESTART, 2, 2000);
    tb_log::note(name, $sformatf("B sends PAR_REQ number %0d asking for parity while A is in RESET", stray));
    env.partner[1].inject_q.push_back(sb_encode(`LK_OPC_PAR_REQ, 1'b0, {46'b0, stray, `LK_PAR_N1}));
    wait_arrivals(`LK_OPC_PAR_REQ, 1, 1000);
    expect_true(last_par_req_sts == `LK_ST_RESET && last_par_req_num == stray,
                $sformatf("PAR_REQ number %0d reached A in raw %s, the case needs number %0d in RESET", last_par_req_num,
                          state_name(last_par_req_sts), stray));
    env.cycles(100);
    expect_true(arrived(`LK_OPC_CAP_RESTART) == 2, "another CAP_RESTART reached A after the request");
    env.phy.link_go = 1'b1;
    env.wait_link_up(40000);
    env.check_result();

    recorded_retrain(2'b11);
    expect_true(b_request_num != stray && b_request_code != `LK_PAR_OFF,
                $sformatf("B's fresh request carries number %0d code %0d, the case needs another number asking for parity",
                          b_request_num, b_request_code));
    expect_one_answer(`LK_OPC_PAR_ACK, b_request_num);
    traffic_round();
  endtask

  // B acks A's request for no parity
  task automatic ack_no_parity();
    bit [31:0] data;
    env.partner[1].par_mute = 1'b1;
    env.sbmon.ack_check[1] = 1'b0;
    ack_armed = 1'b1;
    recorded_retrain(2'b00);
    expect_true(a_requests == 1 && a_request_code == `LK_PAR_OFF,
                $sformatf("A sent %0d PAR_REQ in the retrain, the last with code %0d, expected one with code 3",
                          a_requests, a_request_code));
    expect_true(ack_edge >= 0, "B's PAR_ACK did not reach A in the retrain");
    expect_true(exit_edge > ack_edge, $sformatf("A did not request ACTIVE after the PAR_ACK (ack at %0d, exit at %0d)",
                                                ack_edge, exit_edge));
    expect_true(env.active_tick - retrain_tick < 2048, "the retrain lasted past A's resend period");
    env.partner[1].par_mute = 1'b0;
    env.apb[0].read(REG_STATE, data);
    expect_true(data[12] == 1'b0, "A's STATE bit 12 is set after a PAR_ACK to a request for no parity");
    traffic_round();
    expect_true(env.mon[0].data_count >= 2 * 65536,
                $sformatf("A to B carried %0d data bytes, fewer than two N=1 block periods", env.mon[0].data_count));
    expect_true(env.mon[0].parity_blocks == 0, $sformatf("%0d parity blocks from A", env.mon[0].parity_blocks));
    expect_true(env.partner[1].crc_errors == 0, $sformatf("B saw %0d CRC failures in A's stream",
                                                          env.partner[1].crc_errors));
    env.apb[0].read(REG_STATE, data);
    expect_true(data[12] == 1'b0, "A's STATE bit 12 is set after the traffic");
    log_bit_expect(0, REG_UE_LOG, `LK_UE_HS_TIMEOUT, 1'b0, "handshake timeout log");
  endtask

  virtual task body();
    env.set_partner(1, 1'b1);
    if (mode == 2) set_parity(env, 1'b0, `LK_PAR_N1, 1'b0, `LK_PAR_N1);
    else set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    fork
      watch();
    join_none
    start_reset();
    bring_up();
    case (mode)
      0: held_partner_reset();
      1: held_in_reset();
      default: ack_no_parity();
    endcase
  endtask
endclass

function automatic tb_test make_parity_test(tb_env env, string name);
  test_parity t;
  case (name)
    "parity_std": begin
      t = new(env, name);
      set_caps(env, 12'h122);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.min_blocks = 3;
      return t;
    end
    "parity_std_errors": begin
      t = new(env, name);
      set_caps(env, 12'h122);
      set_parity(env, 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N2);
      env.chan[0].ready_mode = READY_RANDOM;
      t.err_ppm = 2000;
      t.block_hits = 2;
      t.count = 2500;
      return t;
    end
    "parity_lat_random": begin
      t = new(env, name);
      set_caps(env, 12'h3A4);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      env.chan[1].ready_mode = READY_RANDOM;
      t.stacks = 2'b11;
      t.err_ppm = 2000;
      t.block_hits = 2;
      return t;
    end
    "parity_latspare_random": begin
      t = new(env, name);
      set_caps(env, 12'h368);
      set_parity(env, 1'b1, `LK_PAR_N4, 1'b1, `LK_PAR_N1);
      env.chan[0].ready_mode = READY_RANDOM;
      t.stacks = 2'b11;
      t.count = 2500;
      t.err_ppm = 2000;
      t.block_hits = 1;
      return t;
    end
    "parity_68b_n4": begin
      t = new(env, name);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N4, 1'b1, `LK_PAR_N4);
      t.count = 6000;
      t.need_inside = 1'b1;
      return t;
    end
    "parity_68b_random": begin
      t = new(env, name);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      set_caps(env, 12'h3B0);
      set_parity(env, 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N2);
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.stacks = 2'b11;
      t.count = 3000 * MODULES;
      t.err_ppm = 2000;
      t.block_hits = 2;
      t.need_inside = 1'b1;
      return t;
    end
    "parity_68b_retrain": begin
      t = new(env, name);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      t.count = 5000;
      t.mid_retrains = 3;
      t.retrain_near_block = 1'b1;
      t.err_ppm = 2000;
      t.block_hits = 3;
      t.need_inside = 1'b1;
      return t;
    end
    "parity_68b_replay_end", "retimer_parity_68b_replay_end": begin
      test_parity_replay_end q;
      q = new(env, name);
      q.retimer = (name == "retimer_parity_68b_replay_end");
      // The retimer partner's own flit port is not held to the rule
      env.mon[0].ready_rule = 1'b1;
      env.mon[1].ready_rule = !q.retimer;
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return q;
    end
    "parity_68b_ready_light": begin
      test_parity_ready_light q;
      q = new(env, name);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return q;
    end
    "latency_parity": begin
      test_parity_latency q;
      q = new(env, name);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      return q;
    end
    "retimer_credits_parity", "retimer_credits_parity_68b": begin
      test_parity_retimer q;
      q = new(env, name);
      q.count = 2000;
      if (name == "retimer_credits_parity_68b") begin
        set_caps(env, 12'h130);
        env.mon[0].ready_rule = 1'b1;
      end
      return q;
    end
    "parity_byte_error": begin
      test_parity_byte_error q;
      q = new(env, name);
      return q;
    end
    "parity_stale_ack", "parity_stale_nak", "parity_stale_request": begin
      test_parity_stale q;
      q = new(env, name, (name == "parity_stale_ack") ? 0 : ((name == "parity_stale_nak") ? 1 : 2));
      return q;
    end
    "parity_held_partner_reset", "parity_held_in_reset", "parity_ack_no_parity_request": begin
      test_parity_held q;
      q = new(env, name, (name == "parity_held_partner_reset") ? 0 : ((name == "parity_held_in_reset") ? 1 : 2));
      return q;
    end
    "parity_no_answer": begin
      test_parity_no_answer q;
      q = new(env, name);
      return q;
    end
    "parity_partner_nak", "parity_one_side": begin
      test_parity_negotiation q;
      q = new(env, name, name == "parity_one_side");
      return q;
    end
    "selftest_parity_byte", "selftest_parity_68b_rule", "selftest_parity_68b_ready": begin
      test_parity_selftest q;
      q = new(env, name, (name == "selftest_parity_byte") ? 10 : (name == "selftest_parity_68b_rule") ? 11 : 0);
      return q;
    end
    "parity_raw": begin
      test_parity_raw q;
      q = new(env, name);
      return q;
    end
    "parity_l1_wake": begin
      test_parity_l1 q;
      q = new(env, name);
      return q;
    end
    "parity_retrain_origin": begin
      test_parity_origin q;
      q = new(env, name);
      return q;
    end
    "parity_ack_nop_phase": begin
      test_parity_ack_nop q;
      q = new(env, name);
      return q;
    end
    "parity_lat_split": begin
      test_parity_lat_split q;
      q = new(env, name);
      set_caps(env, 12'h124);
      set_parity(env, 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N2);
      env.chan[0].ready_mode = READY_15_OF_16;
      q.count = 2500;
      return q;
    end
    "parity_lat_episode", "parity_latspare_episode": begin
      test_parity_lat_episode q;
      q = new(env, name);
      set_caps(env, (name == "parity_lat_episode") ? 12'h124 : 12'h128);
      return q;
    end
    "retrain_lat_halves": begin
      test_parity_lat_retrain q;
      q = new(env, name);
      set_caps(env, 12'h124);
      return q;
    end
    default: return null;
  endcase
endfunction
