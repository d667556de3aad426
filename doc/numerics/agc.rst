AGC numerics
============

The AGC keeps the 8 Msps stream at a set power. It measures the power of its own output in the log
domain, integrates the error into a total gain G, and splits G into the 8-bit word on agc_gain,
which sets the external VGA, and a fine digital gain applied to I and Q. The loop works in log2 of
amplitude, so G = 1 means a gain of 2 (6.02 dB) and the error of a power measurement in log2 is
halved before it reaches G.

Formats
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - total gain G, analog part, digital part
     - log2 of amplitude, signed, 16 fraction bits (24 bits for G)
   * - measured power, setpoint
     - log2 of the mean of I^2 + Q^2 in output LSB^2, 10 fraction bits
   * - analog step
     - dB per agc_gain LSB, unsigned 1.12 (up to 1.9998 dB)
   * - attack step
     - dB, unsigned 6.10
   * - digital gain applied
     - log2, rounded to 1/256, limited to -4 .. +4 - 1/256 (-24 dB to +24 dB)

The dB registers are converted to log2 with one constant, 1 / (20 log10 2) = 0.16609640, held
with 19 fraction bits (relative error 4.0e-6). A step is converted once, to log2 with 16 fraction
bits rounded convergently, and the products word x step and 255 x step are taken of that converted
step (INIT 200 and STEP 0x1758 give 200 x 15881). The loop multiplier does these conversions and
products in turn, so the loop owns exactly one multiplier.

Detector
--------

One multiplier squares I and then Q of each output sample. The sum of I^2 + Q^2 over 2^W samples
(W from 3 to 15, 47 bits at most) goes through a leading-one detector. The eight bits below the
leading one address a table of log2(1 + (k + 0.5) / 256) with 10 fraction bits, and

.. code-block:: text

   log2 P = position of the leading one - W + table(k)

Taking the table at the middle of each interval makes the error symmetric: at most 0.0028 from the
interval and 0.0005 from the table rounding, 0.0033 in log2 of power (0.010 dB). The unit test
``agc_detector`` checks 336 levels against real log2 with a bound of 0.0035 and measured a worst
error of 0.0030. A window of all-zero samples reads as -W.

Loop
----

At each window end the loop computes, with e = setpoint - log2 P,

.. code-block:: text

   G = G + round(e / 2 x 2^-SHIFT)          normal update
   G = G - attack                           fast attack

The fast attack replaces the update when the window counted at least FS_THRESHOLD clocks with
ddc_fullscale high (a threshold of zero turns it off). With SHIFT = 0 the loop corrects the whole
error in one window, and in general the amplitude error falls by the factor 1 - 2^-SHIFT per
window. The update is rounded convergently. A truncated update would leave a dead band of one step
on one side only, so the loop would settle off the setpoint.

G is limited to the range the gain split can realize, -4 to 255 x step + 4 - 2^-16. A clamp holds
G at the limit, sets GAIN_LIMIT and pulses evt_sat, so the integrator does not wind up while the
VGA is at an end of its range.

The analog word follows G one step per clock: it goes up while G - analog >= 1.5 steps and down
while G - analog < -0.5 steps, where analog = word x step. The half step of hysteresis keeps the
word from toggling on measurement noise. A step of zero freezes the word.

Compensation of analog steps
----------------------------

When the word settles on a new value it is put on agc_gain at once. The analog part used by the
digital gain changes DELAY clocks later, so the digital gain (G minus the analog part) makes the
opposite step at the same sample as the analog step arrives from the VGA. Only one word change is
in flight at a time. For a word first present on agc_gain in clock n, a waiting word goes out in
clock n + DELAY - 1 at the earliest, the clock in which DIGITAL_GAIN takes the change. The wait
matters only when DELAY exceeds the window length.

The rule is exact at the port: a word first present on agc_gain in clock n is compensated from the
first sample whose ddc_valid is high in clock n + DELAY or later. DELAY must be at least 3, the
depth of the digital gain pipeline. For the top level the correct value is

.. code-block:: text

   DELAY = R + D_VGA + 114.5, rounded to 114 or 115

where D_VGA is the VGA and ADC delay (a word on the agc_gain pin in clock n changes the sample on
adc_data in clock n + D_VGA, as the testbench ADC model applies it), R is the number of registers
between rbx_agc and the agc_gain pin (zero when the port is wired straight through), and 114.5
clocks is the DDC latency from adc_data to the group-delay centre of ddc_valid (see the DDC
numerics). For example, a VGA model delay of 20 clocks with the word wired straight out gives
DELAY = 135. Either rounding is as good, because the analog step is spread over the DDC impulse
response and the digital step can only land on an 8-clock sample.

The unit test ``agc_ddc`` checks the formula through the real DDC, with the ADC model of the
top-level testbench (D_VGA = 24) and 0.5 dB per LSB. With DELAY = 139 the output amplitude moved
by at most 0.10 dB from one sample to the next across 20 word changes, and with DELAY = 131 or 147
(one sample off) by 0.50 dB. A compensated step still leaves a small blip, because the analog step
reaches the output through the DDC filters, spread over about 2 us, while the digital step lands on
one sample. We state it as at most 0.12 dB between consecutive samples for a 0.5 dB analog step. In
a sweep every DELAY we tried from 135 to 141 gave the same result, because the loop changes the word
at a fixed phase of the 8-clock sample grid, and the formula puts DELAY in the middle of that range.

The unit test ``agc_loop`` models the VGA and the DDC as a pure delay of 100 clocks at 0.5 dB per
LSB. With DELAY = 100 the output amplitude never moved by more than 0.049 dB between samples across
22 word changes in two 6 dB ramps, and those small steps are the loop's own updates at window ends.
We state the compensation as no step above 0.1 dB between consecutive samples. With DELAY one
sample late the same ramp showed 0.52 dB steps, so the test sees a wrong delay.

Settling
--------

With W = 5 (4 us windows), SHIFT = 1, a fast attack of 12 dB at 4 full-scale clocks and 0.5 dB
per LSB, a 20 dB input step that drives the ADC into clipping settles within 1 dB of the setpoint
in 18.4 us and then sits 0.003 dB from it. The test bound is 60 us for 1 dB and 0.1 dB at the end.
Without clipping the loop settles like a first-order loop with time constant of about 2^SHIFT
windows.

Gain path
---------

The digital gain d (log2) is rounded convergently to 1/256 and split into an integer part k from
-4 to 3 and eight fraction bits. A table gives 2^(f/256) with 16 fraction bits, and each sample is
multiplied by that mantissa and shifted by k. The product is rounded convergently to 16 bits and
saturated. Output clips are counted in the FULLSCALE status word but raise no event, because they
are a property of the signal and not of an accumulator. A disabled unit uses a mantissa of exactly
one and no shift, so the samples pass unchanged with the same latency of 5 clocks.

Rounding points
---------------

.. list-table::
   :header-rows: 1

   * - point
     - mode and position
     - added error
   * - dB to log2 conversion of step and attack
     - convergent, to 2^-16
     - 2^-17 log2 per step, 0.0024 dB over 255 steps
   * - log2 mantissa table
     - nearest, 10 fraction bits, mid-interval index
     - 0.0033 log2 of power peak, zero mean
   * - loop update
     - convergent, by SHIFT
     - 2^-17 log2 per window, zero mean
   * - digital gain to the antilog table
     - convergent, to 1/256 log2
     - 0.012 dB peak, zero mean
   * - antilog table
     - nearest, 16 fraction bits
     - 2^-17 relative
   * - gain product
     - convergent, to the 16-bit sample, then saturation
     - 0.29 LSB rms
