Wilberforce radar chain verification
====================================

The radar chain is verified against one reference model written in Python
with NumPy from the radar chain interface specification. The model computes
every frame bit-exactly, from the ADC samples in SoC memory to the map rows,
the detection records and the status record, and it tracks the frame queue,
the error reports and the chirp credits at the level of frames. A case
generator turns a short case file into the SoC memory image, the script the
testbench runs and the results it must find. The model is checked on its own
against hand-computed values and against an independent floating-point chain
built on NumPy's FFT.

Reference model
---------------

The model lives in ``dv/rdr/model``.

================== ==========================================================
File               Contents
================== ==========================================================
``rdr_model.py``   twiddle and log2 tables, window and calibration
                   multiplies, the FFT, log power, map values, CFAR,
                   descriptor fields and check, the whole frame
                   (``run_frame``) and the frame-level sequencer (``Chain``)
``rdr_cycles.py``  cycle model of the four passes
``rdr_float.py``   synthetic point targets, floating-point range, Doppler and
                   angle FFTs and a loop-by-loop floating-point CFAR
``gen_cases.py``   case generator
``selftest.py``    model self-test
================== ==========================================================

The arithmetic follows the specification step by step on NumPy ``int64``
arrays. Every ``sat16`` of the window multiply, the calibration multiply and
the FFT goes through one counter, so the SAT field of the status record is
exact. The butterfly scaling is applied to u and v before the ``-j``
rotation and before the twiddle multiply, so a rotation of a scaled value of
-32768 saturates and counts.

The functions that the unit testbenches import are these:

=========================================================== ==================================
Call                                                        Returns
=========================================================== ==================================
``fft_fixed(re, im, log2m, mask, counter=None)``            ``(out_re, out_im, sat)`` in output
                                                            position order, position t
                                                            holding bin ``bitrev(t)``; the
                                                            last axis is one transform
``fft_bins(re, im, log2m, mask, counter=None)``             the same in bin order
``cfar(L, dir, mode, G, T, thresh, peak, maxdet)``          ``(flags_range, detections, found)``
                                                            with ``L[r, d]``, the detections
                                                            ``(r, d, power, margin)`` cut to
                                                            MAXDET and FOUND before the cut
``log2q(x)``, ``map_value(L, shift, offset, map16)``        elementwise arrays
``run_frame(desc, mem, frame_number)``                      a ``FrameResult`` with both cube
                                                            states, ``P``, ``S``, ``L``, the
                                                            map rows, the flags, the
                                                            detections with angles, the
                                                            records, SAT, the status record
                                                            and every write in order
=========================================================== ==================================

``flags_range`` is ``None`` when DIR bit 0 is clear. ``Chain`` applies the
events of a script in the order they happen (pushes, frame ends, injected
errors, aborts, ticks, CREDIT_CLR, reset) and gives the expected ERR_INFO,
FRAMES_DONE, CREDITS, IRQ_STATUS and STATUS at each check. It does not model
time, so the case generator places every check where the outcome no longer
depends on timing.

Cycle model
~~~~~~~~~~~

``rdr_cycles.py`` predicts CYC_RANGE, CYC_DOPPLER, CYC_CFAR and CYC_ANGLE
from the rules of the Performance section of the specification at AXI
latency 40 and 20% random backpressure. It works on mean rates, with read
beats arriving at 0.8 per cycle after 40 cycles, and it is not a
cycle-accurate bus model.

============== ==============================================================
Pass           Model
============== ==============================================================
Window load    one read latency plus N / 4 + D / 4 beats
Range pass     C N cycles per chirp, or the read rate if it is lower; chirp
               k starts no earlier than one read latency after its tick;
               then the FFT latency
Doppler pass   C D cycles per range bin; range bin r starts no earlier than
               the write engine has taken the last beat of row r - 2, at
               one beat per cycle from the row's hand-over; a row is handed
               over one FFT latency and the power pipeline after its last
               column
