Wilberforce radar chain interface specification
===============================================

The radar chain turns one frame of FMCW radar ADC samples in SoC memory into
a range-Doppler map, a CFAR detection list and an angle for every detection.
You describe a frame with an 80-byte descriptor in SoC memory and push its
address through the APB registers. The block loads the window tables, runs a
range FFT over every chirp, a Doppler FFT over every range bin, integrates
the power over the receive channels, writes the map row by row, runs CFAR
along range and Doppler, estimates the angle of every detection with an FFT
across the channels, writes the detection list and a status record, and
raises an interrupt. Everything you can observe at the ports is specified
here.

The map is written in the feature map layout of Wilberforce-NPU (NPU
interface specification, Memory layouts), so you can hand it to the NPU
unchanged. The block has no port to the NPU.

Ports
-----

The block has one clock and one active-low asynchronous reset.

=========== ===== ====== ==========================================================
Port        Dir   Width  Description
=========== ===== ====== ==========================================================
clk         in    1      80 MHz clock
rst_n       in    1      asynchronous reset, active low, synchronized inside;
                         also ARESETn of the AXI port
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
chirp_tick  in    1      one-cycle pulse when the front end has written one more
                         chirp of every channel to SoC memory
irq         out   1      level interrupt
=========== ===== ====== ==========================================================

AXI4 master
~~~~~~~~~~~

Every burst is INCR with 8-byte beats (``AxSIZE = 3``), 1 to 16 beats long,
and never crosses a 4 KiB boundary. Every write beat has ``WSTRB = 8'hFF``.
``ARID`` and ``AWID`` are 0, ``AxLOCK`` is 0, ``AxCACHE`` is ``4'b0010`` and
``AxPROT`` is 0. The block keeps up to 8 read bursts and up to 8 write bursts
outstanding. ``RREADY`` and ``BREADY`` are high whenever the ports are out of
reset. A write address is issued only when the whole burst's data is
available inside the block. Responses are expected in order (one ID). Any
response other than OKAY is an error of the frame that owns the burst.

APB4 slave
~~~~~~~~~~

Accesses complete with zero wait states. An access to an address that is not
in the register map completes with ``PSLVERR`` high, and a write to it has no
effect. A write to a read-only register or field has no effect and completes
without ``PSLVERR``. Writes honour ``PSTRB`` byte by byte. While the
synchronized reset is asserted ``PREADY`` is low, so an access presented
during or in the first cycles after reset is held and completes once the
internal reset releases.

chirp_tick
~~~~~~~~~~

``chirp_tick`` is synchronous to ``clk``. Each cycle in which it is high
counts as one tick. Ticks are counted while the block is out of reset,
whether or not a frame runs (see Chirp credits).

Reset
~~~~~

``rst_n`` resets the whole block, which has one clock domain. Assertion takes
effect at once. Release is synchronized by two flops, and the port ready
flags are registered behind them, so the ports leave reset on the third
rising edge of ``clk`` after ``rst_n`` rises. While in reset ``PREADY``,
``ARVALID``, ``AWVALID``, ``WVALID``, ``RREADY``, ``BREADY`` and ``irq`` are
low, and ticks are not counted. Registers return to their reset values, and
the contents of the cube, map and flag memories are undefined.

A reset in the middle of a frame abandons all work and every outstanding AXI
transaction. Because ``rst_n`` is the ARESETn of the AXI port, the
interconnect must drop the block's transactions in flight when it is
asserted. To reset the block on a bus that stays live, follow this
procedure:

1. Write CTRL.ABORT.
2. Poll STATUS until DRAIN and BUSY are both 0 and AXI_IDLE is 1, or wait for
   IRQ_STATUS.ABORT. Every burst has then been retired.
3. Assert ``rst_n``.

Registers
---------

============ ============== ====== ================================================
Offset       Name           Access Description
============ ============== ====== ================================================
0x000        ID             RO     ``0x5746_5244``
0x004        VERSION        RO     ``0x0001_0000``
0x008        CTRL           RW     control
0x00C        STATUS         RO     state
0x010        IRQ_STATUS     W1C    interrupt status
0x014        IRQ_ENABLE     RW     interrupt enables, reset 0
0x018        FRAME_ADDR     RW     descriptor address of the next push
0x01C        FRAME_PUSH     WO     pushes a frame
0x020        ERR_INFO       RO     last error
0x024        FRAMES_DONE    RO     frames completed modulo 2^32, reset 0
0x028        CREDITS        RO     chirp credits
0x030        CONST_SIZE     RO     transform limits
0x034        CONST_MEM      RO     memory limits
============ ============== ====== ================================================

