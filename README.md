# Soapwort-PSN

Soapwort-PSN is a packetized scan and memory-repair subsystem for automotive
radar chips. This is release 1.0 with scan compression added in the nodes
and a transparent in-field March test added in the BIST groups.
A tester sends frames of scan packets over
a 32-bit (large build) or 8-bit (small build) packet bus. Every scan node
takes its slot of each packet, shifts its core's chains, compares the
responses on chip and returns them in the same bit positions of the egress
frame. All cores capture in one window, and only at the end of a pattern
whose frames all arrived intact, so a corrupted frame is reported as a
transport error and never becomes a silent wrong capture. BIST groups test
the embedded SRAMs, analyze their fails, load repairs into their repair ports
and keep the repair image in fuses.

```
 pkt_in ─► framer ─► sequencer ──command tree (shift, unload)──► node x N ─► core clock controllers
   ▲         │          │   ▲                                      │
 AXI4 source │          │   └──────────── status trees ────────────┤
             │          ▼                                          │
             │        egress ◄──────── reply OR tree ──────────────┘
             │          └─► output queue ─► pkt_out
 APB4 ─► registers ─── configuration bus ──► slot scheduler, nodes, BIST, fuse, source
 TAP  ─┘
```

## Features

- Frames of a sync word, a header with its own CRC-8, back-to-back packets
  that straddle bus words and a CRC-32C, with idle beats allowed anywhere.
- Framer with sync search at every beat boundary, a provisional first frame
  after a loss, a second tracker that takes over when the provisional frame
  was a false sync (also with a frame it has already passed), and
  missing-frame counts.
- Two slot map banks with write protection and validation, so nodes join or
  leave at a pattern boundary while the others keep shifting.
- Lockstep shifting of every node from one stimulus FIFO, padding of short
  chains, stream and compare modes, and one capture window for all cores.
- Responses unloaded in the command stream behind their shifts, so every node
  keeps a window of four packets and the lag after a capture window is held
  once, in the egress output queue.
- Scan compression in every node. A 32-bit ring generator and phase shifter
  feed the chains from up to CH_MAX input channels, and an X-masked XOR
  compactor returns 1, 2, 4 or 8 outputs, at most CH_MAX. Nodes in the
  compressed stream and compressed compare modes share a bank with stream
  and compare nodes at the same latencies. The X-mask is a bank register, so
  a node can join with a new mask while the other bank is in use. Each node
  holds its own X-masks of both banks, and the slot scheduler accepts or
  refuses every X-mask write under the bank rules and forwards it to the
  nodes on one narrow write bus.
- Per-chain and per-output saturating fail counts and a 32-entry fail log per
  node whose entries say whether they hold chain or output fails, committed
  only for frames that passed their CRC.
- Egress frames with response bits in owned positions, the ingress bits
  elsewhere, a status header that reports every frame verdict and capture
  outcome exactly once, and a new CRC-32C. A record that no mirrored frame
  carries (pins given up at a partial sync word or header, a second
  adoption after one false frame) leaves in a record frame of its own, so
  the record queue never grows without bound.
- APB4 register port and an IEEE 1149.1 TAP whose segment-insertion bits reach
  every node, every BIST group window and the global registers. The mailbox
  handshake to the main clock is resynchronized after every `rst_n`, so an
  operation reported lost is never performed afterwards and every result
  reaches its own mailbox.
- An in-system source, an AXI4 read manager that fetches frames from memory,
  checks their header and CRC, refetches failing frames and feeds the framer,
  taking over the input only while no pin frame is in progress. Pins that
  send no beat inside a frame for PIN_TIMEOUT cycles while a run waits are
  given up, and the framer completes what it holds with fill beats and
  reports the cut.
- Both resets assert asynchronously and release through a synchronizer in
  their own clock domain.
- Eight (large) or two (small) BIST groups with a microcoded March sequencer,
  repeat-to-confirm, redundancy analysis (BIRA) over two spare rows and two
  spare column groups, and repair register chains that drive every memory's
  repair port. CTRL.ABORT ends a run in either mode.
- A transparent in-field March test that keeps memory contents. The group
  takes each memory from its functional owner by a four-phase hold
  handshake with one programmable limit, runs a prediction phase and the
  March program transformed so that every word ends at its starting value,
  compares two 32-bit signatures, and gives the memory back with `intact`
  telling the owner whether its contents survived. A fuse load is refused
  while any group runs it, and an abort completes the element and restores
  the contents.
- A fuse controller that keeps the repair image in two SEC-DED protected
  copies, loads it at power-up, falls back to copy B header by header,
  appends later repairs and passes over a header that a cut programming run
  left torn, so a later insertion still loads.

## Builds

| Parameter                            | Large build | Small build |
|--------------------------------------|-------------|-------------|
| Packet bus width                     | 32          | 8           |
| Scan nodes                           | 48          | 6           |
| Chains per node                      | 64          | 32          |
| Channels per compressed node, CH_MAX | 8           | 4           |
| Widest packet (bits)                 | 4,096       | 1,024       |

The file lists `rtl/sw_psn_large.f` and `rtl/sw_psn_small.f` select the
build. The top module is `sw_psn`.

## Documents

| Document                  | Content                                         |
|---------------------------|-------------------------------------------------|
| `doc/interface.rst`       | Ports, frame format, registers, behaviour       |
| `doc/design.rst`          | Microarchitecture and unit boundaries           |
| `doc/design_review.rst`   | Review findings, fixes and covering tests       |
| `doc/test_plan.rst`       | Features, tests, cover points and coverage      |
| `doc/synthesis.rst`       | Constraints, macros and synthesis results       |
| `dv/murphi/README.rst`    | Model checking of the frame link, capture window and TAP crossing |
| `formal/README.rst`       | Formal proofs                                   |
| `dv/mutants/README.rst`   | Mutant table and results                        |
| `include/sw_regs.h`       | Register header for software                    |
| `tools/README.rst`        | Which tool runs each step, and tool versions    |

