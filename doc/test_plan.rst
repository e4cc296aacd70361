==============================================
Soapwort-PSN Test Plan
==============================================

1 Verification Environment
==========================

Soapwort-PSN is verified at two levels. The top-level testbench ``tb_psn``
drives ``sw_psn`` of either build through its packet bus, APB4 port, TAP,
core clock-controller ports and AXI4 read port. It is class-based and
self-checking: a transaction-level reference model, written from the
Interface Specification, predicts every egress frame, status header, record,
register value and capture, and a scoreboard compares the design against it.
The unit testbenches check the units that are hardest to reach from the top
level, each against its own model or an independent implementation, and the
units that are not yet instantiated at the top level.

Every run starts the design modules from random state drawn from its seed.
Assertions stay on in every run.

The top-level tests are listed in ``dv/tests.list`` with their build and
seed. The table gives the unit runs of ``dv/unit.list``. Each is built once
for each build unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Unit run
     - Top module
     - Design modules under test
   * - ``framer``
     - ``tb_framer``
     - ``sw_framer``, ``sw_frame_candidate``, ``sw_frame_tracker``,
       ``sw_delin``, ``sw_frame_line``, ``sw_crc32c``
   * - ``framer_stress``
     - ``tb_framer``
     - The same, with only held adoptions back to back (6 and 24 rounds),
       where the framer adopts only once the delay line has made up earlier
       stalls
   * - ``seq``
     - ``tb_seq``
     - ``sw_shift_seq``, ``sw_seq_ingest``, ``sw_seq_issue``, ``sw_seq_unload``,
       ``sw_pair_queue``
   * - ``sched``
     - ``tb_sched``
     - ``sw_slot_sched``, with a model of the nodes' chain length check and
       of the nodes' side of the X-mask write bus and X-mask reads
   * - ``node``
     - ``tb_node``
     - ``sw_node``, ``sw_node_capture``, ``sw_node_cmp``, ``sw_node_regs``,
       ``sw_node_resp``, ``sw_node_decomp``, ``sw_node_compact``
   * - ``node_xmask``
     - ``tb_node``
     - The same in four states. A chain that drives X reaches the replies
       where the X-mask leaves it in, and must not where the mask takes it
       out
   * - ``compress``
     - ``tb_compress``
     - ``sw_node_decomp``, ``sw_node_compact``
   * - ``compress_xmask``
     - ``tb_compress``
     - The same in four states, with X on the chains that the X-mask takes
       out
   * - ``egress``
     - ``tb_egress``
     - ``sw_egress``
   * - ``regs``
     - ``tb_regs``
     - ``sw_regs``
   * - ``tap``
     - ``tb_tap``
     - ``sw_tap_cfg``, ``sw_tap_ctrl``, ``sw_tap_mailbox``, ``sw_tap_xfer``
   * - ``src``
     - ``tb_src``
     - ``sw_axi_src``, ``sw_src_fetch``, ``sw_src_out``, ``sw_axi_rd``,
       ``sw_src_regs``, and ``sw_framer`` behind the input select for the
       handover tests
   * - ``bira`` (large build only)
     - ``tb_bira``
     - ``sw_bira``, ``sw_bira_store``
   * - ``bira_late`` (large build only)
     - ``tb_bira_late``
     - ``sw_bira``, ``sw_bira_store``, with fails presented during
       allocation
   * - ``chain``
     - ``tb_chain``
     - ``sw_repair_chain``
   * - ``bist``
     - ``tb_bist``
     - ``sw_bist_group``, ``sw_bist_seq``, ``sw_bist_regs``,
       ``sw_repair_chain``, ``sw_bira``
   * - ``fuse``
     - ``tb_fuse``
     - ``sw_fuse_ctrl``, ``sw_fuse_collect``, ``sw_fuse_regs``,
       ``sw_secded_enc``, ``sw_secded_dec``
   * - ``ram`` (one run)
     - ``tb_ram``
     - ``sw_ram_sp``, ``sw_ram_1r1w`` and the SRAM macro models

1.1 Top-Level Test Classes
--------------------------

The top-level tests are tasks of test group classes. Every group extends the
base class ``tb_test_base``, which holds the environment handles and the steps
that more than one group uses, and a step used by one group only is kept in
that group. The registry ``tb_test_registry`` maps each test name to its
group, builds that group once and hands it the name. A name that no group owns
fails the run with an error, and a group also fails a name that it does not
own. Each class is placed in a file of its own name in ``dv/tb``.

The table lists the base class and the groups.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Content
   * - ``tb_test_base``
     - Environment handles, bring-up, chain lengths and banks, pattern
       traffic, TAP mailbox access, in-system source runs, BIST and fuse
       register access, and response path checks
   * - ``tb_scan_tests``
     - Model self-check, streaming, compare mode, join and leave, false sync,
       time-outs, overrun, design review cases, bank errors, random traffic,
       the bit-error campaign and bus efficiency
   * - ``tb_tap_tests``
     - IDCODE, SIB paths, configuration and readback over the TAP, TCK
       rates, TAP and APB4 on one register, and the resets
   * - ``tb_tap_pulse_tests``
     - Mailbox operations across short ``rst_n`` pulses
   * - ``tb_src_tests``
     - In-system source fetch, refetch, errors, 4 KiB crossings, reset, mode
       switch and hold
   * - ``tb_mem_tests``
     - Memory test, repair and the memory repair campaign
   * - ``tb_spare_order_tests``
     - Spare row order of one repair, at the port, in REPAIR and in the
       burned fuse records, on the steps of ``tb_mem_tests``
   * - ``tb_transparent_tests``
     - Transparent in-field March test, ABORT in both modes and the in-field
       campaign, on the steps of ``tb_mem_tests``
   * - ``tb_fuse_tests``
     - Fuse load, error correction, programming, merge and power-up repair
   * - ``tb_guard_tests``
     - Hunt limit, TRST guard, source length refetch, abort and handover,
       and reset release at any phase
   * - ``tb_resp_tests``
     - Capture window, response window and record queue
   * - ``tb_cover_tests``
     - Races at the register port and framer corners
   * - ``tb_held_tests``
     - Frames held during a provisional frame
   * - ``tb_pin_tests``
     - Pins given up by the in-system source, and the model's give-up alone
   * - ``tb_bank_race_tests``
     - X-mask writes, and bank register writes and commits that meet a
       header, an open pattern or a validation

A new group takes one class file, one include line in ``sw_tb_pkg`` and one
entry with its test names in the registry. Each run builds exactly one group
object, right after the environment and before the TAP reset is released.
Every object built takes its seed from the random state of its thread, so an
extra object built there would change what ``randomize()`` and ``$urandom``
draw later in that thread (the random traffic knobs and the TAP scan
prefixes).

2 Features and Tests
====================

Normal operation is tested first, then errors, resets and concurrent access.
The table maps each feature of the Interface Specification to the top-level
tests and unit runs that exercise it, and to the cover points of section 3
that show it happened inside the design. Section numbers refer to the
Interface Specification.

.. list-table::
   :header-rows: 1
   :widths: 28 32 14 26

   * - Feature
     - Top-level tests
     - Unit runs
     - Cover points
   * - Frame format, slots and streaming (4, 8.1, 8.2)
     - ``basic``, ``random``, ``model_selftest``
     - ``framer``, ``seq``, ``node``
     - ``c_pair_with_end``, ``c_capture``
   * - Compare mode, fail counts and fail log (8.2, 9)
     - ``compare``, ``dr4_last_packet``, ``clear_with_commit``
     - ``node``
     - ``c_fail_log_full``, ``c_clear_with_commit``
   * - Egress frames, status header and records (10)
     - ``basic``, ``review_b``, ``random``, ``resp_window_3w2``,
       ``resp_window_pmax``, ``resp_one_packet``, ``resp_record_queue_full``,
       ``record_queue_overflow``, ``pin_cut_record_frames``,
       ``held_adopt_rounds``
     - ``egress``
     - ``c_end_held_by_egress``, ``c_record_queue_full``
   * - Slot map banks, validation and banks in use (5)
     - ``join_leave``, ``bank_errors``, ``resp_join_3w2``, ``resp_join_pmax``,
       ``bank_write_at_accept``, ``held_bank_write``,
       ``xmask_write_clears_valid``, ``xmask_write_at_accept``,
       ``bank_write_in_validation``, ``commit_both_one_refused``,
       ``err_node_early_rules``
     - ``regs``, ``sched``
     - ``c_bank_write_in_use``, ``c_bank_write_at_accept``,
       ``c_commit_refused``, ``c_bank_err_plen``, ``c_bank_err_patlen``,
       ``c_node_err_count``, ``c_node_err_slot``, ``c_node_err_overlap``,
       ``c_lencheck_fail``, ``c_chain_len_refused``
   * - Header check, hunting and lock (6.1 to 6.3, 6.6)
     - ``false_sync_locked``, ``false_sync_relock``, ``false_sync_every``,
       ``campaign``, ``hunt_limit_reached``, ``hunt_limit_within``
     - ``framer``
     - ``c_lock_loss``, ``c_header_reject``, ``c_hunt_expired``
   * - Provisional frames and adoption (6.4)
     - ``false_sync_relock``, ``false_sync_every``, ``review_a``,
       ``campaign``, ``prov_fail_hunt``, ``hunt_adopt``,
       ``held_adopt``, ``held_adopt_same``, ``held_forged``, ``held_dropped``,
       ``held_fail_hunt``, ``held_window``, ``held_bank_rule``
     - ``framer``
     - ``c_prov_pass``, ``c_prov_fail_hunt``, ``c_prov_fail_adopt``,
       ``c_prov_fail_held``, ``c_hunt_adopt``, ``c_adopt_pass``
   * - Verdicts, CRC errors and missing frames (6.5)
     - ``dr7_crc``, ``review_c``, ``campaign``, ``random``
     - ``framer``
     - ``c_crc_error``, ``c_missing_frame``
   * - Pattern tracking and unload validity (7)
     - ``dr3_compare_loss``, ``join_leave``, ``campaign``
     - ``seq``
     - ``c_invalidate``, ``c_suppressed``, ``c_abandoned``
   * - Capture window and handshake timeout (8.3, 8.4)
     - ``timeout_never``, ``timeout_late``, ``timeout_late_fall``,
       ``dr1_packet_w``, ``dr1_short``, ``review_d``, ``resp_window_3w2``,
       ``resp_window_pmax``
     - ``node``, ``seq``
     - ``c_capture``, ``c_capture_timeout``, ``c_timeout_ack_rise``,
       ``c_timeout_ack_fall``
   * - Throughput, overrun and skips (8.5)
     - ``overrun``, ``review_d``, ``dr3_compare_loss``, ``efficiency``,
       ``resp_overrun_stream``, ``resp_overrun_compare``,
       ``resp_short_frames_stall``
     - ``seq``
     - ``c_overrun``, ``c_skip``, ``c_run_waits_input``
   * - Scan compression (4.4, 5.2, 8.6, 9)
     - ``compress_modes``, ``compress_capture``, ``compress_alternate``,
       ``compress_xmask_join``, ``compress_faults``, ``campaign_compress``,
       ``compress_random``, ``xmask_write_clears_valid``,
       ``xmask_write_at_accept``
     - ``compress``, ``compress_xmask``, ``node``, ``sched``
     - ``c_shift_stream``, ``c_shift_compare``,
       ``c_shift_compressed_stream``, ``c_shift_compressed_compare``,
       ``c_compress_q1``, ``c_compress_q2``, ``c_compress_q4``,
       ``c_compress_q8``, ``c_compress_masked``, ``c_compress_masked_x``
   * - Resets (11, 14.8, 16.7)
     - ``reset_mid_frame``, ``reset_rst_only``, ``reset_trst_only``,
       ``reset_both``, ``src_reset``, ``reset_rst_release``,
       ``reset_trst_release``, ``tap_trst_guard``,
       ``tap_rst_pulse_sweep``, ``tap_rst_pulse_twice``,
       ``tap_rst_first_update`` (section 2.9)
     - every unit run
     - ``c_mailbox_reset_capture``, ``c_mailbox_lost``
   * - Concurrent access and registers (12, 13)
     - ``bank_errors``, ``tap_apb_same_reg``, ``irq_set_and_clear``,
       ``bank_write_at_accept``, ``clear_with_commit``,
       ``xmask_write_at_accept``, ``bank_write_in_validation``,
       ``commit_both_one_refused``
     - ``regs``
     - ``c_apb_and_tap``, ``c_irq_set_and_clear``
   * - TAP and configuration network (14)
     - ``tap_idcode``, ``tap_sib_paths``, ``tap_config_scan``,
       ``tap_readback``, ``tap_tck_rates``, ``tap_apb_same_reg``,
       ``tap_trst_guard``
     - ``tap``
     - ``c_mailbox_busy_capture``, ``c_mailbox_go_while_busy``
   * - In-system source (16)
     - ``src_basic``, ``src_refetch``, ``src_errors``, ``src_4k``,
       ``src_reset``, ``src_mode_switch``, ``src_hold``,
       ``src_length_refetch``, ``src_abort_irq``, ``src_handover``
     - ``src``
     - ``c_src_refetch``, ``c_src_hold``, ``c_src_check_limit``,
       ``c_src_resp_limit``, ``c_src_refused``, ``c_src_abort``
   * - Pins given up by the in-system source (6.7, 16.5, 16.9)
     - ``pin_model``, ``pin_cut_locked``, ``pin_cut_prov``,
       ``pin_cut_adopt``, ``pin_cut_sync``, ``pin_cut_header``,
       ``pin_cut_stray``, ``pin_cut_noise``, ``pin_cut_after_last``,
       ``pin_cut_abort``,
       ``pin_cut_max``, ``pin_cut_short``, ``pin_limit_beat``,
       ``pin_timeout_regs`` (section 2.5)
     - None
     - None (section 3)
   * - Redundancy analysis (17)
     - ``mem_smoke``, ``mem_march``, ``mem_corners``, ``mem_campaign``,
       ``spare_row_order``
     - ``bira``, ``bira_late``, ``bist``
     - ``c_bist_run_done`` and the testbench points of section 2.1
   * - Memory test and repair (18)
     - ``mem_smoke``, ``mem_march``, ``mem_confirm``, ``mem_corners``,
       ``mem_soft_repair``, ``mem_reset``, ``mem_campaign``,
       ``spare_row_order``
     - ``bist``, ``chain``, ``ram``
     - ``c_bist_run_done`` and the testbench points of section 2.1
   * - Transparent March test (3.6, 18.8 to 18.12)
     - ``transparent_*`` and ``destructive_abort`` (section 2.8)
     - ``bist``
     - ``c_tp_pass``, ``c_tp_fail``, ``c_tp_hold_timeout``,
       ``c_tp_hold_lost``, ``c_tp_aborted``, ``c_tp_wait_ack_low``,
       ``c_tp_wait_ack_high``, ``c_tp_abort_*``
   * - Fuse controller and power-up load (19)
     - ``fuse_*`` and ``powerup`` (section 2.1), ``mem_smoke``, and every
       test, as each reset release loads the image
     - ``fuse``
     - ``c_power_up_load``

