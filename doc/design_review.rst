==============================================
Soapwort-PSN Design Review Record
==============================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it.
Each row below is a failing case that the review showed, its severity, the fix
now in the specification or the reason for none, and the test or run that
covers it. Test names refer to the top-level test list (dv/tests.list) unless
a unit testbench is named.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - P = W with a slot backlog after a window: capture go arrives while
       slots of the pattern are still queued, so every core captures early
       and the next pattern is misaligned
     - High
     - All nodes shift in lockstep from one stimulus FIFO, and the capture
       command follows the pattern's last beat in the command stream. Each
       node asserts that its shift index equals L at capture.
     - ``dr1_packet_w`` and ``dr1_short`` on both builds, node assertion in
       every test
   * - DR-2
     - Four-slot FIFO overruns on every second pattern at the target case,
       and idle beats cannot fix it within the 97% target
     - High
     - Stimulus FIFO of 64 beats against a 40-cycle window budget T_W, two
       beats per cycle on the read side, idle beat rule for P < 3W/2.
       Overrun is reported, never a silent loss.
     - ``efficiency`` (slowest acknowledge, no overrun), ``overrun``
   * - DR-3
     - A lost middle frame, a lost single-frame pattern or an overrun makes
       later frames compare against the wrong expected data
     - High
     - Unload becomes invalid in every node at once on a missing frame, an
       overrun, an adopted frame and a false provisional frame, and results
       are discarded from that point on.
     - ``dr3_compare_loss``
   * - DR-4
     - The verdict reaches the nodes before the frame's last slot is compared
     - Medium
     - The verdict is a command behind the frame's last beat, and the
       sequencer sends the next frame's first beat only after it.
     - ``dr4_last_packet``
   * - DR-5
     - The capture outcome is not final when the next header leaves
     - Medium
     - The LAST frame's record waits for the outcome and carries it. Records
       are sent oldest first, each exactly once, tagged with their SEQ.
     - ``timeout_never``, ``timeout_late``, ``timeout_late_fall``
   * - DR-6
     - A false sync with a passing header while hunting runs past the next
       real sync, so frames are reported missing twice and lock returns late
     - High
     - Provisional first frame with a second tracker and adoption. COUNT is
       bounded per bank.
     - ``false_sync_locked``, ``false_sync_relock``, ``false_sync_every``,
       framer unit testbench, framer relock proof
   * - DR-7
     - IEEE CRC-32 drops to distance 3 beyond 91,607 bits
     - Medium
     - CRC-32C
     - ``dr7_crc``, CRC check value in the framer and egress unit
       testbenches
   * - DR-8
     - A Capture-DR right after Update-DR loads stale mailbox data
     - Medium
     - Busy bit in the captured mailbox, Run-Test/Idle cycles given per open
       mailbox
     - TAP unit testbench, ``tap_readback``
   * - DR-9
     - The small build may exceed 40,000 cells
     - Medium
     - No change. The small build goes through layout whole.
     - ``make synth`` cell report
   * - DR-10
     - An all-zero fuse record reads as the end of the image
     - High
     - Every record holds a bit that is always one, and each insertion starts
       with a header word with a nonzero marker and its word count.
     - Fuse controller unit testbench (a record for memory 0, spare row 0,
       address 0). The fuse controller is not yet connected at the top.
   * - DR-11
     - Fuse programming cut short decodes as a wrong repair
     - High
     - Data words of both copies are programmed first and the header last,
       and an insertion is applied only after its CRC checks.
     - Fuse controller unit testbench (reset at every word of a programming
       run, then a load)

2 Second Review
===============

A second reading of the plan produced the cases below. Each is entered with
its outcome on the design as built.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A frame adopted after a false sync passes as clean although the nodes
       received its first packets at the wrong phase
     - High
     - An adopted frame only regains lock. None of its payload is delivered,
       it receives a record with ADOPT, and its pattern cannot be captured.
     - ``review_a``
   * - SR-2
     - An interrupted fuse insertion leaves a zero header word, and the load
       stops there and never reads later insertions
     - High
     - Header and data words carry a type bit, and the load scans every word
       of the copy, skipping blank words and data words without a header.
     - Fuse controller unit testbench (interrupted insertion followed by a
       new one)
   * - SR-3
     - An idle gap inside a slot makes a fixed response latency impossible
       and suppresses a good pattern
     - High
     - The egress replays a beat only after every packet it touches has been
       shifted, so its latency is not fixed and an idle gap only delays
       ``pkt_out``.
     - ``review_b``
   * - SR-4
     - A frame reported as a CRC error is counted again as missing at the
       next relock
     - Medium
     - The missing count is measured from the last frame that received a
       record, whether it passed or failed its CRC.
     - ``review_c``, framer unit testbench
   * - SR-5
     - Fast cores shift while slow cores still capture, so a slow core can
       capture scan data from a neighbour
     - High
     - No node shifts until every enabled node has finished its handshake
       or timed out. The window budget T_W includes this.
     - ``review_d``

