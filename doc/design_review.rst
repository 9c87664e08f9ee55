Design review
=============

The plan was reviewed before design work against the requirements and the
plan alone, by working concrete cases through it and reporting the faults
that could be shown. A second reading of the plan added cases S1 to S4. The
change that overlaps loads with compute and queues the status records was
reviewed in the same way before it was built (cases P1 to P5). The code
review before release added cases C1 to C5, and a later reading of the RTL
against the specification added C6 and C7. C8 came from a failing job with
many layers in flight, and the review of its fix, which limits the layers
in flight, added C9. The table keeps each failing
case, its severity, the fix now in the design, and the test or run that
covers it.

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
   * - P1
     - Job A's only layer gets an error response on its status record after
       job B's layer has completed and its record has been addressed. B's
       record then responds OKAY and B completes although A failed.
     - High
     - A job completes only when no error is recorded for its last layer or
       any earlier layer at the response of its last record. Records of
       layers after a recorded error are never built or sent.
     - ``unit-cmd`` (job done only after an OKAY record response, bound
       assertion ``a_job_done_status``); cases ``double_error_s4`` and
       ``axi_err_random_r2``
   * - P2
     - A layer's entry is freed when its record is queued, so STATUS.BUSY
       reads 0 while the last record still waits for its response, and
       software that polls BUSY reads JOBS_DONE too early.
     - Medium
     - BUSY stays set while a record is queued, held for the write channel
       or waiting for its response.
     - ``unit-cmd`` (BUSY never low while a record is outstanding); case
       ``push_refused`` (waits for BUSY low)
   * - P3
     - A prefetched load that waits long for its slot checks the store table
       only when it starts, sees stores of its own layer that follow it, and
       waits for one of them, which needs the load (deadlock).
     - Medium
     - The fence is captured when the command processor issues the load, as
       the newest overlapping earlier store, or every earlier store if an
       older one may overlap.
     - ``unit-cmd`` (every fence value against the stores issued before the
       load); case ``chain3_fence``
   * - P4
     - Write-dones of different banks do not come in beat order. A row
       counted from a total of write-dones can be published while one of its
       words still waits behind operand reads, and a step reads the old word.
     - Medium
     - The router snapshots the outstanding writes of every bank at a row's
       last write and publishes the row when every bank has counted its
       snapshot down. The next row end waits until then.
     - ``unit-dma`` (every word of a landed row is in its bank when the row
       pulse comes); bound assertion in ``wf_opf_chk`` (no operand read of a
       row that has not landed)
   * - P5
     - A layer that reads the output of a producer with more than 8 row
       tiles finds the producer's first stores gone from the 8-entry store
       table and waits for every store, so its prefetch gains nothing.
     - Low
     - None. The table keeps 8 stores, and a load behind a dropped store
       waits for every earlier store. The limit is stated in the
       specification.
     - case ``chain3_fence`` (fence values, no overlap claimed)
   * - C1
     - A fully connected pass carried the OUT_W of the layer context, and the
       post-processor ends a row only at a column block that reaches that
       width. A fully connected layer whose context OUT_W was not 1 would
       never count its completed row, so its store would wait for the whole
       slot.
     - Low
     - The pass record carries the width that the walk uses, which is 1 for
       a fully connected layer. The pass of its last group completes its one
       row, and the store reads it once the slot is full, as it reads the
       last row of any tile. The descriptor check already gives these layers
       OUT_W 1, so no descriptor could reach the fault.
     - case ``fc_rows_stored`` (a map of width 6 into two fully connected
       layers, one with INT16 outputs in five groups); bound assertion
       ``a_rows_counted`` (every stored tile released with all its rows
       counted) in every top-level case
   * - C2
     - INT16 outputs were specified and modelled at two cycles per pixel,
       so layers whose passes wait for the drain were predicted up to 12%
       too long. Measured at the top level, the post-processor takes one
       INT16 pixel per cycle: 1,024 pixels of a 1x1 layer at Lmin in 1,024
       cycles, with no bank write refused while operand reads took every
       other bank cycle.
     - Medium
     - None in the RTL. The specification and the cycle model give one
       pixel per cycle at either output precision.
     - case ``out16_drain_1x1`` (TOTAL and POST_WAIT against the model in
       ``make targets``); ``unit-post`` (one pixel per cycle on full
       passes)
   * - C3
     - When the status record of a layer gets an error response after the
       record of a later layer has left the status queue, the later record
       is still written with CODE 0, although its job never completes. The
       specification did not say what software then sees.
     - Medium
     - Specified: the later record is written in full, JOBS_DONE and
       IRQ_STATUS.JOB count neither job, ERR_INFO names the failing layer,
       and IRQ_STATUS.ERROR is set once the drain has finished. A record
       still in the queue is discarded.
     - case ``record_error_in_flight`` (IRQ_STATUS, ERR_INFO, JOBS_DONE and
       the later record in memory read by the script, both records by the
       checker)
   * - C4
     - ``make targets`` judged DMA_WAIT only as a total, so the known issue
       could not say whether the first load or the later waits miss the 5%
       target.
     - Low
     - The testbench splits each layer's DMA_WAIT at its first step
       (``stall.log``), and ``make targets`` prints both parts beside the
       total and counts the layers over the limit in each part. The target
       itself is unchanged.
     - ``make targets`` (DMA stall figures in the verification guide,
       Results)
   * - C5
     - The Results section of the verification guide mixed the figures of an
       old run with a later judgement of it, and named a team role.
     - Low
     - Results give the figures of one ``make targets`` run on the final
       tree, and no document names a team role.
     - ``make targets`` on the final tree; a search of the repository for
       role names
   * - C6
     - A fully connected layer with IN_A 1, OUT_A 0 and LTILE 0x10010000,
       0x00150000 or 0x14110000 was rejected with SLOT_CLASH, and a fully
       connected CASOUT layer with OUT_DBL with CASCADE, although fully
       connected layers ignore IN_B, IN_DBL, OUT_B and OUT_DBL. With those
       fields accepted, a fully connected CASOUT layer still stored its
       vector and released its slot before the CASIN layer read it.
     - Medium
     - The descriptor check clears IN_DBL and OUT_DBL of a fully connected
       layer where it decodes them, and the sequencer skips the store of a
       fully connected CASOUT layer.
     - ``fc_ignored_fields``, ``fc_casout_pair``
   * - C7
     - After an SLVERR on layer 1's first weight burst, 7 more weight bursts
       and 3 input loads of layer 1 were addressed while layer 0 finished.
       After a write error on a store, later stores of that layer were
       addressed up to 1,300 cycles later, and after a read error a layer's
       waiting stores went out.
     - Medium
     - Both DMA engines keep the earliest failing layer's tag from the cycle
       of its error response. Reads of that layer and later ones are held,
       and their write bursts are dropped with their data, so earlier
       layers' status records still go out.
     - ``rd_err_weights_stop``, ``wr_err_store_stop``,
       ``rd_err_store_stop``, ``random_err_*`` with the error monitor of the
       top-level testbench; ``unit-dma``; proofs ``wf_dma_rd`` and
       ``wf_dma_wr``
   * - C8
     - A job of 12 cascaded 1x1 layers, with write responses 1,200 cycles
       after the last beat and SLVERR on layer 0's status record, still
       addressed layer 11's stores and the records of layers 8 to 11 after
       the error response, and JOBS_DONE counted the job. With 14 layers and
       DECERR on layer 2's record the drain never ended. Layer tags are
       ordered by the sign of their 4-bit difference, and 8 or more layers
       were in flight, so a later layer was taken as an earlier one.
     - High
     - A descriptor is read only while fewer than 8 earlier layers wait for
       the OKAY response of their status record, and nothing retires once an
       error is recorded, so every tag in use lies within 8 consecutive
       tags.
     - ``inflight_ok_12``, ``inflight_err_12``, ``inflight_err_hang``,
       ``random_inflight_*`` with the window check of the error monitor;
       ``unit-cmd``; tag window assertions of ``wf_cmd_chk``
   * - C9
     - A 4-layer cascade whose look-ahead read of layer 1's descriptor gets
       SLVERR kept layer 0's output slot powered for layer 1, which never
       starts, until the drain cleared the block. A 2-layer cascade whose
       consumer fails its check with ALIGN did the same, about 220 cycles
       with write responses 200 cycles late.
     - Low
     - Each slot held for a cascade keeps the tag of its consumer, and the
       hold is dropped once an error is recorded at or before that tag, and
       at the start of every flush (an abort records no error), so the slot
       falls when the producer ends.
     - ``peek_err_cascade``, ``casin_check_err``; ``unit-cmd``; slot-use
       checker ``wf_cmd_hold_chk``

