Chip regeneration numerics
==========================

In the regenerative build rbx_rgen sends the DLL's composite chip on at 64 MHz as rng_data, with
+2047 for a +1 chip and -2047 for a -1 chip. The DLL's outputs reach rng_data after a fixed delay of
RBX_RGEN_LAT = 5 clocks, whatever the chip rate or Doppler, so the turnaround delay holds still.
Without code lock (or with EN clear) rng_data is zero and rng_enable is low.

Edge clocks
-----------

In a clock where a chip ends, the output is the mean of the old and the new chip over the clock
interval that ends at that clock. The NCO phase just after the wrap, divided by the frequency word
that produced the wrap, is the time since the edge in clocks,

.. code-block:: text

   alpha = phase / F                    (0 <= alpha < 1)
   rng   = round(new x (2 alpha - 1) x 2047)

so an edge a quarter of a clock before the sampling clock gives rng = -1024 for a rising chip.
The mean over the interval keeps the edge time, and the box it applies is the same for every sample,
so it only adds half a clock to the fixed delay. Without edges in the clock the output is the chip
value.

The reciprocal 2^56 / F comes from rbx_divu (1 bit a clock, 58 clocks a division), which is
restarted as soon as it finishes, so the loop's small frequency updates reach it within about 120
clocks. After a large commit of the nominal chip rate the edges of that first stretch are off
until the reciprocal catches up.

.. list-table::
   :header-rows: 1
   :widths: 26 22 26 26

   * - point
     - mode
     - added error
     - range
   * - phase to 26 bits (drop 14)
     - truncation
     - below 2^-12 of a clock at 100 kchip/s
     - phase below F
   * - reciprocal 2^56 / F
     - floor
     - relative 2^-21 or less
     - 2^21 to 2^26 - 1 from 100 kchip/s to 2 Mchip/s
   * - alpha to 2^-12 clock
     - truncation
     - below 3.8 ps, mean 1.9 ps fixed
     - 0 to 4095
   * - rng = (2 alpha - 1) x 2047 / 4096
     - half even
     - 0.5 LSB
     - -2047 to 2046

The truncations shorten alpha by half an LSB on average, which is a fixed 1.9 ps shift of every
edge and cannot move with Doppler.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - t
     - DLL outputs (code phase, chip, chip end, code lock)
   * - t + 1
     - inputs registered, previous chip kept, phase and reciprocal in the multiplier's input
       registers
   * - t + 2 to t + 4
     - phase times reciprocal in rbx_mul (four stages in all, the first at t + 1)
   * - t + 5
     - rng_data, rng_enable and the chip count registered

The chip count advances with each chip end that leaves the pipeline, so rgen_chip_count minus the
DLL's chip count from 5 clocks earlier stays constant in code lock. The bound checker
rbx_rgen_chk asserts that.

Measured
--------

tb_rgen drives the unit from a model NCO at 1.99, 1.23 and 0.12 Mchip/s with loop-like frequency
steps and compares every output with the formula above, 5 clocks later. Over 77000 samples with
about 830 edge clocks the largest edge error was 1 LSB, the delay was 5 clocks throughout, muting
followed code lock within the same delay, and the chip-count checker never fired.

Transparent build
-----------------

In the transparent build the angle of each 8 Msps wipe-off sample is filtered and scaled instead.
rbx_cordic takes the angle in 16 vectoring micro-rotations on 29-bit x and y (ten guard bits below
the input LSB) and a 22-bit angle sum, so its result lies within 1 LSB of the rounded angle for
every vector of magnitude 256 or more. The CORDIC is time-shared: two registers pass each vector
back and forth through one micro-rotation each way, one rotation a clock, so a vector spends 16
clocks in the ring and two vectors 8 clocks apart share it. A vector takes the register that the
other one is not about to enter. Its arithmetic and its latency are those of a fully unrolled
CORDIC, and a vector in every 8 clocks is all the 8 Msps strobe needs (``rbx_cordic_chk`` asserts
it). Each clock holds one variable shift and one add, where two rotations a clock would have put
two of each in series. The FIR coefficients are 18-bit words with 17 fraction bits,
generated and checked by ``dv/model/gen_rgen_transp.py``, which also writes the expected tone
response of the unit test. Their absolute sum is 3.18, so the FIR output stays below 2^16.7
phase LSB and no FIR word can overflow. The CIC works modulo 2^31 throughout, which is exact
because its output is bounded by its input limit.

.. list-table::
   :header-rows: 1
   :widths: 26 22 26 26

   * - point
     - mode
     - added error
     - range
   * - angle to 2^-16 cycle
     - half even, from 2^-22 cycle
     - 1 LSB peak, including the CORDIC residue
     - full cycle, wraps at plus or minus pi
   * - FIR sum to 2 fraction bits
     - half even
     - 0.125 phase LSB
     - below 2^18.7 in quarter LSB
   * - gain product to 1/16 rng_data LSB (drop 12)
     - half even, then saturation at plus or minus 2047 x 16
     - 1/32 rng_data LSB, or the clipping counted in STATE.SAT
     - 16 bits
   * - interpolator output to rng_data (drop 19)
     - half even
     - 0.5 rng_data LSB
     - plus or minus 2047

