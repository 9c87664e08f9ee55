Wilberforce-NPU interface specification
=======================================

Wilberforce-NPU computes CNN layers on INT8 or INT16 operands with INT32
accumulation. You describe each layer with a 64-byte descriptor in SoC memory,
push a job (the address of the first descriptor and a layer count) through the
APB registers, and the block reads its inputs and weights, computes the layer,
writes the output map and a status record into the descriptor, and raises an
interrupt when the job is done. Everything you can observe at the ports is
specified here.

Ports
-----

The block has one clock and one active-low asynchronous reset.

=========== ===== ====== ==========================================================
Port        Dir   Width  Description
=========== ===== ====== ==========================================================
clk         in    1      80 MHz clock
rst_n       in    1      asynchronous reset, active low, synchronized inside
psel        in    1      APB4 select
penable     in    1      APB4 enable
pwrite      in    1      APB4 write
paddr       in    12     APB4 byte address
pwdata      in    32     APB4 write data
pstrb       in    4      APB4 write strobes
pprot       in    3      APB4 protection (ignored)
prdata      out   32     APB4 read data
pready      out   1      APB4 ready
pslverr     out   1      APB4 error
aw*         out          AXI4 write address: awid (4), awaddr (32), awlen (8),
                         awsize (3), awburst (2), awlock, awcache (4), awprot (3),
                         awvalid; awready in
w*          out          AXI4 write data: wdata (64), wstrb (8), wlast, wvalid;
                         wready in
b*          in           AXI4 write response: bid (4), bresp (2), bvalid; bready out
ar*         out          AXI4 read address, as aw*
r*          in           AXI4 read data: rid (4), rdata (64), rresp (2), rlast,
                         rvalid; rready out
irq         out   1      level interrupt
=========== ===== ====== ==========================================================

AXI4 master
~~~~~~~~~~~

Every burst is INCR with 8-byte beats (``AxSIZE = 3``), 1 to 16 beats long,
and never crosses a 4 KiB boundary. Every write beat has ``WSTRB = 8'hFF``.
``ARID`` and ``AWID`` are 0, ``AxLOCK`` is 0, ``AxCACHE`` is ``4'b0010`` and
``AxPROT`` is 0. The block keeps up to 8 read bursts (and at most 64 beats)
and up to 8 write bursts outstanding. ``RREADY`` and ``BREADY`` are high
whenever the ports are out of reset. A write address is issued only when the
whole burst's data is ready, so ``WVALID`` follows ``AWVALID`` closely.
Responses are expected in order (one ID). Any response other than OKAY is an
error of the layer that owns the burst.

APB4 slave
~~~~~~~~~~

Accesses complete with zero wait states. An access to an address that is not
in the register map completes with ``PSLVERR`` high, and a write to it has no
effect. A write to a read-only register or field has no effect and completes
without ``PSLVERR``. Writes honour ``PSTRB`` byte by byte. While the
synchronized reset is asserted ``PREADY`` is low, so an access presented
during or in the first cycles after reset is held and completes once the
internal reset releases.

Reset
~~~~~

``rst_n`` resets the whole block, which has one clock domain. Assertion
takes effect at once. Release is synchronized by two flops, and the port
ready flags are registered behind them, so the ports leave reset on the
third rising edge of ``clk`` after ``rst_n`` rises. While
in reset ``PREADY``, ``ARVALID``, ``AWVALID``, ``WVALID``, ``RREADY``,
``BREADY`` and ``irq`` are low. A reset in the middle of a layer abandons all
work and every outstanding AXI transaction, so the SoC must reset the
interconnect port together with the block. Registers return to their reset
values and scratchpad contents are undefined.

Registers
---------

====== =========== ====== ========================================================
Offset Name        Access Description
====== =========== ====== ========================================================
0x000  ID                 RO, ``0x5746_4E50``
0x004  VERSION            RO, ``0x0001_0000``
0x008  CTRL               control
0x00C  STATUS             RO, state
0x010  IRQ_STATUS         W1C, interrupt status
0x014  IRQ_ENABLE         RW, interrupt enables, reset 0
0x018  JOB_ADDR           RW, address of the next job's first descriptor
0x01C  JOB_PUSH           WO, pushes a job
0x020  ERR_INFO           RO, last error
0x024  JOBS_DONE          RO, jobs completed modulo 2^32, reset 0
0x030  CONST_TERMS        RO, worst-case term counts
0x034  CONST_SIZE         RO, sizes
0x038  CONST_ARRAY        RO, array geometry
====== =========== ====== ========================================================

Reads of write-only fields return 0. Every other offset is unmapped.

============= ====== ======= ====== ====================================================
Register      Bits   Field   Reset  Description
============= ====== ======= ====== ====================================================
CTRL          0      ENABLE  0      queued jobs start only while set
CTRL          1      ABORT   0      write 1 to abort; reads 0
CTRL          8      PWR_EN  1      allows clock gating and bank sleep
STATUS        0      BUSY    0      a job is running or queued, or a status
                                    record waits to be written or for its
                                    response
STATUS        1      DRAIN   0      an abort or error drain is under way
STATUS        2      BLOCK   0      job pushes are refused (drain, or ERROR or
                                    ABORT_DONE set in IRQ_STATUS)
STATUS        6:4    QLEVEL  0      jobs queued and not started (0 to 4)
IRQ_STATUS    0      JOB     0      a job completed
IRQ_STATUS    1      ERROR   0      a layer failed and the error drain finished
IRQ_STATUS    2      ABORT   0      an abort finished
IRQ_STATUS    3      PUSH    0      a job push was refused
JOB_ADDR      31:6   ADDR    0      descriptor address; bits 5:0 read as 0
JOB_PUSH      7:0    COUNT   -      layer count; the write pushes (JOB_ADDR, COUNT)
                                    when ``PSTRB[0]`` is set
