// Telecommand sink: AXI4-Stream soft bits with random backpressure, and the command decoder
`timescale 1ns / 100fs

module rbx_tc_sink #(
    parameter int SEED = 23
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [7:0] tc_tdata,
    input  logic       tc_tvalid,
    output logic       tc_tready,
    input  logic       tc_bit,
    input  logic       tc_clk,
    input  logic       tc_lock
);

  localparam int ALIGN_BITS = 24;
  localparam int SOFT_MAX = 31;

  int ready_percent = 70;
  int unsigned seed_state = SEED;
  int unsigned beat_count = 0;
  int unsigned serial_count = 0;
  int unsigned protocol_errors = 0;
  logic [5:0] soft_bits[$];
  bit serial_bits[$];

  logic held_valid = 1'b0;
  logic [7:0] held_data = '0;
  logic tc_clk_last = 1'b0;

  initial tc_tready = 1'b0;

  task automatic set_ready_percent(input int percent);
    ready_percent = percent;
  endtask

  always @(posedge clk) begin
    seed_state = seed_state * 1664525 + 1013904223;
    tc_tready <= ((seed_state >> 8) % 100) < ready_percent;
  end

  // ---------------------------------------------------------------------
  // reference bits, pushed by the testbench as the uplink generator sends them

  bit ref_bits[$];
  longint ref_start[$];
  longint ref_period = 0;

  // Bits that end after this clock were not wholly sent with the modulation the test expects
  // (the test switched it off), so the decoder leaves them unchecked.
  longint ref_valid_end = 64'h7FFF_FFFF_FFFF_FFFF;

  task automatic ref_push(input bit value, input longint start_clock);
    if (ref_start.size() > 0) ref_period = start_clock - ref_start[ref_start.size()-1];
    ref_bits.push_back(value);
    ref_start.push_back(start_clock);
  endtask

  // Bits that overlap an outage of the uplink are left unchecked too. An open outage ends at the
  // largest clock until it is closed.
  longint ref_gap_start[$];
  longint ref_gap_end[$];

  task automatic gap_open(input longint clock);
    ref_gap_start.push_back(clock);
    ref_gap_end.push_back(64'h7FFF_FFFF_FFFF_FFFF);
  endtask

  task automatic gap_close(input longint clock);
    if (ref_gap_end.size() > 0) ref_gap_end[ref_gap_end.size()-1] = clock;
  endtask

  function automatic bit ref_checkable(input int index);
    longint first;
    longint last;
    first = ref_start[index];
    last  = (index + 1 < ref_start.size()) ? ref_start[index+1] : ref_start[index] + ref_period;
    if (last > ref_valid_end) return 1'b0;
    foreach (ref_gap_start[g]) if (first < ref_gap_end[g] && last > ref_gap_start[g]) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // command decoder on tc_bit, tc_clk and tc_lock

  // content checks against the reference run only when a test asks for them
  bit content_check = 1'b0;

  // minimum stable time of tc_bit around the rising edge of tc_clk, in clocks
  int setup_clocks = 0;
  int hold_clocks = 0;

  longint serial_cycle[$];
  int serial_ref[$];  // reference index of each serial bit, -1 before alignment
  int unsigned serial_errors = 0;
  int unsigned serial_checked = 0;
  int unsigned serial_unchecked = 0;
  int unsigned timing_errors = 0;
  int unsigned align_failures = 0;
  int unsigned lock_count = 0;
  int unsigned polarity_changes = 0;

  bit serial_aligned = 1'b0;
  int serial_next_ref = 0;
  bit serial_invert = 1'b0;
  bit serial_invert_known = 1'b0;
  int serial_pending_first = 0;
  int last_aligned_ref = -1;
  bit last_invert = 1'b0;

  longint cycle_count = 0;
  longint bit_change_cycle = -1;
  longint rise_cycle = -1;
  bit hold_watch = 1'b0;
  logic tc_bit_last = 1'b0;
  logic tc_lock_last = 1'b0;

  // Set the stable-time check from the bit period. The interface specification gives 14 us
  // before and 15 us after the sampling edge at 32 kbit/s, and about half a symbol at lower
  // rates, so we scale the 32 kbit/s figures with the period.
  task automatic set_bit_period(input real clocks);
    setup_clocks = $rtoi(clocks * 14.0 / 31.25);
    hold_clocks  = $rtoi(clocks * 15.0 / 31.25);
  endtask

  // first reference index at or after `from` where the pending bits match, -1 if none
  function automatic int find_alignment(input int first, input int from, input bit invert);
    int count;
    count = serial_bits.size() - first;
    for (int r = from; r + count <= ref_bits.size(); r++) begin
      bit ok;
      ok = 1'b1;
      for (int k = 0; k < count && ok; k++)
      if (serial_bits[first+k] != (ref_bits[r+k] ^ invert)) ok = 1'b0;
      if (ok) return r;
    end
    return -1;
  endfunction

  task automatic serial_align();
    int match[2];
    int first;
    first = serial_pending_first;
    for (int inv = 0; inv < 2; inv++)
    match[inv] = find_alignment(first, last_aligned_ref + 1, inv[0]);
    if (match[0] < 0 && match[1] < 0) begin
      if (align_failures == 0)
        $display("tc decoder: serial bits %0d to %0d match no stretch of the sent bits", first,
                 serial_bits.size() - 1);
      align_failures++;
      serial_pending_first++;
      return;
    end

    // a polarity that was already in use wins a tie (alternating patterns match both)
    if (match[0] >= 0 && match[1] >= 0)
      serial_invert = serial_invert_known ? serial_invert : 1'b0;
    else serial_invert = (match[1] >= 0);
    if (serial_invert_known && serial_invert != last_invert) polarity_changes++;
    last_invert = serial_invert;
    serial_invert_known = 1'b1;
    serial_aligned = 1'b1;
    for (int k = first; k < serial_bits.size(); k++) begin
      serial_ref[k] = match[serial_invert] + k - first;
      serial_checked++;
    end
    serial_next_ref = match[serial_invert] + serial_bits.size() - first;
    last_aligned_ref = serial_next_ref - 1;
  endtask

  task automatic serial_take(input bit value);
    int index;
    serial_bits.push_back(value);
    serial_cycle.push_back(cycle_count);
    serial_ref.push_back(-1);
    serial_count++;
    if (!content_check) return;
    index = serial_bits.size() - 1;
    if (serial_aligned) begin
      serial_ref[index] = serial_next_ref;
      last_aligned_ref  = serial_next_ref;
      if (serial_next_ref >= ref_bits.size()) begin
        serial_errors++;
        $display("tc decoder: serial bit %0d has no sent bit yet", index);
      end else if (!ref_checkable(serial_next_ref)) begin
        serial_unchecked++;
      end else if (value != (ref_bits[serial_next_ref] ^ serial_invert)) begin
        serial_errors++;
        if (serial_errors <= 10)
          $display("tc decoder: serial bit %0d (sent bit %0d) is %0d, expected %0d at clock %0d",
                   index, serial_next_ref, value, ref_bits[serial_next_ref] ^ serial_invert,
                   cycle_count);
      end else begin
        serial_checked++;
      end
      serial_next_ref++;
    end else if (serial_bits.size() - serial_pending_first >= ALIGN_BITS) begin
      serial_align();
    end
  endtask

  // a new lock gives a new alignment, which must lie after the last one
  task automatic serial_new_lock();
    lock_count++;
    serial_aligned = 1'b0;
    serial_pending_first = serial_bits.size();
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (tc_lock === 1'b1 && tc_lock_last !== 1'b1) serial_new_lock();
      if (tc_bit !== tc_bit_last) begin
        if (tc_clk === 1'b1 || tc_clk_last === 1'b1) begin
          timing_errors++;
          $display("tc decoder: tc_bit changed while tc_clk was high at clock %0d", cycle_count);
        end
        if (hold_watch && cycle_count - rise_cycle < hold_clocks) begin
          timing_errors++;
          $display("tc decoder: tc_bit held %0d clocks after the edge, %0d needed",
                   cycle_count - rise_cycle, hold_clocks);
        end
        hold_watch = 1'b0;
        bit_change_cycle = cycle_count;
      end
      if (tc_clk === 1'b1 && tc_clk_last !== 1'b1) begin
        if (bit_change_cycle >= 0 && cycle_count - bit_change_cycle < setup_clocks) begin
          timing_errors++;
          $display("tc decoder: tc_bit stable %0d clocks before the edge, %0d needed",
                   cycle_count - bit_change_cycle, setup_clocks);
        end
        if ($isunknown(tc_bit)) begin
          protocol_errors++;
          $display("tc decoder: tc_bit unknown at the edge of tc_clk");
        end
        rise_cycle = cycle_count;
        hold_watch = 1'b1;
        serial_take(tc_bit === 1'b1);
      end
    end else begin
      hold_watch = 1'b0;
    end
    tc_clk_last <= tc_clk;
    tc_bit_last <= tc_bit;
    tc_lock_last <= tc_lock;
    cycle_count++;
  end

  // ---------------------------------------------------------------------
  // AXI4-Stream rules, checked at every edge

  longint beat_cycle[$];
  bit beat_bits[$];
  int unsigned range_errors = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(tc_tvalid)) begin
        protocol_errors++;
        $error("tc sink: tc_tvalid unknown");
      end else if (tc_tvalid) begin
        if (tc_tdata[7:6] !== 2'b00) begin
          protocol_errors++;
          $error("tc sink: tc_tdata[7:6] not zero");
        end
        if (held_valid && tc_tdata !== held_data) begin
          protocol_errors++;
          $error("tc sink: tc_tdata changed while stalled");
        end
        if ($isunknown(tc_tdata) || $signed(tc_tdata[5:0]) < -SOFT_MAX) begin
          range_errors++;
          $display("tc sink: soft bit %0d outside plus or minus 31", $signed(tc_tdata[5:0]));
        end
      end else if (held_valid) begin
        protocol_errors++;
        $error("tc sink: tc_tvalid dropped without a handshake");
      end
      if (tc_tvalid === 1'b1 && tc_tready === 1'b1) begin
        soft_bits.push_back(tc_tdata[5:0]);
        beat_bits.push_back(!tc_tdata[5]);
        beat_cycle.push_back(cycle_count);
        beat_count++;
      end
      held_valid <= (tc_tvalid === 1'b1) && (tc_tready !== 1'b1);
      held_data  <= tc_tdata;
    end else begin
      held_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // stream against the serial bits

  // A core reset empties the FIFO and clearing EN may drop the serial edge of the last bit, so
  // the testbench marks both, and the comparison runs from mark to mark.
  int mark_serial[$];
  int mark_beats[$];
  bit mark_en_clear[$];

  task automatic mark(input bit en_clear);
    mark_serial.push_back(serial_bits.size());
    mark_beats.push_back(beat_bits.size());
    mark_en_clear.push_back(en_clear);
  endtask

  // Compares the beats of one stretch with the serial bits of the same stretch. Bits missing
  // from the stream must form gaps, which are counted as drops.
  task automatic compare_stretch(input int s_first, input int s_end, input int b_first,
                                 input int b_end, input bit en_clear, output int drops,
                                 output int gaps, output int errors, output int tail);
    int s;
    int b;
    s = s_first;
    b = b_first;
    drops = 0;
    gaps = 0;
    errors = 0;
    while (b < b_end) begin
      if (s < s_end && beat_bits[b] == serial_bits[s]) begin
        s++;
        b++;
      end else begin
        int skip;
        int found;
        int span;
        found = -1;
        span  = (b_end - b < ALIGN_BITS) ? b_end - b : ALIGN_BITS;
        for (skip = 1; s + skip + span <= s_end && found < 0; skip++) begin
          bit ok;
          ok = 1'b1;
          for (int k = 0; k < span && ok; k++)
          if (beat_bits[b+k] != serial_bits[s+skip+k]) ok = 1'b0;
          if (ok) found = skip;
        end
        if (found > 0) begin
          drops += found;
          gaps++;
          s += found;
        end else if (en_clear && b == b_end - 1 && s == s_end) begin
          // the last bit before EN was cleared had no serial edge
          b++;
        end else begin
          errors++;
          if (errors <= 5)
            $display("tc sink: beat %0d (clock %0d) fits no later serial bit", b, beat_cycle[b]);
          b++;
        end
      end
    end
    tail = s_end - s;
  endtask

  int unsigned stream_drops = 0;
  int unsigned stream_gaps = 0;
  int unsigned stream_errors = 0;
  int unsigned stream_flushed = 0;

  // whole comparison, with the stream drained
  task automatic compare_all();
    int s_first;
    int b_first;
    int drops;
    int gaps;
    int errors;
    int tail;
    stream_drops = 0;
    stream_gaps = 0;
    stream_errors = 0;
    stream_flushed = 0;
    s_first = 0;
    b_first = 0;
    for (int m = 0; m <= mark_serial.size(); m++) begin
      int s_end;
      int b_end;
      bit last;
      last  = (m == mark_serial.size());
      s_end = last ? serial_bits.size() : mark_serial[m];
      b_end = last ? beat_bits.size() : mark_beats[m];
      compare_stretch(s_first, s_end, b_first, b_end, !last && mark_en_clear[m], drops, gaps,
                      errors, tail);

      // serial bits missing at the end were flushed by a core reset, or else dropped
      if (!last && !mark_en_clear[m]) begin
        stream_flushed += tail;
      end else if (tail > 0) begin
        drops += tail;
        gaps++;
      end
      stream_drops += drops;
      stream_gaps += gaps;
      stream_errors += errors;
      s_first = s_end;
      b_first = b_end;
    end
  endtask

  function automatic int unsigned error_count();
    return serial_errors + timing_errors + align_failures + range_errors + protocol_errors;
  endfunction

  task automatic report();
    $display("tc decoder: %0d serial bits, %0d checked, %0d unchecked, %0d errors,",
             serial_bits.size(), serial_checked, serial_unchecked, serial_errors,
             " %0d timing errors, %0d alignment failures, %0d locks, %0d polarity changes",
             timing_errors, align_failures, lock_count, polarity_changes);
    $display("tc sink: %0d beats, %0d protocol errors, %0d range errors", beat_bits.size(),
             protocol_errors, range_errors);
  endtask

endmodule
