// Measurement latch: clock tags, the uplink phase sum and the snapshot model

`include "rbx_meas_regs.vh"

// PPS path delay, from the register section of the measurement latch
localparam int MEAS_PPS_DELAY = 2;

// PPS at 1 ms, so the period is exactly 64000 clocks
localparam real MEAS_PPS_PERIOD_NS = 1.0e6;
localparam real MEAS_PPS_WIDTH_NS = 1000.0;
localparam longint MEAS_PPS_CLOCKS = 64000;

// Locked carrier against the generator over one PPS interval. The loop's phase error wanders by
// up to about 0.04 cycle over 1 ms in these runs, and a miscounted cycle would be off by one.
localparam real MEAS_CARRIER_TOL_CYCLES = 0.1;

// P against the NCO phase unwrapped in reals, which only rounding separates
localparam real MEAS_UNWRAP_TOL_CYCLES = 1.0e-6;

// history of every clock by its tag, deep enough for one PPS period and the reads after it
localparam int MEAS_RING = 131072;

typedef struct {
  int     num;
  bit     pps;
  bit     sw;
  bit     lost;
  longint tag;
} meas_snap_t;

// tag of the clock in progress (-1 in reset and before the reload clock)
longint meas_tag = -1;
int meas_high_edges = 0;
bit meas_pps_last = 1'b0;

// P as the testbench sums it, and the values of every clock
logic [71:0] meas_sum = '0;
logic [71:0] meas_p_hist[MEAS_RING];
logic [39:0] meas_f_hist[MEAS_RING];
real meas_carrier_hist[MEAS_RING];
real meas_code_hist[MEAS_RING];
real meas_nco_hist[MEAS_RING];
longint unsigned meas_phase_mismatches = 0;
logic [39:0] meas_phase_last;
logic [39:0] meas_freq_last;
bit meas_phase_valid = 1'b0;

// snapshot model, with the CTRL word followed from the bus
logic [31:0] meas_ctrl_shadow = '0;
logic [31:0] meas_ctrl_committed = '0;
bit meas_en = 1'b0;
bit meas_pps_en = 1'b0;
bit meas_unread = 1'b0;
int meas_num = 0;
meas_snap_t meas_snap;
meas_snap_t meas_snaps[$];
bit [1:0] meas_due[longint];
int meas_latches = 0;
int meas_overruns = 0;
longint meas_irq_rise_tag = -1;
bit meas_irq_last = 1'b0;

function automatic logic [71:0] meas_extend(input logic [39:0] word);
  return {{32{word[39]}}, word};
endfunction

function automatic int meas_slot(input longint tag);
  return int'(tag % MEAS_RING);
endfunction

function automatic bit meas_in_history(input longint tag);
  return tag >= 0 && tag <= meas_tag && meas_tag - tag < MEAS_RING - 16;
endfunction

// Clock tags. A pin high at an edge releases the core at the next edge, and the clock that
// begins there is the reload clock, with tag 0.
always @(posedge clk) begin
  longint ending;
  bit apb_done;
  bit seq_read;
  bit latch_commit;
  logic [31:0] ctrl;
  ending = meas_tag;

  apb_done = psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pslverr === 1'b0;
  seq_read = apb_done && pwrite === 1'b0 &&
      paddr == u_ref.stat_addr(RBX_BLK_MEAS, RBX_MEAS_S_SEQ);

  // the clock that ends here
  if (ending >= 0) begin
    if (meas_due.exists(ending)) begin
      meas_num = (meas_num + 1) % 65536;
      meas_snap.num = meas_num;
      meas_snap.pps = meas_due[ending][0];
      meas_snap.sw = meas_due[ending][1];
      meas_snap.lost = meas_unread && !seq_read;
      meas_snap.tag = ending;
      meas_snaps.push_back(meas_snap);
      meas_latches++;
      if (meas_snap.lost) meas_overruns++;
      meas_unread = 1'b1;
      meas_due.delete(ending);
    end else if (seq_read) begin
      meas_unread = 1'b0;
    end

    // A COMMIT of the group takes the new CTRL word in the next clock, and with EN and
    // SW_LATCH it latches in that clock.
    latch_commit = apb_done && pwrite === 1'b1 && paddr == RBX_SYS_COMMIT &&
        pwdata[RBX_GRP_MEAS] === 1'b1;
    if (latch_commit) begin
      ctrl = meas_ctrl_shadow;
      meas_ctrl_committed = ctrl;
      meas_en = ctrl[RBX_MEAS_CTRL_EN];
      meas_pps_en = ctrl[RBX_MEAS_CTRL_PPS_EN];
      if (ctrl[RBX_MEAS_CTRL_EN] && ctrl[RBX_MEAS_CTRL_SW_LATCH])
        meas_due[ending+1] = meas_due.exists(ending + 1) ? (meas_due[ending+1] | 2'b10) : 2'b10;
      if (!ctrl[RBX_MEAS_CTRL_EN]) meas_unread = 1'b0;
    end
  end

  if (apb_done && pwrite === 1'b1 && paddr == u_ref.cfg_addr(RBX_BLK_MEAS, RBX_MEAS_W_CTRL))
    meas_ctrl_shadow = pwdata;
  if (presetn !== 1'b1) begin
    meas_ctrl_shadow = '0;
    meas_ctrl_committed = '0;
  end

  // the clock that begins here, where a core reset reloads the committed CTRL word
  if (rst_n !== 1'b1) begin
    meas_high_edges = 0;
    meas_tag = -1;
    meas_num = 0;
    meas_unread = 1'b0;
    meas_en = meas_ctrl_committed[RBX_MEAS_CTRL_EN];
    meas_pps_en = meas_ctrl_committed[RBX_MEAS_CTRL_PPS_EN];
    meas_due.delete();
    meas_snap = '{num: 0, pps: 1'b0, sw: 1'b0, lost: 1'b0, tag: 0};
  end else begin
    if (meas_high_edges < 2) meas_high_edges++;
    meas_tag = (meas_high_edges >= 2) ? ending + 1 : -1;
    if (meas_high_edges >= 2 && ending < 0) meas_tag = 0;
  end

  // PPS: edge n samples pps high, the latch clock begins with edge n + 2
  if (pps === 1'b1 && !meas_pps_last && meas_tag >= 0 && meas_en && meas_pps_en) begin
    longint latch;
    latch = meas_tag + MEAS_PPS_DELAY;
    meas_due[latch] = meas_due.exists(latch) ? (meas_due[latch] | 2'b01) : 2'b01;
  end
  meas_pps_last = (pps === 1'b1);

  // the NCO phase unwrapped at the last falling edge, which belongs to the clock that ends here
  if (ending >= 0) meas_nco_hist[meas_slot(ending)] = nco_unwrapped;

  // the generator's code at the ADC, as the ranging tests read it at a rising edge
  if (meas_tag >= 0) meas_code_hist[meas_slot(meas_tag)] = code_phase;

  // irq rise, as the tag of the clock in which it is first high (the one that ends here)
  if (irq === 1'b1 && !meas_irq_last && ending >= 0) meas_irq_rise_tag = ending;
  meas_irq_last = (irq === 1'b1);
end

// values in the clock: P, F and the generator's carrier
always @(negedge clk) begin
  if (meas_tag >= 0) begin
    if (meas_tag == 0) begin
      meas_sum = '0;
      meas_phase_valid = 1'b0;
    end
    meas_p_hist[meas_slot(meas_tag)] = meas_sum;
    meas_f_hist[meas_slot(meas_tag)] = u_dut.cpll_freq;
    meas_carrier_hist[meas_slot(meas_tag)] = carrier_phase;
    meas_sum = meas_sum + meas_extend(u_dut.cpll_freq);

    // The NCO must step by the word we sum, or the sum would not be the NCO's phase.
    if (meas_phase_valid && u_dut.cpll_phase !== meas_phase_last + meas_freq_last)
      meas_phase_mismatches++;
    meas_phase_last  = u_dut.cpll_phase;
    meas_freq_last   = u_dut.cpll_freq;
    meas_phase_valid = 1'b1;
  end
end

// ---------------------------------------------------------------------
// settings and reads

task automatic meas_enable(input bit enable, input bit pps_enable, input bit sw_latch);
  cfg_write(RBX_BLK_MEAS, RBX_MEAS_W_CTRL,
            (32'(enable) << RBX_MEAS_CTRL_EN) | (32'(pps_enable) << RBX_MEAS_CTRL_PPS_EN) |
            (32'(sw_latch) << RBX_MEAS_CTRL_SW_LATCH));
  commit(1 << RBX_GRP_MEAS, 100);
endtask

task automatic meas_sw_latch();
  commit(1 << RBX_GRP_MEAS, 100);
endtask

task automatic meas_pps_start(input real phase_ns);
  u_pps.start(MEAS_PPS_PERIOD_NS, MEAS_PPS_WIDTH_NS, phase_ns);
endtask

// next PPS latch clock the model expects, or -1
function automatic longint meas_next_pps_latch();
  foreach (meas_due[tag]) if (meas_due[tag][0]) return tag;
  return -1;
endfunction

// returns in the middle of the clock with that tag
task automatic meas_wait_tag(input longint tag);
  if (meas_tag > tag) fail($sformatf("clock %0d has passed (now %0d)", tag, meas_tag));
  do @(negedge clk); while (meas_tag < tag);
endtask

typedef struct {
  logic [31:0] word[RBX_MEAS_NSTAT];
} meas_words_t;

// The words software needs, then SEQ, as the register section asks.
task automatic meas_read(output meas_words_t words);
  for (int k = 1; k < RBX_MEAS_NSTAT; k++) stat_read(RBX_BLK_MEAS, k, words.word[k]);
  stat_read(RBX_BLK_MEAS, RBX_MEAS_S_SEQ, words.word[RBX_MEAS_S_SEQ]);
endtask

function automatic logic [71:0] meas_words_phase(input meas_words_t words);
  return {words.word[RBX_MEAS_S_CARR_CYCLES], words.word[RBX_MEAS_S_CARR_FRAC_HI][7:0],
          words.word[RBX_MEAS_S_CARR_FRAC_LO]};
endfunction

function automatic longint meas_words_tag(input meas_words_t words);
  return longint'({words.word[RBX_MEAS_S_TAG_HI][15:0], words.word[RBX_MEAS_S_TAG_LO]});
endfunction

function automatic longint meas_words_doppler(input meas_words_t words);
  return longint'({words.word[RBX_MEAS_S_DOPPLER_HI], words.word[RBX_MEAS_S_DOPPLER_LO]});
endfunction

function automatic longint meas_words_rate(input meas_words_t words);
  return longint'({words.word[RBX_MEAS_S_RATE_HI], words.word[RBX_MEAS_S_RATE_LO]});
endfunction

function automatic int meas_words_component(input meas_words_t words, input int k);
  logic [31:0] word;
  word = (k < 4) ? words.word[RBX_MEAS_S_CODE_PHASE_LO] : words.word[RBX_MEAS_S_CODE_PHASE_HI];
  return int'(word[8*(k%4)+:6]);
endfunction

function automatic longint meas_words_chips(input meas_words_t words);
  return longint'({words.word[RBX_MEAS_S_CHIPS_HI][15:0], words.word[RBX_MEAS_S_CHIPS_LO]});
endfunction

// Snapshot against the model: sequence, source, tag, P, Doppler, the state word, and zero code
// words where the build has no DLL. The caller makes sure no latch falls within the reads.
task automatic meas_check_snapshot(input meas_words_t words, input meas_snap_t snap,
                                   input string what);
  logic [31:0] seq;
  logic [31:0] state;
  longint tag;
  logic [71:0] phase;
  seq = words.word[RBX_MEAS_S_SEQ];
  state = words.word[RBX_MEAS_S_STATE];
  tag = meas_words_tag(words);
  phase = meas_words_phase(words);
  check(seq[RBX_MEAS_SEQ_NUM_LSB+:RBX_MEAS_SEQ_NUM_W] == 16'(snap.num) &&
            seq[RBX_MEAS_SEQ_PPS] == snap.pps && seq[RBX_MEAS_SEQ_SW] == snap.sw &&
            seq[RBX_MEAS_SEQ_LOST] == snap.lost,
        $sformatf("%s: SEQ 0x%08h, expected NUM %0d PPS %0d SW %0d LOST %0d", what, seq,
                  snap.num, snap.pps, snap.sw, snap.lost));
  check(tag == snap.tag, $sformatf("%s: TAG %0d, expected %0d (latch clock)", what, tag,
                                   snap.tag));
  if (!meas_in_history(snap.tag)) begin
    check(1'b0, $sformatf("%s: latch clock %0d no longer in the testbench history", what,
                          snap.tag));
  end else begin
    logic [71:0] expected;
    expected = meas_p_hist[meas_slot(snap.tag)];
    if (phase != expected) begin
      string seen_at;
      seen_at = "";
      for (int d = -4; d <= 4; d++)
        if (meas_in_history(snap.tag + d) && meas_p_hist[meas_slot(snap.tag + d)] == phase)
          seen_at = $sformatf(" (equals the sum %0d clocks off)", d);
      check(1'b0, $sformatf("%s: P 0x%018h, expected 0x%018h%s", what, phase, expected,
                            seen_at));
    end
    check(meas_words_doppler(words) == longint'(signed'(meas_f_hist[meas_slot(snap.tag)])),
          $sformatf("%s: DOPPLER %0d, expected the word in use %0d", what,
                    meas_words_doppler(words), longint'(signed'(meas_f_hist[meas_slot(snap.tag)]))));
  end
  check(state[RBX_MEAS_STATE_EN] == meas_en && state[RBX_MEAS_STATE_PPS_EN] == meas_pps_en &&
            state[RBX_MEAS_STATE_BUILD_LSB+:2] == 2'(BUILD),
        $sformatf("%s: STATE 0x%08h", what, state));
  if (BUILD != RBX_BUILD_REGEN) begin
    for (int k = RBX_MEAS_S_CODE_PHASE_LO; k <= RBX_MEAS_S_CHIPS_HI; k++)
      check(words.word[k] == '0, $sformatf("%s: code word %0d reads 0x%08h without a DLL", what,
                                           k, words.word[k]));
  end
endtask

// Reads the newest snapshot when no latch is due within the reads, and checks it.
task automatic meas_read_check(input string what, output meas_words_t words);
  int num_before;
  meas_snap_t snap;
  num_before = meas_latches;
  snap = meas_snap;
  meas_read(words);
  if (meas_latches != num_before) begin
    check(1'b0, $sformatf("%s: a latch fell within the reads, the test timing is wrong", what));
  end else begin
    meas_check_snapshot(words, snap, what);
  end
  check(meas_phase_mismatches == 0, $sformatf(
        "%s: uplink NCO stepped other than by cpll_freq in %0d clocks", what,
        meas_phase_mismatches));
endtask

// generator carrier at a fractional tag, linear between clocks
function automatic real meas_carrier_at(input real tag);
  longint whole;
  real low;
  real high;
  whole = longint'($floor(tag));
  low = meas_carrier_hist[meas_slot(whole)];
  high = meas_carrier_hist[meas_slot(whole + 1)];
  return low + (tag - $itor(whole)) * (high - low);
endfunction

// carrier cycles between two snapshots: exact in the 72-bit sum, close to the generator in reals
task automatic meas_check_interval(input meas_words_t first, input meas_words_t second,
                                   input bit locked, input string what);
  logic [71:0] step;
  logic [71:0] expected;
  longint tag_first;
  longint tag_second;
  real cycles;
  real truth;
  tag_first = meas_words_tag(first);
  tag_second = meas_words_tag(second);
  step = meas_words_phase(second) - meas_words_phase(first);
  if (meas_in_history(tag_first) && meas_in_history(tag_second)) begin
    expected = meas_p_hist[meas_slot(tag_second)] - meas_p_hist[meas_slot(tag_first)];
    check(step == expected, $sformatf("%s: P advanced 0x%018h, the sum of F is 0x%018h", what,
                                      step, expected));
    cycles = u_ref.meas_phase_cycles(step);
    truth = meas_carrier_at($itor(tag_second) - u_ref.meas_carrier_delay_clocks()) -
        meas_carrier_at($itor(tag_first) - u_ref.meas_carrier_delay_clocks());
    $display("%s: %0d clocks, %.6f carrier cycles, generator %.6f", what, tag_second - tag_first,
             cycles, truth);
    check(cycles - (meas_nco_hist[meas_slot(tag_second)] - meas_nco_hist[meas_slot(tag_first)]) <
              MEAS_UNWRAP_TOL_CYCLES && (meas_nco_hist[meas_slot(tag_second)] - meas_nco_hist[
              meas_slot(tag_first)]) - cycles < MEAS_UNWRAP_TOL_CYCLES, $sformatf(
          "%s: %.6f cycles against the unwrapped NCO phase %.6f", what, cycles,
          meas_nco_hist[meas_slot(tag_second)] - meas_nco_hist[meas_slot(tag_first)]));
    if (locked)
      check(cycles - truth < MEAS_CARRIER_TOL_CYCLES && truth - cycles < MEAS_CARRIER_TOL_CYCLES,
            $sformatf("%s: %.6f cycles against the generator's %.6f", what, cycles, truth));
  end else begin
    check(1'b0, $sformatf("%s: latch clocks %0d and %0d not in the history", what, tag_first,
                          tag_second));
  end
endtask
