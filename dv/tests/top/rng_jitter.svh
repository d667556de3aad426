// rng_jitter_top: DLL code jitter at 50 dBHz against linear DLL theory, at the top level
// About 7.2 M clocks, of which RNG_JITTER_CLOCKS (100 ms, about 850 independent values) are measured.

// The uplink carries the range clock alone at 500 kchip/s, and the strong-prompt threshold sits at
// its limit, so the DLL stays in clock tracking with 1/2-chip spacing. C/N0 counts the chip power
// on Q, as on the DLL bench, so the total uplink C/N0 is higher by 1 / sin^2 of the index.
localparam real RNG_JITTER_CN0_DBHZ = 50.0;
localparam real RNG_JITTER_RATE = 500.0e3;
localparam real RNG_JITTER_DOPPLER_HZ = 25.0e3;
localparam int RNG_JITTER_D = 6;
localparam int RNG_JITTER_AMP_SHIFT = 7;
localparam real RNG_JITTER_WN = 6400.0;
localparam real RNG_JITTER_DAMPING = 1.0;
localparam longint unsigned RNG_JITTER_WARMUP = 512_000;
localparam longint unsigned RNG_JITTER_CLOCKS = 6_400_000;
localparam int RNG_JITTER_STRIDE = 64;
localparam int RNG_JITTER_BATCHES = 10;
localparam int RNG_JITTER_GRID = 20000;
localparam real RNG_JITTER_TOLERANCE = 0.15;

// replica edge: the integral of a raised-cosine pulse one chip wide
function automatic real rng_step_shape(input real x);
  if (x >= 0.5) return 1.0;
  if (x <= -0.5) return -1.0;
  return 2.0 * (x + $sin(TWO_PI * x) / TWO_PI);
endfunction

function automatic real rng_clock_replica(input real phase);
  real edge_at;
  real after;
  edge_at = $floor(phase + 0.5);
  after   = ($rtoi(edge_at - 2.0 * $floor(edge_at / 2.0)) == 0) ? 1.0 : -1.0;
  return after * rng_step_shape(phase - edge_at);
endfunction

// Linear theory of the coherent early-minus-late DLL, the formula of the DLL bench:
// sigma^2 = B_L <D^2> / (C/N0 <w' D>^2) chip^2. The received clock w is taken as rectangular,
// because at 500 kchip/s the uplink edges rise within about a tenth of a chip and D = r(x + s/2)
// - r(x - s/2) is smooth across them. Each edge then adds 2 D(0) to <w' D> over its chip.
task automatic rng_jitter_theory(input logic [31:0] k1, input logic [31:0] k2,
                                 output real sigma_chip, output real bl_hz,
                                 output real disc_gain);
  real u;
  real d_now;
  real mean_diff_power;
  real mean_slope;
  real mean_prompt;
  real word_per_chip;
  real dump_s;
  real g1;
  real g2;
  real phase;
  real freq;
  real integ;
  real err;
  real sum_h2;
  mean_diff_power = 0.0;
  mean_prompt = 0.0;
  for (int k = 0; k < RNG_JITTER_GRID; k++) begin
    u = 2.0 * (k + 0.5) / RNG_JITTER_GRID;
    d_now = rng_clock_replica(u + 0.25) - rng_clock_replica(u - 0.25);
    mean_diff_power += d_now * d_now;
    mean_prompt += ((u < 1.0) ? 1.0 : -1.0) * rng_clock_replica(u);
  end
  mean_diff_power /= RNG_JITTER_GRID;
  mean_prompt /= RNG_JITTER_GRID;
  mean_slope = 2.0 * (rng_step_shape(0.25) - rng_step_shape(-0.25));
  disc_gain = mean_slope / mean_prompt;

  // noise bandwidth of the quantized loop with one update of delay, from its impulse response
  word_per_chip = (2.0 ** RBX_NCO_W) / FS_HZ;
  dump_s = (2.0 ** RNG_JITTER_D) / 8.0e6;
  g1 = $itor(k1[15:0]) * (2.0 ** (-$itor(k1[21:16]))) * disc_gain * 65536.0 / word_per_chip;
  g2 = $itor(k2[15:0]) * (2.0 ** (-$itor(k2[21:16]))) * disc_gain * 65536.0 / word_per_chip;
  phase = 0.0;
  integ = 0.0;
  sum_h2 = 0.0;
  for (int n = 0; n < 20000; n++) begin
    err = ((n == 0) ? 1.0 : 0.0) - phase;
    integ += g2 * err;
    freq = integ + g1 * err;
    phase += freq * dump_s;
    sum_h2 += phase * phase;
  end
  bl_hz = sum_h2 / (2.0 * dump_s);
  sigma_chip = $sqrt(bl_hz * mean_diff_power /
                     ((10.0 ** (RNG_JITTER_CN0_DBHZ / 10.0)) * mean_slope * mean_slope));
  $display("RNG_JITTER_SETUP <D^2> %.5f <w'D> %.5f <w r> %.5f K_d %.4f B_L %.1f Hz",
           mean_diff_power, mean_slope, mean_prompt, disc_gain, bl_hz);