The response path tests (``resp_*``) run on both builds with the cores
acknowledging at A_MAX unless the table says otherwise. The scoreboard checks that every delivered beat leaves
``pkt_out`` once and in order, with the modelled response bits in owned
positions and the ingress bits elsewhere, and that every record appears in
exactly one status header. The table lists the stimulus of each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``resp_window_3w2``, ``resp_window_pmax``
     - Patterns of frames of at least 256 beats at P = 3W/2 and at P = P_MAX,
       back to back without idle beats, slots spread to the end of the packet
   * - ``resp_one_packet``
     - Patterns of one-packet frames with and without empty frames between
       them, and one-packet patterns, each with T_W idle beats after the
       LAST frame
   * - ``resp_overrun_stream``, ``resp_overrun_compare``
     - Rounds of 200-packet single-frame patterns at P = W without idle beats
       ahead of a two-frame pattern, one more in each round (1 to 7 in the
       large build, 6 to 24 in the small build), with one core lowering
       ``capture_ack`` after T_TO, then patterns that keep the idle-beat
       rule. The input pauses for 300 cycles 150 beats into the first frame
       of the two-frame pattern. Packets left unshifted are found by a marker
       chain and checked bit by bit. At least one frame that is not the last
       of its pattern must report OVR.
   * - ``resp_join_3w2``, ``resp_join_pmax``
     - Patterns that alternate between the banks without idle beats, with
       nodes joining, leaving and moving offset, and bank 0 rewritten while
       bank 1 runs
   * - ``resp_short_frames_stall``
     - Sixty one-packet patterns at P = W without idle beats, then the idle
       beats owed and patterns that keep the rule. Every burst frame must be
       captured or reported with OVR.
   * - ``resp_record_queue_full``
     - Six rounds of 200-packet patterns at P = W without idle beats (two in
       the large build, five in the small build), then 30 empty frames, a
       fifth of them with CRC errors, paced so that at most 16 final records
       can wait (17 in the large build for a record that becomes final three
       or more cycles after its CRC beat). The bound must reach 16.

``resp_record_queue_full`` fails on the small build and is listed in
``dv/known_failures.list``. Its bound reaches 7 records, because an
empty frame takes 12 beats, so 16 waiting records need the egress to lag by
about 200 cycles, and the stimulus backlog that holds the egress back stays
below the 128-beat FIFO. On the large build the bound reaches 17, but the
test cannot show that a record met a full record queue in the cycle of a
header, because the time from a CRC beat to its record becoming final is not
specified and is not measured at the ports.

The efficiency target and the bit-error campaign are measured by
``make efficiency`` and ``make campaign`` on the large build. The repair rate
of the redundancy analysis is measured by ``make bira-rate`` in its unit
testbench and by ``make mem-campaign`` at the top level.

2.1 Memory Path
---------------

The memory path is checked at the top level against the reference model
``tb_mem_model`` (``dv/tb/tb_mem_model.svh``), which is written from sections
17 and 18 of the Interface Specification. When a run starts, the test takes a
copy of the testbench model of every selected memory. The reference model
replays the operation stream of the run on that copy: the spare test of the
four spare regions, the main test through the current repair with the two
operations behind every failing read and the confirmation steps of section
18.6, and the verify pass through the repair that the design chose. From
this it predicts the failed spares, the solid and intermittent fails and the
result of each memory.

Repairability is decided by the model's own exhaustive search. It tries
every placement of the available spare column groups, and for each every
placement of the available spare rows on the rows still failing. A failing
address counts as covered when the new repair moves it to another word, so a
lower-numbered spare hidden behind an enabled one (section 17.8) covers
nothing. The repair that the design chose is checked against the rules of
section 17.6: only available spares, at least one, each on an address that
failed, and every failing address covered. Its spare order is checked
against section 17.5: new rows take the available spare rows from the lowest
index up in ascending address order, and new column groups the available
spare column groups likewise. A repair in the wrong order is an error but
still counts as repaired in the repair rate, because it covers the same
addresses.

After every run the test compares, for each group, RESULT and REPAIR of
every memory, CTRL, MEM_SELECT, FAILS, INTERMITTENTS, SUMMARY, STATUS and
IRQ_STATUS, and the repair ports of all memories. It also compares the
number of accesses of each tested memory, and the contents and read count of
every word, with the model's copy. The order of the accesses is checked only
through these. Memories outside the run must see no access, and no memory
may see a nonzero request with ``en`` low.

The memory model ``sw_mem_model`` (``dv/common/sw_mem_model.sv``) holds the
features listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Model
   * - Geometry
     - Rows and column groups of the memory's geometry class, 16-bit words
   * - Spares
     - Two spare rows, two spare column groups and their four crossings,
       addressed directly in spare-test mode
   * - Repair port
     - Enabled spares replace their row or column group, the crossing is
       read where both hold the address, and the higher-numbered spare wins
   * - Faults
     - Stuck-at, transition, coupling (an aggressor transition forces the
       victim) and intermittent (a 32-bit pattern selects the failing reads),
       in main cells, spare rows, spare column groups and crossings
   * - Checks
     - Main addresses outside the geometry, spare words outside it and an
       undefined ``spare_sel`` are errors. Accesses and nonzero requests with
       ``en`` low are counted for the tests

The tests draw fault maps from the kinds in the table. The maps are placed on
memories with 2 or 4 column groups, except one sparse map per group on a
memory with 8 column groups in ``mem_march``. In ``mem_march`` and
``mem_campaign`` 30% of the maps also get an enabled spare without faults
through REPAIR_WRITE.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Kind
     - Faults
   * - Clean, sparse, dense
     - None, 1 to 4 or 8 to 20 stuck-at cells
   * - Full rows, full column groups, diagonal
     - 1 or 2 rows failing in every group, 1 or 2 groups failing in 3 to 8
       rows, 3 to 6 cells on a diagonal
   * - Exactly the spares
     - Two full rows and two groups failing in 4 rows each
   * - Spares plus one
     - Three rows failing in 3 groups each, or with 2 groups, three rows
       and both spare column groups failing. Built unrepairable
   * - Failing spare row, spare column group or crossing
     - A stuck-at cell in the spare, with 1 to 3 main cells
   * - Enabled spare that now fails
     - A spare enabled through REPAIR_WRITE with a stuck-at cell on a word
       that the main test reads through it
   * - Hidden spare
     - Spare row 1 enabled on a row and failing in every group, so that
       only spare row 0 is available and may not take that row
   * - Weak spare
     - A full row and a cell of spare row 0 that fails from its ninth read,
       so it passes the spare test and fails the verify pass
   * - Late crossing
     - A crossing that fails only on its sixth read, which with March C-
       and two backgrounds falls in the spare row region, and one main cell
   * - Transition, coupling, intermittent
     - 1 to 3 faults of the kind in main cells

The tests are listed below. Each runs on both builds with seed 1, except
``mem_campaign``, which runs on the small build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Content
   * - ``mem_march``
     - Three runs of every group, each on a memory with 2 and one with 4
       column groups and random fault maps, with random consistent March
       programs in both directions and both address orders, 1 or 2 random
       backgrounds and R from 0 to 3. The first run adds a memory with 8
       column groups in each group with a two-operation program. PROGRAM
       is read back, with a count of 7 stored as 6
   * - ``mem_confirm``
     - March C- on intermittent, coupling and transition maps, with R of 0,
       7, 1 and 4 (two groups) or 0 to 7 (eight groups), and a late crossing
       under two backgrounds, which shows the order of regions and
       backgrounds in the spare test
   * - ``mem_corners``
     - March C- on a failing spare row, spare column group and crossing,
       spares plus one, exactly the spares, an enabled spare that now
       fails, a hidden spare and a weak spare, each on memories with 2 and 4
       column groups in two runs
   * - ``mem_soft_repair``
     - Repairable maps repaired in a first run, read clean behind the kept
       repair in a second, and failing again once REPAIR_WRITE has disabled
       the spares
   * - ``mem_reset``
     - ``rst_n`` during a run. No memory access in reset, every spare
       disabled, the BIST registers at reset values, a register read in
       the first cycle after the release, and a full run afterwards
   * - ``spare_row_order``
     - A 256 x 4 memory of a group drawn from the seed, every cell of row
       179 stuck at 1 and every cell of row 58 stuck at 0, under the program
       up(w0, r0); up(w1, r1) with R = 3 and the solid background, so row
       179 fails first. Spare row 0 must hold row 58 and spare row 1 row 179
       at the repair port and in REPAIR (sections 17.5 and 18.9), with
       RESULT REPAIRED and 8 solid fails. A programming run on the blank
       array must then burn one insertion at word 0 whose records give the
       same two rows, read from both copies with the header CRC checked
       (sections 18.7, 19.1 and 19.3)
   * - ``mem_campaign``
     - Random maps of every kind but clean on 16 memories per run until 1000
       maps with fails, with a four-operation March program in random
       orders, one random background and R from 0 to 2. Prints the line
       ``MEM_REPAIR_RATE: <repaired>/<repairable> = <percent>%``

A map counts as repaired when the design enabled spares that pass the
checks above. A repair is unsafe when those checks fail, or when RESULT is
REPAIRED while the model's verify pass fails. ``mem_campaign`` fails when
the share of repairable maps that were repaired is below 99%, or when any
repair is unsafe. In the other tests every repairable map left unrepaired is
an error, because the allocation of section 17.5 is exhaustive.

The tests count the testbench cover points below and fail when one they
require was not hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Required by
   * - Results CLEAN, REPAIRED, UNREPAIRABLE and VERIFY_FAIL
     - ``mem_campaign`` (all four), ``mem_corners`` (the last three)
   * - Each of the four address orders (direction and fast index)
     - ``mem_campaign``, ``mem_march`` (ascending and descending)
   * - Each of the four backgrounds
     - ``mem_campaign``
   * - Solid and intermittent fails
     - ``mem_confirm``, ``mem_campaign`` (intermittent)
   * - A spare hidden behind an enabled spare of higher index
     - ``mem_campaign``

The top-level testbench asserts on every repair port that an enabled spare
holds an address inside its memory's geometry, that a disabled spare holds
address zero, and that every spare is disabled while ``rst_n`` is low. The
test compares every port with the records that it expects, from REPAIR_WRITE
and from the checked repairs of the analysis.

2.2 Fuse Controller at the Top Level
------------------------------------

The top-level fuse tests drive the fuse controller through the eFuse port,
the APB4 port and the TAP, and check every repair port of the build. The eFuse
model ``sw_efuse_model`` keeps its bits across resets, and bits only go from 0
to 1. It answers a read exactly L cycles after the read is taken, with L set
by the test from 1 to 150. A burn takes a set-up time and a time per blown
bit, both set by the test. Chosen bits can fail to blow or read inverted, and
a burn can be cut after a given number of its bits, after which the test
resets the design. A burn blows its bits lowest first unless the test sets
another order of the 64 bit positions. A burn of a word that already holds
a blown bit, an address outside the array and a read and burn in one request
fail the run.

