# Synthesis and layout

## 1 Flow

Every unit is synthesized and laid out on ASAP7 by the stock OpenROAD flow from one configuration (syn/config.mk) and one set of constraints (syn/constraints.sdc). The make variable `UNIT` names the unit, which becomes the top of the file list rtl/cgn_top.f as read by the slang front end. `SYNTHESIS` and `CGN_ASAP7_MACROS` are always defined, so the RAM wrappers (rtl/lib/cgn_ram_1p_asap7.sv, rtl/lib/cgn_ram_1r1w_asap7.sv) map arrays above 4,096 bits onto fakeram and fakeregfile macros, and `SYNTH_MEMORY_MAX_BITS` of 4,096 stops synthesis on any larger array left in flops.

The build has three configurations, all taken from `Cfg = cgn_pkg::CgnBuildCfg`. The place-and-route configuration (16 by 16 array, 64 KiB scratchpad) is set by `CGN_PNR_BUILD` under the default `CGN_VARIANT=pnr` and serves `make pnr` and `make gate-netlist`. The default configuration (64 by 64 array, 1 MiB scratchpad, 16 contexts, two lanes) is set by `CGN_VARIANT=full`, which leaves `CGN_PNR_BUILD` out, and serves `make synth` and `make synth-<unit>`. Two layout configurations change one field each of the place-and-route one and are defined through `CGN_LAYOUT`: `CGN_LAYOUT_BEAM` keeps 16 beam survivors in place of 32, and `CGN_LAYOUT_SPAD` holds 8 scratchpad banks of 512 words in place of 16 of 256.

The units in `CGN_NOCFG_UNITS` (cgn_top, cgn_top_pnr, cgn_vpu_lane, cgn_vpu_dw_lane, cgn_sig_hist) get no Cfg override, because the two tops choose their own and the others have no Cfg parameter. Synthesis runs with `SYNTH_ARGS = -noabc`, and timing uses the WC corner for synthesis and both WC and BC (`CORNERS`) for analysis. Floorplans use `CORE_UTILIZATION` 40, `CORE_ASPECT_RATIO` 1, `CORE_MARGIN` 2 and `PLACE_DENSITY` 0.60 for every unit.

The top Makefile includes syn/syn.mk and syn/gate.mk, which provide the targets below.

| Target | Variables | Result | Results under |
|---|---|---|---|
| `make pnr` | `UNIT` (default cgn_regs), `PNR_STAGE` (default finish), `PNR_BLOCK_STAGE` (default finish), `PNR_BLOCK_KEEP` (default 0), `NUM_CORES` | Flow run of one unit to the given stage, its blocks first (section 2), then the reports of section 3 | $(BUILD)/pnr/<unit>/ |
| `make synth` | `SYN_UNITS` (default every unit) | Synthesis of each unit at the default configuration, then one table in summary.md | $(BUILD)/syn/<design>/, $(BUILD)/syn/summary.md |
| `make synth-<unit>` | none | Synthesis and reports of one unit at the default configuration | $(BUILD)/syn/<unit>/ |
| `make syn-report` | `SYN_RUN_UNIT`, `SYN_RUN_DIR`, `SYN_RUN_ARGS` | Reports of an existing run directory | beside the run |
| `make syn-ramcheck` | none | Macro-mapped RAM wrappers against flop models in Verilator | $(BUILD)/syn/ramcheck/ |
| `make gate-netlist`, `gate-cells`, `gate-smoke`, `gate-xcheck` | section 5 | Gate-level runs of cgn_top_pnr | $(BUILD)/gate/ |

`PNR_STAGE` takes any flow target, for example synth, floorplan, place, cts, grt, route or finish. `NUM_CORES` defaults to the number of processors and should be lowered on the shared machine. Every flow run is started under `nice -n 10`, and `make synth` runs its designs one at a time.

At full size cgn_mxu and cgn_vpu are too large to flatten in one synthesis run. `make synth-cgn_mxu` first synthesizes cgn_mxu_row alone, takes it to floorplan and writes its abstract (`generate_abstract` from 2_floorplan), and then synthesizes the rest of cgn_mxu with its 64 rows as black-box macros. `make synth-cgn_vpu` does the same with cgn_vpu_lane and cgn_vpu_dw_lane, whose abstracts are gathered in $(BUILD)/syn/cgn_vpu_blocks. These abstracts have no pin shapes and serve timing only, and the cells of the whole unit are 64 times those of each block plus those of the rest. The latest `make synth` of cgn_regs and cgn_cmd, with the checks that keep areas below 2^40, gave 5,306 cells at +667 ps and 26,867 cells at +320 ps of WC setup slack.

## 2 Layout in parts

Whole routes of 20,000 to 35,000 cells took one to two hours and 9 to 12 GB on the shared machine, so the six units above about 40,000 cells are laid out in parts. In each, blocks of the unit are routed alone and the rest of the unit reads them as macros. The blocks are listed in `PNR_BLOCKS_<unit>` in syn.mk. They are cgn_mxu_row (16 instances) and cgn_mxu_acc (4) in cgn_mxu (184,988 cells whole at the place-and-route configuration), cgn_vpu_lane (16) and cgn_vpu_dw_lane (16) in cgn_vpu (above 200,000), cgn_beam_search and cgn_beam_queue in one lane of cgn_beam (130,035, laid out at `CGN_LAYOUT_BEAM`), cgn_dma_tile and cgn_dma_wr in cgn_dma (63,595), cgn_spad_win in cgn_spad (54,267, laid out at `CGN_LAYOUT_SPAD`) and cgn_sig_hist in cgn_sig (47,645). cgn_trace, at 51,529 cells with 70 macros, is the exception and was routed whole in 67 minutes on four cores.

