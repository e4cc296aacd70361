=====================
Soapwort-PSN Synthesis
=====================

1 Flow
======

Each build is synthesized whole from its file list (``rtl/sw_psn_large.f``,
``rtl/sw_psn_small.f``) by ``make synth`` against the slow corner of IHP
SG13G2 (``sg13g2_stdcell_slow_1p08V_125C``, 1.08 V, 125 C). The technology
and cell LEF views give the wire estimates. The hierarchy is kept, so cells
are counted per unit. Arrays above 4,096 bits must reach synthesis as SRAM
macros (``MEMORY_MAX_BITS``), and every macro is read from its own slow
Liberty view as a black box. The commands of the synthesis tool stay in
``tools/``.

Synthesis reads the RTL with ``SW_SRAM_MACROS`` defined, and so does
simulation whenever the macro models are in the file list. Lint and the
elaboration check leave it unset and read the flop arrays of the RAM
wrappers, which have the same behaviour at the ports.

2 Constraints
=============

One SDC file (``syn/sw_psn.sdc``) serves both builds. The table lists its
clocks and port delays.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``clk``
     - 12.5 ns (80 MHz)
   * - ``tck``
     - 50.0 ns (20 MHz)
   * - Input delay, maximum
     - 30% of the period of the port's clock
   * - Input delay, minimum
     - 0.5 ns on ``clk`` ports, 2.0 ns on TAP ports
   * - Output delay, maximum
     - 30% of the period of the port's clock
   * - Output delay, minimum
     - 0 ns
   * - TAP ports
     - ``tms``, ``tdi``, ``trst_n``, ``tdo``, ``tdo_en`` on ``tck``

The table lists the timing exceptions and their reasons.

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``clk`` and ``tck`` asynchronous
     - The two domains meet only in the synchronizer wrappers and the
       configuration handshake.
   * - False path from ``rst_n`` and ``trst_n``, at every step
     - The ports reach only the release synchronizers, whose assertion is
       asynchronous and whose release is retimed to the domain clock.
   * - False path to every asynchronous reset pin, before placement only
     - The synchronized reset nets have no buffer tree before placement. From
       placement on the layout sets ``TIME_RESETS=1`` and their recovery and
       removal checks are timed.

Clocks are ideal. No uncertainty or derate is set.

3 Memories
==========

The RAM wrappers ``sw_ram_sp`` and ``sw_ram_1r1w`` keep flop arrays up to
4,096 bits and place single-port SRAM macros above that. The queues of the
response path (the egress replay queue and the sequencer's unload and control
queues) and the two banks of the in-system source are the arrays above that
size. The node fail logs (32 entries per node), the stimulus FIFO (two banks
of 64 beats) and the egress output, frame and record queues stay in flops.
The table lists the macros that ``make synth`` placed in each build.

.. list-table::
   :header-rows: 1

   * - Macro
     - Large build
     - Small build
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist`` (in-system source banks)
     - 2
     - 2
   * - ``RM_IHPSG13_1P_256x64_c2_bm_bist``
     - 6
     - 4
   * - ``RM_IHPSG13_1P_256x48_c2_bm_bist``
     - 8
     - 4
   * - ``RM_IHPSG13_1P_256x8_c3_bm_bist``
     - 0
     - 4
   * - Total
     - 16
     - 14

``sw_ram_sp`` places macros side by side for width. A write cycle leaves the
macro output unchanged, as it leaves ``rdata`` unchanged in the flop array,
so the read data of both arrangements are equal in every cycle.

``sw_ram_1r1w`` places even addresses in one bank and odd addresses in the
other, each bank one macro deep (the upper half of each 256-word macro is
unused). A read takes its bank. A write to the bank being read waits in a
held register of one entry and is written in the next cycle in which that
bank is not read. Read data keep the one-cycle latency and hold between
reads. With sequential writes and sequential reads of entries written in
earlier cycles, as the replay queue makes them, a held write has always
drained before the next write to its bank and before any read of its
entry, so one held entry is enough. Assertions in the wrapper flag a
second held write, a read of the held entry and a write over it. The
wrapper has no reset. A held write from power-up is dropped in the first
cycle without a read, which the reset of the user gives.

