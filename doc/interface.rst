==============================================
Soapwort-PSN Interface Specification
==============================================

1 Description
=============

Soapwort-PSN carries scan data for up to 48 cores over a packet bus. A tester,
or the in-system source, sends frames of packets on ``pkt_in``. Each enabled
scan node takes its slot of every packet, shifts one bit into each of its
core's chains, compares the chain outputs against expected data when the slot
is in compare mode, and writes the response bits back into the same bit
positions of the packet. The block returns every delivered frame on
``pkt_out`` with a status header and a new CRC. A capture is taken in all
cores at once at the end of each pattern whose frames all arrived intact.

This document specifies what is seen at the ports and in the registers. All
behaviour below is in the ``clk`` domain unless a section says otherwise.

2 Builds
========

Two builds are delivered. The table gives the values that differ.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - Bus width W (bits)
     - 32
     - 8
   * - Scan nodes
     - 48
     - 6
   * - Chains per node, C_MAX
     - 64
     - 32
   * - Channels per compressed node, CH_MAX
     - 8
     - 4
   * - Widest packet P_MAX (bits)
     - 4,096
     - 1,024
   * - Memories / BIST groups
     - 256 / 8
     - 32 / 2
   * - Fuse array (bits)
     - 4,096
     - 1,024
   * - Tree levels T_L
     - 3
     - 2
   * - IDCODE
     - 0x1535_0001
     - 0x1535_1001

The following values are the same in both builds.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Stimulus beat FIFO depth N_BEAT
     - 128 beats
   * - Response window per node
     - 4 packets
   * - Egress replay queue
     - 1024 beats
   * - Egress output queue
     - 128 beats
   * - Egress record queue
     - 16 records
   * - Slowest specified core acknowledge A_MAX
     - 4 cycles
   * - Capture handshake timeout per phase T_TO
     - 8 cycles
   * - Capture window budget T_W
     - 40 cycles

3 Ports
=======

3.1 Clocks, resets and interrupt
--------------------------------

The block has two clocks, each with its own active-low reset. A reset is
asserted asynchronously and released synchronously to its own clock by a
two-stage synchronizer inside the block (section 11).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Main clock, 80 MHz
   * - ``rst_n``
     - in
     - 1
     - Reset of the ``clk`` domain, active low, released on ``clk``
   * - ``tck``
     - in
     - 1
     - TAP clock, up to 20 MHz
   * - ``trst_n``
     - in
     - 1
     - Reset of the ``tck`` domain, active low, released on ``tck``
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

3.2 Packet bus
--------------

The packet bus has no ready signal in either direction. The input must be
accepted on every cycle, and the output cannot be stalled.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``pkt_in_valid``
     - in
     - 1
     - A beat is present on ``pkt_in_data``
   * - ``pkt_in_data``
     - in
     - W
     - Beat, bit 0 first in the bit stream
   * - ``pkt_out_valid``
     - out
     - 1
     - A beat is present on ``pkt_out_data``
   * - ``pkt_out_data``
     - out
     - W
     - Beat, bit 0 first in the bit stream

3.3 APB4 register port
----------------------

The APB4 completer port is described by ``sw_apb_req_t`` and
``sw_apb_rsp_t``. ``PADDR`` is 20 bits wide and the data path is 32 bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Fields
   * - ``apb_req``
     - in
     - ``sw_apb_req_t``
     - ``psel``, ``penable``, ``pwrite``, ``paddr[19:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
   * - ``apb_rsp``
     - out
     - ``sw_apb_rsp_t``
     - ``pready``, ``pslverr``, ``prdata[31:0]``

3.4 Core clock-controller ports
-------------------------------

Each node has one request and one response port to its core's clock
controller. ``core_req_t`` and ``core_rsp_t`` are build types with C_MAX
chain bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Fields
   * - ``core_req[N]``
     - out
     - ``core_req_t``
     - ``shift``, ``capture_req``, ``scan_in[C_MAX-1:0]``
   * - ``core_rsp[N]``
     - in
     - ``core_rsp_t``
     - ``capture_ack``, ``scan_out[C_MAX-1:0]``

3.5 TAP
-------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tms``
     - in
     - 1
     - Test mode select, sampled on the rising edge of ``tck``
   * - ``tdi``
     - in
     - 1
     - Test data in, sampled on the rising edge of ``tck``
   * - ``tdo``
     - out
     - 1
     - Test data out, changes on the falling edge of ``tck``
   * - ``tdo_en``
     - out
     - 1
     - Output enable of ``tdo``

3.6 Memory, repair, fuse and in-system source ports
---------------------------------------------------

These ports belong to the memory path, the fuse controller and the in-system
source. Memory m of BIST group g is connected at index g x
``mems_per_group`` + m of ``mem_req``, ``mem_rsp`` and ``repair``. The test
ports are driven by the group controllers (section 18), the repair ports by
the repair chains (section 18.7), and the eFuse port by the fuse controller
(section 19). ``repair_done`` and ``repair_fail`` follow the controller's
``load_done`` and ``load_fail`` (section 19.2). The AXI4 read manager port
(``axi_req``, ``axi_rsp``) carries the reads of the in-system source (section
16). The table lists the ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
   * - ``mem_req[M]``
     - out
     - ``sw_mem_req_t``
   * - ``mem_rsp[M]``
     - in
     - ``sw_mem_rsp_t``
   * - ``repair[M]``
     - out
     - ``sw_repair_t``
   * - ``fuse_req``
     - out
     - ``fuse_req_t``
   * - ``fuse_rsp``
     - in
     - ``fuse_rsp_t``
   * - ``axi_req``
     - out
     - ``sw_axi_req_t``
   * - ``axi_rsp``
     - in
     - ``sw_axi_rsp_t``
   * - ``repair_done``
     - out
     - 1 bit
   * - ``repair_fail``
     - out
     - 1 bit

``axi_req`` holds ``arvalid``, ``arid[3:0]``, ``araddr[31:0]``,
``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]`` and ``rready``.
``axi_rsp`` holds ``arready``, ``rvalid``, ``rid[3:0]``, ``rdata[31:0]``,
``rresp[1:0]`` and ``rlast``.

The memory request and response structs carry the test port and the hold
handshake of the transparent test (section 18.8). There is one request and
one response per memory. The table gives their fields, most significant
first.

.. list-table::
   :header-rows: 1

   * - Struct
     - Field
     - Bits
     - Description
   * - ``sw_mem_req_t``
     - ``hold``
     - 33
     - The group asks the memory's functional owner to hand the memory over.
       High only in a transparent run, in the memory's turn
   * - ``sw_mem_req_t``
     - ``intact``
     - 32
     - High only in the cycle in which ``hold`` falls, when every word is
       back at the value it had when the group took the memory
   * - ``sw_mem_req_t``
     - ``en``
     - 31
     - Test request present
   * - ``sw_mem_req_t``
     - ``we``
     - 30
     - Write (1) or read (0)
   * - ``sw_mem_req_t``
     - ``spare_sel``
     - 29:28
     - ``SW_SPARE_NONE`` (0), ``SW_SPARE_ROW`` (1) or ``SW_SPARE_COL`` (2),
       section 18.2
   * - ``sw_mem_req_t``
     - ``row``
     - 27:19
     - Row address
   * - ``sw_mem_req_t``
     - ``col``
     - 18:16
     - Column group
   * - ``sw_mem_req_t``
     - ``wdata``
     - 15:0
     - Write data, zero on a read
   * - ``sw_mem_rsp_t``
     - ``hold_ack``
     - 16
     - The owner has stopped using the memory and hands it to the group
   * - ``sw_mem_rsp_t``
     - ``rdata``
     - 15:0
     - Read data, one cycle after the read request

``en``, ``we``, ``spare_sel``, ``row``, ``col`` and ``wdata`` are all zero in
a cycle without a test request. ``hold_ack`` is sampled on ``clk`` without a
synchronizer, so the owner must drive it from the ``clk`` domain. The group
ignores ``hold_ack`` outside a transparent turn of its memory, and a
destructive run keeps ``hold`` and ``intact`` low.

4 Frame Format
==============

4.1 Bit stream
--------------

The bus carries a bit stream. A beat carries W bits with bit 0 first. Cycles
with ``pkt_in_valid`` low are idle and are skipped. They may appear between
any two beats, inside a frame as well as between frames. A 32-bit field takes
32/W beats, least significant bits first. Every field of a frame starts at a
beat boundary.

The table gives the frame layout.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - Sync
     - 32
     - 0x1ACF_FC1D
   * - Header
     - 32
     - Section 4.2
   * - Payload
     - ceil(COUNT x P / W) x W
     - COUNT packets of P bits, back to back, then zeros to a whole beat
   * - CRC
     - 32
     - CRC-32C over header and payload (section 4.3)

A frame with COUNT zero has no payload beats. P is the packet width of the
bank that the header names.

4.2 Header
----------

The header fields are listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31
     - RSVD
     - Must be zero
   * - 30
     - BANK
     - Slot map bank used by the frame
   * - 29
     - LAST
     - Last frame of a pattern
   * - 28
     - FIRST
     - First frame of a pattern
   * - 27:20
     - SEQ
     - Frame sequence number, modulo 256
   * - 19:8
     - COUNT
     - Packets in the frame, 0 to 4,095
   * - 7:0
     - HCRC
     - CRC-8 over bits 31:8

HCRC uses the polynomial x^8 + x^2 + x + 1 (0x07) with initial value 0xFF,
no reflection and no final XOR. Header bits are fed in the order 8, 9, ...,
31. For each bit h: ``fb = crc[7] ^ h; crc = (crc << 1) & 0xFF; if fb then
crc ^= 0x07``. HCRC is the final value of ``crc``.

4.3 Frame CRC
-------------

The frame CRC is CRC-32C (Castagnoli, polynomial 0x1EDC6F41) in its reflected
form, with initial value 0xFFFF_FFFF and final XOR 0xFFFF_FFFF. It covers the
header and every payload bit including the padding, in stream order. For each
bit d: ``fb = (crc ^ d) & 1; crc >>= 1; if fb then crc ^= 0x82F63B78``. The
result is sent with bit 0 first. Because frames are whole bytes in stream
order, the value equals the standard CRC-32C of the header and payload taken
as bytes, each 32-bit field little-endian.

4.4 Packets and slots
---------------------

Packet k of a frame occupies payload bits k x P to (k + 1) x P - 1. Each
node enabled in the frame's bank owns one contiguous slot of the packet, from
its OFFSET for its slot width S bits. Bits that no enabled node owns, and the
padding bits, are ignored on the way in and echoed unchanged on the way out.

A node works in one of four modes, set by COMPARE and COMPRESS in its map
entry (section 13.3). The table gives each mode's slot width and the meaning
of its slot bits, for a node with n chains, m input channels and q outputs.
Slot bit positions count from the slot's first bit.

.. list-table::
   :header-rows: 1

   * - Mode
     - COMPRESS, COMPARE
     - S
     - Slot bits in
     - Slot bits returned
   * - Stream
     - 0, 0
     - n
     - Stimulus of chain c at bit c
     - Response of chain c at bit c
   * - Compare
     - 0, 1
     - 3n
     - Stimulus, expected value and mask of chain c at bits 3c, 3c + 1 and
       3c + 2
     - Response of chain c at 3c, its fail flag at 3c + 1, zero at 3c + 2
   * - Compressed stream
     - 1, 0
     - max(m, q)
     - Channel i at bit i, bits m and above ignored
     - Output j at bit j, zero at bits q and above
   * - Compressed compare
     - 1, 1
     - m + 2q
     - Channel i at bit i, expected value and mask of output j at bits
       m + 2j and m + 2j + 1
     - Zero at bits 0 to m - 1, output j at m + 2j, its fail flag at
       m + 2j + 1

The compressed modes are described in section 8.6.

5 Slot Map Banks
================

5.1 Contents
------------

The block holds two slot map banks. Each bank contains the packet width P,
the pattern length L, the frame packet limit and, for every node, an enable,
a mode, a chain count, a slot offset, the channel count m, the output count
q and an X-mask of C_MAX bits. The chain lengths are not banked. They are
node registers (section 13.4). Every node holds its own X-masks of both
banks, but they are addressed, written and protected as bank registers
(sections 5.3 and 13.3).

A map entry with COMPRESS clear ignores M, Q and the X-mask. A map written
without the compression fields therefore validates and behaves as a stream or
compare entry.

5.2 Commit and validation
-------------------------

Software writes a bank and then commits it with BANK_CTRL. A write to any
register of a bank clears the bank's VALID bit. A commit starts validation,
which sets BUSY for at most 256 cycles and then sets either VALID or ERR with
an error code. Validation checks the rules below in the order given and
reports the first that fails. Node rules are checked for enabled nodes in
ascending node index, all rules of one node before the next node, and
ERR_NODE holds the failing node's index, or zero when rule 1 or 2 fails.
Rules 7 and 8 are checked only for
nodes with COMPRESS set, and they come before rule 4, so the error codes
are not in check order. Rules 4 to 6 use the slot width S of the node's
mode (section 4.4). The table gives the rules in check order.

.. list-table::
   :header-rows: 1

   * - Code
     - Rule
   * - 1
     - P lies between W and P_MAX inclusive
   * - 2
     - L is not zero
   * - 3
     - The chain count is between 1 and C_MAX
   * - 7
     - The channel count m is between 1 and CH_MAX
   * - 8
     - The output count q is at most CH_MAX and at most the chain count n
   * - 4
     - The slot lies inside the packet (OFFSET + S <= P)
   * - 5
     - The slot overlaps no slot of another enabled node
   * - 6
     - L is at least the length of every chain c < n of the node

A bank with no enabled node is valid when rules 1 and 2 hold.

5.3 Banks in use
----------------

A bank is in use from the acceptance of a header that names it until the
egress has sent that frame's CRC (for a frame the egress does not send, until
its verdict), and while a pattern that uses it is open (section 7). A write to
a bank register or a commit of a bank while it is in use is refused with
PSLVERR and has no effect. The same holds while the bank's validation runs
(BUSY set). When a write would take effect in the cycle that a
header naming the bank is accepted, the write is refused. A BANK_CTRL write
that commits a refused bank is refused whole, so a write of both COMMIT bits
commits neither bank when one of them is in use or busy. A write to a
CHAIN_LEN register is refused while either bank is in use, and an accepted
CHAIN_LEN write clears the VALID bit of both banks.

The X-mask registers are bank registers like the map entries. An X-mask
write is taken or refused under the rules above, including the refusal in
the cycle of a header acceptance, and a taken X-mask write clears the bank's
VALID bit. A node can therefore join through one bank with a new X-mask
while the other bank is in use.

6 Frame Delineation
===================

6.1 Header check
----------------

A candidate frame is a sync word followed by a header. The header check
passes when all of the following hold:

* HCRC matches bits 31:8,
* RSVD is zero,
* the named bank is VALID,
* COUNT is at most the bank's frame packet limit,
* the SEQ rule of the current state holds (sections 6.2 and 6.3).

6.2 Hunting
-----------

After reset the framer is in HUNT. It examines every beat boundary as a
possible sync word start. A candidate is accepted when its header check
passes and its SEQ lies in the window after the reference frame, that is
``(SEQ - REF_SEQ) mod 256`` is between 1 and SEQ_WINDOW. The reference frame
is the last frame that received a frame record (section 6.5). The SEQ rule
is waived after reset, while no reference frame exists, and once more than
HUNT_LIMIT cycles have passed since reset or the loss of lock without the
framer returning to LOCKED. A failed provisional frame does not restart that
count.

The first frame accepted from HUNT is provisional. The framer then tracks
frames back to back (LOCKED) and its egress frame carries the PROV flag.

6.3 Locked
----------

In LOCKED the framer expects the sync word at the first beat after the
previous frame's CRC. Idle cycles in between are skipped. The SEQ rule is
``SEQ = previous SEQ + 1``. A candidate that fails any check drops lock. The
framer then hunts starting at that same beat, so the candidate can be
accepted again as a provisional frame under the HUNT rules.

6.4 Provisional frames and adoption
-----------------------------------

