// rbx_rdll: every status word at its register-page position, tracking 2 Mchip/s less 250 chip/s,
// then the uplink lost (0.18 M clocks)
module tb_rdll_status_words;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rdll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_RDLL_NCFG;
  localparam integer NSTAT = 12;
  localparam integer WATCHDOG = 1000000;
  localparam real AMPLITUDE = 8000.0;
  localparam string TEST_NAME = "rdll_status_words";

  // status words by their number on the register page, less 32
  localparam integer WORD_STATE = 0;
  localparam integer WORD_FREQ_LO = 1;
  localparam integer WORD_FREQ_HI = 2;
  localparam integer WORD_INT_LO = 3;
  localparam integer WORD_INT_HI = 4;
  localparam integer WORD_AMPLITUDE = 5;
  localparam integer WORD_ERROR = 6;
  localparam integer WORD_RECIP = 7;
  localparam integer WORD_PHASE_A = 8;
  localparam integer WORD_PHASE_B = 9;
  localparam integer WORD_COUNT_LO = 10;
  localparam integer WORD_COUNT_HI = 11;

  // sequencer states in STATE bits 1:0
  localparam [1:0] SEQ_CLOCK = 2'd0;
  localparam [1:0] SEQ_ACQ = 2'd1;
  localparam [1:0] SEQ_TRACK = 2'd2;

  // scenario
  localparam real NOMINAL_RATE = 2.0e6;
  localparam real RATE_OFFSET = -250.0;
  localparam [39:0] NOMINAL_WORD = 40'h08_0000_0000;
  localparam real OMEGA = 6000.0;
  localparam real DAMPING = 1.0;
  localparam integer DUMP_LOG2 = 3;
  localparam integer DUMP_CLOCKS = 8 << DUMP_LOG2;
  localparam integer SAMPLE_DELAY = 16;
  localparam integer STATE_LIMIT = 200000;
  localparam integer SETTLE = 90000;
  localparam integer UPDATES = 924;
  localparam real TRACK_TARGET_NS = 0.5;
  localparam real WORD_SCALE = 1099511627776.0;
  localparam real INT_SCALE = 16777216.0;

  `include "rdll_signal.svh"

  `include "rdll_harness.svh"

  integer failures = 0;
  integer check_failures[string];

  task automatic note(input string check, input string what);
    failures++;
    if (!check_failures.exists(check)) check_failures[check] = 0;
    check_failures[check]++;
    if (check_failures[check] <= 3) $display("%0d: %s: %s", tick - start_tick, check, what);
  endtask

  // words of the bus
  wire [31:0] state_word = stat_data[32*WORD_STATE+:32];
  wire [31:0] freq_hi_word = stat_data[32*WORD_FREQ_HI+:32];
  wire [39:0] freq_word = {stat_data[32*WORD_FREQ_HI+:8], stat_data[32*WORD_FREQ_LO+:32]};
  wire signed [63:0] int_word = {stat_data[32*WORD_INT_HI+:32], stat_data[32*WORD_INT_LO+:32]};
  wire signed [31:0] amp_word = stat_data[32*WORD_AMPLITUDE+:32];
  wire signed [31:0] error_word = stat_data[32*WORD_ERROR+:32];
  wire [23:0] recip_word = stat_data[32*WORD_RECIP+:24];
  wire [31:0] phase_a_word = stat_data[32*WORD_PHASE_A+:32];
  wire [31:0] phase_b_word = stat_data[32*WORD_PHASE_B+:32];
  wire [47:0] count_word = {stat_data[32*WORD_COUNT_HI+:16], stat_data[32*WORD_COUNT_LO+:32]};

  wire [1:0] seq_field = state_word[1:0];
  wire lock_field = state_word[2];
  wire pending_field = state_word[3];
  wire [7:0] strong_field = state_word[15:8];
  wire [7:0] weak_field = state_word[23:16];

  // settings as committed
  wire [15:0] k1_mant = cfg_committed[32*RBX_RDLL_W_K1+:16];
  wire [5:0] k1_shift = cfg_committed[32*RBX_RDLL_W_K1+16+:6];
  wire [15:0] k2_mant = cfg_committed[32*RBX_RDLL_W_K2+:16];
  wire [5:0] k2_shift = cfg_committed[32*RBX_RDLL_W_K2+16+:6];
  wire [19:0] amp_floor = cfg_committed[32*RBX_RDLL_W_AMP_FLOOR+:20];
  wire [19:0] lock_thr = cfg_committed[32*RBX_RDLL_W_LOCK_THR+:20];
  wire [7:0] lock_cnt = cfg_committed[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_LOCK_CNT_LSB+:8];
  wire [7:0] loss_cnt = cfg_committed[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_LOSS_CNT_LSB+:8];
  wire [3:0] amp_shift = cfg_committed[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_AMP_SHIFT_LSB+:4];

  // reciprocal of the clamped amplitude, 2^29 / max(abs(A), floor), the floor at least 64
  function automatic [23:0] recip_of(input logic signed [31:0] amp);
    longint magnitude;
    longint clamp;
    magnitude = amp < 0 ? -longint'(amp) : longint'(amp);
    clamp = (amp_floor < 20'd64) ? 64 : longint'(amp_floor);
    if (magnitude < clamp) magnitude = clamp;
    recip_of = 24'((64'd1 << 29) / magnitude);
  endfunction

  // F = FREQ + (I + K1 e) 2^-24, half even, clamped to the 40-bit range
  function automatic [39:0] freq_of(input logic signed [63:0] integ, input logic signed [31:0] err);
    logic signed [71:0] sum;
    logic signed [71:0] whole;
    logic [23:0] fraction;
    logic signed [71:0] word;
    sum = $signed({{8{integ[63]}}, integ}) + $signed({{40{err[31]}}, err}) *
        $signed(72'(k1_mant) << (24 - k1_shift));
    whole = sum >>> 24;
    fraction = sum[23:0];
    if (fraction > 24'h800000 || (fraction == 24'h800000 && whole[0])) whole = whole + 72'sd1;
    word = $signed({32'd0, NOMINAL_WORD}) + whole;
    if (word < 0) freq_of = 40'd0;
    else if (word > $signed({32'd0, {40{1'b1}}})) freq_of = {40{1'b1}};
    else freq_of = word[39:0];
  endfunction

  function automatic logic signed [63:0] k2_step(input logic signed [31:0] err);
    k2_step = $signed({{32{err[31]}}, err}) * $signed(64'(k2_mant) << (24 - k2_shift));
  endfunction

  // generator phase field of component k
  function automatic [5:0] phase_field(input integer k);
    if (k < 4) phase_field = phase_a_word[8*k+:6];
    else phase_field = phase_b_word[8*(k-4)+:6];
  endfunction

  // scenario state and counters of the checks that ran
  bit enabled = 1'b0;
  bit locked = 1'b0;
  bit sampling = 1'b0;
  longint chip_ends = 0;
  integer q_peak = 0;
  integer recip_checks = 0;
  integer midchip_checks = 0;
  integer phase_checks = 0;
  integer strong_steps = 0;
  bit pending_seen = 1'b0;
  bit handover_seen = 1'b0;

  // uplink loss in code tracking
  bit fading = 1'b0;
  integer weak_steps = 0;
  longint weak_tick = -1;
  longint return_tick = -1;
  integer loss_events = 0;
  longint loss_tick = -1;

  // previous clock
  logic [1:0] seq_prev = SEQ_CLOCK;
  logic signed [31:0] amp_prev = '0;
  logic [23:0] recip_prev = '0;
  logic [7:0] strong_prev = '0;
  logic [7:0] weak_prev = '0;
  longint strong_tick = -1;
  logic [39:0] port_freq_prev = '0;
  real count_offset;

  // update samples and the measurement window
  longint update_ref = -1;
  integer samples = 0;
  logic signed [63:0] int_prev;
  real int_sum = 0.0;
  longint window_start = -1;
  longint freq_sum = 0;
  logic [39:0] freq_min;
  logic [39:0] freq_max;
  real error_start = 0.0;
  real error_end = 0.0;
  logic signed [31:0] amp_min;
  logic signed [31:0] amp_max;

  function automatic real track_error;
    track_error = theta_at(tick) - replica_at(rdll_chip_count, rdll_code_phase) - load_delta;
  endfunction

  // Every clock: bus against the ports, reciprocal, chip count, phases and STATE sequence
  always @(posedge clk) begin
    if (cfg_reload) chip_ends <= 0;
    else if (rdll_chip_end) chip_ends <= chip_ends + 1;
    if (wo_valid && ($signed(wo_q) > q_peak || -$signed(wo_q) > q_peak))
      q_peak = $signed(wo_q) < 0 ? -$signed(wo_q) : $signed(wo_q);

    if (enabled) begin
      if ($isunknown(stat_data)) note("bus", "status bus holds unknown bits");
      if (seq_field !== rdll_state || lock_field !== rdll_code_lock)
        note("STATE port", $sformatf("STATE %h against rdll_state %0d and code lock %b",
                                     state_word, rdll_state, rdll_code_lock));
      if (freq_word !== rdll_code_freq)
        note("FREQ port", $sformatf("FREQ %h against rdll_code_freq %h", freq_word,
                                    rdll_code_freq));
      if (freq_hi_word[31:8] !== 24'd0)
        note("FREQ_HI", $sformatf("FREQ_HI %h above bit 7", freq_hi_word));
      if (error_word[31:23] !== {9{error_word[23]}})
        note("ERROR", $sformatf("ERROR %h is no signed 24-bit value", error_word));

      // The loop takes R on the first clock after a dump, before the new A, so R must be done
      // by the last clock of the old A.
      if (amp_word !== amp_prev) begin
        recip_checks++;
        if (recip_prev !== recip_of(amp_prev))
          note("RECIP", $sformatf("RECIP %0d for AMPLITUDE %0d, expected %0d", recip_prev,
                                  amp_prev, recip_of(amp_prev)));
      end

      // away from chip ends
      if (rdll_code_phase[39:38] == 2'b10) begin
        midchip_checks++;
        if (count_word !== rdll_chip_count || count_word != 48'(chip_ends))
          note("COUNT", $sformatf("COUNT %0d against rdll_chip_count %0d and %0d chip ends",
                                  count_word, rdll_chip_count, chip_ends));
        if (locked) begin
          count_offset = theta_at(tick) - replica_at(count_word, rdll_code_phase) - load_delta;
          if (count_offset > 0.25 || count_offset < -0.25)
            note("COUNT chip", $sformatf("COUNT %0d is %0.3f chips off the uplink chip",
                                         count_word, count_offset));
          for (int k = 0; k < 6; k++) begin
            if (sig_len[k] >= 2) begin
              phase_checks++;
              if (phase_field(k) !== 6'(sig_comp_phase(chip_ends + load_delta, k)))
                note("PHASE", $sformatf("component %0d phase %0d, expected %0d", k,
                                        phase_field(k), sig_comp_phase(chip_ends + load_delta, k)));
            end
          end
        end
      end

      // clock tracking, acquisition, code tracking and nothing else
      if (seq_field != seq_prev) begin
        if (!(seq_prev == SEQ_CLOCK && seq_field == SEQ_ACQ) &&
            !(seq_prev == SEQ_ACQ && seq_field == SEQ_TRACK) &&
            !(fading && seq_prev == SEQ_TRACK && seq_field == SEQ_CLOCK))
          note("sequence", $sformatf("sequencer state %0d after %0d", seq_field, seq_prev));
        if (fading && seq_prev == SEQ_TRACK && seq_field == SEQ_CLOCK) begin
          return_tick = tick;
          if (weak_prev != loss_cnt - 8'd1 || tick - weak_tick != DUMP_CLOCKS || lock_field)
            note("loss return", $sformatf(
                 "STATE %h after a weak run of %0d, %0d clocks later", state_word, weak_prev,
                 tick - weak_tick));
        end
        if (seq_field == SEQ_ACQ) begin
          handover_seen = 1'b1;
          if (strong_prev != lock_cnt - 8'd1 || tick - strong_tick != DUMP_CLOCKS)
            note("handover", $sformatf("handover after a strong run of %0d, %0d clocks later",
                                       strong_prev, tick - strong_tick));
        end
        if (seq_field == SEQ_TRACK && !pending_seen)
          note("pending load", "code tracking without a pending load");
      end
      if (seq_field == SEQ_ACQ && pending_field) pending_seen = 1'b1;

      // strong run in clock tracking: one step an update, each with a strong prompt
      if (seq_field == SEQ_CLOCK && strong_field != strong_prev) begin
        strong_steps++;
        if (strong_field != strong_prev + 8'd1 ||
            (strong_prev != 8'd0 && tick - strong_tick != DUMP_CLOCKS))
          note("strong run", $sformatf("strong run %0d after %0d, %0d clocks later",
                                       strong_field, strong_prev, tick - strong_tick));
        if (amp_word < $signed({12'd0, lock_thr}))
          note("strong prompt", $sformatf("step with AMPLITUDE %0d below LOCK_THR", amp_word));
        strong_tick = tick;
      end

      // weak run in code tracking: one step an update, each with a weak prompt
      if (fading && seq_field == SEQ_TRACK) begin
        if (weak_field != weak_prev) begin
          weak_steps++;
          if (weak_field != weak_prev + 8'd1 ||
              (weak_prev != 8'd0 && tick - weak_tick != DUMP_CLOCKS))
            note("weak run", $sformatf("weak run %0d after %0d, %0d clocks later", weak_field,
                                       weak_prev, tick - weak_tick));
          if (amp_word >= $signed({12'd0, lock_thr}) || -amp_word >= $signed({12'd0, lock_thr}))
            note("weak prompt", $sformatf("step with AMPLITUDE %0d at LOCK_THR or above",
                                          amp_word));
          weak_tick = tick;
        end
        if (weak_field != 8'd0 && strong_field != 8'd0)
          note("strong run", $sformatf("strong run %0d during a weak run of %0d", strong_field,
                                       weak_field));
        if (!lock_field) note("loss return", $sformatf("STATE %h in code tracking", state_word));
      end
      if (fading && evt_loss) begin
        loss_events++;
        loss_tick = tick;
      end
      if (fading && evt_sat) note("events", "saturation with the uplink off");
    end

    seq_prev = seq_field;
    amp_prev = amp_word;
    recip_prev = recip_word;
    strong_prev = strong_field;
    weak_prev = weak_field;
  end

  // Once an update, between F (dump + 14) and the next error (dump + 68)
  always @(posedge clk) begin
    if (sampling && update_ref < 0 && rdll_code_freq !== port_freq_prev) update_ref = tick;
    if (update_ref >= 0) begin
      if (rdll_code_freq !== port_freq_prev && (tick - update_ref) % DUMP_CLOCKS != 0)
        note("F timing", $sformatf("F changed %0d clocks into the update",
                                   (tick - update_ref) % DUMP_CLOCKS));
      if ((tick - update_ref) % DUMP_CLOCKS == SAMPLE_DELAY && samples <= UPDATES) begin
        if (freq_word !== freq_of(int_word, error_word))
          note("FREQ loop", $sformatf("FREQ %h for INT %h and ERROR %0d, expected %h",
                                      freq_word, int_word, error_word,
                                      freq_of(int_word, error_word)));
        if (samples > 0 && int_word - int_prev !== k2_step(error_word))
          note("INT step", $sformatf("INT moved by %0d for ERROR %0d, expected %0d",
                                     int_word - int_prev, error_word, k2_step(error_word)));
        if (seq_field !== SEQ_TRACK || !lock_field || pending_field || weak_field !== 8'd0)
          note("STATE tracking", $sformatf("STATE %h while tracking a clean code", state_word));
        if (amp_word < $signed({12'd0, lock_thr}) || amp_word > 4 * q_peak)
          note("AMPLITUDE", $sformatf("AMPLITUDE %0d outside LOCK_THR %0d to 4 x %0d",
                                      amp_word, lock_thr, q_peak));
        if (recip_word < recip_of(4 * q_peak) || recip_word > recip_of({12'd0, lock_thr}))
          note("RECIP range", $sformatf("RECIP %0d outside %0d to %0d", recip_word,
                                        recip_of(4 * q_peak), recip_of({12'd0, lock_thr})));
        if (samples == 0) begin
          window_start = tick;
          error_start = track_error();
          freq_min = freq_word;
          freq_max = freq_word;
          amp_min = amp_word;
          amp_max = amp_word;
        end
        if (samples == UPDATES) error_end = track_error();
        else int_sum = int_sum + $itor(int_word);
        if (amp_word < amp_min) amp_min = amp_word;
        if (amp_word > amp_max) amp_max = amp_word;
        int_prev = int_word;
        samples++;
      end
    end
    if (window_start >= 0 && tick - window_start < UPDATES * DUMP_CLOCKS) begin
      freq_sum = freq_sum + longint'(freq_word);
      if (freq_word < freq_min) freq_min = freq_word;
      if (freq_word > freq_max) freq_max = freq_word;
    end
    port_freq_prev = rdll_code_freq;
  end

  always @(posedge clk) begin
    if (locked && (evt_loss || evt_sat)) begin
      note("events", $sformatf("loss %b, saturation %b while tracking a clean code", evt_loss,
                               evt_sat));
    end
  end

  initial begin
    integer waited;
    real rate_word;
    real window_clocks;
    real freq_mean;
    real freq_expected;
    real freq_limit;
    real offset_word;
    real int_mean;
    real int_limit;
    real track_target;
    real bias_ns;
    integer fade_updates;

    sig_init();
    setup_code();
    // Components 3 to 5 have weight 0, so they leave the composite alone but their generator
    // phases show in PHASE_A and PHASE_B.
    sig_len[3] = 13;
    sig_seq[3] = 64'h0000_0000_0000_1a2b;
    sig_offset[3] = 4;
    sig_len[4] = 31;
    sig_seq[4] = 64'h0000_0000_5c3e_91d7;
    sig_offset[4] = 20;
    sig_len[5] = 64;
    sig_seq[5] = 64'h9e37_79b9_7f4a_7c15;
    sig_offset[5] = 41;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    rc = NOMINAL_RATE + RATE_OFFSET;
    theta0 = 0.1;
    composite = 1'b0;
    load_sent = 1'b0;
    configure(NOMINAL_RATE, OMEGA, DUMP_LOG2, 1'b1, 1'b0, 24'd0);
    if ({cfg_committed[32*RBX_RDLL_W_FREQ_HI+:8], cfg_committed[32*RBX_RDLL_W_FREQ_LO+:32]} !=
        NOMINAL_WORD || k1_shift > 6'd24 || k2_shift > 6'd24)
      note("setup", "configuration other than the checks assume");
    @(posedge clk);
    start_tick = tick + 1;
    signal_on = 1'b1;
    reload();
    enabled = 1'b1;

    // clock tracking, acquisition stand-in, code tracking
    waited = 0;
    while (rdll_state != RBX_RDLL_ST_ACQ && waited < STATE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    composite = 1'b1;
    while (!rdll_code_lock && waited < STATE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!rdll_code_lock) begin
      $display("TEST FAILED: %s: no code lock after %0d clocks (state %0d)", TEST_NAME, waited,
               rdll_state);
      $fatal(1, TEST_NAME);
    end
    locked = 1'b1;
    repeat (SETTLE) @(posedge clk);

    // measurement over about twelve code periods
    err_sum = 0.0;
    err_count = 0;
    measuring = 1'b1;
    sampling = 1'b1;
    waited = 0;
    while (samples <= UPDATES && waited < 2 * UPDATES * DUMP_CLOCKS) begin
      @(posedge clk);
      waited++;
    end
    measuring = 1'b0;
    sampling = 1'b0;
    @(posedge clk);

    if (samples <= UPDATES)
      note("samples", $sformatf("%0d update samples of %0d", samples, UPDATES + 1));
    if (!handover_seen || !pending_seen || strong_steps != lock_cnt - 1 || recip_checks < UPDATES ||
        midchip_checks < UPDATES || phase_checks < UPDATES)
      note("checks run", $sformatf(
           "handover %b, pending load %b, %0d strong steps, %0d RECIP, %0d COUNT, %0d phase",
           handover_seen, pending_seen, strong_steps, recip_checks, midchip_checks, phase_checks));

    // The window's F adds up to the replica's advance, which is the uplink's advance less the
    // change of the tracking error. One clock of offset between the word read and the word the
    // NCO adds moves the sum by at most one swing of F.
    window_clocks = UPDATES * DUMP_CLOCKS;
    rate_word = rc / SIG_CLOCK * WORD_SCALE;
    freq_mean = $itor(freq_sum) / window_clocks;
    freq_expected = rate_word - (error_end - error_start) * WORD_SCALE / window_clocks;
    freq_limit = $itor(freq_max - freq_min) / window_clocks + 1.0;
    if (freq_mean - freq_expected > freq_limit || freq_expected - freq_mean > freq_limit)
      note("FREQ mean", $sformatf("mean FREQ %0.1f, expected %0.1f within %0.1f", freq_mean,
                                  freq_expected, freq_limit));

    // In the loop's linear model the integrator differs from the rate offset by the phase error's
    // rate plus 2 z w_n times the phase error. With the error within the tracking target b at
    // both ends and on average, the window's mean is within (2 / T + 2 z w_n) b of the offset.
    offset_word = rate_word - $itor(NOMINAL_WORD);
    int_mean = int_sum / UPDATES / INT_SCALE;
    track_target = TRACK_TARGET_NS * 1.0e-9 * rc;
    int_limit = (2.0 * SIG_CLOCK / window_clocks + 2.0 * DAMPING * OMEGA) * track_target *
        WORD_SCALE / SIG_CLOCK;
    if (int_mean - offset_word > int_limit || offset_word - int_mean > int_limit)
      note("INT mean", $sformatf("mean INT %0.0f words, rate offset %0.0f within %0.0f",
                                 int_mean, offset_word, int_limit));

    bias_ns = err_sum / err_count / rc * 1.0e9;
    if (bias_ns > TRACK_TARGET_NS || bias_ns < -TRACK_TARGET_NS)
      note("bias", $sformatf("tracking bias %0.4f ns beyond %0.1f ns", bias_ns, TRACK_TARGET_NS));

    // The weak run starts once the amplitude filter, which moves 2^-AMP_SHIFT of the way to zero
    // each dump, has brought AMPLITUDE below LOCK_THR. Two more updates cover the dump that was
    // under way and the rounding of the filter.
    locked = 1'b0;
    fading = 1'b1;
    uplink_off = 1'b1;
    fade_updates = $rtoi($ceil($ln($itor(amp_word) / $itor(lock_thr)) /
                               -$ln(1.0 - 2.0 ** (-$itor(amp_shift))))) + 2 + loss_cnt;
    waited = 0;
    while (return_tick < 0 && waited < fade_updates * DUMP_CLOCKS) begin
      @(posedge clk);
      waited++;
    end
    repeat (DUMP_CLOCKS) @(posedge clk);
    fading = 1'b0;
    if (return_tick < 0)
      note("loss return", $sformatf("still in state %0d with a weak run of %0d after %0d updates",
                                    seq_field, weak_field, fade_updates));
    if (weak_steps != loss_cnt - 1 || loss_events != 1 || loss_tick < weak_tick ||
        loss_tick > return_tick + DUMP_CLOCKS)
      note("loss checks run", $sformatf(
           "%0d weak steps, %0d evt_loss, return %0d and evt_loss %0d clocks after the last step",
           weak_steps, loss_events, return_tick - weak_tick, loss_tick - weak_tick));

    $display("FREQ %h, mean %0.2f words against %0.2f (%0.1f chip/s, error %0.6f to %0.6f chip)",
             freq_word, freq_mean, freq_expected, rc, error_start, error_end);
    $display("INT_HI %h, mean INT %0.0f words against the offset %0.0f, limit %0.0f",
             int_word[63:32], int_mean, offset_word, int_limit);
    $display("AMPLITUDE %0d to %0d, RECIP %0d, bias %0.4f ns, %0d updates", amp_min, amp_max,
             recip_word, bias_ns, samples);
    $display("checks: %0d RECIP, %0d COUNT, %0d phase, %0d strong-run steps", recip_checks,
             midchip_checks, phase_checks, strong_steps);
    $display("uplink off: %0d weak steps, return and evt_loss %0d and %0d clocks on, %0d updates",
             weak_steps, return_tick - weak_tick, loss_tick - weak_tick, waited / DUMP_CLOCKS);

    if (failures == 0) begin
      $display("TEST PASSED: %s", TEST_NAME);
      $finish;
    end else begin
      foreach (check_failures[check]) $display("%s: %0d failures", check, check_failures[check]);
      $display("TEST FAILED: %s: %0d checks failed", TEST_NAME, failures);
      $fatal(1, TEST_NAME);
    end
  end

endmodule
