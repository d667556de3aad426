// agc_constant: the total gain that a frozen loop starts at, against the dB-to-log2 constant and
// its rounding (4e3 clocks)

localparam int AGC_CONST_STEP = 16'h1758;
localparam int AGC_CONST_INIT = 200;
localparam int AGC_CONST_SETPOINT = 16'h5800;
localparam int AGC_CONST_DELAY = 135;
localparam int AGC_CONST_WAIT = 3_000;

task automatic test_agc_constant();
  logic [31:0] state;
  logic [31:0] total;
  longint expected;
  set_watchdog(100_000);
  start_up();

  // no signal is needed, because FREEZE holds the gain at its start
  ddc_enable();
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_LOOP,
            (32'd8 << RBX_AGC_LOOP_WINDOW_LSB) | (32'd1 << RBX_AGC_LOOP_SHIFT_LSB));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_SETPOINT, 32'(AGC_CONST_SETPOINT));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_STEP, 32'(AGC_CONST_STEP));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_INIT, 32'(AGC_CONST_INIT));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_DELAY, 32'(AGC_CONST_DELAY));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_CTRL,
            (32'd1 << RBX_AGC_CTRL_EN) | (32'd1 << RBX_AGC_CTRL_FREEZE));
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_AGC), 2000);
  wait_clocks(AGC_CONST_WAIT);

  stat_read(RBX_BLK_AGC, RBX_AGC_S_STATE, state);
  stat_read(RBX_BLK_AGC, RBX_AGC_S_TOTAL_GAIN, total);
  expected = u_ref.agc_start_gain(AGC_CONST_INIT, AGC_CONST_STEP);
  $display("STEP 0x%04h is %0d in log2 (constant %0d), TOTAL_GAIN %0d, %0d expected",
           AGC_CONST_STEP, u_ref.agc_db_to_log2(AGC_CONST_STEP, 12), u_ref.agc_log2_per_db(),
           $signed(total), expected);
  check(state[RBX_AGC_STATE_WORD_LSB+:8] == 8'(AGC_CONST_INIT), $sformatf(
        "AGC word %0d, INIT %0d", state[RBX_AGC_STATE_WORD_LSB+:8], AGC_CONST_INIT));
  check(longint'($signed(total)) == expected, $sformatf(
        "TOTAL_GAIN %0d, INIT x STEP in log2 is %0d", $signed(total), expected));
endtask
