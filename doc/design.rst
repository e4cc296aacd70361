==============================================
Soapwort-PSN Microarchitecture
==============================================

1 Structure
===========

The scan path is a pipeline of five units in the ``clk`` domain. The framer
delineates frames and decides verdicts. The sequencer queues payload beats,
decides when every node shifts, tracks patterns and builds frame records. The
nodes extract slots, drive the cores and hold the responses of their last
four packets. The egress replays each delivered frame with the nodes'
responses. The register block connects APB4 and the TAP to every unit over
one configuration bus. The in-system source reads checked frames from memory
over AXI4 and can take the framer input in place of ``pkt_in`` for the length
of a run.

::

   pkt_in ─► sw_framer ─► sw_shift_seq ──cmd tree──► sw_node x N ─► cores
                            │    ▲  (shift, unload)     │
                            │    └───status trees───────┤
                            ▼  beats, unload count      │
                         sw_egress ◄───reply OR tree────┘
                            │  └─► credit to sw_shift_seq
                            └─► pkt_out
   APB4 ─► sw_regs ──config bus─► sw_slot_sched, nodes, source, global registers
   TAP  ─► sw_tap_cfg ─┘
   AXI4 ─► sw_axi_src ─► framer input in place of pkt_in

The table lists the units and their modules.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
   * - Framer
     - ``sw_framer``, ``sw_frame_candidate``, ``sw_frame_tracker``,
       ``sw_delin``, ``sw_frame_line``, ``sw_crc32c``
   * - Slot scheduler and sequencer
     - ``sw_slot_sched``, ``sw_shift_seq``, ``sw_seq_ingest``, ``sw_seq_issue``,
       ``sw_seq_unload``
   * - Scan node
     - ``sw_node``, ``sw_node_capture``, ``sw_node_cmp``, ``sw_node_regs``,
       ``sw_node_resp``, ``sw_node_decomp``, ``sw_node_compact``
   * - Egress
     - ``sw_egress``
   * - Registers
     - ``sw_regs``
   * - TAP and configuration network
     - ``sw_tap_cfg``, ``sw_tap_ctrl``, ``sw_tap_mailbox``, ``sw_tap_xfer``
   * - In-system source
     - ``sw_axi_src``, ``sw_src_fetch``, ``sw_src_out``, ``sw_axi_rd``,
       ``sw_src_regs``, ``sw_src_pins``
   * - BIST group and redundancy analysis
     - ``sw_bist_group``, ``sw_bist_seq``, ``sw_bist_walk``,
       ``sw_bist_transparent``, ``sw_bist_hold``, ``sw_bist_regs``,
       ``sw_bist_pkg``, ``sw_bira``, ``sw_bira_store``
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
       ``sw_ram_fifo``, ``sw_pair_queue``, ``sw_clk_gate``, ``sw_fifo``

Every unit takes ``CFG`` and the structs it carries as type parameters. The
build-dependent structs are defined in ``sw_types.svh`` and selected by the
build package ``sw_build_pkg``, of which each build's file list compiles one.

2 Deviations from the Plan
==========================

The plan put a slot FIFO in every node and let each node pop its own slots.
That design cannot give the egress a fixed latency when idle beats fall inside
a slot, and it lets fast nodes shift while slow cores still capture. The
design therefore shifts all nodes in lockstep from one central stimulus FIFO
of beats. Responses return in the same order. The sequencer unloads each
delivered payload beat through the command stream once its packets have been
shifted, and the egress merges the replies into the ingress bits. The
consequences are listed below.

* The stimulus FIFO holds beats, not slots. It is shared by all nodes, so its
  storage is that of one node's slot FIFO in the plan.
* The sequencer knows which packets every node has shifted, so the
  last-slot-shifted AND tree of the plan is replaced by the command order. The
  node still asserts that no slot of the captured pattern is pending at
  capture.
* Overrun is detected once, at the sequencer's queues.
* The egress latency is not fixed. ``pkt_out_valid`` pauses while the next
  payload beat is not finished.
* Nodes resume shifting only after every core has finished its handshake.
* After a capture the egress lags the input by up to one capture window until
  the input idles. The lag is held once, in the egress output queue, and each
  node keeps a window of only four packets.
* The pattern tracker sits in the sequencer, which owns the capture window.
  The framer keeps its own copy of the open pattern's bank for the header
  check.
* The status header holds one record. A 32-bit header cannot hold two SEQ
  tags and a missing count next to the frame's own SEQ, so the capture outcome
  is a field of the LAST frame's record, which waits until the outcome is
  final.

The response path departs from the amendment to the plan in five points.

* An unload may share its command with the shift of its last packet. The
  node applies the unload parts of a command after its shift part, so an
  unload never precedes its shift and no other ordering rule is needed.
* The window credit is a PSN distance, not a packet count. Packets skipped
  after an overrun take no window entry, so a count would let a later packet
  overwrite the entry of an older one with the same PSN modulo four.
* Skips no longer reach the nodes. Each unload beat states per packet whether
  it was shifted, and a node answers a skipped packet from its map alone. The
  ``skip`` and ``skip_count`` command fields are removed.
* The output queue needs 70 beats in the large build, not the 48 of the
  review, and holds 128. The review counted one tree round trip with a
  two-cycle node read. The node needs six cycles because an unload may share
  its command with the shift that fills the entry, and while the backlog
  drains unloads leave at two beats per cycle, so twice the credit loop is in
  flight. Each of its two banks holds 2^n entries (section 4).
* The stimulus FIFO holds 128 beats, not 64, because the window credit holds
  the next bank's packets while the beats of a P_MAX packet are unloaded
  (section 4).
* Two faults that the amendment does not cover are fixed in the queues. A
  frame that cannot be given queue entries is taken as fully overrun
  (section 3.3), and a record that meets a full record queue in the cycle a
  header takes a record is kept (section 3.7).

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
beat belongs to the earlier frame. An adopted frame that passes its CRC
produces a descriptor with ``adopt`` set and its verdict in the same cycle,
and no beats.

The framer delays beats by the sync and header length plus a few cycles, so
the descriptor is known before the frame's first beat leaves it, and the
payload length is known before the first payload beat leaves it.

The sync window, the three candidate stages that check every beat as the
end of a header, the HUNT window compare and the idle check sit in
``sw_frame_candidate``. The lock state, the adopted record, the open pattern
and the bank use stay in ``sw_framer``.

The framer holds two trackers (``sw_frame_tracker``) of one design. Each
holds a delineator (``sw_delin``), the HUNT window gate of its header check
and its adopted record. The primary
tracker follows the lock state, and the second tracker hunts only while a
provisional frame runs. When a provisional frame fails, the two swap roles,
so the tracker that found the adopted frame goes on as primary without its
state being copied.

Both trackers read the framer's open pattern (``pattern_open_q``,
``pattern_bank_q``) for the bank rule. It takes a provisional frame at its
accept, so the second tracker checks against the provisional FIRST frame's
pattern. A held frame enters the pattern only when it is adopted.

A frame that the second tracker passes while the provisional frame runs is
held (``held_q``). The tracker keeps the frame's descriptor and waits at the
next boundary under the LOCKED rule. The framer gates the header check of
the tracker in the second role with the HUNT window after the reference
frame, unless the waiver holds, so the candidate at that boundary must meet
both rules. One that fails the window returns the tracker to hunting at the
same beat, where the window rejects it again, and nothing is held. The
window compare is registered from stage 2 to keep it off the accept path.
This is safe because the reference frame does not change while a
provisional frame runs or in the cycle before it starts. The hold ends at
the provisional verdict, when the tracker accepts its next frame and when
the candidate at the boundary fails. When the provisional frame fails with a frame held, or
while the second tracker passes a frame in the same cycle, the framer loads
the reference frame from that frame and goes to LOCKED at its boundary. The
ADOPT record rides on the failed frame's last beat in the delay line and
leaves two cycles after it, behind the failed frame's verdict, and nothing
else leaves in between.

