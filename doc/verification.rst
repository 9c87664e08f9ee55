Wilberforce-NPU verification
============================

The block is verified against one transaction-level reference model written
in Python with NumPy from the interface specification. The model computes
every layer bit-exactly, builds the SoC memory image of a job, and predicts
each layer's status record. STEPS, PAIRS and STEPPING follow exactly from
the operands, and the other cycle counters come from a discrete-event model
of the engines. A test case is a
directory that the top-level testbench executes and that a checker judges
from the testbench's logs. The model itself is checked against a naive
reference and against onnxruntime.

Reference model
---------------

The model lives in ``dv/model``.

================== ==========================================================
File               Contents
================== ==========================================================
``wf_layer.py``    descriptor fields and encoding, derived sizes, descriptor
                   check, weight and map packing, layer arithmetic
``wf_terms.py``    NAF recoding, term count table, step length and term pairs
``wf_schedule.py`` passes and steps of a layer in issue order with Lmin
``wf_cycles.py``   cycle model of the DMA, compute, post-processor and write
                   engines
``wf_case.py``     memory image, expected writes and status records, case
                   files
``wf_naive.py``    pixel-by-pixel reference used only by the self-test
``gen_cases.py``   case generator
``check_case.py``  case checker
``gesture_net.py`` quantized gesture network run by onnxruntime
``selftest.py``    model self-test
================== ==========================================================

Arithmetic follows the specification step by step. Products are summed in
INT64 and wrapped to INT32, the bias is added modulo 2^32, and the sum is
converted with ``np.float32``, multiplied by the FP32 scale in FP32, rounded
with ``np.rint`` and saturated. A scale with a zero exponent field is
treated as 0. Max-pool uses floor mode.

The step schedule enumerates row tiles, weight tiles, filter groups, row
pairs, column blocks and chunks in the order of the specification. Columns
outside the map, filters at or beyond OUT_C, padding positions and channels
at or beyond IN_C give zero operands and so no terms. For each step the
model takes the largest term count per lane over the 8 columns and the 8
rows and forms ``L = max(Lmin, max_l A_l W_l)`` and the term pairs.

Cycle model
~~~~~~~~~~~

The cycle model replays the jobs of a case in program order. Each engine is
a server that takes its next item as soon as its inputs are ready, and an
item that depends on another engine advances that engine first. Times count
from the cycle after the JOB_PUSH write, where the block starts the first
layer of a job that finds the block idle.

* The command processor requests the descriptor of the next layer, in the
  same job or the next queued one, once the current layer is checked. A
  queued job leaves the queue at that request, so its first layer starts
  while the previous job is still running.
* A layer's commands are issued once its descriptor is checked, and a CASOUT
  layer also waits for the next descriptor. The command processor tracks two
  layers, so layer n is also held until ``entry_free`` cycles after layer
  n - 2 completes. Layer n can therefore load and compute while layer n - 1
  is still storing.
* The read engine executes descriptor fetches and loads in command order,
  so a load that waits for a slot or a fence holds every later read. The
  first row tile of a layer reads its first weight tile and then its input
  rows. Every later row tile reads its input rows, then each weight tile
  ahead of its passes. A layer with one weight tile loads its weights once.
* A step waits for the input row it reads, ``step_lead`` cycles after that
  row's last beat. Only the step that releases the slot waits for the whole
  load. Steps of a fully connected or CASIN layer wait for their whole
  input.
* A fully connected layer loads its input vector, then streams its weight
  array in segments of 2,048 words (16 KiB) from W_ADDR, alternating between
  the two weight slots. A step waits for the segment that holds the last
  word of its chunk, and segment k + 2 waits for the release of segment k's
  slot.
* The read buffer holds 64 beats and frees each beat 2 cycles after it
  arrives. At most 8 bursts are outstanding, and addresses are at least 3
  cycles apart. Read data returns in order after the memory latency at the
  mean ready rate.
* Steps run back to back. The last step of a pass waits until every earlier
  pass is acknowledged. The post-processor acknowledges a pass once it has
  processed it, at one cycle per valid output pixel (two with OUT16).
* The last step that reads a slot, activation or weight, releases it. The
  operand fetch requests that step's last read two steps ahead of it, and a
  load that waits for the slot presents its first read address 7 cycles
  after that request. A load also waits for the write responses of earlier
  stores that overlap it.
* The post-processor writes a row tile's first pass only once the earlier
  user of its output slot has released it (``post_slot`` cycles after the
  release). Steps do not wait for the output slot, but the last step of the
  next pass waits for the acknowledge, and that part of its wait counts as
  DMA_WAIT.
* A store reads the scratchpad at one word per cycle into a 64-beat buffer
  and issues a burst's address once the burst is buffered. The testbench
  memory answers a write burst one latency after its address, and never
  before its last beat.
* A layer completes at its last write response, or with CASOUT once its
  output is in the slot. Status records are queued, so they hold no later
  layer, and their 4-beat writes are left out of the write channel.