CFAR pass      RB D reads for the range sweep and G + T + 9 idle cycles
               after it, RB (D + 2 (G + T)) reads for the Doppler sweep or
               RB D to read out the flags with DIR = 1, and G + T + 17
               cycles from the last read to the end of the pass
Angle pass     each record starts when its detection arrives or NA cycles
               after the previous one, whichever is later, and the pass ends
               one NA and one FFT latency after the last start
============== ==============================================================

The FFT latency is M plus the constant ``FFT_EXTRA``, which the
specification bounds at 40. It is the one constant of the model calibrated
against a measured run of the RTL: with a first estimate of 12, the
reference frame's range pass measured 5 cycles longer than the model, so
``FFT_EXTRA`` is 17. The FFT alone takes M + 7 to M + 18 cycles (see FFT in
the radar chain architecture), so the constant also carries a few cycles of
the window unit. The CFAR delays are those given under CFAR and detections
in the radar chain architecture. The other small delays (``CUBE_READ``,
``WINDOW_PIPE``, ``POWER_PIPE``, ``ANGLE_READ``, ``PASS_GAP``) are estimates
that were not fitted. For frames with chirp ticks the generator assumes the
frame starts 80 cycles after the front end command, which matters only when
the tick period is short.

Independent check
~~~~~~~~~~~~~~~~~

``rdr_float.py`` is a separate implementation that shares no code with
``rdr_model.py``. It synthesizes frames of point targets at a known range
bin, Doppler bin and angle bin with Gaussian noise, quantized to INT16, and
runs them through floating-point windows and ``numpy.fft`` with no scaling,
a floating-point log power and a CFAR written cell by cell. The self-test
checks on four frames that cover real and complex input, N from 32 to 256,
D from 16 to 64, C from 1 to 4 and NA from 8 to 32:

* every target appears in the fixed-point detection list at its cell and
  angle bin within one bin,
* the fixed-point log power at each target cell is within 8 units of the
  floating-point one, once the scaling stages are taken out,
* the floating-point chain finds the same targets with its own CFAR and
  angle FFT.

It also checks the FFT bound of the specification: with every scaling bit
set and no saturation counted, every real and imaginary part is within
m + 2 of ``DFT(x) / M``, on 300 random transforms of each size from 8 to
256 at three amplitudes. The fixed-point CFAR is compared with the
floating-point one on 54 random maps covering every direction, mode, peak
setting and three guard and training sizes. Because the fixed-point noise
estimate is the floor of the exact one, the fixed-point detections must
contain the floating-point ones at THRESH and be contained in those at
THRESH - 1, and FOUND must equal their number.

Hand-computed cases cover the twiddle table corners, an impulse, a DC input
and a tone at a bin centre for every size, the output position order,
window and calibration rounding and saturation, ``log2q`` values, map value
saturation, CFAR spikes at both range edges and across the Doppler wrap,
the peak check at a range edge and across the wrap, the MAXDET cut, every
descriptor check code at its limit and one past it, and the credit and
queue rules of ``Chain``.

Running
-------

======================================== =====================================
Command                                  Does
======================================== =====================================
``make rdr-selftest``                    runs the model self-test; it prints
                                         one line per check and closes with
                                         ``N passed, N failed``
``make rdr-test-top BUILD=dir``          builds the testbench and runs every
                                         case of ``dv/rdr/tests/lists/ci.txt``
``make rdr-targets BUILD=dir``           runs ``targets.txt`` and judges the
                                         cycle fields against the model
======================================== =====================================

To generate one case by hand, run
``python3 dv/rdr/model/gen_cases.py NAME --out DIR``. With ``--list`` it
prints every case name, and with ``--all --out DIR`` it writes every case
into its own folder under DIR. A case is deterministic: its random data
and its memory layout are seeded from the CRC-32 of its name.

Case files
----------

A case is a text file ``dv/rdr/tests/cases/NAME.txt``. Its first comment
line is the case title. It names a scenario and gives one ``frame`` line
per frame in push order, with any descriptor field as ``key=value``
(``log2n``, ``log2d``, ``c``, ``log2rb``, ``cplx``, ``tick``, ``log2na``,
the masks, the map and CFAR fields, ``maxdet``) and these generator
settings:

=============== ============================================================
Setting         Meaning
=============== ============================================================
``targets``     number of random point targets (3)
``amplitude``   peak target amplitude (3000)
``noise``       noise standard deviation per part (40)
``zeros``       all-zero ADC samples
``full_scale``  add a full-scale random carrier, for saturation
``window``      ``hann``, ``flat``, ``gain`` (65535) or ``random`` tables
``cal``         ``random`` (gain 0.8 to 0.99, phase within 0.3 rad) or
                ``unity`` calibration
``layout``      ``chirp`` (channels of a chirp adjacent) or ``channel``
``map_gap``     bytes added to the row pitch beyond 8 D (16)
``bump_FIELD``  bytes added to an address or pitch after layout, to break
                its alignment
``adc_base``    fixed ADC address, for samples that wrap at 2^32
``map_base``    fixed map address, for rows that wrap at 2^32
``expect``      the check code the frame must fail with
=============== ============================================================

Addresses are laid out from 0x0010_0000, one 4 KiB page apart, each at a
random 8-byte offset in its page, so reads and writes cross 4 KiB
boundaries. The default Doppler mask scales every stage but the first two.

===================== ========================================================
Scenario              Script
===================== ========================================================
``frames``            push every frame and wait for all to complete
``queue_full``        three pushes with ENABLE clear, the third refused
``desc_error``        the second of three queued frames fails its check, or
                      its descriptor read (``read_error 1``); a fourth frame
                      then runs
``first_read_error``  A completes, then the first window read of B fails
``fail``              an AXI error (``event rd`` or ``wr``, ``where``) or an
                      abort (``event abort``, ``pass``, ``delay``) in one
                      pass, then a fresh frame
``abort_idle``        an abort with no frame running (``queued 1``: one frame
                      held in the queue with ENABLE clear), then a frame
``tick``              frames whose front end ticks every ``period`` cycles
``tick_fail``         an abort or read error in the range pass with ticks
                      running, then two frames with late chirps
``tick_debt``         early ticks, CREDIT_CLR, a debt from an abort and its
                      payment, then a frame
``credit_overflow``   65,535 ticks, then one more with no frame, or in a running
                      frame's Doppler pass (``running 1``)
``reset``             reset in one pass (``live 1``: abort, idle, then reset
                      on a live bus), then a fresh frame
``apb_reset``         APB reads in the first cycle after three resets, with
                      PWDATA moving in every cycle while each read waits
``sequence``          frames pushed one at a time, each completing or
                      failing its descriptor check
``random``            ``count`` random frames drawn from the case's seed,
                      pushed back to back
===================== ========================================================

Case format
~~~~~~~~~~~

A generated case folder holds ``mem.hex``, ``script.txt`` and
``expect.txt``. Addresses, APB offsets, data, masks and pitches are hex
without a prefix, and counts are decimal.

``mem.hex`` sets the initial SoC memory. A line ``@ADDR`` sets the byte
address (a multiple of 8), and each following line is one 64-bit word,
little-endian within the word. Memory not given reads as
``DEADBEEFDEADBEEF``.

============================================== ===================================================
Script line                                    Action
============================================== ===================================================
``write OFFSET DATA``                          APB write
``read OFFSET EXPECT MASK``                    APB read checked under MASK
``poll OFFSET MASK VALUE TIMEOUT``             read until ``(data & MASK) == VALUE``, failing
                                               after TIMEOUT cycles
``wait_irq TIMEOUT``                           wait until ``irq`` is high
``wait CYCLES``                                wait
``frontend ADC CHIRP CHAN C CHUNK D PERIOD``   start the front end model: it saves the frame's
                                               samples, poisons them, then every PERIOD cycles
                                               writes chirp k back and pulses ``chirp_tick``
``ticks COUNT PERIOD``                         pulse ``chirp_tick`` COUNT times, memory untouched
``axi_err rd|wr N``                            SLVERR on the N-th read or write burst from now
``axi_err_addr rd|wr LOW HIGH``                SLVERR on the first burst touching LOW to HIGH
                                               (inclusive)
