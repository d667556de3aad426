// Telecommand bench: rbx_cpll and rbx_tcd at 8 Msps against ideal coherent BPSK

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off ZERODLY
// Bench models update in order within a clock from declared start values, several DUT outputs
// are left unobserved, and the wait delay is never below half a clock.

module tb_tcd_bench;

  `include "rbx_defs.vh"
  `include "rbx_cpll_regs.vh"
  `include "rbx_tcd_regs.vh"
  `include "tcd_bench_cases.svh"

  localparam int CPLL_NCFG = RBX_CPLL_NCFG;
  localparam int CPLL_NSTAT = RBX_CPLL_NSTAT;
  localparam int TCD_NCFG = RBX_TCD_NCFG;
  localparam int TCD_NSTAT = RBX_TCD_NSTAT;
  localparam real CLOCK_HZ = 64.0e6;
  localparam real SAMPLE_HZ = 8.0e6;
  localparam real NCO_SCALE = 1099511627776.0;

  // uplink
  localparam real UPLINK_AMP = 0.25;
  localparam real START_OFFSET_HZ = 25.0e3;
  localparam real DOPPLER_RATE = 10.0e3;
  localparam real RF_HZ = 7.2e9;
  localparam real PRESET_ERROR_HZ = -200.0;

  // Per-rail RMS of signal plus noise at the cpll input, in LSB (-24 dBFS), held at every Eb/N0
  // as the AGC would hold it.
  localparam real INPUT_RMS_LSB = 2048.0;

  // The generator runs 10 log10(8) dB above the C/N0 seen at 8 Msps, because sampling its
  // 64 Msps noise on the strobe folds eight times the noise into the band.
  localparam real FOLD_DB = 9.030899869919435;

  // carrier loop settings that do not depend on the case
  localparam real AMP_FLOOR_FRACTION = 0.5;
  localparam int LOCK_FRACTION = 16384;
  localparam int LOCK_COUNT = 2;
  localparam int LOSS_COUNT = 16;

  // bit lock settings recommended by the interface specification, section Bit lock and Eb/N0
  localparam int TCD_LOCK_COUNT = 4;
  localparam int TCD_LOSS_COUNT = 4;
  localparam int TCD_LOCK_THR = 'h4000;
  localparam int TCD_LOCK_WIN = 4;
  localparam int TCD_EBN0_WIN = EBN0_WINDOW_LOG2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // uplink generator
  real if_sample;
  real bb_i;
  real bb_q;
  real carrier_phase;
  real code_phase;

  rbx_uplink_gen #(
      .SEED(7)
  ) u_gen (
      .clk(clk),
      .if_sample(if_sample),
      .bb_i(bb_i),
      .bb_q(bb_q),
      .carrier_phase(carrier_phase),
      .code_phase(code_phase)
  );

  // The generator updates on clocks 0 mod 8 and advances its subcarrier and bit right after each
  // output, so what it holds three clocks later belongs to its next output. We keep the values of
  // the previous read, which belong to the output now on bb_i and bb_q.
  int strobe_count = 0;
  longint clock_count = 0;
  longint watchdog_clocks = 64'd1 << 40;
  logic front_valid = 1'b0;
  real front_i;
  real front_q;
  real front_carrier;
  real front_subcarrier;
  real front_bit;
  longint front_index;
  real next_subcarrier = 0.0;
  real next_bit = 1.0;
  longint next_index = 0;
  bit sent_bits[$];

  always @(posedge clk) begin
    front_valid <= 1'b0;
    if (strobe_count == 3) begin
      front_valid <= 1'b1;
      front_i <= bb_i;
      front_q <= bb_q;
      front_carrier <= carrier_phase;
      front_subcarrier <= next_subcarrier;
      front_bit <= next_bit;
      front_index <= next_index;
      if (next_index == longint'(sent_bits.size())) sent_bits.push_back(next_bit > 0.0);
      next_subcarrier = u_gen.sc_phase;
      next_bit = u_gen.tc_bit;
      next_index = u_gen.bit_count;
    end
    strobe_count = (strobe_count + 1) % RBX_STROBE_DIV;
    clock_count++;
    if (clock_count > watchdog_clocks) fail($sformatf("watchdog after %0d clocks", clock_count));
  end

  // DDC stand-in
  logic agc_valid;
  logic signed [RBX_IQ_W-1:0] agc_i;
  logic signed [RBX_IQ_W-1:0] agc_q;
  real true_carrier;
  real true_subcarrier;
  real true_bit;
  longint true_index;

  tcd_bench_frontend u_front (
      .clk(clk),
      .in_valid(front_valid),
      .in_i(front_i),
      .in_q(front_q),
      .in_carrier(front_carrier),
      .in_subcarrier(front_subcarrier),
      .in_bit(front_bit),
      .in_bit_index(front_index),
      .out_valid(agc_valid),
      .out_i(agc_i),
      .out_q(agc_q),
      .out_carrier(true_carrier),
      .out_subcarrier(true_subcarrier),
      .out_bit(true_bit),
      .out_bit_index(true_index)
  );

  // carrier loop
  logic [32*CPLL_NCFG-1:0] cpll_shadow;
  logic [32*CPLL_NCFG-1:0] cpll_committed;
  logic cpll_pending;
  logic cpll_ack;
  logic cfg_reload = 1'b0;
  logic [32*CPLL_NSTAT-1:0] cpll_stat;
  logic acq_done = 1'b0;
  logic acq_found = 1'b0;
  logic [RBX_NCO_W-1:0] acq_freq = '0;
  logic acq_start;
  logic [RBX_NCO_W-1:0] cpll_phase;
  logic [RBX_NCO_W-1:0] cpll_freq;
  logic [RBX_NCO_W-1:0] cpll_freq_next;
  logic cpll_freq_new;
  logic cpll_apply;
  logic wo_valid;
  logic signed [RBX_IQ_W-1:0] wo_i;
  logic signed [RBX_IQ_W-1:0] wo_q;
  logic cpll_lock;
  logic cpll_evt_lock;
  logic cpll_evt_loss;
  logic cpll_evt_timeout;
  logic cpll_evt_false_lock;
  logic cpll_evt_sat;

  tcd_bench_group #(
      .NCFG(CPLL_NCFG)
  ) u_cpll_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cpll_shadow),
      .cfg_committed(cpll_committed),
      .cfg_pending(cpll_pending),
      .cfg_ack(cpll_ack)
  );

  rbx_cpll u_cpll (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(cpll_shadow),
      .cfg_committed(cpll_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(cpll_pending),
      .cfg_ack(cpll_ack),
      .stat_data(cpll_stat),
      .agc_valid(agc_valid),
      .agc_i(agc_i),
      .agc_q(agc_q),
      .acq_done(acq_done),
      .acq_found(acq_found),
      .acq_freq(acq_freq),
      .acq_start(acq_start),
      .apply_hold(1'b0),
      .cpll_phase(cpll_phase),
      .cpll_freq(cpll_freq),
      .cpll_freq_next(cpll_freq_next),
      .cpll_freq_new(cpll_freq_new),
      .cpll_apply(cpll_apply),
      .wo_valid(wo_valid),
      .wo_i(wo_i),
      .wo_q(wo_q),
      .cpll_lock(cpll_lock),
      .cpll_run(),
      .evt_lock(cpll_evt_lock),
      .evt_loss(cpll_evt_loss),
      .evt_timeout(cpll_evt_timeout),
      .evt_false_lock(cpll_evt_false_lock),
      .evt_sat(cpll_evt_sat)
  );

  // telecommand demodulator
  logic [32*TCD_NCFG-1:0] tcd_shadow;
  logic [32*TCD_NCFG-1:0] tcd_committed;
  logic tcd_pending;
  logic tcd_ack;
  logic [32*TCD_NSTAT-1:0] tcd_stat;
  logic [7:0] tc_tdata;
  logic tc_tvalid;
  logic tc_tready = 1'b1;
  logic tc_bit;
  logic tc_clk;
  logic tc_lock;
  logic tcd_evt_lock;
  logic tcd_evt_loss;
  logic tcd_evt_fifo_ovf;
  logic tcd_evt_sat;

  tcd_bench_group #(
      .NCFG(TCD_NCFG)
  ) u_tcd_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_shadow(tcd_shadow),
      .cfg_committed(tcd_committed),
      .cfg_pending(tcd_pending),
      .cfg_ack(tcd_ack)
  );

  rbx_tcd u_tcd (
      .clk(clk),
      .rst_n(rst_n),
      .chan_rst_n(rst_n),
      .hold(1'b0),
      .cfg_shadow(tcd_shadow),
      .cfg_committed(tcd_committed),
      .cfg_reload(cfg_reload),
      .cfg_pending(tcd_pending),
      .cfg_ack(tcd_ack),
      .stat_data(tcd_stat),
      .wo_valid(wo_valid),
      .wo_q(wo_q),
      .cpll_freq(cpll_freq),
      .cpll_lock(cpll_lock),
      .tc_tdata(tc_tdata),
      .tc_tvalid(tc_tvalid),
      .tc_tready(tc_tready),
      .tc_bit(tc_bit),
      .tc_clk(tc_clk),
      .tc_lock(tc_lock),
      .evt_lock(tcd_evt_lock),
      .evt_loss(tcd_evt_loss),
      .evt_fifo_ovf(tcd_evt_fifo_ovf),
      .evt_sat(tcd_evt_sat)
  );

  // acquisition stand-in: the bin nearest the true offset (488.28 Hz bins, 2^23 words each)
  always @(posedge clk) begin
    acq_done  <= 1'b0;
    acq_found <= 1'b0;
    if (rst_n && acq_start) begin
      acq_done  <= 1'b1;
      acq_found <= 1'b1;
      acq_freq  <= RBX_NCO_W'(longint'($floor(u_gen.anchor_freq / 488.28125 + 0.5)) <<< 23);
    end
  end

  // ideal references: the true carrier, and the cpll's NCO, each with the true subcarrier and bits
  logic ideal_done;
  longint ideal_index;
  real ideal_soft;
  logic carrier_done;
  longint carrier_index;
  real carrier_soft;

  tcd_ideal_bpsk u_ideal (
      .clk(clk),
      .sample_valid(agc_valid),
      .sample_i(real'(agc_i)),
      .sample_q(real'(agc_q)),
      .carrier(true_carrier),
      .subcarrier(true_subcarrier),
      .bit_index(true_index),
      .bit_done(ideal_done),
      .bit_done_index(ideal_index),
      .bit_soft(ideal_soft)
  );

  tcd_ideal_bpsk u_carrier_ref (
      .clk(clk),
      .sample_valid(agc_valid),
      .sample_i(real'(agc_i)),
      .sample_q(real'(agc_q)),
      .carrier(real'(cpll_phase) / NCO_SCALE),
      .subcarrier(true_subcarrier),
      .bit_index(true_index),
      .bit_done(carrier_done),
      .bit_done_index(carrier_index),
      .bit_soft(carrier_soft)
  );

  // test settings
  string test_name = "tcd_bench";
  string mode = "ber";
  int    rate_case = 0;
  bit    full_length = 1'b0;
  int    noise_seed = 7;
  real   ebn0_db;
  int    count_bits;
  real   amp_lsb = 1.0;

  // bit scoring: index 0 the ideal detector, 1 the carrier-loop reference, 2 the DUT
  localparam int NREF = 3;
  string ref_name[NREF] = '{"ideal", "carrier", "dut"};
  bit counting = 1'b0;
  longint first_counted = -1;
  longint last_counted = -1;
  int scored[NREF];
  int errors[NREF];
  real soft_sum[NREF];
  real soft_sq[NREF];
  bit decided[longint][NREF];
  int dut_only = 0;
  int ideal_only = 0;

  task automatic clear_scores();
    for (int k = 0; k < NREF; k++) begin
      scored[k] = 0;
      errors[k] = 0;
      soft_sum[k] = 0.0;
      soft_sq[k] = 0.0;
    end
    dut_only = 0;
    ideal_only = 0;
    decided.delete();
  endtask

  // One decision of reference k on bit `index`: the hard bit and the soft value, positive for 1.
  task automatic score(input int k, input longint index, input bit decision, input real value);
    bit wrong;
    real signed_soft;
    if (!counting || index < first_counted || index > last_counted) return;
    if (index >= longint'(sent_bits.size())) begin
      fail($sformatf("%s decided bit %0d before it was sent", ref_name[k], index));
    end
    wrong = (decision != sent_bits[index]);
    signed_soft = sent_bits[index] ? value : -value;
    scored[k]++;
    if (wrong) errors[k]++;
    soft_sum[k] += signed_soft;
    soft_sq[k] += signed_soft * signed_soft;
    decided[index][k] = wrong;
  endtask

  always @(posedge clk) begin
    if (ideal_done) score(0, ideal_index, ideal_soft > 0.0, ideal_soft);
    if (carrier_done) score(1, carrier_index, carrier_soft > 0.0, carrier_soft);
  end

  // DUT bits: every soft bit of the stream with the bit then entering the DUT, and the serial bit
  // at each rising edge of tc_clk
  int dut_soft[$];
  longint dut_arrival[$];
  bit serial_bits[$];
  logic tc_clk_last = 1'b0;
  logic tc_bit_last = 1'b0;
  longint last_rise = -1;
  longint last_change = -1;
  int stream_errors = 0;
  int serial_timing_errors = 0;
  int tcd_loss_events = 0;
  int tcd_sat_events = 0;
  int tcd_drop_events = 0;

  // The serial bit must be stable from 14 us before to 15 us after each rising edge of tc_clk
  // (the interface specification, section Serial output, at 32 kbit/s).
  localparam longint SETUP_CLOCKS = 896;
  localparam longint HOLD_CLOCKS = 960;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tc_tvalid && tc_tready) begin
        if (tc_tdata[7:6] != 2'b00 || tc_tdata[5:0] == 6'b100000) stream_errors++;
        dut_soft.push_back(int'($signed(tc_tdata[5:0])));
        dut_arrival.push_back(true_index);
      end
      if (tc_clk && !tc_clk_last) begin
        serial_bits.push_back(tc_bit);
        if (rate_case == 0 && last_change >= 0 && clock_count - last_change < SETUP_CLOCKS) begin
          serial_timing_errors++;
        end
        last_rise = clock_count;
      end
      if (tc_bit != tc_bit_last) begin
        if (rate_case == 0 && last_rise >= 0 && clock_count - last_rise < HOLD_CLOCKS) begin
          serial_timing_errors++;
        end
        last_change = clock_count;
      end
      if (tcd_evt_loss) tcd_loss_events++;
      if (tcd_evt_sat) tcd_sat_events++;
      if (tcd_evt_fifo_ovf) tcd_drop_events++;
    end
    tc_clk_last <= tc_clk;
    tc_bit_last <= tc_bit;
  end

  // Maps the DUT's soft bits onto the sent bits and scores those in the counted range. The
  // Costas loop cannot tell the data from its inverse, so the polarity and the offset from the
  // bit entering the DUT at arrival are found once, on the first 64 bits in the counted range,
  // and then held. From there a bit's place is its count, and a bit arriving more than one bit
  // away from that place is a slip. Bits between bit lock and the counted range are placed by
  // arrival and reported only.
  int dut_polarity = 1;
  longint dut_base = 0;
  int dut_slips = 0;

  task automatic score_dut(input int lock_start);
    int first;
    int best;
    int best_offset;
    int best_polarity;
    int mismatches;
    int early_bits[4];
    int early_errors[4];
    int band;
    longint index;
    bit decision;
    first = lock_start;
    while (first < dut_soft.size() && dut_arrival[first] < first_counted) first++;
    if (dut_soft.size() < first + 64) fail("fewer than 64 soft bits in the counted range");
    best = 65;
    best_offset = 0;
    best_polarity = 1;
    for (int offset = -4; offset <= 1; offset++) begin
      for (int polarity = -1; polarity <= 1; polarity += 2) begin
        mismatches = 0;
        for (int k = first; k < first + 64; k++) begin
          index = dut_arrival[k] + longint'(offset);
          if (index < 0 || index >= longint'(sent_bits.size())) mismatches += 2;
          else if (((dut_soft[k] * polarity) >= 0) != sent_bits[index]) mismatches++;
        end
        if (mismatches < best) begin
          best = mismatches;
          best_offset = offset;
          best_polarity = polarity;
        end
      end
    end
    $display("TCD_ALIGN offset=%0d polarity=%0d mismatches=%0d of 64", best_offset, best_polarity,
             best);
    if (best > 8) fail($sformatf("DUT bits match no alignment (%0d of 64 differ)", best));
    dut_polarity = best_polarity;
    dut_base = dut_arrival[first] + longint'(best_offset) - longint'(first);

    // bits after bit lock and before the counted range, in bands of 64, 192, 768 and the rest
    for (int b = 0; b < 4; b++) begin
      early_bits[b] = 0;
      early_errors[b] = 0;
    end
    for (int k = lock_start; k < first; k++) begin
      index = dut_arrival[k] + longint'(best_offset);
      band = (k - lock_start < 64) ? 0 : (k - lock_start < 256) ? 1 : (k - lock_start < 1024) ? 2 : 3;
      decision = ((dut_soft[k] >= 0) != (dut_polarity < 0));
      early_bits[band]++;
      if (index >= 0 && decision != sent_bits[index]) early_errors[band]++;
    end
    $display(
        "TCD_EARLY after bit lock: bits 1-64 %0d/%0d errors, 65-256 %0d/%0d, 257-1024 %0d/%0d, later %0d/%0d",
        early_errors[0], early_bits[0], early_errors[1], early_bits[1], early_errors[2],
        early_bits[2], early_errors[3], early_bits[3]);

    for (int k = first; k < dut_soft.size(); k++) begin
      index = dut_base + longint'(k);
      if (dut_arrival[k] + longint'(best_offset) - index > 1 ||
          index - dut_arrival[k] - longint'(best_offset) > 1) begin
        dut_slips++;
      end
      decision = ((dut_soft[k] >= 0) != (dut_polarity < 0));
      score(2, index, decision, real'(dut_soft[k] * dut_polarity));
    end
  endtask

  // The serial output carries the same bits as the stream, since the FIFO never fills here.
  task automatic check_serial();
    int n;
    int differ;
    n = (serial_bits.size() < dut_soft.size()) ? serial_bits.size() : dut_soft.size();
    differ = 0;
    for (int k = 0; k < n; k++) if (serial_bits[k] != (dut_soft[k] >= 0)) differ++;
    $display("TCD_SERIAL stream=%0d serial=%0d differ=%0d timing_errors=%0d", dut_soft.size(),
             serial_bits.size(), differ, serial_timing_errors);
    if (serial_bits.size() + 2 < dut_soft.size() || serial_bits.size() > dut_soft.size()) begin
      fail($sformatf("%0d serial bits for %0d soft bits", serial_bits.size(), dut_soft.size()));
    end
    if (differ != 0) fail($sformatf("%0d serial bits differ from the soft bits' signs", differ));
    if (serial_timing_errors != 0) begin
      fail($sformatf("tc_bit changed %0d times within 14 us before or 15 us after tc_clk rose",
                     serial_timing_errors));
    end
    if (stream_errors != 0) fail($sformatf("%0d malformed soft bits", stream_errors));
  endtask

  // statistics

  // erfc with fractional error below 1.2e-7 (Chebyshev fit)
  function automatic real erfc(input real x);
    real z;
    real t;
    real r;
    z = (x < 0.0) ? -x : x;
    t = 1.0 / (1.0 + 0.5 * z);
    r = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
        t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
        t * (-0.82215223 + t * 0.17087277)))))))));
    return (x >= 0.0) ? r : 2.0 - r;
  endfunction

  function automatic real bpsk_ber(input real ebn0);
    return 0.5 * erfc($sqrt($pow(10.0, ebn0 / 10.0)));
  endfunction

  // Eb/N0 (dB) at which ideal BPSK has this BER, by bisection
  function automatic real bpsk_ebn0(input real ber);
    real low;
    real high;
    real mid;
    low  = -10.0;
    high = 20.0;
    for (int n = 0; n < 60; n++) begin
      mid = 0.5 * (low + high);
      if (bpsk_ber(mid) > ber) low = mid;
      else high = mid;
    end
    return 0.5 * (low + high);
  endfunction

  // P(X <= k) for a Poisson mean `mean`
  function automatic real poisson_cdf(input int k, input real mean);
    real log_term;
    real sum;
    if (mean <= 0.0) return 1.0;
    log_term = -mean;
    sum = $exp(log_term);
    for (int i = 1; i <= k; i++) begin
      log_term += $ln(mean) - $ln(real'(i));
      sum += $exp(log_term);
    end
    return (sum > 1.0) ? 1.0 : sum;
  endfunction

  // Poisson mean at which P(X <= k) = p (upper bounds), or P(X >= k) = p (lower bounds)
  function automatic real poisson_bound(input int k, input real p, input bit upper);
    real low;
    real high;
    real mid;
    real tail;
    if (!upper && k == 0) return 0.0;
    low  = 0.0;
    high = 10.0 * k + 20.0;
    for (int n = 0; n < 80; n++) begin
      mid  = 0.5 * (low + high);
      tail = upper ? poisson_cdf(k, mid) : 1.0 - poisson_cdf(k - 1, mid);
      if (upper ? (tail > p) : (tail < p)) low = mid;
      else high = mid;
    end
    return 0.5 * (low + high);
  endfunction

  function automatic real loss_db(input real ber);
    if (ber <= 0.0) return -99.0;
    return ebn0_db - bpsk_ebn0(ber);
  endfunction

  // Eb/N0 from the soft values, (mean^2 / variance) / 2
  function automatic real soft_ebn0_db(input int k);
    real mean;
    real variance;
    if (scored[k] < 2) return -99.0;
    mean = soft_sum[k] / scored[k];
    variance = (soft_sq[k] - soft_sum[k] * mean) / (scored[k] - 1);
    if (variance <= 0.0 || mean <= 0.0) return 99.0;
    return 10.0 * $log10(mean * mean / variance / 2.0);
  endfunction

  // counted BER with its two-sided 95% interval, and the loss it implies
  task automatic report(input int k);
    real n;
    real low;
    real high;
    real upper;
    n = scored[k];
    low = poisson_bound(errors[k], 0.025, 1'b0) / n;
    high = poisson_bound(errors[k], 0.025, 1'b1) / n;
    upper = poisson_bound(errors[k], 0.05, 1'b1) / n;
    $display(
        "TCD_RESULT %s %s rate=%0.0f ebn0_db=%0.3f bits=%0d errors=%0d ber=%0.3e ber95=[%0.3e,%0.3e] upper95=%0.3e loss_db=%0.3f loss95=[%0.3f,%0.3f] soft_ebn0_db=%0.3f",
        test_name, ref_name[k], CASE_RATE[rate_case], ebn0_db, scored[k], errors[k],
        errors[k] / n, low, high, upper, loss_db(errors[k] / n), loss_db(low), loss_db(high),
        soft_ebn0_db(k));
  endtask

  // Paired estimate: the ideal detector's BER is known from theory, so the DUT's BER is that
  // plus the difference of the bits that only one of the two got wrong. Both see the same noise,
  // which makes the estimate far tighter than the plain count. The one-sided 95% upper bound is
  // theory plus the Poisson bound of the DUT-only errors, leaving out the ideal-only errors that
  // can only lower it.
  real paired_ber;
  real paired_upper;

  task automatic report_paired();
    real n;
    real theory;
    dut_only = 0;
    ideal_only = 0;
    for (longint index = first_counted; index <= last_counted; index++) begin
      if (decided[index][2] && !decided[index][0]) dut_only++;
      if (decided[index][0] && !decided[index][2]) ideal_only++;
    end
    n = scored[2];
    theory = bpsk_ber(ebn0_db);
    paired_ber = theory + (dut_only - ideal_only) / n;
    paired_upper = theory + poisson_bound(dut_only, 0.05, 1'b1) / n;
    $display(
        "TCD_PAIRED %s rate=%0.0f ebn0_db=%0.3f bits=%0d dut_only=%0d ideal_only=%0d ber=%0.3e upper95=%0.3e loss_db=%0.3f loss_upper95=%0.3f",
        test_name, CASE_RATE[rate_case], ebn0_db, scored[2], dut_only, ideal_only, paired_ber,
        paired_upper, loss_db(paired_ber), loss_db(paired_upper));
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // Waits n clocks from a rising edge. A delay costs far less than one wake-up per clock.
  task automatic wait_clocks(input longint n);
    if (n <= 0) return;
    #(10 * n - 5);
    @(posedge clk);
  endtask

  task automatic wait_seconds(input real seconds);
    wait_clocks(longint'(seconds * CLOCK_HZ));
  endtask

  // setup

  function automatic logic [39:0] freq_word(input real offset_hz);
    return 40'(longint'($floor(offset_hz / CLOCK_HZ * NCO_SCALE + 0.5)));
  endfunction

  // Eb/N0 = data fraction x C/N0 / bit rate, at the 8 Msps input. The data fraction is the
  // subcarrier fundamental's share, 2 J1(index)^2. The scale holds the total per-rail level at
  // INPUT_RMS_LSB.
  task automatic set_level(input real ebn0);
    real cn0_dbhz;
    real noise_var;
    real total;
    real scale;
    cn0_dbhz = ebn0 + 10.0 * $log10(CASE_RATE[rate_case]) -
        10.0 * $log10(CASE_DATA_FRACTION[rate_case]);
    noise_var = UPLINK_AMP * UPLINK_AMP * SAMPLE_HZ / (2.0 * $pow(10.0, cn0_dbhz / 10.0)) *
        u_front.noise_gain;
    total = UPLINK_AMP * UPLINK_AMP / 2.0 + noise_var;
    scale = INPUT_RMS_LSB / $sqrt(total);
    amp_lsb = UPLINK_AMP * scale;
    u_front.set_scale(scale);
    u_gen.set_cn0(cn0_dbhz + FOLD_DB);
    $display("uplink: %0.0f bit/s on %0.0f Hz, index %0.3f rad, Eb/N0 %0.3f dB, C/N0 %0.3f dBHz at 8 Msps, carrier %0.1f LSB",
             CASE_RATE[rate_case], CASE_SC_HZ[rate_case], CASE_INDEX[rate_case], ebn0, cn0_dbhz,
             amp_lsb * CASE_CARRIER_GAIN[rate_case]);
  endtask

  task automatic start_uplink(input real ebn0);
    set_level(ebn0);
    u_gen.set_seed(noise_seed);
    u_gen.set_stride(RBX_STROBE_DIV);
    u_gen.set_carrier(UPLINK_AMP, START_OFFSET_HZ, DOPPLER_RATE);
    u_gen.set_tc(CASE_INDEX[rate_case], CASE_SC_HZ[rate_case], CASE_RATE[rate_case], 0);
    u_gen.set_rf(RF_HZ);
    u_gen.set_enable(1'b1);
  endtask

  function automatic int amp_shift_for(input int d);
    // amplitude filter time constant near 4 ms
    return (d > 15) ? 0 : 15 - d;
  endfunction

  function automatic logic [32*CPLL_NCFG-1:0] cpll_words();
    logic [31:0] words[CPLL_NCFG];
    logic [39:0] preset;
    logic [32*CPLL_NCFG-1:0] packed_words;
    for (int k = 0; k < CPLL_NCFG; k++) words[k] = '0;
    preset = freq_word(START_OFFSET_HZ + PRESET_ERROR_HZ);
    words[RBX_CPLL_W_CTRL][RBX_CPLL_CTRL_EN] = 1'b1;
    words[RBX_CPLL_W_CTRL][RBX_CPLL_CTRL_PRESET_EN] = 1'b1;
    words[RBX_CPLL_W_PRESET_LO] = preset[31:0];
    words[RBX_CPLL_W_PRESET_HI] = {24'd0, preset[39:32]};
    words[RBX_CPLL_W_LOOP][RBX_CPLL_LOOP_WIDE_D_LSB+:4] = 4'(WIDE_D);
    words[RBX_CPLL_W_LOOP][RBX_CPLL_LOOP_TRACK_D_LSB+:4] = 4'(CASE_D[rate_case]);
    words[RBX_CPLL_W_LOOP][RBX_CPLL_LOOP_AMP_SHIFT_LSB+:4] = 4'(amp_shift_for(CASE_D[rate_case]));
    words[RBX_CPLL_W_WIDE_K1] = WIDE_K1;
    words[RBX_CPLL_W_WIDE_K2] = WIDE_K2;
    words[RBX_CPLL_W_WIDE_K3] = WIDE_K3;
    words[RBX_CPLL_W_TRACK_K1] = CASE_K1[rate_case];
    words[RBX_CPLL_W_TRACK_K2] = CASE_K2[rate_case];
    words[RBX_CPLL_W_TRACK_K3] = CASE_K3[rate_case];
    words[RBX_CPLL_W_AMP_FLOOR] = 32'(longint'(amp_lsb * CASE_CARRIER_GAIN[rate_case] * 256.0 *
                                               AMP_FLOOR_FRACTION));
    words[RBX_CPLL_W_LOCK][RBX_CPLL_LOCK_WIN_LSB+:5] = 5'(CASE_LOCK_WINDOW[rate_case]);
    words[RBX_CPLL_W_LOCK][RBX_CPLL_LOCK_FRAC_LSB+:16] = 16'(LOCK_FRACTION);
    words[RBX_CPLL_W_LOCK_COUNT][RBX_CPLL_LOCK_CNT_LSB+:8] = 8'(LOCK_COUNT);
    words[RBX_CPLL_W_LOCK_COUNT][RBX_CPLL_LOSS_CNT_LSB+:8] = 8'(LOSS_COUNT);
    for (int k = 0; k < CPLL_NCFG; k++) packed_words[32*k+:32] = words[k];
    return packed_words;
  endfunction

  function automatic logic [32*TCD_NCFG-1:0] tcd_words();
    logic [31:0] words[TCD_NCFG];
    logic [39:0] sc_word;
    logic [39:0] sym_word;
    logic [32*TCD_NCFG-1:0] packed_words;
    for (int k = 0; k < TCD_NCFG; k++) words[k] = '0;
    sc_word = freq_word(CASE_SC_HZ[rate_case]);
    sym_word = freq_word(CASE_RATE[rate_case]);
    words[RBX_TCD_W_CTRL][RBX_TCD_CTRL_EN] = 1'b1;
    words[RBX_TCD_W_CTRL][RBX_TCD_CTRL_AID_EN] = 1'b1;
    words[RBX_TCD_W_CTRL][RBX_TCD_CTRL_LOCK_CNT_LSB+:8] = 8'(TCD_LOCK_COUNT);
    words[RBX_TCD_W_CTRL][RBX_TCD_CTRL_LOSS_CNT_LSB+:8] = 8'(TCD_LOSS_COUNT);
    words[RBX_TCD_W_CTRL][RBX_TCD_CTRL_AMP_SHIFT_LSB+:4] = 4'(CASE_TCD_AMP_SHIFT[rate_case]);
    words[RBX_TCD_W_SC_FREQ_LO] = sc_word[31:0];
    words[RBX_TCD_W_SC_FREQ_HI] = {24'd0, sc_word[39:32]};
    words[RBX_TCD_W_SYM_FREQ_LO] = sym_word[31:0];
    words[RBX_TCD_W_SYM_FREQ_HI] = {24'd0, sym_word[39:32]};
    words[RBX_TCD_W_SC_AID] = 32'(longint'($floor(CASE_SC_HZ[rate_case] / RF_HZ * 4294967296.0 + 0.5)));
    words[RBX_TCD_W_COSTAS_K1] = CASE_COSTAS_K1[rate_case];
    words[RBX_TCD_W_COSTAS_K2] = CASE_COSTAS_K2[rate_case];
    words[RBX_TCD_W_DTTL_K1] = CASE_DTTL_K1[rate_case];
    words[RBX_TCD_W_DTTL_K2] = CASE_DTTL_K2[rate_case];
    words[RBX_TCD_W_LOCK_THR][RBX_TCD_THR_LSB+:16] = 16'(TCD_LOCK_THR);
    words[RBX_TCD_W_LOCK_THR][RBX_TCD_LOCK_WIN_LSB+:4] = 4'(TCD_LOCK_WIN);
    words[RBX_TCD_W_LOCK_THR][RBX_TCD_EBN0_WIN_LSB+:4] = 4'(TCD_EBN0_WIN);
    words[RBX_TCD_W_AMP_FLOOR] = 32'(CASE_TCD_AMP_FLOOR[rate_case]);
    for (int k = 0; k < TCD_NCFG; k++) packed_words[32*k+:32] = words[k];
    return packed_words;
  endfunction

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b1;
    @(posedge clk);
    cfg_reload <= 1'b0;
  endtask

  int cpll_loss_events = 0;
  int cpll_sat_events = 0;

  always @(posedge clk) begin
    if (rst_n && cpll_evt_loss) cpll_loss_events++;
    if (rst_n && cpll_evt_sat) cpll_sat_events++;
  end

  // Status is polled every 8 us.
  localparam longint POLL_CLOCKS = 512;

  task automatic wait_carrier(input real limit_s);
    longint limit;
    limit = longint'(limit_s * CLOCK_HZ);
    while (!(cpll_lock && cpll_stat[32*RBX_CPLL_S_STATE+RBX_CPLL_STATE_TRACK_SET]) && limit > 0) begin
      wait_clocks(POLL_CLOCKS);
      limit -= POLL_CLOCKS;
    end
    if (limit <= 0) fail($sformatf("no carrier lock within %0.1f ms", limit_s * 1.0e3));
    $display("carrier locked on the tracking set at %0.2f ms", clock_count / CLOCK_HZ * 1.0e3);
  endtask

  task automatic wait_bit_lock(input real limit_s);
    longint limit;
    limit = longint'(limit_s * CLOCK_HZ);
    while (!tc_lock && limit > 0) begin
      wait_clocks(POLL_CLOCKS);
      limit -= POLL_CLOCKS;
    end
    if (limit <= 0) begin
      fail($sformatf("no bit lock within %0.1f ms (state word %h)", limit_s * 1.0e3,
                     tcd_stat[32*RBX_TCD_S_STATE+:32]));
    end
    $display("bit lock at %0.2f ms", clock_count / CLOCK_HZ * 1.0e3);
  endtask

  // Both loops are set up and locked from reset, on the case's uplink at Eb/N0 `ebn0`.
  task automatic acquire(input real ebn0);
    int waited;
    real symbol_s;
    reset_dut();
    start_uplink(ebn0);
    repeat (8) @(posedge clk);
    u_cpll_regs.commit(cpll_words(), 64, waited);
    if (waited < 0) fail("carrier commit not taken");
    u_tcd_regs.commit(tcd_words(), 64, waited);
    if (waited < 0) fail("telecommand commit not taken while the demodulator was disabled");
    wait_carrier((CASE_BL[rate_case] < 100.0) ? 2.0 : 0.1);
    symbol_s = 1.0 / CASE_RATE[rate_case];
    wait_bit_lock(0.1 + 400.0 * symbol_s);
  endtask

  // BER at the test point, counted over the same bits for every detector
  task automatic run_ber();
    int lock_start;
    real symbol_s;
    symbol_s = 1.0 / CASE_RATE[rate_case];
    acquire(ebn0_db);
    lock_start = dut_soft.size();
    // The DTTL is the slowest loop. Five over its B_L is near seven time constants of its
    // transient, which then has decayed to a thousandth.
    wait_seconds(5.0 / CASE_DTTL_BL[rate_case] + 64.0 * symbol_s);

    clear_scores();
    first_counted = longint'(sent_bits.size()) + 2;
    last_counted = first_counted + longint'(count_bits) - 1;
    cpll_loss_events = 0;
    cpll_sat_events = 0;
    tcd_loss_events = 0;
    tcd_sat_events = 0;
    tcd_drop_events = 0;
    counting = 1'b1;
    watchdog_clocks = clock_count + longint'((count_bits + 40) * symbol_s * CLOCK_HZ);
    while (scored[0] < count_bits || scored[1] < count_bits || true_index < last_counted + 4) begin
      wait_clocks(POLL_CLOCKS);
    end
    score_dut(lock_start);
    counting = 1'b0;

    for (int k = 0; k < NREF; k++) report(k);
    check_ideal();
    if (scored[2] != count_bits) begin
      fail($sformatf("DUT gave %0d of the %0d counted bits", scored[2], count_bits));
    end
    report_paired();
    check_serial();
    if (!cpll_lock || cpll_loss_events != 0) fail("carrier lock lost while counting");
    if (cpll_sat_events != 0) fail($sformatf("%0d carrier saturation events", cpll_sat_events));
    if (!tc_lock || tcd_loss_events != 0) fail("bit lock lost while counting");
    if (dut_slips != 0) fail($sformatf("%0d DUT bits off their place (bit slip)", dut_slips));
    if (tcd_sat_events != 0) fail($sformatf("%0d telecommand saturation events", tcd_sat_events));
    if (tcd_drop_events != 0) fail($sformatf("%0d soft bits dropped", tcd_drop_events));
    if (u_front.clipped != 0) fail($sformatf("%0d input samples clipped", u_front.clipped));
    if (paired_upper > TARGET_BER) begin
      fail($sformatf(
           "BER %0.3e, one-sided 95%% upper bound %0.3e above %0.1e at %0.3f dB (loss over %0.1f dB)",
           paired_ber, paired_upper, TARGET_BER, ebn0_db, ebn0_db - bpsk_ebn0(TARGET_BER)));
    end
  endtask

  // Eb/N0 estimate from 15 dB down to 0 dB in steps, against the estimator's mean and spread
  // for exact phase and timing. The estimate includes the demodulation losses, so a reading may
  // sit lower by up to the loss target as well.
  localparam real EBN0_LOG_ERROR_DB = 0.05;

  task automatic next_ebn0_reading(output real value);
    logic [31:0] word;
    logic [31:0] last;
    longint limit;
    last = tcd_stat[32*RBX_TCD_S_EBN0+:32];
    limit = longint'(3.0 * (2.0 ** EBN0_WINDOW_LOG2) / CASE_RATE[rate_case] * CLOCK_HZ);
    do begin
      wait_clocks(POLL_CLOCKS);
      word = tcd_stat[32*RBX_TCD_S_EBN0+:32];
      limit -= POLL_CLOCKS;
    end while (word == last && limit > 0);
    if (!word[31]) fail("EBN0 not valid after a whole window");
    value = real'($signed(word[15:0])) / 256.0;
  endtask

  task automatic run_ebn0();
    int readings;
    real value;
    real sum;
    real sq;
    real mean;
    real spread;
    real allowance;
    int failures;
    readings = full_length ? 8 : 2;
    failures = 0;
    acquire(EBN0_POINT[EBN0_N-1]);
    wait_seconds(5.0 / CASE_DTTL_BL[rate_case]);
    for (int p = EBN0_N - 1; p >= 0; p--) begin
      set_level(EBN0_POINT[p]);
      // the window running through the step, and one more for the loops and amplitude filters
      next_ebn0_reading(value);
      next_ebn0_reading(value);
      sum = 0.0;
      sq  = 0.0;
      for (int r = 0; r < readings; r++) begin
        next_ebn0_reading(value);
        sum += value;
        sq += value * value;
      end
      mean = sum / readings;
      spread = (readings > 1) ? $sqrt((sq - sum * mean) / (readings - 1)) : 0.0;
      allowance = 3.0 * EBN0_SPREAD[p] / $sqrt(real'(readings)) + EBN0_LOG_ERROR_DB;
      $display(
          "TCD_EBN0 %s ebn0_db=%0.1f windows=%0d of %0d symbols reading_db=%0.3f spread_db=%0.3f expected_db=%0.3f expected_spread_db=%0.3f accepted=[%0.3f,%0.3f] bit_lock=%0b",
          test_name, EBN0_POINT[p], readings, 1 << EBN0_WINDOW_LOG2, mean, spread, EBN0_MEAN[p],
          EBN0_SPREAD[p], EBN0_MEAN[p] - allowance - TEST_LOSS_DB, EBN0_MEAN[p] + allowance,
          tc_lock);
      if (mean > EBN0_MEAN[p] + allowance || mean < EBN0_MEAN[p] - allowance - TEST_LOSS_DB) begin
        failures++;
      end
    end
    if (!cpll_lock) fail("carrier lock lost");
    if (failures != 0) fail($sformatf("Eb/N0 estimate outside its accuracy at %0d points", failures));
  endtask

  // The ideal detector must agree with BPSK theory, which checks the Eb/N0 of the stimulus: its
  // count within the two-sided 99.9% Poisson interval of the theoretical mean.
  task automatic check_ideal();
    real expected;
    real low;
    real high;
    expected = bpsk_ber(ebn0_db) * scored[0];
    low = 0.0;
    high = 0.0;
    for (int k = 0; k < 100000; k++) begin
      if (1.0 - poisson_cdf(k, expected) < 0.0005) begin
        high = k;
        break;
      end
    end
    for (int k = int'(expected); k >= 0; k--) begin
      if (poisson_cdf(k, expected) < 0.0005) begin
        low = k + 1;
        break;
      end
    end
    $display("TCD_IDEAL expected_errors=%0.1f accepted=[%0.0f,%0.0f] seen=%0d theory_ber=%0.4e",
             expected, low, high, errors[0], bpsk_ber(ebn0_db));
    if (errors[0] < low || errors[0] > high) begin
      fail($sformatf("ideal detector made %0d errors, theory %0.1f (accepted %0.0f to %0.0f)",
                     errors[0], expected, low, high));
    end
  endtask

  initial begin
    int value;
    string text;
    void'($value$plusargs("NAME=%s", test_name));
    void'($value$plusargs("MODE=%s", mode));
    if ($value$plusargs("RATE=%d", value)) rate_case = (value == 4) ? 1 : 0;
    if ($value$plusargs("LENGTH=%s", text)) full_length = (text == "full");
    void'($value$plusargs("SEED=%d", noise_seed));
    ebn0_db = TEST_EBN0_DB;
    if ($value$plusargs("EBN0_CB=%d", value)) ebn0_db = value / 100.0;
    count_bits = full_length ? CASE_FULL_BITS[rate_case] : CASE_SHORT_BITS[rate_case];
    if ($value$plusargs("BITS=%d", value)) count_bits = value;
    $display("%s: mode %s, %0.0f bit/s, Eb/N0 %0.3f dB, %0d bits counted", test_name, mode,
             CASE_RATE[rate_case], ebn0_db, count_bits);
    if (count_bits <= 0) fail("no bits to count");

    if (mode == "ber") run_ber();
    else if (mode == "ebn0") run_ebn0();
    else fail($sformatf("unknown mode %s", mode));

    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
