// Proof harness of the turnaround across a reference switch: two carrier NCOs, rbx_refsel and rbx_xnco
module fv_xnco_switch (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] hold,
    input logic [  1:0] run,
    input logic [  1:0] want,
    input logic [ 39:0] word0,
    input logic [ 39:0] word1,
    input logic [  1:0] lock,
    input logic [ 31:0] policy_shadow,
    input logic [ 31:0] policy_committed,
    input logic         policy_pending,
    input logic [159:0] cfg_shadow,
    input logic [159:0] cfg_committed,
    input logic         cfg_reload,
    input logic         cfg_pending
);

  `include "rbx_xnco_regs.vh"

  localparam integer PERIOD = 64;
  localparam integer LATENCY = 48;
  localparam integer NO_WORD_LOAD = 25;

  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) assume (rst_n == !first);

  // The reset control reloads in the clock after the core reset ends, or with the reset
  // configuration committed, as the commit proof shows.
  logic rst_last = 1'b0;
  always @(posedge clk) rst_last <= rst_n;
  always @(*) begin
    if (cfg_reload) assume ((rst_n && !rst_last) || cfg_committed == RBX_XNCO_CFG_RESET);
  end

`ifdef NARROW_WORDS
  // Words of 8 bits and M and N below 4, to keep the solver's time within reach. The timing does
  // not depend on the words, only on whether M and N change.
  always @(*) begin
    assume (word0[39:8] == 32'd0 && word1[39:8] == 32'd0);
    assume (cfg_shadow[32*RBX_XNCO_W_M+:32] < 32'd4 && cfg_shadow[32*RBX_XNCO_W_N+:32] < 32'd4);
    assume (cfg_committed[32*RBX_XNCO_W_M+:32] < 32'd4 && cfg_committed[32*RBX_XNCO_W_N+:32] < 32'd4);
    assume (cfg_shadow[32*RBX_XNCO_W_FREQ_LO+:64] == 64'd0 && cfg_committed[32*RBX_XNCO_W_FREQ_LO+:64] == 64'd0);
    assume (u_xnco.u_ratio.model_q[39:8] == 32'd0);
  end
`endif

  // Dumps of 2^3 samples at 8 Msps come every 64 clocks. Each channel's dump phase is free after
  // the core reset and after its channel reset, because its loop starts again at any sample.
  // The loop may skip a dump (want low), and run is free as well, so the words also cover a loop
  // that makes no words or stops.
  (* anyseq *) logic [5:0] dump_start0;
  (* anyseq *) logic [5:0] dump_start1;
  logic [1:0][5:0] dump_count;
  logic [1:0] dump;
  logic [1:0] held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_count[0] <= dump_start0;
      dump_count[1] <= dump_start1;
      held          <= 2'b00;
    end else begin
      dump_count[0] <= hold[0] ? dump_start0 : dump_count[0] + 6'd1;
      dump_count[1] <= hold[1] ? dump_start1 : dump_count[1] + 6'd1;
      held          <= hold;
    end
  end

  assign dump[0] = dump_count[0] == 6'd63;
  assign dump[1] = dump_count[1] == 6'd63;

  wire [1:0] channel_rst_n = {rst_n & ~hold[1], rst_n & ~hold[0]};
  wire [1:0] request = dump & want & ~hold;
  wire [1:0] running = run & ~hold;
  wire [1:0] locked = lock & ~hold;

  // carrier NCOs
  logic [1:0][39:0] phase;
  logic [1:0][39:0] freq;
  logic [1:0][39:0] freq_next;
  logic [ 1:0] freq_new;
  logic [ 1:0] apply;
  logic        apply_hold;
  logic        ref_sel;
  logic        ref_change;

  rbx_cpll_nco u_nco0 (
      .clk           (clk),
      .rst_n         (channel_rst_n[0]),
      .nco_req       (request[0]),
      .nco_req_word  (word0),
      .apply_hold    (apply_hold & ~ref_sel),
      .cpll_phase    (phase[0]),
      .cpll_freq     (freq[0]),
      .cpll_freq_next(freq_next[0]),
      .cpll_freq_new (freq_new[0]),
      .cpll_apply    (apply[0])
  );

  rbx_cpll_nco u_nco1 (
      .clk           (clk),
      .rst_n         (channel_rst_n[1]),
      .nco_req       (request[1]),
      .nco_req_word  (word1),
      .apply_hold    (apply_hold & ref_sel),
      .cpll_phase    (phase[1]),
      .cpll_freq     (freq[1]),
      .cpll_freq_next(freq_next[1]),
      .cpll_freq_new (freq_new[1]),
      .cpll_apply    (apply[1])
  );

  // reference selection
  logic        policy_ack;
  logic [63:0] policy_stat;
  logic        ref_evt;

  rbx_refsel u_refsel (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (policy_shadow),
      .cfg_committed(policy_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (policy_pending),
      .cfg_ack      (policy_ack),
      .stat_data    (policy_stat),
      .lock0        (locked[0]),
      .lock1        (locked[1]),
      .ref_sel      (ref_sel),
      .ref_change   (ref_change),
      .evt_change   (ref_evt)
  );

  // reference multiplexers
  wire [39:0] cpll_phase = ref_sel ? phase[1] : phase[0];
  wire [39:0] cpll_freq = ref_sel ? freq[1] : freq[0];
  wire [39:0] cpll_freq_next = ref_sel ? freq_next[1] : freq_next[0];
  wire        cpll_freq_new = ref_sel ? freq_new[1] : freq_new[0];
  wire        cpll_apply = ref_sel ? apply[1] : apply[0];
  wire        cpll_run = ref_sel ? running[1] : running[0];
  wire [ 1:0] reset_start = hold & ~held;
  wire        ref_reset = ref_sel ? reset_start[1] : reset_start[0];

  // turnaround NCO
  logic         cfg_ack;
  logic [127:0] stat_data;
  logic [ 39:0] xnco_phase;
  logic [ 11:0] xnco_rem;
  logic [ 11:0] xnco_m;
  logic [ 11:0] xnco_n;
  logic         xnco_exact;

  rbx_xnco u_xnco (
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
      .ref_run       (cpll_run),
      .ref_change    (ref_change),
      .ref_reset     (ref_reset),
      .apply_hold    (apply_hold),
      .xnco_phase    (xnco_phase),
      .xnco_rem      (xnco_rem),
      .xnco_m        (xnco_m),
      .xnco_n        (xnco_n),
      .xnco_exact    (xnco_exact)
  );

  // step relation against the active reference's NCO
`ifndef TIMING_ONLY
  rbx_xnco_props u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .cpll_phase (cpll_phase),
      .cpll_apply (cpll_apply),
      .xnco_phase (xnco_phase),
      .xnco_rem   (xnco_rem),
      .xnco_m     (xnco_m),
      .xnco_n     (xnco_n),
      .xnco_exact (xnco_exact),
      .xnco_inc   ({stat_data[32*RBX_XNCO_S_Q_HI+:8], stat_data[32*RBX_XNCO_S_Q_LO+:32]}),
      .xnco_frac  (stat_data[32*RBX_XNCO_S_REM+RBX_XNCO_REM_STEP_LSB+:12]),
      .ratio_start(u_xnco.u_ratio.start),
      .ratio_word (u_xnco.u_ratio.word),
      .ratio_m    (u_xnco.u_ratio.m),
      .ratio_n    (u_xnco.u_ratio.n),
      .ratio_ready(u_xnco.u_ratio.ready),
      .ratio_q    (u_xnco.u_ratio.q),
      .ratio_r    (u_xnco.u_ratio.r)
  );
