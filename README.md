# Soapwort-PSN

Soapwort-PSN is a packetized scan subsystem for automotive radar chips. A
tester sends frames of scan packets over a 32-bit (large build) or 8-bit
(small build) packet bus. Every scan node takes its slot of each packet,
shifts its core's chains, compares the responses on chip and returns them in
the same bit positions of the egress frame. All cores capture in one window,
and only at the end of a pattern whose frames all arrived intact, so a
corrupted frame is reported as a transport error and never becomes a silent
wrong capture.

```
 pkt_in ─► framer ─► sequencer ──command tree──► node x N ─► core clock controllers
             │          │   ▲                        │
             │          │   └──── status trees ──────┤
             │          ▼                            │
             │        egress ──── request tree ──────┤
             │          ▲  └◄──── response OR tree ──┘
             │          └─► pkt_out
 APB4 ─► registers ─── configuration bus ──► slot scheduler, nodes
 TAP  ─┘
```

## Features

- Frames of a sync word, a header with its own CRC-8, back-to-back packets
  that straddle bus words and a CRC-32C, with idle beats allowed anywhere.
- Framer with sync search at every beat boundary, a provisional first frame
  after a loss, a second tracker that takes over when the provisional frame
  was a false sync, and missing-frame counts.
- Two slot map banks with write protection and validation, so nodes join or
  leave at a pattern boundary while the others keep shifting.
- Lockstep shifting of every node from one stimulus FIFO, padding of short
  chains, stream and compare modes, and one capture window for all cores.
- Per-chain saturating fail counts and a 32-entry fail log per node, committed
  only for frames that passed their CRC.
- Egress frames with response bits in owned positions, the ingress bits
  elsewhere, a status header that reports every frame verdict and capture
  outcome exactly once, and a new CRC-32C.
- APB4 register port and an IEEE 1149.1 TAP whose segment-insertion bits reach
  every node, every BIST group window and the global registers.
- An in-system source, an AXI4 read manager that fetches frames from memory,
  checks their CRC, refetches failing frames and feeds the framer.
- Eight (large) or two (small) BIST groups with a microcoded March sequencer,
  repeat-to-confirm, redundancy analysis (BIRA) over two spare rows and two
  spare column groups, and repair register chains that drive every memory's
  repair port.
- A fuse controller that keeps the repair image in two SEC-DED protected
  copies, loads it at power-up and appends later repairs.

## Builds

| Parameter             | Large build | Small build |
|-----------------------|-------------|-------------|
| Packet bus width      | 32          | 8           |
| Scan nodes            | 48          | 6           |
| Chains per node       | 64          | 32          |
| Widest packet (bits)  | 4,096       | 1,024       |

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
| `dv/murphi/README.rst`    | Model checking of the frame link and capture window |
| `formal/README.rst`       | Formal proofs                                   |
| `dv/mutants/README.rst`   | Mutant table and results                        |
| `include/sw_regs.h`       | Register header for software                    |
| `tools/README.rst`        | Which tool runs each step, and tool versions    |

## Running

The test command, which CI runs, is:

```
make lint test elab coverage formal mutants
```

Every target writes below `build/` (set `BUILD=dir` to move it). The tools
behind each step, and their versions, are listed in `tools/README.rst`.

| Target            | Action                                                     | In CI |
|-------------------|------------------------------------------------------------|-------|
| `make lint`       | Verilator `-Wall` and slang on both builds                 | yes   |
| `make test`       | Top-level and unit test lists in the simulator, in parallel, from random initial state | yes |
| `make elab`       | Synthesis reads both builds and refuses latches, loops and driver faults | yes |
| `make mutants`    | Runs every mutant of `dv/mutants/mutants.tsv` against its test | yes |
| `make efficiency` | Bus efficiency on the large build                          | no    |
| `make campaign`   | 2,000-frame bit-error campaign on the large build          | no    |
| `make powerup`    | Full-image power-up repair time on the large build         | no    |
| `make bira-rate`  | Redundancy analysis repair rate over 2,400 random maps     | no    |
| `make model`      | Murphi models of the frame link and capture window         | no    |
| `make coverage`   | Line and branch coverage in Verilator, and cover points    | yes   |
| `make formal`     | Bounded proofs of framer relock and slot bit accounting    | yes   |
| `make synth`      | Full-size synthesis of both builds at the slow corner      | no    |
| `make synth-unit` | Synthesis of one unit alone (`UNIT`, `UNIT_LIST`) at the slow corner | no |
| `make pnr`        | Layout (not implemented)                                   | no    |

Runs listed in `dv/known_failures.list` are reported apart and do not fail
`make test`.

## Measured Results

Each figure below names the make target that measured it. Targets from the
requirements are shown beside the figure.

