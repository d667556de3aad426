// rbx_sctc_lock against an integer model, with lock and Eb/N0 statistics
module tb_sctc_lock;

  `include "rbx_sctc_defs.vh"

  localparam integer W = RBX_SCTC_FILT_W;
  localparam integer WATCHDOG = 3000000;
  localparam real TWO_PI = 6.283185307179586;
  // recommended settings
  localparam [15:0] REC_THR = 16'h8000;
  localparam [3:0] REC_WIN_BPSK = 4'd5;
  localparam [3:0] REC_WIN_QPSK = 4'd7;
  localparam [7:0] REC_CNT = 8'd4;
  localparam [7:0] REC_LOSS = 8'd4;
  // noise alone: windows per modulation, and the largest share of passing windows accepted
  localparam integer NOISE_WINDOWS_BPSK = 400;
  localparam integer NOISE_WINDOWS_QPSK = 200;
  localparam real NOISE_PASS_MAX = 0.01;
  // Eb/N0: 4 windows of 1024 bits a point, mean within 0.3 dB of the true value
  localparam integer EBN0_WINDOWS = 4;
  localparam real EBN0_TOL = 0.3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // settings
  reg enable = 1'b0;
  reg restart = 1'b0;
  reg qpsk = 1'b0;
  reg [15:0] lock_thr = REC_THR;
  reg [3:0] lock_win = REC_WIN_BPSK;
  reg [3:0] ebn0_win = 4'd4;
  reg [7:0] lock_cnt = REC_CNT;
  reg [7:0] loss_cnt = REC_LOSS;
  reg [3:0] amp_shift = 4'd4;
  reg [15:0] lock_floor = 16'd0;
  reg [23:0] amp_floor = 24'd0;

  // stimulus, driven by one process so that every sample clock is known
  reg in_valid = 1'b0;
  reg [W-1:0] in_i = '0;
  reg [W-1:0] in_q = '0;
  reg in_symbol = 1'b0;
  reg agc_valid = 1'b0;
  reg [15:0] agc_i = '0;
  reg [15:0] agc_q = '0;

  wire sym_lock;
  wire pass;
  wire evt_lock;
  wire evt_loss;
  wire evt_sat;
  wire [7:0] pass_run;
  wire [7:0] fail_run;
  wire [31:0] lock_metric;
  wire [23:0] amplitude;
  wire [15:0] ebn0;
  wire ebn0_valid;
  wire [31:0] symbols;
  wire [31:0] bits;
  wire soft_valid;
  wire [5:0] soft_bit;

  rbx_sctc_lock dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .restart    (restart),
      .qpsk       (qpsk),
      .in_valid   (in_valid),
      .in_i       (in_i),
      .in_q       (in_q),
      .in_symbol  (in_symbol),
      .agc_valid  (agc_valid),
      .agc_i      (agc_i),
      .agc_q      (agc_q),
      .lock_thr   (lock_thr),
      .lock_win   (lock_win),
      .ebn0_win   (ebn0_win),
      .lock_cnt   (lock_cnt),
      .loss_cnt   (loss_cnt),
      .amp_shift  (amp_shift),
      .lock_floor (lock_floor),
      .amp_floor  (amp_floor),
      .sym_lock   (sym_lock),
      .pass       (pass),
      .evt_lock   (evt_lock),
      .evt_loss   (evt_loss),
      .evt_sat    (evt_sat),
      .pass_run   (pass_run),
      .fail_run   (fail_run),
      .lock_metric(lock_metric),
      .amplitude  (amplitude),
      .ebn0       (ebn0),
      .ebn0_valid (ebn0_valid),
      .symbols    (symbols),
      .bits       (bits),
      .soft_valid (soft_valid),
      .soft_bit   (soft_bit)
  );

  integer errors = 0;
  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR at %0t: %s", $time, what);
  endtask

  // random numbers, the same in every simulator
  int unsigned rand_state = 32'h2468ace1;
  real gauss_spare;
  bit gauss_has = 1'b0;

  function automatic int unsigned next_rand();
    rand_state = rand_state * 1664525 + 1013904223;
    next_rand  = rand_state;
  endfunction

  function automatic real uniform();
    uniform = (real'(next_rand() >> 8) + 0.5) / 16777216.0;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    real r;
    if (gauss_has) begin
      gauss_has = 1'b0;
      return gauss_spare;
    end
    u1 = uniform();
    u2 = uniform();
    r = $sqrt(-2.0 * $ln(u1));
    gauss_spare = r * $sin(TWO_PI * u2);
    gauss_has = 1'b1;
    return r * $cos(TWO_PI * u2);
  endfunction

  function automatic longint clip18(input real x);
    longint v;
    v = longint'($floor(x + 0.5));
    if (v > 131071) v = 131071;
    if (v < -131072) v = -131072;
    return v;
  endfunction

  // Driver. The AGC stream has a sample on every clock that is 0 mod 8, symbols start on clocks
  // that are 2 mod 8 and clears (restart, enable) fall on clocks that are 4 mod 8, so every AGC
  // sample lies at least 4 clocks from the rule that assigns it to a window.
  longint tick = 0;
  real agc_sigma = 800.0;
  int req_kind = 0;
  longint req_i;
  longint req_q;
  bit req_value;
  longint ack_time;
  longint pwr_t[$];
  longint pwr_term[$];
  longint clear_time = 0;

  function automatic longint round_even(input longint value, input int shift);
    longint quo;
    longint rest;
    longint half;
    if (shift == 0) return value;
    quo  = value >>> shift;
    rest = value - (quo <<< shift);
    half = longint'(1) <<< (shift - 1);
    if (rest > half || (rest == half && quo[0])) quo = quo + 1;
    return quo;
  endfunction

  always @(posedge clk) begin
    tick = tick + 1;
    // values set now are sampled at clock tick + 1
    agc_valid <= 1'b0;
    in_valid  <= 1'b0;
    in_symbol <= 1'b0;
    if ((tick + 1) % 8 == 0) begin
      longint vi;
      longint vq;
      vi = longint'($floor(agc_sigma * gauss() + 0.5));
      vq = longint'($floor(agc_sigma * gauss() + 0.5));
      if (vi > 32767) vi = 32767;
      if (vi < -32768) vi = -32768;
      if (vq > 32767) vq = 32767;
      if (vq < -32768) vq = -32768;
      agc_valid <= 1'b1;
      agc_i <= vi[15:0];
      agc_q <= vq[15:0];
      pwr_t.push_back(tick + 1);
      pwr_term.push_back(round_even(vi * vi + vq * vq, RBX_SCTC_POWER_DROP));
    end
    if (req_kind == 1 && (tick + 1) % 8 == 2) begin
      in_valid <= 1'b1;
      in_symbol <= 1'b1;
      in_i <= req_i[W-1:0];
      in_q <= req_q[W-1:0];
      ack_time = tick + 1;
      req_kind = 0;
    end else if (req_kind == 2 && (tick + 1) % 8 == 4) begin
      restart <= req_value;
      ack_time = tick + 1;
      if (req_value) clear_time = tick + 1;
      req_kind = 0;
    end else if (req_kind == 3 && (tick + 1) % 8 == 4) begin
      enable <= req_value;
      ack_time   = tick + 1;
      clear_time = tick + 1;
      req_kind   = 0;
    end else if (req_kind == 4) begin
      // a flagged mid point, which the unit must ignore
      in_valid <= 1'b1;
      in_symbol <= 1'b0;
      in_i <= req_i[W-1:0];
      in_q <= req_q[W-1:0];
      req_kind = 0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // model, from the numerics section
  longint m_amp;
  bit m_load;
  longint m_lhs;
  longint m_rhs;
  longint m_count;
  longint m_s1;
  longint m_s2;
  longint m_bits;
  bit m_lock;
  bit m_pass;
  int m_pass_run;
  int m_fail_run;
  longint m_metric;
  longint m_symbols;
  longint m_bits_out;
  int m_gains;
  int m_losses;
  bit m_ebn0_valid;
  longint exp_soft[$];
  longint exp_ebn0[$];
  int win_closed;
  int win_passed;
  int ebn0_windows;

  task automatic model_reset(input bit keep_ebn0);
    m_amp = 0;
    m_load = 1;
    m_lhs = 0;
    m_rhs = 0;
    m_count = 0;
    m_s1 = 0;
    m_s2 = 0;
    m_bits = 0;
    m_lock = 0;
    m_pass = 0;
    m_pass_run = 0;
    m_fail_run = 0;
    if (!keep_ebn0) begin
      m_metric = 0;
      m_symbols = 0;
      m_bits_out = 0;
      m_ebn0_valid = 0;
    end
  endtask

  function automatic longint iabs(input longint v);
    return v < 0 ? -v : v;
  endfunction

  function automatic int clamp_win(input int v);
    return v < 4 ? 4 : (v > 12 ? 12 : v);
  endfunction

  function automatic longint soft_code(input longint rail, input longint den);
    longint num;
    longint q;
    longint rest;
    longint m;
    num  = iabs(rail) << 9;
    q    = num / den;
    rest = num % den;
    m    = q;
    if (2 * rest > den || (2 * rest == den && q[0])) m = q + 1;
    if (m > 31) m = 31;
    if (m == 0) m = 1;
    return rail < 0 ? -m : m;
  endfunction

  function automatic int log_frac(input int index);
    return int'($floor(1024.0 * $ln(1.0 + (real'(index) + 0.5) / 256.0) / $ln(2.0) + 0.5));
  endfunction

  // base-2 log of a 60-bit word as the unit forms it, exponent and 10 fraction bits
  function automatic longint log_word(input logic [59:0] x);
    int e;
    e = 59;
    while (!x[59] && e > 0) begin
      x = x << 1;
      e--;
    end
    return longint'(e) * 1024 + longint'(log_frac(int'(x[58:51])));
  endfunction

  function automatic longint ebn0_word(input longint s1, input longint s2, input int e);
    logic [127:0] sig;
    logic [127:0] noise;
    longint diff;
    sig   = 128'(s1) * 128'(s1);
    noise = (128'(s2) << e) - sig;
    if (sig == 0 || noise == 0) return 32767;
    diff = log_word(sig[59:0]) - log_word(noise[59:0]) - 1024;
    return round_even(diff * 771, 10);
  endfunction

  function automatic int bit_length(input longint v);
    int n;
    n = 0;
    while (v > 0) begin
      v = v >> 1;
      n++;
    end
    return n;
  endfunction

  // one symbol, closing at clock close_time
  task automatic model_symbol(input longint si, input longint sq, input longint close_time);
    longint x;
    longint den;
    longint i2;
    longint q2;
    longint s;
    longint u;
    int w;
    int e;
    m_symbols++;
    // amplitude
    x = qpsk ? (iabs(si) + iabs(sq)) << 5 : iabs(si) << 6;
    if (m_load) begin
      m_amp  = x;
      m_load = 0;
    end else begin
      m_amp = m_amp + round_even(x - m_amp, int'(amp_shift));
    end
    // soft bits
    den = amp_floor < 64 ? 64 : amp_floor;
    if (m_amp > den) den = m_amp;
    exp_soft.push_back(soft_code(si, den));
    if (qpsk) exp_soft.push_back(soft_code(sq, den));
    // window terms
    i2 = si * si;
    q2 = sq * sq;
    s  = i2 + q2;
    u  = i2 - q2;
    if (!qpsk) begin
      m_lhs += u;
      m_rhs += s;
    end else begin
      longint qs;
      longint qu;
      qs = round_even(s, RBX_SCTC_QUAD_DROP);
      qu = round_even(u, RBX_SCTC_QUAD_DROP);
      m_lhs += qs * qs - 2 * qu * qu;
      m_rhs += qs * qs;
    end
    m_s1 += qpsk ? iabs(si) + iabs(sq) : iabs(si);
    m_s2 += qpsk ? i2 + q2 : i2;
    // Eb/N0 window
    e = clamp_win(int'(ebn0_win));
    m_bits += qpsk ? 2 : 1;
    if (m_bits >= (longint'(1) << e)) begin
      exp_ebn0.push_back(ebn0_word(m_s1, m_s2, e));
      m_s1   = 0;
      m_s2   = 0;
      m_bits = 0;
    end
    // lock window
    w = clamp_win(int'(lock_win));
    if (m_count >= (longint'(1) << w) - 1) begin
      longint lhs_m;
      longint rhs_m;
      longint power;
      longint pw;
      logic [127:0] left;
      logic [127:0] right;
      bit coh;
      bit floor_ok;
      int sh;
      power = 0;
      while (pwr_t.size() > 0 && pwr_t[0] + 4 <= close_time) begin
        if (pwr_t[0] > clear_time) power += pwr_term[0];
        void'(pwr_t.pop_front());
        void'(pwr_term.pop_front());
      end
      lhs_m = round_even(m_lhs, w + RBX_SCTC_MEAN_DROP);
      rhs_m = round_even(m_rhs, w + RBX_SCTC_MEAN_DROP);
      pw = round_even(power, w);
      if (pw > (longint'(1) << 33) - 1) pw = (longint'(1) << 33) - 1;
      coh = (lhs_m * 65536) >= longint'(lock_thr) * rhs_m;
      left = 128'(m_amp) * 128'(m_amp) * (qpsk ? 2 : 1);
      right = 128'(lock_floor) * 128'(pw) * 65536;
      floor_ok = (lock_floor == 0) || (left > right);
      m_pass = coh && floor_ok;
      sh = bit_length(rhs_m) - 14;
      if (sh < 0) sh = 0;
      m_metric = (round_even(rhs_m, sh) << 16) | (round_even(lhs_m, sh) & 64'hffff);
      win_closed++;
      if (m_pass) win_passed++;
      if (m_pass) begin
        m_fail_run = 0;
        if (!m_lock && m_pass_run + 1 >= lock_cnt) begin
          m_lock = 1;
          m_gains++;
          m_pass_run = 0;
        end else if (!m_lock) m_pass_run++;
      end else begin
        m_pass_run = 0;
        if (m_lock && m_fail_run + 1 >= loss_cnt) begin
          m_lock = 0;
          m_losses++;
          m_fail_run = 0;
        end else if (m_lock) m_fail_run++;
      end
      m_count = 0;
      m_lhs   = 0;
      m_rhs   = 0;
    end else begin
      m_count++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // monitors
  int dut_gains = 0;
  int dut_losses = 0;
  int soft_seen = 0;
  longint last_soft = 0;
  real ebn0_seen[$];

  always @(posedge clk) begin
    if (rst_n && evt_lock) dut_gains++;
    if (rst_n && evt_loss) dut_losses++;
    if (rst_n && soft_valid) begin
      soft_seen++;
      last_soft = $signed(soft_bit);
      if (exp_soft.size() == 0) begin
        fail($sformatf("soft bit %0d with none expected", $signed(soft_bit)));
      end else begin
        longint e;
        e = exp_soft.pop_front();
        if ($signed(soft_bit) != e)
          fail($sformatf("soft bit %0d, model %0d", $signed(soft_bit), e));
      end
    end
  end

  reg ebn0_fin_d = 1'b0;
  always @(posedge clk) begin
    ebn0_fin_d <= dut.u_ebn0.ebn0_fin_q[2] & enable;
    if (ebn0_fin_d) begin
      if (exp_ebn0.size() == 0) begin
        fail("Eb/N0 word with none expected");
      end else begin
        longint e;
        e = exp_ebn0.pop_front();
        if ($signed(ebn0) != e) fail($sformatf("Eb/N0 %0d, model %0d", $signed(ebn0), e));
        if (!ebn0_valid) fail("Eb/N0 not valid after a window");
        ebn0_seen.push_back(real'($signed(ebn0)) / 256.0);
      end
    end
  end

  // symbol strobes must be at least 40 clocks apart
  longint last_strobe = -100;
  always @(posedge clk) begin
    if (!rst_n || !enable) begin
      last_strobe = -100;
    end else if (in_valid && in_symbol) begin
      if (tick - last_strobe < 40) fail("symbol strobes closer than 40 clocks");
      last_strobe = tick;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // sequences
  task automatic check_state(input string tag);
    if (amplitude != m_amp[23:0])
      fail($sformatf("%s: amplitude %0d, model %0d", tag, amplitude, m_amp));
    if (sym_lock != m_lock) fail($sformatf("%s: lock %0d, model %0d", tag, sym_lock, m_lock));
    if (pass != m_pass) fail($sformatf("%s: pass %0d, model %0d", tag, pass, m_pass));
    if (pass_run != m_pass_run[7:0])
      fail($sformatf("%s: pass run %0d, model %0d", tag, pass_run, m_pass_run));
    if (fail_run != m_fail_run[7:0])
      fail($sformatf("%s: fail run %0d, model %0d", tag, fail_run, m_fail_run));
    if (lock_metric != m_metric[31:0]) begin
      fail($sformatf("%s: metric %08x, model %08x", tag, lock_metric, m_metric[31:0]));
    end
    if (dut_gains != m_gains || dut_losses != m_losses) begin
      fail($sformatf(
           "%s: lock events %0d/%0d, model %0d/%0d", tag, dut_gains, dut_losses, m_gains, m_losses
           ));
    end
    if (symbols != m_symbols[31:0])
      fail($sformatf("%s: symbols %0d, model %0d", tag, symbols, m_symbols));
    if (bits != m_bits_out[31:0]) fail($sformatf("%s: bits %0d, model %0d", tag, bits, m_bits_out));
  endtask

  task automatic send(input longint si, input longint sq);
    bit was_locked;
    req_i = si;
    req_q = sq;
    req_kind = 1;
    wait (req_kind == 0);
    was_locked = m_lock;
    // the window takes the AGC samples up to its close, 14 clocks after the strobe
    repeat (16) @(posedge clk);
    model_symbol(si, sq, ack_time + 14);
    // bits count while lock is high when the soft bit leaves, that is after this window's decision
    if (m_lock) m_bits_out += qpsk ? 2 : 1;
    repeat (20 + (next_rand() % 16)) @(posedge clk);
    // a mid point between symbols, which the unit ignores
    req_i = 5;
    req_q = -5;
    req_kind = 4;
    wait (req_kind == 0);
    @(posedge clk);
    check_state("symbol");
  endtask

  task automatic set_enable(input bit value);
    // let a running Eb/N0 word finish first
    if (!value) repeat (150) @(posedge clk);
    req_value = value;
    req_kind  = 3;
    wait (req_kind == 0);
    @(posedge clk);
    if (!value) model_reset(0);
  endtask

  task automatic pulse_restart();
    req_value = 1;
    req_kind  = 2;
    wait (req_kind == 0);
    @(posedge clk);
    req_value = 0;
    req_kind  = 2;
    wait (req_kind == 0);
    @(posedge clk);
    model_reset(1);
  endtask

  function automatic longint rand18();
    longint v;
    v = longint'(next_rand() % 262144) - 131072;
    case (next_rand() % 8)
      0: v = 131071;
      1: v = -131072;
      default: ;
    endcase
    return v;
  endfunction

  // noise-free symbol of amplitude a per rail, optionally with Gaussian noise of sigma per rail
  task automatic send_data(input real a, input real sigma);
    real di;
    real dq;
    di = (next_rand() & 1) ? a : -a;
    dq = qpsk ? ((next_rand() & 1) ? a : -a) : 0.0;
    send(clip18(di + sigma * gauss()), clip18(dq + sigma * gauss()));
  endtask

  task automatic start_run(input bit mod, input [3:0] win, input [3:0] ewin);
    set_enable(0);
    qpsk = mod;
    lock_win = win;
    ebn0_win = ewin;
    set_enable(1);
  endtask

  int  passed_before;
  int  closed_before;
  real mean_ebn0;
  int  first_lock_window;
  int  gains_before;
  int  losses_before;
  int  rec_len;

  initial begin
    model_reset(0);
    m_gains  = 0;
    m_losses = 0;
    repeat (5) @(posedge clk);
    if (soft_valid || sym_lock || amplitude != 0 || ebn0_valid || symbols != 0)
      fail("outputs not clear after reset");
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // random full-range symbols, both modulations, settings varied
    for (int mod = 0; mod < 2; mod++) begin
      start_run(mod[0], 4'd2, 4'd3);
      amp_shift = 4'd3;
      amp_floor = 24'd5000;
      lock_thr  = 16'h0100;
      lock_cnt  = 8'd2;
      loss_cnt  = 8'd0;
      for (int n = 0; n < 500; n++) begin
        if (n == 250) begin
          lock_win   = 4'd5;
          ebn0_win   = 4'd13;
          amp_shift  = 4'd15;
          lock_floor = 16'd300;
          amp_floor  = 24'd0;
        end
        send(rand18(), rand18());
      end
    end
    // windows of full-scale corners, where the means reach their largest values
    for (int mod = 0; mod < 2; mod++) begin
      start_run(mod[0], 4'd4, 4'd4);
      lock_floor = 16'd0;
      for (int n = 0; n < 48; n++) send(n < 32 ? -131072 : 131071, n < 16 || n >= 32 ? -131072 : 0);
    end
    $display("random symbols: %0d soft bits, %0d windows, %0d passed", soft_seen, win_closed,
             win_passed);

    // noise-free streams lock within LOCK_CNT windows and lose lock after LOSS_CNT failing ones
    lock_thr   = REC_THR;
    lock_cnt   = REC_CNT;
    loss_cnt   = REC_LOSS;
    lock_floor = 16'd256;
    amp_shift  = 4'd4;
    for (int mod = 0; mod < 2; mod++) begin
      rec_len = mod ? 128 : 32;
      start_run(mod[0], mod ? REC_WIN_QPSK : REC_WIN_BPSK, 4'd6);
      closed_before = win_closed;
      first_lock_window = -1;
      losses_before = m_losses;
      for (int n = 0; n < rec_len * 6; n++) begin
        send_data(20000.0, 0.0);
        if (sym_lock && first_lock_window < 0) first_lock_window = win_closed - closed_before;
      end
      $display("%s noise-free: lock after %0d windows", mod ? "QPSK" : "BPSK", first_lock_window);
      if (first_lock_window != REC_CNT) fail("noise-free stream not locked in LOCK_CNT windows");
      // a quadrature stream fails the BPSK test, a stream on the axes fails the QPSK test
      for (int n = 0; n < rec_len * 5; n++) begin
        if (mod == 0) send((next_rand() & 1) ? 0 : 0, (next_rand() & 1) ? 20000 : -20000);
        else send((next_rand() & 1) ? 28000 : -28000, 0);
      end
      if (sym_lock || m_losses != losses_before + 1)
        fail("lock not lost after LOSS_CNT failing windows");
      // relock, then a restart drops lock without a loss event
      for (int n = 0; n < rec_len * 4; n++) send_data(20000.0, 0.0);
      if (!sym_lock) fail("no relock");
      pulse_restart();
      if (sym_lock || dut_losses != m_losses) fail("restart did not drop lock quietly");
      for (int n = 0; n < rec_len * 2; n++) send_data(20000.0, 0.0);
      // amplitude far below the floor: the coherence test passes and the floor fails
      agc_sigma = 8000.0;
      pulse_restart();
      for (int n = 0; n < rec_len * 6; n++) send_data(200.0, 0.0);
      if (sym_lock || pass) fail("a window below the amplitude floor passed");
      agc_sigma = 800.0;
      for (int n = 0; n < rec_len * 2; n++) send_data(20000.0, 0.0);
    end

    // soft-bit codes for known amplitudes: A = 16000 held by the largest filter shift
    start_run(0, REC_WIN_BPSK, 4'd6);
    amp_shift = 4'd15;
    send(16000, 0);
    begin
      static
      longint
      rails[10] = '{16000, -16000, 8000, 1000, 999, -30000, 62000, 63000, 131071, -131072};
      static longint codes[10] = '{8, -8, 4, 1, 1, -15, 31, 31, 31, -31};
      for (int n = 0; n < 10; n++) begin
        pulse_restart();
        send(16000, 0);
        send(rails[n], 0);
        if (last_soft != codes[n]) begin
          fail($sformatf(
               "soft bit %0d for %0d at A = 16000, expected %0d", last_soft, rails[n], codes[n]));
        end
      end
    end
    amp_shift = 4'd4;

    // reset in mid-stream
    send_data(20000.0, 0.0);
    req_i = 1;
    req_q = 1;
    req_kind = 1;
    wait (req_kind == 0);
    repeat (3) @(posedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    if (soft_valid || sym_lock || amplitude != 0 || ebn0_valid || symbols != 0 || lock_metric != 0) begin
      fail("outputs not clear in reset");
    end
    set_enable(0);
    exp_soft.delete();
    exp_ebn0.delete();
    dut_gains = m_gains;
    dut_losses = m_losses;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    set_enable(1);
    for (int n = 0; n < 32 * 5; n++) send_data(20000.0, 0.0);
    if (!sym_lock) fail("no lock after reset");

    // noise alone at the recommended settings, floor off
    lock_floor   = 16'd0;
    gains_before = m_gains;
    for (int mod = 0; mod < 2; mod++) begin
      start_run(mod[0], mod ? REC_WIN_QPSK : REC_WIN_BPSK, 4'd10);
      closed_before = win_closed;
      passed_before = win_passed;
      for (int n = 0; n < (mod ? NOISE_WINDOWS_QPSK * 128 : NOISE_WINDOWS_BPSK * 32); n++) begin
        send_data(0.0, 4000.0);
      end
      $display("%s noise alone: %0d of %0d windows passed, lock events %0d", mod ? "QPSK" : "BPSK",
               win_passed - passed_before, win_closed - closed_before, m_gains - gains_before);
      if (sym_lock || dut_gains != m_gains) fail("noise alone declared lock");
      if (real'(win_passed - passed_before) > NOISE_PASS_MAX * real'(win_closed - closed_before)) begin
        fail("noise alone passed too many windows");
      end
    end
    if (m_gains != gains_before) fail("lock declared on noise alone");

    // Eb/N0 at 6.8 and 12 dB, per rail Eb/N0 = a^2 / (2 sigma^2)
    for (int mod = 0; mod < 2; mod++) begin
      for (int p = 0; p < 2; p++) begin
        real snr_db;
        real sigma;
        snr_db = p ? 12.0 : 6.8;
        sigma  = 16000.0 / $sqrt(2.0 * $pow(10.0, snr_db / 10.0));
        start_run(mod[0], mod ? REC_WIN_QPSK : REC_WIN_BPSK, 4'd10);
        ebn0_seen.delete();
        closed_before = win_closed;
        passed_before = win_passed;
        for (int n = 0; n < EBN0_WINDOWS * 1024 / (mod ? 2 : 1); n++) send_data(16000.0, sigma);
        repeat (200) @(posedge clk);
        mean_ebn0 = 0.0;
        foreach (ebn0_seen[k]) mean_ebn0 += ebn0_seen[k];
        mean_ebn0 = mean_ebn0 / real'(ebn0_seen.size());
        $display("%s Eb/N0 %.1f dB: %0d windows, mean %.3f dB", mod ? "QPSK" : "BPSK", snr_db,
                 ebn0_seen.size(), mean_ebn0);
        $display("  lock windows passed: %0d of %0d", win_passed - passed_before,
                 win_closed - closed_before);
        if (ebn0_seen.size() != EBN0_WINDOWS) fail("Eb/N0 window count");
        if (mean_ebn0 > snr_db + EBN0_TOL || mean_ebn0 < snr_db - EBN0_TOL)
          fail("Eb/N0 estimate off");
        if (!sym_lock) fail($sformatf("no lock at %.1f dB", snr_db));
      end
    end

    repeat (100) @(posedge clk);
    if (exp_soft.size() != 0) fail($sformatf("%0d soft bits missing", exp_soft.size()));
    if (exp_ebn0.size() != 0) fail($sformatf("%0d Eb/N0 words missing", exp_ebn0.size()));
    $display("%0d soft bits, %0d windows checked, %0d clocks", soft_seen, win_closed, tick);
    if (errors != 0) begin
      $display("TEST FAILED: sctc_lock: %0d errors", errors);
      $fatal(1, "sctc_lock");
    end
    $display("TEST PASSED: sctc_lock");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: sctc_lock: watchdog after %0d clocks", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
