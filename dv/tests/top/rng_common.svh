// Ranging channel scenario pieces and the turnaround-delay measurement

`include "rbx_rdll_regs.vh"
`include "rbx_racq_regs.vh"
`include "rbx_rgen_regs.vh"

// The nominal turnaround delay comes from the interface specification. +RNG_NOMINAL=<clocks> overrides it.
localparam real RNG_NOMINAL_UNSET = -1.0;
localparam real RNG_DELAY_TOL_NS = 2.0;
localparam real RNG_CLOCK_NS = 15.625;

// uplink and downlink levels
localparam real RNG_CARRIER_AMP = 0.5;
localparam real RNG_UP_INDEX = 0.7;
localparam real RNG_DOWN_INDEX = 0.7;
localparam real RNG_RF_HZ = 2.1e9;
localparam real RNG_WIPE_AMP = 8192.0;
localparam int RNG_M = 240;
localparam int RNG_N = 221;

// monitor alignment: the DAC monitor phase read at a rising edge is centred 8 clocks earlier,
// and dac_data carries xnco_phase RBX_DLMOD_LAT clocks after the NCO
localparam int RNG_MONITOR_LAG = 8;
localparam int RNG_XNCO_LAG = RBX_DLMOD_LAT + RNG_MONITOR_LAG - 1;

// search range of the coarse correlation, clocks
localparam int RNG_LAG_MAX = 4096;
localparam int RNG_LAG_MARGIN = 1024;

// composite code
int rng_ncomp = 6;
int rng_len[6] = '{2, 7, 11, 15, 19, 23};
int rng_weight[6] = '{2, 1, 1, 1, 1, 1};
logic [63:0] rng_seq[6];

// per-rate loop settings
real rng_chip_rate = 2.0e6;
int rng_dump_log2 = 3;
real rng_wn = 6000.0;
bit rng_quarter = 1'b1;
int rng_window = 2048;
real rng_lock_thr_frac = 0.25;
// CTRL.AID_EN of the DLL at the start
bit rng_aid = 1'b1;
// nominal turnaround delay of the interface specification
real rng_nominal_clocks = 158.5;

// Legendre sequence of a prime length (+1 at zero and at the quadratic residues)
function automatic logic [63:0] rng_legendre(input int length);
  logic [63:0] seq;
  seq = '0;
  seq[0] = 1'b1;
  for (int k = 1; k < length; k++) seq[(k*k)%length] = 1'b1;
  return seq;
endfunction

// maximal-length sequence of x^4 + x + 1, a set bit for a one
function automatic logic [63:0] rng_mseq15();
  logic [63:0] seq;
  logic [ 3:0] state;
  seq   = '0;
  state = 4'b0001;
  for (int k = 0; k < 15; k++) begin
    seq[k] = state[0];
    state  = {state[0] ^ state[1], state[3:1]};
  end
  return seq;
endfunction

function automatic logic [63:0] rng_component_seq(input int length);
  if (length == 2) return 64'b01;
  if (length == 15) return rng_mseq15();
  if (length == 3) return 64'b011;
  if (length == 5) return 64'b00111;
  return rng_legendre(length);
endfunction

task automatic rng_set_code(input int ncomp, input int len0, input int len1, input int len2,
                            input int len3, input int len4, input int len5, input int clock_weight);
  int lens[6];
  lens = '{len0, len1, len2, len3, len4, len5};
  rng_ncomp = ncomp;
  for (int k = 0; k < 6; k++) begin
    rng_len[k] = (k < ncomp) ? lens[k] : 0;
    rng_weight[k] = (k >= ncomp) ? 0 : ((k == 0) ? clock_weight : 1);
    rng_seq[k] = (k < ncomp) ? rng_component_seq(lens[k]) : '0;
  end
endtask

// composite chip of chip index (sign of the weighted sum, zero counts as +1)
function automatic int rng_chip(input longint index);
  int sum;
  longint r;
  sum = 0;
  for (int k = 0; k < rng_ncomp; k++) begin
    r = index % longint'(rng_len[k]);
    if (r < 0) r = r + longint'(rng_len[k]);
    sum += rng_seq[k][int'(r)] ? rng_weight[k] : -rng_weight[k];
  end
  return (sum >= 0) ? 1 : -1;
endfunction

// loop settings for a chip rate, following the numerics examples
task automatic rng_rate_settings(input real chip_rate);
  rng_chip_rate = chip_rate;
  if (chip_rate >= 1.5e6) begin
    rng_dump_log2 = 3;
    rng_wn = 6000.0;
    rng_quarter = 1'b1;
    rng_window = 2048;
  end else if (chip_rate >= 0.75e6) begin
    rng_dump_log2 = 4;
    rng_wn = 4000.0;
    rng_quarter = 1'b1;
    rng_window = 2048;
  end else if (chip_rate >= 0.3e6) begin
    rng_dump_log2 = 6;
    rng_wn = 2000.0;
    rng_quarter = 1'b1;
    rng_window = 1024;
  end else begin
    rng_dump_log2 = 10;
    rng_wn = 500.0;
    rng_quarter = 1'b0;
    rng_window = 512;
  end
endtask

function automatic logic [31:0] rng_gain_word(input real value);
  int shift;
  int mant;
  shift = 0;
  while (shift < 63 && value * (2.0 ** (shift + 1)) < 65535.0) shift++;
  mant = $rtoi(value * (2.0 ** shift) + 0.5);
  return (32'(shift) << RBX_RDLL_K_SHIFT_LSB) | 32'(mant);
endfunction

// DLL loop gains of the per-rate settings, for K_d 2.0 and damping 0.707
function automatic logic [31:0] rng_k1_word();
  real kd;
  real word_per_chip;
  kd = 2.0;
  word_per_chip = (2.0 ** RBX_NCO_W) / FS_HZ;
  return rng_gain_word(2.0 * 0.707 * rng_wn * word_per_chip / (kd * 65536.0));
endfunction

function automatic logic [31:0] rng_k2_word();
  real kd;
  real word_per_chip;
  real dump_s;
  kd = 2.0;
  word_per_chip = (2.0 ** RBX_NCO_W) / FS_HZ;
  dump_s = (2.0 ** rng_dump_log2) / 8.0e6;
  return rng_gain_word(rng_wn * rng_wn * dump_s * word_per_chip / (kd * 65536.0));
endfunction

// samples per chip times the Q ranging amplitude, brought to about 2^11 per chip
function automatic int rng_fold_shift(input real q_amp);
  real integral;
  int  shift;
  integral = q_amp * 8.0e6 / rng_chip_rate;
  shift = 0;
  while (shift < 15 && integral / (2.0 ** shift) > 3000.0) shift++;
  return shift;
endfunction

// DLL, code acquisition and regeneration shadow words (enable set)
task automatic rng_write_units(input bit aid, input real lock_thr_frac);
  real word_per_chip;
  real q_amp;
  real prompt;
  longint freq;
  logic [31:0] ctrl;
  int shift;
  real fold_clock;
  word_per_chip = (2.0 ** RBX_NCO_W) / FS_HZ;
  q_amp = RNG_WIPE_AMP * $sin(RNG_UP_INDEX);
  prompt = 4.0 * q_amp * 0.6;
  freq = longint'(rng_chip_rate * word_per_chip);

  ctrl = (32'd1 << RBX_RDLL_CTRL_EN) | (32'(rng_quarter) << RBX_RDLL_CTRL_QUARTER) |
      (32'(aid) << RBX_RDLL_CTRL_AID_EN) | (32'd0 << RBX_RDLL_CTRL_RCLK_LSB) |
      (32'(rng_dump_log2) << RBX_RDLL_CTRL_D_LSB) | (32'd4 << RBX_RDLL_CTRL_AMP_SHIFT_LSB) |
      (32'd16 << RBX_RDLL_CTRL_LOCK_CNT_LSB) | (32'd64 << RBX_RDLL_CTRL_LOSS_CNT_LSB);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_FREQ_LO, freq[31:0]);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_FREQ_HI, 32'(freq[39:32]));
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_K1, rng_k1_word());
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_K2, rng_k2_word());
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_AID, 32'($rtoi(
            $floor(rng_chip_rate / RNG_RF_HZ * (2.0 ** 32) + 0.5))) & 32'hFF_FFFF);
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_AMP_FLOOR, 32'($rtoi(prompt / 4.0)));
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_LOCK_THR, 32'($rtoi(prompt * lock_thr_frac)));
  for (int k = 0; k < 6; k++) begin
    cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_COMP0 + k,
              (32'(rng_weight[k] & 8'hFF) << RBX_RDLL_COMP_WEIGHT_LSB) | 32'(rng_len[k]));
    cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_SEQ0 + 2 * k, rng_seq[k][31:0]);
    cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_SEQ0 + 2 * k + 1, rng_seq[k][63:32]);
  end
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_CTRL, ctrl);

  // Threshold at a quarter of the clean range-clock correlation, which sits far above the noise
  // deviation at the C/N0 of these tests.
  shift = rng_fold_shift(q_amp);
  fold_clock = $itor(rng_window) * q_amp * 0.6 * 8.0e6 / rng_chip_rate / (2.0 ** shift);
  cfg_write(RBX_BLK_RACQ, RBX_RACQ_W_WINDOW, 32'(rng_window));
  cfg_write(RBX_BLK_RACQ, RBX_RACQ_W_RATIO, 32'd512);
  cfg_write(RBX_BLK_RACQ, RBX_RACQ_W_CLK_THR, 32'($rtoi(fold_clock / 4.0)));
  cfg_write(RBX_BLK_RACQ, RBX_RACQ_W_CTRL,
            (32'd1 << RBX_RACQ_CTRL_EN) | (32'(shift) << RBX_RACQ_CTRL_SHIFT_LSB));
  cfg_write(RBX_BLK_RGEN, RBX_RGEN_W_CTRL, 32'd1 << RBX_RGEN_CTRL_EN);
endtask

task automatic rng_uplink_code(input real chip_rate);
  u_gen.set_rf(RNG_RF_HZ);
  for (int k = 0; k < 6; k++) u_gen.set_component(k, rng_len[k], rng_weight[k], rng_seq[k]);
  u_gen.set_ncomp(rng_ncomp);
  u_gen.set_ranging(RNG_UP_INDEX, chip_rate, 0);
endtask

// Carrier, coherent downlink with ranging, DLL, code acquisition and regeneration from reset.
// The start and the delay measurement run in processes of their own, which the tasks of the same
// names call, so that Verilator keeps one copy of each instead of one in every test.
real rng_start_doppler_hz;
real rng_start_cn0_dbhz;
bit rng_start_ranging;
bit rng_start_req = 1'b0;

always begin
  wait (rng_start_req);
  rng_start_now(rng_start_doppler_hz, rng_start_cn0_dbhz, rng_start_ranging);
  rng_start_req = 1'b0;
end

task automatic rng_start(input real doppler_hz, input real cn0_dbhz, input bit ranging_on);
  wait (!rng_start_req);
  rng_start_doppler_hz = doppler_hz;
  rng_start_cn0_dbhz = cn0_dbhz;
  rng_start_ranging = ranging_on;
  rng_start_req = 1'b1;
  wait (!rng_start_req);
endtask

task automatic rng_start_now(input real doppler_hz, input real cn0_dbhz, input bit ranging_on);
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  void'($value$plusargs("RNG_NOMINAL=%f", rng_nominal_clocks));
  start_up();
  uplink_carrier(RNG_CARRIER_AMP, doppler_hz, 0.0, cn0_dbhz);
  if (ranging_on) rng_uplink_code(rng_chip_rate);
  ddc_enable();
  setup = cpll_default(doppler_hz + 100.0);
  setup.track_bl_hz = 300.0;
  setup.track_d = 6;
  cpll_write(setup);
  xnco_write(1'b1, 1'b1, RNG_M, RNG_N, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, RNG_DOWN_INDEX);
  rng_write_units(rng_aid, rng_lock_thr_frac);
  commit(
      (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) |
             (1 << RBX_GRP_DLMOD) | (1 << RBX_GRP_RDLL) | (1 << RBX_GRP_RACQ) |
             (1 << RBX_GRP_RGEN),
      4000);
  wait_lock(1_200_000, lock_clocks);
  $display("carrier lock after %0d clocks", lock_clocks);
endtask

function automatic bit rng_code_locked_word(input logic [31:0] state);
  return state[RBX_RDLL_STATE_LOCK];
endfunction

task automatic rng_wait_code_lock(input longint unsigned max_clocks,
                                  output longint unsigned clocks);
  logic [31:0] state;
  longint unsigned start;
  start = cycle;
  forever begin
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_STATE, state);
    if (rng_code_locked_word(state)) break;
    if (cycle - start > max_clocks) begin
      logic [31:0] racq_state;
      logic [31:0] counts;
      stat_read(RBX_BLK_RACQ, RBX_RACQ_S_STATE, racq_state);
      stat_read(RBX_BLK_RACQ, RBX_RACQ_S_COUNTS, counts);
      fail($sformatf(
           "no code lock within %0d clocks (DLL STATE 0x%08h, racq STATE 0x%08h COUNTS 0x%08h)",
           max_clocks,
           state,
           racq_state,
           counts
           ));
    end
    wait_clocks(1024);
  end
  clocks = cycle - start;
endtask

// ---------------------------------------------------------------------
// recording: uplink code phase at the ADC, downlink modulation phase at the DAC

bit rng_rec_on = 1'b0;
int rng_rec_len = 0;
int rng_rec_fill = 0;
real rng_up[];
real rng_dn[];
real rng_xnco_hist[RNG_XNCO_LAG+1];
real rng_xnco_unwrapped = 0.0;
real rng_xnco_last = 0.0;
int rng_bounds[];

// Read at a rising edge: code_phase is the sample the ADC hands over at this edge, the monitor
// phase is centred RNG_MONITOR_LAG clocks back, and xnco_phase is the previous clock's.
always @(posedge clk) begin
  real now;
  real step;
  now  = $isunknown(u_dut.xnco_phase) ? 0.0 : $itor(u_dut.xnco_phase) / (2.0 ** RBX_NCO_W);
  step = now - rng_xnco_last;
  step = step - $floor(step + 0.5);
  rng_xnco_unwrapped += step;
  rng_xnco_last = now;
  for (int k = RNG_XNCO_LAG; k > 0; k--) rng_xnco_hist[k] = rng_xnco_hist[k-1];
  rng_xnco_hist[0] = rng_xnco_unwrapped;
  if (rng_rec_on && rng_rec_fill < rng_rec_len) begin
    rng_up[rng_rec_fill] = code_phase;
    rng_dn[rng_rec_fill] = u_dac.phase_cycles - rng_xnco_hist[RNG_XNCO_LAG];
    rng_rec_fill++;
    if (rng_rec_fill == rng_rec_len) rng_rec_on = 1'b0;
  end
end

task automatic rng_record(input int clocks);
  rng_up = new[clocks];
  rng_dn = new[clocks];
  rng_rec_len = clocks;
  rng_rec_fill = 0;
  rng_rec_on = 1'b1;
  wait (!rng_rec_on);
endtask

// downlink modulation with its mean removed, in cycles
task automatic rng_center();
  real mean;
  mean = 0.0;
  foreach (rng_dn[k]) mean += rng_dn[k];
  mean /= rng_dn.size();
  foreach (rng_dn[k]) rng_dn[k] -= mean;
endtask

// uplink code at the ADC, position t in clocks, linear between clocks
function automatic real rng_up_phase(input real t);
  int whole;
  whole = $rtoi($floor(t));
  return rng_up[whole] + (t - whole) * (rng_up[whole+1] - rng_up[whole]);
endfunction

// Uplink chip at n - lag, averaged over one clock. The average makes the correlation a continuous
// function of a fractional lag, because a plain sample would step only where an edge crosses a clock.
function automatic real rng_up_value(input int n, input real lag);
  real phase_early;
  real phase_late;
  longint edge_index;
  real fraction;
  phase_early = rng_up_phase(n - lag - 0.5);
  phase_late  = rng_up_phase(n - lag + 0.5);
  edge_index  = longint'($floor(phase_late));
  if (longint'($floor(phase_early)) == edge_index) return $itor(rng_chip(edge_index));
  fraction = (phase_late - $itor(edge_index)) / (phase_late - phase_early);
  return fraction * rng_chip(edge_index) + (1.0 - fraction) * rng_chip(edge_index - 1);
endfunction

// A constant phase offset in the downlink would weigh the early-minus-late by the chips at the
// ends of each segment, so we fit downlink = gain x uplink + offset at a lag and remove the offset.
task automatic rng_remove_offset(input real lag);
  real count;
  real sum_u;
  real sum_m;
  real sum_uu;
  real sum_um;
  real u;
  real offset;
  count  = 0.0;
  sum_u  = 0.0;
  sum_m  = 0.0;
  sum_uu = 0.0;
  sum_um = 0.0;
  for (int n = rng_bounds[0]; n < rng_bounds[rng_bounds.size()-1]; n++) begin
    u = rng_up_value(n, lag);
    count += 1.0;
    sum_u += u;
    sum_m += rng_dn[n];
    sum_uu += u * u;
    sum_um += u * rng_dn[n];
  end
  offset = (sum_m * sum_uu - sum_u * sum_um) / (count * sum_uu - sum_u * sum_u);
  foreach (rng_dn[k]) rng_dn[k] -= offset;
endtask

// Segment bounds sit at mid-chip of the uplink code at the coarse lag, so that no edge lends
// its early and late halves to different segments.

task automatic rng_set_bounds(input real lag, input int segments);
  int  first;
  int  last;
  int  n;
  real phase;
  first = RNG_LAG_MAX + RNG_LAG_MARGIN;
  last = rng_dn.size() - 1;
  rng_bounds = new[segments + 1];
  rng_bounds[0] = first;
  rng_bounds[segments] = last;
  for (int s = 1; s < segments; s++) begin
    n = first + s * (last - first) / segments;
    phase = rng_up_phase(n - lag);
    while (phase - $floor(
        phase
    ) >= 0.5 && n < last) begin
      n++;
      phase = rng_up_phase(n - lag);
    end
    while (phase - $floor(
        phase
    ) < 0.5 && n < last) begin
      n++;
      phase = rng_up_phase(n - lag);
    end
    rng_bounds[s] = n;
  end
endtask

// correlation at one lag, per segment
task automatic rng_correlate(input real lag, input int segments, output real corr[]);
  corr = new[segments];
  for (int s = 0; s < segments; s++) begin
    corr[s] = 0.0;
    for (int n = rng_bounds[s]; n < rng_bounds[s+1]; n++)
    corr[s] += rng_dn[n] * rng_up_value(n, lag);
  end
endtask

// Early-minus-late of the correlation, so the zero sits on the peak.
task automatic rng_early_late(input real lag, input real half, input int segments,
                              output real diff[]);
  real early[];
  real late [];
  rng_correlate(lag - half, segments, early);
  rng_correlate(lag + half, segments, late);
  diff = new[segments];
  foreach (diff[s]) diff[s] = late[s] - early[s];
endtask

// zero of the early-minus-late between two lags: of the sum, and of each segment
task automatic rng_zero(input real lag0, input real lag1, input real half, input int segments,
                        output real total, output real each[]);
  real d0[];
  real d1[];
  real sum0;
  real sum1;
  rng_early_late(lag0, half, segments, d0);
  rng_early_late(lag1, half, segments, d1);
  each = new[segments];
  sum0 = 0.0;
  sum1 = 0.0;
  for (int s = 0; s < segments; s++) begin
    sum0 += d0[s];
    sum1 += d1[s];
    each[s] = (d1[s] == d0[s]) ? lag0 : lag0 - d0[s] * (lag1 - lag0) / (d1[s] - d0[s]);
  end
  total = (sum1 == sum0) ? lag0 : lag0 - sum0 * (lag1 - lag0) / (sum1 - sum0);
endtask

int rng_measure_clocks;
int rng_measure_segments;
real rng_measure_mean_ns;
real rng_measure_spread_ns;
// segment delays of the last measurement, ns
real rng_measure_segment_ns[];
bit rng_measure_req = 1'b0;

always begin
  wait (rng_measure_req);
  rng_measure_delay_now(rng_measure_clocks, rng_measure_segments, rng_measure_mean_ns,
                        rng_measure_spread_ns);
  rng_measure_req = 1'b0;
end

task automatic rng_measure_delay(input int clocks, input int segments, output real mean_ns,
                                 output real spread_ns);
  wait (!rng_measure_req);
  rng_measure_clocks = clocks;
  rng_measure_segments = segments;
  rng_measure_req = 1'b1;
  wait (!rng_measure_req);
  mean_ns = rng_measure_mean_ns;
  spread_ns = rng_measure_spread_ns;
endtask

// Turnaround delay from one recording: coarse peak on a grid of lags, then two passes of the
// early-minus-late zero, the second within one clock of the first. Returns the delay of the
// whole recording, the spread of the segment delays (max - min) and the coarse peak.
task automatic rng_measure_delay_now(input int clocks, input int segments, output real mean_ns,
                                     output real spread_ns);
  string dump_file;
  real chip_clocks;
  int step;
  int stride;
  real best;
  int best_lag;
  real corr;
  real half;
  real total;
  real each[];
  real low;
  real high;
  rng_record(clocks);
  if ($value$plusargs("RNG_DUMP=%s", dump_file)) begin
    int fd;
    fd = $fopen(dump_file, "w");
    foreach (rng_dn[k]) $fdisplay(fd, "%.9f %.9f", rng_up[k], rng_dn[k]);
    $fclose(fd);
  end
  rng_center();

  // coarse, on about two samples a chip
  chip_clocks = FS_HZ / rng_chip_rate;
  step = $rtoi(chip_clocks / 8.0);
  if (step < 1) step = 1;
  // An odd stride keeps the samples from sitting on one phase of a commensurate chip rate.
  stride = $rtoi(chip_clocks / 2.0) + 1;
  if (stride < step) stride = step;
  best = 0.0;
  best_lag = 0;
  for (int lag = 0; lag < RNG_LAG_MAX; lag += step) begin
    corr = 0.0;
    for (int n = RNG_LAG_MAX + RNG_LAG_MARGIN; n < rng_dn.size() - 1; n += stride)
    corr += rng_dn[n] * rng_up_value(n, lag);
    if (corr > best) begin
      best = corr;
      best_lag = lag;
    end
  end
  if (best <= 0.0) fail("no positive correlation between the downlink and the uplink code");

  // fine
  half = chip_clocks / 4.0;
  rng_set_bounds(best_lag, segments);
  rng_remove_offset(best_lag);
  rng_zero(best_lag - 0.5 * step, best_lag + 0.5 * step, half, segments, total, each);
  rng_remove_offset(total);
  rng_zero(total - 0.5, total + 0.5, half, segments, total, each);
  low  = 1.0e30;
  high = -1.0e30;
  foreach (each[s]) begin
    if (each[s] < low) low = each[s];
    if (each[s] > high) high = each[s];
  end
  mean_ns   = (total - RNG_MONITOR_LAG) * RNG_CLOCK_NS;
  spread_ns = (high - low) * RNG_CLOCK_NS;
  rng_measure_segment_ns = new[segments];
  foreach (each[s]) rng_measure_segment_ns[s] = (each[s] - RNG_MONITOR_LAG) * RNG_CLOCK_NS;
endtask

// standard error of the mean delay from the segment delays of the last measurement
function automatic real rng_measure_stderr_ns();
  int  count;
  real mean;
  real sum_sq;
  count = rng_measure_segment_ns.size();
  if (count < 2) return 1.0e30;
  mean = 0.0;
  foreach (rng_measure_segment_ns[s]) mean += rng_measure_segment_ns[s] / count;
  sum_sq = 0.0;
  foreach (rng_measure_segment_ns[s])
  sum_sq += (rng_measure_segment_ns[s] - mean) * (rng_measure_segment_ns[s] - mean);
  return $sqrt(sum_sq / (count - 1) / count);
endfunction

task automatic rng_check_nominal(input real mean_ns, input string what);
  if (rng_nominal_clocks == RNG_NOMINAL_UNSET) begin
    check(1'b0, $sformatf(
          "%s: delay %.3f ns measured, but no nominal turnaround delay is specified (+RNG_NOMINAL)",
          what,
          mean_ns
          ));
  end else begin
    check(
        mean_ns - rng_nominal_clocks * RNG_CLOCK_NS <= RNG_DELAY_TOL_NS &&
              rng_nominal_clocks * RNG_CLOCK_NS - mean_ns <= RNG_DELAY_TOL_NS,
        $sformatf(
        "%s: delay %.3f ns, nominal %.3f ns", what, mean_ns, rng_nominal_clocks * RNG_CLOCK_NS));
  end
endtask

// downlink modulation power over a recording: variance of the phase, in rad^2
task automatic rng_downlink_power(input int clocks, output real power);
  rng_record(clocks);
  rng_center();
  power = 0.0;
  foreach (rng_dn[k]) power += rng_dn[k] * rng_dn[k];
  power = power / rng_dn.size() * TWO_PI * TWO_PI;
endtask

// Variance of the uplink code over the last recording, so that a +-1 code at index m shows a
// downlink power of m^2 times this.
function automatic real rng_code_variance();
  real code_mean;
  code_mean = 0.0;
  foreach (rng_up[k]) code_mean += rng_chip(longint'($floor(rng_up[k])));
  code_mean /= rng_up.size();
  return 1.0 - code_mean * code_mean;
endfunction
