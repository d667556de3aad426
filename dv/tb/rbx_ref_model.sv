// Transaction-level reference model of the top level
`timescale 1ns / 100fs

module rbx_ref_model #(
    parameter int BUILD    = 0,
    parameter int CHANNELS = 1
) (
    input logic        clk,
    input logic [12:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr
);

  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_ddc_regs.vh"
  `include "rbx_agc_regs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_xnco_regs.vh"
  `include "rbx_dlmod_regs.vh"
  `include "rbx_acq_regs.vh"
  `include "rbx_racq_regs.vh"
  `include "rbx_rdll_regs.vh"
  `include "rbx_rgen_regs.vh"
  `include "rbx_meas_regs.vh"
  `include "rbx_tcd_regs.vh"
  `include "rbx_ref_regs.vh"

  localparam real FS_HZ = 64.0e6;
  localparam real PI = 3.141592653589793;
  localparam real TWO_PI = 2.0 * PI;
  localparam real NCO_SCALE = 2.0 ** RBX_NCO_W;

  // ---------------------------------------------------------------------
  // oscillators and turnaround

  function automatic real fcw_to_hz(input longint fcw);
    return $itor(fcw) * FS_HZ / NCO_SCALE;
  endfunction

  function automatic longint hz_to_fcw(input real hz);
    return longint'($floor(hz / FS_HZ * NCO_SCALE + 0.5));
  endfunction

  function automatic longint sign_extend_fcw(input logic [RBX_NCO_W-1:0] word);
    return longint'(signed'({{(64 - RBX_NCO_W) {word[RBX_NCO_W-1]}}, word}));
  endfunction

  // M*F = N*q + r with 0 <= r < N, floor division of a signed word
  task automatic turnaround_split(input longint fcw, input int m, input int n, output longint q,
                                  output int r);
    longint product;
    longint rem;
    product = fcw * m;
    q = product / longint'(n);
    rem = product - q * longint'(n);
    if (rem < 0) begin
      rem = rem + longint'(n);
      q   = q - 1;
    end
    r = int'(rem);
  endtask

  // Turnaround STATE.BUSY, READY and EXACT in clock t, with no commit and no held apply, from the
  // clocks of the active reference's words and the switch clocks. The divider runs from the clock
  // of a word, its result is ready 24 clocks later and the apply at k = 48 loads it. A switch
  // drops the division in flight and its result, and the next division starts with the first word
  // made in the switch clock or later, whose apply sets EXACT again. READY is left open in the
  // apply clock, and nothing is known before the first word.
  localparam int XNCO_READY_CLOCKS = 24;
  localparam int XNCO_APPLY_CLOCKS = 48;

  function automatic void xnco_status_expect(
      input longint t, input longint words[$], input longint switches[$], output bit known,
      output bit busy, output bit ready, output bit ready_known, output bit exact);
    longint last_switch;
    longint start;
    longint first_after;
    longint k;
    last_switch = -1;
    foreach (switches[i]) begin
      if (switches[i] <= t && switches[i] > last_switch) last_switch = switches[i];
    end
    start = -1;
    first_after = -1;
    foreach (words[i]) begin
      if (words[i] <= t && words[i] > start) start = words[i];
      if (last_switch >= 0 && words[i] >= last_switch &&
          (first_after < 0 || words[i] < first_after))
        first_after = words[i];
    end
    known = 1'b0;
    busy = 1'b0;
    ready = 1'b0;
    ready_known = 1'b1;
    exact = 1'b0;
    if (last_switch >= 0 && start < last_switch) begin
      known = 1'b1;
      return;
    end
    if (start < 0) return;
    k = t - start;
    known = 1'b1;
    busy = k < XNCO_READY_CLOCKS;
    ready = k >= XNCO_READY_CLOCKS && k <= XNCO_APPLY_CLOCKS;
    ready_known = k != XNCO_APPLY_CLOCKS;
    exact = last_switch < 0 || start != first_after || k > XNCO_APPLY_CLOCKS;
  endfunction

  // mean downlink offset from fs/4 for an uplink word in coherent mode
  function automatic real coherent_downlink_hz(input longint up_fcw, input int m, input int n);
    return fcw_to_hz(up_fcw) * m / n;
  endfunction

  // ---------------------------------------------------------------------
  // AGC

  // dB to log2 of amplitude, 1 / (20 log10 2) with 19 fraction bits, nearest
  function automatic longint agc_log2_per_db();
    return longint'($floor(524288.0 / (20.0 * $log10(2.0)) + 0.5));
  endfunction

  // x / 2^shift rounded to nearest, ties to even
  function automatic longint round_convergent(input longint x, input int shift);
    longint q;
    longint rem;
    longint half;
    q = x >>> shift;
    rem = x - (q <<< shift);
    half = longint'(1) <<< (shift - 1);
    if (rem > half || (rem == half && q[0])) q = q + 1;
    return q;
  endfunction

  // a dB word of `frac` fraction bits as log2 with 16 fraction bits
  function automatic longint agc_db_to_log2(input longint db_word, input int frac);
    return round_convergent(db_word * agc_log2_per_db(), 19 + frac - RBX_AGC_GAIN_FRAC);
  endfunction

  // total gain of a loop that has just been enabled: INIT analog steps and a digital gain of one
  function automatic longint agc_start_gain(input int init_word, input int step_word);
    return longint'(init_word) * agc_db_to_log2(longint'(step_word), 12);
  endfunction

  // ---------------------------------------------------------------------
  // measurement latch

  // 72-bit phase P (2^-40 cycle) as signed cycles
  function automatic real meas_phase_cycles(input logic [71:0] phase);
    logic signed [71:0] value;
    value = signed'(phase);
    return $itor(value >>> RBX_NCO_W) + $itor(phase[RBX_NCO_W-1:0]) / NCO_SCALE;
  endfunction

  // carrier loop rate word (frequency word per dump, 16 fraction bits) in Hz/s
  function automatic real meas_rate_hz_s(input longint rate_word, input int d);
    return $itor(rate_word) / 65536.0 * FS_HZ / NCO_SCALE / ((2.0 ** d) * 8.0 / FS_HZ);
  endfunction

  // Lag of the snapshot's code and carrier fields behind the uplink at the ADC, in clocks counted
  // from the edge that takes the ADC sample. The code lag is the regenerative turnaround less
  // regeneration (its fixed latency, to which the shaped edge is centred) and the modulator.
  function automatic real meas_code_delay_clocks(input real nominal_clocks);
    return nominal_clocks - RBX_RGEN_LAT - RBX_DLMOD_LAT;
  endfunction

  function automatic real meas_carrier_delay_clocks();
    return 118.5;
  endfunction

  // ---------------------------------------------------------------------
  // register map

  localparam int REG_RESERVED = 0;
  localparam int REG_RW = 1;
  localparam int REG_RO = 2;
  localparam int REG_W1C = 3;
  localparam int REG_COMMIT = 4;
  localparam int REG_UNKNOWN = 5;

  function automatic logic [12:0] cfg_addr(input logic [3:0] block, input int word);
    return {1'b0, block, 8'h00} + 13'(word * 4);
  endfunction

  function automatic logic [12:0] stat_addr(input logic [3:0] block, input int word);
    return {1'b0, block, 8'h00} + 13'((RBX_STAT_OFFSET + word) * 4);
  endfunction

  // receiver blocks, which channel 1 repeats at paddr[12]
  function automatic bit block_per_channel(input logic [3:0] block);
    case (block)
      RBX_BLK_DDC, RBX_BLK_AGC, RBX_BLK_ACQ, RBX_BLK_CPLL, RBX_BLK_TCD: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  localparam logic [RBX_GRP_N-1:0] CH1_GROUPS = RBX_GRP_N'((1 << RBX_GRP_DDC) |
      (1 << RBX_GRP_AGC) | (1 << RBX_GRP_ACQ) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_TCD));

  function automatic bit block_in_build(input logic [3:0] block);
    case (block)
      RBX_BLK_SYS, RBX_BLK_DDC, RBX_BLK_AGC, RBX_BLK_ACQ, RBX_BLK_CPLL, RBX_BLK_MEAS: return 1'b1;
      RBX_BLK_TCD: return 1'b1;
      RBX_BLK_XNCO, RBX_BLK_DLMOD, RBX_BLK_RGEN: return BUILD != RBX_BUILD_CMDRX;
      RBX_BLK_RACQ, RBX_BLK_RDLL: return BUILD == RBX_BUILD_REGEN;
      RBX_BLK_REF: return CHANNELS == 2;
      default: return 1'b0;
    endcase
  endfunction

  // config and status word counts of the units whose layouts are known
  function automatic int block_ncfg(input logic [3:0] block);
    case (block)
      RBX_BLK_DDC: return RBX_DDC_NCFG;
      RBX_BLK_AGC: return RBX_AGC_NCFG;
      RBX_BLK_CPLL: return RBX_CPLL_NCFG;
      RBX_BLK_XNCO: return RBX_XNCO_NCFG;
      RBX_BLK_DLMOD: return RBX_DLMOD_NCFG;
      RBX_BLK_ACQ: return RBX_ACQ_NCFG;
      RBX_BLK_RACQ: return RBX_RACQ_NCFG;
      RBX_BLK_RDLL: return RBX_RDLL_NCFG;
      RBX_BLK_RGEN: return RBX_RGEN_NCFG;
      RBX_BLK_MEAS: return RBX_MEAS_NCFG;
      RBX_BLK_TCD: return RBX_TCD_NCFG;
      RBX_BLK_REF: return RBX_REF_NCFG;
      default: return -1;
    endcase
  endfunction

  function automatic int block_nstat(input logic [3:0] block);
    case (block)
      RBX_BLK_DDC: return RBX_DDC_NSTAT;
      RBX_BLK_AGC: return RBX_AGC_NSTAT;
      RBX_BLK_CPLL: return RBX_CPLL_NSTAT;
      RBX_BLK_XNCO: return RBX_XNCO_NSTAT;
      RBX_BLK_DLMOD: return RBX_DLMOD_NSTAT;
      RBX_BLK_ACQ: return RBX_ACQ_NSTAT;
      RBX_BLK_RACQ: return RBX_RACQ_NSTAT;
      RBX_BLK_RDLL: return RBX_RDLL_NSTAT;
      RBX_BLK_RGEN: return RBX_RGEN_NSTAT;
      RBX_BLK_MEAS: return RBX_MEAS_NSTAT;
      RBX_BLK_TCD: return RBX_TCD_NSTAT;
      RBX_BLK_REF: return RBX_REF_NSTAT;
      default: return -1;
    endcase
  endfunction

  function automatic int block_group(input logic [3:0] block);
    case (block)
      RBX_BLK_DDC: return RBX_GRP_DDC;
      RBX_BLK_AGC: return RBX_GRP_AGC;
      RBX_BLK_ACQ: return RBX_GRP_ACQ;
      RBX_BLK_CPLL: return RBX_GRP_CPLL;
      RBX_BLK_XNCO: return RBX_GRP_XNCO;
      RBX_BLK_TCD: return RBX_GRP_TCD;
      RBX_BLK_RACQ: return RBX_GRP_RACQ;
      RBX_BLK_RDLL: return RBX_GRP_RDLL;
      RBX_BLK_RGEN: return RBX_GRP_RGEN;
      RBX_BLK_DLMOD: return RBX_GRP_DLMOD;
      RBX_BLK_MEAS: return RBX_GRP_MEAS;
      RBX_BLK_REF: return RBX_GRP_REF;
      default: return -1;
    endcase
  endfunction

  function automatic int reg_kind(input logic [12:0] addr);
    logic [3:0] block;
    int word;
    block = addr[11:8];
    word  = int'(addr[7:2]);
    if (addr[1:0] != 2'b00) return REG_RESERVED;
    if (!block_in_build(block)) return REG_RESERVED;
    if (addr[RBX_CH1_PAGE_BIT]) begin
      if (CHANNELS == 1) return REG_RESERVED;
      if (block == RBX_BLK_SYS) begin
        case (addr[11:0])
          RBX_SYS_IRQ_STATUS: return REG_RO;
          RBX_SYS_COMMIT: return REG_COMMIT;
          RBX_SYS_FLAGS: return REG_W1C;
          RBX_SYS_IRQ_EN: return REG_RW;
          default: return REG_RESERVED;
        endcase
      end
      if (!block_per_channel(block)) return REG_RESERVED;
    end
    if (block == RBX_BLK_SYS) begin
      case (addr[11:0])
        RBX_SYS_ID, RBX_SYS_IRQ_STATUS, RBX_SYS_STATUS: return REG_RO;
        RBX_SYS_COMMIT: return REG_COMMIT;
        RBX_SYS_FLAGS: return REG_W1C;
        RBX_SYS_IRQ_EN, RBX_SYS_SCRATCH, RBX_SYS_CHAN_RESET: return REG_RW;
        default: return REG_RESERVED;
      endcase
    end
    if (block_ncfg(block) < 0) return REG_UNKNOWN;
    if (word < RBX_STAT_OFFSET) return (word < block_ncfg(block)) ? REG_RW : REG_RESERVED;
    return (word - RBX_STAT_OFFSET < block_nstat(block)) ? REG_RO : REG_RESERVED;
  endfunction

  function automatic logic [31:0] id_value();
    logic [31:0] v;
    v = '0;
    v[RBX_ID_BUILD_LSB+:RBX_ID_BUILD_W] = BUILD[RBX_ID_BUILD_W-1:0];
    v[RBX_ID_CHANNELS_LSB+:RBX_ID_CHANNELS_W] = CHANNELS[RBX_ID_CHANNELS_W-1:0];
    v[RBX_ID_VERSION_LSB+:8] = RBX_ID_VERSION;
    v[RBX_ID_MAGIC_LSB+:16] = RBX_ID_MAGIC;
    return v;
  endfunction

  // reset value of a config word (every unit disabled)
  function automatic logic [31:0] cfg_reset_value(input logic [3:0] block, input int word);
    case (block)
      RBX_BLK_DDC: return RBX_DDC_CFG_RESET[32*word+:32];
      RBX_BLK_AGC: return RBX_AGC_CFG_RESET[32*word+:32];
      RBX_BLK_CPLL: return RBX_CPLL_CFG_RESET[32*word+:32];
      RBX_BLK_XNCO: return RBX_XNCO_CFG_RESET[32*word+:32];
      RBX_BLK_DLMOD: return RBX_DLMOD_CFG_RESET[32*word+:32];
      RBX_BLK_ACQ: return RBX_ACQ_CFG_RESET[32*word+:32];
      RBX_BLK_RACQ: return RBX_RACQ_CFG_RESET[32*word+:32];
      RBX_BLK_RDLL: return RBX_RDLL_CFG_RESET[32*word+:32];
      RBX_BLK_RGEN: return RBX_RGEN_CFG_RESET[32*word+:32];
      RBX_BLK_MEAS: return RBX_MEAS_CFG_RESET[32*word+:32];
      RBX_BLK_TCD: return RBX_TCD_CFG_RESET[32*word+:32];
      RBX_BLK_REF: return RBX_REF_CFG_RESET[32*word+:32];
      default: return '0;
    endcase
  endfunction

  // shadow and pending model of rbx_regs, channel 1's receiver pages apart
  logic [31:0] reset_image[16][32];
  logic [31:0] shadow[16][32];
  logic [31:0] committed[16][32];
  logic [RBX_GRP_N-1:0] pending = '0;
  logic [31:0] shadow1[16][32];
  logic [31:0] committed1[16][32];
  logic [RBX_GRP_N-1:0] pending1 = '0;

  initial begin
    for (int b = 0; b < 16; b++)
    for (int w = 0; w < 32; w++)
    reset_image[b][w] = (block_ncfg(b[3:0]) > w) ? cfg_reset_value(b[3:0], w) : '0;
    shadow = reset_image;
    committed = reset_image;
    shadow1 = reset_image;
    committed1 = reset_image;
  end

  task automatic reset_registers();
    shadow = reset_image;
    committed = reset_image;
    pending = '0;
    shadow1 = reset_image;
    committed1 = reset_image;
    pending1 = '0;
  endtask

  // A core reset cancels pending commits and keeps every committed set.
  task automatic reset_core();
    pending  = '0;
    pending1 = '0;
  endtask

  // expected PSLVERR of a write, and the model update when it is taken
  function automatic bit write_expect_error(input logic [12:0] addr, input logic [31:0] data,
                                            input logic [3:0] strb);
    int kind;
    int group;
    logic [RBX_GRP_N-1:0] busy;
    kind = reg_kind(addr);
    busy = addr[RBX_CH1_PAGE_BIT] ? pending1 : pending;
    if (strb != 4'hF) return 1'b1;
    if (kind == REG_RESERVED || kind == REG_RO) return 1'b1;
    if (kind == REG_RW && addr[11:8] != RBX_BLK_SYS) begin
      group = block_group(addr[11:8]);
      if (group >= 0 && busy[group]) return 1'b1;
      if (addr[11:8] == RBX_BLK_XNCO &&
          (int'(addr[7:2]) == RBX_XNCO_W_M || int'(addr[7:2]) == RBX_XNCO_W_N) &&
          data[RBX_MN_W-1:0] == '0)
        return 1'b1;
      if (addr[11:8] == RBX_BLK_REF && int'(addr[7:2]) == RBX_REF_W_POLICY &&
          data[RBX_REF_POLICY_MODE_LSB+:RBX_REF_POLICY_MODE_W] == 2'd3)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic write_update(input logic [12:0] addr, input logic [31:0] data);
    int kind;
    kind = reg_kind(addr);
    if (addr[RBX_CH1_PAGE_BIT]) begin
      if (kind == REG_RW && addr[11:8] != RBX_BLK_SYS) shadow1[addr[11:8]][addr[6:2]] = data;
      if (kind == REG_COMMIT) pending1 = pending1 | (data[RBX_GRP_N-1:0] & CH1_GROUPS);
    end else begin
      if (kind == REG_RW && addr[11:8] != RBX_BLK_SYS) shadow[addr[11:8]][addr[6:2]] = data;
      if (kind == REG_COMMIT) pending = pending | data[RBX_GRP_N-1:0];
    end
  endtask

  // every accepted write updates the model
  always @(posedge clk) begin
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 && pslverr === 1'b0)
      write_update(paddr, pwdata);
  end

  // Groups whose commits were seen taken, applied by one process so that
  // callers stay small.
  logic [RBX_GRP_N-1:0] taken_request = '0;
  logic [RBX_GRP_N-1:0] taken_request1 = '0;

  task automatic commits_taken(input logic [RBX_GRP_N-1:0] groups);
    taken_request = taken_request | groups;
  endtask

  task automatic commits_taken1(input logic [RBX_GRP_N-1:0] groups);
    taken_request1 = taken_request1 | groups;
  endtask

  initial begin
    forever begin
      wait (taken_request != '0 || taken_request1 != '0);
      for (int g = 0; g < RBX_GRP_N; g++) if (taken_request[g]) commit_taken(4'(g + 1));
      for (int g = 0; g < RBX_GRP_N; g++) if (taken_request1[g]) commit_taken1(4'(g + 1));
      taken_request  = '0;
      taken_request1 = '0;
    end
  end

  // a unit took its commit
  task automatic commit_taken(input logic [3:0] block);
    int group;
    group = block_group(block);
    committed[block] = shadow[block];
    if (group >= 0) pending[group] = 1'b0;
  endtask

  task automatic commit_taken1(input logic [3:0] block);
    int group;
    group = block_group(block);
    committed1[block] = shadow1[block];
    if (group >= 0) pending1[group] = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // linear PLL theory

  // One-sided noise bandwidth of a sampled third-order loop. Per update the
  // NCO advances by k1*e plus the frequency integrator, which takes k2*e
  // plus the rate integrator, which takes k3*e (all in cycles per update per
  // cycle of error), with delay_updates of transport delay.
  function automatic real loop_noise_bw_hz(input real k1, input real k2, input real k3,
                                           input real update_s, input int delay_updates);
    int  steps;
    real acc;
    real h0;
    steps = 8192;
    acc = 0.0;
    h0 = 1.0;
    for (int s = 1; s <= steps; s++) begin
      real w;
      real h;
      w   = PI * (s - 0.5) / steps;
      h   = closed_loop_gain(k1, k2, k3, w, delay_updates);
      acc = acc + h * h;
    end
    return acc / steps / (2.0 * update_s);
  endfunction

  // |H(e^jw)| of the loop above, with the open loop
  // G = z^-D * (k1 + k2/(z-1) + k3/(z-1)^2) / (z-1)
  function automatic real closed_loop_gain(input real k1, input real k2, input real k3,
                                           input real w, input int delay_updates);
    real ar, ai;  // 1/(z-1)
    real br, bi;  // 1/(z-1)^2
    real pr, pim;  // filter
    real gr, gi;  // open loop
    real dr, di;
    real mag2;
    real cr, ci;
    mag2 = ($cos(w) - 1.0) ** 2 + $sin(w) ** 2;
    ar   = ($cos(w) - 1.0) / mag2;
    ai   = -$sin(w) / mag2;
    br   = ar * ar - ai * ai;
    bi   = 2.0 * ar * ai;
    pr   = k1 + k2 * ar + k3 * br;
    pim  = k2 * ai + k3 * bi;
    gr   = pr * ar - pim * ai;
    gi   = pr * ai + pim * ar;
    cr   = $cos(w * delay_updates);
    ci   = -$sin(w * delay_updates);
    dr   = gr * cr - gi * ci;
    di   = gr * ci + gi * cr;
    gr   = dr;
    gi   = di;
    dr   = 1.0 + gr;
    di   = gi;
    return $sqrt((gr * gr + gi * gi) / (dr * dr + di * di));
  endfunction

  // gain in words per radian from a coefficient register (m * 2^(16-s))
  function automatic real cpll_gain_from_word(input logic [31:0] word);
    int shift;
    shift = 16 - int'(word[21:16]);
    return $itor(word[15:0]) * $pow(2.0, $itor(shift));
  endfunction

  // noise bandwidth of the carrier loop as programmed, one update of delay
  function automatic real cpll_noise_bw_hz(input logic [31:0] k1_word, input logic [31:0] k2_word,
                                           input logic [31:0] k3_word, input int d);
    real t;
    real kn;
    t  = (2.0 ** d) * 8.0 / FS_HZ;
    kn = TWO_PI * FS_HZ / NCO_SCALE;
    return loop_noise_bw_hz(
        cpll_gain_from_word(
            k1_word
        ) * kn * t,
        cpll_gain_from_word(
            k2_word
        ) * kn * t,
        cpll_gain_from_word(
            k3_word
        ) * kn * t,
        t,
        1
    );
  endfunction

  // phase-error RMS in radians from thermal noise alone
  function automatic real thermal_jitter_rad(input real cn0_dbhz, input real bl_hz);
    return $sqrt(bl_hz / (10.0 ** (cn0_dbhz / 10.0)));
  endfunction

  // C/N0 that gives a stated loop SNR in a stated noise bandwidth
  function automatic real cn0_for_loop_snr(input real loop_snr_db, input real bl_hz);
    return loop_snr_db + 10.0 * $log10(bl_hz);
  endfunction

  // continuous third-order design (a3 = 1.1, b3 = 2.4) as per-update gains
  task automatic third_order_gains(input real bl_hz, input real update_s, output real k1,
                                   output real k2, output real k3);
    real w0;
    w0 = bl_hz / 0.7845;
    k1 = 2.4 * w0 * update_s;
    k2 = 1.1 * (w0 * update_s) ** 2;
    k3 = (w0 * update_s) ** 3;
  endtask

  // ---------------------------------------------------------------------
  // telecommand

  // Bessel function of the first kind, from its power series (enough terms for x below 3)
  function automatic real bessel_j(input int order, input real x);
    real term;
    real sum;
    term = 1.0;
    for (int k = 1; k <= order; k++) term = term * (x / 2.0) / k;
    sum = term;
    for (int k = 1; k < 30; k++) begin
      term = -term * (x / 2.0) * (x / 2.0) / (k * (k + order));
      sum  = sum + term;
    end
    return sum;
  endfunction

  // Eb/N0 of sine-subcarrier BPSK on a PM uplink. The data sit in the two first-order
  // sidebands, 2 J1(m)^2 of the total power, and C/N0 is that of the total power, as in the
  // uplink generator.
  function automatic real tc_ebn0_db(input real cn0_dbhz, input real index_rad,
                                     input real bits_per_s);
    real j1;
    j1 = bessel_j(1, index_rad);
    return cn0_dbhz + 10.0 * $log10(2.0 * j1 * j1) - 10.0 * $log10(bits_per_s);
  endfunction

  // C/N0 that gives a wanted Eb/N0
  function automatic real tc_cn0_for_ebn0(input real ebn0_db, input real index_rad,
                                          input real bits_per_s);
    return ebn0_db - tc_ebn0_db(0.0, index_rad, bits_per_s);
  endfunction

  // residual carrier power over the total power
  function automatic real tc_carrier_fraction(input real index_rad);
    real j0;
    j0 = bessel_j(0, index_rad);
    return j0 * j0;
  endfunction

  // subcarrier aid ratio word, LSB 2^-32
  function automatic logic [31:0] tc_aid_word(input real sc_hz, input real rf_hz);
    return 32'($rtoi($floor(sc_hz / rf_hz * 4294967296.0 + 0.5)));
  endfunction

  // bit period in clocks
  function automatic real tc_bit_clocks(input real bits_per_s);
    return FS_HZ / bits_per_s;
  endfunction

  // NCO word (2^40 per clock) as a frequency
  function automatic real tc_word_hz(input logic [39:0] word);
    return $itor(word) * FS_HZ / NCO_SCALE;
  endfunction

  // settings in range: 4 bit/s to 32 kbit/s, 2 kHz to 64 kHz, subcarrier at least twice the
  // symbol rate
  function automatic bit tc_in_range(input logic [39:0] sc_word, input logic [39:0] sym_word);
    return sym_word >= 40'd68719 && sym_word <= 40'd549755814 && sc_word >= 40'd34359738 &&
        sc_word <= 40'd1099511628 && {1'b0, sc_word} >= {sym_word, 1'b0};
  endfunction

endmodule
