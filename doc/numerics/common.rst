Common module numerics
======================

The shared modules are the sin/cos unit, the pipelined multiplier, the sequential divider, the
RAM wrapper, the FIFO and the synchronizer. Only the sin/cos unit and the divider round or
truncate anything, so most of this section is about them.

Sin/cos unit
------------

``rbx_sincos`` takes a 20-bit phase (one cycle is 2^20) and returns sin and cos as signed 16-bit
words with an amplitude of 32767, one pair per clock, ``RBX_SINCOS_LAT`` = 4 clocks after the
phase.

The top two phase bits select the quadrant. The remaining 18 bits are folded into the first
quadrant by taking their bit complement in quadrants 1 and 3, and the sign is applied in
quadrants 2 and 3. The cosine uses the same path with a quarter cycle (2^18) added to the phase.

The table is sampled half a phase LSB late, at sin(2 pi (x + 1/2) / 2^20). This makes the bit
complement an exact mirror about a quarter cycle, so no 257th entry and no correction are
needed. The price is a fixed phase offset of half an LSB (3.0 urad), which callers treat as part
of the cut from a wider phase. A phase that is truncated from a wider word is floored, and the
half-LSB offset puts the table in the middle of the truncation interval, so the cut adds no bias.

Table and interpolation
~~~~~~~~~~~~~~~~~~~~~~~

The quarter wave is split into 256 segments of 1024 phase LSB. Each entry holds a 19-bit base in
units of 1/16 output LSB and a 12-bit slope (the base difference to the next segment), 31 bits in
all, for 7,936 bits of constant logic. The 10 low phase bits interpolate linearly:

.. code-block:: text

   acc = base x 1024 + slope x frac          (units of 2^-14 output LSB)
   out = round_half_even(acc / 2^14)

The base of each segment is the chord shifted by half of its largest deviation from the sine,
which halves the worst interpolation error against a plain chord. The table is written by
``dv/model/gen_sincos_table.py``, which also holds a bit-true model of the unit
(``--report`` prints the figures below).

The slope times fraction product is 13 x 11 bits and uses ``rbx_mul`` with two stages. The
final add, the rounding, the clamp at 32767 and the sign are one clock.

Error and spurs
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - source
   * - interpolation error after the minimax shift
     - 0.12 output LSB
     - generator
   * - base quantization
     - 1/32 output LSB
     - generator
   * - rounding to 16 bits
     - 0.5 output LSB
     - convergent
   * - largest error against A sin and A cos, A = 32767, over all 2^20 phases
     - 0.611 LSB (rms 0.292 LSB)
     - ``sincos_error``, bound 0.62 LSB
   * - SFDR of the 16-bit cosine, coherent tones, 65,536-point FFT
     - 120.1 dBc
     - ``sincos_sfdr``, bound 90 dBc
   * - SFDR after 14-bit full-scale DAC quantization
     - 105.1 dBc
     - ``sincos_sfdr``, bound 80 dBc

The spurs of the 16-bit output sit near -120 dBc, so the downlink SFDR is set by the 14-bit DAC
quantization and not by the table. The tones of the SFDR test use bins 5003 and 20001 of 65,536
with phase offsets of 0 and 7 LSB, so the records cover every 16th phase on two different grids.

Narrower outputs (OUT_W below 16) drop more bits at the same rounding and clamp at
2^(OUT_W-1) - 1. A phase wider than 20 bits is truncated to its top 20 bits.

Multiplier
----------

``rbx_mul`` is a signed A_W x B_W multiplier with registered inputs and a registered product. With
two stages the product is formed in one clock. With three stages the A operand is split into a
low half (taken as unsigned) and a signed high half, the two partial products are registered, and
the last stage adds them, so no clock holds a full-width multiply. With four stages B is split
the same way, the four quarter products are registered, the third stage sums them into the two
half products and the fourth adds those, so no clock holds more than a quarter multiply. Stages
beyond four are plain delay. The product is exact (A_W + B_W bits) and nothing is rounded.

Divider
-------

``rbx_divu`` is an unsigned restoring divider. A start pulse loads the operands. Each clock then
runs BITS_PER_CLK trial subtractions, MSB first, and ``done`` pulses ceil(NUM_W / BITS_PER_CLK) + 1
clocks after the start, with an exact quotient and remainder. A start while busy abandons the
running division. A zero divisor gives an all-ones quotient and the low DEN_W bits of the
numerator as remainder. As a reciprocal unit the caller passes num = 2^K, and the quotient is
floor(2^K / den).

A wide divisor at one bit a clock puts the whole trial subtraction and the restore select in one
clock. With SPLIT_W set (one bit a clock only, 2 to DEN_W - 1) the subtraction is cut after its low
SPLIT_W bits, and the low part of each step is done a clock ahead of the high part. In the same
clock as the high part of a step, the low part of the next step is formed twice, once on the
restored and once on the reduced remainder, and both results are registered with their borrows.
The next clock picks one of them with the registered quotient bit and runs the high part on its
borrow, which gives the new quotient bit. A clock then holds one pick, the longer part and the
remainder select instead of the whole carry chain. The pick must stay behind the registers,
because a pick in the same clock let synthesis share one subtractor behind it, which put the
whole chain back in series. The first clock after a start only forms the low part of the first
step, so ``done`` comes ceil(NUM_W / BITS_PER_CLK) + 2 clocks after the start. The quotient and
remainder are exactly those of the uncut divider.

.. list-table::
   :header-rows: 1

   * - user
     - NUM_W / DEN_W
     - BITS_PER_CLK
     - clocks to done
   * - rbx_xnco turnaround ratio
     - 51 / 12
     - 4
     - 14
   * - reciprocal, 32 / 16 example
     - 32 / 16
     - 1
     - 33
   * - rbx_rgen edge reciprocal, SPLIT_W 20
     - 57 / 40
     - 1
     - 59

RAM wrapper
-----------

``rbx_ram_sp`` has one clock of read latency, and a write returns the written word. Arrays of up
to 4,096 bits are flops. Larger arrays use IHP SG13G2 single-port macros: the smallest of the
256, 512, 1024, 2048 (64 bits wide) and 4096 (16 bits wide) word macros that holds DEPTH, tiled
side by side to cover WIDTH. A 384 x 24 array therefore takes one 512 x 32 macro. The macro runs
with REN tied high (write-through on a write), the bit mask all ones, DLY tied high as the macro
requires, and the BIST port off.

For simulation, ``rtl/common/sim/`` holds pin models of these macros. They are written for this
project, model the functional port, the bit mask, write-through and the BIST port switch, and
are never synthesized.

FIFO and synchronizer
---------------------

``rbx_fifo`` is a flop FIFO of any depth with valid/ready on both sides. It accepts a write when
full if a read happens on the same clock. ``rbx_sync`` is a two-flop synchronizer with a reset
value parameter.