A wait before a step counts as DMA_WAIT when data or a slot was missing and
no step ran, and as POST_WAIT when the last step of a pass waited for an
acknowledge. For a layer's first step the count starts ``wait_origin``
cycles after the layer's commands are issued, so a load held by a slot or a
fence counts, but the previous layer's steps do not.

The latencies below are the values the model uses. The specification's
performance model section refers to this table. The values were measured
at the AXI ports with a memory that keeps every ready high (``axi 40 100 1``),
from the cycles in ``reads.log`` and ``writes.log`` and from the status
records, on the design that loaded whole tiles. The specification derives
``step_lead``, ``drain``, ``post_ack``, ``post_fill``, the three release
values, ``entry_free``, ``cascade_done`` and ``cascade_lead`` from the
pipeline (``cascade_lead`` is its cascade lead plus one operand read). The
path from the last load beat to the first store beat cannot be split at
the ports, so the traces fix only the sum of the values along it (45 cycles
from an acknowledge to the store's first read). ``store_lead`` is that sum
less ``post_fill``, because the specification's own store lead ends at the
read request and leaves the write buffer out. ``post_slot`` is assumed.

=============== ====== ===========================================================
Parameter       Value  Meaning
=============== ====== ===========================================================
axi_latency     40     memory latency of the testbench, address to first data
ready_rate      0.8    fraction of cycles in which the memory asserts a ready or
                       valid
cmd_start       1      JOB_PUSH write to the start of the job's first layer
desc_fetch      7      layer start to the descriptor read address
job_leave       17     descriptor request of a queued job to its first layer's
                       start
desc_ahead      17     last descriptor beat to the read address of the next
                       descriptor
desc_pair       8      the same for a CASOUT layer, whose check needs the next
                       descriptor
load_start      36     last descriptor beat to the layer's first load address
                       (with CASOUT, the last beat of the next descriptor)
fc_load_start   25     the same for a fully connected layer
ar_spacing      3      cycles between read addresses
read_free       2      read beat to its buffer entry being free
step_lead       10     last beat of a tile's loads to its first step
wait_origin     6      command issue of a layer to the start of its DMA_WAIT
                       count
drain           5      last cycle of a pass to drain valid
post_ack        1      last pixel of a pass to its acknowledge
release_read    4      releasing step's last read request to its first
                       cycle, at least
release_ahead   2      steps by which that read request leads the step
release_address 7      that read request to the first address of a load
                       waiting for the slot
post_fill       18     acknowledge of a row tile's last pass to slot full
store_lead      27     slot full to the store's first scratchpad read in the
                       model's write channel
cascade_done    0      CASOUT slot full to layer completion
cascade_lead    5      CASOUT slot full to the first step of the CASIN layer
entry_free      3      completion of layer n - 2 to the command issue of
                       layer n
post_slot       2      output slot release to the post-processor's first write
                       into it, assumed (not measured or derived)
=============== ====== ===========================================================

The model also reports three figures per layer. The speedup estimate is
``P_a P_w / (mean activation terms x mean weight terms)`` over the layer's
operands. The measured speedup charges a bit-serial array ``P_a P_w`` cycles
for every step and divides by STEPPING. The lane utilization is the layer's
term pairs over ``1024 x STEPPING``, the share of lane cycles that carry a
term pair.

Where the model is not exact
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The memory of the testbench asserts its ready and valid flags at random
  with 80% probability, and the model uses the mean rate. On layers shorter
  than about 500 cycles this alone moves TOTAL by up to 3%.
* Status record writes are not placed on the modelled write channel.
* The specification lets the releasing step's last read come anywhere from
  4 cycles to two steps ahead of it, depending on room in the operand
  buffer, and the model takes two steps. Taking 4 cycles instead changes
  modelled TOTAL by up to 4.2% (``corner_min_values`` layer 0.2, where the
  design is 4.7% longer than the model and 0.4% longer with 4 cycles).
* The design starts small layers earlier than the model. On the 1x1
  layers of ``chain6_1x1`` and on ``r1_requant`` it is 10 to 21 cycles
  shorter (4.3% to 6.0%). The read trace of ``r1_requant`` shows the first
  weight address 11 cycles earlier than ``load_start`` gives, and its
  stores answered 19 cycles earlier. ``load_start`` and the store path
  after the store's first read are port measurements of the design that
  loaded whole tiles, and the specification gives no pipeline values for
  them yet.
* The third layer of ``chain3_fence`` reads the second layer's output. The
  design presents its first read address 7 cycles after the last write beat
  of the store it overlaps, before that store's response can arrive, while
  the model waits for the response as the specification requires. The
  testbench memory commits a burst at its last beat, so the output stays
  exact and no check fails. The layer runs 4.5% shorter than predicted.

Gesture network
~~~~~~~~~~~~~~~

The independent check is a small quantized gesture network built with
``onnx.helper`` from a fixed seed and run by onnxruntime with graph
optimization off. Its input is a 32 by 32 range-Doppler map with 2 INT8
channels, and 40% of the inputs and 30% of the weights are zero. Every
layer uses zero points of 0 and per-channel weight scales, and the
descriptor scale of each filter is ``float32(float32(x_scale w_scale) /
y_scale)``, the value onnxruntime forms.

====== ========================================= ================
Layer  Operation                                 Output
====== ========================================= ================
conv1  3x3 QLinearConv, pad 1, ReLU, 2x2 MaxPool 16x16x8
conv2  3x3 QLinearConv, pad 1, ReLU, 2x2 MaxPool 8x8x16
dw3    3x3 depthwise, stride 2, pad 1, ReLU      4x4x16
pw4    1x1 QLinearConv, ReLU                     4x4x32
fc5    1x1 QLinearConv on the HWC-flattened map  8
====== ========================================= ================

As a case for the block the network is one job of five layers
(``gesture_net``). dw3 keeps its output in the scratchpad for pw4 (CASOUT and
CASIN), and the other maps go through SoC memory.

``gesture_stream`` runs the network as you would deploy it. Every map that
fits a slot and feeds a layer that can read a slot stays on chip, so conv1,
conv2 and dw3 have CASOUT and conv2, dw3 and pw4 have CASIN. pw4 stores its
map because a fully connected layer cannot read the scratchpad. Four frames
are pushed as four queued jobs that share the weights, each with its own
descriptors, input map and outputs. The first frame is the calibration
input and the other three are drawn like it. The self-test checks every
layer of every frame against onnxruntime.

======= ======= ======== ====================================
Layer   IN_A    OUT_A    Map
======= ======= ======== ====================================
conv1   0       2        CASOUT
conv2   2       3        CASIN, CASOUT
dw3     3       2        CASIN, CASOUT
pw4     2       3        CASIN, stored
fc5     1       2        stored
======= ======= ======== ====================================

No layer after conv1 names slot 0, so the next frame's first input can be
loaded while fc5 runs.

Running the model
-----------------

Run the self-test from the repository root. It prints one line per check
and ends with the counts, and it exits nonzero on any failure.

.. code-block:: sh

   python3 dv/model/selftest.py

======================== ===================================================
Self-test group          What it checks
======================== ===================================================
NAF recoding             every INT16 value sums back to itself, digits are
                         non-adjacent at positions 0 to 15, worst cases 4
                         and 8 terms
Requantization           the two R1 values, 20,000 random values with FP32
                         rounding done by ``struct``, ties to even
Packing                  map words round trip with channel 0 in the low byte
Descriptor check         each code one past its limit and valid layers at
                         the limit
Random layers            60 random layers of every type and precision against
                         the naive reference, outputs and STEPS, STEPPING and
                         PAIRS
onnxruntime              every layer of the gesture network and 40 random
                         INT8 layers bit-exact against onnxruntime
Case checker             an ideal run passes and each injected fault fails
Cycle model              sanity of the first case and 100 random jobs
Committed cases          every case under ``dv/tests/cases`` equals the
                         generator output
======================== ===================================================

Generate cases with ``gen_cases.py``. With ``--committed`` it writes the
small committed cases into ``dv/tests/cases``. With ``--out`` it writes
every case, including the large ones, into the folder you give, and
``--report`` adds the predicted status of every layer with its DMA_WAIT
share and speedups.

.. code-block:: sh

   python3 dv/model/gen_cases.py --committed
   python3 dv/model/gen_cases.py --out $BUILD/cases --report
   python3 dv/model/gesture_net.py --case $BUILD/cases
   python3 dv/model/check_case.py <case_dir> <out_dir>

Test cases
----------

A case directory holds ``case.txt`` (the script), ``mem.hex`` (the initial
SoC memory in ``$readmemh`` format with 8-byte word addresses) and
``expect.json``. Numbers in the script are hex unless the command takes
cycles, a percentage or a seed.

============================ ================================================
Command                      Action
============================ ================================================
``mem <file>``               load a memory image
``axi <lat> <pct> <seed>``   memory latency, ready percentage, random seed
``apb_wr <addr> <data>``     APB write
``apb_rd <addr> <exp> <m>``  APB read, fails if ``(read & m) != exp``
``push <desc> <count>``      write JOB_ADDR, then JOB_PUSH
``wait_irq <cycles>``        wait for ``irq`` high, fail at the watchdog
``wait_idle <cycles>``       poll STATUS until BUSY and DRAIN are 0
``cycles <n>``               wait n cycles
``rd_err``, ``wr_err``       give SLVERR to reads or writes in ``[lo, hi)``
``clear_err``                remove every error range
``radar <a> <w> <p> <f>``    radar DSP writes f frames of w words every p
                             cycles at a
``reset <cycles>``           hold ``rst_n`` low for n cycles mid-operation
``apb_at_reset <a> <e> <m>`` release the pending reset and read in the first
                             cycle after ``rst_n`` rises
``dump <file>``              write every word the block wrote
``end``                      end of the script
============================ ================================================

The testbench writes ``tb.log``, which must contain ``TEST PASSED``, and two
logs that the checker reads. Fields are separated by spaces, the cycle is
decimal and every other field is hex.

=============== ===============================================================
Log             One line per
=============== ===============================================================
``writes.log``  AXI write beat: cycle, byte address, data, BRESP of its burst
``reads.log``   AR handshake: cycle, byte address, ARLEN
=============== ===============================================================

The checker passes a run only when every rule below holds.

* The testbench reports ``TEST PASSED``. APB reads in the script check
  IRQ_STATUS, STATUS, JOBS_DONE and ERR_INFO.
* The writes to every expected output address are exactly the expected
  sequence, one write per layer that produces the word.
* Every status record is written once per completed layer, with CODE,
  STEPS, PAIRS and STEPPING exact and TOTAL within 3% of the model. A case
  whose timing depends on other traffic reports TOTAL only.
* No write falls outside the expected words, the status records and the
  regions of jobs that were cut short.
* Every read burst has 1 to 16 beats, stays within 4 KiB and touches only
  descriptors, weights, input maps or words the block has written.

DMA_WAIT and POST_WAIT are printed beside the model's values.

Case list
~~~~~~~~~

Cases marked "generated" are too large to commit and are written by
``gen_cases.py --out``.

============================ ==============================================
Case                         What it covers
============================ ==============================================
conv3x3_s1_pad1_int8         first end-to-end layer, 8x8x8 to 8 filters
conv3x3_s2_pad1_int8         stride 2 with padding and ReLU, two groups
conv_int16                   INT16 activations and weights, both mixed forms
corner_min_values            -128 and -32768 everywhere, accumulator wrap
zero_filter                  an all-zero filter and an all-zero group
dense_worst                  85 and 0x5555 everywhere (L of 16 and 64)
odd_height_r10               odd output height, one-row last pass
mixed_terms_r11              lane 0 weights 1 and 85 in rows 0 and 1
dw_s2_pad_edge               depthwise stride 2 with uneven padding
fc_2400_int8                 fully connected, 2,400 inputs, three segments
fc_wgt16_two_slots_r5        INT16 weights spanning both weight slots
pool_odd_r4                  7x7 pooled to 3x3, odd width and odd height
masks_r6                     width 12, 12 filters, 16 filters to 4
chain3_fence                 three layers chained through SoC memory
cascade_pair                 CASOUT into CASIN with stride 2
chain6_1x1                   six 4x4x8 1x1 layers chained through SoC
                             memory with alternating slots
column_strips_r5             one layer run as two strips by pitches
r1_requant                   both R1 values inside a 1x1 layer
radar_concurrent             radar DSP frames written during a job
desc_limits                  valid layers at each slot and weight limit
desc_errors                  one past every limit, codes 0x10 to 0x18,
                             lowest code wins, bad second descriptor (R3)
rd_err_prefetch_r3           read error on the next layer's weights
abort_random_r2              abort at random points, then a fresh job
axi_err_random_r2            read and write errors on a descriptor, weights
                             and random tiles, then a fresh job
push_refused                 full queue, zero count, push during a drain and
                             before ERROR is cleared
reset_mid_layer              reset in a layer, an APB read in the first
                             cycle after it, then a fresh job
apb_after_reset              APB read in the first cycle after reset,
                             register reset values
gesture_net                  the onnxruntime network as one job
gesture_stream               the network cascaded on chip, four frames
                             pushed as queued jobs
multi_tile_dbl               generated, 6 row tiles by 2 weight tiles with
                             double buffering
r8_store_bound_1x1           generated, stored 1x1 layer at Lmin (R8)
toggle_zero50, toggle_dense  generated, the same map 50% zero and dense
fc_limit_chunks              generated, 768 input chunks
fc_eight_segments            fully connected, 14,424 weight words in eight
                             segments
============================ ==============================================

Cover points
~~~~~~~~~~~~

The top-level testbench must record each of these as hit at least once
over the case list.

* Every OP with every combination of ACT16, WGT16 and OUT16.
* Kernel sizes 1, 3, 5 and 7, both strides, each padding value 0 to 3.
* A one-row pass, a column block with 1 to 7 valid columns, a group with
  fewer than 8 filters.
* Steps at Lmin, at ``A_l W_l`` above Lmin, and the longest step of 64.
* Single and double buffering, more than one weight tile, weight reuse
  across row tiles, a weight prefetch across a layer boundary.
* A load held by the store fence, a compute held by an output slot, an
  array held by a drain credit.
* Each error code, an abort at random points, and a response error on a
  descriptor fetch, an input load, a weight load and a store.
* A refused push for each reason, QLEVEL at 4, a push in the same cycle as
  a job start.
* Read bursts at 8 outstanding and at 64 beats, write bursts at 8
  outstanding, bursts cut at 4 KiB.

Model assumptions
-----------------

Where the specification leaves a choice, the model makes the assumption
below. Each one only affects predicted cycles.

* Layer n + 1 may compute before layer n completes, so TOTAL, which starts
  at the previous layer's completion, can be shorter than STEPPING.
* A row tile whose input rows all lie in the padding needs no load.
* The post-processor time of a pooled pass counts the pixels before
  pooling.

Measured targets
----------------

The customer's four targets are measured at the top level with ``make
targets``. It builds the top-level testbench with Verilator toggle counters
on the PE registers, regenerates every case with the current model, runs
``dv/tests/lists/regression.txt`` together with ``toggle_dense`` and
``toggle_zero50``, and prints a table of every layer and a verdict per
target. A second table gives, for each layer of the gesture network cases
and of the two toggle cases, the speedup estimate, the measured speedup
(STEPS times the base precisions' product over STEPPING, from the status
record) and the model's lane utilization (term pairs over 1,024 times
STEPPING). The table is also written to ``$(BUILD)/targets/results.txt``.

