# Synthesis and timing of the full-size build with gatesyn, outside CI

SYNTH_BUILD := build/synth
SYNTH_TOP := akt_top
SYNTH_LIST := rtl/build_16.f
SYNTH_PARAMS := RING_DEPTH=512 MAX_TRIG=16
SYNTH_SDC := syn/akt_top.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_CELL_LIMIT := 40000

# Rows of the unit table, by instance path. The 16 front ends of the banks
# share one row, and so do the 16 cell allocators.
SYNTH_UNITS := u_link_ingress u_ingress_queues u_network u_banks/u_frontend \
  u_banks/u_allocator u_buffer_manager u_crossing_directory u_garbage_collector \
  u_trigger_unit u_matcher u_fragment_builder u_regs u_pixel_monitors top

# Slow-corner RVT cells of the ASAP7 platform, then the macros. The first
# library sets the time unit (ps), and the macro libraries are in ns.
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := fakeram7_2048x39.lib fakeregfile_128x64.lib
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))

# The platform's own list of cells that layout must not use
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call synth_command,FILE_LIST,PARAMETERS,OUTPUT_FOLDER,THREADS[,STAGES_FOLDER])
synth_command = gatesyn tools/synth.tcl -top $(SYNTH_TOP) -list $(1) \
  $(addprefix -param ,$(2)) -sdc $(SYNTH_SDC) -out $(3) -threads $(4) \
  $(if $(5),-stages $(5)) $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
  $(addprefix -lib ,$(SYNTH_LIBS))

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYNTH_LIBS); do \
	  [ -f "$$lib" ] || { echo "synth: missing $$lib"; exit 1; }; \
	done
	@$(call check_lists,$(SYNTH_LIST))
	@mkdir -p $(SYNTH_BUILD)
	@rm -f $(SYNTH_BUILD)/*.txt $(SYNTH_BUILD)/$(SYNTH_TOP).v
	@echo "synthesis of $(SYNTH_TOP) ($(SYNTH_LIST) $(SYNTH_PARAMS)), log in $(SYNTH_BUILD)/synth.log"
	@$(call synth_command,$(SYNTH_LIST),$(SYNTH_PARAMS),$(SYNTH_BUILD),$(SYNTH_THREADS)) \
	  > $(SYNTH_BUILD)/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_BUILD)/synth.log; echo "synth: gatesyn failed"; exit 1; }
	@grep -E '^Note: \[FLOW-04[01246]\]' $(SYNTH_BUILD)/synth.log || \
	  { echo "synth: no result note in the log"; exit 1; }
	@python3 tools/synth_units.py $(SYNTH_BUILD)/$(SYNTH_TOP).v $(SYNTH_BUILD)/cell_usage.txt \
	  --top $(SYNTH_TOP) --macros $(basename $(SYNTH_MACRO_LIBS)) > $(SYNTH_BUILD)/units.txt
	@awk -v units="$(SYNTH_UNITS)" -f tools/synth_table.awk $(SYNTH_BUILD)/summary.txt \
	  $(SYNTH_BUILD)/units.txt
	@awk '$$1 == "cells" { \
	  print ($$2 > $(SYNTH_CELL_LIMIT) ? "over" : "within"), "the $(SYNTH_CELL_LIMIT)-cell limit for a whole-block layout" }' \
	  $(SYNTH_BUILD)/summary.txt
	@echo "worst endpoints (ideal clocks, before design-rule repair):"
	@cat $(SYNTH_BUILD)/worst_endpoints.txt

# The cluster finder of one link alone, for the timing of its compare, pick
# and update loop. Its own constraints take the lane entry from a register.
SYNTH_CLUSTER_BUILD = $(BUILD)/synth-cluster

.PHONY: synth-cluster
synth-cluster:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=akt_cluster_finder SYNTH_LIST=syn/cluster_finder.f \
	  SYNTH_SDC=syn/akt_cluster_finder.sdc SYNTH_PARAMS= SYNTH_UNITS=top \
	  SYNTH_BUILD=$(SYNTH_CLUSTER_BUILD) SYNTH_THREADS=$(SYNTH_THREADS)
	@echo "worst register-to-register endpoint:"
	@grep -m 1 '^Endpoint' $(SYNTH_CLUSTER_BUILD)/register_paths.txt || \
	  { echo "synth-cluster: no register-to-register path in the report"; exit 1; }

# The matcher alone, for the timing of its own register-to-register paths
SYNTH_MATCHER_BUILD = $(BUILD)/synth-matcher

.PHONY: synth-matcher
synth-matcher:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=akt_matcher SYNTH_LIST=syn/matcher.f \
	  SYNTH_SDC=syn/akt_matcher.sdc SYNTH_PARAMS= SYNTH_UNITS=top \
	  SYNTH_BUILD=$(SYNTH_MATCHER_BUILD) SYNTH_THREADS=$(SYNTH_THREADS)
	@echo "worst register-to-register endpoint:"
	@grep -m 1 '^Endpoint' $(SYNTH_MATCHER_BUILD)/register_paths.txt || \
	  { echo "synth-matcher: no register-to-register path in the report"; exit 1; }

# One pixel monitor alone, for the timing of its map pipeline and its table
# and candidate compares
SYNTH_MONITOR_BUILD = $(BUILD)/synth-monitor

.PHONY: synth-monitor
synth-monitor:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=akt_pixel_monitor SYNTH_LIST=syn/pixel_monitor.f \
	  SYNTH_SDC=syn/akt_pixel_monitor.sdc SYNTH_PARAMS= SYNTH_UNITS=top \
	  SYNTH_BUILD=$(SYNTH_MONITOR_BUILD) SYNTH_THREADS=$(SYNTH_THREADS)
	@echo "worst register-to-register endpoint:"
	@grep -m 1 '^Endpoint' $(SYNTH_MONITOR_BUILD)/register_paths.txt || \
	  { echo "synth-monitor: no register-to-register path in the report"; exit 1; }

# The ingress queues alone, under the block's own constraints, for the
# timing of the steering
SYNTH_QUEUES_BUILD = $(BUILD)/synth-queues

.PHONY: synth-queues
synth-queues:
	@$(MAKE) --no-print-directory synth SYNTH_TOP=akt_ingress_queues SYNTH_LIST=syn/ingress_queues.f \
	  SYNTH_PARAMS= SYNTH_UNITS=top SYNTH_BUILD=$(SYNTH_QUEUES_BUILD) SYNTH_THREADS=$(SYNTH_THREADS)
	@echo "worst register-to-register endpoint:"
	@grep -m 1 '^Endpoint' $(SYNTH_QUEUES_BUILD)/register_paths.txt || \
	  { echo "synth-queues: no register-to-register path in the report"; exit 1; }