Reads of write-only fields return 0. Every other offset is unmapped.

============= ====== =========== ====== ================================================
Register      Bits   Field       Reset  Description
============= ====== =========== ====== ================================================
CTRL          0      ENABLE      0      queued frames start only while set
CTRL          1      ABORT       0      write 1 to abort; reads 0
CTRL          2      CREDIT_CLR  0      write 1 to clear CREDITS; reads 0
CTRL          8      PWR_EN      1      allows clock gating and memory sleep
STATUS        0      BUSY        0      a frame is running or queued, or a status
                                        record waits to be written or for its
                                        response
STATUS        1      DRAIN       0      an abort or error drain is under way
STATUS        2      BLOCK       0      pushes are refused (drain, or ERROR or
                                        ABORT set in IRQ_STATUS)
STATUS        5:4    QLEVEL      0      frames queued and not started (0 to 2)
STATUS        10:8   PASS        0      pass of the running frame (see below)
STATUS        12     AXI_IDLE    1      no AXI burst is outstanding
IRQ_STATUS    0      FRAME       0      a frame completed
IRQ_STATUS    1      ERROR       0      a frame failed and the error was reported
IRQ_STATUS    2      ABORT       0      an abort finished
IRQ_STATUS    3      PUSH        0      a push was refused
FRAME_ADDR    31:3   ADDR        0      descriptor address; bits 2:0 read as 0
ERR_INFO      7:0    CODE        0      error code
ERR_INFO      15:8   FIELD       0      byte offset of the failing descriptor word,
                                        0xFF when the error has no field
ERR_INFO      18:16  PASS        0      pass running when the error is recorded,
                                        which for a late write response can be
                                        a pass after that of its transfer
ERR_INFO      31:24  FRAME       0      bits 7:0 of the failing frame's number
CREDITS       15:0   COUNT       0      ticks not yet taken by a frame
CREDITS       31:16  DEBT        0      ticks owed by a failed frame
CONST_SIZE    3:0    LOG2_NMAX   8      largest N is 256
CONST_SIZE    7:4    LOG2_DMAX   6      largest D is 64
CONST_SIZE    10:8   CMAX        4      largest C
CONST_SIZE    15:12  LOG2_NAMAX  6      largest NA is 64
CONST_SIZE    24:16  DETMAX      256    largest detection list
CONST_MEM     15:0   CUBE        8192   largest cube, samples
CONST_MEM     31:16  MAP         4096   largest map, cells
============= ====== =========== ====== ================================================

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set, and it
changes in the same cycle as the register. Writing 1 to an IRQ_STATUS bit
clears it, and an event in the same cycle as the write leaves the bit set.
A C header with these definitions is in ``sw/wf_rdr_regs.h``.

The PASS values of STATUS and ERR_INFO are:

===== ====================================================
Value Pass
===== ====================================================
0     none (idle, or a descriptor read error or check failure)
1     window table load
2     range pass
3     Doppler pass
4     CFAR and angle passes
5     status record
===== ====================================================

Frames
------

Write FRAME_ADDR, then write any value to FRAME_PUSH with at least one
``PSTRB`` bit set. The push places the address in the frame queue, which
holds 2 frames that have not started. Frames are numbered from 0 in the
order they are accepted, modulo 2^32. A push is refused, and IRQ_STATUS.PUSH
is set, when the queue is full, while an abort or error drain is under way,
or while IRQ_STATUS.ERROR or IRQ_STATUS.ABORT is set. A refused push leaves
the queue unchanged and takes no number. A push acts 2 cycles after the
access phase of its FRAME_PUSH write.

Frames start in order while CTRL.ENABLE is set. One frame runs at a time.
The descriptor of the frame at the head of the queue is read and checked
while the running frame works, so that it can start at once. A frame starts
when the previous frame's status record has its write response (or at once
if no frame runs), and it then leaves the queue. A frame completes when its
status record has an OKAY response. IRQ_STATUS.FRAME is then set and
FRAMES_DONE increments.

Clearing CTRL.ENABLE lets the running frame finish and holds the queue. A queued
frame's descriptor read is requested only while CTRL.ENABLE is set, and a
request already made when ENABLE is cleared still completes, so its AXI read
can follow the clear.