.. code-block:: sh

   make targets BUILD=$BUILD

Every case runs at AXI latency 40 with 80% ready, as set by the ``axi``
line of its script, and the script flags a case that does not. The cases
run ``JOBS`` at a time and take about 10 minutes with ``JOBS=3`` after the
build. A missed target does not fail the make target, but a target that
could not be measured does.

================== ====== ===================================================
Target             Limit  How it is judged
================== ====== ===================================================
Bit-exact output   all    ``check_case.py`` passes on the case, or fails only
                          on a TOTAL tolerance
Layer cycles       3%     TOTAL of each status record against the model's
                          TOTAL, except in cases without a tolerance
                          (``radar_concurrent``), which are reported only
DMA stalls         5%     DMA_WAIT over TOTAL on conv layers, without dw
                          and fc layers
PE toggles         60%    register toggles on ``toggle_zero50`` over those on
                          ``toggle_dense``
================== ====== ===================================================

A register is a signal that is the target of a nonblocking assignment in
``wf_pe.v``, ``wf_hist.v`` or ``wf_addtree.v``. The script finds them in
the source and writes a control file that switches coverage off on every
other line of these files and on every other source, so only the 12
register declarations carry counters. Verilator sums each bit's toggles
over the 64 PE instances.

Results
~~~~~~~

