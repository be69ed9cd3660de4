// Parity negotiation proof

module lk_parity_prop (
    input logic clk,
    input logic rst,
    input logic tick,
    input logic [3:0] raw_state_sts,
    input logic par_en,
    input logic [1:0] par_n,
    input logic [2:0] cfg_fmt,
    input logic par_tx_ready,
    input logic rx_par_req,
    input logic rx_par_ack,
    input logic rx_par_nak,
    input logic [1:0] rx_par_n,
    input logic [7:0] rx_par_tag,
    input logic rx_cap_restart,
    input logic rx_par_beat_valid,
    input logic [2047:0] rx_par_beat,
    input logic rx_par_block,
    input logic [3:0] rx_par_block_chunk,
    input logic flip_en,
    input logic [10:0] flip_bit
);

  localparam [3:0] ST_RESET = 4'h0;
  localparam [3:0] ST_ACTIVE = 4'h1;
  localparam [3:0] ST_L1 = 4'h4;
  localparam [3:0] ST_L2 = 4'h8;
  localparam [3:0] ST_LINKRESET = 4'h9;
  localparam [3:0] ST_LINKERROR = 4'hA;
  localparam [3:0] ST_RETRAIN = 4'hB;
  localparam [3:0] ST_DISABLED = 4'hC;
  localparam [5:0] OPC_PAR_REQ = 6'h10;
  localparam [5:0] OPC_PAR_ACK = 6'h11;
  localparam [5:0] OPC_PAR_NAK = 6'h12;
  localparam [2:0] FMT_RAW = 3'd0;
  localparam [2:0] REQUESTS_MAX = 3'd4;
  localparam [1:0] PAR_N1 = 2'd0;
  localparam [1:0] PAR_N2 = 2'd1;
  localparam [1:0] PAR_N4 = 2'd2;
  localparam [1:0] PAR_OFF = 2'd3;
  localparam [13:0] TIMEOUT_TICKS = 14'd8192;
  localparam BEAT_BYTES = 256;
  localparam CHUNK_BYTES = 16;
  localparam CHUNKS = 16;

  logic raw_active;
  logic par_tx_valid;
  logic [5:0] par_tx_opc;
  logic [1:0] par_tx_req_n;
  logic [7:0] par_tx_tag;
  logic par_done;
  logic par_timeout;
  logic par_tx_en;
  logic [1:0] par_tx_n;
  logic par_rx_en;
  logic [1:0] par_rx_n;
  logic ce_parity;
  logic [2047:0] beat_wire;

  lk_parity u_dut (
      .clk               (clk),
      .rst               (rst),
      .tick              (tick),
      .raw_state_sts     (raw_state_sts),
      .raw_active        (raw_active),
      .par_en            (par_en),
      .par_n             (par_n),
      .cfg_fmt           (cfg_fmt),
      .par_tx_valid      (par_tx_valid),
      .par_tx_ready      (par_tx_ready),
      .par_tx_opc        (par_tx_opc),
      .par_tx_req_n      (par_tx_req_n),
      .par_tx_tag        (par_tx_tag),
      .rx_par_req        (rx_par_req),
      .rx_par_ack        (rx_par_ack),
      .rx_par_nak        (rx_par_nak),
      .rx_par_n          (rx_par_n),
      .rx_par_tag        (rx_par_tag),
      .rx_cap_restart    (rx_cap_restart),
      .par_done          (par_done),
      .par_timeout       (par_timeout),
      .par_tx_en         (par_tx_en),
      .par_tx_n          (par_tx_n),
      .par_rx_en         (par_rx_en),
      .par_rx_n          (par_rx_n),
      .rx_par_beat_valid (rx_par_beat_valid),
      .rx_par_beat       (beat_wire),
      .rx_par_block      (rx_par_block),
      .rx_par_block_chunk(rx_par_block_chunk),
      .ce_parity         (ce_parity)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Register the raw status as the state machine does for raw_active
  logic rst_q;
  logic [3:0] raw_q;

  always_ff @(posedge clk) begin
    rst_q <= rst;
    raw_q <= raw_state_sts;
  end

  assign raw_active = started && !rst_q && (raw_q == ST_ACTIVE);

  // Constrain the PHY and the sideband
  // The PHY reports only the codes of its status bus, in any order. The sideband decodes at most
  // one message per cycle, so a parity message and CAP_RESTART never come together.
  function automatic logic raw_code(input logic [3:0] code);
    return (code == ST_RESET) || (code == ST_ACTIVE) || (code == ST_RETRAIN) ||
        (code == ST_L1) || (code == ST_L2) || (code == ST_LINKRESET) || (code == ST_DISABLED) ||
        (code == ST_LINKERROR);
  endfunction

  always_comb begin
    assume (raw_code(raw_state_sts));
    assume (({2'b0, rx_par_req} + {2'b0, rx_par_ack} + {2'b0, rx_par_nak} + {2'b0, rx_cap_restart})
        <= 3'd1);
  end

  // Follow requests, answers and the retrain
  logic retrain;
  logic active;
  logic in_reset;
  logic retrain_entry;
  logic usable;
  logic req_fresh;
  logic req_taken;
  logic answer_taken;
  logic was_retrain_q;
  logic tx_stuck_q;
  logic unanswered_q;
  logic req_sent_q;
  logic [2:0] req_loads_q;
  logic par_done_q;
  logic tx_en_q;
  logic rx_en_q;
  logic rx_par_req_q;
  logic rx_par_ack_q;
  logic rx_par_nak_q;
  logic retrain_q;
  logic entry_q;
  logic usable_q;
  logic req_sent_qq;
  logic [1:0] rx_par_n_q;
  logic [1:0] par_rx_n_q;

  assign retrain = raw_state_sts == ST_RETRAIN;
  assign active = raw_state_sts == ST_ACTIVE;
  assign in_reset = raw_state_sts == ST_RESET;
  assign retrain_entry = retrain && !was_retrain_q;
  assign usable = par_en && (cfg_fmt != FMT_RAW);
  assign req_fresh = par_tx_valid && !tx_stuck_q && (par_tx_opc == OPC_PAR_REQ);
  assign req_taken = par_tx_valid && par_tx_ready && (par_tx_opc == OPC_PAR_REQ);
  assign answer_taken = par_tx_valid && par_tx_ready && (par_tx_opc != OPC_PAR_REQ);

  always_ff @(posedge clk) begin
    if (rst) begin
      was_retrain_q <= 1'b0;
      tx_stuck_q    <= 1'b0;
      unanswered_q  <= 1'b0;
      req_sent_q    <= 1'b0;
      req_loads_q   <= 3'd0;
    end else begin
      was_retrain_q <= retrain;
      tx_stuck_q    <= par_tx_valid && !par_tx_ready;
      unanswered_q  <= rx_par_req || (unanswered_q && !answer_taken);
      req_sent_q    <= retrain && (req_sent_q || req_taken);
      if (!retrain) req_loads_q <= 3'd0;
      else if (req_fresh && (req_loads_q != 3'd7)) req_loads_q <= req_loads_q + 3'd1;
    end
    par_done_q   <= par_done;
    tx_en_q      <= par_tx_en;
    rx_en_q      <= par_rx_en;
    rx_par_req_q <= rx_par_req;
    rx_par_ack_q <= rx_par_ack;
    rx_par_nak_q <= rx_par_nak;
    retrain_q    <= retrain;
    entry_q      <= retrain_entry;
    usable_q     <= usable;
    req_sent_qq  <= req_sent_q;
    rx_par_n_q   <= rx_par_n;
    par_rx_n_q   <= par_rx_n;
  end

  // Number the requests as the specification does
  // A request becomes due in the first cycle of every RETRAIN and takes the next number, 0
  // after reset. The enable and N code are sampled in that cycle, and the request asks for
  // no parity with code 3 when the sampled enable is clear. Only a copy with that number
  // counts as sent, and only an answer with that number after such a copy answers it.
  logic issued_q;
  logic due;
  logic [7:0] tag_q;
  logic sent_q;
  logic answer_counts;
  logic answer_counts_q;
  logic [7:0] rx_par_tag_q;
  logic stale_q;
  logic on_q;
  logic [1:0] req_code_q;
  logic sampled;
  logic sampled_q;
  logic on_qq;

  assign due = retrain && !issued_q;
  assign sampled = issued_q ? on_q : usable;
  assign answer_counts = retrain && sent_q && (rx_par_ack || rx_par_nak) && (rx_par_tag == tag_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      issued_q <= 1'b0;
      tag_q    <= 8'hFF;
      sent_q   <= 1'b0;
      on_q     <= 1'b0;
      req_code_q   <= PAR_N1;
    end else begin
      issued_q <= retrain;
      if (due) begin
        tag_q  <= tag_q + 8'd1;
        on_q   <= usable;
        req_code_q <= (par_n == PAR_OFF) ? PAR_N4 : par_n;
      end
      sent_q <= retrain && !due && (sent_q || (req_taken && (par_tx_tag == tag_q)));
    end
    answer_counts_q <= answer_counts;
    rx_par_tag_q    <= rx_par_tag;
    sampled_q       <= sampled;
    on_qq           <= on_q;
    stale_q         <= retrain && !par_done && (rx_par_ack || rx_par_nak) && !answer_counts;
  end

`ifdef CHECK_COUNT
  // Check that a retrain sends at most four requests, the first and three resends
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) assert (req_loads_q <= REQUESTS_MAX);
  end

  // Strengthen the induction
  // A resend is due every 2048 ticks of the wait, and the wait ends at 8192 ticks, so the
  // requests sent, due and loaded never outnumber the resend periods begun.
  logic [3:0] req_owed;
  logic [3:0] req_done;

  assign req_done = {1'b0, req_loads_q} + {3'd0, req_fresh};
  assign req_owed = req_done + {3'd0, u_dut.req_send_reg};

  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (u_dut.req_wait_reg) assert (u_dut.timer_reg < 14'd8192);
      if (u_dut.req_send_reg) assert (u_dut.req_wait_reg);
      if (u_dut.req_wait_reg) assert (u_dut.req_issued_reg);
      if (!u_dut.req_issued_reg) assert (req_done == 4'd0);
      if (u_dut.req_wait_reg)
        assert (req_owed <= (4'd1 + {2'd0, u_dut.timer_reg[12:11]}));
        else assert (req_done <= {1'b0, REQUESTS_MAX});
    end
  end
`elsif CHECK_ORDER
  // Check the order of requests and answers
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (req_fresh) assert (raw_q == ST_RETRAIN);
      if (answer_taken) assert (unanswered_q);
      if (par_tx_valid) begin
        assert ((par_tx_opc == OPC_PAR_REQ) || (par_tx_opc == OPC_PAR_ACK) ||
                (par_tx_opc == OPC_PAR_NAK));
      end
    end
  end

  // Check the negotiated states follow the handshake
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (par_tx_en && !tx_en_q) assert (rx_par_ack_q && retrain_q && req_sent_qq && !par_done_q);
      if (par_tx_en && !tx_en_q) assert (on_qq);
      if (!par_done) assert (retrain_q);
      if (entry_q) assert (!par_done);
      if ((raw_q != ST_ACTIVE) && (raw_q != ST_RETRAIN)) assert (!par_tx_en && !par_rx_en);
      if (entry_q) assert (!par_tx_en);
    end
  end

  // Check that the receive state follows the latest answer, decided only in RETRAIN
  // A request is taken when no answer of the unit waits; answer_pend_reg is the only internal
  // signal used. One taken outside RETRAIN and RESET is held, the last one wins, and it is
  // answered in the first RETRAIN cycle unless a request arrives in that cycle too. A cycle in
  // RESET or a CAP_RESTART drops the held request. The answer acks a
  // request that asks for parity while the sampled enable is set, and the receive state takes
  // it, with its N, and keeps it until the next answer or clear.
  logic answer_waiting;
  logic take_now;
  logic held_q;
  logic [1:0] held_n_q;
  logic decide;
  logic [1:0] decide_n;
  logic decide_ack;
  logic decide_q;
  logic decide_ack_q;
  logic [1:0] decide_n_q;
  logic quiet_q;

  assign answer_waiting = u_dut.answer_pend_reg ||
      (par_tx_valid && (par_tx_opc != OPC_PAR_REQ) && !par_tx_ready);
  assign take_now = rx_par_req && retrain && !answer_waiting;
  assign decide = take_now || (retrain && held_q);
  assign decide_n = take_now ? rx_par_n : held_n_q;
  assign decide_ack = sampled && (decide_n != PAR_OFF);

  always_ff @(posedge clk) begin
    if (rst) begin
      held_q   <= 1'b0;
      held_n_q <= PAR_N1;
    end else if (rx_par_req && !retrain && !in_reset && !answer_waiting) begin
      held_q   <= 1'b1;
      held_n_q <= rx_par_n;
    end else if (retrain || in_reset || rx_cap_restart) begin
      held_q <= 1'b0;
    end
    decide_q     <= decide;
    decide_ack_q <= decide_ack;
    decide_n_q   <= decide_n;
    quiet_q      <= retrain && !retrain_entry && !decide;
  end

  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (decide_q) assert (par_rx_en == decide_ack_q);
      if (decide_q && decide_ack_q) assert (par_rx_n == decide_n_q);
      if (quiet_q) assert (par_rx_en == rx_en_q);
      if (par_rx_en && !rx_en_q) assert (decide_q);
      if (par_done && !par_done_q) assert (rx_par_ack_q || rx_par_nak_q || !retrain_q);
    end
  end

  // Strengthen the induction
  always_ff @(posedge clk) begin
    if (started && !rst) assert (u_dut.held_reg == held_q);
    if (started && !rst && held_q) assert (u_dut.held_n_reg == held_n_q);
  end

  // Check that a held request never outlives a partner reset
  // Reset, a cycle in RESET and a CAP_RESTART void every request received so far. Until the
  // next PAR_REQ no answer is decided (answer_decide), and the receive state only clears on
  // RETRAIN entry or keeps its value. The RESET cycle and the CAP_RESTART themselves are not
  // checked, because a held request meeting its first RETRAIN cycle is answered there.
  logic void_q;
  logic void_quiet_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      void_q <= 1'b1;
    end else begin
      void_q <= in_reset || rx_cap_restart || (void_q && !rx_par_req);
    end
    void_quiet_q <= !rst && void_q && !rx_par_req && retrain;
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (void_q && !rx_par_req) assert (!u_dut.answer_decide);
    end
    if (started && !rst && !rst_q) begin
      if (void_quiet_q) assert (par_rx_en == (entry_q ? 1'b0 : rx_en_q));
    end
  end

  // Check that par_tx_en rises only on a counted PAR_ACK to a sent request that asked for parity
  // The N code is read from the copies that left, not from the enable. A copy of an earlier
  // request that waited at the port through 256 retrains carries the current number again,
  // which is the wrap the specification allows, so a retrain in which such a copy left is
  // not checked.
  logic copy_cur_q;
  logic copy_cur;
  logic asked_q;
  logic asked_qq;
  logic wrap_q;
  logic wrap_qq;

  assign copy_cur = req_fresh || copy_cur_q;

  always_ff @(posedge clk) begin
    if (rst || !retrain || due) begin
      copy_cur_q <= 1'b0;
      asked_q    <= 1'b0;
      wrap_q     <= 1'b0;
    end else begin
      if (req_fresh) copy_cur_q <= 1'b1;
      else if (par_tx_valid && par_tx_ready) copy_cur_q <= 1'b0;
      if (req_taken && copy_cur) asked_q <= par_tx_req_n != PAR_OFF;
      if (req_taken && !copy_cur && (par_tx_tag == tag_q)) wrap_q <= 1'b1;
    end
    asked_qq <= asked_q;
    wrap_qq  <= wrap_q;
  end

  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (par_tx_en && !tx_en_q && !wrap_qq) begin
        assert (answer_counts_q && rx_par_ack_q && asked_qq);
      end
    end
  end

  // Check the request numbers: every copy of a request carries its number, only an answer
  // with that number counts, and any other answer changes nothing
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (req_fresh && retrain && issued_q) assert (par_tx_tag == tag_q);
      if (req_fresh && retrain && issued_q) assert (par_tx_req_n == (on_q ? req_code_q : PAR_OFF));
      if (par_tx_en && !tx_en_q) assert (answer_counts_q);
      if (par_done && !par_done_q && retrain_q) assert (answer_counts_q);
      if (stale_q) assert (!par_done && !(par_tx_en && !tx_en_q));
    end
  end

`endif

`ifdef CHECK_TIMEOUT
  // Follow the own request to its answer or its timeout
  // The wait starts in the cycle the request becomes due, and ticks count from the next
  // cycle. The 8192nd tick without a counted answer is the timeout, which the unit reports one
  // cycle later as par_timeout, its LinkError request to the state machine.
  logic waiting_q;
  logic answered_q;
  logic failed_q;
  logic expire;
  logic expire_q;
  logic [13:0] ticks_q;

  assign expire = waiting_q && !answer_counts && tick && (ticks_q == TIMEOUT_TICKS - 14'd1);

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_q  <= 1'b0;
      answered_q <= 1'b0;
      failed_q   <= 1'b0;
      ticks_q    <= 14'd0;
      expire_q   <= 1'b0;
    end else begin
      waiting_q  <= retrain && (due || (waiting_q && !answer_counts && !expire));
      answered_q <= retrain && (answered_q || (waiting_q && answer_counts));
      failed_q   <= retrain && (failed_q || expire);
      if (due) ticks_q <= 14'd0;
      else if (waiting_q && tick) ticks_q <= ticks_q + 14'd1;
      expire_q <= expire;
    end
  end

  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      assert (par_timeout == expire_q);
      if (answered_q) assert (!par_timeout);
      if (failed_q) assert (!par_done);
    end
  end

  // Strengthen the induction
  // The unit's request state moves in step with the harness.
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (u_dut.req_issued_reg == issued_q);
      assert (u_dut.req_wait_reg == waiting_q);
      assert (u_dut.req_sent_reg == sent_q);
      assert (u_dut.req_failed_reg == failed_q);
      assert (u_dut.tag_reg == tag_q);
      assert (u_dut.timeout_reg == expire_q);
      if (waiting_q) assert ((u_dut.timer_reg == ticks_q) && (ticks_q < TIMEOUT_TICKS));
      if (waiting_q) assert (issued_q && !answered_q && !failed_q);
      if (answered_q || failed_q) assert (issued_q);
      if (issued_q) assert ((raw_q == ST_RETRAIN) && !rst_q);
    end
  end
`endif

`ifdef CHECK_RECEIVE
  // Build the received stream from sent data, correct parity blocks and planted bit flips
  // A beat comes only while the raw interface is ACTIVE and the receive check is on, and a
  // block starts at a multiple of 64N bytes. At most one bit of a block period's data and
  // block bytes is flipped on the wire. The harness keeps the specification's accumulator of
  // the received data bytes of the running period, with bit k the XOR of the data bytes whose
  // offset is congruent to k modulo 64N. The sender's block byte k is that bit with the flipped
  // data bit of the period taken out again, so the wire carries the block the sender computed
  // over the data before the flip.
  logic [255:0] model_q;
  logic span_flip_q;
  logic span_data_flip_q;
  logic [7:0] span_flip_byte_q;
  logic [1:0] code;
  logic [8:0] block_bytes;
  logic [8:0] first;
  logic [8:0] last;
  logic [7:0] flip_byte;
  logic [2047:0] flip_mask;
  logic [2047:0] data_wire;
  logic [255:0] sums;
  logic [255:0] sums_before;
  logic [255:0] sums_after;
  logic [255:0] acc_before;
  logic [255:0] acc_after;
  logic [255:0] flip_fold;
  logic [255:0] sent_parity;
  logic [2047:0] beat_sent;
  logic flip_cur;
  logic flip_next;
  logic flip_data_cur;
  logic block_beat;
  logic expect_log;
  logic clear;

  // Fold byte parities onto the 64N block offsets
  function automatic logic [255:0] fold(input logic [255:0] bytes, input logic [1:0] n_code);
    logic [255:0] folded;
    folded = 256'd0;
    for (int k = 0; k < 256; k++) begin
      if (n_code == PAR_N1) begin
        if (k < 64) folded[k] = bytes[k] ^ bytes[k+64] ^ bytes[k+128] ^ bytes[k+192];
      end else if (n_code == PAR_N2) begin
        if (k < 128) folded[k] = bytes[k] ^ bytes[k+128];
      end else begin
        folded[k] = bytes[k];
      end
    end
    return folded;
  endfunction

  // Block offset of a beat byte
  function automatic logic [7:0] offset_of(input logic [7:0] position, input logic [1:0] n_code);
    if (n_code == PAR_N1) return {2'b00, position[5:0]};
    if (n_code == PAR_N2) return {1'b0, position[6:0]};
    return position;
  endfunction

  assign code = par_rx_n;
  assign block_bytes = (code == PAR_N1) ? 9'd64 : ((code == PAR_N2) ? 9'd128 : 9'd256);
  assign first = rx_par_block ? {1'b0, rx_par_block_chunk, 4'd0} : 9'd256;
  assign last = rx_par_block ? first + block_bytes : 9'd256;
  assign flip_byte = flip_bit[10:3];
  assign flip_mask = {2047'd0, flip_en} << flip_bit;
  assign data_wire = rx_par_beat ^ flip_mask;
  assign block_beat = rx_par_beat_valid && rx_par_block;
  assign clear = rst || (raw_state_sts != ST_ACTIVE);

  // A flip counts for the running period when it hits its data or its block, and for the next
  // period when it hits the data behind the block
  assign flip_cur = flip_en && (!rx_par_block || ({1'b0, flip_byte} < last));
  assign flip_next = flip_en && rx_par_block && ({1'b0, flip_byte} >= last);
  assign flip_data_cur = flip_en && ({1'b0, flip_byte} < first);
  assign expect_log = block_beat && (span_flip_q || flip_cur);

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      sums[b] = ^data_wire[b*8+:8];
      sums_before[b] = ({1'b0, b[7:0]} < first) && sums[b];
      sums_after[b] = ({1'b0, b[7:0]} >= last) && sums[b];
    end
    for (int k = 0; k < 256; k++) begin
      flip_fold[k] = (span_data_flip_q && (offset_of(span_flip_byte_q, code) == k[7:0])) ^
          (flip_data_cur && (offset_of(flip_byte, code) == k[7:0]));
    end
    acc_before  = model_q ^ fold(sums_before, code);
    acc_after   = fold(sums_after, code);
    sent_parity = acc_before ^ flip_fold;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (({1'b0, b[7:0]} >= first) && ({1'b0, b[7:0]} < last)) begin
        beat_sent[b*8+:8] = {7'd0, sent_parity[offset_of(b[7:0], code)]};
      end else begin
        beat_sent[b*8+:8] = rx_par_beat[b*8+:8];
      end
    end
  end

  assign beat_wire = beat_sent ^ flip_mask;

  always_comb begin
    if (!started || rst) begin
      assume (!rx_par_beat_valid);
    end
    if (rx_par_beat_valid) begin
      assume (par_rx_en && (raw_state_sts == ST_ACTIVE));
    end
    if (rx_par_block) begin
      if (code == PAR_N1) assume (rx_par_block_chunk[1:0] == 2'd0);
      else if (code == PAR_N2) assume (rx_par_block_chunk[2:0] == 3'd0);
      else assume (rx_par_block_chunk == 4'd0);
    end
    if (flip_en) assume (rx_par_beat_valid);
    if (flip_cur) assume (!span_flip_q);
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      model_q          <= 256'd0;
      span_flip_q      <= 1'b0;
      span_data_flip_q <= 1'b0;
      span_flip_byte_q <= 8'd0;
    end else if (rx_par_beat_valid) begin
      model_q          <= rx_par_block ? acc_after : acc_before;
      span_flip_q      <= rx_par_block ? flip_next : (span_flip_q || flip_cur);
      span_data_flip_q <= rx_par_block ? flip_next : (span_data_flip_q || flip_data_cur);
      if (rx_par_block ? flip_next : flip_data_cur) span_flip_byte_q <= flip_byte;
    end
  end

  // Check the log: a block whose period has no flipped bit logs nothing, and one with a
  // flipped data or block bit logs exactly one correctable error, three cycles after its beat
  logic expect_q1;
  logic expect_q2;
  logic expect_q3;
  logic [2:0] clean_q;
  logic [2:0] data_flip_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_q1   <= 1'b0;
      expect_q2   <= 1'b0;
      expect_q3   <= 1'b0;
      clean_q     <= 3'd0;
      data_flip_q <= 3'd0;
    end else begin
      expect_q1   <= expect_log;
      expect_q2   <= expect_q1;
      expect_q3   <= expect_q2;
      clean_q     <= {clean_q[1:0], block_beat && !expect_log};
      data_flip_q <= {data_flip_q[1:0], block_beat && (span_data_flip_q || flip_data_cur)};
    end
  end

  always_comb begin
    if (started && !rst) assert (ce_parity == expect_q3);
  end

  // Strengthen the induction
  // The unit's first stage holds the wire beat of the previous cycle, and the value its
  // accumulator takes next equals the harness accumulator while the raw interface was ACTIVE
  // in the previous cycle.
  logic [255:0] acc_next;
  logic [1:0] code_q;
  logic valid_q;
  logic block_q;
  logic [3:0] chunk_q;
  logic [CHUNKS-1:0] before_mask;
  logic [CHUNKS-1:0] in_mask;
  logic [CHUNKS-1:0] after_mask;
  logic [255:0] wire_sums;
  logic [255:0] wire_lows;
  logic [255:0] wire_highs;
  logic [255:0] acc_before_q;
  logic [255:0] acc_after_q;

  always_ff @(posedge clk) begin
    code_q  <= code;
    acc_before_q <= acc_before;
    acc_after_q <= acc_after;
    valid_q <= !rst && rx_par_beat_valid;
    block_q <= rx_par_block;
    chunk_q <= rx_par_block_chunk;
    if (rx_par_beat_valid) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        wire_sums[b]  <= ^beat_wire[b*8+:8];
        wire_lows[b]  <= beat_wire[b*8];
        wire_highs[b] <= |beat_wire[b*8+1+:7];
      end
    end
  end

  always_comb begin
    logic [4:0] chunks;
    chunks = (code_q == PAR_N1) ? 5'd4 : ((code_q == PAR_N2) ? 5'd8 : 5'd16);
    if (!u_dut.beat_valid_reg) acc_next = u_dut.g_module[0].acc_reg;
    else if (u_dut.beat_block_reg) acc_next = fold(u_dut.g_module[0].sum_after, code);
    else acc_next = u_dut.g_module[0].acc_before;
    for (int c = 0; c < CHUNKS; c++) begin
      before_mask[c] = !block_q || (c[4:0] < {1'b0, chunk_q});
      in_mask[c] = valid_q && block_q && (c[4:0] >= {1'b0, chunk_q}) &&
          (c[4:0] < {1'b0, chunk_q} + chunks);
      after_mask[c] = block_q && (c[4:0] >= {1'b0, chunk_q} + chunks);
    end
  end

  always_comb begin
    if (started && !rst) begin
      if (raw_active) assert (acc_next == model_q);
      if (!raw_active) assert ((model_q == 256'd0) && !span_flip_q);
      if (raw_active) assert (par_rx_n == code_q);
      assert (span_flip_q == span_data_flip_q);
      assert (u_dut.beat_valid_reg == valid_q);
      if (rst_q) begin
        assert (!u_dut.beat_block_reg && (u_dut.beat_before_reg == '0));
        assert ((u_dut.beat_in_block_reg == '0) && (u_dut.beat_after_reg == '0));
      end else begin
        assert (u_dut.beat_block_reg == (valid_q && block_q));
        assert (u_dut.beat_before_reg == before_mask);
        assert (u_dut.beat_in_block_reg == in_mask);
        assert (u_dut.beat_after_reg == after_mask);
      end
      if (valid_q) begin
        assert (par_rx_n == code_q);
        assert (u_dut.g_module[0].acc_before == acc_before_q);
        if (block_q) assert (fold(u_dut.g_module[0].sum_after, code) == acc_after_q);
        assert (u_dut.g_module[0].beat_sum_reg == wire_sums);
        assert (u_dut.g_module[0].beat_low_reg == wire_lows);
        assert (u_dut.g_module[0].beat_high_reg == wire_highs);
      end
      assert ((|u_dut.g_module[0].bad_chunk) == expect_q1);
      assert ((|u_dut.g_module[0].bad_chunk_reg) == expect_q2);
    end
  end
`else
  assign beat_wire = rx_par_beat;
`endif

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
`ifdef CHECK_RECEIVE
      cover (ce_parity && data_flip_q[2]);
      cover (ce_parity && !data_flip_q[2]);
      cover (clean_q[2] && !ce_parity);
`else
      cover (par_tx_en && !tx_en_q);
      cover (par_rx_en && !rx_en_q && rx_par_req_q);
      cover (answer_taken && (par_tx_opc == OPC_PAR_NAK));
      cover (req_fresh && (req_loads_q == 3'd0));
      cover (stale_q && (rx_par_tag_q == tag_q - 8'd1));
`ifdef CHECK_ORDER
      cover (held_q && rx_cap_restart);
      cover (void_quiet_q && entry_q);
`endif
`endif
    end
  end

endmodule
