// Carrier PLL unit testbench: complex baseband tone at 8 Msps, true phase kept in reals

module tb_cpll;

  `include "rbx_cpll_regs.vh"

  localparam integer NCFG = RBX_CPLL_NCFG;
  localparam integer NSTAT = RBX_CPLL_NSTAT;
  localparam real FS = 64.0e6;
  localparam real SAMPLE_RATE = 8.0e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam real WORD_PER_HZ = 1099511627776.0 / FS;

  // clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 64'd4_000_000;
  string test_name = "cpll_lock";

  always #8 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // register file stand-in: shadow, committed, pending
  logic [32*NCFG-1:0] cfg_shadow = '0;
  logic [32*NCFG-1:0] cfg_committed = '0;
  logic cfg_reload = 1'b0;
  logic cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;
  int ack_count = 0;

  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
      ack_count     <= ack_count + 1;
    end
  end

  // 8 Msps strobe and stimulus
  logic [2:0] strobe_count = 3'd0;
  logic agc_valid = 1'b0;
  logic signed [15:0] agc_i = '0;
  logic signed [15:0] agc_q = '0;

  real carrier_freq = 0.0;
  real carrier_rate = 0.0;
  real carrier_phase = 0.0;
  real carrier_amp = 8000.0;
  real noise_sigma = 0.0;
  real range_index = 0.0;
  real range_freq = 100.0e3;
  real tc_index = 0.0;
  real tc_freq = 16.0e3;
  real tc_bit_rate = 1.0e3;
  real tone_index = 0.0;
  real tone_freq = 0.0;
  real sample_time = 0.0;
  real sample_carrier_phase = 0.0;
  int tc_bit = 1;
  int tc_bit_index = 0;

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic logic signed [15:0] to_sample(real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 32767.0) rounded = 32767.0;
    if (rounded < -32768.0) rounded = -32768.0;
    return 16'($rtoi(rounded));
  endfunction

  always @(posedge clk) begin
    strobe_count <= strobe_count + 3'd1;
    agc_valid    <= (strobe_count == 3'd7) && rst_n;
    if (strobe_count == 3'd7 && rst_n) begin
      real modulation;
      real total;
      int  bit_now;
      sample_carrier_phase = carrier_phase;
      modulation = 0.0;
      if (range_index != 0.0) begin
        modulation += ($sin(TWO_PI * range_freq * sample_time) >= 0.0) ? range_index : -range_index;
      end
      if (tc_index != 0.0) begin
        bit_now = $rtoi($floor(sample_time * tc_bit_rate));
        if (bit_now != tc_bit_index) begin
          tc_bit_index = bit_now;
          tc_bit = ($urandom & 1) ? 1 : -1;
        end
        modulation += tc_index * tc_bit * $sin(TWO_PI * tc_freq * sample_time);
      end
      if (tone_index != 0.0) begin
        modulation += tone_index * $sin(TWO_PI * tone_freq * sample_time);
      end
      total = carrier_phase + modulation;
      agc_i <= to_sample(carrier_amp * $cos(total) + noise_sigma * gauss());
      agc_q <= to_sample(carrier_amp * $sin(total) + noise_sigma * gauss());
      carrier_phase = carrier_phase + TWO_PI * carrier_freq / SAMPLE_RATE;
      if (carrier_phase > TWO_PI) carrier_phase -= TWO_PI;
      if (carrier_phase < 0.0) carrier_phase += TWO_PI;
      carrier_freq = carrier_freq + carrier_rate / SAMPLE_RATE;
      sample_time  = sample_time + 1.0 / SAMPLE_RATE;
    end
  end

  // device under test
  logic acq_done = 1'b0;
  logic acq_found = 1'b0;
  logic [39:0] acq_freq = '0;
  wire acq_start;
  wire [39:0] cpll_phase;
  wire [39:0] cpll_freq;
  wire [39:0] cpll_freq_next;
  wire cpll_freq_new;
  wire cpll_apply;
  wire wo_valid;
  wire [15:0] wo_i;
  wire [15:0] wo_q;
  wire cpll_lock;
  wire evt_lock;
  wire evt_loss;
  wire evt_timeout;
  wire evt_false_lock;
  wire evt_sat;

  rbx_cpll #(
      .NCFG (NCFG),
      .NSTAT(NSTAT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_shadow    (cfg_shadow),
      .cfg_committed (cfg_committed),
      .cfg_reload    (cfg_reload),
      .cfg_pending   (cfg_pending),
      .cfg_ack       (cfg_ack),
      .stat_data     (stat_data),
      .agc_valid     (agc_valid),
      .agc_i         (agc_i),
      .agc_q         (agc_q),
      .acq_done      (acq_done),
      .acq_found     (acq_found),
      .acq_freq      (acq_freq),
      .acq_start     (acq_start),
      .apply_hold    (1'b0),
      .cpll_phase    (cpll_phase),
      .cpll_freq     (cpll_freq),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new (cpll_freq_new),
      .cpll_apply    (cpll_apply),
      .wo_valid      (wo_valid),
      .wo_i          (wo_i),
      .wo_q          (wo_q),
      .cpll_lock     (cpll_lock),
      .cpll_run    (),
      .evt_lock      (evt_lock),
      .evt_loss      (evt_loss),
      .evt_timeout   (evt_timeout),
      .evt_false_lock(evt_false_lock),
      .evt_sat       (evt_sat)
  );

  // quiet outputs from the second edge in reset to the end of the first clock after it
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (reset_seen && (wo_valid || wo_i != '0 || wo_q != '0 || cpll_freq_new || cpll_apply ||
                       acq_start || evt_lock || evt_loss || evt_timeout || evt_false_lock ||
                       evt_sat || cpll_lock)) begin
      fail("output active in reset or in the clock after it");
    end
  end

  // Amplitude estimate model, checked against AMPLITUDE in every clock out of reset. The step
  // takes AMP_SHIFT from the clock after the dump leaves the wipe-off, so a commit on the dump's
  // own boundary already counts.
  localparam int AMP_FRAC = 16;
  localparam int AMP_SHOW = 3;
  localparam int AMP_SHIFT_BIT = 32 * RBX_CPLL_W_LOOP + RBX_CPLL_LOOP_AMP_SHIFT_LSB;
  longint amp_a16 = 0;
  longint amp_next = 0;
  longint amp_shown = 0;
  longint amp_dump = 0;
  int amp_shift = 0;
  int amp_age = -1;
  int amp_updates = 0;
  int amp_ties = 0;
  int amp_boundary_changes = 0;

  function automatic longint round_shift(input longint value, input int shift);
    longint quotient, rest, half;
    if (shift == 0) return value;
    quotient = value >>> shift;
    rest = value - (quotient <<< shift);
    half = 64'sd1 <<< (shift - 1);
    if (rest == half) amp_ties++;
    if (rest > half || (rest == half && quotient[0])) quotient++;
    return quotient;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      amp_a16   = 0;
      amp_next  = 0;
      amp_shown = 0;
      amp_shift = 0;
      amp_age   = -1;
    end else begin
      if (longint'($signed(stat_data[32*RBX_CPLL_S_AMPLITUDE+:32])) != amp_shown)
        fail($sformatf("AMPLITUDE %0d, model %0d (A16 %0d, a %0d) at clock %0d",
                       $signed(stat_data[32*RBX_CPLL_S_AMPLITUDE+:32]), amp_shown, amp_a16,
                       amp_shift, cycle));

      // step, then the rounded value on the status word
      if (amp_age >= 0) amp_age++;
      if (amp_age == 1) begin
        amp_a16  = amp_a16 + round_shift((amp_dump <<< AMP_FRAC) - amp_a16, amp_shift);
        amp_next = round_shift(amp_a16, AMP_FRAC);
        if (amp_next >= 64'sd8388608 || amp_next < -64'sd8388608) fail("amplitude out of 24 bits");
      end
      if (amp_age == AMP_SHOW) begin
        amp_shown = amp_next;
        amp_age   = -1;
        amp_updates++;
      end
      if (dut.cpll_dump_valid) begin
        amp_dump = longint'($signed(dut.cpll_dump_i));
        amp_age  = 0;
      end

      // AMP_SHIFT in the active copy
      if (cfg_reload) amp_shift = int'(cfg_committed[AMP_SHIFT_BIT+:4]);
      if (cfg_ack) begin
        if (dut.cpll_boundary && cfg_shadow[AMP_SHIFT_BIT+:4] != 4'(amp_shift)) amp_boundary_changes++;
        amp_shift = int'(cfg_shadow[AMP_SHIFT_BIT+:4]);
      end
    end
  end

  // phase monitor: true carrier phase against the NCO phase on each strobe
  real phase_error = 0.0;
  real phase_error_unwrapped = 0.0;
  real phase_error_prev = 0.0;
  real monitor_peak = 0.0;
  real monitor_sum_sq = 0.0;
  real monitor_sum = 0.0;
  longint monitor_count = 0;
  logic monitor_on = 1'b0;
  int lock_events = 0;
  int loss_events = 0;
  int timeout_events = 0;
  int false_lock_events = 0;
  int sat_events = 0;

  function automatic real wrap(real value);
    real result;
    result = value;
    while (result > TWO_PI / 2.0) result -= TWO_PI;
    while (result < -TWO_PI / 2.0) result += TWO_PI;
    return result;
  endfunction

  always @(posedge clk) begin
    if (agc_valid) begin
      real nco;
      nco = TWO_PI * real'(cpll_phase) / 1099511627776.0;
      phase_error = wrap(sample_carrier_phase - nco);
      phase_error_unwrapped += wrap(phase_error - phase_error_prev);
      phase_error_prev = phase_error;
      if (monitor_on) begin
        if (phase_error > monitor_peak) monitor_peak = phase_error;
        if (-phase_error > monitor_peak) monitor_peak = -phase_error;
        monitor_sum_sq += phase_error * phase_error;
        monitor_sum += phase_error;
        monitor_count++;
      end
    end
    if (rst_n) begin
      if (evt_lock) lock_events++;
      if (evt_loss) loss_events++;
      if (evt_timeout) timeout_events++;
      if (evt_false_lock) false_lock_events++;
      if (evt_sat) sat_events++;
    end
  end

  // optional progress trace
  logic trace_on = 1'b0;

  always @(posedge clk) begin
    if (trace_on && (cycle % 32000 == 0)) begin
      $display(
          "%0.2f ms state %0d d %0d rate %0d freq %0.1f Hz true %0.1f Hz err %0.3f amp %0d recip %0d pe %0d lockiq %0d %0d",
          real'(cycle) / 64000.0, stat_data[2:0], stat_data[11:8], $signed(dut.cpll_rate), word_hz(
          cpll_freq), carrier_freq, phase_error, $signed(stat_data[32*RBX_CPLL_S_AMPLITUDE+:24]),
          stat_data[32*RBX_CPLL_S_RECIP+:25], $signed(stat_data[32*RBX_CPLL_S_PHASE_ERR+:24]),
          $signed(stat_data[32*RBX_CPLL_S_LOCK_IQ+:16]),
          $signed(stat_data[32*RBX_CPLL_S_LOCK_IQ+16+:16]));
    end
  end

  int dump_trace = 0;

  always @(posedge clk) begin
    if (dump_trace > 0 && dut.cpll_dump_valid) begin
      dump_trace <= dump_trace - 1;
      $display("%0d dump i %0d q %0d err %0d freq %0d word %0d pe %0.3f wo %0d %0d in %0d %0d",
               cycle, $signed(dut.cpll_dump_i), $signed(dut.cpll_dump_q), $signed(dut.cpll_err),
               $signed(dut.cpll_doppler), $signed(cpll_freq), phase_error, $signed(wo_i),
               $signed(wo_q), agc_i, agc_q);
    end
  end

  always @(posedge clk) begin
    if (trace_on && dut.u_fldet.fl_at_decide) begin
      $display("%0d fl decide up %0d lo %0d flags %b %b", cycle, dut.u_fldet.fl_norm_up_q[1],
               dut.u_fldet.fl_norm_lo_q[1], dut.u_fldet.fl_flag_up_q, dut.u_fldet.fl_flag_lo_q);
    end
  end

  // latency from a dump boundary to the next new word, printed with +latency
  longint unsigned boundary_cycle = 0;
  int latency_reports = 0;

  always @(posedge clk) begin
    if ($test$plusargs("latency") && latency_reports < 3) begin
      if (dut.cpll_boundary && dut.cpll_run) boundary_cycle <= cycle;
      if (cpll_freq_new && boundary_cycle != 0) begin
        $display("cpll_freq_new %0d clocks after the boundary clock", cycle - boundary_cycle);
        latency_reports <= latency_reports + 1;
      end
    end
  end

  // coefficients from the loop bandwidth, as in the numerics section
  function automatic logic [31:0] coeff_word(real gain);
    real per_lsb;
    int  shift;
    int  mant;
    per_lsb = gain / 65536.0;
    shift   = $rtoi($floor($ln(65535.0 / per_lsb) / $ln(2.0)));
    if (shift < 0) shift = 0;
    if (shift > 63) shift = 63;
    mant = $rtoi($floor(per_lsb * (2.0 ** shift) + 0.5));
    if (mant > 65535) mant = 65535;
    return unsigned'((shift << 16) | mant);
  endfunction

  task automatic loop_words(input real bandwidth, input int dump_log2, output logic [31:0] k1,
                            output logic [31:0] k2, output logic [31:0] k3);
    real w0, period, kn;
    w0 = bandwidth / 0.7845;
    period = (2.0 ** dump_log2) * 8.0 / FS;
    kn = TWO_PI * FS / 1099511627776.0;
    k1 = coeff_word(2.4 * w0 / kn);
    k2 = coeff_word(1.1 * w0 * w0 * period / kn);
    k3 = coeff_word(w0 * w0 * w0 * period * period / kn);
  endtask

  function automatic logic [39:0] hz_word(real hz);
    return 40'(longint'(hz * WORD_PER_HZ));
  endfunction

  function automatic real word_hz(logic [39:0] word);
    return real'($signed(word)) / WORD_PER_HZ;
  endfunction

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // configuration image
  logic [31:0] cfg_image[NCFG];

  task automatic set_loop(input real wide_bw, input int wide_d, input real track_bw,
                          input int track_d, input int amp_shift);
    logic [31:0] k1, k2, k3;
    loop_words(wide_bw, wide_d, k1, k2, k3);
    cfg_image[RBX_CPLL_W_WIDE_K1] = k1;
    cfg_image[RBX_CPLL_W_WIDE_K2] = k2;
    cfg_image[RBX_CPLL_W_WIDE_K3] = k3;
    loop_words(track_bw, track_d, k1, k2, k3);
    cfg_image[RBX_CPLL_W_TRACK_K1] = k1;
    cfg_image[RBX_CPLL_W_TRACK_K2] = k2;
    cfg_image[RBX_CPLL_W_TRACK_K3] = k3;
    cfg_image[RBX_CPLL_W_LOOP] = unsigned'(wide_d | (track_d << 4) | (amp_shift << 8));
  endtask

  task automatic base_config(input real preset_hz);
    logic [39:0] preset;
    foreach (cfg_image[i]) cfg_image[i] = '0;
    preset = hz_word(preset_hz);
    cfg_image[RBX_CPLL_W_CTRL] = 32'h3;
    cfg_image[RBX_CPLL_W_PRESET_LO] = preset[31:0];
    cfg_image[RBX_CPLL_W_PRESET_HI] = {24'd0, preset[39:32]};
    set_loop(2000.0, 3, 300.0, 6, 4);
    cfg_image[RBX_CPLL_W_AMP_FLOOR] = unsigned'($rtoi(carrier_amp * 256.0 / 2.0));
    cfg_image[RBX_CPLL_W_LOCK] = 32'd14 | (32'd32768 << 16);
    cfg_image[RBX_CPLL_W_LOCK_COUNT] = 32'd4 | (32'd4 << 8);
    cfg_image[RBX_CPLL_W_TIMEOUT] = 32'd40;
  endtask

  function automatic logic [32*NCFG-1:0] pack_image();
    logic [32*NCFG-1:0] packed_cfg;
    for (int i = 0; i < NCFG; i++) packed_cfg[32*i+:32] = cfg_image[i];
    return packed_cfg;
  endfunction

  // reset with the image as the committed copy
  task automatic start_with_image();
    cfg_committed = pack_image();
    cfg_shadow = cfg_committed;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
  endtask

  // commit the image through shadow and pending
  task automatic commit_image(input int max_clocks);
    int waited;
    @(posedge clk);
    cfg_shadow <= pack_image();
    @(posedge clk);
    cfg_pending <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (cfg_pending && waited < max_clocks) begin
      @(posedge clk);
      waited++;
    end
    if (cfg_pending) fail("commit not taken");
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  task automatic pass();
    if (amp_updates == 0) fail("no amplitude update checked");
    $display("%s: %0d amplitude updates equal to the model, %0d rounding ties", test_name,
             amp_updates, amp_ties);
    $display("%s ran %0d clocks", test_name, cycle);
    $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

  task automatic run_ms(input real ms);
    repeat ($rtoi(ms * 64000.0)) @(posedge clk);
  endtask

  task automatic wait_lock(input real ms);
    int limit;
    limit = $rtoi(ms * 64000.0);
    while (!cpll_lock && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (!cpll_lock) fail($sformatf("no lock within %0.1f ms", ms));
    repeat (2) @(posedge clk);
  endtask

  task automatic monitor_start();
    monitor_peak = 0.0;
    monitor_sum_sq = 0.0;
    monitor_sum = 0.0;
    monitor_count = 0;
    monitor_on = 1'b1;
  endtask

  function automatic real monitor_rms();
    return (monitor_count > 0) ? $sqrt(monitor_sum_sq / real'(monitor_count)) : 0.0;
  endfunction

  // scenarios
  task automatic test_lock(input real offset_hz);
    real slip_ref;
    real doppler_hz;
    carrier_amp  = 8000.0;
    noise_sigma  = 800.0;
    carrier_freq = offset_hz + ((offset_hz > 0.0) ? 150.0 : -150.0);
    carrier_rate = 10.0e3;
    base_config(offset_hz);
    set_loop(2000.0, 3, 1000.0, 4, 4);
    start_with_image();
    wait_lock(20.0);
    if (lock_events != 1) fail("evt_lock missing");
    run_ms(8.0);
    slip_ref = phase_error_unwrapped;
    monitor_start();
    run_ms(6.0);
    monitor_on = 1'b0;
    doppler_hz =
        word_hz({stat_data[32*RBX_CPLL_S_FREQ_HI+:8], stat_data[32*RBX_CPLL_S_FREQ_LO+:32]});
    $display(
        "lock at %0.0f Hz: mean %0.4f rad, rms %0.4f rad, peak %0.4f rad, doppler %0.2f Hz (true %0.2f Hz)",
        offset_hz, monitor_sum / real'(monitor_count), monitor_rms(), monitor_peak, doppler_hz,
        carrier_freq);
    if (monitor_rms() > 0.02) fail("phase error rms too large");
    if (monitor_peak > 0.1) fail("phase error peak too large");
    if (fabs(phase_error_unwrapped - slip_ref) > 3.0) fail("cycle slip");
    if (fabs(doppler_hz - carrier_freq) > 50.0) fail("Doppler readout off");
    if (!cpll_lock || loss_events != 0) fail("lock lost");
    if (sat_events != 0) fail("saturation event");
    // the EVENTS counters count the events since the reset
    if (stat_data[32*RBX_CPLL_S_EVENTS+:32] != {
            8'(false_lock_events), 8'(timeout_events), 8'(loss_events), 8'(lock_events)
        })
      fail($sformatf("EVENTS reads 0x%08h", stat_data[32*RBX_CPLL_S_EVENTS+:32]));
  endtask

  task automatic test_dump_change();
    real slip_ref;
    carrier_amp  = 8000.0;
    noise_sigma  = 800.0;
    carrier_freq = 50.0e3 + 120.0;
    carrier_rate = 10.0e3;
    base_config(50.0e3);
    start_with_image();
    wait_lock(20.0);
    run_ms(3.0);
    slip_ref = phase_error_unwrapped;
    monitor_start();
    // d from 6 to 3 at the same bandwidth
    set_loop(1000.0, 3, 300.0, 3, 4);
    commit_image(8 * 64 * 8);
    if (ack_count != 1) fail("first commit not acknowledged once");
    run_ms(3.0);
    // bandwidth 300 Hz to 1 kHz
    set_loop(1000.0, 3, 1000.0, 3, 4);
    commit_image(8 * 64 * 8);
    run_ms(3.0);
    // back to 300 Hz at d = 6
    set_loop(1000.0, 3, 300.0, 6, 4);
    commit_image(8 * 64 * 8);
    run_ms(4.0);
    monitor_on = 1'b0;
    $display("dump change: rms %0.4f rad, peak %0.4f rad, drift %0.4f rad", monitor_rms(),
             monitor_peak, phase_error_unwrapped - slip_ref);
    if (ack_count != 3) fail("commits not acknowledged");
    if (monitor_peak > 0.5) fail("phase transient too large");
    if (fabs(phase_error_unwrapped - slip_ref) > 3.0) fail("cycle slip");
    if (!cpll_lock || loss_events != 0) fail("lock lost");
    if (sat_events != 0) fail("saturation event");
  endtask

  task automatic test_pm_lock();
    carrier_amp = 8000.0;
    noise_sigma = 800.0;
    carrier_freq = -80.0e3 + 100.0;
    carrier_rate = 10.0e3;
    range_index = 0.7;
    tc_index = 1.3;
    base_config(-80.0e3);
    set_loop(1000.0, 3, 1000.0, 3, 4);
    cfg_image[RBX_CPLL_W_AMP_FLOOR] = unsigned'($rtoi(carrier_amp * 256.0 * 0.25));
    start_with_image();
    wait_lock(25.0);
    run_ms(4.0);
    monitor_start();
    run_ms(6.0);
    monitor_on = 1'b0;
    $display("PM lock: rms %0.4f rad, peak %0.4f rad", monitor_rms(), monitor_peak);
    if (!cpll_lock || loss_events != 0) fail("lock lost under modulation");
    if (monitor_peak > 0.5) fail("phase error peak too large");
    if (sat_events != 0) fail("saturation event");
  endtask

  task automatic test_false_lock();
    logic [39:0] offset;
    real doppler_hz;
    carrier_amp = 8000.0;
    noise_sigma = 400.0;
    carrier_freq = 20.0e3;
    carrier_rate = 0.0;
    tone_index = 1.0;
    tone_freq = 60.0e3;
    base_config(80.0e3 + 50.0);
    set_loop(2000.0, 3, 300.0, 3, 4);
    cfg_image[RBX_CPLL_W_CTRL] = 32'hF;
    cfg_image[RBX_CPLL_W_AMP_FLOOR] = unsigned'($rtoi(carrier_amp * 256.0 * 0.2));
    cfg_image[RBX_CPLL_W_FL_CTRL] = 32'd6 | (32'd4 << 8) | (32'd1024 << 16);
    offset = 40'(longint'(60.0e3 / 1.0e6 * 16777216.0));
    cfg_image[RBX_CPLL_W_FL_OFFSET0+1] = offset[31:0];
    start_with_image();
    wait_lock(25.0);
    doppler_hz =
        word_hz({stat_data[32*RBX_CPLL_S_FREQ_HI+:8], stat_data[32*RBX_CPLL_S_FREQ_LO+:32]});
    $display("first lock at %0.1f Hz", doppler_hz);
    if (fabs(doppler_hz - 80.0e3) > 200.0) fail("did not lock on the sideband first");
    repeat ($rtoi(
        5.0 * 64000.0
    )) begin
      @(posedge clk);
      if (false_lock_events != 0) break;
    end
    if (false_lock_events != 1) fail("false lock not flagged");
    if (stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_FL_SIDE_LSB] != 1'b1) fail("wrong side");
    if (stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_FL_INDEX_LSB+:2] != 2'd1) fail("wrong offset");
    wait_lock(25.0);
    run_ms(8.0);
    doppler_hz =
        word_hz({stat_data[32*RBX_CPLL_S_FREQ_HI+:8], stat_data[32*RBX_CPLL_S_FREQ_LO+:32]});
    $display("second lock at %0.1f Hz, false locks %0d", doppler_hz, false_lock_events);
    if (fabs(doppler_hz - carrier_freq) > 50.0) fail("did not move to the carrier");
    if (false_lock_events != 1) fail("false lock flagged on the carrier");
  endtask


  // with the step off a lasting false lock is one event, and the step taken later is another
  int fl_detections = 0;

  always @(posedge clk) if (rst_n && dut.cpll_fl_detect) fl_detections++;

  task automatic test_false_lock_nostep();
    logic [39:0] offset;
    real doppler_hz;
    int detections_at_event;
    carrier_amp = 8000.0;
    noise_sigma = 400.0;
    carrier_freq = 20.0e3;
    carrier_rate = 0.0;
    tone_index = 1.0;
    tone_freq = 60.0e3;
    base_config(80.0e3 + 50.0);
    set_loop(2000.0, 3, 300.0, 3, 4);
    cfg_image[RBX_CPLL_W_CTRL] = (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN) |
        (32'd1 << RBX_CPLL_CTRL_FL_EN);
    cfg_image[RBX_CPLL_W_AMP_FLOOR] = unsigned'($rtoi(carrier_amp * 256.0 * 0.2));
    cfg_image[RBX_CPLL_W_FL_CTRL] = 32'd6 | (32'd4 << 8) | (32'd1024 << 16);
    offset = 40'(longint'(60.0e3 / 1.0e6 * 16777216.0));
    cfg_image[RBX_CPLL_W_FL_OFFSET0+1] = offset[31:0];
    start_with_image();
    wait_lock(25.0);
    repeat ($rtoi(5.0 * 64000.0)) begin
      @(posedge clk);
      if (false_lock_events != 0) break;
    end
    if (false_lock_events != 1) fail("false lock not flagged");
    detections_at_event = fl_detections;

    // eight more decisions of about 1 ms on the sideband
    run_ms(8.5);
    doppler_hz =
        word_hz({stat_data[32*RBX_CPLL_S_FREQ_HI+:8], stat_data[32*RBX_CPLL_S_FREQ_LO+:32]});
    $display("held on the sideband at %0.1f Hz, %0d detections, %0d false-lock events", doppler_hz,
             fl_detections, false_lock_events);
    if (!cpll_lock || fabs(doppler_hz - 80.0e3) > 200.0) fail("left the sideband without the step");
    if (fl_detections < detections_at_event + 6) fail("detector stopped detecting");
    if (false_lock_events != 1) fail("false-lock event repeated for one detection");
    if (!stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_FALSE_LOCK]) fail("FALSE_LOCK not in STATE");

    // the step turned on: a new event, the step, and lock on the carrier
    cfg_image[RBX_CPLL_W_CTRL] |= 32'd1 << RBX_CPLL_CTRL_FL_STEP;
    commit_image(20000);
    wait_lock(25.0);
    run_ms(8.0);
    doppler_hz =
        word_hz({stat_data[32*RBX_CPLL_S_FREQ_HI+:8], stat_data[32*RBX_CPLL_S_FREQ_LO+:32]});
    $display("lock after the step at %0.1f Hz, false locks %0d", doppler_hz, false_lock_events);
    if (false_lock_events != 2) fail("no event for the step");
    if (fabs(doppler_hz - carrier_freq) > 50.0) fail("did not move to the carrier");
  endtask

  // A preset onto a carrier in quadrature with no floor: the first update has a saturated
  // phase error and must raise the saturation event.
  int updates_since_preset = 0;
  int first_sat_update = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.cpll_preset_req) updates_since_preset = 0;
      if (dut.u_filt.filt_state_q == 3'd2) begin
        updates_since_preset++;
        if (evt_sat && first_sat_update < 0) first_sat_update = updates_since_preset;
      end
    end
  end

  task automatic test_sat_preset();
    carrier_amp = 8000.0;
    noise_sigma = 100.0;
    carrier_freq = 10.0e3;
    carrier_rate = 0.0;
    carrier_phase = TWO_PI / 4.0;
    base_config(10.0e3);
    cfg_image[RBX_CPLL_W_LOOP] |= 32'd10 << 8;
    cfg_image[RBX_CPLL_W_AMP_FLOOR] = 32'd1;
    cfg_image[RBX_CPLL_W_TIMEOUT] = 32'd0;
    start_with_image();
    run_ms(0.1);
    $display("first saturation event on update %0d after the preset, %0d events, error %0d",
             first_sat_update, sat_events, $signed(dut.cpll_err));
    if (first_sat_update != 1) fail("saturated phase error on the first update raised no event");
  endtask

  // acquisition model: answers each acq_start after a delay, the first time with no peak
  int acq_requests = 0;
  int acq_misses = 1;

  initial begin
    forever begin
      @(posedge clk);
      if (acq_start) begin
        acq_requests++;
        repeat (2000) @(posedge clk);
        acq_found <= (acq_misses == 0);
        // bin nearest to the carrier, 488.28 Hz per bin, word = bin * 2^23
        acq_freq  <= 40'(longint'($floor(carrier_freq / 488.28125 + 0.5)) * 64'd8388608);
        acq_done  <= 1'b1;
        @(posedge clk);
        acq_done  <= 1'b0;
        acq_found <= 1'b0;
        if (acq_misses > 0) begin
          acq_misses--;
          // the acquisition unit retries by itself
          repeat (3000) @(posedge clk);
          acq_found <= 1'b1;
          acq_done  <= 1'b1;
          @(posedge clk);
          acq_done  <= 1'b0;
          acq_found <= 1'b0;
        end
      end
    end
  end

  task automatic test_acq_handover();
    real doppler_hz;
    carrier_amp  = 8000.0;
    noise_sigma  = 800.0;
    carrier_freq = -123.4e3;
    carrier_rate = 10.0e3;
    base_config(0.0);
    set_loop(2000.0, 3, 1000.0, 4, 4);
    cfg_image[RBX_CPLL_W_CTRL] = 32'h1;
    start_with_image();
    wait_lock(25.0);
    run_ms(4.0);
    doppler_hz =
        word_hz({stat_data[32*RBX_CPLL_S_FREQ_HI+:8], stat_data[32*RBX_CPLL_S_FREQ_LO+:32]});
    $display("acquisition hand-over: %0d requests, doppler %0.1f Hz (true %0.1f Hz)", acq_requests,
             doppler_hz, carrier_freq);
    if (acq_requests != 1) fail("acq_start not pulsed exactly once");
    if (fabs(doppler_hz - carrier_freq) > 50.0) fail("Doppler readout off");
    if (sat_events != 0) fail("saturation event");
  endtask

  task automatic test_timeout();
    carrier_amp  = 0.0;
    noise_sigma  = 2000.0;
    carrier_freq = 0.0;
    base_config(10.0e3);
    cfg_image[RBX_CPLL_W_TIMEOUT]   = 32'd3;
    cfg_image[RBX_CPLL_W_AMP_FLOOR] = 32'd1000000;
    start_with_image();
    run_ms(8.0);
    $display("timeout: %0d timeouts, %0d locks", timeout_events, lock_events);
    if (timeout_events < 2) fail("pull-in timeout not raised");
    if (lock_events != 0) fail("lock declared on noise");
    if (stat_data[32*RBX_CPLL_S_EVENTS+16+:8] != 8'(timeout_events)) fail("timeout counter");
  endtask

  task automatic test_commit();
    int wait_clocks;
    // zero configuration is disabled and quiet
    foreach (cfg_image[i]) cfg_image[i] = '0;
    carrier_amp  = 8000.0;
    carrier_freq = 30.0e3;
    start_with_image();
    run_ms(0.2);
    if (cpll_freq_new || acq_start || cpll_lock || wo_i != 0 || wo_q != 0)
      fail("disabled unit not quiet");
    // a commit to a disabled unit is taken on the next clock
    base_config(30.0e3);
    @(posedge clk);
    cfg_shadow <= pack_image();
    @(posedge clk);
    cfg_pending <= 1'b1;
    @(posedge clk);
    if (!cfg_ack) fail("commit to a disabled unit not taken at once");
    @(posedge clk);
    // an enabled unit takes a commit only at a dump boundary
    run_ms(0.1);
    cfg_image[RBX_CPLL_W_LOCK_COUNT] = 32'd5 | (32'd4 << 8);
    @(posedge clk);
    cfg_shadow <= pack_image();
    @(posedge clk);
    cfg_pending <= 1'b1;
    wait_clocks = 0;
    while (!cfg_ack) begin
      @(posedge clk);
      wait_clocks++;
      if (wait_clocks > 2000) fail("commit not taken");
    end
    if (!dut.cpll_boundary) fail("commit taken off a dump boundary");
    wait_lock(20.0);
    // a commit that clears EN is taken on the next clock and the NCO returns to zero
    cfg_image[RBX_CPLL_W_CTRL] = 32'h0;
    @(posedge clk);
    cfg_shadow <= pack_image();
    @(posedge clk);
    cfg_pending <= 1'b1;
    @(posedge clk);
    if (!cfg_ack) fail("disabling commit not taken at once");
    run_ms(0.1);
    if (cpll_freq != 40'd0 || cpll_lock) fail("disabled unit kept its frequency");
    // core reset alone, then reload of the committed copy
    cfg_image[RBX_CPLL_W_CTRL] = 32'h3;
    commit_image(20);
    run_ms(1.0);
    rst_n <= 1'b0;
    @(posedge clk);
    // in reset every status word reads zero except the dump length in use, which reads 3
    if (cpll_freq != 40'd0 || stat_data[32*NSTAT-1:32] != '0 || stat_data[31:0] != 32'h300) begin
      fail("reset did not clear the unit");
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    wait_lock(20.0);
    if (ack_count != 4) fail($sformatf("%0d commits acknowledged, expected 4", ack_count));
  endtask


  // Hand-over steps as the specification lays them out: levels k of the tracking set widened by
  // 4^k while still narrower than the pull-in set, widest first, the dump doubling from WIDE_D at
  // each step up to TRACK_D, and each step at a boundary after SETTLE time constants of the set
  // in use.
  function automatic real word_gain(input logic [31:0] word);
    return real'(word[15:0]) * (2.0 ** (16.0 - real'(word[21:16])));
  endfunction

  function automatic logic [31:0] shifted_word(input logic [31:0] word, input int delta);
    int shift;
    shift = int'(word[21:16]) + delta;
    if (shift < 0) shift = 0;
    if (shift > 63) shift = 63;
    return {10'd0, 6'(shift), word[15:0]};
  endfunction

  task automatic test_handover_steps();
    localparam int SETTLE = 4;
    int levels[$];
    logic [31:0] exp_k1[$];
    logic [31:0] exp_k2[$];
    logic [31:0] exp_k3[$];
    int exp_d[$];
    int exp_dumps[$];
    logic [31:0] k1w, k1t, k2t, k3t;
    int wide_d, track_d, steps, halvings, index, dumps;
    real kn;
    logic [65:0] set_before;
    logic [3:0] d_before;
    logic was_boundary;
    carrier_amp  = 8000.0;
    noise_sigma  = 0.0;
    carrier_freq = 50.0e3 + 60.0;
    carrier_rate = 0.0;
    base_config(50.0e3);
    wide_d  = 3;
    track_d = 8;
    set_loop(2000.0, wide_d, 30.0, track_d, 4);
    cfg_image[RBX_CPLL_W_HANDOVER] = SETTLE;
    k1w = cfg_image[RBX_CPLL_W_WIDE_K1];
    k1t = cfg_image[RBX_CPLL_W_TRACK_K1];
    k2t = cfg_image[RBX_CPLL_W_TRACK_K2];
    k3t = cfg_image[RBX_CPLL_W_TRACK_K3];
    kn  = TWO_PI * FS / 1099511627776.0;

    // expected sets after the pull-in set, and the dumps each set runs before the next step
    for (int k = 7; k >= 1; k--) if (word_gain(k1t) * (4.0 ** k) < word_gain(k1w)) levels.push_back(k);
    exp_dumps.push_back($rtoi($ceil(SETTLE * 2.4 / (word_gain(k1w) * kn) /
                                    ((2.0 ** wide_d) / SAMPLE_RATE))));
    steps = 0;
    foreach (levels[i]) begin
      steps++;
      exp_d.push_back((wide_d + steps < track_d) ? wide_d + steps : track_d);
      halvings = track_d - exp_d[$];
      exp_k1.push_back(shifted_word(k1t, -2 * levels[i]));
      exp_k2.push_back(shifted_word(k2t, -4 * levels[i] + halvings));
      exp_k3.push_back(shifted_word(k3t, -6 * levels[i] + 2 * halvings));
      exp_dumps.push_back($rtoi($ceil(SETTLE * 2.4 / (word_gain(exp_k1[$]) * kn) /
                                      ((2.0 ** exp_d[$]) / SAMPLE_RATE))));
    end
    exp_d.push_back(track_d);
    exp_k1.push_back(k1t);
    exp_k2.push_back(k2t);
    exp_k3.push_back(k3t);
    if (levels.size() != 3) fail($sformatf("%0d levels from 2 kHz to 30 Hz, 3 expected", levels.size()));

    start_with_image();
    wait_lock(20.0);
    index = 0;
    dumps = 0;
    while (index < exp_d.size()) begin
      set_before = dut.cpll_coef_live;
      d_before = dut.cpll_d;
      was_boundary = dut.cpll_boundary;
      @(posedge clk);
      if (was_boundary) dumps++;
      if (dut.cpll_coef_live != set_before || dut.cpll_d != d_before) begin
        if (!was_boundary) fail("set changed off a dump boundary");
        $display("step %0d after %0d dumps (%0d expected): d %0d, K1 0x%06h K2 0x%06h K3 0x%06h",
                 index + 1, dumps, exp_dumps[index], dut.cpll_d, dut.cpll_coef_live[21:0],
                 dut.cpll_coef_live[43:22], dut.cpll_coef_live[65:44]);
        if (dumps < exp_dumps[index] || dumps > exp_dumps[index] + 1)
          fail($sformatf("step %0d after %0d dumps, %0d expected", index + 1, dumps,
                         exp_dumps[index]));
        if (dut.cpll_d != 4'(exp_d[index]) || dut.cpll_coef_live[21:0] != exp_k1[index][21:0] ||
            dut.cpll_coef_live[43:22] != exp_k2[index][21:0] ||
            dut.cpll_coef_live[65:44] != exp_k3[index][21:0])
          fail($sformatf("step %0d: d %0d, set 0x%017h", index + 1, dut.cpll_d,
                         dut.cpll_coef_live));
        if (stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_STEP_LSB+:3] != 3'(index + 1))
          fail("STATE step count");
        if (stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_TRACK_SET] != (index == exp_d.size() - 1))
          fail("TRACK_SET before the last step or missing after it");
        if (!cpll_lock) fail("lock flag dropped during the hand-over");
        index++;
        dumps = 0;
      end
    end
    run_ms(4.0);
    if (!cpll_lock || loss_events != 0 || lock_events != 1) fail("lock not held on the 30 Hz set");
    if (fabs(word_hz(cpll_freq) - carrier_freq) > 5.0) fail("NCO off the carrier on the 30 Hz set");
  endtask

  // The rate average replaces r on a set change only after 2^19 samples since the last preset,
  // step or set change. The testbench counts the samples itself.
  longint unsigned avg_age = 0;
  int young_changes = 0;
  int old_changes = 0;

  always @(posedge clk) begin
    if (!rst_n || dut.u_filt.preset_req || dut.u_filt.step_req) begin
      avg_age <= 0;
    end else if (dut.u_filt.filt_state_q == 3'd7) begin
      if (dut.u_filt.filt_coef_change_q) begin
        avg_age <= 0;
      end else begin
        avg_age <= avg_age + (64'd1 << dut.u_filt.filt_dump_log2_q);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_filt.filt_state_q == 3'd7 && dut.u_filt.filt_coef_change_q &&
        !dut.u_filt.preset_req) begin
      logic signed [55:0] r_before;
      longint unsigned age;
      r_before = dut.u_filt.filt_r_q;
      age = avg_age;
      @(posedge clk);
      if (age >= 64'd524288) begin
        old_changes++;
        if (dut.u_filt.filt_r_q != dut.u_filt.filt_r_avg_q) fail("old average not loaded");
      end else begin
        young_changes++;
        if (dut.u_filt.filt_r_q != r_before) fail("young average loaded");
      end
    end
  end

  task automatic test_rate_average();
    carrier_amp  = 8000.0;
    noise_sigma  = 400.0;
    carrier_freq = 80.0e3 + 100.0;
    carrier_rate = 10.0e3;
    base_config(80.0e3);
    set_loop(1000.0, 3, 300.0, 6, 4);
    cfg_image[RBX_CPLL_W_HANDOVER] = 32'd0;
    start_with_image();
    wait_lock(20.0);
    young_changes = 0;
    old_changes = 0;
    run_ms(2.0);
    if (young_changes != 1 || old_changes != 0) fail("hand-over step did not keep r");
    run_ms(70.0);
    set_loop(1000.0, 3, 200.0, 6, 4);
    commit_image(20000);
    run_ms(2.0);
    if (old_changes != 1) fail("commit after 70 ms did not load the average");
    if (!cpll_lock || loss_events != 0) fail("lock lost");
  endtask

  // AMP_SHIFT from 0 to 15, each changed by a commit in lock, then a disabled spell that must
  // keep the estimate
  task automatic test_amp_shift();
    int shifts[$] = '{15, 1, 8, 0, 4};
    logic [31:0] held;
    carrier_amp  = 8000.0;
    noise_sigma  = 800.0;
    carrier_freq = -40.0e3 + 120.0;
    carrier_rate = 0.0;
    base_config(-40.0e3);
    set_loop(2000.0, 3, 300.0, 6, 0);
    start_with_image();
    wait_lock(20.0);
    run_ms(0.5);

    foreach (shifts[i]) begin
      set_loop(2000.0, 3, 300.0, 6, shifts[i]);
      commit_image(20000);
      run_ms(0.5);
      if (!cpll_lock) fail($sformatf("lock lost with AMP_SHIFT %0d", shifts[i]));
    end
    if (amp_boundary_changes != shifts.size())
      fail($sformatf("%0d AMP_SHIFT changes on a dump boundary, %0d expected", amp_boundary_changes,
                     shifts.size()));

    held = stat_data[32*RBX_CPLL_S_AMPLITUDE+:32];
    cfg_image[RBX_CPLL_W_CTRL] = 32'h0;
    commit_image(20);
    run_ms(0.2);
    if (stat_data[32*RBX_CPLL_S_AMPLITUDE+:32] != held) fail("amplitude not kept while disabled");
    cfg_image[RBX_CPLL_W_CTRL] = 32'h3;
    commit_image(20);
    wait_lock(20.0);
    $display("amplitude %0d dump LSB in lock, %0d with the loop disabled",
             $signed(stat_data[32*RBX_CPLL_S_AMPLITUDE+:32]), $signed(held));
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    trace_on = $test$plusargs("trace");
    void'($value$plusargs("dumps=%d", dump_trace));
    case (test_name)
      "cpll_lock_pos": begin
        watchdog_limit = 64'd2_400_000;
        test_lock(200.0e3);
      end
      "cpll_lock_neg": begin
        watchdog_limit = 64'd2_400_000;
        test_lock(-200.0e3);
      end
      "cpll_dump_change": begin
        watchdog_limit = 64'd2_600_000;
        test_dump_change();
      end
      "cpll_pm_lock": begin
        watchdog_limit = 64'd2_400_000;
        test_pm_lock();
      end
      "cpll_false_lock": begin
        watchdog_limit = 64'd4_800_000;
        test_false_lock();
      end
      "cpll_false_lock_nostep": begin
        watchdog_limit = 64'd4_800_000;
        test_false_lock_nostep();
      end
      "cpll_sat_preset": begin
        watchdog_limit = 64'd100_000;
        test_sat_preset();
      end
      "cpll_acq_handover": begin
        watchdog_limit = 64'd2_400_000;
        test_acq_handover();
      end
      "cpll_timeout": begin
        watchdog_limit = 64'd800_000;
        test_timeout();
      end
      "cpll_commit": begin
        watchdog_limit = 64'd3_200_000;
        test_commit();
      end
      "cpll_handover_steps": begin
        watchdog_limit = 64'd12_000_000;
        test_handover_steps();
      end
      "cpll_rate_average": begin
        watchdog_limit = 64'd6_000_000;
        test_rate_average();
      end
      "cpll_amp_shift": begin
        watchdog_limit = 64'd3_000_000;
        test_amp_shift();
      end
      default: fail("unknown test");
    endcase
    pass();
  end

endmodule