## Running

The test command, which CI runs, is:

```
make lint test elab coverage formal mutants
```

`.ci/run` calls these six targets one after another, each as `make -k
<target>`, goes on past a failing one and prints the wall time and exit code
of each. It fails when any of them fails.

CI time was brought down by removing repeated work, not checks. Coverage
runs every small-build top-level test and, on the large build, only the
four tests whose points the small build does not reach (`compress_modes`,
for example, needs the eight outputs that only CH_MAX of 8 allows). The
unit benches, whose points the top-level runs reach, the large-build twins
of small-build tests and a second seed are left out of coverage, each
listed with its reason in `dv/coverage/not_run`, and all of them still run
in `make test`. The large coverage model is compiled at -O0 because it
runs four tests, each mutant
is compiled and run in one simulator call, and every target starts its
longest runs first from `dv/run_times.list` (`make run-times` rewrites it
from a full run). CI time is discussed in Known Issues, item 9.

Every target writes below `build/` (set `BUILD=dir` to move it). The tools
behind each step, and their versions, are listed in `tools/README.rst`.

| Target            | Action                                                     | In CI |
|-------------------|------------------------------------------------------------|-------|
| `make lint`       | Verilator `-Wall` and slang on both builds, and the Verible format check of their RTL | yes |
| `make test`       | Top-level and unit test lists in the simulator, in parallel, from random initial state | yes |
| `make elab`       | Synthesis reads both builds and refuses latches, loops and driver faults | yes |
| `make mutants`    | Runs every mutant of `dv/mutants/mutants.tsv` against its test | yes |
| `make efficiency` | Bus efficiency on the large build                          | no    |
| `make campaign`   | 2,000-frame bit-error campaign on the large build          | no    |
| `make powerup`    | Full-image power-up repair time on the large build         | no    |
| `make bira-rate`  | Redundancy analysis repair rate over 2,400 random maps     | no    |
| `make mem-campaign` | Memory repair rate over random fault maps at the top level, small build | no |
| `make infield-campaign` | Transparent and destructive March tests over the same random contents and fault maps, small build (`INFIELD_MAPS`, default 400) | no |
| `make model`      | Murphi models of the frame link, capture window and TAP crossing | no    |
| `make coverage`   | Line and branch coverage in Verilator, and cover points    | yes   |
| `make formal`     | Proofs of framer relock, slot bit accounting in every mode and node mode lockstep | yes |
| `make synth`      | Full-size synthesis of both builds at the slow corner      | no    |
| `make synth-unit` | Synthesis of one unit alone (`UNIT`, `UNIT_LIST`) at the slow corner | no |
| `make pnr`        | Synthesis, layout at the slow and fast corners and equivalence of each routed netlist, for the small build whole and the large build unit by unit, then `make gate` on the small build's netlist | no |
| `make gate`       | Small-build netlist in the simulator from X: the test `basic` and the reset test from X | no |
| `make equiv`      | Equivalence of one netlist (`UNIT`, `UNIT_LIST`, `NETLIST`, `STAGES`) with its RTL | no |
| `make equiv-units` | Synthesis and equivalence of each large-build unit alone | no |
| `make run-times`  | Rewrites `dv/run_times.list` from the last test and coverage runs | no |
| `make check-tools` | Fails when a command that CI calls is not on the path | yes, ahead of the test command |

Synthesis with `SYNTH_STAGES=1` also writes the stages folder that guides
the equivalence check.

Runs listed in `dv/known_failures.list` are reported apart and do not fail
`make test`.

## Measured Results

Each figure below names the make target that measured it. Targets from the
requirements are shown beside the figure. Figures marked release 1.0 were
measured on release 1.0 (commits a25bd69, f1d0cce, 903f7b7, c561b68 and
58bc8f8, as recorded at the release) and come from units and runs that the
later work did not change. `make efficiency`, `make campaign` and the
`shift_seq` layout were measured with scan compression on commit 75f684b,
and the node equivalence on 6db0bd2. The framer's timing change since then
was proved equal to the framer before it from reset (synthesis document,
section 5), and these runs were not made again. The figures of the X-masks
held in the nodes and of the transparent test name their commit. The
`.ci/run` figures (coverage, mutants, formal proofs and the tests of `make
test`) come from one run of `.ci/run` on commit 1e1282b in a fresh clone
with an empty HOME, in which every target passed and `make test` ended with
321 passed, 0 failed and the one listed known failure. The commits after it
change documents only.

