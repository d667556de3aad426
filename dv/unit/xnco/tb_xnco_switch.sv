// rbx_xnco with rbx_refsel and one carrier NCO a channel: reference switches against both channels' words
module tb_xnco_switch;

  `include "rbx_defs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_ref_regs.vh"

  localparam integer NCFG = RBX_XNCO_NCFG;
  localparam integer NSTAT = RBX_XNCO_NSTAT;
  localparam integer PERIOD = 64;
  localparam integer LATENCY = RBX_APPLY_LATENCY;
  localparam integer RATIOS = 6;
  localparam integer WATCHDOG = 1000000;

  // With no word to wait for, a commit (T2) or a switch to a channel that makes no words (T14)
  // loads q and r when the divider is done, and they and EXACT are up 25 clocks after the take or
  // the switch clock.
  localparam integer NO_WORD_LOAD = 25;

  // after a load, the relation is watched over two applies and at least this many clocks
  localparam integer WATCH_APPLIES = 2;
  localparam integer WATCH_CLOCKS = 2 * PERIOD + 8;

  // a load that has not come by then is reported and the switch given up
  localparam integer LOAD_GIVE_UP = PERIOD + LATENCY + RBX_APPLY_HOLD_MAX + 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: xnco_switch: watchdog after %0d clocks", WATCHDOG);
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

  // carrier NCOs, each reset while its channel is held
  reg [1:0] hold = 2'b00;
  reg [1:0] nco_req = 2'b00;
  reg [39:0] nco_req_word[0:1];
  wire [39:0] nco_phase[0:1];
  wire [39:0] nco_freq[0:1];
  wire [39:0] nco_next[0:1];
  wire [1:0] nco_new;
  wire [1:0] nco_apply;
  wire [1:0] nco_hold;

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_channel
      rbx_cpll_nco u_nco (
          .clk           (clk),
          .rst_n         (rst_n && !hold[ch]),
          .nco_req       (nco_req[ch]),
          .nco_req_word  (nco_req_word[ch]),
          .apply_hold    (nco_hold[ch]),
          .cpll_phase    (nco_phase[ch]),
          .cpll_freq     (nco_freq[ch]),
          .cpll_freq_next(nco_next[ch]),
          .cpll_freq_new (nco_new[ch]),
          .cpll_apply    (nco_apply[ch])
      );
    end
  endgenerate

  // reference selection
  reg [1:0] lock = 2'b11;
  reg [1:0] run = 2'b11;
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
      .lock0        (lock[0]),
      .lock1        (lock[1]),
      .ref_sel      (ref_sel),
      .ref_change   (ref_change),
      .evt_change   (evt_change)
  );

  // reference multiplexers, and the hold to the active reference only
  wire [39:0] ref_phase = ref_sel ? nco_phase[1] : nco_phase[0];
  wire [39:0] ref_freq = ref_sel ? nco_freq[1] : nco_freq[0];
  wire [39:0] ref_next = ref_sel ? nco_next[1] : nco_next[0];
  wire ref_new = ref_sel ? nco_new[1] : nco_new[0];
  wire ref_apply = ref_sel ? nco_apply[1] : nco_apply[0];
  wire ref_run = ref_sel ? run[1] : run[0];

  // first clock of a hold of the active reference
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

  // follows the active reference, as at the top level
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
  wire [39:0] st_inc = {x_stat[32*RBX_XNCO_S_Q_HI+:8], x_stat[32*RBX_XNCO_S_Q_LO+:32]};
  wire [11:0] st_step = x_stat[32*RBX_XNCO_S_REM+RBX_XNCO_REM_STEP_LSB+:12];
  wire [31:0] ref_state = r_stat[32*RBX_REF_S_STATE+:32];
  wire [31:0] ref_changes = r_stat[32*RBX_REF_S_CHANGES+:32];

  // word and apply instants of each channel
  integer word_clock[0:1];
  integer apply_clock[0:1];
  integer word_gap_bad = 0;
  bit slot_moved[0:1];
  integer longest_hold = 0;
  initial begin
    word_clock[0]  = -1000;
    word_clock[1]  = -1000;
    apply_clock[0] = -999;
    apply_clock[1] = -999;
  end

  // Word requests: channel 0 in slot 0 of every period, channel 1 in slot d. Both ramp, in
  // opposite directions and from different words, so every word differs from the last and
  // from the other channel's.
  integer slot = 0;
  integer slot_d = 3;
  reg [1:0] req_on = 2'b00;
  longint req_count[0:1];
  longint ramp_base[0:1];
  longint ramp_step[0:1];

  initial begin
    req_count[0] = 0;
    req_count[1] = 0;
    ramp_base[0] = 64'sd123456789;
    ramp_base[1] = -64'sd98765432;
    ramp_step[0] = 64'sd1237;
    ramp_step[1] = -64'sd1553;
    nco_req_word[0] = '0;
    nco_req_word[1] = '0;
  end

  // The NCO issues a word 2 clocks after its request unless the last word is less than a period
  // old or not yet applied. A request that would be queued is skipped instead, so that a held
  // apply costs one period and the words come back to their slot.
  localparam integer REQ_TO_WORD = 2;

  function automatic bit word_due(input integer k, input integer t);
    word_due = t + REQ_TO_WORD - word_clock[k] >= PERIOD && apply_clock[k] > word_clock[k];
  endfunction

  always @(posedge clk) begin
    nco_req <= 2'b00;
    slot <= (slot + 1) % PERIOD;
    for (int k = 0; k < 2; k = k + 1) begin
      if (req_on[k] && slot == (k == 0 ? 0 : slot_d) && word_due(k, cycles + 1)) begin
        nco_req[k] <= 1'b1;
        nco_req_word[k] <= 40'(ramp_base[k] + ramp_step[k] * req_count[k]);
        req_count[k] <= req_count[k] + 1;
      end
    end
  end

  // floor division: M*F = N*q + r, 0 <= r < N, q modulo 2^40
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

  function automatic bit relation_holds(input [39:0] d_dn, input [39:0] d_up, input integer d_rem,
                                        input integer m, input integer n);
    longint lhs, rhs, modulus;
    begin
      modulus = longint'(n) << 40;
      lhs = longint'(n) * longint'({24'd0, d_dn}) + longint'(d_rem);
      rhs = longint'(m) * longint'($signed(d_up));
      relation_holds = ((lhs - rhs) % modulus) == 0;
    end
  endfunction

  // Mismatches are collected per switch, one line per kind of check, and the run goes on.
  string case_what = "start";
  integer case_count = 0;
  integer case_lines = 0;
  bit case_seen[string];

  task automatic report_case(input string check, input string expected, input string seen);
    begin
      if (case_seen.exists(check)) return;
      case_seen[check] = 1'b1;
      case_count = case_count + 1;
      if (case_lines < 400)
        $display("CASE %s: %s: expected %s, seen %s (clock %0d)", case_what, check, expected, seen,
                 cycles);
      case_lines = case_lines + 1;
    end
  endtask

  // the register file's view of M and N, the last ones written
  integer want_m = RBX_XNCO_M_RESET;
  integer want_n = RBX_XNCO_N_RESET;

  // policy model: the reference the rule names for the next clock
  reg model_ref = 1'b0;
  reg [1:0] model_mode = RBX_REF_MODE_CH0;
  reg model_pref = 1'b0;
  bit ref_model_on = 1'b0;
  integer model_changes = 0;
  integer episodes = 0;
  integer evt_count = 0;

  function automatic bit rule_next(input bit take, input [1:0] mode, input bit pref,
                                   input bit active, input [1:0] locks);
    begin
      rule_next = active;
      if (take) begin
        if (mode == RBX_REF_MODE_AUTO) rule_next = (locks == 2'b01) ? 1'b0 : (locks == 2'b10) ? 1'b1 : pref;
        else rule_next = mode[0];
      end else if (mode == RBX_REF_MODE_AUTO) begin
        if (!locks[active] && locks[!active]) rule_next = !active;
      end
    end
  endfunction

  // Switch monitor. WAIT runs from the decision clock to the load, WATCH checks the relation
  // against the new reference after it, LOST follows a switch whose load never came. A commit
  // out of coherent mode taken in WAIT leads to NONCOH, and the commit back to RETURN.
  localparam integer START = 0, WAIT = 1, WATCH = 2, LOST = 3, NONCOH = 4, RETURN = 5;
  integer sw_state = START;
  integer sw_target = 0;
  integer sw_decision = 0;
  integer sw_clock = 0;
  integer sw_word = -1;
  integer sw_word_guess = -1;
  integer sw_load = -1;
  integer sw_start = -1;
  integer sw_take = -1;
  integer restarts = 0;
  reg [39:0] sw_word_value;
  reg [39:0] noncoh_freq;
  integer noncoh_from = 0;
  integer return_take = 0;
  reg [39:0] return_word;
  integer returns_done = 0;
  reg [39:0] frozen_inc;
  reg [11:0] frozen_step;
  integer watch_from = 0;
  integer watch_applies = 0;
  integer switches_done = 0;
  integer loads_t12 = 0;
  integer loads_t14 = 0;
  integer commits_t13 = 0;
  integer relation_clocks = 0;

  // offsets reached from the new reference's word, by direction
  bit offset_word[0:1][0:PERIOD-1];

  reg [39:0] p_phase;
  reg [39:0] p_up[0:1];
  reg [39:0] p_inc;
  reg [11:0] p_rem;
  reg [1:0] p_apply;
  bit p_valid = 1'b0;
  reg [39:0] want_q;
  integer want_r;
  reg next_ref;
  bit take;
  bit held_before = 1'b0;
  integer holds_seen = 0;
  integer c;

  task automatic begin_switch(input integer t, input integer target);
    begin
      if (sw_state != WAIT) begin
        frozen_inc = st_inc;
        frozen_step = st_step;
      end
      episodes = episodes + 1;
      sw_state = WAIT;
      sw_target = target;
      sw_decision = t;
      sw_clock = t + 1;
      sw_word = -1;
      sw_load = -1;
      sw_start = -1;
      sw_take = -1;
      // the new reference's words keep their period, so its first word from the switch clock is known
      c = word_clock[target];
      while (c < sw_clock) c = c + PERIOD;
      sw_word_guess = c;
      offset_word[target][(sw_clock - word_clock[target]) % PERIOD] = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    #2;

    // words and applies
    for (int k = 0; k < 2; k = k + 1) begin
      if (rst_n && nco_new[k]) begin
        if (run[k] && !slot_moved[k] && word_clock[k] >= 0 && cycles - word_clock[k] != PERIOD &&
            cycles - word_clock[k] < 2 * PERIOD)
          word_gap_bad = word_gap_bad + 1;
        slot_moved[k] = 1'b0;
        word_clock[k] = cycles;
      end
      if (rst_n && nco_apply[k]) begin
        apply_clock[k] = cycles;
        if (cycles - word_clock[k] - LATENCY > longest_hold) longest_hold = cycles - word_clock[k] - LATENCY;
      end
    end

    if (rst_n && nco_new[1] && run[0] && run[1] && (word_clock[1] - word_clock[0] + PERIOD) % PERIOD != slot_d)
      report_case("word schedule", $sformatf("channel 1's words %0d clocks after channel 0's", slot_d),
                  $sformatf("%0d", word_clock[1] - word_clock[0]));

    // reference rule
    if (rst_n && evt_change) evt_count = evt_count + 1;
    if (rst_n && ref_model_on) begin
      if (ref_sel !== model_ref)
        report_case("active reference", $sformatf("channel %0d", model_ref), $sformatf("channel %0d", ref_sel));
      take = r_ack || r_reload;
      if (take) begin
        model_mode = r_ack ? r_shadow[RBX_REF_POLICY_MODE_LSB+:2] : r_committed[RBX_REF_POLICY_MODE_LSB+:2];
        model_pref = r_ack ? r_shadow[RBX_REF_POLICY_PREF] : r_committed[RBX_REF_POLICY_PREF];
      end
      next_ref = rule_next(take, model_mode, model_pref, model_ref, lock);
      if (ref_change !== (next_ref != model_ref))
        report_case("decision clock", $sformatf("ref_change %0d", next_ref != model_ref),
                    $sformatf("ref_change %0d", ref_change));
      if (hold[model_ref] && !held_before && xnco_exact)
        report_case("EXACT in the first held clock (T16)", "low", "set");
      if (next_ref != model_ref) begin
        model_changes = model_changes + 1;
        begin_switch(cycles, next_ref);
      end else if (hold[model_ref] && !held_before) begin
        holds_seen = holds_seen + 1;
        begin_switch(cycles, model_ref);
      end
      held_before = hold[next_ref];
      model_ref = next_ref;
    end

    // the downlink phase moves by the increment in force, plus the remainder carry
    if (rst_n && p_valid && xnco_phase - p_phase != p_inc && xnco_phase - p_phase != p_inc + 40'd1)
      report_case("downlink phase continuity", $sformatf("step %h or one more", p_inc),
                  $sformatf("%h", xnco_phase - p_phase));

    case (sw_state)
      START: begin
        if (rst_n && xnco_exact && st_state[RBX_XNCO_STATE_COHERENT]) begin
          sw_state = WATCH;
          sw_target = 0;
          watch_from = cycles;
          watch_applies = WATCH_APPLIES;
        end
      end

      WAIT: begin
        if (cycles == sw_decision) begin
          if (x_ack && x_pending)
            report_case("commit take (T13)", "no take in the decision clock", "taken");
        end else if (sw_load >= 0 && cycles == sw_load + 1) begin
          // T12 and T13: the first word from the switch clock, loaded on its apply
          ratio_ref(sw_word_value, want_m, want_n, want_q, want_r);
          if (!xnco_exact)
            report_case("EXACT after the load (T12)", $sformatf("set in A+1 = S+%0d", cycles - sw_clock), "low");
          if (st_inc !== want_q || st_step != want_r)
            report_case("q and r of the load (T12, T13)",
                        $sformatf("q %h r %0d from F %0d, M %0d, N %0d", want_q, want_r,
                                  $signed(sw_word_value), want_m, want_n),
                        $sformatf("q %h r %0d", st_inc, st_step));
          if (xnco_m != want_m || xnco_n != want_n)
            report_case("M and N after the load (T13)", $sformatf("%0d/%0d", want_m, want_n),
                        $sformatf("%0d/%0d", xnco_m, xnco_n));
          loads_t12 = loads_t12 + 1;
          sw_state = WATCH;
          watch_from = cycles;
          watch_applies = 0;
        end else if (sw_start >= 0 && cycles == sw_start + NO_WORD_LOAD) begin
          // T14: the word in use, loaded when the divider is done
          ratio_ref(nco_freq[sw_target], want_m, want_n, want_q, want_r);
          if (!xnco_exact)
            report_case("EXACT after the load (T14)", $sformatf("set %0d clocks after the division start",
                                                                NO_WORD_LOAD), "low");
          if (st_inc !== want_q || st_step != want_r)
            report_case("q and r of the load (T14)",
                        $sformatf("q %h r %0d from F %0d, M %0d, N %0d", want_q, want_r,
                                  $signed(nco_freq[sw_target]), want_m, want_n),
                        $sformatf("q %h r %0d", st_inc, st_step));
          loads_t14 = loads_t14 + 1;
          sw_state = WATCH;
          watch_from = cycles;
          watch_applies = 0;
        end else begin
          // A new word starts T12. A channel that makes no words before its first one starts T14,
          // a clock later if that clock is an apply, and an apply of an older word starts it again.
          if (sw_word < 0 && sw_start < 0 && nco_new[sw_target]) begin
            sw_word = cycles;
            sw_word_value = nco_next[sw_target];
            if (sw_word != sw_word_guess)
              report_case("word schedule", $sformatf("new reference's word at S+%0d", sw_word_guess - sw_clock),
                          $sformatf("S+%0d", sw_word - sw_clock));
          end
          if (sw_word < 0 && sw_start < 0 && !run[sw_target]) begin
            sw_start = nco_apply[sw_target] ? cycles + 1 : cycles;
            sw_take = sw_start;
          end else if (sw_start >= 0 && cycles >= sw_start && nco_apply[sw_target]) begin
            sw_start = cycles + 1;
            restarts = restarts + 1;
          end

          if (xnco_exact)
            report_case("EXACT low until the load (T12, T14)",
                        sw_word >= 0 ? $sformatf("low until A = W+%0d", LATENCY) :
                        sw_start >= 0 ? $sformatf("low until %0d clocks after the division start", NO_WORD_LOAD) :
                        "low, no new word yet",
                        $sformatf("set at S+%0d%s", cycles - sw_clock,
                                  sw_word < 0 ? "" : $sformatf(", W+%0d", cycles - sw_word)));
          if (st_inc !== frozen_inc || st_step != frozen_step)
            report_case("increment frozen until the load (T12, T14)",
                        $sformatf("q %h r %0d", frozen_inc, frozen_step),
                        $sformatf("q %h r %0d at S+%0d%s", st_inc, st_step, cycles - sw_clock,
                                  sw_word < 0 ? "" : $sformatf(", W+%0d", cycles - sw_word)));

          // a commit waits for the word's clock (T13) or the start of the division (T14)
          if (x_pending && x_ack) begin
            if (cycles != (sw_word >= 0 ? sw_word : sw_take))
              report_case("commit take (T13, T14)",
                          sw_take >= 0 ? $sformatf("at the division start S+%0d", sw_take - sw_clock) :
                          $sformatf("in the word's clock S+%0d", sw_word_guess - sw_clock),
                          $sformatf("S+%0d", cycles - sw_clock));
            else commits_t13 = commits_t13 + 1;
            // a rerun commit sets r to 0 at its take and keeps q
            if (x_shadow[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT] &&
                x_shadow[32*RBX_XNCO_W_M+:64] != x_committed[32*RBX_XNCO_W_M+:64])
              frozen_step = '0;
            if (!x_shadow[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT]) begin
              sw_state = NONCOH;
              noncoh_from = cycles;
              noncoh_freq = {x_shadow[32*RBX_XNCO_W_FREQ_HI+:8], x_shadow[32*RBX_XNCO_W_FREQ_LO+:32]};
            end
          end
          if (x_pending && !x_ack && cycles == (sw_word >= 0 ? sw_word : sw_take))
            report_case("commit take (T13, T14)", "in the word's clock or at the division start", "not taken");

          if (sw_word >= 0 && cycles > sw_word && nco_apply[sw_target]) begin
            sw_load = cycles;
            if (cycles != sw_word + LATENCY)
              report_case("apply of the new word (T12)", $sformatf("W+%0d", LATENCY),
                          $sformatf("W+%0d", cycles - sw_word));
          end
          if (cycles > sw_clock + LOAD_GIVE_UP && (sw_start < 0 || cycles > sw_start + LOAD_GIVE_UP)) begin
            report_case("load (T12, T14)", "a load", "none");
            sw_state = LOST;
          end
        end
      end

      WATCH: begin
        if (sw_start >= 0 && nco_new[sw_target]) sw_start = -1;
        if (sw_start >= 0 && nco_apply[sw_target]) begin
          frozen_inc = st_inc;
          frozen_step = st_step;
          sw_start = cycles + 1;
          restarts = restarts + 1;
          sw_state = WAIT;
        end else if (cycles > watch_from) begin
          relation_clocks = relation_clocks + 1;
          if (!xnco_exact)
            report_case("EXACT after the load", "set", $sformatf("low at L+%0d", cycles - watch_from));
          else if (!relation_holds(xnco_phase - p_phase, nco_phase[sw_target] - p_up[sw_target],
                                   int'(xnco_rem) - int'(p_rem), want_m, want_n))
            report_case("exact relation", $sformatf("N dP_dn + dR = M dP_up against channel %0d", sw_target),
                        $sformatf("broken at L+%0d", cycles - watch_from));
          if (xnco_exact && xnco_rem >= want_n)
            report_case("remainder below N", $sformatf("below %0d", want_n), $sformatf("%0d", xnco_rem));
          if (p_apply[sw_target]) begin
            ratio_ref(nco_freq[sw_target], want_m, want_n, want_q, want_r);
            if (st_inc !== want_q || st_step != want_r)
              report_case("q and r after an apply (T1)", $sformatf("q %h r %0d", want_q, want_r),
                          $sformatf("q %h r %0d", st_inc, st_step));
            watch_applies = watch_applies + 1;
          end
        end
        if (sw_state == WATCH && switches_done < episodes &&
            (watch_applies >= WATCH_APPLIES || sw_start >= 0) && cycles - watch_from >= WATCH_CLOCKS)
          switches_done = episodes;
      end

      // T13 with a commit out of coherent mode, then T2 on the way back
      NONCOH: begin
        if (cycles >= noncoh_from + 2 && xnco_phase - p_phase != noncoh_freq)
          report_case("non-coherent increment (T13, T8)", $sformatf("FREQ %h from W+2", noncoh_freq),
                      $sformatf("%h at W+%0d", xnco_phase - p_phase, cycles - noncoh_from));
        if (cycles > noncoh_from && xnco_exact)
          report_case("EXACT in non-coherent mode (T8)", "low", $sformatf("set at W+%0d", cycles - noncoh_from));
        if (x_pending && x_ack && x_shadow[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT]) begin
          sw_state = RETURN;
          return_take = cycles;
          return_word = nco_freq[sw_target];
        end
      end

      RETURN: begin
        if (xnco_exact) begin
          ratio_ref(return_word, want_m, want_n, want_q, want_r);
          if (cycles != return_take + NO_WORD_LOAD)
            report_case("EXACT after a commit with no word waiting (T2)", $sformatf("at T+%0d", NO_WORD_LOAD),
                        $sformatf("T+%0d", cycles - return_take));
          if (st_inc !== want_q || st_step != want_r)
            report_case("q and r of the word in use (T2)", $sformatf("q %h r %0d", want_q, want_r),
                        $sformatf("q %h r %0d", st_inc, st_step));
          returns_done = returns_done + 1;
          sw_state = WATCH;
          watch_from = cycles;
          watch_applies = 0;
        end else if (cycles > return_take + LOAD_GIVE_UP) begin
          report_case("EXACT after a commit with no word waiting (T2)", $sformatf("at T+%0d", NO_WORD_LOAD),
                      "low");
          sw_state = LOST;
        end
      end

      default: begin
        if (switches_done < episodes) switches_done = episodes;
      end
    endcase

    p_phase = xnco_phase;
    p_up[0] = nco_phase[0];
    p_up[1] = nco_phase[1];
    p_inc = st_inc;
    p_rem = xnco_rem;
    p_apply = nco_apply;
    p_valid = rst_n;
  end

  // sequencing: every drive happens on the edge that starts the named clock
  task automatic at_clock(input integer t);
    begin
      if (t <= cycles) begin
        $display("TEST FAILED: xnco_switch: clock %0d asked for at clock %0d", t, cycles);
        $fatal(1, "sequence");
      end
      forever begin
        @(posedge clk);
        if (cycles + 1 == t) break;
      end
    end
  endtask

  task automatic settle();
    #2;
  endtask

  localparam [39:0] NONCOH_FREQ = 40'hf0_0bad_f00d;

  function automatic [32*NCFG-1:0] xnco_words(input bit coherent, input integer m, input integer n);
    reg [32*NCFG-1:0] w;
    begin
      w = '0;
      w[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_EN] = 1'b1;
      w[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT] = coherent;
      w[32*RBX_XNCO_W_M+:32] = m;
      w[32*RBX_XNCO_W_N+:32] = n;
      w[32*RBX_XNCO_W_FREQ_LO+:32] = NONCOH_FREQ[31:0];
      w[32*RBX_XNCO_W_FREQ_HI+:32] = {{24{NONCOH_FREQ[39]}}, NONCOH_FREQ[39:32]};
      xnco_words = w;
    end
  endfunction

  function automatic [31:0] policy_word(input [1:0] mode, input bit pref);
    reg [31:0] w;
    begin
      w = '0;
      w[RBX_REF_POLICY_MODE_LSB+:2] = mode;
      w[RBX_REF_POLICY_PREF] = pref;
      policy_word = w;
    end
  endfunction

  // called on a clock edge: the commit is pending from that clock
  task automatic raise_xnco_commit(input integer m, input integer n, input bit coherent = 1'b1);
    begin
      x_shadow <= xnco_words(coherent, m, n);
      x_pending <= 1'b1;
      want_m = m;
      want_n = n;
    end
  endtask

  integer mm[0:RATIOS-1];
  integer nn[0:RATIOS-1];
  integer ratio_at = 0;

  task automatic next_ratio(output integer m, output integer n);
    begin
      ratio_at = (ratio_at + 1) % RATIOS;
      m = mm[ratio_at];
      n = nn[ratio_at];
    end
  endtask

  task automatic wait_word(input integer k);
    begin
      @(posedge nco_new[k]);
      settle();
    end
  endtask

  task automatic wait_switch_done(input integer count);
    begin
      while (switches_done < count) begin
        @(posedge clk);
        settle();
      end
    end
  endtask

  // Commit variants: 0 none, 1 pending in the decision clock, 2 pending from a clock between the
  // switch clock and the new reference's first word, 3 out of coherent mode pending in the decision
  // clock and back into it later, in the clock after an apply so that no word waits.
  integer commits_between = 0;

  function automatic string variant_name(input integer variant);
    case (variant)
      0: variant_name = "no commit";
      1: variant_name = "commit pending at the switch";
      2: variant_name = "commit after the switch";
      default: variant_name = "non-coherent commit pending at the switch";
    endcase
  endfunction

  task automatic switch_once(input bit to, input integer offset, input integer variant);
    integer w, decision, target_count, m, n, guess, raise;
    bit from;
    begin
      from = !to;
      wait_word(0);
      w = cycles;
      decision = w + PERIOD - 1 + offset;
      target_count = episodes + 1;
      c = word_clock[to];
      while (c < decision + 1) c = c + PERIOD;
      guess = c;
      case_what = $sformatf("d %0d, %0d->%0d, S at %0d from channel 0's word, W at S+%0d, %s", slot_d, from,
                            to, offset, guess - decision - 1,
                            variant_name(variant));
      case_seen.delete();
      if (variant == 1 || variant == 2) next_ratio(m, n);
      at_clock(decision);
      lock[from] <= 1'b0;
      if (variant == 1) raise_xnco_commit(m, n);
      if (variant == 3) raise_xnco_commit(want_m, want_n, 1'b0);
      // with the word in the switch clock, the commit comes in that clock
      if (variant == 2) begin
        raise = decision + 1 + (guess - decision - 1) / 2;
        if (guess > decision + 1) commits_between = commits_between + 1;
        at_clock(raise);
        raise_xnco_commit(m, n);
      end
      settle();
      if (variant == 3) begin
        repeat (guess - cycles + 2 * PERIOD) @(posedge clk);
        @(posedge nco_apply[to]);
        @(posedge clk);
        raise_xnco_commit(want_m, want_n);
        settle();
      end
      wait_switch_done(target_count);
      @(posedge clk);
      lock[from] <= 1'b1;
      settle();
      repeat (3) @(posedge clk);
    end
  endtask

  // T15: 0->1 and back to 0 `gap` clocks later, before the first switch's load
  integer second_switches = 0;

  task automatic switch_twice(input integer offset, input integer gap, input bit with_commit);
    integer w, decision, second, target_count, m, n, guess;
    begin
      wait_word(0);
      w = cycles;
      decision = w + PERIOD - 1 + offset;
      second = decision + gap;
      c = word_clock[1];
      while (c < decision + 1) c = c + PERIOD;
      guess = c;
      // a commit waiting for channel 1's word in the second decision clock has two readings
      if (with_commit && guess == second) second = second + 1;
      target_count = episodes + 2;
      case_what = $sformatf("T15, d %0d, 0->1 with S at %0d from channel 0's word, 1->0 %0d clocks later, %s",
                            slot_d, offset, second - decision, variant_name(with_commit ? 1 : 0));
      case_seen.delete();
      if (with_commit) next_ratio(m, n);
      at_clock(decision);
      lock[0] <= 1'b0;
      if (with_commit) raise_xnco_commit(m, n);
      at_clock(decision + 1);
      lock[0] <= 1'b1;
      if (second == decision + 1) lock[1] <= 1'b0;
      else begin
        at_clock(second);
        lock[1] <= 1'b0;
      end
      settle();
      second_switches = second_switches + 1;
      wait_switch_done(target_count);
      @(posedge clk);
      lock[1] <= 1'b1;
      settle();
      repeat (3) @(posedge clk);
    end
  endtask

  // T14: a fixed policy names a channel whose loop makes no words
  task automatic switch_to_idle(input bit to, input integer offset, input bit with_commit);
    integer w, decision, target_count, m, n;
    bit from;
    begin
      from = !to;
      req_on[to] = 1'b0;
      repeat (2 * PERIOD + 8) @(posedge clk);
      run[to] <= 1'b0;
      wait_word(int'(from));
      w = cycles;
      decision = w + PERIOD - 1 + offset;
      target_count = episodes + 1;
      case_what = $sformatf("T14, %0d->%0d, S at %0d from channel %0d's word, %s", from, to, offset, from,
                            variant_name(with_commit ? 1 : 0));
      case_seen.delete();
      if (with_commit) next_ratio(m, n);
      at_clock(decision);
      r_shadow <= policy_word(to ? RBX_REF_MODE_CH1 : RBX_REF_MODE_CH0, 1'b0);
      r_pending <= 1'b1;
      if (with_commit) raise_xnco_commit(m, n);
      settle();
      wait_switch_done(target_count);

      // words again, then back to the automatic policy, preferring the channel in use
      @(posedge clk);
      run[to] <= 1'b1;
      req_on[to] = 1'b1;
      repeat (4 * PERIOD) @(posedge clk);
      @(posedge clk);
      r_shadow <= policy_word(RBX_REF_MODE_AUTO, to);
      r_pending <= 1'b1;
      repeat (PERIOD) @(posedge clk);
      settle();
    end
  endtask

  // T14 from the clock in which the new reference stops making words, `gap` clocks after the
  // switch clock and before its first word. An older word applied after that starts it again.
  integer stops = 0;

  task automatic switch_then_stop(input bit to, input integer offset, input integer gap, input bit with_commit);
    integer w, decision, stop, target_count, m, n;
    bit from;
    begin
      from = !to;
      wait_word(0);
      w = cycles;
      decision = w + PERIOD - 1 + offset;
      stop = decision + 1 + gap;
      target_count = episodes + 1;
      case_what = $sformatf("T14 by a stop, d %0d, %0d->%0d, S at %0d from channel 0's word, stop at S+%0d, %s",
                            slot_d, from, to, offset, gap, variant_name(with_commit ? 1 : 0));
      case_seen.delete();
      if (with_commit) next_ratio(m, n);
      at_clock(decision);
      lock[from] <= 1'b0;
      if (with_commit) raise_xnco_commit(m, n);
      at_clock(stop - 1);
      settle();
      req_on[to] = 1'b0;
      at_clock(stop);
      run[to] <= 1'b0;
      settle();
      stops = stops + 1;
      wait_switch_done(target_count);
      @(posedge clk);
      run[to] <= 1'b1;
      settle();
      req_on[to] = 1'b1;
      repeat (4 * PERIOD) @(posedge clk);
      @(posedge clk);
      lock[from] <= 1'b1;
      settle();
      repeat (3) @(posedge clk);
    end
  endtask

  // T16: the active reference's channel is held `offset` clocks after one of its words, under a
  // fixed policy naming it, so that it stays the reference, or under the automatic policy with its
  // lock lost in the same clock, so that the other channel takes over. It is released 100 clocks
  // later and its loop starts again from its reset state.
  task automatic hold_active(input integer offset, input bit fixed, input bit with_commit);
    integer w, held_at, target_count, m, n;
    bit x;
    begin
      x = model_ref;
      if (fixed) begin
        @(posedge clk);
        r_shadow <= policy_word(x ? RBX_REF_MODE_CH1 : RBX_REF_MODE_CH0, 1'b0);
        r_pending <= 1'b1;
        repeat (4) @(posedge clk);
        settle();
      end
      wait_word(int'(x));
      w = cycles;
      held_at = w + PERIOD + offset;
      target_count = episodes + 1;
      case_what = $sformatf("T16, d %0d, channel %0d held %0d clocks after its word, %s policy, %s", slot_d, x,
                            offset, fixed ? "fixed" : "automatic", variant_name(with_commit ? 1 : 0));
      case_seen.delete();
      if (with_commit) next_ratio(m, n);
      at_clock(held_at - 1);
      settle();
      req_on[x] = 1'b0;
      at_clock(held_at);
      hold[x] <= 1'b1;
      run[x] <= 1'b0;
      if (!fixed) lock[x] <= 1'b0;
      if (with_commit) raise_xnco_commit(m, n);
      repeat (100) @(posedge clk);
      hold[x] <= 1'b0;
      run[x] <= 1'b1;
      settle();
      word_clock[x] = -1000;
      apply_clock[x] = -999;
      req_on[x] = 1'b1;
      wait_switch_done(target_count);
      @(posedge clk);
      if (fixed) begin
        r_shadow <= policy_word(RBX_REF_MODE_AUTO, x);
        r_pending <= 1'b1;
      end else begin
        lock[x] <= 1'b1;
      end
      settle();
      repeat (3) @(posedge clk);
    end
  endtask

  integer offset;
  integer variant;
  integer dir;
  integer missing;
  integer sampled[0:15];
  integer gaps[0:7];

  initial begin
    mm[0] = 880;
    nn[0] = 749;
    mm[1] = 240;
    nn[1] = 221;
    mm[2] = 3599;
    nn[2] = 3344;
    mm[3] = 4095;
    nn[3] = 1;
    mm[4] = 1;
    nn[4] = 4095;
    mm[5] = 221;
    nn[5] = 240;
    sampled = '{0, 1, 2, 12, 13, 14, 15, 31, 47, 48, 49, 50, 60, 61, 62, 63};
    gaps = '{1, 2, 5, 13, 24, 35, 46, 47};

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    x_reload <= 1'b1;
    r_reload <= 1'b1;
    ref_model_on = 1'b1;
    @(posedge clk);
    x_reload <= 1'b0;
    r_reload <= 1'b0;
    req_on = 2'b11;

    // coherent at 240/221 under the automatic policy, both channels in lock
    repeat (10) @(posedge clk);
    r_shadow <= policy_word(RBX_REF_MODE_AUTO, 1'b0);
    r_pending <= 1'b1;
    repeat (3) @(posedge clk);
    raise_xnco_commit(240, 221);
    repeat (6 * PERIOD) @(posedge clk);
    settle();
    if (sw_state != WATCH || ref_sel != 1'b0) begin
      $display("TEST FAILED: xnco_switch: not exact on channel 0 after the first commit");
      $fatal(1, "start");
    end

    // d = 3: every offset, both directions, with and without a commit
    for (offset = 0; offset < PERIOD; offset = offset + 1)
      for (variant = 0; variant < 2; variant = variant + 1) begin
        switch_once(1'b1, offset, variant);
        switch_once(1'b0, offset, variant);
      end
    case_what = "sweep at d 3";
    case_seen.delete();
    missing = 0;
    for (dir = 0; dir < 2; dir = dir + 1)
      for (offset = 0; offset < PERIOD; offset = offset + 1)
        if (!offset_word[dir][offset]) missing = missing + 1;
    if (missing != 0)
      report_case("offsets at d 3", "every offset to the new reference's word in both directions",
                  $sformatf("%0d missing", missing));

    // T15 and T14 at d = 3
    for (offset = 0; offset < 8; offset = offset + 1)
      for (variant = 0; variant < 2; variant = variant + 1)
        switch_twice(offset * 8 + 3, gaps[offset], variant == 1);
    for (offset = 0; offset < 4; offset = offset + 1) begin
      switch_to_idle(1'b1, offset * 16 + 5, offset % 2 == 1);
      switch_to_idle(1'b0, offset * 16 + 9, offset % 2 == 0);
    end

    // Stops with channel 1's words 3 clocks after channel 0's: no older word waiting, its apply
    // after the division start, in the stop clock, and after the load.
    for (variant = 0; variant < 2; variant = variant + 1) begin
      switch_then_stop(1'b1, 60, 1, variant == 1);
      switch_then_stop(1'b0, 57, 1, variant == 1);
      switch_then_stop(1'b1, 20, 2, variant == 1);
      switch_then_stop(1'b0, 17, 2, variant == 1);
      switch_then_stop(1'b1, 40, 11, variant == 1);
      switch_then_stop(1'b0, 37, 11, variant == 1);
      switch_then_stop(1'b1, 5, 1, variant == 1);
      switch_then_stop(1'b0, 2, 1, variant == 1);
    end

    // holds of the active reference, one of them in the clock of an apply
    for (variant = 0; variant < 2; variant = variant + 1) begin
      hold_active(10, 1'b1, variant == 1);
      hold_active(48, 1'b1, variant == 1);
      hold_active(20, 1'b0, variant == 1);
      hold_active(30, 1'b0, variant == 1);
    end

    // d = 13: sampled offsets, commits also after the switch. Channel 1's requests only move later,
    // so its next word simply comes 10 clocks later.
    wait_word(1);
    slot_d = 13;
    slot_moved[1] = 1'b1;
    repeat (3 * PERIOD) @(posedge clk);
    for (offset = 0; offset < 16; offset = offset + 1)
      for (variant = 0; variant < 4; variant = variant + 1) begin
        switch_once(1'b1, sampled[offset], variant);
        switch_once(1'b0, sampled[offset], variant);
      end

    repeat (2 * PERIOD) @(posedge clk);
    settle();
    case_what = "end of run";
    if (ref_changes != model_changes)
      report_case("CHANGES word", $sformatf("%0d", model_changes), $sformatf("%0d", ref_changes));
    if (evt_count != model_changes)
      report_case("evt_change pulses", $sformatf("%0d", model_changes), $sformatf("%0d", evt_count));
    if (ref_state[RBX_REF_STATE_ACTIVE] !== ref_sel)
      report_case("STATE.ACTIVE", $sformatf("%0d", ref_sel), $sformatf("%0d", ref_state[RBX_REF_STATE_ACTIVE]));
    if (word_gap_bad != 0)
      report_case("word period", "64 clocks between a running channel's words",
                  $sformatf("%0d other gaps", word_gap_bad));

    $display("xnco_switch: %0d switches, %0d T12 loads, %0d T14 loads (%0d of them after an apply of an older word), %0d commits taken on time",
             model_changes, loads_t12, loads_t14, restarts, commits_t13);
    $display("xnco_switch: %0d second switches before a load, %0d commits after a switch, %0d returns from non-coherent mode, %0d holds",
             second_switches, commits_between, returns_done, holds_seen);
    $display("xnco_switch: %0d exact clocks checked, longest hold %0d, %0d clocks", relation_clocks, longest_hold,
             cycles);
    $display("xnco_switch: turnaround checker %0d clocks, %0d failures", u_turnaround_chk.check_count,
             u_turnaround_chk.fail_count);
    if (case_count != 0) begin
      $display("TEST FAILED: xnco_switch: %0d cases", case_count);
      $fatal(1, "cases");
    end
    if (u_turnaround_chk.fail_count != 0) begin
      $display("TEST FAILED: xnco_switch: turnaround checker");
      $fatal(1, "checker");
    end
    $display("TEST PASSED: xnco_switch");
    $finish;
  end

endmodule
