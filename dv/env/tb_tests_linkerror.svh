// LinkError order tests

// Cycles from the first edge with raw LINKERROR to the stack status showing it: the adapter
// registers the raw status once and then its stack state
localparam int LE_STACK_LAG = 2;

// Receive latency limits of the specification, for a unit and for a latency-optimized first half
localparam int LE_RX_LIMIT = 7;
localparam int LE_HALF_LIMIT = 5;

// Arrival and delivery edges of one stack's units in one direction, by tag
class tb_le_track;
  int arrived[int];       // edge of the raw beat with the unit's last byte
  int arrived_half[int];  // the same for a latency-optimized first half
  int delivered_at[int];
  int half_at[int];
endclass

// A LinkError requested in mid-traffic. Until raw_state_sts shows LINKERROR every stack keeps its
// state and every unit received before the last two ACTIVE cycles is delivered, then every stack
// shows LINKERROR.
class test_linkerror_order extends test_parity;
  string    cause;               // "ack": the partner's ack 100 beyond the window, "ue": a PHY uncorrectable error
  bit       lat;                 // latency-optimized, with parity so that first halves arrive alone
  int       phy_lag;

  // Watch state
  bit       tracking;
  int       req_edge = -1;       // first sample with raw_linkerror_req high on the requesting side
  int       raw_edge = -1;       // first edge with raw_state_sts LINKERROR
  int       requester;
  bit [3:0] held[2][2];
  bit [3:0] prev[2][2];
  bit [3:0] prev_raw[2];         // raw_state_sts driven for the last edge
  int       state_errors;
  int       late_deliveries;
  tb_le_track track_of[2][2];    // [sender][stack]

  function new(tb_env env, string name, string cause, bit lat, int phy_lag);
    super.new(env, name);
    this.cause = cause;
    this.lat = lat;
    this.phy_lag = phy_lag;
    stacks = 2'b11;
    count = 100000;
    foreach (track_of[d, k]) track_of[d][k] = new();
  endfunction

  function bit judged(int s);
    return !env.use_partner[s];
  endfunction

  // Copy the arrival edges that the stream monitor gives the scoreboards, and note a delivery
  // when the scoreboard removes its entry
  function void track();
    for (int d = 0; d < 2; d++) begin
      if (!judged(1 - d)) continue;
      for (int k = 0; k < 2; k++) begin
        tb_scoreboard sb;
        tb_le_track t;
        sb = env.sb[d][k];
        t = track_of[d][k];
        foreach (sb.arrival[idx]) if (!t.arrived.exists(idx)) t.arrived[idx] = sb.arrival[idx];
        foreach (t.arrived[idx])
          if (!sb.arrival.exists(idx) && !t.delivered_at.exists(idx)) t.delivered_at[idx] = tb_log::cyc;
        if (!lat) continue;
        foreach (sb.arrival_half[idx]) if (!t.arrived_half.exists(idx)) t.arrived_half[idx] = sb.arrival_half[idx];
        foreach (t.arrived_half[idx])
          if (!sb.arrival_half.exists(idx) && !t.half_at.exists(idx)) t.half_at[idx] = tb_log::cyc;
      end
    end
  endfunction

  // Stack states from the request to raw LINKERROR, and LINKERROR from LE_STACK_LAG edges after it
  task automatic watch();
    forever begin
      @(negedge env.vif[0].clk);
      #3;
      if (tracking) track();
      if (req_edge < 0 && !env.vif[requester].rst && env.vif[requester].raw_linkerror_req === 1'b1) begin
        req_edge = tb_log::cyc;
        for (int s = 0; s < 2; s++)
          for (int k = 0; k < 2; k++) held[s][k] = prev[s][k];
        tb_log::note(name, $sformatf("%s raw_linkerror_req high from edge %0d, stacks A %s/%s B %s/%s the cycle before, now A %s/%s B %s/%s",
                                     side_name(requester), req_edge - 1, state_name(held[0][0]), state_name(held[0][1]),
                                     state_name(held[1][0]), state_name(held[1][1]), state_name(env.vif[0].flit_state_sts[0]),
                                     state_name(env.vif[0].flit_state_sts[1]), state_name(env.vif[1].flit_state_sts[0]),
                                     state_name(env.vif[1].flit_state_sts[1])));
      end
      if (req_edge >= 0 && raw_edge < 0 && env.vif[requester].raw_state_sts == `LK_ST_LINKERROR) begin
        raw_edge = tb_log::cyc;
        tb_log::note(name, $sformatf("raw_state_sts LINKERROR from edge %0d, %0d cycles after the request", raw_edge,
                                     raw_edge - (req_edge - 1)));
      end
      if (req_edge >= 0) check_states();
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < 2; k++) prev[s][k] = env.vif[s].flit_state_sts[k];
        prev_raw[s] = env.vif[s].raw_state_sts;
      end
      if (raw_edge >= 0) begin
        for (int s = 0; s < 2; s++)
          for (int k = 0; k < 2; k++)
            if (judged(s) && env.vif[s].m_flit_valid[k] === 1'b1 && tb_log::cyc > raw_edge + LE_RX_LIMIT) begin
              late_deliveries++;
              tb_log::error(name, $sformatf("%s stack %0d delivered a flit %0d cycles after raw LINKERROR", side_name(s), k,
                                            tb_log::cyc - raw_edge));
            end
      end
    end
  endtask

  // The sample of edge raw_edge still shows the states from before it, so a change up to there
  // moved ahead of the raw status. The next edge may show either.
  function void check_states();
    for (int s = 0; s < 2; s++) begin
      if (!judged(s)) continue;
      for (int k = 0; k < 2; k++) begin
        bit [3:0] now;
        if (!env.cfg.stack_en[k]) continue;
        now = env.vif[s].flit_state_sts[k];
        if ((raw_edge < 0 || tb_log::cyc <= raw_edge) && now != held[s][k]) begin
          state_errors++;
          if (state_errors <= 6)
            tb_log::error(name, $sformatf("%s stack %0d shows %s after edge %0d, where raw_state_sts was %s (%s before the LinkError request at edge %0d)",
                                          side_name(s), k, state_name(now), tb_log::cyc - 1, state_name(prev_raw[s]),
                                          state_name(held[s][k]), req_edge - 1));
        end
        if (raw_edge >= 0 && tb_log::cyc >= raw_edge + LE_STACK_LAG && tb_log::cyc <= raw_edge + 60 &&
            now != `LK_ST_LINKERROR) begin
          state_errors++;
          if (state_errors <= 6)
            tb_log::error(name, $sformatf("%s stack %0d is %s %0d cycles after raw LINKERROR", side_name(s), k,
                                          state_name(now), tb_log::cyc - raw_edge));
        end
      end
    end
  endfunction

  // B streams into A, so that A's receive pipeline is full when the request comes
  task automatic start_streams();
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.proto[s][k].lanes_68b = 0;
        env.start_traffic(s, k, count, (s == 1 || cause == "ue") ? 100 : 60);
      end
  endtask

  virtual task body();
    tb_partner p;
    int n;
    bit [31:0] ue;
    bit [2:0] want_fmt;
    requester = 0;
    env.phy.linkerror_lag = phy_lag;
    set_caps(env, lat ? 12'h3A4 : 12'h3A2);
    want_fmt = lat ? `LK_FMT_LAT : `LK_FMT_STD;
    if (cause == "ack") begin
      env.set_partner(1, 1'b1);
      p = env.partner[1];
    end
    if (lat) set_parity(env, 1'b1, `LK_PAR_N1, 1'b1, `LK_PAR_N1);
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, `LK_MUX_DYNAMIC);
    fork
      watch();
    join_none
    if (lat) negotiate();
    start_streams();
    env.cycles(200);

    // In latency-optimized format wait for a block, which moves the phase to 64 or 128, so that
    // every first half arrives one beat ahead of its flit
    if (lat) begin
      n = 0;
      while (env.mon[1].parity_blocks == 0 && n < 20000) begin
        env.cycles(1);
        n++;
      end
      expect_true(env.mon[1].parity_blocks > 0, "no parity block in the B to A stream, so no first half arrives alone");
      env.cycles(40);
      tb_log::note(name, $sformatf("B to A stream at phase %0d after %0d parity blocks", env.mon[1].stream_phase(),
                                   env.mon[1].parity_blocks));
    end
    env.set_measure(1'b1);
    tracking = 1'b1;
    env.cycles(60);

    // Request the LinkError
    if (cause == "ack") begin
      tb_log::note(name, $sformatf("B sends a NOP whose ack is 100 beyond A's newest unit %0d, PHY reports LINKERROR %0d cycles after the request",
                                   env.mon[0].newest, phy_lag));
      // Aim 100 beyond the newest unit that A has sent, which is the end of its window
      tb_log::expect_who = "mon A>B";
      p.bad_ack_skew = 100 + int'(8'(env.mon[0].newest - p.expected + 1));
      p.bad_ack_nop = 1'b1;
    end else begin
      tb_log::note(name, $sformatf("uncorrectable PHY error on A, PHY reports LINKERROR %0d cycles after the request", phy_lag));
      env.phy.ue_pulse[0] = 1'b1;
    end
    n = 0;
    while ((raw_edge < 0 || tb_log::cyc < raw_edge + 70) && n < 5000) begin
      env.cycles(1);
      n++;
    end
    tracking = 1'b0;
    if (cause == "ack")
      tb_log::note(name, $sformatf("B's NOP with ack %0d went into its stream at edge %0d, %0d model errors expected from it",
                                   p.bad_ack_value, p.bad_ack_edge, tb_log::expected_hits));
    expect_true(req_edge >= 0, $sformatf("%s never requested LINKERROR", side_name(requester)));
    expect_true(raw_edge >= 0, "the raw interface never reported LINKERROR");
    if (raw_edge >= 0) check_deliveries();
    tb_log::note(name, $sformatf("%0d cycles with a stack state out of order, %0d deliveries after raw LINKERROR", state_errors,
                                 late_deliveries));

    // Logs
    env.apb[requester].read(REG_UE_LOG, ue);
    tb_log::note(name, $sformatf("%s UE_LOG %h", side_name(requester), ue));
    expect_true(ue == 32'h1 << ((cause == "ack") ? `LK_UE_ACK_WINDOW : `LK_UE_PHY),
                $sformatf("%s UE_LOG %h, expected only the %s bit", side_name(requester), ue,
                          (cause == "ack") ? "ack window" : "PHY uncorrectable"));
    if (judged(1 - requester)) begin
      env.apb[1 - requester].read(REG_UE_LOG, ue);
      tb_log::note(name, $sformatf("%s UE_LOG %h", side_name(1 - requester), ue));
      expect_true(ue == 0, $sformatf("%s UE_LOG %h, expected 0 on the side that follows the raw LinkError", side_name(1 - requester), ue));
    end
    if (cause == "ack") expect_true(tb_log::expected_hits > 0, "the stream model did not see the moved ack");

    // The link stays down, so the outstanding traffic is dropped
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        env.proto[s][k].withdraw();
        env.sb[s][k].drop_outstanding("link in LinkError");
      end
  endtask

  // Every unit whose last byte arrived before the last two ACTIVE cycles is delivered within the
  // receive latency, and so is every first half that arrived alone
  task automatic check_deliveries();
    int last_ok;
    int request_at;
    int units;
    int before_request;
    int halves;
    int halves_near;
    last_ok = raw_edge - 3;
    request_at = req_edge - 1;
    units = 0;
    before_request = 0;
    halves = 0;
    halves_near = 0;
    for (int d = 0; d < 2; d++) begin
      if (!judged(1 - d)) continue;
      for (int k = 0; k < 2; k++) begin
        string who;
        tb_le_track t;
        who = env.sb[d][k].name;
        t = track_of[d][k];
        foreach (t.arrived[idx]) begin
          int at;
          at = t.arrived[idx];
          if (at > last_ok) continue;
          units++;
          if (at < request_at) before_request++;
          if (!t.delivered_at.exists(idx))
            tb_log::error(name, $sformatf("%s: #%0d arrived at edge %0d (request at edge %0d) and was never delivered",
                                          who, idx, at, request_at));
          else if (t.delivered_at[idx] - at > LE_RX_LIMIT)
            tb_log::error(name, $sformatf("%s: #%0d arrived at edge %0d and was delivered %0d cycles later", who, idx, at,
                                          t.delivered_at[idx] - at));
        end
        if (!lat) continue;
        foreach (t.arrived_half[idx]) begin
          int at;
          at = t.arrived_half[idx];
          if (at > last_ok || !t.arrived.exists(idx) || t.arrived[idx] == at) continue;
          halves++;
          if (at >= request_at - 3) halves_near++;
          if (!t.half_at.exists(idx))
            tb_log::error(name, $sformatf("%s: first half of #%0d arrived alone at edge %0d (request at edge %0d) and was never delivered",
                                          who, idx, at, request_at));
          else if (t.half_at[idx] - at > LE_HALF_LIMIT)
            tb_log::error(name, $sformatf("%s: first half of #%0d arrived at edge %0d and was delivered %0d cycles later", who,
                                          idx, at, t.half_at[idx] - at));
        end
      end
    end
    tb_log::note(name, $sformatf("request at edge %0d, raw LINKERROR at edge %0d: %0d flits arrived by edge %0d must be delivered, %0d of them before the request, and %0d first halves alone, %0d of them from three cycles before the request on",
                                 request_at, raw_edge, units, last_ok, before_request, halves, halves_near));
    expect_true(before_request > 0, "no flit arrived before the request, so the case was not reached");
    if (lat)
      expect_true(halves_near > 0, "no first half arrived alone within three cycles of the request, so the case was not reached");
  endtask
endclass

// Build a LinkError order test by name, or return null
function automatic tb_test make_linkerror_test(tb_env env, string name);
  case (name)
    "linkerror_after_raw_std", "linkerror_after_raw_lat", "linkerror_after_raw_phy_ue": begin
      test_linkerror_order t;
      if (name == "linkerror_after_raw_std") t = new(env, name, "ack", 1'b0, 0);
      else if (name == "linkerror_after_raw_lat") t = new(env, name, "ack", 1'b1, 4);
      else t = new(env, name, "ue", 1'b0, 2);
      return t;
    end
    default: return null;
  endcase
endfunction
