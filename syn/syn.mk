# =============================================================================
# syn.mk
# Synthesis, layout and gate-level targets on the OpenROAD flow
# =============================================================================

SYN_MK      := $(lastword $(MAKEFILE_LIST))
FLOW_HOME   ?= /opt/orfs/flow
BUILD       ?= build
PYTHON      ?= python3
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_REPORT  := $(abspath syn/report.tcl)
SYN_BUILD   := $(abspath $(BUILD))

# Unit for make pnr, and the stage it stops at (finish runs to GDS)
UNIT        ?= cgn_regs
PNR_STAGE   ?= finish

# Designs for make synth, all at the default configuration. The whole of
# cgn_top at full size does not synthesize within the hour on one machine, so
# the units are taken one at a time.
SYN_UNITS   ?= cgn_regs cgn_cmd cgn_mtab cgn_sig cgn_dma cgn_spad cgn_mxu \
               cgn_seq cgn_trace cgn_beam cgn_vpu

ORFS = nice -n 10 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Summary of every stage a run has reached (synthesis, floorplan, clock tree,
# global route, route), then the checked digest of flow_report.py. A report is
# kept while it is newer than its stage and than report.tcl and holds every
# line flow_report.py needs.
SYN_FLOW_STAGES := 1_synth 2_floorplan 3_place 4_cts 5_1_grt 5_route 6_final

# Arguments: unit, run folder, flow variables, and the stop stage, after which
# any stage is left alone (every stage when none is given)
define syn_stage_reports
	@set -e; results=$(2)/results/asap7/$(1)/base; stopped=; \
	for stage in $(SYN_FLOW_STAGES); do \
	  [ -z "$$stopped" ] || break; \
	  [ $$stage != "$(4)" ] || stopped=1; \
	  report=$(2)/$(1)_$$stage.rpt; \
	  [ $$stage != 3_place ] && [ -f $$results/$$stage.odb ] || continue; \
	  [ $$stage != 5_route ] || [ -n "$$stopped" ] || [ ! -f $$results/6_final.odb ] || continue; \
	  if [ $$report -nt $$results/$$stage.odb ] && [ ! $(SYN_REPORT) -nt $$report ] \
	    && $(PYTHON) syn/flow_report.py --summary $$report > /dev/null 2>&1; then continue; fi; \
	  $(ORFS) UNIT=$(1) WORK_HOME=$(2) $(3) run RUN_SCRIPT=$(SYN_REPORT) \
	    CGN_STAGE=$$stage CGN_REPORT=$$report > $(2)/report_$$stage.log 2>&1 \
	    || { tail -20 $(2)/report_$$stage.log; rm -f $$report; exit 1; }; \
	done
endef

# Arguments as above, then the options of flow_report.py. A layout (--layout)
# is judged on timing from clock tree synthesis on, routing and DRC, and a
# synthesis run only on complete reports.
define syn_report
	$(call syn_stage_reports,$(1),$(2),$(3),$(4))
	@$(PYTHON) syn/flow_report.py $(5) $(if $(4),--stop $(4)) $(2)
endef

# SYN_RUN_CHECK is layout or synthesis
SYN_RUN_CHECK ?= layout
SYN_RUN_STOP  ?=

syn-report:
	@[ "$(SYN_RUN_CHECK)" = layout ] || [ "$(SYN_RUN_CHECK)" = synthesis ] \
	  || { echo "SYN_RUN_CHECK must be layout or synthesis"; exit 1; }
	$(call syn_report,$(SYN_RUN_UNIT),$(SYN_RUN_DIR),$(SYN_RUN_ARGS),$(SYN_RUN_STOP),$(if $(filter layout,$(SYN_RUN_CHECK)),--layout))

# -----------------------------------------------------------------------------
# Full-size synthesis and timing
# -----------------------------------------------------------------------------
# cgn_mxu at 64 x 64 is too large to flatten. The row is synthesized once as a
# design of its own, taken to floorplan for an abstract (LEF and a Liberty
# model per corner), and the rest of cgn_mxu instances it 64 times as a macro.
SYN_ROW         := cgn_mxu_row
SYN_ROW_RESULTS := $(SYN_BUILD)/syn/$(SYN_ROW)/results/asap7/$(SYN_ROW)/base
SYN_RUNS        := $(patsubst cgn_mxu,$(SYN_ROW) cgn_mxu,$(SYN_UNITS))

SYN_GOAL_$(SYN_ROW)   := floorplan
SYN_ARGS_cgn_mxu      := CGN_BLOCKS=$(SYN_ROW) CGN_BLOCK_DIR=$(SYN_ROW_RESULTS)

# cgn_vpu at 64 lanes is taken the same way. Its two lane designs, the
# post-processing lane and the depthwise lane, are built alone to floorplan and
# their abstracts gathered in one folder, from which cgn_vpu reads all 128
# lanes as macros. The lanes have no Cfg parameter to override.
SYN_VPU_LANES  := cgn_vpu_lane cgn_vpu_dw_lane
SYN_VPU_BLOCKS := $(SYN_BUILD)/syn/cgn_vpu_blocks
SYN_RUNS       := $(patsubst cgn_vpu,$(SYN_VPU_LANES) cgn_vpu,$(SYN_RUNS))

$(foreach lane,$(SYN_VPU_LANES),$(eval SYN_GOAL_$(lane) := floorplan))
SYN_ARGS_cgn_vpu := CGN_BLOCKS="$(SYN_VPU_LANES)" CGN_BLOCK_DIR=$(SYN_VPU_BLOCKS)

define syn_run
	@mkdir -p $(SYN_BUILD)/syn/$(1)
	@echo "== synth $(1) (default configuration)"
	@$(ORFS) UNIT=$(1) CGN_VARIANT=full WORK_HOME=$(SYN_BUILD)/syn/$(1) $(SYN_ARGS_$(1)) \
	  $(or $(SYN_GOAL_$(1)),synth) > $(SYN_BUILD)/syn/$(1)/flow.log 2>&1 \
	  || { tail -30 $(SYN_BUILD)/syn/$(1)/flow.log; exit 1; }
endef

synth: $(addprefix synth-,$(SYN_UNITS))
	@$(PYTHON) syn/flow_report.py --table $(addprefix $(SYN_BUILD)/syn/,$(SYN_RUNS)) \
	  | tee $(SYN_BUILD)/syn/summary.md

synth-%:
	$(call syn_run,$*)
	$(call syn_report,$*,$(SYN_BUILD)/syn/$*,CGN_VARIANT=full $(SYN_ARGS_$*))

synth-cgn_mxu: synth-$(SYN_ROW)

synth-$(SYN_ROW):
	$(call syn_run,$(SYN_ROW))
	@[ $(SYN_ROW_RESULTS)/$(SYN_ROW).lef -nt $(SYN_ROW_RESULTS)/2_floorplan.odb ] \
	  || $(ORFS) UNIT=$(SYN_ROW) CGN_VARIANT=full WORK_HOME=$(SYN_BUILD)/syn/$(SYN_ROW) \
	  ABSTRACT_SOURCE=2_floorplan do-generate_abstract > $(SYN_BUILD)/syn/$(SYN_ROW)/abstract.log 2>&1 \
	  || { tail -30 $(SYN_BUILD)/syn/$(SYN_ROW)/abstract.log; exit 1; }
	$(call syn_report,$(SYN_ROW),$(SYN_BUILD)/syn/$(SYN_ROW),CGN_VARIANT=full)

synth-cgn_vpu: $(addprefix synth-,$(SYN_VPU_LANES))

$(addprefix synth-,$(SYN_VPU_LANES)): synth-%:
	$(call syn_run,$*)
	@results=$(SYN_BUILD)/syn/$*/results/asap7/$*/base; \
	[ $$results/$*.lef -nt $$results/2_floorplan.odb ] \
	  || $(ORFS) UNIT=$* CGN_VARIANT=full WORK_HOME=$(SYN_BUILD)/syn/$* $(SYN_ARGS_$*) \
	  ABSTRACT_SOURCE=2_floorplan do-generate_abstract > $(SYN_BUILD)/syn/$*/abstract.log 2>&1 \
	  || { tail -30 $(SYN_BUILD)/syn/$*/abstract.log; exit 1; }; \
	mkdir -p $(SYN_VPU_BLOCKS); \
	cp $$results/$*.lef $$results/$*_WC.lib $$results/$*_BC.lib $(SYN_VPU_BLOCKS)/
	$(call syn_report,$*,$(SYN_BUILD)/syn/$*,CGN_VARIANT=full $(SYN_ARGS_$*))

# -----------------------------------------------------------------------------
# Place and route of one unit
# -----------------------------------------------------------------------------
# Units above about 40,000 cells are laid out as parts. Each block below is a
# make pnr run of its own, and the rest of the unit reads it as a macro from
# the abstract of its run at PNR_BLOCK_STAGE.
PNR_BLOCKS_cgn_mxu  := cgn_mxu_row cgn_mxu_acc
PNR_BLOCKS_cgn_vpu  := cgn_vpu_lane cgn_vpu_dw_lane
PNR_BLOCKS_cgn_beam := cgn_beam_search cgn_beam_queue
PNR_BLOCKS_cgn_dma  := cgn_dma_tile cgn_dma_wr
PNR_BLOCKS_cgn_spad := cgn_spad_win
PNR_BLOCKS_cgn_sig  := cgn_sig_hist
PNR_PARTED          := cgn_mxu cgn_vpu cgn_beam cgn_dma cgn_spad cgn_sig

$(foreach unit,$(PNR_PARTED),$(foreach block,$(PNR_BLOCKS_$(unit)),$(eval PNR_OWNER_$(block) := $(unit))))

PNR_BLOCK_STAGE ?= finish

# With PNR_BLOCK_KEEP=1 a block is taken as its run left it and never run
# again. Its flow would otherwise rerun it from synthesis whenever any RTL file
# is newer than its results, as in a new worktree
PNR_BLOCK_KEEP  ?= 0

PNR_ABSTRACT_place  := 3_place
PNR_ABSTRACT_cts    := 4_cts
PNR_ABSTRACT_route  := 5_route
PNR_ABSTRACT_finish := 6_final

PNR_OWNER     := $(PNR_OWNER_$(UNIT))
PNR_BLOCKS    := $(PNR_BLOCKS_$(UNIT))
PNR_BLOCK_DIR := $(SYN_BUILD)/pnr/$(UNIT)_blocks
PNR_ARGS      := $(if $(PNR_BLOCKS),CGN_BLOCKS="$(PNR_BLOCKS)" CGN_BLOCK_DIR=$(PNR_BLOCK_DIR)) \
                 $(if $(PNR_OWNER),CGN_BLOCK_OF=$(PNR_OWNER))

# Last flow stage of each PNR_STAGE. The verdict leaves out any later stage
# that an earlier run left behind, so only a finish run can pass.
PNR_STOP_synth     := 1_synth
PNR_STOP_floorplan := 2_floorplan
PNR_STOP_place     := 3_place
PNR_STOP_cts       := 4_cts
PNR_STOP_grt       := 5_1_grt
PNR_STOP_route     := 5_route
PNR_STOP_finish    := 6_final

# Flow variables of a block run
pnr_block_args = CGN_BLOCK_OF=$(PNR_OWNER_$(1))

# A unit in parts passes only with every block passing, so the blocks' runs
# are judged again beside its own
PNR_VERDICT := --layout $(foreach block,$(PNR_BLOCKS),--block $(SYN_BUILD)/pnr/$(block))

pnr: $(addprefix pnr-block-,$(PNR_BLOCKS))
	@[ -n "$(PNR_STOP_$(PNR_STAGE))" ] \
	  || { echo "PNR_STAGE must be synth, floorplan, place, cts, grt, route or finish"; exit 1; }
	@mkdir -p $(SYN_BUILD)/pnr/$(UNIT)
	@echo "== pnr $(UNIT) to $(PNR_STAGE) (place-and-route configuration)"
	@$(ORFS) UNIT=$(UNIT) WORK_HOME=$(SYN_BUILD)/pnr/$(UNIT) $(PNR_ARGS) $(PNR_STAGE) \
	  > $(SYN_BUILD)/pnr/$(UNIT)/flow.log 2>&1 || { tail -30 $(SYN_BUILD)/pnr/$(UNIT)/flow.log; exit 1; }
	$(call syn_report,$(UNIT),$(SYN_BUILD)/pnr/$(UNIT),$(PNR_ARGS),$(PNR_STOP_$(PNR_STAGE)),$(PNR_VERDICT))

# The abstract is written again whenever its source stage is newer or another
# stage is asked for. A floorplan has no pins placed, so place is the earliest.
# A kept block gets its reports refreshed, and is judged with the unit.
$(addprefix pnr-block-,$(PNR_BLOCKS)): pnr-block-%:
	@[ -n "$(PNR_ABSTRACT_$(PNR_BLOCK_STAGE))" ] \
	  || { echo "PNR_BLOCK_STAGE must be place, cts, route or finish"; exit 1; }
	@stage=$(SYN_BUILD)/pnr/$*/results/asap7/$*/base/$(PNR_ABSTRACT_$(PNR_BLOCK_STAGE)).odb; \
	if [ "$(PNR_BLOCK_KEEP)" != 1 ]; then \
	  $(MAKE) --no-print-directory pnr UNIT=$* PNR_STAGE=$(PNR_BLOCK_STAGE); \
	elif [ -f $$stage ]; then echo "== $* kept at $(PNR_ABSTRACT_$(PNR_BLOCK_STAGE))"; \
	else echo "$$stage is missing and PNR_BLOCK_KEEP is set"; exit 1; fi
	$(if $(filter 1,$(PNR_BLOCK_KEEP)),$(call syn_stage_reports,$*,$(SYN_BUILD)/pnr/$*,$(call pnr_block_args,$*)))
	@set -e; run=$(SYN_BUILD)/pnr/$*; results=$$run/results/asap7/$*/base; \
	stem=$(PNR_ABSTRACT_$(PNR_BLOCK_STAGE)); \
	if [ ! $$results/$*.lef -nt $$results/$$stem.odb ] || [ "$$(cat $$run/abstract.stage 2>/dev/null)" != $$stem ]; then \
	  echo "== abstract of $* from $$stem"; \
	  $(ORFS) UNIT=$* WORK_HOME=$$run $(call pnr_block_args,$*) ABSTRACT_SOURCE=$$stem \
	    do-generate_abstract > $$run/abstract.log 2>&1 || { tail -30 $$run/abstract.log; exit 1; }; \
	  echo $$stem > $$run/abstract.stage; \
	fi; \
	mkdir -p $(PNR_BLOCK_DIR); \
	cp -p $$results/$*.lef $$results/$*_WC.lib $$results/$*_BC.lib $(PNR_BLOCK_DIR)/; \
	if [ $$stem = 6_final ]; then cp -p $$results/6_final.gds $(PNR_BLOCK_DIR)/$*.gds; \
	else rm -f $(PNR_BLOCK_DIR)/$*.gds; fi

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

.PHONY: synth syn-report pnr $(addprefix pnr-block-,$(PNR_BLOCKS)) syn-ramcheck

include syn/gate.mk
