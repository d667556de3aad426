// rbx_xnco: exact M/N relation every clock, q and r against floor division, mode switches and commits
// at every distance from an apply, with a moving, constant or held uplink word
module tb_xnco_exact;

  `include "rbx_defs.vh"
  `include "rbx_xnco_regs.vh"

  localparam integer NCFG = RBX_XNCO_NCFG;
  localparam integer NSTAT = RBX_XNCO_NSTAT;
  localparam integer PAIRS = 6;
  localparam integer REQUESTS = 14;
  localparam integer WATCHDOG = 200000;
  localparam integer HOLD_MAX = RBX_APPLY_HOLD_MAX;
  // a commit with no word waiting must be exact this many clocks later
  localparam integer LOAD_BY = 26;
  // a coherent commit this many clocks phase_before an apply must be exact after it
  localparam integer EXACT_BY = 30;

  // seeded copies of this test run under their own names
  string test_name = "xnco_exact";

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", test_name, WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // register file stand-in
  reg [32*NCFG-1:0] cfg_shadow = RBX_XNCO_CFG_RESET;
  reg [32*NCFG-1:0] cfg_committed = RBX_XNCO_CFG_RESET;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;

  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  // carrier loop stand-in: new word, apply RBX_APPLY_LATENCY clocks later
  reg     [39:0] cpll_freq_next = '0;
  reg            cpll_freq_new = 1'b0;
  reg            cpll_apply = 1'b0;
  reg     [39:0] up_phase = '0;
  reg     [39:0] up_freq = '0;
  reg            cpll_run = 1'b0;
  reg            cpll_constant = 1'b0;
  wire           apply_hold;
  integer        cpll_held = 0;
  integer        longest_hold = 0;
  integer        cpll_wait = 100;
  integer        cpll_apply_in = -1;
  integer        cpll_requests = 0;

  wire    [39:0] xnco_phase;
  wire    [11:0] xnco_rem;
  wire    [11:0] xnco_m;
  wire    [11:0] xnco_n;
  wire           xnco_exact;

  rbx_xnco dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new(cpll_freq_new),
      .cpll_apply(cpll_apply),
      .cpll_freq(up_freq),
      .ref_run(1'b1),
      .ref_change(1'b0),
      .ref_reset (1'b0),
      .apply_hold(apply_hold),
      .xnco_phase(xnco_phase),
      .xnco_rem(xnco_rem),
      .xnco_m(xnco_m),
      .xnco_n(xnco_n),
      .xnco_exact(xnco_exact)
  );

  rbx_turnaround_chk u_turnaround_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .cpll_phase(up_phase),
      .xnco_phase(xnco_phase),
      .xnco_rem  (xnco_rem),
      .xnco_m    (xnco_m),
      .xnco_n    (xnco_n),
      .xnco_exact(xnco_exact)
  );

  function automatic [39:0] random_word(input integer kind);
    reg [39:0] w;
    begin
      case (kind % 8)
        0: w = 40'h7f_ffff_ffff;
        1: w = 40'h80_0000_0000;
        2: w = 40'd0;
        3: w = {40{1'b1}};
        4: w = 40'($signed($urandom % 2000001) - 1000000);
        default: w = {$urandom, $urandom};
      endcase
      random_word = w;
    end
  endfunction

  integer word_kind = 0;

  // the carrier loop shares the core reset
  always @(posedge clk) begin
    cpll_freq_new <= 1'b0;
    cpll_apply    <= 1'b0;
    up_phase      <= up_phase + up_freq;
    if (!rst_n) begin
      up_phase <= '0;
      up_freq <= '0;
      cpll_freq_next <= '0;
      cpll_apply_in <= -1;
    end
    if (cpll_apply) up_freq <= cpll_freq_next;

    // a due apply waits while held, as in the carrier loop
    if (cpll_apply_in == 0) begin
      if (apply_hold && cpll_held < HOLD_MAX) begin
        cpll_held <= cpll_held + 1;
        if (cpll_held + 1 > longest_hold) longest_hold <= cpll_held + 1;
      end else begin
        cpll_apply <= 1'b1;
        cpll_held <= 0;
        cpll_apply_in <= -1;
      end
    end else if (cpll_apply_in > 0) begin
      cpll_apply_in <= cpll_apply_in - 1;
    end

    // As in the carrier loop, a new word is issued only once the previous one is applied.
    if (cpll_run && rst_n) begin
      if (cpll_wait == 0 && cpll_apply_in < 0 && !cpll_apply) begin
        if (!cpll_constant) begin
          cpll_freq_next <= random_word(word_kind + ($urandom % 3 == 0 ? $urandom % 4 : 4));
        end
        word_kind <= word_kind + 1;
        cpll_freq_new <= 1'b1;
        cpll_apply_in <= RBX_APPLY_LATENCY - 1;
        cpll_requests <= cpll_requests + 1;
        cpll_wait <= 63 + ($urandom % 140);
      end else if (cpll_wait != 0) begin
        cpll_wait <= cpll_wait - 1;
      end
    end
  end

  // floor division reference: M*F = N*q + r, 0 <= r < N, q modulo 2^40
  task automatic ratio_ref(input [39:0] f, input integer m, input integer n, output [39:0] q,
                           output integer r);
    longint p, qq, rr;
    begin
      p  = longint'($signed(f)) * m;
      qq = p / n;
      rr = p - qq * n;
      if (rr < 0) begin
        qq = qq - 1;
        rr = rr + n;
      end
      q = qq[39:0];
      r = int'(rr);
    end
  endtask

  task automatic fail(input string what);
    begin
      $display("TEST FAILED: %s: %s at clock %0d", test_name, what, cycles);
      $fatal(1, "xnco");
    end
  endtask

  // status fields
  wire [31:0] st_state = stat_data[32*RBX_XNCO_S_STATE+:32];
  wire [39:0] st_inc = {stat_data[32*RBX_XNCO_S_Q_HI+:8], stat_data[32*RBX_XNCO_S_Q_LO+:32]};
  wire [11:0] st_step = stat_data[32*RBX_XNCO_S_REM+RBX_XNCO_REM_STEP_LSB+:12];
  wire [11:0] st_acc = stat_data[32*RBX_XNCO_S_REM+RBX_XNCO_REM_ACC_LSB+:12];

  // previous-clock samples for the per-clock checks
  reg [39:0] p_phase, p_up_phase, p_inc;
  reg [11:0] p_rem, p_m, p_n;
  reg p_exact, p_valid = 1'b0;
  reg p_coherent, p_en, p_apply;
  reg [39:0] p_up_freq;
  integer last_enter = -100000;
  integer last_commit = -100000;
  integer exact_clocks = 0;
  integer applies_checked = 0;
  integer switches = 0;
  reg [39:0] want_q;
  integer want_r;
  longint lhs, rhs, modulus;
  reg [39:0] d_phase;

  always @(posedge clk) begin
    #1;
    if (rst_n && p_valid) begin
      d_phase = xnco_phase - p_phase;

      // exact relation over the step just taken
      if (p_exact) begin
        exact_clocks = exact_clocks + 1;
        modulus = longint'(p_n) << 40;
        lhs = longint'(p_n) * longint'(d_phase) + longint'(xnco_rem) - longint'(p_rem);
        rhs = longint'(p_m) * longint'($signed(up_phase - p_up_phase));
        if ((lhs - rhs) % modulus != 0) begin
          $display("M %0d N %0d dP %0d R %0d->%0d F %0d", p_m, p_n, d_phase, p_rem, xnco_rem,
                   $signed(p_up_freq));
          fail("exact relation");
        end
        if (p_rem >= p_n) fail("R not below N while exact");
      end

      // the phase only ever advances by the increment in force, plus a carry
      if (d_phase != p_inc && d_phase != p_inc + 40'd1) begin
        $display("dP %h inc %h", d_phase, p_inc);
        fail("phase jump");
      end

      // q and r follow every apply while exact
      if (p_apply && xnco_exact) begin
        ratio_ref(up_freq, xnco_m, xnco_n, want_q, want_r);
        if (st_inc !== want_q || st_step != want_r) begin
          $display("F %0d M %0d N %0d: q %h r %0d, want %h r %0d", $signed(up_freq), xnco_m,
                   xnco_n, st_inc, st_step, want_q, want_r);
          fail("q or r");
        end
        applies_checked = applies_checked + 1;
      end

      // an apply well after a coherent commit must make the relation exact
      if (p_apply && p_coherent && cycles - last_enter > EXACT_BY && cycles - last_commit > 1 && !xnco_exact)
        fail("not exact after apply");
    end

    p_phase    = xnco_phase;
    p_up_phase = up_phase;
    p_up_freq  = up_freq;
    p_rem      = xnco_rem;
    p_m        = xnco_m;
    p_n        = xnco_n;
    p_exact    = xnco_exact;
    p_inc      = st_inc;
    p_coherent = st_state[RBX_XNCO_STATE_COHERENT];
    p_en       = st_state[RBX_XNCO_STATE_EN];
    p_apply    = cpll_apply;
    p_valid    = rst_n;
  end

  // commit through the register stand-in; xnco must take it on the same clock
  task automatic commit(input bit en, input bit coherent, input integer m, input integer n,
                        input [39:0] freq);
    reg [32*NCFG-1:0] words;
    begin
      words = '0;
      words[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_EN] = en;
      words[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT] = coherent;
      words[32*RBX_XNCO_W_M+:32] = m;
      words[32*RBX_XNCO_W_N+:32] = n;
      words[32*RBX_XNCO_W_FREQ_LO+:32] = freq[31:0];
      words[32*RBX_XNCO_W_FREQ_HI+:32] = {{24{freq[39]}}, freq[39:32]};
      @(negedge clk);
      cfg_shadow  = words;
      cfg_pending = 1'b1;
      #1;
      // an apply clock is no boundary, so the commit may wait one clock
      if (!cfg_ack) begin
        if (!cpll_apply) fail("commit not taken at once");
        @(negedge clk);
        #1;
        if (!cfg_ack) fail("commit not taken one clock after an apply");
      end
      if (en && coherent && (!st_state[RBX_XNCO_STATE_COHERENT] || m != xnco_m || n != xnco_n)) begin
        last_enter = cycles + 1;
      end
      last_commit = cycles + 1;
      switches = switches + 1;
      @(posedge clk);
      #2;
      if (xnco_exact && en && coherent && last_enter == cycles) fail("exact after a ratio commit");
      if (en && coherent && last_enter == cycles && !st_state[RBX_XNCO_STATE_BUSY])
        fail("divider not rerun after a coherent or ratio commit");
    end
  endtask

  // non-coherent: the increment is the word, from the clock after the commit
  task automatic check_noncoherent(input [39:0] freq, input integer clocks);
    reg [39:0] phase_before;
    integer k;
    begin
      for (k = 0; k < clocks; k = k + 1) begin
        phase_before = xnco_phase;
        @(posedge clk);
        #2;
        if (xnco_phase - phase_before != freq) fail("non-coherent increment");
        if (xnco_exact) fail("exact in non-coherent mode");
      end
    end
  endtask

  integer late_commits = 0;

  // exact within a number of clocks, with no apply needed
  task automatic check_exact_within(input integer clocks, input string what);
    integer k;
    begin
      k = 0;
      while (!xnco_exact && k < clocks) begin
        @(posedge clk);
        #2;
        k = k + 1;
      end
      if (!xnco_exact) fail({"not exact after ", what});
    end
  endtask

  // A coherent commit a given number of clocks before the apply of a waiting word. The first apply
  // after it must load the result, and a commit on the apply clock itself waits one clock, after
  // which no word is waiting and the result is loaded as soon as it is there.
  task automatic commit_before_apply(input integer distance, input integer m, input integer n);
    integer waited;
    begin
      @(posedge cpll_freq_new);
      repeat (RBX_APPLY_LATENCY - distance) @(posedge clk);
      commit(1'b1, 1'b1, m, n, nc_word);
      if (distance == 0) begin
        check_exact_within(LOAD_BY, $sformatf("a commit on an apply (M %0d N %0d)", m, n));
      end else begin
        waited = 0;
        while (!cpll_apply) begin
          @(posedge clk);
          #2;
          waited = waited + 1;
        end
        @(posedge clk);
        #2;
        if (!xnco_exact)
          fail($sformatf("not exact from the first apply after a commit %0d clocks before it",
                         distance));
        late_commits = late_commits + 1;
      end
    end
  endtask

  integer pair;
  integer distance;
  integer word_pass;
  integer next_m;
  integer next_n;
  integer mm[0:PAIRS-1];
  integer nn[0:PAIRS-1];
  integer start_requests;
  reg [39:0] nc_word;

  initial begin
    mm[0] = 240;
    nn[0] = 221;
    mm[1] = 880;
    nn[1] = 749;
    mm[2] = 3599;
    nn[2] = 3344;
    mm[3] = 1;
    nn[3] = 1;
    mm[4] = 4095;
    nn[4] = 1;
    mm[5] = 1;
    nn[5] = 4095;

    if (!$value$plusargs("name=%s", test_name)) test_name = "xnco_exact";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    repeat (3) @(posedge clk);

    // quiet after reset, then non-coherent
    if (xnco_exact || xnco_phase != 0) fail("not quiet after reset");
    nc_word = 40'h12_3456_789a;
    commit(1'b1, 1'b0, 240, 221, nc_word);
    check_noncoherent(nc_word, 20);
    cpll_run = 1'b1;

    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      // into coherent mode at a random point of the request cycle
      repeat ($urandom % 150) @(posedge clk);
      commit(1'b1, 1'b1, mm[pair], nn[pair], nc_word);
      start_requests = cpll_requests;
      wait (cpll_requests >= start_requests + REQUESTS / 2);

      // out to non-coherent and back, phase continuous both ways
      repeat ($urandom % 100) @(posedge clk);
      nc_word = {$urandom, $urandom};
      commit(1'b1, 1'b0, mm[pair], nn[pair], nc_word);
      check_noncoherent(nc_word, 50 + $urandom % 100);
      commit(1'b1, 1'b1, mm[pair], nn[pair], nc_word);
      start_requests = cpll_requests;
      wait (cpll_requests >= start_requests + REQUESTS / 2);
      @(posedge clk);
      #2;
      if (!xnco_exact) fail("not exact after requests");
    end

    // commits at every distance before an apply, into coherent mode and to a new ratio, with a
    // moving and then a constant uplink word: exact from the first apply after the commit
    for (word_pass = 0; word_pass < 2; word_pass = word_pass + 1) begin
      cpll_constant = (word_pass == 1);
      for (distance = 0; distance <= 27; distance = distance + 1) begin
        for (pair = 0; pair < 2; pair = pair + 1) begin
          if (pair == 0) begin
            commit(1'b1, 1'b0, mm[distance % PAIRS], nn[distance % PAIRS], nc_word);
            next_m = mm[distance % PAIRS];
            next_n = nn[distance % PAIRS];
          end else begin
            next_m = mm[(distance + 1) % PAIRS];
            next_n = nn[(distance + 1) % PAIRS];
            if (next_m == xnco_m && next_n == xnco_n) next_m = next_m + 1;
          end
          commit_before_apply(distance, next_m, next_n);
        end
      end
    end
    cpll_constant = 1'b0;

    // a held word: no new word after the commit, so the result is loaded as soon as it is there
    cpll_run = 1'b0;
    wait (cpll_apply_in < 0 && !cpll_apply);
    repeat (5) @(posedge clk);
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      commit(1'b1, 1'b0, mm[pair], nn[pair], nc_word);
      repeat (10) @(posedge clk);
      commit(1'b1, 1'b1, mm[pair], nn[pair], nc_word);
      check_exact_within(LOAD_BY, "into coherent mode on a held word");
      repeat (50) @(posedge clk);
      commit(1'b1, 1'b1, mm[(pair + 1) % PAIRS], nn[(pair + 1) % PAIRS], nc_word);
      check_exact_within(LOAD_BY, "new ratio on a held word");
      repeat (50) @(posedge clk);
      if (!xnco_exact) fail("exact lost on a held word");
    end
    cpll_run = 1'b1;

    // a ratio changed while non-coherent, then coherent mode with that ratio between a request and
    // its apply: the request's result used the old ratio, so entering must rerun the divider
    commit(1'b1, 1'b0, mm[1], nn[1], nc_word);
    @(posedge cpll_freq_new);
    repeat (2) @(posedge clk);
    commit(1'b1, 1'b0, mm[2], nn[2], nc_word);
    commit(1'b1, 1'b1, mm[2], nn[2], nc_word);
    @(posedge cpll_apply);
    @(posedge clk);
    #2;
    if (!xnco_exact) fail("not exact after entering with a ratio set while non-coherent");

    // core reset alone: the committed coherent setting returns and is exact after the first apply
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (xnco_exact || xnco_phase != 0) fail("not reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    last_enter = cycles + 1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    #2;
    if (xnco_m != mm[2] || xnco_n != nn[2] || !st_state[RBX_XNCO_STATE_COHERENT])
      fail("committed setting not reloaded");
    start_requests = cpll_requests;
    wait (cpll_requests >= start_requests + REQUESTS / 2);
    @(posedge clk);
    #2;
    if (!xnco_exact) fail("not exact after reset");

    // disable: the phase holds
    commit(1'b0, 1'b0, 240, 221, 40'd0);
    check_noncoherent(40'd0, 20);

    if (applies_checked < PAIRS * REQUESTS / 2) fail("too few applies checked");
    if (late_commits < 108) fail("too few commits before an apply");
    if (u_turnaround_chk.fail_count != 0) fail("turnaround checker");
    if (u_turnaround_chk.check_count < 1000) fail("turnaround checker saw too few exact clocks");
    $display("xnco: %0d exact clocks, %0d applies checked, %0d commits, %0d requests in %0d clocks",
             exact_clocks, applies_checked, switches, cpll_requests, cycles);
    $display("xnco: %0d commits 1 to 27 clocks before an apply, longest apply hold %0d clocks",
             late_commits, longest_hold);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
