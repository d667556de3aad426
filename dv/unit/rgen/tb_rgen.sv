// rbx_rgen: edge values, fixed delay, muting, commits and chip count against a model NCO (78 k clocks)
module tb_rgen;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_rgen_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NCFG = RBX_RGEN_NCFG;
  localparam integer NSTAT = RBX_RGEN_NSTAT;
  localparam integer LAT = RBX_RGEN_LAT;
  localparam integer RUN = 90000;
  localparam integer WATCHDOG = RUN + 2000;
  // a new frequency word settles in the reciprocal after this many clocks
  localparam integer RECIP_SETTLE = 80;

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
  reg [39:0] phase = '0;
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

  // expected output for each input clock, LAT clocks later
  integer expect_q[$];
  bit expect_gate_q[$];
  integer checked = 0;
  integer edges = 0;
  integer failures = 0;
  integer freq_age = 0;
  reg [39:0] freq_prev = '0;
  integer max_edge_err = 0;
  reg prev_chip = 1'b0;
  real alpha;
  integer want;
  integer got;
  integer diff;
  bit enabled = 1'b0;
  longint count_base = 0;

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
      end
    end
    freq_prev <= freq;
    freq_age  <= (freq != freq_prev) ? 0 : freq_age + 1;
  end

  // reference: mean chip over the clock that ends at each input clock
  always @(posedge clk) begin
    if (rst_n) begin
      if (!lock || !enabled) want = 0;
      else if (chip_end && chip != prev_chip) begin
        alpha = $itor(phase) / $itor(freq);
        want  = $rtoi($floor((chip ? 1.0 : -1.0) * (2.0 * alpha - 1.0) * 2047.0 + 0.5));
      end else want = chip ? 2047 : -2047;
      expect_q.push_back(
          (chip_end && chip != prev_chip && freq_age > RECIP_SETTLE) ? want :
                         (chip_end && chip != prev_chip) ? 99999 : want);
      expect_gate_q.push_back(lock && enabled);
      prev_chip <= chip;
      if (expect_q.size() > LAT) begin
        want = expect_q.pop_front();
        got  = $signed(rng_data);
        if (rng_enable !== expect_gate_q.pop_front()) begin
          failures++;
          if (failures < 10) $display("%0d: rng_enable %b out of step", tick, rng_enable);
        end
        if (want != 99999) begin
          diff = got - want;
          if (diff < 0) diff = -diff;
          if (got != 2047 && got != -2047 && got != 0) begin
            edges++;
            if (diff > max_edge_err) max_edge_err = diff;
          end
          if (diff > 1) begin
            failures++;
            if (failures < 10) $display("%0d: rng_data %0d, expected %0d", tick, got, want);
          end
          checked++;
        end
      end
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
    repeat (LAT + 2) @(posedge clk);
    if (rng_data !== 12'd0 || rng_enable || rgen_chip_count != 48'd0) begin
      $display("output not quiet after EN was cleared");
      failures++;
    end
    $display("checked %0d samples, %0d edge samples, largest edge error %0d LSB, delay %0d clocks",
             checked, edges, max_edge_err, LAT);
    if (edges < 500) begin
      $display("too few edges checked");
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
