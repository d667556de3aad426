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
   * - Mutants of every unit
     - ``dv/mutants/mutants.tsv`` has 202 rows. The first 114 (at least five a unit) have run against their named
       test on the release 1.0 tree's RTL (``make mutants`` with every row named), and the survivors of M81 to M121
       against all the unit tests of their files on the RTL before the last pipelining. Since then stronger tests
       killed M40, M43, M84 and M91, and sequential proofs from reset showed more rows equivalent. The full campaign
       with the top-level tests (``make mutants-full``) ran once over those 114 rows on the tree before the second
       uplink channel: 92 killed, the 22 equivalent rows surviving every test, none other. M125 to M157, drawn from
       the second channel's logic, ran through ``make mutants-full`` on this tree and all 33 were killed. That made
       125 killed and 22 proved equivalent (M48 only for the range-clock indices that the register file accepts).
       Since then rows left the table with their lines and new ones were drawn. The shaped chip edge took M97
       (killed) and added M158 and M160 to M163 (three killed, two equivalent, M159 did not build). The CORDIC
       pipeline took M101 (equivalent) and M103 to M105 (killed), which leaves two rows on the CORDIC until the next
       draw. The channel reset flop took eight killed rows of the second channel (M125 to M130 and M151 and M154),
       and a draw gave M164 to M173 for ``rbx_rx`` and the new ``rbx_chan_rst`` (all ten killed). A draw over
       the suppressed-carrier modules, which are in no build, gave M174 to M185: nine killed, M185 equivalent,
       and M179 and M184 survive their unit tests without being equivalent (listed under Failing tests). M186 to
       M195, picked by hand on the phase floors of the serial stage, gave nine killed rows and M188, which survives.
       M196 to M212, picked by hand on the status-word numbers and STATE fields of the DLL's include, are all
       killed, and so are M213 to M226, picked by hand on the status reads in reset. That makes 175 killed,
       24 equivalent and three survivors, and none is waived. The first 114 rows have not run through
       ``make mutants-full`` again on this tree (see the verification plan).
   * - Runs outside CI
     - The Verilator runs of ``regs_transp``, ``regs_cmdrx``, ``regs_channel1_dual``, ``regs_random_dual`` and
       ``review_false_lock_idle`` moved to ``make test-long``, because channel 1's pages made the register-file
       testbenches' Verilator builds take about 400 to 500 CPU seconds each and CI on two cores would otherwise run
       past 90 minutes; their simulator runs stay in CI, and the register file's channel-1 logic runs in Verilator
       in CI through ``regs_channel1`` and ``dual_pages``. The full ``.ci/run`` of the tree before the next step took longer than 90 minutes
       on two cores (see the verification plan), so the Verilator runs of ``tc_carrier_outage``,
       ``tc_lock_bits_32k_s1``, ``review_commit_disable``, ``review_false_lock_once``, ``transp_coh_switch``,
       ``transp_filter``, ``bw_commit_ramp``, ``cpll_ratio_max``, ``cpll_settle_min`` and ``lock_track_p200k``
       (about 18 CPU minutes) moved to ``make test-long`` as well. Their simulator runs stay in CI. With that, CI
       took 84.2 minutes on two cores on release 1.1 (see the verification plan). ``make test-long`` ran on the tree
       with the changes since release 1.0 and passed, ``tcd_lock_4`` included (see the verification plan), and has
       not been run on this tree, so the Verilator runs that moved out of CI since (the ten above, the register-file
       tests, ``dual_hold_other`` excepted) and the simulator runs of ``gate_dual_switch`` and ``gate_dual_tc``
       apart from their one pass each have not run there. ``make formal-long`` was run proof by proof only
       (``xnco_switch_bound`` passed at 116 clocks, ``xnco_switch_cover`` reached its covers, and
       ``xnco_switch_relation`` at 182 clocks reached clock 58 in 17 minutes and was stopped; it now has a one-hour
       limit, at which it fails the target). ``make mutants-full`` ran once with the top-level tests on the tree before the second
       uplink channel, in about 15 CPU hours, and is not repeated on this tree. Of the runs that this tree added
       outside CI, the Verilator runs of ``dual_reset_relock``, ``dual_hold_offsets``, ``dual_fade_switch_0``,
       ``dual_fade_switch_0_q``, ``rng_phase_sweep`` and ``rng_delay_0_2m`` passed once in ``make test-long``,
       and ``make rng-delay-full`` passed all 33 of its tests in the simulator. The rest of ``make test-long``
       and ``make formal-long`` were not run on this tree.
   * - Second uplink channel
     - Built and tested in simulation. The regenerative and command-receiver builds with two channels (``regen2``,
       ``cmdrx2``) are synthesized and laid out (``make pnr-regen2``, ``make pnr-cmdrx2``), both meet 64 MHz, both
       pass their gate-level tests
       (``make gate-sim-regen2``, ``make gate-sim-cmdrx2``), and their netlists are not proved equal to the RTL
       (under Targets). The transparent build with two channels has not been synthesized or laid
       out. The carrier and telecommand targets were measured once each on channel 1 at the top level. The
       selection rule, the turnaround relation across a switch and the switch rows are proved (``refsel``,
       ``xnco_switch_step``, ``xnco_switch_return``), and so are the telecommand outputs and the channel reset flop
       under a channel reset (``tcd_out_hold``), releases during a finishing bit and the pulse widths included. The
       mutants
       of the channel leave out the lines that no draw can take (see Weaknesses).

   * - Suppressed-carrier telecommand
     - Specified ahead of its RTL and not built. The interface specification's section
       Suppressed-carrier telecommand, its register section and the register include
       ``rtl/include/rbx_sctc_regs.vh`` exist, and nothing of the RTL is in any build. Of rbx_sctc
       these modules are written as ``rbx_sctc_*.v`` with unit benches (``sctc_*``), in no file list
       of a build: the front end (derotation, halfband cascade, the fixed low-pass FIR and the choice
       of k from the symbol word), the Farrow interpolator with its symbol NCO, the SRRC matched
       filter, the Gardner timing detector, the timing loop filter, the carrier loop with its FLL,
       and the symbol lock with its amplitude, Eb/N0 and soft bits. The amplitude reciprocal that
       the carrier loop takes, the sequencer, the M-th power search in rbx_acq, the shared output
       stage and the register group do not exist, so block 0xD, COMMIT bit 12 and FLAGS bits 23 to
       27 behave as reserved, and the C register header does not name them yet. The probability of
       symbol lock on noise alone is given for the lock unit alone in the numerics section (RTL,
       Symbol lock) but not yet in the specification, and the time from hand-over to symbol lock is
       not stated yet.

       The timing loop is closed only in its own testbenches, on a model of the symbol timing and
       behind the real interpolator, matched filter and detector. There, at 0.1% of the symbol rate,
       the proportional term clamps the 24-bit correction of the interpolator on about a fifth of the
       symbols and the integrator overshoots to up to 91% of its range during pull-in, so that
       correction needs two to four more bits. The register section gives TIMING_K1 and TIMING_K2
       in symbol-word LSB, while the filter takes them in correction LSB per error LSB (numerics
       section, Timing loop filter). The carrier loop's third-order coefficients leave a lightly
       damped pole pair (damping about 0.2), so it takes about 7 ms to settle to 0.5 mrad at
       1 Msym/s. Its FLL gain and jitter at low SNR are not measured, and its bench closes the loop
       without the filter delay of the chain. The carrier loop alone synthesizes at the slow corner
       to 11,337 cells and meets 15.625 ns on the estimate before layout, and its rounding and
       clamping are written 84 bits wide and leave area to be saved.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``transp_delay_0_100k``, ``transp_delay_p200k_100k``, ``transp_delay_p100k_100k``
     - Measurement limit. A 256-chip record at 100 kchip/s cannot resolve the mean delay to the target, because the
       loop's phase wander reaches the downlink with the code. With the 50 Hz tracking set ``transp_delay_0_100k`` read
       -5.13 ns (its eight segments spread over 34 ns) and ``transp_delay_p200k_100k`` -8.77 ns (spread 67 ns), where the
       0.5 s records give -1.00 ns and -0.59 ns. The other three points, ``transp_delay_p100k_100k`` among them, passed
       at -0.79 to -0.74 ns with spreads below 3 ns, which by the same limit is no proof of the target, so that one
       stays listed. Why two of the five points spread ten times wider was not found.
       These run outside CI in ``make transp-delay-full``, and ``transp_short_0_100k`` in ``make test`` holds a longer
       record to 9 ns (the target plus three standard errors).
   * - mutants M10, M16, M19, M42, M45, M62, M64, M70, M76, M78, M86, M93, M98, M121, M124, M160, M162, M185
     - Survive because they are equivalent, which the sequential miters from reset of ``make mutants-equiv`` prove
       (M10, M16 and M19 also have their eqy proofs). M86 holds the multiplier's input valid high, and the valid pipe
       it feeds has no reader. M78 and M93 show on an output of ``rbx_sincos`` and ``rbx_xnco_ratio`` and are proved
       at their users. M93 was proved on the release 1.0 tree's RTL of the turnaround unit, and M10 again on this tree's (``dv/mutants/equiv/run.sh M10``).
       M124 changes the product register of the three-stage ``rbx_mul`` and shows on ``p`` in the reset clock and
       the clock after, so it is proved at every user, ``rbx_acq_fft`` with its power RAM cut out. M98 needs an
       invariant on the comb valid flags of the transparent filter, and M121 is proved at ``rbx_racq`` with its
       fold RAM cut out. They stay listed so that ``make mutants`` reports them as KNOWN.
   * - mutants M179, M184
     - Reset values in the suppressed-carrier derotator (slot counter) and halfband cascade (result valid) that
       change the outputs in the first clocks after a reset, which the miters from reset show, but no unit test
       checks those clocks closely enough. The modules are in no build yet. A test of the first outputs after a
       reset in each bench is needed.
   * - mutant M188
     - The span of the serial stage's floors no longer stops at the fall floor, so it wraps after four nominal
       half symbols. That shows in ``rbx_tcd_out`` alone if its symbol clock stalls that long, but in ``rbx_tcd``
       the DTTL keeps the symbol word within 26 percent of the nominal word, and no phase that reads the span
       lasts beyond about 2.7 half symbols. No unit test reaches the wrap and no miter of the unit can prove it
       equivalent. A proof would need the bound on the symbol clock as an assumption.
   * - mutant M48
     - Survives ``rdll_track`` because the changed default of the range-clock bit only shows with RCLK set to 6 or 7.
       The register file refuses those two values, and ``make mutants-equiv`` proves the mutant equivalent for every
       index the code generator can then be given. No row is waived.
   * - Target
     - Status
   * - Telecommand loss at most 0.5 dB at BER 1e-3
     - Met at 32 kbit/s, on the bench (``make bench-tcd`` and ``tcd_bench_ber``) and at the top level through the DDC
       and the AGC (``make bench-top-tcd``, one-sided 95% bound 0.12 dB over 100,000 bits), and on channel 1 of the
       two-channel build, measured once (``make bench-top-tcd CHANNEL=1``, bound 0.20 dB). Not measured at 4 bit/s,
       because a 95% bound at 1e-3 needs at least 6,400 bits there, which is 1.0e11 clocks, about a day in the simulator. At 4 bit/s the 1 ms Costas
       segments lose about 14 dB to squaring, so the Costas loop must be narrower than about 0.02 Hz and pulls in over about
       a minute. An estimate from the linearized Costas and DTTL jitter, measured over 6 s of signal at 7 dB on 2 kHz
       and 64 kHz, gives a loss of 0.20 and 0.21 dB on the release 1.0 tree (``make bench-tcd-4bps``). The 64-bit test at 4 bit/s
       (``tcd_lock_4``, 1.2e9 clocks, outside CI) runs to its end in ``make test-long`` in 8.5 to 11 CPU minutes of
       the simulator and delivers 64 bits on the stream and the serial output with no error.
   * - Turnaround delay within 2 ns at every chip rate and Doppler
     - Met in the regenerative build with the band-limited chip edge (nominal 158.5 clocks). In ``make test`` the
       zero-Doppler points at quarter and three-quarter clock arrivals and two carrier phases read +0.35 to +0.36 ns
       (``rng_arrival_2m_*``), the points through a path of 0.37 clock -0.17 to +0.37 ns (``rng_delay_sub_*``), and
       whole-clock steps across one sample span 0.79 ns (``rng_phase_sweep``, 1.59 ns with the one-sample edge). After
       a switch to channel 1 whose antenna is 3 ns or a quarter clock further the delay reads +0.41 and +0.40 ns
       against the nominal plus the path at zero Doppler (``dual_fade_switch_0``, ``dual_fade_switch_0_q``), and
       -0.07 and -0.14 ns at -200 and +200 kHz. In ``make rng-delay-full`` the 32 quarter-clock arrivals at two
       carrier phases read -0.49 to +0.36 ns at 2 Mchip/s and +0.37 to +0.57 ns at 100 kchip/s (standard error at
       most 0.09 ns a point), and the 20 points through the sub-clock path -0.24 to +0.59 ns. Those sub-clock points
       print their standard error without failing on it, and at 100 kchip/s it reads 0.24 to 0.28 ns on their
       standard record. What is left at zero Doppler is mostly the DLL's own tracking point across the 8 Msps sample (under
       Weaknesses, rbx_rdll). In the transparent build, with the angle taken at 32 Msps
       and a 50 Hz tracking set below 300 kchip/s, it is met at every point (``make transp-delay-full`` and ``make test``).
       From 500 kchip/s to 2 Mchip/s and on the tone the 20 points lie from -0.41 to +0.38 ns, and over one sample of
       arrival phase at 2 Mchip/s the delay moves by 0.11 ns (``transp_arrival_sweep``). At 100 kchip/s the 0.5 s
       records give -1.00 to -0.58 ns, the worst -1.00 ns at zero Doppler (standard error 0.06 ns), which leaves 1.0 ns of
       the target. The sweep at 100 kchip/s (``transp_arrival_sweep_100k``) reads -1.19 to -0.11 ns, with a standard
       error near 2 ns a step, so it resolves no swing there. At zero Doppler the points at 100 kchip/s to
       1 Mchip/s sit 0.3 to 0.4 ns below those with Doppler. The model's arrival-phase swing of 0.95 ns at
       100 kchip/s could account for it, but that was not confirmed at the top level.
   * - Carrier phase error within 10% of theory
     - Met on the release 1.0 tree: ratios of 0.991 to 1.066 on the full-length bench
       (``make bench-cpll``), and 1.013 at the top level through the DDC and the AGC at 3 kHz and 20 dB over 4 s, with a
       spread of 0.45% (``make bench-top-cpll``). On channel 1 of the two-channel build it read 0.995, measured once on
       this tree (``make bench-top-cpll CHANNEL=1``). At 10 dB loop SNR the bench sits 6.3% and 6.6% above theory, as
       before. The top-level figure depends on the amplitude filter: with the 16-dump filter (AMP_SHIFT 4) that the
       other top-level tests use it read 1.062 over 2 s on the tree of commit b133306, because that filter's own noise
       reaches the detector gain. The specification gives no setting for AMP_SHIFT.
   * - DLL code jitter within 15% of theory at 50 dBHz
     - Met on the DLL bench (``rdll_jitter_q``, ``rdll_jitter_h``, and the full length in ``make -C dv/bench/rdll
       full``, ratios 1.018 to 1.028 on the release 1.0 tree) and at the top level (``rng_jitter_top``).
       The bench figures hold for loop bandwidths near 2 kHz at 1/4-chip spacing; at 6.3 kHz the jitter is 19% above theory because the loop is no longer linear.
   * - No path that fails before repair by its logic depth
     - Not met. The DC removal, the AGC loop, the APB read path, the acquisition peak search, the code acquisition ratio
       test, the code generator, the measurement latch, the DLL's loop filter and correlators, the Costas and DTTL
       amplitude filters, loop filters, loop multiplier, lock multiplier partial products, NCO phase sums and symbol dump
       rounding of rbx_tcd, the turnaround unit's divider, ratio multiplier and phase carry, the down-converter's
       halfband accumulators and CIC4 comb, the regeneration's edge fraction multiplier and reciprocal divider, the
       transparent filter's accumulator and the acquisition decision's noise total, multiply step and peak sum were
       pipelined or restructured, and none of these fails before repair any more (``make synth``). In rbx_cpll the amplitude filter,
       the hand-over sequencer, the false-lock sums, the lock detector and the loop filter's frequency, rate and
       average sums were pipelined or split into halves, which took its failing groups from 25 by depth and 4 by
       fan-out (worst -2.97 ns, 90 levels) to 10 by depth (worst -2.82 ns, 79 levels) in ``make synth-regen``. What
       remains there is the loop filter's product shift with the phase error saturation (up to 79 levels), the high
       half of the word and its rounding (58 levels), the high half of f (61 levels), the rounding carry of the rate
       rescale (56 levels) and the wipe-off dump scaling (58 levels). In rbx_tcd only the final sum of the lock
       detector's multiplier fails, by 0.38 ns. The reciprocal divider of rbx_rgen failed by 0.31 ns (56 levels) on its
       41-bit trial subtraction. Its subtraction is now cut after 20 bits, with the low part a clock ahead, and no
       path of rbx_rgen fails by its depth in ``make synth-regen``. The divider's worst path has +5.19 ns
       (39 levels). A quarter product of the edge fraction multiplier failed by 0.34 ns (53 levels) on its
       fan-out in the last run and passed by 0.26 ns in an earlier one. Synthesis also moves paths of units that
       did not change. Over four runs that differed only in the divider, the build had 196 to 363 failing
       endpoints (worst -2.18 to -2.92 ns, always in rbx_cpll), rbx_racq's correlation sum and match registers
       failed by 0.43 to 2.80 ns (59 to 71 levels) and rbx_tcd by 0.19 to 1.96 ns (59 to 72 levels). The layouts
       of this tree meet timing with them (below), so they cost repair buffers, not the clock. The transparent path's CORDIC and halfbands at 32 Msps, added after the release,
       were pipelined and no longer fail before repair (``make synth-transp``, rbx_rgen (transparent) under
       Weaknesses).
   * - No setup, hold, recovery or removal violation at 64 MHz after routing, no DRC
     - Met in all five builds (``make pnr-BUILD``, new layouts of the RTL of commit b27331a), with setup and hold
       judged at both corners for every path group, every port and every path through a preset or clear pin:
       worst setup +0.567, +0.319, +1.444, +0.493 and +0.777 ns at the slow corner in ``regen``, ``transp``,
       ``cmdrx``, ``regen2`` and ``cmdrx2``, worst hold +0.127, +0.127, +0.136, +0.128 and +0.091 ns at the fast
       corner (+0.204 ns and more at the slow one), no DRC or antenna violation left by the router. The constraints
       take the setup of the paths from the core and channel reset flops through the clear pins of their
       registers to ``prdata`` as false (their hold stays timed), because the register file reads the reset values from constants while those resets
       are on. The timer does not check that premise: a netlist without the mask would pass the same sign-off.
       The RTL's side is checked by ``regs_stat_live`` (M213) and by the live proof and ``rst_live``, not in the
       layout. The DRC count is the router's own. The sign-off DRC deck and LVS of the kit have not been run on
       the GDS.
   * - Synthesized and routed netlists equal to the RTL
     - Not met on this tree. The synthesized netlists of all five builds, from the RTL of commit b27331a, were
       checked with a 40-minute budget (``make equiv-BUILD``, ``cmdrx`` with ``EQUIV_RESET='rst_n presetn'``), and
       none gave an answer. The checker related no registers in any build, named six open compare points at the
       output register of the telecommand serial stage in ``regen`` and ``transp`` and none in the others, and left
       2,620 to 5,757 registers without a partner. The
       routed netlists were not checked. The builds with two channels have not been proved on any tree (three runs of
       each synthesized netlist on the release 1.1 tree, the best with 12 compare points of ``cmdrx2`` open). The
       release 1.0 tree's one-channel netlists were all proved, so the cause lies in what changed since in the
       telecommand unit or the reset structure. A check unit by unit is the next step. The gate-level tests compare
       every output bit of the synthesized netlists with the RTL's over one test each, which is no proof.

