// Reset synchronizer for the core and register-file domains.
//
// Each pin runs through its own two-flop synchronizer, so asserting one pin alone reaches its
// domain on a clock edge and the domain that keeps running never sees the other change between
// edges. Both pins low together clear every flop here at once, which gives a reset without a
// clock at power-up. cfg_reload pulses for one clock as either domain leaves reset.
module rbx_rst_ctrl (
    input  wire clk,
    input  wire rst_n,
    input  wire presetn,
    output wire core_rst_n,
    output wire apb_rst_n,
    output wire cfg_reload
);

  reg  core_meta_q;
  reg  core_sync_q;
  reg  apb_meta_q;
  reg  apb_sync_q;
  reg  reload_q;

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

  // reload pulse, aligned with the first clock out of reset
  always @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      reload_q <= 1'b0;
    end else begin
      reload_q <= (core_meta_q & ~core_sync_q) | (apb_meta_q & ~apb_sync_q);
    end
  end

  assign core_rst_n = core_sync_q;
  assign apb_rst_n  = apb_sync_q;
  assign cfg_reload = reload_q;

endmodule
