#########################
Numerics and error budget
#########################

The datapath is fixed point from the ADC to the DAC. Every word is two's complement unless it is
called unsigned, and every rounding is convergent (round half to even) unless the table below
gives another mode together with the reason why its bias cannot reach a loop or a measured figure.
The figures here are drawn from the unit sections, which are included at the end and carry the
derivations.

Conventions
-----------

An LSB is the least significant bit of the word named with it. For example, 0.5 LSB of the 16-bit
sample is half a step of the AGC output, and a dump LSB is a step of the carrier loop's dump word.
A format m.n has m integer bits, including the sign for a signed word, and n fraction bits, so the
unsigned 1.12 AGC step runs from 0 to 2 - 2^-12. Where a unit gives only the number of fraction
bits we keep its wording ("16 fraction bits").

Errors are peak bounds unless marked rms. A convergent rounding to a step of one LSB adds at most
0.5 LSB, no mean and 0.29 LSB rms (1/sqrt(12)) when the dropped bits are evenly spread, which is
where the figure of 0.29 LSB in the tables comes from.

Phases are unsigned fractions of a cycle (2^-40 cycle per LSB in the 40-bit NCOs), and a
frequency word has 64 MHz / 2^40 = 58.2 uHz per LSB. The carrier words are signed and the code
word is unsigned.

Rounding points
---------------

The table lists every point at which a unit drops bits from a signal. Products inside ``rbx_mul``,
the divider results of ``rbx_divu`` and the turnaround arithmetic of rbx_xnco are exact, so they
do not appear. Constant tables appear where their quantization reaches a signal.

