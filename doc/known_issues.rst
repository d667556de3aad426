Known issues
============

This list holds every feature not built yet, every test that fails, every target that is missed or not measured, and every
weakness found by tests, probes or reasoning. A failing test named here is also listed in ``dv/tests/known_issues.list``, so
that it does not fail ``make test``, and is reported as KNOWN.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Telecommand demodulator (rbx_tcd)
     - Not written yet. ``tc_tdata``, ``tc_tvalid``, ``tc_bit``, ``tc_clk`` and ``tc_lock`` are held low, ``tc_tready`` is
       ignored and the TCD register block is reserved. The telecommand loss target is not measured, and the rule that a
       commit is taken at once while the symbol-rate word is zero is in the specification only.
   * - Measurement latch (rbx_meas)
     - Not written yet. ``pps`` is synchronized and then unused, and the MEAS register block is reserved.
   * - Transparent turnaround filter (rbx_rgen in the transparent build)
     - Not written yet. In the transparent build rbx_rgen takes commits but stays disabled, so the downlink carries no
       ranging.
   * - Command-receiver top-level test
     - Not written yet. The command receiver is linted and elaborated, and its register map is tested (``regs_cmdrx``), but
       no top-level test runs it, because its telecommand path is not built.
   * - Coverage, formal, synthesis and layout targets
     - Not written yet. ``make ci`` runs lint, elaboration, tests, mutants and the model cross-check only. Unit synthesis
       estimates were made while designing but are not reproduced by a make target.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``acq_lock_0``, ``acq_lock_p100k``, ``acq_lock_m100k``, ``acq_lock_p195k``, ``acq_lock_m195k``, ``acq_reacquire``
     - The acquisition result is right in every run, and lock is declared, but lock comes while the pull-in loop (1 kHz at
       d = 3, with the lightly damped coefficient shape a = 1.1, b = 2.4) still rings. The tracking set (300 Hz at d = 6)
       inherits a frequency error near 90 Hz and a rate error of tens of kHz/s, which has not decayed when the tests check the
       Doppler readout within 5 Hz and the rate within 10% a few ms after lock. The rate average that is loaded on a
       coefficient change also starts from zero at each preset. The specification does not yet state a settling time after
       lock.
   * - ``review_narrow_reacq``
     - A 10 Hz tracking set inherits about 120 Hz of error from the ringing pull-in set at the hand-over and loses lock. The
       design-review case (re-acquisition through the wide pull-in set) is therefore not shown.
   * - ``review_false_lock_idle``
     - With some start states the loop does not lock on the 80 kHz line, because the amplitude floor that the test programs
       is above the line's amplitude. When it does lock, the false-lock step now takes the right offset and lands on the
       carrier, and the readouts then fail as in ``acq_lock_0``.
   * - ``rng_wrap``
     - In some runs code lock drops in code tracking two windows after lock with the short wrapping composite. Code
       acquisition rechecks every component phase in each window and ends lock when a window fails its ratio test, so a
       noisy window is enough.
   * - Verilator runs of the top-level ranging tests
     - The top-level testbench with the ranging tests included did not finish building in Verilator in 40 minutes, so the
       ranging tests are built from their own file list and run in the simulator only (``engines=sim`` in
       ``dv/tests/tests.list``). The cause in the testbench is not found yet.
   * - mutant M19
     - Survives because it is equivalent (the DLL replica register differs only in the clock after reset, when the product is
       zero), which ``make mutants-equiv`` proves. The two waivers allowed are used by M10 and M16, which are equivalent too.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Telecommand loss at most 0.5 dB at BER 1e-3
     - Not measured, because the telecommand demodulator is not built.
   * - DLL code jitter within 15% of theory at 50 dBHz
     - Measured on the DLL bench only (``rdll_jitter_q``, ``rdll_jitter_h`` in ``make test``, and the full length in
       ``make -C dv/bench/rdll full``), not yet repeated at the top level. The bench figures hold for loop bandwidths near
       2 kHz; at 6.3 kHz the jitter is 19% above theory because the loop is no longer linear.
   * - Turnaround delay within 2 ns at every chip rate and Doppler
     - Eight of the twenty Doppler and chip-rate combinations (each Doppler at 2 Mchip/s, each chip rate at zero Doppler) run
       in ``make test``. The other twelve are in ``dv/bench/rdll/full.list`` and run with ``make -C dv/bench/rdll full``.
       Across one sample of arrival phase the delay moves by 1.66 ns, which is 83% of the budget.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - rbx_ddc
     - Alias rejection of the main chain is 67.5 dB, limited by the 31-tap HB2 that one multiplier per channel allows. The
       acquisition branch rejects 50 dB near plus or minus 800 kHz and leaves its 2.3 dB droop at 200 kHz uncorrected.
   * - rbx_agc
     - A commit while running pauses the loop for 16 clocks, and a change of the dB-per-step word while running makes the
       output gain jump. DELAY below 3 clocks cannot be met. A correct DELAY still leaves a dip of up to 0.12 dB between
       samples at each analog step, because the DDC filters spread the analog step over about 2 us.
   * - rbx_acq
     - The estimate is the nearest bin (plus or minus 244 Hz) with no interpolation, so a tone midway between bins loses up to
       3.9 dB. Samples closer than about 22 clocks apart would drop a block silently (500 ksps gives 128).
   * - rbx_cpll
     - About 38,000 cells in the synthesis estimate, with little slack at 64 MHz. The lock detector has no absolute power
       threshold, so a window of noise alone passes with probability arccos(c)/pi (1/3 at c = 0.5), and the lock count must be
       set to about 8. With the false-lock step off, the false-lock event repeats at every decision. The first update after a
       preset can saturate the phase error for one update without raising the saturation event.
   * - rbx_rdll, rbx_racq
     - At 100 kchip/s the DLL needs dumps of about one chip or more, and the delay wanders by up to 3 ns over 5 ms. Any noisy
       window that fails the ratio test in code tracking drops code lock, so the window must suit the weakest component at
       the lowest C/N0. Components that are not configured read as passed in the code-acquisition status. rbx_racq is about
       24,000 cells, most of them the 64 parallel accumulators.
   * - rbx_xnco
     - A coherent or M/N commit less than 19 clocks before an apply makes the exact relation start one apply later. If the
       carrier loop makes no new word after a commit, the relation never restarts.
   * - top-level tests
     - ``phase_err_short`` is too short to resolve the 10% target on its own; the carrier bench carries the measurement.
       ``coh_switch`` cannot see a phase jump below 0.01 cycle, and ``agc_step`` cannot see a one-sample error in the
       compensation delay (``agc_loop`` does).
