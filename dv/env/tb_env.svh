// Testbench environment and cycle scheduler

localparam bit [11:0] REG_ID         = 12'h000;
localparam bit [11:0] REG_CTRL       = 12'h004;
localparam bit [11:0] REG_CAP_EN     = 12'h008;
localparam bit [11:0] REG_PARITY     = 12'h00C;
localparam bit [11:0] REG_REPLAY     = 12'h010;
localparam bit [11:0] REG_CE_LOG     = 12'h020;
localparam bit [11:0] REG_CE_IRQ_EN  = 12'h024;
localparam bit [11:0] REG_UE_LOG     = 12'h028;
localparam bit [11:0] REG_UE_IRQ_EN  = 12'h02C;
localparam bit [11:0] REG_REPLAY_CNT = 12'h030;
localparam bit [11:0] REG_NAK_CNT    = 12'h034;
localparam bit [11:0] REG_RESULT     = 12'h040;
localparam bit [11:0] REG_STATE      = 12'h044;
localparam bit [31:0] ID_VALUE       = 32'h4C4B0100;

localparam bit [11:0] CAP_STD_SINGLE = 12'h122;   // STD, retry, stack 0
localparam bit [11:0] CAP_STD_BOTH   = 12'h322;   // STD, retry, both stacks, no mux
localparam bit [11:0] CAP_RAW_ONLY   = 12'h101;   // RAW, stack 0

class tb_side_cfg;
  bit [11:0] cap_en = CAP_STD_SINGLE;
  bit        dp;
  bit        streaming;
  bit        cap_hold;
  bit        link_en = 1'b1;
  bit        par_enable;
  bit [1:0]  par_code;
  bit [8:0]  replay_threshold = 9'h100;
  bit        retry_ok = 1'b1;

  function bit [31:0] ctrl_value();
    return {27'b0, 1'b0, link_en, cap_hold, streaming, dp};
  endfunction

  function int par_n();
    return (par_code == `LK_PAR_N1) ? 1 : ((par_code == `LK_PAR_N2) ? 2 : 4);
  endfunction
endclass

