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
4,096 bits and place single-port SRAM macros above that. The table lists the
macros per build. The small build's four macros are counted by ``make
synth-small``. The large build's are those that the wrappers place for its
sizes, not yet counted by a finished run.

.. list-table::
   :header-rows: 1

   * - User
     - Array
     - Large build
     - Small build
   * - Egress replay queue (``sw_ram_1r1w``)
     - 256 x 67 (large), 256 x 41 (small)
     - 2 x ``RM_IHPSG13_1P_256x64_c2_bm_bist``, 2 x
       ``RM_IHPSG13_1P_256x8_c3_bm_bist``
     - 2 x ``RM_IHPSG13_1P_256x48_c2_bm_bist``
   * - In-system source banks (``sw_ram_sp``)
     - 2 x 1,024 x 32
     - 2 x ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 2 x ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
   * - Node fail logs (``sw_ram_1r1w``)
     - 32 x 96 per node
     - flops
     - flops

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

The small build's figures come from ``make synth-small`` at the default
``MEMORY_MAX_BITS`` of 4,096, on the design with the memory path, the fuse
controller and the in-system source connected. Slack is the worst setup
slack of paths captured by each clock, with ideal clocks and wires estimated
by fan-out. The large build's figures come from ``make synth-large`` on the
same RTL. The table gives the totals of both builds.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - Cells
     - 3,346,937
     - 303,664
   * - Flops
     - 574,751
     - 54,101
   * - SRAM macros
     - 6
     - 4
   * - Area (um2, cells and macros)
     - 54,557,362
     - 5,414,460
   * - Worst setup slack, ``clk``
     - -2.394 ns
     - -2.053 ns
   * - Worst setup slack, ``tck``
     - 9.751 ns
     - 9.754 ns

In the large build the 48 nodes take 3,068,096 cells.

The table gives the cells per unit of the small build, summed over the
unit's instances.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
   * - ``sw_node`` (6 nodes)
     - 220,667
   * - ``sw_shift_seq``
     - 18,935
   * - ``sw_bist_group`` (2 groups, with BIRA)
     - 18,410
   * - ``sw_fuse_ctrl``
     - 8,526
   * - ``sw_axi_src``
     - 6,381
   * - ``sw_tap_cfg``
     - 5,340
   * - ``sw_repair_chain`` (2 chains)
     - 5,319
   * - ``sw_framer``
     - 4,728
   * - ``sw_slot_sched``
     - 3,595
   * - ``sw_egress``
     - 3,480
   * - ``sw_regs``
     - 2,970
   * - Trees (fan-out and merge)
     - 589
   * - Top-level glue
     - 4,724

5 Timing Closure
================

The setup target is zero or more slack on both clocks at the slow corner,
at the stated periods. Two rounds of RTL changes were made. The table lists
the worst ``clk`` slack after each step.

.. list-table::
   :header-rows: 1

   * - Step
     - Worst ``clk`` slack
     - Worst path
   * - Scan path only, flop arrays
     - -2.526 ns
     - Sequencer control FIFO to skip bookkeeping
   * - Skip bookkeeping from registers, slot bounds registered
     - -0.479 ns
     - Skip decision to control FIFO count
   * - SRAM macros, skip decision without subtractions
     - -1.847 ns
     - Source burst address (``words_left`` to ``next_addr``)
   * - Burst address split at the page, PSN plus one registered, memory path
       and fuse controller connected
     - -2.053 ns
     - Fuse controller CRC (``crc_word`` into ``crc``)

Each figure was measured by ``make synth-small`` on the RTL of that step,
except the third, which came from the same script with a longer path report.
Setup timing is not closed. The remaining failing path chains two CRC-32C
steps of 32 and 24 bits in one cycle in the fuse controller. Splitting it
into one step per cycle, or registering the buffer read ahead of it, is the
next change.

6 Not Run
=========

Layout, hold timing, the fast corner and the equivalence check of the
netlist against the RTL were not run. The figures above are ideal-clock
estimates before placement.