ERR_INFO      7:0    CODE    0      error code
ERR_INFO      15:8   LAYER   0      index of the failing layer within its job
ERR_INFO      31:24  JOB     0      job number of the failing job
CONST_TERMS   3:0    INT8    4      worst-case terms of an INT8 operand
CONST_TERMS   11:8   INT16   8      worst-case terms of an INT16 operand
CONST_SIZE    15:0   LANES   1024   lanes
CONST_SIZE    23:16  ACT     48     activation scratchpad, KiB
CONST_SIZE    31:24  WGT     32     weight scratchpad, KiB
CONST_ARRAY   3:0    ROWS    8      PE rows
CONST_ARRAY   7:4    COLS    8      PE columns
CONST_ARRAY   12:8   LANES   16     lanes per PE
CONST_ARRAY   19:16  ABANKS  8      activation banks
CONST_ARRAY   23:20  WBANKS  4      weight banks
CONST_ARRAY   27:24  ASLOTS  4      activation slots
CONST_ARRAY   31:28  WSLOTS  2      weight slots
============= ====== ======= ====== ====================================================

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. Writing 1
to an IRQ_STATUS bit clears it, and an event in the same cycle as the write
leaves the bit set. A C header with these definitions is in
``sw/wf_npu_regs.h``.

Jobs
----

A job is a descriptor address (64-byte aligned) and a layer count of 1 to 255.
Layer ``i`` of the job is described at ``address + 64 i``. Write JOB_ADDR,
then write the count to JOB_PUSH. Jobs are numbered from 0 in the order they
are accepted, modulo 256.

The job queue holds 4 jobs that have not started. A push is refused, and
IRQ_STATUS.PUSH is set, when the queue is full, when the count is 0, while an
abort or error drain is under way, or while IRQ_STATUS.ERROR or
IRQ_STATUS.ABORT is set. The last rule keeps a job that depends on the
output of a discarded job from running before software has seen the error.
A refused push leaves the queue unchanged.

Jobs start in order while CTRL.ENABLE is set. The block works on at most
two layers at a time, which may belong to two jobs. Counting across jobs
from the last reset, error drain or abort, the descriptor of a layer is read
only while fewer than 8 earlier layers still wait for the OKAY response of
their status record. This holds back descriptor reads only when write
responses take longer than several layers' work. A job completes, and
IRQ_STATUS.JOB is set and JOBS_DONE increments, when the status record of its
last layer has an OKAY response and no error is recorded for that layer or
any earlier layer. Status records are written in layer order and their
responses return in order, so every status record of the job then has its
OKAY response. Jobs complete in order.

Layer descriptor
----------------

A descriptor is 64 bytes, 64-byte aligned. The block reads bytes 0 to 31 and
writes the status record into bytes 32 to 63 when the layer completes.
Words are 32-bit little-endian.

====== ====== ===== ========= ======================================================
Offset Word   Bits  Field     Description
====== ====== ===== ========= ======================================================
0x00   LCFG   1:0   OP        0 convolution, 1 depthwise, 2 fully connected
0x00   LCFG   4     ACT16     input activations are INT16 (else INT8)
0x00   LCFG   5     WGT16     weights are INT16 (else INT8)
0x00   LCFG   6     OUT16     output is INT16 (else INT8)
0x00   LCFG   7     RELU      apply ReLU
0x00   LCFG   8     POOL      apply 2 by 2 max-pool with stride 2
0x00   LCFG   9     STRIDE2   stride 2 (else 1)
0x00   LCFG   10    CASIN     input is the previous layer's output in the scratchpad
0x00   LCFG   11    CASOUT    output stays in the scratchpad for the next layer
0x00   LCFG   14:12 KH        kernel height, 1 to 7
0x00   LCFG   18:16 KW        kernel width, 1 to 7
0x00   LCFG   21:20 PADT      top padding, 0 to 3
0x00   LCFG   23:22 PADB      bottom padding
0x00   LCFG   25:24 PADL      left padding
0x00   LCFG   27:26 PADR      right padding
0x04   LSHAPE 9:0   IN_W      input width, 1 to 1023
0x04   LSHAPE 25:16 IN_H      input height, 1 to 1023
0x08   LCHAN  13:0  IN_C      input channels (fully connected: input length)
0x08   LCHAN  29:16 OUT_C     output channels (fully connected: output length)
0x0C   LTILE  7:0   T         output rows per row tile, even, at least 2
0x0C   LTILE  15:8  TG        filter groups of 8 per weight tile, at least 1
0x0C   LTILE  17:16 IN_A      input slot
0x0C   LTILE  19:18 IN_B      second input slot
0x0C   LTILE  20    IN_DBL    alternate row tiles between IN_A and IN_B
0x0C   LTILE  25:24 OUT_A     output slot
0x0C   LTILE  27:26 OUT_B     second output slot
0x0C   LTILE  28    OUT_DBL   alternate row tiles between OUT_A and OUT_B
0x10          31:0  IN_ADDR   input map address (multiple of 8)
0x14          31:0  W_ADDR    weight address (multiple of 8)
0x18          31:0  OUT_ADDR  output map address (multiple of 8)
0x1C   LPITCH 11:0  IN_PITCH  input row pitch in 8-byte words
0x1C   LPITCH 23:12 OUT_PITCH output row pitch in 8-byte words
0x1C   LPITCH 31:24 OUT_PIX   output pixel pitch in 8-byte words
====== ====== ===== ========= ======================================================

Bits not listed are ignored. Fully connected layers ignore T, TG, IN_B,
IN_DBL, OUT_B and OUT_DBL.

Derived sizes
~~~~~~~~~~~~~

In the formulas, ``s`` is the stride, ``s2 = s - 1``, and ``ceil`` rounds up.

============ ==========================================================================
Value        Definition
============ ==========================================================================
OUT_W        ``((IN_W + PADL + PADR - KW) >> s2) + 1``; fully connected: 1
OUT_H        ``((IN_H + PADT + PADB - KH) >> s2) + 1``; fully connected: 1
ST_W, ST_H   stored map size: ``OUT_W >> 1`` and ``OUT_H >> 1`` with POOL, else OUT_W, OUT_H
IN_WPP       input words per pixel: ``ceil(IN_C / 8)``, or ``ceil(IN_C / 4)`` with ACT16
OUT_WPP      output words per pixel: ``ceil(OUT_C / 8)``, or ``ceil(OUT_C / 4)`` with OUT16
NGROUPS      filter groups: ``ceil(OUT_C / 8)``
CPK          chunks per kernel position: ``ceil(IN_C / 16)``; depthwise: 1
NCHUNK       chunks per pass: ``CPK x KH x KW``
GROUP_WORDS  weight words per group: ``8 + NCHUNK x 16`` (INT8 weights) or
             ``8 + NCHUNK x 32`` (INT16); depthwise ``8 + KH x KW`` or ``8 + 2 KH KW``
