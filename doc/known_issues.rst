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
   * - Place and route, equivalence of the routed netlist, gate-level test
     - Not written yet. ``make synth`` synthesizes and times each build, but no build has been placed and routed, no
       netlist has been proved equal to its RTL, and no netlist has been simulated.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``review_false_lock_idle``
     - Passes in the simulator. In Verilator, with its other start state, the rate readout 100 ms after the relock on the
       carrier is 106.8 Hz/s against the 100 Hz/s limit. The idle telecommand pattern at 1.5 rad leaves a rate ripple, and
       the specification bounds the readouts only for an unmodulated hand-over.
   * - ``tc_4bps_2k``
     - The Costas loop kicks by about 20 Hz when it is enabled, because its amplitude estimate starts empty and the detector
       gain starts far above one. On a 2 kHz subcarrier a 1 ms segment holds only two cycles, so the loop settles slowly, and
       the subcarrier word is still 0.19 Hz low 100 ms after enable (limit 0.15 Hz). The later checks pass.
   * - ``transp_delay_0_100k``, ``transp_delay_p200k_100k``, ``transp_delay_m200k_100k``, ``transp_delay_m100k_100k``
     - The transparent turnaround delay at 100 kchip/s reads -4.5 ns, -2.5 ns and -3.2 ns from the nominal at 0, +200 and
       -200 kHz with the specification's settling count (16), and +4.7 ns at -100 kHz. The carrier loop's phase wander (about
       0.01 cycle rms) reaches the downlink with the ranging signal, so a 256-chip record resolves the mean delay to about
       15 ns only, and a longer record is needed to tell a bias from wander. The first two passed before the tests were moved
       from a settling count of 4, which the specification does not cover, to 16. ``transp_delay_m100k_100k`` runs outside
       CI (``dv/tests/meas_transp_full.list``).
   * - mutant M19
     - Survives because it is equivalent (the DLL replica register differs only in the clock after reset, when the product is
       zero), which ``make mutants-equiv`` proves. The two waivers allowed are used by M10 and M16, which are equivalent too.
   * - mutant M34
     - Survives. It changes the positive saturation value of the DLL correlator dump, but a dump is bounded by 2^17 and the
       limit is 2^19 - 1, so the clamp is never reached in operation. No equivalence proof was run, and the waivers are used.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Telecommand loss at most 0.5 dB at BER 1e-3
     - Met at 32 kbit/s (``make bench-tcd`` and ``tcd_bench_ber``). Not measured at 4 bit/s, because a 95% bound at 1e-3
       needs at least 6,400 bits there, which is 1.0e11 clocks, about a day in the simulator. At 4 bit/s the 1 ms Costas
       segments lose about 14 dB to squaring, so the Costas loop must be narrower than about 0.02 Hz and pulls in over about
       a minute.
   * - Turnaround delay within 2 ns at every chip rate and Doppler
     - Met in the regenerative build at the eight combinations in ``make test`` (the other twelve run with
       ``make -C dv/bench/rdll full``). Across one sample of arrival phase the delay moves by 1.59 ns, which is 80% of the
       budget. In the transparent build it is not resolved at 100 kchip/s (above), and at zero Doppler and 2 Mchip/s it is
       1.96 ns short of the nominal, within 0.04 ns of the limit. The transparent delay also moves by 0.15 clock (2.3 ns) between
       zero and plus or minus 200 kHz, a shift already present at the CORDIC input, whose cause is not found.
   * - Carrier phase error within 10% of theory
     - The full-length bench (``make bench-cpll``) was last run before the lock floor and the stepped hand-over were added.
       The short runs in ``make test`` give the same figures as before.
   * - DLL code jitter within 15% of theory at 50 dBHz
     - Met on the DLL bench (``rdll_jitter_q``, ``rdll_jitter_h``, and the full length in ``make -C dv/bench/rdll
       full``) and at the top level (``rng_jitter_top``). The bench figures hold for loop bandwidths near 2 kHz at
       1/4-chip spacing; at 6.3 kHz the jitter is 19% above theory because the loop is no longer linear.
   * - No negative slack at 64 MHz
     - The synthesis tool's layout estimate meets in the regenerative build with +0.034 ns, which rests on its estimate of
       the wires. With ideal clocks and wire loads by fan-out before repair, 1,643 endpoints fail by up to 3.83 ns (worst in
       rbx_tcd's Costas amplitude filter, rbx_ddc's DC removal and rbx_agc's loop). Only place and route can settle it.

Tests that do not run in both engines in CI
-------------------------------------------

The tests below run in the simulator only in ``make test``, because each takes far longer than the test budget in Verilator.
Their Verilator runs carry ``long=vlt`` in ``dv/tests/tests.list`` and run with ``make test-long``, which has not been run
yet. The Verilator runs of 26 more tests (inner sweep points, three measurements and five telecommand tests) left CI to keep
it within its time on two cores. The verification plan lists them in its section on the CI time budget.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Length in Verilator
   * - ``lock_noise_alone``, ``review_narrow_reacq``
     - over ten minutes; ``review_narrow_reacq`` about 40 minutes (5.6e7 clocks)
   * - ``tc_32k_64k``, ``tc_1k_16k``, ``tc_4bps_2k``, ``tc_4bps_64k``, ``tc_stream_random``, ``meas_code_p60k``,
       ``regen_coh_switch``
     - 4 to 25 minutes at about 20,000 clocks a second
   * - ``tcd_lock_1k``, ``tcd_lock_800``, ``tcd_ber_32k``, ``tcd_bench_ber``, ``tcd_bench_ebn0``
     - over ten minutes; the bench's Verilator build alone takes about 15 CPU minutes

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
     - About 46,000 cells. The lock floor assumes noise that is white at the ADC. The stepped hand-over assumes that the
       pull-in and tracking sets share one coefficient shape. The readout figures at 20 dB loop SNR come from a dump-rate model
       with a fixed lock time over 200 runs. A settling count (HANDOVER.SETTLE) below the reset value of 16 is not covered,
       and with 4 the loop kept a phase error near 0.8 rad on its tracking set and lost lock in the transparent tests. With
       the false-lock step off, the false-lock event repeats at every decision. The first update after a preset can saturate
       the phase error for one update without raising the saturation event.
   * - rbx_tcd
     - About 44,500 cells. Bit lock does not check symbol timing, so while the DTTL pulls in, some of the first bits under
       ``tc_lock`` are wrong (4 of the first 64 at the recommended AMP_SHIFT of 6). The symbol NCO is not carrier-aided, so
       the DTTL pulls in the bit-rate Doppler itself. The Costas integrator runs while the carrier is unlocked. The Eb/N0
       estimate reads 1.4 dB high at 0 dB, as the specification states.
   * - rbx_rdll, rbx_racq
     - At 100 kchip/s the DLL needs dumps of about one chip or more, and the delay wanders by up to 3 ns over 5 ms. A
       component phase that really moves in code tracking ends code lock only after LOSS_WIN failed windows (three by
       default). Components that are not configured read as passed in the code-acquisition status. rbx_racq is about
       25,000 cells, most of them the 64 parallel accumulators.
   * - rbx_rgen (transparent), rbx_cordic
     - The carrier loop's phase error and wander reach the transparent downlink with the ranging signal, and a large GAIN
       clips on that static phase. Uplink indices that add up past pi wrap the demodulated phase. The CORDIC is fully
       unrolled, about 1,300 flops, where a time-shared one would be far smaller.
   * - rbx_xnco
     - A coherent or M/N commit less than 19 clocks before an apply makes the exact relation start one apply later. If the
       carrier loop makes no new word after a commit, the relation never restarts.
   * - rbx_regs
     - About 24,000 cells, most of them the shadow and committed copies. The APB read path from ``paddr`` to ``prdata`` is the
       block's worst path by the synthesis estimate (+0.034 ns).
   * - top-level tests
     - ``phase_err_short`` is too short to resolve the 10% target on its own; the carrier bench carries the measurement.
       ``coh_switch`` cannot see a phase jump below 0.01 cycle, and ``agc_step`` cannot see a one-sample error in the
       compensation delay (``agc_loop`` does). In a full CI run on eight cores the Verilator builds of the top-level
       groups took 3.1 to 4.4 minutes at four jobs, but the telecommand and command-receiver groups took 9.3 and 10.5
       minutes, at or above the ten-minute aim, and every test run waits for the slowest build. The 4
       bit/s tests stop before any bit is decided (a bit is 16 M clocks), so no bit error is checked at 4 bit/s in CI.
   * - formal proofs
     - The proofs treat the asynchronous resets as synchronous, and the output-stage proof is bounded at 24 clocks with a
       4-entry queue.
