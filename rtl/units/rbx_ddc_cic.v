// Decimating CIC filter, one real channel
//
// ORDER integrators run on every input sample and ORDER combs (differential delay one) on every
// RATE-th, one comb per clock on a shared subtractor, so RATE must exceed ORDER. The integrators
// wrap on purpose, and with ACC_W = IN_W + ORDER*log2(RATE) the comb output is exact in two's
// complement. The output drops DROP bits with convergent rounding and saturates. With LIVE_PHASE set
// (RATE 2) in_valid marks the live clocks, which alternate with clocks of zero input, as behind the
// fs/4 mixer. The filter is then built in its non-recursive form (1 + z^-1)^ORDER on the live samples
// alone, and an output is taken on the clock after a live sample with LIVE_PHASE 1 and after a zero
// with LIVE_PHASE 0, which gives the same outputs on the same clocks as the recursive form.
module rbx_ddc_cic #(
    parameter integer ORDER      = 5,
    parameter integer RATE       = 2,
    parameter integer IN_W       = 15,
    parameter integer ACC_W      = 20,
    parameter integer DROP       = 2,
    parameter integer OUT_W      = 18,
    parameter integer LIVE_PHASE = -1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire signed [ IN_W-1:0] in_data,
    output wire                    out_valid,
    output wire signed [OUT_W-1:0] out_data,
    output wire                    out_sat
);

  function integer binomial;
    input integer n;
    input integer j;
    integer i;
    begin
      binomial = 1;
      for (i = 0; i < j; i = i + 1) binomial = binomial * (n - i) / (i + 1);
    end
  endfunction

  localparam integer COUNT_W = (RATE > 2) ? $clog2(RATE) : 1;
  localparam [COUNT_W-1:0] COUNT_LAST = RATE[COUNT_W-1:0] - 1'b1;
  localparam integer ROUND_W = ACC_W - DROP + 1;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  integer               k;

  // decimation
  reg     [COUNT_W-1:0] cic_count_q;
  reg                   cic_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_count_q <= {COUNT_W{1'b0}};
      cic_take_q  <= 1'b0;
    end else begin
      cic_take_q <= (LIVE_PHASE < 0) ? in_valid && (cic_count_q == COUNT_LAST) :
          (in_valid == (LIVE_PHASE == 1));
      if (in_valid) begin
        cic_count_q <= (cic_count_q == COUNT_LAST) ? {COUNT_W{1'b0}} : cic_count_q + 1'b1;
      end
    end
  end

  // comb timing, one clock per stage
  reg [ORDER-1:0] cic_comb_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_comb_valid_q <= {ORDER{1'b0}};
    end else begin
      cic_comb_valid_q <= {cic_comb_valid_q[ORDER-2:0], cic_take_q};
    end
  end

  wire signed [ACC_W-1:0] cic_full;
  wire                    cic_full_valid;

  generate
    if (LIVE_PHASE < 0) begin : g_recursive
      // integrators
      reg signed [ACC_W-1:0] cic_int_q[0:ORDER-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (k = 0; k < ORDER; k = k + 1) cic_int_q[k] <= {ACC_W{1'b0}};
        end else if (in_valid) begin
          cic_int_q[0] <= cic_int_q[0] + {{(ACC_W - IN_W) {in_data[IN_W-1]}}, in_data};
          for (k = 1; k < ORDER; k = k + 1) cic_int_q[k] <= cic_int_q[k] + cic_int_q[k-1];
        end
      end

      // Combs on one subtractor cut in two halves. The low half of stage k runs k clocks after the
      // take and the high half, with the borrow of the low half, one clock later, so the output
      // comes one clock later than from a full-width subtractor. The high half of the integrator
      // word is loaded on the take. The delay registers of each half form a ring that turns by one
      // on every step of that half, so the delay of the stage in progress is always in the first
      // register and no select sits before the subtractor.
      localparam integer LO_W = ACC_W / 2;
      localparam integer HI_W = ACC_W - LO_W;

      reg [LO_W-1:0] cic_comb_lo_q;
      reg [HI_W-1:0] cic_comb_hi_q;
      reg cic_borrow_q;
      reg [LO_W-1:0] cic_delay_lo_q[0:ORDER-1];
      reg [HI_W-1:0] cic_delay_hi_q[0:ORDER-1];
      reg cic_hi_last_q;
      wire cic_lo_step = cic_take_q || (|cic_comb_valid_q[ORDER-2:0]);
      wire cic_hi_step = |cic_comb_valid_q;
      wire [LO_W-1:0] cic_lo_in = cic_take_q ? cic_int_q[ORDER-1][LO_W-1:0] : cic_comb_lo_q;
      wire [LO_W:0] cic_diff_lo = {1'b0, cic_lo_in} - {1'b0, cic_delay_lo_q[0]};
      wire [  HI_W-1:0] cic_diff_hi = cic_comb_hi_q - cic_delay_hi_q[0] -
          {{(HI_W - 1) {1'b0}}, cic_borrow_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cic_comb_lo_q <= {LO_W{1'b0}};
          cic_borrow_q  <= 1'b0;
          for (k = 0; k < ORDER; k = k + 1) cic_delay_lo_q[k] <= {LO_W{1'b0}};
        end else if (cic_lo_step) begin
          cic_comb_lo_q <= cic_diff_lo[LO_W-1:0];
          cic_borrow_q  <= cic_diff_lo[LO_W];
          for (k = 0; k < ORDER - 1; k = k + 1) cic_delay_lo_q[k] <= cic_delay_lo_q[k+1];
          cic_delay_lo_q[ORDER-1] <= cic_lo_in;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cic_comb_hi_q <= {HI_W{1'b0}};
          for (k = 0; k < ORDER; k = k + 1) cic_delay_hi_q[k] <= {HI_W{1'b0}};
        end else if (cic_take_q) begin
          cic_comb_hi_q <= cic_int_q[ORDER-1][ACC_W-1:LO_W];
        end else if (cic_hi_step) begin
          cic_comb_hi_q <= cic_diff_hi;
          for (k = 0; k < ORDER - 1; k = k + 1) cic_delay_hi_q[k] <= cic_delay_hi_q[k+1];
          cic_delay_hi_q[ORDER-1] <= cic_comb_hi_q;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cic_hi_last_q <= 1'b0;
        end else begin
          cic_hi_last_q <= cic_comb_valid_q[ORDER-1];
        end
      end

      assign cic_full = {cic_comb_hi_q, cic_comb_lo_q};
      assign cic_full_valid = cic_hi_last_q;
    end else begin : g_live
      // The output due at clock n + ORDER + 1 (n even) is the sum of C(ORDER, j) x(n - ORDER - j).
      // Only the taps on live clocks count. They are read from a line of live samples, so the
      // line is as deep as the recursive form is late.
      localparam integer NEWEST = ORDER - 1 - ((ORDER - 1 + LIVE_PHASE) % 2);
      localparam integer DEPTH = (NEWEST + 2 * ORDER) / 2 + 1;

      reg signed  [ IN_W-1:0] cic_line_q [0:DEPTH-1];
      wire signed [ACC_W-1:0] cic_partial[0:ORDER+1];
      genvar j;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (k = 0; k < DEPTH; k = k + 1) cic_line_q[k] <= {IN_W{1'b0}};
        end else begin
          if (in_valid) begin
            cic_line_q[0] <= in_data;
            for (k = 1; k < DEPTH; k = k + 1) cic_line_q[k] <= cic_line_q[k-1];
          end
        end
      end

      assign cic_partial[0] = {ACC_W{1'b0}};

      for (j = 0; j <= ORDER; j = j + 1) begin : g_tap
        if ((ORDER + j + LIVE_PHASE) % 2 == 0) begin : g_live_tap
          localparam integer WEIGHT_VALUE = binomial(ORDER, j);
          localparam signed [ACC_W-1:0] WEIGHT = WEIGHT_VALUE[ACC_W-1:0];
          wire signed [ACC_W-1:0] cic_sample = {
            {(ACC_W - IN_W) {cic_line_q[(NEWEST+ORDER+j)/2][IN_W-1]}},
            cic_line_q[(NEWEST+ORDER+j)/2]
          };
          assign cic_partial[j+1] = cic_partial[j] + cic_sample * WEIGHT;
        end else begin : g_dead_tap
          assign cic_partial[j+1] = cic_partial[j];
        end
      end

      assign cic_full = cic_partial[ORDER+1];
      assign cic_full_valid = cic_comb_valid_q[ORDER-1];
    end
  endgenerate

  // convergent rounding and saturation
  wire cic_round_up = cic_full[DROP-1] && ((|cic_full[DROP-2:0]) || cic_full[DROP]);
  wire signed [ROUND_W-1:0] cic_rounded = {cic_full[ACC_W-1], cic_full[ACC_W-1:DROP]} +
      {{(ROUND_W - 1) {1'b0}}, cic_round_up};

  reg signed [OUT_W-1:0] cic_out_q;
  reg cic_out_valid_q;
  reg cic_out_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_out_q       <= {OUT_W{1'b0}};
      cic_out_valid_q <= 1'b0;
      cic_out_sat_q   <= 1'b0;
    end else begin
      cic_out_valid_q <= cic_full_valid;
      cic_out_sat_q   <= 1'b0;
      if (cic_full_valid) begin
        if (cic_rounded > OUT_MAX) begin
          cic_out_q     <= OUT_MAX[OUT_W-1:0];
          cic_out_sat_q <= 1'b1;
        end else if (cic_rounded < OUT_MIN) begin
          cic_out_q     <= OUT_MIN[OUT_W-1:0];
          cic_out_sat_q <= 1'b1;
        end else begin
          cic_out_q <= cic_rounded[OUT_W-1:0];
        end
      end
    end
  end

  assign out_valid = cic_out_valid_q;
  assign out_data  = cic_out_q;
  assign out_sat   = cic_out_sat_q;

endmodule
