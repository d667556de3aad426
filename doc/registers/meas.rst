Measurement latch registers
===========================

The measurement latch takes a snapshot of the uplink carrier phase, the code phase, Doppler and a
time tag on one clock, either on a PPS rising edge or when software asks for one. Software then
reads the snapshot at its leisure from the status words. The block sits at block 11 of the
register map and is present in every build. Configuration word 0 belongs to commit group 10 and
is written to the shadow copy, then committed. The unit has no boundary of its own, so it takes
every commit in the clock after the pending bit sets. Words 1 to 31 are reserved. CTRL resets to
zero, which leaves the latch disabled.

Configuration word
------------------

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
     - EN. Enables the latch. While it is clear no snapshot is taken and the snapshot counts as
       read.
   * -
     -
     - 1
     - PPS_EN. Takes a snapshot on every PPS rising edge while EN is set.
   * -
     -
     - 2
     - SW_LATCH. A commit of this group whose new CTRL word has EN and SW_LATCH set takes one
       snapshot in the clock of the commit. The bit is not cleared by hardware, so every further
       COMMIT write of bit 10 takes another snapshot. The reload after a reset never takes one.

Status words
------------

Words 32 to 46 and 48 to 54 hold the snapshot. They change only on the edge that ends a latch
clock, and they read zero after a core reset until the first snapshot. Word 47 is read live.
Words 33 to 35 and 41 to 44 are channel 0's carrier fields, and words 48 to 54 are channel 1's,
taken on the same latch clock. With ``CHANNELS = 1`` words 48 to 54 and REF read zero.

.. list-table::
   :header-rows: 1
   :widths: 8 20 12 60

   * - word
     - name
     - bits
     - meaning
   * - 32
     - SEQ
     - 15:0
     - NUM. Sequence number of the snapshot. It is 1 for the first snapshot after a core reset,
       advances by one on every snapshot and wraps from 0xFFFF to 0.
   * -
     -
     - 16
     - PPS. The snapshot was taken on a PPS edge.
   * -
     -
     - 17
     - SW. The snapshot was taken by a commit with SW_LATCH.
   * -
     -
     - 18
     - LOST. The snapshot replaced one whose SEQ word had not been read (the overrun case).
   * -
     -
     - 19
     - REF. The active reference in the latch clock, 0 for channel 0 and 1 for channel 1.
   * - 33
     - CARR_CYCLES
     - 31:0
     - Whole uplink carrier cycles, the 32 bits above the 40-bit NCO phase.
   * - 34, 35
     - CARR_FRAC_LO, CARR_FRAC_HI
     - 31:0, 7:0
     - Uplink NCO phase, 40 bits, in 2^-40 cycle.
   * - 36, 37
     - CODE_PHASE_LO, CODE_PHASE_HI
     - 5:0, 13:8, 21:16, 29:24 and 5:0, 13:8
     - Generator phases of code components 0 to 3 and 4 and 5, laid out as the DLL's PHASE_A and
       PHASE_B words.
   * - 38
     - CHIP_FRAC
     - 31:0
     - Code NCO phase bits 39:8, the fraction of the current chip in 2^-32 chip.
   * - 39, 40
     - CHIPS_LO, CHIPS_HI
     - 31:0, 15:0
     - The DLL's 48-bit chip count.
   * - 41, 42
     - DOPPLER_LO, DOPPLER_HI
     - 31:0, 31:0
     - Uplink NCO frequency word in use in the latch clock, signed 40 bits, sign-extended into
       DOPPLER_HI.
   * - 43, 44
     - RATE_LO, RATE_HI
     - 31:0, 31:0
     - The carrier PLL's RATE_LO and RATE_HI status words as they read in the latch clock.
   * - 45, 46
     - TAG_LO, TAG_HI
     - 31:0, 15:0
     - Time tag, 48 bits.
   * - 47
     - STATE
     - 0, 1, 2, 5:4
     - EN and PPS_EN as used, UNREAD (a snapshot was taken and its SEQ word has not been read
       since), and the BUILD parameter.
   * - 48
     - CH1_CARR_CYCLES
     - 31:0
     - Channel 1's whole carrier cycles, as CARR_CYCLES.
   * - 49, 50
     - CH1_CARR_FRAC_LO, CH1_CARR_FRAC_HI
     - 31:0, 7:0
     - Channel 1's NCO phase, as CARR_FRAC_LO and CARR_FRAC_HI.
   * - 51, 52
     - CH1_DOPPLER_LO, CH1_DOPPLER_HI
     - 31:0, 31:0
     - Channel 1's frequency word in use, as DOPPLER_LO and DOPPLER_HI.
   * - 53, 54
     - CH1_RATE_LO, CH1_RATE_HI
     - 31:0, 31:0
     - Channel 1's carrier PLL RATE_LO and RATE_HI, as RATE_LO and RATE_HI.