| Figure                                   | Measured                     | Target        | Make target       |
|------------------------------------------|------------------------------|---------------|-------------------|
| Bus bits carrying scan data (13, 7 and 29 chains, P = 49, 256-word frames, cores at 4 cycles) | 98.69 % | at least 97 % | `make efficiency` |
| Bit-error campaign, large build (2,000 frames) | 150 corrupted, 150 flagged, no capture on a corrupted pattern, worst relock 2.00 frame lengths | every corrupted frame flagged, relock within 2 frame lengths | `make campaign` |
| Bit-error campaign, small build (2,000 frames), release 1.0 | 158 corrupted, 158 flagged, worst relock 1.66 frame lengths | as above | `make test` (`campaign small`) |
| Bit-error campaign with compressed nodes, small build (300 frames) | 28 corrupted, 28 flagged, no capture on a corrupted pattern | every corrupted frame flagged | `make test` (`campaign_compress small`) |
| BIRA repairs of maps that the exhaustive search can repair, unit testbench, release 1.0 | 1,630 of 1,630 (100 %), no unsafe repair | at least 99 % | `make bira-rate` |
| Memory repair at the top level, small build, 1,007 random maps with fails, release 1.0 | 865 of 865 repairable maps repaired (100 %), no unsafe repair | at least 99 % | `make mem-campaign` |
| Power-up repair, large build, full image (62 records), copy A uncorrectable in every word, read latency 150 cycles, release 1.0 | 9,960 cycles | within 12,000 cycles | `make powerup` |
| Small build synthesis at the slow corner, commit e2cf475 | 263,700 cells, 49,225 flops, 18 SRAM macros, worst `clk` setup slack 0.929 ns, no failing endpoint (4.702 ns without wires), `tck` 9.754 ns | 0 ns or more | `make synth-small` |
| Large build synthesis at the slow corner, commit e2cf475 | 2,582,844 cells, 451,362 flops, 18 SRAM macros, worst `clk` setup slack 0.819 ns, no failing endpoint (4.702 ns without wires), `tck` 9.751 ns | 0 ns or more | `make synth-large` |
| Scan node cells, large build (48 nodes) | 2,213,814 on commit e2cf475 with scan compression and the X-masks held in the nodes, from 2,075,978 in release 1.0 (6.6 % more) | at most 10 % more | `make synth-large` |
| BIST group cells with the transparent test, commit e2cf475 | small build 21,813 for two groups, 17.0 % more than 18,636 on 75dc222 (missed, known issue 59); large build 111,511 for eight groups, 13.0 % more than 98,659 on ec4fda9 | at most 15 % more | `make synth-small`, `make synth-large` |
| Slot scheduler alone, large build, X-masks in the nodes, commit 9b0cd26 | 28,765 cells, 4,947 flops, 2,988 port bits, from 55,517 cells, 11,046 flops and 9,087 port bits on ec4fda9 | | `make synth-unit` |
| Transparent run of a 512 x 8 memory under the reset program, one background, large build | prediction 20,480 cycles, test 53,248 cycles, as the specification gives | exact | `make test` (`transparent_cycles large`) |
| In-field campaign, small build, 400 maps (300 with faults, 100 fault-free), March C- with one random background, commit 8978b1d | transparent run fails 300 of 300 faulty maps (100 %), destructive run 300 of 300, no fault-free memory fails or loses a word | no target, figure only | `make infield-campaign` |
| RTL line and branch coverage, both builds merged | 97.8 % of lines, 97.7 % of branches after exclusions, 71 of 72 cover points hit (every transparent result, abort point and hold wait among them) and `c_compress_masked_x` listed as unreachable in two states (known issue 41), on every small-build top-level run, four large-build runs and `bist_example` (the runs left out are listed with their reason in `dv/coverage/not_run`) | 90 % each, every cover point | `make coverage` |
| Mutants (38 rows: 30 drawn at the release, 4 on the compression lines and 4 on the transparent test's lines) | 32 killed, 4 proved equivalent, 2 waived in the run on 1e1282b | every mutant killed or proved, at most 2 waived | `make mutants` |
| Gate-level test `basic`, small-build netlist of the `small` layout run, commit e2cf475 | passes, 13,520 cycles and 39 egress frames as in RTL | passes | `make gate` |
| Control outputs after reset from X, small-build netlist of the `small` layout run, commit e2cf475 | none unknown, with either reset released first | every control output known | `make gate` |
| Equivalence of the routed small build with its RTL, commit e2cf475 | equivalent, 5,585 compare points (2,357 outputs, 3,228 macro pins), 169 s | equal | `make pnr` (`PNR_RUNS=small`) |
| Equivalence of the routed large-build units with their RTL | every one of the eleven unit runs equivalent, among them the node with 233 compare points in 19 s (commit e2cf475) | equal | `make pnr` |
| Equivalence of synthesized large-build units with their RTL, release 1.0 | 11 of 11 equivalent | equal | `make equiv-units` |
| Formal proofs | framer relock to depth 44 (frames of COUNT zero) and 60 (one 64-bit packet, false sync in payload), noise up to 13 cycles in both, CRC lemma by k-induction at every depth, slot bit accounting to depth 15 for uncompressed and for compressed maps, node mode lockstep to depth 200 (CH_MAX 1) and 150 (CH_MAX 2), all pass, 94 s in `.ci/run` on 1e1282b with the checks side by side | | `make formal` |

`make pnr` lays out the small build whole and the large build unit by unit
(its trees, reset synchronizers and top-level glue are not laid out). Every
run was made again on the final RTL of the mends to the TAP crossing, the
framer, the egress records and the redundancy analysis: `small` and
`framer` on commit e2cf475, and the other units on commits 6eeacc7 and
e2cf475, between which only two framer files changed. Each run has every
net routed, no router DRC violation, positive setup and hold slack at the
slow and fast corners after extraction, and a routed netlist proved equal
to its RTL (`make pnr`, check `pnr: pass`). The `small` run meets hold with
a hold repair margin of 0.4 ns. The two clk/tck handshake data buses are
bounded to one `clk` period and meet it with 10.51 ns of slack or more in
`small` and 9.48 ns or more in `tap_cfg`. Each time is that of synthesis
and layout on 4 cores of a machine shared with other runs.

| Run | Part | Cells | Macros | Area (um2) | Setup slow / fast (ns) | Hold slow / fast (ns) | Time (s) |
|-----|------|-------|--------|------------|------------------------|-----------------------|----------|
| `small` | small build, whole (commit e2cf475) | 348,374 | 18 | 6,644,416 | 2.560 / 6.472 | 0.648 / 0.311 | 372 |
| `node` | large build, one scan node (commit e2cf475) | 50,811 | 0 | 766,896 | 3.392 / 6.572 | 0.282 / 0.176 | 74 |
| `bist_group` | large build, one BIST group with BIRA (commit 6eeacc7) | 19,033 | 0 | 252,127 | 6.300 / 7.742 | 0.297 / 0.194 | 31 |
| `repair_chain` | large build, one repair chain (commit e2cf475) | 7,434 | 0 | 123,454 | 4.641 / 4.851 | 0.242 / 0.193 | 32 |
| `fuse_ctrl` | large build, fuse controller (commit e2cf475) | 23,772 | 0 | 368,719 | 3.851 / 4.515 | 0.329 / 0.196 | 45 |
| `framer` | large build, framer (commit e2cf475) | 8,470 | 0 | 126,926 | 2.786 / 4.085 | 0.268 / 0.199 | 41 |
| `shift_seq` | large build, sequencer (commit 6eeacc7) | 56,273 | 12 | 1,775,227 | 5.596 / 7.519 | 0.190 / 0.130 | 65 |
| `slot_sched` | large build, slot scheduler (commit e2cf475) | 35,290 | 0 | 511,109 | 4.649 / 7.131 | 0.328 / 0.194 | 65 |
| `egress` | large build, egress (commit 6eeacc7) | 45,035 | 4 | 1,013,746 | 5.855 / 7.564 | 0.210 / 0.174 | 67 |
| `axi_src` | large build, in-system source (commit e2cf475) | 7,813 | 2 | 399,060 | 4.258 / 4.691 | 0.239 / 0.182 | 38 |
| `tap_cfg` | large build, TAP side (commit 6eeacc7) | 30,167 | 0 | 491,898 | 5.872 / 7.983 | 0.436 / 0.199 | 39 |
| `regs` | large build, register block (commit e2cf475) | 3,552 | 0 | 55,533 | 4.588 / 7.012 | 0.312 / 0.196 | 32 |

The campaign counts a frame as flagged when its record reports CRCE or ADOPT,
or when it is counted in a later record's missing count. doc/synthesis.rst
gives the synthesis figures per unit and per node submodule.

## Known Issues

Each line is a missed target, a feature not yet built, a failing or missing
check, or a weakness found by a probe or by reasoning.

1. Setup timing in `make synth` is met in both builds on commit e2cf475,
   the small build with 0.929 ns and the large build with 0.819 ns, with no
   failing endpoint (`make synth-small`, `make synth-large`). It has taken
   attempts before. The framer's missing count was formed at stage 2
   (-0.250 ns on ec4fda9), the redundancy analysis record register is
   loaded in every check cycle, and a node registers its stage 3 X-mask
   from the stage 2 bank (-0.291 ns on 4b810f2). The framer's delay line got
   a one-hot read position after its gap change missed by 0.608 ns in the
   small build (43ccc12). On the commit before the TAP crossing's mend the
   large build missed by 0.040 ns at one endpoint of the in-system source
   (`next_frame_addr`), whose RTL did not change, and met on the next two
   runs. Slack moves by more than 2 ns between synthesis runs of units whose
   RTL did not change, because synthesis trades spare time for area across
   the whole design (synthesis document, section 5). Every routed run of
   `make pnr` has more than 2.5 ns of setup slack at the slow corner.
2. `make pnr` runs no antenna check and no DRC or LVS of the GDS beyond the
   router's own DRC. It lays out the large build unit by unit, without its
   distribution and merge trees, reset synchronizers and top-level glue, and
   the unit runs time their ports against the chip's port budget rather than
   their real neighbours. The large build is proved equal to its RTL unit by
   unit only (`make equiv-units`, `make pnr`), which leaves its top-level
   glue unproved.
3. The node's cell count fell by a third, not by half as the response path
   change set out to do: 220,667 to 144,131 cells for the six nodes of the
   small build and 3,068,096 to 2,075,978 cells for the 48 of the large
   build (`make synth`). The response window fell from 32 packets to 4. The
   32-entry fail log, the per-chain fail counts and chain lengths, the two
   banks' maps and the slot assembly make up the rest and are required
   features.
4. The sequencer holds 28,591 cells in the small build (`make synth-small`)
   and 12 SRAM macros in its large-build layout run (`make pnr`), against
   45,898 cells and 10 macros in the previous release, before the CUT flag
   joined its queues. The stimulus FIFO of 128 beats is built from flops
   because each of its banks is below the macro threshold.
5. `resp_record_queue_full` fails on the small build and is listed in
   `dv/known_failures.list`. Its bound reaches 7 waiting records (`make
   test`), because an empty frame takes 12 beats and 16 records need an
   egress lag of about 200 cycles, while the stimulus backlog that makes the
   lag stays below the 128-beat FIFO. The full record queue is reached on
   the large build (`record_queue_overflow`, simulator only).
6. In the large build the in-system source idles between frames when
   fetching cannot keep ahead, because memory and output both move one word
   per cycle: 211 idle cycles in 9 gaps (0 to 93) at a memory latency of 2
   cycles (`make test`, `src_large`, SOURCE_FRAME_GAP).
7. A TAP host that drives TMS in the first two TCK cycles after `trst_n`
   rises is ignored for those cycles, because of the release synchronizer
   (interface specification, resets).
8. The framer relock proofs in `make formal` are bounded. Frames of COUNT
   zero are proved to depth 44 (noise of up to 13 cycles after reset, which
   holds a frame forged in the noise), and frames of one 64-bit packet, the
   smallest that holds a false sync in payload, to depth 60 (noise of up to
   13 cycles). Both cut the trackers' CRC verdicts and assume that the
   tester's own frames pass. `make formal` proves that lemma by k-induction
   at every depth, on the 8-bit bus, for every bank with up to 256 payload
   bits. Other packet sizes, frames longer than 20 beats, idle cycles in the
   legal stream and a burst that hits a framer locked on the tester's frames
   are not covered by the relock proofs. A frame forged from noise that
   carries a SEQ the tester sends later defeats the two-frame bound, as the
   specification's SEQ rules allow.
9. CI time is at its half-hour target on eight cores and was not measured
   on two. `.ci/run` on commit 1e1282b, in a fresh clone with an empty
   HOME, took 1,799 s on eight cores that synthesis and layout runs shared
   for its first 22 minutes, of which lint 60 s, test 1,290 s, elab 2 s,
   coverage 265 s, formal 94 s and mutants 88 s. Its CPU time was not
   recorded. The run on 6b16da6 needed 27,021 s of CPU time, which on two
   cores is at least 103 minutes, against the target of 90 and close to
   CI's own limit of 120, and the top-level runs added since then take
   about 600 s of CPU time more. Large-build top-level runs hold most
   of the time, because the large build simulates at about 200 `clk`
   cycles per second, and no run may be dropped from `make test`. The
   simulator compiles the design again for every run, about 14 % of a
   large-build top-level run and 30 % of a small-build one, and neither its
   compile cache nor its batch mode can share that compile among runs that
   start from random two-state values, which are all but four runs of
   `make test` (tools datasheet, section 3).
10. The cover point `c_record_queue_full` is reached only on the large build
    (`record_queue_overflow`), whose full record queue the small build's
    stimulus cannot reach (item 5).
11. The TAP's idle guard (a request after a TAP reset meeting the `clk` side
    still busy) is tested only in the TAP unit testbench at a bus latency of
    600 cycles. At the top level a new request needs about 360 `clk` cycles,
    while the register block answers within 64, so the guard cannot be
    reached within the specification.
