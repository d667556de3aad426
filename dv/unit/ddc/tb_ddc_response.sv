// Frequency response, alias rejection, group delay and DC removal of rbx_ddc
// About 420,000 clocks.
module tb_ddc_response;

  `include "rbx_defs.vh"
  `include "rbx_ddc_regs.vh"

  localparam real PI = 3.141592653589793;
  localparam real FS = 64.0e6;
  localparam real IF_FREQ = 16.0e6;
  localparam integer MAIN_SAMPLES = 1024;
  localparam integer ACQ_SAMPLES = 128;
  localparam integer MAIN_SETTLE = 64;
  localparam integer ACQ_SETTLE = 40;
  localparam integer WATCHDOG = 700000;

  // stated figures (doc/numerics/ddc.rst)
  localparam real MAIN_GAIN = 2.0;
  localparam real MAIN_RIPPLE_DB = 0.5;
  localparam real MAIN_REJECTION_DB = 67.0;
  localparam real ACQ_RIPPLE_DB = 2.4;
  localparam real ACQ_REJECTION_DB = 49.5;
  localparam real MODEL_TOL_DB = 0.03;
  // 114.5 clocks from the clock in which adc_data holds a sample; the testbench drives adc_data one
  // clock after the count it computes the sample for, so it sees one more
  localparam real GROUP_DELAY = 115.5;
  localparam real GROUP_DELAY_TOL = 0.25;
  localparam real DC_OFFSET = 100.0;
  localparam real DC_TOL = 8.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [32*RBX_DDC_NCFG-1:0] cfg_shadow = '0;
  reg [32*RBX_DDC_NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*RBX_DDC_NSTAT-1:0] stat_data;
  reg [13:0] adc_data = '0;
  reg agc_valid = 1'b0;
  reg [15:0] agc_i = '0;
  reg [15:0] agc_q = '0;
  wire ddc_valid;
  wire signed [15:0] ddc_i;
  wire signed [15:0] ddc_q;
  wire ddc_fullscale;
  wire acq_valid;
  wire signed [15:0] acq_i;
  wire signed [15:0] acq_q;
  wire evt_sat;

  wire [2:0] strobe_phase;

  rbx_strobe u_strobe (
      .clk         (clk),
      .rst_n       (rst_n),
      .strobe_phase(strobe_phase)
  );

  rbx_ddc #(
      .NCFG (RBX_DDC_NCFG),
      .NSTAT(RBX_DDC_NSTAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .strobe_phase(strobe_phase),
      .adc_data(adc_data),
      .agc_valid(agc_valid),
      .agc_i(agc_i),
      .agc_q(agc_q),
      .ddc_valid(ddc_valid),
      .ddc_i(ddc_i),
      .ddc_q(ddc_q),
      .ddc_fullscale(ddc_fullscale),
      .acq_valid(acq_valid),
      .acq_i(acq_i),
      .acq_q(acq_q),
      .evt_sat(evt_sat)
  );

  always #8 clk = ~clk;

  // clock count and watchdog
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: ddc_response: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: ddc_response: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // IF generator: one real tone plus a DC offset
  real adc_freq = IF_FREQ;
  real adc_amp = 0.0;
  real adc_phase0 = 0.3;
  real adc_dc = 0.0;
  int  force_code = 0;
  int  force_count = 0;

  always @(posedge clk) begin
    real value;
    int  code;
    real turns;
    // phase tied to the clock count, so tone phases can be compared across frequencies
    turns = adc_freq * real'(cycle) / FS;
    turns = turns - $floor(turns);
    value = adc_amp * $cos(2.0 * PI * turns + adc_phase0) + adc_dc;
    code  = int'($floor(value + 0.5));
    if (force_count > 0) code = force_code;
    if (code > 8191) code = 8191;
    if (code < -8192) code = -8192;
    adc_data <= code[13:0];
  end

  // branch generator: complex tone at 8 Msps on its own strobe
  real agc_freq = 0.0;
  real agc_amp = 0.0;
  real agc_phase = 0.0;
  int  agc_div = 0;

  int  square_amp = 0;
  int  square_count = 0;
  bit  sat_seen = 0;
  always @(posedge clk) if (rst_n && evt_sat) sat_seen <= 1'b1;

  always @(posedge clk) begin
    agc_div   <= (agc_div + 1) % RBX_STROBE_DIV;
    agc_valid <= (agc_div == 3);
    if (agc_div == 3 && square_amp != 0) begin
      square_count <= (square_count + 1) % 400;
      agc_i <= 16'((square_count < 200) ? square_amp : -square_amp);
      agc_q <= 16'((square_count < 200) ? -square_amp : square_amp);
    end else if (agc_div == 3) begin
      agc_i <= 16'(int'($floor(agc_amp * $cos(agc_phase) + 0.5)));
      agc_q <= 16'(int'($floor(agc_amp * $sin(agc_phase) + 0.5)));
      agc_phase = agc_phase + 2.0 * PI * agc_freq / 8.0e6;
      if (agc_phase > 2.0 * PI) agc_phase = agc_phase - 2.0 * PI;
    end
  end

  // strobe period checks
  longint last_ddc = -1;
  longint last_acq = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      last_ddc <= -1;
      last_acq <= -1;
    end
    if (rst_n && ddc_valid) begin
      if (last_ddc >= 0 && cycle - last_ddc != 8) fail("ddc_valid period is not 8 clocks");
      last_ddc <= cycle;
    end
    if (rst_n && acq_valid) begin
      if (last_acq >= 0 && cycle - last_acq != 128) fail("acq_valid period is not 128 clocks");
      last_acq <= cycle;
    end
  end

  // clocks from reset release to the first strobe
  longint release_cycle = 0;
  int first_offset = -1;
  always @(posedge clk) begin
    if (!rst_n) first_offset <= -1;
    else if (ddc_valid && first_offset < 0) first_offset <= int'(cycle - release_cycle);
  end

  // tone measurement by correlation at the output rate
  task automatic measure_main(input real out_freq, input int samples, output real amp,
                              output real angle);
    real acc_re, acc_im, ref_phase;
    int n;
    acc_re = 0.0;
    acc_im = 0.0;
    n = 0;
    while (n < samples) begin
      @(posedge clk);
      if (ddc_valid) begin
        ref_phase = 2.0 * PI * out_freq * real'(cycle) / FS;
        acc_re += real'(ddc_i) * $cos(ref_phase) + real'(ddc_q) * $sin(ref_phase);
        acc_im += real'(ddc_q) * $cos(ref_phase) - real'(ddc_i) * $sin(ref_phase);
        n++;
      end
    end
    amp   = $sqrt(acc_re * acc_re + acc_im * acc_im) / real'(samples);
    angle = $atan2(acc_im, acc_re);
  endtask

  task automatic measure_acq(input real out_freq, input int samples, output real amp);
    real acc_re, acc_im, ref_phase;
    int n;
    acc_re = 0.0;
    acc_im = 0.0;
    n = 0;
    while (n < samples) begin
      @(posedge clk);
      if (acq_valid) begin
        ref_phase = 2.0 * PI * out_freq * real'(cycle) / FS;
        acc_re += real'(acq_i) * $cos(ref_phase) + real'(acq_q) * $sin(ref_phase);
        acc_im += real'(acq_q) * $cos(ref_phase) - real'(acq_i) * $sin(ref_phase);
        n++;
      end
    end
    amp = $sqrt(acc_re * acc_re + acc_im * acc_im) / real'(samples);
  endtask

  task automatic wait_samples(input int count, input bit acq);
    int n;
    n = 0;
    while (n < count) begin
      @(posedge clk);
      if (acq ? acq_valid : ddc_valid) n++;
    end
  endtask

  function automatic real fabs(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real db(input real x);
    return 20.0 * $log10(x);
  endfunction

  // CIC droop models, independent of the RTL structure
  function automatic real cic5_model_db(input real f);
    return db($pow($cos(PI * f / FS), 5.0));
  endfunction

  function automatic real cic4_model_db(input real f);
    real x;
    x = PI * f / 8.0e6;
    if (fabs(x) < 1e-12) return 0.0;
    return db($pow(fabs($sin(8.0 * x) / (8.0 * $sin(x))), 4.0));
  endfunction

  function automatic real alias_of(input real f, input real rate);
    real k;
    k = $floor(f / rate + 0.5);
    return f - k * rate;
  endfunction

  // main chain sweep
  real main_db_min = 1.0e9, main_db_max = -1.0e9, main_worst_alias = -1.0e9;
  real acq_db_min = 1.0e9, acq_db_max = -1.0e9, acq_worst_alias = -1.0e9;
  real group_delay = 0.0;
  real angle1, angle2;
  bit main_done = 0;
  bit acq_done = 0;

  task automatic main_sweep();
    real amp, angle, g, f;
    real passband[13];
    real stopband[14];
    for (int k = 0; k < 13; k++) passband[k] = -3.0e6 + 0.5e6 * real'(k);
    for (int k = 0; k < 6; k++) begin
      stopband[2*k]   = 5.0e6 + 2.0e6 * real'(k);
      stopband[2*k+1] = -stopband[2*k];
    end
    // worst case of the modelled response, at the HB2 stopband edge
    stopband[12] = 5.71875e6;
    stopband[13] = -5.71875e6;

    adc_amp = 8000.0;
    foreach (passband[k]) begin
      f = passband[k];
      adc_freq = IF_FREQ + f;
      wait_samples(MAIN_SETTLE, 0);
      measure_main(f, MAIN_SAMPLES, amp, angle);
      g = db(amp / (MAIN_GAIN * adc_amp));
      $display("main passband %8.3f MHz: %8.4f dB (model %8.4f dB)", f / 1.0e6, g, cic5_model_db(f
               ));
      if (fabs(g - cic5_model_db(f)) > MODEL_TOL_DB) fail("main passband gain off the model");
      if (g < main_db_min) main_db_min = g;
      if (g > main_db_max) main_db_max = g;
    end

    foreach (stopband[k]) begin
      f = stopband[k];
      adc_freq = IF_FREQ + f;
      wait_samples(MAIN_SETTLE, 0);
      measure_main(alias_of(f, 8.0e6), MAIN_SAMPLES, amp, angle);
      g = db((amp + 1.0e-9) / (MAIN_GAIN * adc_amp));
      $display("main alias    %8.3f MHz -> %8.3f MHz: %8.2f dB", f / 1.0e6, alias_of(f, 8.0e6
               ) / 1.0e6, g);
      if (g > main_worst_alias) main_worst_alias = g;
    end

    // group delay from the phase slope between two close tones
    adc_freq = IF_FREQ + 0.5e6;
    wait_samples(MAIN_SETTLE, 0);
    measure_main(0.5e6, MAIN_SAMPLES, amp, angle1);
    adc_freq = IF_FREQ + 0.5625e6;
    wait_samples(MAIN_SETTLE, 0);
    measure_main(0.5625e6, MAIN_SAMPLES, amp, angle2);
    main_done = 1;
  endtask

  task automatic acq_sweep();
    real amp, g, f, bin;
    real passband[9];
    real stopband[8];
    bin = 8.0e6 / 16.0 / real'(ACQ_SAMPLES);
    passband = '{-51.0, -38.0, -26.0, -13.0, 0.0, 13.0, 26.0, 38.0, 51.0};
    stopband = '{77.0, -77.0, 128.0, 205.0, -205.0, 307.0, -307.0, 512.0};
    agc_amp = 16000.0;
    foreach (passband[k]) begin
      f = passband[k] * bin;
      agc_freq = f;
      wait_samples(ACQ_SETTLE, 1);
      measure_acq(f, ACQ_SAMPLES, amp);
      g = db(amp / agc_amp);
      $display("acq passband  %8.2f kHz: %8.4f dB (model %8.4f dB)", f / 1.0e3, g, cic4_model_db(f
               ));
      if (fabs(g - cic4_model_db(f)) > MODEL_TOL_DB) fail("acq passband gain off the model");
      if (g < acq_db_min) acq_db_min = g;
      if (g > acq_db_max) acq_db_max = g;
    end
    foreach (stopband[k]) begin
      f = stopband[k] * bin;
      agc_freq = f;
      wait_samples(ACQ_SETTLE, 1);
      measure_acq(alias_of(f, 0.5e6), ACQ_SAMPLES, amp);
      g = db((amp + 1.0e-9) / agc_amp);
      $display("acq alias     %8.2f kHz -> %8.2f kHz: %8.2f dB", f / 1.0e3, alias_of(f, 0.5e6
               ) / 1.0e3, g);
      if (g > acq_worst_alias) acq_worst_alias = g;
    end
    acq_done = 1;
  endtask

  int fs_before;

  initial begin
    real dc_est;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;

    // enable through a reload of the committed copy, DC removal at 2^10 samples
    cfg_committed[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_EN] = 1'b1;
    cfg_committed[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_DC_EN] = 1'b1;
    cfg_committed[32*RBX_DDC_W_DC+:RBX_DDC_DC_SHIFT_W] = 4'd10;
    cfg_shadow = cfg_committed;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;

    // DC removal on a tone with an offset
    adc_dc   = DC_OFFSET;
    adc_amp  = 4000.0;
    adc_freq = IF_FREQ + 1.0e6;
    repeat (20000) @(posedge clk);
    dc_est = real'($signed(stat_data[32*RBX_DDC_S_DC+:32])) / 65536.0;
    $display("DC estimate %0.3f LSB for an offset of %0.1f LSB", dc_est, DC_OFFSET);
    if (fabs(dc_est - DC_OFFSET) > DC_TOL) fail("DC estimate off");

    // full-scale flag: three samples at each end of the range
    fs_before = stat_data[32*RBX_DDC_S_FULLSCALE+:32];
    adc_amp = 0.0;
    force_code = 8191;
    force_count = 3;
    repeat (3) @(posedge clk);
    force_code = -8192;
    repeat (3) @(posedge clk);
    force_count = 0;
    repeat (4) @(posedge clk);
    if (stat_data[32*RBX_DDC_S_FULLSCALE+:32] - fs_before != 6) fail("full-scale count is not 6");

    fork
      main_sweep();
      acq_sweep();
    join

    group_delay = angle1 - angle2;
    if (group_delay < -PI) group_delay += 2.0 * PI;
    if (group_delay > PI) group_delay -= 2.0 * PI;
    group_delay = group_delay / (2.0 * PI * 0.0625e6 / FS);
    $display("main passband %0.3f to %0.3f dB (ripple %0.3f dB), worst alias %0.2f dB",
             main_db_min, main_db_max, main_db_max - main_db_min, main_worst_alias);
    $display("acq passband %0.3f to %0.3f dB (ripple %0.3f dB), worst alias %0.2f dB", acq_db_min,
             acq_db_max, acq_db_max - acq_db_min, acq_worst_alias);
    $display("main group delay %0.3f clocks from adc_data to ddc_valid", group_delay);
    if (main_db_max - main_db_min > MAIN_RIPPLE_DB) fail("main passband ripple");
    if (-main_worst_alias < MAIN_REJECTION_DB) fail("main alias rejection");
    if (acq_db_max - acq_db_min > ACQ_RIPPLE_DB) fail("acq passband ripple");
    if (-acq_worst_alias < ACQ_REJECTION_DB) fail("acq alias rejection");
    if (fabs(group_delay - GROUP_DELAY) > GROUP_DELAY_TOL) fail("main group delay");
    if (sat_seen) fail("unexpected saturation");

    // branch overshoot: a full-scale square wave on the AGC output must saturate HB3
    begin
      int sat_before;
      sat_before = stat_data[32*RBX_DDC_S_SAT_ACQ+:32];
      agc_amp = 0.0;
      square_amp = 32767;
      repeat (8 * 4000) @(posedge clk);
      square_amp = 0;
      if (!sat_seen) fail("no saturation event on a full-scale square wave");
      if (stat_data[32*RBX_DDC_S_SAT_ACQ+:32] == sat_before) fail("SAT_ACQ did not count");
      if (stat_data[32*RBX_DDC_S_SAT_MAIN+:32] != 0) fail("SAT_MAIN counted");
      $display("branch saturation: %0d clocks counted",
               stat_data[32*RBX_DDC_S_SAT_ACQ+:32] - sat_before);
    end

    // disable: outputs quiet, strobes keep running
    cfg_shadow[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_EN] = 1'b0;
    cfg_pending <= 1'b1;
    #1;
    if (!cfg_ack) fail("commit not taken on the next clock");
    @(posedge clk);
    cfg_pending <= 1'b0;
    cfg_committed = cfg_shadow;
    repeat (2) @(posedge clk);
    repeat (64) begin
      @(posedge clk);
      if (ddc_i != 0 || ddc_q != 0 || acq_i != 0 || acq_q != 0)
        fail("output not zero when disabled");
    end
    wait_samples(4, 0);

    // core reset in mid-traffic: no strobe or commit in reset, same strobe phase after it
    begin
      int offset0;
      real amp, angle;
      offset0 = first_offset;
      cfg_shadow[32*RBX_DDC_W_CTRL+RBX_DDC_CTRL_EN] = 1'b1;
      cfg_committed = cfg_shadow;
      adc_amp = 8000.0;
      adc_freq = IF_FREQ + 1.0e6;
      repeat (13) @(posedge clk);
      rst_n <= 1'b0;
      cfg_pending <= 1'b1;
      repeat (6) begin
        @(posedge clk);
        #1;
        if (cfg_ack || ddc_valid || acq_valid || evt_sat) fail("activity while in reset");
      end
      cfg_pending <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      release_cycle = cycle;
      @(posedge clk);
      cfg_reload <= 1'b1;
      @(posedge clk);
      cfg_reload <= 1'b0;
      wait_samples(MAIN_SETTLE, 0);
      if (first_offset != offset0) fail("strobe phase after reset differs");
      measure_main(1.0e6, 256, amp, angle);
      if (fabs(db(amp / (MAIN_GAIN * adc_amp)) - cic5_model_db(1.0e6)) > MODEL_TOL_DB)
        fail("output wrong after reset and reload");
      $display("reset in mid-traffic: first strobe %0d clocks after release both times", offset0);
    end
    $display("test length %0d clocks", cycle);
    $display("TEST PASSED: ddc_response");
    $finish;
  end

endmodule
