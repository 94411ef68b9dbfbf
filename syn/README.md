# Synthesis and layout

## 1 Flow

Every unit is synthesized and laid out on ASAP7 by the stock OpenROAD flow from one configuration (config.mk) and one set of constraints (constraints.sdc). The make variable `UNIT` names the unit, which becomes the top of the whole file list rtl/cgn_top.f as read by the slang front end. A layout run elaborates `Cfg = cgn_pkg::CgnBuildCfg` with `CGN_PNR_BUILD` defined, which is the place-and-route configuration (16 by 16 array, 64 KiB scratchpad). `make synth` leaves `CGN_PNR_BUILD` out, so the same parameter gives the default configuration (64 by 64 array, 1 MiB scratchpad, 16 contexts, two lanes). The defines `SYNTHESIS` and `CGN_ASAP7_MACROS` are always set, so the RAM wrappers map arrays above 4,096 bits onto fakeram and fakeregfile macros. The mapping is given in rtl/lib/cgn_ram_1p_asap7.sv and rtl/lib/cgn_ram_1r1w_asap7.sv.

The flow runs at 400 MHz with the slow corner (WC) for synthesis and both WC and BC for timing. Results are placed under $(BUILD)/pnr/<unit>/ for layout runs, $(BUILD)/syn/<design>/ for full-size synthesis and $(BUILD)/gate/ for the gate-level runs.

## 2 Targets

The top Makefile includes syn.mk and gate.mk, which provide the targets below.

| Target | Variables | Result |
|---|---|---|
| `make pnr` | `UNIT` (default cgn_regs), `PNR_STAGE` (default finish) | Flow run of one unit to the given stage, then the reports of section 4 |
| `make synth` | `SYN_UNITS` (default every unit) | Synthesis at the default configuration and the table of section 7 in $(BUILD)/syn/summary.md |
| `make synth-<unit>` | none | Synthesis and reports of one unit at the default configuration |
| `make syn-report` | `SYN_RUN_UNIT`, `SYN_RUN_DIR` | Reports of an existing run directory |
| `make syn-ramcheck` | none | Macro-mapped RAM wrappers checked against flop models |
| `make gate-netlist` | none | Flow synthesis of cgn_top_pnr (place-and-route configuration) |
| `make gate-smoke` | `JOBS`, `SEED` | The `smoke` top-level test on that netlist in Verilator |
| `make gate-xcheck` | none | Reset of that netlist from X in Icarus Verilog |

`PNR_STAGE` takes any flow target, for example synth, floorplan, place, cts, route or finish. `NUM_CORES` defaults to the number of processors and can be lowered on a shared machine. Every flow run is started under `nice -n 10`, and the targets above run their designs one at a time.

## 3 Constraints

One clock, `core_clk`, is defined on `clk_i` with a period of 2,500 ps and 25 ps of uncertainty. Every other input and every output carries the budgets below, so a channel between two units has 40 percent of the period left for its wiring.

| Delay | Inputs | Outputs |
|---|---|---|
| Maximum | 750 ps | 750 ps |
| Minimum | 20 ps | 0 ps |

Each port meets a register of a neighbouring unit on the same balanced clock tree, so the delays are taken from the clock pin of one of the unit's own flops (`-reference_pin`, the first flop clock pin by name) and carry the unit's clock insertion delay at each corner, 300 to 380 ps at WC in cgn_mtab. The 20 ps minimum input delay is the neighbour's clock-to-output delay less the skew between the two registers. Timed from the clock port, the minimum input delay had to stand in for the insertion delay, and clock tree synthesis of cgn_mtab and cgn_cmd stopped at the hold-buffer limit with 50 ps, and of cgn_cmd again with 150 ps. The minimum and maximum delays are separate commands applied to `all_inputs -no_clocks` and `all_outputs`, so every port except `clk_i` has both, `rst_ni` included. Inputs are driven by a BUFx2 cell and outputs are loaded with 2 fF. The constraints hold no timing exceptions.

Hold is repaired at clock tree synthesis and after global routing on estimated parasitics, at both corners, and not after detailed routing. config.mk therefore sets a 30 ps hold margin (`HOLD_SLACK_MARGIN`), because cgn_mtab ended routing at -7 ps hold at BC without one.

## 4 Reports

A run is reported stage by stage. report.tcl loads the synthesis, floorplan and routed databases (6_final, or 5_route when the run stopped there) and writes a summary beside the run as <unit>_<stage>.rpt, with the five worst setup paths at WC and hold paths at BC in two more files. Parasitics are estimated from placement from stage 3 on and read from SPEF at 6_final, and clocks are propagated from clock tree synthesis on. Each summary gives the cells, registers, macros and areas, and the following fields per corner.

| Field | Meaning |
|---|---|
| Setup, from rst_ni | Worst path from the reset input, mostly recovery at asynchronous pins |
| Setup, data | Worst path to a register, macro input or output, reset excluded |
| Setup, internal | As above, but starting at a register or macro clock pin |
| Hold, data | Worst hold path, reset excluded |
| Setup, failing ends | Number of data endpoints with negative setup slack |
| Setup, buffered | Setup, data after `repair_design`, before placement only |