A block is an ordinary `make pnr` run under $(BUILD)/pnr/<block>/ with the constraints of section 3 and the layout configuration of its unit. Once it has reached `PNR_BLOCK_STAGE`, the flow's `generate_abstract` step writes its abstract from that stage: a LEF with the occupied layers blocked and a Liberty timing model per corner (`write_timing_model`), taken at finish from the extracted parasitics with propagated clocks. The LEF, both models and, from finish only, the GDS are copied into $(BUILD)/pnr/<unit>_blocks, which is the unit's `CGN_BLOCK_DIR`. The abstract is written again when its source stage is newer or another stage is asked for. An abstract from place has no clock tree behind its clock pin, so its model carries the whole clock net of the block as pin capacitance (580 fF on cgn_mxu_row) and no insertion delay. The rest of cgn_mxu built on such abstracts failed hold repair at clock tree synthesis on -5,859 ps at the row inputs, so clock tree work on a rest takes its blocks from cts at least.

The rest of the unit is synthesized with its blocks as black boxes and floorplanned with each block instance as a macro beside the RAM macros. Paths inside a block are timed in the block's run, and paths that cross a block pin are timed in the unit's run through the block's Liberty model, at both corners. The model carries the block's clock insertion delay as `min_clock_tree_path` and `max_clock_tree_path` arcs, so the constraints set no latency on block pins. Clock tree synthesis builds one tree to the macro clock pins and one to the registers, and delays the earlier root until the average macro arrival plus insertion delay meets the average register arrival. A unit in parts passes when its own run and the runs of all its blocks pass, and a release run (`PNR_BLOCK_STAGE=finish`) merges the GDS of every block, so every block must have finished first.

The settings of the parts method and of the other layouts that differ from the stock flow are given in the table below, with the reason for each.

| Setting | Value | Applies to | Reason |
|---|---|---|---|
| `PNR_BLOCK_STAGE` (syn.mk) | finish; also place, cts or route (3_place, 4_cts, 5_route, 6_final) | blocks of a unit | Pins are placed only during placement, so place is the earliest stage an abstract can come from, cts is the earliest with a clock tree behind the clock pin, and only finish gives routed parasitics and a GDS. |
| `PNR_BLOCK_KEEP` (syn.mk) | 0; 1 takes each block as its run left it and fails if the stage is missing | blocks of a unit | The flow judges by file times and would otherwise run a block again from synthesis whenever any RTL file is newer, as in a fresh worktree. |
| `PNR_LAYOUT_cgn_beam`, `PNR_LAYOUT_cgn_spad` (syn.mk) | `CGN_LAYOUT_BEAM`, `CGN_LAYOUT_SPAD`, passed as `CGN_LAYOUT` | cgn_beam, cgn_spad and their blocks | The beam search alone is 51,659 cells at 32 survivors, and the rest of cgn_spad is 41,156 cells at 16 banks, mostly bank write multiplexers and bank selects that halve at 8. |
| `CGN_BLOCKS`, `CGN_BLOCK_DIR` | set by syn.mk from `PNR_BLOCKS_<unit>` | rest of a unit | They add each block's LEF, WC and BC Liberty models and GDS to the run and make the blocks `SYNTH_BLACKBOXES`. |
| `SYNTH_SCRIPT` | syn/synth_blocks.tcl when `CGN_BLOCKS` is set | rest of a unit | It strips the RTL parameters from block instances after the stock script, because the OpenROAD netlist reader rejects parameters on cell instances. |
| `CGN_BLOCK_OF` | the owning unit, set by syn.mk | blocks | It switches on the block values of `MAX_ROUTING_LAYER`, `MACRO_PLACE_HALO` and the pdn.tcl grid. |
| `MAX_ROUTING_LAYER` | M5 | blocks | The unit above keeps M6 and M7 free over each block for its own straps and wires. |
| `PDN_TCL` | syn/pdn.tcl | every unit and block | A block gets M5 straps as its power pins, and a unit ties its M6 straps to those pins with a macro grid of their own. |
| `MACRO_PLACE_HALO` | 4 2 in blocks, 2 2 in units | every design with macros | RAM macros block M1 to M4 and a block has no horizontal layer above them, so 8 um channels are kept, because 4 um channels overflowed in cgn_mxu_acc (818 overflows). |
| `HOLD_SLACK_MARGIN` | 30 ps | every unit and block | Hold is repaired only at clock tree synthesis and global routing on estimated parasitics, and cgn_mtab ended routing at -7 ps at BC without a margin. |
| `MACRO_PLACEMENT_TCL` | syn/cgn_trace_macros.tcl | cgn_trace | Its 64 fakeregfile_128x64 and 6 fakeregfile_32x46 go R0 in four rows of 16 bank macros, the section buffer at the ends of the first three rows, with about 18 um of standard cells below, between and above the rows, so that every clock pin has a legal leaf-buffer site a few microns away. |
| `MACRO_PLACEMENT_TCL` | syn/cgn_dma_macros.tcl | cgn_dma | cgn_dma_tile and cgn_dma_wr go R0 side by side 10 um above the core bottom with standard cells all round, because their pins are on all four edges, and the 21 read-buffer register files go R0 in two rows above them for the same leaf-buffer sites as cgn_trace. |
| `MACRO_PLACEMENT_TCL` | syn/cgn_macro_columns.tcl | cgn_beam, cgn_spad, cgn_vpu | The macro placer did not finish these rests within 15 to 41 minutes on one core, so RAM tiles are stacked in back-to-back column pairs (R0 and MY) with a channel on every pin edge, and the script stops if the narrowest channel is below 12 um, since a narrower one can keep a sliver of rows without an M5 strap. |
| `CTS_ARGS` | `-sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 -macro_clustering_max_diameter 5` | cgn_trace, cgn_dma | Each macro gets a leaf buffer of its own, because in cgn_trace shared leaf buffers drove 25 fF clock pins over tens of microns of wire at up to 931 ps slew and clocked macros up to 450 ps after the registers. |
| `CTS_ARGS` | `-sink_clustering_enable -repair_clock_nets -clustering_unbalance_ratio 1.0 -sink_clustering_size 16 -sink_clustering_max_diameter 30 -macro_clustering_size 2 -macro_clustering_max_diameter 20 -num_static_layers 1` | cgn_mxu | The stock tree gave 4 blocks to a leaf buffer over up to 184 um and sent neighbouring registers to branches up to 290 um apart, and one static root level raised the worst hold before repair from -210 to -136 ps. Register clusters of 16 within 30 um need 9,474 hold buffers against 9,759 for clusters of 30 within 100 um (section 4). |
| `PRE_CTS_TCL`, `PRE_GLOBAL_ROUTE_TCL` | syn/cts_hold.tcl | cgn_mxu | It wraps the flow's `repair_timing_helper` to pass `-max_buffer_percent`, because the flow has no setting for the hold-buffer limit. |
| `CGN_HOLD_BUFFER_PERCENT` | 50 | cgn_mxu | Hold repair of the array's skew chains, shift registers with no logic between stages, needs about 9,500 buffers against the stock limit of 20 percent of the instances (4,248). |

