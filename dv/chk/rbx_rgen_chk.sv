// No regenerated chip gained or lost: rgen_chip_count - rdll_chip_count is constant in code lock,
// and the unit is quiet in reset
module rbx_rgen_chk #(
    parameter int LAT = 14
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rgen_en,
    input logic        rdll_code_lock,
    input logic [47:0] rdll_chip_count,
    input logic [47:0] rgen_chip_count,
    input logic        cfg_ack,
    input logic        rng_enable,
    input logic [11:0] rng_data
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  // DLL side delayed by the regeneration pipeline
  logic [47:0] count_pipe[LAT];
  logic [LAT-1:0] lock_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_pipe <= '0;
      for (int i = 0; i < LAT; i++) count_pipe[i] <= '0;
    end else begin
      lock_pipe <= {lock_pipe[LAT-2:0], rdll_code_lock & rgen_en};
      count_pipe[0] <= rdll_chip_count;
      for (int i = 1; i < LAT; i++) count_pipe[i] <= count_pipe[i-1];
    end
  end

  wire locked = lock_pipe[LAT-1] & rdll_code_lock & rgen_en;
  wire [47:0] offset_now = rgen_chip_count - count_pipe[LAT-1];

  logic held;
  logic [47:0] offset;
  int unsigned fail_count = 0;
  longint unsigned check_count = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held   <= 1'b0;
      offset <= '0;
    end else if (!locked) begin
      held <= 1'b0;
    end else if (!held) begin
      held   <= 1'b1;
      offset <= offset_now;
    end
  end

  always_ff @(posedge clk) begin
    if (chk_reset_seen && rst_n && held && locked) begin
      check_count <= check_count + 1;
      assert (offset_now == offset)
      else begin
        fail_count <= fail_count + 1;
        $error("rbx_rgen_chk: chip count offset moved from %0d to %0d in code lock", offset,
               offset_now);
      end
    end
  end

  property p_no_chip_lost;
    @(posedge clk) disable iff (!rst_n || !chk_reset_seen) (held && locked) |-> (offset_now == offset);
  endproperty

  a_no_chip_lost :
  assert property (p_no_chip_lost);

  // quiet in reset, from the second edge on, because the flops may not have seen the reset before
  // the first one
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (!rst_n && reset_seen_q) begin
      assert (!cfg_ack && !rng_enable && rng_data == '0 && rgen_chip_count == '0)
      else $error("rbx_rgen_chk: acknowledge or output active in reset");
    end
  end

endmodule
