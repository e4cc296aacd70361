# ============================================================================
# Makefile : lint, simulation, synthesis and sign-off targets
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
JOBS  ?= $(shell nproc)

include tools/tools.mk
include tools/equiv.mk
include tools/pnr.mk

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

TOP         := sw_psn
BUILDS      := large small
RESET_PORTS := rst_n trst_n
CLOCK_PORTS := clk tck
SDC         := syn/sw_psn.sdc
CLOCK_GATE  := sw_clk_gate

rtl_list = rtl/sw_psn_$(1).f

# The clock gate wrapper holds the one intended latch of the design.
elab_boxes = $(if $(shell grep -s '/$(CLOCK_GATE)\.sv' $(1)),$(CLOCK_GATE))

# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

TB_TOP       := tb_psn
TB_LIST      := dv/tb_psn.f
TEST_LIST    := dv/tests.list
UNIT_LIST    := dv/unit.list
KNOWN_LIST   := dv/known_failures.list
TEST_DIR     := $(BUILD)/test
TEST_TIMEOUT ?= 900

# A top-level run listed with +FOUR_STATE keeps the design four-state, so
# that an unknown value that a core model drives reaches the nodes. Other
# top-level runs start sw_psn from random two-state values, where an unknown
# input reads as zero.
top_random = $(if $(filter +FOUR_STATE,$($(1)_ARGS)),,$(TOP))

# Unit benches start every design module from random state, except runs
# marked four-state in the unit list, whose design starts at X.
DESIGN_MODULES := $(sort $(shell sed -n \
  's/^module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' \
  $(wildcard rtl/*.sv rtl/*/*.sv)))

# ----------------------------------------------------------------------------
# PDK
# ----------------------------------------------------------------------------

PDK_CELLS    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
PDK_SLOW_LIB = $(PDK_CELLS)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
PDK_TECH_LEF = $(PDK_CELLS)/lef/sg13g2_tech.lef
PDK_CELL_LEF = $(PDK_CELLS)/lef/sg13g2_stdcell.lef
PDK_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PDK_TIE_HIGH = sg13g2_tiehi L_HI
PDK_TIE_LOW  = sg13g2_tielo L_LO

# Largest array that synthesis builds from flops. Larger ones must be
# SRAM macros behind the RAM wrapper.
MEMORY_MAX_BITS ?= 4096

# Kept out of use as in the kit's layout platform
PDK_DONT_USE = sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

VERILATOR         ?= verilator
SLANG             ?= slang
VERIBLE_FORMAT    ?= verible-verilog-format
VERILATOR_WAIVERS := lint/verilator.vlt
SLANG_WAIVERS     := lint/slang.f

# Design files of both builds and the headers that they include, found only
# when the format check runs rather than at every start of make
FORMAT_SOURCES = $(sort $(foreach build,$(BUILDS), \
  $(shell grep '^rtl/.*\.sv$$' $(call rtl_list,$(build)))))
FORMAT_FILES   = $(FORMAT_SOURCES) $(sort $(addprefix rtl/,$(shell sed -n \
  's/^[[:space:]]*`include[[:space:]]*"\([^"]*\)".*/\1/p' $(FORMAT_SOURCES))))

.PHONY: help versions lint test elab synth synth-unit coverage formal mutants model \
        pnr efficiency campaign powerup mem-campaign infield-campaign gate equiv equiv-units \
        clean check-pdk check-tools check-tests run-selected run-times run-times-list FORCE

help:
	@echo "Targets:"
	@echo "  lint        lint both builds with Verilator -Wall, slang and the Verible formatter"
	@echo "  test        run dv/tests.list and dv/unit.list in the simulator"
	@echo "  elab        check both builds for latches, loops and driver faults"
	@echo "  synth       synthesize both builds at the slow corner"
	@echo "  synth-unit  synthesize UNIT from UNIT_LIST alone at the slow corner"
	@echo "  efficiency  run the efficiency test on the large build"
	@echo "  campaign    run the bit-error campaign on the large build"
	@echo "  powerup     run the full-image power-up repair test on the large build"
	@echo "  mem-campaign run the memory repair campaign on the small build"
	@echo "  infield-campaign run the transparent and destructive March tests over random maps (INFIELD_MAPS)"
	@echo "  model       run the Murphi models in dv/murphi"
	@echo "  bira-rate   run the redundancy analysis repair-rate campaign"
	@echo "  coverage    line, branch and cover point coverage in Verilator"
	@echo "  formal      bounded proofs of framer relock and slot bit accounting"
	@echo "  mutants     run every mutant of dv/mutants/mutants.tsv against its test"
	@echo "  pnr         lay out the small build whole and the large build by unit (PNR_RUNS)"
	@echo "  gate        run the small build's netlist: one top-level test and the reset test from X"
	@echo "  equiv       prove NETLIST of UNIT from UNIT_LIST equal to the RTL, guided by STAGES"
	@echo "  equiv-units synthesize and prove each unit of the large build alone"
	@echo "  versions    print the version of every tool"
	@echo "  check-tools fail when a command that CI calls is not on the path"
	@echo "  run-times   write dv/run_times.list from the last test and coverage runs"
	@echo "  clean       remove $(BUILD)/"
	@echo "Variables: BUILD=$(BUILD) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) SIM_THREADS=$(SIM_THREADS)"

versions:
	@for command in "$(VERILATOR) --version" "$(SLANG) --version" \
	    "$(VERIBLE_FORMAT) --version" $(TOOL_VERSIONS) "yosys -V" "sby --version" \
	    "openroad -version" "rumur --version"; do \
	  printf '%-22s ' "$${command%% *}"; \
	  $$command 2>&1 | head -n 1 || echo "not found"; \
	done

# Every command that the CI targets call
CI_COMMANDS := $(VERILATOR) verilator_coverage $(SLANG) $(VERIBLE_FORMAT) yosys yosys-abc \
  sby eqy $(TOOL_COMMANDS) python3 awk sed grep sort cut find xargs timeout