While a provisional frame runs, a second tracker hunts from the beat after
the provisional sync word, using the HUNT rules, and tracks the frames it
finds. It hunts under the same SEQ rule as the framer, so the HUNT_LIMIT
waiver holds for it while it holds for the framer, and it applies the bank
rule of section 7.1 against the pattern open at the time (a provisional
FIRST frame's pattern included). The second tracker is
inside a frame from the cycle its header passes the check until that frame's
CRC. When one of its frames fails its CRC, it hunts again from the next beat.

* When the provisional frame passes its CRC, it is a normal frame and the
  second tracker is discarded.
* When it fails its CRC, it was a false sync. It gets no frame record and
  leaves the reference frame unchanged. If the second tracker is inside a
  frame at that moment, including a frame whose sync word or header lay
  inside the failed frame, the framer adopts that frame. If the second
  tracker is between frames, and the last frame it tracked passed its CRC
  while the provisional frame ran (in that cycle or earlier), the framer
  adopts that passed frame. Otherwise the framer hunts, continuing the
  second tracker's hunt from where it stands.

A frame that the second tracker passes while the provisional frame runs is
held until the provisional verdict. Without it, a false sync whose CRC ends
just after a real frame would cost that frame and the lock. After a passed
frame the second tracker expects the next sync word at the first beat after
that frame's CRC, as in LOCKED, and its SEQ must also lie in the HUNT window
after the reference frame unless the waiver holds, so that a missing count
cannot wrap. A candidate there that fails any check returns it to hunting
from that beat with no frame held. A header that passes there starts
the second tracker's next frame and drops the held frame. A sync word that
has begun but whose header has not yet passed leaves the frame held.
The verdict of a held frame, for sections 5.3, 7.1 and 10.3, is the
provisional frame's verdict, so its bank stays in use until then.

An adopted frame regains lock only. None of its payload is delivered to the
nodes and the egress sends nothing for it. When it passes its CRC it receives
one frame record with ADOPT set, which reports it as a transport error, and
the framer continues in LOCKED. When it fails its CRC, it gets no record and
the framer hunts from the beat after that frame's last beat. No second
tracker runs while an adopted frame runs. A held frame that is adopted has already passed, so it
receives its ADOPT record at the provisional verdict, and the framer
continues in LOCKED at the sync word the second tracker expects.

An adoption at a provisional verdict can hold the framer's output back, and
the output makes the delay up at idle input cycles and at beats that no
delivered frame holds. The framer keeps a count of owed cycles, which is
zero after reset and changes at the framer's input as follows:

* A held frame that is adopted adds two. A frame that the second tracker is
  inside at the verdict adds one when it is adopted and ends on the beat
  after the provisional frame's last beat, and nothing otherwise.
* Every idle input cycle subtracts one, down to 1 - 64/W (-1 on the 32-bit
  bus and -7 on the 8-bit bus).
* Every beat that is not part of a delivered frame subtracts one while the
  count is above zero. These are the beats examined while hunting that do
  not become the sync word or header of a delivered frame, and the beats of
  adopted frames. The last beat of an adopted frame that passes carries its
  record and subtracts nothing.
* When the header of a frame that is delivered passes its check, a count
  below zero is set to zero.

A frame is adopted at the provisional verdict only when the count is zero
or below at the provisional frame's last beat, before any addition by that
verdict. Otherwise the framer hunts as if no frame were held, and the frame
is counted as missing in the next record. Two idle input cycles or beats
that form no frame after an adoption therefore make up its delay. Idle
input cycles inside the provisional frame after its header can count in
advance, so one after the adoption may be enough. A fill beat (section 6.7)
is a beat, not an idle input cycle, and nothing is owed once a pin cut has
left the framer with no pin state.

The beats of a failed provisional frame have already left the framer as that
frame's payload and CRC. A frame whose sync word begins inside the failed
frame therefore cannot be delivered. When the framer accepts such a frame,
from HUNT or in LOCKED after a held frame, it adopts it instead.

Every frame that the framer adopts after a provisional frame fails, and
before it next accepts a frame that is delivered, has its sync word inside
the failed frame. The mirrored frame of the failed provisional frame has no
record of its own, and its status header stands for the first ADOPT record
made in that time. A second ADOPT record is made when a held frame is adopted
at the verdict and the frame after it, accepted in LOCKED or from HUNT, is
adopted and passes too. That record has no status header and owes a record
frame (section 10.3).

6.5 Verdicts and missing frames
-------------------------------

A frame tracked in LOCKED, a provisional frame that passes its CRC, and an
adopted frame that passes its CRC each receive exactly one frame record. The
reference frame is the last frame that received a record. When a frame is
accepted from HUNT, its missing count is ``(SEQ - REF_SEQ - 1) mod 256``. It
is unknown when no reference frame exists or when the SEQ rule was waived by
HUNT_LIMIT. A frame accepted in LOCKED has a missing count of zero. An
adopted frame's missing count is ``(SEQ - REF_SEQ - 1) mod 256`` however the
second tracker found it, so frames that the second tracker passed over are
counted as missing. It is unknown when no reference frame exists or while
the HUNT_LIMIT waiver holds.

6.6 Lock bound
--------------

After the last error, lock returns within two lengths of the longest frame
that a valid bank admits (its frame packet limit), provided that fewer than
SEQ_WINDOW frames were lost since the reference frame. A false sync can name
either bank, so the bank with the longer frames sets the bound. Otherwise
lock returns once HUNT_LIMIT has expired.

6.7 Pin input given up
----------------------

A run of the in-system source that waits for the pins gives them up after
PIN_TIMEOUT cycles without a pin beat inside a frame (section 16.5) and
pulses ``pins_cut``. From the cycle after the pulse the framer sees no pin
beat. Instead it feeds itself fill beats, one per cycle, until it holds no
pin state. A fill beat has the value zero and is marked as fill inside the
framer. The framer holds pin state while a frame it tracks still lacks
beats, or while its newest beats are part of a sync word or of a header not
yet checked (section 16.5). Every frame in progress therefore ends at its
own length, and a partial sync word or header is broken by the fill beats.
A frame whose last beat arrived before the pulse is not in progress. It
keeps its own verdict and needs no fill beat, and ``idle`` rises once it has
left the framer. The fill beats go through the framer as pin beats would,
with these exceptions:

* A frame tracked in LOCKED and in progress at the pulse is cut. It fails
  its CRC whatever its beats hold and receives one frame record with CRCE
  and CUT set. The framer stays in LOCKED, as after any frame that fails its
  CRC in LOCKED.
* A provisional frame in progress at the pulse is cut and treated as a
  provisional frame that fails its CRC (section 6.4), except that it
  receives one frame record with CRCE and CUT set, with MISS and CAP zero.
  It leaves the reference frame unchanged, its FIRST and LAST flags are
  ignored (section 7.1), no frame is adopted, the second tracker and any
  held frame are discarded, and the framer hunts from the beat after the
  cut frame. A frame that the second tracker had passed is counted as
  missing by the next accepted frame (section 6.5).
* When no delivered frame is in progress but the framer holds other pin
  state (beats of a sync word or of a header not yet checked, a frame being
  adopted), one record with CUT set and CRCE clear is made. Its RSEQ is the
  SEQ of the frame being adopted, or zero, and its other fields are zero. An
  adopted frame that is cut fails its CRC, so it receives no ADOPT record
  and the framer then hunts from the beat after its last beat. Such a record
  leaves the reference frame unchanged.
* When the framer holds no pin state at the pulse, nothing is reported and
  no fill beat is fed.

No fill beat can start a frame, because it cannot match the sync word, and
a header that holds a fill beat fails the header check whatever its fields
hold, so a sync word from the pins cannot start a frame either. At a
LOCKED boundary such a header drops lock as any failing candidate does
(section 6.3).

A CUT record with CRCE clear belongs to no frame. It takes its place in the
record order after every frame whose last beat arrived before the pulse, and
it becomes final once the record before it is final (section 10.3). It owes
a record frame (section 10.3). It is counted in none of the global counters
and raises no interrupt. The record of a cut frame has CRCE set and is
counted and raises CRC_ERR like any record with CRCE. Every CUT record is a
transport error. At its place in the record order it makes the
open pattern unclean, so the pattern is not captured, and it makes unload
invalid in every node (section 7.2). Compare results of a cut frame are
discarded with its failed verdict (section 9.1).

7 Patterns
==========

7.1 Pattern tracking
--------------------

A pattern is a run of frames from a FIRST frame to a LAST frame, all with
the same bank, whose COUNT values add up to the bank's L. Packet k of the
pattern is shift k of every enabled node. The pattern tracker takes frames
in order and applies these rules.

* A frame with a nonzero or unknown missing count closes any open pattern as
  abandoned (no capture).
* A FIRST frame closes any open pattern as abandoned and opens a new one with
  its bank. An adopted FIRST frame opens an unclean pattern.
* A frame that is neither FIRST nor inside an open pattern is an orphan. Its
  payload is delivered, but it cannot lead to a capture.
* A non-FIRST frame whose BANK differs from the open pattern's bank fails the
  header check in the same way as an invalid bank.
* An open pattern becomes unclean on a CRC error, an overrun, an adopted frame,
  a CUT record or a packet total above L.
* At a LAST frame's verdict the pattern closes. It is captured when it is
  open, clean, the LAST frame passed its CRC and the packet total equals L.
  Otherwise the capture is suppressed, and an orphan LAST frame is reported
  as suppressed as well.
* A provisional frame that fails its CRC makes the open pattern unclean but
  does not close it, and its own FIRST and LAST flags are ignored.
* The non-FIRST bank rule is applied only to a candidate whose missing count
  is zero.

7.2 Unload validity
-------------------

Responses shifted out during a pattern belong to the previous capture. They
are compared only while the node's unload is valid. Unload becomes valid in a
node when it completes a capture handshake without timeout. It becomes
invalid in every node at once on reset, on a suppressed or abandoned pattern,
on a missing frame (nonzero or unknown missing count), on an overrun, on an
adopted frame, on a CUT record and on a provisional frame that fails its CRC. A node that is
not enabled in the captured pattern's bank, or that times out, has its unload
invalid after the capture.

8 Shifting and Capture
======================

8.1 Shift order
---------------

Packets are shifted in stream order. A packet is shifted once the beat with
its last bit has arrived, and every enabled node shifts the same packet in the
same cycle. At most one packet is shifted per cycle. Shifting pauses during a
capture window.

8.2 Chain loading and unloading
-------------------------------

For shift k of a pattern with length L, chain c of programmed length l_c
receives a zero for k < L - l_c and its stimulus bit otherwise, so every
chain's load ends on the last shift. A node counts k itself. It sets k to
zero at its first shift after it takes a FIRST frame, and adds one at every
shift it makes. Packets that an overrun skips are not shifted and do not
advance k, and frames that the node does not take (adopted frames) neither
restart nor advance it. A provisional FIRST frame that later fails its CRC
is taken, so it restarts k, although the pattern tracker ignores its flags
(section 7.1). A node that is not enabled in the bank of the
frames since the last FIRST frame makes no shift in them and keeps k at
zero. Where this count departs from the packet number, the frame belongs to
an unclean pattern or to no pattern (section 7.1) and never leads to a
capture. The response of shift k is the chain's
``scan_out`` value sampled at that shift, before the chain moves. It is
returned for k < l_c and replaced by zero for k >= l_c. Chains c >= n of a
node receive zero and are not shifted differently from the others.

In compare mode chain c fails on shift k when unload is valid, k < l_c, its
mask bit is one and its response differs from its expected bit. The three
slot bits of a chain return the response, the fail flag and zero.

8.3 Core interface timing
-------------------------

All core signals are synchronous to ``clk``. The table gives the rules.

.. list-table::
   :header-rows: 1

   * - Signal
     - Rule
   * - ``shift``
     - High for one cycle per shift. The core shifts every chain at the rising
       edge that ends that cycle, taking ``scan_in``. ``scan_out`` in that
       cycle is the response of the shift.
   * - ``scan_out``
     - Driven by the last flop of each chain, with no combinational path from
       ``scan_in`` or ``shift``
   * - ``capture_req``
     - Raised by the node to start a capture. Lowered after ``capture_ack``
       is seen high, or on timeout.
   * - ``capture_ack``
     - Raised by the core once it has captured, within A_MAX cycles of
       ``capture_req`` rising, and lowered within A_MAX cycles of
       ``capture_req`` falling

``shift`` is never high while ``capture_req`` or ``capture_ack`` is high, for
cores that meet A_MAX. After a timeout the node ignores ``capture_ack`` until
its next capture, and its unload stays invalid.

8.4 Capture window
------------------

When a pattern is to be captured, every enabled node raises ``capture_req``
in the same cycle, after the pattern's last packet has been shifted and no
earlier. A node whose core does not raise ``capture_ack`` within T_TO cycles,
or does not lower it within T_TO cycles of ``capture_req`` falling, ends its
handshake with a timeout. Its NODE_STATUS.TIMEOUT bit is set and the pattern's
outcome is captured with timeout. No node shifts again until every enabled
node has finished its four-phase handshake or timed out, so all cores capture
in one window.

The capture window budget T_W is 40 cycles. It runs from the LAST frame's CRC
beat at the framer output to the first shift of the next pattern with both
handshake phases at T_TO. The window takes 2 x T_TO + 3 x T_L + 9 cycles in
that case, 34 in the large build and 31 in the small build. Beats that arrive meanwhile wait in the stimulus FIFO of N_BEAT beats.

8.5 Throughput and overrun
--------------------------

The sequencer moves up to two payload beats per cycle to the nodes when
they hold at most one packet end, so it shifts up to one packet per cycle.
After a capture window the backlog, at most T_W beats, drains at
min(2, P/W) - 1 beats per cycle while payload arrives back to back, and at up
to two beats per idle or non-payload cycle. A payload beat that arrives when
the stimulus FIFO is full is a shift overrun, and so is one that finds the
sequencer's unload queue down to its admission reserve, which happens only
when the tester breaks the idle-beat rule below. The first packet that the beat
touches and the rest of that frame's packets are not shifted, their owned bits
return as zero, the pattern is unclean and the frame record reports OVR.
Packets of the frame that were shifted before the overrun return their
responses. Data is never lost silently.

Two more cases are reported as an overrun when the tester breaks the
idle-beat rule below. A frame that arrives while the sequencer's queues are
nearly full, because many short frames follow one another behind capture
windows, has none of its packets shifted. The last payload beat of a LAST
frame that arrives while an earlier capture still waits to start is an
overrun as above, so the packets it touches are not shifted and the capture
is suppressed. A LAST frame without payload in that case is not captured
either. In every case the frame's record reports OVR, and later frames are
shifted and reported correctly once the queues have drained. Every beat of a
frame is still sent, with zeros in owned positions of packets that were not
shifted.

The tester must leave enough idle beats after each LAST frame for the backlog
to drain before the next capture. With P >= 3W/2 and frames of at least
256 beats none are needed. Otherwise, that is with P < 3W/2 (including
P = W) or with a frame shorter than 256 beats in the pattern or in the next
one, the tester leaves T_W idle beats after every LAST frame. P is the packet
width of the bank of the LAST frame and of every frame that follows it before
the idle beats.

8.6 Scan compression
--------------------

A node in a compressed mode feeds its n chains from m input channels through
a decompressor, and returns q compacted outputs instead of the chain
responses. The node shifts, captures and answers unloads in the same cycles
as in the uncompressed modes. Every latency of sections 8.3, 8.4, 9.1 and 10
is the same in every mode, so nodes of all four modes can share one bank.

The decompressor is a ring generator of R = 32 state bits s[31:0] with the
primitive characteristic polynomial x^32 + x^22 + x^2 + x + 1. The ring
changes only at a shift of its node in a compressed mode. Shift k of a
pattern (section 8.2) takes the channel bits ch[i] of the slot, i < m, and
does the following in order:

#. Clear. For k = 0 the state is taken as zero.
#. Advance. The state is multiplied by x modulo the polynomial:
   t[0] = s[31], t[i] = s[i - 1] XOR s[31] for i in 1, 2 and 22, and
   t[i] = s[i - 1] for every other i.
#. Inject. Each channel i < m is XORed into positions a_i and b_i of t
   (table 8.6a). The result u is the new state.
#. Phase shifter. Chain c receives u[t0] XOR u[t1] XOR u[t2] with the taps
   of row c of table 8.6b, for c < n and k >= L - l_c, and zero otherwise.

Shifts of other nodes, capture windows, shifts that an overrun skips,
unload-only commands and frames of a bank in which the node is not enabled
leave the state unchanged. The tester budgets the ring's start-up shifts
inside L. Both builds use one set of tables, and the small build uses their
first CH_MAX and C_MAX rows.

.. include:: ring_tables.rst

The compactor forms output j, j < q, at every shift of the node as the XOR
of the responses of chains c < n with c mod q = j whose bit in the X-mask of
the frame's bank is clear. A chain's response is its ``scan_out`` value at
the shift for k < l_c and zero for k >= l_c (section 8.2). A chain whose
X-mask bit is set never reaches an output, so a chain that drives an unknown
value can be taken out. The X-mask has no effect in the uncompressed modes.

In compressed compare mode output j fails on shift k when unload is valid,
its mask bit is one and the output differs from its expected bit. There is
no condition on the chain lengths, because an output covers several chains.
The output fails commit as chain fails do (section 9.1), count in their own
counters (section 9.2) and are logged with the OUTPUTS bit set (section 9.3).

9 Compare Results and Fail Log
==============================

9.1 Commit
----------

Compare results of a frame are pending until that frame's verdict reaches the
node, which happens after the frame's last packet has been compared. They
commit when the frame passed its CRC and unload is still valid. They are
discarded otherwise, so all compare results of a frame with an overrun are
discarded. A transport error therefore never counts as a device fail.

9.2 Fail counts
---------------

Every chain has an 8-bit fail count that saturates at 255. It counts patterns
in which the chain failed. It is incremented at the first commit within a
pattern that holds a fail for that chain, and at most once per pattern.
Every node also has CH_MAX output fail counts that follow the same rules for
the outputs of compressed compare mode. A chain fail never counts in an
output count, and an output fail never counts in a chain count.

9.3 Fail log
------------

Every node logs its first 32 failing shift cycles. A shift cycle fails when
any chain or output fails in it. An entry holds the pattern number, the shift
index k, the fail vector and the OUTPUTS bit. With OUTPUTS clear the vector
holds chain c at bit c. With OUTPUTS set it holds output j at bit j and zeros
from bit q up. The pattern number counts the FIRST frames
delivered to the nodes since reset or the last clear, modulo 65,536, so the
first pattern is number 1. Every node counts every delivered FIRST frame,
whether it is enabled in that frame's bank or not. Adopted frames are not
delivered and are not counted. Entries written during a frame are committed with
its verdict and rolled back otherwise. A full log stays full until cleared,
and further fails are not logged. NODE_CTRL.CLEAR clears both sets of counts and the
log. A clear in the same cycle as a commit wins, and the commit is lost.
A clear in the cycle in which the node counts a FIRST frame also wins, so
that frame is not counted and its log entries carry pattern number 0.
A clear also discards the compare results that the node holds for a frame
whose verdict has not reached it yet, so those results neither enter the log
nor set the frame's CMPF.

10 Egress
=========

10.1 Frames
-----------

The egress sends a mirrored frame for every frame that is delivered to the
nodes (a frame tracked in LOCKED or a provisional frame), with the same
number of beats. It sends no mirrored frame while the framer hunts and none
for an adopted frame. It also sends record frames, which carry records that
have no mirrored frame of their own (section 10.3). A record frame has no
payload and is 96 / W beats long, 3 in the large build and 12 in the small
build. Record frames can leave while the framer hunts. The table gives the
egress frame layout.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - Sync
     - 0x1ACF_FC1D
   * - Status header
     - Section 10.2
   * - Payload
     - Response bits in owned positions, ingress bits elsewhere, none in a
       record frame
   * - CRC
     - CRC-32C over status header and payload, as in section 4.3

Payload bits that an enabled node owns carry its responses (stream mode) or
its response, fail flag and zero (compare mode). Bits of packets that were
not shifted because of an overrun carry zero in owned positions. All other
bits, including padding, are the ingress bits unchanged (node bypass). The
fill beats that complete a cut frame (section 6.7) are ingress beats of
value zero.

The egress sends beats in order, at most one per cycle, with
``pkt_out_valid`` low in between. Its latency is not fixed. A payload beat
is sent after the last packet it touches has been shifted or skipped, so
``pkt_out`` may pause inside a mirrored frame, but never before a sync word,
a status header or a CRC beat of a frame whose beats have all arrived, and
never inside a record frame. Payload bits of
a packet that was not shifted are treated like those of a shifted packet
whose node returned zero: every bit that an enabled node owns in that
packet's bank is zero, and every other bit is the ingress bit. This holds as
well for a beat that holds the end of a shifted packet and the start of a
skipped one.

When payload arrives back to back and the tester keeps the idle-beat rule of
section 8.5, a payload beat leaves ``pkt_out`` at most D_IO cycles after it
entered at ``pkt_in``:

  D_IO = D_0 + ceil(P / W) + T_W

P is the widest packet of the frames in flight, so a beat that follows a
frame of a wider bank waits for that bank's packets. After a frame record
with ADOPT set, beats can leave up to two cycles later than D_IO until the
input next idles or the framer next hunts (section 6.4). Each record frame
that is sent while a mirrored frame waits adds 96 / W cycles to D_IO in the
same way. The table gives D_0 and the bound at P_MAX, which holds for every
mix of banks.

.. list-table::
   :header-rows: 1

   * - Build
     - D_0 (cycles)
     - D_IO at P_MAX (cycles)
   * - Large
     - 27
     - 195
   * - Small
     - 31
     - 199

The T_W term is the lag that a capture window leaves until the input idles.
With no further input and the idle-beat rule kept, every beat already
received is sent within 512 cycles, plus 96 / W cycles for each record frame
owed (section 10.3).

10.2 Status header
------------------

The status header takes the place of the ingress header. Its fields are
listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:30
     - RSVD
     - Zero
   * - 29
     - RF
     - This is a record frame, so the CRC follows the header directly
   * - 28
     - CUT
     - The pins were given up (section 6.7). With CRCE set the record's frame
       was cut, with CRCE clear the record belongs to no frame
   * - 27
     - PROV
     - This frame is provisional, zero in a record frame
   * - 26:25
     - CAP
     - Capture outcome of the record's frame: 0 not a LAST frame, 1 captured,
       2 suppressed, 3 captured with timeout
   * - 24:21
     - MISS
     - Frames missing before the record's frame, 15 for 15 or more or unknown
   * - 20
     - ADOPT
     - The record's frame was adopted (transport error, payload not delivered)
   * - 19
     - CMPF
     - A compare fail was committed in the record's frame
   * - 18
     - OVR
     - A shift overrun occurred in the record's frame
   * - 17
     - CRCE
     - The record's frame failed its CRC
   * - 16
     - RV
     - Bits 28 and 26:8 hold a record, always set in a record frame
   * - 15:8
     - RSEQ
     - SEQ of the record's frame
   * - 7:0
     - SEQ
     - SEQ of this frame, zero in a record frame

10.3 Records
------------

Every frame record becomes final in the order of the frames. A record of a
LAST frame is final once the capture outcome is known, at most T_W cycles
after the frame's verdict. Other records are final at the verdict. Each
status header carries the oldest final record not yet sent, so every record
appears in exactly one header. A transport error is reported exactly once,
as CRCE, ADOPT, CUT or a missing count, and a missing frame is counted only in the
record of the frame that follows the gap. When a record becomes final while 16
final records wait and no status header is sent in that cycle, the new record
is dropped and STATUS.REC_OVF is set. A record that becomes final in the cycle
a status header takes the oldest one is always kept. The last record sent is also
kept in LAST_RECORD.

Every status header takes one record, so the record queue keeps its depth
only while every record has a status header that stands for it. A mirrored
frame's header stands for its own record. The header of a failed
provisional frame that is not cut has no record of its own and can stand for
one ADOPT record (section 6.4). The other records have no status header and
owe a record frame. These are:

* every CUT record with CRCE clear (section 6.7),
* every ADOPT record other than the first one made after a provisional
  frame that is not cut fails its CRC and before the framer next accepts a
  frame that is delivered.

The egress owes one record frame for every such record that enters the
record queue, and none for one that is dropped. While a record frame is
owed, the egress starts one in the first cycle in which no egress frame is
in progress, ahead of any mirrored frame that waits, so record frames that
are owed together leave back to back. The status header of a record frame
carries the oldest final record not yet sent, as every status header does,
so the record order is kept.

The egress owes at most as many record frames as records wait in the
queue, that is at most 16, so a record frame is never sent without a
record. When the status header of a mirrored frame takes a record while as
many record frames are owed as records wait, one record frame fewer is
owed.

Let t be the cycle in which a record that owes a record frame enters the
record queue. The first beat of the record frame that it makes owed leaves
``pkt_out`` in cycle t + 3, or in the cycle after the last beat of the
egress frame then being sent when that frame is still on ``pkt_out`` in
cycle t + 2. Every record frame owed before it adds 96 / W cycles. The status
header follows 32 / W cycles after the first beat.

11 Resets
=========

Each reset input drives one release synchronizer of two flops, clocked by
the clock of its domain (``rst_n`` by ``clk``, ``trst_n`` by ``tck``). Every
other flop of the domain is reset by the synchronizer output. The assertion is
asynchronous, so the whole domain is in reset from the moment the input falls,
with or without a running clock. The release is synchronous, so the domain
leaves reset on a clock edge.

Edges are counted from the release. Edge 1 is the first rising edge of the
domain clock at which the reset input is sampled high, that is the input rises
at least a setup time before it. The synchronizer output rises after edge 2.
Inputs sampled at edges 1 and 2 are ignored as in reset, and edge 3 is the
first edge at which the domain takes any input. The release latency is
therefore two clock cycles in each domain. A release that falls inside the
setup window of an edge can take one cycle more.

``rst_n`` resets the whole ``clk`` domain at once. The framer returns to
HUNT, ``pkt_out_valid`` falls in the same cycle, every ``core_req`` output
falls, every ``mem_req`` becomes all zeros (``hold`` and ``intact``
included), registers return to their reset values, fail counts and logs
clear, every repair register clears and both banks become invalid. A BIST
run stops, and a transparent test leaves its memory with contents that are
not guaranteed (section 18.8.8). ``trst_n`` resets only the TAP. Section
14.8 gives the effect of each reset on the TAP and its mailboxes.

Each reset alone leaves the other domain running. ``rst_n`` alone leaves
the TAP in its state, and the TAP sees the reset through the status of its
mailboxes. ``trst_n`` alone has no effect on any operation of the ``clk``
domain, so scan traffic, the in-system source, a BIST run of either mode and
a fuse operation go on. An operation that the TAP had passed to the ``clk``
side before the reset completes there.

No port accepts a transfer while the logic behind it is in reset, which
includes edges 1 and 2. The table gives what each port does from the
assertion through edge 2, and the first transfer that it accepts.

.. list-table::
   :header-rows: 1

   * - Port
     - In reset and at edges 1 and 2 (``clk`` or ``tck``)
     - First accepted transfer
   * - Packet bus input
     - Beats are dropped.
     - The beat sampled at ``clk`` edge 3. It may be a sync word.
   * - Packet bus output
     - ``pkt_out_valid`` is low.
     - Not before a frame has been received after edge 3, or a record
       frame is owed for pins given up after edge 3 (section 10.3).
   * - APB4
     - ``PREADY`` and ``PSLVERR`` are low. A transfer in its access phase is
       held.
     - The access phase present at ``clk`` edge 3, served exactly as an
       access phase that starts at edge 3. A transfer whose setup phase is
       sampled at edge 1 or 2 is therefore completed normally.
   * - AXI4 read manager
     - ``ARVALID`` and ``RREADY`` are low.
     - None before the in-system source is started by a register write
       (section 16.1).
   * - TAP
     - The TAP is in Test-Logic-Reset and ``tdo_en`` is low. TMS is ignored.
     - TMS sampled at ``tck`` edge 3 is the first to move the TAP out of
       Test-Logic-Reset. A host that drives TMS low from the release reaches
       Run-Test/Idle at edge 3, not at edge 1.
   * - Core, memory and eFuse ports
     - Every request is inactive. ``mem_req`` is all zeros, so ``hold`` and
       ``intact`` are low.
     - The power-up load of the fuse controller starts at ``clk`` edge 3.
       No ``hold`` rises before it has ended.
   * - ``irq``
     - Low.
     - Not before an interrupt status bit is set after edge 3.

An APB4 transfer started in the first cycle after ``rst_n`` rises is
therefore held for up to two more cycles and then completed normally, with
neither loss nor PSLVERR. Packet bus beats presented in those two cycles are
dropped, as in reset, so the tester must not start a frame before edge 3.

12 Concurrent Access
====================

The table gives the outcome wherever two requests meet on one register or
resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Bank write or commit while the bank is in use
     - Refused with PSLVERR, no effect
   * - Bank write or commit while a frame that names the bank is held by the
       second tracker (section 6.4)
     - Refused with PSLVERR, no effect, because the bank is in use until the
       provisional verdict
   * - Bank write in the cycle a header naming the bank is accepted
     - Refused with PSLVERR, the header is accepted
   * - CHAIN_LEN write while either bank is in use
     - Refused with PSLVERR, no effect
   * - NODE_CTRL.CLEAR in the cycle of a commit
     - Clear wins, the commit's results are lost
   * - NODE_CTRL.CLEAR while a frame's compare results wait for its verdict
     - The results are discarded and do not set the frame's CMPF
   * - COUNTER clear in the cycle a counter increments
     - Clear wins
   * - Write-one-to-clear of IRQ_STATUS in the cycle the bit is set again
     - The bit stays set
   * - TAP mailbox write and APB write to one register
     - Served one at a time, each atomic, either may land last
   * - Source CTRL.ABORT while the framer feeds fill beats after the pins
       were given up
     - The run ends as section 16.6 says, and the pins stay unseen until the
       framer holds no pin state (section 16.5)
   * - Pin beat inside a frame in the cycle the pin wait count reaches its
       limit
     - The count restarts and the pins are not given up in that cycle
   * - Fuse LOAD while any BIST group runs a transparent test
     - Refused with PSLVERR and counted in LOAD_REFUSED (section 19.5)
   * - Transparent START while a fuse load runs or the group's chain holds
       a record
     - Refused with PSLVERR, no effect (section 18.9)
   * - Fuse LOAD and transparent START from the APB4 port and the TAP at
       once
     - Served one at a time, and the later one is refused

13 Registers
============

13.1 Access rules
-----------------

Registers are 32 bits wide and word aligned. ``PADDR[1:0]`` must be zero.
Byte strobes apply to writes of read-write registers. A transfer to an
unmapped address, a write to a read-only register, a misaligned address or a
refused write completes with PSLVERR and has no effect. The windows of BIST
groups that the build does not have are unmapped. Reads of write-only
registers return zero. Bits outside a register's fields read as zero and
ignore writes. ``PREADY`` can stay low for up to 64 cycles. The table gives the address windows.

.. list-table::
   :header-rows: 1

   * - Base
     - Window
   * - 0x00000
     - Global registers
   * - 0x01000
     - Slot map banks
   * - 0x10000 + 0x1000 x n
     - Node n
   * - 0x40000 + 0x1000 x g
     - BIST group g (section 18.9)
   * - 0x60000
     - Fuse controller (section 19.5)
   * - 0x70000
     - In-system source (section 16)

13.2 Global registers
---------------------

The global registers are listed below. Counters are 32 bits and wrap.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5357_0100
   * - 0x004
     - BUILD
     - RO
     - [7:0] W, [15:8] nodes, [23:16] C_MAX, [31:24] BIST groups
   * - 0x008
     - CTRL
     - RW
     - [0] CLR_COUNTERS (self-clearing, reads zero)
   * - 0x00C
     - STATUS
     - RO
     - [0] LOCKED, [1] PROV, [2] PATTERN_OPEN, [3] CAPTURE, [4] REC_OVF
       (sticky, cleared by CLR_COUNTERS), [5] HUNT_EXPIRED
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [0] CRC_ERR, [1] LOCK_LOST, [2] OVERRUN, [3] TIMEOUT, [4] SUPPRESSED,
       [5] BANK_DONE (set when a validation ends, with VALID or with ERR),
       [6] REC_OVF, [7] ADOPTED, [8] MISSING
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS, reset 0
   * - 0x020
     - SEQ_WINDOW
     - RW
     - [7:0], reset 8
   * - 0x024
     - HUNT_LIMIT
     - RW
     - [23:0] cycles, reset 65,536
   * - 0x028
     - LAST_RECORD
     - RO
     - Bits 28 and 26:8 of the last status header sent with a record, in
       the same positions, so [16] (RV) is set once a record has been sent
   * - 0x040
     - FRAMES_OK
     - RO
     - Frames with a record and a passing CRC, adopted frames included
   * - 0x044
     - FRAMES_CRC_ERR
     - RO
     - Frames with CRCE
   * - 0x048
     - FRAMES_MISSING
     - RO
     - Sum of the missing counts of frames with a record, an unknown count
       adds one
   * - 0x04C
     - LOCK_LOSS
     - RO
     - Failures at a LOCKED boundary (transitions from LOCKED to HUNT)
   * - 0x050
     - CAPTURES
     - RO
     - Patterns captured, with or without timeout
   * - 0x054
     - SUPPRESSED
     - RO
     - Captures suppressed
   * - 0x058
     - OVERRUNS
     - RO
     - Frames with OVR
   * - 0x05C
     - TIMEOUTS
     - RO
     - Capture windows with a timeout
   * - 0x060
     - ADOPTED
     - RO
     - Frames with ADOPT
   * - 0x064
     - ABANDONED
     - RO
     - Patterns closed without a LAST frame
   * - 0x068
     - HDR_REJECT
     - RO
     - Candidates at a LOCKED boundary whose sync word matched and whose
       header check failed

13.3 Slot map bank registers
----------------------------

Bank b has its registers at 0x01000 + 0x400 x b. BANK_CTRL and BANK_STATUS
are shared by both banks. The table lists the registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000 + 0x400b
     - BANK_P
     - RW
     - [12:0] packet width P
   * - 0x004 + 0x400b
     - BANK_L
     - RW
     - [15:0] pattern length L
   * - 0x008 + 0x400b
     - BANK_LIMIT
     - RW
     - [11:0] frame packet limit
   * - 0x100 + 0x400b + 4n
     - NODE_MAP
     - RW
     - [12:0] OFFSET, [22:16] chain count n, [23] COMPRESS, [27:24] M
       (channel count m), [29:28] Q (q = 2^Q), [30] COMPARE, [31] ENABLE
   * - 0x200 + 0x400b + 8n
     - XMASK_LO
     - RW
     - X-mask of chains 31 to 0 of node n, held in node n
   * - 0x204 + 0x400b + 8n
     - XMASK_HI
     - RW
     - X-mask of chains 63 to 32 of node n, held in node n. The small build
       stores no bits and reads zero, but a write follows the bank rules.
   * - 0x800
     - BANK_CTRL
     - WO
     - [0] COMMIT0, [1] COMMIT1 (write one to commit)
   * - 0x804
     - BANK_STATUS
     - RO
     - [0] VALID0, [1] VALID1, [2] BUSY0, [3] BUSY1, [4] IN_USE0, [5] IN_USE1,
       [11:8] ERR0, [15:12] ERR1, [21:16] ERR_NODE0, [29:24] ERR_NODE1

All bank registers reset to zero. A read of XMASK_LO or XMASK_HI is answered
by node n and takes as long as a read of a node register. A write to either
is decided with the other bank registers under the rules of section 5.3.

13.4 Node registers
-------------------

Node n has its registers at 0x10000 + 0x1000 x n. The table lists the
registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - NODE_STATUS
     - RO
     - [0] UNLOAD_VALID, [1] TIMEOUT (sticky), [2] LOG_FULL, [13:8] LOG_COUNT
   * - 0x004
     - NODE_CTRL
     - WO
     - [0] CLEAR, [1] CLEAR_TIMEOUT
   * - 0x100 + 4c
     - CHAIN_LEN
     - RW
     - [15:0] length l_c of chain c, reset 0
   * - 0x400 + 4c
     - FAIL_COUNT
     - RO
     - [7:0] fail count of chain c
   * - 0x500 + 4j
     - OUT_FAIL_COUNT
     - RO
     - [7:0] fail count of output j, j < CH_MAX
   * - 0x800 + 16e
     - LOG_INFO
     - RO
     - Entry e: [15:0] shift index, [31:16] pattern number
   * - 0x804 + 16e
     - LOG_FAIL_LO
     - RO
     - Entry e: fail vector bits 31 to 0 (chains, or outputs with OUTPUTS set)
   * - 0x808 + 16e
     - LOG_FAIL_HI
     - RO
     - Entry e: fail vector bits 63 to 32 of chains (zero in the small build
       and with OUTPUTS set)
   * - 0x80C + 16e
     - LOG_KIND
     - RO
     - Entry e: [0] OUTPUTS, set when the fail vector holds outputs

Log entries at or beyond LOG_COUNT read as zero.

14 TAP and Configuration Network
================================

The TAP is an IEEE 1149.1 test access port in the ``tck`` domain. Its CONFIG
instruction selects a network of segment-insertion bits (SIBs), one for the
global block, one for each scan node and one for each BIST group. Behind every
SIB is a mailbox segment that holds one configuration bus operation. Operations
cross to the ``clk`` domain by a four-phase handshake and are performed on the
configuration bus as the second requester of the register block. The result
and a CRC-8 of the applied address and data are returned to the mailbox, where
the next Capture-DR loads them.

The TAP has no boundary-scan register and no EXTEST. The state machine has the
16 standard states. ``trst_n`` resets it asynchronously to Test-Logic-Reset,
and five rising edges of ``tck`` with ``tms`` high reach the same state. TDI
and TMS are sampled on the rising edge of ``tck``, and ``tdo`` and ``tdo_en``
change on the falling edge. ``tdo_en`` is high only in Shift-IR and Shift-DR.
In every register the bit next to TDO is bit 0 and is shifted out first.

14.1 Instructions
-----------------

The instruction register is 4 bits long. The table gives the instructions.
Every code not listed selects BYPASS. Test-Logic-Reset selects IDCODE.

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
     - Length (bits)
   * - 0001
     - IDCODE
     - Device identification
     - 32
   * - 1000
     - CONFIG
     - SIB network
     - See 14.3
   * - 1111
     - BYPASS
     - Bypass, captures 0
     - 1

Capture-IR loads the value below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Value
   * - 1:0
     - 01
   * - 2
     - ``clk`` domain in reset (RESET, see 14.7)
   * - 3
     - At least one mailbox busy

14.2 IDCODE
-----------

The IDCODE register captures ``CFG.idcode``. The values of the two builds are
given below.

.. list-table::
   :header-rows: 1

   * - Build
     - IDCODE
   * - Large
     - 0x1535_0001
   * - Small
     - 0x1535_1001

14.3 SIB Network
----------------

The network is a chain of M = 1 + nodes + BIST groups SIBs (57 in the large
build, 9 in the small build). SIB 0 belongs to the global block and is next to
TDO. SIBs 1 to N belong to nodes 0 to N - 1, and the BIST group SIBs follow in
ascending order towards TDI. A closed SIB is one bit. An open SIB is its own
bit followed, on the TDI side, by its mailbox segment. Capture-DR loads each
SIB bit with its current state, and Update-DR opens or closes it. A SIB bit of 1
opens the SIB and 0 closes it. The new path
length applies from the next Capture-DR. Test-Logic-Reset closes every SIB.

The path length is M plus the length of every open segment. The table gives
the segment lengths.

.. list-table::
   :header-rows: 1

   * - SIB
     - Mailbox
     - Address field A (bits)
     - Segment length without the SIB bit
   * - 0
     - Global
     - 20
     - 54
   * - 1 + n
     - Node n
     - 12
     - 46
   * - 1 + N + g
     - BIST group g
     - 12
     - 46

14.4 Mailbox Segment
--------------------

Bit positions are counted within the segment from the end next to the SIB bit
(the TDO side). The same positions are written by Shift-DR and loaded by
Capture-DR, with the meanings given below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 0
     - GO, start an operation
     - BUSY
   * - 1
     - WRITE (1) or read (0)
     - ERROR
   * - 2 to A + 1
     - Address field
     - Status field
   * - A + 2 to A + 33
     - Write data, bit 0 first
     - Result data, bit 0 first

The status field of the capture is listed below. Its unlisted bits are zero.

.. list-table::
   :header-rows: 1

   * - Status bit
     - Name
     - Meaning
   * - 7:0
     - CRC
     - CRC-8 of the applied address and data (14.6)
   * - 8
     - RESET
     - The ``clk`` domain is in reset now
   * - 9
     - LOST
     - The operation met a ``rst_n`` assertion (14.8)

While BUSY is set, ERROR, CRC, LOST and the result data capture as zero. RESET
always shows the present state. After a completed write the result data is the
data written, and after a read it is the data read. ERROR is set when the
register block answers with an error and when the operation was lost.

The address field gives the bus address as shown below.

.. list-table::
   :header-rows: 1

   * - Mailbox
     - Bus address
   * - Global
     - The 20-bit address field
   * - Node n
     - 0x10000 + 0x1000 x n + address field
   * - BIST group g
     - 0x40000 + 0x1000 x g + address field

14.5 Operations
---------------

On Update-DR with CONFIG selected, every SIB that was open during the scan and
has GO set in its segment starts an operation, unless its mailbox is busy. The
mailbox then holds WRITE, the address and the data, and BUSY is set. GO shifted
into a busy mailbox is ignored, and the operation in progress is not changed.
GO clear leaves the mailbox and its last result unchanged, so a host can poll
by shifting zeros. Closing a SIB does not cancel its operation.

Pending operations are performed one at a time, lowest SIB first. Each crosses
to ``clk`` by a four-phase handshake and is issued on the configuration bus as
a full-word access (byte strobes 0xF on writes). The result, the ERROR bit and
the CRC return to the mailbox, and BUSY clears. Operations continue only while
``tck`` runs, so the host must keep clocking in Run-Test/Idle or in a scan
until its mailboxes are done.

The register block serves the APB port and the TAP one transaction at a time,
round robin, and each transaction is atomic. When an APB write and a TAP write
meet on one register, both take effect in turn and either may land last. A
TAP read returns the register either before or after a competing APB write,
never a mixture.

14.6 Readback CRC
-----------------

The CRC field covers the 20-bit bus address that was applied followed by the
32-bit data of the result, 52 bits in all. The CRC uses the polynomial
x^8 + x^2 + x + 1 (0x07) with initial value 0xFF and no final XOR. Bits enter
in the order address bit 0 to 19, then data bit 0 to 31, each into the most
significant end of the register (``fb = crc[7] ^ d; crc = (crc << 1) ^ (fb ?
0x07 : 0)``). CRC bit 0 is the lowest bit of the status field. For example, a
write of 0x1234_5678 to node 0 offset 0x004 (address 0x10004) returns CRC 0x2A.

14.7 Run-Test/Idle Cycles
-------------------------

An operation takes up to B + 5 ``clk`` cycles and 4 ``tck`` cycles from the
request to its result, and another 4 ``clk`` and 4 ``tck`` cycles before the
next request can start. B is the bus latency, counted from the ``clk`` edge
that raises ``cfg_req.valid`` to the edge that samples ``cfg_rsp.ready``. With
k open mailboxes that were given GO in one Update-DR, every result is in place
for a Capture-DR when the TAP has spent at least the number of rising ``tck``
edges below in Run-Test/Idle between Update-DR and Select-DR-Scan.

  n = k x (8 + ceil((B + 9) x f_TCK / f_clk))

The table gives the cycles per mailbox at TCK 20 MHz and ``clk`` 80 MHz.

.. list-table::
   :header-rows: 1

   * - Bus latency B (clk cycles)
     - Run-Test/Idle cycles per mailbox
   * - 4
     - 12
   * - 8
     - 13
   * - 16
     - 15
   * - 25
     - 17
   * - 64
     - 27

A capture taken earlier shows BUSY for every mailbox not yet done. A host that
does not know B polls BUSY instead.

14.8 Resets
-----------

Each domain has its own reset. The table gives the effect of each reset,
including a reset that arrives during a handshake.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``trst_n`` asserted, or Test-Logic-Reset reached by TMS
     - IDCODE selected, every SIB closed, every mailbox cleared (not busy, no
       result). An operation whose request the ``clk`` side has taken is
       completed on the bus and its result is dropped. No request is taken
       after the reset, or after the first rising edge of ``tck`` in
       Test-Logic-Reset reached by TMS.
   * - ``rst_n`` asserted
     - The configuration bus request is withdrawn. The operation in progress
       ends with ERROR and LOST set and BUSY clear. Whether a write took
       effect before the reset is not defined, but the operation is never
       performed after the release. Pending operations stay BUSY, with RESET
       set while the ``clk`` domain is in reset, and are performed after the
       release, lowest SIB first, each with its own result and CRC.
   * - Both asserted
     - Both of the above. No operation survives.

The TAP sees every ``rst_n`` assertion, however short, and ends the
operation in progress as lost within 4 ``tck`` cycles of ``rst_n`` falling.
An operation that the TAP starts in those cycles, before it has seen the
reset, counts as in progress. An operation whose result had already been
returned to the TAP when ``rst_n`` fell can complete normally instead.

While the ``clk`` domain is in reset no operation is issued on the bus, and
while the TAP is in Test-Logic-Reset the ``clk`` side accepts no request. No
handshake waits for a domain that is in reset. RESET appears in the capture
within 4 ``tck`` cycles of ``rst_n`` falling and clears within 4 ``tck``
cycles of the ``clk`` domain leaving reset (``clk`` edge 2 of section 11).

After a release the ``clk`` side takes no request until the TAP has
answered that reset. The first operation after a release reaches the
configuration bus at most 10 ``clk`` cycles after the later of two times,
12 ``tck`` cycles after ``rst_n`` falls and 8 ``tck`` cycles after the
``clk`` domain leaves reset. The Run-Test/Idle cycles of section 14.7 apply
to normal operation only.

The TAP side leaves reset through its release synchronizer, so TMS is
ignored at the first two rising edges of ``tck`` after ``trst_n`` rises and
the TAP stays in Test-Logic-Reset for them (section 11). An operation started
by an Update-DR in the first ``tck`` cycle after the ``clk`` domain leaves
reset is performed normally.

16 In-System Source
===================

The in-system source (``sw_axi_src``) reads pattern frames from system memory
through an AXI4 read manager port and feeds them to the framer input in place
of the tester pins. Every frame is checked before any of its beats leaves the
source, and a frame that fails is read again. Frames therefore reach the
framer complete, in memory order and with a correct CRC, or the run stops.

At the top level the source takes the configuration bus window at 0x70000 and
drives the AXI4 read manager port (section 3.6).

16.1 Operation
--------------

Software writes the byte address of the first frame to BASE_ADDR, the number
of frames to FRAME_COUNT and the refetch limit to RETRY_LIMIT, and then sets
CTRL.START. The source reads the frames one after the other, checks each one
and presents its beats on ``out_valid`` and ``out_data``. The run ends when
the last frame's last beat has been presented. STATUS.DONE is then set,
IRQ_STATUS.DONE is raised, and the framer input returns to the pins.

Frames lie back to back in memory in the frame format of section 4. The
length of a frame follows from its header and from the packet width P of the
bank that its BANK bit names, taken from the slot map bank inputs when the
header arrives. A frame of W-bit beats takes

  B = 96 / W + ceil(COUNT x P / W)

beats and ceil(B x W / 32) 32-bit words of memory. Stream bit i of a frame is
bit (i mod 32) of word floor(i / 32), and each frame starts on a word
boundary. In the small build a frame whose length is not a whole number of
words is followed by padding up to the next word, which the source skips. The
next frame starts at the following word.

16.2 Frame buffer
-----------------

The buffer holds two banks of 1,024 words, each a single-port RAM behind the
RAM wrapper. One bank fills from memory while the other drains to the framer
input, so a frame is read while the previous one is sent. A bank holds
exactly one frame, which starts at its word 0. A frame longer than 1,024 words
fails its check (section 16.3).

A frame is sent at one beat per cycle while ``hold`` is low, and its words
are requested back to back, so a bank also fills at one word per cycle when
memory answers without gaps. A frame is requested only once the frame before
it has been checked, and the rest of a frame only once its header has been
checked, because neither address is known earlier. A frame that has been
checked before the last beat of the frame ahead of it follows that beat in the
next cycle, with no idle cycle between them. Otherwise the output idles until
the frame has been checked.

In the small build a bank fills four times faster than it is sent, so frames
follow each other without idle cycles. In the large build both rates are one
word per cycle, so the output idles between frames for about the time to read
and check a header and to make up any difference in length between a frame
and the one ahead of it. The unit testbench measured 0 idle cycles between
frames in the small build and 211 in 9 gaps (0 to 93) in the large build,
with a memory latency of 2 cycles and frames of 40 to 80 packets (``make
test``, ``src_small`` and ``src_large``, line SOURCE_FRAME_GAP).

16.3 Checking and refetch
-------------------------

Each frame is checked as its words arrive. A frame passes when all of the
following hold:

* every read beat of the frame answered OKAY,
* the first word equals the sync word 0x1ACF_FC1D,
* HCRC matches header bits 31:8 (section 4.2),
* the CRC-32C over header, payload and padding matches the CRC field
  (section 4.3).

A frame that passes is marked full in its bank and waits to be sent. A frame
that fails is read again from its first word into the same bank. The number
of refetches of one frame is limited by RETRY_LIMIT, and the count starts
again at zero for every frame. When a frame fails once more after RETRY_LIMIT
refetches, the source reads no further frames. Frames checked before the
failing one are still sent, and the run then ends with STATUS.ERROR and
IRQ_STATUS.ERROR set. ERR_CODE is 2 when the last failed read had an error
response, 3 when its header gave a frame longer than a bank or a bank that is
not valid, and 1 otherwise. ERR_ADDR holds the failing frame's address.

The header is checked before the rest of the frame is requested. A frame
whose header fails is refetched without reading its payload. A header that
passes HCRC but gives a frame longer than a bank, or names a bank whose
``valid`` input is low, fails the check in the same way, because a corrupted
header can pass HCRC. Every failed check is therefore refetched, up to
RETRY_LIMIT times.

16.4 AXI4 reads
---------------

Reads use one ID (0) and INCR bursts of 32-bit beats (ARSIZE 2). A burst
carries at most 16 beats and never crosses a 4 KB boundary. Each frame is read
in two steps. The first step reads the three words that every frame has (sync,
header and the next word). Once the header has been checked and the length
computed, the rest of the frame is read in as many bursts as needed, with up
to four bursts outstanding. No word beyond the end of a frame is read.

Read requests are issued only for words that have a place in a bank that is
not full, so ``RREADY`` is held high whenever a burst is outstanding and read
data is never stalled. ``ARVALID`` does not wait for ``ARREADY``, and the
address channel stays stable until it is accepted. A burst that was issued is
always completed. When a frame fails with an error response, requests for its
remaining words are withdrawn before issue, beats already requested are taken
and dropped, and the refetch starts once no burst is outstanding.

The source expects beats in request order and the last beat of each burst
marked by ``RLAST``. A response of SLVERR or DECERR on any beat fails the
frame.

16.5 Output and input selection
-------------------------------

The framer input mux follows ``active``. The source raises ``active`` only in
a cycle in which ``pins_idle`` is high, a run is busy and a checked frame is
waiting. It keeps ``active`` high for the rest of the run, including the gaps
between its frames, and lowers it only when the run ends, after the last beat
of a frame. The mux therefore switches only between the source's frames and
only while the framer holds no pin frame.

``out_valid`` is high only while ``active`` is high. While ``hold`` is high
the source presents no beat in the following cycle. The beat is kept and
presented once ``hold`` is low again, so ``hold`` never removes or reorders
beats.

At the top level ``hold`` is the capture window (STATUS.CAPTURE), and
``pins_idle`` is the framer's ``idle`` output. It is high in a cycle only
when no pin frame is in progress anywhere in the framer, that is when all of
the following hold:

* the framer takes no pin beat in that cycle (``pkt_in_valid`` is low or the
  pins are given up), and it took none in the four cycles before it, so the framer's input register and header
  check pipeline are empty,
* no frame is open in the framer. None was delivered in LOCKED or
  provisional whose last beat has not left the framer, neither tracker is in
  the body of a frame, and no adoption is pending,
* no sync word is in progress. A sync word is in progress when the newest
  beats taken since the end of the last frame are the first 1 to 32/W - 1
  beats of the sync word, or the whole sync word followed by fewer than 32/W
  beats.

``active`` rises at the earliest in the cycle after such a cycle, so a pin
frame that keeps arriving is never cut short by the source. While
``active`` is high the pins are not seen by the framer.

A run waits for the pins while it is busy, a checked frame waits to be sent,
``active`` is low and ``pins_idle`` is low. The source counts the waiting
cycles. The count restarts at zero in every cycle in which the run does not
wait, and in every cycle in which a pin beat arrives while the framer is
inside a frame (a frame tracked in LOCKED, a provisional or adopted frame,
or a frame of the second tracker, from its accepted header to its CRC
beat). Beats of a sync word or a header, and beats that form no frame, do
not restart it, so a pin input that keeps sending beats that never make a
frame is given up as well. In the cycle in which the count reaches the
larger of PIN_TIMEOUT and 8, the source gives up the pins. It pulses
``pins_cut`` for one cycle and sets STATUS.PIN_CUT. ``pins_off`` is high
from the cycle after the pulse until the run has ended and the framer holds
no pin state. While it is high, pin beats are not seen by the framer, as
while ``active`` is high, and the framer completes or breaks what it holds
with fill beats (section 6.7). ``active`` then rises as above, at most
F + 12 cycles after the pulse, where F is the number of fill beats that the
framer feeds. F is at most the number of beats that the open frame still
lacked, or 96 / W when no frame was in progress. A pin beat inside a frame
in the cycle in which the count would reach the limit restarts the count,
so the pins are not given up in that cycle. Once the pins are given up the run no longer
waits for them and the count stays at zero, so ``pins_cut`` pulses at most
once in a run. Giving up the pins is a transport error, reported once in
the egress records (section 10.3). It is not an error of the run, which
goes on and ends with DONE as usual. Where the framer held no pin state at
the pulse, STATUS.PIN_CUT is set and no record is made (section 6.7).

Sync and header beats do not restart the count, so a limit below the beats
of a sync word and header plus the header check (12 cycles on the 8-bit
bus) can give up a tester that sends frames back to back. The reset value
leaves ample room, and PIN_TIMEOUT should not be set below 32.

16.6 Abort and errors
---------------------

Writing CTRL.ABORT while a run is busy stops the run. The frame being sent is
finished, checked frames that have not started are dropped, outstanding bursts
are completed and their data is dropped. BUSY then falls, and STATUS.ABORTED
and IRQ_STATUS.ABORTED are set in the same cycle.

The table lists the run outcomes.

.. list-table::
   :header-rows: 1

   * - Outcome
     - STATUS
     - ERR_CODE
     - Interrupt
   * - Every frame sent
     - DONE
     - 0
     - DONE
   * - Check failed after RETRY_LIMIT refetches
     - ERROR
     - 1
     - ERROR
   * - Error response after RETRY_LIMIT refetches
     - ERROR
     - 2
     - ERROR
   * - Frame longer than a bank, or bank not valid, after RETRY_LIMIT
       refetches
     - ERROR
     - 3
     - ERROR
   * - Abort
     - ABORTED
     - 0
     - ABORTED

16.7 Reset
----------

``rst_n`` is also the reset of the AXI4 port, and the memory side must be
reset with it as AXI4 requires. An assertion clears every control register of
the source at once. ``ARVALID``, ``RREADY``, ``out_valid``, ``active``,
``pins_cut``, ``pins_off`` and ``irq`` are low while ``rst_n`` is low, so no transfer is accepted in reset and
no burst is left half taken on the source side. A frame being sent is cut
short. The framer sees this as any other incomplete frame. At the top
level ``rst_n`` reaches the source through the release synchronizer of the
``clk`` domain, and the register window takes its first access at ``clk``
edge 3 (section 11).

16.8 Ports
----------

The source takes ``CFG``, ``bank_t``, ``axi_req_t``, ``axi_rsp_t``,
``cfg_req_t`` and ``cfg_rsp_t`` as parameters. The table lists its ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, synchronized release
   * - ``axi_req``
     - out
     - ``sw_axi_req_t``
     - AXI4 read address channel and ``RREADY``
   * - ``axi_rsp``
     - in
     - ``sw_axi_rsp_t``
     - ``ARREADY`` and AXI4 read data channel
   * - ``bank[2]``
     - in
     - ``bank_t``
     - Slot map banks, ``valid`` and P (``plen``) are used
   * - ``hold``
     - in
     - 1
     - Capture window open, no beat in the next cycle
   * - ``pins_idle``
     - in
     - 1
     - No pin frame is in progress in the framer
   * - ``pin_beat``
     - in
     - 1
     - ``pkt_in_valid`` of the pins
   * - ``pins_framed``
     - in
     - 1
     - A beat taken now falls inside an accepted frame (section 16.5)
   * - ``pins_framed_late``
     - in
     - 2
     - At a header's accept, the age in cycles of the newest beat already
       taken behind the header, at most 3, zero for none. The count is pulled back to
       that age, because the header check ends four cycles after the
       header's last beat
   * - ``pins_held``
     - in
     - 1
     - The framer holds pin state (section 6.7), from registers only
   * - ``pins_cut``
     - out
     - 1
     - The pins are given up, one-cycle pulse (section 16.5)
   * - ``pins_off``
     - out
     - 1
     - The pins are not seen by the framer, from the cycle after
       ``pins_cut`` until the run has ended and the framer holds no pin
       state
   * - ``active``
     - out
     - 1
     - The framer input is taken from the source
   * - ``out_valid``
     - out
     - 1
     - A beat is presented
   * - ``out_data``
     - out
     - W
     - Beat, bit 0 first in stream order
   * - ``cfg_req``
     - in
     - ``sw_cfg_req_t``
     - Configuration bus request
   * - ``cfg_rsp``
     - out
     - ``sw_cfg_rsp_t``
     - Configuration bus answer
   * - ``irq``
     - out
     - 1
     - Interrupt, high from the cycle after an enabled IRQ_STATUS bit is set

16.9 Registers
--------------

The source answers in the window at 0x70000 under the access rules of section
13.1. Each access is answered with one cycle of ``ready`` two cycles after the
request. A write of BASE_ADDR, FRAME_COUNT, RETRY_LIMIT or PIN_TIMEOUT
while BUSY is refused, as is a write of CTRL with START set while BUSY or
while FRAME_COUNT is zero. A refused CTRL write has no effect, including its
ABORT bit. START clears DONE, ERROR, ABORTED, PIN_CUT, ERR_CODE, ERR_ADDR and
the counters. The table lists the registers. All reset to zero except
RETRY_LIMIT and PIN_TIMEOUT.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - CTRL
     - WO
     - [0] START, [1] ABORT (write one)
   * - 0x004
     - STATUS
     - RO
     - [0] BUSY, [1] ACTIVE, [2] DONE, [3] ERROR, [4] ABORTED,
       [5] PIN_CUT, [10:8] ERR_CODE
   * - 0x008
     - IRQ_STATUS
     - W1C
     - [0] DONE, [1] ERROR, [2] ABORTED
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS
   * - 0x010
     - BASE_ADDR
     - RW
     - [31:2] word address of the first frame, [1:0] read zero
   * - 0x014
     - FRAME_COUNT
     - RW
     - [15:0] frames in the run
   * - 0x018
     - RETRY_LIMIT
     - RW
     - [3:0] refetches allowed per frame, reset 3
   * - 0x01C
     - ERR_ADDR
     - RO
     - Byte address of the frame that stopped the run
   * - 0x020
     - FRAMES_SENT
     - RO
     - [15:0] frames sent in the run
   * - 0x024
     - REFETCHES
     - RO
     - Refetches in the run
   * - 0x028
     - CHECK_ERRORS
     - RO
     - Failed reads of a frame without an error response
   * - 0x02C
     - RESP_ERRORS
     - RO
     - Failed reads of a frame with an error response
   * - 0x030
     - PIN_TIMEOUT
     - RW
     - [15:0] waiting cycles without a pin beat before the pins are given
       up, reset 1,024 (section 16.5)

The counters are 32 bits and wrap. A failed read is counted once however
many of its beats were bad, and the final failure of a run is counted as
well.

The source keeps its own IRQ_STATUS and IRQ_ENABLE. The top-level ``irq`` is
high while an enabled bit is set in the global IRQ_STATUS, the source's
IRQ_STATUS, the IRQ_STATUS of any BIST group or the fuse controller's
IRQ_STATUS.

17 Redundancy Analysis
======================

Each BIST group has one redundancy analysis unit, ``sw_bira``. It watches the
fails of the main test of one memory, decides whether the spares that are
still available can cover them, and returns the spares to enable with their
addresses. A memory has two spare rows and two spare column groups. A spare
row replaces one row address in every column group, and a spare column group
replaces one column group in every row.

The unit takes one fail per cycle without a stall. Must-repair analysis and
the fail store are updated on every fail. When the main test ends, the unit
tries every choice of spare rows among the stored rows in a fixed order, one
choice per cycle, and stops at the first choice whose remaining fails fit in
the spare column groups. The analysis is exhaustive, so every map that the
available spares can repair is reported repaired.

17.1 Ports
----------

The unit runs on ``clk`` and resets with ``rst_n``. ``repair_t`` is a type
parameter with the fields of ``sw_repair_t`` (``row_en``, ``row_addr``,
``col_en``, ``col_addr``, one entry per spare).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Description
   * - ``clk``
     - in
     - 1
     - Main clock
   * - ``rst_n``
     - in
     - 1
     - Active-low asynchronous reset
   * - ``start``
     - in
     - 1
     - New memory under test. Clears the fail store and the result, and
       samples ``rows``, ``cols``, ``row_avail``, ``col_avail`` and ``applied``
   * - ``rows``
     - in
     - 10
     - Row count of the memory, 1 to 512
   * - ``cols``
     - in
     - 4
     - Column group count of the memory, 1 to 8
   * - ``row_avail``
     - in
     - 2
     - Spare rows that are neither enabled nor failed in the spare test
   * - ``col_avail``
     - in
     - 2
     - Spare column groups that are neither enabled nor failed in the spare
       test
   * - ``applied``
     - in
     - ``repair_t``
     - Spares already enabled in the memory, with their addresses
   * - ``fail_valid``
     - in
     - 1
     - A fail is present on ``fail_row`` and ``fail_col``
   * - ``fail_row``
     - in
     - 9
     - Row address of the fail
   * - ``fail_col``
     - in
     - 3
     - Column group of the fail
   * - ``test_done``
     - in
     - 1
     - End of the main test. Starts the allocation
   * - ``busy``
     - out
     - 1
     - Allocation in progress
   * - ``done``
     - out
     - 1
     - One-cycle pulse when ``result`` and ``rec`` are valid
   * - ``result``
     - out
     - 2
     - Outcome of the analysis (section 17.6)
   * - ``rec``
     - out
     - ``repair_t``
     - Spares to enable, with their addresses (section 17.6)

17.2 Fail Input
---------------

A memory is analyzed in three steps. The BIST group controller asserts
``start`` for one cycle with the geometry, the available spares and the
current repair of the memory. It then runs the main test with the current
repairs applied and presents each failing read as one fail. Finally it asserts
``test_done`` for one cycle and waits for ``done``.

The fail input follows these rules:

- Up to one fail is accepted in every cycle, back to back, while ``busy`` is
  low.
- A fail is a row address and a column group. The same fail can be reported
  any number of times, in any order.
- ``test_done`` can be asserted in the same cycle as the last fail.
- ``start`` is never asserted in the same cycle as ``fail_valid`` or
  ``test_done``.
- ``row_avail`` and ``col_avail`` never name a spare that ``applied`` enables.

The values sampled with ``start`` hold until the next ``start``, so the inputs
may change after it. A fail outside the geometry (row not below ``rows`` or
column group not below ``cols``), or a fail presented while ``busy`` is high,
cannot be placed in the map. Either one makes the result of the memory
unrepairable. A ``test_done`` while ``busy`` is high is ignored.

17.3 Must-Repair Analysis
-------------------------

Let R be the number of available spare rows and C the number of available
spare column groups. A column group that fails in more than R distinct rows
cannot be covered by spare rows and must take a spare column group. The unit
counts the distinct stored rows of the group of every incoming fail and marks
the group must-repair on the fail that exceeds R. Later fails in a
must-repair group are not stored unless their row is already stored, because
every repair replaces that group.

Likewise a row that fails in more than C column groups must take a spare row.
The store keeps the full column group mask of each stored row, and the
allocation check of section 17.5 rejects every choice that leaves such a row
to the column spares. The row rule therefore needs no flag of its own.

17.4 Fail Store
---------------

The fail store holds up to six entries in flops. Each entry contains a row
address and an 8-bit mask of the column groups that failed in that row. A
fail is compared with every entry in the same cycle. A fail in a stored row
sets its group bit in the entry. A fail in a new row takes the next free
entry, unless its group is must-repair or the fail makes its group
must-repair.

The store is sized for R x (C + 1) entries of the available spares. In a
repairable map every stored row either takes a spare row or has all its
fails in spare column groups. At most R rows take spare rows. A new row is
stored through a group that is not must-repair, and such a group counts at
most R distinct rows, so each of the C spare column groups accounts for at
most R stored rows. A map that needs one more entry than R x (C + 1) is
therefore unrepairable, and the unit reports it so without allocation. With
no spare row available the capacity is zero, and every failing group becomes
must-repair on its first fail.

17.5 Allocation
---------------

The allocation visits the subsets of stored entries with at most two members,
one per cycle. The empty set comes first, then the six single entries, then
the fifteen pairs. Within one size the subsets go in ascending order of their
entry mask. A subset fits when all of the following hold:

- it has no more members than R, and every member is a stored entry
- no member is a row that cannot take an available spare row (section 17.8)
- the column groups left over, that is the must-repair groups and the group
  masks of the entries outside the subset, number no more than C
- none of the left-over groups is one that cannot take an available spare
  column group (section 17.8)

The first subset that fits gives the repair. The subset's rows go to the
available spare rows and the left-over groups to the available spare column
groups, each in ascending order, the lowest address to the lowest spare
index. When the subset size exceeds R, or the last subset has been checked,
the map is unrepairable.

17.6 Results and Records
------------------------

``result`` and ``rec`` are registered. They read zero after ``start`` and from
the cycle after ``test_done`` until ``done``, and then hold until the next
``start`` or ``test_done``. The table gives the result codes.

.. list-table::
   :header-rows: 1

   * - Code
     - Result
     - Records
   * - 0
     - No result
     - Zero
   * - 1
     - Clean, no fail was seen
     - Zero
   * - 2
     - Repaired
     - The spares to enable
   * - 3
     - Unrepairable with the available spares
     - Zero

With result 2 the records follow these rules:

- only available spares are enabled, and at least one spare is enabled
- an enabled spare row carries a row address that failed, and an enabled
  spare column group carries a column group that failed
- every address of a disabled spare is zero
- enabling the records on top of ``applied`` leaves no failing address

Each enabled spare becomes one record (memory index, spare element, address)
for the repair register chain, which loads enable and address in one write.

17.7 Timing
-----------

The allocation starts two cycles after ``test_done``, once the last fail has
reached the store, and checks one subset per cycle. ``done`` is asserted at
most 24 cycles after the cycle in which ``test_done`` is asserted, which is
two cycles plus the 22 subsets. A clean memory, an overflowed store and a fail
outside the geometry give ``done`` after three cycles. A fail presented while
``busy`` is high ends the allocation as unrepairable in the cycle it arrives.
``done`` then follows in the next cycle, or one cycle later when the fail
arrives in the first cycle of ``busy``. The coverage check of one subset is
the longest path of the unit.

17.8 Enabled and Failed Spares
------------------------------

A spare that failed the spare test is left out of ``row_avail`` or
``col_avail``. It is not enabled, so the main test never reads it, and it
adds no fails.

A spare that is already enabled is tested in the main test in place of the
address it holds. Its fails arrive at that address and are analyzed as any
other fails. The memory reads the highest-numbered enabled spare that holds an
address (Soapwort-PSN Architecture, section 5.1), so a new spare with a lower index
at the same address would stay hidden. The unit never assigns such a spare.
With two spares of each kind this happens only when spare 1 is enabled and
spare 0 is the only available one. The address of spare 1 can then be
covered only by a spare of the other kind. A new spare with a higher index
than the enabled one replaces it.

The analysis relies on these properties of the memory and the spare test:

- where an address is held by both a spare row and a spare column group, the
  cell at their crossing is read
- the spare test of a spare reads every cell of it, including its crossings
  with the spares of the other kind, so an available spare has no faulty cell

17.9 Verification
-----------------

The unit testbench ``tb_bira`` runs in the simulator and in Verilator. It has
its own cell model of a memory with faulty main cells, faulty spare rows,
faulty spare column groups, faulty crossings and enabled spares, and derives
the available spares and the failing addresses from it. Its reference search
tries every assignment of the available spare column groups and, for each,
every assignment of the available spare rows to the rows that still fail, and
decides coverage with the cell model alone.

The fault maps are drawn from these kinds: clean, sparse, clustered, full
rows, full column groups, exactly the spares, the spares plus one line or
cell, failing spares, enabled spares with and without faults, spares hidden
by an enabled spare of higher index, a full fail store, a store one entry
over, diagonals, dense maps and maps without spares of one kind. The fails
are presented in several March-like passes or shuffled with repeats, at full
rate or with gaps. Each map is checked against the rules of sections 17.2 to
17.7.

The repair rate is the share of maps that the reference search can repair
for which the unit reports a safe repair. With the plusarg ``+CAMPAIGN`` the
testbench draws 2,400 maps from a fixed seed, prints the line
``BIRA_REPAIR_RATE: <repaired>/<repairable> = <percent>%`` and fails when the
rate is below 99% or any repair leaves a failing address.

18 Memory Test and Repair
=========================

Each BIST group has one controller, ``sw_bist_group``, that tests the
memories of its group one at a time with a microcoded March test. The
controller contains the group's redundancy analysis unit ``sw_bira``
(section 17) and drives a repair register chain, ``sw_repair_chain``, that
holds the repair port of every memory of the group. All groups run at once
and independently. The March pipeline issues one memory operation per cycle
and compares the read data on the fly. A failing read is confirmed by
repetition at its address and then passed to the analysis.

For every selected memory the controller runs a spare test, the main test
with the current repairs applied, the analysis, the repair and a verify
pass. A run ends with an interrupt.

18.1 Ports
----------

The group controller runs on ``clk`` and resets with ``rst_n``. ``M`` is
``CFG.mems_per_group``. The memory, repair and configuration bus types are
type parameters with the fields of ``sw_mem_req_t``, ``sw_mem_rsp_t``,
``sw_repair_t``, ``sw_cfg_req_t`` and ``sw_cfg_rsp_t``. The parameter
``GROUP`` selects the register window and the geometry classes of the
group's memories. The table lists the ports of ``sw_bist_group``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Description
   * - ``clk``
     - in
     - 1
     - Main clock
   * - ``rst_n``
     - in
     - 1
     - Active-low asynchronous reset
   * - ``mem_req[M]``
     - out
     - ``mem_req_t``
     - Test port request of each memory, registered
   * - ``mem_rsp[M]``
     - in
     - ``mem_rsp_t``
     - Read data of each memory, one cycle after the read request, and
       ``hold_ack`` (section 18.8.1)
   * - ``repair[M]``
     - in
     - ``repair_t``
     - Repair ports as driven by the chain, for the analysis and readback
   * - ``chain_busy``
     - in
     - 1
     - The chain holds a record that has not reached its stage
   * - ``fuse_loading``
     - in
     - 1
     - The fuse controller runs a load, from reset until ``load_done``
       rises (section 19.2)
   * - ``transparent_busy``
     - out
     - 1
     - Registered. High while BUSY is set in a transparent run
   * - ``rec_valid[2]``
     - out
     - 2
     - Record requests to the chain: index 0 from the analysis, index 1
       from the registers
   * - ``rec_ready[2]``
     - in
     - 2
     - The chain takes the record in this cycle
   * - ``rec_mem[2]``
     - out
     - log2(M)
     - Memory index of the record within the group
   * - ``rec_elem[2]``
     - out
     - 2
     - Spare element (section 18.7)
   * - ``rec_enable[2]``
     - out
     - 1
     - Enable the spare (1) or disable it (0)
   * - ``rec_addr[2]``
     - out
     - 9
     - Row address, or column group in bits 2:0
   * - ``cfg_req``
     - in
     - ``cfg_req_t``
     - Configuration bus request
   * - ``cfg_rsp``
     - out
     - ``cfg_rsp_t``
     - Configuration bus response
   * - ``done_irq``
     - out
     - 1
     - Level interrupt, high while IRQ_STATUS.DONE and IRQ_ENABLE.DONE are
       both set

At the top level ``fuse_loading`` is the inverse of the fuse controller's
``load_done``, and the fuse controller's ``transparent_busy`` input is the OR
of the groups' ``transparent_busy`` outputs, formed without a register.

The repair chain has three writers in fixed priority. Writer 0 is the fuse
controller, writer 1 the group's analysis and writer 2 the group's
registers. The table lists the ports of ``sw_repair_chain``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Description
   * - ``wr_valid[3]``, ``wr_ready[3]``
     - in, out
     - 1 each
     - Record handshake of each writer. ``wr_ready[w]`` is high when no
       writer of lower index requests, whatever ``wr_valid[w]`` is, except
       in reset and in the first cycle after it
   * - ``wr_mem[3]``, ``wr_elem[3]``, ``wr_enable[3]``, ``wr_addr[3]``
     - in
     - log2(M), 2, 1, 9
     - Record fields, held with ``wr_valid`` until ``wr_ready``
   * - ``busy``
     - out
     - 1
     - A record is still travelling down the chain
   * - ``collect_start``
     - in
     - 1
     - Starts a collect. Ignored while a collect runs
   * - ``collect_busy``
     - out
     - 1
     - A collect is running or its last record waits
   * - ``col_valid``, ``col_ready``
     - out, in
     - 1 each
     - Collected record handshake
   * - ``col_mem``, ``col_elem``, ``col_addr``
     - out
     - log2(M), 2, 9
     - Collected record, held while ``col_valid`` is high and ``col_ready``
       is low
   * - ``repair[M]``
     - out
     - ``repair_t``
     - Repair port of each memory, registered

18.2 Memory Interface
---------------------

The controller drives the test port of one memory at a time. Every other
memory sees a request of all zeros. A request with ``en`` set and ``we`` clear
returns its read data on ``rdata`` in the next cycle. Memory m of group g has
geometry class (g x M + m) mod 4, and its row count and column group count
are taken from ``CFG.geom_rows`` and ``CFG.geom_cols`` of that class. Each
address (row, column group) holds one word of 16 bits.

Both builds have the four geometry classes of the table.

.. list-table::
   :header-rows: 1

   * - Class
     - Rows
     - Column groups
     - Words
   * - 0
     - 512
     - 8
     - 4,096
   * - 1
     - 256
     - 4
     - 1,024
   * - 2
     - 384
     - 8
     - 3,072
   * - 3
     - 128
     - 2
     - 256

With ``spare_sel`` at ``SW_SPARE_NONE`` the request addresses the main array
through the repair port. A row held by an enabled spare row is read from
that spare row, and a column group held by an enabled spare column group is
read from that spare column group. Where the row and the column group are
both held, the crossing of the two spares is read. Where two enabled spares
of one kind hold the same address, the higher-numbered spare is used.

In spare-test mode the spares are addressed directly. The table gives the
request fields.

.. list-table::
   :header-rows: 1

   * - ``spare_sel``
     - ``row``
     - ``col``
     - Word
   * - ``SW_SPARE_ROW``
     - bit 0 spare row s, bit 1 zero
     - column group
     - Spare row s
   * - ``SW_SPARE_ROW``
     - bit 0 spare row s, bit 1 one
     - bit 0 spare column group c
     - Crossing of spare row s and spare column group c
   * - ``SW_SPARE_COL``
     - row
     - bit 0 spare column group c, bit 1 zero
     - Spare column group c
   * - ``SW_SPARE_COL``
     - bit 0 spare row s
     - bit 0 spare column group c, bit 1 one
     - Crossing of spare row s and spare column group c

18.3 Microcode
--------------

The program holds up to 16 March elements in the PROGRAM registers. Element
0 runs first, and the first element with an operation count of zero ends the
program. A start is refused while element 0 has no operation. The table
gives the element format.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - COUNT
     - Operations in the element, 1 to 6. A write of 7 is stored as 6
   * - 4
     - DOWN
     - Address order descending
   * - 5
     - FAST_COL
     - The column group changes fastest (0: the row changes fastest)
   * - 8 + 2k
     - WRITE_k
     - Operation k writes (1) or reads (0)
   * - 9 + 2k
     - INVERSE_k
     - Operation k uses the inverse of the background

Bits 3, 7:6 and 31:20 are zero. An element applies its operations in order
to one address before it moves to the next. In ascending order the fast
index counts from zero to its last value, then returns to zero while the slow
index steps by one. The descending order is the exact reverse. Each memory
uses its own row and column group counts, so the addresses wrap at its own
geometry.

The reset program is March C-. The table gives it in the element format.

.. list-table::
   :header-rows: 1

   * - Element
     - March notation
     - Word
   * - 0
     - any order (w0)
     - 0x00101
   * - 1
     - up (r0, w1)
     - 0x00C02
   * - 2
     - up (r1, w0)
     - 0x00602
   * - 3
     - down (r0, w1)
     - 0x00C12
   * - 4
     - down (r1, w0)
     - 0x00612
   * - 5
     - any order (r0)
     - 0x00001

18.4 Data Backgrounds
---------------------

A run repeats the program over every background selected in
CTRL.BACKGROUNDS, in ascending order of the bit. A value of zero runs the
solid background alone, as 0x1 does. The background of a request
depends on bit 0 of its ``row`` and ``col`` fields as issued (r0 and c0),
also in spare-test mode. A write with INVERSE_k set writes the inverse
background, and a read with INVERSE_k set expects it. The table lists the
backgrounds.

.. list-table::
   :header-rows: 1

   * - Bit
     - Background
     - Word
   * - 0
     - Solid
     - 0x0000
   * - 1
     - Checkerboard
     - 0x5555 when r0 equals c0, else 0xAAAA
   * - 2
     - Row stripe
     - 0xFFFF when r0 is 1, else 0x0000
   * - 3
     - Column stripe
     - 0x5555

18.5 Run Sequence
-----------------

A write of CTRL with START set begins a run over the memories selected in
MEM_SELECT, in ascending order. The results of the previous run are cleared
at the start. The steps for one memory are listed below.

1. Spare test. The program runs over spare row 0, spare row 1, spare column
   group 0 and spare column group 1 in turn, each as a region of its own. A
   spare row region has one row and the memory's column groups followed by
   its two crossings. A spare column group region has the memory's rows
   followed by its two crossings. Every miscompare marks the spare of its
   region as failed, so a bad crossing fails both of its spares. Each region
   runs the program over every selected background before the next region
   starts. A region is walked in the order listed, in ascending address
   order, and in the exact reverse for DOWN. FAST_COL has no effect inside a
   region. A crossing is addressed through SW_SPARE_ROW in a spare row
   region and through SW_SPARE_COL in a spare column group region.
2. Main test. The analysis is started with the current repair of the memory
   and the spares that are neither enabled nor failed. The program then runs
   over the main array through the repair port, with every confirmed fail
   (section 18.6) passed to the analysis.
3. Analysis. The controller ends the fail input and waits for the result.
4. Repair. For a repaired result, every spare that the analysis enables
   becomes one record to the chain. The controller waits until the chain
   is idle, so the verify pass reads through the new repair.
5. Verify. The program runs once more over the main array, without
   repeat-to-confirm. A miscompare gives the result VERIFY_FAIL.

A clean or unrepairable memory ends after step 3, and its repair port is not
changed. The program runs with one operation in every cycle, across
addresses, elements and backgrounds, except for the cycles of
repeat-to-confirm. A main test takes rows x cols x ops x B cycles and a
spare test (2 x (cols + 2) + 2 x (rows + 2)) x ops x B cycles, where ops is
the operation count of the program and B the number of backgrounds.

18.6 Repeat-to-Confirm
----------------------

A failing read of the main test is seen three cycles after it is issued. By
then the next two operations of the program have reached the memory. Their
compares are discarded, and both are issued again when the program resumes.
The controller then runs these steps at the failing address:

1. R times, with R from CTRL.REPEATS (0 to 7), it writes the data of the
   element's first operation and then repeats all operations of the element,
   comparing every read.
2. It writes the data that the failing read expected.
3. It waits for the last compare and resumes the program with the
   operation after the failing read.

The fail is solid when every repetition had a miscompare, and when R is
zero. Otherwise it is intermittent. A repetition has a miscompare when any
of its reads miscompares. Both kinds go to the analysis, one fail
per failing read, and they are counted separately. Each confirmed fail adds
R x (ops + 1) + 7 cycles to the run, where ops is the operation count of the
element. The repeated operations can trigger further faults at the failing
address, but they never touch another address. A fault that needs an
aggressor at another address, such as a coupling fault, therefore tends to
be classified intermittent.

18.7 Repair Register Chain
--------------------------

A record names a memory of the group, a spare element and an address. The
table gives the spare elements.

.. list-table::
   :header-rows: 1

   * - Element
     - Spare
     - Address
   * - 0
     - Spare row 0
     - Row, bits 8:0
   * - 1
     - Spare row 1
     - Row, bits 8:0
   * - 2
     - Spare column group 0
     - Column group, bits 2:0
   * - 3
     - Spare column group 1
     - Column group, bits 2:0

The chain has one stage per memory. A record taken in cycle t passes stage
m in cycle t + 1 + m, and the repair port of memory m shows it from cycle
t + 2 + m. A record with enable set loads the enable and the address of its
spare in one write. A record with enable clear disables the spare and sets
its address to zero, so a disabled spare always reads address zero. Records
that follow each other reach each port in the order they were taken.

A collect visits memory 0 to M - 1 and, within each, elements 0 to 3, one
per cycle while the output is free. Every enabled spare gives one collected
record. A collect takes at least 4 x M cycles and reflects the repair
registers as they are when each one is visited.

18.8 Transparent Test
---------------------

A transparent run tests memories that hold live data of their functional
owners, which sit outside the block, and leaves every word of a fault-free
memory at the value it had. Software starts it as a destructive run, with
CTRL.TRANSPARENT set in the START write (section 18.9). For each selected
memory, in ascending order, the group takes the memory from its owner by a
hold handshake, runs a prediction phase and a test phase, decides pass or
fail from two signatures and gives the memory back. A transparent run has no
spare test, repeat-to-confirm, analysis, repair or verify pass, so no repair
port changes during it. FAILS, INTERMITTENTS and SUMMARY stay zero, and
CTRL.REPEATS has no effect. A failing memory is only reported. Software can
schedule a destructive run with repair for it later.

Every test request of a transparent run addresses the main array through the
repair port (``spare_sel`` at ``SW_SPARE_NONE``), with the backgrounds of
section 18.4 and the address orders of section 18.3.

18.8.1 Hold Handshake
~~~~~~~~~~~~~~~~~~~~~

The handshake is four-phase, on ``hold`` in ``mem_req`` and ``hold_ack`` in
``mem_rsp`` of the memory. The owner raises ``hold_ack`` once it has stopped
using the memory, keeps it high while ``hold`` is high, and drops it after
``hold`` falls. The memory belongs to the group in a cycle t when
``hold_ack`` was high in cycle t - 1, and to the owner otherwise. The group
issues a test request only in a cycle in which ``hold`` is high and
``hold_ack`` was high in the cycle before. An owner that accesses the memory
only when ``hold_ack`` was low in the cycle before therefore never meets a
test access.

The turn of a memory starts in cycle T0, in which the memory becomes the one
under test and STATUS.PHASE reads HOLD_WAIT. L is HOLD_LIMIT, or 8 where
HOLD_LIMIT is below 8. The handshake runs as follows.

1. The group samples ``hold_ack`` from T0 on. Let t_l be the first cycle from
   T0 to T0 + L - 2 in which ``hold_ack`` is low. ``hold`` rises in cycle
   t_l + 1 and stays high until the memory ends. Where ``hold_ack`` is high
   at T0, the group waits for it to fall, which is the case of an owner that
   has not yet finished the previous handshake.
2. Let t_a be the first cycle from t_l + 1 to T0 + L - 1 in which
   ``hold_ack`` is high. The wait ends in t_a, and the prediction phase
   follows.
3. Where no such t_a exists, the memory ends with HOLD_TIMEOUT and nothing
   is written. Where ``hold`` had risen, it falls in cycle T0 + L with
   ``intact`` high. Where ``hold_ack`` was not low in time, ``hold`` never
   rises and ``intact`` stays low.
4. After the wait has ended, ``hold_ack`` low in any cycle t in which
   ``hold`` is high ends the memory with HOLD_LOST. No test request is
   issued from cycle t + 1 on, and ``hold`` is low from t + 1 with
   ``intact`` low.
5. At the normal end, ``hold`` falls after the last test request (section
   18.8.5), with ``intact`` high for PASS and low for FAIL.

One limit, counted from T0, bounds both waits, so no wait is unbounded. The
group does not wait for ``hold_ack`` to fall after it drops ``hold``. The
next memory's turn starts with the wait for its own ``hold_ack`` to be low.
Where ``hold_ack`` is low at T0, ``hold`` rises in T0 + 1, so a test can
take T0 from the rise of ``hold``.

``intact`` is high in the cycle in which ``hold`` falls when every word is
known to be back at its starting value (PASS, HOLD_TIMEOUT, and ABORTED,
after the restore where the test phase had begun). It is low in that cycle
for FAIL, in which a faulty read may have been written back, and for
HOLD_LOST. It is low in every other cycle. A reset of ``rst_n`` sets the
whole request to zero at once, so ``hold`` falls with ``intact`` low. The
owner can therefore tell from ``intact`` alone whether its contents
survived.

18.8.2 Transformation
~~~~~~~~~~~~~~~~~~~~~

The transparent test runs the program of section 18.3 over the selected
backgrounds, transformed so that it writes no datum of its own. The terms
below are used.

- x(op, a) is the datum that operation op has at address a in the
  destructive test, that is the background at a, inverted where INVERSE is
  set.
- A state is a pair (background, inversion bit) and stands for the
  background's word at each address, inverted where the bit is set. Two
  states are equal when both fields are equal.
- D0 is the state that the program assumes before its first read. Where
  element 0 has only writes, D0 is the first selected background with the
  inversion of element 0's last operation. Otherwise it is the first
  selected background with the inversion of element 0's operation 0.
- c(a) is the word at address a when the wait ends, and
  K(a) = c(a) XOR D0(a). A fault-free memory holds x XOR K(a) wherever the
  destructive test would hold x.

The transformed program is issued as follows.

1. Element 0 of the first selected background is not issued when it has
   only writes. Every other element whose operation 0 is a write, element 0
   of a later background included, is issued with one added read at each
   address ahead of its operations.
2. At every element boundary all addresses hold the same state s, the
   boundary state. It starts at D0. After an element with a write it is the
   element's background with the inversion of the element's last write. An
   element without a write leaves it unchanged.
3. Within an element at address a, s(a) is the boundary state before the
   element's first write at a and the datum of the element's latest write
   at a after it.
4. The element's first read at a (the added read, or operation 0) returns v.
   Every write of the element at a writes v XOR s(a) XOR x(write), with s(a)
   as it was at that first read, which is the boundary state.
5. After the last element of the last background, where the boundary state
   differs from D0, a restore element runs in ascending order with the row
   changing fastest. At each address it reads v and writes
   v XOR s XOR D0(a), which is c(a) in a fault-free memory.

No read is compared. The datum that a read of the program expects is never
used, so a program that fails a fault-free memory in the destructive mode,
for example one whose first read expects another background than the memory
holds, still keeps every word. An element's reads and writes stay at one
address before the element moves to the next, as in the destructive test.

18.8.3 Signatures
~~~~~~~~~~~~~~~~~

Each phase feeds one 16-bit word per read into a 32-bit MISR, MISR_P in the
prediction phase and MISR_T in the test phase. Both use the polynomial
x^32 + x^22 + x^2 + x + 1 and start at zero at the start of their phase. For
each read with input d the MISR m steps to m' as below, with ``P`` =
0x0040_0007.

::

   m' = {m[30:0], 1'b0} ^ (m[31] ? P : 32'h0) ^ {16'h0, d}

