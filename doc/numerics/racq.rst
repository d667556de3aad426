Ranging code acquisition numerics
=================================

rbx_racq finds the phase of every component of the composite code while the DLL tracks the range
clock. For each chip the DLL hands over the sum of the Q samples of that chip, without the replica
sign, and the generator phase of every component for that chip. Folding the prompt instead would
not work, because during clock tracking it carries the range-clock sign, which cancels every
odd-length component. The unit adds each chip's integral into one fold bin per component, at the
generator's phase of that component. Since every component wraps at its own length, the
composite may wrap during the window and nothing changes.

The first L chips of a window write their bins instead of adding to them. Because the phases step
by one chip and a window holds at least 64 chips, every bin in use starts each window from its first
chip integral, whatever the fold RAM held at power-up or from the last window. A component of
length 0 or 1 is left out, so its bins are never written or read and cannot saturate. A change of
the DLL's component lengths ends the window without a result. Folding starts again with the first
chip that begins after the change, because the chip in progress and the integral on its way still
carry the old phases. A fold phase outside its component's length, which a load that raced a length
change can give, restarts the window in the same way.

The fold gives the same sums as a bank of correlators for every phase, because the correlation at
offset p is the sum over j of fold[j] c[(j + p) mod L]. After WINDOW chips the bins of one component
are read out one a clock, and 64 accumulators add or subtract each bin according to the component's
sequence register, which rotates by one chip per bin. The correlations then stream out of the first
accumulator while the best and runner-up values are kept. One component after another is handled
this way, so a window costs about 2 L + 17 clocks per component after its last chip.

For example, with the bins of a length-7 component holding fold[0..6], the seven accumulators end
with corr[p] = sum fold[j] c[(j + p) mod 7], and a best corr at p = 3 means the uplink chip with
generator phase j carries c[(j + 3) mod 7].

Tests and phases
----------------

A component other than the range clock is tested on its correlations less their mean over all L
phases. A DC offset in Q adds the same amount to every phase of a component whose sequence has
more ones than zeros, and so does the mean of the composite itself. A carrier phase error e puts
A cos(index) sin(e) into Q, so while the carrier loop settles this offset can pull the runner-up
to half of the best. With the sum S of the L correlations, the component passes when
L x best - S is positive and (L x best - S) x 256 > RATIO x (L x runner-up - S). Scaling by L
avoids a divide, and the test uses one multiplier three times. The range clock (length 2)
has two correlations that are exact negatives, so a ratio test would always fail. Its best phase
is taken from the sign and it passes when the best correlation reaches CLK_THR, which software
sets from the noise (about ten times the noise deviation of the clock correlation).

In code acquisition a window in which every component passes is followed by a load. After the next
chip end the unit computes, for each component, (generator phase + 1 + best offset) mod L, which is
the right phase for the chip after that, and pulses racq_load. The DLL takes the phases at the next
chip end, at least 30 clocks later, and switches to the composite. The first chip integral after
the load still belongs to the old phases and is dropped. Because the fold index is the generator's
own phase, the phases handed over already include every chip counted since the window ended.

In code tracking the unit keeps folding and checks every window. A window passes only when every
component passes with a best offset of zero. A failed window raises evt_fail, and when LOSS_WIN
windows in a row have failed (3 when the field is 0), racq_ok goes low with racq_done and the DLL
ends code lock and returns to clock tracking. A single window that fails on noise therefore keeps
lock, and a component whose phase really moved ends it after LOSS_WIN windows.

Widths and rounding
-------------------

.. list-table::
   :header-rows: 1
   :widths: 24 22 26 28

   * - quantity
     - format
     - rounding
     - range
   * - per-chip integral in
     - signed 24 bits
     - scaled by 2^-SHIFT, half even, 0.29 LSB rms
     - below 2^22 at 100 kchip/s before the shift
   * - fold bin
     - signed 24 bits
     - exact, saturating (evt_sat and a sticky status bit)
     - WINDOW / L chips per bin
   * - correlation accumulator
     - signed 30 bits
     - exact
     - 64 bins of 24 bits, cannot overflow
   * - sum of the correlations
     - signed 38 bits
     - exact
     - up to 64 correlations of 30 bits
   * - L x best, L x runner-up, ratio product
     - 38 x 17 bits in one four-stage rbx_mul, used three times
     - exact
     - L x best - sum compared after a shift by 2^8

SHIFT should bring one chip integral to about 2^11, for example SHIFT = 4 at 2 Mchip/s with a ranging
amplitude of 8000 on Q. A bin of the range clock holds WINDOW / 2 chips, so windows below 2^13 chips
then stay clear of the bin limit.

The fold RAM is 384 words of 24 bits (6 components x 64 bins) behind rbx_ram_sp. At 9216 bits it maps
to one IHP SG13G2 single-port macro RM_IHPSG13_1P_512x32, the smallest that holds it, with 128 words
and 8 bits a word unused. Each chip needs six read-modify-writes of two clocks, 12 clocks against at
least 24 clocks between chip integrals at 2 Mchip/s.

Measured
--------

The testbench tb_racq (``make test TESTS=racq``) runs rbx_racq with rbx_rdll at 2 Mchip/s on a noise-free uplink through the
same 2 MHz filter as the DLL bench, with RATIO = 2.0, SHIFT = 4 and CLK_THR = 400000 unless the table says otherwise. With a clock weight
of 4 the composite follows the range clock in 31 chips of 32, and every other component correlates
with it at 1/16 only, so the window is eight times longer.

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - six components, lengths 2, 7, 11, 15, 19, 23, weights 2, 1, 1, 1, 1, 1, WINDOW 2048
     - code lock after 84475 clocks, first window, every phase right, later windows confirm
   * - one uplink component moved by four chips for one window length (1536 chips) while tracking
     - one failed window, code lock kept
   * - one uplink component moved by four chips while tracking
     - code lock dropped after 149249 clocks (three windows at LOSS_WIN 0), reacquired with every phase right
   * - the same lengths with weights 4, 1, 1, 1, 1, 1, WINDOW 16384, SHIFT 6
     - code lock after 535935 clocks, first window, every phase right
   * - lengths 2, 3, 5, 7 (period 210 chips), WINDOW 1000
     - code lock on the first window, every phase right
   * - core reset during tracking, then the committed words reloaded
     - outputs quiet in the reset clock, code lock again after 48603 clocks, every phase right
   * - noise alone (sigma 8000 on Q), DLL held in acquisition
     - 7 failed windows in 500000 clocks, no load

The testbench tb_racq_bins runs the same pair from a fold RAM preloaded at the bin limits, alternating
in sign, with SHIFT 3 (about 4000 a chip) and WINDOW 2048, and checks every write and read of the RAM.
A chip added to a stale bin of the same sign saturates it.

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - lengths 2, 3, 5, weights 1, components 3 to 5 at length 0
     - code lock after 93946 clocks, every phase right, six confirmed windows, no bin written at
       length 0, no saturation
   * - component 3 (length 7) committed 300 chips into the first window, component 4 at length 1
     - no bin took a chip on a stale value, code lock after 65776 clocks, every phase right, no
       saturation
   * - a length change between a load request and the chip end that takes it, the loaded phase
       outside the new length
     - no bin read before it was written in its window, no saturation over four windows
