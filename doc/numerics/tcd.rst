Telecommand demodulator numerics
================================

The telecommand demodulator works on Q of the carrier wipe-off at 8 Msps. A 3-stage CIC decimates
it by 8 to 1 Msps. The 40-bit subcarrier NCO and the 40-bit symbol NCO advance every 64 MHz clock,
and each 1 Msps sample is multiplied by the sine (I arm) and the cosine (Q arm) of the subcarrier
phase on one shared multiplier. The arms are summed over Costas segments (one symbol or 1024
samples, whichever is shorter, never across a symbol start), over symbols and from mid-symbol to
mid-symbol. The Costas loop and the DTTL are copies of one normalized second-order loop with its
own 40 x 24 multiplier, and the lock detector and the Eb/N0 estimate share a third multiplier.
Every rounding below is half to even unless it says otherwise.

Units
-----

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - subcarrier and symbol words
     - unsigned 40 bits, 64 MHz / 2^40 per LSB (17179.869 LSB per Hz or per bit/s)
   * - CIC output x
     - signed 16 bits, wipe-off scale (DC gain exactly one)
   * - arm sample
     - signed 17 bits, x times sin or cos (16-bit table value) times 2^-15
   * - Costas segment I, Q
     - signed 24 bits, sum of the arm samples of the segment times 2^-sg
   * - symbol dumps D, DQ and mid-symbol dump M
     - signed 24 bits, sum of the arm samples of the window times 2^-sd
   * - amplitudes (Costas and symbol)
     - signed 32 bits, dump LSB with 8 fraction bits
   * - reciprocal R
     - unsigned 24 bits, floor(2^29 / max(amplitude, AMP_FLOOR, 64))
   * - error e
     - signed 24 bits, 16 fraction bits, limited to plus or minus 2
   * - integrator and proportional term
     - frequency word with 24 fraction bits, signed 64 bits, saturating
   * - soft bit
     - signed 6 bits, 8 D / A, limited to plus or minus 31, never zero
   * - EBN0
     - signed 16 bits, 2^-8 dB

The scale exponents come from the leading one b of the nominal symbol word (16 <= b <= 29 in
range), which bounds the samples per symbol L as 2^(33-b) < L <= 2^(34-b):

.. code-block:: text

   sd = ceil((34 - b) / 2)                 3 to 9
   sg = ceil(min(34 - b, 10) / 2)          3 to 5

Both scale a sum of n samples by about 1/sqrt(n). The input is dominated by noise at every rate
(the gain control holds the total power), so the noise of a dump has nearly the same size at every
rate, and the same 24-bit width covers 4 bit/s and 32 kbit/s. The error, the soft bit, the lock
test and the Eb/N0 estimate are ratios of dumps, so the scale cancels in all of them. For example,
at 1 kbit/s (b = 24, L = 1000) sd = 5, and a noise RMS of 1000 per arm sample gives a dump noise of
about 990 LSB.

Rounding points
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - point
     - mode
     - error and reason
   * - CIC output, 25-bit sum times 2^-9
     - half to even
     - 1/12 LSB^2 at 1 Msps, below the input quantization folded by the CIC. The integrators wrap
       on purpose at 25 = 16 + 3 log2(8) bits, so the comb output is exact.
   * - arm products, 32 bits times 2^-15
     - half to even
     - 1/12 LSB^2 per arm sample, 60 dB below the arm noise at a noise RMS of 1000.
   * - segment and symbol scaling by 2^-sg and 2^-sd
     - half to even
     - 1/12 dump LSB^2, at least 50 dB below the dump noise.
   * - error, product times 2^-13
     - half to even
     - 2^-17 rad or symbol, no bias.
   * - loop terms, mantissa product times 2^(24 - shift)
     - half to even
     - below 2^-25 of a frequency word.
   * - NCO word, integrator plus proportional term times 2^-24
     - half to even
     - half a word LSB per update, 0.03 mHz, no bias.
   * - aid, cpll_freq times SC_AID times 2^-32
     - half to even
     - half a word LSB.
   * - amplitude filter step, times 2^-AMP_SHIFT
     - half to even
     - 2^-9 dump LSB.
   * - soft bit, D R times 2^-26
     - half to even
     - half a soft-bit LSB (1/16 of the amplitude), the usual 6-bit quantization. A value that
       rounds to zero takes plus or minus one by the sign of D. Without that, dumps within 1/16 of
       the amplitude around zero all decided one way, which added about 0.2 dB of loss at 6.8 dB.
   * - Eb/N0 logs, 8-bit mantissa and mid-interval table
     - table
     - at most 0.0033 per base-2 log, 0.02 dB for the difference.
   * - Eb/N0 scaling by 771/256 for 10 log10(2), then to 2^-8 dB
     - half to even
     - 0.04 percent of the value (0.006 dB at 15 dB) plus 0.002 dB.

