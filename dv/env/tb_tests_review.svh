// Receive path tests

// Stream byte of a beat pair: the beat just taken and the one before it
function automatic bit [7:0] pair_byte(beat_t prev, beat_t cur, longint cur_start, longint at);
  if (at >= cur_start) return cur[int'((at-cur_start)*8)+:8];
  return prev[int'((at-cur_start+256)*8)+:8];
endfunction

// Latency-optimized payload flit with good CRCs and random payload
function automatic beat_t lat_flit(bit stack_id, bit [7:0] num);
  hdr_t  hdr;
  beat_t flit;
  flit = random_beat() & owned_mask(`LK_FMT_LAT);
  hdr = '0;
  hdr.typ = `LK_TYPE_PAYLOAD;
  hdr.stack_id = stack_id;
  hdr.numkind = `LK_NUMKIND_SEQ;
  hdr.num = num;
  flit[15:0] = hdr;
  flit = put_crc32(flit, 0, 124, 124);
  flit = put_crc32(flit, 128, 124, 252);
  return flit;
endfunction

// 68B: a NAK in flit 1 of a group whose flit 3 fails its CRC. The ack of a group is taken from
// flit 3, or from flit 1 when flit 3 fails, so the NAK still starts the replay and the replay
// timer never expires.
class test_rx_68b_nak_flit1 extends test_traffic;
  int    broken;      // B to A groups whose flit 3 was broken under a NAK in flit 1
  bit    watching;

  function new(tb_env env, string name);
    super.new(env, name);
    count = 300;
    load = 100;
    env.chan[0].mon = env.mon[0];
    env.chan[1].mon = env.mon[1];
  endfunction

  // Break the last byte of flit 3 of every B to A group whose flit 1 carries a NAK
  task automatic watch_naks();
    int     taken;
    beat_t  prev;
    beat_t  cur;
    longint start;
    taken = env.chan[1].taken;
    prev = '0;
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (env.chan[1].taken == taken) continue;
      taken = env.chan[1].taken;
      cur = env.chan[1].obs_beat;
      start = longint'(env.chan[1].beats_since_active - 1) * 256;
      if (watching && env.cfg_known && env.cfg.fmt == `LK_FMT_68B) begin
        for (longint g = start / 272 - 1; g <= (start + 255) / 272; g++) begin
          longint last;
          hdr_t   hdr;
          last = g * 272 + 271;
          if (g < 0 || last < start || last > start + 255) continue;
          hdr = {pair_byte(prev, cur, start, g * 272 + 69), pair_byte(prev, cur, start, g * 272 + 68)};
          if (hdr.numkind == `LK_NUMKIND_ACK && hdr.nak) begin
            env.chan[1].line[$].data[int'((last-start)*8)] ^= 1'b1;
            broken++;
            tb_log::note(name, $sformatf("B to A group %0d carries NAK %0d in flit 1, its flit 3 is broken", g,
                                         hdr.num));
          end
        end
      end
      prev = cur;
    end
  endtask

  virtual task body();
    bit [31:0] data;
    env.scfg[0].replay_threshold = 9'h1FF;
    env.scfg[1].replay_threshold = 9'h1FF;
    start_reset();
    bring_up();
    expect_negotiated(`LK_FMT_68B, -1);
    fork
      watch_naks();
    join_none
    env.apb[0].write(REG_CE_LOG, 32'h1 << `LK_CE_REPLAY_TIMEOUT);
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data == 0, $sformatf("A started %0d replays before the case", data));

    // One A to B payload group fails, so B owes exactly one NAK
    tb_log::note(name, "A to B traffic with one broken payload group");
    watching = 1'b1;
    env.chan[0].add_hit(HIT_STREAM, 3);
    env.proto[1][0].enabled = 1'b1;
    env.start_traffic(0, 0, count, load);
    env.wait_delivered(drain_limit);
    env.cycles(1200);
    watching = 1'b0;

    tb_log::note(name, $sformatf("%0d B to A groups lost flit 3 under a NAK, A received %0d NAK headers", broken,
                                 env.mon[0].naks));
    expect_true(env.chan[0].hits.size() == 0, "the A to B payload group was never broken");
    expect_true(broken > 0, "no B to A group carried a NAK, so the case was not reached");
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data >= 1, "A started no replay");
    log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b0, "replay timer expiry at A, whose NAK came in flit 1");
  endtask
endclass

