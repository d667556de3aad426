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

Built this way with line and branch coverage, at four jobs and two builds at a time on an eight-core machine
with a load average between 20 and 27, the base build took 7.6 minutes, the acquisition build 8.3 minutes and
the ranging build 5.4 minutes. Each build is meant to stay within ten minutes at four jobs.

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

A line of ``dv/tests/tests.list`` narrowed to ``engines=sim`` takes too long in Verilator for the test budget. Its
Verilator run is in ``dv/tests/long.list`` and runs with ``make test-long``, outside CI.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` from the RTL of each unit once its own tests pass, with the
fault picked from the operators in ``dv/mutants/operators.txt``. Each row names the test that must catch it. ``make mutants``
applies every row to a copy of ``rtl/`` and runs that test. A survivor either gets a stronger test or is proved equivalent by
eqy (``make mutants-equiv``), and at most two rows are waived in ``dv/mutants/waivers.tsv``.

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

Netlist checks
--------------

Three targets outside CI check the gate-level netlists of the three builds. Each build is synthesized once more for
them (``make layout-synth-BUILD``), with the constraints and kept units of ``make synth``, and that netlist is the one
that is laid out, proved against the RTL and simulated. Every figure below names the make target that gave it, and the
wall times were taken on the shared eight-core machine at a load average between 15 and 80.

``make equiv-BUILD`` proves the synthesized netlist of a build equal to its RTL, with the SRAM macros compared at their
pins and the synthesis stages as hints. The claim is that every start state of the netlist behaves as some start state of
the RTL (registers need not pair one to one), with one clock, so glitches and clock-domain crossings are not covered. Only
a proof passes; an undecided or unmatched point, a time-out of the one-hour budget or any other end fails.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Build
     - Netlist
     - Result (``make equiv-BUILD``)
   * - regenerative
     - ``build/layout/regen/synth/rbx_top.v``, 229,240 cells, 29,484 registers
     - equivalent: 70 output and 630 macro pin points; 49 minutes, 4.7 GB
   * - transparent
     - ``build/layout/transp/synth/rbx_top.v``, 196,192 cells, 25,087 registers
     - equivalent: 70 output and 474 macro pin points; 30 minutes, 4.1 GB
   * - command receiver
     - ``build/layout/cmdrx/synth/rbx_top.v``, 156,959 cells, 19,611 registers (the flat form)
     - equivalent: 70 output and 474 macro pin points; 23 minutes, 3.4 GB

The routed netlist of the command receiver (``make equiv-cmdrx EQUIV_NETLIST=routed``, ``6_final.v`` of its layout,
199,739 cells with the clock tree, repair and hold buffers) is equivalent to the RTL as well, with 70 output and 474
macro pin points, without hints, in 26 minutes and 1.6 GB. The routed netlists of the two transponder builds have not
been checked.

The gate-level wrapper ``dv/gate/rbx_top_gate.sv`` takes the place of ``rbx_top`` under the top-level testbench. Its
ports come from the netlist, whose modules are renamed ``gate_rbx_*``. A copy of the RTL runs beside it on the same
inputs, and at every falling clock edge from eight clocks after both resets every output bit that the RTL drives to a
known value must equal the netlist's. The internal nets that the tests read and the checkers that
``dv/chk/rbx_top_bind.sv`` binds in an RTL run are taken from the RTL copy, which the output comparison ties to the
netlist. ``rbx_gate_known_chk`` requires the control outputs (``pready``, ``pslverr``, ``irq``, the ``tc_*`` outputs,
``tm_clk`` and ``agc_gain``) of the netlist to be known from eight clocks after both resets. The simulator runs in four
states from X, with the kit's cell models, ``-nospecify`` and the project's SRAM models. The two short tests sit in
``dv/gate/rbx_gate_tests.sv``, which is bound into ``tb_top`` and uses its tasks and verdict:

* ``gate_lock`` (transponder builds) locks the carrier loop on an unmodulated uplink at rest, checks the lock flag
  through the APB, and after 64,000 clocks in lock compares the downlink phase with 880/749 times the uplink phase for
  64,000 clocks (peak-to-peak under 0.01 cycle), with the exact turnaround checker running.
* ``gate_tc`` (command receiver) locks the carrier and the telecommand demodulator at 32 kbit/s on a 64 kHz subcarrier,
  waits for 64 bits on the serial output that match the sent bits, and runs the stream and serial checks of the
  top-level telecommand tests (no bit error, every stream beat a serial bit in order, no timing or range error).

.. list-table::
   :header-rows: 1
   :widths: 14 16 40 30

   * - Build
     - Test
     - Netlist
     - Result (``make gate-sim-BUILD``)
   * - regenerative
     - ``gate_lock``
     - ``build/layout/regen/synth/rbx_top.v`` (229,240 cells)
     - passed: lock after 262,155 clocks, 0.0033 cycle peak-to-peak, 390,238 clocks compared with no mismatch; 9
       minutes (16 at a load average near 75)
   * - transparent
     - ``gate_lock``
     - ``build/layout/transp/synth/rbx_top.v`` (196,192 cells)
     - passed: lock after 262,155 clocks, 0.0033 cycle peak-to-peak, 390,238 clocks compared with no mismatch; 8
       minutes
   * - command receiver
     - ``gate_tc``
     - ``build/layout/cmdrx/synth/rbx_top.v`` (156,959 cells, the flat form of the synthesized netlist)
     - passed: carrier lock after 262,152 clocks, bit lock 121,904 clocks later, 64 bits checked with no error on
       either interface, 513,196 clocks compared with no mismatch; 8 minutes

The gate-level tests run the netlist that was synthesized for the layout, not the routed one. The netlist's internal
nets are not observed: the checkers and the internal readings of the tests see the RTL copy.
