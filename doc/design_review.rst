Design review
=============

The architecture was reviewed against the requirements before design work began, and again later by a second reading of the
plan. Each row gives the failing case that was found, its severity, the fix taken into the design (or why there is none), and
the test or run that covers it. Test names refer to ``dv/tests/tests.list``. Rows 17 to 49 were found while the units
were designed and verified, and were reviewed the same way.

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
     - ``cpll_nco_apply``, ``cpll_acq_handover``, and ``tc_cmdrx`` (the command receiver acquires at -190 kHz on a
       10 kHz/s ramp, locks and delivers commands on both interfaces)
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
     - ``reset_core``, ``regs_rst_core``, ``regs_commit``, ``review_commit_disable``, ``tc_commit_idle``,
       ``tc_commit_running``, ``tcd_commit``, ``tcd_range``, and the ``commit`` proof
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
     - ``tc_4bps_64k`` (the aid brings in 1.8 Hz, bit lock on one-symbol windows), ``tc_4bps_2k`` (fails, see the known
       issues), ``tcd_lock_800``. No bit is decided at 4 bit/s within the test length, so bit errors there are not checked.
   * - 9
     - Loss of bit lock with queued soft bits under backpressure forced TVALID to fall without a handshake.
     - medium
     - Bits are gated at the FIFO's write side, and queued bits drain with TVALID held until accepted.
     - ``tc_lock_drop_queued``, ``tc_carrier_loss``, ``tcd_loss``, ``tcd_overflow``, and the ``tcd_out`` proof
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
     - ``review_false_lock_idle`` (passes in the simulator, fails its rate readout by 7% in Verilator, listed in the
       known issues), ``cpll_false_lock``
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
     - A separate wide pull-in coefficient and dump-length set, used on every restart. After lock the loop narrows in steps
       of at most a factor of four, each after a settling wait of SETTLE loop time constants, and the last step lands on the
       tracking set.
     - ``review_narrow_reacq`` (the 10 Hz set reached 424 ms after lock, in the simulator only), ``cpll_handover_steps``
   * - 16
     - A commit to an enabled unit whose boundary never comes (a zero rate word, or a source unit that is disabled) stayed
       pending for ever, and the group could not even be disabled.
     - medium
     - A commit that clears the enable is taken in the next clock. A unit counts as idle while a rate word that drives its
       boundary is zero or its source unit is disabled. Code acquisition returns to idle when the DLL is disabled.
     - ``review_commit_disable``, ``regs_commit``, ``tc_commit_idle``, ``tcd_range``
   * - 17
     - The lock detector had no absolute floor, so a window of noise alone passed with probability arccos(c)/pi (1/3 at
       c = 0.5), and a transponder with no uplink declared lock about once in 6,600 starts at a count of eight windows.
     - high
     - A window also needs its coherent power above a floor in units of the window's measured total power. At the reset
       settings a noise window passes with probability 6.82e-3, and the mean time between false locks is 4.4e14 s.
     - ``lock_noise_alone`` (100 windows of noise, in the simulator only), ``acq_noise_top``
   * - 18
     - Lock was declared while the lightly damped pull-in loop still rang, and the rate average loaded on the set change
       started from zero at each preset, so the tracking set inherited about 90 Hz and tens of kHz/s of error.
     - high
     - The stepped hand-over of row 15, and the rate average is loaded only after it has run 2^19 samples since the last
       preset or step. The specification states the readout error from 100 ms after the lock flag.
     - ``acq_lock_0``, ``acq_lock_p100k``, ``acq_lock_m100k``, ``acq_lock_p195k``, ``acq_lock_m195k``, ``acq_reacquire``,
       ``acq_readout_snr20``, ``cpll_rate_average``
   * - 19
     - While the carrier loop settled after lock, its phase error put a DC offset into Q that, with the composite's own mean,
       raised every phase of a component alike, so the runner-up test failed for seven windows and code lock dropped.
     - high
     - The ratio test works on correlations less their mean over all phases, and code lock ends only after LOSS_WIN failed
       windows in a row (three by default).
     - ``rng_wrap``, ``racq``
   * - 20
     - A snapshot latched while software was reading the previous one mixed two snapshots, and a PPS and a register latch in
       one clock could take two sequence numbers.
     - high
     - Reading SEQ marks a snapshot read. A latch before that sets LOST in the new snapshot and the overrun flag. Both sources
       in one clock give one snapshot with both source bits.
     - ``meas``, ``meas_sw``, ``meas_pps_p150k``, ``meas_pps_m150k``
   * - 21
     - Counting carrier cycles from successive NCO phases is ambiguous at frequency words near 2^39.
     - high
     - The cycle count takes the carry and borrow of the signed NCO adder.
     - ``meas`` (cycle wraps in both directions against a 72-bit integer model), ``meas_pps_*``
   * - 22
     - A fourth-order interpolator in the transparent path left images of the 2 to 2.75 MHz transition band only about 37 dB
       down, and two CORDIC guard bits gave 3 LSB errors at magnitude 1000.
     - medium
     - A sixth-order CIC with a droop-compensating FIR (50.3 dB), and ten guard bits with a 22-bit angle sum.
     - ``rgen_transp``, ``cordic_random``, ``transp_filter``, ``transp_sfdr``
   * - 23
     - Soft bits that rounded to zero were all decided one way, which cost about 0.2 dB.
     - medium
     - A soft bit that rounds to zero takes plus or minus one by the sign of its dump.
     - ``tcd_loop``, ``tcd_ber_32k``, ``tcd_bench_ber``
   * - 24
     - Bit lock can rise while the DTTL is still pulling in, so some of the first bits under ``tc_lock`` are wrong.
     - medium
     - No design change. The specification states it and gives the remedy (AMP_SHIFT 6, and discarding the first bits after
       lock).
     - ``tcd_bench_ber`` (early-bit count), listed in the known issues
   * - 25
     - At 4 bit/s the 1 ms Costas segments lose about 14 dB to squaring, so the loop needs a bandwidth below about 0.02 Hz and
       pulls in over about a minute.
     - medium
     - No design change. The specification recommends acquiring wide and committing a narrow set after lock.
     - not measured, listed in the known issues
   * - 26
     - A coherent or M/N commit less than 20 clocks before an apply left that apply without q and r, so the exact relation
       began one apply later, and if the carrier loop made no new word after a commit it never began.
     - medium
     - The turnaround unit holds a due apply of the carrier NCO until its divider is done (at most 32 clocks), loads q and
       r for the word in use as soon as they are ready when no word is waiting, and takes no commit on an apply clock.
     - ``xnco_exact`` (commits 0 to 27 clocks before an apply with moving and constant words, and on a held word, with the
       turnaround checker), ``cpll_nco_apply`` (random holds), ``review_xnco_sweep``, ``review_xnco_held``
   * - 27
     - With the false-lock step off, a false lock that lasted raised the false-lock event again at every decision (about every
       4 ms), so the event counter and the interrupt could not tell one false lock from many.
     - low
     - The sequencer raises the event once per detection and again only after a decision finds no false lock or lock ends.
     - ``cpll_false_lock_nostep``
   * - 28
     - The first update after enabling and its preset used the reciprocal of the reset amplitude floor (A = 1), so its
       phase error saturated at 128 rad and kicked the integrators, and a saturated phase error raised no saturation event.
     - medium
     - A new floor restarts the reciprocal divider and the loop skips dumps until the reciprocal of that floor is ready. The
       loop filter raises evt_sat whenever the phase error saturates.
     - ``cpll_lock_pos``, ``cpll_lock_neg``, ``cpll_pm_lock``, ``cpll_dump_change`` (no saturation event from enable on),
       ``cpll_sat_preset`` (a real saturation on the first update raises the event)
   * - 29
     - With the 1.5 rad idle telecommand pattern on the uplink, the rate readout (the rate integrator itself) rippled by
       about +-170 Hz/s at the subcarrier lines, so one reading 100 ms after lock could be 107 Hz/s off against a 100 Hz/s
       limit, and the specification bounded the readouts only without modulation.
     - medium
     - The rate readout is the rate average (2^16 samples), which takes lines at 16 kHz and above down by 800 or more. The
       specification gives the readout bounds for modulation without lines below about 1 kHz.
     - ``review_false_lock_idle`` (17 readouts over 3.2 ms, in both engines), ``acq_readout_snr20``
   * - 30
     - The saturation clamp of the DLL dump could never be reached (a dump is at most 2^18 in size, the clamp 2^19 - 1), so
       it was logic no test could reach, and its mutant survived.
     - low
     - The clamp is removed. The DLL numerics state why 20 bits hold every dump.
     - ``rdll_track`` and the other DLL tests (unchanged results)
   * - 31
     - The Costas and symbol amplitude estimates were filtered up from zero, so the first errors were normalized by the
       amplitude floor and hit the limit of plus or minus 2 that existed only for this start. At 4 bit/s on 2 kHz the
       subcarrier word was kicked by about 20 Hz when the demodulator started.
     - medium
     - Each loop passes over its first dump, loads its amplitude from the next full dump (a start value that does not
       depend on the subcarrier phase or the timing), and keeps its error at zero until the reciprocal of the load is ready.
       The limit is gone; the error saturates at its word range only. With the designed gain a 20 Hz loop that starts
       a radian off still swung by 10 Hz and was 0.3 Hz off 100 ms later, so the Costas loop now steps its phase by the
       mean of its first rounds of eight errors when they agree within 0.75 rad (at high SNR only).
     - ``tcd_loop`` (start-up, load and first update against the model), ``tcd_hold``, ``tc_4bps_2k``
   * - 32
     - Bit lock looked at the subcarrier phase only, so it could rise while the DTTL was still pulling in, and bits under
       ``tc_lock`` on both outputs were wrong (row 24).
     - high
     - A window also needs symbol-timing lock: the mean magnitude of the DTTL's normalized error on transitions within
       5/16 symbol to gain lock and within 5/8 to keep it. The specification gives its miss and false-lock probabilities
       from a Monte Carlo model.
     - ``tcd_sym_lock`` (RTL window rates against the model, and every bit from the first one under lock),
       ``tcd_hold``, ``tc_32k_64k``, ``tc_1k_16k``
   * - 33
     - The Costas and DTTL integrators kept running on noise while the carrier was unlocked, and started again from there.
     - medium
     - While ``cpll_lock`` is low both loops hold: zero error, integrator kept, NCO at the nominal word plus aid plus
       integrator, amplitude not updated. When the carrier returns they start as after an enable.
     - ``tcd_hold`` (integrators and word held, first errors within plus or minus 1 after the return, every bit right under
       the new lock), ``tc_carrier_loss``
   * - 34
     - Paths in rbx_tcd failed before repair by logic depth: the range compares through the run enable to every loop
       register (among them the Costas amplitude filter), the variable shift, rounding and wide sums of the loop filter in
       one clock each, the Eb/N0 difference and its log scaling, and the symbol NCO carry into the wide dump accumulators.
     - medium
     - The run enable is registered. The loop filter shifts in one clock and adds the round-up bit in the next, and splits
       its 66-bit sums in two halves over two clocks, still on one multiplier per loop (new word 19 clocks after the dump,
       soft bit at 8). The Eb/N0 difference is split and its scaling takes two more clocks, and the symbol NCO wrap is
       registered before it closes a dump.
     - ``tcd_loop`` (bit exact against the model), every ``tcd_*`` and ``tc_*`` test, and the synthesis of the unit
   * - 35
     - ``tcd_commit`` allowed a commit to wait at most 2000 clocks, but symbol starts fall on 1 Msps samples and lie up to
       63 clocks more than a symbol apart, so a correct commit could fail it.
     - low
     - The test now requires that the commit takes the first symbol start after the request, which is what the
       specification says.
     - ``tcd_commit``
   * - 36
     - With bit lock waiting for the DTTL, ``tc_4bps_2k`` and ``tc_4bps_64k`` could no longer check bit lock within
       0.5 s at 4 bit/s, where a DTTL pulls in over minutes.
     - low
     - The tests check STATE.SC_PASS, the subcarrier lock test that bit lock alone stood for, with the same limit.
       Bit lock at 4 bit/s is checked by ``tcd_lock_4`` (outside CI) from an aligned start.
     - ``tc_4bps_2k``, ``tc_4bps_64k``, ``tcd_lock_4``
   * - 37
     - Transparent build at 2 Mchip/s: the delay was 0.125 clock (1.96 ns) short of the nominal at zero Doppler and moved
       by about 0.15 clock to plus or minus 200 kHz. Probes at each step and a model place it ahead of the CORDIC. The
       angle of 8 Msps samples of the band-limited signal draws each chip edge toward the nearest sample, and at zero
       Doppler every edge keeps one arrival phase. It swings from -1.98 to +2.00 ns over one sample, and Doppler averages
       it out.
     - medium
     - No design change. A longer HB2 does not reduce it (31 to 95 taps gave the same swing in the model), and the linear Q
       would distort a ranging tone. The nominal is now derived from the stated group delays in the specification, and
       equals the mean over one sample of arrival phase within 0.01 ns.
     - ``transp_arrival_sweep`` and ``transp_probe_*`` in ``make transp-delay-full``, ``transp_delay_*_2m``
   * - 38
     - Transparent build at 100 kchip/s with a 300 Hz carrier tracking set: the loop follows the low-frequency part of the
       ranging modulation, which reaches the downlink with the code and advanced the delay by 3.8 ns at +200 kHz and
       5.4 ns at zero Doppler (8 M clock records). A 256-chip record could not show it.
     - medium
     - The specification limits the tracking set to 100 Hz below 300 kchip/s (1.2 ns at plus or minus 200 kHz, 2.96 ns at
       zero Doppler, still a miss there), and a 0.5 s record resolves the mean to 0.07 to 0.15 ns.
     - ``transp_short_0_100k`` (2 M clocks, 9 ns bound), ``transp_long_*_100k`` in ``make transp-delay-full``
   * - 39
     - The transparent path's CORDIC was fully unrolled, 16 stages of x, y and angle registers for one vector every 8
       clocks. rbx_rgen took 20,627 cells (3,111 flops) in the transparent build.
     - low
     - A time-shared CORDIC: a ring of two registers with one rotation a clock holds two vectors 8 clocks apart, with the
       same arithmetic and latency. rbx_rgen is now 16,526 cells (2,179 flops) by ``make synth-transp``, with no failing
       path in the unit. Two rotations a clock on one register were tried first and failed 64 MHz by 2.6 ns.
     - ``cordic_random`` (inputs 8 clocks apart, ``rbx_cordic_chk`` bound), ``rgen_transp``, ``transp_delay_*``,
       ``transp_filter``, ``transp_sfdr``
   * - 40
     - Before repair, with ideal clocks, paths of 41 to 79 cells failed 64 MHz by up to 3.8 ns at the slow corner by their
       logic depth: the DC removal of rbx_ddc, the AGC's word iteration, gain and detector sum, the acquisition peak
       search, the code acquisition ratio multiplier, the code generator's chip end, the measurement latch's cycle count,
       and the DLL's loop filter and correlator sums.
     - medium
     - Each was restructured or pipelined with the same results clock for clock where the interface states a timing: one
       carry chain in the DC removal loop, registered limits and carry-select sums in the AGC, a four-stage multiplier
       form, a registered APB request decode, the DLL loop filter on a narrower multiplier with its sums in halves (F 14
       clocks after the dump, the dump one clock later). ``make synth`` now reports the logic depth of each failing
       group. None of these groups failed in the synthesis run after its change, but a later run of the whole block showed
       two endpoints of rbx_acq and one of rbx_racq failing again by small margins, as the synthesis varies from run to run.
     - ``make synth``, the unit tests of each unit (``ddc_dcround`` checks the DC removal bit for bit), ``rdll_track``,
       ``rdll_jitter_q``, ``rdll_jitter_h``, ``rng_delay_*``, ``regs_*``, the reset tests
   * - 41
     - The hand-over sequencer steps K1 by more than four when the pull-in set lies outside a quarter of to 4^8 times the
       tracking set: about 2^27 on the first step for a far wider pull-in set, and the ratio of the two on the last step
       for a tracking set wider than the pull-in set.
     - low
     - At first no design change, only the range of the two sets in the specification. The register file now refuses a
       commit outside it (row 47).
     - ``cpll_seq`` proof in ``make formal`` (every step at most four and only at a dump boundary, within that range)
   * - 42
     - Two commits of M, N or the turnaround mode less than 25 clocks apart can leave the held apply without a ratio
       result, so ``xnco_exact`` returns 25 clocks after the last commit instead of on the first apply.
     - low
     - The turnaround unit counts the clocks since the waiting word arrived and takes no commit that reruns the divider
       from 56 clocks on, when its result could no longer come within the carrier loop's 32-clock hold. Such a commit is taken on the clock
       after the apply, which loads the earlier commit's result, and is exact 25 clocks later.
     - ``xnco_commits`` (pairs of M/N and mode commits 1 to 30 clocks apart, on a waiting, a new and a held word, with
       the turnaround checker), the top-level tests ``xnco_pairs_track``, ``xnco_pairs_held``, ``xnco_apply_limit``,
       ``xnco_random`` and ``xnco_random_words`` (commit pairs, triples and random streams with the bound checker and a
       model of the downlink NCO), ``xnco_return`` proof in ``make formal`` (commits at any clock since row 44)
   * - 43
     - A new carrier word that arrived while the divider worked on the word in use after a commit (possible 2 clocks after
       a held apply) restarted it, so the unit was not exact 26 clocks after the commit but only from that word's apply.
       Seen as failures of ``xnco_exact`` with some seeds, together with a fault of the test itself: its carrier
       stand-in could issue a word before the previous held apply, which the carrier loop never does.
     - low
     - The new word waits for the running result, which is loaded first, and its own run then starts at most 23 clocks
       late and is ready before its apply. The test's stand-in now waits for the apply before it issues a word.
     - ``xnco_commits`` (a new word between two commits), ``xnco_exact`` and its seeded runs ``xnco_exact_seed2``,
       ``xnco_exact_seed4`` and ``xnco_exact_seed5``, ``xnco`` and ``xnco_return`` proofs
   * - 44
     - A disabled turnaround NCO counted as idle and took a commit at any clock. A commit that cleared EN late in a
       held apply released the apply, and a commit into coherent mode one clock later was taken at once, 56 clocks or
       more after the word. Its divider run could not end before the apply came at its 32-clock limit, so that apply
       had no q and r and ``xnco_exact`` returned only 25 clocks after the commit. The return proof found it once its
       commit spacing was dropped. Through the register file the second commit comes at least four clocks after the
       first take (a shadow write and a COMMIT write), after the released apply, so we expect no test of the block to
       reach it. That is reasoned, not proved.
     - low
     - The active copy of every unit has a ``defer`` input that holds the acknowledge whatever the idle rule says, and
       every unit but the turnaround NCO ties it low. The turnaround NCO defers every commit on an apply clock and a
       commit that reruns the divider from 56 clocks after the word until the apply, enabled or not (rows T6, T7 and
       T10 of the turnaround table).
     - ``xnco_commits`` (a commit that clears EN 56 to 62 clocks after the word in a held apply, then one into coherent
       mode 1 to 6 clocks later; the release RTL fails at one clock), ``xnco_return`` proof without commit spacing,
       ``commit`` proof (the reload rule that the return proof assumes)
   * - 45
     - The Verilator run of ``xnco_random_long`` stopped where a shadow write of M in the clock after a commit's take
       was refused. A commit of a new M and N, taken 42 clocks after a word, held that word's apply to 25 clocks after
       the take. The next commit of the burst, pending 66 clocks after the word, was deferred past that apply and taken
       in the clock after it (802,161), as the turnaround table asks. The test took it as taken a clock earlier, from
       its own model of the applies, which counts an apply as either of two clocks. The register file clears the pending
       bit on the acknowledge edge, as the specification says, so the refusal was right and the test was wrong.
     - low
     - The top-level commit tests read the take of every commit from the turnaround NCO's acknowledge and check that it
       is the clock after the access or the clock after an apply. The unit commit test checks the same rule for every
       commit that waits.
     - ``xnco_random_long`` in both engines (``make test-long``), ``xnco_random``, ``xnco_random_words``,
       ``xnco_pairs_track``, ``xnco_pairs_held``, ``xnco_apply_limit``, ``xnco_commits``, and the ``commit`` proof
       (pending falls on the edge of the acknowledge)
   * - 46
     - A hand-over settling count (HANDOVER.SETTLE) below 16 lets the loop step while the set in use still rings, and
       the narrower set inherits its rate error. With 4 the loop kept a phase error near 0.8 rad on its tracking set and
       lost lock in the transparent tests.
     - medium
     - The register file refuses a HANDOVER write with SETTLE below 16 with PSLVERR and keeps the old value. The reset
       value, 16, is the smallest count accepted.
     - ``regs_limits`` (every SETTLE from 0 to 15 refused, with and without the upper bits set, and 16, 17 and 255
       accepted), ``regs_transp`` and ``regs_cmdrx`` (the same in the other builds), ``regs_random`` against the
       testbench's register model
   * - 47
     - The register description left the K1 ratio of the two sets to software, so a commit with a pull-in set more than
       4^8 times the tracking set, or a tracking set more than four times the pull-in set, gave a hand-over step above
       four (row 41).
     - medium
     - A COMMIT write that requests the carrier group is refused with PSLVERR unless the shadow's K1 pair satisfies
       K1_track / 4 <= K1_wide <= 4^8 K1_track, both limits included, or both K1 are zero. The pair is checked at the
       COMMIT rather than at the writes of the two words, so they can be written in any order, and a refused COMMIT
       makes no group pending. The hand-over proof assumes exactly this range.
     - ``regs_limits`` (pairs at each limit and one mantissa step beyond it, zero pairs, the extreme shifts, both write
       orders, a COMMIT of two groups, and 400 random pairs around the limits checked against the exact ratio),
       ``regs_transp``, ``regs_cmdrx``, ``regs_random``, the ``cpll_seq`` proof in ``make formal`` and
       ``cpll_seq_props``
   * - 48
     - Mutant M48 (the range-clock bit default) survived, because it shows only with RCLK 6 or 7. The register
       description gave the field's range as 0 to 5, but the register file accepted 6 and 7.
     - low
     - The register file refuses a ranging DLL CTRL write with RCLK 6 or 7 with PSLVERR and keeps the old value, so
       the code generator is never given those indices. M48 is proved equivalent for every index it can be given.
     - ``regs_limits`` (RCLK 0 to 7 in the regenerative build), ``make mutants-equiv`` (M48)
   * - 49
     - The transparent build took the angle of each 8 Msps wipe-off sample. The down-converter's band limit makes that
       angle draw each chip edge toward the nearest sample, so at zero Doppler the delay swung by plus or minus 1.99 ns
       with the arrival phase at 2 Mchip/s. At 100 kchip/s the carrier loop's advance of 1.2 ns with the 100 Hz tracking
       set added to it, and the 0.5 s record at zero Doppler was 2.96 ns short of the nominal, past the 2 ns target.
     - high
     - The wipe-off I/Q is interpolated by 4 in two halfbands, four time-shared CORDICs take the angle at 32 Msps, and
       two halfbands decimate the phase back to 8 Msps ahead of the turnaround filter. The unit's delay became 448
       clocks and the nominal 592.5 clocks. The specification now asks for a tracking set of 50 Hz or narrower below
       300 kchip/s.
     - ``rgen_transp``, and in ``make transp-delay-full`` ``transp_arrival_sweep``, ``transp_arrival_sweep_100k``,
       ``transp_long_*_100k`` and ``transp_delay_*``

