Suppressed-carrier telecommand numerics
=======================================

The suppressed-carrier mode is not built yet. Of rbx_sctc only the front end (derotation,
halfband cascade and low-pass FIR), the Farrow interpolator with its symbol NCO, the SRRC matched
filter, the Gardner timing detector, the timing loop filter, the carrier loop and the symbol lock
with its amplitude, Eb/N0 and soft bits exist in the RTL, as modules with unit testbenches that no
build includes, and the M-th power search in rbx_acq does not exist. The RTL section at the end
describes these modules. Every other figure in this section comes from the floating-point model
in ``dv/model`` (``sctc_model.py``, ``sctc_acq.py`` and ``sctc_mf.py``, with ``sctc_common.py``),
which ``make sctc-model`` runs into ``build/model/``, and has not been measured on RTL.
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
can then reject it. The lock detector is not in this model. Its figures on noise alone are in the
RTL section, subsection Symbol lock, so the probability of symbol lock on noise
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
halfbands cross there), and after a halfband of the unit it is 2.4 to 2.6 dB below. The model
uses the DDC's 15-tap HB1 for the unit's halfbands, as the RTL does. Its passband edge (3/32 of
its input rate) is exactly the widest signal edge of 0.75 Rs at r = 4, where the halfband's input
rate is 8 Rs.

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
the FLL, the pull-in of the loops, the lock detector or the sequencer. The prefilters and the
low-pass after the power are stand-ins for filters that are not designed yet. Each of these needs
its own figure once the RTL exists.

RTL
---

The front end of rbx_sctc, its Farrow interpolator, matched filter, timing detector, timing loop
filter, carrier loop and symbol lock are built as twelve modules in ``rtl/units``, with their widths
and constants in ``rtl/include/rbx_sctc_defs.vh``. The timing loop filter is not connected to the
interpolator yet. The rest of rbx_sctc is not built. There is no amplitude reciprocal for the
carrier loop, sequencer or register logic, and neither rbx_rx nor any build includes these modules.
They are checked by unit testbenches only.

.. list-table::
   :header-rows: 1

   * - module
     - input
     - output
     - function
   * - ``rbx_sctc_derot``
     - 16-bit I/Q at 8 Msps, 40-bit frequency word
     - 18-bit I/Q at 8 Msps
     - carrier NCO and complex multiply by its conjugate phasor
   * - ``rbx_sctc_hbcascade``
     - 18-bit I/Q at 8 Msps, k
     - 18-bit I/Q at 8 / 2^k Msps
     - k halfband decimators by two, k from 0 to 6
   * - ``rbx_sctc_lpf``
     - 18-bit I/Q at the cascade's output rate
     - 18-bit I/Q at the same rate
     - fixed 19-tap low-pass FIR
   * - ``rbx_sctc_krate``
     - 32-bit symbol word
     - k
     - band of the symbol word, combinational
   * - ``rbx_sctc_farrow``
     - 18-bit I/Q at the FIR's output rate, symbol word, k, 24-bit timing correction
     - 18-bit I/Q at 4 Rs, symbol flag, 16-bit mu
     - symbol NCO and piecewise parabolic interpolator
   * - ``rbx_sctc_mf``
     - 18-bit I/Q at 4 Rs with a symbol-instant flag, roll-off
     - 18-bit I/Q at 2 Rs with a symbol-instant flag
     - 49-tap SRRC matched filter at the symbol instant and half a symbol after it
   * - ``rbx_sctc_gardner``
     - the matched filter's output, BPSK or QPSK
     - 20-bit timing error at Rs
     - Gardner timing detector
   * - ``rbx_sctc_costas``
     - the matched filter's symbol-instant output, amplitude reciprocal, gains, preset
     - 40-bit carrier word with a load strobe, frequency and rate
     - Costas detector, FLL discriminator and third-order loop filter
   * - ``rbx_sctc_lock``
     - the matched filter's output, 16-bit AGC output at 8 Msps, lock settings
     - symbol lock and its events, amplitude, Eb/N0, lock metric, soft bits
     - lock windows, amplitude filter, Eb/N0 window, counters
   * - ``rbx_sctc_softbit``
     - symbol-instant I/Q, amplitude, AMP_FLOOR
     - 6-bit soft bits, one or two a symbol
     - division of each rail by the amplitude
   * - ``rbx_sctc_ebn0``
     - S1^2 and 2^E S2 - S1^2
     - 16-bit EBN0 word
     - difference of base-2 logs, as in the telecommand demodulator
   * - ``rbx_sctc_timing``
     - 20-bit timing error at Rs, TIMING_K1 and TIMING_K2
     - 24-bit timing correction at Rs
     - second-order timing loop filter

From the derotator on, the stream carries two fraction bits below the LSB of the AGC output, so
the 18-bit word has the same full scale as the 16-bit input and the rounding noise of each stage
stays a quarter of an input LSB.

Symbol word and halfband count
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The symbol NCO adds the 32-bit symbol word to its phase every clock and a symbol ends at each
wrap, so Rs = word x 64 MHz / 2^32, and 1 Msym/s is the word 2^26. After k halfbands the ratio of
the sample rate to the symbol rate is r = 8 Msps / (2^k Rs) = 2^29 / (2^k word). The band of k
holds the words with 4.0016 < r <= 8.0032, and the lower edge of each band is the upper edge of
the next, so ``rbx_sctc_krate`` compares the word with the six lower edges ceil(2^29 / (8.0032 x
2^k)) for k from 0 to 5 and counts the edges that the word lies below. A word above band 0 gives
k = 0 and one below band 5 gives 6. Such words fall outside every format, and the register checks
must keep them out.

.. list-table:: Symbol word bands
   :header-rows: 1

   * - k
     - words
     - symbol rates
   * - 0
     - 67,082,032 to 134,164,062
     - 999,600 to 1,999,200 sym/s
   * - 1
     - 33,541,016 to 67,082,031
     - 499,800 to 999,600 sym/s
   * - 2
     - 16,770,508 to 33,541,015
     - 249,900 to 499,800 sym/s
   * - 3
     - 8,385,254 to 16,770,507
     - 124,950 to 249,900 sym/s
   * - 4
     - 4,192,627 to 8,385,253
     - 62,475 to 124,950 sym/s
   * - 5
     - 2,096,314 to 4,192,626
     - 31,237.5 to 62,475 sym/s
   * - 6
     - 1,048,157 to 2,096,313
     - 15,618.8 to 31,237.5 sym/s

So 1 Msym/s runs at k = 0 with r = 8, and 16 ksym/s at k = 6 with r = 7.8125.

Derotation
^^^^^^^^^^

The carrier NCO has the carrier PLL's word format: the 40-bit phase adds the frequency word every
clock, so the carrier frequency is word x 64 MHz / 2^40 in two's complement. The phase adds the
word held before each clock edge, and a word presented with ``freq_load`` takes effect from the
next edge. The input strobe samples the phase of its own clock, whose top 20 bits go to the shared
sin/cos unit (``rbx_sincos``). The sample is multiplied by cos - j sin on one pipelined multiplier
over four clocks, as in the carrier PLL's wipe-off, and the pair sums I cos + Q sin and
Q cos - I sin are rounded to 18 bits. A tone at the word's frequency therefore leaves at zero
frequency with 4 x 32767/32768 times its input amplitude in output units. The output comes
13 clocks after the input strobe, and the strobes must be at least five clocks apart.