12. A fail presented to the redundancy analysis while allocation runs is
    tested only in the unit testbench (`bira_late`), because the BIST
    controller never presents one. The fuse writer competes with the
    analysis writer only at the repair chain's ports (`chain`), not through
    a BIST group.
13. A fuse header word with five or more bit errors can decode as a data
    word, so its insertion is skipped without a flag. The load rules hold
    for up to four bit errors. With three or four errors in both copies of a
    header the load fails and no repair is applied.
14. A programming run cut while copy A's header is burned leaves a torn
    header, whose partial COUNT can reach a later run's insertion after a
    miscorrection. The load goes on at that insertion's header and reads it
    again in both copies, so each torn header adds two reads to the power-up
    time. A torn header whose copy B header word or data words also have bit
    errors still fails the load. `fuse_torn_header` reaches the later
    insertion at one cut point per build, under a searched burn order, and
    the unit runs `fuse_small` and `fuse_large` at two and four.
15. A full fuse image holds 62 records in the large build and 14 in the
    small build, so at most that many memories are repaired at power-up. The
    power-up figure is for a full image.
16. Two mutants (M21, M22 in the in-system source) are waived as equivalent
    by reasoning, without a proof.
17. The large-build campaign's worst relock distance equals the two-frame
    limit (2.00 frame lengths, `make campaign`).
