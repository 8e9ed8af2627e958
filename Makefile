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
MACROS    := dv/macros/fakeregfile_64x64.sv
LINT_VLT  := $(wildcard rtl/*/*_lint.vlt)
MODEL_C   := $(wildcard dv/model/*.c)
TB_C      := $(wildcard dv/tb/*.c)
TB_F      := dv/tb/tb.f
# The simulator's top-level runs build the RAMs from the register-file
# model, Verilator's from registers
TB_SIM_F  := dv/tb/tb_macros.f

# Verilator writes the C++ and this make compiles it, so that the compiles
# share the job slots of make -j
VERILATOR_TB = --cc --exe --main --timing --assert --timescale 1ns/1ps \
               -Wno-fatal -Wno-lint -Wno-style -LDFLAGS -lm

# The unit testbenches of UNITS and the top-level testbench are built with
# line coverage. Their runs in make test are also the data of make coverage.
VERILATOR_COVERAGE = --coverage-line dv/coverage/coverage.vlt

# Every file that a testbench build reads
TB_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh formal/*.f formal/*.sv \
                formal/*.svh dv/macros/*.sv dv/model/*.c dv/model/*.h dv/tb/* dv/tests/* \
                dv/unit/*/* dv/coverage/*.vlt dv/coverage/*.mk)

.PHONY: ci lint test elab synth pnr equiv gls coverage formal formal-prove mutants mutants-draw clean
.PHONY: lint-verilator lint-slang lint-format lint-sizes lint-units test-model test-accuracy test-units test-units-sim test-top test-top-sim use-case-1
.PHONY: test-throughput

# The stages run one after the other, each with JOBS jobs, and the log
# gives the wall time of each
CI_STAGES := tools-check lint test elab coverage formal mutants

ci:
	@times=""; status=0; total=$$(date +%s); \
	for stage in $(CI_STAGES); do \
	  start=$$(date +%s); \
	  echo "=== $$stage"; \
	  $(MAKE) --no-print-directory -j$(JOBS) $$stage || status=1; \
	  times+="$$(printf '%-12s %6d s' $$stage $$(( $$(date +%s) - start )))\n"; \
	  echo "=== $$stage: $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || { echo "=== FAIL $$stage"; break; }; \
	done; \
	printf "=== stage times, %s jobs\n$$times" "$(JOBS)"; \
	printf '%-12s %6d s\n' ci $$(( $$(date +%s) - total )); \
	exit $$status

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang lint-format lint-sizes lint-units

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $(RTL_F) --top-module mtn_mimo
	$(VERILATOR) --lint-only -Wall -DMTN_RAM_MACROS $(LINT_VLT) $(MACROS) -f $(RTL_F) --top-module mtn_mimo

# Every RTL file must match the formatter's output under the committed flags. With
# --verify the formatter only reports, also with --inplace, which it needs for
# more than one file.
lint-format:
	verible-verilog-format --flagfile=rtl/verible.flags --verify --inplace $(sort $(wildcard rtl/*/*.sv))

lint-slang:
	$(SLANG) -f $(RTL_F) --top mtn_mimo
	$(SLANG) -DMTN_RAM_MACROS $(MACROS) -f $(RTL_F) --top mtn_mimo

# Units with size parameters of their own are also checked alone at reduced
# sizes, written as top:name=value,.. Each reads its own file list
# (rtl/neumann/neumann_lint.f for mtn_neumann), so that the packages of the
# other units are not linted with it.
UNIT_SIZES ?= mtn_neumann:MaxM=8 mtn_neumann:MaxM=4 mtn_former:MaxM=8 mtn_gram:MaxM=8 \
              mtn_gram:MaxM=4 mtn_apply:MaxN=16,MaxM=4 mtn_covariance:MaxN=16 \
              mtn_whiten:MaxN=16

