// Control units testbench: sideband engine, registers, capability exchange

module tb_ctl;
  `include "lk_defs.vh"

`ifdef TB_MODULES
  localparam int MODULES = `TB_MODULES;
`else
  localparam int MODULES = 1;
`endif
  localparam logic MODULES_BIT = (MODULES > 1);

  localparam longint TICK_DIV = 4;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int SB_MSGS = 4000;
  localparam int RANDOM_EXCHANGES = 400;
  localparam longint TIMEOUT_TICKS = 8192;
  localparam longint STALL_TICKS = 2048;

  logic clk;
  logic rst;
  longint cycle;
  int errors;
  int checks;
  int seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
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

  task automatic cycles(longint n);
    for (longint i = 0; i < n; i++) @(posedge clk);
  endtask

  // Independent sideband encoder
  function automatic logic [63:0] sb_encode(logic [5:0] opc, logic stack, logic [55:0] payload);
    logic [62:0] body;
    body = {payload, stack, opc};
    return {^body, body};
  endfunction

  function automatic bit opc_known(logic [5:0] opc);
    case (opc)
      6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h08, 6'h09, 6'h0A, 6'h10, 6'h11, 6'h12: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // =====================================================================
  // Sideband engine pair: A transmits, B receives
  // =====================================================================

  logic sa_m_valid;
  logic sa_m_ready;
  logic [63:0] sa_m_data;
  logic sa_lm_valid;
  logic sa_lm_ready;
  logic [5:0] sa_lm_opc;
  logic sa_lm_stack;
  logic [3:0] sa_lm_state;
  logic sa_par_valid;
  logic sa_par_ready;
  logic [5:0] sa_par_opc;
  logic [7:0] sa_par_tag;
  logic sa_cap_valid;
  logic sa_cap_ready;
  logic [5:0] sa_cap_opc;
  logic [`LK_CAP_W-1:0] sa_cap_word;
  logic sa_stall_valid;
  logic sa_stall_ready;

  logic sb_s_valid;
  logic [63:0] sb_s_data;
  logic sb_rx_adv;
  logic sb_rx_fin;
  logic [`LK_CAP_W-1:0] sb_rx_word;
  logic sb_rx_stall;
  logic sb_rx_restart;
  logic sb_rx_lm_req;
  logic sb_rx_lm_rsp;
  logic sb_rx_lm_pmnak;
  logic sb_rx_lm_stack;
  logic [3:0] sb_rx_lm_state;
  logic sb_rx_par_req;
  logic sb_rx_par_ack;
  logic sb_rx_par_nak;
  logic [7:0] sb_rx_par_tag;
  logic sb_ce;

  logic unused_sa;
  logic unused_sb;

  lk_sb u_sb_a (
      .clk(clk),
      .rst(rst),
      .m_sb_valid(sa_m_valid),
      .m_sb_ready(sa_m_ready),
      .m_sb_data(sa_m_data),
      .s_sb_valid(1'b0),
      .s_sb_data(64'd0),
      .lm_tx_valid(sa_lm_valid),
      .lm_tx_ready(sa_lm_ready),
      .lm_tx_opc(sa_lm_opc),
      .lm_tx_stack(sa_lm_stack),
      .lm_tx_state(sa_lm_state),
      .par_tx_valid(sa_par_valid),
      .par_tx_ready(sa_par_ready),
      .par_tx_opc(sa_par_opc),
      .par_tx_req_n(`LK_PAR_N1),
      .par_tx_tag(sa_par_tag),
      .cap_tx_valid(sa_cap_valid),
      .cap_tx_ready(sa_cap_ready),
      .cap_tx_opc(sa_cap_opc),
      .cap_tx_word(sa_cap_word),
      .stall_tx_valid(sa_stall_valid),
      .stall_tx_ready(sa_stall_ready),
      .rx_adv_cap(),
      .rx_fin_cap(),
      .rx_cap_word(),
      .rx_stall(),
      .rx_cap_restart(),
      .rx_lm_req(),
      .rx_lm_rsp(),
      .rx_lm_pmnak(),
      .rx_lm_stack(),
      .rx_lm_state(),
      .rx_par_req(),
      .rx_par_ack(),
      .rx_par_nak(),
      .rx_par_n(),
      .rx_par_tag(),
      .ce_sb(unused_sa)
  );

  lk_sb u_sb_b (
      .clk(clk),
      .rst(rst),
      .m_sb_valid(unused_sb),
      .m_sb_ready(1'b1),
      .m_sb_data(),
      .s_sb_valid(sb_s_valid),
      .s_sb_data(sb_s_data),
      .lm_tx_valid(1'b0),
      .lm_tx_ready(),
      .lm_tx_opc(`LK_OPC_LM_REQ),
      .lm_tx_stack(1'b0),
      .lm_tx_state(4'd0),
      .par_tx_valid(1'b0),
      .par_tx_ready(),
      .par_tx_opc(`LK_OPC_PAR_REQ),
      .par_tx_req_n(`LK_PAR_N1),
      .par_tx_tag(8'd0),
      .cap_tx_valid(1'b0),
      .cap_tx_ready(),
      .cap_tx_opc(`LK_OPC_ADV_CAP),
      .cap_tx_word({`LK_CAP_W{1'b0}}),
      .stall_tx_valid(1'b0),
      .stall_tx_ready(),
      .rx_adv_cap(sb_rx_adv),
      .rx_fin_cap(sb_rx_fin),
      .rx_cap_word(sb_rx_word),
      .rx_stall(sb_rx_stall),
      .rx_cap_restart(sb_rx_restart),
      .rx_lm_req(sb_rx_lm_req),
      .rx_lm_rsp(sb_rx_lm_rsp),
      .rx_lm_pmnak(sb_rx_lm_pmnak),
      .rx_lm_stack(sb_rx_lm_stack),
      .rx_lm_state(sb_rx_lm_state),
      .rx_par_req(sb_rx_par_req),
      .rx_par_ack(sb_rx_par_ack),
      .rx_par_nak(sb_rx_par_nak),
      .rx_par_n(),
      .rx_par_tag(sb_rx_par_tag),
      .ce_sb(sb_ce)
  );

  // Expected transmit words per class, in request order
  logic [63:0] exp_lm[$];
  logic [63:0] exp_par[$];
  logic [63:0] exp_stall[$];
  logic [63:0] exp_cap[$];
  int sb_sent;
  int sb_corrupted;
  int sb_unknown;
  int sb_delivered;
  int sb_rx_seen;
  bit sb_chan_on;
  logic [5:0] sb_order[$];

  always @(posedge clk) begin
    if (!rst) begin
      if (sa_lm_valid && sa_lm_ready) begin
        exp_lm.push_back(sb_encode(sa_lm_opc, sa_lm_stack, {52'd0, sa_lm_state}));
      end
      if (sa_par_valid && sa_par_ready) begin
        exp_par.push_back(sb_encode(sa_par_opc, 1'b0, {46'd0, sa_par_tag, 2'b00}));
      end
      if (sa_stall_valid && sa_stall_ready) begin
        exp_stall.push_back(sb_encode(`LK_OPC_ADV_STALL, 1'b0, 56'd0));
      end
      if (sa_cap_valid && sa_cap_ready) begin
        exp_cap.push_back(sb_encode(sa_cap_opc, 1'b0, {31'd0, sa_cap_word}));
      end
    end
  end

  // Check each transmitted word against its class, then corrupt some on the way to B
  typedef struct {
    logic [63:0] data;
    bit good;
  } sb_rx_exp_t;

  sb_rx_exp_t rx_pipe1;
  sb_rx_exp_t rx_pipe2;
  sb_rx_exp_t rx_pipe3;
  bit rx_pipe1_valid;
  bit rx_pipe2_valid;
  bit rx_pipe3_valid;

  always @(posedge clk) begin
    logic [63:0] expected;
    logic [63:0] word;
    int r;
    if (rst) begin
      sb_s_valid <= 1'b0;
      rx_pipe1_valid <= 1'b0;
      rx_pipe2_valid <= 1'b0;
      rx_pipe3_valid <= 1'b0;
    end else begin
      sb_s_valid <= 1'b0;
      rx_pipe3 <= rx_pipe2;
      rx_pipe3_valid <= rx_pipe2_valid;
      rx_pipe2 <= rx_pipe1;
      rx_pipe2_valid <= rx_pipe1_valid;
      rx_pipe1_valid <= 1'b0;
      if (sa_m_valid && sa_m_ready) begin
        sb_sent++;
        sb_order.push_back(sa_m_data[5:0]);
        case (sa_m_data[5:0])
          `LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK: begin
            expected = (exp_lm.size() > 0) ? exp_lm.pop_front() : 64'hX;
          end
          `LK_OPC_PAR_REQ, `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK: begin
            expected = (exp_par.size() > 0) ? exp_par.pop_front() : 64'hX;
          end
          `LK_OPC_ADV_STALL: begin
            expected = (exp_stall.size() > 0) ? exp_stall.pop_front() : 64'hX;
          end
          default: begin
            expected = (exp_cap.size() > 0) ? exp_cap.pop_front() : 64'hX;
          end
        endcase
        check(sa_m_data === expected, $sformatf("sideband word %h, expected %h", sa_m_data, expected
              ));
        check(!(^sa_m_data), "sideband word with odd parity");

        // Flip one bit, or send an unknown opcode with good parity
        word = sa_m_data;
        r = $urandom_range(99);
        if (sb_chan_on && r < 10) begin
          word[$urandom_range(63)] ^= 1'b1;
          sb_corrupted++;
        end else if (sb_chan_on && r < 15) begin
          logic [5:0] opc;
          do opc = 6'($urandom_range(63)); while (opc_known(opc));
          word = sb_encode(opc, word[6], word[62:7]);
          sb_unknown++;
        end
        sb_s_valid <= 1'b1;
        sb_s_data <= word;
        rx_pipe1.data <= word;
        rx_pipe1.good <= !(^word) && opc_known(word[5:0]);
        rx_pipe1_valid <= 1'b1;
        sb_delivered++;
      end
    end
  end

  // Two cycles after B samples the message it must show exactly the decoded pulse
  always @(posedge clk) begin
    logic [10:0] pulses;
    logic [5:0] opc;
    if (!rst) begin
      pulses = {
        sb_rx_adv,
        sb_rx_fin,
        sb_rx_stall,
        sb_rx_restart,
        sb_rx_lm_req,
        sb_rx_lm_rsp,
        sb_rx_lm_pmnak,
        sb_rx_par_req,
        sb_rx_par_ack,
        sb_rx_par_nak,
        sb_ce
      };
      if (!rx_pipe3_valid) begin
        check(pulses == 11'd0, "sideband pulse without a message");
      end else if (!rx_pipe3.good) begin
        check(pulses == 11'b00000000001, "corrupted message not dropped with ce_sb");
      end else begin
        sb_rx_seen++;
        opc = rx_pipe3.data[5:0];
        check(!sb_ce, "good message logged as bad");
        check(sb_rx_adv == (opc == `LK_OPC_ADV_CAP), "rx_adv_cap");
        check(sb_rx_fin == (opc == `LK_OPC_FIN_CAP), "rx_fin_cap");
        check(sb_rx_stall == ((opc == `LK_OPC_ADV_STALL) || (opc == `LK_OPC_FIN_STALL)),
              "rx_stall");
        check(sb_rx_restart == (opc == `LK_OPC_CAP_RESTART), "rx_cap_restart");
        check(sb_rx_lm_req == (opc == `LK_OPC_LM_REQ), "rx_lm_req");
        check(sb_rx_lm_rsp == (opc == `LK_OPC_LM_RSP), "rx_lm_rsp");
        check(sb_rx_lm_pmnak == (opc == `LK_OPC_LM_PMNAK), "rx_lm_pmnak");
        check(sb_rx_par_req == (opc == `LK_OPC_PAR_REQ), "rx_par_req");
        check(sb_rx_par_ack == (opc == `LK_OPC_PAR_ACK), "rx_par_ack");
        check(sb_rx_par_nak == (opc == `LK_OPC_PAR_NAK), "rx_par_nak");
        if ((opc == `LK_OPC_ADV_CAP) || (opc == `LK_OPC_FIN_CAP)) begin
          check(sb_rx_word == rx_pipe3.data[31:7], "rx_cap_word");
        end
        if ((opc == `LK_OPC_PAR_REQ) || (opc == `LK_OPC_PAR_ACK) || (opc == `LK_OPC_PAR_NAK)) begin
          check(sb_rx_par_tag == rx_pipe3.data[16:9], "rx_par_tag");
        end
        if ((opc == `LK_OPC_LM_REQ) || (opc == `LK_OPC_LM_RSP) || (opc == `LK_OPC_LM_PMNAK)) begin
          check(sb_rx_lm_stack == rx_pipe3.data[6], "rx_lm_stack");
          check(sb_rx_lm_state == rx_pipe3.data[10:7], "rx_lm_state");
        end
      end
    end
  end

  // Offer random requests on every class, each held until taken
  bit sb_drive;
  bit sb_manual;
  int sb_ready_pct;
  int prio_step;
  int prio_done;

  always @(posedge clk) begin
    int pick;
    if (rst) begin
      sa_lm_valid <= 1'b0;
      sa_par_valid <= 1'b0;
      sa_cap_valid <= 1'b0;
      sa_stall_valid <= 1'b0;
      sa_m_ready <= 1'b0;
    end else begin
      sa_m_ready <= ($urandom_range(99) < sb_ready_pct);
      if (sb_manual) begin
        if (sa_lm_ready) sa_lm_valid <= 1'b0;
        if (sa_par_ready) sa_par_valid <= 1'b0;
        if (sa_cap_ready) sa_cap_valid <= 1'b0;
        if (sa_stall_ready) sa_stall_valid <= 1'b0;
        if (prio_step != prio_done) begin
          prio_done <= prio_step;
          sa_cap_valid <= 1'b1;
          sa_cap_opc <= `LK_OPC_ADV_CAP;
          sa_cap_word <= (prio_step == 1) ? 25'h100ABCD : 25'h0001234;
          if (prio_step == 2) begin
            sa_lm_valid <= 1'b1;
            sa_lm_opc <= `LK_OPC_LM_REQ;
            sa_lm_stack <= 1'b1;
            sa_lm_state <= `LK_ST_ACTIVE;
            sa_par_valid <= 1'b1;
            sa_par_opc <= `LK_OPC_PAR_REQ;
            sa_par_tag <= 8'h5A;
            sa_stall_valid <= 1'b1;
          end
        end
      end else begin
        if (!sa_lm_valid || sa_lm_ready) begin
          pick = $urandom_range(2);
          sa_lm_valid <= sb_drive && ($urandom_range(9) == 0);
          case (pick)
            0: sa_lm_opc <= `LK_OPC_LM_REQ;
            1: sa_lm_opc <= `LK_OPC_LM_RSP;
            default: sa_lm_opc <= `LK_OPC_LM_PMNAK;
          endcase
          sa_lm_stack <= 1'($urandom);
          sa_lm_state <= 4'($urandom);
        end
        if (!sa_par_valid || sa_par_ready) begin
          pick = $urandom_range(2);
          sa_par_valid <= sb_drive && ($urandom_range(9) == 0);
          case (pick)
            0: sa_par_opc <= `LK_OPC_PAR_REQ;
            1: sa_par_opc <= `LK_OPC_PAR_ACK;
            default: sa_par_opc <= `LK_OPC_PAR_NAK;
          endcase
          sa_par_tag <= 8'($urandom);
        end
        if (!sa_cap_valid || sa_cap_ready) begin
          sa_cap_valid <= sb_drive && ($urandom_range(9) == 0);
          case ($urandom_range(2))
            0: sa_cap_opc <= `LK_OPC_ADV_CAP;
            1: sa_cap_opc <= `LK_OPC_FIN_CAP;
            default: sa_cap_opc <= `LK_OPC_CAP_RESTART;
          endcase
          sa_cap_word <= 25'($urandom);
        end
        if (!sa_stall_valid || sa_stall_ready) begin
          sa_stall_valid <= sb_drive && ($urandom_range(9) == 0);
        end
      end
    end
  end

  task automatic test_sb_random();
    $display("sideband: %0d random messages, random backpressure and corruption", SB_MSGS);
    sb_chan_on = 1'b1;
    sb_ready_pct = 60;
    sb_drive = 1'b1;
    while (sb_sent < SB_MSGS) cycles(1);
    sb_drive = 1'b0;
    sb_ready_pct = 100;
    cycles(50);
    check(exp_lm.size() == 0 && exp_par.size() == 0 && exp_stall.size() == 0 && exp_cap.size() == 0,
          "requests left unsent");
    check(sb_corrupted > 100 && sb_unknown > 50, "too few corrupted messages");
    $display("sideband: sent %0d, bit errors %0d, unknown opcodes %0d, decoded %0d", sb_sent,
             sb_corrupted, sb_unknown, sb_rx_seen);
  endtask

  // Fill every class buffer behind a stalled serializer, then check the send order
  task automatic test_sb_priority();
    $display("sideband: class priority behind a stalled serializer");
    sb_chan_on = 1'b0;
    sb_ready_pct = 0;
    sb_manual = 1'b1;
    cycles(4);
    sb_order.delete();
    prio_step = 1;
    cycles(4);
    prio_step = 2;
    cycles(4);
    check(!sa_lm_ready && !sa_par_ready && !sa_stall_ready && !sa_cap_ready,
          "class buffers not all full");
    check(sb_order.size() == 0, "message sent while the serializer was stalled");
    sb_ready_pct = 100;
    cycles(12);
    sb_manual = 1'b0;
    check(sb_order.size() == 5, $sformatf("priority test sent %0d messages", sb_order.size()));
    if (sb_order.size() == 5) begin
      check(sb_order[0] == `LK_OPC_ADV_CAP, "first message is not the one already loaded");
      check(
          ((sb_order[1] == `LK_OPC_LM_REQ) && (sb_order[2] == `LK_OPC_PAR_REQ)) ||
            ((sb_order[1] == `LK_OPC_PAR_REQ) && (sb_order[2] == `LK_OPC_LM_REQ)),
          "link management and parity not sent first");
      check(sb_order[3] == `LK_OPC_ADV_STALL, "stall not sent before advertise");
      check(sb_order[4] == `LK_OPC_ADV_CAP, "advertise not sent last");
    end
    check(exp_lm.size() == 0 && exp_par.size() == 0 && exp_stall.size() == 0 && exp_cap.size() == 0,
          "priority requests left unsent");
  endtask

  // =====================================================================
  // Register block
  // =====================================================================

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic [7:0] r_ce_set;
  logic [7:0] r_ue_set;
  logic [7:0] r_mod_set;
  logic r_numkind;
  logic r_ev_replay;
  logic r_ev_nak;
  logic [2:0] r_fmt;
  logic r_retry;
  logic [1:0] r_mux;
  logic [1:0] r_stack_en;
  logic [1:0] r_partner_limit;
  logic r_retimer;
  logic [8:0] r_credits;
  logic r_valid;
  logic [3:0] r_raw_sts;
  logic [3:0] r_flit0_sts;
  logic [3:0] r_flit1_sts;
  logic r_par_tx;
  logic r_par_rx;
  logic o_dp;
  logic o_streaming;
  logic o_cap_hold;
  logic o_link_en;
  logic o_retrain;
  logic [11:0] o_cap_en;
  logic o_par_en;
  logic [1:0] o_par_n;
  logic [8:0] o_threshold;
  logic o_irq;

  lk_regs #(
      .MODULES(MODULES)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_pstrb(apb_pstrb),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(apb_prdata),
      .s_apb_pready(apb_pready),
      .s_apb_pslverr(apb_pslverr),
      .ce_set(r_ce_set),
      .ue_set(r_ue_set),
      .mod_ce_set(r_mod_set),
      .ce_numkind(r_numkind),
      .ev_replay(r_ev_replay),
      .ev_nak_sent(r_ev_nak),
      .cfg_fmt(r_fmt),
      .cfg_retry(r_retry),
      .cfg_mux(r_mux),
      .cfg_stack_en(r_stack_en),
      .cfg_partner_limit(r_partner_limit),
      .cfg_retimer(r_retimer),
      .cfg_credits(r_credits),
      .cfg_valid(r_valid),
      .raw_state_sts(r_raw_sts),
      .flit0_state_sts(r_flit0_sts),
      .flit1_state_sts(r_flit1_sts),
      .par_tx_en(r_par_tx),
      .par_rx_en(r_par_rx),
      .ctrl_dp(o_dp),
      .ctrl_streaming(o_streaming),
      .ctrl_cap_hold(o_cap_hold),
      .ctrl_link_en(o_link_en),
      .ctrl_retrain(o_retrain),
      .cap_en(o_cap_en),
      .par_en(o_par_en),
      .par_n(o_par_n),
      .replay_threshold(o_threshold),
      .irq(o_irq)
  );

  // Register map as software sees it
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_CAP_EN = 12'h008;
  localparam logic [11:0] REG_PARITY = 12'h00C;
  localparam logic [11:0] REG_REPLAY = 12'h010;
  localparam logic [11:0] REG_CE_LOG = 12'h020;
  localparam logic [11:0] REG_CE_IRQ_EN = 12'h024;
  localparam logic [11:0] REG_UE_LOG = 12'h028;
  localparam logic [11:0] REG_UE_IRQ_EN = 12'h02C;
  localparam logic [11:0] REG_REPLAY_CNT = 12'h030;
  localparam logic [11:0] REG_NAK_CNT = 12'h034;
  localparam logic [11:0] REG_RESULT = 12'h040;
  localparam logic [11:0] REG_STATE = 12'h044;
  localparam logic [11:0] REG_MODULES = 12'h048;
  localparam logic [11:0] REG_MOD_LOG = 12'h04C;

  // MODULES and MOD_LOG exist only in the two-module build
  localparam bit MOD_MAPPED = (MODULES > 1);
  localparam logic [31:0] MOD_LOG_BITS = 32'h0000_0033;

  // One APB4 transfer followed by one idle cycle. The idle cycle keeps two writes of the same
  // signal out of one time step, which the simulator may commit in either order.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : 32'd0;
    apb_pstrb <= write ? strb : 4'd0;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    check(apb_pready, "PREADY low in the access phase");
    rdata = apb_prdata;
    err   = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    @(posedge clk);
  endtask

  // One APB4 transfer that waits in its access phase until PREADY is high, then one idle cycle.
  // It returns the number of access cycles that PREADY was low.
  task automatic apb_wait(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err, output int waits);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : 32'd0;
    apb_pstrb <= write ? 4'hF : 4'd0;
    @(posedge clk);
    apb_penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (!apb_pready && (waits < 100)) begin
      check(!apb_pslverr && (apb_prdata == 32'd0) || rst, "response while PREADY is low");
      waits++;
      @(posedge clk);
    end
    check(apb_pready, "access still waiting 100 cycles after reset");
    rdata = apb_prdata;
    err   = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    @(posedge clk);
  endtask

  // Hold reset for some cycles from the next edge, in parallel with a transfer
  task automatic pulse_reset(int delay, int length);
    cycles(delay);
    rst <= 1'b1;
    cycles(length);
    rst <= 1'b0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rd;
    logic err;
    apb(1'b1, addr, data, strb, rd, err);
    check(!err, $sformatf("PSLVERR on write to %h", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'd0, 4'd0, data, err);
    check(!err, $sformatf("PSLVERR on read of %h", addr));
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] rd;
    reg_read(addr, rd);
    check(rd == value, $sformatf("%s: read %h from %h, expected %h", what, rd, addr, value));
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb,
                                        logic [31:0] writable);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & writable;
    return (old_value & ~mask) | (data & mask);
  endfunction

  task automatic test_regs();
    logic [31:0] rd;
    logic [31:0] model_ctrl;
    logic [31:0] model_cap;
    logic [31:0] model_par;
    logic [31:0] model_replay;
    logic [31:0] model_ceen;
    logic err;
    int k;
    int waits;
    logic [11:0] unmapped[$];
    unmapped = '{12'h014, 12'h018, 12'h038, 12'h03C, 12'h100, 12'hFFC, 12'h005, 12'h022};
    if (MOD_MAPPED) begin
      unmapped.push_back(12'h050);
      unmapped.push_back(12'h04A);
    end else begin
      unmapped.push_back(REG_MODULES);
      unmapped.push_back(REG_MOD_LOG);
    end

    $display("registers: access in the first cycle after reset");
    rst <= 1'b1;
    cycles(3);
    rst <= 1'b0;
    apb(1'b1, REG_CAP_EN, 32'h0000_0ABC, 4'hF, rd, err);
    check(!err, "first write after reset failed");
    apb(1'b0, REG_CAP_EN, 32'd0, 4'd0, rd, err);
    check(!err && (rd == 32'h0000_0ABC), "first write after reset not read back");

    $display("registers: read in the first cycle after reset");
    reg_write(REG_CTRL, 32'h0000_0003);
    rst <= 1'b1;
    cycles(3);
    rst <= 1'b0;
    apb_wait(1'b0, REG_CTRL, 32'd0, rd, err, waits);
    check(!err && (waits == 0) && (rd == 32'h0000_0008),
          $sformatf("first read after reset: %h, error %b, %0d waits", rd, err, waits));

    // Setup and access phase in reset: the access waits and completes in the first cycle after
    // reset with the reset values
    $display("registers: read during reset");
    reg_write(REG_CAP_EN, 32'h0000_0ABC);
    fork
      pulse_reset(0, 4);
      begin
        @(posedge clk);
        apb_wait(1'b0, REG_CAP_EN, 32'd0, rd, err, waits);
      end
    join
    check(!err && (waits == 2) && (rd == 32'h0000_03FE),
          $sformatf("read during reset: %h, error %b, %0d waits", rd, err, waits));

    $display("registers: read whose access phase meets reset");
    reg_write(REG_CE_IRQ_EN, 32'h0000_005A);
    fork
      pulse_reset(1, 3);
      apb_wait(1'b0, REG_CE_IRQ_EN, 32'd0, rd, err, waits);
    join
    check(!err && (waits == 3) && (rd == 32'd0),
          $sformatf("read across reset: %h, error %b, %0d waits", rd, err, waits));

    $display("registers: write during reset");
    fork
      pulse_reset(0, 4);
      begin
        @(posedge clk);
        apb_wait(1'b1, REG_REPLAY, 32'h0000_0155, rd, err, waits);
      end
    join
    check(!err && (waits == 2), $sformatf("write during reset: error %b, %0d waits", err, waits));
    check(o_threshold == 9'h155, "write held through reset did not take effect after it");
    reg_expect(REG_REPLAY, 32'h0000_0155, "REPLAY written during reset");

    $display("registers: unmapped read during reset");
    fork
      pulse_reset(0, 3);
      begin
        @(posedge clk);
        apb_wait(1'b0, 12'h014, 32'd0, rd, err, waits);
      end
    join
    check(err && (waits == 1) && (rd == 32'd0),
          $sformatf("unmapped read during reset: %h, error %b, %0d waits", rd, err, waits));

    $display("registers: reset values");
    rst <= 1'b1;
    cycles(3);
    rst <= 1'b0;
    reg_expect(REG_ID, 32'h4C4B_0100, "ID");
    reg_expect(REG_CTRL, 32'h0000_0008, "CTRL reset");
    reg_expect(REG_CAP_EN, 32'h0000_03FE, "CAP_EN reset");
    reg_expect(REG_PARITY, 32'h0, "PARITY reset");
    reg_expect(REG_REPLAY, 32'h0000_0100, "REPLAY reset");
    reg_expect(REG_CE_LOG, 32'h0, "CE_LOG reset");
    reg_expect(REG_CE_IRQ_EN, 32'h0, "CE_IRQ_EN reset");
    reg_expect(REG_UE_LOG, 32'h0, "UE_LOG reset");
    reg_expect(REG_UE_IRQ_EN, 32'h0, "UE_IRQ_EN reset");
    reg_expect(REG_REPLAY_CNT, 32'h0, "REPLAY_CNT reset");
    reg_expect(REG_NAK_CNT, 32'h0, "NAK_CNT reset");
    check(
        o_link_en && !o_dp && !o_streaming && !o_cap_hold && (o_cap_en == 12'h3FE) &&
          !o_par_en && (o_par_n == 2'd0) && (o_threshold == 9'h100) && !o_irq,
        "field outputs after reset");

    $display("registers: read-write fields under random byte strobes");
    model_ctrl = 32'h8;
    model_cap = 32'h3FE;
    model_par = 32'h0;
    model_replay = 32'h100;
    model_ceen = 32'h0;
    for (k = 0; k < 200; k++) begin
      logic [31:0] data;
      logic [3:0] strb;
      int pick;
      data = $urandom;
      strb = 4'($urandom);
      pick = $urandom_range(4);
      case (pick)
        0: begin
          reg_write(REG_CTRL, data, strb);
          model_ctrl = merge(model_ctrl, data, strb, 32'h0000_000F);
        end
        1: begin
          reg_write(REG_CAP_EN, data, strb);
          model_cap = merge(model_cap, data, strb, 32'h0000_0FFF);
        end
        2: begin
          reg_write(REG_PARITY, data, strb);
          model_par = merge(model_par, data, strb, 32'h0000_0007);
        end
        3: begin
          reg_write(REG_REPLAY, data, strb);
          model_replay = merge(model_replay, data, strb, 32'h0000_01FF);
        end
        default: begin
          reg_write(REG_CE_IRQ_EN, data, strb);
          model_ceen = merge(model_ceen, data, strb, 32'h0000_00FF);
        end
      endcase
      reg_expect(REG_CTRL, model_ctrl, "CTRL");
      reg_expect(REG_CAP_EN, model_cap, "CAP_EN");
      reg_expect(REG_PARITY, model_par, "PARITY");
      reg_expect(REG_REPLAY, model_replay, "REPLAY");
      reg_expect(REG_CE_IRQ_EN, model_ceen, "CE_IRQ_EN");
      check({o_link_en, o_cap_hold, o_streaming, o_dp} == model_ctrl[3:0], "CTRL outputs");
      check(o_cap_en == model_cap[11:0], "CAP_EN output");
      check({o_par_n, o_par_en} == model_par[2:0], "PARITY outputs");
      check(o_threshold == model_replay[8:0], "REPLAY output");
    end
    reg_write(REG_CE_IRQ_EN, 32'h0);

    $display("registers: retrain pulse");
    fork
      reg_write(REG_CTRL, 32'h0000_0018);
      begin
        int seen;
        seen = 0;
        repeat (6) begin
          @(posedge clk);
          if (o_retrain) seen++;
        end
        check(seen == 1, $sformatf("retrain pulse lasted %0d cycles", seen));
      end
    join
    reg_expect(REG_CTRL, 32'h0000_0008, "CTRL after retrain");

    $display("registers: read-only offsets ignore writes");
    reg_write(REG_ID, 32'hFFFF_FFFF);
    reg_expect(REG_ID, 32'h4C4B_0100, "ID after write");
    r_fmt <= `LK_FMT_68B;
    r_retry <= 1'b1;
    r_mux <= `LK_MUX_DYNAMIC;
    r_stack_en <= 2'b11;
    r_partner_limit <= 2'b10;
    r_retimer <= 1'b1;
    r_credits <= 9'h1A5;
    r_valid <= 1'b1;
    r_raw_sts <= `LK_ST_RETRAIN;
    r_flit0_sts <= `LK_ST_ACTIVE;
    r_flit1_sts <= `LK_ST_L1;
    r_par_tx <= 1'b1;
    r_par_rx <= 1'b0;
    reg_write(REG_RESULT, 32'h0);
    reg_expect(REG_RESULT, {1'b1, 11'd0, 9'h1A5, 1'b1, 2'b10, 2'b11, 2'd2, 1'b1, 3'd4}, "RESULT");
    reg_expect(REG_STATE, {18'd0, 1'b0, 1'b1, `LK_ST_L1, `LK_ST_ACTIVE, `LK_ST_RETRAIN}, "STATE");

    $display("registers: unmapped offsets");
    foreach (unmapped[i]) begin
      logic [11:0] addr;
      addr = unmapped[i];
      apb(1'b0, addr, 32'd0, 4'd0, rd, err);
      check(err && (rd == 32'd0), $sformatf("unmapped read of %h", addr));
      apb(1'b1, addr, 32'hFFFF_FFFF, 4'hF, rd, err);
      check(err, $sformatf("unmapped write of %h", addr));
    end
    reg_expect(REG_CAP_EN, model_cap, "CAP_EN after unmapped writes");

    $display("registers: error logs, set wins over clear");
    r_ce_set <= 8'h05;
    r_ue_set <= 8'h40;
    @(posedge clk);
    r_ce_set <= 8'h00;
    r_ue_set <= 8'h00;
    reg_expect(REG_CE_LOG, 32'h05, "CE_LOG after set");
    reg_expect(REG_UE_LOG, 32'h40, "UE_LOG after set");
    reg_write(REG_CE_LOG, 32'h04);
    reg_expect(REG_CE_LOG, 32'h01, "CE_LOG after clear");
    reg_write(REG_CE_LOG, 32'h01, 4'h0);
    reg_expect(REG_CE_LOG, 32'h01, "CE_LOG after a write without strobes");
    fork
      reg_write(REG_CE_LOG, 32'h01);
      begin
        @(posedge clk);
        r_ce_set <= 8'h01;
        @(posedge clk);
        r_ce_set <= 8'h00;
      end
    join
    reg_expect(REG_CE_LOG, 32'h01, "CE_LOG bit set and cleared in one cycle");
    reg_write(REG_CE_LOG, 32'hFF);
    reg_write(REG_UE_LOG, 32'hFF);
    reg_expect(REG_CE_LOG, 32'h00, "CE_LOG after clear all");
    reg_expect(REG_UE_LOG, 32'h00, "UE_LOG after clear all");

    $display("registers: interrupt");
    reg_write(REG_UE_IRQ_EN, 32'h08);
    r_ue_set <= 8'h04;
    @(posedge clk);
    r_ue_set <= 8'h00;
    cycles(3);
    check(!o_irq, "irq from a disabled log bit");
    r_ue_set <= 8'h08;
    @(posedge clk);
    r_ue_set <= 8'h00;
    @(posedge clk);
    check(!o_irq, "irq earlier than one cycle after the log bit");
    @(posedge clk);
    check(o_irq, "irq not raised one cycle after the log bit");
    reg_write(REG_UE_LOG, 32'h08);
    cycles(2);
    check(!o_irq, "irq not dropped after clear");
    reg_write(REG_UE_LOG, 32'h04);
    reg_write(REG_UE_IRQ_EN, 32'h0);

    $display("registers: counters");
    repeat (7) begin
      r_ev_replay <= 1'b1;
      @(posedge clk);
      r_ev_replay <= 1'b0;
      @(posedge clk);
    end
    r_ev_nak <= 1'b1;
    cycles(5);
    r_ev_nak <= 1'b0;
    reg_expect(REG_REPLAY_CNT, 32'd7, "REPLAY_CNT");
    reg_expect(REG_NAK_CNT, 32'd5, "NAK_CNT");
    fork
      reg_write(REG_REPLAY_CNT, 32'd0, 4'h0);
      begin
        @(posedge clk);
        r_ev_replay <= 1'b1;
        @(posedge clk);
        r_ev_replay <= 1'b0;
      end
    join
    reg_expect(REG_REPLAY_CNT, 32'd1, "REPLAY_CNT written and incremented in one cycle");
    reg_write(REG_NAK_CNT, 32'hFFFF_FFFF);
    reg_expect(REG_NAK_CNT, 32'd0, "NAK_CNT after write");

    // Preload the counter to test saturation without 2^32 events; assertions are off for the
    // two cycles in which the preload jumps the count
    $assertoff;
    u_regs.nak_cnt_reg = 32'hFFFF_FFFE;
    cycles(2);
    $asserton;
    r_ev_nak <= 1'b1;
    cycles(4);
    r_ev_nak <= 1'b0;
    reg_expect(REG_NAK_CNT, 32'hFFFF_FFFF, "NAK_CNT saturation");
    reg_write(REG_NAK_CNT, 32'd0);
    reg_expect(REG_NAK_CNT, 32'd0, "NAK_CNT after clear");
  endtask

  // Write MOD_LOG while the module errors of the access cycle are driven
  task automatic mod_log_race(logic [31:0] data, logic [3:0] strb, logic [7:0] set);
    logic [31:0] rd;
    logic err;
    fork
      apb(1'b1, REG_MOD_LOG, data, strb, rd, err);
      begin
        @(posedge clk);
        r_mod_set <= set;
        @(posedge clk);
        r_mod_set <= 8'd0;
      end
    join
    check(err == !MOD_MAPPED, $sformatf("MOD_LOG write: error %b", err));
  endtask

  task automatic mod_log_expect(logic [31:0] value, string what);
    logic [31:0] rd;
    logic err;
    apb(1'b0, REG_MOD_LOG, 32'd0, 4'd0, rd, err);
    check(err == !MOD_MAPPED, $sformatf("%s: MOD_LOG read error %b", what, err));
    check(rd == (MOD_MAPPED ? value : 32'd0), $sformatf(
          "%s: MOD_LOG read %h, expected %h", what, rd, MOD_MAPPED ? value : 32'd0));
  endtask

  task automatic test_mod_regs();
    logic [31:0] rd;
    logic [31:0] model;
    logic err;
    int waits;

    $display("registers: MODULES and MOD_LOG with %0d module(s), mapped %0d", MODULES, MOD_MAPPED);
    fork
      pulse_reset(0, 3);
      begin
        @(posedge clk);
        apb_wait(1'b0, REG_MODULES, 32'd0, rd, err, waits);
      end
    join
    check((err == !MOD_MAPPED) && (waits == 1) && (rd == {31'd0, MODULES_BIT}), $sformatf(
          "MODULES read during reset: %h, error %b, %0d waits", rd, err, waits));
    for (int k = 0; k < 2; k++) begin
      apb(1'b0, REG_MODULES, 32'd0, 4'd0, rd, err);
      check((err == !MOD_MAPPED) && (rd == {31'd0, MODULES_BIT}), $sformatf(
            "MODULES read: %h, error %b", rd, err));
      apb(1'b1, REG_MODULES, 32'hFFFF_FFFE, 4'hF, rd, err);
      check(err == !MOD_MAPPED, $sformatf("MODULES write: error %b", err));
    end
    mod_log_expect(32'd0, "after reset");

    $display("registers: MOD_LOG and the CE_LOG CRC and parity bits set by module errors");
    r_mod_set <= 8'hFF;
    @(posedge clk);
    r_mod_set <= 8'h00;
    cycles(3);
    reg_expect(REG_CE_LOG, 32'h11, "CE_LOG after module errors");
    mod_log_expect(MOD_LOG_BITS, "all module errors");
    reg_write(REG_CE_LOG, 32'hFF);
    reg_expect(REG_CE_LOG, 32'h0, "CE_LOG after its clear");

    $display("registers: an ack header of a numbered unit logged as a module 0 CRC failure");
    mod_log_race(32'h0000_00FF, 4'h1, 8'h00);
    mod_log_expect(32'h0, "MOD_LOG cleared");
    r_numkind <= 1'b1;
    @(posedge clk);
    r_numkind <= 1'b0;
    cycles(3);
    reg_expect(REG_CE_LOG, 32'h01, "CE_LOG after the ack header");
    mod_log_expect(32'h01, "MOD_LOG after the ack header");
    reg_write(REG_CE_LOG, 32'hFF);

    $display("registers: a module parity error raises the interrupt through CE_LOG bit 4");
    reg_write(REG_CE_IRQ_EN, 32'h10);
    reg_write(REG_UE_IRQ_EN, 32'hFF);
    r_mod_set <= 8'hFF;
    @(posedge clk);
    r_mod_set <= 8'h00;
    cycles(3);
    check(o_irq, "module errors did not raise irq with CE_IRQ_EN bit 4 set");
    reg_write(REG_CE_LOG, 32'hFF);
    cycles(2);
    check(!o_irq, "irq still high after the CE_LOG clear");
    reg_write(REG_CE_IRQ_EN, 32'h0);
    reg_write(REG_UE_IRQ_EN, 32'h0);

    $display("registers: MOD_LOG write one to clear, byte strobes");
    mod_log_race(32'h0000_0011, 4'h0, 8'h00);
    mod_log_expect(MOD_LOG_BITS, "write without strobes");
    mod_log_race(32'hFFFF_FF11, 4'hE, 8'h00);
    mod_log_expect(MOD_LOG_BITS, "write of ones in bytes 3:1 only");
    mod_log_race(32'h0000_0011, 4'h1, 8'h00);
    mod_log_expect(32'h22, "clear of bits 0 and 4");
    mod_log_race(32'h0000_00CC, 4'h1, 8'h00);
    mod_log_expect(32'h22, "clear of bits without a field");

    $display("registers: MOD_LOG set and clear in one cycle");
    mod_log_race(32'h0000_0002, 4'h1, 8'h02);
    mod_log_expect(32'h22, "bit 1 set and cleared in one cycle");
    mod_log_race(32'h0000_0020, 4'h1, 8'h01);
    mod_log_expect(32'h03, "bit 5 cleared while bit 0 is set");
    mod_log_race(32'h0000_00FF, 4'h1, 8'h10);
    mod_log_expect(32'h10, "clear all while bit 4 is set");

    model = 32'h10;
    for (int k = 0; k < 100; k++) begin
      logic [31:0] data;
      logic [ 3:0] strb;
      logic [ 7:0] set;
      data = $urandom;
      strb = 4'($urandom);
      set  = ($urandom_range(1) == 1) ? 8'($urandom) : 8'd0;
      mod_log_race(data, strb, set);
      model = (model & ~(data &{24'd0, {8{strb[0]}}})) | ({24'd0, set} & MOD_LOG_BITS);
      mod_log_expect(model, $sformatf("random set and clear %0d", k));
    end
    mod_log_race(32'hFF, 4'h1, 8'h00);
    mod_log_expect(32'h0, "clear all");
  endtask

  // =====================================================================
  // Capability exchange: two adapters through two sideband engines
  // =====================================================================

  logic x_tick[2];
  logic [3:0] x_raw[2];
  logic [11:0] x_cap_en[2];
  logic x_dp[2];
  logic x_streaming[2];
  logic x_hold[2];
  logic x_retry_ok[2];

  logic x_rx_adv[2];
  logic x_rx_fin[2];
  logic [`LK_CAP_W-1:0] x_rx_word[2];
  logic x_rx_stall[2];
  logic x_rx_restart[2];
  logic x_side_rst[2];
  logic x_rst[2];
  logic x_cap_valid[2];
  logic x_cap_ready[2];
  logic [5:0] x_cap_opc[2];
  logic [`LK_CAP_W-1:0] x_cap_word[2];
  logic x_stall_valid[2];
  logic x_stall_ready[2];
  logic [2:0] x_fmt[2];
  logic x_retry[2];
  logic [1:0] x_mux[2];
  logic [1:0] x_stack_en[2];
  logic [1:0] x_partner_limit[2];
  logic [1:0] x_local_limit[2];
  logic x_retimer[2];
  logic [8:0] x_credits[2];
  logic x_valid[2];
  logic x_fail[2];
  logic x_ue_timeout[2];
  logic x_ue_resolve[2];
  logic x_m_valid[2];
  logic x_m_ready[2];
  logic [63:0] x_m_data[2];
  logic x_s_valid[2];
  logic [63:0] x_s_data[2];
  logic x_ce_sb[2];

  for (genvar s = 0; s < 2; s++) begin : g_side
    // One side can be reset alone, as a partner that restarts
    assign x_rst[s] = rst || x_side_rst[s];

    lk_capx #(
        .MODULES(MODULES)
    ) u_capx (
        .clk(clk),
        .rst(x_rst[s]),
        .tick(x_tick[s]),
        .raw_state_sts(x_raw[s]),
        .raw_train_retry_ok(x_retry_ok[s]),
        .cap_en(x_cap_en[s]),
        .ctrl_dp(x_dp[s]),
        .ctrl_streaming(x_streaming[s]),
        .ctrl_cap_hold(x_hold[s]),
        .rx_adv_cap(x_rx_adv[s]),
        .rx_fin_cap(x_rx_fin[s]),
        .rx_cap_word(x_rx_word[s]),
        .rx_stall(x_rx_stall[s]),
        .rx_cap_restart(x_rx_restart[s]),
        .cap_tx_valid(x_cap_valid[s]),
        .cap_tx_ready(x_cap_ready[s]),
        .cap_tx_opc(x_cap_opc[s]),
        .cap_tx_word(x_cap_word[s]),
        .stall_tx_valid(x_stall_valid[s]),
        .stall_tx_ready(x_stall_ready[s]),
        .cfg_fmt(x_fmt[s]),
        .cfg_retry(x_retry[s]),
        .cfg_mux(x_mux[s]),
        .cfg_stack_en(x_stack_en[s]),
        .cfg_partner_limit(x_partner_limit[s]),
        .cfg_local_limit(x_local_limit[s]),
        .cfg_retimer(x_retimer[s]),
        .cfg_credits(x_credits[s]),
        .cfg_valid(x_valid[s]),
        .cap_fail(x_fail[s]),
        .ue_cap_timeout(x_ue_timeout[s]),
        .ue_resolve(x_ue_resolve[s])
    );

    lk_sb u_sb (
        .clk(clk),
        .rst(x_rst[s]),
        .m_sb_valid(x_m_valid[s]),
        .m_sb_ready(x_m_ready[s]),
        .m_sb_data(x_m_data[s]),
        .s_sb_valid(x_s_valid[s]),
        .s_sb_data(x_s_data[s]),
        .lm_tx_valid(1'b0),
        .lm_tx_ready(),
        .lm_tx_opc(`LK_OPC_LM_REQ),
        .lm_tx_stack(1'b0),
        .lm_tx_state(4'd0),
        .par_tx_valid(1'b0),
        .par_tx_ready(),
        .par_tx_opc(`LK_OPC_PAR_REQ),
        .par_tx_req_n(`LK_PAR_N1),
        .par_tx_tag(8'd0),
        .cap_tx_valid(x_cap_valid[s]),
        .cap_tx_ready(x_cap_ready[s]),
        .cap_tx_opc(x_cap_opc[s]),
        .cap_tx_word(x_cap_word[s]),
        .stall_tx_valid(x_stall_valid[s]),
        .stall_tx_ready(x_stall_ready[s]),
        .rx_adv_cap(x_rx_adv[s]),
        .rx_fin_cap(x_rx_fin[s]),
        .rx_cap_word(x_rx_word[s]),
        .rx_stall(x_rx_stall[s]),
        .rx_cap_restart(x_rx_restart[s]),
        .rx_lm_req(),
        .rx_lm_rsp(),
        .rx_lm_pmnak(),
        .rx_lm_stack(),
        .rx_lm_state(),
        .rx_par_req(),
        .rx_par_ack(),
        .rx_par_nak(),
        .rx_par_n(),
        .rx_par_tag(),
        .ce_sb(x_ce_sb[s])
    );
  end

  // Timebase: each side ticks every TICK_DIV cycles, at its own phase
  longint x_ticks[2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      x_tick[s] <= ((cycle + longint'(s * 2)) % TICK_DIV) == 0;
      if (x_tick[s]) x_ticks[s] <= x_ticks[s] + 1;
    end
  end

  // Outcome of each side
  bit x_done[2];
  bit x_failed[2];
  bit x_fail_timeout[2];
  longint x_start_tick[2];
  longint x_end_tick[2];

  // Sideband wire per direction: in order, with a random delay and optional corruption
  typedef struct {
    logic [63:0] data;
    longint due;
  } wire_item_t;

  wire_item_t x_wire[2][$];
  longint x_last_due[2];
  int x_delay_max;
  int x_ready_pct;
  logic [5:0] x_corrupt_opc[2];
  int x_corrupt_left[2];
  bit x_corrupt_all[2];
  bit x_tamper_fin[2];
  bit x_flip_modules[2];
  bit x_flip_fin_modules[2];
  int x_modules_checked;
  int x_msgs[2];
  logic [5:0] x_sent_opc[2][$];
  int x_stalls_sent[2];
  longint x_stall_tick[2][$];
  longint x_last_stall_rx_tick[2];
  int x_ce_count[2];

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      wire_item_t item;
      x_s_valid[1-d] <= 1'b0;
      x_m_ready[d]   <= ($urandom_range(99) < x_ready_pct);
      if (x_m_valid[d] && x_m_ready[d]) begin
        item.data = x_m_data[d];
        if (item.data[5:0] == `LK_OPC_ADV_STALL) begin
          x_stalls_sent[d]++;
          x_stall_tick[d].push_back(x_ticks[d]);
        end
        if (x_corrupt_all[d] ||
            ((x_corrupt_left[d] > 0) && (item.data[5:0] == x_corrupt_opc[d]))) begin
          item.data[63] = !item.data[63];
          if (x_corrupt_left[d] > 0) x_corrupt_left[d]--;
        end
        if ((item.data[5:0] == `LK_OPC_ADV_CAP) || (item.data[5:0] == `LK_OPC_FIN_CAP)) begin
          check(item.data[7+`LK_CAP_MODULES] == MODULES_BIT, $sformatf(
                "side %0d sent opcode %h with module bit %b",
                d,
                item.data[5:0],
                item.data[7+`LK_CAP_MODULES]
                ));
          x_modules_checked++;
        end
        if (x_tamper_fin[d] && (item.data[5:0] == `LK_OPC_FIN_CAP)) begin
          item.data = sb_encode(item.data[5:0], item.data[6], item.data[62:7] ^ 56'h200);
        end
        // A partner of the other module count, as the receiver sees it
        if ((x_flip_modules[d] && (item.data[5:0] == `LK_OPC_ADV_CAP)) ||
            (x_flip_fin_modules[d] && (item.data[5:0] == `LK_OPC_FIN_CAP))) begin
          item.data =
              sb_encode(item.data[5:0], item.data[6], item.data[62:7] ^ (56'd1 << `LK_CAP_MODULES));
        end
        item.due = cycle + 2 + longint'($urandom_range(x_delay_max));
        if (item.due <= x_last_due[d]) item.due = x_last_due[d] + 1;
        x_last_due[d] = item.due;
        x_wire[d].push_back(item);
        x_msgs[d]++;
        x_sent_opc[d].push_back(item.data[5:0]);
      end
      if ((x_wire[d].size() > 0) && (x_wire[d][0].due <= cycle)) begin
        item = x_wire[d].pop_front();
        x_s_valid[1-d] <= 1'b1;
        x_s_data[1-d]  <= item.data;
      end
      if (x_rx_stall[1-d] && !x_fail[1-d] && !x_done[1-d] && !x_failed[1-d]) begin
        x_last_stall_rx_tick[1-d] = x_ticks[1-d];
      end
      if (x_ce_sb[1-d]) x_ce_count[1-d]++;
    end
  end

  // Latch each side's outcome
  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (x_valid[s] && !x_done[s]) begin
        x_done[s] = 1'b1;
        x_end_tick[s] = x_ticks[s];
      end
      if (x_fail[s] && !x_failed[s]) begin
        x_failed[s] = 1'b1;
        x_fail_timeout[s] = x_ue_timeout[s];
        x_end_tick[s] = x_ticks[s];
      end
    end
  end

  // Reference resolution, written from the capability exchange rules
  typedef struct {
    bit ok;
    logic [2:0] fmt;
    bit retry;
    logic [1:0] mux;
    logic [1:0] stacks;
  } ref_t;

  function automatic logic [11:0] advertised(logic [11:0] en, bit retry_ok);
    logic [11:0] w;
    w = en;
    w[5] = en[5] && retry_ok;
    if (!w[5]) w[4:1] = 4'b0000;
    return w;
  endfunction

  function automatic ref_t ref_resolve(logic [11:0] a, logic [11:0] b);
    ref_t r;
    logic [11:0] c;
    bit both;
    r.ok = 1'b1;
    r.fmt = 3'd0;
    r.retry = 1'b0;
    r.mux = 2'd0;
    r.stacks = 2'b00;
    c = a & b;
    both = c[8] && c[9];
    if (c[0]) r.fmt = `LK_FMT_RAW;
    else if (c[3]) r.fmt = `LK_FMT_LATSPARE;
    else if (c[2]) r.fmt = `LK_FMT_LAT;
    else if (c[1]) r.fmt = `LK_FMT_STD;
    else if (c[4]) r.fmt = `LK_FMT_68B;
    else r.ok = 1'b0;
    r.retry = c[5] && (r.fmt != `LK_FMT_RAW);
    if ((r.fmt != `LK_FMT_RAW) && c[7] && both) begin
      r.mux = `LK_MUX_DYNAMIC;
      r.stacks = 2'b11;
    end else if ((r.fmt != `LK_FMT_RAW) && c[6] && both) begin
      r.mux = `LK_MUX_STATIC;
      r.stacks = 2'b11;
    end else if (c[8]) begin
      r.stacks = 2'b01;
    end else if (c[9]) begin
      r.stacks = 2'b10;
    end else begin
      r.ok = 1'b0;
    end
    return r;
  endfunction

  // Wait until both sideband directions, both request ports and the engines' class buffers are
  // empty, and no CAP_RESTART is still to be offered
  function automatic bit x_busy();
    return (x_wire[0].size() > 0) || (x_wire[1].size() > 0) || x_m_valid[0] || x_m_valid[1] ||
        x_cap_valid[0] || x_cap_valid[1] || x_stall_valid[0] || x_stall_valid[1] ||
        g_side[0].u_sb.cap_buf_valid_reg || g_side[1].u_sb.cap_buf_valid_reg ||
        g_side[0].u_sb.stall_buf_valid_reg || g_side[1].u_sb.stall_buf_valid_reg ||
        g_side[0].u_capx.restart_pend || g_side[1].u_capx.restart_pend;
  endfunction

  task automatic x_drain();
    while (x_busy()) cycles(1);
    cycles(4);
  endtask

  // Take both sides through LinkError and raw RESET, as the PHY does after a failure. The
  // sideband drains while the raw interface is in LinkError, which lasts far longer than a
  // message takes on a real link.
  task automatic x_reset_link();
    x_raw[0] <= `LK_ST_LINKERROR;
    x_raw[1] <= `LK_ST_LINKERROR;
    cycles(3);
    x_hold[0] <= 1'b0;
    x_hold[1] <= 1'b0;
    while ((x_wire[0].size() > 0) || (x_wire[1].size() > 0) || x_m_valid[0] || x_m_valid[1] ||
           x_cap_valid[0] || x_cap_valid[1] || x_stall_valid[0] || x_stall_valid[1]) begin
      cycles(1);
    end
    cycles(4);
    x_raw[0] <= `LK_ST_RESET;
    x_raw[1] <= `LK_ST_RESET;
    cycles(4);
    x_drain();
    for (int s = 0; s < 2; s++) begin
      x_done[s] = 1'b0;
      x_failed[s] = 1'b0;
      x_fail_timeout[s] = 1'b0;
      x_corrupt_left[s] = 0;
      x_corrupt_all[s] = 1'b0;
      x_tamper_fin[s] = 1'b0;
      x_flip_modules[s] = 1'b0;
      x_flip_fin_modules[s] = 1'b0;
      x_stalls_sent[s] = 0;
      x_stall_tick[s].delete();
      x_last_stall_rx_tick[s] = -1;
      x_ce_count[s] = 0;
      x_msgs[s] = 0;
      x_sent_opc[s].delete();
    end
  endtask

  task automatic x_config(int s, logic [11:0] en, bit dp, bit streaming, bit retry_ok,
                          bit hold = 1'b0);
    x_cap_en[s] <= en;
    x_dp[s] <= dp;
    x_streaming[s] <= streaming;
    x_retry_ok[s] <= retry_ok;
    x_hold[s] <= hold;
  endtask

  // Raise raw ACTIVE on both sides, the second after a skew
  task automatic x_start(int first, longint skew);
    x_raw[first] <= `LK_ST_ACTIVE;
    x_start_tick[first] = x_ticks[first];
    cycles(skew);
    x_raw[1-first] <= `LK_ST_ACTIVE;
    x_start_tick[1-first] = x_ticks[1-first];
  endtask

  task automatic x_wait_end(longint limit_cycles);
    longint stop;
    stop = cycle + limit_cycles;
    while (!((x_done[0] || x_failed[0]) && (x_done[1] || x_failed[1])) && (cycle < stop)) begin
      cycles(1);
    end
    cycles(4);
  endtask

  // Expect a completed exchange with the reference result on both sides
  task automatic x_expect_result(logic [11:0] wa, logic [11:0] wb, string what);
    ref_t r;
    r = ref_resolve(wa, wb);
    for (int s = 0; s < 2; s++) begin
      check(x_done[s] && !x_failed[s], $sformatf("%s: side %0d did not finish", what, s));
      check(x_fmt[s] == r.fmt, $sformatf(
            "%s: side %0d format %0d, expected %0d", what, s, x_fmt[s], r.fmt));
      check(x_retry[s] == r.retry, $sformatf("%s: side %0d retry", what, s));
      check(x_mux[s] == r.mux, $sformatf(
            "%s: side %0d mode %0d, expected %0d", what, s, x_mux[s], r.mux));
      check(x_stack_en[s] == r.stacks, $sformatf(
            "%s: side %0d stacks %b, expected %b", what, s, x_stack_en[s], r.stacks));
      check(x_local_limit[s] == x_cap_en[s][11:10], $sformatf("%s: side %0d local limits", what, s
            ));
      check(x_partner_limit[s] == x_cap_en[1-s][11:10], $sformatf(
            "%s: side %0d partner limits", what, s));
      check(!x_retimer[s] && (x_credits[s] == 9'd0), $sformatf("%s: side %0d retimer", what, s));
    end
  endtask

  task automatic x_expect_fail(bit timeout, string what);
    for (int s = 0; s < 2; s++) begin
      check(x_failed[s] && !x_done[s], $sformatf("%s: side %0d did not fail", what, s));
      check(x_fail_timeout[s] == timeout, $sformatf("%s: side %0d failure cause", what, s));
      check(!x_valid[s], $sformatf("%s: side %0d applied a result", what, s));
    end
  endtask

  function automatic logic [11:0] random_cap_en();
    logic [11:0] en;
    en = 12'($urandom);
    if ($urandom_range(1) == 1) en |= 12'h3E0;
    return en;
  endfunction

  task automatic test_capx_random();
    int done_count;
    int fail_count;
    $display("exchange: %0d random capability pairs, DP/UP and streaming", RANDOM_EXCHANGES);
    done_count = 0;
    fail_count = 0;
    for (int n = 0; n < RANDOM_EXCHANGES; n++) begin
      logic [11:0] en[2];
      bit ok[2];
      bit streaming;
      bit other_modules;
      int dp_side;
      ref_t r;
      x_reset_link();
      x_delay_max = $urandom_range(20);
      x_ready_pct = 40 + $urandom_range(60);
      streaming = ($urandom_range(3) == 0);
      dp_side = $urandom_range(1);
      for (int s = 0; s < 2; s++) begin
        en[s] = random_cap_en();
        ok[s] = ($urandom_range(7) != 0);
        x_config(s, en[s], !streaming && (s == dp_side), streaming, ok[s]);
      end
      other_modules = ($urandom_range(7) == 0);
      x_flip_modules[0] = other_modules;
      x_flip_modules[1] = other_modules;
      cycles(2);
      x_start($urandom_range(1), longint'($urandom_range(60)));
      x_wait_end(4000);
      r = ref_resolve(advertised(en[0], ok[0]), advertised(en[1], ok[1]));
      if (other_modules) r.ok = 1'b0;
      if (r.ok) begin
        x_expect_result(advertised(en[0], ok[0]), advertised(en[1], ok[1]), $sformatf(
                        "random %0d", n));
        done_count++;
      end else begin
        x_expect_fail(1'b0, $sformatf("random %0d", n));
        fail_count++;
      end
      if ((n % 100) == 99) begin
        $display("exchange: %0d pairs run, %0d resolved, %0d failed", n + 1, done_count,
                 fail_count);
      end
    end
    check(done_count > RANDOM_EXCHANGES / 4 && fail_count > 10, "random pairs too one-sided");
  endtask

  task automatic test_capx_directed();
    longint gap;

    x_delay_max = 8;
    x_ready_pct = 80;

    $display("exchange: DP meets DP");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_start(0, 5);
    x_wait_end(4000);
    x_expect_fail(1'b0, "two DPs");

    $display("exchange: streaming strap against DP and against UP");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, 1'b1, 1'b1);
    x_config(1, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_start(1, 5);
    x_wait_end(4000);
    x_expect_fail(1'b0, "streaming against DP");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, 1'b1, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(0, 5);
    x_wait_end(4000);
    x_expect_fail(1'b0, "streaming against UP");

    $display("exchange: failed resolutions");
    x_reset_link();
    x_config(0, 12'h101, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h122, 1'b0, 1'b0, 1'b1);
    x_start(0, 0);
    x_wait_end(4000);
    x_expect_fail(1'b0, "no common format");
    x_reset_link();
    x_config(0, 12'h122, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h222, 1'b0, 1'b0, 1'b1);
    x_start(1, 0);
    x_wait_end(4000);
    x_expect_fail(1'b0, "no common stack");

    $display("exchange: FIN_CAP that differs from the UP's own resolution");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_tamper_fin[0] = 1'b1;
    x_start(0, 0);
    x_wait_end(4000);
    check(x_done[0] && !x_failed[0], "DP did not apply its result");
    check(x_failed[1] && !x_fail_timeout[1] && !x_valid[1], "UP accepted a differing FIN_CAP");

    $display("exchange: UP meets UP, both time out");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(0, 0);
    x_wait_end((TIMEOUT_TICKS + 100) * TICK_DIV);
    x_expect_fail(1'b1, "two UPs");
    for (int s = 0; s < 2; s++) begin
      gap = x_end_tick[s] - x_start_tick[s];
      check((gap >= TIMEOUT_TICKS) && (gap <= TIMEOUT_TICKS + 2), $sformatf(
            "side %0d timed out after %0d ticks", s, gap));
    end

    $display("exchange: a retrain pauses the timer");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(0, 0);
    cycles(4000 * TICK_DIV);
    x_raw[0] <= `LK_ST_RETRAIN;
    x_raw[1] <= `LK_ST_RETRAIN;
    cycles(3000 * TICK_DIV);
    x_raw[0] <= `LK_ST_ACTIVE;
    x_raw[1] <= `LK_ST_ACTIVE;
    x_wait_end(TIMEOUT_TICKS * TICK_DIV);
    x_expect_fail(1'b1, "two UPs with a retrain");
    gap = x_end_tick[0] - x_start_tick[0];
    check((gap >= TIMEOUT_TICKS + 3000) && (gap <= TIMEOUT_TICKS + 3003), $sformatf(
          "timeout with a retrain after %0d ticks", gap));

    $display("exchange: partner silent, DP times out");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_raw[0] <= `LK_ST_ACTIVE;
    x_start_tick[0] = x_ticks[0];
    cycles((TIMEOUT_TICKS + 50) * TICK_DIV);
    check(x_failed[0] && x_fail_timeout[0], "lone DP did not time out");
    gap = x_end_tick[0] - x_start_tick[0];
    check((gap >= TIMEOUT_TICKS) && (gap <= TIMEOUT_TICKS + 2), $sformatf(
          "lone DP timed out after %0d ticks", gap));
    check(!x_done[1] && !x_failed[1], "idle side acted before its raw interface was ACTIVE");

    $display("exchange: the silent side drops the stale advertisement after LinkError");
    x_reset_link();
    x_config(0, 12'h1FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h17E, 1'b0, 1'b0, 1'b1);
    x_start(1, 40);
    x_wait_end(4000);
    x_expect_result(12'h1FE, 12'h17E, "after a stale advertisement");

    $display("exchange: stall stream keeps a held UP alive for 30000 ticks");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h1FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(0, 3);
    cycles(30000 * TICK_DIV);
    check(!x_failed[0] && !x_failed[1], "failure during the stall stream");
    check(x_stalls_sent[1] >= 7, $sformatf("only %0d stalls in 30000 ticks", x_stalls_sent[1]));
    check(x_msgs[1] == x_stalls_sent[1], "held side sent more than stalls");
    x_hold[1] <= 1'b0;
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h1FE, "after the stall stream");

    $display("exchange: held DP keeps its own timer stopped");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(1, 7);
    cycles(20000 * TICK_DIV);
    check(!x_failed[0] && !x_failed[1], "failure while the DP holds");
    x_hold[0] <= 1'b0;
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "after the DP hold");

    $display("exchange: held UP keeps its stall cadence when the DP word arrives");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(1, 3000 * TICK_DIV);
    cycles(14000 * TICK_DIV);
    check(!x_failed[0] && !x_failed[1], "failure while the UP holds");
    check(x_stall_tick[1].size() >= 3, "held UP sent too few stalls");
    for (int k = 0; k < x_stall_tick[1].size(); k++) begin
      gap = x_stall_tick[1][k] - x_start_tick[1];
      check(
          (gap >= (longint'(k) + 1) * STALL_TICKS) && (gap <= (longint'(k) + 1) * STALL_TICKS + 2),
          $sformatf("stall %0d sent %0d ticks after start", k, gap));
    end
    x_hold[1] <= 1'b0;
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "after the UP hold");

    $display("exchange: hold released just before the first stall");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(1, 0);
    cycles((STALL_TICKS - 6) * TICK_DIV);
    check(x_stalls_sent[0] == 0, "stall sent before 2048 ticks");
    x_hold[0] <= 1'b0;
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "late release");

    $display("exchange: four lost stalls let the DP time out");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(0, 0);
    cycles(STALL_TICKS * 2 * TICK_DIV + 100);
    x_corrupt_opc[1]  = `LK_OPC_ADV_STALL;
    x_corrupt_left[1] = 4;
    x_wait_end(TIMEOUT_TICKS * 2 * TICK_DIV);
    check(x_failed[0] && x_fail_timeout[0], "DP did not time out after four lost stalls");
    check(x_ce_count[0] == 4, $sformatf("DP logged %0d sideband errors", x_ce_count[0]));
    gap = x_end_tick[0] - x_last_stall_rx_tick[0];
    check((gap >= TIMEOUT_TICKS) && (gap <= TIMEOUT_TICKS + 2), $sformatf(
          "DP timed out %0d ticks after the last good stall", gap));

    $display("exchange: one lost stall");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(0, 0);
    cycles(STALL_TICKS * TICK_DIV + 100);
    x_corrupt_opc[1]  = `LK_OPC_ADV_STALL;
    x_corrupt_left[1] = 1;
    cycles(STALL_TICKS * 3 * TICK_DIV);
    check(x_ce_count[0] == 1, "lost stall not logged");
    check(!x_failed[0], "one lost stall ended the exchange");
    x_hold[1] <= 1'b0;
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "after one lost stall");

    $display("exchange: stall stream, then silence");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(0, 0);
    while (x_stalls_sent[1] < 3) cycles(1);
    x_corrupt_all[1] = 1'b1;
    x_wait_end(TIMEOUT_TICKS * 2 * TICK_DIV);
    check(x_failed[0] && x_fail_timeout[0], "DP did not time out after the stalls stopped");
    gap = x_end_tick[0] - x_last_stall_rx_tick[0];
    check((gap >= TIMEOUT_TICKS) && (gap <= TIMEOUT_TICKS * 3 / 2), $sformatf(
          "timeout %0d ticks after the last stall", gap));

    $display("exchange: DP word arrives before the UP is ACTIVE");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h1FE, 1'b0, 1'b0, 1'b1);
    x_start(0, 500);
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h1FE, "early advertisement");

    $display("exchange: raw RESET in mid-exchange, then a new exchange");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(0, 0);
    cycles(200);
    x_raw[0] <= `LK_ST_RESET;
    x_raw[1] <= `LK_ST_RESET;
    cycles(4);
    check((g_side[0].u_capx.state_reg == 3'd0) && (g_side[1].u_capx.state_reg == 3'd0),
          "raw RESET did not end the exchange");
    check(!x_failed[0] && !x_failed[1], "raw RESET reported as a failure");
    x_reset_link();
    check(!x_valid[0] && !x_valid[1], "result present after raw RESET");
    x_config(0, 12'h17E, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(1, 2);
    x_wait_end(4000);
    x_expect_result(12'h17E, 12'h3FE, "after raw RESET");

    $display("exchange: retrain after the exchange keeps the result");
    x_raw[0] <= `LK_ST_RETRAIN;
    x_raw[1] <= `LK_ST_RETRAIN;
    cycles(50);
    x_raw[0] <= `LK_ST_ACTIVE;
    x_raw[1] <= `LK_ST_ACTIVE;
    cycles(500);
    check(x_valid[0] && x_valid[1], "result lost over a retrain");
    check((x_msgs[0] == 2) && (x_msgs[1] == 1), "exchange repeated after a retrain");
    x_expect_result(12'h17E, 12'h3FE, "after retrain");

    $display("exchange: LinkError keeps the result until raw RESET");
    x_raw[0] <= `LK_ST_LINKERROR;
    x_raw[1] <= `LK_ST_LINKERROR;
    cycles(50);
    check(x_valid[0] && x_valid[1], "result dropped in LinkError");
    x_reset_link();
    check(!x_valid[0] && !x_valid[1], "result kept after raw RESET");
  endtask

  // Partner of the other module count in each role
  task automatic test_capx_modules();
    x_delay_max = 8;
    x_ready_pct = 80;

    for (int dp_side = 0; dp_side < 2; dp_side++) begin
      $display("exchange: other module count, DP on side %0d", dp_side);
      x_reset_link();
      x_config(dp_side, 12'h3FE, 1'b1, 1'b0, 1'b1);
      x_config(1 - dp_side, 12'h3FE, 1'b0, 1'b0, 1'b1);
      x_flip_modules[0] = 1'b1;
      x_flip_modules[1] = 1'b1;
      x_start(dp_side, 5);
      x_wait_end(4000);
      x_expect_fail(1'b0, $sformatf("other module count, DP on side %0d", dp_side));
      check(x_first_opc(1 - dp_side, `LK_OPC_ADV_CAP) >= 0, "UP did not answer with its ADV_CAP");
      check((x_first_opc(0, `LK_OPC_FIN_CAP) < 0) && (x_first_opc(1, `LK_OPC_FIN_CAP) < 0),
            "FIN_CAP sent for differing module counts");
    end

    $display("exchange: other module count, streaming");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, 1'b1, 1'b1);
    x_config(1, 12'h3FE, 1'b1, 1'b1, 1'b1);
    x_flip_modules[0] = 1'b1;
    x_flip_modules[1] = 1'b1;
    x_start(1, 5);
    x_wait_end(4000);
    x_expect_fail(1'b0, "other module count, streaming");

    $display("exchange: only the UP sees the other module count");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_flip_modules[0] = 1'b1;
    x_start(0, 5);
    x_wait_end(4000);
    check(x_failed[1] && !x_fail_timeout[1] && !x_valid[1], "UP did not fail its resolution");
    check(x_first_opc(1, `LK_OPC_ADV_CAP) >= 0, "UP did not send its ADV_CAP before failing");

    $display("exchange: only the DP sees the other module count");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_flip_modules[1] = 1'b1;
    x_start(1, 5);
    x_wait_end(4000);
    check(x_failed[0] && !x_fail_timeout[0] && !x_valid[0], "DP did not fail its resolution");
    check(x_first_opc(0, `LK_OPC_FIN_CAP) < 0, "DP sent FIN_CAP");
    check(!x_done[1], "UP finished without FIN_CAP");

    $display("exchange: only one streaming side sees the other module count");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, 1'b1, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b1, 1'b1);
    x_flip_modules[1] = 1'b1;
    x_start(0, 5);
    x_wait_end(4000);
    check(x_failed[0] && !x_fail_timeout[0] && !x_valid[0], "streaming side did not fail");
    check(x_done[1] && !x_failed[1], "streaming side with a matching partner did not finish");

    $display("exchange: FIN_CAP with the other module bit");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_flip_fin_modules[0] = 1'b1;
    x_start(0, 0);
    x_wait_end(4000);
    check(x_done[0] && !x_failed[0], "DP did not apply its result");
    check(x_failed[1] && !x_fail_timeout[1] && !x_valid[1],
          "UP accepted a FIN_CAP with the other module bit");

    $display("exchange: matching module counts after a mismatch");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_start(1, 3);
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "matching module counts");
    check(x_modules_checked > 0, "no module bit checked on send");
  endtask

  // Index of the first opcode in a side's sent list, or -1
  function automatic int x_first_opc(int s, logic [5:0] opc);
    foreach (x_sent_opc[s][i]) if (x_sent_opc[s][i] == opc) return i;
    return -1;
  endfunction

  // Partner restarts while this side's raw interface is still in RESET
  // Side 1 advertises while side 0 is held in RESET, so side 0 keeps that word. Side 1 is then
  // reset alone, comes back with other capabilities after a few hundred ticks, and both raw
  // interfaces enter ACTIVE in the same cycle. The exchange must resolve on the new word, also
  // when the first of side 1's two CAP_RESTART messages is lost (lost = 1).
  task automatic x_partner_restart(bit streaming, logic [11:0] old_en, logic [11:0] new_en,
                                   int lost, string what);
    longint stop;
    int restarts;
    x_reset_link();
    x_config(0, 12'h3FE, 1'b0, streaming, 1'b1);
    x_config(1, old_en, !streaming, streaming, 1'b1);
    cycles(2);
    x_raw[1] <= `LK_ST_ACTIVE;
    stop = cycle + 400;
    while (!g_side[0].u_capx.pend_reg && (cycle < stop)) cycles(1);
    check(g_side[0].u_capx.pend_reg, $sformatf("%s: side 0 kept no advertisement", what));
    cycles(20);
    x_side_rst[1] <= 1'b1;
    x_raw[1] <= `LK_ST_RESET;
    cycles(6);
    x_config(1, new_en, !streaming, streaming, 1'b1);
    x_corrupt_opc[1]  = `LK_OPC_CAP_RESTART;
    x_corrupt_left[1] = lost;
    x_side_rst[1] <= 1'b0;
    cycles(300 * TICK_DIV);
    check(x_corrupt_left[1] == 0, $sformatf("%s: %0d CAP_RESTART left to corrupt", what,
                                            x_corrupt_left[1]));
    check(x_ce_count[0] == lost, $sformatf("%s: side 0 logged %0d sideband errors, expected %0d",
                                           what, x_ce_count[0], lost));
    restarts = 0;
    for (int i = x_first_opc(1, `LK_OPC_ADV_CAP) + 1; i < x_sent_opc[1].size(); i++) begin
      if (x_sent_opc[1][i] == `LK_OPC_CAP_RESTART) restarts++;
    end
    check(restarts == 2, $sformatf("%s: side 1 sent %0d CAP_RESTART after its reset, expected 2",
                                   what, restarts));
    if (lost > 1) begin
      // With both copies lost only the other rules drop the kept word
      check(g_side[0].u_capx.pend_reg, $sformatf("%s: kept advertisement dropped", what));
      return;
    end
    check(!g_side[0].u_capx.pend_reg, $sformatf("%s: kept advertisement survived the restart",
                                                 what));
    x_sent_opc[1].delete();
    for (int s = 0; s < 2; s++) begin
      x_done[s] = 1'b0;
      x_failed[s] = 1'b0;
    end
    x_raw[0] <= `LK_ST_ACTIVE;
    x_raw[1] <= `LK_ST_ACTIVE;
    x_start_tick[0] = x_ticks[0];
    x_start_tick[1] = x_ticks[1];
    x_wait_end(4000);
    x_expect_result(12'h3FE, new_en, what);
    check(x_ce_count[0] == lost, $sformatf("%s: side 0 logged %0d sideband errors", what,
                                           x_ce_count[0]));
  endtask

  task automatic test_capx_restart();
    x_delay_max = 8;
    x_ready_pct = 80;

    $display("exchange: CAP_RESTART after reset and on every raw RESET entry");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1);
    x_side_rst[0] <= 1'b1;
    cycles(3);
    x_side_rst[0] <= 1'b0;
    x_drain();
    check(x_sent_opc[0].size() == 2 && x_sent_opc[0][0] == `LK_OPC_CAP_RESTART &&
              x_sent_opc[0][1] == `LK_OPC_CAP_RESTART, "not two CAP_RESTART after reset");
    check(x_sent_opc[1].size() == 0, "a side not in reset sent a message");
    x_start(0, 5);
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "after a reset of one side");
    x_raw[0] <= `LK_ST_LINKRESET;
    x_raw[1] <= `LK_ST_LINKRESET;
    cycles(10);
    x_sent_opc[0].delete();
    x_sent_opc[1].delete();
    x_raw[0] <= `LK_ST_RESET;
    x_raw[1] <= `LK_ST_RESET;
    cycles(4);
    x_drain();
    for (int s = 0; s < 2; s++) begin
      check(x_sent_opc[s].size() == 2 && x_sent_opc[s][0] == `LK_OPC_CAP_RESTART &&
                x_sent_opc[s][1] == `LK_OPC_CAP_RESTART, $sformatf(
            "side %0d: not two CAP_RESTART on raw RESET entry", s));
    end

    $display("exchange: partner resets and returns with other capabilities, DP and UP");
    x_partner_restart(1'b0, 12'h3FE, 12'h17E, 0, "restart, DP partner");
    $display("exchange: partner resets and returns with other capabilities, streaming");
    x_partner_restart(1'b1, 12'h3FE, 12'h1FE, 0, "restart, streaming partner");
    $display("exchange: partner restarts and its first CAP_RESTART is lost");
    x_partner_restart(1'b0, 12'h3FE, 12'h17E, 1, "restart, DP partner, one CAP_RESTART lost");
    x_partner_restart(1'b1, 12'h3FE, 12'h1FE, 1, "restart, streaming, one CAP_RESTART lost");
    $display("exchange: partner restarts and both CAP_RESTART copies are lost");
    x_partner_restart(1'b0, 12'h3FE, 12'h17E, 2, "restart, both CAP_RESTART lost");

    $display("exchange: CAP_RESTART during a running exchange changes nothing");
    x_reset_link();
    x_config(0, 12'h3FE, 1'b1, 1'b0, 1'b1);
    x_config(1, 12'h3FE, 1'b0, 1'b0, 1'b1, 1'b1);
    x_start(0, 3);
    cycles(2500 * TICK_DIV);
    x_wire[1].push_back('{data: sb_encode(`LK_OPC_CAP_RESTART, 1'b0, 56'd0), due: cycle + 2});
    x_wire[0].push_back('{data: sb_encode(`LK_OPC_CAP_RESTART, 1'b0, 56'd0), due: cycle + 2});
    cycles(200);
    check(!x_failed[0] && !x_failed[1], "CAP_RESTART failed a running exchange");
    x_hold[1] <= 1'b0;
    x_wait_end(4000);
    x_expect_result(12'h3FE, 12'h3FE, "CAP_RESTART while running");
  endtask

  // =====================================================================
  // Sequence
  // =====================================================================

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ctl: seed %0d, %0d module(s)", seed, MODULES);

    rst = 1'b1;
    sb_drive = 1'b0;
    sb_manual = 1'b0;
    prio_step = 0;
    prio_done = 0;
    sb_chan_on = 1'b0;
    sb_ready_pct = 100;
    sb_sent = 0;
    sb_corrupted = 0;
    sb_unknown = 0;
    sb_delivered = 0;
    sb_rx_seen = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 12'd0;
    apb_pwdata = 32'd0;
    apb_pstrb = 4'd0;
    r_ce_set = 8'd0;
    r_ue_set = 8'd0;
    r_mod_set = 8'd0;
    r_numkind = 1'b0;
    x_modules_checked = 0;
    r_ev_replay = 1'b0;
    r_ev_nak = 1'b0;
    r_fmt = 3'd0;
    r_retry = 1'b0;
    r_mux = 2'd0;
    r_stack_en = 2'd0;
    r_partner_limit = 2'd0;
    r_retimer = 1'b0;
    r_credits = 9'd0;
    r_valid = 1'b0;
    r_raw_sts = 4'd0;
    r_flit0_sts = 4'd0;
    r_flit1_sts = 4'd0;
    r_par_tx = 1'b0;
    r_par_rx = 1'b0;
    x_delay_max = 8;
    x_ready_pct = 100;
    for (int s = 0; s < 2; s++) begin
      x_raw[s] = `LK_ST_RESET;
      x_cap_en[s] = 12'h3FE;
      x_dp[s] = 1'b0;
      x_streaming[s] = 1'b0;
      x_hold[s] = 1'b0;
      x_side_rst[s] = 1'b0;
      x_retry_ok[s] = 1'b1;
      x_ticks[s] = 0;
      x_last_due[s] = 0;
      x_corrupt_opc[s] = 6'd0;
      x_corrupt_left[s] = 0;
      x_corrupt_all[s] = 1'b0;
      x_tamper_fin[s] = 1'b0;
      x_flip_modules[s] = 1'b0;
      x_flip_fin_modules[s] = 1'b0;
    end
    cycles(5);
    rst <= 1'b0;
    cycles(2);

    test_sb_random();
    test_sb_priority();
    test_regs();
    test_mod_regs();
    test_capx_random();
    test_capx_directed();
    test_capx_modules();
    test_capx_restart();

    $display("tb_ctl: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
