// Testbench classes

package tb_pkg;
  `include "lk_defs.vh"
  `include "tb_base.svh"
  `include "tb_capref.svh"
  `include "tb_phy.svh"
  `include "tb_channel.svh"
  `include "tb_sideband.svh"
  `include "tb_apb.svh"
  `include "tb_proto.svh"
  `include "tb_monitor.svh"
  `include "tb_partner.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_parity.svh"
  `include "tb_tests_link.svh"
  `include "tb_tests_review.svh"
  `include "tb_tests_replay.svh"
  `include "tb_test_factory.svh"
endpackage
