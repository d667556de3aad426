// Test cases of tb_tcd, selected by +test=NAME

// CIC: every 1 Msps output against a direct convolution with three 8-sample boxcars
task automatic case_cic();
  int hist[$];
  int h[22];
  int checked = 0;
  int bad = 0;
  int phase = -1;
  longint acc;
  longint quo;
  longint rem;
  int model_out;
  int valid_seen = 0;
  int phase_set = 0;
  for (int k = 0; k < 22; k++) h[k] = 0;
  for (int a = 0; a < 8; a++)
    for (int b = 0; b < 8; b++)
      for (int c = 0; c < 8; c++) h[a+b+c]++;
  sig_on = 0;
  sig_sigma = 9000.0;
  while (checked < 3000) begin
    @(posedge clk);
    // the unit is never enabled here, so the subcarrier NCO must hold its phase at zero
    if (!dut.tcd_run && dut.tcd_sc_phase != 40'd0) phase_set++;
    if (wo_valid) hist.push_back($signed(wo_q));
    if (dut.tcd_cic_valid) begin
      valid_seen++;
      if (valid_seen > 4) begin
        // the output follows the last inputs; find the lag once, then hold it
        if (phase < 0) begin
          for (int lag = 0; lag < 16 && phase < 0; lag++) begin
            acc = 0;
            for (int k = 0; k < 22; k++) acc += longint'(h[k]) * hist[hist.size()-1-lag-k];
            quo = acc >>> 9;
            rem = acc - (quo <<< 9);
            if (rem > 256 || (rem == 256 && quo[0])) quo++;
            if (quo == $signed(dut.tcd_cic_data)) phase = lag;
          end
          if (phase < 0) begin
            fail("CIC output matches no lag of the model");
            return;
          end
        end
        acc = 0;
        for (int k = 0; k < 22; k++) acc += longint'(h[k]) * hist[hist.size()-1-phase-k];
        quo = acc >>> 9;
        rem = acc - (quo <<< 9);
        if (rem > 256 || (rem == 256 && quo[0])) quo++;
        if (quo > 32767) quo = 32767;
        if (quo < -32768) quo = -32768;
        model_out = int'(quo);
        if (model_out != $signed(dut.tcd_cic_data)) begin
          bad++;
          if (bad < 5) $display("cic mismatch: model %0d rtl %0d", model_out, $signed(dut.tcd_cic_data));
        end
        checked++;
      end
    end
    if (hist.size() > 64) void'(hist.pop_front());
    // full-scale steps in the last third
    if (checked == 2000) sig_sigma = 0.0;
    if (checked >= 2000) begin
      sig_on = 1;
      sig_amp = 32767.0;
      sig_index = 1.5707963;
      sig_sc_hz = 1000.0;
      sig_bit_rate = 500.0;
    end
  end
  if (bad != 0) fail($sformatf("%0d of %0d CIC outputs differ from the model", bad, checked));
  if (phase_set != 0) fail($sformatf("subcarrier phase not zero in %0d clocks of the disabled unit", phase_set));
  $display("%s: %0d CIC outputs checked, lag %0d", test_name, checked, phase);
endtask

// lock at one rate and subcarrier, then error-free bits on both outputs
task automatic case_lock(input real sc_hz, input real bit_rate, input real ebn0_db,
                         input real costas_bn, input real dttl_bn, input int lock_win,
                         input int bits, input real sc_offset_hz, input int check_ebn0,
                         input int settle);
  int waited;
  longint took;
  int errs;
  int skip;
  real ebn0_read;
  longint sym_clocks;
  sym_clocks = longint'(FCLK / bit_rate);
  void'($value$plusargs("costas_bn=%f", costas_bn));
  void'($value$plusargs("dttl_bn=%f", dttl_bn));
  void'($value$plusargs("bits=%d", bits));
  sig_sc_hz = sc_hz + sc_offset_hz;
  sig_bit_rate = bit_rate * (1.0 + rate_offset);
  sig_on = 1;
  set_ebn0(ebn0_db);
  setup(sc_hz, bit_rate, costas_bn, dttl_bn, lock_win, 2, 4, 8);
  commit(10, waited);
  wait_lock(sym_clocks * 1500, took);
  if (!tc_lock) begin
    fail($sformatf("no bit lock after %0d symbols", 1500));
    return;
  end
  $display("%s: bit lock after %0d symbols", test_name, took / sym_clocks);
  // the loops settle before the bits are counted
  wait_clocks(sym_clocks * settle);
  n_loss = 0;
  n_sat = 0;
  skip = stream_bits.size();
  wait_clocks(sym_clocks * (bits + 30));
  check_bits("stream", stream_bits, skip, bits, errs);
  if (errs != 0) fail($sformatf("%0d stream bit errors", errs));
  check_bits("serial", serial_bits, skip, bits, errs);
  if (errs != 0) fail($sformatf("%0d serial bit errors", errs));
  // the serial clock of the newest bit may still be half a symbol away
  if (stream_bits.size() - serial_bits.size() > 1 || serial_bits.size() > stream_bits.size())
    fail($sformatf("stream has %0d bits, serial %0d", stream_bits.size(), serial_bits.size()));
  if (stat(RBX_TCD_S_BITS) - stream_bits.size() > 1)
    fail($sformatf("BITS reads %0d, %0d delivered", stat(RBX_TCD_S_BITS), stream_bits.size()));
  if (n_loss != 0) fail("bit lock lost while locked");
  if (n_sat != 0) fail("saturation in lock");
  if (check_ebn0 != 0) begin
    ebn0_read = real'($signed(stat(RBX_TCD_S_EBN0)[15:0])) / 256.0;
    $display("%s: Eb/N0 reads %0.2f dB for %0.2f dB", test_name, ebn0_read, ebn0_db);
    if (!stat(RBX_TCD_S_EBN0)[31]) fail("Eb/N0 not valid");
    if (ebn0_read < ebn0_db - 1.5 || ebn0_read > ebn0_db + 1.0)
      fail($sformatf("Eb/N0 %0.2f dB outside -1.5 to +1.0 dB of %0.2f dB", ebn0_read, ebn0_db));
  end
endtask

// AXI4-Stream under random ready
task automatic case_stream();
  ready_percent = 25;
  case_lock(64000.0, 32000.0, 12.0, 320.0, 32.0, 4, 400, 20.0, 0, 100);
endtask

// ready held low: 16 bits kept, the next ones dropped and counted
task automatic case_overflow();
  int start_serial;
  int start_stream;
  int drops;
  longint took;
  int waited;
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0;
  sig_on = 1;
  set_ebn0(14.0);
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 4, 8);
  commit(10, waited);
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail("no bit lock");
    return;
  end
  wait_clocks(2000 * 40);
  // stall right after a transfer, with the FIFO empty
  while (tc_tvalid) @(posedge clk);
  ready_percent = 0;
  @(posedge clk);
  @(posedge clk);
  start_serial = serial_bits.size();
  start_stream = stream_bits.size();
  while (stat(RBX_TCD_S_DROPS) < 11) @(posedge clk);
  wait_clocks(20);
  drops = stat(RBX_TCD_S_DROPS);
  if (stat(RBX_TCD_S_FIFO) != 16) fail($sformatf("FIFO holds %0d at overflow", stat(RBX_TCD_S_FIFO)));
  if (n_ovf != drops) fail($sformatf("%0d overflow events for %0d drops", n_ovf, drops));
  ready_percent = 100;
  wait_clocks(2000 * 30);
  // Stream bit k and serial bit k are the same bit until the first drop, after which the stream
  // skips the dropped ones.
  for (int k = 0; k < 16; k++) begin
    if (stream_bits[start_stream+k] != serial_bits[start_stream+k]) begin
      fail($sformatf("queued bit %0d differs from the serial bit", k));
      break;
    end
  end
  for (int k = 16; k < 36; k++) begin
    if (stream_bits[start_stream+k] != serial_bits[start_stream+k+drops]) begin
      fail($sformatf("bit %0d after the drops differs from the serial bit", k));
      break;
    end
  end
  if (stat(RBX_TCD_S_BITS) - stat(RBX_TCD_S_FIFO) - stream_bits.size() != drops)
    fail($sformatf("BITS %0d, FIFO %0d, stream %0d, drops %0d", stat(RBX_TCD_S_BITS),
                   stat(RBX_TCD_S_FIFO), stream_bits.size(), drops));
  $display("%s: %0d bits dropped and counted", test_name, drops);
