// Testbench classes

package tb_pkg;
  `include "lk_defs.vh"

  // Module count of the adapter under test, fixed at compile time
  localparam int MODULES = `ifdef TB_MODULES `TB_MODULES `else 1 `endif;

  `include "tb_base.svh"
  `include "tb_capref.svh"
  `include "tb_phy.svh"
  `include "tb_channel.svh"
  `include "tb_sideband.svh"
  `include "tb_apb.svh"
  `include "tb_proto.svh"
  `include "tb_monitor.svh"
  `include "tb_naks.svh"
  `include "tb_partner.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_parity.svh"
  `include "tb_tests_link.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_replay.svh"
  `include "tb_tests_aggregate.svh"
  `include "tb_tests_modules.svh"
  `include "tb_tests_ack.svh"
  `include "tb_tests_power.svh"
  `include "tb_tests_linkerror.svh"
  `include "tb_tests_nak.svh"
  `include "tb_tests_sideband.svh"
  `include "tb_test_factory.svh"
endpackage
