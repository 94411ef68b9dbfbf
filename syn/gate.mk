# =============================================================================
# gate.mk
# Gate-level runs on the synthesized cgn_top_pnr netlist
# =============================================================================

GATE_DIR      := $(SYN_BUILD)/gate
GATE_RUN      := $(GATE_DIR)/cgn_top_pnr
GATE_NETLIST  := $(GATE_RUN)/results/asap7/cgn_top_pnr/base/1_2_yosys.v
GATE_CANON    := $(GATE_RUN)/results/asap7/cgn_top_pnr/base/1_1_yosys_canonicalize.rtlil
GATE_HIER_TCL := $(abspath syn/gate_hier.tcl)
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB     := $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
                   OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_SEQ      := $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBERTY  := $(addprefix $(GATE_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
                   INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_CELLS    := $(GATE_DIR)/cells/cgn_gate_cells.v
GATE_UDPS     := $(GATE_DIR)/cells/cgn_gate_udps.v
GATE_SPLIT    := $(GATE_DIR)/split
GATE_XSPLIT   := $(GATE_DIR)/xsplit
GATE_PKGS     := rtl/pkg/cgn_axi_pkg.sv rtl/pkg/cgn_pkg.sv
GATE_MACROS   := rtl/lib/cgn_asap7_macros.sv
GATE_TIME     := /usr/bin/time -f "%e s, peak %M KB"

# Address-space cap (KB) on each simulator build and run, which keeps a large
# netlist from pushing the shared machine into swapless memory exhaustion
GATE_MEM_LIMIT ?= 7000000
GATE_ULIMIT    := ulimit -v $(GATE_MEM_LIMIT) &&

# Wall-clock limit (s) on each build and run
GATE_TIMEOUT   ?= 5400
GATE_STOP      := timeout $(GATE_TIMEOUT)

# -----------------------------------------------------------------------------
# Netlist from the flow's synthesis, place-and-route configuration
# -----------------------------------------------------------------------------
# The netlist serves logic simulation only, so ABC maps with a short script
# (gate_abc.script). The flow's timing-driven script spent 10 minutes and its
# area script 4 minutes on each decoder queue, 5 seconds with this one.
gate-netlist:
	@mkdir -p $(GATE_RUN)
	@[ ! $(GATE_CANON) -ot $(GATE_HIER_TCL) ] || rm -f $(GATE_CANON)
	@echo "== synth cgn_top_pnr (place-and-route configuration, unit hierarchy)"
	@$(GATE_TIME) -o $(GATE_RUN)/synth_time.txt $(GATE_STOP) $(ORFS) UNIT=cgn_top_pnr WORK_HOME=$(GATE_RUN) \
	  SYNTH_CANONICALIZE_TCL=$(GATE_HIER_TCL) \
	  SYNTH_SCRIPT=$(abspath syn/gate_synth.tcl) GATE_ABC_SCRIPT=$(abspath syn/gate_abc.script) $(GATE_NETLIST) > $(GATE_RUN)/flow.log 2>&1 \
	  || { tail -30 $(GATE_RUN)/flow.log; exit 1; }
	@test -s $(GATE_NETLIST)
	@echo "synth: $$(cat $(GATE_RUN)/synth_time.txt)"
	@echo "netlist: $$(awk '/design hierarchy/ {top = 1} top && / cells$$/ {print $$1; exit}' \
	  $(GATE_RUN)/reports/asap7/cgn_top_pnr/base/synth_stat.txt) cells"

# -----------------------------------------------------------------------------
# Combinational cells from the Liberty functions
# -----------------------------------------------------------------------------
# Assignments for Verilator and primitives for Icarus. Every pattern of 0, 1
# and X on the inputs of every cell is compared against the PDK model in Icarus.
gate-cells: $(GATE_LIBERTY) $(GATE_COMB) dv/gate/cgn_gate_cells.py
	@mkdir -p $(GATE_DIR)/cells
	@$(PYTHON) dv/gate/cgn_gate_cells.py $(GATE_LIBERTY) -o $(GATE_CELLS).new --udp $(GATE_UDPS).new \
	  --check $(GATE_DIR)/cells/tb_gate_cells.sv
	@cmp -s $(GATE_CELLS).new $(GATE_CELLS) || mv $(GATE_CELLS).new $(GATE_CELLS)
	@cmp -s $(GATE_UDPS).new $(GATE_UDPS) || mv $(GATE_UDPS).new $(GATE_UDPS)
	@iverilog -g2012 -s tb_gate_cells -o $(GATE_DIR)/cells/tb_gate_cells.vvp $(GATE_DIR)/cells/tb_gate_cells.sv \
	  $(GATE_COMB) > $(GATE_DIR)/cells/build.log 2>&1 || { tail -20 $(GATE_DIR)/cells/build.log; exit 1; }
	@vvp -n $(GATE_DIR)/cells/tb_gate_cells.vvp > $(GATE_DIR)/cells/check.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/cells/check.log; exit 1; }
	@grep -qx PASS $(GATE_DIR)/cells/check.log || { tail -20 $(GATE_DIR)/cells/check.log; exit 1; }
	@echo "gate cells: $$(grep -E "cells, [0-9]+ patterns, [0-9]+ mismatches" $(GATE_DIR)/cells/check.log)"

# -----------------------------------------------------------------------------
# smoke test in Verilator
# -----------------------------------------------------------------------------
# Each unit of the netlist is verilated and compiled on its own into a library
# (--lib-create), and the testbench links the libraries. Every Verilator run
# finds its modules one file each in the split folder, so none of them parses
# the whole netlist, and the combinational cells come as assignments.
# Verilator's own --hierarchical mode cannot be used, because it passes the
# testbench and its delays to every block. GATE_BLOCK_JOBS units are built at
# a time.
GATE_UNITS      := cgn_regs cgn_mtab cgn_cmd cgn_dma cgn_sig cgn_spad cgn_seq cgn_mxu cgn_vpu cgn_beam cgn_trace
GATE_BLOCK_JOBS ?= 1
GATE_VFLAGS     := -O1 -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                   -Wno-SPECIFYIGN --x-assign unique --x-initial unique --output-split 20000 \
                   --output-split-cfuncs 500 +define+CGN_ASAP7_MACROS -CFLAGS -O1
GATE_VCELLS     := $(GATE_CELLS) dv/gate/cgn_gate_flops.v $(GATE_MACROS) -y $(GATE_SPLIT) +libext+.v
GATE_SMOKE      := $(GATE_DIR)/smoke
GATE_BLOCKS      = $(basename $(notdir $(wildcard $(addprefix $(GATE_SPLIT)/,$(addsuffix __*.v,$(GATE_UNITS))))))

$(GATE_SPLIT)/cgn_top_pnr.v: $(GATE_NETLIST) $(GATE_CELLS) dv/gate/cgn_gate_split.py
	@$(PYTHON) dv/gate/cgn_gate_split.py $(GATE_NETLIST) -o $(GATE_SPLIT) --cells $(GATE_CELLS)

$(GATE_SMOKE)/%.built: $(GATE_SPLIT)/cgn_top_pnr.v dv/gate/cgn_gate_flops.v $(GATE_MACROS)
	@mkdir -p $(GATE_SMOKE)
	@echo "== verilator $*"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_SMOKE)/$*.time $(GATE_STOP) $(VERILATOR) --cc --build $(GATE_VFLAGS) \
	  $(GATE_VCELLS) $(GATE_SPLIT)/$*.v --top-module $* --lib-create $* -Mdir $(GATE_SMOKE)/$* \
	  > $(GATE_SMOKE)/$*.log 2>&1 || { tail -30 $(GATE_SMOKE)/$*.log; exit 1; }
	@echo "$*: $$(cat $(GATE_SMOKE)/$*.time)"
	@touch $@

