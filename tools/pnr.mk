# Layout of the eight-link build, outside CI: synthesis with gatesyn, the
# OpenROAD-flow-scripts flow run on laypnr, equivalence of the routed netlist
# with eqcheck, and gate-level tests of the synthesized netlist on Poppy

PNR_LIST := rtl/build_8.f
PNR_PARAMS := RING_DEPTH=128 MAX_TRIG=16
PNR_CONFIG := pnr/config.mk
PNR_THREADS ?= 4
PNR_CORES ?= 4
PNR_BUILD = $(BUILD)/pnr
PNR_SYNTH = $(PNR_BUILD)/synth
PNR_FLOW = $(PNR_BUILD)/flow
PNR_NETLIST = $(PNR_SYNTH)/$(SYNTH_TOP).v
PNR_RESULTS = $(PNR_FLOW)/results/asap7/$(SYNTH_TOP)/base
PNR_REPORT = python3 pnr/report.py --flow $(PNR_FLOW) --design $(SYNTH_TOP)

.PHONY: pnr pnr-synth pnr-layout pnr-report

# The report runs after a failed layout too, to show how far it came
pnr:
	$(MAKE) --no-print-directory pnr-synth
	status=0; $(MAKE) --no-print-directory pnr-layout || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; exit $$status

pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@$(call check_lists,$(PNR_LIST))
	@rm -rf $(PNR_SYNTH)
	@mkdir -p $(PNR_SYNTH)
	@echo "synthesis of $(SYNTH_TOP) ($(PNR_LIST) $(PNR_PARAMS)), log in $(PNR_SYNTH)/synth.log"
	@start=$$(date +%s); \
	$(call synth_command,$(PNR_LIST),$(PNR_PARAMS),$(PNR_SYNTH),$(PNR_THREADS),$(PNR_SYNTH)/stages) \
	  > $(PNR_SYNTH)/synth.log 2>&1 || \
	  { tail -n 20 $(PNR_SYNTH)/synth.log; echo "pnr: gatesyn failed"; exit 1; }; \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	@grep -E '^Note: \[FLOW-040\]' $(PNR_SYNTH)/synth.log || \
	  { echo "pnr: no result note in the synthesis log"; exit 1; }
	@cat $(PNR_SYNTH)/summary.txt

# The flow's own make runs in the build folder, so that files it drops in
# the working folder stay there. Its synthesis step only copies NETLIST.
pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist, run make pnr-synth"; exit 1; }
	@command -v laypnr > /dev/null || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@rm -rf $(PNR_FLOW)
	@mkdir -p $(PNR_FLOW)
	@echo "layout of $(PNR_NETLIST), log in $(PNR_FLOW)/flow.log"
	@start=$$(date +%s); \
	cd $(PNR_FLOW) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_FLOW)) \
	  NETLIST=$(abspath $(PNR_NETLIST)) OPENROAD_EXE=$$(command -v laypnr) \
	  NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1; \
	status=$$?; echo "layout took $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status != 0 ]; then tail -n 30 flow.log; exit 1; fi

pnr-report:
	$(PNR_REPORT)

# The full-size build through global routing only, outside CI. It prints the
# cells, the utilization and the slack per corner on global-route wires, and
# fails on negative setup slack at WC.
PNR_FULL_LIST := rtl/build_16.f
PNR_FULL_PARAMS := RING_DEPTH=512 MAX_TRIG=16
PNR_FULL_BUILD = $(BUILD)/pnr-full
PNR_FULL_SYNTH = $(PNR_FULL_BUILD)/synth
PNR_FULL_FLOW = $(PNR_FULL_BUILD)/flow
PNR_FULL_NETLIST = $(PNR_FULL_SYNTH)/$(SYNTH_TOP).v

