// rbx_tcd_out under a steered symbol clock, checked against the phase floors of the nominal rate
module tb_tcd_out_floor;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int DEPTH = RBX_TCD_FIFO_DEPTH;
  localparam int CW = $clog2(DEPTH + 1);
  localparam int LOCK_SYMBOLS = 3;
  localparam longint TWO_POW_32 = 64'd4294967296;

  localparam int EXACT = 0;
  localparam int SMALL = 1;
  localparam int WILD = 2;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  string test_name = "tcd_out_floor";
  bit hold_case = 1'b0;

  // Run settings. F0 is the nominal symbol word and the floors follow from it exactly, so an H
  // that does not divide 2^39 is measured on the rounded word as the stage sees it.
  int half = 40;
  reg [39:0] sym_nominal = 40'd0;
  longint low_floor = 36;
  longint high_floor = 39;
  bit drain = 1'b0;

  reg rst_n = 1'b0;
  reg hold = 1'b0;
  wire chan_rst_n;
  wire chan_held;
  wire chan_reload;

  rbx_chan_rst u_chan_rst (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (hold),
      .chan_rst_n (chan_rst_n),
      .chan_held  (chan_held),
      .chan_reload(chan_reload)
  );

  longint tick = 0;
  always @(posedge clk) tick <= tick + 1;

  function automatic int pick(input int lo, input int hi);
    pick = (hi <= lo) ? lo : int'($urandom_range(hi, lo));
  endfunction

  // demodulator stand-in
  reg run_q = 1'b0;
  reg sym_half_q = 1'b0;
  reg soft_valid_q = 1'b0;
  reg [5:0] soft_bit_q = 6'd0;
  reg lock_q = 1'b0;
  reg en_q = 1'b1;
  int decide_in_q = 1000;

  int steer = EXACT;
  int stretch_left = 0;
  int fast_left = 0;
  int len_low = 0;
  int len_high = 0;
  int half_left = 1;
  bit half_high = 1'b1;
  int pos = 0;
  int decide_at = -1;
  bit sym_normal = 1'b0;
  int seq = 0;
  bit sign = 1'b0;
  longint symbols = 0;
  int run_symbols = 0;
  bit lock_now = 1'b0;
  bit en_now = 1'b1;
  longint next_lock = 0;
  longint next_cut = 0;

  task automatic start_symbol();
    int r;
    int near_lo;
    int near_hi;
    int wide_lo;
    int wide_hi;
    int fast_hi;
    int span;
    near_lo = (97 * half + 99) / 100;
    near_hi = 103 * half / 100;
    wide_lo = (70 * half + 99) / 100;
    wide_hi = 130 * half / 100;
    fast_hi = (85 * half + 99) / 100;

    if (stretch_left == 0 || drain) begin
      r = pick(0, 99);
      steer = drain ? SMALL : (r < 20) ? EXACT : (r < 55) ? SMALL : WILD;
      stretch_left = pick(8, 40);
      fast_left = 0;
    end
    stretch_left--;

    case (steer)
      EXACT: begin
        len_low  = half;
        len_high = half;
      end
      SMALL: begin
        len_low  = pick(near_lo, near_hi);
        len_high = pick(near_lo, near_hi);
      end
      default: begin
        if (fast_left == 0 && pick(0, 3) == 0) fast_left = pick(2, 8);
        if (fast_left > 0) begin
          fast_left--;
          len_low  = pick(wide_lo, fast_hi);
          len_high = pick(wide_lo, fast_hi);
        end else begin
          len_low  = pick(wide_lo, wide_hi);
          len_high = pick(wide_lo, wide_hi);
        end
      end
    endcase

    // early decisions in normal running, anywhere up to 75 clocks otherwise
    span = len_low - int'(low_floor);
    sym_normal = steer != WILD && span >= 2;
    if (sym_normal) decide_at = pick(2, span < 74 ? span : 74);
    else if (pick(0, 9) < 3) decide_at = pick(2, 8);
    else decide_at = pick(2, 75);
    if (decide_at > len_low + len_high - 2) decide_at = len_low + len_high - 2;

    seq = seq % 31 + 1;
    sign = 1'($urandom);
    symbols++;
    run_symbols++;
  endtask

  always @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      run_q <= 1'b0;
      sym_half_q <= 1'b0;
      soft_valid_q <= 1'b0;
      lock_q <= 1'b0;
      en_q <= 1'b1;
      decide_in_q <= 1000;
      half_high = 1'b1;
      half_left = 1;
      pos = 0;
      decide_at = -1;
      stretch_left = 0;
      run_symbols = 0;
      lock_now = 1'b0;
      en_now = 1'b1;
      next_lock = 0;
      next_cut = 0;
    end else begin
      if (chan_reload) run_q <= 1'b1;
      if (run_q) begin
        if (half_left > 1) begin
          half_left--;
          pos++;
        end else if (half_high) begin
          start_symbol();
          half_high = 1'b0;
          half_left = len_low;
          pos = 0;
        end else begin
          half_high = 1'b1;
          half_left = len_high;
          pos++;
        end

        // lock after a few symbols, then lost now and then for one to four symbols
        if (drain) begin
          lock_now = 1'b0;
        end else if (run_symbols > LOCK_SYMBOLS && tick >= next_lock) begin
          lock_now  = !lock_now;
          next_lock = tick + longint'(pick(lock_now ? 30 : 1, lock_now ? 120 : 4)) * 2 * half +
              longint'(pick(0, 2 * half));
        end

        // EN cleared for up to three halves at a time
        if (next_cut == 0) next_cut = tick + longint'(pick(10, 40)) * 2 * half;
        if (drain) begin
          en_now = 1'b1;
        end else if (tick >= next_cut) begin
          en_now   = !en_now;
          next_cut = tick + (en_now ? longint'(pick(20, 80)) * 2 * half : longint'(pick(1, 3 * half)));
        end

        sym_half_q <= half_high;
        soft_valid_q <= pos == decide_at;
        soft_bit_q <= sign ? -6'(seq) : 6'(seq);
        lock_q <= lock_now;
        en_q <= en_now;
        decide_in_q <= decide_at - pos;
      end
    end
  end

  // stream consumer: always ready, 75 or 25 percent, or stalled long enough to overflow
  reg tc_tready = 1'b1;
  int ready_mode = 0;
  longint next_ready = 0;

  always @(posedge clk) begin
    if (tick >= next_ready) begin
      ready_mode = pick(0, 9);
      next_ready = tick + longint'(pick(ready_mode == 9 ? 18 : 5, ready_mode == 9 ? 30 : 40) * 2 * half);
    end
    if (drain || ready_mode < 4) tc_tready <= 1'b1;
    else if (ready_mode < 6) tc_tready <= ($urandom % 4) != 0;
    else if (ready_mode < 9) tc_tready <= ($urandom % 4) == 0;
    else tc_tready <= 1'b0;
  end

  // Channel resets at random points of a bit, kept a few clocks clear of a decision so that the
  // entry of a bit is still seen on BITS before the counter is reset.
  bit hold_on = 1'b0;
  longint next_hold = 0;
  longint hold_end = 0;
  longint holds = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
      hold_on = 1'b0;
      next_hold = tick + longint'(pick(10, 30)) * 2 * half;
    end else if (hold_case) begin
      if (!hold_on && !drain && tick >= next_hold && (decide_in_q > 6 || decide_in_q < -4)) begin
        hold <= 1'b1;
        hold_on = 1'b1;
        hold_end = tick + longint'(pick(2, 6 * half));
        holds++;
      end else if (hold_on && tick >= hold_end) begin
        hold <= 1'b0;
        hold_on = 1'b0;
        next_hold = tick + longint'(pick(10, 50)) * 2 * half;
      end
    end
  end

  wire out_en = run_q && en_q;

  wire [7:0] tc_tdata;
  wire tc_tvalid;
  wire tc_bit;
  wire tc_clk;
  wire [CW-1:0] fifo_count;
  wire [31:0] bit_count;
  wire [15:0] drop_count;
  wire evt_fifo_ovf;

  rbx_tcd_out #(
      .FIFO_DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst_n  (chan_rst_n),
      .hold        (chan_held),
      .out_en      (out_en),
      .count_clear (1'b0),
      .bit_lock    (lock_q),
      .soft_valid  (soft_valid_q),
      .soft_bit    (soft_bit_q),
      .sym_half    (sym_half_q),
      .sym_nominal (sym_nominal),
      .tc_tdata    (tc_tdata),
      .tc_tvalid   (tc_tvalid),
      .tc_tready   (tc_tready),
      .tc_bit      (tc_bit),
      .tc_clk      (tc_clk),
      .fifo_count  (fifo_count),
      .bit_count   (bit_count),
      .drop_count  (drop_count),
      .evt_fifo_ovf(evt_fifo_ovf)
  );

  int errors = 0;
  longint now = 0;
  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("clock %0d: H %0d: %s", now, half, what);
  endtask

  // Serial stage model, sampled on the falling edge. A bit decided in clock e shows on tc_bit from
  // e + 1. We expect its rise in the later of the first mid-symbol crossing after e and e + low_floor,
  // and its fall in the later of the first boundary after the rise and the rise plus high_floor.
  // The pin shows each edge one clock after the clock it is due in.
  localparam int IDLE = 0;
  localparam int WAIT = 1;
  localparam int HIGH = 2;

  // classes of a decision
  localparam int GATED = 0;
  localparam int WHILE_HIGH = 1;
  localparam int BEFORE_RISE = 2;
  localparam int MUST = 3;
  localparam int MUST_LATE = 4;
  localparam int EITHER = 5;

  int state = IDLE;
  longint load_at = 0;
  longint crossing_at = -1;
  longint rise_at = 0;
  longint boundary_at = -1;
  bit rise_unchecked = 1'b0;
  bit fall_unchecked = 1'b0;
  bit wait_bit = 1'b0;
  bit carry = 1'b0;
  longint carry_from = 0;
  int quiet = 0;
  bit admit = 1'b0;
  bit boundary_low = 1'b0;
  int calm = 0;
  logic [7:0] stream_q[$];

  bit monitor_on = 1'b0;
  bit clk_last, bit_last, decided_last, lock_last, chan_last, valid_last, ready_last;
  bit half_last, half_last2, en_last, en_last2, held_last, held_last2;
  logic [5:0] soft_last;
  logic [7:0] data_last;
  int count_last;
  logic [31:0] bits_last;
  logic [15:0] drops_last;
  int decision_class;

  // counts
  longint offered = 0;
  longint entered_bits = 0;
  longint refused_high = 0;
  longint refused_wait = 0;
  longint refused_gate = 0;
  longint either_in = 0;
  longint either_out = 0;
  longint must_in = 0;
  longint late_in = 0;
  longint rises = 0;
  longint low_at_floor = 0;
  longint high_at_floor = 0;
  longint rises_by_floor = 0;
  longint rises_in_low_half = 0;
  longint low_shortest = 0;
  longint high_shortest = 0;
  longint falls_by_floor = 0;
  longint rises_held = 0;
  longint falls_held = 0;
  longint cut_waiting = 0;
  longint cut_high = 0;
  longint hold_drops = 0;
  longint overflows = 0;
  longint beats = 0;
  longint flushed = 0;
  longint follow = 0;
  longint lock_losses = 0;

  task automatic model_reset();
    state = IDLE;
    carry = 1'b0;
    quiet = 0;
    admit = 1'b0;
    boundary_low = 1'b0;
    calm = 0;
    low_shortest = 1 << 30;
    high_shortest = 1 << 30;
    stream_q.delete();
    half_last = 1'b0;
    en_last = 1'b0;
    held_last = 1'b0;
  endtask

  task automatic sample();
    half_last2 = half_last;
    held_last2 = held_last;
    en_last2 = en_last;
    clk_last = tc_clk;
    bit_last = tc_bit;
    half_last = sym_half_q;
    decided_last = soft_valid_q;
    en_last = out_en;
    lock_last = lock_q;
    held_last = chan_held;
    chan_last = chan_rst_n;
    valid_last = tc_tvalid;
    ready_last = tc_tready;
    soft_last = soft_bit_q;
    data_last = tc_tdata;
    count_last = int'(fifo_count);
    bits_last = bit_count;
    drops_last = drop_count;
  endtask

  // A ternary of two literals comes out padded in Verilator, so the choice is made on strings.
  function automatic string edge_word(input bit high, input string when_high, input string when_low);
    edge_word = high ? when_high : when_low;
  endfunction

  task automatic check_clock();
    bit entered;
    bit dropped;
    bit cut;
    bit rise;
    bit fall;
    bit expect_high;
    bit beat;
    bit running;
    bit channel_reset;
    longint length;

    channel_reset = !chan_rst_n || !chan_last;

    // A hold acts from the clock after the stage sees it. Only the beat on offer stays, and a bit
    // that has not risen when the release is seen never rises.
    if (held_last && !carry) begin
      carry = 1'b1;
      carry_from = now;
      if (tc_tvalid && stream_q.size() > 0 && stream_q[0] != tc_tdata)
        fail($sformatf("beat %02x on offer at the hold where %02x was next", tc_tdata, stream_q[0]));
      while (stream_q.size() > (tc_tvalid ? 1 : 0)) begin
        void'(stream_q.pop_back());
        flushed++;
      end
    end
    if (!held_last && held_last2 && state == WAIT) begin
      state = IDLE;
      hold_drops++;
    end
    running = !carry && !held_last;

    // BITS and DROPS
    entered = bit_count == bits_last + 32'd1;
    if (bit_count != bits_last && !entered && !(bit_count == 0 && channel_reset))
      fail($sformatf("BITS went from %0d to %0d", bits_last, bit_count));
    dropped = entered && drop_count == drops_last + 16'd1;
    if (drop_count != drops_last && !dropped && !(drop_count == 0 && channel_reset))
      fail($sformatf("DROPS went from %0d to %0d", drops_last, drop_count));
    if (entered && !decided_last) fail("BITS counted a bit that was never decided");

    if (decided_last) begin
      offered++;
      case (decision_class)
        GATED: begin
          if (entered) fail("a bit entered with EN or lock low or under a hold");
          refused_gate++;
        end
        WHILE_HIGH: begin
          if (entered) fail("a bit decided while tc_clk was high entered");
          refused_high++;
        end
        BEFORE_RISE: begin
          if (entered) fail("a bit decided before the previous bit rose entered");
          refused_wait++;
        end
        MUST: begin
          if (!entered) fail("a bit decided with tc_clk low and the previous bit risen did not enter");
          must_in++;
        end
        MUST_LATE: begin
          if (!entered) fail("a bit decided after a fall held past the boundary did not enter");
          late_in++;
        end
        default: begin
          if (entered) either_in++;
          else either_out++;
        end
      endcase
    end

    if (entered) begin
      entered_bits++;
      if (tc_bit !== !soft_last[5]) fail("tc_bit does not show the bit that entered");
      if (tc_clk) fail("tc_clk high in the first clock of a new bit");
      if (dropped != (count_last == DEPTH && !(valid_last && ready_last)))
        fail($sformatf("DROPS %s with %0d bits queued", edge_word(dropped, "counted", "missed"), count_last));
      if (dropped) overflows++;
      else stream_q.push_back({2'b00, soft_last});
      state = WAIT;
      load_at = now - 1;
      wait_bit = !soft_last[5];
      crossing_at = -1;
      rise_unchecked = half_last && !half_last2;
    end

    // serial pins
    cut  = !en_last && running && chan_last;
    rise = tc_clk && !clk_last;
    fall = !tc_clk && clk_last;
    if (cut) begin
      if (tc_clk || tc_bit) fail("EN low did not pull tc_clk and tc_bit low");
      if (state == WAIT) cut_waiting++;
      if (state == HIGH) cut_high++;
      state = IDLE;
    end else begin
      if (running && state == WAIT && !rise_unchecked) begin
        expect_high = crossing_at >= 0 && crossing_at <= now - 1 && now - 1 >= load_at + low_floor;
        if (tc_clk != expect_high) begin
          fail($sformatf(
               "tc_clk %s: bit loaded at %0d, crossing at %0d, floor %0d",
               edge_word(tc_clk, "rose early", "did not rise"),
               load_at,
               crossing_at,
               low_floor
               ));
          rise_unchecked = 1'b1;
        end
      end
      if (running && state == HIGH && !fall_unchecked) begin
        expect_high = !(boundary_at >= 0 && boundary_at <= now - 1 && now - 1 >= rise_at - 1 + high_floor);
        if (tc_clk != expect_high) begin
          fail($sformatf(
               "tc_clk %s: rise at %0d, boundary at %0d, floor %0d",
               edge_word(tc_clk, "did not fall", "fell early"),
               rise_at,
               boundary_at,
               high_floor
               ));
          fall_unchecked = 1'b1;
        end
      end
      if (rise) begin
        if (state != WAIT) begin
          fail("tc_clk rose with no bit waiting");
        end else begin
          length = now - load_at - 1;
          if (length < low_floor)
            fail($sformatf("tc_bit stable for %0d clocks before the rise, floor %0d", length, low_floor));
          if (length == low_floor) low_at_floor++;
          if (length < low_shortest) low_shortest = length;
          if (!carry && crossing_at >= 0 && crossing_at < now - 1) rises_by_floor++;
          if (tc_bit != wait_bit) fail("tc_bit at the rise is not the bit that entered");
          rises++;
          if (carry) rises_held++;
        end
        // A rise held by its floor past the next boundary leaves open which boundary ends the
        // bit, the one before the rise or the one after it, so only the floor is checked then.
        state = HIGH;
        rise_at = now;
        boundary_at = -1;
        fall_unchecked = !half_last;
        if (!half_last) rises_in_low_half++;
      end else if (fall) begin
        length = now - rise_at;
        if (length < high_floor)
          fail($sformatf("tc_clk high for %0d clocks, floor %0d", length, high_floor));
        if (length == high_floor) high_at_floor++;
        if (length < high_shortest) high_shortest = length;
        if (!carry && boundary_at >= 0 && boundary_at < now - 1) falls_by_floor++;
        if (carry) falls_held++;
        state = IDLE;
      end
    end
    if (state == WAIT && crossing_at < 0 && sym_half_q && !half_last) crossing_at = now;
    if (state == HIGH && boundary_at < 0 && !sym_half_q && half_last) boundary_at = now;
    if (state == WAIT && !carry && now - load_at > 6 * half + 40) begin
      fail("a bit that entered has not risen");
      state = IDLE;
    end
    if (state == HIGH && now - rise_at > 6 * half + 40) begin
      fail("tc_clk has not fallen");
      state = IDLE;
    end

    if (tc_bit != bit_last && !entered && !cut) begin
      if (tc_bit) fail("tc_bit rose with no new bit");
      else if (!carry) fail("tc_bit fell with no cut or hold");
      if (tc_clk || clk_last) fail("tc_bit changed while tc_clk was high");
    end
    if (carry && chan_held && state == IDLE && !tc_clk && !clk_last && now > carry_from && tc_bit)
      fail("tc_bit high after the held bit finished or was dropped");

    // stream
    if (valid_last && !ready_last && (!tc_tvalid || tc_tdata != data_last)) fail("a stalled beat changed");
    if (chan_held && held_last && tc_tvalid && !valid_last) fail("a beat was offered under the hold");
    beat = tc_tvalid && tc_tready;
    // The offered beat outlives a channel reset that empties the FIFO, so the count is compared
    // only in runs without holds.
    if (!hold_case) begin
      if (int'(fifo_count) != count_last + int'(entered && !dropped) - int'(valid_last && ready_last))
        fail($sformatf("FIFO count %0d after %0d", fifo_count, count_last));
      if (tc_tvalid != (fifo_count != 0)) fail("tc_tvalid does not follow the FIFO count");
    end
    if (beat) begin
      beats++;
      if (stream_q.size() == 0) fail($sformatf("beat %02x with no bit queued", tc_tdata));
      else if (stream_q[0] != tc_tdata)
        fail($sformatf("beat %02x where %02x was next", tc_tdata, stream_q[0]));
      if (stream_q.size() > 0) void'(stream_q.pop_front());
    end

    // the end of a hold: channel running, EN back and tc_clk low for a few clocks
    if (carry) begin
      if (!chan_held && chan_rst_n && out_en && en_last && !tc_clk && state != HIGH) quiet++;
      else quiet = 0;
      if (quiet >= 3) carry = 1'b0;
    end

    // admission: a boundary passed with tc_clk low since the last cut, lock loss or hold
    if (lock_last && !lock_q) lock_losses++;
    if (!out_en || !en_last || !en_last2 || !lock_q || carry || chan_held) begin
      admit = 1'b0;
    end else if (!half_last && half_last2) begin
      boundary_low = !tc_clk;
      if (!tc_clk) admit = 1'b1;
    end

    // normal running: tc_clk follows sym_half one clock late
    if (!out_en || !en_last || !lock_q || carry || chan_held || held_last) calm = 0;
    else if (!sym_half_q && half_last) calm = sym_normal ? calm + 1 : 0;
    if (calm >= 3) begin
      follow++;
      if (tc_clk != half_last) fail("normal running: tc_clk does not follow sym_half");
    end

    if (soft_valid_q) begin
      if (!out_en || !lock_q || chan_held || !chan_rst_n || carry) decision_class = GATED;
      else if (tc_clk) decision_class = WHILE_HIGH;
      else if (state == WAIT) decision_class = BEFORE_RISE;
      else if (admit) decision_class = boundary_low ? MUST : MUST_LATE;
      else decision_class = EITHER;
    end
  endtask

  always @(negedge clk) begin
    now++;
    if (!rst_n) begin
      model_reset();
      monitor_on = 1'b0;
    end else begin
      if (monitor_on) check_clock();
      sample();
      monitor_on = 1'b1;
    end
  end

  // run sequence
  int halves[$];
  longint run_length[$];
  longint watchdog = 0;

  always @(posedge clk) begin
    if (watchdog > 0 && tick > watchdog) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", test_name, watchdog);
      $finish;
    end
  end

  task automatic print_counts(input string label);
    $display("%s: bits offered %0d, entered %0d, not entered %0d", label, offered, entered_bits,
             offered - entered_bits);
    $display("%s: entered as required %0d, after a fall held past the boundary %0d, free %0d", label,
             must_in, late_in, either_in);
    $display("%s: not entered while tc_clk high %0d, before the previous rise %0d, gated %0d, free %0d",
             label, refused_high, refused_wait, refused_gate, either_out);
    $display("%s: rises %0d, low phases at the floor %0d, high phases at the floor %0d", label, rises,
             low_at_floor, high_at_floor);
    $display("%s: rises held by the floor %0d, %0d of them past a boundary, falls held by the floor %0d",
             label, rises_by_floor, rises_in_low_half, falls_by_floor);
    $display("%s: clocks following sym_half %0d", label, follow);
    $display("%s: cuts of a waiting bit %0d, of a high phase %0d, lock losses %0d", label, cut_waiting,
             cut_high, lock_losses);
    $display("%s: beats %0d, overflow drops %0d", label, beats, overflows);
    if (hold_case)
      $display("%s: holds %0d, rises %0d and falls %0d under a hold, dropped at a release %0d, flushed %0d",
               label, holds, rises_held, falls_held, hold_drops, flushed);
  endtask

  task automatic require(input longint count, input string what);
    if (count == 0) fail($sformatf("the run had no %s", what));
  endtask

  initial begin
    longint entered_before;
    longint rises_before;
    longint lost_before;
    longint symbols_before;
    void'($value$plusargs("name=%s", test_name));
    hold_case = $test$plusargs("hold");
    if (hold_case) begin
      halves = '{40, 77, 200};
      run_length = '{4000, 3000, 2000};
    end else begin
      halves = '{40, 41, 57, 64, 97, 128, 131, 200, 1000};
      run_length = '{5000, 5000, 4000, 4000, 3000, 3000, 3000, 2000, 600};
    end
    foreach (halves[k]) watchdog += (run_length[k] + 100) * 3 * longint'(halves[k]) + 1000;
    void'($value$plusargs("watchdog=%d", watchdog));

    foreach (halves[k]) begin
      half = halves[k];
      sym_nominal = 40'(((longint'(1) << 39) + longint'(half) / 2) / longint'(half));
      low_floor = (115 * TWO_POW_32 + longint'(sym_nominal) - 1) / longint'(sym_nominal);
      high_floor = (123 * TWO_POW_32 + longint'(sym_nominal) - 1) / longint'(sym_nominal);
      drain = 1'b0;
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      entered_before = entered_bits;
      rises_before = rises;
      lost_before = cut_waiting + hold_drops;
      symbols_before = symbols;
      $display("H %0d: F0 %0d, floors %0d and %0d clocks", half, sym_nominal, low_floor, high_floor);

      while (symbols - symbols_before < run_length[k]) @(posedge clk);

      // no new bits, the queue and the last bit drain
      drain = 1'b1;
      repeat (40 * half + 200) @(posedge clk);
      if (stream_q.size() > 0) fail($sformatf("%0d bits never left the stream", stream_q.size()));
      if (state != IDLE) fail("the serial stage did not finish its last bit");
      if (rises - rises_before != entered_bits - entered_before - (cut_waiting + hold_drops - lost_before))
        fail($sformatf(
             "%0d rises for %0d bits entered, %0d cut or dropped before their rise",
             rises - rises_before,
             entered_bits - entered_before,
             cut_waiting + hold_drops - lost_before
             ));
      if (!hold_case && bit_count != 32'(entered_bits - entered_before))
        fail($sformatf("BITS reads %0d for %0d bits entered", bit_count, entered_bits - entered_before));
      $display("H %0d: %0d symbols, %0d bits entered, %0d rises, shortest phases %0d low and %0d high",
               half, symbols - symbols_before, entered_bits - entered_before, rises - rises_before,
               low_shortest, high_shortest);
    end

    print_counts(test_name);
    require(must_in, "bit that had to enter");
    require(refused_high, "bit decided while tc_clk was high");
    require(refused_wait, "bit decided before the previous rise");
    require(rises_by_floor, "rise held by the floor");
    require(falls_by_floor, "fall held by the floor");
    require(follow, "normal running");
    require(cut_high, "cut of a high phase");
    require(overflows, "FIFO overflow");
    require(lock_losses, "lock loss");
    if (hold_case) begin
      require(holds, "hold");
      require(rises_held, "rise under a hold");
      require(falls_held, "fall under a hold");
    end
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s: %0d checks failed", test_name, errors);
    $finish;
  end

endmodule
