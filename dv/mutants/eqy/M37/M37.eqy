# ============================================================================
# M37.eqy : reset value of the scheduler's checked-node enable
# ============================================================================

# The flop is written from the picked node's map in every cycle after reset,
# and validation reads it only once a commit has started, which takes at
# least one cycle after reset. It is left unmatched, so the partitions that
# read it are proved by induction over cycles from reset. The proof uses the
# formal build (two nodes of four chains), because the X-mask registers of
# the small build make partitions too large for the solver's memory.

[gold]
read_slang -D SYNTHESIS -I gold/rtl --top sw_slot_sched gold/rtl/sw_pkg.sv gold/rtl/build/sw_build_pkg_formal.sv gold/rtl/sched/sw_slot_sched.sv
prep -top sw_slot_sched

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top sw_slot_sched gate/rtl/sw_pkg.sv gate/rtl/build/sw_build_pkg_formal.sv gate/rtl/sched/sw_slot_sched.sv
prep -top sw_slot_sched

[match sw_slot_sched]
gold-nomatch own_enable

# Partitions without the unmatched flops are equal cycle by cycle and are
# taken by the first strategy. The deeper one is tried only on the rest.
[strategy direct]
use sat
depth 1

[strategy sat]
use sat
depth 5
