// Receive retry proof

// The partner is modelled in standard 256B format with stack 0 open. It numbers its units,
// alternates explicit numbers with acks, goes back to any unit not yet acknowledged, and a flit
// may reach the receiver with a bad CRC or, with a good one, a reserved type. With two modules a
// unit is two flits, module 0's with the number and module 1's with the ack, and each flit may
// fail on its own.
module lk_rxretry_prop #(
    parameter int MODULES = 1
) (
    input logic clk,
    input logic rst,
    input logic [2048*MODULES-1:0] r2_data,
    input logic [64*MODULES-1:0] r2_hdr_free,
    input logic [4*MODULES-1:0] r2_crc_free,
    input logic raw_reset_seen,
    input logic raw_active,
    input logic send,
    input logic [MODULES-1:0] send_payload,
    input logic [MODULES-1:0] send_good,
    input logic [2*MODULES-1:0] send_reserved,
    input logic send_numkind_bad,
    input logic go_back,
    input logic [7:0] go_back_to,
    input logic [7:0] nop_num,
    input logic header_build,
    input logic header_done
);

  localparam [2:0] FMT_STD = 3'd1;
  localparam [1:0] TYPE_NOP = 2'd0;
  localparam [1:0] TYPE_PAYLOAD = 2'd1;
  localparam [7:0] WIN_UNITS = 8'd64;
  localparam int LANES = 4 * MODULES;

  logic r2_valid;
  logic [16*LANES-1:0] r2_hdr;
  logic [LANES-1:0] r2_crc_ok;
  logic tx_ack_done;
  logic [7:0] tx_ack_done_num;
  logic tx_ack_done_nak;
  logic tx_nak_sampled;
  logic r3_valid;
  logic [2048*MODULES-1:0] r3_data;
  logic [LANES-1:0] r3_lane_deliver;
  logic [LANES-1:0] r3_lane_stack;
  logic [LANES-1:0] r3_slot_valid;
  logic [2*LANES-1:0] r3_slot_kind;
  logic [LANES-1:0] r3_slot_stack;
  logic [7:0] ack_num;
  logic ack_nak;
  logic ack_req;
  logic rx_ack_valid;
  logic [7:0] rx_ack_num;
  logic rx_ack_nak;
  logic [MODULES-1:0] rx_credit_valid;
  logic [3*MODULES-1:0] rx_credit_low;
  logic [MODULES-1:0] rx_credit_full_valid;
  logic [16*MODULES-1:0] rx_credit_full;
  logic ce_seq_gap;
  logic ue_closed_stack;
  logic ev_nak_sent;

  lk_rxretry #(
      .MODULES(MODULES)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .r2_valid            (r2_valid),
      .r2_data             (r2_data),
      .r2_hdr              (r2_hdr),
      .r2_crc_ok           (r2_crc_ok),
      .r2_part             (2'b11),
      .cfg_fmt             (FMT_STD),
      .cfg_retry           (1'b1),
      .cfg_stack_en        (2'b01),
      .stack_rx_open       (2'b01),
      .stack_rx_consume    (2'b00),
      .raw_reset_seen      (raw_reset_seen),
      .raw_active          (raw_active),
      .tx_ack_done         (tx_ack_done),
      .tx_ack_done_num     (tx_ack_done_num),
      .tx_ack_done_nak     (tx_ack_done_nak),
      .tx_nak_sampled      (tx_nak_sampled),
      .r3_valid            (r3_valid),
      .r3_data             (r3_data),
      .r3_lane_deliver     (r3_lane_deliver),
      .r3_lane_stack       (r3_lane_stack),
      .r3_slot_valid       (r3_slot_valid),
      .r3_slot_kind        (r3_slot_kind),
      .r3_slot_stack       (r3_slot_stack),
      .ack_num             (ack_num),
      .ack_nak             (ack_nak),
      .ack_req             (ack_req),
      .rx_ack_valid        (rx_ack_valid),
      .rx_ack_num          (rx_ack_num),
      .rx_ack_nak          (rx_ack_nak),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .ce_seq_gap          (ce_seq_gap),
      .ue_closed_stack     (ue_closed_stack),
      .ev_nak_sent         (ev_nak_sent)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
    if (raw_reset_seen) assume (!raw_active);
  end

  logic rst_q;

  // Model the partner's transmitter
  // Every unit up to the receiver's ack number is accepted, so the partner never needs to go
  // back further than the unit after it, and never holds more than the window ahead of it.
  logic clear;
  logic [7:0] expected;
  logic [7:0] new_q;
  logic [7:0] ptr_q;
  logic explicit_q;
  logic active_q;
  logic go_back_ok;
  logic [7:0] ptr;
  logic explicit;
  logic flit;
  logic payload;
  logic good;
  logic numkind_bad;
  logic [7:0] number;

  assign clear = rst || raw_reset_seen;
  assign expected = ack_num + 8'd1;
  assign go_back_ok = ((expected - go_back_to) <= (WIN_UNITS - (new_q - expected))) &&
      ((new_q - go_back_to) <= WIN_UNITS);
  assign ptr = go_back ? go_back_to : ptr_q;
  assign explicit = (MODULES > 1) || go_back || explicit_q || !active_q;
  assign flit = started && !clear && !rst_q && raw_active && send;
  assign payload = flit && (send_payload != '0);
  assign number = (payload && explicit) ? ptr : nop_num;
  assign r2_valid = flit;

  // Fail the unit on a bad CRC or a reserved type in any slot, or on an ack in place of the
  // number of a numbered unit of two modules
  assign numkind_bad = (MODULES > 1) && payload && send_numkind_bad;
  assign good = (send_good == '1) && (send_reserved == '0) && !numkind_bad;

  // Build each module's header, the number on module 0 and the ack on the others
  genvar slot;
  generate
    for (slot = 0; slot < MODULES; slot = slot + 1) begin : g_slot
      logic [15:0] header;
      logic numkind;
      logic [1:0] reserved;

      assign reserved = send_reserved[2*slot+:2];
      assign numkind = (slot == 0) ? (!(payload && explicit) || numkind_bad) : 1'b1;
      assign header = {
        3'd0,
        1'b0,
        (slot == 0) ? number : nop_num,
        numkind,
        1'b0,
        (reserved != 2'd0) ? {1'b1, reserved[0]} : (send_payload[slot] ? TYPE_PAYLOAD : TYPE_NOP)
      };
      assign r2_hdr[64*slot+:64] = send_good[slot] ? {r2_hdr_free[64*slot+16+:48], header} :
          r2_hdr_free[64*slot+:64];
      assign r2_crc_ok[4*slot+:4] = {r2_crc_free[4*slot+1+:3], send_good[slot]};
    end
  endgenerate

  always_comb begin
    if (go_back) assume (go_back_ok);
    if (payload && (ptr == new_q)) assume ((new_q - expected) < WIN_UNITS);
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      new_q      <= 8'd0;
      ptr_q      <= 8'd0;
      explicit_q <= 1'b1;
      active_q   <= 1'b0;
    end else begin
      active_q <= raw_active;
      if (payload) begin
        ptr_q      <= ptr + 8'd1;
        explicit_q <= !explicit;
        if (ptr == new_q) new_q <= new_q + 8'd1;
      end else begin
        ptr_q      <= ptr;
        explicit_q <= explicit;
      end
    end
  end

  // Model the headers the local transmitter sends
  // A header is built only while the raw interface is active, takes the NAK when one is offered,
  // and is lost when the raw interface leaves ACTIVE before it is sent.
  logic header_valid_q;
  logic [7:0] header_num_q;
  logic header_nak_q;

  assign tx_ack_done = header_done && header_valid_q;
  assign tx_ack_done_num = header_num_q;
  assign tx_ack_done_nak = header_nak_q;
  assign tx_nak_sampled = header_build && raw_active && ack_nak;

  always_ff @(posedge clk) begin
    if (rst || !raw_active) begin
      header_valid_q <= 1'b0;
    end else if (header_build) begin
      header_valid_q <= 1'b1;
      header_num_q   <= ack_num;
      header_nak_q   <= ack_nak;
    end else if (tx_ack_done) begin
      header_valid_q <= 1'b0;
    end
  end

  // Judge each unit by the specification's receive rules
  // A flit with a good CRC carries its true number: an explicit one in the header, and an
  // implicit one that follows the last good payload flit, which the receiver can only trust
  // outside an episode. A unit of two modules counts as good only when both flits are.
  logic episode_q;
  logic [7:0] distance;
  logic bad;
  logic accept;
  logic gap;
  logic ends_episode;
  logic cause;

  assign distance = ptr - expected;
  assign bad = flit && !good;
  assign ends_episode = payload && good && explicit && (distance == 8'd0);
  assign accept = payload && good && (distance == 8'd0) && (explicit || !episode_q);
  assign gap = payload && good && !episode_q && (distance != 8'd0) && !distance[7];
  assign cause = bad || gap;

  always_ff @(posedge clk) begin
    if (clear) episode_q <= 1'b0;
    else if (cause) episode_q <= 1'b1;
    else if (ends_episode) episode_q <= 1'b0;
  end

  // Count NAK requests in each episode
  // An episode start allows one header with a NAK, and so does a retrain while the NAK is still
  // pending. Clearing the pending NAK withdraws the allowance.
  logic nak_q;
  logic nak_asked_q;
  logic nak_cleared_ok_q;
  logic nak_taken_q;
  logic nak_pending_q;
  logic nak_allowed_q;
  logic clear_q;
  logic accept_q;
  logic cause_q;
  logic episode_was_q;
  logic [7:0] ack_num_q;
  logic [LANES-1:0] accept_lanes_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) accept_lanes_q[i] <= send_payload[i/4];
    nak_q <= ack_nak;
    nak_taken_q <= tx_nak_sampled;
    nak_pending_q <= u_dut.nak_pending_reg;
    rst_q <= rst;
    clear_q <= clear;
    accept_q <= accept && !clear;
    cause_q <= cause && !clear;
    episode_was_q <= episode_q;
    ack_num_q <= ack_num;
    nak_cleared_ok_q <= tx_ack_done && tx_ack_done_nak &&
        (!episode_q || (tx_ack_done_num == ack_num));
    if (clear || ends_episode || !raw_active) nak_asked_q <= 1'b0;
    else if (ack_nak && episode_q) nak_asked_q <= 1'b1;
    if (clear) nak_allowed_q <= 1'b0;
    else nak_allowed_q <= (cause && !episode_q) || (!raw_active && u_dut.nak_pending_reg) ||
        (nak_allowed_q && u_dut.nak_pending_reg && !tx_nak_sampled);
  end

  // Check the expected number, delivery and NAKs
  always_ff @(posedge clk) begin
    if (started && !rst && !clear_q) begin
      assert (ack_num == (accept_q ? (ack_num_q + 8'd1) : ack_num_q));
      assert ((r3_lane_deliver != '0) == accept_q);
      if (accept_q) assert (r3_lane_deliver == accept_lanes_q);
      if (cause_q && !episode_was_q) assert (u_dut.nak_pending_reg);
      if (ack_nak && !nak_q) assert (!nak_asked_q);
      if (nak_q && !ack_nak) assert (nak_cleared_ok_q || nak_taken_q);
      if (nak_pending_q && !u_dut.nak_pending_reg && !cause_q) assert (nak_cleared_ok_q);
      if (tx_nak_sampled) assert (nak_allowed_q);
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && !clear) begin
      cover (ends_episode && episode_q && nak_asked_q);
      cover (payload && good && distance[7] && !episode_q);
      cover (flit && (send_good == '1) && (send_reserved != '0) && !episode_q);
      cover (nak_q && !ack_nak);
      cover (nak_asked_q);
      cover (episode_q && ack_nak);
      cover (tx_nak_sampled && !episode_q);
      cover (u_dut.nak_renew);
    end
  end

  // Reach implicit numbers on one module, and units that fail or pass in one slot on two
  generate
    if (MODULES == 1) begin : g_cover_implicit
      always_ff @(posedge clk) begin
        if (started && !rst && !clear) begin
          cover (accept && !explicit);
          cover (payload && good && episode_q && !explicit);
        end
      end
    end else begin : g_cover_modules
      always_ff @(posedge clk) begin
        if (started && !rst && !clear) begin
          cover (accept && (send_payload == 2'b10));
          cover (payload && (send_good == 2'b01) && !episode_q);
          cover (flit && !payload && (send_good == 2'b10) && !episode_q);
          cover (numkind_bad && (send_good == 2'b11) && (send_reserved == '0) && !episode_q);
        end
      end
    end
  endgenerate

  // Strengthen the induction
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert ((new_q - expected) <= WIN_UNITS);
      assert ((new_q - ptr_q) <= WIN_UNITS);
      assert (u_dut.expected_reg == expected);
      assert (u_dut.episode_reg == episode_q);
      assert (u_dut.expected_inc_reg == (expected + 8'd1));
      if ((MODULES == 1) && !u_dut.episode_reg && !explicit_q && active_q) begin
        assert (u_dut.last_inc_reg == ptr_q);
      end
      if (nak_asked_q) assert (episode_q);
      if (ack_nak) assert (nak_allowed_q);
      if (u_dut.nak_sampled_reg) assert (u_dut.nak_pending_reg);
      assert (ack_nak == (u_dut.nak_pending_reg && !u_dut.nak_sampled_reg));
      if (!rst_q) assert (u_dut.retry_reg && !u_dut.fmt_68b_reg && !u_dut.fmt_lat_reg);
    end
  end

endmodule
