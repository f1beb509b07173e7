GATESYN ?= gatesyn
LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
POPPY ?= poppy
export GATESYN EQCHECK

# programs that make ci needs beside the open tools
CI_TOOLS += $(GATESYN)

# elaboration under the chip rules; the clock gate wrapper's library cell is declared by its
# ports in elab_cells.v and kept as a black box
ELAB_BLACKBOXES ?= ICGx1_ASAP7_75t_R
ELAB_CELLS ?= tools/elab_cells.v
# reads that can pass the end of an array pass one site at a time, each with its reason
ELAB_ALLOW ?=
ELAB_WAIVERS ?= tools/elab_waivers.txt
# gatesyn shows 20 warnings of one code; a second run with the RAM wrappers as black boxes shows the rest
ELAB_REVEAL ?= fbp_ram_1r1w fbp_ram_1rw
# the RAM macros' simulation models stand in for their cells and are not judged
ELAB_OURS ?= $(shell grep -v '^-' $(MACRO_MODELS)) $(ELAB_CELLS)
elab_run = tools/elab --top $(1) --files $(2) --out $(3) \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) $(addprefix --ours ,$(ELAB_OURS)) --allow '$(ELAB_ALLOW)' \
  --waivers $(ELAB_WAIVERS) $(addprefix --reveal ,$(ELAB_REVEAL))

# synthesis at the slow corner
SYNTH_MACROS ?= $(basename $(notdir $(shell grep '/fake' $(MACRO_MODELS))))
export SYNTH_MACROS
# the engines' walker and message-passing cores are alike, so each is built once and
# kept; the flattened top ran out of memory
SYNTH_KEEP ?= $(if $(filter fbp_top,$(SYNTH_TOP)),fbp_bp_engine fbp_graph_walker)
export SYNTH_KEEP
synth_run = tools/synth $(1) $(2) $(3) $(4)

# netlist against RTL
equiv_run = tools/eqcheck $(1) $(2) $(3) $(4) $(5)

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

# timing of the synthesized netlist as written, at the slow corner
SYNTH_PATHS ?= 40
synth_report_run = tools/synth_report $(1) $(2) $(3) $(4)

# the worst path to each endpoint group of syn/<top>.paths in the netlist of make synth, as written
.PHONY: synth-paths
synth-paths:
	@if [ ! -f $(NETLIST) ]; then echo "synth-paths: $(NETLIST) is missing; run make synth first"; exit 1; fi
	@if [ ! -f $(UNIT_PATHS) ]; then echo "synth-paths: $(UNIT_PATHS) is missing"; exit 1; fi
	@TMPDIR=/tmp $(GATESYN) tools/unit_paths.tcl $(SYNTH_TOP) $(NETLIST) $(SDC) $(UNIT_PATHS) \
	  </dev/null >$(SYNTH_DIR)/paths.txt 2>&1 || { echo "synth-paths: path report failed, see $(SYNTH_DIR)/paths.txt"; exit 1; }; \
	awk '/^== to /{group=$$3} /^Endpoint /{printf "  %-44s %s\n", group, $$NF; group=""}' $(SYNTH_DIR)/paths.txt

# gate-level runs of the synthesized netlist under the simulator, from unknown state
# a wrapper build fbp_top_<name> takes the sizes and vectors of configuration <name> of the testbench
GATE_BUILD := $(BUILD)/gate
GATE_CELLS ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TEST ?= registers
GATE_CONFIG ?= $(if $(filter fbp_top_%,$(SYNTH_TOP)),$(patsubst fbp_top_%,%,$(SYNTH_TOP)),default)
gate_config_words = $(shell awk '$$1 == "$(GATE_CONFIG)" { for (k = 2; k <= NF; k++) print $$k }' $(TOPTB_CONFIGS))
GATE_PARAMS = $(filter -G%,$(gate_config_words))
GATE_VECTOR_OPTIONS = $(filter-out -G%,$(gate_config_words))
GATE_VECTORS = $(if $(GATE_VECTOR_OPTIONS),$(TOPTB_VECTORS)_$(GATE_CONFIG),$(TOPTB_VECTORS))
GATE_DEFINES = $(foreach word,$(GATE_PARAMS),-D FBP_GATE_$(patsubst -G%,%,$(word)))
GATE_POPPY = $(POPPY) sim --threads 2 --cache $(GATE_BUILD)/cache -nospecify --timescale 1ns/1ps --seed 1 -D FBP_TB_NETLIST \
  $(GATE_DEFINES) $(GATE_CELLS) -f $(MACRO_MODELS) $(GATE_BUILD)/netlist.v rtl/fbp_pkg.sv dv/gate/fbp_top.sv

.PHONY: gate-netlist gate-reset gate-top gate-vectors
gate-netlist:
	@if [ ! -f $(NETLIST) ]; then echo "gate: $(NETLIST) is missing; run make synth first"; exit 1; fi
	@if [ "$(GATE_CONFIG)" != default ] && [ -z "$(GATE_PARAMS)" ]; then \
	  echo "gate: no configuration $(GATE_CONFIG) in $(TOPTB_CONFIGS)"; exit 1; fi
	@mkdir -p $(GATE_BUILD)
	@sed 's/^module $(SYNTH_TOP)\b/module fbp_top_netlist/' $(NETLIST) >$(GATE_BUILD)/netlist.v
	@grep -q '^module fbp_top_netlist\b' $(GATE_BUILD)/netlist.v || { echo "gate: no module $(SYNTH_TOP) in $(NETLIST)"; exit 1; }

gate-vectors:
	@TOPTB_BUILD=$(TOPTB_BUILD) PYTHON=$(PYTHON) dv/tb/top.sh vectors $(GATE_VECTORS) $(GATE_VECTOR_OPTIONS); \
	test -f $(GATE_VECTORS)/done

# every control output known from the third reset cycle on, with all state unknown at the start
gate-reset: gate-netlist
	@log=$(GATE_BUILD)/reset_x.log; rc=0; \
	$(GATE_POPPY) dv/gate/tb_reset_x.sv --top tb_reset_x </dev/null >$$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && [ "$$(grep -cx 'PASS tb_reset_x' $$log)" -eq 1 ]; then \
	  echo "  PASS  gate reset from x ($(SYNTH_TOP))"; \
	else \
	  echo "  FAIL  gate reset from x ($(SYNTH_TOP), exit $$rc, see $$log)"; grep -m 5 -i 'unknown\|error' $$log; exit 1; \
	fi

# one top-level test on the netlist; the bound checkers read inner nets of the RTL, so they stay out
gate-top: gate-netlist gate-vectors
	@log=$(GATE_BUILD)/top_$(GATE_TEST).log; rc=0; \
	$(GATE_POPPY) $$(grep -v -E '^-|^dv/(formal|tb/sva)/' dv/tb/sources.f) -Idv/tb --top tb_top $(GATE_PARAMS) +test=$(GATE_TEST) +seed=1 \
	  +vectors=$(GATE_VECTORS) </dev/null >$$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] && [ "$$(grep -cx 'PASS tb_top $(GATE_TEST)' $$log)" -eq 1 ]; then \
	  echo "  PASS  gate top $(GATE_TEST) ($(SYNTH_TOP))"; \
	else \
	  echo "  FAIL  gate top $(GATE_TEST) ($(SYNTH_TOP), exit $$rc, see $$log)"; grep -m 5 -i 'error\|fatal' $$log; exit 1; \
	fi

# one unit with its macros as cells and any other memory above the register limit cut to
# one word, then the worst path to each endpoint group of syn/<top>.paths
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
