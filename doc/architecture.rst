Wilberforce-NPU architecture
============================

Wilberforce-NPU runs one CNN layer at a time from descriptors in SoC memory.
You push a job (the address of a descriptor list and a layer count) over APB.
The command processor fetches each layer descriptor, checks it, splits the
layer into row tiles and weight tiles, and drives four engines through
command FIFOs: the DMA read engine, the compute engine (operand fetch, term
encoder and PE array), the post-processor and the DMA write engine. The
engines order themselves only through slot tokens. Every product is formed
term-serially, so a step costs as many cycles as its busiest lane needs.

What is visible at the ports and registers is specified in the interface
specification (``interface.rst``). This document describes how the block is
built and what each unit promises its neighbours.

Block diagram
-------------

::

            APB4                                   AXI4 (64-bit)
              |                                        |
          +-------+    job, events    +---------+  +---------+
          |wf_regs|<----------------->| wf_cmd  |->| wf_dma  |<--> SoC memory
          +-------+                   +---------+  +---------+
                                       |   tokens    |     ^
                         compute cmds  v             v     | store reads
          +--------+  operand   +---------+     +---------+
          | wf_opf |<-----------| wf_spad |<----| wf_post |
          +--------+  reads     +---------+     +---------+
              | operand sets                         ^ drain
              v                                      |
          +---------+  term buses  +-------------------------+
          | wf_tenc |------------->| wf_pe_array (8 x 8 PEs) |
          +---------+              +-------------------------+

Units
-----

============== ==============================================================
Module         Job
============== ==============================================================
wf_regs        APB4 slave, control, status, job push, interrupts, constants
wf_cmd         job queue, descriptor fetch and check, tiling, slot tokens,
               counters, status write-back, error and abort drain
wf_dma         AXI4 read engine and write engine, bank mapping of tiles
wf_spad        8 activation and 4 weight banks, arbiters, write queues, sleep
wf_opf         operand fetch for each step, padding, stride, depthwise lanes
wf_tenc        NAF recoding, term counts, step schedule, term serializers
wf_pe_array    8 x 8 PEs, drain copy, PE clock gates
wf_pe          16 lanes, exponent histogram, grouped adder tree, accumulators
wf_post        bias, FP32 requantization, ReLU, max-pool, output writes
wf_pwr         bank sleep from slot use
============== ==============================================================

Wrappers hide every PDK cell: ``wf_sram_sp`` (IHP SG13G2 1-port macros),
``wf_clk_gate`` (latch clock gate) and ``wf_reset_sync``. The shared
localparams are in ``rtl/include``: sizes in ``wf_params.vh``, registers in
``wf_regs.vh``, descriptor fields and codes in ``wf_desc.vh``, and the layer
context and command layouts in ``wf_ctx.vh``.

Layer context and commands
--------------------------

When a descriptor passes its check, the command processor builds a layer
context (``LCTX``) that holds the descriptor fields and the values derived
from them (output size, words per pixel, bank layout constants, chunk and
group counts, a 4-bit layer tag). Every command that an engine receives
carries the context of its own layer, because two layers are in flight near
a layer boundary. No engine reads a shared "current layer" register.

Tags are handed out in layer order and compared by the sign of their 4-bit
difference, which orders two tags only while they lie fewer than 8 apart.
The status path keeps the tag of the oldest layer whose status record has
no OKAY response yet, and the descriptor fetch reads a descriptor only
while its tag lies fewer than 8 ahead of that one. Every tag held anywhere
in the block, including a recorded error tag, therefore lies within 8
consecutive tags. Once an error is recorded no layer retires, so the
failing layer stays inside that window until the drain clears the block.

The derived values are:

============== ==============================================================
Field          Value
============== ==============================================================
OUT_W, OUT_H   ``((IN + pad_a + pad_b - K) >> s2) + 1`` for convolution and
               depthwise, 1 by 1 for fully connected
ST_W, ST_H     stored map size, ``OUT >> 1`` when pooled, else ``OUT``
IN_WPP         words per input pixel, ``ceil(IN_C / 8)`` (INT8) or
               ``ceil(IN_C / 4)`` (INT16)
OUT_WPP        words per output pixel, from OUT_C and the output precision
IN_NG, OUT_NG  bank layout cells per row per word plane (see below)
IN_RW, OUT_RW  words per bank per map row, ``WPP x NG``
CPK            chunks per kernel position, ``ceil(IN_C / 16)``; 1 for
               depthwise
NCHUNK         chunks per pass, ``CPK x KH x KW``
GROUP_WORDS    weight words per group of 8 filters, parameters included
NGROUPS        ``ceil(OUT_C / 8)``
OUT_S2         bank layout stride of the output: the next layer's stride
               when cascading, else 0
============== ==============================================================

