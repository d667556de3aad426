Carrier PLL numerics
====================

The carrier loop is a third-order PLL closed around the 40-bit uplink NCO. The wipe-off output is
summed over a dump of 2^d samples (d from 3 to 13, so updates run from 1 MHz down to 977 Hz), a sine
detector turns each dump into a phase error, and the loop filter turns that error into a new NCO
frequency word. Every word goes through the apply latency of 48 clocks before the NCO uses it. We
give the coefficient formula first, because a bench needs it, and then every rounding point and
accumulator width.

Units
-----

.. list-table::
   :header-rows: 1

   * - quantity
     - unit
   * - frequency word F
     - 64 MHz / 2^40 = 58.2 uHz per LSB, signed 40 bits
   * - NCO phase
     - 2^-40 cycle per LSB, unsigned 40 bits
   * - wipe-off sample
     - signed 16 bits, same scale as the AGC output
   * - dump I and Q
     - sum of 2^d wipe-off samples times 2^(8-d), signed 24 bits, so one wipe-off LSB is 256
       dump LSB whatever d is
   * - phase error e
     - signed 24 bits, LSB 2^-16 rad (the detector saturates at 128 rad)
   * - frequency integrator f
     - frequency word with 32 fraction bits, 72 bits in all
   * - rate integrator r
     - frequency word per dump with 32 fraction bits, 56 bits in all

Loop filter and coefficients
----------------------------

After each dump the filter computes, in this order,

.. code-block:: text

   word = round(f + K1 e)
   f    = f + K2 e + r
   r    = r + K3 e

where K1, K2 and K3 are in frequency-word LSB per radian of phase error and the word is taken with
the values of f and r from before the update. The word leaves as cpll_freq_new 15 clocks after the
clock of the last sample of the dump and is loaded by cpll_apply 48 clocks after that, so the NCO
runs on it from the 64th clock after the dump boundary until the next word. The integrators hold physical quantities, so a new set of coefficients
takes effect without a step in frequency or rate.

We take the loop shape of the usual third-order tracking loop, with an open-loop gain of
(b w0 s^2 + a w0^2 s + w0^3) / s^3, a = 1.1, b = 2.4 and w0 = B_L / 0.7845, where B_L is the
one-sided loop noise bandwidth in Hz. With the dump period T = 2^d x 125 ns and the NCO gain
k_n = 2 pi x 64 MHz / 2^40 = 3.657e-4 rad/s per LSB, the gains are

.. code-block:: text

   K1 = b w0 / k_n
   K2 = a w0^2 T / k_n
   K3 = w0^3 T^2 / k_n

Each coefficient register holds a 16-bit unsigned mantissa m and a 6-bit shift s, and the loop
uses K = m x 2^(16 - s) words per radian (the 2^16 is the phase error scale). To load a gain K we
compute

.. code-block:: text

   k = K x 2^-16
   s = floor(log2(65535 / k)), limited to 0 .. 63
   m = round(k x 2^s)

The script ``dv/unit/cpll/cpll_coeffs.py`` does this for a bandwidth and d. Some examples:

.. list-table::
   :header-rows: 1

   * - B_L, d
     - K1 word
     - K2 word
     - K3 word
   * - 3 kHz, 3
     - 0x0007bf75
     - 0x0010abcf
     - 0x001898e8
   * - 3 kHz, 6
     - 0x0007bf75
     - 0x000dabcf
     - 0x001298e8
   * - 1 kHz, 3
     - 0x0009ff46
     - 0x001398b8
     - 0x001db539
   * - 300 Hz, 6
     - 0x000a992a
     - 0x0014dbeb
     - 0x001c9c93
   * - 10 Hz, 10
     - 0x000fa360
     - 0x001afa38
     - 0x0023be06

K1 does not depend on d, K2 scales with 2^d and K3 with 4^d. We keep B_L T below 0.05, where the
discrete loop stays within a few percent of the continuous one. That allows 3 kHz up to d = 6 and
300 Hz up to d = 10.

