// Uplink carrier NCO with the apply delay
//
// A requested frequency word is queued and issued as cpll_freq_new once the previous word has been
// applied and 64 clocks have passed since the last issue. cpll_apply follows every issue by
// RBX_APPLY_LATENCY clocks and is the only point where the NCO frequency changes. The turnaround NCO
// can hold a due apply while it reruns its divider after a commit, for at most RBX_APPLY_HOLD_MAX
// clocks. A newer request overwrites a queued one, so the NCO always ends up on the latest word.
module rbx_cpll_nco (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        nco_req,
    input  wire [39:0] nco_req_word,
    input  wire        apply_hold,
    output wire [39:0] cpll_phase,
    output wire [39:0] cpll_freq,
    output wire [39:0] cpll_freq_next,
    output wire        cpll_freq_new,
    output wire        cpll_apply
);

  // verilator lint_off UNUSEDPARAM
  // shared include, this module uses only some of its fields
  `include "rbx_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SPACING = 64;
  localparam integer COUNT_W = 7;
  localparam integer APPLY_AT_VALUE = RBX_APPLY_LATENCY - 1;
  localparam integer FORCE_AT_VALUE = APPLY_AT_VALUE + RBX_APPLY_HOLD_MAX;
  localparam integer READY_AT_VALUE = SPACING - 1;
  localparam [COUNT_W-1:0] APPLY_AT = APPLY_AT_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] FORCE_AT = FORCE_AT_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] READY_AT = READY_AT_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};

  reg  [RBX_NCO_W-1:0] nco_phase_q;
  reg  [RBX_NCO_W-1:0] nco_freq_q;
  reg  [RBX_NCO_W-1:0] nco_next_q;
  reg  [RBX_NCO_W-1:0] nco_queue_word_q;
  reg                  nco_queue_valid_q;
  reg                  nco_new_q;
  reg                  nco_apply_q;
  reg                  nco_outstanding_q;
  reg  [  COUNT_W-1:0] nco_count_q;

  wire                 nco_ready = ~nco_outstanding_q & (nco_count_q >= READY_AT);
  wire                 nco_issue = nco_ready & nco_queue_valid_q;
  wire                 nco_due = nco_outstanding_q & ~nco_apply_q & (nco_count_q >= APPLY_AT);
  wire                 nco_apply = nco_due & (~apply_hold | (nco_count_q >= FORCE_AT));

  // request queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_queue_word_q  <= {RBX_NCO_W{1'b0}};
      nco_queue_valid_q <= 1'b0;
    end else if (nco_req) begin
      nco_queue_word_q  <= nco_req_word;
      nco_queue_valid_q <= 1'b1;
    end else if (nco_issue) begin
      nco_queue_valid_q <= 1'b0;
    end
  end

  // issue and apply timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_next_q        <= {RBX_NCO_W{1'b0}};
      nco_new_q         <= 1'b0;
      nco_apply_q       <= 1'b0;
      nco_outstanding_q <= 1'b0;
      nco_count_q       <= READY_AT;
    end else begin
      nco_new_q   <= nco_issue;
      nco_apply_q <= nco_apply;
      if (nco_issue) begin
        nco_next_q        <= nco_queue_word_q;
        nco_outstanding_q <= 1'b1;
        nco_count_q       <= {COUNT_W{1'b0}};
      end else begin
        if (nco_apply_q) begin
          nco_outstanding_q <= 1'b0;
        end
        if (nco_count_q != COUNT_TOP) begin
          nco_count_q <= nco_count_q + 1'b1;
        end
      end
    end
  end

  // phase accumulator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_freq_q  <= {RBX_NCO_W{1'b0}};
      nco_phase_q <= {RBX_NCO_W{1'b0}};
    end else begin
      nco_phase_q <= nco_phase_q + nco_freq_q;
      if (nco_apply_q) begin
        nco_freq_q <= nco_next_q;
      end
    end
  end

  assign cpll_phase     = nco_phase_q;
  assign cpll_freq      = nco_freq_q;
  assign cpll_freq_next = nco_next_q;
  assign cpll_freq_new  = nco_new_q;
  assign cpll_apply     = nco_apply_q;

endmodule