.. list-table::
   :header-rows: 1
   :widths: 8 24 20 22 26

   * - unit
     - position
     - mode
     - added error
     - why a non-convergent mode is allowed
   * - ddc
     - DC estimate step (x - m) 2^-s
     - truncation below 2^-16 LSB
     - bias below 2^-16 ADC LSB in m
     - A DC error lands at -16 MHz after the mixer, where CIC5 and HB1 reject it by more than
       100 dB.
   * - ddc
     - DC estimate subtracted from the sample
     - convergent, to the whole LSB
     - 0.29 LSB rms
     -
   * - ddc
     - CIC5 output, 20 to 18 bits
     - convergent
     - 0.29 LSB rms of the 18-bit word
     -
   * - ddc
     - HB1 output
     - convergent, 17 accumulator bits
     - 0.29 LSB rms of the 18-bit word
     -
   * - ddc
     - HB2 output
     - convergent, then saturation to 16 bits
     - 0.29 LSB rms of the output
     -
   * - ddc
     - CIC4 output, 28 to 18 bits
     - convergent
     - 0.29 LSB rms of the 18-bit word
     -
   * - ddc
     - HB3 output
     - convergent, then saturation to 16 bits
     - 0.29 LSB rms of the output
     -
   * - agc
     - dB to log2 conversion of step and attack
     - convergent, to 2^-16
     - 2^-17 log2 per step, 0.0024 dB over 255 steps
     -
   * - agc
     - log2 mantissa table
     - nearest, 10 fraction bits, indexed mid-interval
     - 0.0033 log2 of power, zero mean
     -
   * - agc
     - loop update
     - convergent, by SHIFT
     - 2^-17 log2 per window
     -
   * - agc
     - digital gain to the antilog table
     - convergent, to 1/256 log2
     - 0.012 dB
     -
   * - agc
     - antilog table
     - nearest, 16 fraction bits
     - 2^-17 relative
     -
   * - agc
     - gain product
     - convergent, to 16 bits, then saturation
     - 0.29 LSB rms
     -
   * - acq
     - input halving on the write into the sample RAM
     - convergent, 1 bit
     - 0 or 0.5 LSB per component, zero mean
     -
   * - acq
     - butterfly sum (a + b) / 2
     - convergent, 1 bit
     - 0 or 0.5 LSB per component, zero mean
     -
   * - acq
     - butterfly product (a - b) W / 2
     - convergent, 16 bits
     - 0.5 LSB per component
     -
   * - acq
     - twiddle table, round(32767 cos) and round(32767 sin)
     - nearest
     - \|W_q - W\| below 5.21e-5
     -
   * - acq
     - the ten stages together
     -
     - 0.46 LSB rms per component, at most 7.08 + 5.21e-4 (M + 20) LSB
     -
   * - acq
     - bin power \|X\|^2 / 4
     - convergent, 2 bits
     - 0.5 power LSB
     -
   * - common
     - phase into ``rbx_sincos``, cut to 20 bits by the caller
     - truncation, table sampled half an LSB late
     - 2^-21 cycle (3.0 urad), zero mean
     - The half-LSB offset puts the table in the middle of the truncation interval, so the cut has
       no bias.
   * - common
     - sin/cos table and interpolation
     - nearest base, chord shifted by half its deviation
     - 0.12 LSB interpolation, 1/32 LSB base
     -
   * - common
     - sin/cos output, to 16 bits
     - convergent
     - 0.611 LSB in all, 0.292 LSB rms
     -
   * - cpll
     - NCO phase into the sin/cos unit, 40 to 20 bits
     - truncation, centred by the table offset
     - 2^-21 cycle (3.0 urad), zero mean
     - As for the sin/cos phase input.
   * - cpll
     - wipe-off, sum of two products to 16 bits
     - convergent, shift 15, then saturation
     - 0.29 LSB rms per component
     -
   * - cpll
     - dump scaling by 2^(8-d)
     - convergent, for d > 8 only
     - 2^-9 wipe-off LSB
     -
   * - cpll
     - amplitude filter step
     - convergent, shift by a
     - 2^-17 dump LSB
     -
   * - cpll
     - amplitude, A16 to the dump LSB
     - convergent
     - 0.5 dump LSB
     -
   * - cpll
     - reciprocal floor(2^47 / (A 2^n))
     - floor
     - relative error below 2^-23
     - A gain error of the detector only. It cannot move the detector null.
   * - cpll
     - phase error Q R 2^(n-31) to 24 bits
     - convergent
     - 2^-17 rad
     -
   * - cpll
     - coefficient products m e 2^-s, for s > 32
     - convergent, to 2^-32 word
     - 2^-33 word
     -
   * - cpll
     - NCO word, f + K1 e to the integer word
     - convergent
     - 0.5 word (29 uHz), zero mean
     -
   * - cpll
     - rate rescale on a shorter dump, rate average step
     - convergent
     - 2^-33 word per dump each
     -
   * - cpll
     - lock window mean, 2^w samples to 16 bits
     - convergent
     - 0.5 LSB
     -
   * - cpll
     - false-lock decimation (16 bits) and products (18 bits)
     - convergent
     - 0.5 LSB each
     -
   * - cpll
     - false-lock offset phase, 24 to 20 bits
     - truncation
     - a constant rotation of each correlation
     - The power test ignores the phase of a correlation.
   * - xnco
     - M x F = N q + r, remainder accumulator
     - exact
     - none
     -
   * - dlmod
     - radian-to-cycle scale constants of the two indices
     - nearest
     - 4.8e-7 (ranging) and 5.1e-6 (telemetry) of the index
     -
   * - dlmod
     - phase sum into the sin/cos unit, 42 to 20 bits
     - truncation, centred by the table offset
     - 2^-21 cycle (3.0 urad), zero mean
     - As for the sin/cos phase input.
   * - dlmod
     - subcarrier phase, 32 to 20 bits
     - truncation, centred by the table offset
     - 2^-21 cycle, zero mean
     - As for the sin/cos phase input.
   * - dlmod
     - DAC word, cos x A / 2^15
     - convergent
     - 0.5 DAC LSB
     -
   * - rdll
     - code NCO phase to 2^-15 chip for the replica
     - half up
     - 2^-16 chip, bias 2^-41 chip
     - A tie needs 25 zero bits, so the bias is 2^-41 chip.
   * - rdll
     - edge table value
     - nearest, at bin starts
     - 2^-14 of full scale
     -
   * - rdll
     - edge interpolation
     - convergent
     - 2^-14 of full scale plus 2e-6 from the curvature of S
     -
   * - rdll
     - dumps E, P and L, sum times 2^-(11+d)
     - convergent
     - 0.29 dump LSB rms
     -
   * - rdll
     - amplitude filter step
     - convergent
     - 2^-9 dump LSB
     -
   * - rdll
     - reciprocal R = floor(2^29 / max(abs(A), floor))
     - floor, of A cut to the dump LSB
     - gain error below 1/abs(A) as stated, plus abs(A) 2^-29 from the floor
     - A gain error of the discriminator only. It cannot move the tracking point.
   * - rdll
     - error e, times 2^-13
     - convergent
     - 0.29 LSB rms
     -
   * - rdll
     - K1 and K2 terms with a shift above 24
     - convergent
     - 2^-25 word
     -
   * - rdll
     - carrier aid, times 2^-32
     - convergent
     - 0.29 word rms
     -
   * - rdll
     - frequency word, (I + p) 2^-24
     - convergent
     - 0.29 word rms
     -
   * - racq
     - chip integral, times 2^-SHIFT
     - convergent
     - 0.29 LSB rms
     -
   * - rgen
     - NCO phase, 14 bits dropped
     - truncation
     - below 2^-12 clock at 100 kchip/s
     - Its mean is 2^13 / F clock, below 0.08 ps at every chip rate.
   * - rgen
     - reciprocal 2^56 / F
     - floor
     - 2^-21 relative or less
     - Below 2^-21 clock (7.5 fs) on any edge.
   * - rgen
     - alpha, to 2^-12 clock
     - truncation
     - below 3.8 ps, mean 1.9 ps
     - The mean shortens every edge by the same 1.9 ps, a fixed part of the turnaround delay that
       cannot move with Doppler.
   * - rgen
     - edge table entry, (2 S - 1) x 2047 x 8
     - convergent, in the generator
     - 1/16 LSB
     -
   * - rgen
     - shaped edge rng, interpolated entry to the rng_data LSB (drop 10)
     - convergent
     - 0.5 LSB, and 0.04 LSB of linear interpolation
     -

Accumulators and integrators
----------------------------

