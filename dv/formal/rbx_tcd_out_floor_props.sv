// Serial output floors: each phase of tc_clk against the nominal half symbol, one rise per entered bit
//
// H = 2^39 / sym_nominal clocks is half a nominal symbol. A rise needs ceil(115 H / 128) clocks of
// tc_bit since it took its bit, and a fall ceil(123 H / 128) clocks of tc_clk high, whatever
// sym_half does. We add up sym_nominal over each phase and compare the sum with 115 x 2^32 or
// 123 x 2^32, which is the same test without a division. A bit enters the outputs when BITS steps.
module rbx_tcd_out_floor_props #(
    parameter integer LEN_W = 8,
    parameter bit     ONE_RISE = 1'b1,
    parameter integer RISE_MAX = 255,
    parameter integer FALL_MAX = 255
) (
    input logic        clk,
    input logic        rst_n,
    input logic        out_en,
    input logic        count_clear,
    input logic        count_reset,
    input logic        finishing,
    input logic        drop,
    input logic        sym_half,
    input logic [39:0] sym_nominal,
    input logic [31:0] bit_count,
    input logic        tc_bit,
    input logic        tc_clk
);

  localparam logic [47:0] LOW_FLOOR = 48'd115 << 32;
  localparam logic [47:0] HIGH_FLOOR = 48'd123 << 32;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  function automatic logic [LEN_W-1:0] step(input logic [LEN_W-1:0] count);
    step = (&count) ? count : count + 1'b1;
  endfunction

  function automatic logic [47:0] add(input logic [47:0] sum, input logic [39:0] word);
    add = sum[47] ? sum : sum + 48'(word);
  endfunction

  // the clock before
  logic        run_last;
  logic        en_last;
  logic        clear_last;
  logic        reset_last;
  logic        finish_last;
  logic        clk_last;
  logic        bit_last;
  logic        sym_last;
  logic [31:0] count_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last    <= 1'b0;
      en_last     <= 1'b0;
      clear_last  <= 1'b0;
      reset_last  <= 1'b0;
      finish_last <= 1'b0;
      clk_last    <= 1'b0;
      bit_last    <= 1'b0;
      sym_last    <= 1'b0;
      count_last  <= '0;
    end else begin
      run_last    <= 1'b1;
      en_last     <= out_en;
      clear_last  <= count_clear;
      reset_last  <= count_reset;
      finish_last <= finishing;
      clk_last    <= tc_clk;
      bit_last    <= tc_bit;
      sym_last    <= sym_half;
      count_last  <= bit_count;
    end
  end

  // pin events
  wire entry = run_last & ~clear_last & ~count_reset & ~reset_last & (bit_count != count_last);
  wire moved = run_last & (tc_bit != bit_last);
  wire rise = run_last & tc_clk & ~clk_last;
  wire fall = run_last & ~tc_clk & clk_last;
  wire cut = ~en_last & ~finish_last;

  // Phase lengths in clocks and in sums of the nominal word, and the bit waiting for its rise. The
  // word changes only while out_en is low, which cuts the phase, so each sum is clocks x F0.
  logic [LEN_W-1:0] low_q;
  logic [LEN_W-1:0] high_q;
  logic [47:0] low_sum;
  logic [47:0] high_sum;
  logic armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q    <= '0;
      high_q   <= '0;
      low_sum  <= '0;
      high_sum <= '0;
      armed_q  <= 1'b0;
    end else begin
      low_q    <= (entry || moved) ? {{(LEN_W - 1) {1'b0}}, 1'b1} : step(low_q);
      high_q   <= rise ? {{(LEN_W - 1) {1'b0}}, 1'b1} : step(high_q);
      low_sum  <= (entry || moved) ? 48'(sym_nominal) : add(low_sum, sym_nominal);
      high_sum <= rise ? 48'(sym_nominal) : add(high_sum, sym_nominal);
      armed_q  <= (entry | armed_q & ~rise) & ~drop;
    end
  end

  logic step_ok;
  logic cut_ok;
  logic entry_ok;
  logic bit_ok;
  logic rise_ok;
  logic rise_wait_ok;
  logic fall_wait_ok;
  logic low_ok;
  logic high_ok;

  assign step_ok  = !entry || (bit_count == count_last + 32'd1);
  assign cut_ok   = !(run_last && cut) || (!tc_clk && !tc_bit);
  // a bit enters only while tc_clk is low and the bit before has risen
  assign entry_ok = !entry || (!clk_last && !tc_clk && (!armed_q || !ONE_RISE));
  // BITS reads zero under a channel reset, so a bit taken on the edge into a held clock shows only
  // on tc_bit
  assign bit_ok   = !moved || (!tc_clk && ((entry || count_reset) ? !clk_last :
      (!tc_bit && (cut || (finish_last && !clk_last)))));
  assign rise_ok  = !rise || armed_q || !ONE_RISE;
  // The harness bounds sym_half, so a bit that is not cut rises within RISE_MAX clocks and falls
  // within FALL_MAX. The bounds also keep every phase that is checked inside the induction depth.
  assign rise_wait_ok = !ONE_RISE || !armed_q || rise || (!tc_clk && low_q < LEN_W'(RISE_MAX));
  assign fall_wait_ok = !ONE_RISE || !tc_clk || rise || !en_last || high_q < LEN_W'(FALL_MAX);
  assign low_ok   = !rise || low_sum >= LOW_FLOOR;
  assign high_ok  = !fall || cut || high_sum >= HIGH_FLOOR;

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (step_ok);
      assert (cut_ok);
      assert (entry_ok);
      assert (bit_ok);
      assert (rise_ok);
      assert (rise_wait_ok);
      assert (fall_wait_ok);
      assert (low_ok);
      assert (high_ok);
    end
  end
`else
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step_ok);
  a_cut :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cut_ok);
  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) entry_ok);
  a_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bit_ok);
  a_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rise_ok);
  a_rise_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rise_wait_ok);
  a_fall_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fall_wait_ok);
  a_low :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) low_ok);
  a_high :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) high_ok);
`endif

  // Phases held by a floor. A free rise comes one clock after a rise of sym_half, and a free fall
  // one clock after a fall of it, so a rise or fall with an older edge of sym_half since the bit was
  // taken (or since the rise), and none in the clock before, was held by its floor.
  logic sym_last2;
  logic cross_q;
  logic bound_q;
  wire sym_rise = sym_half & ~sym_last;
  wire sym_fall = ~sym_half & sym_last;
  wire rose_last = sym_last & ~sym_last2;
  wire fell_last = ~sym_last & sym_last2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_last2 <= 1'b0;
      cross_q   <= 1'b0;
      bound_q   <= 1'b0;
    end else begin
      sym_last2 <= sym_last;
      cross_q   <= entry ? sym_rise : cross_q | sym_rise;
      bound_q   <= rise ? sym_fall : bound_q | sym_fall;
    end
  end

  wire low_exact = rise && low_sum >= LOW_FLOOR && low_sum - 48'(sym_nominal) < LOW_FLOOR;
  wire high_exact = fall && !cut && high_sum >= HIGH_FLOOR && high_sum - 48'(sym_nominal) < HIGH_FLOOR;
  wire low_held = low_exact && cross_q && !rose_last;
  wire high_held = high_exact && bound_q && !fell_last;

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      cover (low_held);
      cover (high_held);
    end
  end
`else
  c_low_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) low_held);
  c_high_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) high_held);
`endif

endmodule