NG(W, t)     bank cells per row and word: ``ceil(W / (8 << t)) << t``
IN_RW        input words per bank per row: ``IN_WPP x NG(IN_W, s2)``
OUT_RW       output words per bank per row: ``OUT_WPP x NG(ST_W, t)``, where t is the
             next layer's ``s2`` with CASOUT and 0 otherwise
============ ==========================================================================

Descriptor check
~~~~~~~~~~~~~~~~

Each descriptor is checked before any of its transfers starts. When several
rules fail, the lowest code is reported.

====== ============ ===========================================================
Code   Name         The layer is rejected when
====== ============ ===========================================================
0x10   BAD_OP       OP is 3, or a fully connected layer has POOL or CASIN
0x11   BAD_KERNEL   KH or KW is 0, or a fully connected layer has a kernel other
                    than 1 by 1, any padding, or STRIDE2
0x12   BAD_SHAPE    IN_W, IN_H, IN_C or OUT_C is 0; the padded input is smaller
                    than the kernel; depthwise with IN_C different from OUT_C;
                    fully connected with IN_W or IN_H other than 1; ST_W or ST_H
                    is 0; OUT_W or OUT_H above 1023; GROUP_WORDS above
                    16383; IN_PITCH below ``IN_W x IN_WPP`` without CASIN;
                    OUT_PIX below OUT_WPP or OUT_PITCH below ``ST_W x OUT_PIX``
                    without CASOUT
0x13   BAD_TILE     convolution or depthwise with T zero or odd or TG zero;
                    ``min(IN_H, (T - 1) s + KH) x IN_RW`` above 192 (with CASIN,
                    ``IN_H x IN_RW``); stored rows per tile (``T / 2`` with
                    POOL, else T; with CASOUT, ST_H) times OUT_RW above 192;
                    fully connected with more than ``8 x floor(192 / wpc)``
                    input chunks (``wpc`` = 2, or 4 with ACT16) or OUT_WPP above
                    192
0x14   SLOT_CLASH   the slots in use (IN_A, IN_B with IN_DBL, OUT_A, OUT_B with
                    OUT_DBL) are not distinct
0x15   OVERLAP      with neither CASIN nor CASOUT, the input bytes
                    ``[IN_ADDR, IN_ADDR + 8 IN_H IN_PITCH)`` overlap the output
                    bytes ``[OUT_ADDR, OUT_ADDR + 8 ST_H OUT_PITCH)``
0x16   CASCADE      CASIN on the first layer of a job, or with IN_DBL, or with
                    more than one row tile (T below OUT_H); the previous layer
                    lacks CASOUT or differs in output precision, ST_W, ST_H,
                    OUT_C or output slot from this layer's ACT16, IN_W, IN_H,
                    IN_C and IN_A; CASOUT on the last layer of a job or with
                    OUT_DBL; or the next layer lacks CASIN (reported on the
                    next layer)
0x17   ALIGN        IN_ADDR, W_ADDR or OUT_ADDR is not a multiple of 8
0x18   WGT_FIT      convolution or depthwise with
                    ``min(TG, NGROUPS) x GROUP_WORDS`` above 2048
====== ============ ===========================================================

Status record
~~~~~~~~~~~~~

When a layer completes (its last store has its response, or with CASOUT its
last output is in the scratchpad) the block builds 32 bytes for descriptor
offset 0x20 and places them in a status queue of two records. The layer's
resources are freed at that moment, so a status write never holds up the
compute of a later layer. Only a full queue delays the completion of the
next layer. A layer that fails gets no status record.

Status records and output stores share the AXI write channel in this order:

* A status record is one burst of 4 beats at the descriptor address plus
  0x20.
* The record of a layer is addressed after the write response of every
  store burst of that layer.
* Records are addressed in layer order.
* A record goes ahead of every store burst whose data has not yet been read
  from the scratchpad. Store bursts that are already queued for their address
  go first, so at most 24 store bursts of later layers are addressed between
  the last store response of a layer and the address of its status record.

A store that waits for its output slot never holds up a status record.

====== ========== ==============================================================
Offset Field      Description
====== ========== ==============================================================
0x20   CODE       0 (the layer completed)
0x24   TOTAL      cycles from the layer's start to its completion
0x28   STEPPING   cycles in which the array ran a step of this layer
0x2C   DMA_WAIT   cycles in which this layer's next step waited for input data,
                  weights, or an output slot still being stored
0x30   POST_WAIT  cycles in which this layer's next pass waited for the
                  post-processor
0x34   STEPS      steps of this layer
0x38   PAIRS_LO   term pairs, bits 31:0
0x3C   PAIRS_HI   term pairs, bits 63:32
====== ========== ==============================================================