When the held frame ended before the failed frame, the next frame's sync word
starts inside beats that were already sent with the failed frame. That frame
cannot be delivered, so the framer adopts it from LOCKED, as it adopts such a
candidate found while hunting, and it receives an ADOPT record with a
missing count of zero when it passes. Every adopted record takes its missing
count from the reference frame when it is made. The count is unknown when no
reference frame exists or when the HUNT_LIMIT waiver holds at the adoption.
The tracker forms the record at its accept from the reference frame alone,
and the framer applies the waiver when it passes the record to the line. An
in-frame adoption keeps the waiver of its adoption cycle in
``adopt_waived_q`` until the frame ends. A held adoption passes its record
in the cycle of the adoption and reads the waiver then. The waiver cannot
end between a tracker's accept and the adoption, because the framer is not
LOCKED in between.

The framer marks every record that no status header stands for with
``unmatched`` in the descriptor, which the sequencer copies into
``sw_record_t``. A CUT record without a frame always carries the mark. For
ADOPT records the framer keeps ``header_free_q``, which is set when a
provisional frame fails its CRC without a cut and cleared in every cycle in
LOCKED, in every cycle in PROV other than a failing verdict, and when an
adopted frame passes. An ADOPT record made in the adoption state is unmarked
while the flag is set, and a held frame's record, which is made at the
verdict itself, is never marked. The framer is LOCKED for at least one cycle
after a held adoption, so the frame adopted after it finds the flag clear and
is marked. The flag reads the lock state and the verdict alone, and the mark
is formed from registers, so neither lies on a path from the header check or
the input ports. ``a_record_unmatched_rule`` compares the mark with a count
kept from the last provisional verdict to the next delivered accept, and
``a_unmatched_after_held`` checks that only the second ADOPT record after a
held adoption is marked.

The HUNT check of each tracker and the missing count of its accepted
descriptor and adopted record read one count, SEQ - REF_SEQ - 1 modulo 256,
which ``sw_frame_candidate`` forms from stage 2, so no subtraction lies on
the accept path. A SEQ lies in the window when the count is below
SEQ_WINDOW, and a candidate follows the reference frame directly when the
count is zero. A record made while a beat is at stage 3 loads a new
reference frame before the next beat reaches stage 3. The candidate
therefore forms the count against the reference frame held now and against
the frame of each tracker, and the load of the reference picks one of them
at the count register, so stage 3 reads a register alone. The count is
exact in every cycle (``a_seq_miss_from_reference``), also in the cycle
after a held frame is adopted. The compare with SEQ_WINDOW stays at stage
3, so a write of SEQ_WINDOW reaches the trackers' check in the same cycle
as before.

The waiver (``hunt_expired_q``) runs from reset or the loss of lock and ends
when the framer is LOCKED again. A failed provisional frame neither restarts
nor ends it. The register clears one cycle after the framer enters LOCKED, so
the trackers see it masked by the lock state. Otherwise a boundary that fails
in the first cycle after a held frame is adopted would hunt under a stale
waiver.

The delay line and the output stage sit in ``sw_frame_line``. The line holds
eight entries on the 32-bit bus and 16 on the 8-bit bus. The newest
``pending_q`` entries are the window that may still become a frame's sync and
header (at most WINDOW_BEATS - 1 entries, where WINDOW_BEATS is the sync and
header length in beats). An entry leaves whenever the line holds more than the
window, so with no stall the occupancy never exceeds WINDOW_BEATS.

An adopted record that must wait for a verdict stops the line while beats
keep arriving. A held frame's record costs two cycles, and the record of a
frame in flight at the failed verdict costs one when the frame ends on the
next beat. The backlog goes out again in two ways while the line holds more
than the window. An idle input cycle lets an entry leave with none arriving,
and gaps at the head leave without taking the output cycle. Gaps are beats
examined while hunting and the beats of adopted frames, except the last beat
of an adopted frame that passes, which holds its record. Up to two gaps at
the head are passed over in one cycle, together with the entry that leaves
behind them. The backlog is never more than two entries, so every gap makes
up one cycle. A stall that falls while the line waits for the window costs
nothing. Idle cycles inside a frame's body take the occupancy below the
window until the next delivered header fills it again, which gives the
credit that the interface specification (section 6.4) grants to idle cycles
inside the provisional frame.

The read position is a one-hot ring, and the occupancy is a register of its
own that counts the entries written and the entries that leave. The head
entry and the two entries behind it are read in parallel, each as an AND-OR
select of the rotated position, and every entry forms its gap flag from its
own fields, so the two gap tests are single-bit selects. The number of gaps
passed over then picks one of the three entries and its hold condition just
before the output register, and the occupancy after each possible advance is
formed beforehand and picked in the same way. No decoder or pointer
subtraction lies on the path from the read position to ``out``. ``a_read_onehot`` and
``a_read_position`` check that the position is one-hot and that it lies the
occupancy behind the write pointer.

Without a bound, held adoptions could follow one another with no idle beat
and no hunting beat, each adding two entries. The framer therefore adopts at
a failed provisional verdict, held frame or frame in flight, only while the
line is settled. The line is settled when its occupancy is at most
WINDOW_BEATS and no ADOPT descriptor waits in the line. Otherwise the framer hunts as if nothing were held. A
second tracker inside a frame runs that frame to its end without a record,
and one that waits at a held frame's boundary hunts on from that beat
(``cmd_hunt``), under the HUNT rules against the unchanged reference frame.
The frame that was not adopted is counted as missing in the next record.

The bound follows from the gate. Every stall starts from a settled line, so
the occupancy is at most WINDOW_BEATS + 2, which is four entries on the
32-bit bus and ten on the 8-bit bus. The line depth is the next power of two
above that, as before, because the pointers wrap. ``a_line_gated`` checks the
bound and ``a_line_room`` the depth. The ``framer_stress`` unit runs (``make test``)
repeat held adoptions with no idle beat on both builds and pass with the gate.
The unit testbench's reference model decides each adoption from the count
of owed cycles of the interface specification (section 6.4), fed with the
fate of every beat and every idle cycle, and knows nothing of the line. The
framer unit runs thereby check that the gate, taken from the line's
occupancy, agrees with that count. Only simulation backs this agreement,
and no proof covers it.

The descriptors of ADOPT records wait in a queue of two entries
(``adopt_desc_q``) in the order in which the records were made, which is the
order in which their entries leave the line. A CUT record takes no entry,
because its line entry holds its SEQ. A descriptor stays in the queue until
``out`` carries its record, and a record that leaves the line in that cycle
reads the entry behind it. The bank of every waiting descriptor is in use.
Two ADOPT records wait together when a held frame is adopted and the frame
behind it, whose sync word began inside the failed frame, is adopted and
passes. That frame ends at least WORD_BEATS + 1 beats after the failed
frame's last beat, so with the 5-beat frame of ``held_adopt_rounds`` on the
32-bit bus its record is made four beats after the held frame's record.

A third ADOPT record cannot wait for the following reasons:

* A held or in-frame adoption at a provisional verdict is made only while
  the queue is empty.
* After each failed provisional frame at most one further frame is adopted,
  because every frame adopted after that verdict ends after the failed
  frame, and the framer then hunts or stays in LOCKED from beats that
  follow the failed frame.