endtask

function automatic real rng_dll_phase();
  return $itor(u_dut.rdll_chip_count) + $itor(u_dut.rdll_code_phase) / (2.0 ** RBX_NCO_W);
endfunction

task automatic test_rng_jitter_top();
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  real total_cn0;
  real amp;
  real q_amp;
  real prompt;
  real word_per_chip;
  real disc_gain;
  real sigma_theory;
  real bl_hz;
  longint freq;
  logic [31:0] k1;
  logic [31:0] k2;
  logic [31:0] flags;
  real samples[$];
  real reference;
  real diff;
  real mean;
  real variance;
  real sigma;
  real worst;
  real batch_var[RNG_JITTER_BATCHES];
  real batch_mean;
  real batch_se;
  real ratio;
  int per_batch;

  set_watchdog(1_400_000 + RNG_JITTER_WARMUP + RNG_JITTER_CLOCKS);
  start_up();
  total_cn0 = RNG_JITTER_CN0_DBHZ - 20.0 * $log10($sin(RNG_UP_INDEX));
  amp = uplink_amp_for_cn0(total_cn0, 0.2);
  uplink_carrier(amp, RNG_JITTER_DOPPLER_HZ, 0.0, total_cn0);
  u_gen.set_rf(RNG_RF_HZ);
  u_gen.set_ranging(RNG_UP_INDEX, RNG_JITTER_RATE, 1);

  // coefficients from the numerics formulas with this signal's discriminator gain
  word_per_chip = (2.0 ** RBX_NCO_W) / FS_HZ;
  k1 = 32'd0;
  k2 = 32'd0;
  rng_jitter_theory(k1, k2, sigma_theory, bl_hz, disc_gain);
  k1 = rng_gain_word(2.0 * RNG_JITTER_DAMPING * RNG_JITTER_WN * word_per_chip /
                     (disc_gain * 65536.0));
  k2 = rng_gain_word(RNG_JITTER_WN * RNG_JITTER_WN * (2.0 ** RNG_JITTER_D) / 8.0e6 *
                     word_per_chip / (disc_gain * 65536.0));
  rng_jitter_theory(k1, k2, sigma_theory, bl_hz, disc_gain);

  ddc_enable();
  setup = cpll_default(RNG_JITTER_DOPPLER_HZ + 100.0);
  setup.amp_floor = amp_floor_for(amp);
  cpll_write(setup);
  q_amp = amp * 16384.0 * $sin(RNG_UP_INDEX);
  prompt = 4.0 * q_amp * 0.7;
  freq = longint'(RNG_JITTER_RATE * word_per_chip);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_FREQ_LO, freq[31:0]);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_FREQ_HI, 32'(freq[39:32]));
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_K1, k1);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_K2, k2);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_AID, 32'($rtoi(
            $floor(RNG_JITTER_RATE / RNG_RF_HZ * (2.0 ** 32) + 0.5))) & 32'hFF_FFFF);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_AMP_FLOOR, 32'($rtoi(prompt / 2.0)));
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_LOCK_THR, 32'hF_FFFF);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_COMP0, (32'd1 << RBX_RDLL_COMP_WEIGHT_LSB) | 32'd2);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_SEQ0, 32'd1);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_CTRL,
            (32'd1 << RBX_RDLL_CTRL_EN) | (32'd1 << RBX_RDLL_CTRL_AID_EN) |
            (32'(RNG_JITTER_D) << RBX_RDLL_CTRL_D_LSB) |
            (32'(RNG_JITTER_AMP_SHIFT) << RBX_RDLL_CTRL_AMP_SHIFT_LSB) |
            (32'd255 << RBX_RDLL_CTRL_LOCK_CNT_LSB) | (32'd255 << RBX_RDLL_CTRL_LOSS_CNT_LSB));
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_RDLL), 4000);
  wait_lock(1_200_000, lock_clocks);
  $display("carrier lock after %0d clocks", lock_clocks);
  wait_clocks(RNG_JITTER_WARMUP);
  clear_flags();

  // code phase error every RNG_JITTER_STRIDE clocks, unwrapped about the first one
  for (longint unsigned n = 0; n < RNG_JITTER_CLOCKS / longint'(RNG_JITTER_STRIDE); n++) begin
    repeat (RNG_JITTER_STRIDE) @(posedge clk);
    diff = rng_dll_phase() - code_phase;
    if (n == 0) reference = diff;
    samples.push_back(diff - reference);
  end

  mean = 0.0;
  foreach (samples[k]) mean += samples[k];
  mean /= samples.size();
  variance = 0.0;
  worst = 0.0;
  foreach (samples[k]) begin
    variance += (samples[k] - mean) ** 2;
    if ((samples[k] - mean) ** 2 > worst) worst = (samples[k] - mean) ** 2;
  end
  variance /= samples.size();
  sigma = $sqrt(variance);
  worst = $sqrt(worst);

  // ten batch variances give the confidence
  per_batch = samples.size() / RNG_JITTER_BATCHES;
  batch_mean = 0.0;
  for (int b = 0; b < RNG_JITTER_BATCHES; b++) begin
    batch_var[b] = 0.0;
    for (int k = b * per_batch; k < (b + 1) * per_batch; k++)
    batch_var[b] += (samples[k] - mean) ** 2;
    batch_var[b] /= per_batch;
    batch_mean += batch_var[b];
  end
  batch_mean /= RNG_JITTER_BATCHES;
  batch_se = 0.0;
  for (int b = 0; b < RNG_JITTER_BATCHES; b++) batch_se += (batch_var[b] - batch_mean) ** 2;
  batch_se = $sqrt(batch_se / (RNG_JITTER_BATCHES - 1) / RNG_JITTER_BATCHES);

  ratio = sigma / sigma_theory;
  $display("RNG_RESULT %s sigma %.5f chip theory %.5f chip ratio %.4f worst %.4f chip", test_name,
           sigma, sigma_theory, ratio, worst);
  $display(
      "RNG_RESULT %s length %.1f ms (%0d clocks) %0d samples, %.0f independent, 95%% interval %.1f %% on sigma",
      test_name, $itor(RNG_JITTER_CLOCKS) / FS_HZ * 1.0e3, RNG_JITTER_CLOCKS, samples.size(),
      2.0 * bl_hz * $itor(RNG_JITTER_CLOCKS) / FS_HZ, 100.0 * 2.262 * batch_se / batch_mean / 2.0);
  check(worst < 0.4, $sformatf("no code slip (worst error %.3f chip)", worst));
  check(ratio < 1.0 + RNG_JITTER_TOLERANCE && ratio > 1.0 - RNG_JITTER_TOLERANCE, $sformatf(
        "jitter %.5f chip against theory %.5f chip", sigma, sigma_theory));
  read_flags(flags);
  check(!flags[RBX_FLAG_RDLL_SAT], "no DLL saturation");
  check(carrier_locked(), "carrier lock held");
endtask
