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
     - ``unit-post`` (both values, 102,400 random scales against NumPy float32); cases ``r1_requant`` and ``gesture_net`` (onnxruntime)
   * - R2
     - After an abort or AXI error the outstanding bursts retire but slot
       tokens and engine FIFOs keep stale state, so the next job hangs or
       computes on old weights. A push during the drain has no outcome.
     - High
     - Once every burst has retired, a clear pulse empties every engine
       FIFO, token, tag FIFO, drain flag and counter, and queued jobs are
       discarded. A push during the drain is refused.
     - cases ``abort_random_r2``, ``axi_err_random_r2`` (errors on descriptor, input, output and weights) and ``push_refused``, each followed by a fresh bit-exact job; ``unit-cmd``
   * - R3
     - A look-ahead descriptor check of the next job fails while the current
       layer is half stored, and the error stops the current layer and names
       the wrong one. Input slots {0, 1} with output slots {1, 2} pass the
       checks.
     - Medium-high
     - An error belongs to the layer that caused it, earlier layers finish,
       and the slots of a layer must be distinct.
     - ``desc_errors`` (``bad_second_r3``, slot clash), ``rd_err_prefetch_r3``, ``unit-cmd``
   * - R4
     - A 7 by 7 output pooled by 2 by 2 gives 4 by 4 with stale values
       instead of ONNX's 3 by 3.
     - Medium
     - Floor mode, with taps outside the map masked.
     - case ``pool_odd_r4``; ``unit-post`` (7 by 7 to 3 by 3 at both layout strides)
   * - R5
     - A fully connected layer of 2,400 inputs, a 3 by 3 INT16 convolution
       with 128 channels and a 64-wide 64-channel map do not fit.
     - Medium
     - Fully connected inputs spread over all banks and weights stream
       through both slots. Limits are checked, and row and pixel pitches let
       software split a large layer.
     - cases ``fc_2400_int8``, ``fc_wgt16_two_slots_r5``, ``fc_limit_chunks``, ``desc_limits``, ``desc_errors``, ``column_strips_r5``
   * - R6
     - A column or row clock gate closes at a pass boundary while the
       previous pass's products are still in the pipeline.
     - Medium
     - Masks travel with the data, and a gate closes only once the pipeline
       is empty.
     - case ``masks_r6`` (12 wide, 12 filters, 16 to 4 filters) with clock gating on; ``unit-pe`` (mask change at a pass boundary)
   * - R7
     - The cycle model had no DMA throughput, so a fully connected layer is
       predicted far too fast.
     - Medium
     - The model includes a DMA queue, slot tokens and the store fence.
     - TOTAL compared with the model on every layer of every case (``make test-top``, ``make targets``), fully connected layers included
   * - R8
     - A stored 1 by 1 convolution waits for its output slot to be stored,
       and these cycles were booked as post-processor waits.
     - High
     - Waits for an output slot still being stored count as DMA waits.
     - case ``r8_store_bound_1x1``; DMA_WAIT per layer in ``make targets``
   * - R9
     - All words of a pixel in one bank limit the DMA to half a word per
       cycle, and an INT16 output pixel needs two writes to one bank.
     - Medium
     - Word w of a pixel goes to bank ``((x >> (s - 1)) + w) mod 8``, and
       the DMA and post-processor write through per-bank queues.
     - ``unit-spad`` (DMA loads and stores at one word per cycle while operand fetch reads every bank every other cycle); the bank checkers in every top-level case
   * - R10
     - A one-row pass reads all of a chunk's weights in one step and starves
       the DMA's weight writes.
     - Low
     - The minimum step length counts the reads of the chunk, so operand
       fetch uses at most half of any bank's cycles.
     - case ``odd_height_r10`` with the bank checkers and the TOTAL comparison
   * - R11
     - A row serializer with fewer terms than its neighbours holds valid
       high and repeats its last term.
     - Low
     - A serializer with no term drives valid low and holds only sign and
       exponent.
     - case ``mixed_terms_r11`` with the pair-count checker; ``unit-tenc`` (weights 1 and 85 on lane 0)
   * - S1
     - After an error drain the block is idle and accepts a job pushed
       before software has seen the error, which then reads a map that a
       discarded job never wrote.
     - Medium
     - Pushes are refused until software clears IRQ_STATUS.ERROR and
       IRQ_STATUS.ABORT.
     - case ``push_refused`` (pushes refused until ERROR and ABORT are cleared); ``unit-cmd``
   * - S2
     - Waiting for every earlier store before a layer's first load idles
       the array for about 8% of a pointwise layer.
     - Medium
     - A load waits only for earlier stores whose byte ranges overlap it.
     - cycle comparison of independent layers behind stores (``rd_err_prefetch_r3``, ``desc_errors``) and of chained layers (``chain3_fence``); ``unit-cmd`` checks every fence value
   * - S3
     - With half the activations zero the adder tree and accumulators still
       change almost every cycle, so PE toggles stay near 69% of dense.
     - Medium
     - The histogram accumulates over windows of up to 8 cycles, and the
       tree and accumulators update once per window.
     - ``make targets``: PE register toggles of ``toggle_zero50`` against ``toggle_dense``
   * - S4
     - A second error in an earlier layer can leave a job reported done with
       part of its output lost, or the report names the later layer.
     - Medium
     - An earlier layer's error replaces the recorded one, and a job
       completes only with OKAY responses.
     - case ``double_error_s4`` (a store error of job 0 after the look-ahead check of job 1 failed)