Every accumulator that can reach its limit saturates and raises the unit's evt_sat. The others
either wrap by design (phase accumulators and CIC integrators, whose arithmetic is exact modulo
the word) or are wide enough that their worst case cannot overflow. The margin is the limit over
the largest value in lock.

.. list-table::
   :header-rows: 1
   :widths: 8 22 14 24 10 22

   * - unit
     - accumulator
     - width
     - range in lock
     - margin
     - at the limit
   * - ddc
     - CIC5 integrators
     - 20 bits
     - any
     - wraps
     - wraps by design, the comb output is exact
   * - ddc
     - CIC4 integrators
     - 28 bits
     - any
     - wraps
     - wraps by design, the comb output is exact
   * - ddc
     - DC estimate m
     - 16 fraction bits, integer part not stated
     - within the ADC range, since m is a leaky mean of the input
     - cannot overflow
     - none needed
   * - ddc
     - filter outputs of both chains
     - 16 to 18 bits
     - at most 16384 per component at the main output
     - 2.0
     - saturates, evt_sat and a status count
   * - agc
     - power sum over 2^W samples
     - 47 bits
     - up to 2^31 x 2^15
     - exact
     - cannot overflow
   * - agc
     - total gain G
     - 24 bits (16 fraction)
     - not stated, set by the VGA range in use
     - not stated
     - clamped to -4 .. 255 x step + 4 - 2^-16, GAIN_LIMIT and evt_sat
   * - acq
     - sample RAM word
     - 16 bits per component
     - magnitude at most 23178
     - 1.41
     - cannot overflow, no butterfly grows the largest magnitude
   * - acq
     - power RAM word
     - 32 bits
     - 16 blocks of 1.35e8
     - 2.0
     - cannot overflow
   * - acq
     - noise total
     - 42 bits
     - 825 x (2^32 - 1)
     - exact
     - cannot overflow
   * - cpll
     - NCO phase
     - 40 bits
     - any
     - wraps
     - wraps by design
   * - cpll
     - dump I and Q
     - 29 bits
     - 2^15 x 2^13
     - exact
     - cannot overflow
   * - cpll
     - amplitude filter
     - 40 bits (16 fraction)
     - follows the 24-bit dump
     - exact
     - cannot overflow
   * - cpll
     - frequency integrator f
     - 72 bits (40 integer)
     - +-600 kHz (acquisition range plus the largest false-lock step)
     - 53
     - saturates at +-32 MHz, evt_sat
   * - cpll
     - NCO word f + K1 e
     - 40 bits
     - +-600 kHz
     - 53
     - saturates at the word range, evt_sat
   * - cpll
     - rate integrator r
     - 56 bits (24 integer)
     - 1.8e5 words per dump (10 kHz/s at d = 13)
     - 47
     - saturates at +-2^23 words per dump, evt_sat
   * - cpll
     - rate average
     - 56 bits (24 integer)
     - within the range of r
     - as r
     - cannot leave the range of r
   * - cpll
     - lock window I and Q
     - 36 bits
     - 2^15 x 2^20
     - exact
     - cannot overflow
   * - cpll
     - false-lock segment and power sums
     - 28 and 44 bits
     - 2^17 x 2^10 and 2^35 x 2^8
     - exact
     - cannot overflow
   * - xnco
     - downlink phase
     - 40 bits
     - any
     - wraps
     - wraps by design
   * - xnco
     - remainder R
     - 12 bits
     - 0 .. N - 1
     - exact
     - modulo N by construction
   * - dlmod
     - phase sum
     - 42 bits
     - modulation terms at most 0.318 cycle
     - wraps
     - wraps by design
   * - dlmod
     - bit and subcarrier NCOs
     - 32 bits each
     - any
     - wraps
     - wraps by design
   * - rdll
     - code NCO phase
     - 40 bits
     - any
     - wraps
     - a chip ends at each wrap
   * - rdll
     - dump sums E, P and L
     - 42 bits
     - below 2^38
     - 8
     - cannot overflow
   * - rdll
     - integrator I and proportional term p
     - 64 bits (24 fraction)
     - not stated
     - not stated
     - saturate at the 64-bit limits, evt_sat
   * - rdll
     - frequency word F
     - 40 bits
     - 100 kchip/s to 2 Mchip/s (F up to 3.4e10)
     - 32
     - clamped to 0 .. 2^40 - 1, evt_sat
   * - rdll
     - per-chip Q integral
     - 24 bits
     - 80 samples of 2^15 at 100 kchip/s (2.6e6)
     - 3.2
     - saturates, evt_sat
   * - rdll
     - chip count
     - 48 bits
     - any
     - wraps
     - wraps after 1.6 years at 2 Mchip/s
   * - racq
     - fold bin
     - 24 bits
     - WINDOW / L chip integrals of about 2^11 each
     - 2^13 / WINDOW for the range clock
     - saturates, evt_sat and a sticky status bit
   * - racq
     - correlation accumulator
     - 30 bits
     - 64 bins of 24 bits
     - exact
     - cannot overflow
   * - rgen
     - chip count
     - not stated
     - counts chip ends
     - not stated
     - not stated