3 Response Path Review
======================

The change to the response path (unload in the command stream, a four-packet
node window and one output queue in the egress) was reviewed twice by
reviewers who had no part in it. The first review worked cases through the
amendment to the plan (rows RA). The second worked cases through the written
specification before any RTL was written (rows RS). Its recomputed budgets
(window, unload pace, output queue, latency bound and efficiency) held, apart
from the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RA-1
     - Unload without a bank: at P = 4,096 the next pattern's frame start
       (bank 1, node 3 added at offset 0, node 0 moved) reaches the nodes
       before the last pattern's unloads, so node 3 returns a stale entry and
       node 0 answers at the wrong offset under a good CRC
     - High
     - Every unload beat carries its frame's bank and is answered from that
       bank's map. Window entries hold a valid bit and their bank, and
       unload-only commands continue during the capture window.
     - ``resp_join_pmax`` and ``resp_join_3w2`` on both builds
   * - RA-2
     - Skipped packets: at W = 32, P = 48 an overrun skips PSN 103 onward,
       the egress echoes stimulus, expected and mask bits in owned positions,
       and the beat holding the end of PSN 102 and the start of PSN 103 loses
       PSN 102's response or returns PSN 99 of the previous frame
     - High
     - Each unload beat states per packet whether it was shifted. Nodes
       answer skipped packets with owned lanes and zero data, and the
       boundary beat is unloaded with its shifted part answered.
     - Node unit testbench (shifted flags, boundary beats), sequencer unit
       testbench (``skip_after_queued_beats``). ``resp_overrun_stream`` and
       ``resp_overrun_compare`` check skipped packets bit by bit at the top
       level, in a frame inside a pattern, on both builds
   * - RS-1
     - A skip range left the skip list after the first released beat that
       touched its last packet. At P = 4,096 with an overrun at beat 228 of a
       two-packet frame, beats 130 to 227 were unloaded as shifted and read a
       window entry that still held packet a - 3
     - High
     - A range leaves the skip list only when the last payload beat of its
       frame has been released.
     - Sequencer unit testbench (``skip_after_queued_beats``), both builds
   * - RS-2
     - A run item for the rest of an overrun frame was expanded before the
       ingress beats it stands for had arrived (P = W, overrun at beat 100 of a
       1,000-packet frame, 300 idle cycles inside the frame), so replies met
       no replay entry
     - High
     - The read side expands a run beat only after the ingest has written
       that payload beat. One arrival counter covers the frame at the ingest.
     - Sequencer unit testbench (``idle_after_overrun``), both builds.
       ``resp_overrun_stream`` and ``resp_overrun_compare`` pause the input
       inside an overrun frame at the top level.
   * - RS-3
     - A long fully overrun frame waited for its single control item at the
       frame's end, so all of its payload filled the replay queue (COUNT 500
       at P = W, large build)
     - High
     - The run item of a fully overrun frame is released when it reaches the
       head of the unload queue, gated on arrival. The replay queue depth is
       recomputed with this rule.
     - Sequencer unit testbench (``refused_long_frame``), both builds
   * - RS-4
     - After a P_MAX packet the window credit holds the next bank's packets
       while the 128 unload beats drain, and a 64-beat stimulus FIFO
       overflowed with no idle-beat rule broken (bank 0 at P = 4,096 followed
       by a FIRST frame of bank 1 at P = 48)
     - Medium
     - The stimulus FIFO holds 128 beats in both builds, and the dependent
       depths are recomputed.
     - Sequencer unit testbench (``bank_switch_backlog``, FIFO peak 63 of 128
       large, 53 small)
   * - RS-5
     - The design released a bank a fixed time after its last unload, while
       the interface keeps it in use until the egress has sent the frame's
       CRC
     - Medium
     - The interface rule is kept. The egress reports per bank that frames of
       the bank are unsent, and the sequencer and framer add their own state.
     - Egress unit testbench (in-use check every cycle), ``bank_errors``
   * - RS-6
     - The idle-beat rule did not cover frames shorter than 256 beats:
       one-packet patterns at P = 48 back to back lose every other capture,
       and COUNT zero frames right after a LAST frame leave records waiting
       until the record queue overflows
     - Medium
     - The tester leaves T_W idle beats after every LAST frame whenever
       P < 3W/2 or a frame of the pattern or the next one is shorter than
       256 beats. Traffic that breaks the rule is reported as overrun.
     - ``resp_short_frames_stall``, ``resp_one_packet``