// Standard 256B: a flit of reserved type 2 with a good CRC-32 is treated as a CRC failure, so it
// starts an episode and is logged in CE bit 0
class test_rx_reserved_type extends test_traffic;
  bit armed;
  bit changed;

  function new(tb_env env, string name);
    super.new(env, name);
    count = 200;
    load = 100;
  endfunction

  // Turn the next A to B payload flit into type 2 and seal it with a new CRC
  task automatic watch_flit();
    int taken;
    taken = env.chan[0].taken;
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (env.chan[0].taken == taken) continue;
      taken = env.chan[0].taken;
      if (armed && !changed && env.chan[0].obs_beat[1:0] == `LK_TYPE_PAYLOAD) begin
        beat_t flit;
        flit = env.chan[0].obs_beat;
        flit[1:0] = 2'd2;
        flit = put_crc32(flit, 0, 252, 252);
        env.chan[0].line[$].data = flit;
        changed = 1'b1;
        tb_log::note(name, $sformatf("A to B flit with header %h sent as type 2 with a good CRC",
                                     env.chan[0].obs_beat[15:0]));
      end
    end
  endtask

  virtual task body();
    bit [31:0] data;
    start_reset();
    bring_up();
    expect_negotiated(`LK_FMT_STD, -1);
    fork
      watch_flit();
    join_none
    env.apb[1].read(REG_CE_LOG, data);
    expect_true(data == 0, $sformatf("B CE_LOG reads %h before the case", data));
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 0, $sformatf("B sent %0d NAKs before the case", data));

    armed = 1'b1;
    env.proto[1][0].enabled = 1'b1;
    env.start_traffic(0, 0, count, load);
    env.wait_delivered(drain_limit);
    env.cycles(300);

    expect_true(changed, "no A to B payload flit was changed, so the case was not reached");
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data >= 1, "B sent no NAK for the flit of reserved type");
    env.apb[0].read(REG_REPLAY_CNT, data);
    expect_true(data >= 1, "A started no replay");
    log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC failure log at B for a flit of reserved type");
  endtask
endclass

