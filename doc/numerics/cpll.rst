Carrier PLL numerics
====================

The carrier loop is a third-order PLL closed around the 40-bit uplink NCO. The wipe-off output is
summed over a dump of 2^d samples (d from 3 to 13, so updates run from 1 MHz down to 977 Hz), a sine
detector turns each dump into a phase error, and the loop filter turns that error into a new NCO
frequency word. Every word goes through the apply latency of 48 clocks before the NCO uses it
(up to 24 clocks more once after a turnaround commit, which the loop does not notice). We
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
runs on it from the 64th clock after the dump boundary until the next word. Words leave at least
64 clocks apart, so at d = 3 a word that waits for a held apply delays every later word by the same
number of clocks. Each further hold adds to that delay, and a word still queued when the next one
comes is replaced by it. The integrators hold
physical quantities, so a new set of coefficients takes effect without a step in frequency or rate.

Inside those 15 clocks the dump leaves the wipe-off 2 clocks after the boundary, and the word is
sent in the clock in which the K3 product is registered, together with the new f. Every wide sum
of the filter is split into a low half and a high half on consecutive clocks, so r is complete
one clock after the word. The rescale of r and of the rate average and the average step take
nine more clocks, well before the next dump. A false-lock step that arrives during an update
waits until the update has ended.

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
every dump as ra = ra + round((r - ra) / 2^(16 - d)) and rescaled with r when d changes. A preset
clears both.

When the coefficients in use differ from those of the previous update (a commit, or a hand-over
step), r is loaded from ra only if ra has run for its full averaging time, 2^19 samples
(65.5 ms, eight time constants of the average), since the last preset, false-lock step or
coefficient change. Otherwise r keeps its value. The weight that ra still gives to its starting
point after 2^19 samples is e^-8 = 3.4e-4, whereas a younger average can be far off. For
example, ra starts from zero at a preset, so a load 4 ms after it gives only about 40 % of a
steady rate. A count of the samples since the last such event (20 bits, held at 2^19) makes the
decision.

Hand-over
^^^^^^^^^

With a = 1.1 and b = 2.4 the closed loop has a real pole at -2.10 w0 and a pole pair at
-0.149 w0 +- j 0.673 w0 (damping 0.21), which in a 1 kHz loop rings at 137 Hz and decays with a
time constant of 5.3 ms. A hand-over half a bin off swings f by a few hundred hertz and r by up
to about 100 kHz/s, and two lock windows can pass while the ring is still well above 10 Hz. A
third-order loop holds a rate error of dr with a phase error of about dr / w0^2, so a narrow set
that starts with the rate error of a wide one slips (10 Hz has w0^2 = 162 s^-2, and a rate error
of 1 kHz/s is 39 rad). The sequencer therefore narrows in steps of at most four in bandwidth and
waits at each step until the set in use has settled.

The sets after the pull-in set are levels k of the tracking set, widened by 4^k. Level k is used
when K1_track 4^k < K1_wide, and levels are taken from the widest down to k = 0, which is the
tracking set itself. Widening by four takes 2, 4 and 6 off the shifts of K1, K2 and K3 for the
same dump length. The dump doubles at each step, from WIDE_D after the first step up to TRACK_D,
and each halving of the dump relative to TRACK_D gives 1 and 2 back to the shifts of K2 and K3.
Shifts are held between 0 and 63. The step from the pull-in set to the first level is at most a
factor of four because the next wider level would not be used. Because K1 = 2.4 w0 / kn does
not depend on d, the comparison of K1 values compares bandwidths, provided the two sets have the
same shape (a, b).

The settling wait counts loop time constants 1/w0 = 2.4 / (K1 kn) of the set in use. At each
dump boundary in lock the sequencer adds m 2^(d + 11 - s) for the set's K1 mantissa m and
shift s, truncated to an integer, to a 40-bit count that saturates. One time constant is
2^32 x 2.4 / (2 pi) = 1640556661 counts, and a step is taken at the first boundary where the count
reaches SETTLE times that value. The count restarts at each step and at lock. The truncation
loses less than one count per dump, which is below 1e-3 of the increment of any loop of 1 Hz or
more (a 1 Hz loop at d = 3 adds about 2000 counts per dump), so a wait ends at most one dump
late.

The increment, the sum and the comparison with the limit are registered one after the other, so
a boundary is counted only once three clocks have passed since the previous boundary, the lock
flag or the level search. The search tests one level every two clocks, so a boundary within
about 19 clocks of the lock flag is not counted. A dump lasts at least 64 clocks, so this can
only leave out the first dump after the lock flag.

