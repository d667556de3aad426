Chip regeneration registers
===========================

The chip regeneration block sits at block 9 of the register map. Configuration word 0 belongs to
commit group 8 and is written to the shadow copy, then committed. The unit takes a commit at a chip
end, or on the next clock when it is disabled or the new CTRL word clears EN. Words 1 to 31 are
reserved. Every configuration word resets to zero, which leaves the output at zero.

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
     - EN. Enables regeneration and the chip counter. Clearing it mutes rng_data and clears the
       counter.
   * - 32
     - STATE
     - 0, 1, 5:4
     - EN as used, the ranging modulation gate (rng_enable), and the BUILD parameter.
   * - 33, 34
     - COUNT_LO, COUNT_HI
     - 31:0, 15:0
     - Regenerated chip count since EN was set, 48 bits.
