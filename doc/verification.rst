Verification plan
=================

The block is verified by self-checking simulation at two levels. Unit benches drive one unit (or a small group) through its
ports and check it against a model written from the specification. The top-level testbench drives ``rbx_top`` through its
ports only: an APB master for the registers, an uplink generator behind an ADC model that applies the VGA word with its delay,
a DAC monitor that demodulates the downlink, a telemetry source, a telecommand sink with random backpressure and a PPS model.
Expected values come from the reference model in SystemVerilog reals (``dv/tb/rbx_ref_model.sv``) or from an independent model
inside the bench, never from the design. The uplink generator and the carrier reference loop are cross-checked against a NumPy
model (``make model-check``), which also gives the theory curves.

Every test runs in the simulator with the design under test in a random two-state start state and in Verilator with random
register initialization, both with assertions on, and passes only when it prints ``TEST PASSED`` and the run exits cleanly.
Each test has a cycle watchdog. Assertions sit in bound checkers in ``dv/chk/`` and in the unit folders: the exact M/N relation
(``rbx_turnaround_chk``), no saturation event while the carrier is locked (``rbx_sat_chk``), the APB protocol
(``rbx_apb_chk``), the commit handshake (``rbx_regs_chk``), the status words of every register group equal to
the read path's reset constants whenever the group's live flop is low (``rbx_stat_reset_chk``, top level), the
reset controller's live flops equal to a model of the core and channel reset nets on every edge
(``rbx_live_chk``, top level), the carrier loop's apply timing and reset quiet (``rbx_cpll_chk``),
no regenerated chip gained or lost in code lock (``rbx_rgen_chk``, bound in the regeneration unit test and at the
top level, where every test adds its failures to the verdict), and the telecommand outputs of each channel at the
top-level ports (``rbx_tc_serial_chk``). That checker follows the symbol word in use, status words 35 and 36 of the
channel's demodulator, through a tap bound in ``rbx_tcd`` (``rbx_tc_word_tap``). Every low phase of ``tc_clk``, from
the last change of ``tc_bit`` to the rise, must last at least ceil(115 x 2^32 / F0) clocks and every high phase at
least ceil(123 x 2^32 / F0), with F0 the faster of the last two committed SYM_FREQ words, and this holds under holds
too. Outside holds, restarts, cuts and phases that a floor held, each phase must be exactly a
half of the symbol clock, that is the words added over it must come to half a turn within two words (beyond whole
turns for a low phase). Only a commit that clears EN and the reload after ``presetn`` may cut a high phase, and both
must leave ``tc_clk`` and ``tc_bit`` low. The checker also asserts that ``tc_bit`` changes only while ``tc_clk`` is
low and is stable for the times of the interface specification around each rising edge, scaled from the committed
rate, and that ``tc_tvalid`` never falls and ``tc_tdata`` never changes while a beat waits for ``tc_tready``. It
counts the phases it checked, which the channel reset tests compare with the command decoder.

The statistical targets need seconds of signal. The carrier phase error is therefore measured on a bench of ``rbx_cpll`` fed
at 8 Msps with the generator's baseband through a model of the DDC response. ``make test`` runs it at a short length, where
it is also compared with a floating-point loop on the same noise, and ``make bench-cpll`` runs the full length. The top level
repeats the measurement at a short length (``phase_err_short``). The DLL code jitter is measured the same way, on a
bench of ``rbx_rdll`` with ``rbx_rgen`` and again at the top level (``rng_jitter_top``).

Top-level test groups
---------------------

