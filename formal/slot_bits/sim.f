+incdir+rtl
+incdir+formal/slot_bits
rtl/sw_pkg.sv
rtl/build/small/sw_build_pkg.sv
rtl/common/sw_ram_1r1w.sv
rtl/node/sw_node_decomp.sv
rtl/node/sw_node_compact.sv
rtl/node/sw_node_cmp.sv
rtl/node/sw_node_regs.sv
rtl/node/sw_node_resp.sv
rtl/node/sw_node_capture.sv
rtl/node/sw_node.sv
formal/slot_bits/sw_slot_bits.sv
formal/slot_bits/sw_slot_bits_tb.sv
