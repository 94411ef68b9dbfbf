# Caragana-NPU

Caragana-NPU is an INT8 basecalling accelerator for nanopore sequencers, written in SystemVerilog. It normalizes
chunks of 16-bit pore signal, runs a temporal convolution network of up to 32 layers from one of four hot-swappable
model slots on a 64 x 64 weight-stationary systolic array, and decodes the result with two CTC prefix-beam-search
lanes of beam width up to 32. It is sized to basecall 1,536 channels sampled at 5 kHz in real time at 400 MHz.

```
 AXI4-Lite --> cgn_regs <--> cgn_mtab (4 slots, LOAD/VERIFY, CRC-32)        cgn_dma <--> AXI4 master 256 b
                  |             |                                             ^  (descriptors, samples, weights,
               cgn_cmd ----> cgn_sig -----> cgn_spad (1 MiB, 16 banks) <--+   |   parameters, images, results,
        (rings, ROB, lanes)  (median, MAD,      | window reader           |   |   completions)
                              INT8 scaling)     v                         |
               cgn_seq --tiles--> cgn_dma --rows--> cgn_mxu 64x64 --> cgn_vpu (requant, act, residual,
               (layer loops,                        (shadow weights,     |     depthwise, logits)
                hazards)                             accumulators)       +--> cgn_spad
                                                                         +--> lane 0/1: cgn_beam --> cgn_trace --> results
```

## Features

- AXI4 master (40-bit addresses, 256-bit data, 16 reads and 8 writes outstanding, 4 KiB burst splitting, one ID per
  client), AXI4-Lite register port, level interrupt.
- Submission and completion rings in DRAM, completions in ring order through a 16-entry reorder buffer, a retry path
  for a failed completion write, ring registers that refuse writes until the block is disabled and idle.
- Exact lower median and MAD per chunk by radix histograms, scaling to INT8 with counted saturation and a MAD floor.
- 64 x 64 INT8 array with shadow weights swapped with the data wavefront, 512-row accumulator, double-buffered weight
  tiles, strides 1 to 6, dilations 1 to 8, kernels 1 to 15, channels 1 to 256.
- Post-processing with bias, 16-bit multiplier, rounding shift, ReLU or a 256-entry table and residual add.
- A depthwise engine of 64 lanes with four MACs each (four output steps per lane, one tap per cycle), its own
  requantization lanes and scratchpad ports, any channel count from 1 to 256, overlapped with the pointwise passes of
  the previous layer whatever the two layers' regions.
- Scratchpad arbitration with the window reader first and rotating priority below it, with a stated starvation bound.
- Two decoder lanes with a 48-bit prefix hash, a folded merge of extensions, a sorted insertion queue of depth 32,
  Q5.16 search state with a 12-nat log-add table, and traceback with Phred qualities and a move table.
- Four model slots that are loaded, verified, activated, retired and erased while chunks run.

The design is specified in `doc/interface.rst` (ports, registers, formats, numeric rules) and
`doc/decoder.rst` (decoder lanes), described in `doc/architecture.rst`, and its review record is
`doc/design_review.rst`. The test plan is `doc/test_plan.rst`. Software sees the block through `include/cgn_regs.h`.

## Layout

| Folder       | Contents                                                                     |
|--------------|------------------------------------------------------------------------------|
| `rtl/`       | RTL, one folder per unit, `rtl/cgn_top.f` lists the whole design              |
| `dv/unit/`   | Unit testbenches                                                             |
| `dv/tb/`     | Class-based top-level testbench                                              |
| `dv/model/`  | Bit-exact C++ reference model, called over DPI-C                             |
| `dv/py/`     | NumPy checks of the convolutions and of the beam search                      |
| `dv/mutants/`| Mutant table and runner                                                      |
| `dv/gate/`   | Gate-level testbenches of the synthesized netlist                            |
| `formal/`    | SymbiYosys proofs                                                            |
| `syn/`       | OpenROAD flow configuration for ASAP7                                        |
| `doc/`       | Specification and design documents                                           |

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Icarus Verilog, Python 3 with NumPy, and the
OpenROAD flow for the synthesis, layout and gate-level targets.

