// Power entry tests

// Cycles allowed from the arrival of LM_RSP to the stack status of the requester showing the
// power state. The specification gives no figure, so this only bounds a pipeline.
localparam int PM_ENTRY_CYCLES = 64;

// Cycles without a link management message, a layer change or a raw state change after which
// both sides of a stack count as quiescent
localparam int PM_QUIET_CYCLES = 1500;

// One power entry against the scripted partner on B, or random layer requests on two adapters
class test_power extends test_link;
  int       linkerror_edge = -1;
  int       error_req_edge[2];
  int       last_change;          // edge of the last layer request change, raw state change or LM message
  int       last_lm_count;
  phy_state_e last_raw;
  bit [3:0] last_status[2][2];
  bit [3:0] last_raw_req[2];
  int       resets_seen;
  int       asked_edge[2][2][16];  // last edge at which each layer requested each state
  bit [3:0] refused[2][2];         // power state refused to the side while its layer keeps asking it
  bit [3:0] last_request[2][2];    // state of the side's last LM_REQ
  int       rule_errors;
  int       last_reset_edge = -1;
  bit [1:0] rx_req_seen[2];
  int       follow_due[2][2];     // edge at which the layer follows a wake, -1 for none
  bit       follow_on;
  bit       react_on;             // layers change their request right after a power answer
  int       react_due[2][2];
  bit [3:0] react_state[2][2];
  int       reacts;
  int       follows;
  int       quiet_checks;
  int       state_seen[2][16];    // stack states met at the quiescent checks, by side and code
  int       rounds = 10;
  bit       power_round;
  int       l1_entries;
  int       l2_entries;
  phy_state_e raw_noted;

  function new(tb_env env, string name);
    super.new(env, name);
    error_req_edge = '{-1, -1};
    follow_due = '{'{-1, -1}, '{-1, -1}};
    react_due = '{'{-1, -1}, '{-1, -1}};
  endfunction

  // Note LinkError, raw state changes and link management messages for the quiescence rule
  task automatic watch();
    forever begin
      @(negedge env.vif[0].clk);
      #3;
      if (env.phy.state == PHY_LINKERROR && linkerror_edge < 0) begin
        linkerror_edge = tb_log::cyc;
        tb_log::note(name, $sformatf("raw interface in LINKERROR at edge %0d", tb_log::cyc));
      end
      for (int s = 0; s < 2; s++)
        if (!env.use_partner[s] && !env.vif[s].rst && env.vif[s].raw_linkerror_req === 1'b1 && error_req_edge[s] < 0) begin
          error_req_edge[s] = tb_log::cyc;
          tb_log::note(name, $sformatf("%s raises raw_linkerror_req at edge %0d (stacks %s/%s)", side_name(s), tb_log::cyc,
                                       state_name(env.vif[s].flit_state_sts[0]), state_name(env.vif[s].flit_state_sts[1])));
        end
      for (int s = 0; s < 2; s++)
        for (int k = 0; k < 2; k++)
          if (status(s, k) != last_status[s][k]) begin
            tb_log::info(name, $sformatf("%s stack %0d %s -> %s (raw %s, ready %b)", side_name(s), k,
                                         state_name(last_status[s][k]), state_name(status(s, k)),
                                         state_name(env.vif[s].raw_state_sts), env.vif[s].s_flit_ready[k]));
            last_status[s][k] = status(s, k);
          end
      for (int s = 0; s < 2; s++)
        if (env.vif[s].raw_state_req != last_raw_req[s]) begin
          tb_log::info(name, $sformatf("%s raw_state_req %s -> %s (stacks %s/%s)", side_name(s), state_name(last_raw_req[s]),
                                       state_name(env.vif[s].raw_state_req), state_name(status(s, 0)), state_name(status(s, 1))));
          last_raw_req[s] = env.vif[s].raw_state_req;
        end
      check_rules(last_lm_count);
      if (react_on) react(last_lm_count);
      if (env.phy.resets != resets_seen) last_reset_edge = tb_log::cyc;
      resets_seen = env.phy.resets;
      if (env.phy.state != last_raw || lm_log.size() != last_lm_count) last_change = tb_log::cyc;
      last_raw = env.phy.state;
      last_lm_count = lm_log.size();
      if (follow_on) follow_wakes();
    end
  endtask

  // A protocol layer whose stack is down follows the partner's wake: when its receiver is asked
  // to open, it requests ACTIVE a few cycles later
  function void follow_wakes();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        bit rx_req;
        rx_req = (env.vif[s].flit_rx_active_req[k] === 1'b1);
        if (rx_req && !rx_req_seen[s][k] && env.vif[s].flit_state_sts[k] inside {`LK_ST_L1, `LK_ST_L2, `LK_ST_RESET} &&
            env.proto[s][k].want_state != `LK_ST_ACTIVE && follow_due[s][k] < 0)
          follow_due[s][k] = tb_log::cyc + $urandom_range(3, 30);
        rx_req_seen[s][k] = rx_req;
        if (follow_due[s][k] >= 0 && tb_log::cyc >= follow_due[s][k]) begin
          follow_due[s][k] = -1;
          if (env.proto[s][k].want_state != `LK_ST_ACTIVE) begin
            tb_log::note(name, $sformatf("%s stack %0d protocol layer follows the wake and requests ACTIVE", side_name(s), k));
            change(s, k, `LK_ST_ACTIVE);
            follows++;
          end
        end
      end
  endfunction

  // Answers and repeated requests against the layer requests: LM_RSP(Lx) only while the layer
  // asks Lx, and no LM_REQ(Lx) after a PM-NAK until the layer's request changes or the stack
  // leaves ACTIVE. The answer may wait a few cycles in the sideband queue, so a request held up
  // to 32 cycles before counts.
  function void check_rules(int from);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        bit [3:0] want;
        want = env.proto[s][k].want_state;
        asked_edge[s][k][want] = tb_log::cyc;
        if (want != refused[s][k] || status(s, k) != `LK_ST_ACTIVE) refused[s][k] = `LK_REQ_NOP;
        if (env.vif[s].flit_pm_nak[k] === 1'b1 && last_request[s][k] inside {`LK_ST_L1, `LK_ST_L2} &&
            want == last_request[s][k])
          refused[s][k] = last_request[s][k];
      end
    for (int i = from; i < lm_log.size(); i++) begin
      tb_lm_rec rec;
      rec = lm_log[i];
      if (!(rec.state inside {`LK_ST_L1, `LK_ST_L2})) continue;
      if (rec.opc == `LK_OPC_LM_REQ) begin
        if (refused[rec.side][rec.stack_id] == rec.state) begin
          rule_errors++;
          tb_log::error(name, $sformatf("%s sent LM_REQ(%s) on stack %0d after a PM-NAK of that state, its layer's request unchanged",
                                        side_name(rec.side), state_name(rec.state), rec.stack_id));
        end
        last_request[rec.side][rec.stack_id] = rec.state;
      end
      if (rec.opc == `LK_OPC_LM_RSP && asked_edge[rec.side][rec.stack_id][rec.state] < tb_log::cyc - 32) begin
        rule_errors++;
        tb_log::error(name, $sformatf("%s answered LM_RSP(%s) on stack %0d with its layer requesting %s, and %s last at edge %0d",
                                      side_name(rec.side), state_name(rec.state), rec.stack_id,
                                      state_name(env.proto[rec.side][rec.stack_id].want_state), state_name(rec.state),
                                      asked_edge[rec.side][rec.stack_id][rec.state]));
      end
    end
  endfunction

  // After an L1 or L2 answer, move the layer of the answering side within 40 cycles, or of the
  // requesting side within 80, so that changes meet an own request that is still to leave and a
  // request that stands
  function void react(int from);
    for (int i = from; i < lm_log.size(); i++) begin
      tb_lm_rec rec;
      int pick;
      int s;
      rec = lm_log[i];
      if (!(rec.opc inside {`LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK}) || !(rec.state inside {`LK_ST_L1, `LK_ST_L2})) continue;
      pick = $urandom_range(99);
      if (rec.opc == `LK_OPC_LM_RSP ? pick >= 65 : pick >= 30) continue;
      s = (rec.opc == `LK_OPC_LM_RSP ? pick < 50 : pick < 15) ? rec.side : 1 - rec.side;
      if (react_due[s][rec.stack_id] >= 0) continue;
      react_due[s][rec.stack_id] = tb_log::cyc + ((s == rec.side) ? $urandom_range(0, 40) : $urandom_range(0, 80));
      react_state[s][rec.stack_id] = ($urandom_range(99) < (power_round ? 30 : 70)) ? `LK_ST_ACTIVE :
                                     (rec.state == `LK_ST_L1) ? `LK_ST_L2 : `LK_ST_L1;
    end
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++)
        if (react_due[s][k] >= 0 && tb_log::cyc >= react_due[s][k]) begin
          react_due[s][k] = -1;
          if (env.proto[s][k].want_state == react_state[s][k]) continue;
          tb_log::note(name, $sformatf("%s stack %0d requests %s right after a power answer (stacks A %s/%s, B %s/%s)",
                                       side_name(s), k, state_name(react_state[s][k]), state_name(status(0, 0)),
                                       state_name(status(0, 1)), state_name(status(1, 0)), state_name(status(1, 1))));
          change(s, k, react_state[s][k]);
          reacts++;
        end
  endfunction

  function void change(int s, int k, bit [3:0] st);
    if (env.proto[s][k].want_state == st) return;
    request(s, k, st);
    last_change = tb_log::cyc;
  endfunction

  // Stack status on either side, the scripted partner included
  function bit [3:0] status(int s, int k);
    return env.vif[s].flit_state_sts[k];
  endfunction

  task automatic wait_status_or_error(int s, int k, bit [3:0] st, int limit, output int waited);
    waited = 0;
    while (status(s, k) != st && waited < limit && linkerror_edge < 0) begin
      env.cycles(1);
      waited++;
    end
  endtask

  // No LinkError, no uncorrectable error logged by an adapter
  task automatic check_no_errors(string when);
    bit [31:0] ue;
    expect_true(linkerror_edge < 0, $sformatf("%s: the raw interface went to LINKERROR at edge %0d", when, linkerror_edge));
    for (int s = 0; s < 2; s++) begin
      if (env.use_partner[s]) continue;
      expect_true(error_req_edge[s] < 0, $sformatf("%s: %s requested LINKERROR at edge %0d", when, side_name(s), error_req_edge[s]));
      env.apb[s].read(REG_UE_LOG, ue);
      tb_log::note(name, $sformatf("%s: %s UE_LOG %h", when, side_name(s), ue));
      expect_true(ue == 0, $sformatf("%s: %s UE_LOG reads %h, expected 0", when, side_name(s), ue));
    end
  endtask

  // After a LinkError the rest of the script cannot run, so the outstanding traffic is dropped
  function void abandon(string why);
    tb_log::note(name, $sformatf("stopping the script: %s", why));
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.proto[s][k].withdraw();
        env.sb[s][k].drop_outstanding(why);
      end
  endfunction

  virtual task body();
    fork
      observer();
      watch();
    join_none
    case (scenario)
      "pm_partner_rsp_only": rsp_only();
      "pm_partner_withdraw": partner_withdraw();
      "pm_layer_changes":    layer_changes();
      default: tb_log::error(name, "no such power scenario");
    endcase
  endtask

  task automatic bring_up_partner();
    env.set_partner(1, 1'b1);
    start_reset();
    bring_up();
    expect_mode(`LK_FMT_STD, `LK_MUX_SINGLE);
  endtask

  // A's stack 0 enters L1 on the arrival of B's LM_RSP(L1)
  task automatic expect_entry(int edge_rsp, string what);
    int waited;
    int limit;
    limit = env.sbc[1].delay + PM_ENTRY_CYCLES;
    wait_status_or_error(0, 0, `LK_ST_L1, limit + edge_rsp - tb_log::cyc, waited);
    if (status(0, 0) == `LK_ST_L1)
      tb_log::note(name, $sformatf("%s: A stack 0 in L1 %0d cycles after B's LM_RSP(L1) left at edge %0d", what,
                                   tb_log::cyc - edge_rsp, edge_rsp));
    else
      tb_log::error(name, $sformatf("%s: A stack 0 is %s with flit0 ready %b %0d cycles after B's LM_RSP(L1) left at edge %0d, expected L1 from its arrival",
                                    what, state_name(status(0, 0)), env.vif[0].s_flit_ready[0], tb_log::cyc - edge_rsp,
                                    edge_rsp));
  endtask

  // Wake of stack 0 asked by one side's layer. The other side's layer follows once that side's
  // LM_REQ(ACTIVE) has arrived and the receiver is asked to open.
  task automatic wake(int first, int limit);
    int n;
    int other;
    int from;
    other = 1 - first;
    from = lm_log.size();
    tb_log::note(name, $sformatf("%s protocol layer requests ACTIVE on stack 0", side_name(first)));
    request(first, 0, `LK_ST_ACTIVE);
    n = 0;
    while (lm_count(first, 0, `LK_OPC_LM_REQ, `LK_ST_ACTIVE, from) == 0 && n < limit && linkerror_edge < 0) begin
      env.cycles(1);
      n++;
    end
    if (lm_count(first, 0, `LK_OPC_LM_REQ, `LK_ST_ACTIVE, from) == 0)
      tb_log::error(name, $sformatf("%s sent no LM_REQ(ACTIVE) in %0d cycles after its layer's wake request (stack 0 %s, raw %s)",
                                    side_name(first), n, state_name(status(first, 0)), env.phy.state.name()));
    else begin
      tb_log::note(name, $sformatf("%s sent LM_REQ(ACTIVE) %0d cycles after its layer's wake request", side_name(first), n));
      env.cycles(env.sbc[first].delay + 2);
    end
    while (env.vif[other].flit_rx_active_req[0] !== 1'b1 && n < limit && linkerror_edge < 0) begin
      env.cycles(1);
      n++;
    end
    if (env.vif[other].flit_rx_active_req[0] === 1'b1)
      tb_log::note(name, $sformatf("%s raised flit0_rx_active_req after %0d cycles, its protocol layer follows", side_name(other), n));
    else
      tb_log::error(name, $sformatf("%s never raised flit0_rx_active_req in %0d cycles after %s's wake request (stacks A %s, B %s, raw %s)",
                                    side_name(other), n, side_name(first), state_name(status(0, 0)), state_name(status(1, 0)),
                                    env.phy.state.name()));
    request(other, 0, `LK_ST_ACTIVE);
  endtask

  // Case A: B's L1 request refused, then A's request granted by B, which enters L1 and sends no
  // request of its own. A must enter on the answer and wake on its layer's ACTIVE request.
  task automatic rsp_only();
    tb_partner p;
    int from;
    int edge_req;
    int edge_rsp;
    int edge_seen;
    int taken_before;
    int waited;
    p = env.partner[1];
    bring_up_partner();
    for (int s = 0; s < 2; s++) env.start_traffic(s, 0, 3000, 60);
    env.cycles(400);

    // B asks L1 while A's layer asks ACTIVE
    from = lm_log.size();
    tb_log::note(name, "B's protocol layer requests L1 on stack 0, A's keeps ACTIVE");
    request(1, 0, `LK_ST_L1);
    wait_lm(1, 0, `LK_OPC_LM_REQ, `LK_ST_L1, from, 5000, edge_req);
    wait_lm(0, 0, `LK_OPC_LM_PMNAK, `LK_ST_L1, from, 5000, edge_seen);
    env.cycles(env.sbc[0].delay + 10);
    expect_true(p.pm_refused[0] == `LK_ST_L1, "B did not take A's LM_PMNAK(L1) as a refusal");
    expect_true(status(0, 0) == `LK_ST_ACTIVE && status(1, 0) == `LK_ST_ACTIVE,
                $sformatf("stack 0 is %s on A and %s on B after the refusal, expected ACTIVE", state_name(status(0, 0)),
                          state_name(status(1, 0))));

    // A asks L1 200 cycles later, and B grants it without a request of its own
    env.cycles(200);
    from = lm_log.size();
    tb_log::note(name, "A's protocol layer requests L1 on stack 0, B's still requests L1");
    request(0, 0, `LK_ST_L1);
    wait_lm(0, 0, `LK_OPC_LM_REQ, `LK_ST_L1, from, 5000, edge_req);
    wait_lm(1, 0, `LK_OPC_LM_RSP, `LK_ST_L1, from, 5000, edge_rsp);
    if (edge_rsp < 0) return;
    tb_log::note(name, $sformatf("A sent LM_REQ(L1) at edge %0d, B answered LM_RSP(L1) at edge %0d and is %s", edge_req,
                                 edge_rsp, state_name(p.st_sts[0])));
    expect_entry(edge_rsp, "case A");
    if (status(0, 0) == `LK_ST_L1) wait_phy(PHY_L1, 2000);

    // A's layer asks ACTIVE 300 cycles later, with a beat offered
    env.cycles(300);
    expect_true(lm_count(1, 0, `LK_OPC_LM_REQ, `LK_ST_L1, from) == 0, "B sent LM_REQ(L1) after its refused request");
    if (!env.proto[0][0].cur_valid) env.start_traffic(0, 0, 1, 100);
    taken_before = env.proto[0][0].sent;
    wake(0, 20000);
    wait_status_or_error(0, 0, `LK_ST_ACTIVE, 20000, waited);
    wait_status_or_error(1, 0, `LK_ST_ACTIVE, 20000, waited);
    if (linkerror_edge >= 0) begin
      tb_log::error(name, $sformatf("LINKERROR at edge %0d, %0d cycles after A's LM_REQ(L1) (stack 0 on A %s, ready %b)",
                                    linkerror_edge, linkerror_edge - edge_req, state_name(status(0, 0)),
                                    env.vif[0].s_flit_ready[0]));
      check_no_errors("after the wake request");
      abandon("the link went to LinkError");
      return;
    end
    for (int s = 0; s < 2; s++)
      expect_true(status(s, 0) == `LK_ST_ACTIVE, $sformatf("%s stack 0 is %s after the wake", side_name(s), state_name(status(s, 0))));
    for (int i = 0; i < 200 && env.proto[0][0].sent == taken_before; i++) env.cycles(1);
    expect_true(env.proto[0][0].sent > taken_before, "A's flit port did not take the beat offered with the wake");
    tb_log::note(name, $sformatf("stack 0 Active on both sides, A took %0d flits since the wake", env.proto[0][0].sent - taken_before));

    // Traffic carries on
    for (int s = 0; s < 2; s++) env.start_traffic(s, 0, 300, 80);
    env.wait_delivered(drain_limit);
    env.cycles(200);
    expect_true(pm_nak_pulses[0][0] == 0, $sformatf("A pulsed flit0_pm_nak %0d times", pm_nak_pulses[0][0]));
    check_no_errors("end");
  endtask

  // Case B: B's request waits behind its unacknowledged units while A's request arrives. B
  // answers LM_RSP(L1) once drained, its own request dropped, and 100 cycles later wakes.
  task automatic partner_withdraw();
    tb_partner p;
    int from;
    int edge_req;
    int edge_rsp;
    int n;
    int waited;
    p = env.partner[1];

    // B replays only after 511 cycles, so that its units can wait for A's acks
    env.scfg[1].replay_threshold = 9'h1FF;
    bring_up_partner();
    env.start_traffic(0, 0, 300, 60);
    env.start_traffic(1, 0, 4000, 60);

    // Let A finish its flits and see them acknowledged
    n = 0;
    while ((env.proto[0][0].sent < env.proto[0][0].to_send || env.sb[0][0].exp_q.size() != 0) && n < 20000) begin
      env.cycles(1);
      n++;
    end
    env.cycles(100);
    expect_true(unacked_units(0, 0) == 0, $sformatf("A still has %0d units unacknowledged", unacked_units(0, 0)));

    // Hold A's raw transmitter, so that A's acks stop and B's units stay unacknowledged
    env.chan[0].ready_mode = READY_NEVER;
    env.cycles(30);
    expect_true(p.stack_unacked(0), "B has no unacknowledged unit, so the case stimulus was not reached");
    from = lm_log.size();
    tb_log::note(name, "A's acks held, B's protocol layer requests L1 on stack 0");
    request(1, 0, `LK_ST_L1);
    env.cycles(40);
    expect_true(p.pm_req[0] == PM_DRAIN && lm_count(1, 0, `LK_OPC_LM_REQ, `LK_ST_L1, from) == 0,
                "B's L1 request did not wait behind its unacknowledged units");
    tb_log::note(name, "A's protocol layer requests L1 on stack 0");
    request(0, 0, `LK_ST_L1);
    wait_lm(0, 0, `LK_OPC_LM_REQ, `LK_ST_L1, from, 3000, edge_req);
    env.cycles(env.sbc[0].delay + 20);
    expect_true(p.pm_answer_due[0] && p.pm_req[0] == PM_IDLE,
                "B did not drop its own request and hold the answer to A's behind its unacknowledged units");

    // Release A's acks: B drains and answers
    tb_log::note(name, "A's acks released");
    env.chan[0].ready_mode = READY_ALWAYS;
    wait_lm(1, 0, `LK_OPC_LM_RSP, `LK_ST_L1, from, 5000, edge_rsp);
    if (edge_rsp < 0) return;
    tb_log::note(name, $sformatf("A sent LM_REQ(L1) at edge %0d, B answered LM_RSP(L1) at edge %0d and is %s", edge_req,
                                 edge_rsp, state_name(p.st_sts[0])));
    expect_entry(edge_rsp, "case B");

    // B's layer asks ACTIVE 100 cycles after its answer
    while (tb_log::cyc < edge_rsp + 100) env.cycles(1);
    expect_true(lm_count(1, 0, `LK_OPC_LM_REQ, `LK_ST_L1, from) == 0, "B sent LM_REQ(L1) although its answer stood in for it");
    wake(1, 20000);
    wait_status_or_error(0, 0, `LK_ST_ACTIVE, 20000, waited);
    wait_status_or_error(1, 0, `LK_ST_ACTIVE, 20000, waited);
    if (linkerror_edge >= 0) begin
      tb_log::error(name, $sformatf("LINKERROR at edge %0d, %0d cycles after A's LM_REQ(L1) (stack 0 on A %s, on B %s)",
                                    linkerror_edge, linkerror_edge - edge_req, state_name(status(0, 0)),
                                    state_name(status(1, 0))));
      check_no_errors("after the wake request");
      abandon("the link went to LinkError");
      return;
    end
    for (int s = 0; s < 2; s++)
      expect_true(status(s, 0) == `LK_ST_ACTIVE, $sformatf("%s stack 0 is %s after the wake", side_name(s), state_name(status(s, 0))));

    // Every flit in order, both ways
    env.start_traffic(0, 0, 300, 80);
    env.proto[1][0].to_send = env.proto[1][0].sent + 300;
    env.wait_delivered(drain_limit);
    env.cycles(200);
    check_no_errors("end");
  endtask

  // Random layer requests on both sides of both stacks, with quiescent checks between rounds
  task automatic layer_changes();
    bring_up_dynamic();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.start_traffic(s, k, 1000000, 40);
    env.cycles(300);
    follow_on = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      churn(r);
      settle(r);
      if (linkerror_edge >= 0) break;
    end
    follow_on = 1'b0;
    if (linkerror_edge >= 0) begin
      check_no_errors("after the LinkError");
      abandon("the link went to LinkError");
      return;
    end

    // Every layer back to ACTIVE, then drain
    tb_log::note(name, "every protocol layer requests ACTIVE");
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) change(s, k, `LK_ST_ACTIVE);
    env.wait_link_up(40000);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) env.proto[s][k].withdraw();
    env.wait_delivered(drain_limit);
    env.cycles(200);
    for (int s = 0; s < 2; s++)
      tb_log::note(name, $sformatf("%s met ACTIVE %0d, L1 %0d, L2 %0d and RESET %0d times at the quiescent checks", side_name(s),
                                   state_seen[s][`LK_ST_ACTIVE], state_seen[s][`LK_ST_L1], state_seen[s][`LK_ST_L2],
                                   state_seen[s][`LK_ST_RESET]));
    tb_log::note(name, $sformatf("%0d quiescent checks, %0d message rule errors, %0d wakes followed, %0d changes right after an answer, %0d L1 and %0d L2 raw entries, PM-NAK pulses A %0d/%0d B %0d/%0d",
                                 quiet_checks, rule_errors, follows, reacts, l1_entries, l2_entries, pm_nak_pulses[0][0], pm_nak_pulses[0][1],
                                 pm_nak_pulses[1][0], pm_nak_pulses[1][1]));
    expect_true(state_seen[0][`LK_ST_L1] + state_seen[0][`LK_ST_L2] > 0,
                "no quiescent check found a stack in a power state, so the case was not reached");
    expect_true(l1_entries + l2_entries > 0, "the raw interface never entered L1 or L2, so the case was not reached");
    check_no_errors("end");
  endtask

  // Random requests over about 3000 cycles, some in the same cycle on both sides of a stack and
  // some a few cycles apart, so that they meet the other side's handshakes
  task automatic churn(int r);
    int start;
    start = tb_log::cyc;
    power_round = r[0];
    tb_log::note(name, $sformatf("round %0d: random protocol layer requests%s", r, power_round ? ", mostly L1 and L2" : ""));
    react_on = 1'b1;
    while (tb_log::cyc - start < 3000 && linkerror_edge < 0) begin
      int gap;
      int kind;
      int s;
      int k;
      kind = $urandom_range(99);
      gap = (kind < 30) ? $urandom_range(0, 20) : (kind < 70) ? $urandom_range(20, 200) : $urandom_range(200, 800);
      env.cycles(gap);
      note_raw_entry();
      s = $urandom_range(1);
      k = $urandom_range(1);
      if ($urandom_range(99) < 30) begin
        bit [3:0] a;
        bit [3:0] b;
        a = random_state();
        b = ($urandom_range(1)) ? a : random_state();
        tb_log::note(name, $sformatf("stack %0d: A requests %s and B %s in the same cycle", k, state_name(a), state_name(b)));
        change(0, k, a);
        change(1, k, b);
      end else begin
        bit [3:0] st;
        st = random_state();
        tb_log::note(name, $sformatf("%s stack %0d requests %s (stacks A %s/%s, B %s/%s, raw %s)", side_name(s), k, state_name(st),
                                     state_name(status(0, 0)), state_name(status(0, 1)), state_name(status(1, 0)),
                                     state_name(status(1, 1)), env.phy.state.name()));
        change(s, k, st);
      end
    end
    react_on = 1'b0;
    react_due = '{'{-1, -1}, '{-1, -1}};
  endtask

  // Every other round favours the power states, so that all four stacks can meet in one and
  // take the raw interface to L1 or L2
  function bit [3:0] random_state();
    int pick;
    pick = $urandom_range(99);
    if (power_round) return (pick < 15) ? `LK_ST_ACTIVE : (pick < 65) ? `LK_ST_L1 : `LK_ST_L2;
    return (pick < 40) ? `LK_ST_ACTIVE : (pick < 80) ? `LK_ST_L1 : `LK_ST_L2;
  endfunction

  function void note_raw_entry();
    if (env.phy.state == raw_noted) return;
    if (env.phy.state == PHY_L1) l1_entries++;
    if (env.phy.state == PHY_L2) l2_entries++;
    raw_noted = env.phy.state;
  endfunction

  // Hold the requests until nothing has changed for PM_QUIET_CYCLES, then compare the two sides
  task automatic settle(int r);
    int n;
    n = 0;
    while (tb_log::cyc - last_change < PM_QUIET_CYCLES && n < 40000 && linkerror_edge < 0) begin
      env.cycles(1);
      note_raw_entry();
      n++;
    end
    if (linkerror_edge >= 0) begin
      tb_log::error(name, $sformatf("round %0d: LINKERROR at edge %0d (stacks A %s/%s, B %s/%s)", r, linkerror_edge,
                                    state_name(status(0, 0)), state_name(status(0, 1)), state_name(status(1, 0)),
                                    state_name(status(1, 1))));
      return;
    end
    if (tb_log::cyc - last_change < PM_QUIET_CYCLES) begin
      tb_log::error(name, $sformatf("round %0d: still not quiescent after %0d cycles", r, n));
      return;
    end
    quiet_checks++;
    tb_log::note(name, $sformatf("round %0d quiescent: raw %s, stack 0 A %s (asks %s) B %s (asks %s), stack 1 A %s (asks %s) B %s (asks %s)",
                                 r, env.phy.state.name(), state_name(status(0, 0)), state_name(env.proto[0][0].want_state),
                                 state_name(status(1, 0)), state_name(env.proto[1][0].want_state), state_name(status(0, 1)),
                                 state_name(env.proto[0][1].want_state), state_name(status(1, 1)),
                                 state_name(env.proto[1][1].want_state)));
    for (int k = 0; k < 2; k++) begin
      tb_lm_rec last;
      for (int s = 0; s < 2; s++) state_seen[s][status(s, k)]++;

      // A granted L1 or L2 that nothing has followed puts both sides in that state
      last = null;
      foreach (lm_log[i]) if (lm_log[i].stack_id == k) last = lm_log[i];
      if (last != null && last.opc == `LK_OPC_LM_RSP && last.state inside {`LK_ST_L1, `LK_ST_L2} &&
          last.edge_seen > last_reset_edge)
        expect_true(status(0, k) == last.state && status(1, k) == last.state,
                    $sformatf("round %0d: stack %0d is %s on A and %s on B, the last link management message was %s's LM_RSP(%s) at edge %0d",
                              r, k, state_name(status(0, k)), state_name(status(1, k)), side_name(last.side),
                              state_name(last.state), last.edge_seen));
      expect_true(status(0, k) == status(1, k),
                  $sformatf("round %0d: stack %0d is %s on A and %s on B with both sides quiescent", r, k,
                            state_name(status(0, k)), state_name(status(1, k))));
      if (env.proto[0][k].want_state == `LK_ST_ACTIVE && env.proto[1][k].want_state == `LK_ST_ACTIVE)
        expect_true(status(0, k) == `LK_ST_ACTIVE && status(1, k) == `LK_ST_ACTIVE,
                    $sformatf("round %0d: stack %0d is %s on A and %s on B although both layers request ACTIVE", r, k,
                              state_name(status(0, k)), state_name(status(1, k))));
    end
    check_no_errors($sformatf("round %0d", r));
  endtask
endclass

// Build a power entry test by name, or return null
function automatic tb_test make_power_test(tb_env env, string name);
  case (name)
    "pm_partner_rsp_only", "pm_partner_withdraw", "pm_layer_changes": begin
      test_power t;
      t = new(env, name);
      t.drain_limit = 100000;
      if (MODULES > 1) t.rounds = 6;
      return t;
    end
    default: return null;
  endcase
endfunction
