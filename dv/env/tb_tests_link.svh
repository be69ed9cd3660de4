// Link management tests

class tb_lm_rec;
  int       edge_seen;
  int       side;
  int       stack_id;
  bit [5:0] opc;
  bit [3:0] state;
endclass

// Receive latency limit: a unit already in the receive pipeline may still be delivered this
// long after the stack status changes
localparam int RX_DRAIN_CYCLES = 7;

// Lag of a slow stack into RETRAIN that the slow-stack case needs
localparam int SLOW_GAP_MIN = 4;

// Stack and raw state scenarios on two adapters, with a per-cycle observer
class test_link extends test_traffic;
  string    scenario;
  tb_lm_rec lm_log[$];

  // Observer state
  int       pm_nak_pulses[2][2];
  int       pm_nak_len[2][2];
  int       pm_nak_edge[2][2];
  bit [1:0] watch_active[2];       // stacks that must stay Active, per side
  int       down_cycles[2][2];
  int       early_raw_req[2];
  int       late_deliveries;
  bit [15:0] raw_req_seen[2];
  bit       in_retrain[2];
  int       retrain_cycles[2];
  bit [1:0] active_at_entry[2];
  bit [1:0] reached_retrain[2];
  int       early_exits;
  int       exit_requests[2];
  int       retrains_seen[2];
  int       reach_cycle[2][2];
  int       first_exit[2];
  bit [1:0] observe_partner;       // self-test: check the scripted partner as well
  bit       slow_window;           // the retrains now started are meant to hold stack 1 back
  bit [1:0] slow_retrain[2];       // per side: retrain in progress was started in the window
  int       slow_retrains[2];
  int       slow_gap_max[2];
  int       reset_side_watched = -1;   // side whose flit ports are watched through its reset
  int       reset_offers[2][2];        // [side][stack] edges in reset with a beat offered
  int       first_offers[2][2];        // the same in the first cycle after reset
  int       reset_takes[2][2];

  function new(tb_env env, string name);
    super.new(env, name);
    scenario = name;
  endfunction

  function void log_lm(int side, sbmsg_t msg);
    tb_lm_rec rec;
    rec = new();
    rec.edge_seen = tb_log::cyc;
    rec.side = side;
    rec.stack_id = msg[`LK_SB_STACK];
    rec.opc = msg[`LK_SB_OPC];
    rec.state = msg[10:7];
    lm_log.push_back(rec);
  endfunction

  // Count link management messages sent by a side since a log position
  function int lm_count(int side, int stack_id, bit [5:0] opc, bit [3:0] state, int from = 0);
    int n;
    n = 0;
    for (int i = from; i < lm_log.size(); i++)
      if (lm_log[i].side == side && lm_log[i].stack_id == stack_id && lm_log[i].opc == opc && lm_log[i].state == state)
        n++;
    return n;
  endfunction

  // Check one cycle of sideband, PM-NAK pulses, raw requests and retrain exits
  function void observe();
    for (int d = 0; d < 2; d++) begin
      if (env.sbc[d].obs_valid && env.sbc[d].obs_msg[`LK_SB_OPC] inside {`LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK})
        log_lm(d, env.sbc[d].obs_msg);
    end
    for (int s = 0; s < 2; s++) begin
      if (env.use_partner[s] && !observe_partner[s]) continue;
      raw_req_seen[s][env.vif[s].raw_state_req] = 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (env.vif[s].flit_pm_nak[k] === 1'b1) begin
          if (pm_nak_len[s][k] == 0) begin
            pm_nak_pulses[s][k]++;
            pm_nak_edge[s][k] = tb_log::cyc;
            tb_log::note(name, $sformatf("%s flit%0d_pm_nak pulse", side_name(s), k));
          end
          pm_nak_len[s][k]++;
          if (pm_nak_len[s][k] == 2)
            tb_log::error(name, $sformatf("%s flit%0d_pm_nak high for more than one cycle", side_name(s), k));
        end else pm_nak_len[s][k] = 0;
      end
      // A stack in LINKRESET or DISABLED delivers nothing once the receive pipeline has drained
      for (int k = 0; k < 2; k++) begin
        if (env.vif[s].flit_state_sts[k] inside {`LK_ST_LINKRESET, `LK_ST_DISABLED}) down_cycles[s][k]++;
        else down_cycles[s][k] = 0;
        if (down_cycles[s][k] > 0 && env.vif[s].m_flit_valid[k] === 1'b1) begin
          if (down_cycles[s][k] > RX_DRAIN_CYCLES)
            tb_log::error(name, $sformatf("%s stack %0d delivered a flit %0d cycles into %s", side_name(s), k,
                                          down_cycles[s][k], state_name(env.vif[s].flit_state_sts[k])));
          else begin
            late_deliveries++;
            tb_log::note(name, $sformatf("%s stack %0d delivered a flit %0d cycles after its status became %s", side_name(s),
                                         k, down_cycles[s][k], state_name(env.vif[s].flit_state_sts[k])));
          end
        end
      end
      for (int k = 0; k < 2; k++)
        if (watch_active[s][k] && env.vif[s].flit_state_sts[k] != `LK_ST_ACTIVE) begin
          tb_log::error(name, $sformatf("%s stack %0d left Active (%s) during a refused power request", side_name(s),
                                        k, state_name(env.vif[s].flit_state_sts[k])));
          watch_active[s][k] = 1'b0;
        end
      observe_retrain(s);
      observe_raw_request(s);
      if (s == reset_side_watched) observe_reset_port(s);
    end
  endfunction

  // No flit port beat is taken in reset or in the first cycle after it
  function void observe_reset_port(int s);
    bit in_reset;
    bit first;
    in_reset = (env.vif[s].rst === 1'b1);
    first = (tb_log::cyc == env.first_after_reset[s]);
    if (!in_reset && !first) return;
    for (int k = 0; k < 2; k++) begin
      if (env.vif[s].s_flit_valid[k] !== 1'b1) continue;
      if (in_reset) reset_offers[s][k]++;
      else first_offers[s][k]++;
      if (env.vif[s].s_flit_ready[k] === 1'b1) begin
        reset_takes[s][k]++;
        tb_log::error(name, $sformatf("%s flit port %0d took a beat %s", side_name(s), k,
                                      in_reset ? "in reset" : "in the first cycle after reset"));
      end
    end
  endfunction

  // A raw L1, L2, LINKRESET or DISABLED request needs every enabled stack in a matching state.
  // The request may show one cycle ahead of the last stack status.
  function void observe_raw_request(int s);
    bit [3:0] req;
    bit       ok;
    req = env.vif[s].raw_state_req;
    ok = 1'b1;
    if (!env.cfg_known) return;
    for (int k = 0; k < 2; k++) begin
      bit [3:0] st;
      st = env.vif[s].flit_state_sts[k];
      if (!env.cfg.stack_en[k]) continue;
      case (req)
        `LK_ST_L1:        if (!(st inside {`LK_ST_L1, `LK_ST_L2})) ok = 1'b0;
        `LK_ST_L2:        if (st != `LK_ST_L2) ok = 1'b0;
        `LK_ST_LINKRESET: if (!(st inside {`LK_ST_LINKRESET, `LK_ST_DISABLED})) ok = 1'b0;
        `LK_ST_DISABLED:  if (!(st inside {`LK_ST_LINKRESET, `LK_ST_DISABLED})) ok = 1'b0;
        default: ;
      endcase
    end
    if (env.vif[s].raw_state_sts == req) ok = 1'b1;
    if (ok) early_raw_req[s] = 0;
    else begin
      early_raw_req[s]++;
      if (early_raw_req[s] == 2)
        tb_log::error(name, $sformatf("%s requests raw %s with stacks %s/%s", side_name(s), state_name(req),
                                      state_name(env.vif[s].flit_state_sts[0]), state_name(env.vif[s].flit_state_sts[1])));
    end
  endfunction

  // The exit request waits until every stack that was Active has reached RETRAIN. It is checked
  // from the first cycle of raw RETRAIN, because in ACTIVE no transition is wanted and the
  // request is NOP or RETRAIN.
  function void observe_retrain(int s);
    if (env.vif[s].raw_state_sts != `LK_ST_RETRAIN) begin
      if (in_retrain[s]) end_retrain(s);
      in_retrain[s] = 1'b0;
      return;
    end
    if (!in_retrain[s]) begin
      in_retrain[s] = 1'b1;
      retrain_cycles[s] = 0;
      retrains_seen[s]++;
      for (int k = 0; k < 2; k++) active_at_entry[s][k] = (env.vif[s].flit_state_sts[k] == `LK_ST_ACTIVE);
      reached_retrain[s] = '0;
      reach_cycle[s][0] = -1;
      reach_cycle[s][1] = -1;
      first_exit[s] = -1;
      slow_retrain[s] = slow_window;
    end
    retrain_cycles[s]++;
    for (int k = 0; k < 2; k++)
      if (env.vif[s].flit_state_sts[k] == `LK_ST_RETRAIN && !reached_retrain[s][k]) begin
        reached_retrain[s][k] = 1'b1;
        reach_cycle[s][k] = retrain_cycles[s];
      end
    if (env.vif[s].raw_state_req == `LK_ST_ACTIVE && retrain_cycles[s] > 0) begin
      if (first_exit[s] < 0) first_exit[s] = retrain_cycles[s];
      exit_requests[s]++;
      for (int k = 0; k < 2; k++)
        if (active_at_entry[s][k] && !reached_retrain[s][k]) begin
          early_exits++;
          if (early_exits <= 3)
            tb_log::error(name, $sformatf("%s requests the RETRAIN exit %0d cycles into RETRAIN with stack %0d still %s",
                                          side_name(s), retrain_cycles[s], k, state_name(env.vif[s].flit_state_sts[k])));
        end
    end
  endfunction

  // Report one retrain and measure how far stack 1 lagged stack 0
  function void end_retrain(int s);
    int gap;
    tb_log::note(name, $sformatf("%s retrain %0d: stacks Active at entry %b reached RETRAIN after %0d/%0d cycles, exit first requested at cycle %0d",
                                 side_name(s), retrains_seen[s], active_at_entry[s], reach_cycle[s][0], reach_cycle[s][1],
                                 first_exit[s]));
    if (first_exit[s] < 0)
      tb_log::error(name, $sformatf("%s left RETRAIN without an exit request seen", side_name(s)));
    if (!slow_retrain[s] || active_at_entry[s] != 2'b11) return;
    slow_retrains[s]++;
    gap = (reach_cycle[s][1] < 0) ? retrain_cycles[s] - reach_cycle[s][0] : reach_cycle[s][1] - reach_cycle[s][0];
    if (gap > slow_gap_max[s]) slow_gap_max[s] = gap;
    tb_log::note(name, $sformatf("%s retrain %0d: stack 1 reached RETRAIN %0d cycles after stack 0", side_name(s),
                                 retrains_seen[s], gap));
  endfunction

  task automatic observer();
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      observe();
    end
  endtask

  task automatic wait_status(int s, int k, bit [3:0] st, int limit);
    int n;
    n = 0;
    while (env.vif[s].flit_state_sts[k] != st && n < limit) begin
      env.cycles(1);
      n++;
    end
    if (env.vif[s].flit_state_sts[k] != st)
      tb_log::error(name, $sformatf("%s stack %0d is %s after %0d cycles, expected %s", side_name(s), k,
                                    state_name(env.vif[s].flit_state_sts[k]), limit, state_name(st)));
  endtask

  task automatic wait_both(int k, bit [3:0] st, int limit);
    wait_status(0, k, st, limit);
    wait_status(1, k, st, limit);
  endtask

  task automatic wait_phy(phy_state_e st, int limit);
    int n;
    n = 0;
    while (env.phy.state != st && n < limit) begin
      env.cycles(1);
      n++;
    end
    if (env.phy.state != st)
      tb_log::error(name, $sformatf("raw interface in %s after %0d cycles, expected %s", env.phy.state.name(), limit, st.name()));
  endtask

  task automatic wait_lm(int side, int stack_id, bit [5:0] opc, bit [3:0] state, int from, int limit, output int edge_seen);
    int n;
    n = 0;
    edge_seen = -1;
    while (n < limit) begin
      for (int i = from; i < lm_log.size(); i++)
        if (lm_log[i].side == side && lm_log[i].stack_id == stack_id && lm_log[i].opc == opc && lm_log[i].state == state) begin
          edge_seen = lm_log[i].edge_seen;
          return;
        end
      env.cycles(1);
      n++;
    end
    tb_log::error(name, $sformatf("no %s(%s) for stack %0d from %s within %0d cycles", opc_name(opc), state_name(state),
                                  stack_id, side_name(side), limit));
  endtask

  function void request(int s, int k, bit [3:0] st);
    env.proto[s][k].want_state = st;
  endfunction

  // Units of a stack that the sending side has not seen acknowledged
  function int unacked_units(int s, int k);
    tb_monitor m;
    int count;
    int n;
    m = env.mon[s];
    m.advance_acks();
    count = 8'(m.newest - m.ack_view);
    n = 0;
    for (int i = 1; i <= count; i++) begin
      bit [7:0] num;
      num = 8'(m.ack_view + i);
      for (int l = 0; l < 4; l++)
        if (m.store_stacks[num][l] == k[0] && m.store_kinds[num][l*2+:2] == `LK_KIND_PAYLOAD) begin
          n++;
          break;
        end
    end
    return n;
  endfunction

  // Loss of the stack's own units is allowed while it goes down
  function void stack_down(int k);
    for (int s = 0; s < 2; s++) begin
      env.proto[s][k].withdraw();
      env.sb[s][k].lenient = 1'b1;
    end
  endfunction

  function void stack_restart(int k);
    for (int s = 0; s < 2; s++) begin
      env.sb[s][k].drop_outstanding("stack taken down");
      env.sb[s][k].loss_edge_limit = tb_log::cyc;
    end
  endfunction

  // Protocol layers return to NOP and request ACTIVE again, as a stack that was taken down must
  task automatic reactivate(int k);
    for (int s = 0; s < 2; s++) request(s, k, `LK_REQ_NOP);
    env.cycles(20);
    for (int s = 0; s < 2; s++) request(s, k, `LK_ST_ACTIVE);
  endtask

  function void expect_mode(bit [2:0] fmt, bit [1:0] mux);
    if (!env.cfg_known || env.cfg.fail || env.cfg.fmt != fmt || env.cfg.mux != mux)
      tb_log::error(name, $sformatf("negotiated %s, the test needs fmt %s mux %0d", env.cfg.show(), fmt_name(fmt), mux));
  endfunction

  virtual task body();
    fork
      observer();
    join_none
    case (scenario)
      "l1_streaming_share":        l1_share();
      "l2_entry_exit":             l2_entry_exit();
      "l1_both_stacks":            l1_both_stacks();
      "pm_nak_unacked":            pm_nak_unacked();
      "pm_nak_crossing":           pm_nak_crossing();
      "linkreset_one_stack":       down_one_stack(`LK_ST_LINKRESET);
      "disabled_one_stack":        down_one_stack(`LK_ST_DISABLED);
      "linkreset_disabled_same_time": linkreset_disabled();
      "linkreset_both_stacks":     linkreset_both_stacks();
      "linkreset_one_side":        linkreset_one_side();
      "linkerror_over_disabled":   linkerror_over_disabled();
      "linkerror_kept_request":    linkerror_kept_request();
      "retrain_slow_stack":        retrain_slow_stack();
      "apb_reset_access":          apb_reset_access();
      "selftest_retrain_exit":     selftest_retrain_exit();
      "reset_ports":               reset_ports();
      default: tb_log::error(name, "no such link scenario");
    endcase
  endtask

  task automatic bring_up_dynamic();
    set_caps(env, 12'h3A2);
    start_reset();
    bring_up();
    expect_mode(`LK_FMT_STD, `LK_MUX_DYNAMIC);
  endtask

  // Wake one stack from L1 at the request of one side's protocol layer
  task automatic wake_l1(int k, int first);
    int n;
    int other;
    other = 1 - first;
    tb_log::note(name, $sformatf("%s protocol layer requests ACTIVE on stack %0d", side_name(first), k));
    request(first, k, `LK_ST_ACTIVE);
    n = 0;
    while (env.vif[other].flit_rx_active_req[k] !== 1'b1 && n < 5000) begin
      expect_true(env.vif[other].flit_state_sts[k] != `LK_ST_ACTIVE,
                  $sformatf("%s stack %0d Active before its protocol layer requested it", side_name(other), k));
      env.cycles(1);
      n++;
    end
    expect_true(env.vif[other].flit_rx_active_req[k] === 1'b1,
                $sformatf("%s never raised flit%0d_rx_active_req after the partner's wake request", side_name(other), k));
    tb_log::note(name, $sformatf("%s raised flit%0d_rx_active_req after %0d cycles, its protocol layer follows",
                                 side_name(other), k, n));
    env.cycles(10);
    for (int s = 0; s < 2; s++)
      expect_true(env.vif[s].flit_state_sts[k] != `LK_ST_ACTIVE,
                  $sformatf("%s stack %0d Active before the protocol layer of %s requested it", side_name(s), k,
                            side_name(other)));
    request(other, k, `LK_ST_ACTIVE);
    wait_both(k, `LK_ST_ACTIVE, 20000);
    expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active while stack 0 streamed");
  endtask

  task automatic l1_share();
    int slots0;
    int payload0;
    int beats0;
    int ready0;
    int stack1_before[2];
    bringup_and_stream(6000 * MODULES, 400);

    // Offer stack 0 a whole unit per beat, so that it can fill every slot alone
    for (int s = 0; s < 2; s++) env.proto[s][0].flits_256 = MODULES;
    for (int round = 0; round < 2; round++) begin
      env.cycles(300);
      tb_log::note(name, $sformatf("round %0d: stack 1 requests L1 on both sides while stack 0 streams", round));
      request(0, 1, `LK_ST_L1);
      request(1, 1, `LK_ST_L1);
      wait_both(1, `LK_ST_L1, 20000);
      expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active with stack 0 streaming");
      env.cycles(50);

      // Measure stack 0's share of the link slots in L1
      for (int d = 0; d < 2; d++) stack1_before[d] = env.sb[d][1].delivered;
      env.set_measure(1'b1);
      for (int d = 0; d < 2; d++) begin
        env.mon[d].m_slots = 0;
        env.mon[d].m_payload_slots = 0;
        env.mon[d].m_beats = 0;
        env.mon[d].m_ready_cycles = 0;
        env.mon[d].m_new_slots = 0;
      end
      env.cycles(2000);
      env.set_measure(1'b0);
      for (int d = 0; d < 2; d++) begin
        real share;
        real use_pct;
        tb_monitor m;
        m = env.mon[d];
        share = m.m_slots ? 100.0 * m.m_payload_slots / m.m_slots : 0.0;
        use_pct = m.m_ready_cycles ? 100.0 * m.m_beats / m.m_ready_cycles : 0.0;
        tb_log::note("measure", $sformatf("%s %s stack 1 in L1: stack 0 took %0d of %0d slots (%0.2f%%, expected 100%%), beats in %0.2f%% of ready cycles (target >= 98%%)",
                                          name, m.name, m.m_payload_slots, m.m_slots, share, use_pct));
        expect_true(m.m_slots > 1000, $sformatf("%s measured only %0d slots", m.name, m.m_slots));
        expect_true(m.m_payload_slots == m.m_slots,
                    $sformatf("%s: stack 0 missed %0d slots that the slot rules give it", m.name, m.m_slots - m.m_payload_slots));
        expect_true(use_pct >= 98.0, $sformatf("%s left the link idle, %0.2f%% of ready cycles used", m.name, use_pct));
        expect_true(env.sb[d][1].delivered == stack1_before[d], $sformatf("%s delivered stack 1 flits in L1", m.name));
      end
      if (round == 0) wake_l1(1, 1);
      else wake_l1(1, 0);
      for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 200, 100);
    end
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  task automatic bringup_and_stream(int count0, int count1);
    bring_up_dynamic();
    for (int s = 0; s < 2; s++) begin
      env.start_traffic(s, 0, count0, 100);
      env.start_traffic(s, 1, count1, 100);
    end
  endtask

  task automatic l2_entry_exit();
    int n;
    bringup_and_stream(600, 600);
    env.cycles(400);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    tb_log::note(name, $sformatf("both stacks request L2 on both sides in mid-traffic, for the edge after %0d", tb_log::cyc));
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) request(s, k, `LK_ST_L2);
    for (int k = 0; k < 2; k++) wait_both(k, `LK_ST_L2, 20000);
    wait_phy(PHY_L2, 2000);
    for (int s = 0; s < 2; s++) begin
      expect_true(!raw_req_seen[s][`LK_ST_L1], $sformatf("%s requested L1 on the raw interface on the way to L2", side_name(s)));
      expect_true(raw_req_seen[s][`LK_ST_L2], $sformatf("%s never requested L2 on the raw interface", side_name(s)));
    end
    env.cycles(300);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        expect_true(env.vif[s].flit_state_sts[k] == `LK_ST_L2,
                    $sformatf("%s stack %0d is %s in raw L2", side_name(s), k, state_name(env.vif[s].flit_state_sts[k])));
        expect_true(env.sb[s][k].exp_q.size() == 0,
                    $sformatf("%s: %0d flits outstanding in L2", env.sb[s][k].name, env.sb[s][k].exp_q.size()));
        foreach (env.sb[s][k].exp_q[i])
          tb_log::note(name, $sformatf("%s: flit #%0d taken at edge %0d not delivered before L2", env.sb[s][k].name,
                                       env.sb[s][k].exp_q[i].idx, env.sb[s][k].exp_q[i].accept_edge));
        expect_true(env.vif[s].s_flit_ready[k] !== 1'b1, $sformatf("%s flit%0d ready in L2", side_name(s), k));
      end
    tb_log::note(name, $sformatf("raw interface in L2, A sent %0d and B sent %0d stack 0 flits", env.proto[0][0].sent,
                                 env.proto[1][0].sent));

    // Wake: the protocol layers request ACTIVE and the raw interface goes through RESET
    tb_log::note(name, "protocol layers request ACTIVE");
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) request(s, k, `LK_ST_ACTIVE);
    n = 0;
    while (env.phy.state == PHY_L2 && n < 2000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.phy.state != PHY_L2, "raw interface stayed in L2 after the ACTIVE requests");
    env.wait_link_up(40000);
    expect_mode(`LK_FMT_STD, `LK_MUX_DYNAMIC);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // Both stacks to L1 in mid-traffic, so the raw interface follows, then A's stack 0 wakes the link
  task automatic l1_both_stacks();
    bringup_and_stream(600, 600);
    env.cycles(400);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    tb_log::note(name, "both stacks request L1 on both sides in mid-traffic");
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) request(s, k, `LK_ST_L1);
    for (int k = 0; k < 2; k++) wait_both(k, `LK_ST_L1, 20000);
    wait_phy(PHY_L1, 2000);
    for (int s = 0; s < 2; s++) begin
      expect_true(!raw_req_seen[s][`LK_ST_L2], $sformatf("%s requested L2 on the raw interface", side_name(s)));
      expect_true(raw_req_seen[s][`LK_ST_L1], $sformatf("%s never requested L1 on the raw interface", side_name(s)));
    end
    env.cycles(300);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        expect_true(env.vif[s].flit_state_sts[k] == `LK_ST_L1,
                    $sformatf("%s stack %0d is %s in raw L1", side_name(s), k, state_name(env.vif[s].flit_state_sts[k])));
        tb_log::note(name, $sformatf("%s: %0d flits taken and not yet delivered in L1", env.sb[s][k].name,
                                     env.sb[s][k].exp_q.size()));
      end
    wake_l1(0, 0);
    wake_l1(1, 1);
    tb_log::note(name, $sformatf("%0d retrains on the way out of L1", env.phy.retrains));
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // One L1 request of A's stack 1 that the partner refuses
  task automatic pm_nak_unacked();
    int from;
    int edge_req;
    int edge_nak;
    int units;
    int ready_high;
    bringup_and_stream(3000, 2000);
    env.cycles(400);

    // Hold B's transmitter so that A's stack 1 units stay unacknowledged
    env.chan[1].ready_mode = READY_NEVER;
    env.cycles(20);
    units = unacked_units(0, 1);
    tb_log::note(name, $sformatf("acks held back, A has %0d stack 1 units unacknowledged", units));
    expect_true(units > 0, "no stack 1 unit unacknowledged, so the case stimulus was not reached");
    from = lm_log.size();
    request(0, 1, `LK_ST_L1);
    watch_active[0] = 2'b10;
    ready_high = 0;
    for (int i = 0; i < 200; i++) begin
      env.cycles(1);
      if (i >= 2 && env.vif[0].s_flit_ready[1] === 1'b1) ready_high++;
    end
    expect_true(ready_high == 0, $sformatf("A flit1 ready high in %0d cycles after the L1 request", ready_high));
    expect_true(lm_count(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from) == 0,
                "A sent LM_REQ(L1) with stack 1 units unacknowledged");
    tb_log::note(name, $sformatf("after 200 cycles A still has %0d stack 1 units unacknowledged and has sent no L1 request",
                                 unacked_units(0, 1)));

    // Release the acks: the request goes out, and B's protocol layer wants ACTIVE
    env.chan[1].ready_mode = READY_ALWAYS;
    wait_lm(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from, 5000, edge_req);
    if (edge_req >= 0) begin
      units = unacked_units(0, 1);
      tb_log::note(name, $sformatf("A sent LM_REQ(L1) with %0d stack 1 units unacknowledged", units));
      expect_true(units == 0, $sformatf("LM_REQ(L1) sent with %0d stack 1 units unacknowledged", units));
    end
    wait_lm(1, 1, `LK_OPC_LM_PMNAK, `LK_ST_L1, from, 5000, edge_nak);
    env.cycles(60);
    expect_true(pm_nak_pulses[0][1] == 1, $sformatf("A flit1_pm_nak pulsed %0d times, expected once", pm_nak_pulses[0][1]));
    expect_true(pm_nak_pulses[1][1] == 0, "B pulsed flit1_pm_nak without a request of its own");
    if (edge_nak >= 0 && pm_nak_pulses[0][1] == 1)
      tb_log::note(name, $sformatf("A pm_nak %0d cycles after B's LM_PMNAK was sent", pm_nak_edge[0][1] - edge_nak));
    expect_true(lm_count(1, 1, `LK_OPC_LM_RSP, `LK_ST_L1, from) == 0, "B granted L1 although its protocol layer wants ACTIVE");

    // The same request is not repeated until the protocol layer changes it
    env.cycles(400);
    expect_true(lm_count(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from) == 1,
                $sformatf("A sent LM_REQ(L1) %0d times for one request", lm_count(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from)));
    watch_active[0] = 2'b00;
    request(0, 1, `LK_ST_ACTIVE);
    for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 300, 100);
    env.wait_delivered(drain_limit);
    expect_true(env.vif[0].flit_state_sts[1] == `LK_ST_ACTIVE, "A stack 1 not Active at the end");
    env.cycles(200);
  endtask

  // A asks for L1 and B for L2 on stack 1 in the same cycle, so each refuses the other
  task automatic pm_nak_crossing();
    int from;
    int edge_seen;
    bringup_and_stream(3000, 2000);
    env.cycles(400);
    from = lm_log.size();
    tb_log::note(name, "A requests L1 and B requests L2 on stack 1 in the same cycle");
    request(0, 1, `LK_ST_L1);
    request(1, 1, `LK_ST_L2);
    watch_active[0] = 2'b10;
    watch_active[1] = 2'b10;
    wait_lm(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from, 5000, edge_seen);
    wait_lm(1, 1, `LK_OPC_LM_REQ, `LK_ST_L2, from, 5000, edge_seen);
    wait_lm(0, 1, `LK_OPC_LM_PMNAK, `LK_ST_L2, from, 5000, edge_seen);
    wait_lm(1, 1, `LK_OPC_LM_PMNAK, `LK_ST_L1, from, 5000, edge_seen);
    env.cycles(60);
    for (int s = 0; s < 2; s++) begin
      expect_true(pm_nak_pulses[s][1] == 1, $sformatf("%s flit1_pm_nak pulsed %0d times, expected once", side_name(s),
                                                        pm_nak_pulses[s][1]));
      expect_true(env.vif[s].flit_state_sts[1] == `LK_ST_ACTIVE,
                  $sformatf("%s stack 1 is %s after the refusal", side_name(s), state_name(env.vif[s].flit_state_sts[1])));
      expect_true(lm_count(s, 1, `LK_OPC_LM_RSP, `LK_ST_L1, from) == 0 && lm_count(s, 1, `LK_OPC_LM_RSP, `LK_ST_L2, from) == 0,
                  $sformatf("%s granted a power state that its protocol layer did not request", side_name(s)));
    end
    env.cycles(400);
    expect_true(lm_count(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from) == 1, "A repeated its refused L1 request");
    expect_true(lm_count(1, 1, `LK_OPC_LM_REQ, `LK_ST_L2, from) == 1, "B repeated its refused L2 request");
    expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active");
    watch_active[0] = 2'b00;
    watch_active[1] = 2'b00;
    request(0, 1, `LK_ST_ACTIVE);
    request(1, 1, `LK_ST_ACTIVE);
    for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 300, 100);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // Stack 1 to LINKRESET or DISABLED and back while stack 0 streams. The acks are held back
  // around the request, so the stack has old units unacknowledged when it asks for ACTIVE again.
  task automatic down_one_stack(bit [3:0] st);
    int delivered0[2];
    int from;
    int edge_seen;
    int units;
    bringup_and_stream(4000, 3000);
    env.cycles(400);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    env.chan[1].ready_mode = READY_NEVER;
    env.cycles(20);
    units = unacked_units(0, 1);
    tb_log::note(name, $sformatf("stack 1 requests %s on both sides with %0d of A's stack 1 units unacknowledged",
                                 state_name(st), units));
    expect_true(units > 0, "no stack 1 unit unacknowledged, so the case stimulus was not reached");
    stack_down(1);
    request(0, 1, st);
    request(1, 1, st);
    wait_both(1, st, 2000);
    env.cycles(RX_DRAIN_CYCLES + 1);
    stack_restart(1);

    // A request for ACTIVE waits for the old units' acks
    from = lm_log.size();
    reactivate(1);
    for (int i = 0; i < 100; i++) begin
      env.cycles(1);
      if (lm_count(0, 1, `LK_OPC_LM_REQ, `LK_ST_ACTIVE, from) != 0) break;
    end
    units = unacked_units(0, 1);
    tb_log::note(name, $sformatf("A protocol layer requests ACTIVE again, %0d old stack 1 units still unacknowledged", units));
    expect_true(units > 0, "the old units were acknowledged while B's transmitter was held");
    expect_true(lm_count(0, 1, `LK_OPC_LM_REQ, `LK_ST_ACTIVE, from) == 0,
                "A asked for ACTIVE on stack 1 with old units unacknowledged");
    for (int s = 0; s < 2; s++) request(s, 1, st);
    env.chan[1].ready_mode = READY_ALWAYS;
    env.cycles(100);
    expect_true(env.vif[0].flit_state_sts[1] == st && env.vif[1].flit_state_sts[1] == st,
                $sformatf("stack 1 left %s", state_name(st)));
    for (int d = 0; d < 2; d++) delivered0[d] = env.sb[d][0].delivered;
    env.cycles(1000);
    for (int d = 0; d < 2; d++) begin
      tb_log::note(name, $sformatf("%s: %0d stack 0 flits delivered in 1000 cycles with stack 1 in %s", env.sb[d][0].name,
                                   env.sb[d][0].delivered - delivered0[d], state_name(st)));
      expect_true(env.sb[d][0].delivered - delivered0[d] > 500,
                  $sformatf("%s: stack 0 slowed down with stack 1 in %s", env.sb[d][0].name, state_name(st)));
    end
    for (int s = 0; s < 2; s++) begin
      expect_true(!raw_req_seen[s][`LK_ST_LINKRESET] && !raw_req_seen[s][`LK_ST_DISABLED],
                  $sformatf("%s requested a raw state change with stack 0 still Active", side_name(s)));
      expect_true(env.vif[s].flit_state_sts[0] == `LK_ST_ACTIVE, $sformatf("%s stack 0 left Active", side_name(s)));
    end
    expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active");
    tb_log::note(name, "stack 1 protocol layers return to NOP and request ACTIVE");
    from = lm_log.size();
    reactivate(1);
    wait_lm(0, 1, `LK_OPC_LM_REQ, `LK_ST_ACTIVE, from, 2000, edge_seen);
    expect_true(unacked_units(0, 1) == 0, "A asked for ACTIVE on stack 1 with old units unacknowledged");
    wait_both(1, `LK_ST_ACTIVE, 20000);
    stack_restart(1);
    for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 400, 100);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // LINKRESET on both stacks takes the raw interface to LINKRESET
  task automatic linkreset_both_stacks();
    bringup_and_stream(300, 300);
    env.wait_delivered(drain_limit);
    env.cycles(100);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    tb_log::note(name, "both stacks request LINKRESET on both sides");
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) request(s, k, `LK_ST_LINKRESET);
    wait_phy(PHY_LINKRESET, 20000);
    for (int s = 0; s < 2; s++) begin
      expect_true(raw_req_seen[s][`LK_ST_LINKRESET], $sformatf("%s never requested LINKRESET on the raw interface", side_name(s)));
      expect_true(!raw_req_seen[s][`LK_ST_DISABLED], $sformatf("%s requested DISABLED on the raw interface", side_name(s)));
    end
    for (int k = 0; k < 2; k++) wait_both(k, `LK_ST_LINKRESET, 200);
    env.cycles(100);
    tb_log::note(name, "protocol layers return to NOP and request ACTIVE");
    for (int k = 0; k < 2; k++) reactivate(k);
    env.wait_link_up(40000);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // LINKRESET asked by one side only: the partner grants it and its stack goes down too
  task automatic linkreset_one_side();
    bringup_and_stream(300, 300);
    env.wait_delivered(drain_limit);
    env.cycles(100);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    tb_log::note(name, "A's stack 1 requests LINKRESET while B's protocol layer keeps requesting ACTIVE");
    request(0, 1, `LK_ST_LINKRESET);
    wait_both(1, `LK_ST_LINKRESET, 2000);
    env.cycles(100);
    for (int s = 0; s < 2; s++) begin
      expect_true(env.vif[s].flit_state_sts[0] == `LK_ST_ACTIVE, $sformatf("%s stack 0 left Active", side_name(s)));
      expect_true(!raw_req_seen[s][`LK_ST_LINKRESET] && !raw_req_seen[s][`LK_ST_DISABLED],
                  $sformatf("%s requested a raw state change with stack 0 still Active", side_name(s)));
    end
    expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active");

    // B's request for ACTIVE, kept through the partner's LINKRESET, does not count
    tb_log::note(name, "A's protocol layer requests ACTIVE again, B's keeps its old request");
    request(0, 1, `LK_REQ_NOP);
    env.cycles(20);
    request(0, 1, `LK_ST_ACTIVE);
    for (int i = 0; i < 1000; i++) begin
      env.cycles(1);
      if (env.vif[1].flit_state_sts[1] == `LK_ST_ACTIVE) break;
    end
    expect_true(env.vif[1].flit_state_sts[1] != `LK_ST_ACTIVE,
                "B's stack 1 came back Active on a request kept through the partner's LINKRESET");
    tb_log::note(name, "B's protocol layer returns to NOP and requests ACTIVE");
    request(1, 1, `LK_REQ_NOP);
    env.cycles(20);
    request(1, 1, `LK_ST_ACTIVE);
    wait_both(1, `LK_ST_ACTIVE, 20000);
    for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // LINKRESET on stack 0 and DISABLED on stack 1 together: the raw interface goes to DISABLED
  task automatic linkreset_disabled();
    bringup_and_stream(300, 300);
    env.wait_delivered(drain_limit);
    env.cycles(100);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    tb_log::note(name, "stack 0 requests LINKRESET and stack 1 DISABLED on both sides in the same cycle");
    for (int s = 0; s < 2; s++) begin
      request(s, 0, `LK_ST_LINKRESET);
      request(s, 1, `LK_ST_DISABLED);
    end
    wait_phy(PHY_DISABLED, 20000);
    for (int s = 0; s < 2; s++) begin
      expect_true(raw_req_seen[s][`LK_ST_DISABLED], $sformatf("%s never requested DISABLED on the raw interface", side_name(s)));
      expect_true(!raw_req_seen[s][`LK_ST_LINKRESET], $sformatf("%s requested LINKRESET on the raw interface", side_name(s)));
    end
    for (int k = 0; k < 2; k++) wait_both(k, `LK_ST_DISABLED, 200);
    env.cycles(100);
    tb_log::note(name, "protocol layers return to NOP and request ACTIVE");
    for (int k = 0; k < 2; k++) reactivate(k);
    env.wait_link_up(40000);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);

    // Crossing requests on one stack: both sides get the higher state
    begin
      int from;
      int edge_seen;
      from = lm_log.size();
      tb_log::note(name, "on stack 1 A requests LINKRESET and B DISABLED in the same cycle");
      request(0, 1, `LK_ST_LINKRESET);
      request(1, 1, `LK_ST_DISABLED);
      wait_lm(1, 1, `LK_OPC_LM_RSP, `LK_ST_DISABLED, from, 5000, edge_seen);
      wait_lm(0, 1, `LK_OPC_LM_RSP, `LK_ST_DISABLED, from, 5000, edge_seen);
      wait_both(1, `LK_ST_DISABLED, 5000);
      env.cycles(100);
      expect_true(lm_count(1, 1, `LK_OPC_LM_RSP, `LK_ST_LINKRESET, from) == 0 && lm_count(0, 1, `LK_OPC_LM_RSP, `LK_ST_LINKRESET, from) == 0,
                  "a LINKRESET was granted although the other side asked for DISABLED");
      for (int s = 0; s < 2; s++)
        expect_true(env.vif[s].flit_state_sts[1] == `LK_ST_DISABLED,
                    $sformatf("%s stack 1 is %s, expected DISABLED", side_name(s), state_name(env.vif[s].flit_state_sts[1])));
      expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active with stack 0 Active");
      reactivate(1);
      wait_both(1, `LK_ST_ACTIVE, 20000);
      for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 200, 80);
      env.wait_delivered(drain_limit);
      env.cycles(200);
    end
  endtask

  // An uncorrectable PHY error while stack 0 is DISABLED and stack 1 is on its way there
  task automatic linkerror_over_disabled();
    bringup_and_stream(300, 300);
    env.wait_delivered(drain_limit);
    env.cycles(100);
    raw_req_seen[0] = '0;
    raw_req_seen[1] = '0;
    tb_log::note(name, "stack 0 requests DISABLED on both sides");
    request(0, 0, `LK_ST_DISABLED);
    request(1, 0, `LK_ST_DISABLED);
    wait_both(0, `LK_ST_DISABLED, 20000);
    expect_true(env.phy.state == PHY_ACTIVE, "raw interface left Active with stack 1 Active");
    tb_log::note(name, "stack 1 requests DISABLED on both sides and A takes an uncorrectable PHY error in the same cycle");
    request(0, 1, `LK_ST_DISABLED);
    request(1, 1, `LK_ST_DISABLED);
    env.phy.ue_pulse[0] = 1'b1;
    wait_phy(PHY_LINKERROR, 200);
    env.cycles(10);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        expect_true(env.vif[s].flit_state_sts[k] == `LK_ST_LINKERROR,
                    $sformatf("%s stack %0d is %s in raw LINKERROR", side_name(s), k, state_name(env.vif[s].flit_state_sts[k])));
    env.cycles(300);
    for (int s = 0; s < 2; s++) begin
      expect_true(!raw_req_seen[s][`LK_ST_DISABLED], $sformatf("%s requested DISABLED on the raw interface", side_name(s)));
      for (int k = 0; k < 2; k++)
        expect_true(env.vif[s].flit_state_sts[k] == `LK_ST_LINKERROR,
                    $sformatf("%s stack %0d left LINKERROR for %s", side_name(s), k, state_name(env.vif[s].flit_state_sts[k])));
    end
    expect_true(env.phy.state == PHY_LINKERROR, $sformatf("raw interface left LINKERROR for %s", env.phy.state.name()));
    log_bit_expect(0, REG_UE_LOG, `LK_UE_PHY, 1'b1, "PHY uncorrectable log");
    tb_log::note(name, "protocol layers return to NOP and request ACTIVE");
    for (int k = 0; k < 2; k++) reactivate(k);
    env.wait_link_up(40000);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // After a LinkError a kept ACTIVE request does not count, so the LinkError request stays
  task automatic linkerror_kept_request();
    int n;
    bringup_and_stream(2000, 2000);
    env.cycles(400);
    for (int k = 0; k < 2; k++) stack_down(k);
    tb_log::note(name, "uncorrectable PHY error on B in mid-traffic, protocol layers keep requesting ACTIVE");
    env.phy.ue_pulse[1] = 1'b1;
    wait_phy(PHY_LINKERROR, 200);
    env.cycles(RX_DRAIN_CYCLES + 1);
    for (int k = 0; k < 2; k++) stack_restart(k);
    n = 0;
    for (int i = 0; i < 2000; i++) begin
      env.cycles(1);
      if (env.vif[1].raw_linkerror_req !== 1'b1) n++;
    end
    tb_log::note(name, $sformatf("raw %s, B LinkError request low in %0d of 2000 cycles", env.phy.state.name(), n));
    expect_true(n == 0, "B dropped its LinkError request on a kept ACTIVE request");
    expect_true(env.phy.state == PHY_LINKERROR, $sformatf("raw interface left LINKERROR for %s", env.phy.state.name()));
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        expect_true(env.vif[s].flit_state_sts[k] == `LK_ST_LINKERROR,
                    $sformatf("%s stack %0d is %s", side_name(s), k, state_name(env.vif[s].flit_state_sts[k])));
    tb_log::note(name, "protocol layers return to NOP and request ACTIVE");
    for (int k = 0; k < 2; k++) reactivate(k);
    env.wait_link_up(40000);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask

  // Retrains in which stack 1 is held back by its link management messages while both stacks carry
  // traffic. Stack 1 must lag stack 0 into RETRAIN by SLOW_GAP_MIN cycles on each side, or the
  // case is not reached and the test fails.
  task automatic retrain_slow_stack();
    int from;
    int edge_seen;
    int n;
    bringup_and_stream(8000, 3000);
    env.cycles(400);

    // Hold stack 1's L1 answers in the sideband across a retrain
    tb_log::note(name, "retrain while both sides wait for the answer to stack 1's L1 request, held in the sideband");
    for (int d = 0; d < 2; d++) env.sbc[d].lm_hold = 2'b10;
    from = lm_log.size();
    request(0, 1, `LK_ST_L1);
    request(1, 1, `LK_ST_L1);
    wait_lm(0, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from, 5000, edge_seen);
    wait_lm(1, 1, `LK_OPC_LM_REQ, `LK_ST_L1, from, 5000, edge_seen);
    env.cycles(20);
    for (int s = 0; s < 2; s++)
      expect_true(env.vif[s].flit_state_sts[1] == `LK_ST_ACTIVE,
                  $sformatf("%s stack 1 is %s before the retrain, the case needs it Active with its answer held",
                            side_name(s), state_name(env.vif[s].flit_state_sts[1])));
    slow_window = 1'b1;
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    wait_phy(PHY_ACTIVE, 20000);
    slow_window = 1'b0;
    tb_log::note(name, $sformatf("releasing %0d and %0d held stack 1 messages", env.sbc[0].held_count(),
                                 env.sbc[1].held_count()));
    for (int d = 0; d < 2; d++) env.sbc[d].lm_hold = 2'b00;
    env.cycles(1500);
    tb_log::note(name, $sformatf("after the retrain stack 1 is %s on A and %s on B", state_name(env.vif[0].flit_state_sts[1]),
                                 state_name(env.vif[1].flit_state_sts[1])));
    request(0, 1, `LK_ST_ACTIVE);
    request(1, 1, `LK_ST_ACTIVE);
    wait_both(1, `LK_ST_ACTIVE, 20000);
    wait_both(0, `LK_ST_ACTIVE, 20000);

    // Hold stack 1's repeated ACTIVE handshake, then retrain again with stack 0 back up
    tb_log::note(name, "retrain, then a second retrain while stack 1's repeated ACTIVE handshake is held in the sideband");
    for (int d = 0; d < 2; d++) env.sbc[d].lm_hold = 2'b10;
    slow_window = 1'b1;
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    wait_phy(PHY_ACTIVE, 20000);
    slow_window = 1'b0;
    wait_both(0, `LK_ST_ACTIVE, 20000);
    env.cycles(50);
    for (int s = 0; s < 2; s++)
      expect_true(env.vif[s].flit_state_sts[1] == `LK_ST_RETRAIN,
                  $sformatf("%s stack 1 is %s with its handshake held, expected RETRAIN", side_name(s),
                            state_name(env.vif[s].flit_state_sts[1])));
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    wait_phy(PHY_ACTIVE, 20000);
    for (int d = 0; d < 2; d++) env.sbc[d].lm_hold = 2'b00;
    wait_both(1, `LK_ST_ACTIVE, 20000);
    wait_both(0, `LK_ST_ACTIVE, 20000);

    // Retrain while B's stack 1 receiver is slow to open after a LinkReset
    tb_log::note(name, "retrain while B's stack 1 receiver is slow to open after a LinkReset");
    stack_down(1);
    request(0, 1, `LK_ST_LINKRESET);
    request(1, 1, `LK_ST_LINKRESET);
    wait_both(1, `LK_ST_LINKRESET, 20000);
    env.cycles(RX_DRAIN_CYCLES + 1);
    stack_restart(1);
    env.proto[1][1].ack_delay = 800;
    reactivate(1);
    n = 0;
    while (env.vif[1].flit_rx_active_req[1] !== 1'b1 && n < 5000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.vif[1].flit_rx_active_req[1] === 1'b1, "B never asked its stack 1 receiver to open");
    env.cycles(100);
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    wait_phy(PHY_ACTIVE, 20000);
    env.proto[1][1].ack_delay = 3;
    wait_both(1, `LK_ST_ACTIVE, 20000);
    for (int s = 0; s < 2; s++) env.start_traffic(s, 1, 400, 100);
    env.wait_delivered(drain_limit);
    env.cycles(200);

    for (int s = 0; s < 2; s++) begin
      tb_log::note(name, $sformatf("%s: %0d retrains seen, exit requested in %0d cycles of raw RETRAIN",
                                   side_name(s), retrains_seen[s], exit_requests[s]));
      tb_log::note("measure", $sformatf("%s %s: stack 1 lagged stack 0 into RETRAIN by at most %0d cycles over %0d held retrains (needed %0d)",
                                        name, side_name(s), slow_gap_max[s], slow_retrains[s], SLOW_GAP_MIN));
      expect_true(slow_retrains[s] >= 2, $sformatf("%s: %0d retrains with both stacks Active at entry and stack 1 held, expected 2",
                                                   side_name(s), slow_retrains[s]));
      expect_true(slow_gap_max[s] >= SLOW_GAP_MIN,
                  $sformatf("%s: stack 1 reached RETRAIN at most %0d cycles after stack 0, so no stack was slow and the case was not reached",
                            side_name(s), slow_gap_max[s]));
    end
    expect_true(retrains_seen[0] == 4 && retrains_seen[1] == 4,
                $sformatf("%0d and %0d retrains seen, expected 4", retrains_seen[0], retrains_seen[1]));
    expect_true(exit_requests[0] > 0 && exit_requests[1] > 0, "no retrain exit request observed");
  endtask

  // Testbench self-test: a partner that requests the exit while its stack 1 is slow must be
  // reported, and its lag measured
  task automatic selftest_retrain_exit();
    env.set_partner(1, 1'b1);
    env.partner[1].fault = 12;
    observe_partner[1] = 1'b1;
    bring_up_dynamic();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 200, 50);
    env.cycles(300);
    tb_log::expect_who = name;
    slow_window = 1'b1;
    env.phy.force_retrain = 1'b1;
    env.cycles(20);
    wait_phy(PHY_ACTIVE, 2000);
    env.cycles(5);
    tb_log::expect_who = "";
    slow_window = 1'b0;
    tb_log::note(name, $sformatf("early exit requests reported %0d times, partner stack 1 lagged by %0d cycles",
                                 tb_log::expected_hits, slow_gap_max[1]));
    expect_true(early_exits > 0, "the exit check did not report the partner's early exit request");
    expect_true(slow_gap_max[1] >= SLOW_GAP_MIN, $sformatf("the partner's slow stack measured a lag of %0d cycles",
                                                           slow_gap_max[1]));
    expect_true(slow_gap_max[0] < SLOW_GAP_MIN, $sformatf("A's stacks measured a lag of %0d cycles", slow_gap_max[0]));

    // The faulty partner's stack 1 never finishes its handshake, so the traffic is dropped
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.sb[s][k].drop_outstanding("self-test end");
        env.proto[s][k].withdraw();
      end
  endtask

  // Reset of each adapter alone in mid-traffic on both stacks, three times in a row. The APB and
  // flit ports are used in the first cycle after every reset, and the sideband port in and
  // right after it.
  task automatic reset_ports();
    bringup_and_stream(3000, 3000);
    for (int r = 0; r < 2; r++) begin
      int s;
      s = r;
      env.cycles(500);
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) begin
          env.sb[a][k].lenient = 1'b1;
          expect_true(env.vif[a].flit_state_sts[k] == `LK_ST_ACTIVE,
                      $sformatf("%s stack %0d is %s before the reset, the case needs traffic", side_name(a), k,
                                state_name(env.vif[a].flit_state_sts[k])));
        end
      expect_true(env.proto[s][0].sent < env.proto[s][0].to_send && env.proto[s][1].sent < env.proto[s][1].to_send,
                  $sformatf("%s has no traffic left to offer through the reset", side_name(s)));
      for (int k = 0; k < 2; k++) env.proto[s][k].load_pct = 100;
      env.phy.link_go = 1'b0;
      reset_side_watched = s;
      for (int step = 1; step <= 3; step++) begin
        reset_with_messages(s, step % 3);
        env.cycles(30);
      end
      reset_side_watched = -1;
      for (int k = 0; k < 2; k++) begin
        tb_log::note(name, $sformatf("%s flit port %0d: beat offered at %0d edges in reset and %0d first cycles after, %0d taken",
                                     side_name(s), k, reset_offers[s][k], first_offers[s][k], reset_takes[s][k]));
        expect_true(reset_offers[s][k] >= 30 && first_offers[s][k] == 3,
                    $sformatf("%s flit port %0d was not offered a beat through every reset, so the case was not reached",
                              side_name(s), k));
      end

      // Bring the link back and continue the traffic
      env.program_side(s);
      for (int k = 0; k < 2; k++) env.proto[s][k].load_pct = 80;
      env.phy.link_go = 1'b1;
      env.wait_link_up(30000);
      expect_mode(`LK_FMT_STD, `LK_MUX_DYNAMIC);
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.sb[a][k].loss_edge_limit = tb_log::cyc;
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.start_traffic(a, k, 300, 80);
    end
    env.wait_delivered(drain_limit);
    env.cycles(200);
    for (int a = 0; a < 2; a++)
      for (int k = 0; k < 2; k++)
        tb_log::note(name, $sformatf("%s: %0d delivered, %0d lost across the resets", env.sb[a][k].name,
                                     env.sb[a][k].delivered, env.sb[a][k].lost_allowed));
  endtask

  // Reset one side for 12 cycles and read CE_LOG in the first cycle after. In step 0, bad
  // sideband messages, PAR_REQs, an ADV_CAP and random raw beats arrive while rst is high and
  // must leave no trace. The ADV_CAP, kept, would fail the next exchange, so step 0 comes last
  // before the link is brought back. In step 1 a PAR_REQ arrives in the first cycle after reset and must get no answer,
  // because the raw interface is not in RETRAIN and a request waits there for the next RETRAIN. In step 2 a message with
  // bad parity arrives in that cycle and must be logged.
  task automatic reset_with_messages(int s, int step);
    int start;
    int first;
    int naks_before;
    int acks_before;
    tb_apb_op op;
    bit [31:0] value;
    bit [31:0] expected;
    sbmsg_t par_req;
    start = tb_log::cyc;
    first = start + 13;
    naks_before = env.sbmon.par_nak_seen[s];
    acks_before = env.sbmon.par_ack_seen[s];
    par_req = sb_encode(`LK_OPC_PAR_REQ, 1'b0, 56'h1);
    tb_log::note(name, $sformatf("resetting %s alone for edges %0d to %0d, %s", side_name(s), start + 1, first - 1,
                                 (step == 0) ? "with sideband messages and raw beats during the reset" :
                                 (step == 1) ? "with a PAR_REQ in the first cycle after" :
                                               "with a bad sideband message in the first cycle after"));
    env.reset_side(s, 12);
    case (step)
      0: begin
        env.sbc[1 - s].inject_msg[start + 1] = par_req;
        env.sbc[1 - s].inject_msg[start + 3] = sb_encode(`LK_OPC_LM_REQ, 1'b0, 56'h1) ^ 64'h1;
        env.sbc[1 - s].inject_msg[start + 6] = sb_encode(6'h3F, 1'b0, 56'h0);
        env.sbc[1 - s].inject_msg[first - 2] = par_req;
        env.sbc[1 - s].inject_msg[first - 1] = sb_encode(`LK_OPC_ADV_CAP, 1'b0, (s == SIDE_A) ? 56'h000101 : 56'h400101);
        for (int e = start + 1; e < first; e++) env.chan[1 - s].inject_beat[e] = random_beat();
      end
      1: env.sbc[1 - s].inject_msg[first] = par_req;
      default: env.sbc[1 - s].inject_msg[first] = sb_encode(`LK_OPC_LM_REQ, 1'b1, 56'h1) ^ 64'h4;
    endcase
    op = env.apb[s].post(1'b0, REG_CE_LOG, 0, 0);
    env.apb[s].wait_op(op);
    expect_true(env.first_after_reset[s] == first,
                $sformatf("reset ended before edge %0d, the test planned %0d", env.first_after_reset[s], first));
    expect_true(op.issue_edge == first,
                $sformatf("CE_LOG read started at edge %0d, the first edge after reset is %0d", op.issue_edge, first));
    expect_true(op.rdata == 32'h0 && !op.slverr,
                $sformatf("CE_LOG read in the first cycle after reset gave %h slverr %0d, the reset value is 0",
                          op.rdata, op.slverr));
    env.cycles(40);
    env.apb[s].read(REG_CE_LOG, value);
    expected = (step == 2) ? (32'h1 << `LK_CE_SB) : 32'h0;
    tb_log::note(name, $sformatf("%s: CE_LOG %h in the first cycle after reset, %h 40 cycles later (expected %h), %0d PAR_NAK sent",
                                 side_name(s), op.rdata, value, expected, env.sbmon.par_nak_seen[s] - naks_before));
    expect_true(value == expected, $sformatf("%s CE_LOG reads %h after the reset, expected %h", side_name(s), value,
                                             expected));
    expect_true(env.sbmon.par_nak_seen[s] - naks_before == 0 && env.sbmon.par_ack_seen[s] == acks_before,
                $sformatf("%s sent %0d PAR_NAK and %0d PAR_ACK after the reset outside RETRAIN, expected none",
                          side_name(s), env.sbmon.par_nak_seen[s] - naks_before,
                          env.sbmon.par_ack_seen[s] - acks_before));
    if (value != 0) env.apb[s].write(REG_CE_LOG, value);
  endtask

  // APB accesses around resets of one adapter, the other side running
  task automatic apb_reset_access();
    tb_apb_op op;
    tb_apb_op wr;
    int waited;
    bringup_and_stream(3000, 1000);
    for (int r = 0; r < 2; r++) begin
      int s;
      s = r;
      env.cycles(500);
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.sb[a][k].lenient = 1'b1;
      env.apb[s].write(REG_REPLAY, 32'h0000_0055);
      env.phy.link_go = 1'b0;
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) request(a, k, `LK_REQ_NOP);
      tb_log::note(name, $sformatf("resetting %s alone in mid-traffic", side_name(s)));
      env.reset_side(s, 12);
      env.cycles(3);
      expect_true(env.vif[s].rst === 1'b1, "reset not applied");

      // An access during reset waits and reads the reset value
      env.apb[s].start_in_reset = 1'b1;
      op = env.apb[s].post(1'b0, REG_REPLAY, 0, 0);
      env.apb[s].wait_op(op);
      env.apb[s].start_in_reset = 1'b0;
      waited = env.apb[s].reset_wait_cycles;
      tb_log::note(name, $sformatf("%s: read issued at edge %0d in reset, waited %0d cycles with pready low, done at edge %0d (reset ended before edge %0d)",
                                   side_name(s), op.issue_edge, waited, op.done_edge, env.first_after_reset[s]));
      expect_true(op.done_edge >= env.first_after_reset[s], "access completed while rst was high");
      expect_true(waited > 0, "no access cycle was seen during reset, so the case stimulus was not reached");
      expect_true(op.rdata == 32'h0000_0100 && !op.slverr,
                  $sformatf("REPLAY read through reset gave %h slverr %0d, reset value 100", op.rdata, op.slverr));

      // An access whose setup phase is the first cycle after reset
      env.reset_side(s, 8);
      env.cycles(2);
      wr = env.apb[s].post(1'b1, REG_CE_IRQ_EN, 32'h0000_0041, 4'hF);
      op = env.apb[s].post(1'b0, REG_CE_IRQ_EN, 0, 0);
      env.apb[s].wait_op(op);
      expect_true(wr.issue_edge == env.first_after_reset[s],
                  $sformatf("write started at edge %0d, first edge after reset is %0d", wr.issue_edge, env.first_after_reset[s]));
      expect_true(wr.done_edge == wr.issue_edge + 1 && !wr.slverr,
                  $sformatf("write in the first cycle after reset took %0d cycles, slverr %0d", wr.done_edge - wr.issue_edge, wr.slverr));
      expect_true(op.rdata == 32'h0000_0041 && !op.slverr, $sformatf("CE_IRQ_EN reads %h after the write", op.rdata));
      tb_log::note(name, $sformatf("%s: write in the first cycle after reset (edge %0d) done at edge %0d, read back %h",
                                   side_name(s), wr.issue_edge, wr.done_edge, op.rdata));
      env.apb[s].write(REG_CE_IRQ_EN, 32'h0);

      // Bring the link back and continue the traffic
      env.program_side(s);
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) request(a, k, `LK_ST_ACTIVE);
      env.phy.link_go = 1'b1;
      env.wait_link_up(30000);
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.sb[a][k].loss_edge_limit = tb_log::cyc;
      for (int a = 0; a < 2; a++)
        for (int k = 0; k < 2; k++) env.start_traffic(a, k, 300, 80);
    end
    env.wait_delivered(drain_limit);
    env.cycles(200);
  endtask
endclass

// Retimer partner on B returning credits in large steps
class test_retimer_link extends test_traffic;
  bit retrain_drain;
  bit fmt_68b;

  int channel_latency = 4;

  function new(tb_env env, string name, bit retrain_drain, bit fmt_68b);
    super.new(env, name);
    this.retrain_drain = retrain_drain;
    this.fmt_68b = fmt_68b;
  endfunction

  // Send a burst that needs every credit the sender holds and time it on the wire
  // The sender holds the advertised credits and those returned since Active entry, less every
  // unit that has started to leave. A fill NOP is charged whole although its tail may wait in the
  // transmitter, and this partner frees the bytes of a group only once the whole group is in, so
  // up to a unit and a credit can be held outside the partner's returns at rest. The burst is
  // therefore sized from the stream and the partner's count, keeping one unit for the fill NOP
  // behind the last unit of the burst.
  task automatic full_credit_burst(tb_partner p);
    int units;
    int first;
    int last;
    int seen;
    int n;
    int start_units;
    int unit_chunks;
    int limit;
    longint charged_bytes;
    longint held_chunks;
    tb_monitor mon;
    mon = env.mon[0];
    unit_chunks = (fmt_68b ? `LK_68B_GROUP_BYTES : 256) / 16;

    // Wait for the partner's last return to reach the sender
    n = 0;
    while ((p.rt_reported != p.rt_returned || p.rt_pending != 0) && n < 2000) begin
      env.cycles(1);
      n++;
    end
    if (p.rt_reported != p.rt_returned || p.rt_pending != 0) begin
      tb_log::error(name, $sformatf("partner still holds %0d unreported and %0d pending credits",
                                    p.rt_returned - p.rt_reported, p.rt_pending));
      return;
    end
    env.cycles(channel_latency + 32);

    // Size the burst from what the sender must hold
    charged_bytes = mon.data_count + ((mon.ub_len != 0) ? (mon.unit_len - mon.ub_len) : 0);
    held_chunks = longint'(p.credits) * 16 + longint'(p.rt_returned) * 16 - MODULES * charged_bytes / 16;
    units = int'(held_chunks / (unit_chunks * MODULES)) - 1;
    tb_log::note(name, $sformatf("sender must hold %0d chunks: %0d credits, %0d returned, %0d data bytes charged (%0d of a unit waiting)",
                                 held_chunks, p.credits, p.rt_returned, charged_bytes,
                                 (mon.ub_len != 0) ? (mon.unit_len - mon.ub_len) : 0));
    if (units < int'(p.credits) / MODULES - 4) begin
      tb_log::error(name, $sformatf("the sender holds only %0d chunks at rest, so the burst case was not reached", held_chunks));
      return;
    end

    // Allow two cycles beyond the beats that the burst fills
    limit = (units * unit_chunks + 15) / 16 + 2;
    start_units = env.mon[0].new_units;
    env.proto[0][0].lanes_68b = LANES;
    env.proto[0][0].flits_256 = MODULES;
    env.start_traffic(0, 0, (fmt_68b ? units * 4 : units) * MODULES, 100);
    first = -1;
    last = -1;
    n = 0;
    while (env.mon[0].new_units - start_units < units && n < 5000) begin
      env.cycles(1);
      n++;
      seen = env.mon[0].new_units - start_units;
      if (seen > 0 && first < 0) first = tb_log::cyc;
      if (seen == units) last = tb_log::cyc;
    end
    if (last < 0) begin
      tb_log::error(name, $sformatf("burst of %0d units did not finish, %0d sent", units, env.mon[0].new_units - start_units));
      return;
    end
    tb_log::note("measure", $sformatf("%s burst of %0d units on the credits held at rest: %0d cycles from first to last (limit %0d)",
                                      name, units, last - first + 1, limit));
    expect_true(last - first + 1 <= limit,
                $sformatf("burst of %0d units took %0d cycles, so the sender holds fewer credits than the partner returned",
                          units, last - first + 1));
  endtask

  virtual task body();
    tb_partner p;
    int fill_at_retrain;
    int traffic_start;
    int traffic_end;
    int units_before;
    int sent_units;
    real rate;
    real limit;
    env.set_partner(1, 1'b1);
    p = env.partner[1];
    p.retimer = 1'b1;
    p.credits = 16;
    p.drain_period = retrain_drain ? 6 : 2;
    p.exact_credits = 1'b1;
    p.credit_nop_first = 1'b1;
    p.credit_step = retrain_drain ? 4 : 8;
    p.retrain_drain = retrain_drain;
    if (fmt_68b) set_caps(env, 12'h130);

    // A short channel keeps most of the sender's credits in the retimer buffer
    env.chan[0].latency = channel_latency;
    env.chan[1].latency = channel_latency;
    start_reset();
    bring_up();
    if (env.cfg.fmt != (fmt_68b ? `LK_FMT_68B : `LK_FMT_STD) || !env.cfg.retry)
      tb_log::error(name, $sformatf("negotiated %s, the test needs %s with retry", env.cfg.show(), fmt_68b ? "68B" : "STD"));
    env.proto[0][0].lanes_68b = 0;
    env.start_traffic(0, 0, fmt_68b ? 4000 : 1500, 100);
    env.start_traffic(1, 0, 300, 40);
    fill_at_retrain = 0;
    traffic_start = tb_log::cyc;
    units_before = env.mon[0].new_units;
    if (retrain_drain) begin
      for (int r = 0; r < 2; r++) begin
        env.cycles(500);
        tb_log::note(name, $sformatf("retrain with %0d credits in the retimer buffer, %0d returned so far", p.rt_fill,
                                     p.rt_returned));
        if (p.rt_fill > fill_at_retrain) fill_at_retrain = p.rt_fill;
        env.phy.force_retrain = 1'b1;
        env.cycles(20);
        env.wait_link_up(20000);
      end
      if (channel_latency < 8)
        expect_true(fill_at_retrain >= 8, $sformatf("at most %0d credits in the buffer at a retrain, fewer than 8", fill_at_retrain));
    end
    env.wait_delivered(drain_limit);
    traffic_end = tb_log::cyc;
    sent_units = env.mon[0].new_units - units_before;
    env.cycles(600);
    tb_log::note("measure", $sformatf("%s: retimer received %0d.%02d credits of stream, returned %0d, peak fill %0d of %0d, largest step between headers %0d, %0d steps of 8 or more, %0d beats lost in flight",
                                      name, p.rt_chunks_total / 16, (p.rt_chunks_total % 16) * 100 / 16, p.rt_returned,
                                      p.rt_max_fill, p.credits, p.rt_max_step, p.rt_big_returns, env.chan[0].lost));
    // A retrain restarts the credits, so the drain case shows its returns through the reload and
    // the full-credit burst below, not as a large step between headers
    // Two modules share every return, so a step of 8 credits shows as 4 on each module
    if (channel_latency < 8 && !retrain_drain)
      expect_true(p.rt_max_step >= 8 / MODULES,
                  $sformatf("largest return between two headers of a module was %0d credits, so the case stimulus was not reached",
                            p.rt_max_step));
    else if (channel_latency >= 8)
      expect_true(env.chan[0].lost > 0, "no beat lost in flight at a retrain, so the case stimulus was not reached");
    rate = real'(sent_units) / (traffic_end - traffic_start);
    limit = (fmt_68b ? 16.0 / 17.0 : 1.0) / (p.drain_period * MODULES);
    tb_log::note("measure", $sformatf("%s: %0d units in %0d cycles, %0.3f per cycle against a retimer drain of %0.3f credits' worth",
                                      name, sent_units, traffic_end - traffic_start, rate, limit));
    expect_true(rate <= limit * 1.05, "the sender outran the retimer's drain rate");
    full_credit_burst(p);
    env.wait_delivered(drain_limit);
    env.cycles(100);
  endtask
endclass

// Testbench self-test: a partner whose stack stays Active through a retrain must be reported
class test_active_selftest extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.set_partner(1, 1'b1);
    env.partner[1].fault = 8;
    start_reset();
    bring_up();
    env.start_traffic(0, 0, 200, 50);
    env.start_traffic(1, 0, 200, 50);
    env.cycles(300);
    tb_log::expect_who = "proto B";
    env.phy.force_retrain = 1'b1;
    env.cycles(200);
    tb_log::expect_who = "";
    tb_log::note(name, $sformatf("partner status kept Active in the retrain reported %0d times", tb_log::expected_hits));
    expect_true(tb_log::expected_hits > 0, "the Active invariant did not report a stack Active in raw RETRAIN");

    // Stop offering, let the flits in flight arrive, then drop what the faulty partner never
    // finishes, so that the end-of-test register reads see no delivery after the drop
    for (int s = 0; s < 2; s++) for (int k = 0; k < 2; k++) env.proto[s][k].withdraw();
    env.cycles(200);
    for (int s = 0; s < 2; s++) for (int k = 0; k < 2; k++) env.sb[s][k].drop_outstanding("self-test end");
  endtask
endclass

// B is the DP, or both sides stream, and B advertises while A's raw interface still shows RESET,
// so A keeps B's word. B is then reset, comes back with other capabilities, and A shows ACTIVE in
// the cycle after B does, before B's new ADV_CAP reaches it. The first exchange after B's return
// must resolve on B's new word, and neither side may log a failure or request LINKERROR in
// between. With lose_restart the first CAP_RESTART that B sends after its reset is corrupted, so
// only the second one drops the kept word.
class test_cap_fast_reset extends tb_test;
  bit         streaming;
  bit         lose_restart;
  bit [11:0]  cap_a = 12'h3FE;
  bit [11:0]  cap_old = 12'h3FE;
  bit [11:0]  cap_new = 12'h122;
  bit         armed;
  bit         kept_seen;
  capword_t  kept_word;
  int         linkerror_req_cycles[2];
  int         linkerror_cycles;
  bit         b_returned;
  int         b_restart_edge = -1;
  int         b_adv_edge = -1;
  int         b_restarts;

  function new(tb_env env, string name, bit streaming, bit lose_restart);
    super.new(env, name);
    this.streaming = streaming;
    this.lose_restart = lose_restart;
  endfunction

  // Watch A's sideband input while A shows RESET, and every LINKERROR request
  task automatic watch();
    forever begin
      @(negedge env.vif[0].clk);
      #2;
      if (armed && env.vif[0].s_sb_valid === 1'b1 && env.vif[0].s_sb_data[`LK_SB_OPC] == `LK_OPC_ADV_CAP &&
          env.vif[0].raw_state_sts == `LK_ST_RESET) begin
        kept_seen = 1'b1;
        kept_word = env.vif[0].s_sb_data[`LK_SB_PAYLOAD];
        tb_log::note(name, $sformatf("A receives ADV_CAP %h while its raw interface shows RESET", kept_word));
      end
      for (int s = 0; s < 2; s++)
        if (!env.vif[s].rst && env.vif[s].raw_linkerror_req === 1'b1) linkerror_req_cycles[s]++;
      if (env.phy.state == PHY_LINKERROR) linkerror_cycles++;
      if (b_returned && env.sbc[1].obs_valid) begin
        if (env.sbc[1].obs_msg[`LK_SB_OPC] == `LK_OPC_CAP_RESTART && b_restart_edge < 0) b_restart_edge = tb_log::cyc;
        if (env.sbc[1].obs_msg[`LK_SB_OPC] == `LK_OPC_CAP_RESTART && b_adv_edge < 0) b_restarts++;
        if (env.sbc[1].obs_msg[`LK_SB_OPC] == `LK_OPC_ADV_CAP && b_adv_edge < 0) b_adv_edge = tb_log::cyc;
      end
    end
  endtask

  task automatic wait_b_active(int limit);
    int n;
    n = 0;
    while (env.vif[1].raw_state_sts != `LK_ST_ACTIVE && n < limit) begin
      env.cycles(1);
      n++;
    end
    expect_true(n < limit, "B's raw interface never showed ACTIVE");
  endtask

  virtual task body();
    capword_t word_a;
    tb_link_cfg res_old;
    tb_link_cfg res_new;
    int reset_tick;
    int return_tick;
    int resets;
    int n;

    // A is the UP and keeps showing RESET, B is the DP
    env.scfg[0].dp = 1'b0;
    env.scfg[1].dp = 1'b1;
    env.scfg[0].streaming = streaming;
    env.scfg[1].streaming = streaming;
    env.scfg[0].cap_en = cap_a;
    env.scfg[1].cap_en = cap_old;
    word_a = tb_capref::local_word(cap_a, 1'b0, streaming, 1'b1);
    res_old = tb_capref::resolve(word_a, tb_capref::local_word(cap_old, 1'b1, streaming, 1'b1));
    res_new = tb_capref::resolve(word_a, tb_capref::local_word(cap_new, 1'b1, streaming, 1'b1));
    tb_log::note(name, $sformatf("old word resolves to %s, new word to %s", res_old.show(), res_new.show()));
    expect_true(res_old.fmt != res_new.fmt && res_old.mux != res_new.mux && !res_new.fail,
                "the two words of B resolve alike, so the test could not tell them apart");
    fork
      watch();
    join_none
    env.phy.hold_reset[0] = 1'b1;
    start_reset();
    armed = 1'b1;
    env.configure();
    wait_b_active(5000);
    n = 0;
    while (!kept_seen && n < 2000) begin
      env.cycles(1);
      n++;
    end
    expect_true(kept_seen, "B's ADV_CAP never reached A while A showed RESET, so the case was not reached");
    expect_true(kept_word == tb_capref::local_word(cap_old, 1'b1, streaming, 1'b1),
                $sformatf("A kept %h, B's first word is %h", kept_word,
                          tb_capref::local_word(cap_old, 1'b1, streaming, 1'b1)));
    armed = 1'b0;

    // Reset B and give it the new capabilities
    env.cycles(20);
    tb_log::note(name, $sformatf("resetting B, which returns with CAP_EN %h", cap_new));
    reset_tick = env.ticks;
    env.phy.link_go = 1'b0;
    if (lose_restart) begin
      env.sbc[1].corrupt_opc = `LK_OPC_CAP_RESTART;
      env.sbc[1].corrupt_opc_en = 1'b1;
      env.sbc[1].corrupt_bit = 20;
    end
    env.reset_side(1, 8);
    b_returned = 1'b1;
    env.cycles(12);
    env.scfg[1].cap_en = cap_new;
    env.sbmon.expect_word[1] = tb_capref::local_word(cap_new, 1'b1, streaming, 1'b1);
    env.program_side(1);
    env.cycles($urandom_range(600));
    env.phy.link_go = 1'b1;
    wait_b_active(5000);
    return_tick = env.ticks;
    resets = env.phy.resets;
    env.phy.hold_reset[0] = 1'b0;
    env.cycles(1);
    tb_log::note(name, $sformatf("B shows ACTIVE %0d ticks after its reset, A one cycle later",
                                 return_tick - reset_tick));
    expect_true(return_tick - reset_tick < 500, $sformatf("B took %0d ticks to return, the case needs a few hundred",
                                                          return_tick - reset_tick));
    expect_true(env.vif[0].raw_state_sts == `LK_ST_ACTIVE, "A does not show ACTIVE after its hold");

    // The first exchange resolves on the new word
    env.wait_link_up(40000);
    expect_true(env.phy.resets == resets,
                $sformatf("the raw interface went through RESET %0d times before the link came up",
                          env.phy.resets - resets));
    if (!env.cfg_known || env.cfg.fail || env.cfg.fmt != res_new.fmt || env.cfg.mux != res_new.mux ||
        env.cfg.stack_en != res_new.stack_en)
      tb_log::error(name, $sformatf("negotiated %s, B's new word gives %s", env.cfg.show(), res_new.show()));
    env.check_result();
    for (int s = 0; s < 2; s++) begin
      bit [31:0] data;
      env.apb[s].read(REG_UE_LOG, data);
      expect_true(data == 0, $sformatf("%s UE_LOG reads %h", side_name(s), data));
      expect_true(linkerror_req_cycles[s] == 0, $sformatf("%s requested LINKERROR in %0d cycles", side_name(s),
                                                          linkerror_req_cycles[s]));
    end
    expect_true(linkerror_cycles == 0,
                $sformatf("the raw interface was in LINKERROR for %0d cycles", linkerror_cycles));
    tb_log::note(name, $sformatf("B sent CAP_RESTART at edge %0d and ADV_CAP at edge %0d after its reset",
                                 b_restart_edge, b_adv_edge));
    expect_true(b_restart_edge >= 0 && b_restart_edge < b_adv_edge,
                "B did not send CAP_RESTART after its reset and ahead of its new ADV_CAP");
    expect_true(b_restarts == 2, $sformatf("B sent %0d CAP_RESTART after its reset and ahead of its new ADV_CAP, expected 2",
                                           b_restarts));
    if (lose_restart) begin
      expect_true(env.sbc[1].corrupted == 1, $sformatf("%0d of B's messages corrupted, the case needs its first CAP_RESTART",
                                                       env.sbc[1].corrupted));
      log_bit_expect(0, REG_CE_LOG, `LK_CE_SB, 1'b1, "sideband error log for the lost CAP_RESTART");
    end else begin
      log_bit_expect(0, REG_CE_LOG, `LK_CE_SB, 1'b0, "sideband error log");
    end

    // Traffic in the new configuration
    env.start_traffic(0, 0, 300, 60);
    env.start_traffic(1, 0, 300, 60);
    env.wait_delivered(30000);
    env.cycles(200);
  endtask
endclass

// Build a link management test by name, or return null
function automatic tb_test make_link_test(tb_env env, string name);
  case (name)
    "l1_streaming_share", "l1_both_stacks", "l2_entry_exit", "pm_nak_unacked", "pm_nak_crossing", "linkreset_one_stack",
    "disabled_one_stack", "linkreset_disabled_same_time", "linkerror_over_disabled", "retrain_slow_stack",
    "linkerror_kept_request", "selftest_retrain_exit", "reset_ports", "linkreset_both_stacks", "linkreset_one_side",
    "apb_reset_access": begin
      test_link t;
      t = new(env, name);
      t.drain_limit = 100000;
      return t;
    end
    "retimer_credit_steps", "retimer_credit_steps_68b", "retimer_retrain_drain", "retimer_retrain_drain_68b",
    "retimer_retrain_in_flight": begin
      test_retimer_link t;
      t = new(env, name, name.substr(0, 14) == "retimer_retrain", name.substr(name.len() - 3, name.len() - 1) == "68b");
      t.drain_limit = 100000;
      if (name == "retimer_retrain_in_flight") t.channel_latency = 24;
      return t;
    end
    "cap_partner_fast_reset", "cap_partner_fast_reset_streaming", "cap_partner_lost_restart",
    "cap_partner_lost_restart_streaming": begin
      test_cap_fast_reset t;
      t = new(env, name, name.substr(name.len() - 9, name.len() - 1) == "streaming",
              name.substr(0, 15) == "cap_partner_lost");
      return t;
    end
    "selftest_active_invariant": begin
      test_active_selftest t;
      t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction
