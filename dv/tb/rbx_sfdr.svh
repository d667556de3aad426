// Spur-free dynamic range of a real record, shared by the unit and top-level testbenches

// in-place radix-2 decimation-in-time transform
task automatic sfdr_fft(inout real re[], inout real im[]);
  int n;
  int bits;
  int j;
  n = re.size();
  bits = $clog2(n);
  for (int k = 0; k < n; k++) begin
    j = 0;
    for (int b = 0; b < bits; b++) if ((k & (1 << b)) != 0) j |= 1 << (bits - 1 - b);
    if (j > k) begin
      real t;
      t = re[k];
      re[k] = re[j];
      re[j] = t;
      t = im[k];
      im[k] = im[j];
      im[j] = t;
    end
  end
  for (int span = 2; span <= n; span *= 2) begin
    int half;
    half = span / 2;
    for (int m = 0; m < half; m++) begin
      real wr;
      real wi;
      wr = $cos(-6.283185307179586 * m / span);
      wi = $sin(-6.283185307179586 * m / span);
      for (int k = m; k < n; k += span) begin
        real tr;
        real ti;
        tr = wr * re[k+half] - wi * im[k+half];
        ti = wr * im[k+half] + wi * re[k+half];
        re[k+half] = re[k] - tr;
        im[k+half] = im[k] - ti;
        re[k] = re[k] + tr;
        im[k] = im[k] + ti;
      end
    end
  end
endtask

// The carrier is carrier_bin, or the largest bin from guard_bins up when carrier_bin is negative.
// The spur is the largest bin from DC to fs/2 outside guard_bins of DC, of the carrier and of every
// bin in masked_bins. A coherent tone takes the plain record (blackman_harris clear) and a guard of
// zero, any other tone the 4-term Blackman-Harris window and a guard of a few bins.
task automatic sfdr_measure(input real samples[], input bit blackman_harris,
                            input int carrier_bin, input int guard_bins, input int masked_bins[$],
                            output real sfdr_dbc, output int peak_bin, output int spur_bin);
  real re[];
  real im[];
  real power[];
  bit masked[];
  int n;
  real peak;
  real spur;
  n  = samples.size();
  re = new[n];
  im = new[n];
  for (int k = 0; k < n; k++) begin
    real w;
    real a;
    if (blackman_harris) begin
      a = 6.283185307179586 * k / n;
      w = 0.35875 - 0.48829 * $cos(a) + 0.14128 * $cos(2.0 * a) - 0.01168 * $cos(3.0 * a);
    end else begin
      w = 1.0;
    end
    re[k] = samples[k] * w;
    im[k] = 0.0;
  end
  sfdr_fft(re, im);

  power = new[n / 2 + 1];
  masked = new[n / 2 + 1];
  peak = 0.0;
  peak_bin = carrier_bin;
  for (int k = 0; k <= n / 2; k++) begin
    power[k]  = re[k] * re[k] + im[k] * im[k];
    masked[k] = (k < guard_bins);
    if (carrier_bin < 0 && power[k] > peak && k >= guard_bins) begin
      peak = power[k];
      peak_bin = k;
    end
  end
  if (carrier_bin >= 0) peak = power[carrier_bin];
  for (int k = peak_bin - guard_bins; k <= peak_bin + guard_bins; k++)
    if (k >= 0 && k <= n / 2) masked[k] = 1'b1;
  foreach (masked_bins[e]) begin
    for (int k = masked_bins[e] - guard_bins; k <= masked_bins[e] + guard_bins; k++)
      if (k >= 0 && k <= n / 2) masked[k] = 1'b1;
  end

  spur = 0.0;
  spur_bin = 0;
  for (int k = 0; k <= n / 2; k++) begin
    if (!masked[k] && power[k] > spur) begin
      spur = power[k];
      spur_bin = k;
    end
  end
  if (spur <= 0.0) sfdr_dbc = 400.0;
  else sfdr_dbc = 10.0 * $log10(peak / spur);
endtask