The reset net and the data nets are unbuffered until placement. The report excludes reset paths from the data lines with a false path of its own, which never reaches the constraints. For the synthesis and floorplan stages it also buffers and resizes its loaded copy with `repair_design`, which has no wires to work with and is never written back, so that logic depth can be told apart from unbuffered fanout. Logic levels count the cells between the launching register (or input) and the endpoint. Cell counts and areas exclude tap, filler and decap cells.

flow_report.py then reads the flow's own synthesis statistics (synth_stat.txt), every stage summary and, after routing, the router's DRC report (5_route_drc.rpt), and prints one line per stage with cells, flops, macros, area, the DRC count and setup and hold slack at WC and BC. It fails on a missing report, on a missing header, corner or field, and on any line it cannot parse. `make pnr`, `make synth` and `make synth-<unit>` call it, and `make synth` uses its `--table` option for section 7.

## 5 Matrix unit at full size

cgn_mxu at 64 by 64 holds 4,096 processing elements, too many to flatten in one synthesis run on the shared machine. It is synthesized in two designs.

1. The row, cgn_mxu_row (64 processing elements with their weight banks, multipliers and partial-sum adders), is synthesized once as a design of its own and taken to floorplan. The flow's `generate_abstract` step writes a LEF and a Liberty timing model per corner (`write_timing_model`) from the floorplan database.
2. cgn_mxu is synthesized with cgn_mxu_row as a black box (`SYNTH_BLACKBOXES`). Its 64 row instances are read as macros with the row's LEF and Liberty models (`CGN_BLOCKS`, `CGN_BLOCK_DIR` in config.mk). synth_blocks.tcl runs the stock synthesis script and then strips the RTL parameters from the block instances in the written netlist, because the OpenROAD netlist reader rejects parameters on cell instances.

The row is timed alone under the constraints of section 3, so its partial-sum input carries the 750 ps input budget although in the array it is driven directly by the previous row's registers. The surrounding logic (input skew and output de-skew chains, accumulators, output buffer and RAM macros) is timed with the row's Liberty model, whose setup and clock-to-output arcs also close the paths from one row into the next. The abstract pins have no shapes, because the row's pins are placed only during placement, so the abstract serves timing and cannot floorplan cgn_mxu. The cells of the whole unit are 64 times those of the row plus those of the rest.

## 6 Vector unit at full size

cgn_vpu at 64 lanes holds 128 requantizers, 64 in post-processing and 64 in the depthwise engine, and is synthesized in three designs in the same way as cgn_mxu.

1. The post-processing lane, cgn_vpu_lane (bias, Booth multiplier, rounding, shift, saturation, table byte select and residual add), is synthesized alone and taken to floorplan for its abstract.
2. The depthwise lane, cgn_vpu_dw_lane (four MACs with 19-bit sums, the shift register to the requantizer, and its own cgn_vpu_lane), is taken the same way.
3. cgn_vpu is synthesized with both lanes as black boxes and reads 64 instances of each as macros. The two abstracts are copied into one folder, $(BUILD)/syn/cgn_vpu_blocks, which is the `CGN_BLOCK_DIR` of this run.

`make synth-cgn_vpu` runs the three designs in turn, and `make synth-cgn_vpu_lane` or `make synth-cgn_vpu_dw_lane` runs one lane alone. The lanes have no Cfg parameter, so they are the same design at both sizes. Each lane is timed alone under the constraints of section 3, so its inputs carry the 750 ps input budget although in cgn_vpu they come from registers and RAM outputs, and the rest of cgn_vpu is timed with the lanes' Liberty models. The whole unit has 64 times the cells of each lane plus those of the rest.

Both lanes meet the clock with margin, as given in the table of section 7. Their worst paths end at the product register of the requantizer (26 logic levels in the depthwise lane, starting at the multiplier input). Writing the product as a radix-4 Booth multiplier took the post-processing lane from 5,425 to 4,969 cells and its slack from +538 to +751 ps, and the depthwise lane from 8,085 to 7,758 cells and from +380 to +502 ps. At 16 lanes the lanes alone are 16 x (4,969 + 7,758) = 203,632 cells, above the 184,988 cells of cgn_mxu at the floorplan of the place-and-route build, before the rest of cgn_vpu is counted.

## 7 Results

`make synth` (NUM_CORES=2) produced the table below from the synthesis stage of each design, at the default configuration and the slow corner. Failing ends count data endpoints with negative setup slack before buffering.

