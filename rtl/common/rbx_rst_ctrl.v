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
  // verilator lint_off SYNCASYNCNET
  // The register file reads the core reset as data to cancel commits; it is a flop of this clock.
  reg  core_sync_q;
  // verilator lint_on SYNCASYNCNET
  reg  apb_meta_q;
  reg  apb_sync_q;
  reg  core_seen_q;
  reg  apb_seen_q;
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

  // Reload pulse, aligned with the first clock out of reset. The seen flops copy the second
  // stage so that no reset net is read as data here.
  always @(posedge clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      core_seen_q <= 1'b0;
      apb_seen_q  <= 1'b0;
      reload_q    <= 1'b0;
    end else begin
      core_seen_q <= core_meta_q;
      apb_seen_q  <= apb_meta_q;
      reload_q    <= (core_meta_q & ~core_seen_q) | (apb_meta_q & ~apb_seen_q);
    end
  end

  assign core_rst_n = core_sync_q;
  assign apb_rst_n  = apb_sync_q;
  assign cfg_reload = reload_q;

endmodule
