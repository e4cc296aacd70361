======================
Soapwort-PSN Synthesis
======================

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

One SDC file (``syn/sw_psn.sdc``) serves both builds, every unit
synthesized alone and every layout run. A unit without a ``tck`` port gets
no ``tck`` clock and no TAP port delays. Every input and output port has a
minimum and a maximum delay. The table lists its clocks and port delays.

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
   * - False path from ``tck`` to the request synchronizer
       (``u_xfer/u_sync_tap``) and from ``clk`` to the acknowledge
       synchronizer (``u_sync_clk``)
     - The request, alive, acknowledge and idle bits cross only into the
       first flops of these wrappers, which resolve a metastable sample.
   * - Maximum delay of one ``clk`` period (12.5 ns) without clock latency,
       from ``xfer_write``, ``xfer_addr`` and ``xfer_data`` (53 bits) to
       ``u_xfer/cfg_req``, and from ``u_xfer/result_err``, ``result_data``
       and ``result_crc`` (41 bits) to the holding registers of every
       mailbox (``hold_error``, ``hold_addr``, ``hold_data``)
     - The handshake data buses pass no synchronizer. Each is loaded at the
       edge that raises its request or acknowledge and is sampled no sooner
       than two periods of the far clock later, so one ``clk`` period leaves
       the synchronizer at least one period to resolve. The clock trees of
       the two domains are unrelated, so their latency is left out.
   * - False path for hold on the same two buses
     - Each bus holds still from its load until the far side has taken it.
   * - False path from ``clk`` to ``rst_pending`` and from ``tck`` to the
       flops of ``u_xfer/u_ready_rst_sync``
     - ``rst_n`` sets the ``tck`` flag ``rst_pending`` asynchronously, and the
       flag is read only through ``u_sync_clk``. ``tap_alive`` resets the
       ``clk`` release synchronizer ``u_ready_rst_sync``, which retimes its
       own release. Recovery and removal at either flop have no fixed phase
       to the launching clock. The ``clk`` reset into ``u_ready_rst_sync``
       stays timed.
   * - False path from ``rst_n`` and ``trst_n``, at every step, chip top only
     - The ports reach only the release synchronizers, whose assertion is
       asynchronous and whose release is retimed to the domain clock. A unit
       run sets ``SYNC_RESET_PORTS=1``, because its reset ports carry the
       synchronizer outputs, and times them as inputs of their clock.
   * - False path to every asynchronous reset pin, before placement only
     - The synchronized reset nets have no buffer tree before placement. From
       placement on the layout sets ``TIME_RESETS=1`` and their recovery and
       removal checks are timed.

No other path runs between ``clk`` and ``tck``. The reset synchronizers of
the chip top take their inputs from the reset ports and have no path from
the other clock. The two reset crossings of the TAP are the only asynchronous
pins that a register of the other clock reaches. The two clocks are not declared asynchronous, because in
the layout's timer a clock group outranks a maximum delay and would leave
the data buses unbounded. That timer has no data-path-only delay, so the
bounds are given with ``-ignore_clock_latency``.

The registers of the crossings are found by name, under ``u_tap_cfg`` in the
chip and at the top of the ``tap_cfg`` run. A name that matches no register
stops the reading of the SDC, which fails synthesis and layout rather than
leaving a renamed register timed as a synchronous path. The crossings are
timed by ``make synth``, by ``make synth-unit`` of ``sw_tap_cfg``, and in
the layout runs ``small`` and ``tap_cfg``. In the large build both ends of
both buses lie inside ``sw_tap_cfg``, so the ``tap_cfg`` run holds every
crossing of the chip, and no other unit run has a ``tck`` port.

Clocks are ideal in synthesis and propagated in the layout from clock tree
synthesis on. No uncertainty or derate is set.

3 Memories
==========

The RAM wrappers ``sw_ram_sp`` and ``sw_ram_1r1w`` keep flop arrays up to
4,096 bits and place single-port SRAM macros above that. The queues of the
response path (the egress replay queue and the sequencer's unload and control
queues) and the two banks of the in-system source are the arrays above that
size. The node fail logs (32 entries per node), the stimulus FIFO (two banks
of 64 beats) and the egress output, frame and record queues stay in flops.
The table lists the macros that ``make synth`` places in each build on
commit e2cf475, by the arrays that hold them. A queue wider than one macro
takes several side by side in each bank.

