// Lane queue proof

module lk_txqueue_prop (
    input logic clk,
    input logic rst,
    input logic fmt_68b,
    input logic stack_open,
    input logic drain,
    input logic flush,
    input logic pause,
    input logic s_valid,
    input logic [2047:0] s_data,
    input logic [3:0] s_lane_valid,
    input logic [2:0] pop_count,
    input logic pick,
    input logic [1:0] pick_lane,
    input logic pick_value
);

  localparam LANES = 4;
  localparam LANE_W = 512;
  localparam MARK_BIT = 0;
  localparam VALUE_BIT = LANE_W - 1;
  localparam SLOTS = 8;
  localparam ROOM_LIMIT = SLOTS - LANES;

  logic s_ready;
  logic [2047:0] head_data;
  logic [2:0] head_count;
  logic [4:0] head_count_onehot;
  logic queue_empty;

  lk_txqueue u_dut (
      .clk              (clk),
      .rst              (rst),
      .fmt_68b          (fmt_68b),
      .stack_open       (stack_open),
      .drain            (drain),
      .flush            (flush),
      .pause            (pause),
      .s_valid          (s_valid),
      .s_ready          (s_ready),
      .s_data           (s_data),
      .s_lane_valid     (s_lane_valid),
      .pop_onehot       (5'd1 << pop_count),
      .head_data        (head_data),
      .head_count       (head_count),
      .head_count_onehot(head_count_onehot),
      .empty            (queue_empty)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Count the lanes of the offered beat
  logic [2:0] beat_lanes;
  logic accept;
  logic [2:0] push_count;

  always_comb begin
    if (!fmt_68b) beat_lanes = 3'd4;
    else begin
      case (s_lane_valid)
        4'b0001: beat_lanes = 3'd1;
        4'b0011: beat_lanes = 3'd2;
        4'b0111: beat_lanes = 3'd3;
        default: beat_lanes = 3'd4;
      endcase
    end
  end

  assign accept = s_valid && s_ready;
  assign push_count = accept ? beat_lanes : 3'd0;

  // Follow one lane, picked at an arbitrary time
  logic fmt_q;
  logic open_q;
  logic send_open;
  logic send_open_q;
  logic pause_q;
  logic rst_q;
  logic picked_q;
  logic tracking_q;
  logic [3:0] ahead_q;
  logic value_q;
  logic [3:0] count_q;
  logic pick_now;
  logic [LANES-1:0] in_mark;
  logic [LANES-1:0] head_mark;
  logic [LANES-1:0] head_value;
  logic [LANES-1:0] expect_mark;
  logic [3:0] pick_ahead;
  logic leaves;
  logic [2:0] head_expect;

  assign pick_now = pick && !picked_q && accept && !flush && ({1'b0, pick_lane} < beat_lanes);
  assign pick_ahead = count_q + {2'b00, pick_lane};
  assign leaves = tracking_q && (ahead_q < {1'b0, pop_count});

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign in_mark[lane] = s_data[lane*LANE_W+MARK_BIT];
      assign head_mark[lane] = head_data[lane*LANE_W+MARK_BIT];
      assign head_value[lane] = head_data[lane*LANE_W+VALUE_BIT];
      assign expect_mark[lane] = (count_q == 4'd0) ?
          (pick_now && (pick_lane == lane)) : (tracking_q && (ahead_q == lane));
    end
  endgenerate

  // Constrain the environment
  always_comb begin
    if (started) assume (fmt_68b == fmt_q);
    if (s_valid && fmt_68b) begin
      assume ((s_lane_valid == 4'b0001) || (s_lane_valid == 4'b0011) ||
              (s_lane_valid == 4'b0111) || (s_lane_valid == 4'b1111));
    end
    assume (pop_count <= head_count);
    for (int i = 0; i < LANES; i++) begin
      if (accept && (i < beat_lanes)) assume (in_mark[i] == (pick_now && (pick_lane == i)));
    end
    if (pick_now) assume (s_data[pick_lane*LANE_W+VALUE_BIT] == pick_value);
  end

  // Update the reference occupancy and the picked lane's place
  always_ff @(posedge clk) begin
    fmt_q <= fmt_68b;
    open_q <= stack_open;
    send_open_q <= send_open;
    pause_q <= pause;
    rst_q <= rst;
    if (rst) begin
      count_q    <= 4'd0;
      picked_q   <= 1'b0;
      tracking_q <= 1'b0;
      ahead_q    <= 4'd0;
      value_q    <= 1'b0;
    end else begin
      count_q <= flush ? 4'd0 : count_q + {1'b0, push_count} - {1'b0, pop_count};
      if (pick_now) begin
        picked_q   <= 1'b1;
        value_q    <= pick_value;
        tracking_q <= (pick_ahead >= {1'b0, pop_count});
        ahead_q    <= pick_ahead - {1'b0, pop_count};
      end else if (tracking_q) begin
        tracking_q <= !leaves && !flush;
        ahead_q    <= ahead_q - {1'b0, pop_count};
      end
    end
  end

  // Check occupancy, ready and the head
  // A closed port still sends its queued lanes while the queue drains.
  assign send_open = stack_open || drain;

  always_comb begin
    if (!started || rst) head_expect = 3'd0;
    else if (!send_open || flush) head_expect = 3'd0;
    else if (count_q == 4'd0) head_expect = push_count;
    else if (count_q >= 4'd4) head_expect = 3'd4;
    else head_expect = count_q[2:0];
  end

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (count_q <= SLOTS);
      assert (head_count == head_expect);
      assert (queue_empty == (count_q == 4'd0));
      if (!flush && (stack_open == open_q) && (send_open == send_open_q)) begin
        assert (head_count_onehot == (5'd1 << head_count));
      end
      if (!send_open_q) assert (head_count_onehot == 5'd1);
      assert (!s_ready || (!rst_q && open_q && stack_open && !pause_q && (count_q <= ROOM_LIMIT)));
      assert (s_ready || rst_q || !open_q || !stack_open || pause_q || (count_q > ROOM_LIMIT));
      assert (!tracking_q || (ahead_q < count_q));
      for (int i = 0; i < LANES; i++) begin
        if (i < head_count) assert (head_mark[i] == expect_mark[i]);
      end
      if (leaves) assert (head_value[ahead_q[1:0]] == value_q);
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (count_q == SLOTS);
      cover (leaves && (ahead_q == 4'd3) && fmt_68b);
      cover (tracking_q && (ahead_q == 4'd7));
      cover (pick_now && (count_q == 4'd0) && (pop_count > {1'b0, pick_lane}));
      cover (tracking_q && flush);
      cover (leaves && drain && !stack_open);
      cover (!s_ready && open_q && stack_open && !rst_q);
      cover (!s_ready && pause_q && open_q && stack_open && !rst_q && (count_q == 4'd0));
    end
  end

  // Strengthen the induction
  // The queue's registers follow the reference occupancy, and the picked lane sits at its place
  // behind the read pointer with its value, while no other queued lane carries the marker.
  logic [511:0] slot_lane[8];

  genvar slot;
  genvar slice;
  generate
    for (slot = 0; slot < 8; slot = slot + 1) begin : g_slot_view
      for (slice = 0; slice < 8; slice = slice + 1) begin : g_slice_view
        assign slot_lane[slot][slice*64+:64] = u_dut.g_slice[slice].u_slice.g_slot[slot].lane_reg;
      end
    end
  endgenerate

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (u_dut.u_ctl.count_reg == count_q);
      if (tracking_q) assert (picked_q);
      assert (u_dut.u_ctl.wr_ptr_reg == (u_dut.u_ctl.rd_ptr_reg + count_q[2:0]));
      if (!rst_q) begin
        assert (u_dut.u_ctl.open_reg == send_open_q);
        assert (u_dut.u_ctl.ready_reg == (open_q && !pause_q && (count_q <= ROOM_LIMIT)));
      end else begin
        assert (!u_dut.u_ctl.ready_reg && !u_dut.u_ctl.open_reg);
      end
      for (int j = 0; j < 8; j++) begin
        logic [2:0] offset;
        offset = 3'(j) - u_dut.u_ctl.rd_ptr_reg;
        if ({1'b0, offset} < count_q) begin
          assert (slot_lane[j][MARK_BIT] == (tracking_q && (ahead_q == {1'b0, offset})));
          if (tracking_q && (ahead_q == {1'b0, offset}))
            assert (slot_lane[j][VALUE_BIT] == value_q);
        end
      end
    end
  end

endmodule
