==============================================
Soapwort-PSN Microarchitecture
==============================================

1 Structure
===========

The scan path is a pipeline of five units in the ``clk`` domain. The framer
delineates frames and decides verdicts. The sequencer queues payload beats,
decides when every node shifts, tracks patterns and builds frame records. The
nodes extract slots, drive the cores and keep responses. The egress replays
each delivered frame with the nodes' responses. The register block connects
APB4 and the TAP to every unit over one configuration bus. The in-system
source reads checked frames from memory over AXI4 and can take the framer
input in place of ``pkt_in`` for the length of a run.

::

   pkt_in ─► sw_framer ─► sw_shift_seq ──cmd tree──► sw_node x N ─► cores
                 │             │  ▲                     │  ▲
                 │             │  └──status trees───────┘  │
                 │             ▼                           │
                 │         sw_egress ──request tree────────┘
                 │             ▲  └◄──────response OR tree─┘
                 │             └─► pkt_out
   APB4 ─► sw_regs ──config bus─► sw_slot_sched, nodes, source, global registers
   TAP  ─► sw_tap_cfg ─┘
   AXI4 ─► sw_axi_src ─► framer input in place of pkt_in

The table lists the units and their modules.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
   * - Framer
     - ``sw_framer``, ``sw_delin``, ``sw_crc32c``
   * - Slot scheduler and sequencer
     - ``sw_slot_sched``, ``sw_shift_seq``, ``sw_seq_ingest``, ``sw_seq_issue``
   * - Scan node
     - ``sw_node``, ``sw_node_cmp``, ``sw_node_regs``, ``sw_node_resp``
   * - Egress
     - ``sw_egress``
   * - Registers
     - ``sw_regs``
   * - TAP and configuration network
     - ``sw_tap_cfg``, ``sw_tap_ctrl``, ``sw_tap_mailbox``, ``sw_tap_xfer``
   * - In-system source
     - ``sw_axi_src``, ``sw_axi_rd``, ``sw_src_regs``
   * - BIST group and redundancy analysis
     - ``sw_bist_group``, ``sw_bist_seq``, ``sw_bist_regs``, ``sw_bira``,
       ``sw_bira_store``
   * - Repair register chain
     - ``sw_repair_chain``
   * - Fuse controller
     - ``sw_fuse_ctrl``, ``sw_fuse_load``, ``sw_fuse_program``,
       ``sw_fuse_send``, ``sw_fuse_regs``, ``sw_fuse_collect``,
       ``sw_secded_enc``, ``sw_secded_dec``
   * - Top level and trees
     - ``sw_psn``, ``sw_tree_fanout``, ``sw_tree_merge``
   * - Wrappers
     - ``sw_sync``, ``sw_rst_sync``, ``sw_ram_1r1w``, ``sw_ram_sp``,
       ``sw_clk_gate``, ``sw_fifo``

Every unit takes ``CFG`` and the structs it carries as type parameters. The
build-dependent structs are defined in ``sw_types.svh`` and selected by the
build package ``sw_build_pkg``, of which each build's file list compiles one.

2 Deviations from the Plan
==========================

The plan put a slot FIFO in every node and let each node pop its own slots.
That design cannot give the egress a fixed latency when idle beats fall inside
a slot, and it lets fast nodes shift while slow cores still capture. The
design therefore shifts all nodes in lockstep from one central stimulus FIFO
of beats, and the egress replays beats once their packets have been shifted.
The consequences are listed below.

* The stimulus FIFO holds beats, not slots. It is shared by all nodes, so its
  storage is that of one node's slot FIFO in the plan.
* The sequencer knows which packets every node has shifted, so the
  last-slot-shifted AND tree of the plan is replaced by the command order. The
  node still asserts that no slot of the captured pattern is pending at
  capture.
* Overrun is detected once, at the stimulus FIFO.
* The egress latency is not fixed. ``pkt_out_valid`` pauses until the packets
  of a beat have been shifted.
* Nodes resume shifting only after every core has finished its handshake.
* The egress cannot send faster than beats arrive, so after a capture window
  it stays behind the input by about the window length until the input
  idles. Every node therefore keeps 32 response entries, enough for that lag
  at P = 3W/2.
