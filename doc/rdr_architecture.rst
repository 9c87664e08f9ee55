Wilberforce radar chain architecture
====================================

The radar chain is built as its own top, ``wf_rdr_top``, from nine units that
share the NPU's wrappers (``wf_sram_sp``, ``wf_sram_dp``, ``wf_clk_gate``,
``wf_reset_sync``, ``wf_fifo``). One FFT engine serves every pass, and every
pass streams one sample or cell per cycle. The interface is specified in the
radar chain interface specification (``doc/rdr_interface.rst``). This guide
describes the units, the memories and the signals between the units.

Units
-----

================ ==============================================================
Module           Job
================ ==============================================================
``wf_rdr_regs``  APB4 slave, registers, interrupt
``wf_rdr_seq``   frame queue, descriptor fetch and check, pass sequencing,
                 chirp credits, status record, error and abort drain
``wf_rdr_dma``   AXI4 master: read engine for descriptors, window tables and
                 ADC samples, write engine for map rows, detection records
                 and the status record
``wf_rdr_win``   window tables, sample unpacking, window and calibration
                 multiplies, the only feeder of the FFT
``wf_rdr_fft``   pipelined single-path delay feedback FFT, 8 to 256 points
``wf_rdr_cube``  8 banks of 1,024 x 32 single-port macros, bank mapping,
                 Doppler column reader, per-bank sleep
``wf_rdr_pow``   power, channel sum, log2, map memory, map row buffer and map
                 row writes
``wf_rdr_cfar``  two CFAR sweeps, flag memory, detection FIFO
``wf_rdr_ang``   cube reads of each detection, peak search over the angle FFT,
                 detection records
================ ==============================================================

Sizes, descriptor fields, register offsets and error codes are localparams in
``rtl/rdr/include`` (``wf_rdr_params.vh``, ``wf_rdr_desc.vh``,
``wf_rdr_regs.vh``).

Frame flow
----------

The sequencer holds the running frame's descriptor, 640 bits, and drives it
to every unit on ``seq_desc``. It is stable from a frame's start to its end,
so each unit reads the fields it needs and no unit keeps a copy of its own.
The look-ahead descriptor of the next frame is fetched and checked into a
second register and moves into ``seq_desc`` when that frame starts.

A pass is started by a one-cycle pulse from the sequencer and ends with a
one-cycle done pulse from the unit that sees its last event:

============== ===================== =========================================
Pass           Start                 Done
============== ===================== =========================================
window load    ``seq_win_load``      ``win_load_done``, both tables stored
range          ``seq_range_start``   ``cube_range_done``, last cube write
Doppler        ``seq_doppler_start`` ``pow_doppler_done``, last row handed to
                                     the DMA (after ``cube_doppler_done``)
CFAR and angle ``seq_cfar_start``    ``cfar_done`` and ``ang_done``
============== ===================== =========================================

``seq_clear`` is a one-cycle pulse at the end of an error or abort drain that
returns every engine, FIFO and counter of the datapath units and the DMA to
its idle state. Each unit also drives a ``*_busy`` output that is high while
it holds any work.

Cube
----

Sample (c, k, r) belongs to column ``j = r C + c`` and sits in bank
``j mod 8`` at row ``(j >> 3) D + k``, where k is the chirp in the range pass
and the Doppler bin after the Doppler pass. Each bank is a 1,024 x 32
single-port macro holding ``{Q, I}``. The Doppler pass reads column j while
the FFT output of a column between j - 7 and j - 1 is written, which sit in
different banks as long as the FFT latency is below 7 D cycles. The column
reader also starts column j only after column j - 8 has been written back,
so a longer latency slows the pass instead of colliding. The range
pass only writes, and the angle pass only reads, C consecutive columns in C
different banks. A bound assertion checks that no bank sees two accesses in
one cycle. Banks at or above ``RB C`` (when ``RB C`` is below 8) sleep for
the whole frame.

Reads of the cube return data two cycles after the address (``RDR_CUBE_RD_LAT``).