check-tools:
	@missing=0; \
	for command in $(CI_COMMANDS); do \
	  if ! command -v $$command > /dev/null; then \
	    echo "check-tools: $$command is not on PATH" >&2; missing=1; fi; \
	done; \
	exit $$missing

clean:
	rm -rf $(BUILD)

# ============================================================================
# Lint
# ============================================================================

# Large build first, because its runs are the longest
LINT_RUNS := $(foreach build,$(BUILDS),lint-verilator-$(build) lint-verilator-synth-$(build) \
  lint-slang-$(build)) lint-format

lint:
	$(MAKE) --no-print-directory -O -j$(JOBS) $(LINT_RUNS)

lint-verilator-%: FORCE
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  $(VERILATOR_WAIVERS) -f $(call rtl_list,$*)

# The second Verilator pass reads the text that synthesis reads.
lint-verilator-synth-%: FORCE
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS --top-module $(TOP) \
	  $(VERILATOR_WAIVERS) -f $(call rtl_list,$*)

lint-slang-%: FORCE
	$(SLANG) --quiet --top $(TOP) -Wextra -Werror \
	  -f $(SLANG_WAIVERS) -f $(call rtl_list,$*)

# The formatter exits with 0 on a file that it cannot read or parse, so any
# message fails the check as well.
lint-format: FORCE
	@test -n "$(FORMAT_SOURCES)" || { echo "lint-format: no RTL files listed" >&2; exit 1; }
	@command -v $(VERIBLE_FORMAT) > /dev/null || \
	  { echo "lint-format: $(VERIBLE_FORMAT) is not on PATH" >&2; exit 1; }
	@failed=0; \
	for file in $(FORMAT_FILES); do \
	  message=$$($(VERIBLE_FORMAT) --verify $$file 2>&1 > /dev/null); \
	  if [ $$? -ne 0 ] || [ -n "$$message" ]; then \
	    echo "lint-format: $${message:-$$file: not in Verible format}" >&2; failed=1; fi; \
	done; \
	[ $$failed -ne 0 ] || echo "lint-format: $(words $(FORMAT_FILES)) files in Verible format"; \
	exit $$failed

# ============================================================================
# Simulation
# ============================================================================

# ----------------------------------------------------------------------------
# Run list
# ----------------------------------------------------------------------------