# Runs $(1) once per entry of UNIT_SIZES with top, list and params set
define unit_size_loop
for size in $(UNIT_SIZES); do \
  top=$${size%%:*}; unit=$${top#mtn_}; list=rtl/$$unit/$${unit}_lint.f; \
  params="-G$${size#*:}"; params=$${params//,/ -G}; \
  echo "$$top $$params"; \
  $(1) || exit 1; \
done
endef

lint-sizes:
	$(call unit_size_loop,$(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $$list --top-module $$top $$params && \
	  $(VERILATOR) --lint-only -Wall -DMTN_RAM_MACROS $(LINT_VLT) $(MACROS) -f $$list --top-module $$top $$params && \
	  $(SLANG) -f $$list --top $$top $$params && \
	  $(SLANG) -DMTN_RAM_MACROS $(MACROS) -f $$list --top $$top $$params)

# Units that mtn_mimo does not instantiate yet, linted alone from their own
# file lists (rtl/soft_mapper/soft_mapper_lint.f for mtn_soft_mapper)
LINT_UNITS ?= mtn_soft_mapper

lint-units:
	for top in $(LINT_UNITS); do \
	  unit=$${top#mtn_}; list=rtl/$$unit/$${unit}_lint.f; \
	  echo "$$top"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $$list --top-module $$top && \
	  $(VERILATOR) --lint-only -Wall -DMTN_RAM_MACROS $(LINT_VLT) $(MACROS) -f $$list --top-module $$top && \
	  $(SLANG) -f $$list --top $$top && \
	  $(SLANG) -DMTN_RAM_MACROS $(MACROS) -f $$list --top $$top || exit 1; \
	done

# =============================================================================
# Elaboration for synthesis
# =============================================================================

elab:
	$(ELAB_CMD)
	$(call unit_size_loop,$(call elab_unit,$$top,$$params))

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
neumann_F   := dv/unit/neumann/tb.f
neumann_TOP := tb_neumann
neumann_C   := dv/unit/neumann/neumann_check.c
normalizer_F   := dv/unit/normalizer/tb.f
normalizer_TOP := tb_normalizer
normalizer_C   := dv/unit/normalizer/norm_check.c
ram_macros_F   := dv/unit/ram/tb.f
ram_macros_TOP := tb_ram
ram_flops_F    := dv/unit/ram/flops_tb.f
ram_flops_TOP  := tb_ram
cov_F          := dv/unit/covariance/tb.f
cov_TOP        := tb_covariance
cov_C          := dv/unit/covariance/cov_check.c
whiten_F       := dv/unit/whiten/tb.f
whiten_TOP     := tb_whiten
whiten_C       := dv/unit/whiten/whiten_check.c
soft_F         := dv/unit/soft_mapper/tb.f
soft_TOP       := tb_soft_mapper
soft_C         := dv/unit/soft_mapper/soft_check.c

UNITS      := regs dma gram chol former apply demap neumann normalizer ram_macros ram_flops cov whiten soft
UNIT_SEEDS ?= 1 2

# The units with a MaxM of their own also run at the reduced sizes of the
# layout and of UNIT_SIZES, as unit-NAME_mSIZE (unit-neumann_m8), with the
# testbench's MaxM set to match and one seed. The filter application also has
# a MaxN and runs at its layout size as unit-apply_n16m4, and the covariance
# factor unit and the whitening array run at MaxN = 16 as unit-cov_n16 and
# unit-whiten_n16.
REDUCED_UNITS ?= neumann:8 neumann:4 former:8 gram:8 gram:4
REDUCED_SEEDS ?= 1

# $(1) unit, $(2) name suffix, $(3) testbench parameters as name=value
define reduced_unit
$(1)_$(2)_F      := $$($(1)_F)
$(1)_$(2)_TOP    := $$($(1)_TOP)
$(1)_$(2)_C      := $$($(1)_C)
$(1)_$(2)_PARAMS := $(3)
$(1)_$(2)_SEEDS  := $$(REDUCED_SEEDS)
endef

reduced_layers = $(call reduced_unit,$(1),m$(2),MaxM=$(2))

$(foreach size,$(REDUCED_UNITS), \
  $(eval $(call reduced_layers,$(firstword $(subst :, ,$(size))),$(lastword $(subst :, ,$(size))))))
$(eval $(call reduced_unit,apply,n16m4,MaxN=16 MaxM=4))
$(eval $(call reduced_unit,cov,n16,MaxN=16))
$(eval $(call reduced_unit,whiten,n16,MaxN=16))

REDUCED := $(subst :,_m,$(REDUCED_UNITS)) apply_n16m4 cov_n16 whiten_n16

# The testbench prints its parameters, so that a build that dropped them fails
# $(1) parameters as name=value, $(2) log
params_shown = ( for param in $(1); do grep -q "^parameter $$param$$" $(2) || exit 1; done )

# Units whose runs take seconds at -O1 are built at -O1, the others at -O0,
# which takes about two thirds of the compile time and leaves their runs
# short
UNITS_O1 ?= dma former apply cov whiten

# Verilator: one build per unit, which the seeds share. The units of UNITS
# are built with coverage, and each seed writes its data beside its log
# (build/unit/chol/seed1.dat).
$(BUILD)/unit/%/obj/tb: $(TB_SOURCES)
	rm -rf $(BUILD)/unit/$*/obj
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VERILATOR_TB) $(if $(filter $*,$(UNITS)),$(VERILATOR_COVERAGE)) \
	  -CFLAGS "-I$(CURDIR)/dv/model" -f $($*_F) $($*_C) --top-module $($*_TOP) \
	  $(addprefix -G,$($*_PARAMS)) -Mdir $(BUILD)/unit/$*/obj -o tb > $(BUILD)/unit/$*/build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $(BUILD)/unit/$*/obj -f V$($*_TOP).mk \
	       OPT_FAST=$(if $(filter $*,$(UNITS_O1)),-O1,-O0) OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	       >> $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; echo "FAIL unit-$* build"; exit 1; }

.SECONDEXPANSION:

# One seed of one unit, named build/unit/UNIT/seedSEED.done
$(BUILD)/unit/%.done: $$(BUILD)/unit/$$(*D)/obj/tb
	@unit=$(*D); seed=$(patsubst seed%,%,$(*F)); log=$(BUILD)/unit/$*.log; \
	rm -f $(BUILD)/unit/$*.dat; \
	$(BUILD)/unit/$$unit/obj/tb +seed=$$seed +verilator+seed+$$seed \
	  +verilator+coverage+file+$(BUILD)/unit/$*.dat > $$log 2>&1 \
	  || { tail -30 $$log; echo "FAIL unit-$$unit seed $$seed"; exit 1; }; \
	$(call params_shown,$($(*D)_PARAMS),$$log) \
	  || { echo "FAIL unit-$$unit seed $$seed: built without $($(*D)_PARAMS)"; exit 1; }; \
	echo "PASS unit-$$unit seed $$seed"; \
	touch $@

unit_runs = $(foreach seed,$(or $($(1)_SEEDS),$(UNIT_SEEDS)),$(BUILD)/unit/$(1)/seed$(seed).done)

# The RAM wrapper must stop a read and a write of one word in one cycle. The
# run uses the build of unit-ram_macros and passes only when its
# ram_no_collision assertion ends it.
ram_collision_F   := $(ram_macros_F)
ram_collision_TOP := tb_ram
ram_collision_LOG  = grep -q 'ram_no_collision' $(1) && ! grep -q 'were not flagged' $(1)

$(BUILD)/unit/ram_collision.done: $(BUILD)/unit/ram_macros/obj/tb
	@log=$(BUILD)/unit/ram_collision.log; \
	if $(BUILD)/unit/ram_macros/obj/tb +seed=1 +collision \
	     +verilator+coverage+file+$(BUILD)/unit/ram_collision.dat > $$log 2>&1; then \
	  tail -30 $$log; echo "FAIL unit-ram_collision: the run ended without an error"; exit 1; \
	fi; \
	$(call ram_collision_LOG,$$log) || { tail -30 $$log; echo "FAIL unit-ram_collision"; exit 1; }; \
	echo "PASS unit-ram_collision"; \
	touch $@

UNIT_RUNS = $(foreach unit,$(UNITS) $(REDUCED),$(call unit_runs,$(unit))) \
            $(BUILD)/unit/ram_collision.done

# unit-NAME runs the seeds of one unit again, test-units every unit
unit-ram_collision:
	rm -f $(BUILD)/unit/ram_collision.done
	$(MAKE) --no-print-directory $(BUILD)/unit/ram_collision.done

unit-%:
	rm -f $(call unit_runs,$*)
	$(MAKE) --no-print-directory $(call unit_runs,$*)

test-units:
	rm -f $(UNIT_RUNS)
	$(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_RUNS)

# The simulator: one seed, compiled and run at once
unit-sim-%:
	mkdir -p $(BUILD)/unit-sim/$*
	$(call sim_run,$($*_F),$($*_TOP),$($*_C),1,+seed=1,$($*_PARAMS)) > $(BUILD)/unit-sim/$*/run.log 2>&1 \
	  || { tail -30 $(BUILD)/unit-sim/$*/run.log; echo "FAIL unit-sim-$*"; exit 1; }
	$(call params_shown,$($*_PARAMS),$(BUILD)/unit-sim/$*/run.log) \
	  || { echo "FAIL unit-sim-$*: built without $($*_PARAMS)"; exit 1; }
	echo "PASS unit-sim-$*"

unit-sim-ram_collision:
	mkdir -p $(BUILD)/unit-sim/ram_collision
	log=$(BUILD)/unit-sim/ram_collision/run.log; \
	if $(call sim_run,$(ram_collision_F),$(ram_collision_TOP),,1,+seed=1 +collision) > $$log 2>&1; then \
	  tail -30 $$log; echo "FAIL unit-sim-ram_collision: the run ended without an error"; exit 1; \
	fi; \
	$(call ram_collision_LOG,$$log) || { tail -30 $$log; echo "FAIL unit-sim-ram_collision"; exit 1; }
	echo "PASS unit-sim-ram_collision"

# Every unit testbench also runs seed 1 in the simulator. It is four-state,
# and the units that build their RAMs from the register-file model see its
# unknown output there alone. The runs are short beside their Verilator
# builds.
UNIT_SIM_RUNS = $(addprefix unit-sim-,$(UNITS) $(REDUCED)) unit-sim-ram_collision

test-units-sim:
	$(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_SIM_RUNS)

# =============================================================================
# Reference model
# =============================================================================

# Figures of the model's IRC test that fail and are listed in the README's
# known issues: they run and print, and do not fail the target. The program
# must still end on its own, with MODEL_CHECKS_EXIT and its summary line as
# the last line, and every FAIL line counted there.
MODEL_KNOWN_FAILING ?= irc_identity_llr_excess irc_inr40_sinr_worst_db
MODEL_CHECKS_EXIT   := 3

test-model:
	mkdir -p $(BUILD)/model
	$(CC) -O2 -std=c99 -Idv/model -o $(BUILD)/model/model_test dv/model/test/mtn_model_test.c $(MODEL_C) -lm
	$(BUILD)/model/model_test > $(BUILD)/model/model_test.log 2>&1 \
	  || { tail -30 $(BUILD)/model/model_test.log; echo "FAIL model self-test"; exit 1; }
	echo "PASS model self-test"
	$(CC) -O2 -std=c99 -Idv/model -o $(BUILD)/model/soft_test dv/model/test/mtn_soft_test.c $(MODEL_C) -lm
	$(BUILD)/model/soft_test > $(BUILD)/model/soft_test.log 2>&1 \
	  || { grep -E '^FAIL' $(BUILD)/model/soft_test.log | head -8; echo "FAIL model soft mapper"; exit 1; }
	echo "PASS model soft mapper"
	BUILD=$(BUILD) $(PYTHON) dv/model/test_double.py
	$(MAKE) --no-print-directory test-accuracy

test-accuracy:
	mkdir -p $(BUILD)/model
	$(CC) -O2 -std=c99 -Idv/model -o $(BUILD)/model/accuracy_test dv/model/test/mtn_accuracy_test.c $(MODEL_C) -lm
	$(BUILD)/model/accuracy_test > $(BUILD)/model/accuracy_test.log 2>&1 \
	  || { grep -E 'FAIL' $(BUILD)/model/accuracy_test.log | head -8; echo "FAIL model accuracy"; exit 1; }
	echo "PASS model accuracy"
	$(CC) -O2 -std=c99 -Idv/model -o $(BUILD)/model/irc_test dv/model/test/mtn_irc_test.c $(MODEL_C) -lm
	log=$(BUILD)/model/irc_test.log; status=0; \
	$(BUILD)/model/irc_test > $$log 2>&1 || status=$$?; \
	summary=$$(tail -n 1 $$log | sed -n 's/^[0-9][0-9]* passed, \([0-9][0-9]*\) failed$$/\1/p'); \
	fails=$$(grep -c '^FAIL: ' $$log || true); \
	others=$$(grep '^FAIL: ' $$log | sed 's/^FAIL: //' \
	          | grep -cvxF -e '-' $(addprefix -e ,$(MODEL_KNOWN_FAILING)) || true); \
	if [ $$status -eq 0 ] && [ "$$summary" = 0 ] && [ $$fails -eq 0 ]; then \
	  echo "PASS model IRC"; \
	elif [ $$status -eq $(MODEL_CHECKS_EXIT) ] && [ "$$summary" = "$$fails" ] && [ $$fails -gt 0 ] \
	     && [ $$others -eq 0 ]; then \
	  echo "KNOWN ISSUE model IRC: $(MODEL_KNOWN_FAILING) fails, see the README"; \
	else \
	  grep -E 'FAIL' $$log | head -8; \
	  echo "FAIL model IRC: exit $$status, summary '$$(tail -n 1 $$log)', $$fails FAIL lines, $$others not known"; \
	  exit 1; \
	fi
	grep '^MEASURE' $(BUILD)/model/irc_test.log

# =============================================================================
# Top-level tests
# =============================================================================

# test:seed, each run in Verilator with coverage
TOP_TESTS ?= smoke random:1 random:2 random:3 random:4 random:5 random:6 random:7 random:8 \
             es_half m1_qpsk_s12 collinear zero_column saturate_256qam template_commit \
             queue_full desc_errors reset_mid_traffic apb_after_reset bus_errors random_init \
             idle_random_init use_case_1 \
             abort_outstanding:1 abort_outstanding:2 abort_random:1 abort_random:2 abort_random:3 \
             abort_random:4 abort_late flush_full drain_pushes deadline_queued:1 deadline_queued:2 \
             deadline_running:1 deadline_running:2 bus_errors_outstanding:1 \
             bus_errors_outstanding:2 abort_meets_error abort_smoke abort_geometry reset_abort_flush \
             auto_rule auto_mixed:1 auto_mixed:2 auto_n16_m16 neumann_fallback_slot \
             neumann_zero_diag zero_layer_uplink zero_layer_downlink downlink_erased_report \
             erased_gain_column \
             neumann_k3 matched_filter \
             use_case_2 use_case_2_k3 use_case_2_matched \
             use_case_4 downlink_slot downlink_modes downlink_singular downlink_saturate \
             mixed_random:1 mixed_random:2 mixed_random:3 mixed_random:4
TOP_TESTS += bus_errors_decerr gls_uplink write_resp_hold
TOP_TESTS += uplink_modes

TOP_TESTS += neumann_k3_mu deadline_exact reset_block_alone
TOP_TESTS += irc_identity irc_slot irc_neumann irc_retry irc_fail irc_bus_error irc_desc_errors \
             irc_abort irc_retry_gating irc_spans irc_n16 irc_m1 irc_auto irc_mixed:1 irc_mixed:2 \
             irc_modes gls_irc
TOP_TESTS += irc_inr30 irc_inr40 irc_inr50 irc_saturate
TOP_TESTS += maxlog
TOP_TESTS += lead_zero bursts_in_flight irc_factor_remaining

# Measurements that miss their target and are listed in the README's known
# issues, as run:measurement. The run gets them in +KNOWN_MISS, prints the
# figure and a KNOWN-MISS line for such a miss, and fails on every other
# check as any run does.
TOP_KNOWN_MISSES ?=
comma := ,
empty :=
space := $(empty) $(empty)
known_miss_arg = $(if $(filter $(1):%,$(TOP_KNOWN_MISSES)),+KNOWN_MISS=$(subst $(space),$(comma),$(strip \
                   $(patsubst $(1):%,%,$(filter $(1):%,$(TOP_KNOWN_MISSES))))))

# The simulator is four-state and builds the RAMs from the register-file
# model, which drives X where the macro defines no output. It runs the tests
# that need either, beside their Verilator runs:
#  - random_init and idle_random_init, which start the block from a random
#    two-state value, and the reset tests, which check the ports and the
#    reset values in and after each reset
#  - gls_uplink and gls_irc, which make gls runs on the netlist from unknown
#    values
#  - smoke, and a whole slot of each path through the RAMs (use_case_1,
#    use_case_2, downlink_slot, irc_slot), so that no unknown RAM output
#    reaches an output byte or a report
#  - one seed of the tests with jobs back to back on random memory and of
#    random aborts (mixed_random, irc_mixed, abort_random), where a RAM left
#    unread at a job boundary would show
TOP_SIM_TESTS ?= random_init idle_random_init reset_mid_traffic apb_after_reset reset_abort_flush \
                 reset_block_alone gls_uplink gls_irc smoke use_case_1 use_case_2 downlink_slot irc_slot \
                 mixed_random:1 irc_mixed:1 abort_random:1

# Whole-slot tests run longest, so they start first
TOP_SLOT_TESTS := use_case_1 use_case_2 use_case_2_k3 use_case_2_matched neumann_fallback_slot \
                  downlink_slot irc_slot irc_neumann
top_is_slot    = $(filter $(TOP_SLOT_TESTS),$(firstword $(subst :, ,$(1))))
top_order      = $(foreach entry,$(1),$(if $(call top_is_slot,$(entry)),$(entry))) \
                 $(foreach entry,$(1),$(if $(call top_is_slot,$(entry)),,$(entry)))

# One target per test and seed (random:2 runs as random.2), so make runs them
# side by side
top_run_name = $(if $(findstring :,$(1)),$(subst :,.,$(1)),$(1).1)
TOP_RUNS     = $(foreach entry,$(call top_order,$(TOP_TESTS)),$(BUILD)/top/$(call top_run_name,$(entry)).done)
TOP_SIM_RUNS = $(foreach entry,$(call top_order,$(TOP_SIM_TESTS)),$(BUILD)/top-sim/$(call top_run_name,$(entry)).done)

# A run passes on exit code 0, and one that only missed a measurement of
# TOP_KNOWN_MISSES is printed as a known issue.
# $(1) simulator name, $(2) command, $(3) log, $(4) after a pass, $(5) after a
# failure
define top_verdict
if $(2) > $(3) 2>&1; then \
  $(4) misses=$$(sed -n 's/^KNOWN-MISS \([^ ]*\).*/\1/p' $(3) | paste -s -d ' '); \
  if [ -n "$$misses" ]; then \
    echo "KNOWN ISSUE $(1) $$test seed $$seed misses $$misses, see the README"; \
  else \
    echo "PASS $(1) $$test seed $$seed"; \
  fi; \
else \
  $(5) tail -30 $(3); echo "FAIL $(1) $$test seed $$seed"; exit 1; \
fi
endef

# Verilator builds the top level once, with coverage and --x-initial unique,
# and every run starts from random values (+verilator+rand+reset+2). The
# tests of the testbench are inlined into its initial block, which becomes
# one C++ file of about 40 MB. That file is compiled at -O0 and the rest at
# -O1 (dv/coverage/top_build.mk). The headers are made first and that file
# is named first, so that make starts it at once. Otherwise make started it
# after every other file.
TOP_BUILD      := $(BUILD)/top/obj/tb
TOP_MAKE_FLAGS  = --no-print-directory -C $(BUILD)/top/obj -f Vtb_top.mk \
                  -f $(CURDIR)/dv/coverage/top_build.mk

$(TOP_BUILD): $(TB_SOURCES)
	rm -rf $(BUILD)/top/obj
	mkdir -p $(BUILD)/top
	start=$$(date +%s); \
	$(VERILATOR) $(VERILATOR_TB) $(VERILATOR_COVERAGE) --coverage-user --x-initial unique \
	  -CFLAGS "-I$(CURDIR)/dv/model" -f $(TB_F) $(MODEL_C) $(TB_C) --top-module tb_top \
	  -Mdir $(BUILD)/top/obj -o tb > $(BUILD)/top/build.log 2>&1 \
	  || { tail -30 $(BUILD)/top/build.log; echo "FAIL top build"; exit 1; }; \
	large=$$(find $(BUILD)/top/obj -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +8M \
	           -printf '%f\n' | sed 's/\.cpp$$/.o/'); \
	$(MAKE) $(TOP_MAKE_FLAGS) LARGE_OBJS="$$large" Vtb_top__pch.h.fast.gch Vtb_top__pch.h.slow.gch \
	  >> $(BUILD)/top/build.log 2>&1 \
	  && $(MAKE) $(TOP_MAKE_FLAGS) LARGE_OBJS="$$large" $$large tb >> $(BUILD)/top/build.log 2>&1 \
	  || { tail -30 $(BUILD)/top/build.log; echo "FAIL top build"; exit 1; }; \
	echo "top build: $$(( $$(date +%s) - start )) s"

# Each run keeps its coverage data beside its log (build/top/random.2.dat),
# unless it failed
$(BUILD)/top/%.done: $(TOP_BUILD)
	@test=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); data=$(BUILD)/top/$*.dat; \
	rm -f $$data; \
	$(call top_verdict,verilator,$(TOP_BUILD) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed \
	  +verilator+rand+reset+2 +verilator+coverage+file+$$data $(call known_miss_arg,$(basename $*)),$(BUILD)/top/$*.log, \
	  [ -s $$data ] || { echo "FAIL verilator $$test seed $$seed: no coverage data"; exit 1; };, \
	  rm -f $$data;); \
	grep -h '^MEASURE' $(BUILD)/top/$*.log | sed "s/^/$$test: /" || true; \
	touch $@

$(BUILD)/top-sim/%.done:
	@mkdir -p $(BUILD)/top-sim
	@test=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); \
	$(call top_verdict,simulator,$(call sim_top_run,$(TB_SIM_F),$(MODEL_C) $(TB_C),$$seed,+TEST=$$test +SEED=$$seed $(call known_miss_arg,$(basename $*)),$$test),$(BUILD)/top-sim/$*.log); \
	grep -h '^MEASURE' $(BUILD)/top-sim/$*.log | sed "s/^/$$test: /" || true; \
	touch $@