Frame descriptor
----------------

A descriptor is 80 bytes at an 8-byte aligned address. Words are 32-bit
little-endian. Bits not listed are ignored.

====== =========== ====== =========== =================================================
Offset Word        Bits   Field       Description
====== =========== ====== =========== =================================================
0x00   ADC_ADDR    31:0   ADC_ADDR    first sample of chirp 0, channel 0
0x04   CHIRP_PITCH 31:0   CHIRP_PITCH bytes from one chirp to the next
0x08   CHAN_PITCH  31:0   CHAN_PITCH  bytes from one channel to the next
0x0C   SHAPE       3:0    LOG2N       log2 of samples per chirp N, 3 to 8
0x0C   SHAPE       7:4    LOG2D       log2 of chirps per frame D, 3 to 6
0x0C   SHAPE       10:8   C           receive channels, 1 to 4
0x0C   SHAPE       15:12  LOG2RB      log2 of range bins kept RB
0x0C   SHAPE       16     CPLX        complex input (else real)
0x0C   SHAPE       17     TICK        the range pass waits for chirp credits
0x0C   SHAPE       22:20  LOG2NA      log2 of the angle FFT size NA, 3 to 6
0x10   RWIN_ADDR   31:0   RWIN_ADDR   range window table, N entries
0x14   DWIN_ADDR   31:0   DWIN_ADDR   Doppler window table, D entries
0x18   SCALE       7:0    RMASK       range FFT scaling, bit s for stage s
0x18   SCALE       15:8   DMASK       Doppler FFT scaling
0x18   SCALE       23:16  AMASK       angle FFT scaling
0x1C   MAP_ADDR    31:0   MAP_ADDR    map row 0
0x20   MAP_CFG     15:0   PITCH       bytes from one map row to the next
0x20   MAP_CFG     16     MAP16       INT16 map values (else INT8)
0x20   MAP_CFG     17     PERCHAN     one map channel per receive channel (else
                                      the channel sum)
0x20   MAP_CFG     18     CENTRE      zero velocity in the middle of each row
0x20   MAP_CFG     23:20  SHIFT       right shift of the log power
0x24   MAP_LEVEL   15:0   OFFSET      signed offset added after the shift
0x24   MAP_LEVEL   31:16  THRESH      unsigned CFAR threshold in log units
0x28   CFAR        1:0    DIR         1 range, 2 Doppler, 3 both
0x28   CFAR        3:2    MODE        0 cell averaging, 1 greatest of, 2 smallest of
0x28   CFAR        6:4    G           guard cells per side, 0 to 4
0x28   CFAR        9:8    TCODE       training cells per side T = 2 << TCODE
0x28   CFAR        12     PEAK        local peak check
0x2C   DET_ADDR    31:0   DET_ADDR    first detection record
0x30   DET_MAX     8:0    MAXDET      largest number of records written, 0 to 256
0x34   STAT_ADDR   31:0   STAT_ADDR   status record
0x38   CAL0        15:0   CAL0_RE     calibration of channel 0, real part, Q1.15
0x38   CAL0        31:16  CAL0_IM     imaginary part
0x3C   CAL1        31:0               channel 1, as CAL0
0x40   CAL2        31:0               channel 2, as CAL0
0x44   CAL3        31:0               channel 3, as CAL0
0x48                                  reserved, ignored
0x4C                                  reserved, ignored
====== =========== ====== =========== =================================================

In the rest of this document N = 2^LOG2N, D = 2^LOG2D, RB = 2^LOG2RB,
NA = 2^LOG2NA and T = 2 << TCODE. Channels are numbered c = 0 to C - 1,
chirps k = 0 to D - 1, range bins r = 0 to RB - 1 and Doppler bins d = 0 to
D - 1.

Descriptor check
~~~~~~~~~~~~~~~~

Every field is checked when the descriptor is read, before any transfer of
the frame. A frame that fails is not run. When several rules fail, the
lowest code is reported, with FIELD set to the byte offset of the word that
holds the failing field.

====== ============ ======== ==================================================
Code   Name         FIELD    The frame is rejected when
====== ============ ======== ==================================================
0x10   BAD_N        0x0C     LOG2N is below 3 or above 8
0x11   BAD_D        0x0C     LOG2D is below 3 or above 6
0x12   BAD_C        0x0C     C is 0 or above 4
0x13   BAD_RB       0x0C     LOG2RB is below 3, above LOG2N with CPLX, or
                             above LOG2N - 1 without CPLX
