SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.NOTPARALLEL:

BUILD ?= build
RTL_LIST ?= rtl/fbp.f
MACRO_MODELS := dv/macros/sources.f
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
SBY ?= sby
PYTHON ?= python3
CI_TOOLS := $(VERILATOR) $(SLANG) $(PYTHON) g++ make shuf timeout

# compiler cache for every Verilator build, when installed
ifneq ($(shell command -v ccache),)
  export OBJCACHE := ccache
  export CCACHE_DIR ?= $(CURDIR)/build/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
  export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

include tools/tools.mk
-include dv/tb/tb.mk

# lint and elaboration builds
LINT_TOPS ?= $(shell scripts/rtl_tops.sh $(RTL_LIST) 2>/dev/null)
ifneq ($(wildcard rtl/fbp_top.sv),)
  BUILDS ?= fbp_top fbp_top_e1
else
  BUILDS ?= $(LINT_TOPS)
endif
WAIVERS := $(wildcard rtl/lint/*.vlt)
LISTS := $(BUILD)/lists

# the one-engine build adds its wrapper to the shipped list
define write_list
mkdir -p $(LISTS); \
cp $(RTL_LIST) $(LISTS)/$(1).f; \
if [ "$(1)" = fbp_top_e1 ]; then echo dv/lint/fbp_top_e1.sv >>$(LISTS)/$(1).f; fi
endef

# tests
UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))))
TEST_TIMEOUT ?= 300
KNOWN_FAILURES := dv/known_failures.txt
export TEST_TIMEOUT VERILATOR

# mutants
MUTANT_TABLE := dv/mutants/table.csv
MUTANT_JOINED := dv/mutants/joined.txt
SEED ?=
COUNT ?= 30

# synthesis, layout and equivalence
SYNTH_TOP ?= fbp_top
SDC := syn/fbp_top.sdc
PNR_CONFIG ?= pnr/config.mk
PNR_STEPS ?= finish
PNR_CORNERS ?= WC BC
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)
NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
EQ_NETLIST ?= $(BUILD)/pnr/$(SYNTH_TOP)/results/asap7/$(SYNTH_TOP)/base/6_final.v

COVERAGE_GOAL ?= 90

.PHONY: help check-tools ci lint elab test test-model formal mutants mutants-all \
  mutants-draw mutants-prune synth synth-report pnr pnr-check eqcheck coverage clean tool-versions test-engine-vectors accuracy

help:
	@echo "make ci          lint, test, elab and the mutants of joined units"
	@echo "make lint        Verilator -Wall and slang on each build: $(BUILDS)"
	@echo "                 (BUILDS=fbp_x lints one unit alone)"
	@echo "make elab        synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test        every dv/unit test and the Python model tests"
	@echo "make test-NAME   one dv/unit test"
	@echo "make formal      every dv/formal/*.sby"
	@echo "make mutants     mutant rows of the units in $(MUTANT_JOINED)"
	@echo "make mutants-draw SEED=N [COUNT=30]   add rows to $(MUTANT_TABLE)"
	@echo "make synth       synthesis of SYNTH_TOP=$(SYNTH_TOP) with $(SDC)"
	@echo "make synth-report  the netlist of make synth timed as written"
	@echo "make gate-reset  netlist from unknown state through reset, control outputs known"
	@echo "make gate-top    one top-level test (GATE_TEST=$(GATE_TEST)) on the netlist"
	@echo "make pnr         layout of the synthesized netlist with $(PNR_CONFIG)"
	@echo "make pnr-check   per-corner slack, unrouted nets and reports of the last layout"
	@echo "make eqcheck     routed netlist against the RTL (EQ_NETLIST=... for another)"
	@echo "make coverage    line and branch coverage of the unit tests"
	@echo "make accuracy    fixed-point against floating-point failure rate of the model"

check-tools:
	@status=0; \
	for tool in $(CI_TOOLS); do \
	  if ! command -v $$tool >/dev/null; then echo "missing tool: $$tool"; status=1; fi; \
	done; \
	if command -v $(VERILATOR) >/dev/null; then \
	  version=$$($(VERILATOR) --version | awk '{print $$2}'); \
	  if [ "$${version%%.*}" -lt 5 ]; then echo "Verilator 5 is needed, found $$version"; status=1; fi; \
	fi; \
	exit $$status

ci:
	@passed=0; failed=0; \
	for step in lint test elab mutants; do \
	  echo "== $$step"; \
	  if $(MAKE) --no-print-directory $$step; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "== $$step failed"; fi; \
	done; \
	echo "ci: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

lint:
	@mkdir -p $(BUILD)/lint; \
	passed=0; failed=0; \
	scripts/rtl_tops.sh $(RTL_LIST) >/dev/null || failed=$$((failed + 1)); \
	if [ -z "$(strip $(BUILDS))" ]; then \
	  echo "lint: $(RTL_LIST) lists no fbp_* module"; failed=$$((failed + 1)); \
	fi; \
	for top in $(BUILDS); do \
	  $(call write_list,$$top); \
	  log=$(BUILD)/lint/$$top.verilator.log; \
	  if $(VERILATOR) --lint-only -Wall --top-module $$top $(WAIVERS) -f $(LISTS)/$$top.f -f $(MACRO_MODELS) >$$log 2>&1; then \
	    echo "  PASS  verilator $$top"; passed=$$((passed + 1)); \
	  else \
	    echo "  FAIL  verilator $$top (see $$log)"; failed=$$((failed + 1)); \
	    grep -m 10 '^%' $$log | sed 's/^/        /' || true; \
	  fi; \
	  log=$(BUILD)/lint/$$top.slang.log; \
	  if $(SLANG) --top $$top -Werror -f $(LISTS)/$$top.f -f $(MACRO_MODELS) >$$log 2>&1; then \
	    echo "  PASS  slang $$top"; passed=$$((passed + 1)); \
	  else \
	    echo "  FAIL  slang $$top (see $$log)"; failed=$$((failed + 1)); \
	    grep -m 10 -E 'error|warning' $$log | sed 's/^/        /' || true; \
	  fi; \
	done; \
	echo "lint: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

elab:
	@passed=0; failed=0; \
	if [ -z "$(strip $(BUILDS))" ]; then \
	  echo "elab: $(RTL_LIST) lists no fbp_* module"; failed=$$((failed + 1)); \
	fi; \
	for top in $(BUILDS); do \
	  $(call write_list,$$top); \
	  if $(call elab_run,$$top,$(LISTS)/$$top.f,$(BUILD)/elab); then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "elab: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test:
	@rm -rf $(BUILD)/test; mkdir -p $(BUILD)/test; \
	results=""; \
	for name in $(UNIT_TESTS); do \
	  echo "test $$name"; \
	  TEST_BUILD=$(BUILD)/test scripts/unit_test.sh $$name || true; \
	  results="$$results $(BUILD)/test/$$name/result.txt"; \
	done; \
	if [ -d dv/model ]; then \
	  $(MAKE) --no-print-directory test-model || true; \
	  results="$$results $(BUILD)/test/model/result.txt"; \
	  $(MAKE) --no-print-directory test-engine-vectors || true; \
	  results="$$results $(BUILD)/test/engine_vectors/result.txt"; \
	fi; \
	if [ -f dv/tb/tb.mk ]; then \
	  echo "test top"; \
	  $(MAKE) --no-print-directory test-top >$(BUILD)/test/top.log 2>&1 || true; \
	  grep -E '^  (PASS|FAIL)|^        ' $(BUILD)/test/top.log || true; \
	  results="$$results $(TOPTB_BUILD)/result.txt"; \
	fi; \
	$(PYTHON) scripts/test_summary.py $(KNOWN_FAILURES) $$results

test-model:
	@mkdir -p $(BUILD)/test/model; \
	log=$(BUILD)/test/model/unittest.log; \
	result=$(BUILD)/test/model/result.txt; \
	echo "test model"; \
	status=0; $(PYTHON) -m unittest discover -s dv/model -p 'test_*.py' >$$log 2>&1 </dev/null || status=$$?; \
	ran=$$(sed -n 's/^Ran \([0-9]*\) tests\{0,1\} in .*/\1/p' $$log | tail -n 1); \
	if [ $$status -eq 0 ] && [ "$${ran:-0}" -gt 0 ] && grep -q '^OK' $$log; then \
	  echo "model - pass ($$ran tests)" >$$result; echo "  PASS  model ($$ran tests)"; \
	else \
	  echo "model - fail (exit $$status, $${ran:-no} tests, see $$log)" >$$result; \
	  echo "  FAIL  model (exit $$status, $${ran:-no} tests, see $$log)"; \
	  tail -n 15 $$log | sed 's/^/        /'; exit 1; \
	fi

# logical failure rate of the fixed-point model against floating point, outside CI
accuracy:
	@for code in honeycomb color; do \
	  $(PYTHON) dv/model/gen_vectors.py accuracy --code $$code --experiments 3000 --q 0.01 </dev/null || exit 1; \
	done

# the engine testbench against the reference model's job and result packets, one build per message width
# side by side (the unit test's build serves for width 6 when it exists), compiled at -O1 like the top level
ENGINE_VECTORS := $(BUILD)/test/engine_vectors
ENGINE_MSG_WIDTHS ?= 5 6 7 8
test-engine-vectors:
	@rm -rf $(ENGINE_VECTORS); mkdir -p $(ENGINE_VECTORS); \
	result=$(ENGINE_VECTORS)/result.txt; : >$$result; \
	echo "test engine vectors"; \
	start=$$(date +%s); \
	coverage=; [ "$${COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-user"; \
	pending=; \
	for width in $(ENGINE_MSG_WIDTHS); do \
	  out=$(ENGINE_VECTORS)/m$$width; mkdir -p $$out; \
	  if [ $$width = 6 ] && [ -x $(BUILD)/test/engine/obj/Vtb_engine ]; then \
	    ln -s $(abspath $(BUILD))/test/engine/obj $$out/obj; continue; \
	  fi; \
	  ( begin=$$(date +%s); \
	    if $(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique --timescale 1ns/1ps \
	        -j 2 --build-jobs 2 $${OBJCACHE:+-MAKEFLAGS OBJCACHE=$$OBJCACHE} \
	        -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 $$coverage -GMSG_WIDTH=$$width \
	        -Irtl -Idv/unit/engine --top-module tb_engine -Mdir $$out/obj $(WAIVERS) -f dv/unit/engine/sources.f \
	        >$$out/build.log 2>&1 </dev/null; then \
	      echo "  DONE  engine build m$$width ($$(( $$(date +%s) - begin )) s)"; \
	    else \
	      echo "  FAIL  engine build m$$width (see $$out/build.log)"; \
	      grep -m 5 -E '^%(Error|Warning)' $$out/build.log | sed 's/^/        /'; \
	    fi ) & pending="$$pending $$!"; \
	done; \
	for width in $(ENGINE_MSG_WIDTHS); do \
	  out=$(ENGINE_VECTORS)/m$$width; \
	  for code in honeycomb color; do \
	    ( $(PYTHON) dv/model/gen_vectors.py engine --code $$code --msg-width $$width --out $$out/cases --seed 1 \
	      >$$out/$$code.gen.log 2>&1 </dev/null || touch $$out/vectors.failed ) & pending="$$pending $$!"; \
	  done; \
	done; \
	for job in $$pending; do wait $$job || true; done; \
	echo "  engine builds and vectors took $$(( $$(date +%s) - start )) s"; \
	for width in $(ENGINE_MSG_WIDTHS); do \
	  out=$(ENGINE_VECTORS)/m$$width; binary=$$out/obj/Vtb_engine; \
	  cases=$$(ls -d $$out/cases/*/ 2>/dev/null || true); \
	  if [ -e $$out/vectors.failed ] || [ -z "$$cases" ] || [ ! -x $$binary ]; then \
	    echo "engine_vectors m$$width fail (no vectors or no engine build, see $$out)" >>$$result; \
	    echo "  FAIL  engine vectors m$$width (no vectors or no engine build, see $$out)"; \
	    continue; \
	  fi; \
	  for dir in $$cases; do \
	    name=m$${width}_$$(basename $$dir); log=$$out/$$(basename $$dir).log; rc=0; \
	    timeout --kill-after=10 $(TEST_TIMEOUT) $$binary +test=none +vectors=$$dir +seed=1 \
	      +verilator+seed+1 +verilator+coverage+file+$(ENGINE_VECTORS)/coverage_$$name.dat \
	      </dev/null >$$log 2>&1 || rc=$$?; \
	    if [ $$rc -eq 0 ] && [ "$$(grep -cx 'PASS tb_engine' $$log)" -eq 1 ] && grep -q 'jobs matched' $$log; then \
	      echo "engine_vectors $$name pass" >>$$result; echo "  PASS  engine vectors $$name"; \
	    elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	      echo "engine_vectors $$name fail (wall-clock limit, see $$log)" >>$$result; \
	      echo "  FAIL  engine vectors $$name (wall-clock limit)"; \
	    else \
	      echo "engine_vectors $$name fail (exit $$rc, see $$log)" >>$$result; \
	      echo "  FAIL  engine vectors $$name (exit $$rc)"; grep -m 3 -E '%(Error|Fatal)' $$log | sed 's/^/        /'; \
	    fi; \
	  done; \
	done; \
	echo "  engine vectors took $$(( $$(date +%s) - start )) s"; \
	! grep -q ' fail ' $$result

test-%:
	@mkdir -p $(BUILD)/test; \
	TEST_BUILD=$(BUILD)/test scripts/unit_test.sh $* || true; \
	$(PYTHON) scripts/test_summary.py $(KNOWN_FAILURES) $(BUILD)/test/$*/result.txt

formal:
	@mkdir -p $(BUILD)/formal; \
	passed=0; failed=0; \
	proofs="$(wildcard dv/formal/*.sby)"; \
	if [ -z "$$proofs" ]; then echo "formal: dv/formal holds no .sby file"; failed=1; fi; \
	for proof in $$proofs; do \
	  name=$$(basename $$proof .sby); log=$(BUILD)/formal/$$name.log; \
	  status=0; $(SBY) -f -d $(BUILD)/formal/$$name $$proof >$$log 2>&1 </dev/null || status=$$?; \
	  if [ $$status -eq 0 ] && tail -n 3 $$log | grep -q 'DONE (PASS'; then \
	    echo "  PASS  formal $$name"; passed=$$((passed + 1)); \
	  else \
	    echo "  FAIL  formal $$name (exit $$status, see $$log)"; failed=$$((failed + 1)); \
	    tail -n 5 $$log | sed 's/^/        /'; \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

mutants:
	@$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --joined $(MUTANT_JOINED) --build $(BUILD)/mutants

mutants-all:
	@$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --build $(BUILD)/mutants

mutants-draw:
	@if [ -z "$(SEED)" ]; then echo "mutants-draw: give SEED=N"; exit 1; fi
	@$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --list $(RTL_LIST) --seed $(SEED) --count $(COUNT)

mutants-prune:
	@$(PYTHON) scripts/mutants.py prune --table $(MUTANT_TABLE)

synth:
	@if ! scripts/rtl_tops.sh $(RTL_LIST) 2>/dev/null | grep -x '$(SYNTH_TOP)' >/dev/null; then \
	  echo "synth: $(SYNTH_TOP) is not a module of $(RTL_LIST)"; exit 1; fi
	@$(call write_list,$(SYNTH_TOP))
	@$(call synth_run,$(SYNTH_TOP),$(LISTS)/$(SYNTH_TOP).f,$(SDC),$(SYNTH_DIR))

# an existing netlist timed as written, with no buffers for the layout to add
synth-report:
	@$(call synth_report_run,$(SYNTH_TOP),$(NETLIST),$(SDC),$(SYNTH_DIR))

pnr:
	@if [ ! -f $(NETLIST) ]; then echo "pnr: $(NETLIST) is missing; run make synth first"; exit 1; fi
	@if [ ! -f $(PNR_CONFIG) ]; then echo "pnr: $(PNR_CONFIG) is missing"; exit 1; fi
	@mkdir -p $(BUILD)/pnr/$(SYNTH_TOP)
	@DESIGN_NAME=$(SYNTH_TOP) PROJECT_ROOT=$(CURDIR) \
	  $(call pnr_run,$(PNR_CONFIG),$(NETLIST),$(BUILD)/pnr/$(SYNTH_TOP),$(PNR_STEPS)) \
	  >$(BUILD)/pnr/$(SYNTH_TOP)/flow.log 2>&1 || { \
	  echo "pnr: the flow failed, see $(BUILD)/pnr/$(SYNTH_TOP)/flow.log"; \
	  tail -n 20 $(BUILD)/pnr/$(SYNTH_TOP)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-check

# per-corner slack, unrouted nets and the flow's reports of an existing layout
pnr-check:
	@DESIGN_NAME=$(SYNTH_TOP) PROJECT_ROOT=$(CURDIR) \
	  $(call pnr_run,$(PNR_CONFIG),$(NETLIST),$(BUILD)/pnr/$(SYNTH_TOP),run RUN_SCRIPT=$(CURDIR)/pnr/corner_slack.tcl) \
	  >$(BUILD)/pnr/$(SYNTH_TOP)/corners.log 2>&1 || { \
	  echo "pnr: the corner report failed, see $(BUILD)/pnr/$(SYNTH_TOP)/corners.log"; exit 1; }
	@$(PYTHON) scripts/pnr_check.py $(BUILD)/pnr/$(SYNTH_TOP) $(SYNTH_TOP) "$(PNR_CORNERS)"

eqcheck:
	@$(call write_list,$(SYNTH_TOP))
	@$(call eqcheck_run,$(SYNTH_TOP),$(LISTS)/$(SYNTH_TOP).f,$(EQ_NETLIST),$(SYNTH_DIR)/stages,$(BUILD)/eqcheck/$(SYNTH_TOP))

coverage:
	@rm -rf $(BUILD)/coverage; mkdir -p $(BUILD)/coverage; \
	if [ -z "$(UNIT_TESTS)" ]; then echo "coverage: dv/unit holds no test"; exit 1; fi; \
	for name in $(UNIT_TESTS); do \
	  echo "coverage $$name"; \
	  COVERAGE=1 TEST_BUILD=$(BUILD)/coverage scripts/unit_test.sh $$name || true; \
	done; \
	data=$$(ls $(BUILD)/coverage/*/coverage_*.dat 2>/dev/null || true); \
	if [ -z "$$data" ]; then echo "coverage: no run wrote coverage data"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write-info $(BUILD)/coverage/merged.info $$data; \
	$(VERILATOR_COVERAGE) --annotate $(BUILD)/coverage/annotated $$data >/dev/null; \
	$(PYTHON) scripts/coverage_summary.py $(BUILD)/coverage/merged.info rtl/ $(COVERAGE_GOAL) $(RTL_LIST)

clean:
	rm -rf $(addprefix $(BUILD)/,lists lint elab test toptb formal mutants synth pnr eqcheck coverage)
