// Receive retry stage checker

module lk_rxretry_chk #(
    parameter int MODULES = 1
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    r2_valid,
    input logic [16*4*MODULES-1:0] r2_hdr,
    input logic [   4*MODULES-1:0] r2_crc_ok,
    input logic [             1:0] r2_part,
    input logic [             2:0] cfg_fmt,
    input logic                    cfg_retry,
    input logic [             1:0] stack_rx_open,
    input logic                    raw_reset_seen,
    input logic                    raw_active,
    input logic                    tx_ack_done,
    input logic [             7:0] tx_ack_done_num,
    input logic                    tx_ack_done_nak,
    input logic                    tx_nak_sampled,
    input logic                    r3_valid,
    input logic [   4*MODULES-1:0] r3_lane_deliver,
    input logic [   4*MODULES-1:0] r3_slot_valid,
    input logic [   8*MODULES-1:0] r3_slot_kind,
    input logic [             7:0] ack_num,
    input logic                    ack_nak,
    input logic                    ack_req,
    input logic                    rx_ack_valid,
    input logic [     MODULES-1:0] rx_credit_valid,
    input logic [     MODULES-1:0] rx_credit_full_valid,
    input logic                    ce_seq_gap,
    input logic                    ue_closed_stack,
    input logic                    ev_nak_sent,
    input logic [             7:0] expected,
    input logic                    episode,
    input logic                    episode_start,
    input logic                    head_end,
    input logic                    nak_pending,
    input logic                    nak_sampled,
    input logic                    ack_force,
    input logic [             7:0] last_done,
    input logic                    marker_valid,
    input logic [             7:0] marker_num,
    input logic                    half_open
);

  `include "lk_defs.vh"

  localparam int Lanes = 4 * MODULES;
  localparam logic [Lanes-1:0] LanesNone = '0;
  localparam logic [Lanes-1:0] LanesAll = '1;
  localparam logic [Lanes-1:0] HeadLanes = {MODULES{4'b0011}};
  localparam logic [Lanes-1:0] TailLanes = {MODULES{4'b1100}};
  localparam logic [Lanes-1:0] SlotLanes = {MODULES{4'b0001}};
  localparam logic [Lanes-1:0] TailOkLanes = {MODULES{4'b0010}};

  logic fmt_lat;
  logic fmt_68b;
  logic head_lanes;
  logic tail_lanes;
  logic head_only;
  logic tail_only;
  logic tail_unit;
  logic advanced;
  logic group_lanes_payload;
  logic [MODULES-1:0] module_open;
  logic [Lanes-1:0] lane_open;
  logic numkind_bad;

  // Values of the previous cycle
  logic [7:0] ack_prev;
  logic [7:0] expected_prev;
  logic [7:0] marker_num_prev;
  logic [7:0] done_num_prev;
  logic marker_valid_prev;
  logic episode_prev;
  logic episode_start_prev;
  logic nak_pending_prev;
  logic nak_done_prev;
  logic half_open_prev;
  logic raw_reset_prev;
  logic raw_active_prev;
  logic unit_prev;
  logic tail_unit_prev;
  logic bad_group_prev;
  logic [MODULES-1:0] bad_ack_prev;
  logic [Lanes-1:0] crc_ok_prev;
  logic [Lanes-1:0] lane_open_prev;
  logic [MODULES-1:0] module_open_prev;
  logic numkind_bad_prev;

  assign fmt_lat = (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);
  assign fmt_68b = cfg_fmt == `LK_FMT_68B;
  assign head_lanes = r3_valid && ((r3_lane_deliver & HeadLanes) != LanesNone);
  assign tail_lanes = r3_valid && ((r3_lane_deliver & TailLanes) != LanesNone);
  assign head_only = head_lanes && !tail_lanes;
  assign tail_only = tail_lanes && !head_lanes;
  assign tail_unit = r2_valid && cfg_retry && (fmt_68b || r2_part[1]) && !raw_reset_seen;

  // Payload lanes for an open stack receiver, and module slots that hold one
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_open[lane] = (r2_hdr[lane*16+:2] == `LK_TYPE_PAYLOAD) && stack_rx_open[r2_hdr[lane*16+2]];
    end
    for (int m = 0; m < MODULES; m++) begin
      module_open[m] = fmt_68b ? (lane_open[m*4+:4] != 4'b0000) : lane_open[m*4];
    end
  end

  // With two modules a numbered 256B unit must carry its number in module 0
  always_comb begin
    numkind_bad = 1'b0;
    if (MODULES > 1 && !fmt_68b) begin
      for (int m = 0; m < MODULES; m++) begin
        if (r2_hdr[m*64+:2] == `LK_TYPE_PAYLOAD) numkind_bad = 1'b1;
      end
      numkind_bad = numkind_bad && (r2_hdr[3] == `LK_NUMKIND_ACK) && r2_valid && cfg_retry &&
          r2_part[0] && !raw_reset_seen;
    end
  end

  // The ack moves exactly when the expected number does
  assign advanced = ack_num != ack_prev;

  always_ff @(posedge clk) begin
    ack_prev <= ack_num;
    expected_prev <= expected;
    marker_num_prev <= marker_num;
    done_num_prev <= tx_ack_done_num;
    marker_valid_prev <= marker_valid;
    episode_prev <= episode;
    episode_start_prev <= episode_start;
    nak_pending_prev <= nak_pending;
    nak_done_prev <= tx_ack_done && tx_ack_done_nak;
    half_open_prev <= half_open;
    raw_reset_prev <= raw_reset_seen;
    raw_active_prev <= raw_active;
    unit_prev <= r2_valid && !raw_reset_seen;
    tail_unit_prev <= tail_unit;
    bad_group_prev <= r2_valid && cfg_retry && fmt_68b && (r2_crc_ok != LanesAll) && !raw_reset_seen;
    for (int m = 0; m < MODULES; m++) begin
      bad_ack_prev[m] <= r2_valid && cfg_retry && fmt_68b && !r2_crc_ok[m*4+3] &&
          !r2_crc_ok[m*4+1] && !raw_reset_seen;
    end
    crc_ok_prev <= r2_crc_ok;
    lane_open_prev <= lane_open;
    module_open_prev <= module_open;
    numkind_bad_prev <= numkind_bad;
  end

  // Each module slot shows the same half pattern as a one-module link
  function automatic logic half_pattern(input logic [Lanes-1:0] lanes);
    half_pattern = 1'b1;
    for (int m = 0; m < MODULES; m++) begin
      if (!((lanes[m*4+:4] == 4'b0000) || (lanes[m*4+:4] == 4'b0011) ||
            (lanes[m*4+:4] == 4'b1100) || (lanes[m*4+:4] == 4'b1111)))
        half_pattern = 1'b0;
    end
  endfunction

  function automatic logic flit_pattern(input logic [Lanes-1:0] lanes);
    flit_pattern = 1'b1;
    for (int m = 0; m < MODULES; m++) begin
      if (!((lanes[m*4+:4] == 4'b0000) || (lanes[m*4+:4] == 4'b1111))) flit_pattern = 1'b0;
    end
  endfunction

  function automatic logic group_payload(input logic [Lanes-1:0] lanes,
                                         input logic [2*Lanes-1:0] kinds);
    group_payload = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lanes[lane] && (kinds[lane*2+:2] != `LK_KIND_PAYLOAD)) group_payload = 1'b0;
    end
  endfunction

  // Lanes that a whole unit delivers, one bit per lane of every module slot
  function automatic logic [Lanes-1:0] slot_spread(input logic [MODULES-1:0] modules);
    for (int m = 0; m < MODULES; m++) slot_spread[m*4+:4] = {4{modules[m]}};
  endfunction

  assign group_lanes_payload = group_payload(r3_lane_deliver, r3_slot_kind);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Known values
  a_no_x_valid :
  assert property (!$isunknown({r3_valid, ack_nak, ack_req, rx_ack_valid}));
  a_no_x_pulses :
  assert property (!$isunknown({rx_credit_valid, rx_credit_full_valid, ce_seq_gap}));
  a_no_x_logs :
  assert property (!$isunknown({ue_closed_stack, ev_nak_sent}));
  a_no_x_lanes :
  assert property (!$isunknown({r3_lane_deliver, r3_slot_valid, ack_num}));

  // Reset and raw-interface reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      rst |=> !r3_valid && !ack_req && !ack_nak && (ack_num == 8'hFF) && (expected == 8'h00));
  a_raw_reset_clears :
  assert property (raw_reset_seen |=> (expected == 8'h00) && !episode && !marker_valid &&
      !nak_pending && !ack_force && !ack_req);

  // Ack number and request
  a_ack_behind_expected :
  assert property (ack_num == expected - 8'd1);
  a_ack_req :
  assert property (ack_req == ((ack_num != last_done) || nak_pending || ack_force));
  a_ack_nak :
  assert property (ack_nak == (nak_pending && !nak_sampled));

  // Expected number moves by one per accepted unit
  a_expected_step :
  assert property (!raw_reset_prev && (expected != expected_prev)
      |-> (expected == expected_prev + 8'd1) && tail_unit_prev);
  a_state_needs_unit :
  assert property (!unit_prev && !raw_reset_prev
      |-> (expected == expected_prev) && (episode == episode_prev) &&
      (marker_valid == marker_valid_prev));

  // Every episode owes one NAK, raised only by an episode start
  a_episode_start_nak :
  assert property (episode_start |=> nak_pending);
  // A second half that fails ahead of the expected first half in the same
  // unit starts an episode that this first half ends again
  a_episode_start_open :
  assert property (episode_start && !head_end |=> episode);
  a_nak_needs_episode :
  assert property (nak_pending && !nak_pending_prev |-> episode_start_prev);
  a_nak_held :
  assert property (nak_pending_prev && !nak_pending |-> nak_done_prev || raw_reset_prev);
  // NAK_CNT counts every unit sent with a NAK
  a_nak_sent_pulse :
  assert property (ev_nak_sent == nak_done_prev);
  a_nak_fall_reported :
  assert property (nak_pending_prev && !nak_pending && !raw_reset_prev |-> ev_nak_sent);
  a_nak_header_current :
  assert property (nak_pending_prev && !nak_pending && !raw_reset_prev
      |-> !episode_prev || (done_num_prev == ack_prev));

  // A unit that takes the NAK withdraws the offer, and only a new episode or
  // a retrain renews it
  a_nak_sampled_offered :
  assert property (tx_nak_sampled |-> ack_nak);
  a_nak_offer_withdrawn :
  assert property (tx_nak_sampled && raw_active && !episode_start |=> !ack_nak);

  // One unit with a NAK per error episode
  // An episode start allows one, and so does a retrain while the NAK is still
  // pending. Clearing the pending NAK withdraws the allowance.
  logic nak_allowed_reg;

  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      nak_allowed_reg <= 1'b0;
    end else begin
      nak_allowed_reg <= episode_start || (!raw_active && nak_pending) ||
          (nak_allowed_reg && nak_pending && !tx_nak_sampled);
    end
  end

  a_one_nak_per_episode :
  assert property (tx_nak_sampled |-> nak_allowed_reg);

  // Deliveries in an episode only end it or release the expected first half
  a_episode_delivery :
  assert property (episode_prev && r3_valid && cfg_retry && (r3_lane_deliver != LanesNone)
      |-> advanced || (head_only && marker_valid));
  a_tail_advances :
  assert property (tail_lanes && cfg_retry && !fmt_68b |-> advanced);
  a_group_advances :
  assert property (r3_valid && cfg_retry && fmt_68b && (r3_lane_deliver != LanesNone) |-> advanced);

  // Marker rules
  a_marker_is_expected :
  assert property (marker_valid |-> marker_num == expected);
  a_marker_set_by_release :
  assert property (marker_valid && (!marker_valid_prev || (marker_num != marker_num_prev))
      |-> head_lanes);
  a_marker_cleared_by_advance :
  assert property (marker_valid_prev && !marker_valid |-> advanced || raw_reset_prev);
  a_lone_head_marks :
  assert property (cfg_retry && fmt_lat && head_only |-> marker_valid);
  a_head_once :
  assert property (marker_valid_prev && head_lanes && cfg_retry |-> advanced);
  a_open_tail_needs_head :
  assert property (tail_lanes && cfg_retry && fmt_lat && half_open_prev |-> marker_valid_prev);
  a_lone_tail_needs_head :
  assert property (cfg_retry && fmt_lat && tail_only |-> marker_valid_prev);

  // Lane patterns and slot reports
  a_lanes_need_valid :
  assert property (!r3_valid |-> (r3_lane_deliver == LanesNone) && (r3_slot_valid == LanesNone));
  a_valid_follows_r2 :
  assert property (r3_valid == unit_prev);
  a_raw_whole :
  assert property (r3_valid && !cfg_retry |-> r3_lane_deliver == LanesAll);
  a_std_whole :
  assert property (r3_valid && cfg_retry && !fmt_68b && !fmt_lat |-> flit_pattern(r3_lane_deliver));
  a_lat_halves :
  assert property (r3_valid && cfg_retry && fmt_lat |-> half_pattern(r3_lane_deliver));
  a_flit_slot_lane0 :
  assert property (r3_valid && !fmt_68b |-> (r3_slot_valid & ~SlotLanes) == LanesNone);
  a_group_deliver_good :
  assert property (r3_valid && cfg_retry && fmt_68b
      |-> (r3_lane_deliver & ~r3_slot_valid) == LanesNone);
  a_group_deliver_payload :
  assert property (r3_valid && cfg_retry && fmt_68b |-> group_lanes_payload);

  // Partner acks, credits and logs need a retry unit
  a_ack_needs_unit :
  assert property (rx_ack_valid || (rx_credit_valid != '0) || (rx_credit_full_valid != '0)
      |-> r3_valid && cfg_retry);
  a_log_needs_unit :
  assert property (ce_seq_gap || ue_closed_stack |-> r3_valid && cfg_retry);
  a_full_needs_low :
  assert property ((rx_credit_full_valid & ~rx_credit_valid) == '0);
  a_bad_group_silent :
  assert property (bad_group_prev |-> (r3_lane_deliver == LanesNone));
  // A failed group still passes on the ack of flit 3, or of flit 1, and each
  // module's credits come from its own group
  a_bad_ack_silent :
  assert property ((&bad_ack_prev) |-> !rx_ack_valid);
  for (genvar m = 0; m < MODULES; m++) begin : g_module
    logic bad_full_prev;

    always_ff @(posedge clk) begin
      bad_full_prev <= r2_valid && cfg_retry && fmt_68b && (r2_crc_ok[m*4+:4] != 4'b1111) &&
          !raw_reset_seen;
    end

    a_bad_group_full :
    assert property (bad_full_prev |-> !rx_credit_full_valid[m]);
    a_bad_ack_credit :
    assert property (bad_ack_prev[m] |-> !rx_credit_valid[m]);
  end
  a_gap_starts_episode :
  assert property (ce_seq_gap |-> episode);
  a_refuse_keeps_expected :
  assert property (ue_closed_stack && !fmt_lat |-> !advanced);

  // A unit is delivered only when every CRC of its slots passed, and then
  // every slot of it that holds a payload for an open receiver is delivered
  a_unit_all_good :
  assert property (r3_valid && cfg_retry && !fmt_lat && (r3_lane_deliver != LanesNone)
      |-> (fmt_68b ? crc_ok_prev : (crc_ok_prev | ~SlotLanes)) == LanesAll);
  a_heads_all_good :
  assert property (r3_valid && cfg_retry && fmt_lat && head_lanes
      |-> (crc_ok_prev | ~SlotLanes) == LanesAll);
  a_tails_all_good :
  assert property (r3_valid && cfg_retry && fmt_lat && tail_lanes
      |-> (crc_ok_prev | ~TailOkLanes) == LanesAll);
  a_group_together :
  assert property (r3_valid && cfg_retry && fmt_68b && (r3_lane_deliver != LanesNone)
      |-> r3_lane_deliver == lane_open_prev);
  a_flits_together :
  assert property (r3_valid && cfg_retry && !fmt_68b && !fmt_lat && (r3_lane_deliver != LanesNone)
      |-> r3_lane_deliver == slot_spread(
      module_open_prev
  ));
  a_heads_together :
  assert property (r3_valid && cfg_retry && fmt_lat && head_lanes
      |-> (r3_lane_deliver & HeadLanes) == (slot_spread(
      module_open_prev
  ) & HeadLanes));

  // A refused unit delivers none of its slots
  a_refuse_whole :
  assert property (ue_closed_stack |-> (r3_lane_deliver & (fmt_lat ? HeadLanes : LanesAll)) ==
      LanesNone);

  // A unit of two modules advances the expected number only under module 0's number
  // Latency-optimized tails are left out, because a tail that completes a unit carries no number.
  logic [7:0] head_num_prev;

  always_ff @(posedge clk) head_num_prev <= r2_hdr[`LK_HDR_NUM];

  if (MODULES > 1) begin : g_two_modules
    a_number_module0 :
    assert property (!raw_reset_prev && (expected != expected_prev) && !fmt_lat
        |-> head_num_prev == expected_prev);
  end

  // A numbered unit without its number in module 0 counts as failed
  a_numkind_fails :
  assert property (numkind_bad_prev
      |-> episode && ((r3_lane_deliver & (fmt_lat ? HeadLanes : LanesAll)) == LanesNone));

  // The deformatter opens and closes halves in turn
  a_lone_tail_open :
  assert property (r2_valid && cfg_retry && fmt_lat && (r2_part == 2'b10) |-> half_open);
  a_lone_head_closed :
  assert property (r2_valid && cfg_retry && fmt_lat && (r2_part == 2'b01) |-> !half_open);
  a_flit_whole :
  assert property (r2_valid && !fmt_lat |-> r2_part == 2'b11);

  // Units arrive only while the raw interface is up or in its first cycle down
  a_units_with_link :
  assert property (r2_valid |-> raw_active || raw_active_prev);

  // Latency-optimized second halves
  c_tail_fail_after_release :
  cover property (r2_valid && cfg_retry && fmt_lat && !raw_reset_seen && half_open && marker_valid &&
      r2_part[1] && ((r2_crc_ok | ~TailOkLanes) != LanesAll));

  // Remember an episode that the released first half ended
  logic head_ended_reg;

  always_ff @(posedge clk) begin
    if (rst || !marker_valid) begin
      head_ended_reg <= 1'b0;
    end else if (episode_prev && !episode) begin
      head_ended_reg <= 1'b1;
    end
  end

  c_tail_fail_after_episode_end :
  cover property (r2_valid && cfg_retry && fmt_lat && !raw_reset_seen && half_open && marker_valid &&
      r2_part[1] && ((r2_crc_ok | ~TailOkLanes) != LanesAll) && (head_ended_reg || (episode_prev && !episode)));

  // CRC failures per module slot of one unit
  if (MODULES > 1) begin : g_modules_cover
    logic retry_unit;
    logic [MODULES-1:0] module_fail;
    logic [MODULES-1:0] head_fail;
    logic [MODULES-1:0] tail_fail;

    assign retry_unit = r2_valid && cfg_retry && !raw_reset_seen;

    // Take the CRCs that the format checks in each module slot
    always_comb begin
      for (int m = 0; m < MODULES; m++) begin
        head_fail[m] = r2_part[0] && !r2_crc_ok[m*4];
        tail_fail[m] = r2_part[1] && !r2_crc_ok[m*4+1];
        if (fmt_68b) module_fail[m] = r2_crc_ok[m*4+:4] != 4'b1111;
        else if (fmt_lat) module_fail[m] = head_fail[m] || tail_fail[m];
        else module_fail[m] = !r2_crc_ok[m*4];
      end
    end

    c_m2_crc_module0 :
    cover property (retry_unit && module_fail[0] && !module_fail[MODULES-1]);
    c_m2_crc_module1 :
    cover property (retry_unit && !module_fail[0] && module_fail[MODULES-1]);
    c_m2_crc_both :
    cover property (retry_unit && (&module_fail));
    c_m2_head_fail_one :
    cover property (retry_unit && fmt_lat && r2_part[0] && $onehot(head_fail));
    c_m2_tail_fail_after_pair_release :
    cover property (retry_unit && fmt_lat && half_open && marker_valid && (tail_fail != '0));
  end

endmodule

bind lk_rxretry lk_rxretry_chk #(
    .MODULES(MODULES)
) u_lk_rxretry_chk (
    .clk                 (clk),
    .rst                 (rst),
    .r2_valid            (r2_valid),
    .r2_hdr              (r2_hdr),
    .r2_crc_ok           (r2_crc_ok),
    .r2_part             (r2_part),
    .cfg_fmt             (cfg_fmt),
    .cfg_retry           (cfg_retry),
    .stack_rx_open       (stack_rx_open),
    .raw_reset_seen      (raw_reset_seen),
    .raw_active          (raw_active),
    .tx_ack_done         (tx_ack_done),
    .tx_ack_done_num     (tx_ack_done_num),
    .tx_ack_done_nak     (tx_ack_done_nak),
    .tx_nak_sampled      (tx_nak_sampled),
    .r3_valid            (r3_valid),
    .r3_lane_deliver     (r3_lane_deliver),
    .r3_slot_valid       (r3_slot_valid),
    .r3_slot_kind        (r3_slot_kind),
    .ack_num             (ack_num),
    .ack_nak             (ack_nak),
    .ack_req             (ack_req),
    .rx_ack_valid        (rx_ack_valid),
    .rx_credit_valid     (rx_credit_valid),
    .rx_credit_full_valid(rx_credit_full_valid),
    .ce_seq_gap          (ce_seq_gap),
    .ue_closed_stack     (ue_closed_stack),
    .ev_nak_sent         (ev_nak_sent),
    .expected            (expected_reg),
    .episode             (episode_reg),
    .episode_start       (episode_start),
    .head_end            (head_end),
    .nak_pending         (nak_pending_reg),
    .nak_sampled         (nak_sampled_reg),
    .ack_force           (ack_force_reg),
    .last_done           (last_done_reg),
    .marker_valid        (marker_valid_reg),
    .marker_num          (marker_num_reg),
    .half_open           (half_open_reg)
);
