# top-level testbench, included by the Makefile
TOPTB_BUILD ?= $(BUILD)/toptb
TOPTB_VECTORS ?= $(TOPTB_BUILD)/vectors
TOPTB_TESTS ?= dv/tb/tests.txt
TOPTB_SOURCES := dv/tb/sources.f
TOPTB_TIMEOUT ?= 1500
TOPTB_ONLY ?=
TOPTB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -j 2 --build-jobs 2 --output-groups 16 -Irtl -Idv/tb

# the C++ of the engines takes minutes, so objects are cached where a cache is installed
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export OBJCACHE

.PHONY: test-top test-top-vectors test-top-build

# model vectors, one file per scenario and the two profile images, made again when the model changes
test-top-vectors:
	@mkdir -p $(TOPTB_BUILD); \
	stamp=$(TOPTB_VECTORS)/profile_swap_isolation_b.txt; \
	if [ -f $$stamp ] && [ -z "$$(find dv/tb/gen_top.py dv/model -name '*.py' -newer $$stamp)" ]; then exit 0; fi; \
	if ! $(PYTHON) dv/tb/gen_top.py --out $(TOPTB_VECTORS) --seed 1 >$(TOPTB_BUILD)/vectors.log 2>&1 </dev/null; then \
	  echo "  FAIL  top-level vectors (see $(TOPTB_BUILD)/vectors.log)"; tail -n 5 $(TOPTB_BUILD)/vectors.log; exit 1; \
	fi

# one binary per engine count named in the test list
test-top-build:
	@mkdir -p $(TOPTB_BUILD); \
	for engines in $$(awk '!/^#/ && NF {print $$3}' $(TOPTB_TESTS) | sort -u); do \
	  log=$(TOPTB_BUILD)/build_e$$engines.log; \
	  if ! $(VERILATOR) $(TOPTB_VFLAGS) --top-module tb_top -GENGINES=$$engines -Mdir $(TOPTB_BUILD)/e$$engines \
	      $(WAIVERS) -f $(RTL_LIST) -f $(TOPTB_SOURCES) >$$log 2>&1; then \
	    echo "  FAIL  top-level build with $$engines engines (see $$log)"; grep -m 10 '^%Error' $$log; exit 1; \
	  fi; \
	done

# every line of the test list: name, seed, engines, then plusargs
test-top:
	@mkdir -p $(TOPTB_BUILD); \
	result=$(TOPTB_BUILD)/result.txt; : >$$result; \
	status=0; $(MAKE) --no-print-directory test-top-vectors || status=1; \
	[ $$status -eq 0 ] && { $(MAKE) --no-print-directory test-top-build || status=1; }; \
	if [ $$status -ne 0 ]; then echo "top - fail (vectors or build)" >>$$result; fi; \
	while read -r name seed engines args; do \
	  case "$$name" in ''|'#'*) continue;; esac; \
	  if [ -n "$(TOPTB_ONLY)" ] && ! echo " $(TOPTB_ONLY) " | grep -q " $$name "; then continue; fi; \
	  [ $$status -ne 0 ] && { echo "top_$$name $$seed fail (not built)" >>$$result; continue; }; \
	  log=$(TOPTB_BUILD)/$$name.seed$$seed.log; \
	  start=$$(date +%s); rc=0; \
	  timeout --kill-after=10 $(TOPTB_TIMEOUT) $(TOPTB_BUILD)/e$$engines/Vtb_top +test=$$name +seed=$$seed \
	    +verilator+seed+$$seed +vectors=$(TOPTB_VECTORS) $$args </dev/null >$$log 2>&1 || rc=$$?; \
	  took="$$(( $$(date +%s) - start )) s"; \
	  if [ $$rc -eq 0 ] && [ "$$(grep -cx "PASS tb_top $$name" $$log)" -eq 1 ]; then \
	    echo "top_$$name $$seed pass ($$took)" >>$$result; echo "  PASS  top $$name seed $$seed ($$took)"; \
	  elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	    echo "top_$$name $$seed fail (wall-clock limit, see $$log)" >>$$result; echo "  FAIL  top $$name seed $$seed (wall-clock limit)"; \
	  else \
	    echo "top_$$name $$seed fail (exit $$rc, see $$log)" >>$$result; echo "  FAIL  top $$name seed $$seed (exit $$rc)"; \
	    grep -m 3 -E '%(Error|Fatal)|[Ff]atal' $$log | sed 's/^/        /'; \
	  fi; \
	done <$(TOPTB_TESTS); \
	$(PYTHON) scripts/test_summary.py $(KNOWN_FAILURES) $$result
