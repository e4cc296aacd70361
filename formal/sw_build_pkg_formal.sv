// ============================================================================
// sw_build_pkg_formal.sv : small build selection for the formal proofs
// ============================================================================

package sw_build_pkg;

  import sw_pkg::*;

  // P_MAX stays at 128 because the framer splits its COUNT x P multiply at
  // bit 7, which needs a packet width field of at least eight bits.
  localparam sw_cfg_t SW_CFG = '{
      bus_width: 8,
      num_nodes: 2,
      max_chains: 4,
      max_channels: 1,
      num_mems: 2,
      num_groups: 1,
      mems_per_group: 2,
      fuse_bits: 128,
      packet_max: 128,
      beat_fifo_depth: 128,
      ctrl_depth: 32,
      unload_depth: 64,
      egress_depth: 32,
      frame_depth: 8,
      out_depth: 16,
      record_depth: 4,
      tree_levels: 1,
      ack_max: 4,
      ack_timeout: 8,
      idcode: 32'h1535_F001,
      geom_rows: {10'd128, 10'd384, 10'd256, 10'd512},
      geom_cols: {4'd2, 4'd8, 4'd4, 4'd8}
  };

  `include "sw_types.svh"

endpackage
