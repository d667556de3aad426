// AGC and downlink modulator settings

localparam real NCO32_SCALE = 4294967296.0;

task automatic agc_write(input bit enable, input real step_db, input int initial_word,
                         input int window, input int shift, input real setpoint_log2,
                         input int delay, input int fs_threshold, input real attack_db);
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_LOOP,
            (32'(window) << RBX_AGC_LOOP_WINDOW_LSB) | (32'(shift) << RBX_AGC_LOOP_SHIFT_LSB));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_SETPOINT, 32'($rtoi($floor(setpoint_log2 * 1024.0 + 0.5))));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_STEP, 32'($rtoi($floor(step_db * 4096.0 + 0.5))));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_INIT, 32'(initial_word));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_DELAY, 32'(delay));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_FS_THRESHOLD, 32'(fs_threshold));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_ATTACK, 32'($rtoi($floor(attack_db * 1024.0 + 0.5))));
  cfg_write(RBX_BLK_AGC, RBX_AGC_W_CTRL, 32'(enable) << RBX_AGC_CTRL_EN);
endtask

function automatic logic [31:0] rate_word32(input real hz);
  return 32'($rtoi($floor(hz / FS_HZ * NCO32_SCALE + 0.5)));
endfunction

function automatic logic [31:0] index_word(input real rad);
  return 32'($rtoi($floor(rad * 512.0 + 0.5)));
endfunction

// amplitude is the peak DAC code as a fraction of 8191
task automatic dlmod_write(input bit enable, input real amplitude, input real tm_index_rad,
                           input bit tm_subcarrier, input real tm_rate_hz, input real sc_hz,
                           input real rng_index_rad);
  bit tm_on;
  bit rng_on;
  tm_on  = tm_index_rad > 0.0;
  rng_on = rng_index_rad > 0.0;
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_RNG_INDEX, index_word(rng_index_rad));
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_TM_INDEX, index_word(tm_index_rad));
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_TM_BIT_FREQ, rate_word32(tm_rate_hz));
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_TM_SC_FREQ, rate_word32(sc_hz));
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_AMPLITUDE, 32'($rtoi($floor(amplitude * 8191.0 + 0.5))));
  cfg_write(RBX_BLK_DLMOD, RBX_DLMOD_W_CTRL,
            (32'(enable) << RBX_DLMOD_CTRL_EN) | (32'(tm_on) << RBX_DLMOD_CTRL_TM_EN) |
            (32'(tm_subcarrier) << RBX_DLMOD_CTRL_TM_SUBCARRIER) |
            (32'(rng_on) << RBX_DLMOD_CTRL_RNG_EN));
endtask
