# ============================================================================
# equiv.mk : eqcheck of a netlist against its RTL
# ============================================================================

EQUIV_WALL    ?= 1800
EQUIV_THREADS ?= 2
# For example rst_n=0: both designs are then compared from that reset only
EQUIV_RESET   ?=

# $(call equiv_run,FILE_LIST,TOP,NETLIST,STAGES_DIR,WORK_DIR)
# The netlist may be synthesized or routed. STAGES_DIR is the --stages folder
# of the synthesis run behind it. Passes only on exit 0 with every compare
# point proved. An undecided proof or a spent budget fails.
equiv_run = python3 tools/equiv.py --list $(1) --top $(2) --netlist $(3) \
  $(if $(4),--stages $(4)) --work $(5) --lib $(PDK_SLOW_LIB) \
  --macro-dir $(PDK_SRAM_DIR) --define SW_SRAM_MACROS --clocks "$(CLOCK_PORTS)" \
  --wall $(EQUIV_WALL) --threads $(EQUIV_THREADS) $(addprefix --reset ,$(EQUIV_RESET))
