// reset_status_*: status words read in the clocks around a core reset and a channel hold
// About 0.2 M clocks with two channels and 0.07 M with one.

// The reset values and the settings below are taken from the register pages and written out
// here, so that a change of a register include does not move the expectation with it.
localparam int STAT_RESET_CLOCKS = 6;
localparam int STAT_HOLD_CLOCKS = 16;
localparam int STAT_SETTLE_CLOCKS = 400;
localparam int STAT_MESSAGES_MAX = 40;

localparam int STAT_LIVE = 0;
localparam int STAT_RESET = 1;
localparam int STAT_LOADED = 2;

// pull-in and tracking dump exponents, away from the 3 that the reset state reads
localparam int STAT_WIDE_D = 5;
localparam int STAT_TRACK_D = 7;
localparam real STAT_UPLINK_HZ = 25.0e3;
localparam real STAT_UPLINK_AMP = 0.3;
localparam logic [31:0] STAT_AGC_INIT = 32'd12;

// telecommand at 1 kbit/s on 16 kHz, in range
localparam logic [31:0] STAT_TC_SC_WORD = 32'd274877907;
localparam logic [31:0] STAT_TC_SYM_WORD = 32'd17179869;

// downlink and ranging words that read back through the status words
localparam logic [31:0] STAT_XNCO_FREQ_LO = 32'h2468_ACE0;
localparam logic [31:0] STAT_RDLL_FREQ_LO = 32'h1234_5678;
localparam logic [31:0] STAT_RDLL_FREQ_HI = 32'h0000_0004;

typedef struct {
  logic [12:0] addr;
  logic [3:0] block;
  int word;
  int channel;
} stat_word_t;

typedef struct {
  longint clock;
  logic [12:0] addr;
  bit write;
  bit err;
  logic [31:0] data;
  int waits;
} stat_access_t;

// every completed APB transfer, with the wait states before it, while this test runs
bit stat_watch = 1'b0;
stat_access_t stat_accesses[$];
int stat_wait_run = 0;

