// Downlink carrier NCO with exact M/N turnaround
//
// In coherent mode each new uplink word F is turned into M*F = N*q + r while rbx_cpll waits out its apply
// latency, and q and r are loaded on the same apply edge as the uplink NCO loads F. Each clock the phase
// advances by q plus a carry from the remainder accumulator R, so N*dPhase + dR equals M times the uplink
// phase step exactly. A coherent or M/N commit reruns the divider for the waiting word and holds its apply
// until the result is there, or, with no word waiting, for the word in use and loads it at once. A new
// word that arrives during such a run waits for it. In non-coherent mode the increment is the register
// word. Commits only ever change increments, never the phase, so every switch is phase continuous.
// A change of the reference clears EXACT, keeps q and r, and divides the new reference's first word
// made after it, or its word in use if it makes no words. A channel reset of the reference counts
// as a change.
module rbx_xnco #(
    parameter integer NCFG  = 5,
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
    input  wire [        39:0] cpll_freq_next,
    input  wire                cpll_freq_new,
    input  wire                cpll_apply,
    input  wire [        39:0] cpll_freq,
    input  wire                ref_run,
    input  wire                ref_change,
    input  wire                ref_reset,
    output wire                apply_hold,
    output wire [        39:0] xnco_phase,
    output wire [        11:0] xnco_rem,
    output wire [        11:0] xnco_m,
    output wire [        11:0] xnco_n,
    output wire                xnco_exact
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_xnco_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NW = RBX_NCO_W;
  localparam integer MW = RBX_MN_W;
  localparam [MW-1:0] MN_ONE = {{(MW - 1) {1'b0}}, 1'b1};
  localparam [MW-1:0] N_RESET = RBX_XNCO_N_RESET[MW-1:0];

  // A commit that reruns the divider for the waiting word must have its result before the carrier
  // loop gives up holding the apply. Later such commits wait for that apply.
  localparam integer RATIO_CLOCKS = 24;
  localparam integer TAKE_LAST = RBX_APPLY_LATENCY - 1 + RBX_APPLY_HOLD_MAX - RATIO_CLOCKS;
  localparam integer WAIT_W = 7;
  localparam [WAIT_W-1:0] WAIT_LAST = TAKE_LAST[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_TOP = {WAIT_W{1'b1}};

  // Active configuration. Every clock is a boundary except the ones the unit defers: an apply, so
  // that a commit never lands on the edge that loads q and r, a clock late in a held apply for a
  // commit that reruns the divider, and the wait after a reference switch, so that the switch's run
  // uses the new M and N. The deferral also holds while the unit is disabled, where the idle rule
  // would otherwise take the commit at once.
  wire cfg_load;
  wire xnco_commit_late;
  wire xnco_switch_wait;

  // The reference's NCO phase drops to zero in the first clock of its channel reset (ref_reset),
  // so EXACT is masked in that clock and the reset is taken as a switch.
  wire xnco_ref_event = ref_change | ref_reset;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits and the frequency words are read from the source at the load
  wire [32*NCFG-1:0] xnco_cfg;
  // verilator lint_on UNUSEDSIGNAL

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_XNCO_CFG_RESET),
      .EN_BIT   (32 * RBX_XNCO_W_CTRL + RBX_XNCO_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (1'b1),
      .idle         (1'b0),
      .defer        (cpll_apply | xnco_commit_late | xnco_switch_wait),
      .cfg_ack      (cfg_ack),
      .cfg_load     (cfg_load),
      .cfg_active   (xnco_cfg)
  );

  // incoming configuration, for what changes on the load edge
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the config words are ignored
  wire [32*NCFG-1:0] cfg_src = cfg_reload ? cfg_committed : cfg_shadow;
  // verilator lint_on UNUSEDSIGNAL

  wire [31:0] xnco_src_ctrl = cfg_src[32*RBX_XNCO_W_CTRL+:32];
  wire [MW-1:0] xnco_src_m_raw = cfg_src[32*RBX_XNCO_W_M+RBX_XNCO_MN_LSB+:MW];
  wire [MW-1:0] xnco_src_n_raw = cfg_src[32*RBX_XNCO_W_N+RBX_XNCO_MN_LSB+:MW];
  // verilator lint_off UNUSEDSIGNAL
  // the frequency word has 40 bits
  wire [63:0] xnco_src_freq_pair = {
    cfg_src[32*RBX_XNCO_W_FREQ_HI+:32], cfg_src[32*RBX_XNCO_W_FREQ_LO+:32]
  };
  // verilator lint_on UNUSEDSIGNAL

  wire xnco_src_en = xnco_src_ctrl[RBX_XNCO_CTRL_EN];
  wire xnco_src_coherent = xnco_src_en & xnco_src_ctrl[RBX_XNCO_CTRL_COHERENT];

  // A zero M or N would divide by zero, so it is read as one.
  wire [MW-1:0] xnco_src_m = (xnco_src_m_raw == {MW{1'b0}}) ? MN_ONE : xnco_src_m_raw;
  wire [MW-1:0] xnco_src_n = (xnco_src_n_raw == {MW{1'b0}}) ? MN_ONE : xnco_src_n_raw;
  wire [NW-1:0] xnco_src_freq = xnco_src_freq_pair[NW-1:0];

  // active fields, M and N read as the source above
  wire [MW-1:0] xnco_m_raw = xnco_cfg[32*RBX_XNCO_W_M+RBX_XNCO_MN_LSB+:MW];
  wire [MW-1:0] xnco_n_raw = xnco_cfg[32*RBX_XNCO_W_N+RBX_XNCO_MN_LSB+:MW];
  wire xnco_en_q = xnco_cfg[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_EN];
  wire xnco_coherent_q = xnco_en_q & xnco_cfg[32*RBX_XNCO_W_CTRL+RBX_XNCO_CTRL_COHERENT];
  wire [MW-1:0] xnco_m_q = (xnco_m_raw == {MW{1'b0}}) ? MN_ONE : xnco_m_raw;
  wire [MW-1:0] xnco_n_q = (xnco_n_raw == {MW{1'b0}}) ? MN_ONE : xnco_n_raw;

  // what a load changes
  wire xnco_ratio_changed = (xnco_src_m != xnco_m_q) | (xnco_src_n != xnco_n_q);
  wire xnco_enter_coherent = cfg_load & xnco_src_coherent & (cfg_reload | ~xnco_coherent_q | xnco_ratio_changed);
  wire xnco_leave_coherent = cfg_load & ~xnco_src_coherent;

  // Uplink word tracking. After a reference switch the word in use is the new reference's, which is
  // copied from cpll_freq until its next apply.
  reg [NW-1:0] xnco_up_word_q;
  reg [NW-1:0] xnco_req_word_q;
  reg xnco_req_pending_q;
  reg [WAIT_W-1:0] xnco_wait_q;
  reg xnco_switch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xnco_up_word_q     <= {NW{1'b0}};
      xnco_req_word_q    <= {NW{1'b0}};
      xnco_req_pending_q <= 1'b0;
      xnco_wait_q        <= {WAIT_W{1'b0}};
    end else begin
      if (cpll_freq_new) begin
        xnco_req_word_q    <= cpll_freq_next;
        xnco_req_pending_q <= 1'b1;
        xnco_wait_q        <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else begin
        if (cpll_apply) begin
          xnco_req_pending_q <= 1'b0;
        end
        if (xnco_wait_q != WAIT_TOP) begin
          xnco_wait_q <= xnco_wait_q + 1'b1;
        end
      end
      if (cpll_apply) begin
        xnco_up_word_q <= cpll_freq_next;
      end else if (xnco_switch_q) begin
        xnco_up_word_q <= cpll_freq;
      end

      // the old reference's waiting word is forgotten
      if (xnco_ref_event) begin
        xnco_req_pending_q <= 1'b0;
      end
    end
  end

  // only a commit that reruns the divider waits
  assign xnco_commit_late = xnco_req_pending_q & (xnco_wait_q > WAIT_LAST) & xnco_src_coherent &
      (~xnco_coherent_q | xnco_ratio_changed);

  // Ratio requests. Every run of the divider starts from one of four causes: a new word, a commit
  // that enters coherent mode or changes M or N, a word queued behind a run for the word in use, and
  // a reference switch. A start abandons the run in flight. A run is for the waiting word, or for
  // the word in use when nothing waits. A new word during a run for the word in use is queued, so
  // that the result in flight is still loaded. Its own run then starts at most 23 clocks late and is
  // ready before its apply.
  //
  // A switch starts nothing in its decision clock. From the switch clock xnco_switch_q blocks every
  // load, so no result for the old reference is loaded, and the new reference's applies of words
  // made before the switch load nothing. The switch's run starts with the new reference's first
  // word, or at once in the first clock without an apply if that reference makes no words. A word
  // made before the switch can still be applied after that run has started, which changes the word
  // in use under it. Such an apply, the only one with no word waiting, arms the switch again.
  reg xnco_run_current_q;
  reg xnco_queued_q;
  wire xnco_ratio_busy;
  wire xnco_ratio_ready;
  wire xnco_current_busy = xnco_run_current_q & ~xnco_ratio_ready;
  wire xnco_request_word = cpll_freq_new & ~xnco_current_busy;
  wire xnco_request_commit = xnco_enter_coherent;
  wire xnco_request_queued = xnco_queued_q & ((xnco_run_current_q & xnco_ratio_ready) | cpll_apply);
  wire xnco_request_switch = xnco_switch_q & (cpll_freq_new | (~ref_run & ~cpll_apply));
  wire xnco_apply_unseen = cpll_apply & ~xnco_req_pending_q;
  wire xnco_ratio_start = ~xnco_ref_event &
      (xnco_request_word | xnco_request_commit | xnco_request_queued | xnco_request_switch);
  wire xnco_ratio_waiting = cpll_freq_new | xnco_req_pending_q;

  assign xnco_switch_wait = xnco_ref_event | (xnco_switch_q & ~xnco_request_switch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xnco_run_current_q <= 1'b0;
      xnco_queued_q      <= 1'b0;
      xnco_switch_q      <= 1'b0;
    end else begin
      if (xnco_ratio_start) begin
        xnco_run_current_q <= ~xnco_ratio_waiting | cpll_apply;
      end else if (cpll_apply) begin
        xnco_run_current_q <= 1'b1;
      end
      if (xnco_ratio_start | xnco_ref_event) begin
        xnco_queued_q <= 1'b0;
      end else if (cpll_freq_new) begin
        xnco_queued_q <= 1'b1;
      end
      if (xnco_ref_event | xnco_apply_unseen) begin
        xnco_switch_q <= 1'b1;
      end else if (xnco_request_switch) begin
        xnco_switch_q <= 1'b0;
      end
    end
  end

  wire [NW-1:0] xnco_in_use_word = xnco_switch_q ? cpll_freq : xnco_up_word_q;
  wire [NW-1:0] xnco_ratio_word = cpll_freq_new ? cpll_freq_next : xnco_req_pending_q ? xnco_req_word_q : xnco_in_use_word;
  wire [MW-1:0] xnco_ratio_m = cfg_load ? xnco_src_m : xnco_m_q;
  wire [MW-1:0] xnco_ratio_n = cfg_load ? xnco_src_n : xnco_n_q;
  wire [NW-1:0] xnco_ratio_q;
  wire [MW-1:0] xnco_ratio_r;

  rbx_xnco_ratio u_ratio (
      .clk(clk),
      .rst_n(rst_n),
      .start(xnco_ratio_start),
      .word(xnco_ratio_word),
      .m(xnco_ratio_m),
      .n(xnco_ratio_n),
      .busy(xnco_ratio_busy),
      .ready(xnco_ratio_ready),
      .q(xnco_ratio_q),
      .r(xnco_ratio_r)
  );

  // increments and exact flag
  reg [NW-1:0] xnco_inc_q;
  reg [MW-1:0] xnco_frac_q;
  reg [MW-1:0] xnco_rem_q;
  reg xnco_exact_q;

  // Load on the apply, or at once when the result is for the word in use. A due apply is held while
  // the result for the waiting word is not there yet, which only a commit can cause.
  wire xnco_waiting_ready = xnco_ratio_ready & ~xnco_run_current_q;
  wire xnco_switch_block = xnco_ref_event | xnco_switch_q;
  wire xnco_coherent_load = cpll_apply & xnco_coherent_q & xnco_waiting_ready & ~xnco_switch_block;
  wire xnco_current_load = xnco_coherent_q & xnco_ratio_ready & xnco_run_current_q & ~cpll_apply &
      ~xnco_switch_block;
  assign apply_hold = xnco_req_pending_q & (xnco_coherent_q | cfg_load) &
      (~xnco_waiting_ready | xnco_ratio_start);

  // Remainder accumulator. The carry for the next clock is formed a clock ahead from the next R and
  // the next threshold N - r, so the phase adder's carry input comes straight from a register.
  // A commit that lowers N can leave R at or above it. R is then cleared on the next clock without a
  // carry, which is harmless because xnco_exact is low until the next apply anyway.
  reg [MW-1:0] xnco_threshold_q;
  reg xnco_acc_over_q;
  reg xnco_carry_q;
  wire xnco_increment_load = xnco_coherent_load | xnco_current_load;
  wire xnco_mode_load = xnco_leave_coherent | xnco_enter_coherent;
  wire [MW-1:0] xnco_acc_step = xnco_rem_q + xnco_frac_q;
  wire [MW-1:0] xnco_acc_wrapped = xnco_rem_q - xnco_threshold_q;
  wire [MW-1:0] xnco_acc_next = xnco_acc_over_q ? {MW{1'b0}} : xnco_carry_q ? xnco_acc_wrapped : xnco_acc_step;
  wire [MW-1:0] xnco_threshold_next = xnco_mode_load ? xnco_src_n :
      xnco_increment_load ? xnco_n_q - xnco_ratio_r : xnco_threshold_q;
  wire xnco_over_next = cfg_load & (xnco_acc_next >= xnco_src_n);
  wire xnco_carry_next = ~xnco_over_next & (xnco_acc_next >= xnco_threshold_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xnco_inc_q <= {NW{1'b0}};
      xnco_frac_q <= {MW{1'b0}};
      xnco_threshold_q <= N_RESET;
      xnco_rem_q <= {MW{1'b0}};
      xnco_acc_over_q <= 1'b0;
      xnco_carry_q <= 1'b0;
      xnco_exact_q <= 1'b0;
    end else begin
      xnco_rem_q <= xnco_acc_next;
      xnco_acc_over_q <= xnco_over_next;
      xnco_carry_q <= xnco_carry_next;
      xnco_threshold_q <= xnco_threshold_next;

      if (xnco_increment_load) begin
        xnco_inc_q   <= xnco_ratio_q;
        xnco_frac_q  <= xnco_ratio_r;
        xnco_exact_q <= 1'b1;
      end else if (cpll_apply) begin
        xnco_exact_q <= 1'b0;
      end

      // The step on the switching edge still uses the old increments, so the relation holds across it.
      if (xnco_leave_coherent) begin
        xnco_inc_q   <= xnco_src_en ? xnco_src_freq : {NW{1'b0}};
        xnco_frac_q  <= {MW{1'b0}};
        xnco_exact_q <= 1'b0;
      end else if (xnco_enter_coherent) begin
        xnco_frac_q  <= {MW{1'b0}};
        xnco_exact_q <= 1'b0;
      end

      if (xnco_ref_event) begin
        xnco_exact_q <= 1'b0;
      end
    end
  end

  // Status of the divider. The ratio unit's busy and ready follow its latest start, whether or not
  // the result will ever be loaded, so BUSY and READY are kept to a run whose result is still due.
  // A run is due from a start in coherent mode until its load. A switch, an apply that arms the
  // switch again and a commit out of coherent mode drop it, because no result of it is loaded then.
  reg xnco_run_due_q;
  wire xnco_start_due = xnco_ratio_start & ~xnco_apply_unseen & ~xnco_leave_coherent &
      (xnco_coherent_q | xnco_enter_coherent);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xnco_run_due_q <= 1'b0;
    end else if (xnco_ratio_start) begin
      xnco_run_due_q <= xnco_start_due;
    end else if (xnco_ref_event | xnco_apply_unseen | xnco_leave_coherent | xnco_increment_load) begin
      xnco_run_due_q <= 1'b0;
    end
  end

  wire xnco_status_busy = xnco_ratio_start ? xnco_start_due & xnco_coherent_q :
      xnco_ratio_busy & xnco_run_due_q;
  wire xnco_status_ready = xnco_ratio_ready & xnco_run_due_q;

  // phase accumulator
  reg [NW-1:0] xnco_phase_q;
  wire [NW-1:0] xnco_phase_step = xnco_phase_q + xnco_inc_q;
  wire [NW-1:0] xnco_phase_carry = xnco_phase_q + xnco_inc_q + {{(NW - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xnco_phase_q <= {NW{1'b0}};
    end else begin
      xnco_phase_q <= xnco_carry_q ? xnco_phase_carry : xnco_phase_step;
    end
  end

  assign xnco_phase = xnco_phase_q;
  assign xnco_rem   = xnco_rem_q;
  assign xnco_m     = xnco_m_q;
  assign xnco_n     = xnco_n_q;
  assign xnco_exact = xnco_exact_q & ~ref_reset;

  // status words
  reg  [31:0] xnco_stat_state;
  reg  [31:0] xnco_stat_rem;
  wire [63:0] xnco_stat_q = {{(64 - NW) {xnco_inc_q[NW-1]}}, xnco_inc_q};

  always @(*) begin
    xnco_stat_state = 32'd0;
    xnco_stat_state[RBX_XNCO_STATE_EN] = xnco_en_q;
    xnco_stat_state[RBX_XNCO_STATE_COHERENT] = xnco_coherent_q;
    xnco_stat_state[RBX_XNCO_STATE_EXACT] = xnco_exact;
    xnco_stat_state[RBX_XNCO_STATE_BUSY] = xnco_status_busy;
    xnco_stat_state[RBX_XNCO_STATE_READY] = xnco_status_ready;
    xnco_stat_rem = 32'd0;
    xnco_stat_rem[RBX_XNCO_REM_ACC_LSB+:MW] = xnco_rem_q;
    xnco_stat_rem[RBX_XNCO_REM_STEP_LSB+:MW] = xnco_frac_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  // only the low 32*NSTAT bits are status
  wire [32*RBX_XNCO_NSTAT-1:0] xnco_stat_words;
  // verilator lint_on UNUSEDSIGNAL

  assign xnco_stat_words[32*RBX_XNCO_S_STATE+:32] = xnco_stat_state;
  assign xnco_stat_words[32*RBX_XNCO_S_Q_LO+:32] = xnco_stat_q[31:0];
  assign xnco_stat_words[32*RBX_XNCO_S_Q_HI+:32] = xnco_stat_q[63:32];
  assign xnco_stat_words[32*RBX_XNCO_S_REM+:32] = xnco_stat_rem;
  assign stat_data = xnco_stat_words[32*NSTAT-1:0];

endmodule
