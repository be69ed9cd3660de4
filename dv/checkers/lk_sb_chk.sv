// Sideband engine checker

module lk_sb_chk (
    clk,
    rst,
    m_sb_valid,
    m_sb_ready,
    m_sb_data,
    s_sb_valid,
    s_sb_data,
    lm_tx_valid,
    lm_tx_ready,
    lm_tx_opc,
    lm_tx_stack,
    lm_tx_state,
    par_tx_valid,
    par_tx_ready,
    par_tx_opc,
    par_tx_req_n,
    par_tx_tag,
    cap_tx_valid,
    cap_tx_ready,
    cap_tx_opc,
    cap_tx_word,
    stall_tx_valid,
    stall_tx_ready,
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
    rx_par_n,
    rx_par_tag,
    ce_sb,
    lm_buf_valid_reg,
    par_buf_valid_reg,
    stall_buf_valid_reg,
    load_lm,
    load_par,
    load_stall,
    load_cap
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic m_sb_valid;
  input logic m_sb_ready;
  input logic [`LK_SB_W-1:0] m_sb_data;
  input logic s_sb_valid;
  input logic [`LK_SB_W-1:0] s_sb_data;
  input logic lm_tx_valid;
  input logic lm_tx_ready;
  input logic [`LK_OPC_W-1:0] lm_tx_opc;
  input logic lm_tx_stack;
  input logic [`LK_STATE_W-1:0] lm_tx_state;
  input logic par_tx_valid;
  input logic par_tx_ready;
  input logic [`LK_OPC_W-1:0] par_tx_opc;
  input logic [`LK_PAR_N_W-1:0] par_tx_req_n;
  input logic [`LK_PAR_TAG_W-1:0] par_tx_tag;
  input logic cap_tx_valid;
  input logic cap_tx_ready;
  input logic [`LK_OPC_W-1:0] cap_tx_opc;
  input logic [`LK_CAP_W-1:0] cap_tx_word;
  input logic stall_tx_valid;
  input logic stall_tx_ready;
  input logic rx_adv_cap;
  input logic rx_fin_cap;
  input logic rx_stall;
  input logic rx_cap_restart;
  input logic rx_lm_req;
  input logic rx_lm_rsp;
  input logic rx_lm_pmnak;
  input logic rx_par_req;
  input logic rx_par_ack;
  input logic rx_par_nak;
  input logic [`LK_PAR_N_W-1:0] rx_par_n;
  input logic [`LK_PAR_TAG_W-1:0] rx_par_tag;
  input logic ce_sb;
  input logic lm_buf_valid_reg;
  input logic par_buf_valid_reg;
  input logic stall_buf_valid_reg;
  input logic load_lm;
  input logic load_par;
  input logic load_stall;
  input logic load_cap;

  function automatic logic opc_known(logic [`LK_OPC_W-1:0] opc);
    return (opc == `LK_OPC_ADV_CAP) || (opc == `LK_OPC_FIN_CAP) || (opc == `LK_OPC_ADV_STALL) ||
        (opc == `LK_OPC_FIN_STALL) || (opc == `LK_OPC_CAP_RESTART) || (opc == `LK_OPC_LM_REQ) ||
        (opc == `LK_OPC_LM_RSP) || (opc == `LK_OPC_LM_PMNAK) || (opc == `LK_OPC_PAR_REQ) ||
        (opc == `LK_OPC_PAR_ACK) || (opc == `LK_OPC_PAR_NAK);
  endfunction

  logic in_good;
  logic [10:0] rx_pulses;

  assign in_good = s_sb_valid && !(^s_sb_data) && opc_known(s_sb_data[`LK_SB_OPC]);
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

  // Disable every property by the sampled reset, which is the value the unit's flops took at
  // the edge. With the current value, an attempt that starts on the edge releasing a reset
  // driven from a flop is checked, though the unit spent that cycle in reset.
  let rst_sampled = $sampled(
      rst
  );

  // Transmit handshake and encoding
  a_out_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (m_sb_valid && !m_sb_ready) |=> (m_sb_valid && $stable(
      m_sb_data
  )));

  a_out_parity :
  assert property (@(posedge clk) disable iff (rst_sampled) m_sb_valid |-> !(^m_sb_data));

  a_out_opc :
  assert property (@(posedge clk) disable iff (rst_sampled) m_sb_valid |-> opc_known(
      m_sb_data[`LK_SB_OPC]
  ));

  // Request interfaces hold their offer until taken
  a_lm_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (lm_tx_valid && !lm_tx_ready) |=>
      (lm_tx_valid && $stable(
      lm_tx_opc
  ) && $stable(
      lm_tx_stack
  ) && $stable(
      lm_tx_state
  )));

  a_par_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (par_tx_valid && !par_tx_ready) |=> (par_tx_valid && $stable(
      par_tx_opc
  ) && $stable(
      par_tx_req_n
  ) && $stable(
      par_tx_tag
  )));

  a_cap_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (cap_tx_valid && !cap_tx_ready) |=>
      (cap_tx_valid && $stable(
      cap_tx_opc
  ) && $stable(
      cap_tx_word
  )));

  a_stall_hold :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (stall_tx_valid && !stall_tx_ready) |=> stall_tx_valid);

  // Each class offers only its own opcodes
  a_lm_opc :
  assert property (@(posedge clk) disable iff (rst_sampled)
      lm_tx_valid |-> ((lm_tx_opc == `LK_OPC_LM_REQ) || (lm_tx_opc == `LK_OPC_LM_RSP) ||
                       (lm_tx_opc == `LK_OPC_LM_PMNAK)));

  a_par_opc :
  assert property (@(posedge clk) disable iff (rst_sampled)
      par_tx_valid |-> ((par_tx_opc == `LK_OPC_PAR_REQ) || (par_tx_opc == `LK_OPC_PAR_ACK) ||
                        (par_tx_opc == `LK_OPC_PAR_NAK)));

  a_cap_opc :
  assert property (@(posedge clk) disable iff (rst_sampled)
      cap_tx_valid |-> ((cap_tx_opc == `LK_OPC_ADV_CAP) || (cap_tx_opc == `LK_OPC_FIN_CAP) ||
                        (cap_tx_opc == `LK_OPC_CAP_RESTART)));

  // Class priority at the output register
  // A message offered at a class input waits as much as one in the class buffer.
  a_prio_stall :
  assert property (@(posedge clk) disable iff (rst_sampled)
      load_stall |-> (!lm_buf_valid_reg && !lm_tx_valid && !par_buf_valid_reg && !par_tx_valid));

  a_prio_cap :
  assert property (@(posedge clk) disable iff (rst_sampled)
      load_cap |-> (!lm_buf_valid_reg && !lm_tx_valid && !par_buf_valid_reg && !par_tx_valid &&
                    !stall_buf_valid_reg && !stall_tx_valid));

  a_load_one :
  assert property (@(posedge clk) disable iff (rst_sampled) $onehot0(
      {load_lm, load_par, load_stall, load_cap}
  ));

  // Receive: one pulse per message, two cycles after it arrives
  a_rx_one :
  assert property (@(posedge clk) disable iff (rst_sampled) $onehot0(rx_pulses));

  a_rx_good :
  assert property (@(posedge clk) disable iff (rst_sampled)
      in_good |-> ##2 ((rx_pulses != 11'd0) && !ce_sb));

  a_rx_bad :
  assert property (@(posedge clk) disable iff (rst_sampled) (s_sb_valid && !in_good) |-> ##2 ce_sb);

  a_rx_par_n :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (in_good && (s_sb_data[`LK_SB_OPC] == `LK_OPC_PAR_REQ)) |-> ##2 (rx_par_n == $past(
      s_sb_data[`LK_SB_STACK+1+:`LK_PAR_N_W], 2
  )));

  a_rx_par_tag :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (in_good && ((s_sb_data[`LK_SB_OPC] == `LK_OPC_PAR_REQ) ||
                   (s_sb_data[`LK_SB_OPC] == `LK_OPC_PAR_ACK) ||
                   (s_sb_data[`LK_SB_OPC] == `LK_OPC_PAR_NAK))) |-> ##2 (rx_par_tag == $past(
      s_sb_data[`LK_SB_STACK+1+`LK_PAR_TAG_LSB+:`LK_PAR_TAG_W], 2
  )));

  a_rx_restart :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (in_good && (s_sb_data[`LK_SB_OPC] == `LK_OPC_CAP_RESTART)) |-> ##2 rx_cap_restart);

  a_rx_idle :
  assert property (@(posedge clk) disable iff (rst_sampled) !s_sb_valid |-> ##2 (rx_pulses == 11'd0));

  // Quiet outputs in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |=> (!m_sb_valid && (rx_pulses == 11'd0) && lm_tx_ready && par_tx_ready &&
               cap_tx_ready && stall_tx_ready));

  // Queue every taken request per class, oldest first
  // Classes: 0 link management, 1 parity, 2 stall, 3 capability.
  logic [3:0] take;
  logic [`LK_SB_W-1:0] take_msg[4];
  logic [`LK_SB_W-1:0] owed_msg0_q[4];
  logic [`LK_SB_W-1:0] owed_msg1_q[4];
  logic [1:0] owed_q[4];
  logic [1:0] owed_left[4];
  logic [3:0] owed_pop;
  logic [3:0] waiting;
  logic [3:0] waiting_q;
  logic [3:0] pending_q;
  logic sent;
  logic [1:0] sent_class;
  logic out_loaded;
  logic out_valid_q;
  logic out_ready_q;
  logic turn_seen_q;
  logic turn_par_q;
  logic [2:0] idle_q;

  function automatic logic [`LK_SB_W-1:0] message(input logic [`LK_OPC_W-1:0] opc,
                                                  input logic stack, input logic [55:0] payload);
    logic [62:0] body;
    body = {payload, stack, opc};
    return {^body, body};
  endfunction

  function automatic logic [1:0] class_of(input logic [`LK_OPC_W-1:0] opc);
    if ((opc == `LK_OPC_LM_REQ) || (opc == `LK_OPC_LM_RSP) || (opc == `LK_OPC_LM_PMNAK))
      return 2'd0;
    if ((opc == `LK_OPC_PAR_REQ) || (opc == `LK_OPC_PAR_ACK) || (opc == `LK_OPC_PAR_NAK))
      return 2'd1;
    if (opc == `LK_OPC_ADV_STALL) return 2'd2;
    return 2'd3;
  endfunction

  assign take = {
    cap_tx_valid && cap_tx_ready,
    stall_tx_valid && stall_tx_ready,
    par_tx_valid && par_tx_ready,
    lm_tx_valid && lm_tx_ready
  };
  assign take_msg[0] = message(lm_tx_opc, lm_tx_stack, {52'd0, lm_tx_state});
  assign take_msg[1] = message(par_tx_opc, 1'b0, {46'd0, par_tx_tag, par_tx_req_n});
  assign take_msg[2] = message(`LK_OPC_ADV_STALL, 1'b0, 56'd0);
  assign take_msg[3] = message(cap_tx_opc, 1'b0, {{(56 - `LK_CAP_W) {1'b0}}, cap_tx_word});
  assign sent = m_sb_valid && m_sb_ready;
  assign sent_class = class_of(m_sb_data[`LK_SB_OPC]);
  assign out_loaded = m_sb_valid && (!out_valid_q || out_ready_q);

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      owed_pop[c]  = sent && (sent_class == 2'(c));
      owed_left[c] = owed_q[c] - {1'b0, owed_pop[c]};
      waiting[c]   = owed_q[c] > ((m_sb_valid && (sent_class == 2'(c))) ? 2'd1 : 2'd0);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (rst) begin
        owed_q[c] <= 2'd0;
      end else begin
        owed_q[c] <= owed_left[c] + {1'b0, take[c]};
        if (owed_pop[c]) owed_msg0_q[c] <= owed_msg1_q[c];
        if (take[c] && (owed_left[c] == 2'd0)) owed_msg0_q[c] <= take_msg[c];
        if (take[c] && (owed_left[c] == 2'd1)) owed_msg1_q[c] <= take_msg[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_valid_q <= m_sb_valid && !rst;
    out_ready_q <= m_sb_ready;
    waiting_q   <= waiting;
    pending_q   <= waiting | {cap_tx_valid, stall_tx_valid, par_tx_valid, lm_tx_valid};
    if (rst) begin
      turn_seen_q <= 1'b0;
      turn_par_q  <= 1'b0;
    end else if (out_loaded && (sent_class <= 2'd1)) begin
      turn_seen_q <= 1'b1;
      turn_par_q  <= sent_class == 2'd1;
    end
    if (rst || (take != 4'd0) || !m_sb_ready) idle_q <= 3'd0;
    else if (idle_q != 3'd7) idle_q <= idle_q + 3'd1;
  end

  // Every taken request goes out once, in order within its class
  a_sent_owed :
  assert property (@(posedge clk) disable iff (rst_sampled)
      m_sb_valid |-> (owed_q[sent_class] != 2'd0) && (m_sb_data == owed_msg0_q[sent_class]));

  a_owed_bound :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (owed_q[0] <= 2'd2) && (owed_q[1] <= 2'd2) && (owed_q[2] <= 2'd2) && (owed_q[3] <= 2'd2));

  // Keep the class order on the port, counting offered messages as waiting
  a_class_order :
  assert property (@(posedge clk) disable iff (rst_sampled)
      out_loaded |-> ((sent_class < 2'd2) || ((pending_q[1:0] == 2'b00) &&
                                               ((sent_class == 2'd2) || !pending_q[2]))));

  // Link management and parity take turns while both wait
  a_lm_par_turns :
  assert property (@(posedge clk) disable iff (rst_sampled)
      out_loaded && (sent_class <= 2'd1) && pending_q[0] && pending_q[1] && turn_seen_q |->
      ((sent_class == 2'd1) != turn_par_q));

  // Nothing stays behind once requests stop
  a_idle_drains :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (idle_q >= 3'd5) |-> !m_sb_valid && (owed_q[0] == 2'd0) && (owed_q[1] == 2'd0) &&
      (owed_q[2] == 2'd0) && (owed_q[3] == 2'd0));

  c_lm_sent :
  cover property (@(posedge clk) disable iff (rst_sampled) load_lm);

  c_par_sent :
  cover property (@(posedge clk) disable iff (rst_sampled) load_par);

  c_stall_sent :
  cover property (@(posedge clk) disable iff (rst_sampled) load_stall);

  c_cap_sent :
  cover property (@(posedge clk) disable iff (rst_sampled) load_cap);

  c_backpressure :
  cover property (@(posedge clk) disable iff (rst_sampled) m_sb_valid && !m_sb_ready);

  c_dropped :
  cover property (@(posedge clk) disable iff (rst_sampled) ce_sb);

  c_restart_sent :
  cover property (@(posedge clk) disable iff (rst_sampled)
      m_sb_valid && m_sb_ready && (m_sb_data[`LK_SB_OPC] == `LK_OPC_CAP_RESTART));

  c_restart_received :
  cover property (@(posedge clk) disable iff (rst_sampled) rx_cap_restart);

endmodule

bind lk_sb lk_sb_chk u_lk_sb_chk (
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
    .lm_tx_stack(lm_tx_stack),
    .lm_tx_state(lm_tx_state),
    .par_tx_valid(par_tx_valid),
    .par_tx_ready(par_tx_ready),
    .par_tx_opc(par_tx_opc),
    .par_tx_req_n(par_tx_req_n),
    .par_tx_tag(par_tx_tag),
    .cap_tx_valid(cap_tx_valid),
    .cap_tx_ready(cap_tx_ready),
    .cap_tx_opc(cap_tx_opc),
    .cap_tx_word(cap_tx_word),
    .stall_tx_valid(stall_tx_valid),
    .stall_tx_ready(stall_tx_ready),
    .rx_adv_cap(rx_adv_cap),
    .rx_fin_cap(rx_fin_cap),
    .rx_stall(rx_stall),
    .rx_cap_restart(rx_cap_restart),
    .rx_lm_req(rx_lm_req),
    .rx_lm_rsp(rx_lm_rsp),
    .rx_lm_pmnak(rx_lm_pmnak),
    .rx_par_req(rx_par_req),
    .rx_par_ack(rx_par_ack),
    .rx_par_nak(rx_par_nak),
    .rx_par_n(rx_par_n),
    .rx_par_tag(rx_par_tag),
    .ce_sb(ce_sb),
    .lm_buf_valid_reg(lm_buf_valid_reg),
    .par_buf_valid_reg(par_buf_valid_reg),
    .stall_buf_valid_reg(stall_buf_valid_reg),
    .load_lm(load_lm),
    .load_par(load_par),
    .load_stall(load_stall),
    .load_cap(load_cap)
);
