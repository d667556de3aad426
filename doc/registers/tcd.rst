Telecommand demodulator registers
=================================

The telecommand demodulator block sits at block 6 of the register map. Configuration words 0 to
15 belong to commit group 5 and are written to the shadow copy, then committed. The demodulator
takes a commit at a symbol boundary, that is, at the first 1 Msps sample of a new symbol. It takes
it on the next clock instead while it is idle: while EN is clear in the active or the new CTRL
word, and while the active settings are out of range (a zero symbol-rate word is out of range).
Words 12 to 15 belong to the group but are unused (they read back as written and should be written
as zero), and words 16 to 31 are reserved. Status words are read live.

Every configuration word resets to zero, which leaves the demodulator disabled and its outputs
low. The loop integrators hold frequency words, so a commit of new coefficients while the loops
run is bumpless. A commit that sets EN from 0 starts both NCOs at phase zero with empty
integrators, and clears the counters of status words 6, 7 and 11. The demodulator starts one
clock after the commit is taken.

Configuration words
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 64

   * - word
     - name
     - bits
     - meaning
   * - 0
     - CTRL
     - 0
     - EN. Enables the demodulator. Clearing it stops both NCOs at phase zero, drops bit lock
       without evt_loss, pulls ``tc_bit`` and ``tc_clk`` low at once and clears the loops. Bits
       already in the FIFO still drain.
   * -
     -
     - 1
     - AID_EN. Adds the carrier aid (``cpll_freq`` times SC_AID) to the subcarrier word.
   * -
     -
     - 15:8
     - LOCK_CNT. Passing lock windows in a row that declare bit lock (0 and 1 both mean one).
   * -
     -
     - 23:16
     - LOSS_CNT. Failing lock windows in a row that drop bit lock (0 and 1 both mean one).
   * -
     -
     - 27:24
     - AMP_SHIFT. The Costas and symbol amplitude filters move by 2^-AMP_SHIFT of the difference
       per update. Each filter is loaded from one full dump after EN is set, after the carrier
       returns and when a signal comes in on an estimate that followed noise.
   * - 1
     - SC_FREQ_LO
     - 31:0
     - Nominal subcarrier word, bits 31:0.
   * - 2
     - SC_FREQ_HI
     - 7:0
     - Nominal subcarrier word, bits 39:32. Unsigned, 2^40 per 64 MHz, so 17179.869 per Hz
       (16 kHz is 274877907).
   * - 3
     - SYM_FREQ_LO
     - 31:0
     - Nominal symbol-rate word, bits 31:0.
   * - 4
     - SYM_FREQ_HI
     - 7:0
     - Nominal symbol-rate word, bits 39:32. Unsigned, 17179.869 per bit/s (1 kbit/s is
       17179869).
   * - 5
     - SC_AID
     - 23:0
     - Subcarrier aid ratio, signed, LSB 2^-32: subcarrier frequency over uplink carrier
       frequency (64 kHz on 7.2 GHz is 38177).
   * - 6
     - COSTAS_K1
     - 15:0, 21:16
     - Costas proportional gain: mantissa m (unsigned) and shift s, for a gain of m 2^(16 - s)
       subcarrier-word LSB per radian of error per update. The numerics section gives the loop
       equations and an example.
   * - 7
     - COSTAS_K2
     - 15:0, 21:16
     - Costas integral gain, in the same form.
   * - 8
     - DTTL_K1
     - 15:0, 21:16
     - DTTL proportional gain, m 2^(16 - s) symbol-word LSB per symbol of timing error per
       update.
   * - 9
     - DTTL_K2
     - 15:0, 21:16
     - DTTL integral gain, in the same form.
   * - 10
     - LOCK_THR
     - 15:0
     - THR. Bit-lock threshold, unsigned, LSB 2^-16 (0x4000 is 0.25).
   * -
     -
     - 19:16
     - LOCK_WIN. A lock window is 2^LOCK_WIN symbols. Values above 8 act as 8.
   * -
     -
     - 23:20
     - EBN0_WIN. The Eb/N0 estimate is taken over 2^EBN0_WIN symbols. Values below 4 act as 4
       and values above 12 act as 12.
   * - 11
     - AMP_FLOOR
     - 23:0
     - Floor of both amplitude estimates used for the reciprocals, in dump LSB. Values below 64
       act as 64. A dump LSB is the arm-sample LSB times 2^-sd, as the numerics section gives it
       (about the square root of the symbol length).

