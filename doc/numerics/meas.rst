Measurement latch numerics
==========================

rbx_meas adds no rounding. Every snapshot field is a copy of an integer that the design already
holds, so a snapshot is exact in the clock it was taken.

The carrier cycle count extends the uplink NCO. In every clock it adds the carry of the NCO adder
(the phase plus the sign-extended frequency word, as a 42-bit sum) or subtracts its borrow, so the
cycle count and the NCO phase together are the 72-bit sum of every frequency word since the core
reset, modulo 2^72. The frequency word is below 2^39 in magnitude, so the NCO wraps at most once a
clock and one carry is enough. The NCO runs at the Doppler offset, so at 200 kHz the 32-bit count
wraps after about 6 hours, and at the 32 MHz limit of the word after 134 s. Software that differences
two snapshots modulo 2^72 is not affected by the wrap.

The time tag counts clocks in 48 bits and wraps after 2^48 clocks (51 days). The sequence number
wraps after 65536 snapshots.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - resolution
   * - CARR_CYCLES, CARR_FRAC
     - 2^-40 cycle
   * - CHIP_FRAC
     - 2^-32 chip, the code NCO phase cut by 8 bits (below 1e-7 ns at 2 Mchip/s)
   * - DOPPLER
     - 64 MHz / 2^40 (58.2 uHz)
   * - TAG
     - one clock (15.625 ns), with the PPS edge known to one clock because of the synchronizer

tb_meas drives the unit from a model NCO whose word jumps between the extremes of both signs, zero
and random values, and compares every snapshot field with a 72-bit integer model in the latch
clock. In 200000 clocks it saw about 15000 upward and 24000 downward cycle wraps, and every one of
761 snapshots matched.
