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
register initialization (the top-level ranging tests in the simulator only, see the known issues), both with assertions on, and passes only when it prints ``TEST PASSED`` and the run exits cleanly.
Each test has a cycle watchdog. Assertions sit in bound checkers in ``dv/chk/`` and in the unit folders: the exact M/N relation
(``rbx_turnaround_chk``), no saturation event while the carrier is locked (``rbx_sat_chk``), the APB protocol
(``rbx_apb_chk``), the commit handshake (``rbx_regs_chk``), the carrier loop's apply timing and reset quiet (``rbx_cpll_chk``),
and no regenerated chip gained or lost in code lock (``rbx_rgen_chk``).

The statistical targets need seconds of signal. The carrier phase error is therefore measured on a bench of ``rbx_cpll`` fed
at 8 Msps with the generator's baseband through a model of the DDC response. ``make test`` runs it at a short length, where
it is also compared with a floating-point loop on the same noise, and ``make bench-cpll`` runs the full length. The top level
repeats the measurement at a short length (``phase_err_short``).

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
     - ``rdll_jitter_q``, ``rdll_jitter_h``, and ``make -C dv/bench/rdll full``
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

Planned tests for units that are not built yet are listed in the design review table and in the known issues.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` from the RTL of each unit once its own tests pass, with the
fault picked from the operators in ``dv/mutants/operators.txt``. Each row names the test that must catch it. ``make mutants``
applies every row to a copy of ``rtl/`` and runs that test. A survivor either gets a stronger test or is proved equivalent by
eqy (``make mutants-equiv``), and at most two rows are waived in ``dv/mutants/waivers.tsv``.
