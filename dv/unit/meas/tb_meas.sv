// rbx_meas against a cycle model: carrier cycle extension, PPS delay, collisions, overrun (200 k clocks).
// With +channels channel 1's carrier and the active reference are driven too (meas_channels).
module tb_meas;

  `include "rbx_meas_regs.vh"

  localparam int NCFG = RBX_MEAS_NCFG;
  localparam int NSTAT = RBX_MEAS_NSTAT;
  localparam int BUILD = 0;
  localparam int RUN = 200000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg  rst_n = 1'b0;
  reg  pps = 1'b0;
  wire pps_sync;

  rbx_sync #(
      .W(1)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps),
      .q    (pps_sync)
  );

  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;
  reg stat_rd = 1'b0;
  reg [4:0] stat_rd_index = '0;
  reg [39:0] nco_phase = '0;
  reg [39:0] nco_freq = '0;
  reg [63:0] rate = '0;
  reg [35:0] comp = '0;
  reg [39:0] code_phase = '0;
  reg [47:0] chips = '0;
  reg [39:0] nco1_phase = '0;
  reg [39:0] nco1_freq = '0;
  reg [63:0] rate1 = '0;
  reg ref_sel = 1'b0;
  bit channels = 1'b0;
  string test_name = "meas";
  wire evt_latch;
  wire evt_overrun;

  rbx_meas #(
      .BUILD(BUILD),
      .NCFG (NCFG),
      .NSTAT(NSTAT)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_shadow     (cfg_shadow),
      .cfg_committed  (cfg_committed),
      .cfg_reload     (cfg_reload),
      .cfg_pending    (cfg_pending),
      .cfg_ack        (cfg_ack),
      .stat_data      (stat_data),
      .stat_rd        (stat_rd),
      .stat_rd_index  (stat_rd_index),
      .pps_sync       (pps_sync),
      .cpll_phase     (nco_phase),
      .cpll_freq      (nco_freq),
      .cpll_rate      (rate),
      .cpll1_phase    (nco1_phase),
      .cpll1_freq     (nco1_freq),
      .cpll1_rate     (rate1),
      .ref_sel        (ref_sel),
      .rdll_comp_phase(comp),
      .rdll_code_phase(code_phase),
      .rdll_chip_count(chips),
      .evt_latch      (evt_latch),
      .evt_overrun    (evt_overrun)
  );

  rbx_meas_chk #(
      .NSTAT(NSTAT)
  ) u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .stat_data  (stat_data),
      .evt_latch  (evt_latch),
      .evt_overrun(evt_overrun)
  );

  // model state, all as seen in the clock that the current edge ends
  logic [71:0] m_phase72 = '0;
  logic [71:0] m_phase72_1 = '0;
  longint unsigned m_tag = 0;
  logic [31:0] m_active = '0;
  bit m_run = 1'b0;
  bit m_unread = 1'b0;
  bit [3:0] pps_samples = '0;
  logic [31:0] m_snap[NSTAT];
  logic [31:0] m_expect[NSTAT];
  bit m_evt_latch = 1'b0;
  bit m_evt_overrun = 1'b0;
  logic [15:0] m_seq = '0;

  int failures = 0;
  int latches = 0;
  int pps_latches = 0;
  int sw_latches = 0;
  int both_latches = 0;
  int overruns = 0;
  int read_in_latch = 0;
  int down_wraps = 0;
  int up_wraps = 0;
  int cycle_checks = 0;
  int ref_latches[2] = '{0, 0};
  int ch1_wraps = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failures++;
      if (failures < 12) $display("%0t: %s", $time, what);
    end
  endtask

  function automatic logic [31:0] word(input int k);
    return stat_data[32*k+:32];
  endfunction

  // The edge ends clock c: compare the outputs of clock c, then step the model to clock c + 1.
  always @(posedge clk) begin
    logic [71:0] next_phase;
    logic [71:0] next_phase1;
    bit sw_req;
    bit pps_req;
    bit latch;
    bit seq_read;
    bit overrun;
    if (rst_n) begin
      // outputs of clock c
      m_expect = m_snap;
      m_expect[RBX_MEAS_S_STATE] = {26'd0, 2'(BUILD), 1'b0, m_unread, m_active[1], m_active[0]};
      for (int k = 0; k < NSTAT; k++)
      check(word(k) === m_expect[k], $sformatf(
            "word %0d reads %h, expected %h", k, word(k), m_expect[k]));
      check(evt_latch === m_evt_latch && evt_overrun === m_evt_overrun, $sformatf(
            "events %b %b, expected %b %b", evt_latch, evt_overrun, m_evt_latch, m_evt_overrun));
      check(cfg_ack === (m_run && cfg_pending && !cfg_reload), "commit acknowledge");

      // requests in clock c
      sw_req = m_run && cfg_pending && !cfg_reload && cfg_shadow[RBX_MEAS_CTRL_EN] &&
          cfg_shadow[RBX_MEAS_CTRL_SW_LATCH];
      pps_req = pps_samples[2] && !pps_samples[3] && m_active[RBX_MEAS_CTRL_EN] &&
          m_active[RBX_MEAS_CTRL_PPS_EN];
      latch = sw_req || pps_req;
      seq_read = stat_rd && stat_rd_index == 5'(RBX_MEAS_S_SEQ);
      overrun = latch && m_unread && !seq_read;
      if (latch && seq_read) read_in_latch++;
      m_evt_latch   = latch;
      m_evt_overrun = overrun;
      if (latch) begin
        latches++;
        if (sw_req && pps_req) both_latches++;
        else if (sw_req) sw_latches++;
        else pps_latches++;
        if (overrun) overruns++;
        m_seq = m_seq + 16'd1;
        m_snap[RBX_MEAS_S_SEQ] = {12'd0, ref_sel, overrun, sw_req, pps_req, m_seq};
        ref_latches[ref_sel]++;
        m_snap[RBX_MEAS_S_CH1_CARR_CYCLES] = m_phase72_1[71:40];
        m_snap[RBX_MEAS_S_CH1_CARR_FRAC_LO] = m_phase72_1[31:0];
        m_snap[RBX_MEAS_S_CH1_CARR_FRAC_HI] = {24'd0, m_phase72_1[39:32]};
        m_snap[RBX_MEAS_S_CH1_DOPPLER_LO] = nco1_freq[31:0];
        m_snap[RBX_MEAS_S_CH1_DOPPLER_HI] = {{24{nco1_freq[39]}}, nco1_freq[39:32]};
        m_snap[RBX_MEAS_S_CH1_RATE_LO] = rate1[31:0];
        m_snap[RBX_MEAS_S_CH1_RATE_HI] = rate1[63:32];
        if (m_phase72_1[39:0] !== nco1_phase) begin
          failures++;
          $display("testbench channel 1 NCO and 72-bit model apart");
        end
        m_snap[RBX_MEAS_S_CARR_CYCLES] = m_phase72[71:40];
        m_snap[RBX_MEAS_S_CARR_FRAC_LO] = m_phase72[31:0];
        m_snap[RBX_MEAS_S_CARR_FRAC_HI] = {24'd0, m_phase72[39:32]};
        m_snap[RBX_MEAS_S_CODE_PHASE_LO] = {
          2'd0, comp[23:18], 2'd0, comp[17:12], 2'd0, comp[11:6], 2'd0, comp[5:0]
        };
        m_snap[RBX_MEAS_S_CODE_PHASE_HI] = {18'd0, comp[35:30], 2'd0, comp[29:24]};
        m_snap[RBX_MEAS_S_CHIP_FRAC] = code_phase[39:8];
        m_snap[RBX_MEAS_S_CHIPS_LO] = chips[31:0];
        m_snap[RBX_MEAS_S_CHIPS_HI] = {16'd0, chips[47:32]};
        m_snap[RBX_MEAS_S_DOPPLER_LO] = nco_freq[31:0];
        m_snap[RBX_MEAS_S_DOPPLER_HI] = {{24{nco_freq[39]}}, nco_freq[39:32]};
        m_snap[RBX_MEAS_S_RATE_LO] = rate[31:0];
        m_snap[RBX_MEAS_S_RATE_HI] = rate[63:32];
        m_snap[RBX_MEAS_S_TAG_LO] = m_tag[31:0];
        m_snap[RBX_MEAS_S_TAG_HI] = {16'd0, m_tag[47:32]};
        if (m_phase72[39:0] !== nco_phase) begin
          failures++;
          $display("testbench NCO and 72-bit model apart");
        end
        cycle_checks++;
      end

      // step to clock c + 1
      if (latch) m_unread = 1'b1;
      else if (seq_read || !m_active[RBX_MEAS_CTRL_EN]) m_unread = 1'b0;
      if (cfg_reload) m_active = cfg_committed[31:0];
      else if (m_run && cfg_pending) m_active = cfg_shadow[31:0];
      next_phase = m_phase72 + {{32{nco_freq[39]}}, nco_freq};
      if (next_phase[71:40] == m_phase72[71:40] + 32'd1) up_wraps++;
      if (next_phase[71:40] == m_phase72[71:40] - 32'd1) down_wraps++;
      m_phase72 = next_phase;
      next_phase1 = m_phase72_1 + {{32{nco1_freq[39]}}, nco1_freq};
      if (next_phase1[71:40] != m_phase72_1[71:40]) ch1_wraps++;
      m_phase72_1 = next_phase1;
      m_tag = m_tag + 1;
      m_run = 1'b1;
    end
    pps_samples = {pps_samples[2:0], pps};
  end

  // testbench NCO with the carrier NCO's register timing, and live code and rate inputs
  always @(posedge clk) begin
    if (rst_n) nco_phase <= nco_phase + nco_freq;
    if (rst_n) nco1_phase <= nco1_phase + nco1_freq;
  end

  // commit handshake as the register file does it
  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  task automatic commit(input bit en, input bit pps_en, input bit sw);
    @(posedge clk);
    cfg_shadow <= {29'($urandom), sw, pps_en, en};
    @(posedge clk);
    cfg_pending <= 1'b1;
    @(posedge clk);
    while (cfg_pending) @(posedge clk);
  endtask

  // one PPS pulse, its edge placed at a random point inside a clock
  task automatic pps_pulse(input int high_clocks);
    #($urandom_range(9, 1));
    pps = 1'b1;
    repeat (high_clocks) @(posedge clk);
    #($urandom_range(9, 1));
    pps = 1'b0;
  endtask

  task automatic random_freq();
    case ($urandom_range(
        5, 0
    ))
      0: nco_freq <= 40'h7F_FFFF_FFFF - 40'($urandom_range(1000, 0));
      1: nco_freq <= 40'h80_0000_0000 + 40'($urandom_range(1000, 0));
      2: nco_freq <= {$urandom, $urandom} & 40'hFF_FFFF_FFFF;
      3: nco_freq <= 40'($signed(32'($urandom_range(200000, 0)) - 32'sd100000));
      4: nco_freq <= '0;
      default: nco_freq <= 40'd1 << 32;
    endcase
  endtask

  // software reads: random status words, sometimes SEQ
  always @(posedge clk) begin
    stat_rd <= ($urandom_range(9, 0) == 0);
    stat_rd_index <= ($urandom_range(3, 0) == 0) ? 5'(RBX_MEAS_S_SEQ) : 5'($urandom_range(NSTAT - 1, 0));
    if ($urandom_range(3, 0) == 0) begin
      rate <= {$urandom, $urandom};
      comp <= {$urandom, $urandom};
      code_phase <= {$urandom, $urandom};
      chips <= {$urandom, $urandom};
    end
    if (channels && $urandom_range(3, 0) == 0) rate1 <= {$urandom, $urandom};
    if (channels && $urandom_range(99, 0) == 0) ref_sel <= ~ref_sel;
  end

  // channel 1's frequency, independent of channel 0's
  task automatic random_freq1();
    if (!channels) return;
    case ($urandom_range(
        3, 0
    ))
      0: nco1_freq <= 40'h7F_FFFF_FFFF - 40'($urandom_range(1000, 0));
      1: nco1_freq <= 40'h80_0000_0000 + 40'($urandom_range(1000, 0));
      2: nco1_freq <= {$urandom, $urandom} & 40'hFF_FFFF_FFFF;
      default: nco1_freq <= 40'($signed(32'($urandom_range(200000, 0)) - 32'sd100000));
    endcase
  endtask

  initial begin
    int tick;
    for (int k = 0; k < NSTAT; k++) m_snap[k] = '0;
    channels = $test$plusargs("channels");
    if (channels) test_name = "meas_channels";
    nco_freq = 40'h80_0000_0000;
    if (channels) nco1_freq = 40'h7F_FFFF_FF00;
    repeat (3) @(posedge clk);
    // leave reset with the reload of a committed word that has SW_LATCH set: no snapshot
    cfg_committed = 32'h7;
    cfg_shadow = 32'h7;
    rst_n <= 1'b1;
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
    repeat (20) @(posedge clk);
    check(word(RBX_MEAS_S_SEQ) == 0, "snapshot after a reload");

    // PPS edges and software latches at random points, with the frequency word jumping
    for (tick = 0; tick < RUN; tick += 250) begin
      if ($urandom_range(3, 0) == 0) random_freq();
      if ($urandom_range(3, 0) == 0) random_freq1();
      case ($urandom_range(
          7, 0
      ))
        0: commit(1'b1, 1'b1, 1'b1);
        1: commit(1'b1, 1'b1, 1'b0);
        2: commit(1'b1, 1'b0, 1'b1);
        3: commit(1'b0, 1'b1, 1'b1);
        default: ;
      endcase
      fork
        pps_pulse($urandom_range(6, 2));
        begin
          // a software latch in the same clock as the PPS latch, half of the time
          if ($urandom_range(1, 0) && cfg_committed[0]) begin
            cfg_shadow <= 32'h7;
            repeat (3) @(posedge clk);
            cfg_pending <= 1'b1;
          end
        end
      join
      repeat ($urandom_range(240, 180)) @(posedge clk);
      if ($urandom_range(3, 0) == 0) random_freq();
    end

    repeat (8) @(posedge clk);
    $display("%0d latches (%0d PPS, %0d software, %0d both in one clock), %0d overruns,", latches,
             pps_latches, sw_latches, both_latches, overruns);
    $display("%0d SEQ reads in a latch clock, %0d cycle checks, %0d up and %0d down wraps",
             read_in_latch, cycle_checks, up_wraps, down_wraps);
    check(pps_latches > 50 && sw_latches > 50 && both_latches > 20, "too few latches of a kind");
    check(overruns > 10 && read_in_latch > 0, "overrun cases not reached");
    check(up_wraps > 1000 && down_wraps > 1000, "too few cycle wraps");
    check(u_chk.fail_count == 0, "bound checker failures");
    if (channels) begin
      $display("%0d latches with reference 0, %0d with reference 1, %0d channel 1 cycle wraps",
               ref_latches[0], ref_latches[1], ch1_wraps);
      check(ref_latches[0] > 50 && ref_latches[1] > 50, "too few latches with each reference");
      check(ch1_wraps > 1000, "too few channel 1 cycle wraps");
    end
    if (failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %0d checks failed", test_name, failures);
      $fatal(1, test_name);
    end
  end

endmodule
