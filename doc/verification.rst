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
(``rbx_apb_chk``), the commit handshake (``rbx_regs_chk``), the carrier loop's apply timing and reset quiet (``rbx_cpll_chk``),
and no regenerated chip gained or lost in code lock (``rbx_rgen_chk``, bound in the regeneration unit test and at the
top level, where every test adds its failures to the verdict).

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
says: one for the five regenerative groups and one for the two command-receiver groups. The simulator still runs
each group from its own list, because it seeds the random state of each process in the order of declaration, so
a shared list would change the stimulus of every test. A new group joins the shared build of its RTL build by a
name on that line.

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
   * - AGC detector, loop, step compensation, 20 dB step
     - ``agc_detector``, ``agc_loop``, ``agc_ddc``, ``agc_step``
   * - FFT acquisition, detection, noise alone, cycle counts
     - ``acq_fft``, ``acq_peak``, ``acq_detect``, ``acq_blocks16``, ``acq_noise``, ``acq_noise_top``
   * - acquisition hand-over and re-acquisition at the top level
     - ``acq_lock_0``, ``acq_lock_p100k``, ``acq_lock_m100k``, ``acq_lock_p195k``, ``acq_lock_m195k``, ``acq_reacquire``
   * - carrier loop lock, ramp, dump change, PM lock, false lock, timeout, commit
     - ``cpll_lock_pos``, ``cpll_lock_neg``, ``cpll_dump_change``, ``cpll_pm_lock``, ``cpll_false_lock``,
       ``cpll_acq_handover``, ``cpll_timeout``, ``cpll_commit``, ``cpll_nco_apply``, ``cpll_wipe_dump``
   * - carrier phase-error target, readout, commit on the ramp
     - ``cpll_pll_bl300_snr10`` to ``cpll_pll_bl3000_snr30``, ``cpll_pll_readout_bl300``, ``cpll_pll_readout_bl3000``,
       ``cpll_pll_commit``, ``cpll_uplink_dump``, ``phase_err_short``
   * - lock and track across plus or minus 200 kHz, coherent downlink at three ratios
     - ``lock_track_m200k``, ``lock_track_m100k``, ``lock_track_0``, ``lock_track_p100k``, ``lock_track_p200k``
   * - lock under modulation and at low loop SNR
     - ``lock_mod_d3``, ``lock_low_snr``
   * - bandwidth and dump-length commit at the maximum Doppler rate
     - ``bw_commit_ramp``
   * - exact turnaround, coherent and non-coherent switching
     - ``xnco_exact``, ``coh_switch``
   * - downlink modulator and SFDR
     - ``dlmod_model``, ``dlmod_sfdr``, ``sfdr_carrier``, ``sfdr_tm``
   * - ranging DLL, code acquisition, regeneration
     - ``rdll_track``, ``racq``, ``rgen``
   * - DLL code jitter at 50 dBHz
     - ``rdll_jitter_q``, ``rdll_jitter_h``, ``rng_jitter_top``, and ``make -C dv/bench/rdll full``
   * - turnaround delay across Doppler, chip rate and arrival phase
     - ``rng_delay_*``, ``rng_phase_sweep`` (the other combinations in ``dv/bench/rdll/full.list``)
   * - code acquisition at the top level, noise alone, composite wrap, loss of code lock, coherent switch while ranging
     - ``rng_code_acq``, ``rng_noise``, ``rng_wrap``, ``rng_loss``, ``rng_coh_switch``
   * - register file: errors, commit, collisions, flags, random traffic, each build's map
     - ``regs_errors``, ``regs_commit``, ``regs_collide``, ``regs_flags``, ``regs_random``, ``regs_transp``, ``regs_cmdrx``,
       ``regs_top``
   * - each reset alone in mid-traffic, both resets, access in the first clock after each reset, reset in the clock of a commit
     - ``regs_rst_core``, ``regs_rst_apb``, ``regs_rst_both``, ``reset_core``, ``reset_apb``, ``reset_commit_race``,
       ``review_reset_assert``
   * - commits that disable a unit or meet an idle unit
     - ``review_commit_disable``, ``regs_commit``
   * - narrow tracking bandwidth and re-acquisition, false lock on an idle-pattern sideband
     - ``review_narrow_reacq``, ``review_false_lock_idle``
   * - carrier lock floor on noise alone, stepped hand-over, rate average, readout after lock
     - ``lock_noise_alone``, ``cpll_handover_steps``, ``cpll_rate_average``, ``acq_readout_snr20``
   * - telecommand demodulator: CIC, loop arithmetic, Costas and DTTL lock, stream, overflow, lock loss, commit, ranges
     - ``tcd_cic``, ``tcd_loop``, ``tcd_lock_32k``, ``tcd_lock_16k``, ``tcd_lock_1k``, ``tcd_lock_800``, ``tcd_stream``,
       ``tcd_overflow``, ``tcd_loss``, ``tcd_commit``, ``tcd_range``, ``tcd_ber_32k``
   * - telecommand at the top level: rates and subcarriers, idle pattern, 4 bit/s under the ramp, random TREADY,
       overflow, lock loss with bits queued, 20 dB step, commits, resets, the command-receiver build
     - ``tc_32k_64k``, ``tc_1k_16k``, ``tc_idle_32k``, ``tc_4bps_2k``, ``tc_4bps_64k``, ``tc_stream_random``,
       ``tc_overflow``, ``tc_lock_drop_queued``, ``tc_carrier_loss``, ``tc_signal_step``, ``tc_commit_running``,
       ``tc_commit_idle``, ``tc_reset_core``, ``tc_reset_apb``, ``tc_cmdrx``
   * - telecommand loss at 32 kbit/s and Eb/N0 estimate
     - ``tcd_bench_ber``, ``tcd_bench_ebn0``, and ``make bench-tcd``
   * - measurement latch: carrier cycles against an integer sum, code fields, PPS and register latches, overrun, each
       build
     - ``meas``, ``meas_pps_p150k``, ``meas_pps_m150k``, ``meas_sw``, ``meas_code_p60k``, ``meas_pps_transp``,
       ``meas_sw_transp``, ``meas_pps_cmdrx``, ``meas_sw_cmdrx``
   * - transparent turnaround: CORDIC, filter against its model, delay across Doppler and chip rate, filter response and
       SFDR at the top level, coherent switch while ranging in both transponder builds
     - ``cordic_random``, ``rgen_transp``, ``transp_delay_*``, ``transp_filter``, ``transp_sfdr``,
       ``transp_coh_switch``, ``regen_coh_switch``
   * - formal properties run in simulation
     - ``fifo_random``, ``commit_props``, and the output-stage checker bound in every telecommand test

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

