// AGC step conversion: the frozen total gain against the dB-to-log2 rule of the numerics
module tb_agc_convert;

  `include "rbx_defs.vh"
  `include "rbx_agc_regs.vh"

  localparam integer WATCHDOG = 200000;
  localparam integer INIT_WORD = 200;
  localparam integer READ_AFTER = 3000;
  localparam integer STEPS = 6;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [32*RBX_AGC_NCFG-1:0] cfg_shadow = '0;
  reg [32*RBX_AGC_NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*RBX_AGC_NSTAT-1:0] stat_data;
  reg ddc_valid = 1'b0;
  reg signed [15:0] ddc_i = '0;
  reg signed [15:0] ddc_q = '0;
  wire agc_valid;
  wire signed [15:0] agc_i;
  wire signed [15:0] agc_q;
  wire [7:0] agc_gain;
  wire evt_fullscale;
  wire evt_sat;

  rbx_agc #(
      .NCFG (RBX_AGC_NCFG),
      .NSTAT(RBX_AGC_NSTAT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .cfg_ack      (cfg_ack),
      .stat_data    (stat_data),
      .ddc_valid    (ddc_valid),
      .ddc_i        (ddc_i),
      .ddc_q        (ddc_q),
      .ddc_fullscale(1'b0),
      .agc_valid    (agc_valid),
      .agc_i        (agc_i),
      .agc_q        (agc_q),
      .agc_gain     (agc_gain),
      .evt_fullscale(evt_fullscale),
      .evt_sat      (evt_sat)
  );

  always #8 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: agc_convert: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // 8 Msps samples of a small tone, as from an enabled down-converter
  int  div = 0;
  real tone_phase = 0.0;
  always @(posedge clk) begin
    div <= (div + 1) % RBX_STROBE_DIV;
    ddc_valid <= (div == 2);
    if (div == 2) begin
      ddc_i <= 16'(int'($floor(1000.0 * $cos(tone_phase) + 0.5)));
      ddc_q <= 16'(int'($floor(1000.0 * $sin(tone_phase) + 0.5)));
      tone_phase = tone_phase + 2.0 * 3.141592653589793 * 0.0371;
    end
  end

  // 1 / (20 log10 2) to 19 fraction bits, then the product rounded half to even to 16
  function automatic longint db_to_log2(input longint db_word, input int frac_bits);
    longint scale, product, drop, floor_part, rest, half;
    scale = longint'($floor(1.0 / (20.0 * $log10(2.0)) * real'(1 << 19) + 0.5));
    product = db_word * scale;
    drop = frac_bits + 19 - RBX_AGC_GAIN_FRAC;
    floor_part = product >>> drop;
    rest = product - (floor_part <<< drop);
    half = longint'(1) <<< (drop - 1);
    if (rest > half || (rest == half && floor_part[0])) floor_part++;
    return floor_part;
  endfunction

  task automatic commit();
    cfg_pending <= 1'b1;
    @(posedge clk);
    while (!cfg_ack) @(posedge clk);
    cfg_pending <= 1'b0;
    cfg_committed = cfg_shadow;
  endtask

  int errors = 0;

  // EN and FREEZE from a disabled loop, so that G starts at INIT x step and stays
  task automatic check_step(input int step_word);
    longint want;
    longint seen;
    begin
      cfg_shadow[32*RBX_AGC_W_CTRL+:32] = '0;
      commit();
      repeat (100) @(posedge clk);
      cfg_shadow[32*RBX_AGC_W_STEP+:32] = step_word;
      cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_EN] = 1'b1;
      cfg_shadow[32*RBX_AGC_W_CTRL+RBX_AGC_CTRL_FREEZE] = 1'b1;
      commit();
      repeat (READ_AFTER) @(posedge clk);
      #1;
      want = INIT_WORD * db_to_log2(step_word, 12);
      seen = $signed(stat_data[32*RBX_AGC_S_TOTAL_GAIN+:32]);
      $display("STEP 0x%04h: TOTAL_GAIN %0d = %0d x %0.2f, expected %0d = %0d x %0d", step_word,
               seen, INIT_WORD, real'(seen) / INIT_WORD, want, INIT_WORD, want / INIT_WORD);
      if (seen != want) errors++;
    end
  endtask

  int steps[STEPS];

  initial begin
    // The first three steps round the other way with one LSB more in the constant, so they tell
    // 87082 from 87083. 0x1758 (1.458984 dB) is 15881 a step with the first and 15882 with the second.
    steps = '{16'h1758, 16'h0137, 16'h0313, 16'h0800, 16'h1fff, 16'h0001};

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cfg_committed[32*RBX_AGC_W_INIT+:8] = INIT_WORD;
    cfg_committed[32*RBX_AGC_W_LOOP+RBX_AGC_LOOP_WINDOW_LSB+:4] = 8;
    cfg_committed[32*RBX_AGC_W_LOOP+RBX_AGC_LOOP_SHIFT_LSB+:4] = 1;
    cfg_committed[32*RBX_AGC_W_SETPOINT+:16] = 16'h5800;
    cfg_committed[32*RBX_AGC_W_DELAY+:12] = 135;
    cfg_shadow = cfg_committed;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;

    foreach (steps[k]) check_step(steps[k]);

    if (errors != 0) begin
      $display("TEST FAILED: agc_convert: %0d of %0d steps off the rule", errors, STEPS);
      $fatal(1, "conversion");
    end
    $display("TEST PASSED: agc_convert");
    $finish;
  end

endmodule