* An ADOPT record that follows another one without a gated adoption
  therefore needs another failed provisional frame that starts after the
  earlier adopted frame. It is made at least 4 x WORD_BEATS + 1 beats after
  the earlier record, which is more than the WINDOW_BEATS + 2 entries that
  the line holds, so the earlier record has left the line. Only one record
  that has left the line waits in the output stage at a time.

``a_adopt_desc_free`` checks that the queue has room for every record made,
and ``a_adopt_desc_held`` that every ADOPT record that leaves finds its
descriptor. The argument rests on the bound of ``a_line_gated``, which only
simulation backs.

3.2 Sequencer queues
--------------------

The sequencer's ingest side delays the stream by four cycles so that a
frame's end item is written together with its verdict. It passes every beat
of a delivered frame to the egress as ``ebeat_t`` and writes three queues in
stream order. The table lists the queues. Each is a show-ahead queue with
two heads (``sw_pair_queue``) on the RAM wrapper, which takes one item and
gives up to two per cycle. A queue that is read twice in one cycle is split
into an even and an odd bank by entry index. Each queue shows its two oldest
entries from a head buffer of registers (eight entries, four for the control
queue), so the issue logic starts from flops. An item written to an empty
queue is at the head in the next cycle. An item written to the RAM is read
no earlier than two cycles after its write, because a write that meets a
read of its macro bank lands one cycle late. Control items pass one register
before the control queue, because the end rules are too deep to reach its
storage in the same cycle, and no beat is issued while a control item is on
its way to the head.

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries (large, small)
     - Item
     - Banks
   * - Stimulus
     - 128, 128 (``beat_fifo_depth``)
     - Payload beat with phase, packet end and ``has_next``
     - Even and odd
   * - Control
     - 256, 64 (``ctrl_depth``)
     - Frame start, skip, verdict with commit, invalidate, capture and record
     - One
   * - Unload
     - 512, 512 (``unload_depth``)
     - Unload of one payload beat, or a run of skipped beats
     - Even and odd

PSN counts packets of delivered frames modulo 2^16. The pattern tracker runs
as items are written and attaches its decisions (commit, invalidate, capture)
to them. A control item carries the number of stimulus beats written before
it and is issued once exactly those beats have been issued.

A frame writes at most three control items: a frame start when the frame
start invalidates unload (otherwise the first beat or a later item carries
it), at most one skip, and one verdict item that holds the commit,
invalidate, capture and record decisions. R_A (section 3.3) counts these
three items for the last admitted frame.

Every payload beat written to the stimulus FIFO also gets one unload item.
It holds the bank, phase, PSN, ``has_next`` and ``done`` of the beat and the
PSN of the last packet it touches (``psn + has_next``). It holds no shifted
flags, because an overrun later in a long packet can still skip a packet
whose first beats were queued. The flags are set when the item is released
(section 3.4). A run item holds the bank, phase and PSN of its first beat,
its beat count to the end of the frame, and whether its frame was fully
overrun (``full``) or its skip enters the skip list (``listed``).

3.3 Overrun and admission
-------------------------

A payload beat is an overrun when it finds the stimulus FIFO full or fewer
than R_A free unload entries. The first packet that the beat touches and
every later packet of the frame are skipped. The beat and the rest of the
frame's payload are not queued. In their place the sequencer writes at once a
skip item with the remaining PSN count to the control queue and a single run
item to the unload queue, holding the bank, phase, PSN and beat count of the
remaining payload. The beat count is ceil(COUNT x P / W) less the beats
already received. The payload length is formed from the descriptor at the
sequencer input during the four cycles of the delay line, with the multiply
split at bit 7 of P. Packets before the skipped one stay shifted. Queued beats of the
skipped packet are unloaded with its ``shifted`` flag clear, and the beat
that holds the end of the last shifted packet and the start of the first
skipped one is unloaded with ``shifted`` equal to ``2'b01``.

The unload queue stops at R_A free entries, and not at the one entry that
the run item needs, because a long admitted frame could otherwise fill the
queue and leave no entry for the run items of the fully overrun frames that
follow it.

A frame start is admitted only when the control queue and the unload queue
both have at least R_A free entries. Otherwise the frame is fully overrun.
None of its beats are queued. It takes exactly one control item, written at
its end, holding its frame start, the skip of all its packets, its verdict
and its record with OVR. A frame with payload also takes one run item,
written at its first payload beat, with ``full`` set. The skip of a fully
overrun frame never enters the skip list, and a frame with a COUNT of zero
has neither a skip nor a run. Its pattern becomes unclean.

The last payload beat of a LAST frame overruns when another capture item
still waits in the control queue, so its packets from that beat on are
skipped, the egress payload shows the overrun and the capture is suppressed.
A LAST frame without payload whose capture item would be written while
another still waits is reported as an overrun at its end, with its capture
suppressed. A capture item that is issued in the same cycle no longer waits. At most one capture is then queued behind the one in progress,
and R_A covers the fully overrun frames that arrive, at one per F_MIN beats,
while the queue head is held by those two windows, the stimulus FIFO ahead
of them and one credit loop, plus the three control items of the last
admitted frame:

  R_A = ceil((2 x T_W + N_BEAT + L_K) / F_MIN) + 3

F_MIN is the shortest delivered frame, sync, header and CRC with a COUNT of
zero (3 beats in the large build, 12 in the small build). R_A is 78 in the
large build and 22 in the small build (``sw_admit_reserve``). Under the
idle-beat rule of the interface specification (section Throughput and
overrun) neither rule takes effect, and neither queue can overflow in any
traffic. Both are asserted.

3.4 Commands
------------

Each cycle the sequencer sends one ``cmd_t`` down the command tree. It has a
shift part, taken from the stimulus and control queues, and an unload part of
up to two beats taken from the unload queue. A node applies the parts in this
order: frame start, beats (one or two), verdict, invalidate, capture,
unload 0, unload 1. The command tree registers are reset, so no command is
seen by a node in the cycles after reset.

Two stimulus beats go together only when they belong to one frame and hold
at most one packet end. A skip item advances the issue PSN past the skipped
packets and sends nothing to the nodes. During a capture window no command
carries beats, a frame start, a verdict or a capture, but commands that carry
only unload beats continue.

The unload queue is read in order. A beat item is released when its last
packet has been shifted or skipped by an earlier command. The release
compares the item's last PSN with the registered issue PSN, so an unload
leaves at the earliest in the command after the shift of its last packet.
Two beat items can share a command. Beats of different frames may share a
command, because every unload beat carries its own bank.

A run item is taken into the run expander when it reaches the head. A run of
a partially overrun frame waits until its skip has been issued. A run with
``full`` set is taken at once, without waiting for its control item, because
every packet of its frame is skipped whatever the verdict. Taking a run
costs one cycle without unload beats. The expander sends up to two beats of
the run per cycle. The beat after one at phase f and PSN q has phase f + W
and PSN q when f + W < P, and phase f + W - P and PSN q + 1 otherwise, so
the phase stays between 0 and P - 1. The phases of both beats come from sums
formed side by side (f + W, f + 2W, and the same less P or 2P), with the
offsets W - P, 2W - P and 2W - 2P registered when the run is taken, so the
second beat's wrap does not wait for the first. Every beat of a run has
``shifted`` equal to zero, ``has_next`` set when the beat runs past the end
of its packet and is not the last beat of the run, and ``done`` set when it
holds the end of its packet. Only the run of the frame that the ingest is
still receiving can get ahead of its input. The expander compares the runs
taken with the runs written, and sends a beat of that run only after the
ingest has received it.

