Ranging turnaround registers
============================

The ranging turnaround block sits at block 9 of the register map. In the regenerative build it
regenerates the DLL's chips, and in the transparent build it holds the turnaround filter.
Configuration words 0 and 1 belong to commit group 8 and are written to the shadow copy, then
committed. The regenerative build takes a commit at a chip end and the transparent build at the
next 8 Msps wipe-off sample, and both take it on the next clock when the unit is disabled or the
new CTRL word clears EN. Words 2 to 31 are reserved. Every configuration word resets to zero,
which leaves the output at zero.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - word
     - name
     - bits
     - meaning
   * - 0
     - CTRL
     - 0
     - EN. Enables regeneration and the chip counter, or the turnaround filter. Clearing it mutes
       rng_data, clears the counter and clears the filter state.
   * - 1
     - GAIN
     - 15:0
     - Transparent build only. Unsigned gain from the filtered uplink phase to rng_data, with
       1 rad giving GAIN x 0.63662 LSB of rng_data (65536 / (2 pi) / 2^14). GAIN = 3215 maps
       1 rad to 2047. The regenerative build ignores the word.
   * - 32
     - STATE
     - 0, 1, 2, 5:4
     - EN as used, the ranging modulation gate (rng_enable), SAT (transparent build: the scaled
       phase reached the rng_data limit since EN was set), and the BUILD parameter.
   * - 33, 34
     - COUNT_LO, COUNT_HI
     - 31:0, 15:0
     - Regenerated chip count since EN was set, 48 bits. Zero in the transparent build.

Transparent turnaround
----------------------

In the transparent build the unit takes the 8 Msps carrier wipe-off output, turns it into its
phase, filters the phase with a fixed linear-phase lowpass, scales it by GAIN and interpolates it
to 64 Msps for rng_data. The wipe-off I/Q is first interpolated by 4 in two halfbands, and the
angle is taken at 32 Msps, where a chip edge is not drawn toward the nearest 8 Msps sample. Two
more halfbands bring the phase back to 8 Msps. The phase has 2^16 LSB per cycle (9.59e-5 rad),
so it wraps at plus or minus pi. The sum of the uplink modulation indices must therefore stay
below pi rad peak.

The filter is a 47-tap symmetric FIR at 8 Msps followed by a sixth-order CIC interpolator by 8.
The FIR also undoes the CIC droop. The four halfbands are flat to 2 MHz and add to the stopband.
The response from the wipe-off phase at the unit's input to rng_data for a small phase deviation,
relative to its gain at zero frequency, is given below. At the ports the down-converter's CIC droop
(0.21 dB at 2 MHz) comes on top.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - band
     - required
     - design value
   * - passband, 0 to 2 MHz
     - ripple within 0.05 dB peak to peak
     - 0.0132 dB
   * - stopband, 2.75 MHz to 32 MHz
     - at least 48 dB below the passband
     - 77.6 dB
   * - gain at zero frequency, with GAIN = 16384
     - 10430 +- 1% rng_data LSB per rad
     - 10425.9 (coefficient sum 0.99957)

The first interpolator passes the band up to 2 MHz only. A large deviation at the top of the
passband therefore loses part of its second sideband before the angle is taken, and a 2 MHz tone
of 0.25 rad comes out 0.5% low, against 0.1% at 0.1 rad.

The passband covers the main lobe of a 2 Mchip/s code. Images of an 8 Msps sample rate land at
8 MHz multiples, and a tone at 1 MHz or below has its first image at least 100 dB down.

The delay from the wipe-off sample (the clock in which wo_valid is high) to the centre of its
response on rng_data is 448 clocks (RBX_RGEN_T_DELAY). It is the sum of 184 clocks of FIR group
delay, 21 of CIC group delay, 142 of halfband group delay and 101 of pipeline
(RBX_RGEN_T_LAT). The halfband figure counts from the wipe-off sample that starts each 8 Msps
phase, and the decimators wait for the second sample of each pair, which is why it is 6 clocks
less than the 148 of the four filters. The delay does not depend on Doppler, on GAIN or on the
signal.

The output is gated by EN and by the carrier lock. While the gate is low the filter input is zero
and rng_data is zero, and rng_enable is low. The gate follows the same pipeline as the data, so
rng_enable and the muting change 101 clocks after the wipe-off sample in which the lock changed.
The gate is applied at the FIR input, while the halfbands keep running on the raw phase. It
closes with the first unlocked sample, but it opens only on the 49th locked sample in a row
(RBX_RGEN_T_GATE_HOLD), because each 8 Msps phase still carries about 43 earlier samples through
the halfbands, and before lock the angle spins through its wrap. When the gate opens the output
ramps in over the FIR and CIC span of about 410 clocks, because the FIR starts from zeros.
