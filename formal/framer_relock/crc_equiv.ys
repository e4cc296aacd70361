# ============================================================================
# crc_equiv.ys : miter of the CRC module and the bit-serial CRC-32C
# ============================================================================

read_slang -D SYNTHESIS --top sw_crc32c_equiv -I ../../rtl ../../rtl/sw_pkg.sv ../sw_build_pkg_formal.sv ../../rtl/framer/sw_crc32c.sv sw_crc32c_equiv.sv
prep -top sw_crc32c_equiv
flatten
aigmap