Each issued skip of a partially overrun frame enters a skip list of four PSN
ranges, and such a skip item waits while the list is full. A released beat
item gets ``shifted`` clear for every packet that lies in one of the two
oldest ranges, and set otherwise. A range leaves the list when the last beat
of its frame's run is released, which is the last payload beat of the frame.
A beat never touches two ranges, because a range runs to the end of its
frame, so two ranges serve the two beats of one command.

A command whose shift part ends packet p is issued only when every shifted
packet q with p - q of at least 4 (modulo 2^16) has had its ``done`` beat
unloaded in an earlier command. The sequencer keeps the PSNs of the shifted
packets whose ``done`` beat has not been unloaded in a four-entry list, in
shift order, and compares p with the oldest. An entry leaves the list in
the cycle after the command with its ``done`` beat (``done`` and
``shifted[0]`` set), which can delay a shift by one cycle but keeps the
unload release off the list. A node ignores
``done`` for a packet whose ``shifted`` flag is clear, and the sequencer
does not rely on it.

A command carries unload beats only when the output queue credit covers
them. The credit counter starts at ``out_depth`` after reset, falls by the
unload beats issued and rises by one for every ``ecredit_t.credit`` pulse.
``eunload_t.count`` is registered with the command and gives its number of
unload beats in the cycle the command leaves its register.

The table gives the node's action for each ``cmd_t`` field.

.. list-table::
   :header-rows: 1

   * - Field
     - Node action
   * - ``frame``, ``first``, ``bank``
     - Clears slot assembly. With ``first`` the shift index returns to 0 and
       the pattern number increments. ``bank`` selects the map for the shift
       part.
   * - ``nbeats``, ``data``, ``phase``, ``psn``, ``has_next``
     - ``data`` holds ``nbeats`` beats starting at bit ``phase`` of packet
       ``psn``. Bits beyond the end of packet ``psn`` belong to packet
       ``psn + 1`` when ``has_next`` is set and are padding otherwise.
   * - ``ends``
     - Packet ``psn`` ends inside ``data``. An enabled node shifts its slot
       of that packet, compares, writes window entry ``psn mod 4`` with its
       responses, fail flags and ``bank``, and sets the entry's valid bit.
   * - ``verdict``, ``commit``
     - Pending compare results commit when ``commit`` is set and unload is
       valid, and are discarded otherwise. ``cmp_fail`` pulses when a commit
       holds a fail.
   * - ``invalidate``
     - Unload becomes invalid.
   * - ``capture``
     - Starts the capture handshake.
   * - ``unload[i]``
     - When ``valid`` is set, the node answers the beat of bank
       ``unload[i].bank`` at ``phase``, ``psn`` and ``has_next`` on reply
       lanes i x W to i x W + W - 1. With ``done`` it clears the valid bit of
       entry ``psn mod 4``.

``unload[1].valid`` is set only with ``unload[0].valid``, and ``unload[0]``
holds the older beat.

3.5 Capture window
------------------

A verdict item with a capture is sent after the pattern's last beat. The
sequencer then waits ``2 x T_L + 3`` cycles and then until the OR of every
node's ``busy`` is low. Each node asserts ``busy`` from at most two cycles
after the capture command until its handshake ends, and holds ``timeout``
from a timeout until the next capture command. The outcome is captured, or
captured with timeout when the merged ``timeout`` is high as ``busy`` falls.
Unload-only commands continue during the window, so the beats of the
pattern's last packet, up to P_MAX / W of them, do not wait for it to end.

3.6 Node window and reply
-------------------------

Every node keeps four window entries, indexed by PSN modulo 4. An entry holds
the responses and fail flags of every chain, a valid bit and the bank of its
shift. There is no PSN tag and no skip range logic. The window credit of
section 3.4 ensures that an entry is never written while valid and that an
unload of a shifted packet finds its entry valid and of the same bank. Both
are asserted in the node.

An unload is answered from the map of its own bank. For each packet q of the
beat (``psn``, and ``psn + 1`` when ``has_next`` is set) the node owns the
lanes where its slot of that packet falls, given by the bank's enable,
offset and slot width. On owned lanes it returns the slot image of entry
q mod 4 when ``shifted`` is set for q, and zero when it is clear. A node that
is not enabled in the unload's bank owns no lanes and returns zero. The slot
image holds the response bit of every chain in stream mode, and the response,
the fail flag and a zero per chain in compare mode. The reply is registered
and returned as ``reply_t`` exactly L_U cycles after the unload reaches the
node, and is zero in cycles that answer no unload. The OR tree merges the
replies of all nodes, two beats wide.

3.6.1 Scan compression
~~~~~~~~~~~~~~~~~~~~~~

The decompressor (``sw_node_decomp``) is placed at stage 1, between the slot
assembly and the registered ``scan_in``. The compactor (``sw_node_compact``)
and the compressed compare are placed at stage 3 in ``sw_node_cmp``, behind
the registered ``scan_out`` and ahead of the window write. In a compressed
mode the ring advances at stage 1 of every shift of its node, and it is
cleared when the shift index of that shift is zero. Stimulus is gated by the
same load enable as in the uncompressed modes.

The ring is linear, so a chain's input is the XOR of a term of the ring's
state flops and the clear, and a term of the channel bits that the chain's
three taps see. Only the channel term follows the slot assembly. Every ring
position receives at most one channel in the tables, so no XOR is needed for
the injection itself. The expected value and mask of output j are taken from
slot bits m + 2j and m + 2j + 1 by a shift over m, and travel in the low
CH_MAX bits of the stage 2 and stage 3 expected and mask registers. The
X-mask and q of the shift's bank are selected from the node's own X-mask and
map registers (section 3.6.2) with the stage 2 bank and registered into
stage 3, which is safe because neither changes while the bank is in use. A
select by the stage 3 bank put the bank bit's fan-out in front of the
compactor, the compare and the fail log write and missed the clock by
0.291 ns in ``make synth-large``.

The following table gives the XOR levels that compression adds to each path,
for the large build and the small build.

.. list-table::
   :header-rows: 1

   * - Path
     - XOR levels, large
     - XOR levels, small
     - Other logic on the path
   * - State flops to chain input (ring term)
     - 3
     - 3
     - Clear from the zero test of the shift index
   * - Slot assembly to chain input (channel term and sum)
     - 3
     - 2
     - Channel enable, mode select, load enable
   * - ``scan_out`` register to window entry
     - 7
     - 6
     - X-mask, output select by q, slot image shift by m

The compactor's 7 levels in the large build are 3 for the 8 chains of each
residue class, 3 to fold the 8 sums down to q, and 1 for the compare against
the expected value. The small build folds 4 sums in 2 levels.

No stage is added for the compressed modes alone. The command that ends a
pattern's last packet can carry the capture, so a compressed node with one
more stage would shift in the cycle of its own ``capture_req``, and its
compactor would sample the previous shift's ``scan_out``. A compare would
also miss its frame's commit. Each mode therefore keeps the shift,
``capture_req``, verdict, commit and window write cycles of section 4, which
the node asserts without reference to the mode.

A compressed node writes its returned slot bits into the response field of
its window entry, placed as in stream mode, and leaves the fail field zero.
The field holds them because m + 2q is at most 3 x CH_MAX, which is at most
C_MAX in both builds, so the window has no added storage. The slot width of
the mode sets the map end registers that bound the owned lanes. A fail log
entry is one bit wider for the OUTPUTS bit, and the per-output fail counts
follow the rules of the chain counts in a set of CH_MAX counters of their own.

