Chip regeneration numerics
==========================

In the regenerative build rbx_rgen sends the DLL's composite chip on at 64 MHz as rng_data, with
+2047 for a +1 chip and -2047 for a -1 chip, and turns every chip transition into a band-limited
step over 12 clocks. The DLL's outputs reach rng_data after a fixed delay of RBX_RGEN_LAT = 14
clocks, whatever the chip rate or Doppler, so the turnaround delay holds still. Without code lock
(or with EN clear) rng_data is zero and rng_enable is low.

Edge clocks
-----------

The downlink is a real signal at fs/4, so the DAC output also carries the mirror image of the PM
spectrum. Whatever a chip edge has near fs/2 folds onto the carrier, and with a sharp edge this
moves the edge that a receiver measures by up to half a clock, depending on where the edge falls
within its clock. We therefore shape every transition as the raised-cosine step

.. code-block:: text

   S(x) = 1/2 + x/L + sin(2 pi x / L) / (2 pi)      for -L/2 <= x <= L/2, L = 12

with x in clocks from the edge instant. Its slope is a Hann pulse of 12 clocks, which has nulls at
every multiple of 5.33 MHz from 10.67 MHz on, fs/2 among them, and falls by 18 dB an octave between
them. The numerics section on the turnaround delay gives the model behind the choice of L. The step is centred on the edge instant,
so it adds no delay of its own beyond the clocks that the output must wait for it.

The NCO phase just after the wrap, divided by the frequency word that produced the wrap, is the
time alpha from the edge to the clock in which the DLL reports the chip end (clock t). The edge
instant is t - alpha, and the step reaches from sample t - 6 to sample t + 5,

.. code-block:: text

   rng(t - 6 + k) = new x 2047 x (2 S(k - 6 + alpha) - 1)      k = 0 .. 11

For example, a rising edge a quarter of a clock before clock t (alpha = 0.25) gives -2047, -2017,
-1881, -1584, -1114, -505, 170, 823, 1370, 1755, 1967 and 2040 for k = 0 to 11. Every other sample is the chip value. A chip
that keeps its value has no edge. Windows cannot overlap while a chip lasts 12 clocks or more, and at
the specification's rates it lasts at least 32, so at most one edge is shaped at a time. A new edge
inside a window restarts the window, which only codes faster than 5.33 Mchip/s can cause.

The reciprocal 2^56 / F comes from rbx_divu at one bit a clock. Its 41-bit trial subtraction is
cut after the low 20 bits (RBX_RGEN_RECIP_SPLIT), so that one clock holds only half the carry
chain, as the divider section of the common numerics describes. A division then takes 59 clocks
from its start to the result, one more than without the cut, and the divider is restarted in the
clock after it finishes, so a new reciprocal arrives every 60 clocks. A new frequency word from the
DLL waits for the division in flight and goes into the next, which puts it into the edge
arithmetic at most 120 clocks after it leaves the DLL (118 clocks without the cut). The loop's
small frequency updates reach the edges within that time. After a large commit of the nominal chip
rate the edges of the first 120 clocks are off until the reciprocal catches up.

The step comes from a constant table, ``rbx_rgen_edge_rom``, written by
``dv/model/gen_rgen_edge.py``. It holds (2 S - 1) x 2047 x 2^3 at 32 points a clock across the 12
clocks (384 entries of 15 bits), each with the 9-bit slope to the next point. The window step k and
the top 5 bits of alpha pick the entry, and the low 7 bits interpolate along the slope,

.. code-block:: text

   rng = round((value x 2^7 + slope x low) / 2^10)

in which the product is exact and the one rounding is half to even. The generator takes L, the
shape, the points per clock and the guard bits as arguments, prints the error figures below and
refuses to write a table that the constants of ``rbx_rgen_regs.vh`` do not match.

An area error of e LSB clocks moves a step of height 4094 LSB by e / 4094 clock, which is how the
figures below turn sample errors into edge shifts. Linear interpolation between 32 points a clock
leaves at most (2 pi / 12^2) / (8 x 32^2) = 5.3e-6 of the step height (0.02 LSB), and the entries
are rounded to 1/16 LSB. Together they stay within 0.07 LSB a sample and move no edge by more than
1.0 ps at any of the 4096 fractions. The rounding to the 12 bits of rng_data then adds up to 0.5
LSB a sample, which moves an edge by at most 11.8 ps (3.9 ps rms over the fractions). That part is
set by the width of rng_data: 64 points a clock or a fourth guard bit leave it near 12 ps.

.. list-table::
   :header-rows: 1
   :widths: 26 22 26 26

   * - point
     - mode
     - added error
     - range
   * - phase to 26 bits (drop 14)
     - truncation
     - below 2^-12 of a clock at 100 kchip/s
     - phase below F
   * - reciprocal 2^56 / F
     - floor
     - relative 2^-21 or less
     - 2^21 to 2^26 - 1 from 100 kchip/s to 2 Mchip/s
   * - alpha to 2^-12 clock
     - truncation
     - below 3.8 ps, mean 1.9 ps fixed
     - 0 to 4095
   * - table entry (2 S - 1) x 2047 x 8
     - half even, in the generator
     - 1/16 LSB
     - -16376 to 16376
   * - interpolation between 32 points a clock
     - linear
     - 0.07 LSB with the entries, 1.0 ps on an edge
     - slope 0 to 171
   * - rng = (value x 2^7 + slope x low) / 2^10
     - half even
     - 0.5 LSB, 11.8 ps on an edge
     - -2047 to 2047

The truncations shorten alpha by half an LSB on average, which is a fixed 1.9 ps shift of every
edge and cannot move with Doppler.

The gate (rng_enable) follows code lock and EN only at samples outside an edge window. Inside a
window it keeps its value, so an edge is either sent whole or muted whole, and a change of lock
that falls inside one takes effect at the first sample after it, at most 12 clocks late. The
regenerated signal therefore never stops or starts part way through a step. EN also stops edges
from entering the pipeline, so an edge whose chip end comes after EN was cleared is not shaped,
and the samples before it keep the old chip until the gate closes.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - t
     - DLL outputs (code phase, chip, chip end, code lock)
   * - t + 1
     - inputs registered, previous chip kept, phase and reciprocal in the multiplier's input
       registers
   * - t + 2 to t + 4
     - phase times reciprocal in rbx_mul (four stages in all, the first at t + 1), alpha
   * - t + 5 to t + 16
     - edge window, step k in clock t + 5 + k with the table index registered
   * - t + 6 + k
     - table point registered, slope and low bits of alpha in the slope multiplier's input
       registers
   * - t + 7 + k
     - slope product (rbx_mul, two stages)
   * - t + 8 + k
     - rng_data of sample t - 6 + k
   * - n + 14
     - for any sample n, rng_data, rng_enable and the chip count registered

The chip, the chip end and the gate of each sample are delayed alongside to meet the window at the
output. The chip count advances with each chip end that leaves the pipeline, so rgen_chip_count
minus the DLL's chip count from 14 clocks earlier stays constant in code lock. The bound checker
rbx_rgen_chk asserts that on every clock in lock.

The earlier design sent one interpolated sample per edge, the mean of the two chips over the clock
that ends at the sample, which put its output half a clock behind its 5 pipeline clocks. The
shaped step is centred on its sample, so the unit's share of the turnaround grows from 5.5 to
14 clocks.

Measured
--------

tb_rgen drives the unit from a model NCO at 1.9876, 1.2345, 0.1235, 2.0 and 7.99 Mchip/s, with
loop-like frequency steps at the first rate, and compares every output sample with the step above
evaluated in real arithmetic at the exact edge time of the model NCO, 14 clocks later. At 7.99
Mchip/s each window starts in the clock after the last one ends. The gate is modelled by the rule
above, with 300 changes of code lock at random clocks. Edges within 125 clocks of a large rate
change are left out, because the reciprocal needs up to 120 clocks to catch up (above).
In the simulator, over 94,100 checked samples, with 13,649 samples inside 1,082 whole edges that
cover all 32 ranges of alpha in steps of 1/32 clock, the largest error was 0.69 LSB against a bound
of 1 LSB (alpha 0.2, table and interpolation 0.07, rounding 0.5). The edges moved by -1.9 ps on
average, which is the alpha truncation, and by 12.0 ps at most, against a limit of 20 ps in the
test. On 360 samples inside an edge the lock differed from the gate, which held to the end of the
edge. Verilator draws other chips and gives 1,107 edges, 0.69 LSB and 14.4 ps. The delay was 14
clocks throughout and the chip-count checker never fired. The test takes about 95,000 clocks.

At the top level the turnaround delay read 158.523 clocks at zero Doppler and 158.495 clocks at
+200 kHz, both at 2 Mchip/s (``rng_delay_0_2m``, ``rng_delay_p200k_2m``), against the nominal of
158.5 clocks. Over the eight whole-clock arrival steps of ``rng_phase_sweep`` the delay now spans
0.788 ns (1.598 ns with the one-sample edge), which is the DLL's own part that the numerics section
on the turnaround delay explains.

In ``make synth-regen`` no path of rbx_rgen fails before repair by its logic depth. With the whole
subtraction in one clock, the reciprocal divider had the unit's 31 failing endpoints (-0.311 ns, 56
levels). With the cut its worst path has +5.19 ns over 39 levels. The unit's worst path is then a
quarter product of the edge fraction multiplier, which failed by 0.34 ns (53 levels) on its fan-out
in the last run and passed by 0.26 ns (51 levels) in an earlier one with the same multiplier.

Transparent build
-----------------

In the transparent build the phase of the wipe-off output is filtered and scaled instead. The
I/Q is first interpolated by 4 in two halfbands (31 taps at 16 Msps with a 2 MHz passband, then
15 taps at 32 Msps), a pipelined CORDIC takes the angle of every 32 Msps vector, and two
halfbands (15 taps at 32 Msps, then 31 taps at 16 Msps with a 3 MHz passband) decimate the phase
back to 8 Msps. Each halfband is rbx_rgen_hb on one multiplier, which takes the pre-added pairs of
the symmetric arm one slot a clock, so an arm of COUNT coefficients fits the COUNT clocks between
two of its results. The centre tap is a half and needs no multiply. The 39- to 43-bit sum is kept
in two halves, and the carry out of the low half enters the high half a clock later, the last one
as the sum is taken for rounding, so no carry runs the full width in one clock. The coefficients are 18-bit
words with 17 fraction bits, designed and quantized like the down-converter's halfbands with an
exact gain of one at zero frequency.
rbx_cordic takes the angle in 16 vectoring micro-rotations on 32-bit x and y (ten guard bits below
the 19-bit input LSB) and a 22-bit angle sum, so its result lies within 1 LSB of the rounded angle
for every vector of magnitude 256 or more. The CORDIC is unrolled, with a register after each
micro-rotation, so a stage holds one add with a fixed shift and a vector can enter in every clock.
The angle leaves 18 clocks after its vector, and ``rbx_cordic_chk`` asserts that every vector
leaves as exactly one angle at that time. Four time-shared CORDICs did this job before, each a ring
of two registers with a variable shift in front of its adders, and missed 64 MHz by up to 4.1 ns
once the samples had grown to 19 bits. The pipeline gives the same angles in the same clocks, in about
the same area. The FIR coefficients are 18-bit words with 17 fraction bits,
generated and checked by ``dv/model/gen_rgen_transp.py``, which also writes the expected tone
response of the unit test. Their absolute sum is 3.18, so the FIR output stays below 2^16.7
phase LSB and no FIR word can overflow. The CIC works modulo 2^31 throughout, which is exact
because its output is bounded by its input limit.

.. list-table::
   :header-rows: 1
   :widths: 26 22 26 26

   * - point
     - mode
     - added error
     - range
   * - interpolated I/Q to half an input LSB, then to the same LSB with one more integer bit
     - half even, twice
     - 0.25 and 0.5 half LSB
     - 18 and 19 bits, twice the input range
   * - angle to 2^-16 cycle
     - half even, from 2^-22 cycle
     - 1 LSB peak, including the CORDIC residue
     - full cycle, wraps at plus or minus pi
   * - first decimator to 2^-18 cycle
     - half even
     - 0.5 of 2^-18 cycle
     - 19 bits, twice the phase range
   * - second decimator to 2^-16 cycle
     - half even, kept modulo a cycle
     - 0.5 LSB
     - full cycle
   * - FIR sum to 2 fraction bits
     - half even
     - 0.125 phase LSB
     - below 2^18.7 in quarter LSB
   * - gain product to 1/16 rng_data LSB (drop 12)
     - half even, then saturation at plus or minus 2047 x 16
     - 1/32 rng_data LSB, or the clipping counted in STATE.SAT
     - 16 bits
   * - interpolator output to rng_data (drop 19)
     - half even
     - 0.5 rng_data LSB
     - plus or minus 2047

All these roundings are unbiased and none of them sits inside a loop, so they only add white
noise to the turnaround and cannot move its delay. The second decimator keeps its result modulo a
cycle, as the angle does, so a phase near plus or minus pi wraps there as it would at the CORDIC.

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - t
     - wo_valid, wo_i and wo_q
   * - t + 1 to t + 14
     - first interpolator: eight slots, products, sum and rounding of the arm
   * - t + 14 and t + 18
     - its two 16 Msps outputs, the arm and the centre sample
   * - t + 24, t + 26, t + 28, t + 30
     - second interpolator's 32 Msps outputs
   * - t + 42 to t + 48
     - angles, each 18 clocks after its vector
   * - t + 54 and t + 58
     - first decimator, 10 clocks after the second angle of each pair
   * - t + 72
     - second decimator, 14 clocks after its second input, the 8 Msps phase (RBX_RGEN_T_FRONT_LAT)
   * - t + 73 to t + 101
     - FIR, gain, combs, integrators and the gate, as before the halfbands were added, rng_data

The first output that a sample reaches is in clock t + 101 (RBX_RGEN_T_LAT). The response to the
sample in clock t is centred on clock t + 448 (RBX_RGEN_T_DELAY). The FIR centre is 23 samples
(184 clocks) back, the CIC centre 21 clocks on, and the halfbands add 142 clocks of group delay
counted from that sample.

tb_rgen_transp checks the angle of every vector that enters the CORDIC against atan2 within 1 LSB,
every rng_data value against an integer model of the FIR, gain, saturation and CIC driven by the
unit's 8 Msps phase, and the response to eight tones against the generator's model, which
includes the halfbands. In the passband (62.5 kHz to 2 MHz, at 0.1 rad) the gains agree with the
model within 0.11% and the measured delay is 447.996 to 448.008 clocks, and the tones at 3 and
3.5 MHz (0.25 rad) come out 72.7 and 107.8 dB down. ``tb_cordic_random`` checks 55000 random and corner
vectors, three quarters of them in the clock after the last and the rest after a gap of 1 to 9
clocks, and the worst angle error is 1 LSB.

Delay at the top level
----------------------

The unit's delay is fixed, but the delay of the code through the whole transparent path can
still move with the arrival phase of the chip edges. The wipe-off samples come from a signal that
the down-converter has band-limited to the 8 Msps Nyquist band, and the angle of a band-limited
phase-modulated signal is a nonlinear function of it. Near a chip edge the vector cuts across the
circle instead of following it, so an angle taken on the 8 Msps samples draws the edge toward the
nearest sample. When every edge keeps one phase against the samples, as at zero Doppler with a
chip rate that divides 8 MHz, the delay then depends on that phase. With Doppler the phase slides
and the effect averages out.

The first transparent design took the angle of each 8 Msps sample. Its delay swung by 0.278 clock
(4.3 ns) over one sample of arrival phase at 2 Mchip/s and 0.7 rad, both in the top-level sweep
and in a floating-point model of the down-converter, the angle and the turnaround filter. The
swing was already there at the wipe-off output, it did not change with any halfband HB2 from 31
to 95 taps, and it vanished without the band limit or with the linear Q turned around instead of
the angle. We keep the angle, which turns a ranging tone around without harmonics, and take it
where the edges are no longer tied to the 8 Msps grid. The first interpolator passes only the
2 MHz ranging band, so the aliased top of the 8 Msps band does not enter the angle, and the second
decimator stops from 5 MHz, so what the angle spreads above the band does not fold back below
2.75 MHz. The model (``make transp-arrival-model``) gives these swings over one sample of arrival
phase at zero Doppler.

.. list-table::
   :header-rows: 1

   * - angle taken at
     - 2 Mchip/s
     - 100 kchip/s
   * - 8 Msps, first design
     - 0.278 clock (4.34 ns)
     - not modelled
   * - 32 Msps, between the halfbands
     - 0.006 clock (0.09 ns)
     - 0.061 clock (0.95 ns)

The model's record at 100 kchip/s holds 218 chips only, against 4375 at 2 Mchip/s, so its figure
there is the rougher one. At the top level the sweep over one sample (``transp_arrival_sweep`` and
``transp_arrival_sweep_100k`` in ``make transp-delay-full``) gives -0.054 to +0.051 ns at
2 Mchip/s, with its mean on the nominal within 0.001 ns. At 100 kchip/s it reads -1.19 to
-0.11 ns, but with a standard error near 2 ns a step from the loop's wander, so it resolves no
swing there. The probes of the path (``transp_probe_*``) put the DAC at 592.499 to 592.503 clocks
at -200, 0 and +200 kHz.
