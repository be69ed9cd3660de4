// Sideband engine proof

module lk_sb_prop (
    input logic clk,
    input logic rst,
    input logic m_sb_ready,
    input logic s_sb_valid,
    input logic [63:0] s_sb_data,
    input logic lm_tx_valid,
    input logic [5:0] lm_tx_opc,
    input logic lm_tx_stack,
    input logic [3:0] lm_tx_state,
    input logic par_tx_valid,
    input logic [5:0] par_tx_opc,
    input logic [1:0] par_tx_req_n,
    input logic [7:0] par_tx_tag,
    input logic cap_tx_valid,
    input logic [5:0] cap_tx_opc,
    input logic [24:0] cap_tx_word,
    input logic stall_tx_valid
);

  localparam CLASSES = 4;
  localparam LM = 0;
  localparam PAR = 1;
  localparam STALL = 2;
  localparam CAP = 3;

  localparam [5:0] OPC_ADV_CAP = 6'h01;
  localparam [5:0] OPC_FIN_CAP = 6'h02;
  localparam [5:0] OPC_ADV_STALL = 6'h03;
  localparam [5:0] OPC_FIN_STALL = 6'h04;
  localparam [5:0] OPC_CAP_RESTART = 6'h05;
  localparam [5:0] OPC_LM_REQ = 6'h08;
  localparam [5:0] OPC_LM_RSP = 6'h09;
  localparam [5:0] OPC_LM_PMNAK = 6'h0A;
  localparam [5:0] OPC_PAR_REQ = 6'h10;
  localparam [5:0] OPC_PAR_ACK = 6'h11;
  localparam [5:0] OPC_PAR_NAK = 6'h12;

  logic m_sb_valid;
  logic [63:0] m_sb_data;
  logic lm_tx_ready;
  logic par_tx_ready;
  logic cap_tx_ready;
  logic stall_tx_ready;
  logic rx_adv_cap;
  logic rx_fin_cap;
  logic [24:0] rx_cap_word;
  logic rx_stall;
  logic rx_cap_restart;
  logic rx_lm_req;
  logic rx_lm_rsp;
  logic rx_lm_pmnak;
  logic rx_lm_stack;
  logic [3:0] rx_lm_state;
  logic rx_par_req;
  logic rx_par_ack;
  logic rx_par_nak;
  logic [1:0] rx_par_n;
  logic [7:0] rx_par_tag;
  logic ce_sb;

  lk_sb u_dut (
      .clk           (clk),
      .rst           (rst),
      .m_sb_valid    (m_sb_valid),
      .m_sb_ready    (m_sb_ready),
      .m_sb_data     (m_sb_data),
      .s_sb_valid    (s_sb_valid),
      .s_sb_data     (s_sb_data),
      .lm_tx_valid   (lm_tx_valid),
      .lm_tx_ready   (lm_tx_ready),
      .lm_tx_opc     (lm_tx_opc),
      .lm_tx_stack   (lm_tx_stack),
      .lm_tx_state   (lm_tx_state),
      .par_tx_valid  (par_tx_valid),
      .par_tx_ready  (par_tx_ready),
      .par_tx_opc    (par_tx_opc),
      .par_tx_req_n  (par_tx_req_n),
      .par_tx_tag    (par_tx_tag),
      .cap_tx_valid  (cap_tx_valid),
      .cap_tx_ready  (cap_tx_ready),
      .cap_tx_opc    (cap_tx_opc),
      .cap_tx_word   (cap_tx_word),
      .stall_tx_valid(stall_tx_valid),
      .stall_tx_ready(stall_tx_ready),
      .rx_adv_cap    (rx_adv_cap),
      .rx_fin_cap    (rx_fin_cap),
      .rx_cap_word   (rx_cap_word),
      .rx_stall      (rx_stall),
      .rx_cap_restart(rx_cap_restart),
      .rx_lm_req     (rx_lm_req),
      .rx_lm_rsp     (rx_lm_rsp),
      .rx_lm_pmnak   (rx_lm_pmnak),
      .rx_lm_stack   (rx_lm_stack),
      .rx_lm_state   (rx_lm_state),
      .rx_par_req    (rx_par_req),
      .rx_par_ack    (rx_par_ack),
      .rx_par_nak    (rx_par_nak),
      .rx_par_n      (rx_par_n),
      .rx_par_tag    (rx_par_tag),
      .ce_sb         (ce_sb)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Each class offers only its own opcodes
  always_comb begin
    if (lm_tx_valid) begin
      assume ((lm_tx_opc == OPC_LM_REQ) || (lm_tx_opc == OPC_LM_RSP) ||
              (lm_tx_opc == OPC_LM_PMNAK));
    end
    if (par_tx_valid) begin
      assume ((par_tx_opc == OPC_PAR_REQ) || (par_tx_opc == OPC_PAR_ACK) ||
              (par_tx_opc == OPC_PAR_NAK));
    end
    if (cap_tx_valid) begin
      assume ((cap_tx_opc == OPC_ADV_CAP) || (cap_tx_opc == OPC_FIN_CAP) ||
              (cap_tx_opc == OPC_CAP_RESTART));
    end
  end

  // Encode a message as the specification lays it out
  function automatic logic [63:0] message(input logic [5:0] opc, input logic stack,
                                          input logic [55:0] payload);
    logic [62:0] body;
    body = {payload, stack, opc};
    return {^body, body};
  endfunction

  // Name the class of a sent message by its opcode
  function automatic logic [1:0] class_of(input logic [5:0] opc);
    if ((opc == OPC_LM_REQ) || (opc == OPC_LM_RSP) || (opc == OPC_LM_PMNAK)) return LM;
    if ((opc == OPC_PAR_REQ) || (opc == OPC_PAR_ACK) || (opc == OPC_PAR_NAK)) return PAR;
    if (opc == OPC_ADV_STALL) return STALL;
    return CAP;
  endfunction

  // Name the opcodes this block sends
  function automatic logic sendable(input logic [5:0] opc);
    return (opc == OPC_ADV_CAP) || (opc == OPC_FIN_CAP) || (opc == OPC_ADV_STALL) ||
        (opc == OPC_CAP_RESTART) || (opc == OPC_LM_REQ) || (opc == OPC_LM_RSP) ||
        (opc == OPC_LM_PMNAK) || (opc == OPC_PAR_REQ) || (opc == OPC_PAR_ACK) ||
        (opc == OPC_PAR_NAK);
  endfunction

  // Queue every taken request per class, oldest first
  logic [CLASSES-1:0] take;
  logic [63:0] take_msg[CLASSES];
  logic [63:0] owed_msg0_q[CLASSES];
  logic [63:0] owed_msg1_q[CLASSES];
  logic [1:0] owed_q[CLASSES];
  logic sent;
  logic [1:0] sent_class;
  logic known_opc;

  assign take[LM] = lm_tx_valid && lm_tx_ready;
  assign take[PAR] = par_tx_valid && par_tx_ready;
  assign take[STALL] = stall_tx_valid && stall_tx_ready;
  assign take[CAP] = cap_tx_valid && cap_tx_ready;
  assign take_msg[LM] = message(lm_tx_opc, lm_tx_stack, {52'd0, lm_tx_state});
  assign take_msg[PAR] = message(par_tx_opc, 1'b0, {46'd0, par_tx_tag, par_tx_req_n});
  assign take_msg[STALL] = message(OPC_ADV_STALL, 1'b0, 56'd0);
  assign take_msg[CAP] = message(cap_tx_opc, 1'b0, {31'd0, cap_tx_word});
  assign sent = m_sb_valid && m_sb_ready;
  assign sent_class = class_of(m_sb_data[5:0]);
  assign known_opc = sendable(m_sb_data[5:0]);

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (rst) begin
        owed_q[c] <= 2'd0;
      end else begin
        logic pop;
        logic [1:0] left;
        pop  = sent && (sent_class == c);
        left = owed_q[c] - {1'b0, pop};
        owed_q[c] <= left + {1'b0, take[c]};
        if (pop) owed_msg0_q[c] <= owed_msg1_q[c];
        if (take[c] && (left == 2'd0)) owed_msg0_q[c] <= take_msg[c];
        if (take[c] && (left == 2'd1)) owed_msg1_q[c] <= take_msg[c];
      end
    end
  end

  // Find the messages still in a class buffer or offered at its input
  // A class has a message waiting when it owes more than the one on the output, if any, or
  // when its source offers one.
  logic [CLASSES-1:0] waiting;
  logic [CLASSES-1:0] waiting_q;
  logic [CLASSES-1:0] offered;
  logic [CLASSES-1:0] pending_q;
  logic loaded;
  logic valid_q;
  logic ready_q;
  logic rst_q;
  logic [63:0] data_q;
  logic top_seen_q;
  logic top_last_q;
  logic [1:0] last_class_q;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      waiting[c] = owed_q[c] > ((m_sb_valid && (sent_class == c)) ? 2'd1 : 2'd0);
    end
  end

  assign offered = {cap_tx_valid, stall_tx_valid, par_tx_valid, lm_tx_valid};
  assign loaded = m_sb_valid && (!valid_q || ready_q);

  always_ff @(posedge clk) begin
    valid_q   <= m_sb_valid;
    ready_q   <= m_sb_ready;
    data_q    <= m_sb_data;
    rst_q     <= rst;
    waiting_q <= waiting;
    pending_q <= waiting | offered;
    if (loaded) last_class_q <= sent_class;
    if (rst) begin
      top_seen_q <= 1'b0;
      top_last_q <= 1'b0;
    end else if (loaded && ((sent_class == LM) || (sent_class == PAR))) begin
      top_seen_q <= 1'b1;
      top_last_q <= (sent_class == PAR);
    end
  end

  // Gather the receive pulses
  logic [10:0] rx_pulses;

  assign rx_pulses = {
    rx_adv_cap,
    rx_fin_cap,
    rx_stall,
    rx_cap_restart,
    rx_lm_req,
    rx_lm_rsp,
    rx_lm_pmnak,
    rx_par_req,
    rx_par_ack,
    rx_par_nak,
    ce_sb
  };

`ifdef CHECK_RESET
  // Check that outputs are quiet in reset and in the first cycle after it
  always_ff @(posedge clk) begin
    if (started) begin
      if (rst || rst_q) assert (!m_sb_valid);
      if (rst_q) begin
        assert (rx_pulses == 11'd0);
        assert (lm_tx_ready && par_tx_ready && cap_tx_ready && stall_tx_ready);
      end
    end
  end
`endif

`ifdef CHECK_TX
  // Check the transmit side
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (!rst_q && valid_q && !ready_q) assert (m_sb_valid && (m_sb_data == data_q));
      if (m_sb_valid) begin
        assert (!(^m_sb_data));
        assert (known_opc);
        assert (owed_q[sent_class] != 2'd0);
        assert (m_sb_data == owed_msg0_q[sent_class]);
      end
      for (int c = 0; c < CLASSES; c++) assert (owed_q[c] <= 2'd2);
      if (!rst_q && loaded) begin
        if (sent_class == STALL) assert (!pending_q[LM] && !pending_q[PAR]);
        if (sent_class == CAP) assert (!pending_q[LM] && !pending_q[PAR] && !pending_q[STALL]);
        if (((sent_class == LM) || (sent_class == PAR)) && pending_q[LM] && pending_q[PAR] &&
            top_seen_q) begin
          assert ((sent_class == PAR) != top_last_q);
        end
      end
    end
  end

  // Check that nothing stays stuck once requests stop
  logic [2:0] idle_q;

  always_ff @(posedge clk) begin
    if (rst || (take != 4'd0) || !m_sb_ready) idle_q <= 3'd0;
    else if (idle_q != 3'd7) idle_q <= idle_q + 3'd1;
  end

  always_ff @(posedge clk) begin
    if (started && !rst && (idle_q >= 3'd5)) begin
      for (int c = 0; c < CLASSES; c++) assert (owed_q[c] == 2'd0);
      assert (!m_sb_valid);
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      cover (loaded && (sent_class == PAR) && waiting_q[LM] && waiting_q[PAR] && top_seen_q);
      cover (loaded && (sent_class == LM) && waiting_q[LM] && waiting_q[PAR] && top_seen_q);
      cover (m_sb_valid && (sent_class == CAP) && (owed_q[CAP] == 2'd2));
      cover (loaded && (m_sb_data[5:0] == OPC_CAP_RESTART) && waiting_q[CAP]);
      cover (loaded && (sent_class == PAR) && (last_class_q == PAR) && waiting_q[CAP]);
      cover (loaded && (sent_class == STALL));
      cover (valid_q && !ready_q && m_sb_valid && (owed_q[LM] == 2'd2));
    end
  end

  // Strengthen the induction
  // Every owed message sits in its class buffer or on the output, oldest on the output.
  logic [CLASSES-1:0] buf_valid;
  logic [63:0] buf_msg[CLASSES];
  logic [CLASSES-1:0] on_output;

  assign buf_valid = {
    u_dut.cap_buf_valid_reg,
    u_dut.stall_buf_valid_reg,
    u_dut.par_buf_valid_reg,
    u_dut.lm_buf_valid_reg
  };
  assign buf_msg[LM] = message(
      u_dut.lm_buf_opc_reg, u_dut.lm_buf_stack_reg, {52'd0, u_dut.lm_buf_state_reg}
  );
  assign buf_msg[PAR] = message(
      u_dut.par_buf_opc_reg, 1'b0, {46'd0, u_dut.par_buf_tag_reg, u_dut.par_buf_n_reg}
  );
  assign buf_msg[STALL] = message(OPC_ADV_STALL, 1'b0, 56'd0);
  assign buf_msg[CAP] = message(u_dut.cap_buf_opc_reg, 1'b0, {32'd0, u_dut.cap_buf_word_reg});

  always_comb begin
    for (int c = 0; c < CLASSES; c++) on_output[c] = m_sb_valid && (sent_class == c);
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      for (int c = 0; c < CLASSES; c++) begin
        assert (owed_q[c] == ({1'b0, buf_valid[c]} + {1'b0, on_output[c]}));
        if (buf_valid[c]) assert (buf_msg[c] == (on_output[c] ? owed_msg1_q[c] : owed_msg0_q[c]));
        if (owed_q[c] != 2'd0) begin
          assert (sendable(owed_msg0_q[c][5:0]) && (class_of(owed_msg0_q[c][5:0]) == c));
        end
        if (owed_q[c] == 2'd2) begin
          assert (sendable(owed_msg1_q[c][5:0]) && (class_of(owed_msg1_q[c][5:0]) == c));
        end
      end
      if (loaded && ((sent_class == LM) || (sent_class == PAR))) begin
        assert (u_dut.par_first_reg == (sent_class == LM));
      end else begin
        assert (u_dut.par_first_reg == (top_seen_q && !top_last_q));
      end
    end
  end
`endif

`ifdef CHECK_RX
  // Follow received messages to their pulses two cycles later
  logic [10:0] in_pulse;
  logic [10:0] pulse_expect_q1;
  logic [10:0] pulse_expect_q2;
  logic [63:0] in_data_q1;
  logic [63:0] in_data_q2;

  // Decode a received message as the specification defines it
  function automatic logic [10:0] pulses_of(input logic valid, input logic [63:0] data);
    logic [5:0] opc;
    logic good;
    opc  = data[5:0];
    good = valid && !(^data) && (sendable(opc) || (opc == OPC_FIN_STALL));
    return {
      good && (opc == OPC_ADV_CAP),
      good && (opc == OPC_FIN_CAP),
      good && ((opc == OPC_ADV_STALL) || (opc == OPC_FIN_STALL)),
      good && (opc == OPC_CAP_RESTART),
      good && (opc == OPC_LM_REQ),
      good && (opc == OPC_LM_RSP),
      good && (opc == OPC_LM_PMNAK),
      good && (opc == OPC_PAR_REQ),
      good && (opc == OPC_PAR_ACK),
      good && (opc == OPC_PAR_NAK),
      valid && !good
    };
  endfunction

  assign in_pulse = pulses_of(s_sb_valid, s_sb_data);

  always_ff @(posedge clk) begin
    if (rst) begin
      pulse_expect_q1 <= 11'd0;
      pulse_expect_q2 <= 11'd0;
    end else begin
      pulse_expect_q1 <= in_pulse;
      pulse_expect_q2 <= pulse_expect_q1;
    end
    in_data_q1 <= s_sb_data;
    in_data_q2 <= in_data_q1;
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (rx_pulses == pulse_expect_q2);
      if (rx_adv_cap || rx_fin_cap) assert (rx_cap_word == in_data_q2[31:7]);
      if (rx_par_req) assert (rx_par_n == in_data_q2[8:7]);
      if (rx_par_req || rx_par_ack || rx_par_nak) assert (rx_par_tag == in_data_q2[16:9]);
      if (rx_lm_req || rx_lm_rsp || rx_lm_pmnak) begin
        assert ((rx_lm_stack == in_data_q2[6]) && (rx_lm_state == in_data_q2[10:7]));
      end
    end
  end

  // Strengthen the induction
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (pulse_expect_q1 == pulses_of(u_dut.in_valid_reg, u_dut.in_data_reg));
      if (u_dut.in_valid_reg) assert (in_data_q1 == u_dut.in_data_reg);
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (rx_adv_cap);
      cover (rx_lm_req && rx_lm_stack);
      cover (rx_stall && (in_data_q2[5:0] == OPC_FIN_STALL));
      cover (rx_cap_restart);
      cover (rx_par_ack && (rx_par_tag == 8'hA5));
      cover (ce_sb && !(^in_data_q2));
      cover (ce_sb && (^in_data_q2));
    end
  end
`endif

endmodule
