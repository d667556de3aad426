// Telecommand helpers for the tc_* tests

`include "rbx_tcd_regs.vh"

localparam real TC_INDEX_RAD = 1.0;
localparam real TC_RF_HZ = 7.2e9;
localparam real TC_NOISE_RMS = 0.2;
localparam longint unsigned TC_CARRIER_LOCK_MAX = 1_920_000;

typedef struct {
  real sc_hz;
  real bit_rate;
  bit  aid;
  real rf_hz;
  real costas_bl_hz;
  real dttl_bl_hz;
  real thr;
  int  lock_win;
  int  ebn0_win;
  int  lock_cnt;
  int  loss_cnt;
  int  amp_shift;
  int  amp_floor;
} tcd_setup_t;

// The recommended settings: Costas BL 1 % of the update rate and DTTL BL 0.1 % of the bit rate.
// Below 8 kbit/s the DTTL takes 0.5 %, so that it settles within the test lengths.
function automatic tcd_setup_t tcd_default(input real sc_hz, input real bit_rate);
  tcd_setup_t s;
  s.sc_hz = sc_hz;
  s.bit_rate = bit_rate;
  s.aid = 1'b1;
  s.rf_hz = TC_RF_HZ;
  s.costas_bl_hz = (bit_rate < 1.0e6 / 1024.0 ? 1.0e6 / 1024.0 : bit_rate) * 0.01;
  s.dttl_bl_hz = bit_rate * (bit_rate < 8.0e3 ? 0.005 : 0.001);
  s.thr = 0.25;
  s.lock_win = 4;
  s.ebn0_win = 8;
  s.lock_cnt = 4;
  s.loss_cnt = 4;
  s.amp_shift = 4;
  s.amp_floor = 64;
  return s;
endfunction

// loop gain word, gain = mantissa x 2^-shift
function automatic logic [31:0] tcd_gain_word(input real gain);
  int shift;
  int mant;
  if (gain <= 0.0) return '0;
  shift = $rtoi($floor($ln(65535.0 / gain) / $ln(2.0)));
  if (shift < 0) shift = 0;
  if (shift > 63) shift = 63;
  mant = $rtoi($floor(gain * (2.0 ** shift) + 0.5));
  if (mant > 65535) mant = 65535;
  return (32'(shift) << RBX_TCD_K_SHIFT_LSB) | 32'(mant);
endfunction

// Second-order loop with damping 0.707, from the loop-gain rules of the numerics: a Costas error
// is in radians and a DTTL error in symbols, and k = m 2^(16 - s) words per unit error.
task automatic tcd_loop_gains(input real bl_hz, input real update_s, input bit costas,
                              output logic [31:0] k1, output logic [31:0] k2);
  real zeta;
  real wn;
  real words_per_hz;
  zeta = 0.707;
  wn = 8.0 * zeta * bl_hz / (1.0 + 4.0 * zeta * zeta);
  words_per_hz = (2.0 ** RBX_NCO_W) / FS_HZ;
  if (costas) words_per_hz = words_per_hz / TWO_PI;
  k1 = tcd_gain_word(2.0 * zeta * wn * words_per_hz / 65536.0);
  k2 = tcd_gain_word(wn * wn * update_s * words_per_hz / 65536.0);
endtask

task automatic tcd_write(input tcd_setup_t s, input bit enable);
  longint sc_word;
  longint sym_word;
  logic [31:0] k1;
  logic [31:0] k2;
  real segment_s;
  sc_word  = u_ref.hz_to_fcw(s.sc_hz);
  sym_word = u_ref.hz_to_fcw(s.bit_rate);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SC_FREQ_LO, sc_word[31:0]);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SC_FREQ_HI, 32'(sc_word[39:32]));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_LO, sym_word[31:0]);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_HI, 32'(sym_word[39:32]));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SC_AID, u_ref.tc_aid_word(s.sc_hz, s.rf_hz) & 32'h00FF_FFFF);
  segment_s = (s.bit_rate > 1.0e6 / 1024.0) ? 1.0 / s.bit_rate : 1024.0e-6;
  tcd_loop_gains(s.costas_bl_hz, segment_s, 1'b1, k1, k2);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_COSTAS_K1, k1);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_COSTAS_K2, k2);
  tcd_loop_gains(s.dttl_bl_hz, 1.0 / s.bit_rate, 1'b0, k1, k2);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_DTTL_K1, k1);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_DTTL_K2, k2);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_LOCK_THR,
            (32'($rtoi(s.thr * 65536.0)) << RBX_TCD_THR_LSB) |
            (32'(s.lock_win) << RBX_TCD_LOCK_WIN_LSB) |
            (32'(s.ebn0_win) << RBX_TCD_EBN0_WIN_LSB));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_AMP_FLOOR, 32'(s.amp_floor));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_CTRL,
            (32'(enable) << RBX_TCD_CTRL_EN) | (32'(s.aid) << RBX_TCD_CTRL_AID_EN) |
            (32'(s.lock_cnt) << RBX_TCD_CTRL_LOCK_CNT_LSB) |
            (32'(s.loss_cnt) << RBX_TCD_CTRL_LOSS_CNT_LSB) |
            (32'(s.amp_shift) << RBX_TCD_CTRL_AMP_SHIFT_LSB));
endtask

// ---------------------------------------------------------------------
// uplink and receiver

// Uplink with a telecommand subcarrier. The carrier amplitude keeps the IF noise at
// TC_NOISE_RMS, or is amp when that is larger than the noise allows.
task automatic tc_uplink(input real offset_hz, input real rate_hz_s, input real cn0_dbhz,
                         input real sc_hz, input real bit_rate, input int pattern,
                         output real amp);
  amp = uplink_amp_for_cn0(cn0_dbhz, TC_NOISE_RMS);
  if (amp > 0.3) amp = 0.3;
  uplink_carrier(amp, offset_hz, rate_hz_s, cn0_dbhz);
  u_gen.set_rf(TC_RF_HZ);
  u_gen.set_tc(TC_INDEX_RAD, sc_hz, bit_rate, pattern);
  $display("uplink: %.0f Hz, %.0f Hz/s, C/N0 %.2f dBHz, amplitude %.4f,", offset_hz, rate_hz_s,
           cn0_dbhz, amp, " %.0f bit/s on %.0f Hz, Eb/N0 %.2f dB", bit_rate, sc_hz,
           u_ref.tc_ebn0_db(cn0_dbhz, TC_INDEX_RAD, bit_rate));
endtask

// carrier loop preset near the uplink, for a carrier of amp at the telecommand index
function automatic cpll_setup_t tc_cpll_setup(input real preset_hz, input real amp);
  cpll_setup_t s;
  s = cpll_default(preset_hz);
  s.amp_floor = amp_floor_for(amp * $sqrt(u_ref.tc_carrier_fraction(TC_INDEX_RAD)));
  return s;
endfunction

// acquisition group of the telecommand register section: Costas and DTTL of 1 percent of the bit
// rate at 32 kbit/s on 64 kHz
localparam logic [39:0] TC_ACQ_SC_WORD = 40'h004189374C;
localparam logic [39:0] TC_ACQ_SYM_WORD = 40'h0020C49BA6;

task automatic tc_acq_group_write(input int lock_win, input bit enable);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SC_FREQ_LO, TC_ACQ_SC_WORD[31:0]);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SC_FREQ_HI, 32'(TC_ACQ_SC_WORD[39:32]));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_LO, TC_ACQ_SYM_WORD[31:0]);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SYM_FREQ_HI, 32'(TC_ACQ_SYM_WORD[39:32]));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_SC_AID, 32'd0);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_COSTAS_K1, 32'h000A8E65);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_COSTAS_K2, 32'h0011F312);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_DTTL_K1, 32'h0008DFAC);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_DTTL_K2, 32'h000EBEE8);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_LOCK_THR,
            (32'h4000 << RBX_TCD_THR_LSB) | (32'(lock_win) << RBX_TCD_LOCK_WIN_LSB) |
            (32'd8 << RBX_TCD_EBN0_WIN_LSB));
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_AMP_FLOOR, 32'd64);
  tc_acq_ctrl_write(enable);
endtask

task automatic tc_acq_ctrl_write(input bit enable);
  cfg_write(RBX_BLK_TCD, RBX_TCD_W_CTRL,
            (32'(enable) << RBX_TCD_CTRL_EN) | (32'd4 << RBX_TCD_CTRL_LOCK_CNT_LSB) |
            (32'd4 << RBX_TCD_CTRL_LOSS_CNT_LSB) | (32'd6 << RBX_TCD_CTRL_AMP_SHIFT_LSB));
endtask

// Uplink carrier alone at amp_lsb in white noise of noise_lsb rms at the ADC, DDC with DC removal,
// AGC off and the carrier loop preset on the carrier, committed on the page of rx_page
localparam real TC_ADC_FULL_SCALE = 8191.0;

task automatic tc_bare_carrier(input real offset_hz, input real amp_lsb, input real noise_lsb,
                               input int amp_floor, output real cn0);
  real amp;
  real noise;
  cpll_setup_t carrier;
  amp = amp_lsb / TC_ADC_FULL_SCALE;
  noise = noise_lsb / TC_ADC_FULL_SCALE;
  cn0 = 10.0 * $log10(amp * amp * FS_HZ / (4.0 * noise * noise));
  uplink_carrier(amp, offset_hz, 0.0, cn0);
  u_gen.set_rf(TC_RF_HZ);
  cfg_write(RBX_BLK_DDC, RBX_DDC_W_CTRL,
            (32'd1 << RBX_DDC_CTRL_EN) | (32'd1 << RBX_DDC_CTRL_DC_EN));
  cfg_write(RBX_BLK_DDC, RBX_DDC_W_DC, 32'd10 << RBX_DDC_DC_SHIFT_LSB);
  carrier = cpll_default(offset_hz);
  carrier.lock_count = 1;
  carrier.amp_floor = amp_floor;
  cpll_write(carrier);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
endtask

longint unsigned tc_serial_base = 0;

// DDC, carrier loop and demodulator committed together
task automatic tc_receiver_up(input cpll_setup_t carrier, input tcd_setup_t tc);
  ddc_enable();
  cpll_write(carrier);
  tcd_write(tc, 1'b1);
  u_tc.set_bit_period(u_ref.tc_bit_clocks(tc.bit_rate));
  u_tc.content_check = 1'b1;
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD), 2000);
  tc_serial_base = u_tc.serial_bits.size();
endtask

task automatic tc_wait_bit_lock(input longint unsigned max_clocks, output longint unsigned clocks);
  longint unsigned start;
  start = cycle;
  while (tc_lock !== 1'b1) begin
    wait_clocks(16);
    if (cycle - start > max_clocks) begin
      tc_status_report();
      fail($sformatf("no bit lock within %0d clocks", max_clocks));
    end
  end
  clocks = cycle - start;
endtask

// wait until the decoder has checked count more bits
task automatic tc_wait_bits(input int count, input longint unsigned max_clocks);
  longint unsigned start;
  int target;
  start  = cycle;
  target = u_tc.serial_checked + count;
  while (u_tc.serial_checked < target) begin
    wait_clocks(64);
    if (cycle - start > max_clocks) begin
      tc_status_report();
      fail($sformatf("%0d of %0d bits checked within %0d clocks",
                     count - (target - u_tc.serial_checked), count, max_clocks));
    end
  end
endtask

task automatic tc_status_report();
  logic [31:0] word;
  logic [31:0] lo;
  logic [31:0] hi;
  stat_read(RBX_BLK_TCD, RBX_TCD_S_STATE, word);
  $display("tcd: STATE 0x%08h", word);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_SC_FREQ_LO, lo);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_SC_FREQ_HI, hi);
  $display("  subcarrier %.4f Hz", u_ref.tc_word_hz({hi[7:0], lo}));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_SYM_FREQ_LO, lo);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_SYM_FREQ_HI, hi);
  $display("  symbol rate %.4f bit/s", u_ref.tc_word_hz({hi[7:0], lo}));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EBN0, word);
  $display("  EBN0 0x%08h (%.2f dB)", word, $itor($signed(word[15:0])) / 256.0);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_BITS, word);
  $display("  BITS %0d, decoder %0d", word, u_tc.serial_bits.size() - tc_serial_base);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_DROPS, word);
  $display("  DROPS %0d", word);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_AMPLITUDE, word);
  $display("  AMPLITUDE %0d", word);
  stat_read(RBX_BLK_TCD, RBX_TCD_S_LOCK_METRIC, word);
  $display("  LOCK_METRIC %0d", $signed(word[19:0]));
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EVENTS, word);
  $display("  EVENTS 0x%08h", word);
  u_tc.report();
endtask

task automatic tc_read_hz(input int lo_word, output real hz);
  logic [31:0] lo;
  logic [31:0] hi;
  stat_read(RBX_BLK_TCD, lo_word, lo);
  stat_read(RBX_BLK_TCD, lo_word + 1, hi);
  hz = u_ref.tc_word_hz({hi[7:0], lo});
endtask

task automatic tc_read_ebn0(output real db, output bit valid);
  logic [31:0] word;
  stat_read(RBX_BLK_TCD, RBX_TCD_S_EBN0, word);
  db = $itor($signed(word[15:0])) / 256.0;
  valid = word[31];
endtask

// true subcarrier frequency of the generator, which follows the carrier Doppler
function automatic real tc_true_sc_hz(input real sc_hz, input real offset_hz);
  return sc_hz * (1.0 + offset_hz / TC_RF_HZ);
endfunction

// BITS against the decoder, read just after a serial edge so that no bit is on its way
task automatic tc_check_bits_word(input real bit_clocks);
  logic [31:0] bits;
  if (tc_lock === 1'b1) begin
    @(posedge tc_clk);
    wait_clocks(2);
  end else begin
    wait_clocks(longint'(bit_clocks) + 16);
  end
  stat_read(RBX_BLK_TCD, RBX_TCD_S_BITS, bits);
  check(bits == 32'(u_tc.serial_bits.size() - tc_serial_base), $sformatf(
        "BITS %0d, %0d serial bits since EN", bits, u_tc.serial_bits.size() - tc_serial_base));
endtask

// drain the stream with TREADY high
task automatic tc_drain(input longint unsigned max_clocks);
  longint unsigned start;
  u_tc.set_ready_percent(100);
  start = cycle;
  while (tc_tvalid === 1'b1) begin
    @(posedge clk);
    if (cycle - start > max_clocks) fail("stream does not drain");
  end
  wait_clocks(4);
endtask

// Stream against the serial bits, and both against the sent bits. The stream must be drained.
task automatic tc_stream_checks(input int expect_drops);
  logic [31:0] drops;
  u_tc.compare_all();
  $display("stream: %0d beats, %0d serial bits, %0d dropped in %0d gaps, %0d flushed, %0d errors",
           u_tc.beat_bits.size(), u_tc.serial_bits.size(), u_tc.stream_drops, u_tc.stream_gaps,
           u_tc.stream_flushed, u_tc.stream_errors);
  check(u_tc.stream_errors == 0, "every beat is a serial bit, in order");
  if (expect_drops >= 0) begin
    check(u_tc.stream_drops == expect_drops, $sformatf(
          "%0d bits missing from the stream, %0d expected", u_tc.stream_drops, expect_drops));
    stat_read(RBX_BLK_TCD, RBX_TCD_S_DROPS, drops);
    check(drops[15:0] == 16'(expect_drops), $sformatf("DROPS %0d, %0d expected", drops[15:0],
                                                       expect_drops));
  end
  tc_status_report();
  check(u_tc.serial_errors == 0, $sformatf("%0d serial bit errors", u_tc.serial_errors));
  check(u_tc.align_failures == 0, "every lock's bits match the sent bits");
  check(u_tc.timing_errors == 0, "tc_bit stable around every tc_clk edge");
  check(u_tc.range_errors == 0, "soft bits within plus or minus 31");
endtask

// A noise-free soft bit reads about plus or minus 8, so at high Eb/N0 the mean magnitude of the
// beats since `first` lies near 8.
task automatic tc_check_soft_scale(input int first, input real low, input real high);
  real sum;
  int count;
  sum = 0.0;
  count = 0;
  for (int k = first; k < u_tc.soft_bits.size(); k++) begin
    int value;
    value = int'($signed(u_tc.soft_bits[k]));
    sum   = sum + ((value < 0) ? -value : value);
    count++;
  end
  if (count > 0) $display("mean soft-bit magnitude %.2f over %0d beats", sum / count, count);
  check(count > 0 && sum / count >= low && sum / count <= high, $sformatf(
        "mean soft-bit magnitude %.2f over %0d beats, %.1f to %.1f expected", count > 0 ?
        sum / count : 0.0, count, low, high));
endtask

// ---------------------------------------------------------------------
// checks that run in the background

// tc_lock must stay high from tc_lock_watch_on until it is turned off, and so must tc1_lock under
// tc_lock_watch1. Both share one process, because the simulator seeds each process by its place
// in the source and another process would change the stimulus of every later test.
bit tc_lock_watch = 1'b0;
int unsigned tc_lock_drops = 0;
bit tc_lock_watch1 = 1'b0;
int unsigned tc_lock_drops1 = 0;

always @(posedge clk) begin
  if (tc_lock_watch && tc_lock !== 1'b1) begin
    if (tc_lock_drops == 0) $display("bit lock lost at clock %0d", cycle);
    tc_lock_drops++;
  end
  if (tc_lock_watch1 && tc1_lock !== 1'b1) begin
    if (tc_lock_drops1 == 0) $display("channel 1 bit lock lost at clock %0d", cycle);
    tc_lock_drops1++;
  end
end

// soft bits in the FIFO
task automatic tc_read_fifo(output int fill);
  logic [31:0] word;
  stat_read(RBX_BLK_TCD, RBX_TCD_S_FIFO, word);
  fill = int'(word[4:0]);
endtask
