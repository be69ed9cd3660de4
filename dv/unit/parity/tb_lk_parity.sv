// Parity unit testbench

module tb_lk_parity;
  // Set the precision here, because step() waits 0.2 ns after the edge. Under a simulator's
  // default precision of 1 ns that delay rounds to zero, and every check then reads the values
  // from before the edge.
  timeunit 1ns; timeprecision 1ps;

  `include "lk_defs.vh"

`ifdef TB_MODULES
  localparam int MODULES = `TB_MODULES;
`else
  localparam int MODULES = 1;
`endif
  localparam int TICK_DIV = 2;
  localparam int BEAT_BYTES = 256;
  localparam int CHUNK_BYTES = 16;
  localparam int TIMEOUT_TICKS = 8192;
  localparam int RESEND_TICKS = 2048;
  localparam int REQUESTS_MAX = 4;
  localparam int ANSWER_CYCLES = 12;
  localparam int MSG_CYCLES = 400;
  localparam int DONE_FALL_CYCLES = 3;
  localparam int LOG_LATENCY_MAX = 8;
  localparam int RANDOM_ROUNDS = 60;
  localparam longint WATCHDOG_CYCLES = 6_000_000;

  // Error kinds injected into a block
  localparam int ERR_NONE = 0;
  localparam int ERR_BIT0 = 1;
  localparam int ERR_HIGH = 2;
  localparam int ERR_DATA = 3;

  typedef struct {
    logic [`LK_OPC_W-1:0]     opc;
    logic [`LK_PAR_N_W-1:0]   code;
    logic [`LK_PAR_TAG_W-1:0] tag;
    longint                   at_tick;
  } par_msg_t;

  logic clk;
  logic rst;
  logic tick;
  longint cycle;
  longint tick_count;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT and sideband engine connections
  logic [`LK_STATE_W-1:0] raw_state_sts;
  logic raw_active;
  logic par_en;
  logic [`LK_PAR_N_W-1:0] par_n;
  logic par_tx_valid;
  logic par_tx_ready;
  logic [`LK_OPC_W-1:0] par_tx_opc;
  logic [`LK_PAR_N_W-1:0] par_tx_req_n;
  logic [`LK_PAR_TAG_W-1:0] par_tx_tag;
  logic rx_par_req;
  logic rx_par_ack;
  logic rx_par_nak;
  logic [`LK_PAR_N_W-1:0] rx_par_n;
  logic [`LK_PAR_TAG_W-1:0] rx_par_tag;
  logic rx_cap_restart;
  logic ce_sb;
  logic par_done;
  logic par_timeout;
  logic par_tx_en;
  logic [`LK_PAR_N_W-1:0] par_tx_n;
  logic par_rx_en;
  logic [`LK_PAR_N_W-1:0] par_rx_n;
  logic [`LK_FMT_W-1:0] cfg_fmt = `LK_FMT_STD;
  logic rx_par_beat_valid;
  logic [`LK_DATA_W*MODULES-1:0] rx_par_beat;
  logic rx_par_block;
  logic [`LK_PHASE_W-1:0] rx_par_block_chunk;
  logic [MODULES-1:0] ce_parity;

  logic m_sb_valid;
  logic m_sb_ready;
  logic [`LK_SB_W-1:0] m_sb_data;
  logic s_sb_valid;
  logic [`LK_SB_W-1:0] s_sb_data;
  logic lm_tx_valid;
  logic lm_tx_ready;
  logic [`LK_OPC_W-1:0] lm_tx_opc;

  lk_parity #(
      .MODULES(MODULES)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .tick(tick),
      .raw_state_sts(raw_state_sts),
      .raw_active(raw_active),
      .par_en(par_en),
      .par_n(par_n),
      .cfg_fmt(cfg_fmt),
      .par_tx_valid(par_tx_valid),
      .par_tx_ready(par_tx_ready),
      .par_tx_opc(par_tx_opc),
      .par_tx_req_n(par_tx_req_n),
      .par_tx_tag(par_tx_tag),
      .rx_par_req(rx_par_req),
      .rx_par_ack(rx_par_ack),
      .rx_par_nak(rx_par_nak),
      .rx_par_n(rx_par_n),
      .rx_par_tag(rx_par_tag),
      .rx_cap_restart(rx_cap_restart),
      .par_done(par_done),
      .par_timeout(par_timeout),
      .par_tx_en(par_tx_en),
      .par_tx_n(par_tx_n),
      .par_rx_en(par_rx_en),
      .par_rx_n(par_rx_n),
      .rx_par_beat_valid(rx_par_beat_valid),
      .rx_par_beat(rx_par_beat),
      .rx_par_block(rx_par_block),
      .rx_par_block_chunk(rx_par_block_chunk),
      .ce_parity(ce_parity)
  );

  lk_sb u_sb (
      .clk(clk),
      .rst(rst),
      .m_sb_valid(m_sb_valid),
      .m_sb_ready(m_sb_ready),
      .m_sb_data(m_sb_data),
      .s_sb_valid(s_sb_valid),
      .s_sb_data(s_sb_data),
      .lm_tx_valid(lm_tx_valid),
      .lm_tx_ready(lm_tx_ready),
      .lm_tx_opc(lm_tx_opc),
      .lm_tx_stack(1'b0),
      .lm_tx_state(`LK_ST_ACTIVE),
      .par_tx_valid(par_tx_valid),
      .par_tx_ready(par_tx_ready),
      .par_tx_opc(par_tx_opc),
      .par_tx_req_n(par_tx_req_n),
      .par_tx_tag(par_tx_tag),
      .cap_tx_valid(1'b0),
      .cap_tx_ready(),
      .cap_tx_opc(`LK_OPC_ADV_CAP),
      .cap_tx_word({`LK_CAP_W{1'b0}}),
      .stall_tx_valid(1'b0),
      .stall_tx_ready(),
      .rx_adv_cap(),
      .rx_fin_cap(),
      .rx_cap_word(),
      .rx_stall(),
      .rx_cap_restart(rx_cap_restart),
      .rx_lm_req(),
      .rx_lm_rsp(),
      .rx_lm_pmnak(),
      .rx_lm_stack(),
      .rx_lm_state(),
      .rx_par_req(rx_par_req),
      .rx_par_ack(rx_par_ack),
      .rx_par_nak(rx_par_nak),
      .rx_par_n(rx_par_n),
      .rx_par_tag(rx_par_tag),
      .ce_sb(ce_sb)
  );

  // Count cycles and ticks, stop a run that hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick  <= (cycle % TICK_DIV) == 0;
    if (tick) tick_count <= tick_count + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: cycle %0d: %s", cycle, what);
    end
  endtask

  // Move to just after the next clock edge
  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
    #0.2;
  endtask

  function automatic string opc_name(logic [`LK_OPC_W-1:0] opc);
    case (opc)
      `LK_OPC_PAR_REQ: return "PAR_REQ";
      `LK_OPC_PAR_ACK: return "PAR_ACK";
      `LK_OPC_PAR_NAK: return "PAR_NAK";
      default: return $sformatf("opcode %h", opc);
    endcase
  endfunction

  // Mirror of the registered raw status, as the state machine derives it
  always @(posedge clk) begin
    if (rst) raw_active <= 1'b0;
    else raw_active <= raw_state_sts == `LK_ST_ACTIVE;
  end

  // Sideband serializer: random backpressure
  int ready_pct = 70;

  always @(posedge clk) begin
    m_sb_ready <= $urandom_range(99) < ready_pct;
  end

  // Link management traffic that competes for the sideband
  bit lm_noise;
  int lm_sent;

  always @(posedge clk) begin
    if (rst) begin
      lm_tx_valid <= 1'b0;
      lm_tx_opc   <= `LK_OPC_LM_REQ;
    end else if (lm_tx_valid && lm_tx_ready) begin
      lm_tx_valid <= 1'b0;
    end else if (!lm_tx_valid && lm_noise && ($urandom_range(99) < 20)) begin
      lm_tx_valid <= 1'b1;
      lm_tx_opc   <= `LK_OPC_LM_REQ;
    end
  end

  // Request numbers: the adapter's current one, and the one the partner puts in its requests
  logic [`LK_PAR_TAG_W-1:0] cur_req_tag;
  logic [`LK_PAR_TAG_W-1:0] next_req_tag;
  logic [`LK_PAR_TAG_W-1:0] partner_tag;
  int sb_errors;

  always @(posedge clk) begin
    if (!rst && ce_sb) sb_errors++;
  end

  // Sideband monitor: every parity message sent, checked against the message layout
  par_msg_t sent_q[$];

  always @(posedge clk) begin
    if (!rst && m_sb_valid && m_sb_ready) begin
      logic [ 5:0] opc;
      logic [55:0] payload;
      opc = m_sb_data[5:0];
      payload = m_sb_data[62:7];
      check(!(^m_sb_data), $sformatf("sent message %h has odd parity", m_sb_data));
      if (opc == `LK_OPC_LM_REQ) begin
        lm_sent++;
      end else begin
        check((opc == `LK_OPC_PAR_REQ) || (opc == `LK_OPC_PAR_ACK) || (opc == `LK_OPC_PAR_NAK),
              $sformatf("unexpected opcode %h", opc));
        check(!m_sb_data[6], "stack bit set on a parity message");
        check(payload[55:10] == '0, $sformatf("%s unused payload bits set", opc_name(opc)));
        if (opc == `LK_OPC_PAR_REQ) begin
          check(payload[9:2] == cur_req_tag, $sformatf(
                "PAR_REQ carries number %0d, expected %0d", payload[9:2], cur_req_tag));
        end else begin
          check(payload[1:0] == '0, $sformatf("%s carries an N code", opc_name(opc)));
        end
        sent_q.push_back('{opc: opc, code: payload[1:0], tag: payload[9:2], at_tick: tick_count
                         });
      end
    end
  end

  // Timeout monitor: pulses, their tick and their width
  int timeouts_seen;
  longint timeout_at_tick;
  logic par_timeout_q;

  always @(posedge clk) begin
    par_timeout_q <= par_timeout;
    if (!rst && par_timeout) begin
      timeouts_seen++;
      timeout_at_tick = tick_count;
      check(!par_timeout_q, "par_timeout high for more than one cycle");
    end
  end

  // Answers handed from the unit to the sideband engine
  int answers_handed;

  always @(posedge clk) begin
    if (!rst && par_tx_valid && par_tx_ready && (par_tx_opc != `LK_OPC_PAR_REQ)) answers_handed++;
  end

  // Send a message from the partner with an explicit request number
  task automatic partner_send_tag(logic [`LK_OPC_W-1:0] opc, logic [`LK_PAR_N_W-1:0] code,
                                  logic [`LK_PAR_TAG_W-1:0] tag);
    logic [62:0] body;
    body = {46'd0, tag, code, 1'b0, opc};
    s_sb_valid = 1'b1;
    s_sb_data = {^body, body};
    step();
    s_sb_valid = 1'b0;
    s_sb_data  = '0;
  endtask

  // Send a message from the partner: a request carries the partner's number, and an answer
  // the number of the adapter's current request
  task automatic partner_send(logic [`LK_OPC_W-1:0] opc, logic [`LK_PAR_N_W-1:0] code);
    partner_send_tag(opc, code, (opc == `LK_OPC_PAR_REQ) ? partner_tag : cur_req_tag);
  endtask

  // Start a new partner request with a fresh number
  function automatic void new_partner_request();
    partner_tag = partner_tag + 8'($urandom_range(255, 1));
  endfunction

  // Wait for the adapter's next parity message of one opcode
  longint taken_at_tick;
  logic [`LK_PAR_TAG_W-1:0] taken_tag;

  task automatic take_msg(logic [`LK_OPC_W-1:0] opc, output logic [`LK_PAR_N_W-1:0] code,
                          output bit found, input int limit = MSG_CYCLES);
    int waited = 0;
    found = 1'b0;
    code  = '0;
    while (!found && (waited < limit)) begin
      foreach (sent_q[i]) begin
        if (!found && (sent_q[i].opc == opc)) begin
          found = 1'b1;
          code = sent_q[i].code;
          taken_tag = sent_q[i].tag;
          taken_at_tick = sent_q[i].at_tick;
          sent_q.delete(i);
        end
      end
      if (!found) begin
        step();
        waited++;
      end
    end
    check(found, $sformatf("no %s within %0d cycles", opc_name(opc), limit));
  endtask

  // Remove and count the messages of one opcode
  function automatic int count_msgs(logic [`LK_OPC_W-1:0] opc);
    int count = 0;
    for (int i = sent_q.size() - 1; i >= 0; i--) begin
      if (sent_q[i].opc == opc) begin
        count++;
        sent_q.delete(i);
      end
    end
    return count;
  endfunction

  task automatic expect_no_msg(string where);
    foreach (sent_q[i]) begin
      check(1'b0, $sformatf("%s: unexpected %s", where, opc_name(sent_q[i].opc)));
    end
    sent_q.delete();
  endtask

  task automatic check_states(bit tx_en, bit rx_en, string where);
    check(par_tx_en == tx_en, $sformatf("%s: par_tx_en %0b, expected %0b", where, par_tx_en, tx_en
          ));
    check(par_rx_en == rx_en, $sformatf("%s: par_rx_en %0b, expected %0b", where, par_rx_en, rx_en
          ));
  endtask

  // Code sent in PAR_REQ for a register code
  function automatic logic [`LK_PAR_N_W-1:0] sent_code(logic [`LK_PAR_N_W-1:0] code);
    return (code == 2'd3) ? 2'd2 : code;
  endfunction

  // Enter Retrain and check that par_done falls in time for the retrain exit
  // Every retrain sends a request with the next number, whatever the enable.
  longint retrain_tick;

  task automatic enter_retrain();
    // The unit first sees Retrain at the next edge, and a tick taken there is not counted
    raw_state_sts = `LK_ST_RETRAIN;
    retrain_tick  = tick_count + longint'(tick);
    cur_req_tag   = next_req_tag;
    next_req_tag  = next_req_tag + 1'b1;
    step(DONE_FALL_CYCLES);
    check(!par_done, "par_done still high in the third cycle of Retrain");
  endtask

  // Enter Retrain, see the own request leave and go back to Active without an answer
  task automatic retrain_unanswered(string where);
    logic [`LK_PAR_N_W-1:0] code;
    bit found;
    enter_retrain();
    take_msg(`LK_OPC_PAR_REQ, code, found);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, {where, ": in Retrain"});
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
    void'(count_msgs(`LK_OPC_PAR_REQ));
    expect_no_msg(where);
  endtask

  // Take the own requests first to last of this retrain and check their ticks
  task automatic take_requests(int first, int last, logic [`LK_PAR_N_W-1:0] code_expect,
                               int slack_ticks, string where);
    logic [`LK_PAR_N_W-1:0] code;
    bit found;
    for (int i = first; i <= last; i++) begin
      longint offset;
      take_msg(`LK_OPC_PAR_REQ, code, found, (RESEND_TICKS + slack_ticks + 8) * TICK_DIV);
      if (!found) return;
      offset = taken_at_tick - retrain_tick;
      $display("[%0d] %s: PAR_REQ %0d sent %0d ticks into Retrain", cycle, where, i, offset);
      check(code == code_expect, $sformatf(
            "%s: PAR_REQ %0d carries N code %0d, expected %0d", where, i, code, code_expect));
      check(
          (offset >= longint'(i * RESEND_TICKS)) && (offset <= longint'(i * RESEND_TICKS + slack_ticks)),
          $sformatf(
          "%s: PAR_REQ %0d sent %0d ticks into Retrain, expected %0d",
          where,
          i,
          offset,
          i * RESEND_TICKS
          ));
    end
  endtask

  // Wait for the timeout and check its tick
  task automatic wait_timeout(int prior, string where);
    int waited = 0;
    while ((timeouts_seen == prior) && (waited < (TIMEOUT_TICKS + 16) * TICK_DIV)) begin
      step();
      waited++;
    end
    $display("[%0d] %s: timeout %0d ticks into Retrain", cycle, where,
             timeout_at_tick - retrain_tick);
    check(timeouts_seen == prior + 1, $sformatf(
          "%s: %0d timeouts, expected one", where, timeouts_seen - prior));
    check(
        (timeout_at_tick - retrain_tick >= longint'(TIMEOUT_TICKS)) &&
              (timeout_at_tick - retrain_tick <= longint'(TIMEOUT_TICKS + 1)),
        $sformatf(
        "%s: timeout %0d ticks into Retrain, expected %0d",
        where,
        timeout_at_tick - retrain_tick,
        TIMEOUT_TICKS
        ));
  endtask

  // Wait for par_done
  task automatic wait_done(int limit_cycles);
    int waited = 0;
    while (!par_done && (waited < limit_cycles)) begin
      step();
      waited++;
    end
    check(par_done, $sformatf("par_done still low after %0d cycles", limit_cycles));
  endtask

  // Partner behaviour in one retrain
  typedef enum int {
    ANSWER_ACK,
    ANSWER_NAK,
    ANSWER_NONE
  } answer_t;

  typedef enum int {
    PARTNER_NONE,
    PARTNER_IN_ACTIVE,
    PARTNER_FIRST,
    PARTNER_AFTER
  } partner_t;

  // Close a retrain once the own request is answered, check the states and return to Active
  task automatic finish_retrain(bit tx_en, bit rx_en, string where);
    wait_done(ANSWER_CYCLES);
    step(ANSWER_CYCLES);
    check_states(tx_en, rx_en, where);
    expect_no_msg(where);
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
  endtask

  // One retrain with a negotiation, checked against the rules
  task automatic negotiate(bit own_en, logic [`LK_PAR_N_W-1:0] own_code, answer_t answer,
                           partner_t partner, logic [`LK_PAR_N_W-1:0] partner_code, string where);
    logic [`LK_PAR_N_W-1:0] code;
    bit found;
    bit tx_expect;
    bit rx_expect;
    bit timeout_expect;
    int timeouts_before;
    logic [`LK_PAR_N_W-1:0] req_code;

    tx_expect = own_en && (answer == ANSWER_ACK);
    rx_expect = own_en && (partner != PARTNER_NONE) && (partner_code != `LK_PAR_OFF);
    timeout_expect = answer == ANSWER_NONE;
    timeouts_before = timeouts_seen;
    par_en = own_en;
    par_n = own_code;
    new_partner_request();

    // A request from a partner that entered Retrain first waits for this side
    if (partner == PARTNER_IN_ACTIVE) begin
      check(raw_state_sts == `LK_ST_ACTIVE, {where, ": test must start in Active"});
      partner_send(`LK_OPC_PAR_REQ, partner_code);
      step($urandom_range(20, 1));
      partner_send(`LK_OPC_PAR_NAK, 2'd0);
      step($urandom_range(20, 1));
      expect_no_msg({where, ": request held in Active"});
    end

    enter_retrain();
    check(!par_tx_en, {where, ": par_tx_en still set in Retrain"});
    check(par_rx_en == (partner == PARTNER_IN_ACTIVE && rx_expect), {
          where, ": par_rx_en after Retrain entry"});

    if (partner == PARTNER_FIRST) begin
      step($urandom_range(4));
      partner_send(`LK_OPC_PAR_REQ, partner_code);
    end

    req_code = own_en ? sent_code(own_code) : `LK_PAR_OFF;
    take_requests(0, 0, req_code, 24, where);
    step($urandom_range(30));
    check(!par_done, {where, ": par_done high before the answer"});

    if (partner == PARTNER_AFTER) partner_send(`LK_OPC_PAR_REQ, partner_code);

    // A partner may ack a request for no parity, which inserts nothing
    if (!timeout_expect) begin
      partner_send((answer == ANSWER_ACK) ? `LK_OPC_PAR_ACK : `LK_OPC_PAR_NAK, 2'd0);
      wait_done(ANSWER_CYCLES);
    end else begin
      take_requests(1, REQUESTS_MAX - 1, req_code, 24, where);
      wait_timeout(timeouts_before, where);
      check(!par_done, {where, ": par_done high after the timeout"});
    end

    if (partner != PARTNER_NONE) begin
      take_msg(rx_expect ? `LK_OPC_PAR_ACK : `LK_OPC_PAR_NAK, code, found);
      if (found) begin
        check(taken_tag == partner_tag, $sformatf(
              "%s: answer carries number %0d, the request %0d", where, taken_tag, partner_tag));
      end
    end
    step(ANSWER_CYCLES);

    check_states(tx_expect, rx_expect, {where, ": end of Retrain"});
    if (tx_expect) begin
      check(par_tx_n == sent_code(own_code), {where, ": par_tx_n differs from the request"});
    end
    if (rx_expect) begin
      check(par_rx_n == partner_code, {where, ": par_rx_n differs from the request"});
    end
    expect_no_msg(where);
    check(timeouts_seen == timeouts_before + int'(timeout_expect), {where, ": timeout count"});

    // The timeout leads to LinkError, which clears both states
    if (timeout_expect) begin
      raw_state_sts = `LK_ST_LINKERROR;
      step(2);
      check(par_done, {where, ": par_done low in LinkError"});
      tx_expect = 1'b0;
      rx_expect = 1'b0;
      check_states(1'b0, 1'b0, {where, ": in LinkError"});
    end

    // Back to Active: the states hold and no message follows
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);
    check_states(tx_expect, rx_expect, {where, ": in Active"});
    check(par_done, {where, ": par_done low in Active"});
    expect_no_msg({where, ": in Active"});
  endtask

  // Move to one state and check that the states clear at once
  task automatic leave_active(logic [`LK_STATE_W-1:0] state, string where);
    raw_state_sts = state;
    step();
    check_states(1'b0, 1'b0, where);
  endtask

  task automatic reset_dut();
    rst = 1'b1;
    raw_state_sts = `LK_ST_RESET;
    par_en = 1'b0;
    par_n = `LK_PAR_N1;
    s_sb_valid = 1'b0;
    s_sb_data = '0;
    rx_par_beat_valid = 1'b0;
    rx_par_beat = '0;
    rx_par_block = 1'b0;
    rx_par_block_chunk = '0;
    lm_noise = 1'b0;
    next_req_tag = '0;
    cur_req_tag = '1;
    partner_tag = 8'($urandom);
    step(4);
    rst = 1'b0;
    step(2);
    sent_q.delete();
    check(par_done && !par_tx_valid && !par_timeout, "outputs not quiet after reset");
    check_states(1'b0, 1'b0, "after reset");
  endtask

  // Index of Reset among the other states, which is last
  localparam int RESET_INDEX = 5;

  function automatic logic [`LK_STATE_W-1:0] other_state(int index);
    case (index)
      0: return `LK_ST_L1;
      1: return `LK_ST_L2;
      2: return `LK_ST_LINKERROR;
      3: return `LK_ST_LINKRESET;
      4: return `LK_ST_DISABLED;
      default: return `LK_ST_RESET;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Request numbers
  // ---------------------------------------------------------------------

  // One retrain whose request is acked at once, for the number wrap
  task automatic quick_ack(string where);
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    enter_retrain();
    take_requests(0, 0, `LK_PAR_N1, 24, where);
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    wait_done(ANSWER_CYCLES);
    check(par_tx_en, {where, ": request not acked"});
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
    expect_no_msg(where);
  endtask

  task automatic case_numbers();
    logic [`LK_PAR_TAG_W-1:0] old_tag;
    int errors_before;

    $display("[%0d] case: an answer kept in the sideband through a retrain is dropped", cycle);
    ready_pct = 100;
    quick_ack("stale, first retrain");
    old_tag = cur_req_tag;
    par_en  = 1'b1;
    par_n   = `LK_PAR_N2;
    enter_retrain();
    take_requests(0, 0, `LK_PAR_N2, 24, "stale, second retrain");
    check(cur_req_tag == old_tag + 1'b1, "stale: request number did not advance");
    errors_before = sb_errors;
    partner_send_tag(`LK_OPC_PAR_ACK, 2'd0, old_tag);
    step(ANSWER_CYCLES);
    check(!par_done && !par_tx_en, "stale: PAR_ACK of the previous request taken");
    partner_send_tag(`LK_OPC_PAR_NAK, 2'd0, old_tag);
    step(ANSWER_CYCLES);
    check(!par_done, "stale: PAR_NAK of the previous request taken");
    partner_send_tag(`LK_OPC_PAR_ACK, 2'd0, cur_req_tag + 1'b1);
    step(ANSWER_CYCLES);
    check(!par_done && !par_tx_en, "stale: PAR_ACK with a number not yet used taken");
    check(sb_errors == errors_before, "stale: dropped answers were logged");
    expect_no_msg("stale answers");
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    finish_retrain(1'b0, 1'b0, "stale: after the answer with the right number");

    $display("[%0d] case: the answer to a resend of an earlier retrain is dropped", cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    enter_retrain();
    take_requests(0, 1, `LK_PAR_N1, 24, "resent, first retrain");
    old_tag = cur_req_tag;
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    wait_done(ANSWER_CYCLES);
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);
    enter_retrain();
    take_requests(0, 0, `LK_PAR_N1, 24, "resent, second retrain");
    partner_send_tag(`LK_OPC_PAR_ACK, 2'd0, old_tag);
    step(ANSWER_CYCLES);
    check(!par_done && !par_tx_en, "resent: the answer to the earlier resend was taken");
    take_requests(1, 1, `LK_PAR_N1, 24, "resent, second retrain");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    wait_done(ANSWER_CYCLES);
    check(par_tx_en, "resent: the answer with the right number was not taken");
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
    expect_no_msg("resent");

    $display("[%0d] case: request numbers wrap after 256 requests", cycle);
    for (int i = 0; i < 260; i++) quick_ack($sformatf("wrap %0d", i));
    check(cur_req_tag == 8'(next_req_tag - 1'b1), "wrap: number bookkeeping");
    ready_pct = 70;
  endtask

  // ---------------------------------------------------------------------
  // Held requests voided by a partner reset
  // ---------------------------------------------------------------------

  // Send CAP_RESTART from the partner
  task automatic partner_restart();
    int waited = 0;
    partner_send_tag(`LK_OPC_CAP_RESTART, 2'd0, 8'd0);
    while (!rx_cap_restart && (waited < ANSWER_CYCLES)) begin
      step();
      waited++;
    end
    check(rx_cap_restart, "CAP_RESTART not decoded by the sideband engine");
    step(2);
  endtask

  // Send a partner request and return in the cycle after the unit has seen it
  task automatic partner_request_seen(logic [`LK_PAR_N_W-1:0] code);
    int waited = 0;
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, code);
    while (!rx_par_req && (waited < ANSWER_CYCLES)) begin
      step();
      waited++;
    end
    check(rx_par_req, "PAR_REQ not decoded by the sideband engine");
    step();
  endtask

  // Enter Retrain with nothing held, then answer the partner's fresh request only
  task automatic retrain_fresh_only(string where);
    logic [`LK_PAR_N_W-1:0] code;
    logic [`LK_PAR_TAG_W-1:0] fresh_tag;
    bit found;
    int answers;
    enter_retrain();
    check(!par_rx_en, {where, ": dropped request acked on Retrain entry"});
    take_requests(0, 0, `LK_PAR_N1, 24, where);
    step(ANSWER_CYCLES);
    answers = count_msgs(`LK_OPC_PAR_ACK) + count_msgs(`LK_OPC_PAR_NAK);
    check(answers == 0, $sformatf("%s: %0d answers before the fresh request", where, answers));
    check(!par_rx_en, {where, ": par_rx_en set before the fresh request"});

    // Answer the fresh request of this retrain
    partner_request_seen(`LK_PAR_N1);
    fresh_tag = partner_tag;
    take_msg(`LK_OPC_PAR_ACK, code, found);
    if (found) check(taken_tag == fresh_tag, {where, ": answer with another number"});
    check(par_rx_en && (par_rx_n == `LK_PAR_N1), {where, ": fresh request not acked"});
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    finish_retrain(1'b0, 1'b1, {where, ": after the answers"});
  endtask

  task automatic case_held_drop();
    logic [`LK_PAR_N_W-1:0] code;
    bit found;

    par_en = 1'b1;
    par_n  = `LK_PAR_N1;

    // Check that CAP_RESTART drops a request held in Active or L1
    for (int s = 0; s < 2; s++) begin
      string where;
      logic [`LK_STATE_W-1:0] state;
      bit rx_before;
      state = (s == 0) ? `LK_ST_ACTIVE : `LK_ST_L1;
      where = $sformatf("CAP_RESTART after a PAR_REQ held in state %h", state);
      $display("[%0d] case: %s", cycle, where);
      raw_state_sts = state;
      step(2);
      partner_request_seen(`LK_PAR_N4);
      step(ANSWER_CYCLES);
      expect_no_msg({where, ": before CAP_RESTART"});
      rx_before = par_rx_en;
      partner_restart();
      check(par_done && (par_rx_en == rx_before), {where, ": state changed by CAP_RESTART"});
      expect_no_msg({where, ": after CAP_RESTART"});
      retrain_fresh_only(where);
    end

    // Check that a request after CAP_RESTART is held again
    $display("[%0d] case: PAR_REQ after CAP_RESTART held and answered on Retrain entry", cycle);
    partner_request_seen(`LK_PAR_N2);
    partner_restart();
    partner_request_seen(`LK_PAR_N4);
    step(ANSWER_CYCLES);
    expect_no_msg("request after CAP_RESTART");
    enter_retrain();
    check(par_rx_en && (par_rx_n == `LK_PAR_N4), "request after CAP_RESTART: not acked on entry");
    take_msg(`LK_OPC_PAR_ACK, code, found);
    if (found)
      check(taken_tag == partner_tag, "request after CAP_RESTART: answer with another number");
    take_requests(0, 0, `LK_PAR_N1, 24, "request after CAP_RESTART");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    finish_retrain(1'b1, 1'b1, "request after CAP_RESTART");

    // Check that a request arriving in Reset is not held, also in the last Reset cycle
    for (int last = 0; last < 2; last++) begin
      string where;
      where = (last != 0) ? "PAR_REQ in the last Reset cycle" : "PAR_REQ in Reset";
      $display("[%0d] case: %s", cycle, where);
      raw_state_sts = `LK_ST_RESET;
      step(4);
      partner_request_seen(`LK_PAR_N4);
      if (last == 0) step(ANSWER_CYCLES);
      raw_state_sts = `LK_ST_ACTIVE;
      step(ANSWER_CYCLES);
      check_states(1'b0, 1'b0, {where, ": in Active"});
      expect_no_msg({where, ": before Retrain"});
      retrain_fresh_only(where);
    end

    // Check that a pass through Reset drops a request held in Active or L1
    for (int s = 0; s < 2; s++) begin
      string where;
      logic [`LK_STATE_W-1:0] state;
      state = (s == 0) ? `LK_ST_ACTIVE : `LK_ST_L1;
      where = $sformatf("Reset after a PAR_REQ held in state %h", state);
      $display("[%0d] case: %s", cycle, where);
      raw_state_sts = state;
      step(2);
      partner_request_seen(`LK_PAR_N4);
      step(ANSWER_CYCLES);
      raw_state_sts = `LK_ST_RESET;
      step(1 + s);
      raw_state_sts = `LK_ST_ACTIVE;
      step(ANSWER_CYCLES);
      check_states(1'b0, 1'b0, {where, ": in Active"});
      expect_no_msg({where, ": before Retrain"});
      retrain_fresh_only(where);
    end
  endtask

  // ---------------------------------------------------------------------
  // Negotiation cases
  // ---------------------------------------------------------------------

  task automatic case_negotiation();
    logic [`LK_PAR_N_W-1:0] code;
    bit found;
    int prior;

    $display("[%0d] case: enable off, a request for no parity and its answer", cycle);
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
    negotiate(1'b0, `LK_PAR_N1, ANSWER_NAK, PARTNER_NONE, `LK_PAR_N1, "enable off");
    negotiate(1'b0, `LK_PAR_N2, ANSWER_ACK, PARTNER_NONE, `LK_PAR_N1, "enable off, acked");

    $display("[%0d] case: enable off, unanswered request times out", cycle);
    negotiate(1'b0, `LK_PAR_N1, ANSWER_NONE, PARTNER_NONE, `LK_PAR_N1, "enable off, no answer");

    $display("[%0d] case: request and ack, every N code, code 3 sent as 2", cycle);
    for (int n = 0; n < 4; n++) begin
      negotiate(1'b1, n[1:0], ANSWER_ACK, PARTNER_NONE, `LK_PAR_N1, $sformatf("ack N code %0d", n));
    end

    $display("[%0d] case: raw format, enable set, a request for no parity, partner refused", cycle);
    cfg_fmt = `LK_FMT_RAW;
    par_en  = 1'b1;
    par_n   = `LK_PAR_N1;
    enter_retrain();
    take_requests(0, 0, `LK_PAR_OFF, 24, "raw format");
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N1);
    take_msg(`LK_OPC_PAR_NAK, code, found, MSG_CYCLES);
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    wait_done(ANSWER_CYCLES);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "raw format");
    expect_no_msg("raw format");
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);
    cfg_fmt = `LK_FMT_STD;

    $display("[%0d] case: request and nak", cycle);
    negotiate(1'b1, `LK_PAR_N2, ANSWER_NAK, PARTNER_NONE, `LK_PAR_N1, "nak");

    $display("[%0d] case: resend cadence and timeout, sideband always ready", cycle);
    ready_pct = 100;
    prior = timeouts_seen;
    par_en = 1'b1;
    par_n = 2'd3;
    enter_retrain();
    take_requests(0, REQUESTS_MAX - 1, 2'd2, 3, "cadence");
    check(timeouts_seen == prior, "cadence: timeout before the last resend");
    wait_timeout(prior, "cadence");
    check(!par_done, "cadence: par_done high after the timeout");
    check_states(1'b0, 1'b0, "cadence: after the timeout");

    $display("[%0d] case: no resend after the timeout, late ack ignored", cycle);
    step((RESEND_TICKS + 64) * TICK_DIV);
    check(count_msgs(`LK_OPC_PAR_REQ) == 0, "PAR_REQ sent after the timeout");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "late ack");
    check(!par_done, "late ack: par_done high in Retrain");
    check(timeouts_seen == prior + 1, "more than one timeout in one retrain");
    expect_no_msg("late ack");
    raw_state_sts = `LK_ST_LINKERROR;
    step(2);
    check(par_done, "par_done low in LinkError after the timeout");
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);
    ready_pct = 70;

    $display("[%0d] case: lost answer, resent request and its answer", cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N4;
    enter_retrain();
    take_requests(0, 1, `LK_PAR_N4, 24, "lost answer");
    check(!par_done, "lost answer: par_done high without an answer");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    wait_done(ANSWER_CYCLES);
    step(ANSWER_CYCLES);
    check_states(1'b1, 1'b0, "lost answer");
    check(par_tx_n == `LK_PAR_N4, "lost answer: par_tx_n");
    step((RESEND_TICKS + 64) * TICK_DIV);
    check(count_msgs(`LK_OPC_PAR_REQ) == 0, "lost answer: PAR_REQ sent after the answer");
    check(par_done && par_tx_en, "lost answer: state changed after the answer");
    expect_no_msg("lost answer");
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);
    check_states(1'b1, 1'b0, "lost answer: in Active");

    $display("[%0d] case: late answer to the first request, answer to the resend ignored", cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    enter_retrain();
    take_requests(0, 1, `LK_PAR_N1, 24, "two answers");
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    wait_done(ANSWER_CYCLES);
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "two answers: second answer taken");
    check(par_done, "two answers: par_done low");
    expect_no_msg("two answers");
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);

    $display("[%0d] case: answers with no request outstanding are ignored", cycle);
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "ack in Active");
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    step(ANSWER_CYCLES);
    check(par_done, "nak in Active: par_done low");
    par_en = 1'b0;
    enter_retrain();
    partner_send_tag(`LK_OPC_PAR_ACK, 2'd0, cur_req_tag - 1'b1);
    step(ANSWER_CYCLES);
    check(!par_done, "ack to an earlier request: par_done high");
    take_requests(0, 0, `LK_PAR_OFF, 24, "ack to a request for no parity");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    wait_done(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "ack to a request for no parity");
    raw_state_sts = `LK_ST_L1;
    step(2);
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "ack in L1");
    raw_state_sts = `LK_ST_ACTIVE;
    step(ANSWER_CYCLES);
    expect_no_msg("answers without a request");

    $display("[%0d] case: PAR_REQ outside Active, Retrain and Reset held until Retrain", cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    for (int s = 0; s < RESET_INDEX; s++) begin
      string where;
      where = $sformatf("PAR_REQ in state %h", other_state(s));
      raw_state_sts = other_state(s);
      step(2);
      new_partner_request();
      partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N2);
      step(ANSWER_CYCLES);
      check_states(1'b0, 1'b0, where);
      check(par_done, {where, ": par_done low"});
      expect_no_msg(where);
      enter_retrain();
      check(par_rx_en && (par_rx_n == `LK_PAR_N2), {where, ": not acked on Retrain entry"});
      take_msg(`LK_OPC_PAR_ACK, code, found);
      if (found) check(taken_tag == partner_tag, {where, ": answer with another number"});
      take_requests(0, 0, `LK_PAR_N1, 24, where);
      partner_send(`LK_OPC_PAR_NAK, 2'd0);
      finish_retrain(1'b0, 1'b1, {where, ": after Retrain"});
    end

    case_held_drop();

    $display("[%0d] case: partner request, enable on and off", cycle);
    negotiate(1'b1, `LK_PAR_N1, ANSWER_ACK, PARTNER_FIRST, `LK_PAR_N4, "both directions");
    negotiate(1'b0, `LK_PAR_N1, ANSWER_NAK, PARTNER_FIRST, `LK_PAR_N2, "own enable off");
    negotiate(1'b1, `LK_PAR_N2, ANSWER_NAK, PARTNER_AFTER, `LK_PAR_OFF, "partner enable off");

    $display("[%0d] case: PAR_REQ in Active held and answered on Retrain entry", cycle);
    negotiate(1'b1, `LK_PAR_N1, ANSWER_ACK, PARTNER_FIRST, `LK_PAR_N1, "before the held request");
    negotiate(1'b1, `LK_PAR_N2, ANSWER_ACK, PARTNER_IN_ACTIVE, `LK_PAR_N4, "held, enable on");
    negotiate(1'b0, `LK_PAR_N1, ANSWER_NAK, PARTNER_IN_ACTIVE, `LK_PAR_N2, "held, enable off");
    negotiate(1'b1, `LK_PAR_N1, ANSWER_ACK, PARTNER_IN_ACTIVE, `LK_PAR_OFF, "held, no parity");

    $display("[%0d] case: the receive state follows the latest answer", cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N4);
    step(10);
    enter_retrain();
    check(par_rx_en && (par_rx_n == `LK_PAR_N4), "latest answer: held request not acked");
    take_msg(`LK_OPC_PAR_ACK, code, found);
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_OFF);
    take_msg(`LK_OPC_PAR_NAK, code, found);
    check(!par_rx_en, "latest answer: a request for no parity left parity expected");
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N2);
    take_msg(`LK_OPC_PAR_ACK, code, found);
    check(par_rx_en && (par_rx_n == `LK_PAR_N2), "latest answer: last request not acked");
    take_requests(0, 0, `LK_PAR_N1, 24, "latest answer");
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    finish_retrain(1'b0, 1'b1, "latest answer");

    $display("[%0d] case: the enable sampled on Retrain entry answers the whole retrain", cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N2;
    enter_retrain();
    par_en = 1'b0;
    take_requests(0, 0, `LK_PAR_N2, 24, "sampled enable");
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N1);
    take_msg(`LK_OPC_PAR_ACK, code, found);
    check(par_rx_en, "sampled enable: a write in Retrain changed the answer");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    finish_retrain(1'b1, 1'b1, "sampled enable");

    $display("[%0d] case: held request answered with the enable at Retrain entry", cycle);
    par_en = 1'b0;
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N1);
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N2);
    step(20);
    expect_no_msg("held with enable off");
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    enter_retrain();
    take_msg(`LK_OPC_PAR_ACK, code, found);
    check(taken_tag == partner_tag, "held requests: the answer does not carry the last number");
    take_requests(0, 0, `LK_PAR_N1, 24, "held with enable off");
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    wait_done(ANSWER_CYCLES);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b1, "held, enable set before Retrain entry");
    check(par_rx_n == `LK_PAR_N2, "held, enable set before Retrain entry: par_rx_n");
    expect_no_msg("two held requests get one answer");
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);

    $display("[%0d] case: request held through L1 and answered when the wake enters Retrain",
             cycle);
    par_en = 1'b1;
    par_n  = `LK_PAR_N1;
    new_partner_request();
    partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N1);
    step(10);
    expect_no_msg("held before L1");
    raw_state_sts = `LK_ST_L1;
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "held in L1");
    expect_no_msg("held in L1");
    enter_retrain();
    take_msg(`LK_OPC_PAR_ACK, code, found);
    if (found) check(taken_tag == partner_tag, "held through L1: answer with another number");
    take_requests(0, 0, `LK_PAR_N1, 24, "held through L1");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    finish_retrain(1'b1, 1'b1, "held through L1");

    $display("[%0d] case: requests while an answer waits keep that one answer", cycle);
    for (int v = 0; v < 2; v++) begin
      int handed;
      int answers;
      bit stuck;
      logic [`LK_OPC_W-1:0] answer_opc;
      answer_opc = v[0] ? `LK_OPC_PAR_ACK : `LK_OPC_PAR_NAK;
      par_en = v[0];
      par_n = `LK_PAR_N1;
      enter_retrain();
      new_partner_request();
      step(20);
      ready_pct = 0;
      step(4);
      handed = answers_handed;
      stuck  = 1'b0;
      for (int i = 0; (i < 6) && !stuck; i++) begin
        partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N2);
        step(6);
        stuck = par_tx_valid && !par_tx_ready && (par_tx_opc == answer_opc);
      end
      check(stuck, "merge: no answer waits at the sideband port");
      for (int i = 0; i < 3; i++) begin
        partner_send(`LK_OPC_PAR_REQ, `LK_PAR_N2);
        step(3);
      end
      check(par_tx_valid && (par_tx_opc == answer_opc), "merge: waiting answer changed");
      handed = answers_handed - handed;
      ready_pct = 100;
      step(40);
      foreach (sent_q[i]) begin
        if (sent_q[i].opc == answer_opc) begin
          check(sent_q[i].tag == partner_tag, "merge: answer with another number");
        end
      end
      answers = count_msgs(answer_opc);
      void'(count_msgs(`LK_OPC_PAR_REQ));
      check(answers == handed + 1, $sformatf(
            "merge: %0d answers sent, expected %0d handed over and one waiting", answers, handed + 1
            ));
      check(par_rx_en == v[0], "merge: par_rx_en");
      if (v[0]) check(par_rx_n == `LK_PAR_N2, "merge: par_rx_n");
      expect_no_msg("merge");
      ready_pct = 70;
      raw_state_sts = `LK_ST_ACTIVE;
      step(4);
    end

    $display("[%0d] case: states clear on Retrain entry and in every other state", cycle);
    for (int s = 0; s < 6; s++) begin
      negotiate(1'b1, `LK_PAR_N2, ANSWER_ACK, PARTNER_AFTER, `LK_PAR_N1, "before leaving Active");
      leave_active(other_state(s), $sformatf("leaving Active to state %h", other_state(s)));
      step(ANSWER_CYCLES);
      check_states(1'b0, 1'b0, $sformatf("staying in state %h", other_state(s)));
      raw_state_sts = `LK_ST_ACTIVE;
      step(4);
      check_states(1'b0, 1'b0, "back in Active without a retrain");
      expect_no_msg("back in Active without a retrain");
    end
    negotiate(1'b1, `LK_PAR_N2, ANSWER_ACK, PARTNER_AFTER, `LK_PAR_N1, "before a retrain");
    par_en = 1'b0;
    retrain_unanswered("entering Retrain from Active");

    case_numbers();

    $display("[%0d] case: Retrain ends with the request outstanding", cycle);
    par_en = 1'b1;
    enter_retrain();
    take_msg(`LK_OPC_PAR_REQ, code, found);
    raw_state_sts = `LK_ST_LINKERROR;
    step(2);
    check(par_done, "par_done low after Retrain ended");
    partner_send(`LK_OPC_PAR_ACK, 2'd0);
    step(ANSWER_CYCLES);
    check_states(1'b0, 1'b0, "ack after Retrain ended");
    raw_state_sts = `LK_ST_RESET;
    step(2);
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
    expect_no_msg("Retrain ended");

    $display("[%0d] case: %0d random retrains with link management traffic", cycle, RANDOM_ROUNDS);
    lm_noise  = 1'b1;
    ready_pct = 40;
    for (int r = 0; r < RANDOM_ROUNDS; r++) begin
      answer_t  answer;
      partner_t partner;
      answer  = ($urandom_range(99) < 60) ? ANSWER_ACK : ANSWER_NAK;
      partner = partner_t'($urandom_range(3));
      if (r % 20 == 19) answer = ANSWER_NONE;
      negotiate($urandom_range(3) != 0, 2'($urandom_range(3)), answer, partner, 2'($urandom_range(3
                )), $sformatf("random round %0d", r));
      par_en = 1'b0;
      retrain_unanswered($sformatf("random round %0d: next Retrain", r));
    end
    lm_noise  = 1'b0;
    ready_pct = 70;
    step(20);
    check(lm_sent > 0, "no link management message competed for the sideband");
  endtask

  // ---------------------------------------------------------------------
  // Receive check
  // ---------------------------------------------------------------------

  // Stream model: data bytes since the last block, folded by offset in the block
  // Every module carries its own bytes and blocks, at the same block positions.
  int n_blocks;
  int block_bytes;
  bit [BEAT_BYTES-1:0] model_acc[MODULES];
  longint block_offset;
  bit [MODULES-1:0] block_corrupt;

  // Beat under construction
  logic [7:0] beat_bytes[MODULES][BEAT_BYTES];
  int beat_fill;
  bit beat_has_block;
  int beat_block_chunk;
  bit [MODULES-1:0] beat_block_bad;

  // Expected log per beat, by the cycle in which the beat is offered
  bit [MODULES-1:0] expect_bad[longint];
  int blocks_sent;
  int blocks_bad;
  int log_latency;
  int logs_seen;
  bit checking_logs;

  // Bad blocks by the modules they hit: one module alone, or every module
  int bad_alone[MODULES];
  int bad_all;

  // Check every log pulse against the blocks, once the latency is known
  always @(posedge clk) begin
    if (!rst && checking_logs) begin
      if (log_latency == 0) begin
        if (ce_parity != 0) begin
          for (int l = LOG_LATENCY_MAX; l >= 1; l--) begin
            if (expect_bad.exists(cycle - l) && expect_bad[cycle-l] == ce_parity) log_latency = l;
          end
          check(log_latency != 0, "parity log with no bad block before it");
          if (log_latency != 0) $display("[%0d] parity log latency %0d cycles", cycle, log_latency);
          logs_seen += $countones(ce_parity);
        end
      end else begin
        bit [MODULES-1:0] want;
        want = expect_bad.exists(cycle - log_latency) ? expect_bad[cycle-log_latency] : '0;
        check(ce_parity == want, $sformatf(
              "parity log %b, expected %b for the beat of cycle %0d",
              ce_parity,
              want,
              cycle - log_latency
              ));
        logs_seen += $countones(ce_parity);
      end
    end
  end

  function automatic int n_of(logic [`LK_PAR_N_W-1:0] code);
    return (code == `LK_PAR_N1) ? 1 : ((code == `LK_PAR_N2) ? 2 : 4);
  endfunction

  task automatic stream_start(logic [`LK_PAR_N_W-1:0] code);
    n_blocks = n_of(code);
    block_bytes = 64 * n_blocks;
    foreach (model_acc[m]) model_acc[m] = '0;
    block_offset = 0;
    block_corrupt = '0;
    beat_fill = 0;
    beat_has_block = 1'b0;
  endtask

  // Offer the finished beat, after a random gap
  task automatic emit_beat(int gap_pct);
    while ($urandom_range(99) < gap_pct) step();
    rx_par_beat_valid = 1'b1;
    for (int m = 0; m < MODULES; m++) begin
      for (int i = 0; i < BEAT_BYTES; i++) rx_par_beat[(m*BEAT_BYTES+i)*8+:8] = beat_bytes[m][i];
    end
    rx_par_block = beat_has_block;
    rx_par_block_chunk = beat_has_block ? beat_block_chunk[3:0] : 4'($urandom_range(15));
    expect_bad[cycle] = beat_has_block ? beat_block_bad : '0;
    step();
    rx_par_beat_valid = 1'b0;
    rx_par_block = 1'b0;
    rx_par_beat = {(64 * MODULES) {$urandom}};
    beat_fill = 0;
    beat_has_block = 1'b0;
  endtask

  // Put one byte on every module, in the same place of the beat
  task automatic put_byte(logic [7:0] value[MODULES], int gap_pct);
    for (int m = 0; m < MODULES; m++) beat_bytes[m][beat_fill] = value[m];
    beat_fill++;
    if (beat_fill == BEAT_BYTES) emit_beat(gap_pct);
  endtask

  // Pick the modules that an error hits: one alone or both
  function automatic bit [MODULES-1:0] pick_modules();
    if (MODULES == 1) return '1;
    case ($urandom_range(
        2
    ))
      0: return MODULES'(1);
      1: return MODULES'(2);
      default: return '1;
    endcase
  endfunction

  // Send data bytes, one of them corrupted on the wire of the given modules
  task automatic put_data(longint count, longint corrupt_at, int gap_pct,
                          bit [MODULES-1:0] victims = '1);
    for (longint i = 0; i < count; i++) begin
      logic [7:0] value[MODULES];
      for (int m = 0; m < MODULES; m++) begin
        value[m] = 8'($urandom);
        model_acc[m][block_offset%block_bytes] ^= ^value[m];
        if (i == corrupt_at && victims[m]) begin
          value[m] ^= 8'(1 << $urandom_range(7));
          block_corrupt[m] = 1'b1;
        end
      end
      block_offset++;
      put_byte(value, gap_pct);
    end
  endtask

  // Send the block that closes the data so far, with one error of the given kind
  // on the given modules
  task automatic put_block(int kind, int gap_pct, bit [MODULES-1:0] victims = '1);
    logic [7:0] parity[MODULES][];
    logic [7:0] value[MODULES];
    int victim;
    check(beat_fill % block_bytes == 0, "stream model placed a block off its alignment");
    for (int m = 0; m < MODULES; m++) begin
      parity[m] = new[block_bytes];
      for (int k = 0; k < block_bytes; k++) parity[m][k] = {7'd0, model_acc[m][k]};
      if (victims[m]) begin
        victim = $urandom_range(block_bytes - 1);
        if (kind == ERR_BIT0) parity[m][victim][0] = !parity[m][victim][0];
        if (kind == ERR_HIGH) parity[m][victim] |= 8'($urandom_range(127, 1) << 1);
      end
      beat_block_bad[m] = ((kind != ERR_NONE) && victims[m]) || block_corrupt[m];
    end
    beat_has_block   = 1'b1;
    beat_block_chunk = beat_fill / CHUNK_BYTES;
    blocks_sent++;
    blocks_bad += $countones(beat_block_bad);
    if (MODULES > 1 && beat_block_bad == '1) bad_all++;
    for (int m = 0; m < MODULES; m++) begin
      if (beat_block_bad == MODULES'(1 << m)) bad_alone[m]++;
    end
    foreach (model_acc[m]) model_acc[m] = '0;
    block_offset  = 0;
    block_corrupt = '0;
    for (int k = 0; k < block_bytes; k++) begin
      for (int m = 0; m < MODULES; m++) value[m] = parity[m][k];
      put_byte(value, gap_pct);
    end
  endtask

  // Data up to the next block at a chosen chunk of a later beat, then the block
  task automatic put_unit(int target_chunk, int extra_beats, int kind, int gap_pct);
    longint count;
    longint corrupt_at;
    bit [MODULES-1:0] victims;
    count = longint'(extra_beats) * BEAT_BYTES +
        ((target_chunk * CHUNK_BYTES - beat_fill + BEAT_BYTES) % BEAT_BYTES);
    corrupt_at = (kind == ERR_DATA) ? longint'($urandom_range(int'(count) - 1)) : -1;
    victims = pick_modules();
    put_data(count, corrupt_at, gap_pct, victims);
    put_block((kind == ERR_DATA) ? ERR_NONE : kind, gap_pct, victims);
  endtask

  // Negotiate the receive direction for one N code and enter Active
  task automatic open_receive(logic [`LK_PAR_N_W-1:0] code);
    logic [`LK_PAR_N_W-1:0] got;
    bit found;
    par_en = 1'b1;
    enter_retrain();
    partner_send(`LK_OPC_PAR_REQ, code);
    take_msg(`LK_OPC_PAR_REQ, got, found);
    partner_send(`LK_OPC_PAR_NAK, 2'd0);
    take_msg(`LK_OPC_PAR_ACK, got, found);
    step(ANSWER_CYCLES);
    check(par_rx_en && (par_rx_n == code), $sformatf("receive parity not open for N code %0d", code
          ));
    expect_no_msg("opening the receive check");
    raw_state_sts = `LK_ST_ACTIVE;
    step(2);
    stream_start(code);
  endtask

  // Complete the open beat with data and wait for its log
  task automatic drain_logs();
    if (beat_fill != 0) put_data(BEAT_BYTES - beat_fill, -1, 0);
    step(LOG_LATENCY_MAX + 4);
  endtask

  task automatic case_receive();
    logic [`LK_PAR_N_W-1:0] code;

    $display("[%0d] case: first bad block sets the log latency", cycle);
    open_receive(`LK_PAR_N1);
    checking_logs = 1'b1;
    put_unit(4, 1, ERR_BIT0, 0);
    drain_logs();
    check(log_latency != 0, "no log for a block with a bit 0 error");

    // A partner sends N codes 0 to 2, code 3 asks for no parity
    for (int n = 0; n < 3; n++) begin
      int step_chunks;
      code = n[1:0];
      $display("[%0d] case: N code %0d, blocks at every allowed chunk, clean and with errors",
               cycle, code);
      open_receive(code);
      step_chunks = 4 * n_blocks;
      for (int c = 0; c < 16; c += step_chunks) begin
        for (int kind = ERR_NONE; kind <= ERR_DATA; kind++) begin
          put_unit(c, $urandom_range(2, 1), kind, 0);
          put_unit(c, 1, ERR_NONE, 30);
        end
      end
      $display("[%0d] case: N code %0d, random blocks with gaps", cycle, code);
      for (int i = 0; i < 60; i++) begin
        int pick;
        int kind;
        pick = $urandom_range(99);
        kind = (pick < 55) ? ERR_NONE : ((pick < 70) ? ERR_BIT0 :
            ((pick < 85) ? ERR_HIGH : ERR_DATA));
        put_unit($urandom_range(16 / step_chunks - 1) * step_chunks, $urandom_range(3, 1), kind,
                 $urandom_range(40));
      end
      $display("[%0d] case: N code %0d, blocks at the specified spacing", cycle, code);
      for (int i = 0; i < 4; i++) begin
        longint count;
        bit [MODULES-1:0] victims;
        count   = 65536 * longint'(n_blocks);
        victims = pick_modules();
        put_data(count, (i == 2) ? longint'($urandom_range(65535)) : -1, 5, victims);
        put_block((i == 1) ? ERR_HIGH : ERR_NONE, 5, victims);
      end
      drain_logs();
    end

    $display("[%0d] case: leaving Active clears the accumulator", cycle);
    for (int r = 0; r < 6; r++) begin
      code = 2'($urandom_range(2));
      put_data(longint'($urandom_range(3000, 1)), -1, 10);
      drain_logs();
      par_en = 1'b0;
      if (r % 2 == 0) begin
        retrain_unanswered("leaving Active for Retrain");
      end else begin
        raw_state_sts = `LK_ST_L1;
        step(3);
        check_states(1'b0, 1'b0, "receive parity still open after leaving Active");
        raw_state_sts = `LK_ST_ACTIVE;
        step(3);
      end
      open_receive(code);
      put_unit($urandom_range(16 / (4 * n_blocks) - 1) * 4 * n_blocks, 1, ERR_NONE, 10);
      put_unit(0, 2, (r == 3) ? ERR_BIT0 : ERR_NONE, 10);
      drain_logs();
    end
    checking_logs = 1'b0;
    $display("[%0d] receive check: %0d blocks, %0d bad, %0d logs", cycle, blocks_sent, blocks_bad,
             logs_seen);
    check(logs_seen == blocks_bad, $sformatf("%0d logs for %0d bad blocks", logs_seen, blocks_bad));
    if (MODULES > 1) begin
      $display("[%0d] bad blocks on module 0 alone %0d, module 1 alone %0d, both %0d", cycle,
               bad_alone[0], bad_alone[MODULES-1], bad_all);
      foreach (bad_alone[m])
      check(bad_alone[m] > 0, $sformatf("no bad block on module %0d alone", m));
      check(bad_all > 0, "no bad block on every module at once");
    end
  endtask

  initial begin
    cycle = 0;
    tick_count = 0;
    tick = 1'b0;
    errors = 0;
    checks = 0;
    log_latency = 0;
    checking_logs = 1'b0;
    timeouts_seen = 0;
    answers_handed = 0;
    $display("[%0d] tb_lk_parity start", cycle);
    reset_dut();
    case_negotiation();
    reset_dut();
    raw_state_sts = `LK_ST_ACTIVE;
    step(4);
    case_receive();

    $display("[%0d] case: reset in mid-stream", cycle);
    put_data(1000, -1, 0);
    reset_dut();
    check(ce_parity == '0, "parity log after reset");

    $display("[%0d] %0d checks", cycle, checks);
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
