# akeley-tm build flow: lint, tests, elaboration check and protocol models

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build/main
VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CC ?= cc
TEST_TIMEOUT ?= 600
MODEL_TIMEOUT ?= 300
KNOWN_FAILURES ?= dv/known_failures.txt

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

UNITS := ingress cluster queues network bank directory matcher regs monitor
PRESENT_UNITS := $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(unit)/files.f),$(unit)))
BUILDS := 16 8 4

COMMON_SOURCES := -F rtl/akt_common.f -F rtl/macro_models/models.f
unit_sources = $(COMMON_SOURCES) -F rtl/$(1)/files.f -F rtl/$(1)/checkers.f
top_sources = -F rtl/build_$(1).f -F rtl/sim.f

# Modules of a unit (its files.f may also hold interfaces)
unit_files = $(addprefix rtl/$(1)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*-/d' rtl/$(1)/files.f))
unit_modules = $(shell sed -n -e 's/^[[:space:]]*module[[:space:]][[:space:]]*\([A-Za-z0-9_]*\).*/\1/p' \
  $(call unit_files,$(1)))

# Every file that a file list names, through nested -F and -f, must exist.
# The tools skip a missing nested list without a word.
define check_lists
check_list() { \
  local list=$$1 base=$${1%/*} word rest; \
  [ -f "$$list" ] || { echo "missing file list: $$list"; return 1; }; \
  while read -r word rest; do \
    case "$$word" in \
      -F) check_list "$$base/$$rest" || return 1 ;; \
      -f) check_list "$$rest" || return 1 ;; \
      -v) [ -f "$$base/$$rest" ] || { echo "$$list: missing $$base/$$rest"; return 1; } ;; \
      ""|-*|+*) ;; \
      *) [ -f "$$base/$$word" ] || { echo "$$list: missing $$base/$$word"; return 1; } ;; \
    esac; \
  done < <(sed -e 's://.*::' "$$list"); \
}; \
for list in $(1); do check_list $$list || exit 1; done
endef

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --quiet rtl/lint/verilator.vlt
SLANG_LINT := $(SLANG) --quiet -Wextra -Werror -F rtl/lint/slang.f

.PHONY: all lint lint-units lint-top elab elab-units elab-top test model help

all: lint test elab

help:
	@echo "make lint    Verilator and slang on every unit and on the $(BUILDS)-link builds"
	@echo "make test    every test folder with a run list (TEST_DIRS=dv/unit/NAME/ for one)"
	@echo "make elab    synthesis front-end check of every unit and of the 16-link build"
	@echo "make coverage  line, branch and cover-point coverage on Verilator (runs in dv/coverage/runs.txt)"
	@echo "make formal-mutants  equivalence proofs of the surviving mutants"
	@echo "make model   the Murphi protocol models"
	@echo "make synth   synthesis and timing of the full-size build, outside CI (output in build/synth)"
	@echo "make synth-cluster  synthesis and timing of one cluster finder alone, outside CI (output in $(BUILD)/synth-cluster)"
	@echo "make synth-matcher  synthesis and timing of the matcher alone, outside CI (output in $(BUILD)/synth-matcher)"
	@echo "make synth-queues  synthesis and timing of the ingress queues alone, outside CI (output in $(BUILD)/synth-queues)"
	@echo "make synth-monitor  synthesis and timing of one pixel monitor alone, outside CI (output in $(BUILD)/synth-monitor)"
	@echo "make pnr     synthesis and layout of the 8-link, 128-crossing build, outside CI (output in $(BUILD)/pnr)"
	@echo "make pnr-eq  equivalence of the routed netlist with the RTL, after make pnr"
	@echo "make pnr-macro-test  layout of four register-file macros in a test block, outside CI (output in $(BUILD)/pnr-macro-test)"
	@echo "make pnr-full-grt  the full-size build through global routing, outside CI (output in $(BUILD)/pnr-full)"
	@echo "make gls     gate-level tests of the synthesized netlist, after make pnr-synth"
	@echo "make test-long  the long runs (lossless and readout measurement, stalls), outside CI"
	@echo "Output goes to $(BUILD) (set BUILD=build/NAME to keep your own)."

# Lint. A unit alone is linted at its default parameters, because the
# interfaces at its ports keep theirs. The builds lint the whole design.
lint: lint-units lint-top
lint-units: $(addprefix lint-unit-,$(PRESENT_UNITS))
lint-top: $(addprefix lint-top-,$(BUILDS))

lint-unit-%:
	@$(call check_lists,rtl/akt_common.f rtl/macro_models/models.f rtl/$*/files.f rtl/$*/checkers.f)
	$(VERILATOR_LINT) rtl/lint/verilator_unit.vlt $(call unit_sources,$*)
	$(SLANG_LINT) --allow-toplevel-iface-ports $(call unit_sources,$*)

lint-top-%:
	@$(call check_lists,rtl/build_$*.f rtl/sim.f)
	$(VERILATOR_LINT) --top-module akt_top $(call top_sources,$*)
	$(SLANG_LINT) --top akt_top $(call top_sources,$*)

# Elaboration check of each unit's roots (modules that no other file of the
# unit names), then of the 16-link build. A module that drives one slice of
# an interface array is checked inside its parent, never alone.
elab: elab-units elab-top
elab-units: $(addprefix elab-unit-,$(PRESENT_UNITS))

elab-unit-%:
	@$(call check_lists,rtl/akt_common.f rtl/$*/files.f)
	@status=0; files="$(call unit_files,$*)"; \
	for top in $(call unit_modules,$*); do \
	  [ $$(grep -l -w -- "$$top" $$files | wc -l) -gt 1 ] && continue; \
	  echo "elab $$top"; \
	  $(call elab_check,$$top,-F rtl/akt_common.f -F rtl/$*/files.f) || status=1; \
	done; exit $$status

elab-top:
	@$(call check_lists,rtl/build_16.f)
	$(call elab_check,akt_top,-F rtl/build_16.f)

# Tests. A test folder holds sim.f (its sources, relative to sim.f) and
# runs.txt, one run a line: name, top, cocotb module, then runner options
# (paths relative to the repository). dv/top/ must have one.
TEST_DIRS ?= $(sort $(dir $(wildcard dv/unit/*/runs.txt))) dv/top/
test_folder = $(notdir $(patsubst %/,%,$(1)))
test_lines = $(shell sed -e 's/\#.*//' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$$//' -e '/^$$/d' \
  -e 's/[[:space:]][[:space:]]*/|/g' $(1)runs.txt)
line_word = $(word $(2),$(subst |, ,$(1)))
line_rest = $(wordlist 4,999,$(subst |, ,$(1)))

TEST_RUNS :=

define test_run
TEST_RUNS += $(1)/$(call line_word,$(3),1)
.PHONY: run/$(1)/$(call line_word,$(3),1)
run/$(1)/$(call line_word,$(3),1):
	@mkdir -p $(BUILD)/test/$(1)/$(call line_word,$(3),1)
	@rm -f $(BUILD)/test/$(1)/$(call line_word,$(3),1)/{log,rc}.txt
	@{ ( $$(call check_lists,$(2)sim.f) ) && \
	  $(COCOTB_RUN) --top $(call line_word,$(3),2) --module $(call line_word,$(3),3) \
	  --module-dir $(2) --build $(BUILD)/test/$(1)/$(call line_word,$(3),1) -f $(2)sim.f \
	  --timeout $(TEST_TIMEOUT) --name $(1)/$(call line_word,$(3),1) --known $(KNOWN_FAILURES) \
	  $(call line_rest,$(3)); } \
	  > $(BUILD)/test/$(1)/$(call line_word,$(3),1)/log.txt 2>&1; \
	  echo $$$$? > $(BUILD)/test/$(1)/$(call line_word,$(3),1)/rc.txt
	@echo "$(1)/$(call line_word,$(3),1): $$$$(tail -n 1 $(BUILD)/test/$(1)/$(call line_word,$(3),1)/log.txt)"
endef

define missing_runs
TEST_RUNS += $(1)/runs
.PHONY: run/$(1)/runs
run/$(1)/runs:
	@mkdir -p $(BUILD)/test/$(1)/runs
	@echo "$(2)runs.txt: missing" | tee $(BUILD)/test/$(1)/runs/log.txt
	@echo "$(1): 0 passed, 1 failed" >> $(BUILD)/test/$(1)/runs/log.txt
	@echo 1 > $(BUILD)/test/$(1)/runs/rc.txt
endef

$(foreach dir,$(addsuffix /,$(patsubst %/,%,$(TEST_DIRS))),$(if $(wildcard $(dir)runs.txt),\
  $(foreach line,$(call test_lines,$(dir)),$(eval $(call test_run,$(call test_folder,$(dir)),$(dir),$(line)))),\
  $(eval $(call missing_runs,$(call test_folder,$(dir)),$(dir)))))

# The reference model's own checks, written against hand-worked cases
TEST_RUNS += model/pytest
.PHONY: run/model/pytest
run/model/pytest:
	@mkdir -p $(BUILD)/test/model/pytest
	@python3 -m pytest -q -p no:cacheprovider dv/model > $(BUILD)/test/model/pytest/pytest.txt 2>&1; \
	  echo $$? > $(BUILD)/test/model/pytest/rc.txt; \
	  p=$$(grep -oE '[0-9]+ passed' $(BUILD)/test/model/pytest/pytest.txt | tail -n 1 | cut -d' ' -f1); \
	  f=$$(grep -oE '[0-9]+ (failed|error)' $(BUILD)/test/model/pytest/pytest.txt | awk '{n += $$1} END {print n + 0}'); \
	  { cat $(BUILD)/test/model/pytest/pytest.txt; echo "model: $${p:-0} passed, $${f:-0} failed"; } \
	  > $(BUILD)/test/model/pytest/log.txt
	@echo "model/pytest: $$(tail -n 1 $(BUILD)/test/model/pytest/log.txt)"

# Long runs, outside CI
LONG_TEST_DIRS := dv/top/long/ dv/unit/bank/long/ dv/unit/monitor/long/
.PHONY: test-long
test-long:
	$(MAKE) test TEST_DIRS="$(LONG_TEST_DIRS)" TEST_TIMEOUT=3600 BUILD=$(BUILD)/long

test: $(addprefix run/,$(TEST_RUNS))
	@mkdir -p $(BUILD)/test
	@passed=0; failed=0; known=0; \
	for run in $(TEST_RUNS); do \
	  k=$$(sed -n -E 's/^[^ ]+: ([0-9]+) known failures$$/\1/p' $(BUILD)/test/$$run/log.txt 2>/dev/null | tail -n 1); \
	  known=$$((known + $${k:-0})); \
	  line=$$(grep -E '^[^ ]+: [0-9]+ passed, [0-9]+ failed$$' $(BUILD)/test/$$run/log.txt 2>/dev/null | tail -n 1); \
	  rc=$$(cat $(BUILD)/test/$$run/rc.txt 2>/dev/null || echo 1); \
	  if [ -z "$$line" ]; then p=0; f=1; \
	  else p=$$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<< "$$line"); f=$$(sed -E 's/.* ([0-9]+) failed$$/\1/' <<< "$$line"); fi; \
	  if [ "$$rc" != 0 ] && [ "$$f" = 0 ]; then f=1; fi; \
	  echo "$$run: $$p passed, $$f failed"; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	if [ $$known -gt 0 ]; then echo "$$known known failures, listed in $(KNOWN_FAILURES)"; fi; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test/summary.txt; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Line and branch coverage of the runs in dv/coverage/runs.txt on Verilator,
# with one model per parameter set, and the cover points of the bound cover
# modules. A failed run adds its coverage points but none of its hits. The
# floors are percent of the shipped RTL (rtl/akt.f), after the exclusions
# file, and every cover point must be hit.
COVERAGE_LIST := dv/coverage/runs.txt
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_OPT ?= -O1
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_MODEL_JOBS ?= $(COVERAGE_JOBS)
COVERAGE_LINE_MIN ?= 90
COVERAGE_BRANCH_MIN ?= 90
COVERAGE_EXCLUDE := dv/coverage/exclusions.txt
COVERAGE_PLAN := doc/test_plan.rst
COVERAGE_RUN := python3 dv/coverage/run_verilator.py
COVERAGE_RUNS :=

# One line of the list: name, test folder, top, cocotb module, then runner
# options. A run is known to the known-failure list by its test folder and
# name, as in make test.
define coverage_run
COVERAGE_RUNS += $(call line_word,$(1),1)
.PHONY: coverage-run/$(call line_word,$(1),1)
coverage-run/$(call line_word,$(1),1):
	@mkdir -p $(COVERAGE_BUILD)/runs/$(call line_word,$(1),1)
	@rm -f $(COVERAGE_BUILD)/runs/$(call line_word,$(1),1)/{log,rc}.txt
	@{ ( $$(call check_lists,$(call line_word,$(1),2)/sim.f) ) && \
	  $(COVERAGE_RUN) --top $(call line_word,$(1),3) --module $(call line_word,$(1),4) \
	  --module-dir $(call line_word,$(1),2) --build $(COVERAGE_BUILD)/runs/$(call line_word,$(1),1) \
	  -f $(call line_word,$(1),2)/sim.f --models $(COVERAGE_BUILD)/models --config dv/coverage/verilator.vlt \
	  --opt=$(COVERAGE_OPT) --jobs $(COVERAGE_MODEL_JOBS) --timeout $(TEST_TIMEOUT) \
	  --name $(notdir $(call line_word,$(1),2))/$(call line_word,$(1),1) --known $(KNOWN_FAILURES) \
	  $(wordlist 5,999,$(subst |, ,$(1))); } \
	  > $(COVERAGE_BUILD)/runs/$(call line_word,$(1),1)/log.txt 2>&1; \
	  echo $$$$? > $(COVERAGE_BUILD)/runs/$(call line_word,$(1),1)/rc.txt
	@echo "coverage/$(call line_word,$(1),1): $$$$(tail -n 1 $(COVERAGE_BUILD)/runs/$(call line_word,$(1),1)/log.txt)"
endef

$(foreach line,$(call test_lines,$(dir $(COVERAGE_LIST))),$(eval $(call coverage_run,$(line))))

# The runs go side by side, COVERAGE_JOBS at a time, each compiling its
# model on one job. A model compile is the longest step, and the runs and
# the model builder are single-threaded, so this keeps the cores busier than
# one run at a time with a parallel compile.
.PHONY: coverage
coverage:
	@$(MAKE) --no-print-directory -j$(COVERAGE_JOBS) COVERAGE_MODEL_JOBS=1 \
	  $(addprefix coverage-run/,$(COVERAGE_RUNS))
	python3 dv/coverage/coverage_report.py --out $(COVERAGE_BUILD) --rtl rtl/akt.f \
	  $(addprefix --run $(COVERAGE_BUILD)/runs/,$(COVERAGE_RUNS)) \
	  --exclude $(COVERAGE_EXCLUDE) --plan $(COVERAGE_PLAN) \
	  $(if $(COVERAGE_LINE_MIN),--min-line $(COVERAGE_LINE_MIN)) \
	  $(if $(COVERAGE_BRANCH_MIN),--min-branch $(COVERAGE_BRANCH_MIN))

# Protocol models, outside CI
MODELS := $(wildcard model/*.m)

model: $(addprefix murphi-,$(basename $(notdir $(MODELS))))
	@test -n "$(MODELS)" || { echo "model: no Murphi model in model/"; exit 1; }

murphi-%: model/%.m
	@mkdir -p $(BUILD)/model
	$(RUMUR) --output $(BUILD)/model/$*.c $<
	$(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@status=0; timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || status=$$?; \
	tail -n 12 $(BUILD)/model/$*.log; \
	if [ $$status = 124 ]; then echo "model $*: cut off after $(MODEL_TIMEOUT) s"; fi; \
	exit $$status

# Formal proofs, each a task of the SymbiYosys file formal/NAME/NAME.sby.
# The network proof runs in steps, each assuming the ones before it. The bank
# and queue proofs run on a package cut down to 4 cells and a 4-word queue.
# The directory proof runs on narrow crossings, and its pins task holds for
# any lag of g behind NOW. The trigger proof takes any command stream and any
# inputs. The cluster proof runs one finder with two open clusters and a size
# limit of three pixels. The monitor proof takes the mask table with the
# candidates, and the map, each alone.
# Each queue task proves one group of properties from all of them holding a
# cycle before. Each reach task shows that the proof's assumptions still
# allow the cases that matter. The long directory pins task and the long
# queue tasks come first, so that two jobs share the work evenly.
FORMAL_NETWORK_TASKS := lemmas waits bound intact
FORMAL_BANK_TASKS := cells reach
FORMAL_FRAGMENT_TASKS := order reach
FORMAL_QUEUE_TASKS := window banks behind sent sums reach
FORMAL_DIRECTORY_TASKS := writes pins order progress reach
FORMAL_SECDED_TASKS := codes
FORMAL_TRIGGER_TASKS := framing links16 held reach
FORMAL_CLUSTER_TASKS := conserve order reach
FORMAL_MONITOR_TASKS := conserve unique reach_table reach_map
FORMAL_TASKS := directory-pins $(addprefix queue-,$(FORMAL_QUEUE_TASKS)) \
  $(addprefix directory-,$(filter-out pins,$(FORMAL_DIRECTORY_TASKS))) \
  $(addprefix network-,$(FORMAL_NETWORK_TASKS)) \
  $(addprefix bank-,$(FORMAL_BANK_TASKS)) $(addprefix fragment-,$(FORMAL_FRAGMENT_TASKS)) \
  $(addprefix secded-,$(FORMAL_SECDED_TASKS)) $(addprefix trigger-,$(FORMAL_TRIGGER_TASKS)) \
  $(addprefix cluster-,$(FORMAL_CLUSTER_TASKS)) $(addprefix monitor-,$(FORMAL_MONITOR_TASKS))

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_TASKS))

formal_name = $(word 1,$(subst -, ,$(1)))
formal_task = $(word 2,$(subst -, ,$(1)))

formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$(subst -,_,$*)
	@cd formal/$(call formal_name,$*) && \
	  TMPDIR=/tmp sby -f $(call formal_name,$*).sby -d $(abspath $(BUILD))/formal/$(subst -,_,$*) \
	  $(call formal_task,$*) > $(abspath $(BUILD))/formal/$(subst -,_,$*).log 2>&1; \
	status=$$(cat $(abspath $(BUILD))/formal/$(subst -,_,$*)/status 2>/dev/null); \
	echo "formal $(call formal_name,$*) $(call formal_task,$*): $${status:-no status}"; \
	case "$$status" in PASS*) ;; *) exit 1 ;; esac

# Equivalence proofs of the surviving mutants at the 4, 8 and 16-link builds
.PHONY: formal-mutants
formal-mutants:
	python3 formal/mutants/prove.py --build $(BUILD)/formal/mutants

# Mutants: each row of the table applied to a copy of the project and run
# against its test. A survivor fails unless it is waived with a reason.
.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(shell nproc)
