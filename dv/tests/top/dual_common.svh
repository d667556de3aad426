// Helpers of the dual_* tests: both receivers, the reference registers and both sinks

`include "rbx_ref_regs.vh"

localparam real DUAL_OFFSET_HZ = 25.0e3;
localparam real DUAL_CN0 = 75.0;
localparam real DUAL_SC_HZ = 64.0e3;
localparam real DUAL_BIT_RATE = 32.0e3;
localparam real DUAL_UPLINK_AMP = 0.3;
localparam real DUAL_UPLINK_CN0 = 80.0;
localparam longint unsigned DUAL_LOCK_MAX = 800_000;
localparam longint unsigned DUAL_LOSS_MAX = 800_000;

// channel 1's antenna: a few ns and a part of a clock further, another carrier phase, 1 dB weaker
localparam real DUAL_DELAY1_NS = 4.3;
localparam real DUAL_PHASE1_RAD = 2.1;
localparam real DUAL_GAIN1_DB = -1.0;

task automatic dual_paths();
  u_gen.set_path(1, DUAL_DELAY1_NS, DUAL_PHASE1_RAD);
  u_gen.set_fade(1, DUAL_GAIN1_DB, 0.0);
endtask

// ---------------------------------------------------------------------
// receivers

// carrier loop of either channel, started at the preset with a floor for amp
function automatic cpll_setup_t dual_cpll_setup(input real preset_hz, input real amp);
  cpll_setup_t s;
  s = cpll_default(preset_hz);
  s.amp_floor = amp_floor_for(amp);
  return s;
endfunction

task automatic dual_carrier_up(input int channel, input cpll_setup_t carrier);
  rx_page = channel[0];
  ddc_enable();
  cpll_write(carrier);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
  rx_page = 1'b0;
endtask

task automatic dual_tc_up(input int channel, input cpll_setup_t carrier, input tcd_setup_t tc);
  rx_page = channel[0];
  ddc_enable();
  cpll_write(carrier);
  tcd_write(tc, 1'b1);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD), 2000);
  rx_page = 1'b0;
  if (channel == 0) begin
    u_tc.set_bit_period(u_ref.tc_bit_clocks(tc.bit_rate));
    u_tc.content_check = 1'b1;
  end else begin
    u_tc1.set_bit_period(u_ref.tc_bit_clocks(tc.bit_rate));
    u_tc1.content_check = 1'b1;
  end
endtask

task automatic rx_stat_read(input int channel, input logic [3:0] block, input int word,
                            output logic [31:0] data);
  rx_page = channel[0];
  stat_read(block, word, data);
  rx_page = 1'b0;
endtask

task automatic rx_read_flags(input int channel, output logic [31:0] flags);
  rx_page = channel[0];
  read_flags(flags);
  rx_page = 1'b0;
endtask

task automatic rx_carrier_locked(input int channel, output bit locked);
  logic [31:0] word;
  rx_stat_read(channel, RBX_BLK_CPLL, RBX_CPLL_S_STATE, word);
  locked = word[RBX_CPLL_STATE_LOCK];
endtask

// ---------------------------------------------------------------------
// reference selection

typedef struct {
  bit active;
  bit lock0;
  bit lock1;
  int mode;
  bit pref;
  int changes;
} ref_state_t;

task automatic ref_read(output ref_state_t s);
  logic [31:0] word;
  stat_read(RBX_BLK_REF, RBX_REF_S_STATE, word);
  s.active = word[RBX_REF_STATE_ACTIVE];
  s.lock0 = word[RBX_REF_STATE_LOCK0];
  s.lock1 = word[RBX_REF_STATE_LOCK1];
  s.mode = int'(word[RBX_REF_STATE_MODE_LSB+:2]);
  s.pref = word[RBX_REF_STATE_PREF];
  stat_read(RBX_BLK_REF, RBX_REF_S_CHANGES, word);
  s.changes = int'(word);
endtask

function automatic string ref_text(input ref_state_t s);
  return $sformatf("ACTIVE %0d LOCK0 %0d LOCK1 %0d MODE %0d PREF %0d CHANGES %0d", s.active,
                   s.lock0, s.lock1, s.mode, s.pref, s.changes);
endfunction

task automatic ref_policy(input logic [1:0] mode, input bit pref);
  cfg_write(RBX_BLK_REF, RBX_REF_W_POLICY,
            (32'(mode) << RBX_REF_POLICY_MODE_LSB) | (32'(pref) << RBX_REF_POLICY_PREF));
  commit(RBX_GRP_N'(1) << RBX_GRP_REF, 100);
endtask

// poll STATE until a channel's lock bit reads level
task automatic ref_wait_lock(input int channel, input bit level, input longint unsigned max_clocks,
                             output longint unsigned clocks, output ref_state_t s);
  longint unsigned start;
  start = cycle;
  forever begin
    ref_read(s);
    if ((channel == 0 ? s.lock0 : s.lock1) == level) break;
    if (cycle - start > max_clocks)
      fail($sformatf("channel %0d lock not %0d within %0d clocks (%s)", channel, level,
                     max_clocks, ref_text(s)));
    wait_clocks(250);
  end
  clocks = cycle - start;
endtask

task automatic ref_expect(input ref_state_t s, input bit active, input int changes,
                          input string what);
  check(s.active == active && s.changes == changes, $sformatf(
        "%s: %s, expected ACTIVE %0d and CHANGES %0d", what, ref_text(s), active, changes));
endtask

// ---------------------------------------------------------------------
// telecommand on both channels

bit dual_lock_watch = 1'b0;
int unsigned dual_lock_drops[2] = '{0, 0};

always @(posedge clk) begin
  if (dual_lock_watch && tc_lock !== 1'b1) begin
    if (dual_lock_drops[0] == 0) $display("channel 0 bit lock lost at clock %0d", cycle);
    dual_lock_drops[0]++;
  end
  if (dual_lock_watch && tc1_lock !== 1'b1) begin
    if (dual_lock_drops[1] == 0) $display("channel 1 bit lock lost at clock %0d", cycle);
    dual_lock_drops[1]++;
  end
end

task automatic dual_wait_bit_lock(input longint unsigned max_clocks,
                                  output longint unsigned clocks);
  longint unsigned start;
  start = cycle;
  while (tc_lock !== 1'b1 || tc1_lock !== 1'b1) begin
    wait_clocks(16);
    if (cycle - start > max_clocks)
      fail($sformatf("bit lock %b%b (channel 1, 0) after %0d clocks", tc1_lock, tc_lock,
                     max_clocks));
  end
  clocks = cycle - start;
endtask

// wait until both decoders have checked count more bits
task automatic dual_wait_bits(input int count, input longint unsigned max_clocks);
  longint unsigned start;
  int target0;
  int target1;
  start   = cycle;
  target0 = u_tc.serial_checked + count;
  target1 = u_tc1.serial_checked + count;
  while (u_tc.serial_checked < target0 || u_tc1.serial_checked < target1) begin
    wait_clocks(64);
    if (cycle - start > max_clocks)
      fail($sformatf("%0d and %0d of %0d bits checked within %0d clocks", count -
                     (target0 - u_tc.serial_checked), count - (target1 - u_tc1.serial_checked),
                     count, max_clocks));
  end
endtask

// BITS of one channel against its decoder, read just after a serial edge
task automatic dual_check_bits_word(input int channel, input int base);
  logic [31:0] bits;
  int serial;
  if (channel == 0) @(posedge tc_clk);
  else @(posedge tc1_clk);
  wait_clocks(2);
  rx_stat_read(channel, RBX_BLK_TCD, RBX_TCD_S_BITS, bits);
  serial = (channel == 0) ? u_tc.serial_bits.size() : u_tc1.serial_bits.size();
  check(bits == 32'(serial - base), $sformatf("channel %0d BITS %0d, %0d serial bits since EN",
                                              channel, bits, serial - base));
endtask

task automatic dual_drain(input longint unsigned max_clocks);
  longint unsigned start;
  u_tc.set_ready_percent(100);
  u_tc1.set_ready_percent(100);
  start = cycle;
  while (tc_tvalid === 1'b1 || tc1_tvalid === 1'b1) begin
    @(posedge clk);
    if (cycle - start > max_clocks) fail("streams do not drain");
  end
  wait_clocks(4);
endtask

// A bit enters the stream half a symbol before its serial edge, so the comparison waits for a
// serial edge (two bit periods at most) and the stream drained up to it.
task automatic dual_serial_edge(input int channel);
  longint unsigned start;
  start = cycle;
  while ((channel == 0 ? tc_clk : tc1_clk) !== 1'b0 && cycle - start < 4000) @(posedge clk);
  while ((channel == 0 ? tc_clk : tc1_clk) !== 1'b1 && cycle - start < 4000) @(posedge clk);
  wait_clocks(4);
  while ((channel == 0 ? tc_tvalid : tc1_tvalid) === 1'b1 && cycle - start < 5000) @(posedge clk);
endtask

// Stream against serial bits and both against the sent bits, for one sink. Polarity is decided
// once per lock, so one lock must show no polarity change and every bit after the alignment.
`define DUAL_SINK_CHECKS(SINK, CHANNEL, LOCKS) \
  begin \
    logic [31:0] drops; \
    dual_serial_edge(CHANNEL); \
    SINK.compare_all(); \
    $display("channel %0d: %0d beats, %0d serial bits, %0d checked, %0d dropped, %0d errors", \
             CHANNEL, SINK.beat_bits.size(), SINK.serial_bits.size(), SINK.serial_checked, \
             SINK.stream_drops, SINK.stream_errors); \
    SINK.report(); \
    check(SINK.stream_errors == 0, $sformatf("channel %0d: every beat is a serial bit", CHANNEL)); \
    check(SINK.stream_drops == 0 && SINK.stream_gaps == 0, \
          $sformatf("channel %0d: no bit missing from the stream", CHANNEL)); \
    rx_stat_read(CHANNEL, RBX_BLK_TCD, RBX_TCD_S_DROPS, drops); \
    check(drops[15:0] == 16'd0, $sformatf("channel %0d: DROPS %0d", CHANNEL, drops[15:0])); \
    check(SINK.serial_errors == 0 && SINK.align_failures == 0, \
          $sformatf("channel %0d: serial bits match the sent bits", CHANNEL)); \
    check(SINK.serial_unchecked == 0, \
          $sformatf("channel %0d: %0d bits left unchecked", CHANNEL, SINK.serial_unchecked)); \
    check(SINK.timing_errors == 0, $sformatf("channel %0d: tc_bit stable at tc_clk", CHANNEL)); \
    check(SINK.range_errors == 0, $sformatf("channel %0d: soft bits in range", CHANNEL)); \
    check(SINK.lock_count == LOCKS && SINK.polarity_changes == 0, $sformatf( \
          "channel %0d: %0d locks, %0d polarity changes", CHANNEL, SINK.lock_count, \
          SINK.polarity_changes)); \
  end

task automatic dual_stream_checks(input int locks);
  `DUAL_SINK_CHECKS(u_tc, 0, locks)
  `DUAL_SINK_CHECKS(u_tc1, 1, locks)
endtask
