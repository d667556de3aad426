Downconverter numerics
======================

The DDC takes the real 14-bit ADC stream at 64 Msps, with the uplink IF at fs/4 = 16 MHz, and
delivers complex 16-bit samples at 8 Msps. A second branch decimates the AGC output further to
500 ksps for the acquisition FFT. Every filter is fixed, so the response below holds for every
configuration. The only register settings are the enable and the DC removal time constant.

Main chain
----------

The chain runs in this order. Widths are two's complement and include the sign.

.. list-table::
   :header-rows: 1

   * - stage
     - rate
     - output width
     - operation
   * - input register
     - 64 Msps
     - 14
     - adc_data registered, full-scale compare (8191 or -8192)
   * - DC removal
     - 64 Msps
     - 15
     - x - round(m), with m from before this sample's update m += (x - m) 2^-s, 16 fraction bits in m
   * - fs/4 mixer
     - 64 Msps
     - 15 (I and Q)
     - I = x (1, 0, -1, 0), Q = x (0, -1, 0, 1), no multiplier
   * - CIC5, R = 2, M = 1
     - 32 Msps
     - 20, rounded to 18
     - gain 32, then 2 bits dropped (net 8)
   * - HB1, 15 taps
     - 16 Msps
     - 18
     - DC gain 1
   * - HB2, 31 taps
     - 8 Msps
     - 18, rounded to 16
     - DC gain 1, then 1 bit dropped, saturated to 16 bits

A real tone of amplitude A at 16 MHz + f leaves the mixer as a complex tone of amplitude A/2 at f,
so the chain gain from the ADC amplitude to the output amplitude is 2 H(f). A full-scale ADC tone
(8191) gives 16382 at the output, which leaves 6 dB of headroom for the AGC to work with. H(f) is
the CIC droop cos(pi f / 64 MHz)^5 times the two halfband responses.

The halfbands are equiripple designs with every other tap zero and a centre tap of one half. Their
side coefficients are 18-bit with 17 fraction bits, and the largest one is trimmed so that the DC
gain is exactly one. ``dv/model/gen_ddc_agc_tables.py`` designs them, writes
``rtl/units/rbx_ddc_hb_rom.v`` and, with ``--report``, prints the modelled response of both chains.

.. list-table::
   :header-rows: 1

   * - filter
     - taps
     - passband edge (input rate)
     - stopband rejection
   * - HB1
     - 15 (4 side coefficients)
     - 3 MHz (32 Msps)
     - 88 dB
   * - HB2
     - 31 (8 side coefficients)
     - 3 MHz (16 Msps)
     - 68.5 dB
   * - HB3
     - 47 (12 side coefficients)
     - 200 kHz (1 Msps)
     - 78 dB

Each halfband computes one output per even input sample on one pipelined multiplier. The
symmetric pairs are pre-added and multiplied one pair per clock, so the side coefficients of all
lanes on a multiplier must fit in the clocks between outputs. HB1 and HB2 have one multiplier per
lane (4 products in 4 clocks and 8 in 8), and HB3 shares one between I and Q (24 products in 128
clocks). The accumulator of each halfband is built as two halves, and the carry out of the low
half enters the high half one clock later, so no clock carries the full 39 bits. The last carry of
an output is added in a clock of its own. That clock is paid for by feeding the pre-add straight
into the multiplier's input registers, so the halfband latency is the same as with one
full-width accumulator. The CIC integrators wrap by design. With ACC_W = input width + N log2(R) the comb output is exact in two's complement,
so no integrator saturates and none needs to.

The mixer leaves every other sample of each channel at zero, so the main-chain CIC5 is built in its
non-recursive form (1 + z^-1)^5 on the live samples alone. Of the six taps, three fall on live
samples, with weights 1, 10 and 5 for I and 5, 10 and 1 for Q, newest first. The outputs come on the
same clocks as those of the recursive form and are bit for bit equal to them, with no integrators
and two adders per channel. The CIC4 of the branch
keeps the recursive form and runs its four combs one per clock on one subtractor, which fits because
a comb input comes only every 64 clocks. The subtractor is cut into two 14-bit halves. The high half
of each comb stage runs one clock after its low half and takes the borrow from it, so the branch
output comes one clock later than from a full-width subtractor. The delay registers of each half
turn as a ring, so the delay of the stage in progress always sits in the same register.

Acquisition branch
------------------

The branch takes agc_i and agc_q at 8 Msps, runs a CIC4 with R = 8 (gain 4096, 28 bits, 10 bits
dropped to 18) and HB3, and drops 2 bits to 16 with saturation. The DC gain is exactly 1, so a
tone of amplitude B on the AGC output leaves the branch with amplitude B H_acq(f). The CIC4 droop
is (sin(8 pi f / 8 MHz) / (8 sin(pi f / 8 MHz)))^4, -2.26 dB at 200 kHz. We leave this droop
uncorrected because the acquisition FFT only compares bins against the noise floor around them.

