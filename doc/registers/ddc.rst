Downconverter registers
=======================

The DDC block sits at block 1 of the register map, in commit group 0. Every sample is a commit
boundary, so a commit is taken on the clock after it is requested. Every configuration word resets
to zero, which leaves the unit disabled: ddc_i, ddc_q, acq_i, acq_q and ddc_fullscale are held at
zero while ddc_valid and acq_valid keep running. Status words are read live, status word n at
block word 32 + n.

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
     - EN. Enables both chains.
   * -
     -
     - 1
     - DC_EN. Enables the DC removal. When it is clear the estimate is held at zero.
   * - 1
     - DC
     - 3:0
     - DC_SHIFT. Time constant of the DC estimate, 2^DC_SHIFT ADC samples. The output subtracts
       the estimate of the previous sample, so zero gives the first difference of the input. 8 to
       14 is the useful range.

Other bits and words are reserved.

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
     - DC
     - 31:0
     - DC estimate in ADC LSB with 16 fraction bits, signed.
   * - 1
     - SAT_MAIN
     - 31:0
     - Clocks with a saturation in the main chain, saturating at 2^32 - 1.
   * - 2
     - SAT_ACQ
     - 31:0
     - Clocks with a saturation in the acquisition branch, saturating at 2^32 - 1.
   * - 3
     - FULLSCALE
     - 31:0
     - ADC samples at 8191 or -8192 while enabled, saturating at 2^32 - 1.

The counts are cleared only by the core reset. The flag DDC_SAT is raised on any saturation in
either chain.