The three placement scripts place fixed macros, which the macro placer skips without making halos, so each script makes its own 2 um soft blockages.

## 3 Constraints and reports

constraints.sdc holds no timing exceptions. Its settings are given in the table below.

| Constraint | Value | Reason |
|---|---|---|
| Clock | `core_clk` on `clk_i`, 2,500 ps (400 MHz), 25 ps uncertainty | It is the one clock of every unit and of the top level. |
| Maximum input and output delay | 750 ps each (30 percent of the period) | A channel between two units keeps 40 percent of the period for its wiring. |
| Minimum input and output delay | 20 ps and 0 ps | 20 ps is the neighbour's clock-to-output delay less the skew between the two registers. |
| Reference pin | `-reference_pin` on the clock pin (`CLK`) of the unit's first edge-triggered flop by name | Ports meet registers on the same balanced tree, so the delays carry the unit's own insertion delay (300 to 380 ps at WC in cgn_mtab). |
| Drive and load | `BUFx2_ASAP7_75t_R` on `all_inputs -no_clocks`, 2 fF on `all_outputs` | The delays, drive and load apply to every port but `clk_i`, `rst_ni` included. |
| Hold margin | 30 ps (`HOLD_SLACK_MARGIN`, config.mk) | See section 2. |

Each run is reported stage by stage. report.tcl loads the 1_synth, 2_floorplan, 4_cts, 5_1_grt and 6_final databases (5_route when the run stopped there) and writes <unit>_<stage>.rpt beside the run, with the five worst WC setup and BC hold paths in two more files. Parasitics are estimated from placement from stage 3 on and read from SPEF at 6_final, and clocks are propagated from clock tree synthesis on. Each summary gives standard cells, registers, macros, cell area and macro area (tap, filler and decap cells excluded) and the fields of the table below per corner.

| Field | Meaning |
|---|---|
| Setup, from rst_ni | Worst path from the reset input, mostly recovery at asynchronous pins |
| Setup, data | Worst path to a register, macro input or output, reset excluded |
| Setup, internal | As above, starting at a register or macro clock pin |
| Hold, data | Worst hold path, reset excluded |
| Setup, failing ends | Data endpoints with negative setup slack |
| Setup, buffered | Setup, data after `repair_design` on the report's own copy, synthesis and floorplan only |
| Clock, registers | Range of clock arrival at register clock pins, from clock tree synthesis on |
| Clock, macros | As above at macro clock pins, without the insertion delay inside the macro |

syn/flow_report.py then reads synth_stat.txt, every stage summary and, after routing, 5_route_drc.rpt, and prints one line per stage with cells, flops, macros, area, DRC count and setup and hold slack at WC and BC. It fails on a missing report, header, corner or field and on any line it cannot parse. `make synth` uses its `--table` option.

## 4 Results

The table below gives the latest layout result of every unit and block at the place-and-route configuration. Slack is that of data paths in ps, and the RTL commit column names the commit that was laid out. "Present" means the synthesized RTL of that unit has not changed since, "older" means it has and the unit must be routed again, and "not recorded" means the run's commit was not written down. Rows short of clock tree synthesis give no slack, because their clocks are still ideal, and only routed rows give a DRC count.