0x14   CUBE         0x0C     RB x D x C is above 8192
0x15   MAP          0x0C     RB x D is above 4096
0x16   BAD_NA       0x0C     LOG2NA is below 3 or above 6, or NA is below C
0x17   ALIGN        word     ADC_ADDR, CHIRP_PITCH, CHAN_PITCH, RWIN_ADDR,
                             DWIN_ADDR, MAP_ADDR, PITCH, DET_ADDR or STAT_ADDR
                             is not a multiple of 8 (FIELD names the first of
                             them in this order)
0x18   MAP_PITCH    0x20     PITCH is below 8 D
0x19   CFAR_CFG     0x28     DIR is 0, MODE is 3, or G is above 4
0x1A   CFAR_LINE    0x28     with DIR bit 0, RB is below 2 (G + T) + 1; with
                             DIR bit 1, D is below 2 (G + T) + 1
0x1B   DET_MAX      0x30     MAXDET is above 256
====== ============ ======== ==================================================

Memory layouts
--------------

ADC samples
~~~~~~~~~~~

Sample n of chirp k and channel c starts at byte
``ADC_ADDR + k CHIRP_PITCH + c CHAN_PITCH + n b``, where b is 2 for real
input and 4 for complex input. A real sample is one INT16. A complex sample
is the INT16 in-phase part I followed by the INT16 quadrature part Q, so I
sits in the lower half of the 32-bit word. The block reads the N samples of
one chirp and channel, ``N b`` bytes, as one contiguous region, and it never
reads outside these regions. Pitches are unsigned and addresses wrap modulo
2^32.

Window tables
~~~~~~~~~~~~~

Each table is an array of unsigned 16-bit Q1.15 values, entry 0 first and
four entries to a 64-bit word, entry 0 in the least significant halfword.
The range table has N entries at RWIN_ADDR and the Doppler table D entries
at DWIN_ADDR. Both are read at the start of every frame. A value of 32768
is a gain of 1, and values up to 65535 (a gain just below 2) are allowed.

Map
~~~

The map has RB rows, one per range bin, of D pixels. Pixel x of row r is one
64-bit word at ``MAP_ADDR + r PITCH + 8 x``. The word holds one map channel
(the channel sum) or C map channels (PERCHAN), channel 0 in the least
significant byte with MAP16 clear, or in the least significant halfword with
MAP16 set. Unused bytes of the word are 0. This is the NPU's feature map
layout with a pixel pitch of one word and a row pitch of PITCH / 8 words.

Without CENTRE, pixel x holds Doppler bin d = x. With CENTRE, pixel x holds
Doppler bin ``d = x XOR D/2``, so zero velocity is at x = D/2 and the most
negative velocity at x = 0.

The block writes every word of every row exactly once per frame and nothing
between rows.

Detection records
~~~~~~~~~~~~~~~~~

Record i is one 64-bit word at ``DET_ADDR + 8 i``, for i from 0 to the number
written minus 1.

====== ========= =================================================================
Bits   Field     Description
====== ========= =================================================================
7:0    RANGE     range bin r, unsigned
15:8   DOPPLER   signed Doppler bin: d for d below D/2, else d - D
23:16  ANGLE     signed angle bin: b for b below NA/2, else b - NA
31:24            0
47:32  POWER     log power of the cell, ``L(r, d)`` (see Arithmetic)
63:48  MARGIN    signed margin above the noise estimate (see CFAR)
====== ========= =================================================================

Status record
~~~~~~~~~~~~~

The status record is 32 bytes at STAT_ADDR, written as one burst of 4 beats,
or as two bursts when it crosses a 4 KiB boundary.
Words are 32-bit little-endian.

====== ============ ==========================================================
Offset Field        Description
====== ============ ==========================================================
0x00   FRAME        frame number
0x04   FOUND        bits 15:0, detections found
0x04   WRITTEN      bits 31:16, detection records written
0x08   SAT          saturations counted in the frame, held at 2^32 - 1
0x0C   CODE         0 (the frame completed)
0x10   CYC_RANGE    cycles from the frame's start to the end of its range pass
0x14   CYC_DOPPLER  cycles to the end of its Doppler pass
0x18   CYC_CFAR     cycles to the end of its CFAR pass
0x1C   CYC_ANGLE    cycles to the end of its angle pass
====== ============ ==========================================================

