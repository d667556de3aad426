// tc_32k_64k, tc_1k_16k, tc_idle_32k, tc_4bps_2k, tc_4bps_64k: bit rates and subcarriers at the
// top level
// tc_32k_64k 4.6e6 clocks, tc_1k_16k 1.2e7, tc_idle_32k 2.4e6, tc_4bps_2k and tc_4bps_64k 2.9e7.

// Eb/N0 estimate at 12 dB over 1024 symbols: the specification's mean of 12.02 dB and standard
// deviation of 0.19 dB, less at most the 0.5 dB loss target, with three standard deviations
// either side (99.7 %)
localparam real TC_EBN0_TRUE_DB = 12.0;
localparam real TC_EBN0_MEAN_DB = 12.02;
localparam real TC_EBN0_SIGMA_DB = 0.19;
localparam real TC_EBN0_LOSS_DB = 0.5;

task automatic test_tc_32k_64k();
  real amp;
  real cn0;
  real ebn0;
  bit valid;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  set_watchdog(7_000_000);
  start_up();
  cn0 = u_ref.tc_cn0_for_ebn0(TC_EBN0_TRUE_DB, TC_INDEX_RAD, 32.0e3);
  tc_uplink(37.0e3, 0.0, cn0, 64.0e3, 32.0e3, 0, amp);
  carrier = tc_cpll_setup(37.0e3 + 100.0, amp);
  tc = tcd_default(64.0e3, 32.0e3);
  tc.ebn0_win = 10;
  tc_receiver_up(carrier, tc);

  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
  tc_lock_watch = 1'b1;

  // two Eb/N0 windows, so that the last one lies wholly in bit lock
  tc_wait_bits(2100, 4_600_000);
  tc_lock_watch = 1'b0;
  tc_read_ebn0(ebn0, valid);
  $display("Eb/N0 estimate %.2f dB, generator %.2f dB", ebn0, u_ref.tc_ebn0_db(
           cn0, TC_INDEX_RAD, 32.0e3));
  check(valid, "Eb/N0 estimate valid");
  check(ebn0 >= TC_EBN0_MEAN_DB - TC_EBN0_LOSS_DB - 3.0 * TC_EBN0_SIGMA_DB &&
            ebn0 <= TC_EBN0_MEAN_DB + 3.0 * TC_EBN0_SIGMA_DB, $sformatf(
        "Eb/N0 estimate %.2f dB within %.2f to %.2f dB", ebn0,
        TC_EBN0_MEAN_DB - TC_EBN0_LOSS_DB - 3.0 * TC_EBN0_SIGMA_DB,
        TC_EBN0_MEAN_DB + 3.0 * TC_EBN0_SIGMA_DB));
  check(tc_lock_drops == 0, "bit lock held");
  tc_check_bits_word(u_ref.tc_bit_clocks(32.0e3));
  tc_drain(1000);
  tc_stream_checks(0);
  tc_check_soft_scale(0, 7.0, 9.0);
endtask

