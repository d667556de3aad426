// Acquisition hand-over helpers for the acq_* and review_* tests

`include "rbx_acq_regs.vh"

localparam real ACQ_BIN_HZ = 500.0e3 / 1024.0;
localparam longint unsigned ACQ_STROBE_CLOCKS = 128;
localparam longint unsigned ACQ_BLOCK_CLOCKS = 1024 * ACQ_STROBE_CLOCKS;
localparam longint unsigned ACQ_RESULT_CLOCKS = 22_241;

// one-block search from its start to acq_done, including the wait for the first sample
localparam longint unsigned ACQ_SEARCH_CLOCKS = ACQ_BLOCK_CLOCKS + ACQ_RESULT_CLOCKS +
    ACQ_STROBE_CLOCKS;

// thresholds for a false detection in 0.1 % of one-block searches, and a far safer one for noise
localparam real ACQ_THRESH_1BLOCK = 13.62;
localparam real ACQ_THRESH_NOISE = 20.0;

// uplink level for the acquisition tests: no ADC clipping at this noise density
localparam real ACQ_UPLINK_AMP = 0.3;
localparam real ACQ_UPLINK_CN0 = 80.0;

// pull-in timeout of the carrier loop, 10.24 ms
localparam int ACQ_PULL_IN_TIMEOUT = 10;
localparam longint unsigned ACQ_TIMEOUT_CLOCKS = ACQ_PULL_IN_TIMEOUT * 65536;

typedef struct {
  int state;
  bit found;
  bit done;
  int blocks;
  int searches;
  int peak_bin;
  longint peak_power;
  longint noise;
} acq_status_t;

task automatic acq_write(input bit cont, input bit retry, input int blocks, input real thresh);
  cfg_write(RBX_BLK_ACQ, RBX_ACQ_W_BLOCKS, 32'(blocks - 1));
  cfg_write(RBX_BLK_ACQ, RBX_ACQ_W_THRESH, 32'($rtoi($ceil(thresh * 256.0))));
  cfg_write(RBX_BLK_ACQ, RBX_ACQ_W_CTRL,
            (32'd1 << RBX_ACQ_CTRL_EN) | (32'(cont) << RBX_ACQ_CTRL_CONT) |
            (32'(retry) << RBX_ACQ_CTRL_RETRY));
endtask

task automatic acq_read_status(output acq_status_t s);
  logic [31:0] word;
  logic [31:0] noise_hi;
  stat_read(RBX_BLK_ACQ, RBX_ACQ_S_STATE, word);
  s.state = int'(word[RBX_ACQ_STATE_LSB+:RBX_ACQ_STATE_W]);
  s.found = word[RBX_ACQ_STATE_FOUND];
  s.done = word[RBX_ACQ_STATE_DONE];
  s.blocks = int'(word[RBX_ACQ_STATE_BLOCKS_LSB+:RBX_ACQ_STATE_BLOCKS_W]);
  s.searches = int'(word[RBX_ACQ_STATE_SEARCHES_LSB+:RBX_ACQ_STATE_SEARCHES_W]);
  stat_read(RBX_BLK_ACQ, RBX_ACQ_S_PEAK_BIN, word);
  s.peak_bin = int'(signed'(word));
  stat_read(RBX_BLK_ACQ, RBX_ACQ_S_PEAK_POWER, word);
  s.peak_power = longint'({32'd0, word});
  stat_read(RBX_BLK_ACQ, RBX_ACQ_S_NOISE_LO, word);
  stat_read(RBX_BLK_ACQ, RBX_ACQ_S_NOISE_HI, noise_hi);
  s.noise = longint'({22'd0, noise_hi[9:0], word});
endtask

// the detection rule of the numerics section, evaluated on the status words
function automatic bit acq_passes(input acq_status_t s, input real thresh);
  longint t;
  t = longint'($rtoi($ceil(thresh * 256.0)));
  return s.peak_power * 820 * 256 > t * s.noise;
endfunction

// Peak bin power of a one-block search for a tone of amp ADC full scale at freq_hz, from the
// DDC and acquisition numerics: 2 x amp x 8191 at the DDC output, CIC4 droop in the branch,
// the transform's Dirichlet kernel and a bin power of |X|^2 / 4 with |X| = A / 2.
function automatic real acq_expected_power(input real amp, input real freq_hz, input int bin);
  real tone;
  real x;
  real droop;
  real delta;
  real kernel;
  tone = 2.0 * amp * 8191.0;
  x = PI * freq_hz / 8.0e6;
  droop = (x == 0.0) ? 1.0 : ($sin(8.0 * x) / (8.0 * $sin(x))) ** 4;
  delta = freq_hz / ACQ_BIN_HZ - $itor(bin);
  kernel = (delta == 0.0) ? 1.0 : $sin(PI * delta) / (1024.0 * $sin(PI * delta / 1024.0));
  return (tone * droop * kernel) ** 2 / 16.0;
endfunction

function automatic real acq_peak_ratio(input acq_status_t s);
  if (s.noise == 0) return 1.0e9;
  return $itor(s.peak_power) * 820.0 / $itor(s.noise);
endfunction

function automatic cpll_setup_t acq_cpll_setup();
  cpll_setup_t s;
  s = cpll_default(0.0);
  s.timeout = ACQ_PULL_IN_TIMEOUT;
  return s;
endfunction

// carrier loop that takes its start frequency from the acquisition
task automatic cpll_write_acq(input cpll_setup_t s);
  cpll_write(s);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL, 32'd1 << RBX_CPLL_CTRL_EN);
endtask

// generator frequency from its phase over 64 clocks
task automatic generator_hz(output real hz);
  real phase_before;
  phase_before = carrier_phase;
  repeat (64) @(negedge clk);
  hz = (carrier_phase - phase_before) * FS_HZ / 64.0;
endtask

task automatic cpll_read_doppler(output real hz);
  logic [31:0] lo;
  logic [31:0] hi;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FREQ_LO, lo);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FREQ_HI, hi);
  hz = u_ref.fcw_to_hz(u_ref.sign_extend_fcw({hi[7:0], lo}));
endtask

// Doppler rate in Hz/s from the rate integrator and the dump length in use
task automatic cpll_read_rate(output real hz_per_s);
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] state;
  longint words;
  real dump_s;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_RATE_LO, lo);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_RATE_HI, hi);
  words = longint'(signed'({{16{hi[15]}}, hi[15:0], lo}));
  dump_s = $itor(64'd1 << state[RBX_CPLL_STATE_D_LSB+:4]) * 8.0 / FS_HZ;
  hz_per_s = u_ref.fcw_to_hz(1) * $itor(words) / 65536.0 / dump_s;
endtask

task automatic cpll_read_state(output int state, output bit track_set, output int d);
  logic [31:0] word;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, word);
  state = int'(word[RBX_CPLL_STATE_LSB+:3]);
  track_set = word[RBX_CPLL_STATE_TRACK_SET];
  d = int'(word[RBX_CPLL_STATE_D_LSB+:4]);
endtask

// poll FLAGS until any of the bits sets
task automatic wait_flags(input logic [31:0] bits, input longint unsigned max_clocks,
                          input string what, output logic [31:0] flags,
                          output longint unsigned clocks);
  longint unsigned start;
  start = cycle;
  forever begin
    read_flags(flags);
    if ((flags & bits) != '0) break;
    if (cycle - start > max_clocks) fail($sformatf("no %s within %0d clocks", what, max_clocks));
    wait_clocks(60);
  end
  clocks = cycle - start;
endtask

task automatic wait_irq(input logic level, input longint unsigned max_clocks, input string what,
                        output longint unsigned clocks);
  longint unsigned start;
  start = cycle;
  while (irq !== level) begin
    @(posedge clk);
    if (cycle - start > max_clocks) fail($sformatf("no %s within %0d clocks", what, max_clocks));
  end
  clocks = cycle - start;
endtask

// common receiver set-up: DDC on, one-block searches, carrier loop waiting for the estimate
task automatic acq_receiver_up(input cpll_setup_t setup, input bit retry);
  ddc_enable();
  acq_write(1'b0, retry, 1, ACQ_THRESH_1BLOCK);
  cpll_write_acq(setup);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_ACQ) | (1 << RBX_GRP_CPLL), 2000);
endtask
