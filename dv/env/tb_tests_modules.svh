// Directed tests of the two-module build

// Fail a test that needs two modules in a build of one
function automatic bit m2_two_modules(string name);
  if (MODULES > 1) return 1'b1;
  tb_log::error(name, $sformatf("the test needs two modules, the build has %0d", MODULES));
  return 1'b0;
endfunction

// Header of module slot m of a beat that starts a unit
function automatic hdr_t m2_header(wide_t beat, int m);
  beat_t slot;
  slot = slot_of(beat, m);
  return slot[15:0];
endfunction

// Flip one bit of module slot m in the beat that the channel took at this edge. The stream
// monitor saw the beat as it was sent, and the receiver gets it with the error.
function automatic void m2_corrupt_taken(tb_channel chan, int m, int byte_pos);
  int         bit_index;
  tb_beat_rec rec;
  rec = chan.line[$];
  bit_index = m * SLOT_BITS + byte_pos * 8 + $urandom_range(7);
  rec.data[bit_index] = !rec.data[bit_index];
  if (!rec.corrupted) chan.corrupted++;
  rec.corrupted = 1'b1;
  chan.corrupted_slots[m]++;
  tb_log::note(chan.name, $sformatf("corrupt module %0d byte %0d bit %0d of the beat taken at edge %0d", m, byte_pos,
                                    bit_index % 8, chan.obs_edge));
endfunction

// Every module slot of the build
function automatic bit [1:0] m2_every_module();
  return (MODULES > 1) ? 2'b11 : 2'b01;
endfunction

// The channel took a beat at this edge
function automatic bit m2_taken_now(tb_channel chan);
  return chan.obs_valid && chan.obs_edge == tb_log::cyc && chan.line.size() != 0;
endfunction

