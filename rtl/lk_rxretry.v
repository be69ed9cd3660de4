// Receive retry

module lk_rxretry (
    clk,
    rst,
    r2_valid,
    r2_data,
    r2_hdr,
    r2_crc_ok,
    r2_part,
    cfg_fmt,
    cfg_retry,
    cfg_stack_en,
    stack_rx_open,
    stack_rx_consume,
    raw_reset_seen,
    raw_active,
    tx_ack_done,
    tx_ack_done_num,
    tx_ack_done_nak,
    r3_valid,
    r3_data,
    r3_lane_deliver,
    r3_lane_stack,
    r3_slot_valid,
    r3_slot_kind,
    r3_slot_stack,
    ack_num,
    ack_nak,
    ack_req,
    rx_ack_valid,
    rx_ack_num,
    rx_ack_nak,
    rx_credit_valid,
    rx_credit_low,
    rx_credit_full_valid,
    rx_credit_full,
    ce_seq_gap,
    ue_closed_stack,
    ev_nak_sent
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam HDR4_W = `LK_LANES * `LK_HDR_W;
  localparam SEQ_W = `LK_SEQ_W;
  localparam CREDIT_LOW_W = 3;
  localparam CREDIT_FULL_W = `LK_NOP_CREDIT_W;

  // Lane masks of a 256B flit's halves
  localparam [LANES-1:0] LANES_ALL = 4'b1111;
  localparam [LANES-1:0] LANES_FIRST = 4'b0011;
  localparam [LANES-1:0] LANES_SECOND = 4'b1100;

  input wire clk;
  input wire rst;
  input wire r2_valid;
  input wire [`LK_DATA_W-1:0] r2_data;
  input wire [HDR4_W-1:0] r2_hdr;
  input wire [LANES-1:0] r2_crc_ok;
  input wire [1:0] r2_part;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire cfg_retry;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] stack_rx_open;
  input wire [1:0] stack_rx_consume;
  input wire raw_reset_seen;
  input wire raw_active;
  input wire tx_ack_done;
  input wire [SEQ_W-1:0] tx_ack_done_num;
  input wire tx_ack_done_nak;
  output wire r3_valid;
  output wire [`LK_DATA_W-1:0] r3_data;
  output wire [LANES-1:0] r3_lane_deliver;
  output wire [LANES-1:0] r3_lane_stack;
  output wire [LANES-1:0] r3_slot_valid;
  output wire [KIND_BITS-1:0] r3_slot_kind;
  output wire [LANES-1:0] r3_slot_stack;
  output wire [SEQ_W-1:0] ack_num;
  output wire ack_nak;
  output wire ack_req;
  output wire rx_ack_valid;
  output wire [SEQ_W-1:0] rx_ack_num;
  output wire rx_ack_nak;
  output wire rx_credit_valid;
  output wire [CREDIT_LOW_W-1:0] rx_credit_low;
  output wire rx_credit_full_valid;
  output wire [CREDIT_FULL_W-1:0] rx_credit_full;
  output wire ce_seq_gap;
  output wire ue_closed_stack;
  output wire ev_nak_sent;

  // Sequence and episode state
  reg [SEQ_W-1:0] expected_reg;
  reg [SEQ_W-1:0] ack_num_reg;
  reg [SEQ_W-1:0] done_ack_reg;
  reg episode_reg;
  reg nak_pending_reg;
  reg ack_force_reg;
  reg last_valid_reg;
  reg [SEQ_W-1:0] last_num_reg;

  // Latency-optimized halves
  reg marker_valid_reg;
  reg [SEQ_W-1:0] marker_reg;
  reg half_open_reg;
  reg half_stack_reg;

  // R3 register
  reg r3_valid_reg;
  reg [`LK_DATA_W-1:0] r3_data_reg;
  reg [LANES-1:0] r3_lane_deliver_reg;
  reg [LANES-1:0] r3_lane_stack_reg;
  reg [LANES-1:0] r3_slot_valid_reg;
  reg [KIND_BITS-1:0] r3_slot_kind_reg;
  reg [LANES-1:0] r3_slot_stack_reg;
  reg rx_ack_valid_reg;
  reg [SEQ_W-1:0] rx_ack_num_reg;
  reg rx_ack_nak_reg;
  reg rx_credit_valid_reg;
  reg [CREDIT_LOW_W-1:0] rx_credit_low_reg;
  reg rx_credit_full_valid_reg;
  reg [CREDIT_FULL_W-1:0] rx_credit_full_reg;
  reg ce_seq_gap_reg;
  reg ue_closed_stack_reg;
  reg ev_nak_sent_reg;

  wire retry_on;
  wire fmt_68b;
  wire fmt_lat;
  wire raw_stack;

  // Split the header of each lane
  wire [LANES-1:0] lane_payload;
  wire [LANES-1:0] lane_stack;
  wire [LANES-1:0] lane_ack_kind;
  wire [LANES-1:0] lane_nak;
  wire [SEQ_W-1:0] lane_num[0:LANES-1];
  wire [CREDIT_LOW_W-1:0] lane_credit[0:LANES-1];
  // A 68B lane holds only the payload, so its NOP body starts at bit 0
  wire [CREDIT_FULL_W-1:0] lane_nop_credit[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hdr
      wire [`LK_HDR_W-1:0] hdr = r2_hdr[lane*`LK_HDR_W+:`LK_HDR_W];
      assign lane_payload[lane] = hdr[`LK_HDR_TYPE] == `LK_TYPE_PAYLOAD;
      assign lane_stack[lane] = hdr[`LK_HDR_STACK];
      assign lane_ack_kind[lane] = hdr[`LK_HDR_NUMKIND] == `LK_NUMKIND_ACK;
      assign lane_nak[lane] = hdr[`LK_HDR_NAK];
      assign lane_num[lane] = hdr[`LK_HDR_NUM];
      assign lane_credit[lane] = hdr[`LK_HDR_CREDIT];
      assign lane_nop_credit[lane] = r2_data[lane*`LK_LANE_W+:CREDIT_FULL_W];
    end
  endgenerate

  assign retry_on  = cfg_retry && (cfg_fmt != `LK_FMT_RAW);
  assign fmt_68b   = cfg_fmt == `LK_FMT_68B;
  assign fmt_lat   = (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);
  assign raw_stack = !cfg_stack_en[0] && cfg_stack_en[1];

  // Drop a unit that completes as the raw interface leaves Active
  // R3 is cleared in that cycle, so the unit must not move the expected
  // number either. It is replayed after the retrain.
  wire r2_live = r2_valid && raw_active;

  // Find the unit's header and its number
  // A 256B flit's header sits in its first half, so a second half that
  // arrives alone goes with the first half that opened it. A 68B group
  // carries its explicit number in lane 0 and is good only as a whole.
  wire unit_in = r2_live && retry_on;
  wire head_in = unit_in && (fmt_68b || r2_part[0]);
  wire tail_alone = unit_in && fmt_lat && (r2_part == 2'b10);
  wire head_ok = fmt_68b ? (&r2_crc_ok) : r2_crc_ok[0];
  wire tail_ok = fmt_lat ? r2_crc_ok[1] : r2_crc_ok[0];
  wire head_unit = fmt_68b ? (|lane_payload) : lane_payload[0];
  wire head_explicit = fmt_68b || !lane_ack_kind[0];
  wire [SEQ_W-1:0] head_num = head_explicit ? lane_num[0] : (last_num_reg + 1'b1);
  wire num_known = head_explicit || (last_valid_reg && !episode_reg);
  wire [SEQ_W-1:0] head_dist = head_num - expected_reg;
  wire is_next = num_known && (head_dist == {SEQ_W{1'b0}});
  wire is_dup = num_known && head_dist[SEQ_W-1];

  // Judge the stacks of the unit
  // A 68B group is refused if any payload lane's stack is refused.
  wire [LANES-1:0] lane_open;
  wire [LANES-1:0] lane_refused;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_stack
      assign lane_open[lane] = stack_rx_open[lane_stack[lane]];
      assign lane_refused[lane] = lane_payload[lane] && !stack_rx_open[lane_stack[lane]] &&
          !stack_rx_consume[lane_stack[lane]];
    end
  endgenerate

  wire head_refused = fmt_68b ? (|lane_refused) : lane_refused[0];

  // Classify the unit that carries a header
  wire good_head_unit = head_in && head_ok && head_unit;
  wire take_next = good_head_unit && is_next && (!episode_reg || head_explicit);
  wire accept_head = take_next && !head_refused;
  wire refuse_head = take_next && head_refused;
  wire dup_head = good_head_unit && is_dup;
  wire gap_head = good_head_unit && !episode_reg && !is_next && !is_dup;
  wire bad_head = head_in && !head_ok;

  // Place the halves of a latency-optimized flit
  // The first half is released at once unless the marker shows it was
  // released before. The expected number moves only with the second half.
  wire first_released = marker_valid_reg && (marker_reg == head_num);
  wire whole_in = !fmt_lat || (r2_part == 2'b11);
  wire head_tail_ok = whole_in && tail_ok;
  wire head_tail_bad = fmt_lat && whole_in && !tail_ok;
  wire complete_head = accept_head && (!fmt_lat || head_tail_ok);
  wire open_half = accept_head && fmt_lat && (r2_part == 2'b01);
  wire complete_tail = tail_alone && half_open_reg && tail_ok;
  wire bad_tail = (tail_alone && half_open_reg && !tail_ok) || (accept_head && head_tail_bad);
  wire advance = complete_head || complete_tail;

  // Start an error episode
  // A flit can end one episode with its first half and open the next with a
  // failed second half, which then needs a NAK of its own.
  wire episode_cause = bad_head || gap_head || bad_tail;
  wire episode_start = episode_cause && (!episode_reg || take_next);

  // Choose the lanes to deliver
  reg [LANES-1:0] deliver;
  reg [LANES-1:0] out_stack;

  always @* begin
    deliver   = {LANES{1'b0}};
    out_stack = {LANES{lane_stack[0]}};
    if (!retry_on) begin
      deliver   = r2_live ? LANES_ALL : {LANES{1'b0}};
      out_stack = {LANES{raw_stack}};
    end else if (fmt_68b) begin
      out_stack = lane_stack;
      if (accept_head) begin
        deliver = lane_payload & lane_open;
      end
    end else if (tail_alone) begin
      out_stack = {LANES{half_stack_reg}};
      if (complete_tail && stack_rx_open[half_stack_reg]) begin
        deliver = LANES_SECOND;
      end
    end else if (accept_head && lane_open[0]) begin
      if (!fmt_lat) begin
        deliver = LANES_ALL;
      end else begin
        deliver = (first_released ? {LANES{1'b0}} : LANES_FIRST) |
            (head_tail_ok ? LANES_SECOND : {LANES{1'b0}});
      end
    end
  end

  // Take partner acks and credits from good headers
  // In a 68B group the later ack lane wins. A NAK seen only in lane 1 was
  // already answered by an earlier header.
  reg ack_seen;
  reg [SEQ_W-1:0] ack_seen_num;
  reg ack_seen_nak;
  reg credit_seen;
  reg [CREDIT_LOW_W-1:0] credit_seen_low;
  reg full_seen;
  reg [CREDIT_FULL_W-1:0] full_seen_count;
  integer scan;

  always @* begin
    ack_seen = 1'b0;
    ack_seen_num = lane_num[0];
    ack_seen_nak = 1'b0;
    credit_seen = 1'b0;
    credit_seen_low = lane_credit[0];
    full_seen = 1'b0;
    full_seen_count = lane_nop_credit[0];
    if (head_in) begin
      for (scan = 0; scan < LANES; scan = scan + 1) begin
        if ((scan == 0 || fmt_68b) && r2_crc_ok[scan]) begin
          if (lane_ack_kind[scan]) begin
            ack_seen = 1'b1;
            ack_seen_num = lane_num[scan];
            ack_seen_nak = lane_nak[scan];
          end
          credit_seen = 1'b1;
          credit_seen_low = lane_credit[scan];
          if (!lane_payload[scan]) begin
            full_seen = 1'b1;
            full_seen_count = fmt_68b ? lane_nop_credit[scan] :
                r2_data[`LK_NOP_CREDIT_LSB+:CREDIT_FULL_W];
          end
        end
      end
    end
  end

  // Report every good slot for the partner checks
  reg [LANES-1:0] slot_valid;
  reg [KIND_BITS-1:0] slot_kind;
  integer slot;

  always @* begin
    slot_valid = {LANES{1'b0}};
    slot_kind  = {KIND_BITS{1'b0}};
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      slot_kind[slot*`LK_KIND_W+:`LK_KIND_W] = lane_payload[slot] ? `LK_KIND_PAYLOAD :
          `LK_KIND_ACKNOP;
    end
    if (!retry_on) begin
      slot_valid[0] = r2_live;
      slot_kind[`LK_KIND_W-1:0] = `LK_KIND_PAYLOAD;
    end else if (head_in) begin
      slot_valid = fmt_68b ? r2_crc_ok : {{LANES - 1{1'b0}}, r2_crc_ok[0]};
    end
  end

  // Clear a NAK once a header that carried it for this episode has left
  wire nak_left = tx_ack_done && tx_ack_done_nak &&
      (!episode_reg || (tx_ack_done_num == ack_num_reg));

  // Update the sequence state
  // A duplicate forces the ack out again even inside an episode: otherwise a
  // lost ack and a lost NAK leave both sides waiting on each other.
  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      expected_reg    <= {SEQ_W{1'b0}};
      ack_num_reg     <= {SEQ_W{1'b1}};
      done_ack_reg    <= {SEQ_W{1'b1}};
      episode_reg     <= 1'b0;
      nak_pending_reg <= 1'b0;
      ack_force_reg   <= 1'b0;
      last_valid_reg  <= 1'b0;
      last_num_reg    <= {SEQ_W{1'b0}};
    end else begin
      if (advance) begin
        expected_reg <= expected_reg + 1'b1;
        ack_num_reg  <= expected_reg;
      end

      if (tx_ack_done) begin
        done_ack_reg <= tx_ack_done_num;
      end

      if (episode_cause) begin
        episode_reg <= 1'b1;
      end else if (take_next) begin
        episode_reg <= 1'b0;
      end

      if (episode_start) begin
        nak_pending_reg <= 1'b1;
      end else if (nak_left) begin
        nak_pending_reg <= 1'b0;
      end

      if (dup_head) begin
        ack_force_reg <= 1'b1;
      end else if (tx_ack_done) begin
        ack_force_reg <= 1'b0;
      end

      if (episode_cause) begin
        last_valid_reg <= 1'b0;
      end else if (good_head_unit && (take_next || (!episode_reg && is_dup))) begin
        last_valid_reg <= 1'b1;
        last_num_reg   <= head_num;
      end
    end
  end

  // Keep the latency-optimized marker and open half
  // The marker survives a retrain, so a replayed flit delivers only its
  // second half. The open half does not, because its second half was flushed.
  always @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      marker_valid_reg <= 1'b0;
      marker_reg       <= {SEQ_W{1'b0}};
      half_open_reg    <= 1'b0;
      half_stack_reg   <= 1'b0;
    end else begin
      if (advance) begin
        marker_valid_reg <= 1'b0;
      end else if (accept_head && fmt_lat) begin
        marker_valid_reg <= 1'b1;
        marker_reg       <= head_num;
      end

      if (!raw_active || head_in || tail_alone) begin
        half_open_reg <= open_half;
      end
      if (open_half) begin
        half_stack_reg <= lane_stack[0];
      end
    end
  end

  // Register R3
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      r3_valid_reg             <= 1'b0;
      r3_lane_deliver_reg      <= {LANES{1'b0}};
      r3_slot_valid_reg        <= {LANES{1'b0}};
      rx_ack_valid_reg         <= 1'b0;
      rx_credit_valid_reg      <= 1'b0;
      rx_credit_full_valid_reg <= 1'b0;
      ce_seq_gap_reg           <= 1'b0;
      ue_closed_stack_reg      <= 1'b0;
    end else begin
      r3_valid_reg             <= r2_live;
      r3_lane_deliver_reg      <= deliver;
      r3_slot_valid_reg        <= slot_valid;
      rx_ack_valid_reg         <= ack_seen;
      rx_credit_valid_reg      <= credit_seen;
      rx_credit_full_valid_reg <= full_seen;
      ce_seq_gap_reg           <= gap_head && !episode_reg;
      ue_closed_stack_reg      <= refuse_head;
    end
  end

  always @(posedge clk) begin
    if (r2_valid) begin
      r3_data_reg       <= r2_data;
      r3_lane_stack_reg <= out_stack;
      r3_slot_kind_reg  <= slot_kind;
      r3_slot_stack_reg <= lane_stack;
    end
    if (ack_seen) begin
      rx_ack_num_reg <= ack_seen_num;
      rx_ack_nak_reg <= ack_seen_nak;
    end
    if (credit_seen) begin
      rx_credit_low_reg <= credit_seen_low;
    end
    if (full_seen) begin
      rx_credit_full_reg <= full_seen_count;
    end
  end

  // Count NAK headers sent
  always @(posedge clk) begin
    if (rst) begin
      ev_nak_sent_reg <= 1'b0;
    end else begin
      ev_nak_sent_reg <= tx_ack_done && tx_ack_done_nak;
    end
  end

  assign r3_valid = r3_valid_reg;
  assign r3_data = r3_data_reg;
  assign r3_lane_deliver = r3_lane_deliver_reg;
  assign r3_lane_stack = r3_lane_stack_reg;
  assign r3_slot_valid = r3_slot_valid_reg;
  assign r3_slot_kind = r3_slot_kind_reg;
  assign r3_slot_stack = r3_slot_stack_reg;
  assign ack_num = ack_num_reg;
  assign ack_nak = nak_pending_reg;
  assign ack_req = (ack_num_reg != done_ack_reg) || nak_pending_reg || ack_force_reg;
  assign rx_ack_valid = rx_ack_valid_reg;
  assign rx_ack_num = rx_ack_num_reg;
  assign rx_ack_nak = rx_ack_nak_reg;
  assign rx_credit_valid = rx_credit_valid_reg;
  assign rx_credit_low = rx_credit_low_reg;
  assign rx_credit_full_valid = rx_credit_full_valid_reg;
  assign rx_credit_full = rx_credit_full_reg;
  assign ce_seq_gap = ce_seq_gap_reg;
  assign ue_closed_stack = ue_closed_stack_reg;
  assign ev_nak_sent = ev_nak_sent_reg;

endmodule
