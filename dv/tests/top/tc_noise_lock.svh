// tc_noise_lock_s*: bit lock on a bare carrier in noise under the acquisition DTTL, and the setup
// and hold of tc_bit at every rise of tc_clk while bit lock is high (_ch1_ on channel 1)
// 4.2e6 clocks from the commit of the telecommand group, after carrier lock.

// a carrier at 300 LSB in 1481 LSB rms of white noise, where a command at 1 rad would give 9 dB
// Eb/N0 at 32 kbit/s
localparam real TC_NOISE_AMP_LSB = 300.0;
localparam real TC_NOISE_RMS_LSB = 1481.0;
localparam int TC_NOISE_CPLL_FLOOR = 53760;
localparam longint unsigned TC_NOISE_CLOCKS = 4_200_000;

int tc_noise_channel;

function automatic bit tc_noise_point(input string name);
  if (name.len() > 15 && name.substr(0, 14) == "tc_noise_lock_s") begin
    tc_noise_channel = 0;
    return 1'b1;
  end
  if (name.len() > 19 && name.substr(0, 18) == "tc_noise_lock_ch1_s") begin
    tc_noise_channel = 1;
    return 1'b1;
  end
  return 1'b0;
endfunction

// symbol word in use of the channel, as a multiple of SYM_FREQ
function automatic real tc_noise_word_ratio(input int channel);
  int slot;
  slot = (channel == 0) ? u_dut.u_tc_serial_chk.tap_slot : u_dut.u_tc1_serial_chk.tap_slot;
  if (slot < 0) return 0.0;
  return $itor(rbx_tc_word_pkg::slot_word[slot]) / $itor(TC_ACQ_SYM_WORD);
endfunction

