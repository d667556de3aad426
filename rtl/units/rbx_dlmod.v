// Downlink phase modulator
//
// The carrier phase is the downlink NCO phase plus the fs/4 IF ramp, and the modulation phase is the
// ranging index times rng_data plus the telemetry index times the telemetry signal, both through pipelined
// multipliers with the radian-to-cycle scale folded into the index. The 42-bit sum is cut to the 20-bit
// sin/cos phase and the cosine, scaled by the amplitude register and rounded half to even, is the DAC word.
// Every clock is a commit boundary.
module rbx_dlmod #(
    parameter integer NCFG  = 8,
    parameter integer NSTAT = 2
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire [        39:0] xnco_phase,
    input  wire [        11:0] rng_data,
    input  wire                rng_enable,
    input  wire                tm_data_sync,
    output wire [        13:0] dac_data,
    output wire                tm_clk
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_dlmod_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IW = RBX_DLMOD_INDEX_W;
  localparam integer AW = RBX_DLMOD_AMPLITUDE_W;
  localparam integer PHASE_W = 42;
  localparam integer MUL_STAGES = 3;

  // index scales in 2^-42 cycle per index LSB and per unit of signal (2047 or 32767)
  localparam [19:0] RNG_SCALE = 20'd667870;
  localparam [15:0] TM_SCALE = 16'd41723;
  localparam integer RNG_GAIN_W = IW + 20;
  localparam integer TM_GAIN_W = IW + 16;
  localparam [AW-1:0] FULL_SCALE = {AW{1'b1}};

  // active configuration, every clock is a boundary
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the config words are ignored
  wire [32*NCFG-1:0] dlmod_cfg;
  // verilator lint_on UNUSEDSIGNAL

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_DLMOD_CFG_RESET),
      .EN_BIT   (32 * RBX_DLMOD_W_CTRL + RBX_DLMOD_CTRL_EN)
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
      .cfg_active   (dlmod_cfg)
  );

  wire [31:0] dlmod_ctrl = dlmod_cfg[32*RBX_DLMOD_W_CTRL+:32];
  wire dlmod_en_q = dlmod_ctrl[RBX_DLMOD_CTRL_EN];
  wire dlmod_tm_en_q = dlmod_ctrl[RBX_DLMOD_CTRL_TM_EN];
  wire dlmod_tm_subcarrier_q = dlmod_ctrl[RBX_DLMOD_CTRL_TM_SUBCARRIER];
  wire dlmod_rng_en_q = dlmod_ctrl[RBX_DLMOD_CTRL_RNG_EN];
  wire [IW-1:0] dlmod_rng_index_q = dlmod_cfg[32*RBX_DLMOD_W_RNG_INDEX+:IW];
  wire [IW-1:0] dlmod_tm_index_q = dlmod_cfg[32*RBX_DLMOD_W_TM_INDEX+:IW];
  wire [31:0] dlmod_tm_bit_freq_q = dlmod_cfg[32*RBX_DLMOD_W_TM_BIT_FREQ+:32];
  wire [31:0] dlmod_tm_sc_freq_q = dlmod_cfg[32*RBX_DLMOD_W_TM_SC_FREQ+:32];
  wire [AW-1:0] dlmod_amplitude_raw_q = dlmod_cfg[32*RBX_DLMOD_W_AMPLITUDE+:AW];

  wire dlmod_tm_on = dlmod_en_q & dlmod_tm_en_q;
  wire dlmod_rng_on = dlmod_en_q & dlmod_rng_en_q;
  wire [AW-1:0] dlmod_amplitude = (dlmod_amplitude_raw_q == {AW{1'b0}}) ? FULL_SCALE : dlmod_amplitude_raw_q;

  // index gains, constant multiplies of register words
  reg [RNG_GAIN_W-1:0] dlmod_rng_gain_q;
  reg [TM_GAIN_W-1:0] dlmod_tm_gain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlmod_rng_gain_q <= {RNG_GAIN_W{1'b0}};
      dlmod_tm_gain_q  <= {TM_GAIN_W{1'b0}};
    end else begin
      dlmod_rng_gain_q <= dlmod_rng_index_q * RNG_SCALE;
      dlmod_tm_gain_q  <= dlmod_tm_index_q * TM_SCALE;
    end
  end

  // telemetry
  wire dlmod_tm_bit;
  wire dlmod_tm_boundary;
  wire signed [15:0] dlmod_tm_signal;

  rbx_dlmod_tm u_tm (
      .clk          (clk),
      .rst_n        (rst_n),
      .tm_on        (dlmod_tm_on),
      .tm_subcarrier(dlmod_tm_subcarrier_q),
      .tm_bit_freq  (dlmod_tm_bit_freq_q),
      .tm_sc_freq   (dlmod_tm_sc_freq_q),
      .tm_data_sync (tm_data_sync),
      .tm_clk       (tm_clk),
      .tm_bit       (dlmod_tm_bit),
      .tm_boundary  (dlmod_tm_boundary),
      .tm_signal    (dlmod_tm_signal)
  );

  // modulation products in 2^-42 cycles
  wire signed [RBX_RNG_W-1:0] dlmod_rng_signal = (dlmod_rng_on & rng_enable) ? rng_data : {RBX_RNG_W{1'b0}};
  // verilator lint_off UNUSEDSIGNAL
  // the phase sum is modulo one cycle, so the sign bits drop out
  wire signed [RNG_GAIN_W+RBX_RNG_W:0] dlmod_rng_product;
  wire signed [TM_GAIN_W+16:0] dlmod_tm_product;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off PINCONNECTEMPTY
  // the valid pipe is not needed in a stream without gaps
  rbx_mul #(
      .A_W   (RNG_GAIN_W + 1),
      .B_W   (RBX_RNG_W),
      .STAGES(MUL_STAGES)
  ) u_rng_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        ({1'b0, dlmod_rng_gain_q}),
      .b        (dlmod_rng_signal),
      .out_valid(),
      .p        (dlmod_rng_product)
  );

  rbx_mul #(
      .A_W   (TM_GAIN_W + 1),
      .B_W   (16),
      .STAGES(MUL_STAGES)
  ) u_tm_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        ({1'b0, dlmod_tm_gain_q}),
      .b        (dlmod_tm_signal),
      .out_valid(),
      .p        (dlmod_tm_product)
  );
  // verilator lint_on PINCONNECTEMPTY

  // carrier phase, delayed to meet the products
  reg [RBX_NCO_W-1:0] dlmod_phase_d1;
  reg [RBX_NCO_W-1:0] dlmod_phase_d2;
  reg [RBX_NCO_W-1:0] dlmod_phase_d3;
  reg [1:0] dlmod_ramp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlmod_phase_d1 <= {RBX_NCO_W{1'b0}};
      dlmod_phase_d2 <= {RBX_NCO_W{1'b0}};
      dlmod_phase_d3 <= {RBX_NCO_W{1'b0}};
      dlmod_ramp_q   <= 2'd0;
    end else begin
      dlmod_phase_d1 <= xnco_phase;
      dlmod_phase_d2 <= dlmod_phase_d1;
      dlmod_phase_d3 <= dlmod_phase_d2;
      dlmod_ramp_q   <= dlmod_ramp_q + 2'd1;
    end
  end

  // phase sum modulo one cycle
  reg [PHASE_W-1:0] dlmod_carrier_s4;
  reg [PHASE_W-1:0] dlmod_mod_s4;
  reg [RBX_TRIG_PHASE_W-1:0] dlmod_phase_s5;
  // verilator lint_off UNUSEDSIGNAL
  // the low bits only carry into the cut
  wire [PHASE_W-1:0] dlmod_phase_sum = dlmod_carrier_s4 + dlmod_mod_s4;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlmod_carrier_s4 <= {PHASE_W{1'b0}};
      dlmod_mod_s4     <= {PHASE_W{1'b0}};
      dlmod_phase_s5   <= {RBX_TRIG_PHASE_W{1'b0}};
    end else begin
      dlmod_carrier_s4 <= {dlmod_phase_d3, 2'b00} + {dlmod_ramp_q, {(PHASE_W - 2) {1'b0}}};
      dlmod_mod_s4     <= dlmod_rng_product[PHASE_W-1:0] + dlmod_tm_product[PHASE_W-1:0];
      dlmod_phase_s5   <= dlmod_phase_sum[PHASE_W-1:PHASE_W-RBX_TRIG_PHASE_W];
    end
  end

  // The cut to 20 bits truncates. The table is sampled half a phase LSB late, which centres the error.
  wire signed [RBX_TRIG_W-1:0] dlmod_cos;

  // verilator lint_off PINCONNECTEMPTY
  // only the cosine is needed
  rbx_sincos #(
      .PHASE_W(RBX_TRIG_PHASE_W),
      .OUT_W  (RBX_TRIG_W)
  ) u_cos (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(dlmod_phase_s5),
      .sin  (),
      .cos  (dlmod_cos)
  );
  // verilator lint_on PINCONNECTEMPTY

  // amplitude
  wire signed [RBX_TRIG_W+AW:0] dlmod_scaled;

  // verilator lint_off PINCONNECTEMPTY
  // the valid pipe is not needed in a stream without gaps
  rbx_mul #(
      .A_W   (RBX_TRIG_W),
      .B_W   (AW + 1),
      .STAGES(MUL_STAGES)
  ) u_amp_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        (dlmod_cos),
      .b        ({1'b0, dlmod_amplitude}),
      .out_valid(),
      .p        (dlmod_scaled)
  );
  // verilator lint_on PINCONNECTEMPTY

  // round half to even to the DAC word
  localparam integer DROP_W = RBX_TRIG_W - 1;
  wire [RBX_DAC_W-1:0] dlmod_dac_floor = dlmod_scaled[DROP_W+RBX_DAC_W-1:DROP_W];
  wire dlmod_dac_up = dlmod_scaled[DROP_W-1] & ((|dlmod_scaled[DROP_W-2:0]) | dlmod_dac_floor[0]);

  reg [RBX_DAC_W-1:0] dlmod_dac_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlmod_dac_q <= {RBX_DAC_W{1'b0}};
    end else if (!dlmod_en_q) begin
      dlmod_dac_q <= {RBX_DAC_W{1'b0}};
    end else begin
      dlmod_dac_q <= dlmod_dac_floor + {{(RBX_DAC_W - 1) {1'b0}}, dlmod_dac_up};
    end
  end

  assign dac_data = dlmod_dac_q;

  // telemetry bit count and status
  reg [31:0] dlmod_tm_bits_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlmod_tm_bits_q <= 32'd0;
    end else if (dlmod_tm_boundary) begin
      dlmod_tm_bits_q <= dlmod_tm_bits_q + 32'd1;
    end
  end

  reg [31:0] dlmod_stat_state;

  always @(*) begin
    dlmod_stat_state = 32'd0;
    dlmod_stat_state[RBX_DLMOD_STATE_EN] = dlmod_en_q;
    dlmod_stat_state[RBX_DLMOD_STATE_TM_BIT] = dlmod_tm_bit;
    dlmod_stat_state[RBX_DLMOD_STATE_TM_CLK] = tm_clk;
  end

  // verilator lint_off UNUSEDSIGNAL
  // only the low 32*NSTAT bits are status
  wire [32*RBX_DLMOD_NSTAT-1:0] dlmod_stat_words;
  // verilator lint_on UNUSEDSIGNAL

  assign dlmod_stat_words[32*RBX_DLMOD_S_STATE+:32] = dlmod_stat_state;
  assign dlmod_stat_words[32*RBX_DLMOD_S_TM_BITS+:32] = dlmod_tm_bits_q;
  assign stat_data = dlmod_stat_words[32*NSTAT-1:0];

endmodule