endtask

// bit lock lost while bits are queued: the queue drains, nothing new enters
task automatic case_loss();
  longint took;
  int waited;
  int queued;
  int bits_at_loss;
  int serial_at_loss;
  int stream_at_loss;
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0;
  sig_on = 1;
  set_ebn0(14.0);
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 2, 8);
  commit(10, waited);
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail("no bit lock");
    return;
  end
  wait_clocks(2000 * 20);
  ready_percent = 0;
  while (stat(RBX_TCD_S_FIFO) < 10) @(posedge clk);
  sig_on = 0;
  while (tc_lock && took < 2000 * 400) begin
    @(posedge clk);
    took++;
  end
  if (tc_lock) begin
    fail("bit lock not lost on noise alone");
    return;
  end
  @(posedge clk);
  queued = stat(RBX_TCD_S_FIFO);
  bits_at_loss = stat(RBX_TCD_S_BITS);
  serial_at_loss = serial_bits.size();
  stream_at_loss = stream_bits.size();
  if (n_loss != 1) fail($sformatf("%0d loss events", n_loss));
  if (!tc_tvalid) fail("tc_tvalid low with bits queued");
  wait_clocks(2000 * 40);
  if (tc_lock) begin
    fail("bit lock regained on noise alone");
    return;
  end
  if (stat(RBX_TCD_S_BITS) != bits_at_loss) fail("bits entered after the loss of lock");
  if (stat(RBX_TCD_S_FIFO) != queued) fail("FIFO changed while stalled and unlocked");
  if (serial_bits.size() > serial_at_loss + 1) fail("serial bits clocked after the loss of lock");
  ready_percent = 50;
  wait_clocks(2000 * 5);
  if (stream_bits.size() - stream_at_loss != queued)
    fail($sformatf("%0d queued bits, %0d drained", queued, stream_bits.size() - stream_at_loss));
  if (tc_tvalid) fail("tc_tvalid high after the queue drained");
  $display("%s: %0d queued bits drained after the loss of lock", test_name, queued);
endtask

// commit of new loop gains at a symbol boundary while locked, then a zero symbol-rate word
task automatic case_commit();
  longint took;
  int waited;
  int errs;
  int skip;
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0;
  sig_on = 1;
  set_ebn0(14.0);
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 4, 8);
  commit(10, waited);
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail("no bit lock");
    return;
  end
  skip = stream_bits.size();
  for (int k = 0; k < 4; k++) begin
    wait_clocks(2000 * 10 + 137 * k);
    setup(64000.0, 32000.0, (k % 2) ? 320.0 : 160.0, (k % 2) ? 32.0 : 16.0, 4, 2, 4, 8);
    commit(4000, waited);
    if (!ack_at_start) fail("commit taken outside a symbol start");
    // A symbol start falls on a 1 Msps sample, so starts lie up to 64 clocks more than a symbol
    // apart. The commit must take the first one after the request.
    if (starts_passed != 0)
      fail($sformatf("commit waited %0d clocks and passed %0d symbol starts", waited, starts_passed));
    $display("%s: commit %0d waited %0d clocks", test_name, k, waited);
  end
  wait_clocks(2000 * 30);
  check_bits("stream", stream_bits, skip, 60, errs);
  if (errs != 0) fail($sformatf("%0d bit errors across the commits", errs));
  if (n_loss != 0) fail("bit lock lost at a commit");
  // zero symbol-rate word: taken on the next clock
  cfg_next[32*RBX_TCD_W_SYM_FREQ_LO+:32] = 32'd0;
  cfg_next[32*RBX_TCD_W_SYM_FREQ_HI+:32] = 32'd0;
  commit(4000, waited);
  if (!ack_at_start || starts_passed != 0)
    fail($sformatf("commit of a zero symbol word not taken at the first symbol start (waited %0d, %0d starts passed)",
                   waited, starts_passed));
  wait_clocks(2);
  if (!stat(RBX_TCD_S_STATE)[RBX_TCD_STATE_RANGE]) fail("RANGE not set for a zero symbol word");
  if (tc_lock) fail("bit lock with a zero symbol word");
  // and a further commit while the word is zero
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 4, 8);
  commit(4000, waited);
  if (waited != 0) fail($sformatf("commit with a zero symbol word waited %0d clocks", waited));
  wait_clocks(2);
  if (stat(RBX_TCD_S_STATE)[RBX_TCD_STATE_RANGE]) fail("RANGE still set");
endtask