``reset CYCLES``                               hold ``rst_n`` low, the memory model dropping every
                                               transaction in flight
``reset CYCLES live``                          hold ``rst_n`` low with the bus left running
``apb_at_reset_release OFFSET EXPECT MASK``    present this read in the first cycle after the
                                               next ``reset`` ends
``end``                                        run the final checks
============================================== ===================================================

============================================== ===================================================
Expect line                                    Check
============================================== ===================================================
``region ADDR NWORDS``                         followed by NWORDS lines ``DATA`` or
                                               ``DATA MASK``: final memory under mask
``once ADDR NWORDS``                           every word written exactly once in the case
``never ADDR NWORDS``                          no write touches these words
``status ADDR FRAME CR CD CC CA``              the status record at ADDR has FRAME and CODE 0,
                                               and its cycle fields are compared with the model's
============================================== ===================================================

What the cases check
--------------------

For every frame that completes, the case checks every map row word against
the model, that each is written exactly once, that the gaps between rows
are never written, every detection record and that it is written once, that
nothing is written after the last record, and the first four words of the
status record (FRAME, FOUND, WRITTEN, SAT and CODE). The testbench prints
the cycle fields beside the model's prediction. After each frame or error
the script reads IRQ_STATUS, ERR_INFO, STATUS, FRAMES_DONE and, with chirp
ticks, CREDITS, with the values from ``Chain``.

A failed frame's outputs are not compared, because the point at which it
stops depends on timing. Its status record is checked with ``never``, and
so is its whole map when it fails before the Doppler pass. A frame that
fails its descriptor check, or is discarded from the queue, must write
nothing. A status record write error is the one failure whose map and
records are compared, because the specification has every earlier write
answered before the status record is addressed. An abort during the status
record pass leaves the status record unchecked, because it may already have
been addressed.

Aborts are placed by polling STATUS.PASS and writing CTRL.ABORT, with an
optional wait. AXI errors are placed by address with ``axi_err_addr``. The
Doppler, CFAR and angle passes issue no reads, so their AXI errors are
write errors: a map row (answered in the Doppler pass), the last map row
(answered in the CFAR pass) and the first detection record. ERR_INFO.PASS
is compared exactly, so each error is placed well inside its pass.

Coverage
~~~~~~~~

The cases cover ordinary operation, the smallest and largest N, D, C, RB
and NA, the cube at 8,192 samples and the map at 4,096 cells, real and
complex input in both ADC layouts, INT8 and INT16 maps summed and per
channel for C = 2, 3 and 4, CENTRE on and off, CFAR in each direction and
mode with and without the peak check, an overflowing and an empty detection
list, saturation, two and three queued frames, a push to a full queue,
ENABLE set after pushing, PWR_EN clear, descriptor and descriptor read
errors in a queued frame, an error on the first read after a completed
frame, an AXI error and an abort in each pass, an abort while idle with and
without a queued frame, slow chirp ticks, abort and read error with ticks
running, credit debt and CREDIT_CLR, credit overflow while idle and in a
running frame, reset in each pass including the status record pass, the
abort, idle, reset procedure on a live bus, APB reads in the first cycle
after reset, ADC samples and map rows that wrap at 2^32, eight write bursts
outstanding on a bus with latency 200 (``write_deep``), the reference frame
with few detections, with every cell detected and with an angle pass longer
than the CFAR pass, every descriptor check code at its limit and one past
it, and 24 random frames.

These are not covered by the cases:

* An error response during a drain, ABORT in the cycle of a frame's last
  status response, and FRAME_PUSH in the same cycle as a frame start. These
  need cycle-exact placement that the script language does not give.
* A tick in the same cycle as CREDIT_CLR.
* FRAME_PUSH during a drain. No scenario of the case generator pushes
  between an error or abort and the end of its drain.