Examples at the reset SETTLE of 16:

.. list-table::
   :header-rows: 1

   * - pull-in set
     - tracking set
     - sets in use after lock
     - tracking set reached after the lock flag
   * - 1 kHz, d = 3
     - 300 Hz, d = 6
     - 1 kHz d = 3, 300 Hz d = 6
     - 12.6 ms
   * - 1 kHz, d = 3
     - 10 Hz, d = 10
     - 1 kHz d = 3, 640 Hz d = 4, 160 Hz d = 5, 40 Hz d = 6, 10 Hz d = 10
     - 424 ms
   * - 1 kHz, d = 3
     - 1 kHz, d = 3
     - 1 kHz d = 3 (the step changes nothing)
     - 12.6 ms

We chose SETTLE = 16 from the dump-rate model of the hand-over (``dv/model/cpll_handover.py``),
which runs the loop equations of this section with a sine detector and the detector noise of the
dump. At a hand-over 244 Hz off under a 10 kHz/s ramp, 16 time constants leave a frequency error
of 2.6 Hz and a rate error of 9.4 kHz/s at the end of the 1 kHz set, 0.5 kHz/s at the end of
640 Hz and 13 Hz/s at the end of 160 Hz, each well inside what the next set holds. With 8 time
constants the 10 Hz set inherits about 6 Hz of error and 144 Hz/s and does not settle.

The Doppler readout is the frequency integrator f. The rate readout is the rate average ra of
the coefficient-change section, not r itself, because r integrates the phase error once per dump
and so ripples with any modulation that the dump passes (see below). For the 1 kHz and 300 Hz sets
above, the model gives these errors from 100 ms after the lock flag (lock flag 4 ms after the
preset, 200 runs of 0.14 s at 20 dB, of which 2 slipped cycles during pull-in and are left out).
Readouts from 100 ms to 140 ms count, which is 40 ms of each run, so the 99.9 % figures are known
to perhaps 20 %. 100 ms is the readout time we state.

.. list-table::
   :header-rows: 1

   * - loop SNR at 300 Hz
     - Doppler error, 99 % and 99.9 % (RMS)
     - rate error, 99 % and 99.9 % (RMS)
   * - 20 dB (C/N0 44.8 dBHz)
     - 11.3 Hz and 14.3 Hz (4.3 Hz)
     - 840 Hz/s and 1.08 kHz/s (320 Hz/s)
   * - noiseless
     - 0.2 Hz (peak)
     - 25 Hz/s (peak)

For a 10 Hz tracking set reached from a 1 kHz pull-in set under the same ramp the noiseless
model gives 2.8 Hz and 6 Hz/s (of r) within 0.33 s of reaching the 10 Hz set.

Readouts under modulation
^^^^^^^^^^^^^^^^^^^^^^^^^

The bounds above also hold with telecommand or ranging on the uplink, as long as the modulation
leaves no line below about 1 kHz in the phase error. Take the idle telecommand pattern (alternate
bits at 32 kbit/s on a 64 kHz subcarrier) at 1.5 rad with the 300 Hz set at d = 6. Its lines
start at 16 kHz, and the 8 us dump passes them almost whole. In a run of
``review_false_lock_idle`` with a probe on r, r swung by about +-170 Hz/s around its mean 100 ms
after the lock flag, and a single reading of r could be 107 Hz/s off. The average is a one-pole
filter with a time constant of 2^16 samples (8.2 ms), which takes a line at f down by 1 / (2 pi f
x 8.2 ms), a factor of 820 at 16 kHz. The readout ripple is then below 0.3 Hz/s, and the readout
holds the noiseless bound of the hand-over plus its own settling. The test checks 17 readouts over
3.2 ms, each within 100 Hz/s, in both engines.

Phase detector
--------------

The detector output is e = Q / A, with A the amplitude estimate clamped from below at AMP_FLOOR
(and at 1). We get it without a divide on the sample path. A is normalized by its leading zero
count n so that A 2^n lies in [2^23, 2^24), and a sequential divider forms the reciprocal
R = floor(2^47 / (A 2^n)), limited to 2^24 - 1. The divider restarts as soon as it finishes, so R
follows A within one divide (49 clocks), and A itself follows the filter by two registers (the
rounding, then the clamp). A new AMP_FLOOR abandons the division in flight, and the
loop skips any dump that comes before the reciprocal of the new floor is ready. Without this the
first update after enabling used the reciprocal of the reset floor (A = 1), and its phase error
saturated at 128 rad. A saturated phase error raises evt_sat. The loop multiplier then gives e = round(Q R 2^(n-31)),
saturated to 24 bits. The relative error of R is below 2^-23.

