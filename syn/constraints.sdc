# Larkspur-D2D timing constraints
# Times are in ps, as in the ASAP7 libraries. The same file serves the whole
# adapter and each unit laid out alone.

# Clock
# A unit without a clock port (lk_crc_s1) is timed on a virtual clock of the
# same period, so that its port budgets below still apply.
set clk_period 1876
set clk_port [get_ports -quiet clk]
if {[llength $clk_port] > 0} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}
set data_inputs [delete_from_list [all_inputs] $clk_port]

# Earliest arrival and hold at every port
# Every partner launches from a flop on clk, whose clock-to-output at the
# fast corner is about 35 ps. The min input delay takes that with no wire.
# That flop sits on the same clock tree, so once the tree is built the
# layout's post-CTS hook counts the min input delay from the clock pin of the
# unit's earliest flop instead of the ideal edge.
# Every partner captures in a flop whose hold time at the fast corner is
# about 20 ps, which the negative min output delay asks this side to cover.
set launch_min 40
set capture_hold -20

# A unit can carry a name of these groups in the other direction (lk_regs
# reads flit0_state_sts), so each group takes only ports of its own direction.
proc constrain_inputs {patterns share} {
  global clk_period launch_min
  set ports [get_ports -quiet -filter "direction == input" $patterns]
  if {[llength $ports] > 0} {
    set_input_delay -max [expr {$share * $clk_period}] -clock clk $ports
    set_input_delay -min $launch_min -clock clk $ports
  }
}

proc constrain_outputs {patterns share} {
  global clk_period capture_hold
  set ports [get_ports -quiet -filter "direction == output" $patterns]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$share * $clk_period}] -clock clk $ports
    set_output_delay -min $capture_hold -clock clk $ports
  }
}

# Unit boundaries
# A unit laid out alone meets its neighbours at flops or short logic, so
# every port first gets 30% of the period. The groups below replace this
# on the ports of the whole adapter.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min $launch_min -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min $capture_hold -clock clk [all_outputs]

# Protocol layer
# The protocol layer is placed next to the adapter and drives from flops, so
# 30% of the period covers its launch and the wire. It may decode the
# adapter's outputs before its first flop, so it gets half the period.
# s_flitN_ready and m_flitN_valid are flops gated by rst, which arrives at
# 20% of the period, so their path from rst has the remaining 30% for the
# reset net and the gate.
constrain_inputs {s_flit*_valid s_flit*_data* s_flit*_lane_valid* flit*_state_req* flit*_rx_active_ack} 0.30
constrain_outputs {s_flit*_ready m_flit*_valid m_flit*_data* m_flit*_lane_valid* flit*_state_sts* flit*_rx_active_req flit*_pm_nak flit*_fmt* flit*_mux*} 0.50

# PHY and sideband serializer
# The PHY sits at the die edge, and the route to it is the longest of the
# port groups, so it takes 40% of the period in each direction.
constrain_inputs {m_raw_ready s_raw_valid s_raw_data* raw_state_sts* raw_phy_retrain_req raw_phy_ce raw_phy_ue raw_train_retry_ok m_sb_ready s_sb_valid s_sb_data*} 0.40
constrain_outputs {m_raw_valid m_raw_data* raw_state_req* raw_linkerror_req m_sb_valid m_sb_data*} 0.40

# APB
# One APB bridge serves the four adapter instances, so its wires are long.
# It takes 40% in each direction, which leaves 20% for a path from the
# address to the read data in the access phase.
constrain_inputs {s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*} 0.40
constrain_outputs {s_apb_prdata* s_apb_pready s_apb_pslverr} 0.40

# Interrupt
# The interrupt controller registers irq, which is a flop output here.
constrain_outputs {irq} 0.50

# Reset
# The reset comes from a flop of the chip's reset synchronizer on clk and
# reaches every control flop. Only 20% goes outside, to leave the rest of the
# period for the buffer tree.
constrain_inputs {rst} 0.20

# Timebase toggle
# The toggle comes from the always-on domain with no phase relation to clk
# and enters the lk_sync two-flop synchronizer, so its path is false. Its
# delays above stay so that no input is left without one.
set tick_ports [get_ports -quiet tick_toggle]
if {[llength $tick_ports] > 0} {
  set_false_path -from $tick_ports
}

# Port drive
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
