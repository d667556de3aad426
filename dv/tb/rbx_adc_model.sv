// ADC with the external VGA in front of it
`timescale 1ns / 100fs

module rbx_adc_model #(
    parameter int ADC_W     = 14,
    parameter int GAIN_W    = 8,
    parameter int MAX_DELAY = 1024
) (
    input  logic                     clk,
    input  real                      if_sample,
    input  logic        [GAIN_W-1:0] agc_gain,
    output logic signed [ ADC_W-1:0] adc_data
);

  localparam real FULL_SCALE = 2.0 ** (ADC_W - 1) - 1.0;
  localparam int CODE_MAX = 2 ** (ADC_W - 1) - 1;
  localparam int CODE_MIN = -(2 ** (ADC_W - 1));

  // VGA law: gain_db = gain_sign * agc_gain * step_db + offset_db
  real step_db = 0.25;
  real gain_sign = 1.0;
  real offset_db = 0.0;
  int delay_clocks = 0;

  real gain_db;
  real gain_lin = 1.0;
  int unsigned clip_count = 0;
  longint unsigned sample_count = 0;

  logic [GAIN_W-1:0] gain_history[MAX_DELAY];
  int write_index = 0;

  initial begin
    adc_data = '0;
    foreach (gain_history[k]) gain_history[k] = '0;
  end

  task automatic set_vga(input real step, input int delay, input real sign, input real offset);
    step_db = step;
    delay_clocks = (delay < 0) ? 0 : (delay >= MAX_DELAY ? MAX_DELAY - 1 : delay);
    gain_sign = sign;
    offset_db = offset;
  endtask

  task automatic clear_counts();
    clip_count   = 0;
    sample_count = 0;
  endtask

  function automatic real gain_word_db(input logic [GAIN_W-1:0] word);
    return gain_sign * $itor(word) * step_db + offset_db;
  endfunction

  // The generator updates on the rising edge, so the converter samples on
  // the falling edge and the design sees a stable word at its next edge.
  always @(negedge clk) begin
    logic [GAIN_W-1:0] gain_now;
    logic [GAIN_W-1:0] gain_applied;
    real scaled;
    int code;
    gain_now = $isunknown(agc_gain) ? '0 : agc_gain;
    gain_history[write_index] = gain_now;
    gain_applied = gain_history[(write_index-delay_clocks+MAX_DELAY)%MAX_DELAY];
    write_index = (write_index + 1) % MAX_DELAY;
    gain_db = gain_word_db(gain_applied);
    gain_lin = 10.0 ** (gain_db / 20.0);
    scaled = if_sample * gain_lin * FULL_SCALE;
    if (scaled >= $itor(CODE_MAX)) begin
      code = CODE_MAX;
      clip_count++;
    end else if (scaled <= $itor(CODE_MIN)) begin
      code = CODE_MIN;
      clip_count++;
    end else begin
      code = $rtoi($floor(scaled + 0.5));
    end
    adc_data <= code[ADC_W-1:0];
    sample_count++;
  end

endmodule
