# ============================================================================
# Makefile : formal proofs and their simulation runs
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -c
.DEFAULT_GOAL := all

ROOT   := ..
BUILD  ?= $(ROOT)/build/formal
SEED   ?= 1
# The slot proof is the longest check, so it starts first under -j
PROOFS := slot_bits node_modes framer_relock

# Every target writes only its own folder, log and result file, so the
# checks run side by side under -j, and each one's output is printed whole
MAKEFLAGS += --output-sync=target

# Tasks of each proof by target. CI runs prove, cover-ci and sim. FAILS
# lists known failures, which run only alone.
framer_relock_PROVE := prove crc crc_payload payload
framer_relock_CI    := cover
framer_relock_COVER := cover cover_payload cover_crc
framer_relock_DEEP  := full
framer_relock_FAILS := payload_noise
slot_bits_PROVE     := prove compress
slot_bits_CI        :=
slot_bits_COVER     := cover cover_compress
slot_bits_DEEP      := compress_wide
slot_bits_FAILS     :=
node_modes_PROVE    := prove wide
node_modes_CI       := cover
node_modes_COVER    := cover
node_modes_DEEP     :=
node_modes_FAILS    :=

include $(ROOT)/tools/tools.mk

OUT := $(abspath $(BUILD))

# Design modules that start each simulation run from random state
framer_relock_MODULES := sw_framer sw_frame_candidate sw_frame_tracker sw_frame_line sw_delin sw_crc32c
slot_bits_MODULES     := sw_node sw_node_capture sw_node_decomp sw_node_cmp sw_node_regs sw_node_resp
node_modes_MODULES    := sw_node sw_node_capture sw_node_decomp sw_node_cmp sw_node_regs sw_node_resp
seq_room_MODULES      := sw_seq_issue sw_seq_issue_before

.PHONY: all prove cover cover-ci deep sim crc-equiv ring-model seq-room seq-room-src clean FORCE

tasks = $(foreach proof,$(PROOFS),$(addprefix task-$(proof)-,$($(proof)_$(1))))

all: prove cover-ci sim

prove:    crc-equiv ring-model $(call tasks,PROVE)
cover-ci: $(call tasks,CI)
cover:    $(call tasks,COVER)
deep:     $(call tasks,DEEP)
sim:      $(PROOFS:%=sim-%)

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# A task passes only when sby exits 0 and its status file reads PASS, so an
# undecided, failed or broken proof stops the target. Each task gets its own
# work folder and status database, because tasks that share a prefix share
# one database, which a forced start removes under the tasks still running.
define sby_task
	@mkdir -p $(OUT)
	@start=$$(date +%s); \
	( cd $(or $(3),$(1)) && sby -f -d $(OUT)/$(1)_$(2) $(1).sby $(2) ) > $(OUT)/$(1)_$(2).log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	status=$$(head -n 1 $(OUT)/$(1)_$(2)/status 2>/dev/null || echo "NO STATUS"); \
	echo "$(1) $(2): $$status, exit $$rc, $$seconds s" | tee $(OUT)/$(1)_$(2).result; \
	grep -h "summary:" $(OUT)/$(1)_$(2).log | tail -n 4; \
	[ $$rc -eq 0 ] && [ "$${status%% *}" = PASS ]
endef

define task_rule
task-$(1)-$(2): FORCE
	$$(call sby_task,$(1),$(2))
endef

$(foreach proof,$(PROOFS),\
  $(foreach task,$(sort $($(proof)_PROVE) $($(proof)_COVER) $($(proof)_DEEP) $($(proof)_FAILS)),\
    $(eval $(call task_rule,$(proof),$(task)))))

# The CRC module is linear, so the BDDs of its miter against the bit-serial
# CRC-32C collapse to a constant at once, where SAT solvers stall on the XOR
# trees. The check passes only on UNSATISFIABLE for the miter's two outputs.
crc-equiv: FORCE
	@mkdir -p $(OUT)
	@start=$$(date +%s); \
	( cd framer_relock && yosys -q -s crc_equiv.ys -p "write_aiger $(OUT)/crc_equiv.aig" && \
	  yosys-abc -c "read $(OUT)/crc_equiv.aig; print_stats; strash; collapse; strash; orpos; sat" ) \
	  > $(OUT)/crc_equiv.log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	outputs=$$(grep -o -E "i/o = +[0-9]+/ +[0-9]+" $(OUT)/crc_equiv.log | grep -o -E "[0-9]+$$"); \
	result=$$(grep -o -E "^(UN)?SATISFIABLE" $(OUT)/crc_equiv.log | tail -n 1); \
	echo "crc_equiv: $${result:-NO RESULT} on $${outputs:-no} outputs, exit $$rc, $$seconds s" | \
	  tee $(OUT)/crc_equiv.result; \
	[ $$rc -eq 0 ] && [ "$$result" = UNSATISFIABLE ] && [ "$$outputs" = 2 ]

