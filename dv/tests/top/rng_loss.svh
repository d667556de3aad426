// rng_loss: the uplink ranging goes away and comes back
// 0.81 M clocks.

localparam real RNG_MUTE_FRACTION = 0.01;

// The DAC monitor averages 16 clocks, which rounds the chip edges and takes about 15 % of the
// power at 2 Mchip/s, so the presence check only asks for 60 %.
localparam real RNG_PRESENT_FRACTION = 0.6;

task automatic test_rng_loss();
  longint unsigned lock_clocks;
  longint unsigned start;
  logic [31:0] flags;
  logic [31:0] state;
  real power_on;
  real power_off;
  real power_back;
  real expected;
  rng_set_code(6, 2, 7, 11, 15, 19, 23, 2);
  rng_rate_settings(2.0e6);
  set_watchdog(1_400_000 + 2 * rng_code_lock_clocks() + 400_000);
  rng_start(100.0e3, 80.0, 1'b1);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  wait_clocks(rng_settle_clocks());
  clear_flags();
  reg_write(RBX_SYS_IRQ_EN, 32'd1 << RBX_FLAG_RDLL_LOSS);

  // a +-1 code at the downlink index, against the code variance over the same chips
  expected = RNG_DOWN_INDEX * RNG_DOWN_INDEX;
  rng_downlink_power(65536, power_on);
  power_on = power_on / rng_code_variance();
  $display("ranging on: downlink power %.4f rad^2 (index squared %.4f)", power_on, expected);
  check(power_on > RNG_PRESENT_FRACTION * expected && power_on < 1.2 * expected,
        "downlink carries the ranging code");

  // uplink ranging removed, chips keep counting in the generator
  u_gen.set_ranging(0.0, rng_chip_rate, 0);
  start = cycle;
  forever begin
    read_flags(flags);
    if (flags[RBX_FLAG_RDLL_LOSS]) break;
    if (cycle - start > rng_code_lock_clocks())
      fail("no RDLL_LOSS flag after the ranging went away");
    wait_clocks(256);
  end
  $display("loss of code lock flagged %0d clocks after the uplink ranging went away",
           cycle - start);
  wait_clocks(2);
  check(irq === 1'b1, "irq raised by the loss of code lock");
  stat_read(RBX_BLK_RDLL, RBX_RDLL_S_STATE, state);
  check(!rng_code_locked_word(state), "code lock low after the loss");

  // the gate and the modulator latency are a few tens of clocks
  wait_clocks(64);
  rng_downlink_power(65536, power_off);
  $display("ranging lost: downlink power %.3e rad^2", power_off);
  check(power_off < RNG_MUTE_FRACTION * power_on, "ranging modulation muted");
  check(carrier_locked(), "carrier lock held while ranging was absent");

  // uplink ranging back
  clear_flags();
  u_gen.set_ranging(RNG_UP_INDEX, rng_chip_rate, 0);
  rng_wait_code_lock(rng_code_lock_clocks(), lock_clocks);
  $display("code lock back %0d clocks after the uplink ranging returned", lock_clocks);
  read_flags(flags);
  check(flags[RBX_FLAG_RDLL_LOCK], "RDLL_LOCK flag on the return");
  wait_clocks(rng_settle_clocks());
  rng_downlink_power(65536, power_back);
  power_back = power_back / rng_code_variance();
  $display("ranging back: downlink power %.4f rad^2", power_back);
  check(power_back > RNG_PRESENT_FRACTION * expected && power_back < 1.2 * expected,
        "downlink ranging back");
endtask