Expected values come from the testbench's own image builder and loader
(``tb_fuse_image``), written from the Interface Specification, sections
19.1 and 19.2. The builder encodes the SEC-DED words, the CRC-32C and the
records of each insertion. The loader runs the load rules on the array as the
eFuse model returns it and gives the repair port of every memory, the
failure flag, the ERRORS and LOAD_INFO counters, the first free word and the
number of reads of every word. A pass stops and misses at a blank word or
a word that is not skippable. After a torn header the loader goes back to
the word at which the first pass stopped and reads it again. ERRORS and the
words read of LOAD_INFO count every read. After each
load the test compares all of these with the design.

After a programming run the test checks the whole array. Words outside the
new insertion are unchanged, both copies of the insertion are equal and clean
codewords, and the header holds TYPE, MARKER, COUNT, zero reserved bits and
the CRC of the data words. The data words hold exactly the collected spares
that the last good load did not hold, with the second record zero in a last
word of one record. The order of the records within the insertion is not
checked, because the collect takes the streams of all groups at once and the
specification does not fix the order in which they interleave.

The table lists the tests. Each runs on both builds with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Stimulus
     - Check
   * - ``fuse_clean``
     - Two insertions, read latency 1 to 24, a software load, raw readback
       of every word over APB4 and of two words over the TAP
     - Loads match the reference, LOAD_DONE interrupt, LOAD with PROGRAM
       refused, raw words equal the array
   * - ``fuse_single_errors``
     - One bit error in every used word, copy A and copy B in alternate words
     - All records applied, no word of copy B read
   * - ``fuse_double_one_copy``
     - Double errors in two words of copy A
     - Copy B read once at each of those words, all records applied
   * - ``fuse_double_both``
     - Double errors in the same word of both copies
     - No record applied, ``repair_fail``, LOAD_FAIL interrupt on ``irq``,
       PROGRAM refused and nothing burned
   * - ``fuse_blank``
     - Blank array, read latency 1 to 150
     - H words read, nothing applied, no flag
   * - ``fuse_zero_record``
     - A record for memory 0, spare row 0, address 0, then a second
       insertion from register records
     - Memory 0 repaired alone, second insertion at word 2, both restored
   * - ``fuse_weak_bits``
     - TYPE of copy A's header fails to blow, copy A's first data word fails
       to blow, the same data word fails in both copies
     - One word corrected on read-back, retry with copy B, PROGRAM_FAIL with
       no header and nothing applied
   * - ``fuse_program_cut``
     - A run of three new records cut at every burn (data words of copy A,
       then of copy B, header A, header B), once after a random number of
       bits and once after all of them, then a reset
     - The next load matches the reference, applies the insertion whole or
       not at all without a flag, and a repeated run is restored
   * - ``fuse_merge``
     - A BIST repair and a register record programmed, then a second BIST
       repair in the last group and a held spare moved to a new address
     - Second insertion at the first free word, the held spare not written
       again, both insertions restored, headers read back over the TAP
   * - ``fuse_load_reset``
     - Six resets at random cycles of a load, an APB4 read in the first
       cycle after each
     - Repair ports clear in reset, BUSY set after it, the final load
       matches the reference
   * - ``fuse_header_noise``
     - Three insertions, three or four bit errors in one header word of
       copy A, copy B or both (24 trials on the large build, 32 on the small)
     - No record applied that a good header does not cover, no insertion
       in part, no insertion lost without ``repair_fail``, at most the
       array's word count read, result equal to the reference
   * - ``fuse_torn_reference``
     - Reference loader only: a torn copy A header at word 2 with COUNT 1
       to 5 and a wrong CRC over one data word, an insertion at words 4 to
       6, and the same header in copy B as well
     - Both good insertions applied, the reads of every word as worked out
       by hand, both passes stopped at word 4 and word 4 read again in both
       copies, and a failed load where copy B holds the header
   * - ``fuse_torn_header``
     - A run of new records of one group cut after every bit of copy A's
       header burn and of copy B's, lowest bit first, then a run with the
       same spares and one more, then a load. Then the cut points at which
       the torn word reaches the later insertion, under the first of
       highest bit first and random orders that has one
     - Every load matches the reference, no ``repair_fail``, every spare of
       the three runs at its repair port, at most the array's word count
       read plus two for each torn header
   * - ``powerup``
     - A full image of one record in each of 2 x (H - 1) memories at read
       latency 150, with copy A clean and with copy A uncorrectable in
       every word
     - Every repair port matches the reference when ``repair_done`` rises,
       within 12,000 cycles of the release of ``rst_n``

``make powerup`` runs ``powerup`` on the large build and prints the slower of
its two images as ``POWERUP:``. It measured 9,954 cycles with copy A
uncorrectable in every word (64 reads) and 5,058 cycles with copy A clean (32
reads), against the target of 12,000 cycles. A full image holds 62 records,
so it repairs 62 of the 256 memories of the large build.

On the large build ``fuse_header_noise`` fails and is listed in
``dv/known_failures.list``. A header word that is uncorrectable in copy A and
miscorrected to a data word in copy B is skipped, so its insertion is lost
without ``repair_fail``. The reference loader, which follows the load rules
as written, loses it too.

2.3 Races and Framer Corners
----------------------------

Some cover points need two events in one cycle, or a frame that begins
inside another. The tests of this section reach them from the ports. A race
is swept one cycle at a time across the moment that it targets, with the same
traffic in every step, so that one step lands in that cycle. The reference
model cannot know in which cycle a register write takes effect, so the test
gives it the outcome seen at the ports (PSLVERR, or what the node holds), and
checks that the outcome changes exactly once over the sweep, in the order
that the Interface Specification gives. ``bank_write_at_accept`` passes the
ingress beats to the model 100 cycles late, so that the model learns the
outcome of the write before it checks the header.

The table lists the tests. Each runs on both builds with seed 1, except
``record_queue_overflow``, which runs on the large build only.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Check
   * - ``prov_fail_hunt``
     - Three times, a hit sync word drops lock and the next frame, taken from
       HUNT, fails its CRC in its payload. The next sync word lies after that
       CRC.
     - The failing frame is sent with PROV and has no record, the frame
       after it is taken from HUNT with MISS 2, and nothing is adopted
   * - ``hunt_adopt``
     - Twice, a hit sync word drops lock and a header planted in that
       frame's payload starts a false frame whose last beat is the first beat
       of the next frame
     - The next frame is adopted (ADOPT, no egress frame)
   * - ``irq_set_and_clear``
     - A write-one-to-clear of BANK_DONE swept over 11 steps across its set by
       a commit, with only BANK_DONE enabled and ``irq`` watched every cycle
     - Earlier steps give a low pulse on ``irq`` that shrinks by one cycle
       per step down to one. Exactly one step then leaves ``irq`` high and
       BANK_DONE set, and later steps leave both low.
   * - ``bank_write_at_accept``
     - A write to bank 1's frame packet limit swept over 2 x 32 / W + 26
       steps across the acceptance of a 64-packet frame that names bank 1
     - A write without PSLVERR clears VALID1 and the frame fails its header
       check. A refused write leaves VALID1 set and the frame gets its
       record. Refusals start at one step and last to the end.
   * - ``clear_with_commit``
     - NODE_CTRL.CLEAR of a compare node swept over 48 steps from the last
       beat of a one-frame pattern whose fails lie in its first shifts
     - The node holds the frame's results or nothing. The steps run from
       results dropped ahead of the commit (CMPF clear) to results lost at or
       after it (CMPF set), and the first step is not of the second kind.
   * - ``record_queue_overflow``
     - As ``resp_record_queue_full`` with four lead patterns, and 60 empty
       frames back to back in each of three rounds
     - Records seen keep the model's order, a record is missing only where
       the bound held 16 or more as its CRC beat was driven, at least one is
       missing, STATUS.REC_OVF, IRQ_STATUS.REC_OVF and ``irq`` are set, and
       both bits clear
   * - ``xmask_write_clears_valid``
     - XMASK_LO and XMASK_HI of node 3, compressed in both banks and in
       compare mode in bank 1, each written to a bank that is valid and
       not in use. An empty frame of the other bank, a frame that names the
       written bank and a second empty frame follow, then a commit and a
       pattern through the bank
     - The write is accepted and clears only that bank's VALID. The frame
       naming the bank has no egress frame and no record, HDR_REJECT and
       LOCK_LOSS rise by one, and the next frame is sent with PROV and has
       MISS 1. After the commit the pattern's egress matches the model with
       the new mask. XMASK_HI reads zero in the small build.
   * - ``xmask_write_at_accept``
     - As ``bank_write_at_accept`` over 2 x 32 / W + 6 steps, with a
       one-frame pattern of 24 packets through node 3 in compressed stream
       mode. The sweeps write BANK_LIMIT of bank 1, XMASK_LO of bank 1 and
       XMASK_HI of bank 0, with both banks alike
     - As ``bank_write_at_accept``, and the X-mask reads the written value
       after an accepted write and the old value after a refused one. Each
       X-mask sweep's first refused step agrees with that of BANK_LIMIT
       within the length of the transfers.
   * - ``bank_write_in_validation``
     - A commit of bank 1, then a write of BANK_L, a write of XMASK_LO or a
       second commit after a delay from the commit's PREADY: 0 to 2 cycles,
       then by bisection up to 300 cycles, then every delay within two
       cycles of the end of BUSY. Only BANK_DONE is enabled at ``irq``
     - Access is refused with PSLVERR at delay 0 and accepted at 300, and
       the outcome changes once over the delays. A refused write leaves the
       register and VALID1 as they were, and a refused commit adds no
       second BANK_DONE. All three sweeps find the end of BUSY at the same
       delay within the length of the transfers.
   * - ``commit_both_one_refused``
     - A write of both COMMIT bits while one bank is held in use by an open
       four-frame pattern and the other bank has been written, once for each
       bank. Then a write of both COMMIT bits 0 to 3 cycles after a commit
       of bank 0, with bank 1 written
     - PSLVERR, and the written bank stays invalid and not busy for 300
       cycles with BANK_DONE clear. The second write is refused at least at
       delay 0, the outcome changes at most once, and a refused write leaves
       bank 1 invalid.
   * - ``err_node_early_rules``
     - Each bank is validated with rule 3 or rule 6 failing at the last
       node, then with P = W - 1, P = P_MAX + 1, L = 0, or P and L both zero,
       with the last node's fault kept. Then both banks in one commit, one
       failing rule 1 or 2 and the other failing at the last node
     - ERR 1 or 2 with ERR_NODE zero, although ERR_NODE held the last node
       before, and the other bank's VALID, ERR and ERR_NODE unchanged

A frame that the hunt finds after a failed provisional frame, with its sync
word partly inside that frame, has had its first beats sent already. Section
6.4 of the Interface Specification has such a frame adopted, and
``hunt_adopt`` checks that the design does so.

A clear ahead of the commit discards the results that the frame has pending,
so the commit then reports no fail (Interface Specification, section 9.3).
A clear before the frame's fails are compared leaves them to be logged. From
the ports alone these two cases are told apart only by the step at which the
clear lands, so ``clear_with_commit`` checks the order of the outcomes over
the sweep rather than the outcome of each step.

The Interface Specification bounds validation at 256 cycles but does not give
its length, so ``bank_write_in_validation`` finds the end of BUSY from the
outcomes. A write takes effect within its own transfer, so the event that a
sweep targets lies between one cycle and the transfer's length after the
setup of the step at which the outcome changes. Sweeps of different
registers over the same event must agree within that range, which is how
``xmask_write_at_accept`` and ``bank_write_in_validation`` compare the X-mask
registers with the other bank registers.

2.4 Held Frames
---------------

A frame that the second tracker passes while a provisional frame runs is held
until the provisional verdict (Interface Specification, section 6.4). The
tests of this section build the false frame from a sync word and a header
that pass their checks, laid into the payload or CRC field of a tester frame,
and end it at a chosen beat. Each runs on both builds with seed 1 and a cycle
watchdog of 100,000.

