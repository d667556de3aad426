Suppressed-carrier telecommand numerics
=======================================

The suppressed-carrier mode is not built yet. Neither rbx_sctc nor the M-th power search in
rbx_acq exists in the RTL, and every figure in this section comes from the floating-point model
in ``dv/model`` (``sctc_model.py``, ``sctc_acq.py`` and ``sctc_mf.py``, with ``sctc_common.py``),
which ``make sctc-model`` runs into ``build/model/``. No figure here has been measured on RTL.
We use the model to fix what the specification has to state before the RTL is written: the
prefilter steps of the search and how the symbol rate selects them, the search threshold for each
mode, the detection probability and time that a search can promise, the lowest QPSK rate, the
taps of the fixed low-pass FIR ahead of the Farrow interpolator, and the loop bandwidths and
ranges.

Every run uses fixed seeds, so a rerun gives the same tables. Probabilities are
counts over 300 trials a point (1000 on noise alone), and each carries its one-sided 95%
Clopper-Pearson bound. A point with no miss in 300 trials has a lower bound of 0.990, and we take
that as enough to state 0.99.

Error rate reference
--------------------

Coherent BPSK and Gray-coded QPSK have the same bit error rate at the same Eb/N0, because each
QPSK rail is a BPSK channel with half the symbol energy. A BER of 1e-3 needs 6.79 dB, so the
0.5 dB loss target is tested at 7.29 dB, where the ideal BER is 5.31e-4. The telecommand bench's
paired estimate carries over unchanged: the demodulator's BER is the theory value plus the
difference of the bits that only one of the demodulator and an ideal detector got wrong, and the
one-sided bound adds the Poisson bound of the demodulator-only errors. The table gives the bits
that a run needs for that bound to stay under 1e-3, and the most errors with which a plain count
of as many bits would pass. A QPSK run needs half as many symbols.

.. list-table:: Bits for the paired bound at 7.29 dB (``make sctc-model``)
   :header-rows: 1

   * - demodulator-only errors
     - bits
     - plain count, errors at most
   * - 0
     - 6,394
     - 2
   * - 2
     - 13,436
     - 7
   * - 5
     - 22,437
     - 14
   * - 10
     - 36,200
     - 26

Acquisition
-----------

Search chain
^^^^^^^^^^^^

In suppressed-carrier mode the search takes the 8 Msps AGC output, low-passes it with one of
three prefilters, raises it to the M-th power (M = 2 for BPSK, 4 for QPSK), low-passes the result
and decimates it to M x 500 ksps. The M-th power carries a line at M times the carrier offset, so
the unchanged 1024-point FFT has bins of M x 488.28 Hz, which is 488.28 Hz in carrier terms, and
bins -410 to +410 still cover plus or minus 200 kHz. The peak search, the noise floor of the 820
bins outside the peak and its two neighbours on each side, and the test peak x 820 x 256 > T x
noise total are those of the carrier search.

The prefilter must pass the whole signal at any Doppler, plus or minus (200 kHz + (1 + roll-off)
Rs / 2). We take the roll-off as 0.5 for both settings, so that the symbol rate alone selects the
step: the narrowest step B with B >= 200 kHz + 0.75 Rs. The power is taken at the lowest rate of
8 Msps / 2^j that is at least M (1.4 B + 250 kHz), so that the spectrum of the power, M times as
wide as the prefilter's stopband edge, cannot fold into the band that the FFT sees. The model's
prefilters pass plus or minus B and stop from 1.4 B with 60 dB (Kaiser windows of 293, 147 and 75
taps at 8 Msps). The low-pass after the power passes bins -413 to +413 (M x 201.7 kHz) and stops
from M x 298.3 kHz. These shapes stand in for filters that are not designed yet.

.. list-table:: Prefilter steps (``make sctc-model``)
   :header-rows: 1

   * - prefilter
     - symbol rates
     - power taken at, BPSK
     - power taken at, QPSK
     - FFT input
   * - plus or minus 250 kHz
     - up to 66,667 sym/s
     - 2 Msps
     - 4 Msps
     - M x 500 ksps
   * - plus or minus 500 kHz
     - above 66,667 up to 400,000 sym/s
     - 2 Msps
     - 4 Msps
     - M x 500 ksps
   * - plus or minus 1 MHz
     - above 400,000 sym/s
     - 4 Msps
     - 8 Msps
     - M x 500 ksps

The DDC's response is taken as flat here. The signal stays within plus or minus 950 kHz, where
the DDC's droop is below 0.05 dB, and the noise that the widest prefilter passes (to 1.4 MHz) is
flat within 0.11 dB, so the DDC's shape cannot reach the search.

