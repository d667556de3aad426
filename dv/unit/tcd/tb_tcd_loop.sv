// rbx_tcd_loop: start-up load, hold, the edges of the limits, and the error, soft value, integrator and
// frequency word against an integer model (60 k clocks)
module tb_tcd_loop;

  localparam int TRIALS = 300;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg loop_en = 1'b0;
  reg loop_hold = 1'b0;
  reg dump_valid = 1'b0;
  reg dump_amp_update = 1'b1;
  reg [24:0] dump_error = '0;
  reg [23:0] dump_amp = '0;
  reg [23:0] dump_start_big = '0;
  reg [23:0] dump_start_small = '0;
  reg [23:0] dump_scale = '0;
  reg [39:0] loop_nominal = '0;
  reg [21:0] loop_k1 = '0;
  reg [21:0] loop_k2 = '0;
  reg loop_aid_en = 1'b0;
  reg [23:0] loop_aid_ratio = '0;
  reg [39:0] cpll_freq = '0;
  reg [3:0] loop_amp_shift = 4'd0;
  reg [23:0] loop_amp_floor = 24'd0;
  wire [39:0] loop_freq;
  wire loop_update;
  wire [23:0] loop_amplitude;
  wire [23:0] loop_error;
  wire loop_error_live;
  wire [23:0] loop_recip;
  wire [63:0] loop_integ;
  wire [5:0] loop_soft;
  wire loop_soft_valid;
  wire loop_sat;

  rbx_tcd_loop dut (
      .clk(clk),
      .rst_n(rst_n),
      .loop_en(loop_en),
      .loop_hold(loop_hold),
      .dump_valid(dump_valid),
      .dump_amp_update(dump_amp_update),
      .dump_error(dump_error),
      .dump_amp(dump_amp),
      .dump_start_big(dump_start_big),
      .dump_start_small(dump_start_small),
      .dump_scale(dump_scale),
      .loop_nominal(loop_nominal),
      .loop_k1(loop_k1),
      .loop_k2(loop_k2),
      .loop_aid_en(loop_aid_en),
      .loop_aid_ratio(loop_aid_ratio),
      .cpll_freq(cpll_freq),
      .loop_amp_shift(loop_amp_shift),
      .loop_amp_floor(loop_amp_floor),
      .loop_freq(loop_freq),
      .loop_update(loop_update),
      .loop_amplitude(loop_amplitude),
      .loop_error(loop_error),
      .loop_error_live(loop_error_live),
      .loop_recip(loop_recip),
      .loop_integ(loop_integ),
      .loop_soft(loop_soft),
      .loop_soft_valid(loop_soft_valid),
      .loop_sat(loop_sat),
      .loop_mul_blocked(1'b0),
      .loop_mul_busy(),
      .loop_mul_claim(),
      .loop_mul_a(loop_mul_a),
      .loop_mul_b(loop_mul_b),
      .loop_mul_p(loop_mul_p)
  );

  // the multiplier that rbx_tcd shares between its two loops
  wire [39:0] loop_mul_a;
  wire [23:0] loop_mul_b;
  wire [63:0] loop_mul_p;

  rbx_mul #(
      .A_W(40),
      .B_W(24),
      .STAGES(4)
  ) u_loop_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b0),
      .a(loop_mul_a),
      .b(loop_mul_b),
      .out_valid(),
      .p(loop_mul_p)
  );

  int errors = 0;

  // round half to even of value / 2^shift
  function automatic longint round_div(input longint value, input int shift);
    longint quo;
    longint rem;
    longint half;
    begin
      if (shift <= 0) return value <<< (-shift);
      quo  = value >>> shift;
      rem  = value - (quo <<< shift);
      half = 64'sd1 <<< (shift - 1);
      if (rem > half || (rem == half && quo[0])) quo = quo + 1;
      return quo;
    end
  endfunction

  function automatic longint clamp(input longint value, input longint lo, input longint hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  // 128-bit product rounding for the aid term
  function automatic longint aid_model(input logic signed [39:0] freq, input logic signed [23:0] ratio);
    logic signed [127:0] p;
    logic signed [127:0] quo;
    logic signed [127:0] rem;
    begin
      p   = 128'(freq) * 128'(ratio);
      quo = p >>> 32;
      rem = p - (quo <<< 32);
      if (rem > (128'sd1 <<< 31) || (rem == (128'sd1 <<< 31) && quo[0])) quo = quo + 1;
      return longint'(quo);
    end
  endfunction

  function automatic longint term_model(input longint product, input int shift);
    return (shift <= 24) ? (product <<< (24 - shift)) : round_div(product, shift - 24);
  endfunction

  // Limits of the proportional term and the integrator: whole words from -L - 1 to L, with L the
  // nominal word over 4 and over 128.
  function automatic longint limit(input longint value, input longint words);
    return clamp(value, -(words + 1) <<< 24, ((words + 1) <<< 24) - 1);
  endfunction

  longint model_int = 0;
  longint model_freq;
  longint recip;
  longint err_model;
  longint soft_model;
  longint prop;
  longint aid;
  longint den;
  int amp_value;
  int k1_mant;
  int k1_shift;
  int k2_mant;
  int k2_shift;
  int checked = 0;

  task automatic dump(input int error_value, input int amp_in, input int scale_value);
    begin
      @(negedge clk);
      dump_error = 25'(error_value);
      dump_amp   = 24'(amp_in);
      dump_start_big = 24'(amp_in);
      dump_start_small = 24'd0;
      dump_scale = 24'(scale_value);
      dump_valid = 1'b1;
      @(negedge clk);
      dump_valid = 1'b0;
    end
  endtask

  // one dump with a start value apart from the filter input, then the error and integrator after it
  task automatic start_dump(input int error_value, input int amp_in, input int start_in,
                            input int start_small, input longint err_expect, input bit live_expect,
                            input string what);
    longint integ_before;
    begin
      integ_before = $signed(loop_integ);
      @(negedge clk);
      dump_error = 25'(error_value);
      dump_amp = 24'(amp_in);
      dump_start_big = 24'(start_in);
      dump_start_small = 24'(start_small);
      dump_scale = 24'd0;
      dump_valid = 1'b1;
      @(negedge clk);
      dump_valid = 1'b0;
      @(posedge clk iff loop_update);
      @(posedge clk);
      if ($signed(loop_error) != err_expect || loop_error_live !== live_expect) begin
        errors++;
        $display("%s: error %0d live %0d, expected %0d live %0d", what, $signed(loop_error),
                 loop_error_live, err_expect, live_expect);
      end
      if (!live_expect && $signed(loop_integ) != integ_before) begin
        errors++;
        $display("%s: integrator moved from %0d to %0d", what, integ_before, $signed(loop_integ));
      end
      repeat (132) @(posedge clk);
    end
  endtask

  function automatic longint norm_error(input int error_value, input int amp_value);
    longint r;
    r = (64'sd1 <<< 29) / clamp(amp_value, 64, 1 << 30);
    if (r > 24'h7FFFFF) r = 24'h7FFFFF;
    return clamp(round_div(longint'(error_value) * r, 13), -(1 << 23) + 1, (1 << 23) - 1);
  endfunction

  // Start-up and hold. The first dump after an enable or a hold is passed over, the next one loads
  // the amplitude from its start value, and the error stays zero until the reciprocal of the load
  // is ready.
  task automatic start_and_hold();
    begin
      loop_k1 = {6'd20, 16'd40000};
      loop_k2 = {6'd30, 16'd30000};
      loop_amp_shift = 4'd6;
      start_dump(3000, 5000, 5000, 0, 0, 1'b0, "first dump after enable");
      // start value 19000 + 4003 / 4, rounded down
      start_dump(3000, 900, 19000, 4003, 0, 1'b0, "loading dump");
      if ($signed(loop_amplitude) != 20000) begin
        errors++;
        $display("amplitude %0d after the load, 20000 expected", $signed(loop_amplitude));
      end
      start_dump(3000, 20000, 1, 0, norm_error(3000, 20000), 1'b1, "first update");
      // a large error against the loaded amplitude is no longer limited to plus or minus two
      start_dump(200000, 20000, 1, 0, norm_error(200000, 20000), 1'b1, "large error");
      model_int = $signed(loop_integ);
      loop_hold = 1'b1;
      start_dump(3000, 20000, 1, 0, 0, 1'b0, "dump in hold");
      if (loop_freq != 40'(longint'(loop_nominal) + round_div(model_int, 24))) begin
        errors++;
        $display("word %0d in hold, %0d expected", loop_freq,
                 longint'(loop_nominal) + round_div(model_int, 24));
      end
      loop_hold = 1'b0;
      start_dump(3000, 20000, 1, 0, 0, 1'b0, "first dump after the hold");
      start_dump(3000, 20000, 7000, 0, 0, 1'b0, "loading dump after the hold");
      start_dump(-3000, 7000, 7000, 0, norm_error(-3000, 7000), 1'b1, "first update after the hold");
      loop_amp_shift = 4'd0;
      restart(1000);
    end
  endtask

  // back to the reset state, with the amplitude loaded and the reciprocal ready
  task automatic restart(input int amp_in);
    begin
      loop_en = 1'b0;
      repeat (2) @(posedge clk);
      loop_en = 1'b1;
      dump(0, amp_in, 0);
      dump(0, amp_in, 0);
      repeat (132) @(posedge clk);
      model_int = 0;
    end
  endtask

  // One update at the edge of a limit. An amplitude of 2^16 makes the normalized error the dump
  // error itself, and a mantissa of one with shift s gives a term of e 2^(24 - s).
  task automatic limit_edge(input int e_value, input int shift, input bit integral, input bit sat_expect,
                            input string what);
    bit sat_seen;
    begin
      loop_k1 = integral ? 22'd0 : {6'(shift), 16'd1};
      loop_k2 = integral ? {6'(shift), 16'd1} : 22'd0;
      prop = integral ? 0 : limit(term_model(e_value, shift), longint'(loop_nominal) / 4);
      if (integral) model_int = limit(model_int + term_model(e_value, shift), longint'(loop_nominal) / 128);
      model_freq = longint'(loop_nominal) + round_div(model_int + prop, 24);
      sat_seen = 1'b0;
      fork
        dump(e_value, 1 << 16, 0);
        begin
          @(posedge clk iff loop_update);
          @(posedge clk);
        end
        while (!loop_update) begin
          @(posedge clk);
          sat_seen |= loop_sat;
        end
      join
      if ($signed(loop_integ) != model_int || loop_freq != 40'(model_freq) || sat_seen != sat_expect) begin
        errors++;
        $display("%s: integ %0d/%0d freq %0d/%0d sat %0d/%0d", what, $signed(loop_integ), model_int, loop_freq,
                 model_freq, sat_seen, sat_expect);
      end
      repeat (132) @(posedge clk);
    end
  endtask

  // The proportional term and the integrator pass whole words from -L - 1 to L, with L the
  // nominal word over 4 and over 128, and saturate one word beyond.
  task automatic limit_edges();
    int lp;
    int li;
    begin
      loop_nominal = 40'd16000000;
      lp = 4000000;
      li = 125000;
      restart(1 << 16);
      limit_edge(lp, 0, 1'b0, 1'b0, "proportional term at L");
      limit_edge(lp + 1, 0, 1'b0, 1'b1, "proportional term above L");
      limit_edge(-lp - 1, 0, 1'b0, 1'b0, "proportional term at -L - 1");
      limit_edge(-lp - 2, 0, 1'b0, 1'b1, "proportional term below -L - 1");
      limit_edge(2 * lp + 1, 1, 1'b0, 1'b0, "proportional term half a word above L");
      limit_edge(-2 * lp - 1, 1, 1'b0, 1'b0, "proportional term half a word above -L - 1");
      limit_edge(li, 0, 1'b1, 1'b0, "integrator at L");
      limit_edge(1, 0, 1'b1, 1'b1, "integrator above L");
      restart(1 << 16);
      limit_edge(-li - 1, 0, 1'b1, 1'b0, "integrator at -L - 1");
      limit_edge(-1, 1, 1'b1, 1'b1, "integrator below -L - 1");
      loop_nominal = 40'd1099511628;
      restart(1000);
    end
  endtask

  initial begin
    int e_value;
    int s_value;
    void'($urandom(11));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    loop_nominal = 40'd1099511628;
    loop_en = 1'b1;
    start_and_hold();
    limit_edges();
    for (int t = 0; t < TRIALS; t++) begin
      // amplitude from 16 to 2^22 with a log-uniform spread, floor sometimes above it
      amp_value = 16 << $urandom_range(0, 18);
      amp_value = amp_value + $urandom_range(0, amp_value - 1);
      loop_amp_floor = (t % 5 == 0) ? 24'($urandom_range(0, 4000)) : 24'd0;
      k1_mant = $urandom_range(1, 65535);
      k1_shift = $urandom_range(0, 40);
      k2_mant = $urandom_range(1, 65535);
      k2_shift = $urandom_range(10, 48);
      loop_k1 = {6'(k1_shift), 16'(k1_mant)};
      loop_k2 = {6'(k2_shift), 16'(k2_mant)};
      loop_aid_en = (t % 3 != 0);
      loop_aid_ratio = 24'($urandom());
      cpll_freq = {8'($urandom()), 32'($urandom())};
      // first dump sets the amplitude, the second is checked
      dump(0, amp_value, 0);
      repeat (132) @(posedge clk);
      e_value = $signed(25'($urandom())) >>> $urandom_range(0, 20);
      s_value = $signed(24'($urandom())) >>> $urandom_range(0, 20);
      den = clamp(amp_value, (loop_amp_floor < 64) ? 64 : loop_amp_floor, 1 << 30);
      recip = (64'sd1 <<< 29) / den;
      if (recip > 24'h7FFFFF) recip = 24'h7FFFFF;
      err_model = clamp(round_div(longint'(e_value) * recip, 13), -(1 << 23) + 1, (1 << 23) - 1);
      soft_model = clamp(round_div(longint'(s_value) * recip, 26), -31, 31);
      if (soft_model == 0) soft_model = (s_value < 0) ? -1 : 1;
      prop = limit(term_model(longint'(k1_mant) * err_model, k1_shift), longint'(loop_nominal) / 4);
      model_int = limit(model_int + term_model(longint'(k2_mant) * err_model, k2_shift),
                        longint'(loop_nominal) / 128);
      aid = loop_aid_en ? aid_model($signed(cpll_freq), $signed(loop_aid_ratio)) : 0;
      model_freq = clamp(longint'(loop_nominal) + aid + round_div(model_int + prop, 24), 0,
                         (64'sd1 <<< 40) - 1);
      dump(e_value, amp_value, s_value);
      fork
        begin
          @(posedge clk iff loop_soft_valid);
          if (loop_soft !== 6'(soft_model)) begin
            errors++;
            if (errors < 8) $display("trial %0d: soft %0d, model %0d", t, $signed(loop_soft), soft_model);
          end
        end
        begin
          @(posedge clk iff loop_update);
          @(posedge clk);
          if ($signed(loop_error) != err_model || $signed(loop_integ) != model_int || loop_freq != 40'(model_freq)) begin
            errors++;
            if (errors < 8)
              $display("trial %0d: error %0d/%0d integ %0d/%0d freq %0d/%0d", t, $signed(loop_error), err_model,
                       $signed(loop_integ), model_int, loop_freq, model_freq);
          end
        end
      join
      checked++;
    end
    if (errors == 0) $display("TEST PASSED: tcd_loop");
    else $display("TEST FAILED: tcd_loop: %0d of %0d trials differ from the model", errors, checked);
    $finish;
  end

endmodule
