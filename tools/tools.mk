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

# one unit with every memory above the register limit cut to one word, then the worst path
# to each endpoint group of syn/<top>.paths; the figures leave out the macros' access times
UNIT_PATHS = syn/$(SYNTH_TOP).paths
.PHONY: synth-unit
synth-unit:
	@if [ ! -f $(UNIT_PATHS) ]; then echo "synth-unit: $(UNIT_PATHS) is missing"; exit 1; fi
	@$(call write_list,$(SYNTH_TOP))
	@out=$(BUILD)/synth_unit/$(SYNTH_TOP); rm -rf $$out; mkdir -p $$out; \
	TMPDIR=/tmp $(GATESYN) tools/synth_unit.tcl $(SYNTH_TOP) $(LISTS)/$(SYNTH_TOP).f $(SDC) $$out \
	  </dev/null >$$out/synth.log 2>&1 || { echo "synth-unit: synthesis failed, see $$out/synth.log"; exit 1; }; \
	grep '\[FLOW-04[06]\]' $$out/synth.log | sed 's/^/  /'; \
	TMPDIR=/tmp $(GATESYN) tools/unit_paths.tcl $(SYNTH_TOP) $$out/$(SYNTH_TOP).mock.v $(SDC) $(UNIT_PATHS) \
	  </dev/null >$$out/paths.txt 2>&1 || { echo "synth-unit: path report failed, see $$out/paths.txt"; exit 1; }; \
	awk '/^== to /{group=$$3} /^Endpoint /{printf "  %-44s %s\n", group, $$NF; group=""}' $$out/paths.txt