test-top:
	rm -f $(TOP_RUNS)
	$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_RUNS)

test-top-sim:
	rm -f $(TOP_SIM_RUNS)
	$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_SIM_RUNS)

use-case-1:
	rm -f $(BUILD)/top-sim/use_case_1.1.done
	$(MAKE) --no-print-directory $(BUILD)/top-sim/use_case_1.1.done

# Every run of test-units, test-units-sim, test-top and test-top-sim, the
# top-level build first and its longest runs next
test:
	rm -f $(UNIT_RUNS) $(TOP_RUNS) $(TOP_SIM_RUNS)
	$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_BUILD) $(TOP_RUNS) $(UNIT_RUNS) test-model \
	  $(UNIT_SIM_RUNS) $(TOP_SIM_RUNS)

# Full slots at N = 64 over group size, inverse and M, outside make ci. A
# run is named INVERSE.sGROUP.mLAYERS, for example cholesky.s2.m16.
THROUGHPUT_INVERSES ?= cholesky neumann2 neumann3 matched auto
THROUGHPUT_GROUPS   ?= 2 4 6 12
THROUGHPUT_LAYERS   ?= 16 8
THROUGHPUT_EXTRA    ?= matched.s2.m10
# IRC slots with two interferers, named INVERSE.sGROUP.mLAYERS.spanSPAN
THROUGHPUT_IRC      ?= cholesky.s6.m16.span1 cholesky.s6.m16.span2 cholesky.s6.m16.span4 \
                       cholesky.s6.m16.span8