The last run of ``make targets`` was made on the design with the
streaming command processor. It covered 48 cases with 124 layers that have a
model TOTAL and 107 conv layers. The figures below judge that run against
the model as it stands (the cases regenerated, the runs reused).

================== =========== ============================================
Target             Verdict     Measured
================== =========== ============================================
Bit-exact output   met         48 of 48 cases
Layer cycles       missed      10 of 124 layers over, worst 6.0%
                               (``chain6_1x1`` layer 0.0)
DMA stalls         missed      69 of 107 conv layers over, worst 72.2%
                               (``chain6_1x1`` layer 0.4), 3.5% of all
                               conv cycles
PE toggles         met         59.2% (261,930,334 against 442,512,865)
================== =========== ============================================

The layers over 3% are the six layers of ``chain6_1x1``, ``r1_requant``
(-4.3%) and the third layer of ``chain3_fence`` (-4.5%), explained in the
model's limits above, ``corner_min_values`` layer 0.2 (+4.7%), which
the release lead explains, and ``desc_errors`` layer 36.0 (+3.2%), which is
not yet explained. Every fully
connected layer is within 1.0%, and ``fc_eight_segments`` now completes
(20,916 cycles against 20,852). The gesture network layers are within 2.7%.

The measured DMA_WAIT shares agree with the model's within about one point
on most conv layers. Of the 59 conv layers with 2,000 or more STEPPING
cycles, 35 are over 5% and together they wait 3.3% of their cycles. Most of
them are 12x12 layers of the error and abort cases at 6.0% to 6.6%, and the
single-layer cases whose first input load no compute can hide at latency 40
(``conv3x3_s2_pad1_int8`` 15.6%). The 12 conv layers of ``gesture_stream``
wait 0.5% of their cycles, conv1 1.4% in the first frame and 0% after it,
conv2 0.4% and pw4 7.7% to 8.1%. The 36 smaller conv layers wait 12.9%, with
the chained 1x1 layers of ``chain6_1x1`` at 69% to 72%.

