# ============================================================================
# framer_relock.sby : bounded relock proofs of the framer
# ============================================================================

[tasks]
prove
crc
payload
cover
cover_payload
crc_payload
cover_crc
full
payload_noise

[options]
prove: mode bmc
prove: depth 44
crc: mode prove
crc: depth 10
payload: mode bmc
payload: depth 60
cover: mode cover
cover: depth 44
cover_payload: mode cover
cover_payload: depth 60
crc_payload: mode prove
crc_payload: depth 10
cover_crc: mode cover
cover_crc: depth 27
full: mode bmc
full: depth 43
payload_noise: mode bmc
payload_noise: depth 63

[engines]
prove: abc bmc3
crc: smtbmc bitwuzla
payload: abc bmc3
cover: smtbmc yices
cover_payload: smtbmc yices
crc_payload: smtbmc bitwuzla
cover_crc: smtbmc bitwuzla
full: abc bmc3
payload_noise: abc bmc3

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -G CRC_CUT=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
cover: read_slang -D FORMAL -D SYNTHESIS -G CRC_CUT=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
crc: read_slang -D FORMAL -D SYNTHESIS -G CRC_LEMMA=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
payload: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_MAX_BITS=64 -G FIXED_PLEN=64 -G CRC_CUT=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
payload_noise: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_MAX_BITS=64 -G FIXED_PLEN=64 -G CRC_CUT=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
cover_payload: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_MAX_BITS=64 -G FIXED_PLEN=64 -G CRC_CUT=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
crc_payload: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_MAX_BITS=256 -G CRC_LEMMA=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
cover_crc: read_slang -D FORMAL -D SYNTHESIS -G PAYLOAD_MAX_BITS=64 -G FIXED_PLEN=64 -G CRC_LEMMA=1 --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
full: read_slang -D FORMAL -D SYNTHESIS --top sw_framer_relock sw_pkg.sv sw_build_pkg_formal.sv sw_crc32c.sv sw_delin.sv sw_frame_candidate.sv sw_frame_tracker.sv sw_frame_line.sv sw_framer.sv sw_framer_relock.sv
prep -top sw_framer_relock
prove: cutpoint w:u_framer.trk_crc_ok
cover: cutpoint w:u_framer.trk_crc_ok
payload: cutpoint w:u_framer.trk_crc_ok
payload_noise: cutpoint w:u_framer.trk_crc_ok
cover_payload: cutpoint w:u_framer.trk_crc_ok
[files]
../../rtl/sw_pkg.sv
../../rtl/sw_types.svh
../../rtl/sw_ring_tables.svh
../sw_build_pkg_formal.sv
../../rtl/framer/sw_crc32c.sv
../../rtl/framer/sw_delin.sv
../../rtl/framer/sw_frame_candidate.sv
../../rtl/framer/sw_frame_tracker.sv
../../rtl/framer/sw_frame_line.sv
../../rtl/framer/sw_framer.sv
sw_framer_relock.sv