// Clear every log bit of one side
task automatic m2_clear_logs(tb_env env, int s);
  env.apb[s].write(REG_CE_LOG, 32'hFFFF_FFFF);
  env.apb[s].write(REG_UE_LOG, 32'hFFFF_FFFF);
  if (MODULES > 1) env.apb[s].write(REG_MOD_LOG, 32'hFFFF_FFFF);
endtask

// Parity mismatch on one module's lanes: CE bit 4 and the MOD_LOG bit of that module only
class m2_test_parity_module extends test_parity;
  bit [1:0] code;

  function new(tb_env env, string name, bit [1:0] code);
    super.new(env, name);
    this.code = code;
    count = 6000 * parity_code_n(code);
  endfunction

  // Hit one parity byte of the next block on the modules given, then check the receiver's logs
  task automatic block_error(int d, bit [1:0] modules);
    int        r;
    int        n;
    int        hits_then;
    bit [31:0] data;
    r = 1 - d;
    m2_clear_logs(env, 0);
    m2_clear_logs(env, 1);
    env.apb[r].write(REG_CE_IRQ_EN, 32'h1 << `LK_CE_PARITY);
    env.cycles(3);
    expect_true(env.vif[r].irq === 1'b0, $sformatf("%s irq high before the mismatch", side_name(r)));
    tb_log::note(name, $sformatf("%s: parity byte error on modules %b", env.chan[d].name, modules));
    hits_then = env.chan[d].corrupted;
    env.chan[d].add_hit(HIT_STREAM, 0, $urandom_range(63), 0, 7, modules);
    n = 0;
    while (env.chan[d].corrupted == hits_then && n < 20000) begin
      env.cycles(1);
      n++;
    end
    if (env.chan[d].corrupted == hits_then) begin
      env.chan[d].hits.delete();
      tb_log::error(name, $sformatf("%s: no parity byte was hit", env.chan[d].name));
      return;
    end
    env.cycles(env.chan[d].latency + 40);

    // Receiver: CE bit 4 and the bit of each hit module, nothing else
    env.apb[r].read(REG_MOD_LOG, data);
    tb_log::note(name, $sformatf("%s MOD_LOG reads %h after a parity error on modules %b", side_name(r), data, modules));
    expect_true(data == (32'(modules) << 4),
                $sformatf("%s MOD_LOG reads %h, expected %h", side_name(r), data, 32'(modules) << 4));
    env.apb[r].read(REG_CE_LOG, data);
    expect_true(data == (32'h1 << `LK_CE_PARITY), $sformatf("%s CE_LOG reads %h, expected only bit 4", side_name(r), data));
    expect_true(env.vif[r].irq === 1'b1, $sformatf("%s irq low with CE bit 4 set and enabled", side_name(r)));

    // The sender's receiver saw nothing
    env.apb[d].read(REG_MOD_LOG, data);
    expect_true(data == 0, $sformatf("%s MOD_LOG reads %h, its receive direction had no error", side_name(d), data));

    // MOD_LOG keeps its bits after CE bit 4 is cleared and does not drive irq
    env.apb[r].write(REG_CE_LOG, 32'h1 << `LK_CE_PARITY);
    env.cycles(3);
    expect_true(env.vif[r].irq === 1'b0, $sformatf("%s irq high with only MOD_LOG bits set", side_name(r)));
    env.apb[r].read(REG_MOD_LOG, data);
    expect_true(data == (32'(modules) << 4), $sformatf("%s MOD_LOG reads %h after CE bit 4 was cleared", side_name(r), data));

    // Clear one bit at a time
    for (int m = 0; m < 2; m++) begin
      if (!modules[m]) continue;
      env.apb[r].write(REG_MOD_LOG, 32'h1 << (4 + m));
      env.apb[r].read(REG_MOD_LOG, data);
      modules[m] = 1'b0;
      expect_true(data == (32'(modules) << 4),
                  $sformatf("%s MOD_LOG reads %h after bit %0d was cleared", side_name(r), data, 4 + m));
    end
    env.apb[r].write(REG_CE_IRQ_EN, 32'h0);
  endtask

  virtual task body();
    bit [31:0] then_cnt[2][2];
    bit [31:0] now_cnt[2][2];
    int        retrains;
    int        replayed;
    if (!m2_two_modules(name)) return;
    set_parity(env, 1'b1, code, 1'b1, code);
    start_reset();
    bring_up();
    negotiate();
    tb_log::note(name, $sformatf("parity errors per module in %s with N=%0d", fmt_name(env.cfg.fmt), parity_code_n(code)));
    start_all(count, load);
    corrupting = 1'b1;
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_REPLAY_CNT, then_cnt[s][0]);
      env.apb[s].read(REG_NAK_CNT, then_cnt[s][1]);
    end
    retrains = env.phy.retrains;
    replayed = env.mon[0].replayed_units + env.mon[1].replayed_units;

    block_error(0, 2'b01);
    block_error(1, 2'b10);
    block_error(0, 2'b10);
    block_error(1, 2'b11);

    // No replay, NAK or retrain
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_REPLAY_CNT, now_cnt[s][0]);
      env.apb[s].read(REG_NAK_CNT, now_cnt[s][1]);
      expect_true(now_cnt[s][0] == then_cnt[s][0] && now_cnt[s][1] == then_cnt[s][1],
                  $sformatf("%s REPLAY_CNT %0d to %0d, NAK_CNT %0d to %0d across parity errors", side_name(s),
                            then_cnt[s][0], now_cnt[s][0], then_cnt[s][1], now_cnt[s][1]));
    end
    expect_true(env.phy.retrains == retrains, "a parity mismatch caused a retrain");
    expect_true(env.mon[0].replayed_units + env.mon[1].replayed_units == replayed,
                "a parity mismatch caused a replay on the wire");
    env.wait_delivered(drain_limit);
    env.cycles(200);
    require_blocks();
  endtask
endclass

// One unit of two payload flits in a latency-optimized format whose first or second half fails
// on the modules given, at phase 0 and, past a block with N = 2, split across beats
class m2_test_half_modules extends test_parity_lat_episode;
  bit       second;
  bit [1:0] modules;

  function new(tb_env env, string name, bit second, bit [1:0] modules);
    super.new(env, name);
    this.second = second;
    this.modules = modules;
  endfunction

  task automatic one_unit(bit split);
    int        n;
    int        hits_then;
    int        halves_then;
    int        what;
    bit [31:0] data;
    m2_clear_logs(env, 1);
    case_start($sformatf("%s half of %s unit failing on modules %b", second ? "second" : "first",
                         split ? "a split" : "a whole", modules));
    halves_then = env.sb[0][0].first_halves;
    hits_then = env.chan[0].corrupted;

    // Second half of a flit whose first half came in an earlier beat, or any second half
    what = second ? (split ? 2 : 5) : 1;
    env.chan[0].add_hit(HIT_STREAM, what, -1, 0, 7, modules);
    env.start_traffic(0, 0, 2, 100);
    n = 0;
    while (env.chan[0].corrupted == hits_then && n < 3000) begin
      env.cycles(1);
      n++;
    end
    if (env.chan[0].corrupted == hits_then) begin
      env.chan[0].hits.delete();
      tb_log::error(name, $sformatf("target %0d never seen in the A to B stream", what));
      return;
    end
    case_end(1, 1, 1);
    env.apb[1].read(REG_MOD_LOG, data);
    tb_log::note(name, $sformatf("B MOD_LOG %h, %0d first halves released ahead of their second half", data,
                                 env.sb[0][0].first_halves - halves_then));
    expect_true(data == 32'(modules), $sformatf("B MOD_LOG reads %h, expected CRC bits %b", data, modules));
    log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC log at B");
    if (second && split)
      expect_true(env.sb[0][0].first_halves - halves_then >= 2,
                  "the first halves were not released ahead of the failing second half, so the case was not reached");
    expect_true(env.mon[0].split_flits > 0 || !split, "no flit started at a nonzero phase");
  endtask

  virtual task body();
    if (!m2_two_modules(name)) return;
    env.scfg[0].replay_threshold = 9'h1FF;
    env.scfg[1].replay_threshold = 9'h1FF;
    set_parity(env, 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N2);
    start_reset();
    bring_up();
    negotiate();
    corrupting = 1'b1;
    env.proto[0][0].flits_256 = 2;
    one_unit(1'b0);
    next_block();
    tb_log::note(name, $sformatf("A to B at phase %0d after %0d blocks", env.mon[0].stream_phase(),
                                 env.mon[0].parity_blocks));
    one_unit(1'b1);
    one_unit(1'b1);
    require_blocks();
  endtask
endclass

// One fault in one module slot of a numbered 256B unit fails the whole unit: a CRC error on
// module 1 with a payload flit or a NOP there, so module 0's number stays readable, a reserved
// type with a good CRC on either module, or an ack where module 0 must carry the number
class m2_test_unit_fault extends test_traffic;
  int fault;   // 0 CRC module 1 payload, 1 CRC module 1 NOP, 2 type module 1, 3 type module 0, 4 numkind module 0

  function new(tb_env env, string name, int fault);
    super.new(env, name);
    this.fault = fault;
    count = 60;

    // Lone flits leave a NOP on module 1
    load = (fault == 1) ? 30 : 100;
    dirs = 2'b01;
    want_fmt = `LK_FMT_STD;
  endfunction

  function int fault_module();
    return (fault >= 3) ? 0 : 1;
  endfunction

  // Rewrite one header of the beat taken at this edge with a good CRC
  function void rewrite_header(int m, hdr_t hdr);
    tb_beat_rec rec;
    beat_t      slot;
    rec = env.chan[0].line[$];
    slot = slot_of(rec.data, m);
    slot[15:0] = hdr;
    slot = put_crc32(slot, 0, 252, 252);
    rec.data[m*SLOT_BITS+:SLOT_BITS] = slot;
    if (!rec.corrupted) env.chan[0].corrupted++;
    rec.corrupted = 1'b1;
    env.chan[0].corrupted_slots[m]++;
    tb_log::note(name, $sformatf("module %0d header rewritten to %h with a good CRC", m, hdr));
  endfunction

  virtual task body();
    int        n;
    bit        found;
    bit [7:0]  unit;
    int        m;
    bit [31:0] data;
    if (!m2_two_modules(name)) return;
    m = fault_module();
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    env.proto[0][0].flits_256 = (fault == 1) ? 1 : 2;
    env.start_traffic(0, 0, count, load);

    // The first numbered unit whose module 1 slot is the kind wanted
    found = 1'b0;
    n = 0;
    while (!found && n < 4000) begin
      env.cycles(1);
      n++;
      if (m2_taken_now(env.chan[0])) begin
        hdr_t h0;
        hdr_t h1;
        h0 = m2_header(env.chan[0].obs_beat, 0);
        h1 = m2_header(env.chan[0].obs_beat, 1);
        if (h0.typ == `LK_TYPE_PAYLOAD && h1.typ == ((fault == 1) ? `LK_TYPE_NOP : `LK_TYPE_PAYLOAD)) begin
          hdr_t h;
          found = 1'b1;
          unit = h0.num;
          h = (m == 0) ? h0 : h1;
          case (fault)
            0, 1: m2_corrupt_taken(env.chan[0], 1, $urandom_range(255));
            2, 3: begin
              h.typ = 2'($urandom_range(3, 2));
              rewrite_header(m, h);
            end
            default: begin
              h.numkind = `LK_NUMKIND_ACK;
              rewrite_header(0, h);
            end
          endcase
        end
      end
    end
    if (!found) begin
      tb_log::error(name, $sformatf("no numbered unit with a %s on module 1, so the case was not reached",
                                    (fault == 1) ? "NOP" : "payload flit"));
      return;
    end
    tb_log::note(name, $sformatf("unit %0d: fault %0d on module %0d", unit, fault, m));
    env.wait_delivered(drain_limit);
    env.cycles(200);

    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 1, $sformatf("B sent %0d NAKs for one failed unit", data));
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data == 1, $sformatf("A started %0d replays for one failed unit", data));
    log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC log at B");
    log_bit_expect(1, REG_CE_LOG, `LK_CE_SEQ_GAP, 1'b0, "sequence gap log at B, the gaps are inside the episode");
    env.apb[1].read(REG_UE_LOG, data);
    expect_true(data == 0, $sformatf("B UE_LOG reads %h", data));
    env.apb[1].read(REG_MOD_LOG, data);
    expect_true(data == (32'h1 << m), $sformatf("B MOD_LOG reads %h, expected %h (CRC on module %0d)", data,
                                                32'h1 << m, m));
    env.apb[0].read(REG_MOD_LOG, data);
    expect_true(data == 32'h0, $sformatf("A MOD_LOG reads %h with no error towards A", data));
    expect_true(env.mon[0].replayed_units > 0, "A replayed nothing");
    expect_true(env.chan[0].corrupted == 1 && env.chan[0].corrupted_slots[m] == 1,
                $sformatf("%0d beats and module %0d %0d times corrupted, the case needs one", env.chan[0].corrupted, m,
                          env.chan[0].corrupted_slots[m]));
  endtask
endclass

// A numbered unit with a NOP on module 0 and a payload flit on module 1 carries its number in
// the NOP's header. Its ack is held back until a timer replay has sent it again, and the
// receiver must take the copy as a duplicate.
class m2_test_nop_module0 extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 3000;
    load = 50;
    want_fmt = `LK_FMT_STD;
    want_mux = `LK_MUX_STATIC;
  endfunction

  virtual task body();
    int        n;
    bit        found;
    bit [7:0]  unit;
    int        replayed_then;
    bit [31:0] data;
    if (!m2_two_modules(name)) return;
    set_caps(env, 12'h362);
    env.scfg[0].replay_threshold = 9'h040;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, want_mux);
    for (int k = 0; k < 2; k++) env.start_traffic(0, k, count, load);

    // Static alternation puts a stack on module 1 behind its own slot on module 0
    found = 1'b0;
    n = 0;
    while (!found && n < 20000) begin
      env.cycles(1);
      n++;
      if (m2_taken_now(env.chan[0])) begin
        hdr_t h0;
        hdr_t h1;
        h0 = m2_header(env.chan[0].obs_beat, 0);
        h1 = m2_header(env.chan[0].obs_beat, 1);
        if (h0.typ == `LK_TYPE_NOP && h1.typ == `LK_TYPE_PAYLOAD) begin
          found = 1'b1;
          unit = h0.num;
          expect_true(h0.numkind == `LK_NUMKIND_SEQ,
                      $sformatf("the NOP on module 0 of a numbered unit has numkind %0d", h0.numkind));
        end
      end
    end
    if (!found) begin
      tb_log::error(name, "no unit with a NOP on module 0 and a payload flit on module 1, so the case was not reached");
      return;
    end

    // Hold B's transmitter, so no ack reaches A, and stop A's traffic
    env.chan[1].ready_mode = READY_NEVER;
    for (int k = 0; k < 2; k++) env.proto[0][k].withdraw();
    replayed_then = env.mon[0].replayed_units;
    tb_log::note(name, $sformatf("unit %0d has a NOP on module 0, B's PHY ready held low from edge %0d", unit,
                                 tb_log::cyc));
    n = 0;
    while (!(env.mon[0].replayed_units > replayed_then && env.mon[0].in_replay &&
             8'(env.mon[0].prev_num - unit) < 128) && n < 3000) begin
      env.cycles(1);
      n++;
    end
    env.chan[1].ready_mode = READY_ALWAYS;
    expect_true(n < 3000, $sformatf("unit %0d was not replayed within 3000 cycles", unit));
    tb_log::note(name, $sformatf("unit %0d replayed by the timer, B's PHY ready released at edge %0d", unit, tb_log::cyc));
    env.wait_delivered(drain_limit);
    env.cycles(300);

    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data >= 1, "A counted no replay");
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b1, "replay timeout log at A");
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_ROLL, 1'b0, "replay rollover log at A");
    env.apb[1].read(REG_CE_LOG, data);
    expect_true(data[`LK_CE_CRC] == 1'b0 && data[`LK_CE_SEQ_GAP] == 1'b0,
                $sformatf("B CE_LOG reads %h, the replayed units are duplicates", data));
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 0, $sformatf("B sent %0d NAKs for duplicates", data));
    expect_true(env.phy.retrains == 0, "a retrain happened");
  endtask
endclass

// Acks held back until the replay count wraps: three timer replays, then a retrain request
class m2_test_timer_rollover extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 24;
    load = 100;
    want_fmt = `LK_FMT_STD;
  endfunction

  virtual task body();
    int        n;
    int        starts_then;
    int        starts;
    int        retrains;
    bit [31:0] data;
    env.scfg[0].replay_threshold = 9'h040;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    retrains = env.phy.retrains;
    starts_then = env.mon[0].restart_num.size();

    // B sends nothing, so A's units stay unacknowledged
    env.chan[1].ready_mode = READY_NEVER;
    env.start_traffic(0, 0, count, load);
    n = 0;
    while (env.phy.retrains == retrains && n < 5000) begin
      env.cycles(1);
      n++;
    end
    starts = env.mon[0].restart_num.size() - starts_then;
    env.chan[1].ready_mode = READY_ALWAYS;
    tb_log::note(name, $sformatf("%0d replays on the wire before the retrain, %0d cycles after the traffic started",
                                 starts, n));
    expect_true(env.phy.retrains == retrains + 1, "no retrain after the replay count wrapped");
    expect_true(starts == 3, $sformatf("%0d replays on the wire before the retrain, expected 3", starts));
    env.wait_link_up(30000);
    env.wait_delivered(drain_limit);
    env.cycles(300);

    env.apb[0].read(REG_REPLAY_CNT, data);
    tb_log::note(name, $sformatf("A REPLAY_CNT %0d", data));
    expect_true(data >= 3, $sformatf("A REPLAY_CNT %0d, three timer replays were started", data));
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b1, "replay timeout log at A");
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_ROLL, 1'b1, "replay rollover log at A");
    expect_true(env.phy.retrains == retrains + 1,
                $sformatf("%0d retrains for one rollover", env.phy.retrains - retrains));
  endtask
endclass

// The duplicate-ack case of the retry model with every module of a hit header corrupted, so
// that an ack is lost even though each header of a unit of NOPs carries it
class m2_test_dup_ack extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int n;
    env.scfg[0].replay_threshold = 9'h040;
    start_reset();
    bring_up();
    env.proto[0][0].flits_256 = 1;
    env.chan[1].add_hit(HIT_NEXT_ACK, 0, -1, 0, 7, m2_every_module());
    env.chan[0].add_hit(HIT_NOP_AFTER, 3, -1, 0, 7, m2_every_module());
    env.start_traffic(0, 0, 3, 100);
    n = 0;
    while (env.chan[0].corrupted == 0 && n < 3000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.chan[0].corrupted != 0, "A sent no NOP after its third flit, so the case stimulus was not reached");
    expect_true(env.chan[1].corrupted != 0, "no ack header from B was hit, so the case stimulus was not reached");
    env.chan[1].hits.delete();
    env.chan[1].add_hit(HIT_NEXT_ACK, 0, -1, 0, 7, m2_every_module());
    env.chan[1].add_hit(HIT_NEXT_ACK, 0, -1, 0, 7, m2_every_module());
    env.cycles(3000);
    env.chan[0].hits.delete();
    env.chan[1].hits.delete();
    env.wait_delivered(10000);
    log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC log at B");
    expect_true(env.phy.retrains == 0, "the transmitter requested a retrain");
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_ROLL, 1'b0, "replay rollover log at A");
  endtask
endclass

// Static and 50%-limited traffic with both stacks: slots cross the module boundary, no receiver
// logs a slot rule error, no stack holds more than its part of a unit, and 68B meets the packing
class m2_test_boundary extends test_traffic;
  int     rx_slot[2][2][2];   // receiving side, stack, module slot: port beats with lanes there
  int     rx_over[2][2];      // port beats with more than the stack's part of a unit
  int     window = 4000;

  function new(tb_env env, string name);
    super.new(env, name);
    stacks = 2'b11;
    drain_limit = 100000;
  endfunction

  // Receive port beats at the falling edge, where the outputs of the last rising edge are settled
  task automatic watch_ports();
    forever begin
      @(negedge env.vif[0].clk);
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 2; k++) begin
          lanes_t lanes;
          if (env.vif[s].m_flit_valid[k] !== 1'b1 || env.vif[s].rst) continue;
          lanes = env.vif[s].m_flit_lane_valid[k];
          for (int m = 0; m < MODULES; m++)
            if (lanes[m*SLOT_LANES+:SLOT_LANES] != 0) rx_slot[s][k][m]++;
          if (env.cfg.fmt == `LK_FMT_68B ? $countones(lanes) > 2 * MODULES : $countones(lanes) > SLOT_LANES)
            rx_over[s][k]++;
        end
    end
  endtask

  function void set_load(int pct, int pct1);
    for (int s = 0; s < 2; s++) begin
      env.proto[s][0].load_pct = pct;
      env.proto[s][1].load_pct = pct1;
    end
  endfunction

  virtual task body();
    bit [31:0] data;
    if (!m2_two_modules(name)) return;
    fork
      watch_ports();
    join_none
    env.chan[0].ready_mode = READY_15_OF_16;
    env.chan[1].ready_mode = READY_15_OF_16;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, want_mux);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        expect_true(env.proto[s][k].partial, $sformatf("%s: stack %0d of %s may use whole units", env.cfg.show(), k,
                                                       side_name(s)));
        env.proto[s][k].lanes_68b = LANES;
        env.proto[s][k].flits_256 = MODULES;
        env.start_traffic(s, k, 1000000, 100);
      end

    // Both stacks loaded: measure the payload share and the 68B packing
    env.cycles(300);
    env.set_measure(1'b1);
    env.cycles(window);
    env.set_measure(1'b0);
    for (int d = 0; d < 2; d++) begin
      tb_monitor m;
      real       share;
      m = env.mon[d];
      if (m.m_slots == 0 || m.m_beats == 0) begin
        tb_log::error(name, $sformatf("%s: nothing measured", m.name));
        continue;
      end
      share = 100.0 * m.m_payload_slots / m.m_slots;
      tb_log::note("measure", $sformatf("%s %s %s: payload slots %0.2f%% of %0d, %0.3f payload 68B flits per accepted beat",
                                        name, env.cfg.show(), m.name, share, m.m_slots, real'(m.m_lanes) / m.m_beats));
      if (env.cfg.fmt == `LK_FMT_68B && real'(m.m_lanes) / m.m_beats < 3.70 * MODULES)
        tb_log::error(name, $sformatf("%s %0.3f payload 68B flits per accepted beat, below %0.2f", m.name,
                                      real'(m.m_lanes) / m.m_beats, 3.70 * MODULES));
    end

    // Uneven loads and a random PHY ready move the stacks across the module slots
    set_load(80, 35);
    env.chan[0].ready_mode = READY_RANDOM;
    env.chan[1].ready_mode = READY_RANDOM;
    env.cycles(window);
    set_load(30, 90);
    env.cycles(window);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].withdraw();
    env.wait_delivered(drain_limit);
    env.cycles(200);

    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_UE_LOG, data);
      expect_true(data[`LK_UE_SLOT_RULE] == 1'b0 && data == 0,
                  $sformatf("%s UE_LOG reads %h, a compliant partner broke no slot rule", side_name(s), data));
      for (int k = 0; k < 2; k++) begin
        tb_log::note(name, $sformatf("%s stack %0d received on module 0 in %0d beats and on module 1 in %0d, %0d beats over its part of a unit",
                                     side_name(s), k, rx_slot[s][k][0], rx_slot[s][k][1], rx_over[s][k]));
        expect_true(rx_slot[s][k][0] > 0 && rx_slot[s][k][1] > 0,
                    $sformatf("%s stack %0d was not received on both modules, so the boundary was not crossed",
                              side_name(s), k));
        expect_true(rx_over[s][k] == 0, $sformatf("%s stack %0d received %0d beats with more than its part of a unit",
                                                  side_name(s), k, rx_over[s][k]));
      end
    end
  endtask
endclass

function automatic tb_test make_modules_test(tb_env env, string name);
  case (name)
    "m2_parity_module": begin
      m2_test_parity_module q;
      q = new(env, name, `LK_PAR_N1);
      return q;
    end

    // Parity errors per module in every format and N, named m2_parity_module_FORMAT_nN
    "m2_parity_module_std_n2", "m2_parity_module_std_n4", "m2_parity_module_lat_n1", "m2_parity_module_lat_n2",
    "m2_parity_module_lat_n4", "m2_parity_module_latspare_n1", "m2_parity_module_latspare_n2",
    "m2_parity_module_latspare_n4", "m2_parity_module_68b_n1", "m2_parity_module_68b_n2", "m2_parity_module_68b_n4": begin
      m2_test_parity_module q;
      string fmt;
      bit [1:0] codes[3];
      int n;
      codes = '{`LK_PAR_N1, `LK_PAR_N2, `LK_PAR_N4};
      fmt = name.substr(17, name.len() - 4);
      n = name.substr(name.len() - 1, name.len() - 1).atoi();
      q = new(env, name, codes[(n == 4) ? 2 : n - 1]);
      case (fmt)
        "std":      set_caps(env, 12'h122);
        "lat":      set_caps(env, 12'h124);
        "latspare": set_caps(env, 12'h128);
        default:    set_caps(env, 12'h130);
      endcase
      return q;
    end
    "m2_retry2_first_halves_pair", "m2_first_half_module0", "m2_retry2_second_halves_pair",
    "m2_second_half_module1": begin
      m2_test_half_modules q;
      bit second;
      bit module1;
      second = (name == "m2_retry2_second_halves_pair" || name == "m2_second_half_module1");
      module1 = (name == "m2_retry2_first_halves_pair" || name == "m2_second_half_module1");
      q = new(env, name, second, module1 ? 2'b10 : 2'b01);
      set_caps(env, 12'h124);
      return q;
    end
    "m2_retry2_module1_crc", "m2_module1_nop_crc", "m2_reserved_type_module1", "m2_reserved_type_module0",
    "m2_module0_numkind_ack": begin
      m2_test_unit_fault q;
      int fault;
      case (name)
        "m2_retry2_module1_crc":    fault = 0;
        "m2_module1_nop_crc":       fault = 1;
        "m2_reserved_type_module1": fault = 2;
        "m2_reserved_type_module0": fault = 3;
        default:                    fault = 4;
      endcase
      q = new(env, name, fault);
      return q;
    end
    "m2_retry2_nop_module0_number": begin
      m2_test_nop_module0 q;
      q = new(env, name);
      return q;
    end
    "m2_replay_timer_rollover": begin
      m2_test_timer_rollover q;
      q = new(env, name);
      return q;
    end
    "m2_retry_dup_ack_in_episode": begin
      m2_test_dup_ack q;
      q = new(env, name);
      return q;
    end
    "m2_static_boundary_std", "m2_static_boundary_68b", "m2_limit50_boundary_std", "m2_limit50_boundary_68b": begin
      m2_test_boundary q;
      bit is_68b;
      bit is_static;
      q = new(env, name);
      is_68b = (name == "m2_static_boundary_68b" || name == "m2_limit50_boundary_68b");
      is_static = (name == "m2_static_boundary_std" || name == "m2_static_boundary_68b");
      q.want_fmt = is_68b ? `LK_FMT_68B : `LK_FMT_STD;
      q.want_mux = is_static ? `LK_MUX_STATIC : `LK_MUX_DYNAMIC;

      // Static mode, or dynamic with both receivers limiting both stacks to 50%
      set_caps(env, (is_68b ? 12'h030 : 12'h022) | (is_static ? 12'h340 : 12'hF80));
      return q;
    end
    default: return null;
  endcase
endfunction