The speedup table shows the measured speedup between 4.06 and 5.92 on every
INT8 layer, against estimates of 8.3 to 29.4. ``toggle_dense`` and
``toggle_zero50`` both measure 4.06 although the estimate doubles from 8.28
to 16.59, and their lane utilization is 47.0% and 23.5%. conv1 of the
gesture network, with 2 input channels, uses 2.6% of its lane cycles and dw3
0.8%. The architecture guide explains the gap.

The toggle ratio is dominated by the histogram, as shown below.

========================== ============= ============= =======
Register                   Dense         50% zero      Ratio
========================== ============= ============= =======
``wf_hist.hist_plane_s2``  344,552,214   205,701,992   59.7%
``wf_pe.pe_exp_s1``        64,409,497    32,830,917    51.0%
``wf_pe.pe_valid_s1``      10,118,510    5,012,996     49.5%
``wf_pe.pe_sign_s1``       9,683,139     4,945,029     51.1%
``wf_addtree`` registers   10,890,839    10,661,428    97.9%
``wf_pe`` accumulators     2,849,632     2,768,232     97.1%
``wf_hist.hist_any_s2``    9,034         9,740         107.8%
========================== ============= ============= =======

Formal proofs
-------------

SymbiYosys proves the blocks whose faults simulation finds least easily:
the slot tokens, the job queue and the term serializer, besides the generic
FIFO. Each proof drives the unmodified RTL module from a harness in
``dv/formal`` (``NAME.sby``, ``NAME_formal.sv`` and ``NAME_props.sv``). The
harness holds the reference state and the strengthening invariants, and
the properties module holds the rules. Properties are immediate assertions
in clocked blocks because the Yosys flow accepts no other form. Run every
proof with::

   make formal BUILD=/your/build/folder

