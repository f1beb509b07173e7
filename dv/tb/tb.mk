# top-level testbench, included by the Makefile
# an instrumented build has a folder of its own and one coverage file per run
TOPTB_COVERAGE ?= 0
TOPTB_COVERAGE_BUILD ?= $(BUILD)/toptb-coverage
ifeq ($(TOPTB_COVERAGE),1)
  TOPTB_BUILD := $(TOPTB_COVERAGE_BUILD)
else
  TOPTB_BUILD ?= $(BUILD)/toptb
endif
TOPTB_VECTORS ?= $(BUILD)/toptb/vectors
TOPTB_TESTS ?= dv/tb/tests.txt
TOPTB_CONFIGS ?= dv/tb/configs.txt
TOPTB_TIMEOUT ?= 1500
TOPTB_JOBS ?= $(or $(JOBS),$(shell nproc 2>/dev/null || echo 2))
TOPTB_BUILD_JOBS ?= 2
TOPTB_ONLY ?=
TOPTB_CONFIG ?=

# The generated models are large, so the C++ is compiled at -O1 rather than the default -Os.
# GCC's value numbering spends about half of an -O1 compile walking aliases in the large evaluation
# functions, so its queries are capped at 100 an access. The README of this folder gives the times.
TOPTB_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OPT=--param=sccvn-max-alias-queries-per-access=100
TOPTB_VFLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl -Idv/tb --output-groups 16

# builds that start first with more compile jobs, the first of them with the most, and those that
# carry coverage counters
TOPTB_FIRST ?= default e1
TOPTB_FIRST_JOBS ?= 3
TOPTB_CHAIN_JOBS ?= 6
TOPTB_COVERAGE_CONFIGS ?= default e1

# tests that ran longest in the last full run start first, the longest first
TOPTB_LONGEST ?= profile_swap_isolation noisy_swap_isolation worst_case_one_engine ingress_events \
  noisy_patch_isolation early_finish_isolation reset_midtraffic four_engines_full_load profile_load \
  one_patch code_swap color_mix

.PHONY: test-top test-top-vectors

# vectors of the default build alone
test-top-vectors:
	@TOPTB_BUILD=$(TOPTB_BUILD) PYTHON=$(PYTHON) dv/tb/top.sh vectors $(TOPTB_VECTORS); \
	test -f $(TOPTB_VECTORS)/done

