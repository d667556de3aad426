Telecommand demodulator numerics
================================

The telecommand demodulator works on Q of the carrier wipe-off at 8 Msps. A 3-stage CIC decimates
it by 8 to 1 Msps. The 40-bit subcarrier NCO and the 40-bit symbol NCO advance every 64 MHz clock,
and each 1 Msps sample is multiplied by the sine (I arm) and the cosine (Q arm) of the subcarrier
phase on one shared multiplier. The arms are summed over Costas segments (one symbol or 1024
samples, whichever is shorter, never across a symbol start), over symbols and from mid-symbol to
mid-symbol. The Costas loop and the DTTL are copies of one normalized second-order loop, and the
two share one 40 x 24 multiplier. The lock detector and the Eb/N0 estimate share a second multiplier.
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
     - signed 32 bits, dump LSB with 8 fraction bits, loaded from the first full dump
   * - reciprocal R
     - unsigned 24 bits, floor(2^29 / max(amplitude, AMP_FLOOR, 64))
   * - error e
     - signed 24 bits, 16 fraction bits, saturating at its word range (about plus or minus 128)
   * - integrator and proportional term
     - frequency word with 24 fraction bits, signed 64 bits, limited to whole words from -L - 1 to
       L, with L = floor(F0 / 4) for the proportional term and floor(F0 / 128) for the
       integrator (F0 the nominal word), and raising evt_sat at the limit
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
   * - symbol-timing test sum
     - 26
     - 2^8 transitions of min(abs(e), 1) with 16 fraction bits
   * - loop integrator
     - 64
     - the limit of floor(F0 / 128) words is below 2^33 words, and a k2 term is below 2^39 words
       (k below 2^32 times an error below 128), so both fit with 24 fraction bits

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

Start-up and hold
-----------------

Each loop normalizes its error by the reciprocal of its amplitude estimate, so the estimate must
be right before the first update. After EN is set, and after ``cpll_lock`` returns, a loop passes
over its first dump, because that dump began before. The next full dump (a whole Costas segment, or
any symbol dump) loads the estimate directly, and the following ones filter it as before. The
Costas load is max + min / 4 of abs(I) and abs(Q) of the segment, which lies within -12 and +3
percent of the magnitude of the segment, so a subcarrier phase error at the start does not make
the estimate small. The DTTL load takes the larger of abs(D) and abs(M) as its in-phase part
against abs(DQ) in the same way, so that neither a timing error nor a subcarrier phase error at
the start does. The reciprocal is rerun about every 33 clocks, and the error stays zero until a
division that started after the load has finished (within about 70 clocks of it, while dumps are
at least 2000 clocks apart). The first error that moves a loop is therefore normalized by the loaded
amplitude, and the loop starts at its designed gain.

A restart on a signal that comes in (specification, Start-up and carrier drop) runs the same
way. Its threshold of four times the estimate sits well away from normal running. For Gaussian
dump noise alone the estimate settles near 0.8 and a load value near 1.4 times the dump noise RMS,
so a calculation (not a measurement) puts restarts at about 1 percent of symbol dumps and 0.6
percent of Costas segments, which costs nothing there. In lock at 7 dB Eb/N0 a restart would take
a noise excursion of about 9 times the dump noise RMS. A signal that comes in restarts the loop
when its dump amplitude exceeds about 3.2 times the dump noise RMS (about 7 dB Eb/N0 at the dump).
A weaker one starts at up to four times the designed gain until the filter has followed it.

The Costas loop uses its first 16 errors after the start as phase presets, in two rounds of
eight, and keeps them from the loop filter. A round whose eight errors lie within 0.75 rad of each
other steps the subcarrier NCO phase by their mean (the mean times 2670177 words, round(2^24 /
(2 pi)), on the loop's multiplier, added to the NCO two clocks after the schedule's step 14).
For a start at a phase error d the error is sin(d), so two rounds take d from 1.5 rad to 0.5 rad
and then to 0.02 rad at high SNR, and the filter starts near zero phase error with only the
frequency offset left to pull in. Without them a 20 Hz loop that starts about a radian off swings
the subcarrier word by some 10 Hz and takes several time constants to settle (at 4 bit/s on 2 kHz
the word was still 0.3 Hz off 100 ms after the start). The spread test keeps noise out: with
Gaussian errors of 0.18 rad (a segment SNR of 12 dB) a round passes with 0.94, with errors of
0.32 rad (7 dB) with 0.29, and with errors of 1.25 rad (the segments at 4 bit/s near 7 dB Eb/N0,
about -17 dB) with about 1e-4, so there the start is that of the plain loop. The DTTL has no preset.

The error saturates only at its word range, which takes an error of 128 amplitudes and raises
evt_sat.

While ``cpll_lock`` is low the loops take no dumps: the error of each update is zero, so the
integrator holds and the proportional term is zero, and the amplitude estimate is neither updated
nor kept as loaded. The NCO runs at the nominal word plus the aid plus the integrator. When the
carrier returns, each loop starts as after EN, from its held integrator.

Loop schedule
-------------