A frame starts in the cycle in which its first window table read is
requested. Its ARVALID follows the start by 3 cycles when no other read
waits. The range pass ends when its last cube write is done, the Doppler
pass when its last map row has been handed to the write engine, the CFAR
pass when its last cell has been tested, and the angle pass when its last
detection record has been handed to the write engine or when the CFAR pass
ends, whichever is later. An end is counted in the cycle in which the unit
that sees it reports it, which can follow the event by a few pipeline cycles
(up to G + T + 17 for the CFAR pass).

Passes
------

A frame runs in this order: window table load, range pass, Doppler pass,
CFAR pass with the angle pass beside it, status record. Each pass starts
after the previous one has ended, except the angle pass, which starts with
the CFAR pass and takes the detections as they are found.

Window table load
~~~~~~~~~~~~~~~~~

The block reads the range table (N / 4 words) and then the Doppler table
(D / 4 words).

Range pass
~~~~~~~~~~

For k from 0 to D - 1 and, within each chirp, c from 0 to C - 1, the block
reads the N samples of chirp k, channel c, windows them with the range table
(sample n with entry n), and computes their N-point FFT with RMASK. A real
sample enters the window as I with Q = 0. Output bin r, for r below RB, is
written to the cube as sample ``X(c, k, r)``. Bins at or above RB are
dropped.

With TICK set, the reads of chirp k are requested only after the frame has
taken a chirp credit for it (see Chirp credits).

Doppler pass
~~~~~~~~~~~~

For r from 0 to RB - 1 and, within each range bin, c from 0 to C - 1, the
block windows the D samples ``X(c, k, r)`` with the Doppler table (chirp k
with entry k), computes their D-point FFT with DMASK, and writes output bin
d back to the cube as ``Y(c, d, r)``, in place of ``X(c, d, r)``.

From the same outputs it forms the power ``P(c, r, d) = I^2 + Q^2`` and the
sum over channels ``S(r, d)``, writes the log power ``L(r, d) = log2q(S(r,
d))`` to the map memory, and writes the map row of range bin r (see Map
values). Row r is handed to the write engine once all its channels have been
transformed, and rows are written in order.

CFAR pass
~~~~~~~~~

The CFAR pass tests every cell of ``L`` (see CFAR). With DIR bit 0 set, a
first sweep runs along range for each Doppler bin (d outer, r inner). With
DIR bit 1 set, or with DIR = 1 to read out the flags, a second sweep runs
along Doppler for each range bin (r outer, d inner). Detections leave the
second sweep in order of r, then d.

Angle pass
~~~~~~~~~~

Of the detections found, the first MAXDET in order get an angle and a
record. For each, the block takes ``Y(c, d, r)`` for c from 0 to C - 1,
multiplies each by its channel's calibration coefficient, pads the C values
with NA - C zeros and computes their NA-point FFT with AMASK. The output bin
b with the largest ``re^2 + im^2`` is the angle bin, the lowest b on a tie.
The record is then written. Detections beyond MAXDET are counted in FOUND but
get neither an angle nor a record.

Status record
~~~~~~~~~~~~~

Once the angle pass has ended and every earlier write of the frame has its
response, the block writes the status record.

Arithmetic
----------

All values are two's complement integers. ``x >> k`` shifts right with sign
extension (floor division by 2^k). ``sat16(x)`` limits x to -32768 to 32767,
and ``sat8(x)`` to -128 to 127. Each time sat16 changes a value in the window
multiply, the calibration multiply or the FFT, the frame's SAT count
increments by one (the real and imaginary parts count separately).

Window multiply
~~~~~~~~~~~~~~~

A sample value x (INT16) and a window entry w (unsigned 16-bit) give
``sat16((x w + 2^14) >> 15)``. Complex samples are windowed part by part with
the same entry. The Q part of a real sample stays 0.

Calibration multiply
~~~~~~~~~~~~~~~~~~~~

A sample (I, Q) and a coefficient (cr, ci), both Q1.15, give

* re = ``sat16((I cr - Q ci + 2^14) >> 15)``
* im = ``sat16((I ci + Q cr + 2^14) >> 15)``

with the products and sums formed exactly. The padding zeros are not
multiplied.

FFT
~~~

