Downlink modulator numerics
===========================

The downlink is a phase-modulated carrier at the fs/4 IF. Every clock we form the phase in cycles

.. code-block:: text

   phase = xnco_phase / 2^40 + (n + 3) / 4 + (k_r x 2^-9 x g x rng / 2047 + k_t x 2^-9 x s) / (2 pi)

where n counts clocks from the reload clock, the first clock after the core domain leaves reset
(n = 0), and xnco_phase and rng are the values in clock n. k_r and k_t are the 10-bit ranging
and telemetry indices (LSB 2^-9 rad, so 0.1 to 1.5 rad is 51 to 768), rng is the signed 12-bit
ranging signal and g is 1 while both RNG_EN and ``rng_enable`` are set. The telemetry signal s is
the applied bit as +1 or -1, or that times the sine of the subcarrier phase. The DAC word of
clock n + 13 is A cos(2 pi phase), scaled by the amplitude register.

Phase sum
---------

The phase sum is 42 bits wide, in 2^-42 cycle, and wraps. The radian-to-cycle scale is folded
into the index by a constant multiply of the register word, so each modulation term needs one
multiplier in the 64 MHz path:

.. list-table::
   :header-rows: 1

   * - term
     - gain register
     - scale constant
     - product
   * - ranging
     - k_r x 667,870 (30 bits)
     - round(2^42 / (2 pi x 512 x 2047)), relative error 4.8e-7
     - 31 x 12 bits, exact
   * - telemetry
     - k_t x 41,723 (26 bits)
     - round(2^42 / (2 pi x 512 x 32767)), relative error 5.1e-6
     - 27 x 16 bits, exact

For example, k_r = 358 (0.699 rad) and rng = +2047 add 358 x 667,870 x 2047 = 4.894e11, which is
0.1113 cycle or 0.699 rad. The products are at most 0.318 cycle in magnitude, and the sum is
taken modulo one cycle, so nothing in this path can overflow or saturate.

The fs/4 ramp is a 2-bit counter that is zero in the reload clock and adds 2^40 to the sum every
clock, whether or not EN is set. It meets the NCO phase three clocks after that phase enters the
unit, which is where the 3 in the phase above comes from. The downlink NCO phase is zero after
reset and holds while the turnaround NCO is disabled, so the carrier phase at the DAC is fixed
by the clock count alone. For example, with that NCO still disabled and no modulation, the DAC
word of clock n is A cos(pi (n - 10) / 2) once EN is set. At full scale it reads 8191 where n mod
4 is 2, -8191 where n mod 4 is 0, and 0 in between.

The sum is cut to the top 20 bits for ``rbx_sincos`` by truncation. The table is sampled half a
phase LSB late (see the common numerics), which centres the cut, so the cut adds at most
2^-21 cycle (3.0 urad) and no bias. The subcarrier phase is cut from 32 to 20 bits the same way.

DAC word
--------

The cosine (amplitude 32767) is multiplied by the amplitude A in a three-stage ``rbx_mul`` and
rounded half to even:

.. code-block:: text

   dac = round_half_even(cos x A / 2^15)

A is the AMPLITUDE register, 1 to 8191, where zero selects 8191. At 8191 the peak is
32767 x 8191 / 32768 = 8190.75, which rounds to the full-scale code 8191, and the word never leaves
-8191 .. 8191.

Error against the real-number phase
-----------------------------------

.. list-table::
   :header-rows: 1

   * - source
     - largest error in DAC LSB
   * - rounding of the DAC word
     - 0.5
   * - sin/cos table (0.62 LSB of 32767)
     - 1.9e-5 x A
   * - cut of the phase to 20 bits
     - 3.0e-6 x A
   * - scale constants
     - (4.8e-7 x k_r + 5.1e-6 x k_t) x 2^-9 x A
   * - subcarrier sine (table and cut), on subcarrier only
     - 2.2e-5 x k_t x 2^-9 x A

At full scale, with both indices at their 1.998 rad maximum on a subcarrier, the sum is 1.13 LSB.
Without telemetry it is 0.69 LSB. The ``dlmod_model`` test checks every DAC word against this
bound, and the largest errors over six seeds were 0.82 to 0.92 LSB. It also checks that the mean
error at A = 4096, where one word in eight is a rounding tie, stays within 0.02 LSB. We measured
at most 0.01 LSB, against 0.06 LSB for rounding half up.

The spurs of the 16-bit cosine sit near -120 dBc, so the SFDR of the DAC word is set by the
14-bit quantization. The ``dlmod_sfdr`` test runs an unmodulated full-scale carrier at fs/4 plus
1234 x 2^24 and minus 5001 x 2^24 frequency-word LSB through the whole modulator and measured
104.9 and 105.4 dBc over a 65,536-point FFT, against a bound of 80 dBc.

Telemetry timing
----------------

The bit NCO adds TM_BIT_FREQ to a 32-bit accumulator every clock, for a bit rate of
TM_BIT_FREQ x 64 MHz / 2^32. ``tm_clk`` is the accumulator MSB, so it rises at mid-bit and falls
where the accumulator wraps, which is the bit boundary. The encoder changes ``tm_data`` after the
falling edge, and we sample the synchronized ``tm_data`` where ``tm_clk`` rises and apply the sample
at the next boundary. The downlink therefore carries each bit one bit period after the encoder
presents it. Bit rates must stay well below 32 Mbit/s so that the synchronizer delay (2 clocks)
and the encoder delay fit in half a bit.

The subcarrier NCO is a separate 32-bit accumulator (rate TM_SC_FREQ x 64 MHz / 2^32), and its top
20 bits address the sine. Both NCOs are held at zero while telemetry is off, so they start from
phase zero when it is turned on.

Latency
-------

.. list-table::
   :header-rows: 1

   * - from
     - to ``dac_data``
   * - ``xnco_phase`` and ``rng_data`` (and ``rng_enable``)
     - 13 clocks (``RBX_DLMOD_LAT``)
   * - the applied telemetry bit
     - 13 clocks (``RBX_DLMOD_TM_LAT``)
   * - the subcarrier NCO phase
     - 17 clocks

The ranging latency is fixed, so it adds a constant to the turnaround delay.

A commit is taken on the next clock. The index gains follow one clock after the active indices,
and clearing EN zeroes ``dac_data`` and ``tm_clk`` on the next clock.