# Writes one make variable set per run, from the test and unit lists.
define RUNS_AWK
{ sub(/#.*/, "") }
NF == 0 { next }
FILENAME == tests {
  if (NF < 3 || $$1 !~ /^[A-Za-z0-9_]+$$/ || ($$2 != "large" && $$2 != "small") \
      || $$3 !~ /^[0-9]+$$/) {
    printf "%s:%d: not <test> <large|small> <seed> [+plusargs]: %s\n", \
      FILENAME, FNR, $$0 > "/dev/stderr"
    bad = 1
    next
  }
  key = $$1 "_" $$2 "_" $$3
  args = ""
  for (i = 4; i <= NF; i++) args = args " " $$i
  kind = "TOP"
}
FILENAME == units {
  if ((NF != 4 && !(NF == 5 && $$5 == "four-state")) || $$1 !~ /^[A-Za-z0-9_]+$$/ \
      || $$4 !~ /^[0-9]+$$/) {
    printf "%s:%d: not <name> <file list> <top> <seed> [four-state]: %s\n", \
      FILENAME, FNR, $$0 > "/dev/stderr"
    bad = 1
    next
  }
  key = $$1 "_" $$4
  kind = "UNIT"
}
{
  if (key in seen) {
    printf "%s:%d: run %s listed twice\n", FILENAME, FNR, key > "/dev/stderr"
    bad = 1
    next
  }
  seen[key] = 1
  print kind "_RUNS += " key
  print key "_NAME := " $$1
  if (kind == "TOP") {
    print key "_BUILD := " $$2
    print key "_SEED := " $$3
    print key "_ARGS :=" args
  } else {
    print key "_LIST := " $$2
    print key "_TOP := " $$3
    print key "_SEED := " $$4
    print key "_RANDOM := " (NF == 5 ? "" : "$$(DESIGN_MODULES)")
  }
}
END { exit bad }
endef
export RUNS_AWK

# ----------------------------------------------------------------------------
# Verdicts
# ----------------------------------------------------------------------------

# Judges every run of the lists, or those of one test and build when
# only_name is set, and prints the table and the closing count.
define SUMMARY_AWK
function trim(text) {
  sub(/^[ \t\r]+/, "", text)
  sub(/[ \t\r]+$$/, "", text)
  return text
}
function judge(key, name, log_file, rc_file, is_unit,    rc, line, last, found, count) {
  rc = ""
  if ((getline rc < rc_file) <= 0) rc = "none"
  close(rc_file)
  found = 0
  last = ""
  while ((getline line < log_file) > 0) {
    line = trim(line)
    if (line != "") last = line
    if (!is_unit && index(line, "TEST PASSED " name) > 0) {
      rest = substr(line, index(line, "TEST PASSED " name) + length("TEST PASSED " name))
      if (rest == "" || rest ~ /^[ \t]/) found = 1
    }
    for (label in figure_label) {
      if (index(line, label ":") == 1) figures[++figure_count] = key ": " line
    }
  }
  close(log_file)
  if (rc == "none") {
    detail = "no exit code"
    return 0
  }
  if (rc != "0") {
    detail = (rc == "124") ? "wall-clock time-out" : "exit " rc
    return 0
  }
  if (is_unit) {
    if (last !~ /^[0-9]+ passed, 0 failed$$/) {
      detail = "closing line is not N passed, 0 failed"
      return 0
    }
    split(last, count, " ")
    if (count[1] + 0 < 1) {
      detail = "no unit test ran"
      return 0
    }
    detail = last
    return 1
  }
  if (!found) {
    detail = "no TEST PASSED " name " line"
    return 0
  }
  detail = ""
  return 1
}
function report(key, name, build, seed, log_file, rc_file, is_unit,    ok, state, time_file, seconds) {
  if (only_name != "" && (name != only_name || build != only_build)) return
  selected++
  ok = judge(key, name, log_file, rc_file, is_unit)
  time_file = rc_file
  sub(/\.rc$$/, ".time", time_file)
  seconds = "-"
  getline seconds < time_file
  close(time_file)
  known_key = name " " build " " seed
  if (known_key in known) {
    used[known_key] = 1
    known_count++
    if (ok) {
      state = "KNOWN, PASSED"
      surprises[++surprise_count] = known_key
    } else {
      state = "known"
      detail = known[known_key]
    }
  } else if (ok) {
    state = "pass"
    passed++
  } else {
    state = "FAIL"
    failed++
  }
  printf "%-32s %-6s %-10s %6s  %-14s %s\n", name, build, seed, seconds, state, detail
}
BEGIN {
  n = split(labels, parts, " ")
  for (i = 1; i <= n; i++) figure_label[parts[i]] = 1
  while ((getline line < known_list) > 0) {
    sub(/#.*/, "", line)
    if (split(line, field, " ") < 4) continue
    reason = line
    sub(/^[ \t]*[^ \t]+[ \t]+[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", reason)
    known[field[1] " " field[2] " " field[3]] = trim(reason)
  }
  close(known_list)
  printf "%-32s %-6s %-10s %6s  %-14s %s\n", "run", "build", "seed", "time/s", "result", "detail"
  printf "%-32s %-6s %-10s %6s  %-14s %s\n", "---", "-----", "----", "------", "------", "------"
}
{ sub(/#.*/, "") }
NF == 0 { next }
FILENAME == tests {
  key = $$1 "_" $$2 "_" $$3
  report(key, $$1, $$2, $$3, dir "/" key ".log", dir "/" key ".rc", 0)
}
FILENAME == units {
  key = $$1 "_" $$4
  report(key, $$1, "unit", $$4, dir "/unit/" key ".log", dir "/unit/" key ".rc", 1)
}
END {
  for (i = 1; i <= figure_count; i++) print figures[i]
  for (entry in known) {
    if (!(entry in used) && only_name == "") {
      print "note: known failure '" entry "' matches no run"
    }
  }
  for (i = 1; i <= surprise_count; i++) {
    print "UNEXPECTED PASS: " surprises[i] " is listed in " known_list " but passed"
  }
  if (only_name != "") {
    if (selected == 0) {
      print "no " only_name " test on the " only_build " build in " tests
      exit 1
    }
    if (labels != "" && figure_count == 0) {
      print "no " labels " line in the " only_name " log"
      exit 1
    }
  }
  printf "%d known failures, %d of them passed\n", known_count, surprise_count
  printf "%d passed, %d failed\n", passed, failed
  exit (failed > 0 || selected == 0 || (only_name != "" && known_count > 0))
}
endef
export SUMMARY_AWK

# $(call summary,LABELS,ONLY_NAME,ONLY_BUILD)
summary = awk -v tests=$(TEST_LIST) -v units=$(UNIT_LIST) \
  -v known_list=$(KNOWN_LIST) -v dir=$(TEST_DIR) -v labels="$(1)" \
  -v only_name="$(2)" -v only_build="$(3)" "$$SUMMARY_AWK" \
  $(TEST_LIST) $(UNIT_LIST)

# ----------------------------------------------------------------------------
# Run order
# ----------------------------------------------------------------------------

# $(call longest_first,GROUP,TARGET:TIME_FILE:RANK:RUN ...)
# Starts the longest runs first, so that the last to finish are short ones.
# A run's length is its time in the previous run of this build folder, else
# its time for GROUP in $(RUN_TIMES). Runs with neither are taken as new short
# tests and go behind every timed run, large-build tests first (RANK 3), then
# small-build tests (2) and unit benches (1). Rewrite $(RUN_TIMES) when a long
# test is added, so that it does not start last.
RUN_TIMES := dv/run_times.list
longest_first = $(shell printf '%s\n' $(2) | awk -v group=$(1) -v times=$(RUN_TIMES) \
  'BEGIN { while ((getline line < times) > 0) { split(line, field, " "); \
      if (field[1] == group && field[3] ~ /^[0-9]+$$/) listed[field[2]] = field[3] } } \
   NF { split($$0, part, ":"); seconds = ""; \
      if ((getline seconds < part[2]) <= 0 || seconds !~ /^[0-9]+$$/) \
        seconds = (part[4] in listed) ? listed[part[4]] : part[3] - 4; \
      close(part[2]); print seconds, part[1] }' | sort -s -k1,1nr | cut -d' ' -f2)
run_rank = $(if $(filter large,$($(1)_BUILD)),3,2)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

check-tests:
	@if ! grep -qv '^[[:space:]]*\(#\|$$\)' $(TEST_LIST) 2>/dev/null; then \
	  echo "test: $(TEST_LIST) is missing or lists no test" >&2; exit 1; fi
	@if [ ! -f $(UNIT_LIST) ]; then \
	  echo "test: $(UNIT_LIST) is missing" >&2; exit 1; fi
	@mkdir -p $(TEST_DIR)/unit
	awk -v tests=$(TEST_LIST) -v units=$(UNIT_LIST) "$$RUNS_AWK" \
	  $(TEST_LIST) $(UNIT_LIST) > $(TEST_DIR)/runs.mk

test: check-tests
	$(MAKE) --no-print-directory -O -j$(JOBS) RUNS_MK=$(TEST_DIR)/runs.mk run-selected
	@$(call summary,$(if $(SELECT_NAME),,EFFICIENCY CAMPAIGN POWERUP MEM_REPAIR_RATE),$(SELECT_NAME),$(SELECT_BUILD)) \
	  | tee $(TEST_DIR)/summary.txt

efficiency: check-tests
	$(MAKE) --no-print-directory -O -j$(JOBS) RUNS_MK=$(TEST_DIR)/runs.mk \
	  SELECT_NAME=$@ SELECT_BUILD=large SIM_THREADS= run-selected
	@$(call summary,EFFICIENCY,$@,large)

campaign: check-tests
	$(MAKE) --no-print-directory -O -j$(JOBS) RUNS_MK=$(TEST_DIR)/runs.mk \
	  SELECT_NAME=$@ SELECT_BUILD=large SIM_THREADS= run-selected
	@$(call summary,CAMPAIGN,$@,large)

powerup: check-tests
	$(MAKE) --no-print-directory -O -j$(JOBS) RUNS_MK=$(TEST_DIR)/runs.mk \
	  SELECT_NAME=$@ SELECT_BUILD=large SIM_THREADS= run-selected
	@$(call summary,POWERUP,$@,large)

mem-campaign: check-tests
	$(MAKE) --no-print-directory -O -j$(JOBS) RUNS_MK=$(TEST_DIR)/runs.mk \
	  SELECT_NAME=mem_campaign SELECT_BUILD=small SIM_THREADS= run-selected
	@$(call summary,MEM_REPAIR_RATE,mem_campaign,small)

# The campaign is not in $(TEST_LIST), so make test leaves it out. Its
# figure line is printed and is not judged, and the run fails on a test
# error, such as a fault-free memory that fails or loses a word.
INFIELD_MAPS     ?= 400
INFIELD_WATCHDOG ?= 40000000
INFIELD_TIMEOUT  ?= 3600
INFIELD_LOG       = $(TEST_DIR)/infield_campaign_small_1.log

infield-campaign: FORCE
	@mkdir -p $(TEST_DIR)
	@rm -f $(INFIELD_LOG)
	SECONDS=0; \
	timeout $(INFIELD_TIMEOUT) $(call sim_run,$(call rtl_list,small) $(TB_LIST),$(TB_TOP),1,$(TOP),+TEST=infield_campaign +seed=1 +MAPS=$(INFIELD_MAPS) +WATCHDOG=$(INFIELD_WATCHDOG)) \
	  > $(INFIELD_LOG) 2>&1; rc=$$?; echo "infield_campaign small 1: exit $$rc, $$SECONDS s"; \
	grep '^INFIELD_DETECTION:' $(INFIELD_LOG) || { echo "no INFIELD_DETECTION line in $(INFIELD_LOG)"; exit 1; }; \
	grep -q '^TEST PASSED infield_campaign$$' $(INFIELD_LOG) && [ $$rc = 0 ] \
	  || { grep -m 5 'ERROR' $(INFIELD_LOG); echo "infield_campaign failed, see $(INFIELD_LOG)"; exit 1; }

# Rewrites $(RUN_TIMES) from the time files of make test and make coverage
# in $(BUILD), so that a fresh checkout also starts its longest runs first.
run-times: check-tests
	@{ echo "# Wall time in seconds of each run: <target> <run> <seconds>"; \
	  echo "# Written by make run-times from the runs of make test and make coverage."; \
	  $(MAKE) --no-print-directory RUNS_MK=$(TEST_DIR)/runs.mk run-times-list; } > $(BUILD)/run_times.list
	cp $(BUILD)/run_times.list $(RUN_TIMES)

ifneq ($(RUNS_MK),)
include $(RUNS_MK)

SELECTED_TOP  := $(if $(SELECT_NAME),$(foreach run,$(TOP_RUNS),$(if $(and \
  $(filter $(SELECT_NAME),$($(run)_NAME)),$(filter $(SELECT_BUILD),$($(run)_BUILD))),$(run))),$(TOP_RUNS))
SELECTED_UNIT := $(if $(SELECT_NAME),,$(UNIT_RUNS))

run-selected: $(call longest_first,test,\
  $(foreach run,$(SELECTED_TOP),$(TEST_DIR)/$(run).rc:$(TEST_DIR)/$(run).time:$(call run_rank,$(run)):top/$(run)) \
  $(foreach run,$(SELECTED_UNIT),$(TEST_DIR)/unit/$(run).rc:$(TEST_DIR)/unit/$(run).time:1:unit/$(run)))

run-times-list:
	@for run in $(TOP_RUNS:%=top/%) $(UNIT_RUNS:%=unit/%); do \
	  key=$${run#*/}; \
	  test_file=$(TEST_DIR)/$${run#top/}.time; \
	  cover_file=$(COVER_DIR)/run/$$key.time; \
	  if [ -f $$test_file ]; then echo "test $$run $$(cat $$test_file)"; fi; \
	  if [ -f $$cover_file ]; then echo "coverage $$run $$(cat $$cover_file)"; fi; \
	done

$(TEST_DIR)/%.rc: FORCE
	@rm -f $@ $(@:.rc=.log) $(@:.rc=.time)
	SECONDS=0; \
	timeout $(TEST_TIMEOUT) $(call sim_run,$(call rtl_list,$($*_BUILD)) $(TB_LIST),$(TB_TOP),$($*_SEED),$(call top_random,$*),+TEST=$($*_NAME) +seed=$($*_SEED) $($*_ARGS)) \
	  > $(@:.rc=.log) 2>&1; echo $$? > $@; echo $$SECONDS > $(@:.rc=.time)

$(TEST_DIR)/unit/%.rc: FORCE
	@rm -f $@ $(@:.rc=.log) $(@:.rc=.time)
	SECONDS=0; \
	timeout $(TEST_TIMEOUT) $(call sim_run,$($*_LIST),$($*_TOP),$($*_SEED),$($*_RANDOM)) \
	  > $(@:.rc=.log) 2>&1; echo $$? > $@; echo $$SECONDS > $(@:.rc=.time)
endif

FORCE:

# ============================================================================
# Synthesis
# ============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%: FORCE
	@rm -rf $(BUILD)/elab/$* && mkdir -p $(BUILD)/elab/$*
	$(call elab_run,$(call rtl_list,$*),$(TOP),$(call elab_boxes,$(call rtl_list,$*)),$(BUILD)/elab/$*/record.json) \
	  > $(BUILD)/elab/$*/elab.log 2>&1; \
	rc=$$?; cat $(BUILD)/elab/$*/elab.log; \
	$(RUN_CHECK) --step elab --record $(BUILD)/elab/$*/record.json \
	  --log $(BUILD)/elab/$*/elab.log --exit-code $$rc

check-pdk:
	@if [ -z "$(PDK_ROOT)" ] || [ ! -f "$(PDK_SLOW_LIB)" ]; then \
	  echo "synth: PDK_ROOT must name the PDK folder that holds ihp-sg13g2" >&2; \
	  exit 1; fi

synth: $(addprefix synth-,$(BUILDS))

synth-%: check-pdk FORCE
	@rm -rf $(BUILD)/synth/$* && mkdir -p $(BUILD)/synth/$*
	$(call synth_run,$(call rtl_list,$*),$(TOP),$(SDC),$(BUILD)/synth/$*,$(BUILD)/synth/$*/record.json,$(if $(SYNTH_STAGES),$(BUILD)/synth/$*/stages)) \
	  > $(BUILD)/synth/$*/synth.log 2>&1; \
	rc=$$?; tail -n 20 $(BUILD)/synth/$*/synth.log; \
	$(RUN_CHECK) --step synth --record $(BUILD)/synth/$*/record.json \
	  --log $(BUILD)/synth/$*/synth.log --exit-code $$rc \
	  --summary $(BUILD)/synth/$*/summary.rpt
	@cat $(BUILD)/synth/$*/summary.rpt

# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------

# Times one unit as its own top, for example
# make synth-unit UNIT=sw_fuse_ctrl UNIT_LIST=rtl/fuse/sw_fuse.f
# A unit's reset ports carry the chip's synchronized resets.
UNIT_DIR = $(BUILD)/synth/unit_$(UNIT)

synth-unit: check-pdk FORCE
	@if [ -z "$(UNIT)" ] || [ ! -f "$(UNIT_LIST)" ]; then \
	  echo "synth-unit: set UNIT to a module and UNIT_LIST to its file list" >&2; \
	  exit 1; fi
	@rm -rf $(UNIT_DIR) && mkdir -p $(UNIT_DIR)
	SYNC_RESET_PORTS=1 $(call synth_run,$(UNIT_LIST),$(UNIT),$(SDC),$(UNIT_DIR),$(UNIT_DIR)/record.json,$(if $(SYNTH_STAGES),$(UNIT_DIR)/stages)) \
	  > $(UNIT_DIR)/synth.log 2>&1; \
	rc=$$?; tail -n 20 $(UNIT_DIR)/synth.log; \
	$(RUN_CHECK) --step synth --record $(UNIT_DIR)/record.json \
	  --log $(UNIT_DIR)/synth.log --exit-code $$rc \
	  --summary $(UNIT_DIR)/summary.rpt
	@cat $(UNIT_DIR)/summary.rpt

# ============================================================================
# Gate level
# ============================================================================

# The netlist runs with the PDK's cell models and the SRAM macro models,
# from X. GATE_NETLIST can name a routed netlist of the small build instead.
GATE_BUILD      := small
GATE_DIR         = $(BUILD)/gate
GATE_NETLIST    ?= $(BUILD)/synth/$(GATE_BUILD)/$(TOP).v
GATE_TEST       := basic
GATE_SEED       := 1
GATE_RESET_TOP  := tb_reset_x
GATE_RESET_LIST := dv/gate/tb_reset_x.f
SRAM_MODELS     := rtl/common/macro_models/sw_sram_models.f
PDK_CELL_MODELS  = $(PDK_CELLS)/verilog/sg13g2_udp.v $(PDK_CELLS)/verilog/sg13g2_stdcell.v

# <run>:<test name in the PASSED line>
GATE_RUNS := $(GATE_TEST):$(GATE_TEST) reset_x:reset_x reset_x_tap_first:reset_x

# The netlist is made again when the build's sources, constraints or
# synthesis script are newer than it.
GATE_SOURCES = $(call rtl_list,$(GATE_BUILD)) $(wildcard rtl/*.svh) $(SDC) tools/synth.tcl \
  $(shell sed -n 's/^\(rtl\/[^[:space:]]*\.sv\)[[:space:]]*$$/\1/p' $(call rtl_list,$(GATE_BUILD)))

$(BUILD)/synth/$(GATE_BUILD)/$(TOP).v: $(GATE_SOURCES)
	$(MAKE) --no-print-directory synth-$(GATE_BUILD)

gate: check-pdk $(GATE_NETLIST)
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)
	@printf '%s\n' +incdir+rtl rtl/sw_pkg.sv rtl/build/$(GATE_BUILD)/sw_build_pkg.sv \
	  "-f $(SRAM_MODELS)" $(PDK_CELL_MODELS) $(GATE_NETLIST) > $(GATE_DIR)/netlist.f
	$(MAKE) --no-print-directory -O -j2 $(foreach run,$(GATE_RUNS),$(GATE_DIR)/$(word 1,$(subst :, ,$(run))).rc)
	@failed=0; \
	for run in $(GATE_RUNS); do \
	  name=$${run%%:*}; test=$${run#*:}; log=$(GATE_DIR)/$$name.log; \
	  rc=$$(cat $(GATE_DIR)/$$name.rc 2>/dev/null || echo none); \
	  if [ "$$rc" = 0 ] && grep -qx "TEST PASSED $$test" $$log; then result=pass; \
	  else result=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-20s %-6s exit %-5s %5s s  %s\n' $$name $$result $$rc \
	    "$$(cat $(GATE_DIR)/$$name.time 2>/dev/null)" "$$(grep -m1 '^SUMMARY' $$log)"; \
	done; \
	echo "netlist $(GATE_NETLIST)"; \
	echo "$$failed failed"; test $$failed -eq 0

# $(call gate_rule,RUN,FILE_LISTS,TOP,PLUSARGS)
define gate_rule
$(GATE_DIR)/$(1).rc: FORCE
	@rm -f $$@ $$(@:.rc=.log) $$(@:.rc=.time)
	SECONDS=0; \
	timeout $(TEST_TIMEOUT) $(call gate_sim_run,$(2),$(3),$(GATE_SEED),$(4)) \
	  > $$(@:.rc=.log) 2>&1; echo $$$$? > $$@; echo $$$$SECONDS > $$(@:.rc=.time)
endef

$(eval $(call gate_rule,$(GATE_TEST),$(GATE_DIR)/netlist.f $(TB_LIST),$(TB_TOP),+TEST=$(GATE_TEST) +seed=$(GATE_SEED)))
$(eval $(call gate_rule,reset_x,$(GATE_DIR)/netlist.f $(GATE_RESET_LIST),$(GATE_RESET_TOP),))
$(eval $(call gate_rule,reset_x_tap_first,$(GATE_DIR)/netlist.f $(GATE_RESET_LIST),$(GATE_RESET_TOP),+TAP_FIRST))

# ============================================================================
# Equivalence
# ============================================================================

# Proves a synthesized or routed netlist equal to its RTL, for example
# make equiv UNIT=sw_framer UNIT_LIST=rtl/framer/sw_framer.f \
#   NETLIST=build/synth/unit_sw_framer/sw_framer.v STAGES=build/synth/unit_sw_framer/stages
# The stages folder comes from synthesis run with SYNTH_STAGES=1. Set
# EQUIV_DIR to keep the runs of two netlists of one unit apart.
EQUIV_DIR ?= $(BUILD)/equiv/$(UNIT)-$(notdir $(basename $(UNIT_LIST)))

equiv: check-pdk FORCE
	@if [ -z "$(UNIT)" ] || [ ! -f "$(UNIT_LIST)" ] || [ ! -f "$(NETLIST)" ]; then \
	  echo "equiv: set UNIT, UNIT_LIST and NETLIST, and STAGES to the stages folder" >&2; \
	  exit 1; fi
	@mkdir -p $(BUILD)/equiv
	$(call equiv_run,$(UNIT_LIST),$(UNIT),$(NETLIST),$(STAGES),$(EQUIV_DIR)) \
	  | tee $(EQUIV_DIR).txt

# <unit>:<file list> of the large build
EQUIV_UNITS := sw_framer:rtl/framer/sw_framer.f sw_regs:rtl/regs/sw_regs.f \
  sw_tap_cfg:rtl/tap/sw_tap_cfg.f \
  sw_axi_src:rtl/src/sw_src.f sw_node:rtl/node/sw_node.f \
  sw_shift_seq:rtl/sched/sw_shift_seq.f sw_slot_sched:rtl/sched/sw_slot_sched.f \
  sw_egress:rtl/egress/sw_egress.f sw_bist_group:rtl/bist/sw_bist.f \
  sw_repair_chain:rtl/bist/sw_repair_chain.f sw_fuse_ctrl:rtl/fuse/sw_fuse.f

equiv-units: check-pdk FORCE
	@failed=0; \
	for entry in $(EQUIV_UNITS); do \
	  unit=$${entry%%:*}; list=$${entry#*:}; out=$(BUILD)/synth/unit_$$unit; \
	  $(MAKE) --no-print-directory SYNTH_STAGES=1 UNIT=$$unit UNIT_LIST=$$list synth-unit \
	  && $(MAKE) --no-print-directory UNIT=$$unit UNIT_LIST=$$list \
	       NETLIST=$$out/$$unit.v STAGES=$$out/stages equiv \
	  || failed=$$((failed + 1)); \
	done; \
	echo "equiv-units: $$failed of $(words $(EQUIV_UNITS)) failed"; test $$failed -eq 0

# ============================================================================
# Later sign-off steps
# ============================================================================

model:
	$(MAKE) -C dv/murphi MURPHI_BUILD=$(abspath $(BUILD))/murphi

# ============================================================================
# Mutants
# ============================================================================

# The table is drawn once (make mutants-draw) and committed before any run.
mutants: FORCE
	@test -s dv/mutants/mutants.tsv || { echo "dv/mutants/mutants.tsv is missing" >&2; exit 1; }
	SIM_RUN='$(MUTANT_RUN)' \
	  python3 dv/mutants/run.py --work $(BUILD)/mutants --jobs $(JOBS)

# ============================================================================
# Redundancy analysis campaign
# ============================================================================

# One run alone, so the simulator keeps its default thread count.
bira-rate: SIM_THREADS =
bira-rate: FORCE
	@mkdir -p $(BUILD)/bira
	$(call sim_run,dv/unit/bira/tb_bira.f,tb_bira,1,,+CAMPAIGN) \
	  > $(BUILD)/bira/campaign.log 2>&1; rc=$$?; \
	grep -h 'BIRA_REPAIR_RATE' $(BUILD)/bira/campaign.log \
	  || { echo "bira-rate: no BIRA_REPAIR_RATE line in the log" >&2; exit 1; }; \
	tail -n 1 $(BUILD)/bira/campaign.log; exit $$rc

mutants-draw: FORCE
	python3 dv/mutants/draw.py

# ============================================================================
# Formal
# ============================================================================

formal: FORCE
	$(MAKE) -C formal -O -j$(JOBS) BUILD=$(abspath $(BUILD))/formal

# ============================================================================
# Layout
# ============================================================================

# The small build is laid out whole and the large build unit by unit, one
# run per file in syn/pnr. Runs go one after another, each on PNR_CORES.
# The small build's synthesized netlist then runs the gate-level tests.
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := syn/pnr
PNR_RUNS   ?= framer regs axi_src node bist_group repair_chain fuse_ctrl \
              shift_seq slot_sched egress tap_cfg small
PNR_CHECK  := python3 syn/pnr/check.py

pnr: check-pdk
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts" >&2; \
	  exit 1; fi
	@$(pnr_tools_check)
	$(MAKE) --no-print-directory -j1 $(PNR_RUNS:%=$(PNR_DIR)/%/equiv.rc)
	@status=0; \
	$(PNR_CHECK) $(addprefix $(PNR_DIR)/,$(PNR_RUNS)) | tee $(PNR_DIR)/check.txt || status=1; \
	if [ -n "$(filter small,$(PNR_RUNS))" ]; then \
	  $(MAKE) --no-print-directory GATE_NETLIST=$(PNR_DIR)/small/synth/$(TOP).v \
	    GATE_DIR=$(PNR_DIR)/small/gate gate || status=1; \
	fi; \
	exit $$status

$(PNR_DIR)/%/run.rc: FORCE
	@echo "pnr run $*"
	@$(call pnr_run,$*,$(PNR_CONFIG)/$*.mk,$(PNR_DIR)/$*)

# The exit codes are kept for the check, though make reaches them only as
# steps of the chain to equiv.rc.
.PRECIOUS: $(PNR_DIR)/%/run.rc $(PNR_DIR)/%/equiv.rc

# Each routed netlist is proved equal to its RTL, guided by the stages of the
# synthesis run behind it. A run without a routed netlist gets no verdict.
$(PNR_DIR)/%/equiv.rc: $(PNR_DIR)/%/run.rc
	@rm -f $@
	@echo "pnr equivalence $*"
	@if [ -f $(PNR_DIR)/$*/routed.v ]; then \
	  $(call equiv_run,$(call pnr_config_value,$(PNR_CONFIG)/$*.mk,RTL_LIST),$(call pnr_config_value,$(PNR_CONFIG)/$*.mk,DESIGN_NAME),$(PNR_DIR)/$*/routed.v,$(PNR_DIR)/$*/synth/stages,$(PNR_DIR)/$*/equiv) \
	    > $(PNR_DIR)/$*/equiv.txt 2>&1; echo $$? > $@; \
	else echo "no routed netlist" > $(PNR_DIR)/$*/equiv.txt; echo 1 > $@; fi

# ============================================================================
# Coverage
# ============================================================================

# The simulator counts no coverage, so the benches are also built in Verilator
# with line, branch and user coverage. Top-level tests run on both builds.
COVER_DIR        := $(BUILD)/coverage
COVER_BUILDS     := small large
COVER_LIST       := dv/coverage/sw_psn_cover.f
COVER_EXCLUSIONS := dv/coverage/exclusions
COVER_NOT_RUN    := dv/coverage/not_run
COVER_REPORT     := python3 dv/coverage/report.py
COVER_MERGE      ?= verilator_coverage
COVER_TIMEOUT    ?= 600
COVER_BUILD_JOBS ?= 4

COVER_FLAGS := --binary --timing --assert --timescale 1ns/1ps \
  --coverage-line --coverage-user -x-assign unique -x-initial unique -Wno-fatal

# Model options per build
# The large model keeps its loops as loops and is compiled at -O0. Unrolled
# and at the default -Os its C++ compiled far too slowly to fit the coverage
# run. It runs only four tests, so its build costs more than its runs, and
# -O0 took less than half the CPU time of -O1 to build while its runs wrote
# the same coverage data. Its C++ files are gathered into 16 groups rather
# than one per build job. With one group per job the largest, of construction
# code, held twice the text of any other and finished last.
COVER_MODEL_FLAGS_small :=
COVER_MODEL_FLAGS_large := --unroll-count 1 --output-groups 16 \
  -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0'

# Every variable without an initial value starts random, drawn from the seed
COVER_PLUSARGS = +verilator+seed+$(1) +verilator+rand+reset+2

.PHONY: cover-runs

coverage: check-tests
	@test -f $(COVER_NOT_RUN) || { echo "coverage: $(COVER_NOT_RUN) is missing" >&2; exit 1; }
	@rm -rf $(COVER_DIR)/last && mkdir -p $(COVER_DIR)/last
	@if [ -d $(COVER_DIR)/run ]; then find $(COVER_DIR)/run -name '*.time' -exec mv -t $(COVER_DIR)/last {} +; fi
	@rm -rf $(COVER_DIR)/run $(COVER_DIR)/merged.dat $(COVER_DIR)/annotate
	@mkdir -p $(COVER_DIR)/run $(COVER_DIR)/model
	$(MAKE) --no-print-directory -O -j$(JOBS) COVER_RUNS_MK=$(TEST_DIR)/runs.mk cover-runs
	@ls $(COVER_DIR)/run/*.dat > /dev/null 2>&1 \
	  || { echo "coverage: no run wrote coverage data" >&2; exit 1; }
	$(COVER_MERGE) --write $(COVER_DIR)/merged.dat $(COVER_DIR)/run/*.dat
	$(COVER_MERGE) --annotate $(COVER_DIR)/annotate $(COVER_DIR)/merged.dat > /dev/null
	@for group in $(COVER_BUILDS) unit; do \
	  rm -f $(COVER_DIR)/$$group.dat; \
	  files=$$(awk -v group=$$group -v dir=$(COVER_DIR)/run \
	    '$$4 == group { print dir "/" $$1 ".dat" }' $(COVER_DIR)/runs.txt | xargs -r ls 2> /dev/null); \
	  if [ -n "$$files" ]; then $(COVER_MERGE) --write $(COVER_DIR)/$$group.dat $$files || exit 1; fi; \
	done
	@$(COVER_REPORT) --data $(COVER_DIR)/merged.dat --runs $(COVER_DIR)/runs.txt \
	  --run-dir $(COVER_DIR)/run --model-dir $(COVER_DIR)/model \
	  --known $(KNOWN_LIST) --not-run $(COVER_NOT_RUN) \
	  --exclusions $(COVER_EXCLUSIONS) --known-unhit dv/coverage/known_unhit \
	  --cover-source dv/coverage/sw_psn_cover.sv --uncovered $(COVER_DIR)/uncovered.txt \
	  $(foreach group,$(COVER_BUILDS) unit,--group-data $(group)=$(COVER_DIR)/$(group).dat) \
	  | tee $(COVER_DIR)/report.txt

ifneq ($(COVER_RUNS_MK),)
include $(COVER_RUNS_MK)

# Runs of $(COVER_NOT_RUN) stay out of the model runs, and the report lists
# them as not run with their reason. They still run in make test. A unit run
# is named there with "unit" as its build.
COVER_SKIPPED   := $(shell awk '{ sub(/\#.*/, "") } NF >= 4 { key = ($$2 == "unit") ? $$1 "_" $$3 : $$1 "_" $$2 "_" $$3; print key }' $(COVER_NOT_RUN))
COVER_LISTED    := $(foreach run,$(TOP_RUNS),$(if $(filter $(COVER_BUILDS),$($(run)_BUILD)),$(run)))
COVER_TOP_RUNS  := $(filter-out $(COVER_SKIPPED),$(COVER_LISTED))
COVER_UNIT_RUNS := $(filter-out $(COVER_SKIPPED),$(UNIT_RUNS))
cover_unit_model = $(basename $(notdir $($(1)_LIST)))

# $(call cover_model_rule,NAME,FILE_LISTS,TOP,BUILD_JOBS,FLAGS)
# A model that does not build leaves its runs failed, and the others go on.
define cover_model_rule
$(COVER_DIR)/model/$(1).rc: FORCE
	@rm -f $$@ $$(@:.rc=.time)
	SECONDS=0; \
	$(VERILATOR) $(COVER_FLAGS) $(5) --build-jobs $(4) --top-module $(3) \
	  -Mdir $(COVER_DIR)/model/$(1) -o V$(3) $(addprefix -f ,$(2)) \
	  > $(COVER_DIR)/model/$(1).log 2>&1; echo $$$$? > $$@; echo $$$$SECONDS > $$(@:.rc=.time)
endef

# $(call cover_run_rule,KEY,MODEL,TOP,SEED,PLUSARGS)
define cover_run_rule
$(COVER_DIR)/run/$(1).rc: $(COVER_DIR)/model/$(2).rc
	@rm -f $$@ $$(@:.rc=.log) $$(@:.rc=.dat) $$(@:.rc=.time)
	@echo "coverage run $(1)"
	@if [ "$$$$(cat $$<)" != 0 ]; then \
	  echo "model $(2) did not build, see $(COVER_DIR)/model/$(2).log" > $$(@:.rc=.log); \
	  echo 1 > $$@; exit 0; fi; \
	SECONDS=0; \
	timeout $(COVER_TIMEOUT) $(COVER_DIR)/model/$(2)/V$(3) $(5) \
	  $(call COVER_PLUSARGS,$(4)) +verilator+coverage+file+$$(@:.rc=.dat) \
	  > $$(@:.rc=.log) 2>&1; echo $$$$? > $$@; echo $$$$SECONDS > $$(@:.rc=.time)
endef

$(foreach build,$(COVER_BUILDS),$(eval $(call cover_model_rule,top_$(build),$(call rtl_list,$(build)) $(TB_LIST) $(COVER_LIST),$(TB_TOP),$(COVER_BUILD_JOBS),$(COVER_MODEL_FLAGS_$(build)))))
$(foreach model,$(sort $(foreach run,$(COVER_UNIT_RUNS),$(call cover_unit_model,$(run))|$($(run)_LIST)|$($(run)_TOP))),\
  $(eval $(call cover_model_rule,$(word 1,$(subst |, ,$(model))),$(word 2,$(subst |, ,$(model))),$(word 3,$(subst |, ,$(model))),2)))
$(foreach run,$(COVER_TOP_RUNS),\
  $(eval $(call cover_run_rule,$(run),top_$($(run)_BUILD),$(TB_TOP),$($(run)_SEED),+TEST=$($(run)_NAME) +seed=$($(run)_SEED) $($(run)_ARGS))))
$(foreach run,$(COVER_UNIT_RUNS),\
  $(eval $(call cover_run_rule,$(run),$(call cover_unit_model,$(run)),$($(run)_TOP),$($(run)_SEED),+seed=$($(run)_SEED))))

# The top-level models come first, the large one ahead, because their builds
# take longer than any run. The times of the previous coverage runs are kept
# in $(COVER_DIR)/last.
COVER_TOP_MODELS := $(foreach build,large small,$(if $(filter $(build),\
  $(foreach run,$(COVER_TOP_RUNS),$($(run)_BUILD))),$(COVER_DIR)/model/top_$(build).rc))

cover-runs: $(COVER_TOP_MODELS) $(call longest_first,coverage,\
  $(foreach run,$(COVER_TOP_RUNS),$(COVER_DIR)/run/$(run).rc:$(COVER_DIR)/last/$(run).time:$(call run_rank,$(run)):top/$(run)) \
  $(foreach run,$(COVER_UNIT_RUNS),$(COVER_DIR)/run/$(run).rc:$(COVER_DIR)/last/$(run).time:1:unit/$(run)))
	@printf '%s\n' $(foreach run,$(COVER_LISTED),"$(run) top $($(run)_NAME) $($(run)_BUILD) $($(run)_SEED)") \
	  $(foreach run,$(UNIT_RUNS),"$(run) unit $($(run)_NAME) unit $($(run)_SEED)") \
	  > $(COVER_DIR)/runs.txt
endif
