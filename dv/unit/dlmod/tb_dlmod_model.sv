// rbx_dlmod against a real-number model: phase sum, DAC word, tm_clk and mid-bit sampling
module tb_dlmod_model;

  `include "rbx_defs.vh"
  `include "rbx_dlmod_regs.vh"

  localparam integer NCFG = RBX_DLMOD_NCFG;
  localparam integer NSTAT = RBX_DLMOD_NSTAT;
  localparam integer WATCHDOG = 40000;
  localparam integer HIST = 64;
  // clocks after a commit before the model is compared again
  localparam integer SETTLE = 24;
  // error budget from doc/numerics/dlmod.rst, in DAC LSB and per unit of amplitude
  localparam real ROUND_ERROR = 0.5;
  localparam real TABLE_ERROR = 0.62 / 32768.0;
  localparam real CUT_ERROR = 3.0e-6;
  localparam real TM_SCALE_ERROR = 5.2e-6;
  localparam real SUBCARRIER_ERROR = 2.2e-5;
  localparam real RNG_SCALE_ERROR = 1.0e-6;
  localparam real TWO_PI = 6.283185307179586;
  localparam real INDEX_LSB = 1.0 / 512.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: dlmod_model: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // register file stand-in
  reg [32*NCFG-1:0] cfg_shadow = RBX_DLMOD_CFG_RESET;
  reg [32*NCFG-1:0] cfg_committed = RBX_DLMOD_CFG_RESET;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;

  // stimulus
  reg [39:0] xnco_phase = '0;
  reg [39:0] xnco_freq = 40'h01_2345_6789;
  reg signed [11:0] rng_data = '0;
  reg rng_enable = 1'b0;
  reg tm_data = 1'b0;
  reg [1:0] tm_sync_q = 2'b00;
  wire tm_data_sync = tm_sync_q[1];
  wire [13:0] dac_data;
  wire tm_clk;

  rbx_dlmod dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .xnco_phase(xnco_phase),
      .rng_data(rng_data),
      .rng_enable(rng_enable),
      .tm_data_sync(tm_data_sync),
      .dac_data(dac_data),
      .tm_clk(tm_clk)
  );

  task automatic fail(input string what);
    begin
      $display("TEST FAILED: dlmod_model: %s at clock %0d", what, cycles);
      $fatal(1, "dlmod");
    end
  endtask

  // active configuration as the model sees it
  reg m_en = 1'b0, m_tm_en = 1'b0, m_sub = 1'b0, m_rng_en = 1'b0;
  integer m_rng_index = 0, m_tm_index = 0, m_amplitude = 8191;
  reg [31:0] m_bit_freq = '0, m_sc_freq = '0;
  integer last_commit = -1000;

  // model of the telemetry NCOs and bit timing
  reg [31:0] m_bit_acc = '0, m_sc_acc = '0;
  reg m_sample = 1'b0, m_bit = 1'b0;
  reg [32:0] m_sum;
  integer bits_seen = 0;
  reg prev_tm_clk = 1'b0;

  // history for the latency
  real h_carrier[0:HIST-1];
  real h_mod_rng[0:HIST-1];
  reg h_bit[0:HIST-1];
  reg [31:0] h_sc[0:HIST-1];
  integer h_tm_index[0:HIST-1];
  reg h_tm_on[0:HIST-1];
  reg h_sub[0:HIST-1];

  // mean error at an amplitude of 4096, where one DAC word in eight is a rounding tie
  localparam real MAX_BIAS = 0.02;
  real bias_sum = 0.0;
  integer bias_count = 0;

  // clock count from the first clock out of reset, which the carrier ramp is specified against
  integer reset_end = -1;
  integer checked = 0;
  real worst = 0.0;
  integer idx;
  real phi, expect_dac, err, tm_wave, bound;

  // The NCO phase of clock n reaches the DAC word of clock n + RBX_DLMOD_LAT with the ramp at
  // (n + 3) / 4 cycle, n counted from the first clock out of reset.
  function automatic real model_dac(input integer t);
    integer i_rng, i_tm, n;
    real s, ph;
    begin
      i_rng = (t - RBX_DLMOD_LAT) % HIST;
      i_tm = (t - RBX_DLMOD_TM_LAT) % HIST;
      n = t - RBX_DLMOD_LAT - reset_end;
      ph = TWO_PI * (h_carrier[i_rng] + 0.25 * ((n + 3) % 4)) + h_mod_rng[i_rng];
      if (h_tm_on[i_tm]) begin
        s = h_sub[i_tm] ? $sin(TWO_PI * h_sc[(t-RBX_DLMOD_TM_LAT-4)%HIST] / 4294967296.0) : 1.0;
        if (!h_bit[i_tm]) s = -s;
        ph = ph + h_tm_index[i_tm] * INDEX_LSB * s;
      end
      model_dac = m_amplitude * (32767.0 / 32768.0) * $cos(ph);
    end
  endfunction

  always @(posedge clk) begin
    // telemetry encoder: a new bit after each falling tm_clk, then the two-flop synchronizer
    prev_tm_clk <= tm_clk;
    if (prev_tm_clk && !tm_clk) tm_data <= $urandom % 2;
    tm_sync_q <= {tm_sync_q[0], tm_data};
  end

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      idx = cycles % HIST;
      if (reset_end < 0) reset_end = cycles;

      // checks of tm_clk and the applied bit, before stepping the model
      if (tm_clk !== m_bit_acc[31]) fail("tm_clk");
      if (stat_data[32*RBX_DLMOD_S_STATE+RBX_DLMOD_STATE_TM_BIT] !== m_bit) fail("applied bit");
      if (!m_en && dac_data !== 14'd0 && cycles - last_commit > 1)
        fail("DAC not quiet while disabled");

      // DAC word against the model
      if (m_en && cycles - last_commit > SETTLE) begin
        expect_dac = model_dac(cycles);
        err = $itor($signed(dac_data)) - expect_dac;
        if (m_amplitude == 4096) begin
          bias_sum   = bias_sum + err;
          bias_count = bias_count + 1;
        end
        if (err < 0) err = -err;
        if (err > worst) worst = err;
        bound = ROUND_ERROR + m_amplitude * (TABLE_ERROR + CUT_ERROR + RNG_SCALE_ERROR * m_rng_index * INDEX_LSB +
            (m_tm_en ? m_tm_index * INDEX_LSB * (TM_SCALE_ERROR + (m_sub ? SUBCARRIER_ERROR : 0.0)) : 0.0));
        if (err > bound) begin
          $display("dac %0d, model %f", $signed(dac_data), expect_dac);
          fail("DAC word");
        end
        checked = checked + 1;
      end
    end
  end

  // model step and history at each clock edge, on the values the design sampled
  always @(posedge clk) begin
    if (rst_n) begin
      h_carrier[cycles%HIST] <= xnco_phase / 1099511627776.0;
      h_mod_rng[cycles%HIST] <= (m_en && m_rng_en && rng_enable) ? m_rng_index * INDEX_LSB * rng_data / 2047.0 : 0.0;
      h_bit[cycles%HIST] <= m_bit;
      h_sc[cycles%HIST] <= m_sc_acc;
      h_tm_index[cycles%HIST] <= m_tm_index;
      h_tm_on[cycles%HIST] <= m_en && m_tm_en;
      h_sub[cycles%HIST] <= m_sub;

      if (m_en && m_tm_en) begin
        m_sum = {1'b0, m_bit_acc} + {1'b0, m_bit_freq};
        m_bit_acc <= m_sum[31:0];
        m_sc_acc  <= m_sc_acc + m_sc_freq;
        if (!m_bit_acc[31] && m_sum[31]) m_sample <= tm_data_sync;
        if (m_sum[32]) begin
          m_bit <= m_sample;
          bits_seen = bits_seen + 1;
        end
      end else begin
        m_bit_acc <= '0;
        m_sc_acc <= '0;
        m_sample <= 1'b0;
        m_bit <= 1'b0;
      end
    end
  end

  // register stand-in and model configuration follow the same edge
  reg [32*NCFG-1:0] taken;
  always @(posedge clk) begin
    if (cfg_ack) begin
      taken = cfg_shadow;
      cfg_committed <= cfg_shadow;
      cfg_pending <= 1'b0;
      m_en <= taken[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_EN];
      m_tm_en <= taken[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_TM_EN];
      m_sub <= taken[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_TM_SUBCARRIER];
      m_rng_en <= taken[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_RNG_EN];
      m_rng_index <= taken[32*RBX_DLMOD_W_RNG_INDEX+:10];
      m_tm_index <= taken[32*RBX_DLMOD_W_TM_INDEX+:10];
      m_bit_freq <= taken[32*RBX_DLMOD_W_TM_BIT_FREQ+:32];
      m_sc_freq <= taken[32*RBX_DLMOD_W_TM_SC_FREQ+:32];
      m_amplitude <= (taken[32*RBX_DLMOD_W_AMPLITUDE+:13] == 0) ? 8191 : taken[32*RBX_DLMOD_W_AMPLITUDE+:13];
      last_commit <= cycles + 1;
    end
  end

  // carrier and ranging stimulus
  always @(posedge clk) begin
    xnco_phase <= xnco_phase + xnco_freq;
    rng_data   <= 12'($signed($urandom % 4095) - 2047);
    if ($urandom % 500 == 0) rng_enable <= ~rng_enable;
    if ($urandom % 3000 == 0) xnco_freq <= {$urandom, $urandom};
  end

  task automatic commit(input bit en, input bit tm_en, input bit sub, input bit rng_en,
                        input integer rng_index, input integer tm_index, input [31:0] bit_freq,
                        input [31:0] sc_freq, input integer amplitude);
    reg [32*NCFG-1:0] words;
    begin
      words = '0;
      words[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_EN] = en;
      words[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_TM_EN] = tm_en;
      words[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_TM_SUBCARRIER] = sub;
      words[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_RNG_EN] = rng_en;
      words[32*RBX_DLMOD_W_RNG_INDEX+:32] = rng_index;
      words[32*RBX_DLMOD_W_TM_INDEX+:32] = tm_index;
      words[32*RBX_DLMOD_W_TM_BIT_FREQ+:32] = bit_freq;
      words[32*RBX_DLMOD_W_TM_SC_FREQ+:32] = sc_freq;
      words[32*RBX_DLMOD_W_AMPLITUDE+:32] = amplitude;
      @(negedge clk);
      cfg_shadow  = words;
      cfg_pending = 1'b1;
      #1;
      if (!cfg_ack) fail("commit not taken at once");
      @(posedge clk);
    end
  endtask

  task automatic run(input integer clocks);
    repeat (clocks) @(posedge clk);
  endtask

  integer bits_before;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    run(40);
    if (dac_data !== 14'd0 || tm_clk !== 1'b0) fail("not quiet after reset");

    // carrier alone at full scale
    commit(1, 0, 0, 0, 0, 0, 0, 0, 0);
    run(3000);
    if (checked < 2900) fail("too few checks");

    // ranging at 0.7 rad, rng_enable toggling
    commit(1, 0, 0, 1, 358, 0, 0, 0, 0);
    run(3000);

    // direct NRZ telemetry at 1.3 rad, 50-clock bits
    bits_before = bits_seen;
    commit(1, 1, 0, 0, 0, 666, 32'd85899346, 0, 0);
    run(3000);
    if (bits_seen - bits_before < 55) fail("too few telemetry bits");

    // subcarrier telemetry at 1.0 rad with ranging at 1.5 rad, reduced amplitude
    commit(1, 1, 1, 1, 768, 512, 32'd21474836, 32'd214748365, 4096);
    run(6000);
    if (bias_sum / bias_count > MAX_BIAS || bias_sum / bias_count < -MAX_BIAS) begin
      $display("mean error %f LSB over %0d words", bias_sum / bias_count, bias_count);
      fail("DAC rounding bias");
    end

    // full-range indices
    commit(1, 1, 1, 1, 1023, 1023, 32'd30000000, 32'd300000000, 8191);
    run(3000);

    // off again: quiet on the next clock
    commit(0, 1, 1, 1, 1023, 1023, 32'd30000000, 32'd300000000, 8191);
    run(2);
    if (dac_data !== 14'd0 || tm_clk !== 1'b0) fail("not quiet when disabled");
    run(100);

    $display(
        "dlmod: %0d DAC words checked, max error %f LSB, mean error %f LSB at amplitude 4096, %0d telemetry bits",
        checked, worst, bias_sum / bias_count, bits_seen);
    $display("TEST PASSED: dlmod_model");
    $finish;
  end

endmodule
