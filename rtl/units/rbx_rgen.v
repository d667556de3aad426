// Ranging turnaround at 64 MHz: regenerated chips, or the transparent filter
//
// In the regenerative build the DLL's composite chip is sent on at the full clock rate with a
// fixed delay of RBX_RGEN_LAT clocks. Each chip transition is a band-limited step over
// RBX_RGEN_EDGE_LEN clocks, read from a table and interpolated at the edge's position to 2^-12
// clock (code phase times the reciprocal of the frequency word). The output is muted without code
// lock. In the transparent build rbx_rgen_transp filters the phase of the wipe-off output instead.
module rbx_rgen #(
    parameter integer BUILD = 0,
    parameter integer NCFG  = 2,
    parameter integer NSTAT = 3
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire [        39:0] rdll_code_phase,
    input  wire [        39:0] rdll_code_freq,
    input  wire                rdll_chip,
    input  wire                rdll_chip_next,
    input  wire                rdll_chip_end,
    input  wire                rdll_code_lock,
    input  wire                cpll_lock,
    input  wire                wo_valid,
    input  wire [        15:0] wo_i,
    input  wire [        15:0] wo_q,
    output wire [        11:0] rng_data,
    output wire                rng_enable,
    output wire [        47:0] rgen_chip_count
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_rgen_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer RW = RBX_RGEN_RECIP_W;
  localparam integer FW = RBX_RGEN_FRAC_W;
  localparam integer NUM_W = RBX_RGEN_RECIP_SHIFT + 1;
  localparam integer MUL_W = RW + 1;

  // verilator lint_off UNUSEDSIGNAL
  // the next chip is not needed, because the previous chip is kept here, and phase bits below 2^14
  // are far below the 2^-12 clock resolution of the edge
  wire rgen_unused_next = rdll_chip_next;
  wire [RBX_RGEN_PHASE_DROP-1:0] rgen_unused_phase = rdll_code_phase[RBX_RGEN_PHASE_DROP-1:0];
  // verilator lint_on UNUSEDSIGNAL

  localparam integer IS_TRANSP = (BUILD == RBX_BUILD_TRANSP) ? 1 : 0;

  // active configuration
  wire [32*NCFG-1:0] cfg_active;
  wire cfg_boundary = (BUILD == RBX_BUILD_REGEN) ? rdll_chip_end : (IS_TRANSP != 0) ? wo_valid : 1'b0;
  wire cfg_no_unit = (BUILD != RBX_BUILD_REGEN) && (IS_TRANSP == 0);
  wire rgen_active_en = cfg_active[32*RBX_RGEN_W_CTRL+RBX_RGEN_CTRL_EN];
  wire rgen_en = rgen_active_en & (BUILD == RBX_BUILD_REGEN);
  wire transp_en = rgen_active_en & (IS_TRANSP != 0);

  rbx_cfg_active #(
      .NCFG(NCFG),
      .CFG_RESET(RBX_RGEN_CFG_RESET),
      .EN_BIT(32 * RBX_RGEN_W_CTRL + RBX_RGEN_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (cfg_boundary),
      .idle         (cfg_no_unit),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      // verilator lint_off PINCONNECTEMPTY
      .cfg_load     (),
      // verilator lint_on PINCONNECTEMPTY
      .cfg_active   (cfg_active)
  );

  // reciprocal of the frequency word
  reg  [     39:0] rgen_freq_q;
  reg              rgen_div_start;
  reg  [   RW-1:0] rgen_recip_q;
  wire             rgen_div_busy;
  wire             rgen_div_done;
  wire [NUM_W-1:0] rgen_div_quo;

  rbx_divu #(
      .NUM_W(NUM_W),
      .DEN_W(40),
      .BITS_PER_CLK(1),
      .SPLIT_W(RBX_RGEN_RECIP_SPLIT)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(rgen_div_start),
      .num  ({1'b1, {(NUM_W - 1) {1'b0}}}),
      .den  (rgen_freq_q),
      .busy (rgen_div_busy),
      .done (rgen_div_done),
      .quo  (rgen_div_quo),
      // verilator lint_off PINCONNECTEMPTY
      .rem  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgen_freq_q    <= 40'd0;
      rgen_div_start <= 1'b0;
      rgen_recip_q   <= {RW{1'b0}};
    end else begin
      rgen_freq_q    <= rdll_code_freq;
      rgen_div_start <= rgen_en & ~rgen_div_busy & ~rgen_div_start;
      if (rgen_div_done) begin
        if (|rgen_div_quo[NUM_W-1:RW]) rgen_recip_q <= {RW{1'b1}};
        else rgen_recip_q <= rgen_div_quo[RW-1:0];
      end
    end
  end

  // stage 1: inputs
  reg rgen_chip_s1;
  reg rgen_prev_s1;
  reg rgen_end_s1;
  reg rgen_lock_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgen_chip_s1 <= 1'b0;
      rgen_prev_s1 <= 1'b0;
      rgen_end_s1  <= 1'b0;
      rgen_lock_s1 <= 1'b0;
    end else begin
      rgen_chip_s1 <= rdll_chip;
      rgen_prev_s1 <= rgen_chip_s1;
      rgen_end_s1  <= rdll_chip_end & rgen_en;
      rgen_lock_s1 <= rdll_code_lock & rgen_en;
    end
  end

  // stages 1 to 4: fraction of the clock after the edge. The phase goes straight into the
  // multiplier's own input register, which takes the place of the input stage, so four multiplier
  // stages fit where three did.
  wire signed [2*MUL_W-1:0] rgen_frac_p;

  rbx_mul #(
      .A_W(MUL_W),
      .B_W(MUL_W),
      .STAGES(4)
  ) u_frac_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .a({1'b0, rdll_code_phase[39:RBX_RGEN_PHASE_DROP]}),
      .b({1'b0, rgen_recip_q}),
      .p(rgen_frac_p)
  );

  // input delay lines, the last entry held in the clock before the output
  localparam integer LEVEL_D = RBX_RGEN_LAT - 2;
  reg [LEVEL_D-1:0] rgen_chip_d;
  reg [LEVEL_D-1:0] rgen_end_d;
  reg [LEVEL_D-1:0] rgen_lock_d;
  reg [2:0] rgen_prev_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgen_chip_d <= {LEVEL_D{1'b0}};
      rgen_end_d  <= {LEVEL_D{1'b0}};
      rgen_lock_d <= {LEVEL_D{1'b0}};
      rgen_prev_d <= 3'd0;
    end else begin
      rgen_chip_d <= {rgen_chip_d[LEVEL_D-2:0], rgen_chip_s1};
      rgen_end_d  <= {rgen_end_d[LEVEL_D-2:0], rgen_end_s1};
      rgen_lock_d <= {rgen_lock_d[LEVEL_D-2:0], rgen_lock_s1};
      rgen_prev_d <= {rgen_prev_d[1:0], rgen_prev_s1};
    end
  end

  // alpha, the time from the edge to the clock, in 2^-12 clock
  localparam integer FRAC_LSB = RBX_RGEN_RECIP_SHIFT - RBX_RGEN_PHASE_DROP - FW;
  wire [2*MUL_W-1:0] rgen_alpha_full = rgen_frac_p >> FRAC_LSB;
  wire [FW-1:0] rgen_alpha = (|rgen_alpha_full[2*MUL_W-1:FW]) ? {FW{1'b1}} : rgen_alpha_full[FW-1:0];

  // edge window: one step a clock through the table, starting LEN/2 clocks ahead of the edge
  localparam integer STEP_W = RBX_RGEN_EDGE_STEP_W;
  localparam integer PHASE_W = RBX_RGEN_EDGE_PHASE_W;
  localparam integer LOW_W = FW - PHASE_W;
  localparam integer VALUE_W = RBX_RGEN_EDGE_VALUE_W;
  localparam integer SLOPE_W = RBX_RGEN_EDGE_SLOPE_W;
  localparam integer ROUND_W = RBX_RGEN_EDGE_GUARD + LOW_W;
  localparam integer SUM_W = VALUE_W + LOW_W + 1;
  localparam integer STEP_LAST = RBX_RGEN_EDGE_LEN - 1;

  wire rgen_chip_4 = rgen_chip_d[2];
  wire rgen_prev_4 = rgen_prev_d[2];
  wire rgen_end_4 = rgen_end_d[2];
  wire rgen_edge_start = rgen_end_4 && (rgen_chip_4 != rgen_prev_4);
  reg rgen_busy_q;
  reg [STEP_W-1:0] rgen_step_q;
  reg [PHASE_W-1:0] rgen_phase_q;
  reg [LOW_W-1:0] rgen_low_q;
  reg rgen_rise_q;

  // A new edge inside a window restarts it. Chips of the specification last 32 clocks or more,
  // so this only happens at code rates far above them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgen_busy_q  <= 1'b0;
      rgen_step_q  <= {STEP_W{1'b0}};
      rgen_phase_q <= {PHASE_W{1'b0}};
      rgen_low_q   <= {LOW_W{1'b0}};
      rgen_rise_q  <= 1'b0;
    end else if (rgen_edge_start) begin
      rgen_busy_q  <= 1'b1;
      rgen_step_q  <= {STEP_W{1'b0}};
      rgen_phase_q <= rgen_alpha[FW-1:LOW_W];
      rgen_low_q   <= rgen_alpha[LOW_W-1:0];
      rgen_rise_q  <= rgen_chip_4;
    end else if (rgen_busy_q) begin
      rgen_busy_q <= (rgen_step_q != STEP_LAST[STEP_W-1:0]);
      rgen_step_q <= rgen_step_q + {{(STEP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // table point and slope
  wire [VALUE_W+SLOPE_W-1:0] rgen_rom_data;

  rbx_rgen_edge_rom u_edge_rom (
      .index({rgen_step_q, rgen_phase_q}),
      .data (rgen_rom_data)
  );

  reg [VALUE_W-1:0] rgen_value_s6;
  reg [VALUE_W-1:0] rgen_value_s7;
  reg [1:0] rgen_busy_d;
  reg [1:0] rgen_rise_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgen_value_s6 <= {VALUE_W{1'b0}};
      rgen_value_s7 <= {VALUE_W{1'b0}};
      rgen_busy_d   <= 2'd0;
      rgen_rise_d   <= 2'd0;
    end else begin
      rgen_value_s6 <= rgen_rom_data[SLOPE_W+:VALUE_W];
      rgen_value_s7 <= rgen_value_s6;
      rgen_busy_d   <= {rgen_busy_d[0], rgen_busy_q};
      rgen_rise_d   <= {rgen_rise_d[0], rgen_rise_q};
    end
  end

  // slope times the low alpha bits, the table output going straight into the multiplier's input
  // registers
  wire signed [SLOPE_W+LOW_W:0] rgen_slope_p;

  rbx_mul #(
      .A_W(SLOPE_W),
      .B_W(LOW_W + 1),
      .STAGES(2)
  ) u_slope_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .a(rgen_rom_data[SLOPE_W-1:0]),
      .b({1'b0, rgen_low_q}),
      .p(rgen_slope_p)
  );

  // interpolated step, rounded half to even to the rng_data LSB
  wire signed [SUM_W-1:0] rgen_sum = $signed(
      {rgen_value_s7[VALUE_W-1], rgen_value_s7, {LOW_W{1'b0}}}
  ) + $signed(
      {{(SUM_W - SLOPE_W - LOW_W - 1) {rgen_slope_p[SLOPE_W+LOW_W]}}, rgen_slope_p}
  );
  wire signed [SUM_W-ROUND_W-1:0] rgen_step_trunc = rgen_sum[SUM_W-1:ROUND_W];
  wire [ROUND_W-1:0] rgen_step_rem = rgen_sum[ROUND_W-1:0];
  localparam [ROUND_W-1:0] HALF = {1'b1, {(ROUND_W - 1) {1'b0}}};
  wire rgen_step_up = (rgen_step_rem > HALF) || (rgen_step_rem == HALF && rgen_step_trunc[0]);
  // verilator lint_off UNUSEDSIGNAL
  // the step lies in [-2047, 2047], so the top bit repeats the sign
  wire signed [SUM_W-ROUND_W-1:0] rgen_step = rgen_step_trunc + {{(SUM_W - ROUND_W - 1) {1'b0}}, rgen_step_up};
  // verilator lint_on UNUSEDSIGNAL
  wire [11:0] rgen_shaped = rgen_rise_d[1] ? rgen_step[11:0] : -rgen_step[11:0];

  // output. The gate follows code lock only outside an edge window, so an edge is either sent
  // whole or muted whole.
  wire rgen_chip_out = rgen_chip_d[LEVEL_D-1];
  wire rgen_end_out = rgen_end_d[LEVEL_D-1];
  wire rgen_lock_out = rgen_lock_d[LEVEL_D-1];
  wire rgen_window = rgen_busy_d[1];
  reg [11:0] rgen_data_q;
  reg rgen_gate_q;
  reg [47:0] rgen_count_q;
  wire rgen_gate_next = rgen_window ? rgen_gate_q : rgen_lock_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgen_data_q  <= 12'd0;
      rgen_gate_q  <= 1'b0;
      rgen_count_q <= 48'd0;
    end else begin
      rgen_gate_q <= rgen_gate_next;
      if (!rgen_en) rgen_count_q <= 48'd0;
      else if (rgen_end_out) rgen_count_q <= rgen_count_q + 48'd1;
      if (!rgen_gate_next) rgen_data_q <= 12'd0;
      else if (rgen_window) rgen_data_q <= rgen_shaped;
      else rgen_data_q <= rgen_chip_out ? RBX_RGEN_FULL[11:0] : -RBX_RGEN_FULL[11:0];
    end
  end

  // transparent turnaround
  wire [11:0] transp_data;
  wire transp_enable;
  wire transp_sat_evt;
  reg transp_sat_q;

  generate
    if (IS_TRANSP != 0) begin : g_transp
      rbx_rgen_transp u_transp (
          .clk       (clk),
          .rst_n     (rst_n),
          .enable    (transp_en),
          .gain      (cfg_active[32*RBX_RGEN_W_GAIN+RBX_RGEN_GAIN_LSB+:RBX_RGEN_GAIN_W]),
          .cpll_lock (cpll_lock),
          .wo_valid  (wo_valid),
          .wo_i      (wo_i),
          .wo_q      (wo_q),
          .rng_data  (transp_data),
          .rng_enable(transp_enable),
          .evt_sat   (transp_sat_evt)
      );
    end else begin : g_no_transp
      // verilator lint_off UNUSEDSIGNAL
      // the wipe-off output, the carrier lock and the gain word feed only the transparent filter
      wire transp_unused = &{1'b0, cpll_lock, wo_valid, wo_i, wo_q, cfg_active[32*RBX_RGEN_W_GAIN+:32]};
      // verilator lint_on UNUSEDSIGNAL
      assign transp_data = 12'd0;
      assign transp_enable = 1'b0;
      assign transp_sat_evt = 1'b0;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transp_sat_q <= 1'b0;
    end else if (!transp_en) begin
      transp_sat_q <= 1'b0;
    end else if (transp_sat_evt) begin
      transp_sat_q <= 1'b1;
    end
  end

  // status
  reg [32*NSTAT-1:0] rgen_stat;
  wire rgen_gate = (IS_TRANSP != 0) ? transp_enable : rgen_gate_q;

  always @(*) begin
    rgen_stat = {32 * NSTAT{1'b0}};
    rgen_stat[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_EN] = rgen_active_en & ~cfg_no_unit;
    rgen_stat[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_GATE] = rgen_gate;
    rgen_stat[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_SAT] = transp_sat_q;
    rgen_stat[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_BUILD_LSB+:2] = BUILD[1:0];
    rgen_stat[32*RBX_RGEN_S_COUNT_LO+:32] = rgen_count_q[31:0];
    rgen_stat[32*RBX_RGEN_S_COUNT_HI+:16] = rgen_count_q[47:32];
  end

  assign stat_data       = rgen_stat;
  assign rng_data        = (IS_TRANSP != 0) ? transp_data : rgen_data_q;
  assign rng_enable      = rgen_gate;
  assign rgen_chip_count = rgen_count_q;

endmodule
