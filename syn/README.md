# Synthesis and layout

## 1 Flow

Every unit is synthesized and laid out on ASAP7 by the stock OpenROAD flow from one configuration (config.mk) and one set of constraints (constraints.sdc). The flow reads the whole file list rtl/cgn_top.f with the slang front end, and the unit named by `UNIT` becomes the top. A unit run always elaborates `Cfg = cgn_pkg::CgnBuildCfg`, which is the place-and-route configuration (16 by 16 array, 64 KiB scratchpad) because `CGN_PNR_BUILD` is defined. The defines `SYNTHESIS` and `CGN_ASAP7_MACROS` are also set, so the RAM wrappers map arrays above 4,096 bits onto fakeram and fakeregfile macros. The mapping is given in rtl/lib/cgn_ram_1p_asap7.sv and rtl/lib/cgn_ram_1r1w_asap7.sv.

The flow runs at 400 MHz with the slow corner (WC) for synthesis and both WC and BC for timing. Flow results are placed under build/pnr/<unit>/ and full-size synthesis results under build/syn/<design>/.

## 2 Targets

The top Makefile includes syn.mk, which provides the targets below.

| Target | Variables | Result |
|---|---|---|
| `make pnr` | `UNIT` (default cgn_regs), `PNR_STAGE` (default finish) | Flow run of one unit to the given stage, then a summary report |
| `make synth` | `SYN_UNITS` (default every unit) | Synthesis at the default configuration, then a summary report per design |
| `make syn-ramcheck` | none | Macro-mapped RAM wrappers checked against flop models |
| `make syn-report` | `SYN_RUN_UNIT`, `SYN_RUN_DIR` | Summary of the latest stage found in a run directory |

`make synth` takes the units one at a time because the whole of cgn_top at full size (64 by 64 array) does not synthesize within the hour on one machine. `PNR_STAGE` takes any flow target, for example synth, floorplan, place, cts, route or finish. `NUM_CORES` defaults to the number of processors and can be lowered on a shared machine. Every flow run is started under `nice -n 10`.

## 3 Constraints

One clock, `core_clk`, is defined on `clk_i` with a period of 2,500 ps and 25 ps of uncertainty. Every other input and every output carries the budgets below, so a channel between two units has 40 percent of the period left for its wiring.

| Delay | Inputs | Outputs |
|---|---|---|
| Maximum | 750 ps | 750 ps |
| Minimum | 50 ps | 0 ps |

Inputs are driven by a BUFx2 cell and outputs are loaded with 2 fF. The constraints hold no timing exceptions.

## 4 Summary report

The summary (report.tcl) is written beside the run as <unit>_<stage>.rpt, with the five worst setup paths at WC and hold paths at BC in two more files. It gives the following fields per corner.

| Field | Meaning |
|---|---|
| Setup, from rst_ni | Worst path from the reset input, mostly recovery at asynchronous pins |
| Setup, data | Worst path to a register, macro input or output, reset excluded |
| Setup, internal | As above, but starting at a register or macro clock pin |
| Hold, data | Worst hold path, reset excluded |
| Setup, failing ends | Number of endpoints with negative setup slack |

Before placement the reset net is unbuffered, so the reset line is pessimistic until clock tree synthesis has buffered it. The report excludes reset paths from the data lines with a false path of its own, which never reaches the constraints. Logic levels count the cells between the launching register (or input) and the endpoint. Cell counts exclude tap and filler cells.

## 5 Macro models

rtl/lib/cgn_asap7_macros.sv declares the macros with the pin names of their Liberty views. The flow blackboxes them by name, and the bodies serve simulation with `CGN_ASAP7_MACROS` defined. tb_cgn_ram_asap7.sv compares both wrappers, built from these models, against flop reference models over several array shapes. `make syn-ramcheck` builds and runs it with Verilator.
