// Ranging code acquisition by folding
//
// Each chip's Q integral from the DLL is added into one fold bin per component, at the generator's
// own phase of that component, so the composite may wrap at any time. After a window the bins of each
// component are correlated with every rotation of its sequence by 64 parallel accumulators. Less the
// mean over all phases, the best phase must beat the runner-up by a set ratio (the range clock a
// threshold instead). In code acquisition the corrected phases go to the DLL at a chip boundary. In
// code tracking every window checks that the generator still has the best phase of every component,
// and a set number of failed windows in a row ends code lock.
module rbx_racq #(
    parameter integer NCFG  = 4,
    parameter integer NSTAT = 6
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                rdll_fold_valid,
    input  wire [        23:0] rdll_fold_q,
    input  wire [        35:0] rdll_fold_phase,
    input  wire [         1:0] rdll_state,
    input  wire                rdll_chip_end,
    input  wire [        35:0] rdll_comp_phase,
    input  wire [        41:0] rdll_comp_len,
    input  wire [       383:0] rdll_comp_seq,
    input  wire [         2:0] rdll_rclk_sel,
    output wire                racq_load,
    output wire [        35:0] racq_phase,
    output wire                racq_done,
    output wire                racq_ok,
    output wire                evt_done,
    output wire                evt_fail,
    output wire                evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_rdll_regs.vh"
  `include "rbx_racq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCOMP = RBX_RDLL_NCOMP;
  localparam integer LW = RBX_RDLL_LEN_W;
  localparam integer PW = RBX_RDLL_PHASE_W;
  localparam integer BW = RBX_RACQ_BIN_W;
  localparam integer CW = RBX_RACQ_CORR_W;
  localparam integer AW = 9;
  localparam integer EW = CW + PW + 2;
  localparam integer MUL_A = EW;
  localparam integer MUL_B = RBX_RACQ_RATIO_W + 1;
  localparam integer MUL_P = MUL_A + MUL_B;

  localparam [2:0] EV_INIT = 3'd0;
  localparam [2:0] EV_ACC = 3'd1;
  localparam [2:0] EV_SCAN = 3'd2;
  localparam [2:0] EV_TEST = 3'd3;
  localparam [2:0] EV_NEXT = 3'd4;

  // active configuration, taken at the end of a window
  wire [32*NCFG-1:0] racq_cfg;
  reg [2:0] racq_st_q;
  reg racq_report_q;

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_RACQ_CFG_RESET),
      .EN_BIT   (32 * RBX_RACQ_W_CTRL + RBX_RACQ_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (racq_report_q),
      .idle         (racq_st_q == RBX_RACQ_ST_IDLE),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      // verilator lint_off PINCONNECTEMPTY
      // the unit reads its settings from the active copy alone
      .cfg_load     (),
      // verilator lint_on PINCONNECTEMPTY
      .cfg_active   (racq_cfg)
  );

  wire racq_en = racq_cfg[32*RBX_RACQ_W_CTRL+RBX_RACQ_CTRL_EN];

  wire [3:0] racq_shift = racq_cfg[32*RBX_RACQ_W_CTRL+RBX_RACQ_CTRL_SHIFT_LSB+:RBX_RACQ_SHIFT_W];
  wire [23:0] racq_window_raw = racq_cfg[32*RBX_RACQ_W_WINDOW+:RBX_RACQ_WINDOW_W];
  wire [23:0] racq_window = (racq_window_raw < RBX_RACQ_WINDOW_MIN[23:0]) ? RBX_RACQ_WINDOW_MIN[23:0] : racq_window_raw;
  wire [15:0] racq_ratio = racq_cfg[32*RBX_RACQ_W_RATIO+:RBX_RACQ_RATIO_W];
  wire [RBX_RACQ_THR_W-1:0] racq_thr = racq_cfg[32*RBX_RACQ_W_CLK_THR+:RBX_RACQ_THR_W];
  wire [RBX_RACQ_LOSS_WIN_W-1:0] racq_loss_raw = racq_cfg[32*RBX_RACQ_W_CTRL+RBX_RACQ_CTRL_LOSS_WIN_LSB+:RBX_RACQ_LOSS_WIN_W];
  wire [RBX_RACQ_LOSS_WIN_W-1:0] racq_loss_win = (racq_loss_raw == {RBX_RACQ_LOSS_WIN_W{1'b0}}) ?
      RBX_RACQ_LOSS_WIN_DEFAULT[RBX_RACQ_LOSS_WIN_W-1:0] : racq_loss_raw;

  // component words padded to eight entries for the 3-bit indices
  wire [8*LW-1:0] racq_len_pad = {{(2 * LW) {1'b0}}, rdll_comp_len};
  wire [8*64-1:0] racq_seq_pad = {128'd0, rdll_comp_seq};

  wire racq_dll_acq = (rdll_state == RBX_RDLL_ST_ACQ);
  wire racq_dll_track = (rdll_state == RBX_RDLL_ST_TRACK);
  wire racq_dll_run = racq_dll_acq | racq_dll_track;

  // fold input scaled by 2^-shift, rounded half to even
  wire signed [BW-1:0] racq_fold_in = rdll_fold_q;
  wire signed [BW-1:0] racq_fold_quo = racq_fold_in >>> racq_shift;
  wire [BW-1:0] racq_fold_rem = rdll_fold_q & ((24'd1 << racq_shift) - 24'd1);
  wire [BW-1:0] racq_fold_half = (24'd1 << racq_shift) >> 1;
  wire racq_fold_up = (racq_shift != 4'd0) &&
      ((racq_fold_rem > racq_fold_half) || (racq_fold_rem == racq_fold_half && racq_fold_quo[0]));
  wire signed [BW-1:0] racq_fold_scaled = racq_fold_quo + {{(BW - 1) {1'b0}}, racq_fold_up};

  // fold RAM
  reg racq_ram_ce;
  reg racq_ram_we;
  reg [AW-1:0] racq_ram_addr;
  reg [BW-1:0] racq_ram_wdata;
  wire [BW-1:0] racq_ram_rdata;

  rbx_ram_sp #(
      .DEPTH(RBX_RACQ_DEPTH),
      .WIDTH(BW)
  ) u_fold_ram (
      .clk  (clk),
      .ce   (racq_ram_ce),
      .we   (racq_ram_we),
      .addr (racq_ram_addr),
      .wdata(racq_ram_wdata),
      .rdata(racq_ram_rdata)
  );

  // fold read-modify-write engine
  reg racq_rmw_busy_q;
  reg racq_rmw_wr_q;
  reg [2:0] racq_rmw_k_q;
  reg signed [BW-1:0] racq_x_q;
  reg [47:0] racq_ph_q;
  reg [23:0] racq_chips_q;
  reg racq_sat_q;
  reg racq_sat_seen_q;

  wire [LW-1:0] racq_rmw_len = racq_len_pad[racq_rmw_k_q*LW+:LW];
  // A component of length 0 or 1 is left out, so its bin is never touched and cannot saturate.
  wire racq_rmw_used = (racq_rmw_len >= 7'd2);
  wire racq_rmw_first = ({17'd0, racq_rmw_len} > racq_chips_q);
  // the bin sum has a carry select on its upper half, because the RAM output arrives late
  localparam integer BIN_LOW_W = BW / 2;
  wire [BIN_LOW_W:0] racq_bin_low = {1'b0, racq_ram_rdata[BIN_LOW_W-1:0]} +
      {1'b0, racq_x_q[BIN_LOW_W-1:0]};
  wire [BW-BIN_LOW_W:0] racq_bin_high = {racq_ram_rdata[BW-1], racq_ram_rdata[BW-1:BIN_LOW_W]} +
      {racq_x_q[BW-1], racq_x_q[BW-1:BIN_LOW_W]};
  wire [BW-BIN_LOW_W:0] racq_bin_high_up = {racq_ram_rdata[BW-1], racq_ram_rdata[BW-1:BIN_LOW_W]} +
      {racq_x_q[BW-1], racq_x_q[BW-1:BIN_LOW_W]} + {{(BW - BIN_LOW_W) {1'b0}}, 1'b1};
  wire signed [BW:0] racq_bin_sum = {
    racq_bin_low[BIN_LOW_W] ? racq_bin_high_up : racq_bin_high, racq_bin_low[BIN_LOW_W-1:0]
  };
  wire racq_bin_over = (racq_bin_sum[BW] != racq_bin_sum[BW-1]);
  wire [BW-1:0] racq_bin_next = racq_rmw_first ? racq_x_q :
      racq_bin_over ? (racq_bin_sum[BW] ? {1'b1, {(BW - 1) {1'b0}}} : {1'b0, {(BW - 1) {1'b1}}}) :
      racq_bin_sum[BW-1:0];
  wire [AW-1:0] racq_rmw_addr = {racq_rmw_k_q, racq_ph_q[racq_rmw_k_q*PW+:PW]};
  wire racq_rmw_last = racq_rmw_busy_q & racq_rmw_wr_q & (racq_rmw_k_q == NCOMP[2:0] - 3'd1);

  // A length change, or a fold phase beyond its length after a load that raced one, restarts the
  // window, because the first L chips overwrite the L bins only while the phases step by one from
  // the window start. Folds stay out until the first chip stepped at the new lengths, since the
  // chip in progress and the fold in flight still carry the old phases.
  reg [NCOMP*LW-1:0] racq_len_q;
  reg [1:0] racq_settle_q;
  reg racq_fold_fits;
  integer f;

  always @(*) begin
    racq_fold_fits = 1'b1;
    for (f = 0; f < NCOMP; f = f + 1) begin
      if (rdll_comp_len[f*LW+:LW] >= 7'd2 &&
          {1'b0, rdll_fold_phase[f*PW+:PW]} >= rdll_comp_len[f*LW+:LW])
        racq_fold_fits = 1'b0;
    end
  end

  wire racq_restart = (rdll_comp_len != racq_len_q) | (rdll_fold_valid & ~racq_fold_fits);
  wire racq_settled = (racq_settle_q == 2'd0);

  // post-correlation state
  reg [2:0] racq_ev_q;
  reg [2:0] racq_k_q;
  reg [6:0] racq_j_q;
  reg racq_rd_valid_q;
  reg racq_rd_valid_s2;
  reg [BW-1:0] racq_rd_data_s2;
  reg [63:0] racq_rot_q;
  reg signed [CW-1:0] racq_acc_q[0:63];
  reg signed [CW-1:0] racq_best_q;
  reg signed [CW-1:0] racq_second_q;
  reg [PW-1:0] racq_best_idx_q;
  reg [3:0] racq_test_q;
  reg signed [EW-1:0] racq_corr_sum_q;
  reg signed [EW-1:0] racq_best_c_q;
  reg signed [EW-1:0] racq_second_c_q;
  reg [NCOMP-1:0] racq_pass_q;
  reg [35:0] racq_off_q;
  reg signed [CW-1:0] racq_clock_corr_q;

  wire [LW-1:0] racq_len = racq_len_pad[racq_k_q*LW+:LW];
  wire [63:0] racq_seq = racq_seq_pad[racq_k_q*64+:64];
  wire racq_is_clock = (racq_k_q == rdll_rclk_sel);
  wire signed [CW-1:0] racq_rd_ext = {{(CW - BW) {racq_rd_data_s2[BW-1]}}, racq_rd_data_s2};

  // The fold RAM word is registered before the 64 accumulators, because its output alone cannot
  // drive them within the clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      racq_rd_valid_s2 <= 1'b0;
      racq_rd_data_s2  <= {BW{1'b0}};
    end else begin
      racq_rd_valid_s2 <= racq_rd_valid_q;
      racq_rd_data_s2  <= racq_ram_rdata;
    end
  end

  // Ratio test on the correlations less their mean, scaled by L to avoid a divide: L x best - sum
  // against the ratio times L x second - sum. A DC in Q (a carrier phase error leaks cos(index)
  // sin(error) into it) and the composite's own mean add the same amount to every phase, which
  // would otherwise pull the runner-up towards the best.
  reg signed  [MUL_A-1:0] racq_mul_a;
  reg signed  [MUL_B-1:0] racq_mul_b;
  wire signed [MUL_P-1:0] racq_mul_p;

  always @(*) begin
    case (racq_test_q)
      4'd0: begin
        racq_mul_a = {{(EW - CW) {racq_best_q[CW-1]}}, racq_best_q};
        racq_mul_b = {{(MUL_B - LW) {1'b0}}, racq_len};
      end
      4'd1: begin
        racq_mul_a = {{(EW - CW) {racq_second_q[CW-1]}}, racq_second_q};
        racq_mul_b = {{(MUL_B - LW) {1'b0}}, racq_len};
      end
      default: begin
        racq_mul_a = racq_second_c_q;
        racq_mul_b = {1'b0, racq_ratio};
      end
    endcase
  end

  rbx_mul #(
      .A_W(MUL_A),
      .B_W(MUL_B),
      .STAGES(4)
  ) u_ratio_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a(racq_mul_a),
      .b(racq_mul_b),
      // verilator lint_off PINCONNECTEMPTY
      .out_valid(),
      // verilator lint_on PINCONNECTEMPTY
      .p(racq_mul_p)
  );

  // verilator lint_off UNUSEDSIGNAL
  // L x best and L x second take no more than EW + 1 bits
  wire signed [MUL_P-1:0] racq_centred = racq_mul_p - {{(MUL_P - EW) {racq_corr_sum_q[EW-1]}}, racq_corr_sum_q};
  // verilator lint_on UNUSEDSIGNAL
  wire signed [MUL_P-1:0] racq_best_scaled = {
    {(MUL_P - EW - RBX_RACQ_RATIO_FRAC) {racq_best_c_q[EW-1]}},
    racq_best_c_q,
    {RBX_RACQ_RATIO_FRAC{1'b0}}
  };
  wire racq_ratio_pass = (racq_best_c_q > 0) && (racq_best_scaled > racq_mul_p);
  wire racq_clock_pass = (racq_best_q >= $signed({1'b0, racq_thr}));

  // report: all components passed, and in tracking no offset
  wire racq_all_pass = &racq_pass_q;
  wire racq_no_offset = (racq_off_q == 36'd0);
  wire racq_window_ok = racq_all_pass & (racq_dll_acq | racq_no_offset);

  // load phases: generator phase of the next chip plus the offset, modulo the length
  reg [35:0] racq_target;
  reg [6:0] racq_sum;
  reg [PW-1:0] racq_wrap;
  integer k;

  always @(*) begin
    for (k = 0; k < NCOMP; k = k + 1) begin
      racq_sum = {1'b0, rdll_comp_phase[k*PW+:PW]} + {1'b0, racq_off_q[k*PW+:PW]} + 7'd1;
      racq_wrap = racq_sum[PW-1:0] - rdll_comp_len[k*LW+:PW];
      if (rdll_comp_len[k*LW+:LW] < 7'd2) racq_target[k*PW+:PW] = {PW{1'b0}};
      else if (racq_sum >= rdll_comp_len[k*LW+:LW])
        racq_target[k*PW+:PW] = racq_wrap;
      else racq_target[k*PW+:PW] = racq_sum[PW-1:0];
    end
  end

  // sequencer
  reg [1:0] racq_load_step_q;
  reg [35:0] racq_phase_q;
  reg racq_load_q;
  reg racq_done_q;
  reg racq_ok_q;
  reg racq_evt_done_q;
  reg racq_evt_fail_q;
  reg racq_last_ok_q;
  reg [15:0] racq_windows_q;
  reg [15:0] racq_fails_q;
  reg [RBX_RACQ_LOSS_WIN_W-1:0] racq_miss_q;
  wire racq_loss_reached = ({1'b0, racq_miss_q} + 5'd1 >= {1'b0, racq_loss_win});
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      racq_st_q <= RBX_RACQ_ST_IDLE;
      racq_rmw_busy_q <= 1'b0;
      racq_rmw_wr_q <= 1'b0;
      racq_rmw_k_q <= 3'd0;
      racq_x_q <= {BW{1'b0}};
      racq_ph_q <= 48'd0;
      racq_chips_q <= 24'd0;
      racq_sat_q <= 1'b0;
      racq_sat_seen_q <= 1'b0;
      racq_len_q <= {(NCOMP * LW) {1'b0}};
      racq_settle_q <= 2'd0;
      racq_ev_q <= EV_INIT;
      racq_k_q <= 3'd0;
      racq_j_q <= 7'd0;
      racq_rd_valid_q <= 1'b0;
      racq_rot_q <= 64'd0;
      racq_best_q <= {CW{1'b0}};
      racq_second_q <= {CW{1'b0}};
      racq_best_idx_q <= {PW{1'b0}};
      racq_test_q <= 4'd0;
      racq_corr_sum_q <= {EW{1'b0}};
      racq_best_c_q <= {EW{1'b0}};
      racq_second_c_q <= {EW{1'b0}};
      racq_pass_q <= {NCOMP{1'b0}};
      racq_off_q <= 36'd0;
      racq_clock_corr_q <= {CW{1'b0}};
      racq_load_step_q <= 2'd0;
      racq_phase_q <= 36'd0;
      racq_load_q <= 1'b0;
      racq_done_q <= 1'b0;
      racq_ok_q <= 1'b0;
      racq_evt_done_q <= 1'b0;
      racq_evt_fail_q <= 1'b0;
      racq_last_ok_q <= 1'b0;
      racq_windows_q <= 16'd0;
      racq_fails_q <= 16'd0;
      racq_miss_q <= {RBX_RACQ_LOSS_WIN_W{1'b0}};
      racq_report_q <= 1'b0;
      for (p = 0; p < 64; p = p + 1) racq_acc_q[p] <= {CW{1'b0}};
    end else begin
      racq_load_q <= 1'b0;
      racq_done_q <= 1'b0;
      racq_evt_done_q <= 1'b0;
      racq_evt_fail_q <= 1'b0;
      racq_sat_q <= 1'b0;
      racq_report_q <= 1'b0;
      racq_rd_valid_q <= 1'b0;

      // length settling
      racq_len_q <= rdll_comp_len;
      if (racq_restart) racq_settle_q <= 2'd2;
      else if (racq_settle_q == 2'd2 && rdll_chip_end) racq_settle_q <= 2'd1;
      else if (racq_settle_q == 2'd1 && rdll_fold_valid) racq_settle_q <= 2'd0;

      if (!racq_en || !racq_dll_run) begin
        racq_st_q <= RBX_RACQ_ST_IDLE;
        racq_rmw_busy_q <= 1'b0;
        racq_load_step_q <= 2'd0;
        racq_miss_q <= {RBX_RACQ_LOSS_WIN_W{1'b0}};
      end else if (racq_restart) begin
        racq_st_q <= RBX_RACQ_ST_IDLE;
        racq_rmw_busy_q <= 1'b0;
        racq_load_step_q <= 2'd0;
      end else begin
        case (racq_st_q)
          RBX_RACQ_ST_IDLE: begin
            racq_chips_q <= 24'd0;
            racq_st_q <= racq_dll_track ? RBX_RACQ_ST_SKIP : RBX_RACQ_ST_FOLD;
          end

          // The first fold after the phases were loaded still carries the old phases, so it is dropped.
          RBX_RACQ_ST_SKIP: begin
            racq_chips_q <= 24'd0;
            if (racq_dll_track && rdll_fold_valid) racq_st_q <= RBX_RACQ_ST_FOLD;
          end

          RBX_RACQ_ST_FOLD: begin
            if (!racq_rmw_busy_q) begin
              if (rdll_fold_valid && racq_settled) begin
                racq_x_q <= racq_fold_scaled;
                racq_ph_q <= {12'd0, rdll_fold_phase};
                racq_rmw_busy_q <= 1'b1;
                racq_rmw_wr_q <= 1'b0;
                racq_rmw_k_q <= 3'd0;
              end
            end else if (!racq_rmw_wr_q) begin
              racq_rmw_wr_q <= 1'b1;
            end else begin
              racq_rmw_wr_q <= 1'b0;
              if (racq_rmw_used && !racq_rmw_first && racq_bin_over) begin
                racq_sat_q <= 1'b1;
                racq_sat_seen_q <= 1'b1;
              end
              if (racq_rmw_last) begin
                racq_rmw_busy_q <= 1'b0;
                racq_chips_q <= racq_chips_q + 24'd1;
                if (racq_chips_q + 24'd1 >= racq_window) begin
                  racq_st_q <= RBX_RACQ_ST_EVAL;
                  racq_ev_q <= EV_INIT;
                  racq_k_q  <= 3'd0;
                end
              end else begin
                racq_rmw_k_q <= racq_rmw_k_q + 3'd1;
              end
            end
          end

          RBX_RACQ_ST_EVAL: begin
            case (racq_ev_q)
              EV_INIT: begin
                racq_rot_q <= racq_seq;
                racq_j_q <= 7'd0;
                racq_best_q <= {1'b1, {(CW - 1) {1'b0}}};
                racq_second_q <= {1'b1, {(CW - 1) {1'b0}}};
                racq_best_idx_q <= {PW{1'b0}};
                racq_corr_sum_q <= {EW{1'b0}};
                for (p = 0; p < 64; p = p + 1) racq_acc_q[p] <= {CW{1'b0}};
                if (racq_len < 7'd2) begin
                  racq_pass_q[racq_k_q] <= 1'b1;
                  racq_off_q[racq_k_q*PW+:PW] <= {PW{1'b0}};
                  racq_ev_q <= EV_NEXT;
                end else begin
                  racq_ev_q <= EV_ACC;
                end
              end

              // one bin a clock, the sequence register rotates by one chip per bin
              EV_ACC: begin
                if (racq_j_q < racq_len) begin
                  racq_j_q <= racq_j_q + 7'd1;
                  racq_rd_valid_q <= 1'b1;
                end
                if (racq_rd_valid_s2) begin
                  for (p = 0; p < 64; p = p + 1) begin
                    if (p < racq_len) begin
                      if (racq_rot_q[p]) racq_acc_q[p] <= racq_acc_q[p] + racq_rd_ext;
                      else racq_acc_q[p] <= racq_acc_q[p] - racq_rd_ext;
                      if (p == {25'd0, racq_len} - 1) racq_rot_q[p] <= racq_rot_q[0];
                      else racq_rot_q[p] <= racq_rot_q[(p+1)&63];
                    end
                  end
                end else if (racq_j_q != 7'd0 && !racq_rd_valid_q) begin
                  racq_j_q  <= 7'd0;
                  racq_ev_q <= EV_SCAN;
                end
              end

              // correlations stream out of accumulator 0, phase index in racq_j_q
              EV_SCAN: begin
                for (p = 0; p < 63; p = p + 1) racq_acc_q[p] <= racq_acc_q[p+1];
                racq_corr_sum_q <= racq_corr_sum_q + {{(EW - CW) {racq_acc_q[0][CW-1]}}, racq_acc_q[0]};
                if (racq_acc_q[0] > racq_best_q) begin
                  racq_second_q <= racq_best_q;
                  racq_best_q <= racq_acc_q[0];
                  racq_best_idx_q <= racq_j_q[PW-1:0];
                end else if (racq_acc_q[0] > racq_second_q) begin
                  racq_second_q <= racq_acc_q[0];
                end
                if (racq_j_q + 7'd1 >= racq_len) begin
                  racq_ev_q   <= EV_TEST;
                  racq_test_q <= 4'd0;
                end
                racq_j_q <= racq_j_q + 7'd1;
              end

              // L x best at test 4, L x second at test 5, the ratio product at test 10
              EV_TEST: begin
                racq_test_q <= racq_test_q + 4'd1;
                if (racq_test_q == 4'd4) racq_best_c_q <= racq_centred[EW-1:0];
                if (racq_test_q == 4'd5) racq_second_c_q <= racq_centred[EW-1:0];
                if (racq_test_q == 4'd10) begin
                  racq_pass_q[racq_k_q] <= racq_is_clock ? racq_clock_pass : racq_ratio_pass;
                  racq_off_q[racq_k_q*PW+:PW] <= racq_best_idx_q;
                  if (racq_is_clock) racq_clock_corr_q <= racq_best_q;
                  racq_ev_q <= EV_NEXT;
                end
              end

              default: begin
                if (racq_k_q == NCOMP[2:0] - 3'd1) begin
                  racq_st_q <= RBX_RACQ_ST_REPORT;
                  racq_load_step_q <= 2'd0;
                end else begin
                  racq_k_q  <= racq_k_q + 3'd1;
                  racq_ev_q <= EV_INIT;
                end
              end
            endcase
          end

          // In acquisition a good result waits for a chip end, takes the next chip's phases and asks the
          // DLL to load them at the chip end after that, which is at least 30 clocks away.
          default: begin
            if (racq_dll_acq && racq_all_pass) begin
              case (racq_load_step_q)
                2'd0: if (rdll_chip_end) racq_load_step_q <= 2'd1;
                2'd1: begin
                  racq_phase_q <= racq_target;
                  racq_load_step_q <= 2'd2;
                end
                default: begin
                  racq_load_q <= 1'b1;
                  racq_done_q <= 1'b1;
                  racq_ok_q <= 1'b1;
                  racq_evt_done_q <= 1'b1;
                  racq_last_ok_q <= 1'b1;
                  racq_windows_q <= racq_windows_q + 16'd1;
                  racq_miss_q <= {RBX_RACQ_LOSS_WIN_W{1'b0}};
                  racq_report_q <= 1'b1;
                  racq_load_step_q <= 2'd0;
                  racq_chips_q <= 24'd0;
                  racq_st_q <= RBX_RACQ_ST_SKIP;
                end
              endcase
            end else begin
              racq_done_q <= 1'b1;
              racq_ok_q <= racq_window_ok | (racq_dll_track & ~racq_loss_reached);
              racq_evt_fail_q <= ~racq_window_ok;
              racq_last_ok_q <= racq_window_ok;
              racq_windows_q <= racq_windows_q + 16'd1;
              if (racq_window_ok) racq_miss_q <= {RBX_RACQ_LOSS_WIN_W{1'b0}};
              else if (racq_miss_q != {RBX_RACQ_LOSS_WIN_W{1'b1}})
                racq_miss_q <= racq_miss_q + 4'd1;
              if (!racq_window_ok) racq_fails_q <= racq_fails_q + 16'd1;
              racq_report_q <= 1'b1;
              racq_chips_q <= 24'd0;
              racq_st_q <= RBX_RACQ_ST_FOLD;
            end
          end
        endcase
      end
    end
  end

  // RAM port: fold read-modify-write or post-correlation read
  always @(*) begin
    racq_ram_ce = 1'b0;
    racq_ram_we = 1'b0;
    racq_ram_addr = {AW{1'b0}};
    racq_ram_wdata = racq_bin_next;
    if (racq_st_q == RBX_RACQ_ST_FOLD && racq_rmw_busy_q) begin
      racq_ram_ce   = racq_rmw_used;
      racq_ram_we   = racq_rmw_wr_q;
      racq_ram_addr = racq_rmw_addr;
    end else if (racq_st_q == RBX_RACQ_ST_EVAL && racq_ev_q == EV_ACC) begin
      racq_ram_ce   = (racq_j_q < racq_len);
      racq_ram_addr = {racq_k_q, racq_j_q[PW-1:0]};
    end
  end

  // status
  reg [32*NSTAT-1:0] racq_stat;

  always @(*) begin
    racq_stat = {32 * NSTAT{1'b0}};
    racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_LSB+:3] = racq_st_q;
    racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_OK] = racq_last_ok_q;
    racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_SAT] = racq_sat_seen_q;
    racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_PASS_LSB+:NCOMP] = racq_pass_q;
    racq_stat[32*RBX_RACQ_S_STATE+RBX_RACQ_STATE_MISS_LSB+:RBX_RACQ_LOSS_WIN_W] = racq_miss_q;
    for (k = 0; k < 4; k = k + 1) begin
      racq_stat[32*RBX_RACQ_S_OFFSET_A+8*k+:PW] = racq_off_q[k*PW+:PW];
    end
    for (k = 0; k < 2; k = k + 1) begin
      racq_stat[32*RBX_RACQ_S_OFFSET_B+8*k+:PW] = racq_off_q[(k+4)*PW+:PW];
    end
    racq_stat[32*RBX_RACQ_S_COUNTS+:16] = racq_windows_q;
    racq_stat[32*RBX_RACQ_S_COUNTS+16+:16] = racq_fails_q;
    racq_stat[32*RBX_RACQ_S_CLOCK_CORR+:32] = {
      {(32 - CW) {racq_clock_corr_q[CW-1]}}, racq_clock_corr_q
    };
    racq_stat[32*RBX_RACQ_S_CHIPS+:24] = racq_chips_q;
  end

  assign stat_data  = racq_stat;
  assign racq_load  = racq_load_q;
  assign racq_phase = racq_phase_q;
  assign racq_done  = racq_done_q;
  assign racq_ok    = racq_ok_q;
  assign evt_done   = racq_evt_done_q;
  assign evt_fail   = racq_evt_fail_q;
  assign evt_sat    = racq_sat_q;

endmodule
