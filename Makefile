SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
RTL_LIST ?= rtl/fbp.f
MACRO_MODELS := dv/macros/sources.f
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
SBY ?= sby
PYTHON ?= python3
CI_TOOLS := $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(SBY) $(PYTHON) g++ make shuf timeout xargs

# runs and builds side by side, one per core unless JOBS is given
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
export JOBS

# A make started by another that runs jobs side by side takes its job slots from that one, so that
# make test runs JOBS builds and runs at once in all, not JOBS in each of its parts.
JOIN_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(1))

# The numeric library starts a thread per core for each matrix product, and the threads spin while
# they wait. The model's products are small, so one thread is enough, and with every core busy the
# spinning more than doubled the CPU time of the vector generation.
# OMP_NUM_THREADS is not set, because nproc reads it and JOBS would drop to 1.
export OPENBLAS_NUM_THREADS ?= 1

# compiler cache for every Verilator build, when installed
ifneq ($(shell command -v ccache),)
  export OBJCACHE := ccache
  export CCACHE_DIR ?= $(CURDIR)/build/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
  export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

include tools/tools.mk
-include dv/tb/tb.mk

# lint and elaboration builds, the shipped top and every configuration wrapper
LINT_TOPS ?= $(shell scripts/rtl_tops.sh $(RTL_LIST) 2>/dev/null)
WRAPPERS := $(sort $(basename $(notdir $(wildcard dv/lint/fbp_top_*.sv))))
ifneq ($(wildcard rtl/fbp_top.sv),)
  BUILDS ?= fbp_top $(WRAPPERS)
else
  BUILDS ?= $(LINT_TOPS)