The fold bins of racq depend on two settings. With SHIFT chosen so that a chip integral is about
2^11, a range-clock bin collects WINDOW / 2 chips and stays below the 2^23 limit for windows below
2^13 chips. Software must keep WINDOW and SHIFT within that rule, because otherwise a fold bin can
saturate in code tracking.

Error budget
------------

Carrier phase error
^^^^^^^^^^^^^^^^^^^

The target is a phase-error RMS within 10% of linear PLL theory, sigma = 1 / sqrt(SNR_L), at loop
SNRs from 10 to 30 dB and at 300 Hz and 3 kHz. The tightest case is 30 dB, where theory gives
31.6 mrad, so we hold the rounding to well below 10% of that, 3.16 mrad. Rounding errors are
independent of the thermal noise and add in quadrature, so this is conservative. The measured
RMS would reach 1.1 times theory only with 14.5 mrad of added error.

We work the two target loops at the settings of the carrier bench: 300 Hz at d = 6 and 3 kHz at
d = 3, with the AGC holding signal plus noise at 2048 LSB rms per rail. At 30 dB loop SNR the
carrier is then 551 LSB (300 Hz, C/N0 = 54.8 dBHz) or 1513 LSB (3 kHz, 64.8 dBHz), and the noise
is 2011 or 1747 LSB rms per rail.

White rounding on the sample path acts exactly like extra thermal noise. It passes the loop with
the same transfer, so its phase contribution is the theory RMS scaled by the ratio of the two
noise levels. Errors that follow a phase (the sin/cos cut and table) are counted at their peak,
unfiltered by the loop. Errors made once per dump are white at the dump rate 1/T and pass the
loop with a variance gain of 2 B_L T.

.. list-table::
   :header-rows: 1
   :widths: 30 24 14 14 18

   * - source
     - error where it is made
     - 300 Hz (urad)
     - 3 kHz (urad)
     - arithmetic
   * - sample path: DDC outputs, AGC gain product, wipe-off
     - 0.65 LSB rms per rail
     - 10.2
     - 11.7
     - 31.6 mrad x 0.65 / 2011 (or / 1747)
   * - NCO phase cut into the sin/cos unit
     - 2^-21 cycle
     - 3.0
     - 3.0
     - peak, unfiltered
   * - sin/cos table, interpolation and output rounding
     - 0.611 LSB per component of 32767
     - 26.4
     - 26.4
     - 0.611 x sqrt(2) / 32767, peak
   * - dump scaling
     - 2^-9 wipe-off LSB, for d > 8 only
     - 0
     - 0
     - d is 6 and 3
   * - phase error rounding
     - 2^-17 rad
     - 0.31
     - 0.34
     - 4.4 urad rms x sqrt(2 B_L T)
   * - reciprocal and amplitude rounding
     - 2^-23 and 0.5 dump LSB of 256 c
     - 0
     - 0
     - detector gain off by at most 3.5e-6
   * - loop-filter products, rate rescale and average
     - 2^-33 word
     - 0
     - 0
     - below 1e-12 rad
   * - NCO word rounding and frequency-word LSB
     - 0.5 word (29 uHz)
     - 0.20
     - 0.02
     - dead band 0.5 / K1 rad
   * - sum (root sum of squares)
     -
     - 28.4
     - 29.0
     - against 3160

The sample-path figure of 0.65 LSB rms takes 0.29 LSB each from HB2, the AGC gain product and the
wipe-off, and 0.14 LSB each from CIC5 and HB1 (0.29 LSB of the 18-bit word, one bit above the
output). The DDC terms are scaled by the AGC's digital gain, which in steady state stays within
1.5 analog steps, a factor of at most 1.41.

The NCO word rounding adds a random frequency error of 0.29 word rms held for one dump. As white
frequency noise through the loop it gives 3.9 nrad (300 Hz) and 0.4 nrad (3 kHz). Without noise
it can hold the word at one value until the phase error moves K1 e by half a word, which is the
dead band in the table (K1 = 2.51e6 and 2.51e7 words per radian).

The largest term is the sin/cos amplitude error, and the sum stays more than 100 times below the
budget. In quadrature it raises the RMS by a factor of 1 + 4.2e-7. The carrier bench confirms
this. At 30 dB its full runs gave 0.995 (300 Hz) and 0.991 (3 kHz) of theory, and the RTL came
within 0.1% of a floating-point copy of the loop on the same samples. At 10 dB both the RTL and
the floating-point loop sit about 6% above linear theory. That excess belongs to the sine
detector and not to rounding, and it leaves about 4% of the target for everything else.

Downlink SFDR
^^^^^^^^^^^^^

The target is an SFDR of at least 75 dBc. We bound each source by its peak error. A periodic
error with a peak of e LSB can put at most e^2 of power into one spur, against A^2 / 2 for a
carrier of amplitude A, so that spur is at least 10 log10(A^2 / (2 e^2)) below the carrier. All
figures are at full amplitude, where the DAC peak is A = 8190.75 LSB, and each source is referred
to the DAC word.