* The pattern tracker sits in the sequencer, which owns the capture window.
  The framer keeps its own copy of the open pattern's bank for the header
  check.
* The status header holds one record. A 32-bit header cannot hold two SEQ
  tags and a missing count next to the frame's own SEQ, so the capture outcome
  is a field of the LAST frame's record, which waits until the outcome is
  final.

3 Streams
=========

3.1 Framer output
-----------------

``fstream_t`` carries, in one cycle, at most one beat, one frame descriptor
and one verdict. A beat has a kind (sync, header, payload, CRC) and marks the
first (``sof``) and last (``eof``) beat of its frame. Only frames delivered to
the nodes produce beats: frames tracked in LOCKED and provisional frames. The
descriptor comes with the ``sof`` beat. It holds SEQ, FIRST, LAST, BANK,
COUNT, the provisional flag and the missing count. The verdict
(``vrd_valid``, ``vrd_crc_ok``) follows the ``eof`` beat of the same frame
one cycle after it. A verdict in the same cycle as the next frame's ``sof``
beat belongs to the earlier frame. The sequencer delays the stream by four
cycles so that every frame's end item is written with its verdict. An adopted frame that passes its CRC
produces a descriptor with ``adopt`` set and its verdict in the same cycle,
and no beats.

The framer delays beats by the sync and header length plus a few cycles, so
the descriptor is known before the frame's first beat leaves it, and the
payload length is known before the first payload beat leaves it.

3.2 Stimulus FIFO and commands
------------------------------

The sequencer writes items into the stimulus FIFO in stream order: frame
starts, payload beats tagged with their packet phase and packet sequence
number (PSN), skips and verdicts. PSN counts packets of delivered frames
modulo 2^16. The pattern tracker runs as items are written and attaches its
decisions (commit, invalidate, capture) to them. A payload beat that finds 64
beats already queued is an overrun. That beat and the rest of the frame's
payload are not queued, and a skip item for the frame's remaining PSNs is
queued at its end. Control items have a queue of 32 entries of their own,
ordered against the beats by a position tag. The write side delays the
stream by four cycles so that a frame's end item is written together with
its verdict.

Each cycle the sequencer reads at most one command's worth of items and sends
one ``cmd_t`` down the command tree. A command applies its parts in this
order: frame start, beats (one or two), skip, verdict, invalidate, capture.
Two beats go together only when they belong to one frame and hold at most one
packet end. A beat that completes packet p is sent only when
``p - egress_psn < 32``, so no response entry is overwritten before the egress
has read it. A skip is sent in parts of at most 32 packets that the egress
has already released. During a capture window no command is sent.

3.3 Capture window
------------------

A verdict item with a capture is sent after the pattern's last beat. The
sequencer then waits ``2 x T_L + 3`` cycles and then until the OR of every
node's ``busy`` is low. Each node asserts ``busy`` from at most two cycles
after the capture command until its handshake ends, and holds ``timeout``
from a timeout until the next capture command. The outcome is captured, or
captured with timeout when the merged ``timeout`` is high as ``busy`` falls.

3.4 Node commands
-----------------

``cmd_t`` fields are applied by every node as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Node action
   * - ``frame``, ``first``, ``bank``
     - Clears slot assembly. With ``first`` the shift index returns to 0 and
       the pattern number increments. ``bank`` selects the map for the frame.
   * - ``nbeats``, ``data``, ``phase``, ``psn``, ``has_next``
     - ``data`` holds ``nbeats`` beats starting at bit ``phase`` of packet
       ``psn``. Bits beyond the end of packet ``psn`` belong to packet
       ``psn + 1`` when ``has_next`` is set and are padding otherwise.
   * - ``ends``
     - Packet ``psn`` ends inside ``data``. The node shifts its slot of that
       packet, compares, and writes the response entry ``psn mod 32`` with
       tag ``psn``.
   * - ``skip``, ``skip_count``
     - Response entries for PSNs ``psn`` to ``psn + skip_count - 1`` become
       empty, which returns zero.
   * - ``verdict``, ``commit``
     - Pending compare results commit when ``commit`` is set and unload is
       valid, and are discarded otherwise. ``cmp_fail`` pulses when a commit
       holds a fail.
   * - ``invalidate``
     - Unload becomes invalid.
   * - ``capture``
     - Starts the capture handshake.