The amplitude filter runs once per dump on I of the dump, with a = AMP_SHIFT (0 to 15):

.. code-block:: text

   A16 = A16 + round((I x 2^16 - A16) / 2^a)
   A   = round(A16 / 2^16)

Both roundings are half to even. A16 is signed 40 bits, the dump LSB with 16 fraction bits, and A
is signed 24 bits. A16 is zero after reset, and only the reset clears it, so the estimate is kept
while the loop is disabled and across presets and commits. With a = 0, A is I of the last dump.
For example, from reset with a = 4, a first dump of I = 1000 steps A16 to 4,096,000, which is
62.5 dump LSB, and A reads 62.

The step takes three clocks (the difference, the shift with its rounding carry, the sum), which
dumps at least 64 clocks apart leave plenty of room for. It reads AMP_SHIFT in the third clock
after the dump's last sample, so a commit that changes AMP_SHIFT already acts on the dump that
ends at its boundary. The coefficient set changes one dump later. AMPLITUDE shows the new A from
the sixth clock after the dump's last sample, before the clamp.

A carrier of amplitude c wipe-off LSB gives A = 256 c in lock. Before lock A is near zero, or even
negative, and the floor sets the detector gain, so the floor should be about half the expected
carrier amplitude. Then the gain before lock is at most twice the gain in lock, which a
third-order loop tolerates, whereas a lower gain could make it unstable.

Multipliers
-----------

The loop filter owns exactly one multiplier (25 x 26 bits, three stages) and uses it four times
per dump: Q R, K1 e, K2 e and K3 e. The lock detector owns one slow multiplier (17 x 34 bits,
four stages) used four times per window and one 16 x 16 multiplier that squares i and q of every
sample, and the false-lock detector owns one (18 x 18 bits) on a fixed 64-clock schedule per
1 Msps sample. The wipe-off uses one 16 x 16 multiplier four times per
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

A window also needs its coherent power above a floor. The detector measures the total power of
the window, P = mean(i^2 + q^2) over its 2^w samples, on a 16 x 16 multiplier of its own that
squares i and then q of every sample. Each square is truncated by 2^8 before it is summed in a
44-bit accumulator, and the sum is shifted right by w (truncated) to a 24-bit P in units of
2^8 LSB^2. The window passes the floor when I^2 2^w > FLOOR P, which is I^2 2^(w+8) > FLOOR P
in LSB^2, checked on the lock multiplier as a fourth product. While the AGC runs, P is its
total-power setpoint, so the floor is FLOOR 2^-(w+8) of the setpoint. We measure P rather than
take the setpoint word because the statistics on noise then do not depend on the AGC having
settled, or running at all. The truncations lower P by less than 2 units of 2^8 LSB^2, which
lowers the floor by a negligible fraction at any usable level.

On noise alone, I and Q of the window mean are independent and Gaussian with variance
g P / 2^(w+1) each, where g = 1.1185 is the ratio of the 8 Msps noise density at the carrier to
its mean over the band, which the DDC response sets for noise that is white at the ADC. With
X = I / sqrt(g P / 2^(w+1)) the floor becomes X^2 > T = 2 FLOOR / (256 g), whatever w and P are,
and the coherence test becomes Y^2 < k X^2 with k = (1 - c) / (1 + c). A window then passes with
probability

p = integral over \|x\| > sqrt(T) of phi(x) erf(x sqrt(k / 2)) dx,

and LOCK_CNT = N windows in a row take on average (1 - p^N) / ((1 - p) p^N) windows of 2^w / 8 MHz
each. At the reset settings (w = 14, c = 0.5, FLOOR = 1024, so T = 7.15) p = 6.82e-3, and the mean
time between false locks on noise alone is:

.. list-table::
   :header-rows: 1

   * - LOCK_CNT
     - mean time between false locks
   * - 1
     - 0.30 s
   * - 2
     - 44 s
   * - 4
     - 9.5e5 s (11 days)
   * - 8 (reset value)
     - 4.4e14 s (1.4e7 years)

