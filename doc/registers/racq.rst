Ranging code acquisition registers
==================================

The code acquisition block sits at block 7 of the register map. Configuration words 0 to 3 belong
to commit group 6 and are written to the shadow copy, then committed. The unit takes a commit at
the end of each window, and on the next clock while it is idle, disabled, or when the new CTRL word
clears EN. Words 4 to 31 are reserved. The component lengths, weights and sequences are the DLL's
(see the ranging DLL registers), so both units always work on the same code.

Every configuration word resets to zero, which leaves the unit disabled and quiet.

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
     - EN. Enables folding whenever the DLL is in code acquisition or code tracking.
   * -
     -
     - 7:4
     - SHIFT. Each per-chip Q integral is scaled by 2^-SHIFT before it is folded.
   * -
     -
     - 11:8
     - LOSS_WIN. Failed windows in a row in code tracking that end code lock. 0 selects 3.
   * - 1
     - WINDOW
     - 23:0
     - Window length in chips. Values below 64 act as 64.
   * - 2
     - RATIO
     - 15:0
     - Runner-up ratio, unsigned with 8 fraction bits (512 is 2.0), applied to the correlations
       less their mean over all phases of the component.
   * - 3
     - CLK_THR
     - 28:0
     - Threshold for the best range-clock correlation, in the units of the correlation.

Status words
------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 16 60

   * - word
     - name
     - bits
     - meaning
   * - 32
     - STATE
     - 2:0
     - Sequencer state (0 idle, 1 waiting for the first chip after a load, 2 folding,
       3 correlating, 4 reporting).
   * -
     -
     - 4, 5
     - Result of the last window, and a sticky flag for a saturated fold bin.
   * -
     -
     - 13:8
     - Components that passed their test in the last window.
   * -
     -
     - 19:16
     - Current run of failed windows, up to 15.
   * - 33
     - OFFSET_A
     - 5:0, 13:8, 21:16, 29:24
     - Best phase offsets of components 0 to 3 in the last window.
   * - 34
     - OFFSET_B
     - 5:0, 13:8
     - Best phase offsets of components 4 and 5.
   * - 35
     - COUNTS
     - 15:0, 31:16
     - Wrapping counts of windows and of failed windows.
   * - 36
     - CLOCK_CORR
     - 31:0
     - Best range-clock correlation of the last window, signed.
   * - 37
     - CHIPS
     - 23:0
     - Chips folded so far in the current window.

Operation
---------

The unit folds one window, correlates every component and reports with racq_done and racq_ok. In
code acquisition a good window is followed by racq_load with the phases for the next chip
boundary, and evt_done is raised. A failed window raises evt_fail and a new window starts at once.
A change of the DLL's component lengths ends the window without a result, and the next window
starts with the first chip that begins after the change.
In code tracking a window passes only when every component passed and every best offset is zero.
Every failed window raises evt_fail. Code lock ends when LOSS_WIN windows in a row have failed
(three at the default), because racq_ok is then low with racq_done. For example, at 2 Mchip/s
with WINDOW 2048 and the default, a component phase that really moved ends code lock about 3 ms
later, and one noisy window alone never does.