Accumulator widths
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - accumulator
     - width
     - worst case
   * - CIC integrators and combs
     - 25
     - 16-bit input times 8^3, exact in two's complement
   * - Costas segment sums
     - 28
     - 1024 samples of at most 2^15
   * - symbol and mid-symbol sums
     - 36
     - 2^18 samples (4 bit/s) of at most 2^15
   * - scaled dumps
     - 24
     - 2^15 L / 2^sd is at most 2^24 at 4 bit/s with a full-scale arm; the mean arm of a data
       signal is half its amplitude, so only a noise-free subcarrier above half of full scale at
       the lowest rates reaches the limit, where the dump saturates and evt_sat rises
   * - lock window sums
     - 34
     - 2^8 symbols of abs(I) plus abs(Q), each below 2^23
   * - Eb/N0 S1 and S2
     - 36, 60
     - 2^12 symbols of abs(D) and D^2
   * - 2^w S2 and S1^2
     - 72
     - both below 2^70
   * - loop integrator
     - 64
     - a full-range word (2^40) with 24 fraction bits needs 65 bits of range; the integrator
       saturates at plus or minus 2^39 words and raises evt_sat, far beyond any Doppler

Loop gains
----------

Both loops form the frequency word of their NCO after every update as

.. code-block:: text

   F = F0 + aid + round((I + P) 2^-24),   P = k1 e,   I += k2 e,   k = m 2^(16 - s)

with F0 the nominal word, m and s the mantissa and shift of the coefficient word, and k in words
per unit error. The proportional term holds for one update interval T, so in the usual
linearized form the loop gains per update are

.. code-block:: text

   Costas (e in rad):     Kp = 2 pi k1 T 64e6 / 2^40,   Ki = 2 pi k2 T 64e6 / 2^40
   DTTL (e in symbols):   Kp = k1 T 64e6 / 2^40,        Ki = k2 T 64e6 / 2^40

and a loop with damping zeta and noise bandwidth BL takes Kp = 2 zeta wn T and Ki = (wn T)^2 with
wn = 8 zeta BL / (1 + 4 zeta^2). The Costas detector output is sin(phi) for a whole segment at high
SNR, reduced by decision errors of sign(I) at low segment SNR. The DTTL error is 2 tau on a
transition and zero otherwise, so its mean slope is one per symbol for random data. Costas segments
shorter than 1024 samples at the end of a long symbol have the gain n / 1024.

For example, at 32 kbit/s (T = 31.25 us) a Costas loop of 320 Hz with zeta = 0.707 needs
k1 = 2.333e6 and k2 = 31110 words, written as COSTAS_K1 = 0x000A8E66 (m = 36454, s = 10) and
COSTAS_K2 = 0x0011F30C (m = 62220, s = 17). A DTTL of 32 Hz needs k1 = 1.466e6 and k2 = 1955
words. Software takes the largest m below 65536 for precision, as the unit tests do.

We recommend BL of about 1 percent of the bit rate for the Costas loop and 0.1 percent for the
DTTL. A DTTL of 0.5 percent costs about 0.2 dB more at 32 kbit/s in our runs, because the full-width
mid-symbol window makes its error noisy.

Measured
--------

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - run
     - result
     - test
   * - CIC against a direct convolution, 3000 outputs, random and full-scale input
     - bit exact
     - tcd_cic
   * - BER at 6.79 dB, 32 kbit/s on 64 kHz, Costas 320 Hz, DTTL 32 Hz, carrier ideal
     - 1.3e-3 (26 errors in 20,000 bits), a loss of 0.24 dB with a 95 percent interval of
       -0.1 to 0.55 dB from the error count
     - tcd_ber_32k
   * - Eb/N0 readout at 12 dB after settling, 256 symbols
     - 11.96 dB at 32 kbit/s, 11.64 dB at 16 kbit/s
     - tcd_lock_32k, tcd_lock_16k

The loss target with the carrier loop closed is measured by the telecommand bench.

CIC response
------------

The CIC has 22 taps of integer weights summing to 512. Its droop is 0.011 dB at 16 kHz, 0.043 dB
at 32 kHz and 0.17 dB at 64 kHz, and the third subcarrier harmonic of a 64 kHz subcarrier is
attenuated by 1.6 dB. Noise that folds onto the band around a 64 kHz subcarrier comes from within
64 kHz of 1, 2 and 3 MHz, where the response is below -69 dB.