Threshold on noise alone
^^^^^^^^^^^^^^^^^^^^^^^^

The M-th power of band-limited noise is no longer white. Its spectrum is the M-fold convolution
of the prefilter's passband, so it peaks at zero frequency, and with the narrow prefilter and
M = 4 the bins near zero carry 1.95 times the mean of all bins. The thresholds of the carrier
search assume bins of equal mean, and the value for 1% at 16 blocks (2.42) detects noise alone in
every search in that mode. Each mode therefore needs its own threshold. We take the mean noise
spectrum of the mode from one seed set, find the T at which a false detection (any of the 821
searched bins passing) has a probability of 1% with gamma-distributed bins of that mean, round
it up to the THRESH step, and count false detections on a second seed set.

.. list-table:: Thresholds for 16 blocks and false detection on noise alone (``make sctc-model``)
   :header-rows: 1

   * - M
     - prefilter
     - peak of the noise shape
     - false detections at T = 2.42
     - T (THRESH)
     - false detections at T
     - 95% upper bound
   * - 2
     - 250 kHz
     - 1.54
     - 82.1%
     - 3.262 (0x0343)
     - 8 in 1000
     - 1.44%
   * - 2
     - 500 kHz
     - 1.22
     - 8.1%
     - 2.656 (0x02A8)
     - 10 in 1000
     - 1.69%
   * - 2
     - 1 MHz
     - 1.10
     - 2.0%
     - 2.480 (0x027B)
     - 14 in 1000
     - 2.18%
   * - 4
     - 250 kHz
     - 1.95
     - 100%
     - 4.145 (0x0425)
     - 15 in 1000
     - 2.30%
   * - 4
     - 500 kHz
     - 1.26
     - 14.9%
     - 2.770 (0x02C5)
     - 9 in 1000
     - 1.57%
   * - 4
     - 1 MHz
     - 1.11
     - 2.0%
     - 2.477 (0x027A)
     - 10 in 1000
     - 1.69%

The counts lie between 0.8% and 1.5%, on average a little above the 1% design, because the bins of the
M-th power have somewhat heavier tails than the gamma law. The figure that the specification can
state for a search on noise alone is a false detection in at most 2.5% of searches at these
thresholds. A false detection hands a wrong frequency to the FLL, and only the symbol lock test
can then reject it. The lock detector is not modelled, so the probability of symbol lock on noise
alone is not given here. The run also prints the thresholds for 4 and 8 blocks.

Detection
^^^^^^^^^

The signal is SRRC BPSK or Gray QPSK at 6.8 dB Eb/N0 on the 8 Msps stream, with a random carrier
phase and symbol timing in each trial. The carrier sits at -200, 0 and +200 kHz, and at
+150.15 kHz, which is bin 307.5 and so the worst case of the rectangular FFT window (3.9 dB of
scalloping against 2.4 dB at 200 kHz, bin 409.6). A detection counts only if the peak lies within
one bin of the carrier, because the FLL takes over from there. The first table gives the
probability for 16 blocks with the rule's prefilter and T, the worse of the two roll-offs at each
carrier. A probability of 1.000 has a lower bound of 0.990.

.. list-table:: Detection probability per search, 16 blocks (``make sctc-model``)
   :header-rows: 1

   * - modulation
     - symbol rate
     - prefilter
     - -200 kHz
     - 0
     - +150.15 kHz
     - +200 kHz
   * - BPSK
     - 16 ksym/s
     - 250 kHz
     - 0.953
     - 1.000
     - 0.830
     - 0.963
   * - BPSK
     - 250 ksym/s
     - 500 kHz
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - BPSK
     - 1 Msym/s
     - 1 MHz
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - QPSK
     - 64 ksym/s
     - 250 kHz
     - 0.003
     - 0.847
     - 0.003
     - 0.007
   * - QPSK
     - 250 ksym/s
     - 500 kHz
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - QPSK
     - 1 Msym/s
     - 1 MHz
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - QPSK, roll-off 0.35
     - 1 Msym/s
     - 250 kHz, fixed
     - 0.000
     - 1.000
     - not run
     - 0.000

The median ratio of peak to floor at the worst carrier is 3.7 for BPSK at 16 ksym/s, 87 at
250 ksym/s and 332 at 1 Msym/s, and for QPSK 3.7 at 64 ksym/s, 8.4 at 250 ksym/s and 34 at
1 Msym/s. The run prints it for every point.

