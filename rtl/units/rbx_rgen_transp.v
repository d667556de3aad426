// Transparent turnaround: phase of the wipe-off output, filtered, scaled and sent on at 64 MHz
//
// The wipe-off I/Q is interpolated by 4 in two halfbands, and a pipelined CORDIC takes the angle
// at 32 Msps, where a chip edge is no longer drawn toward the nearest 8 Msps sample. Two halfbands
// bring the phase back to 8 Msps. A 47-tap symmetric FIR, run on three multipliers over the eight
// clocks of a sample, limits it to the ranging band and undoes the droop of the sixth-order CIC
// that interpolates it by 8 after the gain. Every step has a fixed latency, so the delay from
// wo_valid to rng_data never moves. Samples taken without carrier lock enter the FIR as zero, and
// the output is muted while their gate is low.
module rbx_rgen_transp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire [15:0] gain,
    input  wire        cpll_lock,
    input  wire        wo_valid,
    input  wire [15:0] wo_i,
    input  wire [15:0] wo_q,
    output wire [11:0] rng_data,
    output wire        rng_enable,
    output wire        evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include defines more names than this module uses
  `include "rbx_rgen_regs.vh"
  `include "rbx_rgen_hb_coef.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PH_W = RBX_RGEN_T_PHASE_W;
  localparam integer TAPS = RBX_RGEN_T_TAPS;
  localparam integer CENTER = (TAPS - 1) / 2;
  localparam integer SLOTS = 8;
  localparam integer NMUL = 3;
  localparam integer PRE_W = PH_W + 1;
  localparam integer COEF_W = RBX_RGEN_T_COEF_W;
  localparam integer PROD_W = PRE_W + COEF_W;
  localparam integer ACC_W = PROD_W + 5;
  localparam integer FIR_DROP = RBX_RGEN_T_COEF_FRAC - RBX_RGEN_T_FIR_FRAC;
  localparam integer FIR_W = PH_W + 3 + RBX_RGEN_T_FIR_FRAC;
  localparam integer GAIN_PROD_W = FIR_W + RBX_RGEN_GAIN_W + 1;
  localparam integer CIC_IN_W = RBX_RGEN_T_CIC_IN_W;
  localparam integer ORDER = RBX_RGEN_T_CIC_ORDER;
  localparam integer CIC_GROWTH = RBX_RGEN_T_CIC_RATE_LOG2 * (ORDER - 1);
  localparam integer CIC_W = CIC_IN_W + CIC_GROWTH;
  localparam integer OUT_DROP = CIC_GROWTH + RBX_RGEN_T_CIC_GUARD;
  localparam integer CORDIC_LAT = RBX_RGEN_T_CORDIC_ITER + 2;
  localparam integer UP1_W = RBX_RGEN_T_UP1_W;
  localparam integer UP2_W = RBX_RGEN_T_UP2_W;
  localparam integer DOWN1_W = RBX_RGEN_T_DOWN1_W;
  localparam integer GATE_N = RBX_RGEN_T_LAT - 2;
  localparam integer SCALED_W = GAIN_PROD_W - RBX_RGEN_T_GAIN_SHIFT;
  localparam [31:0] CIC_LIMIT_VALUE = RBX_RGEN_FULL * (1 << RBX_RGEN_T_CIC_GUARD);
  localparam signed [SCALED_W-1:0] CIC_LIMIT = CIC_LIMIT_VALUE[SCALED_W-1:0];

  // interpolation by 4
  wire up1_valid;
  wire signed [UP1_W-1:0] up1_i;
  wire signed [UP1_W-1:0] up1_q;
  wire up2_valid;
  wire signed [UP2_W-1:0] up2_i;
  wire signed [UP2_W-1:0] up2_q;

  rbx_rgen_hb #(
      .INTERP  (1),
      .COUNT   (RBX_RGEN_T_UP1_COUNT),
      .IN_W    (16),
      .OUT_W   (UP1_W),
      .OUT_FRAC(RBX_RGEN_T_UP1_FRAC),
      .COEF_W  (RBX_RGEN_T_HB_COEF_W),
      .COEF_FRAC(RBX_RGEN_T_HB_COEF_FRAC),
      .COEFS   (RBX_RGEN_T_UP1_COEFS)
  ) u_up1_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (wo_valid),
      .in_data  (wo_i),
      .out_valid(up1_valid),
      .out_data (up1_i)
  );

  // verilator lint_off PINCONNECTEMPTY
  // the I rail's valid serves both rails
  rbx_rgen_hb #(
      .INTERP  (1),
      .COUNT   (RBX_RGEN_T_UP1_COUNT),
      .IN_W    (16),
      .OUT_W   (UP1_W),
      .OUT_FRAC(RBX_RGEN_T_UP1_FRAC),
      .COEF_W  (RBX_RGEN_T_HB_COEF_W),
      .COEF_FRAC(RBX_RGEN_T_HB_COEF_FRAC),
      .COEFS   (RBX_RGEN_T_UP1_COEFS)
  ) u_up1_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (wo_valid),
      .in_data  (wo_q),
      .out_valid(),
      .out_data (up1_q)
  );
  // verilator lint_on PINCONNECTEMPTY

  rbx_rgen_hb #(
      .INTERP  (1),
      .COUNT   (RBX_RGEN_T_UP2_COUNT),
      .IN_W    (UP1_W),
      .OUT_W   (UP2_W),
      .OUT_FRAC(RBX_RGEN_T_UP2_FRAC),
      .COEF_W  (RBX_RGEN_T_HB_COEF_W),
      .COEF_FRAC(RBX_RGEN_T_HB_COEF_FRAC),
      .COEFS   (RBX_RGEN_T_UP2_COEFS)
  ) u_up2_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (up1_valid),
      .in_data  (up1_i),
      .out_valid(up2_valid),
      .out_data (up2_i)
  );

  // verilator lint_off PINCONNECTEMPTY
  // the I rail's valid serves both rails
  rbx_rgen_hb #(
      .INTERP  (1),
      .COUNT   (RBX_RGEN_T_UP2_COUNT),
      .IN_W    (UP1_W),
      .OUT_W   (UP2_W),
      .OUT_FRAC(RBX_RGEN_T_UP2_FRAC),
      .COEF_W  (RBX_RGEN_T_HB_COEF_W),
      .COEF_FRAC(RBX_RGEN_T_HB_COEF_FRAC),
      .COEFS   (RBX_RGEN_T_UP2_COEFS)
  ) u_up2_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (up1_valid),
      .in_data  (up1_q),
      .out_valid(),
      .out_data (up2_q)
  );
  // verilator lint_on PINCONNECTEMPTY

  // angles at 32 Msps, one CORDIC stage a clock
  wire tr_angle_done;
  wire [PH_W-1:0] tr_angle;

  rbx_cordic #(
      .IN_W   (UP2_W),
      .PHASE_W(PH_W),
      .ITER   (RBX_RGEN_T_CORDIC_ITER)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (up2_valid),
      .x        (up2_i),
      .y        (up2_q),
      .out_valid(tr_angle_done),
      .phase    (tr_angle)
  );

  // An angle counts only if the unit was enabled for its whole time in the CORDIC. A vector still
  // in flight across a short disable would otherwise shift the decimators by one sample.
  reg [CORDIC_LAT-1:0] tr_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_live_q <= {CORDIC_LAT{1'b0}};
    end else begin
      tr_live_q <= {tr_live_q[CORDIC_LAT-2:0], enable};
    end
  end

  wire tr_angle_valid = tr_angle_done && (&tr_live_q);

  // decimation by 4
  wire down1_valid;
  wire signed [DOWN1_W-1:0] down1_phase;
  wire phase_valid;
  wire [PH_W-1:0] phase;

  rbx_rgen_hb #(
      .INTERP  (0),
      .COUNT   (RBX_RGEN_T_DOWN1_COUNT),
      .IN_W    (PH_W),
      .OUT_W   (DOWN1_W),
      .OUT_FRAC(RBX_RGEN_T_DOWN1_FRAC),
      .COEF_W  (RBX_RGEN_T_HB_COEF_W),
      .COEF_FRAC(RBX_RGEN_T_HB_COEF_FRAC),
      .COEFS   (RBX_RGEN_T_DOWN1_COEFS)
  ) u_down1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (tr_angle_valid),
      .in_data  (tr_angle),
      .out_valid(down1_valid),
      .out_data (down1_phase)
  );

  rbx_rgen_hb #(
      .INTERP  (0),
      .COUNT   (RBX_RGEN_T_DOWN2_COUNT),
      .IN_W    (DOWN1_W),
      .OUT_W   (PH_W),
      .OUT_FRAC(RBX_RGEN_T_DOWN2_FRAC),
      .COEF_W  (RBX_RGEN_T_HB_COEF_W),
      .COEF_FRAC(RBX_RGEN_T_HB_COEF_FRAC),
      .COEFS   (RBX_RGEN_T_DOWN2_COEFS)
  ) u_down2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (down1_valid),
      .in_data  (down1_phase),
      .out_valid(phase_valid),
      .out_data (phase)
  );

  // Gate of each sample, taken with it and delayed to the FIR input and to the output. The gate
  // opens only after GATE_HOLD locked samples in a row, because a phase that reaches the FIR also
  // carries the samples before it through the halfbands, and an unlocked carrier spins the angle
  // through its wrap.
  localparam integer HOLD = RBX_RGEN_T_GATE_HOLD;
  localparam integer HOLD_W = $clog2(HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_FULL = HOLD[HOLD_W-1:0];

  reg [HOLD_W-1:0] tr_locked_q;
  reg tr_gate_s_q;
  reg [GATE_N-1:0] tr_gate_dl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_locked_q  <= {HOLD_W{1'b0}};
      tr_gate_s_q  <= 1'b0;
      tr_gate_dl_q <= {GATE_N{1'b0}};
    end else if (!enable) begin
      tr_locked_q  <= {HOLD_W{1'b0}};
      tr_gate_s_q  <= 1'b0;
      tr_gate_dl_q <= {GATE_N{1'b0}};
    end else begin
      if (wo_valid) begin
        tr_gate_s_q <= cpll_lock && tr_locked_q == HOLD_FULL;
        if (!cpll_lock) tr_locked_q <= {HOLD_W{1'b0}};
        else if (tr_locked_q != HOLD_FULL) tr_locked_q <= tr_locked_q + 1'b1;
      end
      tr_gate_dl_q <= {tr_gate_dl_q[GATE_N-2:0], tr_gate_s_q};
    end
  end

  wire tr_gate_fir = tr_gate_dl_q[RBX_RGEN_T_FRONT_LAT-2];
  wire tr_gate_out = tr_gate_dl_q[GATE_N-1];

  // FIR delay line
  reg signed [PH_W-1:0] tr_tap_q[0:TAPS-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < TAPS; k = k + 1) tr_tap_q[k] <= {PH_W{1'b0}};
    end else if (!enable) begin
      for (k = 0; k < TAPS; k = k + 1) tr_tap_q[k] <= {PH_W{1'b0}};
    end else if (phase_valid) begin
      tr_tap_q[0] <= tr_gate_fir ? phase : {PH_W{1'b0}};
      for (k = 1; k < TAPS; k = k + 1) tr_tap_q[k] <= tr_tap_q[k-1];
    end
  end

  // slot schedule: multiplier m takes coefficient 8m + slot in slot clock 0 to 7
  reg [2:0] tr_slot_q;
  reg tr_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_slot_q <= 3'd0;
      tr_busy_q <= 1'b0;
    end else if (phase_valid) begin
      tr_slot_q <= 3'd0;
      tr_busy_q <= 1'b1;
    end else if (tr_busy_q) begin
      tr_slot_q <= tr_slot_q + 3'd1;
      if (tr_slot_q == 3'd7) tr_busy_q <= 1'b0;
    end
  end

  // pre-added pairs and products
  // verilator lint_off UNUSEDSIGNAL
  // the three multipliers run in step, so the first one's valid serves all
  wire [NMUL-1:0] tr_prod_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [PROD_W*NMUL-1:0] tr_prod;

  genvar m;
  generate
    for (m = 0; m < NMUL; m = m + 1) begin : g_mac
      localparam [31:0] BASE_VALUE = SLOTS * m;
      localparam [4:0] BASE = BASE_VALUE[4:0];
      wire [4:0] tr_index = BASE + {2'd0, tr_slot_q};
      wire signed [COEF_W-1:0] tr_coef;
      reg signed [PH_W-1:0] tr_near;
      reg signed [PH_W-1:0] tr_far;
      integer j;

      always @(*) begin
        tr_near = {PH_W{1'b0}};
        tr_far  = {PH_W{1'b0}};
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (tr_slot_q == j[2:0]) begin
            tr_near = tr_tap_q[SLOTS*m+j];
            tr_far  = (SLOTS * m + j == CENTER) ? {PH_W{1'b0}} : tr_tap_q[TAPS-1-SLOTS*m-j];
          end
        end
      end

      wire signed [PRE_W-1:0] tr_pair = {tr_near[PH_W-1], tr_near} + {tr_far[PH_W-1], tr_far};

      rbx_rgen_fir_rom u_rom (
          .index(tr_index),
          .coef (tr_coef)
      );

      rbx_mul #(
          .A_W   (PRE_W),
          .B_W   (COEF_W),
          .STAGES(3)
      ) u_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (tr_busy_q),
          .a        (tr_pair),
          .b        (tr_coef),
          .out_valid(tr_prod_valid[m]),
          .p        (tr_prod[PROD_W*m+:PROD_W])
      );
    end
  endgenerate

  // accumulate the eight slots; the slot number is delayed along with the products
  wire [ACC_W-1:0] tr_prod_0 = {{5{tr_prod[PROD_W-1]}}, tr_prod[0+:PROD_W]};
  wire [ACC_W-1:0] tr_prod_1 = {{5{tr_prod[2*PROD_W-1]}}, tr_prod[PROD_W+:PROD_W]};
  wire [ACC_W-1:0] tr_prod_2 = {{5{tr_prod[3*PROD_W-1]}}, tr_prod[2*PROD_W+:PROD_W]};
  reg [8:0] tr_slot_d;
  wire [2:0] tr_prod_slot = tr_slot_d[8:6];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_slot_d <= 9'd0;
    end else begin
      tr_slot_d <= {tr_slot_d[5:0], tr_slot_q};
    end
  end

  // Accumulate in two halves. The carries out of the low half enter the high half one clock later,
  // and the last of them is added with the rounding constant below, where it costs no adder.
  localparam integer ACC_LO_W = ACC_W / 2;
  localparam integer ACC_HI_W = ACC_W - ACC_LO_W;

  reg [ACC_LO_W-1:0] tr_acc_lo_q;
  reg [ACC_HI_W-1:0] tr_acc_hi_q;
  reg [1:0] tr_carry_q;
  reg tr_acc_done_q;
  wire tr_acc_keep = tr_prod_slot != 3'd0;
  wire [ACC_LO_W+1:0] tr_sum_lo = {2'b00, tr_prod_0[ACC_LO_W-1:0]} +
      {2'b00, tr_prod_1[ACC_LO_W-1:0]} + {2'b00, tr_prod_2[ACC_LO_W-1:0]} +
      (tr_acc_keep ? {2'b00, tr_acc_lo_q} : {(ACC_LO_W + 2) {1'b0}});
  wire [ACC_HI_W-1:0] tr_sum_hi = tr_prod_0[ACC_W-1:ACC_LO_W] + tr_prod_1[ACC_W-1:ACC_LO_W] +
      tr_prod_2[ACC_W-1:ACC_LO_W] + (tr_acc_keep ? tr_acc_hi_q : {ACC_HI_W{1'b0}}) +
      (tr_acc_keep ? {{(ACC_HI_W - 2) {1'b0}}, tr_carry_q} : {ACC_HI_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_acc_lo_q <= {ACC_LO_W{1'b0}};
      tr_acc_hi_q <= {ACC_HI_W{1'b0}};
      tr_carry_q <= 2'b00;
      tr_acc_done_q <= 1'b0;
    end else if (!enable) begin
      tr_acc_lo_q <= {ACC_LO_W{1'b0}};
      tr_acc_hi_q <= {ACC_HI_W{1'b0}};
      tr_carry_q <= 2'b00;
      tr_acc_done_q <= 1'b0;
    end else begin
      tr_acc_done_q <= tr_prod_valid[0] && tr_prod_slot == 3'd7;
      if (tr_prod_valid[0]) begin
        tr_acc_lo_q <= tr_sum_lo[ACC_LO_W-1:0];
        tr_acc_hi_q <= tr_sum_hi;
        tr_carry_q  <= tr_sum_lo[ACC_LO_W+1:ACC_LO_W];
      end
    end
  end

  // FIR output to 2 fraction bits, half to even. The pending carries sit above the rounding
  // constant, so both go in one operand.
  wire signed [ACC_W-1:0] tr_acc_q = {tr_acc_hi_q, tr_acc_lo_q};
  wire [ACC_W-1:0] tr_round_add = {
    {(ACC_HI_W - 2) {1'b0}},
    tr_carry_q,
    {(ACC_LO_W - FIR_DROP) {1'b0}},
    1'b0,
    {(FIR_DROP - 1) {1'b1}}
  };
  // verilator lint_off UNUSEDSIGNAL
  // the bits below the rounding point are dropped
  wire signed [ACC_W-1:0] tr_acc_round = tr_acc_q + $signed(
      tr_round_add
  ) + $signed(
      {{(ACC_W - 1) {1'b0}}, tr_acc_q[FIR_DROP]}
  );
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // the sum is bounded by 3.2 times the largest phase, so the top bits only repeat the sign
  wire signed [ACC_W-FIR_DROP-1:0] tr_fir_full = tr_acc_round[ACC_W-1:FIR_DROP];
  // verilator lint_on UNUSEDSIGNAL
  wire signed [FIR_W-1:0] tr_fir = tr_fir_full[FIR_W-1:0];

  // gain
  wire tr_gain_valid;
  wire signed [GAIN_PROD_W-1:0] tr_gain_prod;

  rbx_mul #(
      .A_W   (FIR_W),
      .B_W   (RBX_RGEN_GAIN_W + 1),
      .STAGES(3)
  ) u_gain_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tr_acc_done_q),
      .a        (tr_fir),
      .b        ({1'b0, gain}),
      .out_valid(tr_gain_valid),
      .p        (tr_gain_prod)
  );

  // scale to rng_data with four guard bits, half to even, then saturate
  localparam integer GS = RBX_RGEN_T_GAIN_SHIFT;
  // verilator lint_off UNUSEDSIGNAL
  // the bits below the rounding point are dropped
  wire signed [GAIN_PROD_W-1:0] tr_gain_round = tr_gain_prod + $signed(
      {{(GAIN_PROD_W - GS) {1'b0}}, 1'b0, {(GS - 1) {1'b1}}}
  ) + $signed(
      {{(GAIN_PROD_W - 1) {1'b0}}, tr_gain_prod[GS]}
  );
  // verilator lint_on UNUSEDSIGNAL
  wire signed [SCALED_W-1:0] tr_scaled = tr_gain_round[GAIN_PROD_W-1:GS];
  wire tr_scaled_hi = tr_scaled > CIC_LIMIT;
  wire tr_scaled_lo = tr_scaled < -CIC_LIMIT;
  reg signed [CIC_IN_W-1:0] tr_cic_in_q;
  reg tr_cic_valid_q;
  reg tr_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_cic_in_q <= {CIC_IN_W{1'b0}};
      tr_cic_valid_q <= 1'b0;
      tr_sat_q <= 1'b0;
    end else if (!enable) begin
      tr_cic_in_q <= {CIC_IN_W{1'b0}};
      tr_cic_valid_q <= 1'b0;
      tr_sat_q <= 1'b0;
    end else begin
      tr_cic_valid_q <= tr_gain_valid;
      tr_sat_q <= tr_gain_valid & (tr_scaled_hi | tr_scaled_lo);
      if (tr_gain_valid) begin
        if (tr_scaled_hi) tr_cic_in_q <= CIC_LIMIT[CIC_IN_W-1:0];
        else if (tr_scaled_lo) tr_cic_in_q <= -CIC_LIMIT[CIC_IN_W-1:0];
        else tr_cic_in_q <= tr_scaled[CIC_IN_W-1:0];
      end
    end
  end

  // CIC combs, one a clock at the sample rate; all CIC sums wrap, which is exact because the
  // output fits in CIC_W bits
  reg signed [CIC_W-1:0] tr_comb_q[0:ORDER-1];
  reg signed [CIC_W-1:0] tr_comb_last_q[0:ORDER-1];
  reg [ORDER-1:0] tr_comb_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_comb_valid_q <= {ORDER{1'b0}};
    end else if (!enable) begin
      tr_comb_valid_q <= {ORDER{1'b0}};
    end else begin
      tr_comb_valid_q <= {tr_comb_valid_q[ORDER-2:0], tr_cic_valid_q};
    end
  end

  wire signed [CIC_W-1:0] tr_cic_in_ext = {{CIC_GROWTH{tr_cic_in_q[CIC_IN_W-1]}}, tr_cic_in_q};

  genvar c;
  generate
    for (c = 0; c < ORDER; c = c + 1) begin : g_comb
      wire signed [CIC_W-1:0] tr_comb_in = (c == 0) ? tr_cic_in_ext : tr_comb_q[(c>0)?c-1 : 0];
      wire tr_comb_take = (c == 0) ? tr_cic_valid_q : tr_comb_valid_q[(c>0)?c-1 : 0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tr_comb_q[c] <= {CIC_W{1'b0}};
          tr_comb_last_q[c] <= {CIC_W{1'b0}};
        end else if (!enable) begin
          tr_comb_q[c] <= {CIC_W{1'b0}};
          tr_comb_last_q[c] <= {CIC_W{1'b0}};
        end else if (tr_comb_take) begin
          tr_comb_q[c] <= tr_comb_in - tr_comb_last_q[c];
          tr_comb_last_q[c] <= tr_comb_in;
        end
      end
    end
  endgenerate

  // zero-stuffed to 64 MHz, then integrators
  wire signed [CIC_W-1:0] tr_stuffed = tr_comb_valid_q[ORDER-1] ? tr_comb_q[ORDER-1] : {CIC_W{1'b0}};
  reg signed [CIC_W-1:0] tr_integ_q[0:ORDER-1];

  generate
    for (c = 0; c < ORDER; c = c + 1) begin : g_integ
      wire signed [CIC_W-1:0] tr_integ_in = (c == 0) ? tr_stuffed : tr_integ_q[(c>0)?c-1 : 0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tr_integ_q[c] <= {CIC_W{1'b0}};
        end else if (!enable) begin
          tr_integ_q[c] <= {CIC_W{1'b0}};
        end else begin
          tr_integ_q[c] <= tr_integ_q[c] + tr_integ_in;
        end
      end
    end
  endgenerate

  // output, half to even, muted by the gate
  wire signed [CIC_W-1:0] tr_integ_last = tr_integ_q[ORDER-1];
  // verilator lint_off UNUSEDSIGNAL
  // the bits below the rounding point are dropped
  wire signed [CIC_W-1:0] tr_out_round = tr_integ_last + $signed(
      {{(CIC_W - OUT_DROP) {1'b0}}, 1'b0, {(OUT_DROP - 1) {1'b1}}}
  ) + $signed(
      {{(CIC_W - 1) {1'b0}}, tr_integ_last[OUT_DROP]}
  );
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // the output is bounded by the CIC input limit, so the top bits only repeat the sign
  wire signed [CIC_W-OUT_DROP-1:0] tr_out_full = tr_out_round[CIC_W-1:OUT_DROP];
  // verilator lint_on UNUSEDSIGNAL
  reg [11:0] tr_rng_q;
  reg tr_rng_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_rng_q <= 12'd0;
      tr_rng_en_q <= 1'b0;
    end else begin
      tr_rng_en_q <= tr_gate_out & enable;
      tr_rng_q <= (tr_gate_out & enable) ? tr_out_full[11:0] : 12'd0;
    end
  end

  assign rng_data = tr_rng_q;
  assign rng_enable = tr_rng_en_q;
  assign evt_sat = tr_sat_q;

endmodule