The node's cells before and after compression are given per submodule in
the synthesis document (section 4.1).

3.6.2 X-mask storage
~~~~~~~~~~~~~~~~~~~~

Each node holds the X-masks of both banks in ``sw_node_regs``, two registers
of C_MAX bits that reset to zero. The slot scheduler keeps the decision on an
X-mask write with the other bank registers. It takes or refuses the write
under the bank rules (bank not in use, not busy and not named by a header
accepted in the cycle that takes the write), answers it on the configuration
bus and clears the bank's VALID bit when it takes it, as for any bank
register write. It stores no X-mask bit.

A taken write leaves the scheduler on the X-mask write bus ``xmask_wr``
(``xmask_wr_t``), which is registered in the scheduler in the cycle of the
answer and reaches every node without a tree. The table lists its fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits, large and small
     - Content
   * - ``valid``
     - 1
     - A taken write, for one cycle
   * - ``node``
     - 6, 3
     - Node index n of the register
   * - ``bank``
     - 1
     - Bank of the register
   * - ``half``
     - 1
     - XMASK_HI (chains 63 to 32) when set, XMASK_LO when clear
   * - ``strb``
     - 4
     - Byte strobes of the write
   * - ``data``
     - 32
     - Write data

The node whose index matches applies the strobes to its register of the
bank, from chain 32 x ``half`` up, and stores no bit from C_MAX up. The
bus is a registered broadcast rather than a copy of the configuration tree.
Each node takes it into an index compare and the enables of its X-mask
flops only, a lighter load than the map fields that already reach every
node from the scheduler's registers, while a fan-out tree would add a flop
copy of the bus per tree node. The write lands in the node two cycles after
the scheduler took it. No frame can use the bank in those cycles, because
its VALID bit is clear until a commit and a validation of at least
C_MAX + 4 cycles, so the compactor sees the same mask as if the scheduler
held it.

The node answers reads of its XMASK_LO and XMASK_HI at their addresses in
the scheduler's window, through the configuration response tree, and the
scheduler stays silent on those reads. Writes to these addresses and reads
of a node index beyond the last node are answered by the scheduler, so every
access is answered once. The register block puts its next request on the
bus no earlier than two cycles after an answer, and the request needs T_L
more cycles to reach a node, so a read that follows a write finds the write
landed.

3.7 Egress
----------

The egress holds four queues. The table lists them.

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries
     - Written
     - Read
   * - Replay
     - 1024 (``egress_depth``), even and odd
     - Every payload beat of ``ebeat_t``
     - Up to two per cycle by the merge
   * - Frame
     - 256 large, 64 small (``frame_depth``)
     - SEQ, PROV and ``empty`` at every ``sof``
     - By the send side at each sync word
   * - Record
     - 16 (``record_depth``)
     - Every final record
     - By the send side at each status header, mirrored or record frame
   * - Output
     - 128 (``out_depth``), even and odd
     - Up to two finished beats per cycle
     - One per cycle by the send side

The replay queue is a ``sw_pair_queue`` of two banks, as the sequencer's
stimulus and unload queues (section 3.2), and shows the merge its two oldest
entries. The frame and output queues are show-ahead FIFOs on the RAM wrapper
(``sw_ram_fifo``) with three registered entries ahead of the array. An entry
written while the array holds nothing goes straight to those registers, so a
finished beat can leave in the cycle after it is written. The record queue is
a flop FIFO (``sw_fifo``).

A replay entry written to the RAM can be taken four cycles after its write
when the head buffer has room, and the buffer refills at two entries
per cycle, as fast as the merge takes them. The merge takes a beat at least
L_R + 1 cycles after the beat arrived, so it finds the beat at a head. The
egress asserts this for both heads.

The sequencer gives the number of unload beats of each command on
``eunload_t.count`` in the cycle the command leaves its register. The egress
delays the count by L_R cycles and then takes that many beats of the merged
reply, lanes W-1:0 first. It pairs each with the next replay entry in order
and writes the finished beat, ``(reply.data & reply.own) | (replay &
~reply.own)``, into the output queue with the replay entry's
``last_payload`` flag.

The send side walks the frame queue in order. For each mirrored frame it
sends the sync word, the status header with the oldest final record, the
output queue's beats up to the one marked ``last_payload`` (none for an
empty frame), and the CRC-32C over status header and payload. It sends one
beat per cycle and holds ``pkt_out_valid`` low only while the next beat is a
payload beat not yet in the output queue, or while no frame waits. In the
cycle after a payload beat leaves the output queue it pulses
``ecredit_t.credit``.

A record frame is sent as an empty mirrored frame would be, with SEQ, PROV
and bank zero and ``record_frame`` (RF) set in ``sw_status_t``. It is not
counted in the per-bank frame counts behind ``in_use``. The counter
``owed`` holds the record frames owed. It counts up when a record with
``unmatched`` set is pushed into the record queue and down when a record
frame starts. Its next value is limited to the queue's next count, which
lowers it only when a mirrored frame's header takes a record while every
waiting record is owed a frame. In each cycle in which a frame may start (no
frame active, or the last CRC beat of the one before), a record frame starts
when ``owed`` is nonzero, and the head of the frame queue starts otherwise.
The choice adds one compare on a register to the start decision, so the
send side still starts a frame in the cycle after the last CRC beat. The
assertions ``a_owed_within_queue`` and ``a_record_frame_carries_record``
check that the count never exceeds the records waiting and that every record
frame's header takes a record.

A record that finds the record queue full is kept when a status header takes
a record in the same cycle. It is dropped, and STATUS.REC_OVF is set, only
when the queue is full and no header takes a record.

Every status header takes one waiting record. The queue therefore stays at
its usual depth, the records that wait for the next frame's header, as long
as every record has a header to match it. The table gives the match for
each kind of record, and the headers of frames without a record, as the
framer makes them (interface specification, sections 6.4 and 6.7).

.. list-table::
   :header-rows: 1

   * - Case
     - Record
     - Header
     - Balance
   * - Frame tracked in LOCKED, provisional frame that passes, cut frame
       in LOCKED, cut provisional frame
     - Its own
     - Its own mirrored frame
     - Balanced
   * - Provisional frame that fails, with a frame adopted at its verdict or
       from the hunt after it
     - ADOPT record of the adopted frame
     - The failed frame's, which carries none of its own
     - Balanced
   * - Provisional frame that fails, with no frame adopted at its verdict
       or from the hunt after it
     - None
     - The failed frame's
     - One surplus header, which only drains the queue sooner
   * - Partial sync word or header at a cut
     - CUT with CRCE clear
     - A record frame
     - Balanced
   * - Adopted frame that is cut
     - CUT with CRCE clear
     - The failed provisional frame's, and a record frame
     - One surplus header
   * - Held frame adopted at the verdict, then a frame whose sync word began
       inside the failed frame, adopted in LOCKED or from HUNT
     - Two ADOPT records, the second one unmatched
     - The failed frame's, and a record frame
     - Balanced

No other ADOPT record can follow a failed provisional frame before the next
delivered frame. An adopted frame other than the held one ends after the
failed frame, and the next frame begins after it, so it is delivered.
``a_adoptions_per_failure`` checks this in simulation, and no proof covers
it. The framer unit runs check the balance with a model of the record queue
(``long_false_frame_two_inside``, ``long_false_frame_three_inside`` and
``held_frame_one_beat_early``), and the egress unit runs send a record frame
for each unmatched ADOPT record among frame records.

4 Latencies and Depths
======================

The trees and the node pipelines have fixed latencies. The table lists the
constants that the sequencer, the nodes and the egress rely on, for the large
and the small build. T_L is the register depth of one tree
(``tree_levels``).

