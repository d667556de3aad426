// rbx_sctc_costas against an integer model, and closed around a behavioural carrier at 1 Msym/s
// About 2.4 million clocks.
module tb_sctc_costas;

  localparam integer WATCHDOG = 4000000;
  localparam integer RANDOM_SYMBOLS = 4000;
  localparam integer SYM_CLOCKS = 64;
  localparam integer FLL_SYMBOLS = 1024;
  localparam integer SETTLE_SYMBOLS = 12000;
  localparam integer STILL_SYMBOLS = 2000;
  localparam integer NOISE_SYMBOLS = 8192;
  localparam real PI = 3.141592653589793;
  localparam real CLOCK_HZ = 64.0e6;
  localparam real WORD_PER_HZ = 1099511627776.0 / 64.0e6;
  localparam real KN = 2.0 * PI * 64.0e6 / 1099511627776.0;
  localparam real RS = 1.0e6;
  localparam real BL = 0.005 * RS;
  localparam real START_HZ = 200.0;
  localparam real RAMP_HZ_S = 10.0e3;
  localparam real AMPLITUDE = 10000.0;
  localparam real NOISE_RMS = 1000.0;
  // pull-in to within 5 Hz, a still phase within 0.5 mrad, the rate within 2%, jitter within 25%
  localparam real FLL_TOL_HZ = 5.0;
  localparam real STILL_TOL = 0.5e-3;
  localparam real RATE_TOL = 0.02;
  localparam real JITTER_LO = 0.75;
  localparam real JITTER_HI = 1.25;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: sctc_costas: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg loop_clear = 1'b0;
  reg preset_load = 1'b0;
  reg [39:0] preset_word = '0;
  reg fll_en = 1'b0;
  reg hold = 1'b0;
  reg cfg_load = 1'b0;
  reg cfg_qpsk = 1'b0;
  reg [21:0] coef_k1 = '0;
  reg [21:0] coef_k2 = '0;
  reg [21:0] coef_k3 = '0;
  reg [21:0] coef_fll = '0;
  reg [24:0] amp_recip = '0;
  reg [4:0] amp_norm = '0;
  reg symbol = 1'b0;
  reg signed [17:0] sym_i = '0;
  reg signed [17:0] sym_q = '0;
  wire freq_load;
  wire [39:0] freq_word;
  wire [39:0] loop_freq;
  wire [39:0] loop_rate;
  wire [23:0] loop_err;
  wire [23:0] loop_fll_err;
  wire busy;
  wire evt_sat;
  wire sat_seen;

  rbx_sctc_costas dut (
      .clk(clk),
      .rst_n(rst_n),
      .loop_clear(loop_clear),
      .preset_load(preset_load),
      .preset_word(preset_word),
      .fll_en(fll_en),
      .hold(hold),
      .cfg_load(cfg_load),
      .cfg_qpsk(cfg_qpsk),
      .coef_k1(coef_k1),
      .coef_k2(coef_k2),
      .coef_k3(coef_k3),
      .coef_fll(coef_fll),
      .amp_recip(amp_recip),
      .amp_norm(amp_norm),
      .symbol(symbol),
      .sym_i(sym_i),
      .sym_q(sym_q),
      .freq_load(freq_load),
      .freq_word(freq_word),
      .loop_freq(loop_freq),
      .loop_rate(loop_rate),
      .loop_err(loop_err),
      .loop_fll_err(loop_fll_err),
      .busy(busy),
      .evt_sat(evt_sat),
      .sat_seen(sat_seen)
  );

  // outputs seen
  integer loads_seen = 0;
  integer sats_seen = 0;
  reg [39:0] word_seen = '0;

  always @(posedge clk) begin
    if (rst_n && freq_load) begin
      loads_seen <= loads_seen + 1;
      word_seen  <= freq_word;
    end
    if (rst_n && evt_sat) sats_seen <= sats_seen + 1;
  end

  // derotator NCO, which takes a loaded word from the next edge
  reg [39:0] nco_phase = '0;
  reg [39:0] nco_word = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= '0;
      nco_word  <= '0;
    end else begin
      nco_phase <= nco_phase + nco_word;
      if (freq_load) nco_word <= freq_word;
    end
  end

  // model
  typedef logic signed [127:0] wide_t;

  wide_t m_f;
  wide_t m_r;
  wide_t m_zi_prev;
  wide_t m_zq_prev;
  bit m_hist;
  bit m_qpsk;
  bit m_sticky;
  logic [21:0] m_k1;
  logic [21:0] m_k2;
  logic [21:0] m_k3;
  logic [21:0] m_kf;
  integer errors = 0;
  // model saturations by kind: error, FLL error, word, f, r
  integer sat_kind[5] = '{0, 0, 0, 0, 0};

  function automatic wide_t pow2(input integer e);
    wide_t one = 1;
    return one <<< e;
  endfunction

  // nearest integer to x / 2^s, ties to even
  function automatic wide_t rne(input wide_t x, input integer s);
    wide_t q;
    wide_t rem;
    wide_t half;
    if (s == 0) return x;
    q = x >>> s;
    rem = x - (q <<< s);
    half = pow2(s - 1);
    if (rem > half || (rem == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic wide_t sat(input wide_t x, input integer w, inout bit flag);
    if (x > pow2(w - 1) - 1) begin
      flag = 1'b1;
      return pow2(w - 1) - 1;
    end
    if (x < -pow2(w - 1)) begin
      flag = 1'b1;
      return -pow2(w - 1);
    end
    return x;
  endfunction

  function automatic wide_t term(input logic [21:0] k, input wide_t x);
    wide_t  m = k[15:0];
    integer s = k[21:16];
    if (s <= 32) return (m * x) <<< (32 - s);
    return rne(m * x, s - 32);
  endfunction

  task automatic note_kind(input integer index, inout bit kind, inout bit flag);
    if (kind) begin
      sat_kind[index]++;
      flag = 1'b1;
    end
    kind = 1'b0;
  endtask

  task automatic model_reset();
    m_f = 0;
    m_r = 0;
    m_zi_prev = 0;
    m_zq_prev = 0;
    m_hist = 0;
    m_qpsk = 0;
    m_sticky = 0;
    m_k1 = 0;
    m_k2 = 0;
    m_k3 = 0;
    m_kf = 0;
  endtask

  // one symbol: expected word and event
  task automatic model_symbol(input wide_t i_in, input wide_t q_in, input wide_t recip,
                              input integer norm, input bit fll, input bit held,
                              output logic [39:0] word, output bit event_sat);
    bit flag = 0;
    bit dummy = 0;
    bit kind = 0;
    integer sh;
    wide_t in_i, in_q, pd, e, fi, fq, zi, zq, zi2, zq2, cross_sum, ef, eu, efu, t1, t2, t3, tf;
    wide_t sum;
    bit costas = !fll && !held;
    bit fllrun = fll && !held;
    sh   = 25 - ((norm > 25) ? 25 : norm);
    in_i = sat(rne(i_in * recip, sh), 24, dummy);
    in_q = sat(rne(q_in * recip, sh), 24, dummy);
    if (m_qpsk) pd = rne((in_i < 0 ? -in_q : in_q) - (in_q < 0 ? -in_i : in_i), 1);
    else pd = in_i < 0 ? -in_q : in_q;
    e = sat(pd, 24, kind);
    note_kind(0, kind, flag);
    fi = sat(rne(in_i, 4), 16, dummy);
    fq = sat(rne(in_q, 4), 16, dummy);
    zi = sat(rne(fi * fi - fq * fq, 12), 16, dummy);
    zq = sat(rne(fi * fq, 11), 16, dummy);
    if (m_qpsk) begin
      zi2 = sat(rne(zi * zi - zq * zq, 12), 16, dummy);
      zq2 = sat(rne(zi * zq, 11), 16, dummy);
      zi  = zi2;
      zq  = zq2;
    end
    cross_sum = zq * m_zi_prev - zi * m_zq_prev;
    ef = 0;
    if (m_hist) begin
      if (fllrun) begin
        ef = sat(rne(cross_sum, m_qpsk ? 14 : 9), 24, kind);
        note_kind(1, kind, flag);
      end else ef = sat(rne(cross_sum, m_qpsk ? 14 : 9), 24, dummy);
    end
    m_zi_prev = zi;
    m_zq_prev = zq;
    m_hist = !held;
    eu = costas ? e : 0;
    efu = fllrun ? ef : 0;
    t1 = sat(term(m_k1, eu), 72, flag);
    t2 = term(m_k2, eu);
    t3 = term(m_k3, eu);
    tf = sat(term(m_kf, efu), 72, flag);
    word = sat(rne(m_f + t1, 32), 40, kind);
    note_kind(2, kind, flag);
    if (!held) begin
      sum = m_f + t2 + tf + (costas ? m_r : 0);
      m_f = sat(sum, 72, kind);
      note_kind(3, kind, flag);
    end
    if (costas) begin
      m_r = sat(m_r + t3, 56, kind);
      note_kind(4, kind, flag);
    end
    event_sat = flag;
    if (flag) m_sticky = 1;
  endtask

  // status against the model
  task automatic check_status(input string what);
    wide_t f_int = m_f >>> 32;
    wide_t r_out = m_r >>> 16;
    if (loop_freq !== f_int[39:0] || loop_rate !== r_out[39:0] || sat_seen !== m_sticky) begin
      errors++;
      if (errors < 10)
        $display(
            "%0t %s: freq %h rate %h sticky %b, model %h %h %b",
            $time,
            what,
            loop_freq,
            loop_rate,
            sat_seen,
            f_int[39:0],
            r_out[39:0],
            m_sticky
        );
    end
  endtask

  // one symbol through the unit, with gap clocks from strobe to strobe
  task automatic run_symbol(input integer i_in, input integer q_in, input integer gap);
    logic [39:0] want_word;
    bit want_sat;
    integer loads0, sats0, waited;
    @(negedge clk);
    symbol = 1'b1;
    sym_i  = i_in;
    sym_q  = q_in;
    if (cfg_load) begin
      m_qpsk = cfg_qpsk;
      m_k1   = coef_k1;
      m_k2   = coef_k2;
      m_k3   = coef_k3;
      m_kf   = coef_fll;
    end
    model_symbol(i_in, q_in, amp_recip, amp_norm, fll_en, hold, want_word, want_sat);
    loads0 = loads_seen;
    sats0  = sats_seen;
    @(negedge clk);
    symbol   = 1'b0;
    cfg_load = 1'b0;
    waited   = 1;
    while (busy) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    waited++;
    if (loads_seen != loads0 + 1 || word_seen !== want_word || (sats_seen != sats0) != want_sat)
    begin
      errors++;
      if (errors < 10)
        $display(
            "%0t symbol: loads %0d word %h sat %0d, model word %h sat %b",
            $time,
            loads_seen - loads0,
            word_seen,
            sats_seen - sats0,
            want_word,
            want_sat
        );
    end
    check_status("symbol");
    while (waited < gap) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic pulse_preset(input logic [39:0] word);
    @(negedge clk);
    preset_load = 1'b1;
    preset_word = word;
    @(negedge clk);
    preset_load = 1'b0;
    m_f = $signed(word) * pow2(32);
    m_r = 0;
    m_hist = 0;
    @(negedge clk);
    if (word_seen !== word) errors++;
    check_status("preset");
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    loop_clear = 1'b1;
    @(negedge clk);
    loop_clear = 1'b0;
    m_f = 0;
    m_r = 0;
    m_hist = 0;
    m_sticky = 0;
    @(negedge clk);
    if (word_seen !== 40'd0) errors++;
    check_status("clear");
  endtask

  // coefficient as mantissa and shift for a gain K in words per radian
  function automatic logic [21:0] coef_of(input real k);
    real x = k / 65536.0;
    integer s = 0;
    integer m;
    while (s < 63 && x * (2.0 ** (s + 1)) <= 65535.0) s++;
    m = $rtoi(x * (2.0 ** s) + 0.5);
    return {s[5:0], m[15:0]};
  endfunction

  // reciprocal of an amplitude in units of 2^-8 of the AGC output LSB
  task automatic set_amplitude(input real a_stream);
    longint a = $rtoi(a_stream * 64.0 + 0.5);
    integer n = 0;
    longint r;
    while ((a << n) < (64'd1 << 23)) n++;
    r = (64'd1 << 47) / (a << n);
    if (r > (1 << 24) - 1) r = (1 << 24) - 1;
    amp_recip = r[24:0];
    amp_norm  = n[4:0];
  endtask

  function automatic real gauss();
    real u1 = ($urandom() + 1.0) / 4294967297.0;
    real u2 = $urandom() / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic [21:0] random_coef();
    logic [5:0] s = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 63) : $urandom_range(24, 63);
    return {s, 16'($urandom())};
  endfunction

  function automatic integer random_rail();
    case ($urandom_range(
        0, 4
    ))
      0: return 131071;
      1: return -131072;
      2: return $urandom_range(0, 262143) - 131072;
      default: return $urandom_range(0, 40000) - 20000;
    endcase
  endfunction

  // closed-loop carrier: the true phase in cycles at the current clock
  function automatic real true_phase();
    real t = cycles / CLOCK_HZ;
    real p = START_HZ * t + 0.5 * RAMP_HZ_S * t * t;
    return p - $floor(p);
  endfunction

  // phase error within the ambiguity, half a cycle for BPSK and a quarter for QPSK
  function automatic real phase_error(input bit qpsk);
    real d = true_phase() - nco_phase / 1099511627776.0;
    real m = qpsk ? 4.0 : 2.0;
    d = m * d;
    d = d - $floor(d + 0.5);
    return 2.0 * PI * d / m;
  endfunction

  task automatic carrier_symbol(input bit qpsk, input real noise, output real err);
    real sign_i = ($urandom_range(0, 1) == 1) ? 1.0 : -1.0;
    real sign_q = qpsk ? (($urandom_range(0, 1) == 1) ? 1.0 : -1.0) : 0.0;
    real angle;
    real re, im;
    @(negedge clk);
    angle = 2.0 * PI * (true_phase() - nco_phase / 1099511627776.0);
    err = phase_error(qpsk);
    re = AMPLITUDE * (sign_i * $cos(angle) - sign_q * $sin(angle)) + noise * gauss();
    im = AMPLITUDE * (sign_i * $sin(angle) + sign_q * $cos(angle)) + noise * gauss();
    run_symbol($rtoi(re < 0 ? re - 0.5 : re + 0.5), $rtoi(im < 0 ? im - 0.5 : im + 0.5),
               SYM_CLOCKS - 2);
  endtask

  integer k;
  real err;
  real w0, sum_err, sum_sq, rms, theory, freq_hz, want_hz, rate_want, rate_seen;
  logic [21:0] costas_k1, costas_k2, costas_k3, costas_kf;

  initial begin
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (loads_seen != 0 || busy) begin
      $display("TEST FAILED: sctc_costas: activity before the first symbol");
      $fatal(1, "idle");
    end

    // random symbols against the model
    for (k = 0; k < RANDOM_SYMBOLS; k++) begin
      if (k == 0 || $urandom_range(0, 40) == 0) begin
        cfg_load = 1'b1;
        cfg_qpsk = $urandom_range(0, 1);
        coef_k1  = random_coef();
        coef_k2  = random_coef();
        coef_k3  = random_coef();
        coef_fll = random_coef();
      end else if ($urandom_range(0, 20) == 0) begin
        // new gains without cfg_load must not be taken
        coef_k1  = random_coef();
        coef_fll = random_coef();
      end
      if ($urandom_range(0, 30) == 0) fll_en = !fll_en;
      hold = ($urandom_range(0, 25) == 0);
      amp_recip = (1 << 23) + $urandom_range(0, (1 << 23) - 1);
      amp_norm = ($urandom_range(0, 9) == 0) ? $urandom_range(18, 31) : $urandom_range(0, 17);
      if ($urandom_range(0, 150) == 0) pulse_preset({$urandom(), 8'($urandom())});
      if ($urandom_range(0, 400) == 0) pulse_clear();
      run_symbol(random_rail(), random_rail(), $urandom_range(33, 45));
      if (k == RANDOM_SYMBOLS / 2) begin
        // preset in mid-update abandons the update
        @(negedge clk);
        symbol = 1'b1;
        sym_i  = 1000;
        sym_q  = 1000;
        @(negedge clk);
        symbol = 1'b0;
        repeat (12) @(negedge clk);
        pulse_preset(40'h00_1234_5678);
        repeat (30) @(negedge clk);
        // reset in mid-stream
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        model_reset();
        check_status("reset");
        cfg_load = 1'b1;
      end
    end
    // full gains drive f and the word to their limits, both ways
    cfg_load = 1'b1;
    cfg_qpsk = 1'b0;
    coef_k1 = 22'h00ffff;
    coef_k2 = 22'h00ffff;
    coef_k3 = 22'h00ffff;
    fll_en = 1'b0;
    hold = 1'b0;
    amp_recip = 25'h1ffffff;
    amp_norm = 5'd17;
    for (k = 0; k < 8; k++) run_symbol(100000, 100000, 40);
    for (k = 0; k < 16; k++) run_symbol(100000, -100000, 40);
    // the FLL error is below 2^22 by construction, so it is only counted
    $display("saturations of the error, FLL error, word, f and r: %0d %0d %0d %0d %0d",
             sat_kind[0], sat_kind[1], sat_kind[2], sat_kind[3], sat_kind[4]);
    if (sat_kind[0] == 0 || sat_kind[2] == 0 || sat_kind[3] == 0 || sat_kind[4] == 0) begin
      $display("TEST FAILED: sctc_costas: a saturation was not provoked");
      errors++;
    end
    $display("random symbols done, %0d saturation events, %0d errors", sats_seen, errors);

    // closed loop at 1 Msym/s, third order at B_L 0.5% of the symbol rate
    w0 = BL / 0.7845;
    costas_k1 = coef_of(2.4 * w0 / KN);
    costas_k2 = coef_of(1.1 * w0 * w0 / RS / KN);
    costas_k3 = coef_of(w0 * w0 * w0 / (RS * RS) / KN);
    costas_kf = coef_of(RS / (64.0 * KN));
    $display("coefficients K1 %h K2 %h K3 %h FLL %h", costas_k1, costas_k2, costas_k3, costas_kf);
    pulse_clear();
    cfg_load = 1'b1;
    cfg_qpsk = 1'b0;
    coef_k1 = costas_k1;
    coef_k2 = costas_k2;
    coef_k3 = costas_k3;
    coef_fll = costas_kf;
    hold = 1'b0;
    fll_en = 1'b1;
    set_amplitude(AMPLITUDE);
    pulse_preset(40'd0);
    for (k = 0; k < FLL_SYMBOLS; k++) carrier_symbol(1'b0, 0.0, err);
    freq_hz = $signed(loop_freq) / WORD_PER_HZ;
    want_hz = START_HZ + RAMP_HZ_S * cycles / CLOCK_HZ;
    $display("FLL: %.2f Hz against %.2f Hz", freq_hz, want_hz);
    if (freq_hz - want_hz > FLL_TOL_HZ || want_hz - freq_hz > FLL_TOL_HZ) begin
      $display("TEST FAILED: sctc_costas: FLL pull-in off by %.2f Hz", freq_hz - want_hz);
      errors++;
    end

    fll_en = 1'b0;
    sum_err = 0.0;
    rate_seen = 0.0;
    for (k = 0; k < SETTLE_SYMBOLS; k++) begin
      carrier_symbol(1'b0, 0.0, err);
      if (k >= SETTLE_SYMBOLS - STILL_SYMBOLS) begin
        sum_err += err;
        rate_seen += $signed(loop_rate) / 65536.0;
      end
    end
    rate_seen = rate_seen / STILL_SYMBOLS;
    rate_want = RAMP_HZ_S * WORD_PER_HZ / RS;
    $display("Costas: mean phase error %.4f mrad, mean rate %.2f against %.2f words per symbol",
             1.0e3 * sum_err / STILL_SYMBOLS, rate_seen, rate_want);
    if (sum_err / STILL_SYMBOLS > STILL_TOL || sum_err / STILL_SYMBOLS < -STILL_TOL) begin
      $display("TEST FAILED: sctc_costas: steady phase error under the ramp");
      errors++;
    end
    if (rate_seen < rate_want * (1.0 - RATE_TOL) || rate_seen > rate_want * (1.0 + RATE_TOL)) begin
      $display("TEST FAILED: sctc_costas: rate integrator off the ramp");
      errors++;
    end

    sum_err = 0.0;
    sum_sq  = 0.0;
    for (k = 0; k < NOISE_SYMBOLS; k++) begin
      carrier_symbol(1'b0, NOISE_RMS, err);
      sum_err += err;
      sum_sq += err * err;
    end
    rms = $sqrt(sum_sq / NOISE_SYMBOLS);
    theory = $sqrt(2.0 * BL / RS * (NOISE_RMS / AMPLITUDE) ** 2);
    $display("jitter %.3f mrad RMS against %.3f mrad, mean %.3f mrad", 1.0e3 * rms, 1.0e3 * theory,
             1.0e3 * sum_err / NOISE_SYMBOLS);
    if (rms < JITTER_LO * theory || rms > JITTER_HI * theory) begin
      $display("TEST FAILED: sctc_costas: phase jitter off linear theory");
      errors++;
    end

    // QPSK from a fresh hand-over, without noise
    pulse_clear();
    cfg_load = 1'b1;
    cfg_qpsk = 1'b1;
    fll_en   = 1'b1;
    pulse_preset(40'd0);
    want_hz = START_HZ + RAMP_HZ_S * cycles / CLOCK_HZ;
    $display("QPSK hand-over %.2f Hz off", want_hz);
    for (k = 0; k < FLL_SYMBOLS; k++) carrier_symbol(1'b1, 0.0, err);
    freq_hz = $signed(loop_freq) / WORD_PER_HZ;
    want_hz = START_HZ + RAMP_HZ_S * cycles / CLOCK_HZ;
    $display("QPSK FLL: %.2f Hz against %.2f Hz", freq_hz, want_hz);
    if (freq_hz - want_hz > FLL_TOL_HZ || want_hz - freq_hz > FLL_TOL_HZ) begin
      $display("TEST FAILED: sctc_costas: QPSK FLL pull-in off by %.2f Hz", freq_hz - want_hz);
      errors++;
    end
    fll_en  = 1'b0;
    sum_err = 0.0;
    for (k = 0; k < SETTLE_SYMBOLS; k++) begin
      carrier_symbol(1'b1, 0.0, err);
      if (k >= SETTLE_SYMBOLS - STILL_SYMBOLS) sum_err += err;
    end
    $display("QPSK Costas: mean phase error %.4f mrad", 1.0e3 * sum_err / STILL_SYMBOLS);
    if (sum_err / STILL_SYMBOLS > STILL_TOL || sum_err / STILL_SYMBOLS < -STILL_TOL) begin
      $display("TEST FAILED: sctc_costas: QPSK steady phase error under the ramp");
      errors++;
    end

    if (errors != 0) begin
      $display("TEST FAILED: sctc_costas: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED: sctc_costas");
    $finish;
  end

endmodule
