// Receive retry proof of latency-optimized halves

// The units arrive in the latency-optimized format with free headers and CRCs, framed in halves
// as the deformatter frames them. Stack 0 is open. The proof checks which halves leave, not the
// numbering, which lk_rxretry_prop covers in standard format.
module lk_rxretry_halves_prop #(
    parameter int MODULES = 2
) (
    input logic clk,
    input logic rst,
    input logic r2_valid,
    input logic [2048*MODULES-1:0] r2_data,
    input logic [64*MODULES-1:0] r2_hdr,
    input logic [4*MODULES-1:0] r2_crc_ok,
    input logic [1:0] r2_part,
    input logic raw_reset_seen,
    input logic raw_active,
    input logic tx_ack_done,
    input logic [7:0] tx_ack_done_num,
    input logic tx_ack_done_nak,
    input logic nak_take
);

  localparam int LANES = 4 * MODULES;
  localparam [2:0] FMT_LAT = 3'd2;
  localparam [1:0] TYPE_NOP = 2'd0;
  localparam [1:0] TYPE_PAYLOAD = 2'd1;
  localparam [LANES-1:0] HEAD_LANES = {MODULES{4'b0011}};
  localparam [LANES-1:0] TAIL_LANES = {MODULES{4'b1100}};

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

  lk_rxretry #(
      .MODULES(MODULES)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .r2_valid       (r2_valid),
      .r2_data        (r2_data),
      .r2_hdr         (r2_hdr),
      .r2_crc_ok      (r2_crc_ok),
      .r2_part        (r2_part),
      .cfg_fmt        (FMT_LAT),
      .cfg_retry      (1'b1),
      .cfg_stack_en   (2'b01),
      .stack_rx_open  (2'b01),
      .stack_rx_consume(2'b00),
      .raw_reset_seen (raw_reset_seen),
      .raw_active     (raw_active),
      .tx_ack_done    (tx_ack_done),
      .tx_ack_done_num(tx_ack_done_num),
      .tx_ack_done_nak(tx_ack_done_nak),
      .tx_nak_sampled (nak_take && ack_nak),
      .r3_valid       (r3_valid),
      .r3_data        (r3_data),
      .r3_lane_deliver(r3_lane_deliver),
      .r3_lane_stack  (r3_lane_stack),
      .r3_slot_valid  (r3_slot_valid),
      .r3_slot_kind   (r3_slot_kind),
      .r3_slot_stack  (r3_slot_stack),
      .ack_num        (ack_num),
      .ack_nak        (ack_nak),
      .ack_req        (ack_req),
      .rx_ack_valid   (rx_ack_valid),
      .rx_ack_num     (rx_ack_num),
      .rx_ack_nak     (rx_ack_nak)
  );

  // Start in reset
  logic started = 1'b0;
  logic rst_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_q   <= rst;
  end

  always_comb begin
    if (!started) assume (rst);
    if (raw_reset_seen) assume (!raw_active);
    if (r2_valid) assume (raw_active && (r2_part != 2'b00));
    if (rst || rst_q) assume (!r2_valid);
  end

  // Frame the halves as the deformatter does
  // A tail alone closes the open flit and a head alone opens one. A beat with both closes the
  // open flit, if any, and then opens the next one or carries it whole.
  logic open_q;
  logic unit;

  assign unit = r2_valid && !raw_reset_seen;

  always_comb begin
    if (unit && (r2_part == 2'b10)) assume (open_q);
    if (unit && (r2_part == 2'b01)) assume (!open_q);
  end

  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen || !raw_active) open_q <= 1'b0;
    else if (unit) open_q <= r2_part[0] && (open_q || !r2_part[1]);
  end

  // Judge each module's halves
  logic [MODULES-1:0] first_ok;
  logic [MODULES-1:0] second_ok;
  logic [MODULES-1:0] payload;
  logic [MODULES-1:0] open_payload;
  logic [LANES-1:0] open_lanes;
  logic numkind_bad;
  logic head;
  logic lead_tail;
  logic [MODULES-1:0] open_payload_q;
  logic [LANES-1:0] open_lanes_q;

  genvar slot;
  generate
    for (slot = 0; slot < MODULES; slot = slot + 1) begin : g_slot
      logic [15:0] header;

      assign header = r2_hdr[64*slot+:16];
      assign first_ok[slot] = r2_crc_ok[4*slot] &&
          ((header[1:0] == TYPE_PAYLOAD) || (header[1:0] == TYPE_NOP));
      assign second_ok[slot] = r2_crc_ok[4*slot+1];
      assign payload[slot] = (header[1:0] == TYPE_PAYLOAD);
      assign open_payload[slot] = payload[slot] && !header[2];
      assign open_lanes[4*slot+:4] = {4{open_payload[slot]}};
    end
  endgenerate

  assign numkind_bad = (payload != '0) && r2_hdr[3];
  assign head = unit && r2_part[0];
  assign lead_tail = unit && r2_part[1] && open_q;

  always_ff @(posedge clk) begin
    if (head && !(r2_part[1] && !open_q)) open_payload_q <= open_payload;
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) open_lanes_q[i] = open_payload_q[i/4];
  end

  // Note the beat that the outputs answer
  logic head_q;
  logic whole_q;
  logic tail_q;
  logic lead_tail_q;
  logic pair_ok_q;
  logic second_pair_ok_q;
  logic [LANES-1:0] head_lanes_q;
  logic [LANES-1:0] tail_lanes_q;
  logic [7:0] number_q;
  logic [MODULES-1:0] first_ok_q;
  logic [7:0] ack_num_q;
  logic raw_reset_q;

  always_ff @(posedge clk) begin
    raw_reset_q      <= raw_reset_seen;
    head_q           <= head;
    whole_q          <= head && r2_part[1] && !open_q;
    tail_q           <= unit && r2_part[1];
    lead_tail_q      <= lead_tail;
    pair_ok_q        <= (first_ok == '1) && !numkind_bad;
    second_pair_ok_q <= (second_ok == '1);
    head_lanes_q     <= open_lanes & HEAD_LANES;
    tail_lanes_q     <= (lead_tail ? open_lanes_q : open_lanes) & TAIL_LANES;
    number_q         <= r2_hdr[11:4];
    first_ok_q       <= first_ok;
    ack_num_q        <= ack_num;
  end

  // Check that first halves leave as a pair and second halves as a pair
  logic [LANES-1:0] heads_out;
  logic [LANES-1:0] tails_out;
  logic advanced;

  assign heads_out = r3_lane_deliver & HEAD_LANES;
  assign tails_out = r3_lane_deliver & TAIL_LANES;
  assign advanced = ack_num != ack_num_q;

  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      if (heads_out != '0) begin
        assert (head_q && pair_ok_q);
        assert (heads_out == head_lanes_q);
        assert ((number_q == ack_num + 8'd1) || (advanced && (number_q == ack_num)));
      end
      if (tails_out != '0) begin
        assert (tail_q && second_pair_ok_q);
        assert (tails_out == tail_lanes_q);
      end
      if (advanced && !raw_reset_q) begin
        assert (tail_q && second_pair_ok_q && (ack_num == ack_num_q + 8'd1));
      end
      if (head_q && !pair_ok_q) assert (heads_out == '0);
    end
  end

  // Reach a pair released ahead of its tails, its tails, and a pair with one failing half
  always_ff @(posedge clk) begin
    if (started && !rst && !rst_q) begin
      cover (head_q && !whole_q && (heads_out == {4'b0011, 4'b0011}));
      cover (lead_tail_q && (tails_out == {4'b1100, 4'b1100}) && advanced);
      cover (head_q && (head_lanes_q == {4'b0011, 4'b0011}) && !pair_ok_q && first_ok_q[0]);
      cover (lead_tail_q && !second_pair_ok_q && (tail_lanes_q == {4'b1100, 4'b1100}));
    end
  end

  // Strengthen the induction
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (u_dut.half_open_reg == open_q);
      if (!rst_q) assert (u_dut.retry_reg && u_dut.fmt_lat_reg && !u_dut.fmt_68b_reg);
      assert (u_dut.expected_reg == ack_num + 8'd1);
      assert (u_dut.expected_inc_reg == ack_num + 8'd2);
      if (u_dut.marker_valid_reg) assert (u_dut.marker_num_reg == u_dut.expected_reg);
      if (open_q) begin
        for (int m = 0; m < MODULES; m++) begin
          assert (open_payload_q[m] == u_dut.g_open_link.open_deliver_reg[m]);
        end
      end
    end
  end

endmodule