The pull-in set should be a wide loop, for example 2 kHz at d = 3, which pulls in from half an
acquisition bin (244 Hz) within a few milliseconds. Note that a third-order loop answers a
frequency step with a large, slowly decaying excursion of the rate integrator (a 150 Hz step in a
1 kHz loop swings the rate by about 100 kHz/s and rings for about 10 ms), so a narrow loop should
only be used as the tracking set.

Dump length change
^^^^^^^^^^^^^^^^^^

The rate integrator holds words per dump, so it is rescaled when d changes: r is shifted left by
the increase of d (with saturation) or right by the decrease (rounded half to even). The
coefficient set is latched on the last clock of every dump, so the update of the last dump of the
old length still uses the old set, and the new set starts with the first dump of the new length.
This also holds for a commit, which lands on the same boundary edge. Because each dump is scaled
by 2^-d, the detector gain, the amplitude estimate and the lock detector do not move when d
changes.

Coefficient change
^^^^^^^^^^^^^^^^^^

The rate integrator of a wide loop is noisy. In a 3 kHz loop at 20 dB loop SNR it wanders by
about 200 kHz/s, and a 300 Hz loop that takes this value over sees a rate step that slips cycles.
The filter therefore keeps a running average of r over about 2^16 samples (8.2 ms), updated after
every dump as ra = ra + round((r - ra) / 2^(16 - d)) and rescaled with r when d changes. When
the coefficients in use differ from those of the previous update (a commit, or the change from
the pull-in set to the tracking set), r is loaded from ra. Under a steady ramp ra equals r, so
the load changes nothing. A preset clears both.

Note that this hand-over is only clean once the pull-in set has settled. With a = 1.1 and b = 2.4
the closed loop has a real pole at -2.10 w0 and a pole pair at -0.149 w0 +- j 0.673 w0 (damping
0.21), which in a 1 kHz loop rings at 137 Hz and decays with a time constant of 5.3 ms. A random
starting phase swings f by a few hundred hertz and r by up to about 100 kHz/s, and two lock
windows of 2^14 samples can pass while the ring is still well above 10 Hz. Since ra starts from
zero at a preset, a load 4 ms after it also gives only about 40 % of a steady rate. The tracking
set then starts with the remaining frequency and rate error and works it off at its own, slower
pace (a 300 Hz set decays with 18 ms).

Phase detector
--------------

The detector output is e = Q / A, with A the amplitude estimate clamped from below at AMP_FLOOR
(and at 1). We get it without a divide on the sample path. A is normalized by its leading zero
count n so that A 2^n lies in [2^23, 2^24), and a sequential divider forms the reciprocal
R = floor(2^47 / (A 2^n)), limited to 2^24 - 1. The divider restarts as soon as it finishes, so R
follows A within one divide (49 clocks). The loop multiplier then gives e = round(Q R 2^(n-31)),
saturated to 24 bits. The relative error of R is below 2^-23.

The amplitude filter runs once per dump on I of the dump with 16 extra fraction bits,
A16 = A16 + round((I 2^16 - A16) / 2^a), and A is A16 rounded to the dump LSB. A carrier of
amplitude c wipe-off LSB gives A = 256 c in lock. Before lock A is near zero and the floor sets
the detector gain, so the floor should be about half the expected carrier amplitude. Then the
gain before lock is at most twice the gain in lock, which a third-order loop tolerates, whereas
a lower gain could make it unstable.

Multipliers
-----------

The loop filter owns exactly one multiplier (25 x 26 bits, three stages) and uses it four times
per dump: Q R, K1 e, K2 e and K3 e. The lock detector owns one slow multiplier (17 x 34 bits)
used three times per window, and the false-lock detector owns one (18 x 18 bits) on a fixed
64-clock schedule per 1 Msps sample. The wipe-off uses one 16 x 16 multiplier four times per
8 Msps sample.

There is one sin/cos unit. The wipe-off needs it only in the clock after each AGC strobe, and the
false-lock detector makes its four lookups per 1 Msps sample in slots 4 to 7 of its schedule,
which never fall on that clock because the schedule starts a fixed number of clocks after a
wipe-off output. A bound check asserts that the two never meet.