.. list-table::
   :header-rows: 1

   * - Path
     - Symbol
     - Large
     - Small
   * - Sequencer command register to node input
     - T_L
     - 3
     - 2
   * - Node output register to merged value at the sequencer or egress
     - T_L
     - 3
     - 2
   * - Command at node input to window entry readable (``SW_NODE_CMD_LAT``)
     - L_C
     - 4
     - 4
   * - Unload at node input to reply at node output (``SW_NODE_UNL_LAT``)
     - L_U
     - 6
     - 6
   * - Verdict at node input to ``cmp_fail`` at node output
       (``SW_NODE_VRD_LAT``)
     - L_V
     - 4
     - 4
   * - Merged reply at egress input to finished beat in the output queue
       (``SW_EGRESS_MERGE_LAT``)
     - L_M
     - 2
     - 2
   * - Command register to merged reply at egress input, 2 x T_L + L_U
       (``sw_reply_lat``)
     - L_R
     - 12
     - 10
   * - Unload issue to its credit back at the sequencer when the beat is sent
       at once, L_R + L_M + 1 (``sw_credit_loop``)
     - L_K
     - 15
     - 13

L_U is larger than L_C so that an unload in the same command as the shift of
its packet reads the entry after the write. The node reads the window L_C
cycles after the unload reaches it and uses the remaining cycles for the lane
extract and the reply register.

The depths follow from T_W (40 cycles), N_BEAT (128), P_MAX / W (128 in both
builds), R_A (section 3.3) and the latencies above. The table gives each
bound and the depth set in ``sw_pkg``, which is the bound rounded up to a
power of two as the sequencer's queues need. The bounds are derived here and
have not been measured.

.. list-table::
   :header-rows: 1

   * - Depth
     - Bound
     - Large
     - Small
     - Set
   * - Node window
     - Two packets per unload beat, since P >= W
     - 4
     - 4
     - 4
   * - Output queue
     - T_W + 2 x L_K, two banks of 2^n entries
     - 70
     - 66
     - 128
   * - Control queue
     - 2 x (ceil((N_BEAT + T_W) / F_MIN) + 1) + R_A
     - 192
     - 52
     - 256, 64
   * - Unload queue
     - N_BEAT + P_MAX / W + ``out_depth`` + T_W + R_A
     - 502
     - 446
     - 512
   * - Replay queue
     - N_BEAT + P_MAX / W + T_W + 2 x L_K + H
     - 549
     - 543
     - 1024
   * - Frame queue
     - Replay bound / F_MIN + 2
     - 185
     - 48
     - 256, 64

The output queue bound comes from the capture window. Before a capture the
egress has caught up. During the window no packet is shifted and the input
adds at most T_W beats to the stimulus FIFO. Afterwards shifting and unload
run at up to two beats per cycle while the send side drains one, so the
backlog moves into the output queue, and up to 2 x L_K unload beats hold
credit on the way. A shortfall of credit only delays unloads and never
overflows a queue. The queue is set to 128 entries because each of its two
banks must hold 2^n entries, so that no address of the RAM wrapper lies past
the end of its array.

With P >= W a beat touches at most two packets, so four window entries cover
the packets of short beats in flight. After a packet of P_MAX bits, however,
the window credit holds the shift of the packet four later until all
P_MAX / W beats of the long packet have been unloaded through the output
queue at one beat per cycle, and the stimulus FIFO takes the input
meanwhile. The FIFO therefore holds 128 beats. A frame of two P_MAX packets
followed back to back by a FIRST frame of 400 short packets in the other bank
peaks at 63 beats in the large build and 53 in the small build (sequencer
unit runs of ``make test``, scenario ``bank_switch_backlog``).

The control queue holds up to two items per frame in normal operation
(frame start and verdict), for the frames whose beats wait in the stimulus
FIFO or behind a capture window, plus R_A. The replay queue holds every
payload beat from its arrival to its merge. Beats wait in the stimulus FIFO,
for the rest of their packet, behind a capture window and in the credit
loop. The term H adds the beats of fully overrun frames that arrive while the
unload head is held, at most one per cycle for the 2 x T_W + N_BEAT + L_K
cycles that R_A covers (223 in the large build, 221 in the small build).
Because a fully overrun frame's run leaves as its beats arrive once it is at
the head, no longer frame adds to this.

A bank is in use from the descriptor of a frame that names it until the
egress has sent that frame's CRC, and while a pattern that uses it is open
or captures. The sequencer counts each frame from its descriptor until the
egress has taken its sync beat, or until the end item of an adopted frame,
and holds the count one cycle longer so that it overlaps the egress's own
report. ``in_use`` is the OR of this count, the egress's per-bank
``egress_in_use``, the open pattern's bank and the capture window's bank.

The latency from a payload beat at ``pkt_in`` to the same beat at
``pkt_out`` is given in the interface specification (section Frames of
Egress). Its fixed part D_0 adds the framer delay D_F, the ingest delay (4),
the stimulus FIFO (2), the unload release (1), L_R, L_M and the send
register (1). D_F is at most 3 + 2 x 32 / W cycles as the framer is built, so
D_0 is 27 cycles in the large build and 31 in the small build. An adopted
record that waits for a verdict adds one or two cycles to D_F for the frames
that follow it, until an idle beat, a hunt or an adopted frame drains the
delay line (section 3.1).

5 Configuration Bus
===================

``sw_regs`` is the only master. It serves one transaction at a time from the
APB4 port or the TAP, round robin. It drives ``sw_cfg_req_t`` with ``valid``
held until the addressed unit answers with one cycle of ``ready`` in
``sw_cfg_rsp_t``. A node answers three cycles after ``valid`` reaches it and
takes no new request until ``valid`` has been low. Each unit decodes its own window, and the register block
answers itself for unmapped addresses. The request reaches the nodes through a
register tree and their answers return through an OR tree. Each node also
answers the reads of its X-mask registers in the slot scheduler's window
(section 3.6.2).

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

Outside synthesis the synchronizer output is also held high until the
nonblocking updates of time 0. A simulation that starts the last flop low
would otherwise give the flops behind it no falling edge, and they would keep
their start values until the first clock edge. The checks of outputs in
reset therefore need no exception for the first clock edge.

The constraints never time a path from the reset ports. The synchronizer
outputs are timed as recovery and removal paths from placement on, once the
reset nets have buffer trees.

8 In-System Source
==================

The source ``sw_axi_src`` connects the five parts listed in the table below.

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Function
   * - Fetch
     - ``sw_src_fetch``
     - Reads each frame in a head and a body segment, checks it on arrival,
       decides pass, refetch or stop, and fills the two banks in turn
   * - Burst engine
     - ``sw_axi_rd``
     - Splits a segment into INCR bursts, tracks up to four of them and
       returns the read data
   * - Reader and output
     - ``sw_src_out``
     - Holds the two banks, reads checked frames from them into a four-word
       stage and sends them as beats
   * - Registers
     - ``sw_src_regs``
     - Holds the control, status, interrupt and counter registers of the
       source on the configuration bus
   * - Pin wait bound
     - ``sw_src_pins``
     - Counts the cycles that a run waits for the pins and gives them up
       (section 10)

The frame length takes four cycles after the header word arrives. The header
word is registered, COUNT is multiplied by the low and the high half of P
separately, the two partial products are added with the fixed fields and the
rounding to whole beats, and the beats are turned into words. In that last
step the body length and the two tests that decide whether the body is read
(the frame fits a bank, and it is longer than the three head words) are also
taken from the beat count, so they are registered a cycle before the header
decision uses them. The body address, three words past the frame address,
and the address of the next frame are kept in registers that are valid
before they are needed. The burst engine registers each segment before it
splits it into bursts, so the address and length arithmetic of the fetch
logic is kept off the burst address path.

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

