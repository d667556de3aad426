Design review
=============

The architecture was reviewed against the requirements before design work began, and again later by a second reading of the
plan. Each row gives the failing case that was found, its severity, the fix taken into the design (or why there is none), and
the test or run that covers it. Test names refer to ``dv/tests/tests.list``. A row whose unit is not built yet names the test
that is planned for it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - In the command-receiver build the uplink NCO took new words only on the turnaround unit's strobe, which that build does
       not have. An acquisition hand-over at +50 kHz left the NCO at zero, and lock timed out for ever.
     - high
     - The carrier loop raises its own apply strobe 48 clocks after each new word in every build. The turnaround unit
       computes within that latency and loads on the same strobe.
     - ``cpll_nco_apply`` and ``cpll_acq_handover`` (the carrier loop raises its own apply strobe); the command-receiver top-level test waits for the telecommand demodulator
   * - 2
     - A lock detector on 1 us dumps with ranging at 0.7 rad and a TC subcarrier at 1.0 rad averages to 0.038, and with TC
       alone at 1.3 rad to -0.10, so a locked carrier was torn down.
     - high
     - The lock detector integrates I and Q coherently over at least 2^14 samples, independent of the dump length, before
       squaring.
     - ``lock_mod_d3``, ``lock_low_snr``, ``cpll_pm_lock``
   * - 3
     - Code acquisition folded the prompt, which carries the range-clock sign, so odd-length components cancelled and
       acquisition repeated for ever.
     - high
     - The DLL passes the Q integral of each chip without the replica sign, and that is folded.
     - ``racq`` and ``rng_code_acq`` (six components of lengths 2, 7, 11, 15, 19 and 23)
   * - 4
     - At 2 Mchip/s and 1/4-chip spacing a linearly weighted replica edge moved the tracking point by about 3.8 ns with the
       arrival phase, so the turnaround delay moved with Doppler.
     - high
     - Replica edges come from a table of a band-limited step indexed by the NCO phase distance from the edge.
     - ``rdll_track`` (bias at most 0.18 ns at the unit), ``rng_phase_sweep`` (eight arrival phases in one sample, every
       mean delay within 2 ns), ``rng_delay_*``
   * - 5
     - Ending the core reset by committing every group took half-written shadows, and a telecommand commit could wait for a
       symbol boundary that never comes.
     - high
     - The register file keeps a committed copy of each group, and the units reload it on one clock when either reset ends.
       An idle unit takes a commit on the next clock. Either reset cancels a pending commit.
     - ``reset_core``, ``regs_rst_core``, ``regs_commit``, ``review_commit_disable``
   * - 6
     - The APB reset alone cleared the registers but not the units' active copies, so the downlink kept modulating while
       software read a disabled unit.
     - medium
     - The units reload the reset configuration, in which every unit is disabled, when the APB reset ends.
     - ``reset_apb``, ``regs_rst_apb``
   * - 7
     - Changing the dump length from d = 6 to d = 3 cut the detector gain to 1/8 until the amplitude estimate settled, and the
       loop slipped cycles.
     - medium
     - Every dump is scaled by 2^-d before the detector, the amplitude filter and the lock detector.
     - ``bw_commit_ramp``, ``cpll_dump_change``, ``cpll_pll_commit``
   * - 8
     - At 4 bit/s on a 64 kHz subcarrier with full Doppler the subcarrier is 1.8 Hz off, outside the pull-in of a Costas loop
       updated once per symbol.
     - medium
     - The subcarrier NCO is aided by the scaled carrier frequency, and the Costas detector integrates over one symbol or
       1 ms, whichever is shorter.
     - not built yet (telecommand). Planned: a test at 4 bit/s on a 64 kHz subcarrier with full Doppler, bit
       lock and no bit error.
   * - 9
     - Loss of bit lock with queued soft bits under backpressure forced TVALID to fall without a handshake.
     - medium
     - Bits are gated at the FIFO's write side, and queued bits drain with TVALID held until accepted.
     - not built yet (telecommand). Planned: loss of bit lock with the FIFO part full under backpressure, with the
       AXI4-Stream assertions on.
   * - 10
     - The range clock's two correlations are exact negatives, so a runner-up ratio test always failed.
     - medium
     - The range clock takes its phase from the sign of its correlation and is checked against a noise threshold.
     - ``racq`` and ``rng_noise`` (noise alone reports failure)
   * - 11
     - The statistical targets need over 10^9 clocks at the top level, far beyond the test budget.
     - medium
     - They are measured on unit benches at 8 Msps with stated length and confidence, repeated shorter at the top level, with
       full-length runs in a separate make target.
     - ``cpll_pll_*`` at short length in ``make test``, ``make bench-cpll`` at full length, ``phase_err_short``
   * - 12
     - Code lock from the prompt level cannot tell the full code from the range clock alone. With weights 4, 1, 1, 1, 1, 1 the
       prompt on the range clock is already 94% of full value, so code lock rose before any component phase was known, and a
       component at a wrong phase still read as locked.
     - high
     - Code lock is asserted only in code tracking. Code acquisition keeps folding during tracking and checks every component
       phase in each window, and any difference drops code lock.
     - ``racq`` (weights 4, 1, 1, 1, 1, 1, and one component moved by four chips drops code lock)
   * - 13
     - An idle telecommand pattern at 32 kbit/s on a 64 kHz subcarrier puts its lines at 48 and 80 kHz, none at 64 kHz. A
       false-lock detector looking only at the subcarrier offset missed a lock on the 80 kHz line.
     - high
     - Four programmable offsets (the subcarrier, the subcarrier plus and minus half the bit rate, the range clock). When
       several flag, the one with the largest side-power ratio wins, and the loop steps by that offset.
     - ``review_false_lock_idle``, ``cpll_false_lock``. The top-level test still fails and is listed in the known issues.
   * - 14
     - A reset asserted on one pin close to a clock edge cleared a unit's commit acknowledge asynchronously while the register
       file, still running, used it to copy shadow to committed, so the committed copy could mix old and new words.
     - high
     - A reset on one pin alone reaches its domain through a register on a clock edge. Both pins low reset everything at once.
     - ``reset_commit_race``, ``review_reset_assert``, ``regs_rst_core``, ``regs_rst_apb``, ``regs_rst_both``
   * - 15
     - With a 10 Hz tracking bandwidth committed, a fade restarted acquisition, and the loop could not pull in from a bin
       centre up to 244 Hz away.
     - medium
     - A separate wide pull-in coefficient and dump-length set, used on every restart. The loop changes to the tracking set at
       a dump boundary after lock.
     - ``review_narrow_reacq``. The test still fails and is listed in the known issues.
   * - 16
     - A commit to an enabled unit whose boundary never comes (a zero rate word, or a source unit that is disabled) stayed
       pending for ever, and the group could not even be disabled.
     - medium
     - A commit that clears the enable is taken in the next clock. A unit counts as idle while a rate word that drives its
       boundary is zero or its source unit is disabled. Code acquisition returns to idle when the DLL is disabled.
     - ``review_commit_disable``, ``regs_commit``. The telecommand case waits for the telecommand demodulator.
