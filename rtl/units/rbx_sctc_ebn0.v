// Eb/N0 word of the suppressed-carrier demodulator
//
// The signal term S1^2 and the noise term 2^E S2 - S1^2 are shifted up one bit a clock until
// each has its leading one on top, and the shared log2 table gives their mantissas. The word is
// the difference of the two logs less one for the factor 2, times 10 log10(2), in 2^-8 dB.
module rbx_sctc_ebn0 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        load,
    input  wire        start,
    input  wire [59:0] signal,
    input  wire [59:0] noise,
    output wire [15:0] ebn0,
    output wire        ebn0_valid
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_sctc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer XW = RBX_SCTC_EBN0_X_W;
  localparam integer EW = RBX_SCTC_EBN0_W;

  // normalizer
  reg [XW-1:0] ebn0_sig_q;
  reg [XW-1:0] ebn0_var_q;
  reg [6:0] ebn0_sig_exp_q;
  reg [6:0] ebn0_var_exp_q;
  reg ebn0_norm_q;
  reg ebn0_zero_q;
  wire ebn0_sig_done = ebn0_sig_q[XW-1] | (ebn0_sig_exp_q == 7'd0);
  wire ebn0_var_done = ebn0_var_q[XW-1] | (ebn0_var_exp_q == 7'd0);
  wire [6:0] ebn0_top = XW[6:0] - 7'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_sig_q     <= {XW{1'b0}};
      ebn0_var_q     <= {XW{1'b0}};
      ebn0_sig_exp_q <= 7'd0;
      ebn0_var_exp_q <= 7'd0;
      ebn0_norm_q    <= 1'b0;
      ebn0_zero_q    <= 1'b0;
    end else if (!enable) begin
      ebn0_norm_q <= 1'b0;
    end else if (load) begin
      ebn0_sig_q <= signal;
      ebn0_var_q <= noise;
    end else if (start) begin
      ebn0_sig_exp_q <= ebn0_top;
      ebn0_var_exp_q <= ebn0_top;
      ebn0_norm_q    <= 1'b1;
      ebn0_zero_q    <= (ebn0_var_q == {XW{1'b0}}) || (ebn0_sig_q == {XW{1'b0}});
    end else if (ebn0_norm_q) begin
      if (!ebn0_sig_done) begin
        ebn0_sig_q     <= ebn0_sig_q << 1;
        ebn0_sig_exp_q <= ebn0_sig_exp_q - 7'd1;
      end
      if (!ebn0_var_done) begin
        ebn0_var_q     <= ebn0_var_q << 1;
        ebn0_var_exp_q <= ebn0_var_exp_q - 7'd1;
      end
      if (ebn0_sig_done && ebn0_var_done) ebn0_norm_q <= 1'b0;
    end
  end

  // log2 mantissas, 10 fraction bits
  wire [9:0] ebn0_sig_frac;
  wire [9:0] ebn0_var_frac;

  rbx_agc_log2_rom u_log_sig (
      .index(ebn0_sig_q[XW-2-:8]),
      .data (ebn0_sig_frac)
  );

  rbx_agc_log2_rom u_log_var (
      .index(ebn0_var_q[XW-2-:8]),
      .data (ebn0_var_frac)
  );

  // 10 log10(2) as 771 / 256, then half to even to 8 fraction bits
  wire signed [17:0] ebn0_diff = $signed(
      {1'b0, ebn0_sig_exp_q, ebn0_sig_frac}
  ) - $signed(
      {1'b0, ebn0_var_exp_q, ebn0_var_frac}
  ) - 18'sd1024;
  reg signed [17:0] ebn0_diff_q;
  reg signed [27:0] ebn0_scaled_q;
  wire signed [27:0] ebn0_diff_ext = {{10{ebn0_diff_q[17]}}, ebn0_diff_q};
  wire signed [27:0] ebn0_scaled = (ebn0_diff_ext <<< 9) + (ebn0_diff_ext <<< 8) +
      (ebn0_diff_ext <<< 1) + ebn0_diff_ext;
  wire signed [17:0] ebn0_quo = ebn0_scaled_q[27:10];
  wire [9:0] ebn0_rem = ebn0_scaled_q[9:0];
  wire ebn0_up = (ebn0_rem > 10'd512) || (ebn0_rem == 10'd512 && ebn0_quo[0]);
  // verilator lint_off UNUSEDSIGNAL
  // the estimate is below 2^15 LSB in magnitude
  wire signed [17:0] ebn0_rounded = ebn0_quo + {17'd0, ebn0_up};
  // verilator lint_on UNUSEDSIGNAL
  reg signed [EW-1:0] ebn0_q;
  reg ebn0_valid_q;
  reg ebn0_norm_last_q;
  reg [2:0] ebn0_fin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_diff_q   <= 18'sd0;
      ebn0_scaled_q <= 28'sd0;
    end else begin
      ebn0_diff_q   <= ebn0_diff;
      ebn0_scaled_q <= ebn0_scaled;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ebn0_q           <= {EW{1'b0}};
      ebn0_valid_q     <= 1'b0;
      ebn0_norm_last_q <= 1'b0;
      ebn0_fin_q       <= 3'd0;
    end else if (!enable) begin
      ebn0_q           <= {EW{1'b0}};
      ebn0_valid_q     <= 1'b0;
      ebn0_norm_last_q <= 1'b0;
      ebn0_fin_q       <= 3'd0;
    end else begin
      ebn0_norm_last_q <= ebn0_norm_q;
      ebn0_fin_q       <= {ebn0_fin_q[1:0], ebn0_norm_last_q & ~ebn0_norm_q};
      if (ebn0_fin_q[2]) begin
        ebn0_valid_q <= 1'b1;
        if (ebn0_zero_q) ebn0_q <= {1'b0, {(EW - 1) {1'b1}}};
        else ebn0_q <= ebn0_rounded[EW-1:0];
      end
    end
  end

  assign ebn0       = ebn0_q;
  assign ebn0_valid = ebn0_valid_q;

endmodule