The code words (CODE_PHASE_LO to CHIPS_HI) read zero in the transparent build and the command
receiver, which have no code DLL.

Snapshot
--------

All fields of a snapshot are the values of one clock, the latch clock. The time tag counts
clocks. It reads 0 in the reload clock after a core reset and advances by one every clock, so it
wraps after about 50 days. The carrier cycle count and the NCO phase together form a 72-bit
phase P, in 2^-40 cycle, that is zero in the reload clock and grows by the sign-extended frequency
word F in every clock, modulo 2^72. The difference of P between two snapshots is therefore exactly
the sum of F over the clocks from the first latch clock up to the clock before the second. Channel
1's cycle count and NCO phase form its own 72-bit phase in the same way, from its own frequency
word. The code fields are the DLL's generator outputs in the latch clock. The DLL works on the
samples of the active reference, which REF gives.

The fields describe the uplink at ``adc_data`` a fixed time before the latch clock, counted like
the turnaround delay from the clock edge that takes the ADC sample into the block. The code fields
lag by 131.5 clocks (down-converter, AGC and wipe-off, which is the regenerative turnaround of 150
clocks less regeneration and modulator). The carrier fields lag by 118.5 clocks (down-converter
and AGC), because the wipe-off applies the NCO phase of each clock to the sample that arrives in
it. Software adds these lags to the time tag to turn a snapshot into range and carrier phase at the
antenna side of the ADC.

For example, with a constant F of 2^32 (250 kHz), a second snapshot taken 64000000 clocks after
the first shows CARR_CYCLES larger by 250000 and the same CARR_FRAC.

Latch timing
------------

A PPS snapshot is taken 2 clocks after the first clock edge that samples ``pps`` high. If that is
edge n, the latch clock is the clock that begins with edge n + 2, and TAG is the tag of the clock
that begins with edge n, plus 2. ``pps`` must stay high and low for at least 2 clocks each. A
PPS edge while EN or PPS_EN is clear is ignored. A PPS edge in the clock of a commit follows the
CTRL word in force before that commit, so a commit that sets EN together with SW_LATCH gives a
software snapshot alone. The synchronizer starts low after a core reset,
so a ``pps`` that is high when the reset ends counts as an edge that rose in the reload clock.

A software snapshot is taken in the clock after the access phase of the COMMIT write that
requests it, which is the clock in which the unit acknowledges the commit. A read placed right
after the COMMIT write already sees the new snapshot.

The new snapshot reads from the clock after the latch clock. The event MEAS_LATCH is raised in the
same clock, so FLAGS.MEAS_LATCH reads 1 from the clock after that and ``irq`` rises then when it
is enabled.

Reading a snapshot
------------------

A snapshot counts as read once software has read its SEQ word. A latch that replaces a snapshot
that has not been read raises MEAS_OVERRUN together with MEAS_LATCH and sets LOST in the new SEQ
word. Software should read the words it needs and then SEQ. If SEQ shows LOST, or a NUM other
than the one it expects, a latch came during its reads, and the words it read may belong to two
snapshots. Reading SEQ both first and last works as well, in which case the two NUM values must
agree.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests in one clock
     - outcome
   * - PPS edge and software latch
     - One snapshot, with PPS and SW both set. NUM advances by one and MEAS_LATCH is raised once.
   * - latch and a read of SEQ
     - The read returns the old snapshot and marks it read, so the latch is not an overrun. The
       new snapshot is unread.
   * - latch and a read of another snapshot word
     - The read returns the old value.
