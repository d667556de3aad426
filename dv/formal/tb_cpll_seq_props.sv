// Hand-over properties in simulation: the proof's harness with random boundaries, lock events and
// restarts, and a new configuration in the proof's range at each reset
`timescale 1ns / 100fs

module tb_cpll_seq_props;

  `include "rbx_cpll_regs.vh"

  localparam integer CLOCKS = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic seq_enable = 1'b0;
  logic preset_enable = 1'b0;
  logic [39:0] preset_freq = '0;
  logic [15:0] timeout = '0;
  logic boundary = 1'b0;
  logic [21:0] wide_k1 = '0;
  logic [21:0] track_k1 = '0;
  logic [3:0] wide_d = 4'd3;
  logic [3:0] track_d = 4'd6;
  logic [7:0] settle = 8'd1;
  logic acq_done = 1'b0;
  logic acq_found = 1'b0;
  logic [39:0] acq_freq = '0;
  logic lock_hit = 1'b0;
  logic loss_hit = 1'b0;
  logic fl_detect = 1'b0;
  logic fl_decided = 1'b0;
  logic fl_step_enable = 1'b0;
  logic [39:0] fl_step_word = '0;

  always #7.8125 clk = ~clk;

  fv_cpll_seq u_fv (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_enable    (seq_enable),
      .preset_enable (preset_enable),
      .preset_freq   (preset_freq),
      .timeout       (timeout),
      .boundary      (boundary),
      .wide_k1       (wide_k1),
      .track_k1      (track_k1),
      .wide_d        (wide_d),
      .track_d       (track_d),
      .settle        (settle),
      .acq_done      (acq_done),
      .acq_found     (acq_found),
      .acq_freq      (acq_freq),
      .lock_hit      (lock_hit),
      .loss_hit      (loss_hit),
      .fl_detect     (fl_detect),
      .fl_decided    (fl_decided),
      .fl_step_enable(fl_step_enable),
      .fl_step_word  (fl_step_word)
  );

  wire [2:0] state = u_fv.state;
  wire wide_set = u_fv.wide_set;
  wire [2:0] level = u_fv.level;

  // A configuration in the proof's range: normalized mantissas, the wide set 4^-1 to 4^8 times
  // the tracking set in bandwidth, and now and then exactly at one of the two limits.
  task automatic new_config();
    int shift;
    int octaves;
    logic [15:0] mant;
    shift = $urandom_range(4, 40);
    octaves = $urandom_range(0, 15);
    track_k1 = {6'(shift + octaves), 16'($urandom_range(16'h8000, 16'hffff))};
    wide_k1 = {6'(shift), 16'($urandom_range(16'h8000, 16'hffff))};
    mant = 16'($urandom_range(1, 16'hffff));
    case ($urandom_range(0, 7))
      0: begin
        wide_k1 = {6'(shift), mant};
        track_k1 = {6'(shift + 16), mant};
      end
      1: begin
        wide_k1 = {6'(shift), mant};
        track_k1 = {6'(shift - 2), mant};
      end
      default: ;
    endcase
    wide_d = 4'($urandom_range(RBX_CPLL_D_MIN, 6));
    track_d = 4'($urandom_range(RBX_CPLL_D_MIN, RBX_CPLL_D_MAX));
    settle = 8'($urandom_range(0, 3));
  endtask

  // lock only after a boundary in pull-in, as the lock window is longer than any dump
  logic pull_boundary = 1'b0;
  logic [2:0] state_last = '0;
  int steps_in_lock = 0;
  int locks = 0;
  int resets = 0;
  logic wide_last = 1'b1;
  logic [2:0] level_last = '0;

  always @(posedge clk) begin
    state_last <= state;
    wide_last  <= wide_set;
    level_last <= level;
    if (state != RBX_CPLL_ST_PULL_IN) pull_boundary <= 1'b0;
    else if (boundary) pull_boundary <= 1'b1;
    if (rst_n && state_last == RBX_CPLL_ST_LOCK && (wide_set != wide_last || level != level_last) &&
        !(wide_set && !wide_last))
      steps_in_lock <= steps_in_lock + 1;
    if (rst_n && state == RBX_CPLL_ST_LOCK && state_last != RBX_CPLL_ST_LOCK) locks <= locks + 1;
  end

  initial begin
    new_config();
    repeat (4) @(posedge clk);
    for (int n = 0; n < CLOCKS; n++) begin
      @(negedge clk);
      if (!rst_n && $urandom_range(0, 3) == 0) begin
        rst_n = 1'b1;
      end else if (rst_n && $urandom_range(0, 39999) == 0) begin
        rst_n = 1'b0;
        resets++;
        new_config();
      end

      if ($urandom_range(0, 19999) == 0) seq_enable = 1'b0;
      else if ($urandom_range(0, 99) == 0) seq_enable = 1'b1;
      preset_enable = ($urandom_range(0, 1) == 0);
      preset_freq = {$urandom, 8'($urandom)};
      timeout = 16'($urandom_range(0, 3));
      boundary = ($urandom_range(0, 7) == 0);
      acq_done = ($urandom_range(0, 19) == 0);
      acq_found = ($urandom_range(0, 1) == 0);
      acq_freq = {$urandom, 8'($urandom)};
      lock_hit = ($urandom_range(0, 29) == 0) &&
          (state != RBX_CPLL_ST_PULL_IN || pull_boundary || boundary);
      loss_hit = ($urandom_range(0, 1999) == 0);
      fl_detect = ($urandom_range(0, 2999) == 0);
      fl_decided = fl_detect || ($urandom_range(0, 999) == 0);
      fl_step_enable = ($urandom_range(0, 1) == 0);
      fl_step_word = {$urandom, 8'($urandom)};
    end
    if (steps_in_lock < 500 || locks < 50 || resets < 3) begin
      $display(
          "TEST FAILED: cpll_seq_props: too little activity (%0d steps in lock, %0d locks, %0d resets)",
          steps_in_lock, locks, resets);
      $fatal(1);
    end
    $display("cpll_seq_props: %0d steps in lock, %0d locks, %0d resets", steps_in_lock, locks,
             resets);
    $display("TEST PASSED: cpll_seq_props");
    $finish;
  end

endmodule
