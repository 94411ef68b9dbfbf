# =============================================================================
# Makefile
# Lint, elaboration, tests and sign-off runs
# =============================================================================

SHELL      := /bin/bash
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
BUILD      ?= build
SEED       ?= 1

RTL_F      := rtl/cgn_top.f
VLT        := lint/verilator.vlt
TOPS       := cgn_top cgn_top_pnr

VFLAGS     := --timing -Wall -Wno-fatal --assert -O2 -j $(JOBS) --x-assign unique --x-initial unique --output-split-cfuncs 500
VRUN       := +verilator+rand+reset+2

# Testbenches built with loops of at most four passes unrolled. At Verilator's default of 64, their stimulus
# functions are copied into every call site with the loops inside, which gives 120 MB of C++ per build. Other
# testbenches keep the default, because their runs are slower without the unrolled RTL loops.
UNROLL_SHORT := vpu mtab
unit_vflags   = $(VFLAGS)$(if $(filter $(1),$(UNROLL_SHORT)), --unroll-count 4)

UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

# Unit testbenches that also run at the place-and-route configuration (TB_PNR_CFG)
UNIT_TESTS_PNR := cmd dma mtab seq

# Top-level tests, each run on the small build and, where marked, on the default build
TOP_TESTS_SMALL   ?= smoke reject mad_floor two_slots cpl_error bus_error retire_busy lanes reset random slot_cmds decode \
                     greedy_w1 all_blank repeat_split retire_queued dw_narrow dw_edge dw_stride_reject \
                     dw_split_word slot_churn reg_race ring_regs cmd_refused axi_stress soak err_timing \
                     reg_map ring_place stale_fetch reset_phases event_mask slot_matrix \
                     reg_port halt_busy err_matrix sq_rewind abort_reload max_layers meet b2b_stage tie_order sat_head \
                     weight_bounds bus_fields halt_fetch reverify array_counters ring_unset \
                     cmd_pending verify_rules raw_areas dw_wait read_order area_top \
                     cpl_order cpl_first commit_race idle_held refs_full desc_bounds ring_fit \
                     cq_phase fetch_stop halt_desc requant_rails cpl_clear slot_cycles int8_hold erase_window
TOP_TESTS_DEFAULT ?= smoke slot_swap slot_swap_reads perf short_chunks dw_narrow dw_edge dw_split_word dw_stride_reject reg_map reg_port

# Random tests run once per seed of TOP_SEEDS, the others on SEED
TOP_SEEDED ?= random slot_churn
TOP_SEEDS  ?= 1 2 3

# Tests that fail today and are listed under known issues in the README; they run but do not fail the target
KNOWN_FAIL ?= numpy_beam

.PHONY: all ci lint elab test unit top numpy selftest binaries formal mutants clean sweep-summary unit-run-dma_bounds \
        $(foreach u,$(UNIT_TESTS),unit-run-$(u)) $(foreach u,$(UNIT_TESTS_PNR),unit-run-$(u)_pnr) $(foreach r,$(TOP_RUNS),top-run-$(call split_run,$(r),1))

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@set -e; for top in $(TOPS); do \
	  echo "== verilator -Wall $$top"; \
	  $(VERILATOR) --lint-only -Wall $(VLT) -f $(RTL_F) --top-module $$top; \
	  echo "== slang $$top"; \
	  $(SLANG) -q -f $(RTL_F) --top $$top; \
	done
	@echo "lint: clean"

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for top in $(TOPS); do \
	  echo "== yosys $$top"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$top.log -p "read_slang -D SYNTHESIS -f $(RTL_F) --top $$top; \
	    hierarchy -top $$top; proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" > /dev/null 2>&1 \
	    || { tail -40 $(BUILD)/elab/$$top.log; exit 1; }; \
	done
	@echo "elab: clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: unit top numpy selftest
	@$(PYTHON) dv/summary.py $(BUILD)/results $(KNOWN_FAIL)

