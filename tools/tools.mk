GATESYN ?= gatesyn
LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
POPPY ?= poppy
export GATESYN EQCHECK

# programs that make ci needs beside the open tools
CI_TOOLS += $(GATESYN)

# elaboration under the chip rules
ELAB_BLACKBOXES ?=
# SV-276 is a read past the end of an array whose size is no power of two; it is
# outside this check (latches, loops, drivers), so it is listed but passes
ELAB_ALLOW ?= SV-276
elab_run = tools/elab --top $(1) --files $(2) --out $(3) \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) --allow '$(ELAB_ALLOW)'

# synthesis at the slow corner
SYNTH_MACROS ?=
export SYNTH_MACROS
synth_run = tools/synth $(1) $(2) $(3) $(4)

# netlist against RTL
eqcheck_run = tools/eqcheck $(1) $(2) $(3) $(4) $(5)

# stock layout flow, with laypnr in the place of openroad
pnr_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(3)) \
  OPENROAD_EXE=$(LAYPNR) SYNTH_NETLIST_FILES=$(abspath $(2)) $(4)

tool-versions:
	@$(GATESYN) --version
	@$(LAYPNR) -version
	@$(POPPY) --version
	@$(EQCHECK) --version

# the top-level testbench under the simulator, outside CI; a run passes on exit 0 and its PASS line
POPPY_TESTS ?= registers profile_load ingress_events reset_midtraffic
.PHONY: test-top-poppy
test-top-poppy: test-top-vectors
	@mkdir -p $(BUILD)/poppy; status=0; \
	for name in $(POPPY_TESTS); do \
	  log=$(BUILD)/poppy/$$name.log; rc=0; \
	  $(POPPY) sim --threads 1 --cache $(BUILD)/poppy/cache -f $(RTL_LIST) -f dv/tb/sources.f -Idv/tb \
	    --top tb_top --timescale 1ns/1ps --seed 1 +test=$$name +seed=1 +vectors=$(TOPTB_VECTORS) \
	    </dev/null >$$log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && [ "$$(grep -cx "PASS tb_top $$name" $$log)" -eq 1 ]; then \
	    echo "  PASS  poppy top $$name"; \
	  else \
	    echo "  FAIL  poppy top $$name (exit $$rc, see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# the top-level testbench with the proofs' properties bound in, under the simulator, outside CI
POPPY_SVA_TESTS ?= one_patch final_flush
.PHONY: test-top-sva-poppy
test-top-sva-poppy: test-top-vectors
	@mkdir -p $(BUILD)/poppy_sva; status=0; \
	for file in $$(grep -E '^dv/(formal|tb/sva)/' dv/tb/sources.f); do \
	  [ -f $$file ] || { echo "  FAIL  poppy sva: $$file is missing"; exit 1; }; \
	done; \
	[ -n "$$(grep -E '^dv/tb/sva/' dv/tb/sources.f)" ] || { echo "  FAIL  poppy sva: dv/tb/sources.f binds no checker"; exit 1; }; \
	for name in $(POPPY_SVA_TESTS); do \
	  log=$(BUILD)/poppy_sva/$$name.log; rc=0; \
	  $(POPPY) sim --threads 1 --cache $(BUILD)/poppy_sva/cache -f $(RTL_LIST) -f dv/tb/sources.f -Idv/tb \
	    --top tb_top --timescale 1ns/1ps --seed 1 +test=$$name +seed=1 +vectors=$(TOPTB_VECTORS) \
	    </dev/null >$$log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && [ "$$(grep -cx "PASS tb_top $$name" $$log)" -eq 1 ]; then \
	    echo "  PASS  poppy sva top $$name"; \
	  else \
	    echo "  FAIL  poppy sva top $$name (exit $$rc, see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
