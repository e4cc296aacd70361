# ============================================================================
# Makefile : Murphi models of the protocols
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -c
.DEFAULT_GOAL := all

MURPHI_BUILD ?= ../../build/murphi
RUMUR        ?= rumur
CC           ?= cc
CFLAGS       := -O2 -mcx16
RUN_LIMIT    ?= 300

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# The capture window model is checked at both tree depths. The small build's
# copy differs only in T_L, and its generation is checked below. The TAP
# crossing model is checked once with repeated rst_n pulses and once with
# trst_n and Test-Logic-Reset against a single rst_n pulse.
RUNS := frame_link capture_window_large capture_window_small tap_resync_rst tap_resync_trst

SOURCE_frame_link           := sw_frame_link.m
SOURCE_capture_window_large := sw_capture_window.m
SOURCE_capture_window_small := $(MURPHI_BUILD)/sw_capture_window_small.m
SOURCE_tap_resync_rst       := sw_tap_resync.m
SOURCE_tap_resync_trst      := $(MURPHI_BUILD)/sw_tap_resync_trst.m

.PHONY: all check-tool clean
.DELETE_ON_ERROR:

all: $(addprefix $(MURPHI_BUILD)/,$(addsuffix .pass,$(RUNS)))
	@echo "murphi: all models passed"

check-tool:
	@command -v $(RUMUR) >/dev/null 2>&1 || \
	  { echo "murphi: $(RUMUR) not found on PATH (Debian package rumur)" >&2; exit 1; }

$(MURPHI_BUILD):
	mkdir -p $@

$(MURPHI_BUILD)/sw_capture_window_small.m: sw_capture_window.m | $(MURPHI_BUILD)
	sed -e 's/^  T_L         : 3;/  T_L         : 2;/' $< > $@
	grep -q '^  T_L         : 2;' $@

$(MURPHI_BUILD)/sw_tap_resync_trst.m: sw_tap_resync.m | $(MURPHI_BUILD)
	sed -e 's/^  RESETS : 3;/  RESETS : 1;/' -e 's/^  TRSTS  : 0;/  TRSTS  : 1;/' \
	  -e 's/^  TLRS   : 0;/  TLRS   : 1;/' $< > $@
	grep -q '^  RESETS : 1;' $@ && grep -q '^  TRSTS  : 1;' $@ && grep -q '^  TLRS   : 1;' $@

# ----------------------------------------------------------------------------
# Generate, compile and run
# ----------------------------------------------------------------------------

$(MURPHI_BUILD)/%.c: check-tool | $(MURPHI_BUILD)
	$(RUMUR) --deadlock-detection stuck --output $@ $(SOURCE_$*)

$(MURPHI_BUILD)/capture_window_small.c: $(MURPHI_BUILD)/sw_capture_window_small.m
$(MURPHI_BUILD)/frame_link.c: sw_frame_link.m
$(MURPHI_BUILD)/capture_window_large.c: sw_capture_window.m
$(MURPHI_BUILD)/tap_resync_rst.c: sw_tap_resync.m
$(MURPHI_BUILD)/tap_resync_trst.c: $(MURPHI_BUILD)/sw_tap_resync_trst.m

$(MURPHI_BUILD)/%.bin: $(MURPHI_BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run passes only when the verifier exits cleanly within RUN_LIMIT seconds
# and reports no error. A time-out or crash fails the target.
$(MURPHI_BUILD)/%.pass: $(MURPHI_BUILD)/%.bin
	@start=$$(date +%s); \
	rc=0; timeout $(RUN_LIMIT) $< > $(MURPHI_BUILD)/$*.log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(grep -Eo '[0-9]+ states' $(MURPHI_BUILD)/$*.log | tail -1); \
	if [ $$rc -eq 124 ]; then \
	  echo "murphi: $* FAILED, no result within $(RUN_LIMIT) s" >&2; exit 1; \
	elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MURPHI_BUILD)/$*.log; then \
	  grep -m1 -E 'Assertion failed|invariant .* failed|deadlock' $(MURPHI_BUILD)/$*.log >&2; \
	  echo "murphi: $* FAILED (exit $$rc, $$seconds s), see $(MURPHI_BUILD)/$*.log" >&2; exit 1; \
	fi; \
	echo "murphi: $* passed, $$states in $$seconds s"; \
	echo "$$states $$seconds" > $@

clean:
	rm -rf $(MURPHI_BUILD)