9 Fuse Controller
=================

The loader ``sw_fuse_load`` takes an insertion in at most two passes through
the record buffer. Every word that a pass takes is written to the buffer. A
word that is blank or not skippable ends the pass at once, and the check
state takes it as a miss without comparing the CRC. The blank test uses the
decoder's flag for a raw word of zero, because a blank word decodes as a
skippable data word. The first pass keeps the number of words it took and
whether it stopped early. The buffer holds no blank flag, so a buffered word
ends the second pass where it is the first pass's stop word, which is the
only buffered word that can be blank. Where copy B's word is uncorrectable,
the second pass takes copy A's word from the buffer when the first pass took
it, and reads copy A only past the word at which the first pass stopped. No
word is therefore read twice at one header position.

Where both passes miss and copy B's header word is blank (a torn header,
interface specification section 19.2), the scan goes on at the word at which
the first pass stopped and reads it again as a header position, or after the
words of the pass where the first pass did not stop. The stop costs no cycle
or read where a pass meets only skippable words that are not blank.

The blank stop keeps the second pass of a torn header out of a later
insertion whose copy B header word is blank, as left by a run cut between
its two header burns. Without it, the second pass would read that
insertion's data words in copy B, and the insertion's own first pass could
read one of them again where copy A's word is uncorrectable. No test in the
repository builds this image.

Assertions in the loader, compiled only for simulation, check the read rules
of interface specification section 19.2 at the eFuse port. A word is read a
second time only where the scan goes back to the stop word after a torn
header, once in each copy. A load reads at most ``fuse_bits / 64`` words
plus two for each torn header, and a header position never lies behind the
words already read except at that stop word.

10 Pins Given Up
================

The wait bound of the interface specification (sections 6.7 and 16.5) is
built in three places. The source counts and gives up the pins, the framer
completes or breaks what it holds with fill beats, and the record path
carries the CUT flag to the egress.

The count sits in ``sw_src_pins``, and PIN_TIMEOUT and STATUS.PIN_CUT in
``sw_src_regs``. A run waits while it is busy, a bank is full, ``active`` is
low, the pins have not been given up and the framer is not idle. Before
``active`` rises nothing drains and bank 0 fills first, so a full bank is the
checked frame that waits. The count restarts when a pin beat arrives while
the framer's ``framed`` output (``pins_framed`` at the source) is high, and
is pulled back by ``framed_late``. The table lists the framer outputs that
the source reads.

.. list-table::
   :header-rows: 1

   * - Framer output
     - Source input
     - High when
   * - ``idle``
     - ``pins_idle``
     - No pin beat is taken in the cycle and no pin state is held, as
       interface specification section 16.5 defines it
   * - ``framed``
     - ``pins_framed``
     - A beat taken now falls inside a frame that a tracker has accepted,
       because the tracker has more beats of it to take than the candidate
       pipeline holds, or because the header at stage 3 is accepted now and
       its frame reaches past the beats behind it
   * - ``framed_late``
     - ``pins_framed_late``
     - At a header's accept, the age in cycles (1 to 3) of the newest beat
       already taken behind the header that falls inside its frame, else 0
   * - ``pin_state``
     - ``pins_held``
     - The candidate pipeline holds a beat, a sync word is in progress, a
       bank is in use, or a cut is being filled or waits for the pipeline

The three outputs are decoded from framer registers alone. The source forms
"not idle" as ``pin_beat`` or ``pins_held``, which equals ``!pins_idle`` at
the top level while ``active`` and ``pins_off`` are low, and uses
``pins_idle`` only for the takeover. ``pins_held`` and ``pins_framed_late``
are source ports that the port table of interface specification section
16.8 does not list. The only path from ``pkt_in_valid`` to ``pins_cut`` is
therefore the source's own gating of ``pin_beat`` with ``pins_framed`` and
``pins_held``, and from there into the source's count and the framer's
cut registers. It does not pass through the framer's idle decode.

A header is checked at stage 3, four cycles after its last beat is taken,
so the beats taken in between are known to be inside the frame only at the
accept. The source then sets the count to ``framed_late`` if it is higher,
which gives the count it would hold had it restarted at the newest of those
beats, and gives up no pins in that cycle. The count reaches the limit in
the three cycles before the accept only when no beat inside a frame came
for that long, for example when a sync word and header follow a frame on
the 8-bit bus at a limit of 8 to 11. The pins are then given up before the
late beats are known, and the frame that the header starts is cut at the
decision below.

``pins_off`` rises after the pulse and falls once the run has ended and
``pins_held`` is low, so an abort during the fill keeps the pins unseen.
At the top level it masks ``pkt_in_valid`` at the framer input. The count
stays at zero while ``pins_off`` is high, so the pulse comes at most once in
a run.

Beats that form no frame do not hold off the pulse, so pin beats can still
be in the candidate pipeline when it comes, including one in the cycle of
the pulse. The framer marks the cut as waiting and decides once the
pipeline is empty, so every frame whose last beat arrived before the pulse
has its verdict first. This adds up to five cycles to the takeover after the
pulse. It holds pin state when its primary tracker is inside a frame, or
when ``sw_frame_candidate`` reports a sync word in progress, the same terms
that clear ``idle``. A frame whose beats have all arrived is not pin state
and leaves with its own verdict. At the decision the framer loads a fill
count, and fill beats (value zero) enter the candidate pipeline through its
input, one per cycle, while the count is nonzero. The table gives the count
and the report for each kind of pin state.

.. list-table::
   :header-rows: 1

   * - Pin state at the decision
     - Fill beats
     - Report
   * - Frame tracked in LOCKED
     - Beats that the frame lacks
     - Its verdict fails and carries CUT
   * - Provisional frame
     - Beats that the frame lacks
     - Its verdict fails and carries CUT, and the sequencer takes it as a
       false sync with a record
   * - Frame being adopted
     - Beats that the frame lacks
     - CUT record with the frame's SEQ at the decision
   * - Partial sync word
     - 1
     - CUT record with SEQ zero at the decision
   * - Whole sync word and part of a header
     - The rest of the header
     - CUT record with SEQ zero at the decision
   * - None
     - 0
     - None

While the fill runs, the header check of both trackers fails, so a header
that a fill beat completes is never accepted. The second tracker and the
held frame are dropped at the decision. A cut provisional frame ends as a
failed one, except that the framer neither swaps the trackers nor adopts.
The reference frame is not loaded, and the primary tracker hunts from the
beat after the frame. A cut adopted frame ends as a failed one, so the
framer hunts. Once the last fill beat has left the pipeline the framer
checks its state again and loads a new count if pin state remains. This
happens only when the last pin beats of a frame that did not end in LOCKED
form a sync word, which the fill beats then break. The count is loaded in
one place, at the decision and at each check, and is zero whenever no fill
runs (``a_fill_count_zero_while_idle``).

A cut verdict carries ``vrd_cut`` in ``fstream_t``. A CUT record without a
frame is a delay line entry pushed at the decision with ``cut`` set and its
SEQ in the data field, and the output stage sends it as a descriptor with
``cut`` set and a passing verdict, as it sends an ADOPT record. The framer
clears ``pending`` at that push. No later candidate can use the beats held
back for the sync window, and the output stage sends the record only after
the verdict it holds, so the record leaves behind every earlier beat and
verdict. The sequencer then keeps it behind them, because a record waiting
for its capture outcome stops the issue of later control items. The
assertion ``a_cut_record_behind_frames`` in the framer checks that no last
beat of a delivered frame is in the line when the record leaves it.