class tb_env;
  virtual tb_side_if vif[2];
  virtual tb_side_if pvif[2];
  tb_phy             phy;
  tb_channel         chan[2];
  tb_sbchan          sbc[2];
  tb_sbmon           sbmon;
  tb_sb_order        sb_order[2];
  tb_monitor         mon[2];
  tb_nak_check       naks[2];
  bit                nak_check = 1'b1;  // one NAK per error episode, and NAK_CNT at the end
  tb_apb             apb[2];
  tb_proto           proto[2][2];
  tb_scoreboard      sb[2][2];      // [offering side][stack]
  tb_partner         partner[2];
  tb_side_cfg        scfg[2];
  bit [1:0]          use_partner;
  bit [1:0]          watch_partner_port;   // self-test: hold the scripted partner's flit port to the rules

  int                tick_half = 2;
  int                tick_count;
  int                ticks;
  int                active_tick;
  int                rst_count[2];
  bit                cfg_known;
  tb_link_cfg        cfg;
  int                reset_edge[2];
  int                first_after_reset[2];
  bit [1:0]          rst_seen;        // reset was presented at an earlier edge too
  int                max_cycles = 200000;
  string             test_name;

  function new(virtual tb_side_if a, virtual tb_side_if b, virtual tb_side_if pa, virtual tb_side_if pb);
    vif[0] = a;
    vif[1] = b;
    pvif[0] = pa;
    pvif[1] = pb;
    phy = new(a, b);
    chan[0] = new("chan A>B", 0, a, b, phy);
    chan[1] = new("chan B>A", 1, b, a, phy);
    sbc[0] = new("sb A>B", 0, a, b);
    sbc[1] = new("sb B>A", 1, b, a);
    sbmon = new();
    sb_order[0] = new("sb order A", a, sbc[0]);
    sb_order[1] = new("sb order B", b, sbc[1]);
    mon[0] = new("mon A>B", 0);
    mon[1] = new("mon B>A", 1);
    mon[0].rev = mon[1];
    mon[1].rev = mon[0];
    for (int s = 0; s < 2; s++) begin
      naks[s] = new($sformatf("naks %s", side_name(s)), s, vif[s]);
      naks[s].src = mon[1 - s];
      mon[s].naks_out = naks[s];
    end
    cfg = new();
    for (int s = 0; s < 2; s++) begin
      scfg[s] = new();
      apb[s] = new($sformatf("apb %s", side_name(s)), vif[s]);
      partner[s] = new($sformatf("partner %s", side_name(s)), s, vif[s], pvif[s]);
      for (int k = 0; k < 2; k++) begin
        sb[s][k] = new($sformatf("sb %s>%s stack %0d", side_name(s), side_name(1 - s), k));
        proto[s][k] = new($sformatf("proto %s%0d", side_name(s), k), s, k, vif[s]);
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 2; k++) begin
        proto[s][k].sb_tx = sb[s][k];
        proto[s][k].sb_rx = sb[1 - s][k];
        mon[s].src_proto[k] = proto[s][k];
        mon[s].dst_sb[k] = sb[s][k];
      end
    end
    scfg[0].dp = 1'b1;
    rst_count[0] = 8;
    rst_count[1] = 8;
  endfunction

  // Quiet start of every driven signal
  function void init_signals();
    for (int s = 0; s < 2; s++) begin
      vif[s].rst = 1'b1;
      vif[s].use_partner = use_partner[s];
      vif[s].tick_toggle = 1'b0;
      vif[s].s_flit_valid = '0;
      vif[s].s_flit_data = '0;
      vif[s].s_flit_lane_valid = '0;
      vif[s].flit_state_req = '0;
      vif[s].flit_rx_active_ack = '0;
      vif[s].m_raw_ready = 1'b0;
      vif[s].s_raw_valid = 1'b0;
      vif[s].s_raw_data = '0;
      vif[s].raw_state_sts = `LK_ST_RESET;
      vif[s].raw_phy_retrain_req = 1'b0;
      vif[s].raw_phy_ce = 1'b0;
      vif[s].raw_phy_ue = 1'b0;
      vif[s].raw_train_retry_ok = 1'b1;
      vif[s].m_sb_ready = 1'b0;
      vif[s].s_sb_valid = 1'b0;
      vif[s].s_sb_data = '0;
      apb[s].reset_bus();
      pvif[s].use_partner = 1'b0;
      pvif[s].rst = 1'b0;
    end
  endfunction

  function void set_partner(int side, bit on);
    use_partner[side] = on;
    vif[side].use_partner = on;
  endfunction

  // Configuration prediction feeds the models
  function void take_prediction();
    if (cfg_known || !sbmon.pred.valid) return;
    if (!(&sbmon.adv_seen)) return;
    cfg = sbmon.pred;
    cfg_known = 1'b1;
    for (int d = 0; d < 2; d++) begin
      mon[d].cfg = cfg;
      mon[d].rx_limit = sbmon.adv[1 - d][`LK_CAP_LIMIT1:`LK_CAP_LIMIT0];
      mon[d].sender_retimer = sbmon.adv[d][`LK_CAP_RETIMER];
      for (int k = 0; k < 2; k++) begin
        sb[d][k].fmt = cfg.fmt;
        proto[d][k].fmt = cfg.fmt;
        proto[d][k].partial = cfg.mux == `LK_MUX_STATIC ||
                              (cfg.mux == `LK_MUX_DYNAMIC && sbmon.adv[1 - d][`LK_CAP_LIMIT0 + k]);
      end
    end
  endfunction

  // Link-level events from the PHY model
  function void phy_events();
    if (phy.ev_enter_reset) begin
      // The sideband link restarts with the raw interface
      for (int d = 0; d < 2; d++) sbc[d].restart();
      sbmon.link_reset();
      cfg_known = 1'b0;
      for (int d = 0; d < 2; d++) begin
        mon[d].link_reset();
        mon[d].cfg = new();
      end
    end
    if (phy.ev_leave_active) begin
      for (int d = 0; d < 2; d++) mon[d].leave_active();
    end
    if (phy.ev_enter_retrain) sbmon.retrain_entry();
    if (phy.ev_enter_active) begin
      active_tick = ticks;
      take_prediction();
      for (int d = 0; d < 2; d++) mon[d].enter_active(sbmon.parity_on(d), sbmon.parity_n(d));
      sbmon.leave_active();
    end
  endfunction

  // One clock: drive everything for the coming edge, then sample the handshakes
  task automatic step();
    tb_log::cyc++;
    for (int s = 0; s < 2; s++) begin
      if (rst_count[s] > 0) begin
        rst_count[s]--;
        vif[s].rst = 1'b1;
        sbmon.side_reset(s);
        if (rst_count[s] == 0) first_after_reset[s] = tb_log::cyc + 1;
      end else vif[s].rst = 1'b0;
    end
    tick_count++;
    if (tick_count >= tick_half) begin
      tick_count = 0;
      for (int s = 0; s < 2; s++) vif[s].tick_toggle = !vif[s].tick_toggle;
      ticks++;
    end

    phy.drive();
    phy_events();
    for (int s = 0; s < 2; s++) if (use_partner[s]) partner[s].drive();
    for (int d = 0; d < 2; d++) begin
      chan[d].drive();
      sbc[d].drive();
    end
    for (int s = 0; s < 2; s++) begin
      apb[s].drive();
      for (int k = 0; k < 2; k++) proto[s][k].drive();
    end

    #1;

    for (int d = 0; d < 2; d++) begin
      chan[d].sample();
      note_port(d);
      if (chan[d].obs_valid) mon[d].on_beat(chan[d].obs_beat);
      else if (phy.is_active() && vif[d].m_raw_valid !== 1'b1) mon[d].on_idle();
      if (phy.is_active() && mon[d].measure && chan[d].ready_now) mon[d].m_ready_cycles++;
      sbc[d].sample();
      if (sbc[d].obs_valid) sbmon.observe(d, sbc[d].obs_msg);
    end
    for (int s = 0; s < 2; s++) begin
      apb[s].sample();
      for (int k = 0; k < 2; k++) proto[s][k].sample();
      if (use_partner[s]) partner[s].sample();
      naks[s].enabled = nak_check && !use_partner[s];
      if (!use_partner[s]) naks[s].step();
      sb_order[s].enabled = !use_partner[s];
      sb_order[s].step();
    end
    take_prediction();
    check_reset_outputs();
  endtask

  // Sender's flit port ready and stack states for the monitor of its direction
  function void note_port(int d);
    bit [1:0] ready;
    bit [1:0] stack_active;
    for (int k = 0; k < 2; k++) begin
      ready[k] = (vif[d].s_flit_ready[k] === 1'b1);
      stack_active[k] = !vif[d].rst && (vif[d].flit_state_sts[k] == `LK_ST_ACTIVE);
    end
    mon[d].port_watch = !use_partner[d] || watch_partner_port[d];
    mon[d].note_port(ready, stack_active);
    mon[d].note_raw(vif[d].m_raw_valid === 1'b1, chan[d].obs_valid);

    // Lane queues of an adapter, for the replay after Active entry
    if (use_partner[d]) return;
    for (int k = 0; k < 2; k++) begin
      bit taken;
      taken = ready[k] && vif[d].s_flit_valid[k] === 1'b1 && proto[d][k].cur_valid && proto[d][k].cur_items.size() != 0;
      mon[d].note_queue(k, ready[k], stack_active[k], vif[d].flit_state_req[k] == `LK_ST_ACTIVE, taken,
                        taken ? proto[d][k].cur_items[$].idx : -1);
    end
  endfunction

  // Outputs stay quiet in reset and in the first cycle after it
  function void check_reset_outputs();
    bit [1:0] now_rst;
    for (int s = 0; s < 2; s++) begin
      if (use_partner[s]) continue;
      if ((vif[s].rst && rst_seen[s]) || tb_log::cyc == first_after_reset[s]) begin
        if (vif[s].s_flit_ready !== 2'b00 || vif[s].m_raw_valid !== 1'b0 || vif[s].m_flit_valid !== 2'b00 ||
            vif[s].m_sb_valid !== 1'b0 || vif[s].raw_state_req !== `LK_REQ_NOP)
          tb_log::error($sformatf("reset %s", side_name(s)),
                        $sformatf("outputs not quiet (ready %b raw %b flit %b sb %b req %h)", vif[s].s_flit_ready,
                                  vif[s].m_raw_valid, vif[s].m_flit_valid, vif[s].m_sb_valid, vif[s].raw_state_req));
      end
    end
    for (int s = 0; s < 2; s++) now_rst[s] = vif[s].rst;
    rst_seen = now_rst;
  endfunction

  task automatic cycles(int n);
    repeat (n) @(posedge vif[0].clk);
  endtask

  // Reset one adapter for n cycles
  function void reset_side(int side, int n);
    rst_count[side] = n;
    for (int k = 0; k < 2; k++) proto[side][k].on_reset();
  endfunction

  // Program straps and registers, then let the PHY train
  task automatic configure();
    for (int s = 0; s < 2; s++) begin
      phy.retry_ok[s] = scfg[s].retry_ok;
      sbmon.expect_word[s] = tb_capref::local_word(scfg[s].cap_en, scfg[s].dp, scfg[s].streaming, scfg[s].retry_ok);
      sbmon.expect_word_en[s] = 1'b1;
      sbmon.num_check[s] = !use_partner[s];
      if (use_partner[s]) begin
        partner[s].cap_en = scfg[s].cap_en;
        partner[s].dp = scfg[s].dp;
        partner[s].streaming = scfg[s].streaming;
        partner[s].par_enable = scfg[s].par_enable;
        partner[s].par_code = scfg[s].par_code;
        partner[s].replay_threshold = scfg[s].replay_threshold;
        sbmon.expect_word[s][`LK_CAP_MODULES] = 1'(partner[s].modules - 1);
        if (partner[s].adv_override_en || partner[s].retimer) sbmon.expect_word_en[s] = 1'b0;
      end
    end
    sbmon.sb_delay = (sbc[0].delay < sbc[1].delay) ? sbc[0].delay : sbc[1].delay;
    for (int d = 0; d < 2; d++) mon[d].latency = chan[d].latency;
    fork
      program_side(0);
      program_side(1);
    join
    enable_stacks();
    phy.link_go = 1'b1;
  endtask

  task automatic program_side(int s);
    if (use_partner[s]) return;
    apb[s].write(REG_CAP_EN, {20'b0, scfg[s].cap_en});
    apb[s].write(REG_PARITY, {29'b0, scfg[s].par_code, scfg[s].par_enable});
    apb[s].write(REG_REPLAY, {23'b0, scfg[s].replay_threshold});
    apb[s].write(REG_CTRL, scfg[s].ctrl_value());
  endtask

  // Start the protocol layers of the negotiated stacks
  function void start_traffic(int side, int stack_id, int count, int load_pct);
    proto[side][stack_id].enabled = 1'b1;
    proto[side][stack_id].to_send += count;
    proto[side][stack_id].load_pct = load_pct;
  endfunction

  function void enable_stacks();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) proto[s][k].enabled = 1'b1;
  endfunction

  function bit stacks_up();
    if (!cfg_known || cfg.fail) return 1'b0;
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (cfg.stack_en[k] && vif[s].flit_state_sts[k] != `LK_ST_ACTIVE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_link_up(int limit);
    int n;
    n = 0;
    while (!stacks_up()) begin
      @(posedge vif[0].clk);
      n++;
      if (n > limit) begin
        tb_log::error("env", $sformatf("stacks not Active after %0d cycles (raw %s, A %s/%s, B %s/%s)", limit,
                                       state_name(vif[0].raw_state_sts), state_name(vif[0].flit_state_sts[0]),
                                       state_name(vif[0].flit_state_sts[1]), state_name(vif[1].flit_state_sts[0]),
                                       state_name(vif[1].flit_state_sts[1])));
        return;
      end
    end
    tb_log::info("env", $sformatf("stacks Active: %s", cfg.show()));
  endtask

  function bit all_delivered();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        if (proto[s][k].sent < proto[s][k].to_send && proto[s][k].enabled) return 1'b0;
        if (proto[s][k].cur_valid) return 1'b0;
        if (sb[s][k].exp_q.size() != 0) return 1'b0;
      end
    return 1'b1;
  endfunction

  task automatic wait_delivered(int limit);
    int n;
    n = 0;
    while (!all_delivered()) begin
      @(posedge vif[0].clk);
      n++;
      if (n > limit) begin
        for (int s = 0; s < 2; s++)
          for (int k = 0; k < 2; k++)
            if (proto[s][k].enabled)
              tb_log::error("env", $sformatf("%s: sent %0d of %0d, %0d outstanding after %0d cycles",
                                             sb[s][k].name, proto[s][k].sent, proto[s][k].to_send,
                                             sb[s][k].exp_q.size(), limit));
        return;
      end
    end
  endtask

  task automatic reg_read(int s, bit [11:0] addr, output bit [31:0] data);
    apb[s].read(addr, data);
  endtask

  // Negotiated result checks at both ports and registers
  task automatic check_result();
    bit [31:0] value;
    for (int s = 0; s < 2; s++) begin
      if (use_partner[s]) continue;
      if (cfg.fail) continue;
      for (int k = 0; k < 2; k++) begin
        if (vif[s].flit_fmt[k] !== cfg.fmt)
          tb_log::error("env", $sformatf("%s flit%0d_fmt %0d, model %0d", side_name(s), k, vif[s].flit_fmt[k], cfg.fmt));
        if (vif[s].flit_mux[k] !== cfg.mux)
          tb_log::error("env", $sformatf("%s flit%0d_mux %0d, model %0d", side_name(s), k, vif[s].flit_mux[k], cfg.mux));
      end
      apb[s].read_check(REG_RESULT, tb_capref::result_reg(cfg, sbmon.adv[1 - s]), 32'h800F_FFFF,
                        $sformatf("RESULT %s", side_name(s)));
      apb[s].read_check(REG_STATE, {18'b0, mon[1 - s].parity_on, mon[s].parity_on, vif[s].flit_state_sts[1],
                                    vif[s].flit_state_sts[0], vif[s].raw_state_sts}, 32'h0000_3FFF,
                        $sformatf("STATE %s", side_name(s)));
    end
  endtask

  // Measured figures
  function void report_figures(string tag, bit latency_targets = 1'b0);
    string tx_note;
    string rx_note;
    string half_note;
    tx_note = "loaded link, no target";
    rx_note = tx_note;
    half_note = tx_note;
    if (latency_targets) begin
      tx_note = "target <= 5";
      rx_note = "target <= 7";
      half_note = "target <= 5";
    end
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        if (proto[s][k].tx_lat_n > 0)
          tb_log::note("measure", $sformatf("%s transmit latency %s%0d: max %0d mean %0.2f cycles over %0d (%s)",
                                            tag, side_name(s), k, proto[s][k].tx_lat_max,
                                            real'(proto[s][k].tx_lat_sum) / proto[s][k].tx_lat_n, proto[s][k].tx_lat_n,
                                            tx_note));
        if (sb[s][k].rx_lat_n > 0)
          tb_log::note("measure", $sformatf("%s receive latency %s: max %0d mean %0.2f cycles over %0d (%s)",
                                            tag, sb[s][k].name, sb[s][k].rx_lat_max,
                                            real'(sb[s][k].rx_lat_sum) / sb[s][k].rx_lat_n, sb[s][k].rx_lat_n,
                                            rx_note));
        if (sb[s][k].rx_lat_half_max > 0)
          tb_log::note("measure", $sformatf("%s first-half receive latency %s: max %0d cycles (%s)",
                                            tag, sb[s][k].name, sb[s][k].rx_lat_half_max,
                                            half_note));
      end
    for (int d = 0; d < 2; d++) begin
      if (mon[d].m_slots == 0) continue;
      tb_log::note("measure", $sformatf("%s %s: %0d accepted beats, %0d slots, payload slots %0.2f%%, new-unit slots %0.2f%%, beats per ready cycle %0.2f%%",
                                        tag, mon[d].name, mon[d].m_beats, mon[d].m_slots,
                                        100.0 * mon[d].m_payload_slots / mon[d].m_slots,
                                        100.0 * mon[d].m_new_slots / mon[d].m_slots,
                                        mon[d].m_ready_cycles ? 100.0 * mon[d].m_beats / mon[d].m_ready_cycles : 0.0));
      if (mon[d].m_lanes > 0)
        tb_log::note("measure", $sformatf("%s %s: %0.3f payload 68B flits per accepted beat (target >= %0.2f)",
                                          tag, mon[d].name, real'(mon[d].m_lanes) / mon[d].m_beats, 3.70 * MODULES));
    end
  endfunction

  function void set_measure(bit on);
    for (int d = 0; d < 2; d++) mon[d].measure = on;
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        sb[s][k].measure = on;
        proto[s][k].tx_lat_measure = on;
      end
  endfunction

  // NAK_CNT of each adapter against the NAK units it sent since its reset or the last write
  task automatic check_nak_counts();
    bit [31:0] value;
    int        from_edge;
    if (!nak_check) return;
    for (int s = 0; s < 2; s++) begin
      if (use_partner[s]) continue;
      if (vif[s].rst === 1'b1) begin
        tb_log::error(naks[s].name, "NAK_CNT not compared, the adapter is in reset at the end of the test");
        continue;
      end
      from_edge = naks[s].reset_edge;
      if (apb[s].write_edge.exists(REG_NAK_CNT) && apb[s].write_edge[REG_NAK_CNT] > from_edge)
        from_edge = apb[s].write_edge[REG_NAK_CNT];
      apb[s].read(REG_NAK_CNT, value);
      naks[s].compare_count(value, from_edge);
    end
  endtask

  // Checks that read registers once the test body is done
  task automatic end_checks();
    check_nak_counts();
  endtask

  // Final checks common to every test
  function void final_checks();
    tb_log::note("summary", $sformatf("link properties: %0d retrain exits checked, %0d exit or pairing errors, sideband order errors %0d and %0d, %0d and %0d messages passed while held",
                                      phy.exits_checked, phy.property_errors, sbc[0].order_errors, sbc[1].order_errors,
                                      sbc[0].passed_held, sbc[1].passed_held));
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (proto[s][k].not_active_ready > 0)
          tb_log::note("summary", $sformatf("%s: ready high in %0d cycles while the stack was not Active",
                                            proto[s][k].name, proto[s][k].not_active_ready));
    for (int d = 0; d < 2; d++) begin
      tb_log::note("summary", $sformatf("%s: beats %0d, new units %0d, replayed %0d, NOP slots %0d, NAKs %0d, max unacked %0d, parity blocks %0d, corrupted %0d, lost in flight %0d",
                                        mon[d].name, mon[d].beats, mon[d].new_units, mon[d].replayed_units,
                                        mon[d].nop_slots, mon[d].naks, mon[d].max_outstanding, mon[d].parity_blocks,
                                        chan[d].corrupted, chan[d].lost));
    end
    for (int s = 0; s < 2; s++) naks[s].report();
    for (int s = 0; s < 2; s++)
      if (!use_partner[s])
        tb_log::note("summary", $sformatf("%s: %0d parity messages checked against lower classes placed while they waited, %0d order errors",
                                          sb_order[s].name, sb_order[s].checked, sb_order[s].errors));
    for (int s = 0; s < 2; s++)
      if (!use_partner[s] && !$isunknown({vif[s].hits_nak_in_replay, vif[s].hits_trail_restart,
                                          vif[s].hits_trail_restart_credit, vif[s].hits_episode_end_nak}))
        tb_log::note("summary", $sformatf("%s: %0d NAKs received during a replay, %0d replay starts during a repeated trailing NOP, %0d of them under a credit hold, %0d episodes ended with their NAK pending (checker counts)",
                                          side_name(s), vif[s].hits_nak_in_replay, vif[s].hits_trail_restart,
                                          vif[s].hits_trail_restart_credit, vif[s].hits_episode_end_nak));
    for (int d = 0; d < 2; d++) begin
      tb_monitor m;
      m = mon[d];
      if (m.ready_rule || m.ready_checked > 0)
        tb_log::note("summary", $sformatf("%s: flit port readies before 68B parity blocks checked at %0d blocks (%0d cycles with both low found), %0d windows with no stack Active, %0d blocks within eight groups of Active entry, %0d windows past the history",
                                          m.name, m.ready_checked, m.ready_low_cycles, m.ready_skip_active,
                                          m.ready_skip_early, m.ready_skip_history));
      if (m.ready_rule && m.ready_checked == 0)
        tb_log::error(m.name, "the flit port ready was never checked near a 68B parity block");
    end
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        if (sb[s][k].offered > 0)
          tb_log::note("summary", $sformatf("%s: offered %0d delivered %0d lost across reset %0d",
                                            sb[s][k].name, sb[s][k].offered, sb[s][k].delivered, sb[s][k].lost_allowed));
        if (sb[s][k].exp_q.size() != 0)
          tb_log::error(sb[s][k].name, $sformatf("%0d offered items never delivered", sb[s][k].exp_q.size()));
      end
  endfunction
endclass