Halfband cascade
^^^^^^^^^^^^^^^^

Every stage is the DDC's HB1 (15 taps, centre tap one half, DC gain exactly one), whose side
coefficients come from the DDC's coefficient table (``rbx_ddc_hb_rom``), so nothing new is
generated. The passband must hold the SRRC signal up to (1 + 0.5) Rs / 2 = 0.75 Rs at the lowest
ratio r = 4.0016, and the last stage's input rate is then 2 r Rs, which puts the signal edge at
0.0937 of that rate. HB1's passband edge is 3/32 = 0.09375. On decimation the band from 0.4063 to
0.5 of the input rate folds onto the signal, and HB1 rejects it by 90.0 dB. Earlier stages see
the signal at a smaller fraction of their rate and have more margin. The noise between the signal
edge and the folding band is not protected here, because the FIR below removes it.

.. list-table:: HB1 side coefficients, in units of 2^-17
   :header-rows: 1

   * - taps
     - value
   * - 0, 14
     - -297
   * - 2, 12
     - 2,133
   * - 4, 10
     - -8,742
   * - 6, 8
     - 39,674
   * - 7
     - 65,536 (one half)

Sample 0 after reset or a change of k is an even sample of every stage. Each even sample of a
stage makes one output from the 15 newest samples of that stage, with the centre tap on the
seventh sample back. The stages share one engine with one multiplier per rail. An even sample
marks its stage pending, and the engine takes the lowest pending stage, multiplies its four
pre-added pairs on four consecutive clocks, adds the centre tap, rounds and hands the result to
the next stage, or to the output from stage k - 1. An output of the first stage is due every
16 clocks and one of stage s every 2^(s+4) clocks, so the engine is busy less than half the time,
and a stage is taken up well before its next even sample can change its delay line. A bound
assertion checks that no even sample ever reaches a stage whose output is pending or being
computed. The input strobes must be at least eight clocks apart, which the 8 Msps stream gives.

A change of k empties every stage and drops the work in flight, and the cascade then starts as
after reset. The input strobe in the clock of the change is dropped. After reset the cascade
holds k = 0 until the first clock, so with k above 0 a strobe in that first clock is dropped too.
With k = 0 the input passes through in one clock. The first output of stage 0 comes 11 clocks
after its even input.

.. list-table:: Cascade response, k halfbands, frequencies as fractions of the output rate 8 / 2^k Msps
   :header-rows: 1

   * - k
     - passband to 0.1874 (0.75 Rs at r = 4.0016)
     - worst alias into plus or minus 0.1874
   * - 1
     - within 0.0003 dB
     - 90.0 dB
   * - 2
     - within 0.0004 dB
     - 90.0 dB
   * - 3
     - within 0.0005 dB
     - 91.9 dB
   * - 4
     - within 0.0006 dB
     - 93.2 dB
   * - 5
     - within 0.0006 dB
     - 93.2 dB
   * - 6
     - within 0.0006 dB
     - 93.6 dB

Low-pass FIR
^^^^^^^^^^^^

``rbx_sctc_lpf`` runs the 19 taps of the table above at the rate of its input strobe. Each rail
pre-adds its nine symmetric pairs, forms each tap product from the signed powers of two of the
table, and sums the ten products in two registered levels, which is 30 adders a rail and no
multiplier. The output comes 6 clocks after the input strobe. The rejection is smallest at half
the rate, 48.16 dB, which the table above rounds to 48.2 dB.

Farrow interpolator
^^^^^^^^^^^^^^^^^^^

``rbx_sctc_farrow`` takes the FIR's output and makes exactly four samples a symbol. We use the
piecewise parabolic interpolator with alpha = 1/2 rather than the cubic Lagrange one. Its
intersymbol interference behind the FIR is 34 dB below the signal at the worst ratio and phase
(table above, against 49 dB for the cubic), which raises the noise by 0.008 dB at the BPSK
Es/N0 of 6.8 dB and by 0.017 dB at the QPSK Es/N0 of 9.8 dB. That is a small part of the 0.5 dB
loss target. In exchange it needs two multiplies an output on each rail instead of three, and its
coefficients need only adders, where the cubic's carry weights of 1/6. The two passes of Horner's
rule through a four-stage multiplier take 8 clocks, which the 8 clocks between inputs allow. The
cubic's three passes would take 12, so it would need a second multiplier a rail.

The output at mu between the inputs x(0) and x(1), with x(-1) before and x(2) after them, is

.. code-block:: text

   c2 = (x(-1) - x(0) - x(1) + x(2)) / 2
   c1 = (-x(-1) - x(0) + 3 x(1) - x(2)) / 2
   y  = (c2 mu + c1) mu + x(0)

A tone at 0.1 of the input rate (the signal edge 0.75 Rs lies at 0.094 to 0.187 of it) is
interpolated with an error of at most -27.6 dB of its amplitude over all mu, and one at 0.05 with at most -38.5 dB.
These are properties of the interpolator alone, not of the demodulator, whose loss is set by the
ISI figure above.

The symbol NCO keeps the time of the next output in input samples, as 2 integer and 32 fraction
bits, counted from the third newest input x(0). Its step is r / 4 in the same units,

.. code-block:: text

   s = floor(2^64 / (SYM_FREQ x 2^(k+5)))

because SYM_FREQ x 2^(k+5) / 2^32 = 4 Rs / (8 Msps / 2^k) is the output rate per input sample.
For example 1 Msym/s at k = 0 gives s = 2^33 (r = 8), and the word 67,074,982 at k = 1 gives
s = 4,297,136,839 (r = 4.00202). At every input strobe the NCO does one of two things:

* With a zero integer part an output is due. Its mu is the fraction, and the time becomes the
  fraction plus s + corr less 2^32.
* Otherwise the time drops by 2^32, one input.

We keep the time rather than a phase that counts outputs, because then the fraction is mu itself
and no output needs a division. The division is needed once per setting instead. A restoring
divider produces one quotient bit a clock, 65 in all, and starts on the clock after reset and
whenever the word or k differs from the one it last used. A strobe 67 or more clocks after the
clock in which the word or k changed uses the new step, and an earlier one the old step. After
reset the step is 2^32 until the first division is done. After reset
the time is 2, so the first output lies exactly on the first input.

The timing loop's correction ``corr`` is a signed 24-bit word in units of 2^-32 input sample per
output, sampled with each input strobe and added to s. A positive value lengthens the output
interval. 200 ppm of s is at most 1,718,674 (r = 8.0032), and the word reaches 976 ppm at r = 8
and 1,953 ppm at r = 4. The sum s + corr is clamped to 2^32 at the bottom, which holds the
interpolator to one output an input, and to 2^34 - 1 at the top, and ``step_sat`` pulses when an
output used a clamped step. Within the bands and plus or minus 200 ppm the clamp is never reached,
since r > 4.0016.

Every fourth output carries the symbol flag. A 2-bit count of the outputs sets its phase, and the
first output after reset is a symbol instant, so the timing loop moves the symbol instant through
the correction alone. ``out_mu`` gives the upper 16 bits of the output's fraction for the Gardner
detector.

