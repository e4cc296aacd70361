# ============================================================================
# framer_relock.sby : bounded relock proof of the framer
# ============================================================================

[tasks]
prove
deep
cover

[options]
prove: mode bmc
prove: depth 42
deep: mode bmc
deep: depth 44
cover: mode cover
cover: depth 43

[engines]
prove: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_framer.sv sw_framer_relock.sv
prep -top sw_framer_relock

[files]
../../rtl/sw_pkg.sv
../../rtl/sw_types.svh
../sw_build_pkg_formal.sv
../../rtl/framer/sw_crc32c.sv
../../rtl/framer/sw_delin.sv
../../rtl/framer/sw_framer.sv
sw_framer_relock.sv
