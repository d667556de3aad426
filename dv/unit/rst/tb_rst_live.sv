// Live outputs of the reset control against the reset nets they stand for, under random pins and holds
`timescale 1ns / 1ps
module tb_rst_live;

  localparam int CLOCKS = 20000;
  localparam real HALF_PERIOD = 7.8125;

  logic clk = 1'b0;
  bit clk_run = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  logic [1:0] chan_hold = 2'b00;

  always begin
    #(HALF_PERIOD);
    if (clk_run) clk = ~clk;
  end

  wire core_rst_n;
  wire apb_rst_n;
  wire core_live;
  wire apb_live;
  wire [1:0] chan_live;
  wire cfg_reload;
  wire [1:0] chan_rst_n;

  rbx_rst_ctrl u_rst (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .chan_hold(chan_hold),
      .core_rst_n(core_rst_n),
      .apb_rst_n(apb_rst_n),
      .core_live(core_live),
      .apb_live(apb_live),
      .chan_live(chan_live),
      .cfg_reload(cfg_reload)
  );

  // each channel's reset flop, as the receiver channels have it
  for (genvar c = 0; c < 2; c++) begin : g_chan_rst
    rbx_chan_rst u_chan_rst (
        .clk(clk),
        .rst_n(core_rst_n),
        .hold(chan_hold[c]),
        .chan_rst_n(chan_rst_n[c]),
        .chan_held(),
        .chan_reload()
    );
  end

  int cycles = 0;

  task automatic fail(input string reason);
    $fatal(1, "TEST FAILED: rst_live: %s at clock %0d", reason, cycles);
  endtask

  // A channel flop whose core reset net starts low sees no clear edge, so before the first clock
  // edge it is unknown in simulation, and the channels are checked from that edge on.
  bit chan_armed = 1'b0;

  task automatic check(input string when);
    if (core_live !== core_rst_n)
      fail($sformatf("%s: core_live %b, core_rst_n %b", when, core_live, core_rst_n));
    if (apb_live !== apb_rst_n)
      fail($sformatf("%s: apb_live %b, apb_rst_n %b", when, apb_live, apb_rst_n));
    for (int c = 0; c < 2 && chan_armed; c++) begin
      if (chan_live[c] !== chan_rst_n[c])
        fail($sformatf("%s: chan_live[%0d] %b, channel reset net %b", when, c, chan_live[c],
                       chan_rst_n[c]));
    end
  endtask

  // Every edge is checked twice: the values of the clock it ends, which hold any change the pins
  // made between edges, and 1 ns later the values it starts.
  logic [1:0] hold_last = 2'b00;
  logic core_last = 1'b0;
  bit core_fell_last = 1'b0;
  bit core_rose_last = 1'b0;
  int hold_at_fall = 0;
  int hold_after_fall = 0;
  int hold_at_rise = 0;
  int hold_after_rise = 0;
  int chan_falls = 0;
  int chan_rises = 0;

  always @(posedge clk) begin
    logic [1:0] hold_edge;
    logic [1:0] chan_before;
    check("before the edge");
    hold_edge = chan_hold;
    chan_before = chan_rst_n;
    #1;
    chan_armed = 1'b1;
    check("after the edge");
    cycles++;

    // holds that change at the edge a core reset starts or ends, or at the edge after it
    if (hold_edge != hold_last) begin
      if (core_last && !core_rst_n) hold_at_fall++;
      if (!core_last && core_rst_n) hold_at_rise++;
      if (core_fell_last) hold_after_fall++;
      if (core_rose_last) hold_after_rise++;
    end
    for (int c = 0; c < 2; c++) begin
      if (chan_before[c] && !chan_rst_n[c]) chan_falls++;
      if (!chan_before[c] && chan_rst_n[c]) chan_rises++;
    end
    core_fell_last = core_last && !core_rst_n;
    core_rose_last = !core_last && core_rst_n;
    core_last = core_rst_n;
    hold_last = hold_edge;
  end

  // a delay inside the clock, clear of the edge and of the check after it
  function automatic real inside_clock();
    return real'($urandom_range(1500, 15000)) / 1000.0;
  endfunction

  int core_resets = 0;
  int apb_resets = 0;
  int both_low = 0;
  int pulses = 0;

  initial begin
    // power-up: both pins low before the clock runs
    #3;
    rst_n   = 1'b0;
    presetn = 1'b0;
    #1;
    if (core_rst_n !== 1'b0 || apb_rst_n !== 1'b0) fail("both pins low did not reset at once");
    check("at power-up");
    clk_run = 1'b1;

    for (int n = 0; n < CLOCKS; n++) begin
      @(posedge clk);
      #(inside_clock());

      // pins, each held low for a few clocks at a time, and sometimes both at once
      if (rst_n && $urandom_range(0, 39) == 0) begin
        rst_n = 1'b0;
        core_resets++;
      end else if (!rst_n && $urandom_range(0, 5) == 0) begin
        rst_n = 1'b1;
      end
      if (presetn && $urandom_range(0, 59) == 0) begin
        presetn = 1'b0;
        apb_resets++;
      end else if (!presetn && $urandom_range(0, 5) == 0) begin
        presetn = 1'b1;
      end
      if (!rst_n && !presetn) both_low++;

      // A pin low for part of a clock only, mostly while the other is low, when it resets both
      // domains at once
      if ($urandom_range(0, 49) == 0) begin
        pulses++;
        if (!presetn || (rst_n && $urandom_range(0, 1) == 1)) begin
          rst_n = 1'b0;
          #0.3;
          rst_n = 1'b1;
        end else begin
          presetn = 1'b0;
          #0.3;
          presetn = 1'b1;
        end
      end

      // The holds change at random, and more often in the clock before a core reset starts
      // or ends and in the first clock of either.
      for (int c = 0; c < 2; c++) begin
        if (u_rst.core_meta_q !== core_rst_n || core_fell_last || core_rose_last) begin
          if ($urandom_range(0, 1) == 1) chan_hold[c] = ~chan_hold[c];
        end else if ($urandom_range(0, 15) == 0) begin
          chan_hold[c] = ~chan_hold[c];
        end
      end
    end

    @(posedge clk);
    #2;
    $display("rst_live: %0d clocks, %0d core and %0d register-file resets, %0d clocks with both pins low",
             cycles, core_resets, apb_resets, both_low);
    $display("rst_live: %0d short pulses, hold changes on the edge of %0d core reset starts and %0d ends",
             pulses, hold_at_fall, hold_at_rise);
    $display("rst_live: hold changes on the edge after %0d core reset starts and %0d ends",
             hold_after_fall, hold_after_rise);
    $display("rst_live: %0d channel reset falls, %0d rises", chan_falls, chan_rises);
    if (core_resets < 100 || apb_resets < 100 || both_low < 50 || pulses < 50 ||
        hold_at_fall < 20 || hold_after_fall < 20 || hold_at_rise < 20 || hold_after_rise < 20)
      fail("too little activity");
    $display("TEST PASSED: rst_live");
    $finish;
  end

endmodule