4 Held Frame Review
===================

The rule that holds a frame passed by the second tracker during a provisional
frame (interface specification, section 6.4) was reviewed before its RTL was
merged, by a reviewer who had no part in it and read only the requirements
and the specification. Each row is a case that the review showed against the
first text of the rule.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RH-1
     - The motivating trace fits both adoption clauses: the provisional frame
       fails in the first sync beat of the frame after the held one, so
       "inside a frame" could adopt that later frame and lose the bound
     - High
     - The second tracker is inside a frame only once its header has passed.
       A sync word that has begun leaves the frame held. A frame whose sync
       word begins inside the failed frame is adopted, not delivered.
     - ``held_adopt``, ``held_adopt_same`` and ``held_forged`` on both
       builds, framer unit testbench (``held_frame_one_beat_early``,
       ``held_frame_same_beat``)
   * - RH-2
     - After a held frame the second tracker follows SEQ + 1 with no window,
       so a provisional frame longer than 255 tester frames lets a missing
       count wrap and under-report the loss
     - Medium
     - The second tracker's frames after a held frame must also lie in the
       HUNT window after the reference frame unless the waiver holds.
     - ``held_window`` on both builds, framer unit testbench
       (``held_boundary_outside_window``, ``held_boundary_window_waived``)
   * - RH-3
     - The HUNT_LIMIT waiver was undefined for the second tracker, and an
       adopted frame under the waiver could get a missing count against a
       stale reference
     - Medium
     - The second tracker hunts under the framer's SEQ rule. HUNT_LIMIT
       counts from reset or the loss of lock until LOCKED, and an adopted
       frame's missing count is unknown while the waiver holds.
     - ``held_forged`` on the small build, ``hunt_limit_reached``, framer
       unit testbench (``held_waiver_before_accept``,
       ``held_waiver_at_verdict``, ``held_waiver_locked_again``)
   * - RH-4
     - A held FIRST frame's bank was not in use during the hold, so software
       could invalidate it and the adopted frame would open a pattern on an
       invalid bank that no commit could then clear
     - Medium
     - A held frame's verdict is the provisional verdict, so its bank stays
       in use until then (section 5.3 and the race table).
     - ``held_bank_write`` on both builds
   * - RH-5
     - A held frame followed by a later frame of the second tracker had no
       stated outcome
     - Low
     - A header that passes at the boundary drops the held frame. A frame of
       the second tracker that fails its CRC sends it back to hunting.
     - ``held_dropped`` and ``held_fail_hunt`` on both builds, framer unit
       testbench (``held_frame_boundary_fails``)
   * - RH-6
     - The verdict of a held frame, used by pattern close, record timing and
       bank use, was not defined
     - Low
     - It is the provisional verdict.
     - ``held_bank_write`` (bank in use until the verdict) and
       ``held_adopt`` (record at the verdict) on both builds
   * - RH-7
     - The pattern against which the second tracker applies the bank rule
       was open
     - Low
     - The pattern open at the time, a provisional FIRST frame's included.
     - ``held_bank_rule`` on both builds. A candidate that the rule refuses
       is taken again by the hunt in the same cycle, so the ports show the
       same records either way
   * - RH-8
     - The lock bound used the tester's bank frame length, while a false sync
       can name the other bank with longer frames
     - Low
     - The bound is stated for the longest frame that a valid bank admits.
     - Specification only (section 6.6); the relock proofs use the longer
       bank's frames

Back-to-back adoptions of held frames were found to overflow the framer's
delay line after the review, because each adoption's record holds the output
back and nothing in a locked stream drains it. The gate of section 6.4 (a
frame is adopted at a provisional verdict only once earlier delay has been
made up) bounds the line, and the framer unit runs ``framer_stress_small``
and ``framer_stress_large`` repeat such adoptions with and without idle
cycles.

5 Pin Wait and Torn Header Review
=================================