The engine commands are packed vectors whose fields are named in
``wf_ctx.vh`` (``RCMD_*``, ``WCMD_*``, ``CCMD_*``, ``PASS_*``). Every command
channel is a valid/ready handshake: the transfer happens in a cycle where
both are high, and valid, once high, stays high with its payload stable
until the transfer.

Activation bank layout
----------------------

A map region of ``Wt`` pixels by ``Rt`` rows with ``wpp`` words per pixel is
stored in a slot with a layout stride ``s`` (1 or 2, ``sh = s - 1``). Word
``w`` of pixel ``x`` in local row ``r`` is placed at

* bank ``((x >> sh) + w) mod 8``
* address ``slot x 192 + (r x wpp + w) x NG + (((x >> (3 + sh)) << sh) | (x & sh))``

where ``NG = ceil(Wt / (8 s)) x s``. For each word plane the 8 columns of a
step read 8 different banks, and the words of one pixel land in different
banks. The multiplications are by per-layer constants, so the engines form
these addresses with running sums. A fully connected input vector is spread
by chunk instead: word ``j`` of chunk ``k`` (``wpc`` words per chunk, 2 for
INT8 and 4 for INT16) is placed in bank ``k mod 8`` at address
``slot x 192 + (k >> 3) x wpc + j``.

Weights are word-interleaved: word ``i`` of a weight slot is in bank
``i mod 4`` at address ``slot x 512 + (i >> 2)``.

Slot tokens
-----------

Each activation slot has a use counter (``tok_act_use``, 3 bits) and a full
flag (``tok_act_full``). The command processor gives every use of a slot a
ticket in program order, and the producer and consumer commands of that use
carry it. A producer with ticket ``t`` may write the slot once
``use == t`` and the slot is not full, and it pulses its fill line
(``dma_act_fill`` or ``post_act_fill``) once all of its words have reached
the banks (its write-done pulses from the scratchpad are all counted). A
consumer with ticket ``t`` may read once ``use == t`` and the slot is full,
and its release pulse (``opf_act_release`` or ``dma_act_release``) clears the
flag and advances the use counter. Producers of an activation slot are the
DMA (input loads) and the post-processor (outputs); consumers are the operand
fetch (inputs, including cascaded ones) and the DMA (stores).

An input load also publishes its rows as they land. The read router marks
the last write of every input row, snapshots the writes still outstanding
in each bank at that write, and pulses ``dma_act_row`` for the slot when
every bank has counted its snapshot down with its write-done pulses. Bank
write-dones do not come in beat order, because operand reads have priority
in each bank, so a plain count of write-dones would publish a row too early.
The next row end waits in the router until the previous row is published,
which lets one tracker serve every row. The command processor counts the
pulses per slot in ``tok_act_rows`` (``wf_cmd_rows``) and clears the count
with the slot's release. The operand fetch lets a step of ticket ``t`` read
when ``use == t`` and either the slot is full or the count exceeds the
step's row in the slot. The step that releases the slot always waits for
full, so the release can never precede the fill. Fully connected and
cascaded inputs always wait for full.

The post-processor publishes its output rows the same way. A pass whose
filter group is the last of the layer (``F0 + NF = OUT_C``) and whose column
block reaches ``OUT_W`` completes its row pair, and it carries the number of
rows it completes (one or two, with POOL one or none) down the pixel
pipeline beside its controls. Its last pixel queues a completion mark with
the per-bank write counts, like a fill, and when every bank has reached
them ``post_act_rows`` adds the rows to the slot's count in
``tok_out_rows`` (``wf_cmd_rows``). The count is cleared with the slot's
release and by ``cmd_clear``. The store sequencer waits only for the ticket,
registers the count of its slot and holds each burst start until the count
exceeds the burst's row or the slot is full. The tile's last row always waits
for the fill, because the store's last write response completes the layer
and its status counters must include the last pass. It releases the slot once the
slot is full and its last read has returned. An empty store still waits for
the fill before it completes, because a release before the fill would hand
the slot to the next user while the post-processor still writes it.

Weight slots have one producer (DMA) and one consumer (operand fetch), each
working in program order, so a full flag suffices. Weight loads alternate
between the two slots in a ring that continues across layers, which gives
the next layer's weight prefetch for free.

Compute path
------------

The operand fetch turns each compute command into steps. A pass covers 8
filters by 16 output pixels: output rows ``y`` (accumulator 0) and ``y + 1``
(accumulator 1), columns ``x0`` to ``x0 + 7``. Passes run with the group
outermost, then the row pair, then the column block. For each chunk of the
pass the operand fetch delivers two operand sets with the same weights, the
second marked ``opf_set_wgt_reuse``; a step for a row outside the map is not
issued. The first chunk of a pass also reads the 8 parameter words of the
group, which are forwarded with the pass record to the post-processor.

