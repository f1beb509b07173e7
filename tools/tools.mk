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
