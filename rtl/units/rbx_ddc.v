// Digital downconverter: 64 Msps real IF to 8 Msps complex, and the 500 ksps acquisition branch
//
// The registered ADC sample loses its leaky-mean DC estimate, is mixed down by fs/4 with the
// sequences 1,0,-1,0 and 0,-1,0,1, and decimated by a CIC5 (by 2) and two halfbands (by 2 each).
// The acquisition branch takes the AGC output through a CIC4 (by 8) and a third halfband. The mixer
// and the main chain are phased by strobe_phase, which the block counts once from the core reset, so
// every DDC of the block decimates on the same clocks. The strobes run whatever the configuration, and
// a disabled unit feeds zeros and outputs zeros.
module rbx_ddc #(
    parameter integer NCFG  = 2,
    parameter integer NSTAT = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire [         2:0] strobe_phase,
    input  wire [        13:0] adc_data,
    input  wire                agc_valid,
    input  wire [        15:0] agc_i,
    input  wire [        15:0] agc_q,
    output wire                ddc_valid,
    output wire [        15:0] ddc_i,
    output wire [        15:0] ddc_q,
    output wire                ddc_fullscale,
    output wire                acq_valid,
    output wire [        15:0] acq_i,
    output wire [        15:0] acq_q,
    output wire                evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_ddc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MIX_W = RBX_ADC_W + 1;
  localparam integer DC_W = RBX_ADC_W + RBX_DDC_DC_FRAC;
  localparam [4:0] DC_FRAC_BITS = RBX_DDC_DC_FRAC[4:0];
  localparam integer HB_W = 18;
  localparam integer COUNT_W = 32;
  localparam signed [RBX_ADC_W-1:0] ADC_MAX = (1 <<< (RBX_ADC_W - 1)) - 1;
  localparam signed [RBX_ADC_W-1:0] ADC_MIN = -(1 <<< (RBX_ADC_W - 1));

  // active configuration, every sample is a boundary
  wire [32*NCFG-1:0] ddc_cfg;

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_DDC_CFG_RESET),
      .EN_BIT   (32 * RBX_DDC_W_CTRL + RBX_DDC_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (1'b1),
      .idle         (1'b0),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      // verilator lint_off PINCONNECTEMPTY
      // the unit reads its settings from the active copy alone
      .cfg_load     (),
      // verilator lint_on PINCONNECTEMPTY
      .cfg_active   (ddc_cfg)
  );

  wire ddc_en_q = ddc_cfg[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_EN];
  wire ddc_dc_en_q = ddc_cfg[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_DC_EN];
  wire [RBX_DDC_DC_SHIFT_W-1:0] ddc_dc_shift_q = ddc_cfg[32*RBX_DDC_W_DC+RBX_DDC_DC_SHIFT_LSB+:RBX_DDC_DC_SHIFT_W];

  // ADC input register and full-scale detect
  reg signed [RBX_ADC_W-1:0] ddc_adc_s0;
  reg ddc_fullscale_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_adc_s0       <= {RBX_ADC_W{1'b0}};
      ddc_fullscale_s0 <= 1'b0;
    end else begin
      ddc_adc_s0       <= adc_data;
      ddc_fullscale_s0 <= (adc_data == ADC_MAX) || (adc_data == ADC_MIN);
    end
  end

  assign ddc_fullscale = ddc_fullscale_s0 && ddc_en_q;

  // DC removal by a leaky mean, m + ((x << FRAC) - m) >>> s. We add x << (FRAC - s) and the
  // floor of -m >>> s, which is ~(m >>> s) plus one when the s bits shifted out of m are zero. That
  // is bit for bit the same sum with one carry chain in the loop instead of two. The shifted sample
  // and the mask of the shifted-out bits are registered beside the sample, so the loop starts at
  // registers. The loop takes a new SHIFT one clock after the other settings.
  reg [RBX_DDC_DC_SHIFT_W-1:0] ddc_dc_shift_s0;
  reg signed [DC_W:0] ddc_adc_step_s0;
  reg [RBX_DDC_DC_FRAC-1:0] ddc_dc_out_mask_q;
  wire signed [DC_W:0] ddc_adc_wide = {{(DC_W + 1 - RBX_ADC_W) {adc_data[RBX_ADC_W-1]}}, adc_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_dc_shift_s0   <= {RBX_DDC_DC_SHIFT_W{1'b0}};
      ddc_adc_step_s0   <= {(DC_W + 1) {1'b0}};
      ddc_dc_out_mask_q <= {RBX_DDC_DC_FRAC{1'b0}};
    end else begin
      ddc_dc_shift_s0   <= ddc_dc_shift_q;
      ddc_adc_step_s0   <= ddc_adc_wide <<< (DC_FRAC_BITS - {1'b0, ddc_dc_shift_q});
      ddc_dc_out_mask_q <= ~({RBX_DDC_DC_FRAC{1'b1}} << ddc_dc_shift_q);
    end
  end

  reg signed [DC_W-1:0] ddc_dc_q;
  wire signed [DC_W:0] ddc_dc_wide = {ddc_dc_q[DC_W-1], ddc_dc_q};
  wire signed [DC_W:0] ddc_dc_leak = ~(ddc_dc_wide >>> ddc_dc_shift_s0);
  wire ddc_dc_out_zero = ~|(ddc_dc_q[RBX_DDC_DC_FRAC-1:0] & ddc_dc_out_mask_q);
  // verilator lint_off UNUSEDSIGNAL
  // the mean moves a fraction of the way to the sample, so the sum never leaves DC_W bits
  wire signed [DC_W:0] ddc_dc_next = ddc_dc_wide + ddc_adc_step_s0 + ddc_dc_leak +
      {{DC_W{1'b0}}, ddc_dc_out_zero};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_dc_q <= {DC_W{1'b0}};
    end else if (!ddc_en_q || !ddc_dc_en_q) begin
      ddc_dc_q <= {DC_W{1'b0}};
    end else begin
      ddc_dc_q <= ddc_dc_next[DC_W-1:0];
    end
  end

  // estimate to whole LSB, convergent
  wire ddc_dc_round_up = ddc_dc_q[RBX_DDC_DC_FRAC-1] &&
      ((|ddc_dc_q[RBX_DDC_DC_FRAC-2:0]) || ddc_dc_q[RBX_DDC_DC_FRAC]);
  wire signed [MIX_W-1:0] ddc_dc_whole = {ddc_dc_q[DC_W-1], ddc_dc_q[DC_W-1:RBX_DDC_DC_FRAC]} +
      {{(MIX_W - 1) {1'b0}}, ddc_dc_round_up};

  reg signed [MIX_W-1:0] ddc_clean_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_clean_s1 <= {MIX_W{1'b0}};
    end else if (!ddc_en_q) begin
      ddc_clean_s1 <= {MIX_W{1'b0}};
    end else begin
      ddc_clean_s1 <= {ddc_adc_s0[RBX_ADC_W-1], ddc_adc_s0} - ddc_dc_whole;
    end
  end

  // fs/4 mixer
  reg signed [MIX_W-1:0] ddc_mix_i_s2;
  reg signed [MIX_W-1:0] ddc_mix_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_mix_i_s2 <= {MIX_W{1'b0}};
      ddc_mix_q_s2 <= {MIX_W{1'b0}};
    end else begin
      case (strobe_phase[1:0])
        2'd0: begin
          ddc_mix_i_s2 <= ddc_clean_s1;
          ddc_mix_q_s2 <= {MIX_W{1'b0}};
        end
        2'd1: begin
          ddc_mix_i_s2 <= {MIX_W{1'b0}};
          ddc_mix_q_s2 <= -ddc_clean_s1;
        end
        2'd2: begin
          ddc_mix_i_s2 <= -ddc_clean_s1;
          ddc_mix_q_s2 <= {MIX_W{1'b0}};
        end
        default: begin
          ddc_mix_i_s2 <= {MIX_W{1'b0}};
          ddc_mix_q_s2 <= ddc_clean_s1;
        end
      endcase
    end
  end

  // Main chain. The mixer leaves I zero on even phases and Q zero on odd ones, and each CIC is told
  // which clocks carry its live samples.
  wire                   ddc_cic_valid_i;
  wire                   ddc_cic_valid_q;
  wire signed [HB_W-1:0] ddc_cic_i;
  wire signed [HB_W-1:0] ddc_cic_q;
  wire                   ddc_cic_sat_i;
  wire                   ddc_cic_sat_q;

  rbx_ddc_cic #(
      .ORDER     (5),
      .RATE      (2),
      .IN_W      (MIX_W),
      .ACC_W     (MIX_W + 5),
      .DROP      (2),
      .OUT_W     (HB_W),
      .LIVE_PHASE(1)
  ) u_cic_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (strobe_phase[0]),
      .in_data  (ddc_mix_i_s2),
      .out_valid(ddc_cic_valid_i),
      .out_data (ddc_cic_i),
      .out_sat  (ddc_cic_sat_i)
  );

  rbx_ddc_cic #(
      .ORDER     (5),
      .RATE      (2),
      .IN_W      (MIX_W),
      .ACC_W     (MIX_W + 5),
      .DROP      (2),
      .OUT_W     (HB_W),
      .LIVE_PHASE(0)
  ) u_cic_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (!strobe_phase[0]),
      .in_data  (ddc_mix_q_s2),
      .out_valid(ddc_cic_valid_q),
      .out_data (ddc_cic_q),
      .out_sat  (ddc_cic_sat_q)
  );

  // even samples of the halfbands, at fixed strobe phases
  wire                   ddc_hb1_even = (strobe_phase[1:0] == 2'd0);
  wire                   ddc_hb2_even = (strobe_phase == 3'd2);

  wire                   ddc_hb1_valid_i;
  wire                   ddc_hb1_valid_q;
  wire signed [HB_W-1:0] ddc_hb1_i;
  wire signed [HB_W-1:0] ddc_hb1_q;
  wire                   ddc_hb1_sat_i;
  wire                   ddc_hb1_sat_q;

  rbx_ddc_hb #(
      .FILTER(1),
      .COUNT (4),
      .IN_W  (HB_W),
      .OUT_W (HB_W),
      .DROP  (17)
  ) u_hb1_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddc_cic_valid_i),
      .in_even  (ddc_hb1_even),
      .in_data  (ddc_cic_i),
      .out_valid(ddc_hb1_valid_i),
      .out_data (ddc_hb1_i),
      .out_sat  (ddc_hb1_sat_i)
  );

  rbx_ddc_hb #(
      .FILTER(1),
      .COUNT (4),
      .IN_W  (HB_W),
      .OUT_W (HB_W),
      .DROP  (17)
  ) u_hb1_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddc_cic_valid_q),
      .in_even  (ddc_hb1_even),
      .in_data  (ddc_cic_q),
      .out_valid(ddc_hb1_valid_q),
      .out_data (ddc_hb1_q),
      .out_sat  (ddc_hb1_sat_q)
  );

  wire                       ddc_hb2_valid_i;
  // verilator lint_off UNUSEDSIGNAL
  // the Q channel runs in step with I, so its strobe is not needed
  wire                       ddc_hb2_valid_q;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [RBX_IQ_W-1:0] ddc_hb2_i;
  wire signed [RBX_IQ_W-1:0] ddc_hb2_q;
  wire                       ddc_hb2_sat_i;
  wire                       ddc_hb2_sat_q;

  rbx_ddc_hb #(
      .FILTER(2),
      .COUNT (8),
      .IN_W  (HB_W),
      .OUT_W (RBX_IQ_W),
      .DROP  (18)
  ) u_hb2_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddc_hb1_valid_i),
      .in_even  (ddc_hb2_even),
      .in_data  (ddc_hb1_i),
      .out_valid(ddc_hb2_valid_i),
      .out_data (ddc_hb2_i),
      .out_sat  (ddc_hb2_sat_i)
  );

  rbx_ddc_hb #(
      .FILTER(2),
      .COUNT (8),
      .IN_W  (HB_W),
      .OUT_W (RBX_IQ_W),
      .DROP  (18)
  ) u_hb2_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddc_hb1_valid_q),
      .in_even  (ddc_hb2_even),
      .in_data  (ddc_hb1_q),
      .out_valid(ddc_hb2_valid_q),
      .out_data (ddc_hb2_q),
      .out_sat  (ddc_hb2_sat_q)
  );

  assign ddc_valid = ddc_hb2_valid_i;
  assign ddc_i = ddc_en_q ? ddc_hb2_i : {RBX_IQ_W{1'b0}};
  assign ddc_q = ddc_en_q ? ddc_hb2_q : {RBX_IQ_W{1'b0}};

  // acquisition branch
  wire signed [RBX_IQ_W-1:0] ddc_acq_in_i = ddc_en_q ? agc_i : {RBX_IQ_W{1'b0}};
  wire signed [RBX_IQ_W-1:0] ddc_acq_in_q = ddc_en_q ? agc_q : {RBX_IQ_W{1'b0}};
  wire                       ddc_cic4_valid_i;
  // verilator lint_off UNUSEDSIGNAL
  // the Q channel runs in step with I, so its strobe is not needed
  wire                       ddc_cic4_valid_q;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [    HB_W-1:0] ddc_cic4_i;
  wire signed [    HB_W-1:0] ddc_cic4_q;
  wire                       ddc_cic4_sat_i;
  wire                       ddc_cic4_sat_q;

  rbx_ddc_cic #(
      .ORDER(4),
      .RATE (8),
      .IN_W (RBX_IQ_W),
      .ACC_W(RBX_IQ_W + 12),
      .DROP (10),
      .OUT_W(HB_W)
  ) u_cic4_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (agc_valid),
      .in_data  (ddc_acq_in_i),
      .out_valid(ddc_cic4_valid_i),
      .out_data (ddc_cic4_i),
      .out_sat  (ddc_cic4_sat_i)
  );

  rbx_ddc_cic #(
      .ORDER(4),
      .RATE (8),
      .IN_W (RBX_IQ_W),
      .ACC_W(RBX_IQ_W + 12),
      .DROP (10),
      .OUT_W(HB_W)
  ) u_cic4_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (agc_valid),
      .in_data  (ddc_acq_in_q),
      .out_valid(ddc_cic4_valid_q),
      .out_data (ddc_cic4_q),
      .out_sat  (ddc_cic4_sat_q)
  );

  // the branch halfband counts its own input samples
  reg ddc_hb3_even_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_hb3_even_q <= 1'b1;
    end else if (ddc_cic4_valid_i) begin
      ddc_hb3_even_q <= !ddc_hb3_even_q;
    end
  end

  wire                       ddc_hb3_valid;
  wire signed [RBX_IQ_W-1:0] ddc_hb3_i;
  wire signed [RBX_IQ_W-1:0] ddc_hb3_q;
  wire                       ddc_hb3_sat;

  // one multiplier serves I and Q at 1 Msps
  rbx_ddc_hb #(
      .FILTER(3),
      .COUNT (12),
      .LANES (2),
      .IN_W  (HB_W),
      .OUT_W (RBX_IQ_W),
      .DROP  (19)
  ) u_hb3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddc_cic4_valid_i),
      .in_even  (ddc_hb3_even_q),
      .in_data  ({ddc_cic4_q, ddc_cic4_i}),
      .out_valid(ddc_hb3_valid),
      .out_data ({ddc_hb3_q, ddc_hb3_i}),
      .out_sat  (ddc_hb3_sat)
  );

  assign acq_valid = ddc_hb3_valid;
  assign acq_i = ddc_en_q ? ddc_hb3_i : {RBX_IQ_W{1'b0}};
  assign acq_q = ddc_en_q ? ddc_hb3_q : {RBX_IQ_W{1'b0}};

  // saturation events and counts
  wire ddc_sat_main = ddc_en_q && (ddc_cic_sat_i || ddc_cic_sat_q || ddc_hb1_sat_i ||
      ddc_hb1_sat_q || ddc_hb2_sat_i || ddc_hb2_sat_q);
  wire ddc_sat_acq = ddc_en_q && (ddc_cic4_sat_i || ddc_cic4_sat_q || ddc_hb3_sat);

  reg [COUNT_W-1:0] ddc_sat_main_count_q;
  reg [COUNT_W-1:0] ddc_sat_acq_count_q;
  reg [COUNT_W-1:0] ddc_fullscale_count_q;
  reg ddc_evt_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_sat_main_count_q  <= {COUNT_W{1'b0}};
      ddc_sat_acq_count_q   <= {COUNT_W{1'b0}};
      ddc_fullscale_count_q <= {COUNT_W{1'b0}};
      ddc_evt_sat_q         <= 1'b0;
    end else begin
      ddc_evt_sat_q <= ddc_sat_main || ddc_sat_acq;
      if (ddc_sat_main && !(&ddc_sat_main_count_q)) begin
        ddc_sat_main_count_q <= ddc_sat_main_count_q + 1'b1;
      end
      if (ddc_sat_acq && !(&ddc_sat_acq_count_q)) begin
        ddc_sat_acq_count_q <= ddc_sat_acq_count_q + 1'b1;
      end
      if (ddc_fullscale && !(&ddc_fullscale_count_q)) begin
        ddc_fullscale_count_q <= ddc_fullscale_count_q + 1'b1;
      end
    end
  end

  assign evt_sat = ddc_evt_sat_q;

  // status words
  assign stat_data[32*RBX_DDC_S_DC+:32] = {{(32 - DC_W) {ddc_dc_q[DC_W-1]}}, ddc_dc_q};
  assign stat_data[32*RBX_DDC_S_SAT_MAIN+:32] = ddc_sat_main_count_q;
  assign stat_data[32*RBX_DDC_S_SAT_ACQ+:32] = ddc_sat_acq_count_q;
  assign stat_data[32*RBX_DDC_S_FULLSCALE+:32] = ddc_fullscale_count_q;

endmodule