An operand set carries 16-bit sign-extended operands: column ``c`` lane ``l``
of ``opf_set_act`` at bits ``[(c x 16 + l) x 16 +: 16]``, and row ``r`` lane
``l`` of ``opf_set_wgt`` at the same place. Columns outside the map, rows
beyond the filter count, padding positions and channels beyond ``IN_C`` are
zero. ``opf_set_lmin`` is the minimum step length of the specification's
table. ``opf_set_first`` and ``opf_set_last`` mark the first and last set of
a pass, and ``opf_set_acc`` selects the accumulator.

The term encoder holds a set in stage 1 as the operand fetch sent it,
recodes it behind that register and computes the schedule in three further
stages, so it accepts a new set while the previous one is stepping and steps
run back to back. For lane ``l``, ``A_l`` is the largest activation term
count over the 8 columns and ``W_l`` the largest weight term count over the
8 rows. The step lasts ``L = max(Lmin, max_l A_l x W_l)`` cycles. The column
serializer of lane ``l`` presents activation term ``i`` during period ``i``
(``W_l`` cycles), and the row serializer issues its weight terms in the first
cycles of every period. A serializer with no term drives valid low and holds
its sign and exponent. A NAF never has two adjacent nonzero digits, so a
serializer keeps its digit set as 8 bit pairs (a present, a position and a
sign bit each) and searches the pairs for the next term.

The decision to start a step is made one cycle ahead from the state that the
current cycle leaves behind, and is registered. Each lane keeps its own copy
of the decision and its own registered period, tick and stop controls for its
16 serializers, so no serializer enable passes through logic in the cycle in
which it acts.

The term buses and the cycle controls (``tenc_cyc_valid``, ``tenc_cyc_acc``,
``tenc_cyc_flush``, ``tenc_cyc_last``, ``tenc_row_mask``, ``tenc_col_mask``)
are registered outputs of the term encoder and are aligned with each other.
``tenc_cyc_flush`` is high on the last cycle of every histogram window
(``NPU_HIST_WINDOW`` cycles, restarted at each step) and on the last cycle
of each step. ``tenc_cyc_last`` is high on the last cycle of a pass.

Each PE lane adds its two exponents and XORs the signs. The histogram counts
product exponents 0 to 30 by sign and accumulates over the window. At a
flush the adder tree sums groups of bins whose values, placed at their
exponents, cannot overlap (exponents ``g``, ``g + 8``, ``g + 16``,
``g + 24`` with 8-bit counts), so each group word is a concatenation. The
tree takes two stages, and the sum goes into the accumulator that
``tenc_cyc_acc`` named. On the window that carries ``tenc_cyc_last`` both
accumulators, including that window's sum, are copied to the drain
registers and cleared. Masks travel with the data, so a PE that a mask
disables contributes zero and its clock gate closes only once its pipeline
is empty.

The drain registers are handed to the post-processor by
``arr_drain_valid``, which stays high until ``post_drain_ack``. Drain data for
PE row ``r``, column ``c``, accumulator ``a`` is at bits
``[((r x 8 + c) x 2 + a) x 32 +: 32]``. The term encoder keeps a count of passes started and not yet acknowledged
by the post-processor, and starts the last step of a pass only once every
earlier pass has been acknowledged. The drain registers are therefore free
when the pass's final sums reach them, and the post-processor has the whole
of the next pass, but its last step, to take the previous one. Because the
start is decided a cycle ahead, a last step that waits for
``post_drain_ack`` starts in the cycle after the acknowledge.

The post-processor takes pass records in order, matches each with the next
drain, processes the valid pixels at one pixel of 8 channels per cycle, and
writes output words through the per-bank post queues of the scratchpad.

A full bank queue holds the pixel in the write stage. The stall is taken
from a register and reaches the pipeline one cycle later. The pixel that
arrives in that cycle is caught in a one-pixel skid buffer. The requantization
lanes and the address pipeline have no enables and run on clocks gated by the
registered stall. When the write stage frees, it takes the caught pixel first,
so the order of writes is kept.

Speedup
-------

The speedup estimate ``P^2 / (mean activation terms x mean weight terms)``
assumes that each product finishes when its own terms run out, and the array
cannot do that. A step lasts the largest ``A_l W_l``, and ``A_l`` and ``W_l``
are already maxima over 8 columns and 8 rows, so every lane waits for the
busiest of 64 products in its position, and the step waits for the busiest
of the 16 positions. With random INT8 operands the largest of 8 term counts
is 3 or 4 in nearly every lane, so a step lasts close to 16 cycles against
the 64 of a bit-serial array, and the measured speedup stays near 4 whatever
the mean. Zeros shorten a step only where a lane position is zero in all 8
columns or all 8 rows, so a map with half its values zero runs about as
many cycles as a dense one. A layer with fewer than 16 input channels
leaves lanes of every chunk empty, and its lane utilization (lane cycles
that carry a term pair over all lane cycles of its steps) falls with them.
``make targets`` prints the estimate, the measured speedup and the lane
utilization of each layer of the gesture network and of the two toggle
cases. On the main design the measured INT8 speedup is 4.06 on both toggle
cases, whose estimates are 8.28 (dense) and 16.59 (half zero), and conv1 of
the gesture network, with 2 input channels, uses 2.6% of its lane cycles.

