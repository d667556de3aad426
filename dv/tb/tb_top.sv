// Top-level testbench of rbx_top
`timescale 1ns / 100fs

module tb_top;

`ifdef RBX_BUILD
  localparam int BUILD = `RBX_BUILD;
`else
  localparam int BUILD = 0;
`endif
`ifdef RBX_CHANNELS
  localparam int CHANNELS = `RBX_CHANNELS;
`else
  localparam int CHANNELS = 1;
`endif

  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_dlmod_regs.vh"

  localparam real CLK_PERIOD_NS = 15.625;
  localparam real FS_HZ = 64.0e6;
  localparam real PI = 3.141592653589793;
  localparam real TWO_PI = 2.0 * PI;

  // clock and resets
  logic clk = 1'b0;
  logic rst_n;
  logic presetn;
  longint unsigned cycle = 0;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // design ports
  logic signed [RBX_ADC_W-1:0] adc_data;
  logic signed [RBX_DAC_W-1:0] dac_data;
  logic [RBX_GAIN_W-1:0] agc_gain;
  logic [RBX_APB_AW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [RBX_APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [RBX_APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [RBX_TC_TDATA_W-1:0] tc_tdata;
  logic tc_tvalid;
  logic tc_tready;
  logic tc_bit;
  logic tc_clk;
  logic tc_lock;
  logic tm_data;
  logic tm_clk;
  logic pps;

  // second uplink channel
  logic signed [RBX_ADC_W-1:0] adc1_data;
  logic [RBX_GAIN_W-1:0] agc1_gain;
  logic [RBX_TC_TDATA_W-1:0] tc1_tdata;
  logic tc1_tvalid;
  logic tc1_tready;
  logic tc1_bit;
  logic tc1_clk;
  logic tc1_lock;

  real if_sample;
  real bb_i;
  real bb_q;
  real carrier_phase;
  real code_phase;
  real if_sample1;
  real carrier_phase1;

  rbx_top #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .adc_data  (adc_data),
      .dac_data  (dac_data),
      .agc_gain  (agc_gain),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .tc_tdata  (tc_tdata),
      .tc_tvalid (tc_tvalid),
      .tc_tready (tc_tready),
      .tc_bit    (tc_bit),
      .tc_clk    (tc_clk),
      .tc_lock   (tc_lock),
      .tm_data   (tm_data),
      .tm_clk    (tm_clk),
      .pps       (pps),
      .adc1_data (adc1_data),
      .agc1_gain (agc1_gain),
      .tc1_tdata (tc1_tdata),
      .tc1_tvalid(tc1_tvalid),
      .tc1_tready(tc1_tready),
      .tc1_bit   (tc1_bit),
      .tc1_clk   (tc1_clk),
      .tc1_lock  (tc1_lock)
  );

  rbx_uplink_gen #(
      .SEED    (1),
      .CHANNELS(CHANNELS)
  ) u_gen (
      .clk           (clk),
      .if_sample     (if_sample),
      .bb_i          (bb_i),
      .bb_q          (bb_q),
      .carrier_phase (carrier_phase),
      .code_phase    (code_phase),
      .if_sample1    (if_sample1),
      .carrier_phase1(carrier_phase1)
  );

  rbx_adc_model #(
      .ADC_W (RBX_ADC_W),
      .GAIN_W(RBX_GAIN_W)
  ) u_adc (
      .clk      (clk),
      .if_sample(if_sample),
      .agc_gain (agc_gain),
      .adc_data (adc_data)
  );

  // channel 1's converter and VGA, fed by the generator's second antenna
  rbx_adc_model #(
      .ADC_W (RBX_ADC_W),
      .GAIN_W(RBX_GAIN_W)
  ) u_adc1 (
      .clk      (clk),
      .if_sample(if_sample1),
      .agc_gain (agc1_gain),
      .adc_data (adc1_data)
  );

  rbx_apb_bfm #(
      .ADDR_W(RBX_APB_AW),
      .DATA_W(RBX_APB_DW)
  ) u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  rbx_dac_monitor #(
      .DAC_W(RBX_DAC_W)
  ) u_dac (
      .clk     (clk),
      .dac_data(dac_data)
  );

  rbx_tm_source u_tm (
      .clk    (clk),
      .tm_clk (tm_clk),
      .tm_data(tm_data)
  );

  rbx_tc_sink u_tc (
      .clk      (clk),
      .rst_n    (rst_n),
      .tc_tdata (tc_tdata),
      .tc_tvalid(tc_tvalid),
      .tc_tready(tc_tready),
      .tc_bit   (tc_bit),
      .tc_clk   (tc_clk),
      .tc_lock  (tc_lock)
  );

  rbx_tc_sink #(
      .SEED(29)
  ) u_tc1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .tc_tdata (tc1_tdata),
      .tc_tvalid(tc1_tvalid),
      .tc_tready(tc1_tready),
      .tc_bit   (tc1_bit),
      .tc_clk   (tc1_clk),
      .tc_lock  (tc1_lock)
  );

  rbx_pps_model u_pps (.pps(pps));

  rbx_ref_model #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_ref (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // ---------------------------------------------------------------------
  // verdict and watchdog

  string test_name = "regs_top";
  longint unsigned watchdog_cycles = 2_000_000;
  int unsigned soft_errors = 0;
  bit verbose = 1'b0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // a failed check that lets the test finish its measurement
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      soft_errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
    end else if (verbose) begin
      $display("check passed at cycle %0d: %s", cycle, what);
    end
  endtask

  // the second channel's outputs must stay at zero in a one-channel build
  longint unsigned channel1_busy = 0;

  always @(posedge clk) begin
    if (CHANNELS == 1 && {agc1_gain, tc1_tdata, tc1_tvalid, tc1_bit, tc1_clk, tc1_lock} !== '0)
      channel1_busy <= channel1_busy + 1;
  end

  task automatic finish_test();
    int unsigned checker_errors;
    checker_errors = u_dut.u_turnaround_chk.fail_count + u_dut.u_sat_chk.fail_count +
        u_dut.u_sat1_chk.fail_count + u_dut.u_rgen_chk.fail_count + u_apb.protocol_errors +
        u_tc.protocol_errors + u_tc1.protocol_errors;
`ifdef RBX_TC_SERIAL_CHK
    checker_errors += u_dut.u_tc_serial_chk.fail_count + u_dut.u_tc1_serial_chk.fail_count;
