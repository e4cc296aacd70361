# ============================================================================
# M15.eqy : reset value of the framer's stage 2 sync flag
# ============================================================================

# The design is flattened so that the trackers read the stage 3 flags inside
# the same partition. The sync and valid flags of stages 2 and 3 are left
# unmatched, and so are the tracker nets that carry the sync flag before it
# is qualified by a valid beat. The elaborated tracker drives header_reject
# without its beat_valid term and the framer qualifies it with s3_valid_q,
# so the header reject nets up to the framer are unmatched too. The stage 3
# flags leave the candidate pipeline as s3_sync and s3_valid, and the delay
# line's push port and the tracker ports carry them under their own names,
# so all of these are unmatched with them. The partitions that read these
# nets are proved by induction over cycles from reset rather than cycle by
# cycle.

[gold]
read_slang -D SYNTHESIS -I gold/rtl --top sw_framer gold/rtl/sw_pkg.sv gold/rtl/build/small/sw_build_pkg.sv gold/rtl/framer/sw_crc32c.sv gold/rtl/framer/sw_delin.sv gold/rtl/framer/sw_frame_candidate.sv gold/rtl/framer/sw_frame_tracker.sv gold/rtl/framer/sw_frame_line.sv gold/rtl/framer/sw_framer.sv
prep -flatten -top sw_framer
memory_map

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top sw_framer gate/rtl/sw_pkg.sv gate/rtl/build/small/sw_build_pkg.sv gate/rtl/framer/sw_crc32c.sv gate/rtl/framer/sw_delin.sv gate/rtl/framer/sw_frame_candidate.sv gate/rtl/framer/sw_frame_tracker.sv gate/rtl/framer/sw_frame_line.sv gate/rtl/framer/sw_framer.sv
prep -flatten -top sw_framer
memory_map

[match sw_framer]
gold-nomatch u_candidate.s2_sync_q
gold-nomatch u_candidate.s3_sync_q
gold-nomatch u_candidate.s2_valid_q
gold-nomatch u_candidate.s3_valid_q
gold-nomatch u_candidate.s3_sync
gold-nomatch u_candidate.s3_valid
gold-nomatch s3_sync
gold-nomatch s3_valid
gold-nomatch u_line.push
gold-nomatch *.u_tracker.beat_valid
gold-nomatch *.u_tracker.sync_match
gold-nomatch *.u_tracker.header_reject
gold-nomatch *.u_delin.beat_valid
gold-nomatch *.u_delin.sync_match
gold-nomatch *.u_delin.common_ok
gold-nomatch *.u_delin.hunt_pass
gold-nomatch *.u_delin.lock_pass
gold-nomatch *.u_delin.header_reject
gold-nomatch trk_header_reject
gold-nomatch p_header_reject

[strategy sat]
use sat
depth 12