The bound on a source run's wait for the pins (interface specification,
sections 6.7 and 16.5) and the load rule for a torn fuse header (section
19.2) were reviewed after their first text was written and before their RTL
was merged, by a reviewer who had no part in them and read only the
requirements and the specification. Each row is a case that the review
showed against the first text.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RP-1
     - A false sync in a corrupted frame is accepted as a provisional frame
       with a SEQ ahead of the tester's. The pins stop and it is cut. Recorded
       as a LOCKED frame, it became the reference frame, so the source's
       frames fell outside the SEQ window and were refused until HUNT_LIMIT
     - Medium
     - A cut provisional frame is treated as a provisional frame that fails
       its CRC, except that it gets one record with CRCE and CUT and with
       MISS and CAP zero. The reference frame is unchanged and the framer
       hunts.
     - ``pin_cut_prov`` on both builds
   * - RP-2
     - Pins that keep sending beats that never form a frame restart the
       count at every beat, so the run waits without bound
     - Medium
     - Only a pin beat inside a frame restarts the count.
     - ``pin_cut_noise`` on both builds
   * - RP-3
     - CTRL.ABORT while the framer feeds fill beats ended the run and let pin
       beats meet the fill
     - Medium
     - ``pins_off`` stays high until the run has ended and the framer holds
       no pin state. A row in the race table.
     - ``pin_cut_abort`` on both builds
   * - RP-4
     - A CUT record without a frame, made at the pulse, could overtake the
       record of a LAST frame still waiting for its capture outcome
     - Medium
     - The record takes its place after every frame whose last beat arrived
       before the pulse, and acts on the pattern and on unload there. Its
       other fields are zero.
     - ``pin_cut_after_last`` on both builds
   * - RP-5
     - A torn header whose miscorrected COUNT reaches far past the next
       insertion made the passes read to the end of that COUNT and the scan
       read the same words again, 81 reads and about 12,490 cycles for one
       torn header in the large build
     - Medium
     - A pass stops at its first word that is not skippable, so a torn
       header adds at most two reads (306 cycles at the largest latency).
     - ``fuse_torn_header`` on both builds, fuse unit testbench
   * - RP-6
     - ``pins_idle`` was defined on ``pkt_in_valid``, so a tester that went
       on sending after the pins were given up kept the source from taking
       over
     - Low
     - ``pins_idle`` reads the beats that the framer takes.
     - ``pin_cut_stray`` on the small build
   * - RP-7
     - The text said every give-up is reported, while a give-up with no pin
       state held makes no record, and F was undefined for a partial header
     - Low
     - Both stated in sections 6.7 and 16.5.
     - ``pin_cut_short`` and ``pin_cut_header`` on both builds
   * - RP-8
     - "Zero beat" could be read as any beat of value zero, which would fail
       a legal header with a zero byte on the small build
     - Low
     - Named fill beats, marked as fill inside the framer.
     - Specification only
   * - RP-9
     - Section 19.3 still said a power loss leaves no torn header, and the
       source's reset outputs did not list the new ports
     - Low
     - Both corrected.
     - Specification only
   * - RP-10
     - With nested torn headers a word could be read three times, against
       the read rule
     - Low
     - Fixed by RP-5, as a pass no longer reads past the next header.
     - Fuse unit testbench

6 Scan Compression Review
=========================

The plan for scan decompressors and compactors in the nodes was reviewed
before its specification was written, by one reviewer who had no part in it
and read the requirements, the plan and the interface specification as built.
The reviewer worked cases by hand. The ring's behaviour across overruns,
skipped packets, failed and adopted frames, reset and bank switches, the slot
layout, the register space and the width of a response window entry held.
Each row is a fault that the review showed, with its fix in the specification
(sections 4.4, 5, 8.6, 9 and 13) and its test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC-1
     - The command that ends packet L - 1 also carries the capture. An
       uncompressed node shifts two cycles later and raises ``capture_req``
       one cycle after that. A compressed node with one more register stage
       would shift in the cycle of its own request, so its core captures one
       shift short, its compactor samples the previous shift's ``scan_out``
       and a fail of the last shift is committed in the next pattern or lost
     - High
     - No stage is added to one mode alone. The ring's term comes from its
       state flops and only a few channel bits follow the slot assembly, so
       the decompressor fits in stage 1. Every latency is the same in every
       mode.
     - ``compress_capture`` on both builds, the node's timing assertions,
       and the bounded proof ``node_modes`` in ``make formal``
   * - RC-2
     - The error fields were three bits with codes 1 to 6 in use, so a new
       code 8 would read as 0 with VALID clear. A map written without the
       new fields leaves m at zero and would fail a channel count rule
     - Medium
     - Rules 7 and 8 apply only with COMPRESS set, zeros in the new fields
       mean the old behaviour, and the error fields are four bits wide.
     - Scheduler unit testbench cases for codes 7 and 8, and every
       earlier test unchanged
   * - RC-3
     - A node in compare mode in one bank and compressed compare in the
       other fails on output 1 in one pattern and on chain 1 in the next.
       One counter per index reads 2 with no way to split it, and a log entry
       does not say which kind of vector it holds
     - Medium
     - Output fails have CH_MAX counters of their own, and every log entry
       has the OUTPUTS bit.
     - ``compress_alternate`` on both builds
   * - RC-4
     - Node 0 shifts back to back in bank 0, so a bank is always in use,
       and node 5 joins through bank 1 with a chain that captures X. An
       X-mask outside the banks could not be written, so the X reached the
       compacted output and the egress
     - Medium
     - The X-mask is a bank register of each node, under the bank's own
       write and in-use rules.
     - ``compress_xmask_join`` on both builds, with a chain driving X in
       the four-state simulator