The table lists the tests.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Check
   * - ``held_adopt``
     - Twice, on patterns of 40, 5 and 15 packets (frame packet limit 40), a
       hit sync word drops lock in the first frame, and a header in its
       payload starts a false frame whose CRC ends one beat after the second
       frame
     - The hit frame has no record. The second frame is adopted at the false
       frame's verdict (ADOPT, MISS 1, no egress frame). The third frame,
       whose sync word begins in the false frame's last beat, is adopted in
       LOCKED with MISS 0. The next pattern's frames are sent without PROV
       and have MISS 0. The hit pattern is not captured (CAP 2 on its LAST
       frame), ADOPTED reads 4, LOCK_LOSS reads 2, and lock returns within
       two frame lengths.
   * - ``held_adopt_same``
     - As ``held_adopt``, with the false frame's CRC ending in the second
       frame's last beat
     - As ``held_adopt``, except that the third frame begins after the false
       frame and is sent without PROV, and ADOPTED reads 2
   * - ``held_forged``
     - Frames of one 64-bit packet, both banks with a frame packet limit of
       1, SEQ_WINDOW 0xB0 and HUNT_LIMIT 7. A FIRST frame of COUNT 0 on bank
       1 (SEQ 0xA8) comes first, as if forged by noise. The tester's frame
       SEQ 0xA9 on bank 0 follows, and its last payload beats and CRC field
       (with the next beat on the 8-bit bus) hold a sync word and a header
       (FIRST, COUNT 1). Its first 32 payload bits are solved so that its CRC
       field holds those bits. An empty frame (SEQ 0xAA), a LAST frame (SEQ
       0xAB) and six two-frame patterns follow.
     - The forged frame is sent with PROV and MISS 15. SEQ 0xA9 has no
       record. SEQ 0xAA is adopted with MISS 1 on the 32-bit bus and MISS 15
       on the 8-bit bus, where the HUNT_LIMIT waiver holds. SEQ 0xAB begins
       in the false frame's last beat on the 8-bit bus and is adopted there
       with MISS 0 (ADOPTED reads 2). On the 32-bit bus it is sent without
       PROV (ADOPTED reads 1). Every later frame is sent without PROV and
       with MISS 0. LOCK_LOSS and HDR_REJECT read 1, six patterns are
       captured, and lock returns within two frame lengths of the end of the
       noise.
   * - ``held_dropped``
     - Twice, on patterns of 40, 5, 5 and 10 packets, a hit sync word and a
       false frame as in ``held_adopt``, which ends two beats after the
       header of the third frame. That header has a bit error.
     - The first three frames have no record, so the passed second frame is
       dropped. The fourth frame is taken from HUNT (PROV, MISS 3), nothing
       is adopted (ADOPTED reads 0), and lock returns within two frame
       lengths.
   * - ``held_bank_write``
     - Three patterns of 40, 5 and 15 packets, then an orphan frame of 40
       packets on bank 0 whose sync word is hit and whose payload holds a
       false header, an orphan frame of 2 packets on bank 1, 400 idle
       cycles, an orphan frame of 5 packets on bank 0 and three more
       patterns. The false frame ends one beat after the bank 1 frame. In
       the idle cycles BANK_LIMIT of bank 1 is written and bank 1 is
       committed. After the false frame's verdict BANK_LIMIT of bank 1 is
       written again and bank 1 is committed.
     - While held, both accesses get PSLVERR, BANK_LIMIT keeps its value,
       BANK_STATUS shows VALID1 and IN_USE1 without BUSY1, and STATUS.PROV
       is set. After the verdict IN_USE1 is clear, the write is taken and
       clears VALID1, and the commit sets it again. The bank 1 frame is
       adopted with MISS 1 and the frame behind it with MISS 0, ADOPTED
       reads 2, LOCK_LOSS 1, and six patterns are captured.
   * - ``held_fail_hunt``
     - As ``held_adopt``, with a bit error in the second frame's payload.
       The false frame ends in the second frame's last beat the first time
       and one beat later the second time.
     - The first two frames have no record. The third frame is taken from
       HUNT the first time (PROV, MISS 2) and adopted by the hunt the second
       time (ADOPT, MISS 2), both with CAP 2. Later frames have MISS 0
       without PROV. ADOPTED reads 1, LOCK_LOSS 2, and lock returns within
       two frame lengths.
   * - ``held_window``
     - SEQ_WINDOW 2 and HUNT_LIMIT of four frame lengths at the frame packet
       limit. Patterns of 40 and five times 4 packets. The sync word of a
       pattern's first frame is hit and a false frame in its payload ends
       one beat into the sixth frame.
     - No frame of the hit pattern has a record and nothing is adopted. The
       first frame with a record is taken from HUNT with PROV and MISS 15,
       its header ends more than HUNT_LIMIT cycles after the header of the
       hit frame, and the header of the frame before it does not. LOCK_LOSS
       reads 1.
   * - ``held_bank_rule``
     - As ``held_adopt``, with the false header on bank 1 and FIRST (bank 1
       as bank 0, frame packet limit 40). The false frame ends in the third
       frame's last header beat the first time and three beats later the
       second time.
     - The first two frames have no record. The third frame is adopted with
       MISS 2 and CAP 2. Later frames have MISS 0 without PROV. ADOPTED,
       LOCK_LOSS and ABANDONED read 2, and lock returns within two frame
       lengths.
   * - ``held_makeup``
     - A bank with no node, P = W, L = 1 and a frame packet limit of 64,
       SEQ_WINDOW 40. Three times, from LOCKED at frames s and s + 1 and 30
       idle cycles: the sync word and header of a false frame P (s + 3), two
       zero beats and a frame R (s + 4, two packets) that ends on P's
       claimed last beat, then directly the same with Q1 (s + 6) and S1
       (s + 7), a gap, the same with Q2 (s + 9) and S2 (s + 10), and frames
       s + 11 to s + 14. The gap is two zero beats the first time, an idle
       cycle and a zero beat the second time and two idle cycles the third
       time.
     - R is adopted with MISS 2. S1 has no record, because nothing of R's
       two owed cycles is made up at Q1's verdict. S2 is adopted with MISS
       5, and frames s + 11 to s + 14 are sent without PROV and with MISS 0.
       The model refuses exactly three adoptions, and ADOPTED and LOCK_LOSS
       read 6.
   * - ``adopted_window_write``
     - The bank of ``held_makeup``. Four times, from LOCKED at a frame s: the
       sync word and header of a false frame P (s + 2) at the boundary, two
       zero beats and a frame R (s + 19, 32 packets) in whose fifth payload
       beat P's claimed length ends, then frames s + 20 and s + 21.
       SEQ_WINDOW is written with 0, 1, 2 and 3 in turn during R's payload,
       after P's verdict, and with 40 again after s + 21.
     - No assertion fails. R is adopted in flight with MISS 15, STATUS.LOCKED
       is set after it, frames s + 20 and s + 21 are sent without PROV and
       with MISS 0, and ADOPTED and LOCK_LOSS read 4.
   * - ``held_adopt_rounds``
     - The bank of ``held_makeup``. Three frames, then 20 rounds, each from
       LOCKED at a frame s - 1: the sync word and header of a false frame P
       (s + 1) at the boundary, two zero beats, a frame R (s + 2, two
       packets) that ends one beat before P's claimed last beat, a frame T
       (s + 3) that begins in P's last beat, frames s + 4 and s + 5 and 30
       idle cycles. The traffic drains after every round. After the last
       round one frame of COUNT 0 follows.
     - P has no record. R is adopted at P's verdict with MISS 2 and T in
       LOCKED with MISS 0, and frames s + 4 and s + 5 are sent without PROV
       and with MISS 0. After every round STATUS.REC_OVF is clear and at
       most one record waits. After the empty frame only its own record
       waits. The records leave in frame order, each once, and exactly one
       record frame is sent in each round, because P's header can stand
       for R's record only. The model marks T's record alone and refuses no
       adoption, and ADOPTED reads 40 and LOCK_LOSS 20.

Lock returns at the end of the header of the first frame after the error
that receives a record, or at its verdict when that frame is adopted, which
for a held frame is the false frame's verdict. The distance is counted from
the first beat of the hit frame (from the first beat after the noise in
``held_forged``) and divided by the length of a frame at the frame packet
limit.

The stimulus of ``held_forged`` follows the trace of the relock proof in
which noise forges a frame (formal proofs, section 3.7). On the
32-bit bus the sync word lies in the tester frame's last payload beat and
the header fills its CRC field, so the empty frame passes in the false
frame's last beat rather than one beat before it.

A frame that follows an adopted held frame in LOCKED, and whose sync word
begins inside the failed provisional frame, is adopted. The reference model
gives it a missing count of zero even where the HUNT_LIMIT waiver held at the
provisional verdict, because the framer returned to LOCKED at the held frame.

The reference model applies the bank rule at the second tracker's boundary
to every candidate that is not FIRST, as in LOCKED. A candidate refused there
is examined again by the hunt from the same beat, where its missing count is
at least 1 and the rule does not apply, so it is taken in the same cycle.
The records are the same whether the rule is applied at the boundary or not.
``held_bank_rule`` therefore checks that the refused candidate is taken
again without delay, and that the held frame is dropped, but it cannot tell
whether the design applies the rule there.

The reference model gates adoptions at a provisional verdict with the count
of owed cycles of section 6.4 of the Interface Specification. Every beat
that the hunt passes over, and every beat of an adopted frame but the last
one of a frame that passes, lowers the count once, and the model takes the
idle cycles from the cycle numbers of the pin beats. Beats that the
in-system source sends carry the cycle of the last pin beat, so idle cycles
between them are not counted. A refused held frame makes the model hunt on
from that frame's boundary. A frame in flight that the gate would refuse is
not modelled, and the model reports it as an error, so a test that reaches
it fails.

2.5 Pins Given Up
-----------------

A run of the in-system source that waits for the pins gives them up after
max(PIN_TIMEOUT, 8) cycles without a pin beat inside a frame, and the
framer completes or breaks what it holds with fill beats of value zero
(Interface Specification, sections 6.7 and 16.5). The reference model
counts the wait at the pins, restarting only at beats that it takes while a
tracker is inside a frame. From the give-up it drops pin beats, feeds the
fill beats and makes the CUT record. The test arms the count once the run's
first frame has been read from memory and while a pin frame is still
arriving, because the source waits only from then on, and the count is
zero inside a frame. The run's frames reach the model after the fill
beats.

Each test runs on both builds with seed 1 and a cycle watchdog of 300,000.
The scoreboard checks every egress frame, the cut frame included, and every
record bit by bit against the model. Node 1 compares, with faults in its
core, so that its fail flags show whether unload is valid after the cut.
Each test but ``pin_model`` also checks the following:

* ACTIVE, polled in the source's STATUS, is low in every read that ends
  before the give-up and rises within F + 12 cycles after it, where F is
  the number of fill beats. A read samples STATUS between its request and
  its answer, so the check allows the two to three cycles of a read.
* Exactly one record carries CUT, with CRCE and RSEQ as given below, or
  none where the framer held no pin state.
* The LAST frame of the broken pattern, sent by the source, reports CAP 2
  (there is no broken pattern in ``pin_cut_stray`` and ``pin_cut_noise``),
  and the number of captures is that of the whole patterns.
* The run ends with DONE and PIN_CUT, and no frame is adopted.
* The model's framer held, at the give-up, the state that the stimulus aims
  at (a locked or provisional frame, a provisional frame with the second
  tracker inside a frame, a frame being adopted, or a sync word or header).

