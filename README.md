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
  for a failed completion write.
- Exact lower median and MAD per chunk by radix histograms, scaling to INT8 with counted saturation and a MAD floor.
- 64 x 64 INT8 array with shadow weights swapped with the data wavefront, 512-row accumulator, double-buffered weight
  tiles, strides 1 to 6, dilations 1 to 8, kernels 1 to 15, channels 1 to 256.
- Post-processing with bias, 16-bit multiplier, rounding shift, ReLU or a 256-entry table, residual add, and a
  depthwise engine overlapped with the pointwise layers.
- Two decoder lanes with a 48-bit prefix hash, a folded merge of extensions, a sorted insertion queue of depth 32, and
  traceback with Phred qualities and a move table.
- Four model slots that are loaded, verified, activated, retired and erased while chunks run.

The design is specified in `doc/interface.rst` (ports, registers, formats, numeric rules) and
`doc/decoder.rst` (decoder lanes), described in `doc/architecture.rst`, and its review record is
`doc/design_review.rst`. Software sees the block through `include/cgn_regs.h`.

## Layout

| Folder       | Contents                                                                     |
|--------------|------------------------------------------------------------------------------|
| `rtl/`       | RTL, one folder per unit, `rtl/cgn_top.f` lists the whole design              |
| `dv/unit/`   | Unit testbenches                                                             |
| `dv/tb/`     | Class-based top-level testbench                                              |
| `dv/model/`  | Bit-exact C++ reference model, called over DPI-C                             |
| `dv/py/`     | NumPy checks of the convolutions and of the beam search                      |
| `dv/mutants/`| Mutant table and runner                                                      |
| `formal/`    | SymbiYosys proofs                                                            |
| `syn/`       | OpenROAD flow configuration for ASAP7                                        |
| `doc/`       | Specification and design documents                                           |

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy, and the OpenROAD flow for
`make synth` and `make pnr`.

| Target          | What it does                                                                      |
|-----------------|-----------------------------------------------------------------------------------|
| `make lint`     | Verilator `-Wall` and slang on both shipped builds (`cgn_top`, `cgn_top_pnr`)     |
| `make elab`     | Yosys elaboration of both builds, failing on latches, loops and driver faults     |
| `make test`     | Unit tests, top-level tests on both configurations, NumPy checks                  |
| `make formal`   | SymbiYosys proofs                                                                 |
| `make coverage` | Line and branch coverage with cover points                                        |
| `make mutants`  | The mutant table run against its tests                                            |
| `make synth`    | Synthesis and timing at full size, unit by unit                                   |
| `make pnr`      | OpenROAD flow of one unit (`UNIT=cgn_regs`) at the place-and-route size           |

CI runs `.ci/run`, which installs what it needs and calls `make lint elab test formal coverage mutants`.