In the test phase d is the read data XOR s(a) at that read, so a fault-free
memory gives K(a) at every read. The prediction phase issues the reads of the
test phase, the added and restore reads included, in the same order and
with every write and every gap left out, so it changes nothing in the
memory. It feeds the read data XOR D0(a) into MISR_P, which is also K(a).

The memory passes when MISR_T equals MISR_P after the last read of the test
phase, and fails otherwise. A fault that corrupts a read of the test phase is
missed only by aliasing, with a probability of about 2^-32. A fault that
already shows in the prediction phase, for example a stuck-at cell, is still
detected where the test phase writes the cell's other value, as March C-
does, because the read then differs from K(a). At the end of every
memory, SIG_PREDICT and SIG_TEST are loaded with MISR_P and MISR_T after
every read issued in the memory's turn. A MISR whose phase did not start
reads zero.

18.8.4 Cycle Counts
~~~~~~~~~~~~~~~~~~~

Both phases issue one operation per cycle, across addresses, elements,
backgrounds and the restore, except for the gap of the test phase. At each address of an
element, the write that directly follows the element's first read waits one
cycle without a request, so that v has returned. Every later write of the
element uses the same v and needs no gap. The prediction phase has no gap.

For a memory of R rows and C column groups let A = R x C, and for every
issued element instance i (element k in background j) let

