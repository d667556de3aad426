Carrier PLL registers
=====================

The carrier PLL block sits at block 4 of the register map. Configuration words 0 to 23 belong to
commit group 3 and are written to the shadow copy, then committed. The loop takes a commit at the
end of a dump, or on the next clock when the unit is disabled or the new CTRL word clears EN.
Words 21 to 23 are reserved. Status words are read live, and every status word reads zero
while the core is in reset except the dump length field of STATE.

Every configuration word resets to zero except LOCK (0x8000000E), LOCK_COUNT (0x00000408),
FLOOR (0x00000400) and HANDOVER (0x00000010). The loop is therefore disabled and quiet after reset,
and the lock detector and the hand-over are ready for use with the settings that the numerics
section analyses (w = 14, c = 0.5, eight windows to lock, four to lose it, a floor of 1024 and a
settling wait of 16 time constants).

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
     - EN. Enables the loop. Clearing it returns the sequencer to idle.
   * -
     -
     - 1
     - PRESET_EN. On every search the frequency integrator is preset from PRESET and
       acquisition is not started.
   * -
     -
     - 2
     - FL_EN. Enables the sideband false-lock detector.
   * -
     -
     - 3
     - FL_STEP. On false lock, step the frequency integrator by the detecting offset toward the
       stronger side.
   * - 1
     - PRESET_LO
     - 31:0
     - Preset frequency word, bits 31:0.
   * - 2
     - PRESET_HI
     - 7:0
     - Preset frequency word, bits 39:32 (signed, 2^40 per 64 MHz, so 17179.87 per Hz).
   * - 3
     - LOOP
     - 3:0
     - WIDE_D. Dump length exponent d of the pull-in set (2^d samples at 8 Msps).
   * -
     -
     - 7:4
     - TRACK_D. Dump length exponent of the tracking set.
   * -
     -
     - 11:8
     - AMP_SHIFT. Amplitude filter shift a (0 to 15), so the filter is A += (I - A) / 2^a once
       per dump.
   * - 4, 5, 6
     - WIDE_K1, WIDE_K2, WIDE_K3
     - 15:0, 21:16
     - Pull-in set coefficients, mantissa m in 15:0 and shift s in 21:16, so K = m 2^-s.
   * - 7, 8, 9
     - TRACK_K1, TRACK_K2, TRACK_K3
     - 15:0, 21:16
     - Tracking set coefficients, same layout. A COMMIT of the group is refused unless
       K1_track / 4 <= K1_wide <= 4^8 K1_track (see Operation).
   * - 10
     - AMP_FLOOR
     - 23:0
     - Smallest amplitude used for the reciprocal, in dump units (wipe-off LSB with 8 fraction
       bits).
   * - 11
     - LOCK
     - 4:0
     - LOCK_WIN. Lock window exponent w, 2^w samples at 8 Msps (values outside 14 to 20 are
       clamped).
   * -
     -
     - 31:16
     - LOCK_FRAC. Threshold c as a fraction of 2^16. A window passes when
       I^2 - Q^2 > c (I^2 + Q^2) / 2^16.
   * - 12
     - LOCK_COUNT
     - 7:0
     - LOCK_CNT. Consecutive passing windows that declare lock (zero acts as one).
   * -
     -
     - 15:8
     - LOSS_CNT. Consecutive failing windows that declare loss of lock (zero acts as one).
   * - 13
     - TIMEOUT
     - 15:0
     - Pull-in timeout in units of 2^16 clocks (1.024 ms). Zero disables the timeout.
   * - 14
     - FL_CTRL
     - 3:0
     - FL_SEG. Coherent segment exponent s, 2^s samples at 1 Msps (clamped to 10).
   * -
     -
     - 11:8
     - FL_NSEG. Segments summed in power per decision, 2^n (clamped to 8).
   * -
     -
     - 31:16
     - FL_RATIO. Side ratio r in units of 2^-8. False lock is flagged when one side's power
       exceeds r / 256 times the other side's power.
   * - 15 to 18
     - FL_OFFSET0 to FL_OFFSET3
     - 23:0
     - Offset frequencies, unsigned, 2^24 per 1 MHz. Zero turns that offset off.
   * - 19
     - FLOOR
     - 15:0
     - Lock floor F. A window passes only when I^2 2^(w+8) > F P, where I is the window mean and
       P is the mean of I^2 + Q^2 over the window's samples, both in wipe-off LSB. Zero turns the
       floor off. Reset value 1024.
   * - 20
     - HANDOVER
     - 7:0
     - SETTLE. Settling wait before each hand-over step, in loop time constants of the set in use,
       from 16 to 255. A write with SETTLE below 16 is refused with PSLVERR and the word keeps its
       old value. Reset value 16.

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
     - 2:0
     - Sequencer state: 0 idle, 1 search, 2 waiting for acquisition, 3 pull-in, 4 lock.
   * -
     -
     - 4
     - Carrier lock.
   * -
     -
     - 5
     - Tracking set in use.
   * -
     -
     - 6
     - False lock seen since the last search.
   * -
     -
     - 11:8
     - Dump length exponent in use, after clamping to 3 to 13 (so STATE reads 0x300 in reset).
   * -
     -
     - 12
     - Side of the last false lock (1 when the lower side of the reported offset was stronger).
   * -
     -
     - 17:16
     - Offset index of the last false lock.
   * -
     -
     - 22:20
     - Hand-over steps taken since lock (zero on the pull-in set).
   * - 1, 2
     - FREQ_LO, FREQ_HI
     - 31:0, 7:0
     - Frequency integrator (Doppler), signed 40-bit word, integer part.
   * - 3, 4
     - RATE_LO, RATE_HI
     - 31:0, 31:0
     - Rate average (Doppler rate), the rate integrator averaged over 2^16 samples (8.2 ms), signed
       40 bits in frequency-word units per dump with 16 fraction bits, sign-extended into RATE_HI.
       Divide by the dump period in use to get the rate per second.
   * - 5
     - PHASE_ERR
     - 31:0
     - Last phase detector output, signed 24 bits sign-extended, LSB 2^-16 rad.
   * - 6
     - AMPLITUDE
     - 31:0
     - Amplitude estimate A before the floor clamp, signed 24 bits sign-extended, dump units.
   * - 7
     - LOCK_IQ
     - 15:0, 31:16
     - I and Q of the last lock window, signed wipe-off LSB.
   * - 8
     - LOCK_RUN
     - 7:0, 15:8
     - Current run of passing windows and of failing windows. A loss of lock starts the new
       search with both runs at zero.
   * - 9 to 12
     - FL_POWER0 to FL_POWER3
     - 15:0, 31:16
     - Upper side (15:0) and lower side (31:16) power of each offset at the last decision. The two
       halves are scaled together to 16 bits, so only their ratio is meaningful.
   * - 13
     - EVENTS
     - 7:0, 15:8, 23:16, 31:24
     - Wrapping counts of lock, loss, timeout and false-lock events.
   * - 14
     - RECIP
     - 24:0, 29:25
     - Reciprocal R of the clamped amplitude and its normalization n (see the numerics section).
   * - 15
     - LOCK_POWER
     - 23:0
     - Mean total power P of the last lock window in units of 2^8 LSB^2 (each square truncated).