| Unit or block | Cells | Area (um2) | Macros | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Stage reached | RTL commit | Make command |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---|---|---|
| cgn_regs | 6,642 | 830.6 | 0 | +537 | +70 | +842 | +25 | 0 | Passed | 7bf8840, present | `make pnr UNIT=cgn_regs NUM_CORES=1` |
| cgn_mtab | 23,466 | 7,652.2 | 52 | +172 | +52 | +594 | +21 | 0 | Passed | 67be77b, present | `make pnr UNIT=cgn_mtab NUM_CORES=3` |
| cgn_trace, one lane | 51,529 | 24,320.3 | 70 | +473 | +84 | +748 | +17 | 0 | Passed | 7bf8840, present | `make pnr UNIT=cgn_trace NUM_CORES=4` |
| cgn_cmd | 30,704 | 4,217.7 | 0 | +209 | +64 | +604 | +27 | 0 | Passed | 70783fc, present | `make pnr UNIT=cgn_cmd NUM_CORES=5` |
| cgn_seq | 35,056 | 4,633.8 | 0 | +554 | +66 | +936 | +24 | 0 | Passed | b9bfaed, present | `make pnr UNIT=cgn_seq NUM_CORES=4` |
| cgn_mxu_row (block) | 13,088 | 1,688.3 | 0 | +724 | +58 | +1,263 | +26 | 0 | Passed | 15c25e1, present | `make pnr UNIT=cgn_mxu_row NUM_CORES=2` |
| cgn_mxu_acc (block) | 4,962 | 3,247.9 | 10 | +993 | +77 | +1,391 | +24 | 0 | Passed | 15c25e1, present | `make pnr UNIT=cgn_mxu_acc NUM_CORES=1` |
| cgn_mxu, rest | 16,800 | 2,558.3 (standard cells) | 20 | +106 | +29 | +694 | +30 | | Clock tree synthesis; global route in overflow | 0426c58, present | `make pnr UNIT=cgn_mxu PNR_STAGE=grt PNR_BLOCK_STAGE=cts PNR_BLOCK_KEEP=1 NUM_CORES=2` |
| cgn_dma_tile (block) | 29,493 | 3,978.8 | 0 | +817 | +70 | +1,310 | +28 | 0 | Passed | 88692eb, present | `make pnr UNIT=cgn_dma NUM_CORES=2` (block stage) |
| cgn_dma_wr (block) | 10,702 | 1,287.0 | 0 | +885 | +58 | +1,342 | +22 | 0 | Passed | 88692eb, present | `make pnr UNIT=cgn_dma NUM_CORES=2` (block stage) |
| cgn_dma, rest | 42,665 | 5,175.2 (standard cells) | 23 | +643 | +77 | +775 | +29 | | Global route, no overflow; detailed route not run | 88692eb, present | `make pnr UNIT=cgn_dma NUM_CORES=6` (stopped at detailed route) |
| cgn_spad_win (block) | 14,481 | 1,859.3 | 0 | +820 | +49 | +1,288 | +20 | 0 | Passed | 88692eb, present | `make pnr UNIT=cgn_spad NUM_CORES=3` (block stage) |
| cgn_spad, rest | 33,137 | 3,350.7 (standard cells) | 65 | +297 | +48 | +1,100 | +10 | 0 | Passed | 88692eb, present | `make pnr UNIT=cgn_spad NUM_CORES=3`, detailed route resumed with `PNR_BLOCK_KEEP=1 NUM_CORES=4` |
| cgn_vpu_lane (block) | 4,989 | 614.6 | 0 | +647 | +59 | +892 | +28 | 0 | Passed | 8750d4e, present | `make pnr UNIT=cgn_vpu_lane NUM_CORES=2` |
| cgn_vpu_dw_lane (block) | 7,492 | 930.0 | 0 | +221 | +73 | +1,030 | +28 | 0 | Passed | 13c2600, present | `make pnr UNIT=cgn_vpu_dw_lane NUM_CORES=1` |
| cgn_vpu, rest | 58,241 | 96,920.8 | 100 | | | | | | Placement | 0426c58, present | `make pnr UNIT=cgn_vpu PNR_STAGE=place PNR_BLOCK_STAGE=place PNR_BLOCK_KEEP=1 NUM_CORES=1` |
| cgn_beam_search (block) | 34,848 at floorplan | | 0 | | | | | | Placement | not recorded | `make pnr UNIT=cgn_beam PNR_STAGE=floorplan PNR_BLOCK_STAGE=place NUM_CORES=1` |
| cgn_beam_queue (block) | 30,956 instances | 4,009.8 | 0 | +24.5 | +29.9 | | | | Global route; detailed route not finished | a2a429a, present | `make pnr UNIT=cgn_beam_queue NUM_CORES=2` |
| cgn_beam, rest | 19,684 | | 34 | | | | | | Floorplan | 67be77b, present | `make pnr UNIT=cgn_beam PNR_STAGE=floorplan PNR_BLOCK_STAGE=place NUM_CORES=1` |
| cgn_sig_hist (block) | 34,051 | 4,221.5 | 0 | +122 | +74 | +891 | +27 | 0 | Passed | f9d1cdd, present | `make pnr UNIT=cgn_sig NUM_CORES=5` (block stage) |
| cgn_sig, rest | 19,404 | 2,582.8 (standard cells) | 1 | +766 | +46 | +1,296 | +19 | 0 | Passed | f9d1cdd, present | `make pnr UNIT=cgn_sig NUM_CORES=5` |
| cgn_sig, whole | 51,328 at floorplan | 6,390.8 | 0 | | | | | | Floorplan | 0426c58, present | `make pnr UNIT=cgn_sig PNR_BLOCKS_cgn_sig= PNR_STAGE=floorplan NUM_CORES=1` |

