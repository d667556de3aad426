// Hand-over properties: the coefficient set in use changes only on a dump boundary, or while the
// loop is disabled, and a hand-over step in lock moves K1 by at most a factor of four either way
//
// K1 of the set in use is K1_wide on the wide set and K1_track 4^level otherwise, a 16-bit mantissa
// m and a shift s for m 2^-s. The checker compares two such values exactly as m_a 2^(e_a - e_b)
// against m_b, which needs shifts of at most 15 bits.
module rbx_cpll_seq_props (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_enable,
    input logic        boundary,
    input logic [21:0] wide_k1,
    input logic [21:0] track_k1,
    input logic [ 3:0] wide_d,
    input logic [ 3:0] track_d,
    input logic [ 2:0] state,
    input logic        wide_set,
    input logic [ 2:0] level,
    input logic [ 2:0] level_halvings
);

  `include "rbx_cpll_regs.vh"

  // The properties wait for the first reset, because a random start state has no defined past.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  // m_a 2^e_a <= m_b 2^e_b, or < with strict set
  function automatic logic k1_below(input logic [15:0] m_a, input logic signed [8:0] e_a,
                                    input logic [15:0] m_b, input logic signed [8:0] e_b,
                                    input logic strict);
    logic signed [9:0] shift;
    logic [31:0] a;
    logic [31:0] b;
    shift = 10'(e_a) - 10'(e_b);
    if (m_a == 16'd0) return !strict || (m_b != 16'd0);
    if (m_b == 16'd0) return 1'b0;
    if (shift >= 10'sd16) return 1'b0;
    if (shift <= -10'sd16) return 1'b1;
    a = (shift >= 0) ? {16'd0, m_a} << shift : {16'd0, m_a};
    b = (shift < 0) ? {16'd0, m_b} << (-shift) : {16'd0, m_b};
    return strict ? (a < b) : (a <= b);
  endfunction

  // K1 in use as mantissa and exponent, and the dump length
  logic [15:0] use_mant;
  logic signed [8:0] use_exp;
  logic [2:0] use_level;
  logic [3:0] use_d;

  assign use_level = wide_set ? 3'd0 : level;
  assign use_mant = wide_set ? wide_k1[15:0] : track_k1[15:0];
  assign use_exp = wide_set ? -$signed(
      {3'd0, wide_k1[21:16]}
  ) : $signed(
      {5'd0, level, 1'b0}
  ) - $signed(
      {3'd0, track_k1[21:16]}
  );
  assign use_d = wide_set ? wide_d : track_d - {1'b0, level_halvings};

  logic               wide_last;
  logic        [ 2:0] level_last;
  logic        [ 3:0] d_last;
  logic        [15:0] mant_last;
  logic signed [ 8:0] exp_last;
  logic               boundary_last;
  logic               enable_last;
  logic               lock_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_last     <= 1'b1;
      level_last    <= '0;
      d_last        <= '0;
      mant_last     <= '0;
      exp_last      <= '0;
      boundary_last <= 1'b0;
      enable_last   <= 1'b0;
      lock_last     <= 1'b0;
    end else begin
      wide_last     <= wide_set;
      level_last    <= use_level;
      d_last        <= use_d;
      mant_last     <= use_mant;
      exp_last      <= use_exp;
      boundary_last <= boundary;
      enable_last   <= seq_enable;
      lock_last     <= (state == RBX_CPLL_ST_LOCK);
    end
  end

  logic set_changed;
  logic boundary_ok;
  logic factor_ok;

  assign set_changed = (wide_set != wide_last) || (use_level != level_last) || (use_d != d_last);
  assign boundary_ok = !set_changed || boundary_last || !enable_last;
  assign factor_ok = !(set_changed && lock_last && enable_last) || (k1_below(
      use_mant, use_exp, mant_last, exp_last + 9'sd2, 1'b0
  ) && k1_below(
      mant_last, exp_last, use_mant, use_exp + 9'sd2, 1'b0
  ));

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (boundary_ok);
      assert (factor_ok);
    end
  end
`else
  a_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) boundary_ok);
  a_factor :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) factor_ok);
`endif

endmodule