The CPU times below were measured on this tree with the runner's own records (``make test``, ``make formal``,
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
   * - formal proofs, model check, 59 CI mutants
     - 1.6, 0.1, 1.4

The transparent build and the 46 top-level Verilator runs left in CI were not timed in full. Seven top-level
Verilator runs that were timed ran at 12,000 to 36,000 clocks a second (6 to 118 CPU seconds), and from the clock
counts of the simulator runs the 46 take about 50 CPU minutes at 20,000 clocks a second. CI then needs about 135
CPU minutes, close to 70 minutes on two cores. This is an estimate. The whole of ``.ci/run`` has not been timed on
two cores.

A run that does not fit goes out of ``make test`` by a ``long=`` token on its line of ``dv/tests/tests.list``
(``long=vlt`` for its Verilator run, ``long=sim,vlt`` for the whole test), and ``make test-long`` runs it outside
CI. ``make test`` must stay within about 150 CPU minutes, so that coverage, the proofs, the CI mutants, the model
check and the uneven end of each step fit in the rest of the 90 minutes. At about 130 CPU minutes now, that leaves
room for roughly 20 CPU minutes of new runs, a few top-level tests in the simulator. A new top-level test therefore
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
   * - Verilator runs of ``tc_idle_32k``, ``tc_carrier_loss``, ``tc_signal_step``, ``tc_commit_running``,
       ``tc_reset_core``
     - Top-level telecommand tests of 2 to 4 M clocks. The unit tests of ``rbx_tcd`` and the other top-level
       telecommand tests run the same unit in Verilator.
   * - ``make mutants-full``
     - Every mutant against all its tests, up to several hours. CI runs the rows of ``dv/mutants/ci.list``.
   * - ``make bench-cpll``, ``make bench-tcd``, the full-length lists of the benches
     - Full-length statistics, hours of simulation.
   * - ``make mutants-equiv``, ``make synth``
     - Equivalence proofs of the waived mutants, and synthesis of each build.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` from the RTL of each unit once its own tests pass, with the
fault picked from the operators in ``dv/mutants/operators.txt``. ``make mutants-draw`` draws with ``dv/mutants/draw.sh``:
every file of a unit gets at least its share of six rows, half of the unit's rows fall on control lines where the file
allows, and a unit's rows that are already in the table count, so a later draw only adds rows. Each row names the test
that must catch it. A mutant is applied to a copy of ``rtl/`` and run in the simulator. ``make mutants`` runs the rows of
``dv/mutants/ci.list`` against their named tests in CI. ``make mutants-full`` runs every row against the unit tests whose
file list holds its file, its own unit's tests first, and then against the top-level tests of every build that holds the
file, shortest first, until one kills it, and prints killed, survived and equivalent rows per unit. A build error or a
wall-clock time-out is no kill. A survivor either gets a stronger test or is proved equivalent by eqy
(``make mutants-equiv``), and at most two rows are waived in ``dv/mutants/waivers.tsv``.

The table has 73 rows. M35 to M78 were drawn for the measurement latch, the downlink modulator, acquisition (FFT and
peak search), the DLL and its code generator, and the shared commit, FIFO, multiplier, divider and sin/cos modules.
M66 left the table because its replication count is negative and it does not build. The units that other work was
still changing (carrier loop, telecommand demodulator, turnaround ratio, regeneration, CORDIC, down-converter, AGC,
register file and code acquisition) get their rows with ``make mutants-draw`` once that work has landed. Each row
was run against the test it names (``make mutants``, and ``make mutants MUTANTS=...`` for M35 to M78). M51 also ran
in ``make mutants-full``, where ``xnco_exact`` killed it, so its row now names that test. M46 and M48 survived all
66 of their tests there (the DLL's unit tests and benches and every regenerative top-level test).
Equivalent rows are those with an eqy proof. CI runs the 30 earlier rows and the 29 new rows that their tests
kill.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 16 16

   * - Unit
     - Rows
     - Killed
     - Survived
     - Equivalent
   * - acq
     - 6
     - 4
     - 2
     - 0
   * - agc
     - 3
     - 3
     - 0
     - 0
   * - cfg_active (commit)
     - 6
     - 5
     - 1
     - 0
   * - cpll
     - 3
     - 2
     - 0
     - 1
   * - ddc
     - 3
     - 3
     - 0
     - 0
   * - divu
     - 6
     - 4
     - 2
     - 0
   * - dlmod
     - 6
     - 4
     - 2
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
     - 5
     - 3
     - 2
     - 0
   * - racq
     - 2
     - 2
     - 0
     - 0
   * - rdll
     - 6
     - 2
     - 3
     - 1
   * - regs
     - 2
     - 2
     - 0
     - 0
   * - rgen
     - 2
     - 2
     - 0
     - 0
   * - sincos
     - 6
     - 3
     - 3
     - 0
   * - tcd
     - 3
     - 3
     - 0
     - 0
   * - xnco
     - 2
     - 1
     - 0
     - 1

M34 is a listed known issue. The 14 new survivors have not been through ``make mutants-full`` in full, so they are
not in ``dv/mutants/ci.list``. Ten of them change the reset value of a register (M40, M42, M43, M45, M50,
M62, M64, M70, M76, M78). M72 widens the zero padding of a concatenation that the assignment truncates to the
register's width, and M73 sends the 20-bit phase of every instance through the widening branch with a pad of no
bits, so both look equivalent, but neither has a proof yet. M46 and M48 change control terms of the DLL lock count
and the code generator's clock bit.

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
   * - ``fifo``
     - ``rbx_fifo`` at depth 4: the count equals pushes less pops, the flags and ``in_ready`` follow the count, and the pop
       with the same number as an arbitrary push returns its word, so nothing is lost, duplicated or reordered.
     - bounded, 24 clocks, enough to fill and drain the FIFO several times. ``fifo_random`` runs the same checker at
       depth 16.
   * - ``commit``
     - One commit group (reset control, register-file group and the unit's active copy) with both reset pins free: out of
       both resets and outside the reload clock the unit runs with exactly the committed words, each copy changes only on
       its own strobe, pending rises only on a commit request, and an idle unit takes a pending commit in the next clock.
     - complete proof by induction. ``commit_props`` runs the same checker under random resets and commits.

The proofs treat the asynchronous resets as synchronous, so a reset that lands between clock edges is covered by the
simulations (``reset_commit_race``, ``review_reset_assert``) and not by the proofs.