Status words
------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 16 60

   * - word
     - name
     - bits
     - meaning
   * - 32
     - STATE
     - 0, 1, 2
     - EN as used, bit lock (``tc_lock``), and RANGE (the active settings are out of range, so
       the demodulator is held idle). STATE reads 0x00000004 in core reset and with the reset
       configuration, because a zero symbol-rate word is out of range.
   * -
     -
     - 3, 4
     - SYM_LOCK (the symbol-timing test of the lock detector passes) and SC_PASS (the last lock
       window passed the subcarrier test with ``cpll_lock`` high).
   * -
     -
     - 15:8, 23:16
     - Passing windows in a row while bit lock is low, and failing windows in a row while it is
       high. Each reads 0 otherwise.
   * - 33, 34
     - SC_FREQ_LO, SC_FREQ_HI
     - 31:0, 7:0
     - Subcarrier word now in use, nominal plus aid plus loop.
   * - 35, 36
     - SYM_FREQ_LO, SYM_FREQ_HI
     - 31:0, 7:0
     - Symbol-rate word now in use, nominal plus loop.
   * - 37
     - EBN0
     - 15:0, 31
     - Eb/N0 estimate of the last complete window, signed, LSB 2^-8 dB, and VALID (a window has
       completed since EN was set). A window without measurable noise reads 0x7FFF.
   * - 38
     - BITS
     - 31:0
     - Bits that entered the outputs since EN was set, wrapping.
   * - 39
     - DROPS
     - 15:0
     - Bits dropped at a full FIFO since EN was set, saturating at 0xFFFF.
   * - 40
     - FIFO
     - 4:0
     - Soft bits now in the FIFO (0 to 16).
   * - 41
     - AMPLITUDE
     - 23:0
     - Symbol amplitude estimate, unsigned, dump LSB.
   * - 42
     - LOCK_METRIC
     - 23:0
     - Sum of abs(I) minus abs(Q) over the last lock window divided by its length (rounded
       toward minus infinity), signed, dump LSB.
   * - 43
     - EVENTS
     - 7:0, 15:8, 23:16
     - Bit-lock gains, bit-lock losses and saturations since EN was set, each saturating at 255.

Operation
---------

The input is Q of the carrier wipe-off at 8 Msps. A 3-stage CIC decimates it by 8 to 1 Msps. The
subcarrier NCO and the symbol NCO advance on every clock. At each 1 Msps sample the subcarrier
phase gives the I arm (sample times sine) and the Q arm (sample times cosine).

The Costas detector integrates both arms over segments that never cross a symbol boundary. A
segment ends at the end of its symbol or after 1024 samples, whichever comes first, so at rates
above 977 bit/s a segment is one whole symbol. The detector output is sign(I) times Q over the
Costas amplitude estimate, close to the sine of the subcarrier phase error.

The symbol dump integrates the I arm over the symbol, a second dump integrates it from mid-symbol
to mid-symbol, and a third integrates the Q arm over the symbol for the lock detector. At each
symbol boundary the DTTL error is the mid-symbol dump times half the difference of the signs of
the two symbols around it, over the symbol amplitude estimate. The soft bit is the symbol dump
over the amplitude estimate, times 8, rounded and limited to plus or minus 31.

A lock window ends every 2^LOCK_WIN symbols. It passes when the sum of abs(I) minus abs(Q) over
its symbol dumps is at least THR times the sum of abs(I) plus abs(Q), ``cpll_lock`` is high, and
symbol timing is locked: the mean magnitude of the DTTL error on the transitions of the window is
at most 5/16 symbol while bit lock is low and at most 5/8 while it is high. LOCK_CNT passing
windows in a row set bit lock and raise evt_lock. LOSS_CNT failing windows in a row, or
``cpll_lock`` low, clear bit lock and raise evt_loss. The interface specification gives the
false-lock and miss probabilities of both tests.

While ``cpll_lock`` is low both loops hold their integrators and run their NCOs at the nominal word
plus the aid plus the integrator. After EN is set and after the carrier returns, each loop loads
its amplitude estimate from its first full dump and starts updating once the reciprocal of that
estimate is ready. At high SNR the Costas loop's first errors then step the subcarrier phase directly.

evt_sat is raised when a loop integrator, a proportional term, an NCO word or a dump hits its
limit. evt_fifo_ovf is raised for each dropped bit.

We recommend a Costas noise bandwidth of about 1 percent of the bit rate and a DTTL bandwidth of
about 0.1 percent, THR = 0x4000, LOCK_WIN = 4, LOCK_CNT = 4, LOSS_CNT = 4 and AMP_SHIFT = 6. The
numerics section gives the gain formulas and an example. The amplitude estimate then averages
about 64 symbols, and the soft bits lose about 0.1 dB of SNR against 0.4 dB at AMP_SHIFT = 3 (at
32 kbit/s and 7.3 dB). A smaller AMP_SHIFT follows level changes faster at low bit rates.

Bit lock waits for the DTTL to pull in, so with a narrow DTTL it rises later than the
subcarrier test alone would allow (STATE.SC_PASS shows that test). At 32 kbit/s a DTTL of 32 Hz
pulls in from a timing error of half a symbol in some tens of milliseconds. Software that wants
bit lock sooner acquires with a DTTL of about 1 percent of the bit rate and commits the narrow
DTTL after bit lock.

Below 977 bit/s a Costas segment is 1024 samples, a fraction of the symbol, so the detector works
at a segment SNR well below Eb/N0 (at 4 bit/s about 24 dB below) and loses much of its gain to
decision errors of sign(I). There the carrier aid must carry the Doppler, and the Costas bandwidth
must be narrow: below about 0.02 Hz at 4 bit/s for a phase jitter within the 0.5 dB budget. Such a
loop pulls in over tens of seconds, so software should acquire with a wider setting (for example
1 Hz) and commit the narrow one after bit lock. The loss at 4 bit/s has not been measured
directly; at 7 dB with the recommended loops the numerics section estimates it at 0.20 dB on 2 kHz
and 0.22 dB on 64 kHz from the measured loop jitter.