| Target                | What it does                                                                    |
|-----------------------|---------------------------------------------------------------------------------|
| `make lint`           | Verilator `-Wall` and slang on both shipped builds (`cgn_top`, `cgn_top_pnr`)   |
| `make elab`           | Yosys elaboration of both builds, failing on latches, loops and driver faults   |
| `make test`           | Unit tests, top-level tests on both configurations, model self-test, NumPy checks |
| `make formal`         | SymbiYosys proofs                                                               |
| `make coverage`       | Line and branch coverage with cover points                                      |
| `make mutants`        | The mutant table run against its tests                                          |
| `make synth`          | Synthesis and timing at full size, unit by unit (`make synth-<unit>` for one)   |
| `make pnr`            | OpenROAD flow of one unit (`UNIT=cgn_regs`) at the place-and-route size         |
| `make gate-netlist`   | Flow synthesis of `cgn_top_pnr`                                                 |
| `make gate-smoke`     | The `smoke` test on that netlist in Verilator                                   |
| `make gate-xcheck`    | Reset of that netlist from X in Icarus Verilog, every control output checked    |

CI runs `.ci/run`, which installs what it needs and calls `make lint elab test formal coverage mutants`, with the
test binaries built two at a time and the runs six at a time. `make test` ends with a `N passed, M failed` line.
## Measured results

Every figure below was measured in this repository with seed 1. The make target that produced it is named in the
table. Targets are the requirements' figures.

| Figure | Measured | Target | Make target (test) |
|--------|----------|--------|--------------------|
| Cycles per 1,024-frame chunk of the reference network, four chunks back to back at 200-cycle DRAM latency, first array pass to last over four | 216,750 (211.7 per output frame) | <= 236,300 | `make test` (`perf`, default build) |
| Interval between completions in that run | 216,750 | <= 236,300 | `make test` (`perf`) |
| Array busy on strided and pointwise layers in that run | 97.62 % (strided 100.00 %, pointwise 96.57 %) | >= 80 % | `make test` (`perf`) |
| Pointwise passes waiting for depthwise output in that run (DW_WAIT) | 116,676 cycles | reported | `make test` (`perf`) |
| Depthwise engine, kernel 15, 512 steps of one group | 1,965 cycles alone and beside busy post-processing (3.744 per step) | 4 commands of 256 channels back to back <= 7,821 | `make test` (`dw`, `vpu` unit tests) |
| Longest scratchpad wait with every stream on one bank | 9 cycles (window reader 5) | 12 (window reader 5) | `make test` (`spad` unit test) |
| Lane cycles per frame, worst frame, W = 1 / 8 / 32 | 12 / 47 / 167 | 13 / 48 / 168 | `make test` (`lanes`) |
| Throughput drop of slot 0 chunks while slot 1 loads and verifies | 0.11 % | <= 10 % | `make test` (`slot_swap`, default build) |
| ACTIVATE write to dispatch of a chunk posted after it | 223 cycles | <= 2,000 | `make test` (`slot_swap`) |
| Float64 prefix beam search giving the same bases, every chunk that reaches a lane | 207 of 214 (96.7 %) | >= 98 % | `make test` (`numpy`, `beam_check.py`) |
| Integer convolutions recomputed by NumPy and compared with the array's sums | 3,496 of 3,496 | all | `make test` (`numpy`, `check_conv.py`) |
| Line and branch coverage of the RTL, exclusions listed in `dv/cov/exclusions.txt` | 99.8 % lines (5,157 of 5,166), 99.5 % branches (1,293 of 1,299); 120 of 121 cover points | 90 %, every cover point | `make coverage` |
| Mutants killed | 29 of 30 killed, M25 waived as equivalent and proven so by `formal/mutants/m25.sby` | 30, at most two waived | `make mutants` |

The formal proofs run by `make formal` are listed in the following table.

