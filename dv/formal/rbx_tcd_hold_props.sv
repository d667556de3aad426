// Telecommand outputs under a channel reset: the offered beat, then the serial bit in progress
//
// The checker measures each bit's low phase (load to rise) and high phase in normal running. When
// the channel is held, it predicts tc_clk and tc_bit clock by clock: a bit loaded after a bit was
// clocked finishes on the last measured lengths, any other bit goes low at once. A finishing bit
// goes on to its fall through a release, blocks new bits until then and does not count as clocked.
module rbx_tcd_hold_props #(
    parameter integer LEN_W = 24
) (
    input logic       clk,
    input logic       rst_n,
    input logic       hold,
    input logic       out_en,
    input logic       bit_lock,
    input logic       soft_valid,
    input logic       soft_sign,
    input logic [7:0] tc_tdata,
    input logic       tc_tvalid,
    input logic       tc_tready,
    input logic       tc_bit,
    input logic       tc_clk
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] WAIT = 2'd1;
  localparam logic [1:0] HIGH = 2'd2;
  localparam logic [1:0] TAIL = 2'd3;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  function automatic logic [LEN_W-1:0] step(input logic [LEN_W-1:0] count);
    step = (&count) ? count : count + 1'b1;
  endfunction

  // a finishing bit carried through a release
  logic carry_q;
  wire take = out_en & bit_lock & soft_valid & ~hold & ~carry_q;

  // the clock before
  logic       run_last;
  logic       hold_last;
  logic       en_last;
  logic       clk_last;
  logic       valid_last;
  logic       ready_last;
  logic [7:0] data_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last   <= 1'b0;
      hold_last  <= 1'b0;
      en_last    <= 1'b0;
      clk_last   <= 1'b0;
      valid_last <= 1'b0;
      ready_last <= 1'b0;
      data_last  <= 8'd0;
    end else begin
      run_last   <= 1'b1;
      hold_last  <= hold;
      en_last    <= out_en;
      clk_last   <= tc_clk;
      valid_last <= tc_tvalid;
      ready_last <= tc_tready;
      data_last  <= tc_tdata;
    end
  end

  wire hold_start = hold & ~(run_last & hold_last);
  wire held = hold & ~hold_start;

  // serial bit model
  logic [1:0] stage_q;
  logic       bit_q;
  logic       finish_q;
  logic       clocked_q;
  logic [LEN_W-1:0] wait_q;
  logic [LEN_W-1:0] wait_last;
  logic [LEN_W-1:0] high_run_q;
  logic [LEN_W-1:0] low_len;
  logic [LEN_W-1:0] high_len;

  // In running clocks and the first held one the stage is read from tc_clk, later it is predicted.
  wire [1:0] seen_stage = tc_clk ? HIGH : (stage_q == WAIT) ? WAIT : IDLE;
  wire predict = held | carry_q;
  wire [1:0] stage = predict ? stage_q : seen_stage;
  wire [LEN_W-1:0] high_age = step(high_run_q);

  wire rise_run = run_last & ~hold_last & ~carry_q & tc_clk & ~clk_last;
  wire fall_run = run_last & ~hold_last & ~carry_q & en_last & clk_last & ~tc_clk & (stage_q == HIGH);
  wire fall_seen = run_last & clk_last & ~tc_clk & (hold_last | en_last);
  wire clocked = clocked_q | (fall_seen & ~carry_q);

  logic [1:0] stage_next;

  always @(*) begin
    if (!hold && !carry_q) begin
      stage_next = take ? WAIT : !out_en ? IDLE : stage;
    end else if (!finish_q) begin
      stage_next = IDLE;
    end else begin
      case (stage)
        WAIT: stage_next = (wait_q >= low_len) ? HIGH : WAIT;
        HIGH: stage_next = (high_age >= high_len) ? TAIL : HIGH;
        default: stage_next = IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q    <= IDLE;
      carry_q    <= 1'b0;
      bit_q      <= 1'b0;
      finish_q   <= 1'b0;
      clocked_q  <= 1'b0;
      wait_q     <= '0;
      wait_last  <= '0;
      high_run_q <= '0;
      low_len    <= '0;
      high_len   <= '0;
    end else begin
      stage_q    <= stage_next;
      carry_q    <= (hold | carry_q) & finish_q & (stage_next != IDLE);
      clocked_q  <= clocked & ~hold;
      wait_q     <= take ? {{(LEN_W - 1) {1'b0}}, 1'b1} : step(wait_q);
      wait_last  <= wait_q;
      high_run_q <= (stage == HIGH) ? high_age : '0;
      if (take) begin
        bit_q    <= ~soft_sign;
        finish_q <= clocked;
      end
      if (rise_run) low_len <= wait_last;
      if (fall_run) high_len <= high_run_q;
    end
  end

  logic decide_ok;
  logic offer_ok;
  logic quiet_ok;
  logic rise_ok;
  logic drop_ok;
  logic start_ok;
  logic clk_ok;
  logic bit_ok;

  assign decide_ok = !(take && tc_clk);
  assign offer_ok  = !(run_last && valid_last && !ready_last) || (tc_tvalid && tc_tdata == data_last);
  assign quiet_ok  = !(run_last && held) || !tc_tvalid || (valid_last && !ready_last);
  assign rise_ok   = !(run_last && tc_clk && !clk_last) || hold_last || carry_q || (stage_q == WAIT);
  assign drop_ok   = !(hold_start && (stage_q == WAIT || stage_q == HIGH) && !finish_q) || (!tc_clk && !tc_bit);
  assign start_ok  = !(hold_start && finish_q && stage != IDLE) || (tc_bit == bit_q);
  assign clk_ok    = !predict || (tc_clk == (stage_q == HIGH));
  assign bit_ok    = !predict || (tc_bit == (stage_q != IDLE && bit_q));

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (decide_ok);
      assert (offer_ok);
      assert (quiet_ok);
      assert (rise_ok);
      assert (drop_ok);
      assert (start_ok);
      assert (clk_ok);
      assert (bit_ok);
    end
  end
`else
  a_decide :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) decide_ok);
  a_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) offer_ok);
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) quiet_ok);
  a_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rise_ok);
  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drop_ok);
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start_ok);
  a_clk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clk_ok);
  a_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bit_ok);
`endif

endmodule
