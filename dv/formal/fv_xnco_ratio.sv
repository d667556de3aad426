// Stand-in for rbx_xnco_ratio in the turnaround proof: the ratio unit's contract, not its datapath
//
// A start latches the word, M and N. Some clocks later, unless another start comes first, ready
// rises with a free q and a free r below N. The unit's promise N*q + r = M*F modulo 2^40 is an
// assumption of the algebra proof (fv_xnco_algebra).
// Ready falls in the clock after a start, as in the unit. The latency is free, so it covers the
// unit's 24 clocks and any other, except in the return proof (XNCO_RETURN), which takes ready at most
// 24 clocks after the start. The multiplier and divider have proofs of their own.
module rbx_xnco_ratio (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [39:0] word,
    input  wire [11:0] m,
    input  wire [11:0] n,
    output wire        busy,
    output wire        ready,
    output wire [39:0] q,
    output wire [11:0] r
);

  (* anyseq *)wire        model_done;
  (* anyseq *)wire [39:0] model_q;
  (* anyseq *)wire [11:0] model_r;

  reg  [39:0] model_word_q;
  reg  [11:0] model_m_q;
  reg  [11:0] model_n_q;
  reg         model_run_q;
  reg         model_ready_q;
  reg  [39:0] model_q_q;
  reg  [11:0] model_r_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_word_q  <= 40'd0;
      model_m_q     <= 12'd0;
      model_n_q     <= 12'd0;
      model_run_q   <= 1'b0;
      model_ready_q <= 1'b0;
      model_q_q     <= 40'd0;
      model_r_q     <= 12'd0;
    end else if (start) begin
      model_word_q  <= word;
      model_m_q     <= m;
      model_n_q     <= n;
      model_run_q   <= 1'b1;
      model_ready_q <= 1'b0;
    end else if (model_run_q && model_done) begin
      model_run_q   <= 1'b0;
      model_ready_q <= 1'b1;
      model_q_q     <= model_q;
      model_r_q     <= model_r;
    end
  end

  // The product relation is left to the algebra proof, which assumes it, so only r < N is needed here.
  always @(*) begin
    if (model_run_q && model_done) assume (model_r < model_n_q);
  end

`ifdef XNCO_RETURN
  // Ready at most 24 clocks after the start, as the unit's is.
  reg [4:0] model_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_age_q <= 5'd0;
    else if (start) model_age_q <= 5'd0;
    else if (model_run_q) model_age_q <= model_age_q + 5'd1;
  end

  always @(*) begin
    if (model_run_q && model_age_q >= 5'd22) assume (model_done);
  end
`endif

  assign busy  = start | model_run_q;
  assign ready = model_ready_q;
  assign q     = model_q_q;
  assign r     = model_r_q;

endmodule