``tb_top`` holds the models and the common tasks. Every group of top-level tests sits in an
```ifdef RBX_<GROUP>_TESTS`` block of ``tb_top.sv`` and is built from a file list of its own that defines the
macro: the base tests from ``dv/tb/top_files.f`` (``RBX_BASE_TESTS``), the acquisition and review tests from
``dv/tb/top_acq_files.f`` (``RBX_ACQ_TESTS``), the ranging tests from ``dv/tb/top_rng_files.f``
(``RBX_RNG_TESTS``), and so on. A build therefore compiles the tests of its own group only, while every task
stays visible to every group. Each file list names the same testbench files, including every checker that
``dv/chk/rbx_top_bind.sv`` binds, and a line of ``dv/tests/tests.list`` names the file list of the test's
group.

Verilator inlines a task at every place it is called, and it turns each process into one function of the
generated C++. When one process called every test, that single function grew with the sum of all tests, and
compiling it took most of a build that ran past ten minutes (past forty with the ranging tests). Every test
therefore starts from a process of its own, written as one line of the group's block:

.. code-block:: systemverilog

   `RBX_TEST("rng_wrap", test_rng_wrap())
   `RBX_TEST_IF(rng_delay_point(test_name), test_rng_delay(rng_point_doppler_hz, rng_point_rate))

The process waits until the test name is read, runs the call when the name matches and ends the test. The
second form serves a family of names that share one task with different arguments. Its match function sets
the arguments, so the task is called from one place only, because every extra call site copies the whole
test. A name that no process claims falls through to the case statement of the selection block, where a
group may still list tests as case items, and a name that nothing matches fails.

The same copying makes a task that many tests call expensive. The register accesses (``reg_write``,
``reg_read`` and the tasks built on them), ``cpll_write``, ``wait_lock``, ``rng_start`` and
``rng_measure_delay`` therefore hand their arguments to a process of their own and wait for it, so their
bodies are compiled once. A group that adds a heavy task shared by several of its tests can do the same.

Most of a top-level build is the design and the testbench, not the tests. In Verilator the groups of one RTL
build therefore share one build, compiled from the union of their file lists, as ``dv/tests/vlt_builds.list``
says: one for the six regenerative groups and one for the two command-receiver groups. The simulator still runs
each group from its own list, because it seeds the random state of each process in the order of declaration, so
a shared list would change the stimulus of every test. A new group joins the shared build of its RTL build by a
name on that line. The two-channel regenerative groups share a third build. The reference switch and channel reset
tests sit in ``RBX_SWITCH_TESTS``, built with two channels from ``dv/tb/top_switch_files.f`` (regenerative, in that
shared build) and ``dv/tb/top_switch_cmdrx_files.f`` (command receiver), and in ``RBX_SWITCH_TRANSP_TESTS`` from
``dv/tb/top_switch_transp_files.f``.

Two uplink channels
^^^^^^^^^^^^^^^^^^^

``tb_top`` takes the channel count from ``RBX_CHANNELS`` (1 when the macro is not set) and passes it to
``rbx_top``, the uplink generator and the reference model. Channel 1's ports are always connected: a second
ADC model feeds ``adc1_data`` from the generator's second antenna and applies ``agc1_gain``, and a second
telecommand sink (``u_tc1``) takes ``tc1_*`` with its own random backpressure and the same stream rules and
decoder as channel 0's. With one channel the testbench fails any test in which a channel-1 output leaves zero.

The generator makes one transmitted signal and receives it on two antennas. Each receive path has its own
delay, interpolated between samples so that a fraction of a clock is allowed, its own carrier phase, a signal
gain in dB that can step or ramp (a fade), an antenna switch that takes the signal away and leaves the noise
(a blocked antenna), and a noise level against the common C/N0 setting. Channel 1's noise comes from a random
stream of its own. The tasks are ``set_path``, ``set_fade``, ``set_antenna`` and ``set_noise``, each with the
channel as its first argument. Channel 0 without any of them gives exactly the samples that the one-channel
generator gave, so every existing test sees the same stimulus.

The register helpers (``cfg_write``, ``stat_read``, ``commit``, ``read_flags``, ``clear_flags`` and the unit
tasks built on them) go to channel 1's pages while ``rx_page`` is 1, so one set of unit tasks serves both
channels. The reference model knows channel 1's pages, block 0xC, CHAN_RESET and ID.CHANNELS. The two-channel
tests sit in the ``RBX_DUAL_TESTS`` group, built with two channels from ``dv/tb/top_dual_files.f`` (regenerative)
and ``dv/tb/top_dual_cmdrx_files.f`` (command receiver), and with one channel from
``dv/tb/top_dual_one_files.f``, which joins the shared regenerative Verilator build.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Test
     - Build
     - Stimulus and checks
   * - ``dual_pages``
     - regenerative, two channels
     - Every word of channel 1's pages against the map: reserved words refused on read and write, configuration
       words at their reset values and read back as written without touching channel 0's, status words equal to
       channel 0's idle ones, read-only words refused on write, IRQ_EN and COMMIT keeping only channel 1's bits.
       ID.CHANNELS reads 2. Block 0xC from reset, POLICY MODE 3 refused, a policy commit on channel 1's COMMIT
       ignored, the automatic policy preferring channel 1 with neither channel in lock moving the reference
       (ACTIVE 1, CHANGES 1, FLAGS.REF_CHANGE and ``irq``), and the fixed policy of channel 0 moving it back.
       Channel 1's carrier loop enabled by its own COMMIT while channel 0 stays idle, its CPLL_LOCK in its own
       FLAGS only, ``irq`` following its IRQ_EN and FLAGS, a pending commit refusing channel 1's shadow writes
       and not channel 0's, and CHAN_RESET bit 1 holding channel 1 (status at reset values, LOCK1 low).
   * - ``dual_pages_one``
     - regenerative, one channel
     - ID.CHANNELS reads 1. Every word with ``paddr[12]`` set and every word of block 0xC refused on read and
       write, with SCRATCH, COMMIT, IRQ_EN and every configuration word of channel 0 unchanged afterwards.
       CHAN_RESET bit 1 reads 0 after writes of 2 and 3.
   * - ``dual_lock_cmd``
     - command receiver, two channels
     - One uplink at 75 dBHz with 32 kbit/s on 64 kHz, channel 1's antenna 4.3 ns further, 2.1 rad on and 1 dB
       weaker. Both channels lock their carrier and bits from their own commits and deliver 300 bits each under
       random backpressure. Both streams and both serial outputs are checked bit for bit against the sent bits,
       with the polarity decided once per lock (one lock, no polarity change, no unchecked bit), bit lock held on
       both, no drop, and BITS of each channel against its decoder.
   * - ``dual_lock_cmd_regen``
     - regenerative, two channels
     - ``dual_lock_cmd`` in the regenerative build.
   * - ``dual_step_20db``
     - command receiver, two channels
     - Both AGCs closed on a weak uplink (72 dBHz, amplitude 0.02) with a fixed noise floor, 150 bits on both
       channels, then channel 1's signal stepped up 20 dB and back down with 250 bits after each step. Bit and
       carrier lock held on both channels through both steps, no TCD_LOSS, CPLL_LOSS or TCD_SAT flag, and every
       bit of both channels on both interfaces as in ``dual_lock_cmd``.
   * - ``dual_startup_blocked``
     - regenerative, two channels
     - The automatic policy preferring channel 0, committed before the carrier loops, with antenna 0 blocked from
       the start. The reference stays on channel 0 while neither is in lock, then moves to channel 1 when it
       locks: the first STATE read after LOCK1 rises shows ACTIVE 1, CHANGES 1, with FLAGS.REF_CHANGE and
       ``irq`` set. 100,000 clocks later nothing has changed and channel 0 is still out of lock.
   * - ``dual_both_loss``
     - regenerative, two channels
     - Both channels in lock on channel 0. Antenna 1 blocked (no change), then antenna 0 (both out of lock, still
       no change and no REF_CHANGE), then antenna 1 returned: the reference moves to channel 1 as it locks
       (ACTIVE 1, CHANGES 1, REF_CHANGE). Antenna 0 returned later: channel 0 relocks and the reference stays.
   * - ``dual_relock_stays``
     - regenerative, two channels
     - Both channels in lock on channel 0, antenna 0 blocked: the reference moves to channel 1 when channel 0
       loses lock (CHANGES 1, REF_CHANGE). Antenna 0 returned: channel 0 relocks and the reference stays on
       channel 1 for 300,000 clocks after that, with both in lock and no further REF_CHANGE.

The two-channel runs were measured with ``make test`` on the tree with channel 1's registers, the reference
selection and the channel reset integrated, pinned to four cores of the shared machine. In the simulator the
eight tests took 164 CPU seconds together, 4 to 31 each. The two-channel regenerative Verilator build took 165 to
250 CPU seconds, ``dual_pages`` 13 and ``dual_startup_blocked`` 17 seconds in it, and ``dual_pages_one`` one second
in the shared regenerative build, which grew from 523 to 609 CPU seconds. CI thus gains about 8 CPU minutes.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Test
     - Simulator (CPU s)
     - Verilator (CPU s)
     - In CI
   * - ``dual_pages``
     - 9
     - 13
     - both engines
   * - ``dual_pages_one``
     - 4
     - 1
     - both engines
   * - ``dual_startup_blocked``
     - 12
     - 17
     - both engines
   * - ``dual_lock_cmd``
     - 23
     - 48
     - simulator
   * - ``dual_lock_cmd_regen``
     - 29
     - 54
     - simulator
   * - ``dual_step_20db``
     - 31
     - 78
     - simulator
   * - ``dual_both_loss``
     - 31
     - 99
     - simulator
   * - ``dual_relock_stays``
     - 25
     - 67
     - simulator

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature or case
     - Tests
   * - common modules
     - ``sincos_error``, ``sincos_sfdr``, ``divu_random``, ``mul_random``, ``fifo_random``, ``ramsp_random``
   * - down-converter response, DC removal
     - ``ddc_response`` (passband ripple and alias rejection of both chains), ``ddc_dcround``
   * - AGC detector, loop, step compensation, dB conversion, 20 dB step
     - ``agc_detector``, ``agc_loop``, ``agc_ddc``, ``agc_convert``, ``agc_step``, ``agc_constant``
   * - FFT acquisition, detection, noise alone, cycle counts
     - ``acq_fft``, ``acq_peak``, ``acq_detect``, ``acq_blocks16``, ``acq_noise``, ``acq_noise_top``
   * - acquisition hand-over and re-acquisition at the top level
     - ``acq_lock_0``, ``acq_lock_p100k``, ``acq_lock_m100k``, ``acq_lock_p195k``, ``acq_lock_m195k``, ``acq_reacquire``
   * - carrier loop lock, ramp, dump change, PM lock, false lock, timeout, commit, amplitude estimate
     - ``cpll_lock_pos``, ``cpll_lock_neg``, ``cpll_dump_change``, ``cpll_pm_lock``, ``cpll_false_lock``,
       ``cpll_acq_handover``, ``cpll_timeout``, ``cpll_commit``, ``cpll_nco_apply``, ``cpll_wipe_dump``,
       ``cpll_amp_shift``
   * - carrier phase-error target, readout, commit on the ramp
     - ``cpll_pll_bl300_snr10`` to ``cpll_pll_bl3000_snr30``, ``cpll_pll_readout_bl300``, ``cpll_pll_readout_bl3000``,
       ``cpll_pll_commit``, ``cpll_uplink_dump``, ``phase_err_short``, and ``phase_err_top`` at full length through the
       AGC (``make bench-top-cpll``)
   * - lock and track across plus or minus 200 kHz, coherent downlink at three ratios
     - ``lock_track_m200k``, ``lock_track_m100k``, ``lock_track_0``, ``lock_track_p100k``, ``lock_track_p200k``
   * - lock under modulation and at low loop SNR
     - ``lock_mod_d3``, ``lock_low_snr``
   * - bandwidth and dump-length commit at the maximum Doppler rate
     - ``bw_commit_ramp``
   * - exact turnaround, coherent and non-coherent switching
     - ``xnco_exact``, ``xnco_commits``, ``coh_switch``
   * - turnaround STATE.BUSY and STATE.READY at every clock of the word cycle, after commits out of coherent mode,
       reference switches 0 to 50 clocks after the old reference's word in both directions, and holds
     - ``xnco_status_word``, ``xnco_status_switch``, ``xnco_status``, ``xnco_switch_status``
   * - reference selection between the uplink channels: fixed and automatic policies, takes on commit and
       reload, events and the change count
     - ``refsel_rules``
   * - downlink modulator, carrier phase from reset, SFDR
     - ``dlmod_model``, ``dlmod_sfdr``, ``dlmod_phase``, ``sfdr_carrier``, ``sfdr_tm``
   * - ranging DLL, code acquisition, regeneration
     - ``rdll_track``, ``racq``, ``racq_bins``, ``rgen``
   * - DLL status words at their register-page positions, tracking 2 Mchip/s with a 250 chip/s rate offset: FREQ
       against the loop's sum of INT and ERROR and against the replica's rate, INT against the offset and its step
       of K2 times ERROR, RECIP against AMPLITUDE, COUNT and the generator phases against the uplink's chips,
       and with the uplink then taken away the weak run in STATE rising by one each update until the
       LOSS_CNT-th returns the DLL to clock tracking
     - ``rdll_status_words``
   * - DLL code jitter at 50 dBHz
     - ``rdll_jitter_q``, ``rdll_jitter_h``, ``rng_jitter_top``, and ``make -C dv/bench/rdll full``
   * - turnaround delay across Doppler, chip rate and arrival phase
     - ``rng_delay_*``, ``rng_phase_sweep`` (the other combinations in ``dv/bench/rdll/full.list``)
   * - turnaround delay at sub-clock arrival phases: the uplink path of channel 0 stepped by a quarter clock
       over one 8 Msps sample at zero Doppler, at 2 Mchip/s and 100 kchip/s and at uplink carrier phases of 0 and
       45 degrees. Every point must lie within 2 ns of the nominal (its delay less the path), with a standard error
       of its mean of at most 0.2 ns from the 16 segment delays of its record. Four points at 2 Mchip/s (a quarter
       and three quarters of a clock, both carrier phases) run in ``make test`` and the 32 of each case in
       ``make rng-delay-full``
     - ``rng_arrival_2m_p0_q1``, ``rng_arrival_2m_p0_q3``, ``rng_arrival_2m_p45_q1``, ``rng_arrival_2m_p45_q3``,
       and in ``make rng-delay-full`` ``rng_arrival_2m_*_g*`` and ``rng_arrival_100k_*_g*``
   * - turnaround delay at every Doppler and chip rate through a path of 0.37 clock, and the regenerated chip
       count (RGEN COUNT_LO) over the recording against the chips the uplink sent. Each read falls at mid-chip of
       the uplink code delayed by the nominal less the regeneration and modulator pipelines, so the count must
       match exactly
     - ``rng_delay_sub_m200k_2m``, ``rng_delay_sub_0_2m``, ``rng_delay_sub_p200k_2m``, and the other
       ``rng_delay_sub_*`` in ``make rng-delay-full``
   * - downlink SFDR with ranging on at 2 Mchip/s and 50 kHz Doppler. The downlink carries the range clock alone,
       so its spectrum is lines at the carrier plus every multiple of 1 MHz. These are masked like the telemetry
       lines of ``sfdr_tm``, and every other bin counts against 75 dBc
     - ``sfdr_ranging``
   * - code acquisition at the top level, noise alone, composite wrap, loss of code lock, coherent switch while
       ranging, fold bins of unused components from a fold RAM preset at its limits
     - ``rng_code_acq``, ``rng_noise``, ``rng_wrap``, ``rng_loss``, ``rng_coh_switch``, ``rng_fold_bins``
   * - DLL frequency and integrator status words, read at their register-page offsets, at 2 Mchip/s and
       -80 kHz with the carrier aid off: the 40-bit word against the uplink code rate, the integrator against
       the code Doppler, the word exactly equal to FREQ + (I + K1 e) 2^-24 in coherent samples, and the mean
       loop frequency over one sweep of the code across an 8 Msps sample
     - ``rng_status_freq``
   * - register file: errors, value limits, commit, collisions, flags, random traffic, each build's map
     - ``regs_errors``, ``regs_limits``, ``regs_commit``, ``regs_collide``, ``regs_flags``, ``regs_random``,
       ``regs_transp``, ``regs_cmdrx``, ``regs_top``
   * - channel 1's register pages, COMMIT, FLAGS and IRQ_EN with their refusals, CHAN_RESET and ``presetn``
       clearing it, the reference block with POLICY.MODE 3 refused, ID.CHANNELS, and with one channel every
       address with ``paddr[12]`` set and block 0xC refused
     - ``regs_channel1`` (one channel), ``regs_channel1_dual``, ``regs_random_dual`` (two channels)
   * - each reset alone in mid-traffic, both resets, access in the first clock after each reset, reset in the clock of a commit
     - ``regs_rst_core``, ``regs_rst_apb``, ``regs_rst_both``, ``reset_core``, ``reset_apb``, ``reset_commit_race``,
       ``review_reset_assert``
   * - status words around a core reset (one channel, regenerative and transparent builds): every status word of
       every unit read with its access phase in the last clock before the reset, in its first clock, in the reload
       clock, in the channel's reload clock and in the two clocks after that, one word and offset per reset. The
       register pages' reset values from the first clock of the reset up to the channel's load, the committed
       carrier dump exponent, telecommand EN and RANGE and the EN fields of the other units after it,
       STATUS.CORE_RESET 0 in the last clock before the reset and 1 from its first clock to its last, the gain
       word 0 from the first clock, and every read with no wait state and PSLVERR low
     - ``reset_status_first``, ``reset_status_first_transp``
   * - status reads of every group in each build and channel count, with the access phase in the last clock before, the
       first and last clocks of, and the first two clocks after a core reset and a hold of each channel. A core group
       reads its reset values in the core reset alone, a channel's group in the core reset, in the clock after it and
       while the channel is held. A read right after a CHAN_RESET write falls in the first held clock, and one right
       after the write that clears it in the first clock after the hold. The stand-in units drive words that match no
       reset value, in reset too, so only the read path can give the reset values
     - ``regs_stat_live``, ``regs_stat_live_dual``, ``regs_stat_live_transp``, ``regs_stat_live_cmdrx``
   * - the live outputs of the reset control against the core and register-file reset nets and each channel's reset
       flop on every edge, under random pins and holds, with both pins low together, pins that change between edges
       and holds that change on the edge where a core reset starts or ends, or on the edge after it
     - ``rst_live``
   * - commits that disable a unit or meet an idle unit
     - ``review_commit_disable``, ``regs_commit``
   * - carrier loop limits: a write of SETTLE below 16 refused with the old word kept, and a carrier COMMIT refused,
       with no group left pending, for a K1 pair outside K1_track / 4 to 4^8 K1_track or with a single zero K1, both
       limits and both K1 zero accepted; lock and the first hand-over steps at SETTLE 16 (4 kHz at d = 3 to
       300 Hz at d = 5) and at a ratio of exactly 4^8 (the first two of its eight steps), each step against SETTLE time
       constants of the set in use, with the step count, d and TRACK_SET of STATE and the lock held
     - ``regs_cpll_limits``, ``cpll_settle_min``, ``cpll_ratio_max``
   * - narrow tracking bandwidth and re-acquisition, false lock on an idle-pattern sideband
     - ``review_narrow_reacq``, ``review_false_lock_idle``
   * - carrier lock floor on noise alone, stepped hand-over, rate average, readout after lock
     - ``lock_noise_alone``, ``cpll_handover_steps``, ``cpll_rate_average``, ``acq_readout_snr20``
   * - telecommand demodulator: CIC, loop arithmetic, Costas and DTTL lock, stream, overflow, lock loss, commit, ranges,
       start-up load and presets, symbol-timing lock, carrier drop, a command after the carrier and into a false bit
       lock, the serial floors under a bit lock on noise, 64 bits at 4 bit/s (outside CI)
     - ``tcd_cic``, ``tcd_loop``, ``tcd_lock_32k``, ``tcd_lock_16k``, ``tcd_lock_1k``, ``tcd_lock_800``, ``tcd_stream``,
       ``tcd_overflow``, ``tcd_loss``, ``tcd_commit``, ``tcd_range``, ``tcd_ber_32k``, ``tcd_sym_lock``, ``tcd_hold``,
       ``tcd_late_signal``, ``tcd_lock_before_signal``, ``tcd_noise_lock``, ``tcd_lock_4``
   * - channel reset: a stalled beat taken once and the queue flushed, a serial bit finished on the last bit's low and
       high phase lengths or dropped when no bit was clocked before it, a release during a finishing bit, lock low,
       release and relock, a hold and a release at every clock of a bit with the pulse widths of ``tc_clk``, and in
       the receive chain the reset flop one clock behind the bit, the reset state in the first held clock, commits
       taken while held, the channel's own reload after a release and after the core reset, and ``cpll_run``
     - ``tcd_chan_reset``, ``tcd_release_mid_bit``, ``tcd_out_hold_sweep``, ``rx_hold``
   * - serial phase floors in the output stage alone: a symbol clock steered by up to 30 percent a half, decisions up
       to 75 clocks after the boundary, random TREADY, EN cuts and lock changes, at half symbols of 40 to 200 clocks
       and 1000 clocks, checked against a model of the floors, the bits turned away and the stream, and the same
       with channel resets
     - ``tcd_out_floor``, ``tcd_out_floor_hold``
   * - telecommand at the top level: rates and subcarriers, idle pattern, 4 bit/s under the ramp, random TREADY,
       overflow, lock loss with bits queued, 20 dB step, commits, resets, the command-receiver build
     - ``tc_32k_64k``, ``tc_1k_16k``, ``tc_idle_32k``, ``tc_4bps_2k``, ``tc_4bps_64k``, ``tc_stream_random``,
       ``tc_overflow``, ``tc_lock_drop_queued``, ``tc_carrier_loss``, ``tc_signal_step``, ``tc_commit_running``,
       ``tc_commit_idle``, ``tc_reset_core``, ``tc_reset_apb``, ``tc_cmdrx``
   * - serial output timing: phases under the 1 percent acquisition DTTL at 9 dB, a high phase cut by ``presetn``,
       a command that starts 20,000 to 80,000 clocks after EN (symbol word never 0 and within half the rate, bit lock
       within 2,000 symbols), and the same with one-symbol lock windows that may lock on the bare carrier, also with
       the command switched on just after such a lock (symbol word within 5 percent of SYM_FREQ while ``tc_lock`` is
       high), and a bare carrier with noise at the level of 9 dB for a command at 1.0 rad, where bit lock rises on
       the noise and every rise under lock must keep 899 clocks of setup and 961 of hold (three seeds on channel 0
       that broke the rule before the floors, one of them on the hold, and one on channel 1)
     - ``tc_serial_rule``, ``tc_serial_presetn``, ``tc_late_start``, ``tc_false_lock_start``, ``tc_false_lock_wait``,
       ``tc_noise_lock_s1``, ``tc_noise_lock_s18``, ``tc_noise_lock_s21``, ``tc_noise_lock_ch1_s1``
   * - telecommand loss at 32 kbit/s and Eb/N0 estimate, and the jitter and loss estimate at 4 bit/s
     - ``tcd_bench_ber``, ``tcd_bench_ebn0``, ``make bench-tcd``, ``make bench-tcd-4bps``, and ``tc_loss_top`` at the top
       level through the AGC (``make bench-top-tcd``)
   * - measurement latch: carrier cycles against an integer sum, code fields, PPS and register latches, overrun, each
       build, both channels' carrier fields and the active reference on one latch clock
     - ``meas``, ``meas_channels``, ``meas_pps_p150k``, ``meas_pps_m150k``, ``meas_sw``, ``meas_code_p60k``, ``meas_pps_transp``,
       ``meas_sw_transp``, ``meas_pps_cmdrx``, ``meas_sw_cmdrx``
   * - transparent turnaround: CORDIC latency (``rbx_cordic_chk``), filter against its model, delay across
       Doppler and chip rate, over long records at 100 kchip/s and across one sample of arrival phase, the delay at each
       step of the path, filter response and SFDR at the top level, coherent switch while ranging in both transponder
       builds
     - ``cordic_random``, ``rgen_transp``, ``transp_delay_*``, ``transp_short_0_100k``, ``transp_filter``,
       ``transp_sfdr``, ``transp_coh_switch``, ``regen_coh_switch``, and in ``make transp-delay-full``
       ``transp_long_*_100k``, ``transp_arrival_sweep``, ``transp_arrival_sweep_100k`` and ``transp_probe_*``
   * - telecommand bits under ``tc_lock`` right from the first bit at 12 dB, from eight random starts of the subcarrier
       and symbol phase at 32 kbit/s and at 1 kbit/s, on the stream and the serial output; the uplink carrier taken away
       while commands flow and brought back
     - ``tc_lock_bits_32k_s1`` to ``tc_lock_bits_32k_s8``, ``tc_lock_bits_1k_s1`` to ``tc_lock_bits_1k_s8``,
       ``tc_carrier_outage``
   * - turnaround commits (M/N and into coherent mode) at every distance to the next apply, with a moving, a constant and a
       held carrier word, against EXACT, the turnaround checker and the DAC monitor; one false-lock event per detection
       with the step off; the saturation event on the first update after a preset
     - ``review_xnco_sweep``, ``review_xnco_held``, ``review_false_lock_once``, ``review_sat_preset``
   * - pairs and triples of turnaround commits (M/N, mode, both) 4 to 30 clocks apart (6 with two shadow words, the
       closest the bus allows), the first at every distance to the next apply, with a tracking loop, a loop of zero
       gains and the loop disabled; after the last commit EXACT by the apply that follows (held up to 32 clocks) or 26
       clocks with no word, the downlink phase and remainder against a model of the NCO with the committed M/N on every
       clock, the DAC phase against M/N times the uplink phase, and STATE (EN, COHERENT, EXACT) at the end. The take of
       every M/N commit is read from the ratio in force, and a refused shadow word must fall before that take
     - ``xnco_pairs_track``, ``xnco_pairs_held``, and with every gap at every distance ``xnco_pairs_track_full`` and
       ``xnco_pairs_held_full`` in ``make test-long``
   * - M/N pairs whose second commit finds the first one's apply still held and needs the result after the hold's
       32-clock limit, EXACT required from that apply as for any first apply, or, where the unit leaves the commit
       pending past that apply, within 26 clocks of its take
     - ``xnco_apply_limit``
   * - random bursts of one to three commits with M and N over 1 to 4095, random modes, gaps and places against the apply,
       under a Doppler ramp and on held carrier words over the whole 40-bit range (both extremes, zero, -1 and small
       words included), each burst checked as above and by the status word
     - ``xnco_random`` (1000 commits), ``xnco_random_words`` (300 bursts), ``xnco_random_long`` (10,000 commits) in
       ``make test-long``
   * - an M commit that holds the apply (taken 2 to 21 clocks before it), then a commit that clears EN from 8 clocks
       before that apply to one clock after it, and a commit back into coherent mode with its CTRL word in the clock
       after the disable's take; after the last commit EXACT, the model of the NCO and the DAC phase as above. Three
       more disables are accessed in the clock before the apply, with COMMIT read in the next transfer, which must
       still show them pending
     - ``xnco_disable_held``
   * - an N commit that holds the apply by 11 to 15 clocks, a second N commit accessed from two clocks before that apply
       to the apply clock, and a shadow write of M in the clock after the second take, which must be accepted and
       taken by the commit that follows. With a 13-clock hold and the access a clock before the apply, the take comes
       two clocks after the access and two clocks before the next carrier word. The apply is read from the step of
       the uplink NCO and each take from the ratio in force
     - ``xnco_write_after_take``
   * - reference switches of the turnaround NCO, with two carrier NCOs on ramps and the reference selection under the
       automatic policy switched by the lock inputs: a switch at every clock offset to both channels' words and applies
       with channel 1's words 3 clocks after channel 0's, in both directions, with and without an M/N commit pending in
       the decision clock; 16 offsets with the words 13 clocks apart, where the commit may also arrive after the switch
       or leave coherent mode; a second switch 1 to 47 clocks after the first; a switch by a fixed policy to a channel
       whose loop makes no words, and switches to a channel that stops making words 1 to 11 clocks after the switch
       clock, with an older word applied before, in or after the division. The active reference's channel is also held
       and released, under a fixed policy naming it and under the automatic policy with its lock lost in the same clock.
       Every switch is checked against the bench's own model of the policy and of the turnaround table: EXACT low from
       the switch clock to the load, q and r unchanged until it (but r set to 0 by the take of a rerun commit), the load
       on the apply of the new reference's first word made in the switch clock or later, or 25 clocks after the start of
       the division of the word in use, a pending commit taken in that word's clock or at that start with its M and N in
       the result, for a hold EXACT low from its first clock and q and r loaded as zero 26 clocks after it, and from the
       load the relation against the new reference's NCO phase, with q and r after every apply, over two applies
     - ``xnco_switch``
   * - reference switch on a fade while ranging, two channels: channel 0's antenna faded by 35 dB from 83 dBHz under
       the automatic policy, so that its lock floor (0xFFFF) fails while its DLL still sees the prompt. The
       reference moves to channel 1, no DAC phase step within 1024 clocks of the switch exceeds the largest of
       the 32,768 clocks before the fade by more than 0.002 cycle, and the downlink stays within the ranging
       swing of M/N times the reference's NCO. EXACT is low in the switch clock and back 48 to 562 clocks later, and the turnaround
       checker then runs in every clock. Code lock holds and the chip-count checker runs across the switch, and
       the delay after the switch is the nominal plus the 3 ns path difference within 2 ns
     - ``dual_fade_switch``
   * - the same fade at -200, 0 and +200 kHz, for the turnaround delay after the automatic switch at 2 Mchip/s
       (see Turnaround delay after a switch), and at zero Doppler with channel 1's antenna a quarter clock
       (3.90625 ns) further instead of 3 ns
     - ``dual_fade_switch_m200k``, ``dual_fade_switch_0``, ``dual_fade_switch_p200k``, ``dual_fade_switch_0_q``
   * - switches of the fixed policy by commit while ranging, channel 0 to 1 and back: each switch two clocks after
       the COMMIT access, EXACT and the DAC phase as above, code lock and the chip count kept, CHANGES 2
     - ``dual_fixed_switch``
   * - rows T13 to T15 of the turnaround table at the top level: a second policy commit four clocks after the
       first (T15, EXACT 48 to 562 clocks after the second switch), an M/N commit made right after a switch,
       which must be taken in the clock of the new reference's first word and loaded 48 clocks later (T13), and a
       switch to a channel held in reset, whose word in use must be loaded 24 to 26 clocks after the switch (T14)
     - ``dual_switch_rows``
   * - commits after a switch and the relock of the preferred channel: channel 0, the reference, held with EXACT
       low from the first held clock (T16) and the reference moving a clock later, then released; a commit into
       non-coherent mode and one back with M/N 880/749 leave ACTIVE and CHANGES as they were, and a commit of the
       policy group returns the reference to channel 0 two clocks after its access, with EXACT as above
     - ``dual_commits_after_switch``
   * - the other channel held while ranging: channel 1 held for 65,536 clocks with channel 0 the reference, which
       stays, with EXACT, the turnaround relation, the downlink against M/N times the reference, the chip count
       and code lock all kept. Every 8 Msps sample of channel 0 must reach the ranging units, because the DLL would
       coast through the gap on its carrier aid
     - ``dual_hold_other``
   * - channel reset with commands on both channels (command receiver): the reference held with a beat stalled
       while the other channel delivers, the reference moving three clocks after the CHAN_RESET access and
       ``tc_lock`` low from the first held clock, two after it, the beat stable until it is taken and TVALID low
       after, the serial bit in flight rising as long after the last fall as the bit before it and high as long, a
       commit in
       the hold taken at once; then channel 1 held with its beat stalled through the hold, the beat taken in the
       first clock after the release, channel 1's COMMIT in the next access and taken within a symbol, and both
       channels relocking and delivering bits that match the sent ones on both interfaces
     - ``dual_chan_reset``
   * - channel holds at ten offsets within one serial bit at 32 kbit/s (command receiver), five rounds of one hold
       on each channel and a release of both: the write placed 2 to 1960 clocks after a fall of ``tc_clk``, three
       of them with TREADY low from four bits before the hold until 1,500 clocks into it. For each hold
       ``tc_lock`` low from the first held clock and through the hold, and one rise of ``tc_clk`` after the write,
       within a bit of it, exactly when a bit was loaded in the low phase before that clock (without
       backpressure, where the load shows as a transfer). Every rise is followed by its fall, the offered beat is
       taken and no other, then ``tc_clk``, ``tc_bit`` and TVALID are low, and after the release neither a beat
       nor a serial edge comes until bit lock is back. Then a release 150 clocks into the hold on each channel,
       one before the rise of a loaded bit, which is dropped, and one in a high phase, which falls on its timing,
       and the first bit after the new lock held between its load and its rise, which must be dropped with
       ``tc_clk`` low and ``tc_bit`` low from the second held clock. The serial output checker runs throughout,
       and both interfaces are compared with the sent bits
     - ``dual_hold_offsets``
   * - the channel loads after the core reset and after a channel release (regenerative, two channels): both
       channels committed with carrier and telecommand, in bit lock and delivering, then ``rst_n`` alone for 7
       clocks with ``presetn`` high and no commit after it. An APB read in the first clock after the pin rises
       returns channel 1's SYM_FREQ_LO with no wait state, every DDC, carrier and telecommand configuration word
       of both channels reads the committed value with COMMIT at 0, and both channels relock and deliver 100
       bits. Channel 1's CHAN_RESET bit is then set for 3,000 clocks and cleared in mid-traffic: channel 1
       relocks with no commit while channel 0 keeps bit lock and delivers. Both interfaces of both channels
       are compared with the sent bits (no drop, no error, 2 and 3 locks)
     - ``dual_reset_relock``
   * - status words around a core reset and a channel hold (two channels, command receiver and regenerative): the
       reads of ``reset_status_first`` on both channels, then every word of a receiver unit around a CHAN_RESET
       hold of its channel written in clock w and released in clock v. The word must read its reset value in
       w + 2, the first held clock, and in v + 2, the channel's reload clock, and the committed fields in v + 3
       to v + 5, while the other channel's copy reads live in w + 2. The held
       channel's gain word must read INIT in w + 1 and 0 from w + 2
     - ``reset_status_dual``, ``reset_status_dual_regen``
   * - reference switch in the transparent build, two channels: channel 0's antenna blocked under the automatic
       policy, the switch checked as in ``dual_fade_switch``, and the delay after it the nominal plus the 3 ns path
       difference within 2 ns
     - ``dual_transp_switch``
   * - second uplink channel: channel 1's pages, block 0xC and CHAN_RESET in both channel counts, commands on both
       channels at once and through a 20 dB step on one, the automatic reference policy at start-up, on loss of
       both and on relock (see Two uplink channels)
     - ``dual_pages``, ``dual_pages_one``, ``dual_lock_cmd``, ``dual_lock_cmd_regen``, ``dual_step_20db``,
       ``dual_startup_blocked``, ``dual_both_loss``, ``dual_relock_stays``
   * - formal properties run in simulation
     - ``fifo_random``, ``commit_props``, ``xnco_props``, ``ratio_parts_props``, ``rgen_props``, ``cpll_seq_props``,
       and the output-stage checker bound in every telecommand test

CI and its time budget
----------------------

CI runs ``make ci`` on a fresh clone (``.ci/run``). It must end within the specification's 120 minutes on a machine
with two cores, and we keep it under 90 minutes there, with the same checks as on a larger machine. ``make test``
takes most of that time, and there the Verilator runs of the top-level tests cost most, because Verilator runs the
top-level testbench about four to seven times slower than the simulator (``lock_track_0``: 58 CPU seconds against
16, telecommand tests about 20,000 clocks a second against 150,000).

``dv/tests/run.sh`` keeps the two cores busy to the end. Verilator builds and the runs of both engines share one
pool of ``JOBS`` slots (the number of cores), and each task starts as soon as a slot is free and its build is done,
longest first by the CPU times in ``dv/tests/durations.tsv``, so that the last task to end is a short one. A
build ranks with the longest run that waits for it. A test or build without a time there gets a guess by its
kind (a top-level Verilator run 300 s, a top-level build 600 s), so a new top-level test starts early. Every
run writes its time next to its log and the runner collects them in ``build/test/durations.tsv``, which is copied
over the committed table when tests are added. At the end ``make test`` prints the CPU minutes of its builds and
runs and their half, the wall time that two cores need at least.

The builds are made cheaper in three ways. The generated C++ is compiled at ``-O1`` instead of Verilator's
``-Os``, which took a fifth less CPU time on the base group (155 against 197 s) and ran as fast, with the same
coverage file. Verilator's runtime library, about 25 CPU seconds a build, is compiled once a run and copied into
every build (``dv/tests/runtime_cache.sh``). The top-level groups of one RTL build share a build (see above):
the five regenerative groups built together took 501 CPU seconds, where the design and testbench alone take
about 140 in each separate build.

The CPU times below were measured on an earlier state of this tree with the runner's own records (``make test``, ``make formal``,
``make model-check`` and ``make mutants``), on the eight-core machine under a load average of 30 to 75, so they are
somewhat high. Half the sum is the least wall time on two cores.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Work
     - CPU minutes
   * - 34 Verilator builds of the unit tests and benches
     - 17.6
   * - 145 runs of the unit tests and benches, both engines
     - 16.6
   * - shared Verilator builds: regenerative, command receiver
     - 7.8, 5.4
   * - 81 top-level simulator runs
     - 30.9
   * - formal proofs, model check, 91 CI mutants
     - 1.6, 0.1, 3.3

A full ``.ci/run`` of this tree (1aa07ca, every RTL, test and mutant change; the later commits change documents
only), from a fresh clone with an empty home folder, took 45.7 minutes (2,744 s) on two cores (``taskset -c 0,1``)
with the rest of the machine idle, and passed with 469 checks, three of them the known mutants M10, M16 and M19.
Its ``make test`` recorded 26.6 CPU minutes in 62 builds and 53.4 in 442 runs. Coverage: 99.5% of lines, 98.8% of
branches, 28 of 28 cover points.

A full ``.ci/run`` of the tree before that (adaa29e) took 48.8 minutes (2,927 s) on two cores with the rest of the
machine idle, and passed with 446 checks. Its ``make test`` recorded 27.9 CPU minutes in 61 builds and 56.7 in 428
runs.

A full ``.ci/run`` of the tree before that (6731bce, every RTL and test change; the later commits change documents only), from
a fresh clone with an empty home folder, took 45.7 minutes (2,740 s) on two cores (``taskset -c 0,1``) while three
equivalence checks of two threads each ran on the other cores, and passed with 427 checks, three of them the known
mutants M10, M16 and M19. Its ``make test`` recorded 28.0 CPU minutes in 60 builds and 52.1 in 424 runs. Coverage:
99.5% of lines, 98.8% of branches, 28 of 28 cover points. The table above is that of an earlier run.

A full ``.ci/run`` of the tree before that (a688c7a, every RTL and test change; the later commits change documents only), from
a fresh clone with an empty home folder, took 69.3 minutes (4,159 s) on two cores (``taskset -c 0,1``) with the rest
of the machine idle, and passed with 406 checks, three of them the known mutants M10, M16 and M19. Its ``make test``
recorded 35.5 CPU minutes in 59 builds and 94.3 in 414 runs. Coverage: 99.5% of lines, 98.8% of branches, 28 of 28
cover points. The runs of the top-level tests in Verilator take about 1.6 times as long as before the port-level
serial checker followed the symbol word in use, and the Verilator runs of eight slow top-level tests moved to
``make test-long`` for that (see the known issues).

A full ``.ci/run`` of the tree before that (811162f, every RTL and test change; the later commits change documents only), from
a fresh clone with an empty home folder, took 37.7 minutes (2,261 s) on two cores (``taskset -c 0,1``) with the rest of the
machine idle, and passed with 391 checks, three of them known mutants (M10, M16 and M19, proved equivalent). Its ``make test`` recorded
24.0 CPU minutes in 56 builds and 45.3 in 393 runs. Coverage: 99.5% of lines, 98.7% of
branches, 28 of 28 cover points. An earlier run of the tree before the suppressed-carrier loop and lock modules and the
serial checker's wider tolerance took 35.0 minutes (2,101 s) on two cores with 374 checks passed and one failed
(``tc_lock_bits_1k_s1``, where the serial checker's 0.5% allowance on a half period was narrower than the DTTL's
steering at 1 kbit/s), and recorded 21.2 CPU minutes in
49 builds and 43.1 in 379 runs.

A full ``.ci/run`` of release 1.1 (every RTL and test change of it except the two induction proofs of the reference
switch, ``xnco_switch_step`` and ``xnco_switch_return``, which take about 15 CPU seconds, and the later documents),
from a fresh clone with an empty home folder, took 84.2 minutes (5,049 s) on two cores (``taskset -c 0,1``) and
passed with 345 checks, one known proof failure and four known tests or mutants, while the other cores ran
equivalence checks and proofs at a load average of about 6. Coverage: 99.1% of lines, 98.6% of branches, 25 of 25
cover points. Its ``make test`` recorded 52.1 CPU minutes in 44 builds and 102.4 in 355 runs, about 77 minutes on
two cores. The same ``.ci/run`` of the release with every proof, on the whole eight-core machine while an
equivalence check took four cores for its first 15 minutes, took 30.8 minutes (1,849 s) and passed with 347 checks.

Before that, a full ``.ci/run`` of the tree with the second uplink channel (every RTL and test change of it; the later commits
change documents only), from a fresh clone with an empty home folder, took 90.4 minutes (5,423 s) on two cores
(``taskset -c 0,1``) and passed with 333 checks, while four to six of the other cores ran ``make mutants-full``.
Coverage: 99.1% of lines, 98.6% of branches, 25 of 25 cover points. Its ``make test`` recorded 51.3 CPU minutes in 44
builds and 117.9 in 361 runs, about 85 minutes on two cores. The run was over the 90-minute limit, so ten more
top-level Verilator runs moved to ``make test-long`` after it (the known issues list them), which takes about 18 CPU
minutes out of CI.

Before that, a full ``.ci/run`` of the tree with the changes since release 1.0 (every RTL and test change of the turnaround
commits, the transparent path, the register limits, the receiver channel module and the mutant checks; the later
commits change documents, the mutant proofs and the known-issue reasons of rows that CI does not run), from a fresh
clone with an empty home folder, took 74 minutes (4,460 s) on two cores (``taskset -c 0,1``) and passed with 311
checks, while the other six cores ran ``make test-long`` and the mutant proofs at a load average of 9 to 13. Its
``make test`` recorded 39.8 CPU minutes in 42 builds and 96.9 in 330 runs, about 68 minutes on two cores.

Before that, a full ``.ci/run`` of the release 1.0 tree's RTL and tests (before the top-level figure runs and the documents of the
release were added), from a fresh clone with an empty home folder, took 70 minutes on two cores (``taskset -c 0,1``)
and passed with 290 checks. The other six cores of the eight-core machine ran layouts, equivalence proofs and
``make test-long`` at the same time, at a load average of 8 to 17, so the figure is somewhat high. Its ``make test``
recorded 36.8 CPU minutes in 42 builds and 92.9 in 314 runs, about 65 minutes on two cores. The tree before the last
round of pipelining took 65 minutes on two cores and 23 on six.

A run that does not fit goes out of ``make test`` by a ``long=`` token on its line of ``dv/tests/tests.list``
(``long=vlt`` for its Verilator run, ``long=sim,vlt`` for the whole test), and ``make test-long`` runs it outside
CI. ``make test`` must stay within about 150 CPU minutes, so that coverage, the proofs, the CI mutants, the model
check and the uneven end of each step fit in the rest of the 90 minutes. At about 124 CPU minutes now, that leaves
room for roughly 25 CPU minutes of new runs, a few top-level tests in the simulator. A new top-level test therefore
comes with ``long=vlt`` unless its Verilator run is needed for coverage, and a long one with ``long=sim,vlt``. The
runs that stay out of CI are these.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runs
     - Reason
   * - Verilator runs of ``tcd_lock_1k``, ``tcd_lock_800``, ``tcd_ber_32k``, ``tcd_bench_ber``, ``tcd_bench_ebn0``,
       ``tc_32k_64k``, ``tc_1k_16k``, ``tc_4bps_2k``, ``tc_4bps_64k``, ``tc_stream_random``, ``lock_noise_alone``,
       ``review_narrow_reacq``, ``meas_code_p60k``, ``regen_coh_switch``
     - Each would take a large part of the time budget in Verilator.
   * - Verilator runs of ``lock_track_m100k``, ``lock_track_0``, ``lock_track_p100k``, ``acq_lock_0``,
       ``acq_lock_p100k``, ``acq_lock_m100k``, ``acq_lock_p195k``, ``rng_delay_m100k_2m``, ``rng_delay_0_2m``,
       ``rng_delay_p100k_2m``, ``rng_delay_0_1m``, ``rng_delay_0_100k``, ``transp_delay_0_2m``,
       ``transp_delay_p200k_2m``, ``transp_delay_m200k_100k``, ``transp_delay_0_100k``, ``transp_delay_m200k_tone``,
       ``transp_delay_p200k_tone``
     - Inner points of a sweep, the slowest chip rate and one of the two acquisition end points (6.9 M clocks each).
       CI runs every point in the simulator and the other Doppler end points in Verilator. ``make coverage`` checks
       in every CI run that the Verilator runs left in CI reach the coverage target.
   * - Verilator runs of ``phase_err_short``, ``rng_jitter_top`` and ``acq_readout_snr20``
     - Measurements of 2.1 to 8.1 M clocks that the simulator makes in CI at a fraction of the cost.
   * - Verilator runs of the sub-clock delay points of ``make test`` (``rng_arrival_2m_*_q*``,
       ``rng_delay_sub_*_2m``)
     - Measurements of about 1 M clocks each at a fixed arrival phase. The Verilator runs of ``rng_delay_*`` cover
       the same RTL lines.
   * - Verilator runs of ``acq_reacquire``, ``acq_lock_m195k``, ``rng_phase_sweep`` and ``tc_lock_bits_32k_s2``
     - 113 to 343 CPU seconds each. The simulator runs them in CI, and the other acquisition, ranging and telecommand
       lock tests run in Verilator there.
   * - Verilator runs of ``dual_fade_switch``, ``dual_fade_switch_m200k``, ``dual_fade_switch_0``,
       ``dual_fade_switch_p200k``, ``dual_fade_switch_0_q``, ``dual_chan_reset``, ``dual_transp_switch`` and
       ``dual_hold_other``
     - ``dual_fade_switch`` takes 66 CPU seconds in Verilator, more than a new run may take in CI, and so would
       the other fades. The next two would each add a Verilator build of about five minutes. ``dual_hold_other``
       takes 34 CPU seconds in Verilator and was added when CI was already near its limit. ``dual_fixed_switch``, ``dual_switch_rows``
       and ``dual_commits_after_switch`` run the switch in Verilator in CI.
   * - Verilator runs of ``dual_reset_relock`` and ``dual_hold_offsets``
     - 2.7 and 5.2 M clocks, 24 and 75 CPU seconds in the simulator, which runs them in CI. Each relock of a
       channel costs about half a million clocks, and Verilator would take several times as long.
   * - ``make pnr``, ``make equiv``, ``make gate-sim``, ``make transp-delay-full``, ``make rng-delay-full``,
       ``make bench-tcd-4bps``
     - Layout, netlist checks and long measurements of 8 minutes to several hours each.
   * - Simulator runs of ``gate_dual_switch`` and ``gate_dual_tc``
     - The gate-level tests of the two-channel builds on the RTL, 15 CPU seconds each, which check the tests before a
       netlist run. ``dual_relock_stays``, ``dual_fixed_switch`` and ``dual_lock_cmd`` cover the same paths in CI.
   * - Verilator runs of ``tc_idle_32k``, ``tc_carrier_loss``, ``tc_signal_step``, ``tc_commit_running``,
       ``tc_reset_core``
     - Top-level telecommand tests of 2 to 4 M clocks. The unit tests of ``rbx_tcd`` and the other top-level
       telecommand tests run the same unit in Verilator.
   * - Verilator runs of ``dual_lock_cmd``, ``dual_step_20db``, ``dual_lock_cmd_regen``, ``dual_both_loss`` and
       ``dual_relock_stays``
     - 48 to 99 CPU seconds each, and the two-channel command receiver would need a Verilator build of its own
       (136 to 208 CPU seconds). The simulator runs all five in CI, and ``dual_pages`` and
       ``dual_startup_blocked`` run there in Verilator.
   * - ``make mutants-full``
     - Every mutant against all its tests, up to several hours. CI runs the rows of ``dv/mutants/ci.list``.
   * - ``make bench-cpll``, ``make bench-tcd``, the full-length lists of the benches
     - Full-length statistics, hours of simulation.
   * - ``make bench-top-cpll``, ``make bench-top-tcd``
     - The carrier phase error and the telecommand loss at full length at the top level, 2.6e8 and 2.2e8 clocks.
   * - ``make mutants-equiv``, ``make synth``
     - Equivalence proofs of the equivalent mutants (29 CPU minutes for the eight eqy scripts by eqy's own count, 12
       of them for M81, 34 for the 32 miters from reset on the release 1.0 tree's RTL, 12 of them for M42, and 6 more for
       M98 and M121), and synthesis of each build.

The telecommand lock tests are built from ``dv/tb/top_tc_lock_files.f`` (``RBX_TC_LOCK_TESTS``). A seed fixes the
noise and bits of the uplink generator and the clock at which the demodulator is enabled, drawn over four bits after
carrier lock. A seed takes 2.4e6 to 3.4e6 clocks at 32 kbit/s and 1.1e7 to 1.9e7 clocks at 1 kbit/s, and
``tc_carrier_outage`` 3.5e6 clocks, both on the current design and with bit lock waiting for symbol timing. ``make
test`` runs seeds 1 and 2 at 32 kbit/s and the outage in both engines, and seeds 3 and 4 at 32 kbit/s and seed 1 at
1 kbit/s in the simulator only (about 3 CPU minutes in the simulator, which runs this testbench at about 180,000
clocks a second, and about 5 in Verilator at 27,000). The Verilator runs of those three and both engines of the
other seeds (5 to 8 at 32 kbit/s, 2 to 8 at 1 kbit/s) are in ``dv/tests/long.list``.

``make test-long`` ran again on the tree with the changes since release 1.0, with its two lists side by side and the
make target's settings. The 43 runs that carry ``long=`` in ``dv/tests/tests.list`` passed (15.9 CPU minutes in
4 builds, 240 in the runs), and so did the 15 tests of ``dv/tests/long.list`` (10.7 CPU minutes in one build, 111 in
29 runs), among them ``xnco_random_long`` in both engines (10,001 commits each, no burst failed) and ``tcd_lock_4``.

``tcd_lock_4`` ran to its end on the release 1.0 tree and again in that run: bit lock after 6 symbols, then 64 bits on
the stream and on the serial output with no error, in 11 and 8.5 CPU minutes of the simulator.

Before that, ``make test-long`` ran once on the release 1.0 tree's RTL and tests: the Verilator runs of the 43 tests that carry
``long=vlt`` (227 CPU minutes, ``review_narrow_reacq`` alone 41) and both engines of the tests in
``dv/tests/long.list`` except ``tcd_lock_4``. All passed except the Verilator run of ``xnco_random_long``, where a
shadow write in the clock after a late commit's take was refused. The test was at fault (design review row 45), and
both engines of ``xnco_random_long`` pass since. The two lists ran side by side rather than one after the
other, with the same settings as the make target. ``tcd_lock_4`` was not part of that run.

Full-length figures
-------------------

The statistical targets and the turnaround delay at every Doppler and chip rate are measured at full length by make
targets outside CI, all in the simulator. The carrier phase error and the telecommand loss are measured twice, on the
unit benches (``make bench-cpll``, ``make bench-tcd``) and at the top level, where the uplink passes the ADC model, the
DDC and the AGC with its loop closed through the VGA model (``make bench-top-cpll``, ``make bench-top-tcd``). The two
top-level runs are the tests ``phase_err_top`` and ``tc_loss_top`` of ``dv/tests/figures.list``, built from
``dv/tb/top_figures_files.f`` (``RBX_FIGURE_TESTS``).

With ``CHANNEL=1`` the two targets run ``phase_err_top_ch1`` and ``tc_loss_top_ch1`` instead, on channel 1 of the
two-channel regenerative build (``dv/tb/top_figures_dual_files.f``). Both antennas then receive the same uplink with
no path difference, each with noise of its own at the same level, which is what a cross-strapped unit sees. Channel 1
gets the set-up that channel 0 gets in the one-channel runs, through its own pages, ADC model and VGA, and channel 0's
receiver stays disabled. The fixed policy of channel 1 is committed right after the reset, because the testbench
reads the uplink NCO phase of the active reference, and the phase-error run checks on every eighth clock that the
reference is channel 1 and that channel 1's carrier loop is in lock. The phase error is taken against the true phase
at channel 1's antenna, the ideal detector takes channel 1's IF samples, and the DUT's bits are those of ``tc1_*``,
read by the second decoder model. Channel 1's noise comes from a random stream of its own, so its figures scatter
against channel 0's as two runs with different seeds would. The default ``CHANNEL=0`` runs the one-channel tests as
before, and their short runs (``PHASE_TOP_CLOCKS`` of 200,000 and ``TC_LOSS_BITS`` of 300) print the same lines as
before this change, apart from the added channel field.

In both top-level runs the AGC works with 0.5 dB VGA steps (word 128 at 0 dB), a window of 2^10 samples, SHIFT 3, the
compensation delay of the AGC numerics (135 clocks for the model's 20-clock VGA delay) and the fast attack off. Its
setpoint of 22.5 lies about 1 dB above the level that the IF noise of 0.2 of full scale gives at 0 dB, so the loop
moves the VGA word before the carrier loop starts, 10 ms after the AGC. The carrier loop's floor is set from the
carrier amplitude times the gain that the AGC reached, read from ``agc_gain`` and the DIGITAL_GAIN status word.

Carrier phase error at the top level
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The uplink is an unmodulated carrier starting at 90 kHz with a 10 kHz/s ramp, at the C/N0 that gives a loop SNR of
20 dB in the 3 kHz design bandwidth (54.77 dBHz). The loop runs one set, 3 kHz at d = 3, so the hand-over has no step
to take, and the lock floor and the settling count stay at their reset values. The amplitude filter and its floor are
those of the carrier bench (AMP_SHIFT 12, a time constant near 4 ms, and half the carrier amplitude). Measurement
starts 32 ms after lock and lasts 4 s (2.56e8 clocks). Every eighth clock the testbench takes the uplink NCO's phase
against the generator's true carrier phase, and the RMS is taken about the least-squares line of that error, because
the ramp times the DDC's delay (about 1.8 us) gives an offset that grows with the Doppler, 0.117 rad/s here.
Theory is sqrt(B_L / (C/N0)), with B_L the noise bandwidth of the discrete loop from its register words (3038.7 Hz).
The RMS over T seconds scatters by 1 / sqrt(4 B_L T), 0.45% at 4 s, so the run resolves the 10% target well. It passes
when the ratio lies within 10% plus three times that spread, with no loss of lock, no slip, and fewer than one ADC clip
in 10,000 clocks.

The amplitude filter matters. A first run of this test with the 16-dump filter (AMP_SHIFT 4) and the floor of a
quarter of the carrier that the other top-level tests use read 1.062 over 2 s on the tree of commit b133306. A filter that short
puts its own noise on the detector gain, which linear theory leaves out.

On channel 1 the run read 0.1002 rad against the same theory, a ratio of 0.995, where channel 0 read 1.013. Both are
well inside the target. The two lie 1.8% apart, about 2.8 times the standard deviation of the difference of two
independent runs (0.64%), and why they differ by that much was not looked into.

Telecommand loss at the top level
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The uplink carries random bits at 32 kbit/s on a 64 kHz sine subcarrier at 1.0 rad, on a carrier starting at 25 kHz
with a 10 kHz/s ramp and a 7.2 GHz uplink, so the subcarrier and the bit rate follow the Doppler. Eb/N0 is 7.29 dB at
the ADC input, defined as 2 J1(m)^2 (C/N0) / R_b with the generator's C/N0, the same definition as on the bench. The
carrier loop pulls in at 1 kHz (d = 3) and tracks at 300 Hz (d = 6) through the stepped hand-over, with the amplitude
filter and floor of the telecommand bench (AMP_SHIFT 9, half the residual carrier). The demodulator has the
recommended settings of the bench (Costas 320 Hz, DTTL 32 Hz, THR 0x4000, LOCK_WIN 4, LOCK_CNT 4, LOSS_CNT 4,
AMP_SHIFT 6), and the sink holds TREADY high.

An ideal detector in the testbench derotates every 64 MHz IF sample by the fs/4 mixer and the true carrier phase and
correlates the quadrature part with the true subcarrier fundamental over the true bit. It sees the generator's noise
before the VGA, which is the noise that the DUT gets. Counting starts 5 / B_L of the DTTL (156 ms) after bit lock and
covers 100,000 bits. The DUT's decisions are the serial bits, placed on the sent bits by the command decoder model.
As on the bench, the DUT's BER is estimated as theory plus the difference of the bits that only one of the two
detectors got wrong, and the one-sided 95% upper bound is theory plus the Poisson bound of the DUT-only errors. The
run passes when that bound is at most 1e-3 (a loss of at most 0.5 dB), the ideal detector's count lies within the
99.9% Poisson interval of theory (53.1 errors expected), and bit lock and carrier lock hold throughout.

On channel 1 the same run gave a loss of 0.06 dB with a one-sided 95% bound of 0.20 dB, against 0.01 and 0.12 dB on
channel 0, so both channels are well inside the target.

Turnaround delay after a switch
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``dual_fade_switch`` runs again at -200, 0 and +200 kHz as ``dual_fade_switch_m200k``, ``dual_fade_switch_0`` and
``dual_fade_switch_p200k``, in the two-channel regenerative build at 2 Mchip/s. Both receivers lock on one uplink at
83 dBHz with channel 0 as the reference, and the automatic policy is committed. Channel 0's antenna then fades by
35 dB over 0.5 ms, so its carrier loop loses lock and the reference moves to channel 1 by itself. Channel 1's antenna
lies 3 ns further along the path, with 1 rad of carrier phase, so after the switch the delay must be the nominal
of the interface specification (158.5 clocks) plus 3 ns, 2479.5625 ns, within 2 ns. It is measured ten DLL time constants after the switch, over one
recording, in the same way as ``rng_delay_*``. Each point takes 28 to 36 CPU seconds in the simulator, so the three
run in ``make test`` with the other switch tests, and in Verilator only in ``make test-long``.
``dual_fade_switch_0_q`` repeats the zero-Doppler point with channel 1's antenna a quarter clock (3.90625 ns)
further, so that the code reaches channel 1 between two clocks, and the delay after the switch must then be the
nominal plus 3.90625 ns within 2 ns.

Results
^^^^^^^

Every run below was made on the release 1.0 tree (its RTL before the ID register's version constant was set to 1.0, on which no figure depends) and passed, except the two transparent points that the
known issues list. Wall times are those of the eight-core machine at a load average of 15 to 23 from other work, with
four of these runs at once. An earlier run of every target on the tree of commit b133306 gave the same figures to the
digits shown, except for the telecommand loss (0.07 dB with a bound of 0.18 dB on the bench and 0.03 dB at the top
level) and the transparent delay (up to +0.56 ns at the 20 points, and -2.00 to +2.00 ns over the arrival phase).
The rows marked this tree were measured once each on this tree, the channel-1 figures in the two-channel regenerative
build, with the load of the other work on the two cores the runs were pinned to.

.. list-table::
   :header-rows: 1
   :widths: 22 18 22 26 12

   * - Figure
     - Make target
     - Length and spread
     - Result
     - Wall time
   * - carrier phase error against theory, bench, 300 Hz and 3 kHz at 10, 20 and 30 dB
     - ``make bench-cpll``
     - 4 s at 300 Hz and 1 s at 3 kHz, spread 1.4% and 0.9%
     - ratio 0.991 to 1.066 (1.063 and 1.066 at 10 dB), 1.000 to 1.002 of the float loop
     - 9 min
   * - carrier phase error against theory, top level, 3 kHz at 20 dB
     - ``make bench-top-cpll``
     - 4 s, spread 0.45%
     - 0.1020 rad against 0.1006 rad, ratio 1.013
     - 17 min
   * - carrier phase error against theory, top level, 3 kHz at 20 dB, channel 1 (this tree, measured once)
     - ``make bench-top-cpll CHANNEL=1``
     - 4 s, spread 0.45%
     - 0.1002 rad against 0.1006 rad, ratio 0.995; 664 ADC clips in 2.56e8 clocks
     - 30 min
   * - telecommand loss at BER 1e-3, 32 kbit/s, bench
     - ``make bench-tcd``
     - 100,000 bits
     - paired BER 5.7e-4, loss 0.06 dB, one-sided 95% bound 0.17 dB (7 DUT-only and 3 ideal-only errors)
     - 6 min, with the Eb/N0 estimate
   * - telecommand loss at BER 1e-3, 32 kbit/s, top level
     - ``make bench-top-tcd``
     - 100,000 bits
     - paired BER 5.4e-4, loss 0.01 dB, one-sided 95% bound 0.12 dB (4 DUT-only and 3 ideal-only errors); ideal
       detector 53 errors against 53.1 expected
     - 16 min
   * - telecommand loss at BER 1e-3, 32 kbit/s, top level, channel 1 (this tree, measured once)
     - ``make bench-top-tcd CHANNEL=1``
     - 100,000 bits
     - paired BER 5.7e-4, loss 0.06 dB, one-sided 95% bound 0.20 dB (9 DUT-only and 5 ideal-only errors); ideal
       detector 60 errors against 53.1 expected, plain count 64 errors
     - 27 min
   * - DLL code jitter at 50 dBHz against theory
     - ``make -C dv/bench/rdll full``
     - 1.7e8 clocks (7.7e8 at 100 kchip/s), 95% interval 1.1% to 1.6%
     - ratio 1.018 to 1.028
     - 13 min, with the twelve delay points below
   * - regenerative turnaround delay, nominal 150 clocks
     - ``make -C dv/bench/rdll full`` and ``make test`` (``rng_delay_*``, ``rng_phase_sweep``)
     - 20 points of Doppler and chip rate, eight arrival phases
     - 149.987 to 150.056 clocks (at most 0.88 ns off), 1.59 ns over the arrival phases
     - 5 min for the CI points of both builds
   * - regenerative turnaround delay after the automatic switch to channel 1, nominal 150 clocks plus the 3 ns path,
       2 Mchip/s (this tree, measured once)
     - ``make test`` (``dual_fade_switch_m200k``, ``dual_fade_switch_0``, ``dual_fade_switch_p200k``)
     - one recording of about 0.21 M clocks a point
     - 2346.668 ns at -200 kHz and 2346.631 ns at +200 kHz (-0.08 and -0.12 ns), 2350.666 ns at 0 Hz (+3.92 ns,
       missed, see the known issues)
     - about 2 min
   * - regenerative turnaround delay with the shaped chip edge, nominal 158.5 clocks, at sub-clock arrival phases
       (this tree, measured once)
     - ``make rng-delay-full`` and ``make test`` (``rng_arrival_*``, ``rng_delay_sub_*``)
     - 32 quarter-clock arrival phases at zero Doppler for each of 2 Mchip/s and 100 kchip/s and carrier phases of
       0 and 45 degrees (0.85 M and 15.4 M clocks a point), 20 points of Doppler and chip rate through a path of
       0.37 clock
     - -0.49 to +0.36 ns over the arrival phases at 2 Mchip/s (standard error at most 0.006 ns), +0.37 to +0.57 ns at
       100 kchip/s (at most 0.09 ns); -0.24 to +0.59 ns at the 20 points, and the regenerated chip count equal to
       the uplink's at every one. After the switch at zero Doppler +0.41 ns (3 ns path) and +0.40 ns (quarter clock)
     - 58 CPU minutes, 29 min on two jobs
   * - downlink SFDR with the range clock at 2 Mchip/s and 50 kHz Doppler (this tree, measured once)
     - ``make test`` (``sfdr_ranging``)
     - two captures of 16,384 points
     - 100.8 and 102.5 dBc
     - 9 CPU seconds
   * - transparent turnaround delay, nominal 592.5 clocks, after the angle moved to 32 Msps (not the release 1.0 tree)
     - ``make transp-delay-full`` and ``make test`` (``transp_delay_*``, ``transp_short_0_100k``)
     - 20 points of 0.92 M clocks from 500 kchip/s to 2 Mchip/s and on the tone, five 0.5 s records at 100 kchip/s,
       eight arrival phases at 2 Mchip/s and at 100 kchip/s
     - -0.41 to +0.38 ns at the 20 points; at 100 kchip/s over 0.5 s -1.00 to -0.58 ns (-1.00 ns at 0 Hz, standard
       error 0.06 ns); -0.05 to +0.05 ns over one sample of arrival phase at 2 Mchip/s and zero Doppler, -1.19 to
       -0.11 ns at 100 kchip/s (standard error near 2 ns a step)
     - about 40 CPU minutes, 20 min on two jobs at a load average near 30

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` from the RTL of each unit once its own tests pass, with the
fault picked from the operators in ``dv/mutants/operators.txt``. ``make mutants-draw`` draws with ``dv/mutants/draw.sh``:
every file of a unit gets at least its share of six rows, half of the unit's rows fall on control lines where the file
allows, and a unit's rows that are already in the table count, so a later draw only adds rows. A draw can also be
held to part of one file, given as line ranges or as a regular expression on the code
(``dv/mutants/draw.sh 'xnco:rbx_xnco.v:ref_|switch'``). It then adds rows until that part has MUTANT_MIN of them
(six unless set), and its seed takes the part as well, so the same part always gives the same rows. The unit
``top`` is ``rtl/rbx_top.v``. Each row names the test
that must catch it. A mutant is applied to a copy of ``rtl/`` and run in the simulator. ``make mutants`` runs the rows of
``dv/mutants/ci.list`` against their named tests in CI. ``make mutants-full`` runs every row against the unit tests whose
file list holds its file, its own unit's tests first, and then against the top-level tests of every build that holds the
file, until one kills it, and prints killed, survived and equivalent rows per unit. The top-level tests of the builds
with two uplink channels run first, and those with one after them, each group shortest first. A file whose modules
only the second channel instances (``rbx_refsel``) skips the one-channel builds, where it is not elaborated.
``dv/mutants/run.sh --tests`` lists each row's tests without running them. A build error or a
wall-clock time-out is no kill, and a testbench's cycle watchdog is. A survivor either gets a stronger test or is proved equivalent, by eqy or by a
sequential miter from reset (``make mutants-equiv``), and at most two rows are waived in ``dv/mutants/waivers.tsv``.