Radar chain
-----------

The radar chain's plan was reviewed in the same way before design work,
against the requirements and the plan alone (cases RC1 to RC5). A review of
the RTL against the radar chain interface specification, before the chain
first landed, added cases RR1 to RR4. Every radar case named below is in
``dv/rdr/tests/lists/ci.txt`` and runs with ``make rdr-test-top``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC1
     - A reset of the block alone in mid-traffic leaves the memory waiting
       for the beats of a half-sent write burst, so the next frame's beats
       complete the old burst and every later beat lands off by that many.
       Stale read beats after the reset are taken as the next descriptor.
     - High
     - ``rst_n`` is the ARESETn of the AXI port, so the interconnect drops
       the block's transactions with it. Resetting on a live bus is
       specified as abort, wait for idle, then reset.
     - cases ``reset_window``, ``reset_range``, ``reset_doppler``,
       ``reset_cfar``, ``reset_angle`` and ``reset_status`` (memory reset
       together, then a fresh frame bit-exact); ``reset_live`` (the
       procedure on a memory that is not reset)
   * - RC2
     - Frame A runs its Doppler pass while queued frame B fails its
       descriptor check. Clearing every engine on B's error loses A's map
       rows and status record. An error on B's window read while A's last
       record is outstanding drops A's status record.
     - High
     - Every error belongs to its frame. A queued frame's descriptor failure
       marks its entry and is reported after the running frame's status
       record. A frame's first window read waits for the previous frame's
       status response.
     - cases ``desc_error_queued``, ``desc_read_error_queued`` (the first
       frame complete and bit-exact with its status record and interrupt,
       then the error) and ``first_read_error``
   * - RC3
     - With ``chirp_tick`` in use, an abort after 6 of 32 chirps clears the
       credit counter. The front end goes on ticking for the aborted frame,
       so the next frame reads its chirps before they are written and every
       later frame runs 26 ticks early.
     - High
     - Errors and aborts never clear the counter. The failed frame's unused
       ticks are removed from COUNT, and those not yet arrived are held as
       DEBT, which the next ticks pay first. CTRL.CREDIT_CLR clears both.
     - cases ``tick_abort_range`` and ``tick_rderr_range`` (two frames with
       late chirps after the failure, bit-exact, CREDITS read back),
       ``tick_debt``, ``tick_settle_count``, ``credit_overflow``
   * - RC4
     - The angle pass takes about 2 NA + 15 cycles per detection, not
       NA + 16, and a small detection FIFO stalls the CFAR pass on a map
       with many detections, so the reference frame misses its cycle
       budget.
     - Medium
     - The detection FIFO holds the largest list (256 entries, on macros),
       so the CFAR pass never waits, and the angle pass is specified as NA
       cycles per record plus one tail.
     - cases ``reference_few``, ``reference_overflow`` and
       ``reference_angle`` in ``make rdr-targets`` (budget, record rate and
       tail, cycles against the model)
   * - RC5
     - Per-channel maps with C = 4: the row buffer is filled on the last
       channel, when only the channel sum exists, so map channels 0 to 2
       cannot be formed. C = 1 does not show it.
     - Medium
     - Each channel's map value enters the row buffer while its own column
       streams. The buffer holds two rows of D pixel words, and a range
       bin's first column starts only when its row is free.
     - cases ``map_int8_perchan_c2``, ``map_int16_perchan_c3``,
       ``map_int8_perchan_c4`` and ``map_int16_perchan_c4`` at 20% write
       backpressure
   * - RR1
     - A credit overflow with no frame running and one frame queued names
       the queued frame in ERR_INFO.FRAME, where the specification names
       the number the next push would take.
     - Medium
     - The drain report names the queued head only for an abort.
     - case ``credit_overflow_queued`` (ERR_INFO after 65,536 ticks with
       one frame held in the queue)
   * - RR2
     - A status record whose STAT_ADDR lies in the last 24 bytes of a 4 KiB
       page needs two bursts, while the specification promised one burst of
       4 beats. The DMA splits it correctly.
     - Low
     - The specification allows two bursts across a 4 KiB boundary.
     - case ``status_page_cross`` (a status record across a 4 KiB
       boundary); the AXI port checker checks every burst against the 4 KiB
       rule in every case
   * - RR3
     - The cycle fields of the status record were latched at the units'
       done pulses, a few cycles after the events the specification named,
       and CYC_ANGLE differed from CYC_CFAR with no record.
     - Low
     - With no record CYC_ANGLE takes CYC_CFAR, and the specification says
       that a pass end is counted when its unit reports it.
     - case ``det_none`` (CYC_ANGLE equal to CYC_CFAR);
       ``make rdr-targets``
   * - RR4
     - A descriptor read already presented to the read engine still goes
       out after CTRL.ENABLE is cleared.
     - Medium
     - A fetch not yet presented is withdrawn when ENABLE clears, and the
       specification lets a presented one complete. The read does not start
       the frame.
     - a script run on a testbench build with a monitor of the read
       addresses; the testbench has no check of read addresses, so no case
       in the list covers it (known issue)
   * - RR5
     - A tick that overflows CREDITS.COUNT during an abort or error drain
       is dropped without an error, which the specification did not say.
     - Low
     - Specified: a credit overflow during a drain has no further effect
       and COUNT stays at 65,535.
     - case ``credit_overflow_drain`` (abort and one more tick at a full
       count)
