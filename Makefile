# =============================================================================
# Makefile
# Lint, tests, elaboration, synthesis and layout
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD       ?= build
JOBS        ?= $(shell nproc)
PYTHON      ?= python3
VERILATOR   ?= verilator
SLANG       ?= slang

include tools/tools.mk

# =============================================================================
# Sources
# =============================================================================

RTL_F     := rtl/mtn_mimo.f
MACROS    := dv/macros/fakeregfile_128x64.sv dv/macros/fakeregfile_64x64.sv
LINT_VLT  := rtl/lint/waivers.vlt
MODEL_C   := $(wildcard dv/model/*.c)
TB_F      := dv/tb/tb.f

VERILATOR_TB = --binary --timing --assert --timescale 1ns/1ps \
               -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
               -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
               -CFLAGS "-O1 -I$(CURDIR)/dv/model" -LDFLAGS -lm

.PHONY: ci lint test elab synth pnr coverage mutants mutants-draw clean
.PHONY: lint-verilator lint-slang test-model test-units test-units-sim test-top test-top-sim

ci: tools-check lint test elab

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $(RTL_F) --top-module mtn_mimo
	$(VERILATOR) --lint-only -Wall -DMTN_RAM_MACROS $(LINT_VLT) $(MACROS) -f $(RTL_F) --top-module mtn_mimo
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS $(LINT_VLT) -f $(RTL_F) --top-module mtn_mimo

lint-slang:
	$(SLANG) -f $(RTL_F) --top mtn_mimo
	$(SLANG) -DMTN_RAM_MACROS $(MACROS) -f $(RTL_F) --top mtn_mimo

# =============================================================================
# Elaboration for synthesis
# =============================================================================

elab:
	$(ELAB_CMD)

# =============================================================================
# Unit tests
# =============================================================================

regs_F      := dv/unit/regs/tb.f
regs_TOP    := tb
dma_F       := dv/unit/dma/tb.f
dma_TOP     := tb
gram_F      := dv/unit/cholesky/gram_tb.f
gram_TOP    := tb_gram
gram_C      := dv/unit/cholesky/gram_check.c
chol_F      := dv/unit/cholesky/tb.f
chol_TOP    := tb_cholesky
chol_C      := dv/unit/cholesky/chol_check.c
former_F    := dv/unit/former/tb.f
former_TOP  := tb_former
former_C    := dv/unit/former/former_model.c
apply_F     := dv/unit/apply/tb.f
apply_TOP   := tb_apply
demap_F     := dv/unit/demapper/tb.f
demap_TOP   := tb_demapper
demap_C     := dv/unit/demapper/demap_model.c

UNITS      := regs dma gram chol former apply demap
UNIT_SEEDS ?= 1 2

# Verilator: build once, run every seed
unit-%:
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VERILATOR_TB) -f $($*_F) $($*_C) --top-module $($*_TOP) \
	  -Mdir $(BUILD)/unit/$*/obj -o tb > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; echo "FAIL unit-$* build"; exit 1; }
	for seed in $(UNIT_SEEDS); do \
	  log=$(BUILD)/unit/$*/seed$$seed.log; \
	  $(BUILD)/unit/$*/obj/tb +seed=$$seed +verilator+seed+$$seed > $$log 2>&1 \
	    || { tail -30 $$log; echo "FAIL unit-$* seed $$seed"; exit 1; }; \
	  echo "PASS unit-$* seed $$seed"; \
	done

# The simulator: one seed, compiled and run at once
unit-sim-%:
	mkdir -p $(BUILD)/unit-sim/$*
	$(call sim_run,$($*_F),$($*_TOP),$($*_C),1,+seed=1) > $(BUILD)/unit-sim/$*/run.log 2>&1 \
	  || { tail -30 $(BUILD)/unit-sim/$*/run.log; echo "FAIL unit-sim-$*"; exit 1; }
	echo "PASS unit-sim-$*"

test-units: $(addprefix unit-,$(UNITS))

test-units-sim: $(addprefix unit-sim-,$(UNITS))

# =============================================================================
# Reference model
# =============================================================================

test-model:
	mkdir -p $(BUILD)/model
	$(CC) -O2 -std=c99 -Idv/model -o $(BUILD)/model/self_test dv/model/test/*.c $(MODEL_C) -lm
	$(BUILD)/model/self_test
	$(PYTHON) dv/model/test_double.py

# =============================================================================
# Top-level tests
# =============================================================================

TOP_TESTS      ?= smoke random:1 random:2 random:3 es_half m1_qpsk_s12 collinear \
                  zero_column saturate_256qam template_commit queue_full desc_errors \
                  reset_mid_traffic apply_after_reset
TOP_SIM_TESTS  ?= smoke random:4 apb_after_reset

$(BUILD)/top/obj/tb: $(shell cat $(RTL_F) $(TB_F) 2>/dev/null | grep -E '\.sv$$') $(MODEL_C)
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(VERILATOR_TB) -f $(TB_F) $(MODEL_C) --top-module tb_top \
	  -Mdir $(BUILD)/top/obj -o tb > $(BUILD)/top/build.log

test-top: $(BUILD)/top/obj/tb
	for entry in $(TOP_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry#*:}; [ "$$seed" = "$$entry" ] && seed=1; \
	  log=$(BUILD)/top/$$test.$$seed.log; \
	  $(BUILD)/top/obj/tb +TEST=$$test +SEED=$$seed +verilator+seed+$$seed > $$log 2>&1 \
	    || { tail -30 $$log; echo "FAIL $$test seed $$seed"; exit 1; }; \
	  grep -h '^MEASURE' $$log || true; \
	  echo "PASS $$test seed $$seed"; \
	done

test-top-sim:
	mkdir -p $(BUILD)/top-sim
	for entry in $(TOP_SIM_TESTS); do \
	  test=$${entry%%:*}; seed=$${entry#*:}; [ "$$seed" = "$$entry" ] && seed=1; \
	  log=$(BUILD)/top-sim/$$test.$$seed.log; \
	  $(call sim_run,$(TB_F),tb_top,$(MODEL_C),$$seed,+TEST=$$test +SEED=$$seed) > $$log 2>&1 \
	    || { tail -30 $$log; echo "FAIL $$test seed $$seed"; exit 1; }; \
	  echo "PASS $$test seed $$seed"; \
	done

use-case-1: $(BUILD)/top/obj/tb
	$(BUILD)/top/obj/tb +TEST=use_case_1 +SEED=1 > $(BUILD)/top/use_case_1.log 2>&1 \
	  || { tail -40 $(BUILD)/top/use_case_1.log; exit 1; }
	grep -h '^MEASURE' $(BUILD)/top/use_case_1.log

test: test-model test-units test-units-sim test-top test-top-sim

# =============================================================================
# Mutants
# =============================================================================

mutants-draw:
	dv/mutants/draw.sh

mutants:
	dv/mutants/run.sh

# =============================================================================
# Synthesis and layout, outside the per-landing checks
# =============================================================================

synth:
	mkdir -p $(BUILD)/syn
	$(SYNTH_CMD)

clean:
	rm -rf $(BUILD)