To find the lowest rates, the second table takes the two carriers that are hardest to detect
(+150.15 and +200 kHz) with both roll-offs, at rates that divide 8 Msps, and gives the worst
lower bound of the four points. The first rate on the next wider prefilter is included, because
the wider prefilter lets in more noise.

.. list-table:: Worst 95% lower bound of the detection probability per search (``make sctc-model``)
   :header-rows: 1

   * - modulation
     - symbol rate
     - prefilter
     - 8 blocks
     - 16 blocks
   * - BPSK
     - 16 ksym/s
     - 250 kHz
     - 0.234
     - 0.790
   * - BPSK
     - 20 ksym/s
     - 250 kHz
     - 0.808
     - 0.990
   * - BPSK
     - 25 ksym/s
     - 250 kHz
     - 0.990
     - 0.990
   * - BPSK
     - 67.2 ksym/s
     - 500 kHz
     - 0.990
     - 0.990
   * - QPSK
     - 133.3 ksym/s
     - 500 kHz
     - 0.276
     - 0.716
   * - QPSK
     - 160 ksym/s
     - 500 kHz
     - 0.698
     - 0.974
   * - QPSK
     - 177.8 ksym/s
     - 500 kHz
     - 0.905
     - 0.990
   * - QPSK
     - 200 ksym/s
     - 500 kHz
     - 0.957
     - 0.990
   * - QPSK
     - 222.2 ksym/s
     - 500 kHz
     - 0.990
     - 0.990
   * - QPSK
     - 421.1 ksym/s
     - 1 MHz
     - 0.990
     - 0.990

QPSK at 64 ksym/s is far from a figure that a specification could state. With the carrier at
zero it is detected in 85 to 94% of searches, but near plus or minus 200 kHz in at most 3%. In 11
to 20% of those searches a cross term of signal and noise (at one, two and three times the
carrier in the power) passes the threshold at a wrong bin. The lowest QPSK rate that we tried
that reaches 0.99 at every point is 177.8 ksym/s (8 Msps / 45), while 160 ksym/s misses 3 of 300
at the worst point. The lower QPSK limit is therefore raised from 64 ksym/s to 180 ksym/s, and
the specification must say so. QPSK from 180 to 400 ksym/s uses the 500 kHz prefilter.

BPSK at 16 ksym/s does not reach 0.99 in one search either. It is detected in 0.95 to 0.99 of
searches at plus or minus 200 kHz and in 0.83 at the worst scallop. The lowest rate we tried that
reaches 0.99 is 20 ksym/s. Searches are independent, so at 16 ksym/s three searches
(50.2 ms) find the carrier with a probability of at least 1 - 0.21^3 = 0.99. The specification
can state the BPSK figure at 16 ksym/s in that form, or raise the BPSK limit to 20 ksym/s in the
same way as the QPSK one. That choice is open.

A fixed plus or minus 250 kHz prefilter for every rate fails as expected. QPSK at 1 Msym/s and
roll-off 0.35 is detected in every search with the carrier at zero, but with the carrier at -200
or +200 kHz it is detected in none, and 295 of 300 searches pass at a wrong bin, because the cut
spectrum leaves the cross terms stronger than the line.

Search time
^^^^^^^^^^^

A block is 1024 samples at M x 500 ksps, and the transform and decision of the last block add
22,241 clocks (0.35 ms).

.. list-table:: Search time (``make sctc-model``)
   :header-rows: 1

   * - modulation
     - FFT input
     - block
     - 16 blocks
     - 8 blocks
   * - BPSK (M = 2)
     - 1 Msps
     - 1.024 ms
     - 16.73 ms
     - 8.54 ms
   * - QPSK (M = 4)
     - 2 Msps
     - 0.512 ms
     - 8.54 ms
     - 4.44 ms

The specification can state a detection probability of 0.99 per search of 16 blocks (16.7 ms for
BPSK, 8.5 ms for QPSK) anywhere in plus or minus 200 kHz at 6.8 dB Eb/N0, for BPSK from 20 ksym/s
and QPSK from 180 ksym/s to 1 Msym/s. QPSK from 222 ksym/s and BPSK from 25 ksym/s reach the
same with 8 blocks. The time to symbol lock adds the FLL, Costas and timing pull-in, which the
model does not cover.

Fixed low-pass FIR
------------------

When the ratio r of the input rate to the symbol rate is near 8, the Farrow interpolator halves
the rate, and the noise between 0.406 and 0.5 of its input rate folds onto the matched filter's
band. At the DDC output that band is only 2.1 dB below the noise at zero frequency (the DDC's
halfbands cross there), and after a halfband of the unit it is 2.4 to 2.6 dB below. The unit's
halfbands are not designed yet, so the model stands in the DDC's 15-tap HB1, whose passband edge
(3/32 of its input rate) is exactly the widest signal edge of 0.75 Rs at r = 4, where the
halfband's input rate is 8 Rs.

