# ============================================================================
# slot_bits.sby : bounded slot bit proof of the scan node
# ============================================================================

[tasks]
prove plain
cover plain
compress ring
cover_compress ring
compress_wide wide

[options]
prove: mode bmc
prove: depth 15
cover: mode cover
cover: depth 15
compress: mode bmc
compress: depth 15
cover_compress: mode cover
cover_compress: depth 15
compress_wide: mode bmc
compress_wide: depth 15

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
compress: smtbmc bitwuzla
cover_compress: smtbmc yices
compress_wide: smtbmc bitwuzla

[script]
plain: read_slang -D FORMAL -D SYNTHESIS --top sw_slot_bits sw_pkg.sv sw_build_pkg_formal.sv sw_ram_1r1w.sv sw_node_decomp.sv sw_node_compact.sv sw_node_cmp.sv sw_node_regs.sv sw_node_resp.sv sw_node_capture.sv sw_node.sv sw_slot_bits.sv
ring: read_slang -D FORMAL -D SYNTHESIS --top sw_slot_bits -G COMPRESSED=1 -G WATCH_SLOT=0 -G PACKET_MAX=16 sw_pkg.sv sw_build_pkg_formal.sv sw_ram_1r1w.sv sw_node_decomp.sv sw_node_compact.sv sw_node_cmp.sv sw_node_regs.sv sw_node_resp.sv sw_node_capture.sv sw_node.sv sw_slot_bits.sv
wide: read_slang -D FORMAL -D SYNTHESIS --top sw_slot_bits -G COMPRESSED=1 -G WATCH_SLOT=0 sw_pkg.sv sw_build_pkg_wide.sv sw_ram_1r1w.sv sw_node_decomp.sv sw_node_compact.sv sw_node_cmp.sv sw_node_regs.sv sw_node_resp.sv sw_node_capture.sv sw_node.sv sw_slot_bits.sv
prep -top sw_slot_bits

[files]
../../rtl/sw_pkg.sv
../../rtl/sw_types.svh
../../rtl/sw_ring_tables.svh
../sw_build_pkg_formal.sv
../node_modes/sw_build_pkg_wide.sv
../../rtl/common/sw_ram_1r1w.sv
../../rtl/node/sw_node_decomp.sv
../../rtl/node/sw_node_compact.sv
../../rtl/node/sw_node_cmp.sv
../../rtl/node/sw_node_regs.sv
../../rtl/node/sw_node_resp.sv
../../rtl/node/sw_node_capture.sv
../../rtl/node/sw_node.sv
sw_ring_model.svh
sw_slot_bits.sv