- r_i be the reads of element k, plus one for an added read,
- n_i be the operations of element k, plus one for an added read,
- g_i be 1 where the operation after the first read is a write and 0
  otherwise, so g_i is 1 for every instance with an added read,
- c_i = n_i + g_i, the cycles per address, and
- rho be 1 where the restore runs and 0 otherwise.

The prediction phase then lasts N_P = A x (rho + sum of r_i) cycles and the
test phase N_T = A x (3 x rho + sum of c_i) cycles. Each length is counted
from the phase's first request to its last request, both included. The table
gives the figures for March C- (the reset program) on the largest memory of
the large build, 512 rows by 8 column groups.

.. list-table::
   :header-rows: 1

   * - Backgrounds
     - Reads per address N_P / A
     - Cycles per address N_T / A
     - N_P
     - N_T
     - Both phases
   * - 1 (solid)
     - 5
     - 13
     - 20,480
     - 53,248
     - 73,728
   * - 4
     - 24
     - 64
     - 98,304
     - 262,144
     - 360,448

With one background, element 0 is not issued, elements 1 to 4 take a read, a
gap and a write per address and element 5 one read. The last write leaves
D0, so no restore runs. With four backgrounds, element 0 of each later
background adds a read, a gap and its write, and the restore runs because
the column stripe differs from the solid background.

