# ============================================================================
# M39.eqy : compressed output mask of chain CH_MAX
# ============================================================================

# The mutant sets mask bit CH_MAX in compressed compare mode, where the
# compare takes output masks from bits below CH_MAX and forces every chain
# fail to zero. The mask pipeline registers are left unmatched, and so is
# every net of the compression and shift flags that travel beside them, under
# any name synthesis gave them, so that the compare sees them in one
# partition, proved by induction over cycles from reset. The mask flops have
# no reset and the flags have one, so the shift flag must come with them.
# The fail log's write data carries the compression flag as its bit 32 and
# is unmatched for that reason. The design is flattened so that the compare
# reads them together.

[gold]
read_slang -D SYNTHESIS -I gold/rtl --top sw_node gold/rtl/sw_pkg.sv gold/rtl/build/small/sw_build_pkg.sv gold/rtl/common/sw_ram_1r1w.sv gold/rtl/node/sw_node_decomp.sv gold/rtl/node/sw_node_compact.sv gold/rtl/node/sw_node_cmp.sv gold/rtl/node/sw_node_regs.sv gold/rtl/node/sw_node_resp.sv gold/rtl/node/sw_node_capture.sv gold/rtl/node/sw_node.sv
prep -flatten -top sw_node
memory_map

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top sw_node gate/rtl/sw_pkg.sv gate/rtl/build/small/sw_build_pkg.sv gate/rtl/common/sw_ram_1r1w.sv gate/rtl/node/sw_node_decomp.sv gate/rtl/node/sw_node_compact.sv gate/rtl/node/sw_node_cmp.sv gate/rtl/node/sw_node_regs.sv gate/rtl/node/sw_node_resp.sv gate/rtl/node/sw_node_capture.sv gate/rtl/node/sw_node.sv
prep -flatten -top sw_node
memory_map

[match sw_node]
# The X-mask registers, their write bus and the X-mask read flags are not
# part of the mask pipeline and stay matched by name.
final-gold-match xmask_wr*
final-gold-match u_regs.xmask*
final-gold-match u_regs.access_xmask*
gold-nomatch *mask*
gold-nomatch *compress*
gold-nomatch *shift*
gold-nomatch u_resp.write
gold-nomatch u_cmp.u_log.wr_data

# Partitions without the unmatched flops are equal cycle by cycle and are
# taken by the first strategy. The deeper one is tried only on the rest.
[strategy direct]
use sat
depth 1

[strategy sat]
use sat
depth 5
