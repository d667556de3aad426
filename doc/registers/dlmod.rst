Downlink modulator registers
============================

The downlink modulator block sits at block 10 of the register map. Configuration words 0 to 7
belong to commit group 9 and are written to the shadow copy, then committed. The modulator takes
a commit on the next clock. Words 6 and 7 are reserved. Status words are read live.

Every configuration word resets to zero, which leaves the DAC word at zero and ``tm_clk`` low.
Setting EN does not restart the carrier. Its phase follows the clock count from the end of the
core reset, as the numerics section of the modulator gives.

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
     - EN. Enables the modulator. While it is clear ``dac_data`` is zero.
   * -
     -
     - 1
     - TM_EN. Enables telemetry modulation and ``tm_clk``.
   * -
     -
     - 2
     - TM_SUBCARRIER. Telemetry on a sine subcarrier. When clear, the bit modulates the carrier
       directly (NRZ).
   * -
     -
     - 3
     - RNG_EN. Enables ranging modulation, which is further gated by code lock.
   * - 1
     - RNG_INDEX
     - 9:0
     - Ranging modulation index for a signal of 2047, LSB 2^-9 rad (0.1 to 1.5 rad is 51 to 768).
   * - 2
     - TM_INDEX
     - 9:0
     - Telemetry modulation index, LSB 2^-9 rad.
   * - 3
     - TM_BIT_FREQ
     - 31:0
     - Telemetry bit rate, word x 64 MHz / 2^32 (1 kbit/s is 67,109).
   * - 4
     - TM_SC_FREQ
     - 31:0
     - Telemetry subcarrier frequency, word x 64 MHz / 2^32 (16 kHz is 1,073,742).
   * - 5
     - AMPLITUDE
     - 12:0
     - Peak DAC code, 1 to 8191. Zero selects full scale (8191).

Status words
------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - word
     - name
     - bits
     - meaning
   * - 32
     - STATE
     - 0
     - EN in force.
   * -
     -
     - 1
     - TM_BIT. The telemetry bit now on the downlink.
   * -
     -
     - 2
     - TM_CLK. The level of ``tm_clk``.
   * - 33
     - TM_BITS
     - 31:0
     - Telemetry bit boundaries since reset, wrapping.
