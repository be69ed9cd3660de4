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
    input logic rx_par_beat_valid,
    input logic [2047:0] rx_par_beat,
    input logic rx_par_block,
    input logic [3:0] rx_par_block_chunk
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

  logic raw_active;
  logic par_tx_valid;
  logic [5:0] par_tx_opc;
  logic [1:0] par_tx_req_n;
  logic par_done;
  logic par_timeout;
  logic par_tx_en;
  logic [1:0] par_tx_n;
  logic par_rx_en;
  logic [1:0] par_rx_n;
  logic ce_parity;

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
      .rx_par_req        (rx_par_req),
      .rx_par_ack        (rx_par_ack),
      .rx_par_nak        (rx_par_nak),
      .rx_par_n          (rx_par_n),
      .par_done          (par_done),
      .par_timeout       (par_timeout),
      .par_tx_en         (par_tx_en),
      .par_tx_n          (par_tx_n),
      .par_rx_en         (par_rx_en),
      .par_rx_n          (par_rx_n),
      .rx_par_beat_valid (rx_par_beat_valid),
      .rx_par_beat       (rx_par_beat),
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
  // one parity message per cycle.
  function automatic logic raw_code(input logic [3:0] code);
    return (code == ST_RESET) || (code == ST_ACTIVE) || (code == ST_RETRAIN) ||
        (code == ST_L1) || (code == ST_L2) || (code == ST_LINKRESET) || (code == ST_DISABLED) ||
        (code == ST_LINKERROR);
  endfunction

  always_comb begin
    assume (raw_code(raw_state_sts));
    assume (({1'b0, rx_par_req} + {1'b0, rx_par_ack} + {1'b0, rx_par_nak}) <= 2'd1);
  end

  // Follow requests, answers and the retrain
  logic retrain;
  logic active;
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

  assign retrain = raw_state_sts == ST_RETRAIN;
  assign active = raw_state_sts == ST_ACTIVE;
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
`else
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
      if (par_rx_en && !rx_en_q) assert (retrain_q && usable_q && (rx_par_req_q || entry_q));
      if (!par_done) assert (retrain_q);
      if (entry_q && usable_q) assert (!par_done);
      if (par_done && !par_done_q) assert (rx_par_ack_q || rx_par_nak_q || !retrain_q);
      if ((raw_q != ST_ACTIVE) && (raw_q != ST_RETRAIN)) assert (!par_tx_en && !par_rx_en);
      if (entry_q) assert (!par_tx_en);
    end
  end

`endif

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      cover (par_tx_en && !tx_en_q);
      cover (par_rx_en && !rx_en_q && rx_par_req_q);
      cover (answer_taken && (par_tx_opc == OPC_PAR_NAK));
      cover (req_fresh && (req_loads_q == 3'd0));
    end
  end

endmodule