.PHONY: pnr-full-grt
pnr-full-grt:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v laypnr > /dev/null || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@$(call check_lists,$(PNR_FULL_LIST))
	@rm -rf $(PNR_FULL_BUILD)
	@mkdir -p $(PNR_FULL_SYNTH) $(PNR_FULL_FLOW)
	@echo "synthesis of $(SYNTH_TOP) ($(PNR_FULL_LIST) $(PNR_FULL_PARAMS)), log in $(PNR_FULL_SYNTH)/synth.log"
	@start=$$(date +%s); \
	$(call synth_command,$(PNR_FULL_LIST),$(PNR_FULL_PARAMS),$(PNR_FULL_SYNTH),$(PNR_THREADS)) \
	  > $(PNR_FULL_SYNTH)/synth.log 2>&1 || \
	  { tail -n 20 $(PNR_FULL_SYNTH)/synth.log; echo "pnr: gatesyn failed"; exit 1; }; \
	echo "synthesis took $$(( $$(date +%s) - start )) s"
	@echo "layout to global route, log in $(PNR_FULL_FLOW)/flow.log"
	@start=$$(date +%s); \
	cd $(PNR_FULL_FLOW) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_FULL_FLOW)) \
	  NETLIST=$(abspath $(PNR_FULL_NETLIST)) OPENROAD_EXE=$$(command -v laypnr) \
	  NUM_CORES=$(PNR_CORES) grt > flow.log 2>&1; \
	status=$$?; echo "layout to global route took $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status != 0 ]; then tail -n 30 flow.log; fi
	python3 pnr/report.py --flow $(PNR_FULL_FLOW) --design $(SYNTH_TOP) --stage grt

# Layout test of four register-file macros, outside CI, judged as the block
# is. The macro test's own top and constraints replace the block's.
MACRO_TEST_DIR := pnr/macro_test
MACRO_TEST_TOP := akt_macro_test
MACRO_TEST_BUILD = $(BUILD)/pnr-macro-test
MACRO_TEST_NETLIST = $(MACRO_TEST_BUILD)/synth/$(MACRO_TEST_TOP).v

.PHONY: pnr-macro-test
pnr-macro-test: SYNTH_TOP := $(MACRO_TEST_TOP)
pnr-macro-test: SYNTH_SDC := $(MACRO_TEST_DIR)/$(MACRO_TEST_TOP).sdc
pnr-macro-test:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v laypnr > /dev/null || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@rm -rf $(MACRO_TEST_BUILD)
	@mkdir -p $(MACRO_TEST_BUILD)/synth $(MACRO_TEST_BUILD)/flow
	@$(call synth_command,$(MACRO_TEST_DIR)/$(MACRO_TEST_TOP).f,,$(MACRO_TEST_BUILD)/synth,$(PNR_THREADS)) \
	  > $(MACRO_TEST_BUILD)/synth/synth.log 2>&1 || \
	  { tail -n 20 $(MACRO_TEST_BUILD)/synth/synth.log; echo "pnr: gatesyn failed"; exit 1; }
	@echo "layout of $(MACRO_TEST_NETLIST), log in $(MACRO_TEST_BUILD)/flow/flow.log"
	@cd $(MACRO_TEST_BUILD)/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(MACRO_TEST_DIR)/config.mk) WORK_HOME=$(abspath $(MACRO_TEST_BUILD)/flow) \
	  NETLIST=$(abspath $(MACRO_TEST_NETLIST)) OPENROAD_EXE=$$(command -v laypnr) \
	  NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1 || { tail -n 30 flow.log; echo "pnr: the flow failed"; }
	python3 pnr/report.py --flow $(MACRO_TEST_BUILD)/flow --design $(MACRO_TEST_TOP)

# Equivalence of the routed netlist with the RTL (eqcheck). The checker
# refuses inputs in its working folder and paths through links, so it runs
# in the real folder with its inputs one folder below. The macros are read
# from their Liberty files in the reference too, as in synthesis, because
# the stages of synthesis name them as library cells.
PNR_EQ = $(PNR_BUILD)/eq
PNR_EQ_LIBS = $(SYNTH_LIBS)
PNR_EQ_BUDGET ?= 3000
PNR_EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v