THROUGHPUT_JOBS     ?= 3
THROUGHPUT_DONE      = $(foreach inverse,$(THROUGHPUT_INVERSES),$(foreach group,$(THROUGHPUT_GROUPS), \
                         $(foreach layers,$(THROUGHPUT_LAYERS), \
                           $(BUILD)/throughput/$(inverse).s$(group).m$(layers).done))) \
                       $(foreach run,$(THROUGHPUT_EXTRA) $(THROUGHPUT_IRC),$(BUILD)/throughput/$(run).done)

$(BUILD)/throughput/%.done:
	@mkdir -p $(BUILD)/throughput
	@set -- $(subst ., ,$*); inverse=$$1; group=$${2#s}; layers=$${3#m}; span=$${4#span}; log=$(BUILD)/throughput/$*.log; \
	test=$*; seed=1; \
	$(call top_verdict,throughput,$(call sim_top_run,$(TB_SIM_F),$(MODEL_C) $(TB_C),1,+TEST=throughput +SEED=1 +INVERSE=$$inverse +GROUP=$$group +LAYERS=$$layers $${span:++SPAN=$$span} $(call known_miss_arg,throughput.$*),throughput),$$log); \
	grep -h '^MEASURE' $$log | sed "s/^/$*: /" || true; \
	touch $@

test-throughput:
	rm -f $(BUILD)/throughput/*.done
	$(MAKE) --no-print-directory -k -j$(THROUGHPUT_JOBS) $(THROUGHPUT_DONE)

# =============================================================================
# Formal proof and coverage
# =============================================================================

SBY                ?= sby
MERGE_TASKS        ?= induct cover
ABORT_TASKS        ?= prove_start prove_record prove_fetch
ABORT_SLOW         ?= cover
COV_LINV_TASKS     ?= prove cover reach_both_held reach_failed reach_reused

# Each proof and each table of planted faults is a target of its own, so that
# they run side by side, the longest first. The bmc tasks of the two
# unbounded proofs add nothing to them, so only the planted faults run those.
FORMAL_PROOFS := group_merge cov_linv apply_banks registers_completion write_engine whiten_linv \
                 sched_abort

apply_banks_TASKS          := prove cover
registers_completion_TASKS := prove cover
write_engine_TASKS         := prove_bursts bmc cover
cov_linv_TASKS              = $(COV_LINV_TASKS)
whiten_linv_TASKS          := prove cover
group_merge_TASKS           = $(MERGE_TASKS)
sched_abort_TASKS           = $(ABORT_TASKS)

.PHONY: formal-faults formal-faults_order

formal: formal-group_merge formal-faults formal-faults_order \
        $(addprefix formal-,$(filter-out group_merge,$(FORMAL_PROOFS)))

formal-faults:
	mkdir -p $(BUILD)/formal
	FAULT_JOBS=$(JOBS) formal/faults.sh $(BUILD)/formal/faults

formal-faults_order:
	mkdir -p $(BUILD)/formal
	FAULT_JOBS=$(JOBS) formal/faults_order.sh $(BUILD)/formal/faults_order

formal-%:
	mkdir -p $(BUILD)/formal
	$(SBY) -f --prefix $(BUILD)/formal/$* -j $(JOBS) formal/$*.sby $($*_TASKS)

# The abort cover task, which takes about ten minutes to reach and write its
# traces, the write engine's beat properties past the CI depth, where each
# further cycle of bmc costs minutes, and the full completion FIFO, which
# takes about half an hour to reach
formal-prove:
	mkdir -p $(BUILD)/formal
	$(SBY) -f --prefix $(BUILD)/formal/sched_abort -j $(JOBS) formal/sched_abort.sby $(ABORT_SLOW)
	$(SBY) -f --prefix $(BUILD)/formal/registers_completion -j $(JOBS) \
	  formal/registers_completion.sby cover_full
	$(SBY) -f --prefix $(BUILD)/formal/write_engine -j $(JOBS) formal/write_engine.sby bmc_deep

# Cover bins that no run hits and that the README lists as known issues
COVER_KNOWN_MISSING ?=

COVERAGE_TOP_TESTS ?= $(TOP_TESTS)
COVERAGE_UNIT_RUNS  = $(foreach unit,$(UNITS),$(call unit_runs,$(unit)))
COVERAGE_TOP_RUNS   = $(foreach entry,$(call top_order,$(COVERAGE_TOP_TESTS)), \
                        $(BUILD)/top/$(call top_run_name,$(entry)).done)

# The data is that of the Verilator runs of make test. A run whose data is
# missing or older than its build runs here first.
coverage:
	$(MAKE) --no-print-directory -s -k -j$(JOBS) $(COVERAGE_UNIT_RUNS) $(COVERAGE_TOP_RUNS)
	COVER_KNOWN_MISSING="$(COVER_KNOWN_MISSING)" \
	  dv/coverage/run.sh $(BUILD)/cov $(COVERAGE_UNIT_RUNS:.done=.dat) \
	  --top $(COVERAGE_TOP_RUNS:.done=.dat)

# =============================================================================
# Mutants
# =============================================================================

mutants-draw:
	dv/mutants/draw.sh

# The rows of the table and the equivalence proofs of its proved rows, side
# by side
.PHONY: mutants-rows mutants-equivalence

mutants: mutants-equivalence mutants-rows

mutants-rows:
	JOBS=$(JOBS) dv/mutants/run.sh

mutants-equivalence:
	JOBS=$(JOBS) dv/mutants/equivalence/run.sh

# Build and run steps of one mutant's test, with the simulator. Each seed
# writes how its run ended to MUTANT_STATUS/seedSEED.status, from which
# dv/mutants/run.sh tells a failed check from any other end.
MUTANT_STATUS ?= $(BUILD)/mutant-status

mutant-build-unit-%:
	$(call sim_lint,$($*_F),$($*_TOP),$($*_C))

mutant-run-unit-%:
	rm -rf $(MUTANT_STATUS)
	mkdir -p $(MUTANT_STATUS)
	for seed in $(UNIT_SEEDS); do \
	  $(call sim_run_ended,$($*_F),$($*_TOP),$($*_C),$$seed,+seed=$$seed,,$(MUTANT_STATUS)/seed$$seed.status); \
	done

# =============================================================================
# Synthesis and layout, outside the per-landing checks
# =============================================================================

synth:
	mkdir -p $(BUILD)/syn
	$(SYNTH_CMD)

# Each unit instance of mtn_mimo is laid out as a block of its own, smallest
# first. A unit too large to lay out here is built with the parameters in
# PNR_PARAMS_<unit> (Matane-MIMO Synthesis Results, section 7.3).
PNR_UNITS ?= mtn_registers mtn_scheduler mtn_hbuf mtn_dma mtn_monitor mtn_cholesky mtn_normalizer \
             mtn_neumann mtn_demapper mtn_gram mtn_former mtn_apply mtn_covariance mtn_whiten
PNR_DIR   := $(BUILD)/pnr

# The filter application at 16 antennas and 4 layers, and the Neumann unit,
# the former and the Gram array at 8 layers. The Gram array at full size left
# global routing congested beside its queue's register files.
PNR_PARAMS_mtn_apply   ?= MaxN=16 MaxM=4
PNR_PARAMS_mtn_neumann ?= MaxM=8
PNR_PARAMS_mtn_former  ?= MaxM=8
PNR_PARAMS_mtn_gram    ?= MaxM=8

# The covariance factor unit and the whitening array synthesize to about 1.2
# and 1.1 million cells at 64 antennas, so they are laid out at 16
PNR_PARAMS_mtn_covariance ?= MaxN=16
PNR_PARAMS_mtn_whiten     ?= MaxN=16

# One unit in three steps, each with its own stamp, so that a rerun redoes
# only what failed. The run time covers the layout alone.
.PRECIOUS: $(PNR_DIR)/%/synth.done $(PNR_DIR)/%/layout.done $(PNR_DIR)/%/equiv.status

$(PNR_DIR)/%/synth.done:
	@mkdir -p $(PNR_DIR)/$*
	$(call synth_unit,$*,$(PNR_DIR)/$*/syn,$(PNR_PARAMS_$*)) > $(PNR_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/synth.log; echo "FAIL synthesis of $*"; exit 1; }
	echo "$(PNR_PARAMS_$*)" > $(PNR_DIR)/$*/params.txt
	touch $@

