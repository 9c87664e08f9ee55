Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added cases
S1 to S4. The table keeps each failing case, its severity, the fix now in the
design, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Requantization as one exact integer product rounds once, while
       onnxruntime rounds in FP32 twice. Scale 0x3F555556 with 3 gives 3
       instead of 2, and scale 14850953 x 2^-32 with 12002 gives 41 instead
       of 42.
     - High
     - The post-processor converts to FP32, multiplies in FP32 and rounds to
       an integer, each with ties to even, as onnxruntime does.
     - not yet covered
   * - R2
     - After an abort or AXI error the outstanding bursts retire but slot
       tokens and engine FIFOs keep stale state, so the next job hangs or
       computes on old weights. A push during the drain has no outcome.
     - High
     - Once every burst has retired, a clear pulse empties every engine
       FIFO, token, tag FIFO, drain flag and counter, and queued jobs are
       discarded. A push during the drain is refused.
     - not yet covered
   * - R3
     - A look-ahead descriptor check of the next job fails while the current
       layer is half stored, and the error stops the current layer and names
       the wrong one. Input slots {0, 1} with output slots {1, 2} pass the
       checks.
     - Medium-high
     - An error belongs to the layer that caused it, earlier layers finish,
       and the slots of a layer must be distinct.
     - not yet covered
   * - R4
     - A 7 by 7 output pooled by 2 by 2 gives 4 by 4 with stale values
       instead of ONNX's 3 by 3.
     - Medium
     - Floor mode, with taps outside the map masked.
     - not yet covered
   * - R5
     - A fully connected layer of 2,400 inputs, a 3 by 3 INT16 convolution
       with 128 channels and a 64-wide 64-channel map do not fit.
     - Medium
     - Fully connected inputs spread over all banks and weights stream
       through both slots. Limits are checked, and row and pixel pitches let
       software split a large layer.
     - not yet covered
   * - R6
     - A column or row clock gate closes at a pass boundary while the
       previous pass's products are still in the pipeline.
     - Medium
     - Masks travel with the data, and a gate closes only once the pipeline
       is empty.
     - not yet covered
   * - R7
     - The cycle model had no DMA throughput, so a fully connected layer is
       predicted far too fast.
     - Medium
     - The model includes a DMA queue, slot tokens and the store fence.
     - not yet covered
   * - R8
     - A stored 1 by 1 convolution waits for its output slot to be stored,
       and these cycles were booked as post-processor waits.
     - High
     - Waits for an output slot still being stored count as DMA waits.
     - not yet covered
   * - R9
     - All words of a pixel in one bank limit the DMA to half a word per
       cycle, and an INT16 output pixel needs two writes to one bank.
     - Medium
     - Word w of a pixel goes to bank ``((x >> (s - 1)) + w) mod 8``, and
       the DMA and post-processor write through per-bank queues.
     - not yet covered
   * - R10
     - A one-row pass reads all of a chunk's weights in one step and starves
       the DMA's weight writes.
     - Low
     - The minimum step length counts the reads of the chunk, so operand
       fetch uses at most half of any bank's cycles.
     - not yet covered
   * - R11
     - A row serializer with fewer terms than its neighbours holds valid
       high and repeats its last term.
     - Low
     - A serializer with no term drives valid low and holds only sign and
       exponent.
     - not yet covered
   * - S1
     - After an error drain the block is idle and accepts a job pushed
       before software has seen the error, which then reads a map that a
       discarded job never wrote.
     - Medium
     - Pushes are refused until software clears IRQ_STATUS.ERROR and
       IRQ_STATUS.ABORT.
     - not yet covered
   * - S2
     - Waiting for every earlier store before a layer's first load idles
       the array for about 8% of a pointwise layer.
     - Medium
     - A load waits only for earlier stores whose byte ranges overlap it.
     - not yet covered
   * - S3
     - With half the activations zero the adder tree and accumulators still
       change almost every cycle, so PE toggles stay near 69% of dense.
     - Medium
     - The histogram accumulates over windows of up to 8 cycles, and the
       tree and accumulators update once per window.
     - not yet covered
   * - S4
     - A second error in an earlier layer can leave a job reported done with
       part of its output lost, or the report names the later layer.
     - Medium
     - An earlier layer's error replaces the recorded one, and a job
       completes only with OKAY responses.
     - not yet covered
