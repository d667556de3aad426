// rbx_tcd_out behind the channel reset flop, with a hold and a release at every clock of a bit
module tb_tcd_out_hold;

  // verilator lint_off UNUSEDPARAM
  `include "rbx_tcd_regs.vh"
  // verilator lint_on UNUSEDPARAM

  // A 40-clock symbol keeps a sweep of every hold and release offset short. Decisions come 1 or 2
  // clocks after the boundary, as the demodulator's sample phase moves them within a tenth of the
  // half symbol. Later decisions would meet the rise floor and move the rise off sym_half.
  localparam int PERIOD = 40;
  localparam int HALF = PERIOD / 2;
  localparam logic [39:0] NOMINAL = 40'((64'd1 << 40) / PERIOD);
  // rise floor of the nominal word, 18 clocks after the load (the fall floor is HALF itself)
  localparam int SETUP_MIN = (115 * HALF + 127) / 128;
  localparam int LOCK_SYMBOLS = 3;
  localparam int CW = $clog2(RBX_TCD_FIFO_DEPTH + 1);

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg  rst_n = 1'b0;
  reg  hold = 1'b0;
  wire chan_rst_n;
  wire chan_held;
  wire chan_reload;

  rbx_chan_rst u_chan_rst (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (hold),
      .chan_rst_n (chan_rst_n),
      .chan_held  (chan_held),
      .chan_reload(chan_reload)
  );

  // demodulator stand-in on the channel reset: starts on the reload, locks after a few symbols
  reg run_q;
  reg [7:0] sym_count_q;
  reg [3:0] lock_count_q;
  reg [3:0] decide_at_q;
  reg [4:0] seq_q;
  reg sign_q;

  always @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      run_q <= 1'b0;
      sym_count_q <= '0;
      lock_count_q <= '0;
      decide_at_q <= 4'd2;
      seq_q <= 5'd1;
      sign_q <= 1'b0;
    end else begin
      if (chan_reload) run_q <= 1'b1;
      if (run_q) begin
        sym_count_q <= (sym_count_q == PERIOD - 1) ? 8'd0 : sym_count_q + 8'd1;
        if (sym_count_q == PERIOD - 1) begin
          if (lock_count_q != LOCK_SYMBOLS) lock_count_q <= lock_count_q + 4'd1;
          decide_at_q <= 4'($urandom_range(2, 1));
        end
        if (sym_count_q == 8'(decide_at_q)) begin
          seq_q  <= (seq_q == 5'd31) ? 5'd1 : seq_q + 5'd1;
          sign_q <= 1'($urandom);
        end
      end
    end
  end

  wire sym_half = run_q && sym_count_q >= HALF;
  wire bit_lock = lock_count_q == LOCK_SYMBOLS;
  wire soft_valid = run_q && sym_count_q == 8'(decide_at_q);
  wire [5:0] soft_bit = sign_q ? -{1'b0, seq_q} : {1'b0, seq_q};

  wire [7:0] tc_tdata;
  wire tc_tvalid;
  reg tc_tready = 1'b1;
  wire tc_bit;
  wire tc_clk;
  wire [CW-1:0] fifo_count;
  wire [31:0] bit_count;
  wire [15:0] drop_count;
  wire evt_fifo_ovf;

  rbx_tcd_out #(
      .FIFO_DEPTH(RBX_TCD_FIFO_DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_rst_n  (chan_rst_n),
      .hold        (chan_held),
      .out_en      (run_q),
      .count_clear (1'b0),
      .bit_lock    (bit_lock),
      .soft_valid  (soft_valid),
      .soft_bit    (soft_bit),
      .sym_half    (sym_half),
      .sym_nominal (NOMINAL),
      .tc_tdata    (tc_tdata),
      .tc_tvalid   (tc_tvalid),
      .tc_tready   (tc_tready),
      .tc_bit      (tc_bit),
      .tc_clk      (tc_clk),
      .fifo_count  (fifo_count),
      .bit_count   (bit_count),
      .drop_count  (drop_count),
      .evt_fifo_ovf(evt_fifo_ovf)
  );

  int errors = 0;
  task automatic fail(input string what);
    errors++;
    if (errors < 30) $display("%0t: %s", $time, what);
  endtask

  // Decision clock of each sequence number, and the clock of the last release. A beat or a serial
  // bit after a release must come from a decision after it, except the beat offered at the hold
  // and a bit whose clock was already high.
  longint now = 0;
  longint decided_at[32];
  longint release_clock = -1;
  longint load_clock = -1;

  // cycle watchdog, one case at a time
  localparam int CASE_CLOCKS_MAX = 100 * PERIOD;
  longint case_start = 0;

  always @(posedge clk) begin
    if (now - case_start > CASE_CLOCKS_MAX) begin
      $display("TEST FAILED: tcd_out_hold_sweep: case started at clock %0d still running at %0d",
               case_start, now);
      $finish;
    end
  end

  always @(posedge clk) begin
    now <= now + 1;
    if (run_q && bit_lock && soft_valid && !chan_held) decided_at[seq_q] = now;
    if (dut.out_take) load_clock = now;
  end

  // serial monitor: pulse widths, tc_bit around the rise, and the bit's origin
  reg clk_last = 1'b0;
  reg bit_last = 1'b0;
  int clk_run = 0;
  int bit_run = 0;
  int rises = 0;
  bit clk_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (tc_clk != clk_last) begin
        if (clk_seen && clk_run < HALF)
          fail($sformatf(
               "tc_clk %s for %0d clocks, at least %0d expected",
               clk_last ? "high" : "low",
               clk_run,
               HALF
               ));
        if (tc_clk) begin
          rises++;
          if (bit_run < SETUP_MIN)
            fail($sformatf("tc_bit stable for %0d clocks before the rise", bit_run));
          if (tc_bit != bit_last) fail("tc_bit changed on the rise");
          if (release_clock >= 0 && load_clock < release_clock && now > release_clock)
            fail("serial bit from before the hold rose after the release");
        end
        clk_seen = 1'b1;
        clk_run  = 1;
      end else begin
        clk_run++;
      end
      if (tc_bit != bit_last) begin
        if (tc_clk || clk_last) fail("tc_bit changed while tc_clk was high or falling");
        bit_run = 1;
      end else begin
        bit_run++;
      end
    end
    clk_last = tc_clk;
    bit_last = tc_bit;
  end

  // stream monitor
  int beats = 0;
  always @(posedge clk) begin
    if (rst_n && tc_tvalid && tc_tready) beats++;
  end

  function automatic int seq_of(input logic [5:0] value);
    seq_of = value[5] ? 64 - int'(value) : int'(value);
  endfunction

  // One case: hold at an offset from a symbol boundary, release a given number of clocks later. With
  // first_bit the hold falls on the first bit after the last release, whose high phase is not known.
  task automatic hold_release(input int hold_offset, input int release_after, input bit first_bit);
    logic [7:0] offered;
    bit offered_valid;
    int taken;
    longint held_from;
    int seq;
    case_start = now;
    // running and locked, with a stalled stream so that bits queue behind an offered beat
    if (first_bit) begin
      @(posedge clk);
      hold <= 1'b1;
      repeat (2 * PERIOD) @(posedge clk);
      hold <= 1'b0;
      tc_tready <= 1'b0;
      while (!chan_reload) @(posedge clk);
      release_clock = now;
      while (!(load_clock > release_clock && run_q)) @(posedge clk);
      if (dut.out_timed_q) fail("first bit after the release counted as timed");
    end else begin
      while (!(bit_lock && run_q && dut.out_timed_q)) @(posedge clk);
      repeat (2 * PERIOD) @(posedge clk);
      tc_tready <= 1'b0;
      repeat (3 * PERIOD) @(posedge clk);
    end
    while (sym_count_q != 8'(hold_offset)) @(posedge clk);
    hold <= 1'b1;
    @(posedge clk);
    // first clock of the channel reset
    @(negedge clk);
    held_from = now;
    if (chan_rst_n || !chan_held) fail("channel reset not on in the second clock of the bit");
    offered_valid = tc_tvalid;
    offered = tc_tdata;
    taken = beats;
    if (!offered_valid) fail("no beat offered at the hold");
    if (fifo_count > 1) fail($sformatf("FIFO holds %0d in the first held clock", fifo_count));
    for (int k = 0; k < release_after; k++) begin
      @(negedge clk);
      if (k < 5) begin
        if (tc_tvalid !== offered_valid || tc_tdata !== offered)
          fail("offered beat changed while stalled");
      end
      if (k == 5) tc_tready <= 1'b1;
      if (k > 6 && tc_tvalid) fail("tc_tvalid high after the offered beat was taken");
    end
    // release
    @(posedge clk);
    hold <= 1'b0;
    @(negedge clk);
    if (!chan_rst_n && chan_reload) fail("reload while the channel reset is on");
    @(negedge clk);
    if (!chan_rst_n || !chan_reload) fail("no reload in the first clock after the channel reset");
    release_clock = now;
    taken = beats - taken;
    if (release_after > 6 && taken != 1)
      fail($sformatf("%0d transfers of the offered beat under hold", taken));
    // after the release every beat comes from a decision after it, and so does every serial bit
    // (checked by the serial monitor)
    tc_tready <= 1'b1;
    repeat ((LOCK_SYMBOLS + 6) * PERIOD) begin
      @(negedge clk);
      if (tc_tvalid && tc_tready && release_after > 6) begin
        seq = seq_of(tc_tdata[5:0]);
        if (decided_at[seq] < release_clock)
          fail($sformatf("beat %0d from before the hold after the release", seq));
      end
    end
  endtask

  int first_after[5] = '{1, 7, 13, 29, 41};

  initial begin
    int cases;
    cases = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // hold at every clock of a bit, released at every clock of the bit that follows, then the same
    // on the first bit after a release for a few release times
    for (int offset = 0; offset < PERIOD; offset++) begin
      for (int after = 1; after <= PERIOD + 2; after++) begin
        hold_release(offset, after, 1'b0);
        cases++;
      end
    end
    for (int offset = 0; offset < PERIOD; offset++) begin
      foreach (first_after[k]) begin
        hold_release(offset, first_after[k], 1'b1);
        cases++;
      end
    end
    $display("tcd_out_hold_sweep: %0d cases, %0d serial bits, %0d beats, %0d drops", cases, rises,
             beats, drop_count);
    if (errors == 0) $display("TEST PASSED: tcd_out_hold_sweep");
    else $display("TEST FAILED: tcd_out_hold_sweep: %0d checks failed", errors);
    $finish;
  end

endmodule