`endif
    if (checker_errors != 0) fail($sformatf("%0d checker or protocol errors", checker_errors));
    if (channel1_busy != 0) fail($sformatf("channel 1 outputs not zero in %0d clocks", channel1_busy));
    if (soft_errors != 0) fail($sformatf("%0d checks failed", soft_errors));
    $display("%0d clocks, %0d turnaround checks, %0d chip-count checks in code lock", cycle,
             u_dut.u_turnaround_chk.check_count, u_dut.u_rgen_chk.check_count);
    $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

  // Test selection. Verilator inlines a task at every call site, so each test gets a process of
  // its own, which Verilator turns into a function of its own. `RBX_TEST_IF runs CALL when MATCH
  // holds, for a task that several test names share with different arguments.
  bit test_selected = 1'b0;
  bit test_claimed = 1'b0;

`define RBX_TEST_IF(MATCH, CALL) \
  initial begin \
    wait (test_selected); \
    if (MATCH) begin \
      test_claimed = 1'b1; \
      CALL; \
      finish_test(); \
    end \
  end
`define RBX_TEST(NAME, CALL) `RBX_TEST_IF(test_name == NAME, CALL)

  always @(posedge clk) begin
    if (cycle == watchdog_cycles) fail($sformatf("watchdog after %0d clocks", watchdog_cycles));
  end

  task automatic set_watchdog(input longint unsigned clocks);
    watchdog_cycles = cycle + clocks;
  endtask

  task automatic wait_clocks(input longint unsigned clocks);
    for (longint unsigned k = 0; k < clocks; k++) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // resets

  // both pins together, asynchronous assertion
  task automatic reset_all(input int clocks);
    rst_n   = 1'b0;
    presetn = 1'b0;
    u_ref.reset_registers();
    repeat (clocks) @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_n   = 1'b1;
    presetn = 1'b1;
  endtask

  task automatic pulse_rst_n(input int clocks);
    @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_n = 1'b0;
    u_ref.reset_core();
    repeat (clocks) @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    rst_n = 1'b1;
  endtask

  task automatic pulse_presetn(input int clocks);
    @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    presetn = 1'b0;
    u_ref.reset_registers();
    repeat (clocks) @(posedge clk);
    #(CLK_PERIOD_NS / 4.0);
    presetn = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // register access

  // Plain accesses are handed to this one process, which makes them on the APB and fails the test
  // on PSLVERR. Verilator copies a task into every place that calls it, so the APB handshake and
  // its checks then exist once rather than in every access of every test.
  logic [RBX_APB_AW-1:0] access_addr;
  logic [31:0] access_data;
  bit access_write;
  bit access_req = 1'b0;

  always begin
    bit err;
    wait (access_req);
    if (access_write) begin
      u_apb.write(access_addr, access_data, err);
      if (err) fail($sformatf("PSLVERR on write of 0x%08h to 0x%04h", access_data, access_addr));
    end else begin
      u_apb.read(access_addr, access_data, err);
      if (err) fail($sformatf("PSLVERR on read of 0x%04h", access_addr));
    end
    access_req = 1'b0;
  end

  task automatic reg_write(input logic [RBX_APB_AW-1:0] addr, input logic [31:0] data);
    wait (!access_req);
    access_write = 1'b1;
    access_addr = addr;
    access_data = data;
    access_req = 1'b1;
    wait (!access_req);
  endtask

  task automatic reg_write_expect(input logic [RBX_APB_AW-1:0] addr, input logic [31:0] data,
                                  input bit expect_err, input string what);
    bit err;
    u_apb.write(addr, data, err);
    check(err == expect_err, $sformatf(
          "%s: write 0x%04h PSLVERR %0d, expected %0d", what, addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [RBX_APB_AW-1:0] addr, output logic [31:0] data);
    wait (!access_req);
    access_write = 1'b0;
    access_addr = addr;
    access_req = 1'b1;
    wait (!access_req);
    data = access_data;
  endtask

  // Receiver page of the accesses below: 1 sends the receiver blocks, COMMIT, FLAGS, IRQ_EN and
  // IRQ_STATUS to channel 1's copies, so the unit helpers serve either channel. Other words
  // stay where they are.
  bit rx_page = 1'b0;

  function automatic logic [RBX_APB_AW-1:0] rx_addr(input logic [11:0] addr);
    bit paged;
    case (addr[11:8])
      RBX_BLK_DDC, RBX_BLK_AGC, RBX_BLK_ACQ, RBX_BLK_CPLL, RBX_BLK_TCD: paged = 1'b1;
      RBX_BLK_SYS:
      paged = addr == RBX_SYS_COMMIT || addr == RBX_SYS_FLAGS || addr == RBX_SYS_IRQ_EN ||
          addr == RBX_SYS_IRQ_STATUS;
      default: paged = 1'b0;
    endcase
    return {rx_page && paged, addr};
  endfunction

  task automatic cfg_write(input logic [3:0] block, input int word, input logic [31:0] data);
    reg_write(rx_addr(u_ref.cfg_addr(block, word)), data);
  endtask

  task automatic stat_read(input logic [3:0] block, input int word, output logic [31:0] data);
    reg_read(rx_addr(u_ref.stat_addr(block, word)), data);
  endtask

  // Commit groups and wait until the pending bits clear.
  task automatic commit(input logic [RBX_GRP_N-1:0] groups, input longint unsigned max_clocks);
    logic [31:0] pending;
    longint unsigned start;
    reg_write(rx_addr(RBX_SYS_COMMIT), 32'(groups));
    start = cycle;
    forever begin
      reg_read(rx_addr(RBX_SYS_COMMIT), pending);
      if ((pending[RBX_GRP_N-1:0] & groups) == '0) break;
      if (cycle - start > max_clocks)
        fail($sformatf("commit 0x%03h still pending after %0d clocks", groups, max_clocks));
    end
    if (rx_page) u_ref.commits_taken1(groups);
    else u_ref.commits_taken(groups);
  endtask

  task automatic read_flags(output logic [31:0] flags);
    reg_read(rx_addr(RBX_SYS_FLAGS), flags);
  endtask

  task automatic clear_flags();
    reg_write(rx_addr(RBX_SYS_FLAGS), '1);
  endtask

  // ---------------------------------------------------------------------
  // unit settings

  // carrier loop gain words from a noise bandwidth and a dump exponent
  function automatic logic [31:0] cpll_gain_word(input real gain);
    real k;
    int  shift;
    int  mant;
    k = gain / 65536.0;
    shift = $rtoi($floor($ln(65535.0 / k) / $ln(2.0)));
    if (shift < 0) shift = 0;
    if (shift > 63) shift = 63;
    mant = $rtoi($floor(k * (2.0 ** shift) + 0.5));
    if (mant > 65535) mant = 65535;
    return (32'(shift) << RBX_CPLL_K_SHIFT_LSB) | 32'(mant);
  endfunction

  task automatic cpll_gains(input real bl_hz, input int d, output logic [31:0] k1,
                            output logic [31:0] k2, output logic [31:0] k3);
    real w0;
    real t;
    real kn;
    w0 = bl_hz / 0.7845;
    t  = (2.0 ** d) * 125.0e-9;
    kn = TWO_PI * FS_HZ / (2.0 ** RBX_NCO_W);
    k1 = cpll_gain_word(2.4 * w0 / kn);
    k2 = cpll_gain_word(1.1 * w0 * w0 * t / kn);
    k3 = cpll_gain_word(w0 * w0 * w0 * t * t / kn);
  endtask

  typedef struct {
    real wide_bl_hz;
    int  wide_d;
    real track_bl_hz;
    int  track_d;
    real preset_hz;
    int  amp_shift;
    int  amp_floor;
    int  lock_win;
    real lock_frac;
    int  lock_count;
    int  loss_count;
    int  timeout;
  } cpll_setup_t;

  // The DDC turns an ADC tone of amplitude A into a complex tone of about
  // 2A, and the disabled AGC passes it. The floor is a quarter of the
  // carrier amplitude in dump units (wipe-off LSB times 256).
  function automatic int amp_floor_for(input real carrier_amp_fs);
    return $rtoi(carrier_amp_fs * 8191.0 * 2.0 * 256.0 / 4.0);
  endfunction

  function automatic cpll_setup_t cpll_default(input real preset_hz);
    cpll_setup_t s;
    s.wide_bl_hz = 1000.0;
    s.wide_d = 3;
    s.track_bl_hz = 300.0;
    s.track_d = 6;
    s.preset_hz = preset_hz;
    s.amp_shift = 4;
    s.amp_floor = amp_floor_for(0.5);
    s.lock_win = 14;
    s.lock_frac = 0.5;
    s.lock_count = 2;
    s.loss_count = 4;
    s.timeout = 0;
    void'($value$plusargs("WIDE_D=%d", s.wide_d));
    void'($value$plusargs("TRACK_D=%d", s.track_d));
    void'($value$plusargs("WIDE_BL=%f", s.wide_bl_hz));
    void'($value$plusargs("TRACK_BL=%f", s.track_bl_hz));
    return s;
  endfunction

  // Writes the shadow copy of the carrier loop, enabled, preset search. Like the register
  // accesses, it runs in a process of its own and exists once in Verilator's code.
  cpll_setup_t cpll_write_setup;
  bit cpll_write_req = 1'b0;

  always begin
    wait (cpll_write_req);
    cpll_write_now(cpll_write_setup);
    cpll_write_req = 1'b0;
  end

  task automatic cpll_write(input cpll_setup_t s);
    wait (!cpll_write_req);
    cpll_write_setup = s;
    cpll_write_req = 1'b1;
    wait (!cpll_write_req);
  endtask

  task automatic cpll_write_now(input cpll_setup_t s);
    logic [31:0] k1, k2, k3;
    longint preset;
    preset = u_ref.hz_to_fcw(s.preset_hz);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_LO, preset[31:0]);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_HI, 32'(preset[39:32]));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOOP,
              (32'(s.wide_d) << RBX_CPLL_LOOP_WIDE_D_LSB) |
              (32'(s.track_d) << RBX_CPLL_LOOP_TRACK_D_LSB) |
              (32'(s.amp_shift) << RBX_CPLL_LOOP_AMP_SHIFT_LSB));
    cpll_gains(s.wide_bl_hz, s.wide_d, k1, k2, k3);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K1, k1);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K2, k2);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_WIDE_K3, k3);
    cpll_gains(s.track_bl_hz, s.track_d, k1, k2, k3);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K1, k1);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K2, k2);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TRACK_K3, k3);
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR, 32'(s.amp_floor));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOCK,
              (32'(s.lock_win) << RBX_CPLL_LOCK_WIN_LSB) | (32'($rtoi(s.lock_frac * 65536.0
              )) << RBX_CPLL_LOCK_FRAC_LSB));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOCK_COUNT,
              (32'(s.lock_count) << RBX_CPLL_LOCK_CNT_LSB) |
              (32'(s.loss_count) << RBX_CPLL_LOSS_CNT_LSB));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_TIMEOUT, 32'(s.timeout));
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_CTRL,
              (32'd1 << RBX_CPLL_CTRL_EN) | (32'd1 << RBX_CPLL_CTRL_PRESET_EN));
  endtask

  task automatic ddc_enable();
    cfg_write(RBX_BLK_DDC, RBX_DDC_W_CTRL, 32'd1 << RBX_DDC_CTRL_EN);
  endtask

  task automatic xnco_write(input bit enable, input bit coherent, input int m, input int n,
                            input real noncoherent_hz);
    longint fcw;
    fcw = u_ref.hz_to_fcw(noncoherent_hz);
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_M, 32'(m));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_N, 32'(n));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_FREQ_LO, fcw[31:0]);
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_FREQ_HI, 32'(fcw[39:32]));
    cfg_write(RBX_BLK_XNCO, RBX_XNCO_W_CTRL,
              (32'(enable) << RBX_XNCO_CTRL_EN) | (32'(coherent) << RBX_XNCO_CTRL_COHERENT));
  endtask

  `include "rbx_tb_units.svh"

  // ---------------------------------------------------------------------
  // carrier observation

  function automatic bit carrier_locked();
    return u_dut.cpll_lock === 1'b1;
  endfunction


  function automatic real cpll_phase_cycles();
    return $itor(u_dut.cpll_phase) / (2.0 ** RBX_NCO_W);
  endfunction

  // Carrier phase error: uplink NCO against the generator's true phase,
  // both unwrapped here, with a delay line that aligns the generator to the
  // NCO's view of it.
  localparam int TRUE_DELAY_MAX = 1024;
  real true_phase_hist[TRUE_DELAY_MAX];
  int true_phase_wr = 0;
  int true_phase_delay = 0;
  real nco_unwrapped = 0.0;
  real nco_last = 0.0;
  real phase_error_cycles = 0.0;
  bit phase_from_channel1 = 1'b0;

  always @(negedge clk) begin
    real now;
    real step;
    true_phase_hist[true_phase_wr] = phase_from_channel1 ? carrier_phase1 : carrier_phase;
    true_phase_wr = (true_phase_wr + 1) % TRUE_DELAY_MAX;
    now = $isunknown(u_dut.cpll_phase) ? 0.0 : cpll_phase_cycles();
    step = now - nco_last;
    step = step - $floor(step + 0.5);
    nco_unwrapped = nco_unwrapped + step;
    nco_last = now;
    phase_error_cycles = true_phase_hist[(true_phase_wr - 1 - true_phase_delay +
                                          2 * TRUE_DELAY_MAX) % TRUE_DELAY_MAX] - nco_unwrapped;
  end

  longint unsigned wait_lock_max;
  longint unsigned wait_lock_clocks;
  bit wait_lock_req = 1'b0;

  always begin
    wait (wait_lock_req);
    wait_lock_now(wait_lock_max, wait_lock_clocks);
    wait_lock_req = 1'b0;
  end

  task automatic wait_lock(input longint unsigned max_clocks, output longint unsigned clocks);
    wait (!wait_lock_req);
    wait_lock_max = max_clocks;
    wait_lock_req = 1'b1;
    wait (!wait_lock_req);
    clocks = wait_lock_clocks;
  endtask

  task automatic wait_lock_now(input longint unsigned max_clocks, output longint unsigned clocks);
    longint unsigned start;
    start = cycle;
    while (!carrier_locked()) begin
      @(posedge clk);
      if (verbose && (cycle - start) % 65536 == 0) begin
        logic [31:0] state;
        logic [31:0] amplitude;
        logic [31:0] lock_iq;
        logic [31:0] lock_run;
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_STATE, state);
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_AMPLITUDE, amplitude);
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_IQ, lock_iq);
        stat_read(RBX_BLK_CPLL, RBX_CPLL_S_LOCK_RUN, lock_run);
        $display("  %0d: STATE 0x%08h AMPLITUDE %0d LOCK_IQ %0d/%0d LOCK_RUN 0x%04h error %.3f",
                 cycle, state, $signed(amplitude[23:0]), $signed(lock_iq[15:0]),
                 $signed(lock_iq[31:16]), lock_run[15:0], phase_error_cycles);
      end
      if (cycle - start > max_clocks)
        fail($sformatf("no carrier lock within %0d clocks", max_clocks));
    end
    clocks = cycle - start;
  endtask

  // running statistics of a residual sampled every clock
  typedef struct {
    longint n;
    real sum;
    real sum_sq;
    real low;
    real high;
  } stats_t;

  function automatic stats_t stats_empty();
    stats_t s;
    s.n = 0;
    s.sum = 0.0;
    s.sum_sq = 0.0;
    s.low = 1.0e300;
    s.high = -1.0e300;
    return s;
  endfunction

  function automatic stats_t stats_add(input stats_t s, input real x);
    stats_t r;
    r = s;
    r.n = r.n + 1;
    r.sum = r.sum + x;
    r.sum_sq = r.sum_sq + x * x;
    if (x < r.low) r.low = x;
    if (x > r.high) r.high = x;
    return r;
  endfunction

  function automatic real stats_mean(input stats_t s);
    return (s.n > 0) ? s.sum / s.n : 0.0;
  endfunction

  function automatic real stats_rms_about_mean(input stats_t s);
    real m;
    if (s.n < 2) return 0.0;
    m = s.sum / s.n;
    return $sqrt((s.sum_sq / s.n - m * m) > 0.0 ? (s.sum_sq / s.n - m * m) : 0.0);
  endfunction

  // Downlink against M/N times the true uplink phase, on every clock.
  bit coherence_on = 1'b0;
  real coherence_ratio = 1.0;
  stats_t coherence;

  always @(negedge clk) begin
    if (coherence_on)
      coherence = stats_add(coherence, u_dac.phase_cycles - coherence_ratio * carrier_phase);
  end

  task automatic coherence_start(input int m, input int n);
    coherence_ratio = $itor(m) / $itor(n);
    coherence = stats_empty();
    coherence_on = 1'b1;
  endtask

  task automatic coherence_stop();
    coherence_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // common scenario pieces

  // Uplink at amp (ADC full-scale units) with a Doppler offset and rate.
  task automatic uplink_carrier(input real amp, input real offset_hz, input real rate_hz_s,
                                input real cn0_dbhz);
    u_gen.set_carrier(amp, offset_hz, rate_hz_s);
    u_gen.set_cn0(cn0_dbhz);
    u_gen.set_tc(0.0, 0.0, 0.0, 0);
    u_gen.set_ranging(0.0, 0.0, 1);
    u_gen.set_phase_noise(0.0, 0.0);
    u_gen.set_enable(1'b1);
  endtask

  // Carrier amplitude that puts the IF noise at noise_rms (ADC full-scale
  // units) for a given C/N0, so the ADC does not clip on noise. The
  // generator's IF noise variance is amp^2 fs / (4 C/N0).
  function automatic real uplink_amp_for_cn0(input real cn0_dbhz, input real noise_rms);
    return noise_rms * $sqrt(4.0 * (10.0 ** (cn0_dbhz / 10.0)) / FS_HZ);
  endfunction

  task automatic start_up();
    int start_clocks;
    start_clocks = 4 + $urandom_range(0, 5);
    u_adc.set_vga(0.25, 8, 1.0, 0.0);
    u_adc1.set_vga(0.25, 8, 1.0, 0.0);
    reset_all(start_clocks);
    repeat (4) @(posedge clk);
  endtask

  `include "lock_track.svh"
  `include "lock_mod.svh"
  `include "bw_commit_ramp.svh"
  `include "reset_tests.svh"
  `include "coh_switch.svh"
  `include "agc_step.svh"
  `include "agc_constant.svh"
  `include "sfdr.svh"
  `include "dlmod_phase.svh"
  `include "regs_top.svh"
  `include "phase_err_short.svh"
  `include "acq_common.svh"
  `include "acq_lock.svh"
  `include "acq_noise.svh"
  `include "review_narrow_reacq.svh"
  `include "review_false_lock_idle.svh"
  `include "review_commit_disable.svh"
  `include "review_reset_assert.svh"
`ifdef RBX_RNG_TESTS
  `include "rng_common.svh"
  `include "rng_delay.svh"
  `include "rng_acq.svh"
  `include "rng_loss.svh"
  `include "rng_coh_switch.svh"
  `include "rng_jitter.svh"
  `include "rng_arrival.svh"
  `include "rng_fold_bins.svh"
  `include "rng_status.svh"
  `RBX_TEST_IF(rng_delay_point(test_name), test_rng_delay(rng_point_doppler_hz, rng_point_rate))
  `RBX_TEST_IF(rng_delay_sub_point(test_name), test_rng_delay_sub(rng_point_doppler_hz, rng_point_rate))
  `RBX_TEST_IF(rng_arrival_point(test_name), test_rng_arrival(rng_arrival_rate, rng_arrival_carrier_deg, rng_arrival_first, rng_arrival_count))
  `RBX_TEST("sfdr_ranging", test_sfdr_ranging())
  `RBX_TEST("rng_phase_sweep", test_rng_phase_sweep())
  `RBX_TEST("rng_code_acq", test_rng_code_acq())
  `RBX_TEST("rng_status_freq", test_rng_status_freq())
  `RBX_TEST("rng_noise", test_rng_noise())
  `RBX_TEST("rng_wrap", test_rng_wrap())
  `RBX_TEST("rng_loss", test_rng_loss())
  `RBX_TEST("rng_coh_switch", test_rng_coh_switch())
  `RBX_TEST("rng_jitter_top", test_rng_jitter_top())
  `RBX_TEST("rng_fold_bins", test_rng_fold_bins())
`endif
`ifdef RBX_TC_TESTS
  `define RBX_TC_COMMON
`endif
`ifdef RBX_TC_LOCK_TESTS
  `define RBX_TC_COMMON
`endif
`ifdef RBX_FIGURE_TESTS
  `define RBX_TC_COMMON
`endif
`ifdef RBX_DUAL_TESTS
  `define RBX_TC_COMMON
`endif
`ifdef RBX_SWITCH_TESTS
  `define RBX_TC_COMMON
`endif
`ifdef RBX_TC_COMMON
  // The telecommand tests are built apart, like the ranging tests.
  int tc_ref_fed = 0;
  always @(posedge clk) begin
    while (tc_ref_fed < u_gen.tc_sent.size()) begin
      u_tc.ref_push(u_gen.tc_sent[tc_ref_fed], u_gen.tc_sent_clock[tc_ref_fed]);
      u_tc1.ref_push(u_gen.tc_sent[tc_ref_fed], u_gen.tc_sent_clock[tc_ref_fed]);
      tc_ref_fed++;
    end
  end
  `include "tc_common.svh"
`endif
`ifdef RBX_TC_TESTS
  `include "tc_rates.svh"
  `include "tc_stream.svh"
  `include "tc_commit.svh"
  `include "tc_step.svh"
  `include "tc_reset.svh"
  `include "tc_cmdrx.svh"
`ifdef RBX_TC_SERIAL_CHK
  // these read the serial checker, which a netlist run does not bind
  `include "tc_serial.svh"
  `RBX_TEST("tc_serial_rule", test_tc_serial_rule())
  `RBX_TEST("tc_serial_presetn", test_tc_serial_presetn())
  `include "tc_late.svh"
  `RBX_TEST("tc_late_start", test_tc_late_start())
  `include "tc_false_lock.svh"
  `RBX_TEST_IF(test_name == "tc_false_lock_start" || test_name == "tc_false_lock_wait", test_tc_false_lock_start())
`endif
`endif
`ifdef RBX_DUAL_TESTS
  // both uplink channels, and channel 1's pages in either channel count
  `include "dual_common.svh"
  `include "dual_lock_cmd.svh"
  `include "dual_pages.svh"
  `include "dual_ref.svh"
  `include "dual_reset_relock.svh"
  `RBX_TEST_IF(test_name == "dual_lock_cmd" || test_name == "dual_lock_cmd_regen", test_dual_lock_cmd())
  `RBX_TEST_IF(test_name == "dual_pages" || test_name == "dual_pages_one", test_dual_pages())
  `RBX_TEST("dual_step_20db", test_dual_step_20db())
  `RBX_TEST("dual_startup_blocked", test_dual_startup_blocked())
  `RBX_TEST("dual_both_loss", test_dual_both_loss())
  `RBX_TEST("dual_relock_stays", test_dual_relock_stays())
  `RBX_TEST("dual_reset_relock", test_dual_reset_relock())
`endif
`ifdef RBX_TC_LOCK_TESTS
  // bits under lock from the first, and the carrier taken away while commands flow
  `include "tc_lock.svh"
  `RBX_TEST_IF(tc_lock_point(test_name), test_tc_lock(tc_lock_rate, tc_lock_sc_hz, tc_lock_seed))
  `RBX_TEST("tc_carrier_outage", test_tc_carrier_outage())
`endif
`ifdef RBX_FIGURE_TESTS
  // carrier phase error and telecommand loss at full length through the AGC on either channel,
  // outside CI
  `include "figures_common.svh"
  `include "phase_err_top.svh"
  `include "tc_lock.svh"
  `include "tc_loss_top.svh"
  `RBX_TEST_IF(test_name == "phase_err_top" || test_name == "phase_err_top_ch1", test_phase_err_top(test_name == "phase_err_top_ch1"))
  `RBX_TEST_IF(test_name == "tc_loss_top" || test_name == "tc_loss_top_ch1", test_tc_loss_top(test_name == "tc_loss_top_ch1"))
`endif
`ifdef RBX_MEAS_TESTS
  // The measurement-latch and transparent tests are built apart as well, one list per build.
  `include "meas_common.svh"
  `include "meas_latch.svh"
  `RBX_TEST_IF(test_name == "meas_pps_p150k" || test_name == "meas_pps_transp", test_meas_pps(150.0e3))
  `RBX_TEST_IF(test_name == "meas_pps_m150k" || test_name == "meas_pps_cmdrx", test_meas_pps(-150.0e3))
  `RBX_TEST_IF(test_name == "meas_sw" || test_name == "meas_sw_transp" || test_name == "meas_sw_cmdrx", test_meas_sw())
`endif
`ifdef RBX_MEAS_CODE_TESTS
  `include "transp_common.svh"
  `include "meas_code.svh"
  `include "transp_coh_switch.svh"
  `RBX_TEST("meas_code_p60k", test_meas_code(60.0e3))
  `RBX_TEST("meas_code_m200k", test_meas_code(-200.0e3))
  `RBX_TEST("regen_coh_switch", test_coh_switch_ranging())
`endif
`ifdef RBX_SWITCH_TESTS
  // reference switch and channel reset with two channels, regenerative build
  `include "transp_common.svh"
  `include "rng_delay.svh"
  `include "ref_switch_common.svh"
  `include "dual_switch.svh"
  `include "dual_chan_reset.svh"
  `include "dual_hold_offsets.svh"
  `RBX_TEST_IF(fade_switch_point(test_name), test_dual_fade_switch(fade_switch_doppler_hz))
  `RBX_TEST("dual_fixed_switch", test_dual_fixed_switch())
  `RBX_TEST("dual_switch_rows", test_dual_switch_rows())
  `RBX_TEST("dual_commits_after_switch", test_dual_commits_after_switch())
  `RBX_TEST("dual_hold_other", test_dual_hold_other())
  `RBX_TEST("dual_chan_reset", test_dual_chan_reset())
  `RBX_TEST("dual_hold_offsets", test_dual_hold_offsets())
  // STATE.BUSY and READY across reference switches
  `include "xnco_status.svh"
  `include "xnco_switch_status.svh"
  `RBX_TEST("xnco_switch_status", test_xnco_switch_status())
`endif
`ifdef RBX_SWITCH_TRANSP_TESTS
  `include "transp_common.svh"
  `include "ref_switch_common.svh"
  `include "dual_transp_switch.svh"
  `RBX_TEST("dual_transp_switch", test_dual_transp_switch())
`endif
`ifdef RBX_TRANSP_TESTS
  `include "transp_common.svh"
  `include "transp_delay.svh"
  `include "transp_filter.svh"
  `include "transp_sfdr.svh"
  `include "transp_coh_switch.svh"
  `include "transp_probe.svh"
  `RBX_TEST_IF(transp_delay_point(test_name), test_transp_delay(transp_point_doppler_hz, transp_point_rate, transp_point_code))
  `RBX_TEST("transp_probe_m200k", test_transp_probe(-200.0e3, 2.0e6))
  `RBX_TEST("transp_probe_0", test_transp_probe(0.0, 2.0e6))
  `RBX_TEST("transp_probe_p200k", test_transp_probe(200.0e3, 2.0e6))
  `RBX_TEST("transp_arrival_sweep", test_transp_arrival_sweep(2.0e6))
  `RBX_TEST("transp_arrival_sweep_100k", test_transp_arrival_sweep(100.0e3))
  `RBX_TEST_IF(transp_long_point(test_name), test_transp_delay_long(transp_point_doppler_hz, transp_point_rate, TRANSP_LONG_CLOCKS, RNG_DELAY_TOL_NS))
  `RBX_TEST_IF(transp_short_point(test_name), test_transp_delay_long(transp_point_doppler_hz, transp_point_rate, TRANSP_SHORT_CLOCKS, TRANSP_SHORT_BOUND_NS))
  `RBX_TEST("transp_filter", test_transp_filter())
  `RBX_TEST("transp_sfdr", test_transp_sfdr())
  `RBX_TEST("transp_coh_switch", test_coh_switch_ranging())
`endif

  // ---------------------------------------------------------------------
  // test selection

  real point_offset_hz;
  real point_rate_hz_s;
  int point_m;
  int point_n;

  function automatic void set_point(input real offset_hz, input real rate_hz_s, input int m,
                                    input int n);
    point_offset_hz = offset_hz;
    point_rate_hz_s = rate_hz_s;
    point_m = m;
    point_n = n;
  endfunction

  function automatic bit lock_track_point(input string name);
    case (name)
      "lock_track_m200k": set_point(-200.0e3, 0.0, 3599, 3344);
      "lock_track_m100k": set_point(-100.0e3, 0.0, 240, 221);
      "lock_track_0": set_point(0.0, 0.0, 880, 749);
      "lock_track_p100k": set_point(100.0e3, 0.0, 3599, 3344);
      "lock_track_p200k": set_point(200.0e3, 0.0, 240, 221);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit acq_lock_point(input string name);
    case (name)
      "acq_lock_0": set_point(0.0, 10.0e3, 0, 0);
      "acq_lock_p100k": set_point(100.0e3, 10.0e3, 0, 0);
      "acq_lock_m100k": set_point(-100.0e3, -10.0e3, 0, 0);
      "acq_lock_p195k": set_point(195.0e3, 10.0e3, 0, 0);
      "acq_lock_m195k": set_point(-195.0e3, -10.0e3, 0, 0);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // The base tests are built from dv/tb/top_files.f (RBX_BASE_TESTS) and the acquisition and review
  // tests from dv/tb/top_acq_files.f (RBX_ACQ_TESTS), so that each build compiles only its own tests.
`ifdef RBX_BASE_TESTS
  `RBX_TEST_IF(lock_track_point(test_name), test_lock_track(point_offset_hz, point_m, point_n))
  `RBX_TEST("lock_mod_d3", test_lock_mod_d3())
  `RBX_TEST("lock_low_snr", test_lock_low_snr())
  `RBX_TEST("bw_commit_ramp", test_bw_commit_ramp())
  `RBX_TEST("reset_core", test_reset_core())
  `RBX_TEST("reset_apb", test_reset_apb())
  `RBX_TEST("reset_commit_race", test_reset_commit_race())
  `RBX_TEST("coh_switch", test_coh_switch())
  `RBX_TEST("agc_step", test_agc_step())
  `RBX_TEST("agc_constant", test_agc_constant())
  `RBX_TEST_IF(test_name == "sfdr_carrier" || test_name == "sfdr_tm", test_sfdr(test_name == "sfdr_tm"))
  `RBX_TEST("dlmod_phase", test_dlmod_phase())
  `RBX_TEST("regs_top", test_regs_top())
  `RBX_TEST("phase_err_short", test_phase_err_short())
`endif
`ifdef RBX_ACQ_TESTS
  `RBX_TEST_IF(acq_lock_point(test_name), test_acq_lock(point_offset_hz, point_rate_hz_s))
  `RBX_TEST("acq_reacquire", test_acq_reacquire())
  `RBX_TEST("acq_readout_snr20", test_acq_readout_snr20())
  `RBX_TEST("acq_noise_top", test_acq_noise_top())
  `RBX_TEST("lock_noise_alone", test_lock_noise_alone())
  `RBX_TEST("review_narrow_reacq", test_review_narrow_reacq())
  `RBX_TEST("review_false_lock_idle", test_review_false_lock_idle())
  `RBX_TEST("review_commit_disable", test_review_commit_disable())
  `RBX_TEST("review_reset_assert", test_review_reset_assert())
  // turnaround commits against the apply, and the carrier loop's events
  `include "xnco_commit.svh"
  `include "cpll_events.svh"
  `RBX_TEST("review_xnco_sweep", test_xnco_commit_sweep())
  `RBX_TEST("review_xnco_held", test_xnco_commit_held())
  `RBX_TEST("review_false_lock_once", test_cpll_false_lock_once())
  `RBX_TEST("review_sat_preset", test_cpll_sat_preset())
  // pairs, triples and random streams of turnaround commits
  `include "xnco_multi.svh"
  `RBX_TEST_IF(test_name == "xnco_pairs_track" || test_name == "xnco_pairs_track_full", test_xnco_pairs_track(test_name == "xnco_pairs_track_full"))
  `RBX_TEST_IF(test_name == "xnco_pairs_held" || test_name == "xnco_pairs_held_full", test_xnco_pairs_held(test_name == "xnco_pairs_held_full"))
  `RBX_TEST("xnco_apply_limit", test_xnco_apply_limit())
  `RBX_TEST("xnco_random_words", test_xnco_random_words(300))
  `RBX_TEST_IF(test_name == "xnco_random" || test_name == "xnco_random_long", test_xnco_random(test_name == "xnco_random_long" ? 10000 : 1000))
  // commit orders around a held apply
  `include "xnco_order.svh"
  `RBX_TEST("xnco_disable_held", test_xnco_disable_held())
  `RBX_TEST("xnco_write_after_take", test_xnco_write_after_take())
  // STATE.BUSY and READY at every offset from the carrier word
  `include "xnco_status.svh"
  `RBX_TEST("xnco_status", test_xnco_status())
  // carrier loop register limits and the hand-over at them
  `include "cpll_limits.svh"
  `RBX_TEST("cpll_settle_min", test_cpll_settle_min())
  `RBX_TEST("cpll_ratio_max", test_cpll_ratio_max())
  `RBX_TEST("regs_cpll_limits", test_regs_cpll_limits())
`endif

  // The processes above claim their test in the first time step, and a name that none of them
  // claims must be one of the case items below.
  initial begin
    int unsigned seed;
    void'($value$plusargs("TEST=%s", test_name));
    if ($test$plusargs("VERBOSE")) verbose = 1'b1;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("test %s, build %0d", test_name, BUILD);
    test_selected = 1'b1;
    #1;
    case (test_name)
`ifdef RBX_TC_TESTS
      "tc_32k_64k": test_tc_32k_64k();
      "tc_1k_16k": test_tc_1k_16k();
      "tc_idle_32k": test_tc_idle_32k();
      "tc_4bps_2k": test_tc_4bps(2.0e3, 150.0e3);
      "tc_4bps_64k": test_tc_4bps(64.0e3, 190.0e3);
      "tc_stream_random": test_tc_stream_random();
      "tc_overflow": test_tc_overflow();
      "tc_lock_drop_queued": test_tc_lock_drop_queued();
      "tc_carrier_loss": test_tc_carrier_loss();
      "tc_signal_step": test_tc_signal_step();
      "tc_commit_running": test_tc_commit_running();
      "tc_commit_idle": test_tc_commit_idle();
      "tc_reset_core": test_tc_reset_core();
      "tc_reset_apb": test_tc_reset_apb();
      "tc_cmdrx": test_tc_cmdrx();
`endif
      default: if (!test_claimed) fail("unknown test name");
    endcase
    if (!test_claimed) finish_test();
  end

  // Tests added after the selection above, because the simulator seeds each process by its place
  // in the source and a process placed earlier would change the stimulus of every later test.
`ifdef RBX_TC_SERIAL_CHK
`ifdef RBX_TC_TESTS
  `define RBX_TC_NOISE_TESTS
`endif
`ifdef RBX_DUAL_TESTS
  `define RBX_TC_NOISE_TESTS
`endif
`endif
`ifdef RBX_TC_NOISE_TESTS
  `include "tc_noise_lock.svh"
  `RBX_TEST_IF(tc_noise_point(test_name), test_tc_noise_lock(tc_noise_channel))
`endif
`ifdef RBX_DUAL_TESTS
  `define RBX_RESET_STATUS_TESTS
`endif
`ifdef RBX_TRANSP_TESTS
  `define RBX_RESET_STATUS_TESTS
`endif
`ifdef RBX_RESET_STATUS_TESTS
  // status words around the edges of a core reset and of a channel hold
  `include "reset_status.svh"
  `RBX_TEST_IF(test_name == "reset_status_dual" || test_name == "reset_status_dual_regen" || test_name == "reset_status_first" || test_name == "reset_status_first_transp", test_reset_status())
`endif

endmodule