Each loop runs on the shared multiplier in a fixed schedule after each dump, in clocks after the
start of its schedule. The multiplier has four stages, so a product leaves it four clocks after it
enters.
The integrator sums are split in two halves of 33 bits and the base and NCO words in two halves of
22 bits, each half in a clock of its own. Every shifted product has its round-up bit added in the
clock after the shift, or carried into the low half of the sum that takes it, so that no clock
carries more than one wide operation.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - clock
     - step
   * - 1, 2, 3
     - error times reciprocal, carrier word times aid ratio, dump times reciprocal enter the multiplier
   * - 6
     - normalized error (steps 5 and 6: shift, then round and limit)
   * - 7, 8
     - aid term, and the gains times the error enter the multiplier
   * - 8, 9
     - nominal word plus aid
   * - 9
     - soft bit out (the AXI4-Stream and serial outputs take it in this clock); the mean error of a
       preset round times 2670177 enters the multiplier
   * - 12
     - proportional term
   * - 14
     - phase step of a preset round to the subcarrier NCO, in its phase from clock 16
   * - 14 to 16
     - integrator plus the integral term, saturated
   * - 17 to 20
     - integrator plus proportional term, rounded to the word, plus nominal word and aid
   * - 21
     - new NCO word in use

A loop feeds the multiplier at clocks 1 to 9 only, and a schedule does not start while the other
loop is in those clocks. The DTTL schedule starts with its dump strobe. A Costas segment that ends
at a symbol start is dumped one clock before the DTTL's symbol dumps, so the Costas schedule waits
two clocks after its strobe and then for the DTTL to reach clock 9, which delays it by up to 10
clocks. A segment that ends anywhere else is at least one 1 Msps sample away from a symbol start,
and its schedule starts two clocks after its strobe. The DTTL therefore never waits, and the lock
detector can read the DTTL error at a fixed clock. The unit checker asserts both rules.

The lock detector has a four-stage multiplier too. It adds D^2 to S2 at clocks 5 and 6, closes
the symbol-timing sums at clock 7 and compares them at clock 8, and takes its window decision 9
clocks after the dump. The Eb/N0 normalizer starts at clock 12, and the EBN0 word follows 3 clocks
after it ends.

Both NCOs add their words in two halves of 20 bits, with the carry registered between them, so
the upper half of the phase is one clock behind the lower half. The subcarrier phase goes to the
sine table from the upper half, and the CIC sample waits one clock more to meet it, so each arm
sample is formed with the same phase as before the split and the arms come one clock later. A
symbol starts with the first 1 Msps sample from the second clock after the symbol phase wraps.
The three symbol dumps are shifted in the clock after the start and rounded and limited in the
next, and the dump strobe follows. The demodulator starts and stops one clock after its settings.

The loops update once per dump, at least 2000 clocks apart, so a delay of 21 clocks from the
dump to the new word (up to 31 for the Costas loop, and 19 before the multipliers took their
fourth stage and were shared) is below 2 percent of an update interval at 32 kbit/s and far less
at lower rates. The loop model above leaves this delay out, and the loop gains are unchanged.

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
     - 1.25e-3 (25 errors in 20,000 bits), a loss of 0.20 dB with a 95 percent interval of
       -0.16 to 0.55 dB from the error count (26 errors before the loops were pipelined)
     - tcd_ber_32k
   * - Eb/N0 readout at 12 dB after settling, 256 symbols
     - 11.17 dB at 32 kbit/s and 12.02 dB at 16 kbit/s (11.96 and 11.64 dB before the start-up
       and lock changes). Each reading is one window of 256 symbols, whose standard deviation is
       0.4 dB. A trace of every window at 32 kbit/s gave the same values before and after the
       loops were pipelined.
     - tcd_lock_32k, tcd_lock_16k
   * - jitter at 4 bit/s and 7 dB, recommended loops, 6 s of signal, linearized (an estimate)
     - Costas 0.153 rad on 2 kHz and 0.175 rad on 64 kHz, DTTL 0.011 and 0.008 symbol; Eb/N0 loss
       at a BER of 1e-3 of 0.20 and 0.21 dB (release tree)
     - make bench-tcd-4bps
   * - symbol-timing test, 100 windows of 16 symbols at 32 kbit/s
     - 0 pass a quarter symbol off at 12 dB, 100 pass at exact timing at 12 dB, 72 at 6.8 dB
     - tcd_sym_lock
   * - carrier drop at 32 kbit/s, 300 symbols without carrier
     - integrators and subcarrier word held; largest Costas error of the first 8 updates after the
       return 0.41 rad; bit lock 14 symbols after the return; 200 bits right from the first
     - tcd_hold

The loss target with the carrier loop closed is measured by the telecommand bench, and estimated
there at 4 bit/s from the loop jitter.

CIC response
------------

The CIC has 22 taps of integer weights summing to 512. Its droop is 0.011 dB at 16 kHz, 0.043 dB
at 32 kHz and 0.17 dB at 64 kHz, and the third subcarrier harmonic of a 64 kHz subcarrier is
attenuated by 1.6 dB. Noise that folds onto the band around a 64 kHz subcarrier comes from within
64 kHz of 1, 2 and 3 MHz, where the response is below -69 dB.
