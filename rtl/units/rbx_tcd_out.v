// Soft-bit queue, AXI4-Stream and serial output of the telecommand demodulator
//
// A soft bit decided while bit lock is high goes to the queue and to tc_bit in the same clock,
// provided tc_clk is low and the last bit has risen. tc_clk rises at the next mid-symbol and falls at
// the next boundary of the symbol clock, and neither edge comes before a floor measured with the
// nominal symbol word, which keeps the decoder's setup and hold whatever the DTTL does. The stream
// register and the serial stage run on the core reset, and under a channel reset a serial bit in
// flight finishes on the last bit's phase lengths while the queue and counters are cleared.
module rbx_tcd_out #(
    parameter integer FIFO_DEPTH = 16
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            chan_rst_n,
    input  wire                            hold,
    input  wire                            out_en,
    input  wire                            count_clear,
    input  wire                            bit_lock,
    input  wire                            soft_valid,
    input  wire [                     5:0] soft_bit,
    input  wire                            sym_half,
    input  wire [                    39:0] sym_nominal,
    output wire [                     7:0] tc_tdata,
    output wire                            tc_tvalid,
    input  wire                            tc_tready,
    output wire                            tc_bit,
    output wire                            tc_clk,
    output wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    output wire [                    31:0] bit_count,
    output wire [                    15:0] drop_count,
    output wire                            evt_fifo_ovf
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SW = RBX_TCD_SOFT_W;
  localparam integer NW = RBX_TCD_DROP_W;
  localparam integer QUEUE_DEPTH = FIFO_DEPTH - 1;
  localparam integer QUEUE_CW = $clog2(QUEUE_DEPTH + 1);
  localparam integer COUNT_W = $clog2(FIFO_DEPTH + 1);
  // serial phase lengths, enough for half a symbol at 4 bit/s and more
  localparam integer LEN_W = 24;

  // A bit enters the outputs only when the serial stage can give it a full low phase, that is once
  // a symbol boundary has passed with tc_clk low and no finishing bit left. A bit decided while
  // tc_clk is still held high by its floor, or before the last bit has risen, is not taken at all.
  reg out_ready_q;
  reg out_clk_q;
  reg out_armed_q;
  wire out_take = out_en & bit_lock & soft_valid & ~hold & out_ready_q & ~out_clk_q & ~out_armed_q;

  // queue behind the output register
  reg out_valid_q;
  reg [SW-1:0] out_data_q;
  wire out_free = ~out_valid_q | tc_tready;
  wire queue_valid;
  wire queue_in_ready;
  wire [SW-1:0] queue_data;
  wire [QUEUE_CW-1:0] queue_count;
  wire out_direct = out_take & out_free & ~queue_valid;
  // verilator lint_off UNUSEDSIGNAL
  // full and empty repeat what count and the handshakes already give
  wire queue_full;
  wire queue_empty;
  // verilator lint_on UNUSEDSIGNAL

  rbx_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(SW)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (chan_rst_n),
      .in_valid (out_take & ~out_direct),
      .in_ready (queue_in_ready),
      .in_data  (soft_bit),
      .out_valid(queue_valid),
      .out_ready(out_free),
      .out_data (queue_data),
      .count    (queue_count),
      .full     (queue_full),
      .empty    (queue_empty)
  );

  // stream output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_data_q  <= {SW{1'b0}};
    end else if (out_free) begin
      if (queue_valid) begin
        out_valid_q <= 1'b1;
        out_data_q  <= queue_data;
      end else if (out_take) begin
        out_valid_q <= 1'b1;
        out_data_q  <= soft_bit;
      end else begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign tc_tvalid  = out_valid_q;
  assign tc_tdata   = {{(RBX_TC_TDATA_W - SW) {1'b0}}, out_data_q};
  assign fifo_count = {{(COUNT_W - QUEUE_CW) {1'b0}}, queue_count} + {{(COUNT_W - 1) {1'b0}}, out_valid_q};

  // counters
  wire out_drop = out_take & ~(out_direct | queue_in_ready);
  reg [31:0] out_bits_q;
  reg [NW-1:0] out_drops_q;
  reg out_evt_ovf_q;

  always @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      out_bits_q    <= 32'd0;
      out_drops_q   <= {NW{1'b0}};
      out_evt_ovf_q <= 1'b0;
    end else if (count_clear) begin
      out_bits_q    <= 32'd0;
      out_drops_q   <= {NW{1'b0}};
      out_evt_ovf_q <= 1'b0;
    end else begin
      out_evt_ovf_q <= out_drop;
      if (out_take) out_bits_q <= out_bits_q + 32'd1;
      if (out_drop && out_drops_q != {NW{1'b1}}) out_drops_q <= out_drops_q + 1'b1;
    end
  end

  // serial output
  reg out_bit_q;
  reg out_half_q;
  reg out_carry_q;
  reg [LEN_W-1:0] out_gap_q;
  reg [LEN_W-1:0] out_phase_q;
  reg [LEN_W-1:0] out_low_q;
  reg [LEN_W-1:0] out_high_q;
  reg out_fell_q;
  reg out_timed_q;
  reg out_tail_q;

  // Phase floors, in units of 2^32, a 128th of half a nominal symbol. The span restarts at each
  // load and each rise, adds the nominal word every clock and stops once past the fall floor. The
  // active settings read zero under a channel reset, which is why we keep our own copy of the word
  // from the last running clock.
  localparam [8:0] RISE_FLOOR = 9'd115;
  localparam [8:0] FALL_FLOOR = 9'd123;
  reg [39:0] out_nominal_q;
  reg [40:0] out_span_q;
  reg out_cross_q;
  reg out_closed_q;
  wire [39:0] out_step = (hold || out_carry_q) ? out_nominal_q : sym_nominal;
  wire out_rise_open = out_span_q[40:32] >= RISE_FLOOR;
  wire out_fall_open = out_span_q[40:32] >= FALL_FLOOR;
  wire [40:0] out_span_start = {1'b0, out_step};
  wire [40:0] out_span_next = out_fall_open ? out_span_q : out_span_q + out_span_start;

  // The mid-symbol crossing is kept until the rise floor lets the bit rise, and the boundary that
  // closes the bit's symbol until the fall floor lets it fall.
  wire out_boundary = out_half_q & ~sym_half;
  wire out_crossing = out_armed_q & sym_half & ~out_half_q;
  wire out_rise = out_armed_q & (out_crossing | out_cross_q) & out_rise_open;
  wire out_fall = out_clk_q & (~sym_half | out_closed_q) & out_fall_open;
  // A risen bit always finishes. Before the first fall since the reset or release its high phase
  // is not known yet, so it takes the low phase it has just had. A bit that has not risen by the
  // release is dropped, so no bit from before the hold rises after it.
  wire out_finish = out_clk_q | (out_armed_q & out_timed_q & hold);
  wire [LEN_W-1:0] out_high_len = out_timed_q ? out_high_q : out_low_q;
  wire [LEN_W-1:0] out_gap_next = (&out_gap_q) ? out_gap_q : out_gap_q + 1'b1;
  wire [LEN_W-1:0] out_phase_next = (&out_phase_q) ? out_phase_q : out_phase_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bit_q   <= 1'b0;
      out_clk_q   <= 1'b0;
      out_armed_q <= 1'b0;
      out_half_q  <= 1'b0;
      out_ready_q <= 1'b0;
      out_carry_q <= 1'b0;
      out_gap_q   <= {LEN_W{1'b0}};
      out_phase_q <= {LEN_W{1'b0}};
      out_low_q   <= {LEN_W{1'b0}};
      out_high_q  <= {LEN_W{1'b0}};
      out_fell_q  <= 1'b0;
      out_timed_q <= 1'b0;
      out_tail_q  <= 1'b0;
      out_span_q  <= 41'd0;
      out_cross_q <= 1'b0;
      out_closed_q <= 1'b0;
    end else if (hold || out_carry_q) begin
      // Channel reset: a bit in flight finishes on the last bit's timing, anything else goes low.
      // A release does not stop the finishing bit, and the tail clears timed, so the bit never
      // counts as clocked after the release.
      out_half_q  <= 1'b0;
      out_ready_q <= 1'b0;
      out_fell_q  <= 1'b0;
      out_gap_q   <= out_gap_next;
      out_phase_q <= out_phase_next;
      out_span_q  <= out_span_next;
      out_cross_q <= 1'b0;
      out_closed_q <= 1'b0;
      // tc_bit stays for one clock after the finishing fall, as after a fall in normal running
      if (out_tail_q) begin
        out_bit_q   <= 1'b0;
        out_timed_q <= 1'b0;
        out_tail_q  <= 1'b0;
        out_carry_q <= 1'b0;
      end else if (!out_finish) begin
        out_bit_q   <= 1'b0;
        out_armed_q <= 1'b0;
        out_timed_q <= 1'b0;
        out_carry_q <= 1'b0;
      end else if (out_armed_q) begin
        out_carry_q <= 1'b1;
        if (out_gap_q >= out_low_q && out_rise_open) begin
          out_clk_q   <= 1'b1;
          out_armed_q <= 1'b0;
          out_phase_q <= {{(LEN_W - 1) {1'b0}}, 1'b1};
          out_span_q  <= out_span_start;
        end
      end else begin
        out_carry_q <= 1'b1;
        if (out_phase_q >= out_high_len && out_fall_open) begin
          out_clk_q  <= 1'b0;
          out_tail_q <= 1'b1;
        end
      end
    end else if (!out_en) begin
      out_tail_q  <= 1'b0;
      out_bit_q   <= 1'b0;
      out_clk_q   <= 1'b0;
      out_armed_q <= 1'b0;
      out_half_q  <= 1'b0;
      out_fell_q  <= 1'b0;
      out_gap_q   <= out_gap_next;
      out_phase_q <= out_phase_next;
      out_span_q  <= out_span_next;
      out_cross_q <= 1'b0;
      out_closed_q <= 1'b0;
      if (out_clk_q) out_ready_q <= 1'b0;
      if (out_fell_q) out_timed_q <= 1'b1;
    end else begin
      out_tail_q  <= 1'b0;
      out_half_q  <= sym_half;
      out_gap_q   <= out_boundary ? {{(LEN_W - 1) {1'b0}}, 1'b1} : out_gap_next;
      out_phase_q <= out_phase_next;
      out_span_q  <= out_span_next;
      if (out_boundary) out_ready_q <= 1'b1;
      if (out_crossing) out_closed_q <= 1'b0;
      else if (out_boundary) out_closed_q <= 1'b1;
      // A bit counts as timed one clock after its fall, so that its high phase is stored first.
      out_fell_q <= 1'b0;
      if (out_fell_q) out_timed_q <= 1'b1;
      if (out_take) begin
        out_bit_q   <= ~soft_bit[SW-1];
        out_armed_q <= 1'b1;
        out_cross_q <= 1'b0;
        out_span_q  <= out_span_start;
      end else if (out_rise) begin
        out_clk_q   <= 1'b1;
        out_armed_q <= 1'b0;
        out_cross_q <= 1'b0;
        out_low_q   <= out_gap_q;
        out_phase_q <= {{(LEN_W - 1) {1'b0}}, 1'b1};
        out_span_q  <= out_span_start;
      end else if (out_crossing) begin
        out_cross_q <= 1'b1;
      end else if (out_fall) begin
        out_clk_q  <= 1'b0;
        out_high_q <= out_phase_q;
        out_fell_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_nominal_q <= 40'd0;
    else if (!hold && !out_carry_q) out_nominal_q <= sym_nominal;
  end

  // Both serial outputs are flops, so neither can glitch when the channel reset starts or ends.
  assign tc_bit       = out_bit_q;
  assign tc_clk       = out_clk_q;
  assign bit_count    = out_bits_q;
  assign drop_count   = out_drops_q;
  assign evt_fifo_ovf = out_evt_ovf_q;

endmodule