Response
--------

These are the figures the unit test ``ddc_response`` checks. A passband gain is quoted relative
to the DC gain (2 for the main chain, 1 for the branch). Alias rejection is the gain from an input
tone whose alias falls inside the usable band, relative to the DC gain.

.. list-table::
   :header-rows: 1

   * - figure
     - specified
     - model
     - measured
   * - main passband, +-3 MHz
     - 0 to -0.5 dB
     - 0 to -0.473 dB
     - +0.005 to -0.470 dB
   * - main alias rejection into +-3 MHz
     - at least 67 dB
     - 67.5 dB (input at 16 MHz +-5.72 MHz)
     - 67.5 dB
   * - branch passband, +-200 kHz
     - 0 to -2.4 dB
     - 0 to -2.28 dB
     - 0 to -2.263 dB
   * - branch alias rejection into +-200 kHz
     - at least 49.5 dB
     - 49.9 dB (at +-800 kHz)
     - 50.1 dB
   * - main group delay, adc_data to ddc_valid
     - 114.5 clocks
     - 76.5 clocks of filters plus 38 of pipeline
     - 114.5 clocks

The test drives 13 tones across the main passband and 14 tones whose aliases land inside it
(among them the modelled worst case at 16 MHz +- 5.71875 MHz), and 9 plus 8 tones on the branch.
It measures each by correlating 1024 (branch 128) output samples against the expected output
frequency. Every passband tone must also lie within 0.03 dB of the CIC droop formula, which the
halfband ripple (below 0.007 dB) and the measurement stay well inside. The group delay comes from
the phase difference of two tones 62.5 kHz apart. The branch cannot resolve more than about 84 dB
of rejection, because its output LSB is the input LSB.

Latency
-------

A sample present on adc_data in clock n has its group-delay centre in the DDC output whose
ddc_valid is high in clock n + 114.5. The half clock comes from the CIC, whose delay is 2.5 input
samples. ddc_fullscale is high in the clock after adc_data carried a sample of 8191 or -8192,
which is the clock in which the input register holds it. The first ddc_valid comes 33 clocks
after the core reset ends, and from then on every
8th clock. The branch strobe acq_valid comes every 128th clock at a fixed phase as well.

Rounding points
---------------

.. list-table::
   :header-rows: 1

   * - point
     - mode and position
     - added error
   * - DC estimate step
     - truncation of (x - m) 2^-s below 2^-16 LSB
     - under 2^-16 LSB of bias in m, see below
   * - DC estimate to the sample
     - convergent, m to whole LSB
     - 0.29 LSB rms, zero mean
   * - CIC5 output
     - convergent, 2 bits (20 to 18)
     - 0.29 LSB rms of the 18-bit word, 0.07 of the ADC scale
   * - HB1 output
     - convergent, 17 bits of the accumulator
     - 0.29 LSB rms of the 18-bit word
   * - HB2 output
     - convergent, 18 bits, then saturation to 16 bits
     - 0.29 LSB rms of the output
   * - CIC4 output
     - convergent, 10 bits (28 to 18)
     - 0.29 LSB rms of the 18-bit word
   * - HB3 output
     - convergent, 19 bits, then saturation to 16 bits
     - 0.29 LSB rms of the output

The leaky mean truncates its step. The bias this leaves in m is below 2^-16 ADC LSB, and a DC error
at the ADC lands at -16 MHz after the mixer, where the CIC and HB1 reject it by more than 100 dB.
So the truncation cannot reach the carrier loop or any measured figure.

DC removal
----------

The leaky mean m follows the ADC sample with time constant 2^s samples (s from DC_SHIFT). The
estimate is subtracted before the mixer, because a notch at baseband would null an uplink carrier
at zero Doppler. Its -3 dB corner is 64 MHz / (2 pi 2^s), 10 kHz at s = 10, far below the IF. A
strong IF tone leaves a ripple of about A 2^-s in m at 16 MHz, which is rejected with the DC itself.
The test applies a 100 LSB offset under a 4000 LSB tone with s = 10 and expects the estimate
within 8 LSB.

Saturation
----------

The CIC and halfband outputs saturate at their word width. A saturation anywhere in either chain
pulses evt_sat once and counts in the status words. In the main chain a 14-bit input with a
settled DC estimate gives at most 16384 per output component in steady state, and the halfband
overshoot (about 10 percent of a step) keeps transients well below full scale. The chain can saturate only while the DC estimate is far
from the signal mean, for example just after a large offset change on a near full-scale signal,
because the mixer input can then reach 15 bits. The branch has the full 16-bit AGC output at its
input, so a full-scale square wave saturates HB3 on its overshoot. The test uses such a wave to
check the event and the SAT_ACQ count.