`endif

  // switch events
  wire ref_event = ref_change | ref_reset;
  wire next_sel = ref_sel ^ ref_change;
  wire changed = u_xnco.xnco_enter_coherent | u_xnco.xnco_leave_coherent;
  wire taken = u_xnco.cfg_load;
  wire coherent = u_xnco.xnco_coherent_q;
  wire [1:0] outstanding = {u_nco1.nco_outstanding_q, u_nco0.nco_outstanding_q};

  // clocks since each channel's last word, and since it last skipped a dump or was held
  logic [1:0][7:0] word_age;
  logic [1:0][7:0] steady;
  logic [1:0]      clean;
  logic [1:0][7:0] word_age_now;

  assign word_age_now[0] = freq_new[0] ? 8'd0 : word_age[0];
  assign word_age_now[1] = freq_new[1] ? 8'd0 : word_age[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_age[0] <= 8'd255;
      word_age[1] <= 8'd255;
      steady[0]   <= 8'd0;
      steady[1]   <= 8'd0;
      clean       <= 2'b11;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (hold[i]) word_age[i] <= 8'd255;
        else word_age[i] <= (word_age_now[i] == 8'd255) ? 8'd255 : word_age_now[i] + 8'd1;
        if (hold[i] || (dump[i] && !want[i])) steady[i] <= 8'd0;
        else if (steady[i] != 8'd255) steady[i] <= steady[i] + 8'd1;
        if (hold[i]) clean[i] <= 1'b1;
        else if (dump[i] && !want[i]) clean[i] <= 1'b0;
      end
    end
  end

  // Words of the active reference since the last switch. An apply with none is the apply of a word
  // made before the switch.
  logic fresh;
  logic switched;
  logic loaded;
  logic waiting;
  wire  stale_apply = cpll_apply && !fresh;
  wire  switch_start = waiting && (cpll_freq_new || (!cpll_run && !cpll_apply));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh    <= 1'b1;
      switched <= 1'b0;
      loaded   <= 1'b0;
      waiting  <= 1'b0;
    end else begin
      fresh    <= !ref_event && (fresh || cpll_freq_new);
      switched <= switched || ref_event;
      loaded   <= (loaded || (switched && xnco_exact)) && !changed && !ref_event && !stale_apply;
      waiting  <= ref_event || (waiting && !switch_start);
    end
  end

  // Run of the new reference with its words every 64 clocks (T12). It is armed in the decision
  // clock if the new reference has asked for a word at every dump since before its last word, which
  // is at most 63 clocks old, or since its start if it has made none and started at least a clock
  // earlier. It is given up on anything that the row does not cover.
  logic       armed_word;
  logic [7:0] since;
  logic       word_seen;
  logic [7:0] since_word;
  logic       new_ok;

  always @(*) begin
    new_ok = !ref_event && coherent && (cpll_run || cpll_freq_new) && !(dump[ref_sel] && !want[ref_sel]);
    if (taken && !(waiting && cpll_freq_new)) new_ok = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_word <= 1'b0;
      since      <= 8'd0;
      word_seen  <= 1'b0;
      since_word <= 8'd0;
    end else begin
      if (ref_event) begin
        armed_word <= ref_change && !hold[next_sel] && !(dump[next_sel] && !want[next_sel]) &&
            ((word_age_now[next_sel] <= 8'd63 && steady[next_sel] >= 8'd65) ||
             (word_age_now[next_sel] == 8'd255 && clean[next_sel] && steady[next_sel] != 8'd0));
        since      <= 8'd1;
        word_seen  <= 1'b0;
      end else begin
        armed_word <= armed_word && (word_seen ? (!taken && coherent && !ref_event) : new_ok);
        if (since != 8'd255) since <= since + 8'd1;
        if (waiting && cpll_freq_new) begin
          word_seen  <= 1'b1;
          since_word <= 8'd1;
        end else if (since_word != 8'd255) begin
          since_word <= since_word + 8'd1;
        end
      end
    end
  end

  // Switch to a reference that makes no words and has none waiting for its apply (T14, T16).
  logic armed_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_idle <= 1'b0;
    end else if (ref_event) begin
      armed_idle <= 1'b1;
    end else if (since == 8'd1) begin
      armed_idle <= armed_idle && !cpll_run && !cpll_freq_new && !outstanding[ref_sel] && coherent &&
          !(taken && !switch_start);
    end else begin
      armed_idle <= armed_idle && coherent && !taken;
    end
  end

  // Invariants of the unit, proved at every step. The solver takes each one as given in the later
  // steps, which keeps it from working the remainder arithmetic out again from the reset.
  wire [39:0] down_inc = u_xnco.xnco_inc_q;
  wire [11:0] down_frac = u_xnco.xnco_frac_q;

  always @(*) begin
    if (rst_n && !first) begin
`ifndef TIMING_ONLY
      assert (u_props.start_word == u_xnco.u_ratio.model_word_q);
      assert (u_props.start_m == u_xnco.u_ratio.model_m_q);
      assert (u_props.start_n == u_xnco.u_ratio.model_n_q);