Second uplink channel
---------------------

The plan for a second uplink channel was reviewed the same way before its design began (rows 50 to 53), and the
channel was then built with those fixes. Rows 54 to 59 are the faults that its own tests and benches found while it was
built, and rows 60 to 62 those found while it was closed (proofs, mutants, figures on channel 1). Rows 60 and 62 were
not fixed in release 1.1 and are fixed now, together with row 63, a fault of release 1.1's channel reset.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - Both channels locked at d = 3, and the reference moves to channel 1 twenty clocks after channel 1 made a new word.
       Dividing the word in use and loading on channel 1's next apply, which loads the newer word, leaves the turnaround
       relation off by M times the word step in every clock for 64 clocks under a 10 kHz/s ramp. Dividing the newest word
       leaves 28 of the 48 clocks that the division needs, while the divider may still run for the old reference or a
       pending M and N commit.
     - high
     - A switch abandons any division in flight and keeps q and r, so the downlink phase and frequency stay continuous.
       The divider takes the new reference's first word made after the switch, with a pending M and N commit, and loads
       on that word's apply. The word in use is divided only when the new reference makes no words.
     - ``xnco_switch`` (the turnaround unit with the selection logic, a switch at every clock offset 0 to 63 from each
       channel's word and apply at d = 3 and sampled offsets at d = 13, with and without a pending M and N commit, the
       relation checked from the first load after each switch), ``dual_switch_rows``, ``dual_fixed_switch``,
       ``dual_fade_switch``, the induction proofs ``xnco_switch_step`` (the relation against the new reference from the
       first load, full width) and ``xnco_switch_return`` (rows T12 to T16), and the bounded ``xnco_switch`` (64
       clocks). The bounded run over two update intervals (``xnco_switch_relation``, 182 clocks) did not finish.
   * - 51
     - Automatic policy with channel 0 preferred and antenna 0 blocked at start-up. Channel 1 locks first, but a rule
       that moves the reference only when the reference loses lock never fires, so the downlink follows an unlocked
       NCO. Read as a level rule instead, the preference pulls the reference back whenever channel 0 relocks.
     - high
     - One rule in every clock: when the reference is not in lock and the other channel is, the reference moves, and
       otherwise it stays. The preferred channel decides only when the policy takes effect with both channels or
       neither in lock.
     - ``dual_startup_blocked``, ``dual_both_loss``, ``dual_relock_stays``, ``refsel_rules``, the rule checker
       ``rbx_refsel_chk`` in every top-level test with two channels, and the ``refsel`` proof.
   * - 52
     - A channel reset while its stream offers a soft bit under backpressure drops TVALID without a handshake and cuts
       the serial clock short.
     - medium
     - The stream output register and the serial output stage stay outside the channel reset, so the offered beat and
       the serial bit complete before the outputs go low. The FIFO behind them is flushed.
     - ``dual_chan_reset`` (both channels reset with TVALID high and TREADY low, AXI4-Stream assertions on, the
       handshake in the first clock after the release and channel 1's COMMIT in the access after it, because the
       APB setup phase takes that clock), ``tcd_chan_reset``, ``tcd_release_mid_bit``, ``tcd_out_hold_sweep``,
       ``rx_hold``, and the ``tcd_out_hold`` and ``tcd_out_release`` proofs.
   * - 53
     - After an automatic switch and a relock of the preferred channel, a commit of the coherent mode or of M and N
       retakes the unchanged policy, and the reference returns to channel 0 uninvited.
     - medium
     - The policy is a commit group of its own, and only its commit reruns the selection.
     - ``dual_commits_after_switch``.
   * - 54
     - The channel reset of the active reference, also with one channel. The reference's NCO phase drops to zero in
       the first held clock while EXACT is high, so the turnaround checker fails, and a word left waiting defers
       rerun commits until the channel makes a new word.
     - high
     - The first clock of a channel reset of the active reference is one more switch cause (row T16 of the turnaround
       table), with EXACT masked in that clock.
     - ``dual_commits_after_switch``, ``dual_chan_reset``.
   * - 55
     - A word that the new reference made before a switch is applied after the switch's division has started. The
       word in use changes under the division, and the stale result is loaded (found by a random bench of two
       carrier NCOs before the design was merged).
     - high
     - Such an apply, the only one with no word waiting, starts the switch again.
     - ``xnco_switch`` (an older word applied during and after the division).
   * - 56
     - Ranging with the automatic policy, the reference fades. The lock that the code DLL sees is the old reference's,
       low in the decision clock, so the DLL leaves code tracking at every automatic switch.
     - high
     - The ranging units see the lock of the reference of the next clock, which under the automatic rule is the
       new reference's, in lock.
     - ``dual_fade_switch``.
   * - 57
     - A fixed-policy commit names a channel held in reset. EXACT was masked for the whole hold, so it never rose,
       against row T14.
     - low
     - EXACT is masked only in the first held clock of the reference. The held channel's word in use (zero) is divided
       and loaded as T14 says.
     - ``dual_switch_rows``.
   * - 58
     - A serial bit that finishes under a channel reset dropped ``tc_bit`` on the same edge as ``tc_clk`` fell, where
       the command decoder sees a change of the bit with its clock.
     - medium
     - ``tc_bit`` stays for one clock after the finishing fall, as in normal running.
     - ``dual_chan_reset``, ``tcd_chan_reset``.
   * - 59
     - An M and N commit waiting for a switch sets r to zero from its take to the load, while the table said that q and
       r stay.
     - low
     - Kept in the RTL, because the remainder must stay below the new N. The specification now says that every rerun
       commit sets r to zero at its take, so until the load the downlink advances by q alone with EXACT low.
     - ``xnco_switch``.
   * - 60
     - A channel is released while its last serial bit still finishes, and ``out_en``, low in the first clock after
       the release, cuts that bit. The output stage still counts it as clocked, so a bit decided after the release
       finishes at the next channel reset on the phase lengths of an earlier bit (the old rate, if the rate was
       committed while the channel was held), where it should go low at once (found by the proof of the outputs
       under a channel reset).
     - low
     - Fixed. A bit whose ``tc_clk`` is high at the release finishes on its timing and clears the count, a bit that
       has not risen is dropped, so no clock is cut short, and the interface specification, section Channel reset,
       states the rule.
     - ``tcd_out_hold`` and ``tcd_out_release`` (both pass), ``tcd_release_mid_bit``, ``tcd_out_hold_sweep``.
   * - 61
     - Channel 0 is the reference and channel 1 stops making samples (held in reset). A reference multiplexer that
       took the valid strobe of the wrong channel passed every two-channel top-level test, because both channels make
       their samples on the same clocks and the DLL coasts through the gap on its carrier aid (mutant M150).
     - medium
     - The RTL was right. A test now holds channel 1 for 65,536 clocks while channel 0 carries ranging, and counts the
       samples that reach the ranging units.
     - ``dual_hold_other``.
   * - 62
     - Ranging at 2 Mchip/s and zero Doppler, reference on channel 1 after a switch, channel 1's antenna 3 ns further
       along the path (a release 1.0 fault that the switch tests showed). The mean turnaround delay is 3.9 ns over the
       nominal plus the path, and a sub-clock path on channel 0 alone moves it by +4.3 to -5.9 ns. At -200 and
       +200 kHz the same switch reads -0.08 and -0.12 ns.
     - high
     - Fixed. The regeneration put each chip edge in one interpolated sample, and the PM of that step on the real
       fs/4 carrier folds an image back around the carrier, which moved the edge that a receiver sees by up to half a
       clock with the sub-clock edge position and the carrier phase. Each edge is now the integral of a raised-cosine
       pulse over 12 clocks from a table, placed to 2^-12 clock. The NumPy model puts the edge's share within
       0.04 ns at every arrival and carrier phase from 0.1 to 1.5 rad, and the nominal delay grew to 158.5 clocks.
     - ``make rgen-edge-model``, ``rgen`` and ``rgen_props`` (unit), the ``rgen`` proof, ``rng_arrival_*``,
       ``rng_delay_sub_*`` and ``rng_phase_sweep``, ``dual_fade_switch_0`` and ``dual_fade_switch_0_q``, and in
       ``make rng-delay-full`` the sweeps of 32 arrival phases at two carrier phases and two chip rates.
   * - 63
     - The channel reset net was the AND of the core reset and the channel's hold flop. It can glitch when both
       change on one edge, and ``tc_clk`` showed a runt of 17 clocks at 32 kbit/s when a first bit's clock rose on
       the edge that set the hold.
     - medium
     - The channel reset net is the output of a flop in a reset wrapper (``rbx_chan_rst``), cleared by the core
       reset and otherwise clocked from the bit, which releases one clock after the core reset. ``tc_bit`` and
       ``tc_clk`` are plain flops, every ``tc_clk`` phase lasts at least half a symbol, and a bit that has risen
       always finishes.
     - ``tcd_out_hold`` (proof of the pulse widths and the reset flop), ``tcd_out_hold_sweep`` (a hold at each of
       40 clocks of a bit, released 1 to 42 clocks later), ``rx_hold``, ``dual_hold_offsets``,
       ``dual_chan_reset``.