endif
WAIVERS := $(wildcard rtl/lint/*.vlt)

LISTS := $(BUILD)/lists

# a wrapper build adds its own file to the shipped list
define write_list
mkdir -p $(LISTS); \
cp $(RTL_LIST) $(LISTS)/$(1).f; \
if [ -f dv/lint/$(1).sv ]; then echo dv/lint/$(1).sv >>$(LISTS)/$(1).f; fi
endef

# tests
UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))))
ENGINE_VECTORS := $(BUILD)/test/engine_vectors
ENGINE_MSG_WIDTHS ?= 5 6 7 8
ENGINE_UNIT_WIDTH := 6
ENGINE_LINKED := $(if $(wildcard dv/unit/engine/sources.f),$(filter $(ENGINE_UNIT_WIDTH),$(ENGINE_MSG_WIDTHS)))
ENGINE_ENV = ENGINE_VECTORS=$(ENGINE_VECTORS) ENGINE_UNIT_WIDTH=$(ENGINE_UNIT_WIDTH) WAIVERS='$(WAIVERS)' PYTHON=$(PYTHON)
ENGINE_STEPS = env $(ENGINE_ENV) scripts/engine_vectors.sh

# The model tests run at a lower priority, so that they take only the cores that the builds leave
# idle; they need half a CPU minute. The engine vectors run at the normal priority, because at the
# lower one a width's build waited behind the top-level builds for most of the test step.
FILL_NICE ?= 10
FILL := nice -n $(FILL_NICE)
# a unit seed's wall-clock limit; the engine's seeds took up to 239 s with coverage on a loaded machine
TEST_TIMEOUT ?= 600
KNOWN_FAILURES := dv/known_failures.txt
export TEST_TIMEOUT VERILATOR

# mutants
MUTANT_TABLE := dv/mutants/table.csv
MUTANT_JOINED := dv/mutants/joined.txt
SEED ?=
COUNT ?= 30
KIND ?= both

# synthesis, layout and equivalence
SYNTH_TOP ?= fbp_top
SDC := syn/fbp_top.sdc
PNR_CONFIG ?= pnr/config.mk
PNR_STEPS ?= finish
PNR_CORNERS ?= WC BC
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)
NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP).v
EQ_NETLIST ?= $(BUILD)/pnr/$(SYNTH_TOP)/results/asap7/$(SYNTH_TOP)/base/6_final.v

# coverage, from the test runs of an instrumented build
COVERAGE ?= 0
COVERAGE_REUSE ?= 0
COVERAGE_GOAL ?= 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
TOPTB_COVERAGE_BUILD ?= $(BUILD)/toptb-coverage
export COVERAGE

# hits and misses of the compiler cache during a run, from its counters before and after
CCACHE_DELTA := awk -F '\t' 'NR == FNR { before[$$1] = $$2; next } { after[$$1] = $$2 } \
  END { hits = after["direct_cache_hit"] + after["preprocessed_cache_hit"] - \
  before["direct_cache_hit"] - before["preprocessed_cache_hit"]; \
  printf "ci: compiler cache %d hits, %d misses\n", hits, after["cache_miss"] - before["cache_miss"] }'

# user and system seconds of a CI step or a proof and its children, from the two lines of bash's
# times (a pipe would run times in a subshell of its own, which has no children yet, so it goes to
# a file first)
CPU_SECONDS := awk '{ for (k = 1; k <= NF; k++) { split($$k, part, /[ms]/); total += 60 * part[1] + part[2] } } \
  END { printf "%d\n", total + 0.5 }'

# ci steps in order, with the test runs instrumented for the coverage step
CI_STEPS ?= lint test elab coverage formal mutants
CI_BESIDE ?= lint elab formal
CI_BESIDE_FILL ?=
CI_BESIDE_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
CI_AFTER_UNITS ?= mutants
CI_ARGS_test := COVERAGE=1
CI_ARGS_coverage := COVERAGE_REUSE=1
CI_ARGS_mutants := COVERAGE=1 $(if $(filter test,$(CI_STEPS)),MUTANT_BASELINE=$(BUILD)/test)

# unit runs, one make target per build and per seed
unit_seeds = $(or $(strip $(shell sed 's/\#.*//' dv/unit/$(1)/seeds 2>/dev/null)),1 2 3)
UNIT_RUNS := $(foreach name,$(UNIT_TESTS),$(addprefix unit-run.$(name).,$(call unit_seeds,$(name))))
UNITS_DONE := $(BUILD)/test/units.done
PARALLEL := $(MAKE) --no-print-directory -k -O -j$(JOBS)

.PHONY: help check-tools ci lint elab test test-model formal formal-extra mutants mutants-all \
  mutants-draw mutants-prune synth synth-report pnr pnr-check equiv coverage clean tool-versions test-engine-vectors accuracy accuracy-osd \
  test-parallel test-parallel-top test-parallel-vectors test-parallel-model test-units-done \
  engine-prepare-all engine-link engine-runs

help:
	@echo "make ci          $(CI_STEPS), each timed, then 'ci: N passed, M failed'"
	@echo "make lint        Verilator -Wall and slang on each build: $(BUILDS)"
	@echo "                 (BUILDS=fbp_x lints one unit alone)"
	@echo "make elab        synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test        every dv/unit test, the model tests and the top-level tests"
	@echo "make test-NAME   one dv/unit test"
	@echo "make formal      every dv/formal/*.sby"
	@echo "make formal-extra  every dv/formal/extra/*.sby, 15 minutes at most each, outside CI"
	@echo "make mutants     mutant rows of the units in $(MUTANT_JOINED)"
	@echo "make mutants-draw SEED=N [COUNT=30]   add rows to $(MUTANT_TABLE)"
	@echo "make synth       synthesis of SYNTH_TOP=$(SYNTH_TOP) with $(SDC)"
	@echo "make synth-report  the netlist of make synth timed as written"
	@echo "make gate-reset  netlist from unknown state through reset, control outputs known"
	@echo "make gate-top    one top-level test (GATE_TEST=$(GATE_TEST)) on the netlist"
	@echo "make pnr         layout of the synthesized netlist with $(PNR_CONFIG)"
	@echo "make pnr-check   the last layout on its extracted parasitics: slack per corner, unrouted nets, violators"
	@echo "make equiv       equivalence of the routed netlist and the RTL (EQ_NETLIST=... for another)"
	@echo "make coverage    line and branch coverage of rtl/ and the cover points, from unit and top-level runs"
	@echo "make accuracy    fixed-point against floating-point failure rate of the model"
	@echo "make accuracy-osd  the ordered-statistics pass against floating-point OSD-0, outside CI"
	@echo "JOBS=$(JOBS) builds and runs at once"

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

# Steps named in CI_BESIDE start at once with CI_BESIDE_JOBS jobs each (those also in CI_BESIDE_FILL
# at a lower priority), and those in CI_AFTER_UNITS once the unit tests of the test step are done.
# Lint and the proofs are a few long processes of one thread each. At nice 10 beside the test step
# they made the longest chains of the run (the Verilator lint of fbp_top took 1,891 s for about
# 140 CPU s), so they run at the normal priority. The mutant builds take the same options as the
# unit builds of the test step, so that their unchanged objects come from the compiler cache. The
# output of these steps follows that of the others, and the summary lists every step in CI_STEPS
# order.
CI_ALONGSIDE = $(filter $(CI_BESIDE) $(CI_AFTER_UNITS),$(CI_STEPS))

ci:
	@ci_start=$$(date +%s); rm -rf $(BUILD)/ci; mkdir -p $(BUILD)/ci; rm -f $(UNITS_DONE); \
	head -n 1 /proc/stat >$(BUILD)/ci/cpu.before 2>/dev/null || true; \
	$(if $(OBJCACHE),ccache --print-stats >$(BUILD)/ci/ccache.before 2>/dev/null || true;) \
	run_step() { \
	  local start=$$(date +%s) status=0 args=; \
	  case $$1 in test) args="$(CI_ARGS_test)" ;; coverage) args="$(CI_ARGS_coverage)" ;; \
	    mutants) args="$(CI_ARGS_mutants)" ;; esac; \
	  case " $(CI_BESIDE) " in *" $$1 "*) args="$$args JOBS=$(CI_BESIDE_JOBS)" ;; esac; \
	  ( rc=0; $${2:-} $(MAKE) --no-print-directory $$1 $$args </dev/null || rc=$$?; \
	    times >$(BUILD)/ci/$$1.times; exit $$rc ) || status=$$?; \
	  $(CPU_SECONDS) $(BUILD)/ci/$$1.times >$(BUILD)/ci/$$1.cpu; \
	  echo $$(( $$(date +%s) - start )) >$(BUILD)/ci/$$1.time; echo $$status >$(BUILD)/ci/$$1.status; \
	}; \
	for step in $(filter $(CI_BESIDE),$(CI_STEPS)); do \
	  priority=; case " $(CI_BESIDE_FILL) " in *" $$step "*) priority="$(FILL)" ;; esac; \
	  run_step $$step "$$priority" >$(BUILD)/ci/$$step.log 2>&1 & \
	done; \
	for step in $(filter $(CI_AFTER_UNITS),$(CI_STEPS)); do \
	  ( $(if $(filter test,$(CI_STEPS)),while [ ! -f $(UNITS_DONE) ] && [ ! -f $(BUILD)/ci/test.status ]; do sleep 5; done;) \
	    echo "$$step started $$(( $$(date +%s) - ci_start )) s into the run"; \
	    run_step $$step ) >$(BUILD)/ci/$$step.log 2>&1 & \
	done; \
	for step in $(filter-out $(CI_ALONGSIDE),$(CI_STEPS)); do \
	  echo "== $$step"; run_step $$step; \
	done; \
	wait; \
	for step in $(CI_ALONGSIDE); do \
	  echo "== $$step (beside the other steps)"; cat $(BUILD)/ci/$$step.log; \
	done; \
	passed=0; failed=0; cpu_all=0; \
	for step in $(CI_STEPS); do \
	  took=$$(cat $(BUILD)/ci/$$step.time 2>/dev/null || echo 0); \
	  cpu=$$(cat $(BUILD)/ci/$$step.cpu 2>/dev/null || echo 0); cpu_all=$$((cpu_all + cpu)); \
	  if [ "$$(cat $(BUILD)/ci/$$step.status 2>/dev/null)" = 0 ]; then status=pass; passed=$$((passed + 1)); \
	  else status=fail; failed=$$((failed + 1)); fi; \
	  printf 'ci: %-9s %s in %dm%02ds, %d CPU s (%d.%d cores)%s\n' $$step $$status $$((took / 60)) $$((took % 60)) \
	    $$cpu $$((cpu / (took > 0 ? took : 1))) $$((cpu * 10 / (took > 0 ? took : 1) % 10)) \
	    "$$(echo " $(CI_ALONGSIDE) " | grep -q " $$step " && echo ', beside the other steps')"; \
	done; \
	took=$$(( $$(date +%s) - ci_start )); \
	printf 'ci: %dm%02ds in all with JOBS=%s, %d CPU s (%d.%d of %d cores)%s\n' $$((took / 60)) $$((took % 60)) $(JOBS) \
	  $$cpu_all $$((cpu_all / (took > 0 ? took : 1))) $$((cpu_all * 10 / (took > 0 ? took : 1) % 10)) $$(nproc) \
	  "$$([ -r /proc/stat ] && awk 'NR == FNR { before = $$0; next } { split(before, b); \
	    busy = ($$2 + $$3 + $$4 + $$7 + $$8 + $$9) - (b[2] + b[3] + b[4] + b[7] + b[8] + b[9]); \
	    idle = ($$5 + $$6) - (b[5] + b[6]); \
	    printf ", machine %d%% busy", 100 * busy / (busy + idle + (busy + idle == 0)) }' \
	    $(BUILD)/ci/cpu.before <(head -n 1 /proc/stat) 2>/dev/null)"; \
	$(if $(OBJCACHE),ccache --print-stats 2>/dev/null | $(CCACHE_DELTA) $(BUILD)/ci/ccache.before - || true;) \
	echo "ci: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# one tally line from the result files of a step, a missing file being a failure