In the table, the broken pattern has frames of 90, 25 and 5 packets (90, 5
and 25 in ``pin_cut_prov``), and a captured pattern of 120 packets comes
ahead of it. The source's run starts with the frame that follows the last
whole pin frame and adds three whole patterns, the first of them in frames
of 5 and 115 packets in ``pin_cut_stray``, ``pin_cut_after_last`` and
``pin_cut_abort``, so that the run waits before the pins end. PIN_TIMEOUT is
100 unless the table gives another value.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Check
   * - ``pin_model``
     - The reference model alone. The wait count with PIN_TIMEOUT 3 and
       65,535, a beat in the limit cycle, and give-ups inside a locked frame,
       after a header, inside or after a sync word, inside a provisional
       frame whose second tracker is inside a false frame, inside a frame
       being adopted, after a stray sync byte and between frames
     - The number of fill beats, the records and their CUT, CRCE and MISS
       bits, LOCKED or HUNT after the fill, the reference frame kept after a
       cut provisional frame, unload invalid in every node, and nothing
       reported for a give-up between frames
   * - ``pin_cut_locked``
     - PIN_TIMEOUT at its reset value. The pins stop halfway through the
       payload of the second frame.
     - PIN_TIMEOUT reads 1,024. CUT and CRCE with the cut frame's SEQ. The
       cut frame leaves the egress at full length.
   * - ``pin_cut_prov``
     - The broken pattern comes first, so its first frame is provisional,
       and that frame's FIRST flag is cleared. A sync word and header
       planted in its fifth payload beat start a false frame of 90 packets,
       which the second tracker is inside at the cut. The pins stop two
       thirds into the payload.
     - CUT and CRCE with the provisional frame's SEQ and MISS 0, nothing
       adopted, and the next frame taken from HUNT with PROV and MISS 15,
       because no reference frame exists
   * - ``pin_cut_adopt``
     - The sync word of the first frame is hit, and a header planted in its
       payload starts a false frame that ends ten beats after the second
       frame's header, so the second frame is adopted. The pins stop 30
       beats into the second frame.
     - CUT with CRCE clear and the adopted frame's SEQ, no ADOPT record, and
       the third frame taken from HUNT with MISS 2
   * - ``pin_cut_sync``
     - The pins stop after the first half of the second frame's sync word
       (after the whole sync word on the 32-bit bus). The source sends that
       frame again whole.
     - CUT with CRCE clear and RSEQ 0. The frame sent again is taken from
       HUNT without a missing count, and the pattern is still not captured.
   * - ``pin_cut_header``
     - The pins stop after the second frame's header
     - CUT and CRCE with that frame's SEQ, and its egress frame carries zeros
       in every payload bit that no node owns
   * - ``pin_cut_noise``
     - After the first frame of the broken pattern, the pins send random
       beats that form no frame, 300 more than PIN_TIMEOUT
     - The pins are given up while the beats go on. No CUT record where the
       framer holds no pin state, so the broken pattern is captured, being
       continued by the source. Where the noise ends in part of a sync word
       the test expects the CUT record of a sync cut instead.
   * - ``pin_cut_stray``
     - The broken pattern is sent whole, followed by one beat that holds the
       first byte of the sync word (the whole sync word on the 32-bit bus)
     - CUT with CRCE clear and RSEQ 0, and every pattern captured
   * - ``pin_cut_after_last``
     - As ``pin_cut_stray`` with PIN_TIMEOUT 16, node 0 lowering
       ``capture_ack`` after T_TO and the other cores acknowledging at A_MAX,
       so that the pins are given up inside the LAST frame's capture window
     - The give-up comes 16 cycles after the LAST frame's CRC beat, and the
       CUT record directly follows that frame's record. The pattern that the
       LAST frame ends is captured, and unload is invalid for the next one.
   * - ``pin_cut_abort``
     - The pins stop three payload beats into the second frame. CTRL.ABORT
       is written as soon as the model gives the pins up, and random pin
       beats arrive from six cycles after the give-up until 15 cycles before
       the fill ends. The third frame of the broken pattern and three
       patterns follow on the pins once the fill is over.
     - STATUS reads ABORTED and PIN_CUT, FRAMES_SENT 0. The cut frame's
       egress holds fill beats only, so no pin beat met the fill, and the
       pins are seen again after it.
   * - ``pin_cut_max``
     - As ``pin_cut_locked`` with PIN_TIMEOUT 65,535
     - As ``pin_cut_locked``. ACTIVE, BUSY and PIN_CUT are read every 100
       cycles of the wait.
   * - ``pin_cut_short``
     - PIN_TIMEOUT 3 and a broken pattern of 50, 65 and 5 packets. The run
       starts inside the second frame, which the pins leave three quarters
       into its payload. After six idle cycles one more beat of the frame
       follows.
     - The late beat is taken, because the limit is 8, so the egress frame
       holds it rather than a fill beat
   * - ``pin_limit_beat``
     - PIN_TIMEOUT 60. Twice, the pins stop inside the second frame and
       send one more beat, 60 cycles after the last beat the first time and
       61 cycles after it the second time.
     - The first time the beat is taken and the give-up comes 60 cycles
       after it. The second time the beat is dropped and a fill beat takes
       its place.
   * - ``pin_timeout_regs``
     - PIN_TIMEOUT 40, a give-up inside a frame, then a second run of eight
       patterns with a write of PIN_TIMEOUT while BUSY
     - PIN_TIMEOUT reads 1,024 after reset and keeps bits 15:0 of a write.
       STATUS reads DONE and PIN_CUT after the first run, and START clears
       PIN_CUT. The write while BUSY gets PSLVERR and leaves the value, which
       can be written after the run.
   * - ``pin_cut_record_frames``
     - One node with one chain in stream mode, P = W, L = 4, PIN_TIMEOUT
       64. In 22 rounds (20 on the 32-bit bus) a one-frame pattern is sent
       on the pins, then the first 1 to 7 beats of the next frame (its sync
       word alone on the 32-bit bus), and a run of that frame from memory
       gives the pins up. After the last round one frame of COUNT 0 follows.
     - Every round ends with DONE and PIN_CUT and STATUS.REC_OVF clear, and
       at most one record, the run frame's, waits after it. After the
       empty frame only its own record waits. Exactly one record frame is
       sent in each round, because each give-up finds the lead frame's
       record waiting and no egress frame in progress. The 22 (20) CUT
       records have CRCE clear, and 44 (40) patterns are captured.

The reference model hunts from the beat after a cut provisional frame and
keeps the reference frame, as after a false sync, and the frame's egress
frame carries PROV. It opens and closes patterns for a provisional frame at
its start, as for any provisional frame, so ``pin_cut_prov`` clears the cut
frame's FIRST flag rather than depend on that reading. The model counts the
beat that completes a header as outside the frame, and a frame whose header
ends in the cycle of the give-up as cut. A header completed
by fill beats fails its check whatever its bits, so a fill of a sync word
begun in LOCKED costs lock once (LOCK_LOSS), and on the 32-bit bus the whole
sync word with a fill header also counts in HDR_REJECT. A CUT record without
a frame counts in no global counter and raises no interrupt.

A record that no status header stands for makes the egress owe a record
frame (Interface Specification, section 10.3). The reference model marks
every CUT record with CRCE clear and every ADOPT record except the first one
made between the verdict of a provisional frame that fails its CRC without
being cut and the next acceptance of a delivered frame. The scoreboard takes
a frame with RF set in its status header as a record frame of three fields,
checks its sync word, its header (RF, RV and the record, PROV and SEQ zero)
and its CRC, and puts its record into the record order between the frames
around it. A record frame is accepted only while the model has marked more
records than record frames were sent. A mirrored header can take over an
owed record frame, so the scoreboard does not require one record frame for
each marked record, and only ``pin_cut_record_frames`` and
``held_adopt_rounds`` count them. ``pin_cut_record_frames`` does not poll ACTIVE and has no
broken pattern, so of the checks listed above it makes the one on the run's
end and the one on the state that the model's framer held, a sync word or
header.

2.6 Scan Compression
--------------------

The reference model holds its own ring generator and compactor per node,
written from section 8.6 of the Interface Specification with the tables
typed from the specification. The ring changes only at a shift of its node
in a compressed mode. Every node keeps its own shift index k in the model,
in all four modes. It restarts at each delivered FIRST frame and advances
only at the node's own shifts, and it sets the chain loading, the returned
responses, the fails, the ring clear and the shift index of log entries. A
node that was not enabled in the frames since the last FIRST frame therefore
shifts an orphan frame of another bank from k = 0, while a node enabled in
them continues its count. The model returns the slot bits of section 4.4 in
every mode, keeps output fails pending per frame and commits them with the
frame's verdict like chain fails, counts them in their own counters and logs
them with OUTPUTS set. The register check reads OUT_FAIL_COUNT and the
LOG_KIND past the last entry only for nodes that were compressed in some
bank, so that other runs make few extra reads. The scoreboard checks every
egress frame bit by bit, and each core's shift count before every capture
request.

Each test runs on both builds with seed 1. ``compress_random`` also runs
with seed 2 on the small build, whose traffic holds such an orphan frame
after a lost FIRST frame. The table gives the tests.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Test
     - Stimulus
     - Checks
   * - ``compress_modes``
     - Both compressed modes with m = 1 and m = CH_MAX and every allowed q,
       sharing banks with stream and compare nodes, chains shorter than L,
       shifts with k >= l_c, X-masked chains that hold faults, a pattern
       abandoned after a lost frame, and banks that break rules 7, 8, 4
       and 5 with compressed nodes
     - Egress, fail counts of both kinds, the log with LOG_KIND, the error
       codes and X-mask read-back
   * - ``compress_capture``
     - Single-frame patterns at P = W and short patterns whose last command
       carries the capture, with compressed and uncompressed nodes in one
       bank and a fail on the last shift. Three LAST frames are sent with
       no idle beats after them, so that the capture follows the last shift
       without waiting for the verdict
     - Each core's shift count before its capture, and the commit of the
       last shift's fail in its own pattern. The test fails if no capture
       followed its last shift directly
   * - ``compress_alternate``
     - Node 2 in compare mode in bank 0 and in compressed compare mode with
       q = 4 in bank 1, alternating by pattern, with fails on both sides and
       a CLEAR
     - Both counter sets and the OUTPUTS bit of every log entry by pattern
       number
   * - ``compress_xmask_join``
     - Node 0 shifts back to back in bank 0 while node 1 joins through bank
       1 in compressed compare mode, with a new X-mask and chain 5 driving
       X. Writes of the X-mask to bank 0 while it is in use. The run keeps
       the design in four states (``+FOUR_STATE``)
     - No unknown bit on ``pkt_out_data`` while ``pkt_out_valid``, the
       egress against the model, PSLVERR with VALID0 kept and the X-mask
       unchanged for the refused writes
   * - ``compress_faults``
     - An overrun, a CRC error in a middle frame and ``rst_n`` inside
       compressed patterns, each followed by clean compressed patterns
     - Egress, records, counts and log, and exactly L shifts of every core
       between clean captures
   * - ``campaign_compress``
     - The bit-error campaign stream of 300 frames (small build) or 120
       frames (large build) with compressed nodes
     - Every corrupted frame flagged and no capture on one
   * - ``compress_random``
     - Constrained-random traffic from the seed over six nodes (eight of
       the 48 in the large build, node 0 always among them), in 64 epochs
       (small build) or 10 (large build). Every bank map draws each node's
       enable, mode, m, q, chain count, offset gap, X-mask, P and L, and
       an uncompressed node sometimes carries random M, Q and X-mask
       fields. Chain lengths (zero and L included) and core faults are
       drawn per epoch with both banks idle, because CHAIN_LEN is refused
       while a bank is in use. Each core's acknowledge latency (1 to A_MAX,
       fixed or random per handshake) is drawn per group of patterns.
       Inside an epoch the traffic moves from bank to bank, and the idle
       bank is written again while the other is in use, sometimes first
       with a map that breaks rule 7 or 8, so that nodes join and leave.
       Expected bits are flipped and bit errors and lost frames are planted
       at random. Every fourth epoch sends single-frame patterns at P = W
       without idle beats until frames overrun, then clean patterns
     - Egress, records, shifts and captures against the model, both sets
       of fail counts and the log at the end of every epoch, and each
       pattern's capture outcome from the stimulus. IN_USE is read inside a
       frame of the bank in use, where a write to its X-mask, its map or a
       CHAIN_LEN register must be refused without effect. A one-line
       summary gives the draws by mode, q and m. The test fails when a mode
       or an allowed q was never drawn, when an overrun epoch forced no
       overrun, or when no join, leave, commit beside a bank in use, bit
       error, chain fail or output fail occurred
   * - ``compress_switch``
     - Six batches of eight short patterns that alternate between the banks
       (L = 8 and L = 10, frames of one to three packets). Nodes 0 to 2 are
       compressed in both banks with their own m, q, offset and X-mask, and
       node 0 has faulty chains that are masked in one bank only. A switch
       follows a LAST frame and T_W idle beats, or a frame of a pattern that
       is then abandoned, with the FIRST frame of the other bank directly
       behind it
     - Egress, records, both sets of fail counts and the log after each
       batch. The run fails when a kind or direction of switch is missing,
       when a kind shows no output fail where it compares, or when on the
       32-bit bus no response of the old bank is still in the block at the
       first shift of the new one

