// AGC power detector: mean of I^2+Q^2 over 2^window samples, in log2
//
// One multiplier squares I and then Q of each sample. The window sum goes through a leading-one
// detector and a 256-entry mantissa table, so log2 of the mean is the leading-one position minus the
// window exponent plus the table value. Full-scale ADC clocks are counted over the same window.
module rbx_agc_detector (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               run,
    input  wire        [ 3:0] window,
    input  wire               in_valid,
    input  wire signed [15:0] in_i,
    input  wire signed [15:0] in_q,
    input  wire               fullscale,
    output wire               window_end,
    output wire               log_valid,
    output wire signed [17:0] log_power,
    output wire        [15:0] fs_count
);

  localparam integer SQ_W = 32;
  localparam integer SUM_W = 47;
  localparam integer HIGH_W = SUM_W - SQ_W;
  localparam integer POS_W = 6;
  localparam integer LOG_FRAC = 10;
  localparam integer LOG_W = 18;
  localparam [3:0] WINDOW_MIN = 4'd3;

  // squares, I then Q
  reg signed [15:0] det_q_hold_q;
  reg               det_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_q_hold_q <= 16'sd0;
      det_second_q <= 1'b0;
    end else begin
      det_second_q <= in_valid;
      if (in_valid) det_q_hold_q <= in_q;
    end
  end

  wire signed [15:0] det_operand = det_second_q ? det_q_hold_q : in_i;
  wire               det_square_valid;
  wire signed [31:0] det_square;

  rbx_mul #(
      .A_W   (16),
      .B_W   (16),
      .STAGES(3)
  ) u_square (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid || det_second_q),
      .a        (det_operand),
      .b        (det_operand),
      .out_valid(det_square_valid),
      .p        (det_square)
  );

  // I^2 + Q^2
  reg [SQ_W-1:0] det_i_square_q;
  reg            det_i_taken_q;
  reg [SQ_W-1:0] det_power_q;
  reg            det_power_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_i_square_q    <= {SQ_W{1'b0}};
      det_i_taken_q     <= 1'b0;
      det_power_q       <= {SQ_W{1'b0}};
      det_power_valid_q <= 1'b0;
    end else begin
      det_power_valid_q <= 1'b0;
      if (det_square_valid) begin
        det_i_taken_q <= !det_i_taken_q;
        if (det_i_taken_q) begin
          det_power_q       <= det_i_square_q + det_square;
          det_power_valid_q <= 1'b1;
        end else begin
          det_i_square_q <= det_square;
        end
      end
    end
  end

  // Window sums. The sum is kept as a low word and a high word, and the carry out of the low word
  // reaches the high word one clock later, so no carry chain runs through all 47 bits. A power
  // comes at most every second clock, so the carry always lands before the next one. The total
  // picks the high word with or without the last carry, as a carry-select adder does.
  wire [3:0] det_window = (window < WINDOW_MIN) ? WINDOW_MIN : window;
  reg [14:0] det_count_q;
  wire [14:0] det_count_last = (15'd1 << det_window) - 15'd1;
  reg [SQ_W-1:0] det_sum_low_q;
  reg [HIGH_W-1:0] det_sum_high_q;
  reg det_carry_q;
  reg [SUM_W-1:0] det_total_q;
  reg [3:0] det_total_window_q;
  reg det_end_q;
  reg [15:0] det_fs_run_q;
  reg [15:0] det_fs_count_q;
  wire [SQ_W:0] det_low_next = {1'b0, det_sum_low_q} + {1'b0, det_power_q};
  wire [HIGH_W-1:0] det_high_next = det_sum_high_q + {{(HIGH_W - 1) {1'b0}}, det_carry_q};
  wire [HIGH_W-1:0] det_high_up = det_sum_high_q + {{(HIGH_W - 2) {1'b0}}, det_carry_q, !det_carry_q};
  wire [HIGH_W-1:0] det_high_last = det_low_next[SQ_W] ? det_high_up : det_high_next;
  wire det_last = det_power_valid_q && (det_count_q == det_count_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_count_q        <= 15'd0;
      det_sum_low_q      <= {SQ_W{1'b0}};
      det_sum_high_q     <= {HIGH_W{1'b0}};
      det_carry_q        <= 1'b0;
      det_total_q        <= {SUM_W{1'b0}};
      det_total_window_q <= WINDOW_MIN;
      det_end_q          <= 1'b0;
      det_fs_run_q       <= 16'd0;
      det_fs_count_q     <= 16'd0;
    end else if (!run) begin
      det_count_q    <= 15'd0;
      det_sum_low_q  <= {SQ_W{1'b0}};
      det_sum_high_q <= {HIGH_W{1'b0}};
      det_carry_q    <= 1'b0;
      det_end_q      <= 1'b0;
      det_fs_run_q   <= 16'd0;
    end else begin
      det_end_q <= 1'b0;
      if (det_last) begin
        det_count_q        <= 15'd0;
        det_sum_low_q      <= {SQ_W{1'b0}};
        det_sum_high_q     <= {HIGH_W{1'b0}};
        det_carry_q        <= 1'b0;
        det_total_q        <= {det_high_last, det_low_next[SQ_W-1:0]};
        det_total_window_q <= det_window;
        det_end_q          <= 1'b1;
        det_fs_count_q     <= det_fs_run_q + {15'd0, fullscale && !(&det_fs_run_q)};
        det_fs_run_q       <= 16'd0;
      end else begin
        det_sum_high_q <= det_high_next;
        det_carry_q    <= 1'b0;
        if (det_power_valid_q) begin
          det_count_q   <= det_count_q + 15'd1;
          det_sum_low_q <= det_low_next[SQ_W-1:0];
          det_carry_q   <= det_low_next[SQ_W];
        end
        if (fullscale && !(&det_fs_run_q)) det_fs_run_q <= det_fs_run_q + 16'd1;
      end
    end
  end

  assign window_end = det_last && run;
  assign fs_count   = det_fs_count_q;

  // leading one
  reg [POS_W-1:0] det_lead;
  integer k;

  always @(*) begin
    det_lead = {POS_W{1'b0}};
    for (k = 0; k < SUM_W; k = k + 1) begin
      if (det_total_q[k]) det_lead = k[POS_W-1:0];
    end
  end

  reg [POS_W-1:0] det_lead_s1;
  reg [SUM_W-1:0] det_total_s1;
  reg [      3:0] det_window_s1;
  reg             det_valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_lead_s1   <= {POS_W{1'b0}};
      det_total_s1  <= {SUM_W{1'b0}};
      det_window_s1 <= WINDOW_MIN;
      det_valid_s1  <= 1'b0;
    end else begin
      det_valid_s1 <= det_end_q;
      if (det_end_q) begin
        det_lead_s1   <= det_lead;
        det_total_s1  <= det_total_q;
        det_window_s1 <= det_total_window_q;
      end
    end
  end

  // normalize, eight bits below the leading one
  localparam [POS_W-1:0] LEAD_TOP = 6'd46;
  // verilator lint_off UNUSEDSIGNAL
  // only the eight bits below the leading one address the table
  wire [SUM_W-1:0] det_normal = det_total_s1 << (LEAD_TOP - det_lead_s1);
  // verilator lint_on UNUSEDSIGNAL
  reg  [      7:0] det_index_s2;
  reg  [POS_W-1:0] det_lead_s2;
  reg  [      3:0] det_window_s2;
  reg              det_zero_s2;
  reg              det_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_index_s2  <= 8'd0;
      det_lead_s2   <= {POS_W{1'b0}};
      det_window_s2 <= WINDOW_MIN;
      det_zero_s2   <= 1'b1;
      det_valid_s2  <= 1'b0;
    end else begin
      det_valid_s2 <= det_valid_s1;
      if (det_valid_s1) begin
        det_index_s2  <= det_normal[SUM_W-2-:8];
        det_lead_s2   <= det_lead_s1;
        det_window_s2 <= det_window_s1;
        det_zero_s2   <= (det_total_s1 == {SUM_W{1'b0}});
      end
    end
  end

  // table and exponent
  wire [LOG_FRAC-1:0] det_mantissa;

  rbx_agc_log2_rom u_log2 (
      .index(det_index_s2),
      .data (det_mantissa)
  );

  localparam integer EXP_W = LOG_W - LOG_FRAC;
  wire signed [EXP_W-1:0] det_exponent = $signed(
      {{(EXP_W - POS_W) {1'b0}}, det_lead_s2}
  ) - $signed(
      {{(EXP_W - 4) {1'b0}}, det_window_s2}
  );
  reg signed [LOG_W-1:0] det_log_q;
  reg det_log_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_log_q       <= {LOG_W{1'b0}};
      det_log_valid_q <= 1'b0;
    end else begin
      det_log_valid_q <= det_valid_s2;
      if (det_valid_s2) begin
        det_log_q <= {det_exponent, {LOG_FRAC{1'b0}}} +
            (det_zero_s2 ? {LOG_W{1'b0}} : {{(LOG_W - LOG_FRAC) {1'b0}}, det_mantissa});
      end
    end
  end

  assign log_valid = det_log_valid_q;
  assign log_power = det_log_q;

endmodule