Operation
---------

When EN is set the sequencer leaves idle and searches. With PRESET_EN the frequency integrator is
loaded from PRESET and the loop pulls in at once. Otherwise the unit pulses acq_start and waits
for an acquisition result. A result without a peak leaves it waiting, because the acquisition
unit retries by itself, and a found peak presets the integrator from its frequency word.

Pull-in uses the wide set (WIDE_D and WIDE_K*). A lock window passes when it clears both the
coherence test and the floor. When LOCK_CNT windows in a row pass, the sequencer enters lock
(state 4), STATE.LOCK and cpll_lock rise and evt_lock is raised. This is the lock flag that
software and the other units see, and it stays up through the hand-over. If TIMEOUT expires first,
evt_timeout is raised and the search starts again.

In lock the loop narrows step by step through levels of the tracking set widened by 4^k, from
the widest level that is still narrower than the pull-in set (K1_track 4^k < K1_wide) down to the
tracking set itself, so no step changes the bandwidth by more than four. Each step is taken at a
dump boundary once the set in use has run for SETTLE of its loop time constants, and the step onto
the tracking set raises STATE.TRACK_SET. The dump length doubles at each step from WIDE_D up to
TRACK_D. The numerics section gives the coefficient words of each level. For example, a 1 kHz
pull-in set at d = 3 and a 300 Hz tracking set at d = 6 take one step, 16 time constants of 1 kHz
(12.6 ms) after lock. A 10 Hz tracking set at d = 10 is reached through 640 Hz at d = 4, 160 Hz at
d = 5 and 40 Hz at d = 6, 424 ms after lock. The tracking set is always reached in state 4 (lock),
and a loss of lock, a false-lock step or a new search returns the loop to the pull-in set at the
next dump boundary.