# one rule per configuration build, vector folder and run, so that make runs them in parallel
define TOPTB_RULES_AWK
NR == FNR {
  if ($$0 ~ /^#/ || NF == 0) next
  name = $$1; gflags[name] = ""; options[name] = ""
  for (k = 2; k <= NF; k++) {
    if ($$k ~ /^-G/) gflags[name] = gflags[name] " " $$k
    else options[name] = options[name] " " $$k
  }
  folder[name] = options[name] == "" ? vectors : vectors "_" name
  seen[++configs_seen] = name
  next
}
$$0 ~ /^#/ || NF == 0 { next }
only != "" && index(" " only " ", " " $$1 " ") == 0 { next }
configs != "" && index(" " configs " ", " " $$3 " ") == 0 { next }
{
  target = "run." $$3 "." $$1 "." $$2
  plusargs = ""
  for (k = 4; k <= NF; k++) plusargs = plusargs " " $$k
  runs = runs " " target
  rank = split(longest, names, " ") + 1
  for (k = 1; k < rank; k++) if (names[k] == $$1) rank = k
  ranked[rank] = ranked[rank] " " target
  if (!($$3 in gflags)) {
    printf "%s:\n\t@mkdir -p %s/results; echo \"top_%s_%s %s fail (no configuration %s in %s)\" >%s/results/%s.%s.%s.txt\n",
      target, out, $$3, $$1, $$2, $$3, FILENAME, out, $$3, $$1, $$2
    next
  }
  printf "%s: build.%s vectors.%s\n\t@dv/tb/top.sh run %s %s %s %s%s\n",
    target, $$3, $$3, $$3, $$1, $$2, folder[$$3], plusargs
  used[$$3] = 1
}
END {
  for (k = 1; k <= split(first, names, " "); k++) if (names[k] in used) order = order " " names[k]
  for (k = 1; k <= configs_seen; k++) if (seen[k] in used && index(order " ", " " seen[k] " ") == 0) order = order " " seen[k]
  for (k = 1; k <= split(order, names, " "); k++) starts = starts " build." names[k] " vectors." names[k]
  for (k = 1; k <= split(longest, names, " ") + 1; k++) starts = starts ranked[k]
  for (name in used) {
    printf "build.%s:\n\t@dv/tb/top.sh build %s%s\n", name, name, gflags[name]
    printf "vectors.%s: vectors_folder.%s\n", name, folder[name]
    folders[folder[name]] = options[name]
  }
  for (dir in folders) printf "vectors_folder.%s:\n\t@dv/tb/top.sh vectors %s%s\n", dir, dir, folders[dir]
  printf "all:%s\n.PHONY: all%s\n", starts, runs
}
endef
export TOPTB_RULES_AWK

test-top:
	@mkdir -p $(TOPTB_BUILD); rm -rf $(TOPTB_BUILD)/results; \
	start=$$(date +%s); \
	awk -v out=$(TOPTB_BUILD) -v vectors=$(TOPTB_VECTORS) -v only="$(TOPTB_ONLY)" -v configs="$(TOPTB_CONFIG)" \
	  -v first="$(TOPTB_FIRST)" -v longest="$(TOPTB_LONGEST)" \
	  "$$TOPTB_RULES_AWK" $(TOPTB_CONFIGS) $(TOPTB_TESTS) >$(TOPTB_BUILD)/runs.mk; \
	rules=$$(sed -n 's/^\.PHONY: all\(.*\)/\1/p' $(TOPTB_BUILD)/runs.mk | wc -w); \
	echo "top-level: $$rules runs, $(if $(findstring jobserver,$(MAKEFLAGS)),in the job slots of the make above,$(TOPTB_JOBS) jobs)$(if $(filter 1,$(TOPTB_COVERAGE)), with coverage in $(TOPTB_COVERAGE_CONFIGS))"; \
	TOPTB_BUILD=$(TOPTB_BUILD) TOPTB_TIMEOUT=$(TOPTB_TIMEOUT) TOPTB_COVERAGE=$(TOPTB_COVERAGE) \
	TOPTB_COVERAGE_CONFIGS="$(TOPTB_COVERAGE_CONFIGS)" TOPTB_FIRST="$(TOPTB_FIRST)" \
	TOPTB_FIRST_JOBS=$(TOPTB_FIRST_JOBS) TOPTB_CHAIN_JOBS=$(TOPTB_CHAIN_JOBS) TOPTB_BUILD_JOBS=$(TOPTB_BUILD_JOBS) \
	TOPTB_VFLAGS='$(TOPTB_VFLAGS) $(foreach flag,$(TOPTB_OPT),-MAKEFLAGS $(flag))' WAIVERS='$(WAIVERS)' RTL_LIST=$(RTL_LIST) \
	VERILATOR=$(VERILATOR) PYTHON=$(PYTHON) \
	  $(MAKE) --no-print-directory -k $(call JOIN_JOBS,$(TOPTB_JOBS)) -f $(TOPTB_BUILD)/runs.mk all || true; \
	result=$(TOPTB_BUILD)/result.txt; \
	cat $(TOPTB_BUILD)/results/*.txt >$$result 2>/dev/null || : >$$result; \
	if [ "$$rules" -eq 0 ] || [ "$$(wc -l <$$result)" -ne "$$rules" ]; then \
	  echo "top - fail ($$rules runs listed, $$(wc -l <$$result) results)" >>$$result; \
	fi; \
	echo "top-level: $$(( $$(date +%s) - start )) s"; \
	$(PYTHON) scripts/test_summary.py $(KNOWN_FAILURES) $$result
