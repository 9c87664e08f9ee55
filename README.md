# Wilberforce-NPU

Wilberforce-NPU is a term-serial CNN inference engine for a 60 GHz radar
sensor SoC. It has 1,024 lanes (8 by 8 processing elements of 16 lanes),
takes INT8 or INT16 operands per layer, accumulates in INT32, and carries
80 KiB of SRAM scratchpad. Operands are recoded into signed powers of two and
only their nonzero terms are issued, so a layer costs cycles and switching
energy in proportion to the terms of its operands. The block is written in
Verilog-2005 for IHP SG13G2 at 80 MHz, with an AXI4 master (64-bit), an APB4
slave (32-bit) and one level interrupt.

The repository also holds the first companion block, a radar range-Doppler,
CFAR and angle-estimation chain with its own DMA (`wf_rdr_top`, see Radar
chain below). It is usable alone, and the NPU does not depend on it.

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
  failing layer. From an error response on, no burst of the failing layer
  or a later one is addressed, while earlier layers finish. Per-layer status
  records carry cycle and term counters.

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, verification in `doc/verification.rst`, the
implementation flow in `doc/implementation.rst`, and the review findings in
`doc/design_review.rst`. A C register header is in `sw/wf_npu_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `rtl/include` localparam files, `sim.f` and `synth.f` file lists; the radar chain in `rtl/rdr` with its own include files and file lists |
| `dv/` | testbench, unit testbenches, bound checkers, reference model, cases, proofs, coverage and mutant scripts; the radar chain's in `dv/rdr` |
| `doc/` | specification, architecture, design review, verification, implementation |
| `syn/` | elaboration check, synthesis and layout configuration, constraints, timing and report scripts |
| `sw/` | register headers of the NPU and the radar chain |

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
| `make gate` | gate-level netlist of `PNR_TOP`: reset from unknown state in Icarus and one top-level case in Verilator (a unit testbench for the reduced units) |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy,
Icarus Verilog, Python 3 with NumPy, onnx and onnxruntime, and for the flow
targets ORFS with the IHP SG13G2 PDK.

## Measured results

The target figures were measured at AXI latency 40 with 20% random
backpressure on every channel, by the make target named beside them, on the
regression list. The script finds no layer records for the 200 random
seeds, the 40 seeds with a failing transfer and the 40 seeds with many
layers in flight, so they count only towards bit-exact output, and it
reports the
TOTAL of `push_at_start` without comparing it, because that case places
its pushes by a sweep of delays rather than by the model.

| Target | Limit | Measured | Target |
|---|---|---|---|
| Bit-exact output | every test | met: 356 of 356 cases bit-exact against the model, and onnxruntime agrees with the model on the gesture network | `make targets` |
| Per-layer cycles against the model | 3% | missed: 175 of 176 layers within 3%; layer 1.3 of `peek_err_cascade`, a 121-cycle layer whose weight load met slow random read beats, is 5.8% over. The next worst is 2.7% (`fc_ignored_fields` layer 0.0) | `make targets` |
| DMA stalls on conv layers | 5% | missed: 189 of 289 conv layers over, 4.2% of all conv cycles, of which 3.8% before a layer's first step (144 of the layers are the small jobs of `push_at_start`) | `make targets` |
| PE register toggles, 50% zeros against dense | 60% | met: 59.2% | `make targets` |

| Check | Figure | Target |
|---|---|---|
| Line and branch coverage of the RTL | 99.9% of lines, 98.9% of branches, 41 of 41 cover points | `make coverage` |
| Mutants | 32 live rows: 26 killed, 5 proved equivalent, 1 waived, none open | `make mutants` |
| Proofs | 7 proofs pass; the DMA read and write proofs are bounded at 16 cycles and the store fence at 30 | `make formal` |
| Random jobs | 200 of 200 seeds of the regression list pass, with the status records and `irq` checked at every job count, and so do 40 of 40 seeds with one failing transfer under the error monitor and 40 of 40 seeds that keep many layers in flight behind slow write responses; 6, 3 and 3 of them run in CI | `make targets`, `make test-top` |
| CI on two cores | 502 passed, 0 failed in 23 min 30 s, `.ci/run` from a fresh clone with an empty HOME under `taskset -c 0,1` | `make ci` |
| Four-state check of the ports | reset and one job under Icarus, no unknown output | `make xcheck`, `make xcheck-job` |
| Routed netlists of the PE, the register block, the command processor and the DMA | leave reset from unknown state with every control output known (Icarus), and `conv3x3_s1_pad1_int8` passes with each in place of its RTL (the DMA with the SRAM macro models); with the command processor's netlist, so do the three `inflight_` cases, `peek_err_cascade`, `casin_check_err` and other error and abort cases, and with the DMA's the three `inflight_` cases, three `random_inflight_` seeds and several other error cases (`doc/implementation.rst` lists them) | `make gate PNR_TOP=wf_pe`, `wf_regs`, `wf_cmd`, `wf_dma` |
| Synthesized netlists of the other units | leave reset from unknown state with every control output known (Icarus); the term encoder's unit testbench passes with its 2 by 2 netlist | `make gate-reset` |

Synthesis of the whole block before placement, with the flow's Verilog
frontend and every module kept (`make synth`): 1,583,182 cells, 112,120 flops, 21.3 mm2 of standard cells and 3.2 mm2 of SRAM macros. The worst setup slack at the slow corner is +3.370 ns both as synthesized and with nets above fanout 32 buffered, and hold fails only at SRAM address pins (-0.166 ns). See
`doc/implementation.rst` for the figures of each unit.

### Layout of the units

Each unit is laid out on its own with the one `syn/config.mk` and
`syn/constraint.sdc`, by `make pnr PNR_TOP=unit`. The term encoder and the
post-processor are laid out at a 2 by 2 array of 16-lane PEs, chosen by the
define `WF_PNR_SMALL` in `rtl/include/wf_params.vh`; the full-size build is
unchanged. Slacks are the worst over the slow and fast corners at 80 MHz.

| Unit | Array | Cells | Die | Worst setup / hold (ns) | Router DRC | Result |
|---|---|---|---|---|---|---|
| `wf_pe` | 8 x 8 | 16,558 | 0.650 mm2 | +0.56 / +0.19 | 0 | pass |
| `wf_regs` | 8 x 8 | 644 | 0.039 mm2 | +2.53 / +0.19 | 0 | pass |
| `wf_cmd` | 8 x 8 | 50,119 | 3.063 mm2 | +1.19 / +0.18 | 0 | pass |
| `wf_dma` | 8 x 8 | 24,279 | 2.090 mm2 | +2.33 / +0.08 | 0 | pass |
| `wf_spad` | 8 x 8 | 54,456 | 8.613 mm2 | +0.14 / +0.20 after clock tree | not routed | fail: global routing congested |
| `wf_opf` | 8 x 8 | 163,093 | 5.701 mm2 | +2.35 / +0.20 at floorplan | not routed | not laid out |
| `wf_tenc` | 2 x 2 | 37,176 | 1.544 mm2 | +3.66 / +0.20 after global route | in detailed routing | not finished |
| `wf_post` | 2 x 2 | 29,030 | 1.368 mm2 | +2.29 / +0.20 after global route | 0 so far | not finished |

"Not finished" rows were still in the flow when these figures were taken
and have no final report; their figures are the last stage's. See
`doc/implementation.rst` for the runs.

This is not a release. A release passes `make pnr` on every unit, and only
the PE, the register block, the command processor and the DMA have passed. The DMA stall target is also
missed, as listed below.

## Known issues

Each line is a missed target, a failing or missing check, or a weakness
found by a probe or by reading the design.

- DMA stalls miss the 5% target, and the part that misses is the wait before a layer's first step: 3.8% of all conv cycles against 0.4% after it, and 183 of the 189 layers over 5% exceed the limit before their first step alone. These are first loads that no compute hides: the 12x12 layers of the error, abort and reset cases (6.0% to 7.3%), single-layer cases (`conv3x3_s2_pad1_int8` 16.2%, 14.3% of it before its first step, `apb_held_reset` 15.1%), the pointwise layer pw4 of the gesture stream (8.3% to 8.7%), the chained 1x1 layers of `chain6_1x1` (22% to 72%) and 96 of the 144 small single-layer jobs of `push_at_start`, which times pushes to job starts. Five layers exceed the limit after their first step: layer 0.2 of `corner_min_values` (9.1%), layer 0.2 of `masks_r6` in three runs (5.8%) and `out16_drain_1x1` (5.5%). The large conv layers stay low (`toggle_dense` 1.3%, `multi_tile_dbl` 1.1%, conv1 of the gesture stream 0% to 1.5% and conv2 0.4%). These figures are from `make targets` on the regression list.
- Per-layer cycles miss the 3% target on one layer of 176, the last
  layer of the fresh chain in `peek_err_cascade` (128 cycles against 121).
  Its first step waits for a 24-beat weight load, and the memory's random
  read-valid flag stretched that load by 7 cycles. Layers of about 120
  cycles move by up to 10% this way, which the mean-rate model cannot
  follow. The model also departs from the design where the specification
  leaves the timing open (verification guide, Where the model is not
  exact): a stored layer ends 2 cycles after its last write response, and
  the model spaces two complete store rows 2 cycles apart where the design
  reads them back to back. The model does not delay a step
  whose operand reads come late, follows the weight chunk rules back over
  two chunks only, and its DMA_WAIT is above the design's on most layers.
- The block as a whole has not passed layout. Only the PE, the register
  block, the command processor and the DMA pass `make pnr`. The command
  processor's worst setup path still runs into its output `cmd_rd_cmd`
  (from `u_fetch.fetch_job_addr[6]`, +1.19 ns after the repair of the
  routed design; the repair after global routing needed its full margin on
  the same output), and the DMA's hold margin
  is +0.08 ns, into a data pin of a write buffer macro. The scratchpad's global
  routing ended congested (2,286 overflowing edges in the channels between
  activation-bank macros stacked by the macro placer), so it needs a
  larger halo or a placement by hand. The operand fetch cannot shrink with
  the array define, because its column rotation is written for 8 columns,
  and at 147,650 cells it was not laid out. The term encoder and
  post-processor runs had not finished when these figures were taken. The
  DMA runs with `SKIP_INCREMENTAL_REPAIR`, because the incremental global
  router once stopped on a heap underflow (GRT-0183).
- Gate-level runs of the routed netlists were made for the PE, the
  register block, the command processor and the DMA only. The other units'
  synthesized netlists pass the reset check from unknown state, and the
  scratchpad's top-level gate build has not been run. The reference model takes only the
  8 by 8 array, so the reduced term encoder is checked in its own unit
  testbench, and the reduced post-processor only by the reset check,
  because its unit testbench's vectors are fixed at 8 channels.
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
- The hold that keeps a CASOUT layer's output slot awake after the layer
  ends is released by the end of any CASIN layer reading the slot, not
  only by the end of its consumer. When the producer starts before the
  previous layer, which reads the same slot, has ended, the map sleeps from
  the producer's end until its consumer starts (in `inflight_ok_12`, slot 1 from cycle 594 to 1423).
  A sleeping macro keeps its contents, so results are exact, and the
  slot-use checker models the release as the design makes it.
- A held status record in `wf_cmd_stat` is loaded or cleared on the DMA's
  ready alone, even while the full response tracker keeps valid low. The
  limit of 8 layers in flight leaves no room for a record while the tracker
  is full, and the DMA raises ready only with valid, so no record is lost.
  The checker assertion `a_record_kept` guards it.
- The cycle model leaves out the limit of 8 layers in flight. It binds only
  when write responses take longer than several layers' work, so the cases
  with slow write responses report TOTAL without comparing it.
- The error monitor finds the layer of a descriptor read by its address.
  When a refused push and a later accepted push share a descriptor address,
  it can credit the read to the refused layer, which makes its count of
  layers waiting for their records too low, never too high.
- When a bound checker stops a run before the testbench prints its
  verdict, the runner gives the checker's stop as the reason, even if the
  script reported an earlier failure. The run's log keeps both.
- The specification's abort paragraph does not say that a job whose last
  status record was sent before the abort can still complete during it,
  setting IRQ_STATUS.JOB together with ABORT. The rule under Jobs allows it.

## Radar chain

The repository also holds the first companion block, the radar chain
`wf_rdr_top`. It turns one frame of FMCW radar ADC samples in SoC memory
into a range-Doppler map in the NPU's input map layout, a CFAR detection
list and an angle for every detection. It is usable alone and has no port
to the NPU. It has its own file lists (`rtl/rdr/sim.f`, `rtl/rdr/synth.f`),
include files (`rtl/rdr/include`), specification (`doc/rdr_interface.rst`),
architecture (`doc/rdr_architecture.rst`), verification guide
(`doc/rdr_verification.rst`), reference model (`dv/rdr/model`), testbench
(`dv/rdr/tb`), register header (`sw/wf_rdr_regs.h`) and make targets
(`rdr-*`), and shares the NPU's SRAM, FIFO, clock gate and reset
synchronizer wrappers.

```
            APB4                                     AXI4 (64-bit)
              |                                           |
        +-----------+  frames  +-----------+  commands +-----------+
        |wf_rdr_regs|<-------->| wf_rdr_seq|---------->| wf_rdr_dma|<--> SoC memory
        +-----------+          +-----------+           +-----------+
                                 | pass starts,           |      ^
                                 v descriptor             v      | map rows, records,
        +-----------+  samples +-----------+         ADC, windows | status record
        | wf_rdr_win|<---------| wf_rdr_cube|<---+    +-----------+
        +-----------+          +-----------+     |    | wf_rdr_pow|-- map memory
              | windowed             ^  angle    |    +-----------+
              v samples              |  reads    |          ^  |
        +-----------+  bins    +-----------+     |          |  v map reads
        | wf_rdr_fft|--------->| wf_rdr_ang|     +----------+ +-----------+
        +-----------+          +-----------+  cube writes,    |wf_rdr_cfar|
              |  outputs to cube, power and angle units        +-----------+
              +------------------------------------------------> detections