.. list-table::
   :header-rows: 1
   :widths: 38 22 20 20

   * - source
     - peak error (DAC LSB)
     - spur bound alone (dBc)
     - measured (dBc)
   * - DAC word rounding
     - 0.5
     - 81.3
     -
   * - sin/cos table, interpolation and 16-bit rounding (0.611 of 32767)
     - 0.153
     - 91.6
     - 120.1 (16-bit cosine alone)
   * - phase cut to 20 bits (2^-21 cycle)
     - 0.025
     - 107.5
     -
   * - turnaround remainder (the downlink phase lags the exact M/N phase by less than 2^-40 cycle)
     - 4.7e-8
     - 222
     -
   * - index scale constants
     - a relative index error, no spur
     -
     -
   * - unmodulated carrier, all of the above
     - 0.68
     - 78.6
     - 104.9 and 105.4
   * - telemetry subcarrier sine (table and cut) at 1.5 rad
     - 0.27
     - 86.8
     - not measured
   * - with the subcarrier at 1.5 rad
     - 0.94
     - 75.8
     - not measured

Even the worst case, in which all of the error would fall into one spur, meets 75 dBc. The
measurements show the real margin. The error spreads over many spurs, and the largest sits near
105 dBc, set by the 14-bit DAC quantization.

The shaped ranging edge from rbx_rgen is rounded to 0.5 LSB of 2047 on each of its 8 clocks,
which at a ranging index of 1.5 rad is up to 3.0 DAC LSB on each of them. This error depends only
on where the edge falls within its clock. At a chip rate commensurate with the clock it repeats
with the code and lands on the code's own spectral lines, and otherwise it spreads as noise, so it is not counted as a spur.

The DAC rounding does not scale with the AMPLITUDE register. The worst-case bound of the
unmodulated carrier falls by 6 dB for every halving of the amplitude and reaches 75 dBc at an
amplitude of about 5400.

Exact M/N turnaround
^^^^^^^^^^^^^^^^^^^^

The turnaround has no error budget because it has no error. For each uplink word F, rbx_xnco
splits M x F = N q + r exactly (53-bit product, exact floor division), and the remainder
accumulator carries the part that q cannot hold. So N x dP_dn + dR = M x dP_up holds in every
clock modulo N x 2^40, with nothing rounded. Both NCOs load their increments on the same apply
edge, so the relation also holds across each update. The downlink phase itself is never more than
R / N of an LSB (below 2^-40 cycle) behind the exact ratio, and that error does not grow. A bound
checker at the top level and the unit test check the relation in integer arithmetic on every
clock while ``xnco_exact`` is high. After a mode switch or an M/N commit the relation holds again
from the first apply that loads a new q and r. Everything later in the downlink path (the cut to
20 bits, the sin/cos table and the DAC) adds a bounded error that does not accumulate.

Turnaround delay
^^^^^^^^^^^^^^^^

The target is a mean turnaround delay within 2 ns of the nominal across plus or minus 200 kHz of
Doppler and every chip rate from 0.1 to 2 Mchip/s. The fixed part of the delay does not count
against it as long as it stays fixed. The DDC filters are linear phase, so their group delay of
114.5 clocks is the same at every Doppler. The AGC gain path takes 5 clocks, rbx_rgen 14 clocks
(RBX_RGEN_LAT, to the centre of the shaped edge), and rbx_dlmod 13 clocks.

What can move the delay is everything that depends on where a chip edge falls against the 64 MHz
clock, the 8 Msps samples and the downlink carrier. With Doppler those phases slide and such
errors average out, so the worst case is zero Doppler, where they stand still for a whole record.
The budget below is for that case.

