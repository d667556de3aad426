// rng_fold_bins: code lock on three components with the other three at length 0, from a fold RAM
// that starts at the bin limits, then three windows in lock without a saturated bin (0.4e6 clocks)

localparam real FOLD_ADC_LSB = 2500.0;
localparam real FOLD_NOISE_LSB = 40.0;
localparam real FOLD_OFFSET_HZ = 10.0e3;
localparam real FOLD_WIPE_AMP = 5000.0;
localparam int FOLD_SHIFT = 3;
localparam int FOLD_CLK_THR = 400_000;
localparam int FOLD_AMP_FLOOR = 640_000;
localparam int FOLD_LOCK_WINDOWS = 3;

// The fold RAM's power-up contents are arbitrary. Every word starts at a 24-bit bin limit, the
// signs alternating, so that one chip integral added to a bin that was not first written in its
// window saturates it.
task automatic fold_ram_preset();
  for (int a = 0; a < 512; a++)
    u_dut.g_pn_ranging.u_racq.u_fold_ram.g_macro.g_tile[0].g_512x32.u_macro.u_model.sram_cells[a] =
      ((a / 64 + a) % 2 == 0) ? 32'h007f_ffff : 32'h0080_0000;
endtask

// The composite period of 2, 3 and 5 is 30 chips, so the DLL's phases match the uplink at every
// 30th chip offset and one match is all that can be asked for.
task automatic fold_check_phases(input string what);
  logic [31:0] phase_a;
  logic [31:0] phase_b;
  logic [31:0] again;
  longint index_now;
  int match_count;
  longint r;
  for (int attempt = 0; attempt < 8; attempt++) begin
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_PHASE_A, phase_a);
    index_now = longint'($floor(code_phase));
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_PHASE_B, phase_b);
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_PHASE_A, again);
    if (again == phase_a) break;
  end
  match_count = 0;
  for (int offset = -4; offset <= RNG_CHIP_OFFSET_MAX; offset++) begin
    bit all_match;
    all_match = 1'b1;
    for (int k = 0; k < rng_ncomp; k++) begin
      r = (index_now - longint'(offset)) % longint'(rng_len[k]);
      if (r < 0) r = r + longint'(rng_len[k]);
      if (rng_phase_field(phase_a, phase_b, k) != int'(r)) all_match = 1'b0;
    end
    if (all_match) match_count++;
  end
  $display("%s: DLL phases %0d %0d %0d at uplink chip %0d, %0d offsets match", what,
           rng_phase_field(phase_a, phase_b, 0), rng_phase_field(phase_a, phase_b, 1),
           rng_phase_field(phase_a, phase_b, 2), index_now, match_count);
  check(match_count > 0, $sformatf("%s: every component phase matches the uplink code", what));
endtask

task automatic fold_check_clear(input string what);
  logic [31:0] flags;
  logic [31:0] state;
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_STATE, state);
  read_flags(flags);
  $display("%s: racq STATE 0x%08h FLAGS 0x%08h", what, state, flags);
  check(!state[RBX_RACQ_STATE_SAT], $sformatf("%s: racq STATE.SAT low", what));
  check(!flags[RBX_FLAG_RACQ_SAT], $sformatf("%s: FLAGS.RACQ_SAT low", what));
endtask

task automatic test_rng_fold_bins();
  cpll_setup_t setup;
  longint unsigned clocks;
  real amp;
  real noise;
  real cn0_dbhz;
  real prompt;
  rng_set_code(3, 2, 3, 5, 0, 0, 0, 1);
  rng_seq[0] = 64'h1;
  rng_seq[1] = 64'h3;
  rng_seq[2] = 64'h13;
  rng_rate_settings(2.0e6);
  set_watchdog(
      1_500_000 + rng_code_lock_clocks() +
               longint'(FOLD_LOCK_WINDOWS * rng_window * FS_HZ / rng_chip_rate));

  start_up();
  fold_ram_preset();
  amp = FOLD_ADC_LSB / 8191.0;
  noise = FOLD_NOISE_LSB / 8191.0;
  cn0_dbhz = 10.0 * $log10(amp * amp * FS_HZ / (4.0 * noise * noise));
  uplink_carrier(amp, FOLD_OFFSET_HZ, 0.0, cn0_dbhz);
  rng_uplink_code(rng_chip_rate);

  cfg_write(RBX_BLK_DDC, RBX_DDC_W_DC, 32'd10 << RBX_DDC_DC_SHIFT_LSB);
  cfg_write(RBX_BLK_DDC, RBX_DDC_W_CTRL,
            (32'd1 << RBX_DDC_CTRL_EN) | (32'd1 << RBX_DDC_CTRL_DC_EN));
  setup = cpll_default(FOLD_OFFSET_HZ);
  setup.lock_count = 1;
  setup.amp_floor = FOLD_AMP_FLOOR;
  cpll_write(setup);
  xnco_write(1'b1, 1'b1, RNG_M, RNG_N, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, RNG_DOWN_INDEX);
  rng_write_units(1'b1, rng_lock_thr_frac);

  // DLL levels and the fold shift for the lower wipe-off amplitude
  prompt = 4.0 * FOLD_WIPE_AMP * $sin(RNG_UP_INDEX) * 0.6;
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_AMP_FLOOR, 32'($rtoi(prompt / 4.0)));
  cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_LOCK_THR, 32'($rtoi(prompt * rng_lock_thr_frac)));
  cfg_write(RBX_BLK_RACQ, RBX_RACQ_W_CLK_THR, 32'(FOLD_CLK_THR));
  cfg_write(RBX_BLK_RACQ, RBX_RACQ_W_CTRL,
            (32'd1 << RBX_RACQ_CTRL_EN) | (32'(FOLD_SHIFT) << RBX_RACQ_CTRL_SHIFT_LSB));
  commit(
      (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD) |
             (1 << RBX_GRP_RDLL) | (1 << RBX_GRP_RACQ) | (1 << RBX_GRP_RGEN),
      4000);
  wait_lock(1_200_000, clocks);
  $display("carrier lock after %0d clocks", clocks);

  rng_wait_code_lock(rng_code_lock_clocks(), clocks);
  $display("code lock %0d clocks after carrier lock", clocks);
  fold_check_phases("at code lock");
  fold_check_clear("at code lock");
  clear_flags();

  for (int w = 1; w <= FOLD_LOCK_WINDOWS; w++) begin
    wait_clocks(longint'(rng_window * FS_HZ / rng_chip_rate));
    fold_check_clear($sformatf("%0d chips after code lock", w * rng_window));
  end
  fold_check_phases("in lock");
  rng_check_locked("in lock");
endtask
