// rng_code_acq, rng_wrap: code acquisition, every component phase against the uplink generator
// rng_noise: code acquisition on noise alone reports failure
// Lengths in clocks: rng_code_acq 0.49 M, rng_wrap 0.38 M, rng_noise 0.62 M.

localparam int RNG_CHIP_OFFSET_MAX = 96;

// DLL generator phase of component k from the PHASE_A and PHASE_B words
function automatic int rng_phase_field(input logic [31:0] phase_a, input logic [31:0] phase_b,
                                       input int k);
  if (k < 4) return int'(phase_a[8*k+:6]);
  return int'(phase_b[8*(k-4)+:6]);
endfunction

// The DLL runs the receive delay behind the uplink at the ADC, so its phases must equal the
// generator's for one chip offset, the same for every component.
task automatic rng_check_phases(input string what);
  logic [31:0] phase_a;
  logic [31:0] phase_b;
  logic [31:0] again;
  longint index_now;
  int match_count;
  int offset_found;
  bit all_match;
  longint r;
  for (int attempt = 0; attempt < 8; attempt++) begin
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_PHASE_A, phase_a);
    index_now = longint'($floor(code_phase));
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_PHASE_B, phase_b);
    stat_read(RBX_BLK_RDLL, RBX_RDLL_S_PHASE_A, again);
    if (again == phase_a) break;
  end
  match_count  = 0;
  offset_found = -1;
  for (int offset = -4; offset <= RNG_CHIP_OFFSET_MAX; offset++) begin
    all_match = 1'b1;
    for (int k = 0; k < rng_ncomp; k++) begin
      r = (index_now - longint'(offset)) % longint'(rng_len[k]);
      if (r < 0) r = r + longint'(rng_len[k]);
      if (rng_phase_field(phase_a, phase_b, k) != int'(r)) all_match = 1'b0;
    end
    if (all_match) begin
      match_count++;
      offset_found = offset;
    end
  end
  $display(
      "%s: DLL phases %0d %0d %0d %0d %0d %0d, uplink chip %0d, offset %0d chips (%0d match_count)",
      what, rng_phase_field(phase_a, phase_b, 0), rng_phase_field(phase_a, phase_b, 1),
      rng_phase_field(phase_a, phase_b, 2), rng_phase_field(phase_a, phase_b, 3), rng_phase_field(
      phase_a, phase_b, 4), rng_phase_field(phase_a, phase_b, 5), index_now, offset_found,
      match_count);
  check(match_count == 1, $sformatf("%s: every component phase match_count the uplink code", what));
endtask

task automatic rng_check_acq_status(input string what);
  logic [31:0] state;
  logic [31:0] counts;
  logic [31:0] flags;
  logic [31:0] offset_a;
  logic [31:0] offset_b;
  logic [ 5:0] expected_pass;
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_STATE, state);
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_COUNTS, counts);
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_OFFSET_A, offset_a);
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_OFFSET_B, offset_b);
  read_flags(flags);
  expected_pass = 6'((1 << rng_ncomp) - 1);
  $display("%s: racq STATE 0x%08h COUNTS 0x%08h OFFSET 0x%08h 0x%08h FLAGS 0x%08h", what, state,
           counts, offset_a, offset_b, flags);
  check(state[RBX_RACQ_STATE_OK], $sformatf("%s: last window passed", what));
  check((state[RBX_RACQ_STATE_PASS_LSB+:6] & expected_pass) == expected_pass, $sformatf(
        "%s: every component passed (0x%02h)", what, state[RBX_RACQ_STATE_PASS_LSB+:6]));
  check(!state[RBX_RACQ_STATE_SAT], $sformatf("%s: no fold bin saturated", what));
  check(flags[RBX_FLAG_RACQ_DONE], $sformatf("%s: RACQ_DONE flag", what));
  check(flags[RBX_FLAG_RDLL_LOCK], $sformatf("%s: RDLL_LOCK flag", what));
  check(counts[15:0] != 16'd0, $sformatf("%s: windows counted", what));
endtask

task automatic rng_acquire_and_check(input string what);
  longint unsigned lock_clocks;
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("%s: code lock %0d clocks after carrier lock", what, lock_clocks);
  rng_check_phases(what);
  rng_check_acq_status(what);

  // tracking windows confirm the phases
  wait_clocks(longint'(2.5 * rng_window * FS_HZ / rng_chip_rate));
  rng_check_phases({what, ", two windows later"});
  rng_check_locked({what, ", two windows later"});
endtask

task automatic test_rng_code_acq();
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  set_watchdog(1_400_000 + rng_code_lock_clocks() + longint'(3.0 * rng_window * 32.0) + 50_000);
  rng_start(25.0e3, 70.0, 1'b1);
  clear_flags();
  rng_acquire_and_check("six components");
endtask

// The composite period of 2, 3, 5 and 7 is 210 chips, so a window of 1000 chips wraps it
// four times.
task automatic test_rng_wrap();
  rng_set_code(4, 2, 3, 5, 7, 0, 0, 2);
  rng_rate_settings(2.0e6);
  rng_window = 1000;
  set_watchdog(1_400_000 + rng_code_lock_clocks() + longint'(3.0 * rng_window * 32.0) + 50_000);
  rng_start(-40.0e3, 70.0, 1'b1);
  clear_flags();
  rng_acquire_and_check("short composite");
endtask

// Carrier only: Q holds noise. The strong-prompt threshold is zero, so the DLL hands over to code
// acquisition at once, and every window must fail.
task automatic test_rng_noise();
  logic [31:0] flags;
  logic [31:0] state;
  logic [31:0] racq_state;
  logic [31:0] counts;
  real power;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  rng_lock_thr_frac = 0.0;
  set_watchdog(1_400_000 + longint'(5.0 * rng_window * 32.0) + 100_000);
  rng_start(10.0e3, 70.0, 1'b0);
  clear_flags();
  wait_clocks(longint'(4.5 * rng_window * FS_HZ / rng_chip_rate));

  read_flags(flags);
  stat_read(RBX_BLK_RDLL, RBX_RDLL_S_STATE, state);
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_STATE, racq_state);
  stat_read(RBX_BLK_RACQ, RBX_RACQ_S_COUNTS, counts);
  $display("noise: FLAGS 0x%08h DLL STATE 0x%08h racq STATE 0x%08h COUNTS 0x%08h", flags, state,
           racq_state, counts);
  check(flags[RBX_FLAG_RACQ_FAIL], "RACQ_FAIL flag on noise");
  check(!flags[RBX_FLAG_RACQ_DONE], "no RACQ_DONE on noise");
  check(!flags[RBX_FLAG_RDLL_LOCK], "no code lock on noise");
  check(!rng_code_locked_word(state), "DLL not locked on noise");
  check(state[RBX_RDLL_STATE_LSB+:2] != RBX_RDLL_ST_TRACK, "DLL not in code tracking");
  check(counts[31:16] >= 16'd2, $sformatf("at least two failed windows (%0d)", counts[31:16]));
  check(!racq_state[RBX_RACQ_STATE_OK], "last window reported as failed");

  rng_downlink_power(65536, power);
  $display("noise: downlink ranging power %.3e rad^2", power);
  check(power < 1.0e-4, "no ranging on the downlink without code lock");
  check(carrier_locked(), "carrier lock held");
endtask