In the sequencer's ingest a cut provisional frame is a false sync that still
makes a record, with CRCE and CUT set and MISS and CAP zero. It is counted
as a CRC error, and it does not move the SEQ that the issue stage's record
order check follows. A CUT record without a frame writes one control item
that invalidates unload and makes the open pattern unclean without closing
it. It raises no counter event. ``sw_record_t`` and ``sw_status_t`` carry CUT
at bit 28 of the status header, and the egress keeps it in LAST_RECORD.

11 Redundancy Analysis
======================

``sw_bira`` checks one choice of spare rows per cycle, in the order that the
interface specification gives in its redundancy analysis section. The record
register is loaded with the records of the choice under check in every cycle
of the check, and the ``rec`` output shows it only while the result is
REPAIRED and is zero otherwise. The check stops at the first choice that
fits, so the register then holds that choice's records, and ``rec`` equals
in every cycle the register that was loaded only at the fit before. The fit
decision, which counts the column groups left over, is therefore not in
front of the record register. No latency at the ports changed.

The fail store keeps its rows in the order in which they first failed. The
two rows of a selected pair are compared and swapped into address order
before they are given to the available spare rows, so the lower address goes
to the lower spare index. The left-over column groups are taken from the
group mask in ascending order and need no compare.

12 Transparent Memory Test
==========================

The transparent mode of interface specification section 18.8 is built into
the BIST group beside the destructive run. The group controller keeps one
memory's turn at a time, and the sequencer issues both phases of a turn from
the same position advance that the destructive run uses. The table lists the
modules and what each adds.

.. list-table::
   :header-rows: 1

   * - Module
     - Function in the transparent mode
   * - ``sw_bist_group``
     - Runs the turns in memory order, records each result with its
       TSUMMARY count and signatures, and passes an abort on to the
       sequencer
   * - ``sw_bist_hold``
     - Counts the hold limit from the start of the turn, drives ``hold`` and
       ``intact``, and reports the grant, a timeout or a lost hold
   * - ``sw_bist_seq``
     - Issues the prediction reads, then the test phase with its gap, and
       stops or winds up on an abort
   * - ``sw_bist_walk``
     - Advances the position over addresses, elements, backgrounds and
       regions, skips the leading write-only element, adds the reads and
       appends the restore element
   * - ``sw_bist_transparent``
     - Holds the boundary state, tags every read with its s(a), forms the
       write data and steps both MISRs

Each request is loaded into the sequencer's request register one cycle
before the memory sees it, and a tag register beside it carries the state
that the read is to be folded with: D0 in the prediction phase, the latest
write of the element at the address after a write, and the boundary state
before one. A second tag stage lines the tag up with ``rdata`` in the cycle
the data returns. In that cycle ``sw_bist_transparent`` forms rdata XOR s(a),
which is K(a) in a fault-free memory, and steps MISR_P or MISR_T with it at
the end of the cycle. On the element's first read at an address the same
word is kept as the address's offset. A write's data is the offset XOR
x(write), formed in the cycle in which the write is loaded into the request
register, so v XOR s(a) XOR x(write) needs no register of its own.

The gap follows from this pipeline. A read seen by the memory in cycle t
returns its data in t + 1, and the request register for t + 1 is loaded at
the end of t, before the data is known. The write directly behind the first
read can therefore be loaded only at the end of t + 1 and reaches the memory
in t + 2. Later writes at the same address use the kept offset. Registering
``rdata`` before the fold would shorten the path from the memory's output
but make the gap two cycles, which costs 4,096 cycles per element with a
gap on a 512 x 8 memory, 90,112 instead of 73,728 cycles for March C-.

``hold_ack`` goes without a register into the issue enable, so a fall in
cycle t keeps the request register empty for t + 1 and ``sw_bist_hold``
drops ``hold`` at the end of t. The path runs from an input port to the
request registers, so the owner must drive ``hold_ack`` from a flop. The
comparison of the two MISRs sets ``intact`` in the register that ``hold``
falls with.

An abort in a hold wait or in the prediction phase clears the issue enable
at once. In the test phase the sequencer sets a wind-up flag instead. At the
end of the element in progress the position advance then goes to the
restore element where the boundary state differs from D0, or ends the test
phase, and the group records ABORTED once the last request is done.

13 TAP Crossing
===============

Mailbox operations cross from ``tck`` to ``clk`` in ``sw_tap_cfg``, whose
``clk`` side is ``sw_tap_xfer``. The TAP holds one request at a time in
``req`` with ``xfer_write``, ``xfer_addr`` and ``xfer_data``, which stay
stable while ``req`` is high. ``sw_tap_xfer`` takes the request in
XFER_IDLE, issues it in XFER_BUS, stores the result and its CRC in
XFER_CHECK and raises ``ack`` in XFER_ACK until ``req`` falls. The result
registers and the request bundle have no reset, so a reset in the other
domain cannot change them while they are sampled. Every control bit crosses
through a two-flop ``sw_sync``. The table lists the crossing signals.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``req``
     - TAP
     - Request of the mailbox in ``current``
   * - ``tap_alive``
     - TAP
     - TAP outside Test-Logic-Reset, low from ``trst_n``
   * - ``rst_pending``
     - TAP
     - Set asynchronously by ``rst_n``, cleared by the TAP
   * - ``ack``
     - ``clk`` side
     - Result valid for the request
   * - ``idle``
     - ``clk`` side
     - XFER_IDLE, no request in hand
   * - ``alive``
     - ``clk`` side
     - ``clk`` domain out of reset (RESET status)
   * - ``ready``
     - ``clk`` side
     - Requests may be taken

A reset in one domain leaves the other side's synchronizers holding values
from before it, and a level alone cannot tell one request from the next.
Two flags carry each reset across instead. ``rst_pending`` is a ``tck``
flop with ``rst_n`` as its asynchronous set, so any ``rst_n`` pulse sets
it, with or without a running clock. The TAP ends its request as lost when
the synchronized flag is high, clears the flag once ``req`` is low, and
starts no request within four ``tck`` edges of a clear or of
Test-Logic-Reset, so that its synchronizers hold samples from after it.

``ready`` is reset by ``rst_n`` and by ``tap_alive`` through
``u_ready_rst_sync``. It falls at once with ``rst_n`` or ``trst_n``, and at
the first ``tck`` edge in Test-Logic-Reset, and its reset is released two
``clk`` edges after both are high. It rises in XFER_IDLE once the TAP's
``req`` is seen low, ``tap_alive`` high and ``rst_pending`` clear, and
XFER_IDLE takes a request only while it is high. A request from before
either reset therefore cannot be taken afterwards, and ``ack`` always
belongs to the request in hand. The TAP starts a request only with
``ready``, ``idle`` and ``alive`` seen high and ``ack`` and ``rst_pending``
seen low. Normal operation keeps ``ready`` high and the flag clear, so it
keeps the timing of section 14.7 of the interface specification.

Two asynchronous paths cross domains here, ``rst_n`` to the set of
``rst_pending`` and ``tap_alive`` to the reset of ``u_ready_rst_sync``.
Neither can be timed against the clock of the flop that it reaches.
``rst_pending`` is read only through ``u_sync_clk``, and
``u_ready_rst_sync`` is a release synchronizer.

A Murphi model of this handshake runs under ``make model`` with both
clocks at any ratio and both resets at any time (Soapwort-PSN Protocol
Models, section 1).
