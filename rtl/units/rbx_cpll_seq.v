// Carrier sequencer
//
// Idle while disabled. A search presets the frequency integrator from the register word, or starts
// an acquisition and presets from its estimate, then pulls in on the wide coefficient set. Lock moves
// to the tracking set at the next dump boundary. A pull-in timeout or a loss of lock starts a new
// search, and a false lock can step the loop by the detecting offset and pull in again.
module rbx_cpll_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_enable,
    input  wire        preset_enable,
    input  wire [39:0] preset_freq,
    input  wire [15:0] timeout,
    input  wire        boundary,
    input  wire        acq_done,
    input  wire        acq_found,
    input  wire [39:0] acq_freq,
    input  wire        lock_hit,
    input  wire        loss_hit,
    input  wire        fl_detect,
    input  wire        fl_step_enable,
    input  wire [39:0] fl_step_word,
    output wire [ 2:0] state,
    output wire        loop_run,
    output wire        track_set,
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

  reg  [       2:0] seq_state_q;
  reg               seq_track_q;
  reg               seq_track_target_q;
  reg               seq_restart_q;
  reg               seq_acq_start_q;
  reg               seq_preset_q;
  reg  [      39:0] seq_preset_word_q;
  reg               seq_step_q;
  reg  [      39:0] seq_step_word_q;
  reg               seq_evt_lock_q;
  reg               seq_evt_loss_q;
  reg               seq_evt_timeout_q;
  reg               seq_evt_false_lock_q;
  reg  [TICK_W-1:0] seq_tick_q;
  reg  [      15:0] seq_elapsed_q;

  wire              seq_tick = &seq_tick_q;
  wire              seq_timed_out = (timeout != 16'd0) & (seq_elapsed_q >= timeout);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q          <= RBX_CPLL_ST_IDLE;
      seq_track_q          <= 1'b0;
      seq_track_target_q   <= 1'b0;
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
      seq_tick_q           <= {TICK_W{1'b0}};
      seq_elapsed_q        <= 16'd0;
    end else begin
      seq_restart_q        <= 1'b0;
      seq_acq_start_q      <= 1'b0;
      seq_preset_q         <= 1'b0;
      seq_step_q           <= 1'b0;
      seq_evt_lock_q       <= 1'b0;
      seq_evt_loss_q       <= 1'b0;
      seq_evt_timeout_q    <= 1'b0;
      seq_evt_false_lock_q <= 1'b0;

      // coefficient set changes on a dump boundary while the loop runs
      if (boundary) begin
        seq_track_q <= seq_track_target_q;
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
        seq_state_q        <= RBX_CPLL_ST_IDLE;
        seq_track_q        <= 1'b0;
        seq_track_target_q <= 1'b0;
      end else begin
        case (seq_state_q)
          RBX_CPLL_ST_IDLE: begin
            seq_state_q <= RBX_CPLL_ST_SEARCH;
          end
          RBX_CPLL_ST_SEARCH: begin
            seq_restart_q      <= 1'b1;
            seq_track_q        <= 1'b0;
            seq_track_target_q <= 1'b0;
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
              seq_evt_lock_q     <= 1'b1;
              seq_track_target_q <= 1'b1;
              seq_state_q        <= RBX_CPLL_ST_LOCK;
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
              seq_evt_false_lock_q <= 1'b1;
              if (fl_step_enable) begin
                seq_step_q         <= 1'b1;
                seq_step_word_q    <= fl_step_word;
                seq_restart_q      <= 1'b1;
                seq_track_target_q <= 1'b0;
                seq_state_q        <= RBX_CPLL_ST_PULL_IN;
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
