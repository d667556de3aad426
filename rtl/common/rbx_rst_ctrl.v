// Reset synchronizer for the core and register-file domains.
//
// Each pin runs through its own two-flop synchronizer, so asserting one pin alone reaches its
// domain on a clock edge and the domain that keeps running never sees the other change between
// edges. Both pins low together clear every flop here at once, which gives a reset without a
// clock at power-up. cfg_reload pulses for one clock as either domain leaves reset, and the live
// outputs carry each domain's reset state as data for logic outside that domain. chan_live does
// the same for each channel's reset flop, which is low in a core reset and while chan_hold is set.
module rbx_rst_ctrl (
    input  wire clk,
    input  wire rst_n,
    input  wire presetn,
    input  wire [1:0] chan_hold,
    output wire core_rst_n,
    output wire apb_rst_n,
    output wire core_live,
    output wire apb_live,
    output wire [1:0] chan_live,
    output wire cfg_reload
);

  reg  core_meta_q;
  reg  core_sync_q;
  reg  apb_meta_q;
  reg  apb_sync_q;
  reg  core_live_q;
  reg  apb_live_q;
  reg  reload_q;
  reg  [1:0] chan_live_q;

  // Low only while both pins are low. Releasing it while one pin is still low is safe because
  // that pin's chain then samples a zero and stays in reset.
  wire both_rst_n = rst_n | presetn;

  // core domain
  always @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      core_meta_q <= 1'b0;
      core_sync_q <= 1'b0;
    end else begin
      core_meta_q <= rst_n;
      core_sync_q <= core_meta_q;
    end
  end

  // register-file domain
  always @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      apb_meta_q <= 1'b0;
      apb_sync_q <= 1'b0;
    end else begin
      apb_meta_q <= presetn;
      apb_sync_q <= apb_meta_q;
    end
  end

  // The live flops copy the second stages, so they change on the same edges as the reset nets.
  // Logic of one domain that reads the other domain's registers is masked with them, because
  // those registers change through their clear pins, which are not timed against the next edge.
  // A live flop reaches its readers by an ordinary timed path.
  always @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      core_live_q <= 1'b0;
      apb_live_q  <= 1'b0;
      reload_q    <= 1'b0;
    end else begin
      core_live_q <= core_meta_q;
      apb_live_q  <= apb_meta_q;
      reload_q    <= (core_meta_q & ~core_live_q) | (apb_meta_q & ~apb_live_q);
    end
  end

  // Each channel's reset flop takes ~chan_hold on every edge and is cleared while the core reset
  // is on, so it goes high one clock after the core domain. This copy does the same from the core
  // live flop and falls on the same edges, so the register file can mask the channel's status
  // words without a path through the channel's clear pins.
  always @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      chan_live_q <= 2'b00;
    end else begin
      chan_live_q <= {2{core_live_q}} & ~chan_hold;
    end
  end

  assign core_rst_n = core_sync_q;
  assign apb_rst_n  = apb_sync_q;
  assign core_live  = core_live_q;
  assign apb_live   = apb_live_q;
  assign chan_live  = chan_live_q & {2{core_live_q}};
  assign cfg_reload = reload_q;

endmodule