Each rail forms 2 c2 and 2 c1 with adders in the clock after the strobe, and runs Horner's rule
on its own ``rbx_mul`` of four stages. The first pass multiplies 2 c2 by mu and starts in the clock
after the strobe, and the second multiplies the sum with 2 c1 by mu four clocks later. The output
comes 10 clocks after the input strobe that makes it due, and the strobes must be at least eight
clocks apart, which a bound assertion (``dv/chk/rbx_sctc_farrow_chk.sv``) checks along with the
output timing. The multipliers take 16 bits of mu with a one appended, that is mu read half an
LSB late, so the truncation has no bias and the factor never reaches one.

.. list-table:: Farrow rounding points
   :header-rows: 1

   * - point
     - mode and position
     - added error
     - range
   * - mu to the multipliers
     - truncation, 32 to 16 bits, read half an LSB late
     - at most 2^-17 of an input sample, none in the mean
     - 0 to 1 - 2^-17
   * - c2 mu
     - convergent, 15 bits of the 42-bit product, kept in units of 2^-2 of 2 c2
     - 0.036 LSB rms of the output at most
     - within 24 bits with 2 c1 added
   * - output
     - convergent, 20 bits of the 43-bit sum x(0) 2^20 + product
     - 0.29 LSB rms of the 18-bit word
     - saturated to 18 bits

.. list-table:: Farrow word widths, two's complement including the sign
   :header-rows: 1

   * - quantity
     - width
   * - NCO time, step, correction
     - 34 unsigned (32 fraction bits), 34 unsigned, 24
   * - divisor SYM_FREQ x 2^(k+5), remainder
     - 43 unsigned, 43 unsigned
   * - 2 c2, 2 c1
     - 20, 21
   * - multiplier operands, product
     - 24 and 18 (mu, 17 fraction bits), 42
   * - Horner sum 8 (c2 mu + c1)
     - 24
   * - output, ``out_mu``
     - 18, 16 unsigned

The magnitudes of the four weights add up to 1.5 at mu = 1/2, so the output can saturate from 2/3
of full scale on inputs that follow the signs of the weights. ``out_sat`` marks such an output,
and the AGC keeps the stream well below that level.

Matched filter
^^^^^^^^^^^^^^

``rbx_sctc_mf`` takes the interpolator's stream of four samples a symbol, in which ``in_symbol``
marks the sample that is a symbol instant. It keeps the last 50 samples of each rail in flops,
newest first, and computes an output only when a strobe moves a symbol instant, or the sample two
after one, into the centre (entry 24). The first output is the symbol instant I(k) and Q(k), the
second the mid point between symbols k and k + 1, and ``out_symbol`` tells them apart. The
``rolloff`` input (0 for 0.35, 1 for 0.5) is taken at the start of each output.

