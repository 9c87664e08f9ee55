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
                          compute cmds  v  row counts  v    | stores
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
- Loads overlap compute: a step waits only for the input row it reads, the
  next layer's first tile loads while the current layer finishes, and
  output rows are stored as their row pairs complete.
- Status records are queued on their own write channel, and a job completes
  only when every record of it has its OKAY response.
- DMA with up to 8 read and 8 write bursts outstanding, 4 KiB splitting, data
  buffers on two-port SRAM macros and a skewed bank layout.
- 8 activation banks (48 KiB) and 4 weight banks (32 KiB) built from IHP
  SG13G2 SRAM macros, with per-macro sleep, per-PE clock gating that follows
  the masks down the pipeline, and clock-gated post-processor lanes.
- Abort and AXI errors retire every burst, clear every engine and report the
  failing layer. Per-layer status records carry cycle and term counters.

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, verification in `doc/verification.rst`, the
implementation flow in `doc/implementation.rst`, and the review findings in
`doc/design_review.rst`. A C register header is in `sw/wf_npu_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `rtl/include` localparam files, `sim.f` and `synth.f` file lists |
| `dv/` | testbench, unit testbenches, bound checkers, reference model, cases, proofs, coverage and mutant scripts |
| `doc/` | specification, architecture, design review, verification, implementation |
| `syn/` | elaboration check, synthesis and layout configuration, constraints, timing and report scripts |
| `sw/` | register header |

## Running

The test command is `make ci`. It runs lint, elaboration, the unit
testbenches, the top-level case list, the model self-test, the proofs,
coverage and the mutants, prints each step as it runs and ends with a line
`N passed, N failed`. `.ci/run` installs the Debian and Python packages and
calls it.

CI runs the tests on the instrumented builds (`make test-units`,
`make test-top-cov`) and then only merges their coverage files
(`make coverage-report`), so every testbench is built once and the verdicts
and the coverage come from the same runs. Unit testbenches are compiled at
`-O0` and the top-level testbench at `-O1` (`UNIT_OPT`, `TOP_OPT`). Where
`ccache` is installed, every Verilator build shares one cache in
`BUILD/ccache`, and a mutant copy recompiles only the parts of its unit
testbench that its line changes. Each CI step prints its wall time and the
processor time of its commands.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys reads the synthesis build and fails on latches, loops, undriven or multiply driven nets and initial values |
| `make test-units` | unit testbenches of every unit, each built with coverage counters |
| `make test-top` | top-level cases and random jobs of `dv/tests/lists/ci.txt` against the reference model |
| `make test-top-cov` | the same list on the top-level testbench built with coverage counters |
| `make formal` | SymbiYosys proofs of the FIFO, slot tokens, job queue, term serializer, DMA read and write bookkeeping and the store fence |
| `make coverage` | `test-units` and `test-top-cov`, then `make coverage-report`, which merges their coverage files into line, branch and cover point figures |
| `make mutants` | the mutants of `dv/mutants/mutants.tsv`, each against its test |
| `make targets` | the customer's four targets on the regression list, with PE toggle counts, speedup and power figures |
| `make xcheck`, `make xcheck-job` | Icarus run of the RTL from unknown state, checking the ports through reset and one job |
| `make synth` | hierarchical OpenROAD-flow synthesis of the whole block and OpenSTA at the slow and fast corners |
| `make pnr`, `make pnr-check` | layout of one unit (`PNR_TOP`, the PE by default) and the check of its reports |
| `make gate` | gate-level PE netlist: reset from unknown state in Icarus and one top-level case in Verilator |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy,
Icarus Verilog, Python 3 with NumPy, onnx and onnxruntime, and for the flow
targets ORFS with the IHP SG13G2 PDK.

## Measured results

The target figures were measured at AXI latency 40 with 20% random
backpressure on every channel, by the make target named beside them, on the
regression list. The script finds no layer records for the 200 random
seeds, so they count only towards bit-exact output, and it reports the
TOTAL of `push_at_start` without comparing it, because that case places
its pushes by a sweep of delays rather than by the model.

| Target | Limit | Measured | Target |
|---|---|---|---|
| Bit-exact output | every test | 263 of 263 cases bit-exact against the model, and onnxruntime agrees with the model on the gesture network | `make targets` |
| Per-layer cycles against the model | 3% | met: 161 of 161 layers within 3%, worst 2.7% (`corner_min_values` layer 0.1) | `make targets` |
| DMA stalls on conv layers | 5% | missed: 180 of 280 conv layers over, 4.1% of all conv cycles, of which 3.7% before a layer's first step (144 of the layers are the small jobs of `push_at_start`) | `make targets` |
| PE register toggles, 50% zeros against dense | 60% | met: 59.2% | `make targets` |

| Check | Figure | Target |
|---|---|---|
| Line and branch coverage of the RTL | 99.9% of lines, 98.9% of branches, 41 of 41 cover points | `make coverage` |
| Mutants | 30 live rows: 25 killed, 4 proved equivalent, 1 waived, none open | `make mutants` |
| Proofs | 7 proofs pass; the DMA read and write proofs are bounded at 16 cycles and the store fence at 30 | `make formal` |
| Random jobs | 200 of 200 seeds of the regression list pass, with the status records and `irq` checked at every job count; 6 of them run in CI | `make test-top` |
| Four-state check of the ports | reset and one job under Icarus, no unknown output | `make xcheck`, `make xcheck-job` |
| Layout of the PE (`wf_pe`), the only unit laid out | no router DRC violation, worst setup +0.56 ns and hold +0.19 ns over the slow and fast corners | `make pnr` |
| Routed PE netlist | leaves reset from unknown state with every control output known (Icarus), and `conv3x3_s1_pad1_int8` passes with it in all 64 positions | `make gate` |

Synthesis of the whole block before placement, with the flow's Verilog
frontend and every module kept (`make synth`): 1,583,182 cells, 112,120 flops, 21.3 mm2 of standard cells and 3.2 mm2 of SRAM macros. The worst setup slack at the slow corner is +3.370 ns both as synthesized and with nets above fanout 32 buffered, and hold fails only at SRAM address pins (-0.166 ns). See
`doc/implementation.rst` for the figures of each unit.

This is not a release. A release passes `make pnr`, and only the PE has
been laid out. The DMA stall target is also missed, as listed below.

## Known issues

Each line is a missed target, a failing or missing check, or a weakness
found by a probe or by reading the design.

- DMA stalls miss the 5% target, and the part that misses is the wait before a layer's first step: 3.7% of all conv cycles against 0.4% after it, and 174 of the 180 layers over 5% exceed the limit before their first step alone. These are first loads that no compute hides: the 12x12 layers of the error, abort and reset cases (6.0% to 6.7%), single-layer cases (`conv3x3_s2_pad1_int8` 16.2%, 14.3% of it before its first step), the pointwise layer pw4 of the gesture stream (8.3% to 8.7%), the chained 1x1 layers of `chain6_1x1` (22% to 72%) and 96 of the 144 small single-layer jobs of `push_at_start`, which times pushes to job starts. Five layers exceed the limit after their first step: layer 0.2 of `corner_min_values` (9.1%), layer 0.2 of `masks_r6` in three runs (5.8%) and `out16_drain_1x1` (5.5%). The large conv layers stay low (`toggle_dense` 1.3%, `multi_tile_dbl` 1.1%, conv1 of the gesture stream 0% to 1.5% and conv2 0.4%). These figures are from `make targets` on the regression list.
- Per-layer cycles meet the 3% target, but the model still departs from
  the design where the specification leaves the timing open (verification
  guide, Where the model is not exact). The model does not delay a step
  whose operand reads come late, follows the weight chunk rules back over
  two chunks only, and its DMA_WAIT is above the design's on most layers.
- The block as a whole has not passed layout. `make pnr` lays out one unit
  at a time, and only the PE has been laid out. It passes, but the command
  processor, the DMA, the scratchpad with its macros, the operand fetch,
  the term encoder, the post-processor and the register block have not
  been through the flow. The larger of them (43,699 to 175,708 cells as
  synthesized) need several hours of routing each at the rate the PE
  routed. The PE passed on its third attempt, after the core utilization
  was lowered from 45% to 35% and the placement density from 0.60 to 0.55.
- Hold fails before placement at SRAM address pins of the DMA buffers
  (-0.166 ns) and the scratchpad weight banks (-0.128 ns), left to the
  flow's hold repair after clock tree synthesis. The whole block has only
  been synthesized and timed without wires; it has not been placed.
- Area is out of proportion in the PE array (14.4 mm2 of 24.5 mm2), where
  the exponent histogram of each PE (13,560 cells) dominates. The term
  encoder, operand fetch, post-processor and DMA were reduced (see
  `doc/implementation.rst`); the histogram was not.
- Verilator folds the cover points of a generate loop into one point, so
  combinations of operation and precision, kernel sizes, paddings and error
  codes are not measured apart.
- A layer whose producer had more than 8 row tiles finds the producer's
  first stores gone from the 8-entry store table, so its load waits for
  every earlier store and gains no overlap.
- The top-level job checker needs every status record's OKAY response at
  least 3 cycles (`irq_job`) before the JOBS_DONE read that counts its job.
  That is exact when the read follows the previous one within 3 cycles.
  Script accesses put 4 or 5 cycles between the background reads, and the
  reads stop from a `wait_read` to the next command and around a reset, so
  a job counted after such a gap can pass with its last OKAY in or after
  the cycle of the count change. In the CI list 27 of 210 jobs were counted
  after such a gap, 24 of them in `push_at_start`.
- The term encoder starts a last step one cycle after the post-processor's
  drain acknowledge, which costs one cycle per held pass.
- The post-processor lanes run on gated clocks. Their hold margin (0.123 ns)
  was measured with ideal clocks.
- The testbench memory flags a read only against write bursts whose
  address it has accepted. A deliberate fault that lets the read engine
  count a store in flight as complete makes it fire in `chain3_fence`, but
  faults that send a load before its store's first address are caught only
  by the output check.
- CI has not been timed on two cores. `.ci/run` from a fresh clone with an
  empty HOME took 22 minutes on an eight-core machine while `make targets`
  ran beside it, with `make ci` at 1,308 s and 3,224 s of processor time
  (218 passed, 0 failed). From that processor time it needs about 27
  minutes on two cores, just inside the aim of half an hour.
