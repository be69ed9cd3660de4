// Sideband channel and message monitor

class tb_sb_rec;
  sbmsg_t msg;
  int     due;
endclass

class tb_sbchan;
  string             name;
  int                src_side;
  virtual tb_side_if src;
  virtual tb_side_if dst;

  // Knobs
  int                delay = 16;
  int                gap = 2;
  int                ready_pct = 100;
  int                corrupt_index = -1;   // message number to corrupt
  int                corrupt_indices[$];
  int                corrupted;
  int                corrupt_bit = 0;
  bit [5:0]          corrupt_opc;
  bit                corrupt_opc_en;
  bit [1:0]          lm_hold;              // keep link management messages of a stack back
  bit                hold_ready;           // hold the sender's m_sb_ready low
  sbmsg_t            inject_msg[int];      // message driven at an edge in place of the line

  // State
  tb_sb_rec          line[$];
  tb_sb_rec          sent_q[$];            // every message taken and not yet delivered, in send order
  bit                injected_now;
  int                passed_held;
  int                order_errors;
  int                cooldown;
  int                sent;
  bit                ready_now;
  int                last_due;

  // Message taken at the coming edge
  sbmsg_t            obs_msg;
  bit                obs_valid;

  function new(string name, int src_side, virtual tb_side_if src, virtual tb_side_if dst);
    this.name = name;
    this.src_side = src_side;
    this.src = src;
    this.dst = dst;
  endfunction

  task automatic drive();
    if (cooldown > 0) cooldown--;
    ready_now = (cooldown == 0) && ($urandom_range(99) < ready_pct) && !hold_ready;
    src.m_sb_ready = ready_now;
    dst.s_sb_valid = 1'b0;
    dst.s_sb_data = '0;
    injected_now = 1'b0;
    if (inject_msg.exists(tb_log::cyc)) begin
      dst.s_sb_valid = 1'b1;
      dst.s_sb_data = inject_msg[tb_log::cyc];
      inject_msg.delete(tb_log::cyc);
      injected_now = 1'b1;
      return;
    end

    // Deliver the oldest message that is due and not held. Messages of a held stack keep their
    // order and let the others pass.
    foreach (line[i]) begin
      if (line[i].due > tb_log::cyc) break;
      if (held(line[i].msg)) continue;
      dst.s_sb_valid = 1'b1;
      dst.s_sb_data = line[i].msg;
      line.delete(i);
      break;
    end
    check_order();
  endtask

  // Drop every message in flight when the link restarts
  function void restart();
    line.delete();
    sent_q.delete();
  endfunction

  // The message on the wire must be the oldest one sent and not delivered. Only the link
  // management messages of a stack that a test holds on purpose may be passed, and they keep
  // their own order. An injected message was never sent, so it is not checked.
  function void check_order();
    int first;
    if (dst.s_sb_valid !== 1'b1 || injected_now) return;
    first = -1;
    foreach (sent_q[i]) begin
      if (held(sent_q[i].msg)) continue;
      first = i;
      break;
    end
    if (first < 0) begin
      order_error($sformatf("message %h delivered, none is waiting", dst.s_sb_data));
      return;
    end
    if (sent_q[first].msg !== dst.s_sb_data) begin
      order_error($sformatf("message %h delivered ahead of %h, sent earlier", dst.s_sb_data, sent_q[first].msg));
      foreach (sent_q[i])
        if (sent_q[i].msg === dst.s_sb_data) begin
          sent_q.delete(i);
          break;
        end
      return;
    end
    if (first > 0) passed_held++;
    sent_q.delete(first);
  endfunction

  function void order_error(string what);
    order_errors++;
    tb_log::error($sformatf("%s order", name), what);
  endfunction

  function bit held(sbmsg_t msg);
    return (msg[`LK_SB_OPC] inside {`LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK}) && lm_hold[msg[`LK_SB_STACK]];
  endfunction

  function int held_count();
    int n;
    n = 0;
    foreach (line[i]) if (held(line[i].msg)) n++;
    return n;
  endfunction

  task automatic sample();
    tb_sb_rec rec;
    obs_valid = 1'b0;
    if (!(src.m_sb_valid === 1'b1 && ready_now)) return;
    rec = new();
    rec.msg = src.m_sb_data;
    obs_msg = rec.msg;
    obs_valid = 1'b1;
    if (sent == corrupt_index || (sent inside {corrupt_indices}) ||
        (corrupt_opc_en && rec.msg[`LK_SB_OPC] == corrupt_opc)) begin
      corrupted++;
      rec.msg[corrupt_bit] ^= 1'b1;
      corrupt_opc_en = 1'b0;
      tb_log::info(name, $sformatf("corrupt message %0d bit %0d", sent, corrupt_bit));
    end
    sent++;
    rec.due = tb_log::cyc + delay;
    if (rec.due <= last_due) rec.due = last_due + 1;
    last_due = rec.due;
    line.push_back(rec);
    sent_q.push_back(rec);
    cooldown = gap;
  endtask