Between each "present" commit and now the synthesized RTL of that unit changed only in assertions, in comments and in the way cgn_pkg derives the layout configurations, with the same values. cgn_cmd and cgn_seq were routed again on their present RTL, in 32 and 38 minutes with peaks of 10.3 and 10.7 GB, cgn_seq after a DWPW layer that does not read the previous output in place was made to wait for the whole previous layer. Areas include macros except where marked, and the area of cgn_mxu_acc includes 2,715.3 um2 of register files. The routes of cgn_trace and cgn_regs on 7bf8840 took 67 and 23 minutes and peaked at 22.1 and 2.4 GB, both in detailed routing, so cgn_trace must be routed alone. At global route the rest of cgn_dma routed all 44,561 nets with no overflow and kept +643 and +77 ps at WC and +775 and +29 ps at BC after 1,024 more hold buffers. The figures of cgn_beam_queue are at WC on estimated parasitics. The rest of cgn_mxu on 0426c58 was laid out with its blocks at cts (13,057 cells in cgn_mxu_row and 4,847 in cgn_mxu_acc at that stage), and its figures are those of its clock tree stage, after 9,474 hold buffers, with the registers clocked at 746 to 1,102 ps at BC and 1,071 to 1,466 ps at WC and the block pins at 558 to 888 ps and 760 to 1,122 ps. Its setup slack at WC is set by the input vec_valid_i, and +596 ps from register to register.

The clock tree of the rest of cgn_mxu was tried with the settings in the table below on the RTL of 0426c58, all from one placement of `make pnr UNIT=cgn_mxu PNR_STAGE=cts PNR_BLOCK_STAGE=cts PNR_BLOCK_KEEP=1 NUM_CORES=2` with the blocks at cts. Each trial runs the clock tree step again with the hold repair of the flow. Hold endpoints and the worst hold slack are taken at BC before repair, and the clock ranges are the "Clock, registers" and "Clock, macros" fields at BC.

| Clock tree settings | Hold buffers | Hold endpoints | Worst hold (ps) | Clock, registers (ps) | Clock, macros (ps) |
|---|---:|---:|---:|---|---|
| Register clusters of 30 within 100 um (previous) | 9,759 | 3,681 | -215.5 | 716 to 1,115 | 558 to 888 |
| Previous, with `-sink_clustering_levels 2` | 9,759 | 3,681 | -215.5 | 716 to 1,115 | 558 to 888 |
| Previous, with `-distance_between_buffers 40 -branching_point_buffers_distance 20` | 9,741 | 3,470 | -121.3 | 867 to 1,110 | 620 to 949 |
| Previous, with `set_max_fanout 4` during the step | 9,996 | 3,535 | -122.1 | 835 to 1,127 | 655 to 893 |
| Previous, with `set_max_fanout 6` during the step | 12,350 | 3,567 | -258.4 | 811 to 1,165 | 633 to 873 |
| Register clusters of 16 within 30 um (kept) | 9,474 | 3,648 | -203.2 | 746 to 1,102 | 558 to 888 |
| Kept, with `-distance_between_buffers 40 -branching_point_buffers_distance 20` | 9,801 | 3,690 | -152.1 | 854 to 1,164 | 620 to 949 |
| Kept, with `-macro_clustering_max_diameter 5` | 9,474 | 3,648 | -203.2 | 746 to 1,102 | 558 to 888 |
| Register clusters of 12 within 20 um | 4,116, hold left at -185 ps | 3,812 | -417.7 | 740 to 1,327 | 602 to 931 |
| Previous settings, blocks at place | 10,652, stopped at the limit | 6,796 | -5,859 | | |

About 95 percent of the hold endpoints lie on the skew chains of the array and the step-tag chain, and most of their shortfall is not skew. A deskew stage whose launch and capture clocks part only at the last leaf buffers launches 49 ps after its clock (DFFHQx4) and must cover 11.6 ps of hold time, 25 ps of uncertainty and the 30 ps margin, so it lacks about 17 ps at zero skew. The repair adds about 9.4 ps per buffer (89,216 ps of shortfall before repair for 9,474 buffers), so the chains need about two buffers a stage, some 6,000 in all, whatever the tree. The remainder comes from skew between leaf buffers on one branch of the last H-tree level, which drives up to 9 leaf buffers over unbuffered wire (65 ps between two neighbouring leaf buffers in that example). Buffering those wires narrowed the register range from 399 to 243 ps but left the shortfall within 2 percent.

cgn_sig passes in parts. `make pnr UNIT=cgn_sig NUM_CORES=5` on f9d1cdd, whose cgn_sig RTL equals that of 7bf8840, routed cgn_sig_hist to finish, wrote its abstract from 6_final and then routed the rest around it, in 62 minutes with a peak of 11.6 GB, beside one other detailed route of about 10 GB. The block macro of the rest covers 10,001.6 um2. The rest's registers are clocked 284 to 316 ps after the source at WC and the block clock pin at 138 ps, ahead of the block's own insertion delay of 191 to 205 ps. The whole row was floorplanned by `make pnr` with `PNR_BLOCKS_cgn_sig` empty on 0426c58 and was not routed. Every synthesis and floorplan of cgn_sig took less than 3 minutes and 0.6 GB on one core.

cgn_sig was synthesized in three ways, with the results given in the table below. The floorplan adds one tie cell for each asynchronous set pin (3,679 whole).

| Netlist | Cells at synthesis | Cells at floorplan | Flops | Area at synthesis (um2) |
|---|---:|---:|---:|---:|
| Whole, flattened | 47,645 | 51,328 | 6,368 | 6,229.7 |
| Whole, cgn_sig_hist kept as a module | 42,964 | 46,646 | 6,368 | 5,958.0 |
| In parts, block and rest | 26,870 + 15,918 = 42,788 | 30,414 + 16,056 = 46,470 | 3,804 + 2,564 | 3,687.1 + 2,254.2 |