A layer starts when its job leaves the queue (the job's first layer) or when
the previous layer of the job completes. A layer can compute while its
predecessor is still storing, so its TOTAL can be smaller than its STEPPING.
Term pairs of a step are the sum
over the 16 lane positions of (the sum of the 8 columns' activation term
counts) times (the sum of the 8 rows' weight term counts), which is exactly
the number of lane products that carry a nonzero term pair.

Memory layouts
--------------

Feature maps
~~~~~~~~~~~~

A map is stored row by row and pixel by pixel. The channels of a pixel are
packed into 64-bit words, 8 INT8 or 4 INT16 channels per word, channel 0 in
the least significant byte (or halfword), and padded with zeros to a whole
word. Pixel ``(y, x)`` of an input map starts at
``IN_ADDR + 8 (y IN_PITCH + x IN_WPP)``, and of an output map at
``OUT_ADDR + 8 (y OUT_PITCH + x OUT_PIX)``. The block writes exactly the
OUT_WPP words of every stored pixel and nothing between pixels or rows (an
INT16 output group of 8 channels takes two words, and a last group with 4 or
fewer channels takes one), so a
pitch larger than the data leaves the gap untouched. With OUT_PIX larger than
OUT_WPP you can let several layers write disjoint channel ranges of one map,
and with pitches larger than the width you can split a wide map into column
strips, one descriptor each.

A fully connected input is a vector of IN_C values, packed like the channels
of one pixel.

Weights
~~~~~~~

Weights are stored in groups of 8 filters (output channels). Group ``g``
starts at ``W_ADDR + 8 g GROUP_WORDS`` and holds:

1. 8 parameter words, one per filter ``f = 8 g + r``: bits 31:0 the INT32
   bias, bits 63:32 the FP32 requantization scale. Parameter words of filters
   at or beyond OUT_C are ignored.
2. For convolution and fully connected layers, one block per chunk, in the
   order kernel row, then kernel column, then channel group of 16 input
   channels (innermost). A chunk block holds 8 filters by 16 values, filter
   after filter, packed like a pixel's channels (2 words per filter for INT8,
   4 for INT16). Values of input channels at or beyond IN_C and of filters at
   or beyond OUT_C must be zero.
3. For depthwise layers, one entry per kernel position (row-major), holding
   the 8 channels' weights packed like a pixel (1 word for INT8, 2 for INT16).

A fully connected layer is laid out as a convolution with a 1 by 1 kernel.

Arithmetic
----------

Terms
~~~~~

Every operand is recoded into its non-adjacent form: signed digits at bit
positions 0 to 15 with no two adjacent digits nonzero. Each nonzero digit is a
term (a sign and a 4-bit exponent). An INT8 operand has at most 4 terms
(for example 85), an INT16 operand at most 8 (for example 0x5555), and
-128 and -32768 have one term each. Zero has no terms.

Steps and passes
~~~~~~~~~~~~~~~~

A pass computes 8 output channels by 16 output pixels: rows ``y`` and
``y + 1`` (y even) of 8 columns ``x0`` to ``x0 + 7`` (``x0`` a multiple of
8). For each chunk the pass runs one step for row ``y`` and, if row ``y + 1``
is inside the row tile, one step for row ``y + 1`` with the same weights.
A step gives each PE column the 16 activations of its pixel for the chunk and
each PE row the 16 weights of its filter. In a depthwise step of filter group
``g``, PE row ``r`` holds the weight of channel ``8 g + r`` in one lane
position, every column holds that channel's activation in the same position,
and no other lane position holds a weight. Passes are ordered by filter group,
then row pair, then column block, within each weight tile of each row tile.

For lane position ``l``, let ``A_l`` be the largest activation term count over
the 8 columns and ``W_l`` the largest weight term count over the 8 rows. A
step lasts

``L = max(Lmin, max over l of A_l x W_l)``

cycles, where

* ``a_r`` = ``min(wpc, IN_WPP)`` (``wpc`` = 2, or 4 with ACT16) for convolution
  and fully connected layers, and 1 (2 with ACT16) for depthwise layers,
* ``w_r`` = ``ceil((w + p) / 4)``, with ``w`` = 16 (32 with WGT16) for
  convolution and fully connected layers and 1 (2 with WGT16) for depthwise,
  and ``p`` = 8 on the last chunk of a pass and 0 otherwise,
* ``n`` = 2 for a chunk with two steps and 1 otherwise,
* ``Lmin = max(4, 2 a_r, ceil(2 w_r / n))``.

For example an INT8 convolution chunk with two steps has ``Lmin = 4``, and 6
on the last chunk of a pass. A fully connected layer runs one step per chunk
on column 0 only.

Accumulation and requantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Products are accumulated in INT32 modulo 2^32, so accumulation wraps. For
each output the post-processor computes, with zero points of 0:

1. ``s = acc + bias`` modulo 2^32, as INT32,
2. ``f = float32(s)``, rounded to nearest even,
3. ``p = f x scale`` in FP32, rounded to nearest even,
4. ``q = p`` rounded to an integer, ties to even,
5. ``q`` saturated to -128..127 (INT8) or -32768..32767 (INT16),
6. ``max(q, 0)`` with RELU,
7. the 2 by 2 maximum with POOL.

This is onnxruntime's QLinearConv arithmetic with per-channel scales
``scale = x_scale x w_scale / y_scale`` computed in FP32. A scale with a
zero exponent field (zero or subnormal) gives 0. Infinite and NaN scales give
unspecified results.

Max-pool has stride 2 and floor mode: the pooled output ``(y, x)`` is the
maximum of the outputs ``(2y + i, 2x + j)`` for i, j in 0, 1, and an odd last
row or column of the convolution output produces no pooled output.

Tiles, slots and ordering
-------------------------

The activation scratchpad has 4 slots of 12 KiB and the weight scratchpad 2
slots of 16 KiB. A convolution or depthwise layer runs as row tiles of T
output rows (the last one may be shorter) times weight tiles of TG filter
groups. For each row tile the block loads the input rows that the tile needs
into the tile's input slot, computes every weight tile into the output slot,
and stores the tile. With IN_DBL and OUT_DBL consecutive row tiles alternate
between the two slots, so loads and stores overlap computation. Weight tiles
alternate between the two weight slots, and the next layer's first weight
tile is loaded while the current layer runs. When a layer has one weight
tile its weights are loaded once.

A row tile whose input rows all lie in the padding loads nothing. The
commands of a layer are issued in this order: for each row tile the input
load, then for each weight tile its weight load and its computation, then
the store of the row tile. In the first row tile the first weight tile's
load goes ahead of the input load, so that the first step waits only for
its input row. Each engine executes its own commands in that order.

An input load fills its slot row by row, and computation does not wait for
the whole tile. A row has landed when every word of it has been written to
its bank. Each activation slot counts its landed rows, and the count is
cleared when the slot is released. A step that reads input row ``r`` of its
slot (counted from the first row of the load) may start once ``r + 1`` rows
have landed, so the first step of a layer waits only for its first input
row and each later step for the row it reads. The last step that reads the
slot, which releases it, waits for the whole load. Steps of a fully
connected layer and of a CASIN layer wait for the whole slot.

Output rows are stored as they complete, so that the next layer's first
input rows reach memory before the row tile ends. A row pair of a row tile
is complete when the pass of the last filter group of the last weight tile
at the last column block of that pair has every word written to the
scratchpad. A completed pair gives two stored rows, or one when the tile
ends on a single row. With POOL it gives one pooled row, and a single last
row gives none (floor mode). Each activation slot counts its completed
rows, and the count is cleared when the slot is released. The store command
of a row tile is issued right after the tile's last computation and reads
stored row ``r`` of its slot once more than ``r`` rows have completed or the
slot is full. The last row of the tile waits for the full slot, so the
store's last write response, which can complete the layer, never comes
before the tile's last pass (with POOL and an odd tile height that pass
stores nothing). Every row ends a burst, so a store waits only between
bursts. The store releases the slot when its last read has returned and the
slot is full. The store fence keeps one entry per row tile store command,
and layers with CASOUT keep their output in the slot as before.