endclass

// Class order of the messages that one adapter sends. Link management and parity messages go
// before stall messages, and stall messages before ADV_CAP, FIN_CAP and CAP_RESTART. A message of
// a higher class that was waiting when the adapter placed one of a lower class on m_sb_data fails
// the run. The check knows when a message starts waiting for the first PAR_REQ of a retrain (the
// retrain entry at the port) and for PAR_ACK and PAR_NAK (the PAR_REQ that they answer, or the
// retrain entry for a request held from before it). Link management and stall messages are
// checked only as the lower class.
localparam int SB_WAIT_MARGIN = 8;

class tb_sb_placed;
  int       edge_placed;
  int       msg_class;
  bit [5:0] opc;
endclass

class tb_sb_request;
  int       edge_seen;
  bit [7:0] num;
  bit       in_retrain;
  bit       optional;     // an answer to another request was still owed when it arrived
  bit       answered;
endclass

class tb_sb_order;
  string             name;
  virtual tb_side_if vif;
  tb_sbchan          chan;        // channel that takes this side's messages
  bit                enabled;

  tb_sb_placed       placed[$];
  tb_sb_request      requests[$];
  bit                prev_valid;
  bit                prev_taken;
  int                retrain_edge = -1;
  bit                request_placed;
  int                checked;
  int                errors;

  function new(string name, virtual tb_side_if vif, tb_sbchan chan);
    this.name = name;
    this.vif = vif;
    this.chan = chan;
  endfunction

  function int class_of(bit [5:0] opc);
    if (opc inside {`LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK, `LK_OPC_PAR_REQ, `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK})
      return 0;
    if (opc inside {`LK_OPC_ADV_STALL, `LK_OPC_FIN_STALL}) return 1;
    return 2;
  endfunction

  function void clear();
    placed.delete();
    requests.delete();
    prev_valid = 1'b0;
    prev_taken = 1'b0;
    retrain_edge = -1;
  endfunction

  // One cycle at the ports of the adapter, after the handshakes of this edge
  function void step();
    bit     valid;
    sbmsg_t rx;
    if (!enabled || vif.rst === 1'b1) begin
      clear();
      return;
    end

    // Retrain periods, and requests held from outside them
    if (vif.raw_state_sts == `LK_ST_RETRAIN && retrain_edge < 0) begin
      retrain_edge = tb_log::cyc;
      request_placed = 1'b0;
      foreach (requests[i]) if (requests[i].in_retrain) requests[i].answered = 1'b1;
    end
    if (vif.raw_state_sts != `LK_ST_RETRAIN) retrain_edge = -1;
    if (vif.raw_state_sts == `LK_ST_RESET) requests.delete();

    // Requests of the partner that oblige an answer
    rx = vif.s_sb_data;
    if (vif.s_sb_valid === 1'b1 && ^rx == 1'b0 && rx[`LK_SB_OPC] == `LK_OPC_PAR_REQ) begin
      tb_sb_request req;
      req = new();
      req.edge_seen = tb_log::cyc;
      req.num = rx[16:9];
      req.in_retrain = (vif.raw_state_sts == `LK_ST_RETRAIN);
      foreach (requests[i]) if (!requests[i].answered && requests[i].num != req.num) req.optional = 1'b1;
      requests.push_back(req);
    end

    // A message is placed when valid rises or follows a handshake
    valid = (vif.m_sb_valid === 1'b1);
    if (valid && (!prev_valid || prev_taken)) place(vif.m_sb_data);
    prev_valid = valid;
    prev_taken = valid && chan.ready_now;
  endfunction

  // Cycle from which an answer with this request number was owed, or -1
  function int answer_cause(bit [7:0] num);
    int cause;
    cause = -1;
    foreach (requests[i]) begin
      if (requests[i].answered || requests[i].num != num) continue;
      if (cause < 0 && !requests[i].optional) cause = (requests[i].edge_seen > retrain_edge) ? requests[i].edge_seen : retrain_edge;
      requests[i].answered = 1'b1;
    end
    return cause;
  endfunction

  function void place(sbmsg_t msg);
    tb_sb_placed p;
    int          cause;
    p = new();
    p.edge_placed = tb_log::cyc;
    p.opc = msg[`LK_SB_OPC];
    p.msg_class = class_of(p.opc);
    cause = -1;
    if (p.opc == `LK_OPC_PAR_REQ && retrain_edge >= 0 && !request_placed) begin
      cause = retrain_edge;
      request_placed = 1'b1;
    end
    if (p.opc inside {`LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK} && retrain_edge >= 0) cause = answer_cause(msg[16:9]);
    if (cause >= 0) begin
      checked++;
      foreach (placed[i]) begin
        if (placed[i].edge_placed < cause + SB_WAIT_MARGIN || placed[i].msg_class <= p.msg_class) continue;
        errors++;
        tb_log::error(name, $sformatf("%s placed on m_sb_data at edge %0d while %s, owed since edge %0d, waited until edge %0d",
                                      opc_name(placed[i].opc), placed[i].edge_placed, opc_name(p.opc), cause,
                                      p.edge_placed));
      end
    end
    placed.push_back(p);
    while (placed.size() > 256) void'(placed.pop_front());
  endfunction
endclass

// Message decoder for both directions, with the capability prediction
class tb_sbmon;
  capword_t  adv[2];
  bit [1:0]   adv_seen;
  int         adv_edge[2];
  capword_t  fin;
  bit         fin_seen;
  int         fin_side;
  capword_t  expect_word[2];
  bit [1:0]   expect_word_en;
  tb_link_cfg pred;
  int         stalls[2];
  int         last_stall_edge[2];
  int         msgs[2];
  int         par_req_seen[2];
  bit [1:0]   par_req;            // the side's latest PAR_REQ asks for parity
  bit [1:0]   par_asks;           // the same, kept through ACTIVE entry
  bit [1:0]   par_ack;
  bit [1:0]   par_nak;
  bit [1:0]   par_code[2];
  bit [7:0]   par_num[2];         // number of the last PAR_REQ
  bit [1:0]   par_num_known;      // a PAR_REQ was seen since the side's reset
  int         par_retrains[2];    // retrains begun since the side's last PAR_REQ
  bit [1:0]   num_check = 2'b11;  // sides whose request numbers are checked (not a scripted partner)
  bit [1:0]   ack_check = 2'b11;  // sides whose PAR_ACK must answer a request for parity
  int         par_stale_answers[2];
  int         par_ack_seen[2];
  int         par_nak_seen[2];
  int         lm_req[2];
  int         restarts[2];
  int         lm_rsp[2];
  int         bad_msgs;
  int         sb_delay;
  bit [1:0]   expect_bad;

  function new();
    pred = new();
  endfunction

  // Forget the exchange when the raw interface resets
  function void link_reset();
    adv_seen = '0;
    fin_seen = 1'b0;
    pred = new();
  endfunction

  // Restart the request numbers of a side in reset
  function void side_reset(int side);
    par_num_known[side] = 1'b0;
    par_retrains[side] = 0;
  endfunction

  // The first PAR_REQ of each side in a retrain is a new request
  function void retrain_entry();
    for (int s = 0; s < 2; s++) par_retrains[s]++;
  endfunction

  // Forget parity answers when the raw interface leaves Active
  function void leave_active();
    par_req = '0;
    par_ack = '0;
    par_nak = '0;
  endfunction

  function void observe(int side, sbmsg_t msg);
    bit [5:0]  opc;
    bit [55:0] payload;
    string     who;
    who = $sformatf("sbmon %s", side_name(side));
    opc = msg[`LK_SB_OPC];
    payload = msg[`LK_SB_PAYLOAD];
    msgs[side]++;
    tb_log::info(who, $sformatf("%s stack %0d payload %h", opc_name(opc), msg[`LK_SB_STACK], payload));
    if (^msg != 1'b0) begin
      bad_msgs++;
      if (!expect_bad[side]) tb_log::error(who, $sformatf("message %h has odd parity", msg));
      return;
    end
    if (!sb_opc_known(opc)) begin
      bad_msgs++;
      if (!expect_bad[side]) tb_log::error(who, $sformatf("unknown opcode in %h", msg));
      return;
    end
    case (opc)
      `LK_OPC_ADV_CAP: begin
        if (payload[55:25] != 0) tb_log::error(who, "ADV_CAP unused payload bits not zero");
        adv[side] = payload[24:0];
        adv_seen[side] = 1'b1;
        adv_edge[side] = tb_log::cyc;
        if (expect_word_en[side] && payload[24:0] != expect_word[side])
          tb_log::error(who, $sformatf("advertised %h, model expects %h", payload[24:0], expect_word[side]));
        // The UP answers only after the DP advertisement reached it
        if (!payload[`LK_CAP_STREAMING] && !payload[`LK_CAP_DP]) begin
          if (!adv_seen[1-side] || adv_edge[1-side] + sb_delay > tb_log::cyc)
            tb_log::error(who, "UP advertised before the DP advertisement arrived");
        end
        if (&adv_seen) begin
          pred = tb_capref::resolve(adv[0], adv[1]);
          tb_log::info("capref", $sformatf("predicted %s", pred.show()));
        end
      end
      `LK_OPC_FIN_CAP: begin
        if (payload[55:25] != 0) tb_log::error(who, "FIN_CAP unused payload bits not zero");
        fin = payload[24:0];
        fin_seen = 1'b1;
        fin_side = side;
        if (!(&adv_seen)) tb_log::error(who, "FIN_CAP before both advertisements");
        else if (adv[side][`LK_CAP_STREAMING]) tb_log::error(who, "FIN_CAP in streaming mode");
        else if (!adv[side][`LK_CAP_DP]) tb_log::error(who, "FIN_CAP from the UP");
        else if (pred.fail) tb_log::error(who, "FIN_CAP sent for an exchange that must fail");
        else if (fin[9:0] != tb_capref::fin_fields(pred))
          tb_log::error(who, $sformatf("FIN_CAP fields %h, model predicts %h", fin[9:0], tb_capref::fin_fields(pred)));
        else if (fin[`LK_CAP_MODULES] != adv[side][`LK_CAP_MODULES])
          tb_log::error(who, $sformatf("FIN_CAP module bit %0d, the common value is %0d", fin[`LK_CAP_MODULES],
                                       adv[side][`LK_CAP_MODULES]));
      end
      `LK_OPC_CAP_RESTART: begin
        if (payload != 0) tb_log::error(who, "CAP_RESTART payload not zero");
      end
      `LK_OPC_ADV_STALL, `LK_OPC_FIN_STALL: begin
        if (payload != 0) tb_log::error(who, "stall payload not zero");
        stalls[side]++;
        last_stall_edge[side] = tb_log::cyc;
      end
      `LK_OPC_LM_REQ: begin
        if (payload[55:4] != 0) tb_log::error(who, "LM_REQ unused payload bits not zero");
        lm_req[side]++;
      end
      `LK_OPC_LM_RSP: begin
        if (payload[55:4] != 0) tb_log::error(who, "LM_RSP unused payload bits not zero");
        lm_rsp[side]++;
      end
      `LK_OPC_PAR_REQ: begin
        if (payload[55:10] != 0) tb_log::error(who, "PAR_REQ unused payload bits not zero");
        if (msg[`LK_SB_STACK]) tb_log::error(who, "PAR_REQ with the stack bit set");
        // Answers to an earlier number no longer count
        if (!par_num_known[side] || payload[9:2] != par_num[side]) begin
          par_ack[1-side] = 1'b0;
          par_nak[1-side] = 1'b0;
        end
        check_request_number(side, payload[9:2]);
        par_req[side] = payload[1:0] != `LK_PAR_OFF;
        par_asks[side] = par_req[side];
        par_code[side] = payload[1:0];
        par_req_seen[side]++;
      end
      `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK: begin
        if (payload[55:10] != 0 || payload[1:0] != 0)
          tb_log::error(who, $sformatf("%s unused payload bits not zero", opc_name(opc)));

        // An answer counts only for the requester's latest request
        if (!par_num_known[1-side] || payload[9:2] != par_num[1-side]) par_stale_answers[side]++;
        else if (opc == `LK_OPC_PAR_ACK) begin
          par_ack[side] = 1'b1;
          if (!par_asks[1-side] && ack_check[side]) tb_log::error(who, "PAR_ACK to a request that asks for no parity");
        end else par_nak[side] = 1'b1;
        if (opc == `LK_OPC_PAR_ACK) par_ack_seen[side]++;
        else par_nak_seen[side]++;
      end
      default: ;
    endcase
  endfunction

  // Request number: 0 after reset, one more for each new request, the same for resends. A
  // retrain can take a number for a request that never leaves, so a new request may skip one
  // number for each retrain since the last PAR_REQ but its own.
  function void check_request_number(int side, bit [7:0] num);
    bit [7:0] step;
    string    who;
    who = $sformatf("sbmon %s", side_name(side));
    step = num - par_num[side];
    if (num_check[side]) begin
      if (!par_num_known[side]) begin
        if (num != 0 && num >= par_retrains[side])
          tb_log::error(who, $sformatf("PAR_REQ carries request number %0d, the first after reset with %0d retrains",
                                       num, par_retrains[side]));
      end else if (par_retrains[side] == 0) begin
        if (step != 0)
          tb_log::error(who, $sformatf("resent PAR_REQ carries request number %0d after %0d", num, par_num[side]));
      end else if (step == 0 || step > par_retrains[side])
        tb_log::error(who, $sformatf("new PAR_REQ carries request number %0d after %0d, with %0d retrains between", num,
                                     par_num[side], par_retrains[side]));
    end
    par_num[side] = num;
    par_num_known[side] = 1'b1;
    par_retrains[side] = 0;
  endfunction

  // Parity inserted by side on entering Active: its latest request asked for parity and was
  // acked by the other side
  function bit parity_on(int side);
    return par_req[side] && par_ack[1-side];
  endfunction

  // Block size factor N of the request that side sent; code 3 acts as N=4
  function int parity_n(int side);
    case (par_code[side])
      `LK_PAR_N1: return 1;
      `LK_PAR_N2: return 2;
      default:    return 4;
    endcase
  endfunction
endclass