18. The reference model opens a pattern for a FIRST provisional frame when
    it is accepted, and a failed verdict leaves that pattern open and
    unclean, where section 7.1 of the interface specification ignores the
    failed frame's FIRST flag. The design does the same (`held_forged`). The
    specification does not say where the HUNT_LIMIT count starts when a
    frame adopted in LOCKED after a held frame fails its CRC, and the
    reference model re-examines, after a failed adopted frame, candidates
    whose header ends after its CRC, where section 6.4 hunts from the beat
    after that frame. No test reaches either case. The bank rule at the
    second tracker's boundary cannot be seen at the ports, because the hunt
    from the same beat takes a refused candidate again in the same cycle
    (`held_bank_rule`).
19. The older top-level tests leave 32 idle beats after a LAST frame, below
    the T_W of 40 that section 8.5 of the interface specification asks for
    where P < 3W/2 or frames are shorter than 256 beats. They pass, but
    outside the figure that the specification promises. The `resp_*` and
    compression tests leave 40.
20. After `rst_n` both banks are invalid, so a frame in the first accepted
    cycle can only be refused, and dropped beats at the two release edges
    cannot be seen at the top level.
21. The top-level memory tests put random fault maps only on memories with 2
    and 4 column groups. Memories with 8 column groups get one sparse map
    per group in `mem_march`. A run's operations are checked through access
    counts, word contents and read counts, not cycle by cycle, and the
    memory reference model shares the testbench memory model's address and
    fault functions.
22. Verilator misjudges a zero repetition before a delay in an assertion
    (`(!x) [*0:1] ##1 y`) and fired on a correct design, so the BIRA
    assertions use fixed delays.
23. The simulator once stopped a top-level run (`reset_mid_frame`, large
    build) with an internal fault and ran into the wall-clock limit. A rerun
    of the same run passed.
24. Gate-level simulation (`make gate`) runs one top-level test (`basic`,
    seed 1) at zero delay on the small build. The assertions inside the RTL
    modules are removed by synthesis and do not run there.