18.8.5 Timing of a Turn
~~~~~~~~~~~~~~~~~~~~~~~

The table gives the cycle of each event of a turn that ends normally. t_a is
the cycle in which the hold wait ends (section 18.8.1). Where a bound is
given, the exact cycle is fixed by the design, and a test must accept any
cycle in the range. The order of the events is always that of the table.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``hold`` rises
     - t_l + 1, the cycle after the first cycle from T0 in which
       ``hold_ack`` is low
   * - First prediction read, t_P
     - t_a + 1 to t_a + 6
   * - Prediction reads
     - t_P to t_P + N_P - 1, one in every cycle
   * - First test request, t_T
     - 1 to 8 cycles after the last prediction read
   * - Test requests and gaps
     - t_T to t_Z = t_T + N_T - 1
   * - ``hold`` falls, ``intact`` valid, t_F
     - t_Z + 2 to t_Z + 8
   * - RESULT, TSUMMARY, SIG_PREDICT, SIG_TEST and STATUS.BAD written
     - One cycle t_R, from t_F to t_F + 2
   * - Next selected memory, T0
     - At most M + 4 cycles after t_R
   * - BUSY clears after the last memory
     - At most M + 4 cycles after t_R
   * - STATUS.DONE and IRQ_STATUS.DONE set
     - The cycle after BUSY clears

