AGC registers
=============

The AGC block sits at block 2 of the register map, in commit group 1. A running loop takes a
commit at the end of an averaging window, and a disabled unit, or a commit that clears EN, takes it
on the next clock. After every commit or reload the loop waits 16 clocks for its dB conversions and
then continues from the current word with the same total gain. When it has just been enabled it
starts at INIT with a digital gain of one. Every configuration word resets to zero, which leaves
the unit disabled: the stream passes unchanged and agc_gain shows INIT. Status words are read live,
status word n at block word 32 + n.

Configuration words
-------------------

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
     - EN. Enables the detector and the loop.
   * -
     -
     - 1
     - FREEZE. Holds the total gain. The detector keeps measuring.
   * - 1
     - LOOP
     - 3:0
     - WINDOW. Averaging window of 2^WINDOW samples. Values below 3 act as 3.
   * -
     -
     - 11:8
     - SHIFT. Loop shift. The amplitude error falls by 1 - 2^-SHIFT per window.
   * - 2
     - SETPOINT
     - 15:0
     - Target power, log2 of the mean of I^2 + Q^2, unsigned 6.10. An amplitude of 4096
       is 24.0 (0x6000).
   * - 3
     - STEP
     - 12:0
     - Analog gain per agc_gain LSB in dB, unsigned 1.12. 0.5 dB is 0x0800. Zero freezes the word.
   * - 4
     - INIT
     - 7:0
     - Word on agc_gain while disabled and at the start of the loop.
   * - 5
     - DELAY
     - 11:0
     - Compensation delay in clocks, at least 3. See the AGC numerics for the value at the top level.
   * - 6
     - FS_THRESHOLD
     - 15:0
     - Full-scale clocks in one window that force a fast attack. Zero turns the fast attack off.
   * - 7
     - ATTACK
     - 15:0
     - Fast attack step in dB, unsigned 6.10.

Other bits are reserved.

Status words
------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - word
     - name
     - bits
     - meaning
   * - 0
     - STATE
     - 7:0
     - Word on agc_gain.
   * -
     -
     - 8
     - RUN. The loop is running.
   * -
     -
     - 9
     - FAST. The last update was a fast attack.
   * -
     -
     - 10
     - PENDING. A word change waits for its compensation. For a word first present on
       ``agc_gain`` in clock n, it clears in clock n + DELAY - 2.
   * -
     -
     - 11
     - GAIN_LIMIT. The last update clamped the total gain.
   * -
     -
     - 12
     - DIGITAL_LIMIT. The digital gain is at -24 dB or +24 dB.
   * -
     -
     - 13
     - WORD_LIMIT. The analog word is at 0 or 255.
   * - 1
     - TOTAL_GAIN
     - 31:0
     - Total gain G, log2 of amplitude, signed with 16 fraction bits.
   * - 2
     - DIGITAL_GAIN
     - 31:0
     - Digital gain in use, log2, signed with 16 fraction bits (a multiple of 1/256). For a word
       first present on ``agc_gain`` in clock n, it changes in clock n + DELAY - 1, a clock before
       the first sample it applies to.
   * - 3
     - POWER
     - 31:0
     - Log2 power of the last window, signed with 10 fraction bits.
   * - 4
     - FULLSCALE
     - 15:0
     - Full-scale clocks counted in the last window.
   * -
     -
     - 31:16
     - Output samples clipped since the core reset, saturating at 65535.

The flag AGC_FULLSCALE is raised for every clock with an ADC sample at full scale while the unit
is enabled. AGC_SAT is raised when an update clamps the total gain.