25. The reset test from X holds every input idle and known and checks the
    control outputs only, for 4,000 `clk` cycles after release.
26. With two clocks the equivalence check runs with its control rule off, so
    glitches on clocks and resets and clock crossings are not checked. Every
    proof is one-way (each power-up of the netlist acts as one of the RTL),
    with registers free rather than paired (`make equiv`).
27. The register race tests (`bank_write_at_accept`, `clear_with_commit`,
    `xmask_write_at_accept`, `bank_write_in_validation`) sweep a write over
    a fixed range of cycles around the event, and a clear that lands ahead
    of a frame's compare can only be told from one that lands after it by
    the order of the outcomes over the sweep. The X-mask and validation
    sweeps find the header acceptance and the end of validation only from
    the order of the outcomes, compared with a BANK_LIMIT or BANK_L write
    swept in the same way.
28. Synthesis estimates every wire from the area of the whole top, which
    makes its setup figures pessimistic for a large top: the small build has
    0.929 ns of slack with that estimate and 4.702 ns without wires
    (`make synth-small`, commit e2cf475), and the routed `small` run of
    `make pnr` has 2.560 ns at the slow corner, on a reset recovery path
    that synthesis does not time. The layout's timer and synthesis were seen
    to time one path of the same netlist 5.5 ns apart.
29. The router's DRC report holds at most 20,000 violations, so `make pnr`
    counts no more than that in a run.
30. With frames of one 64-bit packet, 14 cycles of noise that forge two
    overlapping sync words and headers, followed by a false sync at the end
    of the next tester frame's payload, keep lock away past two frame
    lengths (`make -C formal task-framer_relock-payload_noise` fails at step
    60, formal proofs document, section 3.8). No second tracker runs while the
    adopted forged frame runs, and after it fails the hunt starts behind its
    last beat (interface specification, section 6.4). Noise must forge two
    sync words and two headers for this, so the bit-error campaign does not
    meet it. The earlier case of one forged frame (section 3.7) is closed by
    holding the frame that the second tracker passes, and `held_forged`
    relocks within 1.60 (large) and 1.65 (small) frame lengths (`make
    test`).
31. In simulation a reset synchronizer whose last flop starts released,
    behind a reset input held low from time 0 with no falling edge, resets
    its domain only at the first clock edge. The testbenches drive a falling
    edge at 1 ns, so they are not affected.
32. The egress replay queue uses the sequencer's queue with two heads, whose
    eight-entry head buffer cost the large-build egress 224 cells and 0.073
    ns of setup slack over its former two FIFO banks, while the sequencer
    lost 461 cells (`make synth-unit`, unit runs).
33. The pin give-up tests (`pin_*`) read ACTIVE by polling the source's
    STATUS, so the bound of F + 12 cycles after the give-up is checked to
    within the two to three cycles of an APB read. Where PIN_TIMEOUT is
    below 8, a beat six cycles into the wait shows that the limit is 8 and
    not the register value. The give-up cases have no cover point, because
    the source's wait count and the framer's state at the pulse are not seen
    at the ports. Each test instead checks that the reference model's framer
    held the state that its stimulus aims at.
34. On the 8-bit bus a sync word and a header take 8 beats, and only beats
    inside a frame restart the pin wait count (interface specification,
    section 16.5). At a limit of 8 to about 12 a run that waits therefore
    gives up pins that send frames back to back, at the header of the next
    frame. The reference model then cuts that frame, because it takes the
    header in the cycle of its last beat. Whether the design reports such a
    header as a cut frame or as a header not yet checked is not settled by
    the specification, and no test drives the case (`pin_cut_short` starts
    its run inside a frame to avoid it).
35. The header check ends four cycles after a header's last beat, so the
    source learns only at the header's accept that the beats behind it fall
    inside a frame (interface specification, section 16.8,
    `pins_framed_late`). Pins can therefore be given up up to three cycles
    before those beats are known to be inside a frame. This needs a wait
    with no beat inside a frame for the whole limit, as on the 8-bit bus at
    a limit of 8 to 11 with frames back to back (item 34), and no test
    drives it.
36. The framer decides a pin cut once its candidate pipeline is empty, so a
    pin beat taken in the four cycles before the pulse delays the fill by up
    to five cycles. The takeover bound of F + 12 cycles (interface
    specification, section 16.5) held in the runs that measure it
    (`src_small`, `src_large`, SOURCE_PIN_CUT), but none of them has a frame
    whose header is accepted during that wait.
37. The framer change that applies the adoption waiver from one flag latched
    at the adoption was not proved equal to the framer before it: the
    equivalence check of the unit ended with no answer (exit 2), because the
    stored records no longer pair with the former registers. The split
    itself and the declaration of the delay-line entry were proved equal
    (`make equiv` of `sw_framer` against the former netlist). The framer
    unit benches, the top-level tests and the relock proofs pass on the
    change.
38. The coverage runs leave out the unit benches and the large-build runs of
    tests that also run on the small build (`dv/coverage/not_run`), so a
    line that only a unit bench or only the large build reaches can lose its
    coverage unnoticed while the totals stay above 90 %.
39. The slot bit proof covers compressed maps in its task `compress`
    (`make formal`) only with four chains, one channel and one output
    (CH_MAX of 1), P of 8 to 16 and L up to 7, to depth 15, which compares
    shifts 0 to 6 of a pattern. `compress_wide` (`make -C formal deep`,
    outside CI) repeats it with eight chains, two channels and P of 8 to 32.
    Both see the ring only through `scan_in`, so a wrong ring state that
    the chains' taps do not reach within those shifts is not caught.
    Channels 2 to 7 and chains beyond 7 are checked only by the harness's
    simulation run (small build, channels 0 to 3) and the top-level
    `compress_*` tests. `compress` does not check the uncompressed slot
    bits, which `prove` does.
