// Exact turnaround: N*dP_dn + dR == M*dP_up modulo N*2^40 while xnco_exact holds
module rbx_turnaround_chk #(
    parameter int NCO_W = 40,
    parameter int MN_W  = 12
) (
    input logic             clk,
    input logic             rst_n,
    input logic [NCO_W-1:0] cpll_phase,
    input logic [NCO_W-1:0] xnco_phase,
    input logic [ MN_W-1:0] xnco_rem,
    input logic [ MN_W-1:0] xnco_m,
    input logic [ MN_W-1:0] xnco_n,
    input logic             xnco_exact
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  int unsigned                 fail_count = 0;
  longint unsigned             check_count = 0;

  logic                        exact_q;
  logic            [NCO_W-1:0] up_phase_q;
  logic            [NCO_W-1:0] dn_phase_q;
  logic            [ MN_W-1:0] rem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exact_q <= 1'b0;
    else exact_q <= xnco_exact;
  end

  always_ff @(posedge clk) begin
    up_phase_q <= cpll_phase;
    dn_phase_q <= xnco_phase;
    rem_q      <= xnco_rem;
  end

  // The uplink step is the signed frequency word, so it is sign-extended.
  // The downlink step may wrap (M/N above one), which the modulus absorbs,
  // so any representative of it will do. All terms fit in 64 bits. The
  // difference is a multiple of N*2^40 when its low 40 bits are zero and
  // the rest is a multiple of N.
  function automatic bit relation_holds(
      input logic [NCO_W-1:0] up_now, input logic [NCO_W-1:0] up_before,
      input logic [NCO_W-1:0] dn_now, input logic [NCO_W-1:0] dn_before,
      input logic [MN_W-1:0] rem_now, input logic [MN_W-1:0] rem_before, input logic [MN_W-1:0] m,
      input logic [MN_W-1:0] n);
    logic [NCO_W-1:0] d_up;
    logic [NCO_W-1:0] d_dn;
    logic signed [63:0] d_rem;
    logic signed [63:0] diff;
    logic signed [63:0] upper;
    if (n == '0) return 1'b0;
    d_up = up_now - up_before;
    d_dn = dn_now - dn_before;
    d_rem = $signed({52'd0, rem_now}) - $signed({52'd0, rem_before});
    diff = $signed({{(64 - NCO_W) {1'b0}}, d_dn}) * $signed({52'd0, n}) + d_rem -
        $signed({{(64 - NCO_W) {d_up[NCO_W-1]}}, d_up}) * $signed({52'd0, m});
    if (diff[NCO_W-1:0] != '0) return 1'b0;
    upper = diff >>> NCO_W;
    return (upper % $signed({52'd0, n})) == 0;
  endfunction

  wire relation_now = relation_holds(
      cpll_phase, up_phase_q, xnco_phase, dn_phase_q, xnco_rem, rem_q, xnco_m, xnco_n
  );
  wire check_now = exact_q && xnco_exact;

  // concurrent form for the simulators
  a_turnaround_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) xnco_exact && $past(
      xnco_exact
  ) |-> relation_holds(
      cpll_phase,
      $past(
          cpll_phase
      ),
      xnco_phase,
      $past(
          xnco_phase
      ),
      xnco_rem,
      $past(
          xnco_rem
      ),
      xnco_m,
      xnco_n
  ))
  else begin
    fail_count++;
    $error("turnaround: N*dP_dn + dR != M*dP_up (M %0d N %0d rem %0d)", xnco_m, xnco_n, xnco_rem);
  end

  a_rem_below_n :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) xnco_exact |-> xnco_rem < xnco_n)
  else begin
    fail_count++;
    $error("turnaround: remainder %0d not below N %0d", xnco_rem, xnco_n);
  end

  // clocked immediate form for the formal flow
  always @(posedge clk) begin
    if (rst_n && chk_reset_seen && check_now) begin
      check_count <= check_count + 1;
      f_turnaround_exact : assert (relation_now);
    end
  end

endmodule