An M-point transform (M = 2^m, m = 3 to 8) works on a complex INT16 array x
of M samples in input order and is built from radix-2 decimation-in-frequency
butterflies, grouped in pairs of stages (radix 2^2) with a plain radix-2
stage first when m is odd. Stages are numbered s = 0 to m - 1 from the
input, and bit s of the scaling mask belongs to stage s. Mask bits at or
above m are ignored.

A butterfly of stage s with span L takes a = x[i] and b = x[i + L] and forms
u = a + b and v = a - b exactly, then applies the scaling of stage s to each
real and imaginary part of u and v:

* mask bit s set: ``sat16((p + 1) >> 1)`` (only p = 65535 saturates)
* mask bit s clear: ``sat16(p)``

The rotation ``-j v`` replaces (re, im) by ``(im, sat16(-re))``.

A twiddle multiply of v by ``W(k)``, an entry of the twiddle table, gives

* re = ``sat16((v.re W.re - v.im W.im + 2^14) >> 15)``
* im = ``sat16((v.re W.im + v.im W.re + 2^14) >> 15)``

and is skipped, leaving v unchanged, when k is 0. The twiddle table has 256
entries, for k from 0 to 255:

* ``W(k).re = min(32767, round(32768 cos(2 pi k / 256)))``
* ``W(k).im = min(32767, round(-32768 sin(2 pi k / 256)))``

where round is to the nearest integer (no entry lies halfway). It is a
generated constant table in the RTL (``rtl/rdr/wf_rdr_twiddle.v``, from
``dv/rdr/model/gen_twiddle.py``).

The stages, in order:

1. If m is odd, stage 0 has span L = M / 2. For i from 0 to L - 1, the
   butterfly of x[i] and x[i + L] writes u to x[i] and v times
   ``W(i 256 / M)`` to x[i + L].
2. Each following pair of stages s and s + 1 starts with span L = M >> (s + 1)
   and works on blocks of 2L samples. Stage s: in every block, for i from 0
   to L - 1, the butterfly of positions i and i + L writes u to position i
   and v to position i + L, with v replaced by ``-j v`` when i is at least
   L / 2. Stage s + 1: in every half block of L samples, for i from 0 to
   L / 2 - 1, the butterfly of positions i and i + L / 2 writes u and v back
   to them. Then every sample at position p of its block is multiplied by
   ``W(e 128 / L)`` with ``e = (h + 2 q) i2``, where ``h = 1`` when p is at
   least L, ``q = 1`` when ``p mod L`` is at least L / 2, and
   ``i2 = p mod (L / 2)``. In the last pair L is 2, so e is 0 and no twiddle
   multiply is done.

After the last stage, position t of x holds bin ``bitrev_m(t)``, where
``bitrev_m`` reverses the m low bits. The block emits the outputs in
position order t = 0 to M - 1 and places each at its bin's address, so no
reorder buffer exists.

With every scaling bit set and no saturation counted, every real and
imaginary part of bin f is within m + 2 of the exact value
``DFT(x)[f] / M``. The reference model's self-test checks this bound on
random inputs against NumPy's floating-point FFT.

Power and log power
~~~~~~~~~~~~~~~~~~~

``P = I^2 + Q^2`` is exact (at most 2^31). ``S(r, d)`` is the exact sum of
``P(c, r, d)`` over the C channels (at most 2^33).

``log2q(x)`` of an unsigned x below 2^34 is 0 for x = 0. Otherwise, with e
the position of the leading one (``2^e <= x < 2^(e+1)``) and f the six bits
below it (``(x << 6) >> e`` minus 64, with the shift taken on the exact
value), ``log2q(x) = 256 e + FRAC[f]``, where
``FRAC[f] = floor(256 log2(1 + f / 64) + 0.5)`` for f from 0 to 63. The
result is a 16-bit unsigned number in units of 1/256 of a binary order of
magnitude (about 0.0118 dB of power), at most 8701. FRAC is a generated
constant table in the RTL (``rtl/rdr/wf_rdr_log2.v``, from
``dv/rdr/model/gen_log2.py``).

Map values
~~~~~~~~~~

A log power L gives the map value ``sat8((L >> SHIFT) + OFFSET)``, or sat16
with MAP16, where OFFSET is signed. The summed map uses ``L(r, d)``.
PERCHAN uses ``log2q(P(c, r, d))`` for map channel c. Map value saturation
is not counted in SAT.

CFAR
~~~~