The table has 202 rows. The first 114, at least five for every unit and shared module, were drawn before the second
uplink channel, M125 to M157 cover that channel, M158 to M163 the shaped chip edge of regeneration, M186 to
M195, picked by hand, the phase floors of the serial stage, M196 to M212, also picked by hand, the status-word
numbers of the ranging DLL, and M213 to M226, picked by hand, the status reads in reset (all three below). M35 to M78 were drawn for the measurement
latch, the downlink modulator, acquisition, the DLL and the shared modules, and M81 to M121 for the units that
other work was still changing then (telecommand demodulator, carrier loop, turnaround unit, regeneration, CORDIC,
down-converter, gain control, register file and code acquisition). M66 left the table because its replication
count is negative and it does not build, and M97 when the shaped chip edge replaced the line it changed. M101,
M103, M104 and M105 left it when the CORDIC's ring was replaced by a pipeline, because their lines are gone
(``dv/mutants/relocate.py``), so the CORDIC now has two rows until the next draw. M122 to M124 were drawn later,
because the measurement latch, the
divider and the multiplier had five rows each.

Every row was run against the test it names with ``make mutants MUTANTS=...``, first on the RTL before the last
round of pipelining and then, with the rows of the carrier loop, telecommand demodulator, turnaround and
down-converter files moved to their new lines, all 114 rows on the release 1.0 tree's RTL: 88 killed, 8 equivalent and
18 listed survivors, the same split as before. The 24 rows of M81 to M121 that survived their named test then ran against every unit test
whose file list holds their file. 22 of them went through ``make mutants-full MUTANT_SCOPE=unit`` (19.5 minutes
on three jobs, 31 CPU minutes), and M110 and M111 through a first full run, where ``agc_ddc`` killed both. That
first run also took the top-level tests, up to 90 a row, and was stopped, because it would have taken several
hours for the survivors. Where a unit test killed a row, the row now names that test. On the same RTL, the
stronger ``dlmod_model`` and ``cpll_lock_pos`` later killed M40 and M91, which leaves 90 killed rows and 16 listed
survivors (``make mutants MUTANTS='M40 M91'``).

