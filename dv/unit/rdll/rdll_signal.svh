// Band-limited ranging code at 8 Msps for the rdll and racq testbenches

// Steps of a 2 MHz Blackman-windowed sinc low-pass, +-2 us, 0.5 ns grid
localparam real SIG_HALF = 2.0e-6;
localparam real SIG_DT = 0.5e-9;
localparam integer SIG_N = 8001;
localparam real SIG_FC = 2.0e6;
localparam real SIG_PI = 3.14159265358979323846;
localparam real SIG_CLOCK = 64.0e6;

real sig_step_tab[0:SIG_N-1];

task automatic sig_init;
  real t;
  real w;
  real h;
  real h_prev;
  real sum;
  integer n;
  begin
    sum = 0.0;
    h_prev = 0.0;
    for (n = 0; n < SIG_N; n = n + 1) begin
      t = -SIG_HALF + n * SIG_DT;
      w = 0.42 + 0.5 * $cos(SIG_PI * t / SIG_HALF) + 0.08 * $cos(2.0 * SIG_PI * t / SIG_HALF);
      if (n == 0 || n == SIG_N - 1) w = 0.0;
      if (t == 0.0) h = 2.0 * SIG_FC;
      else h = $sin(2.0 * SIG_PI * SIG_FC * t) / (SIG_PI * t);
      h = h * w;
      if (n > 0) sum = sum + 0.5 * (h + h_prev) * SIG_DT;
      sig_step_tab[n] = sum;
      h_prev = h;
    end
    for (n = 0; n < SIG_N; n = n + 1) sig_step_tab[n] = sig_step_tab[n] / sum;
  end
endtask

// rise from 0 to 1 at time t from the boundary
function automatic real sig_rise(input real t);
  real x;
  integer n;
  begin
    if (t <= -SIG_HALF) sig_rise = 0.0;
    else if (t >= SIG_HALF) sig_rise = 1.0;
    else begin
      x = (t + SIG_HALF) / SIG_DT;
      n = $rtoi(x);
      if (n >= SIG_N - 1) sig_rise = 1.0;
      else sig_rise = sig_step_tab[n] + (x - n) * (sig_step_tab[n+1] - sig_step_tab[n]);
    end
  end
endfunction

// test code: up to six components, phase of chip n is (n + offset) mod length
integer sig_len[0:5];
integer sig_weight[0:5];
integer sig_offset[0:5];
reg [63:0] sig_seq[0:5];
integer sig_rclk;

function automatic integer sig_mod(input longint value, input integer length);
  longint r;
  begin
    r = value % length;
    if (r < 0) r = r + length;
    sig_mod = int'(r);
  end
endfunction

function automatic integer sig_comp_phase(input longint chip, input integer k);
  sig_comp_phase = sig_mod(chip + sig_offset[k], sig_len[k]);
endfunction

function automatic integer sig_chip(input longint chip, input bit composite);
  integer k;
  integer sum;
  integer bit_value;
  integer clock_value;
  begin
    sum = 0;
    clock_value = 1;
    for (k = 0; k < 6; k = k + 1) begin
      if (sig_len[k] >= 2) begin
        bit_value = sig_seq[k][sig_comp_phase(chip, k)] ? 1 : -1;
        sum = sum + bit_value * sig_weight[k];
        if (k == sig_rclk) clock_value = bit_value;
      end
    end
    if (!composite || sum == 0) sig_chip = clock_value;
    else sig_chip = (sum > 0) ? 1 : -1;
  end
endfunction

// code value at chip position theta (chips) for chip rate rc
function automatic real sig_value(input real theta, input real rc, input bit composite);
  longint first;
  longint boundary;
  integer span;
  real value;
  begin
    span  = $rtoi(SIG_HALF * rc) + 2;
    first = longint'($floor(theta)) - span;
    value = sig_chip(first - 1, composite);
    for (boundary = first; boundary <= first + 2 * span + 1; boundary = boundary + 1) begin
      value = value + (sig_chip(boundary, composite) - sig_chip(boundary - 1, composite)) *
          sig_rise((theta - boundary) / rc);
    end
    sig_value = value;
  end
endfunction