The FIR is an equiripple design of 19 taps with its passband to 0.19 and its stopband from 0.40
of its input rate. Each tap is rounded to at most three signed powers of two down to 2^-10, and
the centre tap is trimmed so that the DC gain is exactly one.

.. list-table:: Low-pass FIR taps, symmetric about tap 9 (``make sctc-model``)
   :header-rows: 1

   * - taps
     - value x 2^10
     - as signed powers of two
   * - 0, 18
     - -2
     - -2^-9
   * - 1, 17
     - +3
     - +2^-8 -2^-10
   * - 2, 16
     - +4
     - +2^-8
   * - 3, 15
     - -17
     - -2^-6 -2^-10
   * - 4, 14
     - +3
     - +2^-8 -2^-10
   * - 5, 13
     - +47
     - +2^-4 -2^-6 -2^-10
   * - 6, 12
     - -54
     - -2^-4 +2^-7 +2^-9
   * - 7, 11
     - -80
     - -2^-4 -2^-6
   * - 8, 10
     - +304
     - +2^-2 +2^-4 -2^-6
   * - 9
     - +608
     - +2^-1 +2^-3 -2^-5

The rounded filter has 0.032 dB of passband ripple peak to peak and 48.2 dB of stopband rejection
(73.5 dB before rounding), which is far more than the noise folding needs. With the symmetric
pairs pre-added it takes 30 adders per rail.

The next table gives the matched filter's output noise against an ideal matched filter, as the
noise at the symbol instant over the square of the signal there, for the 49-tap SRRC matched
filter at 4 samples a symbol. It covers every timing phase in steps of 1/32 of an input sample,
and takes the worse of the two roll-offs. The intersymbol interference of the interpolator
(signal to ISI) is at least 49 dB for the cubic and 34 dB for the piecewise parabolic interpolator
with the FIR, which costs nothing at 6.8 dB.

.. list-table:: Matched-filter noise rise in dB, largest and mean over the phases (``make sctc-model``)
   :header-rows: 1

   * - input
     - ratio r
     - cubic, no FIR
     - cubic, FIR
     - parabolic, no FIR
     - parabolic, FIR
   * - DDC output (k = 0)
     - 4.0016
     - -0.02 / -0.02
     - -0.02 / -0.02
     - -0.01 / -0.01
     - -0.01 / -0.01
   * - DDC output (k = 0)
     - 6
     - 0.25 / 0.15
     - 0.01 / 0.00
     - 0.10 / 0.04
     - 0.00 / 0.00
   * - DDC output (k = 0)
     - 7
     - 0.59 / 0.43
     - 0.00 / 0.00
     - 0.40 / 0.25
     - 0.00 / 0.00
   * - DDC output (k = 0)
     - 7.75
     - 1.47 / 0.68
     - 0.00 / 0.00
     - 1.34 / 0.59
     - 0.00 / 0.00
   * - DDC output (k = 0)
     - 8.0032
     - 1.86 / 0.81
     - 0.00 / 0.00
     - 1.86 / 0.76
     - 0.00 / 0.00
   * - after 6 halfbands
     - 8.0032
     - 1.86 / 0.81
     - 0.00 / 0.00
     - 1.85 / 0.76
     - 0.00 / 0.00

Without the FIR the noise rises by up to 1.86 dB (0.81 dB on average over the phases) at ratios
near 8, whatever the number of halfbands. With it the rise stays within 0.01 dB at every ratio
and phase, so the FIR takes this loss out of the 0.5 dB budget. The run also gives the ratios 5
and 8.0 and one halfband, which lie within these figures.

Loops
-----

The Costas detector is decision directed (sign(I) Q for BPSK, sign(I) Q - sign(Q) I for QPSK) and
the timing detector is Gardner's on the matched-filter output at two samples a symbol, on the
in-phase rail alone for BPSK, since the quadrature rail carries only noise in lock. Both update
once a symbol. We measure the detector slope and the variance of its output at zero error from
symbol streams at 6.8 dB Eb/N0, and take the jitter from linear theory, sigma^2 = 2 B_L T var /
slope^2. The squaring loss of the Costas detector follows from sigma^2 = B_L T / (S_L Es/N0).