Regenerated chip edge
"""""""""""""""""""""

The DAC word is real at fs/4, so it carries the mirror image of the PM spectrum, and whatever an
edge puts near fs/2 folds back onto the carrier. Any receiver of the downlink then sees each edge
moved by an amount that depends on where the edge falls within its clock (alpha in the rgen
section) and on twice the carrier phase at that clock. For the one-interpolated-sample edge of
release 1.1 this was up to half a clock.

The NumPy model ``dv/model/rgen_edge.py`` (``make rgen-edge-model``, output in
``build/model/rgen_edge.txt``) regenerates the test code (lengths 2 to 23, clock weight 2) with
a given step, forms the DAC word as rbx_dlmod does (14 bits, amplitude 0.9) and measures the
delay in two ways. The first is the testbench's own path, the DAC monitor followed by the
early-minus-late estimator of the top-level tests. The second is an ideal receiver that takes the
phase of the whole fs/4 zone (16 MHz either side of the carrier) and correlates it with the code
in continuous time. The grid is 16 arrival phases over one clock and 16 carrier phases over half a
cycle at 2 Mchip/s. The table gives the smallest and largest error in ns over the grid.

.. list-table::
   :header-rows: 1
   :widths: 34 10 28 28

   * - edge
     - index (rad)
     - DAC monitor (ns)
     - ideal receiver (ns)
   * - one sample (release 1.1)
     - 0.1, 0.7
     - -7.81 to +7.81
     - -7.81 to +7.81
   * - one sample (release 1.1)
     - 1.5
     - -8.18 to +11.76, and 29 of the 256 points slip a cycle
     - -8.81 to +8.81, and 94 points slip a cycle
   * - cosine step, L = 8
     - 0.1 / 0.7 / 1.5
     - +-0.149 / +-0.069 / +-0.131
     - +-0.123 / +-0.027 / +-0.148
   * - raised-cosine step, L = 8
     - 0.1 / 0.7 / 1.5
     - +-0.029 / +-0.012 / +-0.097
     - +-0.036 / +-0.016 / +-0.309
   * - raised-cosine step, L = 12, table of 16 phases and 14 bits
     - 0.1 / 0.7 / 1.5
     - +-0.028 / +-0.011 / +-0.010
     - +-0.035 / +-0.014 / +-0.011

We choose the raised-cosine step over L = 12 clocks, the integral of a raised-cosine pulse,

.. code-block:: text

   S(x) = 1/2 + x / L + sin(2 pi x / L) / (2 pi),   -L/2 <= x <= L/2

with x in clocks from the edge. Its pulse has a null at every multiple of 64 MHz / L from twice that
on, fs/2 among them, and its sidelobes fall by 18 dB an octave. Over 8 clocks the same step is
enough for the DAC monitor, but at 1.5 rad the phase modulation spreads the step's spectrum past the
nulls, and a receiver that takes the whole zone sees up to 0.31 ns. Over 12 clocks both receivers
stay within 0.04 ns from 0.1 to 1.5 rad, and at the 2.0 rad limit of the index register the model
gives 0.07 ns (``rgen_edge.py --indices 2.0``). The cosine step, whose derivative is half a sine,
falls only 12 dB an octave and has no null at fs/2. It holds 0.15 ns, which leaves too little of the
edge's 0.2 ns share. At 100 kchip/s the chosen step gives 0.029 ns or less. With an analytic DAC
signal, which has neither the image nor the rounding of the DAC word, it stays within 0.01 ns. The
step is centred on the edge, so rbx_rgen holds its output L/2 = 6 clocks longer, and the half clock
of the old edge's box goes away, which makes the nominal 158.5 clocks.

The table holds S at 16 phases a clock in words of 14 fraction bits, so the top 4 bits of alpha
select the phase and the low 8 bits interpolate between two words. A correlating receiver sees the
sum of the sample errors over the edge as a shift, and at zero Doppler every edge has the same
alpha, so we count the largest sum over all 4096 values of alpha.

.. list-table::
   :header-rows: 1

   * - phases a clock
     - fraction bits
     - shift from the table (ns)
     - with rng_data rounded as well (ns)
   * - 16
     - 12
     - 0.019
     - 0.020
   * - 16
     - 14
     - 0.003
     - 0.013
   * - 64
     - 16
     - 0.001
     - 0.012

The rounding of rng_data to 2047 alone shifts an edge by up to 0.012 ns, so more phases or bits
gain nothing. The RTL's table (rgen section) holds 32 phases a clock with three bits below the
rng_data LSB, which its generator puts at 1.0 ps from the table and 11.8 ps with the rounding. Linear interpolation between phases costs nothing here, because the raised-cosine
part of S sums to zero over any L consecutive samples.

Budget at zero Doppler
""""""""""""""""""""""

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - cause
     - size
     - source
   * - regenerated chip edge
     - one-sample edge up to +-7.8 ns (+-0.4 ns near alpha = 0.5), chosen step +-0.035 ns
     - model, ``make rgen-edge-model``
   * - DLL tracking point across the arrival phase within one 8 Msps sample
     - +-0.41 ns at 2 Mchip/s with the uplink's 5 MHz chip filter (0.80 ns peak to peak measured
       on rng_data), +-0.065 ns with a 2 MHz filter
     - model, ``dv/model/rdll_arrival.py`` in ``make rgen-edge-model``, and ``rng_phase_sweep``
   * - DLL tracking point at the unit, nine cases with a 2 MHz filter
     - -0.18 to +0.14 ns, which includes the row above at 2 MHz
     - ``rdll_track``, rdll section
   * - code NCO and edge fraction
     - replica phase 2^-16 chip peak with zero mean, edge phase truncation below 0.08 ps, alpha
       truncation 1.9 ps fixed, reciprocal floor below 7.5 fs
     - rdll and rgen sections
   * - step table and rng_data rounding
     - 0.013 ns peak over alpha (one-sample edge 1.9 ps)
     - model, ``make rgen-edge-model``
   * - DAC monitor and estimator
     - with the one-sample edge up to +-0.20 ns at 0.7 rad and +-1.07 ns at 1.5 rad (+-0.47 ns in the
       ideal receiver), with the chosen step +-0.009 ns
     - model with an analytic DAC signal, which has no image
   * - statistics of one record
     - noise free, so only the loop's wander, the eight segments of a record spreading 0.03 to
       0.12 ns
     - ``rng_phase_sweep``

The downlink NCO wanders by up to 0.02 cycle within a record. The monitor reading subtracts it, and
it only enters through the carrier phase of the edge row. With the chosen step the causes add up to
about 0.5 ns at worst at 2 Mchip/s (0.035 + 0.41 + 0.013 + 0.01), nearly all of it the DLL, which
leaves 1.5 ns of the target. With the one-sample edge the target held only where alpha stays near 0.5
or Doppler averages the edge out, as in the 20 Doppler and rate points (at most 0.88 ns off). On the
RTL the zero-Doppler points at quarter and three-quarter clock arrivals read +0.35 to +0.36 ns
(``rng_arrival_2m_*`` in ``make test``), and the whole-clock steps of ``rng_phase_sweep`` span 0.79 ns,
the DLL's part that the model gives.

