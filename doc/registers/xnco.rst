Turnaround NCO registers
========================

The turnaround NCO block sits at block 5 of the register map. Configuration words 0 to 4 belong to
commit group 4 and are written to the shadow copy, then committed. The NCO takes a commit on the
next clock, except on a carrier apply clock and late in a held apply, as the turnaround table of
the Turnaround section gives. Status words are read live.

After reset M and N read 240 and 221 and the NCO is disabled, with its phase at zero.

Configuration words
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 68

   * - word
     - name
     - bits
     - meaning
   * - 0
     - CTRL
     - 0
     - EN. Enables the NCO. While it is clear the phase holds.
   * -
     -
     - 1
     - COHERENT. Run at M/N times the uplink NCO. When clear, the increment is FREQ.
   * - 1
     - M
     - 11:0
     - Turnaround numerator, 1 to 4095. A write of zero is refused with PSLVERR and the old value is kept.
   * - 2
     - N
     - 11:0
     - Turnaround denominator, 1 to 4095. A write of zero is refused with PSLVERR and the old value is kept.
   * - 3
     - FREQ_LO
     - 31:0
     - Non-coherent frequency word, bits 31:0.
   * - 4
     - FREQ_HI
     - 7:0
     - Non-coherent frequency word, bits 39:32 (signed, 2^40 per 64 MHz).

A commit that enters coherent mode or changes M or N clears EXACT and reruns the divider. If a
carrier word is waiting for its apply, the new q and r are loaded on that apply, which the carrier
loop holds until they are ready. Otherwise they are loaded as soon as they are ready, and EXACT
rises 25 clocks after the take. The turnaround table (rows T1 to T11) gives the take, the apply
and the rise of EXACT for every case.

Status words
------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 10 68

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
     - COHERENT in force.
   * -
     -
     - 2
     - EXACT. The downlink phase is exactly M/N times the uplink phase.
   * -
     -
     - 3
     - BUSY. The divider is computing q and r that are still to be loaded.
   * -
     -
     - 4
     - READY. q and r are computed and wait for their load. It reads 0 from the clock after the
       load, when Q and REM show them.
   * - 33
     - Q_LO
     - 31:0
     - Phase increment in force (q in coherent mode), bits 31:0.
   * - 34
     - Q_HI
     - 31:0
     - Phase increment, bits 39:32 sign-extended.
   * - 35
     - REM
     - 11:0
     - Remainder accumulator R.
   * -
     -
     - 27:16
     - Remainder step r in force.

For a word made at k = 0 in coherent mode, BUSY reads 1 at k = 0 to 23 and READY at k = 24 to 48,
the apply that loads q and r. Both bits read 0 outside coherent mode. A reference switch or a
channel reset of the reference abandons the division in flight, so both read 0 from the switch
clock until the switch's own division starts (rows T12 to T16 of the Turnaround section).