Lock detector
-------------

The wipe-off I and Q are summed over 2^w samples (w from 14 to 20) and each sum is rounded to a
16-bit mean. The window passes when (I^2 - Q^2) 2^16 > c (I^2 + Q^2), with c = LOCK_FRAC, which is
cos(2 phi) > c / 2^16 for a carrier at phase phi. For example c = 32768 accepts phase errors within
30 degrees. Under ranging at 0.7 rad and a 1.3 rad telecommand subcarrier the carrier keeps
cos(0.7) J0(1.3) = 0.51 of its amplitude, and the sidebands average out over the window.

The test has no absolute power threshold, so on noise alone a window passes with probability
p = arccos(c / 2^16) / pi (1/3 for c = 32768), and LOCK_CNT = N windows in a row pass with
probability p^N. N = 8 with c = 32768 gives 1.5e-4 per attempt.

False-lock detector
-------------------

Each 1 Msps sample (the sum of eight wipe-off samples, rounded to 16 bits) is multiplied by the
offset phasors of up to four offsets. For offset f_k the upper correlation is
x exp(-j 2 pi f_k t) and the lower one x exp(+j 2 pi f_k t). Each is summed coherently over 2^s
samples (s from 4 to 10), rounded to 18 bits, squared, and the powers are summed over 2^n
segments. The two powers of each offset are normalized together to 17 bits, and false lock is
flagged when 256 U > r L or 256 L > r U with r = FL_RATIO.

When several offsets flag in one decision, the one with the largest side ratio (stronger power
over weaker power) wins, and the lower index wins a tie. The ratios are ranked without a divide, by
comparing B_a W_b with B_b W_a for every pair of offsets, where B is the stronger and W the weaker
of the two normalized powers. An empty weaker side then ranks above any finite ratio. The six
pairs take twelve products on the detector's multiplier after the flag tests, and the decision
follows in slot 55. The step direction is the stronger side of the winning offset.

Take idle telecommand, 32 kbit/s on a 64 kHz subcarrier, with the loop sitting on the line 80 kHz
above the carrier and offsets of 64, 48 and 80 kHz. The lower side of the 80 kHz offset holds the
carrier, so its ratio is in the thousands. The lower side of the 64 kHz offset holds the line
16 kHz above the carrier and flags as well, but with a much smaller ratio, so the loop steps by
80 kHz down onto the carrier rather than onto that line.

With FL_STEP set the frequency integrator moves by the winning offset toward its stronger side
(2^24 per MHz becomes 2^10 words per offset LSB exactly) and the loop pulls in again on the wide
set. Offsets must stay below 500 kHz, the Nyquist limit of the 1 Msps stream. The sum of eight
samples attenuates a 400 kHz offset by 2.4 dB on both sides alike, so the ratio test is not
affected.

Rounding points
---------------

Every rounding is half to even unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - point
     - position
     - added error
   * - NCO phase to the sin/cos unit
     - 40 to 20 bits, truncated; the table is evaluated half an LSB late, so the error is zero mean
     - 2^-21 cycle peak (3e-6 rad)
   * - wipe-off products
     - sum of two 16 x 16 products to 16 bits (shift 15), then saturation
     - 0.29 LSB rms per component
   * - dump scaling
     - sum times 2^(8-d), rounded only for d > 8
     - 2^-9 wipe-off LSB peak
   * - amplitude filter step
     - step shifted right by a
     - 2^-17 dump LSB peak
   * - amplitude
     - A16 to the dump LSB
     - 0.5 dump LSB peak
   * - phase error
     - Q R 2^(n-31) to 24 bits
     - 2^-17 rad peak
   * - coefficient products
     - m e 2^-s to 2^-32 word (only for s > 32)
     - 2^-33 word peak
   * - NCO word
     - f + K1 e to the integer word
     - 0.5 word peak (29 uHz), zero mean
   * - rate rescale
     - r and ra shifted right on a shorter dump
     - 2^-33 word per dump peak
   * - rate average step
     - (r - ra) shifted right by 16 - d
     - 2^-33 word per dump peak
   * - lock window mean
     - sum of 2^w samples to 16 bits
     - 0.5 LSB peak
   * - false-lock decimation
     - sum of 8 samples to 16 bits
     - 0.5 LSB peak
   * - false-lock products
     - pair of 16 x 16 products to 18 bits (shift 15)
     - 0.5 LSB peak
   * - false-lock offset phase
     - 24 to 20 bits, truncated
     - rotates each correlation by a constant, which the power test ignores

