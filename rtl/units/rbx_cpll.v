// Carrier PLL
//
// The 40-bit uplink NCO is rotated off the AGC stream, the result is dumped every 2^d samples and a
// sine phase detector drives a third-order loop filter whose words reach the NCO only through the
// new/apply handshake. A lock detector, a sideband false-lock detector and a sequencer around the
// loop handle search, pull-in and lock.
module rbx_cpll #(
    parameter integer NCFG  = 24,
    parameter integer NSTAT = 16
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                agc_valid,
    input  wire [        15:0] agc_i,
    input  wire [        15:0] agc_q,
    input  wire                acq_done,
    input  wire                acq_found,
    input  wire [        39:0] acq_freq,
    output wire                acq_start,
    input  wire                apply_hold,
    output wire [        39:0] cpll_phase,
    output wire [        39:0] cpll_freq,
    output wire [        39:0] cpll_freq_next,
    output wire                cpll_freq_new,
    output wire                cpll_apply,
    output wire                wo_valid,
    output wire [        15:0] wo_i,
    output wire [        15:0] wo_q,
    output wire                cpll_lock,
    output wire                cpll_run,
    output wire                evt_lock,
    output wire                evt_loss,
    output wire                evt_timeout,
    output wire                evt_false_lock,
    output wire                evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_cpll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // active configuration
  // verilator lint_off UNUSEDSIGNAL
  // reserved words and bits are held but not used
  wire [32*NCFG-1:0] cpll_cfg;
  // verilator lint_on UNUSEDSIGNAL
  wire cpll_boundary;

  // verilator lint_off UNUSEDSIGNAL
  // the unit needs no load strobe
  wire cpll_cfg_load;
  // verilator lint_on UNUSEDSIGNAL

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_CPLL_CFG_RESET),
      .EN_BIT   (32 * RBX_CPLL_W_CTRL + RBX_CPLL_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (cpll_boundary),
      .idle         (1'b0),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      .cfg_load     (cpll_cfg_load),
      .cfg_active   (cpll_cfg)
  );

  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the control words
  wire [31:0] cpll_ctrl = cpll_cfg[32*RBX_CPLL_W_CTRL+:32];
  wire [31:0] cpll_loop = cpll_cfg[32*RBX_CPLL_W_LOOP+:32];
  wire [31:0] cpll_lock_word = cpll_cfg[32*RBX_CPLL_W_LOCK+:32];
  wire [31:0] cpll_count_word = cpll_cfg[32*RBX_CPLL_W_LOCK_COUNT+:32];
  wire [31:0] cpll_fl_word = cpll_cfg[32*RBX_CPLL_W_FL_CTRL+:32];
  // verilator lint_on UNUSEDSIGNAL
  wire cpll_enable = cpll_ctrl[RBX_CPLL_CTRL_EN];
  wire [39:0] cpll_preset = {
    cpll_cfg[32*RBX_CPLL_W_PRESET_HI+:8], cpll_cfg[32*RBX_CPLL_W_PRESET_LO+:32]
  };

  // coefficient set in use: the wide set, the tracking set, or the tracking set widened by 4^k
  wire cpll_track;
  wire cpll_wide;
  wire [2:0] cpll_level;
  wire [2:0] cpll_halvings;
  wire [2:0] cpll_steps;
  wire [3:0] cpll_wide_d_raw = cpll_loop[RBX_CPLL_LOOP_WIDE_D_LSB+:RBX_CPLL_D_W];
  wire [3:0] cpll_track_d_raw = cpll_loop[RBX_CPLL_LOOP_TRACK_D_LSB+:RBX_CPLL_D_W];
  wire [3:0] cpll_wide_d = (cpll_wide_d_raw < RBX_CPLL_D_MIN[3:0]) ? RBX_CPLL_D_MIN[3:0] :
      (cpll_wide_d_raw > RBX_CPLL_D_MAX[3:0]) ? RBX_CPLL_D_MAX[3:0] : cpll_wide_d_raw;
  wire [3:0] cpll_track_d = (cpll_track_d_raw < RBX_CPLL_D_MIN[3:0]) ? RBX_CPLL_D_MIN[3:0] :
      (cpll_track_d_raw > RBX_CPLL_D_MAX[3:0]) ? RBX_CPLL_D_MAX[3:0] : cpll_track_d_raw;
  wire [3:0] cpll_d = cpll_wide ? cpll_wide_d : cpll_track_d - {1'b0, cpll_halvings};
  wire [21:0] cpll_wide_k1 = cpll_cfg[32*RBX_CPLL_W_WIDE_K1+:22];
  wire [21:0] cpll_track_k1 = cpll_cfg[32*RBX_CPLL_W_TRACK_K1+:22];
  wire [21:0] cpll_track_k2 = cpll_cfg[32*RBX_CPLL_W_TRACK_K2+:22];
  wire [21:0] cpll_track_k3 = cpll_cfg[32*RBX_CPLL_W_TRACK_K3+:22];

  // Four times the bandwidth takes 2, 4 and 6 off the K1, K2 and K3 shifts, and each halved dump
  // gives 1 and 2 back to K2 and K3. Level zero is the tracking set itself.
  wire [8:0] cpll_k1_shift = {3'b000, cpll_track_k1[21:16]} - {5'd0, cpll_level, 1'b0};
  wire [8:0] cpll_k2_shift = {3'b000, cpll_track_k2[21:16]} - {4'd0, cpll_level, 2'b00} +
      {6'd0, cpll_halvings};
  wire [8:0] cpll_k3_shift = {3'b000, cpll_track_k3[21:16]} - {4'd0, cpll_level, 2'b00} -
      {5'd0, cpll_level, 1'b0} + {5'd0, cpll_halvings, 1'b0};
  wire [5:0] cpll_k1_level = cpll_k1_shift[8] ? 6'd0 : (|cpll_k1_shift[7:6]) ? 6'd63 :
      cpll_k1_shift[5:0];
  wire [5:0] cpll_k2_level = cpll_k2_shift[8] ? 6'd0 : (|cpll_k2_shift[7:6]) ? 6'd63 :
      cpll_k2_shift[5:0];
  wire [5:0] cpll_k3_level = cpll_k3_shift[8] ? 6'd0 : (|cpll_k3_shift[7:6]) ? 6'd63 :
      cpll_k3_shift[5:0];

  wire [65:0] cpll_coef_live = cpll_wide ? {
    cpll_cfg[32*RBX_CPLL_W_WIDE_K3+:22],
    cpll_cfg[32*RBX_CPLL_W_WIDE_K2+:22],
    cpll_wide_k1
  } : {
    cpll_k3_level,
    cpll_track_k3[15:0],
    cpll_k2_level,
    cpll_track_k2[15:0],
    cpll_k1_level,
    cpll_track_k1[15:0]
  };

  // Latch the set on the last clock of each dump. The set and the active copy both change on the
  // boundary edge, while the update that follows belongs to the dump that has just ended.
  reg [65:0] cpll_coef_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpll_coef_q <= 66'd0;
    end else if (cpll_boundary) begin
      cpll_coef_q <= cpll_coef_live;
    end
  end

  wire [21:0] cpll_k1 = cpll_coef_q[21:0];
  wire [21:0] cpll_k2 = cpll_coef_q[43:22];
  wire [21:0] cpll_k3 = cpll_coef_q[65:44];

  // NCO
  wire cpll_nco_req;
  wire [39:0] cpll_nco_word;

  rbx_cpll_nco u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .nco_req       (cpll_nco_req),
      .nco_req_word  (cpll_nco_word),
      .apply_hold    (apply_hold),
      .cpll_phase    (cpll_phase),
      .cpll_freq     (cpll_freq),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new (cpll_freq_new),
      .cpll_apply    (cpll_apply)
  );

  // wipe-off and dump, whose sin/cos unit the false-lock detector borrows
  wire [19:0] cpll_fl_trig_phase;
  wire [15:0] cpll_trig_sin;
  wire [15:0] cpll_trig_cos;
  wire cpll_dump_valid;
  wire [23:0] cpll_dump_i;
  wire [23:0] cpll_dump_q;
  wire [3:0] cpll_dump_log2;

  rbx_cpll_wipe u_wipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .wipe_enable   (cpll_enable),
      .wipe_dump_log2(cpll_d),
      .cpll_phase    (cpll_phase),
      .agc_valid     (agc_valid),
      .agc_i         (agc_i),
      .agc_q         (agc_q),
      .wo_valid      (wo_valid),
      .wo_i          (wo_i),
      .wo_q          (wo_q),
      .dump_boundary (cpll_boundary),
      .dump_valid    (cpll_dump_valid),
      .dump_i        (cpll_dump_i),
      .dump_q        (cpll_dump_q),
      .dump_log2     (cpll_dump_log2),
      .trig_alt_phase(cpll_fl_trig_phase),
      .trig_sin      (cpll_trig_sin),
      .trig_cos      (cpll_trig_cos)
  );

  // amplitude and reciprocal
  wire [23:0] cpll_amp;
  wire [24:0] cpll_recip;
  wire [ 4:0] cpll_recip_norm;
  wire        cpll_recip_valid;

  rbx_cpll_det u_det (
      .clk        (clk),
      .rst_n      (rst_n),
      .dump_valid (cpll_dump_valid),
      .dump_i     (cpll_dump_i),
      .amp_shift  (cpll_loop[RBX_CPLL_LOOP_AMP_SHIFT_LSB+:4]),
      .amp_floor  (cpll_cfg[32*RBX_CPLL_W_AMP_FLOOR+:RBX_CPLL_AMP_W]),
      .amp        (cpll_amp),
      .recip      (cpll_recip),
      .recip_norm (cpll_recip_norm),
      .recip_valid(cpll_recip_valid)
  );

  // sequencer
  // cpll_run is the sequencer's loop_run, high while its state is PULL_IN or LOCK. In those states
  // the loop filter turns each dump into an NCO word, except a dump skipped while the reciprocal of
  // a new amplitude floor is formed. It is low in IDLE (EN clear), SEARCH and WAIT_ACQ, and in reset.
  wire [2:0] cpll_state;
  wire cpll_restart;
  wire cpll_preset_req;
  wire [39:0] cpll_preset_word;
  wire cpll_step_req;
  wire [39:0] cpll_step_word;
  wire cpll_lock_hit;
  wire cpll_loss_hit;
  wire cpll_fl_detect;
  wire cpll_fl_decided;
  wire [1:0] cpll_fl_index;
  wire cpll_fl_lower;

  // a false-lock step moves by the detecting offset, 2^24 per 1 MHz becomes 2^40 per 64 MHz
  wire [4*RBX_CPLL_FL_OFFSET_W-1:0] cpll_fl_offsets = {
    cpll_cfg[32*(RBX_CPLL_W_FL_OFFSET0+3)+:RBX_CPLL_FL_OFFSET_W],
    cpll_cfg[32*(RBX_CPLL_W_FL_OFFSET0+2)+:RBX_CPLL_FL_OFFSET_W],
    cpll_cfg[32*(RBX_CPLL_W_FL_OFFSET0+1)+:RBX_CPLL_FL_OFFSET_W],
    cpll_cfg[32*RBX_CPLL_W_FL_OFFSET0+:RBX_CPLL_FL_OFFSET_W]
  };
  reg [RBX_CPLL_FL_OFFSET_W-1:0] cpll_fl_offset_hit;

  always @(*) begin
    case (cpll_fl_index)
      2'd0: cpll_fl_offset_hit = cpll_fl_offsets[0+:RBX_CPLL_FL_OFFSET_W];
      2'd1: cpll_fl_offset_hit = cpll_fl_offsets[RBX_CPLL_FL_OFFSET_W+:RBX_CPLL_FL_OFFSET_W];
      2'd2: cpll_fl_offset_hit = cpll_fl_offsets[2*RBX_CPLL_FL_OFFSET_W+:RBX_CPLL_FL_OFFSET_W];
      default: cpll_fl_offset_hit = cpll_fl_offsets[3*RBX_CPLL_FL_OFFSET_W+:RBX_CPLL_FL_OFFSET_W];
    endcase
  end

  wire [39:0] cpll_fl_step_up = {6'd0, cpll_fl_offset_hit, 10'd0};
  wire [39:0] cpll_fl_step = cpll_fl_lower ? (~cpll_fl_step_up + 40'd1) : cpll_fl_step_up;

  rbx_cpll_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_enable    (cpll_enable),
      .preset_enable (cpll_ctrl[RBX_CPLL_CTRL_PRESET_EN]),
      .preset_freq   (cpll_preset),
      .timeout       (cpll_cfg[32*RBX_CPLL_W_TIMEOUT+:RBX_CPLL_TIMEOUT_W]),
      .boundary      (cpll_boundary),
      .wide_k1       (cpll_wide_k1),
      .track_k1      (cpll_track_k1),
      .wide_d        (cpll_wide_d),
      .track_d       (cpll_track_d),
      .settle        (cpll_cfg[32*RBX_CPLL_W_HANDOVER+RBX_CPLL_SETTLE_LSB+:RBX_CPLL_SETTLE_W]),
      .acq_done      (acq_done),
      .acq_found     (acq_found),
      .acq_freq      (acq_freq),
      .lock_hit      (cpll_lock_hit),
      .loss_hit      (cpll_loss_hit),
      .fl_detect     (cpll_fl_detect),
      .fl_decided    (cpll_fl_decided),
      .fl_step_enable(cpll_ctrl[RBX_CPLL_CTRL_FL_STEP]),
      .fl_step_word  (cpll_fl_step),
      .state         (cpll_state),
      .loop_run      (cpll_run),
      .track_set     (cpll_track),
      .wide_set      (cpll_wide),
      .level         (cpll_level),
      .level_halvings(cpll_halvings),
      .steps         (cpll_steps),
      .restart       (cpll_restart),
      .acq_start     (acq_start),
      .preset_req    (cpll_preset_req),
      .preset_word   (cpll_preset_word),
      .step_req      (cpll_step_req),
      .step_word     (cpll_step_word),
      .cpll_lock     (cpll_lock),
      .evt_lock      (evt_lock),
      .evt_loss      (evt_loss),
      .evt_timeout   (evt_timeout),
      .evt_false_lock(evt_false_lock)
  );

  // loop filter
  wire [23:0] cpll_err;
  wire [39:0] cpll_doppler;
  wire [39:0] cpll_rate;

  rbx_cpll_filt u_filt (
      .clk         (clk),
      .rst_n       (rst_n),
      .loop_run    (cpll_run),
      .dump_valid  (cpll_dump_valid),
      .dump_q      (cpll_dump_q),
      .dump_log2   (cpll_dump_log2),
      .next_log2   (cpll_d),
      .recip       (cpll_recip),
      .recip_norm  (cpll_recip_norm),
      .recip_valid (cpll_recip_valid),
      .coef_k1     (cpll_k1),
      .coef_k2     (cpll_k2),
      .coef_k3     (cpll_k3),
      .preset_req  (cpll_preset_req),
      .preset_word (cpll_preset_word),
      .step_req    (cpll_step_req),
      .step_word   (cpll_step_word),
      .nco_req     (cpll_nco_req),
      .nco_req_word(cpll_nco_word),
      .filt_err    (cpll_err),
      .filt_freq   (cpll_doppler),
      .filt_rate   (cpll_rate),
      .evt_sat     (evt_sat)
  );

  // lock detector
  wire [15:0] cpll_lock_i;
  wire [15:0] cpll_lock_q;
  wire [ 7:0] cpll_pass_run;
  wire [ 7:0] cpll_fail_run;
  wire [23:0] cpll_lock_power;

  rbx_cpll_lockdet u_lockdet (
      .clk          (clk),
      .rst_n        (rst_n),
      .lock_enable  (cpll_run),
      .lock_restart (cpll_restart),
      .locked       (cpll_lock),
      .wo_valid     (wo_valid),
      .wo_i         (wo_i),
      .wo_q         (wo_q),
      .lock_win_log2(cpll_lock_word[RBX_CPLL_LOCK_WIN_LSB+:RBX_CPLL_LOCK_WIN_W]),
      .lock_frac    (cpll_lock_word[RBX_CPLL_LOCK_FRAC_LSB+:RBX_CPLL_LOCK_FRAC_W]),
      .lock_floor   (cpll_cfg[32*RBX_CPLL_W_FLOOR+RBX_CPLL_FLOOR_LSB+:RBX_CPLL_FLOOR_W]),
      .lock_count   (cpll_count_word[RBX_CPLL_LOCK_CNT_LSB+:RBX_CPLL_CNT_W]),
      .loss_count   (cpll_count_word[RBX_CPLL_LOSS_CNT_LSB+:RBX_CPLL_CNT_W]),
      .lock_hit     (cpll_lock_hit),
      .loss_hit     (cpll_loss_hit),
      .lock_i       (cpll_lock_i),
      .lock_q       (cpll_lock_q),
      .pass_run     (cpll_pass_run),
      .fail_run     (cpll_fail_run),
      .window_power (cpll_lock_power)
  );

  // false-lock detector
  wire [127:0] cpll_fl_power;

  rbx_cpll_fldet u_fldet (
      .clk          (clk),
      .rst_n        (rst_n),
      .fl_enable    (cpll_ctrl[RBX_CPLL_CTRL_FL_EN] & cpll_lock),
      .wo_valid     (wo_valid),
      .wo_i         (wo_i),
      .wo_q         (wo_q),
      .fl_seg_log2  (cpll_fl_word[RBX_CPLL_FL_SEG_LSB+:RBX_CPLL_FL_SEG_W]),
      .fl_nseg_log2 (cpll_fl_word[RBX_CPLL_FL_NSEG_LSB+:RBX_CPLL_FL_NSEG_W]),
      .fl_ratio     (cpll_fl_word[RBX_CPLL_FL_RATIO_LSB+:RBX_CPLL_FL_RATIO_W]),
      .fl_offsets   (cpll_fl_offsets),
      .fl_trig_phase(cpll_fl_trig_phase),
      .fl_sin       (cpll_trig_sin),
      .fl_cos       (cpll_trig_cos),
      .fl_detect    (cpll_fl_detect),
      .fl_decided   (cpll_fl_decided),
      .fl_index     (cpll_fl_index),
      .fl_lower     (cpll_fl_lower),
      .fl_power     (cpll_fl_power)
  );

  // event counters and the false-lock marker
  reg [7:0] cpll_lock_events_q;
  reg [7:0] cpll_loss_events_q;
  reg [7:0] cpll_timeout_events_q;
  reg [7:0] cpll_fl_events_q;
  reg cpll_fl_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpll_lock_events_q    <= 8'd0;
      cpll_loss_events_q    <= 8'd0;
      cpll_timeout_events_q <= 8'd0;
      cpll_fl_events_q      <= 8'd0;
      cpll_fl_seen_q        <= 1'b0;
    end else begin
      if (evt_lock) cpll_lock_events_q <= cpll_lock_events_q + 8'd1;
      if (evt_loss) cpll_loss_events_q <= cpll_loss_events_q + 8'd1;
      if (evt_timeout) cpll_timeout_events_q <= cpll_timeout_events_q + 8'd1;
      if (evt_false_lock) cpll_fl_events_q <= cpll_fl_events_q + 8'd1;
      if (evt_false_lock) begin
        cpll_fl_seen_q <= 1'b1;
      end else if (cpll_state == RBX_CPLL_ST_SEARCH) begin
        cpll_fl_seen_q <= 1'b0;
      end
    end
  end

  // status words
  wire [31:0] cpll_stat_state;

  assign cpll_stat_state[RBX_CPLL_STATE_LSB+:3] = cpll_state;
  assign cpll_stat_state[3] = 1'b0;
  assign cpll_stat_state[RBX_CPLL_STATE_LOCK] = cpll_lock;
  assign cpll_stat_state[RBX_CPLL_STATE_TRACK_SET] = cpll_track;
  assign cpll_stat_state[RBX_CPLL_STATE_FALSE_LOCK] = cpll_fl_seen_q;
  assign cpll_stat_state[7] = 1'b0;
  assign cpll_stat_state[RBX_CPLL_STATE_D_LSB+:4] = cpll_d;
  assign cpll_stat_state[RBX_CPLL_STATE_FL_SIDE_LSB] = cpll_fl_lower;
  assign cpll_stat_state[15:13] = 3'd0;
  assign cpll_stat_state[RBX_CPLL_STATE_FL_INDEX_LSB+:2] = cpll_fl_index;
  assign cpll_stat_state[19:18] = 2'd0;
  assign cpll_stat_state[RBX_CPLL_STATE_STEP_LSB+:3] = cpll_steps;
  assign cpll_stat_state[31:23] = 9'd0;

  wire [32*16-1:0] cpll_stat = {
    {8'd0, cpll_lock_power},
    {2'b00, cpll_recip_norm, cpll_recip},
    {cpll_fl_events_q, cpll_timeout_events_q, cpll_loss_events_q, cpll_lock_events_q},
    cpll_fl_power,
    {16'd0, cpll_fail_run, cpll_pass_run},
    {cpll_lock_q, cpll_lock_i},
    {{8{cpll_amp[23]}}, cpll_amp},
    {{8{cpll_err[23]}}, cpll_err},
    {{24{cpll_rate[39]}}, cpll_rate[39:32]},
    cpll_rate[31:0],
    {{24{cpll_doppler[39]}}, cpll_doppler[39:32]},
    cpll_doppler[31:0],
    cpll_stat_state
  };

  assign stat_data = cpll_stat[32*NSTAT-1:0];

endmodule