The second netlist was made by the flow's `synth` with a `SYNTH_CANONICALIZE_TCL` script that sets `keep_hierarchy` on `cgn_sig_hist$*`, as gate_hier.tcl does. Its WC setup slack of data paths at synthesis is +849 ps against +876 ps flattened.

Nothing is optimized across the block boundary. The inputs of cgn_sig_hist carry no constants and all its outputs are used, and kept as a module inside cgn_sig it maps to 26,863 cells against 26,870 alone. The 4,857 cells come from ABC, which maps the flattened unit as one network and builds the 256 bin counters of cgn_sig_hist (3,328 flops) differently. Counted by the flops each cell drives, the counter update takes 16,153 cells flattened against 11,321 in the block, and the rest of cgn_sig takes 289 fewer. In the block most counter bits need one OAI22x1 ahead of the flop. Flattened, most take a NAND2x1 and an OA211x2 or AO32x1 with a one-load BUFx2 at the flop input, 2,672 such buffers in all, and the deepest counter input grows from 17 to 22 gate levels. The cell types that differ are given in the table below.

| Cell | Whole, flattened | In parts | Difference |
|---|---:|---:|---:|
| BUFx2 | 7,215 | 4,115 | +3,100 |
| OA211x2 | 6,041 | 4,030 | +2,011 |
| NAND2x1 | 6,019 | 4,099 | +1,920 |
| AO32x1 | 618 | 190 | +428 |
| OR3x1 | 2,226 | 1,837 | +389 |
| OAI22x1 | 856 | 3,557 | -2,701 |
| Other types | 24,670 | 24,960 | -290 |
| Total | 47,645 | 42,788 | +4,857 |

Before the route above, the two layouts were estimated as in the table below, from the floorplan counts at about 30,000 cells an hour and 0.3 GB for every 1,000 cells (18 GB at 60,000). The route of the parts took 62 minutes against the 93 estimated, and 11.6 GB against 9.1, because the rate of this machine was better than the published one and clock tree synthesis added 3,637 cells to the block.

| Layout | Cells at floorplan | Route time | Peak memory |
|---|---:|---:|---:|
| Whole, flattened | 51,328 | 103 min | 15.4 GB |
| Whole, cgn_sig_hist kept as a module | 46,646 | 93 min | 14.0 GB |
| cgn_sig_hist (block) | 30,414 | 61 min | 9.1 GB |
| cgn_sig, rest | 16,056 | 32 min | 4.8 GB |

cgn_sig is laid out in parts. A whole route would need 14 to 15 GB by the estimate and about 22 GB at the memory rate of cgn_trace, so the machine to itself, while the parts peak at the size of the block. The parts cost a second run, the block abstract and the open points of the parts method in section 6. A whole layout of cgn_sig should keep cgn_sig_hist as a module in synthesis, which saves 4,681 cells, about 10 minutes and 1.4 GB.

The rest of cgn_vpu reads its 32 lanes from the abstracts of their placement. `make pnr UNIT=cgn_vpu PNR_STAGE=floorplan PNR_BLOCK_STAGE=place NUM_CORES=1` on 0426c58 reproduced 44,869 cells at synthesis and 50,877 at floorplan, and the run was then taken on to placement with the blocks kept. The two runs took 8 minutes, the lanes to placement included, and 11 minutes on one core and peaked at 0.7 and 2.2 GB, the latter in global placement (296 s). Placement results are given in the table below, with parasitics estimated from placement and ideal clocks.

| Figure | WC | BC |
|---|---:|---:|
| Setup, data (ps) | +499.3 | +1,341.3 |
| Hold, data (ps) | +1.0 | -27.6 |
| Data endpoints failing hold | 0 | 706 |
| Data endpoints below the 30 ps hold margin | 597 | 7,952 |

The macro columns place legally. Detailed placement found no overlap, row or site problem and moved cells by 0.31 um on average and 27.7 um at most. Standard cells take 5.8 percent of the core and 41 percent with the macros, against a `PLACE_DENSITY` of 0.60. Routability-driven global placement did not reach its congestion target and kept about 3 percent of the routing tiles overflowed in its own estimate. A global route of the placement alone, with the clock as one unbuffered net and no hold buffers, routed all 63,788 nets with no overflow at 9.9 percent use of M2 to M7. Global placement removed the 3,704 synthesis buffers and added 1,657 port buffers and about 9,400 buffers on long wires, which gives the 58,241 cells. The worst setup path runs from `u_dw.prod_first_q` to `acc_first_i` of the depthwise lanes through five cells. `check_power_grid` finds every shape of VDD and VSS connected at placement.

Every data endpoint that fails hold before clock tree synthesis has no logic on its path other than a port buffer, and most of them are write pins of register files. The register-file models ask 50 ps of hold at every slew in both corners, so with the 25 ps clock uncertainty the data must arrive 75 ps after the ideal edge. A port delivers it after the 20 ps minimum input delay and 7 ps of drive at BC (15 ps at WC), and a register after 48 to 58 ps of clock-to-output delay at BC. The worst floorplan paths are the 128 bits of `dw_rsp_rdata_i` into the depthwise word queue (`u_dw.u_fetch.u_words`) and the 128 bits of `rr_rsp_rdata_i` into the residual queue (`u_prefetch.u_res_queue`), both fakeregfile_64x64, at -47.8 ps at BC and -39.9 ps at WC. No lane pin fails hold. The worst lane input has +79 ps at WC and +26 ps at BC, so the insertion arcs of the lane models take no part. The input delays follow the clock of the reference register, and clock tree synthesis balances the macros against the registers, so the tree is not expected to remove these failures, and hold repair must raise each of them to the margin. The failing endpoints are counted by start and end in the table below, with the worst slack in ps.