Accumulators
------------

.. list-table::
   :header-rows: 1

   * - accumulator
     - width
     - range and behaviour at the limit
   * - NCO phase
     - 40 bits
     - wraps by design
   * - dump I and Q
     - 29 bits
     - 2^15 x 2^13 cannot overflow, no saturation needed
   * - amplitude filter
     - 40 bits (16 fraction)
     - follows the 24-bit dump, cannot overflow
   * - frequency integrator
     - 72 bits (40 integer)
     - saturates at the 40-bit word range (+-32 MHz) and raises evt_sat. In lock the word stays
       within the acquisition range plus the largest false-lock step, +-600 kHz, a factor 50
       below the limit.
   * - rate average
     - 56 bits (24 integer)
     - an average of r, cannot leave the range of r
   * - rate integrator
     - 56 bits (24 integer)
     - saturates at +-2^23 words per dump and raises evt_sat. A 10 kHz/s ramp at d = 13 is
       1.8e5 words per dump, a factor 47 below the limit.
   * - NCO word
     - 40 bits
     - f + K1 e saturates at the word range and raises evt_sat
   * - lock window I and Q
     - 36 bits
     - 2^15 x 2^20 cannot overflow
   * - false-lock segment sums
     - 28 bits
     - 2^17 x 2^10 cannot overflow
   * - false-lock power sums
     - 44 bits
     - 2^35 x 2^8 cannot overflow

Tests
-----

The unit testbench (``dv/unit/cpll/tb_cpll.sv``) feeds a complex tone generated in reals at
8 Msps and compares the NCO phase with the true carrier phase on every strobe.

.. list-table::
   :header-rows: 1

   * - test
     - clocks
     - what it checks
   * - cpll_lock_pos, cpll_lock_neg
     - 1.42 M
     - preset at +-200 kHz with the carrier 150 Hz off and a 10 kHz/s ramp, lock within 20 ms,
       then phase error below 0.02 rad rms and 0.1 rad peak, no slip, Doppler readout within 50 Hz
   * - cpll_dump_change
     - 1.36 M
     - in lock under the ramp, commits of d 6 to 3, 300 Hz to 1 kHz, and back to 300 Hz at
       d = 6, each taken at a dump boundary, with no slip and a peak phase error below 0.5 rad
   * - cpll_pm_lock
     - 1.16 M
     - ranging square wave 0.7 rad at 100 kHz and a 1.3 rad 16 kHz subcarrier with 1 kbit/s data
       at d = 3, lock declared and held
   * - cpll_false_lock
     - 1.63 M
     - PM tone of 1 rad at 60 kHz, preset on the upper sideband, false lock flagged on the lower
       side of offset 1, the step moves the loop to the carrier, and no further flag there
   * - cpll_acq_handover
     - 0.79 M
     - no preset, acq_start once, a failed search and then a found one, lock on the estimate
   * - cpll_timeout
     - 0.51 M
     - noise only, pull-in timeouts and restarts, no lock
   * - cpll_nco_apply
     - 0.18 M
     - the NCO alone against a reference model: random request gaps (back to back up to three
       updates), queue overwrite, issue spacing, apply delay and phase accumulation
   * - cpll_commit
     - 1.39 M
     - quiet when disabled, commits to an idle unit on the next clock, a commit at a dump
       boundary when enabled, disabling returns the NCO to zero, core reset alone and reload
