// rbx_rdll instance with register file, uplink and acquisition stand-ins for the unit testbenches

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint tick = 0;
  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog after %0d clocks", TEST_NAME, WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // register file stand-in: every configuration is loaded by a reload pulse
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg cfg_pending = 1'b0;
  reg cfg_reload = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;

  // stream and carrier stand-ins
  reg wo_valid = 1'b0;
  reg [15:0] wo_q = '0;
  reg [39:0] cpll_freq = '0;
  reg racq_load = 1'b0;
  reg [35:0] racq_phase = '0;

  wire [39:0] rdll_code_phase;
  wire [39:0] rdll_code_freq;
  wire rdll_chip_end;
  wire rdll_chip;
  wire rdll_chip_next;
  wire [35:0] rdll_comp_phase;
  wire [47:0] rdll_chip_count;
  wire rdll_fold_valid;
  wire [23:0] rdll_fold_q;
  wire [35:0] rdll_fold_phase;
  wire [41:0] rdll_comp_len;
  wire [383:0] rdll_comp_seq;
  wire [2:0] rdll_rclk_sel;
  wire rdll_code_lock;
  wire [1:0] rdll_state;
  wire evt_lock;
  wire evt_loss;
  wire evt_sat;

  rbx_rdll #(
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
      .wo_valid(wo_valid),
      .wo_i(16'd0),
      .wo_q(wo_q),
      .cpll_freq(cpll_freq),
      .cpll_lock(1'b1),
      .racq_load(racq_load),
      .racq_phase(racq_phase),
      .racq_done(1'b0),
      .racq_ok(1'b0),
      .rdll_code_phase(rdll_code_phase),
      .rdll_code_freq(rdll_code_freq),
      .rdll_chip_end(rdll_chip_end),
      .rdll_chip(rdll_chip),
      .rdll_chip_next(rdll_chip_next),
      .rdll_comp_phase(rdll_comp_phase),
      .rdll_chip_count(rdll_chip_count),
      .rdll_fold_valid(rdll_fold_valid),
      .rdll_fold_q(rdll_fold_q),
      .rdll_fold_phase(rdll_fold_phase),
      .rdll_comp_len(rdll_comp_len),
      .rdll_comp_seq(rdll_comp_seq),
      .rdll_rclk_sel(rdll_rclk_sel),
      .rdll_code_lock(rdll_code_lock),
      .rdll_state(rdll_state),
      .evt_lock(evt_lock),
      .evt_loss(evt_loss),
      .evt_sat(evt_sat)
  );

  // uplink model state
  real rc = 1.0e6;
  real theta0 = 0.0;
  bit composite = 1'b0;
  longint start_tick = 0;
  bit signal_on = 1'b0;
  // With the uplink off the strobe goes on with Q at zero, so the dumps keep coming.
  bit uplink_off = 1'b0;

  function automatic real theta_at(input longint t);
    theta_at = theta0 + rc * (t - start_tick) / SIG_CLOCK;
  endfunction

  function automatic real replica_at(input longint count, input reg [39:0] phase);
    replica_at = count + phase / 1099511627776.0;
  endfunction

  // measurement
  real err_sum = 0.0;
  integer err_count = 0;
  bit measuring = 1'b0;
  bit chip_end_seen = 1'b0;
  bit load_sent = 1'b0;
  longint load_delta = 0;
  real sample_theta = 0.0;
  real diff;

  // One process drives the strobe and samples and reads the DUT before its outputs move.
  always @(posedge clk) begin
    racq_load <= 1'b0;
    if (wo_valid && signal_on) begin
      diff = sample_theta - replica_at(rdll_chip_count, rdll_code_phase);
      if (measuring) begin
        err_sum   = err_sum + (diff - $floor(diff + 0.5));
        err_count = err_count + 1;
      end
    end

    // acquisition stand-in: the right phases for the chip after the next chip end
    if (chip_end_seen && rdll_state == RBX_RDLL_ST_ACQ && !load_sent) begin
      diff = theta_at(tick - 1) - replica_at(rdll_chip_count, rdll_code_phase);
      load_delta = longint'($floor(diff + 0.5));
      for (int k = 0; k < 6; k = k + 1) begin
        racq_phase[6*k+:6] <= (sig_len[k] >= 2) ?
            6'(sig_comp_phase(rdll_chip_count + 1 + load_delta, k)) : 6'd0;
      end
      racq_load <= 1'b1;
      load_sent = 1'b1;
    end
    chip_end_seen = rdll_chip_end;

    if (signal_on && ((tick + 1 - start_tick) % 8 == 0)) begin
      wo_valid <= 1'b1;
      sample_theta = theta_at(tick + 1);
      wo_q <= uplink_off ? 16'd0 :
          16'($rtoi($floor(AMPLITUDE * sig_value(sample_theta, rc, composite) + 0.5)));
    end else begin
      wo_valid <= 1'b0;
    end
  end

  // commit handshake as the register file does it
  integer ack_at_dump = 0;
  integer ack_count = 0;
  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending <= 1'b0;
      ack_count <= ack_count + 1;
      if (dut.rdll_dump_valid) ack_at_dump <= ack_at_dump + 1;
    end
  end

  // configuration
  task automatic set_word(input integer index, input [31:0] value);
    cfg_committed[32*index+:32] = value;
  endtask

  task automatic reload;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
  endtask

  task automatic setup_code;
    integer k;
    for (k = 0; k < 6; k = k + 1) begin
      sig_len[k] = 0;
      sig_weight[k] = 0;
      sig_offset[k] = 0;
      sig_seq[k] = 64'd0;
    end
    sig_len[0] = 2;
    sig_weight[0] = 1;
    sig_seq[0] = 64'b01;
    sig_offset[0] = 1;
    sig_len[1] = 7;
    sig_weight[1] = 1;
    sig_seq[1] = 64'b0100111;
    sig_offset[1] = 3;
    sig_len[2] = 11;
    sig_weight[2] = 1;
    sig_seq[2] = 64'b01000111011;
    sig_offset[2] = 5;
    sig_rclk = 0;
  endtask

  // Loop of natural frequency omega and damping 1, updated every 2^d samples. One chip of error gives about
  // 2.4 * 2^16 error LSBs, and one chip/s is 2^40 / 64e6 words.
  task automatic configure(input real rate, input real omega, input integer d, input bit quarter,
                           input bit aid, input [23:0] ratio);
    reg [39:0] word;
    integer k;
    real per_lsb;
    real k2;
    integer k2_shift;
    word = 40'(longint'(rate / SIG_CLOCK * 1099511627776.0));
    cfg_committed = '0;
    set_word(RBX_RDLL_W_CTRL,
             32'd1 | (32'(quarter) << RBX_RDLL_CTRL_QUARTER) |
             (32'(aid) << RBX_RDLL_CTRL_AID_EN) | (32'(d) << RBX_RDLL_CTRL_D_LSB) |
             (32'(11 - d) << RBX_RDLL_CTRL_AMP_SHIFT_LSB) | (32'((d >= 7) ? 4 : 50) << RBX_RDLL_CTRL_LOCK_CNT_LSB) |
             (32'((d >= 7) ? 4 : 50) << RBX_RDLL_CTRL_LOSS_CNT_LSB));
    set_word(RBX_RDLL_W_FREQ_LO, word[31:0]);
    set_word(RBX_RDLL_W_FREQ_HI, {24'd0, word[39:32]});
    per_lsb = 1099511627776.0 / SIG_CLOCK / (2.4 * 65536.0);
    set_word(RBX_RDLL_W_K1, {10'd0, 6'd0, 16'($rtoi(2.0 * omega * per_lsb + 0.5))});
    k2 = omega * omega * (2.0 ** d) / 8.0e6 * per_lsb;
    k2_shift = 0;
    while (k2 < 32768.0) begin
      k2 = k2 * 2.0;
      k2_shift++;
    end
    set_word(RBX_RDLL_W_K2, {10'd0, 6'(k2_shift), 16'($rtoi(k2 + 0.5))});
    set_word(RBX_RDLL_W_AID, {8'd0, ratio});
    set_word(RBX_RDLL_W_AMP_FLOOR, 32'd8000);
    set_word(RBX_RDLL_W_LOCK_THR, 32'd12000);
    for (k = 0; k < 6; k = k + 1) begin
      set_word(RBX_RDLL_W_COMP0 + k, {16'd0, 8'(sig_weight[k]), 1'b0, 7'(sig_len[k])});
      set_word(RBX_RDLL_W_SEQ0 + 2 * k, sig_seq[k][31:0]);
      set_word(RBX_RDLL_W_SEQ0 + 2 * k + 1, sig_seq[k][63:32]);
    end
  endtask