define tally
passed=0; failed=0; \
for file in $(2); do \
  if [ "$$(cat $$file 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
  else failed=$$((failed + 1)); [ -f $$file ] || echo "  FAIL  $$(basename $$file .result) (no result)"; fi; \
done; \
echo "$(1): $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

lint:
	@rm -rf $(BUILD)/lint; mkdir -p $(BUILD)/lint; start=$$(date +%s); \
	if scripts/rtl_tops.sh $(RTL_LIST) >/dev/null; then echo pass >$(BUILD)/lint/rtl_tops.result; \
	else echo "  FAIL  $(RTL_LIST) and its modules"; echo fail >$(BUILD)/lint/rtl_tops.result; fi; \
	if [ -z "$(strip $(BUILDS))" ]; then \
	  echo "lint: $(RTL_LIST) lists no fbp_* module"; echo fail >$(BUILD)/lint/builds.result; \
	fi; \
	$(PARALLEL) $(addprefix lint-one.,$(BUILDS)) || true; \
	echo "lint: $$(( $$(date +%s) - start )) s"; \
	$(call tally,lint,$(BUILD)/lint/rtl_tops.result $(if $(strip $(BUILDS)),,$(BUILD)/lint/builds.result) \
	  $(foreach top,$(BUILDS),$(BUILD)/lint/$(top).verilator.result $(BUILD)/lint/$(top).slang.result))

lint-one.%:
	@$(call write_list,$*); \
	log=$(BUILD)/lint/$*.verilator.log; start=$$(date +%s); \
	if $(VERILATOR) --lint-only -Wall --top-module $* $(WAIVERS) -f $(LISTS)/$*.f -f $(MACRO_MODELS) >$$log 2>&1; then \
	  echo "  PASS  verilator $* ($$(( $$(date +%s) - start )) s)"; echo pass >$(BUILD)/lint/$*.verilator.result; \
	else \
	  echo "  FAIL  verilator $* ($$(( $$(date +%s) - start )) s, see $$log)"; echo fail >$(BUILD)/lint/$*.verilator.result; \
	  grep -m 10 '^%' $$log | sed 's/^/        /' || true; \
	fi; \
	log=$(BUILD)/lint/$*.slang.log; start=$$(date +%s); \
	if $(SLANG) --top $* -Werror -f $(LISTS)/$*.f -f $(MACRO_MODELS) >$$log 2>&1; then \
	  echo "  PASS  slang $* ($$(( $$(date +%s) - start )) s)"; echo pass >$(BUILD)/lint/$*.slang.result; \
	else \
	  echo "  FAIL  slang $* ($$(( $$(date +%s) - start )) s, see $$log)"; echo fail >$(BUILD)/lint/$*.slang.result; \
	  grep -m 10 -E 'error|warning' $$log | sed 's/^/        /' || true; \
	fi

elab:
	@rm -rf $(BUILD)/elab; mkdir -p $(BUILD)/elab; start=$$(date +%s); \
	if [ -z "$(strip $(BUILDS))" ]; then \
	  echo "elab: $(RTL_LIST) lists no fbp_* module"; echo fail >$(BUILD)/elab/builds.result; \
	fi; \
	$(PARALLEL) $(addprefix elab-one.,$(BUILDS)) || true; \
	echo "elab: $$(( $$(date +%s) - start )) s"; \
	$(call tally,elab,$(if $(strip $(BUILDS)),,$(BUILD)/elab/builds.result) \
	  $(foreach top,$(BUILDS),$(BUILD)/elab/$(top).result))

elab-one.%:
	@$(call write_list,$*); start=$$(date +%s); \
	if $(call elab_run,$*,$(LISTS)/$*.f,$(BUILD)/elab); then echo pass >$(BUILD)/elab/$*.result; \
	else echo fail >$(BUILD)/elab/$*.result; fi; \
	echo "        took $$(( $$(date +%s) - start )) s"

# unit builds and seeds, the model tests, the engine vectors and the top-level tests side by side
test:
	@rm -rf $(BUILD)/test; mkdir -p $(BUILD)/test; start=$$(date +%s); \
	echo "test: $(words $(UNIT_TESTS)) units, $(words $(UNIT_RUNS)) unit runs, JOBS=$(JOBS), coverage $(COVERAGE)"; \
	$(PARALLEL) test-parallel || true; \
	for name in $(UNIT_TESTS); do TEST_BUILD=$(BUILD)/test scripts/unit_test.sh --collect $$name; done; \
	results="$(foreach name,$(UNIT_TESTS),$(BUILD)/test/$(name)/result.txt)"; \
	if [ -d dv/model ]; then \
	  results="$$results $(BUILD)/test/model/result.txt $(BUILD)/test/engine_vectors/result.txt"; \
	fi; \
	if [ -f dv/tb/tb.mk ]; then \
	  grep -E '^  (PASS|FAIL|DONE)|^        |^top-level' $(BUILD)/test/top.log || true; \
	  results="$$results $(BUILD)/test/top/result.txt"; \
	fi; \
	echo "test: $$(( $$(date +%s) - start )) s"; \
	$(PYTHON) scripts/test_summary.py $(KNOWN_FAILURES) $$results

# the longest jobs first, since make starts prerequisites in the order given
test-parallel: $(if $(wildcard dv/tb/tb.mk),test-parallel-top) \
  $(if $(wildcard dv/model),test-parallel-vectors test-parallel-model) $(UNIT_RUNS) test-units-done

# a stamp once every unit build and seed has passed, for the CI steps that wait for them
test-units-done: $(UNIT_RUNS)
	@touch $(UNITS_DONE)

.SECONDEXPANSION:
unit-build.%:
	@TEST_BUILD=$(BUILD)/test scripts/unit_test.sh --build $*

unit-run.%: unit-build.$$(word 1,$$(subst ., ,$$*))
	@TEST_BUILD=$(BUILD)/test scripts/unit_test.sh --run $(subst ., ,$*)

test-parallel-model:
	@$(FILL) $(MAKE) --no-print-directory test-model

test-parallel-vectors: $(addprefix engine-build.,$(filter-out $(ENGINE_LINKED),$(ENGINE_MSG_WIDTHS))) \
  $(if $(ENGINE_LINKED),engine-link) $(addprefix engine-gen.,$(ENGINE_MSG_WIDTHS))
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory engine-runs || status=1; \
	echo "  engine vectors took $$(( $$(date +%s) - start )) s after their builds"; \
	exit $$status

# the top-level result file is copied so that the summary finds it in one place
test-parallel-top:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory test-top TOPTB_COVERAGE=$(COVERAGE) >$(BUILD)/test/top.log 2>&1 || status=1; \
	mkdir -p $(BUILD)/test/top; \
	if [ "$(COVERAGE)" = 1 ]; then result=$(TOPTB_COVERAGE_BUILD)/result.txt; else result=$(TOPTB_BUILD)/result.txt; fi; \
	if [ -s $$result ]; then cp $$result $(BUILD)/test/top/result.txt; \
	else echo "top - fail (no result, see $(BUILD)/test/top.log)" >$(BUILD)/test/top/result.txt; fi; \
	echo "  top-level tests took $$(( $$(date +%s) - start )) s"; \
	exit $$status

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

# the ordered-statistics pass on the windows of make accuracy, the two codes side by side, outside CI
accuracy-osd:
	@mkdir -p $(BUILD)/accuracy; start=$$(date +%s); status=0; pids=; \
	for code in honeycomb color; do \
	  $(PYTHON) dv/model/osd_accuracy.py --code $$code --experiments 3000 --q 0.01 </dev/null \
	    >$(BUILD)/accuracy/osd_$$code.txt 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(BUILD)/accuracy/osd_honeycomb.txt $(BUILD)/accuracy/osd_color.txt; \
	echo "accuracy-osd took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# The engine testbench against the reference model's job and result packets, one build per message
# width, compiled at -O1 like the top level. Within make test the unit test's build serves for width 6.
test-engine-vectors:
	@rm -rf $(ENGINE_VECTORS); mkdir -p $(ENGINE_VECTORS); \
	$(MAKE) --no-print-directory -j$(JOBS) engine-prepare-all; \
	$(MAKE) --no-print-directory engine-runs

engine-prepare-all: $(addprefix engine-build.,$(ENGINE_MSG_WIDTHS)) $(addprefix engine-gen.,$(ENGINE_MSG_WIDTHS))

engine-build.%:
	@$(ENGINE_STEPS) build $*

engine-link: unit-build.engine
	@env ENGINE_UNIT_BUILD=$(BUILD)/test/engine/obj $(ENGINE_STEPS) build $(ENGINE_UNIT_WIDTH)

engine-gen.%:
	@$(ENGINE_STEPS) vectors $* || true

# every case of every width side by side, each a make job
engine-runs:
	@start=$$(date +%s); mkdir -p $(ENGINE_VECTORS); rm -rf $(ENGINE_VECTORS)/results; \
	for width in $(ENGINE_MSG_WIDTHS); do $(ENGINE_STEPS) cases $$width; done >$(ENGINE_VECTORS)/cases.txt; \
	echo "test engine vectors: $$(wc -l <$(ENGINE_VECTORS)/cases.txt) runs"; \
	awk '{ target = "run." $$1 "." $$2; all = all " " target; \
	  printf "%s:\n\t@scripts/engine_vectors.sh run %s %s\n", target, $$1, $$2 } \
	  END { printf "all:%s\n.PHONY: all%s\n", all, all }' $(ENGINE_VECTORS)/cases.txt >$(ENGINE_VECTORS)/runs.mk; \
	env $(ENGINE_ENV) $(MAKE) --no-print-directory -k $(call JOIN_JOBS,$(JOBS)) -f $(ENGINE_VECTORS)/runs.mk all || true; \
	echo "  engine vector runs took $$(( $$(date +%s) - start )) s"; \
	$(ENGINE_STEPS) collect $(ENGINE_VECTORS)/cases.txt

test-%:
	@mkdir -p $(BUILD)/test; \
	TEST_BUILD=$(BUILD)/test scripts/unit_test.sh $* || true; \
	$(PYTHON) scripts/test_summary.py $(KNOWN_FAILURES) $(BUILD)/test/$*/result.txt

# the longest proofs start first, so that a short one is the last to end
FORMAL_FIRST ?= commit_once window_once_cover sched_wait sched_safety_lemma1 sched_safety_lemma0 sched_safety \
  commit_once_prove eb_channel commit_once_cover
FORMAL_FOUND := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_PROOFS := $(filter $(FORMAL_FOUND),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_FOUND))

