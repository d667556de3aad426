// Automatic gain control: analog gain word plus a fine digital gain on the 8 Msps stream
//
// The detector measures log2 of the output power over a window, and the loop turns the error against
// the setpoint into a total gain, split into the agc_gain word and a digital gain. One multiplier
// scales I and then Q of every sample by the digital gain (mantissa times a power of two). A disabled
// unit has unity digital gain, the committed initial word on agc_gain, and the same latency.
module rbx_agc #(
    parameter integer NCFG  = 8,
    parameter integer NSTAT = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                ddc_valid,
    input  wire [        15:0] ddc_i,
    input  wire [        15:0] ddc_q,
    input  wire                ddc_fullscale,
    output wire                agc_valid,
    output wire [        15:0] agc_i,
    output wire [        15:0] agc_q,
    output wire [         7:0] agc_gain,
    output wire                evt_fullscale,
    output wire                evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_agc_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LATENCY = 5;
  localparam integer PROD_W = RBX_IQ_W + 18;
  localparam integer SCALE_W = PROD_W + 7;
  localparam integer DROP = 20;
  localparam integer ROUND_W = SCALE_W - DROP + 1;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (RBX_IQ_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -(1 <<< (RBX_IQ_W - 1));

  // active configuration, commits land at a window end or while the unit is idle
  wire               agc_window_end;
  wire               agc_cfg_load;
  wire [32*NCFG-1:0] agc_cfg;
  reg                agc_load_q;

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_AGC_CFG_RESET),
      .EN_BIT   (32 * RBX_AGC_W_CTRL + RBX_AGC_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (agc_window_end),
      .idle         (1'b0),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      .cfg_load     (agc_cfg_load),
      .cfg_active   (agc_cfg)
  );

  wire agc_en_q = agc_cfg[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN];
  wire agc_freeze_q = agc_cfg[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_FREEZE];
  wire [RBX_AGC_LOOP_WINDOW_W-1:0] agc_window_q = agc_cfg[32*RBX_AGC_W_LOOP+RBX_AGC_LOOP_WINDOW_LSB+:RBX_AGC_LOOP_WINDOW_W];
  wire [RBX_AGC_LOOP_SHIFT_W-1:0] agc_shift_q = agc_cfg[32*RBX_AGC_W_LOOP+RBX_AGC_LOOP_SHIFT_LSB+:RBX_AGC_LOOP_SHIFT_W];
  wire [RBX_AGC_SETPOINT_W-1:0] agc_setpoint_q = agc_cfg[32*RBX_AGC_W_SETPOINT+:RBX_AGC_SETPOINT_W];
  wire [RBX_AGC_STEP_W-1:0] agc_step_q = agc_cfg[32*RBX_AGC_W_STEP+:RBX_AGC_STEP_W];
  wire [RBX_GAIN_W-1:0] agc_init_q = agc_cfg[32*RBX_AGC_W_INIT+:RBX_GAIN_W];
  wire [RBX_AGC_DELAY_W-1:0] agc_delay_q = agc_cfg[32*RBX_AGC_W_DELAY+:RBX_AGC_DELAY_W];
  wire [RBX_AGC_FS_THRESHOLD_W-1:0] agc_fs_threshold_q = agc_cfg[32*RBX_AGC_W_FS_THRESHOLD+:RBX_AGC_FS_THRESHOLD_W];
  wire [RBX_AGC_ATTACK_W-1:0] agc_attack_q = agc_cfg[32*RBX_AGC_W_ATTACK+:RBX_AGC_ATTACK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_load_q <= 1'b0;
    end else begin
      agc_load_q <= agc_cfg_load;
    end
  end

  // loop
  wire                         agc_log_valid;
  wire signed [          17:0] agc_log_power;
  wire        [          15:0] agc_fs_count;
  wire signed [          17:0] agc_mant;
  wire signed [           2:0] agc_exp;
  wire signed [          23:0] agc_total_gain;
  wire signed [          10:0] agc_digital_gain;
  wire                         agc_running;
  wire                         agc_fast;
  wire                         agc_pending;
  wire                         agc_gain_limit;
  wire                         agc_digital_limit;
  wire                         agc_word_limit;
  wire        [RBX_GAIN_W-1:0] agc_word;

  rbx_agc_loop u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (agc_en_q),
      .load         (agc_load_q),
      .freeze       (agc_freeze_q),
      .shift        (agc_shift_q),
      .setpoint     (agc_setpoint_q),
      .step_db      (agc_step_q),
      .init_word    (agc_init_q),
      .delay        (agc_delay_q),
      .fs_threshold (agc_fs_threshold_q),
      .attack_db    (agc_attack_q),
      .log_valid    (agc_log_valid),
      .log_power    (agc_log_power),
      .fs_count     (agc_fs_count),
      .gain_word    (agc_word),
      .gain_mant    (agc_mant),
      .gain_exp     (agc_exp),
      .evt_sat      (evt_sat),
      .total_gain   (agc_total_gain),
      .digital_gain (agc_digital_gain),
      .running      (agc_running),
      .fast         (agc_fast),
      .pending      (agc_pending),
      .gain_limit   (agc_gain_limit),
      .digital_limit(agc_digital_limit),
      .word_limit   (agc_word_limit)
  );

  assign agc_gain = agc_word;

  // digital gain, I then Q on one multiplier
  reg signed [RBX_IQ_W-1:0] agc_q_hold_q;
  reg signed [        17:0] agc_mant_hold_q;
  reg signed [         2:0] agc_exp_hold_q;
  reg                       agc_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_q_hold_q    <= {RBX_IQ_W{1'b0}};
      agc_mant_hold_q <= 18'sd0;
      agc_exp_hold_q  <= 3'sd0;
      agc_second_q    <= 1'b0;
    end else begin
      agc_second_q <= ddc_valid;
      if (ddc_valid) begin
        agc_q_hold_q    <= ddc_q;
        agc_mant_hold_q <= agc_mant;
        agc_exp_hold_q  <= agc_exp;
      end
    end
  end

  wire signed [RBX_IQ_W-1:0] agc_operand = agc_second_q ? agc_q_hold_q : ddc_i;
  wire signed [        17:0] agc_gain_operand = agc_second_q ? agc_mant_hold_q : agc_mant;
  // verilator lint_off UNUSEDSIGNAL
  // the I and Q products are told apart by their order
  wire                       agc_prod_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [  PROD_W-1:0] agc_prod;

  rbx_mul #(
      .A_W   (RBX_IQ_W),
      .B_W   (18),
      .STAGES(3)
  ) u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ddc_valid || agc_second_q),
      .a        (agc_operand),
      .b        (agc_gain_operand),
      .out_valid(agc_prod_valid),
      .p        (agc_prod)
  );

  // power of two, convergent rounding, saturation
  wire [2:0] agc_shift_left = agc_exp_hold_q + 3'd4;
  wire signed [SCALE_W-1:0] agc_scaled = {{(SCALE_W - PROD_W) {agc_prod[PROD_W-1]}}, agc_prod} <<<
      agc_shift_left;
  wire agc_round_up = agc_scaled[DROP-1] && ((|agc_scaled[DROP-2:0]) || agc_scaled[DROP]);
  wire signed [ROUND_W-1:0] agc_rounded = {agc_scaled[SCALE_W-1], agc_scaled[SCALE_W-1:DROP]} +
      {{(ROUND_W - 1) {1'b0}}, agc_round_up};
  wire signed [RBX_IQ_W-1:0] agc_limited = (agc_rounded > OUT_MAX) ? OUT_MAX[RBX_IQ_W-1:0] :
      (agc_rounded < OUT_MIN) ? OUT_MIN[RBX_IQ_W-1:0] : agc_rounded[RBX_IQ_W-1:0];
  wire agc_clip = (agc_rounded > OUT_MAX) || (agc_rounded < OUT_MIN);

  reg [LATENCY-1:0] agc_valid_q;
  reg signed [RBX_IQ_W-1:0] agc_i_first_q;
  reg signed [RBX_IQ_W-1:0] agc_i_q;
  reg signed [RBX_IQ_W-1:0] agc_q_q;
  reg agc_clip_first_q;
  reg agc_clip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_valid_q      <= {LATENCY{1'b0}};
      agc_i_first_q    <= {RBX_IQ_W{1'b0}};
      agc_i_q          <= {RBX_IQ_W{1'b0}};
      agc_q_q          <= {RBX_IQ_W{1'b0}};
      agc_clip_first_q <= 1'b0;
      agc_clip_q       <= 1'b0;
    end else begin
      agc_valid_q <= {agc_valid_q[LATENCY-2:0], ddc_valid};
      agc_clip_q  <= 1'b0;
      if (agc_valid_q[2]) begin
        agc_i_first_q    <= agc_limited;
        agc_clip_first_q <= agc_clip;
      end
      if (agc_valid_q[3]) begin
        agc_i_q    <= agc_i_first_q;
        agc_q_q    <= agc_limited;
        agc_clip_q <= agc_clip || agc_clip_first_q;
      end
    end
  end

  assign agc_valid = agc_valid_q[LATENCY-1];
  assign agc_i = agc_i_q;
  assign agc_q = agc_q_q;

  // detector
  wire agc_log_window_end;

  rbx_agc_detector u_detector (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (agc_en_q),
      .window    (agc_window_q),
      .in_valid  (agc_valid),
      .in_i      (agc_i_q),
      .in_q      (agc_q_q),
      .fullscale (ddc_fullscale),
      .window_end(agc_log_window_end),
      .log_valid (agc_log_valid),
      .log_power (agc_log_power),
      .fs_count  (agc_fs_count)
  );

  assign agc_window_end = agc_log_window_end;

  // events
  reg agc_evt_fullscale_q;
  reg [15:0] agc_clip_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_evt_fullscale_q <= 1'b0;
      agc_clip_count_q    <= 16'd0;
    end else begin
      agc_evt_fullscale_q <= ddc_fullscale && agc_en_q;
      if (agc_clip_q && agc_en_q && !(&agc_clip_count_q)) begin
        agc_clip_count_q <= agc_clip_count_q + 16'd1;
      end
    end
  end

  assign evt_fullscale = agc_evt_fullscale_q;

  // status words
  wire [31:0] agc_state = {
    18'd0,
    agc_word_limit,
    agc_digital_limit,
    agc_gain_limit,
    agc_pending,
    agc_fast,
    agc_running,
    agc_word
  };

  assign stat_data[32*RBX_AGC_S_STATE+:32] = agc_state;
  assign stat_data[32*RBX_AGC_S_TOTAL_GAIN+:32] = {{8{agc_total_gain[23]}}, agc_total_gain};
  assign stat_data[32*RBX_AGC_S_DIGITAL_GAIN+:32] = {
    {13{agc_digital_gain[10]}}, agc_digital_gain, 8'd0
  };
  assign stat_data[32*RBX_AGC_S_POWER+:32] = {{14{agc_log_power[17]}}, agc_log_power};
  assign stat_data[32*RBX_AGC_S_FULLSCALE+:32] = {agc_clip_count_q, agc_fs_count};

endmodule