The target prints one line per proof and fails if any proof fails or ends
undecided. The logs and counterexample traces are placed in
``$(BUILD)/formal/NAME_TASK``.

======================== ================ ============== ===============================
Proof                    Module           Method         Properties
======================== ================ ============== ===============================
``wf_fifo``              ``wf_fifo``      k-induction,   order, integrity, level, ready
                                          depth 12       and valid flags
``wf_cmd_queue``         ``wf_cmd_queue`` k-induction,   jobs leave in push order with
                                          depth 8        their address and count, none
                                                         lost or repeated, refusals,
                                                         job numbers
``wf_cmd_tok`` safety    ``wf_cmd_tok``   k-induction,   exclusive ownership, ticket
                                          depth 10       order, no fill while full, no
                                                         release while empty, weight
                                                         ring
``wf_cmd_tok`` progress  ``wf_cmd_tok``   bounded,       every use released within 15
                                          24 cycles      cycles of its issue
``wf_tenc_ser``          ``wf_tenc_ser``  bounded,       each term pair presented
                                          20 cycles      exactly once within A x W
                                                         cycles, signs, valid low
                                                         afterwards
======================== ================ ============== ===============================

The four proofs take about 40 s of processor time.

Slot tokens
~~~~~~~~~~~

The harness has two producers (DMA load and post-processor) and two
consumers (operand fetch and DMA store) that follow the ticket protocol of
the architecture. It issues each use of a slot to one idle producer and one
idle consumer together, with the slot's next ticket. A producer with ticket
``t`` starts once ``tok_act_use`` equals ``t`` and the slot is empty, writes
and then pulses its fill line. A consumer waits for ``t`` and a full slot,
reads and then pulses its release line. The proof counts fills and releases
per slot and checks the following:

* a producer never writes while another producer writes the same slot or a
  consumer of that slot is reading or is allowed to read,
* every start, fill and release carries the ticket of the slot's current
  use, so uses happen in ticket order,
* no fill while the slot is full and no release while it is empty,
* ``tok_act_use`` equals the release count and ``tok_act_full`` is set
  exactly between a fill and its release,
* the weight producer and consumer never hold the same weight slot.

For the progress task every engine starts at most 1 cycle after its gate
opens and works for 1 or 2 cycles. Under these rules a use is released at
most 15 cycles after it is issued, because one earlier use of the same slot
can be ahead of it. The bound is tight, since the proof fails with 14. Note
that the progress result is bounded to 24 cycles from reset. This covers the
worst case but not states that are first reached later, such as a ticket
wrapping from 7 to 0.

Job queue
~~~~~~~~~

The harness pushes arbitrary jobs and starts jobs at random. The proof
follows one accepted job through the queue and checks that it leaves intact
at its position, and that the head's job number equals the accepted pushes
minus the jobs queued. A push is refused (``push_err`` on the next cycle)
exactly when the queue is full after this cycle's start, the count is 0, or
``push_block`` is high. The harness raises ``push_block`` whenever ``clr``
is high, as the command processor does during a drain, because a push in
the clearing cycle would be counted and then lost.

Term serializer
~~~~~~~~~~~~~~~

The harness connects one column serializer and one row serializer to lane
controls written after the term encoder. ``A`` and ``W`` are the lane maxima
and the operands have at most ``A`` and ``W`` terms. Digits are limited to
bits 0 to 5, ``A`` and ``W`` to 3 and the step length to 10 cycles, so 20
cycles cover two back-to-back steps.

Bound checkers
~~~~~~~~~~~~~~

The same rules run in simulation as concurrent assertions in bound
checkers, which ``dv/checkers/checkers.f`` includes in the top-level build.
They see only the module ports, so the rules about engines become rules
about the fill and release lines. Progress depends on the harness engines
and has no checker form.

========================== ================ ====================================
Checker                    Bound to         Assertions
========================== ================ ====================================
``wf_cmd_tok_chk.sv``      ``wf_cmd_tok``   one fill and one release per slot,
                                            fill only when empty, release only
                                            when full, use steps by one on each
                                            release, flag follows fill and
                                            release, clear
``wf_cmd_queue_chk.sv``    ``wf_cmd_queue`` refusal rule, level, order and
                                            contents against a mirror queue,
                                            job numbers, clear
``wf_tenc_ser_chk.sv``     ``wf_tenc_ser``  every term is a digit with its sign,
                                            no term twice in a step (column) or
                                            a period (row), hold with valid low,
                                            stop, clear
========================== ================ ====================================

Fault checks
~~~~~~~~~~~~

Every proof was shown to fail on a copy of its module with a one-line
fault, kept outside the repository.