// settings out of range hold the demodulator idle
task automatic case_range();
  int waited;
  int bits0;
  real sc_list[4] = '{16000.0, 70000.0, 1900.0, 64000.0};
  real rate_list[4] = '{10000.0, 1000.0, 100.0, 40000.0};
  sig_sc_hz = 16000.0;
  sig_bit_rate = 10000.0;
  sig_on = 1;
  set_ebn0(20.0);
  for (int k = 0; k < 4; k++) begin
    setup(sc_list[k], rate_list[k], 100.0, 50.0, 2, 1, 1, 4);
    commit(4000, waited);
    if (waited != 0) fail($sformatf("out-of-range commit %0d waited %0d clocks", k, waited));
    bits0 = stream_bits.size() + serial_bits.size();
    wait_clocks(200000);
    if (!stat(RBX_TCD_S_STATE)[RBX_TCD_STATE_RANGE]) fail($sformatf("RANGE not set in case %0d", k));
    if (tc_lock || tc_clk || tc_tvalid) fail($sformatf("outputs active in case %0d", k));
    if (stream_bits.size() + serial_bits.size() != bits0) fail("bits out of range");
    if (stat(RBX_TCD_S_SC_FREQ_LO) != 32'($rtoi(sc_list[k] * WORD_PER_HZ + 0.5)))
      fail("subcarrier word moved while idle");
  end
  // the lowest ratio and the edges of the ranges are accepted
  setup(32000.0, 16000.0, 100.0, 50.0, 2, 1, 1, 4);
  commit(4000, waited);
  wait_clocks(2);
  if (stat(RBX_TCD_S_STATE)[RBX_TCD_STATE_RANGE]) fail("RANGE set at a ratio of exactly two");
  setup(2000.0, 4.0, 1.0, 0.1, 2, 1, 1, 4);
  commit(64000 * 200, waited);
  wait_clocks(2);
  if (stat(RBX_TCD_S_STATE)[RBX_TCD_STATE_RANGE]) fail("RANGE set at 4 bit/s on 2 kHz");
endtask

// bit error rate after lock
task automatic case_ber(input real sc_hz, input real bit_rate, input real ebn0_db, input real costas_bn,
                        input real dttl_bn, input int bits);
  int waited;
  longint took;
  int errs;
  int skip;
  real ebn0_set = ebn0_db;
  void'($value$plusargs("costas_bn=%f", costas_bn));
  void'($value$plusargs("dttl_bn=%f", dttl_bn));
  void'($value$plusargs("bits=%d", bits));
  void'($value$plusargs("ebn0=%f", ebn0_set));
  sig_sc_hz = sc_hz + 20.0;
  sig_bit_rate = bit_rate * (1.0 + rate_offset);
  sig_on = 1;
  set_ebn0(12.0);
  setup(sc_hz, bit_rate, costas_bn, dttl_bn, 4, 4, 8, 8);
  commit(10, waited);
  wait_lock(longint'(FCLK / bit_rate) * 1500, took);
  wait_clocks(longint'(FCLK / bit_rate) * 2000);
  set_ebn0(ebn0_set);
  wait_clocks(longint'(FCLK / bit_rate) * 200);
  skip = stream_bits.size();
  wait_clocks(longint'(FCLK / bit_rate) * (bits + 30));
  match_slack = 12;
  check_bits("stream", stream_bits, skip, bits, errs);
  $display("%s: BER %g (%0d errors in %0d bits) at %0.2f dB, losses %0d", test_name, real'(errs) / bits, errs, bits,
           ebn0_set, n_loss);
  // Ideal BPSK gives 1.0e-3 at 6.79 dB and 1.76e-3 at 6.29 dB, the 0.5 dB loss bound.
  if (real'(errs) > 1.76e-3 * bits) fail($sformatf("BER %g above the 0.5 dB loss bound", real'(errs) / bits));
  if (n_loss != 0) fail("bit lock lost");
endtask

// Symbol-timing lock. LOCK_CNT = 255 keeps bit lock off, so every window is judged against the gain
// limit of 5/16 symbol. With the DTTL gains at zero and the timing held about a quarter of a symbol
// off, the windows must fail it, and after the DTTL has pulled in they must pass it, each as often
// as the model of the specification allows. Then bit lock is let in and every bit delivered from
// the first one is checked.
int sym_windows = 0;
int sym_passes = 0;
int sc_passes = 0;
bit sym_count_on = 1'b0;

always @(posedge clk) begin
  if (sym_count_on && dut.u_lock.lock_decide) begin
    sym_windows++;
    // the timing result of the window is in place at the decision step
    if (dut.u_lock.sym_lock_q) sym_passes++;
    if (dut.u_lock.lock_sc_pass) sc_passes++;
  end
end

task automatic count_windows(input int windows);
  sym_windows = 0;
  sym_passes = 0;
  sc_passes = 0;
  sym_count_on = 1'b1;
  while (sym_windows < windows) @(posedge clk);
  sym_count_on = 1'b0;
endtask

always @(posedge clk) begin
  if (sym_count_on && dut.u_lock.lock_decide && !dut.u_lock.sym_lock_q)
    $display("%0d: timing test failed, sum %0.3f over %0d transitions", tick,
             real'(dut.u_lock.sym_sum_done_q) / 65536.0, dut.u_lock.sym_count_done_q);
end

task automatic case_sym_lock();
  int waited;
  int errs;
  int skip;
  longint took;
  real ebn0_low = 6.8;
  sig_sc_hz = 64020.0;
  sig_bit_rate = 32000.0;
  sig_on = 1;
  set_ebn0(12.0);
  setup(64000.0, 32000.0, 320.0, 0.0, 4, 255, 4, 8);
  cfg_next[32*RBX_TCD_W_DTTL_K1+:32] = 32'd0;
  cfg_next[32*RBX_TCD_W_DTTL_K2+:32] = 32'd0;
  commit(10, waited);
  // The symbol NCO starts at phase zero; the CIC delays the signal by 10.5 samples at 8 Msps.
  sig_bit_phase = 0.25 + 10.5 / 250.0;
  wait_clocks(2000 * 200);

  count_windows(100);
  $display("%s: timing 0.25 symbol off, 12 dB: %0d of %0d windows pass the timing test, %0d the subcarrier test",
           test_name, sym_passes, sym_windows, sc_passes);
  // model: at most 1e-4 per window at a quarter symbol, and the subcarrier test passes
  if (sym_passes > 2) fail($sformatf("%0d windows passed the timing test a quarter symbol off", sym_passes));
  if (sc_passes < 95) fail($sformatf("only %0d windows passed the subcarrier test", sc_passes));
  if (tc_lock) fail("bit lock with LOCK_CNT 255");

  // A 1 percent DTTL pulls in and tracks. A commit of a narrower DTTL here would hand it the wide
  // loop's integrator noise as a rate error, which it takes hundreds of symbols to remove.
  setup(64000.0, 32000.0, 320.0, 320.0, 4, 255, 4, 8);
  commit(4000, waited);
  wait_clocks(2000 * 600);
  count_windows(100);
  $display("%s: timing locked, 12 dB: %0d of %0d windows pass the timing test", test_name, sym_passes,
           sym_windows);
  // model: the gain limit misses far below 1e-3 per window at 12 dB
  if (sym_passes < 99) fail($sformatf("only %0d windows passed the timing test in lock", sym_passes));

  // model: a miss of 0.22 per window at 6.8 dB; the bounds are four standard deviations
  set_ebn0(ebn0_low);
  wait_clocks(2000 * 100);
  count_windows(100);
  $display("%s: timing locked, %0.1f dB: %0d of %0d windows pass the timing test", test_name, ebn0_low,
           sym_passes, sym_windows);
  if (sym_passes < 61 || sym_passes > 95)
    fail($sformatf("%0d of 100 windows passed the timing test at %0.1f dB, 61 to 95 expected", sym_passes,
                   ebn0_low));

  // bit lock let in: every bit from the first one under tc_lock
  set_ebn0(12.0);
  wait_clocks(2000 * 50);
  skip = stream_bits.size();
  setup(64000.0, 32000.0, 320.0, 320.0, 4, 4, 4, 8);
  commit(4000, waited);
  wait_lock(2000 * 200, took);
  if (!tc_lock) begin
    fail("no bit lock after LOCK_CNT was lowered");
    return;
  end
  wait_clocks(2000 * 240);
  check_bits("stream", stream_bits, skip, 200, errs);
  if (errs != 0) fail($sformatf("%0d stream bit errors from the first bit under lock", errs));
  check_bits("serial", serial_bits, skip, 200, errs);
  if (errs != 0) fail($sformatf("%0d serial bit errors from the first bit under lock", errs));
endtask

// Carrier drop. While cpll_lock is low both integrators hold, bit lock is off and the subcarrier
// word stays put. When the carrier returns, the loops pass over the first dump, load the amplitudes
// from the next one and update at the designed gain: the first errors lie within plus or minus one,
// where an empty amplitude gave the full error range. Every bit under the new bit lock is right.
task automatic case_hold();
  int waited;
  int errs;
  int skip;
  longint took;
  longint costas_integ;
  longint dttl_integ;
  logic [31:0] sc_word;
  real first_error;
  real worst_error;
  int updates;
  sig_sc_hz = 64020.0;
  sig_bit_rate = 32000.0 * (1.0 + rate_offset);
  sig_on = 1;
  set_ebn0(12.0);
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 4, 8);
  commit(10, waited);
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail("no bit lock");
    return;
  end
  wait_clocks(2000 * 200);

  // carrier gone: noise alone, cpll_lock low
  cpll_lock = 1'b0;
  sig_on = 0;
  wait_clocks(40);
  costas_integ = $signed(dut.u_costas.costas_integ);
  dttl_integ = $signed(dut.u_dttl.dttl_integ);
  // the first update in hold drops the proportional term, after which the word is the nominal word
  // plus the integrator
  wait_clocks(2000 * 3);
  sc_word = stat(RBX_TCD_S_SC_FREQ_LO);
  if (sc_word != 32'($rtoi(64000.0 * WORD_PER_HZ + 0.5)) + 32'((costas_integ + 64'sd8388608) >>> 24))
    fail($sformatf("subcarrier word %0d in hold, nominal plus integrator expected", sc_word));
  if (tc_lock) fail("bit lock with the carrier unlocked");
  wait_clocks(2000 * 300);
  if ($signed(dut.u_costas.costas_integ) != costas_integ)
    fail("Costas integrator moved while the carrier was unlocked");
  if ($signed(dut.u_dttl.dttl_integ) != dttl_integ) fail("DTTL integrator moved while the carrier was unlocked");
  if (stat(RBX_TCD_S_SC_FREQ_LO) != sc_word) fail("subcarrier word moved while the carrier was unlocked");
  if (tc_lock || n_lock != 1) fail("bit lock regained while the carrier was unlocked");
  if (stat(RBX_TCD_S_STATE)[RBX_TCD_STATE_SYM_LOCK]) fail("timing lock held while the carrier was unlocked");

  // carrier back
  n_sat = 0;
  sig_on = 1;
  cpll_lock = 1'b1;
  skip = stream_bits.size();
  updates = 0;
  worst_error = 0.0;
  while (updates < 8) begin
    @(posedge clk);
    if (dut.u_costas.u_loop.loop_update && dut.u_costas.u_loop.loop_err_live_q) begin
      first_error = real'($signed(dut.u_costas.costas_err)) / 65536.0;
      if (first_error < 0.0) first_error = -first_error;
      if (first_error > worst_error) worst_error = first_error;
      updates++;
    end
  end
  $display("%s: largest Costas error of the first 8 updates after the carrier returned %0.3f rad", test_name,
           worst_error);
  if (worst_error > 1.0) fail($sformatf("Costas error %0.3f after the restart", worst_error));
  wait_lock(2000 * 400, took);
  if (!tc_lock) begin
    fail("no bit lock after the carrier returned");
    return;
  end
  $display("%s: bit lock %0d symbols after the carrier returned", test_name, took / 2000);
  wait_clocks(2000 * 240);
  check_bits("stream", stream_bits, skip, 200, errs);
  if (errs != 0) fail($sformatf("%0d stream bit errors after the restart", errs));
  check_bits("serial", serial_bits, skip, 200, errs);
  if (errs != 0) fail($sformatf("%0d serial bit errors after the restart", errs));
  if (n_sat != 0) fail("saturation after the restart");
endtask

// ---------------------------------------------------------------------
// Channel reset

// Serial phase monitor, in clocks counted at the falling edge: the load clock of each bit (the clock
// after its decision), the last symbol boundary seen while running, the bit's rise and fall, and
// the phase lengths of the last complete bit (boundary to rise, rise to fall).
longint ser_clock = 0;
longint ser_load = -1;
longint ser_bound = -1;
longint ser_bit_bound = -1;
longint ser_rise = -1;
longint ser_fall = -1;
longint ser_low = 0;
longint ser_high = 0;
int ser_complete = 0;
bit ser_take_last = 1'b0;
bit ser_clk_last = 1'b0;
bit ser_sym_last = 1'b0;

always @(negedge clk) begin
  ser_clock++;
  if (ser_take_last) begin
    ser_load = ser_clock;
    ser_bit_bound = ser_bound;
  end
  if (!hold && dut.tcd_run && ser_sym_last && !dut.tcd_sym_half) ser_bound = ser_clock;
  if (tc_clk && !ser_clk_last) ser_rise = ser_clock;
  if (!tc_clk && ser_clk_last) begin
    ser_fall = ser_clock;
    if (ser_load >= 0 && ser_rise > ser_load && !dut.u_out.out_carry_q && !hold) begin
      ser_low  = ser_rise - ser_bit_bound;
      ser_high = ser_fall - ser_rise;
      ser_complete++;
    end
  end
  ser_take_last = dut.u_out.out_take;
  ser_clk_last  = tc_clk;
  ser_sym_last  = !hold && dut.tcd_run && dut.tcd_sym_half;
end

// Set hold at the next rising edge, so the following clock is the first held clock, and return
// just after that clock's falling edge, where the monitor has counted it.
task automatic hold_set(input bit value);
  @(posedge clk);
  hold <= value;
  @(negedge clk);
  #1;
endtask

// Under hold: the offered beat stays put while TREADY is low, then one transfer and no more; the
// queue, the counters and the lock read zero; the serial bit in flight finishes on the last bit's
// phase lengths (finish = 1) or is dropped in the clock after the first held one (finish = 0).
// Returns with hold still high.
task automatic check_held(input bit finish, input longint load, input longint rise, input string what);
  longint want_rise;
  longint want_fall;
  longint low;
  longint high;
  logic [7:0] offered;
  bit offered_valid;
  int taken;
  int stream_start;
  bit clk_seen;
  longint first;
  first = ser_clock;
  low = ser_low;
  high = ser_high;
  want_rise = (rise > load) ? rise : ser_bit_bound + low;
  want_fall = want_rise + high;
  offered_valid = tc_tvalid;
  offered = tc_tdata;
  stream_start = stream_bits.size();
  clk_seen = 1'b0;
  // first held clock, at its falling edge
  if (tc_lock) fail($sformatf("%s: tc_lock high in the first held clock", what));
  if (stat(RBX_TCD_S_FIFO) != 0 || stat(RBX_TCD_S_BITS) != 0 || stat(RBX_TCD_S_DROPS) != 0)
    fail($sformatf("%s: FIFO %0d, BITS %0d, DROPS %0d under hold", what, stat(RBX_TCD_S_FIFO),
                   stat(RBX_TCD_S_BITS), stat(RBX_TCD_S_DROPS)));
  // stalled for 20 clocks, then TREADY from the tb's random source at 100%
  for (int k = 0; k < 4000; k++) begin
    if (k < 20) begin
      if (tc_tvalid !== offered_valid || (offered_valid && tc_tdata !== offered))
        fail($sformatf("%s: offered beat changed while stalled", what));
    end
    if (k == 20) ready_percent = 100;
    if (k > 24 && tc_tvalid) fail($sformatf("%s: tc_tvalid high after the offered beat was taken", what));
    if (tc_lock) fail($sformatf("%s: tc_lock under hold", what));
    if (finish) begin
      if (ser_clock < want_rise && tc_clk) fail($sformatf("%s: tc_clk rose early", what));
      if (ser_clock >= want_rise && ser_clock < want_fall && !tc_clk)
        fail($sformatf("%s: tc_clk low at clock %0d, high from %0d to %0d expected", what,
                       ser_clock - load, want_rise - load, want_fall - load));
      if ((ser_clock >= want_fall && tc_clk) || (ser_clock > want_fall && tc_bit))
        fail($sformatf("%s: serial outputs not low after the finished bit", what));
      if (tc_clk) clk_seen = 1'b1;
    end else if (k > 0 && (tc_clk || tc_bit)) begin
      fail($sformatf("%s: serial outputs not low after a dropped bit", what));
    end
    @(negedge clk);
    #1;
  end
  taken = stream_bits.size() - stream_start;
  if (taken != (offered_valid ? 1 : 0))
    fail($sformatf("%s: %0d transfers under hold, %0d expected", what, taken, offered_valid ? 1 : 0));
  if (finish && !clk_seen) fail($sformatf("%s: the bit in flight was not clocked", what));
  $display("%s: %s, beat %s, bit loaded %0d clocks before the hold, phases %0d and %0d", test_name, what,
           offered_valid ? "taken" : "none", first - load, low, high);
endtask

// Release: the unit reloads its committed copy in the first clock out of the hold and locks again,
// and stream and serial bits agree.
task automatic release_and_relock(input string what);
  longint took;
  int errs;
  int skip_stream;
  int skip_serial;
  hold_set(1'b0);
  if (!dut.cfg_reload) fail($sformatf("%s: no reload in the first clock out of the hold", what));
  @(negedge clk);
  #1;
  if (!dut.tcd_en_bit) fail($sformatf("%s: committed copy not loaded on release", what));
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail($sformatf("%s: no bit lock after the release", what));
    return;
  end
  skip_stream = stream_bits.size();
  skip_serial = serial_bits.size();
  wait_clocks(2000 * 60);
  check_bits("stream", stream_bits, skip_stream, 40, errs);
  if (errs != 0) fail($sformatf("%s: %0d stream bit errors after the release", what, errs));
  check_bits("serial", serial_bits, skip_serial, 40, errs);
  if (errs != 0) fail($sformatf("%s: %0d serial bit errors after the release", what, errs));
endtask

task automatic case_chan_reset();
  int waited;
  longint took;
  longint load;
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0;
  sig_on = 1;
  set_ebn0(14.0);
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 4, 8);
  commit(10, waited);
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail("no bit lock");
    return;
  end
  wait_clocks(2000 * 20);

  // 1: bits queued behind a stalled beat, hold in the low phase of a bit
  while (tc_tvalid) @(posedge clk);
  ready_percent = 0;
  while (stat(RBX_TCD_S_FIFO) < 5) @(posedge clk);
  @(posedge dut.u_out.out_take);
  repeat (2) @(negedge clk);
  #1;
  load = ser_load;
  if (load != ser_clock) fail("load clock of the bit not seen");
  wait_clocks(200);
  hold_set(1'b1);
  check_held(1'b1, load, -1, "hold in the low phase");
  release_and_relock("low phase");

  // 2: hold while tc_clk is high, with bits queued behind a stalled beat
  ready_percent = 0;
  repeat (2) @(posedge tc_clk);
  @(negedge clk);
  #1;
  load = ser_load;
  if (!tc_tvalid) fail("no beat offered before the hold in the high phase");
  wait_clocks(100);
  hold_set(1'b1);
  check_held(1'b1, load, ser_rise, "hold in the high phase");
  release_and_relock("high phase");

  // 3: hold while the first bit after the release is in flight: it is dropped
  hold_set(1'b1);
  wait_clocks(100);
  ready_percent = 100;
  hold_set(1'b0);
  wait_lock(2000 * 1500, took);
  @(posedge dut.u_out.out_take);
  repeat (2) @(negedge clk);
  #1;
  if (ser_load != ser_clock) fail("first bit after the release not seen");
  wait_clocks(600);
  if (dut.u_out.out_timed_q) fail("first bit after the release counted as timed");
  hold_set(1'b1);
  check_held(1'b0, ser_load, -1, "hold on the first bit");
  release_and_relock("first bit");
endtask

// Release while a bit still finishes. A bit whose clock is high goes on to its fall on the timing it
// had under the hold, and one that has not risen goes low in the clock after the first running one.
// Neither counts as clocked, so the first bit decided after the release is dropped by the next hold
// rather than finished. Checked clock by clock from the hold to the tail, once with the release in
// the finishing bit's low phase and once in its high phase.
task automatic release_mid_bit(input longint release_after, input string what);
  longint load;
  longint want_rise;
  longint want_fall;
  longint release_at;
  longint took;
  bit bit_value;
  int bits_before;
  ready_percent = 100;
  @(posedge dut.u_out.out_take);
  repeat (2) @(negedge clk);
  #1;
  load = ser_load;
  if (load != ser_clock) fail($sformatf("%s: load clock of the bit not seen", what));
  bit_value = tc_bit;
  wait_clocks(200);
  if (!dut.u_out.out_timed_q) fail($sformatf("%s: bit after a clocked bit not timed", what));
  want_rise = ser_bit_bound + ser_low;
  want_fall = want_rise + ser_high;
  release_at = want_rise + release_after;
  // a release before the rise ends the bit in the second clock after it
  if (release_after < 0) want_fall = release_at + 1;
  hold_set(1'b1);
  while (ser_clock < want_fall + 40) begin
    if (ser_clock == release_at) begin
      @(posedge clk);
      hold <= 1'b0;
      @(negedge clk);
      #1;
    end
    if (release_after >= 0 || ser_clock <= release_at) begin
      if (ser_clock < want_rise && tc_clk)
        fail($sformatf("%s: tc_clk rose at clock %0d, %0d expected", what, ser_clock - load, want_rise - load));
      if (ser_clock >= want_rise && ser_clock < want_fall && !tc_clk)
        fail($sformatf("%s: tc_clk low at clock %0d, high from %0d to %0d expected", what, ser_clock - load,
                       want_rise - load, want_fall - load));
    end
    if (ser_clock >= want_fall && tc_clk) fail($sformatf("%s: tc_clk high at clock %0d after the fall", what,
                                                         ser_clock - load));
    if (ser_clock <= want_fall && tc_bit !== bit_value)
      fail($sformatf("%s: tc_bit changed at clock %0d before the end of the bit", what, ser_clock - load));
    if (ser_clock > want_fall && tc_bit) fail($sformatf("%s: tc_bit high after the bit", what));
    if (release_after >= 0 && ser_clock > release_at && ser_clock <= want_fall && !dut.u_out.out_carry_q)
      fail($sformatf("%s: finishing bit not carried after the release", what));
    if (ser_clock > want_fall + 1 && (dut.u_out.out_timed_q || dut.u_out.out_carry_q))
      fail($sformatf("%s: finishing bit counted as clocked after the release", what));
    @(negedge clk);
    #1;
  end
  $display("%s: %s, released %0d clocks after the finishing rise, fall at clock %0d", test_name, what,
           release_after, want_fall - load);

  // the first bit after the release goes at the next hold
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail($sformatf("%s: no bit lock after the release", what));
    return;
  end
  bits_before = serial_bits.size();
  @(posedge dut.u_out.out_take);
  repeat (2) @(negedge clk);
  #1;
  if (serial_bits.size() != bits_before) fail($sformatf("%s: a bit was clocked before the first decision", what));
  if (dut.u_out.out_timed_q) fail($sformatf("%s: first bit after the release counted as timed", what));
  wait_clocks(300);
  hold_set(1'b1);
  check_held(1'b0, ser_load, -1, $sformatf("%s, first bit after", what));
  release_and_relock(what);
endtask

task automatic case_release_mid_bit();
  int waited;
  longint took;
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0;
  sig_on = 1;
  set_ebn0(14.0);
  setup(64000.0, 32000.0, 320.0, 32.0, 4, 2, 4, 8);
  commit(10, waited);
  wait_lock(2000 * 1500, took);
  if (!tc_lock) begin
    fail("no bit lock");
    return;
  end
  wait_clocks(2000 * 20);
  release_mid_bit(-300, "release in the low phase");
  wait_clocks(2000 * 5);
  release_mid_bit(400, "release in the high phase");
endtask

// ---------------------------------------------------------------------
// 4 bit/s

// bit of the generator as the demodulator saw it about 100 clocks ago (CIC and arm delay)
bit late_bit = 1'b1;
bit late_prev = 1'b1;
longint late_change = 0;
bit late_seen = 1'b0;

always @(posedge clk) begin
  if (sent_bits.size() > 0 && sig_bit != late_seen) begin
    late_prev   <= late_seen;
    late_seen   <= sig_bit;
    late_change <= tick;
  end
end

function automatic bit bit_seen_before(input longint clocks);
  return (tick - late_change < clocks) ? late_prev : late_seen;
endfunction

// Both NCOs start at phase zero when the demodulator starts. The generator is set to the phase that
// reaches the arms at that moment, behind the CIC (10.5 samples at 8 Msps).
task automatic start_aligned(input real sc_hz, input real bit_rate);
  sig_sc_phase  = sc_hz * 10.5 / 8.0e6;
  sig_bit_phase = bit_rate * 10.5 / 8.0e6;
endtask

// Jitter of the Costas loop and the DTTL at 4 bit/s, from an aligned start, over +seconds of signal.
// Per update it gathers the phase error against the generator, the normalized error and, for the
// detector gain, the dump times the sent bit. TCD_JITTER lines give the figures that
// dv/bench/tcd/tcd_jitter_loss.py turns into jitter and Eb/N0 loss.
bit jit_on = 1'b0;
longint jit_c_n = 0;
real jit_c_sum = 0.0;
real jit_c_sq = 0.0;
real jit_ce_sum = 0.0;
real jit_ce_sq = 0.0;
real jit_c_ib = 0.0;
real jit_c_sb = 0.0;
real jit_c_amp = 0.0;
longint jit_d_n = 0;
real jit_d_sum = 0.0;
real jit_d_sq = 0.0;
real jit_de_sum = 0.0;
real jit_de_sq = 0.0;
real jit_d_db = 0.0;
real jit_d_amp = 0.0;

always @(posedge clk) begin
  real value;
  real b;
  if (jit_on && dut.u_costas.u_loop.loop_update && dut.u_costas.u_loop.loop_err_live_q) begin
    // subcarrier phase error in radians, folded to plus or minus a quarter cycle
    value = real'(dut.tcd_sc_phase) / 1099511627776.0 - sig_sc_phase;
    value = value * 2.0 - $floor(value * 2.0 + 0.5);
    value = value * 3.141592653589793;
    b = bit_seen_before(2000) ? 1.0 : -1.0;
    jit_c_n++;
    jit_c_sum += value;
    jit_c_sq += value * value;
    jit_ce_sum += real'($signed(dut.u_costas.costas_err)) / 65536.0;
    jit_ce_sq += (real'($signed(dut.u_costas.costas_err)) / 65536.0) ** 2;
    jit_c_ib += real'($signed(dut.u_costas.costas_i_q)) * b;
    jit_c_sb += ($signed(dut.u_costas.costas_i_q) < 0 ? -1.0 : 1.0) * b;
    jit_c_amp += real'($signed(dut.tcd_costas_amp));
  end
  if (jit_on && dut.u_dttl.dttl_update && dut.u_dttl.dttl_err_live) begin
    value = real'({dut.u_dttl.dttl_phase_hi_q, 20'd0}) / 1099511627776.0 - sig_bit_phase;
    value = value - $floor(value + 0.5);
    // The dump just closed is that of the generator's last bit but one, unless the generator is
    // still in that bit (the symbol NCO ahead of it).
    if (sig_bit_phase > 0.5) b = sig_bit ? 1.0 : -1.0;
    else b = (sent_bits.size() >= 2 && sent_bits[sent_bits.size()-2]) ? 1.0 : -1.0;
    jit_d_n++;
    jit_d_sum += value;
    jit_d_sq += value * value;
    jit_de_sum += real'($signed(dut.u_dttl.dttl_err)) / 65536.0;
    jit_de_sq += (real'($signed(dut.u_dttl.dttl_err)) / 65536.0) ** 2;
    jit_d_db += real'($signed(dut.u_dttl.dttl_i_q)) * b;
    jit_d_amp += real'($signed(dut.tcd_sym_amp));
  end
end

// loop gain per update from a coefficient word, m 2^(16 - s) words per unit error
function automatic real gain_of(input logic [31:0] word, input real update_s);
  int shift;
  shift = 16 - int'(word[21:16]);
  return real'(word[15:0]) * $pow(2.0, real'(shift)) * update_s * FCLK / 1099511627776.0;
endfunction

task automatic case_jitter();
  int waited;
  int errs;
  real sc_hz = 2000.0;
  real ebn0 = 7.0;
  real seconds = 16.0;
  real costas_bn = 0.02;
  real dttl_bn = 0.004;
  real t_seg = 1.024e-3;
  real cm;
  real dm;
  void'($value$plusargs("sc=%f", sc_hz));
  void'($value$plusargs("ebn0=%f", ebn0));
  void'($value$plusargs("seconds=%f", seconds));
  void'($value$plusargs("costas_bn=%f", costas_bn));
  void'($value$plusargs("dttl_bn=%f", dttl_bn));
  sig_sc_hz = sc_hz;
  sig_bit_rate = 4.0;
  sig_on = 1;
  set_ebn0(ebn0);
  setup(sc_hz, 4.0, costas_bn, dttl_bn, 0, 2, 4, 4);
  commit(10, waited);
  start_aligned(sc_hz, 4.0);
  jit_on = 1'b1;
  wait_clocks(longint'(seconds * FCLK));
  jit_on = 1'b0;
  cm = jit_c_sum / jit_c_n;
  dm = jit_d_sum / jit_d_n;
  $display("TCD_JITTER run sc_hz %0.1f ebn0_db %0.2f seconds %0.2f costas_bn %g dttl_bn %g", sc_hz, ebn0,
           seconds, costas_bn, dttl_bn);
  $display("TCD_JITTER costas n %0d T %g kp %g ki %g phase_mean %g phase_rms %g e_mean %g e_var %g s %g sign %g amp %g",
           jit_c_n, t_seg, 6.283185307179586 * gain_of(cfg_next[32*RBX_TCD_W_COSTAS_K1+:32], t_seg),
           6.283185307179586 * gain_of(cfg_next[32*RBX_TCD_W_COSTAS_K2+:32], t_seg), cm,
           $sqrt(jit_c_sq / jit_c_n - cm * cm), jit_ce_sum / jit_c_n,
           jit_ce_sq / jit_c_n - (jit_ce_sum / jit_c_n) ** 2, jit_c_ib / jit_c_n, jit_c_sb / jit_c_n,
           jit_c_amp / jit_c_n);
  $display("TCD_JITTER dttl n %0d T %g kp %g ki %g timing_mean %g timing_rms %g e_mean %g e_var %g s %g amp %g",
           jit_d_n, 0.25, gain_of(cfg_next[32*RBX_TCD_W_DTTL_K1+:32], 0.25),
           gain_of(cfg_next[32*RBX_TCD_W_DTTL_K2+:32], 0.25), dm, $sqrt(jit_d_sq / jit_d_n - dm * dm),
           jit_de_sum / jit_d_n, jit_de_sq / jit_d_n - (jit_de_sum / jit_d_n) ** 2, jit_d_db / jit_d_n,
           jit_d_amp / jit_d_n);
  // bits are placed with a slack of 4 over a 64-bit window, and exactly on a shorter one
  match_slack = (stream_bits.size() >= 64 + 2) ? 4 : 0;
  if (stream_bits.size() >= 4 + 2) begin
    check_bits("stream", stream_bits, 0, stream_bits.size() - 2, errs);
    $display("TCD_JITTER bits %0d errors %0d", stream_bits.size() - 2, errs);
  end else begin
    $display("TCD_JITTER bits %0d errors unknown", stream_bits.size());
  end
  if (jit_c_n < 100 || jit_d_n < 8) fail("too few loop updates for the jitter");
endtask

// 4 bit/s on 2 kHz at 12 dB from an aligned start: bit lock on one-symbol windows, then 64 bits
// decided and checked on both outputs from the first bit under lock (1.2e9 clocks, outside CI)
task automatic case_lock_4();
  int waited;
  int errs;
  int bits = 64;
  longint took;
  void'($value$plusargs("bits=%d", bits));
  sig_sc_hz = 2000.0;
  sig_bit_rate = 4.0;
  sig_on = 1;
  set_ebn0(12.0);
  setup(2000.0, 4.0, 0.02, 0.004, 0, 2, 4, 4);
  commit(10, waited);
  start_aligned(2000.0, 4.0);
  wait_lock(64'd16_000_000 * 12, took);
  if (!tc_lock) begin
    fail("no bit lock within 12 symbols");
    return;
  end
  $display("%s: bit lock after %0d symbols", test_name, took / 16_000_000);
  while (stream_bits.size() < bits + 2 && tick < watchdog - 64'd20_000_000) @(posedge clk);
  check_bits("stream", stream_bits, 0, bits, errs);
  if (errs != 0) fail($sformatf("%0d stream bit errors", errs));
  check_bits("serial", serial_bits, 0, bits, errs);
  if (errs != 0) fail($sformatf("%0d serial bit errors", errs));
  if (n_loss != 0) fail("bit lock lost");
endtask

// Telecommand after the carrier. Each start enables the demodulator on noise alone, so both
// amplitudes load from noise, and turns the command on 20,000 to 80,000 clocks later, with the
// 1 percent DTTL that software uses to acquire. The first errors then saturate. Both NCO words
// must stay within a quarter plus 1/128 of their nominal words, symbols must keep coming, and bit
// lock must follow within 1000 symbols with the bits right.
task automatic case_late_signal();
  int waited;
  int errs;
  int skip;
  int starts = 8;
  longint took;
  longint delay;
  longint sym_nominal;
  longint sc_nominal;
  longint sym_bound;
  longint sc_bound;
  longint sym_worst;
  longint sc_worst;
  longint since_start;
  longint longest;
  logic [31:0] ctrl;
  void'($value$plusargs("starts=%d", starts));
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0 * (1.0 + rate_offset);
  sig_index = 1.0;
  sig_amp = 5000.0;
  sig_sigma = 30.0;
  setup(64000.0, 32000.0, 320.0, 320.0, 4, 4, 4, 8);
  ctrl = 32'h1 | (32'd4 << 8) | (32'd4 << 16) | (32'd6 << 24);
  cfg_next[32*RBX_TCD_W_COSTAS_K1+:32] = 32'h000A8E65;
  cfg_next[32*RBX_TCD_W_COSTAS_K2+:32] = 32'h0011F312;
  cfg_next[32*RBX_TCD_W_DTTL_K1+:32] = 32'h0008DFAC;
  cfg_next[32*RBX_TCD_W_DTTL_K2+:32] = 32'h000EBEE8;
  sym_nominal = {cfg_next[32*RBX_TCD_W_SYM_FREQ_HI+:8], cfg_next[32*RBX_TCD_W_SYM_FREQ_LO+:32]};
  sc_nominal = {cfg_next[32*RBX_TCD_W_SC_FREQ_HI+:8], cfg_next[32*RBX_TCD_W_SC_FREQ_LO+:32]};
  sym_bound = sym_nominal / 4 + sym_nominal / 128 + 2;
  sc_bound = sc_nominal / 4 + sc_nominal / 128 + 2;
  for (int k = 0; k < starts; k++) begin
    sig_on = 0;
    cfg_next[32*RBX_TCD_W_CTRL+:32] = ctrl;
    commit(10, waited);
    delay = 20000 + longint'(uniform() * 60000.0);
    wait_clocks(delay);
    sig_sc_phase = uniform();
    sig_bit_phase = uniform();
    sig_on = 1;

    // watch both words and the symbol starts until bit lock
    took = 0;
    since_start = 0;
    longest = 0;
    sym_worst = 0;
    sc_worst = 0;
    while (!tc_lock && took < 2000 * 1000) begin
      @(posedge clk);
      took++;
      since_start = dut.tcd_sym_start ? 0 : since_start + 1;
      if (since_start > longest) longest = since_start;
      if (longint'(dut.tcd_sym_freq) - sym_nominal > sym_worst) sym_worst = longint'(dut.tcd_sym_freq) - sym_nominal;
      if (sym_nominal - longint'(dut.tcd_sym_freq) > sym_worst) sym_worst = sym_nominal - longint'(dut.tcd_sym_freq);
      if (longint'(dut.tcd_sc_freq) - sc_nominal > sc_worst) sc_worst = longint'(dut.tcd_sc_freq) - sc_nominal;
      if (sc_nominal - longint'(dut.tcd_sc_freq) > sc_worst) sc_worst = sc_nominal - longint'(dut.tcd_sc_freq);
    end
    $display("%s: start %0d, command after %0d clocks: bit lock %0d after %0d symbols, longest symbol %0d clocks, words off by up to %0d (symbol) and %0d (subcarrier)",
             test_name, k, delay, tc_lock, took / 2000, longest, sym_worst, sc_worst);
    if (sym_worst > sym_bound)
      fail($sformatf("start %0d: symbol word %0d off the nominal word, bound %0d", k, sym_worst, sym_bound));
    if (sc_worst > sc_bound)
      fail($sformatf("start %0d: subcarrier word %0d off the nominal word, bound %0d", k, sc_worst, sc_bound));
    if (longest > 2 * 2000) fail($sformatf("start %0d: no symbol for %0d clocks", k, longest));
    if (!tc_lock) begin
      fail($sformatf("start %0d: no bit lock within 1000 symbols of the command", k));
    end else begin
      skip = stream_bits.size();
      wait_clocks(2000 * 70);
      check_bits("stream", stream_bits, skip, 64, errs);
      if (errs != 0) fail($sformatf("start %0d: %0d stream bit errors after bit lock", k, errs));
    end

    // disable for the next start
    cfg_next[32*RBX_TCD_W_CTRL+:32] = ctrl & ~32'h1;
    commit(10, waited);
    wait_clocks(100);
  end
endtask

// Command into a false bit lock. One-symbol windows may declare bit lock on noise alone, and then
// both amplitudes follow the noise dumps until the command starts. While bit lock is high, before
// and after the command, the symbol word in use must stay within 5 percent of the nominal word,
// and tc_bit must be stable 14 us before every rise of tc_clk, as the serial output requires at
// 32 kbit/s. At least one start must have bit lock when the command comes.
task automatic case_lock_before_signal();
  int waited;
  int starts = 24;
  int locked_starts = 0;
  longint sym_nominal;
  longint sym_bound;
  longint sym_worst;
  longint sym_off;
  longint last_change;
  longint shortest;
  longint lock_rise;
  logic [31:0] ctrl;
  bit bit_last;
  bit clk_last;
  bit locked_at_command;
  void'($value$plusargs("starts=%d", starts));
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0 * (1.0 + rate_offset);
  sig_index = 1.0;
  sig_amp = 5000.0;
  sig_sigma = 30.0;
  setup(64000.0, 32000.0, 320.0, 320.0, 0, 4, 4, 8);
  ctrl = 32'h1 | (32'd4 << 8) | (32'd4 << 16) | (32'd6 << 24);
  cfg_next[32*RBX_TCD_W_COSTAS_K1+:32] = 32'h000A8E65;
  cfg_next[32*RBX_TCD_W_COSTAS_K2+:32] = 32'h0011F312;
  cfg_next[32*RBX_TCD_W_DTTL_K1+:32] = 32'h0008DFAC;
  cfg_next[32*RBX_TCD_W_DTTL_K2+:32] = 32'h000EBEE8;
  sym_nominal = {cfg_next[32*RBX_TCD_W_SYM_FREQ_HI+:8], cfg_next[32*RBX_TCD_W_SYM_FREQ_LO+:32]};
  sym_bound = sym_nominal / 20;
  for (int k = 0; k < starts; k++) begin
    sig_on = 0;
    cfg_next[32*RBX_TCD_W_CTRL+:32] = ctrl;
    commit(10, waited);

    // 30 symbols of bare carrier, then 200 of command
    lock_rise = -1;
    sym_worst = 0;
    shortest = -1;
    last_change = 0;
    bit_last = tc_bit;
    clk_last = tc_clk;
    locked_at_command = 1'b0;
    for (longint t = 0; t < 60000 + 2000 * 200; t++) begin
      if (t == 60000) begin
        locked_at_command = tc_lock;
        if (locked_at_command) locked_starts++;
        sig_sc_phase = uniform();
        sig_bit_phase = uniform();
        sig_on = 1;
      end
      @(posedge clk);
      if (t < 60000 && tc_lock && lock_rise < 0) lock_rise = t;
      if (t < 60000 && !tc_lock) lock_rise = -1;
      if (tc_bit != bit_last) last_change = t;
      if (tc_lock && tc_clk && !clk_last && (shortest < 0 || t - last_change < shortest))
        shortest = t - last_change;
      bit_last = tc_bit;
      clk_last = tc_clk;
      if (tc_lock) begin
        sym_off = longint'(dut.tcd_sym_freq) - sym_nominal;
        if (sym_off < 0) sym_off = -sym_off;
        if (sym_off > sym_worst) sym_worst = sym_off;
      end
    end
    $display("%s: start %0d, bit lock at the command %0d (from %0d clocks before it), symbol word off by up to %0d, tc_bit stable at least %0d clocks before a rise",
             test_name, k, locked_at_command, (lock_rise < 0) ? 0 : 60000 - lock_rise, sym_worst,
             shortest);
    if (sym_worst > sym_bound)
      fail($sformatf("start %0d: symbol word %0d off the nominal word under bit lock, bound %0d", k,
                     sym_worst, sym_bound));
    if (shortest >= 0 && shortest < 896)
      fail($sformatf("start %0d: tc_bit stable %0d clocks before a rise, 896 needed", k, shortest));

    // disable for the next start
    cfg_next[32*RBX_TCD_W_CTRL+:32] = ctrl & ~32'h1;
    commit(10, waited);
    wait_clocks(100);
  end
  $display("%s: bit lock at the command in %0d of %0d starts", test_name, locked_starts, starts);
  if (locked_starts == 0) fail("no start had bit lock at the command");
endtask

// Bit lock on noise alone at 32 kbit/s, with the acquisition loops and one-symbol windows. The DTTL
// follows the noise and can move a symbol by a tenth, so the floors of the serial stage hold some
// edges and turn some decisions away. While bit lock is high, tc_bit must be stable at least 899
// clocks before and 961 clocks after every rise of tc_clk, and every bit that entered the stream
// must have exactly one rise. Bit lock must rise, and a floor must hold at least one edge.
longint nl_setup_min = 899;
longint nl_hold_min = 961;
bit nl_on = 1'b0;
longint nl_clock = 0;
longint nl_load = -1;
longint nl_rise = -1;
bit nl_rise_locked = 1'b0;
bit nl_clk_last = 1'b0;
bit nl_bit_last = 1'b0;
bit nl_take_last = 1'b0;
bit nl_sym_last = 1'b0;
bit nl_sym_last2 = 1'b0;
bit nl_lock_last = 1'b0;
int nl_lock_rises = 0;
int nl_rises = 0;
int nl_holds = 0;
int nl_setup_short = 0;
int nl_hold_short = 0;
longint nl_setup_least = -1;
longint nl_hold_least = -1;
int nl_late_rises = 0;
int nl_late_falls = 0;
int nl_turned = 0;

// Sampled at the rising edge, so each value is that of the clock just ended. A bit is on tc_bit
// from the clock after its take, or from the clock in which tc_bit changed.
always @(posedge clk) begin
  if (nl_on) begin
    nl_clock++;
    if (nl_take_last || tc_bit != nl_bit_last) begin
      if (nl_rise >= 0) begin
        nl_holds++;
        if (nl_hold_least < 0 || nl_clock - nl_rise < nl_hold_least) nl_hold_least = nl_clock - nl_rise;
        if (nl_clock - nl_rise < nl_hold_min) begin
          nl_hold_short++;
          if (nl_hold_short <= 5)
            $display("%s: tc_bit stable %0d clocks after a rise under bit lock", test_name, nl_clock - nl_rise);
        end
      end
      nl_load = nl_clock;
      nl_rise = -1;
    end
    if (tc_clk && !nl_clk_last) begin
      if (!(nl_sym_last && !nl_sym_last2)) nl_late_rises++;
      if (tc_lock && nl_load >= 0) begin
        nl_rises++;
        if (nl_setup_least < 0 || nl_clock - nl_load < nl_setup_least) nl_setup_least = nl_clock - nl_load;
        if (nl_clock - nl_load < nl_setup_min) begin
          nl_setup_short++;
          if (nl_setup_short <= 5)
            $display("%s: tc_bit stable %0d clocks before a rise under bit lock", test_name, nl_clock - nl_load);
        end
        nl_rise = nl_clock;
      end
    end
    if (!tc_clk && nl_clk_last && !(!nl_sym_last && nl_sym_last2)) nl_late_falls++;
    if (dut.tcd_run && dut.tcd_bit_lock && dut.tcd_soft_valid && !dut.u_out.out_take) nl_turned++;
    if (tc_lock && !nl_lock_last) nl_lock_rises++;
  end
  nl_take_last = dut.u_out.out_take;
  nl_bit_last  = tc_bit;
  nl_clk_last  = tc_clk;
  nl_sym_last2 = nl_sym_last;
  nl_sym_last  = dut.tcd_sym_half;
  nl_lock_last = tc_lock;
end

task automatic case_noise_lock();
  int waited;
  longint clocks = 12_000_000;
  logic [31:0] ctrl;
  void'($value$plusargs("clocks=%d", clocks));
  sig_sc_hz = 64000.0;
  sig_bit_rate = 32000.0;
  sig_index = 1.0;
  // the noise of a command at 9 dB, with the command off
  set_ebn0(9.0);
  sig_on = 0;
  setup(64000.0, 32000.0, 320.0, 320.0, 0, 4, 16, 8);
  ctrl = 32'h1 | (32'd4 << 8) | (32'd16 << 16) | (32'd6 << 24);
  cfg_next[32*RBX_TCD_W_CTRL+:32] = ctrl;
  cfg_next[32*RBX_TCD_W_COSTAS_K1+:32] = 32'h000A8E65;
  cfg_next[32*RBX_TCD_W_COSTAS_K2+:32] = 32'h0011F312;
  cfg_next[32*RBX_TCD_W_DTTL_K1+:32] = 32'h0008DFAC;
  cfg_next[32*RBX_TCD_W_DTTL_K2+:32] = 32'h000EBEE8;
  commit(10, waited);
  nl_on = 1'b1;
  wait_clocks(clocks);
  nl_on = 1'b0;
  // let the last bit's clock and a few beats through
  wait_clocks(4000);
  $display("%s: %0d clocks of noise, bit lock rose %0d times, %0d rises under bit lock",
           test_name, clocks, nl_lock_rises, nl_rises);
  $display("%s: tc_bit stable at least %0d clocks before and %0d after a rise under bit lock", test_name,
           nl_setup_least, nl_hold_least);
  $display("%s: %0d rises and %0d falls later than the symbol clock, %0d decisions turned away", test_name,
           nl_late_rises, nl_late_falls, nl_turned);
  $display("%s: %0d stream bits, %0d serial bits, BITS %0d", test_name, stream_bits.size(),
           serial_bits.size(), stat(RBX_TCD_S_BITS));
  if (nl_lock_rises == 0) fail("bit lock never rose on noise");
  if (nl_late_rises + nl_late_falls == 0) fail("no edge of tc_clk was held by a floor");
  if (nl_setup_short != 0)
    fail($sformatf("%0d rises with tc_bit stable less than %0d clocks before", nl_setup_short, nl_setup_min));
  if (nl_hold_short != 0)
    fail($sformatf("%0d rises with tc_bit stable less than %0d clocks after", nl_hold_short, nl_hold_min));
  // the newest bit may still wait for its rise
  if (stat(RBX_TCD_S_BITS) != stream_bits.size() + stat(RBX_TCD_S_FIFO))
    fail($sformatf("BITS reads %0d for %0d bits in the stream and %0d queued", stat(RBX_TCD_S_BITS),
                   stream_bits.size(), stat(RBX_TCD_S_FIFO)));
  if (!(stat(RBX_TCD_S_BITS) == serial_bits.size() || stat(RBX_TCD_S_BITS) == serial_bits.size() + 1 && !tc_clk))
    fail($sformatf("BITS reads %0d for %0d serial bits", stat(RBX_TCD_S_BITS), serial_bits.size()));
endtask

task automatic run_case();
  case (test_name)
    "tcd_cic": case_cic();
    "tcd_lock_32k": case_lock(64000.0, 32000.0, 12.0, 320.0, 32.0, 4, 600, 20.0, 1, 2000);
    "tcd_lock_16k": case_lock(32000.0, 16000.0, 12.0, 160.0, 16.0, 4, 300, -10.0, 1, 2000);
    "tcd_lock_1k": case_lock(16000.0, 1000.0, 12.0, 20.0, 5.0, 3, 60, 3.0, 0, 200);
    "tcd_lock_800": case_lock(2000.0, 800.0, 12.0, 16.0, 4.0, 3, 60, -2.0, 0, 300);
    "tcd_stream": case_stream();
    "tcd_ber_32k": case_ber(64000.0, 32000.0, 6.8, 320.0, 32.0, 20000);
    "tcd_overflow": case_overflow();
    "tcd_loss": case_loss();
    "tcd_commit": case_commit();
    "tcd_range": case_range();
    "tcd_sym_lock": case_sym_lock();
    "tcd_hold": case_hold();
    "tcd_chan_reset": case_chan_reset();
    "tcd_release_mid_bit": case_release_mid_bit();
    "tcd_lock_4": case_lock_4();
    "tcd_late_signal": case_late_signal();
    "tcd_lock_before_signal": case_lock_before_signal();
    "tcd_noise_lock": case_noise_lock();
    default:
    if (test_name.len() > 12 && test_name.substr(0, 10) == "tcd_jitter_") case_jitter();
    else fail("unknown test");
  endcase
endtask
