// Acquisition FFT engine
//
// A 1024-point radix-2 decimation-in-frequency transform runs in place on one sample RAM, ten stages of
// 512 butterflies with four RAM clocks each (read a, read b, write a', write b'). Every butterfly halves
// its outputs with convergent rounding, so the 16-bit words never overflow. After the last stage the bins
// -412..412 are read at bit-reversed addresses, squared and added into the power RAM, and on the last block
// of a search they are also streamed to the peak finder.
module rbx_acq_fft (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        abort,
    input  wire        first,
    input  wire        last,
    output wire        busy,
    output wire        pass_done,
    output wire        smp_ce,
    output wire        smp_we,
    output wire [ 9:0] smp_addr,
    output wire [31:0] smp_wdata,
    input  wire [31:0] smp_rdata,
    output wire        bin_valid,
    output wire [ 9:0] bin_index,
    output wire [31:0] bin_power
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_acq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AW = RBX_ACQ_ADDR_W;
  localparam integer DW = 16;
  localparam integer DIFF_W = DW + 1;
  localparam integer PROD_W = DIFF_W + DW;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer MAG_W = 31;
  localparam integer POWER_W = 32;
  localparam integer MUL_STAGES = 3;

  localparam [3:0] STAGE_LAST = 4'd9;
  localparam [11:0] STAGE_LAST_CYCLE = 12'd2055;
  localparam [10:0] PASS_BINS = 11'd825;
  localparam [11:0] PASS_LAST_CYCLE = 12'd1657;
  localparam [11:0] PASS_READ_LAG = 12'd6;
  localparam [11:0] PASS_WRITE_LAG = 12'd9;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_XFORM = 2'd1;
  localparam [1:0] ST_POWER = 2'd2;

  // control state
  reg  [ 1:0] fft_state_q;
  reg  [ 3:0] fft_stage_q;
  reg  [11:0] fft_cycle_q;
  reg         fft_first_q;
  reg         fft_last_q;
  reg         fft_done_q;

  wire        fft_stage_end = (fft_state_q == ST_XFORM) && (fft_cycle_q == STAGE_LAST_CYCLE);
  wire        fft_pass_end = (fft_state_q == ST_POWER) && (fft_cycle_q == PASS_LAST_CYCLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_state_q <= ST_IDLE;
      fft_stage_q <= 4'd0;
      fft_cycle_q <= 12'd0;
      fft_first_q <= 1'b0;
      fft_last_q  <= 1'b0;
      fft_done_q  <= 1'b0;
    end else begin
      fft_done_q <= 1'b0;
      if (abort) begin
        fft_state_q <= ST_IDLE;
        fft_stage_q <= 4'd0;
        fft_cycle_q <= 12'd0;
      end else begin
        case (fft_state_q)
          ST_IDLE: begin
            if (start) begin
              fft_state_q <= ST_XFORM;
              fft_stage_q <= 4'd0;
              fft_cycle_q <= 12'd0;
              fft_first_q <= first;
              fft_last_q  <= last;
            end
          end
          ST_XFORM: begin
            if (fft_stage_end) begin
              fft_cycle_q <= 12'd0;
              if (fft_stage_q == STAGE_LAST) begin
                fft_state_q <= ST_POWER;
                fft_stage_q <= 4'd0;
              end else begin
                fft_stage_q <= fft_stage_q + 4'd1;
              end
            end else begin
              fft_cycle_q <= fft_cycle_q + 12'd1;
            end
          end
          ST_POWER: begin
            if (fft_pass_end) begin
              fft_state_q <= ST_IDLE;
              fft_cycle_q <= 12'd0;
              fft_done_q  <= 1'b1;
            end else begin
              fft_cycle_q <= fft_cycle_q + 12'd1;
            end
          end
          default: begin
            fft_state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign busy = (fft_state_q != ST_IDLE);
  assign pass_done = fft_done_q;

  // butterfly addressing
  wire [1:0] bfly_slot = fft_cycle_q[1:0];
  wire [9:0] bfly_period = fft_cycle_q[11:2];
  wire [9:0] bfly_write_period = bfly_period - 10'd2;
  wire bfly_read = (fft_state_q == ST_XFORM) && (bfly_period < 10'd512) && !bfly_slot[1];
  wire bfly_write = (fft_state_q == ST_XFORM) && (bfly_period >= 10'd2) && bfly_slot[1];
  wire [AW-1:0] bfly_half = 10'd512 >> fft_stage_q;
  wire [AW-1:0] bfly_low_mask = bfly_half - 10'd1;
  wire [AW-1:0] bfly_index = bfly_slot[1] ? bfly_write_period : bfly_period;
  wire [AW-1:0] bfly_low = bfly_index & bfly_low_mask;
  wire [AW-1:0] bfly_high = bfly_index & ~bfly_low_mask;
  wire [AW-1:0] bfly_addr_a = (bfly_high << 1) | bfly_low;
  wire [AW-1:0] bfly_addr = bfly_slot[0] ? (bfly_addr_a | bfly_half) : bfly_addr_a;

  // twiddle index (j << stage) for the butterfly being read
  wire [8:0] bfly_twiddle = (bfly_period[8:0] & bfly_low_mask[8:0]) << fft_stage_q;

  // power pass addressing
  wire [10:0] pass_bin = fft_cycle_q[11:1];
  wire [10:0] pass_read_bin = pass_bin - PASS_READ_LAG[11:1];
  wire [10:0] pass_write_bin = pass_bin - PASS_WRITE_LAG[11:1];
  wire pass_smp_read = (fft_state_q == ST_POWER) && !fft_cycle_q[0] && (pass_bin < PASS_BINS);
  wire pass_pwr_read = (fft_state_q == ST_POWER) && !fft_cycle_q[0] &&
      (fft_cycle_q >= PASS_READ_LAG) && (pass_read_bin < PASS_BINS);
  wire pass_pwr_write = (fft_state_q == ST_POWER) && fft_cycle_q[0] &&
      (fft_cycle_q >= PASS_WRITE_LAG) && (pass_write_bin < PASS_BINS);

  // bin k = pass index - 412, stored at bit-reversed address
  wire [AW-1:0] pass_bin_k = pass_bin[AW-1:0] - 10'd412;
  wire [AW-1:0] pass_bin_rev;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < AW; bit_index = bit_index + 1) begin : g_bitrev
      assign pass_bin_rev[bit_index] = pass_bin_k[AW-1-bit_index];
    end
  endgenerate

  // datapath registers, declared ahead of the RAM command stage
  reg  [     DW-1:0] dp_sum_re_q;
  reg  [     DW-1:0] dp_sum_im_q;
  reg  [     DW-1:0] dp_sum_re_d_q;
  reg  [     DW-1:0] dp_sum_im_d_q;
  reg  [     DW-1:0] dp_re_q;
  wire [     DW-1:0] dp_im_round;
  reg  [        1:0] ram_slot_q;
  reg                ram_parity_q;
  reg  [POWER_W-1:0] pwr_old_q;
  wire [POWER_W-1:0] pass_sum;

  // sample RAM commands, registered
  reg                smp_ce_q;
  reg                smp_we_q;
  reg  [     AW-1:0] smp_addr_q;
  reg  [       31:0] smp_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_ce_q    <= 1'b0;
      smp_we_q    <= 1'b0;
      smp_addr_q  <= {AW{1'b0}};
      smp_wdata_q <= 32'd0;
    end else begin
      smp_ce_q   <= !abort && (bfly_read || bfly_write || pass_smp_read);
      smp_we_q   <= !abort && bfly_write;
      smp_addr_q <= (fft_state_q == ST_POWER) ? pass_bin_rev : bfly_addr;
      if (bfly_write && !bfly_slot[0]) begin
        smp_wdata_q <= {dp_sum_re_d_q, dp_sum_im_d_q};
      end else if (bfly_write) begin
        smp_wdata_q <= {dp_re_q, dp_im_round};
      end
    end
  end

  assign smp_ce = smp_ce_q;
  assign smp_we = smp_we_q;
  assign smp_addr = smp_addr_q;
  assign smp_wdata = smp_wdata_q;

  // power RAM commands, registered
  reg                pwr_ce_q;
  reg                pwr_we_q;
  reg  [     AW-1:0] pwr_addr_q;
  reg  [POWER_W-1:0] pwr_wdata_q;
  wire [POWER_W-1:0] pwr_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_ce_q    <= 1'b0;
      pwr_we_q    <= 1'b0;
      pwr_addr_q  <= {AW{1'b0}};
      pwr_wdata_q <= {POWER_W{1'b0}};
    end else begin
      pwr_ce_q   <= !abort && (pass_pwr_read || pass_pwr_write);
      pwr_we_q   <= !abort && pass_pwr_write;
      pwr_addr_q <= pass_pwr_write ? pass_write_bin[AW-1:0] : pass_read_bin[AW-1:0];
      if (pass_pwr_write) begin
        pwr_wdata_q <= pass_sum;
      end
    end
  end

  rbx_ram_sp #(
      .DEPTH(RBX_ACQ_POINTS),
      .WIDTH(POWER_W)
  ) u_power_ram (
      .clk  (clk),
      .ce   (pwr_ce_q),
      .we   (pwr_we_q),
      .addr (pwr_addr_q),
      .wdata(pwr_wdata_q),
      .rdata(pwr_rdata)
  );

  // bin stream to the peak finder
  reg               bin_valid_q;
  reg [     AW-1:0] bin_index_q;
  reg [POWER_W-1:0] bin_power_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_valid_q <= 1'b0;
      bin_index_q <= {AW{1'b0}};
      bin_power_q <= {POWER_W{1'b0}};
    end else begin
      bin_valid_q <= !abort && pass_pwr_write && fft_last_q;
      if (pass_pwr_write) begin
        bin_index_q <= pass_write_bin[AW-1:0] - 10'd412;
        bin_power_q <= pass_sum;
      end
    end
  end

  assign bin_valid = bin_valid_q;
  assign bin_index = bin_index_q;
  assign bin_power = bin_power_q;

  // RAM-side slot, one clock behind the command counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_slot_q   <= 2'd0;
      ram_parity_q <= 1'b0;
    end else begin
      ram_slot_q   <= bfly_slot;
      ram_parity_q <= fft_cycle_q[0];
    end
  end

  // twiddle lookup, quarter wave
  wire [15:0] tw_cos;
  wire [15:0] tw_sin;
  reg         tw_quadrant_q;

  rbx_acq_twiddle u_twiddle (
      .clk  (clk),
      .addr (bfly_twiddle[7:0]),
      .cos_q(tw_cos),
      .sin_q(tw_sin)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_quadrant_q <= 1'b0;
    end else begin
      tw_quadrant_q <= bfly_twiddle[8];
    end
  end

  // W = exp(-j 2 pi t / 1024), the second quarter turned by -90 degrees
  wire signed [DW-1:0] tw_re = tw_quadrant_q ? -$signed(tw_sin) : $signed(tw_cos);
  wire signed [DW-1:0] tw_im = tw_quadrant_q ? -$signed(tw_cos) : -$signed(tw_sin);

  // Butterfly schedule in RAM clocks: a arrives in slot 1 and b in slot 2, the products run in slots
  // 3, 0, 1 and 2 of the next period, and a' and b' are written two periods after their reads.
  reg signed [DW-1:0] dp_a_re_q;
  reg signed [DW-1:0] dp_a_im_q;
  reg signed [DIFF_W-1:0] dp_diff_re_q;
  reg signed [DIFF_W-1:0] dp_diff_im_q;
  reg signed [DW-1:0] dp_w_re_q;
  reg signed [DW-1:0] dp_w_im_q;

  wire signed [DW-1:0] dp_b_re = smp_rdata[31:16];
  wire signed [DW-1:0] dp_b_im = smp_rdata[15:0];
  wire signed [DIFF_W-1:0] dp_add_re = {dp_a_re_q[DW-1], dp_a_re_q} + {dp_b_re[DW-1], dp_b_re};
  wire signed [DIFF_W-1:0] dp_add_im = {dp_a_im_q[DW-1], dp_a_im_q} + {dp_b_im[DW-1], dp_b_im};

  // (a + b) / 2, round half to even
  wire [DW-1:0] dp_half_re = dp_add_re[DIFF_W-1:1] + {{(DW - 1) {1'b0}}, dp_add_re[0] & dp_add_re[1]};
  wire [DW-1:0] dp_half_im = dp_add_im[DIFF_W-1:1] + {{(DW - 1) {1'b0}}, dp_add_im[0] & dp_add_im[1]};

  // butterfly sum and difference
  always @(posedge clk) begin
    if (ram_slot_q == 2'd1) begin
      dp_a_re_q <= dp_b_re;
      dp_a_im_q <= dp_b_im;
    end
    if (ram_slot_q == 2'd2) begin
      dp_diff_re_q <= {dp_a_re_q[DW-1], dp_a_re_q} - {dp_b_re[DW-1], dp_b_re};
      dp_diff_im_q <= {dp_a_im_q[DW-1], dp_a_im_q} - {dp_b_im[DW-1], dp_b_im};
      dp_sum_re_q  <= dp_half_re;
      dp_sum_im_q  <= dp_half_im;
      dp_w_re_q    <= tw_re;
      dp_w_im_q    <= tw_im;
    end
    if (ram_slot_q == 2'd1) begin
      dp_sum_re_d_q <= dp_sum_re_q;
      dp_sum_im_d_q <= dp_sum_im_q;
    end
  end

  // shared multiplier operands
  reg signed [DIFF_W-1:0] mul_a;
  reg signed [DW-1:0] mul_b;
  reg signed [DW-1:0] pass_re_q;
  reg signed [DW-1:0] pass_im_q;
  wire signed [PROD_W-1:0] mul_p;

  always @(*) begin
    if (fft_state_q == ST_POWER) begin
      if (!ram_parity_q) begin
        mul_a = {pass_re_q[DW-1], pass_re_q};
        mul_b = pass_re_q;
      end else begin
        mul_a = {pass_im_q[DW-1], pass_im_q};
        mul_b = pass_im_q;
      end
    end else begin
      case (ram_slot_q)
        2'd3: begin
          mul_a = dp_diff_re_q;
          mul_b = dp_w_re_q;
        end
        2'd0: begin
          mul_a = dp_diff_im_q;
          mul_b = dp_w_im_q;
        end
        2'd1: begin
          mul_a = dp_diff_re_q;
          mul_b = dp_w_im_q;
        end
        default: begin
          mul_a = dp_diff_im_q;
          mul_b = dp_w_re_q;
        end
      endcase
    end
  end

  rbx_mul #(
      .A_W   (DIFF_W),
      .B_W   (DW),
      .STAGES(MUL_STAGES)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        (mul_a),
      .b        (mul_b),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p        (mul_p)
  );

  // complex product: re = dr*wr - di*wi, im = dr*wi + di*wr
  reg signed [PROD_W-1:0] dp_p0_q;
  reg signed [PROD_W-1:0] dp_p2_q;
  // verilator lint_off UNUSEDSIGNAL
  // the two top bits only repeat the sign, because |diff * W| < 2^31
  reg signed [SUM_W-1:0] dp_re_full_q;
  reg signed [SUM_W-1:0] dp_im_full_q;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [SUM_W-1:0] mul_p_ext = {mul_p[PROD_W-1], mul_p};

  // drop 16 bits (twiddle scale and the stage halving), round half to even
  wire dp_re_up = dp_re_full_q[15] & ((|dp_re_full_q[14:0]) | dp_re_full_q[16]);
  wire dp_im_up = dp_im_full_q[15] & ((|dp_im_full_q[14:0]) | dp_im_full_q[16]);

  assign dp_im_round = dp_im_full_q[16+DW-1:16] + {{(DW - 1) {1'b0}}, dp_im_up};

  always @(posedge clk) begin
    case (ram_slot_q)
      2'd2: dp_p0_q <= mul_p;
      2'd3: dp_re_full_q <= {dp_p0_q[PROD_W-1], dp_p0_q} - mul_p_ext;
      2'd0: begin
        dp_p2_q <= mul_p;
        dp_re_q <= dp_re_full_q[16+DW-1:16] + {{(DW - 1) {1'b0}}, dp_re_up};
      end
      default: dp_im_full_q <= {dp_p2_q[PROD_W-1], dp_p2_q} + mul_p_ext;
    endcase
  end

  // power pass: |X|^2 / 4 added into the power RAM
  reg [MAG_W-1:0] pass_sq_q;
  reg [MAG_W-1:0] pass_mag_q;
  wire [MAG_W-1:0] pass_mag_sum = pass_sq_q + mul_p[MAG_W-1:0];
  wire pass_mag_up = pass_mag_q[1] & (pass_mag_q[0] | pass_mag_q[2]);
  wire [POWER_W-1:0] pass_quarter = {3'd0, pass_mag_q[MAG_W-1:2]} + {{(POWER_W - 1) {1'b0}}, pass_mag_up};

  // The power RAM output is registered before the add, because the macro's clock-to-output time
  // leaves too little of the period for a 32-bit adder behind it.
  assign pass_sum = (fft_first_q ? {POWER_W{1'b0}} : pwr_old_q) + pass_quarter;

  always @(posedge clk) begin
    if (ram_parity_q) begin
      pass_re_q <= smp_rdata[31:16];
      pass_im_q <= smp_rdata[15:0];
      pass_sq_q <= mul_p[MAG_W-1:0];
      pwr_old_q <= pwr_rdata;
    end else begin
      pass_mag_q <= pass_mag_sum;
    end
  end

endmodule
