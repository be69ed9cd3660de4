// Sideband class order tests

// A is the DP against the scripted partner, and its m_sb_ready is held low while messages of
// several classes pile up behind the one on m_sb_data. A retrain makes PAR_REQ due, and the
// partner's PAR_REQ, which arrives early in the retrain, makes PAR_NAK due. Once the ready rises
// 200 cycles into the retrain, the messages must leave by class.
//   hold:    A holds its advertisement, so its first ADV_STALL waits on the port, and the hold is
//            cleared before the retrain, so ADV_CAP waits too
//   restart: the ready is low from reset, so the first CAP_RESTART waits on the port, with the
//            second one and ADV_CAP behind it
class test_sb_class_order extends tb_test;
  string scenario;
  int    release_after = 200;
  int    retrain_edge;
  int    release_edge;

  function new(tb_env env, string name, string scenario);
    super.new(env, name);
    this.scenario = scenario;
  endfunction

  task automatic wait_raw_active();
    int n;
    n = 0;
    while (env.phy.state != PHY_ACTIVE && n < 5000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.phy.state == PHY_ACTIVE, "the raw interface did not reach ACTIVE within 5000 cycles");
  endtask

  function bit a_offers(bit [5:0] opc);
    return env.vif[0].m_sb_valid === 1'b1 && env.vif[0].m_sb_data[`LK_SB_OPC] == opc;
  endfunction

  // Retrain, and release A's ready some cycles into it
  task automatic retrain_and_release();
    int n;
    env.phy.force_retrain = 1'b1;
    n = 0;
    while (env.vif[0].raw_state_sts != `LK_ST_RETRAIN && n < 100) begin
      env.cycles(1);
      n++;
    end
    retrain_edge = tb_log::cyc;
    tb_log::note(name, $sformatf("A's raw interface shows RETRAIN from edge %0d", retrain_edge));
    while (tb_log::cyc < retrain_edge + release_after) begin
      env.cycles(1);
      if (env.vif[0].s_sb_valid === 1'b1 && env.vif[0].s_sb_data[`LK_SB_OPC] == `LK_OPC_PAR_REQ)
        tb_log::note(name, $sformatf("the partner's PAR_REQ reaches A at edge %0d, %0d cycles into the retrain", tb_log::cyc,
                                     tb_log::cyc - retrain_edge));
    end
    env.sbc[0].hold_ready = 1'b0;
    release_edge = tb_log::cyc;
    tb_log::note(name, $sformatf("A's m_sb_ready rises at edge %0d, %0d cycles into the retrain", release_edge,
                                 release_edge - retrain_edge));
  endtask

  // Compare the messages that A sends from the release with the class order
  task automatic expect_order(bit [5:0] order[$]);
    bit [5:0] seen[$];
    string    expected_text;
    string    seen_text;
    int       n;
    n = 0;
    while (seen.size() < order.size() && n < 400) begin
      if (env.sbc[0].obs_valid) seen.push_back(env.sbc[0].obs_msg[`LK_SB_OPC]);
      env.cycles(1);
      n++;
    end
    expected_text = "";
    seen_text = "";
    foreach (order[i]) expected_text = {expected_text, " ", opc_name(order[i])};
    foreach (seen[i]) seen_text = {seen_text, " ", opc_name(seen[i])};
    tb_log::note(name, $sformatf("A sent from edge %0d:%s", release_edge, seen_text));
    if (seen != order)
      tb_log::error(name, $sformatf("A sent%s, the class order gives%s", seen_text, expected_text));
  endtask

  task automatic run_hold();
    int n;
    env.scfg[0].cap_hold = 1'b1;
    start_reset();
    env.configure();
    wait_raw_active();

    // Hold the ready low from 2,000 ticks after ACTIVE, so the first ADV_STALL waits on the port
    while (env.ticks - env.active_tick < 2000) env.cycles(1);
    env.sbc[0].hold_ready = 1'b1;
    tb_log::note(name, $sformatf("A's m_sb_ready held low from edge %0d, tick %0d after ACTIVE", tb_log::cyc,
                                 env.ticks - env.active_tick));
    n = 0;
    while (!a_offers(`LK_OPC_ADV_STALL) && n < 1000) begin
      env.cycles(1);
      n++;
    end
    expect_true(a_offers(`LK_OPC_ADV_STALL), "A's ADV_STALL was not on m_sb_data within 1000 cycles of the hold");
    tb_log::note(name, $sformatf("A's ADV_STALL waits on m_sb_data from edge %0d, tick %0d after ACTIVE", tb_log::cyc,
                                 env.ticks - env.active_tick));

    // Clear the hold, so ADV_CAP waits too
    env.scfg[0].cap_hold = 1'b0;
    env.apb[0].write(REG_CTRL, env.scfg[0].ctrl_value());
    tb_log::note(name, $sformatf("CTRL.cap_hold cleared at edge %0d", tb_log::cyc));
    env.cycles(20);
    retrain_and_release();
    expect_order('{`LK_OPC_ADV_STALL, `LK_OPC_PAR_REQ, `LK_OPC_PAR_NAK, `LK_OPC_ADV_CAP});
  endtask

  task automatic run_restart();
    bit done;
    env.sbc[0].hold_ready = 1'b1;
    start_reset();
    env.cycles(2);
    done = a_offers(`LK_OPC_CAP_RESTART);
    expect_true(done, "A's first CAP_RESTART is not on m_sb_data two cycles after its reset");
    tb_log::note(name, $sformatf("A's m_sb_ready held low from reset, its first CAP_RESTART waits on m_sb_data at edge %0d",
                                 tb_log::cyc));
    env.configure();
    wait_raw_active();
    tb_log::note(name, $sformatf("raw ACTIVE at edge %0d, so A owes ADV_CAP behind both CAP_RESTART", tb_log::cyc));
    env.cycles(40);
    retrain_and_release();
    expect_order('{`LK_OPC_CAP_RESTART, `LK_OPC_PAR_REQ, `LK_OPC_PAR_NAK, `LK_OPC_CAP_RESTART, `LK_OPC_ADV_CAP});
  endtask

  virtual task body();
    // The ready stays high once it rises, with no gap between messages
    env.sbc[0].gap = 0;
    env.set_partner(1, 1'b1);
    env.scfg[0].dp = 1'b1;
    env.scfg[1].dp = 1'b0;
    if (scenario == "hold") run_hold();
    else run_restart();

    // The exchange finishes after the retrain
    env.wait_link_up(30000);
    env.check_result();
    tb_log::note(name, $sformatf("A's order check judged %0d parity messages and found %0d order errors",
                                 env.sb_order[0].checked, env.sb_order[0].errors));
    expect_true(env.sb_order[0].checked >= 2, $sformatf("the order check judged %0d parity messages of A, the test needs 2",
                                                        env.sb_order[0].checked));
  endtask
endclass

function automatic tb_test make_sideband_test(tb_env env, string name);
  test_sb_class_order q;
  case (name)
    "sb_class_order": q = new(env, name, "hold");
    "sb_class_order_restart": q = new(env, name, "restart");
    default: return null;
  endcase
  return q;
endfunction