$(PNR_DIR)/%/layout.done: $(PNR_DIR)/%/synth.done
	rm -rf $(PNR_DIR)/$*/flow
	start=$$(date +%s); \
	$(call pnr_run,$*,$(PNR_DIR)/$*/syn/$*/$*.v,$(PNR_DIR)/$*/flow) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/flow.log; echo "FAIL layout of $*"; exit 1; }; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/runtime.txt
	DEF_FILE=$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.def \
	REPORT_FILE=$(PNR_DIR)/$*/flow/reports/asap7/$*/base/6_unrouted.rpt \
	  openroad -exit -no_init syn/unrouted.tcl > $(PNR_DIR)/$*/unrouted.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/unrouted.log; echo "FAIL unrouted count of $*"; exit 1; }
	touch $@

$(PNR_DIR)/%/equiv.status: $(PNR_DIR)/%/layout.done
	rm -f $@
	status=0; \
	$(call equiv_run,$*,$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/syn/$*/stages,$(PNR_DIR)/$*/equiv,$(PNR_PARAMS_$*)) \
	  || status=$$?; \
	echo $$status > $@; \
	[ $$status -eq 0 ] || { echo "FAIL equivalence of $* (exit $$status)"; exit 1; }

pnr-%: $(PNR_DIR)/%/equiv.status
	@[ "$$(cat $<)" = 0 ] || { echo "FAIL pnr-$*: equivalence exit $$(cat $<), remove $< to rerun"; exit 1; }
	@echo "PASS pnr-$*"

