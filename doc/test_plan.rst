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
     - ``sw_framer``, ``sw_delin``, ``sw_crc32c``
   * - ``seq``
     - ``tb_seq``
     - ``sw_shift_seq``, ``sw_seq_ingest``, ``sw_seq_issue``
   * - ``sched``
     - ``tb_sched``
     - ``sw_slot_sched``, with a model of the nodes' chain length check
   * - ``node``
     - ``tb_node``
     - ``sw_node``, ``sw_node_cmp``, ``sw_node_regs``, ``sw_node_resp``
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
     - ``sw_axi_src``, ``sw_axi_rd``, ``sw_src_regs``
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
     - ``compare``, ``dr4_last_packet``
     - ``node``
     - ``c_fail_log_full``, ``c_clear_with_commit``
   * - Egress frames, status header and records (10)
     - ``basic``, ``review_b``, ``random``
     - ``egress``
     - ``c_end_held_by_egress``, ``c_record_queue_full``
   * - Slot map banks, validation and banks in use (5)
     - ``join_leave``, ``bank_errors``
     - ``regs``, ``sched``
     - ``c_bank_write_in_use``, ``c_bank_write_at_accept``,
       ``c_commit_refused``, ``c_bank_err_plen``, ``c_bank_err_patlen``,
       ``c_node_err_count``, ``c_node_err_slot``, ``c_node_err_overlap``,
       ``c_lencheck_fail``, ``c_chain_len_refused``
   * - Header check, hunting and lock (6.1 to 6.3, 6.6)
     - ``false_sync_locked``, ``false_sync_relock``, ``false_sync_every``,
       ``campaign``
     - ``framer``
     - ``c_lock_loss``, ``c_header_reject``, ``c_hunt_expired``
   * - Provisional frames and adoption (6.4)
     - ``false_sync_relock``, ``false_sync_every``, ``review_a``,
       ``campaign``
     - ``framer``
     - ``c_prov_pass``, ``c_prov_fail_hunt``, ``c_prov_fail_adopt``,
       ``c_hunt_adopt``, ``c_adopt_pass``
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
       ``dr1_packet_w``, ``dr1_short``, ``review_d``
     - ``node``, ``seq``
     - ``c_capture``, ``c_capture_timeout``, ``c_timeout_ack_rise``,
       ``c_timeout_ack_fall``
   * - Throughput, overrun and skips (8.5)
     - ``overrun``, ``review_d``, ``dr3_compare_loss``, ``efficiency``
     - ``seq``
     - ``c_overrun``, ``c_skip``, ``c_skip_in_parts``
   * - Resets (11, 14.8, 16.7)
     - ``reset_mid_frame``, ``reset_rst_only``, ``reset_trst_only``,
       ``reset_both``, ``src_reset``
     - every unit run
     - ``c_mailbox_reset_capture``, ``c_mailbox_lost``
   * - Concurrent access and registers (12, 13)
     - ``bank_errors``, ``tap_apb_same_reg``
     - ``regs``
     - ``c_apb_and_tap``, ``c_irq_set_and_clear``
   * - TAP and configuration network (14)
     - ``tap_idcode``, ``tap_sib_paths``, ``tap_config_scan``,
       ``tap_readback``, ``tap_tck_rates``, ``tap_apb_same_reg``
     - ``tap``
     - ``c_mailbox_busy_capture``, ``c_mailbox_go_while_busy``
   * - In-system source (16)
     - ``src_basic``, ``src_refetch``, ``src_errors``, ``src_4k``,
       ``src_reset``, ``src_mode_switch``, ``src_hold``
     - ``src``
     - ``c_src_refetch``, ``c_src_hold``, ``c_src_check_limit``,
       ``c_src_resp_limit``, ``c_src_refused``, ``c_src_abort``
   * - Redundancy analysis (17)
     - ``mem_smoke``
     - ``bira``, ``bira_late``, ``bist``
     - ``c_bist_run_done``
   * - Memory test and repair (18)
     - ``mem_smoke``
     - ``bist``, ``chain``, ``ram``
     - ``c_bist_run_done``
   * - Fuse controller and power-up load (19)
     - ``mem_smoke`` and every test, as each reset release loads the image
     - ``fuse``
     - ``c_power_up_load``

The efficiency target and the bit-error campaign are measured by
``make efficiency`` and ``make campaign`` on the large build. The repair rate
of the redundancy analysis is measured by ``make bira-rate``.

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
     - A beat that ends a packet waits for the egress to release its response
       entry
   * - ``c_skip``
     - A skip command is sent to the nodes
   * - ``c_skip_in_parts``
     - A skip longer than the released response entries is sent in parts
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

4 Coverage Measurement
======================

4.1 Method
----------

The simulator counts no coverage, so ``make coverage`` builds the top-level
testbench and every unit testbench in Verilator with ``--coverage-line`` and
``--coverage-user`` and runs them. Each bench gets its own model folder under
``$(BUILD)/coverage/model``. The top-level tests of ``dv/tests.list`` run on
the small build only, with ``sw_psn_cover`` bound in. Every unit run of
``dv/unit.list`` runs, on both builds where the list has both. The coverage
data of all runs is merged with ``verilator_coverage``. Every variable
without an initial value starts random, drawn from the run's seed
(``-x-initial unique`` and ``+verilator+rand+reset+2``).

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

