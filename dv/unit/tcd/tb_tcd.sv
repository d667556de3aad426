// rbx_tcd unit tests: CIC response, loop lock at several rates, stream, overflow, lock loss, commit, range,
// channel reset, a command that starts after the carrier or into a false bit lock
module tb_tcd;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_TCD_NCFG;
  localparam integer NSTAT = RBX_TCD_NSTAT;
  localparam real FCLK = 64.0e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam real WORD_PER_HZ = 17179.869184;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // channel reset state, as the flop of rbx_rx gives it, and the reset and reload that follow it
  reg hold = 1'b0;
  reg hold_last = 1'b0;
  always @(posedge clk) hold_last <= hold;

  string test_name;
  longint tick = 0;
  longint watchdog = 40000000;
  int match_slack = 0;
  initial void'($value$plusargs("watchdog=%d", watchdog));
  int errors = 0;

  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > watchdog) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", test_name, watchdog);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("TEST FAILED: %s: %s", test_name, what);
  endtask

  // register file stand-in
  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg cfg_pending = 1'b0;
  reg cfg_reload = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;

  // stream stand-ins
  reg wo_valid = 1'b0;
  reg [15:0] wo_q = '0;
  reg [39:0] cpll_freq = '0;
  reg cpll_lock = 1'b1;
  wire [7:0] tc_tdata;
  wire tc_tvalid;
  reg tc_tready = 1'b1;
  wire tc_bit;
  wire tc_clk;
  wire tc_lock;
  wire evt_lock;
  wire evt_loss;
  wire evt_fifo_ovf;
  wire evt_sat;

  rbx_tcd #(
      .NCFG (NCFG),
      .NSTAT(NSTAT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst_n(rst_n & ~hold),
      .hold(hold),
      .cfg_shadow(cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload(cfg_reload | (hold_last & ~hold)),
      .cfg_pending(cfg_pending),
      .cfg_ack(cfg_ack),
      .stat_data(stat_data),
      .wo_valid(wo_valid),
      .wo_q(wo_q),
      .cpll_freq(cpll_freq),
      .cpll_lock(cpll_lock),
      .tc_tdata(tc_tdata),
      .tc_tvalid(tc_tvalid),
      .tc_tready(tc_tready),
      .tc_bit(tc_bit),
      .tc_clk(tc_clk),
      .tc_lock(tc_lock),
      .evt_lock(evt_lock),
      .evt_loss(evt_loss),
      .evt_fifo_ovf(evt_fifo_ovf),
      .evt_sat(evt_sat)
  );

  function automatic [31:0] stat(input integer word);
    stat = stat_data[32*word+:32];
  endfunction

  // configuration helpers
  function automatic [31:0] coef(input real k);
    integer shift;
    real mant;
    begin
      shift = 0;
      mant  = k / 65536.0;
      while (mant < 32768.0 && shift < 63) begin
        shift = shift + 1;
        mant  = mant * 2.0;
      end
      if (mant > 65535.0) mant = 65535.0;
      coef = {10'd0, shift[5:0], 16'($rtoi(mant + 0.5))};
    end
  endfunction

  // second-order loop gains for a noise bandwidth bn and damping 0.707, for an update time t and a
  // detector gain in loop units per unit error of phase_per_word (loop units per word per update)
  task automatic loop_gains(input real bn, input real t, input real phase_per_word, output real k1,
                            output real k2);
    real wn;
    begin
      wn = 8.0 * 0.7071 * bn / (1.0 + 4.0 * 0.5);
      k1 = 2.0 * 0.7071 * wn * t / phase_per_word;
      k2 = (wn * t) * (wn * t) / phase_per_word;
    end
  endtask

  reg [32*NCFG-1:0] cfg_next;

  task automatic setup(input real sc_hz, input real bit_rate, input real costas_bn,
                       input real dttl_bn, input integer lock_win, input integer lock_cnt,
                       input integer loss_cnt, input integer ebn0_win);
    real t_costas;
    real t_sym;
    real k1;
    real k2;
    longint sc_word;
    longint sym_word;
    begin
      sc_word  = longint'($rtoi(sc_hz * WORD_PER_HZ + 0.5));
      sym_word = longint'($rtoi(bit_rate * WORD_PER_HZ + 0.5));
      t_sym    = 1.0 / bit_rate;
      t_costas = (t_sym < 1.024e-3) ? t_sym : 1.024e-3;
      cfg_next = '0;
      cfg_next[32*RBX_TCD_W_CTRL+:32] = 32'h1 | (32'(lock_cnt) << 8) | (32'(loss_cnt) << 16) |
          (32'd3 << 24);
      cfg_next[32*RBX_TCD_W_SC_FREQ_LO+:32] = sc_word[31:0];
      cfg_next[32*RBX_TCD_W_SC_FREQ_HI+:32] = {24'd0, sc_word[39:32]};
      cfg_next[32*RBX_TCD_W_SYM_FREQ_LO+:32] = sym_word[31:0];
      cfg_next[32*RBX_TCD_W_SYM_FREQ_HI+:32] = {24'd0, sym_word[39:32]};
      // Costas: radians of phase per word per update
      loop_gains(costas_bn, t_costas, TWO_PI * FCLK * t_costas / 1099511627776.0, k1, k2);
      cfg_next[32*RBX_TCD_W_COSTAS_K1+:32] = coef(k1);
      cfg_next[32*RBX_TCD_W_COSTAS_K2+:32] = coef(k2);
      // DTTL: symbols of phase per word per update
      loop_gains(dttl_bn, t_sym, FCLK * t_sym / 1099511627776.0, k1, k2);
      cfg_next[32*RBX_TCD_W_DTTL_K1+:32] = coef(k1);
      cfg_next[32*RBX_TCD_W_DTTL_K2+:32] = coef(k2);
      cfg_next[32*RBX_TCD_W_LOCK_THR+:32] = 32'h4000 | (32'(lock_win) << 16) | (32'(ebn0_win) << 20);
      cfg_next[32*RBX_TCD_W_AMP_FLOOR+:32] = 32'd64;
    end
  endtask

  bit ack_at_start;
  int starts_passed;

  task automatic commit(input integer limit, output integer waited);
    begin
      cfg_shadow  <= cfg_next;
      cfg_pending <= 1'b1;
      @(posedge clk);
      waited = 0;
      starts_passed = 0;
      while (!cfg_ack && waited < limit) begin
        if (dut.tcd_sym_start) starts_passed++;
        @(posedge clk);
        waited++;
      end
      if (!cfg_ack) fail("commit not acknowledged");
      ack_at_start = dut.tcd_sym_start;
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
      @(posedge clk);
    end
  endtask

  // uplink stand-in: Q of the wipe-off, A sin(m d sin(subcarrier phase)) plus noise at 8 Msps
  real sig_amp = 12000.0;
  real sig_index = 1.0;
  real sig_sc_hz = 16000.0;
  real sig_bit_rate = 1000.0;
  real sig_sigma = 0.0;
  real sig_sc_phase = 0.1;
  real sig_bit_phase = 0.37;
  int sig_on = 0;
  int sig_seed = 7;
  bit sig_pattern_alt = 1'b0;
  int unsigned sig_rand_state = 32'h1234567;
  bit sent_bits[$];
  bit sig_bit = 1'b1;
  int phase8 = 0;
  real gauss_spare;
  bit gauss_has = 1'b0;

  function automatic real uniform();
    sig_rand_state = sig_rand_state * 1664525 + 1013904223;
    uniform = (real'(sig_rand_state >> 8) + 0.5) / 16777216.0;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    real r;
    begin
      if (gauss_has) begin
        gauss_has = 1'b0;
        gauss = gauss_spare;
      end else begin
        u1 = uniform();
        u2 = uniform();
        r = $sqrt(-2.0 * $ln(u1));
        gauss_spare = r * $sin(TWO_PI * u2);
        gauss_has = 1'b1;
        gauss = r * $cos(TWO_PI * u2);
      end
    end
  endfunction

  // Eb/N0 of the subcarrier fundamental (amplitude 2 A J1(m)) against real noise at 8 Msps
  function automatic real bessel_j1(input real x);
    real term;
    real sum;
    begin
      sum  = 0.0;
      term = x / 2.0;
      for (int k = 0; k < 20; k++) begin
        sum  = sum + term;
        term = -term * (x / 2.0) * (x / 2.0) / real'((k + 1) * (k + 2));
      end
      bessel_j1 = sum;
    end
  endfunction

  // The noise at the wo_q port has a fixed RMS of noise_rms, as the gain control would hold it, and the
  // carrier amplitude follows from Eb/N0.
  real noise_rms = 6000.0;
  real rate_offset = 2.0e-5;
  initial if ($value$plusargs("rate_offset=%f", rate_offset)) $display("rate offset %g", rate_offset);

  task automatic set_ebn0(input real ebn0_db);
    real a_sc;
    begin
      sig_sigma = noise_rms;
      a_sc = sig_sigma * $sqrt(4.0 * sig_bit_rate * $pow(10.0, ebn0_db / 10.0) / 8.0e6);
      sig_amp = a_sc / (2.0 * bessel_j1(sig_index));
    end
  endtask

  real wo_value;
  real sc_step;
  real bit_step;

  always @(posedge clk) begin
    wo_valid <= 1'b0;
    phase8 <= (phase8 + 1) % 8;
    if (phase8 == 0) begin
      sc_step = sig_sc_hz / 8.0e6;
      bit_step = sig_bit_rate / 8.0e6;
      sig_sc_phase = sig_sc_phase + sc_step;
      sig_sc_phase = sig_sc_phase - $floor(sig_sc_phase);
      sig_bit_phase = sig_bit_phase + bit_step;
      if (sig_bit_phase >= 1.0) begin
        sig_bit_phase = sig_bit_phase - 1.0;
        if (sig_pattern_alt) sig_bit = ~sig_bit;
        else sig_bit = (uniform() < 0.5);
        sent_bits.push_back(sig_bit);
      end
      wo_value = 0.0;
      if (sig_on != 0) begin
        wo_value = sig_amp * $sin(sig_index * (sig_bit ? 1.0 : -1.0) * $sin(TWO_PI * sig_sc_phase));
      end
      if (sig_sigma > 0.0) wo_value = wo_value + sig_sigma * gauss();
      if (wo_value > 32767.0) wo_value = 32767.0;
      if (wo_value < -32768.0) wo_value = -32768.0;
      wo_q <= 16'($rtoi(wo_value + ((wo_value < 0.0) ? -0.5 : 0.5)));
      wo_valid <= 1'b1;
    end
  end

  // received bits: stream and serial
  bit stream_bits[$];
  bit serial_bits[$];
  int soft_sum = 0;
  int soft_count = 0;
  int ready_percent = 100;
  int unsigned ready_state = 32'h5A5A1;
  reg tc_clk_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tc_tvalid && tc_tready) begin
        stream_bits.push_back(!tc_tdata[5]);
        soft_sum += tc_tdata[5] ? 64 - int'(tc_tdata[5:0]) : int'(tc_tdata[5:0]);
        soft_count++;
      end
      if (tc_clk && !tc_clk_last) serial_bits.push_back(tc_bit);
    end
    tc_clk_last <= tc_clk;
    ready_state = ready_state * 1103515245 + 12345;
    tc_tready <= ((ready_state >> 8) % 100) < ready_percent;
  end

  // Find where a received run starts in the sent bits and count errors after it. The demodulator
  // may deliver the inverse of the data, so both polarities are tried on the first 64 bits (or
  // all of them, if fewer are checked).
  task automatic check_bits(input string what, ref bit got[$], input int skip, input int need,
                            output int bit_errors);
    int best_offset;
    int best_inv;
    int found;
    int mismatch;
    begin
      bit_errors = 0;
      found = 0;
      best_offset = 0;
      best_inv = 0;
      if (got.size() < skip + need) begin
        fail($sformatf("%s: %0d bits received, %0d needed", what, got.size(), skip + need));
        bit_errors = need;
      end else begin
        for (int off = 0; off + need <= sent_bits.size() + 8 && !found; off++) begin
          for (int inv = 0; inv < 2 && !found; inv++) begin
            mismatch = 0;
            for (int k = 0; k < ((need < 64) ? need : 64); k++) begin
              if (off + k >= sent_bits.size()) mismatch++;
              else if ((got[skip+k] ^ inv[0]) != sent_bits[off+k]) mismatch++;
            end
            if (mismatch <= match_slack) begin
              found = 1;
              best_offset = off;
              best_inv = inv;
            end
          end
        end
        if (!found) begin
          fail($sformatf("%s: received bits not found in the sent bits", what));
          bit_errors = need;
        end else begin
          for (int k = 0; k < need; k++) begin
            if (best_offset + k < sent_bits.size() &&
                ((got[skip+k] ^ best_inv[0]) != sent_bits[best_offset+k]))
              bit_errors++;
          end
          $display("%s: %s %0d bits from sent bit %0d, polarity %0d, %0d errors", test_name, what,
                   need, best_offset, best_inv, bit_errors);
        end
      end
    end
  endtask

  task automatic wait_clocks(input longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_lock(input longint limit, output longint took);
    begin
      took = 0;
      while (!tc_lock && took < limit) begin
        @(posedge clk);
        took++;
      end
    end
  endtask

  task automatic start_reset();
    begin
      rst_n = 1'b0;
      wait_clocks(5);
      @(negedge clk);
      rst_n = 1'b1;
      wait_clocks(3);
    end
  endtask

  // count events
  int n_lock = 0;
  int n_loss = 0;
  int n_ovf = 0;
  int n_sat = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_lock) n_lock++;
      if (evt_loss) n_loss++;
      if (evt_fifo_ovf) n_ovf++;
      if (evt_sat) n_sat++;
    end
  end

  // progress trace with +trace
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && tick % 200000 == 0) begin
      $display("%0d: sc %0d (%0.2f Hz) sym %0d amp %0d costas_amp %0d metric %0d lock %0d err %0d dttl_err %0d ebn0 %0d",
               tick, stat(RBX_TCD_S_SC_FREQ_LO),
               real'(stat(RBX_TCD_S_SC_FREQ_LO)) / WORD_PER_HZ - sig_sc_hz,
               stat(RBX_TCD_S_SYM_FREQ_LO), stat(RBX_TCD_S_AMPLITUDE), dut.tcd_costas_amp,
               $signed(stat(RBX_TCD_S_LOCK_METRIC)[19:0]), tc_lock, $signed(dut.u_costas.costas_err),
               $signed(dut.u_dttl.dttl_err), $signed(stat(RBX_TCD_S_EBN0)[15:0]));
      if (trace) $display("   dttl integ %0d  costas integ %0d  tau %0.3f", $signed(dut.u_dttl.dttl_integ) / 16777216,
                          $signed(dut.u_costas.costas_integ) / 16777216,
                          real'({dut.u_dttl.dttl_phase_hi_q, 20'd0}) / 1099511627776.0 - sig_bit_phase);
    end
  end

  real t_now;
  real t_sum = 0.0;
  real t_sq = 0.0;
  real d_sum = 0.0;
  real d_sq = 0.0;
  int d_n = 0;
  real c_sum = 0.0;
  real c_sq = 0.0;
  int c_n = 0;
  always @(posedge clk) begin
    if (trace && dut.u_dttl.dttl_update) begin
      t_now = real'({dut.u_dttl.dttl_phase_hi_q, 20'd0}) / 1099511627776.0 - sig_bit_phase;
      t_now = t_now - $floor(t_now + 0.5);
      t_sum += t_now;
      t_sq += t_now * t_now;
      d_sum += real'($signed(dut.u_dttl.dttl_err)) / 65536.0;
      d_sq += (real'($signed(dut.u_dttl.dttl_err)) / 65536.0) ** 2;
      d_n++;
    end
    if (trace && dut.u_costas.costas_update) begin
      c_sum += real'($signed(dut.u_costas.costas_err)) / 65536.0;
      c_sq += (real'($signed(dut.u_costas.costas_err)) / 65536.0) ** 2;
      c_n++;
    end
    if (trace && tick % 200000 == 100 && d_n > 0 && c_n > 0) begin
      $display("   dttl e mean %0.4f rms %0.4f n %0d   costas e mean %0.4f rms %0.4f n %0d  tau mean %0.4f std %0.4f", d_sum / d_n,
               $sqrt(d_sq / d_n), d_n, c_sum / c_n, $sqrt(c_sq / c_n), c_n, t_sum / d_n,
               $sqrt(t_sq / d_n - (t_sum / d_n) ** 2));
      t_sum = 0; t_sq = 0;
      d_sum = 0; d_sq = 0; d_n = 0; c_sum = 0; c_sq = 0; c_n = 0;
    end
  end

  always @(posedge clk) begin
    if (trace && dut.u_costas.costas_scaled_q && tick > 3000000 && tick < 3030000)
      $display("%0d costas I %0d Q %0d full %0d amp %0d sym_start_dist %0d", tick, $signed(dut.u_costas.costas_i_q),
               $signed(dut.u_costas.costas_q_q), dut.u_costas.costas_amp_update_q, dut.tcd_costas_amp, 0);
  end

  `include "tcd_cases.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tcd_unknown";
    start_reset();
    run_case();
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