Where ``hold`` never rose, t_R is at most 2 cycles after T0 + L for
HOLD_TIMEOUT and after t_A + 1 for an abort. The first memory's turn starts
at most M + 4 cycles after the cycle in which the START takes effect
(section 18.9). Every field of a memory's record is written in the
same cycle t_R, so a read of RESULT and TSUMMARY never shows half a record,
and every field of the run is final when BUSY clears. Where the transformed
program issues nothing (one write-only element over one background), both
phases are empty, the memory passes with both signatures zero, and ``hold``
falls 2 to 12 cycles after t_a.

The memory is therefore held from t_a to t_F for N_P + N_T + 2 to
N_P + N_T + 20 cycles. For the reset program on a 512 x 8 memory with one
background that is 73,730 to 73,748 cycles.

18.8.6 Abort
~~~~~~~~~~~~

A CTRL write with ABORT set and START clear, while the group is busy, aborts
the run in either mode. The abort takes effect in cycle t_A, as section 18.9
gives for every CTRL write. No memory turn
starts after t_A, and memories after the one in progress keep the code 0.
A memory whose record was written in or before t_A keeps its result, and
where t_A falls between two turns no memory gets ABORTED. BUSY clears at
most 4 cycles after the record of the memory in progress, or after t_A where
no turn was in progress, and STATUS.ABORTED is set in that cycle. The run
ends with DONE and IRQ_STATUS.DONE in the next cycle, as at any end.

In the transparent mode the outcome depends on what the turn in progress
would do in cycle t_A + 1.

- In either hold wait, the memory ends with ABORTED at once. No request is
  issued, and where ``hold`` had risen it is low from t_A + 1 with
  ``intact`` high. This holds also where ``hold_ack`` rises in t_A, and
  where t_A is the last cycle T0 + L - 1 of the limit.
- In the prediction phase, including the cycles between the wait and the
  first prediction read and between the two phases, the memory ends with
  ABORTED at once. No request is issued from t_A + 1 on, and ``hold`` is low
  from t_A + 1 with ``intact`` high.
- In the test phase, a request or gap of element instance i (or of the
  restore) is due in t_A + 1. The group issues the rest of instance i at
  every address exactly as in a full run, then the restore element where the
  boundary state after instance i differs from D0, and ends the memory with
  ABORTED. ``hold`` falls as after a normal last request, with ``intact``
  high. The restore is not run twice.
- After the last test request, the memory ends normally with PASS or FAIL.

HOLD_LOST takes precedence over an abort in every case, including the
element and the restore that an abort completes. ``intact`` after an abort
in the test phase says that the restore has run. The signatures are not
compared, so a fault in the memory is not detected and can leave a word
changed.

In the transparent mode the memory is given back (``hold`` low) at most
A x (c_max + 3) + 8 cycles after t_A, where c_max is the largest c_i of the
issued instances, and DONE is set at most 7 cycles after that. An abort
before the test phase gives the memory back in t_A + 1 and sets DONE by
t_A + 8. For the reset program on a 512 x 8 memory, c_max is 3, so ``hold``
is low within 24,584 cycles of t_A and DONE within 24,591. The worst case is an abort that takes
effect in the cycle before the first test request, which leaves all 4,096
addresses of element 1 and the restore.

In the destructive mode an abort stops the run at once. No test request is
issued and no record is offered to the chain from t_A + 1 on. Records that
the chain took in or before t_A stand and reach their repair registers. The
memory under test ends with ABORTED, and DONE is set at most 40 cycles after
t_A. Its RESULT holds the spares that failed the spare test if the spare test
had ended and zero otherwise, and the fails confirmed before t_A. FAILS and
INTERMITTENTS keep the fails counted before t_A.

18.8.7 Endings
~~~~~~~~~~~~~~

The table gives what each ending of a memory leaves. TSUMMARY counts each
memory in the field of its code, and DONE is set at the end of every run,
aborted or not. SIG_PREDICT and SIG_TEST are those of the memory whose turn
ended last.

.. list-table::
   :header-rows: 1

   * - Ending
     - Code
     - ``intact`` as ``hold`` falls
     - STATUS.BAD
     - SIG_PREDICT
     - SIG_TEST
   * - Pass
     - 5 PASS
     - High
     - Unchanged
     - Full prediction
     - Full test, equal to SIG_PREDICT
   * - Fail
     - 6 FAIL
     - Low
     - Set
     - Full prediction
     - Full test, different
   * - Limit reached in a hold wait
     - 7 HOLD_TIMEOUT
     - High, where ``hold`` had risen
     - Unchanged
     - Zero
     - Zero
   * - ``hold_ack`` low while ``hold`` is high after the wait
     - 8 HOLD_LOST
     - Low
     - Set
     - Reads issued so far
     - Reads issued so far, or zero
   * - Abort in a hold wait
     - 9 ABORTED
     - High, where ``hold`` had risen
     - Unchanged
     - Zero
     - Zero
   * - Abort in the prediction phase
     - 9 ABORTED
     - High
     - Unchanged
     - Reads issued so far
     - Zero
   * - Abort in the test phase
     - 9 ABORTED
     - High
     - Unchanged
     - Full prediction
     - Reads of the test phase up to the end of the restore
   * - Abort in a destructive run
     - 9 ABORTED
     - Not used
     - Unchanged
     - Zero
     - Zero

In a transparent run the spare and fail count fields of RESULT are zero.
STATUS.TRANSPARENT shows the mode of the current or last run, and
STATUS.ABORTED whether the last run was ended by an abort.

18.8.8 Conflicts and Resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

While a group runs a transparent test, no record may reach its chain,
because a remap in mid-test moves words and loses data. The following rules
keep records out.

- REPAIR_WRITE is refused while the group is busy, in either mode.
- A fuse LOAD write is refused with PSLVERR while any group runs a
  transparent test, and counted in the fuse controller's LOAD_REFUSED
  (section 19.5).
- A START with TRANSPARENT set is refused while the fuse controller runs a
  load, the power-up load included, and while the group's chain holds a
  record that has not reached its stage. A destructive START is not affected.
- A fuse programming run is allowed during a transparent test, because its
  collect only reads the chains. A raw fuse read is allowed too.

The configuration bus serves one transaction at a time (section 12), so a
LOAD and a START never meet in one cycle. Each is judged against the state
that the earlier transaction left. The group's ``transparent_busy`` is high
from the cycle after a transparent START takes effect, and its
``fuse_loading`` input from the cycle after a LOAD takes effect. The next
transaction reaches a unit at the earliest two cycles after the previous one
was answered, so each signal is set before it is judged.

A reset of ``rst_n`` in mid-test stops the run at once, as section 18.11
gives. The request becomes all zeros, so ``hold`` falls with ``intact`` low,
and words that the test had changed stay changed. The memory's contents are
then not guaranteed. A reset of ``rst_n`` also clears every repair register,
so until the power-up load has ended a word held by a spare is read and
written in the main array. Every owner must therefore treat its memory's
contents as lost across a reset of ``rst_n`` until the power-up load has
ended, and a transparent START is refused until then. A reset of
``trst_n`` alone has no effect on a run in either mode.

18.8.9 Worked Example
~~~~~~~~~~~~~~~~~~~~~

The example is normative. It uses a memory of 2 rows by 2 column groups,
which no build has but which the reference model can take, with the
program up (r0, w1); down (r1, w0) (PROGRAM 0 = 0x00C02, PROGRAM 1 =
0x00612, PROGRAM 2 = 0) over the solid and checkerboard backgrounds (CTRL
written with 0x0000_0305). Ascending order visits (row, column group)
(0, 0), (1, 0), (0, 1), (1, 1) and descending order the reverse. The
memory holds 0x1234, 0xABCD, 0x0F0F and 0x8001 at these four addresses.

Element 0 starts with a read, so D0 is (solid, 0), K(a) = c(a), and no
element is skipped or gets an added read. The instances are S0 and S1 in the
solid background and C0 and C1 in the checkerboard, each a read, a gap and a
write per address, so c_i is 3 and r_i is 1. After C1 the boundary state is
(checkerboard, 0), which differs from D0, so the restore RS runs. Then
N_P = 4 x 5 = 20 and N_T = 4 x 15 = 60.

In C0 the program's read r0 expects the checkerboard while the memory holds
the solid state. The boundary state (solid, 0) is used instead, so every
write is c(a) XOR the inverse checkerboard, and the restore brings every word
back.

The table gives both request streams. Prediction read i is issued in cycle
t_P + i with the address of row i. In the test phase the read of row i is
issued in cycle t_T + 3i, cycle t_T + 3i + 1 has no request, and the write
is issued in t_T + 3i + 2 with the data given. v is the test read's data in a
fault-free memory. The MISR input of row i is the same in both phases, c(a),
and the MISR column gives both MISRs after it.

