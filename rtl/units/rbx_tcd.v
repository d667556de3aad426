// Telecommand demodulator: BPSK on a sine subcarrier, from the carrier wipe-off to the command outputs
//
// Q of the wipe-off is decimated by a 3-stage CIC to 1 Msps and split into I and Q arms by the subcarrier
// NCO. A Costas loop steers the subcarrier NCO and a DTTL the symbol NCO, and the symbol dumps give soft
// bits, bit lock and the Eb/N0 estimate. Settings outside the specified rates hold the unit idle, and a
// commit is taken at the first sample of a symbol, or at once while the unit is idle. Everything but
// the stream register and the serial stage runs on the channel reset chan_rst_n.
module rbx_tcd #(
    parameter integer NCFG  = 16,
    parameter integer NSTAT = 12
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                chan_rst_n,
    input  wire                hold,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                wo_valid,
    input  wire [        15:0] wo_q,
    input  wire [        39:0] cpll_freq,
    input  wire                cpll_lock,
    output wire [         7:0] tc_tdata,
    output wire                tc_tvalid,
    input  wire                tc_tready,
    output wire                tc_bit,
    output wire                tc_clk,
    output wire                tc_lock,
    output wire                evt_lock,
    output wire                evt_loss,
    output wire                evt_fifo_ovf,
    output wire                evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // active configuration
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits and the unused words 12 to 15 of the group
  wire [32*NCFG-1:0] cfg_active;
  // verilator lint_on UNUSEDSIGNAL
  wire tcd_sym_start;
  wire tcd_idle;
  // verilator lint_off UNUSEDSIGNAL
  // the load strobe is not needed, the loops pick up new words on their next update
  wire tcd_cfg_load;
  // verilator lint_on UNUSEDSIGNAL

  rbx_cfg_active #(
      .NCFG(NCFG),
      .CFG_RESET(RBX_TCD_CFG_RESET),
      .EN_BIT(32 * RBX_TCD_W_CTRL + RBX_TCD_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (chan_rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (tcd_sym_start),
      .idle         (tcd_idle),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      .cfg_load     (tcd_cfg_load),
      .cfg_active   (cfg_active)
  );

  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the control and window words
  wire [31:0] tcd_ctrl = cfg_active[32*RBX_TCD_W_CTRL+:32];
  wire [31:0] tcd_thr_word = cfg_active[32*RBX_TCD_W_LOCK_THR+:32];
  // verilator lint_on UNUSEDSIGNAL
  wire tcd_en_bit = tcd_ctrl[RBX_TCD_CTRL_EN];
  wire tcd_aid_en = tcd_ctrl[RBX_TCD_CTRL_AID_EN];
  wire [7:0] tcd_lock_cnt = tcd_ctrl[RBX_TCD_CTRL_LOCK_CNT_LSB+:RBX_TCD_CNT_W];
  wire [7:0] tcd_loss_cnt = tcd_ctrl[RBX_TCD_CTRL_LOSS_CNT_LSB+:RBX_TCD_CNT_W];
  wire [3:0] tcd_amp_shift = tcd_ctrl[RBX_TCD_CTRL_AMP_SHIFT_LSB+:RBX_TCD_AMP_SHIFT_W];
  wire [39:0] tcd_sc_nominal = {
    cfg_active[32*RBX_TCD_W_SC_FREQ_HI+:8], cfg_active[32*RBX_TCD_W_SC_FREQ_LO+:32]
  };
  wire [39:0] tcd_sym_nominal = {
    cfg_active[32*RBX_TCD_W_SYM_FREQ_HI+:8], cfg_active[32*RBX_TCD_W_SYM_FREQ_LO+:32]
  };
  wire [23:0] tcd_amp_floor_raw = cfg_active[32*RBX_TCD_W_AMP_FLOOR+:RBX_TCD_AMP_W];
  wire [23:0] tcd_amp_floor = (tcd_amp_floor_raw < RBX_TCD_AMP_FLOOR_MIN[23:0]) ?
      RBX_TCD_AMP_FLOOR_MIN[23:0] : tcd_amp_floor_raw;

  // rate ranges
  wire tcd_sym_ok = (tcd_sym_nominal >= RBX_TCD_SYM_MIN) && (tcd_sym_nominal <= RBX_TCD_SYM_MAX);
  wire tcd_sc_ok = (tcd_sc_nominal >= RBX_TCD_SC_MIN) && (tcd_sc_nominal <= RBX_TCD_SC_MAX);
  wire tcd_ratio_ok = ({1'b0, tcd_sc_nominal} >= {tcd_sym_nominal, 1'b0});
  wire tcd_range_err = ~(tcd_sym_ok & tcd_sc_ok & tcd_ratio_ok);
  // The run enable is registered, because the range compares and the enable of every register in the
  // loops do not fit one clock together. The units start and stop one clock after the settings.
  reg tcd_run_q;
  wire tcd_run = tcd_run_q;

  always @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) tcd_run_q <= 1'b0;
    else tcd_run_q <= tcd_en_bit & ~tcd_range_err;
  end

  assign tcd_idle = tcd_range_err;

  // Dump scaling from the leading one b of the symbol word, 2^(33-b) < samples per symbol <= 2^(34-b).
  // The sums are scaled by about the square root of their length, so the noise of a dump has the same
  // size at every rate and a dump never saturates.
  reg [4:0] tcd_lead;
  integer k;

  always @(*) begin
    tcd_lead = 5'd16;
    for (k = 16; k < 30; k = k + 1) begin
      if (tcd_sym_nominal[k]) tcd_lead = k[4:0];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the leading one is at bit 16 or above, so the length exponent is below 19
  wire [5:0] tcd_log_wide = 6'd34 - {1'b0, tcd_lead};
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] tcd_log_len = tcd_log_wide[4:0];
  wire [4:0] tcd_log_seg = (tcd_log_len > 5'd10) ? 5'd10 : tcd_log_len;
  // verilator lint_off UNUSEDSIGNAL
  // the lengths are at most 2^18 and 2^10 samples
  wire [4:0] tcd_sym_log_up = tcd_log_len + 5'd1;
  wire [4:0] tcd_seg_log_up = tcd_log_seg + 5'd1;
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] tcd_sym_shift = tcd_sym_log_up[4:1];
  wire [2:0] tcd_seg_shift = tcd_seg_log_up[3:1];

  // CIC, 8 Msps to 1 Msps
  wire tcd_cic_valid;
  wire [15:0] tcd_cic_data;
  wire tcd_cic_sat;

  rbx_ddc_cic #(
      .ORDER(3),
      .RATE (8),
      .IN_W (16),
      .ACC_W(RBX_TCD_CIC_W),
      .DROP (RBX_TCD_CIC_SHIFT),
      .OUT_W(16)
  ) u_cic (
      .clk      (clk),
      .rst_n    (chan_rst_n),
      .in_valid (wo_valid),
      .in_data  (wo_q),
      .out_valid(tcd_cic_valid),
      .out_data (tcd_cic_data),
      .out_sat  (tcd_cic_sat)
  );

  // Both loops hold while the carrier is unlocked, because the arms then carry no subcarrier.
  wire tcd_hold = ~cpll_lock;

  // subcarrier NCO and arms
  wire [39:0] tcd_sc_freq;
  wire [39:0] tcd_sc_step;
  wire tcd_sc_step_valid;
  wire tcd_arm_valid;
  wire [16:0] tcd_arm_i;
  wire [16:0] tcd_arm_q;
  // verilator lint_off UNUSEDSIGNAL
  // the subcarrier phase is observed by the testbench only
  wire [39:0] tcd_sc_phase;
  // verilator lint_on UNUSEDSIGNAL

  rbx_tcd_mix u_mix (
      .clk           (clk),
      .rst_n         (chan_rst_n),
      .mix_en        (tcd_run),
      .mix_freq      (tcd_sc_freq),
      .mix_step      (tcd_sc_step),
      .mix_step_valid(tcd_sc_step_valid),
      .cic_valid     (tcd_cic_valid),
      .cic_data      (tcd_cic_data),
      .arm_valid     (tcd_arm_valid),
      .arm_i         (tcd_arm_i),
      .arm_q         (tcd_arm_q),
      .mix_phase     (tcd_sc_phase)
  );

  // Costas loop
  wire [23:0] tcd_costas_amp;
  wire tcd_costas_mul_busy;
  wire tcd_dttl_mul_claim;
  wire [39:0] tcd_costas_mul_a;
  wire [23:0] tcd_costas_mul_b;
  wire [39:0] tcd_dttl_mul_a;
  wire [23:0] tcd_dttl_mul_b;
  wire [63:0] tcd_loop_mul_p;
  wire tcd_costas_sat;

  rbx_tcd_costas u_costas (
      .clk                    (clk),
      .rst_n                  (chan_rst_n),
      .costas_en              (tcd_run),
      .costas_hold            (tcd_hold),
      .arm_valid              (tcd_arm_valid),
      .arm_i                  (tcd_arm_i),
      .arm_q                  (tcd_arm_q),
      .sym_start              (tcd_sym_start),
      .seg_shift              (tcd_seg_shift),
      .costas_nominal         (tcd_sc_nominal),
      .costas_aid_en          (tcd_aid_en),
      .costas_aid_ratio       (cfg_active[32*RBX_TCD_W_SC_AID+:RBX_TCD_AID_W]),
      .cpll_freq              (cpll_freq),
      .costas_k1              (cfg_active[32*RBX_TCD_W_COSTAS_K1+:22]),
      .costas_k2              (cfg_active[32*RBX_TCD_W_COSTAS_K2+:22]),
      .costas_amp_shift       (tcd_amp_shift),
      .costas_amp_floor       (tcd_amp_floor),
      .costas_freq            (tcd_sc_freq),
      .costas_phase_step      (tcd_sc_step),
      .costas_phase_step_valid(tcd_sc_step_valid),
      .costas_amplitude       (tcd_costas_amp),
      .costas_sat             (tcd_costas_sat),
      .costas_mul_blocked     (tcd_dttl_mul_claim),
      .costas_mul_busy        (tcd_costas_mul_busy),
      // verilator lint_off PINCONNECTEMPTY
      .costas_mul_claim       (),
      // verilator lint_on PINCONNECTEMPTY
      .costas_mul_a           (tcd_costas_mul_a),
      .costas_mul_b           (tcd_costas_mul_b),
      .costas_mul_p           (tcd_loop_mul_p)
  );

  // DTTL and integrate-and-dump
  wire tcd_sym_half;
  wire tcd_dump_valid;
  wire [23:0] tcd_dump_i;
  wire [23:0] tcd_dump_q;
  wire [5:0] tcd_soft;
  wire tcd_soft_valid;
  wire [39:0] tcd_sym_freq;
  wire [23:0] tcd_sym_amp;
  wire tcd_dttl_sat;
  wire [23:0] tcd_sym_err;
  wire tcd_sym_err_live;
  wire tcd_sym_trans;

  rbx_tcd_dttl u_dttl (
      .clk             (clk),
      .rst_n           (chan_rst_n),
      .dttl_en         (tcd_run),
      .dttl_hold       (tcd_hold),
      .arm_valid       (tcd_arm_valid),
      .arm_i           (tcd_arm_i),
      .arm_q           (tcd_arm_q),
      .dttl_nominal    (tcd_sym_nominal),
      .dttl_shift      (tcd_sym_shift),
      .dttl_k1         (cfg_active[32*RBX_TCD_W_DTTL_K1+:22]),
      .dttl_k2         (cfg_active[32*RBX_TCD_W_DTTL_K2+:22]),
      .dttl_amp_shift  (tcd_amp_shift),
      .dttl_amp_floor  (tcd_amp_floor),
      .sym_start       (tcd_sym_start),
      .sym_half        (tcd_sym_half),
      .dump_valid      (tcd_dump_valid),
      .dump_i          (tcd_dump_i),
      .dump_q          (tcd_dump_q),
      .soft_bit        (tcd_soft),
      .soft_valid      (tcd_soft_valid),
      .dttl_freq       (tcd_sym_freq),
      .dttl_amplitude  (tcd_sym_amp),
      .dttl_error      (tcd_sym_err),
      .dttl_error_live (tcd_sym_err_live),
      .dttl_transition (tcd_sym_trans),
      .dttl_sat        (tcd_dttl_sat),
      .dttl_mul_blocked(tcd_costas_mul_busy),
      // verilator lint_off PINCONNECTEMPTY
      .dttl_mul_busy   (),
      // verilator lint_on PINCONNECTEMPTY
      .dttl_mul_claim  (tcd_dttl_mul_claim),
      .dttl_mul_a      (tcd_dttl_mul_a),
      .dttl_mul_b      (tcd_dttl_mul_b),
      .dttl_mul_p      (tcd_loop_mul_p)
  );

  // Loop multiplier, shared by the Costas loop and the DTTL. Each loop feeds it only in its own
  // steps and holds its operands at zero otherwise, so the operands are ORed.
  rbx_mul #(
      .A_W   (40),
      .B_W   (24),
      .STAGES(4)
  ) u_loop_mul (
      .clk      (clk),
      .rst_n    (chan_rst_n),
      .in_valid (1'b0),
      .a        (tcd_costas_mul_a | tcd_dttl_mul_a),
      .b        (tcd_costas_mul_b | tcd_dttl_mul_b),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p        (tcd_loop_mul_p)
  );

  // bit lock and Eb/N0
  wire tcd_bit_lock;
  wire tcd_sym_lock;
  wire tcd_sc_pass;
  wire [7:0] tcd_pass_run;
  wire [7:0] tcd_fail_run;
  wire [23:0] tcd_metric;
  wire [15:0] tcd_ebn0;
  wire tcd_ebn0_valid;
  wire tcd_evt_lock;
  wire tcd_evt_loss;

  rbx_tcd_lock u_lock (
      .clk           (clk),
      .rst_n         (chan_rst_n),
      .lock_en       (tcd_run),
      .dump_valid    (tcd_dump_valid),
      .dump_i        (tcd_dump_i),
      .dump_q        (tcd_dump_q),
      .sym_error     (tcd_sym_err),
      .sym_error_live(tcd_sym_err_live),
      .sym_transition(tcd_sym_trans),
      .cpll_lock     (cpll_lock),
      .lock_thr      (tcd_thr_word[RBX_TCD_THR_LSB+:RBX_TCD_THR_W]),
      .lock_win      (tcd_thr_word[RBX_TCD_LOCK_WIN_LSB+:RBX_TCD_WIN_W]),
      .lock_cnt      (tcd_lock_cnt),
      .loss_cnt      (tcd_loss_cnt),
      .ebn0_win      (tcd_thr_word[RBX_TCD_EBN0_WIN_LSB+:RBX_TCD_WIN_W]),
      .bit_lock      (tcd_bit_lock),
      .sym_lock      (tcd_sym_lock),
      .sc_pass       (tcd_sc_pass),
      .evt_lock      (tcd_evt_lock),
      .evt_loss      (tcd_evt_loss),
      .pass_run      (tcd_pass_run),
      .fail_run      (tcd_fail_run),
      .lock_metric   (tcd_metric),
      .ebn0          (tcd_ebn0),
      .ebn0_valid    (tcd_ebn0_valid)
  );

  // outputs
  wire [ 4:0] tcd_fifo_count;
  wire [31:0] tcd_bit_count;
  wire [15:0] tcd_drop_count;

  rbx_tcd_out #(
      .FIFO_DEPTH(RBX_TCD_FIFO_DEPTH)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst_n  (chan_rst_n),
      .hold        (hold),
      .out_en      (tcd_run),
      .count_clear (~tcd_en_bit),
      .bit_lock    (tcd_bit_lock),
      .soft_valid  (tcd_soft_valid),
      .soft_bit    (tcd_soft),
      .sym_half    (tcd_sym_half),
      .sym_nominal (tcd_sym_nominal),
      .tc_tdata    (tc_tdata),
      .tc_tvalid   (tc_tvalid),
      .tc_tready   (tc_tready),
      .tc_bit      (tc_bit),
      .tc_clk      (tc_clk),
      .fifo_count  (tcd_fifo_count),
      .bit_count   (tcd_bit_count),
      .drop_count  (tcd_drop_count),
      .evt_fifo_ovf(evt_fifo_ovf)
  );

  // saturation and event counts
  reg tcd_evt_sat_q;
  reg [7:0] tcd_gains_q;
  reg [7:0] tcd_losses_q;
  reg [7:0] tcd_sats_q;
  wire tcd_sat_now = tcd_run & (tcd_cic_sat | tcd_costas_sat | tcd_dttl_sat);

  always @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      tcd_evt_sat_q <= 1'b0;
      tcd_gains_q   <= 8'd0;
      tcd_losses_q  <= 8'd0;
      tcd_sats_q    <= 8'd0;
    end else if (!tcd_run) begin
      tcd_evt_sat_q <= 1'b0;
      if (!tcd_en_bit) begin
        tcd_gains_q  <= 8'd0;
        tcd_losses_q <= 8'd0;
        tcd_sats_q   <= 8'd0;
      end
    end else begin
      tcd_evt_sat_q <= tcd_sat_now;
      if (tcd_evt_lock && tcd_gains_q != 8'hFF) tcd_gains_q <= tcd_gains_q + 8'd1;
      if (tcd_evt_loss && tcd_losses_q != 8'hFF) tcd_losses_q <= tcd_losses_q + 8'd1;
      if (tcd_sat_now && tcd_sats_q != 8'hFF) tcd_sats_q <= tcd_sats_q + 8'd1;
    end
  end

  // status
  reg [32*NSTAT-1:0] tcd_stat;

  always @(*) begin
    tcd_stat = {32 * NSTAT{1'b0}};
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_EN] = tcd_en_bit;
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_BIT_LOCK] = tcd_bit_lock;
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_RANGE] = tcd_range_err;
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_SYM_LOCK] = tcd_sym_lock;
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_SC_PASS] = tcd_sc_pass;
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_PASS_RUN_LSB+:8] = tcd_pass_run;
    tcd_stat[32*RBX_TCD_S_STATE+RBX_TCD_STATE_FAIL_RUN_LSB+:8] = tcd_fail_run;
    tcd_stat[32*RBX_TCD_S_SC_FREQ_LO+:32] = tcd_sc_freq[31:0];
    tcd_stat[32*RBX_TCD_S_SC_FREQ_HI+:8] = tcd_sc_freq[39:32];
    tcd_stat[32*RBX_TCD_S_SYM_FREQ_LO+:32] = tcd_sym_freq[31:0];
    tcd_stat[32*RBX_TCD_S_SYM_FREQ_HI+:8] = tcd_sym_freq[39:32];
    tcd_stat[32*RBX_TCD_S_EBN0+:16] = tcd_ebn0;
    tcd_stat[32*RBX_TCD_S_EBN0+RBX_TCD_EBN0_VALID] = tcd_ebn0_valid;
    tcd_stat[32*RBX_TCD_S_BITS+:32] = tcd_bit_count;
    tcd_stat[32*RBX_TCD_S_DROPS+:16] = tcd_drop_count;
    // an offered beat stays in the stream register under a channel reset, but FIFO reads 0
    tcd_stat[32*RBX_TCD_S_FIFO+:5] = hold ? 5'd0 : tcd_fifo_count;
    tcd_stat[32*RBX_TCD_S_AMPLITUDE+:24] = tcd_sym_amp;
    tcd_stat[32*RBX_TCD_S_LOCK_METRIC+:24] = tcd_metric;
    tcd_stat[32*RBX_TCD_S_EVENTS+:8] = tcd_gains_q;
    tcd_stat[32*RBX_TCD_S_EVENTS+8+:8] = tcd_losses_q;
    tcd_stat[32*RBX_TCD_S_EVENTS+16+:8] = tcd_sats_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  // the Costas amplitude is kept for the testbench
  wire [23:0] tcd_unused_amp = tcd_costas_amp;
  // verilator lint_on UNUSEDSIGNAL

  assign stat_data = tcd_stat;
  assign tc_lock   = tcd_bit_lock;
  assign evt_lock  = tcd_evt_lock;
  assign evt_loss  = tcd_evt_loss;
  assign evt_sat   = tcd_evt_sat_q;

endmodule