| Unit | Cells | Flops | Macros | Worst setup slack, WC (ps) | Failing ends | Buffered (ps) | Target |
|------|------:|------:|-------:|---------------------------:|-------------:|--------------:|--------|
| cgn_regs | 4,238 | 740 | 0 | +645 | 0 | +645 | `make synth-cgn_regs` |
| cgn_cmd | 28,768 | 5,093 | 0 | +272 | 0 | +272 | `make synth-cgn_cmd` |
| cgn_mtab | 16,860 | 1,910 | 52 | +427 | 0 | +427 | `make synth-cgn_mtab` |
| cgn_sig | 71,623 | 11,929 | 0 | +1,148 | 0 | +1,148 | `make synth-cgn_sig` |
| cgn_dma | 48,778 | 8,755 | 29 | +1,068 | 0 | +1,068 | `make synth-cgn_dma` |
| cgn_spad | 217,878 | 11,246 | 128 | +1,305 | 0 | +1,305 | `make synth-cgn_spad` |
| cgn_mxu_row | 42,719 | 4,032 | 0 | +751 | 0 | +751 | `make synth-cgn_mxu_row` |
| cgn_mxu | 111,306 | 67,607 | 256 | -2,537 | 1811 | +786 | `make synth-cgn_mxu` |
| cgn_vpu_lane | 4,969 | 241 | 0 | +751 | 0 | +751 | `make synth-cgn_vpu_lane` |
| cgn_vpu_dw_lane | 7,758 | 375 | 0 | +502 | 0 | +502 | `make synth-cgn_vpu_dw_lane` |

cgn_mxu counts its 64 row instances among its 256 macros, the other 192 being accumulator and output buffer RAMs. The whole of cgn_mxu therefore has 2,845,322 cells and 325,655 flops (64 rows of 42,719 cells and 4,032 flops, plus 111,306 and 67,607). Its negative slack before buffering comes from unbuffered nets such as `read_tag`, where one INVx1 drives 129 loads and 640 fF. After `repair_design` the worst path has +786 ps.

cgn_seq, cgn_trace and cgn_beam are still being changed and were not synthesized at full size for this table. The two vpu lane rows were run with NUM_CORES=2 by `make synth-cgn_vpu`, whose third design, cgn_vpu with the 128 lanes as macros, had not finished synthesis when the table was written, so the whole of cgn_vpu has no figure yet.

## 8 Gate-level runs

The gate-level runs take the netlist of cgn_top_pnr from the flow's own synthesis (`make gate-netlist`, place-and-route configuration). The netlist measured below was made with the flow's memory limit (`SYNTH_MEMORY_MAX_BITS`) raised to 8,192 bits, because the survivor array of cgn_beam_search was then read as a 4,960-bit memory. The survivors are now separate registers, so the target keeps the flow's limit of 4,096 bits, and it has not been run since. Both targets fail when a tool, the netlist, a cell model or a testbench file is missing, and both run under an address-space cap (`GATE_MEM_LIMIT`, 18 GB by default) to protect the shared machine.

`make gate-smoke` builds tb_gate_top in Verilator. It is tb_top with the netlist in place of the RTL and without the internal monitors, which have no hierarchy to probe, so the scoreboard checks the results in memory as usual. The combinational cells come from the PDK models in $FLOW_HOME/platforms/asap7/verilog/stdcell. The flip-flops come from dv/gate/cgn_gate_flops.v, because Verilator does not evaluate the UDP tables and delayed timing-check nets of the PDK sequential models, and the macros come from rtl/lib/cgn_asap7_macros.sv. The test passes when the testbench reports no failure and at least one pass.

`make gate-xcheck` builds tb_gate_xcheck in Icarus Verilog with every PDK model unchanged, UDP flip-flops included, so that X propagates as in the library. Reset is asserted from time zero, with every flop and macro output still X, for 16 cycles, and released with both buses idle. The AXI valid and ready outputs, the register port's valid, ready and response fields, and the interrupt are checked once in reset and on each of 64 cycles after it. Any unknown bit fails the run.

The cost was measured on the shared machine with NUM_CORES=2, next to a layout run and other builds. The table below gives the figures.

| Step | Result | Time | Peak memory |
|---|---|---|---|
| `make gate-netlist` | 1,389,427 cells, 215 MB netlist | 92.7 min (ABC 70 min) | 5.1 GB |
| `make gate-xcheck`, iverilog | 1.26 GB vvp image | 183 s | 14.4 GB |
| `make gate-xcheck`, vvp | 845 checks, 0 unknown, PASS | 82 s | 5.2 GB |
| `make gate-smoke`, Verilator | Stopped in the front end, no C++ written | 498 s | 13.2 GB |

Synthesis passes the front end and coarse synthesis in about 20 minutes and then hands ABC a single flattened module of 1,343,118 logic nodes. A first gate-xcheck run under a 10 GB cap ran out of memory in iverilog, so the default cap is 18 GB. The Verilator build of gate-smoke held 13.2 GB for most of its run and had written no C++ after 8 minutes, when it was stopped at the end of the session, so the smoke test has not been run on the netlist. Its C++ compile would come on top of that.

## 9 Macro models

rtl/lib/cgn_asap7_macros.sv declares the macros with the pin names of their Liberty views. The flow blackboxes them by name, and the bodies serve simulation with `CGN_ASAP7_MACROS` defined. tb_cgn_ram_asap7.sv compares both wrappers, built from these models, against flop reference models over several array shapes. `make syn-ramcheck` builds and runs it with Verilator.
