// rbx_sctc_timing closing the loop through rbx_sctc_farrow, rbx_sctc_mf and rbx_sctc_gardner
// About 0.4 M clocks.
module tb_sctc_timing_chain;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer HALF = RBX_SCTC_MF_HALF;
  localparam integer WATCHDOG = 600000;
  localparam integer SYMBOLS = 6000;
  localparam integer TAIL = 1500;
  localparam real PI = 3.141592653589793;
  localparam real SQRT_HALF = 0.7071067811865476;
  localparam real AMPLITUDE = 32768.0;
  localparam real ROLLOFF = 0.35;
  localparam real PPM = 200.0;
  localparam real TAU_START = 0.3;
  localparam longint WORD = 64'd67108864;
  // slope of the detector at this amplitude and roll-off, loop at B_L T = 0.001, damping 0.707
  localparam real SLOPE = 16854.0;
  localparam real LOOP_BW = 0.001;
  localparam real DAMPING = 0.7071067811865476;
  // The integrator must stay within its range and the signal path must not saturate. The
  // proportional term on the detector's pattern noise does clamp the correction, which is
  // reported, not checked. Pull-in to 0.05 symbol within 5,000 symbols. Over the last symbols the offset stays within the
  // rms jitter that noise gives at 6.8 dB (0.022 symbol), so the rate is held, and its mean within
  // the detector's zero tolerance.
  localparam integer PULL_LIMIT = 5000;
  localparam real PULL_BAND = 0.05;
  localparam real JITTER_LIMIT = 0.022;
  localparam real MEAN_LIMIT = 0.01;
  localparam integer FILL_SYMBOLS = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_timing_chain: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg in_valid = 1'b0;
  reg signed [W-1:0] in_i = '0;
  reg signed [W-1:0] in_q = '0;
  reg cfg_load = 1'b0;
  reg [21:0] cfg_k1 = '0;
  reg [21:0] cfg_k2 = '0;
  reg enable = 1'b0;
  reg hold = 1'b1;
  wire signed [23:0] corr;
  wire far_valid;
  wire [W-1:0] far_i;
  wire [W-1:0] far_q;
  wire far_sym;
  wire [15:0] far_mu;
  wire far_sat;
  wire far_step_sat;
  wire mf_valid;
  wire [W-1:0] mf_i;
  wire [W-1:0] mf_q;
  wire mf_symbol;
  wire mf_sat;
  wire ted_valid;
  wire [19:0] ted_error;
  wire loop_valid;
  wire loop_sat;
  wire loop_seen;

  rbx_sctc_farrow u_farrow (
      .clk(clk),
      .rst_n(rst_n),
      .sym_freq(WORD[31:0]),
      .k(3'd0),
      .corr(corr),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .out_valid(far_valid),
      .out_i(far_i),
      .out_q(far_q),
      .out_sym(far_sym),
      .out_mu(far_mu),
      .out_sat(far_sat),
      .step_sat(far_step_sat)
  );

  rbx_sctc_mf u_mf (
      .clk(clk),
      .rst_n(rst_n),
      .rolloff(1'b0),
      .in_valid(far_valid),
      .in_i(far_i),
      .in_q(far_q),
      .in_symbol(far_sym),
      .out_valid(mf_valid),
      .out_i(mf_i),
      .out_q(mf_q),
      .out_symbol(mf_symbol),
      .out_sat(mf_sat)
  );

  rbx_sctc_gardner u_gardner (
      .clk(clk),
      .rst_n(rst_n),
      .qpsk(1'b1),
      .in_valid(mf_valid),
      .in_i(mf_i),
      .in_q(mf_q),
      .in_symbol(mf_symbol),
      .out_valid(ted_valid),
      .out_error(ted_error)
  );

  rbx_sctc_timing dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .hold(hold),
      .symbol(far_valid & far_sym),
      .cfg_load(cfg_load),
      .cfg_k1(cfg_k1),
      .cfg_k2(cfg_k2),
      .err_valid(ted_valid),
      .err(ted_error),
      .out_valid(loop_valid),
      .corr(corr),
      .out_sat(loop_sat),
      .sat_seen(loop_seen)
  );

  function automatic real srrc_at(real a, real t);
    real x;
    if (t < 1e-9 && t > -1e-9) return 1.0 - a + 4.0 * a / PI;
    x = (t < 0.0 ? -t : t) - 1.0 / (4.0 * a);
    if (x < 1e-9 && x > -1e-9)
      return a * SQRT_HALF * ((1.0 + 2.0 / PI) * $sin(
          PI / (4.0 * a)
      ) + (1.0 - 2.0 / PI) * $cos(
          PI / (4.0 * a)
      ));
    return ($sin(
        PI * t * (1.0 - a)
    ) + 4.0 * a * t * $cos(
        PI * t * (1.0 + a)
    )) / (PI * t * (1.0 - (4.0 * a * t) ** 2));
  endfunction

  function automatic logic [21:0] encode(real gain);
    real m;
    for (int s = 63; s >= 0; s--) begin
      m = gain * (2.0 ** (s - 16));
      if (m < 65535.5) return {6'(s), 16'($rtoi(m + 0.5))};
    end
    return '1;
  endfunction

  // Input sample j lies at j (1 + delta) / 8 received symbols, and symbol m is centred at
  // m + TAU_START, so the flagged outputs start early by TAU_START.
  int symbols_i[];
  int symbols_q[];
  real scale;
  real delta;
  longint strobe_index[longint];
  longint inputs = 0;
  longint now = 0;

  // Output time in input samples: an output due at the strobe of input J lies at J - 2 + mu.
  real offsets[$];
  int loop_sats = 0;
  int last_sat = 0;
  int chain_sats = 0;
  longint integ_top = 0;
  always @(posedge clk) begin
    if (far_valid && far_sym && strobe_index.exists(now - 10)) begin
      real t;
      real off;
      t   = (real'(strobe_index[now-10] - 2) + real'(far_mu) / 65536.0) * (1.0 + delta) / 8.0;
      off = TAU_START + $floor(t - TAU_START + 0.5) - t;
      offsets.push_back(off);
    end
    if (loop_sat) begin
      loop_sats++;
      if (offsets.size() > last_sat) last_sat = offsets.size();
    end
    // The matched filter's history is not reset, so the loop is held and its saturation flags are
    // ignored until the history has filled.
    if ((far_sat || mf_sat || far_step_sat) && offsets.size() > FILL_SYMBOLS) chain_sats++;
    hold <= offsets.size() <= FILL_SYMBOLS;
    if (loop_valid && offsets.size() % 250 == 0 && $test$plusargs("trace"))
      $display(
          "symbol %0d: offset %.4f, integrator %.1f, correction %0d",
          offsets.size(),
          offsets.size() ? offsets[$] : 0.0,
          real'(dut.tl_integ_q) / 65536.0,
          corr
      );
    if (dut.tl_integ_q > integ_top) integ_top = dut.tl_integ_q;
    if (-dut.tl_integ_q > integ_top) integ_top = -dut.tl_integ_q;
    if (in_valid) begin
      strobe_index[now] = inputs;
      inputs++;
    end
    now++;
  end

  initial begin
    real energy;
    real step;
    real theta;
    real norm;
    real x_i;
    real x_q;
    real t;
    real mean;
    real worst;
    int  pulled;
    int  n;

    energy = 0.0;
    for (int k = -HALF; k <= HALF; k++) energy += srrc_at(ROLLOFF, k / 4.0) ** 2;
    scale = $sqrt(4.0 / energy);
    delta = PPM * 1e-6;
    symbols_i = new[SYMBOLS + 40];
    symbols_q = new[SYMBOLS + 40];
    foreach (symbols_i[k]) begin
      symbols_i[k] = $urandom_range(1) ? 1 : -1;
      symbols_q[k] = $urandom_range(1) ? 1 : -1;
    end

    step  = (2.0 ** 64) / (real'(WORD) * (2.0 ** RBX_SCTC_FAR_SHIFT));
    theta = LOOP_BW / (DAMPING + 0.25 / DAMPING);
    norm  = 1.0 + 2.0 * DAMPING * theta + theta * theta;
    cfg_k1   <= encode(4.0 * DAMPING * theta / norm * step / SLOPE);
    cfg_k2   <= encode(4.0 * theta * theta / norm * step / SLOPE);
    cfg_load <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_load <= 1'b0;
    enable   <= 1'b1;
    repeat (4) @(posedge clk);

    for (int j = 0; j < 8 * SYMBOLS; j++) begin
      t   = j * (1.0 + delta) / 8.0;
      x_i = 0.0;
      x_q = 0.0;
      for (int m = $rtoi(t) - 7; m <= $rtoi(t) + 7; m++) begin
        real u;
        u = t - m - TAU_START;
        if (m >= 0 && u <= 6.5 && u >= -6.5) begin
          x_i += AMPLITUDE * scale * symbols_i[m] * srrc_at(ROLLOFF, u);
          x_q += AMPLITUDE * scale * symbols_q[m] * srrc_at(ROLLOFF, u);
        end
      end
      in_i <= W'($rtoi($floor(x_i + 0.5)));
      in_q <= W'($rtoi($floor(x_q + 0.5)));
      in_valid <= 1'b1;
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (7) @(posedge clk);
    end
    repeat (200) @(posedge clk);

    n = offsets.size();
    pulled = -1;
    mean = 0.0;
    worst = 0.0;
    for (int k = 0; k < n; k++) begin
      if (offsets[k] > PULL_BAND || offsets[k] < -PULL_BAND) pulled = -1;
      else if (pulled < 0) pulled = k;
      if (k >= n - TAIL) begin
        mean += offsets[k] / TAIL;
        if (offsets[k] > worst) worst = offsets[k];
        if (-offsets[k] > worst) worst = -offsets[k];
      end
    end
    $display("%0d symbols, offset within %.2f symbol from symbol %0d", n, PULL_BAND, pulled);
    $display("last %0d symbols: mean offset %.5f, largest %.5f symbol", TAIL, mean, worst);
    if (n < SYMBOLS - 20 || pulled < 0 || pulled > PULL_LIMIT) begin
      $display("TEST FAILED: sctc_timing_chain: no pull-in within %0d symbols", PULL_LIMIT);
      $fatal(1, "chain");
    end
    if (worst > JITTER_LIMIT || mean > MEAN_LIMIT || mean < -MEAN_LIMIT) begin
      $display("TEST FAILED: sctc_timing_chain: residual offset out of bounds");
      $fatal(1, "chain");
    end
    $display(
        "%0d corrections saturated, the last at symbol %0d; integrator reached %.1f (%.1f%% of its range)",
        loop_sats, last_sat, real'(integ_top) / 65536.0, 100.0 * real'(integ_top) / (2.0 ** 39));
    if (integ_top >= (64'sd1 <<< (RBX_SCTC_TL_ACC_W - 1)) - 1 || chain_sats != 0) begin
      $display("TEST FAILED: sctc_timing_chain: the integrator or the signal path saturated");
      $fatal(1, "chain");
    end
    $display("TEST PASSED: sctc_timing_chain");
    $finish;
  end

endmodule
