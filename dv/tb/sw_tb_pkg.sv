// ============================================================================
// sw_tb_pkg.sv : top-level testbench classes
// ============================================================================

package sw_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import sw_pkg::*;
  import sw_build_pkg::*;

  `include "tb_base.svh"
  `include "tb_frame.svh"
  `include "tb_agents.svh"
  `include "../common/sw_tap_driver.svh"
  `include "tb_tap.svh"
  `include "tb_model.svh"
  `include "tb_fuse_image.svh"

  typedef class tb_src;

  `include "tb_env.svh"
  `include "tb_src.svh"
  `include "tb_mem_model.svh"
  `include "tb_transparent_model.svh"
  `include "tb_knobs.svh"
  `include "tb_test_base.svh"

  // Test groups
  `include "tb_scan_tests.svh"
  `include "tb_tap_tests.svh"
  `include "tb_tap_pulse_tests.svh"
  `include "tb_src_tests.svh"
  `include "tb_mem_tests.svh"
  `include "tb_spare_order_tests.svh"
  `include "tb_transparent_tests.svh"
  `include "tb_fuse_tests.svh"
  `include "tb_guard_tests.svh"
  `include "tb_resp_tests.svh"
  `include "tb_cover_tests.svh"
  `include "tb_held_tests.svh"
  `include "tb_pin_tests.svh"
  `include "tb_torn_tests.svh"
  `include "tb_compress_tests.svh"
  `include "tb_compress_fault_tests.svh"
  `include "tb_compress_random_tests.svh"
  `include "tb_compress_switch_tests.svh"
  `include "tb_bank_race_tests.svh"

  `include "tb_test_registry.svh"

endpackage
