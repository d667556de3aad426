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
  for (int k = 0; k < 22; k++) h[k] = 0;
  for (int a = 0; a < 8; a++)
    for (int b = 0; b < 8; b++)
      for (int c = 0; c < 8; c++) h[a+b+c]++;
  sig_on = 0;
  sig_sigma = 9000.0;
  while (checked < 3000) begin
    @(posedge clk);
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
    if (waited > 2000) fail($sformatf("commit waited %0d clocks, more than a symbol", waited));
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
  if (!ack_at_start || waited > 2000) fail("commit of a zero symbol word not taken at the symbol start");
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
    default: fail("unknown test");
  endcase
endtask
