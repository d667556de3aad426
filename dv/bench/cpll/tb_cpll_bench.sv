// Carrier PLL phase-error bench: rbx_cpll alone at 8 Msps against linear loop theory

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
// Bench models update in order within a clock from declared start values, several DUT outputs
// are left unobserved, and the register stand-in resets asynchronously like the register file.

module tb_cpll_bench;

  `include "rbx_defs.vh"
  `include "rbx_cpll_regs.vh"
  `include "cpll_bench_cases.svh"

  localparam int NCFG = RBX_CPLL_NCFG;
  localparam int NSTAT = RBX_CPLL_NSTAT;
  localparam real TWO_PI = 6.283185307179586;
  localparam real CLOCK_HZ = 64.0e6;
  localparam real SAMPLE_HZ = 8.0e6;
  localparam real NCO_SCALE = 1099511627776.0;

  // uplink
  localparam real CARRIER_AMP = 0.25;
  localparam real START_OFFSET_HZ = 25.0e3;
  localparam real DOPPLER_RATE = 10.0e3;
  localparam real PRESET_ERROR_HZ = -200.0;

  // DDC stand-in: 31-tap linear-phase low-pass at 8 Msps, group delay 15 samples
  localparam int DDC_TAPS = 31;
  localparam int DDC_DELAY = (DDC_TAPS - 1) / 2;
  localparam real DDC_CUTOFF = 3.4e6;

  // Per-rail RMS of signal plus noise at the cpll input, in LSB (-24 dBFS).
  localparam real INPUT_RMS_LSB = 2048.0;

  // Sampling the 64 Msps generator on the strobe folds 8 times the noise into the 8 MHz band,
  // so the generator runs 10 log10(8) dB above the C/N0 that the loop is meant to see.
  localparam real FOLD_DB = 9.030899869919435;

  // a C/N0 at or above this runs without noise
  localparam real NO_NOISE_DBHZ = 200.0;

  // loop settings that do not depend on the case
  localparam real AMP_FLOOR_FRACTION = 0.5;
  localparam int LOCK_WINDOW = 14;
  localparam int LOCK_FRACTION = 16384;
  localparam int LOCK_COUNT = 2;
  localparam int LOSS_COUNT = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // uplink generator
  real if_sample;
  real bb_i;
  real bb_q;
  real carrier_phase;
  real code_phase;

  rbx_uplink_gen #(
      .SEED(7)
  ) u_gen (
      .clk(clk),
      .if_sample(if_sample),
      .bb_i(bb_i),
      .bb_q(bb_q),
      .carrier_phase(carrier_phase),
      .code_phase(code_phase)
  );

  // DUT
  logic [32*NCFG-1:0] cfg_shadow = '0;
  logic [32*NCFG-1:0] cfg_committed = '0;
  logic cfg_reload = 1'b0;
  logic cfg_pending = 1'b0;
  logic cfg_ack;
  logic [32*NSTAT-1:0] stat_data;
  logic agc_valid = 1'b0;
  logic signed [RBX_IQ_W-1:0] agc_i = '0;
  logic signed [RBX_IQ_W-1:0] agc_q = '0;
  logic acq_done = 1'b0;
  logic acq_found = 1'b0;
  logic [RBX_NCO_W-1:0] acq_freq = '0;
  logic acq_start;
  logic [RBX_NCO_W-1:0] cpll_phase;
  logic [RBX_NCO_W-1:0] cpll_freq;
  logic [RBX_NCO_W-1:0] cpll_freq_next;
  logic cpll_freq_new;
  logic cpll_apply;
  logic wo_valid;
  logic signed [RBX_IQ_W-1:0] wo_i;
  logic signed [RBX_IQ_W-1:0] wo_q;
  logic cpll_lock;
  logic evt_lock;
  logic evt_loss;
  logic evt_timeout;
  logic evt_false_lock;
  logic evt_sat;

  rbx_cpll u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .agc_valid(agc_valid),
      .agc_i(agc_i),
      .agc_q(agc_q),
      .acq_done(acq_done),
      .acq_found(acq_found),
      .acq_freq(acq_freq),
      .acq_start(acq_start),
      .apply_hold(1'b0),
      .cpll_phase(cpll_phase),
      .cpll_freq(cpll_freq),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new(cpll_freq_new),
      .cpll_apply(cpll_apply),
      .wo_valid(wo_valid),
      .wo_i(wo_i),
      .wo_q(wo_q),
      .cpll_lock(cpll_lock),
      .cpll_run(),
      .evt_lock(evt_lock),
      .evt_loss(evt_loss),
      .evt_timeout(evt_timeout),
      .evt_false_lock(evt_false_lock),
      .evt_sat(evt_sat)
  );

  // Apply handshake: cpll_apply exactly RBX_APPLY_LATENCY clocks after cpll_freq_new, cpll_freq
  // takes cpll_freq_next on that edge, and no new word while one is outstanding.
  localparam longint APPLY_CLOCKS = longint'(RBX_APPLY_LATENCY);
  longint edge_count = 0;
  longint new_at = -1;
  logic [RBX_NCO_W-1:0] new_word;
  int apply_errors = 0;

  task automatic apply_error(input string what);
    apply_errors++;
    if (apply_errors <= 3) $error("%s at clock %0d", what, edge_count);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      new_at = -1;
    end else begin
      if (new_at >= 0 && edge_count == new_at + APPLY_CLOCKS + 1 && cpll_freq != new_word) begin
        apply_error("cpll_freq did not take cpll_freq_next");
      end
      if (new_at >= 0 && edge_count > new_at + APPLY_CLOCKS) new_at = -1;
      if (cpll_apply && (new_at < 0 || edge_count != new_at + APPLY_CLOCKS)) begin
        apply_error("cpll_apply not 48 clocks after cpll_freq_new");
      end
      if (new_at >= 0 && edge_count < new_at + APPLY_CLOCKS && edge_count > new_at &&
          cpll_freq_next != new_word) begin
        apply_error("cpll_freq_next changed before its apply");
      end
      if (cpll_freq_new) begin
        if (new_at >= 0 && edge_count <= new_at + APPLY_CLOCKS) begin
          apply_error("new frequency word while one is outstanding");
        end
        new_at   = edge_count;
        new_word = cpll_freq_next;
      end
    end
    edge_count++;
  end

  // The NCO advances by the word in use: phase(t + 1) = phase(t) + freq(t).
  logic [RBX_NCO_W-1:0] last_phase;
  logic [RBX_NCO_W-1:0] last_freq;
  bit nco_checked = 1'b0;
  int nco_errors = 0;

  always @(posedge clk) begin
    if (rst_n && nco_checked && cpll_phase != last_phase + last_freq) begin
      nco_errors++;
      if (nco_errors <= 3) begin
        $error("cpll_phase stepped by %h with cpll_freq %h", cpll_phase - last_phase, last_freq);
      end
    end
    nco_checked <= rst_n;
    last_phase  <= cpll_phase;
    last_freq   <= cpll_freq;
  end

  // reference loop on the same samples
  logic model_done;
  real  model_phase;

  cpll_loop_model u_model (
      .clk(clk),
      .sample_valid(agc_valid),
      .sample_i(real'(agc_i)),
      .sample_q(real'(agc_q)),
      .sample_done(model_done),
      .sample_phase(model_phase)
  );

  // test settings
  string test_name = "cpll_pll";
  string mode = "noise";
  real   bandwidth = 300.0;
  real   loop_snr_db = 20.0;
  bit    full_length = 1'b0;
  int    track_case;
  real   measure_s;
  int    noise_seed = 7;
  real   settle_s;
  longint watchdog_clocks;

  // sample path state
  real   ddc_taps[DDC_TAPS];
  real   hist_i[DDC_TAPS];
  real   hist_q[DDC_TAPS];
  real   hist_phase[DDC_TAPS];
  real   input_scale = 1.0;
  real   amp_lsb = 1.0;
  real   sample_ref_phase = 0.0;
  int    strobe_count = 0;
  longint clock_count = 0;
  longint sample_count = 0;
  int    saturated_inputs = 0;

  // phase-error statistics: index 0 the DUT, 1 the model
  bit    measuring = 1'b0;
  bit    watching = 1'b0;
  real   stat_n[2];
  real   stat_x[2];
  real   stat_xx[2];
  real   stat_t[2];
  real   stat_tt[2];
  real   stat_tx[2];
  real   last_raw[2];
  real   unwrapped[2];
  real   watch_min[2];
  real   watch_max[2];
  bit    have_last[2];
  int    sat_events = 0;
  int    loss_events = 0;

  // register file stand-in
  logic [32*NCFG-1:0] next_shadow = '0;
  int unsigned commit_seq = 0;
  int unsigned commit_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending <= 1'b0;
      commit_seen <= commit_seq;
    end else if (commit_seq != commit_seen) begin
      cfg_shadow  <= next_shadow;
      cfg_pending <= 1'b1;
      commit_seen <= commit_seq;
    end else if (cfg_pending && cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  task automatic commit(input logic [32*NCFG-1:0] words, input int limit);
    int waited;
    next_shadow = words;
    commit_seq++;
    repeat (2) @(posedge clk);
    waited = 0;
    while (cfg_pending && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cfg_pending) fail($sformatf("commit not acknowledged within %0d clocks", limit));
  endtask

  // acquisition stand-in: the bin nearest the true offset (488.28 Hz bins, 2^23 words each)
  always @(posedge clk) begin
    acq_done  <= 1'b0;
    acq_found <= 1'b0;
    if (rst_n && acq_start) begin
      acq_done  <= 1'b1;
      acq_found <= 1'b1;
      acq_freq  <= RBX_NCO_W'(longint'($floor(u_gen.anchor_freq / 488.28125 + 0.5)) <<< 23);
    end
  end

  // words

  function automatic logic [39:0] freq_word(input real offset_hz);
    return 40'(longint'($floor(offset_hz / CLOCK_HZ * NCO_SCALE + 0.5)));
  endfunction

  function automatic int amp_shift_for(input int d);
    // amplitude filter time constant near 4 ms
    int a;
    a = 15 - d;
    if (a < 0) a = 0;
    return a;
  endfunction

  function automatic logic [32*NCFG-1:0] loop_words(input int wide, input int track,
                                                    input real preset_hz);
    logic [31:0] words[NCFG];
    logic [39:0] preset;
    logic [32*NCFG-1:0] packed_words;
    for (int k = 0; k < NCFG; k++) words[k] = '0;
    preset = freq_word(preset_hz);
    words[RBX_CPLL_W_CTRL][RBX_CPLL_CTRL_EN] = 1'b1;
    words[RBX_CPLL_W_CTRL][RBX_CPLL_CTRL_PRESET_EN] = 1'b1;
    words[RBX_CPLL_W_PRESET_LO] = preset[31:0];
    words[RBX_CPLL_W_PRESET_HI] = {24'd0, preset[39:32]};
    words[RBX_CPLL_W_LOOP][RBX_CPLL_LOOP_WIDE_D_LSB+:4] = 4'(CASE_D[wide]);
    words[RBX_CPLL_W_LOOP][RBX_CPLL_LOOP_TRACK_D_LSB+:4] = 4'(CASE_D[track]);
    words[RBX_CPLL_W_LOOP][RBX_CPLL_LOOP_AMP_SHIFT_LSB+:4] = 4'(amp_shift_for(CASE_D[track]));
    words[RBX_CPLL_W_WIDE_K1] = CASE_K1[wide];
    words[RBX_CPLL_W_WIDE_K2] = CASE_K2[wide];
    words[RBX_CPLL_W_WIDE_K3] = CASE_K3[wide];
    words[RBX_CPLL_W_TRACK_K1] = CASE_K1[track];
    words[RBX_CPLL_W_TRACK_K2] = CASE_K2[track];
    words[RBX_CPLL_W_TRACK_K3] = CASE_K3[track];
    words[RBX_CPLL_W_AMP_FLOOR] = 32'(longint'(amp_lsb * 256.0 * AMP_FLOOR_FRACTION));
    words[RBX_CPLL_W_LOCK][RBX_CPLL_LOCK_WIN_LSB+:5] = 5'(LOCK_WINDOW);
    words[RBX_CPLL_W_LOCK][RBX_CPLL_LOCK_FRAC_LSB+:16] = 16'(LOCK_FRACTION);
    words[RBX_CPLL_W_LOCK_COUNT][RBX_CPLL_LOCK_CNT_LSB+:8] = 8'(LOCK_COUNT);
    words[RBX_CPLL_W_LOCK_COUNT][RBX_CPLL_LOSS_CNT_LSB+:8] = 8'(LOSS_COUNT);
    for (int k = 0; k < NCFG; k++) packed_words[32*k+:32] = words[k];
    return packed_words;
  endfunction

  function automatic real word_gain(input logic [31:0] word);
    return real'(word[15:0]) * $pow(2.0, 16.0 - real'(word[21:16]));
  endfunction

  // sample path

  function automatic real round_half_even(input real x);
    real r;
    r = $floor(x + 0.5);
    if (r - x == 0.5 && (longint'(r) % 2) != 0) r = r - 1.0;
    return r;
  endfunction

  function automatic logic signed [RBX_IQ_W-1:0] quantize(input real x);
    real r;
    r = round_half_even(x);
    if (r > 32767.0) begin
      saturated_inputs++;
      r = 32767.0;
    end
    if (r < -32768.0) begin
      saturated_inputs++;
      r = -32768.0;
    end
    return RBX_IQ_W'(longint'(r));
  endfunction

  initial begin
    real sum;
    real half;
    real x;
    real window;
    half = (DDC_TAPS - 1) / 2.0;
    sum  = 0.0;
    for (int n = 0; n < DDC_TAPS; n++) begin
      x = (n - half) / SAMPLE_HZ;
      window = 0.42 - 0.5 * $cos(TWO_PI * n / (DDC_TAPS - 1)) +
          0.08 * $cos(2.0 * TWO_PI * n / (DDC_TAPS - 1));
      if (n == DDC_TAPS / 2) ddc_taps[n] = 2.0 * DDC_CUTOFF / SAMPLE_HZ;
      else ddc_taps[n] = $sin(TWO_PI * DDC_CUTOFF * x) / (3.141592653589793 * x) / SAMPLE_HZ;
      ddc_taps[n] = ddc_taps[n] * window;
      sum += ddc_taps[n];
    end
    for (int n = 0; n < DDC_TAPS; n++) begin
      ddc_taps[n] = ddc_taps[n] / sum;
      hist_i[n] = 0.0;
      hist_q[n] = 0.0;
      hist_phase[n] = 0.0;
    end
  end

  // The generator updates on clocks 0 mod 8; its outputs are read three clocks later and the
  // filtered sample goes to the cpll with agc_valid on the next clock.
  always @(posedge clk) begin
    real acc_i;
    real acc_q;
    agc_valid <= 1'b0;
    if (strobe_count == 3) begin
      for (int n = DDC_TAPS - 1; n > 0; n--) begin
        hist_i[n] = hist_i[n-1];
        hist_q[n] = hist_q[n-1];
        hist_phase[n] = hist_phase[n-1];
      end
      hist_i[0] = bb_i;
      hist_q[0] = bb_q;
      hist_phase[0] = carrier_phase;
      acc_i = 0.0;
      acc_q = 0.0;
      for (int n = 0; n < DDC_TAPS; n++) begin
        acc_i += ddc_taps[n] * hist_i[n];
        acc_q += ddc_taps[n] * hist_q[n];
      end
      agc_valid <= 1'b1;
      agc_i <= quantize(acc_i * input_scale);
      agc_q <= quantize(acc_q * input_scale);
      sample_ref_phase <= hist_phase[DDC_DELAY];
      sample_count++;
    end
    strobe_count = (strobe_count + 1) % RBX_STROBE_DIV;
    clock_count++;
    if (clock_count > watchdog_clocks) fail($sformatf("watchdog after %0d clocks", clock_count));
  end

  // phase error

  // wipe-off output in the measurement window
  real wo_sum_i = 0.0;
  real wo_sum_q = 0.0;
  real wo_count = 0.0;

  always @(posedge clk) begin
    if (measuring && wo_valid) begin
      wo_sum_i += real'(wo_i);
      wo_sum_q += real'(wo_q);
      wo_count += 1.0;
    end
  end

  task automatic collect(input int k, input real nco_cycles, input real ref_cycles);
    real raw;
    real step;
    real t;
    raw = nco_cycles - ref_cycles;
    raw = raw - $floor(raw + 0.5);
    if (!have_last[k]) begin
      unwrapped[k] = raw;
      have_last[k] = 1'b1;
    end else begin
      step = raw - last_raw[k];
      step = step - $floor(step + 0.5);
      unwrapped[k] += step;
    end
    last_raw[k] = raw;
    if (watching) begin
      if (unwrapped[k] < watch_min[k]) watch_min[k] = unwrapped[k];
      if (unwrapped[k] > watch_max[k]) watch_max[k] = unwrapped[k];
    end
    if (measuring) begin
      t = stat_n[k];
      stat_n[k] += 1.0;
      stat_x[k] += unwrapped[k];
      stat_xx[k] += unwrapped[k] * unwrapped[k];
      stat_t[k] += t;
      stat_tt[k] += t * t;
      stat_tx[k] += t * unwrapped[k];
    end
  endtask

  always @(posedge clk) begin
    if (agc_valid) collect(0, real'(cpll_phase) / NCO_SCALE, sample_ref_phase);
    if (model_done) collect(1, model_phase, sample_ref_phase);
    if (rst_n && evt_sat) sat_events++;
    if (rst_n && evt_loss) loss_events++;
  end

  function automatic real rms_detrended_rad(input int k);
    real n;
    real sxx;
    real stt;
    real stx;
    n   = stat_n[k];
    sxx = stat_xx[k] - stat_x[k] * stat_x[k] / n;
    stt = stat_tt[k] - stat_t[k] * stat_t[k] / n;
    stx = stat_tx[k] - stat_t[k] * stat_x[k] / n;
    return TWO_PI * $sqrt((sxx - stx * stx / stt) / n);
  endfunction

  task automatic reset_stats();
    for (int k = 0; k < 2; k++) begin
      stat_n[k] = 0.0;
      stat_x[k] = 0.0;
      stat_xx[k] = 0.0;
      stat_t[k] = 0.0;
      stat_tt[k] = 0.0;
      stat_tx[k] = 0.0;
      watch_min[k] = unwrapped[k];
      watch_max[k] = unwrapped[k];
    end
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic wait_seconds(input real seconds);
    repeat (int'(seconds * CLOCK_HZ)) @(posedge clk);
  endtask

  task automatic wait_track(input real limit_s);
    longint limit;
    limit = longint'(limit_s * CLOCK_HZ);
    while (!(cpll_lock && stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_TRACK_SET]) && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (limit == 0) begin
      fail($sformatf(
           "no lock on the tracking set within %0.1f ms (state word %h)",
           limit_s * 1.0e3,
           stat_data[32*RBX_CPLL_S_STATE+:32]
           ));
    end
  endtask

  // setup

  task automatic start_uplink(input real cn0_dbhz);
    real cn0;
    real noise_var;
    real total;
    cn0 = $pow(10.0, cn0_dbhz / 10.0);
    // per-rail noise after the DDC stand-in: (amp^2 fs / (2 C/N0)) sum(h^2) at fs = 64 MHz
    noise_var = 0.0;
    for (int n = 0; n < DDC_TAPS; n++) noise_var += ddc_taps[n] * ddc_taps[n];
    noise_var = noise_var * CARRIER_AMP * CARRIER_AMP * CLOCK_HZ / (2.0 * cn0 * 8.0);
    if (cn0_dbhz >= NO_NOISE_DBHZ) noise_var = 0.0;
    total = CARRIER_AMP * CARRIER_AMP / 2.0 + noise_var;
    input_scale = INPUT_RMS_LSB / $sqrt(total);
    amp_lsb = CARRIER_AMP * input_scale;
    u_gen.set_seed(noise_seed);
    u_gen.set_stride(RBX_STROBE_DIV);
    u_gen.set_carrier(CARRIER_AMP, START_OFFSET_HZ, DOPPLER_RATE);
    u_gen.set_cn0((cn0_dbhz >= NO_NOISE_DBHZ) ? 999.0 : cn0_dbhz + FOLD_DB);
    u_gen.set_enable(1'b1);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
  endtask

  function automatic int case_index(input real bl, input int d);
    for (int k = 0; k < CASE_N; k++) begin
      if (CASE_BL[k] == bl && (d < 0 || CASE_D[k] == d)) return k;
    end
    return -1;
  endfunction

  // The reference loop runs the DUT's settings, with the same amplitude floor and filter.
  task automatic model_start(input int wide, input int track);
    u_model.start(real'(longint'(freq_word(START_OFFSET_HZ + PRESET_ERROR_HZ))),
                  amp_lsb * AMP_FLOOR_FRACTION, amp_shift_for(CASE_D[track]), CASE_D[wide],
                  word_gain(CASE_K1[wide]), word_gain(CASE_K2[wide]), word_gain(CASE_K3[wide]));
  endtask

  task automatic model_case(input int k);
    u_model.change(amp_shift_for(CASE_D[k]), CASE_D[k], word_gain(CASE_K1[k]), word_gain(CASE_K2[k]
                   ), word_gain(CASE_K3[k]));
  endtask

  // In lock the wipe-off output is the carrier at unity gain: mean I is the amplitude times the mean
  // of cos(phase error), mean Q is near zero. The noise allowance is four standard errors.
  task automatic check_wipe_off(input real sigma_rad);
    real expected;
    real mean_i;
    real mean_q;
    real allowance;
    expected = amp_lsb * $exp(-sigma_rad * sigma_rad / 2.0);
    mean_i = wo_sum_i / wo_count;
    mean_q = wo_sum_q / wo_count;
    allowance = 4.0 * INPUT_RMS_LSB / $sqrt(wo_count) + 0.02 * amp_lsb;
    $display("CPLL_WIPE samples=%0.0f mean_i=%0.2f expected_i=%0.2f mean_q=%0.2f allowance=%0.2f",
             wo_count, mean_i, expected, mean_q, allowance);
    if (wo_count < 0.99 * stat_n[0] || wo_count > 1.01 * stat_n[0]) begin
      fail($sformatf("%0.0f wipe-off samples for %0.0f inputs", wo_count, stat_n[0]));
    end
    if (mean_i > expected + allowance || mean_i < expected - allowance) begin
      fail($sformatf("wipe-off mean I %0.2f LSB, expected %0.2f", mean_i, expected));
    end
    if (mean_q > allowance || mean_q < -allowance) begin
      fail($sformatf("wipe-off mean Q %0.2f LSB, expected 0", mean_q));
    end
  endtask

  // noise cases

  task automatic run_noise();
    real cn0_dbhz;
    real sigma_dut;
    real sigma_model;
    real sigma_theory;
    real spread;
    real ratio;
    real paired;
    real limit;
    int  wide;

    wide = case_index(1000.0, 3);
    cn0_dbhz = loop_snr_db + 10.0 * $log10(bandwidth);
    reset_dut();
    start_uplink(cn0_dbhz);
    commit(loop_words(wide, track_case, START_OFFSET_HZ + PRESET_ERROR_HZ), 64);
    model_start(wide, track_case);
    wait_track(0.05);
    model_case(track_case);
    $display("locked on the tracking set at %0.2f ms", clock_count / CLOCK_HZ * 1.0e3);
    wait_seconds(settle_s);

    sat_events  = 0;
    loss_events = 0;
    reset_stats();
    measuring = 1'b1;
    watching  = 1'b1;
    wait_seconds(measure_s);
    measuring = 1'b0;
    watching = 1'b0;

    sigma_dut = rms_detrended_rad(0);
    sigma_model = rms_detrended_rad(1);
    sigma_theory = $sqrt(CASE_BL_DISCRETE[track_case] / bandwidth / $pow(10.0, loop_snr_db / 10.0));
    spread = CASE_SPREAD_1S[track_case] / $sqrt(measure_s);
    ratio = sigma_dut / sigma_theory;
    paired = sigma_dut / sigma_model;
    limit = 0.10 + 3.0 * spread;
    $display(
        "CPLL_RESULT bl=%0.0f snr=%0.0f length_ms=%0.1f samples=%0.0f sigma_rad=%0.5f theory_rad=%0.5f ratio=%0.4f spread=%0.4f model_rad=%0.5f dut_over_model=%0.4f slip_span=%0.3f",
        bandwidth, loop_snr_db, measure_s * 1.0e3, stat_n[0], sigma_dut, sigma_theory, ratio,
        spread, sigma_model, paired, watch_max[0] - watch_min[0]);

    check_wipe_off(sigma_dut);
    if (nco_errors != 0) fail($sformatf("%0d NCO phase steps differ from cpll_freq", nco_errors));
    if (apply_errors != 0) fail($sformatf("%0d apply handshake errors", apply_errors));
    if (saturated_inputs != 0) fail($sformatf("%0d input samples clipped", saturated_inputs));
    if (!cpll_lock || loss_events != 0) fail("lock lost during the measurement");
    if (sat_events != 0) fail($sformatf("%0d saturation events in lock", sat_events));
    // A slip moves the unwrapped error by a whole cycle; at 10 dB the noise alone spans about 0.5.
    if (watch_max[0] - watch_min[0] > 1.0) begin
      fail($sformatf(
           "cycle slip: unwrapped phase error spans %0.3f cycles", watch_max[0] - watch_min[0]));
    end
    if (ratio < 1.0 - limit || ratio > 1.0 + limit) begin
      fail($sformatf(
           "phase error %0.5f rad is %0.1f%% off theory %0.5f rad (limit %0.1f%%)",
           sigma_dut,
           (ratio - 1.0) * 100.0,
           sigma_theory,
           limit * 100.0
           ));
    end
    if (paired < 0.95 || paired > 1.05) begin
      fail($sformatf(
           "phase error %0.5f rad is %0.1f%% off the reference loop %0.5f rad on the same samples",
           sigma_dut,
           (paired - 1.0) * 100.0,
           sigma_model
           ));
    end
  endtask

  // Bandwidth and dump-length commit at the ramp: 300 Hz (d = 6) to 3 kHz (d = 3) and back. The loop
  // SNR is given for the 3 kHz loop. Its rate estimate is handed to the 300 Hz loop, so a noisy one
  // (near 10 dB) slips the narrow loop in the float reference as well.
  task automatic run_commit();
    real cn0_dbhz;
    int wide;
    int narrow;
    int broad;
    logic [32*NCFG-1:0] words;
    real span;
    real mean;

    wide = case_index(1000.0, 3);
    narrow = case_index(300.0, 6);
    broad = case_index(3000.0, 3);
    cn0_dbhz = loop_snr_db + 10.0 * $log10(3000.0);
    reset_dut();
    start_uplink(cn0_dbhz);
    commit(loop_words(wide, narrow, START_OFFSET_HZ + PRESET_ERROR_HZ), 64);
    model_start(wide, narrow);
    wait_track(0.05);
    model_case(narrow);
    wait_seconds(settle_s);

    sat_events  = 0;
    loss_events = 0;
    reset_stats();
    watching = 1'b1;
    wait_seconds(0.005);
    mean = 0.5 * (watch_max[0] + watch_min[0]);
    $display("steady error span %0.4f cycles before the commits", watch_max[0] - watch_min[0]);

    words = loop_words(wide, broad, START_OFFSET_HZ + PRESET_ERROR_HZ);
    commit(words, 1 << 16);
    model_case(broad);
    wait_seconds(0.02);
    if (stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_D_LSB+:4] != 4'(CASE_D[broad])) begin
      fail($sformatf(
           "dump length in use %0d after the commit, expected %0d",
           stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_D_LSB+:4],
           CASE_D[broad]
           ));
    end

    words = loop_words(wide, narrow, START_OFFSET_HZ + PRESET_ERROR_HZ);
    commit(words, 1 << 16);
    model_case(narrow);
    wait_seconds(0.03);
    if (stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_D_LSB+:4] != 4'(CASE_D[narrow])) begin
      fail($sformatf(
           "dump length in use %0d after the second commit, expected %0d",
           stat_data[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_D_LSB+:4],
           CASE_D[narrow]
           ));
    end
    watching = 1'b0;

    span = watch_max[0] - watch_min[0];
    $display(
        "CPLL_COMMIT snr=%0.0f error_span_cycles=%0.4f peak_from_mean_rad=%0.4f model_span_cycles=%0.4f",
        loop_snr_db, span,
        TWO_PI * ((watch_max[0] - mean > mean - watch_min[0]) ? watch_max[0] - mean : mean - watch_min[0]),
        watch_max[1] - watch_min[1]);
    if (nco_errors != 0) fail($sformatf("%0d NCO phase steps differ from cpll_freq", nco_errors));
    if (apply_errors != 0) fail($sformatf("%0d apply handshake errors", apply_errors));
    if (!cpll_lock || loss_events != 0) fail("lock lost across the commits");
    if (sat_events != 0) fail($sformatf("%0d saturation events in lock", sat_events));
    if (span > 0.5) fail($sformatf("cycle slip: unwrapped phase error spans %0.3f cycles", span));
  endtask

  // status trace every trace_us microseconds (+TRACE_US=n)
  int trace_us = 0;

  function automatic logic [31:0] status_word(input int k);
    return stat_data[32*k+:32];
  endfunction

  // Doppler and Doppler-rate readout against the generator, without noise, after the loop settles.
  localparam real READOUT_FREQ_TOLERANCE = 0.5;
  localparam real READOUT_RATE_TOLERANCE = 0.005;

  task automatic run_readout();
    int wide;
    real offset_hz;
    real freq_hz;
    real rate_hz_s;
    real dump_s;
    logic [39:0] freq_status;
    logic [47:0] rate_status;

    wide = case_index(1000.0, 3);
    reset_dut();
    start_uplink(NO_NOISE_DBHZ);
    commit(loop_words(wide, track_case, START_OFFSET_HZ + PRESET_ERROR_HZ), 64);
    wait_track(0.05);
    wait_seconds(settle_s);

    @(posedge clk);
    freq_status = {status_word(RBX_CPLL_S_FREQ_HI) [7:0], status_word(RBX_CPLL_S_FREQ_LO)};
    rate_status = {status_word(RBX_CPLL_S_RATE_HI) [15:0], status_word(RBX_CPLL_S_RATE_LO)};
    offset_hz = u_gen.anchor_freq + u_gen.anchor_rate * (clock_count / CLOCK_HZ);
    dump_s = real'(1 << CASE_D[track_case]) / SAMPLE_HZ;
    freq_hz = real'($signed(freq_status)) * CLOCK_HZ / NCO_SCALE;
    rate_hz_s = real'($signed(rate_status)) / 65536.0 / dump_s * CLOCK_HZ / NCO_SCALE;
    $display("CPLL_READOUT bl=%0.0f doppler_hz=%0.3f true_hz=%0.3f rate_hz_s=%0.1f true_hz_s=%0.1f",
             bandwidth, freq_hz, offset_hz, rate_hz_s, DOPPLER_RATE);
    if (nco_errors != 0) fail($sformatf("%0d NCO phase steps differ from cpll_freq", nco_errors));
    if (apply_errors != 0) fail($sformatf("%0d apply handshake errors", apply_errors));
    if (freq_hz - offset_hz > READOUT_FREQ_TOLERANCE || offset_hz - freq_hz > READOUT_FREQ_TOLERANCE) begin
      fail($sformatf("Doppler readout %0.3f Hz, generator %0.3f Hz", freq_hz, offset_hz));
    end
    if (rate_hz_s > DOPPLER_RATE * (1.0 + READOUT_RATE_TOLERANCE) ||
        rate_hz_s < DOPPLER_RATE * (1.0 - READOUT_RATE_TOLERANCE)) begin
      fail($sformatf(
           "Doppler-rate readout %0.1f Hz/s, generator %0.1f Hz/s", rate_hz_s, DOPPLER_RATE));
    end
  endtask

  // Cross-check run: every generator feature at stride 1, dumped for the offline model.
  localparam int DUMP_CLOCKS = 32768;
  localparam int DUMP_GEN_CLOCKS = 4096;
  localparam real DUMP_SCALE = 2048.0;
  localparam real DUMP_AMP = 0.25;
  localparam real DUMP_OFFSET_HZ = 12345.678;
  localparam real DUMP_CN0 = 60.0;
  string dump_path = "";
  int    dump_file = 0;
  bit    dumping = 1'b0;

  task automatic run_dump();
    int len[6];
    int weight[6];
    logic [63:0] bits[6];
    real sum_i;
    real sum_ii;
    real expected;
    real measured;
    int track;
    int wide;

    len = '{2, 7, 11, 15, 19, 23};
    weight = '{2, 1, -1, -1, -1, 1};
    bits = '{64'h1, 64'h4B, 64'h4E5, 64'h79A1, 64'h5C1F3, 64'h3A4F71};
    track = case_index(3000.0, 3);
    wide = track;
    if (dump_path != "") begin
      dump_file = $fopen(dump_path, "w");
      if (dump_file == 0) fail($sformatf("cannot write %s", dump_path));
      $fdisplay(dump_file,
                "# seed %0d amp %0.17e offset %0.17e rate %0.17e cn0 %0.17e scale %0.17e",
                noise_seed, DUMP_AMP, DUMP_OFFSET_HZ, DOPPLER_RATE, DUMP_CN0, DUMP_SCALE);
    end

    // generator settings take effect on the first clock
    u_gen.set_seed(noise_seed);
    u_gen.set_carrier(DUMP_AMP, DUMP_OFFSET_HZ, DOPPLER_RATE);
    u_gen.set_cn0(DUMP_CN0);
    u_gen.set_tc(1.0, 16.0e3, 32.0e3, 0);
    u_gen.set_ranging(0.7, 2.0e6, 0);
    u_gen.load_code(6, len, weight, bits);
    u_gen.set_phase_noise(0.05, 1.0e3);
    u_gen.set_rf(7.2e9);
    u_gen.set_enable(1'b1);
    input_scale = DUMP_SCALE;
    amp_lsb = DUMP_AMP * DUMP_SCALE;
    u_model.start(real'(longint'(freq_word(DUMP_OFFSET_HZ))), amp_lsb * AMP_FLOOR_FRACTION,
                  amp_shift_for(CASE_D[track]), CASE_D[wide], word_gain(CASE_K1[wide]), word_gain(
                  CASE_K2[wide]), word_gain(CASE_K3[wide]));
    dumping = 1'b1;

    sum_i   = 0.0;
    sum_ii  = 0.0;
    repeat (DUMP_CLOCKS) begin
      @(posedge clk);
      sum_i += bb_i;
      sum_ii += bb_i * bb_i;
    end
    dumping = 1'b0;
    if (dump_file != 0) $fclose(dump_file);

    // generator noise level: rail variance amp^2 fs / (2 C/N0) plus the carrier's amp^2 / 2
    expected = DUMP_AMP * DUMP_AMP * CLOCK_HZ / (2.0 * $pow(10.0, DUMP_CN0 / 10.0)) +
        DUMP_AMP * DUMP_AMP / 2.0;
    measured = (sum_ii - sum_i * sum_i / DUMP_CLOCKS) / DUMP_CLOCKS;
    $display("CPLL_DUMP rail_variance=%0.5f expected=%0.5f clipped=%0d", measured, expected,
             saturated_inputs);
    if (measured < 0.95 * expected || measured > 1.05 * expected) begin
      fail($sformatf("generator rail variance %0.5f, expected %0.5f", measured, expected));
    end
    if (saturated_inputs != 0) fail($sformatf("%0d input samples clipped", saturated_inputs));
  endtask

  // Sampled on the falling edge, where every output of the rising edge has settled.
  int dump_samples = 0;

  always @(negedge clk) begin
    if (dumping && dump_file != 0) begin
      if (u_gen.clock_index <= longint'(DUMP_GEN_CLOCKS)) begin
        $fdisplay(dump_file, "G %0d %0.17e %0.17e %0.17e %0.17e %0.17e", u_gen.clock_index - 1,
                  if_sample, bb_i, bb_q, carrier_phase, code_phase);
      end
      if (model_done) begin
        $fdisplay(dump_file, "S %0d %0d %0d %0.17e", dump_samples, agc_i, agc_q, model_phase);
        dump_samples++;
      end
    end
  end

  initial begin
    longint next_trace;
    real offset_hz;
    next_trace = 0;
    @(posedge clk);
    if (trace_us > 0) begin
      forever begin
        @(posedge clk);
        if (clock_count >= next_trace) begin
          offset_hz = u_gen.anchor_freq + u_gen.anchor_rate * (clock_count / CLOCK_HZ);
          $display(
              "trace %0.3f ms state %h word %0d integ %0d (true %0d) rate %h_%h err %0d amp %0d recip %0d lock %b sat %0d",
              clock_count / CLOCK_HZ * 1.0e3, status_word(RBX_CPLL_S_STATE), $signed(cpll_freq),
              $signed({status_word(RBX_CPLL_S_FREQ_HI) [7:0], status_word(RBX_CPLL_S_FREQ_LO)}),
              $signed(freq_word(offset_hz)), status_word(RBX_CPLL_S_RATE_HI), status_word(
              RBX_CPLL_S_RATE_LO), $signed(status_word(RBX_CPLL_S_PHASE_ERR) [23:0]),
              $signed(status_word(RBX_CPLL_S_AMPLITUDE) [23:0]), status_word(RBX_CPLL_S_RECIP),
              cpll_lock, sat_events);
          next_trace = next_trace + longint'(trace_us) * 64;
        end
      end
    end
  end

  initial begin
    int value;
    string text;
    void'($value$plusargs("TRACE_US=%d", trace_us));
    void'($value$plusargs("NAME=%s", test_name));
    void'($value$plusargs("MODE=%s", mode));
    if ($value$plusargs("BL=%d", value)) bandwidth = real'(value);
    if ($value$plusargs("SNR=%d", value)) loop_snr_db = real'(value);
    if ($value$plusargs("LENGTH=%s", text)) full_length = (text == "full");
    void'($value$plusargs("SEED=%d", noise_seed));
    void'($value$plusargs("DUMP=%s", dump_path));

    track_case = case_index(bandwidth, -1);
    if (track_case < 0) begin
      $display("TEST FAILED: %s: no case for B_L %0.0f Hz", test_name, bandwidth);
      $fatal(1, "bad case");
    end
    // The slowest closed-loop pole pair decays with a time constant of 6.6 / w0 (17.5 ms at 300 Hz).
    settle_s  = (bandwidth < 1000.0) ? 0.08 : 0.015;
    measure_s = full_length ? CASE_FULL_S[track_case] : CASE_SHORT_S[track_case];
    if (mode == "commit") begin
      settle_s  = 0.1;
      measure_s = 0.055;
    end
    if (mode == "readout") begin
      settle_s  = (bandwidth < 1000.0) ? 0.2 : 0.05;
      measure_s = 0.0;
    end
    if (mode == "dump") begin
      settle_s  = 0.0;
      measure_s = 0.0;
    end
    watchdog_clocks = longint'((0.05 + settle_s + measure_s + 0.01) * CLOCK_HZ);
    $display("%s: B_L %0.0f Hz, d %0d, loop SNR %0.0f dB, %0.1f ms measured, watchdog %0d clocks",
             test_name, bandwidth, CASE_D[track_case], loop_snr_db, measure_s * 1.0e3,
             watchdog_clocks);

    if (mode == "commit") run_commit();
    else if (mode == "dump") run_dump();
    else if (mode == "readout") run_readout();
    else run_noise();

    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
