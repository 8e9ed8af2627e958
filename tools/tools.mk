# =============================================================================
# tools.mk
# Commands of the simulator, synthesis, router and checker
# =============================================================================

POPPY    ?= poppy
GATESYN  ?= gatesyn
LAYPNR   ?= laypnr
EQCHECK  ?= eqcheck

# Simulator: compile and run one test, exit 1 on $error or a failed assertion
# $(1) file list, $(2) top, $(3) C sources, $(4) seed, $(5) plusargs
define sim_run
$(POPPY) sim -f $(1) $(3) --top $(2) --seed $(4) $(5)
endef

# Simulator from a random two-state start of the DUT
define sim_run_random_init
$(POPPY) sim -f $(1) $(3) --top $(2) --seed $(4) --two-state=random:$(4) --two-state-module mtn_mimo $(5)
endef

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD = $(GATESYN) lint --top mtn_mimo --rules chip --no-latches --ours dv/macros/fakeregfile_128x64.sv --ours dv/macros/fakeregfile_64x64.sv -DSYNTHESIS -f rtl/mtn_mimo.f

# Full-size synthesis at the slow corner
SYNTH_CMD = $(GATESYN) tools/synth.tcl

# Every tool the checks use must be present, a missing one fails
.PHONY: tools-check
tools-check:
	@for tool in $(POPPY) $(GATESYN) verilator slang gcc python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(POPPY) --version
	@$(GATESYN) --version