7 Transparent Test and X-Mask Storage Review
============================================

The plan for the transparent in-field March test, and the change that moves
the X-masks into the nodes, were reviewed before their specification was
written, by one reviewer who had no part in them. The reviewer read the
requirements, the memory path, both plans and the interface specification
as built (sections 5, 11, 13.3, 18 and 19) and worked cases by hand.
Single-background and multi-background March C-, random programs that pass
destructively, stuck-at and transition detection whatever the contents, an
abort in either phase, the refusal of fuse loads and register records, the
write gap and the budget held. Each row is a fault that the review showed,
with its fix in the specification (sections 5, 13.3 and 18.8 to 18.12) and
its test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RT-1
     - up (r0, w1); down (r1, w0); (r0) over the solid and checkerboard
       backgrounds. In the checkerboard pass the first read expects the
       checkerboard while the memory holds the solid state, so writes
       derived from the expected datum leave every word off by 0x5555 or
       0xAAAA, the restore keeps the error and the memory fails.
       (w0); up (r1, w0); (r0) leaves every word inverted with no restore
     - High
     - Writes, signature inputs and the restore use the tracked state s(a),
       the boundary state and then the element's latest write, and never
       the datum that a read expects.
     - ``transparent_read_first`` on both builds, contents checked word by
       word and the result as the reference model predicts
   * - RT-2
     - A reset of ``rst_n`` in element 2 of March C- leaves 3,096 words
       inverted, ``hold`` falls and RESULT is cleared, so neither the owner
       nor software can tell. HOLD_LOST and a FAIL whose faulty read was
       written back do the same
     - Medium
     - ``intact`` in the memory request is high as ``hold`` falls only where
       every word is back (PASS, HOLD_TIMEOUT, ABORTED after its restore).
       The specification states that ``rst_n`` clears every repair register,
       so contents are lost across it until the power-up load ends.
     - ``transparent_intact`` on both builds, ``intact`` at every way a
       hold ends, reset in mid-test included
   * - RT-3
     - An owner leaves ``hold_ack`` high. ``hold`` may rise only while it is
       low, the timeout counted only from the rise and ABORT covered only
       the two phases, so BUSY stayed set and DONE never came
     - Medium
     - One limit counted from the start of the memory's turn covers both
       waits and ends with HOLD_TIMEOUT, ABORT ends either wait at once,
       and the group does not wait for the fall after it drops ``hold``.
     - ``transparent_hold`` on both builds, with owners that never drop
       ``hold_ack``, never raise it and drop it early, with and without
       ABORT
   * - RT-4
     - Bank 1 is VALID and software writes XMASK_LO of node 3 in bank 1.
       With the X-mask held in the node, the node takes the write and VALID
       stays set, so a frame naming bank 1 that the specification rejects is
       shifted with half a new mask and chain 35's X reaches output 3
     - Medium
     - The accept decision and the VALID clear stay with the other bank
       registers under the same rules, a write meeting a header in the same
       cycle included. An accepted write is forwarded to the nodes on one
       narrow write bus, and reads are answered from the node.
     - ``xmask_write_clears_valid`` and ``xmask_write_at_accept`` on both
       builds
   * - RT-5
     - March C- on 512 x 8 with four backgrounds reads 24 times per address
       in the prediction phase (5, then 6 for each later background with
       element 0's added read, then the restore), 98,304 cycles against
       the 86,016 of a formula without the added reads
     - Low
     - The read count of each phase counts the reads of the transformed
       program over all backgrounds, the added and restore reads included,
       and the specification gives the exact cycle count of both phases.
     - ``transparent_cycles`` on both builds, with four backgrounds and a
       program with a write-only element in the middle, against the
       reference model