The target fails when overall line or branch coverage is below 90%, when a
cover point of section 3 was not hit, or when a run fails and is not listed
in ``dv/known_failures.list``. A run passes as in ``make test``, and a run
that fails writes no coverage data. ``COVER_TIMEOUT`` limits each run to
600 s of wall-clock time.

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
   * - ``sw_clk_gate``, ``sw_rst_sync``
     - No instance in either build of this release
   * - Every ```ifndef SYNTHESIS`` block
     - Assertions and their shadow models, which synthesis never reads
   * - Mask and table functions of ``sw_crc32c``, ``sw_secded_enc``,
       ``sw_secded_dec`` and ``sw_bira``
     - Called only to compute localparams, so they run at elaboration
   * - ``default`` items of the state machines of ``sw_tap_ctrl``,
       ``sw_tap_xfer``, ``sw_slot_sched``, ``sw_axi_src``, ``sw_bira`` and
       ``sw_bist_group``
     - The case has an item for every value of its state enum, and the state
       register is reset and only assigned those values. The 16 TAP states
       fill the 4-bit code.

5 Measured Coverage
===================

5.1 Figures
-----------

The figures below were measured by ``make coverage`` on 20 December 2026 at
13:35 UTC, on the RTL and testbench of that time. They are a snapshot. The
design was changing while they were taken, and a new run is needed after
every RTL change. The table gives line and branch coverage per folder of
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
     - 96.1%
     - 246 / 256
   * - ``common``
     - 100.0%
     - 24 / 24
     - 100.0%
     - 34 / 34
   * - ``egress``
     - 100.0%
     - 33 / 33
     - 100.0%
     - 46 / 46
   * - ``framer``
     - 100.0%
     - 48 / 48
     - 100.0%
     - 130 / 130
   * - ``fuse``
     - 96.4%
     - 81 / 84
     - 95.2%
     - 158 / 166
   * - ``node``
     - 100.0%
     - 82 / 82
     - 98.2%
     - 112 / 114
   * - ``regs``
     - 100.0%
     - 32 / 32
     - 100.0%
     - 28 / 28
   * - ``sched``
     - 98.8%
     - 83 / 84
     - 99.5%
     - 211 / 212
   * - ``src``
     - 100.0%
     - 79 / 79
     - 99.3%
     - 135 / 136
   * - ``tap``
     - 100.0%
     - 53 / 53
     - 100.0%
     - 90 / 90
   * - ``top``
     - 100.0%
     - 2 / 2
     - 100.0%
     - 4 / 4
   * - Overall
     - 98.7%
     - 678 / 687
     - 98.2%
     - 1194 / 1216

Line and branch coverage each meet the 90% goal overall and in every unit.
The exclusions took 117 points out of the figures, 74 of them in
```ifndef SYNTHESIS`` blocks.

Of the 66 runs, 64 passed. The top-level tests ``tap_readback`` and
``tap_tck_rates`` failed in Verilator, because they expect the BIST group
mailboxes to answer with ERROR while the BIST windows are now mapped. Their
coverage data is missing from the figures. Neither is listed in
``dv/known_failures.list``, so the target fails on them.

5.2 Cover Points
----------------

