// rbx_sctc_timing against an integer model, and its loop closed on a model of the symbol timing
// About 0.4 M clocks.
module tb_sctc_timing;

  `include "rbx_sctc_defs.vh"

  localparam integer ERR_W = RBX_SCTC_TED_W;
  localparam integer CORR_W = RBX_SCTC_FAR_CORR_W;
  localparam integer FRAC = RBX_SCTC_TL_FRAC;
  localparam integer LATENCY = RBX_SCTC_TL_LATENCY;
  localparam integer SPACING = RBX_SCTC_TL_SPACING;
  localparam longint ACC_MAX = (64'sd1 <<< (RBX_SCTC_TL_ACC_W - 1)) - 1;
  localparam longint ACC_MIN = -(64'sd1 <<< (RBX_SCTC_TL_ACC_W - 1));
  localparam longint CORR_MAX = (64'sd1 <<< (CORR_W - 1)) - 1;
  localparam longint CORR_MIN = -(64'sd1 <<< (CORR_W - 1));
  localparam integer WATCHDOG = 1000000;
  localparam integer RANDOM_CLOCKS = 40000;
  localparam real PI = 3.141592653589793;

  // closed loop: slope of the Gardner S-curve at zero for noise-free QPSK of amplitude 32768 at
  // roll-off 0.35, loop at B_L T = 0.001 with damping 0.707
  localparam real SLOPE = 16854.0;
  localparam real LOOP_BW = 0.001;
  localparam real DAMPING = 0.7071067811865476;
  localparam integer LOOP_SYMBOLS = 10000;
  localparam integer TAIL_SYMBOLS = 2000;
  // pull-in within 5,000 symbols, about twice the time the loop's envelope takes from 0.3 to 0.01
  localparam integer PULL_LIMIT = 5000;
  localparam real PULL_BAND = 0.01;
  // residual timing error, a thirtieth of the jitter that noise gives at this bandwidth
  localparam real RESIDUAL_LIMIT = 0.001;
  // mean correction against the offset, relative
  localparam real RATE_TOL = 0.002;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_timing: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg enable = 1'b0;
  reg hold = 1'b0;
  reg symbol = 1'b0;
  reg cfg_load = 1'b0;
  reg [21:0] cfg_k1 = '0;
  reg [21:0] cfg_k2 = '0;
  reg err_valid = 1'b0;
  reg [ERR_W-1:0] err = '0;
  wire out_valid;
  wire signed [CORR_W-1:0] corr;
  wire out_sat;
  wire sat_seen;

  rbx_sctc_timing dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .hold(hold),
      .symbol(symbol),
      .cfg_load(cfg_load),
      .cfg_k1(cfg_k1),
      .cfg_k2(cfg_k2),
      .err_valid(err_valid),
      .err(err),
      .out_valid(out_valid),
      .corr(corr),
      .out_sat(out_sat),
      .sat_seen(sat_seen)
  );

  // integer model, clocked like the filter's registers
  function automatic longint round_even(longint value, int drop);
    longint q;
    longint r;
    q = value >>> drop;
    r = value - (q <<< drop);
    if (r > (64'sd1 <<< (drop - 1)) || (r == (64'sd1 <<< (drop - 1)) && q[0])) q = q + 1;
    return q;
  endfunction

  int ties_term = 0;
  int ties_corr = 0;

  // term in units of 2^-16 correction LSB for the gain m 2^(16 - s)
  function automatic longint term(longint e, logic [21:0] coef, output bit sat);
    longint p;
    int s;
    int sh;
    p   = e * longint'(coef[15:0]);
    s   = int'(coef[21:16]);
    sat = 1'b0;
    if (s <= 32) begin
      sh = 32 - s;
      if (p > (ACC_MAX >>> sh)) begin
        sat = 1'b1;
        return ACC_MAX;
      end
      if (p < (ACC_MIN >>> sh)) begin
        sat = 1'b1;
        return ACC_MIN;
      end
      return p <<< sh;
    end
    if ((p & ((64'sd1 <<< (s - 32)) - 1)) == (64'sd1 <<< (s - 33))) ties_term++;
    return round_even(p, s - 32);
  endfunction

  function automatic longint to_corr(longint sum, output bit sat);
    longint q;
    if ((sum & 64'hFFFF) == 64'h8000) ties_corr++;
    q   = round_even(sum, FRAC);
    sat = 1'b0;
    if (q > CORR_MAX) begin
      sat = 1'b1;
      q   = CORR_MAX;
    end else if (q < CORR_MIN) begin
      sat = 1'b1;
      q   = CORR_MIN;
    end
    return q;
  endfunction

  typedef struct {
    longint start;
    longint prop;
    longint integ;
    bit prop_sat;
    bit integ_sat;
    bit commit_sat;
  } update_t;

  update_t live[$];
  logic [21:0] m_k1;
  logic [21:0] m_k2;
  logic [21:0] m_pend_k1;
  logic [21:0] m_pend_k2;
  bit m_pend;
  longint m_integ;
  longint m_prop;
  longint m_sum;
  longint m_corr;
  bit m_commit_sat;
  bit m_sat_d;
  bit m_valid;
  bit m_out_sat;
  bit m_seen;
  longint now;
  bit model_ready = 1'b0;
  int errors = 0;
  int updates = 0;
  int held_commits = 0;
  int applied_at_symbol = 0;
  int count_prop_sat = 0;
  int count_integ_sat = 0;
  int count_corr_sat = 0;
  int count_killed = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live.delete();
      m_k1 = '0;
      m_k2 = '0;
      m_pend_k1 = '0;
      m_pend_k2 = '0;
      m_pend = 1'b0;
      m_integ = 0;
      m_prop = 0;
      m_sum = 0;
      m_corr = 0;
      m_commit_sat = 1'b0;
      m_sat_d = 1'b0;
      m_valid = 1'b0;
      m_out_sat = 1'b0;
      m_seen = 1'b0;
      now = 0;
      model_ready = 1'b1;
    end else begin
      longint next_sum;
      longint next_corr;
      bit next_commit_sat;
      bit next_valid;
      bit next_out_sat;
      bit corr_sat;
      update_t u;

      // output of the update started nine clocks ago, from this clock's sum
      next_corr = to_corr(m_sum, corr_sat);
      next_valid = 1'b0;
      next_out_sat = 1'b0;
      if (live.size() != 0 && live[0].start + LATENCY - 1 == now) begin
        next_valid   = 1'b1;
        next_out_sat = m_sat_d | corr_sat;
        if (corr_sat) count_corr_sat++;
        void'(live.pop_front());
      end

      // commit, seven clocks after the strobe
      next_commit_sat = 1'b0;
      next_sum = m_integ + m_prop;
      if (!enable) begin
        count_killed += live.size();
        live.delete();
        m_integ = 0;
        m_prop  = 0;
      end else begin
        for (int i = 0; i < live.size(); i++) begin
          if (live[i].start + LATENCY - 3 == now) begin
            if (hold) begin
              held_commits++;
            end else begin
              longint total;
              bit integ_sat;
              total = m_integ + live[i].integ;
              integ_sat = 1'b0;
              if (total > ACC_MAX) begin
                total = ACC_MAX;
                integ_sat = 1'b1;
              end else if (total < ACC_MIN) begin
                total = ACC_MIN;
                integ_sat = 1'b1;
              end
              if (live[i].prop_sat) count_prop_sat++;
              if (live[i].integ_sat || integ_sat) count_integ_sat++;
              next_commit_sat = live[i].prop_sat | live[i].integ_sat | integ_sat;
              m_integ = total;
              m_prop = live[i].prop;
            end
          end
        end
        if (hold) m_prop = 0;
      end

      // new update with the coefficients held before this clock
      if (err_valid && enable) begin
        u.start = now;
        u.prop = term(longint'($signed(err)), m_k1, u.prop_sat);
        u.integ = term(longint'($signed(err)), m_k2, u.integ_sat);
        u.commit_sat = 1'b0;
        live.push_back(u);
        updates++;
      end

      // coefficients
      if ((symbol || !enable) && (cfg_load || m_pend)) begin
        if (enable) applied_at_symbol++;
        m_k1   = cfg_load ? cfg_k1 : m_pend_k1;
        m_k2   = cfg_load ? cfg_k2 : m_pend_k2;
        m_pend = 1'b0;
      end else if (cfg_load) begin
        m_pend = 1'b1;
      end
      if (cfg_load) begin
        m_pend_k1 = cfg_k1;
        m_pend_k2 = cfg_k2;
      end

      m_seen = enable & (m_seen | next_out_sat);
      m_sat_d = m_commit_sat;
      m_commit_sat = next_commit_sat;
      m_sum = next_sum;
      m_corr = next_corr;
      m_valid = next_valid;
      m_out_sat = next_out_sat;
      now++;
    end
  end

  // compare in the middle of each clock
  always @(negedge clk) begin
    if (rst_n && model_ready) begin
      if (corr !== CORR_W'(m_corr) || out_valid !== m_valid || out_sat !== m_out_sat ||
          sat_seen !== m_seen) begin
        errors++;
        if (errors < 10)
          $display(
              "mismatch at clock %0d: corr %0d/%0d valid %b/%b sat %b/%b seen %b/%b",
              now,
              corr,
              m_corr,
              out_valid,
              m_valid,
              out_sat,
              m_out_sat,
              sat_seen,
              m_seen
          );
      end
    end
  end

  // stimulus
  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic logic [21:0] random_coef();
    logic [5:0] s;
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) s = 6'($urandom_range(63));
    else if (pick < 3) s = 6'($urandom_range(36, 32));
    else s = 6'($urandom_range(48, 24));
    return {s, 16'($urandom)};
  endfunction

  function automatic logic [ERR_W-1:0] random_error();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return {1'b0, {(ERR_W - 1) {1'b1}}};
    if (pick == 1) return {1'b1, {(ERR_W - 1) {1'b0}}};
    if (pick == 2) return ERR_W'($urandom_range(7)) - ERR_W'(3);
    return ERR_W'($urandom);
  endfunction

  task automatic random_run(input int clocks);
    int gap;
    gap = 0;
    for (int c = 0; c < clocks; c++) begin
      err_valid <= 1'b0;
      symbol <= ($urandom_range(7) == 0);
      cfg_load <= 1'b0;
      if (gap <= 0 && $urandom_range(3) == 0) begin
        err_valid <= 1'b1;
        err <= random_error();
        gap = SPACING + $urandom_range(20);
      end
      gap--;
      if ($urandom_range(49) == 0) begin
        cfg_load <= 1'b1;
        cfg_k1   <= random_coef();
        cfg_k2   <= random_coef();
      end
      if ($urandom_range(99) == 0) hold <= ~hold;
      if (enable && $urandom_range(799) == 0) enable <= 1'b0;
      else if (!enable && $urandom_range(7) == 0) enable <= 1'b1;
      @(posedge clk);
    end
    err_valid <= 1'b0;
    symbol <= 1'b0;
    cfg_load <= 1'b0;
    repeat (SPACING) @(posedge clk);
  endtask

  task automatic load(input logic [21:0] k1, input logic [21:0] k2);
    cfg_k1   <= k1;
    cfg_k2   <= k2;
    cfg_load <= 1'b1;
    @(posedge clk);
    cfg_load <= 1'b0;
  endtask

  task automatic at_symbol();
    symbol <= 1'b1;
    @(posedge clk);
    symbol <= 1'b0;
  endtask

  task automatic clear();
    enable <= 1'b0;
    @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);
  endtask

  task automatic strobe(input int value, input int gap);
    err <= ERR_W'(value);
    err_valid <= 1'b1;
    @(posedge clk);
    err_valid <= 1'b0;
    repeat (gap - 1) @(posedge clk);
  endtask

  // gain m 2^(16 - s) with the largest shift that keeps m within 16 bits
  function automatic logic [21:0] encode(real gain);
    real m;
    for (int s = 63; s >= 0; s--) begin
      m = gain * (2.0 ** (s - 16));
      if (m < 65535.5) return {6'(s), 16'($rtoi(m + 0.5))};
    end
    return '1;
  endfunction

  // closed loop on the timing of a stream whose rate is off by ppm; tau is the symbol centre less
  // the sampling instant in received symbols, and a correction reaches it one symbol late
  task automatic closed_loop(input string name, input longint word, input int k, input real ppm,
                             input real tau_start);
    real step;
    real theta;
    real norm;
    real gain_p;
    real gain_i;
    real tau;
    real delta;
    real want_corr;
    real mean_corr;
    real worst;
    real applied;
    longint got;
    int pulled;
    int value;
    logic [21:0] k1;
    logic [21:0] k2;
    step = $floor((2.0 ** 64) / (real'(word) * (2.0 ** (k + RBX_SCTC_FAR_SHIFT))));
    theta = LOOP_BW / (DAMPING + 0.25 / DAMPING);
    norm = 1.0 + 2.0 * DAMPING * theta + theta * theta;
    gain_p = 4.0 * DAMPING * theta / norm * step / SLOPE;
    gain_i = 4.0 * theta * theta / norm * step / SLOPE;
    k1 = encode(gain_p);
    k2 = encode(gain_i);
    $display("%s: s = %0.0f, K1 = 0x%06h (%.3f), K2 = 0x%06h (%.5f)", name, step, k1, gain_p, k2,
             gain_i);
    enable <= 1'b0;
    hold   <= 1'b0;
    @(posedge clk);
    load(k1, k2);
    enable <= 1'b1;
    @(posedge clk);
    delta = ppm * 1e-6;
    want_corr = -step * delta / (1.0 + delta);
    tau = tau_start;
    applied = 0.0;
    pulled = -1;
    worst = 0.0;
    mean_corr = 0.0;
    for (int n = 0; n < LOOP_SYMBOLS; n++) begin
      value = $rtoi($floor(SLOPE / (2.0 * PI) * $sin(2.0 * PI * tau) + 0.5));
      symbol <= 1'b1;
      err <= ERR_W'(value);
      err_valid <= 1'b1;
      @(posedge clk);
      symbol <= 1'b0;
      err_valid <= 1'b0;
      while (!out_valid) @(posedge clk);
      got = longint'(corr);
      @(posedge clk);
      tau = tau + 1.0 - (1.0 + delta) * (1.0 + applied / step);
      applied = real'(got);
      if (tau > PULL_BAND || tau < -PULL_BAND) pulled = -1;
      else if (pulled < 0) pulled = n;
      if (n >= LOOP_SYMBOLS - TAIL_SYMBOLS) begin
        if (tau > worst) worst = tau;
        if (-tau > worst) worst = -tau;
        mean_corr += applied / TAIL_SYMBOLS;
      end
    end
    $display("%s: %.0f ppm from tau %.2f: within %.2f symbol from symbol %0d, residual %.6f symbol",
             name, ppm, tau_start, PULL_BAND, pulled, worst);
    $display("%s: mean correction %.1f, wanted %.1f (%.5f relative)", name, mean_corr, want_corr,
             (mean_corr - want_corr) / want_corr);
    if (pulled < 0 || pulled > PULL_LIMIT) begin
      $display("TEST FAILED: sctc_timing: %s did not pull in within %0d symbols", name, PULL_LIMIT);
      $fatal(1, "timing");
    end
    if (worst > RESIDUAL_LIMIT) begin
      $display("TEST FAILED: sctc_timing: %s residual %.6f symbol above %.4f", name, worst,
               RESIDUAL_LIMIT);
      $fatal(1, "timing");
    end
    if ((mean_corr - want_corr) / want_corr > RATE_TOL ||
        (mean_corr - want_corr) / want_corr < -RATE_TOL) begin
      $display("TEST FAILED: sctc_timing: %s mean correction off the rate", name);
      $fatal(1, "timing");
    end
    if (sat_seen) begin
      $display("TEST FAILED: sctc_timing: %s saturated", name);
      $fatal(1, "timing");
    end
  endtask

  initial begin
    restart();

    // nothing leaves before the first error
    enable <= 1'b1;
    repeat (40) @(posedge clk);
    if (updates != 0 || corr !== '0) begin
      $display("TEST FAILED: sctc_timing: output before the first error");
      $fatal(1, "timing");
    end

    // Ties of both rounding points. Terms of exactly 2^15 in units of 2^-16 step the correction
    // across its own ties, and terms of half a unit then land on an integrator of 2^15, where the
    // rounding of a term shows in the correction.
    load({6'd17, 16'd0}, {6'd17, 16'd1});
    for (int i = 0; i < 4; i++) strobe(1, 16);
    clear();
    load({6'd17, 16'd0}, {6'd17, 16'd1});
    strobe(1, 16);
    load({6'd33, 16'd1}, {6'd17, 16'd0});
    at_symbol();
    strobe(1, 16);
    strobe(-1, 16);
    strobe(3, 16);
    load({6'd17, 16'd0}, {6'd33, 16'd1});
    at_symbol();
    strobe(1, 16);
    strobe(5, 16);
    strobe(-3, 16);
    strobe(-1, 16);
    load({6'd33, 16'd3}, {6'd34, 16'd6});
    at_symbol();
    for (int i = 0; i < 6; i++) strobe(i - 3, 16);
    clear();

    // integrator held at both limits, sticky flag cleared by the enable
    load({6'd40, 16'd1}, {6'd8, 16'hFFFF});
    symbol <= 1'b1;
    @(posedge clk);
    symbol <= 1'b0;
    for (int i = 0; i < 3; i++) strobe((1 << 19) - 1, 12);
    if (!sat_seen || corr !== CORR_W'(CORR_MAX)) begin
      $display("TEST FAILED: sctc_timing: no saturation at the top");
      $fatal(1, "timing");
    end
    for (int i = 0; i < 3; i++) strobe(-5, 12);
    enable <= 1'b0;
    @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);
    if (sat_seen) begin
      $display("TEST FAILED: sctc_timing: sticky flag survived the enable");
      $fatal(1, "timing");
    end
    load({6'd60, 16'd1}, {6'd31, 16'hFFFF});
    for (int i = 0; i < 3; i++) strobe(1, 7);
    symbol <= 1'b1;
    @(posedge clk);
    symbol <= 1'b0;
    for (int i = 0; i < 24; i++) strobe(-(1 << 19), SPACING);
    hold <= 1'b1;
    for (int i = 0; i < 4; i++) strobe(1 << 18, 12);
    hold <= 1'b0;
    repeat (12) @(posedge clk);

    random_run(RANDOM_CLOCKS / 2);

    // reset with updates in flight
    enable <= 1'b1;
    hold   <= 1'b0;
    strobe(12345, 4);
    restart();
    repeat (20) @(posedge clk);
    random_run(RANDOM_CLOCKS / 2);

    // closed loop at 1 Msym/s (k = 0, r = 8), 16 ksym/s (k = 6, r = 7.8125) and 999,495 sym/s
    // (k = 1, r = 4.002), each with the coefficients of its own step
    closed_loop("1 Msym/s", 64'd67108864, 0, 200.0, 0.3);
    closed_loop("16 ksym/s", 64'd1073742, 6, -200.0, -0.3);
    closed_loop("999.5 ksym/s", 64'd67074982, 1, 200.0, 0.45);

    repeat (20) @(posedge clk);
    $display("%0d updates, %0d held, %0d coefficient loads at a symbol, %0d dropped by the enable",
             updates, held_commits, applied_at_symbol, count_killed);
    $display("saturations: %0d proportional, %0d integral, %0d output; ties %0d terms, %0d output",
             count_prop_sat, count_integ_sat, count_corr_sat, ties_term, ties_corr);
    if (count_prop_sat == 0 || count_integ_sat == 0 || count_corr_sat == 0 || ties_term == 0 ||
        ties_corr == 0 || held_commits == 0 || applied_at_symbol == 0 || count_killed == 0) begin
      $display("TEST FAILED: sctc_timing: a case was not reached");
      $fatal(1, "timing");
    end
    if (errors != 0) begin
      $display("TEST FAILED: sctc_timing: %0d clocks off the model", errors);
      $fatal(1, "timing");
    end
    $display("TEST PASSED: sctc_timing");
    $finish;
  end

endmodule