FFT
---

The FFT has eight butterfly stages with spans 128 down to 1. An M-point
transform enters at stage ``8 - m``. The stage pairs (0, 1), (2, 3), (4, 5),
(6, 7) each have a ``-j`` rotation after the first stage and a twiddle
multiplier after the second, except the last pair. When m is odd, the
transform enters at an odd stage, whose twiddle multiplier then applies the
radix-2 factor ``W(i 256 / M)``. Each twiddle multiplier holds one 16 x 16
multiply per pipeline stage.

The pipeline advances in a cycle when a sample enters, or when no transform
is partly entered and a sample is still inside. A gap in the middle of a
transform freezes the whole pipeline, including its outputs, and a gap
between transforms lets the earlier transform drain. The last transform of
a pass therefore leaves the pipeline without further input. The size and
mask (``seq_fft_log2m``, ``seq_fft_mask``) change only while the FFT is
empty. Outputs are never stalled.

Each active stage adds one register to its span, and each active twiddle
multiplier adds three. With the input and output registers, the first
output of a transform without gaps leaves ``M + m + 1 + 3 floor((m - 1) / 2)``
cycles after its first input (M + 7 for M = 8, M + 18 for M = 256). The
delay lines are flops, the largest being 128 x 32 bits in stage 0.

Window unit
-----------

The range window table is held on a 64 x 64 single-port macro, one DMA beat
of four entries per word, so the load takes one beat per cycle and the range
pass reads the word of entry n. The Doppler table (16 x 64 bits) is held in
flops. An ADC beat is unpacked from a register at one sample per cycle, and
``win_rd_data_ready`` is low while the beat still has samples to give. The
multiplier pipeline has four stages, so a sample reaches ``win_fft_valid``
four cycles after ``cube_dop_valid`` or ``ang_win_valid``.

Every input sample carries a 16-bit tag, and the FFT returns with each
output the tag of its transform and the natural bin index:

======== ==============================================
Pass     Tag
======== ==============================================
range    ``{2'b0, k[5:0], 6'b0, c[1:0]}``
Doppler  ``{r[7:0], 6'b0, c[1:0]}``
angle    ``{7'b0, i[8:0]}``, the detection's index
======== ==============================================

Map memory and row buffer
-------------------------

The map memory is one 4,096 x 16 single-port macro holding ``L(r, d)`` at
address ``r D + d``. The power unit writes it in the Doppler pass and the
CFAR unit reads it through the power unit's read port in the CFAR pass, with
data two cycles after the address (``RDR_MAP_RD_LAT``).

The row buffer holds two map rows of D words. Row r uses half ``r mod 2``.
The cube's column reader takes a row credit before the first column of each
range bin and starts with two credits. The power unit returns a credit
(``pow_row_free``) when the DMA has taken the last beat of a row. A column
therefore starts only when its row buffer half is free, and the FFT stream
is never stalled in the middle of a transform.

CFAR and detections
-------------------

The flag memory is a 256 x 16 single-port macro. The range sweep visits the
cells in the order d outer, r inner, which is the order of the flag index
``d RB + r``, so it writes 16 flags at a time. The Doppler sweep reads one
flag word per cell. Detections go into a 256-entry FIFO on two-port macros,
which holds the largest list, so the CFAR pass never waits for the angle
pass. Only the first MAXDET detections enter the FIFO.

Both sweeps use one stream of map reads, one read per cycle, into a window
register of 41 cells with running sums of the two training windows. The cell
under test is the window centre, G + T reads behind the newest one. Along
range the stream runs on from one line into the next, and a training window
that reaches into the neighbouring line counts as incomplete. Between the
sweeps the stream idles for G + T + 9 cycles, so that the last range flags
are stored before the Doppler sweep reads them, and ``cfar_done`` comes
G + T + 17 cycles after the last read, when the last detection is visible at
the head of the FIFO.

The angle unit holds up to 16 detections between the FIFO and the write
engine and reads the cube samples of at most two detections ahead of the
window unit, so it feeds one detection every NA cycles.

Signals between units
---------------------

Names start with the driving unit. Widths are those of the include files.

Registers and sequencer
~~~~~~~~~~~~~~~~~~~~~~~

================================ ====== =====================================
Signal                           Width  Meaning
================================ ====== =====================================
``reg_enable``                   1      CTRL.ENABLE
``reg_pwr_en``                   1      CTRL.PWR_EN
``reg_abort``                    1      pulse, CTRL.ABORT written with 1
``reg_credit_clr``               1      pulse, CTRL.CREDIT_CLR written with 1
``reg_push``                     1      pulse, FRAME_PUSH written
``reg_push_addr``                32     FRAME_ADDR
``reg_block``                    1      IRQ_STATUS.ERROR or ABORT set
``seq_push_refused``             1      pulse, a push was refused
``seq_busy``                     1      STATUS.BUSY
``seq_drain``                    1      STATUS.DRAIN
``seq_qlevel``                   2      STATUS.QLEVEL
``seq_pass``                     3      STATUS.PASS
``seq_axi_idle``                 1      STATUS.AXI_IDLE
``seq_ev_frame``                 1      pulse, a frame completed
``seq_ev_error``                 1      pulse, an error is reported now
``seq_ev_abort``                 1      pulse, an abort drain finished
``seq_err_code``                 8      ERR_INFO fields, valid with the
``seq_err_field``                8      error or abort pulse
``seq_err_pass``                 3
``seq_err_frame``                8
``seq_credit_count``             16     CREDITS.COUNT
``seq_credit_debt``              16     CREDITS.DEBT
================================ ====== =====================================

Read engine
~~~~~~~~~~~

A read command names a contiguous region of whole beats. The DMA splits it
into bursts of up to 16 beats at 4 KiB boundaries, keeps up to 8 bursts
outstanding, reserves buffer space before each burst, and delivers the beats
of its commands in order. The buffer holds 256 beats. Every outstanding burst
reserves 16 of them, and a burst is issued only while 16 more are free, so
``RREADY`` stays high. ``dma_rd_err`` pulses in the cycle after each beat with an error
response, which is never later than that beat's delivery, and the beats of a
failed burst are still delivered with their destination and last flag.

================================== ====== =====================================
Signal                             Width  Meaning
================================== ====== =====================================
``seq_rd_valid``, ``dma_rd_ready`` 1      command handshake
``seq_rd_addr``                    32     first byte, a multiple of 8
``seq_rd_beats``                   8      beats, 1 to 255
``seq_rd_dest``                    2      0 descriptor, 1 window table, 2 ADC
``dma_rd_data_valid``              1      beat valid
``dma_rd_data``                    64     beat
``dma_rd_data_dest``               2      destination of the beat
``dma_rd_data_last``               1      last beat of its command
``seq_rd_data_ready``              1      sequencer takes a descriptor beat
``win_rd_data_ready``              1      window unit takes a table or ADC beat
``dma_rd_err``                     1      pulse, a read response was not OKAY
``dma_rd_err_dest``                2      destination of that burst
================================== ====== =====================================

Write engine
~~~~~~~~~~~~

Three sources write: the power unit (map rows, D beats each), the angle unit
(detection records, one beat each) and the sequencer (the status record, 4
beats). Each source issues a command only when all its data is ready and
then presents the data in order with a valid and ready handshake. The DMA
issues a burst's address only after it holds the burst's data. It accepts one
command per cycle, the power unit first, then the angle unit, then the
sequencer, and serves commands in the order they were accepted.
``dma_wr_idle`` falls in the cycle after a command handshake.

While ``seq_dma_flush`` is high the DMA accepts no command and starts no
burst. It drops queued commands, buffered read beats and write data whose
burst has no address yet, takes and drops every returning read beat, sends
every beat of the write bursts already addressed, and raises neither error
pulse. ``dma_idle`` rises once every response has returned.

============================================ ====== =================================
Signal                                       Width  Meaning
============================================ ====== =================================
``pow_wr_valid``, ``dma_pow_wr_ready``       1      map row command
``pow_wr_addr``, ``pow_wr_beats``            32, 8
``pow_wdata_valid``, ``dma_pow_wdata_ready`` 1      map row data
``pow_wdata``                                64
``ang_wr_valid``, ``dma_ang_wr_ready``       1      record command, one beat
``ang_wr_addr``, ``ang_wdata``               32, 64 record address and data
``seq_wr_valid``, ``dma_seq_wr_ready``       1      status record command, 4 beats
``seq_wr_addr``                              32
``seq_wdata_valid``, ``dma_seq_wdata_ready`` 1      status record data
``seq_wdata``                                64
``dma_wr_idle``                              1      no write command queued and
                                                    no write response outstanding
``dma_wr_err``                               1      pulse, a write response was not
                                                    OKAY
``dma_idle``                                 1      nothing queued or outstanding
``seq_dma_flush``                            1      level, drop queued commands and
                                                    retire outstanding bursts
============================================ ====== =================================

Datapath
~~~~~~~~

===================================== ====== ==========================================
Signal                                Width  Meaning
===================================== ====== ==========================================
``seq_desc``                          640    running frame's descriptor
``seq_fft_log2m``                     4      FFT size of the pass
``seq_fft_mask``                      8      FFT scaling of the pass
``win_fft_valid``                     1      sample into the FFT
``win_fft_re``, ``win_fft_im``        16     sample
``win_fft_tag``                       16     tag
``fft_out_valid``                     1      output sample
``fft_out_re``, ``fft_out_im``        16     output
``fft_out_bin``                       8      natural bin index
``fft_out_tag``                       16     tag of its transform
``fft_out_last``                      1      last output of its transform
``fft_sat_count``                     5      saturations in this cycle
``win_sat_count``                     2      saturations in this cycle
``cube_dop_valid``                    1      Doppler column sample to the window unit
``cube_dop_data``                     32     ``{Q, I}``
``cube_dop_k``                        6      chirp index within the column
``cube_dop_tag``                      16     Doppler tag of the column
``pow_row_free``                      1      pulse, one row buffer half freed
``ang_cube_rd_valid``                 1      angle read of one cell
``ang_cube_rd_r``                     8      range bin
``ang_cube_rd_d``                     6      Doppler bin
``cube_ang_valid``                    1      the C samples, two cycles later
``cube_ang_data``                     128    channel c in bits 32c + 31 to 32c
``ang_win_valid``                     1      angle sample to the window unit
``ang_win_data``                      32     ``{Q, I}``
``ang_win_chan``                      2      its channel
``ang_win_pad``                       1      a padding zero, not multiplied
``ang_win_tag``                       16     angle tag
``cfar_map_rd_valid``                 1      map memory read
``cfar_map_rd_addr``                  12     ``r D + d``
``pow_map_rd_data``                   16     data, two cycles later
``cfar_det_valid``, ``ang_det_ready`` 1      detection FIFO output
``cfar_det_r``                        8      range bin
``cfar_det_d``                        6      Doppler bin
``cfar_det_power``                    16     L
``cfar_det_margin``                   16     MARGIN
``cfar_found``                        16     detections found so far
``ang_written``                       9      records handed to the DMA
===================================== ====== ==========================================

Power control
-------------

``wf_rdr_top`` places one ``wf_clk_gate`` in front of each of the DMA, the
window unit, the FFT, the cube, the power unit, the CFAR unit and the angle
unit. A gate is open while CTRL.PWR_EN is clear, while the sequencer has work
for the unit in the current pass (``seq_*_en``), while the unit is busy, in
the cycle of ``seq_clear``, and while the block is in reset and in the first
cycle after it, so that every gated flop sees the reset on a clock edge. A bound checker asserts that a unit never
holds work while its gate is closed. The cube, map and flag memories are
put to sleep by their units as the interface specification gives.