.. list-table::
   :header-rows: 1

   * - Macro
     - Arrays
     - Large build
     - Small build
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - In-system source banks (``u_axi_src/u_out``)
     - 2
     - 2
   * - ``RM_IHPSG13_1P_256x64_c2_bm_bist``
     - Sequencer unload queue (4) and control queue (2)
     - 6
     - 6
   * - ``RM_IHPSG13_1P_256x48_c2_bm_bist``
     - Egress replay queue (4), and in the large build the sequencer unload
       queue (4)
     - 8
     - 4
   * - ``RM_IHPSG13_1P_256x8_c3_bm_bist``
     - Sequencer control queue (2), and in the small build the sequencer
       unload queue (4)
     - 2
     - 6
   * - Total
     -
     - 18
     - 18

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
default ``MEMORY_MAX_BITS`` of 4,096. Slack is the worst setup slack of the
paths captured by each clock, with ideal clocks. The first slack row
estimates every wire from the area of the whole top, as synthesis does for
all its reports. The second counts the load of the pins alone. "Before" is
the design before the response path change (four-packet node window, unload
in the command stream, egress output queue) and the timing changes of
section 5. "Release" is release 1.0, with both and with the pin wait bound,
the torn-header load rule and the module splits, measured on the release
commit. The table gives the totals.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large, before
     - Large, release
     - Small, before
     - Small, release
   * - Cells
     - 3,346,937
     - 2,421,112
     - 303,664
     - 247,745
   * - Flops
     - 574,751
     - 429,097
     - 54,101
     - 46,790
   * - SRAM macros
     - 6
     - 18
     - 4
     - 18
   * - Area (um2, cells and macros)
     - 54,557,362
     - 40,899,748
     - 5,414,460
     - 5,365,609
   * - Worst setup slack, ``clk``
     - -2.394 ns
     - 0.107 ns
     - -2.053 ns
     - 0.212 ns
   * - Worst setup slack, ``clk``, no wires
     - not measured
     - 4.690 ns
     - not measured
     - 4.691 ns
   * - Worst setup slack, ``tck``
     - 9.751 ns
     - 9.751 ns
     - 9.754 ns
     - 9.754 ns
   * - Failing endpoints
     - not counted
     - none
     - not counted
     - none

The table gives the cells per unit of the release, summed over the unit's
instances.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large
     - Small
   * - ``sw_node`` (48 and 6 nodes)
     - 2,075,978
     - 144,131
   * - ``sw_shift_seq``
     - 45,749
     - 28,591
   * - ``sw_bist_group`` (8 and 2 groups, with BIRA)
     - 98,658
     - 18,757
   * - ``sw_repair_chain`` (8 and 2 chains)
     - 41,969
     - 5,300
   * - ``sw_egress``
     - 38,913
     - 12,972
   * - ``sw_tap_cfg``
     - 26,372
     - 5,367
   * - ``sw_slot_sched``
     - 23,298
     - 3,611
   * - ``sw_fuse_ctrl``
     - 20,533
     - 9,313
   * - ``sw_axi_src``
     - 6,927
     - 6,764
   * - ``sw_framer``
     - 6,703
     - 5,570
   * - ``sw_regs``
     - 3,293
     - 3,212
   * - Trees (fan-out and merge)
     - 15,801
     - 1,318
   * - Top-level glue and reset synchronizers
     - 16,918
     - 2,839

The node fell from 63,919 to 42,598 cells in the large build (33 %) and from
36,778 to 23,534 in the small build (36 %) with the response path change.
The table gives each node's submodules per node, before and after that
change, as cells and flops, from the ``make synth`` runs of that change. The fail log is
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

4.1 Scan compression
--------------------

Scan compression adds the ring, the XOR trees of the phase shifter and the
compactor and the output fail counts to every node, and both banks'
X-masks to the slot scheduler, which carried them to the nodes until they
were moved into the nodes (section 4.2). The table
gives one large-build node alone before and after compression, from ``make
synth-unit UNIT=sw_node UNIT_LIST=rtl/node/sw_node.f`` at the slow corner.
Synthesis moves the phase shifter's XOR trees out of ``sw_node_decomp``
into the node's own logic, and the compactor and the fail log are counted
in ``sw_node_cmp``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells, whole node
     - 42,442
     - 44,440
   * - Cells, ``sw_node`` own logic
     - 10,476
     - 11,690
   * - Cells, ``sw_node_cmp``
     - 16,656
     - 17,126
   * - Cells, ``sw_node_resp``
     - 8,479
     - 8,662
   * - Cells, ``sw_node_regs``
     - 6,779
     - 6,801
   * - Cells, ``sw_node_capture``
     - 52
     - 52
   * - Cells, ``sw_node_decomp``
     - none
     - 109
   * - Flops
     - 7,376
     - 7,558
   * - Setup slack at 80 MHz, ideal clock (ns)
     - 0.092
     - 0.129

The next table gives the units that compression changed in the whole
builds, release 1.0 against the compression commit 4626b98, from ``make
synth-large`` and ``make synth-small``. The 48 nodes of the large build grew
by 4.6 %, inside the budget of 10 %. The slot scheduler more than doubled in
the large build, because it holds the X-masks of both banks (6,144 flops
there) and a slot width per mode.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large, release
     - Large, compression
     - Small, release
     - Small, compression
   * - ``sw_node`` (48 and 6 nodes)
     - 2,075,978
     - 2,171,995
     - 144,131
     - 152,055
   * - ``sw_slot_sched``
     - 23,298
     - 59,019
     - 3,611
     - 6,296
   * - ``sw_shift_seq``
     - 45,749
     - 46,378
     - 28,591
     - 29,667
   * - Whole build
     - 2,421,112
     - 2,555,348
     - 247,745
     - 259,150
   * - Flops
     - 429,097
     - 445,318
     - 46,790
     - 48,328
   * - Worst setup slack, ``clk``
     - 0.107 ns
     - -0.258 ns
     - 0.212 ns
     - -0.032 ns
   * - Worst setup slack, ``clk``, no wires
     - 4.690 ns
     - 4.704 ns
     - 4.691 ns
     - 4.640 ns

