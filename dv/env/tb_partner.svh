// Scripted partner adapter

typedef enum int {
  PM_IDLE,
  PM_DRAIN,     // transmit side closed, LM_REQ waits for the drain or for the sideband
  PM_SENT       // LM_REQ has left, the answer is awaited
} pm_req_e;

typedef enum int {
  CAP_IDLE,
  CAP_STALL,
  CAP_WAIT_ADV,
  CAP_WAIT_FIN,
  CAP_DONE,
  CAP_FAIL,
  CAP_MUTE
} cap_state_e;

class tb_partner;
  string             name;
  int                side;
  virtual tb_side_if in;
  virtual tb_side_if out;

  // Straps and script knobs
  bit [11:0]         cap_en = 12'h3FE;
  bit                dp;
  bit                streaming;
  bit                link_en = 1'b1;
  int                modules = MODULES;  // module count that the partner advertises
  bit                adv_override_en;
  capword_t         adv_override;
  bit                fin_override_en;
  capword_t         fin_override;
  bit                retimer;
  bit [8:0]          credits;
  int                drain_period = 1;
  int                credit_step = 1;       // freed credits are returned in steps of this size
  bit                credit_nop_first;      // a changed count goes out in a NOP ahead of payload
  bit                retrain_drain;         // the whole buffer is freed on RETRAIN entry
  bit                exact_credits;         // one credit per 256 received bytes, 68B groups included
  int                credit_cap = -1;       // returns stop at this cumulative count while it is not negative
  int                stall_count;
  int                stall_period = 1024;
  bit [5:0]          stall_opc = `LK_OPC_ADV_STALL;
  sbmsg_t            inject_q[$];
  bit                mute;
  bit                ignore_lm;
  bit                par_enable;
  bit [1:0]          par_code;
  bit                par_no_request;  // answers requests but sends none of its own
  bit                par_mute;        // answers no request
  int                replay_threshold = 256;
  bit                retrain_now;
  int                ack_skew;
  bit                bad_ack_nop;      // send the next ack, moved by bad_ack_skew, in a NOP of its own
  int                bad_ack_skew;
  int                bad_ack_edge = -1;
  bit [7:0]          bad_ack_value;
  int                fault;        // testbench self-test only: 1 no replay NOP, 2 window 70, 3 drop a delivery,
                                   // 4 bad CRC, 5 explicit on every flit, 6 NOP body not zero,
                                   // 8 status kept Active in a retrain, 10 parity bit 0 inverted,
                                   // 11 68B groups placed against a block,
                                   // 12 stack 1 slow to reach RETRAIN while the exit is requested,
                                   // 13 first replay one unit late
  int                fault_count;
  int                slow_retrain_left;
  bit                fault_replay_late;
  bit                fin_dp_bit = 1;
  bit                apply_on_fin;
  tb_link_cfg        pending_res;
  int                seq_bits = 8;

  // Sampled inputs
  bit                raw_taken;
  bit                sb_taken;
  bit                rx_valid;
  wide_t             rx_data;
  bit                sb_rx_valid;
  sbmsg_t            sb_rx_data;
  bit [3:0]          raw_sts;
  bit [3:0]          prev_raw;
  bit                tick_in;
  bit                tick_prev;

  // Capability exchange
  cap_state_e        cap_state;
  cap_state_e        cap_after_stall;
  capword_t         local_word;
  capword_t         partner_word;
  tb_link_cfg        res;
  int                cap_ticks;
  int                stall_ticks;
  int                stalls_sent;
  bit                cfg_valid;
  int                ticks;
  bit                linkerror;

  // Stacks
  bit [3:0]          st_sts[2];
  bit [1:0]          req_sent;
  bit [1:0]          rx_req;
  bit [1:0]          rx_open;
  bit [1:0]          tx_open;
  bit [1:0]          rsp_sent;
  bit [1:0]          was_active;

  // Power entry per stack: own request, answer to the other side's, refusal and entry
  pm_req_e           pm_req[2];
  bit [3:0]          pm_target[2];     // state of the own request
  bit [1:0]          pm_answer_due;    // an LM_REQ(L1/L2) waits for the drain before LM_RSP
  bit [3:0]          pm_answer_state[2];
  bit [3:0]          pm_rsp_state[2];  // own LM_RSP queued or sent, entry when it is taken
  bit [3:0]          pm_refused[2];    // state refused by LM_PMNAK while the layer keeps asking it
  bit [1:0]          pm_nak_now;
  int                pm_wait_ticks[2];
  int                pm_requests[2];
  int                pm_answers_rsp[2];
  int                pm_answers_nak[2];
  int                pm_entries[2];

  // Sideband transmit
  sbmsg_t            q_lm[$];
  sbmsg_t            q_stall[$];
  sbmsg_t            q_cap[$];
  bit                sb_valid;
  sbmsg_t            sb_msg;
  int                sb_class;

  // Transmit retry
  beat_t             txq[2][$];
  beat_t             rb_data[256][MODULES];
  bit                rb_stack[256];
  bit [MODULES-1:0]  rb_slot_stack[256];  // per module slot of a unit
  bit [MODULES-1:0]  rb_slot_pay[256];
  bit                rb_sep[256];
  bit [7:0]          next_seq;
  bit [7:0]          ack_ptr;
  bit                replay_active;
  bit [7:0]          replay_ptr;
  bit                replay_nop;
  bit                sep_done;
  bit                post_nop;
  bit                explicit_next;
  int                prev_slot;
  bit                nops_since;
  int                timer;
  int                rcount;
  bit                need_replay_all;
  bit                retrain_req;
  int                rr;

  // Output beat and transmit gearbox
  bit                ob_valid;
  wide_t             ob_data;
  bit [7:0]          gb[MODULES][$];  // one byte queue per module, always of equal length
  bit [7:0]          unit_buf[MODULES][$];
  longint            gb_pushed;
  longint            gb_taken;
  longint            unit_end[$];
  bit [8:0]          unit_ack[$];     // {has ack, ack number}
  bit                unit_nak[$];
  beat_t             txl[2][$];       // 68B lanes waiting
  beat_t             rb_lanes[256][MODULES];
  bit [3:0]          rb_kinds[256][MODULES];
  bit [3:0]          rb_lstacks[256][MODULES];
  bit                ack_hold_en;     // one ack for every header of a unit
  bit [7:0]          ack_hold;

  // Parity per direction
  bit                par_req_sent;
  bit                par_answered;
  int                par_held;        // requests that arrived outside RETRAIN, answered in RETRAIN
  bit [1:0]          par_held_code;
  bit [7:0]          par_held_tag;
  bit [7:0]          par_tag = 8'hFF; // number of the own request, advanced with each new one
  bit                restart_due;     // CAP_RESTART owed for the end of reset
  bit                par_acked;       // our request was acked
  bit                par_rx_acked;    // our latest answer to the partner was an ack
  bit                par_on;          // enable sampled on RETRAIN entry
  bit                par_tx_on;
  bit                par_rx_on;
  int                par_tx_n = 1;
  int                par_rx_n = 1;
  int                par_rx_n_next = 1;
  longint            tx_data_count;
  bit [255:0]        tx_par_acc[MODULES];
  longint            rx_data_count;
  bit [255:0]        rx_par_acc[MODULES];
  int                rx_par_left;
  int                rx_par_pos;
  bit [7:0]          rx_bytes[MODULES][$];
  int                parity_errors;

  // Receive retry
  bit [7:0]          expected;
  bit [7:0]          last_num;
  bit                episode;
  bit                nak_pending;
  bit                ack_force;
  bit [7:0]          last_done_ack;

  // Retimer buffer
  int                rt_fill;
  int                rt_returned;
  int                rt_drain;
  int                rt_max_fill;
  int                rt_reported;
  int                rt_pending;
  int                rt_chunks;
  int                rt_chunks_total;
  int                rt_hdr_count;
  int                rt_big_returns;
  int                rt_max_step;
  int                par_wait_ticks;
  int                rt_ret_m[MODULES];   // per module counts of a two-module link
  int                rt_rep_m[MODULES];
  int                rt_hdr_m[MODULES];
  int                rt_next_mod;

  // Flit port receive
  bit [1:0]          mf_valid;
  wide_t             mf_data[2];
  lanes_t            mf_lanes[2];

  // Counters
  int                crc_errors;
  int                naks_sent;
  int                replays;
  int                refused;
  int                sb_bad;
  int                delivered;

  function new(string name, int side, virtual tb_side_if in, virtual tb_side_if out);
    this.name = name;
    this.side = side;
    this.in = in;
    this.out = out;
    res = new();
    reset_all();
  endfunction

  function void reset_retry();
    next_seq = 0;
    ack_ptr = 8'hFF;
    replay_active = 0;
    replay_nop = 0;
    post_nop = 0;
    need_replay_all = 0;
    timer = 0;
    rcount = 0;
    expected = 0;
    last_num = 8'hFF;
    episode = 0;
    nak_pending = 0;
    ack_force = 0;
    last_done_ack = 8'hFF;
    ob_valid = 0;
    rt_fill = 0;
    rt_returned = 0;
    rt_reported = 0;
    rt_pending = 0;
    rt_chunks = 0;
    rt_hdr_count = 0;
    rt_counts_clear();
    gearbox_clear();
  endfunction

  function void rt_counts_clear();
    for (int m = 0; m < MODULES; m++) begin
      rt_ret_m[m] = 0;
      rt_rep_m[m] = 0;
      rt_hdr_m[m] = 0;
    end
    rt_next_mod = 0;
  endfunction

  function void reset_all();
    cap_state = CAP_IDLE;
    cfg_valid = 0;
    linkerror = 0;
    apply_on_fin = 0;
    st_sts[0] = `LK_ST_RESET;
    st_sts[1] = `LK_ST_RESET;
    req_sent = 0;
    rx_req = 0;
    rx_open = 0;
    tx_open = 0;
    rsp_sent = 0;
    was_active = 0;
    for (int k = 0; k < 2; k++) pm_clear(k);
    pm_nak_now = 0;
    q_lm.delete();
    q_stall.delete();
    q_cap.delete();
    sb_valid = 0;
    txq[0].delete();
    txq[1].delete();
    txl[0].delete();
    txl[1].delete();
    par_acked = 0;
    par_rx_acked = 0;
    par_tx_on = 0;
    par_rx_on = 0;
    par_tag = 8'hFF;
    restart_due = 1;
    prev_raw = `LK_ST_RESET;
    reset_retry();
  endfunction

  task automatic sample();
    raw_taken = out.m_raw_valid && (in.m_raw_ready === 1'b1);
    sb_taken = out.m_sb_valid && (in.m_sb_ready === 1'b1);
    for (int s = 0; s < 2; s++) begin
      if (in.s_flit_valid[s] === 1'b1 && out.s_flit_ready[s]) begin
        // Take each module slot of the beat in lane order
        for (int m = 0; m < MODULES; m++) begin
          beat_t    slot;
          bit [3:0] valid;
          slot = slot_of(in.s_flit_data[s], m);
          valid = in.s_flit_lane_valid[s][m*4+:4];
          if (cfg_valid && res.fmt == `LK_FMT_68B) begin
            for (int l = 0; l < 4; l++)
              if (valid[l]) txl[s].push_back({1536'b0, slot[l*512+:512]});
          end else if (MODULES == 1 || valid != 0) txq[s].push_back(slot);
        end
      end
    end
    rx_valid = (in.s_raw_valid === 1'b1);
    rx_data = in.s_raw_data;
    sb_rx_valid = (in.s_sb_valid === 1'b1);
    sb_rx_data = in.s_sb_data;
    raw_sts = in.raw_state_sts;
    tick_in = in.tick_toggle;
  endtask

  function void send_lm(bit [5:0] opc, bit stack_id, bit [3:0] state);
    q_lm.push_back(sb_encode(opc, stack_id, {52'b0, state}));
  endfunction

  function bit [1:0] stack_en();
    return cfg_valid ? res.stack_en : 2'b00;
  endfunction

  function void fail(string why);
    tb_log::info(name, $sformatf("capability exchange fails: %s", why));
    cap_state = CAP_FAIL;
    linkerror = 1;
  endfunction

  function void apply(tb_link_cfg r);
    res = r;
    cfg_valid = 1;
    cap_state = CAP_DONE;
    tb_log::info(name, $sformatf("applies %s", r.show()));
  endfunction

  function void send_adv();
    q_cap.push_back(sb_encode(`LK_OPC_ADV_CAP, 0, {31'b0, local_word}));
  endfunction

  // Capability exchange start on Active entry from reset
  function void cap_start();
    local_word = adv_override_en ? adv_override :
                 tb_capref::local_word(cap_en, dp, streaming, in.raw_train_retry_ok);
    if (!adv_override_en) local_word[`LK_CAP_MODULES] = 1'(modules - 1);
    if (retimer) begin
      local_word[`LK_CAP_RETIMER] = 1'b1;
      local_word[`LK_CAP_CREDITS] = credits;
    end
    cap_ticks = 0;
    stalls_sent = 0;
    stall_ticks = 0;
    if (mute && stall_count == 0) cap_state = CAP_MUTE;
    else if (streaming || dp) begin
      if (stall_count > 0) begin
        cap_state = CAP_STALL;
        cap_after_stall = CAP_WAIT_ADV;
      end else begin
        send_adv();
        cap_state = CAP_WAIT_ADV;
      end
    end else cap_state = CAP_WAIT_ADV;
  endfunction

  function void cap_rx(bit [5:0] opc, capword_t word);
    tb_link_cfg r;
    if (opc == `LK_OPC_ADV_STALL || opc == `LK_OPC_FIN_STALL) begin
      cap_ticks = 0;
      return;
    end
    case (cap_state)
      CAP_WAIT_ADV: if (opc == `LK_OPC_ADV_CAP) begin
        partner_word = word;
        r = tb_capref::resolve(local_word, word);
        if (streaming) begin
          if (r.fail) fail("resolution");
          else apply(r);
        end else if (dp) begin
          if (r.fail) fail("resolution");
          else begin
            q_cap.push_back(sb_encode(`LK_OPC_FIN_CAP, 0,
                                      {31'b0, fin_override_en ? fin_override : {local_word[`LK_CAP_MODULES], 1'b0, fin_dp_bit, 12'b0, tb_capref::fin_fields(r)}}));
            pending_res = r;
            apply_on_fin = 1;
          end
        end else begin
          if (stall_count > 0) begin
            cap_state = CAP_STALL;
            cap_after_stall = CAP_WAIT_FIN;
          end else begin
            send_adv();
            cap_state = CAP_WAIT_FIN;
          end
        end
      end
      CAP_WAIT_FIN: if (opc == `LK_OPC_FIN_CAP) begin
        r = tb_capref::resolve(local_word, partner_word);
        if (r.fail) fail("resolution");
        else if (word[9:0] != tb_capref::fin_fields(r) || word[`LK_CAP_MODULES] != local_word[`LK_CAP_MODULES])
          fail("finalize differs");
        else apply(r);
      end
      default: ;
    endcase
  endfunction

  function void cap_tick();
    if (cap_state == CAP_STALL) begin
      stall_ticks++;
      if (stall_ticks >= stall_period) begin
        stall_ticks = 0;
        if (stalls_sent < stall_count) begin
          q_stall.push_back(sb_encode(stall_opc, 0, 56'b0));
          stalls_sent++;
        end else if (mute) cap_state = CAP_MUTE;
        else begin
          send_adv();
          cap_state = cap_after_stall;
        end
      end
    end
    if (cap_state inside {CAP_WAIT_ADV, CAP_WAIT_FIN}) begin
      cap_ticks++;
      if (cap_ticks >= 8192) fail("timeout");
    end
  endfunction

  // Sideband receive
  function void sb_rx(sbmsg_t msg);
    bit [5:0] opc;
    bit       stack_id;
    bit [3:0] state;
    opc = msg[`LK_SB_OPC];
    stack_id = msg[`LK_SB_STACK];
    state = msg[10:7];
    if ((^msg) != 1'b0 || !sb_opc_known(opc)) begin
      sb_bad++;
      return;
    end
    case (opc)
      `LK_OPC_ADV_CAP, `LK_OPC_FIN_CAP, `LK_OPC_ADV_STALL, `LK_OPC_FIN_STALL: cap_rx(opc, msg[31:7]);
      `LK_OPC_LM_REQ: begin
        if (!ignore_lm && state == `LK_ST_ACTIVE) rx_req[stack_id] = 1;
        if (!ignore_lm && state inside {`LK_ST_L1, `LK_ST_L2}) pm_request_in(stack_id, state);
      end
      `LK_OPC_LM_RSP: begin
        if (state == `LK_ST_ACTIVE) tx_open[stack_id] = 1;
        if (state inside {`LK_ST_L1, `LK_ST_L2}) pm_answer_in(stack_id, opc, state);
      end
      `LK_OPC_LM_PMNAK: if (state inside {`LK_ST_L1, `LK_ST_L2}) pm_answer_in(stack_id, opc, state);
      `LK_OPC_PAR_REQ: begin
        if (!par_mute && raw_sts != `LK_ST_RETRAIN) begin
          par_held++;
          par_held_code = msg[8:7];
          par_held_tag = msg[16:9];
        end else if (!par_mute) par_answer(msg[8:7], msg[16:9]);
      end
      `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK: begin
        // Only an answer in RETRAIN with the outstanding request's number counts
        if (par_req_sent && !par_answered && raw_sts == `LK_ST_RETRAIN && msg[16:9] == par_tag) begin
          par_answered = 1;
          par_acked = (opc == `LK_OPC_PAR_ACK) && par_on;
        end
      end
      default: ;
    endcase
  endfunction

  // Forget every power request and answer, as LINKERROR and raw RESET do. An answer that
  // arrives later finds no request and is dropped.
  function void pm_clear(int k);
    pm_req[k] = PM_IDLE;
    pm_target[k] = `LK_REQ_NOP;
    pm_answer_due[k] = 0;
    pm_answer_state[k] = `LK_REQ_NOP;
    pm_rsp_state[k] = `LK_REQ_NOP;
    pm_refused[k] = `LK_REQ_NOP;
    pm_wait_ticks[k] = 0;
  endfunction

  // A request whose LM_REQ was taken, or an LM_RSP that was decided, holds back the stack's
  // ACTIVE handshake until it is settled
  function bit pm_open(int k);
    return pm_req[k] == PM_SENT || pm_rsp_state[k] != `LK_REQ_NOP;
  endfunction

  // Drop link management messages still queued, except the one on the port
  function void lm_queue_flush();
    for (int i = q_lm.size() - 1; i >= 0; i--) begin
      if (!(q_lm[i][`LK_SB_OPC] inside {`LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK})) continue;
      if (i == 0 && sb_valid && sb_class == 0) continue;
      q_lm.delete(i);
    end
  endfunction

  // The stack's transmit side is closed while a power request or answer is in progress
  function bit pm_closed(int k);
    return pm_req[k] != PM_IDLE || pm_answer_due[k] || pm_rsp_state[k] != `LK_REQ_NOP;
  endfunction

  // A payload unit of this stack that is not acknowledged yet
  function bit stack_unacked(int k);
    for (bit [7:0] n = 8'(ack_ptr + 1); n != next_seq; n++) begin
      for (int m = 0; m < MODULES; m++) begin
        if (res.fmt == `LK_FMT_68B) begin
          for (int l = 0; l < 4; l++)
            if (rb_kinds[n][m][l] && rb_lstacks[n][m][l] == k[0]) return 1;
        end else if (MODULES > 1) begin
          if (rb_slot_pay[n][m] && rb_slot_stack[n][m] == k[0]) return 1;
        end else if (rb_stack[n] == k[0]) return 1;
      end
    end
    return 0;
  endfunction

  // Nothing of the stack is held before a power state: lane queue empty and every unit acknowledged
  function bit pm_drained(int k);
    return txq[k].size() == 0 && txl[k].size() == 0 && !stack_unacked(k);
  endfunction

  // Take a queued power request back while it has not reached the sideband port
  function bit pm_withdraw_request(int k);
    for (int i = q_lm.size() - 1; i >= 0; i--) begin
      if (!pm_is_request(q_lm[i], k)) continue;
      if (i == 0 && sb_valid && sb_class == 0) return 0;
      q_lm.delete(i);
      return 1;
    end
    return 0;
  endfunction

  // Enter L1 or L2 and forget the ACTIVE handshake, which the wake repeats. An own request stays
  // outstanding until its answer arrives.
  function void pm_enter(int k, bit [3:0] state);
    tb_log::info(name, $sformatf("stack %0d enters %s", k, state_name(state)));
    st_sts[k] = state;
    pm_answer_due[k] = 0;
    pm_rsp_state[k] = `LK_REQ_NOP;
    pm_refused[k] = `LK_REQ_NOP;
    pm_entries[k]++;
    req_sent[k] = 0;
    rsp_sent[k] = 0;
    rx_open[k] = 0;
    tx_open[k] = 0;
  endfunction

  // LM_REQ for L1 or L2 from the other side: LM_RSP once drained when the layer asks the same
  // state and the stack is ACTIVE, LM_PMNAK otherwise. The answer stands in for an own request
  // of that state that has not left.
  function void pm_request_in(int k, bit [3:0] state);
    if (st_sts[k] == `LK_ST_ACTIVE && in.flit_state_req[k] == state && pm_rsp_state[k] == `LK_REQ_NOP) begin
      if (pm_req[k] == PM_DRAIN && pm_target[k] == state) begin
        void'(pm_withdraw_request(k));
        pm_req[k] = PM_IDLE;
      end
      pm_answer_due[k] = 1;
      pm_answer_state[k] = state;
      return;
    end
    send_lm(`LK_OPC_LM_PMNAK, k, state);
    pm_answers_nak[k]++;
  endfunction

  // Answer to an own L1 or L2 request. An answer without an outstanding request, or for another
  // state, is dropped. One that arrives after this side entered or decided its own LM_RSP for
  // the state changes nothing. LM_PMNAK outside ACTIVE returns to the retrain path without a
  // pulse or a remembered refusal.
  function void pm_answer_in(int k, bit [5:0] opc, bit [3:0] state);
    if (pm_req[k] != PM_SENT || pm_target[k] != state) return;
    pm_req[k] = PM_IDLE;
    pm_wait_ticks[k] = 0;
    if (st_sts[k] inside {`LK_ST_L1, `LK_ST_L2} || pm_rsp_state[k] == state) return;
    if (opc == `LK_OPC_LM_RSP) begin
      pm_enter(k, state);
      return;
    end
    if (st_sts[k] != `LK_ST_ACTIVE) return;
    tb_log::info(name, $sformatf("stack %0d request for %s refused", k, state_name(state)));
    pm_refused[k] = state;
    pm_nak_now[k] = 1;
  endfunction

  // Own request and pending answer of one ACTIVE stack
  function void pm_step(int k);
    bit [3:0] want;
    want = in.flit_state_req[k];

    // A refusal holds until the layer's request changes
    if (pm_refused[k] != `LK_REQ_NOP && want != pm_refused[k]) pm_refused[k] = `LK_REQ_NOP;

    // Answer once drained, or refuse when the layer changed its request meanwhile
    if (pm_answer_due[k]) begin
      if (want != pm_answer_state[k]) begin
        send_lm(`LK_OPC_LM_PMNAK, k, pm_answer_state[k]);
        pm_answers_nak[k]++;
        pm_answer_due[k] = 0;
      end else if (pm_drained(k)) begin
        send_lm(`LK_OPC_LM_RSP, k, pm_answer_state[k]);
        pm_answers_rsp[k]++;
        pm_rsp_state[k] = pm_answer_state[k];
        pm_answer_due[k] = 0;
      end
    end

    // Own request: close, drain, send; dropped while it has not left if the layer changes
    case (pm_req[k])
      PM_IDLE:
        if ((want == `LK_ST_L1 || want == `LK_ST_L2) && want != pm_refused[k] && !pm_answer_due[k] &&
            pm_rsp_state[k] == `LK_REQ_NOP) begin
          pm_req[k] = PM_DRAIN;
          pm_target[k] = want;
        end
      PM_DRAIN:
        if (want != pm_target[k]) begin
          if (pm_withdraw_request(k) || !pm_queued(k)) pm_req[k] = PM_IDLE;
        end else if (!pm_queued(k) && pm_drained(k)) begin
          send_lm(`LK_OPC_LM_REQ, k, pm_target[k]);
          pm_requests[k]++;
        end
      default: ;
    endcase
  endfunction

  // An own power request waits in the sideband queue
  function bit pm_queued(int k);
    foreach (q_lm[i]) if (pm_is_request(q_lm[i], k)) return 1;
    return 0;
  endfunction

  function bit pm_is_request(sbmsg_t msg, int k);
    return msg[`LK_SB_OPC] == `LK_OPC_LM_REQ && msg[`LK_SB_STACK] == k[0] && msg[10:7] inside {`LK_ST_L1, `LK_ST_L2};
  endfunction

  // A stack in L1 or L2 wakes on its layer's ACTIVE request or on the other side's
  function bit pm_waking(int k);
    return in.flit_state_req[k] == `LK_ST_ACTIVE || rx_req[k] || rx_open[k];
  endfunction

  // Stack state machines
  function void stacks_step();
    for (int s = 0; s < 2; s++) begin
      // A refusal also ends when the stack leaves ACTIVE
      if (st_sts[s] != `LK_ST_ACTIVE) pm_refused[s] = `LK_REQ_NOP;
      if (linkerror || raw_sts == `LK_ST_LINKERROR) begin
        st_sts[s] = cfg_valid && stack_en()[s] ? `LK_ST_LINKERROR : `LK_ST_RESET;
        pm_clear(s);
        continue;
      end
      if (!cfg_valid || !stack_en()[s]) begin
        st_sts[s] = `LK_ST_RESET;
        continue;
      end
      if (raw_sts == `LK_ST_RETRAIN) begin
        // Fault 12 parks stack 1 in RESET for a while on its way to RETRAIN
        if (fault == 12 && s == 1 && slow_retrain_left > 0) begin
          slow_retrain_left--;
          if (slow_retrain_left == 0) st_sts[s] = `LK_ST_RETRAIN;
        end else if (st_sts[s] == `LK_ST_ACTIVE && fault == 12 && s == 1) begin
          st_sts[s] = `LK_ST_RESET;
          slow_retrain_left = 16;
          tx_open[s] = 0;
          req_sent[s] = 0;
          rsp_sent[s] = 0;
        end else if (st_sts[s] == `LK_ST_ACTIVE && fault != 8) begin
          st_sts[s] = `LK_ST_RETRAIN;
          tx_open[s] = 0;
          req_sent[s] = 0;
          rsp_sent[s] = 0;

          // A retrain keeps a request that was taken and an answer that was decided. An answer
          // still waiting for the drain becomes LM_PMNAK, and a request not taken is dropped.
          pm_refused[s] = `LK_REQ_NOP;
          if (pm_answer_due[s]) begin
            send_lm(`LK_OPC_LM_PMNAK, s, pm_answer_state[s]);
            pm_answers_nak[s]++;
            pm_answer_due[s] = 0;
          end
          if (pm_req[s] == PM_DRAIN && (pm_withdraw_request(s) || !pm_queued(s))) pm_req[s] = PM_IDLE;
        end
        continue;
      end
      if (raw_sts != `LK_ST_ACTIVE) continue;

      // A stack in L1 or L2 that the other side wakes sends its own request, whatever its layer asks
      if (!req_sent[s] && !pm_open(s) &&
          (in.flit_state_req[s] == `LK_ST_ACTIVE || (st_sts[s] inside {`LK_ST_L1, `LK_ST_L2} && rx_req[s]))) begin
        send_lm(`LK_OPC_LM_REQ, s, `LK_ST_ACTIVE);
        req_sent[s] = 1;
      end
      if (rx_req[s] && !pm_open(s)) begin
        if (rx_open[s] || in.flit_rx_active_ack[s] === 1'b1) begin
          rx_open[s] = 1;
          send_lm(`LK_OPC_LM_RSP, s, `LK_ST_ACTIVE);
          rsp_sent[s] = 1;
          rx_req[s] = 0;
        end
      end
      if (rx_open[s] && tx_open[s] && rsp_sent[s]) st_sts[s] = `LK_ST_ACTIVE;
      if (st_sts[s] == `LK_ST_ACTIVE) pm_step(s);
    end
  endfunction

  function bit tx_may_send();
    if (raw_sts != `LK_ST_ACTIVE || !cfg_valid) return 0;
    for (int s = 0; s < 2; s++) if (st_sts[s] == `LK_ST_RETRAIN) return 0;
    return 1;
  endfunction

  // Answer a parity request in RETRAIN; the receive state follows the latest answer
  function void par_answer(bit [1:0] code, bit [7:0] tag);
    bit grant;
    grant = par_on && code != `LK_PAR_OFF;
    q_lm.push_back(sb_encode(grant ? `LK_OPC_PAR_ACK : `LK_OPC_PAR_NAK, 0, {46'b0, tag, 2'b00}));
    par_rx_acked = grant;
    if (grant) par_rx_n_next = code_n(code);
  endfunction

  // Every retrain's request, with code 3 when the enable is clear
  function void par_request();
    bit [1:0] code;
    code = !par_on ? `LK_PAR_OFF : (par_code == 2'd3) ? `LK_PAR_N4 : par_code;
    q_lm.push_back(sb_encode(`LK_OPC_PAR_REQ, 0, {46'b0, par_tag, code}));
  endfunction

  function int code_n(bit [1:0] code);
    return (code == `LK_PAR_N1) ? 1 : ((code == `LK_PAR_N2) ? 2 : 4);
  endfunction

  // Data bytes left before the next transmit parity block, or a large number without parity
  function longint tx_left_before_block();
    longint size;
    if (!par_tx_on) return 64'h7FFF_FFFF;
    size = 65536 * par_tx_n;
    if (tx_data_count > 0 && tx_data_count % size == 0) return 0;
    return size - (tx_data_count % size);
  endfunction

  // Header of a NOP or payload flit with the live ack
  function beat_t make_flit(bit nop, bit stack_id, bit explicit_num, bit [7:0] seq, beat_t body, int m = 0);
    hdr_t  hdr;
    beat_t flit;
    int    count;
    count = rt_count(m);
    hdr = '0;
    hdr.typ = nop ? `LK_TYPE_NOP : `LK_TYPE_PAYLOAD;
    hdr.stack_id = nop ? 1'b0 : stack_id;
    hdr.numkind = explicit_num ? `LK_NUMKIND_SEQ : `LK_NUMKIND_ACK;
    hdr.num = explicit_num ? seq : next_ack();
    hdr.nak = explicit_num ? 1'b0 : nak_pending;
    if (retimer) hdr.credit = count[2:0];
    flit = nop ? '0 : (body & owned_mask(res.fmt));
    if (nop && retimer) flit[31:16] = count[15:0];
    if (retimer && res.fmt != `LK_FMT_RAW) note_credit_header(nop, m);
    flit[15:0] = hdr;
    if (res.fmt == `LK_FMT_STD) flit = put_crc32(flit, 0, 252, 252);
    else if (res.fmt == `LK_FMT_RAW) return body;
    else begin
      flit = put_crc32(flit, 0, 124, 124);
      flit = put_crc32(flit, 128, 124, 252);
    end
    if (fault == 4 && !nop && ($urandom_range(39) == 0)) flit[2000] ^= 1'b1;
    if (fault == 6 && nop) begin
      flit[100] = 1'b1;
      flit = put_crc32(flit, 0, 252, 252);
    end
    return flit;
  endfunction

  // Ack of the next header, or the one ack sampled for the unit being built
  function bit [7:0] next_ack();
    bit [7:0] ack;
    if (ack_hold_en) return ack_hold;
    ack = 8'(expected - 1 + ack_skew);
    ack_skew = 0;
    return ack;
  endfunction

  // Credits returned on module m
  function int rt_count(int m);
    return (MODULES == 1) ? rt_returned : rt_ret_m[m];
  endfunction

  // A returned count that no NOP has reported in full yet
  function bit rt_changed();
    if (MODULES == 1) return rt_returned != rt_reported;
    for (int m = 0; m < MODULES; m++) if (rt_ret_m[m] != rt_rep_m[m]) return 1;
    return 0;
  endfunction

  // Four credits returned on a module since its last full count
  function bit rt_full_due();
    if (MODULES == 1) return 0;
    for (int m = 0; m < MODULES; m++) if (rt_rep_m[m] >= 0 && rt_ret_m[m] - rt_rep_m[m] >= 4) return 1;
    return 0;
  endfunction

  function void ack_rx(bit [7:0] num, bit nak);
    bit [7:0] d;
    bit [7:0] span;
    d = num - ack_ptr;
    span = next_seq - ack_ptr - 1;
    if (d > span) begin
      tb_log::error(name, $sformatf("ack %0d outside the window (acked %0d, next %0d)", num, ack_ptr, next_seq));
      return;
    end
    if (d != 0) begin
      ack_ptr = num;
      timer = 0;
      rcount = 0;
    end
    if (nak) begin
      start_replay(8'(num + 1));
    end
  endfunction

  function void start_replay(bit [7:0] from);
    if (rcount == 3) begin
      rcount = 0;
      retrain_req = 1;
      return;
    end
    rcount++;
    replays++;
    replay_active = 1;
    replay_ptr = from;
    if (fault == 13 && !fault_replay_late) begin
      fault_replay_late = 1'b1;
      replay_ptr = 8'(from + 1);
    end
    replay_nop = 1;
    sep_done = 0;
    timer = 0;
    explicit_next = 1;
  endfunction

  // One received 256-byte flit
  function void rx_flit(beat_t flit);
    hdr_t     hdr;
    bit       ok;
    retimer_take(16);
    if (res.fmt != `LK_FMT_STD) begin
      rx_flit_halves(flit);
      return;
    end
    ok = (tb_crc32(flit, 0, 252) == crc32_field(flit, 252));
    if (!ok) begin
      rx_crc_bad();
      return;
    end
    hdr = flit[15:0];
    if (hdr.numkind == `LK_NUMKIND_ACK) ack_rx(hdr.num, hdr.nak);
    if (hdr.typ != `LK_TYPE_PAYLOAD) return;
    rx_unit(hdr.numkind == `LK_NUMKIND_SEQ, hdr.num, {4{hdr.stack_id}}, 4'b1111, flit);
  endfunction

  // Latency-optimized flit: the first half decides it and the second half completes it. This
  // partner delivers the whole flit once the second half passes, so it keeps no first-half marker.
  function void rx_flit_halves(beat_t flit);
    hdr_t     hdr;
    bit       first_ok;
    bit       second_ok;
    bit [7:0] n;
    bit [7:0] d;
    hdr = flit[15:0];
    first_ok = (tb_crc32(flit, 0, 124) == crc32_field(flit, 124)) && hdr.typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD};
    second_ok = (tb_crc32(flit, 128, 124) == crc32_field(flit, 252));
    if (!first_ok) begin
      rx_crc_bad();
      return;
    end
    if (hdr.numkind == `LK_NUMKIND_ACK) ack_rx(hdr.num, hdr.nak);
    if (hdr.typ == `LK_TYPE_NOP || (episode && hdr.numkind == `LK_NUMKIND_ACK)) begin
      if (!second_ok && hdr.typ == `LK_TYPE_NOP) rx_crc_bad();
      return;
    end
    n = (hdr.numkind == `LK_NUMKIND_SEQ) ? hdr.num : 8'(last_num + 1);
    d = n - expected;

    // Duplicate, gap, refusal
    if (d >= 128) begin
      ack_force = 1;
      last_num = n;
      if (!second_ok) rx_crc_bad();
      return;
    end
    if (d != 0) begin
      if (!episode) begin
        episode = 1;
        nak_pending = 1;
      end
      return;
    end
    if (!rx_open[hdr.stack_id]) begin
      refused++;
      return;
    end

    // The expected first half ends any episode; a failing second half starts a new one
    episode = 0;
    last_num = n;
    if (!second_ok) begin
      rx_crc_bad();
      return;
    end
    deliver({4{hdr.stack_id}}, 4'b1111, flit);
    expected++;
    delivered++;
  endfunction

  // Payload lanes of a unit to the flit port of their stacks, each on its own module slot
  function void deliver(lanes_t stacks, lanes_t lanes, wide_t data);
    for (int k = 0; k < 2; k++) begin
      lanes_t mine;
      for (int l = 0; l < LANES; l++) mine[l] = lanes[l] && stacks[l] == k;
      if (mine != 0) begin
        fault_count++;
        mf_valid[k] = !(fault == 3 && fault_count % 50 == 0);
        mf_data[k] = data;
        mf_lanes[k] = mine;
      end
    end
  endfunction

  // Ack of a two-module unit from the first good ack header in the order of the specification
  function void unit_ack_rx(hdr_t hdr[], bit good[]);
    foreach (hdr[i]) begin
      if (good[i] && hdr[i].typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD} && hdr[i].numkind == `LK_NUMKIND_ACK) begin
        ack_rx(hdr[i].num, hdr[i].nak);
        return;
      end
    end
  endfunction

  // One received unit of a two-module link: a flit or a 68B group on each module
  function void rx_unit_wide();
    beat_t    slot[MODULES];
    hdr_t     hdr[MODULES];
    hdr_t     ack_hdr[];
    bit       ack_good[];
    bit       first_ok;
    bit       second_ok;
    lanes_t   stacks;
    lanes_t   pay;
    wide_t    data;
    bit [7:0] d;
    first_ok = 1;
    second_ok = 1;
    stacks = '0;
    pay = '0;
    data = '0;

    // Check every CRC of both slots
    for (int m = 0; m < MODULES; m++) begin
      retimer_take(res.fmt == `LK_FMT_68B ? 17 : 16);
      slot[m] = '0;
      if (res.fmt == `LK_FMT_68B) begin
        for (int f = 0; f < 4; f++) begin
          beat_t fl;
          hdr_t  h;
          fl = '0;
          for (int i = 0; i < 68; i++) fl[i*8+:8] = rx_bytes[m][f*68+i];
          h = fl[15:0];
          if (tb_crc16(fl, 0, 66) != crc16_field(fl, 66) || !(h.typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD})) first_ok = 0;
          if (f == 0) hdr[m] = h;
          data[m*2048+f*512+:512] = fl[16+:512];
          pay[m*4+f] = (h.typ == `LK_TYPE_PAYLOAD);
          stacks[m*4+f] = h.stack_id;
        end
      end else begin
        for (int i = 0; i < 256; i++) slot[m][i*8+:8] = rx_bytes[m][i];
        hdr[m] = slot[m][15:0];
        data[m*2048+:2048] = slot[m];
        pay[m*4+:4] = {4{hdr[m].typ == `LK_TYPE_PAYLOAD}};
        stacks[m*4+:4] = {4{hdr[m].stack_id}};
        if (res.fmt == `LK_FMT_STD) begin
          if (tb_crc32(slot[m], 0, 252) != crc32_field(slot[m], 252) || !(hdr[m].typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD}))
            first_ok = 0;
        end else begin
          if (tb_crc32(slot[m], 0, 124) != crc32_field(slot[m], 124) || !(hdr[m].typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD}))
            first_ok = 0;
          if (tb_crc32(slot[m], 128, 124) != crc32_field(slot[m], 252)) second_ok = 0;
        end
      end
    end

    // Read the ack: module 1 then module 0, and in 68B flit 3 before flit 1
    if (res.fmt == `LK_FMT_68B) begin
      ack_hdr = new[2 * MODULES];
      ack_good = new[2 * MODULES];
      for (int j = 0; j < 2; j++) begin
        for (int m = MODULES - 1; m >= 0; m--) begin
          beat_t fl;
          int    f;
          int    idx;
          f = 3 - 2 * j;
          idx = j * MODULES + (MODULES - 1 - m);
          fl = '0;
          for (int i = 0; i < 68; i++) fl[i*8+:8] = rx_bytes[m][f*68+i];
          ack_hdr[idx] = fl[15:0];
          ack_good[idx] = (tb_crc16(fl, 0, 66) == crc16_field(fl, 66));
        end
      end
    end else begin
      ack_hdr = new[MODULES];
      ack_good = new[MODULES];
      for (int m = MODULES - 1; m >= 0; m--) begin
        ack_hdr[MODULES - 1 - m] = hdr[m];
        ack_good[MODULES - 1 - m] = (res.fmt == `LK_FMT_STD) ? (tb_crc32(slot[m], 0, 252) == crc32_field(slot[m], 252)) :
                                                              (tb_crc32(slot[m], 0, 124) == crc32_field(slot[m], 124));
      end
    end
    unit_ack_rx(ack_hdr, ack_good);

    // Any failure fails the whole unit
    if (!first_ok || (res.fmt == `LK_FMT_STD && !second_ok)) begin
      rx_crc_bad();
      return;
    end
    if (pay == 0) begin
      if (!second_ok) rx_crc_bad();
      return;
    end
    if (hdr[0].numkind != `LK_NUMKIND_SEQ) begin
      rx_crc_bad();
      return;
    end
    if (res.fmt == `LK_FMT_STD || res.fmt == `LK_FMT_68B) begin
      rx_unit(1'b1, hdr[0].num, stacks, pay, data);
      return;
    end

    // Latency-optimized unit: both first halves decide it, both second halves complete it
    d = hdr[0].num - expected;
    if (d >= 128) begin
      ack_force = 1;
      last_num = hdr[0].num;
      if (!second_ok) rx_crc_bad();
      return;
    end
    if (d != 0) begin
      if (!episode) begin
        episode = 1;
        nak_pending = 1;
      end
      return;
    end
    for (int l = 0; l < LANES; l++) begin
      if (pay[l] && !rx_open[stacks[l]]) begin
        refused++;
        return;
      end
    end
    episode = 0;
    last_num = hdr[0].num;
    if (!second_ok) begin
      rx_crc_bad();
      return;
    end
    deliver(stacks, pay, data);
    expected++;
    delivered++;
  endfunction

  // One received 68B group
  function void rx_group(bit [7:0] ub[272]);
    hdr_t     hdr[4];
    bit       ok;
    beat_t    lanes;
    bit [3:0] pay;
    bit [3:0] stacks;
    ok = 1;
    pay = 0;
    stacks = 0;
    lanes = '0;
    retimer_take(17);
    for (int f = 0; f < 4; f++) begin
      beat_t fl;
      fl = '0;
      for (int i = 0; i < 68; i++) fl[i*8+:8] = ub[f*68+i];
      if (tb_crc16(fl, 0, 66) != crc16_field(fl, 66)) ok = 0;
      hdr[f] = fl[15:0];
      lanes[f*512+:512] = fl[16+:512];
      pay[f] = (hdr[f].typ == `LK_TYPE_PAYLOAD);
      stacks[f] = hdr[f].stack_id;
    end
    if (!ok) begin
      rx_crc_bad();
      return;
    end
    ack_rx(hdr[3].num, hdr[3].nak);
    if (pay == 0) return;
    rx_unit(1'b1, hdr[0].num, stacks, pay, lanes);
  endfunction

  function void rx_crc_bad();
    crc_errors++;
    if (!episode) begin
      episode = 1;
      nak_pending = 1;
    end
  endfunction

  // A 68B group always costs 17/16 of a credit
  function bit rt_exact();
    return exact_credits || res.fmt == `LK_FMT_68B;
  endfunction

  function void retimer_take(int chunks);
    if (!retimer) return;
    rt_chunks_total += chunks;
    if (rt_exact()) begin
      rt_chunks += chunks;
      rt_fill = (rt_chunks + 15) / 16;
      if (rt_fill > rt_max_fill) rt_max_fill = rt_fill;
      if (rt_fill > credits) tb_log::error(name, $sformatf("retimer buffer overrun: %0d bytes with %0d credits", rt_chunks * 16, credits));
      return;
    end
    rt_fill++;
    if (rt_fill > rt_max_fill) rt_max_fill = rt_fill;
    if (rt_fill > credits) tb_log::error(name, $sformatf("retimer buffer overrun: %0d units with %0d credits", rt_fill, credits));
  endfunction

  // Sequence check of one CRC-good payload unit and its delivery
  function void rx_unit(bit explicit_num, bit [7:0] num, lanes_t stacks, lanes_t lanes, wide_t data);
    bit [7:0] n;
    bit [7:0] d;
    n = explicit_num ? num : 8'(last_num + 1);
    if (episode) begin
      if (!(explicit_num && n == expected)) return;
      episode = 0;
    end
    d = n - expected;
    if (d == 0) begin
      for (int l = 0; l < LANES; l++) begin
        if (lanes[l] && !rx_open[stacks[l]]) begin
          refused++;
          return;
        end
      end
      deliver(stacks, lanes, data);
      expected++;
      last_num = n;
      delivered++;
    end else if (d >= 128) begin
      ack_force = 1;
      last_num = n;
    end else begin
      episode = 1;
      nak_pending = 1;
    end
  endfunction

  // Receive one raw beat: parity removal, then units
  function void rx_beat(wide_t beat);
    int ulen;
    if (res.fmt == `LK_FMT_RAW) begin
      int s;
      s = res.stack_en[0] ? 0 : 1;
      mf_valid[s] = 1;
      mf_data[s] = beat;
      mf_lanes[s] = '1;
      delivered++;
      return;
    end
    ulen = (res.fmt == `LK_FMT_68B) ? 272 : 256;
    for (int i = 0; i < 256; i++) begin
      bit [MODULES-1:0][7:0] b;
      for (int m = 0; m < MODULES; m++) b[m] = beat[m*SLOT_BITS+i*8+:8];

      // Check each module's parity block on its own
      if (rx_par_left > 0) begin
        for (int m = 0; m < MODULES; m++) if (b[m] != {7'b0, rx_par_acc[m][rx_par_pos]}) parity_errors++;
        rx_par_pos++;
        rx_par_left--;
        if (rx_par_left == 0) for (int m = 0; m < MODULES; m++) rx_par_acc[m] = '0;
        continue;
      end
      if (par_rx_on) begin
        for (int m = 0; m < MODULES; m++) rx_par_acc[m][rx_data_count % (64 * par_rx_n)] ^= ^b[m];
        rx_data_count++;
        if (rx_data_count % (65536 * par_rx_n) == 0) begin
          rx_par_left = 64 * par_rx_n;
          rx_par_pos = 0;
        end
      end
      for (int m = 0; m < MODULES; m++) rx_bytes[m].push_back(b[m]);
      if (rx_bytes[0].size() == ulen) begin
        if (MODULES > 1) rx_unit_wide();
        else if (ulen == 256) begin
          beat_t flit;
          for (int k = 0; k < 256; k++) flit[k*8+:8] = rx_bytes[0][k];
          rx_flit(flit);
        end else begin
          bit [7:0] ub[272];
          for (int k = 0; k < 272; k++) ub[k] = rx_bytes[0][k];
          rx_group(ub);
        end
        for (int m = 0; m < MODULES; m++) rx_bytes[m].delete();
      end
    end
  endfunction

  // Gearbox: data bytes with parity insertion
  // Gearbox: one data byte per module, with parity insertion at the same place on every module
  function void gb_push_data(bit [MODULES-1:0][7:0] b);
    for (int m = 0; m < MODULES; m++) gb[m].push_back(b[m]);
    gb_pushed++;
    if (!par_tx_on) return;
    for (int m = 0; m < MODULES; m++) tx_par_acc[m][tx_data_count % (64 * par_tx_n)] ^= ^b[m];
    tx_data_count++;
    if (tx_data_count % (65536 * par_tx_n) == 0) begin
      for (int k = 0; k < 64 * par_tx_n; k++) begin
        for (int m = 0; m < MODULES; m++) gb[m].push_back({7'b0, tx_par_acc[m][k] ^ (fault == 10 && k == 5)});
        gb_pushed++;
      end
      for (int m = 0; m < MODULES; m++) tx_par_acc[m] = '0;
    end
  endfunction

  // Append the unit built in unit_buf and note where its header's ack ends
  function void gb_push_unit(bit has_ack, bit [7:0] ack, bit nak);
    for (int i = 0; i < unit_buf[0].size(); i++) begin
      bit [MODULES-1:0][7:0] b;
      for (int m = 0; m < MODULES; m++) b[m] = unit_buf[m][i];
      gb_push_data(b);
    end
    for (int m = 0; m < MODULES; m++) unit_buf[m].delete();
    unit_end.push_back(gb_pushed);
    unit_ack.push_back({has_ack, ack});
    unit_nak.push_back(nak);
  endfunction

  function void add_flit(int m, beat_t flit);
    for (int i = 0; i < 256; i++) unit_buf[m].push_back(flit[i*8+:8]);
  endfunction

  function void push_flit(beat_t flit);
    hdr_t hdr;
    hdr = flit[15:0];
    add_flit(0, flit);
    gb_push_unit(hdr.numkind == `LK_NUMKIND_ACK, hdr.num, hdr.nak);
  endfunction

  // 68B group from four lanes, kinds one bit per lane
  function void push_group(beat_t lanes, bit [3:0] pay, bit [3:0] stacks, bit [7:0] seq);
    bit [7:0] ack;
    ack = 8'(expected - 1 + ack_skew);
    ack_skew = 0;
    add_group(0, lanes, pay, stacks, seq, ack);
    gb_push_unit(1'b1, ack, nak_pending);
  endfunction

  // One module's 68B group into unit_buf
  function void add_group(int m, beat_t lanes, bit [3:0] pay, bit [3:0] stacks, bit [7:0] seq, bit [7:0] ack);
    int count;
    count = rt_count(m);
    for (int f = 0; f < 4; f++) begin
      hdr_t  hdr;
      beat_t fl;
      hdr = '0;
      hdr.typ = pay[f] ? `LK_TYPE_PAYLOAD : `LK_TYPE_NOP;
      hdr.stack_id = pay[f] ? stacks[f] : 1'b0;
      hdr.numkind = (f % 2 == 0) ? `LK_NUMKIND_SEQ : `LK_NUMKIND_ACK;
      hdr.num = (f % 2 == 0) ? seq : ack;
      hdr.nak = (f % 2 == 0) ? 1'b0 : nak_pending;
      if (retimer) hdr.credit = count[2:0];
      fl = '0;
      fl[15:0] = hdr;
      if (pay[f]) fl[16+:512] = lanes[f*512+:512];
      else if (retimer) fl[16+:16] = count[15:0];
      fl[66*8+:8] = tb_crc16(fl, 0, 66) >> 8;
      fl[67*8+:8] = tb_crc16(fl, 0, 66);
      for (int i = 0; i < 68; i++) unit_buf[m].push_back(fl[i*8+:8]);
    end
    if (retimer) note_credit_header(pay != 4'b1111, m);
  endfunction

  // Credits returned since the last header, and whether a NOP carried the full count
  function void note_credit_header(bit full_count, int m = 0);
    int step;
    if (MODULES > 1) begin
      step = rt_ret_m[m] - rt_hdr_m[m];
      if (step > rt_max_step) rt_max_step = step;
      if (step >= 8) begin
        rt_big_returns++;
        if (!full_count)
          tb_log::info(name, $sformatf("%0d credits returned on module %0d in a header without the full count", step, m));
      end
      rt_hdr_m[m] = rt_ret_m[m];
      if (full_count) rt_rep_m[m] = rt_ret_m[m];
      rt_hdr_count = 0;
      rt_reported = 0;
      for (int k = 0; k < MODULES; k++) begin
        rt_hdr_count += rt_hdr_m[k];
        if (rt_rep_m[k] < 0 || rt_reported < 0) rt_reported = -1;
        else rt_reported += rt_rep_m[k];
      end
      return;
    end
    step = rt_returned - rt_hdr_count;
    if (step > rt_max_step) rt_max_step = step;
    if (step >= 8) begin
      rt_big_returns++;
      if (!full_count)
        tb_log::info(name, $sformatf("%0d credits returned in a header without the full count", step));
    end
    rt_hdr_count = rt_returned;
    if (full_count) rt_reported = rt_returned;
  endfunction

  // One unit of any kind into the gearbox; returns 0 when nothing is due
  function bit produce_unit(bit need_fill);
    bit [7:0] unacked;
    int       pick;
    bit       ack_req;
    unacked = next_seq - ack_ptr - 1;

    // In 68B with parity a group that would contain the block is a NOP group
    if (res.fmt == `LK_FMT_68B && tx_left_before_block() < `LK_68B_GROUP_BYTES && fault != 11) begin
      emit_nop();
      return 1;
    end

    if (replay_active) begin
      if (replay_ptr == next_seq) begin
        replay_active = 0;
        post_nop = 1;
      end else if ((replay_nop && fault != 1) || (rb_sep[replay_ptr] && !sep_done)) begin
        replay_nop = 0;
        sep_done = 1;
        emit_nop();
        return 1;
      end else begin
        if (MODULES > 1) push_wide_unit(replay_ptr);
        else if (res.fmt == `LK_FMT_68B) push_group(rb_lanes[replay_ptr][0], rb_kinds[replay_ptr][0], rb_lstacks[replay_ptr][0], replay_ptr);
        else push_flit(make_flit(0, rb_stack[replay_ptr], explicit_next, replay_ptr, rb_data[replay_ptr][0]));
        explicit_next = !explicit_next;
        prev_slot = rb_stack[replay_ptr];
        if (MODULES > 1) prev_slot = wide_last_stack(replay_ptr);
        replay_ptr++;
        sep_done = 0;
        return 1;
      end
    end
    if (post_nop) begin
      post_nop = 0;
      emit_nop();
      return 1;
    end

    // A NOP between payload units whose ack is moved by bad_ack_skew
    if (bad_ack_nop) begin
      bad_ack_nop = 0;
      ack_skew = bad_ack_skew;
      bad_ack_edge = tb_log::cyc;
      bad_ack_value = 8'(expected - 1 + bad_ack_skew);
      emit_nop();
      return 1;
    end

    // Report a changed count in a NOP before new payload
    if (retimer && (credit_nop_first || rt_reported < 0) && rt_changed()) begin
      emit_nop();
      return 1;
    end
    if (retimer && rt_full_due()) begin
      emit_nop();
      return 1;
    end

    // New payload by the slot rules of the mode
    pick = -1;
    if (unacked < ((fault == 2) ? 70 : 64)) begin
      if (MODULES > 1) begin
        pick = pick_wide_unit();
        if (pick >= 0) return 1;
      end else pick = pick_stack();
    end
    if (pick >= 0 && res.fmt == `LK_FMT_68B) begin
      beat_t    lanes;
      bit [3:0] pay;
      take_lanes(pick, lanes, pay);
      rb_lanes[next_seq][0] = lanes;
      rb_kinds[next_seq][0] = pay;
      rb_lstacks[next_seq][0] = pick ? pay : 4'b0000;
      rb_stack[next_seq] = pick;
      rb_sep[next_seq] = nops_since;
      push_group(lanes, pay, pick ? pay : 4'b0000, next_seq);
      next_seq++;
      prev_slot = pick;
      nops_since = 0;
      return 1;
    end
    if (pick >= 0) begin
      beat_t body;
      body = txq[pick].pop_front();
      rb_data[next_seq][0] = body;
      rb_stack[next_seq] = pick;
      rb_sep[next_seq] = nops_since;
      push_flit(make_flit(0, pick, explicit_next || fault == 5, next_seq, body));
      explicit_next = !explicit_next;
      next_seq++;
      prev_slot = pick;
      nops_since = 0;
      rr = 1 - pick;
      return 1;
    end
    ack_req = (8'(expected - 1) != last_done_ack) || nak_pending || ack_force;
    // A retimer reports returned credits even when it has nothing else to send
    if (retimer && !credit_nop_first && rt_changed()) begin
      if (MODULES == 1) rt_reported = rt_returned;
      ack_req = 1;
    end
    if (pick == -2 || ack_req || need_fill) begin
      emit_nop();
      return 1;
    end

    // In 68B with parity the stream does not rest within two groups of a block
    if (res.fmt == `LK_FMT_68B && tx_left_before_block() < 2 * `LK_68B_GROUP_BYTES && fault != 11) begin
      emit_nop();
      return 1;
    end
    return 0;
  endfunction

  function void emit_nop();
    if (MODULES > 1) begin
      // A unit of NOPs: every header carries the one ack of the unit
      ack_hold = next_ack();
      ack_hold_en = 1;
      for (int m = 0; m < MODULES; m++) begin
        if (res.fmt == `LK_FMT_68B) add_group(m, '0, 4'b0000, 4'b0000, next_seq, ack_hold);
        else add_flit(m, make_flit(1, 0, 0, 0, '0, m));
      end
      ack_hold_en = 0;
      gb_push_unit(1'b1, ack_hold, nak_pending);
    end else if (res.fmt == `LK_FMT_68B) push_group('0, 4'b0000, 4'b0000, next_seq);
    else push_flit(make_flit(1, 0, 0, 0, '0));
    prev_slot = -1;
    nops_since = 1;
  endfunction

  // Stack for the next slot by the slot rules of the mode: -1 nothing to send, -2 held by a rule
  function int pick_stack();
    bit [1:0] has;
    int       pick;
    pick = -1;
    for (int s = 0; s < 2; s++)
      has[s] = ((res.fmt == `LK_FMT_68B) ? txl[s].size() != 0 : txq[s].size() != 0) &&
               st_sts[s] == `LK_ST_ACTIVE && res.stack_en[s];
    case (res.mux)
      `LK_MUX_SINGLE: pick = has[0] ? 0 : (has[1] ? 1 : -1);
      `LK_MUX_STATIC: begin
        if (has[0] && prev_slot != 0 && (!has[1] || rr == 0 || prev_slot == 1)) pick = 0;
        else if (has[1] && prev_slot != 1) pick = 1;
        else if (has != 0) pick = -2;
      end
      default: begin
        bit [1:0] ok;
        for (int s = 0; s < 2; s++) ok[s] = has[s] && !(prev_slot == s && res.stack_en == 2'b11 && partner_word[`LK_CAP_LIMIT0 + s]);
        if (ok == 2'b11) pick = rr;
        else if (ok[0]) pick = 0;
        else if (ok[1]) pick = 1;
        else if (has != 0) pick = -2;
      end
    endcase
    return pick;
  endfunction

  // Up to four waiting 68B lanes of a stack
  function void take_lanes(int stack_id, output beat_t lanes, output bit [3:0] pay);
    lanes = '0;
    pay = '0;
    for (int l = 0; l < 4 && txl[stack_id].size() != 0; l++) begin
      beat_t lane;
      lane = txl[stack_id].pop_front();
      lanes[l*512+:512] = lane[511:0];
      pay[l] = 1'b1;
    end
  endfunction

  // New two-module unit: each module slot picked in slot order. Returns the first pick, or -1 or
  // -2 with nothing taken when no slot gets payload.
  function int pick_wide_unit();
    int       picks[MODULES];
    int       save_prev;
    int       save_rr;
    int       first;
    bit       any;
    bit [7:0] seq;
    save_prev = prev_slot;
    save_rr = rr;
    any = 0;
    first = -1;
    seq = next_seq;
    for (int m = 0; m < MODULES; m++) begin
      picks[m] = pick_stack();
      if (picks[m] == -2 && first == -1) first = -2;
      rb_slot_pay[seq][m] = 0;
      rb_slot_stack[seq][m] = 0;
      rb_kinds[seq][m] = 4'b0000;
      rb_lstacks[seq][m] = 4'b0000;
      rb_lanes[seq][m] = '0;
      rb_data[seq][m] = '0;
      if (picks[m] < 0) begin
        prev_slot = -1;
        continue;
      end
      any = 1;
      rb_slot_pay[seq][m] = 1;
      rb_slot_stack[seq][m] = picks[m];
      if (res.fmt == `LK_FMT_68B) begin
        beat_t    lanes;
        bit [3:0] pay;
        take_lanes(picks[m], lanes, pay);
        rb_lanes[seq][m] = lanes;
        rb_kinds[seq][m] = pay;
        rb_lstacks[seq][m] = picks[m] ? pay : 4'b0000;
        prev_slot = pay[3] ? picks[m] : -1;
      end else begin
        rb_data[seq][m] = txq[picks[m]].pop_front();
        prev_slot = picks[m];
        rr = 1 - picks[m];
      end
    end
    if (!any) begin
      prev_slot = save_prev;
      rr = save_rr;
      return first;
    end
    rb_sep[seq] = nops_since;
    push_wide_unit(seq);
    next_seq++;
    nops_since = 0;
    return 0;
  endfunction

  // Stack of the last slot of a stored two-module unit, or -1 when that slot ends in a NOP
  function int wide_last_stack(bit [7:0] seq);
    if (res.fmt == `LK_FMT_68B) return rb_kinds[seq][MODULES-1][3] ? rb_slot_stack[seq][MODULES-1] : -1;
    return rb_slot_pay[seq][MODULES-1] ? rb_slot_stack[seq][MODULES-1] : -1;
  endfunction

  // A numbered two-module unit from the replay buffer: module 0 carries the number and module 1
  // the ack in the 256B formats, and every group carries both in 68B
  function void push_wide_unit(bit [7:0] seq);
    ack_hold = next_ack();
    ack_hold_en = 1;
    for (int m = 0; m < MODULES; m++) begin
      if (res.fmt == `LK_FMT_68B) add_group(m, rb_lanes[seq][m], rb_kinds[seq][m], rb_lstacks[seq][m], seq, ack_hold);
      else if (rb_slot_pay[seq][m]) add_flit(m, make_flit(0, rb_slot_stack[seq][m], m == 0, seq, rb_data[seq][m], m));
      else add_flit(m, make_flit(1, 0, m == 0, seq, '0, m));
    end
    ack_hold_en = 0;
    gb_push_unit(1'b1, ack_hold, nak_pending);
  endfunction

  // Choose the next transmit beat
  function void tx_step();
    bit [7:0] unacked;
    unacked = next_seq - ack_ptr - 1;
    if (!tx_may_send()) return;

    // Timer and count
    if (unacked > 0) begin
      timer++;
      if (timer >= replay_threshold) start_replay(8'(ack_ptr + 1));
    end
    if (ob_valid) return;

    if (need_replay_all) begin
      need_replay_all = 0;
      rcount = 0;
      if (unacked > 0) begin
        start_replay(8'(ack_ptr + 1));
        rcount = 0;
      end
    end

    // Fill the gearbox to one beat, completing any unit that is partly sent
    while (gb[0].size() < 256) begin
      if (!produce_unit(gb[0].size() != 0)) break;
    end
    if (gb[0].size() >= 256) begin
      for (int m = 0; m < MODULES; m++)
        for (int i = 0; i < 256; i++) ob_data[m*SLOT_BITS+i*8+:8] = gb[m].pop_front();
      ob_valid = 1;
    end
  endfunction

  // Acks of units whose last byte has left
  function void beat_done();
    gb_taken += 256;
    while (unit_end.size() != 0 && unit_end[0] <= gb_taken) begin
      bit [8:0] a;
      bit       nk;
      void'(unit_end.pop_front());
      a = unit_ack.pop_front();
      nk = unit_nak.pop_front();
      if (a[8]) begin
        last_done_ack = a[7:0];
        if (nk) begin
          nak_pending = 0;
          naks_sent++;
        end
        ack_force = 0;
      end
    end
  endfunction

  function void gearbox_clear();
    for (int m = 0; m < MODULES; m++) begin
      gb[m].delete();
      unit_buf[m].delete();
      tx_par_acc[m] = '0;
      rx_bytes[m].delete();
      rx_par_acc[m] = '0;
    end
    unit_end.delete();
    unit_ack.delete();
    unit_nak.delete();
    gb_pushed = 0;
    gb_taken = 0;
    tx_data_count = 0;
    rx_data_count = 0;
    rx_par_left = 0;
  endfunction

  task automatic drive();
    bit tick;
    if (in.rst) begin
      reset_all();
      drive_outputs();
      return;
    end
    tick = (tick_in != tick_prev);
    tick_prev = tick_in;

    // Beat and message handshakes of the last edge
    if (raw_taken) begin
      ob_valid = 0;
      if (res.fmt != `LK_FMT_RAW) beat_done();
    end
    if (sb_taken) begin
      sb_valid = 0;
      // The DP applies its result once the finalize message has left
      if (apply_on_fin && sb_msg[`LK_SB_OPC] == `LK_OPC_FIN_CAP) begin
        apply_on_fin = 0;
        apply(pending_res);
      end
      case (sb_class)
        0: void'(q_lm.pop_front());
        1: void'(q_stall.pop_front());
        default: void'(q_cap.pop_front());
      endcase
      if (sb_class == 0) pm_message_left(sb_msg);
    end

    // Announce the end of reset and every RESET entry ahead of the next capability message
    if (restart_due || (raw_sts == `LK_ST_RESET && prev_raw != `LK_ST_RESET)) begin
      repeat (2) q_cap.push_back(sb_encode(`LK_OPC_CAP_RESTART, 0, 56'b0));
      restart_due = 0;
    end

    // Raw state changes
    if (raw_sts == `LK_ST_RESET && prev_raw != `LK_ST_RESET) begin
      cap_state = CAP_IDLE;
      cfg_valid = 0;
      linkerror = 0;
      rx_open = 0;
      tx_open = 0;
      req_sent = 0;
      rsp_sent = 0;
      rx_req = 0;
      for (int k = 0; k < 2; k++) pm_clear(k);
      lm_queue_flush();
      reset_retry();
    end
    if (!(raw_sts inside {`LK_ST_ACTIVE, `LK_ST_RETRAIN})) begin
      par_req_sent = 0;
      par_acked = 0;
      par_rx_acked = 0;
    end
    if (raw_sts == `LK_ST_RETRAIN && prev_raw != `LK_ST_RETRAIN) begin
      par_req_sent = 0;
      par_answered = 0;
      par_acked = 0;
      par_wait_ticks = 0;
      par_rx_acked = 0;
      par_on = par_enable && !(cfg_valid && res.fmt == `LK_FMT_RAW);
      if (par_held > 0) par_answer(par_held_code, par_held_tag);
      par_held = 0;
      if (!par_no_request) begin
        par_tag++;
        par_request();
        par_req_sent = 1;
        par_tx_n = code_n(par_code);
      end
    end
    if (raw_sts == `LK_ST_ACTIVE && prev_raw != `LK_ST_ACTIVE) begin
      if (cap_state == CAP_IDLE) cap_start();
      explicit_next = 1;
      prev_slot = -1;
      nops_since = 0;
      gearbox_clear();
      par_tx_on = par_acked;
      par_rx_on = par_rx_acked;
      par_rx_n = par_rx_n_next;
      if (next_seq != 8'(ack_ptr + 1)) need_replay_all = 1;
      // The retimer buffer is empty again, and its count restarts at zero behind a full-count NOP
      if (retimer) begin
        rt_fill = 0;
        rt_chunks = 0;
        rt_pending = 0;
        rt_returned = 0;
        rt_hdr_count = 0;
        rt_reported = -1;
        rt_counts_clear();
        for (int m = 0; m < MODULES; m++) rt_rep_m[m] = -1;
      end
    end
    if (raw_sts != `LK_ST_ACTIVE && prev_raw == `LK_ST_ACTIVE) begin
      ob_valid = 0;
      replay_active = 0;
      post_nop = 0;
      gearbox_clear();
      par_tx_on = 0;
      par_rx_on = 0;
    end
    prev_raw = raw_sts;

    if (tick && raw_sts == `LK_ST_ACTIVE) cap_tick();

    // Every power request waits at most 8192 ticks for its answer
    for (int k = 0; k < 2; k++) begin
      if (pm_req[k] != PM_SENT) continue;
      if (tick) pm_wait_ticks[k]++;
      if (pm_wait_ticks[k] >= 8192 && !linkerror) begin
        tb_log::note(name, $sformatf("stack %0d: no answer to LM_REQ(%s) in %0d ticks, LinkError", k,
                                     state_name(pm_target[k]), pm_wait_ticks[k]));
        linkerror = 1;
      end
    end
    pm_nak_now = 0;
    // Resend an unanswered request every 2048 ticks and give up at 8192
    if (tick && raw_sts == `LK_ST_RETRAIN && par_req_sent && !par_answered) begin
      par_wait_ticks++;
      if (par_wait_ticks >= 8192) linkerror = 1;
      else if (par_wait_ticks % 2048 == 0) par_request();
    end
    mf_valid = 0;
    if (sb_rx_valid) sb_rx(sb_rx_data);
    stacks_step();
    if (rx_valid && raw_sts == `LK_ST_ACTIVE && cfg_valid) rx_beat(rx_data);

    // Retimer drain returns credits
    if (retimer && retrain_drain && raw_sts == `LK_ST_RETRAIN && (rt_exact() ? rt_chunks >= 16 : rt_fill > 0)) begin
      tb_log::info(name, $sformatf("retimer drains %0d credits in the retrain", rt_fill));
      rt_pending += rt_exact() ? rt_chunks / 16 : rt_fill;
      rt_chunks = rt_exact() ? rt_chunks % 16 : 0;
      rt_fill = rt_exact() ? (rt_chunks + 15) / 16 : 0;
    end
    if (retimer && (rt_exact() ? rt_chunks >= 16 : rt_fill > 0)) begin
      rt_drain++;
      if (rt_drain >= drain_period) begin
        rt_drain = 0;
        if (rt_exact()) begin
          rt_chunks -= 16;
          rt_fill = (rt_chunks + 15) / 16;
        end else rt_fill--;
        rt_pending++;
      end
    end
    if (retimer && rt_pending > 0 && rt_reported >= 0 &&
        (rt_pending >= credit_step || (rt_exact() ? rt_chunks < 16 : rt_fill == 0))) begin
      int step;
      step = rt_pending;
      if (credit_cap >= 0 && rt_returned + step > credit_cap) step = (credit_cap > rt_returned) ? credit_cap - rt_returned : 0;
      rt_returned += step;
      rt_pending -= step;

      // Spread the returned credits over the modules in turn
      for (int k = 0; k < step; k++) begin
        rt_ret_m[rt_next_mod]++;
        rt_next_mod = (rt_next_mod + 1) % MODULES;
      end
    end

    if (cfg_valid && res.fmt == `LK_FMT_RAW) begin
      int s;
      s = res.stack_en[0] ? 0 : 1;
      if (!ob_valid && tx_may_send() && txq[s].size() >= MODULES && st_sts[s] == `LK_ST_ACTIVE) begin
        for (int m = 0; m < MODULES; m++) ob_data[m*SLOT_BITS+:SLOT_BITS] = txq[s].pop_front();
        ob_valid = 1;
      end
    end else if (cfg_valid) tx_step();

    // Sideband transmit by class priority
    while (inject_q.size() != 0) q_lm.push_back(inject_q.pop_front());
    if (!sb_valid) begin
      if (q_lm.size() != 0) begin
        sb_msg = q_lm[0];
        sb_class = 0;
        sb_valid = 1;
      end else if (q_stall.size() != 0) begin
        sb_msg = q_stall[0];
        sb_class = 1;
        sb_valid = 1;
      end else if (q_cap.size() != 0) begin
        sb_msg = q_cap[0];
        sb_class = 2;
        sb_valid = 1;
      end
    end
    drive_outputs();
  endtask

  function bit [3:0] raw_request();
    if (!link_en) return `LK_REQ_NOP;
    if (linkerror) return `LK_REQ_NOP;
    if (raw_sts == `LK_ST_ACTIVE && (retrain_now || retrain_req || in.raw_phy_retrain_req === 1'b1)) begin
      retrain_now = 0;
      retrain_req = 0;
      return `LK_ST_RETRAIN;
    end
    if (raw_sts == `LK_ST_RETRAIN && par_req_sent && !par_answered) return `LK_REQ_NOP;
    if (raw_sts inside {`LK_ST_ACTIVE, `LK_ST_L1, `LK_ST_L2} && power_request() != `LK_REQ_NOP) return power_request();
    return `LK_ST_ACTIVE;
  endfunction

  // Raw power state while every enabled stack is in one and none is waking: L2 when all are in L2
  function bit [3:0] power_request();
    bit all_l2;
    if (!cfg_valid || stack_en() == 2'b00) return `LK_REQ_NOP;
    all_l2 = 1;
    for (int k = 0; k < 2; k++) begin
      if (!stack_en()[k]) continue;
      if (!(st_sts[k] inside {`LK_ST_L1, `LK_ST_L2}) || pm_waking(k)) return `LK_REQ_NOP;
      if (st_sts[k] != `LK_ST_L2) all_l2 = 0;
    end
    return all_l2 ? `LK_ST_L2 : `LK_ST_L1;
  endfunction

  // Own power request or answer that the sideband took
  function void pm_message_left(sbmsg_t msg);
    int       k;
    bit [3:0] state;
    k = msg[`LK_SB_STACK];
    state = msg[10:7];
    if (!(state inside {`LK_ST_L1, `LK_ST_L2})) return;
    if (msg[`LK_SB_OPC] == `LK_OPC_LM_REQ && pm_req[k] == PM_DRAIN && pm_target[k] == state) begin
      pm_req[k] = PM_SENT;
      pm_wait_ticks[k] = 0;
    end
    if (msg[`LK_SB_OPC] == `LK_OPC_LM_RSP && pm_rsp_state[k] == state && st_sts[k] inside {`LK_ST_ACTIVE, `LK_ST_RETRAIN})
      pm_enter(k, state);
  endfunction

  task automatic drive_outputs();
    out.raw_state_req = in.rst ? `LK_REQ_NOP : raw_request();
    out.raw_linkerror_req = linkerror;
    out.m_raw_valid = ob_valid;
    out.m_raw_data = ob_valid ? ob_data : '0;
    out.m_sb_valid = sb_valid;
    out.m_sb_data = sb_valid ? sb_msg : '0;
    for (int s = 0; s < 2; s++) begin
      out.s_flit_ready[s] = !in.rst && st_sts[s] == `LK_ST_ACTIVE && !pm_closed(s) && txq[s].size() < 8 &&
                            txl[s].size() < 28;
      out.m_flit_valid[s] = mf_valid[s];
      out.m_flit_data[s] = mf_valid[s] ? mf_data[s] : '0;
      out.m_flit_lane_valid[s] = mf_valid[s] ? mf_lanes[s] : '0;
      out.flit_state_sts[s] = st_sts[s];
      out.flit_rx_active_req[s] = rx_req[s] || rx_open[s];
      out.flit_pm_nak[s] = !in.rst && pm_nak_now[s];
      out.flit_fmt[s] = res.fmt;
      out.flit_mux[s] = res.mux;
    end
    out.prdata = '0;
    out.pready = 1'b1;
    out.pslverr = 1'b0;
    out.irq = 1'b0;
  endtask
endclass
