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
testbenches and the top-level case list, and ends with a line
`N passed, N failed`. `.ci/run` installs the Python packages and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys reads the synthesis build and fails on latches, loops, undriven or multiply driven nets and initial values |
| `make test-units` | unit testbenches of every unit |
| `make test-top` | top-level cases of `dv/tests/lists/ci.txt` against the reference model |
| `make formal` | SymbiYosys proofs |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python
3 with NumPy, onnx and onnxruntime.