The RAM testbench (``dv/unit/ram``) runs both queue widths against a flop
reference on FIFO traffic with the macro models and compares the read data
in every cycle.

4 Results
=========

The figures come from ``make synth-small`` and ``make synth-large`` at the
default ``MEMORY_MAX_BITS`` of 4,096. Slack is the worst setup slack of paths
captured by each clock, with ideal clocks and wires estimated by fan-out.
"Before" is the design before the response path change (four-packet node
window, unload in the command stream, egress output queue) and the timing
changes of section 5. "After" is the design with them, before the last change
to the redundancy analysis (a fail presented while it is busy), which adds a
few gates to one state decision and was not synthesized in the full builds.
The table gives the totals.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, before
     - Large, after
     - Small, before
     - Small, after
   * - Cells
     - 3,346,937
     - 2,387,112
     - 303,664
     - 261,489
   * - Flops
     - 574,751
     - 428,572
     - 54,101
     - 50,555
   * - SRAM macros
     - 6
     - 16
     - 4
     - 14
   * - Area (um2, cells and macros)
     - 54,557,362
     - 40,535,994
     - 5,414,460
     - 5,421,108
   * - Worst setup slack, ``clk``
     - -2.394 ns
     - -1.702 ns
     - -2.053 ns
     - -0.992 ns
   * - Worst setup slack, ``tck``
     - 9.751 ns
     - 9.751 ns
     - 9.754 ns
     - 9.754 ns

The table gives the cells per unit after the change, summed over the unit's
instances.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large
     - Small
   * - ``sw_node`` (48 and 6 nodes)
     - 2,044,718
     - 141,206
   * - ``sw_shift_seq``
     - 46,265
     - 46,724
   * - ``sw_bist_group`` (8 and 2 groups, with BIRA)
     - 98,462
     - 18,716
   * - ``sw_repair_chain`` (8 and 2 chains)
     - 41,835
     - 5,311
   * - ``sw_egress``
     - 38,533
     - 12,803
   * - ``sw_tap_cfg``
     - 26,612
     - 5,385
   * - ``sw_slot_sched``
     - 23,172
     - 3,584
   * - ``sw_fuse_ctrl``
     - 20,522
     - 9,262
   * - ``sw_axi_src``
     - 6,639
     - 6,609
   * - ``sw_framer``
     - 4,988
     - 4,770
   * - ``sw_regs``
     - 3,236
     - 3,220
   * - Trees (fan-out and merge)
     - 15,801
     - 1,318
   * - Top-level glue and reset synchronizers
     - 16,329
     - 2,581

The node falls from 63,919 to 42,598 cells in the large build (33 %) and from
36,778 to 23,534 in the small build (36 %). The table gives each node's
submodules per node, before and after, as cells and flops. The fail log is
the node's ``sw_ram_1r1w`` of 32 entries, counted as the node total less the
other submodules.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Large, before
     - Large, after
     - Small, before
     - Small, after
   * - ``sw_node_resp`` (responses)
     - 29,868 cells, 4,776 flops
     - 8,369 cells, 1,144 flops
     - 17,129 cells, 2,644 flops
     - 3,862 cells, 616 flops
   * - ``sw_node`` (assembly, core port, handshake)
     - 10,634 cells
     - 10,601 cells
     - 5,069 cells
     - 5,107 cells
   * - ``sw_node_regs`` (chain lengths, registers)
     - 6,756 cells
     - 6,740 cells
     - 3,647 cells
     - 3,647 cells
   * - ``sw_node_cmp`` (compare, fail counts)
     - 3,141 cells
     - 3,369 cells
     - 1,661 cells
     - 1,719 cells
   * - Fail log
     - 13,541 cells
     - 13,520 cells
     - 9,272 cells
     - 9,199 cells