| Figure                                   | Measured                     | Target        | Make target       |
|------------------------------------------|------------------------------|---------------|-------------------|
| Bus bits carrying scan data (13, 7 and 29 chains, P = 49, 256-word frames, cores at 4 cycles) | 98.69 % | at least 97 % | `make efficiency` |
| Bit-error campaign, large build (2,000 frames) | 150 corrupted, 150 flagged, no capture on a corrupted pattern, worst relock 2.00 frame lengths | every corrupted frame flagged, relock within 2 frame lengths | `make campaign` |
| Bit-error campaign, small build (2,000 frames) | 158 corrupted, 158 flagged, worst relock 1.66 frame lengths | as above | `make test` (`campaign small`) |
| BIRA repairs of maps that the exhaustive search can repair | 1,630 of 1,630 (100 %), no unsafe repair | at least 99 % | `make bira-rate` |
| Power-up repair, large build, full image, copy A uncorrectable in every word, read latency 150 cycles | 10,032 cycles (fuse controller unit testbench with a repair chain model) | within 12,000 cycles | `make test` (`fuse_large`) |
| Power-up load of a blank image at the top level | 4,965 cycles (large), 1,253 (small) | | `make test` (`mem_smoke`) |
| Small build synthesis at the slow corner | 303,664 cells, 54,101 flops, 4 SRAM macros, worst `clk` setup slack -2.053 ns | 0 ns or more | `make synth-small` |
| Large build synthesis at the slow corner | 3,346,937 cells, 574,751 flops, 6 SRAM macros, worst `clk` setup slack -2.394 ns | 0 ns or more | `make synth-large` |
| RTL line and branch coverage, small build | 98.8 % of lines, 98.2 % of branches after exclusions, 38 of 49 cover points hit | 90 % each, every cover point | `make coverage` |
| Mutants (30 drawn) | 26 killed, 2 proved equivalent, 2 waived | every mutant killed or proved, at most 2 waived | `make mutants` |
| Formal proofs | framer relock to depth 42, slot bit accounting to depth 15, both pass | | `make formal` |

The campaign counts a frame as flagged when its record reports CRCE or ADOPT,
or when it is counted in a later record's missing count. The power-up figure
was measured in the fuse controller's unit testbench, not at the top level
with a full image.

## Known Issues

Each line is a missed target, a feature not yet built, a failing or missing
check, or a weakness found by a probe or by reasoning.

1. Setup timing is not closed after two rounds of RTL changes. The worst
   `clk` slack at the slow corner is -2.053 ns in the small build
   (`make synth-small`) and -2.394 ns in the large build
   (`make synth-large`). The best figure reached was -0.479 ns, on the scan
   path alone before the source and the memory path were connected. The
   failing path chains two CRC-32C steps in one cycle in the fuse
   controller.
2. Layout (`make pnr`), hold timing, the fast corner and the equivalence
   check of netlists are not implemented or run.
3. The memory path and the fuse controller are connected at the top level,
   but their top-level tests are one smoke test (`mem_smoke`). Random fault
   maps, March programs, backgrounds, reset in mid-test, corrupted fuse
   images, cumulative programming and the full-image power-up bound are
   tested only in the unit testbenches.
4. The fuse controller's full-image power-up time (10,032 cycles) was
   measured against the unit testbench's repair chain model, not at the top.
5. Area: the large build is dominated by per-node flop storage (response
   entries, fail log, chain lengths, fail counts). Six nodes are 220,667 of
   the small build's 303,664 cells, far above the 40,000 cells assumed in
   the design review. Thirty-two response entries per node are needed
   because the egress, which runs no faster than the input, stays behind by
   about one capture window. Egress requests of two beats per cycle with a
   merged output queue would need fewer.
6. The sequencer's control queue (32 items) can overflow when a tester
   breaks the idle-beat rule with many short frames behind a stall. An
   assertion fires and the item order is lost. The unit scenario
   `short_frames_long_stall` shows it on the large build and runs only with
   `+known_issues`.
7. A record that reaches a full egress record queue in the same cycle as a
   header takes one is dropped, where the specification keeps it.
8. The in-system source sends each frame only after it has been checked, and
   requests the next frame after that, so a few cycles per frame are lost
   between frames. `pins_idle` covers only pin frames whose header the framer
   has accepted, so a pin frame between its sync word and header check when
   the source takes over is cut short. A corrupted header that passes its
   header check and decodes as too long is refused without a refetch. ABORT
   raises no interrupt.
9. The framer relock proof is bounded (depth 42) and covers frames of COUNT
   zero after at most 12 cycles of noise. Its cover target does not reach the
   locked-on-noise case at that depth. A frame forged from noise that carries
   a SEQ the tester sends later defeats the two-frame bound, as the
   specification's SEQ rules allow.
10. In one formal harness the simulator did not fire an assertion written
    with `disable iff` that fired without it. The cause is unknown, and the
    RTL's own assertions use `disable iff`.
11. The scheduler has no unit testbench. Bank validation is tested at the top
    level (`bank_errors`).
12. The top-level testbench has been built and run in Verilator for the small
    build only.
13. The TAP's guard for a request taken in the three `clk` cycles after
    `trst_n` falls is not reached by any test, and its idle guard is tested
    only with a bus latency beyond the register block's limit.
14. BIRA: a fail arriving while allocation runs is not tested. The BIST
    controller's fuse writer never competes with the analysis writer in a
    test, and collect is checked only while the chain is idle.
15. The fuse controller is over the 600-line split guide. Rare cases with
    three or more bit errors in a header can read more than 64 words or skip
    an insertion without a flag (interface specification, fuse section).
16. The reference model does not model HUNT_LIMIT. The SEQ-rule waiver is
    tested only in the framer unit testbench.
17. The large-build campaign's worst relock distance equals the two-frame
    limit (2.00 frame lengths).
18. Two mutants (M21, M22 in the in-system source) are waived as equivalent
    by reasoning, without a proof.
19. Eleven cover points are not reached by any test yet (overrun and skips
    on the small build, a false frame ending while hunting, records held by
    the egress window, a clear in the cycle of a commit, a full record queue,
    a bank write in the cycle of a header acceptance, an interrupt set and
    cleared in one cycle, and a source abort). They are listed with reasons in
    `dv/coverage/known_unhit`, and `make coverage` reports them apart.
20. Coverage is measured on the small build only.
21. Neither reset has a release synchronizer inside the block, although the
    plan calls for synchronized release. `rst_n` and `trst_n` must be
    released synchronously to their clocks by the integrator, and the reset
    synchronizer wrapper is not instantiated.
