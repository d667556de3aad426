// Proof harness of the turnaround: uplink NCO and downlink NCO, free requests and configuration
module fv_xnco (
    input logic         clk,
    input logic         rst_n,
    input logic         nco_req,
    input logic [ 39:0] nco_req_word,
    input logic [159:0] cfg_shadow,
    input logic [159:0] cfg_committed,
    input logic         cfg_reload,
    input logic         cfg_pending
);

  `include "rbx_xnco_regs.vh"

  logic [ 39:0] cpll_phase;
  logic [ 39:0] cpll_freq;
  logic [ 39:0] cpll_freq_next;
  logic         cpll_freq_new;
  logic         cpll_apply;
  logic         apply_hold;
  logic         cfg_ack;
  logic [127:0] stat_data;
  logic [ 39:0] xnco_phase;
  logic [ 11:0] xnco_rem;
  logic [ 11:0] xnco_m;
  logic [ 11:0] xnco_n;
  logic         xnco_exact;

  logic         first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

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

`ifdef FORMAL
  // Strengthening invariants for the induction. They follow one request through the uplink NCO's
  // issue and apply counter, tie the ratio start to the word and ratio in use, and tie the downlink
  // increments to the result taken on the last apply.
  wire        nco_outstanding = u_nco.nco_outstanding_q;
  wire [ 6:0] nco_count = u_nco.nco_count_q;
  wire        nco_new = u_nco.nco_new_q;

  wire [39:0] down_inc = u_xnco.xnco_inc_q;
  wire [11:0] down_frac = u_xnco.xnco_frac_q;
  wire [39:0] up_word = u_xnco.xnco_up_word_q;
  wire [39:0] req_word = u_xnco.xnco_req_word_q;
  wire        req_pending = u_xnco.xnco_req_pending_q;
  wire        coherent = u_xnco.xnco_coherent_q;
  wire        run_current = u_xnco.xnco_run_current_q;
  wire        queued = u_xnco.xnco_queued_q;

  wire        model_busy = u_xnco.u_ratio.model_run_q | u_xnco.u_ratio.model_ready_q;

  always @(*) begin
    if (rst_n && !first) begin
      // uplink NCO, the apply 48 clocks after the issue or held up to 80
      assert (!nco_outstanding || nco_count <= 7'd80);
      assert (nco_new == (nco_outstanding && nco_count == 7'd0));
      assert (!cpll_apply || (nco_outstanding && nco_count >= 7'd48));
      assert (!(nco_outstanding && nco_count == 7'd80) || cpll_apply);
      assert (req_pending == (nco_outstanding && nco_count >= 7'd1));
      assert (req_word == cpll_freq_next || cpll_freq_new);
      assert (up_word == cpll_freq);

      // one reference, so no switch is ever in progress
      assert (!u_xnco.xnco_switch_q);

      // ratio unit
      assert (u_props.start_word == u_xnco.u_ratio.model_word_q);
      assert (u_props.start_m == u_xnco.u_ratio.model_m_q);
      assert (u_props.start_n == u_xnco.u_ratio.model_n_q);
      assert (!u_xnco.u_ratio.model_ready_q || u_xnco.u_ratio.model_r_q < u_xnco.u_ratio.model_n_q);
      assert (!(u_xnco.u_ratio.model_run_q && u_xnco.u_ratio.model_ready_q));
      assert (!(nco_outstanding && nco_count >= 7'd1) || u_xnco.xnco_wait_q == nco_count);
      assert (!model_busy ||
              u_props.start_word == ((req_pending && !run_current) ? req_word : up_word));
      assert (!(model_busy && !run_current) || req_pending);
      assert (queued == (req_pending && run_current));
      assert (!(run_current || req_pending) || model_busy);
      assert (!(coherent && model_busy) ||
              (u_props.start_m == xnco_m && u_props.start_n == xnco_n));

      // downlink increments
      assert (down_frac < xnco_n);
      assert (u_xnco.xnco_threshold_q == xnco_n - down_frac);
      assert (u_xnco.xnco_acc_over_q == (xnco_rem >= xnco_n));
      assert (u_xnco.xnco_carry_q == (!u_xnco.xnco_acc_over_q && xnco_rem >= u_xnco.xnco_threshold_q));
      assert (!xnco_exact || (down_inc == u_props.hand_q && down_frac == u_props.hand_r &&
                              up_word == u_props.hand_word));
      assert (!xnco_exact || coherent);
      assert (!(xnco_exact && u_xnco.u_ratio.model_run_q && run_current));
      assert (!(xnco_exact && u_xnco.u_ratio.model_ready_q && run_current) ||
              (down_inc == u_xnco.u_ratio.model_q_q && down_frac == u_xnco.u_ratio.model_r_q));
    end
  end

`ifdef XNCO_RETURN
  // Return of the exact flag, with commits at any clock: every apply in coherent mode finds q and r
  // ready, and xnco_exact holds from the first apply after a commit up to the next commit.

  // The reset control reloads in the clock after the core reset ends, or after the register-file
  // reset alone, which leaves the reset configuration committed.
  logic rst_last = 1'b0;
  always @(posedge clk) rst_last <= rst_n;
  always @(*) begin
    if (cfg_reload) assume ((rst_n && !rst_last) || cfg_committed == RBX_XNCO_CFG_RESET);
  end

  wire       rerun = u_xnco.xnco_enter_coherent;
  wire       changed = u_xnco.xnco_enter_coherent | u_xnco.xnco_leave_coherent;
  wire       ratio_run = u_xnco.u_ratio.model_run_q;
  wire       ratio_ready = u_xnco.u_ratio.model_ready_q;
  wire [4:0] ratio_age = u_xnco.u_ratio.model_age_q;
  logic [5:0] rerun_age;
  logic       applied;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_age <= 6'd63;
      applied   <= 1'b0;
    end else begin
      if (rerun) rerun_age <= 6'd0;
      else if (rerun_age != 6'd63) rerun_age <= rerun_age + 6'd1;
      applied <= (applied || (cpll_apply && coherent)) && !changed;
    end
  end

  always @(*) begin
    if (rst_n && !first) begin
      assert (rst_last || !(nco_outstanding || req_pending || model_busy || run_current));
      assert (!(cpll_apply && coherent) || (ratio_ready && !run_current));
      assert (!applied || xnco_exact);

      // a word that came during a run for the word in use waits at most 24 clocks for its own run
      assert (!(run_current && ratio_run) || {1'b0, ratio_age} == rerun_age);
      assert (!queued || ({1'b0, nco_count} <= {1'b0, rerun_age} && rerun_age <= 6'd23 &&
                          (ratio_run ? {1'b0, ratio_age} == rerun_age : ratio_ready)));

      assert (!ratio_run || ratio_age <= 5'd22);
      assert (!(nco_outstanding && nco_count >= 7'd1) || ratio_run || ratio_ready);
      assert (!(nco_outstanding && nco_count >= 7'd1 && ratio_run && !run_current) ||
              nco_count <= {2'b00, ratio_age} + 7'd24 ||
              {1'b0, ratio_age} == rerun_age);
      assert (!(nco_outstanding && ratio_run && !cpll_apply) ||
              nco_count <= {2'b00, ratio_age} + 7'd56);
      assert (!(nco_outstanding && !cpll_apply && nco_count >= 7'd48) || rerun_age <= 6'd23);
    end
  end
`endif
`else
  // The return proof takes the ratio unit ready at most 24 clocks after its latest start.
  logic [5:0] ratio_clocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ratio_clocks <= 6'd0;
    else if (u_xnco.u_ratio.start) ratio_clocks <= 6'd1;
    else if (ratio_clocks != 6'd0 && ratio_clocks != 6'd63) ratio_clocks <= ratio_clocks + 6'd1;
  end

  a_ratio_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ratio_clocks < 6'd24 || u_xnco.u_ratio.start || u_xnco.u_ratio.ready);
`endif

endmodule