| Proof | Property | Result |
|-------|----------|--------|
| `formal/mtab/refs.sby` | Slot reference counts equal the references held, never underflow or overflow, a slot with references is VALID or RETIRING, writes only reach a LOADING slot without references | Unbounded (PDR) at reorder-buffer depths 4 and 16, plus a 24-step BMC |
| `formal/dma/split.sby` | Bursts cover the request exactly and never cross 4 KiB | k-induction at depth 6, plus a 20-step BMC |
| `formal/beam/cgn_beam_queue.sby` | The beam queue stays sorted and no two entries share a hash | k-induction at depth 8, queue depth 4, 4-bit hash |
| `formal/beam/cgn_beam_queue_cover.sby` | The queue can fill and can merge | Both reached |
| `formal/regs/cgn_regs_axi.sby` | AXI4-Lite responses of cgn_regs held with their payload until ready, one response per request, OKAY or SLVERR as the access rules give, nothing accepted in reset | k-induction at depth 4, covers at depth 12 |
| `formal/dma/axi.sby` | AW, W and AR of cgn_dma held with their payload until ready (place-and-route configuration) | k-induction at depth 3, covers at depth 16 |
| `formal/dma/bursts.sby` | Every write burst has AWLEN+1 data beats with WLAST on the last only, also when data leads its address | k-induction at depth 1 on the write engine, covers at depth 20 |
| `formal/cmd/rings.sby` | Ring indices in range for every size from 2 to 32,768, never full and empty at once, fetches contiguous and never past the tail, completions written only with room in the ring | k-induction at depth 1 with a 4-entry reorder buffer, covers at depth 16 |
| `formal/mutants/m25.sby` | cgn_mtab and its mutant M25 give the same outputs and next state | Miter at depth 1 under an invariant proved by k-induction at depth 2 |

## Synthesis and layout

`make synth` synthesizes each unit at the default configuration through the OpenROAD flow and times it at the slow
corner before placement, on data pins only. cgn_mxu is synthesized as one row (cgn_mxu_row) and the rest with the 64
rows as black boxes timed by the row's Liberty model (`syn/README.md`, section 5). The figures are given in the
following table. "Buffered" is the worst slack after the report's own `repair_design` on a copy that is not saved.

| Unit | Cells | Flops | Macros | Worst setup slack, WC (ps) | Buffered (ps) | Make target |
|------|------:|------:|-------:|---------------------------:|--------------:|-------------|
| cgn_regs | 4,238 | 740 | 0 | +645 | +645 | `make synth-cgn_regs` |
| cgn_cmd | 28,768 | 5,093 | 0 | +272 | +272 | `make synth-cgn_cmd` |
| cgn_mtab | 16,860 | 1,910 | 52 | +427 | +427 | `make synth-cgn_mtab` |
| cgn_sig | 71,623 | 11,929 | 0 | +1,148 | +1,148 | `make synth-cgn_sig` |
| cgn_dma | 48,778 | 8,755 | 29 | +1,068 | +1,068 | `make synth-cgn_dma` |
| cgn_spad | 217,878 | 11,246 | 128 | +1,305 | +1,305 | `make synth-cgn_spad` |
| cgn_mxu_row | 42,719 | 4,032 | 0 | +751 | +751 | `make synth-cgn_mxu_row` |
| cgn_mxu without rows | 111,306 | 67,607 | 256 | -2,537 | +786 | `make synth-cgn_mxu` |
| cgn_trace | 36,904 | 4,959 | 70 | +596 | +596 | `make synth-cgn_trace` |
| cgn_beam (Q5.13 search) | 256,496 | 16,495 | 32 | +683 | not run | `make synth SYN_UNITS=cgn_beam` |

The whole of cgn_mxu is 2,845,322 cells and 325,655 flops. cgn_mtab, cgn_cmd, cgn_regs, cgn_sig, cgn_dma and cgn_spad
were synthesized before the last changes to the scratchpad (a fifth shared stream), the register file (ring register
refusal) and VERIFY (depthwise region size), and cgn_mxu before the tile rows were registered row to row. cgn_beam was
synthesized before the search state was widened to Q5.16. cgn_seq and cgn_vpu have not been synthesized at the
default configuration.

At the place-and-route size, `make pnr` was run to the stages in the following table.