Scratchpad
----------

Each bank serves one access per cycle with fixed priority: operand fetch
reads, post-processor writes, DMA writes, DMA reads. Operand fetch reads are
never refused, and their data appears in ``spad_act_rd_data`` and
``spad_wgt_rd_data`` two cycles after the request, registered. Post-processor
and DMA writes enter per-bank queues of ``SPAD_WQ_DEPTH`` entries, and each
write that reaches a bank pulses the matching ``*_wr_done`` bit. DMA reads
are accepted when their bank is free and return in order with
``spad_dma_rd_data_valid``. Activation banks are built from a 512 by 64 and a
256 by 64 macro, weight banks from a 1024 by 64 macro, each behind
``wf_sram_sp``. A sleeping macro has its clock gated, its enable low and its
inputs held.

Power control
-------------

Each PE has its own ``wf_clk_gate``. Its gate is open while CTRL.PWR_EN is
clear, and otherwise only while the PE has a product arriving, data in any
pipeline stage, a window closing with products or a drain copy to make.
Because masks are folded into the product valid at the lane stage, a gate
never closes on the tail of the previous pass. The control pipeline, the
drain registers and the drain flag run on the free clock. ``wf_pwr`` puts a
bank macro to sleep when no slot of a running layer touches it, one cycle
after the slot-use flags from the command processor fall, and wakes it one
cycle after they rise. After a CASOUT layer ends, its output slot stays in
use until a CASIN layer that reads the slot ends, which is normally the
consumer of the map. When the producer starts before the previous layer,
which reads the same slot, has ended, that layer's end releases the slot,
and the map sleeps until its consumer starts. A sleeping macro keeps its
contents, so no data is lost. The hold is also dropped one cycle after an
error is recorded for the consumer or an earlier layer, because such a
consumer never ends normally, and at the start of the flush of a drain or an
abort, after which no layer starts. The slot then leaves use as soon as no
running layer names it. A producer that is itself at or after the error
keeps its slots in use until the drain's clear, like every layer that is
flushed.

Status records
--------------

When a layer completes, ``wf_cmd_stat`` builds its status record into a
two-entry queue and frees the layer's entry in the same step, so the next
layer can start without waiting for the write. A holding register hands the
queue head to the DMA on its own channel (``cmd_st_*``), separate from the
store commands, and a tracker of 8 entries pairs each status response with
its layer. The DMA reports every write completion with a status flag
(``dma_wr_done_status``), because records can pass store commands and the
two kinds no longer complete in command order. A job completes at the OKAY
response of its last record unless an error is recorded for that layer or
an earlier one. Records of layers after a recorded error are not sent, and
those already in the DMA but not yet addressed are dropped there.

The store sequencer of the write engine takes a record between two store
bursts, once the reads of the previous burst have returned, and pushes its
four words and its burst into the same buffers as the stores. A record that
waits stops the store at its next burst boundary. A store waiting for its
output slot or for its next row sits at a burst boundary, so it never holds a
record.

Error and abort drain
---------------------

On an abort the command processor raises ``cmd_flush`` at once. On an error
it first waits in its drain state until every layer before the failing one
has finished, and raises ``cmd_flush`` then.

The DMA stops the failing layer's work without waiting for the flush. Each
engine keeps the earliest layer tag of any error response since the last
clear (``wf_dma_stop``) and also takes the current cycle's responses into
its raise decision, so no burst of that layer or a later one is addressed
after the response. The read engine holds such a command where it is,
because everything behind it in its queue belongs to the same or later
layers. The write engine cannot hold, because an earlier layer's status
record can wait behind up to 24 store bursts of later layers. It drops a
stopped burst once its words are buffered and discards the words behind
the beats of the addressed bursts, without ``WVALID``. The store sequencer
abandons a stopped store at its next burst boundary, because the store's
rows may never complete once its loads are held. A tile store reports its
first error response at once, since its later bursts can be dropped, and
dropped work reports no completion.

Once ``cmd_flush`` is up, engines stop starting new work. The DMA issues
no new addresses, accepts and discards outstanding read data, sends the data
of every write burst already addressed and collects every response. Once
``dma_idle`` and ``post_idle`` are high (no bursts outstanding and no writes
left in the scratchpad queues), the command processor pulses ``cmd_clear``
for one cycle. That pulse clears every engine FIFO, token, credit, tag FIFO,
drain flag and counter.
