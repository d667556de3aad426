Turnaround NCO numerics
=======================

The downlink NCO has a 40-bit phase that advances every clock. In coherent mode it runs at exactly
M/N times the uplink NCO, with M and N from 1 to 4095, and in non-coherent mode at a register word.
The uplink and downlink words use the same units (2^40 per 64 MHz, 58.2 uHz per LSB).

Coherent mode
-------------

For every uplink word F (signed 40 bits) we split the product M x F into

.. code-block:: text

   M x F = N x q + r,    0 <= r < N            (floor division)

and every clock the downlink NCO does

.. code-block:: text

   s     = R + r
   carry = (s >= N)
   R     = s - N x carry
   phase = phase + q + carry

Over one clock N x dphase + dR = N q + r = M F, so the relation

.. code-block:: text

   N x (phase(t+1) - phase(t)) + (R(t+1) - R(t)) = M x (uplink(t+1) - uplink(t))   mod N x 2^40

holds exactly, with the uplink step taken as the signed word F. The unit keeps the threshold
T = N - r in a register next to r, so the carry is the compare R >= T and R moves to R - T or
R + r. It forms that compare a clock ahead, from the next R and the next T, so that the 40-bit
phase adder takes its carry from a register. Nothing is rounded: the
remainder carries the fraction that q cannot hold, and q is kept modulo 2^40, which changes only
whole cycles of N x phase.

The uplink NCO adds F from the clock after its apply edge. The downlink loads q and r on the same
edge and adds them from the same clock, so the relation also holds over the apply edge itself.

Computing q and r
~~~~~~~~~~~~~~~~~

``rbx_xnco_ratio`` starts on each ``cpll_freq_new``. The product P = M x F is 53 bits signed and
its magnitude fits 51 bits. For a negative P we divide the one's complement U = ~P = -P - 1,
because then

.. code-block:: text

   q = ~floor(U / N)
   r = N - 1 - (U mod N)

gives the floor quotient and a remainder in 0 .. N-1 with no correction step. The divider is
``rbx_divu`` with 52 / 12 bits (one spare bit) at 3 bits a clock, with its ``PARALLEL`` option.
It registers 2N to 7N at the start, and each clock compares the 15-bit partial remainder with N
to 7N side by side and takes the highest multiple that fits, so its deepest path is one compare
and a select instead of three chained restoring steps. From the start to a ready result takes 24 clocks (4 in the multiplier, which registers four
quarter products, 19 in the divider, which takes U on its start edge, and 1 for the result),
which leaves 24 clocks of the 48-clock apply latency unused.

For example, M/N = 240/221 and F = 2^30 give q = 1,166,054,469 and r = 111, and F = -2^30 gives
q = -1,166,054,470 and r = 110.

Commits and the exact flag
~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit of coherent mode or of a new M/N reruns the divider with the newest uplink word: the one
waiting for its apply if there is one, else the word in use. ``xnco_exact`` falls on the clock
after the commit and rises with the load of the new q and r. While it is high the relation above
holds on every clock.

With a word waiting, the load is on its apply. A commit that lands less than 25 clocks before that
apply would leave it without a result, so ``rbx_xnco`` raises ``apply_hold`` to the carrier loop
until the result is ready, and the carrier NCO applies its word (and we load q and r) up to 24
clocks late. A second commit during the hold reruns the divider again, which can stretch the hold
to the 32 clocks after which the carrier loop applies anyway. We count the clocks since the word
arrived, and a commit that would need the divider beyond that point (one into coherent mode or
to a new M/N that comes 56 clocks or more after the word) is not taken until the clock after the
apply. Other commits are taken at once. The apply then loads the result
of the earlier commit, and the late commit is taken as on a word that is not waiting. Its pending
bit in COMMIT stays set until then. A commit into non-coherent mode ends a hold at once, because
no q and r are loaded in that mode, so a due apply goes on the next clock. An apply that still
finds no result (the known issues give the one case left) clears ``xnco_exact``, and q and r are
loaded as soon as they are ready.

With no word waiting (the carrier loop holds its word, for example, or the word was applied
before the commit), q and r belong to the word in use, and we load them as soon as they are
ready, so the flag rises 25 clocks after the commit. A new word that arrives during that run waits
for it. Its own run starts when the first one is done, at most 23 clocks late, and is ready before
its apply. A commit is not taken on the apply clock itself, because q and r are loaded on that
edge, and waits one clock. For example, a new M/N committed 5 clocks before an apply delays that
apply by 15 clocks and is exact from it, and the same commit on a held word is exact 25 clocks
later.

Switching
---------

Commits change increments only, never the phase, so every switch is phase continuous.

.. list-table::
   :header-rows: 1

   * - commit
     - increment q
     - remainder step r
     - accumulator R
   * - into coherent mode, or a new M/N
     - kept until the next apply
     - 0
     - kept
   * - into non-coherent mode, or a new word while non-coherent
     - register word
     - 0
     - kept
   * - EN cleared
     - 0 (phase holds)
     - 0
     - kept

A new N can be below the current R. R is then cleared on the next clock without a carry, so
0 <= R < N holds again one clock after such a commit. This costs less than one phase LSB and
happens while ``xnco_exact`` is low.

Widths
------

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - range
   * - phase
     - 40 bits unsigned
     - wraps
   * - q
     - 40 bits, signed as a frequency word
     - modulo 2^40
   * - r, R
     - 12 bits
     - 0 .. N-1
   * - M x F
     - 53 bits signed
     - magnitude below 2^51

The phase and R wrap by design, so nothing in this unit saturates and it has no events.

Verification
------------

The ``xnco_exact`` test in ``dv/unit/xnco`` drives a stand-in of the carrier loop, with its apply
hold, with random words, including both extremes, zero and -1, at random spacing of 64 to 202
clocks. It checks the relation in 64-bit integers on every clock while the flag is high, with its
own check and with the turnaround checker, q and r against floor division after every apply, that
the phase only ever steps by the increment in force (plus the carry), and the non-coherent
increment. It commits into coherent mode and to a new ratio at every distance from 0 to 27 clocks
before an apply, first with moving and then with constant words, and requires the flag from the
first apply after each commit. On a held word it requires the flag within 26 clocks of each
commit. It also checks the flag after a core reset. The ratios are 240/221, 880/749, 3599/3344,
1/1, 4095/1 and 1/4095, and the test runs about 29,500 clocks. Like the carrier loop, the
stand-in issues a word only after the previous one is applied.

The ``xnco_commits`` test drives the unit from the real carrier NCO (``rbx_cpll_nco``). It makes
pairs of commits 1 to 30 clocks apart, of M/N and of the mode, with both commits on one waiting
word (the first 1, 9 or 17 clocks before its apply), with a new word between them, and on a held
word. After the second commit it requires the flag from the first apply if a word was waiting,
else from 26 clocks on, for 200 clocks, with the turnaround checker, q and r against floor division
after every apply, and no apply held past the carrier loop's 32 clocks.