Coverage is measured on the runs that give the verdicts. The top-level
testbench is built with line and user coverage (Verilator
``--coverage-line --coverage-user``), the ci list runs on that build with
every case writing its own ``coverage.dat``, and the FFT and CFAR unit
testbenches carry the same counters. The report merges the files of the
passing runs only and counts the files under ``rtl/rdr``. The testbench,
the unit testbenches and the checkers are left out by
``dv/rdr/coverage/coverage.vlt``.

======================================== =====================================
Command                                  Does
======================================== =====================================
``make rdr-test-top-cov BUILD=dir``      builds the instrumented testbench and
                                         runs the ci list on it
``make rdr-test-units BUILD=dir``        runs the FFT and CFAR unit
                                         testbenches, which write their own
                                         coverage files
``make rdr-coverage-report BUILD=dir``   merges the files and judges them
``make rdr-coverage BUILD=dir``          runs the three in turn
======================================== =====================================

The report fails when lines or branches are below 90%, or when a cover
point is missed without a reason in ``dv/rdr/coverage/cover_reasons.txt``.
It writes the merged file, an annotated source tree and ``coverage.txt``,
with one row per RTL file, least covered first.

Every exclusion in ``dv/rdr/coverage/exclusions.txt`` carries its reason.
They are the unreachable defaults of three fully decoded case statements,
the CFAR branch for a pass with both DIR bits clear (the descriptor check
rejects it), and the twiddle table entries that no multiplier addresses.
A multiplier reads index (h + 2q) i2 with i2 below 64, so only the indices
i2, 2 i2 and 3 i2 are read, and 260 of the 518 line points of the generated
table are excluded.

The cover points are in ``dv/rdr/checkers/wf_rdr_cover.sv``, bound into
``wf_rdr_top``. Each is written out on its own, because Verilator merges
the points of a generate loop into one counter.

========================================== ==============================================
Points                                     Hit when
========================================== ==============================================
``c_abort_*`` (6)                          an abort is reported while idle and in each of
                                           the five passes
``c_rd_err_*`` (3)                         a read error is reported in the window and
                                           range passes, and for a queued descriptor
``c_wr_err_*`` (3)                         a write error is reported in the Doppler, CFAR
                                           and status passes
``c_bad_n`` to ``c_det_max`` (12)          each descriptor check code 0x10 to 0x1B is
                                           reported
``c_refuse_*`` (3)                         FRAME_PUSH is refused with the queue full,
                                           during a drain, and while ERROR or ABORT is
                                           pending
``c_two_queued``                           two frames are queued
``c_debt_paid``                            a tick pays DEBT
``c_credit_overflow``                      a tick is lost at 65,535
``c_doppler_row_wait``                     a Doppler range bin waits for a map row credit
``c_fft_input_gap``                        the FFT input has a gap inside a transform
``c_size_change``                          a transform enters the FFT with another size
                                           than the one before it
``c_det_overflow``                         a CFAR pass ends with FOUND above MAXDET
``c_perchan_c*`` (3)                       a per-channel map with C = 2, 3 and 4
``c_map8``, ``c_map16``, ``c_centre``      INT8 and INT16 maps, and CENTRE set
``c_dir_*``, ``c_mode_*`` (6)              a CFAR pass starts in each direction and each
                                           mode
``c_peak_reject``                          the peak check rejects a cell that passes the
                                           threshold
``c_read_page_split``                      a read burst ends at a 4 KiB boundary short of
                                           16 beats and the next starts there
``c_read_bursts_8``, ``c_write_bursts_8``  8 reads and 8 writes are outstanding
``c_reset_*`` (5)                          the reset is asserted in each of the five
                                           passes
========================================== ==============================================

The results below were taken on the ci list of 97 cases (seed 1) and the two
unit testbenches, all 99 runs passing. In CI the step "radar top tests"
(instrumented build and the ci list) took 100 seconds and "radar coverage"
3 seconds.

=============== ========================= ==================================
Measure         Result                    Requirement
=============== ========================= ==================================
Lines           1,946 of 1,950 (99.8%)    at least 90%
Branches        3,564 of 3,629 (98.2%)    at least 90%
Cover points    54 of 55 hit              every point hit or given a reason
=============== ========================= ==================================

