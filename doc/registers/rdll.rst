Ranging DLL registers
=====================

The ranging DLL block sits at block 8 of the register map. Configuration words 0 to 25 belong to
commit group 7 and are written to the shadow copy, then committed. The DLL takes a commit at the
end of a dump, or on the next clock when the unit is disabled or the new CTRL word clears EN.
Words 26 to 31 are reserved. Status words are read live.

Every configuration word resets to zero, which leaves the DLL disabled and quiet. The component
words (8 to 25) should only be changed while the DLL is disabled or in clock tracking, because the
generator uses them from the clock of the commit.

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
     - EN. Enables the DLL. Clearing it stops the NCO at phase zero and returns the sequencer to
       clock tracking.
   * -
     -
     - 1
     - QUARTER. Early-late spacing of 1/4 chip when set, 1/2 chip when clear.
   * -
     -
     - 2
     - AID_EN. Adds the carrier aid (cpll_freq times AID) to the code frequency word.
   * -
     -
     - 6:4
     - RCLK. Index of the range-clock component, 0 to 5. A CTRL write with RCLK 6 or 7 is
       refused with PSLVERR and the word keeps its old value.
   * -
     -
     - 11:8
     - D. Dump length of 2^D samples at 8 Msps, clamped to 3 to 10 (updates from 1 MHz down to
       7.8 kHz).
   * -
     -
     - 15:12
     - AMP_SHIFT. The prompt amplitude filter moves by 2^-AMP_SHIFT of the difference per dump.
   * -
     -
     - 23:16
     - LOCK_CNT. Updates in a row with a strong prompt before clock tracking hands over to code
       acquisition (0 and 1 both mean one).
   * -
     -
     - 31:24
     - LOSS_CNT. Updates in a row with a weak prompt before the DLL returns to clock tracking.
   * - 1
     - FREQ_LO
     - 31:0
     - Nominal code frequency word, bits 31:0.
   * - 2
     - FREQ_HI
     - 7:0
     - Nominal code frequency word, bits 39:32 (unsigned, 2^40 per 64 Mchip/s, so 17179.87 per
       chip/s; 2 Mchip/s is 2^35).
   * - 3
     - K1
     - 15:0, 21:16
     - Proportional gain: mantissa (unsigned) and shift. See the numerics section.
   * - 4
     - K2
     - 15:0, 21:16
     - Integral gain: mantissa (unsigned) and shift.
   * - 5
     - AID
     - 23:0
     - Carrier aid ratio, signed, LSB 2^-32 (chip rate over carrier frequency).
   * - 6
     - AMP_FLOOR
     - 19:0
     - Floor of the prompt amplitude used for the reciprocal, in dump LSB. Values below 64 act
       as 64.
   * - 7
     - LOCK_THR
     - 19:0
     - Prompt amplitude threshold for the strong-prompt test, in dump LSB.
   * - 8 to 13
     - COMP0 to COMP5
     - 6:0, 15:8
     - Component length (2 to 64 chips, 0 or 1 leaves the component out, values above 64 act as
       64) and signed combining weight.
   * - 14 to 25
     - SEQ0_LO to SEQ5_HI
     - 31:0
     - Component sequences, two words each, chip 0 in bit 0 of the LO word. A set bit is a +1
       chip.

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
     - 1:0, 2, 3
     - Sequencer state (0 clock tracking, 1 code acquisition, 2 code tracking), code lock, and a
       phase load waiting for its chip boundary.
   * -
     -
     - 15:8, 23:16
     - Current run of strong and of weak updates.
   * - 33, 34
     - FREQ_LO, FREQ_HI
     - 31:0, 7:0
     - Code frequency word now in use.
   * - 35, 36
     - INT_LO, INT_HI
     - 31:0, 31:0
     - Loop integrator, frequency word with 24 fraction bits, signed 64 bits.
   * - 37
     - AMPLITUDE
     - 31:0
     - Prompt amplitude estimate, signed, dump LSB.
   * - 38
     - ERROR
     - 31:0
     - Last normalized discriminator value, signed, 2^-16 per unit.
   * - 39
     - RECIP
     - 23:0
     - Reciprocal of the clamped amplitude, 2^29 / amplitude.
   * - 40
     - PHASE_A
     - 5:0, 13:8, 21:16, 29:24
     - Generator phases of components 0 to 3.
   * - 41
     - PHASE_B
     - 5:0, 13:8
     - Generator phases of components 4 and 5.
   * - 42, 43
     - COUNT_LO, COUNT_HI
     - 31:0, 15:0
     - Chip count since EN was set, 48 bits.

Operation
---------

After EN is set the replica is the range clock alone. When the prompt amplitude has been at or
above LOCK_THR for LOCK_CNT updates the DLL enters code acquisition and rbx_racq starts folding. A
good acquisition window makes racq load the component phases, the generator takes them at the next
chip boundary, and the replica becomes the full composite. That boundary raises evt_lock and code
lock. LOSS_CNT weak updates, a loss of carrier lock, or a racq window that does not confirm every
generator phase end code tracking. The DLL then returns to clock tracking and raises evt_loss if
it had code lock. The DLL only leaves code acquisition through racq, so rbx_racq must be enabled
for code lock.

evt_sat is raised when the loop integrator, the proportional term or the code frequency word hits
its limit, or when a per-chip Q integral saturates.