The next layer's commands, in the same job or in the next queued job, are
issued once its descriptor has passed the check and the current layer's
commands have all been issued, which happens while the current layer still
computes its last row tile. Its first input load therefore waits only for
its own slot (IN_A) to be released by earlier users and for its store fence.
To overlap that load with the current layer's compute, give consecutive
layers different input slots, for example slots 0 and 1 for one layer and
2 and 3 for the next.

A fully connected layer loads its input vector into IN_A, issues its
computation, then streams its weights through both weight slots in 16 KiB
segments (segment ``k`` holds weight words ``2048 k`` to ``2048 k + 2047``
and goes to the slot after the one of segment ``k - 1``), and stores OUT_WPP
words.

A fully connected layer stores like every other layer. Its output is one
row of one pixel (OUT_W and OUT_H are 1), the pass of its last filter group
completes that row, and because the row is also the last row of its tile,
the store reads it once the output slot is full.

With CASOUT a layer keeps its whole output map in OUT_A, and the next layer
(which must have CASIN, IN_A equal to that slot, and one row tile) reads it
from there. Neither the map nor its SoC address is written or read.

An input load never reads SoC memory that an earlier store of the block has
not yet written: a load waits for the write responses of every earlier
store whose byte range overlaps its own. Loads of a layer that do not overlap
any earlier store may run while earlier layers are still storing. Stores
never wait for loads. Within one layer input and output ranges cannot
overlap (rule OVERLAP). The block compares each load with the last 8 row
tile stores when it issues the load, so a load never waits for a later
store. A load that may overlap an older store waits for every store issued
before it, so a layer that reads the output of a layer with more than 8
row tiles starts its first load only after that whole output is written.

Where requests meet
-------------------

========================================================= ==============================
Case                                                      Outcome
========================================================= ==============================
Two layers name the same slot                             the second layer's use waits
                                                          until the first layer has
                                                          released the slot
A load and an earlier store overlap in SoC memory         the load waits for the store's
                                                          response
Two stores of the block to one address                    order of the writes as issued;
                                                          the later store's data remains
A push to a full queue                                    refused, IRQ_STATUS.PUSH set,
                                                          queue kept
A push during a drain, or while ERROR or ABORT is pending refused, IRQ_STATUS.PUSH set
JOB_PUSH write and a job start in the same cycle          the job that starts is the
                                                          oldest; the push is judged
                                                          against the queue after the
                                                          start
W1C and a new event on one bit                            the bit stays set
ABORT while idle                                          IRQ_STATUS.ABORT is set within
                                                          8 cycles
ABORT during an error drain                               the drain completes as an
                                                          abort (ABORT set, ERROR not
                                                          set). If the error is reported
                                                          within 3 cycles after the
                                                          access phase of the abort,
                                                          ERROR stays set and the abort
                                                          follows (ABORT set).
APB access during reset                                   held with PREADY low until the
                                                          reset releases
Another SoC master writes a map the block is reading      the block reads whatever is in
                                                          memory when its burst is
                                                          served; no ordering is implied
========================================================= ==============================

Errors, abort and interrupts
----------------------------

An error belongs to the layer whose descriptor or transfer caused it: a
descriptor that fails its check, or a read or write response other than OKAY
on one of its transfers. Layers before the failing one finish normally,
including their stores and status records, and their jobs complete. Nothing
more is issued for the failing layer or any later layer. After the cycle in
which an error response arrives, no burst of its layer or of a later layer
is addressed. Their bursts that still wait in the block are dropped with
their data, and only a burst whose address was presented before the
response completes. If an earlier layer then fails as well, its error
replaces the recorded one. A job that has a failed layer never completes.

Once every earlier layer has finished, the block retires every outstanding
burst (write bursts already addressed send all their beats), clears every
engine, token and counter, discards the queued jobs, writes ERR_INFO and
sets IRQ_STATUS.ERROR.

A status record is written for every layer before the failing one. A
record of the failing layer or of a later layer is written only if its
address was presented before the error response arrived, and is otherwise
discarded.

Records are addressed in layer order and only after every store response
of their layer, so the one error of an earlier layer that can arrive after
a later record has been addressed is an error response to the earlier
layer's own status record. After the error drain you then see the
following:

=============================== ==============================================
Item                            Value
=============================== ==============================================
record of the failing layer     whatever the memory kept of a write that got
                                an error response
record of the later layer       written in full with OKAY responses (CODE 0
                                and its counters, as for a completed layer)
                                if its address was presented before the error
                                response, and otherwise not written
JOBS_DONE                       not incremented for the failing job, for the
                                job of the later layer or for any later job
ERR_INFO                        CODE 0x02, and LAYER and JOB of the failing
                                layer
IRQ_STATUS                      ERROR set once the drain has finished, JOB
                                not set by either job
=============================== ==============================================

A record with CODE 0 therefore does not show that its job completed. Only
JOBS_DONE and IRQ_STATUS.JOB do.