For a carrier the floor asks for C 2^w / P > FLOOR / 256 on average, which at w = 14 and the
reset FLOOR is C/N0 above 32.4 dBHz + 10 log10(2^14 / 2^w) for noise that fills the DDC band
(C/P = C/N0 / 7.15 MHz). The 10 dB loop SNR at 300 Hz (34.8 dBHz) therefore needs w = 15 or
more to pass reliably. Without the floor (FLOOR = 0) a window of noise passes with
p = arccos(c / 2^16) / pi (1/3 for c = 32768).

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
     - Q R 2^(n-31) to 24 bits, saturated at +-128 rad (raises evt_sat)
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
   * - lock window power
     - each square truncated by 2^8, the sum shifted right by w, truncated
     - P low by less than 2 x 2^8 LSB^2
   * - hand-over time-constant count
     - m 2^(d + 11 - s) truncated to an integer
     - less than one count per dump (a wait ends at most one dump late)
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
   * - lock window power
     - 44 bits
     - 2^23 x 2^20 cannot overflow
   * - hand-over time-constant count
     - 40 bits
     - saturates, which only ends the wait (255 time constants are below 2^39)
   * - rate average age
     - 20 bits
     - held at 2^19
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
   * - cpll_false_lock_nostep
     - 1.65 M
     - as cpll_false_lock with FL_STEP off: one event while the detector flags the sideband at
       eight more decisions and the loop stays on it, then FL_STEP committed, a second event, the
       step and lock on the carrier
   * - cpll_sat_preset
     - 0.006 M
     - preset onto a carrier in quadrature with AMP_FLOOR = 1: the phase error of the first update
       saturates and raises evt_sat on that update
   * - cpll_acq_handover
     - 0.79 M
     - no preset, acq_start once, a failed search and then a found one, lock on the estimate
   * - cpll_timeout
     - 0.51 M
     - noise only, pull-in timeouts and restarts, no lock
   * - cpll_nco_apply
     - 0.18 M
     - the NCO alone against a reference model: random request gaps (back to back up to three
       updates), queue overwrite, issue spacing, apply delay, random apply holds (some past the
       32-clock limit) and phase accumulation
   * - cpll_handover_steps
     - 3.3 M
     - 2 kHz pull-in set at d = 3 and 30 Hz tracking set at d = 8 with SETTLE = 4: levels 1920,
       480 and 120 Hz at d = 4, 5 and 6, then the tracking set, each set's words and d as this
       section gives them, each step on a boundary after the counted time constants (one dump of
       slack), STATE step count and TRACK_SET, lock held throughout
   * - cpll_rate_average
     - 5.2 M
     - 1 kHz to 300 Hz under a 10 kHz/s ramp with SETTLE = 0: the step right after lock keeps r,
       a tracking-set commit 72 ms later loads the average
   * - cpll_commit
     - 1.39 M
     - quiet when disabled, commits to an idle unit on the next clock, a commit at a dump
       boundary when enabled, disabling returns the NCO to zero, core reset alone and reload

The top-level tests check the lock floor and the hand-over against the figures above.

.. list-table::
   :header-rows: 1

   * - test
     - clocks
     - what it checks
   * - lock_noise_alone
     - 13.3 M
     - noise alone for 100 windows at the reset lock settings: no lock, at most 5 passing windows
       (0.68 expected, a Poisson tail of 1.2e-4 beyond 5), and a noise shape g measured from the
       window I, Q and P within 35 % of 1.1185 (3.5 standard errors of a 100-window mean)
   * - acq_readout_snr20
     - 8.1 M
     - acquisition 233 Hz off under 10 kHz/s at 20 dB loop SNR, lock held to 100 ms, then ten
       readouts 2 ms apart, each within the 99.9 % bounds (14.3 Hz, 1.08 kHz/s). Readouts 2 ms
       apart are correlated, so the chance of a false failure is at most about 1 %.
   * - acq_lock_*, acq_reacquire, review_false_lock_idle
     - 7 M to 10 M
     - noiseless hand-overs, readouts 100 ms after the lock flag within 5 Hz and 10 % of the rate
       (at least 100 Hz/s)
   * - review_narrow_reacq
     - 56 M
     - 10 Hz tracking set at d = 10 from a 1 kHz pull-in set under 10 kHz/s, reached in 424 ms,
       then a fade, re-acquisition half a bin off through the pull-in set and the steps again,
       readouts within 5 Hz and 10 % of the rate
