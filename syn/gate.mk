# =============================================================================
# gate.mk
# Gate-level runs on the synthesized cgn_top_pnr netlist
# =============================================================================

GATE_DIR      := $(SYN_BUILD)/gate
GATE_RUN      := $(GATE_DIR)/cgn_top_pnr
GATE_NETLIST  := $(GATE_RUN)/results/asap7/cgn_top_pnr/base/1_2_yosys.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB     := $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
                   OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_SEQ      := $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_PKGS     := rtl/pkg/cgn_axi_pkg.sv rtl/pkg/cgn_pkg.sv
GATE_MACROS   := rtl/lib/cgn_asap7_macros.sv
GATE_TIME     := /usr/bin/time -f "%e s, peak %M KB"

# Address-space cap (KB) on each simulator build and run, which keeps a large
# netlist from pushing the shared machine into swapless memory exhaustion
GATE_MEM_LIMIT ?= 18000000
GATE_ULIMIT    := ulimit -v $(GATE_MEM_LIMIT) &&

# -----------------------------------------------------------------------------
# Netlist from the flow's synthesis, place-and-route configuration
# -----------------------------------------------------------------------------
gate-netlist:
	@mkdir -p $(GATE_RUN)
	@echo "== synth cgn_top_pnr (place-and-route configuration)"
	@$(GATE_TIME) -o $(GATE_RUN)/synth_time.txt $(ORFS) UNIT=cgn_top_pnr WORK_HOME=$(GATE_RUN) \
	  $(GATE_NETLIST) > $(GATE_RUN)/flow.log 2>&1 \
	  || { tail -30 $(GATE_RUN)/flow.log; exit 1; }
	@test -s $(GATE_NETLIST)
	@echo "netlist: $$(grep -m1 -E '^ +[0-9]+ +[0-9.E+]+ cells$$' \
	  $(GATE_RUN)/reports/asap7/cgn_top_pnr/base/synth_stat.txt | awk '{print $$1}') cells"

# -----------------------------------------------------------------------------
# smoke test in Verilator
# -----------------------------------------------------------------------------
GATE_VFLAGS := --binary --timing -O1 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-SPECIFYIGN \
               --x-assign unique --x-initial unique --output-split-cfuncs 500 +define+CGN_ASAP7_MACROS

gate-smoke: gate-netlist $(GATE_COMB) dv/gate/cgn_gate_flops.v dv/gate/tb_gate_top.sv
	@mkdir -p $(GATE_DIR)/smoke
	@echo "== verilator tb_gate_top"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_DIR)/smoke/build_time.txt $(VERILATOR) $(GATE_VFLAGS) \
	  -Idv/model -Idv/tb $(GATE_PKGS) dv/tb/cgn_tb_if.sv dv/tb/cgn_tb_pkg.sv \
	  $(GATE_COMB) dv/gate/cgn_gate_flops.v $(GATE_MACROS) $(GATE_NETLIST) dv/gate/tb_gate_top.sv \
	  $(wildcard dv/model/cgn_*.cpp) -CFLAGS -O1 --top-module tb_gate_top -Mdir $(GATE_DIR)/smoke \
	  > $(GATE_DIR)/smoke/build.log 2>&1 || { tail -30 $(GATE_DIR)/smoke/build.log; exit 1; }
	@echo "build: $$(cat $(GATE_DIR)/smoke/build_time.txt)"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_DIR)/smoke/run_time.txt $(GATE_DIR)/smoke/Vtb_gate_top $(VRUN) +verilator+seed+$(SEED) \
	  +seed=$(SEED) +test=smoke > $(GATE_DIR)/smoke/smoke.log 2>&1 || { tail -20 $(GATE_DIR)/smoke/smoke.log; exit 1; }
	@echo "run: $$(cat $(GATE_DIR)/smoke/run_time.txt)"
	@grep -E "^[0-9]+ passed, 0 failed" $(GATE_DIR)/smoke/smoke.log | grep -qv "^0 passed" \
	  || { tail -20 $(GATE_DIR)/smoke/smoke.log; exit 1; }
	@echo "gate smoke: $$(grep -E "passed, [0-9]+ failed" $(GATE_DIR)/smoke/smoke.log | tail -1)"

# -----------------------------------------------------------------------------
# Reset from X in Icarus, with the PDK cell models unchanged
# -----------------------------------------------------------------------------
gate-xcheck: gate-netlist $(GATE_COMB) $(GATE_SEQ) dv/gate/tb_gate_xcheck.sv
	@mkdir -p $(GATE_DIR)/xcheck
	@echo "== iverilog tb_gate_xcheck"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_DIR)/xcheck/build_time.txt iverilog -g2012 -DCGN_ASAP7_MACROS -s tb_gate_xcheck \
	  -o $(GATE_DIR)/xcheck/tb_gate_xcheck.vvp rtl/pkg/cgn_axi_pkg.sv $(GATE_COMB) $(GATE_SEQ) \
	  $(GATE_MACROS) $(GATE_NETLIST) dv/gate/tb_gate_xcheck.sv \
	  > $(GATE_DIR)/xcheck/build.log 2>&1 || { tail -30 $(GATE_DIR)/xcheck/build.log; exit 1; }
	@echo "build: $$(cat $(GATE_DIR)/xcheck/build_time.txt)"
	@$(GATE_ULIMIT) $(GATE_TIME) -o $(GATE_DIR)/xcheck/run_time.txt vvp -n $(GATE_DIR)/xcheck/tb_gate_xcheck.vvp \
	  > $(GATE_DIR)/xcheck/xcheck.log 2>&1 || { tail -30 $(GATE_DIR)/xcheck/xcheck.log; exit 1; }
	@echo "run: $$(cat $(GATE_DIR)/xcheck/run_time.txt)"
	@grep -qx PASS $(GATE_DIR)/xcheck/xcheck.log || { tail -30 $(GATE_DIR)/xcheck/xcheck.log; exit 1; }
	@echo "gate xcheck: $$(grep -E "checks, [0-9]+ unknown" $(GATE_DIR)/xcheck/xcheck.log)"

.PHONY: gate-netlist gate-smoke gate-xcheck
.NOTPARALLEL: synth gate-smoke gate-xcheck