// Latency-optimized, static mode, parity N=2. A block at phase 128 leaves the second half of the
// flit ahead of it alone in its beat. The flit ahead of the block and the flit behind it are
// adjacent slots, so two payload slots of one stack there break the static rule. The flit behind
// the block is replaced by a stack 1 duplicate, which the receiver drops but must still judge.
// Without parity the same replacement checks the rule between flits in consecutive beats.
class test_rx_lat_slot_block extends test_parity;
  int    phase128;   // blocks at phase 128 with their beat passed
  int    tried;
  bit    changed;
  bit    armed;
  bit    plain;      // no parity: the flits are adjacent in consecutive beats

  function new(tb_env env, string name, bit plain);
    super.new(env, name);
    stacks = 2'b11;
    this.plain = plain;
  endfunction

  // Find a block at phase 128 behind a stack 1 flit, then replace the flit behind the block once
  // the flit after that is known not to be a stack 1 payload flit
  task automatic watch_blocks();
    int         taken;
    int         blocks;
    int         step;
    tb_beat_rec behind;
    taken = env.chan[0].taken;
    blocks = env.mon[0].parity_blocks;
    step = 0;
    forever begin
      hdr_t hdr;
      hdr_t last_hdr;
      @(negedge env.vif[0].clk);
      #2;
      if (env.chan[0].taken == taken) continue;
      taken = env.chan[0].taken;
      if (!armed || changed) continue;
      hdr = env.chan[0].obs_beat[15:0];
      case (step)
        0: begin
          // Judge the last module slot, which is adjacent to the first slot of the next beat
          last_hdr = env.chan[0].obs_beat[(MODULES-1)*SLOT_BITS+:16];
          if (plain) begin
            if (last_hdr.typ == `LK_TYPE_PAYLOAD && last_hdr.stack_id == 1) step = 1;
          end else if (env.mon[0].parity_blocks != blocks) begin
            blocks = env.mon[0].parity_blocks;
            if (env.mon[0].par_offset % 256 == 128 && env.mon[0].ub_len == 0) begin
              phase128++;
              if (env.mon[0].prev_slot == 1) step = 1;
            end
          end
        end
        1: begin
          behind = env.chan[0].line[$];
          step = (hdr.typ == `LK_TYPE_PAYLOAD && hdr.stack_id == 1) ? 0 : 2;
        end
        default: begin
          step = 0;
          tried++;
          if (!(hdr.typ == `LK_TYPE_PAYLOAD && hdr.stack_id == 1) && behind.due > tb_log::cyc + 1) begin
            behind.data[0+:SLOT_BITS] = lat_flit(1'b1, 8'(env.mon[0].newest - 100));
            changed = 1'b1;
            tb_log::note(name, $sformatf("flit behind a stack 1 flit replaced by a stack 1 duplicate (%s)",
                                         plain ? "no parity" : $sformatf("block at stream byte %0d",
                                                                         env.mon[0].par_offset)));
          end
        end
      endcase
      blocks = env.mon[0].parity_blocks;
    end
  endtask

  virtual task body();
    bit [31:0] data;
    int n;
    start_reset();
    bring_up();
    expect_negotiated(`LK_FMT_LAT, `LK_MUX_STATIC);
    if (!plain) negotiate();
    fork
      watch_blocks();
    join_none
    env.apb[1].read(REG_UE_LOG, data);
    expect_true(data == 0, $sformatf("B UE_LOG reads %h before the case", data));

    // Stack 0 streams, stack 1 is sparse, so a stack 1 flit is often followed by a NOP slot
    // With two modules a streaming stack 0 holds module 1's slot of every unit, so both stacks
    // are offered less and stack 1 reaches module 1's slot whenever stack 0 takes module 0's.
    armed = 1'b1;
    env.start_traffic(0, 0, 100000, (MODULES > 1) ? 40 : 100);
    env.start_traffic(0, 1, 100000, (MODULES > 1) ? 40 : 25);
    env.start_traffic(1, 0, 100000, 20);
    n = 0;
    while (!changed && phase128 < 16 && n < 60000) begin
      env.cycles(1);
      n++;
    end
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].withdraw();
    env.wait_delivered(drain_limit);
    env.cycles(300);
    tb_log::note(name, $sformatf("%0d blocks at phase 128 passed, %0d had a stack 1 flit ahead and no stack 1 flit two slots behind",
                                 phase128, tried));
    expect_true(changed, "no flit behind a block at phase 128 was replaced, so the case was not reached");
    log_bit_expect(1, REG_UE_LOG, `LK_UE_SLOT_RULE, 1'b1,
                   plain ? "slot rule log at B for adjacent stack 1 slots" :
                           "slot rule log at B for stack 1 slots on both sides of a block");
    if (!plain) require_blocks();
  endtask
endclass

// 68B receive with parity from the scripted partner, whose transmitter places groups, blocks and
// replays by the specification. Random errors, corrupted bytes next to blocks and retrains near
// blocks, with N changed from 1 to 2 by one of the retrains.
class test_rx_68b_parity_partner extends test_parity;
  function new(tb_env env, string name);
    super.new(env, name);
    count = 12000;
  endfunction

  // Wait until the B to A stream is a few beats before a block, or just past one
  task automatic wait_near_rx_block(bit ahead);
    int     n;
    longint size;
    size = env.mon[1].block_data;
    n = 0;
    while (!(env.mon[1].data_count >= size &&
             (ahead ? env.mon[1].data_count % size > size - 3000 : env.mon[1].data_count % size < 600)) &&
           n < 60000) begin
      env.cycles(1);
      n++;
    end
    expect_true(n < 60000, "the B to A stream never came near a block");
    env.cycles($urandom_range(6));
  endtask

  virtual task body();
    env.max_cycles = 400000;
    env.set_partner(1, 1'b1);
    start_reset();
    bring_up();
    expect_negotiated(`LK_FMT_68B, -1);
    negotiate();
    env.start_traffic(1, 0, count, 100);
    corrupting = 1'b1;
    env.chan[1].err_ppm = 1000;
    for (int i = 0; i < 3; i++) env.chan[1].add_hit(HIT_STREAM, 4);
    for (int r = 0; r < 4; r++) begin
      wait_near_rx_block(r % 2);
      if (r == 2) begin
        program_parity(0, 1'b1, `LK_PAR_N2);
        program_parity(1, 1'b1, `LK_PAR_N2);
      end
      tb_log::note(name, $sformatf("retrain with the B to A stream %0d data bytes before its next block, %0d bytes of a group sent",
                                   env.mon[1].left_before_block(), env.mon[1].ub_len));
      negotiate();
    end
    env.wait_delivered(drain_limit);
    stop_errors();
    env.cycles(300);
    tb_log::note(name, $sformatf("partner: %0d replays, %0d CRC errors seen, %0d parity errors seen",
                                 env.partner[1].replays, env.partner[1].crc_errors, env.partner[1].parity_errors));
    tb_log::note(name, $sformatf("%s: %0d parity blocks checked, %0d inside 68B groups", env.mon[1].name,
                                 env.mon[1].parity_blocks, env.mon[1].blocks_in_units));
    expect_true(env.mon[1].parity_blocks >= 3, "fewer than three blocks in the B to A stream");
    expect_true(env.mon[1].blocks_in_units > 0, "no block fell inside a B to A group");
    expect_true(env.chan[1].corrupted > 0, "no B to A beat was corrupted");
  endtask
endclass

// Standard 256B, parity N=1. The raw interface leaves ACTIVE, and the beat that was next in the
// channel, which holds a parity block with correct parity bytes, is delivered in the cycle after
// the status change. Whether that beat is taken or ignored, no parity mismatch may be logged.
class test_rx_parity_beat_after_active extends test_parity;
  bit         armed;
  int         step;
  bit         reached;
  tb_beat_rec saved;
  tb_beat_rec marked[$];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Note the channel records of beats with a block, then cut the link ahead of one of them
  task automatic watch_exit();
    int taken;
    int blocks;
    taken = env.chan[0].taken;
    blocks = env.mon[0].parity_blocks;
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (env.chan[0].taken != taken) begin
        taken = env.chan[0].taken;
        if (env.mon[0].parity_blocks != blocks) marked.push_back(env.chan[0].line[$]);
      end
      blocks = env.mon[0].parity_blocks;
      case (step)
        0: begin
          if (armed && env.chan[0].line.size() != 0 && env.chan[0].line[0].due == tb_log::cyc + 1) begin
            foreach (marked[i]) begin
              if (marked[i] == env.chan[0].line[0]) begin
                saved = env.chan[0].line[0];
                env.phy.force_retrain = 1'b1;
                step = 1;
                tb_log::note(name, "retrain requested one cycle before a beat with a block reaches B");
              end
            end
          end
        end
        1: begin
          if (env.phy.state != PHY_ACTIVE && env.chan[0].line.size() == 0) begin
            saved.due = tb_log::cyc + 1;
            env.chan[0].line.push_back(saved);
            reached = 1'b1;
            tb_log::note(name, "the beat with the block reaches B in the cycle after the status left ACTIVE");
          end else tb_log::error(name, "the channel was not flushed when the raw interface left ACTIVE");
          step = 2;
        end
        default: ;
      endcase
    end
  endtask

  virtual task body();
    bit [31:0] data;
    int n;
    start_reset();
    bring_up();
    negotiate();
    fork
      watch_exit();
    join_none
    env.start_traffic(0, 0, 100000, 100);

    // Arm once the first block has passed, so the next one is about 260 beats away
    n = 0;
    while (env.mon[0].parity_blocks == 0 && n < 40000) begin
      env.cycles(1);
      n++;
    end
    env.apb[1].read(REG_CE_LOG, data);
    expect_true(data[`LK_CE_PARITY] == 1'b0, $sformatf("B CE_LOG reads %h after the first block", data));
    armed = 1'b1;
    n = 0;
    while (step < 2 && n < 40000) begin
      env.cycles(1);
      n++;
    end
    env.proto[0][0].withdraw();
    env.cycles(20);
    env.wait_link_up(40000);
    env.wait_delivered(drain_limit);
    env.cycles(300);
    expect_true(reached, "no beat with a block was delivered after the status change, so the case was not reached");
    log_bit_expect(1, REG_CE_LOG, `LK_CE_PARITY, 1'b0, "parity mismatch log at B for a block whose parity is right");
  endtask
endclass

// Retrain under traffic in both directions, in which B shows ACTIVE some cycles after A. A's
// first beats wait in the PHY and reach B from the first cycle in which B shows ACTIVE, where the
// beat must be taken by the status of its own cycle. In 68B format a dropped first beat shifts
// every group behind it, and with parity it also shifts the block, so either case makes B log CRC
// failures and send a NAK.
class test_rx_first_active_beat extends test_parity;
  int    lag;
  bit    armed;
  int    link_edge = -1;
  int    b_edge = -1;
  bit    b_edge_valid;
  hdr_t  b_edge_hdr;

  function new(tb_env env, string name);
    super.new(env, name);
    count = 1200 * MODULES;
  endfunction

  // Note the first ACTIVE cycle of each side after the retrain, and B's raw input in its own
  task automatic watch_edges();
    bit [3:0] last_a;
    bit [3:0] last_b;
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (armed && link_edge < 0 && env.vif[0].raw_state_sts == `LK_ST_ACTIVE && last_a != `LK_ST_ACTIVE)
        link_edge = tb_log::cyc;
      if (armed && b_edge < 0 && env.vif[1].raw_state_sts == `LK_ST_ACTIVE && last_b != `LK_ST_ACTIVE) begin
        b_edge = tb_log::cyc;
        b_edge_valid = (env.vif[1].s_raw_valid === 1'b1);
        b_edge_hdr = env.vif[1].s_raw_data[15:0];
        tb_log::note(name, $sformatf("B shows ACTIVE at edge %0d, %0d cycles after A, raw valid %0d, header %h",
                                     b_edge, b_edge - link_edge, b_edge_valid, b_edge_hdr));
      end
      last_a = env.vif[0].raw_state_sts;
      last_b = env.vif[1].raw_state_sts;
    end
  endtask

  virtual task body();
    bit [31:0] data;
    int outstanding;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    fork
      watch_edges();
    join_none
    start_all(count, load);
    env.cycles(400);
    lag = 100 + $urandom_range(60);

    // Retrain with A's units unacknowledged, so A replays as soon as it shows ACTIVE
    outstanding = 8'(env.mon[0].newest - env.mon[0].ack_view);
    tb_log::note(name, $sformatf("%0d A to B units outstanding at the retrain, B lags A by %0d cycles", outstanding,
                                 lag));
    expect_true(outstanding > 0, "no A to B unit was outstanding at the retrain, so A had nothing to replay");
    env.phy.active_lag[1] = lag;
    armed = 1'b1;
    negotiate();
    env.phy.active_lag[1] = 0;
    env.wait_delivered(drain_limit);
    env.cycles(200);

    // Check that the case was reached
    expect_true(link_edge >= 0 && b_edge >= 0, "no ACTIVE entry was seen after the retrain");
    expect_true(b_edge - link_edge == lag, $sformatf("B showed ACTIVE %0d cycles after A, the test set %0d",
                                                     b_edge - link_edge, lag));
    expect_true(b_edge_valid, "no beat reached B in its first ACTIVE cycle, so the case was not reached");
    expect_true(env.chan[0].held_cycles > 0, "no A to B beat waited for B's ACTIVE entry");

    // Check that B took the beat and stayed aligned
    for (int b = `LK_CE_CRC; b <= `LK_CE_PARITY; b++)
      if (b != `LK_CE_REPLAY_TIMEOUT && b != `LK_CE_REPLAY_ROLL)
        log_bit_expect(1, REG_CE_LOG, b, 1'b0, "receive error log at B");
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 0, $sformatf("B sent %0d NAKs after taking the first beat", data));
    env.apb[1].read(REG_UE_LOG, data);
    expect_true(data == 0, $sformatf("B UE_LOG reads %h", data));
    if (expect_on[0]) require_blocks();
  endtask
endclass

function automatic tb_test make_rx_test(tb_env env, string name);
  case (name)
    "rx_68b_nak_flit1": begin
      test_rx_68b_nak_flit1 t;
      t = new(env, name);
      set_caps(env, 12'h130);
      return t;
    end
    "rx_reserved_type": begin
      test_rx_reserved_type t;
      t = new(env, name);
      return t;
    end
    "rx_lat_slot_block", "rx_lat_slot_plain": begin
      test_rx_lat_slot_block t;
      t = new(env, name, name == "rx_lat_slot_plain");
      set_caps(env, 12'h364);
      if (name == "rx_lat_slot_block") set_parity(env, 1'b1, `LK_PAR_N2, 1'b1, `LK_PAR_N2);
      return t;
    end
    "rx_68b_parity_partner": begin
      test_rx_68b_parity_partner t;
      t = new(env, name);
      set_caps(env, 12'h130);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return t;
    end
    "rx_parity_beat_after_active": begin
      test_rx_parity_beat_after_active t;
      t = new(env, name);
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return t;
    end
    "rx_first_active_beat_68b": begin
      test_rx_first_active_beat t;
      t = new(env, name);
      set_caps(env, 12'h130);
      t.want_fmt = `LK_FMT_68B;
      return t;
    end
    "rx_first_active_beat_parity": begin
      test_rx_first_active_beat t;
      t = new(env, name);
      t.want_fmt = `LK_FMT_STD;
      set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
      return t;
    end
    default: return null;
  endcase
endfunction
