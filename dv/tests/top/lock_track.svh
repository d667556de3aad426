// lock_track_*: preset offset, 10 kHz/s ramp, coherent downlink at the DAC
// 1.6e6 clocks (25 ms).

localparam real LOCK_TRACK_PP_MAX = 0.01;
localparam longint unsigned LOCK_TRACK_SETTLE_CLOCKS = 1_024_000;  // 16 ms, three loop time constants

// true uplink frequency from the generator phase over 64 clocks
task automatic true_frequency(output real hz);
  real phase_before;
  phase_before = carrier_phase;
  repeat (64) @(negedge clk);
  hz = (carrier_phase - phase_before) * FS_HZ / 64.0;
endtask

task automatic check_doppler_readout(input real tolerance_hz);
  logic [31:0] lo;
  logic [31:0] hi;
  longint word;
  real truth;
  real seen;
  true_frequency(truth);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FREQ_LO, lo);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FREQ_HI, hi);
  word = u_ref.sign_extend_fcw({hi[7:0], lo});
  seen = u_ref.fcw_to_hz(word);
  if (verbose) begin
    logic [31:0] rate_lo;
    logic [31:0] rate_hi;
    logic [31:0] state;
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_RATE_LO, rate_lo);
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_RATE_HI, rate_hi);
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
    $display("  FREQ 0x%02h_%08h (%.2f Hz), RATE 0x%04h_%08h, STATE 0x%08h, NCO word %.2f Hz",
             hi[7:0], lo, seen, rate_hi[15:0], rate_lo, state, u_ref.fcw_to_hz(
             u_ref.sign_extend_fcw(u_dut.cpll_freq)));
  end
  check((seen - truth) < tolerance_hz && (truth - seen) < tolerance_hz, $sformatf(
        "Doppler readout %.1f Hz, generator %.1f Hz", seen, truth));
endtask

task automatic test_lock_track(input real offset_hz, input int m, input int n);
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  logic [31:0] flags;
  logic [31:0] state;
  real pp;
  longint unsigned settle;
  set_watchdog(3_000_000);
  start_up();
  uplink_carrier(0.5, offset_hz, 10.0e3, 999.0);

  // receiver and coherent downlink
  ddc_enable();
  // one 1 kHz set at d = 3, so the loop error stays far below the limit
  setup = cpll_default(offset_hz + 100.0);
  setup.track_bl_hz = 1000.0;
  setup.track_d = 3;
  cpll_write(setup);
  xnco_write(1'b1, 1'b1, m, n, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, 0.0);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD),
         2000);

  // lock
  wait_lock(900_000, lock_clocks);
  $display("carrier lock after %0d clocks at %.0f Hz", lock_clocks, offset_hz);
  read_flags(flags);
  check(flags[RBX_FLAG_CPLL_LOCK], "lock flag set");
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
  check(state[RBX_CPLL_STATE_LOCK], "lock bit in STATE");
  check(state[2:0] == RBX_CPLL_ST_LOCK, $sformatf("sequencer state %0d in lock", state[2:0]));

  // settle on the tracking set, then compare the downlink with M/N x uplink
  settle = LOCK_TRACK_SETTLE_CLOCKS;
  void'($value$plusargs("LOCK_SETTLE=%d", settle));
  wait_clocks(settle);
  check(u_dut.xnco_exact === 1'b1, "xnco_exact high in lock");
  check(u_dut.xnco_m == 12'(m) && u_dut.xnco_n == 12'(n), "active M and N");
  coherence_start(m, n);
  for (int k = 0; k < 10; k++) begin
    real truth;
    wait_clocks(32_000 - 64);
    true_frequency(truth);
    if (verbose)
      $display(
          "  %0d: residual mean %.5f min %.5f max %.5f, uplink %.1f Hz, NCO word %.1f Hz",
          cycle,
          stats_mean(
              coherence
          ),
          coherence.low,
          coherence.high,
          truth,
          u_ref.fcw_to_hz(
              u_ref.sign_extend_fcw(u_dut.cpll_freq)
          )
      );
  end
  coherence_stop();
  pp = coherence.high - coherence.low;
  $display("downlink - M/N x uplink: peak-to-peak %.5f cycle over %0d clocks (limit %.3f)", pp,
           coherence.n, LOCK_TRACK_PP_MAX);
  check(pp < LOCK_TRACK_PP_MAX, $sformatf("coherent phase peak-to-peak %.5f cycle", pp));
  check(u_dac.amplitude > 1000.0, $sformatf("downlink amplitude %.0f LSB", u_dac.amplitude));
  check(carrier_locked(), "lock held");
  check(u_dut.u_turnaround_chk.check_count > 300_000, "turnaround relation checked in lock");
  check_doppler_readout(20.0);
endtask
