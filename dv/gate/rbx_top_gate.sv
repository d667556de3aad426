// Netlist of rbx_top under the top-level testbench, with the RTL in lockstep
//
// The ports of this module come from the netlist (gate_rbx_top, the synthesized rbx_top with its
// modules renamed). The RTL copy (rbx_top_rtl) gets the same inputs, and every output bit that the RTL
// drives to a known value must match the netlist's at each falling edge once both resets have been
// released. The internal nets that the tests read, and the checkers that dv/chk/rbx_top_bind.sv binds
// in an RTL run, come from the RTL copy, which the output comparison ties to the netlist.
module rbx_top #(
    parameter integer BUILD    = 0,
    parameter integer CHANNELS = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        presetn,
    input  wire [13:0] adc_data,
    output wire [13:0] dac_data,
    output wire [ 7:0] agc_gain,
    input  wire [12:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,
    output wire [ 7:0] tc_tdata,
    output wire        tc_tvalid,
    input  wire        tc_tready,
    output wire        tc_bit,
    output wire        tc_clk,
    output wire        tc_lock,
    input  wire        tm_data,
    output wire        tm_clk,
    input  wire        pps,
    input  wire [13:0] adc1_data,
    output wire [ 7:0] agc1_gain,
    output wire [ 7:0] tc1_tdata,
    output wire        tc1_tvalid,
    input  wire        tc1_tready,
    output wire        tc1_bit,
    output wire        tc1_clk,
    output wire        tc1_lock
);

  `include "rbx_regmap.vh"
  `include "rbx_rgen_regs.vh"

  // netlist
  gate_rbx_top u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .adc_data  (adc_data),
      .dac_data  (dac_data),
      .agc_gain  (agc_gain),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .tc_tdata  (tc_tdata),
      .tc_tvalid (tc_tvalid),
      .tc_tready (tc_tready),
      .tc_bit    (tc_bit),
      .tc_clk    (tc_clk),
      .tc_lock   (tc_lock),
      .tm_data   (tm_data),
      .tm_clk    (tm_clk),
      .pps       (pps),
      .adc1_data (adc1_data),
      .agc1_gain (agc1_gain),
      .tc1_tdata (tc1_tdata),
      .tc1_tvalid(tc1_tvalid),
      .tc1_tready(tc1_tready),
      .tc1_bit   (tc1_bit),
      .tc1_clk   (tc1_clk),
      .tc1_lock  (tc1_lock)
  );

  // RTL copy
  wire [13:0] rtl_dac_data;
  wire [ 7:0] rtl_agc_gain;
  wire [31:0] rtl_prdata;
  wire        rtl_pready;
  wire        rtl_pslverr;
  wire        rtl_irq;
  wire [ 7:0] rtl_tc_tdata;
  wire        rtl_tc_tvalid;
  wire        rtl_tc_bit;
  wire        rtl_tc_clk;
  wire        rtl_tc_lock;
  wire        rtl_tm_clk;
  wire [ 7:0] rtl_agc1_gain;
  wire [ 7:0] rtl_tc1_tdata;
  wire        rtl_tc1_tvalid;
  wire        rtl_tc1_bit;
  wire        rtl_tc1_clk;
  wire        rtl_tc1_lock;

  rbx_top_rtl #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_rtl (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .adc_data  (adc_data),
      .dac_data  (rtl_dac_data),
      .agc_gain  (rtl_agc_gain),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (rtl_prdata),
      .pready    (rtl_pready),
      .pslverr   (rtl_pslverr),
      .irq       (rtl_irq),
      .tc_tdata  (rtl_tc_tdata),
      .tc_tvalid (rtl_tc_tvalid),
      .tc_tready (tc_tready),
      .tc_bit    (rtl_tc_bit),
      .tc_clk    (rtl_tc_clk),
      .tc_lock   (rtl_tc_lock),
      .tm_data   (tm_data),
      .tm_clk    (rtl_tm_clk),
      .pps       (pps),
      .adc1_data (adc1_data),
      .agc1_gain (rtl_agc1_gain),
      .tc1_tdata (rtl_tc1_tdata),
      .tc1_tvalid(rtl_tc1_tvalid),
      .tc1_tready(tc1_tready),
      .tc1_bit   (rtl_tc1_bit),
      .tc1_clk   (rtl_tc1_clk),
      .tc1_lock  (rtl_tc1_lock)
  );

  // internal nets that the tests read
  wire [39:0] cpll_phase = u_rtl.cpll_phase;
  wire [39:0] cpll_freq = u_rtl.cpll_freq;
  wire cpll_freq_new = u_rtl.cpll_freq_new;
  wire cpll_lock = u_rtl.cpll_lock;
  wire [39:0] xnco_phase = u_rtl.xnco_phase;
  wire [11:0] xnco_m = u_rtl.xnco_m;
  wire [11:0] xnco_n = u_rtl.xnco_n;
  wire xnco_exact = u_rtl.xnco_exact;
  wire [39:0] rdll_code_phase = u_rtl.rdll_code_phase;
  wire [47:0] rdll_chip_count = u_rtl.rdll_chip_count;
  wire rdll_code_lock = u_rtl.rdll_code_lock;
  wire ref_sel = u_rtl.ref_sel;
  wire rx0_wo_valid = u_rtl.rx0_wo_valid;
  wire wo_valid = u_rtl.wo_valid;

  // checkers of dv/chk/rbx_top_bind.sv
  rbx_turnaround_chk u_turnaround_chk (
      .clk       (clk),
      .rst_n     (u_rtl.core_rst_n),
      .cpll_phase(u_rtl.cpll_phase),
      .xnco_phase(u_rtl.xnco_phase),
      .xnco_rem  (u_rtl.xnco_rem),
      .xnco_m    (u_rtl.xnco_m),
      .xnco_n    (u_rtl.xnco_n),
      .xnco_exact(u_rtl.xnco_exact)
  );

  rbx_sat_chk u_sat_chk (
      .clk         (clk),
      .rst_n       (u_rtl.core_rst_n),
      .cpll_lock   (u_rtl.rx0_cpll_lock),
      .ddc_evt_sat (u_rtl.ddc_evt_sat),
      .agc_evt_sat (u_rtl.agc_evt_sat),
      .cpll_evt_sat(u_rtl.cpll_evt_sat)
  );

  rbx_sat_chk u_sat1_chk (
      .clk         (clk),
      .rst_n       (u_rtl.core_rst_n),
      .cpll_lock   (u_rtl.rx1_cpll_lock),
      .ddc_evt_sat (u_rtl.evt1[RBX_FLAG_DDC_SAT]),
      .agc_evt_sat (u_rtl.evt1[RBX_FLAG_AGC_SAT]),
      .cpll_evt_sat(u_rtl.evt1[RBX_FLAG_CPLL_SAT])
  );

  rbx_rgen_chk #(
      .LAT(RBX_RGEN_LAT)
  ) u_rgen_chk (
      .clk            (clk),
      .rst_n          (u_rtl.core_rst_n),
      .rgen_en        (u_rtl.rgen_cfg_committed[32*RBX_RGEN_W_CTRL+RBX_RGEN_CTRL_EN]),
      .rdll_code_lock (u_rtl.rdll_code_lock),
      .rdll_chip_count(u_rtl.rdll_chip_count),
      .rgen_chip_count(u_rtl.rgen_chip_count),
      .cfg_ack        (u_rtl.rgen_cfg_ack),
      .rng_enable     (u_rtl.rng_enable),
      .rng_data       (u_rtl.rng_data)
  );

  rbx_gate_known_chk #(
      .CHANNELS(CHANNELS)
  ) u_known_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .tc_tvalid (tc_tvalid),
      .tc_bit    (tc_bit),
      .tc_clk    (tc_clk),
      .tc_lock   (tc_lock),
      .tm_clk    (tm_clk),
      .agc_gain  (agc_gain),
      .tc1_tvalid(tc1_tvalid),
      .tc1_bit   (tc1_bit),
      .tc1_clk   (tc1_clk),
      .tc1_lock  (tc1_lock),
      .agc1_gain (agc1_gain)
  );

  // output comparison
  localparam int OUT_W = 14 + 8 + 32 + 1 + 1 + 1 + 8 + 1 + 1 + 1 + 1 + 1 + 8 + 8 + 1 + 1 + 1 + 1;

  wire [OUT_W-1:0] gate_out = {
    dac_data,
    agc_gain,
    prdata,
    pready,
    pslverr,
    irq,
    tc_tdata,
    tc_tvalid,
    tc_bit,
    tc_clk,
    tc_lock,
    tm_clk,
    agc1_gain,
    tc1_tdata,
    tc1_tvalid,
    tc1_bit,
    tc1_clk,
    tc1_lock
  };
  wire [OUT_W-1:0] rtl_out = {
    rtl_dac_data,
    rtl_agc_gain,
    rtl_prdata,
    rtl_pready,
    rtl_pslverr,
    rtl_irq,
    rtl_tc_tdata,
    rtl_tc_tvalid,
    rtl_tc_bit,
    rtl_tc_clk,
    rtl_tc_lock,
    rtl_tm_clk,
    rtl_agc1_gain,
    rtl_tc1_tdata,
    rtl_tc1_tvalid,
    rtl_tc1_bit,
    rtl_tc1_clk,
    rtl_tc1_lock
  };

  int unsigned compare_settle = 0;
  int unsigned mismatch_count = 0;
  longint unsigned compare_count = 0;

  always @(negedge clk) begin
    if (rst_n !== 1'b1 || presetn !== 1'b1) begin
      compare_settle <= 0;
    end else if (compare_settle < 8) begin
      compare_settle <= compare_settle + 1;
    end else begin
      compare_count <= compare_count + 1;
      for (int i = 0; i < OUT_W; i++) begin
        if (!$isunknown(rtl_out[i]) && gate_out[i] !== rtl_out[i]) begin
          if (mismatch_count < 8)
            $error("netlist output bit %0d is %b, RTL %b", i, gate_out[i], rtl_out[i]);
          mismatch_count++;
        end
      end
    end
  end

  final
    $display(
        "netlist against RTL: %0d clocks compared, %0d bit mismatches",
        compare_count,
        mismatch_count
    );

endmodule
