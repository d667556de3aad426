// rbx_xnco STATE.BUSY and STATE.READY at every clock around words, commits, switches and holds
module tb_xnco_status;

  `include "rbx_defs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_ref_regs.vh"

  localparam integer NCFG = RBX_XNCO_NCFG;
  localparam integer NSTAT = RBX_XNCO_NSTAT;
  localparam integer PERIOD = 64;
  localparam integer LATENCY = RBX_APPLY_LATENCY;
  localparam integer RATIO_CLOCKS = 24;
  localparam integer WATCHDOG = 200000;

  // channel 1's words come this many clocks after channel 0's
  localparam integer SLOT_1 = 29;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  string  name = "xnco_status";
  string  which = "word";

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", name, WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // turnaround group of the register file
  reg [32*NCFG-1:0] x_shadow = RBX_XNCO_CFG_RESET;
  reg [32*NCFG-1:0] x_committed = RBX_XNCO_CFG_RESET;
  reg x_reload = 1'b0;
  reg x_pending = 1'b0;
  wire x_ack;
  wire [32*NSTAT-1:0] x_stat;

  always @(posedge clk) begin
    if (x_ack) begin
      x_committed <= x_shadow;
      x_pending   <= 1'b0;
    end
  end

  // reference group of the register file
  reg [32*RBX_REF_NCFG-1:0] r_shadow = RBX_REF_CFG_RESET;
  reg [32*RBX_REF_NCFG-1:0] r_committed = RBX_REF_CFG_RESET;
  reg r_reload = 1'b0;
  reg r_pending = 1'b0;
  wire r_ack;
  wire [32*RBX_REF_NSTAT-1:0] r_stat;

  always @(posedge clk) begin
    if (r_ack) begin
      r_committed <= r_shadow;
      r_pending   <= 1'b0;
    end
  end

  // carrier NCOs, each reset while its channel is held, asked for a new word in every clock
  reg [1:0] hold = 2'b00;
  reg [1:0] req_on = 2'b00;
  wire [39:0] nco_phase[0:1];
  wire [39:0] nco_freq[0:1];
  wire [39:0] nco_next[0:1];
  wire [1:0] nco_new;
  wire [1:0] nco_apply;
  wire [1:0] nco_hold;
  wire [39:0] ramp_word[0:1];

  assign ramp_word[0] = 40'd123456789 + 40'd1237 * cycles;
  assign ramp_word[1] = 40'd98765432 - 40'd1553 * cycles;

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_channel
      rbx_cpll_nco u_nco (
          .clk           (clk),
          .rst_n         (rst_n && !hold[ch]),
          .nco_req       (req_on[ch]),
          .nco_req_word  (ramp_word[ch]),
          .apply_hold    (nco_hold[ch]),
          .cpll_phase    (nco_phase[ch]),
          .cpll_freq     (nco_freq[ch]),
          .cpll_freq_next(nco_next[ch]),
          .cpll_freq_new (nco_new[ch]),
          .cpll_apply    (nco_apply[ch])
      );
    end
  endgenerate

  // reference selection, both channels in lock
  wire ref_sel;
  wire ref_change;
  wire evt_change;

  rbx_refsel #(
      .NCFG (RBX_REF_NCFG),
      .NSTAT(RBX_REF_NSTAT)
  ) u_refsel (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (r_shadow),
      .cfg_committed(r_committed),
      .cfg_reload   (r_reload),
      .cfg_pending  (r_pending),
      .cfg_ack      (r_ack),
      .stat_data    (r_stat),
      .lock0        (1'b1),
      .lock1        (1'b1),
      .ref_sel      (ref_sel),
      .ref_change   (ref_change),
      .evt_change   (evt_change)
  );

  wire [39:0] ref_phase = ref_sel ? nco_phase[1] : nco_phase[0];
  wire [39:0] ref_freq = ref_sel ? nco_freq[1] : nco_freq[0];
  wire [39:0] ref_next = ref_sel ? nco_next[1] : nco_next[0];
  wire ref_new = ref_sel ? nco_new[1] : nco_new[0];
  wire ref_apply = ref_sel ? nco_apply[1] : nco_apply[0];
  wire ref_run = ref_sel ? !hold[1] : !hold[0];

  reg [1:0] hold_q = 2'b00;
  always @(posedge clk) hold_q <= hold;
  wire [1:0] hold_start = hold & ~hold_q;
  wire ref_reset = ref_sel ? hold_start[1] : hold_start[0];
  wire apply_hold;
  assign nco_hold = ref_sel ? {apply_hold, 1'b0} : {1'b0, apply_hold};

  wire [39:0] xnco_phase;
  wire [11:0] xnco_rem;
  wire [11:0] xnco_m;
  wire [11:0] xnco_n;
  wire xnco_exact;

  rbx_xnco dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_shadow    (x_shadow),
      .cfg_committed (x_committed),
      .cfg_reload    (x_reload),
      .cfg_pending   (x_pending),
      .cfg_ack       (x_ack),
      .stat_data     (x_stat),
      .cpll_freq_next(ref_next),
      .cpll_freq_new (ref_new),
      .cpll_apply    (ref_apply),
      .apply_hold    (apply_hold),
      .ref_change    (ref_change),
      .ref_run       (ref_run),
      .ref_reset     (ref_reset),
      .cpll_freq     (ref_freq),
      .xnco_phase    (xnco_phase),
      .xnco_rem      (xnco_rem),
      .xnco_m        (xnco_m),
      .xnco_n        (xnco_n),
      .xnco_exact    (xnco_exact)
  );

  rbx_turnaround_chk u_turnaround_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .cpll_phase(ref_phase),
      .xnco_phase(xnco_phase),
      .xnco_rem  (xnco_rem),
      .xnco_m    (xnco_m),
      .xnco_n    (xnco_n),
      .xnco_exact(xnco_exact)
  );

  wire [31:0] st_state = x_stat[32*RBX_XNCO_S_STATE+:32];
  wire st_busy = st_state[RBX_XNCO_STATE_BUSY];
  wire st_ready = st_state[RBX_XNCO_STATE_READY];
  wire [39:0] st_inc = {x_stat[32*RBX_XNCO_S_Q_HI+:8], x_stat[32*RBX_XNCO_S_Q_LO+:32]};

  // floor division M*F = N*q + r, q modulo 2^40
  function automatic [39:0] ratio_q(input [39:0] f, input integer m, input integer n);
    longint p, qq;
    begin
      p  = longint'($signed(f)) * m;
      qq = p / n;
      if (p - qq * n < 0) qq = qq - 1;
      ratio_q = qq[39:0];
    end
  endfunction

  // Each case reports its first three mismatches of each check.
  string case_what = "start";
  integer case_count = 0;
  integer case_seen[string];

  task automatic report(input string check, input string expected, input string seen);
    begin
      if (!case_seen.exists({case_what, check})) begin
        case_seen[{case_what, check}] = 0;
        case_count = case_count + 1;
      end
      case_seen[{case_what, check}] += 1;
      if (case_seen[{case_what, check}] > 3) return;
      $display("CASE %s: %s: expected %s, seen %s (clock %0d)", case_what, check, expected, seen,
               cycles);
    end
  endtask

  task automatic settle();
    #2;
  endtask

  task automatic next_clock();
    begin
      @(posedge clk);
      settle();
    end
  endtask

  task automatic wait_word(input integer k);
    begin
      next_clock();
      while (!nco_new[k]) next_clock();
    end
  endtask

  task automatic expect_bits(input string where, input bit busy, input bit ready);
    begin
      string want;
      want = $sformatf("BUSY %0d READY %0d at %s", busy, ready, where);
      if (st_busy !== busy || st_ready !== ready)
        report("STATE", want, $sformatf("BUSY %0d READY %0d", st_busy, st_ready));
    end
  endtask

  // One word cycle of reference channel k from its word at k = 0, already in the clock of the
  // word: BUSY at k = 0 to 23, READY from the result at k = 24 to the apply at k = 48, both low from
  // k = 49, when Q shows the new q.
  task automatic check_word_cycle(input integer k, input integer m, input integer n);
    reg [39:0] want;
    begin
      want = ratio_q(nco_next[k], m, n);
      for (int j = 0; j < PERIOD; j = j + 1) begin
        if (j > 0) next_clock();
        if (j == LATENCY && !nco_apply[k])
          report("apply", $sformatf("at k = %0d", LATENCY), "none");
        expect_bits($sformatf("k = %0d", j), j < RATIO_CLOCKS, j >= RATIO_CLOCKS && j <= LATENCY);
        if (j == LATENCY + 1 && st_inc !== want)
          report("Q after the apply", $sformatf("%h", want), $sformatf("%h", st_inc));
        if (j > LATENCY && !xnco_exact) report("EXACT after the apply", "set", "low");
      end
    end
  endtask

  function automatic [32*NCFG-1:0] xnco_words(input bit coherent, input integer m, input integer n);
    reg [32*NCFG-1:0] w;
    begin
      w = '0;
      w[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_EN] = 1'b1;
      w[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT] = coherent;
      w[32*RBX_XNCO_W_M+:32] = m;
      w[32*RBX_XNCO_W_N+:32] = n;
      w[32*RBX_XNCO_W_FREQ_LO+:32] = 32'h0bad_f00d;
      w[32*RBX_XNCO_W_FREQ_HI+:32] = 32'h10;
      xnco_words = w;
    end
  endfunction

  function automatic [31:0] policy_word(input [1:0] mode);
    reg [31:0] w;
    begin
      w = '0;
      w[RBX_REF_POLICY_MODE_LSB+:2] = mode;
      policy_word = w;
    end
  endfunction

  // a commit raised on the edge into the current clock, whose take is waited for
  task automatic xnco_commit(input bit coherent, input integer m, input integer n);
    begin
      x_shadow  <= xnco_words(coherent, m, n);
      x_pending <= 1'b1;
      settle();
      while (!x_ack) next_clock();
    end
  endtask

  task automatic wait_exact(input integer k);
    integer waited;
    begin
      waited = 0;
      while (!xnco_exact || waited < 4 * PERIOD) begin
        next_clock();
        waited = waited + 1;
        if (waited > 20 * PERIOD) begin
          $display("TEST FAILED: %s: not exact after %0d clocks (%s)", name, waited, case_what);
          $fatal(1, "exact");
        end
      end
      wait_word(k);
    end
  endtask

  // Words every 64 clocks at 240/221: the word cycle, then a commit out of coherent mode at k
  // while the divider runs and while its result waits. Both bits read low from the clock after
  // the take, also while the uncoupled NCO's words go on.
  integer leave_at[0:1] = '{10, 30};

  task automatic run_word_case();
    begin
      for (int c = 0; c < 4; c = c + 1) begin
        case_what = $sformatf("word cycle %0d", c);
        check_word_cycle(0, 240, 221);
        wait_word(0);
      end

      for (int i = 0; i < 2; i = i + 1) begin
        case_what = $sformatf("commit out of coherent mode pending from k = %0d", leave_at[i]);
        repeat (leave_at[i] - 1) next_clock();
        @(posedge clk);
        xnco_commit(1'b0, 240, 221);
        for (int j = 1; j <= 2 * PERIOD; j = j + 1) begin
          next_clock();
          expect_bits($sformatf("take + %0d", j), 1'b0, 1'b0);
        end
        @(posedge clk);
        xnco_commit(1'b1, 240, 221);
        wait_exact(0);
        case_what = "word cycle after the return to coherent mode";
        check_word_cycle(0, 240, 221);
        wait_word(0);
      end
    end
  endtask

  // A reference switch with the decision clock `offset` clocks after the old reference's word:
  // both bits low from the switch clock to the new reference's first word, which starts a division
  // as in any word cycle.
  task automatic switch_once(input bit to, input integer offset);
    integer decision;
    begin
      case_what = $sformatf("switch %0d->%0d, decision clock at k = %0d", !to, to, offset);
      wait_word(int'(!to));
      decision = cycles + offset;
      repeat (offset - 1) next_clock();
      @(posedge clk);
      r_shadow  <= policy_word(to ? RBX_REF_MODE_CH1 : RBX_REF_MODE_CH0);
      r_pending <= 1'b1;
      settle();
      if (!ref_change) report("decision clock", $sformatf("clock %0d", decision), "no ref_change");
      next_clock();
      while (!nco_new[to]) begin
        expect_bits($sformatf("S + %0d, before the new word", cycles - decision - 1), 1'b0, 1'b0);
        next_clock();
      end
      check_word_cycle(int'(to), 240, 221);
    end
  endtask

  // A hold of the reference's channel at k = offset of its word. The held channel makes no words,
  // so the division of its word in use starts in the switch clock and loads when it is done.
  task automatic hold_once(input integer offset);
    begin
      case_what = $sformatf("hold of channel 0 from k = %0d", offset);
      wait_word(0);
      repeat (offset - 1) next_clock();
      @(posedge clk);
      hold[0] <= 1'b1;
      settle();
      for (int j = 1; j <= 2 * PERIOD; j = j + 1) begin
        next_clock();
        expect_bits($sformatf("S + %0d", j - 1), j <= RATIO_CLOCKS, j == RATIO_CLOCKS + 1);
      end
      @(posedge clk);
      hold[0] <= 1'b0;
      settle();
      wait_exact(0);
    end
  endtask

  integer switch_at[0:3] = '{8, 30, 50, 2};

  initial begin
    if ($value$plusargs("case=%s", which)) name = {name, "_", which};
    void'($value$plusargs("name=%s", name));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    x_reload <= 1'b1;
    r_reload <= 1'b1;
    @(posedge clk);
    x_reload  <= 1'b0;
    r_reload  <= 1'b0;
    req_on[0] <= 1'b1;
    repeat (SLOT_1) @(posedge clk);
    if (which == "switch") req_on[1] <= 1'b1;
    repeat (10) @(posedge clk);
    xnco_commit(1'b1, 240, 221);
    wait_exact(0);

    if (which == "word") begin
      run_word_case();
    end else if (which == "switch") begin
      for (int i = 0; i < 4; i = i + 1) begin
        switch_once(1'b1, switch_at[i]);
        switch_once(1'b0, switch_at[i]);
      end
      hold_once(10);
      hold_once(30);
    end else begin
      $display("TEST FAILED: %s: unknown case %s", name, which);
      $fatal(1, "case");
    end

    $display("%s: turnaround checker %0d clocks, %0d failures, %0d clocks", name,
             u_turnaround_chk.check_count, u_turnaround_chk.fail_count, cycles);
    if (case_count != 0) begin
      $display("TEST FAILED: %s: %0d cases", name, case_count);
      $fatal(1, "cases");
    end
    if (u_turnaround_chk.fail_count != 0) begin
      $display("TEST FAILED: %s: turnaround checker", name);
      $fatal(1, "checker");
    end
    $display("TEST PASSED: %s", name);
    $finish;
  end

endmodule