# Equivalence of the whole-block netlist of make synth, unit by unit. Every
# module of the netlist below the top is a unit kept by synthesis, and is
# proved against the RTL of that unit. The top module is proved against the
# RTL of mtn_mimo with the units as boxes compared at their pins, so logic
# that synthesis flattened into the top is proved there. The stages of the
# whole block do not serve as hints (Matane-MIMO Synthesis Results,
# section 8.3).
EQUIV_TOP       ?= mtn_mimo
EQUIV_NETLIST   ?= $(BUILD)/syn/$(EQUIV_TOP).v
EQUIV_STAGES    ?= none
EQUIV_BUDGET_S  ?= 3600
EQUIV_BUDGET_GB ?= 16
EQUIV_THREADS   ?= 3
EQUIV_RESET     ?=
EQUIV_DIR       := $(BUILD)/equiv
EQUIV_MODULES   := $(EQUIV_DIR)/modules

# The proofs of these modules take as hints the stages of a separate
# synthesis of the unit at full size with the layout constraints, without
# which they gave no answer within the hour (Matane-MIMO Synthesis Results,
# section 8.3).
EQUIV_UNIT_HINTS ?= mtn_normalizer mtn_apply
EQUIV_HINTS      := $(EQUIV_DIR)/hints
equiv_stages      = $(if $(filter $(1),$(EQUIV_UNIT_HINTS)),$(EQUIV_HINTS)/$(1)/syn/$(1)/stages,$(EQUIV_STAGES))