.. list-table::
   :header-rows: 1

   * - i
     - Instance
     - Address
     - v
     - s(a) at the read
     - Write data
     - MISR
   * - 0
     - S0
     - (0, 0)
     - 0x1234
     - 0x0000
     - 0xEDCB
     - 0x0000_1234
   * - 1
     - S0
     - (1, 0)
     - 0xABCD
     - 0x0000
     - 0x5432
     - 0x0000_8FA5
   * - 2
     - S0
     - (0, 1)
     - 0x0F0F
     - 0x0000
     - 0xF0F0
     - 0x0001_1045
   * - 3
     - S0
     - (1, 1)
     - 0x8001
     - 0x0000
     - 0x7FFE
     - 0x0002_A08B
   * - 4
     - S1
     - (1, 1)
     - 0x7FFE
     - 0xFFFF
     - 0x8001
     - 0x0005_C117
   * - 5
     - S1
     - (0, 1)
     - 0xF0F0
     - 0xFFFF
     - 0x0F0F
     - 0x000B_8D21
   * - 6
     - S1
     - (1, 0)
     - 0x5432
     - 0xFFFF
     - 0xABCD
     - 0x0017_B18F
   * - 7
     - S1
     - (0, 0)
     - 0xEDCB
     - 0xFFFF
     - 0x1234
     - 0x002F_712A
   * - 8
     - C0
     - (0, 0)
     - 0x1234
     - 0x0000
     - 0xB89E
     - 0x005E_F060
   * - 9
     - C0
     - (1, 0)
     - 0xABCD
     - 0x0000
     - 0xFE98
     - 0x00BD_4B0D
   * - 10
     - C0
     - (0, 1)
     - 0x0F0F
     - 0x0000
     - 0x5A5A
     - 0x017A_9915
   * - 11
     - C0
     - (1, 1)
     - 0x8001
     - 0x0000
     - 0x2AAB
     - 0x02F5_B22B
   * - 12
     - C1
     - (1, 1)
     - 0x2AAB
     - 0xAAAA
     - 0xD554
     - 0x05EB_E457
   * - 13
     - C1
     - (0, 1)
     - 0x5A5A
     - 0x5555
     - 0xA5A5
     - 0x0BD7_C7A1
   * - 14
     - C1
     - (1, 0)
     - 0xFE98
     - 0x5555
     - 0x0167
     - 0x17AF_248F
   * - 15
     - C1
     - (0, 0)
     - 0xB89E
     - 0xAAAA
     - 0x4761
     - 0x2F5E_5B2A
   * - 16
     - RS
     - (0, 0)
     - 0x4761
     - 0x5555
     - 0x1234
     - 0x5EBC_A460
   * - 17
     - RS
     - (1, 0)
     - 0x0167
     - 0xAAAA
     - 0xABCD
     - 0xBD79_E30D
   * - 18
     - RS
     - (0, 1)
     - 0xA5A5
     - 0xAAAA
     - 0x0F0F
     - 0x7AB3_C912
   * - 19
     - RS
     - (1, 1)
     - 0xD554
     - 0x5555
     - 0x8001
     - 0xF567_1225

Both signatures end at 0xF567_1225, the memory passes, every word is back at
its starting value and ``intact`` is high as ``hold`` falls, two to eight
cycles after the write of row 19 in t_T + 59.

18.9 Registers
--------------

Group g has its registers at 0x40000 + 0x1000 x g. Access rules are those of
section 13.1. The controller answers
each request once with one cycle of ``ready``, in the third cycle after the
request first appears. A REPAIR_WRITE that the chain cannot take at once
answers later, once the chain has taken its record. Writes of CTRL,
MEM_SELECT, PROGRAM, HOLD_LIMIT and REPAIR_WRITE while the group is busy are
refused with an error and have no effect, except the CTRL write that aborts.
The table lists the registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - CTRL
     - RW
     - [0] START (write one to start, reads zero), [1] ABORT (write one to
       abort the run, reads zero), [2] TRANSPARENT (mode of the next run,
       reset 0), [6:4] REPEATS (reset 3), [11:8] BACKGROUNDS (reset 0x1)
   * - 0x004
     - STATUS
     - RO
     - [0] BUSY, [1] DONE (set at the end of a run, cleared by START),
       [2] BAD (a memory of the last run ended UNREPAIRABLE, VERIFY_FAIL,
       FAIL or HOLD_LOST), [3] TRANSPARENT (mode of the current or last
       run), [4] ABORTED (the last run was ended by an abort, cleared by
       START), [12:8] MEMORY (current or last memory), [19:16] PHASE
   * - 0x008
     - IRQ_STATUS
     - W1C
     - [0] DONE
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - [0] DONE, reset 0
   * - 0x010
     - MEM_SELECT
     - RW
     - Bit m selects memory m, reset all ones
   * - 0x014
     - REPAIR_WRITE
     - WO
     - [4:0] memory, [9:8] element, [10] ENABLE, [24:16] address. Sends one
       record to the chain
   * - 0x018
     - FAILS
     - RO
     - Solid fails of the last run
   * - 0x01C
     - INTERMITTENTS
     - RO
     - Intermittent fails of the last run
   * - 0x020
     - SUMMARY
     - RO
     - Memories of the last run: [7:0] CLEAN, [15:8] REPAIRED,
       [23:16] UNREPAIRABLE, [31:24] VERIFY_FAIL
   * - 0x024
     - HOLD_LIMIT
     - RW
     - [15:0] limit of the hold waits in cycles (section 18.8.1), reset
       1,024. A value below 8 acts as 8 and reads back as written
   * - 0x028
     - SIG_PREDICT
     - RO
     - MISR_P of the last memory of a transparent run, cleared by START
   * - 0x02C
     - SIG_TEST
     - RO
     - MISR_T of the last memory of a transparent run, cleared by START
   * - 0x030
     - TSUMMARY
     - RO
     - Memories of the last run: [5:0] PASS, [11:6] FAIL, [17:12]
       HOLD_TIMEOUT, [23:18] HOLD_LOST, [29:24] ABORTED (either mode)
   * - 0x040 + 4e
     - PROGRAM
     - RW
     - Element e, section 18.3
   * - 0x100 + 4m
     - RESULT
     - RO
     - Memory m, section 18.10
   * - 0x200 + 4m
     - REPAIR
     - RO
     - Repair port of memory m: [8:0] row 0 address, [9] row 0 enable,
       [18:10] row 1 address, [19] row 1 enable, [22:20] column group 0
       address, [23] column group 0 enable, [26:24] column group 1
       address, [27] column group 1 enable

Byte strobes apply to CTRL, IRQ_ENABLE, MEM_SELECT, PROGRAM and HOLD_LIMIT.
IRQ_STATUS and REPAIR_WRITE use all bits of the write. RESULT and REPAIR of a
memory index of M or more are unmapped. START, ABORT and TRANSPARENT count
as written only where byte 0 is strobed.

A START clears DONE, ABORTED, BAD, FAILS, INTERMITTENTS, SUMMARY, TSUMMARY,
SIG_PREDICT, SIG_TEST and every RESULT, and sets STATUS.TRANSPARENT to the
mode of the new run. The written TRANSPARENT bit gives the mode of the run
that the START begins. The REPEATS and BACKGROUNDS written with START apply
to that run.

A CTRL write that first appears on the group's configuration bus in cycle
t_W is judged in t_W + 1 against the group's state in that cycle (idle or
busy, ``fuse_loading``, ``chain_busy``). It takes effect in t_W + 2, one
cycle before the group answers it, so a START or an ABORT acts from that
cycle. At the APB4 port, with no other transaction in the way, PREADY of the
write is high two cycles after it takes effect. The table gives the outcome
of a CTRL write. A refused write completes with PSLVERR and writes no field.

.. list-table::
   :header-rows: 1

   * - CTRL write
     - Group idle
     - Group busy
   * - START and ABORT both set
     - Refused
     - Refused
   * - ABORT set, START clear
     - Accepted. The other fields are written, nothing is aborted and
       STATUS.ABORTED is unchanged
     - Accepted. The run is aborted (section 18.8.6) and the other fields
       are not written
   * - START set, ABORT clear
     - A run starts. Refused where element 0 has no operation, and, with
       TRANSPARENT set, while ``fuse_loading`` or ``chain_busy`` is high
     - Refused
   * - Neither set
     - Accepted, the fields are written
     - Refused

PHASE shows the step of the run. The table gives its values. A transparent
run shows 12 to 15 during each memory's turn and the selection and finishing
values between and after the turns.

.. list-table::
   :header-rows: 1

   * - PHASE
     - Step
   * - 0
     - Idle
   * - 1
     - Select the next memory
   * - 2
     - Set up the memory
   * - 3
     - Spare test
   * - 4
     - Start of the analysis
   * - 5
     - Main test
   * - 6
     - Analysis
   * - 7
     - Repair records
   * - 8
     - Wait for the chain
   * - 9
     - Verify pass
   * - 10
     - Record the result
   * - 11
     - Finish the run
   * - 12
     - HOLD_WAIT, waiting for ``hold_ack`` low, then high
   * - 13
     - PREDICT, prediction phase
   * - 14
     - TEST, test phase and restore
   * - 15
     - RELEASE, ``hold`` falls and the result is recorded

18.10 Results
-------------

Each memory's RESULT holds [3:0] the result code, [7:4] the spares that
failed the spare test (row 0, row 1, column group 0, column group 1 from bit
4), [15:8] the solid fails and [23:16] the intermittent fails, both
saturating at 255. Codes 0 to 4 kept their values when the code field grew
from three to four bits, and bit 3 was always zero before. In a transparent
run bits 23:4 are zero. The table gives the result codes.

.. list-table::
   :header-rows: 1

   * - Code
     - Result
     - Repair port
   * - 0
     - Not tested in the last run
     - Unchanged
   * - 1
     - CLEAN, no fail in the main test
     - Unchanged
   * - 2
     - REPAIRED, the verify pass found no fail
     - New spares enabled
   * - 3
     - UNREPAIRABLE with the available spares
     - Unchanged
   * - 4
     - VERIFY_FAIL, the verify pass found a fail
     - New spares enabled
   * - 5
     - PASS, transparent, the two signatures are equal
     - Unchanged
   * - 6
     - FAIL, transparent, the two signatures differ
     - Unchanged
   * - 7
     - HOLD_TIMEOUT, transparent, the owner did not hand the memory over
       within HOLD_LIMIT
     - Unchanged
   * - 8
     - HOLD_LOST, transparent, ``hold_ack`` fell while ``hold`` was high
     - Unchanged
   * - 9
     - ABORTED, the run was aborted while this memory was under test, in
       either mode
     - Unchanged in a transparent run. Records that the chain took before
       the abort stand in a destructive run

A memory is never reported REPAIRED while a read of the verify pass fails.
STATUS.BAD is set by UNREPAIRABLE, VERIFY_FAIL, FAIL and HOLD_LOST. SUMMARY
counts codes 1 to 4 and TSUMMARY codes 5 to 9, so an aborted destructive run
counts its aborted memory in TSUMMARY.ABORTED only.

18.11 Interrupt and Reset
-------------------------

IRQ_STATUS.DONE is set in the cycle the run ends, which is the cycle after
BUSY clears, after an abort as at any other end. A write of one clears it,
unless the run ends in the same cycle. ``done_irq`` follows one cycle later.

``rst_n`` stops the run at once. The controller returns to idle, the
registers return to their reset values, the results clear, and every repair
register of the chain clears, so every spare is disabled. Memory contents
are kept. The chain takes no record while ``rst_n`` is low or in the first
cycle after its release, and the register window answers no request in
reset. A new run after reset starts with the spare test and sees no repair
until the fuse controller or the registers load one.

In a transparent run the request of the memory under test becomes all zeros
at once, so ``hold`` falls with ``intact`` low, and words that the test had
changed are not restored (section 18.8.8). A reset of ``trst_n`` alone
has no effect on a run in either mode.

18.12 Concurrent Access
-----------------------

The table gives the outcome wherever two requests meet on one register or
resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Records from several writers in one cycle
     - The lowest writer index is taken, the others wait
   * - Two records for the same spare
     - Applied in the order taken, the last one stays
   * - Collect while records travel down the chain
     - Each register is read as it is when visited
   * - IRQ_STATUS write of one in the cycle a run ends
     - DONE stays set
   * - Configuration or repair write while the group is busy
     - Refused with an error, no effect, except a CTRL write that aborts
   * - CTRL write with START and ABORT both set
     - Refused with PSLVERR in either state, no effect
   * - ABORT that takes effect in the cycle a memory's record is written
     - The memory keeps its result, no later memory starts, and the run ends
       with STATUS.ABORTED set
   * - ABORT judged while busy that takes effect once BUSY has cleared, in
       the cycle the run ends
     - No effect. The run's results stand, STATUS.ABORTED stays clear and
       the write's other fields are not written
   * - Second ABORT while an abort completes an element or the restore
     - Accepted, no further effect
   * - ABORT where the first request of element instance i is due in
       t_A + 1, at an element boundary of the test phase
     - Instance i is completed at every address, then the restore runs
   * - ABORT in the cycle before the first test request
     - The first test instance is completed, then the restore runs
   * - ABORT during the wait for ``hold_ack`` low
     - ABORTED at once, ``hold`` never rises and ``intact`` stays low
   * - ABORT during the wait for ``hold_ack`` high
     - ABORTED at once, ``hold`` low from t_A + 1 with ``intact`` high
   * - ABORT in the cycle ``hold_ack`` rises (t_A = t_a)
     - ABORTED, no request is issued, ``hold`` low from t_A + 1 with
       ``intact`` high
   * - ABORT in the last cycle of the limit, T0 + L - 1
     - ABORTED, not HOLD_TIMEOUT
   * - ABORT in the cycle ``hold_ack`` falls while ``hold`` is high
     - HOLD_LOST
   * - ABORT after the last test request of a memory
     - The memory keeps PASS or FAIL, and the run ends after it
   * - ``hold_ack`` low for the first time in T0 + L - 1
     - ``hold`` does not rise, HOLD_TIMEOUT with ``intact`` low
   * - ``hold_ack`` high for the first time in T0 + L - 1, ``hold`` high
     - The wait ends and the test runs
   * - ``hold_ack`` high for the first time in T0 + L, ``hold`` high
     - HOLD_TIMEOUT, ``hold`` low from T0 + L with ``intact`` high
   * - ``hold_ack`` high already in the cycle ``hold`` rises
     - The wait ends in that cycle
   * - ``hold_ack`` falls in the cycle of the last test request, or in a
       later cycle in which ``hold`` is still high, such as the cycle in
       which the last read's data returns
     - HOLD_LOST with ``intact`` low, although every request was issued,
       because the owner took the memory back before ``hold`` fell
   * - ``hold_ack`` still high at T0 after the memory's previous turn
     - The group waits for it to fall, within the limit
   * - Fuse LOAD write while any group runs a transparent test, or right
       after a transparent START was accepted
     - Refused with PSLVERR and counted in the fuse controller's
       LOAD_REFUSED
   * - Transparent START while a fuse load runs, or right after a LOAD was
       accepted
     - Refused with PSLVERR, no effect
   * - Fuse LOAD write in the cycle a transparent START is accepted, or
       the reverse
     - Cannot occur, because the configuration bus serves one transaction at
       a time. The later of the two is refused
   * - Transparent START while a REPAIR_WRITE record still travels down the
       chain
     - Refused with PSLVERR, no effect
   * - Destructive START while a fuse load runs
     - Accepted, as before
   * - Fuse programming run or raw fuse read during a transparent test
     - Allowed. The collect reads the chain and writes no record
   * - ``rst_n`` in mid-test
     - The run stops, ``hold`` falls with ``intact`` low at once, the
       contents are not guaranteed, every repair register clears and a
       transparent START is refused until the power-up load ends
   * - ``trst_n`` during a run
     - No effect on the run. A TAP operation that has reached the ``clk``
       side completes, so an ABORT sent through the TAP still takes effect

18.13 Verification
------------------

The unit testbench ``tb_bist`` holds one group with M memory models, the
chain and the controller with its analysis. It runs in the simulator and in
Verilator from the file lists ``dv/unit/bist/tb_bist_small.f`` and
``dv/unit/bist/tb_bist_large.f`` and ends with the line
``N passed, M failed``. The memory model has two spare rows, two spare
column groups and their crossings, and injects stuck-at, transition,
coupling and intermittent faults into main cells, spare cells and crossings.
An intermittent fault flips the reads of its word that a 32-bit pattern
selects, so its effect is reproducible.

The reference model is written from this section. It rebuilds the operation
stream of each memory, including the two operations behind a failing read
and the confirmation steps, and runs it on its own copy of the memory. It
predicts the failed spares, the solid and intermittent fails, and the
result, with repairability decided by its own exhaustive search over the
available spares. For a repaired memory it checks that the chosen spares are
available and cover every fail, and predicts the verify pass. After every
run it compares the memory contents with its copy. A concurrent assertion on
every repair port checks that an enabled spare carries the address of the
last record written for it, taken at the chain timing of section 18.7.

The runs use the reset program, random March programs with both address
orders and both directions, random backgrounds, R from 0 to 7, repairs kept
from earlier runs, spares preloaded through the fuse and register writers at
once, a failing spare row or column group, a failing crossing, the spares
exactly, the spares plus one row, an enabled spare that now fails, register
refusals during a run, collect, and a reset in mid-test with a fuse record
waiting through it.

19 Fuse Controller
==================

The fuse controller ``sw_fuse_ctrl`` keeps the repair image in the eFuse
array. After every release of ``rst_n`` it reads the image, checks it and
broadcasts its records to the repair chains of all BIST groups, so every
memory is repaired before it is used. On request it collects the enabled
spares from the repair chains and appends the ones that the image does not
hold yet as a new insertion. Fuse bits can only be blown, never cleared, so
the image grows by whole words and a written word is never rewritten.

The image is stored twice. Copy A fills the lower half of the array and copy
B the upper half, at the same word indices. Each 64-bit word carries 56 data
bits and 8 check bits of a SEC-DED code, so a single bit error in a word is
corrected and a double error is detected. The loader takes copy B's word
wherever copy A's word is uncorrectable and checks each insertion with a CRC
before any of its records are applied.

19.1 Image Format
-----------------

The array holds ``fuse_bits / 64`` words. Word ``i`` of copy A is at fuse
address ``i`` and word ``i`` of copy B at address ``fuse_bits / 128 + i``. The
table gives the copy sizes.

.. list-table::
   :header-rows: 1

   * - Build
     - Array (bits)
     - Words per copy (H)
     - Records per copy, at most
   * - Large
     - 4,096
     - 32
     - 62
   * - Small
     - 1,024
     - 8
     - 14

The bits of a fuse word are laid out as below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 63
     - Overall parity of bits 62:0
   * - 62:56
     - Hamming check bits c6 to c0
   * - 55:0
     - Data bits d55 to d0

The Hamming code numbers the codeword positions from 1. Check bit ``cj`` sits
at position 2^j, and data bit ``dk`` at the k-th position, counting from 0,
among the positions from 3 upward that are not a power of two (d0 at 3, d1 at
5, d2 at 6, d3 at 7, d4 at 9 and so on up to d55 at 62). Each check bit is
the XOR of the data bits whose position has bit j set, so ``c6`` is always
zero in a valid word. The syndrome is the XOR of the stored and recomputed
check bits. A word with zero syndrome and even parity is clean. A word with
odd parity is corrected when its syndrome is zero, a power of two or the
position of a data bit. Every other word is uncorrectable. An unprogrammed
word (all zero) is a valid codeword.