The cover point that is missed is ``c_refuse_drain``, for the reason given
above under the cases not covered. The four lines missed are the ``else``
line of the CFAR direction decode, the INT16 upper limit of the map level
(no case drives it), the default of the APB address decode (no case
accesses an unmapped offset), and the withdrawal of a descriptor fetch when
ENABLE is cleared before its command is presented. Most missed branches are
saturation and rotation arms of the FFT stages at sizes and scalings that
the cases do not reach.

Proofs
------

The proofs are SymbiYosys setups in ``dv/rdr/formal``, one ``.sby`` file per
unit with its harness (``*_formal.sv``) and its properties
(``*_props.sv``). Yosys reads them with ``read_slang``, which takes
immediate assertions, so every property is written there as an immediate
assertion and once more as a concurrent assertion in a checker bound into
the same module, which runs in every Verilator build of the testbench.
``make rdr-formal`` runs every proof, two at a time, and prints
``formal: N passed, N failed``. ``make rdr-formal-NAME`` runs one.

Each harness starts the unit in reset and then drives its inputs freely,
within the rules its real neighbours keep. The DMA harnesses answer in
order as an AXI slave, with random ready and valid, and number every beat,
so that a lost, repeated or reordered beat changes the data. To keep the
solver within the CI time the read harness gives at most six commands of
1 to 40 beats, and the write harness two map row commands of 1 to 40 beats,
two status records and ten detection records, all in the low 16 KiB, which
still crosses 4 KiB boundaries. The read engine's buffer SRAM is replaced in
its proof by a model that keeps only the low byte of each beat, which
carries the beat number. Neither DMA proof drives a flush or a clear.

===================== =============== ============================================== ================
Proof                 Task            Properties                                     Method
===================== =============== ============================================== ================
``wf_rdr_dma_rd``     ``address``     read bursts of at most 16 beats inside one 4   BMC, depth 14
                                      KiB page, each starting where the last ended,
                                      adding up to exactly the command's beats
``wf_rdr_dma_rd``     ``data``        at most 8 read bursts outstanding, every beat  BMC, depth 16
                                      taken into the buffer, beats delivered in
                                      arrival order, none lost or repeated, with the
                                      command's destination and LAST on its final
                                      beat, idle only when all are delivered
``wf_rdr_dma_wr``     ``address``     write burst length, 4 KiB page and address     BMC, depth 16
                                      order as for reads
``wf_rdr_dma_wr``     ``data``        a burst addressed only once its data is held,  BMC, depth 16
                                      every command's beats sent once in command
                                      order with each source's data in order, WLAST
                                      on the last beat of every burst, idle only
                                      when every response is in
``wf_rdr_dma_wr``     ``outstanding`` at most 8 write bursts outstanding, which the  BMC, depth 24
                                      harness reaches in cycle 20
``wf_rdr_det_fifo``   ``bmc``         a pass of at most MAXDET detections never      BMC, depth 24
                                      finds the detection FIFO full, detections
                                      leave in push order, each once, the level
                                      counts every one held, and a held one is shown
                                      within 3 cycles
``wf_rdr_seq_queue``  ``prove``       against a reference queue of two entries: a    k-induction,
                                      push is refused exactly when blocked,          depth 6, closes
                                      discarding or full after a pop in the same
                                      cycle, and frames leave in push order with
                                      their own address and frame number, none lost
                                      or repeated
``wf_rdr_seq_credit`` ``prove``       COUNT and DEBT follow the balance COUNT -      k-induction,
                                      DEBT, raised by ticks and lowered by takes and depth 4, closes
                                      settles, limited to 65,535, COUNT and DEBT are
                                      never both held, and CREDIT_OVF is set exactly
                                      for a tick counted at 65,535
===================== =============== ============================================== ================

