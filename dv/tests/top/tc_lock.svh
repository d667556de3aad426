// tc_lock_bits_32k_s1 to _s8 and tc_lock_bits_1k_s1 to _s8: every bit under tc_lock,
// from the first, right at 12 dB from a random subcarrier and symbol phase at enable.
// tc_carrier_outage: the uplink carrier goes away while commands flow and comes back.
// Lengths: 2.4e6 to 3.4e6 clocks at 32 kbit/s, 1.1e7 to 1.9e7 at 1 kbit/s and 3.5e6 for the outage.

localparam real TC_LOCK_EBN0_DB = 12.0;

// Bit lock may wait for the DTTL to settle, which takes about 5 / B_L.
localparam real TC_LOCK_MAX_BL = 10.0;

int tc_lock_seed;
real tc_lock_rate;
real tc_lock_sc_hz;

function automatic bit tc_lock_point(input string name);
  for (int s = 1; s <= 8; s++) begin
    if (name == $sformatf("tc_lock_bits_32k_s%0d", s)) begin
      tc_lock_rate = 32.0e3;
      tc_lock_sc_hz = 64.0e3;
      tc_lock_seed = s;
      return 1'b1;
    end
    if (name == $sformatf("tc_lock_bits_1k_s%0d", s)) begin
      tc_lock_rate = 1.0e3;
      tc_lock_sc_hz = 16.0e3;
      tc_lock_seed = s;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// uniform in [0, 1) from a seed and a draw number, the same in every engine