The taps are the transmit pulse of the model (``common.srrc``, unit energy a symbol over 49 taps)
divided by 4, so that a noise-free symbol of amplitude A, shaped by that pulse, reads A at its
instant. ``dv/model/gen_sctc_srrc.py`` rounds them half to even to 12 fraction bits and writes
the 25 distinct taps of each roll-off into ``rbx_sctc_srrc_rom.v``. Against the unrounded taps
the rounding costs 4.1e-6 dB of matched-filter SNR at roll-off 0.35 and 3.2e-6 dB at 0.5 (the
script's ``--report`` gives every width; even 8 fraction bits cost only 0.0012 dB), and the gain
at the symbol instant is 0.99981 and 1.00028.

.. list-table:: Taps in units of 2^-12
   :header-rows: 1

   * - roll-off
     - centre tap
     - sum of magnitudes
     - gain at the symbol instant
   * - 0.35
     - 1,122
     - 1.514
     - 0.99981
   * - 0.5
     - 1,164
     - 1.399
     - 1.00028

Each output takes 25 products a rail, because the symmetric taps are pre-added in pairs (24
pairs and the centre tap). Two multipliers a rail (``rbx_mul``, three stages, 19 x 12 bits) work
through them in 13 steps, four multipliers in all for I and Q. At 1 Msym/s the interpolator's
strobes come every 16 clocks on average and never closer than 8, and the two outputs of a symbol
are two strobes, at least 16 clocks, apart, so the 13 steps always end before the next output
starts. A strobe that arrives during the steps shifts the history, and the reads then take the
entry one further on. The steps read the history in the 13 clocks after the starting strobe, so
at most one further strobe may fall in them, which any spacing of 7 clocks or more ensures. A
start that falls while the steps still run is dropped.

.. list-table:: Multiplier schedule of one output
   :header-rows: 1

   * - step
     - multiplier A
     - multiplier B
   * - 0 to 10
     - pair s (taps s and 48 - s)
     - pair s + 13 (taps s + 13 and 35 - s)
   * - 11
     - pair 11
     - centre tap 24 alone
   * - 12
     - pair 12
     - idle (coefficient zero)

The products of both multipliers are added into a 32-bit sum a rail, which is rounded and
saturated to 18 bits. The output comes 19 clocks after the strobe that starts it, that is after
the strobe of the sample 24 behind the centre.

Gardner detector
^^^^^^^^^^^^^^^^

``rbx_sctc_gardner`` keeps the last symbol-instant output and the mid point after it, and at the
next symbol instant forms

    e = I(mid) (I(k-1) - I(k)) + Q(mid) (Q(k-1) - Q(k)),

where the quadrature term is zero while ``qpsk`` is clear, because the quadrature rail carries
only noise in BPSK lock. The differences are 19 bits and the products 37 bits. One multiplier
takes the in-phase product and then the quadrature one on the next clock, and the error leaves
7 clocks after the symbol-instant strobe. The first error after reset needs a symbol, a mid
point and the next symbol. A symbol with no mid point since the last one gives no error.

The sum of the two products is in square LSB of the 18-bit stream and is rounded half to even
by 17 bits to a 20-bit error. Each product is below 2^35 in magnitude, so the error stays within
plus or minus (2^19 - 2) and needs no saturation. The error is positive when the flagged sample
lies before the symbol centre, so the timing loop must move the sampling later on a positive
error. For a noise-free QPSK stream of amplitude 32768 (a quarter of full scale) the mean error
peaks near a quarter symbol at about 2,950 for roll-off 0.35 and 3,880 for 0.5, and falls
through zero at zero offset.

Carrier loop
^^^^^^^^^^^^

``rbx_sctc_costas`` runs once a symbol on the matched filter's symbol-instant I and Q and sends a
new carrier word to ``rbx_sctc_derot``. Its frequency integrator f holds the carrier word in the
carrier PLL's format with 32 fraction bits (72 bits), and its rate integrator r holds the word per
symbol with 32 fraction bits (56 bits), so, as in the carrier PLL, a change of coefficients is
bumpless. The coefficients, the modulation and the FLL gain are latched from their inputs on a
symbol strobe with ``cfg_load`` set, and that symbol's update already uses them.

.. list-table::
   :header-rows: 1

   * - port
     - direction, width
     - meaning
   * - ``symbol``, ``sym_i``, ``sym_q``
     - in, 1, 18, 18
     - symbol-instant strobe and sample, at least 33 clocks apart
   * - ``amp_recip``, ``amp_norm``
     - in, 25, 5
     - reciprocal R = floor(2^47 / (A 2^n)) of the clamped amplitude estimate A and its shift n,
       as in the carrier PLL, sampled with the strobe
   * - ``cfg_load``, ``cfg_qpsk``, ``coef_k1`` to ``coef_k3``, ``coef_fll``
     - in, 1, 1, 22 each
     - COSTAS_K1 to K3 and FLL_K words and MOD, taken with the strobe
   * - ``fll_en``, ``hold``
     - in, 1, 1
     - FLL pull-in instead of the Costas loop, and hold, sampled with the strobe
   * - ``preset_load``, ``preset_word``
     - in, 1, 40
     - loads f from the hand-over word (bin x 2^23) or PRESET and clears r
   * - ``loop_clear``
     - in, 1
     - clears f, r, the FLL history and ``sat_seen``
   * - ``freq_load``, ``freq_word``
     - out, 1, 40
     - new carrier word for the derotator, once per symbol and on a preset or clear
   * - ``loop_freq``, ``loop_rate``
     - out, 40, 40
     - integer part of f (FREQ) and r with 16 fraction bits (RATE), both truncated
   * - ``loop_err``, ``loop_fll_err``
     - out, 24, 24
     - last phase error and FLL error, LSB 2^-16 rad
   * - ``evt_sat``, ``sat_seen``
     - out, 1, 1
     - a limit was hit in this update, and a sticky copy cleared by ``loop_clear``

The detectors are normalized by the amplitude estimate through its reciprocal rather than by a
shift. A shift would leave the detector gain, and so the loop bandwidth, uncertain by up to a
factor of two, and the register section asks for the errors to be divided by A. The stream
carries two fraction bits below the AGC-output LSB and A has eight, so each rail becomes

    u = round(x R 2^(n - 25)), saturated to 24 bits,

which is x / A with 16 fraction bits (n above 25 acts as 25). The phase error is then

.. code-block:: text

    BPSK: e = u_Q sign(u_I)
    QPSK: e = round((u_Q sign(u_I) - u_I sign(u_Q)) / 2)

saturated to 24 bits, with the sign of zero taken as positive. Both have a slope of one per
radian at high SNR, since A is the rail magnitude in both modes, so one set of coefficients
gives the same bandwidth for BPSK and QPSK.

The FLL discriminator takes the rails to 12 fraction bits (v = round(u / 16), 16 bits, plus or
minus 8), removes the modulation by squaring for BPSK and squaring twice for QPSK, and forms the
cross product with the previous symbol's power:

.. code-block:: text

    z = v^2:      Re = round((v_I^2 - v_Q^2) / 2^12), Im = round(v_I v_Q / 2^11), 16 bits each
    QPSK:         z = z^2 in the same way
    d = Im(z_k conj(z_(k-1))) = Im z_k Re z_(k-1) - Re z_k Im z_(k-1)
    BPSK: e_f = round(d / 2^9),  QPSK: e_f = round(d / 2^14), saturated to 24 bits

At unit amplitude d is sin(2 dphi) for BPSK and 16 sin(4 dphi) for QPSK, where dphi is the
phase advance from one symbol to the next, so e_f is sin(M dphi) / M with a slope of one. It
spans plus or minus Rs / 2M, as the loop ranges table gives. Noise adds to the magnitude of z on average, so the
FLL gain rises at low SNR by about (1 + 1 / (Es/N0))^M, which a first-order FLL tolerates. The
first symbol after reset, a clear, a preset or a held symbol has no predecessor, and its e_f is
zero.

The loop uses one multiplier (25 x 26 bits, three stages) on a fixed schedule of 33 clocks: the
two normalizations, the three products of each squaring, the two cross products and the four
coefficient products. A gain K = m 2^(16 - s) times an error in 2^-16 rad is m e 2^(32 - s)
in 2^-32 word, shifted left for s up to 32 and rounded right above. Each symbol then computes,
with the values of f and r from before the update,

.. code-block:: text

   Costas:  word = round(f + K1 e)    f = f + K2 e + r    r = r + K3 e
   FLL:     word = round(f)           f = f + KF e_f      r unchanged
   hold:    word = round(f)           f and r unchanged

The word leaves with ``freq_load`` 32 clocks after the strobe and f and r are complete a clock
later. A preset or clear abandons an update in flight. Every rounding is half to even.

.. list-table::
   :header-rows: 1

   * - point
     - position
     - range and limit
   * - normalized rail u
     - x R to 2^-16, by 25 - n bits
     - 24 bits, plus or minus 128
   * - phase error e (QPSK)
     - difference by one bit
     - 24 bits, raises ``evt_sat``
   * - FLL rail v
     - u by 4 bits
     - 16 bits, plus or minus 8
   * - power z
     - squares by 12 bits, product by 11
     - 16 bits
   * - FLL error e_f
     - cross product by 9 (BPSK) or 14 (QPSK) bits
     - 24 bits, and below 2^22 in magnitude because z has 16 bits, so the clamp never acts
   * - coefficient terms
     - m e 2^(32 - s), rounded only for s above 32
     - below 2^71 in magnitude, inside the range of f (the K1 and KF clamps never act)
   * - carrier word
     - f + K1 e to the integer word
     - 40 bits, raises ``evt_sat``
   * - frequency integrator f
     - none
     - 72 bits, the 40-bit word range, raises ``evt_sat``
   * - rate integrator r
     - none
     - 56 bits, plus or minus 2^23 words per symbol, raises ``evt_sat``

The coefficients follow the carrier PLL's third-order shape with T = 1 / Rs, w0 = B_L / 0.7845,
a = 1.1 and b = 2.4, so K1 = b w0 / k_n, K2 = a w0^2 T / k_n and K3 = w0^3 T^2 / k_n with
k_n = 3.657e-4 rad/s per word, and they are loaded as m and s in the same way. Note that this
shape has a lightly damped pole pair at 0.69 w0 with a decay rate of 0.15 w0, so the loop rings
for a few milliseconds after a phase step at 1 Msym/s (about 7 ms to settle within 0.5 mrad
from a large step). The FLL is a first-order loop whose error shrinks by g = KF k_n / Rs each
symbol. We take g = 1/64, a time constant of 64 symbols, so FLL_LEN = 10 leaves 16 time
constants and the 10 kHz/s ramp lags by 10 kHz/s x 64 / Rs, 0.64 Hz at 1 Msym/s. Every gain scales
with Rs at a fixed B_L T.

.. list-table:: Coefficient words at B_L = 0.5% of the symbol rate and g = 1/64
   :header-rows: 1

   * - symbol rate
     - COSTAS_K1
     - COSTAS_K2
     - COSTAS_K3
     - FLL_K
   * - 1 Msym/s (B_L 5 kHz)
     - 0x069f8c
     - 0x0feea0
     - 0x16b0fa
     - 0x06a2fa
   * - 180 ksym/s, QPSK (900 Hz)
     - 0x09e5bf
     - 0x11abcf
     - 0x19fed8
     - 0x09eaaf
   * - 16 ksym/s, BPSK (80 Hz)
     - 0x0ca360
     - 0x15f45a
     - 0x1cb539
     - 0x0ca6e3

The word goes to the derotator, whose phase it moves from the next clock, and the ten symbols or
so of filter delay between the derotator and the matched filter sit inside the loop, which is
why the bandwidth is kept at 0.5% of Rs or less. The unit testbench closes the loop without
that delay.

Symbol lock
^^^^^^^^^^^

``rbx_sctc_lock`` takes the matched filter's output and uses only the symbol instants (``in_symbol``
set). Each instant starts a schedule of 31 clocks on one shared multiplier of 34 by 34 bits and
four stages, so the symbol strobes must be at least 40 clocks apart, which every rate up to
1 Msym/s (64 clocks a symbol) gives. The unit also takes the 8 Msps AGC output, whose power it
sums for the amplitude floor on a small multiplier of its own. ``restart`` (the return to the
search state) and a low ``enable`` empty the windows and drop lock without evt_loss, and the next
symbol loads the amplitude estimate. A low ``enable`` also clears the status.