A bounded proof covers every trace from reset up to its depth and says
nothing beyond it. The read engine's first burst is on the bus in cycle 5,
so the depths above take each engine through several bursts, page splits
and returned beats. The sequencer harnesses take the credit only when one
is held and never in a settle cycle, leave at most 64 chirps unused, start
a frame only from a checked head and never start and discard together, as
the sequencer does. The detection FIFO proof runs the FIFO that the CFAR
unit uses, at 8 entries instead of 256 with MAXDET at most 8, and models the
MAXDET cut of the CFAR unit in its harness, so it fills and wraps the FIFO
within its depth. It starts a pass only once the angle unit has taken every
detection, as the frame order guarantees.

The concurrent assertions are in these checkers:

=================================== =======================================
Checker                             Bound into
=================================== =======================================
``wf_rdr_dma_rd_chk.sv``            ``wf_rdr_dma_rd``
``wf_rdr_dma_wr_chk.sv``            ``wf_rdr_dma_wr``
``wf_rdr_seq_queue_chk.sv``         ``wf_rdr_seq_queue``
``wf_rdr_det_fifo_chk.sv``          ``wf_rdr_cfar``, with the FIFO room and
                                    the MAXDET limit in
                                    ``wf_rdr_cfar_chk.sv``
``wf_rdr_seq_credit_chk.sv``        ``wf_rdr_seq_credit``, with the credit
                                    arithmetic, the exclusion of COUNT and
                                    DEBT and the take from an empty counter
                                    in ``wf_rdr_seq_chk.sv``
=================================== =======================================

In simulation the DMA checkers clear their scoreboards at every flush and
clear and hold their checks while it lasts, so a drain is checked only for
its burst shapes and outstanding counts.

``make rdr-formal`` passes all five proofs (eight tasks) in 161 seconds as
the CI step "radar formal", with two proofs at a time. The times below are
each task's own in that run.

===================== =============== ======== ========
Proof                 Task            Result   Seconds
===================== =============== ======== ========
``wf_rdr_dma_rd``     ``address``     pass     125
``wf_rdr_dma_rd``     ``data``        pass     9
``wf_rdr_dma_wr``     ``address``     pass     114
``wf_rdr_dma_wr``     ``data``        pass     84
``wf_rdr_dma_wr``     ``outstanding`` pass     83
``wf_rdr_det_fifo``   ``bmc``         pass     45
``wf_rdr_seq_queue``  ``prove``       pass     1
``wf_rdr_seq_credit`` ``prove``       pass     0
===================== =============== ======== ========

To show that the proofs can fail, these tasks were run once against a copy
with one fault put in, and none of them passed: the read engine's
``address`` task with a burst that crosses 4 KiB, its ``data`` task with
LAST on a wrong beat and with a ninth outstanding burst, the write engine's
``address`` task with a burst not cut at the page end, its ``data`` task
with a burst addressed at its first beat, its ``outstanding`` task with its
limit removed, the queue with a push judged before the pop, the credits
with overflow flagged at 65,534, and the detection FIFO with a ninth
detection allowed into 8 entries. The same 4 KiB fault in a full testbench
build failed 65 of the 97 ci cases, 50 of them first on
``wf_rdr_dma_rd_chk``.

Results
-------

The results below were taken on the tree as it stands with this guide, with
Verilator 5.052.

=============================================== ============================
Run                                             Result
=============================================== ============================
``make rdr-selftest``                           93 passed, 0 failed
``make rdr-test-units`` (FFT and CFAR against   2 passed, 0 failed
the model)
``make rdr-test-top`` (108 list entries, 101    108 passed, 0 failed
cases at seed 1 and 7 at other seeds)
``make rdr-targets`` (15 cases, 17 frames)      15 passed, 0 targets missed
=============================================== ============================

In the targets run every frame is bit-exact and within 0.9% of the cycle
model, and every pass within 1.4% (the Doppler pass of ``map_4096``). The
reference frame ends its CFAR pass at 22,108 cycles against the budget of
32,768, and with NA = 64 and 256 records its angle pass ends 13,152 cycles
after the CFAR pass against a bound of 16,592.

The cycle fields of the ci cases are printed but not judged. On frames
shorter than about 4,000 cycles the model is up to 4% off, because
pipeline delays of a few tens of cycles that the model does not count
exactly are then a large share of the frame.