The sequencer's change is the window room check of section 5. No other
unit's RTL changed.

4.2 X-masks in the nodes
------------------------

The X-masks of both banks were moved from the slot scheduler into the nodes,
and the scheduler forwards each taken X-mask write on a 45-bit write bus
(large build). The table gives both units alone in the large build before
the move (commit ec4fda9) and after it (commit 9b0cd26), from ``make
synth-unit UNIT=sw_slot_sched UNIT_LIST=rtl/sched/sw_slot_sched.f`` and
``make synth-unit UNIT=sw_node UNIT_LIST=rtl/node/sw_node.f`` at the slow
corner.

.. list-table::
   :header-rows: 1

   * - Figure
     - Scheduler, before
     - Scheduler, after
     - Node, before
     - Node, after
   * - Cells
     - 55,517
     - 28,765
     - 44,440
     - 44,883
   * - Flops
     - 11,046
     - 4,947
     - 7,558
     - 7,704
   * - Ports
     - 14
     - 15
     - 16
     - 17
   * - Port bits
     - 9,087
     - 2,988
     - 800
     - 717
   * - Setup slack at 80 MHz, ideal clock (ns)
     - 1.408
     - 0.977
     - 0.129
     - -0.734
   * - Setup slack at 80 MHz, no wires (ns)
     - 4.345
     - 4.359
     - 2.959
     - 2.531

The scheduler lost 6,099 flops, the 6,144 X-mask bits less the 45 of the
write bus register, and 6,099 port bits. Each node gained 146 flops, 128 of
them X-mask bits, and its ``sw_node_regs`` grew from 6,801 to 7,365 cells.
The 48 nodes of the large build therefore grow by about 21,300 cells
against the scheduler's 26,752 fewer.

The node misses the clock in this run by 0.734 ns at 19 endpoints. The
failing paths are the two that were worst before the move, from the input
ports through the adders of the map end registers (``nmap`` into
``map_next_end``, 0.129 ns before) and of the remaining pattern length
(``cmd`` into ``s1_remain``, 0.514 ns before). Their RTL did not change
and holds no X-mask logic. The unit run times every input port 3.75 ns
into the cycle. The routed ``node`` run of the same RTL has 4.018 ns of
setup slack at the slow corner (section 6.4).

4.3 Transparent test and closure runs
-------------------------------------

The table gives the whole builds before this change (commit ec4fda9, with
the X-masks in the scheduler), after the framer and redundancy analysis
timing changes of section 5 (commit 75dc222, small build only), with
every change of the X-mask move and the transparent test merged (commit
4b810f2), and on the final RTL (commit 8978b1d), which adds the node's
stage 3 X-mask register and the BIST group's area change. Every figure
comes from ``make synth-small`` or ``make synth-large``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small, ec4fda9
     - Small, 75dc222
     - Small, 4b810f2
     - Small, 8978b1d
     - Large, ec4fda9
     - Large, 4b810f2
     - Large, eaae671
     - Large, 8978b1d
   * - Cells
     - not kept
     - 259,039
     - 263,158
     - 263,244
     - 2,558,204
     - 2,573,619
     - 2,581,206
     - 2,588,152
   * - ``sw_bist_group`` (2 and 8 groups)
     - not kept
     - 18,636
     - 21,909
     - 21,622
     - 98,659
     - 112,218
     - 112,376
     - 111,408
   * - ``sw_node`` (6 and 48 nodes)
     - not kept
     - not kept
     - 153,997
     - 154,504
     - not kept
     - 2,203,181
     - 2,211,744
     - 2,218,519
   * - ``sw_slot_sched``
     - not kept
     - not kept
     - 4,639
     - 4,614
     - not kept
     - 30,531
     - 30,485
     - 30,408
   * - Worst setup slack, ``clk`` (ns)
     - -0.250
     - 0.758
     - 0.353
     - 0.620
     - 0.161
     - -0.291
     - -0.159
     - 0.536

Commit eaae671 is 4b810f2 with the node's stage 3 X-mask register. The
BIST group grows by 16.0 % in the small build (21,622 against 18,636 cells
on 75dc222, whose groups differ from release 1.0 only in the redundancy
analysis record register) and by 12.9 % (111,408 against 98,659 on ec4fda9) in the large build, against a
budget of 15 %. About 1,500 cells of each group are the transparent test's
own logic (hold handshake and limit, tracked state, both signatures, the
prediction phase and restore in the position advance, the result codes and
TSUMMARY), which weighs more in the 16 memories of a small-build group.
The second attempt (commit 4709a89) took about 100 cells from each group
by decoding the failing element and the last-element flag from the
position advance's multiplexers.