Stronger checks in ``acq_peak`` and ``tcd_cic`` then killed M43 and M84, and the sequential miters from reset
described below proved every other survivor equivalent, so the table now splits into 92 killed rows and 22 equivalent
ones, with none waived. Every proof of ``make mutants-equiv`` (the nine eqy scripts and the 16 rows of
``dv/mutants/equiv/miters.tsv``) passed on the tree with the changes since release 1.0, run three at a time in 38
minutes of wall time.

``make mutants-full`` with the top-level tests then ran once over all 114 rows, on the tree with the changes since
release 1.0 and before the second uplink channel (the RTL of those proofs). A row that survives runs every unit test of
its file and then every top-level test of each build that holds it, 86 to 170 tests a row. The run took four jobs for
3 hours 45 minutes. It was finished in two parts on the same tree: M73, M76, M78 and M93 ran in a second run on two
jobs beside it (the first run's copies of them were stopped), and M80, M85, M92 and M95, which the first run had not
reached when it was stopped, in a third. 92 rows were killed, every one by a unit test of the files it touches
before any top-level test ran, and the 22 equivalent rows survived every unit and top-level test, as their
proofs say. No other row survived, none was waived, and no run timed out or failed to build.

A survivor gets a stronger test where the specification gives a value that the mutant breaks, and an equivalence
proof where the change cannot reach an output. The rest are listed in the known issues with their reason, which
for most of them is a reset value that is overwritten before any output or status word can show it. These tests
were made stronger.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Added check
     - Kills
   * - ``rdll_track``
     - Clock tracking hands over to code acquisition on exactly the LOCK_CNT-th update in a row with a strong
       prompt.
     - M17, M46
   * - ``agc_ddc``
     - The clipped-sample count in FULLSCALE stays at zero while no output sample reaches full scale.
     - M109
   * - ``cpll_lock_pos``, ``cpll_lock_neg``
     - The EVENTS counters equal the lock, loss, timeout and false-lock events seen since the reset.
     - M88
   * - ``xnco_props``
     - READY rises only after at least 19 clocks of BUSY, the divider's share of the 24 clocks to a result.
     - M92
   * - ``cordic_random``
     - The mean angle error of the random vectors stays within 0.05 LSB, because half-even rounding leaves no bias.
     - M100
   * - ``reset_core``
     - In a core reset the turnaround NCO reads disabled and its remainder accumulator zero (its phase is zero).
     - M95
   * - ``dlmod_model``
     - Every DAC word is compared with the phase of the modulator numerics, whose fs/4 ramp is counted from the
       reload clock, where the test used to fit the ramp offset to the first word.
     - M40
   * - ``dlmod_phase`` (top level, new)
     - With the turnaround NCO disabled, the DAC word is A cos(pi (n - 10) / 2) in 400 clocks after a commit and
       in 400 clocks from clock 13 after a core reset alone.
     - M40 (not its named test)
   * - every ``tb_cpll`` test
     - AMPLITUDE equals, in every clock out of reset, a model of the amplitude filter written from the carrier loop
       numerics (both roundings half to even, the AMP_SHIFT in force at the step, the new value from the sixth clock
       after the dump's last sample).
     - M91
   * - ``cpll_amp_shift`` (new)
     - The same model while commits in lock set AMP_SHIFT to 15, 1, 8, 0 and 4, each acting on the dump that ends
       at its boundary, and AMPLITUDE holds while the loop is disabled.
     -
   * - ``acq_peak``
     - A clear leaves the peak bin and the peak power at zero until the stream brings a candidate.
     - M43
   * - ``tcd_cic``
     - The subcarrier NCO holds its phase at zero while the unit is disabled.
     - M84

None of the checks before M40 changed the simulator time of its test by more than a second (``make test``). The
amplitude model runs in every clock, and the carrier tests took 0 to 3 s longer in the simulator and 0 to 6 s
longer in Verilator than their committed times, measured at a load average near 20. ``cpll_amp_shift`` takes 4 s
in the simulator and 5 s in Verilator, and ``dlmod_phase`` 2 s in the simulator, with no Verilator build of its
own. M50 and
M83, M87, M89, M96, M99, M110, M111 and M113 needed no new check. Existing unit tests kill them, and their rows
name those tests now. The CI part, ``dv/mutants/ci.list``, holds all 92 killed rows and the three equivalent rows
M10, M16 and M19. Before M40, M43, M84 and M91 joined it, it took 3.3 CPU minutes in ``make mutants`` at a load average near
30, and 3.0 minutes of wall time on two jobs. With the new checks, the miters from reset below and the rows of the
second uplink channel, the rows now split as in this table.


.. list-table::
   :header-rows: 1
   :widths: 24 12 12 14 14

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Listed
   * - acq
     - 6
     - 5
     - 1
     - 0
   * - agc
     - 8
     - 7
     - 1
     - 0
   * - cfg_active (commit)
     - 6
     - 6
     - 0
     - 0
   * - chan_rst
     - 4
     - 4
     - 0
     - 0
   * - cordic
     - 2
     - 2
     - 0
     - 0
   * - cpll
     - 10
     - 8
     - 2
     - 0
   * - ddc
     - 6
     - 6
     - 0
     - 0
   * - divu
     - 6
     - 4
     - 2
     - 0
   * - dlmod
     - 6
     - 5
     - 1
     - 0
   * - fifo
     - 6
     - 6
     - 0
     - 0
   * - meas
     - 6
     - 6
     - 0
     - 0
   * - mul
     - 6
     - 3
     - 3
     - 0
   * - racq
     - 6
     - 5
     - 1
     - 0
   * - rdll
     - 23
     - 21
     - 2
     - 0
   * - refsel
     - 6
     - 6
     - 0
     - 0
   * - regs
     - 19
     - 19
     - 0
     - 0
   * - rgen
     - 10
     - 7
     - 3
     - 0
   * - rst_ctrl
     - 3
     - 3
     - 0
     - 0
   * - rx
     - 6
     - 6
     - 0
     - 0
   * - sctc (in no build)
     - 12
     - 9
     - 1
     - 2
   * - sincos
     - 6
     - 3
     - 3
     - 0
   * - tcd
     - 20
     - 17
     - 2
     - 1
   * - top (``rtl/rbx_top.v``)
     - 9
     - 9
     - 0
     - 0
   * - xnco
     - 11
     - 9
     - 2
     - 0
   * - total
     - 202
     - 175
     - 24
     - 3

A row counts as killed when its named test fails with it on this RTL, and as equivalent when its eqy proof
passes (M72, M73, M81, M82, M112, each run on this RTL) or its miter from reset passes (M10, M16, M19, M42, M45,
M62, M64, M70, M76, M78, M86, M93, M98, M121, M124, see below), and M48 by its eqy proof for the range-clock indices that the
register file accepts. The proofs of M10 and M19 had stopped
working on it, because the turnaround NCO now instantiates the commit module and the multiplier's blocks are
named differently, and were brought up to date. The table below gives every row that survives its named test.

.. list-table::
   :header-rows: 1
   :widths: 8 10 52 30

   * - Row
     - Unit
     - Change and reason it survives
     - Disposition
   * - M10
     - xnco
     - Status word default of 1 where every bit is assigned after it.
     - equivalent (miter and eqy)
   * - M16
     - cpll
     - Wider zero pad of a rounding constant, cut back to the sum's width.
     - equivalent (miter and eqy)
   * - M19
     - rdll
     - Replica register reset value, gone after the first clock, when the product is still zero.
     - equivalent (miter and eqy)
   * - M42
     - dlmod
     - Ranging gain reset value, recomputed on the first clock while the DAC word is held at zero.
     - equivalent (miter)
   * - M43
     - acq
     - Best-bin value after a clear. It shows on ``peak_bin`` until the first candidate of the search.
     - killed by ``acq_peak``
   * - M45
     - acq
     - Decision operand reset value, loaded before every use.
     - equivalent (miter)
   * - M48
     - rdll
     - Range-clock bit default of 1. It only shows with RCLK 6 or 7, which the register file refuses, and its eqy proof
       folds those two indices onto 5.
     - equivalent, listed
   * - M62, M64
     - mul
     - Operand register reset values, overwritten on the first clock. The product is read on its valid or
       schedule, which starts later.
     - equivalent (miter)
   * - M124
     - mul
     - Product register reset value. It shows on ``p`` in the reset clock and the clock after, which the
       users ignore. Run against ``mul_random`` only.
     - equivalent (miter at every user)
   * - M70
     - divu
     - Divisor register reset value, loaded with every start before it is used.
     - equivalent (miter)
   * - M72
     - divu
     - Wider zero pad of the loaded quotient, cut back by the assignment.
     - equivalent
   * - M73
     - sincos
     - 20-bit phases take the widening branch with an empty pad.
     - equivalent
   * - M76, M78
     - sincos
     - Sign pipe and sine register reset values. The sine register shows on the output in the reset clock and the
       clock after, which every user ignores.
     - equivalent (miter, M78 at its users)
   * - M81
     - tcd
     - ``<=`` for ``<`` in the amplitude floor clamp. Both pick the minimum when the raw floor equals it.
     - equivalent
   * - M82
     - tcd
     - Wider mask constant, cut back to the remainder's width.
     - equivalent
   * - M84
     - tcd
     - Mixer phase upper bits set while the mixer is disabled, so that it starts 2^-20 cycle behind.
     - killed by ``tcd_cic``
   * - M86
     - cpll
     - Multiplier valid held high. The output valid is unused, because the products follow a fixed schedule.
     - equivalent (miter)
   * - M93
     - xnco
     - Remainder register reset value. It is read only with READY, which stays low until a result replaces it.
       It also survived ``review_xnco_held``, ``review_xnco_sweep`` and ``coh_switch``.
     - equivalent (miter at ``rbx_xnco``)
   * - M98
     - rgen
     - Filter valid held high while the unit is disabled. The comb stages it enables take zero samples into zero
       state.
     - equivalent (miter)
   * - M160
     - rgen
     - Reset value of the edge sign pipe, overwritten before the first edge window can reach the output.
     - equivalent (miter)
   * - M162
     - rgen
     - Wider sign extension of the slope product, cut back to the width of the sum.
     - equivalent (miter)
   * - M112
     - agc
     - ``>=`` for ``>`` in the output limit. Both give OUT_MAX at OUT_MAX.
     - equivalent
   * - M121
     - racq
     - Sequence rotation register reset value, loaded before its only reader.
     - equivalent (miter, RAM cut out)

Every survivor is proved equivalent (M48 for the range-clock indices that the register file accepts), and none is
waived.

Second uplink channel
^^^^^^^^^^^^^^^^^^^^^

M125 to M157 were drawn from the logic that the second uplink channel added. Most of it sits in files with older
rows, so the draws were held to the lines of each area. M150, which the channel-reset draw took from line 636
of ``rbx_top`` (``wo_valid``), belongs to the reference multiplexers.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Area
     - Draw (``dv/mutants/draw.sh``)
     - Rows
   * - receive chain of one channel
     - ``rx``
     - M125 to M130
   * - reference selection and multiplexers
     - ``refsel``, ``top:rbx_top.v:615-624``
     - M131 to M142, M150
   * - switch logic of the turnaround NCO
     - ``'xnco:rbx_xnco.v:ref_|switch|apply_unseen'``
     - M143 to M148
   * - channel reset
     - ``top:rbx_top.v:627-636`` (MUTANT_MIN=2), ``tcd:rbx_tcd_out.v:154-178,216-218`` (4),
       ``'tcd:rbx_tcd.v:hold \?'`` (1), ``regs:rbx_regs.v:chan_reset`` (2)
     - M149, M151 to M157

Some lines cannot be drawn, because every draw leaves out lines that name ``rst_n`` and port connections. In
``rbx_rx`` that was the channel reset ``chan_rst_n = rst_n & ~hold`` and the reset of ``hold_q``, and the wiring of
``cpll_run`` and of each unit's ports. The reset line of ``chan_reset_q`` in ``rbx_top`` is left out for the same
reason. In ``rbx_rx`` the draw took the reload on release and the five acknowledges under the hold, which are all its
lines that an operator changes.

All 33 rows ran on this tree with ``taskset -c 0-3 make mutants-full MUTANTS='M125 ... M157' JOBS=3``, in 14 minutes of
wall time and 137 simulator runs (21.6 CPU minutes). Every row was killed. None survived, none timed out and none
failed to build. The run listed ``xnco_switch`` and ``refsel_rules`` for the rows of ``rbx_refsel``, ``rx_hold`` for
those of ``rbx_rx``, ``tcd_chan_reset`` and ``rx_hold`` for the telecommand output, ``regs_channel1``,
``regs_channel1_dual`` and ``regs_random_dual`` for the register file, and the two-channel top-level tests ahead of
the one-channel ones for every row. Each row now names the test that killed it.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Rows
     - Killed by
     - What fails
   * - M125 to M130
     - ``rx_hold``
     - The reload on release or an acknowledge of a commit taken under the hold.
   * - M131 to M136
     - ``refsel_rules``
     - The clock model of the selection rule, the change count or the status word.
   * - M137, M138, M140, M141
     - ``dual_fixed_switch``
     - The turnaround relation after the switch to channel 1.
   * - M139
     - ``dual_fade_switch``
     - Code lock falls after the automatic switch, because the ranging units see channel 0's lock.
   * - M142
     - ``dual_switch_rows``
     - EXACT does not return in row T14, because the turnaround NCO watches the wrong channel's ``cpll_run``.
   * - M143, M144, M147, M148
     - ``xnco_switch``
     - EXACT or the turnaround relation across the switch rows.
   * - M145, M146
     - ``xnco_exact``
     - The turnaround relation without any switch.
   * - M149
     - ``dual_commits_after_switch``
     - EXACT is not masked in the first held clock of the reference (T16).
   * - M150
     - ``dual_hold_other`` (new)
     - Channel 0's samples do not reach the ranging units while channel 1 is held.
   * - M151
     - ``tcd_overflow``
     - The serial output and queue in normal running.
   * - M152, M153
     - ``tcd_chan_reset``
     - The finish of a serial bit under the channel reset.
   * - M154
     - ``tcd_cic``
     - ``tc_clk`` high in reset (``rbx_tcd_chk``).
   * - M155
     - ``tcd_loss``
     - Its cycle watchdog. FIFO reads 0 outside the channel reset, and the test waits for 10 queued bits.
   * - M156, M157
     - ``regs_channel1``
     - The CHAN_RESET bits after a write.

In the full run M150 passed all 14 two-channel top-level tests and was first killed by ``rng_wrap``, a one-channel
test, where channel 1's stream is tied off. The two channels' streams carry their samples on the same clocks, so a
multiplexer that takes channel 1's ``wo_valid`` for channel 0 shows only when one channel stops. We added
``dual_hold_other``. It locks both channels with ranging, holds channel 1 in reset for 65,536 clocks while channel 0
is the reference, and checks that the reference stays, EXACT and the turnaround relation hold, the chip count is
checked and code lock holds, and that every sample of channel 0 reaches the ranging units. The DLL coasts on its
carrier aid through a gap of that length without losing code lock, so only the sample count catches M150.
The test passes in the simulator in 411,602 clocks (29 CPU seconds) and in Verilator (34 CPU seconds, with
``make test-long``), and kills M150 as its named test (``make mutants MUTANTS=M150``). A second
``make mutants-full MUTANTS=M150`` with the new test in the list killed it with ``dual_hold_other`` after the 13
other two-channel tests (14 runs, 5.8 CPU minutes). The Verilator run stays out of CI to hold its time.

Six of the new rows joined ``dv/mutants/ci.list``, one or two for each area, each killed by a unit test of 1 to 7
simulator seconds: M126 (``rx_hold``), M133 (``refsel_rules``), M144 and M148 (``xnco_switch``), M152
(``tcd_chan_reset``) and M157 (``regs_channel1``). ``make mutants`` with these six took 14 s of wall time on two
jobs (15 CPU seconds), and the whole CI part, now 101 rows, took 2.0 minutes on three jobs (4.0 CPU minutes)
with 98 killed and the three equivalent rows reported as KNOWN. The rows of ``rbx_top`` stay out of CI, because
only top-level tests kill them. All 33 new rows also ran against their named tests alone (``make mutants`` with
the 33 ids, three jobs, 3.0 minutes and 5.6 CPU minutes), and each was killed.

Shaped chip edge
^^^^^^^^^^^^^^^^

The band-limited chip edge replaced the single-sample edge arithmetic of ``rbx_rgen``. M27 and M99 moved with their
lines (``dv/mutants/relocate.py``), and M97, whose line is gone, left the table. The draw
``rgen:rbx_rgen.v:188-321``, the edge window, the table interpolation and the output of the new logic, gave M158 to
M162. M159 swapped the operands of the alpha saturation into text that does not build, so it left the table too,
and a second draw of the same lines with MUTANT_MIN=7 gave M163. The table was committed before any row ran.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Row
     - Change
     - Result
   * - M158
     - Sign of the shaped edge taken one clock late
     - killed by ``rgen`` at 7.99 Mchip/s, where the next window starts in the clock after the last one
   * - M160
     - Edge sign pipe reset to ones
     - equivalent (miter, SETTLE 3)
   * - M161
     - Edge window never advances
     - killed by ``rgen``
   * - M162
     - Wider sign extension of the slope product
     - equivalent (miter, SETTLE 0)
   * - M163
     - Chip count set to ones while disabled
     - killed by ``rgen``

``make mutants MUTANTS='M27 M99 M158 M160 M161 M162 M163'`` killed M27 (``rgen``), M99 (``rgen_transp``), M158,
M161 and M163, and ``dv/mutants/equiv/run.sh`` proved M160 and M162 equivalent from reset in 20.1 and 22.2 CPU
seconds. The killed rows joined ``dv/mutants/ci.list``, each a run of ``rgen`` of a few seconds.

Channel reset flop
^^^^^^^^^^^^^^^^^^

The channel reset flop and the new serial stage of release 1.1 changed the lines of eight of these rows, and
``dv/mutants/relocate.py`` reported them as gone: M125 to M130 in ``rbx_rx`` (the reload and the acknowledges now
read the flop's outputs) and M151 and M154 in ``rbx_tcd_out`` (the hold branch and the output gate). They left the
table, M126 left ``dv/mutants/ci.list`` with them, and no rows were drawn in their place. M83, M152 and M153 moved to
their new lines, and so did M149 and M150 in ``rbx_top``, whose start of a channel reset now follows the held state.

A draw of ``rx`` and ``chan_rst`` (``MUTANT_MIN=6``) then gave M164 to M169 in ``rbx_rx`` (the reload and the
commit acknowledges of a held channel) and M170 to M173 in ``rbx_chan_rst``, whose four lines with an operator were
all it could draw. The table was committed before any row ran. ``make mutants`` killed M164 to M169 with
``rx_hold`` and M170 to M173 with ``tcd_out_hold_sweep``. M170, M171 and M173 first ran the sweep past the wall-clock
limit, which counts as no kill, so the bench got a cycle watchdog for each case, after which all three fail within
it. All ten joined ``dv/mutants/ci.list``, each a run of a few seconds, so the CI part now has 109 rows.

Suppressed-carrier modules
^^^^^^^^^^^^^^^^^^^^^^^^^^

The modules of ``rbx_sctc`` that are written so far, in no build yet, got twelve rows from a draw of
``sctc`` (``MUTANT_MIN=8``), M174 to M185, one on each file, committed before any row ran. Their unit tests
killed nine, which joined ``dv/mutants/ci.list`` (118 rows). M185 widens a sign extension that the assignment
cuts back, and its miter from reset proves it equivalent. M179 (the derotator's slot counter reset to ones)
and M184 (the cascade's result valid reset to one) survive their unit tests, and their miters from reset
fail two clocks after the reset, so they are not equivalent. No test kills them yet, and both stand in the
known issues.

Split divider
^^^^^^^^^^^^^

The split subtraction of ``rbx_divu`` moved M67, M69 to M72 and M123 down with their lines, and the rows of
``rbx_rgen.v`` by one line (``dv/mutants/relocate.py``). No row's own line changed. The CI rows of both files
(``make mutants MUTANTS='M67 M69 M71 M123 M27 M99 M158 M161 M163'``) were all killed, the divider's rows by
``divu_random``. M70 got a fourth miter, at NUM_W 12 with SPLIT_W 3, which proved it equivalent from reset
as well. No rows were drawn for the new lines of the split.

Phase floors of the serial stage
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The phase floors and the kept closing boundary added lines to ``rbx_tcd_out.v`` after M83, M152 and M153, whose
text ``make mutants`` then no longer found on their rows' lines. ``dv/mutants/relocate.py`` moved them, and all
three were killed again by their named tests, as were M155 in ``rbx_tcd.v`` and M170 to M173 in ``rbx_chan_rst``,
whose lines had not moved.

M186 to M195 were picked by hand rather than drawn, one on each part of the new logic, because a draw of these
lines would have left the latches and the hold path to chance. The table was committed before any row ran.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Row
     - Change
     - Result
   * - M186
     - Rise floor 114/128 instead of 115/128
     - killed by ``tcd_out_floor`` (rise one clock early at H 57)
   * - M187
     - Rise floor 116/128 instead of 115/128
     - killed by ``tcd_out_floor`` (rise late at H 40)
   * - M188
     - Span not saturated at the fall floor
     - survives every unit test, listed (see below)
   * - M189
     - Live nominal word under a hold and the copy in running clocks
     - killed by ``tcd_chan_reset``, where the word reads zero under the hold
   * - M190
     - Take without the ``~out_clk_q`` term
     - killed by ``tcd_out_floor`` (bit taken while ``tc_clk`` is high)
   * - M191
     - Take without the ``~out_armed_q`` term
     - killed by ``tcd_out_floor`` (bit taken before the last bit rose)
   * - M192
     - Mid-symbol crossing never latched
     - killed by ``tcd_out_floor`` (rise held by the floor never comes)
   * - M193
     - Closing boundary never latched
     - killed by ``tcd_out_floor`` (fall waits for a second boundary)
   * - M194
     - Fall needs both the low half and the latched boundary
     - killed by ``tcd_out_floor`` (every fall one clock late)
   * - M195
     - Rise under a hold without its floor
     - killed by ``tcd_out_floor_hold``

``taskset -c 0,1 make mutants MUTANTS='M186 ... M195' JOBS=2`` took 9 s of wall time, each run 0.5 to 2.9 s in
the simulator. M195 first named ``tcd_out_hold_sweep`` and survived it, because the sweep's decisions come 1 or 2
clocks after the boundary and its rise floor then never holds a repeated rise. In ``make mutants-full
MUTANT_SCOPE=unit`` ``tcd_out_floor_hold`` killed it, whose decisions come up to 75 clocks after the boundary, and
the row now names that test. The nine killed rows joined ``dv/mutants/ci.list``, which now has 127 rows and took
66 s of wall time on two jobs (110 CPU seconds).

M188 passed all 25 unit tests of its file in the same run. The span differs from the stage's only once it has
passed the fall floor, and it wraps at four nominal half symbols (2^41 in units of the word). In ``rbx_tcd_out``
alone a symbol clock that stalls that long shows it, so no miter of the unit can prove it equivalent. In
``rbx_tcd`` the DTTL holds the symbol word within 26 percent of the nominal word, and a phase that reads the span
starts at a take or a rise and ends within two halves of the symbol clock, about 2.7 nominal half symbols at most.
No test of the specified stage can therefore reach the wrap, and the row stands in the known issues.

Status-word numbers of the ranging DLL
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Most testbenches include the RTL's register includes and name status words through their constants, so a word
number changed in ``rbx_rdll_regs.vh`` changes in the testbench as well. ``rng_status_freq`` (top level) and
``rdll_status_words`` (unit) name the DLL's words by their numbers on the register page. M196 moves FREQ_HI from
offset 2 to offset 3, where INT_LO overwrites it, so FREQ_HI reads zero at the top's ports. M196 to M212 were picked
by hand: each moves one status-word number or one field of STATE by one (COUNT_HI, the last word, downwards).

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Change
     - Result
   * - M196
     - FREQ_HI 2 to 3
     - killed by ``rng_status_freq`` (FREQ_HI reads 0, every sample off by 2^35) and by ``rdll_status_words``
   * - M197
     - STATE 0 to 1
     - killed by ``rdll_status_words``
   * - M198, M199
     - FREQ_LO 1 to 2, INT_LO 3 to 4
     - killed by ``rdll_status_words``, and by ``rng_status_freq`` (INT_LO only through its exact loop sum)
   * - M200 to M207
     - INT_HI, AMPLITUDE, ERROR, RECIP, PHASE_A, PHASE_B, COUNT_LO up by one, COUNT_HI 11 to 10
     - killed by ``rdll_status_words``
   * - M208 to M211
     - STATE fields: state, LOCK, LOAD_PENDING, strong run up by one bit
     - killed by ``rdll_status_words``
   * - M212
     - STATE weak run 16 to 17
     - killed by ``rdll_status_words`` (weak run read after the uplink is taken away in code tracking)

Against the other tests the same 17 changes fare worse. Run against the 24 top-level tests of
``top_rng_files.f``, ``regs_top`` and ``rdll_track`` in the simulator (17.5 minutes on three jobs), only the moves of
STATE, INT_HI, PHASE_A, PHASE_B and the LOCK bit are killed, and M196 is among the 12 survivors. ``make mutants``
over M196 to M212 took 12 s of wall time on two jobs (``taskset -c 0,1``), and the 17 rows joined
``dv/mutants/ci.list``, which now has 144 rows.

Status reads in reset
^^^^^^^^^^^^^^^^^^^^^

The register file returns each group's status reset values from constants while the group's live flop is low.
In a zero-delay simulation the units' registers are cleared in the same time step, so a read path without the mask
gives the same words at the top's ports, and only a bench that drives other words in reset can tell. The
register-file benches do: their stand-in units drive words that match no reset value, in reset too. M213 to M226
were picked by hand on the new lines, and ``make mutants`` killed all 14 with the tests below (3 minutes on two jobs
at a load average near 12). They joined ``dv/mutants/ci.list``, which now has 158 rows. The new lines moved 16 older rows of the register file
and the top (M31, M32, M114 to M117, M137 to M142, M149, M150, M156 and M157), which ``dv/mutants/relocate.py``
followed to their new lines, and ``make mutants`` killed all 16 again with their named tests.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Change
     - Result
   * - M213
     - the mask removed, status words read from the units in reset
     - killed by ``regs_stat_live``
   * - M214
     - the mask inverted
     - killed by ``reset_status_first``
   * - M215 to M217
     - the channel live flop without the core live flop, the output without it, the two channels' holds swapped
     - killed by ``rst_live``
   * - M218 to M220
     - a channel 0 group on ``core_live``, channel 0's telecommand group on channel 1's flop, channel 1's
       down-converter group on channel 0's flop
     - killed by ``regs_stat_live`` (M218) and ``regs_stat_live_dual``
   * - M221
     - the reset controller's hold inputs tied low at the top
     - killed by ``reset_status_dual``
   * - M222 to M224
     - the AGC, carrier loop and telecommand STATE reset constants changed
     - killed by ``reset_status_first``
   * - M225, M226
     - the build field left out of the MEAS and RGEN STATE reset constants
     - killed by ``reset_status_first_transp``

Equivalent mutants
^^^^^^^^^^^^^^^^^^

The eqy scripts in ``dv/mutants/equiv`` match the registers of the two copies by name and prove the logic between
them, so they cannot show that a changed reset value never reaches an output. For those rows we build a sequential
miter instead. ``dv/mutants/equiv/run.sh`` applies the row to a copy of ``rtl/`` as before, and
``dv/mutants/equiv/miter.py`` reads both copies of the module named in ``dv/mutants/equiv/miters.tsv``, flattens
them, turns every register into a port and connects both to the same inputs. The asynchronous resets are taken as
synchronous (SymbiYosys's ``async2sync``), as in the other proofs. Every output is compared in every clock. Each
row is proved in two SymbiYosys tasks:

* from reset, a bounded run of SETTLE + 2 clocks with the reset asserted in the first clock only, which also checks
  that the state relation holds from clock SETTLE on. ABC ``bmc3`` and smtbmc with Bitwuzla run side by side,
  and the first to finish decides. ABC alone stalled for 14 minutes on ``rbx_sincos`` (M76) and ``rbx_dlmod``
  (M42), which Bitwuzla decided in seconds and in 8.4 minutes;
* one induction step with the reset released (smtbmc with Bitwuzla): from any two states in the relation, the
  outputs are equal and the next states are in the relation again.

The relation is equality of every register, except that a register named in the HOLD column is compared only
while its condition holds. The INVARIANT column adds a condition over both copies to the relation, where plain
equality is not inductive. A reset in the middle of a run returns the copies to the start of the first task, so
the two tasks together are an unbounded proof. The script turns undefined bits into free inputs of each copy and
refuses a module with a latch. A task that runs longer than ``MITER_TIMEOUT`` (900 s) fails as undecided. For M45
the decision operand is compared only from the second step of the multiply, where it is loaded, for M70 the
divisor only while the divider is busy.

A datapath register without reset powers up with the same free value in both copies, which is assumed in the
first clock. ABC would start it at zero instead and prove too little, so such a row runs Bitwuzla alone. A RAM
has no reset either, and a flop RAM of up to 4096 bits would otherwise be compared word by word. We cut it out
instead: the CUT column names the RAM module (``rbx_ram_sp``), which is kept as a black box in both copies and
turned into ports. Its address, enable, write enable and write data become outputs, compared in every clock like
the unit's own, and its read data becomes one free input shared by both copies. If both copies request the same
accesses in every clock, and both RAMs start with the same contents, the two RAMs hold the same words at all
times and return the same read data. The shared free input covers every contents the RAM can have, so the proof
holds for any power-up contents.

Where the module itself shows the changed value on an output, its miter gives a trace and we prove the row at
every module that instantiates it instead. For M78 these are ``rbx_cpll`` (``rbx_cpll_wipe`` passes the sine to
the false-lock detector as a port, so the wipe-off alone is not equivalent either), ``rbx_tcd_mix`` and
``rbx_dlmod`` (which holds both sin/cos instances of the downlink). The CPU times below are the script's own,
with both engines counted, at a load average of 12 to 19 on the eight-core machine. The 32 miters took 34
CPU minutes together on the release 1.0 tree's RTL. M98 and M121 were run later on this RTL, at a load average near 10.

.. list-table::
   :header-rows: 1
   :widths: 8 40 14 38

   * - Row
     - Module and parameters
     - Run from reset
     - CPU seconds
   * - M62, M64
     - ``rbx_mul``, STAGES 2, 3 and 4, 16 by 16 bits
     - 4 clocks
     - 4.3, 4.6, 6.4 for each row
   * - M70
     - ``rbx_divu``, default, BITS_PER_CLK 2, BITS_PER_CLK 3 with PARALLEL, NUM_W 12 with SPLIT_W 3
     - 2 clocks
     - 2.7, 2.9, 5.5, 1.7
   * - M45
     - ``rbx_acq_peak``
     - 2 clocks
     - 19.2
   * - M42
     - ``rbx_dlmod``
     - 8 clocks
     - 719 (Bitwuzla decided it after 8.4 minutes)
   * - M76
     - ``rbx_sincos``
     - 6 clocks
     - 38.4
   * - M78
     - ``rbx_cpll``, ``rbx_tcd_mix``, ``rbx_dlmod``
     - 6 clocks
     - 238.3, 28.2, 107.1
   * - M86
     - ``rbx_cpll_fldet``
     - 2 clocks
     - 74.9
   * - M19
     - ``rbx_rdll_corr``
     - 5 clocks
     - 32.3
   * - M10
     - ``rbx_xnco``
     - 2 clocks
     - 26.8
   * - M16
     - ``rbx_cpll_wipe``
     - 2 clocks
     - 42.3
   * - M93
     - ``rbx_xnco``
     - 2 clocks
     - 26.6
   * - M98
     - ``rbx_rgen_transp``, with the comb valid flags in the invariant
     - 2 clocks
     - 166.9
   * - M121
     - ``rbx_racq``, fold RAM cut out
     - 2 clocks
     - 182.2

M10 and M93 ran on the release 1.0 tree's RTL, while the turnaround unit was being changed elsewhere. ``rbx_xnco_ratio`` shows the M93 remainder on its ``r`` output, so M93 is proved at ``rbx_xnco``, where
the remainder is compared only while READY is high.
M86 needs no relation of its own, because the valid pipe that it drives is removed as unread when the module is
prepared, and the rest of the state is equal.

M124 is the product register of the three-stage ``rbx_mul``, and ``p`` reads -1 instead of 0 in the reset clock
and the clock after. Its miters at the users prove it for every three-stage instance, each from reset over 6
clocks. All twelve rows ran again on this RTL with ``dv/mutants/equiv/run.sh M124`` (11.1 CPU minutes at a load
average near 10), which the times below are from:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Module
     - Instances
     - CPU seconds
   * - ``rbx_agc`` (with its detector and loop)
     - 3
     - 39.2
   * - ``rbx_dlmod``
     - 3
     - 123.3
   * - ``rbx_rgen_transp`` (with its six half-band stages)
     - 10
     - 157.0
   * - ``rbx_rdll_loop``, ``rbx_rdll_corr``
     - 1 each
     - 57.3, 25.7
   * - ``rbx_cpll_filt``, ``rbx_cpll_lockdet``, ``rbx_cpll_fldet``, ``rbx_cpll_wipe``
     - 1 each
     - 45.9, 24.6, 55.7, 84.4
   * - ``rbx_ddc_hb``, ``rbx_tcd_mix``
     - 1 each
     - 12.3, 30.1
   * - ``rbx_acq_fft`` (power RAM cut out, 22 registers without reset)
     - 1
     - 32.6

As a check of the RAM cut, the killed rows M08 (``rbx_acq_fft``) and M119 (``rbx_racq``) were run through the same
miters, and both fail from reset and in the step.

The miters of the module gave traces for two more rows:

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Row
     - Module
     - Trace
   * - M43
     - ``rbx_acq_peak``
     - A clear in the clock after the reset leaves ``peak_bin`` at 1023 instead of 0 until the first candidate.
       ``acq_peak`` now checks this and kills the row.
   * - M84
     - ``rbx_tcd_mix``
     - With the mixer disabled, ``mix_phase`` reads 0xFFFFF00000 instead of 0 from two clocks after the reset on,
       and the enabled mixer starts 2^-20 cycle behind. ``tcd_cic``, where the unit stays disabled, now checks
       that the phase is zero and kills the row.

The miters of M10, M16 and M19 prove them from reset, so they no longer need the two waivers, and
``dv/mutants/waivers.tsv`` is empty. Their eqy scripts still run in ``make mutants-equiv``.

M98 holds the filter valid of ``rbx_rgen_transp`` high while the unit is disabled, so after an enable one extra
valid runs down the six CIC combs ahead of the first sample. The valid flags then differ between the copies, and
plain equality fails. The invariant of its row allows exactly that difference. The extra flag may only be set
in the mutant, and at its stage and every later one the comb data must be zero. At every later stage the stored
last input and both valid flags must be zero as well. The filter input must be zero while the input valid differs. Every comb then takes a zero
sample into zero state, and the integrators see the same zero. For M121 the rotation register of ``rbx_racq``
is compared only in the evaluation states after EV_INIT, which loads it (state 3, step not 0), and the fold RAM is
cut out.

Coverage
--------

Every Verilator run of ``make test`` records line, branch and cover-point coverage. ``make coverage`` merges the runs of
all tests, keeps the points in ``rtl/`` (the SRAM simulation models are left out), and reports lines and branches per unit
and in total against the 90% target. A source line counts as covered when any run executed it, whatever the instance. Lines
left out of the figures are listed in ``dv/coverage/exclusions.tsv``, each with its reason. The cover points of the test
plan are the ``cover property`` labels listed in ``dv/coverage/cover_points.txt``, and each must be hit by at least one
run. The figures and the verdicts are written to ``build/coverage/report.txt``. A figure below target is a failure unless
it is listed in the known issues.

In a full ``make ci`` run of this tree, the 138 Verilator runs merged gave 98.8% of the RTL lines, 97.8% of the branches
and all 14 cover points of the test plan (``make coverage``). No line is excluded. The report counts only modules that some
run instantiates, and every file in ``rtl/units`` and ``rtl/common`` had coverage points in that run. The line figure
includes the lines of the constant tables (the sin/cos, twiddle, log and halfband tables), which are nearly all hit.

The unit tests carry most of it. Their Verilator runs alone, with six short top-level runs (``make test`` of the
unit tests, then ``dv/coverage/report.py`` over those 76 runs), gave 98.1% of the lines, 97.4% of the branches and
all 14 cover points, so the top-level Verilator runs that left CI for its time budget cannot take CI below the
target.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Each property is written twice in one checker module: as an
immediate assertion for the proof and as a concurrent assertion for simulation, where the same checker runs in a unit test.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Properties
     - Depth and simulation
   * - ``tcd_out``
     - The telecommand output stage with a 4-entry queue and free decisions, lock and TREADY: TVALID and TDATA hold until
       TREADY, the queue grows only by a decided bit under bit lock, and from a counter clear with an empty queue the bits
       taken less the bits dropped equal the bits queued plus the bits sent, so no bit is lost or duplicated.
     - bounded, 24 clocks, enough to fill, overflow and drain the queue. The same checker is bound to ``rbx_tcd_out`` in
       every unit and top-level test.
   * - ``tcd_out_hold``
     - The same stage behind the channel reset flop (``rbx_chan_rst``) as in ``rbx_rx``, with a free channel reset bit
       and free decisions, lock, ``sym_half``, EN and TREADY. The flop follows the bit one clock late, agrees with its
       data copy, and gives the reload in exactly the first clock after it releases, also after the core reset. While
       ``rst_n`` stays high TVALID and TDATA hold until TREADY, and from the second held clock TVALID is high only for
       the beat offered before. From the second held clock the serial pins follow the rules of the interface
       specification, section Channel reset, clock by clock, through any release as well. In normal running each edge
       of ``tc_clk`` comes in the clock after its crossing of ``sym_half`` and its floor have both passed, and a
       decision while ``tc_clk`` is high or before the last bit has risen leaves ``tc_bit`` alone. Every low phase of
       ``tc_clk`` lasts at least the rise floor and every high phase not cut by EN at least the fall floor. Until a
       floor holds an edge, every rise and every fall under a hold or after a release also ends a phase no shorter
       than the shortest half of the symbol clock that the stage followed.
     - complete proof by induction over two clocks, for phases of any length up to the unit's 24-bit count. The same
       checkers are bound to ``rbx_tcd_out`` and ``rbx_chan_rst`` in the telecommand unit tests and ``rx_hold``.
   * - ``tcd_out_hold_free``
     - ``tcd_out_hold`` with the nominal word a free constant from 2^36 to 2^37, so half a nominal symbol lasts 4 to 8
       clocks and the floors hold edges and turn decisions away.
     - complete proof by induction over two clocks.
   * - ``tcd_out_release``
     - ``tcd_out_hold`` from the reset, bounded, as a run that reaches a hold, a release during a finishing bit and a
       second hold without the strengthening invariants of the induction.
     - bounded, 20 clocks.
   * - ``tcd_out_floor``
     - The serial stage with H from 6 to 12 clocks and a steered ``sym_half`` whose halves last 1 to 16 clocks. A
       bit enters only while ``tc_clk`` is low and the bit before has risen, BITS steps by one per bit, ``tc_bit``
       changes only on an entry or on a cut by ``out_en``, which pulls both pins low. Every rise ends a low phase of
       at least ceil(115 H / 128) clocks from the change of ``tc_bit``, every fall that is not a cut a high phase of
       at least ceil(123 H / 128) clocks, and each entered bit rises exactly once unless it is cut.
     - complete proof by k-induction over 52 clocks. Not run in simulation.
   * - ``tcd_out_floor_hold``
     - The same floors behind the channel reset flop, with a free channel reset bit, a free ``sym_half`` and EN set,
       so they also hold for the phases that a bit finishing under a hold or after a release repeats.
     - complete proof by k-induction over 24 clocks.
   * - ``tcd_out_floor_cover``, ``tcd_out_floor_hold_cover``
     - Covers from the reset: a rise held by the low floor and a fall held by the high floor after an older edge of
       ``sym_half``, and a rise and a fall of a bit finishing under a hold, each on its floor to the clock.
     - cover runs to 40 and 48 clocks.
   * - ``fifo``
     - ``rbx_fifo`` at depth 4: the count equals pushes less pops, the flags and ``in_ready`` follow the count, and the pop
       with the same number as an arbitrary push returns its word, so nothing is lost, duplicated or reordered.
     - bounded, 24 clocks, enough to fill and drain the FIFO several times. ``fifo_random`` runs the same checker at
       depth 16.
   * - ``commit``
     - One commit group (reset control, register-file group and the unit's active copy) with both reset pins free: out of
       both resets and outside the reload clock the unit runs with exactly the committed words, each copy changes only on
       its own strobe, pending rises only on a commit request and falls on the edge of the acknowledge, an idle unit
       takes a pending commit in the next clock unless it defers it, and a reload finds either the core just out of
       reset or the reset configuration committed. With a free hold bit per channel and a channel reset flop for each
       beside the reset control, the live outputs equal their reset nets in every clock: ``core_live`` the core
       reset, ``apb_live`` the register-file reset and each ``chan_live`` bit its channel's reset flop.
     - complete proof by induction. ``commit_props`` runs the same checkers under random resets, holds and commits.
   * - ``refsel``
     - ``rbx_refsel`` with free locks, policy words, commits, reloads and reset. A take is a reload or a commit
       acknowledge. At a take a fixed policy names its channel, and the automatic policy the one channel in lock or the
       preferred channel if both or neither are. Outside a take a fixed policy keeps the reference, and the automatic
       policy moves it exactly when the active channel is out of lock and the other is in lock, so never to a channel
       out of lock. ``ref_change`` is high exactly in the clock before ``ref_sel`` changes, ``evt_change`` follows it
       one clock later, CHANGES adds one per change and wraps at 32 bits, and STATE reads the reference, both locks and
       the policy in use.
     - complete proof by induction over two clocks. ``refsel_rules`` runs the same checker.
   * - ``xnco``
     - The uplink NCO and ``rbx_xnco`` with free frequency requests and configuration, and the apply hold connected
       as in ``rbx_cpll``. In every clock where ``xnco_exact`` was set before and after, the downlink phase moved by q plus the remainder carry, the remainder by r
       less N on a carry and the uplink phase by F, where q and r are the ratio unit's result for the applied word F and
       the M and N in use. The remainder and r stay below N. In every clock, exact or not, the phase and the remainder
       move by the increment and remainder step of the status words, so no commit or apply makes the phase jump.
     - complete proof by induction over one clock. ``xnco_props`` runs the same checker with the real ratio unit.
   * - ``xnco_return``
     - The ``xnco`` harness with the ratio unit ready at most 24 clocks after its start, commits at any clock, and a
       reload only where the ``commit`` proof allows one. Every apply in coherent mode
       finds q and r ready, and ``xnco_exact`` is set from the first apply after a commit until the next commit of M,
       N or the mode, so the relation of ``xnco`` holds over that whole stretch.
     - complete proof by induction over one clock. ``xnco_props`` checks the 24-clock latency of the real ratio unit.
   * - ``xnco_algebra``
     - One such clock keeps N dP_dn + dR = M dP_up modulo 2^40 when N q + r = M F modulo 2^40, for every 40-bit q and F
       and 12-bit M and N.
     - complete, combinational. ``xnco_props`` checks the relation itself every clock.
   * - ``xnco_switch``
     - Two carrier NCOs with a dump every 64 clocks (d = 3), ``rbx_refsel`` with free locks and policy commits, and
       ``rbx_xnco`` with the ratio unit's 24-clock contract, wired through the reference multiplexers of ``rbx_top``.
       Channel resets, loop run and skipped dumps are free. No commit is taken in a decision clock or while the switch
       waits for its division (T13, T14). When the new reference makes its words every 64 clocks, its first word made
       in the switch clock or later comes within 64 clocks, EXACT stays low until that word's apply and is set in the
       clock after it, so by clock 113 (T12). With no word made or waiting, EXACT is set by clock 26 (T14, T16). From
       the first load after a switch EXACT stays set until a commit of M, N or the mode, the next switch, or an apply
       of a word made before the switch.
     - bounded, 64 clocks, with 8-bit words and M and N below 4. ``make formal-long`` runs the same harness to 116
       clocks (``xnco_switch_bound``) and, with the step checker of ``xnco``, to 182 clocks
       (``xnco_switch_relation``). The unit test ``xnco_switch`` simulates the same rows.
   * - ``xnco_switch_step``
     - The ``xnco_switch`` harness with full 40-bit words, any M and N and the ratio contract at any latency. In every
       clock where ``xnco_exact`` was set before and after, across any number of switches and channel resets, the step
       relation of ``xnco`` holds against the active reference's carrier NCO: the downlink phase moved by q plus the
       remainder carry, the remainder by r less N on a carry, and the active reference's phase by its applied word F,
       where q and r are the contract's result for F and the M and N in use.
     - complete proof by induction over one clock.
   * - ``xnco_switch_return``
     - ``xnco_switch_step`` with the ratio contract ready at most 24 clocks after its start, and every claim of
       ``xnco_switch``: the commit rule (T13, T14), the T12 timing (first word within 64 clocks, EXACT low until its
       apply and set in the clock after it), EXACT set by clock 26 with no word made or waiting (T14, T16), and EXACT
       held from the first load after a switch until a commit of M, N or the mode, the next switch, or an apply of a
       word made before the switch.
     - complete proof by induction over one clock, at full width.
   * - ``divu``, ``divu_split``, ``mul``
     - ``rbx_divu`` at 11 by 4 bits and 3 bits a clock from side-by-side compares (``PARALLEL``), as the ratio unit
       uses it, and at one bit a clock with the subtraction cut after 2 bits (``SPLIT_W``), as the chip reciprocal
       uses it: quo den + rem = num and rem < den for the latest start, an all-ones quotient for a zero divisor.
       ``rbx_mul`` at 8 by 5 bits in its four-stage quarter form: the product of the operands four clocks back, and
       ``out_valid`` follows ``in_valid``.
     - complete proofs by induction over 6, 16 and 5 clocks. The 16 clocks of ``divu_split`` are more than one
       division, so a wrong result shows as a counterexample and not only as a failed induction.
       ``ratio_parts_props`` runs the same checkers on both dividers, and ``divu_random`` and ``mul_random`` check
       other widths.
   * - ``rgen``
     - The code NCO and generator (``rbx_rdll_gen``) with ``rbx_rgen`` in the regenerative build, all inputs free. While
       enabled, with code lock in the two clocks of a chip end, the chip count steps by exactly the carry out of the
       code NCO's phase plus frequency word 15 clocks earlier (the chip-end strobe follows the carry by a clock, and the
       turnaround takes 14). A gated output holds plus or minus 2047 for the chip 14 clocks back outside the 12-clock
       window of a chip change, stays within plus or minus 2047 inside one, and a muted one holds zero. The gate
       follows code lock and EN of 14 clocks back outside a window and holds its value inside one.
     - complete proof by k-induction over 20 clocks. ``rgen_props`` runs the same checker.
   * - ``cpll_seq``
     - ``rbx_cpll_seq`` with free events, false-lock decisions and boundaries. The set in use (wide set, or level k
       with its dump length) changes only in the clock after a dump boundary or while disabled, and each change in lock
       moves K1 of the set in use by at most a factor of four up or down.
     - complete proof by induction over two clocks. ``cpll_seq_props`` runs the same checker.

The proofs treat the asynchronous resets as synchronous, so a reset that lands between clock edges is covered by the
simulations (``reset_commit_race``, ``review_reset_assert``) and not by the proofs.

Proofs of the invariants
^^^^^^^^^^^^^^^^^^^^^^^^

Each of these proofs is complete: it ends in a passed base case and a passed induction step, and any other end (a
counterexample, a failed induction step or a time-out) fails ``make formal``. A proof that
``dv/tests/known_issues.list`` names as failing is reported as KNOWN when it ends in a counterexample, and fails
``make formal`` when it passes or ends in any other way, so that the list is kept true. No proof is listed at present.
The strengthening invariants that the
induction needs sit in the harness (``fv_*.sv``) next to the assumptions, read the units' ports and a few plainly named
registers, and are proved along with the properties. They are not run in simulation.

*Turnaround.* The specification asks for N times the downlink phase to equal M times the uplink phase modulo the word.
Summed over any run of exact clocks, the step relation of the ``xnco`` proof and the identity of ``xnco_algebra`` give
N dP_dn + dR = M dP_up modulo 2^40 over the whole run, through every apply. A commit of M, N or the mode clears
``xnco_exact`` on its own edge, so the relation restarts with a new reference when q and r are loaded again, on the
next apply or, with no word waiting, as soon as they are ready. We split the proof because the direct form, with the products in the checker, did not finish in ten minutes: the solver has to match
products of different registers across the clock. The harness (``fv_xnco.sv``) puts the real ``rbx_cpll_nco`` and
``rbx_xnco`` together with free requests, configuration words, ``cfg_reload`` and ``cfg_pending``, which covers every
order of commits and applies that the register file can make. The ratio unit is replaced by its contract
(``fv_xnco_ratio.sv``): a start latches the word, M and N, and after any number of clocks without a new start, ready
rises with a free q and a free r below N. This covers the unit's 24 clocks and any other latency. Its promise
N q + r = M F modulo 2^40 is the assumption of ``xnco_algebra``. The unit's divider and multiplier are proved only at
reduced widths (``divu``, ``mul``), and its one's-complement sign step only in simulation (``xnco_exact`` against floor
division, ``xnco_props`` on every exact clock). A full-width proof of the sign step did not finish within two minutes,
and the divider and multiplier were not tried at full width.

The ``xnco_return`` proof adds when ``xnco_exact`` comes back. A commit that enters coherent mode or changes M or N
reruns the divider, and ``rbx_xnco`` holds the carrier NCO's due apply until the result is ready. The proof shows that
every apply in coherent mode then loads q and r, so ``xnco_exact`` is set from the first apply after the commit on. It
bounds the ratio unit's latency at 24 clocks, which ``xnco_props`` checks for the real unit on every start. Commits
come at any clock with any words, closer than the register file can make them. The one assumption on them is that a
reload comes only in the clock after the core reset ends, or with the reset configuration committed, which the
``commit`` proof shows for the reset control and the register-file group. Without it the induction step fails on a reload late
in a held apply, which cannot happen in the block. The carrier NCO gives up the hold 32 clocks after the apply is due,
so the unit takes no commit that reruns the divider 56 clocks or more after the word arrived until the apply has passed,
and none on an apply clock. An earlier form of the proof assumed such commits at least 25 clocks apart, because a
disabled unit took every commit at once: a commit that cleared EN late in a held apply, followed one clock later by
one into coherent mode, left the apply without a result. The unit now defers those commits also while disabled. The
proof also covers the queue of a word that arrives during a run for the word in use.

*Chip regeneration.* The harness (``fv_rgen.sv``) feeds ``rbx_rgen`` from the real code NCO with free frequency words,
phase loads, code selection, configuration and commits. The checker counts chip ends from the NCO's own arithmetic, the
carry out of phase plus frequency word, and not from the chip-end strobe. Summed over any run of locked clocks, the
regenerated count grows by exactly the number of NCO overflows 13 clocks earlier, so no chip is gained or lost. The one
assumption is that code lock is set only while the code NCO runs, as the DLL's tracking state implies. The proof leaves
out the values inside an edge beyond their full-scale bound (the shaped step, which ``rgen`` checks) and the transparent
build. The script maps the edge table to logic after ``prep``, because induction would otherwise start the table's
memory in any state.

*Stepped hand-over.* The harness (``fv_cpll_seq.sv``) runs the sequencer on its own with free events, boundaries,
acquisition results and enable. The false-lock decision is free too, with no tie to the detection, so it covers every
order of the two. It assumes one configuration for the whole run, because a commit of new coefficients is a step that
software takes. It assumes the wide set to lie between a quarter of and 4^8 times the tracking set in K1, both limits
included, or both K1 to be zero, which are exactly the pairs that the register file lets a COMMIT through. SETTLE is
left free. It also assumes a lock decision in pull-in to come only after a dump boundary in pull-in, which holds because the lock window of at least
2^14 samples is longer than the longest dump of 2^13. The checker takes K1 of the set in use as the sequencer's outputs
define it, K1_wide or K1_track 4^k, and compares mantissa and shift exactly. The level search tests one level every
two clocks from a registered test, and one more invariant says that this test belongs to the level held whenever the
sequencer marks it current. The shift clamp to 0 and 63 and the
coefficient register in ``rbx_cpll`` are outside the harness. Without the range assumption, a bounded run finds a first
step of about 2^27 for a wide set far above 4^8 times the tracking set, because the level search starts at level 7, and a
step of about 77 up to a tracking set wider than the wide set. The register file refuses both at the COMMIT.

*Reference selection.* The harness (``fv_refsel.sv``) drives ``rbx_refsel`` with free locks, shadow and committed
policy words, pending bits, reloads and core resets. The one assumption is that neither word holds MODE 3, which the
register file refuses. Reloads come at any clock, also where the ``commit`` proof allows none, so the rule is shown for
every take the unit can see. The checker keeps its own copy of the policy in use and checks each clock against the rule
of the clock before. The strengthening invariants say that this copy equals the unit's active policy, which never holds
MODE 3. Planted faults in a copy of the unit (a move under the automatic policy with the other channel out of lock, the
wrong channel at a take with one channel in lock, the old PREF at a take, a count that follows the event) each give a
counterexample within 8 clocks.

Channel reset of the telecommand outputs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The harness (``fv_tcd_out_hold.sv``) runs ``rbx_tcd_out`` with a 4-entry queue behind ``rbx_chan_rst``, wired as in
``rbx_rx``, and leaves the channel reset bit and every other input free. The checker measures, in running clocks, the
clocks from the symbol boundary that the stage saw to the rise of ``tc_clk`` and the clocks for which ``tc_clk`` stays
high, and counts a bit as clocked when its ``tc_clk`` falls in running clocks. From the second held clock on, and
while a bit carried over a release finishes, it predicts both pins clock by clock and compares. The phases are
counted in 24 bits, as in the unit, which covers half a symbol at 4 bit/s.

The checker also counts the floors as the stage does. It adds the nominal word in every clock from each take and each
rise, and under a hold and while a carried bit finishes it adds its own copy of the word of the last running clock,
because the harness, like ``rbx_tcd``, gives the stage a zero word in held clocks and in the reload clock. In normal
running it predicts each edge of ``tc_clk``. A rise comes in the clock after the first crossing of ``sym_half`` since
the take and the rise floor have both passed. A fall comes in the clock after ``sym_half`` is low and the fall floor
has passed, so a boundary that passed before a late rise already counts. A decision is taken only while ``tc_clk`` is
low and no bit waits for its rise. Any other decision is turned away, and ``tc_bit`` must keep its value through it.

The pulse-width checks need no assumption on ``sym_half``. The checker counts the nominal word over every run of
``tc_clk`` and checks that each rise ends a low phase of at least the rise floor, and each fall that is not a cut by
``out_en`` a high phase of at least the fall floor. It also keeps the shortest half of the symbol clock that the stage
has followed, from the boundary it saw to a rise of ``sym_half`` and over the high phase of a bit in normal running,
and checks every rise of ``tc_clk``, and every fall that the stage timed itself, against it. That check stops once a
floor has held an edge, because a rise or a fall held past the symbol clock can leave the next phase shorter than the
symbol half, though never shorter than its floor.

``tcd_out_hold`` gives the stage a nominal word of a one-clock half symbol, so the floors never hold an edge and the
stage follows ``sym_half`` exactly. ``tcd_out_hold_free`` runs the same harness with a free constant word of a 4 to 8
clock half symbol, where the floors hold edges and decisions are turned away. Decisions are free in both, also while
``tc_clk`` is high. The strengthening invariants tie the checker's stage (waiting, high, tail or idle), counts,
boundary and carry flags, floor count, pending mid-symbol crossing, word copy and measured phases to the serial
stage's registers, and bound the stored phases and the current run of ``tc_clk`` below by the shortest half while no
floor has held an edge. The floor count over the current run of ``tc_clk`` is bound below by the stage's own count.
The induction holds for every phase length, so it covers every bit rate and the shortest bit that a free ``sym_half``
allows (one clock low, one high). Planted faults in a copy of the unit each give a counterexample within 8 clocks
from the reset: a risen first bit dropped by the hold, a finishing high phase one clock short, the new bit admitted
before a symbol boundary, and the reset flop's data copy held through the core reset.

Floors of the serial phases
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The floor harness (``fv_tcd_out_floor.sv``) checks the stage at its pins only. Its checker
(``rbx_tcd_out_floor_props.sv``) sees a bit enter when BITS steps, and adds up the nominal word over each phase, so
a phase of n clocks passes its floor when n F0 reaches 115 x 2^32 or 123 x 2^32, which is ceil(115 H / 128) or
ceil(123 H / 128) clocks without a division. The word may change only while EN has been low for two clocks, because
the stage cuts every phase there. The harness keeps each half of ``sym_half`` to 16 clocks while EN is set, as the
symbol NCO never stops while enabled. Under that bound a bit that is not cut rises within 48 clocks and falls
within 48 clocks of its rise, which the checker asserts as well. Those two bounds put every bit that the checker
tracks inside the 52-clock induction window, so the proof needs no invariant on the stage's registers.

The old stage, given a ``sym_nominal`` input that it ignores, fails at step 5 from the reset. A bit enters with
``sym_half`` rising in the same clock, and ``tc_clk`` rises one clock later, where the floor at H = 6.7 clocks asks
for 6.

Behind the channel reset a bit can be dropped or finish on stored lengths without a sign at the pins, so the
``tcd_out_floor_hold`` task keeps only the floors, BITS and the rule that ``tc_bit`` takes a new value only on an
entry (or on the edge into a held clock, where BITS reads zero) and may otherwise only fall while ``tc_clk`` is low.
EN stays set, so no phase is cut. The stored lengths can outlast any depth, so the induction needs one invariant on
the stage. While a bit is in flight its copy of the nominal word equals the harness's word, as in ``tcd_out_hold``.

The release rule closes a fault of release 1.1. A release during a finishing bit left that bit counted as clocked,
so the first bit decided after the release finished at the next channel reset instead of being dropped. Now a bit
whose ``tc_clk`` is high at the release finishes and clears the count, a bit that has not risen is dropped, and no
new bit enters until a symbol boundary has passed with ``tc_clk`` low. ``tcd_release_mid_bit`` shows both cases
clock by clock in the unit bench, and ``tcd_out_hold_sweep`` runs a hold and a release at every clock of a
40-clock bit.

Proofs of the reference switch
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``xnco_switch`` harness (``fv_xnco_switch.sv``) builds the part of ``rbx_top`` that a switch touches: one
``rbx_cpll_nco`` a channel, reset by the core reset or its channel reset, ``rbx_refsel`` with free locks that drop in a
channel reset, the multiplexers of the carrier words, applies, run and channel-reset start by ``ref_sel``, and
``rbx_xnco`` with the ratio contract of ``xnco_return`` (ready at most 24 clocks after the start). Each channel's loop
dumps every 64 clocks at a phase that is free after the core reset and after each channel reset, and it may skip any
dump. Its run signal is free and not tied to its requests, which covers more than the block does. The turnaround and
policy commits come at any clock with any words, and a reload only where the ``commit`` proof allows one. The core reset
comes only at the start, so a core reset during a switch is left to the simulations.

The T12 check applies when the new reference makes its words every 64 clocks. We take that to hold in the decision
clock when it has asked for a word at every dump for the last 65 clocks and made its last word at most 63 clocks
before, or when it has asked at every dump since its start, made no word yet and started at least a clock before. Its
next word then comes 1 to 64 clocks after the decision clock (j in the row), which the proof checks as well. The check
is given up when the run stops, a dump is skipped, the unit leaves coherent mode, another switch comes, or a commit is
taken after that word, because T5, T6 and T8 then apply.

The depth follows from the rows. With a word behind it, the earliest decision clock is clock 66 after the reset,
because of the 65 clocks of requests. The word comes by 64 clocks later, its apply 48 clocks after that, and EXACT is
checked in the next clock, clock 113 after the decision clock, which is clock 179. So ``xnco_switch_relation`` runs
182 clocks, two more than the 180 steps that this needs. Because both dump phases are free, a decision in clock 66
can fall at every offset to the new reference's words and to the old reference's words and applies, up to 63 clocks
after the old reference's word (a held apply later than that is not reached). ``xnco_switch_bound`` at 116 clocks
reaches the T12 check only for a decision in clock 2, before either channel has made a word, and the T14 check for a
decision up to clock 89. ``xnco_switch`` at 64 clocks, in ``make formal``, covers the commit rule, the T14 and T16
check for a decision up to clock 37, the first part of the T12 check for a word made up to clock 14, and the exact flag
after any load in those 64 clocks.

The words are cut to 8 bits and M and N to 1 to 3 so that the proofs finish. The timing does not depend on the words,
and equal and unequal M and N are both reached. The relation itself is the step checker of ``xnco``
(``rbx_xnco_props``) on the active reference's phase, and of the bounded runs only ``xnco_switch_relation`` includes
it. The ratio contract may be ready in fewer than 24 clocks, so the T14 load is checked as coming by clock 25, not in
it. The 24 clocks of the real unit are checked by ``xnco_props``. The solver runs bit-level BMC (``abc bmc3``), because the SMT solvers of
the other proofs took about 30 s a step by step 17 at full width.

Faults planted in a copy of ``rbx_xnco`` show what the short proof sees. Without the switch wait in the commit
deferral, ``xnco_switch`` fails in clock 2 (a commit taken in the decision clock). Without the load block while the
switch waits, it fails in clock 4 (EXACT set before the new reference's word is applied). With the word in use taken
from the old reference, the relation harness still passes at 40 clocks, because every carrier word is zero until the
first apply, so that fault is left to ``xnco_switch_relation`` at its full depth and to the unit test.

The relation itself is proved by induction in ``xnco_switch_step``. It runs the step checker of ``xnco`` on the active
reference's phase in the same harness, with full-width words, M and N of any value and the ratio contract ready after
any number of clocks. It closes at depth 1, as ``xnco`` does. Summed with ``xnco_algebra``, it gives N dP_dn + dR = M
dP_up modulo 2^40 of the new reference's NCO over every run of exact clocks after a switch, from the first load of q and
r on. ``xnco_switch_return`` adds the 24-clock latency of the ratio unit and proves every other claim of the bounded
runs in the same way, also at full width and for any M and N: the commit rule of T13 and T14, the T12 timing, the T14
and T16 load, and EXACT held from the first load after a switch. The bounded runs are kept because they give traces from
the reset, but they no longer bound what is proved.

The strengthening invariants are those of ``xnco`` with the active reference's NCO in place of the one NCO, plus three
for the switch. A word waiting in ``rbx_xnco`` is the active reference's issued word, of the same age, except in the
first clock of that reference's channel reset. The run in flight is tied to the waiting word or the word in use only
once the switch has started its run (``xnco_switch_q`` low), and EXACT is low while the switch waits. Both channels'
NCOs keep the issue and apply invariants of ``xnco``.

``xnco_switch_return`` adds the invariants of ``xnco_return`` on the same terms, and a few more. No word waits in
``rbx_xnco`` while the switch waits, and an issued word of the active reference has its own waiting word once it came
after the last switch. The switch's start counts as a rerun for the age of the run in flight, because it too can start
a run for the word in use. For T14 the run started by the switch is tied to the clocks since the decision. For T12 the
invariants describe each channel's words: its count equals the clocks since its last word, the dump after a word falls
at most 62 clocks after it while no dump is skipped, and a channel that no apply hold has reached since the last
switch issues its words exactly 64 clocks apart. An apply hold reaches only the active reference, and a channel that
was held before a switch applies its word at most two clocks after it, so its next word is at most 64 clocks after
the decision, as T12 says. From the first word of the new reference the proof follows its count to the apply at clock
48 and the load in the same clock.

Four faults planted in copies of ``rbx_xnco`` each make the induction step of both proofs fail within 5 s: the word in
use taken from the old reference (the switch's run divides a word other than the one in use), no load block while the
switch waits (in ``xnco_switch_return`` the T12 check itself fails), the old reference's waiting word kept over a
switch, and EXACT kept over a switch. Three more fail ``xnco_switch_return``: no apply hold while a run is not ready, no
switch start for a reference without words (the T14 invariant fails), and no switch wait in the commit deferral (the
commit rule itself fails). Each breaks one of the invariants above in a step from a state that meets them all. Such a
step is not a trace from the reset, so this shows that the proof does not pass these faults, not how they would show at
the outputs.

The induction says nothing about whether its checks are ever reached. ``xnco_switch_cover`` in ``make formal-long``
therefore covers them from the reset with 8-bit words and M and N below 4: the T14 load (EXACT set at clock 26 after
the decision, reached at step 27), the T12 load (EXACT set in the clock after the apply, step 52), and an exact step
after that load on a nonzero carrier word with M and N unequal (step 53). The run took 11 min 8 s (10 min 33 s of
CPU), five minutes of it after the last cover was reached.

Wall times of one ``make formal`` run, which runs the proofs one after another, on the eight-core machine at a load
average of 25 to 35 from other jobs and a simulation run of our own alongside:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Wall time
   * - ``xnco``, ``xnco_return``, ``xnco_algebra``
     - 3 s, 4 s, 1 s
   * - ``divu``, ``mul``
     - 7 s, 3 s
   * - ``divu_split``
     - 9 s at a load average of 11
   * - ``rgen``
     - 9 s
   * - ``cpll_seq``
     - 32 s (7 s of CPU)
   * - ``xnco_switch``
     - 82 s (53 s of CPU)
   * - all ten proofs
     - 3 min 30 s (2 min 7 s of CPU), of which ``fifo`` took 120 s
   * - ``refsel``, ``tcd_out_hold``, ``tcd_out_release``
     - 2 s, 3 s, 4 s (1 s, 2 s and 3 s of CPU), each run alone with the command of ``make formal`` at a load average
       of 20
   * - all 13 proofs
     - 2 min 17 s (2 min 12 s of CPU) at a load average of 19 to 22 and no simulation of our own, of which ``fifo``
       took 78 s. ``tcd_out_release`` fails, and ``make formal`` reports it as KNOWN (below).

   * - all eleven proofs, with ``xnco_switch``
     - 4 min 40 s (3 min 3 s of CPU), of which ``fifo`` took 118 s
   * - ``xnco_switch_step``, ``xnco_switch_return``
     - 5 to 7 s and 9 s (5 to 7 s and 9 s of CPU), three runs each alone with the command of ``make formal`` on two
       cores at a load average of 9 to 10
   * - all 16 proofs, with ``xnco_switch_step`` and ``xnco_switch_return``
     - 3 min 58 s (3 min 38 s of CPU) on two cores at a load average of 9 to 10, with cover runs of our own on the same
       cores. ``tcd_out_release`` fails as listed.
   * - ``tcd_out``, ``tcd_out_hold``, ``tcd_out_release`` with the channel reset flop
     - 3 s, 1 s and 5 s in a ``make formal`` run in which all 16 proofs passed, ``tcd_out_release`` among them.
   * - ``tcd_out_hold``, ``tcd_out_hold_free``, ``tcd_out_release`` with the phase floors
     - 1 s, 3 s and 4 s in a ``make formal`` run on two cores in which all 18 proofs passed in 1 min 55 s.
   * - ``tcd_out_floor``, ``tcd_out_floor_hold`` and their cover runs
     - 41 s, 49 s, 1 s and 18 s (55 s, 52 s, 2 s and 18 s of CPU) in a ``make formal`` run on two cores at a load
       average of 6 to 11, in which all 22 proofs passed in 3 min 35 s.

The ``xnco_switch`` rows come from a later run on four of the cores at a load average of 12 to 14, with the two
proofs of ``make formal-long`` sharing those cores. In that run ``xnco_switch_bound`` passed its 116 clocks in 11 min
29 s (7 min 54 s of CPU), which is why it is not in ``make formal``. ``xnco_switch_relation`` had reached 58 of its 182
clocks after 17 minutes, and each clock took longer than the last, so it was stopped and has not been run to its
depth. Below 50 clocks it cannot see a wrong word divided, because no word has been applied yet and every carrier
word is still zero.

Netlist checks
--------------

Three targets outside CI check the gate-level netlists of the three builds. Each build is synthesized once more for
them (``make layout-synth-BUILD``), with the constraints and kept units of ``make synth``, and that netlist is the one
that is laid out, proved against the RTL and simulated. Every figure below names the make target that gave it, and the
wall times were taken on the shared eight-core machine.

``make equiv-BUILD`` proves the synthesized netlist of a build equal to its RTL, with the SRAM macros compared at their
pins and the synthesis stages as hints, and ``make equiv-BUILD EQUIV_NETLIST=routed`` does the same for the routed
netlist (``6_final.v`` of the layout, with the clock tree, repair and hold buffers) without hints. The claim is that
every start state of the netlist behaves as some start state of the RTL (registers need not pair one to one), with one
clock, so glitches and clock-domain crossings are not covered. Only a proof passes; an undecided or unmatched point, a
time-out of the budget (one hour unless ``EQUIV_BUDGET`` sets another) or any other end fails.

On this tree no check gave an answer. The synthesized netlists of all five builds, from the RTL of commit b27331a,
were checked with a 40-minute budget, all five at once at a load average of 10 to 16. ``make equiv-regen``,
``make equiv-transp``, ``make equiv-regen2`` and ``make equiv-cmdrx2`` ended after 31 to 39 minutes, each with no
relation found between the registers. ``make equiv-cmdrx`` with ``EQUIV_RESET='rst_n presetn'``, which holds both
resets low for three clocks before the compare, used its budget. Six compare points at the output register of the
telecommand serial stage stay open in ``regen`` and ``transp``, and the figures of each run are in Timing
constraints, section Equivalence. The routed
netlists were not checked. The figures below are those of the release 1.0 tree, where the synthesized and the routed
netlists of all three builds were proved. The synthesized ones (``make equiv-BUILD``) took 5, 4 and 3 minutes for the
regenerative, transparent and command receiver builds.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Build
     - Routed netlist (``make pnr-BUILD``)
     - Result (``make equiv-BUILD EQUIV_NETLIST=routed``)
   * - regenerative
     - 300,223 cells after layout, from 234,644 synthesized
     - equivalent, with the four SRAM macros compared at their pins; 23 minutes
   * - transparent
     - 251,196 cells after layout, from 193,333 synthesized
     - equivalent, with the three SRAM macros compared at their pins; 10 minutes
   * - command receiver
     - 202,645 cells after layout, from 157,111 synthesized
     - equivalent, with the three SRAM macros compared at their pins; 10 minutes

The gate-level wrapper ``dv/gate/rbx_top_gate.sv`` takes the place of ``rbx_top`` under the top-level testbench. Its
ports come from the netlist, whose modules are renamed ``gate_rbx_*``. A copy of the RTL runs beside it on the same
inputs, and at every falling clock edge from eight clocks after both resets every output bit that the RTL drives to a
known value must equal the netlist's. The internal nets that the tests read and the checkers that
``dv/chk/rbx_top_bind.sv`` binds in an RTL run are taken from the RTL copy, which the output comparison ties to the
netlist. ``rbx_gate_known_chk`` requires the control outputs (``pready``, ``pslverr``, ``irq``, the ``tc_*`` outputs,
``tm_clk`` and ``agc_gain``, and with two channels also the ``tc1_*`` outputs and ``agc1_gain``) of the netlist to be
known from eight clocks after both resets, and a test fails on any clock in which one is not. The simulator runs in four
states from X, with the kit's cell models, ``-nospecify`` and the project's SRAM models. The short tests sit in
``dv/gate/rbx_gate_tests.sv``, which is bound into ``tb_top`` and uses its tasks and verdict:

* ``gate_lock`` (transponder builds) locks the carrier loop on an unmodulated uplink at rest, checks the lock flag
  through the APB, and after 64,000 clocks in lock compares the downlink phase with 880/749 times the uplink phase for
  64,000 clocks (peak-to-peak under 0.01 cycle), with the exact turnaround checker running.
* ``gate_tc`` (command receiver) locks the carrier and the telecommand demodulator at 32 kbit/s on a 64 kHz subcarrier,
  waits for 64 bits on the serial output that match the sent bits, and runs the stream and serial checks of the
  top-level telecommand tests (no bit error, every stream beat a serial bit in order, no timing or range error).
* ``gate_dual_switch`` (regenerative build with two channels) locks both carrier loops on one clean uplink, with
  channel 0 driving the coherent downlink at 880/749, and reads both lock flags through the APB. It then commits the
  automatic policy preferring channel 0 and blocks channel 0's antenna. The loss count is 1, so channel 0 drops its
  lock within two lock windows and the reference moves to channel 1 as row T12 of the turnaround table. The switch is
  checked with the helpers of the RTL switch tests: EXACT low in the switch clock and high again 48 to 562 clocks after
  it, the exact turnaround checker running again from the load with no failure in the run, no DAC phase step larger
  than the ones before the switch, and the downlink within 0.01 cycle peak-to-peak of 880/749 times the reference's NCO
  phase across the switch. The reference STATE, CHANGES and FLAGS.REF_CHANGE are read back at the end.
* ``gate_dual_tc`` (command receiver with two channels) runs the uplink and settings of ``dual_lock_cmd`` on both
  channels, reads both channels' carrier and bit lock flags through the APB, waits for 64 more bits on both serial
  outputs and runs the stream and serial checks of the two-channel tests on both channels.

The two-channel tests also run on the RTL, in the simulator in ``make test-long``. Their file lists
(``dv/gate/top_regen2_rtl_files.f`` and ``dv/gate/top_cmdrx2_rtl_files.f``) put ``rbx_top`` itself under the testbench
and define ``RBX_GATE_RTL``, which leaves out the netlist comparison. Both passed there in 542,000 and 549,000 clocks.

Every row below ran with ``make gate-sim-BUILD`` on the netlists that ``make layout-synth-BUILD`` synthesized from the
RTL of commit b27331a for the layouts of ``make pnr-BUILD``, at a load average of 10 to 16.

.. list-table::
   :header-rows: 1
   :widths: 14 16 40 30

   * - Build
     - Test
     - Netlist
     - Result (``make gate-sim-BUILD``)
   * - regenerative
     - ``gate_lock``
     - ``build/layout/regen/synth/rbx_top.v`` (239,709 cells)
     - passed: lock after 262,158 clocks, 0.0033 cycle peak-to-peak, 390,241 clocks compared with no mismatch;
       3 minutes
   * - transparent
     - ``gate_lock``
     - ``build/layout/transp/synth/rbx_top.v`` (223,818 cells)
     - passed: lock after 262,158 clocks, 0.0033 cycle peak-to-peak, 390,241 clocks compared with no mismatch;
       1 minute
   * - command receiver
     - ``gate_tc``
     - ``build/layout/cmdrx/synth/rbx_top.v`` (159,969 cells)
     - passed: carrier lock after 262,155 clocks, 64 bits checked with no error on either interface, 545,199
       clocks compared with no mismatch; 1 minute
   * - regenerative, two channels (``regen2``)
     - ``gate_dual_switch``
     - ``build/layout/regen2/synth/rbx_top.v`` (397,826 cells)
     - passed: lock after 262,265 clocks on channel 0 and 262,268 on channel 1, switch to channel 1 228,930 clocks
       after the block, EXACT back 102 clocks after the switch clock, DAC phase step 0.00047 cycle at the switch
       (0.00046 before), 0.00065 cycle peak-to-peak against the reference, turnaround checked in 541,593 of 541,818
       clocks, 541,803 clocks compared with no mismatch; 2 minutes
   * - command receiver, two channels (``cmdrx2``)
     - ``gate_dual_tc``
     - ``build/layout/cmdrx2/synth/rbx_top.v`` (318,432 cells)
     - passed: carrier lock after 262,265 and 262,268 clocks, 66 and 82 bits checked with no error on either
       interface of either channel, 549,183 clocks compared with no mismatch; 4 minutes

The gate-level tests run the netlist that was synthesized for the layout, not the routed one, and no equivalence check
of this tree ties the two. The netlist's internal nets are not observed: the checkers and the internal readings of the tests see
the RTL copy.
