// Turnaround properties: while xnco_exact holds, each clock moves the downlink phase by q plus the
// remainder carry, the remainder by r less N on a carry, and the uplink phase by F, where q and r are
// the ratio unit's result for the applied word F and the M and N in use
//
// The ratio unit promises N*q + r = M*F modulo 2^40, so each exact clock keeps
// N*dP_dn + dR = M*dP_up modulo 2^40, and so does every run of exact clocks through any number of
// applies. A commit of M, N or the mode clears xnco_exact on its own edge. In every clock, exact or
// not, the phase moves by the increment and remainder carry shown in the status words, so no commit
// or apply makes the phase jump. The simulation also checks the promise and the summed relation
// directly.
module rbx_xnco_props (
    input logic        clk,
    input logic        rst_n,
    input logic [39:0] cpll_phase,
    input logic        cpll_apply,
    input logic [39:0] xnco_phase,
    input logic [11:0] xnco_rem,
    input logic [11:0] xnco_m,
    input logic [11:0] xnco_n,
    input logic        xnco_exact,
    input logic [39:0] xnco_inc,
    input logic [11:0] xnco_frac,
    input logic        ratio_start,
    input logic [39:0] ratio_word,
    input logic [11:0] ratio_m,
    input logic [11:0] ratio_n,
    input logic        ratio_ready,
    input logic [39:0] ratio_q,
    input logic [11:0] ratio_r
);

  // The properties wait for the first reset, because a random start state has no defined past.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  // inputs of the latest ratio start
  logic [39:0] start_word;
  logic [11:0] start_m;
  logic [11:0] start_n;

  // The ratio result of the last clock is taken whenever xnco_exact rises or stays set through an
  // apply, which is where the unit loads q and r.
  logic        exact_last;
  logic        apply_last;
  logic [39:0] offer_word;
  logic [11:0] offer_m;
  logic [11:0] offer_n;
  logic [39:0] offer_q;
  logic [11:0] offer_r;
  logic [39:0] kept_word;
  logic [11:0] kept_m;
  logic [11:0] kept_n;
  logic [39:0] kept_q;
  logic [11:0] kept_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_word <= '0;
      start_m    <= '0;
      start_n    <= '0;
      exact_last <= 1'b0;
      apply_last <= 1'b0;
      offer_word <= '0;
      offer_m    <= '0;
      offer_n    <= '0;
      offer_q    <= '0;
      offer_r    <= '0;
    end else begin
      if (ratio_start) begin
        start_word <= ratio_word;
        start_m    <= ratio_m;
        start_n    <= ratio_n;
      end
      exact_last <= xnco_exact;
      apply_last <= cpll_apply;
      offer_word <= start_word;
      offer_m    <= start_m;
      offer_n    <= start_n;
      offer_q    <= ratio_q;
      offer_r    <= ratio_r;
    end
  end

  // result in use
  logic        taken;
  logic [39:0] hand_word;
  logic [11:0] hand_m;
  logic [11:0] hand_n;
  logic [39:0] hand_q;
  logic [11:0] hand_r;

  assign taken = xnco_exact && (!exact_last || apply_last);
  assign hand_word = taken ? offer_word : kept_word;
  assign hand_m = taken ? offer_m : kept_m;
  assign hand_n = taken ? offer_n : kept_n;
  assign hand_q = taken ? offer_q : kept_q;
  assign hand_r = taken ? offer_r : kept_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_word <= '0;
      kept_m    <= '0;
      kept_n    <= '0;
      kept_q    <= '0;
      kept_r    <= '0;
    end else begin
      kept_word <= hand_word;
      kept_m    <= hand_m;
      kept_n    <= hand_n;
      kept_q    <= hand_q;
      kept_r    <= hand_r;
    end
  end

  // expected phases and remainder one clock on
  logic [12:0] rem_sum;
  logic        rem_carry;
  logic        run_last;
  logic [39:0] down_expect;
  logic [11:0] rem_expect;
  logic [39:0] up_expect;
  logic [39:0] up_last;
  logic [39:0] down_last;
  logic [11:0] rem_last;
  logic [11:0] m_last;
  logic [11:0] n_last;
  logic [39:0] step_expect;
  logic [11:0] acc_expect;

  // the unit's own increment and remainder step, from its status words
  logic [12:0] acc_sum;
  logic        acc_over;
  logic        acc_carry;

  assign acc_sum   = {1'b0, xnco_rem} + {1'b0, xnco_frac};
  assign acc_over  = xnco_rem >= xnco_n;
  assign acc_carry = !acc_over && acc_sum >= {1'b0, xnco_n};

  assign rem_sum   = {1'b0, xnco_rem} + {1'b0, hand_r};
  assign rem_carry = rem_sum >= {1'b0, xnco_n};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last    <= 1'b0;
      down_expect <= '0;
      rem_expect  <= '0;
      up_expect   <= '0;
      up_last     <= '0;
      down_last   <= '0;
      rem_last    <= '0;
      m_last      <= '0;
      n_last      <= '0;
      step_expect <= '0;
      acc_expect  <= '0;
    end else begin
      run_last    <= 1'b1;
      down_expect <= xnco_phase + hand_q + {39'd0, rem_carry};
      rem_expect  <= rem_carry ? 12'(rem_sum - {1'b0, xnco_n}) : rem_sum[11:0];
      up_expect   <= cpll_phase + hand_word;
      up_last     <= cpll_phase;
      down_last   <= xnco_phase;
      rem_last    <= xnco_rem;
      m_last      <= xnco_m;
      n_last      <= xnco_n;
      step_expect <= xnco_phase + xnco_inc + {39'd0, acc_carry};
      acc_expect  <= acc_over ? 12'd0 : acc_carry ? 12'(acc_sum - {1'b0, xnco_n}) : acc_sum[11:0];
    end
  end

  logic both_exact;
  logic ratio_ok;
  logic rem_ok;
  logic step_ok;
  logic continuity_ok;

  assign both_exact = exact_last && xnco_exact;
  assign ratio_ok = !xnco_exact || (xnco_m == hand_m && xnco_n == hand_n && hand_r < hand_n);
  assign rem_ok = !xnco_exact || (xnco_rem < xnco_n);
  assign step_ok = !both_exact ||
      (xnco_phase == down_expect && xnco_rem == rem_expect && cpll_phase == up_expect);
  assign continuity_ok = !run_last || (xnco_phase == step_expect && xnco_rem == acc_expect);

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (ratio_ok);
      assert (rem_ok);
      assert (step_ok);
      assert (continuity_ok);
    end
  end
`else
  // the ratio unit's promise and the summed relation, modulo 2^40
  logic [39:0] promise_left;
  logic [39:0] promise_right;
  logic [39:0] balance;

  assign promise_left = {28'd0, hand_n} * hand_q + {28'd0, hand_r};
  assign promise_right = {28'd0, hand_m} * hand_word;
  assign balance = {28'd0, n_last} * (xnco_phase - down_last) +
      ({28'd0, xnco_rem} - {28'd0, rem_last}) - {28'd0, m_last} * (cpll_phase - up_last);

  a_ratio :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ratio_ok);
  a_rem :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rem_ok);
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step_ok);
  a_continuity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) continuity_ok);
  a_promise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !xnco_exact || promise_left == promise_right);
  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !both_exact || balance == 40'd0);
`endif

endmodule