function automatic real tc_lock_uniform(input int seed, input int draw);
  logic [63:0] x;
  x = u_gen.splitmix64(64'(seed) * 64'd1000 + 64'(draw));
  return $itor(x[63:11]) / (2.0 ** 53);
endfunction

// The recommended settings. Below 8 kbit/s the DTTL takes 0.5 percent of the bit rate rather
// than 0.1, as in the other tests, because 1 Hz at 1 kbit/s settles only after seconds.
function automatic tcd_setup_t tc_lock_setup(input real sc_hz, input real bit_rate);
  tcd_setup_t s;
  s = tcd_default(sc_hz, bit_rate);
  s.thr = 0.25;
  s.lock_win = 4;
  s.lock_cnt = 4;
  s.loss_cnt = 4;
  s.amp_shift = 6;
  return s;
endfunction

// ---------------------------------------------------------------------
// no bit enters the outputs without bit lock and carrier lock

// With TREADY always high, a bit decided in clock t is taken in clock t + 1. Bit lock falls in the
// clock after carrier lock, so a bit may enter in the first clock without carrier lock.
bit tc_entry_watch = 1'b0;
int unsigned tc_entry_errors = 0;
bit tc_lock_before = 1'b0;
bit tc_carrier_before = 1'b0;
bit tc_carrier_before2 = 1'b0;

always @(negedge clk) begin
  if (tc_entry_watch && tc_tvalid === 1'b1 && tc_tready === 1'b1 &&
      (!tc_lock_before || !tc_carrier_before2)) begin
    if (tc_entry_errors < 5)
      $display("bit taken at clock %0d, entered with tc_lock %0b and carrier lock %0b", cycle,
               tc_lock_before, tc_carrier_before2);
    tc_entry_errors++;
  end
  tc_carrier_before2 = tc_carrier_before;
  tc_carrier_before = carrier_locked();
  tc_lock_before = (tc_lock === 1'b1);
end

// ---------------------------------------------------------------------

task automatic test_tc_lock(input real bit_rate, input real sc_hz, input int seed);
  real amp;
  real cn0;
  real bit_clocks;
  real offset_hz;
  int bits;
  longint unsigned delay;
  longint unsigned clocks;
  longint unsigned lock_max;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  logic [31:0] events;

  bit_clocks = u_ref.tc_bit_clocks(bit_rate);
  bits = (bit_rate > 8.0e3) ? 1000 : 100;
  tc = tc_lock_setup(sc_hz, bit_rate);
  lock_max = 64'(TC_LOCK_MAX_BL / tc.dttl_bl_hz * FS_HZ);
  set_watchdog(64'(2_500_000.0 + 5.0 * bit_clocks) + lock_max + 64'(bits * 1.2 * bit_clocks));
  start_up();
  u_gen.set_seed(seed * 17 + int'(bit_rate));

  // Doppler from -60 to +60 kHz, which moves the bit rate and the subcarrier by up to 8 ppm
  offset_hz = 1.0e3 * $floor(120.0 * tc_lock_uniform(seed, 1) - 60.0);
  cn0 = u_ref.tc_cn0_for_ebn0(TC_LOCK_EBN0_DB, TC_INDEX_RAD, bit_rate);
  tc_uplink(offset_hz, 0.0, cn0, sc_hz, bit_rate, 0, amp);
  carrier = tc_cpll_setup(offset_hz + 100.0, amp);

  ddc_enable();
  cpll_write(carrier);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  $display("carrier lock after %0d clocks", clocks);

  // The demodulator starts both NCOs at phase zero, so a random start over four bits gives a
  // random symbol phase and, through the Doppler and the subcarrier cycles per bit, a random
  // subcarrier phase.
  delay = 64'(4.0 * bit_clocks * tc_lock_uniform(seed, 2));
  wait_clocks(delay);
  tcd_write(tc, 1'b1);
  u_tc.set_bit_period(bit_clocks);
  u_tc.set_ready_percent(100);
  u_tc.content_check = 1'b1;
  commit(1 << RBX_GRP_TCD, 2000);
  tc_serial_base = u_tc.serial_bits.size();
  $display("demodulator enabled %0d clocks after carrier lock, uplink at symbol phase %.3f and subcarrier phase %.3f",
           delay, u_gen.bit_phase, u_gen.sc_phase);
  tc_entry_watch = 1'b1;

  tc_wait_bit_lock(lock_max, clocks);
  $display("bit lock %0d clocks (%.1f symbols) after enable", clocks, $itor(clocks) / bit_clocks);
  tc_lock_watch = 1'b1;
  tc_wait_bits(bits, 64'(bits * 1.2 * bit_clocks) + 200_000);
  tc_lock_watch = 1'b0;
  tc_entry_watch = 1'b0;

  check(tc_lock_drops == 0, "bit lock held");
  check(carrier_locked(), "carrier lock held");
  check(u_tc.lock_count == 1, $sformatf("%0d bit locks seen by the decoder", u_tc.lock_count));
  check(tc_entry_errors == 0, $sformatf("%0d bits entered without bit lock", tc_entry_errors));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, events);
  check(events[15:0] == 16'h0001, $sformatf("EVENTS 0x%08h: one gain, no loss", events));
  tc_check_bits_word(bit_clocks);
  tc_drain(1000);
  tc_stream_checks(0);
  check(u_tc.serial_unchecked == 0, $sformatf("%0d bits unchecked", u_tc.serial_unchecked));
endtask

// ---------------------------------------------------------------------
// carrier outage while commands flow

localparam real TC_OUTAGE_RATE = 32.0e3;
localparam real TC_OUTAGE_SC_HZ = 64.0e3;
localparam real TC_OUTAGE_OFFSET_HZ = 30.0e3;
localparam longint unsigned TC_OUTAGE_UNLOCKED_CLOCKS = 640_000;
localparam longint unsigned TC_OUTAGE_CARRIER_LOSS_MAX = 1_200_000;
localparam longint unsigned TC_OUTAGE_SAMPLE_CLOCKS = 2048;

// While the carrier is unlocked both loops hold, so the words in use stand still. The subcarrier
// word carries the carrier aid, which moves by 9e-6 of the carrier loop's wander (below 0.1 Hz
// here), and the symbol word has no aid.
localparam real TC_OUTAGE_SC_HOLD_HZ = 0.5;
localparam real TC_OUTAGE_SYM_HOLD_HZ = 0.01;

typedef struct {
  int  n;
  real sc_low;
  real sc_high;
  real sym_low;
  real sym_high;
} tc_hold_t;

task automatic tc_hold_sample(inout tc_hold_t h);
  real sc_hz;
  real sym_hz;
  tc_read_hz(RBX_TCD_S_SC_FREQ_LO, sc_hz);
  tc_read_hz(RBX_TCD_S_SYM_FREQ_LO, sym_hz);
  if (h.n == 0) begin
    h.sc_low   = sc_hz;
    h.sc_high  = sc_hz;
    h.sym_low  = sym_hz;
    h.sym_high = sym_hz;
  end
  if (sc_hz < h.sc_low) h.sc_low = sc_hz;
  if (sc_hz > h.sc_high) h.sc_high = sc_hz;
  if (sym_hz < h.sym_low) h.sym_low = sym_hz;
  if (sym_hz > h.sym_high) h.sym_high = sym_hz;
  h.n++;
endtask

task automatic test_tc_carrier_outage();
  real amp;
  real cn0;
  real bit_clocks;
  cpll_setup_t carrier;
  tcd_setup_t tc;
  longint unsigned clocks;
  longint unsigned start;
  longint unsigned carrier_fall;
  longint unsigned tc_fall;
  int serial_unlocked;
  int beats_unlocked;
  tc_hold_t hold;
  logic [31:0] events;
  logic [31:0] flags;

  longint unsigned lock_max;
  bit_clocks = u_ref.tc_bit_clocks(TC_OUTAGE_RATE);
  start_up();
  u_gen.set_seed(31);
  cn0 = u_ref.tc_cn0_for_ebn0(TC_LOCK_EBN0_DB, TC_INDEX_RAD, TC_OUTAGE_RATE);
  tc_uplink(TC_OUTAGE_OFFSET_HZ, 0.0, cn0, TC_OUTAGE_SC_HZ, TC_OUTAGE_RATE, 0, amp);
  carrier = tc_cpll_setup(TC_OUTAGE_OFFSET_HZ + 100.0, amp);
  tc = tc_lock_setup(TC_OUTAGE_SC_HZ, TC_OUTAGE_RATE);
  lock_max = 64'(TC_LOCK_MAX_BL / tc.dttl_bl_hz * FS_HZ);
  set_watchdog(2 * lock_max + 6_000_000);
  u_tc.set_ready_percent(100);
  tc_receiver_up(carrier, tc);
  wait_lock(TC_CARRIER_LOCK_MAX, clocks);
  tc_wait_bit_lock(lock_max, clocks);
  tc_entry_watch = 1'b1;
  tc_wait_bits(300, 800_000);
  clear_flags();

  // signal off, noise on
  u_gen.set_enable(1'b0);
  u_tc.gap_open(longint'(cycle));
  start = cycle;
  while (carrier_locked()) begin
    wait_clocks(16);
    if (cycle - start > TC_OUTAGE_CARRIER_LOSS_MAX)
      fail($sformatf("carrier lock held %0d clocks without a carrier", TC_OUTAGE_CARRIER_LOSS_MAX));
  end
  carrier_fall = cycle;
  start = cycle;
  while (tc_lock === 1'b1 && cycle - start < 64) @(posedge clk);
  tc_fall = cycle;
  $display("carrier lock lost %0d clocks after the carrier went, bit lock at clock %0d",
           carrier_fall - u_tc.ref_gap_start[0], tc_fall);
  check(tc_lock !== 1'b1, "bit lock low once the carrier lock is lost");

  // loops held while the carrier is unlocked, and nothing enters the outputs
  wait_clocks(longint'(2.0 * bit_clocks));
  serial_unlocked = u_tc.serial_bits.size();
  beats_unlocked = u_tc.beat_bits.size();
  hold.n = 0;
  start = cycle;
  while (cycle - start < TC_OUTAGE_UNLOCKED_CLOCKS) begin
    tc_hold_sample(hold);
    wait_clocks(TC_OUTAGE_SAMPLE_CLOCKS);
  end

  // carrier back
  u_gen.set_enable(1'b1);
  u_tc.gap_close(longint'(cycle));
  start = cycle;
  while (!carrier_locked()) begin
    tc_hold_sample(hold);
    wait_clocks(TC_OUTAGE_SAMPLE_CLOCKS);
    if (cycle - start > TC_CARRIER_LOCK_MAX) fail("no carrier lock after the carrier came back");
  end
  $display("carrier lock again %0d clocks after the carrier came back", cycle - start);
  check(u_tc.serial_bits.size() == serial_unlocked && u_tc.beat_bits.size() == beats_unlocked,
        $sformatf("%0d serial bits and %0d beats while the carrier was unlocked",
                  u_tc.serial_bits.size() - serial_unlocked,
                  u_tc.beat_bits.size() - beats_unlocked));
  $display("over %0d reads without carrier lock: subcarrier word %.4f to %.4f Hz, symbol word",
           hold.n, hold.sc_low, hold.sc_high, " %.5f to %.5f bit/s", hold.sym_low, hold.sym_high);
  check(hold.sc_high - hold.sc_low <= TC_OUTAGE_SC_HOLD_HZ, $sformatf(
        "subcarrier word moved by %.4f Hz without carrier lock (%.2f Hz allowed)",
        hold.sc_high - hold.sc_low, TC_OUTAGE_SC_HOLD_HZ));
  check(hold.sym_high - hold.sym_low <= TC_OUTAGE_SYM_HOLD_HZ, $sformatf(
        "symbol word moved by %.5f bit/s without carrier lock (%.2f allowed)",
        hold.sym_high - hold.sym_low, TC_OUTAGE_SYM_HOLD_HZ));

  // both loops restart, and the bits after relock are right from the first
  tc_wait_bit_lock(lock_max, clocks);
  $display("bit lock again %0d clocks after carrier lock", clocks);
  tc_lock_watch = 1'b1;
  tc_wait_bits(300, 800_000);
  tc_lock_watch = 1'b0;
  tc_entry_watch = 1'b0;
  check(tc_lock_drops == 0, "bit lock held after relock");
  check(u_tc.lock_count == 2, $sformatf("%0d bit locks seen by the decoder", u_tc.lock_count));
  check(tc_entry_errors == 0, $sformatf("%0d bits entered without bit lock or carrier lock",
                                        tc_entry_errors));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, events);
  check(events[7:0] == 8'd2 && events[15:8] == 8'd1, $sformatf(
        "EVENTS 0x%08h: two gains, one loss", events));
  read_flags(flags);
  check(flags[RBX_FLAG_TCD_LOSS] && flags[RBX_FLAG_CPLL_LOSS], "FLAGS.TCD_LOSS and CPLL_LOSS set");
  tc_check_bits_word(bit_clocks);
  tc_drain(1000);
  tc_stream_checks(0);
endtask