3.5 Egress requests
-------------------

The sequencer sends its egress ``ebeat_t`` for every beat of a delivered frame,
with ``psn_last`` the last packet each payload beat touches, and a record for
every frame that gets one, in frame order, once the record is final.
``resolved_psn`` tells the egress which packets have responses in every node.
It already includes the node latency, so the egress may request any beat whose
``psn_last`` is not newer than it. The egress sends one ``ereq_t`` per payload
beat down the request tree. Every node returns its response bits and owned
mask for that beat after a fixed latency, and the OR tree merges them.

4 Latencies
===========

The trees and the node pipelines have fixed latencies. The table lists the
constants that the sequencer and the egress rely on.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Sequencer command register to node input
     - T_L
   * - Node output register to merged value at the sequencer or egress
     - T_L
   * - Command at node input to response entry readable by a request at node
       input (``SW_NODE_CMD_LAT``)
     - 4
   * - Request at node input to reply at node output (``SW_NODE_RSP_LAT``)
     - 2
   * - Verdict at node input to ``cmp_fail`` at node output
       (``SW_NODE_VRD_LAT``)
     - 4

5 Configuration Bus
===================

``sw_regs`` is the only master. It serves one transaction at a time from the
APB4 port or the TAP, round robin. It drives ``sw_cfg_req_t`` with ``valid``
held until the addressed unit answers with one cycle of ``ready`` in
``sw_cfg_rsp_t``. A node answers three cycles after ``valid`` reaches it and
takes no new request until ``valid`` has been low. Each unit decodes its own window, and the register block
answers itself for unmapped addresses. The request reaches the nodes through a
register tree and their answers return through an OR tree.

6 Chain Length Check
====================

Validation rule 6 needs every node's chain lengths. On ``lencheck_start`` with
a bank number, each node compares its chains against that bank's L and count,
one chain per cycle, and presents ``lencheck_ok`` within ``C_MAX + 4`` cycles.
The scheduler reads it during its node pass.

7 Resets
========

``sw_psn`` passes each reset port through one ``sw_rst_sync`` of two flops,
clocked by its own domain: ``u_clk_rst_sync`` on ``clk`` gives ``clk_rst_n``
and ``u_tck_rst_sync`` on ``tck`` gives ``tck_rst_n``. Every other flop of a
domain, the crossing wrappers ``sw_sync`` included, is reset by the
synchronizer output, and the ports reach nothing else. Section 11 of the
interface specification gives the release latency seen at the ports.

The constraints never time a path from the reset ports. The synchronizer
outputs are timed as recovery and removal paths from placement on, once the
reset nets have buffer trees.

8 In-System Source
==================

The source is built from three parts, listed in the table below.

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Function
   * - Fetch
     - ``sw_axi_src``
     - Reads each frame in a head and a body segment, checks it on arrival,
       decides pass, refetch or stop, and fills the two banks in turn
   * - Burst engine
     - ``sw_axi_rd``
     - Splits a segment into INCR bursts, tracks up to four of them and
       returns the read data
   * - Reader and output
     - ``sw_axi_src``
     - Reads checked frames from the banks into a four-word stage and sends
       them as beats

The frame length takes four cycles after the header word arrives. The header
word is registered, COUNT is multiplied by the low and the high half of P
separately, the two partial products are added with the fixed fields and the
rounding to whole beats, and the beats are turned into words. The burst
engine registers each segment before it splits it into bursts, so the
address and length arithmetic of the fetch logic is kept off the burst
address path.

The reader runs one frame ahead of the output. Once every word of frame n
has been read, it starts on frame n + 1 in the other bank if that frame has
been checked, and the output starts frame n + 1 in the cycle after the last
beat of frame n. An abort stops the reader unless it is reading the frame
being sent. Words already read for a frame that the abort drops are taken out
of the stage without being sent.

The source takes the framer input only when the framer's ``idle`` output is
high (interface specification section 16.5). The framer raises ``idle`` from
its input pipeline, its open frames and a check of the newest beats of its
sync window against the start of the sync word.