.. list-table:: Schedule, in clocks after the symbol strobe
   :header-rows: 1

   * - clock
     - step
   * - 1, 2
     - I^2 and Q^2 enter the multiplier, S1 takes abs(D), the amplitude difference and then the
       new amplitude
   * - 3
     - the soft-bit dividers start
   * - 5 to 7
     - S2 takes the squares, s = I^2 + Q^2 and u = I^2 - Q^2 are formed and, for BPSK, added to
       the window sums
   * - 8, 9, 13
     - s' = s 2^-17 and u' = u 2^-17 squared, and for QPSK s'^2 - 2 u'^2 and s'^2 added
   * - 14
     - the lock and Eb/N0 windows close, with the power sum of the AGC samples
   * - 15 to 22
     - means, THR times the right side, A^2, FLOOR times the power, both tests
   * - 23
     - window decision, runs, lock and its events, lock metric
   * - 24 to 29
     - S1^2 and 2^E S2 - S1^2, and the Eb/N0 normalizer starts
   * - 32, 33
     - soft bit of I, then of Q for QPSK

The amplitude estimate A has 8 fraction bits over the AGC-output LSB, so the AMPLITUDE word reads
it as it is. The stream has 2 fraction bits, so a rail value D reads 64 abs(D) in units of A. The
first symbol after an enable or a restart loads A with 64 abs(I) for BPSK and 32 (abs(I) +
abs(Q)) for QPSK, and each later symbol adds the difference to that value times 2^-AMP_SHIFT,
rounded half to even. The soft bits and the floor use A after the update of their own symbol.