.PHONY: pnr-eq
pnr-eq:
	@test -f $(PNR_EQ_NETLIST) || { echo "pnr-eq: no $(PNR_EQ_NETLIST), run make pnr-layout"; exit 1; }
	@test -d $(PNR_SYNTH)/stages || { echo "pnr-eq: no synthesis stages, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_EQ)
	@mkdir -p $(PNR_EQ)/in
	@gatesyn ref --top $(SYNTH_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) \
	  -F $(PNR_LIST) $(addprefix -G ,$(PNR_PARAMS)) --findings $(PNR_EQ)/in/findings.txt \
	  -o $(PNR_EQ)/in/ref.v > $(PNR_EQ)/ref.log 2>&1 || \
	  { tail -n 20 $(PNR_EQ)/ref.log; echo "pnr-eq: the reference was not written"; exit 1; }
	@cp $(PNR_EQ_NETLIST) $(PNR_EQ)/in/netlist.v
	@cp -r $(PNR_SYNTH)/stages $(PNR_EQ)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - 'in/ref.v'"; \
	  echo "  - 'in/netlist.v'"; \
	  echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	  echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	  libs=""; for lib in $(PNR_EQ_LIBS); do libs="$$libs$${libs:+, }'$$lib'"; done; \
	  echo "liberty_files: [$$libs]"; \
	  echo "mode: replace"; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_EQ)/in/findings.txt; then \
	    echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	  echo "threads: $(PNR_THREADS)"; } > $(PNR_EQ)/job.yaml
	@echo "equivalence of $(PNR_EQ_NETLIST) with the RTL, log in $(PNR_EQ)/eq.log"
	@start=$$(date +%s); \
	cd $$(realpath $(PNR_EQ)) && eqcheck --config job.yaml > eq.log 2>&1; \
	status=$$?; echo "equivalence took $$(( $$(date +%s) - start )) s"; tail -n 5 eq.log; \
	case $$status in \
	  0) echo "pnr-eq: equivalent to the RTL" ;; \
	  1) echo "pnr-eq: NOT equivalent (exit 1)"; exit 1 ;; \
	  *) echo "pnr-eq: no proof (exit $$status)"; exit 1 ;; \
	esac

# Gate-level tests of the synthesized netlist on Poppy, from unknown values,
# with the platform's cell models and without their timing
PNR_GLS = $(PNR_BUILD)/gls
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_TIMEOUT ?= 5400
GLS_RUNS := main reset
GLS_OPTIONS_main := --module test_akt_top_links --module-dir dv/top --module-dir dv/model --seed 2 \
  --testcase main_path --plusarg AKT_MAIN_CYCLES=5000 --plusarg AKT_RING_DEPTH=128 --plusarg AKT_MAX_TRIG=16
GLS_OPTIONS_reset := --module test_akt_gls_reset --module-dir dv/gls --seed 1

.PHONY: gls gls-list $(addprefix gls-,$(GLS_RUNS))

gls: $(addprefix gls-,$(GLS_RUNS))
	@failed=0; for run in $(GLS_RUNS); do \
	  line=$$(tail -n 1 $(PNR_GLS)/$$run/log.txt); echo "gls/$$run: $$line"; \
	  grep -qE ': [1-9][0-9]* passed, 0 failed$$' <<< "$$line" || failed=1; \
	done; exit $$failed

gls-list:
	@test -f $(PNR_NETLIST) || { echo "gls: no netlist, run make pnr-synth"; exit 1; }
	@for model in $(GLS_CELL_MODELS); do [ -f $$model ] || { echo "gls: missing $$model"; exit 1; }; done
	@mkdir -p $(PNR_GLS)
	@{ echo "-nospecify"; echo "$(abspath $(PNR_NETLIST))"; \
	  for model in $(GLS_CELL_MODELS); do echo "-v $$model"; done; \
	  for model in $(abspath $(ELAB_MACRO_MODELS)); do echo "$$model"; done; } > $(PNR_GLS)/netlist.f

$(addprefix gls-,$(GLS_RUNS)): gls-%: gls-list
	@mkdir -p $(PNR_GLS)/$*
	@$(COCOTB_RUN) --top $(SYNTH_TOP) $(GLS_OPTIONS_$*) --build $(PNR_GLS)/$* -f $(PNR_GLS)/netlist.f \
	  --timeout $(GLS_TIMEOUT) --name gls/$* --known $(KNOWN_FAILURES) > $(PNR_GLS)/$*/log.txt 2>&1; \
	  echo "gls/$*: $$(tail -n 1 $(PNR_GLS)/$*/log.txt)"