40. The mode proof `node_modes` (`make formal`) is bounded. It reaches
    depth 200 with four chains and a CH_MAX of 1 and depth 150 with eight
    chains and a CH_MAX of 2, with P of 8 to 16 and L of 1 to 3. It leaves
    out chain lengths, the configuration bus, unload-only commands, skipped
    packets and the command tree, and it covers the cycles of `shift` and
    `capture_req` only.
41. The cover point `c_compress_masked_x` (a masked chain with an unknown
    `scan_out` in a compressed shift) cannot be hit in the coverage models,
    which hold two states (`dv/coverage/known_unhit`).
    `compress_xmask_join` and the node unit runs `node_xmask_small` and
    `node_xmask_large` check the case in the four-state simulator, and the
    node's assertions on unknown values act only in those runs.
42. `compress_capture` reaches a capture that follows the pattern's last
    shift directly only with LAST frames sent without the idle beats that
    the interface specification (section 8.5) asks for at P = W. With the
    idle beats kept, every capture waits for the frame's verdict. The test
    fails when no capture followed its last shift directly, which depends on
    the design's latencies rather than on a figure of the specification.
43. Each node counts its own shift index (interface specification, section
    8.2), so after an overrun or an adopted frame, and for a node not
    enabled in the frames since the last FIRST frame, the index departs from
    the packet number and a compressed node clears its ring at its own
    first shift. Only frames that lead to no capture are affected.
    `compress_random` on the small build with seed 2 checks a node not
    enabled in the earlier frames, but no top-level test checks a
    compressed node's stimulus after an overrun that skips every packet of
    a FIRST frame, or after a provisional FIRST frame that fails its CRC.
44. The node assertion `a_no_shift_in_ack` is stricter than section 8.3 for
    cores that break A_MAX. It fires on a core that holds `capture_ack` past
    T_TO while the next capture command clears the timeout with a shift in
    flight. The testbench cores keep within A_MAX.
45. The scan node alone misses `clk` by 0.734 ns at 19 endpoints in
    `make synth-unit UNIT=sw_node` (commit 9b0cd26, 0.129 ns before the
    X-masks moved into the node), on paths from its input ports through the
    map end and remaining pattern length adders, whose RTL did not change.
    Synthesis of the node alone times its ports against the chip's port
    budget, and the node meets `clk` in `make synth-large`.
46. A compressed node with a chain count of zero still has a slot of
    max(m, q) or m + 2q bits. A lower node that overlaps it therefore fails
    rule 5 before the node itself fails rule 3, where an uncompressed node
    without chains has an empty slot and overlaps nothing.
47. The top-level reference model and its pattern builder share one ring
    and compactor implementation, so an error common to both would pass the
    top-level tests. The unit testbenches of the compressor (`compress`)
    and of the node (`node`) have copies of their own.