In lock, LOSS_CNT failing windows in a row raise evt_loss and restart the search. With FL_EN the
false-lock detector runs in lock. A flag raises evt_false_lock, and with FL_STEP the loop is
stepped by the detecting offset toward its stronger side and pulls in again on the wide set. When
more than one offset flags in the same decision, the offset with the largest ratio of stronger to
weaker side power is taken (the lower index on a tie), and STATE reports that offset and its
stronger side. Without FL_STEP the loop stays in lock and evt_false_lock is raised once for each
detection. It is raised again only after a decision has found no false lock, or after lock has
ended and been found again, so a false lock that lasts many decisions is one event.

The Doppler and rate readouts (FREQ, RATE) settle after the tracking set is reached. For a
hand-over half a bin (244 Hz) off under a 10 kHz/s ramp, with the 1 kHz pull-in set at d = 3, the
300 Hz tracking set at d = 6 and the reset SETTLE, the readouts hold these bounds from 100 ms after
the lock flag:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - loop SNR at 300 Hz
     - Doppler readout error
     - rate readout error
   * - 20 dB
     - 11.3 Hz in 99% and 14.3 Hz in 99.9% of readouts (4.3 Hz RMS)
     - 840 Hz/s in 99% and 1.08 kHz/s in 99.9% of readouts (320 Hz/s RMS)
   * - noiseless (above 60 dB)
     - 0.2 Hz
     - 25 Hz/s

The figures come from the dump-rate model of the hand-over in the numerics section. The same
bounds hold with modulation that leaves no line below about 1 kHz in the phase error, such as the
1.5 rad idle telecommand pattern at 32 kbit/s on 64 kHz, because the rate readout is averaged.

Every frequency change (loop update, preset, false-lock step, and the return to zero when EN is
cleared) reaches the NCO as cpll_freq_new and then cpll_apply 48 clocks later. The turnaround NCO
can hold that apply while it computes its increments after a coherent or M/N commit, by at most
32 clocks (24 in practice). New words are at least 64 clocks apart.

Any saturation of the phase error, the frequency integrator, the rate integrator or the NCO word
raises evt_sat. The phase error saturates at 128 rad, which a carrier can reach only while the
amplitude estimate is far below it, for example on the first updates after a preset with
AMP_FLOOR well below the carrier.

Hand-over limits
----------------

The factor of four holds only while K1_track / 4 <= K1_wide <= 4^8 K1_track, that is for a pull-in
bandwidth from a quarter of the tracking bandwidth up to 65536 times it, because the levels end at
k = 7. A wider pull-in set would make the first step K1_wide / (K1_track 4^7), and a tracking set
more than four times wider than the pull-in set would take one step of their whole ratio. The
register file therefore keeps the two sets in this range, and it keeps SETTLE at 16 or more,
because a step taken while the set in use still rings hands its rate error to the narrower set.
With SETTLE at 4 the loop kept a phase error near 0.8 rad on its tracking set and lost lock in
the transparent tests.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - limit
     - accepted
     - refused with PSLVERR
   * - SETTLE, checked on the write of HANDOVER
     - 16 to 255 (16 is the reset value)
     - 0 to 15, and the word keeps its old value
   * - K1 pair, checked on a COMMIT write that sets the group's bit
     - K1_track / 4 <= K1_wide <= 4^8 K1_track, both limits included, and both K1 zero
     - any other pair, and nothing becomes pending

K1 is compared exactly as m 2^-s of WIDE_K1 and TRACK_K1, with bits 31:22 ignored. The K1 words
themselves are accepted whatever they hold and read back as written, so they can be written in any
order and may pass through an illegal pair on the way to a legal one. Only the COMMIT is refused,
which then makes no group pending, not even another group that the same write asks for. The
committed copy and the loop keep their old sets, the shadow keeps the new words, and software
can correct either word and commit again. While the group is pending its shadow cannot change,
so a repeated COMMIT of a pending group is never refused for its K1 pair. The reset state, with
both K1 zero, is within the range. A single zero K1 is not.

At the upper limit (for example WIDE_K1 0x00008000 and TRACK_K1 0x00108000, a ratio of exactly
65536) the first step goes from the pull-in set to level 7 by exactly four. At the lower limit
(WIDE_K1 0x00028000 and TRACK_K1 0x00008000, a tracking set exactly four times the pull-in set)
no level is used and the single step widens the loop by exactly four. Because K1 is proportional
to the loop bandwidth for the coefficient shape of the numerics section, a 1 kHz pull-in set can
hand over to any tracking set from 15.3 mHz to 4 kHz.