Writing CTRL.ABORT stops issuing at once, retires every outstanding burst,
clears all engine state including layers in progress, discards the queued
jobs and sets IRQ_STATUS.ABORT. An abort leaves ERR_INFO unchanged, also
when it cuts an error drain. No status record is written for an aborted
layer, and records still queued at the abort are discarded, so a layer that
completed just before the abort can lack its record. Job pushes are refused from the error or abort until software clears
IRQ_STATUS.ERROR and IRQ_STATUS.ABORT.

Error codes 0x10 to 0x18 are listed under the descriptor check. Code 0x01 is
a read response error and 0x02 a write response error.

Performance model
-----------------

The reference model predicts each layer's TOTAL, STEPPING, DMA_WAIT and
POST_WAIT cycles from the actual operands. Steps last L cycles as above and
run back to back. The post-processor handles one pixel of 8 channels per
cycle at either output precision, because the two words of an INT16 pixel go
to two banks in the same cycle. A pass therefore needs as many cycles as it
has valid convolution outputs (before pooling). The array holds the last
step of a pass until the post-processor has taken every earlier pass, and a
held last step starts ``held_start`` cycles after the acknowledge. The
post-processor takes the first pixel of a pass in the first cycle its drain
is valid, except in the cycle right after an acknowledge. DMA traffic is
modelled as bursts of up to 16 beats with at most 8 read and 8 write bursts
outstanding, 40 cycles of memory latency, and the ready rate of the memory.
A stored layer keeps the write channel ahead only if each row tile computes
for at least as long as its output words take on the AXI bus, ``ST_W x
OUT_WPP x T_stored / r`` cycles at a ready rate of ``r`` words per cycle,
and otherwise DMA_WAIT grows by the difference.

The latencies below are counted from the register stages of the design. A
latency of N cycles from event A to event B means that B is visible at the
ports, or in the named unit, N cycles after the cycle of A, so one register
between them gives one cycle. Each holds when no other access holds the bank
or channel involved and, for a descriptor read, when the limit of layers in
flight under Jobs does not hold the read back. A row that gives a rule
instead of a number depends on data.

================ ======================== ========================= ====== ==========================================
Name             From                     To                        Cycles Stages
================ ======================== ========================= ====== ==========================================
cmd_start        APB access phase of the  the job's first layer     2      push register, job queue pointer
                 JOB_PUSH write           starts (block idle)
desc_fetch       layer start              its descriptor read       6      fetch request, read command queue,
                                          address (ARVALID)                address generator latch, token wait,
                                                                           burst size, address register
