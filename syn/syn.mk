# =============================================================================
# syn.mk
# Synthesis and layout targets on the OpenROAD flow
# =============================================================================

SYN_MK      := $(lastword $(MAKEFILE_LIST))
FLOW_HOME   ?= /opt/orfs/flow
BUILD       ?= build
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_REPORT  := $(abspath syn/report.tcl)
SYN_BUILD   := $(abspath $(BUILD))

# Unit for make pnr, and the stage it stops at (finish runs to GDS)
UNIT        ?= cgn_regs
PNR_STAGE   ?= finish

# Designs for make synth, all at the default configuration. The whole of
# cgn_top at full size does not synthesize within the hour on one machine, so
# the units are taken one at a time. SYN_UNITS=cgn_top selects the whole design.
SYN_UNITS   ?= cgn_regs cgn_cmd cgn_mtab cgn_seq cgn_sig cgn_dma cgn_trace cgn_beam \
               cgn_vpu cgn_spad cgn_mxu

ORFS = nice -n 10 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG)

# Report of the latest result of a run, in the run's own directory
define syn_report
	@stage=$$(ls $(2)/results/asap7/$(1)/base/ 2>/dev/null \
	  | sed -n 's/^\([1-6]_[a-z]*\)\.odb$$/\1/p' | sort | tail -1); \
	$(ORFS) UNIT=$(1) WORK_HOME=$(2) $(3) run RUN_SCRIPT=$(SYN_REPORT) \
	  CGN_STAGE=$$stage CGN_REPORT=$(2)/$(1)_$$stage.rpt > $(2)/report.log 2>&1 \
	  || { tail -20 $(2)/report.log; exit 1; }; \
	cat $(2)/$(1)_$$stage.rpt
endef

# -----------------------------------------------------------------------------
# Full-size synthesis and timing
# -----------------------------------------------------------------------------
synth:
	@set -e; for u in $(SYN_UNITS); do \
	  mkdir -p $(SYN_BUILD)/syn/$$u; \
	  echo "== synth $$u (default configuration)"; \
	  $(ORFS) UNIT=$$u CGN_VARIANT=full WORK_HOME=$(SYN_BUILD)/syn/$$u synth \
	    > $(SYN_BUILD)/syn/$$u/flow.log 2>&1 || { tail -30 $(SYN_BUILD)/syn/$$u/flow.log; exit 1; }; \
	  $(MAKE) --no-print-directory -f $(SYN_MK) BUILD=$(BUILD) syn-report SYN_RUN_UNIT=$$u SYN_RUN_DIR=$(SYN_BUILD)/syn/$$u \
	    SYN_RUN_ARGS=CGN_VARIANT=full; \
	done

syn-report:
	$(call syn_report,$(SYN_RUN_UNIT),$(SYN_RUN_DIR),$(SYN_RUN_ARGS))

# -----------------------------------------------------------------------------
# Place and route of one unit
# -----------------------------------------------------------------------------
pnr:
	@mkdir -p $(SYN_BUILD)/pnr/$(UNIT)
	@echo "== pnr $(UNIT) to $(PNR_STAGE) (place-and-route configuration)"
	@$(ORFS) UNIT=$(UNIT) WORK_HOME=$(SYN_BUILD)/pnr/$(UNIT) $(PNR_STAGE) \
	  > $(SYN_BUILD)/pnr/$(UNIT)/flow.log 2>&1 || { tail -30 $(SYN_BUILD)/pnr/$(UNIT)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory -f $(SYN_MK) BUILD=$(BUILD) syn-report SYN_RUN_UNIT=$(UNIT) SYN_RUN_DIR=$(SYN_BUILD)/pnr/$(UNIT)

# -----------------------------------------------------------------------------
# Macro models against flop references
# -----------------------------------------------------------------------------
SYN_RAM_FILES := rtl/lib/cgn_asap7_macros.sv rtl/lib/cgn_ram_1p_asap7.sv rtl/lib/cgn_ram_1r1w_asap7.sv

syn-ramcheck:
	@mkdir -p $(SYN_BUILD)/syn/ramcheck
	@verilator --binary --timing -Wall --assert +define+CGN_ASAP7_MACROS $(SYN_RAM_FILES) \
	  syn/tb_cgn_ram_asap7.sv --top-module tb_cgn_ram_asap7 -Mdir $(SYN_BUILD)/syn/ramcheck \
	  > $(SYN_BUILD)/syn/ramcheck/build.log 2>&1 || { tail -20 $(SYN_BUILD)/syn/ramcheck/build.log; exit 1; }
	@$(SYN_BUILD)/syn/ramcheck/Vtb_cgn_ram_asap7 | grep -E "^(PASS|FAIL)"

.PHONY: synth syn-report pnr syn-ramcheck
