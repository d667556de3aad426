// Serial and stream outputs of one telecommand channel, checked at the top-level ports
module rbx_tc_serial_chk #(
    parameter int CHANNEL = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        presetn,
    input logic [12:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic [ 7:0] tc_tdata,
    input logic        tc_tvalid,
    input logic        tc_tready,
    input logic        tc_bit,
    input logic        tc_clk,
    input logic        tc_lock
);

  `include "rbx_defs.vh"
  `include "rbx_regmap.vh"
  `include "rbx_tcd_regs.vh"

  localparam longint unsigned HALF_TURN = 64'd1 << (RBX_NCO_W - 1);
  localparam longint unsigned FULL_TURN = 64'd1 << RBX_NCO_W;

  // A phase ends within a clock of the NCO crossing, and the status word may lag the NCO by a
  // clock, so an exact phase may differ from half a turn by up to two words.
  localparam int EXACT_WORDS = 2;

  // A commit that clears EN is taken in the next clock and parks the outputs in the clock after.
  // The register-file reset takes two clocks to pass its synchronizer and one more for the reload.
  localparam int COMMIT_CLOCKS = 8;
  localparam int PRESET_CLOCKS = 12;

  // A phase held by its floor ends within a clock or two of it. A low phase whose bit repeats the
  // last one shows no take, and the take comes 12 to 75 clocks after the fall at 32 kbit/s, so we
  // allow the longest lag seen so far and at least 128 clocks.
  localparam int FLOOR_SLACK = 2;
  localparam int TAKE_LAG_MIN = 128;

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  int unsigned fail_count = 0;
  int unsigned high_checked = 0;
  int unsigned low_checked = 0;
  int unsigned exact_checked = 0;
  int unsigned floor_ends = 0;
  int unsigned cuts = 0;
  int unsigned rises = 0;
  int unsigned stalls_done = 0;
  int shortest_high = -1;
  int shortest_low = -1;
  real worst_exact = 0.0;

  // symbol word in use, from the tap in this channel's demodulator

  // Taps register under their instance paths. The one inside this rbx_top whose path names the
  // channel's receiver (rx0 or rx1) is ours.
  string tap_key = "";
  int tap_slot = -1;
  bit tap_looked = 1'b0;

  function automatic bit has_part(input string text, input string part);
    for (int k = 0; k + part.len() <= text.len(); k++) begin
      if (text.substr(k, k + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string find_tap(input string own);
    string prefix;
    string below;
    int last_dot;
    last_dot = -1;
    for (int k = 0; k < own.len(); k++) if (own[k] == ".") last_dot = k;
    prefix = own.substr(0, last_dot);
    foreach (rbx_tc_word_pkg::slot_of[key]) begin
      if (key.len() <= prefix.len() || key.substr(0, prefix.len() - 1) != prefix) continue;
      below = key.substr(prefix.len(), key.len() - 1);
      if (has_part(below, $sformatf("rx%0d.", CHANNEL))) return key;
    end
    return "";
  endfunction

  always @(posedge clk) begin
    if (!tap_looked) begin
      tap_key = find_tap($sformatf("%m"));
      if (tap_key != "") tap_slot = rbx_tc_word_pkg::slot_of[tap_key];
      tap_looked = 1'b1;
      $display("rbx_tc_serial_chk %0d: symbol word from %s", CHANNEL,
               tap_key == "" ? "no demodulator" : tap_key);
    end
  end

  // The tap stores on the falling edge, so a read on the rising edge never races it.
  function automatic longint unsigned word_in_use();
    if (tap_slot < 0) return 0;
    return rbx_tc_word_pkg::slot_word[tap_slot];
  endfunction

  // channel's telecommand group and reset bit, from the APB writes

  wire apb_done = psel && penable && pready && pwrite && !pslverr;
  wire page_ours = (paddr[12] == CHANNEL[0]);
  wire block_ours = page_ours && paddr[11:8] == RBX_BLK_TCD;
  wire [5:0] word_index = paddr[7:2];

  function automatic logic [31:0] merge_strobes(input logic [31:0] old, input logic [31:0] data,
                                                input logic [3:0] strobes);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strobes[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  function automatic bit in_range(input logic [39:0] sym, input logic [39:0] sc);
    return sym >= RBX_TCD_SYM_MIN && sym <= RBX_TCD_SYM_MAX && sc >= RBX_TCD_SC_MIN &&
        sc <= RBX_TCD_SC_MAX && {1'b0, sc} >= {sym, 1'b0};
  endfunction

  function automatic real half_period(input logic [39:0] word);
    if (word == '0) return 0.0;
    return $itor(HALF_TURN) / $itor(word);
  endfunction

  function automatic bit faster(input logic [39:0] word, input logic [39:0] other);
    if (half_period(word) == 0.0) return 1'b0;
    return half_period(other) == 0.0 || half_period(word) < half_period(other);
  endfunction

  logic [39:0] sym_shadow = '0;
  logic [39:0] sc_shadow = '0;
  bit en_shadow = 1'b0;
  logic [39:0] sym_active = '0;
  logic [39:0] sc_active = '0;
  bit en_active = 1'b0;
  bit held = 1'b0;

  // The unit takes a commit at a symbol boundary, which the ports do not show. We keep the rate of
  // the last request and the one before it, and the shorter bit of the two sets the setup and hold
  // times. A reset cancels a pending commit, so after one we keep whichever of the two is faster.
  logic [39:0] sym_word_last = '0;
  logic [39:0] sym_word_new = '0;
  bit reset_since_request = 1'b0;

  // clocks left of a window after an event, 0 outside it
  int cut_left = 0;
  int restart_left = 0;
  int release_left = 0;
  int park_due = 0;

  wire in_range_shadow = in_range(sym_shadow, sc_shadow);
  wire in_range_active = in_range(sym_active, sc_active);
  wire commit_ours = apb_done && paddr[11:0] == RBX_SYS_COMMIT && page_ours && pwdata[RBX_GRP_TCD];
  wire reset_bit_write = apb_done && paddr == 13'(RBX_SYS_CHAN_RESET) && pstrb[0];

  always @(posedge clk) begin
    if (cut_left > 0) cut_left <= cut_left - 1;
    if (restart_left > 0) restart_left <= restart_left - 1;
    if (release_left > 0) release_left <= release_left - 1;
    if (park_due > 0) park_due <= park_due - 1;
    if (!presetn || !rst_n) reset_since_request <= 1'b1;
    if (!presetn) begin
      sym_shadow <= '0;
      sc_shadow  <= '0;
      en_shadow  <= 1'b0;
      sym_active <= '0;
      sc_active  <= '0;
      en_active  <= 1'b0;
      if (held) release_left <= PRESET_CLOCKS;
      held <= 1'b0;
      cut_left <= PRESET_CLOCKS;
      restart_left <= PRESET_CLOCKS;
      park_due <= held ? 0 : PRESET_CLOCKS;
    end else if (apb_done) begin
      if (block_ours && word_index == 6'(RBX_TCD_W_CTRL) && pstrb[0])
        en_shadow <= pwdata[RBX_TCD_CTRL_EN];
      if (block_ours && word_index == 6'(RBX_TCD_W_SYM_FREQ_LO))
        sym_shadow[31:0] <= merge_strobes(sym_shadow[31:0], pwdata, pstrb);
      if (block_ours && word_index == 6'(RBX_TCD_W_SYM_FREQ_HI) && pstrb[0])
        sym_shadow[39:32] <= pwdata[7:0];
      if (block_ours && word_index == 6'(RBX_TCD_W_SC_FREQ_LO))
        sc_shadow[31:0] <= merge_strobes(sc_shadow[31:0], pwdata, pstrb);
      if (block_ours && word_index == 6'(RBX_TCD_W_SC_FREQ_HI) && pstrb[0])
        sc_shadow[39:32] <= pwdata[7:0];
      if (commit_ours) begin
        if (!(reset_since_request && faster(sym_word_last, sym_word_new)))
          sym_word_last <= sym_word_new;
        sym_word_new <= sym_shadow;
        reset_since_request <= 1'b0;
        // A commit into or out of the idle state restarts the NCOs or stops them, and only one
        // that clears EN may cut a high phase.
        if (!(en_shadow && en_active && in_range_shadow && in_range_active))
          restart_left <= COMMIT_CLOCKS;
        if (!en_shadow) begin
          cut_left <= COMMIT_CLOCKS;
          if (!held && release_left == 0) park_due <= COMMIT_CLOCKS;
        end
        sym_active <= sym_shadow;
        sc_active  <= sc_shadow;
        en_active  <= en_shadow;
      end
      if (reset_bit_write && CHANNEL < 2) begin
        if (held && !pwdata[CHANNEL]) release_left <= COMMIT_CLOCKS;
        held <= pwdata[CHANNEL];
      end
    end
  end

  // The serial stage repeats measured lengths from the hold until the first aligned edge after
  // the release, so those phases need not match the symbol clock.
  wire hold_window = held || release_left > 0;
  wire irregular = hold_window || restart_left > 0 || cut_left > 0 || !presetn;
  wire cut_allowed = cut_left > 0 || !presetn;

  // committed bit in clocks, for the setup and hold times
  real bit_clocks;
  always_comb begin
    real a;
    real b;
    a = half_period(sym_word_last);
    b = half_period(sym_word_new);
    if (a == 0.0) bit_clocks = 2.0 * b;
    else if (b == 0.0) bit_clocks = 2.0 * a;
    else bit_clocks = 2.0 * ((a < b) ? a : b);
  end

  // Floors of the serial stage, measured with the committed word: 115/128 of half a symbol from
  // the take of a bit to the rise and 123/128 for the high phase, rounded up (899 and 961 clocks
  // at 32 kbit/s). The faster of the last two requests sets them.
  logic [39:0] floor_word;
  int low_floor;
  int high_floor;
  always_comb begin
    floor_word = (sym_word_last > sym_word_new) ? sym_word_last : sym_word_new;
    if (floor_word == '0) begin
      low_floor  = 0;
      high_floor = 0;
    end else begin
      low_floor  = int'(((64'd115 << 32) + 64'(floor_word) - 1) / 64'(floor_word));
      high_floor = int'(((64'd123 << 32) + 64'(floor_word) - 1) / 64'(floor_word));
    end
  end

  // run lengths of tc_clk and of tc_bit, and the words the symbol NCO added over the tc_clk run

  // A run that saw a core reset is not measured. A phase is exact when the edge that began it
  // came from the symbol clock and no hold, restart or cut touched it.
  logic clk_level_q = 1'b0;
  int clk_run_q = 0;
  bit clk_run_valid_q = 1'b0;
  longint unsigned word_sum_q = 0;
  longint unsigned word_max_q = 0;
  bit phase_aligned_q = 1'b0;
  bit phase_irregular_q = 1'b1;
  int bit_run_q = 0;
  bit bit_run_valid_q = 1'b0;
  int since_rise_q = 0;
  bit rise_seen_q = 1'b0;
  logic bit_level_q = 1'b0;
  int take_lag_q = TAKE_LAG_MIN;

  wire clk_edge = tc_clk !== clk_level_q;
  wire phase_exact = clk_run_valid_q && phase_aligned_q && !phase_irregular_q && !irregular;

  // phase ending in this clock held by its floor, and the next one off the symbol clock
  logic low_held;
  logic high_held;
  wire take_seen = bit_run_valid_q && bit_run_q < clk_run_q;
  wire edge_held = (tc_clk === 1'b1) ? low_held : high_held;

  always @(posedge clk or negedge rst_n) begin
    longint unsigned word_now;
    word_now = word_in_use();
    if (!rst_n) begin
      clk_level_q <= 1'b0;
      clk_run_q <= 0;
      clk_run_valid_q <= 1'b0;
      word_sum_q <= 0;
      word_max_q <= 0;
      phase_aligned_q <= 1'b0;
      phase_irregular_q <= 1'b1;
      bit_run_q <= 0;
      bit_run_valid_q <= 1'b0;
      since_rise_q <= 0;
      rise_seen_q <= 1'b0;
      bit_level_q <= 1'b0;
      take_lag_q <= TAKE_LAG_MIN;
    end else begin
      if (clk_edge) begin
        clk_level_q <= tc_clk;
        clk_run_q <= 1;
        clk_run_valid_q <= 1'b1;
        word_sum_q <= word_now;
        word_max_q <= word_now;
        phase_aligned_q <= clk_run_valid_q && !phase_irregular_q && !irregular && !edge_held;
        phase_irregular_q <= irregular;
      end else begin
        clk_run_q  <= clk_run_q + 1;
        word_sum_q <= word_sum_q + word_now;
        if (word_now > word_max_q) word_max_q <= word_now;
        if (irregular) phase_irregular_q <= 1'b1;
      end
      if (tc_bit !== bit_level_q) begin
        bit_level_q <= tc_bit;
        bit_run_q <= 1;
        bit_run_valid_q <= 1'b1;
      end else begin
        bit_run_q <= bit_run_q + 1;
      end
      if (tc_clk === 1'b1 && clk_level_q !== 1'b1) begin
        since_rise_q <= 1;
        rise_seen_q  <= 1'b1;
        if (phase_exact && take_seen && clk_run_q - bit_run_q > take_lag_q)
          take_lag_q <= clk_run_q - bit_run_q;
      end else begin
        since_rise_q <= since_rise_q + 1;
      end
    end
  end

  // words added over the phase against half a turn, and for a low phase against half a turn
  // beyond whole turns, since tc_clk may stay low for whole symbols without a bit
  longint unsigned exact_slack;
  longint signed   high_error;
  longint signed   low_error;
  always_comb begin
    longint unsigned beyond;
    exact_slack = longint'(EXACT_WORDS) * word_max_q;
    high_error = longint'(word_sum_q) - longint'(HALF_TURN);
    beyond = (word_sum_q >= HALF_TURN) ? (word_sum_q - HALF_TURN) % FULL_TURN : 0;
    if (word_sum_q < HALF_TURN) low_error = longint'(word_sum_q) - longint'(HALF_TURN);
    else if (beyond > FULL_TURN / 2) low_error = longint'(beyond) - longint'(FULL_TURN);
    else low_error = longint'(beyond);
  end

  // A phase held by its floor ends at the floor and after the symbol clock. For a low phase the
  // floor counts from the take, which tc_bit shows only when the bit changes. A phase that did not
  // begin on the symbol clock gives no error, and there the length alone decides.
  wire low_at_floor = take_seen ? bit_run_q <= low_floor + FLOOR_SLACK :
      clk_run_q <= low_floor + take_lag_q + FLOOR_SLACK;
  wire high_at_floor = clk_run_q <= high_floor + FLOOR_SLACK;
  assign low_held = low_at_floor && (!phase_exact || low_error > longint'(exact_slack));
  assign high_held = high_at_floor && (!phase_exact || high_error > longint'(exact_slack));

  function automatic longint unsigned magnitude(input longint signed value);
    return (value < 0) ? longint'(-value) : longint'(value);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !chk_reset_seen);

  wire clk_rise = tc_clk === 1'b1 && clk_level_q === 1'b0;
  wire clk_fall = tc_clk === 1'b0 && clk_level_q === 1'b1;
  wire bit_change = tc_bit !== bit_level_q;

  // serial clock
  known_outputs :
  assert property (!$isunknown({tc_clk, tc_bit, tc_lock, tc_tvalid}))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: serial or stream output unknown", CHANNEL);
  end

  tap_found :
  assert property (clk_edge |-> tap_slot >= 0)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk moved and no symbol word of this channel was found",
           CHANNEL);
  end

  rate_known :
  assert property (clk_rise |-> bit_clocks > 0.0)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk rose with no symbol rate committed", CHANNEL);
  end

  high_wide :
  assert property (clk_fall && clk_run_valid_q && !cut_allowed |-> clk_run_q >= high_floor)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk high for %0d clocks, %0d needed at the committed rate",
           CHANNEL, $sampled(clk_run_q), $sampled(high_floor));
  end

  low_wide :
  assert property (clk_rise && clk_run_valid_q |-> clk_run_q >= low_floor)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk low for %0d clocks, %0d needed at the committed rate",
           CHANNEL, $sampled(clk_run_q), $sampled(low_floor));
  end

  high_exact :
  assert property (clk_fall && phase_exact && !high_held |-> magnitude(high_error) <= exact_slack)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk high for %0d clocks, %0.1f words from half a symbol",
           CHANNEL, $sampled(clk_run_q), $itor($sampled(high_error)) / $itor($sampled(word_max_q)));
  end

  low_exact :
  assert property (clk_rise && phase_exact && !low_held |-> magnitude(low_error) <= exact_slack)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk low for %0d clocks, %0.1f words from a mid-symbol",
           CHANNEL, $sampled(clk_run_q), $itor($sampled(low_error)) / $itor($sampled(word_max_q)));
  end

  // A commit that clears EN and the reload after the register-file reset pull both outputs low.
  parked :
  assert property (park_due == 1 |-> tc_clk === 1'b0 && tc_bit === 1'b0)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_clk or tc_bit still high after EN was cleared", CHANNEL);
  end

  // tc_bit around the rising edge
  bit_still_at_clock :
  assert property (bit_change && !cut_allowed |-> tc_clk === 1'b0 && clk_level_q === 1'b0)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_bit changed while tc_clk was high", CHANNEL);
  end

  bit_setup :
  assert property (clk_rise |-> !bit_change && (!bit_run_valid_q || bit_run_q >= low_floor))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_bit stable %0d clocks before the rise, %0d needed", CHANNEL,
           $sampled(bit_run_q), $sampled(low_floor));
  end

  bit_hold :
  assert property (bit_change && rise_seen_q && !cut_allowed |-> since_rise_q >= high_floor)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_bit changed %0d clocks after the rise, %0d needed", CHANNEL,
           $sampled(since_rise_q), $sampled(high_floor));
  end

  // AXI4-Stream
  valid_holds :
  assert property (tc_tvalid && !tc_tready |=> tc_tvalid)
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_tvalid fell without a handshake", CHANNEL);
  end

  data_holds :
  assert property (tc_tvalid && !tc_tready |=> $stable(tc_tdata))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_tdata changed while waiting", CHANNEL);
  end

  data_known :
  assert property (tc_tvalid |-> !$isunknown(tc_tdata))
  else begin
    fail_count++;
    $error("rbx_tc_serial_chk %0d: tc_tdata unknown while offered", CHANNEL);
  end

  // counts of what was checked
  bit stalled_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && chk_reset_seen) begin
      if (clk_rise) rises++;
      if (clk_fall && clk_run_valid_q && cut_allowed && clk_run_q < high_floor) cuts++;
      else if (clk_fall && clk_run_valid_q) begin
        high_checked++;
        if (shortest_high < 0 || clk_run_q < shortest_high) shortest_high = clk_run_q;
      end
      if (clk_rise && clk_run_valid_q) begin
        low_checked++;
        if (shortest_low < 0 || clk_run_q < shortest_low) shortest_low = clk_run_q;
      end
      if (clk_edge && phase_exact && word_max_q != 0 && edge_held) begin
        floor_ends++;
      end else if (clk_edge && phase_exact && word_max_q != 0) begin
        real words;
        exact_checked++;
        words = $itor(magnitude(clk_rise ? low_error : high_error)) / $itor(word_max_q);
        if (words > worst_exact) worst_exact = words;
      end
      if (tc_tvalid === 1'b1 && tc_tready === 1'b1 && stalled_q) stalls_done++;
    end
    stalled_q <= tc_tvalid === 1'b1 && tc_tready === 1'b0;
  end

  cover_high :
  cover property (clk_fall && clk_run_valid_q && !cut_allowed);

  cover_low :
  cover property (clk_rise && clk_run_valid_q);

  cover_exact :
  cover property (clk_fall && phase_exact);

  cover_stall_done :
  cover property (tc_tvalid && !tc_tready ##1 tc_tvalid && tc_tready);

  final
    $display(
        "rbx_tc_serial_chk %0d: %0d rises, %0d high and %0d low phases checked (shortest %0d and %0d clocks), %0d of them exact (at most %0.2f words off), %0d at a floor, %0d cut, %0d stalls ended in a transfer, %0d failures",
        CHANNEL,
        rises,
        high_checked,
        low_checked,
        shortest_high,
        shortest_low,
        exact_checked,
        worst_exact,
        floor_ends,
        cuts,
        stalls_done,
        fail_count
    );

endmodule
