// Receive demultiplexer checker

module lk_rxdemux_chk (
    input logic       clk,
    input logic       rst,
    input logic [1:0] cfg_mux,
    input logic [1:0] cfg_local_limit,
    input logic [1:0] cfg_stack_en,
    input logic       r3_valid,
    input logic [3:0] r3_lane_deliver,
    input logic [3:0] r3_lane_stack,
    input logic       m_flit0_valid,
    input logic [3:0] m_flit0_lane_valid,
    input logic       m_flit1_valid,
    input logic [3:0] m_flit1_lane_valid,
    input logic       ue_slot_rule
);

  `include "lk_defs.vh"

  logic [3:0] steer0;
  logic [3:0] steer1;

  assign steer0 = r3_valid ? (r3_lane_deliver & ~r3_lane_stack & {4{cfg_stack_en[0]}}) : 4'b0000;
  assign steer1 = r3_valid ? (r3_lane_deliver & r3_lane_stack & {4{cfg_stack_en[1]}}) : 4'b0000;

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
  assert property (m_flit0_valid == (m_flit0_lane_valid != 4'b0000));
  a_valid1_lanes :
  assert property (m_flit1_valid == (m_flit1_lane_valid != 4'b0000));
  a_lane_one_stack :
  assert property ((m_flit0_lane_valid & m_flit1_lane_valid) == 4'b0000);

  // A unit's lanes of one stack leave together, one cycle after R3
  a_steer0 :
  assert property (1'b1 |=> m_flit0_lane_valid == $past(steer0));
  a_steer1 :
  assert property (1'b1 |=> m_flit1_lane_valid == $past(steer1));

  // Slot rule reports need a slot and a rule
  a_ue_needs_unit :
  assert property (ue_slot_rule |-> $past(r3_valid));
  a_ue_single :
  assert property (cfg_mux == `LK_MUX_SINGLE |=> !ue_slot_rule);
  a_ue_unlimited :
  assert property (cfg_mux == `LK_MUX_DYNAMIC && cfg_local_limit == 2'b00 |=> !ue_slot_rule);

endmodule

bind lk_rxdemux lk_rxdemux_chk u_lk_rxdemux_chk (
    .clk               (clk),
    .rst               (rst),
    .cfg_mux           (cfg_mux),
    .cfg_local_limit   (cfg_local_limit),
    .cfg_stack_en      (cfg_stack_en),
    .r3_valid          (r3_valid),
    .r3_lane_deliver   (r3_lane_deliver),
    .r3_lane_stack     (r3_lane_stack),
    .m_flit0_valid     (m_flit0_valid),
    .m_flit0_lane_valid(m_flit0_lane_valid),
    .m_flit1_valid     (m_flit1_valid),
    .m_flit1_lane_valid(m_flit1_lane_valid),
    .ue_slot_rule      (ue_slot_rule)
);