For BPSK the window sums the exact s and u of each symbol in 52 bits. For QPSK the fourth power
would need 70 bits a symbol, so we round s and u half to even by 2^17 to 19 bits first (u' signed)
and sum s'^2 - 2 u'^2 and s'^2, which is 4 I^2 Q^2 - (I^2 - Q^2)^2 and (I^2 + Q^2)^2 in units of
2^34. At the close both sides are divided by 2^(w+5), rounded half to even, to 33 bits, and the
window passes the coherence test when left x 2^16 >= THR x right.

The floor needs P SYM_FREQ, and the window lasts 2^w symbols of 2^29 / SYM_FREQ samples of the
8 Msps stream, so P SYM_FREQ / 2^29 is the power summed over the window divided by 2^w. The unit
therefore needs neither SYM_FREQ nor a division. Each AGC sample gives i^2 + q^2 rounded half to
even by 2^8, and these add into a 48-bit sum that saturates. A sample counts in the window that
closes 4 or more clocks after its strobe. At the close the sum is divided by 2^w, rounded half to
even and limited to 2^33 - 1, giving Pw, and the window passes the floor when

.. code-block:: text

   R A^2 > FLOOR Pw 2^16          (R = 1 for BPSK, 2 for QPSK)

which is the register section's test with A in its register units. The two agree exactly when the
window lasts 2^w nominal symbols, and a timing loop 200 ppm off moves the floor by 200 ppm. FLOOR = 0
passes every window. Runs of passing and failing windows give lock and loss as in the
telecommand demodulator (LOCK_CNT and LOSS_CNT, 0 acting as 1).

LOCK_METRIC holds both sides of the last test after the division by 2^(w+5), shifted right
together, rounded half to even, until the right side is below 2^14. The right side is in bits
31:16 and the signed left side in bits 15:0. The ratio of the two is the coherence of the window
(1 for noise-free symbols in lock, 0 on average for noise).

The Eb/N0 window takes 2^E bits with each rail of a QPSK symbol as a bit, so a QPSK window closes
after 2^(E-1) symbols. S1 (30 bits) sums abs(D) and S2 (47 bits) sums D^2. S1^2 and 2^E S2 - S1^2
are 60-bit words, and ``rbx_sctc_ebn0`` takes their logs as the telecommand demodulator does
(numerics of the telecommand demodulator, Rounding points). A zero term gives 0x7FFF.

A soft bit is 8 D / A, which is abs(D) 2^9 / A in the units above, so a noise-free symbol of
amplitude a stream LSB (A = 64 a) reads exactly plus or minus 8. ``rbx_sctc_softbit`` divides
abs(D) 2^9 (27 bits) by max(A, AMP_FLOOR, 64) on two serial dividers (``rbx_divu``, 28 clocks),
one a rail, and rounds the quotient half to even from the remainder. A magnitude above 31 reads
31 and pulses ``evt_sat``, and a magnitude of 0 reads 1. A positive soft bit means a positive
rail value. The I bit leaves 32 clocks after the symbol strobe and the Q bit of a QPSK symbol in
the next clock. SYMBOLS counts the symbol instants taken and BITS the soft bits that leave while
symbol lock is high, both since the enable. ``evt_sat`` also pulses when the power sum saturates.

.. list-table:: Symbol lock rounding points and widths
   :header-rows: 1

   * - point
     - mode
     - width
   * - amplitude step, times 2^-AMP_SHIFT
     - half to even
     - 24 unsigned, 2^-8 AGC LSB
   * - QPSK s and u, times 2^-17
     - half to even
     - 19 (u' signed)
   * - window sides, times 2^-(w+5)
     - half to even
     - 52 before, 33 after
   * - AGC power, i^2 + q^2 times 2^-8, and the window power times 2^-w
     - half to even
     - 48 saturating, 33 limited
   * - lock metric
     - half to even
     - 16 and 16
   * - soft bit, abs(D) 2^9 / A
     - half to even from the remainder
     - 6, limited to plus or minus 31, never zero
   * - Eb/N0 terms and word
     - as the telecommand demodulator
     - 60, 16

Synthesized alone at the slow corner (1.08 V, 125 C), the three modules take 17,819 cells, 1,990
of them registers, and meet the 64 MHz clock, with the shared multiplier's last adder as the
latest path.

We recommend THR = 0x8000 (0.5), LOCK_CNT = 4 and LOSS_CNT = 4, with LOCK_WIN = 5 (32 symbols)
for BPSK and LOCK_WIN = 7 (128 symbols) for QPSK. The fourth-power test spreads far more on noise
than the BPSK one, so QPSK needs the longer window. ``dv/model/sctc_lock_model.py`` (``make
sctc-model``) runs the coherence test on ideal symbol-instant values (fixed seed, 100,000 BPSK and 25,000 QPSK windows).
At the recommended settings noise alone passes a BPSK window with 1.1e-3 and a QPSK window with
1.6e-4, so four windows in a row pass with 1.6e-12 and 7e-16, and at 6.8 dB Eb/N0 no window of
either was missed. One lock window of 32 symbols at 16 ksym/s lasts 2 ms, so at 1.6e-12 a window
noise alone declares lock about once in 40 years at that rate, and once in 8 months at
1 Msym/s. The QPSK figure gives about once in 6,000 years at 1 Msym/s. With 16-symbol windows BPSK passes
noise with 0.018 (9e-8 for four in a row) and QPSK with 64 symbols with 4.7e-3 and misses 1.9e-3
of its windows at 6.8 dB. The floor was off in all of these figures, so they hold for any FLOOR.

.. list-table:: Coherence test per window (``dv/model/sctc_lock_model.py``)
   :header-rows: 1

   * - modulation, window
     - THR
     - noise alone
     - four in a row
     - miss at 6.8 dB
   * - BPSK, 16
     - 0.5
     - 1.75e-2
     - 9.3e-8
     - 7.5e-5
   * - BPSK, 32
     - 0.5
     - 1.12e-3
     - 1.6e-12
     - 0 of 100,000
   * - QPSK, 64
     - 0.5
     - 4.66e-3
     - 4.7e-10
     - 1.88e-3
   * - QPSK, 128
     - 0.5
     - 1.60e-4
     - 6.6e-16
     - 0 of 25,000
   * - QPSK, 128
     - 0.625
     - 0 of 25,000
     - below 1e-18
     - 4.84e-2


Timing loop filter
^^^^^^^^^^^^^^^^^^

``rbx_sctc_timing`` turns the Gardner error into the correction ``corr`` of the symbol NCO, once a
symbol. It is a proportional and integral filter, so with the error e(n) of symbol n it forms

.. code-block:: text

   p(n)    = sat40([K1 e(n)])
   v(n)    = sat40(v(n-1) + [K2 e(n)])
   corr(n) = sat24(round(v(n) + p(n)))

where each gain is K = m 2^(16 - s) from the mantissa m (bits 15:0) and the shift s (bits 21:16)
of TIMING_K1 and TIMING_K2. The proportional term p and the integrator v carry 16 fraction bits
below the correction LSB, [ ] is the rounding to that LSB and sat40 holds them within 40 bits, the
range of the 24-bit correction. The final rounding drops the 16 fraction bits.

We keep the loop in the interpolator's own units, because they make the loop gain independent of
k. A correction c lengthens each of the four outputs of a symbol by c 2^-32 input samples, and the
symbol then lasts 4 (s + c) 2^-32 input samples instead of r = 4 s 2^-32. The sampling instant
therefore moves by c / s symbol per symbol, whatever the input rate. The step s = r 2^30 lies
between 4.0016 x 2^30 and 8.0032 x 2^30 in every band, so the gain 1 / s of the correction varies
by at most a factor of two over all symbol rates, and the coefficients absorb it through s below.
The register section words these gains in symbol-word LSB per symbol of timing error. The RTL
takes them in correction LSB per LSB of the error, and that section has to follow when the
register group is built.

Loop design
"""""""""""

With the timing offset tau (symbol centre less sampling instant, in symbols), a detector of slope
Kd (error LSB per symbol) and a received rate (1 + delta) times the programmed one, the loop is

.. code-block:: text

   e(n)       = Kd tau(n)
   tau(n + 1) = tau(n) - c(n) / s - delta

to first order. The usual second-order design for a loop bandwidth B_L T and damping zeta gives

.. code-block:: text

   theta = B_L T / (zeta + 1 / (4 zeta))
   K1    = 4 zeta theta / (1 + 2 zeta theta + theta^2) x s / Kd
   K2    = 4 theta^2    / (1 + 2 zeta theta + theta^2) x s / Kd

and each gain is written with the largest shift that keeps m within 16 bits. Kd is the slope at
the working amplitude. The detector's testbench measures 16,854 for noise-free QPSK of amplitude
32768 (a quarter of full scale) at roll-off 0.35, from its points at plus and minus 1/16 symbol.
BPSK uses the in-phase rail alone and has half that slope, and the slope grows with the square of
the amplitude until the error is divided by the amplitude estimate. The examples below are for
B_L T = 0.001, zeta = 0.707 and Kd = 16,854.

.. list-table:: Timing loop coefficients at 0.1% of the symbol rate
   :header-rows: 1

   * - symbol rate
     - word, k
     - step s
     - K1 (value)
     - K2 (value)
   * - 1 Msym/s
     - 67,108,864, 0
     - 8,589,934,592 (r = 8)
     - 0x15A9AA (1357.31)
     - 0x1FE7A5 (1.80972)
   * - 999,495 sym/s
     - 67,074,982, 1
     - 4,297,136,839 (r = 4.002)
     - 0x16A9C0 (678.99)
     - 0x20E7C3 (0.90533)
   * - 16 ksym/s
     - 1,073,742, 6
     - 8,388,606,625 (r = 7.8125)
     - 0x15A5B0 (1325.50)
     - 0x1FE238 (1.76733)

A rate offset delta is held by the integrator at c = -s delta / (1 + delta), which is 1,717,643
at 1 Msym/s for +200 ppm. The integrator spans plus or minus 2^23, that is 976 ppm at r = 8.0032
and 1,952 ppm at r = 4.0016, so 200 ppm uses at most a fifth of it in every band. At this
bandwidth the natural frequency is wn T = 8 zeta B_L T / (1 + 4 zeta^2) = 0.00189 rad per
symbol, and the lock-in range 2 zeta wn T / 2 pi is 424 ppm of the symbol rate, so plus or minus
200 ppm is reached without a cycle slip. The proportional term at the peak of the S-curve
(about 2,750 at the amplitude above) is 3.7 x 10^6, so the mean error alone keeps the sum within
the correction's range during pull-in.

The detector's pattern noise does not. At roll-off 0.35 single errors reach several thousand LSB
on many symbols even in lock, and with K1 = 1357 an error of 6,180 already fills the 2^23 of the
correction. Behind the real interpolator, matched filter and detector (test
``sctc_timing_chain``) the correction clamps on about a fifth of the symbols, which lowers the
effective proportional gain and the damping, and during pull-in the integrator overshoots to as
much as 91% of its range, against the 20% that 200 ppm needs. The loop still pulls in and holds
its offset, but with noise on top the margin is small, and ``out_sat`` fires on most lock windows,
so the saturation count of the EVENTS word says little for this loop. A correction two to four
bits wider at the interpolator would hold the proportional term at this bandwidth.

Timing and control
""""""""""""""""""

One ``rbx_mul`` of four stages (20 x 17 bits) takes the error times m1 in the clock of the error
strobe and the error times m2 in the next. Each product is scaled by 2^(32 - s), rounded and
saturated, the integrator and the proportional term are updated 7 clocks after the strobe, and
``corr`` changes with ``out_valid`` 10 clocks after it. The strobes must be at least six clocks
apart, because the shifts of an update are held until its second product is scaled. A bound
assertion (``dv/chk/rbx_sctc_timing_chk.sv``) checks the spacing and the output timing.

.. list-table:: Timing loop filter ports
   :header-rows: 1

   * - port
     - width
     - function
   * - ``enable``
     - 1
     - While low the integrator and the proportional term are zero, updates in flight are dropped
       and ``sat_seen`` is cleared.
   * - ``hold``
     - 1
     - While high the proportional term is zero and an update leaves the integrator unchanged.
   * - ``symbol``
     - 1
     - Symbol boundary of the symbol NCO, at which a pending coefficient pair is taken.
   * - ``cfg_load``, ``cfg_k1``, ``cfg_k2``
     - 1, 22, 22
     - New TIMING_K1 and TIMING_K2 from the unit's active copy.
   * - ``err_valid``, ``err``
     - 1, 20
     - Gardner error, signed.
   * - ``out_valid``, ``corr``
     - 1, 24
     - Correction, signed, to the interpolator's ``corr``.
   * - ``out_sat``
     - 1
     - With ``out_valid`` when the update saturated a term, the integrator or the correction.
   * - ``sat_seen``
     - 1
     - Sticky ``out_sat``, cleared while ``enable`` is low.

A ``cfg_load`` stores the pair, and the filter takes it at the next ``symbol`` strobe, or in the
same clock when both come together. While ``enable`` is low it takes the pair on the next clock.
An update uses the pair held in the clock of its error strobe, so an error that comes with the
symbol strobe still uses the old pair. ``hold`` and ``enable`` reach ``corr`` three clocks after
they change. An update under ``hold`` still gives ``out_valid``, with ``corr`` from the
integrator alone. The integrator's top value rounds to 2^23, so a full integrator reads
2^23 - 1 and flags the correction's saturation.

.. list-table:: Timing loop rounding points
   :header-rows: 1

   * - point
     - mode and position
     - added error
     - range
   * - each term
     - exact for s up to 32, convergent by s - 32 bits of the 37-bit product above that
     - at most 2^-17 correction LSB, none in the mean
     - saturated to 40 bits
   * - integrator
     - exact
     - none
     - saturated to 40 bits
   * - correction
     - convergent, 16 bits of the 41-bit sum v + p
     - 0.29 LSB rms of the correction
     - saturated to 24 bits

.. list-table:: Timing loop word widths, two's complement including the sign
   :header-rows: 1

   * - quantity
     - width
   * - error, mantissa operand, product
     - 20, 17 (m unsigned), 37
   * - scaled product before the clamp
     - 69 (16 fraction bits)
   * - proportional term, integrator
     - 40 (16 fraction bits)
   * - sum, correction
     - 41 (16 fraction bits), 24

Rounding points
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - point
     - mode and position
     - added error
     - range
   * - NCO phase to the sin/cos table
     - truncation, 40 to 20 bits
     - none in the mean, because the table is read half a phase LSB late
     - whole cycle
   * - sin and cos
     - the shared unit's convergent rounding
     - at most 0.62 LSB of 32767
     - plus or minus 32767
   * - derotator pair sums
     - convergent, 13 bits of the 33-bit sum
     - 0.29 LSB rms of the 18-bit word (0.07 input LSB)
     - saturated to 18 bits
   * - each halfband output
     - convergent, 17 bits of the 39-bit accumulator
     - 0.29 LSB rms of the 18-bit word
     - saturated to 18 bits
   * - FIR output
     - convergent, 10 bits of the 30-bit sum
     - 0.29 LSB rms of the 18-bit word
     - saturated to 18 bits
   * - matched-filter taps
     - round half to even to 12 fraction bits, in the generator
     - 4.1e-6 dB of SNR at most
     - largest tap 1,164 of 2,047
   * - matched-filter output
     - convergent, 12 bits of the 32-bit sum
     - 0.29 LSB rms of the 18-bit word
     - saturated to 18 bits
   * - timing error
     - convergent, 17 bits of the 37-bit sum
     - 0.29 LSB rms of the 20-bit word
     - within plus or minus (2^19 - 2), no saturation

Only the phase is truncated, and its bias is cancelled in the table, so no truncation bias can
reach a loop. At k = 6 the eight rounding points from the derotator to the FIR add at most
0.82 LSB rms of the 18-bit word (0.2 input LSB), even before the later stages filter the noise of
the earlier ones, which is far below the noise that the AGC holds on the stream.

.. list-table:: Word widths, two's complement including the sign
   :header-rows: 1

   * - quantity
     - width
   * - derotator input, output
     - 16, 18 (2 fraction bits)
   * - carrier phase and frequency word, table phase
     - 40, 20
   * - derotator product, pair sum
     - 32, 33
   * - halfband pair sum, coefficient, product, accumulator
     - 19, 18 (17 fraction bits), 37, 39
   * - FIR pair sum, tap product and sum
     - 19, 30 (10 fraction bits)
   * - stage outputs
     - 18
   * - matched-filter pair sum, coefficient, product, sum
     - 19, 12 (12 fraction bits), 31, 32
   * - timing-error difference, product, sum, output
     - 19, 37, 37, 20

Saturation
^^^^^^^^^^

Each module has an ``out_sat`` pulse. The derotator saturates only where the input magnitude
exceeds the full scale of one rail, which a 16-bit sample can reach at its corners. The sum of
the magnitudes of the halfband taps is 1.245 and that of the FIR taps is 1.598, so a halfband can
saturate from about 0.80 and the FIR from about 0.63 of full scale, on inputs that follow the
signs of the taps. The matched filter's tap magnitudes sum to 1.514 at roll-off 0.35, so it can
saturate from about 0.66 of full scale in the same way. The cascade pulses ``out_sat`` for a saturated result of any stage, in the
clock in which the result is handed on. The AGC holds the stream far enough below full scale
that none of this happens in normal operation, and each testbench provokes it on purpose.

Verification
^^^^^^^^^^^^

Each testbench holds an integer model written from this section and compares every output bit
for bit, the saturation flags included. The derotator's model takes its sin and cos from a second
instance of the shared unit, which has its own tests. Each testbench starts from reset, checks
that nothing leaves before the first input, and resets once in mid-stream. Bound assertions
(``dv/chk/rbx_sctc_derot_chk.sv``, ``rbx_sctc_hb_chk.sv``, ``rbx_sctc_farrow_chk.sv`` and
``rbx_sctc_timing_chk.sv``) check the strobe spacing of these four modules, the latency of the
derotator, the interpolator and the loop filter, and the cascade's schedule.
``dv/chk/rbx_sctc_lock_chk.sv`` checks that the symbol strobes of the lock unit are at least 40
clocks apart, the soft-bit timing, that no soft bit reads 0 or -32, and that lock events come only
at the decision step. The matched filter, the timing detector and the carrier loop have no bound
checker yet.
The interpolator's model is given s, the clamp and the formulas of its
subsection, and its step division is done with 64-bit integers rather than bit by bit. The measured column gives the
worse of the simulator and Verilator, which differ only in the random samples.

The loop filter's testbench closes the loop on a model of the symbol timing rather than on the
interpolator and the detector. Each symbol it draws the error Kd / 2 pi x sin(2 pi tau), rounded,
with Kd = 16,854, and moves tau by 1 - (1 + delta)(1 + c / s) with the correction of the symbol
before, so the loop sees a symbol of extra delay. The coefficients come from the formulas of the
loop design for the step of each case. The stream carries no noise, so the residual offset shows
the rounding of the loop alone, and the limit of 0.001 symbol is a thirtieth of the jitter that
noise gives at this bandwidth.

The chain testbench drives the interpolator at 8 Msps with symbols shaped by the continuous
SRRC pulse at the received rate and takes the offset of each flagged output from the strobe that
made it due and its ``out_mu``. The pattern noise of the detector sets its residual, so the limit
on the largest offset is the rms jitter that noise adds at 6.8 dB (0.022 symbol, section Loops),
and the limit on the mean is the detector's zero tolerance. The measured column gives both
engines, whose random symbols differ.

The matched filter's testbench computes its taps from the SRRC formula on its own, so the
impulse response checks the generated table as well as the filter. Its noise-free streams are
random BPSK and QPSK symbols of amplitude 32768 through the same transmit pulse, rounded to
integers, with strobes 8 to 20 clocks apart. The pulses of both ends are cut at six symbols, which
leaves intersymbol interference of up to 0.82% of the amplitude at roll-off 0.35 and 0.34% at 0.5,
and the limit adds 2 LSB for the rounding. The detector's S-curve runs it behind the matched
filter on 400 noise-free QPSK symbols at each offset, with the symbols shaped at the offset from
the continuous pulse.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - figure
     - limit
     - measured
   * - ``sctc_derot``
     - 3,000 random full-scale samples under random frequency words; tones at +150.15 kHz,
       -200 kHz and 1 Hz with the word of their frequency
     - largest distance of an output from its mean, amplitude of the mean
     - 2 input LSB, 4 x 32767/32768 x A within 1 input LSB
     - 1.13 input LSB
   * - ``sctc_hb``
     - for each k, 200 random outputs with full-scale runs and strobes 8 to 11 clocks apart;
       tones at 0.1874 and -0.1 of the output rate, at 0.8126 and at 2^(k-1) - 0.1874 (worst
       alias of the last and first stage); a change of k with work in flight
     - passband gain against the response of the taps, alias rejection
     - 0.01 dB, 88 dB (90.0 dB less the measurement error of the rounded output)
     - within 0.0001 dB, 91.4 dB at least
   * - ``sctc_lpf``
     - impulse, 3,000 random samples at random spacing, a sign pattern that saturates, tones at
       0 to 0.19 and 0.40 to 0.5 of the rate
     - impulse response, passband ripple, stopband rejection
     - the taps exactly, 0.032 dB, 48.1 dB
     - exact, 0.028 dB, 48.18 dB at 0.5
   * - ``sctc_krate``
     - words from three below to three above each band edge, the outer edges, the format rates
       and 20,000 random words
     - k against the band rule on r computed in floating point
     - exact
     - exact
   * - ``sctc_farrow``
     - ratios 4.002 (k = 1, 2), 5.3 (k = 3) and 8.0 (k = 0, 6), each with 600 inputs at a fixed
       correction, at plus and minus 200 ppm, ramped over that range and stepped across it, one
       segment at full scale; tones at 0.1 and 0.05 of the input rate with the ramp; word and k
       changed in mid-stream at 16 phases of the strobes; a correction of -2^23; reset in
       mid-stream
     - outputs, symbol flag, mu and flags bit for bit; four outputs a symbol, the first at reset
       a symbol instant; output count against the integrated rate in floating point; largest
       tone error against the exact value at the NCO's instant
     - exact; 4; within 2 outputs; -27.5 dB at 0.1 and -38.4 dB at 0.05
     - exact; 4; within 2; -27.56 dB and -38.52 dB
   * - ``sctc_mf``
     - impulses of 2^14 and 2^11 (ties of the rounding) at even and odd offsets for both
       roll-offs, 2,400 random samples with full-scale runs under changing roll-off, a sign
       pattern that saturates, noise-free SRRC streams (300 symbols each, BPSK and QPSK, both
       roll-offs)
     - impulse response, error at the symbol instants
     - the taps exactly, 0.83% and 0.35% of the amplitude plus 2 LSB (274.0 and 116.7 LSB)
     - exact, 253 and 112 LSB
   * - ``sctc_gardner``
     - 3,000 random symbol and mid pairs with full-scale corners, BPSK and QPSK, ties of the
       rounding; offsets of -0.375 to +0.375 symbol behind the matched filter, both roll-offs
     - sign of the mean error at each offset, zero crossing from the points at plus and minus
       1/16 symbol
     - the sign of the offset, 0.01 symbol
     - correct at every offset, within 0.0005 symbol
   * - ``sctc_costas``
     - 4,000 random symbols with full-scale rails, random reciprocals and n from 0 to 31, gains
       changed with and without ``cfg_load``, FLL on and off, held symbols, presets, clears, a
       preset in mid-update and a reset in mid-stream, 24 symbols at full gain that drive f and
       the word to both limits; then closed at 1 Msym/s on a carrier
       starting 200 Hz off with a 10 kHz/s ramp: BPSK FLL for 1,024 symbols, Costas for 12,000
       without noise and 8,192 at 17 dB Es/N0, then QPSK from a new hand-over (FLL and Costas
       without noise)
     - word, FREQ, RATE and events bit for bit; frequency after the FLL; mean phase error and
       mean rate over the last 2,000 symbols; RMS phase error against sqrt(2 B_L T) sigma / A
     - exact; 5 Hz; 0.5 mrad and 2% of 171.8 words per symbol; 0.75 to 1.25 of 10.0 mrad (an
       RMS over 8,192 symbols of a loop at B_L T = 0.005 spreads by about 8%)
     - exact, with at least 297 saturations of e, 21 of the word and of f and 76 of r; 0.77 Hz
       (0.64 Hz of it the ramp's lag); 0.005 mrad and 0.29%; 9.56 and 10.47 mrad
   * - ``sctc_lock``
     - 1,000 random full-scale symbols (BPSK, then QPSK) under changing settings, with flagged
       mid points in between; windows of full-scale corners; noise-free streams at the
       recommended settings that lock, fail on the wrong rail, relock, restart and fall below
       the floor; soft bits at known amplitudes; reset in mid-stream; Gaussian noise alone (400
       BPSK windows of 32 and 200 QPSK windows of 128 symbols, floor off); 4 Eb/N0 windows of
       1024 bits at 6.8 and 12 dB
     - every soft bit, amplitude, window decision, run, metric, event, count and Eb/N0 word
       bit for bit; windows to lock; share of noise windows passing and locks on noise; mean
       Eb/N0 against the true value
     - exact; LOCK_CNT (4); at most 1% and none; 0.3 dB
     - exact; 4; 1 of 400 and 0 of 200, none; BPSK 6.94 and 12.00 dB, QPSK 6.93 and 12.10 dB
   * - ``sctc_timing``
     - 40,000 clocks of random errors with full-scale corners, random coefficient pairs loaded at
       random clocks against random symbol strobes, hold and enable toggled; ties of both rounding
       points; the integrator at both limits; reset with updates in flight; the loop closed for
       10,000 symbols at +200 ppm (1 Msym/s, k = 0, from 0.3 symbol), -200 ppm (16 ksym/s, k = 6,
       from -0.3) and +200 ppm (999,495 sym/s, k = 1, from 0.45)
     - correction and flags every clock; symbols until the offset stays within 0.01 symbol,
       largest offset over the last 2,000 symbols, mean correction against -s delta / (1 + delta)
     - exact; 5,000 symbols, 0.001 symbol, 0.2%
     - exact; 2,485, 2,485 and 2,756 symbols, 0.00003 symbol, 0.009%
   * - ``sctc_timing_chain``
     - the loop through ``rbx_sctc_farrow``, ``rbx_sctc_mf`` and ``rbx_sctc_gardner`` on 6,000
       noise-free QPSK symbols at 1 Msym/s, roll-off 0.35, amplitude 32768, +200 ppm, from
       0.3 symbol, held for the first 16 symbols
     - symbols until the offset stays within 0.05 symbol; mean and largest offset over the last
       1,500 symbols; integrator and signal-path saturation; correction clamps (reported only)
     - 5,000 symbols; 0.01 and 0.022 symbol; none
     - 1,472 and 1,601 symbols; -0.0034 and 0.0076 symbol; none (integrator at most 91% of its
       range); 1,285 to 1,293 clamps
