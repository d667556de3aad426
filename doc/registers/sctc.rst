Suppressed-carrier demodulator registers
========================================

This group is specified ahead of its RTL and is not built, so its addresses (block 0xD, and
0x1D00 for channel 1) are reserved today and answer as section Register access gives for reserved
addresses.

The suppressed-carrier demodulator block sits at block 0xD of the register map (0xD00, and 0x1D00
for channel 1 with ``CHANNELS = 2``), in every build. Configuration words 0 to 14 belong to commit
group 12 and are written to the shadow copy, then committed. Words 15 to 31 are reserved. The
demodulator takes a commit at a symbol boundary of its symbol NCO. It takes it on the next clock
instead while EN is clear in the active or the new CTRL word. A COMMIT write with bit 12 set is
checked against the shadow's symbol word and modulation as described below. Status words are read
live.

Every configuration word resets to zero except SYM_FREQ (0x04000000, 1 Msym/s) and SEARCH
(0x027B000F, 16 blocks at a threshold of 2.480). The reset configuration is therefore a disabled
demodulator set for BPSK at 1 Msym/s with roll-off 0.35, which is a legal pair, so that software
that commits every group once after reset is never refused. The SEARCH value is the threshold of
that mode (BPSK on the 1 MHz prefilter). A commit that sets EN from 0 starts with empty loops and
clears the counters of status words 39 to 41 and 44. The loop and lock settings have no
analysed defaults yet, so software writes words 4 to 13 before it enables the demodulator.

Configuration words
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 64

   * - word
     - name
     - bits
     - meaning
   * - 0
     - CTRL
     - 0
     - EN. Selects the suppressed-carrier mode for the channel and enables the demodulator.
       While it is set the carrier PLL is held and the telecommand outputs take their bits from
       this unit.
   * -
     -
     - 1
     - MOD. 0 BPSK, 1 Gray-coded QPSK.
   * -
     -
     - 2
     - ROLLOFF. SRRC roll-off of the matched filter, 0 for 0.35 and 1 for 0.5.
   * -
     -
     - 3
     - PRESET_EN. Each search is skipped and the frequency integrator is loaded from PRESET.
   * -
     -
     - 15:8
     - LOCK_CNT. Passing lock windows in a row that declare symbol lock (0 and 1 both mean one).
   * -
     -
     - 23:16
     - LOSS_CNT. Failing lock windows in a row that drop symbol lock (0 and 1 both mean one).
   * -
     -
     - 27:24
     - AMP_SHIFT. The amplitude filter moves by 2^-AMP_SHIFT of the difference per symbol.
   * - 1
     - SYM_FREQ
     - 31:0
     - Nominal symbol rate, unsigned, 2^32 per 64 MHz, so 67.108864 per sym/s (1 Msym/s is
       0x04000000). Legal from 1,073,742 (16 ksym/s) for BPSK and from 12,079,596
       (180 ksym/s) for QPSK, up to 67,108,864 (1 Msym/s) for both. Reset value 0x04000000.
   * - 2
     - PRESET_LO
     - 31:0
     - Preset carrier frequency word, bits 31:0.
   * - 3
     - PRESET_HI
     - 7:0
     - Preset carrier frequency word, bits 39:32 (signed, 2^40 per 64 MHz, so 17179.87 per Hz).
   * - 4, 5, 6
     - COSTAS_K1, COSTAS_K2, COSTAS_K3
     - 15:0, 21:16
     - Costas loop gains: mantissa m (unsigned) and shift s, for a gain of m 2^(16 - s). K1 is in
       carrier-word LSB per radian of phase error, K2 adds to the frequency integrator in
       carrier-word LSB per radian per update, and K3 adds to the rate integrator in the same
       units per update.
   * - 7
     - FLL_K
     - 15:0, 21:16
     - FLL gain in the same form, in carrier-word LSB per radian per symbol of frequency error,
       added to the frequency integrator once per symbol during FLL pull-in.
   * - 8, 9
     - TIMING_K1, TIMING_K2
     - 15:0, 21:16
     - Timing loop proportional and integral gains in the same form, in symbol-word LSB per
       symbol of timing error per update.
   * - 10
     - LOCK
     - 15:0
     - THR. Coherence threshold, unsigned, LSB 2^-16 (0x8000 is 0.5).
   * -
     -
     - 19:16
     - LOCK_WIN. A lock window is 2^LOCK_WIN symbols. Values below 4 act as 4 and values above
       12 act as 12.
   * -
     -
     - 23:20
     - EBN0_WIN. The Eb/N0 estimate is taken over 2^EBN0_WIN bits. Values below 4 act as 4 and
       values above 12 act as 12.
   * - 11
     - LOCK_FLOOR
     - 15:0
     - FLOOR. Amplitude floor of the lock test, unsigned, LSB 2^-8 (see Operation). Zero turns the
       floor off.
   * - 12
     - AMP_FLOOR
     - 23:0
     - Floor of the amplitude estimate used for the reciprocals, LSB 2^-8 of the AGC-output LSB.
       Values below 64 act as 64.
   * - 13
     - PULL_IN
     - 4:0
     - FLL_LEN. FLL pull-in lasts 2^FLL_LEN symbols. Values above 16 act as 16.
   * -
     -
     - 31:16
     - TIMEOUT. Time from the hand-over to symbol lock, in units of 2^16 clocks (1.024 ms), after
       which the search starts again. Zero disables the timeout.
   * - 14
     - SEARCH
     - 3:0
     - BLOCKS. Blocks accumulated per suppressed-carrier search, minus one (15 is 16 blocks).
   * -
     -
     - 31:16
     - THRESH. Detection threshold T of the suppressed-carrier search, unsigned with 8 fraction
       bits, in the form of the acquisition unit's THRESH. Reset value 0x027B (2.480).

