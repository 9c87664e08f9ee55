# Wilberforce-NPU

Wilberforce-NPU is a term-serial CNN inference engine for a 60 GHz radar
sensor SoC. It has 1,024 lanes (8 by 8 processing elements of 16 lanes),
takes INT8 or INT16 operands per layer, accumulates in INT32, and carries
80 KiB of SRAM scratchpad. Operands are recoded into signed powers of two and
only their nonzero terms are issued, so a layer costs cycles and switching
energy in proportion to the terms of its operands. The block is written in
Verilog-2005 for IHP SG13G2 at 80 MHz, with an AXI4 master (64-bit), an APB4
slave (32-bit) and one level interrupt.

```
           APB4                                    AXI4 (64-bit)
             |                                          |
         +-------+    jobs, events    +---------+  +---------+
         |wf_regs|<------------------>| wf_cmd  |->| wf_dma  |<--> SoC memory
         +-------+                    +---------+  +---------+
                                        |  slot tokens |    ^
                          compute cmds  v              v    | stores
         +--------+   operand    +---------+     +---------+
         | wf_opf |<-------------| wf_spad |<----| wf_post |
         +--------+   reads      +---------+     +---------+
             | operand sets                           ^ drain
             v                                        |
         +---------+  term buses  +--------------------------+
         | wf_tenc |------------->| wf_pe_array (8 x 8 PEs)  |
         +---------+              +--------------------------+
```

## Features

- Convolution with stride 1 or 2, kernels 1 to 7, padding 0 to 3, depthwise
  convolution, fully connected layers, and cascading of small layers through
  the scratchpad.
- Every combination of INT8 and INT16 activations and weights, INT8 or INT16
  outputs, INT32 accumulation modulo 2^32.
- Requantization bit-exact with onnxruntime's QLinearConv (FP32 scale, ties
  to even), ReLU, 2 by 2 max-pool in floor mode.
- Non-adjacent-form term encoder (at most 4 terms for INT8, 8 for INT16),
  lanes synchronized at the step, exponent histogram with a grouped adder
  tree, two accumulators per PE and a drain copy so passes run back to back.
- Job queue of 4, descriptor check, row and weight tiles with double
  buffering, slot tokens between engines, weight prefetch of the next layer,
  and a store fence that waits only for overlapping stores.
- DMA with up to 8 read and 8 write bursts outstanding, 4 KiB splitting and
  a skewed bank layout, so loads and stores stream while the array computes.
- 8 activation banks (48 KiB) and 4 weight banks (32 KiB) built from IHP
  SG13G2 SRAM macros, with per-macro sleep and per-PE clock gating.
