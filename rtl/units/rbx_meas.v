// Measurement latch: carrier and code phase, Doppler and a time tag, taken on one clock
//
// A free-running clock counter and a 32-bit carrier cycle count per channel run from the core
// reset. Each cycle count follows the carry and borrow of its channel's uplink NCO adder, so it and
// the NCO phase form one 72-bit phase. A PPS rising edge or a commit with SW_LATCH copies every
// field of both channels and the active reference into the snapshot on the same clock, and a read
// of the SEQ word marks the snapshot as read, which is what the overrun flag checks.
module rbx_meas #(
    parameter integer BUILD = 0,
    parameter integer NCFG  = 1,
    parameter integer NSTAT = 23
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                stat_rd,
    input  wire [         4:0] stat_rd_index,
    input  wire                pps_sync,
    input  wire [        39:0] cpll_phase,
    input  wire [        39:0] cpll_freq,
    input  wire [        63:0] cpll_rate,
    input  wire [        39:0] cpll1_phase,
    input  wire [        39:0] cpll1_freq,
    input  wire [        63:0] cpll1_rate,
    input  wire                ref_sel,
    input  wire [        35:0] rdll_comp_phase,
    input  wire [        39:0] rdll_code_phase,
    input  wire [        47:0] rdll_chip_count,
    output wire                evt_latch,
    output wire                evt_overrun
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_meas_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer EN_BIT = 32 * RBX_MEAS_W_CTRL + RBX_MEAS_CTRL_EN;
  localparam integer PPS_EN_BIT = 32 * RBX_MEAS_W_CTRL + RBX_MEAS_CTRL_PPS_EN;
  localparam integer SW_BIT = 32 * RBX_MEAS_W_CTRL + RBX_MEAS_CTRL_SW_LATCH;
  localparam integer CYC_W = RBX_MEAS_CYCLES_W;
  localparam integer TAG_W = RBX_MEAS_TAG_W;
  localparam integer SEQ_W = RBX_MEAS_SEQ_NUM_W;
  localparam integer FRAC_W = RBX_NCO_W - RBX_MEAS_CHIP_FRAC_LSB;

  // The unit has no boundary, so every commit is taken in the clock after it is requested.
  wire [32*NCFG-1:0] cfg_active;

  rbx_cfg_active #(
      .NCFG(NCFG),
      .CFG_RESET(RBX_MEAS_CFG_RESET),
      .EN_BIT(EN_BIT)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (1'b1),
      .idle         (1'b1),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      // verilator lint_off PINCONNECTEMPTY
      .cfg_load     (),
      // verilator lint_on PINCONNECTEMPTY
      .cfg_active   (cfg_active)
  );

  wire meas_en = cfg_active[EN_BIT];
  wire meas_pps_en = cfg_active[PPS_EN_BIT];

  // latch requests
  reg  meas_pps_prev_q;
  reg  meas_pps_rise_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_pps_prev_q <= 1'b0;
      meas_pps_rise_q <= 1'b0;
    end else begin
      meas_pps_prev_q <= pps_sync;
      meas_pps_rise_q <= pps_sync & ~meas_pps_prev_q;
    end
  end

  wire meas_latch_pps = meas_pps_rise_q & meas_en & meas_pps_en;
  wire meas_latch_sw = cfg_ack & cfg_shadow[EN_BIT] & cfg_shadow[SW_BIT];
  wire meas_latch = meas_latch_pps | meas_latch_sw;

  // time tag
  reg [TAG_W-1:0] meas_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_tag_q <= {TAG_W{1'b0}};
    end else begin
      meas_tag_q <= meas_tag_q + {{(TAG_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Carrier cycles of each channel: carry or borrow of the NCO adder in this clock, with a carry
  // select on the upper half so that the counter waits for half a carry chain.
  localparam integer LOW_W = RBX_NCO_W / 2;
  localparam integer HIGH_W = RBX_NCO_W - LOW_W + 2;

  wire [2*RBX_NCO_W-1:0] meas_phase_all = {cpll1_phase, cpll_phase};
  wire [2*RBX_NCO_W-1:0] meas_freq_all = {cpll1_freq, cpll_freq};
  wire [2*CYC_W-1:0] meas_cycles_all;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_chan
      wire [RBX_NCO_W-1:0] phase = meas_phase_all[RBX_NCO_W*c+:RBX_NCO_W];
      wire [RBX_NCO_W-1:0] freq = meas_freq_all[RBX_NCO_W*c+:RBX_NCO_W];
      wire [LOW_W:0] nco_low = {1'b0, phase[LOW_W-1:0]} + {1'b0, freq[LOW_W-1:0]};
      wire [HIGH_W-1:0] nco_phase_high = {2'b00, phase[RBX_NCO_W-1:LOW_W]};
      wire [HIGH_W-1:0] nco_freq_high = {{2{freq[RBX_NCO_W-1]}}, freq[RBX_NCO_W-1:LOW_W]};
      wire [HIGH_W-1:0] nco_high = nco_phase_high + nco_freq_high;
      wire [HIGH_W-1:0] nco_high_up = nco_phase_high + nco_freq_high +
          {{(HIGH_W - 1) {1'b0}}, 1'b1};
      // verilator lint_off UNUSEDSIGNAL
      // only the carry and borrow bits are used
      wire [RBX_NCO_W+1:0] nco_sum = {nco_low[LOW_W] ? nco_high_up : nco_high, nco_low[LOW_W-1:0]};
      // verilator lint_on UNUSEDSIGNAL
      wire cycle_down = nco_sum[RBX_NCO_W+1];
      wire cycle_up = nco_sum[RBX_NCO_W] & ~nco_sum[RBX_NCO_W+1];

      // The count takes each carry or borrow one clock late, and the snapshot adds the one still
      // in flight, so it holds exactly the count of the clocks before the latch.
      reg cycle_up_q;
      reg cycle_down_q;
      reg [CYC_W-1:0] cycles_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cycle_up_q   <= 1'b0;
          cycle_down_q <= 1'b0;
          cycles_q     <= {CYC_W{1'b0}};
        end else begin
          cycle_up_q   <= cycle_up;
          cycle_down_q <= cycle_down;
          if (cycle_up_q) begin
            cycles_q <= cycles_q + {{(CYC_W - 1) {1'b0}}, 1'b1};
          end else if (cycle_down_q) begin
            cycles_q <= cycles_q - {{(CYC_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      assign meas_cycles_all[CYC_W*c+:CYC_W] = cycles_q + {{(CYC_W - 1) {cycle_down_q}},
          cycle_up_q | cycle_down_q};
    end
  endgenerate

  wire [CYC_W-1:0] meas_cycles_now = meas_cycles_all[0+:CYC_W];
  wire [CYC_W-1:0] meas_cycles1_now = meas_cycles_all[CYC_W+:CYC_W];

  // read tracking
  wire meas_seq_read = stat_rd & (stat_rd_index == RBX_MEAS_S_SEQ[4:0]);
  reg meas_unread_q;
  wire meas_overrun = meas_latch & meas_unread_q & ~meas_seq_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_unread_q <= 1'b0;
    end else if (meas_latch) begin
      meas_unread_q <= 1'b1;
    end else if (meas_seq_read || !meas_en) begin
      meas_unread_q <= 1'b0;
    end
  end

  // snapshot
  reg [SEQ_W-1:0] meas_seq_q;
  reg meas_src_pps_q;
  reg meas_src_sw_q;
  reg meas_lost_q;
  reg [CYC_W-1:0] meas_snap_cycles_q;
  reg [RBX_NCO_W-1:0] meas_snap_phase_q;
  reg [35:0] meas_snap_comp_q;
  reg [FRAC_W-1:0] meas_snap_chip_frac_q;
  reg [47:0] meas_snap_chips_q;
  reg [RBX_NCO_W-1:0] meas_snap_freq_q;
  reg [63:0] meas_snap_rate_q;
  reg [TAG_W-1:0] meas_snap_tag_q;
  reg meas_snap_ref_q;
  reg [CYC_W-1:0] meas_snap_cycles1_q;
  reg [RBX_NCO_W-1:0] meas_snap_phase1_q;
  reg [RBX_NCO_W-1:0] meas_snap_freq1_q;
  reg [63:0] meas_snap_rate1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_seq_q            <= {SEQ_W{1'b0}};
      meas_src_pps_q        <= 1'b0;
      meas_src_sw_q         <= 1'b0;
      meas_lost_q           <= 1'b0;
      meas_snap_cycles_q    <= {CYC_W{1'b0}};
      meas_snap_phase_q     <= {RBX_NCO_W{1'b0}};
      meas_snap_comp_q      <= 36'd0;
      meas_snap_chip_frac_q <= {FRAC_W{1'b0}};
      meas_snap_chips_q     <= 48'd0;
      meas_snap_freq_q      <= {RBX_NCO_W{1'b0}};
      meas_snap_rate_q      <= 64'd0;
      meas_snap_tag_q       <= {TAG_W{1'b0}};
      meas_snap_ref_q       <= 1'b0;
      meas_snap_cycles1_q   <= {CYC_W{1'b0}};
      meas_snap_phase1_q    <= {RBX_NCO_W{1'b0}};
      meas_snap_freq1_q     <= {RBX_NCO_W{1'b0}};
      meas_snap_rate1_q     <= 64'd0;
    end else if (meas_latch) begin
      meas_seq_q            <= meas_seq_q + {{(SEQ_W - 1) {1'b0}}, 1'b1};
      meas_src_pps_q        <= meas_latch_pps;
      meas_src_sw_q         <= meas_latch_sw;
      meas_lost_q           <= meas_overrun;
      meas_snap_cycles_q    <= meas_cycles_now;
      meas_snap_phase_q     <= cpll_phase;
      meas_snap_comp_q      <= rdll_comp_phase;
      meas_snap_chip_frac_q <= rdll_code_phase[RBX_NCO_W-1:RBX_MEAS_CHIP_FRAC_LSB];
      meas_snap_chips_q     <= rdll_chip_count;
      meas_snap_freq_q      <= cpll_freq;
      meas_snap_rate_q      <= cpll_rate;
      meas_snap_tag_q       <= meas_tag_q;
      meas_snap_ref_q       <= ref_sel;
      meas_snap_cycles1_q   <= meas_cycles1_now;
      meas_snap_phase1_q    <= cpll1_phase;
      meas_snap_freq1_q     <= cpll1_freq;
      meas_snap_rate1_q     <= cpll1_rate;
    end
  end

  // events, one clock after the latch clock
  reg meas_evt_latch_q;
  reg meas_evt_overrun_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_evt_latch_q   <= 1'b0;
      meas_evt_overrun_q <= 1'b0;
    end else begin
      meas_evt_latch_q   <= meas_latch;
      meas_evt_overrun_q <= meas_overrun;
    end
  end

  // status words
  reg [32*NSTAT-1:0] meas_stat;
  integer k;

  always @(*) begin
    meas_stat = {32 * NSTAT{1'b0}};
    meas_stat[32*RBX_MEAS_S_SEQ+RBX_MEAS_SEQ_NUM_LSB+:SEQ_W] = meas_seq_q;
    meas_stat[32*RBX_MEAS_S_SEQ+RBX_MEAS_SEQ_PPS] = meas_src_pps_q;
    meas_stat[32*RBX_MEAS_S_SEQ+RBX_MEAS_SEQ_SW] = meas_src_sw_q;
    meas_stat[32*RBX_MEAS_S_SEQ+RBX_MEAS_SEQ_LOST] = meas_lost_q;
    meas_stat[32*RBX_MEAS_S_SEQ+RBX_MEAS_SEQ_REF] = meas_snap_ref_q;
    meas_stat[32*RBX_MEAS_S_CARR_CYCLES+:32] = meas_snap_cycles_q;
    meas_stat[32*RBX_MEAS_S_CARR_FRAC_LO+:32] = meas_snap_phase_q[31:0];
    meas_stat[32*RBX_MEAS_S_CARR_FRAC_HI+:8] = meas_snap_phase_q[39:32];
    for (k = 0; k < 4; k = k + 1) begin
      meas_stat[32*RBX_MEAS_S_CODE_PHASE_LO+8*k+:6] = meas_snap_comp_q[6*k+:6];
    end
    for (k = 0; k < 2; k = k + 1) begin
      meas_stat[32*RBX_MEAS_S_CODE_PHASE_HI+8*k+:6] = meas_snap_comp_q[6*(k+4)+:6];
    end
    meas_stat[32*RBX_MEAS_S_CHIP_FRAC+:32] = meas_snap_chip_frac_q;
    meas_stat[32*RBX_MEAS_S_CHIPS_LO+:32] = meas_snap_chips_q[31:0];
    meas_stat[32*RBX_MEAS_S_CHIPS_HI+:16] = meas_snap_chips_q[47:32];
    meas_stat[32*RBX_MEAS_S_DOPPLER_LO+:32] = meas_snap_freq_q[31:0];
    meas_stat[32*RBX_MEAS_S_DOPPLER_HI+:32] = {{24{meas_snap_freq_q[39]}}, meas_snap_freq_q[39:32]};
    meas_stat[32*RBX_MEAS_S_RATE_LO+:32] = meas_snap_rate_q[31:0];
    meas_stat[32*RBX_MEAS_S_RATE_HI+:32] = meas_snap_rate_q[63:32];
    meas_stat[32*RBX_MEAS_S_TAG_LO+:32] = meas_snap_tag_q[31:0];
    meas_stat[32*RBX_MEAS_S_TAG_HI+:16] = meas_snap_tag_q[47:32];
    meas_stat[32*RBX_MEAS_S_STATE+RBX_MEAS_STATE_EN] = meas_en;
    meas_stat[32*RBX_MEAS_S_STATE+RBX_MEAS_STATE_PPS_EN] = meas_pps_en;
    meas_stat[32*RBX_MEAS_S_STATE+RBX_MEAS_STATE_UNREAD] = meas_unread_q;
    meas_stat[32*RBX_MEAS_S_STATE+RBX_MEAS_STATE_BUILD_LSB+:2] = BUILD[1:0];
    meas_stat[32*RBX_MEAS_S_CH1_CARR_CYCLES+:32] = meas_snap_cycles1_q;
    meas_stat[32*RBX_MEAS_S_CH1_CARR_FRAC_LO+:32] = meas_snap_phase1_q[31:0];
    meas_stat[32*RBX_MEAS_S_CH1_CARR_FRAC_HI+:8] = meas_snap_phase1_q[39:32];
    meas_stat[32*RBX_MEAS_S_CH1_DOPPLER_LO+:32] = meas_snap_freq1_q[31:0];
    meas_stat[32*RBX_MEAS_S_CH1_DOPPLER_HI+:32] = {
      {24{meas_snap_freq1_q[39]}}, meas_snap_freq1_q[39:32]
    };
    meas_stat[32*RBX_MEAS_S_CH1_RATE_LO+:32] = meas_snap_rate1_q[31:0];
    meas_stat[32*RBX_MEAS_S_CH1_RATE_HI+:32] = meas_snap_rate1_q[63:32];
  end

  // verilator lint_off UNUSEDSIGNAL
  // CTRL bits above SW_LATCH are reserved, the active SW_LATCH bit has no use after the commit, and
  // code phase bits below 2^-32 chip are left out of CHIP_FRAC
  wire meas_unused = &{1'b0, cfg_active, rdll_code_phase[RBX_MEAS_CHIP_FRAC_LSB-1:0]};
  // verilator lint_on UNUSEDSIGNAL

  assign stat_data   = meas_stat;
  assign evt_latch   = meas_evt_latch_q;
  assign evt_overrun = meas_evt_overrun_q;

endmodule
