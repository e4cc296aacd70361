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
   * - RA-1
     - Unload without a bank: at P = 4,096 the next pattern's frame start
       (bank 1, node 3 added at offset 0, node 0 moved) reaches the nodes
       before the last pattern's unloads, so node 3 returns a stale entry and
       node 0 answers at the wrong offset under a good CRC
     - High
     - Every unload beat carries its frame's bank and is answered from that
       bank's map. Window entries hold a valid bit and their bank, and
       unload-only commands continue during the capture window.
     - Not yet run. Planned: join and leave at P_MAX and at P = 3W/2 with the
       slowest acknowledge, both builds
   * - RA-2
     - Skipped packets: at W = 32, P = 48 an overrun skips PSN 103 onward,
       the egress echoes stimulus, expected and mask bits in owned positions,
       and the beat holding the end of PSN 102 and the start of PSN 103 loses
       PSN 102's response or returns PSN 99 of the previous frame
     - High
     - Each unload beat states per packet whether it was shifted. Nodes
       answer skipped packets with owned lanes and zero data, and the
       boundary beat is unloaded with its shifted part answered.
     - Not yet run. Planned: overrun in mid-pattern in stream and compare
       mode on both builds, payload checked bit by bit against the reference
       model