The large build missed ``clk`` on 4b810f2 by 0.291 ns in a node, from the
stage 3 bank bit through the X-mask select, the compactor and the compare
into the fail log. The select now takes the stage 2 bank into a register
(design document, section 3.6), and on eaae671 the worst path moved to the
pin wait count of the in-system source into the framer's delay line
(-0.159 ns at seven endpoints), whose RTL the change did not touch.
On 8978b1d both builds meet ``clk`` with no failing endpoint, 0.620 ns (small) and 0.536 ns (large), with 4.701 ns and 4.687 ns without wires.

4.4 Sign-off runs
-----------------

The table gives both builds on commit 6eeacc7, which has the RTL of
b1f1010 (the TAP crossing across resets, the egress record frames and the
framer's adoption make-up) with the reset crossing constraints of section 2,
and on commit e2cf475, which adds the framer's ADOPT descriptor queue. Every
figure comes from ``make synth-small`` or ``make synth-large``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Small, 6eeacc7
     - Small, e2cf475
     - Large, 6eeacc7
     - Large, e2cf475
   * - Cells
     - 263,641
     - 263,700
     - 2,579,850
     - 2,582,844
   * - Flops
     - 49,190
     - 49,225
     - 451,327
     - 451,362
   * - SRAM macros
     - 18
     - 18
     - 18
     - 18
   * - Area (um2, cells and macros)
     - 5,603,974
     - 5,609,036
     - 43,288,021
     - 43,316,051
   * - Worst setup slack, ``clk``
     - 0.800 ns
     - 0.929 ns
     - 0.614 ns
     - 0.819 ns
   * - Worst setup slack, ``clk``, no wires
     - 4.691 ns
     - 4.702 ns
     - 4.704 ns
     - 4.702 ns
   * - Worst setup slack, ``tck``
     - 9.754 ns
     - 9.754 ns
     - 9.751 ns
     - 9.751 ns
   * - Failing endpoints
     - none
     - none
     - none
     - none

Both builds meet both clocks on both commits. The worst ``clk`` endpoint
of the large build is the source's next frame address
(``u_axi_src/u_fetch/next_frame_addr[29]``) on both commits. A run on the
parent of b1f1010 had missed the clock there by 0.040 ns with the same
source RTL, so its slack moves with the area traded elsewhere (section 5).
In the small build the worst path is the register block's TAP response
(``missing_pending`` into ``tap_rsp``) on 6eeacc7 and the source's pin wait
count into the framer's delay line occupancy (``u_line/occupancy_q``) on
e2cf475.

The table gives the cells per unit on e2cf475, summed over the unit's
instances.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large
     - Small
   * - ``sw_node`` (48 and 6 nodes)
     - 2,213,814
     - 154,511
   * - ``sw_bist_group`` (8 and 2 groups, with BIRA)
     - 111,511
     - 21,813
   * - ``sw_shift_seq``
     - 46,766
     - 29,720
   * - ``sw_repair_chain`` (8 and 2 chains)
     - 41,946
     - 5,316
   * - ``sw_egress``
     - 39,222
     - 13,003
   * - ``sw_slot_sched``
     - 30,408
     - 4,640
   * - ``sw_tap_cfg``
     - 26,470
     - 5,044
   * - ``sw_fuse_ctrl``
     - 20,228
     - 9,358
   * - ``sw_framer``
     - 7,140
     - 6,094
   * - ``sw_axi_src``
     - 6,899
     - 6,766
   * - ``sw_regs``
     - 3,242
     - 3,141
   * - Trees (fan-out and merge)
     - 15,801
     - 1,318
   * - Top-level glue and reset synchronizers
     - 19,397
     - 2,976

5 Timing Closure
================

The setup target is zero or more slack on both clocks at the slow corner, at
the stated periods, in ``make synth`` of both builds. The table lists the
worst ``clk`` slack after each step of RTL changes.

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
   * - Same RTL after later changes in other units, ten worst endpoints
       reported
     - -0.410 ns (small), -1.801 ns (large)
     - Small: sequencer last-beat test (``beat_index``) into the unload
       queue's fetch position. Large: sequencer run expansion
   * - Source body request decided from the beat count a cycle early, body
       address and next frame address registered
     - -0.773 ns (small), -3.011 ns (large)
     - Small: sequencer stimulus FIFO from the ingest beat index. Large:
       sequencer run expansion
   * - Sequencer last beat from a down-counter of the beats left (scan path
       units alone, without the source step)
     - -1.580 ns (small)
     - Sequencer run expansion (``run_phase`` to ``run_phase``)
   * - Run expansion phases from sums formed side by side
     - 0.287 ns (small)
     - Source fetch address (``frame_words`` into ``fetch_addr``)
   * - Framer hunt counter stepped apart from its limit compare
     - 0.373 ns (small), -2.058 ns (large)
     - Small: source fetch address. Large: source burst address
   * - Slot scheduler's checked node picked a cycle ahead of its checks
     - 0.881 ns (small), -1.164 ns (large)
     - Small: sequencer beat queue count. Large: source burst address
   * - The source step and the scan path steps together
     - 1.257 ns (small), 0.369 ns (large)
     - Small: source next frame address (``frame_words`` into
       ``next_frame_addr``). Large: sequencer unload queue count
       (``buf_head`` into ``count``)
   * - Held frames in the framer, egress replay on the shared queue with two
       heads
     - 0.976 ns (small), -2.496 ns (large)
     - Large: 28 endpoints of one node's unload lookup, behind a chain of 13
       inverters that synthesis built for the unload's bank bit
   * - Node unload lookup resolved for both banks side by side
     - 0.437 ns (small), 0.184 ns (large)
     - Small: slot scheduler map registers. Large: sequencer beat queue
       count (``rd_psn`` into ``count``)
   * - Release 1.0: pin wait bound, torn-header load rule, framer, source
       and node split into modules
     - 0.212 ns (small), 0.107 ns (large)
     - Small: framer header (``u_candidate/s3_header_q``) into the delay
       line. Large: source next frame address (``fetch_addr`` into
       ``u_fetch/next_frame_addr``)
   * - Scan compression in the nodes, X-masks in the slot scheduler
       (commit 2d99bb4)
     - -0.153 ns (small), 0.070 ns (large)
     - Small: sequencer window room check (``rd_psn`` less the oldest held
       PSN) into the beat queue count
   * - Window room check by equality with the PSNs each held entry reaches
       (commit 4626b98)
     - -0.032 ns (small), -0.258 ns (large)
     - Small: framer SEQ window check (``ref_seq_q``) into the delay line,
       two endpoints. Large: redundancy analysis record of BIST group 3
       (``u_store/fill`` into ``rec``), nine endpoints
   * - Same framer and BIRA RTL after later changes in other units (commit
       ec4fda9)
     - -0.250 ns (small), 0.161 ns (large)
     - Small: framer SEQ window check (``u_candidate/s3_header_q``) through
       the accept pulse into the slot scheduler's X-mask registers, 20
       endpoints. Large: sequencer unload queue count (``buf_head`` into
       ``count``)
   * - Framer missing count formed from stage 2, BIRA records loaded in every
       check cycle (commit 75dc222)
     - 0.758 ns (small), large not measured
     - Small: framer missing count register (``prim_q`` into
       ``u_candidate/seq_miss_q``)

Each figure was measured by ``make synth-small`` or ``make synth-large`` on
the RTL of that step, except the third, which came from the same script with
a longer path report. The source step and the three scan path steps were
made side by side and measured apart, so the rows between them do not
contain each other's changes. The release met the setup target on both
clocks of both builds. With scan compression neither build meets it: the
sequencer path that failed first was changed, and the next run failed in
the framer (small) and in a BIST group (large), units whose RTL did not
change. The best figures are 0.070 ns (large, commit 2d99bb4) and -0.032 ns
(small, commit 4626b98). The README lists the miss as a known issue.

On commit ec4fda9 the framer path missed the clock again in the small build,
now through the accept pulse into the slot scheduler, while the large build
met it and had no BIRA endpoint among its ten worst. The framer and the
redundancy analysis were then changed as described below, and the small
build met the clock with 0.758 ns and no failing endpoint. The large build
was not synthesized again on those changes.

The table lists the closest endpoints of release 1.0 in the large build.

.. list-table::
   :header-rows: 1

   * - Endpoint
     - Slack
   * - ``u_axi_src/u_fetch/next_frame_addr[29]``
     - 0.107 ns
   * - ``u_axi_src/u_fetch/next_frame_addr[28]``
     - 0.240 ns
   * - ``u_framer/u_line/line_q[7][38]``
     - 0.380 ns
   * - ``u_axi_src/u_fetch/next_frame_addr[27]``
     - 0.389 ns
   * - ``u_framer/u_line/line_q[7][35]``
     - 0.429 ns

The sequencer's run expansion stepped the phase twice per cycle through a
compare and a subtraction. It now forms phase + W and phase + 2W, each less
0, P or 2P, side by side from offsets registered when the run is loaded, and
reads the wraps from the sign bits. The frame's last beat is an equality on
a down-counter instead of an adder and compare. The source decides its body
request from the beat count a cycle before the header decision and
registers the body address and the next frame address. The framer's hunt
counter counts while the limit has not expired and the compare only sets the
expiry, and the slot scheduler registers the node under check a cycle ahead
of its checks. A node resolves an unload against the maps of both banks
side by side and picks one with the unload's bank bit at the end, so the
buffering of that bit, which reaches every map field, no longer lies in
front of the bound arithmetic. That change was proved equal to the former
lookup on both builds by an equivalence check of the module alone (not
committed). No latency at the ports changed.

With scan compression a node forms the remaining pattern length for both
banks from the registered shift index and picks one with the command's bank
afterwards, so the buffer tree of the bank bit no longer lies in front of
the subtraction. That change was proved equal to the node before it on both
builds. The current ``sw_node.sv`` with only that change undone was kept
outside the repository, synthesized with ``make synth-unit SYNTH_STAGES=1
UNIT=sw_node`` and proved equal to the current RTL by ``make equiv``
(``UNIT=sw_node``, with ``NETLIST`` and ``STAGES`` from that run). Every
compare point was proved, 233 in the large build in 15 s and 105 in the
small build in 8 s. A copy of the former RTL with a planted fault (the
remaining length taken from the registered index also at a pattern start)
was found not equal by the same steps in the large build, so the check
does see this logic. That copy is a deliberate test bug and is not part of
the project.

The sequencer stalls a shift while the node windows hold four packets. It
compared the read PSN with the oldest held PSN through a subtraction, which
failed the clock in the small build with scan compression. Each held entry
now stores the PSNs that follow its own inside the window, and the check is
a set of equality compares with the read PSN. The stored PSNs are new
registers, so the registers of the two designs do not pair one to one.
``make equiv`` of ``sw_shift_seq`` against a netlist of the former RTL, made
as for the node, ended as not equal (exit 1) in both builds. It reported
registers, paired by name, whose next states differ, but no difference at
a port, so it neither proves the change nor refutes it. The change is
instead proved by the window room proof (``make -C formal seq-room``),
which compares the command issue with the module before the change at
every depth by k-induction, in both builds. It assumes only the
sequencer's own rule that no more packets are released from the window
than it holds. The sequencer unit benches and the top-level tests pass on
the change.

The trackers checked the SEQ window and formed the missing count from the
header at stage 3 through the subtraction SEQ - REF_SEQ, in front of the
accept that drives the delay line and the accept pulse. The candidate
pipeline now forms SEQ - REF_SEQ - 1 from stage 2 against the reference
frame held now and against the frame of each tracker, and the reference load
of the same cycle picks one at a register of eight bits. Stage 3 compares
that register with SEQ_WINDOW. The register holds exactly the count against
the reference frame that stage 3 sees (``a_seq_miss_from_reference``), so no
latency at a port changed. A first form registered all three counts and
picked at stage 3, which gave 0.138 ns in the small build (commit d258fba),
with the pick at the head of the framer's worst path. The table gives the
framer alone before and after, from ``make synth-unit UNIT=sw_framer
UNIT_LIST=rtl/framer/sw_framer.f`` (large build).

.. list-table::
   :header-rows: 1

   * - Figure
     - Before (ec4fda9)
     - After (75dc222)
   * - Cells
     - 6,425
     - 6,432
   * - Flops
     - 1,108
     - 1,116
   * - Worst setup slack, ``clk``
     - 0.503 ns (``s3_header_q`` to ``accept_bank``)
     - 0.508 ns (``seq_window`` port to ``u_candidate/seq_miss_q``)
   * - Slack at ``accept_bank``
     - 0.503 ns
     - 0.770 ns

The redundancy analysis loaded its record register only when a choice fit,
so the fit decision, which counts the column groups left over from the fill
level of the store, lay in front of the register's enable. The register is
now loaded with the records of the choice under check in every cycle of the
check, and the ``rec`` output shows it only while the result is REPAIRED.
The output equals the former register in every cycle. In the BIRA alone
(``make synth-unit UNIT=sw_bira UNIT_LIST=rtl/bist/sw_bira.f``) six record
bits were among the ten worst endpoints before, the closest at 5.197 ns, and
none is among them after, where the tenth has 5.730 ns. The worst endpoint
of both runs is a store mask, at 5.107 ns before and 5.451 ns after. A unit
alone has a far smaller wire estimate than the large build, so these
figures show the change of the path and not the large build's slack.

Both changes add or move registers, so ``make equiv`` of each unit against
a netlist of its former RTL, made with ``make synth-unit SYNTH_STAGES=1`` on
commit ec4fda9 outside the repository, cannot pair them by name. For the
BIRA it ended as exit 2 (no answer) after 114 s, with paired registers that
differ from some power-up and no difference after a reset. With
``EQUIV_RESET=rst_n=0`` the check compares both designs from the reset, and
it passed with 32 of 32 compare points (all outputs) and 219 registers on
each side in 82 s. A copy of the current RTL with a planted fault (the
record output not masked with the result) was found not equal by the same
steps in 12 s, so the check sees this logic. That copy is a deliberate test
bug and is not part of the project.

For the framer the same check without a reset ended as exit 2 (no answer)
after 855 s, with no relation found between 1,209 and 1,108 registers. From
the reset it passed with 110 of 110 compare points (all outputs) in 190 s.
The netlist came from the framer before the fill count of the design
document's section 10 (Pins Given Up) was reloaded in one place, so the
proof covers that change as well.

Slack moves between runs of units whose RTL did not change, because
synthesis trades spare time for area across the whole design. The
sequencer's run expansion went from -1.801 ns to -3.011 ns in the large
build between two runs that changed only the source, and the source's fetch
address moved by 0.6 ns in the small build between two runs that changed
only the scan path, and a node's unload lookup, unchanged, went to
-2.496 ns in the large build when the framer, egress and sequencer changed.
The wire estimate from the area of the whole top lengthens every wire of a
large top. Without wires the release netlists have 4.691 ns (small) and
4.690 ns (large) of slack, and the routed runs of section 6 have more than
2.6 ns at the slow corner.

6 Layout
========

6.1 Flow
--------

``make pnr`` lays out the small build whole and the large build unit by
unit, each unit with the parameters of the large build. Every run is first
synthesized as in section 1, from the same SDC, and the netlist is then
placed and routed by the router under the stock OpenROAD-flow-scripts on
the IHP SG13G2 platform. The runs go one after another on four cores
(``PNR_RUNS`` selects some of them). The commands of the tools are kept in
``tools/``, and the flow settings are in ``syn/pnr``, one file per run beside
``common.mk``, ``pdn.tcl`` and ``report.tcl``.

The die is square and sized for 40 % cell utilization (32 % in the
``small`` run) inside a 20 um core margin, which leaves room for the kit's
power ring. Placement aims at a density of 0.60. Timing is analysed at two
corners, slow (1.08 V, 125 C) and fast (1.32 V, -40 C for the cells and
-55 C for the macros), and hold is repaired to a margin of 0.2 ns (0.4 ns in
the ``small`` run). Up to the floorplan the asynchronous reset pins stay
untimed. From placement on the flow reads the SDC with
``TIME_RESETS=1``, so recovery and removal checks are timed at both corners.

The table lists the runs.

.. list-table::
   :header-rows: 1

   * - Run
     - Top
     - File list
     - Build
   * - ``small``
     - ``sw_psn``
     - ``rtl/sw_psn_small.f``
     - small, whole
   * - ``node``
     - ``sw_node``
     - ``rtl/node/sw_node.f``
     - large, one scan node
   * - ``bist_group``
     - ``sw_bist_group``
     - ``rtl/bist/sw_bist.f``
     - large, one BIST group with its BIRA
   * - ``repair_chain``
     - ``sw_repair_chain``
     - ``rtl/bist/sw_repair_chain.f``
     - large, one repair chain
   * - ``fuse_ctrl``
     - ``sw_fuse_ctrl``
     - ``rtl/fuse/sw_fuse.f``
     - large
   * - ``framer``
     - ``sw_framer``
     - ``rtl/framer/sw_framer.f``
     - large
   * - ``shift_seq``
     - ``sw_shift_seq``
     - ``rtl/sched/sw_shift_seq.f``
     - large
   * - ``slot_sched``
     - ``sw_slot_sched``
     - ``rtl/sched/sw_slot_sched.f``
     - large
   * - ``egress``
     - ``sw_egress``
     - ``rtl/egress/sw_egress.f``
     - large
   * - ``axi_src``
     - ``sw_axi_src``
     - ``rtl/src/sw_src.f``
     - large
   * - ``tap_cfg``
     - ``sw_tap_cfg``
     - ``rtl/tap/sw_tap_cfg.f``
     - large
   * - ``regs``
     - ``sw_regs``
     - ``rtl/regs/sw_regs.f``
     - large

The sequencer and the slot scheduler are laid out in two runs, because no
module below the top holds both. The trees, the reset synchronizers and the
top-level glue of the large build are not laid out.

6.2 Macros
----------

A run takes the SRAM macros that its synthesized netlist instantiates, with
their LEF, their slow, typical and fast Liberty views and their GDS from the
PDK. The flow's macro placer places them with a halo of 20 um. The macros
bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` up on vertical Metal4 straps.
``VDD!`` and ``VDDARRAY!`` are joined to ``VDD`` and ``VSS!`` to ``VSS``. A
grid over each macro runs Metal5 stripes of 2.2 um every 10 um, alternating
between the two nets, and joins them down to the Metal4 straps and up to the
TopMetal1 stripes of the core grid. Note that ``VDD!`` covers only the lowest
30 um to 39 um of some straps, so the stripe pitch is chosen to cross it on
every macro height.

6.3 Check
---------

After the final step each run writes ``layout.rpt`` with its cell count (fill
and decap cells left out), macro count, cell and macro area, die size,
unrouted nets, unjoined supply nets and the worst setup and hold slack at
each corner after extraction of the routed wires. A run with both clocks
also lists the five worst paths of each handshake data bus at each corner
(``paths_tck_to_clk_<corner>.rpt``, ``paths_clk_to_tck_<corner>.rpt`` in the
flow's reports), and their slack is part of the worst setup slack.
``syn/pnr/check.py`` then fails a run on any of the following:

* a flow or synthesis exit code other than 0, or a missing run time,
* a missing or unreadable ``layout.rpt``, router DRC report or routed netlist,
* any line of these reports that it cannot parse,
* an unrouted net, a supply net that is not joined, or a router DRC
  violation,
* negative setup or hold slack at either corner,
* a routed netlist that the equivalence checker did not prove equal to the
  RTL, or a missing verdict.

Each routed netlist is proved equal to the RTL of its run by the
equivalence checker, guided by the stages of the synthesis run behind it,
with the SRAM macros compared at their pins. Only a proof passes. A
difference, an undecided proof or a spent time budget fails the run. The
check prints one row per run and ends with the count of runs that pass.
``make pnr`` fails when a run fails.

6.4 Results
-----------

The figures come from ``make pnr`` on four cores of a shared machine. Slack
is in ns after extraction of the routed wires, area counts cells and macros
without fill, and time is the wall-clock time of synthesis and layout of
the run, without the equivalence check. The runs ``small`` and ``framer``
and the six runs ``node``, ``slot_sched``, ``repair_chain``, ``fuse_ctrl``,
``axi_src`` and ``regs`` were made on commit e2cf475. The runs ``tap_cfg``,
``egress``, ``bist_group`` and ``shift_seq`` were made on commit 6eeacc7,
whose RTL and constraints differ from e2cf475 only in the framer, which
none of these four contains. Each run has 0 unrouted nets, 0 router DRC
violations, both supply nets joined and a routed netlist proved equal to its
RTL. The table gives the figures of each run. The last column counts the
compare points of the equivalence check, every one of them proved, and they
are outputs where nothing else is said.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Macros
     - Area (um2)
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Time (s)
     - Compare points
   * - ``small``
     - 348,374
     - 18
     - 6,644,416
     - 2.560
     - 0.648
     - 6.472
     - 0.311
     - 372
     - 5,585 (2,357 outputs, 3,228 macro pins)
   * - ``node``
     - 50,811
     - 0
     - 766,896
     - 3.392
     - 0.282
     - 6.572
     - 0.176
     - 74
     - 233
   * - ``bist_group``
     - 19,033
     - 0
     - 252,127
     - 6.300
     - 0.297
     - 7.742
     - 0.194
     - 31
     - 1,160
   * - ``repair_chain``
     - 7,434
     - 0
     - 123,454
     - 4.641
     - 0.242
     - 4.851
     - 0.193
     - 32
     - 918
   * - ``fuse_ctrl``
     - 23,772
     - 0
     - 368,719
     - 3.851
     - 0.329
     - 4.515
     - 0.196
     - 45
     - 142
   * - ``framer``
     - 8,470
     - 0
     - 126,926
     - 2.786
     - 0.268
     - 4.085
     - 0.199
     - 41
     - 111
   * - ``shift_seq``
     - 56,273
     - 12
     - 1,775,227
     - 5.596
     - 0.190
     - 7.519
     - 0.130
     - 65
     - 2,949 (269 outputs, 2,680 macro pins)
   * - ``slot_sched``
     - 35,290
     - 0
     - 511,109
     - 4.649
     - 0.328
     - 7.131
     - 0.194
     - 65
     - 2,875
   * - ``egress``
     - 45,035
     - 4
     - 1,013,746
     - 5.855
     - 0.210
     - 7.564
     - 0.174
     - 67
     - 962 (90 outputs, 872 macro pins)
   * - ``axi_src``
     - 7,813
     - 2
     - 399,060
     - 4.258
     - 0.239
     - 4.691
     - 0.182
     - 38
     - 438 (122 outputs, 316 macro pins)
   * - ``tap_cfg``
     - 30,167
     - 0
     - 491,898
     - 5.872
     - 0.436
     - 7.983
     - 0.199
     - 39
     - 60
   * - ``regs``
     - 3,552
     - 0
     - 55,533
     - 4.588
     - 0.312
     - 7.012
     - 0.196
     - 32
     - 159

The ``small`` run met hold at both corners at its first attempt with the
hold repair margin of 0.4 ns. Its worst setup path at both corners is the
recovery check of a BIST group's request register behind the ``clk`` reset
synchronizer, and its worst hold path runs from ``u_ready_rst_sync`` into
``ready`` in the TAP crossing. The handshake data buses have at least
10.51 ns of slack at the slow corner and 11.68 ns at the fast corner in
``small``, and 9.48 ns and 11.27 ns in ``tap_cfg``. The routed netlist of
``small`` was proved equal to the RTL in 169 s, and its synthesized
netlist passed the gate-level runs of ``make gate`` (``basic``, ``reset_x``
and ``reset_x_tap_first``).

Setup slack after routing is larger than synthesis estimates, because
synthesis estimates every wire from the area of the whole top (section 5).
The layout's timer and synthesis were also seen to time one path of the
same small-build netlist 5.5 ns apart, with ideal clocks and no wires
(``u_shift_seq/u_unload_queue/fetch_pos[8]``, 7.14 ns against 12.68 ns), in
a run before the timing changes of section 5. Hold slack after extraction
of the routed wires falls below the 0.2 ns repair margin in several runs.

Every run keeps its synthesized netlist (``synth/<top>.v``), the synthesis
stages for the equivalence check (``synth/stages/``) and the routed netlist
(``routed.v``) in ``build/pnr/<run>/``.

7 Not Run
=========

Antenna checks, and DRC and LVS of the GDS in KLayout, were not run. The
router's DRC report holds at most 20,000 violations, so the check counts no
more than that. The trees, reset synchronizers and top-level glue of the
large build were not laid out, and the unit runs time their ports against
the chip port budget of section 2, not against their neighbours. The large
build is proved equal to its RTL unit by unit only. Gate-level simulation
runs on the small build's synthesized netlist, at zero delay.
