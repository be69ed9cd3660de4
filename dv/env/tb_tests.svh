// Tests

class tb_test;
  tb_env env;
  string name;
  string cases_dir = "dv/tests/cases";

  function new(tb_env env, string name);
    this.env = env;
    this.name = name;
    void'($value$plusargs("cases=%s", cases_dir));
  endfunction

  virtual task body();
    tb_log::error(name, "test has no body");
  endtask

  task automatic expect_true(bit cond, string what);
    if (!cond) tb_log::error(name, what);
  endtask

  task automatic bring_up(int limit = 30000);
    tb_log::note(name, "configuring registers and training the link");
    env.configure();
    env.wait_link_up(limit);
    env.check_result();
  endtask

  // Fail when the link came up in another format or mode than the test is named for
  function void expect_negotiated(int fmt, int mux);
    if (fmt < 0 && mux < 0) return;
    if (!env.cfg_known || env.cfg.fail || (fmt >= 0 && env.cfg.fmt != fmt) || (mux >= 0 && env.cfg.mux != mux))
      tb_log::error(name, $sformatf("negotiated %s, the test needs fmt %s mux %0d", env.cfg.show(),
                                    fmt >= 0 ? fmt_name(fmt) : "any", mux));
    else tb_log::note(name, $sformatf("negotiated %s as the test needs", env.cfg.show()));
  endfunction

  // Release both resets at the start
  task automatic start_reset(int n = 8);
    env.rst_count[0] = n;
    env.rst_count[1] = n;
    env.cycles(n + 2);
  endtask

  task automatic read_expect(int s, bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    env.apb[s].read_check(addr, expected, mask, what);
  endtask

  task automatic log_bit_expect(int s, bit [11:0] addr, int bit_index, bit value, string what);
    bit [31:0] data;
    env.apb[s].read(addr, data);
    if (data[bit_index] != value)
      tb_log::error(name, $sformatf("%s: %s bit %0d of %03h is %0d (reads %h)", side_name(s), what, bit_index, addr,
                                    data[bit_index], data));
  endtask

  task automatic wait_cond_linkerror(int limit, output int edge_seen);
    int n;
    n = 0;
    edge_seen = -1;
    while (n < limit) begin
      if (env.phy.state == PHY_LINKERROR) begin
        edge_seen = tb_log::cyc;
        return;
      end
      env.cycles(1);
      n++;
    end
  endtask
endclass

// Random or loaded traffic in one negotiated configuration
class test_traffic extends tb_test;
  int          count = 400;
  int          load = 70;
  bit [1:0]    stacks = 2'b01;
  bit [1:0]    dirs = 2'b11;
  int          perf_window;
  real         slot_target;
  real         goodput_target;
  real         lanes_target;
  int          lanes_68b;
  bit          check_latency;
  int          drain_limit = 60000;
  bit          expect_no_replay;
  bit          expect_replay;
  int          mid_retrains;
  int          want_fmt = -1;
  int          want_mux = -1;
  int          window_target;
  int          count1;          // stack 1 count when it differs from count
  bit          expect_split;    // a first half must reach the flit port ahead of its second half
  real         slot_max[2];     // highest payload share per direction, 0 for none

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, want_mux);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.proto[s][k].lanes_68b = lanes_68b;
        if (dirs[s] && stacks[k] && env.cfg.stack_en[k]) env.start_traffic(s, k, (k == 1 && count1 > 0) ? count1 : count, load);
        else env.proto[s][k].enabled = 1'b1;
      end
    for (int r = 0; r < mid_retrains; r++) begin
      env.cycles(400 + $urandom_range(300));
      tb_log::note(name, "retrain in mid-traffic");
      env.phy.force_retrain = 1'b1;
      env.cycles(20);
      env.wait_link_up(40000);
    end
    if (perf_window > 0) begin
      env.cycles(300);
      env.set_measure(1'b1);
      env.cycles(perf_window);
      env.set_measure(1'b0);
    end else if (check_latency) env.set_measure(1'b1);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    env.report_figures(name, check_latency);
    check_targets();
    if (expect_split) begin
      tb_log::note(name, $sformatf("%s: %0d first halves delivered ahead of their second half", env.sb[0][0].name,
                                   env.sb[0][0].first_halves));
      if (env.sb[0][0].first_halves == 0)
        tb_log::error(name, "no first half was delivered alone, so the split-flit case was not reached");
    end
    if (expect_no_replay) begin
      bit [31:0] data;
      for (int s = 0; s < 2; s++) begin
        if (env.use_partner[s]) continue;
        env.apb[s].read(REG_REPLAY_CNT, data);
        if (data != 0) tb_log::error(name, $sformatf("%s started %0d replays", side_name(s), data));
      end
      for (int d = 0; d < 2; d++)
        if (env.mon[d].replayed_units != 0)
          tb_log::error(name, $sformatf("%s replayed %0d units", env.mon[d].name, env.mon[d].replayed_units));
    end
  endtask

  virtual task check_targets();
    for (int d = 0; d < 2; d++) begin
      tb_monitor m;
      m = env.mon[d];
      if (!dirs[d]) continue;
      if (goodput_target > 0 && env.chan[d].corrupted == 0)
        tb_log::error(name, $sformatf("%s: no flit was corrupted, so the goodput was not measured under errors", m.name));
      if (expect_replay && d == 0 && m.replayed_units == 0)
        tb_log::error(name, $sformatf("%s replayed nothing, so the test's error case was not reached", m.name));
      if (window_target > 0) begin
        tb_log::note(name, $sformatf("%s: at most %0d units unacknowledged (window %0d)", m.name, m.max_outstanding,
                                     window_target));
        if (d == 0 && m.max_outstanding < window_target)
          tb_log::error(name, $sformatf("%s never filled the window: %0d units unacknowledged at most", m.name,
                                        m.max_outstanding));
      end
      if (m.m_slots == 0) begin
        if (slot_target > 0 || goodput_target > 0 || lanes_target > 0)
          tb_log::error(name, $sformatf("%s: no slot measured, so the target was not checked", m.name));
        continue;
      end
      if (slot_max[d] > 0) begin
        tb_log::note("measure", $sformatf("%s %s: payload share %0.2f%% with one limited stack streaming (limit %0.1f%%)", name,
                                          m.name, 100.0 * m.m_payload_slots / m.m_slots, slot_max[d]));
        if (100.0 * m.m_payload_slots / m.m_slots > slot_max[d] + 0.5)
          tb_log::error(name, $sformatf("%s payload share %0.2f%% above the 50%% limit", m.name,
                                        100.0 * m.m_payload_slots / m.m_slots));
      end
      // Print each measured target figure next to its target
      if (slot_target > 0)
        tb_log::note("measure", $sformatf("%s %s: payload slots %0.2f%% of %0d (target >= %0.1f%%)", name, m.name,
                                          100.0 * m.m_payload_slots / m.m_slots, m.m_slots, slot_target));
      if (goodput_target > 0)
        tb_log::note("measure", $sformatf("%s %s: goodput %0.2f%% of %0d slots, %0d beats corrupted (target >= %0.1f%%)", name,
                                          m.name, 100.0 * m.m_new_slots / m.m_slots, m.m_slots, env.chan[d].corrupted,
                                          goodput_target));
      if (slot_target > 0 && 100.0 * m.m_payload_slots / m.m_slots < slot_target)
        tb_log::error(name, $sformatf("%s payload slot fraction %0.2f%% below %0.1f%%", m.name,
                                      100.0 * m.m_payload_slots / m.m_slots, slot_target));
      if (goodput_target > 0 && 100.0 * m.m_new_slots / m.m_slots < goodput_target)
        tb_log::error(name, $sformatf("%s goodput %0.2f%% below %0.1f%%", m.name, 100.0 * m.m_new_slots / m.m_slots,
                                      goodput_target));
      if (lanes_target > 0 && real'(m.m_lanes) / m.m_beats < lanes_target)
        tb_log::error(name, $sformatf("%s %0.3f payload flits per beat below %0.2f", m.name,
                                      real'(m.m_lanes) / m.m_beats, lanes_target));
    end
    if (check_latency) begin
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 2; k++) begin
          if (env.proto[s][k].tx_lat_n > 0 && env.proto[s][k].tx_lat_max > 5)
            tb_log::error(name, $sformatf("transmit latency %0d above 5", env.proto[s][k].tx_lat_max));
          if (env.sb[s][k].rx_lat_n > 0 && env.sb[s][k].rx_lat_max > 7)
            tb_log::error(name, $sformatf("receive latency %0d above 7", env.sb[s][k].rx_lat_max));
          if (env.sb[s][k].rx_lat_half_max > 5)
            tb_log::error(name, $sformatf("first-half receive latency %0d above 5", env.sb[s][k].rx_lat_half_max));
          if (env.proto[s][k].enabled && env.proto[s][k].to_send > 0 && env.proto[s][k].tx_lat_n == 0)
            tb_log::error(name, "no transmit latency sample taken");
          if (env.proto[s][k].enabled && env.proto[s][k].to_send > 0 && env.sb[s][k].rx_lat_n == 0)
            tb_log::error(name, $sformatf("%s: no receive latency sample taken", env.sb[s][k].name));
          if (env.proto[s][k].enabled && env.proto[s][k].to_send > 0 && env.sb[s][k].rx_lat_half_max == 0 &&
              (env.cfg.fmt == `LK_FMT_LAT || env.cfg.fmt == `LK_FMT_LATSPARE))
            tb_log::error(name, $sformatf("%s: no first-half receive latency sample taken", env.sb[s][k].name));
        end
    end
  endtask
endclass

// Chosen corruptions with replays
class test_errors extends test_traffic;
  int scenario;   // 0 chosen hits, 1 NAK during replay, 2 lost NAK

  function new(tb_env env, string name, int scenario);
    super.new(env, name);
    this.scenario = scenario;
  endfunction

  virtual task body();
    bit [31:0] data;
    start_reset();
    if (scenario == 2) env.scfg[0].replay_threshold = 9'h060;
    bring_up();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (env.cfg.stack_en[k]) env.start_traffic(s, k, count, load);
    env.cycles(200);
    case (scenario)
      0: begin
        for (int i = 0; i < 6; i++) begin
          env.chan[i % 2].add_hit(HIT_NEXT_PAYLOAD);
          env.cycles(150 + $urandom_range(100));
        end
        env.chan[0].err_ppm = 3000;
        env.chan[1].err_ppm = 3000;
        env.cycles(2000);
        env.chan[0].err_ppm = 0;
        env.chan[1].err_ppm = 0;
      end
      1: begin
        int n;
        env.chan[0].add_hit(HIT_NEXT_PAYLOAD);
        n = 0;
        while (env.mon[0].replayed_units == 0 && n < 5000) begin
          env.cycles(1);
          n++;
        end
        expect_true(env.mon[0].replayed_units != 0, "no replay after the first corruption");
        env.cycles(2);
        env.chan[0].add_hit(HIT_NEXT_PAYLOAD);
        env.cycles(400);
        expect_true(env.mon[0].replayed_units > 2, "second corruption did not cause a second replay");
        expect_true(env.mon[0].naks >= 2, $sformatf("B sent %0d NAK headers, so no NAK reached A during the replay",
                                                    env.mon[0].naks));
      end
      default: begin
        // The NAK may ride in more than one header, so every NAK header of the episode is hit
        env.chan[0].add_hit(HIT_NEXT_PAYLOAD);
        for (int i = 0; i < 4; i++) env.chan[1].add_hit(HIT_NEXT_NAK, 0, -1, 0, 7, '1);
        env.cycles(2000);
        env.chan[1].hits.delete();
      end
    endcase
    env.wait_delivered(drain_limit);
    env.cycles(100);
    if (!env.use_partner[0]) begin
      env.apb[0].read(REG_REPLAY_CNT, data);
      tb_log::note(name, $sformatf("A REPLAY_CNT %0d", data));
      expect_true(data != 0, "A counted no replay");
      if (scenario == 2) log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_TIMEOUT, 1'b1, "replay timeout log");
    end
    if (!env.use_partner[1]) begin
      env.apb[1].read(REG_NAK_CNT, data);
      tb_log::note(name, $sformatf("B NAK_CNT %0d", data));
      expect_true(data != 0, "B counted no NAK");
      log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC log");
    end

    // Counters clear on write once the link is quiet
    if (!env.use_partner[0] && !env.use_partner[1]) begin
      env.apb[0].write(REG_REPLAY_CNT, 32'h0);
      env.apb[1].write(REG_NAK_CNT, 32'hFFFF_FFFF);
      read_expect(0, REG_REPLAY_CNT, 32'h0, '1, "REPLAY_CNT after a write");
      read_expect(1, REG_NAK_CNT, 32'h0, '1, "NAK_CNT after a write");
    end
  endtask
endclass

// Retrain with many units outstanding and a slow sideband
class test_retrain extends test_traffic;
  int mode;   // 0 window full then forced retrain, 1 PHY retrain request, 2 CTRL.retrain

  function new(tb_env env, string name, int mode);
    super.new(env, name);
    this.mode = mode;
  endfunction

  virtual task body();
    int n;
    int retrains_before;
    start_reset();
    env.scfg[0].replay_threshold = 9'h040;
    env.scfg[1].replay_threshold = 9'h040;
    bring_up();
    env.start_traffic(0, 0, count, 100);
    env.start_traffic(1, 0, count / 4, 30);
    env.cycles(300);
    if (mode == 0) begin
      // Hold the acks back until the window is full
      env.chan[1].ready_mode = READY_NEVER;
      n = 0;
      while (8'(env.mon[0].newest - env.mon[0].ack_view) < 60 && n < 3000) begin
        env.cycles(1);
        n++;
      end
      tb_log::note(name, $sformatf("%0d units outstanding at the retrain", 8'(env.mon[0].newest - env.mon[0].ack_view)));
      expect_true(8'(env.mon[0].newest - env.mon[0].ack_view) >= 60,
                  "fewer than 60 units outstanding at the retrain, so the case stimulus was not reached");
      env.sbc[0].delay = 300;
      env.sbc[1].delay = 300;
      env.chan[1].ready_mode = READY_ALWAYS;
    end
    retrains_before = env.phy.retrains;
    case (mode)
      0: env.phy.force_retrain = 1'b1;
      1: env.phy.phy_retrain(0);
      default: env.apb[0].write(REG_CTRL, env.scfg[0].ctrl_value() | 32'h10);
    endcase
    env.cycles(50);
    expect_true(env.phy.retrains == retrains_before + 1, "no retrain happened");
    env.wait_link_up(20000);
    env.sbc[0].delay = 16;
    env.sbc[1].delay = 16;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    expect_true(env.phy.retrains == retrains_before + 1,
                $sformatf("%0d retrains for one request", env.phy.retrains - retrains_before));
  endtask
endclass

// Reset of one adapter alone in mid-traffic, with an APB access in the first cycle after it
class test_reset_one extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    start_reset();
    bring_up();
    for (int s = 0; s < 2; s++) env.start_traffic(s, 0, count, 60);
    for (int r = 0; r < 2; r++) begin
      tb_apb_op op;
      int s;
      s = r;
      env.cycles(500);
      tb_log::note(name, $sformatf("resetting adapter %s alone", side_name(s)));
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.sb[a][k].lenient = 1'b1;
      env.phy.link_go = 1'b0;
      env.reset_side(s, 6);
      op = env.apb[s].post(1'b0, REG_ID, 0, 0);
      env.apb[s].wait_op(op);
      if (op.issue_edge != env.first_after_reset[s])
        tb_log::error(name, $sformatf("APB access started at edge %0d, first edge after reset is %0d",
                                      op.issue_edge, env.first_after_reset[s]));
      if (op.rdata != ID_VALUE || op.slverr)
        tb_log::error(name, $sformatf("ID read in the first cycle after reset gave %h slverr %0d", op.rdata, op.slverr));
      env.program_side(s);
      env.phy.link_go = 1'b1;
      env.wait_link_up(30000);
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.sb[a][k].loss_edge_limit = tb_log::cyc;
      env.start_traffic(0, 0, count / 2, 60);
      env.start_traffic(1, 0, count / 2, 60);
    end
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask
endclass

// Register reset values and access rules
class test_regs extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  task automatic access(int s, bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, bit expect_err,
                        output bit [31:0] rdata);
    tb_apb_op op;
    op = env.apb[s].post(write, addr, wdata, strb);
    env.apb[s].wait_op(op);
    rdata = op.rdata;
    if (op.slverr != expect_err)
      tb_log::error(name, $sformatf("%s %03h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, op.slverr,
                                    expect_err));
  endtask

  virtual task body();
    bit [31:0] data;
    int s;
    s = 0;
    start_reset();
    tb_log::note(name, "reset values");
    read_expect(s, REG_ID, ID_VALUE, '1, "ID");
    read_expect(s, REG_CTRL, 32'h0000_0008, '1, "CTRL");
    read_expect(s, REG_CAP_EN, 32'h0000_03FE, '1, "CAP_EN");
    read_expect(s, REG_PARITY, 32'h0, '1, "PARITY");
    read_expect(s, REG_REPLAY, 32'h0000_0100, '1, "REPLAY");
    read_expect(s, REG_CE_LOG, 32'h0, '1, "CE_LOG");
    read_expect(s, REG_CE_IRQ_EN, 32'h0, '1, "CE_IRQ_EN");
    read_expect(s, REG_UE_LOG, 32'h0, '1, "UE_LOG");
    read_expect(s, REG_UE_IRQ_EN, 32'h0, '1, "UE_IRQ_EN");
    read_expect(s, REG_REPLAY_CNT, 32'h0, '1, "REPLAY_CNT");
    read_expect(s, REG_NAK_CNT, 32'h0, '1, "NAK_CNT");
    read_expect(s, REG_RESULT, 32'h0, 32'h8000_0000, "RESULT valid");
    read_expect(s, REG_STATE, 32'h0, 32'h0000_3FFF, "STATE");
    expect_true(env.vif[s].irq === 1'b0, "irq high after reset");

    tb_log::note(name, "read back and strobes");
    env.apb[s].write(REG_CAP_EN, 32'hFFFF_FFFF);
    read_expect(s, REG_CAP_EN, 32'h0000_0FFF, 32'h0000_0FFF, "CAP_EN all ones");
    env.apb[s].write(REG_CAP_EN, 32'h0000_0000, 4'b0001);
    read_expect(s, REG_CAP_EN, 32'h0000_0F00, 32'h0000_0FFF, "CAP_EN after a byte-0 strobe");
    env.apb[s].write(REG_CAP_EN, 32'h0000_0122, 4'b0010);
    read_expect(s, REG_CAP_EN, 32'h0000_0100, 32'h0000_0FFF, "CAP_EN after a byte-1 strobe");
    env.apb[s].write(REG_PARITY, 32'h0000_0005);
    read_expect(s, REG_PARITY, 32'h0000_0005, 32'h0000_0007, "PARITY");
    env.apb[s].write(REG_REPLAY, 32'h0000_01FF);
    read_expect(s, REG_REPLAY, 32'h0000_01FF, 32'h0000_01FF, "REPLAY");
    env.apb[s].write(REG_REPLAY, 32'h0000_0100);
    env.apb[s].write(REG_PARITY, 32'h0);
    env.apb[s].write(REG_CTRL, 32'h0000_0017);
    read_expect(s, REG_CTRL, 32'h0000_0007, 32'h0000_001F, "CTRL with retrain self-cleared");
    env.apb[s].write(REG_CTRL, 32'h0000_0008);

    tb_log::note(name, "read-only and unmapped offsets");
    access(s, 1'b1, REG_ID, 32'h1234_5678, 4'hF, 1'b0, data);
    read_expect(s, REG_ID, ID_VALUE, '1, "ID after a write");
    access(s, 1'b1, REG_RESULT, 32'hFFFF_FFFF, 4'hF, 1'b0, data);
    read_expect(s, REG_RESULT, 32'h0, 32'h8000_0000, "RESULT after a write");
    access(s, 1'b0, 12'h100, 0, 0, 1'b1, data);
    expect_true(data == 0, $sformatf("unmapped read returned %h", data));
    access(s, 1'b0, 12'hFFC, 0, 0, 1'b1, data);
    access(s, 1'b1, 12'h018, 32'hFFFF_FFFF, 4'hF, 1'b1, data);

    tb_log::note(name, "error logs, write-one-to-clear and interrupt");
    env.phy.ce_pulse[s] = 1'b1;
    env.cycles(4);
    log_bit_expect(s, REG_CE_LOG, `LK_CE_PHY, 1'b1, "PHY correctable log");
    expect_true(env.vif[s].irq === 1'b0, "irq high with the log bit not enabled");
    env.apb[s].write(REG_CE_IRQ_EN, 32'h1 << `LK_CE_PHY);
    env.cycles(3);
    expect_true(env.vif[s].irq === 1'b1, "irq low with an enabled log bit set");
    env.apb[s].write(REG_CE_LOG, 32'h0);
    log_bit_expect(s, REG_CE_LOG, `LK_CE_PHY, 1'b1, "log after writing zero");
    env.apb[s].write(REG_CE_LOG, 32'h1 << `LK_CE_PHY);
    log_bit_expect(s, REG_CE_LOG, `LK_CE_PHY, 1'b0, "log after writing one");
    env.cycles(3);
    expect_true(env.vif[s].irq === 1'b0, "irq still high after the log was cleared");
    expect_true(env.apb[s].irq_rises == 1, $sformatf("%0d irq rises, expected 1", env.apb[s].irq_rises));

    tb_log::note(name, "uncorrectable PHY error in raw RESET is logged without a LinkError request");
    env.apb[s].write(REG_UE_IRQ_EN, 32'h1 << `LK_UE_PHY);
    env.phy.ue_pulse[s] = 1'b1;
    env.cycles(6);
    log_bit_expect(s, REG_UE_LOG, `LK_UE_PHY, 1'b1, "PHY uncorrectable log");
    expect_true(env.vif[s].irq === 1'b1, "irq low after an enabled uncorrectable error");
    expect_true(env.vif[s].raw_linkerror_req === 1'b0, "LinkError requested while the raw interface is in RESET");
  endtask
endclass

// PHY error pulses while the link carries traffic
class test_phy_errors extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int edge_seen;
    start_reset();
    bring_up();
    for (int s = 0; s < 2; s++) env.start_traffic(s, 0, 200, 50);
    env.cycles(300);
    tb_log::note(name, "correctable PHY error on A");
    env.phy.ce_pulse[0] = 1'b1;
    env.cycles(10);
    log_bit_expect(0, REG_CE_LOG, `LK_CE_PHY, 1'b1, "PHY correctable log");
    expect_true(env.phy.state == PHY_ACTIVE, "link left Active after a correctable PHY error");
    env.wait_delivered(20000);
    tb_log::note(name, "uncorrectable PHY error on B");
    env.phy.ue_pulse[1] = 1'b1;
    wait_cond_linkerror(200, edge_seen);
    expect_true(edge_seen >= 0, "no LinkError after an uncorrectable PHY error in Active");
    log_bit_expect(1, REG_UE_LOG, `LK_UE_PHY, 1'b1, "PHY uncorrectable log");
  endtask
endclass

// Capability rows from the case file: straps, enables, training result and the expected outcome
class test_caps extends tb_test;
  string file;
  bit    with_partner;

  function new(tb_env env, string name, string file, bit with_partner);
    super.new(env, name);
    this.file = file;
    this.with_partner = with_partner;
  endfunction

  function tb_link_cfg parse_expect(string text);
    tb_link_cfg res;
    res = new();
    res.valid = 1'b1;
    if (text == "FAIL") begin
      res.fail = 1'b1;
      return res;
    end
    // Form FMT:MUX:STACKS, MUX single/static/dynamic, STACKS 01/10/11
    begin
      string f;
      string m;
      string k;
      int c1;
      int c2;
      c1 = -1;
      c2 = -1;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == ":") begin
          if (c1 < 0) c1 = i;
          else c2 = i;
        end
      end
      f = text.substr(0, c1 - 1);
      m = text.substr(c1 + 1, c2 - 1);
      k = text.substr(c2 + 1, text.len() - 1);
      case (f)
        "RAW":      res.fmt = `LK_FMT_RAW;
        "STD":      res.fmt = `LK_FMT_STD;
        "LAT":      res.fmt = `LK_FMT_LAT;
        "LATSPARE": res.fmt = `LK_FMT_LATSPARE;
        default:    res.fmt = `LK_FMT_68B;
      endcase
      res.mux = (m == "dynamic") ? `LK_MUX_DYNAMIC : ((m == "static") ? `LK_MUX_STATIC : `LK_MUX_SINGLE);
      res.stack_en = (k == "11") ? 2'b11 : ((k == "10") ? 2'b10 : 2'b01);
      res.retry = (res.fmt != `LK_FMT_RAW);
    end
    return res;
  endfunction

  virtual task body();
    int fd;
    int row;
    string line;
    fd = $fopen({cases_dir, "/", file}, "r");
    if (fd == 0) begin
      tb_log::error(name, $sformatf("cannot open %s/%s", cases_dir, file));
      return;
    end
    row = 0;
    while (!$feof(fd)) begin
      int       got;
      bit [11:0] cap[2];
      bit [3:0]  ctrl[2];
      int        ok[2];
      string     exp_text;
      tb_link_cfg expected;
      void'($fgets(line, fd));
      if (line.len() < 4 || line[0] == "#") continue;
      got = $sscanf(line, "%h %h %d %h %h %d %s", cap[0], ctrl[0], ok[0], cap[1], ctrl[1], ok[1], exp_text);
      if (got != 7) begin
        tb_log::error(name, $sformatf("unparsed case line: %s", line));
        continue;
      end
      row++;
      expected = parse_expect(exp_text);
      tb_log::note(name, $sformatf("row %0d: A cap %h ctrl %h ok %0d, B cap %h ctrl %h ok %0d, expect %s", row,
                                   cap[0], ctrl[0], ok[0], cap[1], ctrl[1], ok[1], exp_text));
      run_row(cap, ctrl, ok, expected);
      if (tb_log::errors >= tb_log::max_errors) break;
    end
    $fclose(fd);
    expect_true(row > 0, "no case rows");
  endtask

  task automatic run_row(bit [11:0] cap[2], bit [3:0] ctrl[2], int ok[2], tb_link_cfg expected);
    tb_link_cfg pred;
    int edge_seen;
    env.phy.link_go = 1'b0;
    env.rst_count[0] = 8;
    env.rst_count[1] = 8;
    env.cycles(12);
    for (int s = 0; s < 2; s++) begin
      env.scfg[s].cap_en = cap[s];
      env.scfg[s].dp = ctrl[s][0];
      env.scfg[s].streaming = ctrl[s][1];
      env.scfg[s].retry_ok = ok[s];
    end
    // The hand-written expectation checks the model too
    pred = tb_capref::resolve(tb_capref::local_word(cap[0], ctrl[0][0], ctrl[0][1], ok[0]),
                              tb_capref::local_word(cap[1], ctrl[1][0], ctrl[1][1], ok[1]));
    if (pred.fail != expected.fail ||
        (!pred.fail && (pred.fmt != expected.fmt || pred.mux != expected.mux || pred.stack_en != expected.stack_en)))
      tb_log::error(name, $sformatf("model gives %s, case file says %s", pred.show(), expected.show()));
    env.configure();
    if (expected.fail) begin
      wait_cond_linkerror(40000, edge_seen);
      expect_true(edge_seen >= 0, "no LinkError for a failing exchange");
      // The side that detects the failure logs it; the other may only follow the raw LinkError
      begin
        bit logged;
        logged = 1'b0;
        for (int s = 0; s < 2; s++) begin
          bit [31:0] ue;
          if (env.use_partner[s]) continue;
          env.apb[s].read(REG_UE_LOG, ue);
          tb_log::note(name, $sformatf("%s UE_LOG %h", side_name(s), ue));
          if (ue[`LK_UE_RESOLVE] || ue[`LK_UE_CAP_TIMEOUT]) logged = 1'b1;
        end
        if (!(&env.use_partner)) expect_true(logged, "neither side logged the exchange failure");
      end
      return;
    end
    env.wait_link_up(30000);
    env.check_result();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (env.cfg.stack_en[k]) env.start_traffic(s, k, 40, 50);
    env.wait_delivered(20000);
  endtask
endclass

// Capability exchange timeout with a stall stream from the partner
class test_cap_timeout extends tb_test;
  int  stalls = 3;
  int  stall_period = 3000;
  bit  use_hold;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int  ticks;
    int  last_stall_tick;
    int  error_tick;
    int  n;
    bit  prev_toggle;
    bit [31:0] ue;
    env.set_partner(1, 1'b1);
    env.scfg[0].dp = 1'b0;
    env.scfg[1].dp = 1'b1;
    env.partner[1].stall_count = stalls;
    env.partner[1].stall_period = stall_period;
    env.partner[1].mute = 1'b1;
    start_reset();
    env.configure();
    ticks = 0;
    last_stall_tick = -1;
    error_tick = -1;
    n = 0;
    prev_toggle = env.vif[0].tick_toggle;
    while (n < 200000) begin
      env.cycles(1);
      n++;
      if (env.vif[0].tick_toggle != prev_toggle) ticks++;
      prev_toggle = env.vif[0].tick_toggle;
      if (env.vif[0].s_sb_valid && env.vif[0].s_sb_data[`LK_SB_OPC] == `LK_OPC_ADV_STALL) last_stall_tick = ticks;
      if (env.vif[0].raw_linkerror_req === 1'b1) begin
        error_tick = ticks;
        break;
      end
    end
    tb_log::note(name, $sformatf("stalls received %0d, last at tick %0d, LinkError request at tick %0d",
                                 env.sbmon.stalls[1], last_stall_tick, error_tick));
    expect_true(env.sbmon.stalls[1] == stalls, "partner stall count differs");
    expect_true(error_tick >= 0, "no LinkError request after the stalls stopped");
    if (error_tick >= 0 && last_stall_tick >= 0) begin
      int gap;
      gap = error_tick - last_stall_tick;
      tb_log::note("measure", $sformatf("%s exchange timeout %0d ticks after the last stall (limits 8192 to 12288)", name, gap));
      expect_true(gap >= 8192 && gap <= 12288, $sformatf("timeout after %0d ticks, outside 8192..12288", gap));
    end
    env.apb[0].read(REG_UE_LOG, ue);
    expect_true(ue[`LK_UE_CAP_TIMEOUT], $sformatf("UE_LOG %h without the exchange timeout bit", ue));
  endtask
endclass

// DP/UP and streaming against the scripted partner
class test_partner extends tb_test;
  int scenario;  // 0 roles both ways and streaming, 1 finalize mismatch, 2 sideband garbage, 3 ack outside window, 4 cap_hold

  function new(tb_env env, string name, int scenario);
    super.new(env, name);
    this.scenario = scenario;
  endfunction

  task automatic traffic(int count);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (env.cfg.stack_en[k]) env.start_traffic(s, k, count, 60);
    env.wait_delivered(30000);
  endtask

  virtual task body();
    int edge_seen;
    bit [31:0] data;
    env.set_partner(1, 1'b1);
    if ($test$plusargs("fin_no_dp")) env.partner[1].fin_dp_bit = 1'b0;
    case (scenario)
      0: begin
        for (int r = 0; r < 3; r++) begin
          env.phy.link_go = 1'b0;
          env.rst_count[0] = 8;
          env.rst_count[1] = 8;
          env.cycles(12);
          env.scfg[0].dp = (r == 0);
          env.scfg[1].dp = (r == 1);
          env.scfg[0].streaming = (r == 2);
          env.scfg[1].streaming = (r == 2);
          tb_log::note(name, $sformatf("round %0d: A dp %0d, partner dp %0d, streaming %0d", r, env.scfg[0].dp,
                                       env.scfg[1].dp, env.scfg[0].streaming));
          bring_up();
          traffic(150);
        end
      end
      1: begin
        env.scfg[0].dp = 1'b0;
        env.scfg[1].dp = 1'b1;
        env.partner[1].fin_override_en = 1'b1;
        env.partner[1].fin_override = 24'h000101;
        tb_log::expect_who = "sbmon B";
        start_reset();
        env.configure();
        wait_cond_linkerror(40000, edge_seen);
        expect_true(edge_seen >= 0, "no LinkError after a finalize that differs");
        log_bit_expect(0, REG_UE_LOG, `LK_UE_RESOLVE, 1'b1, "resolution failure log");
        expect_true(tb_log::expected_hits > 0, "the model did not flag the planted finalize");
      end
      2: begin
        start_reset();
        bring_up();
        env.sbmon.expect_bad[1] = 1'b1;
        env.partner[1].inject_q.push_back(sb_encode(6'h3F, 0, 56'h0));
        env.partner[1].inject_q.push_back(sb_encode(`LK_OPC_LM_REQ, 0, {52'b0, `LK_ST_ACTIVE}) ^ 64'h1);
        traffic(200);
        log_bit_expect(0, REG_CE_LOG, `LK_CE_SB, 1'b1, "sideband error log");
        expect_true(env.phy.state == PHY_ACTIVE, "link left Active after dropped sideband messages");
      end
      3: begin
        start_reset();
        bring_up();
        env.start_traffic(0, 0, 50, 50);
        env.cycles(300);
        tb_log::expect_who = "mon A>B";
        env.partner[1].ack_skew = 100;
        env.partner[1].ack_force = 1'b1;
        wait_cond_linkerror(5000, edge_seen);
        expect_true(edge_seen >= 0, "no LinkError after an ack outside the window");
        log_bit_expect(0, REG_UE_LOG, `LK_UE_ACK_WINDOW, 1'b1, "ack window log");
        expect_true(tb_log::expected_hits > 0, "the model did not flag the planted ack");
        for (int k = 0; k < 2; k++) env.sb[0][k].drop_outstanding("link went to LinkError");
        env.proto[0][0].to_send = env.proto[0][0].sent;
      end
      default: begin
        int n;
        env.scfg[0].dp = 1'b1;
        env.scfg[0].cap_hold = 1'b1;
        env.scfg[1].dp = 1'b0;
        start_reset();
        env.configure();
        n = 0;
        while (env.sbmon.stalls[0] < 3 && n < 60000) begin
          env.cycles(1);
          n++;
        end
        expect_true(env.sbmon.stalls[0] >= 3, "cap_hold sent fewer than 3 stall messages");
        expect_true(env.sbmon.adv_seen[0] == 1'b0, "advertised while cap_hold was set");
        expect_true(env.phy.state == PHY_ACTIVE, "link not Active during the held exchange");
        env.scfg[0].cap_hold = 1'b0;
        env.apb[0].write(REG_CTRL, env.scfg[0].ctrl_value());
        env.wait_link_up(30000);
        env.check_result();
        traffic(100);
      end
    endcase
  endtask
endclass

// Power and reset states of one stack while the other streams
class test_stack_state extends test_traffic;
  int scenario;   // 0 stack 1 to L1 and back, 1 retrain then LinkReset of stack 1 before its handshake

  function new(tb_env env, string name, int scenario);
    super.new(env, name);
    this.scenario = scenario;
  endfunction

  task automatic wait_status(int s, int k, bit [3:0] st, int limit);
    int n;
    n = 0;
    while (env.vif[s].flit_state_sts[k] != st && n < limit) begin
      env.cycles(1);
      n++;
    end
    if (env.vif[s].flit_state_sts[k] != st)
      tb_log::error(name, $sformatf("%s stack %0d is %s, expected %s", side_name(s), k,
                                    state_name(env.vif[s].flit_state_sts[k]), state_name(st)));
  endtask

  virtual task body();
    start_reset();
    bring_up();
    for (int s = 0; s < 2; s++) env.start_traffic(s, 0, count, 100);
    env.cycles(300);
    if (scenario == 0) begin
      tb_log::note(name, "stack 1 requests L1 on both sides while stack 0 streams");
      env.proto[0][1].want_state = `LK_ST_L1;
      env.proto[1][1].want_state = `LK_ST_L1;
      wait_status(0, 1, `LK_ST_L1, 20000);
      wait_status(1, 1, `LK_ST_L1, 20000);
      expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active with stack 0 streaming");
      env.cycles(500);
      tb_log::note(name, "stack 1 wakes");
      env.proto[0][1].want_state = `LK_ST_ACTIVE;
      env.proto[1][1].want_state = `LK_ST_ACTIVE;
      wait_status(0, 1, `LK_ST_ACTIVE, 20000);
      wait_status(1, 1, `LK_ST_ACTIVE, 20000);
      for (int s = 0; s < 2; s++) env.start_traffic(s, 1, count / 2, 100);
    end else begin
      for (int s = 0; s < 2; s++) env.start_traffic(s, 1, count, 100);
      env.cycles(200);
      env.sbc[0].delay = 200;
      env.sbc[1].delay = 200;
      env.phy.force_retrain = 1'b1;
      env.cycles(20);
      tb_log::note(name, "stack 1 requests LinkReset before its Active handshake");
      env.proto[0][1].want_state = `LK_ST_LINKRESET;
      env.proto[1][1].want_state = `LK_ST_LINKRESET;
      for (int s = 0; s < 2; s++) begin
        env.sb[s][1].drop_outstanding("stack 1 taken to LinkReset");
        env.proto[s][1].withdraw();
        env.sb[s][1].lenient = 1'b1;
      end
      wait_status(0, 1, `LK_ST_LINKRESET, 3000);
      wait_status(1, 1, `LK_ST_LINKRESET, 3000);
      // The retrain ends after the parity requests' round trip over the slow sideband
      for (int n = 0; n < 1000 && env.phy.state != PHY_ACTIVE; n++) begin
        expect_true(env.phy.state == PHY_RETRAIN || env.phy.state == PHY_RETRAIN_EXIT,
                    "raw interface left RETRAIN for a state other than ACTIVE");
        env.cycles(1);
      end
      expect_true(env.phy.state == PHY_ACTIVE, "raw interface not Active with stack 0 streaming");
      env.cycles(3000);
      env.sbc[0].delay = 16;
      env.sbc[1].delay = 16;
    end
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask
endclass

// Retimer partner with few credits and a slow return
class test_retimer extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.set_partner(1, 1'b1);
    env.partner[1].retimer = 1'b1;
    env.partner[1].credits = 8;
    env.partner[1].drain_period = 6;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, want_mux);
    env.start_traffic(0, 0, count, 100);
    env.start_traffic(1, 0, count / 4, 50);
    env.cycles(600);
    env.chan[0].add_hit(HIT_NEXT_PAYLOAD);
    env.cycles(600);
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    env.wait_link_up(20000);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    tb_log::note(name, $sformatf("retimer buffer peak %0d of %0d credits", env.partner[1].rt_max_fill,
                                 env.partner[1].credits));
  endtask
endclass

// Cases written by the protocol model writers, one scenario each
class test_case extends test_traffic;
  string scenario;

  function new(tb_env env, string name, string scenario);
    super.new(env, name);
    this.scenario = scenario;
  endfunction

  task automatic wait_ticks_after_active(int n);
    int guard;
    guard = 0;
    while (env.ticks - env.active_tick < n && guard < 400000) begin
      env.cycles(1);
      guard++;
    end
  endtask

  task automatic wait_active(int limit);
    int n;
    n = 0;
    while (env.phy.state != PHY_ACTIVE && n < limit) begin
      env.cycles(1);
      n++;
    end
  endtask

  // Result as the case file states it
  task automatic expect_result(bit [2:0] fmt, bit [1:0] mux, bit [1:0] stacks);
    if (!env.cfg_known || env.cfg.fail || env.cfg.fmt != fmt || env.cfg.mux != mux || env.cfg.stack_en != stacks)
      tb_log::error(name, $sformatf("negotiated %s, case expects fmt %s mux %0d stacks %b", env.cfg.show(),
                                    fmt_name(fmt), mux, stacks));
    env.check_result();
  endtask

  task automatic expect_no_failure(string when);
    for (int s = 0; s < 2; s++) begin
      bit [31:0] ue;
      env.apb[s].read(REG_UE_LOG, ue);
      if (ue != 0) tb_log::error(name, $sformatf("%s: %s UE_LOG %h", when, side_name(s), ue));
      if (env.vif[s].raw_linkerror_req === 1'b1) tb_log::error(name, $sformatf("%s: %s requests LinkError", when, side_name(s)));
    end
  endtask

  virtual task body();
    case (scenario)
      "hold_release_late", "hold_self_timeout": begin
        int hold_ticks;
        hold_ticks = (scenario == "hold_release_late") ? 2042 : 20000;
        set_caps(env, 12'h3FE);
        env.scfg[0].cap_hold = 1'b1;
        start_reset();
        env.configure();
        wait_active(5000);
        wait_ticks_after_active(hold_ticks);
        expect_true(!env.sbmon.adv_seen[0], "A advertised while its hold was set");
        if (scenario == "hold_release_late") expect_true(env.sbmon.stalls[0] == 0, "A sent a stall before the release");
        else expect_true(env.sbmon.stalls[0] == hold_ticks / 2048,
                         $sformatf("A sent %0d stalls in %0d ticks", env.sbmon.stalls[0], hold_ticks));
        expect_no_failure("while A held");
        env.scfg[0].cap_hold = 1'b0;
        env.apb[0].write(REG_CTRL, env.scfg[0].ctrl_value());
        env.wait_link_up(40000);
        expect_result(`LK_FMT_LATSPARE, `LK_MUX_DYNAMIC, 2'b11);
      end
      "lost_stall_one", "lost_stall_four": begin
        int last_rx_tick;
        int fail_tick;
        int n;
        set_caps(env, 12'h3FE);
        env.scfg[1].cap_hold = 1'b1;
        // B's messages 0 and 1 are the two CAP_RESTART that follow its reset, and message k + 1
        // its k-th stall
        env.sbc[1].corrupt_indices.push_back(3);
        if (scenario == "lost_stall_four") begin
          env.sbc[1].corrupt_indices.push_back(4);
          env.sbc[1].corrupt_indices.push_back(5);
          env.sbc[1].corrupt_indices.push_back(6);
        end
        env.sbmon.expect_bad[1] = 1'b1;
        start_reset();
        env.configure();
        wait_active(5000);
        last_rx_tick = -1;
        fail_tick = -1;
        n = 0;
        while (n < 80000) begin
          env.cycles(1);
          n++;
          if (env.vif[0].s_sb_valid && env.vif[0].s_sb_data[`LK_SB_OPC] == `LK_OPC_ADV_STALL &&
              ^env.vif[0].s_sb_data == 1'b0)
            last_rx_tick = env.ticks;
          if (env.vif[0].raw_linkerror_req === 1'b1) begin
            fail_tick = env.ticks;
            break;
          end
        end
        tb_log::note(name, $sformatf("stalls corrupted %0d, last good stall at A at tick %0d, LinkError request at tick %0d",
                                     env.sbc[1].corrupted, last_rx_tick - env.active_tick,
                                     fail_tick < 0 ? -1 : fail_tick - env.active_tick));
        log_bit_expect(0, REG_CE_LOG, `LK_CE_SB, 1'b1, "sideband error log");
        if (scenario == "lost_stall_four") begin
          expect_true(fail_tick >= 0, "A did not fail after four lost stalls");
          if (fail_tick >= 0) begin
            tb_log::note("measure", $sformatf("%s timeout %0d ticks after the last stall received", name, fail_tick - last_rx_tick));
            expect_true(fail_tick - last_rx_tick >= 8192 && fail_tick - last_rx_tick <= 8196,
                        $sformatf("timeout %0d ticks after the last stall, case expects 8192 (+2)", fail_tick - last_rx_tick));
          end
          log_bit_expect(0, REG_UE_LOG, `LK_UE_CAP_TIMEOUT, 1'b1, "capability timeout log");
        end else begin
          expect_true(fail_tick < 0, $sformatf("A failed %0d ticks after the last stall although one stall was lost",
                                               fail_tick - last_rx_tick));
        end
      end
      "stall_cadence": begin
        int stall_ticks[$];
        int n;
        int b_start;
        set_caps(env, 12'h3FE);
        env.scfg[1].cap_hold = 1'b1;
        env.phy.hold_reset[0] = 1'b1;
        start_reset();
        env.configure();
        wait_active(5000);
        b_start = env.ticks;
        n = 0;
        while (env.ticks - b_start < 14000 && n < 100000) begin
          env.cycles(1);
          n++;
          if (env.ticks - b_start >= 3000) env.phy.hold_reset[0] = 1'b0;
          if (env.sbc[1].obs_valid && env.sbc[1].obs_msg[`LK_SB_OPC] == `LK_OPC_ADV_STALL)
            stall_ticks.push_back(env.ticks - b_start);
        end
        tb_log::note(name, $sformatf("B stalls at ticks %p after its start", stall_ticks));
        expect_true(stall_ticks.size() == 6, $sformatf("%0d stalls, case expects 6", stall_ticks.size()));
        for (int i = 0; i < stall_ticks.size() && i < 6; i++)
          expect_true(stall_ticks[i] >= 2048 * (i + 1) && stall_ticks[i] <= 2048 * (i + 1) + 3,
                      $sformatf("stall %0d at tick %0d, case expects %0d (+2)", i, stall_ticks[i], 2048 * (i + 1)));
        expect_no_failure("while B held");
        env.scfg[1].cap_hold = 1'b0;
        env.apb[1].write(REG_CTRL, env.scfg[1].ctrl_value());
        env.wait_link_up(40000);
        expect_result(`LK_FMT_LATSPARE, `LK_MUX_DYNAMIC, 2'b11);
      end
      "stale_advertisement": begin
        int edge_seen;
        bit [31:0] data;
        set_caps(env, 12'h3FE);
        env.phy.hold_reset[1] = 1'b1;
        start_reset();
        env.configure();
        wait_cond_linkerror(60000, edge_seen);
        expect_true(edge_seen >= 0, "A did not time out with B held in RESET");
        env.apb[1].read(REG_UE_LOG, data);
        expect_true(data == 0, $sformatf("B logged %h in the first session", data));
        env.apb[1].read(REG_RESULT, data);
        expect_true(data[31] == 1'b0, "B has a result from the first session");
        env.phy.link_go = 1'b0;
        env.phy.hold_reset[1] = 1'b0;
        env.phy.force_reset = 1'b1;
        env.cycles(4);
        env.scfg[0].cap_en = 12'h1FE;
        env.scfg[1].cap_en = 12'h17E;
        for (int s = 0; s < 2; s++)
          env.sbmon.expect_word[s] = tb_capref::local_word(env.scfg[s].cap_en, env.scfg[s].dp, env.scfg[s].streaming, 1'b1);
        env.program_side(0);
        env.program_side(1);
        env.cycles(200);
        expect_true(env.vif[0].raw_linkerror_req !== 1'b1, "A still requests LinkError 200 cycles into raw RESET");
        env.phy.hold_reset[0] = 1'b1;
        env.phy.link_go = 1'b1;
        wait_active(5000);
        env.cycles(40);
        env.phy.hold_reset[0] = 1'b0;
        env.wait_link_up(40000);
        expect_result(`LK_FMT_LATSPARE, `LK_MUX_SINGLE, 2'b01);
      end
      "retry_dup_ack_in_episode": begin
        int n;
        bit [31:0] data;
        // The adapter sends no NOP after the third flit while the reverse layer is idle, so the
        // ack of the third flit is lost first and the timer replay supplies the NOP that is hit
        env.scfg[0].replay_threshold = 9'h040;
        start_reset();
        bring_up();
        env.chan[1].add_hit(HIT_NEXT_ACK);
        env.chan[0].add_hit(HIT_NOP_AFTER, 3);
        env.start_traffic(0, 0, 3, 100);
        n = 0;
        while (env.chan[0].corrupted == 0 && n < 3000) begin
          env.cycles(1);
          n++;
        end
        expect_true(env.chan[0].corrupted != 0, "A sent no NOP after its third flit, so the case stimulus was not reached");
        env.chan[1].hits.delete();
        env.chan[1].add_hit(HIT_NEXT_ACK);
        env.chan[1].add_hit(HIT_NEXT_ACK);
        env.cycles(3000);
        env.chan[0].hits.delete();
        env.chan[1].hits.delete();
        env.wait_delivered(10000);
        log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC log at B");
        expect_true(env.phy.retrains == 0, "the transmitter requested a retrain");
        log_bit_expect(0, REG_CE_LOG, `LK_CE_REPLAY_ROLL, 1'b0, "replay rollover log at A");
      end
      "retry_skip_explicit": begin
        bit [31:0] data;
        env.scfg[0].replay_threshold = 9'h020;
        env.chan[1].latency = 46;
        start_reset();
        bring_up();
        env.start_traffic(0, 0, 6, 100);
        env.cycles(2000);
        env.wait_delivered(10000);
        log_bit_expect(1, REG_CE_LOG, `LK_CE_SEQ_GAP, 1'b0, "sequence gap log at B");
        env.apb[1].read(REG_NAK_CNT, data);
        expect_true(data == 0, $sformatf("B sent %0d NAKs", data));
        env.apb[0].read(REG_REPLAY_CNT, data);
        tb_log::note(name, $sformatf("A started %0d replays, %0d units replayed on the wire", data, env.mon[0].replayed_units));
        expect_true(data != 0, "no timer replay, so the case stimulus was not reached");
      end
      default: begin
        // One corrupted flit gives exactly one NAK and one replay
        bit [31:0] data;
        start_reset();
        bring_up();
        env.start_traffic(0, 0, 200, 60);
        env.cycles(30);

        // A 68B group is found by the stream monitor, because its header is at byte 0 only at phase 0
        env.chan[0].mon = env.mon[0];
        if (env.cfg.fmt == `LK_FMT_68B) env.chan[0].add_hit(HIT_STREAM, 3);
        else env.chan[0].add_hit(HIT_NEXT_PAYLOAD);
        env.wait_delivered(20000);
        env.cycles(200);
        env.apb[0].read(REG_REPLAY_CNT, data);
        expect_true(data == 1, $sformatf("A started %0d replays for one episode, case expects 1", data));
        env.apb[1].read(REG_NAK_CNT, data);
        expect_true(data == 1, $sformatf("B NAK_CNT %0d for one episode, case expects 1", data));
      end
    endcase
  endtask
endclass

// Testbench self-test: a partner on each side with a planted protocol fault that a reporter must report
class test_selftest extends test_traffic;
  int    fault;
  string reporter;

  function new(tb_env env, string name, int fault, string reporter);
    super.new(env, name);
    this.fault = fault;
    this.reporter = reporter;
  endfunction

  virtual task body();
    env.set_partner(0, 1'b1);
    env.set_partner(1, 1'b1);
    tb_log::expect_who = reporter;
    if (fault == 7) env.partner[0].adv_override_en = 1'b1;
    env.partner[0].adv_override = 24'h400322;
    env.partner[fault == 3 ? 1 : 0].fault = fault;
    if (fault == 2) begin
      env.chan[1].ready_mode = READY_RANDOM;
      env.chan[1].ready_pct = 3;
    end
    if (fault == 1 || fault == 13) env.chan[0].add_hit(HIT_BEAT, 300);
    start_reset();
    if (fault == 7) begin
      env.configure();
      env.sbmon.expect_word_en[0] = 1'b1;
      env.cycles(400);
    end else begin
      bring_up();
      env.start_traffic(0, 0, (fault == 6) ? 50 : 400, 100);
      env.start_traffic(1, 0, (fault == 6) ? 400 : 100, 100);
      env.cycles(4000);
    end
    tb_log::note(name, $sformatf("planted fault %0d reported %0d times by %s", fault, tb_log::expected_hits, reporter));
    if (tb_log::expected_hits == 0) tb_log::error(name, $sformatf("planted fault %0d not reported by %s", fault, reporter));
    tb_log::expect_who = "";
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.sb[s][k].drop_outstanding("self-test end");
        env.proto[s][k].to_send = env.proto[s][k].sent;
      end
  endtask
endclass

function automatic void set_caps(tb_env env, bit [11:0] cap);
  env.scfg[0].cap_en = cap;
  env.scfg[1].cap_en = cap;
endfunction

// Traffic tests of the features after the first build
function automatic test_traffic later_traffic(tb_env env, string name);
  test_traffic t;
  t = new(env, name);
  t.stacks = 2'b11;
  t.count = 800;
  t.load = 70;
  if (name inside {"fmt_68b_random", "perf_68b", "one_way_68b", "latency_68b"})
    t.want_fmt = `LK_FMT_68B;
  else t.want_fmt = `LK_FMT_STD;
  case (name)
    "static_random": begin
      set_caps(env, 12'h362);
      t.want_mux = `LK_MUX_STATIC;
    end
    "dynamic_random": begin
      set_caps(env, 12'h3A2);
      t.want_mux = `LK_MUX_DYNAMIC;
    end
    "dynamic_limit50": begin
      set_caps(env, 12'h3A2);
      t.want_mux = `LK_MUX_DYNAMIC;
      env.scfg[1].cap_en = 12'h7A2;
      t.load = 100;

      // Stack 1 stops early, so stack 0 streams alone against B's 50% limit in the window
      t.count1 = 60;
      t.perf_window = 1000;
      t.slot_max[0] = 50.0;
    end
    "perf_std_dynamic", "goodput_std_dynamic": begin
      set_caps(env, 12'h3A2);
      t.want_mux = `LK_MUX_DYNAMIC;
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = (name == "perf_std_dynamic") ? 6000 : 20000;
      t.load = 100;
      t.perf_window = (name == "perf_std_dynamic") ? 5000 : 30000;
      t.drain_limit = 100000;
      if (name == "perf_std_dynamic") t.slot_target = 98.0;
      else begin
        // One flit in 1,000, so a beat of two modules is hit twice as often
        env.chan[0].err_ppm = 1000 * MODULES;
        env.chan[1].err_ppm = 1000 * MODULES;
        t.goodput_target = (MODULES == 1) ? 90.0 : 85.0;
      end
    end
    "window_stalled_acks_two_stack": begin
      set_caps(env, 12'h3A2);
      t.want_mux = `LK_MUX_DYNAMIC;
      t.window_target = 64;
      env.chan[1].ready_mode = READY_RANDOM;
      env.chan[1].ready_pct = 8;
      env.chan[1].latency = 60;
      t.count = 1500;
      t.load = 100;
      t.drain_limit = 150000;
    end
    "static_nak_one_idle": begin
      set_caps(env, 12'h362);
      t.want_mux = `LK_MUX_STATIC;
      t.expect_replay = 1'b1;
      t.stacks = 2'b01;
      env.chan[0].err_ppm = 5000;
    end
    "dynamic_nak_limit50": begin
      set_caps(env, 12'h3A2);
      t.want_mux = `LK_MUX_DYNAMIC;
      t.expect_replay = 1'b1;
      env.scfg[1].cap_en = 12'h7A2;
      env.chan[0].err_ppm = 5000;
      t.load = 100;
    end
    "fmt_lat_random": begin
      set_caps(env, 12'h124);
      t.want_fmt = `LK_FMT_LAT;
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[0].err_ppm = 2000;
    end
    "fmt_latspare_random": begin
      set_caps(env, 12'h128);
      t.want_fmt = `LK_FMT_LATSPARE;
      env.chan[1].ready_mode = READY_RANDOM;
      env.chan[1].err_ppm = 2000;
    end
    "lat_second_half_error": begin
      set_caps(env, 12'h124);
      t.want_fmt = `LK_FMT_LAT;
      t.expect_replay = 1'b1;
      t.expect_split = 1'b1;
      t.stacks = 2'b01;
      for (int i = 0; i < 8; i++) env.chan[0].add_hit(HIT_BEAT, 200 + 37 * i, 200);
    end
    "fmt_68b_random": begin
      set_caps(env, 12'h3B0);
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[0].err_ppm = 2000;
    end
    "perf_68b": begin
      set_caps(env, 12'h3B0);
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = 20000;
      t.load = 100;
      t.lanes_68b = 4 * MODULES;
      t.perf_window = 5000;
      t.lanes_target = 3.70 * MODULES;
    end
    "one_way_68b": begin
      set_caps(env, 12'h130);
      t.stacks = 2'b01;
      t.dirs = 2'b01;
      t.count = 4000;
      t.load = 100;
      t.expect_no_replay = 1'b1;
    end
    "latency_lat", "latency_68b": begin
      set_caps(env, name == "latency_lat" ? 12'h124 : 12'h130);
      if (name == "latency_lat") t.want_fmt = `LK_FMT_LAT;
      t.stacks = 2'b01;
      t.count = 80;
      t.load = 3;
      t.check_latency = 1'b1;

      // Measure 68B on an idle link, one direction, so no earlier group or ack NOP is ahead
      if (name == "latency_68b") begin
        t.dirs = 2'b01;
        t.count = 200;
        env.proto[0][0].min_gap = 30;
      end
    end
    default: ;
  endcase
  return t;
endfunction

// A corrupted link-management message is dropped and the handshake times out
class test_sb_corrupt extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int edge_seen;
    env.sbc[0].corrupt_opc = `LK_OPC_LM_REQ;
    env.sbc[0].corrupt_opc_en = 1'b1;
    env.sbc[0].corrupt_bit = 40;
    start_reset();
    env.configure();
    wait_cond_linkerror(60000, edge_seen);
    expect_true(edge_seen >= 0, "no LinkError after the Active request was lost");
    log_bit_expect(1, REG_CE_LOG, `LK_CE_SB, 1'b1, "sideband error log at the receiver");
    log_bit_expect(0, REG_UE_LOG, `LK_UE_HS_TIMEOUT, 1'b1, "handshake timeout log");
  endtask
endclass
