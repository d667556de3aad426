Ranging DLL numerics
====================

The ranging DLL tracks the uplink PN code on Q of the carrier wipe-off at 8 Msps. A 40-bit code NCO
advances by the loop's frequency word every 64 MHz clock, and a chip ends where it overflows. Six
component generators step their phases at each chip end, and the replica chip is either the range
clock alone or the sign of the weighted sum of the components. Early, prompt and late correlators
sum Q times the replica over a dump of 2^d samples. After each dump the early-minus-late difference
is normalized by the prompt amplitude and drives a second-order loop, which writes the next code
frequency word. The loop shares one pipelined 24 x 21 multiplier for all of its products.

Units
-----

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - code frequency word F
     - unsigned 40 bits, 64 Mchip/s / 2^40 per LSB (17179.87 LSB per chip/s)
   * - code phase
     - unsigned 40 bits, 2^-40 chip per LSB
   * - Q sample
     - signed 16 bits, wipe-off scale
   * - replica value r
     - signed 15 bits, +8192 = +1 chip
   * - dump E, P, L
     - signed 20 bits, sum of 2^d products Q r scaled by 2^-(11+d), so one Q LSB is 4 dump LSB
       whatever d is
   * - amplitude A
     - signed 28 bits, dump LSB with 8 fraction bits
   * - reciprocal R
     - unsigned 24 bits, floor(2^29 / max(abs(A), floor))
   * - error e
     - signed 24 bits, (E - L) / A with 16 fraction bits
   * - integrator and proportional term
     - frequency word with 24 fraction bits, signed 64 bits
   * - per-chip Q integral
     - signed 24 bits, sum of the Q samples of one chip

Band-limited replica edges
--------------------------

A replica sample near a chip edge takes its value from a band-limited step, not from the chip sign.
The step is the integral of a raised-cosine pulse one chip wide,

.. code-block:: text

   S(x) = 2 (x + sin(2 pi x) / (2 pi)),   -1/2 <= x <= 1/2,   S = +-1 beyond

with x the distance in chips from the nearest edge. Its spectrum is below 4 MHz at 2 Mchip/s and
falls at 18 dB per octave, and the uplink at the wipe-off output is below 3 MHz, so the sampled
early-minus-late at 8 Msps equals the continuous correlation for any arrival phase within the
sample. Each sample only needs the nearest edge, so the previous, current and next chips are kept
in registers. At a distance x the value is r = b S(x) when the chips a before and b after the edge
differ, and r = b when they agree.

The table (rbx_rdll_edge_rom, written by dv/model/gen_rdll_edge.py) holds S at the start of 512
bins of 2^-10 chip over 0 <= x < 1/2 together with the rise to the next bin. The sign of x gives the
sign of S. The NCO phase is rounded to 2^-15 chip, the top 9 bits of the distance select the bin and
the low 5 bits interpolate within it. With a linearly weighted edge instead, the tracking point at
2 Mchip/s moves by about 1 ns with the arrival phase.

The next chip is precomputed in a three-clock pipeline after each chip end, and the early tap only
needs it once the prompt is 1/4 chip into the chip (8 clocks at 2 Mchip/s), so the pipeline never
shows. When racq asks for a phase load, the request waits at least 4 clocks, so that the next chip
already comes from the new phases when the generator takes them.

Loop filter and coefficients
----------------------------

After each dump the loop computes, in this order,

.. code-block:: text

   A    = A + (P 2^8 - A) 2^-AMP_SHIFT
   e    = (E - L) R sign(A) 2^-13
   p    = K1 e
   I    = I + K2 e
   F    = FREQ + aid + (I + p) 2^-24
   aid  = cpll_freq AID 2^-32          (zero unless AID_EN)

with K = mantissa x 2^(24 - shift) in the integrator scale, that is mantissa x 2^-shift frequency
word LSB per error LSB. The steps are spread over the clocks after the dump so that no clock holds
more than one wide sum. The new A is ready three clocks after the dump, so e takes the sign of the
previous A, and F is written 14 clocks after the dump, well before the next one (64 clocks at
d = 3). The integrator holds a frequency, so a coefficient commit changes nothing
until the next error arrives. Code lock and the strong-prompt test compare abs(A) >> 8 with
LOCK_THR.

The table gives the clock after the dump at which each step is taken. A product is read three
clocks after its operands go in. Sums wider than about 34 bits do not fit one clock, so they are
split into halves on two clocks with the carry held between them. F adds FREQ + aid and the upper
parts of I and p as one carry-save sum, after the low 24 bits of I + p have given the carry into
bit 24 and the rounding. The rounding increment of K1 e and K2 e goes in as the carry of the sum
that takes the term, so every result is the same as with one wide sum.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - clock
     - multiplier operands
     - result
   * - 1
     - E - L and R sign(A)
     -
   * - 2
     - AID and cpll_freq bits 19 to 0
     -
   * - 3
     - AID and cpll_freq bits 39 to 20
     -
   * - 4
     -
     - e
   * - 5
     - e and the K1 mantissa
     - low aid product L kept
   * - 6
     - e and the K2 mantissa
     - low half of H + (L >> 20)
   * - 7
     -
     - high half of H + (L >> 20)
   * - 8
     -
     - K1 e, low half of FREQ + aid
   * - 9
     -
     - p, K2 e, high half of FREQ + aid
   * - 10
     -
     - low half of I + K2 e
   * - 11
     -
     - high half of I + K2 e
   * - 12
     -
     - I, low 24 bits of I + p
   * - 13
     -
     - low half of F
   * - 14
     -
     - F, written with the update strobe

