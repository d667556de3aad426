// Bound assertions for rbx_cpll
module rbx_cpll_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_reload,
    input logic        cfg_pending,
    input logic        cfg_ack,
    input logic [39:0] cpll_freq,
    input logic [39:0] cpll_freq_next,
    input logic        cpll_freq_new,
    input logic        cpll_apply,
    input logic        apply_hold,
    input logic        acq_start,
    input logic        wo_valid,
    input logic        cpll_lock,
    input logic        evt_lock,
    input logic        evt_loss,
    input logic        evt_sat
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  localparam int APPLY_LATENCY = 48;
  localparam int APPLY_HOLD_MAX = 32;

  // An apply due at the nominal latency may only be late while it is held, and by at most the
  // longest hold.
  logic apply_waiting_q;
  int apply_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_waiting_q <= 1'b0;
      apply_age_q     <= 0;
    end else if (cpll_freq_new) begin
      apply_waiting_q <= 1'b1;
      apply_age_q     <= 1;
    end else if (cpll_apply) begin
      apply_waiting_q <= 1'b0;
    end else if (apply_waiting_q) begin
      apply_age_q <= apply_age_q + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  // apply handshake
  apply_after_new :
  assert property (apply_waiting_q && apply_age_q >= APPLY_LATENCY && !cpll_apply |->
      $past(apply_hold) && apply_age_q < APPLY_LATENCY + APPLY_HOLD_MAX)
  else $error("rbx_cpll_chk: cpll_apply late by more than its hold after cpll_freq_new");

  apply_has_new :
  assert property (cpll_apply |-> apply_waiting_q && apply_age_q >= APPLY_LATENCY)
  else $error("rbx_cpll_chk: cpll_apply sooner than %0d clocks after cpll_freq_new", APPLY_LATENCY);

  no_new_outstanding :
  assert property (cpll_freq_new |-> !apply_waiting_q)
  else $error("rbx_cpll_chk: new frequency word while one is outstanding");

  next_stable :
  assert property (apply_waiting_q && !cpll_freq_new |-> $stable(cpll_freq_next))
  else $error("rbx_cpll_chk: cpll_freq_next changed before its apply");

  freq_on_apply :
  assert property (!$stable(cpll_freq) |-> $past(cpll_apply))
  else $error("rbx_cpll_chk: cpll_freq changed without cpll_apply");

  freq_takes_next :
  assert property (cpll_apply |=> cpll_freq == $past(cpll_freq_next))
  else $error("rbx_cpll_chk: cpll_freq did not take cpll_freq_next on apply");

  // no saturation in lock
  no_sat_in_lock :
  assert property (cpll_lock |-> !evt_sat)
  else $error("rbx_cpll_chk: evt_sat while cpll_lock");

  // commit handshake
  ack_needs_pending :
  assert property (cfg_ack |-> cfg_pending && !cfg_reload)
  else $error("rbx_cpll_chk: cfg_ack without a pending commit or during reload");

  // pulses
  acq_start_pulse :
  assert property (acq_start |=> !acq_start)
  else $error("rbx_cpll_chk: acq_start longer than one clock");

  lock_event_edge :
  assert property (evt_lock |-> cpll_lock && !$past(cpll_lock))
  else $error("rbx_cpll_chk: evt_lock without a rising cpll_lock");

  loss_event_edge :
  assert property (evt_loss |-> !cpll_lock && $past(cpll_lock))
  else $error("rbx_cpll_chk: evt_loss without a falling cpll_lock");

  // quiet in reset and in the first clock after it, and cfg_ack low in reset
  // The first edge in reset is skipped, because the flops may not have seen the reset before it.
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (!rst_n && reset_seen_q && cfg_ack) $error("rbx_cpll_chk: cfg_ack in reset");
    if (reset_seen_q && (wo_valid || cpll_freq_new || cpll_apply || acq_start)) begin
      $error("rbx_cpll_chk: stream or NCO strobe in reset or in the clock after it");
    end
    if (!rst_n && reset_seen_q && (cpll_lock || evt_lock || evt_loss || evt_sat)) begin
      $error("rbx_cpll_chk: lock or event output in reset");
    end
  end

  cover_apply :
  cover property (cpll_apply);

  cover_lock :
  cover property (evt_lock);

endmodule

bind rbx_cpll rbx_cpll_chk u_rbx_cpll_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_reload    (cfg_reload),
    .cfg_pending   (cfg_pending),
    .cfg_ack       (cfg_ack),
    .cpll_freq     (cpll_freq),
    .cpll_freq_next(cpll_freq_next),
    .cpll_freq_new (cpll_freq_new),
    .cpll_apply    (cpll_apply),
    .apply_hold    (apply_hold),
    .acq_start     (acq_start),
    .wo_valid      (wo_valid),
    .cpll_lock     (cpll_lock),
    .evt_lock      (evt_lock),
    .evt_loss      (evt_loss),
    .evt_sat       (evt_sat)
);