Other bits are reserved and read back as written.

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
     - Sequencer state: 0 idle, 1 search, 2 FLL pull-in, 3 lock, 4 track.
   * -
     -
     - 3, 4, 5
     - EN as used, SYM_LOCK (symbol lock, which is ``tc_lock`` in this mode) and PASS (the last
       lock window passed the coherence test and the floor).
   * -
     -
     - 6, 7
     - MOD and ROLLOFF as used.
   * -
     -
     - 10:8
     - HB. Halfband count k derived from the active SYM_FREQ (0 to 6).
   * -
     -
     - 13:12
     - STEP. Search prefilter derived from the active SYM_FREQ: 0 for plus or minus 250 kHz, 1
       for 500 kHz and 2 for 1 MHz.
   * -
     -
     - 23:16, 31:24
     - Passing windows in a row while symbol lock is low, and failing windows in a row while it
       is high. Each reads 0 otherwise.
   * - 33, 34
     - FREQ_LO, FREQ_HI
     - 31:0, 7:0
     - Carrier frequency integrator (Doppler of the suppressed carrier), signed 40-bit word,
       integer part.
   * - 35, 36
     - RATE_LO, RATE_HI
     - 31:0, 31:0
     - Rate integrator, signed 40 bits in carrier-word units per symbol with 16 fraction bits,
       sign-extended into RATE_HI. Multiply by the symbol rate and divide by 2^16 and by
       17179.87 to get Hz/s.
   * - 37
     - SYM_FREQ
     - 31:0
     - Symbol word now in use, nominal plus timing loop, integer part.
   * - 38
     - EBN0
     - 15:0, 31
     - Eb/N0 estimate of the last complete window, signed, LSB 2^-8 dB, and VALID (a window has
       completed since EN was set). A window without measurable noise reads 0x7FFF.
   * - 39
     - SYMBOLS
     - 31:0
     - Symbol boundaries of the symbol NCO since EN was set, wrapping.
   * - 40
     - BITS
     - 31:0
     - Bits of this unit that entered the outputs since EN was set, wrapping.
   * - 41
     - DROPS
     - 15:0
     - Bits of this unit dropped at a full FIFO since EN was set, saturating at 0xFFFF.
   * - 42
     - AMPLITUDE
     - 23:0
     - Rail amplitude estimate A, unsigned, LSB 2^-8 of the AGC-output LSB.
   * - 43
     - LOCK_METRIC
     - 15:0, 31:16
     - Left side (signed) and right side (unsigned, THR excluded) of the last window's coherence
       test. The two halves are scaled together to 16 bits, so only their ratio is meaningful.
   * - 44
     - EVENTS
     - 7:0, 15:8, 23:16, 31:24
     - Symbol-lock gains, losses, timeouts and saturations since EN was set, each saturating at
       255.

Every status word reads zero in core reset and while the channel is held, except STATE, which
reads 0x00002000 there (HB 0 and STEP 2 of the reset symbol word).

Operation
---------

The interface specification, section Suppressed-carrier telecommand, gives the signal path, the
sequencer and the outputs. The rules that belong to the registers follow here.