A sweep along one direction treats each line (the cells of one Doppler bin
along range, or of one range bin along Doppler) on its own. For the cell
under test at position j of a line of length n:

* The lagging window holds positions j - G - T to j - G - 1, the leading
  window positions j + G + 1 to j + G + T.
* Along Doppler, positions are taken modulo n, so both windows are always
  complete. Along range, a window that reaches outside 0 to n - 1 is
  incomplete.
* ``SL`` and ``SR`` are the exact sums of L over the lagging and leading
  windows, and ``ML = SL >> log2 T``, ``MR = SR >> log2 T`` their means.
* With both windows complete, the noise estimate Z is
  ``(SL + SR) >> (log2 T + 1)`` for cell averaging, ``max(ML, MR)`` for
  greatest of and ``min(ML, MR)`` for smallest of. With one window complete,
  Z is its mean, in every mode. The line length check guarantees that at
  least one window is complete.
* The cell passes when ``L(j) >= Z + THRESH`` and, with PEAK, when L(j) is
  not below either neighbour L(j - 1) and L(j + 1) along the line. Along
  range a neighbour outside the line is not compared. Along Doppler the
  neighbours wrap.

A cell is detected when it passes the sweep along range (DIR = 1), the sweep
along Doppler (DIR = 2), or both (DIR = 3). MARGIN is ``L - Z`` of the
Doppler sweep with DIR bit 1 set, and 0 with DIR = 1.

The sweep along range stores one flag per cell in the flag memory, which
the sweep along Doppler reads back.

Chirp credits
-------------

CREDITS.COUNT counts ticks that no frame has taken yet. A tick first pays
CREDITS.DEBT if it is not 0 (DEBT decrements), and otherwise increments
COUNT. A frame with TICK set takes one credit before the reads of each of
its chirps: chirp k is read only after COUNT has been decremented for it,
so it is processed after k + 1 ticks have arrived for this frame. Ticks
that arrive early for the next frame stay in COUNT.

When a frame with TICK set fails or is aborted after taking credits for k
of its D chirps (k = 0 to D), the D - k ticks it will not take are removed:
as many as possible from COUNT, and the rest added to DEBT, so that the ticks
of those chirps still to arrive are absorbed. Errors and aborts never clear
COUNT or DEBT otherwise. A frame that fails its descriptor check or is
discarded from the queue takes and removes nothing.

CTRL.CREDIT_CLR sets COUNT and DEBT to 0, for use when you restart the front
end. CREDIT_CLR acts in the cycle after the access phase of its write: earlier
ticks are cleared, a tick in that cycle is lost, and later ticks count. A
tick that would take COUNT above 65535 leaves it at 65535 and is an error
(CREDIT_OVF) of the running frame, or, with no frame running, an error
reported at once with FRAME the number the next accepted push would take.

Errors, abort and interrupts
----------------------------

========= ============ =====================================================
Code      Name         Cause
========= ============ =====================================================
0x01      RD_ERR       a read response other than OKAY
0x02      WR_ERR       a write response other than OKAY
0x03      ABORT        CTRL.ABORT written
0x04      CREDIT_OVF   chirp credit overflow
0x10-0x1B descriptor   see Descriptor check
========= ============ =====================================================

Every error belongs to the frame that caused it. A read error on a
descriptor read, and a failed descriptor check, mark the queued frame as
failed. The running frame goes on to complete with its status record, and
the failed frame is reported when it would have started.

An error of the running frame (a read or write error of its own bursts, or a
credit overflow) stops it. The block issues nothing more for it, retires
every outstanding burst (write bursts already addressed send all their
beats, and read bursts deliver all their beats, which are dropped), clears
every engine, FIFO and counter of the frame, settles the chirp credits and
discards the queued frames. No status record is written for a failed
frame.

When either kind of error is reported, ERR_INFO is written and
IRQ_STATUS.ERROR is set. The queued frames are discarded, and pushes are
refused until software clears IRQ_STATUS.ERROR and IRQ_STATUS.ABORT.

Writing CTRL.ABORT takes the same path and reports ABORT with the pass of
the running frame, and IRQ_STATUS.ABORT is set instead of ERROR. A status
record already addressed when the abort arrives is written, but its frame
does not complete. An abort while idle sets IRQ_STATUS.ABORT within 8
cycles. With no frame running, ERR_INFO.FRAME of an abort names the oldest
queued frame, or with an empty queue the number the next accepted push would
take.

