// Uplink generator: residual-carrier PM at the fs/4 IF, in double precision

// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// The model state is a chain of real-valued updates within one clock, so it is written in order,
// its settings start from declared values, and small index arguments leave upper bits unused.

module rbx_uplink_gen #(
    parameter int SEED = 1,
    parameter int CHANNELS = 1
) (
    input  logic clk,
    output real  if_sample,
    output real  bb_i,
    output real  bb_q,
    output real  carrier_phase,
    output real  code_phase,
    output real  if_sample1,
    output real  carrier_phase1
);

  localparam real SAMPLE_RATE = 64.0e6;
  localparam real SAMPLE_TIME = 1.0 / SAMPLE_RATE;
  localparam real TWO_PI = 6.283185307179586;
  localparam real NO_NOISE_CN0 = 999.0;
  localparam int NCOMP_MAX = 6;
  localparam int STEP_POINTS = 4096;
  localparam real STEP_ZEROS = 4.0;

  // random streams
  localparam int STREAM_NOISE = 0;
  localparam int STREAM_BITS = 1;
  localparam int STREAM_PHASE_NOISE = 2;
  localparam int STREAM_NOISE1 = 3;
  localparam int STREAMS = 4;

  // transmitted carrier and modulation phase, kept for the delayed receive paths
  localparam int HISTORY = 256;

  // settings, written by the tasks and taken at the next clock
  bit                 req_enable = 1'b0;
  real                req_amp = 0.0;
  real                req_freq = 0.0;
  real                req_rate = 0.0;
  int unsigned        req_carrier_count = 0;
  real                req_cn0 = NO_NOISE_CN0;
  real                req_tc_index = 0.0;
  real                req_sc_hz = 0.0;
  real                req_bit_rate = 0.0;
  int                 req_pattern = 0;
  real                req_rng_index = 0.0;
  real                req_chip_rate = 0.0;
  int                 req_clock_only = 1;
  real                req_pn_rms = 0.0;
  real                req_pn_corner = 0.0;
  real                req_rf_hz = 0.0;
  real                req_chip_cutoff = 5.0e6;
  int                 req_stride = 1;
  int unsigned        req_count = 0;
  int                 req_ncomp = 0;
  int                 req_len                 [    NCOMP_MAX] = '{default: 2};
  int                 req_weight              [    NCOMP_MAX] = '{default: 0};
  logic        [63:0] req_seq                 [    NCOMP_MAX] = '{default: 64'd1};

  // active settings
  bit                 enable = 1'b0;
  real                amp = 0.0;
  real                cn0 = NO_NOISE_CN0;
  real                tc_index = 0.0;
  real                sc_hz = 0.0;
  real                bit_rate = 0.0;
  int                 pattern = 0;
  real                rng_index = 0.0;
  real                chip_rate = 0.0;
  int                 clock_only = 1;
  real                pn_rms = 0.0;
  real                pn_corner = 0.0;
  real                rf_hz = 0.0;
  real                chip_cutoff = 0.0;
  int                 stride = 1;
  int unsigned        taken_count = 0;
  int                 ncomp = 0;
  int                 comp_len                [    NCOMP_MAX];
  int                 comp_weight             [    NCOMP_MAX];
  logic        [63:0] comp_seq                [    NCOMP_MAX];

  // carrier phase is kept in closed form from the last anchor, so a long ramp accumulates no rounding
  int unsigned        carrier_count = 0;
  real                anchor_phase = 0.0;
  real                anchor_freq = 0.0;
  real                anchor_rate = 0.0;
  longint             anchor_clocks = 0;

  // running state
  longint             clock_index = 0;
  real                sc_phase = 0.0;
  real                bit_phase = 0.0;
  real                tc_bit = 1.0;
  longint             bit_count = 0;

  // every telecommand bit in the order sent (1 is +1), with the clock on which it starts
  bit                 tc_sent                 [$];
  longint             tc_sent_clock           [$];
  real                chip_phase = 0.0;
  real                pn_state = 0.0;
  real                pn_spare = 0.0;
  bit                 pn_has_spare = 1'b0;
  logic        [63:0] rng_state               [      STREAMS];

  // band-limited chip edge
  real                step_table              [STEP_POINTS+1];
  real                step_cutoff = -1.0;

  // receive paths, one per antenna and ADC
  real                req_delay_s             [            2] = '{default: 0.0};
  real                req_path_phase          [            2] = '{default: 0.0};
  real                req_noise_db            [            2] = '{default: 0.0};
  bit                 req_antenna             [            2] = '{default: 1'b1};
  real                req_fade_db             [            2] = '{default: 0.0};
  real                req_fade_s              [            2] = '{default: 0.0};
  int unsigned        req_path_count = 0;
  int unsigned        req_fade_count          [            2] = '{default: 0};

  int unsigned        path_count = 0;
  int unsigned        fade_count              [            2] = '{default: 0};
  real                delay_s                 [            2] = '{default: 0.0};
  real                path_phase              [            2] = '{default: 0.0};
  real                noise_gain              [            2] = '{default: 1.0};
  bit                 antenna                 [            2] = '{default: 1'b1};
  real                gain_db                 [            2] = '{default: 0.0};
  real                gain                    [            2] = '{default: 1.0};
  real                fade_from_db            [            2] = '{default: 0.0};
  real                fade_to_db              [            2] = '{default: 0.0};
  longint             fade_start              [            2] = '{default: 0};
  longint             fade_clocks             [            2] = '{default: 0};

  real                hist_cycles             [      HISTORY] = '{default: 0.0};
  real                hist_mod                [      HISTORY] = '{default: 0.0};
  int                 hist_wr = 0;

  // generator API

  task automatic set_enable(input bit on);
    req_enable <= on;
    req_count  <= req_count + 1;
  endtask

  task automatic set_carrier(input real amplitude, input real freq_hz, input real rate_hz_s);
    req_amp <= amplitude;
    req_freq <= freq_hz;
    req_rate <= rate_hz_s;
    req_carrier_count <= req_carrier_count + 1;
    req_count <= req_count + 1;
  endtask

  task automatic set_cn0(input real cn0_dbhz);
    req_cn0   <= cn0_dbhz;
    req_count <= req_count + 1;
  endtask

  task automatic set_tc(input real index_rad, input real subcarrier_hz, input real bits_per_s,
                        input int bit_pattern);
    req_tc_index <= index_rad;
    req_sc_hz <= subcarrier_hz;
    req_bit_rate <= bits_per_s;
    req_pattern <= bit_pattern;
    req_count <= req_count + 1;
  endtask

  task automatic set_ranging(input real index_rad, input real chips_per_s, input int clock);
    req_rng_index <= index_rad;
    req_chip_rate <= chips_per_s;
    req_clock_only <= clock;
    req_count <= req_count + 1;
  endtask

  // Components count from 0; set_component also extends the component count to k + 1.
  int comp_count = 0;

  task automatic set_component(input int k, input int length, input int weight,
                               input logic [63:0] code_bits);
    req_len[k] <= length;
    req_weight[k] <= weight;
    req_seq[k] <= code_bits;
    if (k + 1 > comp_count) comp_count = k + 1;
    req_ncomp <= comp_count;
    req_count <= req_count + 1;
  endtask

  task automatic load_code(input int count, input int length[NCOMP_MAX],
                           input int weight[NCOMP_MAX], input logic [63:0] code_bits[NCOMP_MAX]);
    comp_count = count;
    req_ncomp <= count;
    for (int k = 0; k < NCOMP_MAX; k++) begin
      req_len[k] <= length[k];
      req_weight[k] <= weight[k];
      req_seq[k] <= code_bits[k];
    end
    req_count <= req_count + 1;
  endtask

  task automatic set_ncomp(input int count);
    comp_count = count;
    req_ncomp <= count;
    req_count <= req_count + 1;
  endtask

  task automatic set_phase_noise(input real rms_rad, input real corner_hz);
    req_pn_rms <= rms_rad;
    req_pn_corner <= corner_hz;
    req_count <= req_count + 1;
  endtask

  // Subcarrier, bit and chip rates follow the carrier Doppler as (1 + offset / rf_hz); 0 keeps them fixed.
  task automatic set_rf(input real carrier_hz);
    req_rf_hz <= carrier_hz;
    req_count <= req_count + 1;
  endtask

  // Chip shaping cutoff; 0 gives rectangular chips.
  task automatic set_chip_filter(input real cutoff_hz);
    req_chip_cutoff <= cutoff_hz;
    req_count <= req_count + 1;
  endtask

  // Outputs are computed on every stride-th clock only and held in between. Benches that sample at
  // 8 Msps use this to save time, and must allow for the 64 MHz noise folding into their band.
  task automatic set_stride(input int clocks);
    req_stride <= (clocks < 1) ? 1 : clocks;
    req_count  <= req_count + 1;
  endtask

  // Path delay (a fraction of a clock is interpolated) and carrier phase of channel k's antenna.
  // Channel 0 with no delay and no phase is the generator's output of one channel.
  task automatic set_path(input int k, input real delay_ns, input real phase_rad);
    req_delay_s[k] <= delay_ns * 1.0e-9;
    req_path_phase[k] <= phase_rad;
    req_path_count <= req_path_count + 1;
  endtask

  // channel k's noise against the level that set_cn0 gives, in dB
  task automatic set_noise(input int k, input real noise_db);
    req_noise_db[k] <= noise_db;
    req_path_count  <= req_path_count + 1;
  endtask

  // A blocked antenna takes the signal away and leaves the noise.
  task automatic set_antenna(input int k, input bit on);
    req_antenna[k] <= on;
    req_path_count <= req_path_count + 1;
  endtask

  // Signal amplitude of channel k in dB, reached by a ramp linear in dB over ramp_s (0 is a step).
  // The noise stays, so the channel's C/N0 moves with it.
  task automatic set_fade(input int k, input real target_db, input real ramp_s);
    req_fade_db[k] <= target_db;
    req_fade_s[k] <= ramp_s;
    req_fade_count[k] <= req_fade_count[k] + 1;
  endtask

  // random numbers (xorshift64*, seeded by splitmix64)

  function automatic logic [63:0] splitmix64(input logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic real next_uniform(input int stream);
    logic [63:0] x;
    x = rng_state[stream];
    x = x ^ (x >> 12);
    x = x ^ (x << 25);
    x = x ^ (x >> 27);
    rng_state[stream] = x;
    x = x * 64'h2545F4914F6CDD1D;
    return (real'(x >> 11) + 1.0) * (1.0 / 9007199254740992.0);
  endfunction

  task automatic next_gauss_pair(input int stream, output real z0, output real z1);
    real u1;
    real u2;
    real radius;
    u1 = next_uniform(stream);
    u2 = next_uniform(stream);
    radius = $sqrt(-2.0 * $ln(u1));
    z0 = radius * $cos(TWO_PI * u2);
    z1 = radius * $sin(TWO_PI * u2);
  endtask

  // Restarts the random streams from another seed. Without a call, the first clock seeds them
  // from SEED, so a call at time 0 needs no ordering against this module.
  bit seeded = 1'b0;

  // The fourth stream takes a seed of its own, so the first three keep the values they had.
  task automatic set_seed(input int seed);
    for (int s = 0; s < 3; s++) begin
      rng_state[s] = splitmix64(64'(seed) * 64'd3 + 64'(s));
      if (rng_state[s] == 64'd0) rng_state[s] = 64'd1;
    end
    rng_state[STREAM_NOISE1] = splitmix64(64'(seed) ^ 64'hD1B5_4A32_D192_ED03);
    if (rng_state[STREAM_NOISE1] == 64'd0) rng_state[STREAM_NOISE1] = 64'd1;
    seeded = 1'b1;
  endtask

  // chip shaping

  // Step response of a Blackman-windowed sinc, tabulated over +-STEP_ZEROS / cutoff.
  task automatic build_step_table(input real cutoff);
    real impulse[STEP_POINTS+1];
    real tau;
    real x;
    real window;
    real area;
    for (int n = 0; n <= STEP_POINTS; n++) begin
      x = 2.0 * n / STEP_POINTS - 1.0;
      tau = x * STEP_ZEROS / cutoff;
      window = 0.42 + 0.5 * $cos(3.141592653589793 * x) + 0.08 * $cos(TWO_PI * x);
      if (n == STEP_POINTS / 2) impulse[n] = 2.0 * cutoff;
      else impulse[n] = $sin(TWO_PI * cutoff * tau) / (3.141592653589793 * tau);
      impulse[n] = impulse[n] * window;
    end
    area = 0.0;
    step_table[0] = 0.0;
    for (int n = 1; n <= STEP_POINTS; n++) begin
      area = area + 0.5 * (impulse[n-1] + impulse[n]);
      step_table[n] = area;
    end
    for (int n = 0; n <= STEP_POINTS; n++) step_table[n] = step_table[n] / area;
    step_cutoff = cutoff;
  endtask

  // step response minus the ideal step, at tau seconds from the edge
  function automatic real edge_residue(input real tau);
    real span;
    real pos;
    int  n;
    real frac;
    real value;
    span = STEP_ZEROS / chip_cutoff;
    if (tau <= -span || tau >= span) return 0.0;
    pos = (tau / span + 1.0) * 0.5 * STEP_POINTS;
    n   = int'($floor(pos));
    if (n >= STEP_POINTS) n = STEP_POINTS - 1;
    frac  = pos - n;
    value = step_table[n] + frac * (step_table[n+1] - step_table[n]);
    return (tau >= 0.0) ? value - 1.0 : value;
  endfunction

  function automatic int wrap_index(input longint index, input int length);
    longint r;
    r = index % longint'(length);
    if (r < 0) r = r + longint'(length);
    return int'(r);
  endfunction

  // bit 1 is +1; the composite chip is the sign of the weighted sum (0 counts as +1)
  function automatic real chip_value(input longint index);
    int sum;
    if (clock_only != 0) return (wrap_index(index, 2) == 0) ? 1.0 : -1.0;
    sum = 0;
    for (int k = 0; k < NCOMP_MAX; k++) begin
      if (k < ncomp) begin
        sum += comp_seq[k][wrap_index(index, comp_len[k])] ? comp_weight[k] : -comp_weight[k];
      end
    end
    return (sum >= 0) ? 1.0 : -1.0;
  endfunction

  function automatic real filtered_chip(input real phase, input real chip_time);
    longint current;
    longint first;
    longint last;
    real    value;
    real    span;
    current = longint'($floor(phase));
    value   = chip_value(current);
    if (chip_cutoff <= 0.0) return value;
    span  = STEP_ZEROS / chip_cutoff / chip_time;
    first = longint'($floor(phase - span)) + 1;
    last  = longint'($floor(phase + span));
    for (longint j = first; j <= last; j++) begin
      value += (chip_value(j) - chip_value(j - 1)) * edge_residue((phase - j) * chip_time);
    end
    return value;
  endfunction

  task automatic log_tc_bit(input longint start_clock);
    tc_sent.push_back(tc_bit > 0.0);
    tc_sent_clock.push_back(start_clock);
  endtask

  // sample generation

  always @(posedge clk) begin
    real elapsed;

    if (!seeded) set_seed(SEED);

    // take new settings
    if (carrier_count != req_carrier_count) begin
      elapsed = (clock_index - anchor_clocks) * SAMPLE_TIME;
      anchor_phase = anchor_phase + anchor_freq * elapsed + 0.5 * anchor_rate * elapsed * elapsed;
      anchor_freq = req_freq;
      anchor_rate = req_rate;
      anchor_clocks = clock_index;
      amp = req_amp;
      carrier_count = req_carrier_count;
    end
    if (taken_count != req_count) begin
      enable = req_enable;
      cn0 = req_cn0;
      tc_index = req_tc_index;
      sc_hz = req_sc_hz;
      bit_rate = req_bit_rate;
      pattern = req_pattern;
      rng_index = req_rng_index;
      chip_rate = req_chip_rate;
      clock_only = req_clock_only;
      pn_rms = req_pn_rms;
      pn_corner = req_pn_corner;
      rf_hz = req_rf_hz;
      chip_cutoff = req_chip_cutoff;
      stride = req_stride;
      ncomp = req_ncomp;
      for (int k = 0; k < NCOMP_MAX; k++) begin
        comp_len[k] = (req_len[k] < 1) ? 1 : req_len[k];
        comp_weight[k] = req_weight[k];
        comp_seq[k] = req_seq[k];
      end
      if (chip_cutoff > 0.0 && chip_cutoff != step_cutoff) build_step_table(chip_cutoff);
      taken_count = req_count;
    end

    take_paths();

    if (tc_sent.size() == 0) log_tc_bit(clock_index);
    if (clock_index % longint'(stride) == 0) begin
      update_outputs();
    end
    clock_index++;
  end

  task automatic take_paths();
    if (path_count != req_path_count) begin
      for (int k = 0; k < 2; k++) begin
        delay_s[k] = (req_delay_s[k] < 0.0) ? 0.0 : req_delay_s[k];
        path_phase[k] = req_path_phase[k];
        noise_gain[k] = (req_noise_db[k] == 0.0) ? 1.0 : 10.0 ** (req_noise_db[k] / 20.0);
        antenna[k] = req_antenna[k];
      end
      path_count = req_path_count;
    end
    for (int k = 0; k < 2; k++) begin
      if (fade_count[k] != req_fade_count[k]) begin
        fade_from_db[k] = gain_db[k];
        fade_to_db[k] = req_fade_db[k];
        fade_start[k] = clock_index;
        fade_clocks[k] = longint'(req_fade_s[k] * SAMPLE_RATE);
        fade_count[k] = req_fade_count[k];
      end
      if (gain_db[k] != fade_to_db[k]) begin
        if (clock_index - fade_start[k] >= fade_clocks[k]) gain_db[k] = fade_to_db[k];
        else
          gain_db[k] = fade_from_db[k] + (fade_to_db[k] - fade_from_db[k]) *
              $itor(clock_index - fade_start[k]) / $itor(fade_clocks[k]);
        gain[k] = (gain_db[k] == 0.0) ? 1.0 : 10.0 ** (gain_db[k] / 20.0);
      end
    end
  endtask

  // Received phase of channel k, in cycles of carrier and radians of modulation, from the
  // history: the delay is split into whole steps and a fraction, which is interpolated.
  task automatic path_phases(input int k, input real step_time, output real cycles,
                             output real modulation);
    real steps;
    int whole;
    real frac;
    int newer;
    int older;
    steps = delay_s[k] / step_time;
    if (steps > HISTORY - 2) steps = HISTORY - 2;
    whole = $rtoi($floor(steps));
    frac  = steps - whole;
    newer = (hist_wr - 1 - whole + 2 * HISTORY) % HISTORY;
    older = (newer - 1 + HISTORY) % HISTORY;
    cycles = (1.0 - frac) * hist_cycles[newer] + frac * hist_cycles[older] + path_phase[k] / TWO_PI;
    modulation = (1.0 - frac) * hist_mod[newer] + frac * hist_mod[older];
  endtask

  function automatic real if_value(input real value_i, input real value_q, input real rail_i,
                                   input real rail_q);
    case (clock_index % 4)
      0: return value_i + rail_i * 0.7071067811865476;
      1: return -value_q - rail_q * 0.7071067811865476;
      2: return -value_i - rail_i * 0.7071067811865476;
      default: return value_q + rail_q * 0.7071067811865476;
    endcase
  endfunction

  task automatic update_outputs();
    real elapsed;
    real phase_cycles;
    real offset_hz;
    real doppler_scale;
    real total_phase;
    real signal_i;
    real signal_q;
    real noise_i;
    real noise_q;
    real sigma;
    real gauss;
    real pn_decay;
    real chip_time;
    real step_time;
    real term;
    real modulation;
    real received_cycles;
    real signal_amp;

    step_time = stride * SAMPLE_TIME;

    // carrier
    elapsed = (clock_index - anchor_clocks) * SAMPLE_TIME;
    phase_cycles = anchor_phase + anchor_freq * elapsed + 0.5 * anchor_rate * elapsed * elapsed;
    offset_hz = anchor_freq + anchor_rate * elapsed;
    doppler_scale = (rf_hz > 0.0) ? 1.0 + offset_hz / rf_hz : 1.0;

    // oscillator phase noise (first-order low-pass of white noise)
    if (pn_rms > 0.0 && pn_corner > 0.0) begin
      if (pn_has_spare) begin
        gauss = pn_spare;
        pn_has_spare = 1'b0;
      end else begin
        next_gauss_pair(STREAM_PHASE_NOISE, gauss, pn_spare);
        pn_has_spare = 1'b1;
      end
      pn_decay = $exp(-TWO_PI * pn_corner * step_time);
      pn_state = pn_decay * pn_state + $sqrt(1.0 - pn_decay * pn_decay) * pn_rms * gauss;
    end else begin
      pn_state = 0.0;
    end
    phase_cycles = phase_cycles + pn_state / TWO_PI;

    // modulation
    modulation = 0.0;
    total_phase = TWO_PI * (phase_cycles - $floor(phase_cycles));
    if (tc_index != 0.0) begin
      term = tc_index * tc_bit * $sin(TWO_PI * sc_phase);
      total_phase += term;
      modulation += term;
    end
    if (rng_index != 0.0 && chip_rate > 0.0) begin
      chip_time = 1.0 / (chip_rate * doppler_scale);
      term = rng_index * filtered_chip(chip_phase, chip_time);
      total_phase += term;
      modulation += term;
    end
    hist_cycles[hist_wr] = phase_cycles;
    hist_mod[hist_wr] = modulation;
    hist_wr = (hist_wr + 1) % HISTORY;

    // channel 0: without a path delay or phase the sum above is used as it is
    received_cycles = phase_cycles;
    if (delay_s[0] != 0.0 || path_phase[0] != 0.0) begin
      path_phases(0, step_time, received_cycles, modulation);
      total_phase = TWO_PI * (received_cycles - $floor(received_cycles)) + modulation;
    end
    signal_amp = (enable && antenna[0]) ? amp * gain[0] : 0.0;
    signal_i = enable ? signal_amp * $cos(total_phase) : 0.0;
    signal_q = enable ? signal_amp * $sin(total_phase) : 0.0;

    // AWGN: each baseband rail has variance amp^2 fs / (2 C/N0), the real IF half of that
    noise_i  = 0.0;
    noise_q  = 0.0;
    sigma = 0.0;
    if (cn0 < NO_NOISE_CN0 && amp > 0.0) begin
      sigma = amp * $sqrt(SAMPLE_RATE / (2.0 * $pow(10.0, cn0 / 10.0)));
      next_gauss_pair(STREAM_NOISE, noise_i, noise_q);
      noise_i = noise_i * (sigma * noise_gain[0]);
      noise_q = noise_q * (sigma * noise_gain[0]);
    end

    // outputs (IF = Re{bb exp(j pi n / 2)}, noise scaled to the real band)
    bb_i <= signal_i + noise_i;
    bb_q <= signal_q + noise_q;
    if_sample <= if_value(signal_i, signal_q, noise_i, noise_q);
    carrier_phase <= received_cycles;
    code_phase <= chip_phase;

    // channel 1
    if (CHANNELS > 1) begin
      path_phases(1, step_time, received_cycles, modulation);
      total_phase = TWO_PI * (received_cycles - $floor(received_cycles)) + modulation;
      signal_amp = (enable && antenna[1]) ? amp * gain[1] : 0.0;
      signal_i = signal_amp * $cos(total_phase);
      signal_q = signal_amp * $sin(total_phase);
      noise_i = 0.0;
      noise_q = 0.0;
      if (sigma > 0.0) begin
        next_gauss_pair(STREAM_NOISE1, noise_i, noise_q);
        noise_i = noise_i * (sigma * noise_gain[1]);
        noise_q = noise_q * (sigma * noise_gain[1]);
      end
      if_sample1 <= if_value(signal_i, signal_q, noise_i, noise_q);
      carrier_phase1 <= received_cycles;
    end

    // advance subcarrier, bits and chips
    sc_phase  = sc_phase + sc_hz * doppler_scale * step_time;
    sc_phase  = sc_phase - $floor(sc_phase);
    bit_phase = bit_phase + bit_rate * doppler_scale * step_time;
    if (bit_phase >= 1.0) begin
      bit_phase = bit_phase - $floor(bit_phase);
      bit_count++;
      case (pattern)
        0: tc_bit = (next_uniform(STREAM_BITS) < 0.5) ? -1.0 : 1.0;
        1: tc_bit = (bit_count % 2 == 0) ? 1.0 : -1.0;
        default: tc_bit = 1.0;
      endcase
      log_tc_bit(clock_index + longint'(stride));
    end
    chip_phase = chip_phase + chip_rate * doppler_scale * step_time;
  endtask

endmodule