The 1.6 ns over the arrival sweep
"""""""""""""""""""""""""""""""""

``rng_phase_sweep`` steps the arrival by whole clocks at 2 Mchip/s and zero Doppler and measured
1.598 ns from the lowest to the highest step on this tree. We recorded rng_data beside the DAC
phase in each of its eight records (a run with the recording widened, not part of the test) and
measured the delay of the regenerated word with the same estimator. That splits each step into
the DLL's part and the part between rng_data and the DAC monitor. The model then replays each
record's rng_data and NCO phase through the DAC word and the monitor.

.. list-table::
   :header-rows: 1

   * - step
     - delay off nominal (ns)
     - rng_data (ns)
     - DAC side (ns)
     - DAC side, model of the one-sample edge (ns)
     - DAC side, model of the chosen step (ns)
   * - 0
     - +0.054
     - +0.363
     - -0.309
     - -0.315
     - -0.016
   * - 1
     - +0.303
     - +0.141
     - +0.162
     - +0.158
     - -0.006
   * - 2
     - -0.052
     - -0.184
     - +0.132
     - +0.145
     - +0.004
   * - 3
     - -0.800
     - -0.417
     - -0.382
     - -0.395
     - +0.007
   * - 4
     - -0.018
     - -0.364
     - +0.346
     - +0.363
     - +0.007
   * - 5
     - -0.297
     - -0.149
     - -0.148
     - -0.161
     - -0.001
   * - 6
     - +0.002
     - +0.165
     - -0.163
     - -0.153
     - +0.004
   * - 7
     - +0.798
     - +0.386
     - +0.412
     - +0.411
     - -0.003

Two causes of about equal size add up. The DLL's tracking point follows one sinusoid over the
sample, 0.80 ns peak to peak, which the DLL model gives as 0.82 ns. The uplink generator shapes
its chips at 5 MHz, the DDC's last halfband passes part of 3 to 5 MHz, and the replica's edge
(a raised-cosine pulse one chip wide) reaches 4 MHz, so the sampled early-minus-late keeps an
alias term that moves with the arrival phase. The unit bench shapes at 2 MHz and does not see it.
The DAC side is the image of the edge. Its size follows alpha, which the DLL moves between 0.475
and 0.526, where the image error is small but steep. Its sign follows twice the carrier phase at
the edge clock, which turns by half a cycle at every whole-clock step. The model follows it within
0.017 ns, gives 0.026 ns at most without the image, and 0.016 ns with the chosen step. The records
are noise free, our estimator gives the test's own figures to 0.001 ns, and the eight segments of
each record agree within 0.12 ns, so the record's own error plays no part.

The chosen step removes the DAC side and leaves the DLL's 0.80 ns. A replica edge spread over two
chips, which needs the two nearest edges for each replica sample, brings it to 0.015 ns in the
model, against 0.33 ns over 1.5 chips and 0.17 ns with a 2.4 MHz low-pass on Q. The wider step
lowers the discriminator slope over the prompt from 1.69 to 1.18 per chip, so the loop
coefficients and the jitter figure of the DLL would have to follow.

Transparent turnaround delay
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In the transparent build the same 2 ns target applies to the mean delay of the code from the ADC
to the demodulated DAC output, against the nominal 592.5 clocks of the interface specification.
Everything from the down-converter to the modulator is linear phase or a fixed pipeline, so the
nominal itself does not move. The budget below holds the causes that can move a measurement,
each with the figure we measured and the target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - cause
     - size
     - measured by
   * - arrival phase of the chip edges against the 8 Msps samples, at zero Doppler
     - 0.11 ns peak to peak at 2 Mchip/s (0.09 ns in the model), 0.95 ns at 100 kchip/s in the model, which
       the top level cannot resolve; the mean over the sample is the nominal
     - ``make transp-arrival-model``, ``make transp-delay-full`` (``transp_arrival_sweep``,
       ``transp_arrival_sweep_100k``)
   * - carrier loop advance with the tracking set of the interface specification
     - 1.18 ns at 100 kchip/s with 100 Hz (-100 and -200 kHz), 0.58 to 0.65 ns with 50 Hz (plus or
       minus 100 and 200 kHz), and from 500 kchip/s with 300 Hz at most 0.14 ns, scaled
     - ``make transp-delay-full`` (``transp_long_*_100k``)
   * - group delay of the halfbands, the turnaround filter and the CIC interpolator
     - fixed at 448 clocks, measured 447.996 to 448.008 clocks on six passband tones
     - ``make test`` (``rgen_transp``)
   * - rounding of the angle, the halfbands, the filter, the gain and the interpolator
     - no mean shift, because every rounding is half to even and none sits in a loop
     - computed from the rounding table of the rgen section

At 100 kchip/s and zero Doppler the causes add up to about 1.1 ns at worst (0.65 ns of advance and
half the model's swing), and from 500 kchip/s on to less than 0.3 ns. The measurements fit that.
From 500 kchip/s to 2 Mchip/s and on the tone the 20 points lie from -0.41 to +0.38 ns
(``make transp-delay-full`` and ``make test``). At 100 kchip/s the 0.5 s records lie from -1.00 to
-0.58 ns, the worst -1.00 ns at zero Doppler, where the arrival phase does not average out. At
zero Doppler the points from 100 kchip/s to 1 Mchip/s sit 0.3 to 0.4 ns below those with Doppler,
which we book against the arrival phase. The 2 ns target keeps a margin of 1.0 ns at the worst
point.

DLL code jitter
^^^^^^^^^^^^^^^

The target is a code jitter within 15% of theory at 50 dBHz. The rdll section states its
rounding points but no jitter measurement yet, so this budget covers rounding only. At 50 dBHz
the noise dominates the wipe-off output, so with the AGC at 2048 LSB rms per rail the white
rounding terms compare with the thermal noise as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - source
     - error
     - ratio to the thermal term
   * - sample path, as for the carrier
     - 0.65 LSB rms per rail
     - 3.2e-4
   * - dump rounding of E, P and L
     - 0.29 dump LSB rms against 4 x 2048 x 2^(-d/2) of noise
     - 1.1e-3 at d = 10
   * - error e, loop terms, aid and frequency word
     - 2^-16 of the normalized discriminator, 2^-25 and 0.29 word
     - below 1e-4
   * - replica phase rounding
     - 8.8e-6 chip rms
     - below 0.15 for any loop with B_L x spacing above 7e-4 Hz

The last row uses the coherent DLL result sigma^2 = B_L delta / (2 C/N0), with delta the early to
late spacing in chips. The white terms raise the jitter by less than 1e-6 in quadrature, and the
replica term stays far below 15% for any practical loop, so the target is left to the loop
itself.

Telecommand loss
^^^^^^^^^^^^^^^^

The target is a loss of at most 0.5 dB against ideal coherent BPSK at a bit error rate of 1e-3 at
32 kbit/s, that is Eb/N0 = 6.79 dB and a data C/N0 of 51.8 dBHz. The rbx_tcd section is not
written yet, so this part of the budget is not written either. Up to the wipe-off output the
rounding adds 0.65 LSB rms per rail to about 2048 LSB of noise, a loss of 4.3e-7 dB.

Open points
-----------

These figures or statements are missing from the unit sections, or do not agree between them.

- ddc: the integer width of the DC estimate and the accumulator widths of the halfbands are not
  stated.
- agc: the setpoint that the downstream units assume is not stated in any section. The budgets
  above use the carrier bench level of 2048 LSB rms per rail. The racq example of SHIFT uses a
  ranging amplitude of 8000 on Q, taken from a noise-free bench.
- agc: the range in lock and the margin of the total gain G are not stated.
- cpll: the reciprocal's floor appears in the text but not in the unit's rounding table.
- cpll and rdll: the wipe-off latency and the alignment of the replica to its Q sample are not
  stated, so the nominal turnaround delay in clocks cannot be given.
- rdll: the section gives the reciprocal's error as below 1 / abs(A), which covers cutting A to
  the dump LSB. The floor of floor(2^29 / abs(A)) adds up to 1 / R = abs(A) 2^-29, which is the
  larger term once abs(A) exceeds 2^14.5 and reaches 2^-12 at the top of the dump range. Both are
  gain errors and cannot move the tracking point, but the rounding table of the section should
  list them.
- rdll: the range in lock of the integrator I and the proportional term p is not stated, nor the
  jitter measurement and a Doppler sweep of the tracking bias.
- rgen: the truncation of the NCO phase is described as part of a fixed 1.9 ps shift, but its mean
  of 2^13 / F clock depends on the chip rate (0.07 ps at 100 kchip/s). It is far too small to
  matter. The width of the chip count is not stated.
- common: the divider table lists the turnaround ratio only, while the reciprocals of cpll, rdll
  and rgen also use ``rbx_divu``.
- tcd has no section yet.
- dlmod: the SFDR was measured on an unmodulated carrier only, and the amplitude at which the
  75 dBc target applies is not stated.

Unit sections
-------------

..
   Each unit section is parsed as a document of its own, because the sections do not use the same
   adornment for their third heading level.

.. include:: numerics/ddc.rst
   :parser: rst

.. include:: numerics/agc.rst
   :parser: rst

.. include:: numerics/acq.rst
   :parser: rst

.. include:: numerics/cpll.rst
   :parser: rst

.. include:: numerics/xnco.rst
   :parser: rst

.. include:: numerics/dlmod.rst
   :parser: rst

.. include:: numerics/rdll.rst
   :parser: rst

.. include:: numerics/racq.rst
   :parser: rst

.. include:: numerics/rgen.rst
   :parser: rst

.. include:: numerics/tcd.rst
   :parser: rst

.. include:: numerics/meas.rst
   :parser: rst

.. include:: numerics/common.rst
   :parser: rst

.. include:: numerics/sctc.rst
   :parser: rst
