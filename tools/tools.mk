# ============================================================================
# tools.mk : simulator, synthesis and equivalence commands
# ============================================================================

# ----------------------------------------------------------------------------
# Versions
# ----------------------------------------------------------------------------

TOOL_VERSIONS := \
  "poppy --version" \
  "gatesyn --version" \
  "laypnr --version" \
  "eqcheck --version"

# Commands that the CI targets call (simulation, elaboration check)
TOOL_COMMANDS := poppy gatesyn

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------

# Threads of one run. The lists run one simulator per job and core, where
# poppy's default of several threads a run costs more CPU time. Empty leaves
# poppy's default, for targets that run a single test.
SIM_THREADS ?= 1

# $(call sim_run,FILE_LISTS,TOP,SEED,RANDOM_MODULES,PLUSARGS)
# Assertions are on by default. Every instance of RANDOM_MODULES starts from
# two-state values drawn from SEED, the rest of the bench stays four-state.
# With RANDOM_MODULES empty the whole run is four-state. The option is left
# out then, because --two-state without a module makes the bench two-state
# too. The compile cache (--cache) and batch mode are not used, because
# neither takes --two-state.
sim_run = poppy sim $(addprefix -f ,$(1)) --top $(2) --seed $(3) \
  $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS)) \
  $(if $(strip $(4)),--two-state=random:$(3) $(addprefix --two-state-module ,$(4))) $(5)

# $(call gate_sim_run,FILE_LISTS,TOP,SEED,PLUSARGS)
# A netlist runs in four states, so every flop starts at X, and with the
# timing of the cell models off.
gate_sim_run = poppy sim -nospecify $(addprefix -f ,$(1)) --top $(2) --seed $(3) $(4)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

RUN_CHECK := python3 tools/check_run.py

# $(call elab_run,FILE_LIST,TOP,BLACKBOXES,RECORD)
elab_run = gatesyn --run-record $(4) lint --top $(2) --rules chip \
  --no-latches $(addprefix --blackbox ,$(3)) -f $(1)

# $(call synth_run,FILE_LIST,TOP,SDC,OUT_DIR,RECORD[,STAGES_DIR])
synth_run = gatesyn --run-record $(5) tools/synth.tcl \
  -top $(2) \
  -list $(1) \
  -sdc $(3) \
  -lib $(PDK_SLOW_LIB) \
  -lef $(PDK_TECH_LEF) \
  -lef $(PDK_CELL_LEF) \
  -macro_dir $(PDK_SRAM_DIR) \
  -dont_use "$(PDK_DONT_USE)" \
  -tie_high "$(PDK_TIE_HIGH)" \
  -tie_low "$(PDK_TIE_LOW)" \
  -resets "$(RESET_PORTS)" \
  -threads $(JOBS) \
  -memory_max_bits $(MEMORY_MAX_BITS) \
  $(if $(6),-stages $(6)) \
  -out $(4)

# ----------------------------------------------------------------------------
# Mutant runs
# ----------------------------------------------------------------------------

# Template filled in by dv/mutants/run.py for each mutant's copy of the tree.
# The status file reads "refused" when the copy does not compile and "ran
# <exit code>" when it ran, so one call both builds and runs the mutant.
MUTANT_RUN  := poppy sim -f {files} --top {top} --seed {seed} \
  $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS)) \
  --status {status} {args} > {log} 2>&1
