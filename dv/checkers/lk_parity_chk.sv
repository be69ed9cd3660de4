// Parity unit checker

module lk_parity_chk #(
    parameter int MODULES = 1
) (
    clk,
    rst,
    tick,
    raw_state_sts,
    raw_active,
    par_usable,
    par_n,
    par_tx_valid,
    par_tx_ready,
    par_tx_opc,
    par_tx_req_n,
    par_tx_tag,
    rx_par_req,
    rx_par_ack,
    rx_par_nak,
    rx_par_n,
    rx_par_tag,
    rx_cap_restart,
    answer_pend,
    answer_decide,
    par_done,
    par_timeout,
    par_tx_en,
    par_rx_en,
    par_rx_n,
    rx_par_beat_valid,
    rx_par_beat,
    rx_par_block,
    rx_par_block_chunk,
    ce_parity
);
  `include "lk_defs.vh"

  // The receive check logs three cycles after the block's beat
  localparam int LOG_DELAY = 3;
  localparam int ACC_W = `LK_BEAT_BYTES;
  localparam int BYTE_W = 8;

  input logic clk;
  input logic rst;
  input logic tick;
  input logic [`LK_STATE_W-1:0] raw_state_sts;
  input logic raw_active;
  input logic par_usable;
  input logic [`LK_PAR_N_W-1:0] par_n;
  input logic par_tx_valid;
  input logic par_tx_ready;
  input logic [`LK_OPC_W-1:0] par_tx_opc;
  input logic [`LK_PAR_N_W-1:0] par_tx_req_n;
  input logic [`LK_PAR_TAG_W-1:0] par_tx_tag;
  input logic rx_par_req;
  input logic rx_par_ack;
  input logic rx_par_nak;
  input logic [`LK_PAR_N_W-1:0] rx_par_n;
  input logic [`LK_PAR_TAG_W-1:0] rx_par_tag;
  input logic rx_cap_restart;
  input logic answer_pend;
  input logic answer_decide;
  input logic par_done;
  input logic par_timeout;
  input logic par_tx_en;
  input logic par_rx_en;
  input logic [`LK_PAR_N_W-1:0] par_rx_n;
  input logic rx_par_beat_valid;
  input logic [`LK_DATA_W*MODULES-1:0] rx_par_beat;
  input logic rx_par_block;
  input logic [`LK_PHASE_W-1:0] rx_par_block_chunk;
  input logic [MODULES-1:0] ce_parity;

  // Own requests per retrain: the first and three resends
  localparam int REQUESTS_MAX = 4;

  logic retrain;
  logic active;
  logic in_reset;
  logic retrain_entry;
  logic was_retrain_q;
  logic tx_stuck_q;
  logic req_fresh;
  logic answer_taken;
  logic unanswered_q;
  logic req_sent_q;
  logic req_taken;
  logic [2:0] req_loads_q;
  logic [1:0] timeouts_q;
  logic [7:0] answers_owed_q;
  logic [`LK_TICK_CNT_W-1:0] wait_ticks_q;
  logic timeout_tick;
  logic chunk_aligned;
  logic stale_answer;
  logic answered_q;

  assign retrain = raw_state_sts == `LK_ST_RETRAIN;
  assign active = raw_state_sts == `LK_ST_ACTIVE;
  assign in_reset = raw_state_sts == `LK_ST_RESET;
  assign retrain_entry = retrain && !was_retrain_q;
  assign req_fresh = par_tx_valid && !tx_stuck_q && (par_tx_opc == `LK_OPC_PAR_REQ);
  assign answer_taken = par_tx_valid && par_tx_ready && (par_tx_opc != `LK_OPC_PAR_REQ);
  assign req_taken = par_tx_valid && par_tx_ready && (par_tx_opc == `LK_OPC_PAR_REQ);
  assign timeout_tick = retrain && !par_done && tick && (wait_ticks_q == `LK_TIMEOUT_TICKS - 1'b1);

  // Block start is a multiple of 4N chunks
  always_comb begin
    case (par_rx_n)
      `LK_PAR_N1: chunk_aligned = rx_par_block_chunk[1:0] == 2'd0;
      `LK_PAR_N2: chunk_aligned = rx_par_block_chunk[2:0] == 3'd0;
      default: chunk_aligned = rx_par_block_chunk == '0;
    endcase
  end

  // Count requests and timeouts per retrain, answers owed and ticks waited
  always_ff @(posedge clk) begin
    if (rst) begin
      was_retrain_q  <= 1'b0;
      tx_stuck_q     <= 1'b0;
      unanswered_q   <= 1'b0;
      req_sent_q     <= 1'b0;
      req_loads_q    <= '0;
      timeouts_q     <= '0;
      answers_owed_q <= '0;
      wait_ticks_q   <= '0;
    end else begin
      was_retrain_q <= retrain;
      tx_stuck_q    <= par_tx_valid && !par_tx_ready;
      unanswered_q  <= rx_par_req || (unanswered_q && !answer_taken);
      req_sent_q    <= retrain && (req_sent_q || req_taken);

      if (!retrain) req_loads_q <= '0;
      else if (req_fresh && (req_loads_q != '1)) req_loads_q <= req_loads_q + 1'b1;

      if (!retrain) timeouts_q <= '0;
      else if (par_timeout && (timeouts_q != '1)) timeouts_q <= timeouts_q + 1'b1;

      if (rx_par_req && !answer_taken && (answers_owed_q != '1))
        answers_owed_q <= answers_owed_q + 1'b1;
      else if (answer_taken && !rx_par_req && (answers_owed_q != '0))
        answers_owed_q <= answers_owed_q - 1'b1;

      if (par_done) wait_ticks_q <= '0;
      else if (tick && (wait_ticks_q != '1)) wait_ticks_q <= wait_ticks_q + 1'b1;
    end
  end

  // Follow the request numbers: every retrain takes the next number in its first cycle, the
  // first after reset being 0, and every copy of that request carries it. A copy of an
  // earlier retrain's request that waited at the port counts for nothing. The enable and N
  // code are sampled in the same cycle, and the request asks for no parity with code 3 when
  // the sampled enable is clear.
  logic issued_q;
  logic req_due;
  logic [`LK_PAR_TAG_W-1:0] cur_tag_q;
  logic cur_sent_q;
  logic answer_counts;
  logic on_q;
  logic [`LK_PAR_N_W-1:0] code_q;
  logic usable_sampled;
  logic [`LK_PAR_N_W-1:0] req_code;

  assign req_due = retrain && !issued_q;
  assign usable_sampled = issued_q ? on_q : par_usable;
  assign req_code = on_q ? code_q : `LK_PAR_OFF;
  assign answer_counts = retrain && cur_sent_q && (rx_par_ack || rx_par_nak) &&
      (rx_par_tag == cur_tag_q);
  assign stale_answer = (rx_par_ack || rx_par_nak) && !answer_counts;

  always_ff @(posedge clk) begin
    if (rst) begin
      issued_q   <= 1'b0;
      on_q       <= 1'b0;
      code_q     <= `LK_PAR_N1;
      cur_tag_q  <= '1;
      cur_sent_q <= 1'b0;
      answered_q <= 1'b0;
    end else begin
      issued_q <= retrain;
      if (req_due) begin
        cur_tag_q <= cur_tag_q + 1'b1;
        on_q      <= par_usable;
        code_q    <= (par_n == `LK_PAR_OFF) ? `LK_PAR_N4 : par_n;
      end
      cur_sent_q <= retrain && !req_due && (cur_sent_q || (req_taken && (par_tx_tag == cur_tag_q)));
      answered_q <= retrain && (answered_q || (answer_counts && !par_done));
    end
  end

  a_req_tag :
  assert property (@(posedge clk) disable iff (rst)
      (req_fresh && retrain && issued_q) |-> (par_tx_tag == cur_tag_q));

  a_req_code_sampled :
  assert property (@(posedge clk) disable iff (rst)
      (req_fresh && retrain && issued_q) |-> (par_tx_req_n == req_code));

  // An answer without the number of a sent request of this retrain changes nothing
  a_stale_dropped :
  assert property (@(posedge clk) disable iff (rst)
      (retrain && !par_done && stale_answer) |=> (!par_done && !$rose(
      par_tx_en
  )));

  a_tx_en_tag :
  assert property (@(posedge clk) disable iff (rst) $rose(par_tx_en) |-> $past(answer_counts));

  // An answered request never times out
  a_answered_no_timeout :
  assert property (@(posedge clk) disable iff (rst) answered_q |-> !par_timeout);

  // Sideband handshake
  a_tx_hold :
  assert property (@(posedge clk) disable iff (rst)
      (par_tx_valid && !par_tx_ready) |=> (par_tx_valid && $stable(
      par_tx_opc
  ) && $stable(
      par_tx_req_n
  ) && $stable(
      par_tx_tag
  )));

  a_tx_opc :
  assert property (@(posedge clk) disable iff (rst)
      par_tx_valid |-> ((par_tx_opc == `LK_OPC_PAR_REQ) || (par_tx_opc == `LK_OPC_PAR_ACK) ||
                        (par_tx_opc == `LK_OPC_PAR_NAK)));

  a_answer_zero_payload :
  assert property (@(posedge clk) disable iff (rst)
      (par_tx_valid && (par_tx_opc != `LK_OPC_PAR_REQ)) |-> (par_tx_req_n == '0));


  // Requests start in Retrain, at most four per retrain
  a_req_in_retrain :
  assert property (@(posedge clk) disable iff (rst) req_fresh |-> $past(retrain));

  a_req_count :
  assert property (@(posedge clk) disable iff (rst) req_loads_q <= 3'(REQUESTS_MAX));

  // No answer without a request
  a_answer_owed :
  assert property (@(posedge clk) disable iff (rst) answer_taken |-> (answers_owed_q != '0));

  // Every answer follows a request that came after the previous answer
  a_answer_fresh :
  assert property (@(posedge clk) disable iff (rst) answer_taken |-> unanswered_q);

  // par_done is low only in Retrain, from its start until the answer
  a_done_in_retrain :
  assert property (@(posedge clk) disable iff (rst) !par_done |-> $past(retrain));

  // Every retrain sends a request, whatever the enable
  a_done_falls :
  assert property (@(posedge clk) disable iff (rst) retrain_entry |=> !par_done);

  a_done_rises :
  assert property (@(posedge clk) disable iff (rst) $rose(
      par_done
  ) |-> $past(
      rx_par_ack || rx_par_nak || !retrain
  ));

  // Timeout 8192 ticks after the request, once, and par_done stays low after it
  a_timeout_when :
  assert property (@(posedge clk) disable iff (rst) par_timeout |-> $past(timeout_tick));

  a_timeout_fires :
  assert property (@(posedge clk) disable iff (rst)
      (timeout_tick && (timeouts_q == '0) && !par_timeout && !rx_par_ack && !rx_par_nak) |=>
      par_timeout);

  a_timeout_once :
  assert property (@(posedge clk) disable iff (rst) timeouts_q <= 2'd1);

  a_timeout_holds :
  assert property (@(posedge clk) disable iff (rst) (retrain && (timeouts_q != '0)) |-> !par_done);

  // Negotiated states set only by a handshake in Retrain
  a_tx_en_set :
  assert property (@(posedge clk) disable iff (rst) $rose(
      par_tx_en
  ) |-> $past(
      rx_par_ack && !par_done && retrain
  ));

  a_tx_en_after_send :
  assert property (@(posedge clk) disable iff (rst) $rose(par_tx_en) |-> $past(req_sent_q));

  a_tx_en_asked :
  assert property (@(posedge clk) disable iff (rst) $rose(par_tx_en) |-> on_q);

  // par_tx_en rises only on a counted PAR_ACK to a sent copy that asked for parity. A copy of
  // an earlier request that waited at the port through 256 retrains carries the current
  // number again, which the specification allows, and the retrain in which it left is skipped.
  logic copy_cur_q;
  logic copy_cur;
  logic asked_q;
  logic wrap_q;

  assign copy_cur = req_fresh || copy_cur_q;

  always_ff @(posedge clk) begin
    if (rst || !retrain || req_due) begin
      copy_cur_q <= 1'b0;
      asked_q    <= 1'b0;
      wrap_q     <= 1'b0;
    end else begin
      if (req_fresh) copy_cur_q <= 1'b1;
      else if (par_tx_valid && par_tx_ready) copy_cur_q <= 1'b0;
      if (req_taken && copy_cur) asked_q <= par_tx_req_n != `LK_PAR_OFF;
      if (req_taken && !copy_cur && (par_tx_tag == cur_tag_q)) wrap_q <= 1'b1;
    end
  end

  a_tx_en_ack_asked :
  assert property (@(posedge clk) disable iff (rst) ($rose(
      par_tx_en
  ) && !$past(
      wrap_q
  )) |-> $past(
      answer_counts && rx_par_ack && asked_q
  ));

  // The receive state follows the latest answer, which is decided only in Retrain: it rises
  // on a request that asks for parity while the sampled enable is set, and it falls in
  // Retrain only on one that asks for none or while the sampled enable is clear. A request
  // held from outside Retrain is answered in the first Retrain cycle.
  a_rx_en_set :
  assert property (@(posedge clk) disable iff (rst) $rose(
      par_rx_en
  ) |-> $past(
      retrain && usable_sampled && ((rx_par_req && (rx_par_n != `LK_PAR_OFF)) || retrain_entry)
  ));

  // Decide answers as the specification does and check that the receive state is the latest
  // one. A request is taken when no answer of this unit waits (answer_pend is the only
  // internal signal used). One taken outside Retrain and Reset is held, the last one wins, and
  // it is answered in the first Retrain cycle unless a request arrives in that cycle too. A
  // cycle in Reset or a CAP_RESTART drops the held request.
  logic answer_waiting;
  logic take_now;
  logic held_q;
  logic [`LK_PAR_N_W-1:0] held_n_q;
  logic decide;
  logic [`LK_PAR_N_W-1:0] decide_n;
  logic decide_ack;

  assign answer_waiting = answer_pend ||
      (par_tx_valid && (par_tx_opc != `LK_OPC_PAR_REQ) && !par_tx_ready);
  assign take_now = rx_par_req && retrain && !answer_waiting;
  assign decide = take_now || (retrain && held_q);
  assign decide_n = take_now ? rx_par_n : held_n_q;
  assign decide_ack = usable_sampled && (decide_n != `LK_PAR_OFF);

  always_ff @(posedge clk) begin
    if (rst) begin
      held_q   <= 1'b0;
      held_n_q <= `LK_PAR_N1;
    end else if (rx_par_req && !retrain && !in_reset && !answer_waiting) begin
      held_q   <= 1'b1;
      held_n_q <= rx_par_n;
    end else if (retrain || in_reset || rx_cap_restart) begin
      held_q <= 1'b0;
    end
  end

  a_rx_follows_answer :
  assert property (@(posedge clk) disable iff (rst) decide |=> (par_rx_en == $past(decide_ack)));

  a_rx_n_follows_answer :
  assert property (@(posedge clk) disable iff (rst) (decide && decide_ack) |=> (par_rx_n == $past(
      decide_n
  )));

  a_rx_stable_in_retrain :
  assert property (@(posedge clk) disable iff (rst)
      (retrain && !retrain_entry && !decide) |=> $stable(
      par_rx_en
  ));

  // A partner reset voids every request received before it: after reset, a cycle in Reset or
  // a CAP_RESTART, and until the next PAR_REQ, no answer is decided (answer_decide is the
  // second internal signal used), and in Retrain the receive state only clears on entry
  logic void_q;

  always_ff @(posedge clk) begin
    if (rst) void_q <= 1'b1;
    else void_q <= in_reset || rx_cap_restart || (void_q && !rx_par_req);
  end

  a_void_no_decide :
  assert property (@(posedge clk) disable iff (rst) (void_q && !rx_par_req) |-> !answer_decide);

  a_void_rx_clear :
  assert property (@(posedge clk) disable iff (rst)
      (void_q && !rx_par_req && retrain) |=>
      (par_rx_en == ($past(
      retrain_entry
  ) ? 1'b0 : $past(
      par_rx_en
  ))));

  a_rx_n_active :
  assert property (@(posedge clk) disable iff (rst) (active && $past(
      active
  )) |-> $stable(
      par_rx_n
  ));

  // Negotiated states clear on Retrain entry and outside Active and Retrain
  a_clear_outside :
  assert property (@(posedge clk) disable iff (rst)
      (!active && !retrain) |=> (!par_tx_en && !par_rx_en));

  a_clear_entry_tx :
  assert property (@(posedge clk) disable iff (rst) retrain_entry |=> !par_tx_en);

  a_clear_entry_rx :
  assert property (@(posedge clk) disable iff (rst) (retrain_entry && !decide) |=> !par_rx_en);

  // Receive beats follow the gearbox contract. A beat reported now was taken
  // in the previous cycle, whose raw status is the registered one here.
  a_beat_enabled :
  assert property (@(posedge clk) disable iff (rst) rx_par_beat_valid |-> (par_rx_en && active));

  a_block_aligned :
  assert property (@(posedge clk) disable iff (rst)
      (rx_par_beat_valid && rx_par_block) |-> chunk_aligned);

  a_log_after_block :
  assert property (@(posedge clk) disable iff (rst) |ce_parity |-> $past(
      rx_par_beat_valid && rx_par_block, LOG_DELAY
  ));

  // Receive check against the specification's parity of the received stream
  // Bit 0 of block byte k is the XOR of every data bit at a block offset congruent to k
  // modulo 64N, and bits 7 to 1 are zero. The model takes a beat one cycle after the unit
  // sees it, with the registered raw status of that cycle, as the unit's own accumulator does.
  // Each module's blocks cover that module's bytes only, at the common block position.
  logic beat_valid_q;
  logic beat_block_q;
  logic [`LK_PHASE_W-1:0] beat_chunk_q;
  int block_bytes;
  int block_first;
  int block_last;

  always_ff @(posedge clk) begin
    beat_valid_q <= !rst && rx_par_beat_valid;
    beat_block_q <= rx_par_block;
    beat_chunk_q <= rx_par_block_chunk;
  end

  always_comb begin
    block_bytes = 64 * ((par_rx_n == `LK_PAR_N1) ? 1 : ((par_rx_n == `LK_PAR_N2) ? 2 : 4));
    block_first = beat_block_q ? int'(beat_chunk_q) * `LK_CHUNK_BYTES : ACC_W;
    block_last  = beat_block_q ? block_first + block_bytes : ACC_W;
  end

  for (genvar m = 0; m < MODULES; m++) begin : g_module
    logic [`LK_DATA_W-1:0] beat_q;
    logic [ACC_W-1:0] model_acc_q;
    logic [ACC_W-1:0] model_before;
    logic [ACC_W-1:0] model_after;
    logic block_mismatch;
    logic block_mismatch_q;
    logic block_mismatch_qq;

    always_ff @(posedge clk) begin
      if (rx_par_beat_valid) beat_q <= rx_par_beat[m*`LK_DATA_W+:`LK_DATA_W];
    end

    always_comb begin
      model_before = model_acc_q;
      model_after = '0;
      block_mismatch = 1'b0;
      for (int b = 0; b < ACC_W; b++) begin
        if (b < block_first) model_before[b%block_bytes] ^= ^beat_q[b*BYTE_W+:BYTE_W];
        if (b >= block_last) model_after[b%block_bytes] ^= ^beat_q[b*BYTE_W+:BYTE_W];
      end
      for (int b = 0; b < ACC_W; b++) begin
        if ((b >= block_first) && (b < block_last) &&
            (beat_q[b*BYTE_W+:BYTE_W] != {7'd0, model_before[b%block_bytes]}))
          block_mismatch = 1'b1;
      end
      block_mismatch = block_mismatch && beat_valid_q && beat_block_q;
    end

    always_ff @(posedge clk) begin
      if (rst || !raw_active) model_acc_q <= '0;
      else if (beat_valid_q) model_acc_q <= beat_block_q ? model_after : model_before;
      block_mismatch_q  <= !rst && block_mismatch;
      block_mismatch_qq <= !rst && block_mismatch_q;
    end

    a_rx_log_exact :
    assert property (@(posedge clk) disable iff (rst) ce_parity[m] == block_mismatch_qq);
  end

  // Quiet outputs after reset
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |=> (!par_tx_valid && par_done && !par_timeout && !par_tx_en && !par_rx_en && !(|ce_parity)));

  c_acked :
  cover property (@(posedge clk) disable iff (rst) $rose(par_tx_en));

  c_refused :
  cover property (@(posedge clk) disable iff (rst) rx_par_nak && !par_done);

  c_resent :
  cover property (@(posedge clk) disable iff (rst) req_fresh && (req_loads_q != '0));

  c_timeout :
  cover property (@(posedge clk) disable iff (rst) par_timeout);

  c_held :
  cover property (@(posedge clk) disable iff (rst) rx_par_req && active);

  c_held_outside :
  cover property (@(posedge clk) disable iff (rst) rx_par_req && !active && !retrain);

  c_rx_refused :
  cover property (@(posedge clk) disable iff (rst) $fell(par_rx_en) && retrain && $past(retrain));

  c_request_off :
  cover property (@(posedge clk) disable iff (rst)
      req_fresh && retrain && issued_q && (par_tx_req_n == `LK_PAR_OFF));

  c_merged :
  cover property (@(posedge clk) disable iff (rst)
      rx_par_req && par_tx_valid && !par_tx_ready && (par_tx_opc != `LK_OPC_PAR_REQ));

  c_answered :
  cover property (@(posedge clk) disable iff (rst) answer_taken);

  c_backpressure :
  cover property (@(posedge clk) disable iff (rst) par_tx_valid && !par_tx_ready);

  c_mismatch :
  cover property (@(posedge clk) disable iff (rst) |ce_parity);

  // Mismatches on one module alone and on every module at once
  if (MODULES > 1) begin : g_modules_cover
    c_mismatch_one :
    cover property (@(posedge clk) disable iff (rst) $onehot(ce_parity));
    c_mismatch_all :
    cover property (@(posedge clk) disable iff (rst) &ce_parity);
  end

  c_held_dropped :
  cover property (@(posedge clk) disable iff (rst) held_q && rx_cap_restart);

  c_stale_dropped :
  cover property (@(posedge clk) disable iff (rst) retrain && !par_done && stale_answer);

endmodule

bind lk_parity lk_parity_chk #(
    .MODULES(MODULES)
) u_lk_parity_chk (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .raw_state_sts(raw_state_sts),
    .raw_active(raw_active),
    .par_usable(par_usable),
    .par_n(par_n),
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
    .answer_pend(answer_pend_reg),
    .answer_decide(answer_decide),
    .par_done(par_done),
    .par_timeout(par_timeout),
    .par_tx_en(par_tx_en),
    .par_rx_en(par_rx_en),
    .par_rx_n(par_rx_n),
    .rx_par_beat_valid(rx_par_beat_valid),
    .rx_par_beat(rx_par_beat),
    .rx_par_block(rx_par_block),
    .rx_par_block_chunk(rx_par_block_chunk),
    .ce_parity(ce_parity)
);
