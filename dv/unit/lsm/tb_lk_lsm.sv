// State hierarchy unit testbench

module tb_lk_lsm;
  // Set the precision here, because the bench waits 0.1 ns after an edge. Under a simulator's
  // default precision of 1 ns that delay rounds to zero, and the reads that follow it then see
  // the values from before the edge.
  timeunit 1ns; timeprecision 1ps;

  `include "lk_defs.vh"

  localparam int SIDES = 2;
  localparam int STACKS = 2;
  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;
  localparam int TICK_DIV = 4;
  localparam int SB_DELAY = 8;
  localparam int TRAIN_CYCLES = 40;
  localparam int RETRAIN_CYCLES = 20;
  localparam int WAKE_CYCLES = 20;
  localparam int STEP_CYCLES = 4;
  localparam int PHY_SAMPLE_CYCLES = 8;
  localparam longint WATCHDOG_CYCLES = 1_500_000;

  // Link management message as seen on the sideband
  typedef struct packed {
    logic [`LK_OPC_W-1:0]   opc;
    logic                   stack_index;
    logic [`LK_STATE_W-1:0] state;
  } lm_msg_t;

  typedef struct {
    lm_msg_t msg;
    longint  due;
  } sb_entry_t;

  logic clk;
  logic rst;
  logic tick;
  longint cycle;
  longint tick_count;
  int errors = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT connections, indexed by side and stack
  logic ctrl_link_en[SIDES];
  logic ctrl_retrain[SIDES];
  logic [`LK_STATE_W-1:0] raw_state_sts;
  logic phy_retrain_req[SIDES];
  logic phy_ue[SIDES];
  logic retrain_req[SIDES];
  logic ue_ack_window[SIDES];
  logic cap_fail[SIDES];
  logic par_timeout[SIDES];
  logic par_done[SIDES];
  logic cfg_valid[SIDES];
  logic [1:0] cfg_stack_en;
  logic [1:0] unacked[SIDES];
  logic [1:0] queue_empty[SIDES];
  logic [`LK_STATE_W-1:0] state_req[SIDES][STACKS];
  logic rx_ack[SIDES][STACKS];
  logic rx_lm_req[SIDES];
  logic rx_lm_rsp[SIDES];
  logic rx_lm_pmnak[SIDES];
  logic rx_lm_stack[SIDES];
  logic [`LK_STATE_W-1:0] rx_lm_state[SIDES];
  logic lm_tx_ready[SIDES];

  logic [`LK_STATE_W-1:0] raw_state_req[SIDES];
  logic raw_linkerror_req[SIDES];
  logic raw_active[SIDES];
  logic raw_reset_seen[SIDES];
  logic tx_may_send[SIDES];
  logic [1:0] stack_tx_open[SIDES];
  logic [1:0] stack_tx_drain[SIDES];
  logic [1:0] stack_rx_open[SIDES];
  logic [1:0] stack_rx_consume[SIDES];
  logic [1:0] stack_flush[SIDES];
  logic [`LK_STATE_W-1:0] sts[SIDES][STACKS];
  logic rx_active_req[SIDES][STACKS];
  logic pm_nak[SIDES][STACKS];
  logic lm_tx_valid[SIDES];
  logic [`LK_OPC_W-1:0] lm_tx_opc[SIDES];
  logic lm_tx_stack[SIDES];
  logic [`LK_STATE_W-1:0] lm_tx_state[SIDES];
  logic ue_hs_timeout[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    lk_lsm u_dut (
        .clk(clk),
        .rst(rst),
        .tick(tick),
        .ctrl_link_en(ctrl_link_en[s]),
        .ctrl_retrain(ctrl_retrain[s]),
        .raw_state_sts(raw_state_sts),
        .raw_phy_retrain_req(phy_retrain_req[s]),
        .raw_phy_ue(phy_ue[s]),
        .retrain_req(retrain_req[s]),
        .ue_ack_window(ue_ack_window[s]),
        .cap_fail(cap_fail[s]),
        .par_timeout(par_timeout[s]),
        .par_done(par_done[s]),
        .cfg_valid(cfg_valid[s]),
        .cfg_stack_en(cfg_stack_en),
        .stack_unacked(unacked[s]),
        .stack_queue_empty(queue_empty[s]),
        .flit0_state_req(state_req[s][0]),
        .flit1_state_req(state_req[s][1]),
        .flit0_rx_active_ack(rx_ack[s][0]),
        .flit1_rx_active_ack(rx_ack[s][1]),
        .rx_lm_req(rx_lm_req[s]),
        .rx_lm_rsp(rx_lm_rsp[s]),
        .rx_lm_pmnak(rx_lm_pmnak[s]),
        .rx_lm_stack(rx_lm_stack[s]),
        .rx_lm_state(rx_lm_state[s]),
        .lm_tx_ready(lm_tx_ready[s]),
        .raw_state_req(raw_state_req[s]),
        .raw_linkerror_req(raw_linkerror_req[s]),
        .raw_active(raw_active[s]),
        .raw_reset_seen(raw_reset_seen[s]),
        .tx_may_send(tx_may_send[s]),
        .stack_tx_open(stack_tx_open[s]),
        .stack_tx_drain(stack_tx_drain[s]),
        .stack_rx_open(stack_rx_open[s]),
        .stack_rx_consume(stack_rx_consume[s]),
        .stack_flush(stack_flush[s]),
        .flit0_state_sts(sts[s][0]),
        .flit1_state_sts(sts[s][1]),
        .flit0_rx_active_req(rx_active_req[s][0]),
        .flit1_rx_active_req(rx_active_req[s][1]),
        .flit0_pm_nak(pm_nak[s][0]),
        .flit1_pm_nak(pm_nak[s][1]),
        .lm_tx_valid(lm_tx_valid[s]),
        .lm_tx_opc(lm_tx_opc[s]),
        .lm_tx_stack(lm_tx_stack[s]),
        .lm_tx_state(lm_tx_state[s]),
        .ue_hs_timeout(ue_hs_timeout[s])
    );
  end

  // ---------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------

  // Timebase tick
  initial begin
    cycle = 0;
    tick_count = 0;
    tick = 1'b0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      tick  <= (cycle % longint'(TICK_DIV)) == 0;
      if (tick) tick_count <= tick_count + 1;
    end
  end

  // PHY stub: one raw state seen by both adapters
  logic [`LK_STATE_W-1:0] phy_target;
  int phy_wait;
  logic phy_force;
  logic [`LK_STATE_W-1:0] phy_force_state;
  int le_delay;

  function automatic bit both_req(logic [`LK_STATE_W-1:0] st);
    return (raw_state_req[SIDE_A] == st) && (raw_state_req[SIDE_B] == st);
  endfunction

  function automatic bit any_req(logic [`LK_STATE_W-1:0] st);
    return (raw_state_req[SIDE_A] == st) || (raw_state_req[SIDE_B] == st);
  endfunction

  function automatic bit is_pm_req(logic [`LK_STATE_W-1:0] st);
    return (st == `LK_ST_L1) || (st == `LK_ST_L2);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      raw_state_sts <= `LK_ST_RESET;
      phy_target <= `LK_ST_RESET;
      phy_wait <= 0;
    end else if (phy_force) begin
      phy_target <= phy_force_state;
      phy_wait   <= STEP_CYCLES;
    end else if (raw_linkerror_req[SIDE_A] || raw_linkerror_req[SIDE_B]) begin
      if (phy_target != `LK_ST_LINKERROR) begin
        phy_target <= `LK_ST_LINKERROR;
        phy_wait   <= le_delay;
      end else if (raw_state_sts != `LK_ST_LINKERROR) begin
        if (phy_wait > 0) phy_wait <= phy_wait - 1;
        else raw_state_sts <= phy_target;
      end
    end else if (phy_target != raw_state_sts) begin
      if (phy_wait > 0) phy_wait <= phy_wait - 1;
      else raw_state_sts <= phy_target;
    end else if ((cycle % longint'(PHY_SAMPLE_CYCLES)) == 0) begin
      // Look at the requests only now and then, so they must be held
      case (raw_state_sts)
        `LK_ST_RESET:
        if (both_req(`LK_ST_ACTIVE)) begin
          phy_target <= `LK_ST_ACTIVE;
          phy_wait   <= TRAIN_CYCLES;
        end
        `LK_ST_ACTIVE:
        if (any_req(`LK_ST_DISABLED)) begin
          phy_target <= `LK_ST_DISABLED;
          phy_wait   <= STEP_CYCLES;
        end else if (any_req(`LK_ST_LINKRESET)) begin
          phy_target <= `LK_ST_LINKRESET;
          phy_wait   <= STEP_CYCLES;
        end else if (any_req(`LK_ST_RETRAIN)) begin
          phy_target <= `LK_ST_RETRAIN;
          phy_wait   <= STEP_CYCLES;
        end else if (is_pm_req(raw_state_req[SIDE_A]) && is_pm_req(raw_state_req[SIDE_B])) begin
          phy_target <= both_req(`LK_ST_L2) ? `LK_ST_L2 : `LK_ST_L1;
          phy_wait   <= STEP_CYCLES;
        end
        `LK_ST_RETRAIN:
        if (both_req(`LK_ST_ACTIVE)) begin
          phy_target <= `LK_ST_ACTIVE;
          phy_wait   <= RETRAIN_CYCLES;
        end
        `LK_ST_L1, `LK_ST_L2:
        if (any_req(`LK_ST_ACTIVE)) begin
          phy_target <= `LK_ST_ACTIVE;
          phy_wait   <= WAKE_CYCLES;
        end
        `LK_ST_LINKRESET, `LK_ST_DISABLED, `LK_ST_LINKERROR:
        if (any_req(`LK_ST_ACTIVE)) begin
          phy_target <= `LK_ST_RESET;
          phy_wait   <= STEP_CYCLES;
        end
        default: ;
      endcase
    end
  end

  logic [`LK_STATE_W-1:0] raw_seen;

  // Parity unit stub: negotiates for a while in every retrain, with par_done
  // registered twice after raw_active falls
  localparam int PAR_CYCLES = 30;
  logic par_hold[SIDES];
  logic raw_active_d[SIDES];
  int par_count[SIDES];
  logic par_owed[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_parity
    always @(posedge clk) begin
      raw_active_d[s] <= raw_active[s];
      if (rst) par_count[s] <= 0;
      else if (raw_active_d[s] && !raw_active[s]) par_count[s] <= PAR_CYCLES;
      else if (par_count[s] != 0) par_count[s] <= par_count[s] - 1;
      par_done[s] <= !par_hold[s] && (par_count[s] == 0);
      if (rst || (par_count[s] == 1)) par_owed[s] <= 1'b0;
      else if ((raw_state_sts == `LK_ST_RETRAIN) && (raw_seen == `LK_ST_ACTIVE))
        par_owed[s] <= 1'b1;
    end
  end

  // Capability exchange stub: the result arrives some cycles after raw Active
  int cfg_delay[SIDES];
  int cfg_count[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_cfg
    always @(posedge clk) begin
      if (rst || (raw_state_sts == `LK_ST_RESET)) begin
        cfg_valid[s] <= 1'b0;
        cfg_count[s] <= 0;
      end else if ((raw_state_sts == `LK_ST_ACTIVE) && !cfg_valid[s]) begin
        if (cfg_count[s] >= cfg_delay[s]) cfg_valid[s] <= 1'b1;
        else cfg_count[s] <= cfg_count[s] + 1;
      end
    end
  end

  // Sideband model: per-direction queue with delay, one delivery a cycle
  // A scripted stack takes A's messages into script_log instead of B, drops
  // B's own and delivers to A only what the case sends.
  sb_entry_t sb_queue[SIDES][$];
  int sb_slow[STACKS];
  int sb_slow_from[SIDES][STACKS];
  longint sb_last_due[SIDES][STACKS];
  int ready_gap;
  bit script_on[STACKS];
  lm_msg_t script_log[$];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      automatic int d = 1 - s;
      automatic bit found = 0;
      if (rst) begin
        sb_queue[s].delete();
        for (int n = 0; n < STACKS; n++) sb_last_due[s][n] = 0;
        lm_tx_ready[s] <= 1'b0;
      end else begin
        // A raw Reset retrains the sideband, which loses what it carries
        if (raw_state_sts == `LK_ST_RESET) sb_queue[s].delete();
        if (lm_tx_valid[s] && lm_tx_ready[s] && script_on[lm_tx_stack[s]]) begin
          automatic lm_msg_t m;
          m.opc = lm_tx_opc[s];
          m.stack_index = lm_tx_stack[s];
          m.state = lm_tx_state[s];
          if (s == SIDE_A) script_log.push_back(m);
        end else if (lm_tx_valid[s] && lm_tx_ready[s] && (raw_state_sts != `LK_ST_RESET)) begin
          automatic sb_entry_t e;
          e.msg.opc = lm_tx_opc[s];
          e.msg.stack_index = lm_tx_stack[s];
          e.msg.state = lm_tx_state[s];
          // Keep each stack's messages in order, as the serial sideband does
          e.due = cycle + longint'(SB_DELAY) + longint'(sb_slow[lm_tx_stack[s]]) +
              longint'(sb_slow_from[s][lm_tx_stack[s]]);
          if (e.due <= sb_last_due[s][lm_tx_stack[s]]) e.due = sb_last_due[s][lm_tx_stack[s]] + 1;
          sb_last_due[s][lm_tx_stack[s]] = e.due;
          sb_queue[s].push_back(e);
        end
        lm_tx_ready[s] <= (ready_gap == 0) || (($urandom % ready_gap) != 0);
      end
      rx_lm_req[d]   <= 1'b0;
      rx_lm_rsp[d]   <= 1'b0;
      rx_lm_pmnak[d] <= 1'b0;
      rx_lm_stack[d] <= 1'b0;
      rx_lm_state[d] <= `LK_REQ_NOP;
      if (!rst) begin
        foreach (sb_queue[s][i]) begin
          if (!found && (sb_queue[s][i].due <= cycle)) begin
            found = 1;
            rx_lm_req[d]   <= sb_queue[s][i].msg.opc == `LK_OPC_LM_REQ;
            rx_lm_rsp[d]   <= sb_queue[s][i].msg.opc == `LK_OPC_LM_RSP;
            rx_lm_pmnak[d] <= sb_queue[s][i].msg.opc == `LK_OPC_LM_PMNAK;
            rx_lm_stack[d] <= sb_queue[s][i].msg.stack_index;
            rx_lm_state[d] <= sb_queue[s][i].msg.state;
            sb_queue[s].delete(i);
          end
        end
      end
    end
  end

  // Protocol layer stubs: receiver opens some cycles after the request
  logic ack_en[SIDES][STACKS];
  int ack_delay[SIDES][STACKS];
  int ack_count[SIDES][STACKS];
  logic auto_wake[SIDES][STACKS];
  logic [`LK_STATE_W-1:0] req_cmd[SIDES][STACKS];
  int req_cmd_seq[SIDES][STACKS];
  int req_seen_seq[SIDES][STACKS];

  for (genvar s = 0; s < SIDES; s++) begin : g_proto_side
    for (genvar n = 0; n < STACKS; n++) begin : g_proto_stack
      always @(posedge clk) begin
        if (rst || !rx_active_req[s][n]) begin
          rx_ack[s][n] <= 1'b0;
          ack_count[s][n] <= 0;
        end else if (ack_en[s][n] && !rx_ack[s][n]) begin
          if (ack_count[s][n] >= ack_delay[s][n]) rx_ack[s][n] <= 1'b1;
          else ack_count[s][n] <= ack_count[s][n] + 1;
        end
        // Follow the test's request, or wake when the partner wakes the stack
        if (req_cmd_seq[s][n] != req_seen_seq[s][n]) begin
          state_req[s][n] <= req_cmd[s][n];
          req_seen_seq[s][n] <= req_cmd_seq[s][n];
        end else if (!rst && auto_wake[s][n] && rx_active_req[s][n] &&
                     ((sts[s][n] == `LK_ST_L1) || (sts[s][n] == `LK_ST_L2))) begin
          state_req[s][n] <= `LK_ST_ACTIVE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------

  function automatic int opc_index(logic [`LK_OPC_W-1:0] opc);
    case (opc)
      `LK_OPC_LM_REQ: return 0;
      `LK_OPC_LM_RSP: return 1;
      default: return 2;
    endcase
  endfunction

  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    raw_seen <= raw_state_sts;
    if (trace && (raw_seen != raw_state_sts)) begin
      automatic string now = st_name(raw_state_sts);
      automatic string req_a = st_name(raw_state_req[SIDE_A]);
      automatic string req_b = st_name(raw_state_req[SIDE_B]);
      $display("[%0d] raw %s, requests %s %s", cycle, now, req_a, req_b);
    end
  end

  // Inputs as the DUT saw them when it loaded its message register
  logic [1:0] unacked_d[SIDES];
  logic [1:0] queue_empty_d[SIDES];
  logic rx_ack_d[SIDES][STACKS];
  logic [`LK_STATE_W-1:0] sts_d[SIDES][STACKS];
  logic lm_valid_d[SIDES];
  logic lm_taken_d[SIDES];
  logic asked_in_active[SIDES][STACKS];

  int raw_visits[16];
  int stack_visits[16];
  int soak_pm_naks;

  always @(posedge clk) begin
    if (!rst && (raw_seen != raw_state_sts)) raw_visits[raw_state_sts]++;
    for (int s = 0; s < SIDES; s++)
    for (int n = 0; n < STACKS; n++)
    if (!rst && (sts_d[s][n] != sts[s][n])) stack_visits[sts[s][n]]++;
  end

  int msg_count[SIDES][3][STACKS][16];
  int pm_nak_count[SIDES][STACKS];
  int flush_count[SIDES][STACKS];
  int timeout_count[SIDES];
  longint first_req_tick[SIDES][STACKS];
  longint timeout_tick[SIDES];
  logic par_done_q[SIDES];
  logic watch_rx_open;
  logic watch_active[SIDES][STACKS];
  logic watch_no_down_req;
  logic watch_no_linkreset_req;

  function automatic string st_name(logic [`LK_STATE_W-1:0] st);
    case (st)
      `LK_ST_RESET: return "RESET";
      `LK_ST_ACTIVE: return "ACTIVE";
      `LK_ST_L1: return "L1";
      `LK_ST_L2: return "L2";
      `LK_ST_LINKRESET: return "LINKRESET";
      `LK_ST_LINKERROR: return "LINKERROR";
      `LK_ST_RETRAIN: return "RETRAIN";
      `LK_ST_DISABLED: return "DISABLED";
      default: return $sformatf("0x%0h", st);
    endcase
  endfunction

  function automatic string side_name(int s);
    return (s == SIDE_A) ? "A" : "B";
  endfunction

  function automatic string where_is(int s, int n);
    return $sformatf("%s stack %0d", side_name(s), n);
  endfunction

  function automatic string msg_text(int o, logic [`LK_STATE_W-1:0] st);
    string kind = (o == 0) ? "REQ" : (o == 1) ? "RSP" : "PMNAK";
    return {kind, "(", st_name(st), ")"};
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endtask


  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      par_done_q[s] <= par_done[s];
      unacked_d[s]  <= unacked[s];
      queue_empty_d[s] <= queue_empty[s];
      lm_valid_d[s] <= lm_tx_valid[s];
      lm_taken_d[s] <= lm_tx_valid[s] && lm_tx_ready[s];
      for (int n = 0; n < STACKS; n++) begin
        rx_ack_d[s][n] <= rx_ack[s][n];
        sts_d[s][n] <= sts[s][n];
      end
      if (!rst) begin
        // Messages as they are loaded for the sideband
        if (lm_tx_valid[s] && (!lm_valid_d[s] || lm_taken_d[s])) begin
          automatic int o = opc_index(lm_tx_opc[s]);
          automatic int n = int'(lm_tx_stack[s]);
          if ((o == 1) && (lm_tx_state[s] == `LK_ST_ACTIVE) && !rx_ack_d[s][n])
            fail({where_is(s, n), " answered Active with its receiver closed"});
          if ((o == 0) && is_pm_req(lm_tx_state[s]) && unacked_d[s][n])
            fail({where_is(s, n), " asked ", st_name(lm_tx_state[s]), " with units unacked"});
          if ((o == 0) && is_pm_req(lm_tx_state[s]) && !queue_empty_d[s][n])
            fail({where_is(s, n), " asked ", st_name(lm_tx_state[s]), " with lanes queued"});
          if ((o == 1) && is_pm_req(lm_tx_state[s]) && unacked_d[s][n])
            fail({where_is(s, n), " granted ", st_name(lm_tx_state[s]), " with units unacked"});
          if ((o == 1) && is_pm_req(lm_tx_state[s]) && !queue_empty_d[s][n])
            fail({where_is(s, n), " granted ", st_name(lm_tx_state[s]), " with lanes queued"});
          if ((o != 2) && (lm_tx_state[s] == `LK_ST_ACTIVE) && unacked_d[s][n] &&
              ((sts_d[s][n] == `LK_ST_LINKRESET) || (sts_d[s][n] == `LK_ST_DISABLED)))
            fail({where_is(s, n), " sent an Active message in ", st_name(sts_d[s][n])});
        end

        // Messages handed to the sideband
        if (lm_tx_valid[s] && lm_tx_ready[s]) begin
          automatic int o = opc_index(lm_tx_opc[s]);
          automatic int n = int'(lm_tx_stack[s]);
          msg_count[s][o][n][lm_tx_state[s]]++;
          if (trace)
            $display("[%0d] %s sends %s", cycle, where_is(s, n), msg_text(o, lm_tx_state[s]));
          if ((o == 0) && (lm_tx_state[s] == `LK_ST_ACTIVE) && (first_req_tick[s][n] < 0))
            first_req_tick[s][n] = tick_count;
        end

        // A stack comes up only through its own Active request sent while raw
        // was Active, which is how it redoes the handshake after a retrain
        for (int n = 0; n < STACKS; n++) begin
          if ((sts[s][n] == `LK_ST_ACTIVE) && (sts_d[s][n] != `LK_ST_ACTIVE) &&
              !asked_in_active[s][n])
            fail({where_is(s, n), " went ACTIVE without its own request in this raw Active"});
          if ((raw_state_sts != `LK_ST_ACTIVE) || (sts[s][n] == `LK_ST_ACTIVE))
            asked_in_active[s][n] <= 1'b0;
          if (lm_tx_valid[s] && lm_tx_ready[s] && (opc_index(
                  lm_tx_opc[s]
              ) == 0) && (lm_tx_state[s] == `LK_ST_ACTIVE) && (int'(lm_tx_stack[s]) == n) &&
                  (raw_state_sts == `LK_ST_ACTIVE))
            asked_in_active[s][n] <= 1'b1;
        end

        // Pulses
        for (int n = 0; n < STACKS; n++) begin
          if (pm_nak[s][n]) pm_nak_count[s][n]++;
          if (stack_flush[s][n]) flush_count[s][n]++;
          if (watch_rx_open && !rx_active_req[s][n])
            fail($sformatf("%s stack %0d receiver closed during retrain", side_name(s), n));
          if (watch_active[s][n] && (sts[s][n] != `LK_ST_ACTIVE))
            fail({where_is(s, n), " left ACTIVE for ", st_name(sts[s][n])});
        end
        if (ue_hs_timeout[s]) begin
          timeout_count[s]++;
          timeout_tick[s] = tick_count;
        end

        // Retrain exit waits for the parity negotiation
        if ((raw_state_sts == `LK_ST_RETRAIN) && (raw_state_req[s] == `LK_ST_ACTIVE) &&
            (!par_done_q[s] || par_owed[s]))
          fail({side_name(s), " requested retrain exit before the parity negotiation ended"});

        // A transmitter opens only while its stack is Active
        for (int n = 0; n < STACKS; n++)
        if (stack_tx_open[s][n] && (sts[s][n] != `LK_ST_ACTIVE))
          fail({where_is(s, n), " transmitter open in ", st_name(sts[s][n])});

        // A stack enters LinkError only after the raw status that it decodes shows it
        for (int n = 0; n < STACKS; n++)
        if ((sts[s][n] == `LK_ST_LINKERROR) && (sts_d[s][n] != `LK_ST_LINKERROR) &&
            (raw_seen != `LK_ST_LINKERROR))
          fail({where_is(s, n), " entered LINKERROR while raw was ", st_name(raw_seen)});

        // A transmitter opens only toward an open receiver. LinkError reaches
        // the two sides a few cycles apart, so it is left out, and so is a
        // scripted stack, whose partner is not side B's.
        for (int n = 0; n < STACKS; n++)
        if (stack_tx_open[s][n] && !stack_rx_open[1-s][n] && !script_on[n] &&
              !raw_linkerror_req[SIDE_A] && !raw_linkerror_req[SIDE_B] &&
              (raw_state_sts != `LK_ST_LINKERROR))
          fail({where_is(s, n), " transmitter open toward a closed receiver"});

        if (watch_no_linkreset_req && (raw_state_req[s] == `LK_ST_LINKRESET))
          fail($sformatf("%s requested raw LINKRESET with a stack Disabled", side_name(s)));

        if (watch_no_down_req && ((raw_state_req[s] == `LK_ST_LINKRESET) ||
                                  (raw_state_req[s] == `LK_ST_DISABLED)))
          fail({side_name(s), " requested raw ", st_name(raw_state_req[s]), " with a stack up"});
      end
    end
  end

  // Watchdog
  longint watchdog_cycles;
  initial if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_CYCLES;

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("[%0d] ERROR: watchdog expired", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  task automatic check(bit cond, string msg);
    if (!cond) fail(msg);
  endtask

  task automatic step(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_sts(int s, int n, logic [`LK_STATE_W-1:0] st, int limit);
    int i = 0;
    while ((sts[s][n] !== st) && (i < limit)) begin
      @(posedge clk);
      i++;
    end
    if (sts[s][n] !== st) begin
      string now = st_name(sts[s][n]);
      string want = st_name(st);
      fail($sformatf("%s is %s, expected %s within %0d cycles", where_is(s, n), now, want, limit));
    end
  endtask

  task automatic wait_all(logic [`LK_STATE_W-1:0] st0, logic [`LK_STATE_W-1:0] st1, int limit);
    for (int s = 0; s < SIDES; s++) begin
      wait_sts(s, 0, st0, limit);
      wait_sts(s, 1, st1, limit);
    end
  endtask

  task automatic wait_raw(logic [`LK_STATE_W-1:0] st, int limit);
    int i = 0;
    while ((raw_state_sts !== st) && (i < limit)) begin
      @(posedge clk);
      i++;
    end
    if (raw_state_sts !== st) begin
      automatic string now = st_name(raw_state_sts);
      fail($sformatf("raw is %s, expected %s within %0d cycles", now, st_name(st), limit));
    end
  endtask

  task automatic expect_sts(int s, int n, logic [`LK_STATE_W-1:0] st, string why);
    if (sts[s][n] !== st) begin
      string now = st_name(sts[s][n]);
      string want = st_name(st);
      fail($sformatf("%s: %s is %s, expected %s", why, where_is(s, n), now, want));
    end
  endtask

  task automatic post_req(int s, int n, logic [`LK_STATE_W-1:0] st);
    req_cmd[s][n] = st;
    req_cmd_seq[s][n]++;
  endtask

  task automatic set_req(int s, int n, logic [`LK_STATE_W-1:0] st);
    @(posedge clk);
    post_req(s, n, st);
    @(posedge clk);
  endtask

  // A new Active request: the protocol layer lets go of the old one first
  task automatic request_active(int s, int n);
    set_req(s, n, `LK_REQ_NOP);
    set_req(s, n, `LK_ST_ACTIVE);
  endtask

  typedef enum int {
    PULSE_CTRL_RETRAIN,
    PULSE_RETRAIN_REQ,
    PULSE_PHY_UE,
    PULSE_CAP_FAIL,
    PULSE_PAR_TIMEOUT,
    PULSE_ACK_WINDOW
  } pulse_kind_e;

  task automatic drive_pulse(pulse_kind_e kind, int s, logic value);
    case (kind)
      PULSE_CTRL_RETRAIN: ctrl_retrain[s] <= value;
      PULSE_RETRAIN_REQ: retrain_req[s] <= value;
      PULSE_PHY_UE: phy_ue[s] <= value;
      PULSE_CAP_FAIL: cap_fail[s] <= value;
      PULSE_PAR_TIMEOUT: par_timeout[s] <= value;
      default: ue_ack_window[s] <= value;
    endcase
  endtask

  // Drive one input high for exactly one cycle
  task automatic pulse(pulse_kind_e kind, int s);
    @(posedge clk);
    drive_pulse(kind, s, 1'b1);
    @(posedge clk);
    drive_pulse(kind, s, 1'b0);
  endtask

  function automatic int sent(int s, int o, int n, logic [`LK_STATE_W-1:0] st);
    return msg_count[s][o][n][st];
  endfunction

  function automatic int requests_sent(int s);
    int total = 0;
    for (int n = 0; n < STACKS; n++) for (int t = 0; t < 16; t++) total += msg_count[s][0][n][t];
    return total;
  endfunction

  // Send a message from the scripted partner to A's stack n
  task automatic script_send(int n, logic [`LK_OPC_W-1:0] opc, logic [`LK_STATE_W-1:0] st);
    sb_entry_t e;
    e.msg.opc = opc;
    e.msg.stack_index = 1'(n);
    e.msg.state = st;
    e.due = cycle + longint'(SB_DELAY);
    if (e.due <= sb_last_due[SIDE_B][n]) e.due = sb_last_due[SIDE_B][n] + 1;
    sb_last_due[SIDE_B][n] = e.due;
    sb_queue[SIDE_B].push_back(e);
    if (trace) $display("[%0d] partner of A%0d sends %s", cycle, n, msg_text(opc_index(opc), st));
  endtask

  // Wait for A's next message on a scripted stack and compare it
  task automatic script_expect(int n, logic [`LK_OPC_W-1:0] opc, logic [`LK_STATE_W-1:0] st,
                               int limit, string why);
    int i = 0;
    lm_msg_t m;
    string want = msg_text(opc_index(opc), st);
    while ((script_log.size() == 0) && (i < limit)) begin
      @(posedge clk);
      i++;
    end
    if (script_log.size() == 0) begin
      fail($sformatf("%s: A%0d sent no %s within %0d cycles", why, n, want, limit));
      return;
    end
    m = script_log.pop_front();
    if ((m.opc != opc) || (m.state != st) || (int'(m.stack_index) != n))
      fail($sformatf("%s: A%0d sent %s for stack %0d, expected %s", why, n,
                     msg_text(opc_index(m.opc), m.state), m.stack_index, want));
  endtask

  // Check that A sends nothing on a scripted stack for a while
  task automatic script_quiet(int n, int cycles, string why);
    step(cycles);
    while (script_log.size() != 0) begin
      automatic lm_msg_t m = script_log.pop_front();
      fail($sformatf("%s: A%0d sent %s", why, n, msg_text(opc_index(m.opc), m.state)));
    end
  endtask

  // Wake A's scripted stack as a partner that follows the ACTIVE handshake
  task automatic script_wake(int n, string why);
    script_expect(n, `LK_OPC_LM_REQ, `LK_ST_ACTIVE, 200, why);
    script_send(n, `LK_OPC_LM_RSP, `LK_ST_ACTIVE);
    script_send(n, `LK_OPC_LM_REQ, `LK_ST_ACTIVE);
    script_expect(n, `LK_OPC_LM_RSP, `LK_ST_ACTIVE, 200, why);
    wait_sts(SIDE_A, n, `LK_ST_ACTIVE, 100);
    step(2);
    check(stack_tx_open[SIDE_A][n], $sformatf("%s: A%0d port closed after the wake", why, n));
  endtask

  task automatic clear_counts();
    for (int s = 0; s < SIDES; s++) begin
      timeout_count[s] = 0;
      timeout_tick[s]  = -1;
      for (int n = 0; n < STACKS; n++) begin
        pm_nak_count[s][n] = 0;
        flush_count[s][n] = 0;
        first_req_tick[s][n] = -1;
        for (int o = 0; o < 3; o++) for (int t = 0; t < 16; t++) msg_count[s][o][n][t] = 0;
      end
    end
  endtask

  // Reset everything and leave the protocol layers idle
  task automatic reset_all(logic [1:0] stack_en);
    rst <= 1'b1;
    cfg_stack_en <= stack_en;
    phy_force <= 1'b0;
    phy_force_state <= `LK_ST_RESET;
    le_delay = 2;
    ready_gap <= 4;
    watch_rx_open <= 1'b0;
    watch_no_down_req <= 1'b0;
    watch_no_linkreset_req <= 1'b0;
    script_log.delete();
    for (int n = 0; n < STACKS; n++) begin
      sb_slow[n] = 0;
      script_on[n] = 1'b0;
    end
    for (int s = 0; s < SIDES; s++) begin
      for (int n = 0; n < STACKS; n++) sb_slow_from[s][n] = 0;
      ctrl_link_en[s] <= 1'b1;
      ctrl_retrain[s] <= 1'b0;
      phy_retrain_req[s] <= 1'b0;
      phy_ue[s] <= 1'b0;
      retrain_req[s] <= 1'b0;
      ue_ack_window[s] <= 1'b0;
      cap_fail[s] <= 1'b0;
      par_timeout[s] <= 1'b0;
      par_hold[s] <= 1'b0;
      unacked[s] <= 2'b00;
      queue_empty[s] <= 2'b11;
      cfg_delay[s] = (s == SIDE_A) ? 6 : 30;
      for (int n = 0; n < STACKS; n++) begin
        post_req(s, n, `LK_REQ_NOP);
        ack_en[s][n] <= 1'b1;
        ack_delay[s][n] = 3 + 5 * s + 7 * n;
        auto_wake[s][n] <= 1'b0;
        watch_active[s][n] <= 1'b0;
      end
    end
    repeat (5) @(posedge clk);
    clear_counts();
    for (int s = 0; s < SIDES; s++) begin
      check(raw_state_req[s] == `LK_REQ_NOP, "raw_state_req not NOP in reset");
      check(!lm_tx_valid[s], "lm_tx_valid high in reset");
      check(!tx_may_send[s], "tx_may_send high in reset");
    end
    rst <= 1'b0;
    #0.1;
    for (int s = 0; s < SIDES; s++) begin
      check(raw_state_req[s] == `LK_REQ_NOP, "raw_state_req not NOP after reset");
      check(!lm_tx_valid[s], "lm_tx_valid high in the first cycle after reset");
      check((sts[s][0] == `LK_ST_RESET) && (sts[s][1] == `LK_ST_RESET),
            "stack not RESET after reset");
    end
  endtask

  // Bring both sides up on the enabled stacks
  task automatic bring_up();
    @(posedge clk);
    for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) post_req(s, n, `LK_REQ_NOP);
    step(2);
    for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) post_req(s, n, `LK_ST_ACTIVE);
    wait_raw(`LK_ST_ACTIVE, 400);
    for (int s = 0; s < SIDES; s++)
      for (int n = 0; n < STACKS; n++) if (cfg_stack_en[n]) wait_sts(s, n, `LK_ST_ACTIVE, 600);
  endtask

  // ---------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------

  task automatic case_one_stack();
    $display("[%0d] case: bring-up of one stack", cycle);
    reset_all(2'b01);
    bring_up();
    step(300);
    for (int s = 0; s < SIDES; s++) begin
      expect_sts(s, 0, `LK_ST_ACTIVE, "one stack");
      expect_sts(s, 1, `LK_ST_RESET, "stack not negotiated");
      check(tx_may_send[s], "tx_may_send low with one stack up");
      check(stack_tx_open[s] == 2'b01, "stack_tx_open wrong with one stack");
      check(stack_rx_open[s] == 2'b01, "stack_rx_open wrong with one stack");
      check(!rx_active_req[s][1], "receive-active asked on a stack not negotiated");
      for (int o = 0; o < 3; o++)
      for (int t = 0; t < 16; t++)
      check(msg_count[s][o][1][t] == 0, "message sent for a stack not negotiated");
    end
  endtask

  task automatic case_staggered();
    $display("[%0d] case: bring-up of both stacks at different times", cycle);
    reset_all(2'b11);
    ack_delay[SIDE_B][0] = 60;
    post_req(SIDE_A, 0, `LK_ST_ACTIVE);
    wait_raw(`LK_ST_ACTIVE, 400);
    step(300);
    // A's stack 0 request was answered, but B's side has not asked yet
    expect_sts(SIDE_A, 0, `LK_ST_RESET, "A0 up before B0 asked");
    check(!stack_tx_open[SIDE_A][0], "A0 transmitter open before A0 is Active");
    check(!stack_rx_open[SIDE_A][0], "A0 receiver open before B asked");
    check(stack_rx_open[SIDE_B][0], "B0 receiver not open after answering A");
    check(rx_active_req[SIDE_B][0], "B0 receive-active not asked");
    check(!tx_may_send[SIDE_A] || (sts[SIDE_A][0] != `LK_ST_RETRAIN), "tx_may_send wrong");
    set_req(SIDE_B, 1, `LK_ST_ACTIVE);
    step(200);
    expect_sts(SIDE_B, 1, `LK_ST_RESET, "B1 up alone");
    set_req(SIDE_A, 1, `LK_ST_ACTIVE);
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 400);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 400);
    expect_sts(SIDE_A, 0, `LK_ST_RESET, "A0 up before B0 asked");
    set_req(SIDE_B, 0, `LK_ST_ACTIVE);
    wait_sts(SIDE_B, 0, `LK_ST_ACTIVE, 400);
    wait_sts(SIDE_A, 0, `LK_ST_ACTIVE, 400);
    for (int s = 0; s < SIDES; s++) begin
      check(tx_may_send[s], "tx_may_send low after bring-up");
      check(stack_tx_open[s] == 2'b11, "transmitters not open after bring-up");
      check(sent(s, 0, 0, `LK_ST_ACTIVE) == 1, "Active requested more than once");
    end
  endtask

  task automatic case_retrain_slow();
    $display("[%0d] case: retrain in mid-traffic with stack 1 slow", cycle);
    unacked[SIDE_A] <= 2'b11;
    unacked[SIDE_B] <= 2'b11;
    sb_slow[1] = 600;
    par_hold[SIDE_A] <= 1'b1;
    watch_rx_open <= 1'b1;
    pulse(PULSE_CTRL_RETRAIN, SIDE_A);
    wait_raw(`LK_ST_RETRAIN, 50);
    wait_all(`LK_ST_RETRAIN, `LK_ST_RETRAIN, 5);
    for (int s = 0; s < SIDES; s++) check(!tx_may_send[s], "tx_may_send high in retrain");
    step(300);
    check(raw_state_sts == `LK_ST_RETRAIN, "raw left retrain before par_done");
    par_hold[SIDE_A] <= 1'b0;
    wait_raw(`LK_ST_ACTIVE, 100);
    wait_sts(SIDE_A, 0, `LK_ST_ACTIVE, 200);
    wait_sts(SIDE_B, 0, `LK_ST_ACTIVE, 200);
    step(200);
    for (int s = 0; s < SIDES; s++) begin
      expect_sts(s, 1, `LK_ST_RETRAIN, "slow stack");
      check(!tx_may_send[s], "tx_may_send high with stack 1 still in retrain");
    end
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 2500);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 2500);
    step(2);
    for (int s = 0; s < SIDES; s++) begin
      check(tx_may_send[s], "tx_may_send low after retrain");
      check(!raw_linkerror_req[s], "LinkError during retrain");
    end
    watch_rx_open <= 1'b0;
    sb_slow[1] = 0;
    unacked[SIDE_A] <= 2'b00;
    unacked[SIDE_B] <= 2'b00;

    $display("[%0d] case: retrain by replay rollover and by PHY request", cycle);
    pulse(PULSE_RETRAIN_REQ, SIDE_B);
    wait_raw(`LK_ST_RETRAIN, 50);
    wait_raw(`LK_ST_ACTIVE, 200);
    wait_all(`LK_ST_ACTIVE, `LK_ST_ACTIVE, 300);
    @(posedge clk);
    phy_retrain_req[SIDE_A] <= 1'b1;
    wait_raw(`LK_ST_RETRAIN, 50);
    phy_retrain_req[SIDE_A] <= 1'b0;
    wait_raw(`LK_ST_ACTIVE, 200);
    wait_all(`LK_ST_ACTIVE, `LK_ST_ACTIVE, 300);
    for (int s = 0; s < SIDES; s++) check(tx_may_send[s], "tx_may_send low after retrain");
  endtask

  task automatic case_l1_one_stack();
    $display("[%0d] case: L1 on stack 1 while stack 0 stays active", cycle);
    clear_counts();
    watch_active[SIDE_A][0] <= 1'b1;
    watch_active[SIDE_B][0] <= 1'b1;
    unacked[SIDE_A] <= 2'b10;
    set_req(SIDE_A, 1, `LK_ST_L1);
    step(5);
    set_req(SIDE_B, 1, `LK_ST_L1);
    step(300);
    check(sent(SIDE_A, 0, 1, `LK_ST_L1) == 0, "A asked L1 with units unacked");
    check(sent(SIDE_B, 0, 1, `LK_ST_L1) == 1, "B did not ask L1");
    check(sent(SIDE_A, 1, 1, `LK_ST_L1) == 0, "A granted B's L1 with units unacked");
    expect_sts(SIDE_A, 1, `LK_ST_ACTIVE, "L1 waits for unacked");
    expect_sts(SIDE_B, 1, `LK_ST_ACTIVE, "L1 waits for the partner");
    check(!stack_tx_open[SIDE_A][1], "A1 transmitter open while entering L1");
    unacked[SIDE_A] <= 2'b00;
    wait_sts(SIDE_A, 1, `LK_ST_L1, 200);
    wait_sts(SIDE_B, 1, `LK_ST_L1, 200);
    check(sent(SIDE_A, 1, 1, `LK_ST_L1) == 1, "A did not grant B's L1 once drained");
    check(sent(SIDE_A, 0, 1, `LK_ST_L1) == 0, "A asked L1 although its grant stood in");
    step(200);
    check(raw_state_sts == `LK_ST_ACTIVE, "raw left ACTIVE with stack 0 up");
    for (int s = 0; s < SIDES; s++) begin
      check(tx_may_send[s], "tx_may_send low with stack 1 in L1");
      check(stack_tx_open[s] == 2'b01, "stack 1 transmitter open in L1");
      check(stack_rx_open[s] == 2'b01, "stack 1 receiver open in L1");
      check(!rx_active_req[s][1], "stack 1 receive-active asked in L1");
      check(pm_nak_count[s][1] == 0, "PM-NAK during agreed L1");
    end

    $display("[%0d] case: wake stack 1 from L1", cycle);
    auto_wake[SIDE_B][1] <= 1'b1;
    set_req(SIDE_A, 1, `LK_ST_ACTIVE);
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 300);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 300);
    auto_wake[SIDE_B][1] <= 1'b0;
    step(50);
    for (int s = 0; s < SIDES; s++) begin
      check(pm_nak_count[s][1] == 0, "PM-NAK during wake");
      check(stack_tx_open[s] == 2'b11, "transmitters not open after wake");
    end
    watch_active[SIDE_A][0] <= 1'b0;
    watch_active[SIDE_B][0] <= 1'b0;

    $display("[%0d] case: raw L1 with both stacks, then wake stack 0 alone", cycle);
    for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) set_req(s, n, `LK_ST_L1);
    wait_all(`LK_ST_L1, `LK_ST_L1, 400);
    wait_raw(`LK_ST_L1, 100);
    step(2);
    for (int s = 0; s < SIDES; s++) check(!tx_may_send[s], "tx_may_send high in raw L1");
    step(100);
    auto_wake[SIDE_B][0] <= 1'b1;
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    wait_raw(`LK_ST_ACTIVE, 100);
    wait_sts(SIDE_A, 0, `LK_ST_ACTIVE, 300);
    wait_sts(SIDE_B, 0, `LK_ST_ACTIVE, 300);
    auto_wake[SIDE_B][0] <= 1'b0;
    step(400);
    check(raw_state_sts == `LK_ST_ACTIVE, "raw went back to L1 with stack 0 awake");
    for (int s = 0; s < SIDES; s++) begin
      expect_sts(s, 1, `LK_ST_L1, "stack 1 woke with stack 0");
      check(tx_may_send[s], "tx_may_send low after wake");
    end

    $display("[%0d] case: raw L2 with both stacks, then wake", cycle);
    for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) set_req(s, n, `LK_ST_L2);
    wait_sts(SIDE_A, 0, `LK_ST_L2, 400);
    wait_sts(SIDE_B, 0, `LK_ST_L2, 400);
    // Stack 1 stays in L1 until it wakes, so the link goes to L1, not L2
    wait_raw(`LK_ST_L1, 100);
    for (int s = 0; s < SIDES; s++) set_req(s, 1, `LK_ST_ACTIVE);
    wait_raw(`LK_ST_ACTIVE, 100);
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 300);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 300);
    for (int s = 0; s < SIDES; s++) set_req(s, 1, `LK_ST_L2);
    wait_sts(SIDE_A, 1, `LK_ST_L2, 400);
    wait_sts(SIDE_B, 1, `LK_ST_L2, 400);
    wait_raw(`LK_ST_L2, 100);
    for (int s = 0; s < SIDES; s++) begin
      auto_wake[s][0] <= 1'b1;
      auto_wake[s][1] <= 1'b1;
    end
    set_req(SIDE_B, 1, `LK_ST_ACTIVE);
    set_req(SIDE_B, 0, `LK_ST_ACTIVE);
    wait_raw(`LK_ST_ACTIVE, 100);
    wait_all(`LK_ST_ACTIVE, `LK_ST_ACTIVE, 400);
    for (int s = 0; s < SIDES; s++) begin
      auto_wake[s][0] <= 1'b0;
      auto_wake[s][1] <= 1'b0;
      check(pm_nak_count[s][0] + pm_nak_count[s][1] == 0, "PM-NAK in agreed power states");
    end
  endtask

  task automatic case_stale_answer();
    int answers;
    $display("[%0d] case: Active request crossing a LinkReset request in retrain", cycle);
    clear_counts();
    sb_slow_from[SIDE_B][1] = 300;
    ack_delay[SIDE_B][1] = 200;
    par_hold[SIDE_A] <= 1'b1;
    pulse(PULSE_CTRL_RETRAIN, SIDE_A);
    wait_raw(`LK_ST_RETRAIN, 50);
    step(5);
    set_req(SIDE_B, 1, `LK_ST_LINKRESET);
    step(10);
    par_hold[SIDE_A] <= 1'b0;
    wait_raw(`LK_ST_ACTIVE, 100);
    // A asks Active on stack 1 before B's LinkReset request reaches it
    wait_sts(SIDE_A, 1, `LK_ST_LINKRESET, 600);
    request_active(SIDE_A, 1);
    step(20);
    wait_sts(SIDE_B, 1, `LK_ST_LINKRESET, 600);
    request_active(SIDE_B, 1);
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 1500);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 1500);
    answers = sent(SIDE_B, 1, 1, `LK_ST_ACTIVE);
    check(answers == 1, $sformatf("B answered Active %0d times, expected once", answers));
    sb_slow_from[SIDE_B][1] = 0;
    ack_delay[SIDE_B][1] = 10;
  endtask

  task automatic case_pm_waits_for_acks();
    longint start_tick;
    $display("[%0d] case: L1 request held by unacked units for longer than the timeout", cycle);
    clear_counts();
    unacked[SIDE_A] <= 2'b01;
    set_req(SIDE_A, 0, `LK_ST_L1);
    start_tick = tick_count;
    while (tick_count < start_tick + longint'(`LK_TIMEOUT_TICKS) + 100) @(posedge clk);
    check(timeout_count[SIDE_A] == 0, "timeout while the L1 request waited for acks");
    check(sent(SIDE_A, 0, 0, `LK_ST_L1) == 0, "L1 requested with units unacked");
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, "L1 waiting for acks");
    unacked[SIDE_A] <= 2'b00;
    step(200);
    check(pm_nak_count[SIDE_A][0] == 1, "L1 request not refused after the acks came");
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    step(20);
  endtask

  task automatic case_pm_waits_for_queue();
    $display("[%0d] case: L1 request held by lanes left in the queue", cycle);
    clear_counts();
    queue_empty[SIDE_A] <= 2'b10;
    set_req(SIDE_A, 0, `LK_ST_L1);
    set_req(SIDE_B, 0, `LK_ST_L1);
    step(300);
    check(sent(SIDE_A, 0, 0, `LK_ST_L1) == 0, "A0 asked L1 with lanes queued");
    check(sent(SIDE_B, 0, 0, `LK_ST_L1) == 1, "B0 did not ask L1");
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, "L1 waits for the queue");
    check(!stack_tx_open[SIDE_A][0], "A0 port open while its L1 request waits");
    check(stack_tx_drain[SIDE_A][0], "A0 queue not draining while its L1 request waits");
    check(!stack_tx_drain[SIDE_A][1], "A1 draining without a power request");
    queue_empty[SIDE_A] <= 2'b11;
    wait_sts(SIDE_A, 0, `LK_ST_L1, 200);
    wait_sts(SIDE_B, 0, `LK_ST_L1, 200);
    check(sent(SIDE_A, 1, 0, `LK_ST_L1) == 1, "A0 did not grant L1 once its queue was empty");
    check(sent(SIDE_A, 0, 0, `LK_ST_L1) == 0, "A0 asked L1 although its grant stood in");
    for (int s = 0; s < SIDES; s++) check(!stack_tx_drain[s][0], "stack 0 draining in L1");
    auto_wake[SIDE_B][0] <= 1'b1;
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    wait_sts(SIDE_A, 0, `LK_ST_ACTIVE, 300);
    wait_sts(SIDE_B, 0, `LK_ST_ACTIVE, 300);
    auto_wake[SIDE_B][0] <= 1'b0;
    set_req(SIDE_B, 0, `LK_ST_ACTIVE);
    step(50);
    for (int s = 0; s < SIDES; s++) check(stack_tx_open[s][0], "stack 0 transmitter not open after wake");
  endtask

  // Start a case of side A's stack 0 against a scripted partner, with stack 1
  // keeping the raw interface ACTIVE
  task automatic script_begin(string why, string what);
    reset_all(2'b11);
    bring_up();
    clear_counts();
    script_on[0] = 1'b1;
    $display("[%0d] case: %s against a scripted partner, %s", cycle, why, what);
  endtask

  // End a scripted case with the PM-NAK pulses it expects and no timeout
  task automatic script_end(string why, int naks);
    check(pm_nak_count[SIDE_A][0] == naks,
          $sformatf("%s: A0 pulsed pm_nak %0d times, expected %0d", why,
                    pm_nak_count[SIDE_A][0], naks));
    check(timeout_count[SIDE_A] == 0, {why, ": handshake timeout"});
  endtask

  // The scripted partner follows the power rule as written. A0 is ACTIVE and
  // open at the start of each case.
  task automatic case_pm_scripted();
    string why;

    // The partner asks L1 and is refused, so it does not ask again. A's own
    // L1 request is granted and must be enough.
    why = "case A";
    script_begin(why, "A0 asks L1 after refusing the partner's request");
    script_send(0, `LK_OPC_LM_REQ, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_PMNAK, `LK_ST_L1, 100, why);
    step(200);
    set_req(SIDE_A, 0, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L1, 200, why);
    check(!stack_tx_open[SIDE_A][0], {why, ": A0 port open with its L1 request out"});
    script_send(0, `LK_OPC_LM_RSP, `LK_ST_L1);
    wait_sts(SIDE_A, 0, `LK_ST_L1, 100);
    script_quiet(0, 300, why);
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_wake(0, why);
    script_end(why, 0);

    // The partner's own L1 request waited behind unacknowledged units, and its
    // layer asked ACTIVE before the request left, so it only answers.
    why = "case B";
    script_begin(why, "the partner grants A0's L1 and sends no request");
    set_req(SIDE_A, 0, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L1, 200, why);
    script_send(0, `LK_OPC_LM_RSP, `LK_ST_L1);
    wait_sts(SIDE_A, 0, `LK_ST_L1, 100);
    script_quiet(0, 300, why);
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_wake(0, why);
    script_end(why, 0);

    // A grant waits for the drain, and the answer stands in for A's own request
    why = "grant after the drain";
    script_begin(why, "the partner asks L1 while A0 has units unacked");
    unacked[SIDE_A] <= 2'b01;
    set_req(SIDE_A, 0, `LK_ST_L1);
    step(20);
    check(!stack_tx_open[SIDE_A][0], {why, ": A0 port open while it asks L1"});
    script_send(0, `LK_OPC_LM_REQ, `LK_ST_L1);
    script_quiet(0, 200, why);
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, why);
    check(!stack_tx_open[SIDE_A][0], {why, ": A0 port open while its grant drains"});
    check(stack_tx_drain[SIDE_A][0], {why, ": A0 queue not draining for its grant"});
    unacked[SIDE_A] <= 2'b00;
    script_expect(0, `LK_OPC_LM_RSP, `LK_ST_L1, 100, why);
    expect_sts(SIDE_A, 0, `LK_ST_L1, {why, ": LM_RSP left"});
    script_quiet(0, 100, why);
    check(sent(SIDE_A, 0, 0, `LK_ST_L1) == 0, {why, ": A0 asked L1 although its grant stood in"});
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_wake(0, why);
    script_end(why, 0);

    // The layer changes during the grant's drain
    why = "grant withdrawn";
    script_begin(why, "A0's layer asks ACTIVE while its grant drains");
    unacked[SIDE_A] <= 2'b01;
    set_req(SIDE_A, 0, `LK_ST_L1);
    step(20);
    script_send(0, `LK_OPC_LM_REQ, `LK_ST_L1);
    step(50);
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_expect(0, `LK_OPC_LM_PMNAK, `LK_ST_L1, 100, why);
    step(5);
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, why);
    check(stack_tx_open[SIDE_A][0], {why, ": A0 port not reopened"});
    unacked[SIDE_A] <= 2'b00;
    script_quiet(0, 200, why);
    script_end(why, 0);

    // Crossing requests: A grants the partner's and enters on its own LM_RSP.
    // Its request stays outstanding, so the wake waits for the partner's late
    // LM_PMNAK, which changes nothing.
    why = "crossing";
    script_begin(why, "the requests for L1 cross and the partner refuses late");
    set_req(SIDE_A, 0, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L1, 200, why);
    script_send(0, `LK_OPC_LM_REQ, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_RSP, `LK_ST_L1, 50, why);
    expect_sts(SIDE_A, 0, `LK_ST_L1, {why, ": LM_RSP left"});
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_quiet(0, 100, {why, ", wake with the L1 request outstanding"});
    script_send(0, `LK_OPC_LM_PMNAK, `LK_ST_L1);
    script_wake(0, why);
    script_end(why, 0);

    // A request for another state than A's own outstanding one is refused
    why = "other state";
    script_begin(why, "the partner asks L1 while A0's L2 request is out");
    set_req(SIDE_A, 0, `LK_ST_L2);
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L2, 200, why);
    set_req(SIDE_A, 0, `LK_ST_L1);
    script_send(0, `LK_OPC_LM_REQ, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_PMNAK, `LK_ST_L1, 50, why);
    script_send(0, `LK_OPC_LM_PMNAK, `LK_ST_L2);
    step(30);
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, why);
    check(pm_nak_count[SIDE_A][0] == 1, {why, ": A0 did not pulse pm_nak once"});
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L1, 200, why);
    script_send(0, `LK_OPC_LM_PMNAK, `LK_ST_L1);
    script_quiet(0, 200, {why, ", after a refusal of L1"});
    check(stack_tx_open[SIDE_A][0], {why, ": A0 port closed after the refusals"});
    script_end(why, 2);

    // Answers without a request, or for another state, are dropped
    why = "stale answers";
    script_begin(why, "LM_RSP without a request and for another state");
    script_send(0, `LK_OPC_LM_RSP, `LK_ST_L1);
    step(30);
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, {why, ": LM_RSP without a request"});
    check(stack_tx_open[SIDE_A][0], {why, ": A0 port closed by an LM_RSP without a request"});
    set_req(SIDE_A, 0, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L1, 200, why);
    script_send(0, `LK_OPC_LM_RSP, `LK_ST_L2);
    script_quiet(0, 30, why);
    expect_sts(SIDE_A, 0, `LK_ST_ACTIVE, {why, ": LM_RSP for another state"});
    script_send(0, `LK_OPC_LM_RSP, `LK_ST_L1);
    wait_sts(SIDE_A, 0, `LK_ST_L1, 100);
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_wake(0, why);
    script_end(why, 0);

    // A retrain keeps a request that has left. B's own stack 0 is left out
    // of the sideband and cannot finish its retrain, so a reset follows.
    why = "retrain";
    script_begin(why, "A0's L1 request is answered after a retrain");
    set_req(SIDE_A, 0, `LK_ST_L1);
    script_expect(0, `LK_OPC_LM_REQ, `LK_ST_L1, 200, why);
    pulse(PULSE_CTRL_RETRAIN, SIDE_A);
    wait_raw(`LK_ST_RETRAIN, 50);
    step(2);
    expect_sts(SIDE_A, 0, `LK_ST_RETRAIN, why);
    wait_raw(`LK_ST_ACTIVE, 200);
    script_quiet(0, 100, {why, ", ACTIVE handshake with the L1 request outstanding"});
    expect_sts(SIDE_A, 0, `LK_ST_RETRAIN, why);
    script_send(0, `LK_OPC_LM_RSP, `LK_ST_L1);
    wait_sts(SIDE_A, 0, `LK_ST_L1, 100);
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    script_wake(0, why);
    script_end(why, 0);
    reset_all(2'b11);
    bring_up();
  endtask

  task automatic case_pm_nak();
    int naks;
    $display("[%0d] case: PM-NAK", cycle);
    clear_counts();
    watch_active[SIDE_A][0] <= 1'b1;
    watch_active[SIDE_B][0] <= 1'b1;
    set_req(SIDE_A, 0, `LK_ST_L1);
    step(400);
    naks = pm_nak_count[SIDE_A][0];
    check(naks == 1, $sformatf("A0 saw %0d PM-NAK pulses, expected 1", naks));
    check(sent(SIDE_A, 0, 0, `LK_ST_L1) == 1, "A0 asked L1 again after a PM-NAK");
    check(sent(SIDE_B, 2, 0, `LK_ST_L1) == 1, "B0 did not send PM-NAK");
    check(stack_tx_open[SIDE_A][0], "A0 transmitter not reopened after PM-NAK");
    check(pm_nak_count[SIDE_B][0] == 0, "PM-NAK pulse on the answering side");
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    step(20);
    set_req(SIDE_A, 0, `LK_ST_L2);
    step(400);
    check(pm_nak_count[SIDE_A][0] == 2, "second request not refused");
    set_req(SIDE_A, 0, `LK_ST_ACTIVE);
    step(20);
    watch_active[SIDE_A][0] <= 1'b0;
    watch_active[SIDE_B][0] <= 1'b0;
  endtask

  task automatic case_linkreset_in_retrain();
    $display("[%0d] case: LinkReset of stack 1 during retrain, units unacked", cycle);
    clear_counts();
    unacked[SIDE_A]  <= 2'b11;
    unacked[SIDE_B]  <= 2'b11;
    par_hold[SIDE_A] <= 1'b1;
    pulse(PULSE_CTRL_RETRAIN, SIDE_B);
    wait_raw(`LK_ST_RETRAIN, 50);
    wait_all(`LK_ST_RETRAIN, `LK_ST_RETRAIN, 5);
    set_req(SIDE_A, 1, `LK_ST_LINKRESET);
    wait_sts(SIDE_A, 1, `LK_ST_LINKRESET, 200);
    wait_sts(SIDE_B, 1, `LK_ST_LINKRESET, 200);
    check(raw_state_sts == `LK_ST_RETRAIN, "LinkReset was not negotiated during retrain");
    step(2);
    for (int s = 0; s < SIDES; s++) begin
      if (flush_count[s][1] != 1)
        fail($sformatf("%s flushed %0d times on LinkReset", where_is(s, 1), flush_count[s][1]));
      check(flush_count[s][0] == 0, "stack 0 flushed");
      check(stack_rx_consume[s] == 2'b10, "stack 1 receiver not consuming");
    end
    watch_no_down_req <= 1'b1;
    par_hold[SIDE_A]  <= 1'b0;
    wait_raw(`LK_ST_ACTIVE, 100);
    wait_sts(SIDE_A, 0, `LK_ST_ACTIVE, 200);
    wait_sts(SIDE_B, 0, `LK_ST_ACTIVE, 200);
    step(2);
    for (int s = 0; s < SIDES; s++)
      check(tx_may_send[s], "transmitter held with stack 1 in LinkReset");

    // A held Active request does not count
    step(100);
    for (int s = 0; s < SIDES; s++)
      check(sent(s, 0, 1, `LK_ST_ACTIVE) == 0, "held Active request left LinkReset");

    // Old units of stack 1 are still unacked on both sides
    request_active(SIDE_A, 1);
    request_active(SIDE_B, 1);
    step(500);
    for (int s = 0; s < SIDES; s++) begin
      expect_sts(s, 1, `LK_ST_LINKRESET, "stack 1 left LinkReset with units unacked");
      check(sent(s, 0, 1, `LK_ST_ACTIVE) == 0, "Active requested with units unacked");
      check(sent(s, 1, 1, `LK_ST_ACTIVE) == 0, "Active answered with units unacked");
      check(!rx_active_req[s][1], "receive-active asked with units unacked");
      check(stack_rx_consume[s][1], "receiver stopped consuming");
    end
    unacked[SIDE_A] <= 2'b00;
    step(300);
    check(sent(SIDE_A, 0, 1, `LK_ST_ACTIVE) == 1, "A1 did not ask Active");
    check(sent(SIDE_B, 1, 1, `LK_ST_ACTIVE) == 0, "B1 answered with units unacked");
    check(!rx_active_req[SIDE_B][1], "B1 receive-active asked with units unacked");
    unacked[SIDE_B] <= 2'b00;
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 300);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 300);
    watch_no_down_req <= 1'b0;
    for (int s = 0; s < SIDES; s++)
      check(stack_rx_consume[s] == 2'b00, "receiver still consuming after Active");
  endtask

  task automatic case_disabled_over_linkreset();
    $display("[%0d] case: Disabled over LinkReset on one stack", cycle);
    clear_counts();
    @(posedge clk);
    post_req(SIDE_A, 0, `LK_ST_LINKRESET);
    post_req(SIDE_B, 0, `LK_ST_DISABLED);
    wait_sts(SIDE_A, 0, `LK_ST_DISABLED, 300);
    wait_sts(SIDE_B, 0, `LK_ST_DISABLED, 300);
    step(100);
    for (int s = 0; s < SIDES; s++) begin
      expect_sts(s, 0, `LK_ST_DISABLED, "crossed LinkReset and Disabled");
      expect_sts(s, 1, `LK_ST_ACTIVE, "other stack");
      check(flush_count[s][0] == 1, "stack 0 not flushed once");
      check(raw_state_sts == `LK_ST_ACTIVE, "raw left ACTIVE with stack 1 up");
    end

    $display("[%0d] case: raw Disabled when every stack is down", cycle);
    // B takes stack 1 to LinkReset on the request, and raw Disabled then
    // reaches A's stack 1 before B's answer does
    watch_no_linkreset_req <= 1'b1;
    set_req(SIDE_A, 1, `LK_ST_LINKRESET);
    wait_sts(SIDE_B, 1, `LK_ST_LINKRESET, 300);
    wait_raw(`LK_ST_DISABLED, 100);
    step(5);
    wait_all(`LK_ST_DISABLED, `LK_ST_DISABLED, 5);
    watch_no_linkreset_req <= 1'b0;

    $display("[%0d] case: bring-up after raw Disabled", cycle);
    bring_up();

    // The partner of each request keeps holding Active, which must not stop
    // the raw LinkReset
    $display("[%0d] case: raw LinkReset when every stack is down", cycle);
    set_req(SIDE_A, 0, `LK_ST_LINKRESET);
    set_req(SIDE_B, 1, `LK_ST_LINKRESET);
    wait_raw(`LK_ST_LINKRESET, 400);
    wait_all(`LK_ST_LINKRESET, `LK_ST_LINKRESET, 10);
    bring_up();
  endtask

  task automatic case_linkerror_phy();
    $display("[%0d] case: LinkError by PHY error during a LinkReset handshake", cycle);
    clear_counts();
    sb_slow[0] = 200;
    set_req(SIDE_A, 0, `LK_ST_LINKRESET);
    step(20);
    pulse(PULSE_PHY_UE, SIDE_A);
    // The PHY error is registered before it is decoded
    step(2);
    check(raw_linkerror_req[SIDE_A], "no LinkError request after PHY error");
    wait_raw(`LK_ST_LINKERROR, 20);
    step(2);
    wait_all(`LK_ST_LINKERROR, `LK_ST_LINKERROR, 2);
    // Hold LinkError while the protocol layers ask nothing
    for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) set_req(s, n, `LK_REQ_NOP);
    step(400);
    wait_all(`LK_ST_LINKERROR, `LK_ST_LINKERROR, 1);
    check(raw_state_sts == `LK_ST_LINKERROR, "raw left LinkError");
    sb_slow[0] = 0;
    bring_up();

    $display("[%0d] case: LinkError by the PHY with stack 1 in L1", cycle);
    for (int s = 0; s < SIDES; s++) set_req(s, 1, `LK_ST_L1);
    wait_sts(SIDE_A, 1, `LK_ST_L1, 300);
    wait_sts(SIDE_B, 1, `LK_ST_L1, 300);
    @(posedge clk);
    phy_force <= 1'b1;
    phy_force_state <= `LK_ST_LINKERROR;
    @(posedge clk);
    phy_force <= 1'b0;
    wait_raw(`LK_ST_LINKERROR, 20);
    step(2);
    wait_all(`LK_ST_LINKERROR, `LK_ST_LINKERROR, 1);
    for (int s = 0; s < SIDES; s++)
      check(raw_linkerror_req[s] || (raw_state_req[s] == `LK_ST_ACTIVE), "LinkError not taken up");
    bring_up();
  endtask

  task automatic case_linkerror_timeout();
    longint ticks;
    $display("[%0d] case: LinkError by handshake timeout, with a slow PHY", cycle);
    reset_all(2'b11);
    le_delay = 40;
    ack_en[SIDE_B][0] <= 1'b0;
    bring_up_partial();
    wait_sts(SIDE_A, 1, `LK_ST_ACTIVE, 600);
    wait_sts(SIDE_B, 1, `LK_ST_ACTIVE, 600);
    step(200);
    fork
      watch_linkerror_window(SIDE_A, 40000);
      begin
        while (timeout_count[SIDE_A] == 0) @(posedge clk);
        // Stack 1 asks for L1, which must not go out while LinkError is pending
        post_req(SIDE_A, 1, `LK_ST_L1);
      end
    join
    ticks = timeout_tick[SIDE_A] - first_req_tick[SIDE_A][0];
    $display("[%0d] handshake timeout after %0d ticks", cycle, ticks);
    check((ticks >= longint'(`LK_TIMEOUT_TICKS) - 2) && (ticks <= longint'(`LK_TIMEOUT_TICKS)),
          $sformatf("timeout after %0d ticks, expected %0d", ticks, `LK_TIMEOUT_TICKS));
    check(timeout_count[SIDE_B] == 0, "timeout on the side that was answered");
    check(timeout_count[SIDE_A] == 1, "more than one timeout on the side that timed out");
    ack_en[SIDE_B][0] <= 1'b1;
    le_delay = 2;
    bring_up();
  endtask

  task automatic bring_up_partial();
    for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) post_req(s, n, `LK_ST_ACTIVE);
    wait_raw(`LK_ST_ACTIVE, 400);
  endtask

  task automatic case_linkerror_other();
    $display("[%0d] case: LinkError by capability failure and ack window", cycle);
    pulse(PULSE_CAP_FAIL, SIDE_B);
    @(posedge clk);
    check(raw_linkerror_req[SIDE_B], "no LinkError request after capability failure");
    wait_raw(`LK_ST_LINKERROR, 20);
    step(2);
    wait_all(`LK_ST_LINKERROR, `LK_ST_LINKERROR, 2);
    bring_up();
    pulse(PULSE_ACK_WINDOW, SIDE_A);
    @(posedge clk);
    check(raw_linkerror_req[SIDE_A], "no LinkError request after ack window error");
    wait_raw(`LK_ST_LINKERROR, 20);
    bring_up();
  endtask

  // Check the stacks from a LinkError cause on side s until raw LinkError
  // Every stack keeps its state and its receiver, and no flush comes. The requesting side
  // closes its transmitter and sends no request. Raw LinkError then takes every stack.
  task automatic watch_linkerror_window(int s, int limit);
    logic [`LK_STATE_W-1:0] held[SIDES][STACKS];
    logic [1:0] rx_held[SIDES];
    int flushes[SIDES][STACKS];
    bit reported[SIDES][STACKS];
    int requests;
    int i = 0;
    bit requested = 0;
    bit tx_reported = 0;
    for (int x = 0; x < SIDES; x++) begin
      rx_held[x] = stack_rx_open[x];
      for (int n = 0; n < STACKS; n++) begin
        held[x][n] = sts[x][n];
        flushes[x][n] = flush_count[x][n];
        reported[x][n] = 0;
      end
    end
    while ((raw_state_sts !== `LK_ST_LINKERROR) && (i < limit)) begin
      if (raw_linkerror_req[s] && !requested) begin
        requested = 1;
        requests  = requests_sent(s);
      end

      // Report the first change of each stack only
      for (int x = 0; x < SIDES; x++) begin
        for (int n = 0; n < STACKS; n++) begin
          if (!reported[x][n] && (sts[x][n] !== held[x][n])) begin
            reported[x][n] = 1;
            fail({where_is(x, n), " went from ", st_name(held[x][n]), " to ", st_name(sts[x][n]),
                  " before raw LINKERROR"});
          end
          if (!reported[x][n] && (flush_count[x][n] != flushes[x][n])) begin
            reported[x][n] = 1;
            fail({where_is(x, n), " flushed before raw LINKERROR"});
          end
          if (!reported[x][n] && (stack_rx_open[x][n] !== rx_held[x][n])) begin
            reported[x][n] = 1;
            fail({where_is(x, n), " receiver changed before raw LINKERROR"});
          end
        end
      end

      if (requested && !tx_reported && (tx_may_send[s] || (stack_tx_open[s] != 2'b00))) begin
        tx_reported = 1;
        fail({side_name(s), " transmitter open while LinkError is requested"});
      end
      @(posedge clk);
      i++;
    end
    check(requested, {side_name(s), " did not request LinkError"});
    if (requested)
      check(requests_sent(s) == requests,
            {side_name(s), " sent a request while LinkError was requested"});
    wait_raw(`LK_ST_LINKERROR, 1);
    step(1);
    wait_all(`LK_ST_LINKERROR, `LK_ST_LINKERROR, 2);
  endtask

  task automatic case_linkerror_window();
    $display("[%0d] case: stacks hold their states until raw LinkError, for every cause", cycle);
    reset_all(2'b11);
    le_delay = 30;
    bring_up();

    $display("[%0d] case: ack outside the window", cycle);
    fork
      pulse(PULSE_ACK_WINDOW, SIDE_A);
      watch_linkerror_window(SIDE_A, 200);
      begin
        step(3);
        post_req(SIDE_A, 1, `LK_ST_L1);
      end
    join
    bring_up();

    $display("[%0d] case: capability exchange failure", cycle);
    fork
      pulse(PULSE_CAP_FAIL, SIDE_B);
      watch_linkerror_window(SIDE_B, 200);
      begin
        step(3);
        post_req(SIDE_B, 0, `LK_ST_LINKRESET);
      end
    join
    bring_up();

    $display("[%0d] case: PHY uncorrectable error", cycle);
    fork
      pulse(PULSE_PHY_UE, SIDE_A);
      watch_linkerror_window(SIDE_A, 200);
    join
    bring_up();

    $display("[%0d] case: parity handshake timeout in retrain", cycle);
    par_hold[SIDE_B] <= 1'b1;
    pulse(PULSE_CTRL_RETRAIN, SIDE_A);
    wait_raw(`LK_ST_RETRAIN, 50);
    wait_all(`LK_ST_RETRAIN, `LK_ST_RETRAIN, 5);
    step(10);
    fork
      pulse(PULSE_PAR_TIMEOUT, SIDE_B);
      watch_linkerror_window(SIDE_B, 200);
    join
    par_hold[SIDE_B] <= 1'b0;
    le_delay = 2;
    bring_up();
  endtask

  task automatic case_resets();
    $display("[%0d] case: raw Reset under traffic", cycle);
    clear_counts();
    @(posedge clk);
    phy_force <= 1'b1;
    phy_force_state <= `LK_ST_RESET;
    @(posedge clk);
    phy_force <= 1'b0;
    wait_raw(`LK_ST_RESET, 20);
    step(2);
    for (int s = 0; s < SIDES; s++) begin
      check(raw_reset_seen[s], "raw_reset_seen low in raw Reset");
      check(flush_count[s][0] == 1 && flush_count[s][1] == 1, "stacks not flushed on raw Reset");
      expect_sts(s, 0, `LK_ST_RESET, "raw Reset");
    end
    bring_up();

    $display("[%0d] case: adapter reset during a retrain with messages in flight", cycle);
    sb_slow[1] = 100;
    pulse(PULSE_CTRL_RETRAIN, SIDE_A);
    wait_raw(`LK_ST_RETRAIN, 50);
    step(30);
    reset_all(2'b11);
    bring_up();
  endtask

  // Random soak: every request, retrain and error the link offers, then
  // recovery, which must bring every stack back with no handshake timeout
  task automatic case_soak(int rounds);
    int seed;
    bit recovered;
    void'($value$plusargs("rounds=%d", rounds));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[%0d] case: random soak, %0d rounds, seed %0d", cycle, rounds, seed);
    reset_all(2'b11);
    bring_up();
    for (int r = 0; r < rounds; r++) begin
      clear_counts();
      for (int k = 0; k < 12; k++) begin
        automatic int s = $urandom_range(SIDES - 1);
        automatic int n = $urandom_range(STACKS - 1);
        automatic int pick = $urandom_range(15);
        case (pick)
          0, 1, 2: request_active(s, n);
          3, 4: set_req(s, n, `LK_ST_L1);
          5: set_req(s, n, `LK_ST_L2);
          6: set_req(s, n, `LK_ST_LINKRESET);
          7: set_req(s, n, `LK_ST_DISABLED);
          8: pulse(PULSE_CTRL_RETRAIN, s);
          9: begin
            @(posedge clk);
            phy_retrain_req[s] <= 1'b1;
            step($urandom_range(1, 8));
            phy_retrain_req[s] <= 1'b0;
          end
          10: begin
            @(posedge clk);
            if ($urandom_range(1) == 1) unacked[s][n] <= !unacked[s][n];
            else queue_empty[s][n] <= !queue_empty[s][n];
          end
          11: begin
            @(posedge clk);
            par_hold[s] <= !par_hold[s];
          end
          12: sb_slow[n] = $urandom_range(0, 200);
          13: if ($urandom_range(3) == 0) pulse(PULSE_PHY_UE, s);
          14: pulse(PULSE_RETRAIN_REQ, s);
          default: begin
            @(posedge clk);
            auto_wake[s][n] <= 1'($urandom_range(1));
          end
        endcase
        step($urandom_range(0, 150));
      end

      // Recover
      for (int s = 0; s < SIDES; s++) begin
        unacked[s] <= 2'b00;
        queue_empty[s] <= 2'b11;
        par_hold[s] <= 1'b0;
        phy_retrain_req[s] <= 1'b0;
        for (int n = 0; n < STACKS; n++) auto_wake[s][n] <= 1'b1;
      end
      for (int n = 0; n < STACKS; n++) sb_slow[n] = 0;
      for (int s = 0; s < SIDES; s++) for (int n = 0; n < STACKS; n++) request_active(s, n);
      recovered = 0;
      for (int i = 0; (i < 20000) && !recovered; i++) begin
        @(posedge clk);
        recovered = 1;
        for (int s = 0; s < SIDES; s++)
        for (int n = 0; n < STACKS; n++) begin
          if (sts[s][n] != `LK_ST_ACTIVE) recovered = 0;
          // A protocol layer renews its request after the stack was taken down
          if (((sts[s][n] == `LK_ST_LINKERROR) || (sts[s][n] == `LK_ST_LINKRESET) ||
                 (sts[s][n] == `LK_ST_DISABLED)) && (state_req[s][n] == `LK_ST_ACTIVE) &&
                (i % 256 == 255))
            request_active(s, n);
        end
      end
      if (!recovered) fail($sformatf("round %0d: no recovery, raw %s", r, st_name(raw_state_sts)));
      for (int s = 0; s < SIDES; s++) begin
        if (timeout_count[s] != 0)
          fail($sformatf("round %0d: handshake timeout on %s", r, side_name(s)));
        for (int n = 0; n < STACKS; n++) auto_wake[s][n] <= 1'b0;
      end
      soak_pm_naks += pm_nak_count[SIDE_A][0] + pm_nak_count[SIDE_A][1] +
          pm_nak_count[SIDE_B][0] + pm_nak_count[SIDE_B][1];
      if (!recovered || (errors != 0)) break;
      step(20);
      check(tx_may_send[SIDE_A] && tx_may_send[SIDE_B], "tx_may_send low after recovery");
    end
    $display("[%0d] soak done", cycle);
    $display("  raw entries: RETRAIN %0d, L1 %0d, L2 %0d", raw_visits[`LK_ST_RETRAIN],
             raw_visits[`LK_ST_L1], raw_visits[`LK_ST_L2]);
    $display("  raw entries: LINKRESET %0d, DISABLED %0d, LINKERROR %0d, RESET %0d",
             raw_visits[`LK_ST_LINKRESET], raw_visits[`LK_ST_DISABLED],
             raw_visits[`LK_ST_LINKERROR], raw_visits[`LK_ST_RESET]);
    $display("  stack entries: RETRAIN %0d, L1 %0d, L2 %0d", stack_visits[`LK_ST_RETRAIN],
             stack_visits[`LK_ST_L1], stack_visits[`LK_ST_L2]);
    $display("  stack entries: LINKRESET %0d, DISABLED %0d, LINKERROR %0d",
             stack_visits[`LK_ST_LINKRESET], stack_visits[`LK_ST_DISABLED],
             stack_visits[`LK_ST_LINKERROR]);
    $display("  PM-NAK pulses: %0d", soak_pm_naks);
  endtask

  initial begin
    rst = 1'b1;
    $display("[%0d] tb_lk_lsm start", cycle);
    case_one_stack();
    case_staggered();
    case_retrain_slow();
    case_l1_one_stack();
    case_pm_nak();
    case_linkreset_in_retrain();
    case_stale_answer();
    case_pm_waits_for_acks();
    case_pm_waits_for_queue();
    case_pm_scripted();
    case_disabled_over_linkreset();
    case_linkerror_phy();
    case_linkerror_other();
    case_resets();
    case_linkerror_timeout();
    case_linkerror_window();
    case_soak(200);
    step(50);
    for (int s = 0; s < SIDES; s++) check(timeout_count[s] <= 1, "unexpected handshake timeouts");
    if (errors == 0) begin
      $display("[%0d] TEST PASSED", cycle);
      $finish;
    end else begin
      $display("[%0d] %0d errors", cycle, errors);
      $display("TEST FAILED");
      $fatal(1, "errors");
    end
  end

endmodule