Of the 49 cover points, 38 were hit and 11 were not, so the target fails.
The table lists the hit points with their hit counts (cycles in which the
condition held) and the tests whose runs hit them, read from the coverage
data of each run of that measurement.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Cover point
     - Hits
     - Runs that hit it
   * - ``c_prov_pass``
     - 104
     - Every top-level test with traffic (the first frame after reset is
       provisional)
   * - ``c_prov_fail_adopt``
     - 3
     - ``false_sync_relock``, ``false_sync_every``, ``review_a``
   * - ``c_adopt_pass``
     - 3
     - ``false_sync_relock``, ``false_sync_every``, ``review_a``
   * - ``c_lock_loss``
     - 61
     - ``campaign``, ``random``, ``false_sync_relock``, ``false_sync_every``,
       ``dr3_compare_loss``, ``review_a``, ``review_c``, ``bank_errors``
   * - ``c_header_reject``
     - 29
     - ``campaign``, ``random``, ``dr3_compare_loss``, ``bank_errors``
   * - ``c_crc_error``
     - 123
     - ``campaign``, ``random``, ``dr4_last_packet``, ``dr7_crc``,
       ``review_c``
   * - ``c_missing_frame``
     - 107
     - Every top-level test with traffic (the first record after reset has
       an unknown missing count)
   * - ``c_hunt_expired``
     - 1
     - ``tap_config_scan``
   * - ``c_pair_with_end``
     - 70
     - ``basic``, ``join_leave``, ``false_sync_*``, ``review_b``,
       ``review_c``, ``review_d``, ``bank_errors``, ``src_4k``,
       ``src_mode_switch``, ``src_refetch``, ``tap_config_scan``
   * - ``c_invalidate``
     - 267
     - Every top-level test with traffic
   * - ``c_capture``
     - 1069
     - Every top-level test with traffic
   * - ``c_capture_timeout``
     - 61
     - ``timeout_never``, ``timeout_late``, ``timeout_late_fall``,
       ``src_hold``
   * - ``c_suppressed``
     - 160
     - ``campaign``, ``random``, ``dr3_compare_loss``, ``dr4_last_packet``,
       ``dr7_crc``, ``false_sync_relock``, ``false_sync_every``,
       ``review_a``, ``review_c``
   * - ``c_abandoned``
     - 39
     - ``campaign``, ``random``, ``dr3_compare_loss``
   * - ``c_timeout_ack_rise``
     - 14
     - ``timeout_never``, ``timeout_late``
   * - ``c_timeout_ack_fall``
     - 47
     - ``timeout_late_fall``, ``src_hold``
   * - ``c_fail_log_full``
     - 18792
     - ``compare``, ``dr3_compare_loss``
   * - ``c_chain_len_refused``, ``c_bank_write_in_use``,
       ``c_commit_refused``, ``c_bank_err_plen``, ``c_bank_err_patlen``,
       ``c_node_err_count``, ``c_node_err_slot``, ``c_node_err_overlap``,
       ``c_lencheck_fail``
     - 1 to 3 each
     - ``bank_errors``
   * - ``c_apb_and_tap``
     - 9
     - ``tap_apb_same_reg``
   * - ``c_mailbox_busy_capture``
     - 97
     - ``tap_config_scan``, ``tap_apb_same_reg``, ``reset_rst_only``
   * - ``c_mailbox_go_while_busy``, ``c_mailbox_reset_capture``,
       ``c_mailbox_lost``
     - 2, 12, 2
     - ``reset_rst_only``
   * - ``c_src_refetch``
     - 19
     - ``src_refetch``, ``src_errors``
   * - ``c_src_hold``
     - 2136
     - Every ``src_*`` test
   * - ``c_src_check_limit``, ``c_src_resp_limit``, ``c_src_refused``
     - 2, 2, 1
     - ``src_errors``
   * - ``c_power_up_load``
     - 50
     - 43 of the 46 top-level runs, ``mem_smoke`` included
   * - ``c_bist_run_done``
     - 80
     - ``mem_smoke``

The table lists the cover points that no run hit, with the reason found in
the tests. Each is a gap in the top-level tests of the small build.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Reason
   * - ``c_overrun``, ``c_skip``, ``c_skip_in_parts``
     - The small build drains its backlog at every frame boundary, and
       ``overrun`` reports no OVR on it. Skips follow only an overrun. The
       sequencer unit runs and the large build are not bound to the cover
       points.
   * - ``c_prov_fail_hunt``
     - No test fails a provisional frame while the second tracker is outside
       a frame
   * - ``c_hunt_adopt``
     - No test makes a candidate found while hunting overlap beats already
       sent
   * - ``c_end_held_by_egress``
     - The egress never fell 32 packets behind the sequencer
   * - ``c_clear_with_commit``
     - No test writes NODE_CTRL.CLEAR in the cycle of a commit
   * - ``c_record_queue_full``
     - No test lets more than 16 final records wait
   * - ``c_bank_write_at_accept``
     - No test writes a bank register in the cycle that a header naming it
       is accepted
   * - ``c_irq_set_and_clear``
     - No test clears an IRQ_STATUS bit in the cycle it is set again
   * - ``c_src_abort``
     - No test writes CTRL.ABORT while a run is busy. The ``src_basic`` test
       only writes it in a refused CTRL write.

5.3 Uncovered Code
------------------

No unit is below 90%. The points left uncovered after the exclusions lie in
the BIST group controller (byte strobes of its registers, the saturation of
the intermittent count, a repair record held back by the chain, the data
background function of ``sw_bist_seq``), the fuse controller (the reuse and
copy B paths of programming, header retries at the end of the image, the
refused programming request), ``sw_node_resp`` (the clamped ends of the lane
bound function), ``sw_slot_sched`` (a write to BANK_STATUS and a chain length
written during validation) and ``sw_src_regs`` (a write with a byte strobe
low). ``make coverage`` writes the full list to
``$(BUILD)/coverage/uncovered.txt`` and annotated sources to
``$(BUILD)/coverage/annotate``.

5.4 Run Time
------------

The first run, which built all 20 Verilator models, took 763 s on 8 cores
that other jobs shared. A run with the unit models up to date took 267 s, of
which about 200 s was the rebuild of the top-level model.

6 Not Measured
==============

The following was not measured by ``make coverage``:

* The top-level tests on the large build, ``efficiency`` included. The large
  build is covered only by its unit runs, and its top-level model is not
  built for coverage.
* Toggle, expression and FSM coverage.
* Functions of ``sw_pkg``, in which Verilator places no point.
* Code inside ```ifndef SYNTHESIS`` blocks.
* Coverage in the simulator, which counts none. A test that passes in the
  simulator but fails in Verilator adds no data.
* Cover points inside the unit testbenches. The cover points of section 3
  are bound into ``sw_psn`` only.
