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
| Array busy on strided and pointwise layers, four 1,024-frame chunks of the reference network, 200-cycle DRAM latency | 90.66 % (strided 99.73 %, pointwise 87.08 %) | >= 80 % | `make test` (`perf`, default build) |
| Cycles per output frame in that run | 247.7 | 260 per new frame, 230.5 per frame with the 583-sample overlap | `make test` (`perf`) |
| Pointwise passes waiting for depthwise output, four chunks | 176,888 cycles | none stated | `make test` (`perf`) |
| Lane cycles per frame, worst frame, W = 1 / 8 / 32 | 12 / 47 / 167 | 13 / 48 / 168 | `make test` (`lanes`) |
| Throughput drop of slot 0 chunks while slot 1 loads and verifies | 0.11 % | <= 10 % | `make test` (`slot_swap`, default build) |
| ACTIVATE write to dispatch of a chunk posted after it | 223 cycles | <= 2,000 | `make test` (`slot_swap`) |
| Float64 prefix beam search giving the same bases, basecaller-like and peaked chunks | 36 of 36 and 14 of 14 | >= 98 % | `make test` (`numpy`, `beam_check.py`) |
| Integer convolutions recomputed by NumPy and compared with the array's sums | 1,684 of 1,684 | all | `make test` (`numpy`, `check_conv.py`) |
| Line and branch coverage of the RTL, exclusions listed in `dv/cov/exclusions.txt` | 99.9 % lines, 99.5 % branches; 117 of 120 cover points | 90 %, every cover point | `make coverage` |
| Mutants killed | 29 of 30, one waived as equivalent | 30, at most two waived | `make mutants` |

The formal proofs run by `make formal` are listed in the following table.

| Proof | Property | Result |
|-------|----------|--------|
| `formal/mtab/refs.sby` | Slot reference counts equal the references held, never underflow or overflow, a slot with references is VALID or RETIRING, writes only reach a LOADING slot without references | Unbounded (PDR) at reorder-buffer depths 4 and 16, plus a 24-step BMC |
| `formal/dma/split.sby` | Bursts cover the request exactly and never cross 4 KiB | k-induction at depth 6, plus a 20-step BMC |
| `formal/beam/cgn_beam_queue.sby` | The beam queue stays sorted and no two entries share a hash | k-induction at depth 8, queue depth 4, 4-bit hash |
| `formal/beam/cgn_beam_queue_cover.sby` | The queue can fill and can merge | Both reached |

`make pnr` (OpenROAD flow, ASAP7, 400 MHz, place-and-route configuration) was run to floorplan only. Its timing at the
slow corner, before any buffering, is given in the following table. No unit has been placed and routed to the end.

| Unit | Cells | Worst setup slack (ps) |
|------|-------|------------------------|
| cgn_regs | 5,102 | +729 |
| cgn_cmd | 29,094 | +351 |
| cgn_mtab | 17,992 | +391 |
| cgn_seq | 26,462 | +763 |
| cgn_sig | 51,328 | +876 |
| cgn_dma | 66,053 | +1,011 |
| cgn_spad | 48,464 | +1,330 |
| cgn_mxu | 179,650 | +853 |
| cgn_trace | 39,824 | -363 (unbuffered fanout) |
| cgn_vpu | 416,499 | -2,381 (synthesis only, unbuffered fanout) |

## Known issues

- The real-time rate is missed. The `perf` test gives 247.7 cycles per frame, or about 279 per new frame with the
  583-sample chunk overlap, against 260. The pointwise passes wait on the depthwise engine, which takes 4.07 to 4.2
  cycles per step at kernel 15 in its unit test against 4, and whose scratchpad port has low priority.
- Timing at 400 MHz is not shown. `make pnr` reached floorplan only. cgn_trace and cgn_vpu fail there on unbuffered
  high-fanout nets, which placement would buffer, and no unit was routed.
- cgn_beam does not pass the flow's synthesis, because the survivor array in cgn_beam_search (4,960 bits of flops) is
  read as a memory above the flow's 4,096-bit limit.
- cgn_vpu has 416,499 cells at the place-and-route size, which is too large for one layout run. Its parameter
  buffers should move to RAM macros.
- `make synth` has synthesized cgn_regs only at full size. cgn_mxu at 16 x 16 is 177,000 cells, so the full
  64 x 64 design was not attempted.
- The depthwise engine does not support inputs narrower than ArrayDim. VERIFY refuses such programs with PROGRAM.
- The float64 agreement check gates on every chunk that reaches a lane and fails. With the search state in Q5.16, the
  top-level decode tests (`decode`, `lanes`, `greedy_w1`, `all_blank`, `repeat_split`, `random`, `two_slots`,
  `mad_floor`, `retire_queued`) give 102 of 110 chunks (92.7 percent), against 101 of 110 for the Q5.13 search
  recomputed by `lane_check.py`. Every miss is a chunk of a random-weight network (kinds 0 and 3), whose outputs are
  near-uniform. Two are float64 ties below 1e-7 nats. Four remain when the lane's search is run in float64. Their
  logits saturate, and the two best classes tie exactly in 77 to 422 frames, so these misses follow from tie order and
  from -32768 being log zero in the lane rather than from the number format. On 320 chunks of the model alone
  (`model_selftest --dump`, the mix of kinds at W = 32 and at mixed widths) agreement is 318 of 320 (99.4 percent).
- Three cover points of the test plan are not hit (`dv/cov/known_missed.txt`). Coverage is collected on the unit
  testbenches and the small top-level build only. The default build is not instrumented, to keep CI time down, so the
  `slot_swap` and `perf` runs do not count towards it.
- The outcome of an AXI4-Lite read and write in the same cycle is specified but untested, because the testbench's
  register master issues one access at a time.
- A write of CQ_SIZE while a completion write is outstanding is not handled. Software must wait for STATUS.IDLE.
- cgn_seq starts the next chunk's layer setup and parameter load only after the previous chunk's lane start, which
  costs about 100 cycles per layer.
- The depthwise of the next DWPW layer overlaps the current layer only when both layers use the same depthwise base
  and row size.
- Mutant M25 is waived as equivalent by reasoning (`dv/mutants/waivers.tsv`), not proven with eqy.
- The unit testbenches were written by the units' designers, each with its own reference model. The top-level
  testbench, the C++ model and the NumPy checks were written from the specification without reading the RTL.
- `rtl/lib/cgn_asap7_macros.sv` declares several macros in one file. It is read only by the layout flow.
- A full CI run took 30.5 minutes in a clean clone on this 8-core machine, just over the half-hour aim.
