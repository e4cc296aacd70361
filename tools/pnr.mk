# ============================================================================
# pnr.mk : gatesyn and laypnr under OpenROAD-flow-scripts, one run
# ============================================================================

LAYPNR    ?= $(shell command -v laypnr)
PNR_CORES ?= 4

# Without laypnr the flow would fall back to openroad unseen.
pnr_tools_check = if [ -z "$(LAYPNR)" ] || [ ! -x "$(LAYPNR)" ]; then \
  echo "pnr: laypnr not found" >&2; exit 1; fi; \
  command -v gatesyn > /dev/null || { echo "pnr: gatesyn not found" >&2; exit 1; }

# $(call pnr_config_value,CONFIG,NAME)
pnr_config_value = $(strip $(shell sed -n 's/^\(export \)\{0,1\}$(2)[[:space:]]*=[[:space:]]*//p' $(1)))

# Folder of the flow's results for a run, whose nickname is the run name
pnr_results = $(abspath $(1))/flow/results/ihp-sg13g2/$(2)/base

pnr_reports = $(abspath $(1))/flow/reports/ihp-sg13g2/$(2)/base

# $(call pnr_flow,CONFIG,RUN_DIR,RUN,NETLIST,TIME_RESETS,TARGET)
# The -o options keep the flow from synthesizing again with Yosys.
pnr_flow = (cd $(abspath $(2)) && \
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2))/flow \
  SYNTH_NETLIST_FILES=$(abspath $(4)) \
  OPENROAD_EXE=$(LAYPNR) \
  NUM_CORES=$(PNR_CORES) \
  TIME_RESETS=$(5) \
  -o $(call pnr_results,$(2),$(3))/1_2_yosys.v \
  -o $(call pnr_results,$(2),$(3))/1_2_yosys.sdc \
  $(6))

# $(call pnr_run,RUN,CONFIG,RUN_DIR)
# Synthesis with its stages, the flow up to the floorplan with resets
# untimed, then the flow from placement on with resets timed. The placement
# steps read the SDC itself instead of the floorplan's copy, so that its
# TIME_RESETS switch acts there. Leaves run.rc, time, routed.v and
# the reports for the check in RUN_DIR.
pnr_run = \
  rm -rf $(3) && mkdir -p $(3)/synth $(call pnr_results,$(3),$(1)); \
  SECONDS=0; \
  top=$(call pnr_config_value,$(2),DESIGN_NAME); \
  SYNC_RESET_PORTS=$(call pnr_config_value,$(2),SYNC_RESET_PORTS) \
    $(call synth_run,$(call pnr_config_value,$(2),RTL_LIST),$$top,$(SDC),$(3)/synth,$(3)/synth/record.json,$(3)/synth/stages) \
    > $(3)/synth/synth.log 2>&1; \
  rc=$$?; \
  $(RUN_CHECK) --step synth --record $(3)/synth/record.json \
    --log $(3)/synth/synth.log --exit-code $$rc \
    --summary $(3)/synth/summary.rpt > $(3)/synth/check.log 2>&1; \
  rc=$$?; \
  if [ $$rc = 0 ]; then \
    cp -p $(3)/synth/$$top.v $(call pnr_results,$(3),$(1))/1_2_yosys.v; \
    cp -p $(SDC) $(call pnr_results,$(3),$(1))/1_2_yosys.sdc; \
    $(call pnr_flow,$(2),$(3),$(1),$(3)/synth/$$top.v,0,floorplan) > $(3)/floorplan.log 2>&1; \
    rc=$$?; \
  fi; \
  if [ $$rc = 0 ]; then \
    cp $(SDC) $(call pnr_results,$(3),$(1))/2_floorplan.sdc; \
    $(call pnr_flow,$(2),$(3),$(1),$(3)/synth/$$top.v,1,finish) > $(3)/layout.log 2>&1; \
    rc=$$?; \
  fi; \
  if [ $$rc = 0 ]; then \
    cp $(call pnr_results,$(3),$(1))/6_final.v $(3)/routed.v; \
  fi; \
  for report in layout.rpt 5_route_drc.rpt; do \
    if [ -f $(call pnr_reports,$(3),$(1))/$$report ]; then \
      cp $(call pnr_reports,$(3),$(1))/$$report $(3)/; fi; \
  done; \
  echo $$SECONDS > $(3)/time; \
  echo $$rc > $(3)/run.rc