task automatic test_tc_noise_lock(input int channel);
  int seed;
  logic [63:0] draw;
  real cn0;
  real offset_hz;
  longint unsigned clocks;
  longint unsigned start;
  longint setup_min;
  longint hold_min;
  longint change_at;
  longint rise_at;
  longint lock_at;
  longint first_lock;
  longint lock_clocks;
  longint shortest_setup;
  longint shortest_hold;
  int windows;
  int rises;
  bit hold_watch;
  logic bit_last;
  logic clk_last;
  logic lock_last;
  string fault;
  int serial_base;
  logic [31:0] bits;

  seed = 1;
  void'($value$plusargs("TC_NOISE_SEED=%d", seed));
  if (channel == 1 && CHANNELS != 2) fail("channel 1 runs in the two-channel build only");
  set_watchdog(TC_CARRIER_LOCK_MAX + TC_NOISE_CLOCKS + 100_000);
  start_up();
  u_gen.set_seed(seed);
  draw = u_gen.splitmix64(64'(seed));
  offset_hz = 1.0e3 * ($itor(draw % 64'd81) - 40.0);

  // carrier, then the acquisition group with LOCK_WIN 0 and LOSS_CNT 16
  rx_page = channel[0];
  tc_bare_carrier(offset_hz, TC_NOISE_AMP_LSB, TC_NOISE_RMS_LSB, TC_NOISE_CPLL_FLOOR, cn0);
  if (channel == 0) begin
    wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  end else begin
    start = cycle;
    while (u_dut.rx1_cpll_lock !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > TC_CARRIER_LOCK_MAX)
        fail($sformatf("no carrier lock on channel 1 within %0d clocks", TC_CARRIER_LOCK_MAX));
    end
    clocks = cycle - start;
  end
  $display("seed %0d: carrier %.0f Hz from fs/4, C/N0 %.2f dBHz, carrier lock after %0d clocks",
           seed, offset_hz, cn0, clocks);
  tc_acq_group_write(0, 1'b1);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_CTRL,
            (32'd1 << RBX_TCD_CTRL_EN) | (32'd4 << RBX_TCD_CTRL_LOCK_CNT_LSB) |
            (32'd16 << RBX_TCD_CTRL_LOSS_CNT_LSB) | (32'd6 << RBX_TCD_CTRL_AMP_SHIFT_LSB));
  if (channel == 0) begin
    u_tc.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
    u_tc.content_check = 1'b0;
  end else begin
    u_tc1.set_bit_period(u_ref.tc_bit_clocks(32.0e3));
    u_tc1.content_check = 1'b0;
  end
  commit(1 << RBX_GRP_TCD, 2000);
  rx_page = 1'b0;
  serial_base = (channel == 0) ? u_tc.serial_bits.size() : u_tc1.serial_bits.size();

  // 115/128 and 123/128 of half a symbol of SYM_FREQ, rounded up
  setup_min = longint'(((64'd115 << 32) + 64'(TC_ACQ_SYM_WORD) - 1) / 64'(TC_ACQ_SYM_WORD));
  hold_min  = longint'(((64'd123 << 32) + 64'(TC_ACQ_SYM_WORD) - 1) / 64'(TC_ACQ_SYM_WORD));

  // every rise under bit lock, and the next change of tc_bit after it
  start = cycle;
  windows = 0;
  rises = 0;
  first_lock = -1;
  lock_at = -1;
  lock_clocks = 0;
  shortest_setup = -1;
  shortest_hold = -1;
  change_at = -1;
  rise_at = -1;
  hold_watch = 1'b0;
  fault = "";
  bit_last = (channel == 0) ? tc_bit : tc1_bit;
  clk_last = (channel == 0) ? tc_clk : tc1_clk;
  lock_last = (channel == 0) ? tc_lock : tc1_lock;
  while (cycle - start < TC_NOISE_CLOCKS && fault == "") begin
    logic serial_bit;
    logic serial_clk;
    logic lock;
    @(posedge clk);
    serial_bit = (channel == 0) ? tc_bit : tc1_bit;
    serial_clk = (channel == 0) ? tc_clk : tc1_clk;
    lock = (channel == 0) ? tc_lock : tc1_lock;

    if (lock === 1'b1 && lock_last !== 1'b1) begin
      windows++;
      lock_at = cycle;
      if (first_lock < 0) first_lock = cycle - start;
    end
    if (lock === 1'b1) lock_clocks++;

    if (serial_bit !== bit_last) begin
      if (hold_watch) begin
        longint hold;
        hold = cycle - rise_at;
        if (shortest_hold < 0 || hold < shortest_hold) shortest_hold = hold;
        if (hold < hold_min)
          fault = $sformatf(
              "tc_bit changed %0d clocks after the rise at clock %0d, %0d needed", hold,
              rise_at - start, hold_min);
        hold_watch = 1'b0;
      end
      change_at = cycle;
    end

    if (serial_clk === 1'b1 && clk_last !== 1'b1 && lock === 1'b1) begin
      rises++;
      if (change_at >= 0) begin
        longint setup;
        setup = cycle - change_at;
        if (shortest_setup < 0 || setup < shortest_setup) shortest_setup = setup;
        if (setup < setup_min)
          fault = $sformatf(
              "rise at clock %0d, %0d clocks into lock window %0d: tc_bit stable %0d clocks before it, %0d needed, symbol word %.3f x SYM_FREQ",
              cycle - start, cycle - lock_at, windows, setup, setup_min,
              tc_noise_word_ratio(channel));
      end
      rise_at = cycle;
      hold_watch = 1'b1;
    end

    bit_last = serial_bit;
    clk_last = serial_clk;
    lock_last = lock;
  end

  $display("%0d bit lock windows, the first %0d clocks after the commit, %0d clocks under lock",
           windows, first_lock, lock_clocks);
  $display("%0d rises under lock, shortest setup %0d clocks (%0d needed), shortest hold %0d (%0d)",
           rises, shortest_setup, setup_min, shortest_hold, hold_min);
  if (fault != "") begin
    // a clock for the serial checker to report the same rise
    @(posedge clk);
    fail(fault);
  end
  check(windows > 0, "bit lock never rose on the noise, so the run proves nothing");

  // A bit that the serial stage turns away enters neither output nor BITS. The last bit that
  // entered rises within a symbol, or within two after bit lock fell.
  if (channel == 0 ? tc_lock === 1'b1 : tc1_lock === 1'b1) begin
    if (channel == 0) @(posedge tc_clk);
    else @(posedge tc1_clk);
    wait_clocks(2);
  end else begin
    wait_clocks(2 * longint'(u_ref.tc_bit_clocks(32.0e3)) + 16);
  end
  rx_page = channel[0];
  stat_read(RBX_BLK_TCD, RBX_TCD_S_BITS, bits);
  rx_page = 1'b0;
  if (channel == 0) begin
    tc_drain(1000);
    u_tc.compare_all();
    $display("BITS %0d, %0d serial bits, %0d beats", bits, u_tc.serial_bits.size() - serial_base,
             u_tc.beat_bits.size());
    check(bits == 32'(u_tc.serial_bits.size() - serial_base), "BITS counts the serial bits");
    check(u_tc.stream_errors == 0 && u_tc.stream_drops == 0, "every beat is a serial bit, in order");
  end else begin
    u_tc1.set_ready_percent(100);
    wait_clocks(100);
    u_tc1.compare_all();
    $display("BITS %0d, %0d serial bits, %0d beats", bits, u_tc1.serial_bits.size() - serial_base,
             u_tc1.beat_bits.size());
    check(tc1_tvalid === 1'b0, "stream of channel 1 drained");
    check(bits == 32'(u_tc1.serial_bits.size() - serial_base), "BITS counts the serial bits");
    check(u_tc1.stream_errors == 0 && u_tc1.stream_drops == 0,
          "every beat is a serial bit, in order");
  end
endtask
