// Decimating CIC filter, one real channel
//
// ORDER integrators run on every input sample and ORDER combs (differential delay one) on every
// RATE-th. The integrators wrap on purpose. With ACC_W = IN_W + ORDER*log2(RATE) the comb output is
// exact in two's complement. The output drops DROP bits with convergent rounding and saturates.
module rbx_ddc_cic #(
    parameter integer ORDER = 5,
    parameter integer RATE  = 2,
    parameter integer IN_W  = 15,
    parameter integer ACC_W = 20,
    parameter integer DROP  = 2,
    parameter integer OUT_W = 18
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire signed [ IN_W-1:0] in_data,
    output wire                    out_valid,
    output wire signed [OUT_W-1:0] out_data,
    output wire                    out_sat
);

  localparam integer COUNT_W = (RATE > 2) ? $clog2(RATE) : 1;
  localparam [COUNT_W-1:0] COUNT_LAST = RATE[COUNT_W-1:0] - 1'b1;
  localparam integer ROUND_W = ACC_W - DROP + 1;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (OUT_W - 1));

  integer k;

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

  // decimation
  reg [COUNT_W-1:0] cic_count_q;
  reg               cic_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_count_q <= {COUNT_W{1'b0}};
      cic_take_q  <= 1'b0;
    end else begin
      cic_take_q <= in_valid && (cic_count_q == COUNT_LAST);
      if (in_valid) begin
        cic_count_q <= (cic_count_q == COUNT_LAST) ? {COUNT_W{1'b0}} : cic_count_q + 1'b1;
      end
    end
  end

  // combs, one registered stage each
  reg signed [ACC_W-1:0] cic_comb_q       [0:ORDER-1];
  reg signed [ACC_W-1:0] cic_delay_q      [0:ORDER-1];
  reg        [ORDER-1:0] cic_comb_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < ORDER; k = k + 1) begin
        cic_comb_q[k]  <= {ACC_W{1'b0}};
        cic_delay_q[k] <= {ACC_W{1'b0}};
      end
      cic_comb_valid_q <= {ORDER{1'b0}};
    end else begin
      cic_comb_valid_q <= {cic_comb_valid_q[ORDER-2:0], cic_take_q};
      if (cic_take_q) begin
        cic_comb_q[0]  <= cic_int_q[ORDER-1] - cic_delay_q[0];
        cic_delay_q[0] <= cic_int_q[ORDER-1];
      end
      for (k = 1; k < ORDER; k = k + 1) begin
        if (cic_comb_valid_q[k-1]) begin
          cic_comb_q[k]  <= cic_comb_q[k-1] - cic_delay_q[k];
          cic_delay_q[k] <= cic_comb_q[k-1];
        end
      end
    end
  end

  // convergent rounding and saturation
  wire signed [ACC_W-1:0] cic_full = cic_comb_q[ORDER-1];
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
      cic_out_valid_q <= cic_comb_valid_q[ORDER-1];
      cic_out_sat_q   <= 1'b0;
      if (cic_comb_valid_q[ORDER-1]) begin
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
