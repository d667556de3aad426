Acquisition numerics
====================

rbx_acq finds the uplink carrier in the 500 ksps branch of the DDC with a 1024-point FFT. The
samples of one block are written into one of two sample RAMs while the FFT engine transforms the
block before it in the other RAM. After each transform the engine reads the bins -412 to 412,
squares them and adds them into the power RAM, so that 1 to 16 blocks are accumulated without
coherence. During the pass that adds the last block the peak finder watches the bins go by and
keeps the strongest one in -410 to 410 together with the noise total. The detection test is then
made with multiplications only, and the result goes to the carrier loop as an NCO frequency word.

Bin k lies at k x 488.28125 Hz (500 kHz / 1024), and its NCO word is exactly k x 2^23, because
64 MHz / 500 ksps x 1024 = 2^17 and 2^40 / 2^17 = 2^23. A carrier above the IF (positive offset)
gives a positive bin, since the engine computes the forward transform with exp(-j 2 pi k n / 1024).

Units
-----

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - input sample (acq_i, acq_q)
     - signed 16 bits, DDC output scale
   * - sample RAM word
     - I in bits 31:16, Q in bits 15:0, signed 16 bits each, half the input scale
   * - twiddle factor W
     - cos and sin as signed 16 bits, round(32767 cos(2 pi t / 1024)), one quarter wave of 256
       entries in a generated table
   * - bin X[k] after the transform
     - signed 16 bits per component, DFT / 2048 of the input samples
   * - bin power
     - unsigned, round(\|X[k]\|^2 / 4), at most 28 bits per block
   * - power RAM word
     - unsigned 32 bits, sum over the blocks of a search
   * - noise total
     - unsigned 42 bits, sum of 820 power words
   * - threshold T
     - unsigned 16 bits with 8 fraction bits (0 to 255.996)

Transform and scaling
---------------------

The transform is a radix-2 decimation-in-frequency FFT done in place. Samples are written in
natural order and the bins come out at bit-reversed addresses, which is why the power pass reads
the sample RAM at bitrev(k). Stage s (0 to 9) pairs the words a and b = a + 512 / 2^s and
computes

.. code-block:: text

   a' = round((a + b) / 2)
   b' = round((a - b) W^t / 2),   t = j x 2^s,  j = a mod (512 / 2^s)

Each stage halves, so ten stages divide by 1024. With the halving of the input on the way into the
sample RAM, a bin equals the DFT of the input samples divided by 2048. A tone of amplitude A in
I and Q gives \|X\| = A / 2 and a bin power of A^2 / 16. White noise of standard deviation sigma
per component gives a mean bin power of sigma^2 / 8192 per block.

We halve at every stage rather than at selected stages because it keeps the word at 16 bits with
no overflow test, at the price of noise from the last stages, which is far below the thermal noise
that the AGC leaves in the branch (at sigma = 1500 the noise floor is 275 power LSB per block,
against about 0.1 from the arithmetic).

Rounding points
---------------

Every rounding is convergent (round half to even). The power and the noise total feed the
detection ratio and the status words, and a truncation bias would shift the noise floor.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - position
     - bits dropped
     - error added
   * - input halving, on the write into the sample RAM
     - 1
     - 0 or 0.5 LSB per component, zero mean
   * - butterfly sum (a + b) / 2
     - 1
     - 0 or 0.5 LSB per component, zero mean
   * - butterfly product (a - b) W / 2
     - 16 (15 of the twiddle scale, 1 of the halving)
     - at most 0.5 LSB per component
   * - bin power \|X\|^2 / 4
     - 2
     - at most 0.5 power LSB

The products themselves are exact. The four real products of a butterfly come from one rbx_mul
(17 x 16 bits, three stages) used on four consecutive clocks, and the two squares of a bin come
from the same multiplier during the power pass. The accumulation, the noise total and the
decision are exact.

Ranges
------

Let M be the largest magnitude of a complex word in the sample RAM. The input halving gives
M <= 16384 x sqrt(2) = 23170. A butterfly never increases the largest magnitude, since
\|a + b\| / 2 and \|(a - b) W\| / 2 are both at most max(\|a\|, \|b\|) when \|W\| <= 1, and every quantized
twiddle has \|W\| < 1. The rounding adds at most 0.71 LSB of magnitude per stage, so every word
stays within 23178 and no component overflows the 16-bit word. The table below uses 23190 as a
round upper bound.

.. list-table::
   :header-rows: 1

   * - value
     - worst case
     - width
   * - (a - b) per component
     - 46380
     - 17 bits signed
   * - (a - b) W before rounding
     - 46380 x 32767 < 2^31
     - 32 bits kept of 34 (the top two repeat the sign)
   * - \|X\|^2
     - 23190^2 = 5.38e8
     - 31 bits unsigned
   * - power per block
     - 1.35e8
     - 28 bits
   * - power RAM word, 16 blocks
     - 2.15e9
     - 32 bits (no saturation needed)
   * - sum of five neighbourhood bins
     - 5 x (2^32 - 1)
     - 35 bits
   * - total of 825 bins
     - 825 x (2^32 - 1)
     - 42 bits
   * - T x noise total
     - (2^16 - 1) x (2^42 - 1)
     - 58 bits
   * - peak x 820 x 256
     - (2^32 - 1) x 209920
     - 50 bits

