// Bound assertions for rbx_tcd: stream hold rules, FIFO accounting, lock gating, commit boundary,
// the channel reset and the shared loop multiplier
module rbx_tcd_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       hold,
    input logic       cfg_reload,
    input logic       cfg_pending,
    input logic       cfg_ack,
    input logic       active_en,
    input logic       shadow_en,
    input logic       range_err,
    input logic       sym_start,
    input logic       run,
    input logic       bit_lock,
    input logic       soft_valid,
    input logic [4:0] fifo_count,
    input logic [7:0] tc_tdata,
    input logic       tc_tvalid,
    input logic       tc_tready,
    input logic       tc_bit,
    input logic       tc_clk,
    input logic       tc_lock,
    input logic       evt_lock,
    input logic       evt_loss,
    input logic       evt_fifo_ovf,
    input logic       evt_sat,
    input logic       sc_feeding,
    input logic       sym_feeding,
    input logic       sym_waits
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  wire chk_pop = tc_tvalid && tc_tready;
  wire chk_take = run && bit_lock && soft_valid;

  // A bit decided while tc_clk is high, or before the last bit has risen, does not enter the
  // outputs. The last bit is dropped or finished under a hold, so none waits after one.
  logic chk_armed_q;
  wire chk_enter = chk_take && !tc_clk && !chk_armed_q;
  wire chk_push = chk_enter && (fifo_count != 5'd16 || chk_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_armed_q <= 1'b0;
    else if (hold || !run || tc_clk) chk_armed_q <= 1'b0;
    else if (chk_enter) chk_armed_q <= 1'b1;
  end

  // Shared loop multiplier. The lock detector reads the DTTL error at a fixed clock after the dump,
  // so the DTTL must never wait for the Costas loop.
  one_loop_feeds :
  assert property (!(sc_feeding && sym_feeding))
  else $error("rbx_tcd_chk: both loops feed the shared multiplier");

  dttl_never_waits :
  assert property (!sym_waits)
  else $error("rbx_tcd_chk: a DTTL dump waits for the shared multiplier");

  // AXI4-Stream
  valid_holds :
  assert property (tc_tvalid && !tc_tready |=> tc_tvalid)
  else $error("rbx_tcd_chk: tc_tvalid dropped without a transfer");

  data_holds :
  assert property (tc_tvalid && !tc_tready |=> $stable(tc_tdata))
  else $error("rbx_tcd_chk: tc_tdata changed while stalled");

  data_top_zero :
  assert property (tc_tvalid |-> tc_tdata[7:6] == 2'b00)
  else $error("rbx_tcd_chk: tc_tdata[7:6] not zero");

  // FIFO accounting
  count_bound :
  assert property (fifo_count <= 5'd16)
  else $error("rbx_tcd_chk: FIFO count above 16");

  valid_is_count :
  assert property (tc_tvalid == (fifo_count != 5'd0))
  else $error("rbx_tcd_chk: tc_tvalid does not follow the FIFO count");

  // a channel reset flushes the queue behind the stream register
  count_step :
  assert property (disable iff (!rst_n || !chk_reset_seen || hold)
                   ##1 fifo_count == $past(fifo_count) + $past(chk_push) - $past(chk_pop))
  else $error("rbx_tcd_chk: FIFO count moved without a push or pop");

  drop_only_full :
  assert property (chk_enter && !chk_push |=> evt_fifo_ovf)
  else $error("rbx_tcd_chk: dropped bit without evt_fifo_ovf");

  overflow_only_full :
  assert property (evt_fifo_ovf |-> $past(chk_enter) && $past(fifo_count) == 5'd16 && !$past(chk_pop))
  else $error("rbx_tcd_chk: evt_fifo_ovf with room in the FIFO or for a bit turned away");

  turned_away_bit_kept :
  assert property (chk_take && !chk_enter |=> tc_bit == $past(tc_bit))
  else $error("rbx_tcd_chk: a bit turned away reached tc_bit");

  // nothing enters while unlocked
  no_push_unlocked :
  assert property (chk_push |-> bit_lock && run)
  else $error("rbx_tcd_chk: bit entered the FIFO without bit lock");

  lock_is_output :
  assert property (tc_lock == bit_lock)
  else $error("rbx_tcd_chk: tc_lock differs from bit lock");

  logic chk_loaded_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_loaded_q <= 1'b0;
    else if (!run && !hold) chk_loaded_q <= 1'b0;
    else if (chk_enter) chk_loaded_q <= 1'b1;
    else if (tc_clk && !$past(tc_clk)) chk_loaded_q <= 1'b0;
  end

  clock_needs_bit :
  assert property ($rose(tc_clk) |-> $past(chk_loaded_q))
  else $error("rbx_tcd_chk: tc_clk rose without a new bit");

  bit_stable_at_clock :
  assert property ($rose(tc_clk) |-> $stable(tc_bit))
  else $error("rbx_tcd_chk: tc_bit changed on the rising edge of tc_clk");

  // channel reset: the offered beat is the last one and nothing is locked
  held_no_new_beat :
  assert property (hold && !tc_tvalid |=> !tc_tvalid)
  else $error("rbx_tcd_chk: new beat offered under the channel reset");

  held_unlocked :
  assert property (hold |-> !tc_lock && !evt_lock && !evt_loss && !evt_fifo_ovf && !evt_sat)
  else $error("rbx_tcd_chk: lock or event under the channel reset");

  // commit boundary
  ack_needs_pending :
  assert property (cfg_ack |-> cfg_pending && !cfg_reload)
  else $error("rbx_tcd_chk: cfg_ack without a pending commit or during reload");

  ack_at_boundary :
  assert property (cfg_ack |-> sym_start || !active_en || !shadow_en || range_err)
  else $error("rbx_tcd_chk: commit taken inside a symbol");

  // outputs in reset; the first edge in reset is skipped, because the flops may not have seen it yet
  logic reset_seen_q = 1'b0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (!rst_n && reset_seen_q && (cfg_ack || tc_tvalid || tc_bit || tc_clk || tc_lock ||
                                   evt_lock || evt_loss || evt_fifo_ovf || evt_sat)) begin
      $error("rbx_tcd_chk: output, acknowledge or event in reset");
    end
  end

  cover_drop :
  cover property (evt_fifo_ovf);

  cover_stall :
  cover property (tc_tvalid && !tc_tready);

  cover_turned_away :
  cover property (chk_take && !chk_enter);

  cover_ack_boundary :
  cover property (cfg_ack && sym_start && active_en);

  // a channel reset that finds a beat offered under backpressure
  logic cover_hold_q = 1'b0;
  always @(posedge clk) cover_hold_q <= hold;

  cover_hold_offered :
  cover property (hold && !cover_hold_q && tc_tvalid && !tc_tready);

endmodule
