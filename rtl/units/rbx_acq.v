// FFT carrier acquisition
//
// Samples at 500 ksps fill one of two sample RAMs while the FFT engine works on the other, so a search
// never drops a sample. Each full block is transformed and its bin powers are added into the power RAM,
// and during the pass of the last block the peak finder picks the strongest bin in -410..410 and tests
// it against the noise floor. The result goes to the carrier loop as an NCO frequency word (bin * 2^23).
module rbx_acq #(
    parameter integer NCFG  = 3,
    parameter integer NSTAT = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                acq_valid,
    input  wire [        15:0] acq_i,
    input  wire [        15:0] acq_q,
    input  wire                acq_start,
    output wire                acq_done,
    output wire                acq_found,
    output wire [        39:0] acq_freq,
    output wire                evt_done,
    output wire                evt_fail
);

  // verilator lint_off UNUSEDPARAM
  // the include files define more names than this module uses
  `include "rbx_defs.vh"
  `include "rbx_acq_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer CFG_W = 32 * NCFG;
  localparam integer AW = RBX_ACQ_ADDR_W;
  localparam integer FREQ_SHIFT = 23;

  // search state
  reg  [      1:0] search_state_q;
  wire             decide_done;
  wire             decide_found;
  wire             search_idle = (search_state_q == RBX_ACQ_ST_IDLE);

  // active configuration, commits land at a decision or while no search runs
  wire [CFG_W-1:0] cfg_active;

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_ACQ_CFG_RESET),
      .EN_BIT   (32 * RBX_ACQ_W_CTRL + RBX_ACQ_CTRL_EN)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (decide_done),
      .idle         (search_idle),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      // verilator lint_off PINCONNECTEMPTY
      // the next-state terms below look at cfg_ack alone
      .cfg_load     (),
      // verilator lint_on PINCONNECTEMPTY
      .cfg_active   (cfg_active)
  );

  wire cfg_en = cfg_active[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_EN];
  wire cfg_cont = cfg_active[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_CONT];
  wire cfg_retry = cfg_active[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_RETRY];
  wire [RBX_ACQ_BLOCKS_W-1:0] cfg_last_block = cfg_active[32*RBX_ACQ_W_BLOCKS+RBX_ACQ_BLOCKS_LSB+:RBX_ACQ_BLOCKS_W];
  wire [RBX_ACQ_THRESH_W-1:0] cfg_threshold = cfg_active[32*RBX_ACQ_W_THRESH+RBX_ACQ_THRESH_LSB+:RBX_ACQ_THRESH_W];
  wire shadow_en = cfg_shadow[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_EN];

  // A commit taken on this edge already decides what follows, so a search that ends together with a commit
  // that clears CONT or RETRY does not start one more.
  wire next_en = cfg_ack ? shadow_en : cfg_en;
  wire next_cont = cfg_ack ? cfg_shadow[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_CONT] : cfg_cont;
  wire next_retry = cfg_ack ? cfg_shadow[32*RBX_ACQ_W_CTRL+RBX_ACQ_CTRL_RETRY] : cfg_retry;

  // search start, restart and stop
  wire search_restart = next_en && (acq_start || (next_cont && search_idle) ||
      (decide_done && (next_cont || (next_retry && !decide_found))));
  wire search_stop = !next_en || (decide_done && !search_restart);

  // sample capture, with the input halved (round half to even) for headroom
  reg [AW-1:0] fill_index_q;
  reg fill_bank_q;
  reg fill_write_q;
  reg [AW-1:0] fill_addr_q;
  reg [31:0] fill_data_q;
  reg [4:0] blocks_filled_q;
  reg [4:0] blocks_done_q;

  wire [15:0] fill_i_half = {acq_i[15], acq_i[15:1]} + {15'd0, acq_i[0] & acq_i[1]};
  wire [15:0] fill_q_half = {acq_q[15], acq_q[15:1]} + {15'd0, acq_q[0] & acq_q[1]};
  wire          fill_wanted = (search_state_q == RBX_ACQ_ST_SEARCH) &&
      (blocks_filled_q <= {1'b0, cfg_last_block});

  // block handover when the last word of a block is written and the engine is free
  wire engine_busy;
  wire fill_block_end = fill_write_q && (fill_addr_q == {AW{1'b1}});
  wire handover = fill_block_end && !engine_busy && !search_restart && !search_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_index_q <= {AW{1'b0}};
      fill_write_q <= 1'b0;
      fill_addr_q  <= {AW{1'b0}};
      fill_data_q  <= 32'd0;
    end else if (search_restart || search_stop) begin
      fill_index_q <= {AW{1'b0}};
      fill_write_q <= 1'b0;
    end else begin
      fill_write_q <= acq_valid && fill_wanted;
      if (acq_valid && fill_wanted) begin
        fill_addr_q  <= fill_index_q;
        fill_data_q  <= {fill_i_half, fill_q_half};
        fill_index_q <= fill_index_q + {{(AW - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // engine start and block bookkeeping
  reg  engine_start_q;
  reg  engine_first_q;
  reg  last_pass_q;
  wire engine_pass_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank_q     <= 1'b0;
      blocks_filled_q <= 5'd0;
      blocks_done_q   <= 5'd0;
      engine_start_q  <= 1'b0;
      engine_first_q  <= 1'b0;
      last_pass_q     <= 1'b0;
    end else begin
      engine_start_q <= handover;
      if (search_restart || search_stop) begin
        blocks_filled_q <= 5'd0;
        last_pass_q     <= 1'b0;
        if (search_restart) begin
          blocks_done_q <= 5'd0;
        end
      end else begin
        if (handover) begin
          fill_bank_q     <= !fill_bank_q;
          blocks_filled_q <= blocks_filled_q + 5'd1;
          engine_first_q  <= (blocks_filled_q == 5'd0);
          last_pass_q     <= (blocks_filled_q == {1'b0, cfg_last_block});
        end
        if (engine_pass_done) begin
          blocks_done_q <= blocks_done_q + 5'd1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_state_q <= RBX_ACQ_ST_IDLE;
    end else if (search_restart) begin
      search_state_q <= RBX_ACQ_ST_SEARCH;
    end else if (search_stop) begin
      search_state_q <= RBX_ACQ_ST_IDLE;
    end else if (engine_pass_done && last_pass_q) begin
      search_state_q <= RBX_ACQ_ST_DECIDE;
    end
  end

  // sample RAMs, one filling while the engine owns the other
  wire          eng_ce;
  wire          eng_we;
  wire [AW-1:0] eng_addr;
  wire [  31:0] eng_wdata;
  wire [  31:0] bank0_rdata;
  wire [  31:0] bank1_rdata;

  wire          bank0_fill = !fill_bank_q;
  wire          bank0_ce = bank0_fill ? fill_write_q : eng_ce;
  wire          bank0_we = bank0_fill ? 1'b1 : eng_we;
  wire [AW-1:0] bank0_addr = bank0_fill ? fill_addr_q : eng_addr;
  wire [  31:0] bank0_wdata = bank0_fill ? fill_data_q : eng_wdata;
  wire          bank1_ce = bank0_fill ? eng_ce : fill_write_q;
  wire          bank1_we = bank0_fill ? eng_we : 1'b1;
  wire [AW-1:0] bank1_addr = bank0_fill ? eng_addr : fill_addr_q;
  wire [  31:0] bank1_wdata = bank0_fill ? eng_wdata : fill_data_q;

  rbx_ram_sp #(
      .DEPTH(RBX_ACQ_POINTS),
      .WIDTH(32)
  ) u_bank0_ram (
      .clk  (clk),
      .ce   (bank0_ce),
      .we   (bank0_we),
      .addr (bank0_addr),
      .wdata(bank0_wdata),
      .rdata(bank0_rdata)
  );

  rbx_ram_sp #(
      .DEPTH(RBX_ACQ_POINTS),
      .WIDTH(32)
  ) u_bank1_ram (
      .clk  (clk),
      .ce   (bank1_ce),
      .we   (bank1_we),
      .addr (bank1_addr),
      .wdata(bank1_wdata),
      .rdata(bank1_rdata)
  );

  // transform and power accumulation
  wire          bin_valid;
  wire [AW-1:0] bin_index;
  wire [  31:0] bin_power;
  wire          engine_abort = search_restart || search_stop;

  rbx_acq_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (engine_start_q),
      .abort    (engine_abort),
      .first    (engine_first_q),
      .last     (last_pass_q),
      .busy     (engine_busy),
      .pass_done(engine_pass_done),
      .smp_ce   (eng_ce),
      .smp_we   (eng_we),
      .smp_addr (eng_addr),
      .smp_wdata(eng_wdata),
      .smp_rdata(bank0_fill ? bank1_rdata : bank0_rdata),
      .bin_valid(bin_valid),
      .bin_index(bin_index),
      .bin_power(bin_power)
  );

  // peak, noise floor and decision
  wire [AW-1:0] peak_bin;
  wire [  31:0] peak_power;
  wire [  41:0] noise_total;

  rbx_acq_peak u_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (engine_abort),
      .bin_valid  (bin_valid),
      .bin_index  (bin_index),
      .bin_power  (bin_power),
      .stream_end (engine_pass_done && last_pass_q),
      .threshold  (cfg_threshold),
      .decide_done(decide_done),
      .found      (decide_found),
      .peak_bin   (peak_bin),
      .peak_power (peak_power),
      .noise_total(noise_total)
  );

  // result and status
  reg           done_q;
  reg           found_q;
  reg  [AW-1:0] result_bin_q;
  reg           result_found_q;
  reg           result_seen_q;
  reg  [  31:0] result_power_q;
  reg  [  41:0] result_noise_q;
  reg  [  15:0] search_count_q;
  wire          search_done = decide_done && cfg_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q         <= 1'b0;
      found_q        <= 1'b0;
      result_bin_q   <= {AW{1'b0}};
      result_found_q <= 1'b0;
      result_seen_q  <= 1'b0;
      result_power_q <= 32'd0;
      result_noise_q <= 42'd0;
      search_count_q <= 16'd0;
    end else begin
      done_q  <= search_done;
      found_q <= search_done && decide_found;
      if (search_done) begin
        result_bin_q   <= peak_bin;
        result_found_q <= decide_found;
        result_seen_q  <= 1'b1;
        result_power_q <= peak_power;
        result_noise_q <= noise_total;
        search_count_q <= search_count_q + 16'd1;
      end
    end
  end

  assign acq_done = done_q;
  assign acq_found = found_q;
  assign acq_freq = {
    {(RBX_NCO_W - FREQ_SHIFT - AW) {result_bin_q[AW-1]}}, result_bin_q, {FREQ_SHIFT{1'b0}}
  };
  assign evt_done = done_q && found_q;
  assign evt_fail = done_q && !found_q;

  wire [31:0] stat_state;

  assign stat_state[RBX_ACQ_STATE_LSB+:RBX_ACQ_STATE_W] = search_state_q;
  assign stat_state[RBX_ACQ_STATE_ENGINE_BUSY] = engine_busy;
  assign stat_state[RBX_ACQ_STATE_FOUND] = result_found_q;
  assign stat_state[RBX_ACQ_STATE_DONE] = result_seen_q;
  assign stat_state[7:5] = 3'd0;
  assign stat_state[RBX_ACQ_STATE_BLOCKS_LSB+:RBX_ACQ_STATE_BLOCKS_W] = blocks_done_q;
  assign stat_state[15:13] = 3'd0;
  assign stat_state[RBX_ACQ_STATE_SEARCHES_LSB+:RBX_ACQ_STATE_SEARCHES_W] = search_count_q;

  assign stat_data[32*RBX_ACQ_S_STATE+:32] = stat_state;
  assign stat_data[32*RBX_ACQ_S_PEAK_BIN+:32] = {{(32 - AW) {result_bin_q[AW-1]}}, result_bin_q};
  assign stat_data[32*RBX_ACQ_S_PEAK_POWER+:32] = result_power_q;
  assign stat_data[32*RBX_ACQ_S_NOISE_LO+:32] = result_noise_q[31:0];
  assign stat_data[32*RBX_ACQ_S_NOISE_HI+:32] = {22'd0, result_noise_q[41:32]};

endmodule