No accumulator of the unit can reach a limit, so it has no saturation event.

Error bound of the transform
----------------------------

We compare the engine with the exact transform of the words in the sample RAM, Y = DFT(x) / 1024.
The twiddle table holds round(32767 cos) and round(32767 sin) against a scale of 32768, so each
component of W is off by at most (\|cos\| + 0.5) / 32768 and \|W_q - W\| <= 1.707 / 32768 = 5.21e-5.
A butterfly adds at most 0.71 LSB of magnitude from its rounding and \|a - b\| / 2 x 5.21e-5 from the
twiddle, where \|a - b\| / 2 <= M + 20. An error that is already in a word goes through the later
stages without growing, by the same argument as for the ranges. Adding the ten stages, every bin
satisfies

.. code-block:: text

   |X[k] - Y[k]| <= 10 x (0.71 + 5.21e-5 (M + 20)) = 7.08 + 5.21e-4 (M + 20)  LSB

which is 19.2 LSB at full scale and 7.1 LSB for small signals. Counting the input halving against
the unscaled input adds 0.71 LSB more. This is a worst case. The rounding errors are nearly
independent, and the error of an output word comes mostly from the last stages, because every
stage halves the variance of the errors before it. With a variance of 0.10 LSB^2 per component and
stage, the expected RMS error is sqrt(2 x 0.10) = 0.46 LSB per component.

The unit testbench checks, on tones, full-scale uniform data, Gaussian noise and small random
data, that every bin is within the bound of a DFT computed in reals, that the RMS error per
component is at most 0.6 LSB, and that the bins and the streamed powers match a bit-true model
exactly.

.. list-table::
   :header-rows: 1

   * - vector
     - M
     - largest error (LSB)
     - bound (LSB)
     - RMS error per component (LSB)
   * - tone, bin 37
     - 16001
     - 1.39
     - 15.4
     - 0.03
   * - tone, bin -300.3
     - 9001
     - 1.78
     - 11.8
     - 0.52
   * - uniform, components to 16384
     - 22676
     - 1.69
     - 18.9
     - 0.50
   * - Gaussian, sigma 3000
     - 12190
     - 1.75
     - 13.5
     - 0.50

Peak and noise floor
--------------------

The power pass of the last block streams the bins in the order -412 to 412, one every second
clock. A window of five registers follows the stream, and each bin from -410 to 410 becomes a
candidate when its second neighbour above has arrived. A candidate that is larger than the best so
far (ties keep the lower bin) replaces it together with the sum of its window. A running total
adds all 825 bins. When the stream ends, the noise total is the running total less the window of
the peak, which is exactly the 820 bins of -412 to 412 outside peak +/- 2. The noise floor is the
noise total / 820.

The test for detection is

.. code-block:: text

   peak x 820 x 256 > T x noise total

where T is the THRESH register. The factor 820 x 256 is a sum of five shifts, and T x noise total
is a 16-step shift-and-add on a 58-bit register, so the decision takes 20 clocks after the stream
and no divider. On noise alone a bin of one block is exponential with the mean of the floor, and a
bin of n blocks is gamma distributed with shape n. These thresholds (rounded up to the register
step) give a false detection in 1 % or 0.1 % of searches over the 821 searched bins:

.. list-table::
   :header-rows: 1

   * - blocks
     - T for 1 % (THRESH)
     - T for 0.1 % (THRESH)
   * - 1
     - 11.32 (0x0B51)
     - 13.62 (0x0D9F)
   * - 2
     - 7.02 (0x0704)
     - 8.24 (0x083E)
   * - 4
     - 4.61 (0x049C)
     - 5.28 (0x0548)
   * - 8
     - 3.23 (0x033C)
     - 3.61 (0x039D)
   * - 16
     - 2.42 (0x026C)
     - 2.65 (0x02A6)

The reset value of THRESH is 12.0 (0x0C00), which suits a search of one block.

Timing
------

A butterfly takes four RAM clocks (read a, read b, write a', write b'). Writes trail the reads by
two butterflies, so one stage is 2,056 clocks and the whole transform is 20,560 clocks. The power
pass takes two clocks per bin because the power RAM is read and written for each bin, 1,658
clocks for 825 bins with the pipeline. One block therefore keeps the engine busy for 22,218 clocks
(347 us), and the result of a search appears on acq_done 22,241 clocks after the last sample of
its last block was written.

A block fills in 1024 strobes, which is 131,072 clocks at 500 ksps. The engine is free again long
before the next block is full, so no sample is lost. The unit works with acq_valid strobes as
close as 32 clocks apart (32,768 clocks per block), which the unit tests use to keep runs short. A
search of n blocks at 500 ksps takes n x 2.048 ms plus 0.35 ms.

.. list-table::
   :header-rows: 1

   * - figure
     - clocks
     - measured by
   * - transform, 10 stages
     - 20,560
     - engine testbench, start to the last write
   * - power pass
     - 1,658
     - engine testbench, last write to pass done
   * - decision after the last pass
     - 21
     - unit testbench trace
   * - search of 16 blocks at 500 ksps
     - 2,119,393
     - 16 x 131,072 + 22,241
