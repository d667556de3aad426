// Soft bits of the suppressed-carrier demodulator
//
// Each rail is divided by the amplitude estimate on a serial divider of its own, so a symbol's two
// rails finish together. The quotient is 8 rail / A, rounded half to even, limited to 31 and never
// zero, with the rail's sign. The in-phase bit leaves first and the quadrature bit of a QPSK symbol
// one clock later.
module rbx_sctc_softbit (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        start,
    input  wire        qpsk,
    input  wire [17:0] rail_i,
    input  wire [17:0] rail_q,
    input  wire [23:0] amplitude,
    input  wire [23:0] amp_floor,
    output wire        soft_valid,
    output wire [ 5:0] soft_bit,
    output wire        soft_limit
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer AW = RBX_SCTC_AMP_W;
  localparam integer SW = RBX_SCTC_SOFT_W;
  localparam integer NUM_W = W + RBX_SCTC_SOFT_UP;
  localparam [AW-1:0] AMP_MIN = RBX_SCTC_AMP_MIN[AW-1:0];
  localparam [NUM_W-1:0] SOFT_MAX = RBX_SCTC_SOFT_MAX[NUM_W-1:0];

  // divisor and dividends
  wire [AW-1:0] soft_floor = (amp_floor < AMP_MIN) ? AMP_MIN : amp_floor;
  wire [AW-1:0] soft_den = (amplitude < soft_floor) ? soft_floor : amplitude;
  wire [W-1:0] soft_abs_i = rail_i[W-1] ? -rail_i : rail_i;
  wire [W-1:0] soft_abs_q = rail_q[W-1] ? -rail_q : rail_q;
  wire [NUM_W-1:0] soft_num_i = {soft_abs_i[W-1:0], {RBX_SCTC_SOFT_UP{1'b0}}};
  wire [NUM_W-1:0] soft_num_q = {soft_abs_q[W-1:0], {RBX_SCTC_SOFT_UP{1'b0}}};

  reg soft_neg_i_q;
  reg soft_neg_q_q;
  reg soft_qpsk_q;
  reg [AW-1:0] soft_den_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_neg_i_q <= 1'b0;
      soft_neg_q_q <= 1'b0;
      soft_qpsk_q  <= 1'b0;
      soft_den_q   <= {AW{1'b0}};
    end else if (start) begin
      soft_neg_i_q <= rail_i[W-1];
      soft_neg_q_q <= rail_q[W-1];
      soft_qpsk_q  <= qpsk;
      soft_den_q   <= soft_den;
    end
  end

  // dividers
  wire soft_done;
  wire [NUM_W-1:0] soft_quo_i;
  wire [NUM_W-1:0] soft_quo_q;
  wire [AW-1:0] soft_rem_i;
  wire [AW-1:0] soft_rem_q;

  rbx_divu #(
      .NUM_W(NUM_W),
      .DEN_W(AW)
  ) u_div_i (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start & enable),
      .num  (soft_num_i),
      .den  (soft_den),
      // verilator lint_off PINCONNECTEMPTY
      .busy (),
      // verilator lint_on PINCONNECTEMPTY
      .done (soft_done),
      .quo  (soft_quo_i),
      .rem  (soft_rem_i)
  );

  rbx_divu #(
      .NUM_W(NUM_W),
      .DEN_W(AW)
  ) u_div_q (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start & enable),
      .num  (soft_num_q),
      .den  (soft_den),
      // verilator lint_off PINCONNECTEMPTY
      .busy (),
      .done (),
      // verilator lint_on PINCONNECTEMPTY
      .quo  (soft_quo_q),
      .rem  (soft_rem_q)
  );

  // Round half to even, limit and keep the sign. A magnitude that rounds to zero reads one, so the
  // sign of every soft bit is the hard decision.
  function [SW:0] soft_code;
    input [NUM_W-1:0] quo;
    input [AW-1:0] rem;
    input [AW-1:0] den;
    input neg;
    reg [AW:0] twice;
    reg up;
    reg [NUM_W-1:0] mag;
    reg limit;
    reg [SW-1:0] code;
    begin
      twice = {rem, 1'b0};
      up = (twice > {1'b0, den}) || (twice == {1'b0, den} && quo[0]);
      mag = quo + {{(NUM_W - 1) {1'b0}}, up};
      limit = (quo >= SOFT_MAX) && (mag > SOFT_MAX);
      if (limit) mag = SOFT_MAX;
      if (mag == {NUM_W{1'b0}}) mag = {{(NUM_W - 1) {1'b0}}, 1'b1};
      code = neg ? -mag[SW-1:0] : mag[SW-1:0];
      soft_code = {limit, code};
    end
  endfunction

  wire [SW:0] soft_code_i = soft_code(soft_quo_i, soft_rem_i, soft_den_q, soft_neg_i_q);
  wire [SW:0] soft_code_q = soft_code(soft_quo_q, soft_rem_q, soft_den_q, soft_neg_q_q);

  reg soft_valid_q;
  reg [SW-1:0] soft_q;
  reg soft_limit_q;
  reg soft_second_q;
  reg [SW:0] soft_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_valid_q  <= 1'b0;
      soft_q        <= {SW{1'b0}};
      soft_limit_q  <= 1'b0;
      soft_second_q <= 1'b0;
      soft_held_q   <= {(SW + 1) {1'b0}};
    end else begin
      soft_valid_q  <= 1'b0;
      soft_limit_q  <= 1'b0;
      soft_second_q <= 1'b0;
      if (!enable) begin
        soft_q <= {SW{1'b0}};
      end else if (soft_done) begin
        soft_valid_q  <= 1'b1;
        soft_q        <= soft_code_i[SW-1:0];
        soft_limit_q  <= soft_code_i[SW];
        soft_second_q <= soft_qpsk_q;
        soft_held_q   <= soft_code_q;
      end else if (soft_second_q) begin
        soft_valid_q <= 1'b1;
        soft_q       <= soft_held_q[SW-1:0];
        soft_limit_q <= soft_held_q[SW];
      end
    end
  end

  assign soft_valid = soft_valid_q;
  assign soft_bit   = soft_q;
  assign soft_limit = soft_limit_q;

endmodule
