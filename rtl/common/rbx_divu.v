// Sequential restoring divider for unsigned operands
//
// A start pulse loads the operands and the quotient is formed BITS_PER_CLK bits per clock, MSB first.
// done pulses ceil(NUM_W/BITS_PER_CLK)+1 clocks after start, and quo and rem hold until the next start.
// A start while busy abandons the running division. A zero divisor gives an all-ones quotient.
module rbx_divu #(
    parameter integer NUM_W = 32,
    parameter integer DEN_W = 16,
    parameter integer BITS_PER_CLK = 1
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

  localparam integer STEPS = (NUM_W + BITS_PER_CLK - 1) / BITS_PER_CLK;
  localparam integer PAD_W = STEPS * BITS_PER_CLK;
  localparam integer CNT_W = $clog2(STEPS + 1);

  reg     [PAD_W-1:0] div_quo_q;
  reg     [DEN_W-1:0] div_rem_q;
  reg     [DEN_W-1:0] div_den_q;
  reg     [CNT_W-1:0] div_count_q;
  reg                 div_busy_q;
  reg                 div_done_q;

  // Unrolled restoring steps. Each step subtracts once and takes the borrow as the quotient bit,
  // so the compare and the subtraction share one carry chain.
  reg     [PAD_W-1:0] div_quo_step;
  reg     [  DEN_W:0] div_trial;
  reg     [DEN_W+1:0] div_diff;
  reg     [DEN_W-1:0] div_rem_step;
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