formal:
	@rm -rf $(BUILD)/formal; mkdir -p $(BUILD)/formal; start=$$(date +%s); \
	if [ -z "$(FORMAL_PROOFS)" ]; then echo "formal: dv/formal holds no .sby file"; echo fail >$(BUILD)/formal/proofs.result; fi; \
	$(PARALLEL) $(addprefix formal-one.,$(FORMAL_PROOFS)) || true; \
	echo "formal: $$(( $$(date +%s) - start )) s"; \
	$(call tally,formal,$(if $(FORMAL_PROOFS),,$(BUILD)/formal/proofs.result) \
	  $(foreach proof,$(FORMAL_PROOFS),$(BUILD)/formal/$(proof).result))

# longer runs outside CI, one at a time: the reach of the bounded proofs and the unbounded attempts
FORMAL_EXTRA ?= $(basename $(notdir $(wildcard dv/formal/extra/*.sby)))
FORMAL_EXTRA_LIMIT ?= 900

formal-extra:
	@mkdir -p $(BUILD)/formal_extra; status=0; \
	for proof in $(FORMAL_EXTRA); do \
	  log=$(BUILD)/formal_extra/$$proof.log; start=$$(date +%s); rc=0; \
	  timeout $(FORMAL_EXTRA_LIMIT) $(SBY) -f -d $(BUILD)/formal_extra/$$proof dv/formal/extra/$$proof.sby \
	    >$$log 2>&1 </dev/null || rc=$$?; \
	  took="$$(( $$(date +%s) - start )) s"; \
	  if [ $$rc -eq 0 ] && tail -n 3 $$log | grep -q 'DONE (PASS'; then \
	    echo "  PASS  formal-extra $$proof ($$took)"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "  FAIL  formal-extra $$proof (undecided after $(FORMAL_EXTRA_LIMIT) s, see $$log)"; status=1; \
	  else \
	    echo "  FAIL  formal-extra $$proof (exit $$rc, see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status

formal-one.%:
	@mkdir -p $(BUILD)/formal; log=$(BUILD)/formal/$*.log; start=$$(date +%s); \
	status=0; $(SBY) -f -d $(BUILD)/formal/$* dv/formal/$*.sby >$$log 2>&1 </dev/null || status=$$?; \
	times >$(BUILD)/formal/$*.times; \
	cpu=$$($(CPU_SECONDS) $(BUILD)/formal/$*.times); \
	took="$$(( $$(date +%s) - start )) s, $$cpu s CPU"; \
	if [ $$status -eq 0 ] && tail -n 3 $$log | grep -q 'DONE (PASS'; then \
	  echo "  PASS  formal $* ($$took)"; echo pass >$(BUILD)/formal/$*.result; \
	else \
	  echo "  FAIL  formal $* (exit $$status, see $$log)"; echo fail >$(BUILD)/formal/$*.result; \
	  tail -n 5 $$log | sed 's/^/        /'; \
	fi

# rows run side by side where the script takes a job count
MUTANT_JOBS := $(if $(shell grep -s -e '"--jobs"' scripts/mutants.py),--jobs $(JOBS))
# seed results of the unit tests on this tree, which stand for the baseline runs
MUTANT_BASELINE ?=

mutants:
	@start=$$(date +%s); status=0; \
	$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --joined $(MUTANT_JOINED) --build $(BUILD)/mutants \
	  --known $(KNOWN_FAILURES) $(MUTANT_JOBS) $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) || status=$$?; \
	echo "mutants: $$(( $$(date +%s) - start )) s"; \
	exit $$status

mutants-all:
	@$(PYTHON) scripts/mutants.py run --table $(MUTANT_TABLE) --build $(BUILD)/mutants --known $(KNOWN_FAILURES) $(MUTANT_JOBS)

mutants-draw:
	@if [ -z "$(SEED)" ]; then echo "mutants-draw: give SEED=N"; exit 1; fi
	@$(PYTHON) scripts/mutants.py draw --table $(MUTANT_TABLE) --list $(RTL_LIST) --seed $(SEED) --count $(COUNT) --kind $(KIND)

mutants-prune:
	@$(PYTHON) scripts/mutants.py prune --table $(MUTANT_TABLE)

# a build of another size is synthesized from its wrapper in dv/lint
synth:
	@if [ ! -f dv/lint/$(SYNTH_TOP).sv ] && \
	  ! scripts/rtl_tops.sh $(RTL_LIST) 2>/dev/null | grep -x '$(SYNTH_TOP)' >/dev/null; then \
	  echo "synth: $(SYNTH_TOP) is neither a module of $(RTL_LIST) nor a build in dv/lint"; exit 1; fi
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

# per-corner slack on the extracted parasitics, unrouted nets and the flow's reports of an existing layout
pnr-check:
	@DESIGN_NAME=$(SYNTH_TOP) PROJECT_ROOT=$(CURDIR) \
	  $(call pnr_run,$(PNR_CONFIG),$(NETLIST),$(BUILD)/pnr/$(SYNTH_TOP),run RUN_SCRIPT=$(CURDIR)/pnr/corner_slack.tcl) \
	  >$(BUILD)/pnr/$(SYNTH_TOP)/corners.log 2>&1 || { \
	  echo "pnr: the corner report failed, see $(BUILD)/pnr/$(SYNTH_TOP)/corners.log"; exit 1; }
	@$(PYTHON) scripts/pnr_check.py $(BUILD)/pnr/$(SYNTH_TOP) $(SYNTH_TOP) "$(PNR_CORNERS)"

equiv:
	@$(call write_list,$(SYNTH_TOP))
	@$(call equiv_run,$(SYNTH_TOP),$(LISTS)/$(SYNTH_TOP).f,$(EQ_NETLIST),$(SYNTH_DIR)/stages,$(BUILD)/equiv/$(SYNTH_TOP))

coverage:
	@if [ "$(COVERAGE_REUSE)" != 1 ]; then \
	  echo "coverage: instrumented test run (see $(BUILD)/coverage-test.log)"; \
	  $(MAKE) --no-print-directory test COVERAGE=1 >$(BUILD)/coverage-test.log 2>&1 || true; \
	  tail -n 1 $(BUILD)/coverage-test.log; \
	fi; \
	rm -rf $(BUILD)/coverage; mkdir -p $(BUILD)/coverage; status=0; \
	unit=$$(ls $(BUILD)/test/*/coverage_*.dat 2>/dev/null || true); \
	top=$$(ls $(TOPTB_COVERAGE_BUILD)/coverage_*.dat 2>/dev/null || true); \
	if [ -z "$$unit" ]; then echo "coverage: no unit test run wrote coverage data"; status=1; fi; \
	if [ -z "$$top" ]; then echo "coverage: no top-level run wrote coverage data"; status=1; fi; \
	echo "coverage: $$(echo $$unit | wc -w) unit runs and $$(echo $$top | wc -w) top-level runs"; \
	if [ -n "$$unit$$top" ]; then \
	  $(VERILATOR_COVERAGE) --write $(BUILD)/coverage/merged.dat $$unit $$top || status=1; \
	  $(VERILATOR_COVERAGE) --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/merged.dat >/dev/null || status=1; \
	  $(PYTHON) scripts/coverage_summary.py --data $(BUILD)/coverage/merged.dat --prefix rtl/ \
	    --goal $(COVERAGE_GOAL) --list $(RTL_LIST) --exclusions $(COVERAGE_EXCLUSIONS) \
	    --report $(BUILD)/coverage/report.txt --known $(KNOWN_FAILURES) || status=1; \
	fi; \
	exit $$status

clean:
	rm -rf $(addprefix $(BUILD)/,lists lint elab test toptb toptb-coverage formal mutants synth pnr equiv coverage)