.PRECIOUS: $(EQUIV_MODULES)/split.done $(EQUIV_DIR)/%/equiv.status $(EQUIV_HINTS)/%/synth.done

$(EQUIV_HINTS)/%/synth.done:
	@mkdir -p $(EQUIV_HINTS)/$*
	$(call synth_unit,$*,$(EQUIV_HINTS)/$*/syn,) > $(EQUIV_HINTS)/$*/synth.log 2>&1 \
	  || { tail -20 $(EQUIV_HINTS)/$*/synth.log; echo "FAIL synthesis of $* for hints"; exit 1; }
	touch $@

$(foreach module,$(EQUIV_UNIT_HINTS),$(eval $(EQUIV_DIR)/$(module)/equiv.status: $(EQUIV_HINTS)/$(module)/synth.done))

$(EQUIV_MODULES)/split.done: $(EQUIV_NETLIST)
	rm -rf $(EQUIV_MODULES)
	$(PYTHON) syn/netlist_split.py $< $(EQUIV_MODULES) $(EQUIV_TOP)
	touch $@

$(EQUIV_DIR)/%/equiv.status: $(EQUIV_MODULES)/split.done
	rm -f $@
	mkdir -p $(EQUIV_DIR)/$*
	status=0; \
	EQUIV_BOXES="$(if $(filter $(EQUIV_TOP),$*),$$(paste -s -d " " $(EQUIV_MODULES)/units.txt))" \
	EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) EQUIV_BUDGET_GB=$(EQUIV_BUDGET_GB) EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_RESET=$(EQUIV_RESET) \
	  /usr/bin/time -v -o $(EQUIV_DIR)/$*/time.txt \
	  $(call equiv_run,$*,$(EQUIV_MODULES)/$*.v,$(call equiv_stages,$*),$(EQUIV_DIR)/$*/work) \
	  || status=$$?; \
	echo $$status > $@; \
	[ $$status -eq 0 ] || { echo "FAIL equivalence of $* (exit $$status)"; exit 1; }