Suppressed-carrier telecommand, regenerated chip edge and channel reset
-----------------------------------------------------------------------

The plan for suppressed-carrier telecommand, the band-limited chip edge and the channel reset flop was reviewed the
same way before their design began. It found no fault in the chip edge (a raised-cosine step over 8 clocks has a
null at fs/2), and the model later took the step to 12 clocks (row 62). Only the channel reset (row 65) is built.
The suppressed-carrier mode is specified and modelled, and of its RTL only the front end of ``rbx_sctc`` exists, so
rows 64 and 66 to 68 name the model runs and unit benches that cover them so far and the tests still to be written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64
     - QPSK at 1 Msym/s, roll-off 0.35, 6.8 dB Eb/N0, carrier at +200 kHz, fourth power after a fixed plus or minus
       250 kHz prefilter. The prefilter cuts the parts whose fourth power makes the line, which sinks into the noise,
       so only QPSK up to about 125 ksym/s is found across plus or minus 200 kHz.
     - high
     - The prefilter passes 200 kHz + (1 + roll-off) Rs / 2 from three steps chosen from the symbol word, and the
       power is taken at a rate at which it does not fold onto the line. The model also showed 64 ksym/s QPSK found
       in at most 3% of searches near plus or minus 200 kHz, so QPSK starts at 180 ksym/s.
     - ``make sctc-model`` (detection 1.000 at 250 ksym/s and 1 Msym/s for every carrier, 0.000 with the fixed
       prefilter). Not built: the top-level acquisition tests at 6.8 dB.
   * - 65
     - The channel reset becomes a flop set by the core reset. The core reset ends, every unit takes its one-clock
       load, but the channel flop still holds the units in reset during the load, so both channels start disabled
       while the registers show them committed, and no later load comes.
     - high
     - Each channel's units load on the first clock after the channel's own reset net releases, whether the core
       reset or the bit released it, never on the core's reload pulse.
     - ``dual_reset_relock`` (rst_n alone in mid-traffic, then a release of channel 1's bit, both channels relock and
       deliver commands with no commit), ``rx_hold``.
   * - 66
     - k checked against the symbol word on each shadow write. From 1 Msym/s (k 0) to 16 ksym/s (k 6), writing either
       first mismatches the other, so both writes are refused, and checking k alone lets the word move octaves under
       a stale k.
     - high
     - k is no register field. The unit derives it from the committed symbol word by six constants, and the word and
       the modulation are checked as a pair when the commit bit is written.
     - ``sctc_krate`` (k at words on either side of every band edge). Not built: the register check and its test.
   * - 67
     - 1 Msym/s, k 0, the Farrow going from 8 to 4 samples a symbol. Noise from 3.25 to 4 MHz folds onto the signal,
       and the matched filter's noise rises by up to 1.8 dB.
     - high
     - A fixed 19-tap low-pass FIR (passband to 0.19, stopband from 0.40 of its input rate, shift-and-add) sits
       before the Farrow.
     - ``make sctc-model`` (1.86 dB without the FIR, 0.01 dB with it), ``sctc_lpf`` (taps and response). Not built:
       the loss at BER 1e-3.
   * - 68
     - A programmed 999,900 sym/s selects k 1 with a ratio of 4.0004, and a received rate 200 ppm fast needs more than
       one interpolator output per input, so timing never locks. The same happens below every band edge.
     - medium
     - The bands carry a margin, 4.0016 < r <= 8.0032.
     - ``sctc_krate``. Not built: timing lock at words just inside each band edge, 200 ppm fast and slow.

