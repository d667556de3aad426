// agc_step: 20 dB signal step, then compensation of the analog gain steps
// 1.7e5 clocks.

localparam real AGC_STEP_DB = 0.5;
localparam int AGC_VGA_DELAY = 20;
// VGA delay plus the DDC latency to the group-delay centre (114.5 clocks)
localparam int AGC_COMP_DELAY = AGC_VGA_DELAY + 115;
localparam real AGC_SETPOINT = 24.0;  // amplitude 4096
localparam int AGC_INIT_WORD = 128;
localparam real AGC_VGA_OFFSET_DB = -64.0;  // word 128 is 0 dB
localparam longint unsigned AGC_SETTLE_1DB_CLOCKS = 3_840;  // 60 us
localparam real AGC_FINAL_DB = 0.1;
localparam real AGC_COMP_STEP_DB = 0.1;

// log2 power of the last AGC window, in dB of amplitude from the setpoint
task automatic agc_power_error_db(output real error_db);
  logic [31:0] data;
  real log2_power;
  stat_read(RBX_BLK_AGC, RBX_AGC_S_POWER, data);
  log2_power = $itor($signed(data)) / 1024.0;
  error_db   = (log2_power - AGC_SETPOINT) * 10.0 * $log10(2.0);
endtask

task automatic test_agc_step();
  logic [RBX_GAIN_W-1:0] gain_before;
  logic [RBX_GAIN_W-1:0] gain_after;
  real error_db;
  real last_db;
  real worst_jump;
  longint unsigned step_cycle;
  longint unsigned settle_clocks;
  int word_changes;
  int comp_delay;
  comp_delay = AGC_COMP_DELAY;
  void'($value$plusargs("AGC_DELAY=%d", comp_delay));
  set_watchdog(1_000_000);
  start_up();
  u_adc.set_vga(AGC_STEP_DB, AGC_VGA_DELAY, 1.0, AGC_VGA_OFFSET_DB);
  uplink_carrier(0.05, 20.0e3, 0.0, 999.0);

  // 4 us windows, SHIFT 1, 12 dB fast attack at 4 full-scale clocks
  ddc_enable();
  agc_write(1'b1, AGC_STEP_DB, AGC_INIT_WORD, 5, 1, AGC_SETPOINT, comp_delay, 4, 12.0);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_AGC), 2000);
  wait_clocks(64_000);
  agc_power_error_db(error_db);
  check(error_db < AGC_FINAL_DB && -error_db < AGC_FINAL_DB, $sformatf(
        "AGC at the setpoint before the step (%.3f dB)", error_db));
  gain_before = agc_gain;

  // 20 dB up, which clips the ADC until the fast attack acts
  u_gen.set_carrier(0.5, 20.0e3, 0.0);
  step_cycle = cycle;
  settle_clocks = 0;
  forever begin
    agc_power_error_db(error_db);
    if (error_db < 1.0 && -error_db < 1.0 && cycle - step_cycle > 512) begin
      settle_clocks = cycle - step_cycle;
      break;
    end
    if (cycle - step_cycle > 64_000) break;
  end
  $display("AGC within 1 dB %0d clocks after the 20 dB step (limit %0d)", settle_clocks,
           AGC_SETTLE_1DB_CLOCKS);
  check(settle_clocks != 0 && settle_clocks <= AGC_SETTLE_1DB_CLOCKS,
        "settled within 1 dB in the specified time");
  wait_clocks(64_000);
  agc_power_error_db(error_db);
  gain_after = agc_gain;
  $display("agc_gain %0d -> %0d, final error %.3f dB", gain_before, gain_after, error_db);
  check(error_db < AGC_FINAL_DB && -error_db < AGC_FINAL_DB, $sformatf(
        "final AGC error %.3f dB", error_db));
  check($itor(gain_before) - $itor(gain_after) > 20.0 / AGC_STEP_DB - 3.0 && $itor(gain_before
        ) - $itor(gain_after) < 20.0 / AGC_STEP_DB + 3.0, "analog word moved by 20 dB");

  // 8-sample windows and a slow 6 dB ramp down: every analog step must be
  // met by the digital gain, so the window power never jumps
  agc_write(1'b1, AGC_STEP_DB, AGC_INIT_WORD, 3, 4, AGC_SETPOINT, comp_delay, 0, 12.0);
  commit(1 << RBX_GRP_AGC, 2000);
  wait_clocks(16_000);
  agc_power_error_db(last_db);
  worst_jump   = 0.0;
  word_changes = 0;
  for (int k = 0; k < 600; k++) begin
    logic [RBX_GAIN_W-1:0] word;
    word = agc_gain;
    u_gen.set_carrier(0.5 * (10.0 ** (-0.01 * k / 20.0)), 20.0e3, 0.0);
    for (int r = 0; r < 16; r++) begin
      real jump;
      agc_power_error_db(error_db);
      jump = error_db - last_db;
      if (jump < 0.0) jump = -jump;
      if (jump > worst_jump) worst_jump = jump;
      last_db = error_db;
    end
    if (agc_gain != word) word_changes++;
  end
  $display("6 dB ramp: %0d analog word changes, largest window-to-window power step %.3f dB",
           word_changes, worst_jump);
  check(word_changes >= 8, "the ramp moved the analog word");
  check(worst_jump < AGC_COMP_STEP_DB, $sformatf("downstream power step %.3f dB", worst_jump));
  check(u_adc.clip_count > 0, "the step drove the ADC into clipping");
endtask