always @(negedge clk) begin
  stat_access_t a;
  if (stat_watch && psel === 1'b1 && penable === 1'b1) begin
    if (pready === 1'b1) begin
      a.clock = longint'(cycle);
      a.addr = paddr;
      a.write = pwrite === 1'b1;
      a.err = pslverr === 1'b1;
      a.data = pwrite === 1'b1 ? pwdata : prdata;
      a.waits = stat_wait_run;
      stat_accesses.push_back(a);
      stat_wait_run = 0;
    end else begin
      stat_wait_run++;
    end
  end
end

// Each channel's gain word by clock. The AGC runs disabled, so the word is INIT while the channel
// runs and its reset value 0 from the first clock of a reset up to the load of its channel.
logic [7:0] stat_gain_seen[2][256];
int unsigned stat_gain_checks = 0;

always @(negedge clk) begin
  if (stat_watch) begin
    stat_gain_seen[0][cycle[7:0]] = agc_gain;
    stat_gain_seen[1][cycle[7:0]] = agc1_gain;
  end
end

task automatic stat_gain_check(input int channel, input longint clock, input bit running,
                               input string when);
  logic [7:0] seen;
  seen = stat_gain_seen[channel][clock[7:0]];
  stat_gain_checks++;
  if (seen !== (running ? STAT_AGC_INIT[7:0] : 8'd0))
    stat_fail($sformatf("channel %0d gain word %0d in clock %0d, %s, expected %0d", channel,
                        seen, clock, when, running ? STAT_AGC_INIT[7:0] : 8'd0));
endtask

logic [31:0] stat_settled[8192];
logic [31:0] stat_live[8192];
int unsigned stat_reads = 0;
int unsigned stat_failures = 0;

task automatic stat_fail(input string what);
  stat_failures++;
  if (stat_failures <= STAT_MESSAGES_MAX) check(1'b0, what);
  else soft_errors++;
endtask

// ---------------------------------------------------------------------
// the register map of the pages

function automatic bit stat_block_present(input logic [3:0] block);
  case (block)
    RBX_BLK_DDC, RBX_BLK_AGC, RBX_BLK_ACQ, RBX_BLK_CPLL, RBX_BLK_TCD, RBX_BLK_MEAS: return 1'b1;
    RBX_BLK_XNCO, RBX_BLK_RGEN, RBX_BLK_DLMOD: return BUILD != 2;
    RBX_BLK_RACQ, RBX_BLK_RDLL: return BUILD == 0;
    RBX_BLK_REF: return CHANNELS == 2;
    default: return 1'b0;
  endcase
endfunction

function automatic bit stat_block_in_channel(input logic [3:0] block);
  case (block)
    RBX_BLK_DDC, RBX_BLK_AGC, RBX_BLK_ACQ, RBX_BLK_CPLL, RBX_BLK_TCD: return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic int stat_count(input logic [3:0] block);
  case (block)
    RBX_BLK_DDC: return 4;
    RBX_BLK_AGC: return 5;
    RBX_BLK_ACQ: return 5;
    RBX_BLK_CPLL: return 16;
    RBX_BLK_XNCO: return 4;
    RBX_BLK_TCD: return 12;
    RBX_BLK_RACQ: return 6;
    RBX_BLK_RDLL: return 12;
    RBX_BLK_RGEN: return 3;
    RBX_BLK_DLMOD: return 2;
    RBX_BLK_MEAS: return 23;
    RBX_BLK_REF: return 2;
    default: return 0;
  endcase
endfunction

// Reset value of a status word: value on the bits of mask, the bits that the register page fixes.
// The page gives none for AGC WORD_LIMIT, TOTAL_GAIN and POWER, the telecommand Eb/N0 value and the
// DLL reciprocal, and those bits are compared with the word read deep in a core reset instead.
function automatic void stat_reset_value(input logic [3:0] block, input int word,
                                         output logic [31:0] value, output logic [31:0] mask);
  value = '0;
  mask  = '1;
  case (block)
    RBX_BLK_AGC: begin
      if (word == 32) mask = 32'hFFFF_DFFF;
      if (word == 33 || word == 35) mask = '0;
    end
    RBX_BLK_CPLL: if (word == 32) value = 32'h0000_0300;
    RBX_BLK_TCD: begin
      if (word == 32) value = 32'h0000_0004;
      if (word == 37) mask = 32'h8000_0000;
    end
    RBX_BLK_RDLL: if (word == 39) mask = '0;
    RBX_BLK_RGEN: if (word == 32) value = 32'(BUILD) << 4;
    RBX_BLK_MEAS: if (word == 47) value = 32'(BUILD) << 4;
    default: ;
  endcase
endfunction

// Fields that the committed configuration fixes, checked on a running unit (live) or from the
// first clock after its load. The empty string means they hold.
function automatic string stat_config_fields(input stat_word_t w, input logic [31:0] data,
                                             input bit live);
  case (w.block)
    RBX_BLK_AGC:
    if (live && w.word == 32 && data[7:0] != STAT_AGC_INIT[7:0])
      return $sformatf("gain word %0d, INIT %0d", data[7:0], STAT_AGC_INIT[7:0]);
    RBX_BLK_CPLL:
    if (w.word == 32) begin
      if (int'(data[11:8]) != STAT_WIDE_D)
        return $sformatf("dump exponent %0d, pull-in exponent %0d", data[11:8], STAT_WIDE_D);
      if (live && data[2:0] == 3'd0) return "sequencer idle";
    end
    RBX_BLK_TCD:
    if (w.word == 32 && (data[0] !== 1'b1 || data[2] !== 1'b0))
      return $sformatf("EN %0d RANGE %0d, expected 1 and 0", data[0], data[2]);
    RBX_BLK_XNCO: begin
      if (w.word == 32 && data[0] !== 1'b1) return "EN not in force";
      if (live && w.word == 33 && data != STAT_XNCO_FREQ_LO)
        return $sformatf("increment 0x%08h, FREQ_LO 0x%08h", data, STAT_XNCO_FREQ_LO);
    end
    RBX_BLK_RGEN:
    if (w.word == 32 && (data[0] !== 1'b1 || int'(data[5:4]) != BUILD))
      return $sformatf("EN %0d BUILD %0d", data[0], data[5:4]);
    RBX_BLK_DLMOD: if (w.word == 32 && data[0] !== 1'b1) return "EN not in force";
    RBX_BLK_MEAS:
    if (w.word == 47 && (data[1:0] !== 2'b01 || int'(data[5:4]) != BUILD))
      return $sformatf("EN %0d PPS_EN %0d BUILD %0d", data[0], data[1], data[5:4]);
    default: ;
  endcase
  return "";
endfunction

function automatic string stat_name(input stat_word_t w);
  return $sformatf("0x%04h (block %0d word %0d, channel %0d)", w.addr, w.block, w.word,
                   w.channel);
endfunction

// Part 1 holds the carrier loop and telecommand words of every channel, part 2 the rest.
task automatic stat_word_lists(output stat_word_t part1[$], output stat_word_t part2[$]);
  part1.delete();
  part2.delete();
  for (int block = 1; block < 16; block++) begin
    int copies;
    if (!stat_block_present(block[3:0])) continue;
    copies = stat_block_in_channel(block[3:0]) ? CHANNELS : 1;
    for (int channel = 0; channel < copies; channel++) begin
      for (int k = 0; k < stat_count(block[3:0]); k++) begin
        stat_word_t w;
        w.block = block[3:0];
        w.word = 32 + k;
        w.channel = channel;
        w.addr = {channel[0], block[3:0], 8'(4 * (32 + k))};
        if (block == RBX_BLK_CPLL || block == RBX_BLK_TCD) part1.push_back(w);
        else part2.push_back(w);
      end
    end
  end
endtask

// ---------------------------------------------------------------------
// placing and judging the reads

// wait for the falling edge inside clock c, which must lie ahead
task automatic stat_at(input longint c);
  do @(negedge clk); while (longint'(cycle) < c);
  if (longint'(cycle) != c)
    fail($sformatf("step planned for clock %0d reached in clock %0d", c, cycle));
endtask

function automatic bit stat_find(input longint clock, output stat_access_t a);
  foreach (stat_accesses[k]) begin
    if (stat_accesses[k].clock == clock) begin
      a = stat_accesses[k];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic stat_judge(input stat_word_t w, input longint clock, input int kind,
                          input string when);
  stat_access_t a;
  string what;
  string fields;
  logic [31:0] value;
  logic [31:0] mask;
  what = $sformatf("%s read %s", stat_name(w), when);
  if (!stat_find(clock, a) || a.addr != w.addr || a.write) begin
    fail($sformatf("%s: the driver placed no read of it in clock %0d", what, clock));
  end
  stat_reads++;
  if (a.err || a.waits != 0)
    stat_fail($sformatf("%s: PSLVERR %0d after %0d wait states", what, a.err, a.waits));
  if (kind == STAT_RESET) begin
    stat_reset_value(w.block, w.word, value, mask);
    if ((a.data & mask) != value || (a.data & ~mask) != (stat_settled[w.addr] & ~mask))
      stat_fail($sformatf(
                "%s: 0x%08h, reset value 0x%08h on mask 0x%08h (0x%08h deep in a core reset)",
                what, a.data, value, mask, stat_settled[w.addr]));
  end else begin
    fields = stat_config_fields(w, a.data, kind == STAT_LIVE);
    if (fields != "")
      stat_fail($sformatf("%s: 0x%08h, %s%s", what, a.data,
                          kind == STAT_LIVE ? "live " : "committed ", fields));
    if (kind == STAT_LIVE) stat_live[w.addr] = a.data;
  end
endtask

// One rst_n pulse. r is the first clock of the core reset and l its reload clock: the pin falls in
// clock r - 2 and rises in clock l - 2, so the synchronizer takes each change at the next edge and
// the domain follows on the edge after. A read of first_addr has its access phase in clock
// r + first_offset, and two reads of pair_addr in clocks l + pair_offset and l + pair_offset + 2.
task automatic stat_core_episode(input logic [12:0] first_addr, input int first_offset,
                                 input logic [12:0] pair_addr, input int pair_offset,
                                 output longint r, output longint l);
  logic [31:0] data;
  logic [31:0] pair_data;
  bit err;
  bit pair_err;
  @(negedge clk);
  r = longint'(cycle) + 4;
  l = r + STAT_RESET_CLOCKS;
  stat_accesses.delete();
  fork
    begin
      stat_at(r - 2);
      rst_n = 1'b0;
      u_ref.reset_core();
      stat_at(l - 2);
      rst_n = 1'b1;
    end
    begin
      stat_at(r + first_offset - 2);
      u_apb.read(first_addr, data, err);
      stat_at(l + pair_offset - 2);
      u_apb.read_pair(pair_addr, pair_addr, data, err, pair_data, pair_err);
    end
  join
endtask

// back to the running state, with a new snapshot, since the reset cleared the last one
task automatic stat_settle(input bit snapshot);
  wait_clocks(STAT_SETTLE_CLOCKS);
  if (snapshot) commit(RBX_GRP_N'(1) << RBX_GRP_MEAS, 200);
endtask

// STATUS.CORE_RESET at every offset that the status words are read at, and in the last clock of
// the reset
task automatic stat_core_reset_clocks();
  stat_word_t w;
  longint r;
  longint l;
  stat_access_t a;
  longint clocks[$];
  bit levels[$];
  w.addr = 13'(RBX_SYS_STATUS);
  w.block = 4'h0;
  w.word = 6;
  w.channel = 0;
  for (int episode = 0; episode < 3; episode++) begin
    stat_core_episode(w.addr, episode - 1, w.addr, episode == 2 ? -1 : episode, r, l);
    clocks = '{r + episode - 1, l + (episode == 2 ? -1 : episode),
               l + (episode == 2 ? 1 : episode + 2)};
    levels = '{episode != 0, episode == 2, 1'b0};
    foreach (clocks[k]) begin
      if (!stat_find(clocks[k], a) || a.addr != w.addr)
        fail($sformatf("no STATUS read placed in clock %0d", clocks[k]));
      stat_reads++;
      $display("STATUS 0x%08h in clock %0d (reset from %0d, reload clock %0d)", a.data,
               clocks[k], r, l);
      if (a.err || a.waits != 0 || a.data != 32'(levels[k]))
        stat_fail($sformatf(
                  "STATUS read in clock %0d: 0x%08h, PSLVERR %0d, %0d wait states, expected CORE_RESET %0d (reset from clock %0d, reload clock %0d)",
                  clocks[k], a.data, a.err, a.waits, levels[k], r, l));
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      stat_gain_check(channel, r - 1, 1'b1, "the last clock before a core reset");
      stat_gain_check(channel, r, 1'b0, "the first clock of a core reset");
      stat_gain_check(channel, l, 1'b0, "the reload clock after a core reset");
      stat_gain_check(channel, l + 1, 1'b0, "the channel's reload clock after a core reset");
    end
    stat_settle(1'b1);
  end
endtask

// ---------------------------------------------------------------------
// the sequences

// Every word read deep in one long core reset, which gives the bits that no page fixes.
task automatic stat_survey(input stat_word_t words[$]);
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] mask;
  bit err;
  @(negedge clk);
  rst_n = 1'b0;
  u_ref.reset_core();
  wait_clocks(8);
  foreach (words[k]) begin
    u_apb.read(words[k].addr, data, err);
    stat_settled[words[k].addr] = data;
    stat_reads++;
    stat_reset_value(words[k].block, words[k].word, value, mask);
    if (err || u_apb.last_wait_states != 0 || (data & mask) != value)
      stat_fail($sformatf("%s deep in a core reset: 0x%08h, PSLVERR %0d, reset value 0x%08h on mask 0x%08h",
                          stat_name(words[k]), data, err, value, mask));
    if (mask != '1)
      $display("%s reads 0x%08h deep in a core reset, on bits 0x%08h that its page leaves open",
               stat_name(words[k]), data, ~mask);
  end
  @(negedge clk);
  rst_n = 1'b1;
endtask

// Two core resets a word: the last clock before and the first clock of the reset, the reload
// clock, the clock after it (the channels' reload clock) and the two clocks after that.
task automatic stat_core_words(input stat_word_t words[$], output int differ);
  stat_access_t a;
  longint r;
  longint l;
  logic [31:0] value;
  logic [31:0] mask;
  differ = 0;
  foreach (words[k]) begin
    stat_word_t w;
    w = words[k];
    stat_core_episode(w.addr, -1, w.addr, 0, r, l);
    stat_judge(w, r - 1, STAT_LIVE, "in the last clock before a core reset");
    stat_judge(w, l, STAT_RESET, "in the reload clock after a core reset");
    stat_judge(w, l + 2, STAT_LOADED, "two clocks after the reload clock");
    stat_settle(1'b1);
    stat_core_episode(w.addr, 0, w.addr, 1, r, l);
    stat_judge(w, r, STAT_RESET, "in the first clock of a core reset");
    stat_judge(w, l + 1, stat_block_in_channel(w.block) ? STAT_RESET : STAT_LOADED,
               stat_block_in_channel(w.block) ? "in the channel's reload clock after a core reset" :
               "in the clock after the reload clock");
    stat_judge(w, l + 3, STAT_LOADED, "three clocks after the reload clock");
    void'(stat_find(r, a));
    $display("%s: 0x%08h in the last clock before a core reset, 0x%08h in its first clock",
             stat_name(w), stat_live[w.addr], a.data);
    stat_settle(1'b1);
    stat_reset_value(w.block, w.word, value, mask);
    if (((stat_live[w.addr] ^ value) & mask) != 0 ||
        ((stat_live[w.addr] ^ stat_settled[w.addr]) & ~mask) != 0)
      differ++;
  end
endtask

// the hold and release writes of one episode, accepted in the clocks the episode names
task automatic stat_hold_writes(input int channel, input longint hold_clock,
                                input longint release_clock);
  stat_access_t a;
  if (!stat_find(hold_clock, a) || !a.write || a.err || a.addr != 13'(RBX_SYS_CHAN_RESET) ||
      a.data != 32'd1 << channel)
    fail($sformatf("hold of channel %0d not written in clock %0d", channel, hold_clock));
  if (!stat_find(release_clock, a) || !a.write || a.err || a.addr != 13'(RBX_SYS_CHAN_RESET) ||
      a.data != '0)
    fail($sformatf("release of channel %0d not written in clock %0d", channel, release_clock));
endtask

// Three holds of the word's channel through CHAN_RESET, written in clock w and released in clock
// v: the word before the write, in clock w + 2 (the first held clock) and in clocks v + 2 to v + 5,
// which the specification makes the channel's reload clock and the three clocks after it, and the
// other channel's copy of the word in clock w + 2.
task automatic stat_hold_words(input stat_word_t words[$]);
  logic [31:0] data;
  logic [31:0] pair_data;
  bit err;
  bit pair_err;
  bit write_err;
  longint live_clock;
  longint hold_clock;
  longint release_clock;
  foreach (words[k]) begin
    stat_word_t w;
    stat_word_t other;
    w = words[k];
    if (!stat_block_in_channel(w.block)) continue;
    other = w;
    other.channel = 1 - w.channel;
    other.addr = {~w.addr[12], w.addr[11:0]};

    stat_accesses.delete();
    u_apb.read(w.addr, data, err);
    live_clock = stat_accesses[$].clock;
    u_apb.write_then_read(13'(RBX_SYS_CHAN_RESET), 32'd1 << w.channel, w.addr, write_err, data,
                          err);
    hold_clock = stat_accesses[$-1].clock;
    wait_clocks(STAT_HOLD_CLOCKS);
    u_apb.write_then_read(13'(RBX_SYS_CHAN_RESET), 32'd0, w.addr, write_err, data, err);
    release_clock = stat_accesses[$-1].clock;
    u_apb.read(w.addr, data, err);
    stat_hold_writes(w.channel, hold_clock, release_clock);
    stat_judge(w, live_clock, STAT_LIVE, $sformatf("%0d clocks before its channel's hold write",
                                                  hold_clock - live_clock));
    stat_judge(w, hold_clock + 2, STAT_RESET, "in the first clock of its channel's hold");
    stat_judge(w, release_clock + 2, STAT_RESET, "in its channel's reload clock after a hold");
    stat_judge(w, release_clock + 5, STAT_LOADED, "three clocks after its channel's reload clock");
    stat_gain_check(w.channel, hold_clock + 1, 1'b1, "the last clock before its hold");
    stat_gain_check(w.channel, hold_clock + 2, 1'b0, "the first clock of its hold");
    stat_gain_check(w.channel, release_clock + 1, 1'b0, "the last clock of its hold");
    stat_gain_check(w.channel, release_clock + 2, 1'b0, "its reload clock after a hold");
    stat_gain_check(other.channel, hold_clock + 2, 1'b1,
                    "the first clock of the other channel's hold");
    stat_settle(1'b0);

    stat_accesses.delete();
    u_apb.write_then_read(13'(RBX_SYS_CHAN_RESET), 32'd1 << w.channel, other.addr, write_err,
                          data, err);
    hold_clock = stat_accesses[$-1].clock;
    wait_clocks(STAT_HOLD_CLOCKS);
    u_apb.write(13'(RBX_SYS_CHAN_RESET), 32'd0, write_err);
    release_clock = stat_accesses[$].clock;
    stat_at(release_clock + 2);
    u_apb.read(w.addr, data, err);
    stat_hold_writes(w.channel, hold_clock, release_clock);
    stat_judge(other, hold_clock + 2, STAT_LIVE, "in the first clock of the other channel's hold");
    stat_judge(w, release_clock + 4, STAT_LOADED, "two clocks after its channel's reload clock");
    stat_settle(1'b0);

    stat_accesses.delete();
    u_apb.write(13'(RBX_SYS_CHAN_RESET), 32'd1 << w.channel, write_err);
    hold_clock = stat_accesses[$].clock;
    wait_clocks(STAT_HOLD_CLOCKS);
    u_apb.write(13'(RBX_SYS_CHAN_RESET), 32'd0, write_err);
    release_clock = stat_accesses[$].clock;
    u_apb.read_pair(w.addr, w.addr, data, err, pair_data, pair_err);
    stat_hold_writes(w.channel, hold_clock, release_clock);
    stat_judge(w, release_clock + 3, STAT_LOADED, "in the clock after its channel's reload clock");
    stat_judge(w, release_clock + 5, STAT_LOADED, "three clocks after its channel's reload clock");
    stat_settle(1'b0);
  end
endtask

// ---------------------------------------------------------------------
// configuration

// every receiver of the build running with status words away from their reset values
task automatic stat_configure();
  cpll_setup_t carrier;
  carrier = cpll_default(STAT_UPLINK_HZ + 100.0);
  carrier.wide_d = STAT_WIDE_D;
  carrier.track_d = STAT_TRACK_D;
  carrier.amp_floor = amp_floor_for(STAT_UPLINK_AMP);
  uplink_carrier(STAT_UPLINK_AMP, STAT_UPLINK_HZ, 0.0, 80.0);
  for (int channel = 0; channel < CHANNELS; channel++) begin
    rx_page = channel[0];
    cfg_write(RBX_BLK_DDC, 1, 32'd10);
    cfg_write(RBX_BLK_DDC, 0, 32'h3);
    cfg_write(RBX_BLK_AGC, 4, STAT_AGC_INIT);
    cfg_write(RBX_BLK_ACQ, 0, 32'h3);
    cpll_write(carrier);
    cfg_write(RBX_BLK_TCD, 1, STAT_TC_SC_WORD);
    cfg_write(RBX_BLK_TCD, 3, STAT_TC_SYM_WORD);
    cfg_write(RBX_BLK_TCD, 0, 32'h1);
    commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_AGC) | (1 << RBX_GRP_ACQ) | (1 << RBX_GRP_CPLL) |
           (1 << RBX_GRP_TCD), 2000);
    rx_page = 1'b0;
  end
  if (BUILD != 2) begin
    cfg_write(RBX_BLK_XNCO, 3, STAT_XNCO_FREQ_LO);
    cfg_write(RBX_BLK_XNCO, 0, 32'h1);
    cfg_write(RBX_BLK_RGEN, 0, 32'h1);
    cfg_write(RBX_BLK_DLMOD, 0, 32'h1);
    commit((1 << RBX_GRP_XNCO) | (1 << RBX_GRP_RGEN) | (1 << RBX_GRP_DLMOD), 2000);
  end
  if (BUILD == 0) begin
    cfg_write(RBX_BLK_RDLL, 1, STAT_RDLL_FREQ_LO);
    cfg_write(RBX_BLK_RDLL, 2, STAT_RDLL_FREQ_HI);
    cfg_write(RBX_BLK_RDLL, 7, 32'h000F_FFFF);
    cfg_write(RBX_BLK_RDLL, 0, 32'h0000_0301);
    commit(1 << RBX_GRP_RDLL, 2000);
  end
  cfg_write(RBX_BLK_MEAS, 0, 32'h5);
  commit(1 << RBX_GRP_MEAS, 200);
endtask

task automatic test_reset_status();
  stat_word_t part1[$];
  stat_word_t part2[$];
  stat_word_t all[$];
  int differ;
  int unsigned part_failures;
  int unsigned part_reads;
  bit build_ok;
  case (test_name)
    "reset_status_dual": build_ok = BUILD == 2 && CHANNELS == 2;
    "reset_status_dual_regen": build_ok = BUILD == 0 && CHANNELS == 2;
    "reset_status_first": build_ok = BUILD == 0 && CHANNELS == 1;
    "reset_status_first_transp": build_ok = BUILD == 1 && CHANNELS == 1;
    default: build_ok = 1'b0;
  endcase
  if (!build_ok)
    fail($sformatf("%s run on build %0d with %0d channels", test_name, BUILD, CHANNELS));
  set_watchdog(1_500_000);
  stat_watch = 1'b1;
  start_up();
  stat_configure();
  wait_clocks(STAT_SETTLE_CLOCKS);
  stat_word_lists(part1, part2);
  all = {part1, part2};
  stat_survey(all);
  stat_settle(1'b1);
  stat_core_reset_clocks();

  for (int part = 1; part <= 2; part++) begin
    stat_word_t words[$];
    if (part == 1) words = part1;
    else words = part2;
    part_failures = stat_failures;
    part_reads = stat_reads;
    stat_core_words(words, differ);
    if (CHANNELS == 2) stat_hold_words(words);
    $display("part %0d: %0d words, %0d reads, %0d failed; %0d words read other than their reset value in the last clock before a core reset",
             part, words.size(), stat_reads - part_reads, stat_failures - part_failures, differ);
  end
  $display("%0d status reads and %0d gain words checked, %0d failed", stat_reads,
           stat_gain_checks, stat_failures);
endtask