Faults found on release 1.1
---------------------------

Rows 69 to 76 are faults found on the release 1.1 tree after it was closed, by cases worked through the
specification in the same way. Each fix is built, and each design fault has a test that failed before it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 69
     - Carrier locked first, then a command at 32 kbit/s with the 1 percent acquisition DTTL. The DTTL's amplitude
       was loaded from noise, its first errors saturate at 128 amplitudes, and DTTL_K1 times 128 exceeds the nominal
       word, so the word is clamped to zero. The symbol NCO then makes no symbol and the DTTL, which updates only at
       symbols, never moves it again.
     - high
     - Each loop limits its proportional term to floor(F0 / 4) and its integrator to floor(F0 / 128), so the NCO
       word stays within floor(F0 / 4) + floor(F0 / 128) + 2 LSB of F0 plus the aid (specification, Start-up and
       carrier drop).
     - ``tcd_late_signal``, ``tc_late_start``
   * - 70
     - One-symbol lock windows declare bit lock on the bare carrier, then the command starts. Its first errors,
       normalized by an amplitude that followed the noise, run the loops at up to 128 times their gain, the
       proportional term sits at its limit and the symbol clock runs 25 percent fast while ``tc_lock`` is high, so
       ``tc_bit`` is stable only about 760 clocks before the rise of ``tc_clk``.
     - high
     - A full dump whose start value exceeds four times the amplitude estimate drops its update and restarts the
       amplitude, which the next full dump loads, as after EN. This holds for both loops.
     - ``tcd_lock_before_signal``, ``tc_false_lock_start``, ``tc_false_lock_wait``
   * - 71
     - A carrier word every 64 clocks at d = 3: STATE.READY of the turnaround NCO stays set after the apply that
       loaded q and r, and after a reference switch BUSY shows the abandoned division and READY its result, which is
       never loaded.
     - low
     - BUSY and READY are masked by a flag that a division started in coherent mode sets and the load, a switch, a
       hold and leaving coherent mode clear.
     - ``xnco_status_word``, ``xnco_status_switch``, ``xnco_status``, ``xnco_switch_status``
   * - 72
     - A composite of three components with components 3 to 5 at length 0. Their fold bins are read, added to and
       written back on every chip and never restarted, so they sum from the RAM's power-up contents without bound and
       saturate in code lock.
     - medium
     - Components of length 0 or 1 are never read or written, and a length change or an out-of-range fold restarts
       the window.
     - ``racq_bins``, ``rng_fold_bins``
   * - 73
     - STEP 0x1758 and INIT 200 with the AGC frozen: TOTAL_GAIN reads 200 x 15882, because the dB-to-log2 constant
       was 87083 instead of the nearest 19-bit value 87082.
     - low
     - The constant is 87082.
     - ``agc_convert``, ``agc_constant``
   * - 74
     - The serial-output checker bound each ``tc_clk`` phase by 99 percent of the committed half period, which the
       acquisition DTTL passes, and exempted only cuts by a commit, not by the reload after ``presetn``. It stopped
       legal runs.
     - medium
     - The checker bounds each phase by the floors of the committed rate (section Serial output), checks the exact
       half periods against the symbol word in use, and accepts a cut by EN or by the reload after ``presetn`` that
       leaves both pins low.
     - ``tc_serial_rule``, ``tc_serial_presetn``
   * - 75
     - A COMMIT in the access clock before ``presetn`` takes the register file: the unit's acknowledge reads
       ``cfg_pending`` before the clear of the pending flop arrives, because paths through clear pins were not timed,
       and its active copy can take a mix of words. A status read in the first clock of a core reset and the channel
       reset into the turnaround and ranging units are paths of the same kind.
     - high
     - Logic of one domain reads the other domain's registers through flops that copy the synchronizers' second
       stages (``core_live``, ``apb_live``), and each channel's outputs are masked with its hold flop. The layout
       times paths through preset and clear arcs from placement on, and only the both-pins-low power-up term and a
       domain's reset into registers it holds itself are cut, each with its reason in the constraints.
     - reset-arc sections of the sign-off report in ``make pnr-BUILD``
   * - 76
     - Sign-off reported hold only at the fast corner and setup only at the slow corner, for the path groups and the
       ports. A short input path (``adc_data`` with a minimum input delay of 1.0 ns) is tightest for hold at the slow
       corner.
     - medium
     - The report gives and the layout summary judges setup and hold at both corners, for the groups and every port.
     - ``make pnr-BUILD`` of each build
   * - 77
     - ``tc_clk`` followed the halves of the DTTL's symbol clock. While bit lock was high on noise, one DTTL update
       moved the next symbol by up to about 10 percent, so ``tc_bit`` kept as little as 873 clocks of setup (896
       needed at 32 kbit/s) and, in one run, 953 clocks of hold (960 needed).
     - high
     - The serial stage holds each edge of ``tc_clk`` until a floor measured with the committed SYM_FREQ word has
       passed, 115/128 of half a nominal symbol from the take of a bit to the rise and 123/128 from the rise to the
       fall, also under a channel-reset hold. A bit decided while an edge is held does not enter the outputs.
     - ``tc_noise_lock_s1``, ``tc_noise_lock_s18``, ``tc_noise_lock_s21``, ``tc_noise_lock_ch1_s1``,
       ``tcd_noise_lock``, ``tcd_out_floor``, ``tcd_out_floor_hold``, ``make formal`` (``tcd_out_hold``,
       ``tcd_out_hold_free``)
