// Proof harness of the carrier sequencer: free events and boundaries, one configuration
module fv_cpll_seq (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_enable,
    input logic        preset_enable,
    input logic [39:0] preset_freq,
    input logic [15:0] timeout,
    input logic        boundary,
    input logic [21:0] wide_k1,
    input logic [21:0] track_k1,
    input logic [ 3:0] wide_d,
    input logic [ 3:0] track_d,
    input logic [ 7:0] settle,
    input logic        acq_done,
    input logic        acq_found,
    input logic [39:0] acq_freq,
    input logic        lock_hit,
    input logic        loss_hit,
    input logic        fl_detect,
    input logic        fl_decided,
    input logic        fl_step_enable,
    input logic [39:0] fl_step_word
);

  `include "rbx_cpll_regs.vh"

  logic [ 2:0] state;
  logic        loop_run;
  logic        track_set;
  logic        wide_set;
  logic [ 2:0] level;
  logic [ 2:0] level_halvings;
  logic [ 2:0] steps;
  logic        restart;
  logic        acq_start;
  logic        preset_req;
  logic [39:0] preset_word;
  logic        step_req;
  logic [39:0] step_word;
  logic        cpll_lock;
  logic        evt_lock;
  logic        evt_loss;
  logic        evt_timeout;
  logic        evt_false_lock;

  logic        first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @(*) if (first) assume (!rst_n);

  // A lock decision takes a lock window of at least 2^14 samples from the restart at the start of
  // pull-in, and a dump is at most 2^13 samples, so a dump boundary always comes first.
  logic pull_boundary;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pull_boundary <= 1'b0;
    else if (state != RBX_CPLL_ST_PULL_IN) pull_boundary <= 1'b0;
    else if (boundary) pull_boundary <= 1'b1;
  end

`ifdef FORMAL
  always @(*) begin
    if (state == RBX_CPLL_ST_PULL_IN && lock_hit) assume (pull_boundary || boundary);
  end
`else
  m_lock_after_boundary :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(state == RBX_CPLL_ST_PULL_IN && lock_hit) || pull_boundary || boundary);
`endif

  rbx_cpll_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_enable    (seq_enable),
      .preset_enable (preset_enable),
      .preset_freq   (preset_freq),
      .timeout       (timeout),
      .boundary      (boundary),
      .wide_k1       (wide_k1),
      .track_k1      (track_k1),
      .wide_d        (wide_d),
      .track_d       (track_d),
      .settle        (settle),
      .acq_done      (acq_done),
      .acq_found     (acq_found),
      .acq_freq      (acq_freq),
      .lock_hit      (lock_hit),
      .loss_hit      (loss_hit),
      .fl_detect     (fl_detect),
      .fl_decided    (fl_decided),
      .fl_step_enable(fl_step_enable),
      .fl_step_word  (fl_step_word),
      .state         (state),
      .loop_run      (loop_run),
      .track_set     (track_set),
      .wide_set      (wide_set),
      .level         (level),
      .level_halvings(level_halvings),
      .steps         (steps),
      .restart       (restart),
      .acq_start     (acq_start),
      .preset_req    (preset_req),
      .preset_word   (preset_word),
      .step_req      (step_req),
      .step_word     (step_word),
      .cpll_lock     (cpll_lock),
      .evt_lock      (evt_lock),
      .evt_loss      (evt_loss),
      .evt_timeout   (evt_timeout),
      .evt_false_lock(evt_false_lock)
  );

  rbx_cpll_seq_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_enable    (seq_enable),
      .boundary      (boundary),
      .wide_k1       (wide_k1),
      .track_k1      (track_k1),
      .wide_d        (wide_d),
      .track_d       (track_d),
      .state         (state),
      .wide_set      (wide_set),
      .level         (level),
      .level_halvings(level_halvings)
  );

`ifdef FORMAL
  // One configuration for the whole run. A commit lands on a dump boundary, but a new K1 is a
  // step that software takes, not the sequencer.
  logic [21:0] wide_k1_last;
  logic [21:0] track_k1_last;
  logic [ 3:0] wide_d_last;
  logic [ 3:0] track_d_last;
  logic [ 7:0] settle_last;

  always @(posedge clk) begin
    wide_k1_last  <= wide_k1;
    track_k1_last <= track_k1;
    wide_d_last   <= wide_d;
    track_d_last  <= track_d;
    settle_last   <= settle;
  end

  always @(*) begin
    if (!first) begin
      assume (wide_k1 == wide_k1_last && track_k1 == track_k1_last);
      assume (wide_d == wide_d_last && track_d == track_d_last && settle == settle_last);
    end
  end

  // K1 of level k (tracking set widened by 4^k) against the wide set
  wire signed [8:0] wide_exp = -$signed({3'd0, wide_k1[21:16]});
  wire signed [8:0] track_exp = -$signed({3'd0, track_k1[21:16]});

  function automatic logic level_below_wide(input logic [3:0] k);
    return u_props.k1_below(track_k1[15:0], track_exp + $signed({4'd0, k, 1'b0}), wide_k1[15:0],
                            wide_exp, 1'b1);
  endfunction

`ifndef CPLL_ANY_RATIO
  // Exactly the K1 pairs that a COMMIT may carry: K1_track / 4 <= K1_wide <= 4^8 K1_track, both
  // limits included, or both zero. SETTLE is left free, as the steps hold for every count.
  always @(*) begin
    assume (u_props.k1_below(track_k1[15:0], track_exp, wide_k1[15:0], wide_exp + 9'sd2, 1'b0));
    assume (u_props.k1_below(wide_k1[15:0], wide_exp, track_k1[15:0], track_exp + 9'sd16, 1'b0));
  end
`endif

  // Strengthening invariants: the level search ends on the widest level below the wide set, its
  // registered level test is current when marked so, and pull-in after its first boundary runs on
  // the wide set.
  wire search = u_seq.seq_search_q;
  wire level_used = level_below_wide({1'b0, level});
  wire above_unused = (level == 3'd7) || !level_below_wide({1'b0, level} + 4'd1);
  wire lock = (state == RBX_CPLL_ST_LOCK);

  always @(*) begin
    if (rst_n && !first) begin
      assert (wide_set || (track_set == (level == 3'd0)));
      assert (!search || wide_set);
      assert (!search || above_unused);
      assert (!(lock && wide_set && !search) || (above_unused && (level_used || level == 3'd0)));
      assert (!(state == RBX_CPLL_ST_PULL_IN && pull_boundary) || (wide_set && !search));
      assert (!(search && u_seq.seq_fresh_q) || (u_seq.seq_level_used_q == u_seq.seq_level_used));
    end
  end
`endif

endmodule
