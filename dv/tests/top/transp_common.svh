// Ranging start-up of the transparent build, and the delay measurement that the switch tests share

`ifndef RBX_RNG_TESTS
`include "rng_common.svh"
`endif

// nominal turnaround delay of the transparent build, from the interface specification
localparam real TRANSP_NOMINAL_CLOCKS = 592.5;

// GAIN puts the 0.7 rad uplink code at 456 LSB of rng_data. Twice that reached the limit at
// +-200 kHz, where the phase at lock, the filter's overshoot and the code add up.
localparam int TRANSP_GAIN = 1024;

// lengths: settling after lock covers the gate, the filter span and the monitor
localparam longint TRANSP_SETTLE_CLOCKS = 4096;

// The carrier loop's phase error passes into the downlink with the ranging signal, so the
// measurements wait for the tracking set, reached after SETTLE time constants of the pull-in set,
// and then for the tracking set's own ringing to decay.
localparam int TRANSP_HANDOVER_SETTLE = 16;
localparam longint TRANSP_HANDOVER_CLOCKS = 1_200_000;
longint transp_track_settle = 320_000;
real transp_track_bl_hz = 300.0;
longint transp_handover_clocks = TRANSP_HANDOVER_CLOCKS;

// The carrier loop follows the low-frequency part of the ranging modulation and turns it around
// with the code, which advances the delay in proportion to its bandwidth over the chip rate
// squared. Below 300 kchip/s the tracking set is 50 Hz, reached through 800 Hz and 200 Hz steps
// about 5.8 M clocks after lock.
task automatic transp_loop_settings(input real chip_rate);
  if (chip_rate < 300.0e3) begin
    transp_track_bl_hz = 50.0;
    transp_handover_clocks = 8_000_000;
    transp_track_settle = 1_920_000;
  end else begin
    transp_track_bl_hz = 300.0;
    transp_handover_clocks = TRANSP_HANDOVER_CLOCKS;
    transp_track_settle = 320_000;
  end
endtask
localparam int TRANSP_RECORD_CHIPS = 256;
localparam int TRANSP_RECORD_MIN = 131072;
localparam int TRANSP_SEGMENTS = 8;

function automatic int transp_record_clocks();
  int clocks;
  clocks = $rtoi(TRANSP_RECORD_CHIPS * FS_HZ / rng_chip_rate);
  if (clocks < TRANSP_RECORD_MIN) clocks = TRANSP_RECORD_MIN;
  return clocks + RNG_LAG_MAX + RNG_LAG_MARGIN;
endfunction

task automatic transp_rgen_write(input bit enable, input int gain);
  cfg_write(RBX_BLK_RGEN, RBX_RGEN_W_GAIN, 32'(gain) << RBX_RGEN_GAIN_LSB);
  cfg_write(RBX_BLK_RGEN, RBX_RGEN_W_CTRL, 32'(enable) << RBX_RGEN_CTRL_EN);
endtask

// Carrier, coherent downlink with the turnaround on, from reset, to carrier lock. The uplink code
// is whatever rng_set_code and rng_rate_settings chose, and is left off without ranging_on.
task automatic transp_start(input real doppler_hz, input bit ranging_on, input real down_index);
  cpll_setup_t setup;
  longint unsigned lock_clocks;
  rng_nominal_clocks = TRANSP_NOMINAL_CLOCKS;
  void'($value$plusargs("RNG_NOMINAL=%f", rng_nominal_clocks));
  start_up();
  uplink_carrier(RNG_CARRIER_AMP, doppler_hz, 0.0, 999.0);
  if (ranging_on) rng_uplink_code(rng_chip_rate);
  ddc_enable();
  setup = cpll_default(doppler_hz + 100.0);
  setup.track_bl_hz = transp_track_bl_hz;
  void'($value$plusargs("TRANSP_TRACK_BL=%f", setup.track_bl_hz));
  setup.track_d = 6;
  cpll_write(setup);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER, 32'(TRANSP_HANDOVER_SETTLE) << RBX_CPLL_SETTLE_LSB);
  xnco_write(1'b1, 1'b1, RNG_M, RNG_N, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, down_index);
  transp_rgen_write(1'b1, TRANSP_GAIN);
  commit(
      (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD) |
             (1 << RBX_GRP_RGEN),
      4000);
  wait_lock(1_200_000, lock_clocks);
  $display("carrier lock after %0d clocks", lock_clocks);
  transp_wait_track_set(transp_handover_clocks);
  void'($value$plusargs("TRANSP_TRACK_SETTLE=%d", transp_track_settle));
  wait_clocks(transp_track_settle);
endtask

task automatic transp_wait_track_set(input longint unsigned max_clocks);
  logic [31:0] state;
  longint unsigned start;
  start = cycle;
  forever begin
    stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
    if (state[RBX_CPLL_STATE_TRACK_SET]) break;
    if (cycle - start > max_clocks)
      fail($sformatf("tracking set not reached within %0d clocks of lock (STATE 0x%08h)",
                     max_clocks, state));
    wait_clocks(256);
  end
  $display("tracking set %0d clocks after lock", cycle - start);
endtask

task automatic transp_check_running(input string what);
  logic [31:0] state;
  stat_read(RBX_BLK_RGEN, RBX_RGEN_S_STATE, state);
  check(state[RBX_RGEN_STATE_EN] && state[RBX_RGEN_STATE_GATE] && !state[RBX_RGEN_STATE_SAT],
        $sformatf("%s: rgen STATE 0x%08h (EN and gate set, no SAT)", what, state));
  check(carrier_locked(), $sformatf("%s: carrier lock held", what));
endtask

// a lost carrier lock closes the turnaround's gate, so every loss is reported
always @(negedge u_dut.cpll_lock) if (cycle > 0) $display("carrier lock lost at cycle %0d", cycle);

// Carrier loop phase error over each recording. In this build it reaches the downlink with the
// ranging signal, so it is printed with every delay.
stats_t transp_loop_error;
always @(negedge clk) if (rng_rec_on) transp_loop_error = stats_add(transp_loop_error, phase_error_cycles);

// Mean delay of one recording against the nominal. A periodic code only fixes the delay modulo
// its period, so with period_clocks above zero the difference is taken modulo the period.
task automatic transp_measure_delay(input real period_clocks, input string what,
                                    output real delay_ns);
  real spread_ns;
  real diff_ns;
  real period_ns;
  transp_loop_error = stats_empty();
  rng_measure_delay(transp_record_clocks(), TRANSP_SEGMENTS, delay_ns, spread_ns);
  diff_ns = delay_ns - rng_nominal_clocks * RNG_CLOCK_NS;
  if (period_clocks > 0.0) begin
    period_ns = period_clocks * RNG_CLOCK_NS;
    diff_ns = diff_ns - period_ns * $floor(diff_ns / period_ns + 0.5);
    delay_ns = rng_nominal_clocks * RNG_CLOCK_NS + diff_ns;
  end
  $display("RNG_RESULT %s %s: delay %.3f ns (%.3f clocks), nominal %.3f ns, spread %.3f ns", test_name,
           what, delay_ns, delay_ns / RNG_CLOCK_NS, rng_nominal_clocks * RNG_CLOCK_NS, spread_ns);
  $display("RNG_RESULT %s %s: carrier phase error %.4f to %.4f cycle, rms about the mean %.4f",
           test_name, what, transp_loop_error.low, transp_loop_error.high,
           stats_rms_about_mean(transp_loop_error));
  rng_check_nominal(delay_ns, what);
endtask
