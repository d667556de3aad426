// Unit testbench of the acquisition FFT engine against a direct DFT in reals
`timescale 1ns / 1ps
module tb_acq_fft;

  localparam real HALF_PERIOD = 7.8125;
  localparam int N = 1024;
  localparam int PASS_BINS = 825;
  localparam int EDGE_BIN = 412;
  localparam real PI = 3.14159265358979323846;

  // figures from the numerics section
  localparam int XFORM_CLOCKS = 20560;
  localparam int PASS_CLOCKS = 1658;
  localparam real ERR_FLOOR = 7.08;
  localparam real ERR_SLOPE = 5.22e-4;
  localparam real RMS_LIMIT = 0.6;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // engine
  logic start = 1'b0;
  logic abort = 1'b0;
  logic first = 1'b0;
  logic last = 1'b0;
  wire busy;
  wire pass_done;
  wire eng_ce;
  wire eng_we;
  wire [9:0] eng_addr;
  wire [31:0] eng_wdata;
  wire [31:0] ram_rdata;
  wire bin_valid;
  wire [9:0] bin_index;
  wire [31:0] bin_power;

  rbx_acq_fft dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .first(first),
      .last(last),
      .busy(busy),
      .pass_done(pass_done),
      .smp_ce(eng_ce),
      .smp_we(eng_we),
      .smp_addr(eng_addr),
      .smp_wdata(eng_wdata),
      .smp_rdata(ram_rdata),
      .bin_valid(bin_valid),
      .bin_index(bin_index),
      .bin_power(bin_power)
  );

  // sample RAM, loaded and read back by the testbench while the engine is idle
  logic tb_ce = 1'b0;
  logic tb_we = 1'b0;
  logic [9:0] tb_addr = '0;
  logic [31:0] tb_wdata = '0;

  rbx_ram_sp #(
      .DEPTH(N),
      .WIDTH(32)
  ) u_ram (
      .clk(clk),
      .ce(busy ? eng_ce : tb_ce),
      .we(busy ? eng_we : tb_we),
      .addr(busy ? eng_addr : tb_addr),
      .wdata(busy ? eng_wdata : tb_wdata),
      .rdata(ram_rdata)
  );

  // watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: acq_fft: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // streamed bins
  int stream_count;
  int stream_bin[PASS_BINS];
  longint stream_power[PASS_BINS];

  always @(posedge clk) begin
    if (bin_valid) begin
      if (stream_count < PASS_BINS) begin
        stream_bin[stream_count]   = $signed(bin_index);
        stream_power[stream_count] = longint'(bin_power);
      end
      stream_count = stream_count + 1;
    end
  end

  // stimulus and results
  int in_re[N];
  int in_im[N];
  int out_re[N];
  int out_im[N];
  longint prev_power[PASS_BINS];
  real ref_re[N];
  real ref_im[N];
  real cos_table[N];
  real sin_table[N];
  int failures = 0;
  int start_cycle;
  int last_write_cycle;
  int done_cycle;
  string fail_reason = "";

  function automatic int bitrev10(int value);
    int result = 0;
    for (int b = 0; b < 10; b++) if (value[b]) result[9-b] = 1'b1;
    return result;
  endfunction

  function automatic longint round_half_even_div4(longint value);
    longint q = value >>> 2;
    longint r = value & 3;
    if (r > 2 || (r == 2 && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic int clamp16(real value);
    int v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 16384) v = 16384;
    if (v < -16384) v = -16384;
    return v;
  endfunction

  task automatic note_failure(string reason);
    failures++;
    if (fail_reason == "") fail_reason = reason;
    $display("  mismatch: %s", reason);
  endtask

  task automatic load_ram();
    for (int n = 0; n < N; n++) begin
      @(negedge clk);
      tb_ce = 1'b1;
      tb_we = 1'b1;
      tb_addr = 10'(n);
      tb_wdata = {16'(in_re[n]), 16'(in_im[n])};
    end
    @(negedge clk);
    tb_ce = 1'b0;
    tb_we = 1'b0;
  endtask

  task automatic read_ram();
    for (int n = 0; n <= N; n++) begin
      @(negedge clk);
      if (n > 0) begin
        out_re[n-1] = int'($signed(ram_rdata[31:16]));
        out_im[n-1] = int'($signed(ram_rdata[15:0]));
      end
      tb_ce   = (n < N);
      tb_we   = 1'b0;
      tb_addr = 10'(n % N);
    end
    @(negedge clk);
    tb_ce = 1'b0;
  endtask

  // direct DFT, scaled by 1/N like the engine
  task automatic reference_dft();
    for (int k = 0; k < N; k++) begin
      real acc_re = 0.0;
      real acc_im = 0.0;
      for (int n = 0; n < N; n++) begin
        int idx = (k * n) % N;
        acc_re += in_re[n] * cos_table[idx] + in_im[n] * sin_table[idx];
        acc_im += in_im[n] * cos_table[idx] - in_re[n] * sin_table[idx];
      end
      ref_re[k] = acc_re / N;
      ref_im[k] = acc_im / N;
    end
  endtask

  // bit-true model of the fixed-point transform, written from the numerics section
  int model_re[N];
  int model_im[N];

  function automatic longint round_even_shift(longint value, int shift);
    longint q = value >>> shift;
    longint r = value - (q << shift);
    longint half = longint'(1) << (shift - 1);
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  task automatic model_fft();
    for (int n = 0; n < N; n++) begin
      model_re[n] = in_re[n];
      model_im[n] = in_im[n];
    end
    for (int stage = 0; stage < 10; stage++) begin
      int half = 512 >> stage;
      for (int group = 0; group < N; group += 2 * half) begin
        for (int j = 0; j < half; j++) begin
          int a = group + j;
          int b = a + half;
          int t = j << stage;
          longint wr = longint'($rtoi($floor(32767.0 * $cos(2.0 * PI * t / N) + 0.5)));
          longint wi = -longint'($rtoi($floor(32767.0 * $sin(2.0 * PI * t / N) + 0.5)));
          longint dr = model_re[a] - model_re[b];
          longint di = model_im[a] - model_im[b];
          int sr = int'(round_even_shift(longint'(model_re[a]) + model_re[b], 1));
          int si = int'(round_even_shift(longint'(model_im[a]) + model_im[b], 1));
          model_re[b] = int'(round_even_shift(dr * wr - di * wi, 16));
          model_im[b] = int'(round_even_shift(dr * wi + di * wr, 16));
          model_re[a] = sr;
          model_im[a] = si;
        end
      end
    end
  endtask

  // one engine pass, with its clock counts sampled on falling edges
  task automatic run_pass(bit first_block, bit last_block);
    stream_count = 0;
    last_write_cycle = 0;
    @(negedge clk);
    start = 1'b1;
    first = first_block;
    last  = last_block;
    @(negedge clk);
    start = 1'b0;
    start_cycle = cycle;
    while (!pass_done) begin
      @(negedge clk);
      if (eng_ce && eng_we) last_write_cycle = cycle;
    end
    done_cycle = cycle;
  endtask

  task automatic check_vector(string label, bit first_block, bit last_block);
    real max_mag = 0.0;
    real bound;
    real max_err = 0.0;
    real sum_sq = 0.0;
    int  worst_k = 0;

    for (int n = 0; n < N; n++) begin
      real mag = $sqrt(real'(in_re[n]) * in_re[n] + real'(in_im[n]) * in_im[n]);
      if (mag > max_mag) max_mag = mag;
    end
    bound = ERR_FLOOR + ERR_SLOPE * (max_mag + 20.0);

    reference_dft();
    load_ram();
    run_pass(first_block, last_block);
    read_ram();

    // transform against the reference, bin k at bit-reversed address
    for (int k = 0; k < N; k++) begin
      int  a = bitrev10(k);
      real dre = out_re[a] - ref_re[k];
      real dim = out_im[a] - ref_im[k];
      real err = $sqrt(dre * dre + dim * dim);
      sum_sq += dre * dre + dim * dim;
      if (err > max_err) begin
        max_err = err;
        worst_k = k;
      end
    end
    $display("  %s: max |x| %0.1f, max error %0.3f LSB at bin %0d (bound %0.3f), rms %0.3f LSB",
             label, max_mag, max_err, worst_k, bound, $sqrt(sum_sq / (2.0 * N)));
    if ($sqrt(sum_sq / (2.0 * N)) > RMS_LIMIT)
      note_failure($sformatf(
                   "%s: rms error %0.3f over %0.3f", label, $sqrt(sum_sq / (2.0 * N)), RMS_LIMIT));
    if (max_err > bound)
      note_failure($sformatf("%s: transform error %0.3f over bound %0.3f", label, max_err, bound));

    // bit-true model, bin k at bit-reversed address
    model_fft();
    for (int k = 0; k < N; k++) begin
      int a = bitrev10(k);
      if (out_re[a] != model_re[a] || out_im[a] != model_im[a]) begin
        note_failure($sformatf(
                     "%s: bin %0d is (%0d, %0d), model (%0d, %0d)",
                     label,
                     k,
                     out_re[a],
                     out_im[a],
                     model_re[a],
                     model_im[a]
                     ));
        break;
      end
    end

    // clock counts
    if (last_write_cycle - start_cycle != XFORM_CLOCKS)
      note_failure($sformatf(
                   "%s: transform took %0d clocks, expected %0d",
                   label,
                   last_write_cycle - start_cycle,
                   XFORM_CLOCKS
                   ));
    if (done_cycle - last_write_cycle != PASS_CLOCKS)
      note_failure($sformatf(
                   "%s: power pass took %0d clocks, expected %0d",
                   label,
                   done_cycle - last_write_cycle,
                   PASS_CLOCKS
                   ));

    // streamed power: exact from the bins read back, and within the bound of the reference
    if (last_block && stream_count != PASS_BINS)
      note_failure($sformatf("%s: %0d bins streamed, expected %0d", label, stream_count, PASS_BINS
                   ));
    if (!last_block && stream_count != 0)
      note_failure($sformatf("%s: bins streamed on a middle block", label));
    for (int m = 0; m < PASS_BINS; m++) begin
      int bin = m - EDGE_BIN;
      int a = bitrev10(bin & (N - 1));
      longint mag2 = longint'(out_re[a]) * out_re[a] + longint'(out_im[a]) * out_im[a];
      longint expect_power = round_half_even_div4(mag2) + (first_block ? 64'd0 : prev_power[m]);
      real ref_mag = $sqrt(ref_re[bin&(N-1)] ** 2 + ref_im[bin&(N-1)] ** 2);
      real ref_power = ref_mag * ref_mag / 4.0;
      real power_bound = (2.0 * ref_mag * bound + bound * bound) / 4.0 + 0.5;
      prev_power[m] = expect_power;
      if (last_block) begin
        if (stream_bin[m] != bin) begin
          note_failure($sformatf("%s: stream position %0d carries bin %0d", label, m, stream_bin[m]
                       ));
          break;
        end
        if (stream_power[m] != expect_power) begin
          note_failure(
              $sformatf(
              "%s: bin %0d power %0d, expected %0d", label, bin, stream_power[m], expect_power));
          break;
        end
        if (first_block && (real'(stream_power[m]) - ref_power > power_bound ||
                            ref_power - real'(stream_power[m]) > power_bound)) begin
          note_failure(
              $sformatf(
              "%s: bin %0d power %0d, reference %0.1f", label, bin, stream_power[m], ref_power));
          break;
        end
      end
    end
  endtask

  // stimulus vectors
  task automatic make_tone(real bin, real amplitude, real phase);
    for (int n = 0; n < N; n++) begin
      real arg = 2.0 * PI * bin * n / N + phase;
      in_re[n] = clamp16(amplitude * $cos(arg));
      in_im[n] = clamp16(amplitude * $sin(arg));
    end
  endtask

  task automatic make_uniform(int limit);
    for (int n = 0; n < N; n++) begin
      in_re[n] = int'($urandom_range(2 * limit)) - limit;
      in_im[n] = int'($urandom_range(2 * limit)) - limit;
    end
  endtask

  function automatic real gauss();
    real u1 = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic make_noise(real sigma);
    for (int n = 0; n < N; n++) begin
      in_re[n] = clamp16(sigma * gauss());
      in_im[n] = clamp16(sigma * gauss());
    end
  endtask

  initial begin
    int seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));
    for (int i = 0; i < N; i++) begin
      cos_table[i] = $cos(2.0 * PI * i / N);
      sin_table[i] = $sin(2.0 * PI * i / N);
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    make_tone(37.0, 16000.0, 0.3);
    check_vector("tone bin 37", 1'b1, 1'b1);
    make_tone(-300.3, 9000.0, 1.1);
    check_vector("tone bin -300.3", 1'b1, 1'b1);
    make_tone(410.0, 23000.0 / 1.41421356, 0.0);
    check_vector("tone bin 410", 1'b1, 1'b1);
    make_uniform(16384);
    check_vector("uniform full scale", 1'b1, 1'b1);
    make_noise(3000.0);
    check_vector("gaussian noise", 1'b1, 1'b0);
    make_tone(-5.0, 200.0, 2.0);
    check_vector("weak tone, second block", 1'b0, 1'b1);
    make_uniform(3);
    check_vector("small random", 1'b1, 1'b1);

    // abort mid-transform, then a clean pass
    make_tone(100.0, 5000.0, 0.0);
    load_ram();
    @(negedge clk);
    start = 1'b1;
    first = 1'b1;
    last  = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (5000) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    if (busy) note_failure("engine busy after abort");
    make_tone(-100.0, 5000.0, 0.0);
    check_vector("after abort", 1'b1, 1'b1);

    $display("  length: %0d clocks", cycle);
    if (failures == 0) begin
      $display("TEST PASSED: acq_fft");
      $finish;
    end else begin
      $display("TEST FAILED: acq_fft: %s", fail_reason);
      $fatal(1, "acq_fft failed");
    end
  end

endmodule