task automatic test_tc_1k_16k();
  real amp;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  set_watchdog(20_000_000);
  start_up();
  tc_uplink(-62.0e3, 0.0, 70.0, 16.0e3, 1000.0, 0, amp);
  carrier = tc_cpll_setup(-62.0e3 - 100.0, amp);
  tc = tcd_default(16.0e3, 1000.0);
  tc_receiver_up(carrier, tc);

  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);
  tc_wait_bit_lock(8_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
  tc_lock_watch = 1'b1;
  tc_wait_bits(120, 8_500_000);
  tc_lock_watch = 1'b0;
  check(tc_lock_drops == 0, "bit lock held");
  tc_check_bits_word(u_ref.tc_bit_clocks(1000.0));
  tc_drain(1000);
  tc_stream_checks(0);
endtask

// alternating idle pattern: lines at 48 and 80 kHz and none on the subcarrier
task automatic test_tc_idle_32k();
  real amp;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  bit previous;
  int runs;
  set_watchdog(4_000_000);
  start_up();
  tc_uplink(20.0e3, 0.0, 75.0, 64.0e3, 32.0e3, 1, amp);
  carrier = tc_cpll_setup(20.0e3 + 100.0, amp);
  tc = tcd_default(64.0e3, 32.0e3);
  tc_receiver_up(carrier, tc);

  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);
  tc_wait_bit_lock(1_000_000, clocks);
  $display("bit lock %0d clocks after carrier lock", clocks);
  tc_lock_watch = 1'b1;
  tc_wait_bits(1000, 2_200_000);
  tc_lock_watch = 1'b0;
  check(tc_lock_drops == 0, "bit lock held");

  // every serial bit differs from the one before
  runs = 0;
  for (int k = int'(tc_serial_base) + 1; k < u_tc.serial_bits.size(); k++)
  if (u_tc.serial_bits[k] == u_tc.serial_bits[k-1]) runs++;
  check(runs == 0, $sformatf("%0d repeated bits in the idle pattern", runs));
  tc_check_bits_word(u_ref.tc_bit_clocks(32.0e3));
  tc_drain(1000);
  tc_stream_checks(0);
endtask

// 4 bit/s on 2 kHz (tc_4bps_2k) and on 64 kHz with the carrier near +200 kHz (tc_4bps_64k, where
// the subcarrier is 1.8 Hz off its nominal), both under a 10 kHz/s carrier ramp. A bit lasts
// 16 M clocks, so in CI length the test covers carrier lock on the ramp, the subcarrier Costas
// loop pulling in from a further 0.5 Hz off with carrier aiding and tracking for 0.4 s, and the
// subcarrier lock test on one-symbol windows. With +TC_BITS=n it goes on to n checked bits
// (16 M clocks a bit, outside CI).
//
// The subcarrier word carries the proportional term of each 1 ms segment, about 0.3 Hz RMS
// here, so each check averages 64 reads 1 ms apart (0.04 Hz RMS) against a 0.15 Hz tolerance.
localparam real TC_SLOW_SC_OFFSET_HZ = 0.5;
localparam real TC_SLOW_SC_TOL_HZ = 0.15;
localparam int TC_SLOW_READS = 64;

task automatic test_tc_4bps(input real sc_hz, input real offset_hz);
  real amp;
  real rate_hz_s;
  real seen;
  real mean_hz;
  real expected_hz;
  real start_s;
  logic [31:0] state;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  int extra_bits;
  extra_bits = 0;
  void'($value$plusargs("TC_BITS=%d", extra_bits));
  set_watchdog(extra_bits > 0 ? 64'd2_000_000_000 : 64'd38_000_000);
  start_up();
  rate_hz_s = 10.0e3;
  tc_uplink(offset_hz, rate_hz_s, 60.0, sc_hz, 4.0, 0, amp);
  carrier = tc_cpll_setup(offset_hz + 100.0, amp);
  carrier.wide_bl_hz = 300.0;
  carrier.wide_d = 6;

  // the nominal word stays inside 2 kHz to 64 kHz
  tc = tcd_default(sc_hz + (sc_hz > 32.0e3 ? -TC_SLOW_SC_OFFSET_HZ : TC_SLOW_SC_OFFSET_HZ), 4.0);

  // A 20 Hz Costas loop pulls in within the test length. The 1 Hz that the register section
  // recommends for acquisition would take about a second, and the Eb/N0 here is high.
  tc.costas_bl_hz = 20.0;
  tc.lock_win = 0;
  tc.lock_cnt = 1;
  tc.loss_cnt = 2;
  tc.ebn0_win = 4;

  // The demodulator is enabled once the carrier is locked, so that its loops start from the
  // nominal word and not from where they wandered without a carrier.
  ddc_enable();
  cpll_write(carrier);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock on the ramp after %0d clocks", clocks);
  tcd_write(tc, 1'b1);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(tc.bit_rate));
  u_tc.content_check = 1'b1;
  commit(1 << RBX_GRP_TCD, 2000);
  tc_serial_base = u_tc.serial_bits.size();

  // mean subcarrier word against the generator, from 100 ms after the demodulator starts
  if (verbose) begin
    for (int k = 0; k < 50; k++) begin
      tc_read_hz(RBX_TCD_S_SC_FREQ_LO, seen);
      $display("  %.4f s: subcarrier word %.4f Hz", $itor(cycle) / FS_HZ, seen);
      wait_clocks(128_000);
    end
  end else begin
    wait_clocks(6_400_000);
  end
  for (int k = 0; k < 4; k++) begin
    start_s = $itor(cycle) / FS_HZ;
    mean_hz = 0.0;
    for (int r = 0; r < TC_SLOW_READS; r++) begin
      tc_read_hz(RBX_TCD_S_SC_FREQ_LO, seen);
      mean_hz = mean_hz + seen / TC_SLOW_READS;
      wait_clocks(64_000);
    end
    expected_hz = tc_true_sc_hz(sc_hz, offset_hz + rate_hz_s * 0.5 *
                                (start_s + $itor(cycle) / FS_HZ));
    $display("  %.3f s: mean subcarrier word %.4f Hz, generator %.4f Hz", start_s, mean_hz,
             expected_hz);
    check(mean_hz - expected_hz < TC_SLOW_SC_TOL_HZ && expected_hz - mean_hz < TC_SLOW_SC_TOL_HZ,
          $sformatf("mean subcarrier word %.4f Hz within %.2f Hz of %.4f Hz", mean_hz,
                    TC_SLOW_SC_TOL_HZ, expected_hz));
    wait_clocks(1_600_000);
  end
  check(carrier_locked(), "carrier lock held on the ramp");
  stat_read(RBX_BLK_TCD, RBX_TCD_S_STATE, state);
  // Bit lock also waits for the DTTL, which pulls in over minutes at 4 bit/s, so the subcarrier
  // test that bit lock alone stood for here is read from STATE.SC_PASS.
  check(state[RBX_TCD_STATE_SC_PASS], "subcarrier lock test passed on one-symbol windows within 0.5 s");
  tc_status_report();

  if (extra_bits > 0) begin
    tc_wait_bits(extra_bits, 64'(extra_bits + 32) * 16_000_000);
    tc_drain(1000);
    tc_stream_checks(0);
  end
endtask
