// Sequential restoring divider for unsigned operands
//
// A start pulse loads the operands and the quotient is formed BITS_PER_CLK bits per clock, MSB first.
// done pulses ceil(NUM_W/BITS_PER_CLK)+1 clocks after start, and quo and rem hold until the next start.
// A start while busy abandons the running division. A zero divisor gives an all-ones quotient.
// With PARALLEL set (and two or more bits a clock), the divisor's multiples are registered at the start
// and each clock's bits come from side-by-side compares instead of a chain of restoring steps.
// With SPLIT_W set (one bit a clock only), each trial subtraction is cut after its low SPLIT_W bits and
// the low part runs one step ahead, which halves the carry chain of a clock and adds one clock to done.
module rbx_divu #(
    parameter integer NUM_W = 32,
    parameter integer DEN_W = 16,
    parameter integer BITS_PER_CLK = 1,
    parameter integer PARALLEL = 0,
    parameter integer SPLIT_W = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire [NUM_W-1:0] num,
    input  wire [DEN_W-1:0] den,
    output wire             busy,
    output wire             done,
    output wire [NUM_W-1:0] quo,
    output wire [DEN_W-1:0] rem
);

  // the split divider spends one more step, and one more quotient bit, on priming its low part
  localparam integer STEPS = (NUM_W + BITS_PER_CLK - 1) / BITS_PER_CLK + ((SPLIT_W > 0) ? 1 : 0);
  localparam integer PAD_W = STEPS * BITS_PER_CLK;
  localparam integer CNT_W = $clog2(STEPS + 1);

  reg [PAD_W-1:0] div_quo_q;
  reg [DEN_W-1:0] div_rem_q;
  reg [DEN_W-1:0] div_den_q;
  reg [CNT_W-1:0] div_count_q;
  reg             div_busy_q;
  reg             div_done_q;

  reg [PAD_W-1:0] div_quo_step;
  reg [DEN_W-1:0] div_rem_step;

  generate
    if (SPLIT_W > 0) begin : g_split
      localparam integer HIGH_W = DEN_W + 1 - SPLIT_W;

      // Low part of the present step, {borrow, difference}, for both outcomes of the step before
      reg [SPLIT_W:0] div_keep_q;
      reg [SPLIT_W:0] div_take_q;
      reg div_short_q;

      // Both outcomes are registered apart and picked in the next clock. A pick in the same clock lets
      // synthesis share one subtractor behind the pick, which puts the whole carry chain back in series.
      wire [SPLIT_W:0] div_low = div_short_q ? div_keep_q : div_take_q;

      wire [DEN_W:0] div_trial = {div_rem_q, div_quo_q[PAD_W-1]};
      wire [ HIGH_W:0] div_high = {1'b0, div_trial[DEN_W:SPLIT_W]} -
          {2'b00, div_den_q[DEN_W-1:SPLIT_W]} - {{HIGH_W{1'b0}}, div_low[SPLIT_W]};
      wire div_short = div_high[HIGH_W];

      // low part of the next step
      wire [SPLIT_W:0] div_keep = {1'b0, div_trial[SPLIT_W-2:0], div_quo_q[PAD_W-2]} -
          {1'b0, div_den_q[SPLIT_W-1:0]};
      wire [SPLIT_W:0] div_take = {1'b0, div_low[SPLIT_W-2:0], div_quo_q[PAD_W-2]} -
          {1'b0, div_den_q[SPLIT_W-1:0]};

      always @(*) begin
        div_quo_step = {div_quo_q[PAD_W-2:0], ~div_short};
        div_rem_step = div_short ? div_trial[DEN_W-1:0] :
            {div_high[DEN_W-SPLIT_W-1:0], div_low[SPLIT_W-1:0]};
      end

      // A start sets both borrows. The first clock then restores the zero remainder, whatever the low
      // parts still hold, shifts in the spare quotient bit and forms the low part of the first step.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          div_keep_q  <= {(SPLIT_W + 1) {1'b0}};
          div_take_q  <= {(SPLIT_W + 1) {1'b0}};
          div_short_q <= 1'b0;
        end else if (start) begin
          div_keep_q[SPLIT_W] <= 1'b1;
          div_take_q[SPLIT_W] <= 1'b1;
        end else if (div_busy_q) begin
          div_keep_q  <= div_keep;
          div_take_q  <= div_take;
          div_short_q <= div_short;
        end
      end
    end else if (PARALLEL == 0) begin : g_restoring
      // Unrolled restoring steps. Each step subtracts once and takes the borrow as the quotient bit,
      // so the compare and the subtraction share one carry chain.
      reg     [  DEN_W:0] div_trial;
      reg     [DEN_W+1:0] div_diff;
      integer             k;

      always @(*) begin
        div_quo_step = div_quo_q;
        div_rem_step = div_rem_q;
        for (k = 0; k < BITS_PER_CLK; k = k + 1) begin
          div_trial = {div_rem_step, div_quo_step[PAD_W-1]};
          div_diff = {1'b0, div_trial} - {2'b00, div_den_q};
          div_quo_step = {div_quo_step[PAD_W-2:0], ~div_diff[DEN_W+1]};
          div_rem_step = div_diff[DEN_W+1] ? div_trial[DEN_W-1:0] : div_diff[DEN_W-1:0];
        end
      end
    end else begin : g_parallel
      localparam integer MULTS = (1 << BITS_PER_CLK) - 1;
      localparam integer TRIAL_W = DEN_W + BITS_PER_CLK;

      // k times the divisor for k = 2 .. MULTS, next to the divisor itself
      reg     [TRIAL_W*(MULTS-1)-1:0] div_mult_q;
      reg     [TRIAL_W*(MULTS-1)-1:0] div_mult_start;
      integer                         j;

      always @(*) begin
        for (j = 2; j <= MULTS; j = j + 1) begin
          div_mult_start[TRIAL_W*(j-2)+:TRIAL_W] = den * j[BITS_PER_CLK-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          div_mult_q <= {(TRIAL_W * (MULTS - 1)) {1'b0}};
        end else if (start) begin
          div_mult_q <= div_mult_start;
        end
      end

      wire    [    TRIAL_W*MULTS-1:0] div_mults = {div_mult_q, {BITS_PER_CLK{1'b0}}, div_den_q};

      // Every multiple is tried at once. The fits form a thermometer code, so its top edge picks the
      // digit and the remainder in one AND-OR level.
      wire    [          TRIAL_W-1:0] div_trial = {div_rem_q, div_quo_q[PAD_W-1-:BITS_PER_CLK]};
      reg     [(TRIAL_W+1)*MULTS-1:0] div_diff;
      reg     [              MULTS:0] div_fits;
      reg     [     BITS_PER_CLK-1:0] div_digit;
      reg     [            DEN_W-1:0] div_rem_pick;
      integer                         k;

      always @(*) begin
        div_fits = {{MULTS{1'b0}}, 1'b1};
        for (k = 1; k <= MULTS; k = k + 1) begin
          div_diff[(TRIAL_W+1)*(k-1)+:TRIAL_W+1] = {1'b0, div_trial} -
              {1'b0, div_mults[TRIAL_W*(k-1)+:TRIAL_W]};
          div_fits[k] = ~div_diff[(TRIAL_W+1)*(k-1)+TRIAL_W];
        end
        div_digit = {BITS_PER_CLK{1'b0}};
        div_rem_pick = div_fits[1] ? {DEN_W{1'b0}} : div_trial[DEN_W-1:0];
        for (k = 1; k <= MULTS; k = k + 1) begin
          if (k == MULTS) begin
            div_digit = div_digit | ({BITS_PER_CLK{div_fits[k]}} & k[BITS_PER_CLK-1:0]);
            div_rem_pick = div_rem_pick | ({DEN_W{div_fits[k]}} & div_diff[(TRIAL_W+1)*(k-1)+:DEN_W]);
          end else begin
            div_digit = div_digit | ({BITS_PER_CLK{div_fits[k] & ~div_fits[k+1]}} & k[BITS_PER_CLK-1:0]);
            div_rem_pick = div_rem_pick |
                ({DEN_W{div_fits[k] & ~div_fits[k+1]}} & div_diff[(TRIAL_W+1)*(k-1)+:DEN_W]);
          end
        end
        div_quo_step = {div_quo_q[PAD_W-BITS_PER_CLK-1:0], div_digit};
        div_rem_step = div_rem_pick;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_quo_q   <= {PAD_W{1'b0}};
      div_rem_q   <= {DEN_W{1'b0}};
      div_den_q   <= {DEN_W{1'b0}};
      div_count_q <= {CNT_W{1'b0}};
      div_busy_q  <= 1'b0;
      div_done_q  <= 1'b0;
    end else begin
      div_done_q <= 1'b0;
      if (start) begin
        div_quo_q   <= {{(PAD_W - NUM_W) {1'b0}}, num};
        div_rem_q   <= {DEN_W{1'b0}};
        div_den_q   <= den;
        div_count_q <= STEPS[CNT_W-1:0];
        div_busy_q  <= 1'b1;
      end else if (div_busy_q) begin
        div_quo_q   <= div_quo_step;
        div_rem_q   <= div_rem_step;
        div_count_q <= div_count_q - 1'b1;
        if (div_count_q == {{(CNT_W - 1) {1'b0}}, 1'b1}) begin
          div_busy_q <= 1'b0;
          div_done_q <= 1'b1;
        end
      end
    end
  end

  assign busy = div_busy_q;
  assign done = div_done_q;
  assign quo  = div_quo_q[NUM_W-1:0];
  assign rem  = div_rem_q;

endmodule
