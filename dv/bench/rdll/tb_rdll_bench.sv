// Ranging DLL code-jitter bench: rbx_rdll with rbx_rgen at 8 Msps against linear DLL theory

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off SYNCASYNCNET
// Bench models update in order within a clock from declared start values, several DUT outputs and
// include constants are left unobserved, and the bench reset drives the DUT's asynchronous reset.

module tb_rdll_bench;

  `include "rbx_defs.vh"
  `include "rbx_rdll_regs.vh"
  `include "rbx_rgen_regs.vh"

  localparam int NCFG = RBX_RDLL_NCFG;
  localparam int NSTAT = RBX_RDLL_NSTAT;
  localparam real TWO_PI = 6.283185307179586;
  localparam real CLOCK_HZ = 64.0e6;
  localparam real SAMPLE_HZ = 8.0e6;
  localparam real NCO_SCALE = 1099511627776.0;
  localparam real WORD_PER_CHIP_S = NCO_SCALE / CLOCK_HZ;

  // uplink: ranging chips of amplitude CHIP_AMP on Q, carrier residual on I
  localparam real CHIP_AMP = 1000.0;
  localparam real CARRIER_AMP = 4000.0;
  localparam real Q_LIMIT = 32767.0;

  // loop settings
  localparam real DAMPING = 1.0;

  // measurement
  localparam int SAMPLE_STRIDE = 64;
  localparam int BATCHES = 10;
  localparam real WARMUP_S = 3.0e-3;
  localparam real SHORT_NEFF = 600.0;
  localparam real FULL_NEFF = 10000.0;
  localparam real TOLERANCE = 0.15;

  // model grid over one range-clock period (two chips)
  localparam int GRID = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // settings from plusargs
  string name = "rdll_jitter";
  real chip_rate = 1.99e6;
  real cn0_dbhz = 50.0;
  real natural_rad_s = 3000.0;
  int quarter = 1;
  int dump_log2 = 3;
  int amp_shift;
  int seed = 1;
  string length = "short";
  real measure_s;

  // DLL configuration
  logic [32*NCFG-1:0] dll_cfg = '0;
  logic dll_reload = 1'b0;
  logic dll_ack;
  logic [32*NSTAT-1:0] dll_stat;

  logic [31:0] rgen_cfg = '0;
  logic rgen_ack;
  logic [32*RBX_RGEN_NSTAT-1:0] rgen_stat;

  // sample stream
  logic wo_valid = 1'b0;
  logic signed [15:0] wo_i = '0;
  logic signed [15:0] wo_q = '0;

  logic [39:0] rdll_code_phase;
  logic [39:0] rdll_code_freq;
  logic rdll_chip_end;
  logic rdll_chip;
  logic rdll_chip_next;
  logic [35:0] rdll_comp_phase;
  logic [47:0] rdll_chip_count;
  logic rdll_fold_valid;
  logic [23:0] rdll_fold_q;
  logic [35:0] rdll_fold_phase;
  logic [41:0] rdll_comp_len;
  logic [383:0] rdll_comp_seq;
  logic [2:0] rdll_rclk_sel;
  logic rdll_code_lock;
  logic [1:0] rdll_state;
  logic rdll_evt_lock;
  logic rdll_evt_loss;
  logic rdll_evt_sat;

  logic [11:0] rng_data;
  logic rng_enable;
  logic [47:0] rgen_chip_count;

  rbx_rdll u_rdll (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_shadow     (dll_cfg),
      .cfg_committed  (dll_cfg),
      .cfg_reload     (dll_reload),
      .cfg_pending    (1'b0),
      .cfg_ack        (dll_ack),
      .stat_data      (dll_stat),
      .wo_valid       (wo_valid),
      .wo_i           (wo_i),
      .wo_q           (wo_q),
      .cpll_freq      (40'd0),
      .cpll_lock      (1'b1),
      .racq_load      (1'b0),
      .racq_phase     (36'd0),
      .racq_done      (1'b0),
      .racq_ok        (1'b0),
      .rdll_code_phase(rdll_code_phase),
      .rdll_code_freq (rdll_code_freq),
      .rdll_chip_end  (rdll_chip_end),
      .rdll_chip      (rdll_chip),
      .rdll_chip_next (rdll_chip_next),
      .rdll_comp_phase(rdll_comp_phase),
      .rdll_chip_count(rdll_chip_count),
      .rdll_fold_valid(rdll_fold_valid),
      .rdll_fold_q    (rdll_fold_q),
      .rdll_fold_phase(rdll_fold_phase),
      .rdll_comp_len  (rdll_comp_len),
      .rdll_comp_seq  (rdll_comp_seq),
      .rdll_rclk_sel  (rdll_rclk_sel),
      .rdll_code_lock (rdll_code_lock),
      .rdll_state     (rdll_state),
      .evt_lock       (rdll_evt_lock),
      .evt_loss       (rdll_evt_loss),
      .evt_sat        (rdll_evt_sat)
  );

  rbx_rgen u_rgen (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_shadow     (rgen_cfg),
      .cfg_committed  (rgen_cfg),
      .cfg_reload     (dll_reload),
      .cfg_pending    (1'b0),
      .cfg_ack        (rgen_ack),
      .stat_data      (rgen_stat),
      .rdll_code_phase(rdll_code_phase),
      .rdll_code_freq (rdll_code_freq),
      .rdll_chip      (rdll_chip),
      .rdll_chip_next (rdll_chip_next),
      .rdll_chip_end  (rdll_chip_end),
      .rdll_code_lock (rdll_code_lock),
      .rng_data       (rng_data),
      .rng_enable     (rng_enable),
      .rgen_chip_count(rgen_chip_count)
  );

  // random numbers
  longint unsigned rng_state = 64'h9e3779b97f4a7c15;

  function automatic real uniform();
    longint unsigned z;
    rng_state = rng_state + 64'h9e3779b97f4a7c15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    z = z ^ (z >> 31);
    return ($itor(z >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  // band-limited range clock
  // Chips use the replica's own raised-cosine step, one chip wide, so the shapes match.
  function automatic real step_shape(input real x);
    if (x >= 0.5) return 1.0;
    if (x <= -0.5) return -1.0;
    return 2.0 * (x + $sin(TWO_PI * x) / TWO_PI);
  endfunction

  function automatic real step_slope(input real x);
    if (x >= 0.5 || x <= -0.5) return 0.0;
    return 2.0 * (1.0 + $cos(TWO_PI * x));
  endfunction

  function automatic real clock_wave(input real phase);
    real edge_at;
    real after;
    edge_at = $floor(phase + 0.5);
    after   = ($rtoi(edge_at - 2.0 * $floor(edge_at / 2.0)) == 0) ? 1.0 : -1.0;
    return after * step_shape(phase - edge_at);
  endfunction

  function automatic real clock_slope(input real phase);
    real edge_at;
    real after;
    edge_at = $floor(phase + 0.5);
    after   = ($rtoi(edge_at - 2.0 * $floor(edge_at / 2.0)) == 0) ? 1.0 : -1.0;
    return after * step_slope(phase - edge_at);
  endfunction

  // linear theory
  real spacing;
  real mean_power;
  real mean_slope;
  real mean_diff_power;
  real disc_gain;
  real k1_word;
  real k2_word;
  int  k1_mant;
  int  k1_shift;
  int  k2_mant;
  int  k2_shift;
  real dump_s;
  real bl_hz;
  real bl_cont_hz;
  real cn0;
  real sigma_theory;
  real sigma_wideband;

  task automatic coefficient(input real value, output int mant, output int shift);
    shift = 0;
    while (shift < 40 && value * (2.0 ** (shift + 1)) < 65535.0) shift++;
    mant = $rtoi(value * (2.0 ** shift) + 0.5);
  endtask

  task automatic build_theory();
    real u;
    real d_now;
    real p1;
    real p2;
    real freq;
    real integ;
    real err;
    real sum_h2;
    real g1;
    real g2;
    real a;
    real b;
    spacing = (quarter != 0) ? 0.25 : 0.5;
    mean_power = 0.0;
    mean_slope = 0.0;
    mean_diff_power = 0.0;
    for (int k = 0; k < GRID; k++) begin
      u = 2.0 * (k + 0.5) / GRID;
      d_now = clock_wave(u + spacing / 2.0) - clock_wave(u - spacing / 2.0);
      mean_power += clock_wave(u) * clock_wave(u);
      mean_slope += clock_slope(u) * d_now;
      mean_diff_power += d_now * d_now;
    end
    mean_power /= GRID;
    mean_slope /= GRID;
    mean_diff_power /= GRID;
    disc_gain = mean_slope / mean_power;

    // coefficients from the numerics formulas with our discriminator gain
    dump_s = (2.0 ** dump_log2) / SAMPLE_HZ;
    k1_word = 2.0 * DAMPING * natural_rad_s * WORD_PER_CHIP_S / (disc_gain * 65536.0);
    k2_word = natural_rad_s * natural_rad_s * dump_s * WORD_PER_CHIP_S / (disc_gain * 65536.0);
    coefficient(k1_word, k1_mant, k1_shift);
    coefficient(k2_word, k2_mant, k2_shift);

    // noise bandwidth of the quantized discrete loop, one update of delay
    g1 = k1_mant * (2.0 ** (-k1_shift)) * disc_gain * 65536.0 / WORD_PER_CHIP_S;
    g2 = k2_mant * (2.0 ** (-k2_shift)) * disc_gain * 65536.0 / WORD_PER_CHIP_S;
    p1 = 0.0;
    integ = 0.0;
    sum_h2 = 0.0;
    for (int n = 0; n < 200000; n++) begin
      err = ((n == 0) ? 1.0 : 0.0) - p1;
      integ += g2 * err;
      freq = integ + g1 * err;
      p2   = p1 + freq * dump_s;
      p1   = p2;
      sum_h2 += p1 * p1;
    end
    bl_hz = sum_h2 / (2.0 * dump_s);
    a = g1;
    b = g2 / dump_s;
    bl_cont_hz = a / 4.0 + b / (4.0 * a);

    cn0 = 10.0 ** (cn0_dbhz / 10.0);
    sigma_theory = $sqrt(bl_hz * mean_diff_power / (cn0 * mean_slope * mean_slope));
    sigma_wideband = $sqrt(bl_hz * spacing / (4.0 * cn0));
  endtask

  // uplink sample generator
  real start_phase = 0.3;
  real noise_sigma;
  int  clip_count = 0;

  function automatic real true_phase(input longint unsigned clock);
    return start_phase + chip_rate * $itor(clock) / CLOCK_HZ;
  endfunction

  always @(posedge clk) begin
    real q_value;
    real i_value;
    if (rst_n && (cycle % 8 == 0)) begin
      q_value = CHIP_AMP * clock_wave(true_phase(cycle)) + noise_sigma * gauss();
      i_value = CARRIER_AMP + noise_sigma * gauss();
      if (q_value > Q_LIMIT || q_value < -Q_LIMIT) clip_count++;
      if (q_value > Q_LIMIT) q_value = Q_LIMIT;
      if (q_value < -Q_LIMIT) q_value = -Q_LIMIT;
      if (i_value > Q_LIMIT) i_value = Q_LIMIT;
      if (i_value < -Q_LIMIT) i_value = -Q_LIMIT;
      wo_q <= 16'($rtoi(q_value + ((q_value >= 0.0) ? 0.5 : -0.5)));
      wo_i <= 16'($rtoi(i_value + ((i_value >= 0.0) ? 0.5 : -0.5)));
      wo_valid <= 1'b1;
    end else begin
      wo_valid <= 1'b0;
    end
  end

  // configuration
  task automatic configure();
    longint unsigned freq_word;
    longint unsigned expected_p;
    logic [31:0] ctrl;
    freq_word = longint'(chip_rate * WORD_PER_CHIP_S);
    expected_p = longint'(4.0 * CHIP_AMP * mean_power);
    ctrl = '0;
    ctrl[RBX_RDLL_CTRL_EN] = 1'b1;
    ctrl[RBX_RDLL_CTRL_QUARTER] = quarter[0];
    ctrl[RBX_RDLL_CTRL_RCLK_LSB+:3] = 3'd0;
    ctrl[RBX_RDLL_CTRL_D_LSB+:4] = 4'(dump_log2);
    ctrl[RBX_RDLL_CTRL_AMP_SHIFT_LSB+:4] = 4'(amp_shift);
    ctrl[RBX_RDLL_CTRL_LOCK_CNT_LSB+:8] = 8'd255;
    ctrl[RBX_RDLL_CTRL_LOSS_CNT_LSB+:8] = 8'd255;
    dll_cfg = '0;
    dll_cfg[32*RBX_RDLL_W_CTRL+:32] = ctrl;
    dll_cfg[32*RBX_RDLL_W_FREQ_LO+:32] = freq_word[31:0];
    dll_cfg[32*RBX_RDLL_W_FREQ_HI+:32] = {24'd0, freq_word[39:32]};
    dll_cfg[32*RBX_RDLL_W_K1+:32] = {10'd0, 6'(k1_shift), 16'(k1_mant)};
    dll_cfg[32*RBX_RDLL_W_K2+:32] = {10'd0, 6'(k2_shift), 16'(k2_mant)};
    dll_cfg[32*RBX_RDLL_W_AMP_FLOOR+:32] = 32'(expected_p / 2);

    // The strong-prompt threshold sits at its limit to keep the DLL in clock tracking.
    dll_cfg[32*RBX_RDLL_W_LOCK_THR+:32] = 32'hF_FFFF;
    dll_cfg[32*RBX_RDLL_W_COMP0+:32] = {16'd0, 8'd1, 8'd2};
    dll_cfg[32*RBX_RDLL_W_SEQ0+:32] = 32'h1;
    rgen_cfg = 32'h1;
  endtask

  // jitter measurement
  real samples[$];
  real reference;
  bit have_reference = 1'b0;

  function automatic real dll_phase();
    return $itor(rdll_chip_count) + $itor(rdll_code_phase) / NCO_SCALE;
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", name, reason);
    $fatal(1, "%s", reason);
  endtask

  longint unsigned watchdog_clocks;

  initial begin
    longint unsigned warmup_clocks;
    longint unsigned measure_clocks;
    real diff;
    real mean;
    real variance;
    real sigma;
    real batch_var[BATCHES];
    real batch_mean_var;
    real batch_se;
    int per_batch;
    real ratio;
    int sat_count;
    real worst;

    void'($value$plusargs("NAME=%s", name));
    void'($value$plusargs("RATE=%f", chip_rate));
    void'($value$plusargs("CN0=%f", cn0_dbhz));
    void'($value$plusargs("WN=%f", natural_rad_s));
    void'($value$plusargs("QUARTER=%d", quarter));
    void'($value$plusargs("D=%d", dump_log2));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("LENGTH=%s", length));
    rng_state = 64'h9e3779b97f4a7c15 ^ longint'(seed);
    // about a millisecond of amplitude averaging
    amp_shift = (dump_log2 < 11) ? 13 - dump_log2 : 2;
    build_theory();

    // about 2 B_L T independent jitter values in a run of T seconds
    measure_s   = ((length == "full") ? FULL_NEFF : SHORT_NEFF) / (2.0 * bl_hz);
    noise_sigma = CHIP_AMP * $sqrt(SAMPLE_HZ / (2.0 * cn0));
    configure();

    warmup_clocks = longint'((WARMUP_S + 20.0 / bl_hz + 5.0 * (2.0 ** amp_shift) * dump_s) *
                             CLOCK_HZ);
    measure_clocks = longint'(measure_s * CLOCK_HZ);
    watchdog_clocks = warmup_clocks + measure_clocks + 100000;
    $display("RDLL_SETUP %s rate %.4g chip/s spacing %.3f C/N0 %.1f dBHz wn %.0f rad/s", name,
             chip_rate, spacing, cn0_dbhz, natural_rad_s);
    $display("RDLL_SETUP K_d %.4f K1 %0d>>%0d K2 %0d>>%0d B_L %.1f Hz (continuous %.1f Hz)",
             disc_gain, k1_mant, k1_shift, k2_mant, k2_shift, bl_hz, bl_cont_hz);
    $display("RDLL_SETUP <D^2> %.5f <w'D> %.5f noise sigma %.1f LSB", mean_diff_power, mean_slope,
             noise_sigma);

    // reset and reload
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    dll_reload <= 1'b1;
    @(posedge clk);
    dll_reload <= 1'b0;

    sat_count = 0;
    for (longint unsigned k = 0; k < warmup_clocks; k++) @(posedge clk);
    if (rdll_state != RBX_RDLL_ST_CLOCK) fail("DLL left clock tracking");

    // code phase error every SAMPLE_STRIDE clocks
    for (longint unsigned n = 0; n < measure_clocks / longint'(SAMPLE_STRIDE); n++) begin
      repeat (SAMPLE_STRIDE) @(posedge clk);
      diff = dll_phase() - true_phase(cycle);
      if (!have_reference) begin
        reference = diff;
        have_reference = 1'b1;
      end
      diff = diff - $floor(diff - reference + 0.5);
      samples.push_back(diff);
      if (rdll_evt_sat) sat_count++;
    end

    mean = 0.0;
    foreach (samples[k]) mean += samples[k];
    mean /= samples.size();
    variance = 0.0;
    foreach (samples[k]) variance += (samples[k] - mean) ** 2;
    variance /= samples.size();
    sigma = $sqrt(variance);
    worst = 0.0;
    foreach (samples[k]) if ((samples[k] - mean) ** 2 > worst) worst = (samples[k] - mean) ** 2;
    worst = $sqrt(worst);

    // batch means of the variance give the confidence
    per_batch = samples.size() / BATCHES;
    batch_mean_var = 0.0;
    for (int b = 0; b < BATCHES; b++) begin
      batch_var[b] = 0.0;
      for (int k = b * per_batch; k < (b + 1) * per_batch; k++)
      batch_var[b] += (samples[k] - mean) ** 2;
      batch_var[b] /= per_batch;
      batch_mean_var += batch_var[b];
    end
    batch_mean_var /= BATCHES;
    batch_se = 0.0;
    for (int b = 0; b < BATCHES; b++) batch_se += (batch_var[b] - batch_mean_var) ** 2;
    batch_se = $sqrt(batch_se / (BATCHES - 1) / BATCHES);

    ratio = sigma / sigma_theory;
    $display(
        "RDLL_RESULT %s sigma %.5f chip theory %.5f (wideband %.5f) ratio %.4f mean %.4f worst %.4f chip",
        name, sigma, sigma_theory, sigma_wideband, ratio, mean, worst);
    $display(
        "RDLL_RESULT %s length %.1f ms (%0d clocks) %0d samples, variance %.3e +- %.3e (95%% %.1f %% on sigma), clips %0d",
        name, measure_s * 1.0e3, measure_clocks, samples.size(), batch_mean_var, 2.262 * batch_se,
        100.0 * 2.262 * batch_se / batch_mean_var / 2.0, clip_count);

    if (sat_count != 0) fail("saturation event while tracking");
    if (ratio > 1.0 + TOLERANCE || ratio < 1.0 - TOLERANCE)
      fail($sformatf(
           "jitter %.5f chip is %.1f %% off theory %.5f chip",
           sigma,
           100.0 * (ratio - 1.0),
           sigma_theory
           ));
    $display("TEST PASSED: %s", name);
    $finish;
  end

  initial begin
    #1;
    wait (watchdog_clocks != 0);
    wait (cycle >= watchdog_clocks);
    $display("TEST FAILED: %s: watchdog after %0d clocks", name, watchdog_clocks);
    $fatal(1, "watchdog");
  end

endmodule
