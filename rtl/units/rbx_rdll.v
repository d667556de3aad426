// Ranging chip DLL with code generator and ranging sequencer
//
// The DLL tracks the uplink code on Q of the carrier wipe-off with early, prompt and late correlators,
// a normalized early-minus-late discriminator and a carrier-aided second-order loop on a 40-bit code NCO.
// The sequencer first tracks the range clock alone, then waits while rbx_racq folds the per-chip Q
// integrals, then switches to the full composite after racq loads the component phases at a chip
// boundary. Code lock is only ever asserted in code tracking, and it drops on a weak prompt, on carrier
// loss, or when racq finds a component phase that differs from the generator's.
module rbx_rdll #(
    parameter integer NCFG  = 26,
    parameter integer NSTAT = 12
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                wo_valid,
    input  wire [        15:0] wo_i,
    input  wire [        15:0] wo_q,
    input  wire [        39:0] cpll_freq,
    input  wire                cpll_lock,
    input  wire                racq_load,
    input  wire [        35:0] racq_phase,
    input  wire                racq_done,
    input  wire                racq_ok,
    output wire [        39:0] rdll_code_phase,
    output wire [        39:0] rdll_code_freq,
    output wire                rdll_chip_end,
    output wire                rdll_chip,
    output wire                rdll_chip_next,
    output wire [        35:0] rdll_comp_phase,
    output wire [        47:0] rdll_chip_count,
    output wire                rdll_fold_valid,
    output wire [        23:0] rdll_fold_q,
    output wire [        35:0] rdll_fold_phase,
    output wire [        41:0] rdll_comp_len,
    output wire [       383:0] rdll_comp_seq,
    output wire [         2:0] rdll_rclk_sel,
    output wire                rdll_code_lock,
    output wire [         1:0] rdll_state,
    output wire                evt_lock,
    output wire                evt_loss,
    output wire                evt_sat
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_rdll_regs.vh"
  // verilator lint_on UNUSEDPARAM
  localparam integer NCOMP = RBX_RDLL_NCOMP;
  localparam integer LW = RBX_RDLL_LEN_W;
  localparam integer WW = RBX_RDLL_WEIGHT_W;

  // verilator lint_off UNUSEDSIGNAL
  // wo_i is part of the stream but the DLL works on Q only
  wire [15:0] rdll_unused_i = wo_i;
  // verilator lint_on UNUSEDSIGNAL

  // active configuration, taken at the end of a dump
  wire [32*NCFG-1:0] rdll_cfg;
  wire rdll_dump_valid;

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_RDLL_CFG_RESET),
      .EN_BIT   (32 * RBX_RDLL_W_CTRL + RBX_RDLL_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (rdll_dump_valid),
      .idle         (1'b0),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      // verilator lint_off PINCONNECTEMPTY
      // the unit reads its settings from the active copy alone
      .cfg_load     (),
      // verilator lint_on PINCONNECTEMPTY
      .cfg_active   (rdll_cfg)
  );

  wire rdll_en = rdll_cfg[32*RBX_RDLL_W_CTRL+RBX_RDLL_CTRL_EN];

  wire [31:0] rdll_ctrl = rdll_cfg[32*RBX_RDLL_W_CTRL+:32];
  wire rdll_quarter = rdll_ctrl[RBX_RDLL_CTRL_QUARTER];
  wire rdll_aid_en = rdll_ctrl[RBX_RDLL_CTRL_AID_EN];
  wire [2:0] rdll_sel = rdll_ctrl[RBX_RDLL_CTRL_RCLK_LSB+:RBX_RDLL_SEL_W];
  wire [3:0] rdll_d_raw = rdll_ctrl[RBX_RDLL_CTRL_D_LSB+:RBX_RDLL_D_W];
  wire [3:0] rdll_d = (rdll_d_raw < RBX_RDLL_D_MIN[3:0]) ? RBX_RDLL_D_MIN[3:0] :
      (rdll_d_raw > RBX_RDLL_D_MAX[3:0]) ? RBX_RDLL_D_MAX[3:0] : rdll_d_raw;
  wire [3:0] rdll_amp_shift = rdll_ctrl[RBX_RDLL_CTRL_AMP_SHIFT_LSB+:RBX_RDLL_AMP_SHIFT_W];
  wire [7:0] rdll_lock_cnt = rdll_ctrl[RBX_RDLL_CTRL_LOCK_CNT_LSB+:RBX_RDLL_CNT_W];
  wire [7:0] rdll_loss_cnt = rdll_ctrl[RBX_RDLL_CTRL_LOSS_CNT_LSB+:RBX_RDLL_CNT_W];
  wire [39:0] rdll_nominal = {
    rdll_cfg[32*RBX_RDLL_W_FREQ_HI+:8], rdll_cfg[32*RBX_RDLL_W_FREQ_LO+:32]
  };
  wire [19:0] rdll_lock_thr = rdll_cfg[32*RBX_RDLL_W_LOCK_THR+:RBX_RDLL_AMP_W];

  reg [41:0] rdll_len;
  reg [47:0] rdll_weight;
  reg [383:0] rdll_seq;
  integer k;

  always @(*) begin
    for (k = 0; k < NCOMP; k = k + 1) begin
      rdll_len[k*LW+:LW] = rdll_cfg[32*(RBX_RDLL_W_COMP0+k)+RBX_RDLL_COMP_LEN_LSB+:LW];
      if (rdll_len[k*LW+:LW] > 7'd64) rdll_len[k*LW+:LW] = 7'd64;
      rdll_weight[k*WW+:WW] = rdll_cfg[32*(RBX_RDLL_W_COMP0+k)+RBX_RDLL_COMP_WEIGHT_LSB+:WW];
      rdll_seq[k*64+:64] = rdll_cfg[32*(RBX_RDLL_W_SEQ0+2*k)+:64];
    end
  end

  // sequencer state
  reg [1:0] rdll_state_q;
  wire rdll_load_done;
  wire rdll_load_pending;

  // code generator
  wire [39:0] rdll_freq;
  wire rdll_prev;

  rbx_rdll_gen u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .gen_en(rdll_en),
      .gen_freq(rdll_freq),
      .gen_composite(rdll_state_q == RBX_RDLL_ST_TRACK),
      .gen_rclk_sel(rdll_sel),
      .gen_len(rdll_len),
      .gen_weight(rdll_weight),
      .gen_seq(rdll_seq),
      .gen_load_req(racq_load & (rdll_state_q == RBX_RDLL_ST_ACQ)),
      .gen_load_cancel(rdll_state_q != RBX_RDLL_ST_ACQ),
      .gen_load_phase(racq_phase),
      .gen_phase(rdll_code_phase),
      .gen_chip_end(rdll_chip_end),
      .gen_chip_prev(rdll_prev),
      .gen_chip(rdll_chip),
      .gen_chip_next(rdll_chip_next),
      .gen_comp_phase(rdll_comp_phase),
      .gen_chip_count(rdll_chip_count),
      .gen_load_pending(rdll_load_pending),
      .gen_load_done(rdll_load_done)
  );

  // correlators
  wire rdll_fold_sat;
  wire [19:0] rdll_early;
  wire [19:0] rdll_prompt;
  wire [19:0] rdll_late;

  rbx_rdll_corr u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .corr_en(rdll_en),
      .corr_quarter(rdll_quarter),
      .corr_d(rdll_d),
      .wo_valid(wo_valid),
      .wo_q(wo_q),
      .code_phase(rdll_code_phase),
      .chip_prev(rdll_prev),
      .chip(rdll_chip),
      .chip_next(rdll_chip_next),
      .chip_end(rdll_chip_end),
      .comp_phase(rdll_comp_phase),
      .dump_valid(rdll_dump_valid),
      .dump_early(rdll_early),
      .dump_prompt(rdll_prompt),
      .dump_late(rdll_late),
      .fold_valid(rdll_fold_valid),
      .fold_q(rdll_fold_q),
      .fold_phase(rdll_fold_phase),
      .fold_sat(rdll_fold_sat)
  );

  // loop
  wire rdll_update;
  wire [19:0] rdll_amp;
  wire [23:0] rdll_err;
  wire [23:0] rdll_recip;
  wire [63:0] rdll_integ;
  wire rdll_loop_sat;

  rbx_rdll_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .loop_en(rdll_en),
      .dump_valid(rdll_dump_valid),
      .loop_amp_abs(rdll_load_done),
      .dump_early(rdll_early),
      .dump_prompt(rdll_prompt),
      .dump_late(rdll_late),
      .loop_nominal(rdll_nominal),
      .loop_k1(rdll_cfg[32*RBX_RDLL_W_K1+:22]),
      .loop_k2(rdll_cfg[32*RBX_RDLL_W_K2+:22]),
      .loop_aid_en(rdll_aid_en),
      .loop_aid_ratio(rdll_cfg[32*RBX_RDLL_W_AID+:RBX_RDLL_AID_W]),
      .cpll_freq(cpll_freq),
      .loop_amp_shift(rdll_amp_shift),
      .loop_amp_floor(rdll_cfg[32*RBX_RDLL_W_AMP_FLOOR+:RBX_RDLL_AMP_W]),
      .loop_freq(rdll_freq),
      .loop_update(rdll_update),
      .loop_amplitude(rdll_amp),
      .loop_error(rdll_err),
      .loop_recip(rdll_recip),
      .loop_integ(rdll_integ),
      .loop_sat(rdll_loop_sat)
  );

  // ranging sequencer
  wire [19:0] rdll_amp_mag = rdll_amp[19] ? -rdll_amp : rdll_amp;
  wire rdll_strong = (rdll_amp_mag >= rdll_lock_thr);
  reg [7:0] rdll_lock_run_q;
  reg [7:0] rdll_loss_run_q;
  reg rdll_evt_lock_q;
  reg rdll_evt_loss_q;
  wire rdll_lock_reached = ({1'b0, rdll_lock_run_q} + 9'd1 >= {1'b0, rdll_lock_cnt});
  wire rdll_loss_reached = ({1'b0, rdll_loss_run_q} + 9'd1 >= {1'b0, rdll_loss_cnt});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdll_state_q    <= RBX_RDLL_ST_CLOCK;
      rdll_lock_run_q <= 8'd0;
      rdll_loss_run_q <= 8'd0;
      rdll_evt_lock_q <= 1'b0;
      rdll_evt_loss_q <= 1'b0;
    end else begin
      rdll_evt_lock_q <= 1'b0;
      rdll_evt_loss_q <= 1'b0;
      if (!rdll_en) begin
        rdll_state_q    <= RBX_RDLL_ST_CLOCK;
        rdll_lock_run_q <= 8'd0;
        rdll_loss_run_q <= 8'd0;
      end else if (!cpll_lock) begin
        rdll_state_q    <= RBX_RDLL_ST_CLOCK;
        rdll_lock_run_q <= 8'd0;
        rdll_loss_run_q <= 8'd0;
        rdll_evt_loss_q <= (rdll_state_q == RBX_RDLL_ST_TRACK);
      end else begin
        case (rdll_state_q)
          RBX_RDLL_ST_CLOCK: begin
            if (rdll_update) begin
              if (!rdll_strong) begin
                rdll_lock_run_q <= 8'd0;
              end else if (rdll_lock_reached) begin
                rdll_state_q    <= RBX_RDLL_ST_ACQ;
                rdll_lock_run_q <= 8'd0;
                rdll_loss_run_q <= 8'd0;
              end else begin
                rdll_lock_run_q <= rdll_lock_run_q + 8'd1;
              end
            end
          end
          RBX_RDLL_ST_ACQ: begin
            if (rdll_load_done) begin
              rdll_state_q    <= RBX_RDLL_ST_TRACK;
              rdll_loss_run_q <= 8'd0;
              rdll_evt_lock_q <= 1'b1;
            end else if (rdll_update) begin
              if (rdll_strong) begin
                rdll_loss_run_q <= 8'd0;
              end else if (rdll_loss_reached) begin
                rdll_state_q    <= RBX_RDLL_ST_CLOCK;
                rdll_loss_run_q <= 8'd0;
              end else begin
                rdll_loss_run_q <= rdll_loss_run_q + 8'd1;
              end
            end
          end
          RBX_RDLL_ST_TRACK: begin
            if (racq_done && !racq_ok) begin
              rdll_state_q    <= RBX_RDLL_ST_CLOCK;
              rdll_loss_run_q <= 8'd0;
              rdll_evt_loss_q <= 1'b1;
            end else if (rdll_update) begin
              if (rdll_strong) begin
                rdll_loss_run_q <= 8'd0;
              end else if (rdll_loss_reached) begin
                rdll_state_q    <= RBX_RDLL_ST_CLOCK;
                rdll_loss_run_q <= 8'd0;
                rdll_evt_loss_q <= 1'b1;
              end else begin
                rdll_loss_run_q <= rdll_loss_run_q + 8'd1;
              end
            end
          end
          default: rdll_state_q <= RBX_RDLL_ST_CLOCK;
        endcase
      end
    end
  end

  // status
  reg [32*NSTAT-1:0] rdll_stat;

  always @(*) begin
    rdll_stat = {32 * NSTAT{1'b0}};
    rdll_stat[32*RBX_RDLL_S_STATE+RBX_RDLL_STATE_LSB+:2] = rdll_state_q;
    rdll_stat[32*RBX_RDLL_S_STATE+RBX_RDLL_STATE_LOCK] = (rdll_state_q == RBX_RDLL_ST_TRACK);
    rdll_stat[32*RBX_RDLL_S_STATE+RBX_RDLL_STATE_LOAD_PENDING] = rdll_load_pending;
    rdll_stat[32*RBX_RDLL_S_STATE+RBX_RDLL_STATE_LOCK_RUN_LSB+:8] = rdll_lock_run_q;
    rdll_stat[32*RBX_RDLL_S_STATE+RBX_RDLL_STATE_LOSS_RUN_LSB+:8] = rdll_loss_run_q;
    rdll_stat[32*RBX_RDLL_S_FREQ_LO+:32] = rdll_freq[31:0];
    rdll_stat[32*RBX_RDLL_S_FREQ_HI+:8] = rdll_freq[39:32];
    rdll_stat[32*RBX_RDLL_S_INT_LO+:32] = rdll_integ[31:0];
    rdll_stat[32*RBX_RDLL_S_INT_HI+:32] = rdll_integ[63:32];
    rdll_stat[32*RBX_RDLL_S_AMPLITUDE+:32] = {{12{rdll_amp[19]}}, rdll_amp};
    rdll_stat[32*RBX_RDLL_S_ERROR+:32] = {{8{rdll_err[23]}}, rdll_err};
    rdll_stat[32*RBX_RDLL_S_RECIP+:24] = rdll_recip;
    for (k = 0; k < 4; k = k + 1) begin
      rdll_stat[32*RBX_RDLL_S_PHASE_A+8*k+:6] = rdll_comp_phase[6*k+:6];
    end
    for (k = 0; k < 2; k = k + 1) begin
      rdll_stat[32*RBX_RDLL_S_PHASE_B+8*k+:6] = rdll_comp_phase[6*(k+4)+:6];
    end
    rdll_stat[32*RBX_RDLL_S_COUNT_LO+:32] = rdll_chip_count[31:0];
    rdll_stat[32*RBX_RDLL_S_COUNT_HI+:16] = rdll_chip_count[47:32];
  end

  assign stat_data      = rdll_stat;
  assign rdll_code_freq = rdll_freq;
  assign rdll_comp_len  = rdll_len;
  assign rdll_comp_seq  = rdll_seq;
  assign rdll_rclk_sel  = rdll_sel;
  assign rdll_code_lock = (rdll_state_q == RBX_RDLL_ST_TRACK);
  assign rdll_state     = rdll_state_q;
  assign evt_lock       = rdll_evt_lock_q;
  assign evt_loss       = rdll_evt_loss_q;
  assign evt_sat        = rdll_loop_sat | rdll_fold_sat;

endmodule