The symbol word and the modulation are checked as a pair when COMMIT is written with bit 12 set,
not on each shadow write, so software can move between any two legal settings by writing the
words in either order. A COMMIT write whose SCTC shadow holds a word outside its modulation's
range is refused with PSLVERR, and no group of that write becomes pending, not even another group
that the same write asks for. The committed copy and the unit keep their settings and the shadow
keeps the new words. The check applies whatever EN holds. While the group is pending its shadow
cannot change, so a repeated COMMIT of a pending group is never refused for the pair.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - MOD
     - accepted SYM_FREQ
     - refused with PSLVERR at COMMIT
   * - 0 (BPSK)
     - 1,073,742 to 67,108,864
     - 0 to 1,073,741 and above 67,108,864
   * - 1 (QPSK)
     - 12,079,596 to 67,108,864
     - 0 to 12,079,595 and above 67,108,864

For example, to go from the reset setting to BPSK at 16 ksym/s, software writes 0x0010624E to
SYM_FREQ (0xD04) and 0x1000 to COMMIT. To go from there to QPSK at 1 Msym/s it may write CTRL
first (QPSK with the 16 ksym/s word is an illegal pair, but nothing is checked yet) and SYM_FREQ
second, or the other way round, and then commit. A COMMIT with QPSK and 64 ksym/s (0x00418937) is
refused, and after SYM_FREQ is corrected the same COMMIT is taken.

The lock test works on windows of 2^LOCK_WIN symbols with the symbol-instant outputs I and Q. For
BPSK a window passes the coherence test when the sum of I^2 - Q^2 is at least THR times the sum
of I^2 + Q^2. For QPSK it passes when the sum of 4 I^2 Q^2 - (I^2 - Q^2)^2 is at least THR times
the sum of (I^2 + Q^2)^2, the fourth-power form, which is one at the QPSK lock points on the
diagonals. It passes the floor when R A^2 2^37 > FLOOR P SYM_FREQ, with R = 1 for BPSK and 2 for
QPSK, A the rail amplitude estimate and P the mean of i^2 + q^2 of the 8 Msps AGC output over the
window, both in AGC-output units. That is, the symbol power must exceed FLOOR / 256 times the
input power in a bandwidth of the symbol rate. For noise that fills the DDC band (the numerics
section, carrier lock detector) this asks for Es/N0 above about FLOOR / 286 at low symbol rates,
and somewhat more near 1 Msym/s, where the signal is a fair part of P.

The amplitude estimate A follows the rail magnitude, abs(I) for BPSK and (abs(I) + abs(Q)) / 2
for QPSK, by 2^-AMP_SHIFT of the difference per symbol. It is loaded from the first symbol after
each hand-over. The Costas and timing errors are normalized by A, clamped from below at
AMP_FLOOR.

evt_sat is raised when a loop integrator, a proportional term, the FLL term or an NCO word hits
its limit. evt_fifo_ovf is raised for each bit of this unit that is dropped.

The search thresholds come from the numerics section for 16 blocks and from the same model run
(``make sctc-model``) for 8 blocks. Each gives a false detection on noise alone in at most 2.5% of
searches. A single threshold for all modes does not work, because the M-th power of band-limited
noise peaks at zero frequency, and the carrier search's 2.42 would detect noise alone in 82% of
BPSK searches on the narrowest prefilter. QPSK never uses the narrowest prefilter.

.. list-table::
   :header-rows: 1
   :widths: 12 32 28 28

   * - MOD
     - prefilter (symbol rates)
     - THRESH, 16 blocks
     - THRESH, 8 blocks
   * - BPSK
     - 250 kHz (up to 66,667 sym/s)
     - 0x0343 (3.262)
     - 0x0445 (4.270)
   * - BPSK
     - 500 kHz (to 400,000 sym/s)
     - 0x02A8 (2.656)
     - 0x0381 (3.504)
   * - BPSK
     - 1 MHz (above 400,000 sym/s)
     - 0x027B (2.480)
     - 0x034C (3.297)
   * - QPSK
     - 500 kHz (180,000 to 400,000 sym/s)
     - 0x02C5 (2.770)
     - 0x03A8 (3.656)
   * - QPSK
     - 1 MHz (above 400,000 sym/s)
     - 0x027A (2.477)
     - 0x034B (3.293)

We recommend a Costas bandwidth of at most 0.5% of the symbol rate and a timing loop of 0.1%. The
coefficient formulas and the recommended lock settings will be given with the RTL.