desc_check       R handshake of a         layer taken by the        11     read buffer, descriptor register, fetch
                 descriptor's last beat   sequencer                        state, seven check stages, hand-over
                 (CASOUT: of the next                                      register
                 layer's descriptor)
desc_ahead       layer taken by the       ARVALID of the next       6      as ``desc_fetch``
                 sequencer                descriptor of the same
                                          job
desc_pair        R handshake of a CASOUT  ARVALID of the next       8      read buffer, descriptor register, then as
                 layer's last descriptor  layer's descriptor               ``desc_fetch``
                 beat
job_leave        last layer of a job      next queued job leaves    1      fetch idle state
                 taken by the sequencer   the queue and its first
                                          layer starts
load_start       layer taken by the       ARVALID of its first      13     eight sequencer states, then as
                 sequencer                weight load                      ``ar_next``
fc_load_start    fully connected layer    ARVALID of its input      14     nine sequencer states, then as ``ar_next``
                 taken by the sequencer   vector load
seq_free         previous layer's last    next layer taken by the   2      row tile step, idle state
                 command accepted         sequencer
store_issue      compute command of a row its store command         3      three sequencer states
                 tile's last weight tile  accepted
                 accepted
cmd_accept       operand fetch generates  compute command ``k``     1      command queue pointer (the queue holds the
                 the last step of compute accepted                         command being walked and one more)
                 command ``k - 2``
walk_ahead       start of step ``i - 8``  operand fetch generates   1      step queue pointer (four steps queue ahead
                                          step ``i``                       of the operand reads)
ar_spacing       AR handshake of a burst  ARVALID of the next burst 3      burst size, address register (same
                                          of the same command              command)
ar_next          AR handshake of a        ARVALID of the next       5      generator idle, latch, token wait,
                 command's last burst     command's first burst            burst size, address register (15
                                                                           for an input load, whose row size
                                                                           takes a 10-step multiply)
read_free        R handshake of a read    ARVALID of a burst that   3      buffer head, reservation count, address
                 beat                     waits for that beat's            register
                                          buffer entry
row_land         R handshake of the last  first operand read        6      read route, bank write, landed-row
                 beat of input row ``r``  request of a step that                count, operand read register
                                          reads row ``r``
read_step        last operand read        first cycle of that step  9      bank read and return (three stages), set
                 request of a step,       when the term encoder is         register, term encoder stage 1, three
                 activation or weight     idle                             schedule stages, start register
read_planes      first operand read       last one of the same step rule   one request per input plane, issued on
                 request of a step                                         every second cycle, so ``2 (p - 1)``
                                                                           for ``p`` planes
drain            last cycle of a pass     drain valid to the        5      four array stages, drain register
                                          post-processor
post_ack         last pixel of a pass in  acknowledge to the array  1      acknowledge register
                 the post-processor
held_start       acknowledge to the array first cycle of a held     2      start decision register (the term
                                          last step                        encoder decides one cycle ahead), step
                                                                           counter
post_fill        acknowledge of a row     output slot full (slot    18     13 control stages, write stage, bank
                 tile's last pass         token set)                       queue, write done, done count, fill
                                                                           pulse, slot token
post_bank        one operand read of the  post_fill grows by one    rule   operand reads take the bank first
                 bank of the last word    cycle
                 in the cycle it is due
store_lead       output slot full         the store's first         2      store sequencer state, read request
                                          scratchpad read request          register
cascade_done     CASOUT slot full         layer completion          0      completion is taken in the cycle the
                                                                           token is set
cascade_lead     CASOUT slot full         consumer's first operand  1 or 2 operand read register, one more cycle
                                          read request                     when the slot fills in the off cycle
                                                                           of the operand fetch
release_read     releasing step's last    that step's first cycle   9      as ``read_step``, at least
                 operand read request
release_lead     start of step ``i - 4``, last operand read request rule   next issue cycle (1 or 2, as reads issue
                 or last operand read     of step ``i``                    on every second cycle), then ``2 (p - 1)``
                 request of step                                           for ``p`` planes
                 ``i - 1`` if later
release_address  releasing step's last    first read address of a   7      slot token, read engine, address
                 operand read request     load waiting for the slot        register
wgt_land         R handshake of the last  first weight read request 7      as ``row_land``, then the next issue
                 beat of a weight load    of a chunk that waits            cycle
                                          for the load
wgt_windows      first weight read        last one of the same      rule   one window of four words on every
                 request of a chunk       chunk                            second cycle, so ``2 (n - 1)`` for
                                                                           ``n = ceil(words / 4)`` windows
wgt_address      last weight read request first read address of a   7      as ``release_address``
                 of the last chunk that   weight load waiting for
                 reads a weight slot      the slot
fence_release    B handshake of the last  ARVALID of a load that    4      store count register, token wait,
                 store a fence waits for  waits for the fence              burst size, address register
post_slot        releasing step's last    first pixel of a pass     5      three read stages, release register, slot
                 operand read request     that waits for that              token
                                          output slot
store_release    last scratchpad read     first pixel of a pass     7      request register, bank read and return
                 request of a store       that waits for that              (four stages), release register, slot
                                          output slot                      token
entry_free       completion of layer      layer ``n`` taken by the  4 or 2 response register and end check (after a B
                 ``n - 2``                sequencer                        handshake only), record queued, entry
                                                                           freed
status_address   B handshake of a layer's status record AWVALID     11     response register, end check, record
                 last store                                                queue, record register, take, four
                                                                           record words, buffer count, address
                                                                           register, when no store burst waits
                                                                           for its address
cascade_status   CASOUT slot full         status record AWVALID     9      as ``status_address`` after its first
                                                                           two stages
irq_job          B handshake of the       IRQ_STATUS.JOB and        3      response tracker, job done, register
                 status record of the     JOBS_DONE
                 job's last layer
================ ======================== ========================= ====== ==========================================

A step that reads a row landed from the bus therefore starts ``row_land +
read_planes + read_step`` cycles after the row's last beat (15 for a step of
one plane), and the first step of a CASIN consumer starts ``cascade_lead +
read_planes + read_step`` cycles after its input slot is full. A CASOUT
layer completes in the cycle its slot is full, so its consumer's TOTAL
starts before that first step. The stores of a row tile are held by the store command ahead
of them and by the write buffer, so ``store_lead`` applies when the store
command already waits for its slot. A store is delayed further while a status
record waits to be written, which takes the record at the next burst
boundary.

A layer's descriptor is checked while the sequencer still issues the
commands of the layer ahead of it. The layer is taken by the sequencer once
it is checked (``desc_check`` after its descriptor's last beat), the
sequencer is idle (``seq_free``) and its entry is free (``entry_free``),
whichever comes last. The sequencer is idle once it has issued the last
command of the layer ahead, which is the store command of its last row tile
(``store_issue`` after the last compute command) or, with CASOUT, its last
compute command. The command queue of the operand fetch holds two commands,
so compute command ``k`` is accepted only once the operand fetch has
generated the last step of command ``k - 2`` (``cmd_accept``). That step
``j`` is generated one cycle after step ``j - 8`` starts (``walk_ahead``),
so the next layer is taken while the layer ahead still has its last two
compute commands to run. The next descriptor is read ``desc_ahead`` after
the hand-over (the cycle in which the sequencer takes the layer), and the layer's first load address follows the hand-over by
``load_start`` (``fc_load_start`` for a fully connected layer). When nothing
waits, the next descriptor is therefore read 17 cycles after the last beat
of the current one and the first load address comes 24 cycles after it (25
for a fully connected layer).

A CASOUT layer needs the next layer's descriptor for its check. Its fetch
reads that descriptor ``desc_pair`` after its own last beat, and
``desc_check`` counts from the last beat of the descriptor read ahead. A
layer whose descriptor was read ahead is checked in the cycle after the
layer ahead of it is taken. It can itself be taken 9 cycles after that
hand-over (counted from the hand-over cycle), because its fetch state
follows the hand-over by one cycle and the last 8 cycles of ``desc_check``
follow the fetch state. This holds unless it is CASOUT itself. In that case
its own read ahead is issued ``desc_ahead`` after the layer ahead of it is
taken, and its check waits for that descriptor as above.

When the last layer of a job is taken, the next queued job leaves the queue
``job_leave`` later. Its first layer's TOTAL counts from that cycle, which
comes ``desc_fetch`` before its descriptor read address, so that address
follows the hand-over of the previous layer by 7 cycles (18 after the last
beat of the previous descriptor).

The read buffer reserves room for a whole burst when its address is raised
and frees one entry for every beat that leaves the buffer. A beat that finds
the buffer empty leaves in the cycle after it arrives, so a burst held for
room is addressed ``read_free`` after the R handshake of the beat that makes
the room. The route stops while the last word of an input row or of a
weight load waits for the writes of the previous one to be counted, or while
the write queue of a bank is full. Beats that arrive meanwhile queue in the
buffer body and leave up to 3 cycles later. This adds the same delay to
``read_free`` and, for a descriptor read behind a load, to ``desc_check``
and ``desc_pair``. In the traces, 99% of the held bursts were addressed
exactly ``read_free`` after the beat with a memory that asserts its ready
and valid flags 80% of the time, but only 30% with every flag high, where
beats arrive back to back and queue more often. With every flag high, an
input row whose beats follow those of the previous load without a gap was
requested by the operand fetch 9 cycles after its last beat in every
traced case, which is ``row_land`` plus the full 3 cycles of queueing.

Loads, slots and status records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Commands are issued in program order. The first row tile of a layer
  reads its first weight tile, then its input rows, then computes. The next
  layer's first weight load and first input load follow the current
  layer's last store command, and each waits only for its own slot and, for
  the input load, its fence. A step needs its weights and its input row.
* The unit of landing is one input row of the load (IN_RW words in each
  bank). A step that reads row ``r`` waits for that row (``row_land``), not
  for the whole tile.
* The last step that reads an input slot releases it. The operand fetch
  reads up to four steps ahead, because the two-entry operand buffer, the
  set register and the first term encoder stage hold the steps in between.
  The reads of step ``i`` start once step ``i - 4`` has started and the
  reads of step ``i - 1`` are done (``release_lead``). They start later
  when the step's rows, slot or cascaded input arrive later (``row_land``,
  ``cascade_lead``), and the releasing step waits for the whole load. They
  also start later when the weights of step ``i - 2`` are not yet read,
  because step ``i - 2`` leaves the operand buffer only with its weights.
  The last operand read request of a step therefore comes at least
  ``release_read`` cycles before its first step cycle, and during step
  ``i - 4`` when operands are ready. A load that waits for that slot
  presents its first read address ``release_address`` cycles after that
  read request.
* Weights are read by chunk, once for all the steps that use the chunk (two
  for a chunk of a two-row pass). A chunk holds ``w`` words (16, 32 with
  WGT16, or 1 and 2 for depthwise) and, on the first chunk of a pass, the
  8 parameter words as well. The weight reader issues one window of four
  words on every second cycle, in the same cycles as the activation reads,
  and the weight buffer holds two chunks. Chunk ``c`` is read from the next
  issue cycle after the later of these events, and its first read request
  follows that cycle by 1 or 2 cycles:

  - the last window of chunk ``c - 1`` is issued,
  - chunk ``c - 2`` leaves the weight buffer, which happens when the last
    step that uses it leaves the operand buffer,
  - its weight slot is full (``wgt_land`` after the load's last beat).

  Its last window request follows its first by ``wgt_windows``. A step leaves
  the operand buffer 3 cycles after the later of its last activation read
  request and the last window request of its chunk, and ``read_step``
  counts from that later request. This is the rule behind the wait of
  step ``i`` for the weights of step ``i - 2``.
* A weight slot is released by the last window of the last chunk that reads
  it, not by the last step that uses its weights. The second step of a
  two-row chunk does not read the slot, and chunks are read up to two
  chunks ahead of the steps that use them. A weight load that waits for
  the slot presents its first read address ``wgt_address`` cycles after
  that window request.
* A load behind a fence presents its first read address ``fence_release``
  cycles after the B handshake of the last store it waits for.
* A layer no longer waits for the status write of the layer two before it.
  It is taken ``entry_free`` cycles after that layer completes, 4 after
  the B handshake of its last store and 2 after a CASOUT slot is full (the
  entry is freed when the record is queued).
* The post-processor holds the first pass of a row tile until its output
  slot is released. It starts ``post_slot`` cycles after the last operand
  read request of the step that releases the slot, or ``store_release``
  cycles after the last scratchpad read request of the store that
  releases it. A store without words (a tile whose only row is dropped
  by pooling) first waits for its slot to be full and then for the write
  responses of every store ahead of it. It releases the slot 2 cycles after
  the later of the slot token being set and the last of those B
  handshakes. Its layer then completes as if a B handshake had come in the
  cycle of the release, so ``status_address`` and ``entry_free`` count from
  that cycle. A pass without output pixels takes one cycle in the
  post-processor, and a fill that it carries sets the slot token 16 cycles
  after its acknowledge, because no bank write is waited for. Steps run in
  order and a step releases its slot before it starts, so a slot released
  by a step is free before any later pass reaches the post-processor, and
  in practice only a store holds the post-processor.
* A status record is addressed ``status_address`` cycles after the B
  handshake of its layer's last store (AWVALID is raised in that cycle and
  taken at once by a ready memory), or ``cascade_status`` cycles after the
  output slot of a CASOUT layer is full, when no store burst is waiting for
  its address. It is written as one 4-beat burst
  and its response arrives one memory latency after its address.
* IRQ_STATUS.JOB and JOBS_DONE change ``irq_job`` cycles after the B
  handshake of the status record of the job's last layer.
* Stores read each output row once it has completed (see Output rows).
* A fully connected layer's computation is issued before its weight
  segments. A step waits for the whole segment that holds its chunk.
  Segment ``k + 2`` is loaded once the last step that reads segment ``k``
  has released the weight slot.
* DMA_WAIT counts a cycle for a layer when no step of any layer runs and
  that layer's next step waits in the operand fetch for input rows, weights
  or a slot, or waits for the drain while the post-processor waits for its
  output slot. Counting therefore starts when the layer's first step reaches
  the operand fetch, which is after the previous layer's last step was
  issued, and waits caused by an earlier layer's steps do not count.

The convolution speedup estimate is ``P^2 / (mean activation terms x mean
weight terms)`` for base precision ``P``. The model reports it beside the
measured speedup over a bit-serial array that spends ``P^2`` cycles per
product.

Output rows
~~~~~~~~~~~

The latencies of early stores follow from the register stages of the
post-processor, the row counts and the store sequencer, counted as in
Loads, slots and status records and with no other access on the banks
involved.

============================================== ======
From                                           Cycles
============================================== ======
Acknowledge of a pair-ending pass to the       18
slot's completed-row count (as ``post_fill``,
and one more for each ``post_bank`` conflict)
Bank write of the last word of a pair-ending   3
pass to the slot's completed-row count
Completed-row count, or the fill for the last  2
row, to the store's read request for that row
(store waiting at the row's first burst)
Last scratchpad read request of a store burst  5
to its AWVALID (bank read and return, buffer
count, address register)
============================================== ======

A row therefore reaches the store 5 cycles after its last word is written,
instead of after the post-processor's last pass of the row tile. The store
requests one word in every cycle unless the write buffer, the burst queue,
a bank or a waiting status record holds it. A burst ends at 16 beats, at a
4 KiB boundary and at a row end, or at every pixel end when the pixels of a
row are not contiguous in memory. A burst of ``b`` words whose first read
request is at cycle ``t`` is therefore addressed at ``t + b + 4``. The row count and the fill
leave the post-processor together, so a row that completes with the
tile's last pass is read ``post_fill + store_lead`` cycles after that
pass's acknowledge. An error drain, an abort and a reset clear the counts
together with the slot tokens.