define unit_rule
$(BUILD)/unit/$(1)/Vtb_cgn_$(1): dv/unit/$(1)/files.f $$(shell find rtl dv/unit/$(1) -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp')
	@mkdir -p $$(dir $$@)
	$(VERILATOR) --binary $(call unit_vflags,$(1)) $(VLT) -f dv/unit/$(1)/files.f $$(wildcard dv/unit/$(1)/*.cpp) \
	  --top-module tb_cgn_$(1) -Mdir $$(dir $$@) > $$(dir $$@)build.log 2>&1 || { tail -30 $$(dir $$@)build.log; exit 1; }
endef
$(foreach u,$(UNIT_TESTS),$(eval $(call unit_rule,$(u))))

define unit_pnr_rule
$(BUILD)/unit_pnr/$(1)/Vtb_cgn_$(1): dv/unit/$(1)/files.f $$(shell find rtl dv/unit/$(1) -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp')
	@mkdir -p $$(dir $$@)
	$(VERILATOR) --binary $(call unit_vflags,$(1)) $(VLT) +define+TB_PNR_CFG -f dv/unit/$(1)/files.f $$(wildcard dv/unit/$(1)/*.cpp) \
	  --top-module tb_cgn_$(1) -Mdir $$(dir $$@) > $$(dir $$@)build.log 2>&1 || { tail -30 $$(dir $$@)build.log; exit 1; }
endef
$(foreach u,$(UNIT_TESTS_PNR),$(eval $(call unit_pnr_rule,$(u))))

# One phony target per run, so that make -j runs them side by side
define unit_run
unit-run-$(1): $(BUILD)/unit/$(1)/Vtb_cgn_$(1)
	@mkdir -p $(BUILD)/results
	@$(BUILD)/unit/$(1)/Vtb_cgn_$(1) $(VRUN) +verilator+seed+$(SEED) +seed=$(SEED) > $(BUILD)/results/unit_$(1).log 2>&1; \
	  echo $$$$? > $(BUILD)/results/unit_$(1).rc; \
	  echo "unit $(1): $$$$(grep -E "passed, [0-9]+ failed" $(BUILD)/results/unit_$(1).log | tail -1)"
endef
$(foreach u,$(UNIT_TESTS),$(eval $(call unit_run,$(u))))

define unit_pnr_run
unit-run-$(1)_pnr: $(BUILD)/unit_pnr/$(1)/Vtb_cgn_$(1)
	@mkdir -p $(BUILD)/results
	@$(BUILD)/unit_pnr/$(1)/Vtb_cgn_$(1) $(VRUN) +verilator+seed+$(SEED) +seed=$(SEED) > $(BUILD)/results/unit_$(1)_pnr.log 2>&1; \
	  echo $$$$? > $(BUILD)/results/unit_$(1)_pnr.rc; \
	  echo "unit $(1) (place-and-route configuration): $$$$(grep -E "passed, [0-9]+ failed" $(BUILD)/results/unit_$(1)_pnr.log | tail -1)"
endef
$(foreach u,$(UNIT_TESTS_PNR),$(eval $(call unit_pnr_run,$(u))))

# Bound cases of cgn_dma, one simulation each, because a fired assertion ends its run
DMA_BOUNDS := $(BUILD)/unit/dma_bounds/Vtb_cgn_dma_bounds

$(DMA_BOUNDS): dv/unit/dma/bounds.f dv/unit/dma/tb_cgn_dma_bounds.sv dv/unit/dma/tb_cgn_dma_mem.svh $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) $(VLT) -f dv/unit/dma/bounds.f --top-module tb_cgn_dma_bounds -Mdir $(dir $@) \
	  > $(dir $@)build.log 2>&1 || { tail -30 $(dir $@)build.log; exit 1; }

unit-run-dma_bounds: $(DMA_BOUNDS) dv/unit/dma/bounds.py
	@mkdir -p $(BUILD)/results
	@$(PYTHON) dv/unit/dma/bounds.py $(DMA_BOUNDS) $(BUILD)/unit/dma_bounds/runs $(VRUN) +verilator+seed+$(SEED) \
	  > $(BUILD)/results/unit_dma_bounds.log 2>&1; rc=$$?; echo $$rc > $(BUILD)/results/unit_dma_bounds.rc; \
	  echo "unit dma_bounds: $$(grep -E "passed, [0-9]+ failed" $(BUILD)/results/unit_dma_bounds.log | tail -1)"

unit: $(foreach u,$(UNIT_TESTS),unit-run-$(u)) $(foreach u,$(UNIT_TESTS_PNR),unit-run-$(u)_pnr) unit-run-dma_bounds

TB_SRC := $(shell find rtl dv/tb dv/model -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.h' 2>/dev/null)

$(BUILD)/top_small/Vtb_top: $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) $(VLT) +define+CGN_TB_CFG=cgn_pkg::CgnPnrCfg -f $(RTL_F) -f dv/tb/files.f \
	  $(wildcard dv/model/cgn_*.cpp) -CFLAGS -O2 --top-module tb_top -Mdir $(dir $@) \
	  > $(dir $@)build.log 2>&1 || { tail -30 $(dir $@)build.log; exit 1; }

$(BUILD)/top_default/Vtb_top: $(TB_SRC)
	@mkdir -p $(dir $@)
	$(VERILATOR) --binary $(VFLAGS) $(VLT) -f $(RTL_F) -f dv/tb/files.f \
	  $(wildcard dv/model/cgn_*.cpp) -CFLAGS -O2 --top-module tb_top -Mdir $(dir $@) \
	  > $(dir $@)build.log 2>&1 || { tail -30 $(dir $@)build.log; exit 1; }

# Run name, build, test and seed; seeded tests carry the seed in the run name
define top_run
top-run-$(1): $(BUILD)/top_$(2)/Vtb_top
	@mkdir -p $(BUILD)/results $(BUILD)/dump
	@$(BUILD)/top_$(2)/Vtb_top $(VRUN) +verilator+seed+$(4) +seed=$(4) +test=$(3) +dump=$(BUILD)/dump/$(1) \
	  > $(BUILD)/results/$(1).log 2>&1; \
	  echo $$$$? > $(BUILD)/results/$(1).rc; \
	  echo "top $(2) $(3) seed $(4): $$$$(grep -E "passed, [0-9]+ failed" $(BUILD)/results/$(1).log | tail -1)"
endef

TOP_RUNS := $(foreach t,$(TOP_TESTS_SMALL),$(if $(filter $(t),$(TOP_SEEDED)),\
              $(foreach n,$(TOP_SEEDS),small_$(t)_s$(n):small:$(t):$(n)),small_$(t):small:$(t):$(SEED))) \
            $(foreach t,$(TOP_TESTS_DEFAULT),$(if $(filter $(t),$(TOP_SEEDED)),\
              $(foreach n,$(TOP_SEEDS),default_$(t)_s$(n):default:$(t):$(n)),default_$(t):default:$(t):$(SEED)))
split_run = $(word $(2),$(subst :, ,$(1)))
$(foreach r,$(TOP_RUNS),$(eval $(call top_run,$(call split_run,$(r),1),$(call split_run,$(r),2),$(call split_run,$(r),3),$(call split_run,$(r),4))))

top: $(foreach r,$(TOP_RUNS),top-run-$(call split_run,$(r),1))
	@grep -h "^TARGET" $(BUILD)/results/*.log || true

# -----------------------------------------------------------------------------
# Seed sweeps outside CI
# -----------------------------------------------------------------------------
# make -j2 sweep-unit-sig sweep-top-soak SEEDS="2 3 4", then make sweep-summary
SEEDS ?= 2 3 4

# Run name, binary, seed and plusargs
define sweep_run
.PHONY: sweep-run-$(1)-s$(3)
sweep-run-$(1)-s$(3): $(2)
	@mkdir -p $(BUILD)/sweep/dump
	@$(2) $(VRUN) +verilator+seed+$(3) $(4) > $(BUILD)/sweep/$(1)_s$(3).log 2>&1; \
	  echo $$$$? > $(BUILD)/sweep/$(1)_s$(3).rc; \
	  echo "$(1) seed $(3): $$$$(grep -E "passed, [0-9]+ failed" $(BUILD)/sweep/$(1)_s$(3).log | tail -1)"
endef

# Unit testbenches also get +seed, which the dma, regs, sig and spad testbenches read in place of their fixed seeds
$(foreach u,$(UNIT_TESTS),$(foreach n,$(SEEDS),$(eval $(call sweep_run,unit_$(u),$(BUILD)/unit/$(u)/Vtb_cgn_$(u),$(n),+seed=$(n)))))
$(foreach u,$(UNIT_TESTS_PNR),$(foreach n,$(SEEDS),$(eval $(call sweep_run,unit_$(u)_pnr,$(BUILD)/unit_pnr/$(u)/Vtb_cgn_$(u),$(n),+seed=$(n)))))
$(foreach t,$(sort $(TOP_TESTS_SMALL)),$(foreach n,$(SEEDS),$(eval $(call sweep_run,small_$(t),$(BUILD)/top_small/Vtb_top,$(n),\
  +seed=$(n) +test=$(t) +dump=$(BUILD)/sweep/dump/small_$(t)_s$(n)))))

$(foreach u,$(UNIT_TESTS),$(eval .PHONY: sweep-unit-$(u))$(eval sweep-unit-$(u): $(foreach n,$(SEEDS),sweep-run-unit_$(u)-s$(n))))
$(foreach u,$(UNIT_TESTS_PNR),$(eval .PHONY: sweep-unit-$(u)_pnr)$(eval sweep-unit-$(u)_pnr: $(foreach n,$(SEEDS),sweep-run-unit_$(u)_pnr-s$(n))))
$(foreach t,$(sort $(TOP_TESTS_SMALL)),$(eval .PHONY: sweep-top-$(t))$(eval sweep-top-$(t): $(foreach n,$(SEEDS),sweep-run-small_$(t)-s$(n))))

sweep-summary:
	@$(PYTHON) dv/summary.py $(BUILD)/sweep

# Every binary of the test target, for a build step with fewer parallel jobs than the runs
binaries: $(foreach u,$(UNIT_TESTS),$(BUILD)/unit/$(u)/Vtb_cgn_$(u)) $(foreach u,$(UNIT_TESTS_PNR),$(BUILD)/unit_pnr/$(u)/Vtb_cgn_$(u)) $(BUILD)/model/model_selftest \
          $(DMA_BOUNDS) \
          $(if $(strip $(TOP_TESTS_SMALL)),$(BUILD)/top_small/Vtb_top) \
          $(if $(strip $(TOP_TESTS_DEFAULT)),$(BUILD)/top_default/Vtb_top)

MODEL_SRC := $(wildcard dv/model/cgn_model_*.cpp dv/model/*.h)

$(BUILD)/model/model_selftest: $(MODEL_SRC) dv/model/model_selftest.cpp
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O2 -DCGN_MODEL_SELFTEST -Idv/model $(filter-out dv/model/cgn_model_dpi.cpp,$(wildcard dv/model/cgn_model_*.cpp)) \
	  dv/model/model_selftest.cpp -o $@

selftest: $(BUILD)/model/model_selftest
	@mkdir -p $(BUILD)/results
	@$(BUILD)/model/model_selftest > $(BUILD)/results/model_selftest.log 2>&1; \
	  echo $$? > $(BUILD)/results/model_selftest.rc; \
	  echo "model selftest: $$(tail -1 $(BUILD)/results/model_selftest.log)"

numpy: top
	@mkdir -p $(BUILD)/results
	@$(PYTHON) dv/py/check_conv.py $(BUILD)/dump > $(BUILD)/results/numpy_conv.log 2>&1; \
	  echo $$? > $(BUILD)/results/numpy_conv.rc; echo "numpy conv: $$(tail -1 $(BUILD)/results/numpy_conv.log)"
	@$(PYTHON) dv/py/beam_check.py $(BUILD)/dump > $(BUILD)/results/numpy_beam.log 2>&1; \
	  echo $$? > $(BUILD)/results/numpy_beam.rc; echo "numpy beam: $$(tail -1 $(BUILD)/results/numpy_beam.log)"

# -----------------------------------------------------------------------------
# Proofs and mutants
# -----------------------------------------------------------------------------
# One target per proof, so that make -j runs them side by side. SymbiYosys takes its solver jobs from the
# jobserver of make -j.
FORMAL_SBY := $(wildcard formal/*/*.sby)

.PHONY: $(foreach f,$(FORMAL_SBY),formal-run-$(basename $(notdir $(f))))

# Proof file and name
define formal_run
formal-run-$(2):
	@mkdir -p $(BUILD)/formal
	@echo "== sby $(1)"
	@(cd $(dir $(1)) && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$(2) $(2).sby > $(CURDIR)/$(BUILD)/formal/$(2).log 2>&1) \
	  || { tail -20 $(BUILD)/formal/$(2).log; exit 1; }
	@grep -h "DONE (" $(BUILD)/formal/$(2).log
endef
$(foreach f,$(FORMAL_SBY),$(eval $(call formal_run,$(f),$(basename $(notdir $(f))))))

formal: $(foreach f,$(FORMAL_SBY),formal-run-$(basename $(notdir $(f))))
	@echo "formal: every proof passed"

# A build and a run target per mutant, each mutant with its own copy and build folder
MUTANT_IDS := $(shell $(PYTHON) dv/mutants/run.py --list $(MUTANT_UNITS))

.PHONY: $(addprefix mutant-build-,$(MUTANT_IDS)) $(addprefix mutant-run-,$(MUTANT_IDS))

$(foreach m,$(MUTANT_IDS),$(eval mutant-build-$(m): ; @BUILD=$(BUILD) UNROLL_SHORT="$(UNROLL_SHORT)" $(PYTHON) dv/mutants/run.py --build $(m)))
$(foreach m,$(MUTANT_IDS),$(eval mutant-run-$(m): mutant-build-$(m) ; @BUILD=$(BUILD) $(PYTHON) dv/mutants/run.py --run $(m)))

mutants: $(addprefix mutant-run-,$(MUTANT_IDS))
	@BUILD=$(BUILD) $(PYTHON) dv/mutants/run.py --report $(MUTANT_UNITS)

include dv/cov/cov.mk
include syn/syn.mk

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------
# Every check of .ci/run in one graph, so that under make -j a run waits only for its own binary and proofs,
# coverage and mutants fill the cores. Make starts prerequisites in the order given, so the builds at the head
# of the longest chains come first.
VPU_MUTANTS := $(filter $(MUTANT_IDS),$(shell $(PYTHON) dv/mutants/run.py --list vpu))

ci: cov-build-top_small $(BUILD)/top_default/Vtb_top $(BUILD)/top_small/Vtb_top elab \
    $(BUILD)/unit/vpu/Vtb_cgn_vpu cov-build-vpu $(addprefix mutant-run-,$(VPU_MUTANTS)) lint test formal coverage mutants
	@echo "ci: every check passed"

# A build of the vpu testbench holds up to 2.3 GiB (a 1.7 GiB compile beside 0.5 GiB of Verilator), so in CI
# the vpu builds run in two chains, at most two at once, and only after the Yosys elaboration of cgn_top, which
# holds 4.3 GiB. The mutant runs stay outside the chains.
VPU_BUILDS  := $(addprefix mutant-build-,$(VPU_MUTANTS))
every_other  = $(if $(1),$(firstword $(1)) $(call every_other,$(wordlist 3,$(words $(1)),$(1))))
chain        = $(if $(word 2,$(1)),$(eval $(word 2,$(1)): | $(word 1,$(1)))$(call chain,$(wordlist 2,$(words $(1)),$(1))))
ifneq ($(filter ci,$(MAKECMDGOALS)),)
  $(BUILD)/unit/vpu/Vtb_cgn_vpu cov-build-vpu: | elab
  $(call chain,$(BUILD)/unit/vpu/Vtb_cgn_vpu $(call every_other,$(VPU_BUILDS)))
  $(call chain,cov-build-vpu $(call every_other,$(wordlist 2,$(words $(VPU_BUILDS)),$(VPU_BUILDS))))
endif

clean:
	rm -rf $(BUILD)