The decompressor and the compactor also have a unit testbench
(``compress``) with a model of its own, and the four-state runs
``compress_xmask`` check that a masked chain carrying X leaves every output
known. The scheduler unit testbench checks codes 7 and 8, their order
against the other rules, the four-bit error fields and the X-mask register
rules. Every taken X-mask write must leave on the write bus once, in the
cycle of its answer and with its node, bank, half, strobes and data, every
refused or other write must leave nothing there, and the scheduler must not
answer a read of XMASK_LO or XMASK_HI. The same bench sweeps a bank register
write, an X-mask write, a commit of the bank and a commit of both banks over
every cycle of the bank's validation and past its end. Each must be refused
with no effect while BUSY is set in the cycle that takes it and taken after,
and each sweep must see both outcomes. A commit of both banks is refused
whole, leaving BANK_STATUS as it was, when one bank is in use, busy or named
by a header accepted in the cycles around the commit. ERR_NODE must read zero
after rules 1 and 2 fail where the previous validation left the last node
there. The node unit testbench drives the X-mask write bus for its own node
and for others, with random strobes, reads the X-masks at the scheduler's
addresses and checks that the node answers no X-mask write and no X-mask
read of another node. It also lands NODE_CTRL.CLEAR from three cycles before
to three cycles after the cycle in which the node counts a FIRST frame, and
the frame's first log entry must carry pattern number 1 only where the clear
came first. The bounded proof ``node_modes`` in ``make formal`` shows that two
nodes whose maps differ only in their mode fields shift and raise
``capture_req`` in the same cycles (formal proofs document, section 5).
The proof ``seq_room`` (``make -C formal seq-room``, outside CI, because it
takes the former module from the repository's history) shows by k-induction
that the sequencer's command issue, whose window room check became a set of
equality compares for timing, acts exactly as it did with the subtraction
(formal proofs document, section 6).

2.7 Node Assertions
-------------------

The node checks its slot and its compressed modes with assertions that hold
a model of their own next to the design, so that a fault in the logic they
watch cannot also hide it. The table gives these assertions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``a_map_end``
     - The map end and next end registers of each bank equal OFFSET + S and
       OFFSET + S + P, with S worked out from the map entry by mode
       (section 4.4 of the Interface Specification)
   * - ``a_reply_own_lanes``
     - The owned lanes of each reply equal the lanes of its unload beat that
       fall in the slot of this packet or, with ``has_next``, of the next
       one, from the same map model
   * - ``a_reply_inside_slot``, ``a_reply_inside_own``
     - No reply data bit lies outside those lanes, or outside the lanes
       that the reply marks as owned
   * - ``a_xmask_of_shift_bank``
     - A compressed shift at the compare stage uses the X-mask of the bank
       that its command named, carried from stage 0 with the shift
   * - ``a_xmask_not_written_in_shift``
     - No X-mask write for the node reaches the bank of a shift at stages 0
       to 3
   * - ``a_ring_with_compressed_shift``
     - The ring state changes only in the cycle of a shift to the core in a
       mode that the command's bank makes compressed
   * - ``a_known_reply``
     - A reply half is known unless it reads a window entry written by a
       shift with an unknown ``scan_out`` on a chain that the X-mask left
       in. Entries are marked and cleared per write, so the check holds
       again once such chains are masked
   * - ``a_known_compressed_compare``
     - A compressed shift whose unknown chains are all masked gives known
       outputs and fails

Each of these was made to fire by a planted fault. The faults are
deliberate test bugs, applied one at a time to a copy of the RTL in the
build folder and never to the product, and each copy ran the node unit runs
of ``dv/unit.list`` with their own command and seed. The table gives the
fault, the runs and the assertions that fired. Every run in the table
failed.

.. list-table::
   :header-rows: 1
   :widths: 36 20 44

   * - Planted fault (deliberate test bug)
     - Runs
     - Fired
   * - Compressed compare slot one bit wider (m + 2q + 1)
     - ``node_small``, ``node_large``
     - ``a_map_end``, ``a_reply_own_lanes``
   * - Owned lanes up to and including the upper bound
     - ``node_small``, ``node_large``
     - ``a_reply_own_lanes``, ``a_reply_latency``, ``a_disjoint_parts``
   * - Next packet's lanes owned without ``has_next``
     - ``node_small``, ``node_large``
     - ``a_reply_own_lanes``, ``a_reply_inside_slot``,
       ``a_shifted_next_valid``
   * - Reply data not masked by the owned lanes
     - ``node_small``, ``node_large``
     - ``a_reply_inside_slot``, ``a_reply_inside_own``
   * - Compactor X-mask taken with the stage 0 bank
     - ``node_small``, ``node_large``
     - ``a_xmask_of_shift_bank``
   * - Ring advanced at every shift, in every mode
     - ``node_small``, ``node_large``
     - ``a_ring_with_compressed_shift``. The testbench itself passed,
       because the first shift of each compressed pattern clears the ring
   * - Ring advanced at every compressed beat
     - ``node_small``, ``node_large``
     - ``a_ring_with_compressed_shift``
   * - Compactor masks with an XOR, which passes X from a masked chain
     - ``node_xmask_small``, ``node_xmask_large``
     - ``a_known_reply``, ``a_known_compressed_compare``,
       ``a_known_outputs``. ``a_known_reply`` fired in the masked patterns
       that follow the unmasked ones, where the former check, which stopped
       at the first unmasked unknown, did not

The node testbench also drives both output fail counts of a compressed
compare node with q = 2 to 255 and on past it, while two chain counts hold
the small values of a few compare-mode patterns. Its check failed on both
builds for an output count that wraps and for output fails that count in
the chain counts.

At the top level, the same kind of fault, with the compactor's X-mask taken
with the bank of the command at stage 0 instead of the stage 3 bank, was
applied to a copy and run with ``compress_switch`` on the large build. The
run failed with egress payload, CRC and fail log mismatches against the
model (41 errors), where the compression tests that do not switch banks
with shifts in flight pass on such a fault.

2.8 Transparent March Test
--------------------------

The transparent run is checked at the top level against the reference model
``tb_transparent_model`` (``dv/tb/tb_transparent_model.svh``), which is
written from section 18.8 of the Interface Specification. At the start of
every test the model runs the worked example of section 18.8.9 and must give
its streams, write data, signatures and restored contents.

Each memory of the testbench has a functional owner in ``sw_mem_model``. The
owner reads and writes random data through a port of its own while
``hold_ack`` is low, and keeps what it wrote. It raises ``hold_ack`` a random
number of cycles after ``hold`` rises and drops it a random number of cycles
after ``hold`` falls. A test can make it stall (``hold_ack`` never rises),
keep ``hold_ack`` high after its release, or drop ``hold_ack`` a set number
of cycles after it rose. The owner logs each turn: the cycles of the
handshake edges, every test request, the contents as ``hold_ack`` rose and as
``hold`` fell, and ``intact``. It checks the rules of section 18.8.1 at its
port, listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Rule
   * - Meeting
     - A functional access and a test access never meet on one memory
       (concurrent assertion)
   * - Test request
     - Only in a cycle after one with ``hold_ack`` high
   * - ``hold`` rising
     - Only after a cycle with ``hold_ack`` low
   * - ``intact``
     - Only in the first cycle with ``hold`` low. Where it is high on a
       memory without faults, every word holds what the owner had
   * - Functional reads
     - On a memory without faults, every read returns what the owner holds
   * - One turn
     - At most one memory of a group has ``hold`` high

From the contents as ``hold_ack`` rose, the model predicts the whole request
stream of the turn (address, read or write, write data, and the cycle of
each request from its phase's first request), both signatures, the result,
``intact`` and every word and read count as ``hold`` fell. A turn cut short
is predicted from the rule of its ending: HOLD_LOST from the cycle in which
``hold_ack`` fell, an abort before the test phase from t_A, and an abort in
the test phase from the element instance due in t_A + 1, where t_A is two
cycles before PREADY of the ABORT write (section 18.9). The phase lengths
must equal N_P and N_T of section 18.8.4, and the turn's events must fall in
the ranges of section 18.8.5.

After every run the test compares STATUS, TSUMMARY, SUMMARY, FAILS,
INTERMITTENTS, SIG_PREDICT, SIG_TEST, CTRL and IRQ_STATUS of each group, the
RESULT of every tested memory and of its untested neighbours, and the repair
ports, with the model. While a run goes on, STATUS is polled and PHASE must
read 12 to 15, or 1, 2 or 11 between and after the turns. Section 18.9 names
the latter the selection and finishing values, which the test takes as 1
and 2 (select and set up the memory) and 11. The test then reads every word
of each tested memory through the owner's port, which must return what the
owner holds or, on a faulty memory, what the model's copy reads.

The faults are those of section 2.1, placed by the fault functions of the
memory model. Most runs use memories of 128 rows by 2 column groups, which
are geometry class 3 (``CFG.geom_rows[3]``). The tests use the first and
the last group, so both groups of the small build and two of the eight of the
large build. A large-build run costs about three times as much per cycle
with all eight groups busy, which outweighs running more turns at once. ``transparent_abort`` and
``transparent_hold`` use the program (w0); up (r0, w1); down (r1, w0), which
has an added read, gaps and a restore at 8 cycles per address. Every test runs on both builds
with seed 1. The table lists the tests.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``transparent_keep``
     - March C- on three memories in each of two groups with owner traffic,
       and a neighbour outside the run with traffic of its own. Every word is
       read back through the owner
   * - ``transparent_programs``
     - March C- and random programs (reads expecting any datum, write-only
       and read-only elements, both orders) over each background alone and
       all four together, BACKGROUNDS of zero, and one write-only element
       that issues nothing
   * - ``transparent_read_first``
     - A program that starts with a read over the solid and checkerboard
       backgrounds, and one whose read expects the inverse of the last
       write, each keeping every word (RT-1)
   * - ``transparent_faults``
     - Stuck-at, transition, coupling and intermittent faults in main cells
       and in enabled spares, eight memories in each of two runs. Stuck-at
       and transition faults must give FAIL, the others the result that the
       model predicts
   * - ``transparent_abort``
     - ABORT in the prediction phase, in each hold wait, in the last cycle
       of the limit, in the cycle ``hold_ack`` rises, in the test phase
       (followed by a second ABORT), at an element boundary, in the cycle
       before the first test request and after the last test request, and
       in the cycle in which ``hold_ack`` falls (HOLD_LOST), with the memory
       after it left untested. The large build
       runs the points in the prediction phase, both hold waits, the test
       phase and at a boundary only. Each ABORT after the first is
       timed to its planned t_A, and STATUS must show DONE and ABORTED at
       the deadline of section 18.8.6
   * - ``transparent_hold``
     - An owner that stalls, one that keeps ``hold_ack`` high after its
       release (HOLD_TIMEOUT without ``hold`` in the next run), one that
       drops it early, ``hold_ack`` rising in the last cycle of the limit
       and one cycle later, a HOLD_LIMIT below the floor, ``hold_ack``
       falling in the cycle of the last test request and in the next one,
       and ``hold_ack`` still high at T0 from the previous turn (RT-3)
   * - ``transparent_intact``
     - ``intact`` after PASS, FAIL, HOLD_TIMEOUT with ``hold`` risen and
       HOLD_LOST in one run, a ``trst_n`` pulse during a run, and ``rst_n``
       in mid-test with ``intact`` low, the repair ports cleared and the
       registers at reset (RT-2)
   * - ``transparent_conflicts``
     - A fuse LOAD refused during a run and counted in LOAD_REFUSED, the
       writes refused while busy, START with ABORT, a transparent START
       refused during a load and while a REPAIR_WRITE record travels down
       the chain
   * - ``transparent_geometry``
     - One memory of each geometry class in one group, and two runs back to
       back on one memory. The large build runs the one-element program
       (r0, w0) on the four classes
   * - ``transparent_cycles``
     - Four backgrounds with a write-only element in mid-program (RT-5). On
       the large build (``+LARGEST``) also the 512 x 8 memory under the
       reset program, whose phases must last 20,480 and 53,248 cycles
   * - ``destructive_abort``
     - ABORT in the spare test of the second memory of a destructive run.
       The last test request is in t_A, DONE is set within 40 cycles,
       the first memory's result and records stand, the aborted memory
       reads ABORTED and the third memory 0. An ABORT while idle aborts
       nothing, and the next run is checked in full

``make infield-campaign`` runs ``infield_campaign`` on the small build. Each
round draws a fault map for four memories per group, a quarter of them clean
and the rest of the other kinds of section 2.1. It runs the transparent test
with full checks and then the destructive test of section 2.1 on the same
maps. It prints
the line ``INFIELD_DETECTION:`` with the share of faulty maps that each run
finds, and fails when a fault-free memory fails or loses a word. The share
is a figure, not a pass mark, because the requirements set no detection
target. ``INFIELD_MAPS`` sets the number of maps (400).

The tests count the testbench cover points below and fail when one they
require was not hit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Required by
   * - Results PASS, FAIL, HOLD_TIMEOUT, HOLD_LOST and ABORTED
     - ``transparent_hold`` (PASS, HOLD_TIMEOUT, HOLD_LOST),
       ``transparent_intact`` (the first four), ``transparent_faults``
       (FAIL), ``transparent_abort`` (PASS, ABORTED)

2.9 Short rst_n Pulses at the TAP
---------------------------------

These tests check the mailboxes across an ``rst_n`` pulse that falls while
mailbox operations are in flight (sections 11, 14.5, 14.6 and 14.8 of the
Interface Specification). Each point gives GO to the mailboxes of one node
and one BIST group in one Update-DR: the node writes 0x100 to CHAIN_LEN of
chain 0 (offset 0x100) and the group writes 0x200 to HOLD_LIMIT (offset
0x024). TCK runs at 20 MHz and ``clk`` at 80 MHz. The fall is counted in
``clk`` cycles from the first falling ``clk`` edge after the Update-DR
edge. The host keeps TCK running in Run-Test/Idle through the pulse and
until the fuse load after the release has ended, spends 54 more cycles in
Run-Test/Idle and captures both mailboxes. It captures up to eight more
times, 12 cycles apart, while either mailbox is BUSY, and then reads both
registers over APB4. The small build uses node 0 and group 1, the large
build a node and a group drawn from the seed. The eFuse model answers reads
after 4 cycles to keep the loads short.

Each mailbox is judged from its capture and its register as the table shows.
The reset values are 0 for CHAIN_LEN and 0x400 for HOLD_LIMIT.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Capture
     - Register
     - Outcome
   * - BUSY after the last capture
     - Any
     - Error
   * - ERROR and LOST
     - Reset value
     - Lost at the reset
   * - ERROR and LOST
     - Any other value
     - Error, the lost write landed after the release
   * - ERROR without LOST
     - Any
     - Error
   * - Its own data and CRC
     - Reset value
     - Completed before the reset
   * - Its own data and CRC
     - Value written
     - Performed after the release
   * - Other data or CRC
     - Any
     - Error

Operations run one at a time, lowest SIB first, so the two outcomes of a
point must fit one order. After a single pulse, a node operation that was
lost or performed after the release leaves the group's operation pending,
so the group's must be performed after the release. A group operation that
was lost or completed before the reset needs the node's to have completed
before the reset. A pulse that falls within 3 cycles leaves the group's
operation pending, because the node's cannot have returned its result
within one TCK cycle. The state when ``rst_n`` falls does not depend on the
width of the pulse, so the outcomes at one fall must be the same for every
width. The table lists the tests. Each runs on both builds with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Content
   * - ``tap_rst_pulse_sweep``
     - One pulse falling 0 to 48 cycles after the Update-DR, every cycle on
       the small build and every second cycle on the large build
       (``+FALL_STEP=2``), each with widths of 20, 2, 3, 4 and 5 cycles.
       Fails also when no point loses the node's operation or no point
       loses the group's. Prints one row of outcomes per width
   * - ``tap_rst_pulse_twice``
     - A pulse of 2 cycles falling 2, 12 or 40 cycles after the Update-DR,
       and a second pulse 0, 1, 2, 3, 4, 6, 8, 12, 16 or 24 cycles after its
       release, of 2 or 5 cycles (0, 3, 8 or 16 cycles and 2 cycles on the
       large build). Only the order rule that holds across two resets is
       applied: a node operation performed after the last release needs the
       group's to be performed after it too
   * - ``tap_rst_first_update``
     - A CONFIG scan with GO for both mailboxes waits in Exit1-DR with TCK
       stopped while a pulse of 2, 3, 5 or 20 cycles passes, and Update-DR
       follows ``clk`` edge 2 of the release (section 11) by 0 to 3 cycles.
       Once more with TCK running in Pause-DR through the pulse, and
       Update-DR as soon as it has ended. Both operations must complete
       with their own results, and both registers must read the values
       written

3 Cover Points
==============

The cover points are ``cover property`` statements in the module
``sw_psn_cover``, which is bound into every instance of ``sw_psn`` and
compiled only for coverage (``dv/coverage/sw_psn_cover.f``). Each watches a
test-plan item that can only be seen inside the design. A point on the nodes
or the TAP mailboxes is hit when any node or mailbox shows the condition. The
table lists the points.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Condition
   * - ``c_prov_pass``
     - A provisional frame passes its CRC and the framer locks
   * - ``c_prov_fail_hunt``
     - A provisional frame fails its CRC and the framer hunts again
   * - ``c_prov_fail_adopt``
     - A provisional frame fails its CRC and the frame of the second tracker
       is adopted
   * - ``c_prov_fail_held``
     - A provisional frame fails its CRC and the frame that the second
       tracker passed while it ran is adopted
   * - ``c_hunt_adopt``
     - A candidate found while hunting overlaps beats already sent and is
       adopted
   * - ``c_adopt_pass``
     - An adopted frame passes its CRC and the framer locks
   * - ``c_lock_loss``
     - A candidate at a LOCKED boundary fails and lock is lost
   * - ``c_header_reject``
     - The sync word at a LOCKED boundary matches and the header check fails
   * - ``c_crc_error``
     - A frame with a record fails its CRC
   * - ``c_missing_frame``
     - A frame record carries a nonzero or unknown missing count
   * - ``c_hunt_expired``
     - HUNT_LIMIT expires
   * - ``c_pair_with_end``
     - A two-beat command carries a packet end
   * - ``c_end_held_by_egress``
     - A beat that ends a packet waits for the window credit, because older
       packets still wait for unload credit from the egress
   * - ``c_skip``
     - A skip item is issued
   * - ``c_run_waits_input``
     - A run of an overrun frame waits for payload beats still to arrive
   * - ``c_invalidate``
     - A command makes unload invalid in every node
   * - ``c_overrun``
     - A payload beat meets a full stimulus FIFO
   * - ``c_capture``
     - A pattern is captured
   * - ``c_capture_timeout``
     - A pattern is captured with timeout
   * - ``c_suppressed``
     - A capture is suppressed
   * - ``c_abandoned``
     - A pattern is closed without its LAST frame
   * - ``c_timeout_ack_rise``
     - A node times out waiting for ``capture_ack`` to rise
   * - ``c_timeout_ack_fall``
     - A node times out waiting for ``capture_ack`` to fall
   * - ``c_fail_log_full``
     - A node fail log holds 32 entries
   * - ``c_chain_len_refused``
     - A CHAIN_LEN write is refused because a bank is in use
   * - ``c_clear_with_commit``
     - NODE_CTRL.CLEAR arrives in the cycle of a commit
   * - ``c_record_queue_full``
     - A final record finds the egress record queue full (REC_OVF)
   * - ``c_bank_write_in_use``
     - A bank register write meets the bank in use
   * - ``c_bank_write_at_accept``
     - A bank register write meets the acceptance of a header naming the bank
   * - ``c_commit_refused``
     - A BANK_CTRL commit is refused
   * - ``c_bank_err_plen``
     - Validation ends with error code 1 (packet width)
   * - ``c_bank_err_patlen``
     - Validation ends with error code 2 (pattern length)
   * - ``c_node_err_count``
     - Validation ends with error code 3 (chain count)
   * - ``c_node_err_slot``
     - Validation ends with error code 4 (slot outside the packet)
   * - ``c_node_err_overlap``
     - Validation ends with error code 5 (overlapping slots)
   * - ``c_lencheck_fail``
     - Validation ends with error code 6 (chain longer than L)
   * - ``c_apb_and_tap``
     - APB and TAP requests wait for the register block in the same cycle
   * - ``c_irq_set_and_clear``
     - An IRQ_STATUS bit is set again in the cycle it is written to clear
   * - ``c_mailbox_busy_capture``
     - Capture-DR loads an open mailbox that is still busy
   * - ``c_mailbox_go_while_busy``
     - Update-DR gives GO to an open mailbox that is busy
   * - ``c_mailbox_reset_capture``
     - Capture-DR loads an open mailbox while the ``clk`` domain is in reset
   * - ``c_mailbox_lost``
     - A mailbox operation ends with LOST after ``rst_n``
   * - ``c_src_refetch``
     - The in-system source reads a frame again
   * - ``c_src_hold``
     - The capture window holds the in-system source while it is active
   * - ``c_src_check_limit``
     - A run ends with ERR_CODE 1
   * - ``c_src_resp_limit``
     - A run ends with ERR_CODE 2
   * - ``c_src_refused``
     - A run ends with ERR_CODE 3
   * - ``c_src_abort``
     - A run is aborted
   * - ``c_power_up_load``
     - The power-up load of the repair image ends (``repair_done`` rises)
   * - ``c_bist_run_done``
     - A BIST group ends a run
   * - ``c_tp_pass``, ``c_tp_fail``, ``c_tp_hold_timeout``,
       ``c_tp_hold_lost``, ``c_tp_aborted``
     - A memory's RESULT holds PASS, FAIL, HOLD_TIMEOUT, HOLD_LOST or
       ABORTED
   * - ``c_tp_wait_ack_low``
     - A transparent turn waits with ``hold`` low for ``hold_ack`` to fall
   * - ``c_tp_wait_ack_high``
     - A transparent turn waits with ``hold`` high for ``hold_ack`` to rise
   * - ``c_tp_abort_wait_low``, ``c_tp_abort_wait_high``
     - ABORT takes effect in the wait for ``hold_ack`` low or high
   * - ``c_tp_abort_predict``
     - ABORT takes effect in the prediction phase
   * - ``c_tp_abort_test``
     - ABORT takes effect in the test phase
   * - ``c_tp_abort_boundary``
     - ABORT takes effect in the test phase while the memory's request is at
       its first or last address, where an element instance starts or ends
   * - ``c_shift_stream``
     - A node shifts in stream mode
   * - ``c_shift_compare``
     - A node shifts in compare mode
   * - ``c_shift_compressed_stream``
     - A node shifts in compressed stream mode
   * - ``c_shift_compressed_compare``
     - A node shifts in compressed compare mode
   * - ``c_compress_q1``, ``c_compress_q2``, ``c_compress_q4``,
       ``c_compress_q8``
     - A compressed shift with q = 1, 2, 4 or 8 (8 in the large build only)
   * - ``c_compress_masked``
     - A compressed shift with the X-mask bit set for a chain below the
       chain count
   * - ``c_compress_masked_x``
     - The same, with that chain's ``scan_out`` unknown. The coverage
       models hold two states, so this point is listed as not reachable
       there (``dv/coverage/known_unhit``), and ``compress_xmask_join``
       checks the case in the four-state simulator

The transparent points read the ports of each group's register block
(``abort``, ``phase``, ``current_mem``, ``run_transparent`` and
``mem_result``) and the memory ports of ``sw_psn``.

The three cases of the pin give-up that the test plan names for cover
points (a cut inside a delivered frame, a cut with only part of a sync word
held, and a pin beat in the cycle in which the wait count reaches its
limit) have no point. They need the source's ``pins_cut`` pulse, its wait
count or the framer's state at the pulse. New points may use only the ports
of ``sw_psn``, where none of them is seen. The tests of
section 2.5 reach each case and check its outcome at the egress instead.

4 Coverage Measurement
======================

4.1 Method
----------

The simulator counts no coverage, so ``make coverage`` builds the top-level
testbench of both builds in Verilator with ``--coverage-line`` and
``--coverage-user`` and runs them. Each bench gets
its own model folder under ``$(BUILD)/coverage/model``, and ``sw_psn_cover``
is bound into both top-level models. Every top-level test of
``dv/tests.list`` runs on the build that the list names, and every unit run
of ``dv/unit.list`` runs, except the runs listed with a reason in
``dv/coverage/not_run``. The report shows each of those runs as not run, with
its reason, and every one of them still runs in ``make test``. Every variable
without an initial value starts random, drawn from the run's seed
(``-x-initial unique`` and ``+verilator+rand+reset+2``).

``dv/coverage/not_run`` leaves out three groups of runs. The first is the four
TCK-paced runs of the large build named in section 7. The second is the
large-build run of every test that also runs on the small build with the same
seed. Line and branch points are counted per source line and cover points per
name, so such a run adds a point only where the large build reaches a line
that the small build's runs miss. The large model runs the tests that the
small build lacks (``efficiency`` and ``record_queue_overflow``),
``compress_modes``, which alone reaches ``c_compress_q8`` because q = 8
needs the large build's CH_MAX, and ``resp_record_queue_full``, whose
small-build run is a known failure and writes no coverage data. A test added to both
builds runs in both models until its large-build run is listed. The report
fails when a large-build run is left out for a small-build run that is not
listed, is itself left out or is a known failure.

The third is every unit testbench run. In a full ``make coverage`` of commit
0426245, which ran them all, the small build's top-level runs alone reached
97.0% of lines and 96.9% of branches, all runs together 98.9% and 98.7%, and
every cover point of section 3 lies in the top-level cover module. The unit
benches therefore add no cover point and are not needed for the goals, and
their Verilator models (25 at that commit, an estimated 1,700 s of CPU time)
are not built. They still run in ``make test``. The four unit runs of scan
compression came later and were not measured in this way. The two
four-state runs ``compress_xmask`` could not pass there in any case, because
their X check cannot hold in a two-state model.

The 90% goals and the cover points are checked on the runs that remain, as
described below.

The large model is built with options of its own
(``COVER_MODEL_FLAGS_large`` in the Makefile). By default Verilator flattens
the 48 nodes and eight BIST groups into one class and unrolls their loops,
and that C++ compiled far too slowly at the default ``-Os`` to fit the
coverage run. The large model is therefore verilated with
``--unroll-count 1``, which keeps loops as loops, and its C++ is compiled at
``-O0``. It runs only four tests, so its build outweighs their runs. Built
with ``-O1`` for the evaluation code it took 1,374 s of CPU time to build and
``efficiency`` 36 s to run, and with ``-O0`` 606 s and 95 s, with the same
coverage data from ``efficiency`` byte for byte (one build of each by the
model rule of ``make coverage``, on a shared machine).
Its C++ files are gathered into 16 groups (``--output-groups``) rather than
one per compile job, so that no single group of construction code is left
compiling alone at the end.
Hierarchical verilation of the nodes and groups could not be used, because
every node has its own ``INDEX``, the cover points reach into the nodes and
the mailboxes, and Verilator failed on the nodes' structure parameters.

The coverage data of all runs is merged with ``verilator_coverage``. A point
is identified by its file, line, column and kind, so the points of one source
line in the two builds are one point. The report also merges the top-level
runs of each build apart, and gives their figures against the same points,
to show what each adds.

Verilator places a line point on every block of statements, every case item
and every ``else if`` arm, and a branch point on each arm of every ``if`` (an
``if`` without ``else`` still has two arms) and of every conditional operator
``?:``. Toggle and expression coverage are not measured. A point counts as
covered when any instance of its module in any run reached it, so the figures
are per source line and not per instance.

Only files under ``rtl/`` are counted, after the exclusions of section 4.2.
Each folder of ``rtl/`` is reported as a unit. A file of ``rtl/`` that has no
point and no exclusion fails the target, so a file that no bench compiles
cannot drop out of the figures unnoticed.

The target fails when the merged line or branch coverage is below 90%, when
a cover point of section 3 was not hit, when a model does not build, or when
a run fails and is not listed in ``dv/known_failures.list``. A run passes as
in ``make test``, and a run that fails writes no coverage data. An entry of
``dv/coverage/not_run`` that names no run of the test list also fails the
target. ``COVER_TIMEOUT`` limits each run to 600 s of wall-clock time.

4.2 Exclusions
--------------

The exclusions are listed, each with its reason, in
``dv/coverage/exclusions``. An excluded line range names the text that its
first line must hold, and the report fails when that text has moved, so an
exclusion cannot drift onto other code. The table gives the exclusions.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Code
     - Reason
   * - ``rtl/sw_pkg.sv``
     - Package of types, constants and functions. Verilator places no point
       in it.
   * - ``rtl/build/*/sw_build_pkg.sv``
     - Build parameters only
   * - ``rtl/common/macro_models/``
     - Simulation models of the SRAM macros, not design RTL
   * - ``sw_clk_gate``
     - No instance in either build of this release
   * - Every ```ifndef SYNTHESIS`` block
     - Assertions and their shadow models, which synthesis never reads
   * - Mask and table functions of ``sw_crc32c``, ``sw_secded_enc``,
       ``sw_secded_dec`` and ``sw_bira``
     - Called only to compute localparams, so they run at elaboration
   * - ``default`` items of the state machines of ``sw_tap_ctrl``,
       ``sw_tap_xfer``, ``sw_slot_sched``, ``sw_src_fetch``, ``sw_bira`` and
       ``sw_bist_group``
     - The case has an item for every value of its state enum, and the state
       register is reset and only assigned those values. The 16 TAP states
       fill the 4-bit code.

5 Measured Coverage
===================

5.1 Figures
-----------

The figures below come from ``make coverage`` in one run of ``.ci/run`` on
commit eddaf1f, with scan compression, in which every run passed or was a
listed known failure, and the runs of ``dv/coverage/not_run`` were left
out. The table gives the merged line and branch coverage per folder of
``rtl/`` after the exclusions.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line
     - Line points
     - Branch
     - Branch points
   * - ``bist``
     - 97.0%
     - 161 / 166
     - 94.9%
     - 243 / 256
   * - ``common``
     - 100.0%
     - 30 / 30
     - 100.0%
     - 54 / 54
   * - ``egress``
     - 100.0%
     - 25 / 25
     - 100.0%
     - 44 / 44
   * - ``framer``
     - 98.9%
     - 89 / 90
     - 99.4%
     - 177 / 178
   * - ``fuse``
     - 91.5%
     - 86 / 94
     - 96.5%
     - 222 / 230
   * - ``node``
     - 99.1%
     - 115 / 116
     - 96.5%
     - 139 / 144
   * - ``regs``
     - 100.0%
     - 35 / 35
     - 100.0%
     - 30 / 30
   * - ``sched``
     - 99.1%
     - 115 / 116
     - 99.2%
     - 262 / 264
   * - ``src``
     - 98.9%
     - 91 / 92
     - 99.4%
     - 161 / 162
   * - ``tap``
     - 100.0%
     - 53 / 53
     - 95.6%
     - 86 / 90
   * - ``top``
     - 100.0%
     - 2 / 2
     - 100.0%
     - 4 / 4
   * - Overall
     - 97.9%
     - 802 / 819
     - 97.7%
     - 1,422 / 1,456

Line and branch coverage each meet the 90% goal overall and in every unit.
The table below gives the same points as reached by the top-level runs of
each build alone. The large build's four runs add one line and one branch
to the small build's runs.

.. list-table::
   :header-rows: 1

   * - Runs
     - Line
     - Line points
     - Branch
     - Branch points
   * - Small build, top level
     - 97.8%
     - 801 / 819
     - 97.6%
     - 1,421 / 1,456
   * - Large build, top level (four runs)
     - 71.3%
     - 584 / 819
     - 66.4%
     - 967 / 1,456

5.2 Cover Points
----------------

59 of the 60 cover points were hit in that run. The other,
``c_compress_masked_x``, is listed in ``dv/coverage/known_unhit``, because
the two-state coverage models cannot give a chain an unknown ``scan_out``
(section 3). ``c_prov_fail_held`` is reached by the ``held_*`` tests on both
builds. The table gives the tests that reach the seven points that no
test reached before this release on the small build, with their hits in
single small-build runs.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Cover point
     - Test
     - Hits (small build)
   * - ``c_prov_fail_hunt``
     - ``prov_fail_hunt``, ``hunt_adopt``
     - 3, 2
   * - ``c_hunt_adopt``
     - ``hunt_adopt``
     - 2
   * - ``c_end_held_by_egress``
     - ``resp_overrun_stream``, ``resp_overrun_compare``
     - 350 each
   * - ``c_clear_with_commit``
     - ``clear_with_commit``
     - 1
   * - ``c_bank_write_at_accept``
     - ``bank_write_at_accept``
     - 1
   * - ``c_irq_set_and_clear``
     - ``irq_set_and_clear``
     - 1
   * - ``c_run_waits_input``
     - ``resp_overrun_stream``, ``resp_overrun_compare``
     - 340 each

``c_record_queue_full`` is reached only by ``record_queue_overflow`` on the
large build (15 hits in ``make coverage``). In the small build an empty
frame takes 12 beats, so 16 final records wait only when the egress lags by
about 200 cycles, and the stimulus backlog that holds it back stays below
the 128-beat FIFO.

5.3 Cost
--------

The table gives the wall time of the coverage models and runs, as recorded
by the rules of ``make coverage`` in the run of ``.ci/run`` of section 5.1,
on eight cores that nothing else used. The whole target took 461 s there.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - Small-build model
     - 164 s
   * - Large-build model, at -O0
     - 167 s
   * - Small-build test list, 119 runs
     - 662 s summed
   * - Large-build runs, four
     - 512 s summed

The unit bench models and the large-build twins of small-build tests are
not built or run (section 4.1). In an earlier run that built every unit
bench model, those models took an estimated 1,700 s of CPU time (the
target's CPU time less that of the top-level models and runs).

6 Gate-Level Simulation and Equivalence
=======================================

6.1 Gate-level runs
-------------------

``make gate`` runs the synthesized netlist of the small build
(``build/synth/small/sw_psn.v``, from ``make synth-small``, which it calls
when the netlist is missing) in the simulator. The netlist is read with the
standard cell Verilog models of the PDK, with their timing checks off, and
with the SRAM macro models of ``rtl/common/macro_models``. It runs in four
states, so every flop of the netlist starts at X. ``GATE_NETLIST`` can name a
routed netlist of the small build instead. The table lists the runs.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - Top
     - Check
   * - ``basic``
     - ``tb_psn``
     - Top-level test ``basic``, seed 1, with the reference model and
       scoreboard as in the RTL runs
   * - ``reset_x``
     - ``tb_reset_x``
     - Control outputs known after reset, ``rst_n`` released first
   * - ``reset_x_tap_first``
     - ``tb_reset_x``
     - The same, ``trst_n`` released first

``tb_reset_x`` first checks that control outputs of the netlist are unknown
while the clocks are stopped and no reset has been asserted, so that a run
which did not start from X fails. It then asserts both resets, runs both
clocks for 32 ``clk`` cycles and releases one reset at a falling edge of its
clock. The other follows 600 ``clk`` cycles later. The inputs are held idle
(APB4 idle, no beats, TMS high, zero responses), and the eFuse model of the
top-level testbench serves the power-up load of a blank image. From the
falling edge after the second rising edge of its clock, when the
two-stage release synchronizer has released, each domain is checked at
every falling edge of its clock until 4,000 ``clk`` cycles after both are
running. A control output that is X or Z at any check fails the run. The
checked outputs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Domain
     - Outputs
   * - ``clk``
     - ``irq``, ``pkt_out_valid``, ``apb_rsp.pready``, ``apb_rsp.pslverr``,
       ``shift`` and ``capture_req`` of every ``core_req``, ``en``, ``we``
       and ``spare_sel`` of every ``mem_req``, ``row_en`` and ``col_en`` of every ``repair``,
       ``fuse_req.read``, ``fuse_req.burn``, ``axi_req.arvalid``,
       ``axi_req.rready``, ``repair_done``, ``repair_fail``
   * - ``tck``
     - ``tdo_en``

The top-level testbench reaches into the design hierarchy nowhere, so it
runs on the netlist unchanged and needs no define of its own. The gate-level
runs lose the checks that live inside the RTL, because synthesis drops them.
These are the concurrent assertions of the RTL modules and the code inside
```ifndef SYNTHESIS`` blocks. The assertions of the testbench and of the SRAM
macro models stay. The cover points of ``dv/coverage/sw_psn_cover.sv`` are
bound to ``sw_psn`` only in the coverage build and are not part of any
simulator run.

6.2 Equivalence
---------------

``make equiv`` proves one netlist equal to its RTL with the equivalence
checker. It takes the unit (``UNIT``), its RTL file list (``UNIT_LIST``),
the synthesized or routed netlist (``NETLIST``) and the stages folder of the
synthesis run behind it (``STAGES``, written when synthesis runs with
``SYNTH_STAGES=1``). SRAM macros are compared at their pins. Both clocks are
named where the unit has them, and with two clocks glitches and clock
crossings are not checked. The proof is sequential and one-way: every
power-up state of the netlist must act as some power-up state of the RTL.
The netlist must match the RTL whatever value an X of the RTL holds. Only
where the RTL has X and that proof fails is a second proof made in which the
X may take any value, and the verdict says which proof passed. A run passes
only when the checker proves every compare point. A difference, an undecided proof and a spent time budget all
fail. ``make equiv-units`` synthesizes each unit of the large build alone
with stages and proves it, except ``sw_tap_cfg``. The unit constraints have
no ``tck`` clock, so synthesis of that unit alone fails its constraint
check. The top-level glue of the large build and the connection of its units
are proved by no run.

6.3 Results
-----------

The table gives the results of the runs made for this release. All were made
on synthesized netlists. No routed netlist has yet been proved or run at gate
level, and the large build has not been proved whole.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Run
     - Netlist
     - Result
     - Make target
   * - ``basic`` on the netlist
     - small build, 261,634 cells
     - pass, 13,520 cycles, 39 egress frames
     - ``make gate``
   * - ``reset_x``, ``reset_x_tap_first``
     - small build, 261,634 cells
     - pass, no unknown control output
     - ``make gate``
   * - ``sw_psn``, small build whole
     - 261,634 cells, 14 SRAM macros
     - equivalent, 2,293 outputs and 2,548 macro input pins, 279 s, 3.9 GB
     - ``make equiv`` after ``make synth-small SYNTH_STAGES=1``
   * - Units of the large build, each alone
     - see the table below
     - each equivalent
     - ``make equiv-units``

The table gives each unit of the large build proved by ``make equiv-units``,
with the compare points of its outputs and of the input pins of its SRAM
macros.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Cells
     - Outputs
     - Macro pins
     - Proof (s)
   * - ``sw_framer``
     - 5,141
     - 104
     - 0
     - 10
   * - ``sw_regs``
     - 2,896
     - 159
     - 0
     - 3
   * - ``sw_axi_src``
     - 5,749
     - 120
     - 316
     - 7
   * - ``sw_node``
     - 42,063
     - 233
     - 0
     - 24
   * - ``sw_shift_seq``
     - 46,886
     - 267
     - 2,564
     - 43
   * - ``sw_slot_sched``
     - 21,339
     - 2,158
     - 0
     - 18
   * - ``sw_egress``
     - 38,598
     - 90
     - 872
     - 19
   * - ``sw_bist_group``
     - 12,711
     - 1,095
     - 0
     - 11
   * - ``sw_repair_chain``
     - 5,395
     - 918
     - 0
     - 3
   * - ``sw_fuse_ctrl``
     - 20,283
     - 142
     - 0
     - 19

7 Not Measured
==============

The following was not measured by ``make coverage``:

* The top-level runs listed in ``dv/coverage/not_run``, each with its
  reason. The large build's ``tap_readback``, ``tap_config_scan``,
  ``tap_trst_guard`` and ``reset_trst_only`` are paced by TCK and took
  a third of the large model's run time. They ran once for this
  measurement, passed and reached no point that the other runs miss. The
  large-build runs of the tests that also run on the small build were not
  measured one by one, so it is not known which points, if any, only they
  reach. All of these runs still run in ``make test``.
* Toggle, expression and FSM coverage.
* Functions of ``sw_pkg``, in which Verilator places no point.
* Code inside ```ifndef SYNTHESIS`` blocks.
* Coverage in the simulator, which counts none. A test that passes in the
  simulator but fails in Verilator adds no data.
* Cover points inside the unit testbenches. The cover points of section 3
  are bound into ``sw_psn`` only.
