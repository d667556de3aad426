// SFDR of the DAC word of rbx_dlmod for an unmodulated carrier at full scale
module tb_dlmod_sfdr;

  `include "rbx_defs.vh"
  `include "rbx_dlmod_regs.vh"

  localparam integer NCFG = RBX_DLMOD_NCFG;
  localparam integer NSTAT = RBX_DLMOD_NSTAT;
  localparam integer LOG_N = 16;
  localparam integer N = 1 << LOG_N;
  localparam integer TONES = 2;
  localparam integer SETTLE = 64;
  localparam integer WATCHDOG = TONES * (N + SETTLE + 10) + 200;
  localparam real MIN_SFDR = 80.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: dlmod_sfdr: watchdog after %0d clocks", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  reg [32*NCFG-1:0] cfg_shadow = RBX_DLMOD_CFG_RESET;
  reg [32*NCFG-1:0] cfg_committed = RBX_DLMOD_CFG_RESET;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;
  reg [39:0] xnco_phase = 40'h3a_5c3c_1234;
  reg [39:0] xnco_freq = '0;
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
      .rng_data(12'd0),
      .rng_enable(1'b0),
      .tm_data_sync(1'b0),
      .dac_data(dac_data),
      .tm_clk(tm_clk)
  );

  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
    xnco_phase <= xnco_phase + xnco_freq;
  end

  `include "rbx_sfdr.svh"

  // The DAC tone sits at fs/4 plus the downlink offset, so bin N/4 + k for a word of k x 2^24.
  integer tone_k[0:TONES-1];
  integer t, n, bin;
  real s;
  real worst = 1000.0;
  real record[];
  int none[$];
  int peak_bin;
  int spur_bin;

  initial begin
    tone_k[0] = 1234;
    tone_k[1] = -5001;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    cfg_shadow[32*RBX_DLMOD_W_CTRL+RBX_DLMOD_CTRL_EN] = 1'b1;
    cfg_pending = 1'b1;

    for (t = 0; t < TONES; t = t + 1) begin
      xnco_freq = 40'(longint'(tone_k[t]) <<< 24);
      repeat (SETTLE) @(posedge clk);
      record = new[N];
      for (n = 0; n < N; n = n + 1) begin
        @(posedge clk);
        #1;
        record[n] = $itor($signed(dac_data));
      end
      bin = N / 4 + tone_k[t];
      sfdr_measure(record, 1'b0, bin, 0, none, s, peak_bin, spur_bin);
      $display("dlmod tone at bin %0d of %0d: SFDR %f dBc", bin, N, s);
      if (s < worst) worst = s;
    end

    if (worst < MIN_SFDR) begin
      $display("TEST FAILED: dlmod_sfdr: SFDR %f dBc", worst);
      $fatal(1, "sfdr");
    end
    $display("TEST PASSED: dlmod_sfdr");
    $finish;
  end

endmodule