48. The sequencer's window room check by equality with stored PSNs is
    proved equal to the subtraction before it for the issue module alone,
    by k-induction on both builds (`make -C formal seq-room`, outside CI
    because it takes the former module from the repository's history). The
    proof assumes that no more done packets are released than the window
    holds, which the design asserts (`a_done_held`) in simulation only.
    `make equiv` of `sw_shift_seq` against a netlist of the former RTL ended
    as not equal (exit 1) in both builds, on registers paired by name with
    no difference at a port, because the stored PSNs are new registers. The
    node's remaining pattern length change is proved equal to the node
    before it on both builds (`make equiv`, synthesis document, section 5).
49. A clear in the cycle in which a node counts a FIRST frame (interface
    specification, section 9.3) cannot be placed in one cycle from the
    ports, so only the node unit testbench (`node_small`, `node_large`)
    drives it, from three cycles before to three after. The other races of
    sections 5.3 and 9.3 are driven at the top level on both builds: a bank
    register write, an X-mask write or a commit while validation runs
    (`bank_write_in_validation`), a commit of both banks while one is in
    use or busy (`commit_both_one_refused`) and ERR_NODE after a failure of
    rule 1 or 2 (`err_node_early_rules`), and in the scheduler unit
    testbench.
50. The interface specification does not give the length of a bank's
    validation (only a bound of 256 cycles; 39 cycles were measured on the
    small build and 113 on the large), the cycle in which a register write
    takes effect relative to PREADY, when BANK_DONE is set, whether a bank
    register write clears ERR and ERR_NODE, or ERR_NODE after a validation
    that passes. The race tests compare outcomes with each other and check
    none of these.
51. After an abort in the test phase of a transparent run, `intact` is high
    once the restore element has run, but the signatures are not compared,
    so a faulty cell can leave a word changed with `intact` high
    (interface specification, section 18.8.6).
52. Where `hold_ack` falls after the last test request while `hold` is
    still high, the memory ends HOLD_LOST with `intact` low, although every
    word was restored (section 18.8.1).
53. `hold_ack` reaches the BIST group's request registers without a
    register of its own, so that a fall stops the next request. The owner
    must drive it from a flop.
54. A transparent run misses a fault that corrupts reads of the test phase
    only by signature aliasing, with a probability of about 2^-32. A
    reset of `rst_n` in mid-test leaves the memory's contents not
    guaranteed, and every repair register clears until the power-up load
    ends (section 18.8.8).
55. These transparent and abort meetings of section 18.12 are not driven by
    any test: an ABORT in the cycle a memory's record is written or taking
    effect once BUSY has cleared, a second ABORT while an abort completes,
    a LOAD and a START from the APB port and the TAP at once, an ABORT sent
    through the TAP during `trst_n`, a destructive abort during the main
    test (RESULT's spare bits and fail counts taken before it), and BUSY
    clearing within M + 4 cycles at a normal end.
56. The cover point `c_tp_abort_boundary` takes an abort at the first or
    last address of an element as an abort at an element boundary, because
    the boundary itself is not seen at the ports. The transparent tests
    accept STATUS.PHASE 1, 2 or 11 between two memories' turns, which
    section 18.9 does not name.
57. `make infield-campaign` uses March C- with one random background, which
    detects every injected fault in both modes (100 %), so its figure does
    not tell the transparent run from the destructive one.
58. The top-level model of destructive runs issues nothing for a
    BACKGROUNDS of zero, while section 18.4 now runs the solid background.
    No destructive test writes zero.
59. The BIST group misses its area budget after two attempts. With the
    transparent test it holds 21,813 cells for the two groups of the small
    build, 17.0 % more than the 18,636 of commit 75dc222 (`make
    synth-small`, commit e2cf475; 21,622 and 16.0 % on 8978b1d, before the
    redundancy analysis put its spare rows in address order), against at
    most 15 %. The large build's eight groups hold 111,511 cells, 13.0 %
    more than the 98,659 of ec4fda9 (`make synth-large`). About
    1,500 cells of each group are the transparent test's own logic, which
    weighs more in a group of 16 memories. The second attempt (commit
    4709a89) saved about 100 cells per group.
60. The pulse tests tell which operation was in progress at the reset only
    from the mailbox outcomes and the registers after the release, because
    the specification gives no cycle bound for it. A write that completed
    before the reset and is done again after the release looks like one that
    was pending. `tap_rst_pulse_sweep` catches it only by comparing each
    fall with the same fall under a pulse of 20 cycles, and
    `tap_rst_pulse_twice` has no such reference and cannot catch it.
61. The framer unit testbench draws its stimulus from `+seed`, which the
    unit runs of `make test` do not pass, so the seed of `dv/unit.list`
    changes only the random start state and every unit run uses stimulus
    seed 1. With other stimulus seeds `framer_large` fails one test each at
    `+seed=2` (`multi_bit_crc_errors`, a verdict of 1 for SEQ 7) and at
    `+seed=101` (`random_2`, 11 entries in use after the drain). Both fail
    the same way with the delay line of commit 43ccc12, so the one-hot read
    side does not cause them. Their cause has not been traced. Seeds 1, 2,
    3, 7, 23 and 101 were run on the four framer unit runs, and the other
    22 runs passed.
62. The record frames of the egress (interface specification, section 10.3)
    are counted exactly only in `pin_cut_record_frames` and
    `held_adopt_rounds`. Elsewhere the top-level scoreboard accepts a record
    frame while the model's marked records outnumber the record frames sent,
    an upper bound, because a mirrored header can take over an owed record
    frame. When a record frame leaves (t + 3) and what it adds to D_IO are
    checked in one directed case of the egress unit testbench, not at the
    top level and not by an assertion.
63. The owed-cycle count of section 6.4, which decides whether a frame is
    adopted at a provisional verdict, agrees with the delay line's gate in
    the framer unit testbench (whose reference model follows the count) and
    in the top-level tests, not by a proof. The top-level model does not
    model a frame in flight that the gate refuses (it reports that case as
    an error, and no test reaches it), counts a hunted beat when the hunt
    rejects it rather than when it arrives, and counts no idle cycle between
    beats of the in-system source. No test combines an owed count with a
    pin cut.
64. A failed provisional frame can lead to at most two ADOPT records, and the
    second one owes a record frame (section 10.3). That bound and the mark
    rest on assertions in simulation and the framer unit cases
    `long_false_frame_two_inside` and `long_false_frame_three_inside`. The
    route in which the boundary after a held frame fails after the verdict
    and a frame is then adopted from HUNT with the mark is in the rule and
    the framer unit model, but no test reaches it.
65. The one-hot read side of the framer's delay line (commit 7f9841d) is
    proved equal to the line before it from reset on both builds (`make
    equiv` of the line alone). The same check of the whole framer against
    the framer before it ended without an answer (exit 2), so at framer
    level the claim rests on the line proofs and the framer unit runs. The
    queue of adopted record descriptors added after it changes behaviour
    and was not compared with anything by a proof.
66. The TAP crossing's Murphi model (`make model`, `tap_resync_rst` and
    `tap_resync_trst`) runs with two mailboxes and either three `rst_n`
    pulses or one `rst_n`, one `trst_n` and one Test-Logic-Reset, leaves
    out the top-level release synchronizer, and lets a synchronizer bit
    arrive one edge late only where its input changed. Its counterexamples
    were against earlier forms of the handshake, and the unit testbench's
    fixed clock ratios cannot reproduce those single-edge races, so none
    became a unit case. The clk side's ready synchronizer is reset through
    an AND of `rst_n` and the TAP's alive flag, a gate on an asynchronous
    reset outside the reset wrappers.
67. The specification does not say what DATA and CRC of a mailbox hold after
    an operation that ended with LOST, and the pulse tests do not check them.
68. The queue of adopted record descriptors in the framer's delay line holds
    two entries. That bound rests on reasoning and on the assertion that the
    line never holds more than WINDOW_BEATS + 2 entries (`a_line_gated`),
    which only simulation checks, and no test drives two failed provisional
    frames back to back, each with a frame adopted after its verdict.