- Abort and AXI errors retire every burst, clear every engine and report the
  failing layer; per-layer status records with cycle and term counters.

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, and verification in `doc/verification.rst`. A C
register header is in `sw/wf_npu_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `rtl/include` localparam files, `sim.f` and `synth.f` file lists |
| `dv/` | testbench, unit testbenches, bound checkers, reference model, cases, proofs |
| `doc/` | specification, architecture, design review, verification |
| `syn/` | elaboration check, synthesis configuration and constraints |
| `sw/` | register header |

## Running

The test command is `make ci`. It runs lint, elaboration, the unit
testbenches, the top-level case list, the model self-test and the proofs,
and ends with a line
`N passed, N failed`. `.ci/run` installs the Python packages and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys reads the synthesis build and fails on latches, loops, undriven or multiply driven nets and initial values |
| `make test-units` | unit testbenches of every unit |
| `make test-top` | top-level cases of `dv/tests/lists/ci.txt` against the reference model |
| `make formal` | SymbiYosys proofs of the FIFO, slot tokens, job queue and term serializer |
| `make targets` | the customer's four targets on the regression list, with PE toggle counts |
| `make coverage` | line and branch coverage of the unit and top-level tests, and the cover points |
| `make mutants` | the 29 mutants of `dv/mutants/mutants.tsv`, each against its test |
| `make synth` | OpenROAD-flow synthesis and OpenSTA at the slow and fast corners |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python
3 with NumPy, onnx and onnxruntime.

## Measured results

Every figure below was measured at AXI latency 40 with 20% random
backpressure on every channel, by the make target named beside it.

| Target | Limit | Measured | Target |
|---|---|---|---|
| Bit-exact output | every test | 45 of 45 cases bit-exact, and onnxruntime agrees with the model on the gesture network | `make targets` |
| Per-layer cycles against the model | 3% | 95 of 97 layers within 3%, worst 8.6% (fully connected, 12,288 inputs) | `make targets` |
| DMA stalls on conv layers | 5% | 5 of 89 layers within 5%; 8.6% of all conv cycles; large layers 1.7% to 5.7% | `make targets` |
| PE register toggles, 50% zeros against dense | 60% | 59.2% | `make targets` |

Synthesis at the slow corner (1.08 V, pre-placement, no wire load, `make
synth SYNTH_TOP=<unit>`) was run unit by unit. See `doc/implementation.rst`
for the table. The whole design has not been synthesized.

## Known issues

Each line is a missed target, a failing or missing check, or a weakness
found by a probe or by reading the design.

- DMA stalls miss the 5% target on small conv layers. The first input load
  of a layer and a chained layer's wait for its predecessor's stores cannot
  be hidden at latency 40; only cascading keeps such maps on chip.
- Per-layer cycles miss the 3% target on the fully connected layer of
  12,288 inputs (8.6%), whose weight stream the model does not yet follow,
  and on very small 1 by 1 layers (up to 30% on a six-layer probe job that is
  not in the suite).
- The whole design has not been synthesized. The flat run was stopped in
  ABC mapping after about two hours, and so was `wf_pe_array` alone.
  Pre-placement unit timing fails in `wf_tenc` (-1.3 ns, a serializer load
  enable with a fanout of about 8,000 that ABC buffered as a chain) and
  holds at the macro data pins of `wf_spad` (-0.09 ns, left to hold repair).
  The post-processor stall is still one net of about 5,300 loads.
  Layout (`make pnr`) and gate-level simulation were not run.
- Status records are written behind the next layer's store, so software may
  see a record a layer late. The next layer is issued only once the status
  write of the layer two before it has its response.
- INT16 outputs drain at about two cycles per pixel at the top level.
- `wf_pwr` has no unit testbench; bank sleep is checked only by the
  scratchpad checker in the top-level cases.
- The fence-table overflow path (a load behind more than 8 outstanding
  stores) is checked only loosely by the command-processor unit testbench.
- The testbench is two-state, so no check looks for X on the ports; the
  radar model writes without backpressure; the write-once check allows a
  rewrite after the block has read the word.
- Mutants (`make mutants`): of the 29 rows, 22 are killed (2 by tests added
  for them), 3 are proved equivalent with eqy and 2 are waived. Two survive:
  row 6 (the write channel's priority of status records over stores, which
  the specification does not define, so no test can see it) and row 30 (an
  out-of-range loop index in `wf_tenc` that is very likely equivalent, but
  eqy did not finish on that unit). The mutant run is not part of CI: it
  takes about 40 minutes on 2 cores and fails on the two open rows.
- Coverage (`make coverage`) was measured on the unit testbenches only:
  88.1% of line points and 86.8% of branch points, below the 90% target,
  without the post-processor, whose unit testbench runs into its watchdog in
  the coverage build (cycle counts differ from the plain build from about
  cycle 300, which points to a race in that testbench). The top-level
  coverage build was stopped while still compiling, so the cover
  points of the test plan were not measured. Coverage is not part of CI.
- CI (`make ci`) runs lint, elaboration, the unit and top-level tests, the
  model self-test and the proofs. It took 7 minutes 44 seconds on 8 cores
  from a fresh clone (18.6 minutes of CPU time), so it exceeds its aim of ten
  minutes on a 2-core machine.
