// Carrier sequencer
//
// Idle while disabled. A search presets the frequency integrator from the register word, or starts
// an acquisition and presets from its estimate, then pulls in on the wide coefficient set. After
// lock the loop narrows through the tracking set widened by 4^k, k counting down to zero, so every
// step is at most a factor of four. Each step is taken at a dump boundary once the set in use has
// run for SETTLE of its loop time constants. A pull-in timeout or a loss of lock starts a new
// search, and a false lock can step the loop by the detecting offset and pull in again. Without
// the step a false lock is reported once, until a decision finds none or lock ends.
module rbx_cpll_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_enable,
    input  wire        preset_enable,
    input  wire [39:0] preset_freq,
    input  wire [15:0] timeout,
    input  wire        boundary,
    input  wire [21:0] wide_k1,
    input  wire [21:0] track_k1,
    input  wire [ 3:0] wide_d,
    input  wire [ 3:0] track_d,
    input  wire [ 7:0] settle,
    input  wire        acq_done,
    input  wire        acq_found,
    input  wire [39:0] acq_freq,
    input  wire        lock_hit,
    input  wire        loss_hit,
    input  wire        fl_detect,
    input  wire        fl_decided,
    input  wire        fl_step_enable,
    input  wire [39:0] fl_step_word,
    output wire [ 2:0] state,
    output wire        loop_run,
    output wire        track_set,
    output wire        wide_set,
    output wire [ 2:0] level,
    output wire [ 2:0] level_halvings,
    output wire [ 2:0] steps,
    output wire        restart,
    output wire        acq_start,
    output wire        preset_req,
    output wire [39:0] preset_word,
    output wire        step_req,
    output wire [39:0] step_word,
    output wire        cpll_lock,
    output wire        evt_lock,
    output wire        evt_loss,
    output wire        evt_timeout,
    output wire        evt_false_lock
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_cpll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TICK_W = RBX_CPLL_TIMEOUT_TICK_W;
  localparam integer STEP_W = RBX_CPLL_STEP_W;
  localparam integer TAU_W = RBX_CPLL_TAU_W;
  localparam [STEP_W-1:0] LEVEL_TOP = {STEP_W{1'b1}};

  reg [2:0] seq_state_q;
  reg seq_track_q;
  reg seq_wide_q;
  reg seq_search_q;
  reg [STEP_W-1:0] seq_level_q;
  reg [STEP_W-1:0] seq_steps_q;
  reg [TAU_W-1:0] seq_settle_q;
  reg seq_restart_q;
  reg seq_acq_start_q;
  reg seq_preset_q;
  reg [39:0] seq_preset_word_q;
  reg seq_step_q;
  reg [39:0] seq_step_word_q;
  reg seq_evt_lock_q;
  reg seq_evt_loss_q;
  reg seq_evt_timeout_q;
  reg seq_evt_false_lock_q;
  reg seq_fl_reported_q;
  reg [TICK_W-1:0] seq_tick_q;
  reg [15:0] seq_elapsed_q;
  reg seq_fresh_q;
  reg seq_level_used_q;
  reg [TAU_W-1:0] seq_tau_add_q;
  reg [TAU_W:0] seq_tau_next_q;
  reg seq_settled_q;
  reg [1:0] seq_quiet_q;

  wire seq_tick = &seq_tick_q;

  // the dump doubles at each step from WIDE_D up to TRACK_D, the tracking set keeps its own
  wire [3:0] seq_room = (track_d > wide_d) ? track_d - wide_d : 4'd0;
  wire [3:0] seq_short = seq_room - {1'b0, seq_steps_q};
  wire [STEP_W-1:0] seq_halvings = (seq_track_q || seq_room <= {1'b0, seq_steps_q}) ?
      {STEP_W{1'b0}} : (seq_short > 4'd7) ? {STEP_W{1'b1}} : seq_short[STEP_W-1:0];

  // Level k is used only while K1_track 4^k < K1_wide, that is m_t 2^E < m_w with
  // E = 2k + s_w - s_t. The search counts down from the top level after lock.
  wire signed [8:0] seq_level_exp = $signed(
      {5'd0, seq_level_q, 1'b0}
  ) + $signed(
      {3'b000, wide_k1[21:16]}
  ) - $signed(
      {3'b000, track_k1[21:16]}
  );
  // Both sides are taken up by 2^15, so that one left shift of the tracking mantissa by E + 15
  // covers E from -15 to 15.
  wire [46:0] seq_wide_up = {16'd0, wide_k1[15:0], 15'd0};
  // verilator lint_off UNUSEDSIGNAL
  // only used for E from -15 to 15
  wire [8:0] seq_level_left = seq_level_exp + 9'sd15;
  // verilator lint_on UNUSEDSIGNAL
  wire [46:0] seq_track_up = {31'd0, track_k1[15:0]} << seq_level_left[4:0];
  wire seq_level_used = (seq_level_exp > 9'sd15) ? 1'b0 : (seq_level_exp < -9'sd15) ?
      (wide_k1[15:0] != 16'd0) : (seq_track_up < seq_wide_up);

  // K1 and d of the set in use for the time-constant count
  wire [15:0] seq_use_mant = seq_wide_q ? wide_k1[15:0] : track_k1[15:0];
  wire [6:0] seq_level_shift = {1'b0, track_k1[21:16]} - {3'b000, seq_level_q, 1'b0};
  wire [ 6:0] seq_use_shift = seq_wide_q ? {1'b0, wide_k1[21:16]} :
      (seq_level_shift[6] ? 7'd0 : seq_level_shift);
  wire [3:0] seq_use_d = seq_wide_q ? wide_d : track_d - {1'b0, seq_halvings};

  // Time constants at 2^-32 per unit of 2.4 / (2 pi): each dump adds m 2^(d + 11 - s), which is
  // w0 T for the b = 2.4 coefficient shape.
  wire signed [8:0] seq_tau_exp = $signed(
      {5'd0, seq_use_d}
  ) + 9'sd11 - $signed(
      {2'b00, seq_use_shift}
  );
  // One right shift of m 2^26 by 26 - E covers E from -52 to 26.
  wire [TAU_W+1:0] seq_tau_up = {seq_use_mant, 26'd0};
  // verilator lint_off UNUSEDSIGNAL
  // 26 - E is at most 78, and the count keeps the low TAU_W bits, as a left shift would
  wire [8:0] seq_tau_right = 9'sd26 - seq_tau_exp;
  wire [TAU_W+1:0] seq_tau_shifted = seq_tau_up >> seq_tau_right[6:0];
  // verilator lint_on UNUSEDSIGNAL
  wire [TAU_W-1:0] seq_tau_add = seq_tau_shifted[TAU_W-1:0];
  wire [TAU_W:0] seq_tau_sum = {1'b0, seq_settle_q} + {1'b0, seq_tau_add_q};
  // the sum saturates where it is used
  wire [TAU_W-1:0] seq_tau_next = seq_tau_next_q[TAU_W] ? {TAU_W{1'b1}} : seq_tau_next_q[TAU_W-1:0];

  reg [TAU_W-1:0] seq_settle_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_settle_limit_q <= {TAU_W{1'b0}};
    end else begin
      seq_settle_limit_q <= settle * RBX_CPLL_TAU_UNIT;
    end
  end

  // Count pipeline: increment, sum and limit test, one register each. Its inputs change only on
  // a boundary, at lock and during the level search, so three quiet clocks make it current.
  wire seq_quiet = (seq_quiet_q == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tau_add_q  <= {TAU_W{1'b0}};
      seq_tau_next_q <= {(TAU_W + 1) {1'b0}};
      seq_settled_q  <= 1'b0;
      seq_quiet_q    <= 2'd0;
    end else begin
      seq_tau_add_q  <= seq_tau_add;
      seq_tau_next_q <= seq_tau_sum;
      seq_settled_q  <= seq_tau_next_q[TAU_W] | (seq_tau_next_q[TAU_W-1:0] >= seq_settle_limit_q);
      if (!seq_enable || boundary || seq_search_q || seq_state_q != RBX_CPLL_ST_LOCK) begin
        seq_quiet_q <= 2'd0;
      end else if (!seq_quiet) begin
        seq_quiet_q <= seq_quiet_q + 2'd1;
      end
    end
  end
  wire seq_timed_out = (timeout != 16'd0) & (seq_elapsed_q >= timeout);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q          <= RBX_CPLL_ST_IDLE;
      seq_track_q          <= 1'b0;
      seq_wide_q           <= 1'b1;
      seq_search_q         <= 1'b0;
      seq_level_q          <= {STEP_W{1'b0}};
      seq_steps_q          <= {STEP_W{1'b0}};
      seq_settle_q         <= {TAU_W{1'b0}};
      seq_restart_q        <= 1'b0;
      seq_acq_start_q      <= 1'b0;
      seq_preset_q         <= 1'b0;
      seq_preset_word_q    <= 40'd0;
      seq_step_q           <= 1'b0;
      seq_step_word_q      <= 40'd0;
      seq_evt_lock_q       <= 1'b0;
      seq_evt_loss_q       <= 1'b0;
      seq_evt_timeout_q    <= 1'b0;
      seq_evt_false_lock_q <= 1'b0;
      seq_fl_reported_q    <= 1'b0;
      seq_tick_q           <= {TICK_W{1'b0}};
      seq_elapsed_q        <= 16'd0;
      seq_fresh_q          <= 1'b0;
      seq_level_used_q     <= 1'b0;
    end else begin
      seq_restart_q        <= 1'b0;
      seq_acq_start_q      <= 1'b0;
      seq_preset_q         <= 1'b0;
      seq_step_q           <= 1'b0;
      seq_evt_lock_q       <= 1'b0;
      seq_evt_loss_q       <= 1'b0;
      seq_evt_timeout_q    <= 1'b0;
      seq_evt_false_lock_q <= 1'b0;

      // a false lock left in place is reported again only after it has gone
      if (seq_state_q != RBX_CPLL_ST_LOCK || (fl_decided && !fl_detect)) begin
        seq_fl_reported_q <= 1'b0;
      end

      // Level search after lock, one level every two clocks: the test of a level is registered,
      // and seq_fresh_q marks the clock in which it belongs to the level held.
      seq_level_used_q <= seq_level_used;
      seq_fresh_q      <= 1'b0;
      if (seq_search_q) begin
        if (!seq_fresh_q) begin
          seq_fresh_q <= 1'b1;
        end else if (seq_level_used_q || seq_level_q == {STEP_W{1'b0}}) begin
          seq_search_q <= 1'b0;
        end else begin
          seq_level_q <= seq_level_q - 1'b1;
        end
      end

      // the set in use changes on dump boundaries only, or at once when disabled
      if (!seq_enable || (boundary && seq_state_q != RBX_CPLL_ST_LOCK)) begin
        seq_track_q  <= 1'b0;
        seq_wide_q   <= 1'b1;
        seq_search_q <= 1'b0;
        seq_level_q  <= {STEP_W{1'b0}};
        seq_fresh_q  <= 1'b0;
        seq_steps_q  <= {STEP_W{1'b0}};
        seq_settle_q <= {TAU_W{1'b0}};
      end else if (boundary && !seq_track_q && !seq_search_q && seq_quiet) begin
        if (seq_settled_q) begin
          seq_settle_q <= {TAU_W{1'b0}};
          seq_steps_q  <= seq_steps_q + 1'b1;
          seq_wide_q   <= 1'b0;
          if (seq_wide_q) begin
            seq_track_q <= (seq_level_q == {STEP_W{1'b0}});
          end else begin
            seq_level_q <= seq_level_q - 1'b1;
            seq_track_q <= (seq_level_q == {{(STEP_W - 1) {1'b0}}, 1'b1});
          end
        end else begin
          seq_settle_q <= seq_tau_next;
        end
      end

      // pull-in timer
      if (seq_state_q == RBX_CPLL_ST_PULL_IN) begin
        seq_tick_q <= seq_tick_q + 1'b1;
        if (seq_tick && !(&seq_elapsed_q)) begin
          seq_elapsed_q <= seq_elapsed_q + 16'd1;
        end
      end else begin
        seq_tick_q    <= {TICK_W{1'b0}};
        seq_elapsed_q <= 16'd0;
      end

      if (!seq_enable) begin
        if (seq_state_q != RBX_CPLL_ST_IDLE) begin
          // back to a zero word through the normal request path
          seq_preset_q      <= 1'b1;
          seq_preset_word_q <= 40'd0;
          seq_restart_q     <= 1'b1;
        end
        seq_state_q <= RBX_CPLL_ST_IDLE;
      end else begin
        case (seq_state_q)
          RBX_CPLL_ST_IDLE: begin
            seq_state_q <= RBX_CPLL_ST_SEARCH;
          end
          RBX_CPLL_ST_SEARCH: begin
            seq_restart_q <= 1'b1;
            if (preset_enable) begin
              seq_preset_q      <= 1'b1;
              seq_preset_word_q <= preset_freq;
              seq_state_q       <= RBX_CPLL_ST_PULL_IN;
            end else begin
              seq_acq_start_q <= 1'b1;
              seq_state_q     <= RBX_CPLL_ST_WAIT_ACQ;
            end
          end
          RBX_CPLL_ST_WAIT_ACQ: begin
            // a failed search stays here, the acquisition unit retries by itself
            if (acq_done && acq_found) begin
              seq_preset_q      <= 1'b1;
              seq_preset_word_q <= acq_freq;
              seq_restart_q     <= 1'b1;
              seq_state_q       <= RBX_CPLL_ST_PULL_IN;
            end
          end
          RBX_CPLL_ST_PULL_IN: begin
            if (lock_hit) begin
              seq_evt_lock_q <= 1'b1;
              seq_state_q    <= RBX_CPLL_ST_LOCK;
              seq_search_q   <= 1'b1;
              seq_level_q    <= LEVEL_TOP;
              seq_fresh_q    <= 1'b0;
              seq_settle_q   <= {TAU_W{1'b0}};
            end else if (seq_timed_out) begin
              seq_evt_timeout_q <= 1'b1;
              seq_state_q       <= RBX_CPLL_ST_SEARCH;
            end
          end
          RBX_CPLL_ST_LOCK: begin
            if (loss_hit) begin
              seq_evt_loss_q <= 1'b1;
              seq_state_q    <= RBX_CPLL_ST_SEARCH;
            end else if (fl_detect) begin
              if (fl_step_enable) begin
                seq_evt_false_lock_q <= 1'b1;
                seq_step_q           <= 1'b1;
                seq_step_word_q      <= fl_step_word;
                seq_restart_q        <= 1'b1;
                seq_state_q          <= RBX_CPLL_ST_PULL_IN;
              end else if (!seq_fl_reported_q) begin
                seq_evt_false_lock_q <= 1'b1;
                seq_fl_reported_q    <= 1'b1;
              end
            end
          end
          default: seq_state_q <= RBX_CPLL_ST_IDLE;
        endcase
      end
    end
  end

  assign state = seq_state_q;
  assign loop_run = (seq_state_q == RBX_CPLL_ST_PULL_IN) | (seq_state_q == RBX_CPLL_ST_LOCK);
  assign track_set = seq_track_q;
  assign wide_set = seq_wide_q;
  assign level = seq_level_q;
  assign level_halvings = seq_halvings;
  assign steps = seq_steps_q;
  assign restart = seq_restart_q;
  assign acq_start = seq_acq_start_q;
  assign preset_req = seq_preset_q;
  assign preset_word = seq_preset_word_q;
  assign step_req = seq_step_q;
  assign step_word = seq_step_word_q;
  assign cpll_lock = (seq_state_q == RBX_CPLL_ST_LOCK);
  assign evt_lock = seq_evt_lock_q;
  assign evt_loss = seq_evt_loss_q;
  assign evt_timeout = seq_evt_timeout_q;
  assign evt_false_lock = seq_evt_false_lock_q;

endmodule