# The slot harness keeps its own ring tables, written from the interface
# specification's tables. The check fails when the committed copy differs
# from one made afresh.
ring-model: FORCE
	@mkdir -p $(OUT)
	@python3 slot_bits/ring_model.py $(ROOT)/doc/ring_tables.rst $(OUT)/sw_ring_model.svh && \
	if diff -q slot_bits/sw_ring_model.svh $(OUT)/sw_ring_model.svh > /dev/null; then \
	  echo "ring_model: harness tables match the specification" | tee $(OUT)/ring_model.result; \
	else \
	  echo "ring_model: harness tables differ from the specification" | tee $(OUT)/ring_model.result; \
	  exit 1; \
	fi

# ----------------------------------------------------------------------------
# Window room proof
# ----------------------------------------------------------------------------

# The proof sets the sequencer's issue module beside the module before its
# room check by equality, which only the repository's history holds. It runs
# outside CI, with that module taken from the history into the build folder,
# and fails where the history is absent.
SEQ_ROOM_BEFORE := 110e0ff^
SEQ_ROOM_SRC    := $(OUT)/seq_room_src
SEQ_ROOM_TASKS  := large small cover
seq_room_SIM_LIST := $(SEQ_ROOM_SRC)/sim.f

seq-room: $(SEQ_ROOM_TASKS:%=task-seq_room-%) sim-seq_room

seq-room-src: FORCE
	@rm -rf $(SEQ_ROOM_SRC) && mkdir -p $(SEQ_ROOM_SRC)
	git -C $(ROOT) show $(SEQ_ROOM_BEFORE):rtl/sched/sw_seq_issue.sv | \
	  sed 's/^module sw_seq_issue #/module sw_seq_issue_before #/' \
	  > $(SEQ_ROOM_SRC)/sw_seq_issue_before.sv
	grep -q '^module sw_seq_issue_before #' $(SEQ_ROOM_SRC)/sw_seq_issue_before.sv
	sed -e 's|\.\./\.\./|$(abspath $(ROOT))/|g' \
	  -e 's|^sw_seq_issue_before\.sv$$|$(SEQ_ROOM_SRC)/sw_seq_issue_before.sv|' \
	  -e 's|^sw_seq_room\.sv$$|$(abspath seq_room)/sw_seq_room.sv|' \
	  seq_room/seq_room.sby > $(SEQ_ROOM_SRC)/seq_room.sby
	sed 's|^formal/seq_room/sw_seq_issue_before\.sv$$|$(SEQ_ROOM_SRC)/sw_seq_issue_before.sv|' \
	  seq_room/sim.f > $(SEQ_ROOM_SRC)/sim.f

define seq_room_rule
task-seq_room-$(1): seq-room-src
	$$(call sby_task,seq_room,$(1),$(SEQ_ROOM_SRC))
endef

$(foreach task,$(SEQ_ROOM_TASKS),$(eval $(call seq_room_rule,$(task))))

sim-seq_room: seq-room-src

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# The bench ends with "N passed, 0 failed"; a failed assertion or $error
# makes the simulator exit nonzero.
sim-%: FORCE
	@mkdir -p $(OUT)
	@start=$$(date +%s); \
	( cd $(ROOT) && $(call sim_run,$(or $($*_SIM_LIST),formal/$*/sim.f),sw_$*_tb,$(SEED),$($*_MODULES)) ) \
	  > $(OUT)/$*_sim.log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	last=$$(grep -v '^[[:space:]]*$$' $(OUT)/$*_sim.log | tail -n 1); \
	echo "$* sim: $$last, exit $$rc, $$seconds s" | tee $(OUT)/$*_sim.result; \
	[ $$rc -eq 0 ] && [[ "$$last" =~ ^[1-9][0-9]*\ passed,\ 0\ failed$$ ]]

clean:
	rm -rf $(OUT)

FORCE:
