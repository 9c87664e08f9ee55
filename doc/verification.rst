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
``gen_random.py``  constrained-random job generator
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
from the APB access phase of the JOB_PUSH write. The rules are those of the
Performance model section of the specification, and the model stays at the
level of transactions: loads, bursts, steps, chunks, passes and store rows.

* A layer is taken by the sequencer ``desc_check`` cycles after the last
  beat of its descriptor, or for a CASOUT layer of the next descriptor. It
  is taken no earlier than ``check_after`` cycles after the layer ahead of
  it and no earlier than ``entry_free`` cycles after layer n - 2 completes
  (``entry_free_cascade`` when that layer has CASOUT). Layer n can
  therefore load and compute while layer n - 1 is still storing.
* The sequencer takes the layer only ``seq_free`` after it has issued the
  last command of the layer ahead, its last store command ``store_issue``
  after its last compute command or, with CASOUT, that compute command. The
  operand fetch accepts compute command k ``cmd_accept`` after it has
  generated the last step of command k - 2, and it generates a step
  ``walk_ahead`` after the start of the step ``walk_steps`` earlier.
* The next descriptor is read ``desc_ahead`` after a layer is taken. A
  CASOUT layer reads the next descriptor ``desc_pair`` after its own last
  beat, or ``desc_ahead`` after the layer ahead of it is taken when its own
  descriptor was read ahead. The first layer of a queued job starts
  ``job_leave`` after the last layer of the previous job is taken and reads
  its descriptor ``desc_fetch`` later. A descriptor that fails its check is
  fetched by the same rules.
* The first load of a layer is addressed ``load_start`` after the layer is
  taken (``fc_load_start`` for the input vector of a fully connected
  layer). The read engine executes descriptor reads and loads in command
  order, so a load that waits for a slot or a fence holds every later read.
  The first row tile reads its first weight tile and then its input rows.
  Every later row tile reads its input rows, then each weight tile ahead of
  its passes, and a layer with one weight tile loads its weights once.
* Read addresses are ``ar_spacing`` apart within a command, ``ar_next``
  after the last burst of the command before, and ``ar_next_input`` before
  an input load of map rows. The read buffer reserves 64 beats, and a
  burst held for room is addressed ``read_free`` after the R handshake of the
  beat that makes the room. At most 8 bursts are outstanding, and read data
  returns in order one memory latency after the address at the mean ready
  rate.
* A step that reads input row r starts ``row_land + 2 (p - 1) + read_step``
  cycles after the last beat of that row (15 for one plane), where p is the
  number of activation planes of the layer (``a_r`` in the specification).
  The same lead applies to the input of a fully connected layer and to the
  whole load before the step that releases the slot. With a memory that
  keeps every flag high, a row whose first beat follows the previous beat
  without a gap lands ``row_queue`` cycles later. The first step of a CASIN
  layer waits ``cascade_lead + 2 (p - 1) + read_step`` after its input slot
  is full.
* Weights are read by chunk, one chunk for the one or two steps of a row
  pair, in windows of four words. The first chunk of a pass carries the 8
  parameter words as well. The first step of a pass that waits for a weight
  load starts ``wgt_land + 2 (n - 1) + read_step`` after the load's last
  beat, for n windows. Chunk c is read 1 or 2 cycles after the later of
  the last window of chunk c - 1 and the cycle in which chunk c - 2 leaves
  the weight buffer, which is ``chunk_leave`` after the later of the last
  activation read and the last window of its last step. The model follows
  this back over two chunks.
* The last activation read request of step i comes ``2 (p - 1)`` after the
  later of three events: the next issue cycle after the start of step
  i - 4, the issue cycle two after the last read of step i - 1, and the
  next issue cycle after step i - 2 leaves the operand buffer. It comes at
  most ``read_step`` before the step starts, and exactly that when the step
  waited for its operands.
* A fully connected layer streams its weight array in segments of 2,048
  words (16 KiB) from W_ADDR, alternating between the two weight slots. A
  step waits for the segment that holds the last word of its chunk, and
  segment k + 2 waits for the release of segment k's slot.
* Steps run back to back. A pass reaches the post-processor ``drain``
  cycles after its last cycle, and the post-processor takes one pixel per
  cycle at either output precision from that cycle on, except in the cycle
  right after an acknowledge. It acknowledges the pass ``post_ack`` after the
  last pixel, and the last step of the next pass is held until
  ``held_start`` after that acknowledge. A pass without pixels takes one
  cycle, and a fill that it carries sets the slot token ``empty_fill``
  after its acknowledge.
* An input slot is released by the last operand read request of its last
  step, which waits for the whole load and comes at least ``release_read``
  before the step starts. A load that waits for it is addressed
  ``release_address`` after that request. A weight slot is released by the
  last window of the last chunk that reads it, and a load that waits for it
  is addressed ``wgt_address`` after that window. A load behind a fence is
  addressed ``fence_release`` after the write response of the last earlier
  store that overlaps it.
* The post-processor takes the first pass of a row tile once the earlier
  user of its output slot has released it, ``post_slot`` after the last
  operand read request of the releasing step or ``store_release`` after
  the last scratchpad read request of the releasing store. Steps do not
  wait for the output slot, but the last step of the next pass waits for
  the acknowledge, and that part of its wait counts as DMA_WAIT.
* A row pair is complete ``row_done`` cycles after the acknowledge of the
  pass that ends it, and the tile's last stored row waits for the full
  slot, ``post_fill`` after the acknowledge of the tile's last pass. The
  store waits at each row's first burst and requests the row
  ``store_lead`` after the row is complete and the reads of the row before
  have been requested. Words are read at one per cycle into a 64-beat
  buffer, and a burst is addressed ``store_read`` cycles after its last
  read request. The testbench memory answers a write burst one latency
  after its address, and never before its last beat.
* A store without words waits for its full slot and for the write
  responses of every store ahead of it, and releases the slot
  ``empty_release`` after the later of the two. Its layer completes in
  that cycle. The specification gives no latency from that release to a
  pass or a load that waits for the slot, and the model uses one cycle.
* A layer completes at its last write response, or with CASOUT once its
  output slot is full. The status record of a stored layer takes the write
  channel ``status_address`` after that response, and that of a CASOUT
  layer ``cascade_status`` after its slot is full, at the next burst
  boundary, as one burst of 4 beats.

A wait before a step counts as DMA_WAIT when data or a slot was missing and
no step ran, and as POST_WAIT when the last step of a pass waited for an
acknowledge. For a layer's first step the count starts ``wait_origin``
cycles after the layer's first load address, so a load held by a slot or a
fence counts, but the previous layer's steps do not.

The table gives the values the model uses. Every value comes from the
Performance model table or text of the specification except the two memory
settings, which are the testbench's, and ``wait_origin``, which was
measured at the ports on an earlier design and only places the start of the
DMA_WAIT count. ``row_done`` and ``store_read`` are the counts of the
Output rows table, and ``chunk_leave``, ``row_queue``, ``empty_fill`` and
``empty_release`` are given in the text. Where the specification gives 1 or
2 cycles, the model takes the mean.

=================== ====== =======================================================
Parameter           Value  Meaning
=================== ====== =======================================================
axi_latency         40     memory latency of the testbench, address to first data
ready_rate          0.8    fraction of cycles in which the memory asserts a ready or
                           valid
cmd_start           2      JOB_PUSH access phase to the start of the job's first
                           layer
desc_fetch          6      layer start to its descriptor read address
desc_check          11     last descriptor beat to the layer being taken
check_after         9      layer taken to the next layer being taken, when the
                           next descriptor was read ahead
desc_ahead          6      layer taken to the next descriptor read address
desc_pair           8      last beat of a CASOUT layer's descriptor to the next
                           descriptor read address
job_leave           1      last layer of a job taken to the start of the next job
seq_free            2      last command of a layer issued to the next layer taken
store_issue         3      compute command of a row tile's last weight tile
                           accepted to its store command accepted
cmd_accept          1      last step of compute command k - 2 generated to
                           command k accepted
walk_ahead          1      start of step i - 8 to step i generated
walk_steps          8      steps by which the operand fetch generates ahead
load_start          13     layer taken to its first load address
fc_load_start       14     the same for a fully connected layer
ar_spacing          3      read address to the next one of the same command
ar_next             5      last read address of a command to the first one of the
                           next command
ar_next_input       15     the same before an input load
read_free           3      read beat to the address of a burst that waits for its
                           buffer entry
row_land            6      last beat of an input row to the first operand read
                           request of a step that reads it
row_queue           3      added to ``row_land`` for a row whose beats follow the
                           previous ones without a gap, every flag high
read_step           9      last operand read request of a step to its start
read_issue          1.5    next issue cycle of an operand read, 1 or 2
read_window         4      steps by which the operand fetch can read ahead
wgt_land            7      last beat of a weight load to the first window of a
                           chunk that waits for it
chunk_leave         3      later of a step's last activation read and its
                           chunk's last window to the step leaving the operand
                           buffer
drain               5      last cycle of a pass to drain valid
post_ack            1      last pixel of a pass to its acknowledge
held_start          2      acknowledge to the start of a held last step
release_read        9      releasing step's last read request to its first cycle,
                           at least
release_address     7      that read request to the first address of a load
                           waiting for the slot
wgt_address         7      last window of the last chunk that reads a weight slot
                           to the first address of a load waiting for the slot
fence_release       4      write response of the last overlapping store to the
                           first address of a load behind the fence
post_slot           5      that read request to the first pixel of a pass waiting
                           for the slot
store_release       7      a store's last scratchpad read request to the first
                           pixel of a pass waiting for its slot
post_fill           18     acknowledge of a row tile's last pass to slot full
empty_fill          16     acknowledge of a pass without pixels to slot full
row_done            18     acknowledge of a pair-ending pass to its completed
                           rows
store_lead          2      completed row or full slot to the row's first read
                           request
store_read          5      last scratchpad read request of a store burst to its
                           write address
empty_release       2      full slot or last write response ahead, whichever is
                           later, to the release by a store without words
status_address      11     last store response of a layer to its status record
                           address
cascade_status      9      CASOUT slot full to its status record address
cascade_done        0      CASOUT slot full to layer completion
cascade_lead        1.5    CASOUT slot full to the consumer's first operand read
                           request, 1 or 2
entry_free          4      last store response of layer n - 2 to layer n taken
entry_free_cascade  2      CASOUT slot full of layer n - 2 to layer n taken
wait_origin         6      first load address of a layer to the start of its
                           DMA_WAIT count, measured
=================== ====== =======================================================

The model also reports three figures per layer. The speedup estimate is
``P_a P_w / (mean activation terms x mean weight terms)`` over the layer's
operands. The measured speedup charges a bit-serial array ``P_a P_w`` cycles
for every step and divides by STEPPING. The lane utilization is the layer's
term pairs over ``1024 x STEPPING``, the share of lane cycles that carry a
term pair.

Where the model is not exact
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run a case with the plusarg ``+axi_trace`` and compare the handshakes in
``axi.log`` with the model's addresses to find where the model departs
from the design. With a memory that keeps every flag high (``axi 40
100``), TOTAL of every layer of ``r1_requant``, ``chain6_1x1``,
``multi_tile_dbl`` and ``chain3_fence`` is within 1 cycle of the model, and
that of every layer of ``gesture_net`` and ``r8_store_bound_1x1`` within 4
cycles. The departures below remain. Each is an open question on the
specification, and the model keeps the specification's reading rather than
a value taken from the design. Cycles count from the JOB_PUSH access phase.

* In ``corner_min_values`` at ``axi 40 100`` layer 0.1 (a16w16o16) is 5
  cycles longer than the model, and layers 0.0 and 0.2 are within 1 cycle.
  The reads of layer 0.2 follow steps of four activation planes, whose read
  chain the model takes from the specification's text.
* The model does not delay a step when its operand read chain comes later
  than ``read_step`` before the step's start. It only moves the read, and so
  the slot release, to that bound. With steps shorter than the reads of
  four planes or of a WGT16 chunk this can make the model's steps early.
* The memory of the testbench asserts its ready and valid flags at random
  with 80% probability, and the model uses the mean rate. Read addresses of
  the same layer then move by up to 8 cycles from case to case, and on layers
  shorter than about 500 cycles this alone moves TOTAL by up to 3%. A layer
  of 100 to 120 cycles whose first step waits for a 24-beat weight load
  moves by -2 to +10 cycles, up to 10% (24 runs of four cascaded 1x1 layers
  at ``axi 40 80``, where the same chain with every flag high is within one
  cycle). The extra 3 cycles of a queued row are applied only with every
  flag high, because the specification traced them only there.
* A stored layer's TOTAL ends 2 cycles after the write response of its last
  store, where the model ends it at the response, and the specification
  gives no latency for that step. The model also waits ``store_lead``
  between the reads of two rows that are both complete when the store
  reaches them, where the design reads them back to back. The two cancel
  when the last store holds two rows. With a single row in the last row tile
  the model is short (``odd_height_r10`` layer 0, 2515 against 2512 at
  ``axi 40 100``).
* Some rules depend on data that the model does not follow, and are left
  out: a bank conflict between an operand read and the post-processor
  (``post_bank``), and read beats that queue in the read buffer while the
  route waits for a bank or a row count at a ready rate below 100%. The
  weight chunk rules are followed back over two chunks only.
* DMA_WAIT of the model is above the design's on most layers (for example
  431 against 344 on ``r8_store_bound_1x1`` at ``axi 40 100``), because the
  count starts ``wait_origin`` after the first load address, a value
  measured on an earlier design. TOTAL is not affected.
* A trace of ``chain3_fence`` taken before stores followed completed rows
  showed the third layer's first read address 7 cycles after the last write
  beat of the store it overlaps, which looked earlier than that store's
  response. The testbench memory commits a burst at its last beat, so a
  read of this kind returns new data and no output check can see it. The
  memory model now reports every read address that overlaps a write burst
  still waiting for its data or its response, and no case of the CI list
  triggers it. Deliberate test bugs lists a fault that makes it fire.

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
                         the limit, fully connected layers with T, TG and
                         the second slots filled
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
SoC memory in ``$readmemh`` format with 8-byte word addresses),
``expect.json`` and ``jobs.txt``, which lists the jobs that complete in the
order they complete, each with CODE, STEPS, STEPPING and PAIRS of its status
records. Numbers in the script are hex unless the command takes
cycles, a percentage or a seed.

============================ ================================================
Command                      Action
============================ ================================================
``mem <file>``               load a memory image
``axi <lat> <pct> <seed>``   memory latency, ready percentage, random seed
``apb_wr <addr> <data>``     APB write
``apb_rd <addr> <exp> <m>``  APB read, fails if ``(read & m) != exp``
``mem_rd <addr> <exp> <m>``  memory model word at byte address ``addr``,
                             fails if ``(word & m) != exp`` (64-bit)
``push <desc> <count>``      write JOB_ADDR, then JOB_PUSH
``wait_irq <cycles>``        wait for ``irq`` high, fail at the watchdog
``wait_idle <cycles>``       poll STATUS until BUSY and DRAIN are 0
``wait_read <a> <n>``        wait for the last beat of the next read burst
                             at address a, then n cycles
``cycles <n>``               wait n cycles
``rd_err``, ``wr_err``       give SLVERR to reads or writes in ``[lo, hi)``
``rd_err_burst <a>``         give SLVERR to every beat of the next read burst
                             that starts at address a
``wr_err_burst <a> [r]``     give SLVERR, or the response r, to the next
                             write burst that starts at address a
``wr_resp <n>``              give each write response n cycles after the
                             burst's last beat (0 returns to the latency
                             counted from its address)
``clear_err``                remove every error range and burst address
``radar <a> <w> <p> <f>``    radar DSP writes f frames of w words every p
                             cycles at a
``reset <cycles>``           hold ``rst_n`` low for n cycles mid-operation
``apb_at_reset <a> <e> <m>`` release the pending reset and read in the first
                             cycle after ``rst_n`` rises
``apb_held_rd <a> <e> <m>``  start a read in reset, hold it for 4 cycles of
                             its access phase, release ``rst_n`` and check
                             the data and that the read completes at the
                             fourth edge
``apb_held_wr <a> <d>``      the same for a write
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
``power.log``   status record of a layer: cycle, descriptor address, and running
                totals of gated PE-cycles, sleeping activation macro-cycles and
                sleeping weight macro-cycles
``stall.log``   status record of a layer as it is queued: cycle, descriptor
                address, and in decimal DMA_WAIT and its parts before and
                after the layer's first step
``axi.log``     AXI handshake, only with the plusarg ``+axi_trace``: cycle,
                channel (AR, R, AW, W or B), then the address and ARLEN or AWLEN,
                RLAST or BRESP
=============== ===============================================================

The plusarg ``+pwr_off`` clears CTRL.PWR_EN right after reset and in every
CTRL write of the script, so the same case runs with clock gating and bank
sleep defeated and must give the same result.

The checker passes a run only when every rule below holds.

* The testbench reports ``TEST PASSED``. APB reads in the script check
  IRQ_STATUS, STATUS, JOBS_DONE and ERR_INFO.
* The writes to every expected output address are exactly the expected
  sequence, one write per layer that produces the word.
* Every status record is written once per completed layer, with CODE,
  STEPS, PAIRS and STEPPING exact and TOTAL within 3% of the model. The
  record of a layer after a failing one, listed under
  ``records_after_error``, may also be missing, because the testbench
  judges whether it is due. A case
  whose timing depends on other traffic reports TOTAL only.
* No write falls outside the expected words, the status records and the
  regions of jobs that were cut short.
* Every read burst has 1 to 16 beats, stays within 4 KiB and touches only
  descriptors, weights, input maps or words the block has written.

DMA_WAIT and POST_WAIT are printed beside the model's values.

The testbench itself fails a run on the checks below, besides the AXI and APB
rules of its memory and host models and the bound checkers.

* Each layer writes each word of its output map exactly once, and nothing
  else but its status record. The write monitor (``wf_tb_wr_mon.sv``) notes
  the descriptor address of every job push, decodes each descriptor it sees
  fetched from the read data, and derives the stored map (ST_H, ST_W,
  OUT_WPP, OUT_PITCH, OUT_PIX and OUT_ADDR) by the specification's formulas.
  Every addressed write word is charged to the oldest open layer that owns it
  and has not written it yet. A word that no open layer can take fails the
  run, whether a layer already wrote it or no layer owns it. A layer closes
  when its four status words are written, and it must have written its whole
  map by then. Open layers are forgotten at reset and when software clears
  IRQ_STATUS.ERROR or IRQ_STATUS.ABORT, because a failed or aborted layer
  never writes its status record. On a copy of the monitor, a word charged
  twice fails ``conv3x3_s1_pad1_int8`` and a word left uncharged fails
  ``chain3_fence``.
* Every job's status records are in memory, each with its OKAY response,
  by the cycle in which JOBS_DONE counts the job. The job checker
  (``wf_tb_job_chk.sv``) watches every APB read of JOBS_DONE, and the APB
  host reads JOBS_DONE in the background whenever the script has no access
  queued, so the reads are 2 cycles apart. A script access can wait one
  cycle behind such a read, and it puts 4 or 5 cycles between two reads of
  JOBS_DONE. The reads stop around a reset, and from a ``wait_read`` until
  the command after it has run, so that command's access starts at the next
  edge. For each job counted, the checker takes the next job of
  ``jobs.txt`` and reads the job's records from the memory model. Each of
  the 32 bytes must have an OKAY response to a write made after the record
  was last checked, and CODE, STEPS, STEPPING and PAIRS must equal the
  model's, with TOTAL above 0. A count beyond the model's jobs fails, and so
  does a run that ends with jobs unchecked.
* The OKAY responses are checked to the cycle. JOBS_DONE changes exactly
  ``irq_job`` (3) cycles after the B handshake of the last status record of
  the job, so every OKAY must come at least 3 cycles before the read that
  shows the job. When that read follows the previous read of JOBS_DONE
  within 3 cycles, it comes at most 2 cycles after the change, and a record
  answered in or after the cycle of the change fails in whichever cycle the
  read lands. A job counted by a read that follows a longer gap is checked
  by the same rule but can pass with its last OKAY up to 2 cycles late, and
  the checker gives the number of such jobs in its closing line.
* ``irq`` rises with the job count. The checker follows IRQ_ENABLE.JOB and
  the writes that clear IRQ_STATUS.JOB. While the job interrupt is enabled,
  a read that shows a new count needs ``irq`` high in the same cycle, unless
  IRQ_STATUS.JOB was cleared or the enable changed since the previous
  read. IRQ_STATUS.JOB is set in the same cycle as JOBS_DONE advances, and
  ``irq`` follows the enabled bits, so no slack is allowed. With the job
  interrupt masked, only the record checks apply.
* Nothing more is addressed for the failing layer or any later layer once
  the block has received an error response. The error monitor
  (``wf_tb_err_mon.sv``) reads the descriptors of every pushed job from the
  memory model and numbers the layers in push order, job by job. A layer
  owns the read of its descriptor, the reads of its input map and weights,
  and the writes to its output map and its status record, so a map that one
  layer writes and the next reads belongs to the writer for writes and to
  the reader for reads. Each AR and AW burst goes to the oldest layer whose
  descriptor has been read, whose record has not been addressed and whose
  region holds the burst, and a burst that fits no pushed layer fails the
  run. An R beat or B response other than OKAY makes the layer of its burst
  the failing layer, and a later error of an earlier layer moves that point
  back. From the cycle after the response, a burst of the failing layer or
  of a later one whose valid flag rises fails the run with its cycle,
  address, layer and the failing layer. A burst presented before the
  response and the beats of an addressed write burst are legal. The monitor
  forgets its layers at reset and once a read of IRQ_STATUS shows ERROR or
  ABORT (or software clears either bit after an error response or an
  abort), because the block has then finished its drain.
* A descriptor is read only while fewer than 8 earlier layers wait for the
  OKAY response of their status record. At every descriptor read, the read
  ahead of the next layer included, the error monitor counts the earlier
  layers since the last reset, drain or abort whose descriptor it has seen
  read and whose record had no OKAY response before the cycle in which
  ARVALID rose. A count of 8 or more fails the run. Layers of a refused push
  are never read and so are not counted. The monitor's closing line gives
  the largest count seen.
* A status record after the failing layer is written in full with OKAY
  responses if its address went out before the error response, and is
  otherwise not written. At the end of the drain the monitor requires the
  OKAY response of every such record addressed in time, and the job checker
  compares it with the model when ``jobs.txt`` lists it in a line
  ``record DESC CODE STEPS STEPPING PAIRS``. A listed record that was not
  addressed in time must have no OKAY response since its job was pushed,
  and a listed record never judged fails the run.
* The power checks of ``wf_pwr_chk.sv`` described below.

A copy of the memory model that applied the record data 30 cycles after its
OKAY response failed ``conv3x3_s1_pad1_int8`` and ``gesture_stream``, and so
did a copy of ``conv3x3_s1_pad1_int8`` whose script let the radar port
overwrite STEPPING. A copy that held every record's response for 200 cycles
passed both cases, because the block counts the job only after the
response. A copy that dated every OKAY response 3 cycles after its B
handshake, which is the cycle in which the new count can first be read,
fails ``conv3x3_s1_pad1_int8`` with "status word 000018e0 has its OKAY at
cycle 1588, after cycle 1586". The earlier rule, an OKAY from before the
read, passed that copy, because the read came in cycle 1589.
Over the CI list, that copy fails 39 of the 41 runs on the record timing.
It passes ``desc_errors``, which completes no job, and ``random_1``, whose
one job is counted by a read after a script access. The earlier rule
failed 27 runs of that copy and passed 14. On the block as it stands, the
record timing holds in all 210 jobs of the CI list, 27 of them counted
after a longer gap. The ``irq`` check found the port rising one cycle
after the count, in 24 of the 41 runs. The register block now registers
``irq`` from the next status and enable, and the CI list passes.

The APB checker (``wf_apb_chk.sv``, bound to ``wf_regs``) requires PSEL,
PENABLE, PADDR and PWRITE to stay stable through every wait state, and PWDATA
and PSTRB only in a write, as APB4 does. The host drives new PWDATA in every
cycle of a read, so a read held over a reset release shows that the checker
accepts it. The top checker (``wf_top_chk.sv``) requires PREADY low until the
third edge after ``rst_n`` rises and every access to complete without wait
states after it.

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
push_at_start                a push timed from a descriptor's last beat into
                             the cycle in which a queued job starts, swept
                             twice over 24 delays
reset_mid_layer              reset in a layer, an APB read in the first
                             cycle after it, then a fresh job
apb_after_reset              APB read in the first cycle after reset,
                             register reset values
apb_held_reset               reads and writes held over a reset release,
                             PWDATA moving in every cycle of a read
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
fc_rows_stored               a map of width 6 into two fully connected
                             layers, the first with INT16 outputs in five
                             groups (C1)
fc_ignored_fields            fully connected layers with T and TG of 0 or
                             out of range and IN_B, IN_DBL, OUT_B and
                             OUT_DBL that would clash
fc_casout_pair               a fully connected layer with CASOUT and
                             OUT_DBL into a 1x1 CASIN convolution
out16_drain_1x1              INT16 outputs of a 1x1 layer whose passes wait
                             for the drain (C2)
record_error_in_flight       an error response to one job's status record
                             after the next job's record has left the
                             queue (C3)
rd_err_weights_stop          SLVERR on the first weight burst of layer 1,
                             loaded ahead while layer 0 still stores
wr_err_store_stop            SLVERR on the first store burst of layer 1,
                             with five later row tiles still to store
rd_err_store_stop            SLVERR on the input load of row tile 2 of layer
                             1 while the store of row tile 0 waits for its
                             rows
inflight_ok_12               12 cascaded layers whose records wait for their
                             responses, so layer 8 is read only after the
                             response to the record of layer 0
inflight_err_12              the same job with SLVERR on the record of
                             layer 0
inflight_err_hang            three jobs, then DECERR on the record of layer
                             2 of a 14-layer cascade of changing shapes,
                             with one more job queued
peek_err_cascade             SLVERR on the descriptor of layer 1 of a
                             four-layer cascade, which layer 0 reads ahead,
                             then the same chain again
casin_check_err              ALIGN on the CASIN layer of a two-layer
                             cascade with slow write responses, then a
                             correct chain on the same slots
============================ ==============================================

The three ``_stop`` cases run one job of two 3x3 convolutions with padding
1, each 8 channels to 8 on a map of 12 rows by 8 columns (IN_W 8), INT8,
with T 2, TG 1 and double buffering. Layer 0 uses slots 0 and 1 for input
and 2 and 3 for output, and layer 1 reads layer 0's output from memory with
the slots the other way round. The memory answers reads after 2 cycles
with every ready and valid flag high and gives each write response 150
cycles after the burst's last beat, so layer 0 is still storing when layer
1 loads its weights ahead. Layer 0 must complete with its output and record
exact, its job must not complete, and ERR_INFO must name layer 1.

The three ``inflight_`` cases use the same memory but give each write
response 1,200 cycles after the last beat (820 in ``inflight_err_hang``), so
the records of 8 layers wait for their responses while later descriptors are
due. ``inflight_ok_12`` and ``inflight_err_12`` run one job of twelve 1x1
INT8 convolutions on a 2x2x8 map, T 2 and TG 1, in which only the last layer
stores its map. Layer 0 reads its input from memory, and every later layer
takes its input from the slot of the layer before, alternating between
slots 1 and 2. ``inflight_err_12`` expects ERR_INFO ``0x0000_0002``,
IRQ_STATUS.ERROR alone, JOBS_DONE 0, the records of layers 1 to 6 written,
none of layers 7 to 11 and no output. Layer 7 never runs, because its check
needs the descriptor of layer 8, which waits for the OKAY response to the
record of layer 0. ``inflight_err_hang`` runs three short
jobs one after the other and then queues the 14-layer job and one more. The
earlier jobs must complete, ERR_INFO must name layer 2 of the fourth job,
and the queued job must be discarded.

``peek_err_cascade`` runs four of the same cascaded 1x1 layers on the
standard memory (``axi 40 80``) and gives SLVERR to the 32 bytes of the
descriptor of layer 1, which layer 0 reads ahead for its own check. Layer 0
must complete with its status record, ERR_INFO must give code 0x01 for layer
1 of job 0, IRQ_STATUS.ERROR must be set alone with STATUS idle, and the same
chain pushed on the same slots after IRQ_STATUS is cleared must complete.
Layer 1 never starts, so slot 1, the output slot of layer 0, must leave use
one cycle after layer 0 ends rather than at the end of the drain. The
slot-use checker (``wf_cmd_hold_chk.sv``, bound to ``wf_cmd_stat``) and the
bank sleep checker fail the run otherwise.

``casin_check_err`` runs two of these layers as one job with CTRL.PWR_EN
set, on the memory of the ``inflight_`` cases with each write response 200
cycles after the burst's last beat. Layer 1, the CASIN layer, has its W_ADDR
4 bytes off the 8-byte grid, so it fails its own check with ALIGN (0x17).
ERR_INFO must give code 0x17 for layer 1 of job 0, IRQ_STATUS.ERROR must be
set alone with STATUS idle and JOBS_DONE 0, and layer 0 must write its
status record while nothing is stored. The drain waits about 220 cycles
after layer 0 ends for the response to that record, and slot 1 must leave
use one cycle after layer 0 ends. Only the slot-use checker can see a late
release here, because the write monitor has decoded the descriptor of layer
1 and keeps that layer open, naming slot 1, until the drain ends. A correct
chain of the same shape is then pushed on the same slots and must complete
with its output and records exact, while ERR_INFO keeps the error.

Random jobs
~~~~~~~~~~~

Every case above is a directed layer configuration with random data.
``gen_random.py`` draws whole jobs instead, from the limits of the
specification, and writes them as cases named ``random_N`` for seed N. The
runner calls it for any ``random_`` name that it cannot find, so the seeds in
a list need no committed files.

A seed draws one to four jobs of one to three layers and pushes them back to
back, some after a pause. Each layer draws its type (convolution, depthwise
or fully connected), ACT16, WGT16 and OUT16, kernel height and width from 1
to 7, stride, each of the four paddings from 0 to 3, ReLU and pooling, input
size and channels, and the fraction of zero operands. T is drawn among the
even values whose input and output rows fit a slot, TG among the groups that
fit a weight slot (now and then above NGROUPS), and the four slots are a
random permutation with IN_DBL and OUT_DBL drawn. Pitches and OUT_PIX leave
gaps at random, and maps and weights are placed at random 8-byte offsets so
that bursts meet 4 KiB boundaries. A later layer of a job reads its
predecessor's output from SoC memory half the time, and a layer keeps its
output in the scratchpad for a CASIN successor about a third of the time.
The seed also draws the memory latency (1 to 160 cycles), the ready
percentage of every AXI channel (10% to 100%) and whether CTRL.PWR_EN stays
set. A draw that fails the descriptor check, or whose steps exceed 5,000
cycles per layer or 10,000 per job, is drawn again, which keeps a seed at
about 5 to 60 seconds of simulation.

Outputs, status records and registers are judged exactly like a directed
case. TOTAL is printed beside the model's prediction and never fails a seed,
because the memory settings of a seed are outside the conditions of the cycle
model. ``dv/tests/lists/ci.txt`` runs a fixed set of seeds, and
``dv/tests/lists/regression.txt`` runs seeds 1 to 200, ten committed cases
again with ``+pwr_off``, and ``masks_r6`` with a second seed. A seed that
fails stays in its list as a known issue. You can write and inspect a seed with:

.. code-block:: sh

   python3 dv/model/gen_random.py --out $BUILD/cases --describe 17

Seeds named ``random_err_N`` draw two to four jobs in the same way, from a
random stream of their own, push them back to back and fail one layer. The
memory gives SLVERR to the layer's weights, to one input row that a row
tile of it loads first, to its input vector, to one of its stored rows or
to its descriptor. The descriptor of a layer behind a CASOUT layer is not
drawn, because that layer reads it for its own check. The jobs before the
failing one must complete, the layers before the failing layer must store
their outputs and records, and the later layers may write only into their
own maps. After the drain the script checks IRQ_STATUS.ERROR, ERR_INFO and
JOBS_DONE, and the error monitor judges every burst after the error
response. The CI list runs seeds 6, 8 and 35, which queue three or four jobs
under backpressure and fail weights, a store and an input row, and the
regression list runs seeds 1 to 40.

Seeds named ``random_inflight_N`` keep many layers in flight, so that the
limit of 8 earlier layers waiting for their status records holds back
descriptor reads. Each seed draws two to four jobs of 1 to 20 layers, at
least 10 in all, on maps of up to 6 rows, 8 columns and 16 channels with 1x1
and 3x3 kernels, INT8 and INT16 mixed and now and then a fully connected
layer. CASOUT is drawn for 60% to 90% of the layers that may have it. The
memory answers reads after 1 to 40 cycles, asserts its ready and valid flags
50% to 100% of the time, and gives every write response 200 to 4,000 cycles
after the burst's last beat. In 40% of the seeds the script changes that
delay once or twice while the jobs run. A layer is taken only once the layer
two before it has completed, so it is the records of cascaded layers, which
complete without a store, that pile up behind a slow response. In seeds 1 to
40, 31 seeds read a descriptor while 7 earlier layers waited for their
records, the most the limit allows.

One seed in five has no failing transfer, so the limit is also met by jobs
that complete. The others give SLVERR to one burst of one layer: its status
record (three draws in seven), its descriptor unless it follows a CASOUT
layer, the first burst of a weight or input load, or the first burst of a
stored row. Three times in four the layer is placed where the cascades are
densest, in the 8 layers after it for a status record and in the 8 before it
otherwise. The model runs every job as if nothing failed. The jobs before the
failing one must complete, the layers before the failing layer must store
their outputs and records, and so must the failing layer when only its record
fails. Every later layer may write only its own map, and its record must be
written in full if it was addressed before the error response and not at all
otherwise, which the testbench judges. The CI list runs seeds 18, 23 and 39,
which a design that let more than 8 layers into flight failed with an error
drain that never ended, a completed job left uncounted, and store and record
bursts after the error response. The regression list runs seeds 1 to 40.

Power checks
~~~~~~~~~~~~

``dv/checkers/wf_pwr_chk.sv`` binds three checkers to the ports of the power
units. The PE checker also takes the gated clock of every PE from the clock
gate instances inside ``wf_pe_array``.

==================== =============== =============================================
Checker              Bound to        Rule
==================== =============== =============================================
``wf_pe_gate_chk``   ``wf_pe_array`` A PE is idle in a cycle without a step or
                                     with its row or column masked. With PWR_EN
                                     set, a PE idle for 5 cycles gets no edge of
                                     its gated clock. An edge within 8 cycles of
                                     a pass end is reported as a drain copy.
``wf_tenc_hold_chk`` ``wf_tenc``     A lane with valid low keeps its sign and
                                     exponent from the cycle before, and no lane
                                     carries a term outside a step or in a masked
                                     row or column.
``wf_pwr_sleep_chk`` ``wf_pwr``      With the slot-use flags and PWR_EN steady,
                                     the next cycle puts every 512-word macro to
                                     sleep exactly when slots 0 to 2 are unused
                                     and every 256-word macro exactly when slots
                                     2 and 3 are unused. Weight macros sleep
                                     while no layer is busy. Nothing sleeps with
                                     PWR_EN clear. A slot flagged in use for 4
                                     cycles while no open layer of the write
                                     monitor names it fails the run.
==================== =============== =============================================

The slot to macro split follows from the bank layout, where slot s takes
words 192 s to 192 s + 191 of a bank built from a 512-word and a 256-word
macro. Because the block has CTRL.PWR_EN, gating and sleep are shown not to
change results by running with PWR_EN clear and judging the run against the
same model outputs. A quarter of the random seeds clear it, and the
regression list runs committed cases again with ``+pwr_off``.

The checkers also count gated PE-cycles and sleeping macro-cycles, and the
write monitor writes the running totals to ``power.log`` whenever a layer's
status record is addressed. ``make targets`` prints them per layer, as the
cycles since the previous layer completed, so two layers in flight share a
row.

Four-state check
~~~~~~~~~~~~~~~~

The testbench is two-state, so ``make xcheck`` runs the RTL under Icarus
Verilog from X with a plain Verilog testbench (``dv/tb/tb_xcheck.v``). It
checks in every cycle that PREADY, the AXI valid and ready outputs and
``irq`` are known, and low in reset, that every AXI payload is known while
its valid is high and that PRDATA and PSLVERR are known at each APB
completion. It then reads every register after reset. ``make xcheck-job``
also runs one job (``conv3x3_s1_pad1_int8`` by default, ``XCHECK_CASE``)
against a simple memory and waits for its interrupt. Icarus runs this design
at about 4 cycles per second, so the job takes about 8 minutes and neither
target is part of CI.

Both targets pass. They first found two unknowns. PSLVERR was unknown at
the first APB access after reset, because the address decode was a
combinational block that only wakes on an address change, and the
testbench's address never changed from its first value. The decode is now a
continuous assignment. WDATA was unknown on every output word of the job,
because a PE lane that had never carried a product kept an unknown exponent,
and the histogram shifted its zero valid bit by that exponent, which four-state
simulation turns into X. No register relies on an initial value there, so a
two-state run was not affected. The histogram now decodes a lane only when
its product is valid.

Layers in flight
~~~~~~~~~~~~~~~~

The command processor's unit testbench (``make unit-cmd``) checks the limit
of layers in flight from the Jobs section of the specification at every
descriptor read, the read ahead for a CASOUT layer included. The layers read
since the last clear, less the OKAY record responses seen before the read,
must be fewer than 8. Its last cases withhold every status record response
and push jobs of 12 small 1x1 layers, and each must stop at the window edge
with exactly the commands of the layers that ended.

===================== =========================================================
Case                  Expected
===================== =========================================================
stored layers         8 descriptors read and 8 layers ended, then one more of
                      each after the oldest response, then the job completes
                      with all 12 records
cascaded layers       the same with 7 layers ended, because the eighth needs
                      the ninth descriptor for its check
record error          SLVERR to layer 0's record with 7 records outstanding:
                      no further read, STATUS.DRAIN until the 7 responses,
                      ERR_INFO 0x02 for layer 0, records of layers 1 to 7 only,
                      no job done
abort                 abort done only after the outstanding responses, no job
                      done, then the stored layers again from tag 0
===================== =========================================================

Six more cases follow ``cmd_act_slot_use`` for the output slot of a CASOUT
layer, with write responses 200 cycles late. When the consumer's descriptor
read or check fails, or the producer's record fails while the consumer waits
for its own read ahead, the slot must be clear 4 cycles after the later of
the producer's ``post_layer_done`` and the rise of ``cmd_draining`` and stay
clear until the drain's clear, and when a layer after the consumer fails it
must stay in use until the consumer ends. When the abort is written after
the producer's end while the consumer waits, the slot must stay in use until
``cmd_flush_dma`` rises and be clear from 4 cycles later until the clear.
The abort must then be reported without an error, with JOBS_DONE and
ERR_INFO unchanged and only the producer's record written.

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
run ``JOBS`` at a time and take about 20 minutes with ``JOBS=3`` after the
build. A missed target does not fail the make target, but a target that
could not be measured does.

================== ====== ===================================================
Target             Limit  How it is judged
================== ====== ===================================================
Bit-exact output   all    ``check_case.py`` passes on the case, or fails only
                          on a TOTAL tolerance
Layer cycles       3%     TOTAL of each status record against the model's
                          TOTAL, except in cases without a tolerance
                          (``radar_concurrent``, ``push_at_start``), which
                          are reported only
DMA stalls         5%     DMA_WAIT over TOTAL on conv layers, without dw
                          and fc layers
PE toggles         60%    register toggles on ``toggle_zero50`` over those on
                          ``toggle_dense``
================== ====== ===================================================

The DMA stall target is judged on the whole of DMA_WAIT, but the script
also splits it at the layer's first step, as the testbench monitor
``wf_cmd_stat_mon`` writes it to ``stall.log``. The part before the first
step is the wait for the layer's first input row and weights, including a
first load held by its slot or its fence, and the part after it covers
later rows, weight tiles and output slots. The layer table
gives both parts as shares of TOTAL, and the target line gives the share of
all conv cycles in each part and counts the layers over the limit whose
part before or after the first step exceeds the limit on its own. A split
is used only when its total equals DMA_WAIT in the status record.

A register is a signal that is the target of a nonblocking assignment in
``wf_pe.v``, ``wf_hist.v`` or ``wf_addtree.v``. The script finds them in
the source and writes a control file that switches coverage off on every
other line of these files and on every other source, so only the 12
register declarations carry counters. Verilator sums each bit's toggles
over the 64 PE instances.

Results
~~~~~~~

The figures below are from one run of ``make targets`` (``JOBS=2``, 13
minutes on a shared eight-core machine while a unit layout and the CI run
ran, build included). It ran 356 cases. The 200 random seeds, the 40 seeds with a
failing transfer and the 40 seeds with many layers in flight give no layer
records and count only towards bit-exact output, and the other cases give
176 layers with a model TOTAL under a tolerance and 289 conv layers.

================== =========== ============================================
Target             Verdict     Measured
================== =========== ============================================
Bit-exact output   met         356 of 356 cases
Layer cycles       missed      175 of 176 layers within 3%; layer 1.3 of
                               ``peek_err_cascade`` is 5.8% over (128
                               against 121 cycles)
DMA stalls         missed      189 of 289 conv layers over, worst 72.4%
                               (``chain6_1x1`` layer 0.4), 4.2% of all
                               conv cycles: 3.8% before the first step of
                               a layer and 0.4% after it
PE toggles         met         59.2% (261,930,334 against 442,512,865)
================== =========== ============================================

Layer 1.3 of ``peek_err_cascade`` is the last of four cascaded 1x1 layers
of 121 cycles in the model. Its first step waits for its 24-beat weight
load, whose beats took 37 cycles in this run against 30 at the memory's
mean rate, and every later event of the layer moves with them. The same
job run alone at other memory seeds gives 120 to 124 cycles, so this is the
effect of random read timing on short layers (see Where the model is not
exact), not of the error drain before it.

The other worst layers against the model are the first fully connected
layer of ``fc_ignored_fields`` (+2.7%) and layer 0.1 of
``corner_min_values`` (+2.7%), a short a16w16o16 layer whose TOTAL moves with the random ready
flags of the memory, and the fully connected layer fc5 of the gesture
network cases (+1.7%). ``out16_drain_1x1``, whose passes wait for the
INT16 drain, is within 1.3%.

Nearly all of the DMA stall comes before the first step of a layer. Of the
189 conv layers over 5%, 183 wait more than 5% before their first step, and
96 of these are the small single-layer jobs of ``push_at_start``. The others
are mostly layers whose first load no compute can hide: the 12x12 layers of
the error, abort and reset cases (6.0% to 7.3%), the layers of the small
directed cases (9% to 36%, ``conv3x3_s2_pad1_int8`` 16.2%, of which 14.3%
before the first step), pw4 of the gesture network cases (8.3% to 8.7%) and
the chained 1x1 layers of ``chain6_1x1`` (22% to 72%). Five layers wait more
than 5% after their first step: layer 0.2 of ``corner_min_values`` (9.1%,
all after it), layer 0.2 of ``masks_r6`` in its three runs (5.8%, all after
it) and ``out16_drain_1x1`` (5.5% after and 4.9% before).
``r8_store_bound_1x1`` is over only in the sum (2.7% before, 4.1% after).
The large layers stay low: ``toggle_dense`` and ``toggle_zero50`` 1.3%,
``multi_tile_dbl`` 1.1%, conv1 of ``gesture_stream`` 1.5% in the first frame
and 0% after it, and conv2 0.4%.

The speedup table shows the measured speedup between 4.06 and 5.92 on every
INT8 layer, against estimates of 8.28 to 29.35. ``toggle_dense`` and
``toggle_zero50`` both measure 4.06 although the estimate doubles from 8.28
to 16.59, and their lane utilization is 47.0% and 23.5%. conv1 of the
gesture network, with 2 input channels, uses 2.5% to 2.6% of its lane
cycles and dw3 0.8%. The architecture guide explains the gap.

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
the slot tokens, the job queue, the term serializer, the burst bookkeeping of
the two DMA engines and the store fence, besides the generic FIFO. Each proof drives the unmodified RTL module from a harness in
``dv/formal`` (``NAME.sby``, ``NAME_formal.sv`` and ``NAME_props.sv``). The
harness holds the reference state and the strengthening invariants, and
the properties module holds the rules. Properties are immediate assertions
in clocked blocks because the Yosys flow accepts no other form. Run every
proof with::

   make formal BUILD=/your/build/folder

The target prints one line per proof and fails if any proof fails or ends
undecided. Every solver runs on one core, so the proofs run two at a time
(``FORMAL_JOBS``), the longest first. The logs and counterexample traces are placed in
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
``wf_dma_rd``            ``wf_dma_rd``    bounded,       every beat reaches the port of
                                          16 cycles      its command exactly once, no
                                                         beat refused, at most 8 bursts
                                                         outstanding, load address
                                                         after its fence, no burst of
                                                         a failing or later layer
                                                         raised after its error
``wf_dma_wr``            ``wf_dma_wr``    bounded,       every beat inside an addressed
                                          16 cycles      burst with wlast on the last,
                                                         every beat carries its own
                                                         word, every response matched,
                                                         each command done once, at
                                                         most 8 bursts outstanding, a
                                                         store counted after its
                                                         responses, no burst of a
                                                         failing or later layer raised
                                                         after its error
``wf_cmd_fence``         ``wf_cmd_seq``   bounded,       a load that overlaps an earlier
                                          30 cycles      store still without its
                                                         responses carries a fence that
                                                         waits for that store
======================== ================ ============== ===============================

The first four proofs take about 40 s of processor time, the DMA read proof
about 45 s, the DMA write proof about 25 s and the store fence proof about
4.5 minutes.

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

DMA bursts
~~~~~~~~~~

The read harness offers small commands of every kind (descriptor, weights,
activation rows, fully connected input) with at most 15 words, 3 rows and 3
pixels of 3 words, and answers every address with its bursts in order after
free delays. Each beat carries its own number and the kind of its command,
so the proof can follow one beat, chosen freely, to the descriptor output or
to the activation or weight write port of the scratchpad. It checks that the
beat arrives there exactly once and at the port of its kind, that no port
delivers a number that never arrived, and that the beat has arrived once the
engine is idle with no command left. The harness also holds a count of
completed stores and checks that no load address is raised before the count
reaches the load's fence. Because fences are compared modulo 256, the
harness keeps each fence at most 16 stores ahead of the count and less than
64 behind it.

The write harness numbers its tile stores and places the number in the upper
address bits, so every burst names its store. It answers each burst once its
address and its last beat have arrived. The proof checks the burst and beat
structure, that every response finds its burst, that each command reports
done exactly once while no error has been seen, and that
``dma_stores_done`` never counts a tile store while one of its bursts is
still without its response. The harness numbers the scratchpad words it
returns, and the proof checks that every beat carries the word of its own
position, so a dropped burst's words never reach W.

Both harnesses also place each command's layer tag in the address. Their
responses can fail, and the other engine's error responses are free inputs,
so the proofs check against their own record of the earliest failing tag
that no burst of that layer or a later one is raised after its error
response. Both proofs run without flush and clear, so the abort path and
the drain after an error are not covered. They are bounded to 16 cycles from
reset. That reaches descriptor, weight and fully connected input beats
through to their ports, but not an activation command, which first spends
10 cycles in its size multiply, nor the limit of 8 outstanding bursts,
because addresses are at least 3 cycles apart. The checkers below watch
both in every top-level case.

Store fence
~~~~~~~~~~~

A load must not be issued while an earlier store whose byte range overlaps
it still lacks its write response. The rule is split over three blocks, and
each part is proved on its own block. The sequencer tags every load with a
fence, a store number that the load must wait for (``wf_cmd_fence``). The
read engine raises no load address before the completed store count reaches
the fence, and the write engine counts a store only after the responses of
all its bursts (both in the DMA proofs above). Store numbers agree between
the blocks because both count tile stores in command order.

The fence harness offers small layers (maps of up to 3 by 7 pixels with 1 to
3 words, pitches of up to 15 and 31 words, any kind of layer and slot
assignment) whose rows do not overlap, as the descriptor check requires. It
computes the byte range of every store and load from the command fields
alone, follows one store chosen freely, and checks every later load that
overlaps it. Every command handshake is kept ready, so that only the layers
and the store completions vary. A cover run of the same harness found the
first load behind an overlapping store that is not yet complete 27 cycles
after reset, so the proof is bounded to 30 cycles, and ``sby`` stops it as a
failure after 20 minutes. The store table overflow after 8 stores lies beyond the bound and
is checked in simulation only.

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
``wf_dma_rd_chk.sv``       ``wf_dma_rd``    at most 8 bursts outstanding, no beat
                                            refused, load address after its
                                            fence, words delivered equal beats
                                            received once the engine is quiet
``wf_dma_wr_chk.sv``       ``wf_dma_wr``    at most 8 bursts outstanding, beats
                                            and wlast against a mirror of the
                                            addresses, every response matched,
                                            each command done once, store count
                                            behind the completed tile stores, no
                                            burst both raised and dropped, every
                                            buffer pop claimed by a burst,
                                            dropped words never on W, buffer
                                            level equal to claimed and unclaimed
                                            words
``wf_dma_chk.sv``          ``wf_dma``       the layer tag of every burst on the
                                            bus, no burst of a failing or later
                                            layer raised after its error
                                            response, both engines' stop state
                                            equal to the one seen on the bus
``wf_cmd_fence_chk.sv``    ``wf_cmd_seq``   every load passes only overlapping
                                            stores that are complete, against
                                            the last 32 tile stores
``wf_cmd_chk.sv``          ``wf_cmd``       queue bounds, slot fill and release
                                            rules, commands held until taken,
                                            every tag handed to the DMA and the
                                            recorded error tag at most 7 ahead
                                            of ``retire_tag``
``wf_cmd_window_chk.sv``   ``wf_cmd_stat``, records handed out one per layer in
                           ``wf_cmd_fetch`` tag order from the last clear and never
                                            dropped, a retiring record is the
                                            oldest, ``fetch_tag`` at most 8
                                            ahead of ``retire_tag``
``wf_cmd_hold_chk.sv``     ``wf_cmd_stat``  the slot-use flags equal, in every
                                            cycle, the slots named by running
                                            layers plus the output slot of
                                            each ended CASOUT layer until a
                                            CASIN layer reading it ends,
                                            unless its consumer is at or after
                                            the recorded error or a flush has
                                            begun
========================== ================ ====================================

The DMA checkers compare counts after the last clear and stop comparing
delivered words with received beats once a flush has dropped beats.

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
``wf_dma_rd``       fence check of a load always met                fails at step 8
``wf_dma_rd``       router takes a beat while its output is full    fails at step 14
``wf_dma_wr``       every response treated as its command's last    fails at step 14
``wf_cmd_fence``    fence of an overlapping store one too low       fails at step 27
=================== =============================================== ==================

Coverage
--------

Code coverage is measured with Verilator line and branch points on the RTL.
The points are collected over every case of the CI list on the top-level
testbench and over the unit testbenches, each built with ``--coverage-line``
and ``--coverage-user``. Only ``rtl/`` is instrumented: the control file
``dv/coverage/coverage.vlt`` switches coverage off in the testbenches and in
the bound checkers, whose counters made the generated C++ too large to
compile, and the build splits large C++ functions
(``--output-split-cfuncs``) for the same reason. Run it from the repository
root without ``-j``, because under a parallel make every Verilator compile
shares the job slots of make instead of running its own jobs.

.. code-block:: sh

   make coverage BUILD=<folder>

The unit testbenches are always built with the counters, so ``make
test-units`` writes one coverage file per unit beside its log. ``make
test-top-cov`` runs the CI list on the instrumented top-level build and
gives the same verdicts as ``make test-top``. ``make coverage`` runs these
two and then ``make coverage-report``, which only merges the files, so the
verdicts and the coverage come from the same runs.
Every case runs through ``dv/coverage/sim_cov.sh``, which points the
coverage file of the run into its own output folder. ``dv/coverage/report.py``
leaves out the files of failing runs and has ``verilator_coverage`` merge
the rest, write the annotated sources and write the summary in lcov form
(``merged.info``). The script then adds up the summary per RTL file: a line
point is one ``DA`` record and a branch point one ``BRDA`` record, hit when
its count is above zero. Points on the lines listed in
``dv/coverage/exclusions.txt`` are left out, each for the reason given there.
An exclusion names its line by the exact text of the line, so it still finds
the line after edits elsewhere in the file, and the report fails when that
text is gone.
The target fails when line or branch coverage is below 90%, when a line of
the summary cannot be read, or when no top-level run passed. The merged
file, the summary, the annotated sources and the table are written to
``$BUILD/coverage/report``.

The cover points of the test plan are ``cover property`` statements in
``dv/checkers/wf_cover.sv``, which is bound to ``wf_npu_top``. The report
lists the hit count of each as hit or missed. A cover point can be hit only
on the top-level testbench. Every missed point must be listed with its
reason in ``dv/coverage/cover_reasons.txt``, or the target fails.

Results
~~~~~~~

The figures below were measured by ``make coverage`` inside a run of
``.ci/run`` on the merged design (on a shared eight-core machine). Every
case of the CI list and every unit testbench passed, so every run counts.

=========== ============= ============= ==========
Scope       Line          Branch        Excluded
=========== ============= ============= ==========
RTL         99.9%         98.9%         9 points
            (2,742/2,744) (7,496/7,578)
=========== ============= ============= ==========

The two missed line points are in ``wf_dma_wr_seq.v``, and the least
covered file for branches is ``wf_sram_model.v`` (91%). The table per file
is in ``$BUILD/coverage/report/coverage.txt``.

40 of the 41 cover points were hit in that run. The CI list now also runs
``push_at_start``, and a run of the CI list alone on the top-level coverage
build hit all 41 points, ``c_push_at_start`` twice (both in
``push_at_start``), ``c_output_slot_hold`` 55 times and ``c_single_buffer``
5 times, so ``dv/coverage/cover_reasons.txt`` lists no point. Without the
unit testbenches that run gave 99.6% of lines and 97.6% of branches. The
whole ``make coverage`` has not been run again since. Note that Verilator
folds the instances of a ``cover property`` inside a generate loop into one
point, so the points of each loop (operation and precision, kernel sizes,
paddings, error codes, column blocks) count as hit when any one of their
instances is hit. Each of these needs its own point before the report can
show a missed combination.

The top-level coverage build took 66 minutes of wall time on the loaded
machine and about 19 minutes of processor time. The 32 cases then took about
4 minutes of processor time.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults drawn
by ``dv/mutants/draw.sh`` with ``shuf``, half in control logic and half in
the datapath. Each row gives the file, a line number, the old and new text
of the line and the unit test that must catch the fault. The table is
committed before any run. A row leaves it only when its mutant does not
build or its line is gone, and later draws only add rows.

The runner finds a row by its old text, which must match a whole line of the
file with blanks collapsed: leading and trailing blanks are ignored and a run
of blanks inside the line counts as one, so a row keeps its line when Verible
re-aligns the code. The line number is only a hint. Of several matching
lines, one with the exact spacing of the row is taken first and then the one
nearest the hint, so a row survives edits elsewhere in its file. The new
text replaces the line found and keeps its indentation. A row whose old text
matches no line of its file is reported as ``line gone`` and is not counted.
When rows are lost this way, run the draw script again. It counts the live
rows of each kind and appends new rows, with new numbers and a seed that
depends on the next number, until 30 rows are live and half of them are in
control logic. It never changes or removes a row, and it skips lines whose
text, compared in the same way, is already in the table.

.. code-block:: sh

   dv/mutants/draw.sh            # add rows until 30 are live
   make mutants BUILD=<dir> MUTANT_JOBS=2

For each row ``dv/mutants/run.sh`` copies ``rtl``, ``dv`` and the
``Makefile`` to ``<dir>/mutants/m<id>``, applies the fault to the copy with
``dv/mutants/apply.py`` and builds and runs the row's test there once (``make
unit-NAME``, or a top-level case for a ``top:`` row). The repository tree is
never changed. Before the rows, every named test is run once on an unchanged
copy, and a test that fails there leaves its rows unjudged (``nobase``). Set
``MUTANT_BASELINE=0`` to skip this when the unit tests have just passed on
the same tree, as CI does. A copy builds its unit testbench exactly as
``make test-units`` does, with the C++ at ``-O0`` (``MUTANT_OPT``) and in
fixed pieces of the generated code (``--output-groups 0``). Where ``ccache``
is installed, the unit builds and every copy share one compiler cache in
``<dir>/ccache``, so a mutant recompiles only the pieces that its line
changes, and in CI the unit tests have already filled the cache. The target fails when fewer than 30 rows are live.

A row is judged from the logs of its test.

============= ============================================================
Verdict       Rule
============= ============================================================
killed        the log contains ``TEST FAILED`` (the cycle watchdog
              included) or a Verilator ``%Error`` such as a failed checker
              assertion
survived      the test ends with ``TEST PASSED``
equivalent    a survivor whose ``dv/mutants/eqy/m<id>.eqy`` or
              ``m<id>.sby`` proof passes
waived        a survivor listed in ``dv/mutants/eqy/waivers.tsv``
open          a survivor listed in ``dv/mutants/open.tsv``, a known issue
nobuild       Verilator or the C++ compiler reports an error
timeout       the build and run exceed ``MUTANT_TIMEOUT`` (900 s)
noverdict     the simulation ends without a verdict, for example a crash
line gone     no line of the file matches the old text
============= ============================================================

A build error, a time-out and a run without a verdict are never counted as
kills. The closing line ``N passed, N failed`` counts killed, equivalent and
waived rows as passed, lists open rows apart, and the target fails on any
other verdict.

Each ``.eqy`` file reads the real RTL from ``gold/`` and the mutant copy from
``gate/``, and ``run.sh`` links both into the row's folder before it calls
``eqy``. A passing proof is remembered in ``<dir>/mutants/proofs`` under a
hash of the proof file and of both RTL trees, so an unchanged pair is not
proved again. As a check of the setup, the same script run on the killed
mutant 26 (``wf_opf_wgt``) fails as it should.

The eqy proofs match the two designs register by register, so they cannot
show that a changed reset value is harmless. Such a row gets a sequential
proof in ``dv/mutants/eqy/m<id>.sby`` instead, which the runner hands to
SymbiYosys in the same folder and judges by its ``PASS``. The proof reads
both copies of the module, exposes every register except the mutated one as
an output of each copy, and builds a miter that asserts that the outputs and
these registers are equal in every cycle. Both copies power up in the same
state (all zeros), reset is a free input that may come in any cycle, and
the proof is by k-induction with depth 4 on the real parameters. Row 36 also
needs an invariant that induction cannot find by itself: the two copies of
``sq_row_base`` may differ only while the store sequencer is in ``SQ_IDLE``,
because every store command loads the row base before the walk starts.

Row 1 changes an output that is defined only part of the time.
``dma_wr_done_err`` of ``wf_dma_wr`` is read only together with
``dma_wr_done``, so ``m1.sby`` takes it out of the output comparison and
asserts instead that the two copies agree in every cycle in which
``dma_wr_done`` is high. The proof reads ``wf_dma_wr`` and finds its
submodules by name in the RTL folder, so a new submodule needs no change to
the proof. The write buffer macro is cut out: its read data is one input
shared by both copies, and its inputs are compared.

The proofs of rows 36 and 37 take about 30 s each and that of row 1 about
three minutes. As a check of the setup, ``m36.sby`` fails on the killed
mutant 22 and on a copy whose store command no longer loads the row base,
``m37.sby`` fails on the mutant of row 31, and ``m1.sby`` fails on a copy
that reports every empty store as failed and on one that reports a store as
failed only when both an earlier and its last response are errors.

Results
~~~~~~~

The table has 36 rows, of which rows 31 to 37 come from later draws. Row 5
was removed because its mutant does not build. Rows 6, 16, 18 and 30 lost
their lines when the command processor and the term encoder were
rewritten, so 32 rows are live, 17 of them in control logic. The figures
below are from the mutant step of the CI run given under Continuous
integration (``MUTANT_BASELINE=0``, two rows at a time with ``ccache``),
which took 762 s of wall time and 1,501 s of processor time.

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
1   wf_dma_wr        control equivalent   ``m1.sby``
2   wf_dma_wr_seq    control killed       tb_dma
3   wf_cmd_seq       control killed       tb_cmd
4   wf_pe            control killed       tb_pe
6   wf_cmd           control line gone    the status arbiter was removed
7   wf_cmd_fetch     control killed       tb_cmd
8   wf_cmd_seq       control killed       tb_cmd
9   wf_cmd           control killed       tb_cmd
10  wf_cmd_fetch     control killed       tb_cmd
11  wf_cmd_fetch     control killed       tb_cmd
12  wf_cmd           control killed       tb_cmd
13  wf_cmd           control killed       tb_cmd
14  wf_tenc          control killed       tb_tenc
15  wf_spad_act_bank control killed       tb_spad
16  wf_tenc          data    line gone    the lane controls moved to wf_tenc_lane
17  wf_opf_act       data    killed       tb_opf
18  wf_tenc_ser      data    line gone    the serializer keeps digit pairs
19  wf_opf_act       data    equivalent   ``m19.eqy``
20  wf_spad_act_bank data    killed       tb_spad
21  wf_tenc          data    waived       the added ``lane_max`` pass has a stride
                                          of ``TENC_SPAN`` (8), so its inner loop
                                          never runs
22  wf_dma_wr_seq    data    killed       tb_dma
23  wf_cmd_fetch     data    killed       tb_cmd
24  wf_cmd_seq       data    equivalent   ``m24.eqy``
25  wf_cmd_seq       data    killed       tb_cmd
26  wf_opf_wgt       data    killed       tb_opf
27  wf_addtree       data    killed       tb_pe
28  wf_cmd           data    killed       tb_cmd
29  wf_tenc_ser      data    killed       tb_tenc
30  wf_tenc          data    line gone    the pair counts no longer widen by a loop
31  wf_cmd_stat      control killed       tb_cmd
32  wf_cmd_seq       control killed       tb_cmd
33  wf_post          control killed       tb_post
34  wf_cmd_seq       control killed       tb_cmd
35  wf_dma_wr_seq    data    killed       tb_dma
36  wf_dma_wr_seq    data    equivalent   ``m36.sby``
37  wf_cmd_stat      data    equivalent   ``m37.sby``
=== ================ ======= ============ ==========================================

Of the 32 live rows, 26 are killed, 5 are proved equivalent and 1 is
waived, so no row is open. A survivor of a row drawn after its unit's tests
were written stays in the table as a known issue, like a new test that
fails: it is listed with its reason in ``dv/mutants/open.tsv``, reported as
``open`` by the runner, and not counted in the closing line. A row that is
not in that list and survives fails the target. The list is empty now.

Rows 1, 31, 36 and 37 change reset values. Row 31 starts the completed-store
count of ``wf_cmd_stat`` at 255, so until the first clear the sequencer sees
every store one response late. That only matters for a load behind a store
that has left the 8-entry fence table. ``tb_cmd`` runs a ten-tile layer and
then a 1x1 layer as the next job, whose first load overlaps only the first
two stores, and holds the write responses after the first one or two
stores. With both dropped stores answered, the load overlaps no pending
store and must start at once, which the mutant misses because it still
counts the second store as pending. With only the first one answered, the
load must wait for the second. The case runs before the first clear of the
test, because a clear sets the count to zero. Rows 36 and 37 change the
reset values of ``sq_row_base``, which every store command loads before the
walk reads it, and ``tenc_step_s1``, which counts only into a valid layer
entry and no entry is valid in the first cycle after reset. Row 1 starts
``dma_wr_done_err`` at 1, which no reader sees: ``wf_cmd`` and
``wf_cmd_stat`` read it only together with ``dma_wr_done``, and every edge
that raises ``dma_wr_done`` also loads it. Rows 1, 36 and 37 are proved
equivalent by the sequential proofs above. Row 8 keeps ``rd_valid`` high
after a fully connected weight command is taken, so the command is sent
again, and the fully connected layer of ``tb_cmd`` fails its read command
check.

Cost
~~~~

In the CI run given above, with the cache filled by ``make test-units``, a
``tb_cmd`` row took 15 to 35 s of wall time and a ``tb_dma`` row about
14 s. A ``tb_pe`` row took two to four minutes, because Verilator alone
needs about a minute for the PE array and the unoptimized simulation runs
for about 40 s. The rows with a proof took 195 s (row 19, eqy), 206 s
(row 1) and 24 to 79 s (rows 24, 36 and 37), each with its test.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The testbench checks below were shown to fire with deliberate test bugs,
which are faults applied to a copy of the RTL outside the repository and
never to the repository itself. The four top-level faults were built into
one copy, each enabled by its own plusarg, and that copy passes
``chain3_fence`` with none of them enabled. These faults sit outside the
blocks that the bound fence checkers watch, so the memory model and the
output check are the first to see them.

=================== ====================================== ================= ======================================
Check               Fault in the copy                      Run               Outcome
=================== ====================================== ================= ======================================
``tb_cmd``, load    mutant 31, completed-store count       ``make unit-cmd`` fails with "load fence 15 waits with
behind answered     starts at 255                                            no overlapping store pending"
dropped stores
``tb_cmd``, load    ``wf_cmd_seq`` ignores a dropped store ``make unit-cmd`` fails with "load fence 17 passes store
behind a pending    that lacks its response                                  17, which overlaps it and has no
dropped store                                                                response"
``tb_cmd``, chain   ``wf_cmd_fetch`` lets the read ahead   ``make unit-cmd`` fails with "descriptor of tag 4 read
at the window edge  go 8 tags ahead, like its own read     without checkers  while 8 earlier layers lack their
                                                                             record response"
``a_rd_tag_window`` ``wf_cmd_fetch`` reads a descriptor    ``make unit-cmd`` fails with "read command of tag 8
                    up to 8 tags ahead                                       outside the window from tag 0"
AXI memory read     ``wf_cmd`` sets the fence of every     ``chain3_fence``  fails the output check on 8 words, no
order               load to the completed-store count                        memory report
AXI memory read     ``wf_cmd`` lowers the fence of every   ``chain3_fence``  fails the output check on 8 words, no
order               load by one store                                        memory report
AXI memory read     the read engine sees the completed-    ``chain3_fence``  fails the output check on 8 words, no
order               store count one store ahead                              memory report
AXI memory read     the read engine counts one more store  ``chain3_fence``  the memory reports "read at 00003c00
order               as complete while any write burst                        len 15 overlaps write at 00003c00
                    awaits its response (``wf_dma``)                         awaiting its data" at cycle 10658,
                                                                             and the testbench ends with
                                                                             ``TEST FAILED``
=================== ====================================== ================= ======================================

A copy in which ``wf_opf_walk`` gives every fully connected pass an OUT_W
of 2 fails ``fc_rows_stored`` and ``fc_2400_int8`` on the bound assertion
``a_rows_counted`` ("store of 1 rows released slot 3 with 0 rows
completed"), so the assertion catches the fault of review case C1.

Note that the memory model can only flag writes whose address it has
accepted. In the first three top-level faults the early load of
``0x3C00`` is issued at cycle 10523, before the store of that row sends its
address (its first beat is at cycle 10651), so only the output check
catches the stale data.

Continuous integration
----------------------

``make ci`` runs ``dv/ci.py``, which checks that every tool and Python
module it needs is present and then runs the steps below in turn. Each step
prints a line when it starts and one with its verdict, time and counts when
it ends, and its full output goes to ``$BUILD/ci/STEP.log``. The run ends
with the line ``N passed, N failed``. A step that prints its own closing
line adds its counts, and any other step counts as one check. A missing tool
or module, a step that exits with an error or counts no check, a step that
crashes or ends undecided and a step that hits its time-out are all counted
as failed, and so is a step that would start after the run has used 6,600 s
(``CI_BUDGET``), so the run always ends inside the two hours that CI allows.

=============== ======================== ======== ====================================
Step            Command                  Time-out Counts
=============== ======================== ======== ====================================
lint            ``make -j2 lint``        900 s    one check
elab            ``make elab``            900 s    one check
unit tests      ``make test-units``      1,800 s  one per unit testbench
top tests       ``make test-top-cov``    2,400 s  the runner's own counts
model self-test ``selftest.py``          900 s    the self-test's own counts
formal          ``make formal``          1,800 s  one per proof
coverage        ``make coverage-report`` 600 s    one check
mutants         ``make mutants``         3,600 s  one per live row, and one more when
                                                  fewer than 30 rows are live
=============== ======================== ======== ====================================

The unit and top-level tests run on the instrumented builds, and the
coverage step merges the files that those runs wrote, so CI builds each
testbench once. Each step's line gives its wall time and the processor
time of its commands.

When the unit tests pass, the mutant step runs with ``MUTANT_BASELINE=0``,
because its baseline would only repeat them.

``.ci/run`` is the entry point that CI calls in a fresh clone. It installs
``make``, ``python3``, ``python3-pip`` and ``ccache`` from Debian and NumPy,
onnx and onnxruntime from PyPI, keeps scratch files in ``/tmp`` so that it
runs with an empty home folder, and calls ``make ci`` with a build folder
outside the clone. Verilator 5.052, slang, Yosys, SymbiYosys, eqy and the
solvers are taken from the build machine, because Debian carries older
versions of them.

The figures below come from one run of ``.ci/run`` in a fresh clone with
an empty home folder, held to two cores with ``taskset -c 0,1`` while a
unit layout and ``make targets`` ran on the other cores of the machine. It
ended with 502 passed, 0 failed, in 23 min 30 s, of which the steps of
``make ci`` took 1,405 s with 2,445 s of processor time. You can repeat it
with the command below, best on an otherwise idle machine.

.. code-block:: sh

   taskset -c 0,1 make ci BUILD=<folder>

======================== ========== ==============
Step                     Wall (s)   Processor (s)
======================== ========== ==============
lint                     35         48
elab                     35         36
unit tests               239        352
top tests                221        377
model self-test          5          6
formal                   139        257
coverage                 1          1
mutants                  400        775
radar lint and elab      2          3
radar unit tests         12         12
radar top tests          59         89
radar model self-test    2          2
radar formal             87         169
radar coverage           3          3
radar mutants            165        315
======================== ========== ==============

The NPU's steps took 1,075 s and the radar chain's 330 s. The run meets
the aim of half an hour on two cores, and the limit of 6,600 s keeps it
inside the two hours that CI allows.