=================== =============================================== ==================
Proof               Fault                                           Result
=================== =============================================== ==================
``wf_cmd_tok``      use counter advances on fill instead of release fails at step 5
``wf_cmd_tok``      full flag never cleared by a release            fails at step 7
``wf_cmd_tok``      progress bound set to 14                        fails
``wf_cmd_queue``    job number counts every push                    fails at step 3
``wf_cmd_queue``    zero count accepted                             fails at step 3
``wf_cmd_queue``    push refused when a start frees the last entry  fails at step 7
``wf_cmd_queue``    read pointer steps by two                       fails at step 4
``wf_tenc_ser``     next term taken from the current digit upward   fails at step 4
``wf_tenc_ser``     ``ser_stop`` ignored                            fails at step 4
=================== =============================================== ==================

Coverage
--------

Code coverage is measured with Verilator line and branch points on the RTL.
The points are collected over every case of the CI list on the top-level
testbench and over the unit testbenches, each built with ``--coverage-line``
and ``--coverage-user``. Run it from the repository root without ``-j``,
because under a parallel make every Verilator compile shares the job slots of
make instead of running its own 8 jobs.

.. code-block:: sh

   make coverage BUILD=<folder>

Every case runs through ``dv/coverage/sim_cov.sh``, which points the
coverage file of the run into its own output folder. ``dv/coverage/report.py``
then merges the files and prints line and branch coverage for each RTL file
and in total. A point is one code location, and it is hit when any instance
hit it in a passing run. A failing run keeps its points but adds no hits.
Testbench and checker files are not counted, and the points on the lines
listed in ``dv/coverage/exclusions.txt`` are left out, each for the reason
given there. The target fails when line or branch coverage is below 90%.
The merged file, an annotated copy of the sources and the table are written
to ``$BUILD/coverage/report``.

The cover points of the test plan are ``cover property`` statements in
``dv/checkers/wf_cover.sv``, which is bound to ``wf_npu_top``. The report
lists the hit count of each. A cover point can be hit only on the top-level
testbench.

Results
~~~~~~~

The first run of the target did not finish. The top-level testbench was still
compiling when the figures below were taken, so they come from the unit
testbenches alone and include no cover points.

=================== ======== ======== ============================================
Scope               Line     Branch   Note
=================== ======== ======== ============================================
Unit testbenches    88.1%    86.8%    505 line and 836 branch points, 3 excluded
=================== ======== ======== ============================================

The missed points lie almost all in the post-processor files. The post
unit testbench passes in its plain build but runs into its watchdog in the
coverage build, so its hits are left out.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn
once by ``dv/mutants/draw.sh`` with ``shuf``, half in control logic and half
in the datapath. Each row gives the file, line, old and new text and the
unit test that must catch the fault. The table is committed before any run.
A row leaves it only when its mutant does not build or its line is gone, and
later draws only add rows.

You run the table with ``make mutants BUILD=<dir> MUTANT_JOBS=<n>``. For each
row ``dv/mutants/run.sh`` copies ``rtl``, ``dv`` and the ``Makefile`` to
``<dir>/mutants/m<id>``, applies the fault to the copy and runs the row's
test there (``make unit-NAME``, or a top-level case for a ``top:`` row). The
repository tree is never changed. Before the rows, every named test is run
once on an unchanged copy, and a test that fails there leaves its rows
unjudged (``nobase``). Set ``MUTANT_BASELINE=0`` to skip this when ``make
test`` has already passed. Mutant builds compile the Verilator C++ with
``-O0`` (``MUTANT_OPT``) because compile time dominates every row.

A row is judged from the logs of its test.

============= ============================================================
Verdict       Rule
============= ============================================================
killed        the log contains ``TEST FAILED`` (the cycle watchdog
              included) or a Verilator ``%Error`` such as a failed checker
              assertion
survived      the test ends with ``TEST PASSED``
equivalent    a survivor whose ``dv/mutants/eqy/m<id>.eqy`` proof passes
waived        a survivor listed in ``dv/mutants/eqy/waivers.tsv``
nobuild       Verilator or the C++ compiler reports an error
timeout       the build and run exceed ``MUTANT_TIMEOUT`` (900 s)
noverdict     the simulation ends without a verdict, for example a crash
gone          the old text is no longer on the line
============= ============================================================

A build error, a time-out and a run without a verdict are never counted as
kills. The closing line ``N passed, N failed`` counts killed, equivalent and
waived rows as passed, and the target fails on any other verdict.

Each ``.eqy`` file reads the real RTL from ``gold/`` and the mutant copy from
``gate/``, and ``run.sh`` links both into the row's folder before it calls
``eqy``. A passing proof is remembered in ``<dir>/mutants/proofs`` under a
hash of the proof file and of both RTL trees, so an unchanged pair is not
proved again. As a check of the setup, the same script run on the killed
mutant 26 (``wf_opf_wgt``) fails as it should.

Results
~~~~~~~

The table has 29 rows. Row 5 was removed because its mutant does not build.

=== ===================== ===================================================
ID  Line                  Reason for removal
=== ===================== ===================================================
5   ``wf_addtree.v:159``  ``L5 % 3`` is 0, so the mutated generate branch
                          takes a zero-width part-select, which Verilator
                          rejects
