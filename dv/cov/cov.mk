# =============================================================================
# cov.mk
# Code coverage of the unit and top-level testbenches
# =============================================================================

COV_DIR     ?= $(BUILD)/cov
VERILATOR   ?= verilator
PYTHON      ?= python3
SEED        ?= 1

# The default build's coverage compile did not finish within an hour here, so coverage runs the small build only
COV_TOP_TESTS_DEFAULT ?=

# A known failure ends in $$fatal and writes no data, so it is left out instead of failing the target
COV_TOP_TESTS_SMALL ?= $(filter-out $(patsubst small_%,%,$(patsubst %_s$(SEED),%,$(KNOWN_FAIL))),$(TOP_TESTS_SMALL))

COV_RUN := VERILATOR="$(VERILATOR)" PYTHON="$(PYTHON)" COV_DIR="$(COV_DIR)" SEED="$(SEED)" VLT="$(VLT)" RTL_F="$(RTL_F)" \
           TOP_TESTS_SMALL="$(COV_TOP_TESTS_SMALL)" TOP_TESTS_DEFAULT="$(COV_TOP_TESTS_DEFAULT)" dv/cov/cov_run.sh

# Builds and runs, each a target so that make -j runs them side by side and a run waits only for its own build
COV_PLAN   := $(shell $(COV_RUN) plan)
COV_BUILDS := $(patsubst build:%,%,$(filter build:%,$(COV_PLAN)))
COV_RUNS   := $(filter run:%,$(COV_PLAN))
cov_field   = $(word $(2),$(subst :, ,$(1)))

.PHONY: coverage cov-prepare $(addprefix cov-build-,$(COV_BUILDS)) $(foreach r,$(COV_RUNS),cov-run-$(call cov_field,$(r),3))

cov-prepare:
	@$(COV_RUN) prepare

$(foreach b,$(COV_BUILDS),$(eval cov-build-$(b): cov-prepare ; @$$(COV_RUN) build $(b)))
$(foreach r,$(COV_RUNS),$(eval cov-run-$(call cov_field,$(r),3): cov-build-$(call cov_field,$(r),2) ; \
  @$$(COV_RUN) run $(call cov_field,$(r),3)))

# Builds without runs still count, because a failed build fails the target
coverage: $(addprefix cov-build-,$(COV_BUILDS)) $(foreach r,$(COV_RUNS),cov-run-$(call cov_field,$(r),3))
	@$(COV_RUN) report