All four roundings are unbiased and none of them sits inside a loop, so they only add white noise
to the turnaround and cannot move its delay.

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - t
     - wo_valid, wo_i and wo_q
   * - t + 1 to t + 18
     - angle (turn into the right half-plane, 16 rotations in the ring, rounding)
   * - t + 19 to t + 26
     - FIR, three products a clock on the pre-added taps
   * - t + 22 to t + 30
     - products summed, FIR output rounded
   * - t + 31 to t + 34
     - gain product, rounding and saturation
   * - t + 35 to t + 40
     - six combs at the sample rate
   * - t + 41 to t + 47
     - six integrators at 64 MHz, rounding and the gate, rng_data

The first output that a sample reaches is in clock t + 47 (RBX_RGEN_T_LAT). The FIR centre is 23
samples (184 clocks) back and the CIC centre 21 clocks on, so the response to the sample in clock t
is centred on clock t + 252 (RBX_RGEN_T_DELAY).

tb_rgen_transp checks the angle of every sample against atan2 within 1 LSB, every rng_data value
against an integer model of the FIR, gain, saturation and CIC driven by the unit's angles, and the
response to eight tones against the generator's model. In the passband (62.5 kHz to 2 MHz) the
gains agree with the model within 0.03% and the measured delay is 252.000 clocks at every tone,
and the tones at 3 and 3.5 MHz are below the output LSB. ``tb_cordic_random`` checks 55000
random and corner vectors, each 8 clocks or more after the last, whose worst angle error was 1 LSB.

Delay at the top level
----------------------

The unit's delay is fixed, but the delay of the code through the whole transparent path can
still move with the arrival phase of the chip edges. The wipe-off samples come from a signal that
the down-converter has band-limited to the 8 Msps Nyquist band, and the angle of a band-limited
phase-modulated signal is a nonlinear function of it. Near a chip edge the vector cuts across the
circle instead of following it, so the sampled angle draws the edge slightly toward the nearest
sample. When every edge keeps one phase against the samples, as at zero Doppler with a chip rate
that divides 8 MHz, the delay depends on that phase. With Doppler the phase slides and the effect
averages out. We found this by recording the code at each step of the path (``transp_probe_*``,
in ``make transp-delay-full``) at 2 Mchip/s, with these delays from the ADC in clocks. The 8 Msps
probes are held between samples, which adds 3.5 clocks and lets the hold's images into the
correlation, so only the interpolator and DAC columns compare directly with the nominal. The
figures were taken with the fully unrolled CORDIC, whose latency the time-shared one keeps.

.. list-table::
   :header-rows: 1

   * - probe
     - -200 kHz
     - 0 Hz, arrival +0 to +6 clocks
     - +200 kHz
   * - wipe-off angle (held)
     - 136.001
     - 135.899 to 136.102
     - 136.016
   * - CORDIC output (held)
     - 154.001
     - 153.898 to 154.102
     - 154.017
   * - FIR output (held)
     - 349.999
     - 349.985 to 350.031
     - 349.999
   * - interpolator output
     - 384.495
     - 384.374 to 384.628
     - 384.480
   * - DAC
     - 396.495
     - 396.374 to 396.628
     - 396.481

At every step the delay at plus or minus 200 kHz is the zero-Doppler delay averaged over the
arrival phase (for example 384.50 clocks over eight phases at the interpolator), and the swing with
arrival phase is already there at the wipe-off output. So the shift is how the 8 Msps samples of
the band-limited signal place a chip edge, ahead of the CORDIC. The held probes swing in a
different pattern from the DAC because of the hold. The regenerative build, whose DLL correlates the same wipe-off samples
against a band-limited replica, holds its delay within 2 ns at the same Doppler (``rng_delay_*_2m``)
and moves by 1.59 ns over one sample of arrival phase (``rng_phase_sweep``). A floating-point model
of the down-converter, the angle and the turnaround filter (``dv/model/transp_arrival.py``) gives
the same 0.28 clock swing over one sample. It gives the same swing for every halfband HB2 from 31 to 95 taps with its passband edge
anywhere from 2.0 to 3.7 MHz, because a halfband always cuts at the Nyquist frequency. It vanishes
without the band limit, or when the linear Q of the wipe-off output is turned around instead of
the angle. We keep the angle, which turns a ranging tone around without harmonics, and the
down-converter as it is. The swing stays within the 2 ns target, and its mean over one sample
(``transp_arrival_sweep``) is the nominal within 0.01 ns.