```

### Features

- Frames described by an 80-byte descriptor in SoC memory and pushed into a
  2-entry queue over APB; the next frame's descriptor is read and checked
  while the current one runs.
- Range FFT of every chirp and channel (N = 8 to 256, real or complex INT16
  input), Doppler FFT of every range bin (D = 8 to 64), C = 1 to 4 receive
  channels, up to 8,192 cube samples and 4,096 map cells.
- One pipelined single-path delay feedback FFT engine, radix 2^2 with a
  radix-2 first stage for odd sizes, one sample per cycle, per-stage scaling
  with rounding or saturation, bit-reversed output written at its natural
  address, and saturation counting.
- Window tables loaded every frame, window and calibration multiplies in
  Q1.15, power summed over channels, a fixed-point log2 and an INT8 or INT16
  map, summed or per channel, with the Doppler axis centred or not.
- CFAR along range, along Doppler (cyclic) or both, cell averaging, greatest
  of or smallest of, guard and training cells, threshold and peak check,
  and a 256-entry detection FIFO so the CFAR pass never waits.
- Angle estimation by an NA-point FFT (8 to 64) across the calibrated
  channels, with a 64-bit detection record per detection and a status
  record per frame.
- Chirp credits from `chirp_tick` that survive errors and aborts as a debt,
  errors owned by their frame, abort with every burst retired, and the
  abort, wait for idle, reset procedure for a live bus.
- AXI4 master with up to 8 read and 8 write bursts outstanding and 4 KiB
  splitting, per-unit clock gates and memory sleep.

### Running

`make ci` runs the radar chain's lint, elaboration check, unit tests, top-level
cases, model self-test, proofs, coverage and mutants after the NPU's steps.

| Target | What it does |
|---|---|
| `make rdr-lint` | Verilator `-Wall` and slang on the radar simulation and synthesis builds |
| `make rdr-elab` | Yosys reads the radar synthesis build and fails on latches, loops, undriven or multiply driven nets and initial values |
| `make rdr-test-units` | the FFT and CFAR unit testbenches against the reference model |
| `make rdr-test-top`, `make rdr-test-top-cov` | the cases of `dv/rdr/tests/lists/ci.txt` on the top-level testbench, the second on the build with coverage counters |
| `make rdr-selftest` | the reference model's self-test, with the floating-point chain as the independent check |
| `make rdr-formal` | SymbiYosys proofs of the DMA read and write engines, the frame queue, the chirp credits and the detection FIFO |
| `make rdr-coverage-report` | line, branch and cover point figures of `rtl/rdr` |
| `make rdr-mutants` | the rows of `dv/rdr/mutants/mutants.tsv`, each against its test |
| `make rdr-targets` | the customer's targets on `dv/rdr/tests/lists/targets.txt` |
| `make synth SYNTH_TOP=wf_rdr_top` | synthesis and timing of the radar chain |

### Measured results

The targets were measured at AXI latency 40 with 20% random backpressure on
every channel, by the make target named beside them.

| Target | Limit | Measured | Target |
|---|---|---|---|
| Bit-exact output | every test | 15 of 15 cases of the targets list bit-exact against the model; 108 of 108 cases of the CI list pass with every map row, detection record and status record checked | `make rdr-targets`, `make rdr-test-top` |
| Frame cycles against the model | 3% | met: 17 of 17 frames of the targets list within 3%, worst +0.9% (`cfar_both_so`), every pass within 1.4% | `make rdr-targets` |
| Reference frame: range, Doppler, map and CFAR passes | 32,768 cycles | met: 22,108 cycles | `make rdr-targets` |
| Reference frame: angle pass | one record per NA cycles plus one tail | met: with NA = 64 and 256 records it ends 13,152 cycles after the CFAR pass against a bound of 16,592; with NA = 8 it ends 2 cycles after it | `make rdr-targets` |

| Check | Figure | Target |
|---|---|---|
| Line and branch coverage of `rtl/rdr` | 99.8% of lines, 98.3% of branches, 54 of 55 cover points | `make rdr-coverage-report` after `make rdr-test-units rdr-test-top-cov` |
| Mutants | 30 live rows: 25 killed, 4 proved equivalent, 1 waived | `make rdr-mutants` |
| Proofs | 5 proofs: frame queue and chirp credits by k-induction, DMA read (depth 14 and 16), DMA write (depth 16 and 24) and detection FIFO (depth 24, at 8 entries) bounded | `make rdr-formal` |
| Model self-test | 93 of 93 checks, including the FFT accuracy bound against NumPy's FFT and point targets found by both the fixed-point model and a floating-point chain | `make rdr-selftest` |
| Unit testbenches | FFT (every size, masks, gaps, size changes) and CFAR (118 cases) bit-exact against the model | `make rdr-test-units` |

Synthesis of `wf_rdr_top` before placement (`make synth
SYNTH_TOP=wf_rdr_top`): 226,515 cells, 22,440 flops, 3.0 mm2 of standard
cells and 2.2 mm2 in 21 SRAM macros. The worst setup slack at the slow
corner is +0.588 ns with nets above fanout 32 buffered. See
`doc/implementation.rst` for the figures of each unit.

### Known issues

- The radar chain has not been placed or routed. As synthesized, the FFT
  fails setup by 53 ns on four flop nets of 542 to 1,474 loads (the FFT's
  advance enable and the low pointer bits of the first three delay lines),
  which the flow's buffer trees are expected to fix; with fanout buffering
  the worst slack is +0.588 ns. Hold fails before placement only at SRAM
  macro pins (-0.209 ns).
- The FFT is 57% of the standard-cell area, and 80,958 of its cells are
  buffers that synthesis chains onto those nets. Its area after the flow
  rebuilds them has not been measured. Its worst buffered path (28 logic
  cells, from the sequencer's FFT size through the stage entry decode) is
  above the 20 to 25 cells the design aims for, though it meets the clock.
- With C = 1 the Doppler pass waits for the map row buffer: a range bin
  starts only when the row two bins back has been written out, so
  `map_4096` (C = 1, D = 32) takes 8,163 cycles for 4,096 cells. A third
  and fourth row would roughly halve this (measured on a local build), and
  were not built.
- Frame cycles of frames shorter than about 4,000 cycles are up to 4% off
  the model, because pipeline delays of a few tens of cycles are then a
  large share of the frame. The targets list has no such frame, and the CI
  list prints these figures without judging them.
- The cover point of a push refused during a drain is not hit, because no
  case pushes between an error or abort and the end of its drain.
- Same-cycle cases that a script cannot place are not tested at the top
  level: an error response during a drain, FRAME_PUSH in the cycle of a
  frame start, a tick in the cycle of CREDIT_CLR, and ABORT in the cycle of
  a frame's last status response (this last one was run by hand once, on a
  one-cycle window that a timing change moves).
- A descriptor read already presented to the read engine goes out after
  CTRL.ENABLE is cleared, as the specification allows. The testbench does
  not check read addresses, so no case covers it.
- The DMA proofs are bounded (commands of up to 40 beats in the low 16 KiB,
  no flush), and the detection FIFO proof runs at 8 entries with the
  MAXDET cut copied into its harness. The DMA, window, power and angle
  units have no unit testbench and are tested at the top level only.
- Mutant row 24 (the reset value of the cube's Doppler flag) is waived: it
  only keeps the cube's clock gate open from reset to the first range pass.
  Row 22 is proved equivalent on the values AXI defines, with `awaddr`
  compared only while `awvalid` is high.
- Every range bin reaches all 8 cube banks (RB is at least 8), so no bank
  sleeps for a whole frame. Banks sleep between their accesses only.
- The testbench checks `irq` at every read of IRQ_STATUS, not on every
  cycle, and has no command for partial PSTRB writes, so byte strobes of
  the radar registers are not exercised.