Bit 55 of the data is the word type. A header word has type 1 and a data word
type 0. The header fields are listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 55
     - TYPE
     - 1
   * - 54:47
     - MARKER
     - 0xA5
   * - 46:41
     - COUNT
     - Data words of the insertion, 1 to H - 1 - i for a header at word i
   * - 40:32
     - Reserved
     - 0
   * - 31:0
     - CRC
     - CRC-32C of the data words

The CRC is CRC-32C (reflected polynomial 0x82F6_3B78, initial value
0xFFFF_FFFF, final XOR 0xFFFF_FFFF) over the 56 data bits of each data word
in word order, bit 0 first. A data word holds one or two repair records, as
the next table shows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 55
     - TYPE, 0
   * - 54:40
     - Reserved, 0
   * - 39:20
     - Second record, or zero where the word holds one record
   * - 19:0
     - First record

A record has the fields below. The VALID bit is set in every record, so a
record for memory 0, spare row 0 and address 0 is still a nonzero word, and
neither a header nor a data word can be blank.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 19
     - VALID
     - 1
   * - 18:11
     - MEMORY
     - Memory index, group x memories per group + memory in group
   * - 10:9
     - SPARE
     - 0 and 1 for spare rows 0 and 1, 2 and 3 for spare column groups 0 and 1
   * - 8:0
     - ADDRESS
     - Row address, or the column group in bits 2:0

An insertion is a header word followed directly by its COUNT data words. Each
programming run appends one insertion after the last word of copy A with any
blown bit. Words that a cut-short run left behind stay in the image: a header
word reserved but never written reads as zero, and its data words read as
data words with no header in front of them.

19.2 Power-Up Load
------------------

The load starts by itself when ``rst_n`` is released, and again when
software writes LOAD to CTRL. A LOAD write is refused while any BIST group
runs a transparent test (section 18.8.8), because a record that reaches a
chain in mid-test remaps words under test and loses their data. The refusal
is counted in LOAD_REFUSED. The power-up load is never refused, because no
group can be busy at the release of ``rst_n``. It scans copy A from word 0 to word H - 1,
expecting a header at each word that is not part of an insertion already
taken or skipped (a header position). A word is uncorrectable or decodes as
in section 19.1. A blank word has no blown bit, that is it reads as zero
before decoding. A skippable word is one whose decoded data has TYPE 0 and
bits 54:40 zero, which covers a blank word and every data word. A valid
header at word i has TYPE 1, MARKER 0xA5, reserved bits zero and a COUNT of
1 to H - 1 - i. The rules at header position i are these:

1. Word i of copy A is read. Where it is uncorrectable, word i of copy B is
   read and stands for the position. Where both are uncorrectable, the load
   fails.
2. A skippable word is passed over, and the scan goes on at word i + 1. This
   skips the words that an interrupted run left behind.
3. Where copy A's word is readable and not skippable, word i of copy B is
   read as well, so the position has a header word from each copy.
4. Where neither header word is valid, the position is passed over when
   copy B's word is blank, because the run that wrote it never reached copy
   B's header. The load fails otherwise.
5. Otherwise the data words i + 1 onward are taken in at most two passes.
   The first pass uses the valid header with the smaller COUNT, copy A's
   where the two are equal, and takes each word from copy A, or from copy B
   where copy A's is uncorrectable. The second pass uses the other valid
   header, or the same one where only one is valid, and takes each word from
   copy B, or from copy A where copy B's is uncorrectable. The load fails
   where both copies of a word are uncorrectable. A pass stops at the first
   word it takes that is blank or not skippable and misses, because every
   data word of an intact insertion is skippable and holds a record.
6. The insertion is accepted by the first pass whose CRC matches the CRC
   field of the header that the pass uses, and the scan goes on after its
   last data word.
7. Where both passes miss and copy B's header word is blank, the header is
   torn. The scan goes on at the word at which the first pass stopped, or
   after the words of the pass where it did not stop. The
   load fails where both passes miss and copy B's header word is not blank.

The second pass reuses the words of the first pass that came from copy B,
and takes copy A's word from the first pass where copy B's is
uncorrectable, reading it where the first pass stopped before it. A word is
therefore read twice in a load only after a torn header, where the scan
goes back to the word at which the first pass stopped and reads it again in
each copy that its header position reads.

A torn header is left by a programming run that was cut while it burned
copy A's header word. The run had written its data words to both copies and
had not yet started copy B's header (section 19.3), so copy B's header word
is blank and the data words are skippable. The torn word holds any subset of
the header's bits. It may read as uncorrectable, as skippable, as an invalid
header, or, after a miscorrection, as a valid header with a wrong COUNT and
CRC. Rules 1, 2 and 4 pass over the first three. In the last case the
passes miss, and rule 7 goes on at the first word that is not skippable,
which is the header of the next insertion where the wrong COUNT reaches
into it. Both passes stop at that header, so the wrong COUNT costs no read
beyond it. The insertion of the torn header is not applied, and a later run
writes its spares again.

A failed load applies no record at all. It sets ``load_done`` and
``load_fail`` together and raises the LOAD_FAIL interrupt. After a complete
scan the accepted records are broadcast in image order, so a later record for
the same spare overrides an earlier one. ``load_done`` rises once the last
record has had ``mems_per_group + 2`` cycles to reach its repair register.
Both outputs clear when a new load starts.

Corrected and uncorrectable words are counted per copy in the ERRORS
register, and the accepted insertions, records and fallbacks in LOAD_INFO. An
insertion accepted with copy B's header in the first pass, or by the second
pass, is a fallback and sets FALLBACK in STATUS.

Every load keeps the following rules, whatever the errors in the array, and
they can be checked at the ports alone:

- A record is applied only by a load that ends with ``load_fail`` clear, and
  only as part of an insertion whose data words match the CRC field of the
  header that gave their COUNT.
- Every read is at a fuse address below ``fuse_bits / 64``. No word is read
  twice except after a torn header, where the word at which the scan goes
  on is read once more in each copy. A load of an image without torn
  headers reads at most ``fuse_bits / 64`` words (64 in the large build, 16
  in the small build), and each torn header adds at most two reads.
- Take an image of complete insertions in which each header word has at most
  four bit errors in each copy, and each data word at most two in each copy
  and at most one in one of them. The load then either applies every record
  of the image with ``load_fail`` clear, or applies none with ``load_fail``
  set. Where only one copy of each header word has errors, the load applies
  every record. Where copy A's header word of an accepted insertion has two
  to four bit errors, FALLBACK is set.

The last rule holds because a header word with two to four bit errors is
either uncorrectable or decodes with one to four data bits changed. It then
keeps TYPE 1 or one of the four ones of its MARKER, so it is never
skippable, and its COUNT, CRC or fixed fields differ from the intact header.
A wrong header passes the CRC check only by a CRC-32C collision.

19.3 Programming
----------------

Software starts a run by writing PROGRAM to CTRL. The write is refused while
the controller is busy, before the first load has finished and after a load
that failed, because only a good load tells which spares the image holds. A
run is allowed while a BIST group runs a transparent test, because its
collect only reads the chains. A
run has these steps:

1. Collect. ``collect_start`` is pulsed and every chain streams its enabled
   spares. The controller takes one record per cycle, lowest group first
   among the records offered in that cycle, so the order of the records in
   an insertion is free. It keeps the records whose spare the image does not hold. A spare that
   the image already enables is never written again, even with a new
   address.
2. Capacity. The new records are packed two to a word. Where they need more
   than the H - 1 - F words left after the first free word F, the run ends
   with FULL set and nothing is written.
3. Data words. The data words are written to copy A at words F + 1 onward,
   then to copy B at the same words. The CRC is formed on the way.
4. Read-back of the data words. Each word is read back from both copies.
   Where neither copy decodes to the intended word, the run ends with
   PROGRAM_FAIL set and no header is written, so the words are skipped by
   every later load.
5. Headers. The header is written to copy A at word F, then to copy B, and
   both are read back. Where neither decodes to the intended header,
   PROGRAM_FAIL is set.
6. The new spares are marked as held, and the first free word moves past the
   insertion.

The first free word is one past the last word of copy A with any blown bit,
as read by the last load, and copy A is searched alone because every word is
written to copy A before copy B. A reset or power loss at any point of a run
leaves either no header, a torn header in copy A with a blank header in copy
B, or a complete header in copy A. The load rules of section 19.2 then skip
the insertion or apply it whole. A word of one copy with a single bit that failed to blow still reads
back correctly and is counted in PROGRAM_INFO.

19.4 Ports
----------

The unit runs on ``clk`` and resets with ``rst_n``. ``fuse_req_t`` and
``fuse_rsp_t`` are the build's eFuse port types, ``cfg_req_t`` and
``cfg_rsp_t`` the configuration bus types. G is the number of BIST groups and
M_W the width of a memory index within its group.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``fuse_req``
     - out
     - ``fuse_req_t``
     - Read or burn request with word address and write data
   * - ``fuse_rsp``
     - in
     - ``fuse_rsp_t``
     - Ready, read valid and read data
   * - ``rec_valid``
     - out
     - G
     - Record for the chain of one group, one-hot
   * - ``rec_ready``
     - in
     - G
     - The chain takes the record
   * - ``rec_mem``
     - out
     - M_W
     - Memory within the group
   * - ``rec_elem``
     - out
     - 2
     - Spare, coded as SPARE in section 19.1
   * - ``rec_addr``
     - out
     - 9
     - Spare address, the enable is implied
   * - ``collect_start``
     - out
     - 1
     - One-cycle pulse to every chain
   * - ``collect_busy``
     - in
     - G
     - Chain still streaming, low marks the end
   * - ``col_valid``
     - in
     - G
     - Enabled spare from a chain
   * - ``col_ready``
     - out
     - G
     - The controller takes it, one group per cycle
   * - ``col_mem``, ``col_elem``, ``col_addr``
     - in
     - G x (M_W, 2, 9)
     - Fields of the spare
   * - ``cfg_req``
     - in
     - ``cfg_req_t``
     - Configuration bus request
   * - ``cfg_rsp``
     - out
     - ``cfg_rsp_t``
     - Configuration bus answer
   * - ``load_done``
     - out
     - 1
     - The last load has finished, drives ``repair_done``
   * - ``load_fail``
     - out
     - 1
     - The last load applied nothing, drives ``repair_fail``
   * - ``transparent_busy``
     - in
     - 1
     - A BIST group runs a transparent test. A LOAD write is refused while
       it is high
   * - ``irq``
     - out
     - 1
     - Enabled interrupt pending

The record and collect ports follow the writer and collect ports of
``sw_repair_chain``, whose ``wr_enable`` is tied high for the controller. A
record and a collected spare are held until taken.

The eFuse port carries one operation at a time. A request is held until
``ready`` is high, and is taken in that cycle. For a read, ``rvalid`` is high
for one cycle exactly L cycles after the cycle in which the read was taken,
with ``rdata``. For a burn, ``ready`` stays low until the blown bits are
final. ``ready`` is low from the cycle after a request is taken until the
operation ends. The largest read latency L that the design allows is 150
cycles.

19.5 Registers
--------------

The fuse window starts at 0x60000. The access rules of section 13.1 apply,
and a refused start completes with PSLVERR. The registers are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - CTRL
     - WO
     - [0] LOAD, [1] PROGRAM. Refused while BUSY, both at once, PROGRAM
       while LOAD_DONE is clear or LOAD_FAIL is set, or LOAD while
       ``transparent_busy`` is high
   * - 0x004
     - STATUS
     - RO
     - [0] BUSY, [1] LOAD_DONE, [2] LOAD_FAIL, [3] PROGRAM_DONE,
       [4] PROGRAM_FAIL, [5] FULL, [6] IMAGE_VALID, [7] FALLBACK (LOAD_INFO
       [23:16] is not zero), [15:8] first free word. PROGRAM_DONE is set at
       the end of every programming run, also one that ends with
       PROGRAM_FAIL or FULL
   * - 0x008
     - IRQ_STATUS
     - W1C
     - [0] LOAD_DONE, [1] LOAD_FAIL, [2] PROGRAM_DONE (set at the end of
       every programming run, also one that ends with PROGRAM_FAIL or FULL),
       [3] PROGRAM_FAIL, [4] FULL
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - Same bits as IRQ_STATUS, reset 0
   * - 0x010
     - ERRORS
     - RO
     - Words read in the last load: [7:0] corrected in copy A, [15:8]
       corrected in copy B, [23:16] uncorrectable in copy A, [31:24]
       uncorrectable in copy B
   * - 0x014
     - LOAD_INFO
     - RO
     - [7:0] insertions accepted, [15:8] records broadcast, [23:16]
       insertions accepted as a fallback, [31:24] words read
   * - 0x018
     - PROGRAM_INFO
     - RO
     - [7:0] spares collected, [15:8] new records, [23:16] words corrected
       on read-back, [31:24] header word of the last run
   * - 0x01C
     - LOAD_REFUSED
     - RO
     - [7:0] LOAD writes refused because a BIST group ran a transparent
       test, saturating at 255, cleared only by ``rst_n``
   * - 0x020
     - IMAGE_INDEX
     - RW
     - [5:0] array word ([3:0] in the small build). A write starts a raw read
       and is refused while BUSY
   * - 0x024
     - IMAGE_LOW
     - RO
     - Bits 31:0 of the raw word, valid once IMAGE_VALID is set
   * - 0x028
     - IMAGE_HIGH
     - RO
     - Bits 63:32 of the raw word

The counters saturate at 255. They clear when a load or a run starts,
except LOAD_REFUSED, which keeps its count until ``rst_n`` so that a refusal
is not lost when a later load starts. It counts only refusals caused by a
transparent test, and a LOAD refused for another reason as well (BUSY, or
PROGRAM in the same write) is counted too where ``transparent_busy`` is
high. The count has been incremented when the refused write is answered. ERRORS
and the words read of LOAD_INFO count reads, so a word that a load reads
again after a torn header (section 19.2) is counted at each read. LOAD,
PROGRAM and a raw read all set BUSY, and BUSY is set from reset until the
power-up load ends. Every field that an operation changes, in STATUS and the
other read-only registers, is final in the cycle in which BUSY clears, so the
first read that shows BUSY clear also shows the result. The IRQ_STATUS bit
that ends the operation is set one cycle later.

19.6 Power-Up Time
------------------

The target is that, in the large build, power-up repair finishes within
12,000 cycles of the release of ``rst_n`` with every memory repaired. A word
read costs L + 3 cycles, because the next request is issued three cycles after
``rvalid``. The broadcast needs about four cycles per data word with the
chains ready, and the drain ``mems_per_group + 2`` cycles. A full image with
copy A readable is 33 reads (both header words and 31 data words), and with
copy A uncorrectable at every word 64 reads. No load of an image without
torn headers reads more than 64 words (section 19.2), so at L = 150 the
worst case is about 64 x 153 + 4 x 31 + 34, or 9,950 cycles. Each torn
header adds at most two reads, or 306 cycles.

The unit testbench measures the time from the release of ``rst_n`` to
``load_done`` in the large build at L = 150, with the chains ready on 70% of
cycles, and fails above 12,000 cycles. It prints
``POWERUP_CYCLES: <n>`` for the slower of the two images. The figures below
come from the unit run ``fuse_large`` of ``make test`` with seed 1.

.. list-table::
   :header-rows: 1

   * - Image
     - Reads
     - Cycles
   * - Full, copy A clean
     - 33
     - 5,231
   * - Full, copy A uncorrectable in every word
     - 64
     - 9,968

19.7 Verification
-----------------

The unit testbench ``tb_fuse`` runs in the simulator and in Verilator for
both builds. It has its own encoder, decoder, CRC and loader written from
sections 19.1 and 19.2, an eFuse model and a model of the chain side that
records every broadcast record and streams the enabled spares on a collect,
with random backpressure. After each load it compares every spare with the
reference loader, the flag, and the ERRORS, LOAD_INFO, FALLBACK and first
free word registers. The eFuse model keeps its bits across resets, can fail chosen
bits to blow, invert chosen bits on every read, blow a word's bits in a chosen
order, and stop a burn after a given number of bits and ask the testbench for
a reset.

The cases are listed in the table.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - Clean image of two insertions
     - All records applied
   * - Single-bit errors in both copies, in different words
     - Corrected from copy A, no data word of copy B read
   * - Double errors in copy A
     - Copy B's words used
   * - Double error in the same word of both copies
     - No record applied, flag set
   * - Blank image
     - H words read, nothing applied, no flag
   * - Three-bit miscorrection in a data word and in a header, header in
       copy A only, header and one data word in copy A only, miscorrection
       in both copies
     - Second pass from copy B accepted, half-written insertion taken from
       copy B's data words, then skipped, flag
   * - Record for memory 0, spare row 0, address 0, then a second insertion
     - Both restored by later loads
   * - Second insertion merged with the first
     - Appended at the first free word, both restored
   * - Full image
     - FULL set and the array unchanged
   * - Bits that fail to blow
     - Single bits corrected on read-back, a word lost in both copies gives
       PROGRAM_FAIL and no header
   * - Reset at every burn of a run, after 0, 1, 2, 3, 5, 9, 17 and all of the
       word's bits
     - The load applies the insertion whole or not at all, without a flag,
       and the repeated run is restored
   * - Torn copy A header with COUNT 1 to 4 and a wrong CRC before an
       insertion, built by hand (reference loader only)
     - Both good insertions applied, the reads counted by hand, a failed
       load where copy B holds the same header
   * - Reset after every bit of copy A's and copy B's header burn, with the
       bits blown lowest first, highest first and in a random order chosen
       so that some torn header reaches the next insertion, each followed by
       a later run of the same spares and one more and a load
     - The later insertion and every earlier one are applied, without a
       flag, the torn insertion is applied whole or not at all, and the
       reads stay within the bound of section 19.2
   * - Interrupted insertion (blank header word, headless data words) and
       a later run
     - The run appends after the headless words and both insertions load
   * - Run after an insertion at words 0 to 1, STATUS and PROGRAM_INFO
       sampled in the cycle in which BUSY clears
     - First free word, PROGRAM_DONE and PROGRAM_INFO already final
   * - Two runs before a load, spares enabled while the first run burns and
       the second run started right after BUSY clears
     - The second run writes only the spares the first did not hold, and
       nothing past its insertion
   * - Reset during a load, six times
     - The final load matches the reference
   * - Registers
     - Raw readback, refusals, interrupts
   * - Random images with gaps, headless words and errors (40)
     - Matches the reference
   * - Random images with three or four bit errors in one header word, in
       both copies (40), copy A only (20) or copy B only (20), and data
       words within the bound of section 19.2
     - Matches the reference, at most 2H words read, every record of the
       clean image or none with the flag, one damaged copy always restored,
       FALLBACK set where copy A's header was damaged
   * - Power-up time (large build only)
     - Section 19.6

19.8 Limits
-----------

These limits are known and not covered by the design:

- A header word with five or more bit errors can decode as a skippable word,
  so its insertion is lost without a flag. The rules of section 19.2 hold
  for up to four bit errors in a header word.
- A torn header is recognized through copy B's blank header word. Where
  copy B's header word of the torn insertion also has bit errors, or a data
  word of the torn insertion reads as not skippable (three or more bit
  errors in a copy), the load fails as for any other damaged header.
- Each torn header adds two reads to the power-up time (section 19.6), so
  an image with more than six torn headers can pass the 12,000-cycle target
  in the large build at L = 150.
- The power-up time of a full image has been measured against the chain model
  of the unit testbench only. At the top level, the test ``mem_smoke`` checks
  the bound of section 19.6 for a blank image only.

20 Features Not Present in This Release
=======================================

Every feature of this specification is present at the top level in this
release.