Tests that do not run in both engines in CI
-------------------------------------------

The tests below run in the simulator only in ``make test``, because each takes far longer than the test budget in Verilator.
Their Verilator runs carry ``long=vlt`` in ``dv/tests/tests.list`` and run with ``make test-long``, where they passed on
the release 1.0 tree. The Verilator runs of 26 more tests (inner sweep points, three measurements and five telecommand tests) left CI to keep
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
   * - ``tc_lock_bits_32k_s3``, ``tc_lock_bits_32k_s4``, ``tc_lock_bits_1k_s1``; ``tc_lock_bits_32k_s5`` to ``_s8``
       and ``tc_lock_bits_1k_s2`` to ``_s8`` run only in ``make test-long``, in both engines
     - about 1.5 CPU minutes a seed at 32 kbit/s and 7 to 12 at 1 kbit/s in Verilator; the eight seeds at each rate
       are kept out of CI to hold its time
   * - ``transp_short_0_100k``
     - about 10 M clocks with the 50 Hz tracking set, 63 CPU seconds in the simulator (not run in Verilator yet)
   * - ``dual_fade_switch``, ``dual_fade_switch_m200k``, ``dual_fade_switch_0``, ``dual_fade_switch_p200k``,
       ``dual_chan_reset``, ``dual_transp_switch``, ``dual_hold_other``
     - 66 CPU seconds for ``dual_fade_switch`` and 34 for ``dual_hold_other`` in Verilator (``dual_hold_other``
       passed there with ``make test-long``); the others not run in Verilator yet. The command
       receiver and transparent two-channel builds have no Verilator build in CI.
   * - ``tc_late_start``
     - six late command starts, 26 CPU seconds in the simulator; its Verilator run, kept out of CI for its time,
       passed once by hand with the runner's command line
   * - ``tc_serial_rule``, ``tc_serial_presetn``, ``tc_false_lock_start``, ``tc_false_lock_wait``,
       ``rng_fold_bins``, ``xnco_status``, ``xnco_switch_status``, ``rng_delay_0_500k``
     - 17 to 141 CPU seconds each in Verilator on two cores, about 11 CPU minutes together, moved to
       ``make test-long`` to keep CI within its time on two cores. The four telecommand tests passed in
       Verilator on this tree's final RTL and checker, and ``rng_fold_bins``, ``xnco_status`` and
       ``xnco_switch_status`` on the RTL before the reset-domain masks. ``rng_delay_0_500k`` ran in Verilator
       only in CI runs that were stopped, and its result there was not kept.
   * - ``dual_lock_cmd``, ``dual_step_20db``, ``dual_lock_cmd_regen``, ``dual_both_loss``, ``dual_relock_stays``
     - 48 to 99 CPU seconds each, and the two-channel command receiver has no Verilator build in CI. All five
       passed in Verilator with ``make test`` and ``TEST_MODE=long`` on the integrated tree.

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
       A longer HB2 on more multipliers was not built, because in a model it left the transparent delay's arrival-phase
       swing unchanged.
   * - rbx_agc
     - A commit while running pauses the loop for 16 clocks, and a change of the dB-per-step word while running makes the
       output gain jump. DELAY below 3 clocks cannot be met. A correct DELAY still leaves a dip of up to 0.12 dB between
       samples at each analog step, because the DDC filters spread the analog step over about 2 us. That bound has little
       margin against the phase of the word changes in the 8-clock sample grid: with the detector result one clock later
       (tried and dropped) the ``agc_ddc`` test (``make test``) saw 0.128 dB.
   * - rbx_acq
     - The estimate is the nearest bin (plus or minus 244 Hz) with no interpolation, so a tone midway between bins loses up to
       3.9 dB. Samples closer than about 22 clocks apart would drop a block silently (500 ksps gives 128).
   * - rbx_cpll
     - 47,719 cells and 5,802 registers (``make synth-regen``), up from 46,583 and 4,831 before the depth pipelining.
       Before repair, 10 groups still fail by their logic depth, by up to 2.8 ns: the loop filter's product shift and
       phase error saturation, which take one clock for an 84-bit rounding add, the high half of the NCO word and its
       rounding, the high half of f with its clamp, the rounding carry of the rate rescale, and the wipe-off dump
       scaling. The phase error, the word and the dump scaling lie on the path from the dump to the word, whose 15
       clocks the numerics section states, so a further clock there needs one taken out elsewhere on that path. The
       high half of f and the rescale carry are off that path and could take another clock, which was not done. The
       slack of an unchanged path moved by up to 0.8 ns between synthesis runs (rbx_tcd's worst from -2.71 ns to
       -3.53 ns with that unit unchanged), so the levels are the steadier figure. The lock detector still squares on
       its own 16 x 16 multiplier rather than the loop filter's. That multiplier is 880 cells in a synthesis of its
       own (1.9% of the unit). Sharing would need the loop filter's multiplier in two of every eight clocks, so the K3
       product of each dump would meet the next sample's first square and one of them would have to move, and the
       input multiplexers and a product tag would take back part of the 880 cells. The shared version was not built,
       so its saving is not measured. The rate rescale keeps its two shifters, because one rounding
       shifter ahead of the clamp lengthened that path by about 2 ns. The hand-over counts a boundary only three clocks
       after the previous boundary, the lock flag or the level search, so the first dump after the lock flag may go
       uncounted. The lock floor assumes noise that is white at the ADC. The stepped hand-over assumes that the
       pull-in and tracking sets share one coefficient shape. The readout figures at 20 dB loop SNR come from a dump-rate model
       with a fixed lock time over 200 runs.
   * - rbx_tcd
     - 45,844 cells and 5,631 registers (``make synth-cmdrx``). Before the depth paths were pipelined and the two loops
       came to share their multiplier it was 48,324 cells and 5,214 registers, with 270 endpoints failing before repair
       by up to 3.00 ns. The pipelining alone took it to 50,247 cells and 5,926 registers, and the shared multiplier
       saves about 4,400 cells. Only the final sum of the lock detector's four-stage multiplier still fails before
       repair, by 0.38 ns on 4 endpoints, because rbx_mul adds its two half products in one clock and other units use
       that stage count as it is. The loops share only the multiplier. The rest of each loop (amplitude filter,
       reciprocal, integrator, words, presets) is state of its own, and sharing the shifter, the rounding and the split
       sums too was not tried. The DLL's loop filter (rbx_rdll_loop) stays a module of its own: it runs in the
       regenerative build at the same time as both telecommand loops, so one module would still be instanced twice and
       save no cells, and its 20-bit dumps, 24 x 21 multiplier and signed amplitude would only widen a common module.
       This is reasoned, not measured. Of the mutants M81 to M84, M81 and M82 are proved equivalent, and M83 and M84
       are killed.
       The symbol NCO is not carrier-aided, so the DTTL pulls in the bit-rate Doppler itself. A commit from a wide to a narrow DTTL hands the
       wide loop's integrator noise to the narrow loop as a rate error, so the timing can wander by about 0.2 symbol for a
       few hundred symbols (seen at 32 kbit/s from 320 Hz to 32 Hz); the keep limit of the timing test (5/8 symbol) holds
       bit lock through it. The timing test needs transitions, so a constant bit stream keeps the last result. The Eb/N0
       estimate reads 1.4 dB high at 0 dB, as the specification states. A command that comes in on an amplitude that
       followed noise restarts a loop only when its dump exceeds four times the estimate, about 7 dB Eb/N0 at the
       dump, so a weaker one starts at up to four times the designed gain until the amplitude filter has followed
       it. The serial timing of such a start under a false bit lock was not tested, because
       ``tcd_lock_before_signal`` and ``tc_false_lock_start`` start the command at 1.0 rad with little noise. The
       restart rates on noise alone in the numerics section are a calculation, not a measurement.
   * - rbx_rx, rbx_tcd_out (channel reset)
     - The channel reset is a flop (``rbx_chan_rst``) cleared by the core reset and clocked from the hold bit, and
       ``tc_clk`` and ``tc_bit`` are flops, so neither can glitch, but the channel and its serial pins now act a
       clock later than the bit. Timing analysis and the equivalence checker do not judge glitches, so this rests on
       the structure. The serial stage keeps a 24-bit phase counter, a 24-bit boundary counter, two 24-bit phase
       lengths, a 41-bit floor count and a copy of the 40-bit symbol word on the core reset, about 180 flops a
       channel, which synthesis has not counted yet. The 15-entry queue behind the stream register gives a
       synthesis lint warning for the read index past the last entry, which the pointer never reaches. After an
       rst_n or a release of the channel bit in mid-traffic, bit lock at 32 kbit/s took 0.4 to 1.1 M clocks against
       0.15 M after carrier lock at start-up (``dual_reset_relock``, ``dual_hold_offsets``), while the carrier
       relocked in about 0.26 M clocks. The specification gives no relock time to check, and the cause was not
       looked into.
   * - rbx_rdll, rbx_racq
     - At 100 kchip/s the DLL needs dumps of about one chip or more, and the delay wanders by up to 3 ns over 5 ms. A
       component phase that really moves in code tracking ends code lock only after LOSS_WIN failed windows (three by
       default). Components that are not configured read as passed in the code-acquisition status. rbx_racq is about
       26,000 cells, most of them the 64 parallel accumulators. Narrower fold bins would not keep the tests: the ``racq``
       test (``make test``) on a copy with 22-bit bins saturated 4,921 times in its clock-weight-4 case, whose clock bins
       reach 2^22, and the bins of the other components reached 1,135,111 in its noise-alone case, so the bins stay at 24
       bits.
   * - rbx_rgen (transparent), rbx_cordic
     - The carrier loop's phase error and wander reach the transparent downlink with the ranging signal, and a large GAIN
       clips on that static phase. The loop's response to the modulation advances the delay at low chip rates (1.18 ns
       at 100 kchip/s with a 100 Hz tracking set), so the specification asks for 50 Hz or narrower below 300 kchip/s,
       which takes about 5.8 M clocks after lock to reach. The gate opens 48 wipe-off samples after lock, so that
       no unlocked phase reaches the filter through the halfbands. The first interpolator passes 2 MHz only, so a 2 MHz
       ranging tone of 0.25 rad comes out 0.5% low. With the pipelined CORDIC and four halfbands the unit has 44,193
       cells (16,583 on the release 1.0 tree, 45,358 with four time-shared CORDICs) and the transparent build 222,060
       (``make synth-transp``), and no path of the unit fails before repair. The time-shared CORDICs on 19-bit samples
       had failed by up to 4.10 ns (61 to 70 levels) and the halfband accumulators by up to 0.51 ns. Uplink indices that add up past pi wrap the demodulated phase.
   * - rbx_rgen (regenerative), rbx_divu
     - The shaped chip edge brings the unit to 6,973 cells and 678 registers (``make synth-regen``, 4,724 cells with
       the one-sample edge), and no path of it fails before repair by its logic depth. A quarter product of the edge
       fraction multiplier failed by 0.34 ns on its fan-out in one run and passed in others. The reciprocal's split
       subtraction (``SPLIT_W`` of ``rbx_divu``) has no mutant row of its own lines. The CORDIC keeps two mutant rows until the
       next draw, because the pipeline took the lines of the other four.
   * - rbx_sctc front end, Farrow interpolator, matched filter and timing detector
     - The derotator needs its input strobes at least 5 clocks apart and the halfband cascade at least 8, which the
       8 Msps stream gives and bound assertions check. A change of k drops the strobe of that clock. In Verilator the
       low-pass FIR's bench lost samples when strobes came on consecutive clocks, which the simulator ran bit-exact,
       so that bench spaces its strobes at least 2 clocks apart. The cause was not found, and consecutive strobes
       are outside what the unit is given. The Farrow interpolator also needs its strobes at least
       8 clocks apart, and after a change of the symbol word or k it keeps the old step for 67
       clocks while the new one is divided out, so the timing loop must not count on the new
       rate before then. The front end has not been synthesized. The
       interpolator was synthesized once on its own at the slow corner (1.08 V, 125 C) with only
       the clock constrained, outside the make targets: 8,070 cells of which 1,066 registers, and
       64 MHz met with 2.55 ns to spare by the synthesis estimate before layout. The latest path
       is the symbol NCO's, which adds the correction to the step, clamps it and updates the time
       in one clock. The matched filter and the Gardner detector have no bound checker and have not
       been synthesized, and the matched filter's 50-way history read feeds its pair adder in one
       clock, which may be its longest path. A start of the matched filter that falls while its 13
       steps still run is dropped, which strobes 7 or more clocks apart never cause.
   * - rbx_xnco
     - After a coherent or M/N commit the carrier NCO's next apply can come up to 24 clocks late, and up to 32 after a
       second commit. A commit that could not have its result within those 32 clocks stays pending until the apply has
       passed, so it is exact 25 clocks after it is taken, not from that apply (row T6 of the turnaround table).
       The ratio divider, the ratio multiplier and the phase carry were restructured so that no path of the unit fails
       before repair (``make synth-regen``), at a cost of about 1,400 cells (89,400 against 70,200 um2 of logic).
   * - rbx_rdll
     - The replica's band-limited edge spans one chip, so at 2 Mchip/s its spectrum reaches the 4 MHz Nyquist
       frequency of the 8 Msps samples, and with the uplink's 5 MHz chip filter the sampled early-minus-late keeps an
       alias that moves the tracking point by plus or minus 0.4 ns across the arrival phase within one sample (0.80 ns
       peak to peak, ``rng_phase_sweep`` and the model of ``make rgen-edge-model``). It is the largest term of the
       regenerative delay budget and leaves 1.5 ns of the target. A step spread over two chips would take it to
       0.015 ns in the model, but it lowers the discriminator slope by 29%, so the loop coefficients and the jitter
       figure would have to be redone, and it was not built.
       The loop filter now writes F 14 clocks after the dump and the dump comes one clock later than before. The aided case
       of ``rdll_track`` reads the integrator once at the end while it swings by about 4% of the aid over a code period,
       so that check depends on the loop's latency (it reads 1.6% against a 2% limit, 1.1% before). The dump scale takes
       d from one clock earlier, which differs only when a reload changes d while the DLL stays enabled one clock before a
       dump; no test covers that case.
   * - rbx_rdll status words
     - The register page does not say that AMPLITUDE holds A without its 8 fraction bits, that the strong run
       counts only in clock tracking and reads zero from the hand-over on, or when RECIP follows a new AMPLITUDE
       (50 clocks later at d = 3, so a live read sees a pair that does not match in 50 of every 64 clocks).
       ``rdll_status_words`` checks these words as the unit gives them.
   * - register map in the testbenches
     - The testbenches include the RTL's register includes and name most status words through their constants,
       so a word number changed in an include changes in the testbench too and is caught only where a test checks
       the value it then reads. Only ``rng_status_freq`` and ``rdll_status_words`` name words (the DLL's) by the
       register page's numbers, and the top-level code-acquisition tests take the phase fields' positions from it. No test or make target
       compares ``sw/include/rbx_regs.h`` or the register pages with the includes, and two status words given one
       offset build without a warning. The top-level phase check reads PHASE_A, PHASE_B and PHASE_A again up to
       eight times and goes on with the last reads if they never agree.
   * - status words in reset
     - The register file returns each group's status reset values from constants in the includes
       (``RBX_*_STAT_RESET``), checked against the units in every top-level test (``rbx_stat_reset_chk``) and
       against the register pages by the ``reset_status_*`` tests. The pages do not state a reset value for AGC
       STATE bit 13 (WORD_LIMIT, 1 in reset), AGC TOTAL_GAIN and POWER, the low 16 bits of the telecommand EBN0
       or the DLL's RECIP (0 in reset), so for those bits the tests compare with the value read deep in a reset
       and a change of them would pass. Between the core resets of those tests only 9 to 20 of the carrier loop's
       and telecommand unit's words differ from their reset values, because the lock windows and bit counts do
       not fill in 400 clocks.
   * - rbx_regs
     - About 22,600 cells, most of them the shadow and committed copies. The request decode is registered in every clock
       without a reset, so it relies on APB holding the request from the setup phase to the end of the transfer. The
       value limits (SETTLE, the K1 pair, RCLK) added 537 cells in a synthesis of the register file on its own
       (regenerative build, slow corner, 27,934 to 28,471 cells), and their decode flop is not among its 40 worst
       endpoints. In the transparent build, ``make synth-transp`` gives the register file 15,844 cells with them
       (15,309 on the release 1.0 tree). With channel 1's pages it has 35,238 cells in ``make synth-regen2``, and
       its request-error flag from ``paddr[12]`` (the channel-1 page bit) fails before repair by fan-out, by 0.73
       to 0.75 ns in both two-channel builds. The one-channel regenerative and command-receiver builds have not
       been synthesized with the limits by ``make synth``.
   * - CI time on two cores
     - The port-level serial checker, bound in every top-level test, follows the symbol word in use every clock,
       and the Verilator runs of the top-level tests took about 1.6 times as long as before it did, so the
       Verilator runs of eight slow top-level tests moved to ``make test-long`` (see the verification plan). The
       last full ``.ci/run`` took 45.7 minutes on two cores with the machine otherwise idle, the one before it 48.8
       minutes idle as well, and an earlier one 69.3 minutes idle, so the time varies
       widely between runs. A cheaper checker, one
       that works only at the edges of ``tc_clk`` and ``tc_bit``, was not written.
   * - top-level tests
     - ``phase_err_short`` is too short to resolve the 10% target on its own; the carrier bench carries the measurement.
       ``coh_switch`` cannot see a phase jump below 0.01 cycle, and ``agc_step`` cannot see a one-sample error in the
       compensation delay (``agc_loop`` does). In a full CI run on eight cores the Verilator builds of the top-level
       groups took 3.1 to 4.4 minutes at four jobs, but the telecommand and command-receiver groups took 9.3 and 10.5
       minutes, at or above the ten-minute aim, and every test run waits for the slowest build. The 4
       bit/s tests stop before any bit is decided (a bit is 16 M clocks), so no bit error is checked at 4 bit/s in CI.
   * - turnaround commit tests
     - Commits closer than four clocks cannot be made, because a shadow word is refused while the commit before is
       pending and every APB transfer takes two clocks (six with two shadow words). Whether a commit into non-coherent
       mode ends a held apply was written into the specification only after the tests, which still take the later
       deadline of the two readings. The deadlines
       carry two clocks of slack, and a held apply is taken to go up to one clock after the modelled one. The DAC phase is
       checked only where the downlink is within 1 MHz of its carrier, and the integer model covers the rest.
   * - held-apply commit tests
     - The take of a commit that changes only CTRL shows nowhere but in COMMIT, so ``xnco_disable_held`` models it as
       the clock after the access (one later on the apply clock) and moves it to the latest clock that the COMMIT
       reads allow when they still show it pending. The apply is read from the uplink NCO's step, whose offset from
       the apply is measured once on an apply that nothing holds. ``xnco_write_after_take`` makes the case of the
       failing Verilator run of ``xnco_random_long`` (take two clocks after the access, two clocks before a new word,
       M written in the next clock) three times and the shadow write is accepted in both engines, so that failure
       is not reproduced by this directed order.
   * - carrier loop limit tests
     - ``cpll_ratio_max`` watches only the first two of the eight steps that a ratio of exactly 4^8 takes, because
       the narrower levels would need seconds of signal. The STATE step count has three bits, so it cannot show the
       eighth step of such a hand-over. The K1 in force is in no status word, so the tests check the step count, d,
       TRACK_SET and the time of each step, not the bandwidth of each level.
   * - rbx_refsel, rbx_xnco (switch)
     - The decision is combinational from both channels' lock flags, and it reaches the turnaround NCO's switch
       input and, through the reference multiplexer, the lock that the ranging units see in the same clock.
       In the routed dual builds these paths have at least +7.304 ns of setup slack in ``regen2`` and +6.269 ns
       in ``cmdrx2`` (``make pnr-regen2``, ``make pnr-cmdrx2``), so they cost no margin yet. A switch to a channel that is held or whose carrier PLL is
       disabled (T14) divides that channel's word in use, which is zero for a held channel, so the downlink moves
       to its centre frequency (phase continuous) until that channel's loop runs again. After a core reset with a
       committed policy that names channel 1, the reload clock is a decision clock, so FLAGS.REF_CHANGE sets and
       CHANGES reads 1 after every core reset. ``xnco_switch`` shifts a second switch by one clock where its
       decision would fall on the first switch's word with a commit pending, because the specification can be read
       two ways there.
   * - mutants of the second uplink channel
     - The draw never takes a line that names ``rst_n`` or a port connection. So no row changes the channel reset
       flop ``rbx_chan_rst``, the reset of ``chan_reset_q`` in ``rbx_top``, or the wiring of ``cpll_run`` and the
       units' ports in ``rbx_rx``. The rows of ``rbx_rx`` (M125 to M130) left the table when the channel reset
       became a flop, because their lines changed. A later draw gave six rows on ``rbx_rx`` (M164 to M169) and the
       four lines of ``rbx_chan_rst`` that hold an operator (M170 to M173), all killed, but the flop's port wiring
       and the resets themselves still get no row. The rows of ``rbx_top`` are
       killed only by top-level tests (14 to 29 s in the simulator), so none of them is in ``dv/mutants/ci.list``.
       M155 is killed by the cycle watchdog of ``tcd_loss``, not by a check of the FIFO word.
   * - serial phase floors
     - At 32 kbit/s a bit is decided up to 75 clocks after its symbol boundary, so the rise floor (899 clocks from the
       take) sits only about 21 to 26 clocks below the shortest unsteered low phase. Steering of more than about
       2.5 percent of a half symbol already delays a rise off the mid-symbol, and more than about 4 percent turns a
       bit away. Such a bit leaves the FIFO, BITS and ``tc_bit`` alike, and no register counts it. With real
       commands at 3 to 7 dB and the acquisition DTTL the report that led to the floors saw setups of 896 clocks and
       more, and in the telecommand unit tests with a command no floor held an edge (at least 920 clocks from a take
       to the mid-symbol, high phases of at least 975), but how often a bit of a real command is turned away at low
       Eb/N0 has not been measured. Of 32 noise seeds of ``tc_noise_lock`` six never reached
       bit lock in 4.2 M clocks; the four kept tests use seeds that did and that broke the rule before the floors.
   * - serial-output checker
     - ``rbx_tc_serial_chk`` takes the symbol word in use from a tap bound into each telecommand unit and picks a
       channel's tap by the receiver's instance name (``rx0``, ``rx1``); a checker that finds no tap fails. It
       exempts from its exact-half-period check a phase that a floor held, which it recognizes with allowances of
       2 and 128 clocks, and bounds every phase by the floors of the faster of the last two committed rates. The
       command decoder model ``rbx_tc_sink`` counts a legal cut of a high phase (EN cleared, or the reload after
       ``presetn``) as two timing errors, which ``tc_serial_presetn`` allows for.
   * - ``dual_hold_other``
     - Both channels' streams carry their samples on the same clocks, so a multiplexer that took the other channel's
       sample valid (M150) passed every other two-channel test. With channel 1 held for 65,536 clocks the DLL
       coasts on its carrier aid without losing code lock and raises no flag, so the test counts channel 0's samples
       at the input of the ranging units, a probe inside ``rbx_top``, rather than seeing the fault at an output.
       It holds only channel 1, with channel 0 as the reference.
   * - reference switch and channel reset tests
     - The fade runs at -200, 0, +60 and +200 kHz, the other switch tests at one Doppler each, and every one
       with one path difference (3 ns). Rows T13 to T15 of the turnaround table
       are taken once each, T13 only with a commit made after the switch (not one pending in the decision clock)
       and T14 only with a held channel (not a disabled carrier loop). The fade holds code lock only with a DLL lock threshold of 0.008
       of the clean prompt and the largest loss count, because the DLL's loss count covers at most 255 updates while
       the carrier loop needs at least one failing window of 2^14 samples. The DAC phase step check cannot see a
       jump smaller than the step of a ranging chip edge (about 0.03 cycle a clock), and the residual against M/N
       times the reference's NCO resolves 0.01 cycle. An APB access cannot fall in the first clock after a channel
       release, because the setup phase of the next transfer takes that clock, so the commit of
       ``dual_chan_reset`` is accessed in the clock after it.
   * - formal proofs
     - The proofs treat the asynchronous resets as synchronous, and the output-stage proof is bounded at 24 clocks with a
       4-entry queue. The proof of the outputs under a channel reset (``tcd_out_hold``) measures the pulse widths
       against the symbol clock the stage followed and against the floors, not against a bit rate. Its nominal word
       gives a half symbol of one clock, so the phase floors never hold an edge in it, and ``tcd_out_hold_free``
       covers half symbols of 4 to 8 clocks only. Its checkers run in the telecommand unit tests and ``rx_hold``, but
       not in the top-level tests. The floor proofs (``tcd_out_floor``, ``tcd_out_floor_hold``) take H from 6 to 12
       clocks only, keep each half of ``sym_half`` to 16 clocks in normal running, and never change the nominal word
       within a phase, so a commit of SYM_FREQ in the middle of a phase is left to the unit bench. Under a channel
       reset they hold EN set and do not match rises to bits, which the ``tcd_out_hold`` proofs do. Their checker is
       not bound in simulation.
   * - reference switch proofs
     - The step relation, the T12, T14 and T16 timing, the commit rule and EXACT held after the first load are proved
       by induction at full width (``xnco_switch_step``, ``xnco_switch_return``). The proofs replace the ratio unit by
       its contract, as the turnaround proof does, and take a core reset only at the start, so a core reset during a
       switch is left to the simulations. The dump phases of the two channels are independent and the run signal is not
       tied to the requests, which covers more than the block, and the ratio contract may be ready early, so the T14
       load is checked as coming by clock 25, not in it. The T12 check applies only when the new reference has asked
       for a word at every dump for 65 clocks, as the verification plan defines it. The bounded runs of the same
       harness use 8-bit words and M and N of 1 to 3, and ``xnco_switch_relation`` has not been run to its 182 clocks.
   * - turnaround proof
     - The proof replaces the ratio unit by its contract. Its divider and multiplier are proved at reduced widths only
       (11 by 4 and 8 by 5 bits), which keep their structure (3 quotient bits a clock from side-by-side compares with a
       pad bit, both operands split in halves) but not the full-width carries and the unit's 18 steps. The one's-complement sign step is checked in
       simulation only, because a full-width proof of it did not finish within two minutes. That ``xnco_exact`` is set
       from the first apply after a commit is proved for commits at any clock, with the ratio latency bounded at the 24
       clocks that simulation checks and with a reload only where the commit proof allows one.
   * - hand-over proof, rbx_cpll_seq
     - The factor of four is proved for the K1 pairs that a commit accepts (a wide set from a quarter of to 4^8 times the
       tracking set in K1, or both zero), and the register file refuses a COMMIT with any other pair. The sequencer itself
       was left as it was, so a pair outside that range would still give a larger step (about 2^27 and 77 in bounded runs
       of the proof without its range), should one reach the unit by another path than the register file. The proof holds
       K1 fixed through a run, so a commit of new sets in lock is a step that software takes. The shift clamp in
       ``rbx_cpll`` lies outside the proof, which takes K1 as K1_track 4^k.
   * - layout
     - The floorplan is a square sized for 45% core utilization (54 to 55% after repair), chosen so that a first run
       routes, so the die (9.2 mm2 in the regenerative build) is larger than the cells need. ``cmdrx2`` keeps the
       same settings (12.7 mm2), and ``regen2`` is laid out at 55% (66% after repair, 12.7 mm2).
       The reset exceptions of ``syn/rbx_reset.sdc`` find their registers by following each reset net in the
       netlist, so a reset net that passed through a cell other than a buffer or an inverter would leave timed
       registers that could be cut. Hold repair at the 0.2 ns margin inserts 36,000 to 52,000 buffers in the one-channel builds
       and 72,000 and 87,000 in ``cmdrx2`` and ``regen2``. The power figures are the flow's vectorless estimate. The
       flow's worst static IR drop of the regenerative build's grid is 1.2 mV (0.10%) on ``VDD`` at the slow corner.
   * - equivalence check
     - The proof is one-way (every start state of the netlist acts as one of the RTL) with free registers and one clock,
       so glitches and crossings are not judged.
   * - gate-level tests
     - The netlist runs without delays (``-nospecify``). The tests read internal nets and run the bound checkers on the
       RTL copy beside the netlist, so only the netlist's ports are checked, each against the RTL at every clock. They
       run the synthesized netlist, not the routed one.
