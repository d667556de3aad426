// Serial and stream outputs of one telecommand channel, checked at the top-level ports
module rbx_tc_serial_chk #(
    parameter int CHANNEL = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        presetn,
    input logic [12:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic [ 7:0] tc_tdata,
    input logic        tc_tvalid,
    input logic        tc_tready,
    input logic        tc_bit,
    input logic        tc_clk,
    input logic        tc_lock
);

  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_tcd_regs.vh"

  // The symbol NCO is steered by the DTTL, so a pulse may come out a little short of the committed
  // rate's half period, and the specification gives no bound for that. At 1 kbit/s and 12 dB the
  // steering took 0.72 % off a half period, so we allow 1 % and one clock of quantization, which
  // still catches the 1.6 % runt of a hold in a low phase.
  localparam real WIDTH_SLACK = 0.01;
  localparam int EXEMPT_CLOCKS = 8;

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  int unsigned fail_count = 0;
  int unsigned high_checked = 0;
  int unsigned low_checked = 0;
  int unsigned rises = 0;
  int unsigned stalls_done = 0;
  int shortest_high = -1;
  int shortest_low = -1;

  // symbol-rate word from the channel's telecommand group

  // The register file copies the shadow into the committed copy when the unit takes the commit,
  // which the ports do not show. We keep the word of the last request and the one before it, and
  // the shorter half period of the two applies. A reset cancels a pending commit, so after one we
  // keep whichever of the two is faster.
  logic [39:0] sym_shadow = '0;
  logic [39:0] sym_word_last = '0;
  logic [39:0] sym_word_new = '0;
  bit reset_since_request = 1'b0;
  longint unsigned clock_count = 0;
  longint unsigned commit_clock = 0;
  bit commit_seen = 1'b0;

  wire apb_done = psel && penable && pready && pwrite && !pslverr;
  wire page_ours = (paddr[12] == CHANNEL[0]);
  wire [5:0] word_index = paddr[7:2];

  function automatic logic [31:0] merge_strobes(input logic [31:0] old, input logic [31:0] data,
                                                input logic [3:0] strobes);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strobes[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  function automatic real half_period(input logic [39:0] word);
    if (word == '0) return 0.0;
    return (2.0 ** RBX_NCO_W) / $itor(word) / 2.0;
  endfunction

  function automatic bit faster(input logic [39:0] word, input logic [39:0] other);
    if (half_period(word) == 0.0) return 1'b0;
    return half_period(other) == 0.0 || half_period(word) < half_period(other);
  endfunction

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (!presetn) sym_shadow <= '0;
    if (!presetn || !rst_n) reset_since_request <= 1'b1;
    if (presetn && apb_done && page_ours) begin
      if (paddr[11:8] == RBX_BLK_TCD && word_index == 6'(RBX_TCD_W_SYM_FREQ_LO))
        sym_shadow[31:0] <= merge_strobes(sym_shadow[31:0], pwdata, pstrb);
      if (paddr[11:8] == RBX_BLK_TCD && word_index == 6'(RBX_TCD_W_SYM_FREQ_HI))
        sym_shadow[39:32] <= 8'(merge_strobes({24'd0, sym_shadow[39:32]}, pwdata, pstrb));
      if (paddr[11:0] == RBX_SYS_COMMIT && pwdata[RBX_GRP_TCD]) begin
        if (!(reset_since_request && faster(sym_word_last, sym_word_new)))
          sym_word_last <= sym_word_new;
        sym_word_new <= sym_shadow;
        reset_since_request <= 1'b0;
        commit_clock <= clock_count;
        commit_seen <= 1'b1;
      end
    end
  end

  // shortest half period of the words that may be running, in clocks, 0 with none
  real half_clocks;
  always_comb begin
    real a;
    real b;
    a = half_period(sym_word_last);
    b = half_period(sym_word_new);
    if (a == 0.0) half_clocks = b;
    else if (b == 0.0) half_clocks = a;
    else half_clocks = (a < b) ? a : b;
  end

  int min_width;
  int setup_min;
  int hold_min;
  assign min_width = $rtoi(half_clocks * (1.0 - WIDTH_SLACK)) - 1;

  // The interface specification gives 14 us before and 15 us after the rising edge at 32 kbit/s
  // and about half a symbol at lower rates, so the 32 kbit/s figures scale with the period.
  assign setup_min = $rtoi(2.0 * half_clocks * 14.0 / 31.25);
  assign hold_min  = $rtoi(2.0 * half_clocks * 15.0 / 31.25);

  // A commit that clears EN or leaves the settings out of range parks the outputs at once, so
  // it may cut a high phase short and move tc_bit with tc_clk.
  wire  parking = commit_seen && (clock_count - commit_clock <= longint'(EXEMPT_CLOCKS));

  // run lengths of tc_clk and of tc_bit, in clocks; a run that saw a core reset is not measured
  logic clk_level_q = 1'b0;
  int   clk_run_q = 0;
  bit   clk_run_valid_q = 1'b0;
  int   bit_run_q = 0;
  bit   bit_run_valid_q = 1'b0;
  int   since_rise_q = 0;
  bit   rise_seen_q = 1'b0;
  logic bit_level_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_level_q <= 1'b0;
      clk_run_q <= 0;
      clk_run_valid_q <= 1'b0;
      bit_run_q <= 0;
      bit_run_valid_q <= 1'b0;
      since_rise_q <= 0;
      rise_seen_q <= 1'b0;
      bit_level_q <= 1'b0;
    end else begin
      if (tc_clk !== clk_level_q) begin
        clk_level_q <= tc_clk;
        clk_run_q <= 1;
        clk_run_valid_q <= 1'b1;
      end else begin
        clk_run_q <= clk_run_q + 1;
      end
      if (tc_bit !== bit_level_q) begin
        bit_level_q <= tc_bit;
        bit_run_q <= 1;
        bit_run_valid_q <= 1'b1;
      end else begin
        bit_run_q <= bit_run_q + 1;
      end
      if (tc_clk === 1'b1 && clk_level_q !== 1'b1) begin
        since_rise_q <= 1;
        rise_seen_q  <= 1'b1;
      end else begin
        since_rise_q <= since_rise_q + 1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  wire clk_rise = tc_clk === 1'b1 && clk_level_q === 1'b0;
  wire clk_fall = tc_clk === 1'b0 && clk_level_q === 1'b1;
  wire bit_change = tc_bit !== bit_level_q;

  // serial clock
  known_outputs :
  assert property (!$isunknown({tc_clk, tc_bit, tc_lock, tc_tvalid}))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: serial or stream output unknown", CHANNEL);
  end

  rate_known :
  assert property (clk_rise |-> half_clocks > 0.0)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk rose with no symbol rate committed", CHANNEL);
  end

  high_wide :
  assert property (clk_fall && clk_run_valid_q && !parking |-> clk_run_q >= min_width)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk high for %0d clocks, at least %0d expected", CHANNEL,
           $sampled(clk_run_q), $sampled(min_width));
  end

  low_wide :
  assert property (clk_rise && clk_run_valid_q |-> clk_run_q >= min_width)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk low for %0d clocks, at least %0d expected", CHANNEL,
           $sampled(clk_run_q), $sampled(min_width));
  end

  // tc_bit around the rising edge
  bit_still_at_clock :
  assert property (bit_change && !parking |-> tc_clk === 1'b0 && clk_level_q === 1'b0)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_bit changed while tc_clk was high", CHANNEL);
  end

  bit_setup :
  assert property (clk_rise |-> !bit_change && (!bit_run_valid_q || bit_run_q >= setup_min))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_bit stable %0d clocks before the rise, %0d needed", CHANNEL,
           $sampled(bit_run_q), $sampled(setup_min));
  end

  bit_hold :
  assert property (bit_change && rise_seen_q && !parking |-> since_rise_q >= hold_min)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_bit changed %0d clocks after the rise, %0d needed", CHANNEL,
           $sampled(since_rise_q), $sampled(hold_min));
  end

  // AXI4-Stream
  valid_holds :
  assert property (tc_tvalid && !tc_tready |=> tc_tvalid)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_tvalid fell without a handshake", CHANNEL);
  end

  data_holds :
  assert property (tc_tvalid && !tc_tready |=> $stable(tc_tdata))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_tdata changed while waiting", CHANNEL);
  end

  data_known :
  assert property (tc_tvalid |-> !$isunknown(tc_tdata))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_tdata unknown while offered", CHANNEL);
  end

  // counts of what was checked
  bit stalled_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && chk_reset_seen) begin
      if (clk_rise) rises++;
      if (clk_fall && clk_run_valid_q && !parking) begin
        high_checked++;
        if (shortest_high < 0 || clk_run_q < shortest_high) shortest_high = clk_run_q;
      end
      if (clk_rise && clk_run_valid_q) begin
        low_checked++;
        if (shortest_low < 0 || clk_run_q < shortest_low) shortest_low = clk_run_q;
      end
      if (tc_tvalid === 1'b1 && tc_tready === 1'b1 && stalled_q) stalls_done++;
    end
    stalled_q <= tc_tvalid === 1'b1 && tc_tready === 1'b0;
  end

  cover_high :
  cover property (clk_fall && clk_run_valid_q && !parking);

  cover_low :
  cover property (clk_rise && clk_run_valid_q);

  cover_stall_done :
  cover property (tc_tvalid && !tc_tready ##1 tc_tvalid && tc_tready);

  final
    $display(
        "rbx_tc_serial_chk %0d: %0d rises, %0d high and %0d low phases checked (shortest %0d and %0d clocks), %0d stalls ended in a transfer, %0d failures",
        CHANNEL,
        rises,
        high_checked,
        low_checked,
        shortest_high,
        shortest_low,
        stalls_done,
        fail_count
    );

endmodule