=== ===================== ===================================================

=== ================ ======= ============ ==========================================
ID  Unit             Kind    Verdict      Catching test or reason
=== ================ ======= ============ ==========================================
1   wf_dma_wr        control waived       ``dma_wr_done_err`` is read only together
                                          with ``dma_wr_done``, and every edge that
                                          raises ``dma_wr_done`` also loads it, so
                                          its reset value is never sampled
2   wf_dma_wr_seq    control killed       tb_dma, checker ``a_wr_reserved``
3   wf_cmd_seq       control killed       tb_cmd, unexpected store command
4   wf_pe            control killed       tb_pe, checker ``a_acc_clear``
6   wf_cmd           control survived     open, see below
7   wf_cmd_fetch     control killed       tb_cmd, unexpected descriptor fetch
8   wf_cmd_seq       control killed       tb_cmd, read command mismatch
9   wf_cmd           control killed       tb_cmd, watchdog
10  wf_cmd_fetch     control killed       tb_cmd, unexpected read command
11  wf_cmd_fetch     control killed       tb_cmd, cascade job done missing
12  wf_cmd           control killed       tb_cmd, abort during the clear of an
                                          earlier abort (new)
13  wf_cmd           control killed       tb_cmd, descriptor check code
14  wf_tenc          control killed       tb_tenc, last-cycle flag
15  wf_spad_act_bank control killed       tb_spad, watchdog
16  wf_tenc          data    killed       tb_tenc, checker ``a_pairs``
17  wf_opf_act       data    killed       tb_opf, padding activations not zero
18  wf_tenc_ser      data    killed       tb_tenc, checker ``a_digit``
19  wf_opf_act       data    equivalent   ``m19.eqy``, the wider zero extension is
                                          truncated by the add
20  wf_spad_act_bank data    killed       tb_spad, watchdog
21  wf_tenc          data    waived       the added ``lane_max`` pass has a stride
                                          of ``TENC_SPAN`` (8), so its inner loop
                                          never runs
22  wf_dma_wr_seq    data    killed       tb_dma, store data
23  wf_cmd_fetch     data    killed       tb_cmd, descriptor fetch address
24  wf_cmd_seq       data    equivalent   ``m24.eqy``, both arms give the same
                                          row count when the operands are equal
25  wf_cmd_seq       data    killed       tb_cmd, load fence
26  wf_opf_wgt       data    killed       tb_opf, weight operands
27  wf_addtree       data    killed       tb_pe, checker ``a_group_word``
28  wf_cmd           data    killed       tb_cmd, abort during an error flush
                                          (new)
29  wf_tenc_ser      data    killed       tb_tenc, checker ``a_once``
30  wf_tenc          data    survived     open, see below
=== ================ ======= ============ ==========================================

The two new tb_cmd cases pass on the real RTL and fail on their mutants. The
error-flush case holds ``dma_idle`` low from the testbench so that the abort
write lands while ``cmd_flush`` is high, and it fails if the write misses
that window. The second case writes a second abort 0 to 11 cycles after a
first one and checks, for every second abort that lands in the clear or
report cycle, that it is reported on its own.

Mutant 6 lets the sequencer keep the write channel after an accepted store,
so a status record that becomes ready can wait behind the following stores.
The specification does not order status records against stores, so no test
was written and the row stays open.

Mutant 30 adds a lane ``NPU_LANES`` to the loop that widens the pair counts,
and that lane writes past the end of ``tenc_pairs_tree``, which Verilog
ignores. It looks equivalent, but neither ``eqy`` nor a direct Yosys
``equiv_simple`` run finished on ``wf_tenc`` within 15 minutes, and both
waivers are already used (rows 1 and 21), so the row stays open.

CI cost
~~~~~~~

The cost was measured with ``taskset -c 0,1 make mutants MUTANT_JOBS=2`` on
two cores, with ``-O0`` builds, the baseline on and no stored proofs. That
run had not finished when this section was written, so the total below is
partly projected from the measured parts.

============================= ==========================================
Part                          Wall time on two cores
============================= ==========================================
Baseline of the six tests     301 s (measured)
First 16 rows                 848 s (measured), 99 s per row on one core
All 29 rows                   about 24 min (projected)
Proofs 17, 19 and 24          about 10 min (projected from 8 to 9 min
                              each for 17 and 19 on one core)
Whole target                  about 40 min (projected)
============================= ==========================================

The target alone therefore does not fit the 30 minute CI budget, and the
other stages would still have to run. Compiling with ``-O0`` instead of
``-O1`` cut the ``tb_cmd`` build from 139 s to 45 s on two cores, which is
the largest saving found. With ``MUTANT_BASELINE=0`` (after ``make test``)
and proofs kept in ``MUTANT_PROOFS`` between runs, the projection falls to
about 24 minutes. ``ccache`` is not installed on the build machine, so
Verilator's ``OBJCACHE`` was not tried. It would let every row reuse the
object files of the unchanged modules. For now you should run the target
in a nightly job rather than on every push.
