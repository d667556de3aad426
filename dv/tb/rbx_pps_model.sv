// Pulse-per-second source, not aligned to clk
`timescale 1ns / 100fs

module rbx_pps_model (
    output logic pps
);

  real period_ns = 1.0e6;
  real width_ns = 1000.0;
  real phase_ns = 123.4;
  bit enable = 1'b0;
  int unsigned pulse_count = 0;

  initial pps = 1'b0;

  task automatic start(input real period, input real width, input real phase);
    period_ns = period;
    width_ns = width;
    phase_ns = phase;
    enable = 1'b1;
  endtask

  task automatic stop();
    enable = 1'b0;
  endtask

  initial begin
    forever begin
      while (!enable) #(1000.0);
      #(phase_ns);
      while (enable) begin
        pps = 1'b1;
        pulse_count++;
        #(width_ns);
        pps = 1'b0;
        #(period_ns - width_ns);
      end
    end
  end

endmodule
