// rbx_xnco with the carrier NCO: two commits 1 to 30 clocks apart, exact from the first apply after
// the second, or 26 clocks after it when no word waits. Also a commit that disables the unit late
// in a held apply, followed 1 to 6 clocks later by one into coherent mode.
module tb_xnco_commits;

  `include "rbx_defs.vh"
  `include "rbx_xnco_regs.vh"

  localparam integer NCFG = RBX_XNCO_NCFG;
  localparam integer NSTAT = RBX_XNCO_NSTAT;
  localparam integer GAP_MAX = 30;
  localparam integer LOAD_BY = 26;
  localparam integer WINDOW = 200;
  localparam integer ACK_BY = 40;
  localparam integer WATCHDOG = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: xnco_commits: watchdog after %0d clocks", WATCHDOG);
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

  // carrier NCO
  reg nco_req = 1'b0;
  reg [39:0] nco_req_word = '0;
  wire [39:0] cpll_phase;
  wire [39:0] cpll_freq;
  wire [39:0] cpll_freq_next;
  wire cpll_freq_new;
  wire cpll_apply;
  wire apply_hold;

  wire [39:0] xnco_phase;
  wire [11:0] xnco_rem;
  wire [11:0] xnco_m;
  wire [11:0] xnco_n;
  wire xnco_exact;

  rbx_cpll_nco u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .nco_req       (nco_req),
      .nco_req_word  (nco_req_word),
      .apply_hold    (apply_hold),
      .cpll_phase    (cpll_phase),
      .cpll_freq     (cpll_freq),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new (cpll_freq_new),
      .cpll_apply    (cpll_apply)
  );

  rbx_xnco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_shadow    (cfg_shadow),
      .cfg_committed (cfg_committed),
      .cfg_reload    (cfg_reload),
      .cfg_pending   (cfg_pending),
      .cfg_ack       (cfg_ack),
      .stat_data     (stat_data),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new (cpll_freq_new),
      .cpll_apply    (cpll_apply),
      .cpll_freq     (cpll_freq),
      .ref_run       (1'b1),
      .ref_change    (1'b0),
      .ref_reset     (1'b0),
      .apply_hold    (apply_hold),
      .xnco_phase    (xnco_phase),
      .xnco_rem      (xnco_rem),
      .xnco_m        (xnco_m),
      .xnco_n        (xnco_n),
      .xnco_exact    (xnco_exact)
  );

  rbx_turnaround_chk u_turnaround_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .cpll_phase(cpll_phase),
      .xnco_phase(xnco_phase),
      .xnco_rem  (xnco_rem),
      .xnco_m    (xnco_m),
      .xnco_n    (xnco_n),
      .xnco_exact(xnco_exact)
  );

  task automatic fail(input string what);
    begin
      $display("TEST FAILED: xnco_commits: %s at clock %0d", what, cycles);
      $fatal(1, "xnco");
    end
  endtask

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

  wire [39:0] st_inc = {stat_data[32*RBX_XNCO_S_Q_HI+:8], stat_data[32*RBX_XNCO_S_Q_LO+:32]};
  wire [11:0] st_step = stat_data[32*RBX_XNCO_S_REM+RBX_XNCO_REM_STEP_LSB+:12];

  // q and r against floor division after every apply while exact
  reg apply_last = 1'b0;
  reg [39:0] want_q;
  integer want_r;
  integer applies_checked = 0;
  integer longest_hold = 0;
  integer hold_run = 0;

  always @(posedge clk) begin
    #1;
    if (rst_n && apply_last && xnco_exact) begin
      ratio_ref(cpll_freq, xnco_m, xnco_n, want_q, want_r);
      if (st_inc !== want_q || st_step != want_r) begin
        $display("F %0d M %0d N %0d: q %h r %0d, want %h r %0d", $signed(cpll_freq), xnco_m,
                 xnco_n, st_inc, st_step, want_q, want_r);
        fail("q or r");
      end
      applies_checked = applies_checked + 1;
    end
    apply_last = cpll_apply;
    if (rst_n && u_nco.nco_due && apply_hold) begin
      hold_run = hold_run + 1;
      if (hold_run > longest_hold) longest_hold = hold_run;
    end else begin
      hold_run = 0;
    end
  end

  // A commit is written at a negative edge and counts from its acknowledge. Returns whether a word
  // was waiting for its apply on that clock. A commit not taken in its first clock must be taken in
  // the clock after an apply (rows T6 and T7 of the turnaround table).
  integer ack_clock;
  reg ack_waiting;
  integer apply_clock = -1;

  always @(negedge clk) if (cpll_apply) apply_clock = cycles;

  task automatic commit_words(input bit en, input bit coherent, input integer m, input integer n);
    reg [32*NCFG-1:0] words;
    integer k;
    begin
      words = '0;
      words[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_EN] = en;
      words[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT] = coherent;
      words[32*RBX_XNCO_W_M+:32] = m;
      words[32*RBX_XNCO_W_N+:32] = n;
      words[32*RBX_XNCO_W_FREQ_LO+:32] = 32'h1234_5678;
      @(negedge clk);
      cfg_shadow  = words;
      cfg_pending = 1'b1;
      #1;
      k = 0;
      while (!cfg_ack) begin
        @(negedge clk);
        #1;
        k = k + 1;
        if (k > ACK_BY) fail("commit not taken");
      end
      ack_clock   = cycles;
      ack_waiting = dut.xnco_req_pending_q | cpll_freq_new;
      if (k > 0 && apply_clock != ack_clock - 1)
        fail($sformatf("commit waited %0d clocks and was not taken after an apply", k));
    end
  endtask

  task automatic commit(input bit coherent, input integer m, input integer n);
    commit_words(1'b1, coherent, m, n);
  endtask

  // one carrier word request, issued by the NCO once it is free
  task automatic request_word();
    begin
      @(negedge clk);
      nco_req = 1'b1;
      nco_req_word = {$urandom, $urandom};
      @(negedge clk);
      nco_req = 1'b0;
    end
  endtask

  // From the second commit: exact from the first apply after it if a word waited, else from
  // LOAD_BY clocks after it, and then to the end of the window.
  task automatic check_return(input string what);
    integer k;
    integer from;
    reg waiting;
    begin
      waiting = ack_waiting;
      from = waiting ? -1 : LOAD_BY;
      for (k = 1; k <= WINDOW; k = k + 1) begin
        @(posedge clk);
        #2;
        if (waiting && from < 0 && apply_last) from = k + 1;
        if (from >= 0 && k >= from && !xnco_exact)
          fail($sformatf("%s: not exact %0d clocks after the second commit", what, k));
      end
      if (from < 0) fail($sformatf("%s: no apply after the second commit", what));
    end
  endtask

  integer gap;
  integer kind;
  integer lead;
  integer episodes = 0;
  integer deferred = 0;
  integer ratio_a_m, ratio_a_n, ratio_b_m, ratio_b_n;
  integer first_ack;
  string what;

  // An M/N commit 8 clocks before the apply holds it for about 16 clocks. A commit that disables
  // the unit at count `late` of the word ends the hold, and the commit into coherent mode `pair_gap`
  // clocks later must still find the apply with its result, or wait until it has passed (row T10 of
  // the turnaround table).
  integer late;
  integer disable_deferred = 0;
  integer disable_held = 0;

  task automatic disable_late(input integer pair_gap, input integer at_count);
    integer disable_ack;
    begin
      request_word();
      @(posedge cpll_freq_new);
      repeat (RBX_APPLY_LATENCY - 8) @(posedge clk);
      commit(1'b1, 880, 749);
      while (u_nco.nco_count_q < at_count - 1) @(negedge clk);
      if (u_nco.nco_outstanding_q && !cpll_apply) disable_held = disable_held + 1;
      commit_words(1'b0, 1'b0, 880, 749);
      disable_ack = ack_clock;
      repeat (pair_gap - 1) @(negedge clk);
      commit(1'b1, 240, 221);
      if (ack_clock - disable_ack > pair_gap) disable_deferred = disable_deferred + 1;
    end
  endtask

  // first commit of a pair, then the second gap clocks after it
  task automatic commit_pair(input integer pair_kind, input integer pair_gap);
    begin
      if (pair_kind == 0) commit(1'b1, ratio_b_m, ratio_b_n);
      else commit(1'b0, ratio_b_m, ratio_b_n);
      first_ack = ack_clock;
      repeat (pair_gap - 1) @(negedge clk);
      commit(1'b1, ratio_a_m, ratio_a_n);
      if (ack_clock - first_ack > pair_gap) deferred = deferred + 1;
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;

    ratio_a_m = 240;
    ratio_a_n = 221;
    commit(1'b1, ratio_a_m, ratio_a_n);
    request_word();
    repeat (150) @(posedge clk);

    for (gap = 1; gap <= GAP_MAX; gap = gap + 1) begin
      for (kind = 0; kind < 2; kind = kind + 1) begin
        // M/N pairs move between three ratios, mode pairs leave and enter coherent mode
        ratio_b_m = (gap % 3 == 0) ? 880 : (gap % 3 == 1) ? 3599 : 4095;
        ratio_b_n = (gap % 3 == 0) ? 749 : (gap % 3 == 1) ? 3344 : 1;
        ratio_a_m = (kind == 0) ? ((gap % 2 == 0) ? 1 : 240) : ratio_b_m;
        ratio_a_n = (kind == 0) ? ((gap % 2 == 0) ? 4095 : 221) : ratio_b_n;

        // both commits while one word waits, the first 1, 9 or 17 clocks before its apply
        for (lead = 1; lead <= 17; lead = lead + 8) begin
          request_word();
          @(posedge cpll_freq_new);
          repeat (RBX_APPLY_LATENCY - lead) @(posedge clk);
          commit_pair(kind, gap);
          what = $sformatf("gap %0d, %s, first commit %0d clocks before the apply", gap,
                           kind == 0 ? "M/N" : "mode", lead);
          check_return(what);
          episodes = episodes + 1;
        end

        // a new word between the commits, on a held word
        wait (!u_nco.nco_outstanding_q);
        repeat (70) @(posedge clk);
        fork
          commit_pair(kind, gap);
          begin
            repeat (gap / 2) @(posedge clk);
            request_word();
          end
        join
        check_return($sformatf("gap %0d, %s, new word between", gap, kind == 0 ? "M/N" : "mode"));
        episodes = episodes + 1;

        // no new word at all
        wait (!u_nco.nco_outstanding_q);
        repeat (70) @(posedge clk);
        commit_pair(kind, gap);
        check_return($sformatf("gap %0d, %s, held word", gap, kind == 0 ? "M/N" : "mode"));
        episodes = episodes + 1;
      end
    end

    for (gap = 1; gap <= 6; gap = gap + 1) begin
      for (late = 56; late <= 62; late = late + 3) begin
        wait (!u_nco.nco_outstanding_q);
        repeat (70) @(posedge clk);
        disable_late(gap, late);
        check_return($sformatf("disable at count %0d, coherent %0d clocks later", late, gap));
        episodes = episodes + 1;
      end
    end

    if (u_turnaround_chk.fail_count != 0) fail("turnaround checker");
    if (u_turnaround_chk.check_count < 10000) fail("turnaround checker saw too few exact clocks");
    if (longest_hold > RBX_APPLY_HOLD_MAX) fail("apply held past its limit");
    if (deferred == 0) fail("no second commit had to wait for an apply");
    if (disable_held < 15) fail("too few disabling commits found the apply held");
    if (disable_deferred == 0) fail("no commit after a disabling one had to wait for an apply");
    $display("xnco_commits: %0d pairs, %0d second commits deferred, %0d applies checked", episodes,
             deferred, applies_checked);
    $display("xnco_commits: longest apply hold %0d clocks, %0d clocks", longest_hold, cycles);
    $display("xnco_commits: %0d disabling commits in a held apply, %0d coherent commits after them deferred",
             disable_held, disable_deferred);
    $display("TEST PASSED: xnco_commits");
    $finish;
  end

endmodule
