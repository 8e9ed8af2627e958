# =============================================================================
# tools.mk
# Commands of the simulator, synthesis, router and checker
# =============================================================================

POPPY    ?= poppy
GATESYN  ?= gatesyn
LAYPNR   ?= laypnr
EQCHECK  ?= eqcheck

# Simulator: compile and run one test, stopping at the first $error or failed
# assertion with exit 1
# $(1) file list, $(2) top, $(3) C sources, $(4) seed, $(5) plusargs,
# $(6) parameters of the top as name=value, if any
define sim_run
$(POPPY) sim -f $(1) $(3) --top $(2) $(foreach param,$(6),-G $(param)) --seed $(4) \
  --stop-after-errors 1 $(5)
endef

# Simulator: as sim_run, and how the run ended written to $(7), which
# tools/sim_end.sh reads
# $(1) to $(6) as sim_run, $(7) status file
define sim_run_ended
$(call sim_run,$(1),$(2),$(3),$(4),$(5),$(6)) --status $(7) --status-ended
endef

# Simulator: one top-level test, stopping at the first error, and from a
# random two-state start of the block for the random_init and
# idle_random_init tests
# $(1) file list, $(2) C sources, $(3) seed, $(4) plusargs, $(5) test name
define sim_top_run
$(POPPY) sim -f $(1) --timescale 1ns/1ps $(2) --top tb_top --seed $(3) --stop-after-errors 1 \
  $$( [[ " random_init idle_random_init " == *" $(5) "* ]] && echo --two-state=random:$(3) --two-state-module mtn_mimo ) $(4)
endef

# Simulator: compile only
define sim_lint
$(POPPY) sim --lint-only -f $(1) $(3) --top $(2)
endef

# Simulator from a random two-state start of the DUT
define sim_run_random_init
$(POPPY) sim -f $(1) $(3) --top $(2) --seed $(4) --two-state=random:$(4) --two-state-module mtn_mimo $(5)
endef

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_RULES = --rules chip --no-latches -DSYNTHESIS
ELAB_FLAGS = --top mtn_mimo $(ELAB_RULES)
ELAB_CMD   = $(GATESYN) lint $(ELAB_FLAGS) -f rtl/mtn_mimo.f && \
             $(GATESYN) lint $(ELAB_FLAGS) -DMTN_RAM_MACROS \
               --ours dv/macros/fakeregfile_64x64.sv -f rtl/mtn_mimo.f

# Elaboration check of one unit as the top, at the parameters given
# $(1) top, $(2) parameters as -G options
define elab_unit
$(GATESYN) lint --top $(1) $(ELAB_RULES) $(2) -f rtl/mtn_mimo.f && \
  $(GATESYN) lint --top $(1) $(ELAB_RULES) $(2) -DMTN_RAM_MACROS \
    --ours dv/macros/fakeregfile_64x64.sv -f rtl/mtn_mimo.f
endef

# Full-size synthesis at the slow corner
SYNTH_CMD = $(GATESYN) tools/synth.tcl mtn_mimo $(BUILD)/syn 2>&1 | tee $(BUILD)/syn/mtn_mimo.log

# Every tool the checks use must be present, a missing one fails
.PHONY: tools-check
tools-check:
	@for tool in $(POPPY) $(GATESYN) verilator verilator_coverage slang sby yosys gcc python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(POPPY) --version
	@$(GATESYN) --version

# =============================================================================
# Layout, equivalence and gate-level simulation
# =============================================================================

LAYPNR_PATH = $(shell command -v $(LAYPNR))
PNR_CORES  ?= 4

# Synthesis of one unit with the layout constraints, keeping the stages for
# the equivalence checker
# $(1) unit, $(2) output folder, $(3) parameters (name=value ..)
define synth_unit
SYNTH_THREADS=$(PNR_CORES) SYNTH_SDC=syn/layout.sdc SYNTH_STAGES=$(2)/$(1)/stages SYNTH_PARAMS='$(3)' \
  $(GATESYN) tools/synth.tcl $(1) $(2)
endef

# Router: the layout flow from floorplan to GDS. The netlist and constraints
# are put in place of the flow's own synthesis results, which -o keeps.
# $(1) unit, $(2) netlist, $(3) work folder
define pnr_run
results=$(abspath $(3))/results/asap7/$(1)/base; \
mkdir -p $$results; \
cp $(2) $$results/1_2_yosys.v; \
cp syn/layout.sdc $$results/1_2_yosys.sdc; \
$(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(3)) UNIT=$(1) UNIT_NETLIST=$(abspath $(2)) \
  OPENROAD_EXE=$(LAYPNR_PATH) NUM_CORES=$(PNR_CORES) \
  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish
endef

# Equivalence checker: routed netlist against the RTL at the same parameters
# $(1) unit, $(2) routed netlist, $(3) synthesis stages, $(4) work folder,
# $(5) parameters
define equiv_run
tools/equiv.sh $(1) $(2) $(3) $(4) $(5)
endef

# Simulator: one top-level test on netlists with the kit's cell models, which
# carry no timing here
# $(1) file list, $(2) C sources, $(3) seed, $(4) plusargs
define sim_gls_run
$(POPPY) sim -f $(1) --timescale 1ns/1ps $(2) --top tb_top --seed $(3) --stop-after-errors 1 -nospecify $(4)
endef