`endif
      assert (!u_xnco.u_ratio.model_ready_q || u_xnco.u_ratio.model_r_q < u_xnco.u_ratio.model_n_q);
      assert (!(u_xnco.u_ratio.model_run_q && u_xnco.u_ratio.model_ready_q));

      assert (down_frac < xnco_n);
      assert (u_xnco.xnco_threshold_q == xnco_n - down_frac);
      assert (u_xnco.xnco_acc_over_q == (xnco_rem >= xnco_n));
      assert (u_xnco.xnco_carry_q == (!u_xnco.xnco_acc_over_q && xnco_rem >= u_xnco.xnco_threshold_q));
      assert (u_xnco.xnco_switch_q || ref_reset || u_xnco.xnco_up_word_q == cpll_freq);
      assert (!u_xnco.xnco_exact_q || coherent);
`ifndef TIMING_ONLY
      assert (!xnco_exact || (down_inc == u_props.hand_q && down_frac == u_props.hand_r &&
                                       u_xnco.xnco_up_word_q == u_props.hand_word));
`endif
    end
  end

`ifdef SWITCH_STEP
  // Strengthening invariants of the step relation for the induction. Once a switch has started its
  // run, the waiting word and the run in flight belong to the active reference, and while the switch
  // waits EXACT stays low.
  wire [1:0]      nco_new = {u_nco1.nco_new_q, u_nco0.nco_new_q};
  wire [1:0][6:0] nco_count = {u_nco1.nco_count_q, u_nco0.nco_count_q};
  wire            active_outstanding = outstanding[ref_sel];
  wire [1:0]      queue_valid = {u_nco1.nco_queue_valid_q, u_nco0.nco_queue_valid_q};
  wire [6:0]      active_count = nco_count[ref_sel];

  wire [39:0] up_word = u_xnco.xnco_up_word_q;
  wire [39:0] req_word = u_xnco.xnco_req_word_q;
  wire        req_pending = u_xnco.xnco_req_pending_q;
  wire        run_current = u_xnco.xnco_run_current_q;
  wire        queued = u_xnco.xnco_queued_q;
  wire        switch_wait = u_xnco.xnco_switch_q;
  wire        model_busy = u_xnco.u_ratio.model_run_q | u_xnco.u_ratio.model_ready_q;

  always @(*) begin
    if (rst_n && !first) begin
      // carrier NCOs
      for (int i = 0; i < 2; i++) begin
        assert (!outstanding[i] || nco_count[i] <= 7'd80);
        assert (nco_new[i] == (outstanding[i] && nco_count[i] == 7'd0));
        assert (!apply[i] || (outstanding[i] && nco_count[i] >= 7'd48));
        assert (!(outstanding[i] && nco_count[i] == 7'd80) || apply[i]);
      end

      // waiting word
      assert (ref_reset || !req_pending ||
              (active_outstanding && active_count >= 7'd1 && u_xnco.xnco_wait_q == active_count &&
               req_word == cpll_freq_next));

      // ratio run
      assert (switch_wait || !model_busy ||
              u_props.start_word == ((req_pending && !run_current) ? req_word : up_word));
      assert (switch_wait || !(model_busy && !run_current) || req_pending);
      assert (switch_wait || queued == (req_pending && run_current));
      assert (switch_wait || !(run_current || req_pending) || model_busy);
      assert (switch_wait || !(coherent && model_busy) ||
              (u_props.start_m == xnco_m && u_props.start_n == xnco_n));

      // loaded increments
      assert (!u_xnco.xnco_exact_q || !switch_wait);
      assert (!(u_xnco.xnco_exact_q && u_xnco.u_ratio.model_run_q && run_current));
      assert (!(u_xnco.xnco_exact_q && u_xnco.u_ratio.model_ready_q && run_current) ||
              (down_inc == u_xnco.u_ratio.model_q_q && down_frac == u_xnco.u_ratio.model_r_q));
    end
  end

`ifdef XNCO_RETURN
  // Return of EXACT by induction. The switch's start restarts rerun_age as a rerunning commit does,
  // because it too can start a run for the word in use.
  wire       rerun = u_xnco.xnco_enter_coherent | (u_xnco.xnco_request_switch & u_xnco.xnco_ratio_start);
  wire       ratio_run = u_xnco.u_ratio.model_run_q;
  wire       ratio_ready = u_xnco.u_ratio.model_ready_q;
  wire [4:0] ratio_age = u_xnco.u_ratio.model_age_q;
  logic [5:0] rerun_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rerun_age <= 6'd63;
    else if (rerun) rerun_age <= 6'd0;
    else if (rerun_age != 6'd63) rerun_age <= rerun_age + 6'd1;
  end

  always @(*) begin
    if (rst_n && !first) begin
      // claims
      assert (!loaded || xnco_exact || ref_reset);
      assert (!(cfg_ack && (ref_event || (waiting && !switch_start))));

      // switch wait
      assert (!waiting || switch_wait);
      assert (!loaded || !switch_wait);
      assert (!(switch_wait && req_pending));
      assert (!(fresh && active_outstanding && active_count >= 7'd1 && !ref_reset) || req_pending);
      assert (rst_last || !(outstanding != 2'b00 || req_pending || model_busy || run_current));

      // ratio runs, as in xnco_return
      assert (switch_wait || !(cpll_apply && coherent && req_pending) || (ratio_ready && !run_current));
      assert (switch_wait || !(run_current && ratio_run) || {1'b0, ratio_age} == rerun_age);
      assert (switch_wait || ref_reset || !queued ||
              ({1'b0, active_count} <= {1'b0, rerun_age} && rerun_age <= 6'd23 &&
               (ratio_run ? {1'b0, ratio_age} == rerun_age : ratio_ready)));
      assert (!ratio_run || ratio_age <= 5'd22);
      assert (switch_wait || !req_pending || ratio_run || ratio_ready);
      assert (switch_wait || ref_reset || !(req_pending && ratio_run && !run_current) ||
              active_count <= {2'b00, ratio_age} + 7'd24 || {1'b0, ratio_age} == rerun_age);
      assert (switch_wait || ref_reset || !(req_pending && ratio_run && !cpll_apply) ||
              active_count <= {2'b00, ratio_age} + 7'd56);
      assert (switch_wait || ref_reset || !(req_pending && !cpll_apply && active_count >= 7'd48) ||
              rerun_age <= 6'd23);

      // T14 and T16, from the switch's start with no word to the load
      assert (!(switched && since == 8'd1) || (switch_wait && waiting));
      assert (!switched || since != 8'd0);
      assert (switched || !(armed_idle || armed_word || waiting));
      assert (!(armed_idle && since >= 8'd2 && since <= 8'(NO_WORD_LOAD + 1)) ||
              (!switch_wait && (u_xnco.xnco_exact_q ||
               (run_current && (ratio_run ? {3'b000, ratio_age} == since - 8'd2 : ratio_ready)))));
      assert (!(armed_idle && since >= 8'd2 && since <= 8'(NO_WORD_LOAD + 1) && active_outstanding && !ref_reset) ||
              {1'b0, active_count} <= since - 8'd2);
      assert (!(armed_idle && since == 8'(NO_WORD_LOAD + 1)) || xnco_exact || ref_reset);

      // T12
      assert (!(armed_word && since != 8'd0) || !xnco_exact || (word_seen && since_word > 8'(LATENCY)));
      assert (!(armed_word && word_seen && since_word == 8'(LATENCY + 1)) || xnco_exact || ref_reset);
      assert (!(armed_word && !word_seen) || since <= 8'(PERIOD));
      assert (!(armed_word && since == 8'(PERIOD + LATENCY + 1)) || xnco_exact || ref_reset);

      // Words of each channel. Once no dump has been skipped since a channel's last word, the next
      // dump falls at most 62 clocks after that word, and a channel that no apply hold has reached
      // since the last switch makes its words exactly 64 clocks apart.
      for (int i = 0; i < 2; i++) begin
        assert (hold[i] || !(word_age_now[i] <= 8'd126) || {1'b0, nco_count[i]} == word_age_now[i]);
        assert (hold[i] || !(word_age_now[i] >= 8'd127) || (nco_count[i] >= 7'd63 && !outstanding[i]));
        assert (hold[i] || !(word_age_now[i] <= 8'd126 && steady[i] > word_age_now[i]) || queue_valid[i] ||
                {1'b0, nco_count[i]} + 8'd63 - {2'b00, dump_count[i]} <= 8'd62);
        assert (!(since >= 8'd2 && (i != ref_sel || !req_pending)) ||
                !(outstanding[i] && !apply[i] && nco_count[i] >= 7'd48));
        assert (!(since >= 8'd3 && (i != ref_sel || !req_pending)) ||
                !(outstanding[i] && nco_count[i] >= 7'd49));
        assert (!((i != ref_sel || (armed_word && !word_seen)) && since >= 8'd4 && !hold[i] &&
                  steady[i] > word_age_now[i] && word_age_now[i] != 8'd255) || word_age_now[i] <= 8'd63);
        assert (hold[i] || !(steady[i] > word_age_now[i] && word_age_now[i] != 8'd255) ||
                word_age_now[i] <= 8'd90);
        assert (hold[i] || !clean[i] || word_age_now[i] == 8'd255 ||
                (word_age_now[i] <= 8'd90 && steady[i] > word_age_now[i]));
        assert (hold[i] || !(clean[i] && word_age_now[i] == 8'd255) ||
                (steady[i] <= 8'd64 && (queue_valid[i] || {2'b00, dump_count[i]} >= steady[i])));
      end

      // first word of the new reference
      assert (!(armed_word && !word_seen && since != 8'd0 && !ref_reset) ||
              (waiting && switch_wait && !u_xnco.xnco_exact_q &&
               (cpll_freq_new ||
                (word_age_now[ref_sel] >= since && {1'b0, word_age_now[ref_sel]} <= {1'b0, since} + 9'd63 &&
                 steady[ref_sel] > word_age_now[ref_sel]) ||
                (word_age_now[ref_sel] == 8'd255 && clean[ref_sel] && steady[ref_sel] > since))));

      // its apply and load
      assert (!(armed_word && word_seen) || since == 8'd255 ||
              ({1'b0, since} >= {1'b0, since_word} + 9'd1 && {1'b0, since} <= {1'b0, since_word} + 9'(PERIOD)));
      assert (!(armed_word && word_seen && since_word <= 8'(LATENCY) && !ref_reset) ||
              (!u_xnco.xnco_exact_q && !switch_wait && !waiting && req_pending && active_outstanding &&
               {1'b0, active_count} == since_word && !run_current &&
               (ratio_run ? {3'b000, ratio_age} == since_word - 8'd1 : ratio_ready)));
      assert (!(armed_word && word_seen && since_word == 8'(LATENCY) && !ref_reset) || cpll_apply);
      assert (!(armed_word && word_seen && since_word == 8'(LATENCY + 1)) || u_xnco.xnco_exact_q);
      assert (!(armed_word && word_seen && since_word > 8'(LATENCY + 1)) || loaded);
      assert (!(armed_word && word_seen) || (fresh && switched));
    end
  end
`endif
`else
  always @(*) begin
    if (rst_n && !first) begin
      // From the first load after a switch, exact until a commit of M, N or the mode, the next
      // switch, or an apply of a word made before the switch. A channel reset of the reference
      // masks EXACT already in its first clock.
      assert (!loaded || xnco_exact || ref_reset);

      // A commit waits for the switch's run (T13, T14). The reload after the core reset cannot wait.
      assert (!(cfg_ack && (ref_event || (waiting && !switch_start))));

      // T12: EXACT low until the first word's apply, and set from the clock after it
      assert (!(armed_word && since != 8'd0) || !xnco_exact || (word_seen && since_word > 8'(LATENCY)));
      assert (!(armed_word && word_seen && since_word == 8'(LATENCY + 1)) || xnco_exact || ref_reset);
      assert (!(armed_word && !word_seen) || since <= 8'(PERIOD));
      assert (!(armed_word && since == 8'(PERIOD + LATENCY + 1)) || xnco_exact || ref_reset);

      // T14: the word in use loaded by 25 clocks after the decision clock, sooner if the ratio
      // contract is done sooner
      assert (!(armed_idle && since == 8'(NO_WORD_LOAD + 1)) || xnco_exact || ref_reset);
    end
  end
`endif

`ifdef SWITCH_COVER
  // reachability of the induction's claims
  always @(*) begin
    if (rst_n && !first) begin
      cover (armed_idle && since == 8'(NO_WORD_LOAD + 1) && xnco_exact);
      cover (armed_word && word_seen && since_word == 8'(LATENCY + 1) && xnco_exact);
      cover (armed_word && word_seen && since_word == 8'(LATENCY + 2) && u_props.both_exact && cpll_freq != 40'd0 &&
             xnco_m != xnco_n);
    end
  end
`endif

endmodule
