// Shared pieces of the full-length figure tests at the top level

// AGC in the loop: 0.5 dB VGA steps with word 128 at 0 dB, as in agc_step
localparam real FIG_AGC_STEP_DB = 0.5;
localparam int FIG_AGC_VGA_DELAY = 20;
localparam int FIG_AGC_DELAY = FIG_AGC_VGA_DELAY + 115;
localparam int FIG_AGC_INIT_WORD = 128;
localparam real FIG_AGC_VGA_OFFSET_DB = -64.0;
localparam int FIG_AGC_WINDOW = 10;
localparam int FIG_AGC_SHIFT = 3;
localparam longint unsigned FIG_AGC_SETTLE_CLOCKS = 640_000;  // 10 ms, 78 windows

// The setpoint lies about 1 dB above what the IF noise of these tests gives at 0 dB, so the
// loop moves the VGA word on its way there, and low enough that the noise seldom reaches full
// scale (4.6 standard deviations). The fast attack stays off, because a 12 dB attack on a
// noise peak would be a stimulus of its own.
localparam real FIG_AGC_SETPOINT = 22.5;

`include "rbx_ref_regs.vh"

// Receiver under measurement. Both antennas carry the same uplink, each with noise of its own.
// Channel 1 is measured in the two-channel build with the reference fixed on it, because the loop
// phase that the testbench reads is the reference's. Channel 0's receiver stays disabled then.
int fig_channel = 0;

task automatic fig_select(input int channel);
  fig_channel = channel;
  if (channel == 1 && CHANNELS != 2) fail("channel 1 is measured in the two-channel build only");
  if (channel == 1) begin
    rx_page = 1'b0;
    reg_write(u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY),
              32'(RBX_REF_MODE_CH1) << RBX_REF_POLICY_MODE_LSB);
    commit(RBX_GRP_N'(1) << RBX_GRP_REF, 100);
    rx_page = 1'b1;
    phase_from_channel1 = 1'b1;
  end
endtask

function automatic bit fig_locked();
  if (fig_channel == 0) return carrier_locked();
  return u_dut.rx1_cpll_lock === 1'b1 && u_dut.ref_sel === 1'b1;
endfunction

task automatic fig_wait_lock(input longint unsigned max_clocks, output longint unsigned clocks);
  longint unsigned start;
  if (fig_channel == 0) begin
    wait_lock(max_clocks, clocks);
    return;
  end
  start = cycle;
  while (!fig_locked()) begin
    @(posedge clk);
    if (cycle - start > max_clocks)
      fail($sformatf("no carrier lock on channel 1 within %0d clocks", max_clocks));
  end
  clocks = cycle - start;
endtask

function automatic int unsigned fig_clips();
  return (fig_channel == 0) ? u_adc.clip_count : u_adc1.clip_count;
endfunction

task automatic fig_clear_clips();
  if (fig_channel == 0) u_adc.clear_counts();
  else u_adc1.clear_counts();
endtask

// Linear gain from the ADC input to the AGC output, from the gain word through the VGA model and
// the digital gain in use.
task automatic fig_agc_gain(output real gain);
  logic [31:0] digital;
  stat_read(RBX_BLK_AGC, RBX_AGC_S_DIGITAL_GAIN, digital);
  if (fig_channel == 0)
    gain = (10.0 ** (u_adc.gain_word_db(agc_gain) / 20.0)) *
        (2.0 ** ($itor($signed(digital)) / 65536.0));
  else
    gain = (10.0 ** (u_adc1.gain_word_db(agc1_gain) / 20.0)) *
        (2.0 ** ($itor($signed(digital)) / 65536.0));
endtask

// DDC and AGC on, settled at the setpoint
task automatic fig_agc_up(output real gain);
  logic [31:0] power;
  logic [31:0] state;
  if (fig_channel == 0)
    u_adc.set_vga(FIG_AGC_STEP_DB, FIG_AGC_VGA_DELAY, 1.0, FIG_AGC_VGA_OFFSET_DB);
  else
    u_adc1.set_vga(FIG_AGC_STEP_DB, FIG_AGC_VGA_DELAY, 1.0, FIG_AGC_VGA_OFFSET_DB);
  ddc_enable();
  agc_write(1'b1, FIG_AGC_STEP_DB, FIG_AGC_INIT_WORD, FIG_AGC_WINDOW, FIG_AGC_SHIFT,
            FIG_AGC_SETPOINT, FIG_AGC_DELAY, 0, 12.0);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_AGC), 2000);
  wait_clocks(FIG_AGC_SETTLE_CLOCKS);
  stat_read(RBX_BLK_AGC, RBX_AGC_S_POWER, power);
  stat_read(RBX_BLK_AGC, RBX_AGC_S_STATE, state);
  fig_agc_gain(gain);
  $display("AGC: word %0d, gain %.3f dB, window power %.3f (setpoint %.3f)",
           fig_channel == 0 ? agc_gain : agc1_gain,
           20.0 * $log10(gain), $itor($signed(power)) / 1024.0, FIG_AGC_SETPOINT);
  check(state[8], "AGC loop running");
  check($itor($signed(power)) / 1024.0 - FIG_AGC_SETPOINT < 0.2 && FIG_AGC_SETPOINT - $itor(
        $signed(power)) / 1024.0 < 0.2, "AGC at its setpoint before the loops start");
endtask

// Running sums for the RMS of a residual about its mean and about its least-squares line
typedef struct {
  longint n;
  real t0;
  real st;
  real stt;
  real sx;
  real sxx;
  real stx;
  real low;
  real high;
} trend_t;

function automatic trend_t trend_empty(input real t0);
  trend_t s;
  s.n = 0;
  s.t0 = t0;
  s.st = 0.0;
  s.stt = 0.0;
  s.sx = 0.0;
  s.sxx = 0.0;
  s.stx = 0.0;
  s.low = 1.0e300;
  s.high = -1.0e300;
  return s;
endfunction

function automatic trend_t trend_add(input trend_t s, input real t, input real x);
  trend_t r;
  real u;
  r = s;
  u = t - s.t0;
  r.n++;
  r.st += u;
  r.stt += u * u;
  r.sx += x;
  r.sxx += x * x;
  r.stx += u * x;
  if (x < r.low) r.low = x;
  if (x > r.high) r.high = x;
  return r;
endfunction

function automatic real trend_rms_mean(input trend_t s);
  real m;
  if (s.n < 2) return 0.0;
  m = s.sx / s.n;
  return $sqrt((s.sxx / s.n - m * m) > 0.0 ? (s.sxx / s.n - m * m) : 0.0);
endfunction

function automatic real trend_rms_line(input trend_t s);
  real ctt;
  real cxx;
  real ctx;
  real residual;
  if (s.n < 3) return 0.0;
  ctt = s.stt - s.st * s.st / s.n;
  cxx = s.sxx - s.sx * s.sx / s.n;
  ctx = s.stx - s.st * s.sx / s.n;
  residual = (ctt > 0.0) ? cxx - ctx * ctx / ctt : cxx;
  return $sqrt((residual > 0.0 ? residual : 0.0) / s.n);
endfunction

function automatic real trend_slope(input trend_t s);
  real ctt;
  ctt = s.stt - s.st * s.st / s.n;
  return (ctt > 0.0) ? (s.stx - s.st * s.sx / s.n) / ctt : 0.0;
endfunction
