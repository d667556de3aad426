// rbx_rgen, transparent build: CORDIC angle, filter response and delay against the table
// generator's model, bit-exact datapath, gain, saturation, gating and commits (73 k clocks)
module tb_rgen_transp;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rgen_regs.vh"
  `include "rgen_transp_model.svh"
  // verilator lint_on UNUSEDPARAM

  localparam int NCFG = RBX_RGEN_NCFG;
  localparam int NSTAT = RBX_RGEN_NSTAT;
  localparam int LAT = RBX_RGEN_T_LAT;
  localparam int DELAY = RBX_RGEN_T_DELAY;
  localparam int FRONT_LAT = RBX_RGEN_T_FRONT_LAT;
  localparam real TWO_PI = 6.283185307179586;
  localparam real LSB_PER_RAD = 65536.0 / TWO_PI;
  localparam int AMPLITUDE = 20000;
  localparam int WATCHDOG = 400000;

  reg clk = 1'b0;
  always #5 clk = ~clk;
  reg rst_n = 1'b0;

  longint tick = 0;
  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > WATCHDOG) begin
      $display("TEST FAILED: rgen_transp: watchdog");
      $fatal(1, "watchdog");
    end
  end

  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;
  reg cpll_lock = 1'b0;
  reg wo_valid = 1'b0;
  reg signed [15:0] wo_i = '0;
  reg signed [15:0] wo_q = '0;
  wire [11:0] rng_data;
  wire rng_enable;
  wire [47:0] rgen_chip_count;

  rbx_rgen #(
      .BUILD(1),
      .NCFG (NCFG),
      .NSTAT(NSTAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .rdll_code_phase(40'd0),
      .rdll_code_freq(40'd0),
      .rdll_chip(1'b0),
      .rdll_chip_next(1'b0),
      .rdll_chip_end(1'b0),
      .rdll_code_lock(1'b0),
      .cpll_lock(cpll_lock),
      .wo_valid(wo_valid),
      .wo_i(wo_i),
      .wo_q(wo_q),
      .rng_data(rng_data),
      .rng_enable(rng_enable),
      .rgen_chip_count(rgen_chip_count)
  );

  // The 8 Msps phase is the model's input. The CORDIC behind it is checked against atan2 of the
  // interpolated vectors that it takes.
  wire cordic_in_valid = dut.g_transp.u_transp.up2_valid;
  wire signed [18:0] cordic_in_i = dut.g_transp.u_transp.up2_i;
  wire signed [18:0] cordic_in_q = dut.g_transp.u_transp.up2_q;
  wire cordic_valid = dut.g_transp.u_transp.tr_angle_valid;
  wire [15:0] cordic_phase = dut.g_transp.u_transp.tr_angle;
  wire phase_valid = dut.g_transp.u_transp.phase_valid;
  wire [15:0] phase_8m = dut.g_transp.u_transp.phase;

  int failures = 0;
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failures++;
      if (failures < 12) $display("%0d: %s", tick, what);
    end
  endtask

  // stimulus: a phase function sampled at 8 Msps, every eighth clock
  real tone_hz = 0.0;
  real tone_rad = 0.0;
  real carrier_rad = 0.3;
  bit  noise = 1'b0;
  real theta_now;
  int  strobe_count = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      strobe_count <= (strobe_count == 7) ? 0 : strobe_count + 1;
      wo_valid <= (strobe_count == 7);
      if (strobe_count == 7) begin
        if (noise) begin
          wo_i <= 16'($urandom);
          wo_q <= 16'($urandom);
        end else begin
          theta_now = carrier_rad + tone_rad * $sin(TWO_PI * tone_hz * $itor(tick + 1) / 64.0e6);
          wo_i <= 16'($rtoi($floor(AMPLITUDE * $cos(theta_now) + 0.5)));
          wo_q <= 16'($rtoi($floor(AMPLITUDE * $sin(theta_now) + 0.5)));
        end
      end
    end
  end

  // CORDIC against atan2, within 1 LSB of the rounded angle
  int cordic_vec_i[$];
  int cordic_vec_q[$];
  int cordic_checked = 0;
  int cordic_worst = 0;
  always @(posedge clk) begin
    int ci;
    int cq;
    int want;
    int diff;
    if (!dut.g_transp.u_transp.enable) begin
      cordic_vec_i.delete();
      cordic_vec_q.delete();
    end else if (rst_n && cordic_in_valid) begin
      cordic_vec_i.push_back(cordic_in_i);
      cordic_vec_q.push_back(cordic_in_q);
    end
    if (rst_n && cordic_valid && dut.g_transp.u_transp.enable) begin
      ci = cordic_vec_i.pop_front();
      cq = cordic_vec_q.pop_front();
      if ($itor(ci) * ci + $itor(cq) * cq >= 65536.0) begin
        want = $rtoi($floor($atan2(cq, ci) * LSB_PER_RAD + 0.5));
        diff = 16'(cordic_phase - 16'(want));
        if (diff > 32767) diff = 65536 - diff;
        if (diff > cordic_worst) cordic_worst = diff;
        check(diff <= 1, $sformatf(
              "CORDIC angle %0d for (%0d, %0d), expected %0d", cordic_phase, ci, cq, want));
        cordic_checked++;
      end
    end
  end

  // model of the committed and active copies, and of the unit's commit boundary
  logic [32*NCFG-1:0] m_active = '0;
  bit m_run = 1'b0;
  int acks = 0;
  int acks_on_sample = 0;
  always @(posedge clk) begin
    bit m_ack;
    if (rst_n) begin
      m_ack = m_run && cfg_pending && !cfg_reload &&
          (wo_valid || !m_active[RBX_RGEN_CTRL_EN] || !cfg_shadow[RBX_RGEN_CTRL_EN]);
      check(cfg_ack === m_ack, $sformatf("cfg_ack %b, expected %b", cfg_ack, m_ack));
      if (m_ack) begin
        acks++;
        if (wo_valid && m_active[RBX_RGEN_CTRL_EN] && cfg_shadow[RBX_RGEN_CTRL_EN])
          acks_on_sample++;
        cfg_committed <= cfg_shadow;
        cfg_pending   <= 1'b0;
      end
      if (cfg_reload) m_active <= cfg_committed;
      else if (m_ack) m_active <= cfg_shadow;
      m_run <= 1'b1;
    end
  end

  wire m_en = m_active[RBX_RGEN_CTRL_EN];
  wire [15:0] m_gain = m_active[32*RBX_RGEN_W_GAIN+:16];

  // datapath model: FIR over the gated angles, gain, saturation and the interpolator
  localparam int CIC_TAPS = 43;
  longint cic_h[CIC_TAPS];
  initial begin
    longint box[CIC_TAPS];
    for (int j = 0; j < CIC_TAPS; j++) cic_h[j] = (j < 8) ? 1 : 0;
    for (int order = 1; order < 6; order++) begin
      for (int j = 0; j < CIC_TAPS; j++) begin
        box[j] = 0;
        for (int b = 0; b < 8; b++) if (j - b >= 0) box[j] += cic_h[j-b];
      end
      cic_h = box;
    end
  end

  function automatic longint round_even(input longint value, input int drop);
    longint q;
    longint r;
    q = value >>> drop;
    r = value - (q <<< drop);
    if (r > (64'sd1 <<< (drop - 1)) || (r == (64'sd1 <<< (drop - 1)) && q[0])) q++;
    return q;
  endfunction

  int x_hist[$];  // newest first, TRANSP_TAPS long
  bit gate_of_sample[$];
  longint gate_clock[$];
  longint fir_value[$];  // FIR output of each sample, then its interpolator input
  bit scaled_done[$];
  longint scaled_clock[$];  // clock of its first output, sample clock + LAT
  bit scaled_gate[$];
  int sat_count = 0;
  int model_checked = 0;
  int nonzero_checked = 0;
  bit m_en_prev = 1'b0;
  int locked_run = 0;  // locked samples in a row before this one, as the gate counts them

  // One process, in pipeline order: the output of the clock that just ended, then the model
  // state steps to the next clock.
  always @(posedge clk) begin
    longint acc;
    longint value;
    longint sum;
    longint age;
    bit gate;
    int want;

    // output of this clock
    if (rst_n && m_run) begin
      sum  = 0;
      gate = 1'b0;
      for (int n = 0; n < fir_value.size(); n++) begin
        age = tick - scaled_clock[n];
        if (age >= 0 && age < CIC_TAPS) begin
          if (!scaled_done[n]) begin
            failures++;
            $display("%0d: model sample not scaled in time", tick);
          end
          sum += fir_value[n] * cic_h[age];
        end
        if (age >= 0) gate = scaled_gate[n];
      end
      gate = gate & m_en_prev;
      want = gate ? int'(round_even(sum, 19)) : 0;
      check(rng_enable === gate, $sformatf("rng_enable %b, expected %b", rng_enable, gate));
      check($signed(rng_data) === 12'(want), $sformatf(
            "rng_data %0d, expected %0d", $signed(rng_data), want));
      model_checked++;
      if (want != 0) nonzero_checked++;
    end
    m_en_prev = rst_n && m_en;

    // state for the next clock
    if (!rst_n || !m_en) begin
      locked_run = 0;
      x_hist.delete();
      gate_of_sample.delete();
      gate_clock.delete();
      fir_value.delete();
      scaled_done.delete();
      scaled_clock.delete();
      scaled_gate.delete();
      for (int k = 0; k < TRANSP_TAPS; k++) x_hist.push_back(0);
    end else begin
      while (fir_value.size() > 8 && tick - scaled_clock[0] >= CIC_TAPS) begin
        void'(fir_value.pop_front());
        void'(scaled_done.pop_front());
        void'(scaled_clock.pop_front());
        void'(scaled_gate.pop_front());
      end

      // the gain meets the FIR result 12 clocks after the angle
      for (int n = 0; n < fir_value.size(); n++) begin
        if (scaled_clock[n] - LAT + FRONT_LAT + 12 == tick) begin
          value = round_even(fir_value[n] * longint'(m_gain), RBX_RGEN_T_GAIN_SHIFT);
          if (value > 32752 || value < -32752) sat_count++;
          if (value > 32752) value = 32752;
          if (value < -32752) value = -32752;
          fir_value[n]   = value;
          scaled_done[n] = 1'b1;
        end
      end

      if (wo_valid) begin
        gate_of_sample.push_back(cpll_lock && locked_run >= RBX_RGEN_T_GATE_HOLD);
        gate_clock.push_back(tick);
        locked_run = cpll_lock ? locked_run + 1 : 0;
      end

      // a sample taken while the unit was disabled enters as zero
      if (phase_valid) begin
        gate = 1'b0;
        if (gate_clock.size() > 0 && gate_clock[0] == tick - FRONT_LAT) begin
          gate = gate_of_sample.pop_front();
          void'(gate_clock.pop_front());
        end
        x_hist.push_front(gate ? $signed(phase_8m) : 0);
        void'(x_hist.pop_back());
        acc = 0;
        for (int k = 0; k < TRANSP_TAPS; k++) acc += longint'(TRANSP_COEF[k]) * x_hist[k];
        fir_value.push_back(round_even(acc, RBX_RGEN_T_COEF_FRAC - RBX_RGEN_T_FIR_FRAC));
        scaled_done.push_back(1'b0);
        scaled_gate.push_back(gate);
        scaled_clock.push_back(tick - FRONT_LAT + LAT);
      end
    end
  end

  // tone response: amplitude and phase of the output at the tone over whole periods
  task automatic measure_tone(input int index, input int clocks);
    real re_sum;
    real im_sum;
    real gain;
    real phase;
    real delay;
    real want_gain;
    longint start;
    re_sum = 0.0;
    im_sum = 0.0;
    start  = tick;
    repeat (clocks) begin
      @(posedge clk);
      re_sum += $itor($signed(rng_data)) * $cos(TWO_PI * tone_hz * $itor(tick) / 64.0e6);
      im_sum += $itor($signed(rng_data)) * $sin(TWO_PI * tone_hz * $itor(tick) / 64.0e6);
    end
    gain = 2.0 * $sqrt(re_sum * re_sum + im_sum * im_sum) / clocks /
        (tone_rad * LSB_PER_RAD * $itor(m_gain) / 16384.0);
    want_gain = TRANSP_TONE_GAIN[index] * TRANSP_DC_GAIN;
    if (want_gain > 0.5) begin
      // the output lags the input sine, so its phase is -2 pi f D
      phase = $atan2(re_sum, im_sum);
      delay = -phase / (TWO_PI * tone_hz / 64.0e6);
      while (delay < DELAY - 64.0e6 / tone_hz / 2) delay += 64.0e6 / tone_hz;
      while (delay > DELAY + 64.0e6 / tone_hz / 2) delay -= 64.0e6 / tone_hz;
      $display("tone %8.1f Hz: gain %.5f (model %.5f), delay %.3f clocks", tone_hz, gain,
               want_gain, delay);
      check(gain > want_gain * 0.998 && gain < want_gain * 1.002, "passband gain off the model");
      check(delay > DELAY - 0.1 && delay < DELAY + 0.1, "delay off the stated value");
    end else begin
      $display("tone %8.1f Hz: gain %.2e (model %.2e), %.1f dB down", tone_hz, gain, want_gain,
               -20.0 * $log10(gain + 1e-12));
      check(gain < 0.004, "stopband attenuation below 48 dB");
    end
  endtask

  task automatic commit(input logic [32*NCFG-1:0] words);
    @(posedge clk);
    cfg_shadow <= words;
    @(posedge clk);
    cfg_pending <= 1'b1;
    @(posedge clk);
    while (cfg_pending) @(posedge clk);
  endtask

  function automatic logic [32*NCFG-1:0] ctrl(input bit en, input int gain);
    return {16'd0, 16'(gain), 31'd0, en};
  endfunction

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    repeat (50) @(posedge clk);
    check(!rng_enable && rng_data === 12'd0, "output not quiet while disabled");

    // enabled without carrier lock: muted
    commit(ctrl(1'b1, 4096));
    repeat (2000) @(posedge clk);
    check(!rng_enable && rng_data === 12'd0, "output not muted without carrier lock");

    // Passband tones at 0.1 rad peak, as in the top-level sweep, stopband tones at 0.25 rad. The
    // angle is taken after the first interpolator, which stops the second sideband of a 2 MHz tone
    // at 4 MHz, so at 0.25 rad that tone comes out 0.5% low.
    cpll_lock <= 1'b1;
    repeat (8 * RBX_RGEN_T_GATE_HOLD) @(posedge clk);
    for (int i = 0; i < TRANSP_TONES; i++) begin
      tone_hz  = TRANSP_TONE_HZ[i];
      tone_rad = (TRANSP_TONE_GAIN[i] > 0.5) ? 0.1 : 0.25;
      // 4096 clocks hold whole periods of every test tone and of its 8 MHz images
      repeat (600) @(posedge clk);
      measure_tone(i, 4096);
    end

    // gain commit while running lands on a sample, then saturation
    tone_hz = 250.0e3;
    commit(ctrl(1'b1, 9000));
    repeat (1500) @(posedge clk);
    commit(ctrl(1'b1, 60000));
    repeat (3000) @(posedge clk);
    check(stat_data[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_SAT] === 1'b1, "SAT not set");
    commit(ctrl(1'b1, 4096));

    // loss of lock for a while, then lock again
    repeat (1000) @(posedge clk);
    cpll_lock <= 1'b0;
    repeat (1203) @(posedge clk);
    check(!rng_enable && rng_data === 12'd0, "output not muted after loss of lock");
    cpll_lock <= 1'b1;
    repeat (3000) @(posedge clk);

    // random wipe-off samples
    noise = 1'b1;
    repeat (20000) @(posedge clk);
    noise = 1'b0;

    // EN clear mutes on the next clock and clears the state
    commit(ctrl(1'b0, 4096));
    @(posedge clk);
    check(!rng_enable && rng_data === 12'd0, "output not quiet after EN was cleared");
    check(stat_data[32*RBX_RGEN_S_STATE+RBX_RGEN_STATE_SAT] === 1'b0, "SAT not cleared with EN");
    repeat (100) @(posedge clk);
    commit(ctrl(1'b1, 4096));
    repeat (3000) @(posedge clk);

    $display("%0d angles checked (worst %0d LSB), %0d outputs checked (%0d nonzero), %0d saturated",
             cordic_checked, cordic_worst, model_checked, nonzero_checked, sat_count);
    $display("%0d commits, %0d taken on a wipe-off sample while running", acks, acks_on_sample);
    check(cordic_checked > 5000 && nonzero_checked > 50000, "too few checks");
    check(sat_count > 10, "saturation not reached");
    check(acks_on_sample >= 3, "running commits not seen on a sample");
    if (failures == 0) begin
      $display("TEST PASSED: rgen_transp");
      $finish;
    end else begin
      $display("TEST FAILED: rgen_transp: %0d checks failed", failures);
      $fatal(1, "rgen_transp");
    end
  end

endmodule