The response storage fell from 32 packets to 4 and the response logic by
72 % (large) and 77 % (small). The node as a whole did not halve, because
the fail log, the chain lengths and registers, and the compare logic are
required features and stay. The sequencer and the egress grew by the
queues that now hold the capture-window lag once for all nodes.

5 Timing Closure
================

The setup target is zero or more slack on both clocks at the slow corner,
at the stated periods. The table lists the worst ``clk`` slack after each
step of RTL changes.

.. list-table::
   :header-rows: 1

   * - Step
     - Worst ``clk`` slack
     - Worst path
   * - Scan path only, flop arrays
     - -2.526 ns (small)
     - Sequencer control FIFO to skip bookkeeping
   * - Skip bookkeeping from registers, slot bounds registered
     - -0.479 ns (small)
     - Skip decision to control FIFO count
   * - SRAM macros, skip decision without subtractions
     - -1.847 ns (small)
     - Source burst address (``words_left`` to ``next_addr``)
   * - Burst address split at the page, PSN plus one registered, memory path
       and fuse controller connected
     - -2.053 ns (small), -2.394 ns (large)
     - Fuse controller CRC (``crc_word`` into ``crc``)
   * - Fuse CRC from a registered word through two XOR-tree steps, source
       segments registered before the burst split and length from partial
       products, register counters counted by enable, analysis subset
       registered, framer width and count limit taken a stage early,
       response path change
     - -0.992 ns (small), -1.702 ns (large)
     - Small: sequencer run expansion (``run_phase``). Large: source burst
       address (``frame_words`` into ``u_rd/load_addr``)
   * - Same RTL, after changes in other units, with the ten worst endpoints
       reported
     - -0.410 ns (small)
     - Sequencer last-beat test (``beat_index``) into the unload queue's
       fetch position
   * - Sequencer last beat from a down-counter of the beats left
     - -1.580 ns (small)
     - Sequencer run expansion (``run_phase`` to ``run_phase``)
   * - Run expansion phases from sums formed side by side
     - 0.287 ns (small)
     - Source fetch address (``frame_words`` into ``fetch_addr``)
   * - Framer hunt counter stepped apart from its limit compare
     - 0.373 ns (small), -2.058 ns (large)
     - Small: source fetch address. Large: source burst address, then the
       slot scheduler's node pass (``vnode`` into ``wait_count``, -0.175 ns)
   * - Slot scheduler's checked node picked a cycle ahead of its checks
     - 0.881 ns (small), -1.164 ns (large)
     - Small: sequencer beat queue count (``rd_psn`` into ``count``). Large:
       source burst address only

Each figure was measured by ``make synth-small`` or ``make synth-large`` on
the RTL of that step, except the third, which came from the same script with
a longer path report. The small build meets the setup target. The large build
misses it only on the source's burst address. Among its ten worst endpoints,
the closest of the scan path units is the sequencer's beat read position
(``beat_rd``) at 0.179 ns. Synthesis relaxes the whole clock once one path
misses it by far, so the scan path units of the large build must be timed
again once the source path meets. The large build's figure for the
source path is worse than the source reaches when the same script
synthesizes it alone (12.5 ns met with 1.19 ns to spare).

The table gives the cells of the units changed by the last four steps, from
the runs of those steps. The large build was not synthesized before the
framer step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Small, before the steps
     - Small, last step
     - Large, framer step
     - Large, last step
   * - ``sw_shift_seq``
     - 46,676
     - 46,914
     - 46,121
     - 46,315
   * - ``sw_slot_sched``
     - 3,608
     - 3,643
     - 23,181
     - 23,455
   * - ``sw_framer``
     - 4,764
     - 4,794
     - 4,984
     - 5,027

Slack also moves between runs of unchanged units, because synthesis trades
spare time for area across the whole design. The source fetch address went
from 0.373 ns to 0.959 ns in the small build between the last two steps with
no change to the source.

6 Not Run
=========

Layout, hold timing, the fast corner and the equivalence check of the
netlist against the RTL were not run. The figures above are ideal-clock
estimates before placement.
