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
``apb_reset``         APB reads in the first cycle after three resets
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
running frame, reset in each pass, the abort, idle, reset procedure on a
live bus, APB reads in the first cycle after reset, ADC samples and map rows
that wrap at 2^32, the reference frame with few detections, with every cell
detected and with an angle pass longer than the CFAR pass, every descriptor
check code at its limit and one past it, and 24 random frames.

These are not covered by the cases:

* An error response during a drain, ABORT in the cycle of a frame's last
  status response, and FRAME_PUSH in the same cycle as a frame start. These
  need cycle-exact placement that the script language does not give.
* A tick in the same cycle as CREDIT_CLR.
* A reset during the status record pass.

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
``make rdr-test-top`` (95 cases, seed 1)        95 passed, 0 failed
ci list with ``--seed 2`` and ``--seed 3``      95 passed, 0 failed each
``make rdr-targets`` (15 cases, 17 frames)      15 passed, 0 targets missed
=============================================== ============================

In the targets run every frame is bit-exact and within 0.9% of the cycle
model, and every pass within 1.4% (the Doppler pass of ``map_4096``). The
reference frame ends its CFAR pass at 22,108 cycles against the budget of
32,768, and with NA = 64 and 256 records its angle pass ends 13,151 cycles
after the CFAR pass against a bound of 16,592.

The cycle fields of the ci cases are printed but not judged. On frames
shorter than about 4,000 cycles the model is up to 4% off, because
pipeline delays of a few tens of cycles that the model does not count
exactly are then a large share of the frame.