| Unit | Stage | Cells | Worst data setup slack, WC (ps) | Notes |
|------|-------|------:|--------------------------------:|-------|
| cgn_regs | routed (6_final) | 9,731 | +565 | 0 DRC; hold +11 ps at WC and +10 ps at BC, with the 50 ps input budget |
| cgn_mtab | routed | 22,639 | +73 | 0 DRC; hold +61 ps at WC and -7 ps at BC; BC setup +526 ps. With the 50 ps input budget it ran out of hold buffers at clock tree synthesis |
| cgn_cmd | clock tree | | | Ran out of hold buffers with the 50 ps input budget; not rerun |
| cgn_vpu | floorplan | 370,486 | -64 | Before the depthwise write port; 68 endpoints on one parameter write-address bit, fixed in the RTL since and not rerun |
| cgn_mxu | floorplan | 181,790 | +844 | |
| cgn_dma | floorplan | 66,053 | +1,011 | |
| cgn_spad | floorplan | | +1,341 | Before the fifth shared stream |
| cgn_beam | floorplan | 283,452 | +517 | Q5.16 search |
| cgn_trace | floorplan | 40,467 | +588 | Before the section buffer |

## Known issues

- Only cgn_regs and cgn_mtab have been placed and routed. cgn_mtab (`make pnr UNIT=cgn_mtab`) has -7 ps of hold
  slack at the fast corner (BC), because hold is repaired at the slow corner only. cgn_regs was routed with the 50 ps
  minimum input delay that was later raised to 150 ps and has not been rerun. Routing cgn_mtab takes about 9 GB.
- cgn_vpu has 370,486 cells at the place-and-route size, twice the array's 181,790 and too large for one layout run.
  The depthwise engine is most of it: its four window banks are exactly 4,096 bits at 16 lanes, so the RAM wrapper
  keeps them in flops, and it has its own 16 requantization lanes.
- cgn_seq and cgn_vpu have not been synthesized at the default configuration, and cgn_mxu has -2,537 ps before
  buffering at full size (unbuffered fanout of `read_tag`, +786 ps after `repair_design`).
- `make gate-smoke` has not been run. The Verilator build of the 1.39-million-cell netlist of cgn_top_pnr needs more
  than 13 GB and was stopped. `make gate-xcheck` passed on a netlist made before the last RTL changes, with the flow's
  memory limit raised to 8,192 bits, which is no longer needed and no longer set.
- The float64 agreement check gates on every chunk that reaches a lane and fails: 207 of 214 chunks (96.7 percent)
  in `make test`, against 98 percent. The second attempt on the numerics widened the search state from Q5.13 to Q5.16
  and extended the log-add table from 8 to 12 nats, which gave 318 of 320 (99.4 percent) on chunks of the model alone
  and one more agreeing chunk on the top-level dumps. Every miss is a chunk of a random-weight network (kinds 0 and 3)
  with near-uniform outputs. Of the seven, five have a negative margin (the lane found the likelier prefix), one is a
  float64 tie (3e-9 nats), and one has a margin of 0.31 nats. Chunks whose logits saturate tie exactly in many frames,
  so the misses follow from tie order and from -32768 being log zero in the lane rather than from the number format.
- The pointwise passes still wait on the depthwise engine for 116,676 cycles over the four chunks of `perf`,
  against "near zero" after a chunk's first DWPW layer. The counter counts pointwise windows held on depthwise
  output, which also happens while the array is busy with other passes. About one time block (about 1,100 cycles) of
  array idle remains at each DWPW to DWPW boundary, because the next layer's last channel group can start only after
  the current layer's last post. Real time is met with about 8 percent margin.
- A convolution that reads the previous layer's output starts after the output blocks that its first time block needs,
  but its later blocks wait for the whole previous layer.
- cp_beam_start_wait is not hit (`dv/cov/known_missed.txt`). The default build is not instrumented for coverage, to
  keep CI time down, so `perf` and `slot_swap` do not count towards it.
- The unit testbenches were written by the units' designers, each with its own reference model. The top-level
  testbench, the C++ model and the NumPy checks were written from the specification without reading the RTL. The
  decoder's numerics in the model were changed by the decoder's designer to follow the changed specification.
- A full CI run took 25.4 minutes in a clean clone on this 8-core machine, with the test runs six at a time.
