// Receive retry checker

module lk_rxretry_chk (
    input logic       clk,
    input logic       rst,
    input logic       raw_reset_seen,
    input logic       retry_on,
    input logic       fmt_lat,
    input logic       fmt_68b,
    input logic [7:0] expected,
    input logic [7:0] ack_num,
    input logic       advance,
    input logic       episode,
    input logic       episode_start,
    input logic       take_next,
    input logic       nak_pending,
    input logic       r3_valid,
    input logic [3:0] r3_lane_deliver
);

  logic live_reg;

  always_ff @(posedge clk) begin
    live_reg <= !rst;
  end

  // Expected number and ack
  a_advance_by_one :
  assert property (@(posedge clk) disable iff (rst || raw_reset_seen || !live_reg)
      expected != $past(
      expected
  ) |-> $past(
      advance
  ) && (expected == $past(
      expected
  ) + 8'd1))
  else $error("lk_rxretry: expected number moved by other than one accepted unit");

  a_ack_value :
  assert property (@(posedge clk) disable iff (rst) ack_num == expected - 8'd1)
  else $error("lk_rxretry: ack value is not the last unit received in order");

  // One NAK per episode: the request rises only where an episode begins,
  // and an open episode begins no second one unless a unit ended it
  a_nak_at_episode :
  assert property (@(posedge clk) disable iff (rst || raw_reset_seen || !live_reg) $rose(
      nak_pending
  ) |-> $past(
      episode_start
  ))
  else $error("lk_rxretry: NAK requested outside an episode start");

  a_one_start :
  assert property (@(posedge clk) disable iff (rst) episode_start && episode |-> take_next)
  else $error("lk_rxretry: second NAK in one episode");

  a_episode_open :
  assert property (@(posedge clk) disable iff (rst || raw_reset_seen || !live_reg) $past(
      episode_start
  ) |-> episode)
  else $error("lk_rxretry: episode start did not open an episode");

  // Deliveries
  a_half_lanes :
  assert property (@(posedge clk) disable iff (rst) r3_valid && retry_on && !fmt_68b |->
      r3_lane_deliver inside {4'b0000, 4'b0011, 4'b1100, 4'b1111})
  else $error("lk_rxretry: 256B flit delivered with a partial half");

  a_whole_flit :
  assert property (@(posedge clk) disable iff (rst) r3_valid && retry_on && !fmt_68b && !fmt_lat |->
      r3_lane_deliver inside {4'b0000, 4'b1111})
  else $error("lk_rxretry: standard flit delivered in halves");

  c_episode :
  cover property (@(posedge clk) disable iff (rst) episode_start);
  c_episode_end :
  cover property (@(posedge clk) disable iff (rst) episode && take_next);

endmodule

bind lk_rxretry lk_rxretry_chk u_lk_rxretry_chk (
    .clk            (clk),
    .rst            (rst),
    .raw_reset_seen (raw_reset_seen),
    .retry_on       (retry_on),
    .fmt_lat        (fmt_lat),
    .fmt_68b        (fmt_68b),
    .expected       (expected_reg),
    .ack_num        (ack_num_reg),
    .advance        (advance),
    .episode        (episode_reg),
    .episode_start  (episode_start),
    .take_next      (take_next),
    .nak_pending    (nak_pending_reg),
    .r3_valid       (r3_valid_reg),
    .r3_lane_deliver(r3_lane_deliver_reg)
);
