// Receive demultiplexer checker

module lk_rxdemux_chk #(
    parameter int MODULES = 1
) (
    input logic                    clk,
    input logic                    rst,
    input logic [             1:0] cfg_mux,
    input logic [             1:0] cfg_local_limit,
    input logic [             1:0] cfg_stack_en,
    input logic                    r3_valid,
    input logic [2048*MODULES-1:0] r3_data,
    input logic [   4*MODULES-1:0] r3_lane_deliver,
    input logic [   4*MODULES-1:0] r3_lane_stack,
    input logic [   4*MODULES-1:0] r3_slot_present,
    input logic [   4*MODULES-1:0] r3_slot_valid,
    input logic [   8*MODULES-1:0] r3_slot_kind,
    input logic [   4*MODULES-1:0] r3_slot_stack,
    input logic                    m_flit0_valid,
    input logic [2048*MODULES-1:0] m_flit0_data,
    input logic [   4*MODULES-1:0] m_flit0_lane_valid,
    input logic                    m_flit1_valid,
    input logic [2048*MODULES-1:0] m_flit1_data,
    input logic [   4*MODULES-1:0] m_flit1_lane_valid,
    input logic                    ue_slot_rule
);

  `include "lk_defs.vh"

  localparam int Lanes = 4 * MODULES;
  localparam int LaneW = 512;
  localparam logic [Lanes-1:0] LanesNone = '0;

  logic [Lanes-1:0] steer0;
  logic [Lanes-1:0] steer1;
  logic [1:0] limited;

  assign steer0 = r3_valid ? (r3_lane_deliver & ~r3_lane_stack & {Lanes{cfg_stack_en[0]}}) :
      LanesNone;
  assign steer1 = r3_valid ? (r3_lane_deliver & r3_lane_stack & {Lanes{cfg_stack_en[1]}}) :
      LanesNone;
  assign limited = (cfg_mux == `LK_MUX_STATIC) ? 2'b11 :
      (cfg_mux == `LK_MUX_DYNAMIC) ? cfg_local_limit : 2'b00;

  // A good payload slot of a limited stack at a lane
  function automatic logic limited_payload(input int lane, input logic stack);
    limited_payload = r3_slot_present[lane] && r3_slot_valid[lane] &&
        (r3_slot_kind[lane*2+:2] == `LK_KIND_PAYLOAD) && (r3_slot_stack[lane] == stack) &&
        limited[stack];
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Known values
  a_no_x_valid :
  assert property (!$isunknown({m_flit0_valid, m_flit1_valid, ue_slot_rule}));
  a_no_x_lanes :
  assert property (!$isunknown({m_flit0_lane_valid, m_flit1_lane_valid}));
  a_no_x_input :
  assert property (!$isunknown(r3_valid));

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      rst |=> !m_flit0_valid && !m_flit1_valid && !ue_slot_rule);

  // Lane valids only with valid, and each lane to one stack
  a_valid0_lanes :
  assert property (m_flit0_valid == (m_flit0_lane_valid != LanesNone));
  a_valid1_lanes :
  assert property (m_flit1_valid == (m_flit1_lane_valid != LanesNone));
  a_lane_one_stack :
  assert property ((m_flit0_lane_valid & m_flit1_lane_valid) == LanesNone);

  // A unit's lanes of one stack leave together, one cycle after R3
  a_steer0 :
  assert property (1'b1 |=> m_flit0_lane_valid == $past(steer0));
  a_steer1 :
  assert property (1'b1 |=> m_flit1_lane_valid == $past(steer1));

  // Every lane leaves with its own bytes, in the position it arrived in
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    a_data0 :
    assert property (steer0[lane] |=> m_flit0_data[lane*LaneW+:LaneW] == $past(
        r3_data[lane*LaneW+:LaneW]
    ));
    a_data1 :
    assert property (steer1[lane] |=> m_flit1_data[lane*LaneW+:LaneW] == $past(
        r3_data[lane*LaneW+:LaneW]
    ));
  end

  // Slot rule reports need a slot and a rule
  a_ue_needs_unit :
  assert property (ue_slot_rule |-> $past(r3_valid));
  a_ue_single :
  assert property (cfg_mux == `LK_MUX_SINGLE |=> !ue_slot_rule);
  a_ue_unlimited :
  assert property (cfg_mux == `LK_MUX_DYNAMIC && cfg_local_limit == 2'b00 |=> !ue_slot_rule);

  // Two modules: a unit's slots are adjacent across the module boundary, so one
  // limited stack in both 256B flits of a unit, or in flit 3 of module 0's
  // group and flit 0 of module 1's, breaks the rule
  if (MODULES > 1) begin : g_boundary
    logic boundary_flits;
    logic boundary_groups;

    assign boundary_flits = r3_valid && (r3_slot_present == {MODULES{4'b0001}}) &&
        ((limited_payload(
        0, 1'b0
    ) && limited_payload(
        4, 1'b0
    )) || (limited_payload(
        0, 1'b1
    ) && limited_payload(
        4, 1'b1
    )));
    assign boundary_groups = r3_valid && (r3_slot_present[7:0] == 8'hFF) && ((limited_payload(
        3, 1'b0
    ) && limited_payload(
        4, 1'b0
    )) || (limited_payload(
        3, 1'b1
    ) && limited_payload(
        4, 1'b1
    )));

    a_boundary_flits :
    assert property (boundary_flits |=> ue_slot_rule);
    a_boundary_groups :
    assert property (boundary_groups |=> ue_slot_rule);
  end

endmodule

bind lk_rxdemux lk_rxdemux_chk #(
    .MODULES(MODULES)
) u_lk_rxdemux_chk (
    .clk               (clk),
    .rst               (rst),
    .cfg_mux           (cfg_mux),
    .cfg_local_limit   (cfg_local_limit),
    .cfg_stack_en      (cfg_stack_en),
    .r3_valid          (r3_valid),
    .r3_lane_deliver   (r3_lane_deliver),
    .r3_lane_stack     (r3_lane_stack),
    .r3_data           (r3_data),
    .r3_slot_present   (r3_slot_present),
    .r3_slot_valid     (r3_slot_valid),
    .r3_slot_kind      (r3_slot_kind),
    .r3_slot_stack     (r3_slot_stack),
    .m_flit0_valid     (m_flit0_valid),
    .m_flit0_data      (m_flit0_data),
    .m_flit0_lane_valid(m_flit0_lane_valid),
    .m_flit1_valid     (m_flit1_valid),
    .m_flit1_data      (m_flit1_data),
    .m_flit1_lane_valid(m_flit1_lane_valid),
    .ue_slot_rule      (ue_slot_rule)
);