| Start to end | Floorplan WC | Floorplan BC | Placement WC | Placement BC |
|---|---:|---:|---:|---:|
| Input port to register-file write pin | 256 at -39.9 | 258 at -47.8 | 0 | 195 at -27.6 |
| Register to register-file write pin | 0 | 2,579 at -27.3 | 0 | 511 at -26.6 |
| `sum_i` to `acc_q`, and one port to a register | 512 at -19.1 | 513 at -11.3 | 0 | 0 |
| Anything to a lane pin | 0 | 0 | 0 | 0 |

Of the 7,952 endpoints below the margin at BC after placement, 1,315 are register-file writes, 566 are ports into registers, 80 are lane pins and 602 are other register-to-register paths. The other 5,389 are load-enable loops of a flop onto itself, the staging registers among them, and no clock tree changes their slack, so the 30 ps margin alone puts them up for hold repair.

At synthesis the rest of cgn_vpu grew from 27,841 cells, 4,026 flops and 124 register files on 4b117f7 to 44,869 cells, 9,347 flops and 68 register files on 0426c58. Both flat figures were reproduced with the present flow settings. The growth was located with the flow's own synthesis of both commits under `SYNTH_HIERARCHICAL=1` and `SYNTH_MINIMUM_KEEP_SIZE=0`, added to the arguments of `make pnr UNIT=cgn_vpu`, which keeps every module and gives the figures in the table below. The hierarchical totals are 900 to 1,600 cells above the flat ones, because no logic is merged across module ports.

| Part of the rest | Cells, 4b117f7 | Flops, 4b117f7 | Cells, 0426c58 | Flops, 0426c58 |
|---|---:|---:|---:|---:|
| cgn_vpu_param with its RAM wrappers and stages | 1,874 | 453 | 19,264 | 5,769 |
| cgn_vpu, own logic | 5,209 | 1,395 | 5,465 | 1,395 |
| cgn_vpu_dw, own logic | 15,274 | 1,385 | 15,270 | 1,390 |
| Fetch, prefetch, output, queues and FIFOs | 6,415 | 864 | 6,430 | 864 |
| Total, hierarchical | 28,772 | 4,097 | 46,429 | 9,418 |
| Total, flat | 27,841 | 4,026 | 44,869 | 9,347 |

The parameter buffers hold 17,390 of the 17,657 added cells and 5,316 of the added flops. Since 7cb6469 the records and depthwise weights are staged in registers (cgn_vpu_stage), which at full size replaced 64 flop arrays. At the place-and-route configuration these buffers were already register files, so the stages only add registers. They are a pointwise and a depthwise record stage of 864 bits each (16 lanes of 54 bits), a weight stage of 1,920 bits (16 lanes of 15 taps of 8 bits) and the two 864-bit records in use, 5,376 bits in all. Each bit is a flop with a two-gate load multiplexer and its share of the enable buffers, about 3.3 cells. The weight stage alone is 6,329 cells, each record stage 2,865, and cgn_vpu_param itself 7,178. The banks went from 88 fakeregfile_32x46 to 32 fakeregfile_64x64, which is the drop of 56 register files. The own logic of cgn_vpu grew by 256 cells with the staging handshake and the partial-word write of 6179c4f, and cgn_vpu_dw gained 5 flops with the fill request and the step-mask copies of d2ee05d.

Since 25ffd9d an array of 16 lanes or fewer reads its records and weights straight from the register files, one bank per beat, and the stages and the two records in use are gone at the place-and-route configuration. Flow-style Yosys synthesis of cgn_vpu_param alone at that configuration gives 1,465 cells and 381 flops against 17,554 and 5,769 before, with 88 fakeregfile_32x46 in place of 32 fakeregfile_64x64, about 18,480 um2 of register files with their halos against 12,670 um2. The records reach the lanes about 218 ps after the clock, inside the 750 ps input delay that the lane blocks were laid out for. The rest of cgn_vpu has not been laid out again since, so the figures above are those of 0426c58.

## 5 Gate-level runs

The gate-level runs take the netlist of cgn_top_pnr at the place-and-route configuration from the flow's own synthesis, made with three changes that serve simulation and keep the logic. gate_hier.tcl, run as `SYNTH_CANONICALIZE_TCL`, sets `keep_hierarchy` on every unit and on the blocks a unit repeats (cgn_mxu_row, cgn_vpu_lane, cgn_vpu_dw_lane, cgn_beam_softmax, cgn_beam_search, cgn_beam_queue). gate_synth.tcl replaces the timing-driven ABC script with gate_abc.script (`strash`, `&nf`), which took 5 s on a decoder queue against about 10 minutes. The 4,096-bit limit on flop arrays is kept. The netlist is therefore not the one that layout uses. The targets are given in the table below.

| Target | What it does |
|---|---|
| `make gate-netlist` | Flow synthesis of cgn_top_pnr into $(BUILD)/gate/cgn_top_pnr |
| `make gate-cells` | One Verilog module per combinational cell and one Icarus primitive per output pin, for the 169 cells, from the Liberty functions (dv/gate/cgn_gate_cells.py), checked against the PDK models on every 0, 1 and X input pattern (192,569) |
| `make gate-smoke` | The netlist split into one file per module with cells as assignments, one Verilator library per unit (`--lib-create`, `GATE_BLOCK_JOBS` at a time, default 1), linked into tb_gate_top, which runs the `smoke` test with `SEED` and `JOBS` |
| `make gate-xcheck` | The netlist split again with cells as primitives, built in Icarus Verilog with the PDK flip-flop models, reset from X for 16 cycles, and the AXI, register port and interrupt control outputs checked in reset and on 64 cycles after it |