.. list-table:: Costas jitter at B_L = 0.5% of the symbol rate, 6.8 dB Eb/N0 (``make sctc-model``)
   :header-rows: 1

   * - modulation
     - Es/N0
     - squaring loss
     - phase jitter
     - loss at BER 1e-3
   * - BPSK
     - 6.80 dB
     - 0.04 dB ((1 - 2 Pe)^2 gives 0.02 dB)
     - 32.5 mrad (1.86 deg)
     - 0.005 dB
   * - QPSK
     - 9.81 dB
     - 0.19 dB
     - 23.4 mrad (1.34 deg)
     - 0.025 dB

The Gardner detector has self-noise from the pulse tails, which grows as the roll-off falls, so
the timing loop must be much narrower than the carrier loop. The loss combines a Gaussian phase
error at the Costas jitter with a Gaussian timing error, averaged over the intersymbol
interference of random neighbours through the raised-cosine pulse.

.. list-table:: Timing jitter and loss at BER 1e-3 with the Costas loop at 0.5% (``make sctc-model``)
   :header-rows: 1

   * - modulation
     - roll-off
     - jitter at B_L T 0.001
     - loss
     - jitter at 0.002
     - loss
     - jitter at 0.005
     - loss
   * - BPSK
     - 0.35
     - 0.031 symbol
     - 0.094 dB
     - 0.043 symbol
     - 0.195 dB
     - 0.069 symbol
     - 0.588 dB
   * - BPSK
     - 0.5
     - 0.020 symbol
     - 0.034 dB
     - 0.029 symbol
     - 0.065 dB
     - 0.046 symbol
     - 0.168 dB
   * - QPSK
     - 0.35
     - 0.022 symbol
     - 0.068 dB
     - 0.031 symbol
     - 0.113 dB
     - 0.049 symbol
     - 0.268 dB
   * - QPSK
     - 0.5
     - 0.015 symbol
     - 0.040 dB
     - 0.021 symbol
     - 0.055 dB
     - 0.032 symbol
     - 0.103 dB

The Costas loop at its 0.5% limit costs at most 0.025 dB. A timing loop of 0.1% of the symbol
rate keeps the loop losses below 0.1 dB in every case, and 0.2% keeps them below 0.2 dB, while
0.5% fails the target for BPSK at roll-off 0.35. With the FIR in place the matched filter adds no
measurable loss, which leaves about 0.4 dB for the fixed-point arithmetic and the Doppler ramp.
We therefore plan the timing loop at 0.1% of the symbol rate.

The specification gives the loop ranges in Hz at each rate. The table lists the Costas bandwidth
at its 0.5% limit, the lock-in range of a second-order loop of damping 0.707 at that bandwidth
(about 0.42 B_L, for comparison), the range of the FLL discriminator on consecutive symbols with
the modulation removed (plus or minus Rs / 2M), and the timing loop's bandwidth at 0.1% and its
pull-in of plus or minus 200 ppm. The search hands over within one bin, 488 Hz, which the FLL
range covers at every rate by a factor of 8 or more. A second-order Costas loop would hold a
phase error of 2 pi x 10 kHz/s / wn^2 on the Doppler ramp, 2.76 rad at 16 ksym/s, which is why the
plan has a third-order loop, with no steady error on a ramp.

.. list-table:: Loop ranges in Hz (``make sctc-model``)
   :header-rows: 1

   * - modulation
     - symbol rate
     - Costas B_L
     - lock-in, second order
     - FLL range
     - timing B_L
     - timing pull-in
   * - BPSK
     - 16 ksym/s
     - 80
     - 34
     - 4,000
     - 16
     - 3.2
   * - BPSK
     - 20 ksym/s
     - 100
     - 42
     - 5,000
     - 20
     - 4
   * - BPSK
     - 250 ksym/s
     - 1,250
     - 531
     - 62,500
     - 250
     - 50
   * - BPSK
     - 1 Msym/s
     - 5,000
     - 2,122
     - 250,000
     - 1,000
     - 200
   * - QPSK
     - 180 ksym/s
     - 900
     - 382
     - 22,500
     - 180
     - 36
   * - QPSK
     - 250 ksym/s
     - 1,250
     - 531
     - 31,250
     - 250
     - 50
   * - QPSK
     - 1 Msym/s
     - 5,000
     - 2,122
     - 125,000
     - 1,000
     - 200

What the model leaves out
-------------------------

The model is floating point throughout. It has no Doppler rate in the search (10 kHz/s moves the
carrier by 160 Hz over a 16-block BPSK search, a third of a bin), no phase noise, and none of
the FLL, the pull-in of the loops, the lock detector or the sequencer. The prefilters, the
low-pass after the power and the unit's halfbands are stand-ins for filters that are not designed
yet. Each of these needs its own figure once the RTL exists.