gate-blocks: $(addprefix $(GATE_SMOKE)/,$(addsuffix .built,$(GATE_BLOCKS)))
	@[ -n "$(GATE_BLOCKS)" ] || { echo "no unit modules in $(GATE_SPLIT)"; exit 1; }

gate-smoke-run:
	@echo "== verilator tb_gate_top"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_SMOKE)/build_time.txt $(GATE_STOP) $(VERILATOR) --binary --timing \
	  $(GATE_VFLAGS) -Idv/model -Idv/tb $(GATE_PKGS) dv/tb/cgn_tb_if.sv dv/tb/cgn_tb_pkg.sv $(GATE_VCELLS) \
	  $(foreach block,$(GATE_BLOCKS),$(GATE_SMOKE)/$(block)/$(block).sv $(GATE_SMOKE)/$(block)/lib$(block).a) \
	  dv/gate/tb_gate_top.sv $(wildcard dv/model/cgn_*.cpp) --top-module tb_gate_top -Mdir $(GATE_SMOKE)/top \
	  > $(GATE_SMOKE)/build.log 2>&1 || { tail -30 $(GATE_SMOKE)/build.log; exit 1; }
	@echo "build: $$(cat $(GATE_SMOKE)/build_time.txt)"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_SMOKE)/run_time.txt $(GATE_STOP) $(GATE_SMOKE)/top/Vtb_gate_top $(VRUN) \
	  +verilator+seed+$(SEED) +seed=$(SEED) +test=smoke > $(GATE_SMOKE)/smoke.log 2>&1 \
	  || { tail -20 $(GATE_SMOKE)/smoke.log; exit 1; }
	@echo "run: $$(cat $(GATE_SMOKE)/run_time.txt)"
	@grep -E "^[0-9]+ passed, 0 failed" $(GATE_SMOKE)/smoke.log | grep -qv "^0 passed" \
	  || { tail -20 $(GATE_SMOKE)/smoke.log; exit 1; }
	@echo "gate smoke: $$(grep -E "passed, [0-9]+ failed" $(GATE_SMOKE)/smoke.log | tail -1)"