equiv-%: $(EQUIV_DIR)/%/equiv.status
	@[ "$$(cat $<)" = 0 ] || { echo "FAIL equiv-$*: equivalence exit $$(cat $<), remove $< to rerun"; exit 1; }
	@echo "PASS equiv-$*"

# The top first, then the units one at a time from the smallest, so that one
# proof holds the memory. A failing unit does not stop the others, and the
# table fails the target on any miss.
equiv: $(EQUIV_MODULES)/split.done
	status=0; \
	for module in $$($(PYTHON) syn/equiv_report.py --order $(EQUIV_DIR) $(EQUIV_TOP)); do \
	  $(MAKE) --no-print-directory equiv-$$module || status=1; \
	done; \
	$(PYTHON) syn/equiv_report.py $(EQUIV_DIR) $(EQUIV_TOP) || status=1; \
	exit $$status

# Gate-level run of tb_top on the whole-block netlist of synthesis, or with
# GLS_UNITS set, on the routed netlists of those units with the rest in RTL.
# The second form remains as the fallback for a machine that cannot hold the
# whole block. The normalizer and the demapper cannot be listed there, because
# their unit netlists flatten the unpacked bank_const_i array into one vector
# that the RTL top level cannot connect.
GLS_NETLIST ?= $(BUILD)/syn/mtn_mimo.v
GLS_UNITS   ?=
GLS_TESTS   ?= gls_uplink gls_irc
GLS_DIR     := $(BUILD)/gls
GLS_FILES    = $(if $(strip $(GLS_UNITS)),$(foreach unit,$(GLS_UNITS),$(PNR_DIR)/$(unit)/flow/results/asap7/$(unit)/base/6_final.v),$(GLS_NETLIST))

gls:
	mkdir -p $(GLS_DIR)
	$(PYTHON) dv/gls/gls_filelist.py $(GLS_DIR)/tb_gls.f $(TB_F) $(GLS_FILES)
	for test in $(GLS_TESTS); do \
	  log=$(GLS_DIR)/$$test.1.log; \
	  start=$$(date +%s); \
	  $(call sim_gls_run,$(GLS_DIR)/tb_gls.f,$(MODEL_C) $(TB_C),1,+TEST=$$test +SEED=1 +GLS) > $$log 2>&1 \
	    || { tail -30 $$log; echo "FAIL gls $$test"; exit 1; }; \
	  grep -q '^PASS: test' $$log || { echo "FAIL gls $$test: no verdict"; exit 1; }; \
	  grep -q '^GLS: control outputs known on [1-9]' $$log || { echo "FAIL gls $$test: no known-output count"; exit 1; }; \
	  grep -h '^PASS\|^GLS' $$log; \
	  echo "gls $$test: $$(( $$(date +%s) - start )) s"; \
	done

# Units one at a time, so that one layout holds the memory; a failing unit does
# not stop the others, and the table fails the target on any miss
pnr:
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