Verilator uses the flip-flops of dv/gate/cgn_gate_flops.v, because it does not evaluate the UDP tables of the PDK sequential models. Each simulator build and run is capped at `GATE_MEM_LIMIT` of address space (7,000,000 KB by default) and each step at `GATE_TIMEOUT` (5,400 s by default). A target fails on a missing tool, netlist, cell model, Liberty or testbench file, on a crash or time-out, and when the testbench reports a failure or no pass.

The latest runs, on the RTL of f76566e with NUM_CORES=1, JOBS=1 and the 7 GB cap beside a detailed route, gave the figures in the table below. Since then the synthesized RTL of cgn_vpu (direct parameter reads at 16 lanes), cgn_mxu (the row counter wrap), cgn_trace (one rewritten expression) and cgn_beam_search (one renamed register) has changed, and the gate-level runs were not repeated.

| Target | Result | Time | Peak memory | RTL |
|---|---|---:|---:|---|
| `make gate-netlist` | 1,128,627 cells in 84 modules | 666 s | 3.06 GB | f76566e |
| `make gate-smoke` | 169 cells with 0 mismatches, `smoke` 35 passed, 0 failed | 1,873 s | 3.26 GB | f76566e |
| `make gate-xcheck` | 845 checks, 0 unknown, PASS | 280 s | 5.27 GB | f76566e |

## 6 Limits

Release 1.0 is not declared, because not every unit has passed `make pnr`. The open points are listed below.

- cgn_top has not been laid out as a whole, and cgn_sig and cgn_spad are the only units in parts that have passed.
- The rest of cgn_mxu passes clock tree synthesis only with 9,474 hold buffers for 4,110 registers. About 6,000 of them are set by the hold budget of a skew-chain stage (25 ps uncertainty and 30 ps margin against 49 ps from clock to output at BC) and would remain at zero skew, and no tree setting tried went below 9,474 (section 4).
- In the rest of cgn_mxu 14 of the 20 block clock pins have no leaf buffer and hang on a chain of long-wire buffers from `repair_clock_nets`. The three upper accumulator groups share one of them and are clocked at 677 to 843 ps at BC against 564 ps for group 0. Only the three pairs of row clock pins 4.1 um apart form macro clusters, so `-macro_clustering_max_diameter 5` changes nothing.
- Global routing of the rest of cgn_mxu has not finished. On 0426c58 it was stopped in its overflow iterations at iteration 25 of 30 after about 75 minutes, when the run was ended, each iteration taking longer than the one before, with the overflow reported at 12,989 after 5 iterations, 11,159 after 10, 7,136 after 15, 5,517 after 20 and 1,884 after 25, almost all on the nets between rows.
- The pins of cgn_mxu_row are placed by its own run on all four edges (psum_i has 102 pins on the right, 83 at the bottom, 75 at the top and 60 on the left), and the macro placer sets the 16 rows in a snake in which rows 5 and 6 and rows 11 and 12 are not neighbours. Many of the 454 nets between consecutive rows therefore run across other rows, where only M6 and M7 are free.
- The rest of cgn_dma has not been detailed-routed, and its two block clock pins hang without a leaf buffer at about 200 ps slew. On 88692eb it again reached global routing with no overflow and the same slack, and its detailed route was stopped before it began, because it would have followed the 20 GB detailed route of cgn_spad and left no time for CI.
- The detailed route of the rest of cgn_spad peaked at 20.1 GB, and its routed BC hold ends at +10 ps on `win_cmd_i[16]` to the block pin `u_win/cmd_i[16]`, a path with no logic, inside the 30 ps margin.
- The detailed route of cgn_beam_queue has been started four times from its stored global route and never finished, once ended by the out-of-memory killer at 7.0 GB.
- cgn_beam_search has reached placement only, and at 34,848 cells it is at the top of what one run can route here.
- The macro columns of cgn_beam have not been taken through placement. Those of cgn_spad route with 0 DRC. Those of cgn_vpu place legally and global-route without overflow before clock tree synthesis, but have not been routed with a clock tree and hold buffers.
- `check_power_grid` fails on the floorplan of cgn_beam on unplaced tie cells.
- The rest of cgn_vpu has 7,952 data endpoints below the 30 ps hold margin at BC after placement. 1,315 are zero-logic writes into register files, whose models ask 50 ps of hold, and 5,389 are load-enable loops of a flop onto itself. Its clock tree synthesis and hold repair have not been run.
- The rest of cgn_vpu was 58,241 cells at placement on 0426c58, above the 51,529 of cgn_trace, the largest design routed here. The 5,376 staging flops behind most of that growth are gone at this configuration since 25ffd9d, which leaves an estimated 42,000 cells, but the rest has not been laid out again.
- The rest of cgn_sig ends detailed routing at +19 ps of BC hold, inside the 30 ps margin, because nothing repairs hold after routing.
- cgn_vpu is above cgn_mxu, with 203,632 cells in its lanes alone, because the depthwise engine keeps its own requantizers for throughput.
- Nothing repairs hold after detailed routing, and routed BC hold ends as low as +17 ps (cgn_trace), inside the 30 ps margin.
- The reference pin is the first flop by name and can be clocked early (767 ps against a median of 810 ps at BC in the rest of cgn_mxu).
- Clock tree synthesis balances block insertion delay against the registers on averages only, so the spread within each tree is left to the tree options.
