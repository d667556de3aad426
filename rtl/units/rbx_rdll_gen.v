// Ranging code NCO and composite code generator
//
// The 40-bit code NCO advances by the loop's frequency word every clock and a chip ends where it
// overflows. Six component generators step their phases at each chip end, each wrapping at its own
// length, and the replica chip is either the range clock alone or the sign of the weighted sum of all
// components. The chip after the current one is precomputed in a short pipeline so that the previous,
// current and next chips are all held in registers for the correlators.
module rbx_rdll_gen (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         gen_en,
    input  wire [ 39:0] gen_freq,
    input  wire         gen_composite,
    input  wire [  2:0] gen_rclk_sel,
    input  wire [ 41:0] gen_len,
    input  wire [ 47:0] gen_weight,
    input  wire [383:0] gen_seq,
    input  wire         gen_load_req,
    input  wire         gen_load_cancel,
    input  wire [ 35:0] gen_load_phase,
    output wire [ 39:0] gen_phase,
    output wire         gen_chip_end,
    output wire         gen_chip_prev,
    output wire         gen_chip,
    output wire         gen_chip_next,
    output wire [ 35:0] gen_comp_phase,
    output wire [ 47:0] gen_chip_count,
    output wire         gen_load_pending,
    output wire         gen_load_done
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_rdll_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCOMP = RBX_RDLL_NCOMP;
  localparam integer PW = RBX_RDLL_PHASE_W;
  localparam integer LW = RBX_RDLL_LEN_W;
  localparam integer WW = RBX_RDLL_WEIGHT_W;
  localparam integer SUM_W = WW + 3;
  localparam integer LOAD_SETTLE = 4;

  // code NCO
  reg [39:0] gen_phase_q;
  reg gen_chip_end_q;
  // carry select on the upper half, so the chip end waits for half a carry chain and one mux
  wire [20:0] gen_sum_low = {1'b0, gen_phase_q[19:0]} + {1'b0, gen_freq[19:0]};
  wire [20:0] gen_sum_high = {1'b0, gen_phase_q[39:20]} + {1'b0, gen_freq[39:20]};
  wire [20:0] gen_sum_high_up = {1'b0, gen_phase_q[39:20]} + {1'b0, gen_freq[39:20]} + 21'd1;
  wire [40:0] gen_phase_sum = {gen_sum_low[20] ? gen_sum_high_up : gen_sum_high, gen_sum_low[19:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_phase_q    <= 40'd0;
      gen_chip_end_q <= 1'b0;
    end else if (!gen_en) begin
      gen_phase_q    <= 40'd0;
      gen_chip_end_q <= 1'b0;
    end else begin
      gen_phase_q    <= gen_phase_sum[39:0];
      gen_chip_end_q <= gen_phase_sum[40];
    end
  end

  wire        gen_wrap = gen_en & gen_phase_sum[40];

  // load request, held until a chip end after the next-chip pipeline has settled
  reg  [35:0] gen_load_phase_q;
  reg         gen_load_pending_q;
  reg  [ 2:0] gen_load_age_q;
  reg         gen_load_done_q;
  wire        gen_load_ready = gen_load_pending_q & (gen_load_age_q == LOAD_SETTLE[2:0]);
  wire        gen_load_now = gen_wrap & gen_load_ready & ~gen_load_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_load_phase_q   <= 36'd0;
      gen_load_pending_q <= 1'b0;
      gen_load_age_q     <= 3'd0;
      gen_load_done_q    <= 1'b0;
    end else begin
      gen_load_done_q <= gen_load_now;
      if (!gen_en || gen_load_cancel) begin
        gen_load_pending_q <= 1'b0;
        gen_load_age_q     <= 3'd0;
      end else if (gen_load_req) begin
        gen_load_phase_q   <= gen_load_phase;
        gen_load_pending_q <= 1'b1;
        gen_load_age_q     <= 3'd0;
      end else if (gen_load_now) begin
        gen_load_pending_q <= 1'b0;
      end else if (gen_load_pending_q && gen_load_age_q != LOAD_SETTLE[2:0]) begin
        gen_load_age_q <= gen_load_age_q + 3'd1;
      end
    end
  end

  // component phases of the current chip
  reg     [35:0] gen_cur_phase_q;
  reg     [35:0] gen_next_phase_s1;
  reg     [35:0] gen_step_phase;
  integer        k;

  always @(*) begin
    for (k = 0; k < NCOMP; k = k + 1) begin
      if (gen_len[k*LW+:LW] < 7'd2 || {1'b0, gen_cur_phase_q[k*PW+:PW]} + 7'd1 >= gen_len[k*LW+:LW])
        gen_step_phase[k*PW+:PW] = {PW{1'b0}};
      else gen_step_phase[k*PW+:PW] = gen_cur_phase_q[k*PW+:PW] + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_cur_phase_q <= 36'd0;
    end else if (!gen_en) begin
      gen_cur_phase_q <= 36'd0;
    end else if (gen_load_now) begin
      gen_cur_phase_q <= gen_load_phase_q;
    end else if (gen_wrap) begin
      gen_cur_phase_q <= gen_step_phase;
    end
  end

  // next chip: phases, component bits, weighted sum
  reg [NCOMP-1:0] gen_bits_s2;
  reg             gen_next_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_next_phase_s1 <= 36'd0;
    end else begin
      gen_next_phase_s1 <= gen_load_pending_q ? gen_load_phase_q : gen_step_phase;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_bits_s2 <= {NCOMP{1'b0}};
    end else begin
      for (k = 0; k < NCOMP; k = k + 1) begin
        gen_bits_s2[k] <= gen_seq[k*RBX_RDLL_SEQ_W+{26'd0, gen_next_phase_s1[k*PW+:PW]}];
      end
    end
  end

  reg signed [SUM_W-1:0] gen_sum;
  reg                    gen_clock_bit;

  always @(*) begin
    gen_sum = {SUM_W{1'b0}};
    gen_clock_bit = 1'b0;
    for (k = 0; k < NCOMP; k = k + 1) begin
      if (gen_len[k*LW+:LW] >= 7'd2) begin
        if (gen_bits_s2[k])
          gen_sum = gen_sum + {{(SUM_W - WW) {gen_weight[k*WW+WW-1]}}, gen_weight[k*WW+:WW]};
        else gen_sum = gen_sum - {{(SUM_W - WW) {gen_weight[k*WW+WW-1]}}, gen_weight[k*WW+:WW]};
      end
      if (gen_rclk_sel == k[2:0]) gen_clock_bit = gen_bits_s2[k];
    end
  end

  // A zero weighted sum takes the range clock's chip. While a phase load is pending the next chip is
  // already the composite one, because the load switches the replica to the full code.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_next_s3 <= 1'b0;
    end else if (!gen_composite && !gen_load_pending_q) begin
      gen_next_s3 <= gen_clock_bit;
    end else if (gen_sum == {SUM_W{1'b0}}) begin
      gen_next_s3 <= gen_clock_bit;
    end else begin
      gen_next_s3 <= ~gen_sum[SUM_W-1];
    end
  end

  // chip history and count
  reg        gen_prev_q;
  reg        gen_cur_q;
  reg [47:0] gen_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_prev_q  <= 1'b0;
      gen_cur_q   <= 1'b0;
      gen_count_q <= 48'd0;
    end else if (!gen_en) begin
      gen_prev_q  <= 1'b0;
      gen_cur_q   <= 1'b0;
      gen_count_q <= 48'd0;
    end else if (gen_wrap) begin
      gen_prev_q  <= gen_cur_q;
      gen_cur_q   <= gen_next_s3;
      gen_count_q <= gen_count_q + 48'd1;
    end
  end

  assign gen_phase        = gen_phase_q;
  assign gen_chip_end     = gen_chip_end_q;
  assign gen_chip_prev    = gen_prev_q;
  assign gen_chip         = gen_cur_q;
  assign gen_chip_next    = gen_next_s3;
  assign gen_comp_phase   = gen_cur_phase_q;
  assign gen_chip_count   = gen_count_q;
  assign gen_load_pending = gen_load_pending_q;
  assign gen_load_done    = gen_load_done_q;

endmodule
