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
    cap_tx_valid,
    cap_tx_ready,
    cap_tx_opc,
    cap_tx_word,
    stall_tx_valid,
    stall_tx_ready,
    rx_adv_cap,
    rx_fin_cap,
    rx_stall,
    rx_lm_req,
    rx_lm_rsp,
    rx_lm_pmnak,
    rx_par_req,
    rx_par_ack,
    rx_par_nak,
    rx_par_n,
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
  input logic cap_tx_valid;
  input logic cap_tx_ready;
  input logic [`LK_OPC_W-1:0] cap_tx_opc;
  input logic [`LK_CAP_W-1:0] cap_tx_word;
  input logic stall_tx_valid;
  input logic stall_tx_ready;
  input logic rx_adv_cap;
  input logic rx_fin_cap;
  input logic rx_stall;
  input logic rx_lm_req;
  input logic rx_lm_rsp;
  input logic rx_lm_pmnak;
  input logic rx_par_req;
  input logic rx_par_ack;
  input logic rx_par_nak;
  input logic [`LK_PAR_N_W-1:0] rx_par_n;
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
        (opc == `LK_OPC_FIN_STALL) || (opc == `LK_OPC_LM_REQ) || (opc == `LK_OPC_LM_RSP) ||
        (opc == `LK_OPC_LM_PMNAK) || (opc == `LK_OPC_PAR_REQ) || (opc == `LK_OPC_PAR_ACK) ||
        (opc == `LK_OPC_PAR_NAK);
  endfunction

  logic in_good;
  logic [9:0] rx_pulses;

  assign in_good = s_sb_valid && !(^s_sb_data) && opc_known(s_sb_data[`LK_SB_OPC]);
  assign rx_pulses = {
    rx_adv_cap,
    rx_fin_cap,
    rx_stall,
    rx_lm_req,
    rx_lm_rsp,
    rx_lm_pmnak,
    rx_par_req,
    rx_par_ack,
    rx_par_nak,
    ce_sb
  };

  // Transmit handshake and encoding
  a_out_hold :
  assert property (@(posedge clk) disable iff (rst)
      (m_sb_valid && !m_sb_ready) |=> (m_sb_valid && $stable(
      m_sb_data
  )));

  a_out_parity :
  assert property (@(posedge clk) disable iff (rst) m_sb_valid |-> !(^m_sb_data));

  a_out_opc :
  assert property (@(posedge clk) disable iff (rst) m_sb_valid |-> opc_known(
      m_sb_data[`LK_SB_OPC]
  ));

  // Request interfaces hold their offer until taken
  a_lm_hold :
  assert property (@(posedge clk) disable iff (rst)
      (lm_tx_valid && !lm_tx_ready) |=>
      (lm_tx_valid && $stable(
      lm_tx_opc
  ) && $stable(
      lm_tx_stack
  ) && $stable(
      lm_tx_state
  )));

  a_par_hold :
  assert property (@(posedge clk) disable iff (rst)
      (par_tx_valid && !par_tx_ready) |=> (par_tx_valid && $stable(
      par_tx_opc
  ) && $stable(
      par_tx_req_n
  )));

  a_cap_hold :
  assert property (@(posedge clk) disable iff (rst)
      (cap_tx_valid && !cap_tx_ready) |=>
      (cap_tx_valid && $stable(
      cap_tx_opc
  ) && $stable(
      cap_tx_word
  )));

  a_stall_hold :
  assert property (@(posedge clk) disable iff (rst)
      (stall_tx_valid && !stall_tx_ready) |=> stall_tx_valid);

  // Each class offers only its own opcodes
  a_lm_opc :
  assert property (@(posedge clk) disable iff (rst)
      lm_tx_valid |-> ((lm_tx_opc == `LK_OPC_LM_REQ) || (lm_tx_opc == `LK_OPC_LM_RSP) ||
                       (lm_tx_opc == `LK_OPC_LM_PMNAK)));

  a_par_opc :
  assert property (@(posedge clk) disable iff (rst)
      par_tx_valid |-> ((par_tx_opc == `LK_OPC_PAR_REQ) || (par_tx_opc == `LK_OPC_PAR_ACK) ||
                        (par_tx_opc == `LK_OPC_PAR_NAK)));

  a_cap_opc :
  assert property (@(posedge clk) disable iff (rst)
      cap_tx_valid |-> ((cap_tx_opc == `LK_OPC_ADV_CAP) || (cap_tx_opc == `LK_OPC_FIN_CAP)));

  // Class priority at the output register
  a_prio_stall :
  assert property (@(posedge clk) disable iff (rst)
      load_stall |-> (!lm_buf_valid_reg && !par_buf_valid_reg));

  a_prio_cap :
  assert property (@(posedge clk) disable iff (rst)
      load_cap |-> (!lm_buf_valid_reg && !par_buf_valid_reg && !stall_buf_valid_reg));

  a_load_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {load_lm, load_par, load_stall, load_cap}
  ));

  // Receive: one pulse per message, two cycles after it arrives
  a_rx_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rx_pulses));

  a_rx_good :
  assert property (@(posedge clk) disable iff (rst)
      in_good |-> ##2 ((rx_pulses != 10'd0) && !ce_sb));

  a_rx_bad :
  assert property (@(posedge clk) disable iff (rst) (s_sb_valid && !in_good) |-> ##2 ce_sb);

  a_rx_par_n :
  assert property (@(posedge clk) disable iff (rst)
      (in_good && (s_sb_data[`LK_SB_OPC] == `LK_OPC_PAR_REQ)) |-> ##2 (rx_par_n == $past(
      s_sb_data[`LK_SB_STACK+1+:`LK_PAR_N_W], 2
  )));

  a_rx_idle :
  assert property (@(posedge clk) disable iff (rst) !s_sb_valid |-> ##2 (rx_pulses == 10'd0));

  // Quiet outputs in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |=> (!m_sb_valid && (rx_pulses == 10'd0) && lm_tx_ready && par_tx_ready &&
               cap_tx_ready && stall_tx_ready));

  c_lm_sent :
  cover property (@(posedge clk) disable iff (rst) load_lm);

  c_par_sent :
  cover property (@(posedge clk) disable iff (rst) load_par);

  c_stall_sent :
  cover property (@(posedge clk) disable iff (rst) load_stall);

  c_cap_sent :
  cover property (@(posedge clk) disable iff (rst) load_cap);

  c_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_sb_valid && !m_sb_ready);

  c_dropped :
  cover property (@(posedge clk) disable iff (rst) ce_sb);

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
    .cap_tx_valid(cap_tx_valid),
    .cap_tx_ready(cap_tx_ready),
    .cap_tx_opc(cap_tx_opc),
    .cap_tx_word(cap_tx_word),
    .stall_tx_valid(stall_tx_valid),
    .stall_tx_ready(stall_tx_ready),
    .rx_adv_cap(rx_adv_cap),
    .rx_fin_cap(rx_fin_cap),
    .rx_stall(rx_stall),
    .rx_lm_req(rx_lm_req),
    .rx_lm_rsp(rx_lm_rsp),
    .rx_lm_pmnak(rx_lm_pmnak),
    .rx_par_req(rx_par_req),
    .rx_par_ack(rx_par_ack),
    .rx_par_nak(rx_par_nak),
    .rx_par_n(rx_par_n),
    .ce_sb(ce_sb),
    .lm_buf_valid_reg(lm_buf_valid_reg),
    .par_buf_valid_reg(par_buf_valid_reg),
    .stall_buf_valid_reg(stall_buf_valid_reg),
    .load_lm(load_lm),
    .load_par(load_par),
    .load_stall(load_stall),
    .load_cap(load_cap)
);