# The block list is read from the split folder, so each step is a make of its own
gate-smoke: gate-netlist gate-cells dv/gate/tb_gate_top.sv
	@$(MAKE) --no-print-directory $(GATE_SPLIT)/cgn_top_pnr.v
	@$(MAKE) --no-print-directory -j $(GATE_BLOCK_JOBS) gate-blocks
	@$(MAKE) --no-print-directory gate-smoke-run

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
# The netlist is split again with its combinational cells as primitives of the
# Liberty functions, which gate-cells has shown to treat X exactly as the PDK
# models do. Written as assignments, the netlist took iverilog past 7 GB. The
# flip-flops are the PDK models with their UDP tables.
$(GATE_XSPLIT)/cgn_top_pnr.v: $(GATE_NETLIST) $(GATE_CELLS) $(GATE_UDPS) dv/gate/cgn_gate_split.py
	@$(PYTHON) dv/gate/cgn_gate_split.py $(GATE_NETLIST) -o $(GATE_XSPLIT) --cells $(GATE_CELLS) \
	  --primitives $(GATE_UDPS)

gate-xcheck: gate-netlist gate-cells $(GATE_SEQ) dv/gate/tb_gate_xcheck.sv
	@$(MAKE) --no-print-directory $(GATE_XSPLIT)/cgn_top_pnr.v
	@mkdir -p $(GATE_DIR)/xcheck
	@echo "== iverilog tb_gate_xcheck"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_DIR)/xcheck/build_time.txt $(GATE_STOP) iverilog -g2012 \
	  -DCGN_ASAP7_MACROS -s tb_gate_xcheck -o $(GATE_DIR)/xcheck/tb_gate_xcheck.vvp rtl/pkg/cgn_axi_pkg.sv \
	  $(GATE_SEQ) $(GATE_UDPS) $(GATE_MACROS) -y $(GATE_XSPLIT) -Y .v dv/gate/tb_gate_xcheck.sv \
	  > $(GATE_DIR)/xcheck/build.log 2>&1 || { tail -30 $(GATE_DIR)/xcheck/build.log; exit 1; }
	@echo "build: $$(cat $(GATE_DIR)/xcheck/build_time.txt)"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_DIR)/xcheck/run_time.txt $(GATE_STOP) vvp -n \
	  $(GATE_DIR)/xcheck/tb_gate_xcheck.vvp > $(GATE_DIR)/xcheck/xcheck.log 2>&1 \
	  || { tail -30 $(GATE_DIR)/xcheck/xcheck.log; exit 1; }
	@echo "run: $$(cat $(GATE_DIR)/xcheck/run_time.txt)"
	@grep -qx PASS $(GATE_DIR)/xcheck/xcheck.log || { tail -30 $(GATE_DIR)/xcheck/xcheck.log; exit 1; }
	@echo "gate xcheck: $$(grep -E "checks, [0-9]+ unknown" $(GATE_DIR)/xcheck/xcheck.log)"

.PHONY: gate-netlist gate-cells gate-blocks gate-smoke-run gate-smoke gate-xcheck
.NOTPARALLEL: synth gate-smoke gate-xcheck