The aid needs a 40 x 24 product, which is taken as two products of the 20-bit halves of
cpll_freq, L from the low half and H from the high half. The aid word is (H + (L >> 20)) 2^-12,
and the low 20 bits of L only count in its rounding. The high half of cpll_freq is held from the
clock of the low product, so both halves come from one cpll_freq word.

For a loop of natural frequency w_n and damping z, with the dump period T = 2^d x 125 ns and a
discriminator slope K_d (normalized E - L per chip of delay),

.. code-block:: text

   K1 = 2 z w_n x 17179.87 / (K_d x 2^16)
   K2 = w_n^2 T x 17179.87 / (K_d x 2^16)

K_d depends on the spacing, the transition density of the code and the uplink filtering. For a
random code with a 2 MHz uplink filter it is about 1.0 at 1/4-chip spacing and 1.9 at 1/2-chip
spacing, and twice that for the range clock alone. The unit benches use K_d = 2.4, for example
w_n = 6000 rad/s and z = 1 at d = 3 give K1 = 1311 with shift 0 and K2 = 64389 with shift 14.

The sign of A is part of the normalization, so a DLL that settled on the inverted range clock still
pulls toward its null. When racq's phases are loaded the composite replica correlates positively,
and A is made positive within three clocks, as soon as no update of A is in flight.

Choose the dump length so that a dump covers about one chip or more at low chip rates (d = 10 at
100 kchip/s). With 1 us dumps at 100 kchip/s the early and late edge regions fall in different
dumps, the loop moves between them, and a wide loop then settles a few ns off the null.

Rounding points
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 30 26

   * - point
     - mode
     - added error
     - range in lock
   * - NCO phase to 2^-15 chip for the replica
     - half up (ties need 25 zero bits)
     - 2^-16 chip peak, bias 2^-41 chip
     - 0 to 1 chip
   * - edge table value
     - nearest, at bin starts
     - 2^-14 of full scale
     - 0 to 8192
   * - edge interpolation, rise times fraction / 32
     - half even
     - 2^-14 of full scale, plus 2e-6 from the curvature of S
     - 0 to 32
   * - dump E, P, L (sum 2^-(11+d))
     - half even
     - 0.29 dump LSB rms
     - abs at most 2^18, so 20 bits hold it without a clamp
   * - amplitude filter step
     - half even
     - 2^-9 dump LSB
     - between A and P, cannot overflow
   * - reciprocal R
     - floor
     - gain error below 1/abs(A), no bias
     - 2^11 to 2^23 - 1
   * - error e (2^-13)
     - half even
     - 0.29 LSB rms
     - saturates at 2^23 - 1
   * - K1 and K2 terms with shift above 24
     - half even
     - 2^-25 word
     - p and I saturate at the 64-bit limits (evt_sat)
   * - aid (2^-32)
     - half even
     - 0.29 word rms
     - below 2^30 words
   * - frequency word (I + p) 2^-24
     - half even
     - 0.29 word rms
     - clamped to 0 and 2^40 - 1 (evt_sat)

Accumulator widths
------------------

.. list-table::
   :header-rows: 1

   * - accumulator
     - width
     - worst case
   * - E, P, L dump sums
     - 42 bits
     - 2^10 products of at most 2^15 x 2^13, so below 2^38, exact
   * - per-chip Q integral
     - 24 bits, saturating (evt_sat)
     - 80 samples of 2^15 at 100 kchip/s, below 2^22
   * - chip count
     - 48 bits, wrapping
     - 1.6 years at 2 Mchip/s

The E, P and L sums take each product in two 21-bit halves. The carry out of the low half is held
and goes into the high half with the tap's next product, and the clock after the last product of a
dump folds the held carry in. The dump is scaled in the clock after that, so E, P and L are ready
two clocks after the last product of their dump.

Measured tracking bias
----------------------

The unit testbench tb_rdll_track feeds a code of three components (lengths 2, 7 and 11, majority
vote) through a 2 MHz Blackman-windowed sinc filter, noise free, with the acquisition step standing
in for racq. After the loop settles, the bias is the mean difference between the replica phase and
the uplink code phase at the sample clocks, over whole code periods. The target is 0.5 ns, and the
figures below come from ``rdll_track`` in ``make test``.

.. list-table::
   :header-rows: 1

   * - chip rate
     - spacing
     - arrival phase (chip)
     - loop (w_n, d)
     - bias (ns)
   * - 2 Mchip/s
     - 1/4
     - 0.030
     - 6000 rad/s, 3
     - -0.12
   * - 2 Mchip/s
     - 1/4
     - 0.093
     - 6000 rad/s, 3
     - -0.10
   * - 2 Mchip/s
     - 1/4
     - 0.155
     - 6000 rad/s, 3
     - 0.11
   * - 2 Mchip/s
     - 1/4
     - 0.218
     - 6000 rad/s, 3
     - 0.14
   * - 2 Mchip/s
     - 1/2
     - -0.200
     - 6000 rad/s, 3
     - 0.15
   * - 2 Mchip/s
     - 1/2
     - -0.075
     - 6000 rad/s, 3
     - -0.11
   * - 1 Mchip/s
     - 1/4
     - 0.310
     - 6000 rad/s, 3
     - -0.05
   * - 1.2346 Mchip/s, carrier aided
     - 1/2
     - 0.100
     - 6000 rad/s, 3
     - -0.02
   * - 100 kchip/s
     - 1/2
     - 0.270
     - 500 rad/s, 10
     - -0.18

The four 2 Mchip/s cases at 1/4 spacing step the arrival phase across one 125 ns sample. The
carrier-aided case runs the uplink at the nominal rate plus cpll_freq x AID, and the loop
integrator stays within 2 % of the aid.