Map rows, detection records and the status record of one frame complete in
that order: the Doppler pass hands its last map row to the write engine
before the angle pass hands over its first record, responses return in
order, and the status record is addressed only after every earlier write of
the frame has its response. A frame's first window table read is requested
only after the previous frame's status record has its response, so the
transfers of two frames never interleave. The descriptor read of the next
frame is the one exception, and it may be issued while the running frame
works.

Where requests meet
-------------------

================================== ============================================
Case                               Outcome
================================== ============================================
FRAME_PUSH and a frame start in    the frame that starts is the oldest; the
the same cycle                     push is judged against the queue after the
                                   start
A push to a full queue             refused, IRQ_STATUS.PUSH set, queue kept
A push during a drain, or while    refused, IRQ_STATUS.PUSH set
ERROR or ABORT is pending
W1C and a new event on one bit     the bit stays set
A tick and a credit taken in one   both apply
cycle
A tick when CREDIT_CLR acts        COUNT and DEBT are 0 and the tick is lost
ABORT while idle                   IRQ_STATUS.ABORT is set within 8 cycles
ABORT during an error drain        the drain completes as an abort (ABORT set,
                                   ERROR not set)
ABORT in the cycle of a frame's    the frame completes (FRAMES_DONE and
last status response               IRQ_STATUS.FRAME), then the abort drain runs
An error response during a drain   no further effect
A credit overflow during a drain   no further effect (COUNT stays at 65535)
A push in the cycle in which a      refused, IRQ_STATUS.PUSH set, because the
queued frame's descriptor failure  report blocks pushes from that cycle
is reported
ABORT in the cycle in which a      the abort is reported and the queue is
queued frame's descriptor failure  discarded; the descriptor failure is not
is reported                        reported
CREDIT_CLR in the cycle of a       COUNT and DEBT are 0; the settle of the
credit settle                      failed frame is lost
APB access during reset            held with PREADY low until the reset releases
The map, detection list, status    the writes land in the order given above;
record and the frame's inputs      the block reads inputs only in the window
overlap in SoC memory              load and range passes, so you must keep the
                                   regions disjoint for a defined result
Cube, map and flag memory          each is used by one pass at a time, one
                                   read and one write per cycle in different
                                   cube banks
================================== ============================================

Power
-----

With CTRL.PWR_EN set, every unit other than the registers and the sequencer
runs on its own clock gate, open only while it has work. Cube banks that the
frame's cube does not reach, the map memory outside the Doppler and CFAR
passes, and the flag memory outside the CFAR pass sleep with their clock
gated and their inputs held. Gating and sleep never change a result. With
PWR_EN clear every gate stays open.

Performance
-----------

Every pass streams one sample or one cell per cycle once it runs. The cycle
model of the reference model predicts CYC_RANGE, CYC_DOPPLER, CYC_CFAR and
CYC_ANGLE from these rules, at AXI latency 40 with 20% random backpressure:

========================= ==================================================
Pass                      Cycles
========================= ==================================================
Window table load         N / 4 + D / 4 beats, one read latency
Range pass                D C N samples at one per cycle, or the AXI read
                          rate if lower (real input: 4 samples per beat,
                          complex: 2), or the chirp credits, plus the FFT
                          latency
Doppler pass              RB C D samples at one per cycle, plus the FFT
                          latency, plus any wait for a free map row buffer
CFAR pass                 RB D cells along range when DIR bit 0 is set, then
                          RB (D + 2 (G + T)) cells along Doppler with DIR
                          bit 1 set, or RB D cells with DIR = 1
Angle pass                NA cycles per record, and at most one tail (NA, the
                          FFT latency and one write latency) after the last
                          detection arrives
========================= ==================================================

The FFT latency, from the first input sample of an M-point transform to its
first output, is M plus at most 40 cycles. The map row buffer holds two rows.
The columns of range bin r start only once the write engine has taken the
last beat of row r - 2, which it takes at up to one beat per cycle after the
row is handed over. The Doppler pass therefore waits when the Doppler FFT
latency plus D cycles exceed the C D cycles of one row (always with C = 1
or 2), and when the write channel takes longer for one row (D beats) than
the pass takes to compute it.

A reference frame of complex input with N = 64, RB = 64, D = 32 and C = 4,
CFAR with G = 2 and T = 8 in both directions, completes its range, Doppler,
map and CFAR passes within 32,768 cycles.
