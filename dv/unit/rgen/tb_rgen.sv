// rbx_rgen: shaped edges, fixed delay, muting, commits and chip count against a model NCO (95 k clocks)
module tb_rgen;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rgen_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_RGEN_NCFG;
  localparam integer NSTAT = RBX_RGEN_NSTAT;
  localparam integer LAT = RBX_RGEN_LAT;
  localparam integer RUN = 113000;
  localparam integer WATCHDOG = RUN + 2000;
  // A new frequency word reaches the edge arithmetic at most two divider runs (60 clocks each, start
  // to restart) after it leaves the DLL. The few clocks more cover the age count, which starts late.
  localparam integer RECIP_RUN = 60;
  localparam integer RECIP_SETTLE = 2 * RECIP_RUN + 5;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer tick = 0;
  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > WATCHDOG) begin
      $display("TEST FAILED: rgen: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg [32*NCFG-1:0] cfg_committed = '0;
  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg cfg_pending = 1'b0;
  reg cfg_reload = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;

  // DLL stand-in: code NCO and a random chip sequence
  reg [39:0] phase = 40'h12_3456_789a;
  reg [39:0] freq = '0;
  reg chip = 1'b0;
  reg chip_next = 1'b0;
  reg chip_end = 1'b0;
  reg lock = 1'b0;
  reg [47:0] dll_count = '0;
  reg [40:0] sum;

  wire [11:0] rng_data;
  wire rng_enable;
  wire [47:0] rgen_chip_count;

  rbx_rgen #(
      .BUILD(0),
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
      .rdll_code_phase(phase),
      .rdll_code_freq(freq),
      .rdll_chip(chip),
      .rdll_chip_next(chip_next),
      .rdll_chip_end(chip_end),
      .rdll_code_lock(lock),
      .cpll_lock(1'b0),
      .wo_valid(1'b0),
      .wo_i(16'd0),
      .wo_q(16'd0),
      .rng_data(rng_data),
      .rng_enable(rng_enable),
      .rgen_chip_count(rgen_chip_count)
  );

  rbx_rgen_chk #(
      .LAT(LAT)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rgen_en(cfg_committed[RBX_RGEN_CTRL_EN]),
      .rdll_code_lock(lock),
      .rdll_chip_count(dll_count),
      .rgen_chip_count(rgen_chip_count),
      .cfg_ack(cfg_ack),
      .rng_enable(rng_enable),
      .rng_data(rng_data)
  );

  // Reference: the step S(x) = 1/2 + x/L + sin(2 pi x / L) / (2 pi) at the exact edge time of the model
  // NCO, one record a clock, and the output of sample m compared LAT clocks later. Within L/2 clocks
  // of an edge the gate keeps its value, outside it follows code lock.
  localparam integer RING = 64;
  localparam integer HALF_LEN = RBX_RGEN_EDGE_LEN / 2;
  // alpha truncation 0.2, table and interpolation 0.09, rounding 0.5 LSB
  localparam real EDGE_TOL = 1.0;
  localparam real SHIFT_TOL_PS = 20.0;
  localparam real CLOCK_PS = 15625.0;
  localparam real PI = 3.14159265358979;

  bit rec_chip[RING];
  bit rec_gate[RING];
  bit rec_edge[RING];
  bit rec_settled[RING];
  real rec_alpha[RING];
  integer rec_got[RING];
  real rec_want[RING];
  longint in_clock = 0;
  longint first_clock = -1;
  bit model_gate = 1'b0;
  reg [39:0] wrap_freq = '0;
  reg [39:0] freq_wrap_seen = '0;
  integer freq_big_age = 0;

  integer checked = 0;
  integer edges = 0;
  integer edge_samples = 0;
  integer shifts = 0;
  integer gate_holds = 0;
  integer failures = 0;
  real max_edge_err = 0.0;
  real max_shift_ps = 0.0;
  real sum_shift_ps = 0.0;
  bit alpha_bins[32];
  reg prev_chip = 1'b0;
  bit enabled = 1'b0;
  longint count_base = 0;

  function automatic real step_shape(input real x);
    if (x <= -HALF_LEN) return 0.0;
    if (x >= HALF_LEN) return 1.0;
    return 0.5 + x / RBX_RGEN_EDGE_LEN + $sin(2.0 * PI * x / RBX_RGEN_EDGE_LEN) / (2.0 * PI);
  endfunction

  always @(posedge clk) begin
    // model NCO runs with the DLL's register timing
    sum = {1'b0, phase} + {1'b0, freq};
    if (enabled) begin
      phase <= sum[39:0];
      chip_end <= sum[40];
      if (sum[40]) begin
        chip <= chip_next;
        chip_next <= $urandom_range(1, 0);
        dll_count <= dll_count + 1;
        wrap_freq <= freq;
      end
    end
    // a large step leaves the reciprocal behind for a while, loop-like steps do not
    freq_wrap_seen <= freq;
    if (freq > freq_wrap_seen + 40'd100000 || freq + 40'd100000 < freq_wrap_seen) freq_big_age <= 0;
    else freq_big_age <= freq_big_age + 1;
  end

  always @(posedge clk) begin
    automatic int slot;
    automatic longint m;
    automatic longint edge_at;
    automatic bit in_window;
    automatic bit settled;
    automatic real want;
    automatic real err;
    automatic integer got;
    automatic real shift;
    if (rst_n) begin
      if (first_clock < 0) first_clock = in_clock;
      slot = int'(in_clock % RING);
      rec_chip[slot] = chip;
      rec_gate[slot] = lock && enabled && cfg_committed[RBX_RGEN_CTRL_EN];
      rec_edge[slot] = enabled && cfg_committed[RBX_RGEN_CTRL_EN] && chip_end && chip != prev_chip;
      rec_alpha[slot] = $itor(phase) / $itor(wrap_freq);
      rec_settled[slot] = freq_big_age > RECIP_SETTLE;
      prev_chip <= chip;

      m = in_clock - LAT;
      if (m - HALF_LEN + 1 >= first_clock) begin
        in_window = 1'b0;
        edge_at   = 0;
        for (longint j = m - HALF_LEN + 1; j <= m + HALF_LEN; j++) begin
          if (rec_edge[int'(j%RING)]) begin
            in_window = 1'b1;
            edge_at   = j;
          end
        end
        if (in_window) begin
          if (model_gate != rec_gate[int'(m%RING)]) gate_holds++;
        end else model_gate = rec_gate[int'(m%RING)];
        settled = !in_window || rec_settled[int'(edge_at%RING)];
        if (!model_gate) want = 0.0;
        else if (in_window)
          want = (rec_chip[int'(edge_at%RING)] ? 1.0 : -1.0) * RBX_RGEN_FULL * (2.0 * step_shape(
            $itor(m - edge_at) + rec_alpha[int'(edge_at%RING)]
          ) - 1.0);
        else want = rec_chip[int'(m%RING)] ? RBX_RGEN_FULL : -RBX_RGEN_FULL;

        got = $signed(rng_data);
        rec_got[int'(m%RING)] = got;
        rec_want[int'(m%RING)] = want;
        if (rng_enable !== model_gate) begin
          failures++;
          if (failures < 10)
            $display("%0d: rng_enable %b, expected %b", tick, rng_enable, model_gate);
        end
        if (settled) begin
          err = $itor(got) - want;
          if (err < 0.0) err = -err;
          if (in_window && model_gate) begin
            edge_samples++;
            if (err > max_edge_err) max_edge_err = err;
          end
          if (err > EDGE_TOL) begin
            failures++;
            if (failures < 10) $display("%0d: rng_data %0d, expected %f", tick, got, want);
          end
          checked++;
        end

        // whole edge sent: its area against the model's is the edge shift
        if (in_window && model_gate && settled && m == edge_at + HALF_LEN - 1) begin
          shift = 0.0;
          for (longint j = edge_at - HALF_LEN; j <= m; j++)
          shift += $itor(rec_got[int'(j%RING)]) - rec_want[int'(j%RING)];
          shift = shift / (2.0 * RBX_RGEN_FULL) * CLOCK_PS * (rec_chip[int'(edge_at%RING)] ? 1.0 : -1.0);
          shifts++;
          sum_shift_ps += shift;
          if (shift < 0.0) shift = -shift;
          if (shift > max_shift_ps) max_shift_ps = shift;
          alpha_bins[int'(rec_alpha[int'(edge_at%RING)]*32.0)%32] = 1'b1;
          if (shift > SHIFT_TOL_PS) begin
            failures++;
            if (failures < 10) $display("%0d: edge moved by %f ps", tick, shift);
          end
          edges++;
        end
      end
      in_clock++;
    end
  end

  // commit handshake as the register file does it
  integer acks = 0;
  integer acks_on_chip = 0;
  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending <= 1'b0;
      acks <= acks + 1;
      if (chip_end) acks_on_chip <= acks_on_chip + 1;
    end
  end

  task automatic set_freq(input real rate);
    freq <= 40'(longint'(rate / 64.0e6 * 1099511627776.0));
  endtask

  task automatic reload;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
  endtask

  initial begin
    // a commit left pending in reset is never acknowledged, and the output stays quiet
    @(posedge clk);
    cfg_pending <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (cfg_ack || rng_enable || rng_data !== 12'd0 || rgen_chip_count != 48'd0) begin
        $display("unit not quiet in reset: cfg_ack %b", cfg_ack);
        failures++;
      end
    end
    cfg_pending = 1'b0;
    rst_n = 1'b1;
    set_freq(1.9876e6);
    @(posedge clk);
    enabled = 1'b1;
    cfg_committed[RBX_RGEN_CTRL_EN] = 1'b1;
    reload();
    repeat (2000) @(posedge clk);
    if (rng_data !== 12'd0 || rng_enable) begin
      $display("output not muted without code lock");
      failures++;
    end

    // locked at several rates, with small loop-like steps of the frequency word
    lock <= 1'b1;
    repeat (30000) @(posedge clk);
    for (int k = 0; k < 40; k++) begin
      freq <= freq + 40'(($urandom_range(2000, 0)) - 1000);
      repeat (250) @(posedge clk);
    end
    set_freq(1.2345e6);
    repeat (12000) @(posedge clk);
    set_freq(123456.7);
    repeat (12000) @(posedge clk);
    set_freq(2.0e6);
    repeat (3000) @(posedge clk);
    // chips just over one window long, so that windows follow each other without a gap
    set_freq(7.99e6);
    repeat (3000) @(posedge clk);

    // code lock coming and going at random clocks, many of them inside an edge
    set_freq(1.9876e6);
    repeat (1000) @(posedge clk);
    for (int k = 0; k < 300; k++) begin
      lock <= !lock;
      repeat ($urandom_range(60, 3)) @(posedge clk);
    end
    lock <= 1'b1;
    repeat (1000) @(posedge clk);

    // loss of lock mutes within the delay, and the chip count keeps running
    lock <= 1'b0;
    repeat (3000) @(posedge clk);
    lock <= 1'b1;
    set_freq(1.999e6);
    repeat (8000) @(posedge clk);
    count_base = rgen_chip_count;

    if (rgen_chip_count + 1 < dll_count || rgen_chip_count > dll_count) begin
      $display("chip counts apart: rgen %0d, dll %0d", rgen_chip_count, dll_count);
      failures++;
    end
    if (u_chk.fail_count != 0) failures++;

    // a commit that keeps EN waits for a chip end, one that clears EN is taken on the next clock
    cfg_shadow = cfg_committed;
    @(posedge clk);
    cfg_pending <= 1'b1;
    repeat (200) @(posedge clk);
    if (acks != 1 || acks_on_chip != 1 || cfg_pending) begin
      $display("commit while running: %0d acks, %0d on a chip end", acks, acks_on_chip);
      failures++;
    end
    cfg_shadow[RBX_RGEN_CTRL_EN] = 1'b0;
    @(posedge clk);
    cfg_pending <= 1'b1;
    @(negedge clk);
    if (!cfg_ack) begin
      $display("commit clearing EN not taken on the first clock");
      failures++;
    end
    lock <= 1'b0;
    repeat (LAT + RBX_RGEN_EDGE_LEN + 2) @(posedge clk);
    if (rng_data !== 12'd0 || rng_enable || rgen_chip_count != 48'd0) begin
      $display("output not quiet after EN was cleared");
      failures++;
    end
    $display("checked %0d samples, %0d edge samples, largest edge error %f LSB, delay %0d clocks",
             checked, edge_samples, max_edge_err, LAT);
    $display(
        "%0d whole edges, shift %f ps mean, %f ps peak, %0d samples of an edge with the gate held",
        shifts, sum_shift_ps / shifts, max_shift_ps, gate_holds);
    if (shifts < 1000 || gate_holds < 20) begin
      $display("too few edges or gate changes inside edges checked");
      failures++;
    end
    foreach (alpha_bins[k])
    if (!alpha_bins[k]) begin
      $display("no edge with alpha in [%0d, %0d) / 32", k, k + 1);
      failures++;
    end
    if (failures == 0) begin
      $display("TEST PASSED: rgen");
      $finish;
    end else begin
      $display("TEST FAILED: rgen: %0d checks failed", failures);
      $fatal(1, "rgen");
    end
  end

endmodule
