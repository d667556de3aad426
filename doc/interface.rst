Ratchaburi-XPDR interface specification
=======================================

Ratchaburi-XPDR is the digital baseband of a TT&C transponder. It takes real IF samples from a
14-bit ADC at a quarter of the sample rate, tracks the residual uplink carrier, demodulates
telecommand and ranging, and drives a phase-modulated downlink IF to a 14-bit DAC. Everything runs
on one 64 MHz clock, which is also the ADC and DAC sample clock and the APB clock. This document
specifies what is seen at the ports and registers of ``rbx_top``. Unit internals are described
elsewhere.

One source gives three builds, selected by the parameter ``BUILD`` of ``rbx_top``. The ports are
the same in every build.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - BUILD
     - name
     - units
   * - 0
     - regenerative transponder
     - every unit, with chip regeneration in rbx_rgen
   * - 1
     - transparent transponder
     - every unit except rbx_racq and rbx_rdll, with the turnaround filter in rbx_rgen
   * - 2
     - command receiver
     - rbx_ddc, rbx_agc, rbx_acq, rbx_cpll, rbx_tcd, rbx_meas and the register file

In the command receiver ``dac_data`` is held at zero and ``tm_clk`` low.

The parameter ``CHANNELS`` of ``rbx_top`` (1 or 2, default 1) adds a second uplink channel for
cross-strapped receivers to any build. Any other value stops elaboration. Channel 0 is the
receiver that this document describes, on the ports without a number. Channel 1 has its own ADC
input, gain word and telecommand outputs (the ports named ``adc1_data``, ``agc1_gain`` and
``tc1_*``), which exist in every build. With ``CHANNELS = 1`` its inputs are ignored and its
outputs are held at zero. With ``CHANNELS = 2`` the block contains a second receive chain
(rbx_ddc, rbx_agc, rbx_acq, rbx_cpll and rbx_tcd) on ``adc1_data``, sampled on the same clock,
with its own registers, and the downlink and ranging units follow the channel that is the active
reference. Section Second uplink channel gives the selection, the switch, the channel reset and
the registers.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - port
     - dir
     - width
     - use
   * - clk
     - in
     - 1
     - 64 MHz clock, also the ADC and DAC sample clock and the APB clock
   * - rst_n
     - in
     - 1
     - core reset, asynchronous, active low
   * - presetn
     - in
     - 1
     - APB and register-file reset, asynchronous, active low
   * - adc_data
     - in
     - 14
     - IF samples, two's complement, sampled on every rising edge
   * - dac_data
     - out
     - 14
     - downlink IF, two's complement, registered
   * - agc_gain
     - out
     - 8
     - gain word to the external VGA, registered
   * - paddr
     - in
     - 13
     - APB4 byte address (bit 12 selects channel 1's pages)
   * - psel, penable, pwrite
     - in
     - 1
     - APB4
   * - pwdata
     - in
     - 32
     - APB4 write data
   * - pstrb
     - in
     - 4
     - APB4 write strobes (a write with pstrb other than 0xF is refused)
   * - pprot
     - in
     - 3
     - ignored
   * - prdata
     - out
     - 32
     - APB4 read data
   * - pready
     - out
     - 1
     - high except while the register file is in reset
   * - pslverr
     - out
     - 1
     - APB4 error response
   * - irq
     - out
     - 1
     - level interrupt, registered
   * - tc_tdata
     - out
     - 8
     - AXI4-Stream soft bit in bits 5:0, bits 7:6 zero
   * - tc_tvalid
     - out
     - 1
     - AXI4-Stream valid
   * - tc_tready
     - in
     - 1
     - AXI4-Stream ready
   * - tc_bit, tc_clk, tc_lock
     - out
     - 1
     - serial telecommand bit, its clock and bit lock, to the command decoder
   * - tm_data
     - in
     - 1
     - NRZ telemetry from the external encoder, asynchronous
   * - tm_clk
     - out
     - 1
     - telemetry bit clock to the encoder
   * - pps
     - in
     - 1
     - pulse per second, asynchronous
   * - adc1_data
     - in
     - 14
     - channel 1 IF samples, as ``adc_data``, ignored with ``CHANNELS = 1``
   * - agc1_gain
     - out
     - 8
     - channel 1 gain word, as ``agc_gain``, zero with ``CHANNELS = 1``
   * - tc1_tdata, tc1_tvalid
     - out
     - 8, 1
     - channel 1 AXI4-Stream soft bits, as ``tc_tdata`` and ``tc_tvalid``, zero with ``CHANNELS = 1``
   * - tc1_tready
     - in
     - 1
     - channel 1 AXI4-Stream ready, ignored with ``CHANNELS = 1``
   * - tc1_bit, tc1_clk, tc1_lock
     - out
     - 1
     - channel 1 serial telecommand bit, clock and bit lock, zero with ``CHANNELS = 1``

``tm_data`` and ``pps`` pass a two-flop synchronizer before use. All other inputs are
synchronous to ``clk``.

Stream timing
-------------

The datapath is a fixed-rate stream with no backpressure. Inside the block every stream carries a
one-clock valid strobe, and every consumer takes a sample on every strobe. The 8 Msps strobe comes
from the DDC every eighth clock, at a fixed phase after the core reset ends, and it runs even when
the DDC is disabled. Its phase is counted once for the block from the core reset, and the DDC of
every uplink channel decimates on that count, so the 8 Msps samples of both channels fall on the
same clock. Slower strobes are derived from it. The ADC is sampled on every clock and the DAC word
changes on every clock.

The only port with flow control is the telecommand AXI4-Stream. ``tc_tvalid`` stays high until the
soft bit is taken with ``tc_tready``, and ``tc_tdata`` is stable meanwhile, as AXI4-Stream requires.

Turnaround
----------

In coherent mode the downlink carrier phase advances by exactly M/N times the uplink NCO phase
step in every clock, with the remainder carried in integers, so the two never drift apart. The
uplink step is the signed frequency word F, and the relation N x dP_dn + dR = M x F holds modulo
N x 2^40 in every clock from the first apply after a mode switch, an M/N commit or a reset,
whatever the distance of the commit to that apply. In non-coherent mode the increment is the
FREQ word.

The carrier loop makes a new frequency word at most every 64 clocks and applies it to its NCO 48
clocks later. In that time the turnaround NCO divides M x F = N x q + r, which takes 24 clocks,
and it loads q and r on the same apply edge. Below, k counts the clocks from the clock in which a
word is made, so its apply is due at k = 48.

A commit that enters coherent mode, or changes M or N in coherent mode, is a rerun commit. It
clears EXACT and reruns the divider, for the word waiting for its apply if there is one, and
otherwise for the word in use. On its take the fractional step r and the remainder threshold are
set for the new N with r = 0, so that the remainder stays below the new N. A commit that enters
coherent mode from non-coherent mode keeps FREQ as the increment until the load. After a change of
M or N in coherent mode q stays, so until the load the downlink advances by q alone (less than one
LSB of the 40-bit word a clock below its rate, with EXACT low). While the divider reruns, the
carrier loop holds a due apply for
at most 32 clocks, so a word is applied by k = 80. The turnaround NCO takes no commit on an
apply clock, and it takes no rerun commit from k = 56 until the apply, because that result could
no longer come by k = 80. It keeps both rules while it is disabled. Every other commit is taken
in the clock after the pending bit sets. The table gives every case of a commit against a word,
an apply and a held apply, and tests cite its rows by their ids.

.. list-table::
   :header-rows: 1
   :widths: 6 34 60

   * - id
     - case
     - outcome
   * - T1
     - No commit, a new word in coherent mode.
     - The divider runs on the word, and q and r load on its apply at k = 48. EXACT stays set.
   * - T2
     - Rerun commit with no word waiting.
     - Taken in the next clock. The divider runs on the word in use, and q and r load 24 clocks
       after the take. EXACT rises 25 clocks after the take, and the relation holds from 26.
   * - T3
     - Rerun commit with no word waiting, and a new word made before the result is ready.
     - The result for the word in use loads first, as in T2. The divider then runs on the new
       word, whose result is ready before its apply and loads on it as in T1.
   * - T4
     - Rerun commit taken at k = 0 to 23.
     - The divider reruns on the waiting word with the new M and N. The apply comes at k = 48,
       loads q and r, and EXACT is set from it.
   * - T5
     - Rerun commit taken at k = 24 to 55, also while the apply is already held by an earlier
       commit.
     - The apply is held until the result is ready and comes 25 clocks after the take, at most
       at k = 80. It loads q and r, and EXACT is set from it.
   * - T6
     - Rerun commit pending at k = 56 or later, before the apply.
     - Deferred. The held apply loads the result of the earlier commit and is exact if that
       commit left coherent mode on. The deferred commit is taken in the clock after the apply
       and then runs as T2.
   * - T7
     - Any commit pending on an apply clock.
     - Taken in the clock after the apply, and then as its own row.
   * - T8
     - Commit into non-coherent mode, or one that clears EN.
     - Taken in the next clock. The increment becomes FREQ, or zero with EN clear, on the edge of
       the take, and EXACT clears. A held apply is released and comes 2 clocks after the take.
   * - T9
     - Commit that stays in coherent mode with the same M and N.
     - Taken in the next clock. EXACT and the increments are unchanged.
   * - T10
     - Any commit while the turnaround NCO is disabled.
     - As for an enabled NCO, with T6 and T7 included. For example, a commit that clears EN
       late in a held apply releases it (T8). A rerun commit one clock later is deferred by T6
       until the clock after that apply, and then runs as T2.
   * - T11
     - Reload after a core reset.
     - No word waits after the reset, so a committed coherent configuration runs as T2. After a
       register-file reset alone the reloaded configuration has EN clear.

A commit is always taken whole, and the switch between modes is phase continuous, because a
commit only ever changes the increments and never the phase.

In the regenerative build the downlink carries the regenerated ranging code. The nominal
turnaround delay, from a code edge of the uplink at ``adc_data`` to the same edge in the downlink
phase at ``dac_data``, is 158.5 clocks (2476.5625 ns). It is the sum of fixed pipeline latencies
(down-converter, AGC, wipe-off, code DLL alignment, regeneration and modulator), none of which
depends on Doppler or chip rate, and it holds within 2 ns at every Doppler and chip rate.
Regeneration takes 14 clocks of it (RBX_RGEN_LAT), to the centre of the band-limited step that
replaces each chip edge.

In the transparent build the downlink carries the uplink's ranging baseband itself. rbx_rgen
interpolates the wipe-off output by 4, takes its phase at 32 Msps, brings the phase back to
8 Msps, passes it through a fixed linear-phase filter and a gain, and interpolates it to 64 Msps,
as its register section describes. The nominal turnaround delay, measured the same way, is the
sum of the group delays and pipelines of the path. Like the regenerative figure it counts from
the clock edge that takes the ADC sample into the block, so the down-converter contributes
113.5 clocks (its own section counts 114.5 from the clock in which the sample is present on
``adc_data``).

.. list-table::
   :header-rows: 1

   * - part of the path
     - clocks
   * - down-converter (CIC, HB1 and HB2 group delay 76.5, pipeline 37)
     - 113.5
   * - AGC
     - 5
   * - carrier wipe-off
     - 13
   * - interpolation, phase, decimation, turnaround filter and interpolator (RBX_RGEN_T_DELAY)
     - 448
   * - modulator
     - 13
   * - nominal turnaround delay
     - 592.5 (9257.8 ns)

Every part is fixed, so the mean delay does not move with Doppler or chip rate. Ranging reaches
the downlink only while the carrier loop is locked and rbx_rgen is enabled, from 48 wipe-off
samples after lock.

Two effects can still move a measurement off the nominal. The first is the arrival phase. The
angle is a nonlinear function of the I/Q, and the down-converter has band-limited the I/Q to the
8 Msps band, so the angle of the 8 Msps samples would draw each chip edge toward the nearest
sample. At zero Doppler with a chip rate that divides 8 MHz every edge keeps one phase against
the samples, and the delay would then swing by plus or minus 2 ns with that phase at 2 Mchip/s
and 0.7 rad. Because the angle is taken at 32 Msps, the delay moves by 0.11 ns over one sample of
arrival phase at 2 Mchip/s, and its mean over the sample is the nominal (``transp_arrival_sweep``
in ``make transp-delay-full``). With Doppler the edges slide across the samples and what remains
averages out.

The second is the carrier loop, which follows the low-frequency part of the ranging modulation.
That part reaches the downlink with the code and advances the delay (makes it shorter) roughly in
proportion to the loop bandwidth and to the inverse square of the chip rate. The tracking set
must therefore be chosen by chip rate as follows. At 100 kchip/s, where Doppler averages out the
arrival phase, the advance measured 1.18 ns with a 100 Hz tracking set at -100 and -200 kHz, and
0.58 to 0.65 ns with 50 Hz at plus or minus 100 and 200 kHz (``transp_long_*_100k`` in
``make transp-delay-full``). The figures at higher chip rates are scaled from these.

.. list-table::
   :header-rows: 1

   * - chip rate
     - tracking set
     - advance of the delay
   * - below 300 kchip/s (down to 100 kchip/s)
     - 50 Hz or narrower
     - 0.58 to 0.65 ns at 100 kchip/s
   * - 300 kchip/s and above
     - 300 Hz or narrower
     - 0.39 ns at 300 kchip/s, 0.14 ns at 500 kchip/s, below 0.04 ns from 1 Mchip/s

Second uplink channel
---------------------

With ``CHANNELS = 2`` the block has two receive chains, each fed from its own ADC port, with its
own registers and telecommand outputs. Nothing in one channel is shared with the other. Both
channels' down-converters decimate on the block's one 8 Msps strobe count, so their 8 Msps
samples and their wipe-off streams fall on the same clocks. Each channel's carrier words follow
its own dumps, which start when that carrier loop is enabled, so the two channels' words lie on
the same 8-clock sample grid but can fall on different clocks. The downlink
and ranging units (rbx_xnco, rbx_rdll, rbx_racq, rbx_rgen, rbx_dlmod) exist once and take the
wipe-off stream, the carrier frequency words, the applies and the carrier lock of the channel
that is the active reference. rbx_meas takes the carrier fields of both channels and the active
reference on one clock. With ``CHANNELS = 1`` channel 0 is always the reference and none of what
follows applies.

Reference selection
~~~~~~~~~~~~~~~~~~~

The reference policy is the POLICY word of block 0xC, a commit group of its own (COMMIT bit 11),
so commits of other groups never move the reference. MODE (bits 1:0) is 0 for channel 0, 1 for
channel 1 and 2 for automatic, and PREF (bit 4) names the preferred channel of the automatic
policy. The reset value 0 is the fixed policy of channel 0. The group has no EN bit and takes a
commit in the clock after its pending bit sets.

The active reference is a register, read in the reference STATE word. The lock of a channel is
its carrier PLL's lock (STATE.LOCK of its carrier PLL), which is low while the channel is held in
reset. In every clock one rule decides the reference for the next clock:

- in the clock that takes a policy commit, and in the first clock after the core reset (which
  takes the committed policy): a fixed policy names its channel; the automatic policy names the
  channel in lock if exactly one is, and the preferred channel if both or neither are;
- in every other clock, under the automatic policy: if the active reference is not in lock and
  the other channel is, the other channel; otherwise the active reference stays;
- under a fixed policy the reference stays.

The clock in which the rule names a new channel is the decision clock. The reference changes on
the edge that ends it, so the following clock, the switch clock, is the first in which every
consumer sees the new reference. The reference therefore moves to a channel that locks first while
the other has not, and it does not return to the preferred channel when that channel relocks
(non-revertive). When the reference is not in lock the downlink behaves as on loss of lock with
one channel. Every change sets FLAGS.REF_CHANGE (bit 22) and adds one to the reference CHANGES
word, which the core reset clears.

Switch
~~~~~~

From the switch clock the turnaround NCO, the ranging DLL (its wipe-off samples and its carrier
aid), the ranging generator and, in the transparent build, the turnaround path take the new
reference's signals. The streams of both channels carry their samples on the same clocks, so
every consumer takes its next sample from the new reference and sees no short or long sample
interval. The DLL keeps its state. The path difference between the antennas moves the code
phase by a few ns, which the DLL tracks.

The turnaround NCO treats a switch as one more cause of a divider run, in the rows of the
turnaround table below. On the edge that ends the decision clock it abandons any division in
flight, forgets the old reference's waiting word and clears EXACT. It keeps its present q, r,
remainder and phase, so the downlink phase and frequency are continuous (a rerun commit taken
while it waits sets r to zero at its take, as every rerun commit does). It then divides the new
reference's first word made in the switch clock or later and loads q and r on that word's apply,
so the division has its full apply latency. A commit of the turnaround group that is pending in
the decision clock or arrives before that word is taken in the clock of that word, and the
division uses its M and N. Only when the new reference's carrier loop makes no words (its
carrier PLL is disabled or its channel is held in reset) is its word in use divided, and the
result is loaded as soon as it is ready. From that load on, the downlink follows only the new
reference's words and applies, and N x dP_dn + dR = M x dP_up holds against the new reference's
NCO phase in every clock.

.. list-table::
   :header-rows: 1
   :widths: 6 34 60

   * - id
     - case
     - outcome
   * - T12
     - Switch with the new reference's loop making words, no commit pending.
     - EXACT clears in the switch clock, and in the decision clock no commit is taken and no
       division starts. q and r stay until the new reference's first word made in the switch clock
       or later is divided and loaded on its apply, 48 clocks after that word (as T1). EXACT is set
       from that apply. Applies of the new reference's words made before the switch load nothing.
       Counted from the decision clock, a word made j clocks after it (1 to 64 with words every
       64 clocks) loads q and r in clock j + 48 and EXACT is set from clock j + 49, so at the latest
       from clock 113.
   * - T13
     - Switch with a turnaround commit pending in the decision clock, or a commit made before the
       new reference's first word.
     - The commit waits and is taken in the clock of that word, so a rerun commit's M and N are
       those of the division. Its apply loads q and r as in T12. A commit that leaves coherent
       mode takes effect on the same clock, as T8.
   * - T14
     - Switch to a channel whose carrier PLL is disabled or held in reset.
     - The new reference's word in use is divided from the switch clock, or from the clock after
       it if the switch clock is an apply, and q and r load as soon as the result is ready, as in
       T2. Counted from the decision clock, they load in clock 25 and EXACT is set from clock 26. A
       pending commit is taken in the clock in which the division starts. The same holds from the
       clock in which the new reference stops making words, if that comes before its first word.
       If the new reference applies a word made before the switch after the division has started,
       that apply clears EXACT and the switch starts again in the next clock, as T12 or T14.
   * - T15
     - A second switch before the load of T12, T13 or T14.
     - The run for the first switch is abandoned and the second switch starts again as its own row,
       counted from its own decision clock.
   * - T16
     - The active reference's channel reset bit is set (also with ``CHANNELS = 1``).
     - The first held clock counts as a decision clock. EXACT reads 0 from that clock on, because
       the reference's NCO phase drops to zero in it. The unit then runs as T14, since a held
       channel makes no words: its word in use is zero, so q and r load as zero, the downlink
       runs at the centre frequency, and EXACT is set from clock 26. After the release the
       reference's loop starts from its reset state, and its first word runs as T1.

Channel reset
~~~~~~~~~~~~~

CHAN_RESET (0x01C, register-file domain) has one bit per channel. Each channel's units are reset
by a flop of their own, which the core reset clears at once and which otherwise takes the bit on
every clock. We never gate the core reset with the bit, because such a gate can glitch when both
change on one edge. A bit written 1 is set at the end of the write, and the flop holds that
channel's receiver units in reset from the second clock after the write. A bit written 0 in access
clock w releases them from clock w + 2, the channel's reload clock. The first clock after the
channel's reset ends is the channel's reload clock, and on the edge that ends it the units load
their committed copies together, as after ``rst_n``. The register file, the other channel and the
downlink keep running. ``presetn`` clears both bits, and ``rst_n`` resets both channels whatever the
bits. With ``CHANNELS = 1`` bit 1 reads 0 and ignores writes.

The flop also releases one clock after the core domain does (section Reset). A channel's units
therefore take their load in their own reload clock, whether the core reset or the bit released
them, and never in the core domain's reload clock, when their reset is still on. Both channels
so restart from their committed configurations after ``rst_n`` alone, with no new commit.

While a channel is held its gain word takes its reset value, its status words read their reset
values, it raises no flags and it is not in lock, so the automatic policy moves the reference
away from it, and a fixed policy that names it leaves the downlink as on loss of lock. A commit
to one of its groups is taken in the clock after the pending bit sets, so the channel starts from
it on release.

The telecommand stream's output register and the serial output stage are outside the channel
reset, because the command decoder cannot see it. A beat offered with ``tc_tvalid`` high stays
offered, with ``tc_tdata`` stable, until it is taken with ``tc_tready``; then ``tc_tvalid`` is low
until the channel is released. The bits queued behind it are dropped. ``tc_lock`` is low from the
first held clock.

``tc_bit`` and ``tc_clk`` are flops, so in the first held clock they still show the last running
clock's decision, and the serial stage acts on the hold from the next clock. The stage keeps the
phase lengths of the last bit: the low phase from the symbol boundary before the bit to its rise,
and the high phase. A bit whose ``tc_clk`` has risen always finishes. It stays high for the last
bit's high phase and falls, and ``tc_bit`` goes low in the clock after that fall, as it never
changes on a fall in normal running. A bit that has not risen finishes only if a bit was clocked
since the core reset or the last release. Its clock then rises when the last bit's low phase has
passed since the symbol boundary before it, and it goes on as above. Any other bit is dropped, with
``tc_bit`` low from the second held clock and no rise. After the finish or the drop both outputs
stay low until the channel is released. Each repeated phase also waits for its floor (section
Serial output), measured with the SYM_FREQ word in force before the hold.

The first bit after the core reset or a release has no high phase of its own yet. If it has risen
when the hold comes, it stays high for as long as its low phase lasted, which is the demodulator's
half symbol within a clock.

A release does not cut a bit that is still finishing. A bit whose ``tc_clk`` is high goes on to its
fall on the same timing, and a bit that has not risen is dropped, with ``tc_bit`` low from the
second clock after the channel's reset ends, so no bit from before the hold rises after it. Neither counts as clocked. For example, a
channel held in a bit's low phase and released during its high phase clocks that bit once, and if
it is held again before the first bit after the release has been clocked, that new bit is dropped.

After any hold, release or drop, a new bit enters the outputs only once a symbol boundary has passed
with ``tc_clk`` low. The demodulator needs several symbols for bit lock after a release, so this
never delays a bit in practice, but it gives the stage a symbol boundary to count the low phase
from.

Channel 1's registers
~~~~~~~~~~~~~~~~~~~~~

Channel 1's receiver registers are a copy of channel 0's pages at an offset of 0x1000, so one
driver serves either channel through a base address: its DDC, AGC, acquisition, carrier PLL and
telecommand blocks at 0x1100, 0x1200, 0x1300, 0x1400 and 0x1600, with the words, fields, reset
values and refusals of channel 0's, and in block 0 its COMMIT (0x1004), FLAGS (0x1008), IRQ_EN
(0x100C) and IRQ_STATUS (0x1010), with channel 0's bit positions for its groups (0, 1, 2, 3
and 5) and flags (0 to 13). Other bits of these four words read 0 and ignore writes. ``irq`` is
high while either channel's IRQ_STATUS, or channel 0's REF_CHANGE, is not zero. Every other word
with ``paddr[12]`` set is reserved. With ``CHANNELS = 1`` every word with ``paddr[12]`` set is
refused, and so is block 0xC.

ID.CHANNELS (bits 5:4) reads the channel count, 1 or 2.

Reference registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 14 10 64

   * - address
     - name
     - access
     - fields
   * - 0xC00
     - POLICY
     - RW, group 11
     - MODE (1:0): 0 channel 0, 1 channel 1, 2 automatic, 3 refused. PREF (4): preferred channel.
   * - 0xC80
     - STATE
     - RO
     - ACTIVE (0): the active reference. LOCK0 (1), LOCK1 (2): each channel's carrier lock.
       MODE (5:4) and PREF (6) of the policy in use.
   * - 0xC84
     - CHANGES
     - RO
     - Changes of the active reference since the core reset, 32 bits, wrapping.

Measurement latch
-----------------

rbx_meas, present in every build, takes a snapshot of the uplink carrier phase extended to 72
bits, the code phase and chip count, Doppler, Doppler rate and a 48-bit time tag on one clock. A
snapshot is taken on a PPS rising edge, 2 clocks after the edge that samples ``pps`` high, or by a
commit of its group with SW_LATCH set. The register section of rbx_meas gives the fields, the
timing, what counts as reading a snapshot and the outcome of a PPS edge and a software latch in
the same clock.

Telecommand
-----------

The telecommand demodulator (rbx_tcd) recovers BPSK data on a sine subcarrier from Q of the
carrier wipe-off. Bit rates run from 4 bit/s to 32 kbit/s and the subcarrier from 2 kHz to
64 kHz, at least twice the bit rate. A Costas loop locks the subcarrier NCO, a DTTL locks the
symbol NCO, and an integrate-and-dump detector gives one soft bit per symbol. While bit lock is
high every soft bit goes both to the AXI4-Stream and to the serial output. The registers,
status words and the lock and Eb/N0 rules are given in the register section of the telecommand
demodulator below.

Soft bits
~~~~~~~~~

A soft bit is a 6-bit two's complement value in ``tc_tdata[5:0]`` with ``tc_tdata[7:6]`` zero.
It is the symbol dump over the symbol amplitude estimate, times 8, rounded half to even and
limited to -31 to +31, so a noise-free symbol reads about plus or minus 8. A value that rounds to
0 reads +1 or -1 by the sign of the dump, so 0 and -32 never occur and the sign of a soft bit is
always the hard decision. A positive soft bit means a positive I-arm dump, and ``tc_bit`` is 1 for
a positive soft bit and 0 for a negative one.

The subcarrier Costas loop locks equally well at either of two phases half a cycle apart, so the
demodulator cannot tell the data from its inverse. The polarity stays fixed while bit lock holds
and may change at each new lock. A testbench or the command decoder compares the bits either as
sent or all inverted, decided once per lock (for example by the command start sequence).

AXI4-Stream and FIFO
~~~~~~~~~~~~~~~~~~~~

Soft bits pass a 16-entry FIFO. ``tc_tvalid`` is high exactly while the FIFO holds a bit, and
``tc_tdata`` shows the oldest bit. A bit is taken on a rising edge with ``tc_tvalid`` and
``tc_tready`` both high, and only then do ``tc_tvalid`` or ``tc_tdata`` change. ``tc_tready`` may
be held low for any time. A new bit is written in the clock of its decision, a few clocks after
the first 1 Msps sample of the next symbol, and can be taken from the next clock on. A bit that the
serial stage turns away is not written (section Serial output). In the clock of a transfer a new
bit can enter a full FIFO.

A bit that finds the FIFO holding 16 bits, with no transfer in the same clock, is dropped. It
raises evt_fifo_ovf (FLAGS.TCD_FIFO_OVF) and adds one to DROPS, which saturates at 0xFFFF. A
dropped bit is still sent on the serial output and counted in BITS, so the stream then lacks
exactly the dropped bits and keeps its order.

While bit lock is low no bit enters the FIFO or the serial output. Bits already queued drain
normally, with ``tc_tvalid`` held until each is taken, also after EN is cleared or the settings go
out of range. Only the core reset empties the FIFO.

Serial output
~~~~~~~~~~~~~

``tc_bit`` takes each new bit in its decision clock, while ``tc_clk`` is low. ``tc_clk`` rises at
the next mid-symbol of the symbol NCO and falls at the next symbol boundary, before the following
bit is loaded. The command decoder samples ``tc_bit`` on the rising edge of ``tc_clk``: it is
stable from at least 14 us before to at least 15 us after that edge at 32 kbit/s, and for about
half a symbol on either side at lower rates. There is exactly one rising edge of ``tc_clk`` for
each bit that entered the outputs, except when EN is cleared or the settings go out of range,
which pulls ``tc_bit`` and ``tc_clk`` low at once and drops the rising edge of a bit not yet
clocked, and when a channel reset drops a bit (section Channel reset).

The symbol clock alone cannot keep these times, because the DTTL steers it. On a bit lock on
noise a single DTTL update can move the next symbol by about 10 percent. The serial stage
therefore keeps a floor on each phase of its own, measured with the committed SYM_FREQ word F0
and not with the word in use. With H = 2^39 / F0 clocks, half a nominal symbol (1000 clocks at
32 kbit/s), the floors are:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - edge
     - comes no earlier than
     - at 32 kbit/s
   * - rise of ``tc_clk``
     - ceil(115 H / 128) clocks after the clock in which ``tc_bit`` took the bit
     - 899 clocks (14.05 us)
   * - fall of ``tc_clk``
     - ceil(123 H / 128) clocks after the rise
     - 961 clocks (15.02 us)

A rise still needs the first mid-symbol after the bit was taken, and a fall still needs the
boundary that closes that symbol, which may have passed before the rise, so each edge comes at
the later of the two. ``tc_bit`` is then stable at least
115/128 of H before and 123/128 of H after every rise of ``tc_clk`` at any rate, whatever the DTTL
does. A phase across the take of a new SYM_FREQ counts each clock with the word in force in that
clock. In normal running the steering stays inside these margins and the phases are exactly the
halves of the symbol clock. A floor delays an edge when the DTTL moves the clock further, as on a
bit lock on noise.

A bit decided while ``tc_clk`` is still high, or before the previous bit has risen, does not enter
the outputs. It is not written to the FIFO, not counted in BITS and not put on ``tc_bit``. This
happens only when a floor has held an edge, which steering of less than about 4 percent of a half
symbol never causes.

Every low phase of ``tc_clk`` lasts at least the rise floor, because ``tc_bit`` takes its bit while
``tc_clk`` is low, and every high phase lasts at least the fall floor. This holds in every hold
and release case (section Channel reset). The one shorter pulse is a high phase cut by EN or by
the settings going out of range.

``tc_lock`` is bit lock. It is high from the
clock after the lock window that declares it, and low from the clock after the window or the
``cpll_lock`` fall that ends it.

Bit lock and Eb/N0
~~~~~~~~~~~~~~~~~~

The lock detector works on windows of 2^LOCK_WIN symbol dumps of the I and Q arms. A window
passes when the subcarrier test and the symbol-timing test both pass. The subcarrier test passes
when the sum of abs(I) minus abs(Q) is at least THR times the sum of abs(I) plus abs(Q). The
table gives the probability that one window of 16 symbols passes it, from 200,000 simulated
windows with exact subcarrier phase and timing. With THR = 0.25, LOCK_CNT = 4 and LOSS_CNT = 4
(the settings we recommend) noise alone declares lock with a probability below 10^-6 per
window, and at 6 dB a locked demodulator loses lock far less than once in 10^9 windows.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - THR
     - noise alone
     - Eb/N0 0 dB
     - Eb/N0 2 dB
     - Eb/N0 4 dB
   * - 0.125
     - 0.178
     - 0.940
     - 0.994
     - 0.9999
   * - 0.1875
     - 0.081
     - 0.846
     - 0.975
     - 0.9993
   * - 0.25
     - 0.030
     - 0.682
     - 0.916
     - 0.995

The symbol-timing test uses the DTTL's normalized error on each symbol that follows a sign
change of the dump, e = M / A with M the mid-symbol dump and A the symbol amplitude estimate, so
that e is twice the timing error in symbols plus noise. Each abs(e) is limited to 1. The test
passes when the mean of abs(e) over the transitions of the window is at most 5/16 while bit lock
is low, and at most 5/8 while it is high, so that a locked demodulator does not drop lock on the
noise of a few windows. A window without a transition leaves the result of the last one that had
one. The result is cleared while ``cpll_lock`` is low and until the DTTL has its first error
after an enable or after the carrier returned, and it reads in STATE.SYM_LOCK.

The table gives the probabilities per window from ``dv/unit/tcd/tcd_sym_lock_model.py``, a Monte
Carlo of the test with ideal dumps (200,000 windows a point): the miss (a window fails the gain
limit at exact timing), the keep failure (it fails the keep limit at exact timing), and the false
lock (it passes the gain limit a quarter symbol off, or at a timing error drawn uniformly for
each window). On noise alone a window passes with 0.0028. Bit lock needs LOCK_CNT windows in a
row that pass both tests, and is lost after LOSS_CNT in a row that fail either. The unit test
``tcd_sym_lock`` runs the RTL at 32 kbit/s with 16-symbol windows and finds 0 of 100 windows
passing a quarter symbol off at 12 dB, 100 of 100 at exact timing at 12 dB, and 76 of 100 at
exact timing at 6.8 dB (the model gives 78 with a standard deviation of 4, and the test accepts
61 to 95).

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Eb/N0, window of 16 symbols
     - 4 dB
     - 6.8 dB
     - 9 dB
     - 12 dB
   * - miss, gain limit 5/16
     - 0.68
     - 0.22
     - 0.030
     - 3.9e-4
   * - keep failure, limit 5/8
     - 0.0088
     - 1.2e-4
     - 1e-5
     - below 5e-6
   * - false lock, a quarter symbol off
     - 0.0075
     - 0.0045
     - 0.0017
     - 1.7e-4
   * - false lock, timing uniform
     - 0.013
     - 0.030
     - 0.050
     - 0.076

With one-symbol windows (LOCK_WIN = 0, for the lowest rates) the figures at 12 dB are a miss of
0.079, a keep failure of 4.7e-4 and a false lock of 0.069 a quarter symbol off, so there
LOCK_CNT should be 4 or more. With LOCK_CNT = 4 and 16-symbol windows at 12 dB, lock a quarter
symbol off needs four passes in a row at 1.7e-4 each, and a locked demodulator keeps lock
against a keep failure of four windows in a row far below once in 10^9 windows at 6.8 dB and
above.

The Eb/N0 estimate is taken over 2^EBN0_WIN symbol dumps D (one symbol is one bit). With
S1 the sum of abs(D) and S2 the sum of D squared over the window, the EBN0 status word holds
10 log10(S1^2) - 10 log10(2 (2^EBN0_WIN S2 - S1^2)) in dB, computed as a difference of base-2
logarithms and scaled by 10 log10(2). It is the signal-to-noise ratio at the dump, so it includes
the demodulation losses. The table gives the mean and the standard deviation of the estimator for
exact phase and timing. The log and scaling add at most 0.05 dB. Below 6 dB the folded mean of
abs(D) biases the estimate upward.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - true Eb/N0 (dB)
     - 0
     - 3
     - 6
     - 9
     - 12
     - 15
   * - mean, 1024 symbols
     - 1.43
     - 3.39
     - 6.04
     - 9.02
     - 12.02
     - 15.01
   * - standard deviation, 1024 symbols
     - 0.20
     - 0.21
     - 0.21
     - 0.21
     - 0.19
     - 0.19
   * - standard deviation, 256 symbols
     - 0.40
     - 0.40
     - 0.43
     - 0.41
     - 0.40
     - 0.39

Range and commit
~~~~~~~~~~~~~~~~

The settings are in range when the symbol-rate word lies from 68719 to 549755814 (4 bit/s to
32 kbit/s), the subcarrier word from 34359738 to 1099511628 (2 kHz to 64 kHz), and the subcarrier
word is at least twice the symbol-rate word. Otherwise STATE.RANGE reads 1 and the demodulator
is held as if it were disabled: the NCOs stop at phase zero, bit lock is low, no bit enters the
outputs (queued bits drain) and commits are taken on the next clock. A zero symbol-rate word is
the common case of this rule. Software must not rely on out-of-range settings for anything else.

New settings are taken at a symbol boundary, the first 1 Msps sample of a new symbol, so the
symbol that follows runs wholly on the new settings. The loops keep their integrators, so a
commit of new gains while locked keeps bit lock and the bit stream.

Start-up and carrier drop
~~~~~~~~~~~~~~~~~~~~~~~~~

The Costas loop and the DTTL normalize their errors by amplitude estimates. After EN is set, and
again after ``cpll_lock`` returns, each loop passes over its first dump (which began before), loads
its amplitude estimate from the next full dump and keeps its error at zero until the reciprocal
of that amplitude is ready, so that its first updates run at the designed loop gain. At high
SNR the Costas loop uses its first errors to step the subcarrier phase directly, so that it
starts close to zero phase error.

When the command modulation starts some time after EN, both estimates have been loaded and
filtered on noise alone and are far below the signal. Each loop therefore compares the load value
of every full dump with four times its estimate, and a larger value restarts the loop as above
from that dump on. Its update is dropped, the next full dump loads the estimate, the error stays
zero until the new reciprocal is ready, and the Costas loop runs its phase presets again. The
first updates on the signal then run at the designed gain, whether bit lock is high or not. A
signal too weak to pass the comparison starts at up to four times the designed gain, until the
filter has followed it.

The proportional term and the integrator of each loop are limited (telecommand numerics, Units),
so that no single update can take an NCO where the loop cannot bring it back. Each NCO word stays
within floor(F0 / 4) + floor(F0 / 128) + 2 LSB of F0 plus the carrier aid, with F0 the nominal
word. The symbol word is thus at least about 0.74 F0, and symbols start at most about 1.35
nominal symbols apart.

While ``cpll_lock`` is low both loops hold: their integrators keep their values, the proportional
terms are zero, so the NCOs run at the nominal word plus the aid plus the integrator, the
amplitude estimates are not updated, and bit lock and the timing test are off. No bit enters the
outputs then. When the carrier returns the loops start again as after EN, from the held
integrators.

Suppressed-carrier telecommand
------------------------------

This mode is specified ahead of its RTL and is not built yet, and the known issues list it. The
rest of this specification describes the block as built, without the mode, and subsection
Changes to the rest of the block when built lists what the mode will change there.

High-rate command links drop the residual carrier and put SRRC-filtered BPSK or QPSK symbols
directly on the carrier. Each uplink channel has a second telecommand demodulator for them,
rbx_sctc, beside rbx_tcd, in every build and with either channel count. A channel runs one uplink
mode at a time. While EN of its SCTC group is clear it runs the residual-carrier mode of the
sections above: carrier PLL, subcarrier telecommand and, when it is the reference, ranging and
turnaround. While EN is set it runs the suppressed-carrier mode. rbx_sctc then recovers the
carrier, the symbol timing and the soft bits, the acquisition unit searches for rbx_sctc alone,
and the carrier PLL is held. The registers are block 0xD of each channel and are given in the
register section of the suppressed-carrier demodulator. The figures below that come from the
NumPy model are those of the numerics section, Suppressed-carrier telecommand numerics, and none
of them has been measured on RTL.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 24 24 36

   * - modulation
     - symbol rate
     - bit rate
     - SYM_FREQ
   * - BPSK
     - 16 ksym/s to 1 Msym/s
     - 16 kbit/s to 1 Mbit/s
     - 1,073,742 to 67,108,864
   * - QPSK, Gray coded
     - 180 ksym/s to 1 Msym/s
     - 360 kbit/s to 2 Mbit/s
     - 12,079,596 to 67,108,864

Any symbol rate in these ranges can be programmed, and the SRRC roll-off is 0.35 or 0.5 for
either modulation. The demodulator leaves the phase ambiguity (two-fold for BPSK, four-fold for
QPSK) to the command decoder, which resolves it by differential coding or by its frame sync.

The modulation must be set to that of the link, because the demodulator does not detect it. With
BPSK set for a QPSK signal the square has no line, so the searches fail (FLAGS.ACQ_FAIL) or hand
over noise that the timeout rejects. With QPSK set for a BPSK signal the fourth power has a line,
and the Costas loop can lock with the BPSK symbols on a diagonal, where they pass the QPSK lock
test. Each BPSK symbol then gives two bits, equal or opposite.

QPSK starts at 180 ksym/s rather than 64 ksym/s, because the fourth-power search cannot find a
slower QPSK carrier reliably. With the carrier near plus or minus 200 kHz at 6.8 dB Eb/N0, a
search finds a 64 ksym/s QPSK carrier in at most 3% of searches, because cross terms of signal
and noise in the fourth power outgrow the line. The model reaches a detection probability of 0.99
at every carrier from 177.8 ksym/s, so we set the limit at 180 ksym/s.

BPSK keeps its lower limit of 16 ksym/s. At 16 ksym/s one search finds the carrier with a
probability of at least 0.79 at the worst carrier, against 0.99 from 20 ksym/s. Searches are
independent and a failed one is repeated at once, so three searches find it with 0.99, which
costs about 34 ms more than one. We keep 16 ksym/s, because the retries cost only time, and a
limit raised to 20 ksym/s would give up rates without changing what a search can promise above
it.

Signal path
~~~~~~~~~~~

rbx_sctc takes the channel's 8 Msps AGC output, the stream that the carrier PLL wipes off. Every
filter from the derotation to the matched filter has unity gain for the signal, so at the symbol
instant a noise-free symbol reads its amplitude on the AGC output. Amplitudes in this section are
therefore in AGC-output LSB. Rs is the symbol rate and k the number of halfbands.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - stage
     - output rate
     - operation
   * - derotation
     - 8 Msps
     - Multiplies by the conjugate of the unit's own 40-bit carrier NCO phasor. The NCO has the
       carrier PLL's frequency-word format (2^40 per 64 MHz), advances every clock and is
       sampled on the 8 Msps strobe.
   * - halfband cascade
     - 8 Msps / 2^k
     - k halfband decimators by two, k from 0 to 6, with one multiplier per rail for the whole
       cascade.
   * - low-pass FIR
     - 8 Msps / 2^k
     - Fixed, 19 taps, passband to 0.19 and stopband from 0.40 of its input rate, DC gain
       exactly one. The taps are in the numerics section.
   * - Farrow interpolator
     - 4 Rs
     - Driven by the symbol NCO and the timing loop. It never makes more than one output per
       input.
   * - SRRC matched filter
     - 2 Rs
     - 49 taps at 4 samples a symbol (plus or minus 6 symbols) for the committed roll-off,
       computed only at the symbol instant and half a symbol from it.
   * - timing loop
     - Rs
     - Gardner detector, second-order loop.
   * - Costas loop and FLL
     - Rs
     - Decision-directed phase detector, FLL discriminator for pull-in, third-order loop.
   * - lock, amplitude, Eb/N0
     - Rs
     - On the symbol-instant outputs I and Q.
   * - soft bits
     - Rs (BPSK), 2 Rs (QPSK)
     - As section Soft bits, in-phase bit first.

The FIR is there because a halfband is only 6 dB down at a quarter of its input rate, which is
where the interpolator folds noise onto the signal when the ratio of input rate to symbol rate is
near 8. Without it the matched filter's noise rises by up to 1.86 dB, and with it by at most
0.01 dB at every ratio and timing phase (numerics section, Fixed low-pass FIR).

Symbol word
~~~~~~~~~~~

SYM_FREQ is the symbol rate as an unsigned 32-bit word at 2^32 per 64 MHz, so 1 Msym/s is
0x04000000 and one LSB is 0.0149 sym/s. The unit derives two settings from the active word, with
no register field of their own: the halfband count k of its signal path and the prefilter step of
the search.

k is the number of the six constants C0 to C5 below that are greater than the word. The
programmed ratio r = 8 Msps / (2^k Rs) = 2^29 / (2^k SYM_FREQ) then lies in
4.0016 < r <= 8.0032, with each constant Cj the smallest word at which r <= 8.0032 holds for
k = j, that is 2^29 / (8.0032 2^j) rounded up. The bands carry this margin so that a received
rate 200 ppm off the programmed one never asks the interpolator for more than one output per
input. Ratios just above 8 are what the FIR covers.

.. list-table::
   :header-rows: 1
   :widths: 8 30 34 28

   * - k
     - constant (lowest word of the band)
     - symbol rates
     - Farrow input rate
   * - 0
     - C0 = 67,082,032 (0x03FF9730)
     - 999,600.2 sym/s to 1 Msym/s
     - 8 Msps
   * - 1
     - C1 = 33,541,016 (0x01FFCB98)
     - 499,800.1 to 999,600.2 sym/s
     - 4 Msps
   * - 2
     - C2 = 16,770,508 (0x00FFE5CC)
     - 249,900.0 to 499,800.1 sym/s
     - 2 Msps
   * - 3
     - C3 = 8,385,254 (0x007FF2E6)
     - 124,950.0 to 249,900.0 sym/s
     - 1 Msps
   * - 4
     - C4 = 4,192,627 (0x003FF973)
     - 62,475.0 to 124,950.0 sym/s
     - 500 ksps
   * - 5
     - C5 = 2,096,314 (0x001FFCBA)
     - 31,237.5 to 62,475.0 sym/s
     - 250 ksps
   * - 6
     - (below C5)
     - 16,000 to 31,237.5 sym/s
     - 125 ksps

For example 999,900 sym/s (word 67,102,153) is not below C0, so k is 0 and r is 8.0008. Had it
taken k = 1, r would have been 4.0004, and a received rate 200 ppm fast (ratio 3.9996) would have
asked for more outputs than inputs and slipped a symbol every 2.5 ms.

The search prefilter is the narrowest of three steps B with B >= 200 kHz + 0.75 Rs, which passes
the whole signal at either roll-off and any Doppler in plus or minus 200 kHz. The table gives
the steps as ranges of the word.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - prefilter
     - SYM_FREQ
     - symbol rates
   * - plus or minus 250 kHz
     - up to 4,473,924 (0x00444444)
     - up to 66,666.7 sym/s (BPSK only)
   * - plus or minus 500 kHz
     - 4,473,925 to 26,843,545 (0x01999999)
     - up to 400,000 sym/s
   * - plus or minus 1 MHz
     - 26,843,546 and above
     - above 400,000 sym/s

Acquisition
~~~~~~~~~~~

The FFT search cannot see a suppressed carrier, so in this mode the acquisition unit transforms
the M-th power of the prefiltered signal (M = 2 for BPSK, 4 for QPSK), which has a line at M
times the carrier offset. The prefilter works on the 8 Msps AGC output. The power is taken at
the lowest of 2, 4 or 8 Msps at which its spectrum does not fold onto the line, then low-passed to
plus or minus M x 250 kHz and decimated to M x 500 ksps. The transform, its RAMs and the peak
search are those of the carrier search. A bin is M x 488.28 Hz of the power's spectrum, which is
488.28125 Hz of carrier, so bins -410 to +410 still cover plus or minus 200 kHz, PEAK_BIN reads
in carrier terms and the hand-over word is exactly the bin times 2^23, loaded into rbx_sctc's
carrier NCO. A block lasts 1.024 ms for BPSK and 0.512 ms for QPSK, against about 0.35 ms to
transform it, so no block is dropped.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - prefilter
     - power taken at, BPSK
     - power taken at, QPSK
     - FFT input
   * - plus or minus 250 kHz
     - 2 Msps
     - 4 Msps
     - M x 500 ksps
   * - plus or minus 500 kHz
     - 2 Msps
     - 4 Msps
     - M x 500 ksps
   * - plus or minus 1 MHz
     - 4 Msps
     - 8 Msps
     - M x 500 ksps

The acquisition unit takes its mode from rbx_sctc's active EN and MOD and its prefilter step from
rbx_sctc's active SYM_FREQ, never from a field of its own, so the two units cannot disagree.
While SCTC is enabled it serves rbx_sctc alone. It takes BLOCKS and THRESH from the SCTC group's
SEARCH word, ignores its own CTRL, BLOCKS and THRESH, and takes commits of its own group on the
next clock. rbx_sctc starts every search and starts another at once after a failed one. A carrier
search in progress when SCTC becomes enabled is abandoned without acq_done. An M-th power search
in progress when SCTC becomes disabled, or when a commit changes the modulation, the prefilter
step or the search settings, is abandoned in the same way, and rbx_sctc then starts a new search
if it is still enabled. The acquisition status words, ACQ_DONE and ACQ_FAIL report the
searches of both modes.

Each mode needs its own threshold, because the M-th power of band-limited noise has a spectrum
that peaks at zero frequency (the SCTC register section gives the values for 16 and 8 blocks). A
detection counts when the peak lies within one bin of the carrier, which the FLL then pulls in.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure, 6.8 dB Eb/N0, carrier anywhere in plus or minus 200 kHz
     - value
   * - detection in one search of 16 blocks
     - 0.99 for BPSK from 20 ksym/s and QPSK from 180 ksym/s, up to 1 Msym/s
   * - detection in one search of 8 blocks
     - 0.99 for BPSK from 25 ksym/s and QPSK from 222 ksym/s, up to 1 Msym/s
   * - detection for BPSK from 16 to 20 ksym/s, 16 blocks
     - at least 0.79 in one search, 0.99 within three searches (50.2 ms)
   * - search time, 16 blocks
     - 16.73 ms for BPSK, 8.54 ms for QPSK
   * - search time, 8 blocks
     - 8.54 ms for BPSK, 4.44 ms for QPSK
   * - false detection on noise alone, 16 or 8 blocks at the thresholds of the SCTC register
       section
     - at most 2.5% of searches
   * - symbol lock on noise alone
     - not stated yet, to be measured on the RTL at the recommended lock settings
   * - time from hand-over to symbol lock
     - not stated yet, to be measured on the RTL

Each probability of 0.99 is the one-sided 95% lower bound of a point with no miss in 300 trials.
A false detection hands a wrong frequency to the FLL, and only the symbol-lock test or the
timeout can then reject it.

Sequencer
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 44 34

   * - STATE
     - name
     - operation
     - next
   * - 0
     - idle
     - EN is clear or the channel is held. The NCOs stop at phase zero.
     - 1 when EN is set
   * - 1
     - search
     - The loops are stopped, the symbol NCO runs at the nominal word and the acquisition unit
       searches. With PRESET_EN the search is skipped.
     - 2 on a found peak or at once with PRESET_EN, another search after a failed one
   * - 2
     - FLL pull-in
     - The frequency integrator starts from the hand-over word (or PRESET) and the rate
       integrator from zero. The FLL drives the frequency integrator for 2^FLL_LEN symbols, and
       the timing loop runs.
     - 3 after 2^FLL_LEN symbols, 1 on the timeout
   * - 3
     - lock
     - The Costas and timing loops are closed and lock windows are counted.
     - 4 after LOCK_CNT passing windows in a row, 1 on the timeout
   * - 4
     - track
     - Symbol lock. ``tc_lock`` is high and soft bits enter the outputs.
     - 1 after LOSS_CNT failing windows in a row

TIMEOUT counts from the hand-over and runs in states 2 and 3. Its expiry raises evt_timeout
(FLAGS.SCTC_TIMEOUT). The entry into state 4 raises evt_lock (FLAGS.SCTC_LOCK), and the loss of
lock raises evt_loss (FLAGS.SCTC_LOSS). Every return to state 1 clears the loops, so each
pull-in starts from the nominal symbol word and the hand-over word of its own search.

Loops
~~~~~

The Costas detector is decision directed, sign(I) Q for BPSK and sign(I) Q - sign(Q) I for QPSK. The
QPSK detector locks with the symbols on the diagonals. It is divided by the amplitude estimate, so
it is close to the sine of the phase error. The loop filter is third order, so the 10 kHz/s Doppler
ramp leaves no steady error, and its integrators hold the frequency word and its rate, so a commit
of new coefficients is bumpless. Its bandwidth must be at most 0.5% of the symbol rate, because
about ten symbols of filter delay sit inside the loop. The FLL discriminator is the phase advance
between consecutive symbol-instant outputs with the modulation removed by the M-th power, divided by
M, which spans plus or minus Rs / 2M. The timing detector is Gardner's at two samples a symbol,
divided by the amplitude estimate. It works on both rails until state 3 and from there on the
in-phase rail alone for BPSK. The timing loop pulls in a symbol-rate offset of up to plus or minus
200 ppm from the programmed word, of which Doppler takes plus or minus 100 ppm. All loops update
once a symbol and take their coefficients at a symbol boundary.

The table gives the loop ranges in Hz for a Costas loop at its 0.5% limit and a timing loop at
the recommended 0.1%. The lock-in range of a second-order loop of damping 0.707 at the same
bandwidth is given for comparison. The FLL range covers the one-bin hand-over error (488 Hz) by a
factor of 8 or more at every rate. At these bandwidths the Costas jitter costs at most 0.025 dB
and the timing jitter below 0.1 dB (numerics section, Loops).

.. list-table::
   :header-rows: 1
   :widths: 12 14 14 16 14 14 16

   * - modulation
     - symbol rate
     - Costas B_L
     - lock-in, second order
     - FLL range
     - timing B_L
     - timing pull-in
   * - BPSK
     - 16 ksym/s
     - 80
     - 34
     - 4,000
     - 16
     - 3.2
   * - BPSK
     - 20 ksym/s
     - 100
     - 42
     - 5,000
     - 20
     - 4
   * - BPSK
     - 250 ksym/s
     - 1,250
     - 531
     - 62,500
     - 250
     - 50
   * - BPSK
     - 1 Msym/s
     - 5,000
     - 2,122
     - 250,000
     - 1,000
     - 200
   * - QPSK
     - 180 ksym/s
     - 900
     - 382
     - 22,500
     - 180
     - 36
   * - QPSK
     - 250 ksym/s
     - 1,250
     - 531
     - 31,250
     - 250
     - 50
   * - QPSK
     - 1 Msym/s
     - 5,000
     - 2,122
     - 125,000
     - 1,000
     - 200

Symbol lock and Eb/N0
~~~~~~~~~~~~~~~~~~~~~

Symbol lock works on windows of 2^LOCK_WIN symbols. A window passes when it passes a coherence
test and an amplitude floor. The coherence test compares the sum of I^2 - Q^2 with THR times the
sum of I^2 + Q^2 for BPSK, and the fourth-power form, the sum of 4 I^2 Q^2 - (I^2 - Q^2)^2
against THR times the sum of (I^2 + Q^2)^2, for QPSK. Both sides are equal for noise-free symbols
in lock, and the left side averages zero on noise. A loop that tracks noise can still bias the
test upward, which is why a window also needs the symbol power above a floor, as the carrier
lock does. The floor compares the symbol power from the amplitude estimate with the input power
of the window in a bandwidth of the symbol rate, so that it acts like an Es/N0 floor at any rate
(the SCTC register section gives the test). LOCK_CNT passing windows in a row declare symbol lock
and LOSS_CNT failing windows in a row end it. ``tc_lock`` is symbol lock while SCTC is enabled, high
from the clock after the window that declares it and low from the clock after the window that ends
it.

The probability that noise alone declares symbol lock is not stated yet. The lock detector is not
in the model, and the figure will be measured on the RTL at the recommended settings and then
stated here, with the mean time between false locks that LOCK_CNT gives.

The amplitude estimate follows the rail magnitude, abs(I) for BPSK and (abs(I) + abs(Q)) / 2 for
QPSK. The Eb/N0 estimate is that of the telecommand demodulator, taken over 2^EBN0_WIN bits, with
each bit's rail value (I for BPSK, I and Q for QPSK) as the dump D. Each QPSK rail carries half the
symbol energy, so the same formula gives Eb/N0 for both modulations, with the bias and spread of
that demodulator's table for ideal dumps.

Outputs
~~~~~~~

A soft bit is the rail value at the symbol instant over the amplitude estimate, times 8, rounded and
limited as in section Soft bits, so a noise-free symbol reads about plus or minus 8. BPSK gives one
bit a symbol from I. QPSK gives two, I first and Q in the next clock. A positive soft bit means a
positive rail value, and ``tc_bit`` is 1 for it.

The telecommand output stage (FIFO, stream output register and serial stage) is shared by the two
demodulators. It takes bits from rbx_sctc while the active EN of the SCTC group is set, and from
rbx_tcd otherwise. Every rule of sections AXI4-Stream and FIFO and Channel reset holds for either
source. A bit of rbx_sctc that finds the FIFO full is dropped, counted in the SCTC DROPS word and
raises FLAGS.SCTC_FIFO_OVF, and it is still sent on the serial output and counted in the SCTC BITS
word. At 2 Mbit/s the 16-entry FIFO covers 8 us of backpressure. The telecommand demodulator's FIFO
status word gives the fill in both modes.

The serial stage follows a bit clock at the bit rate, made from the symbol NCO of rbx_sctc with
bit boundaries at its symbol boundaries and, for QPSK, also half a symbol later, delayed by a
fixed number of clocks so that each bit is decided before its boundary. ``tc_clk`` rises at
mid-bit and falls at the bit boundary, and ``tc_bit`` takes each bit in the clock after the
boundary that starts it, so the bits are evenly spaced at the bit rate up to 2 Mbit/s. In normal
running each high and low phase of ``tc_clk`` is half a bit within one clock. At 2 Mbit/s
``tc_bit`` is stable from at least 14 clocks (219 ns) before to at least 16 clocks (250 ns) after
each rising edge of ``tc_clk``, and for about half a bit on either side at lower rates. There is
exactly one rising edge of ``tc_clk`` for each bit that entered the outputs, except for bits
dropped by a channel reset or by a mode change under the rules of section Channel reset.

Mode changes
~~~~~~~~~~~~

A commit of the SCTC group is a mode change when it sets or clears EN, or, while EN stays set,
changes MOD, ROLLOFF or the halfband count k. A mode change takes rbx_sctc back to state 1 (or 0
when EN clears) with empty loops, and symbol lock falls without evt_loss. The unit takes a commit
that sets or clears EN in the clock after the pending bit sets, and any other commit at a symbol
boundary.

At the outputs every mode change behaves as a loss of bit lock followed by a new lock:

- ``tc_lock`` is low from the clock after the take.
- The serial stage finishes the bits that entered it before the take (for QPSK both bits of the
  last symbol) with the last bit's phase lengths, by the rules of a channel hold in section
  Channel reset, and then keeps both outputs low.
- Bits already in the FIFO drain, with ``tc_tvalid`` held until each is taken.
- A symbol decided in the clock of the take still enters whole (its Q bit in the next clock).
  No later bit of the old mode or source enters the outputs.
- The first bit of the new mode enters once its source has declared lock (symbol lock of rbx_sctc
  or bit lock of rbx_tcd) and the serial stage has finished, at a bit boundary of the new source
  with ``tc_clk`` low.

A commit that keeps EN, MOD, ROLLOFF and k is not a mode change. It is taken at a symbol boundary
and the loops keep their integrators, so new coefficients, lock settings or a new symbol word
within the same band keep symbol lock and the bit stream whenever the signal still fits them, for
example a word moved well within the timing loop's pull-in. A new prefilter step or new search
settings apply from the next search, and a search in progress restarts with them.

A commit that clears TCD.EN cuts the serial bit as section Serial output gives only while rbx_tcd
is the source after the take. When the same clock also takes an SCTC commit that sets EN, the
bits finish as at any other mode change.

Carrier PLL and reference
~~~~~~~~~~~~~~~~~~~~~~~~~

The carrier PLL does not run in the suppressed-carrier mode. On the take of an SCTC commit that
sets EN, a carrier PLL in pull-in or lock returns to its search state (1) as after a loss of lock,
but without evt_loss, and its lock falls. While SCTC is enabled it stays in state 1 and makes no
acquisition request, also after a commit of its own group that sets its EN. It requests a search
in the clock after SCTC is disabled, if its EN is set. The channel is therefore never in carrier
lock for the reference selection while SCTC is enabled, and it gives the downlink no coherent
reference. The automatic policy moves the reference away from it, and a fixed policy that names
it leaves the downlink as on loss of lock. Ranging and coherent turnaround stay residual-carrier
functions. rbx_tcd sees the carrier lock low and holds its loops, as section Start-up and carrier
drop gives. rbx_meas still takes the carrier PLL's fields, so the Doppler and Doppler rate of the
suppressed carrier are read from the FREQ and RATE status words of rbx_sctc.

Commit check
~~~~~~~~~~~~

The symbol word and the modulation are checked as a pair when COMMIT is written with bit 12 set,
and not on each shadow write, so that software can write the two words in either order. A check
on each write would refuse, for example, QPSK written while the word still holds 16 ksym/s on the
way from 16 ksym/s BPSK to 250 ksym/s QPSK. A COMMIT write whose SCTC
shadow holds a word outside its modulation's range gets PSLVERR, and no group of that write
becomes pending. The check applies whatever EN holds, and the reset configuration passes it.

Reset
~~~~~

rbx_sctc is one of the channel's receiver units. After ``rst_n`` alone it loads its committed
copy in the channel's reload clock, so a committed configuration with EN set starts a new search
without a commit, and the output stage takes its source from the reloaded EN. After ``presetn``
alone the SCTC group is back at its reset configuration, so after the reload rbx_sctc is idle,
the source is rbx_tcd and the carrier PLL is no longer held. While the channel is held by its
reset bit rbx_sctc is held with it, and the output stage finishes and releases as section Channel
reset gives, for either source. A pending SCTC commit is cancelled by either reset, and one made
while the channel is held is taken on the next clock.

Changes to the rest of the block when built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Until the mode is built, block 0xD (0xD00, and 0x1D00 for channel 1), COMMIT bit 12 and FLAGS
bits 23 to 27 are reserved and answer as section Register access gives. Once its RTL exists, the
following parts of this specification will change.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - part
     - change when built
   * - register map
     - Block 0xD (0xD00) will hold rbx_sctc in all three builds, with commit group bit 12. Only
       blocks 0xE and 0xF will stay reserved and be refused.
   * - channel 1's registers
     - Channel 1's copy of the block will be at 0x1D00. Its COMMIT will take group bit 12 and its
       FLAGS, IRQ_EN and IRQ_STATUS bits 23 to 27, at channel 0's positions, and a COMMIT of
       channel 1 with bit 12 set will be refused when channel 1's own SCTC pair is illegal.
   * - COMMIT
     - Bit 12 (SCTC) will request and show commits of the SCTC group. Bits 31:13 will read as 0
       and ignore writes.
   * - FLAGS, IRQ_EN and IRQ_STATUS
     - Bits 23 to 27 will hold the flags in the table below. Bits 31:28 will read as 0 and ignore
       writes. ACQ_DONE will also report a peak handed to rbx_sctc.
   * - configuration groups and commit
     - The SCTC group will reset to a disabled demodulator set for BPSK at 1 Msym/s (its SYM_FREQ
       and SEARCH words are not zero). Step 2 of a commit will check its symbol word and
       modulation as well as the carrier PLL group's K1 pair.
   * - refused transfers and errors
     - A COMMIT written with bit 12 set while the SCTC shadow's SYM_FREQ lies outside the range of
       its MOD will get PSLVERR. No group of the write becomes pending, and the committed copy and
       the unit keep their settings.
   * - errors
     - A failed suppressed-carrier search will set FLAGS.ACQ_FAIL, and rbx_sctc will start
       another. A symbol lock timeout or loss will set SCTC_TIMEOUT or SCTC_LOSS, take ``tc_lock``
       low, stop new soft bits (queued bits drain) and start a new search. A soft bit of rbx_sctc
       that finds the FIFO full will be dropped, counted in the SCTC DROPS word and set
       SCTC_FIFO_OVF.
   * - acquisition registers
     - While SCTC's EN is set the unit will serve rbx_sctc, as subsection Acquisition above gives.
       Its own configuration words are then unused and its commits are taken on the next clock.
       Its status words and flags will report the searches of both modes, with PEAK_BIN in carrier
       terms in both.
   * - telecommand registers
     - The FIFO status word (word 40) will give the fill of the shared FIFO in both modes.
   * - collisions
     - The rows of the second table below will be added.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - bit
     - flag
     - set when
   * - 23
     - SCTC_LOCK
     - rbx_sctc declares symbol lock
   * - 24
     - SCTC_LOSS
     - rbx_sctc loses symbol lock
   * - 25
     - SCTC_TIMEOUT
     - rbx_sctc has no symbol lock within the timeout after a hand-over
   * - 26
     - SCTC_FIFO_OVF
     - a soft bit of rbx_sctc finds the FIFO full and is dropped
   * - 27
     - SCTC_SAT
     - a loop accumulator of rbx_sctc reaches its limit

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - COMMIT write setting the SCTC bit with an illegal SCTC pair, together with other groups'
       bits
     - Refused with PSLVERR. No group of the write becomes pending, whatever the other groups
       hold.
   * - COMMIT write setting both the carrier PLL and the SCTC bits with one of the two checks
       failing
     - Refused with PSLVERR, and neither group becomes pending.
   * - SCTC commit that sets EN taken in the clock of acq_done of a carrier search
     - The result reaches the carrier PLL on that edge, and the PLL returns to its search state in
       the next clock, as for any SCTC enable.
   * - SCTC commit that clears EN, or changes MOD or the prefilter step, taken in the clock of
       acq_done of an M-th power search
     - The take wins. The result is discarded and is not loaded into either NCO, though the
       acquisition status words and ACQ_DONE or ACQ_FAIL still report it.
   * - SCTC mode change taken in the clock in which rbx_sctc ends a lock window
     - The take wins. The window is discarded with no event, and ``tc_lock`` is low from the next
       clock, as at any mode change.
   * - SCTC mode change taken in the clock in which a symbol is decided
     - The symbol enters the outputs whole, the QPSK Q bit in the next clock, as the last of the
       old mode.
   * - SCTC commit that sets EN taken in the same clock as a TCD commit that clears EN
     - The source becomes rbx_sctc, and the serial stage finishes its bits as at a mode change
       rather than cutting them.
   * - carrier PLL commit while SCTC is enabled
     - Taken on the next clock. The PLL stays in its search state with no request until SCTC is
       disabled.
   * - acquisition commit while SCTC is enabled
     - Taken on the next clock. The new words apply to carrier searches after SCTC is disabled.

Register access
---------------

The APB4 slave uses a 13-bit byte address and 32-bit data. Every transfer completes with zero wait
states: ``pready`` is high in every clock in which the register file is out of reset, so the
access phase is always the last clock of a transfer. A write takes effect on the clock edge that
ends its access phase. A read returns the contents in its access-phase clock, so a read placed
right after a write sees the written value. ``prdata`` is zero in every clock other than the access
phase of an accepted read, and ``pslverr`` is high only in the access phase of a refused transfer.
``pprot`` is ignored, and so is ``pstrb`` on reads.

The slave decodes ``paddr``, ``pwrite``, ``pstrb`` and ``pwdata`` in every clock and registers
the result, so the access phase works from the decode of the clock before it. APB4 holds these
signals from the setup phase to the end of the transfer, which is all the slave relies on. Of the
bus inputs, only ``psel`` and ``penable`` reach ``prdata`` and ``pslverr`` within the access-phase
clock.

The address space of ``paddr[11:0]`` is split into 16 blocks of 256 bytes, selected by
``paddr[11:8]``. Addresses with ``paddr[12]`` set are channel 1's pages (section Second uplink
channel); with ``CHANNELS = 1`` every one of them is refused.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 12 12 12 26

   * - block
     - base
     - unit
     - BUILD 0
     - BUILD 1
     - BUILD 2
     - commit group bit
   * - 0x0
     - 0x000
     - system
     - yes
     - yes
     - yes
     -
   * - 0x1
     - 0x100
     - rbx_ddc
     - yes
     - yes
     - yes
     - 0
   * - 0x2
     - 0x200
     - rbx_agc
     - yes
     - yes
     - yes
     - 1
   * - 0x3
     - 0x300
     - rbx_acq
     - yes
     - yes
     - yes
     - 2
   * - 0x4
     - 0x400
     - rbx_cpll
     - yes
     - yes
     - yes
     - 3
   * - 0x5
     - 0x500
     - rbx_xnco
     - yes
     - yes
     - no
     - 4
   * - 0x6
     - 0x600
     - rbx_tcd
     - yes
     - yes
     - yes
     - 5
   * - 0x7
     - 0x700
     - rbx_racq
     - yes
     - no
     - no
     - 6
   * - 0x8
     - 0x800
     - rbx_rdll
     - yes
     - no
     - no
     - 7
   * - 0x9
     - 0x900
     - rbx_rgen
     - yes
     - yes
     - no
     - 8
   * - 0xA
     - 0xA00
     - rbx_dlmod
     - yes
     - yes
     - no
     - 9
   * - 0xB
     - 0xB00
     - rbx_meas
     - yes
     - yes
     - yes
     - 10
   * - 0xC
     - 0xC00
     - reference selection
     - CHANNELS = 2
     - CHANNELS = 2
     - CHANNELS = 2
     - 11
   * - 0xD to 0xF
     - 0xD00
     - reserved
     - no
     - no
     - no
     -

A unit block holds the unit's configuration words at offsets 0x00 + 4k for k below the unit's NCFG,
and its status words at offsets 0x80 + 4k for k below its NSTAT. NCFG and NSTAT are given in each
unit's register section. Every other offset of a unit block is reserved. A configuration word
reads back its shadow copy with all 32 bits as written, so reserved bits inside a configuration
word read as written and software should write them as zero. Status words are read-only and read
live, that is, the value the unit drives in the access-phase clock. While the unit is in reset
(the core reset, or a hold of its channel) they read its reset values from the first clock of the
reset on (section Reset).

A block of a unit that is absent from the build is reserved as a whole.

Refused transfers
~~~~~~~~~~~~~~~~~

A transfer in any of the cases below completes with ``pslverr`` high. It writes nothing, and a
refused read returns zero. The cases are checked together, so the order of this table does not
matter.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - case
     - applies to
   * - address in block 0xD to 0xF, in block 0xC with ``CHANNELS = 1``, in the block of a unit absent
       from the build, or a reserved word of channel 1's pages (all of them with ``CHANNELS = 1``)
     - reads and writes
   * - reserved offset in block 0 or in a unit block
     - reads and writes
   * - ``paddr[1:0]`` not zero
     - reads and writes
   * - ``pstrb`` other than 0xF
     - writes
   * - write to a read-only register (ID, IRQ_STATUS, STATUS, any status word)
     - writes
   * - write to a configuration word while its group's commit is pending
     - writes
   * - XNCO M or N word written with its 12-bit field zero (the old value is kept)
     - writes
   * - carrier PLL HANDOVER written with SETTLE (bits 7:0) below 16 (the old value is kept)
     - writes
   * - ranging DLL CTRL written with RCLK (bits 6:4) of 6 or 7 (the old value is kept)
     - writes
   * - COMMIT written with the carrier PLL bit set while the carrier shadow's K1 pair lies outside
       K1_track / 4 <= K1_wide <= 4^8 K1_track (no group becomes pending)
     - writes
   * - write to COMMIT while the core domain is in reset
     - writes
   * - reference POLICY written with MODE (bits 1:0) of 3 (the old value is kept)
     - writes

System registers
----------------

.. include:: registers/sys.rst
   :start-line: 3

Configuration groups and commit
-------------------------------

Each configurable unit owns one commit group: the configuration words of its block. Three copies
of a group exist. The shadow copy is what software writes and reads back. The committed copy, also
in the register file, holds the values that the unit was last given. The active copy inside the
unit is what it runs with. Word 0 of every group is the unit's CTRL word, with bit 0 (EN) enabling
the unit. A group of all zeros leaves its unit disabled and quiet, and every group resets to this
state, except the XNCO group, whose M and N words reset to 240 and 221, and the carrier PLL group,
whose LOCK, LOCK_COUNT, FLOOR and HANDOVER words reset to the values in its register section (the
loop stays disabled).

Software changes a unit's settings in three steps:

1. Write any number of words of the group's shadow copy, in any order.
2. Write 1 to the group's bit in COMMIT. The pending bit of the group sets on the edge that ends
   the write and reads as 1 from the next clock on. The carrier PLL group's K1 pair is checked
   here, and a refused COMMIT makes no group pending.
3. Poll COMMIT until the bit reads 0, or simply go on. Shadow writes to the group are refused
   while the bit is 1.

The unit takes the whole shadow copy into its active copy at its own update boundary, which the
unit's register section names (a dump, symbol, chip or sample). A unit that is disabled, or whose
new CTRL word clears EN, takes it in the clock after the pending bit sets. The turnaround NCO is
the exception, because it waits for the clock after a carrier apply in the cases of the turnaround
table (Turnaround), also while it is disabled. A unit also counts as
idle while a rate word that drives its boundary is zero, or while the unit that feeds it is
disabled, because its boundary would then never come. The telecommand demodulator takes a commit
in the next clock while its active symbol-rate word is zero or its active settings are otherwise
out of range. On that same edge the
register file copies the shadow into the committed copy and clears the pending bit. A commit
therefore always takes exactly the values that were in the shadow when it was requested, and no
unit ever runs a mixture of old and new words.

For example, to change the XNCO turnaround ratio to 880/749 while the downlink is disabled,
software writes 880 to 0x504 and 749 to 0x508, writes 0x10 to COMMIT and reads COMMIT once. The
read already returns 0, because a disabled unit takes its commit in the clock after the request.
When the carrier loop applies a word in that clock, the commit is taken one clock later, and a
second read returns 0.

Groups commit independently. One COMMIT write may request several groups, and each clears on its
own unit's boundary. Writing 1 for a group that is already pending has no further effect.

Reset
-----

The block has two reset domains. The core domain holds every signal-processing unit and is reset
by ``rst_n``. The register-file domain holds the register file and the APB slave and is reset by
``presetn``. Either pin alone resets only its own domain, and the other domain keeps running.

Each pin passes its own two-flop synchronizer. A pin that is low at a rising edge puts its domain
into reset at the next rising edge, and a pin that is high at a rising edge releases its domain
at the next rising edge. A pin change that comes too close to an edge may be taken one edge later.
We take a single pin's assertion through the synchronizer on purpose: the domain that keeps
running then sees the other domain's outputs change only at clock edges. A unit's acknowledge
cannot drop between edges while the register file is using it, for example. When both pins are
low together, both domains are reset at once, without waiting for a clock, so the block comes up
in reset at power-up before the clock runs. For the same reason a pin that falls while the other
pin is already low takes effect at once. Release is always synchronized.

The first clock after a domain leaves reset is the reload clock. On the edge that ends it, every
unit loads its active copy from the committed copy, whether or not it is at a boundary. The
receiver channels are the exception after ``rst_n``. Each channel's reset is a flop that releases
one clock after the core domain, and its units load in the first clock after that, the channel's
own reload clock (section Channel reset). The reload that follows ``presetn`` alone reaches a
running channel in the usual reload clock. After
``rst_n`` alone the units therefore restart with the configuration last committed, never with a
shadow that software had half written. After ``presetn`` alone the committed copies are back at
their reset values, so the units reload a configuration in which every unit is disabled and the
downlink is quiet. When both domains leave reset on the same edge, there is a single reload clock.

A commit that is pending when either domain enters reset is cancelled. COMMIT reads 0 from the
first clock of the reset on. After ``rst_n`` alone the shadow copy keeps its contents, including
any uncommitted words, and a new COMMIT write is needed to send them to the unit.

While the core domain is in reset, the register file keeps all its contents and the APB works as
usual, except that COMMIT writes are refused. STATUS.CORE_RESET reads 1, and status words read the
units' reset values. The units raise no events in reset, so FLAGS and ``irq`` keep their values.
While the register-file domain is in reset, ``pready`` is low, so no APB transfer completes, and
the core keeps running on its active copies until the reload clock.

No port accepts a transfer while the logic behind it is in reset. The table gives the outputs.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - port
     - core domain in reset
     - register-file domain in reset
   * - dac_data
     - 0
     - running on the active copies, then 0 once rbx_dlmod has taken its reset configuration
   * - agc_gain
     - 0
     - running, then the initial word of the reset configuration (0) after the reload
   * - tc_tvalid, tc_bit, tc_clk, tc_lock
     - low, tc_tready ignored
     - running until the reload
   * - tc_tdata
     - 0
     - running until the reload
   * - tm_clk
     - low
     - running, then low after the reload
   * - prdata, pslverr
     - normal
     - 0
   * - pready
     - high
     - low
   * - irq
     - keeps FLAGS AND IRQ_EN (no new events)
     - low

Events, flags and interrupt
---------------------------

Units report events as one-clock pulses. Each pulse sets its bit of FLAGS on the edge that ends the
clock of the pulse, and the bit stays set until software writes 1 to it. IRQ_STATUS reads FLAGS
AND IRQ_EN, and ``irq`` is a registered OR of IRQ_STATUS. It changes on the same edge as the FLAGS
or IRQ_EN bit that causes the change, so ``irq`` rises in the clock after the event and falls in
the clock after the write that clears the last enabled flag or its enable. Events that arrive while
the register-file domain is in reset are lost. FLAGS, IRQ_EN and ``irq`` are reset by ``presetn``
only.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - APB access to an unmapped or reserved address, or misaligned
     - PSLVERR, read data zero, no write
   * - APB write to a read-only register
     - PSLVERR, no write
   * - APB write with ``pstrb`` other than 0xF
     - PSLVERR, no write
   * - shadow write while the group's commit is pending
     - PSLVERR, write dropped
   * - XNCO M or N written as zero
     - PSLVERR, old value kept
   * - carrier PLL SETTLE written below 16, or ranging DLL RCLK written as 6 or 7
     - PSLVERR, old value kept
   * - COMMIT of the carrier PLL group with its K1 pair out of range
     - PSLVERR, nothing becomes pending, the committed copy and the unit keep their settings
   * - COMMIT write while the core domain is in reset
     - PSLVERR, nothing becomes pending
   * - APB access to the block of a unit absent from the build
     - PSLVERR, read data zero, no write
   * - ADC at full scale
     - counted, fast attack, FLAGS.AGC_FULLSCALE
   * - acquisition finds no peak above the threshold after the set number of blocks
     - FLAGS.ACQ_FAIL, restart if auto-retry is set
   * - carrier lock timeout, loss of lock, false lock
     - FLAGS.CPLL_TIMEOUT, CPLL_LOSS or CPLL_FALSE_LOCK, and the carrier sequencer restarts
       acquisition (or steps toward the stronger side on false lock, when enabled)
   * - a loop or integrator accumulator reaches its limit
     - the accumulator saturates and the unit's SAT flag sets (this must not happen in lock)
   * - code acquisition runner-up ratio too low
     - FLAGS.RACQ_FAIL, code acquisition repeats
   * - loss of code lock
     - ranging modulation muted, FLAGS.RDLL_LOSS
   * - telecommand FIFO full
     - soft bit dropped and counted, FLAGS.TCD_FIFO_OVF
   * - loss of bit lock
     - ``tc_lock`` low, no new soft bits (queued bits drain), FLAGS.TCD_LOSS
   * - snapshot latch (PPS or software) before the SEQ word of the previous snapshot was read
     - new snapshot taken, SEQ.LOST set, FLAGS.MEAS_OVERRUN

Every flag sets and raises ``irq`` when enabled, as described above. For a unit that is absent
from the build, its errors cannot occur, its flags never set and its
block is refused as described under register access.

Collisions
----------

The table gives the outcome wherever two requests meet on one register or resource in one clock.
"Clock" means the access-phase clock of an APB transfer.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - shadow write in the clock its group's commit is acknowledged
     - The group is still pending in that clock, so the write is refused with PSLVERR. The
       committed and active copies take the shadow as it was, and the pending bit clears.
   * - COMMIT write for a group already pending
     - Accepted with no further effect. The unit acknowledges once.
   * - COMMIT write for a pending group in the clock of its acknowledge
     - Accepted. The acknowledge wins, the bit reads 0 afterwards, and no second commit is made
       (the shadow cannot have changed).
   * - COMMIT write in the last clock of a core reset
     - Refused with PSLVERR.
   * - COMMIT write in the reload clock after a core reset
     - Accepted. The units reload the committed copy on that edge, the group becomes pending in
       the next clock and commits at its unit's next boundary. A receiver channel's units reload
       one clock later, in the clock the group becomes pending, and likewise commit at the next
       boundary.
   * - reload and commit acknowledge in the same clock
     - Cannot happen. A unit never acknowledges in the reload clock, and no group can be pending
       in it, because both resets cancel pending commits and COMMIT writes are refused in a core
       reset.
   * - write of 1 to a FLAGS bit in the clock its event arrives
     - The event wins and the flag stays set (so does ``irq`` when enabled). Other bits of the
       write are cleared.
   * - IRQ_EN write in the clock an event arrives
     - Both take effect on the same edge.
   * - APB access in the first clock after ``presetn`` ends
     - Completes normally with zero wait states and sees the reset values. A transfer that was
       waiting in its access phase during the reset completes in this clock.
   * - APB access in the first clock after ``rst_n`` ends
     - Completes normally. The register file was not reset.
   * - ``presetn`` while a commit is pending
     - The commit is cancelled and the group returns to its reset values. If the unit
       acknowledged on the edge where the reset took the register file, the unit ran the new
       words until the reload clock. After the reload every unit runs its reset configuration.
   * - ``rst_n`` while a commit is pending
     - The commit is cancelled. The committed copy keeps the last acknowledged values and the
       units reload them. An acknowledge on the edge before the core enters reset completes
       whole, so the committed copy always holds a whole old or a whole new set.
   * - both pins low while a commit is pending
     - Everything is reset at once. The units reload the reset configuration.
   * - events in the clock the register-file domain enters reset
     - Lost.

.. include:: registers/ddc.rst

.. include:: registers/agc.rst

.. include:: registers/acq.rst

.. include:: registers/cpll.rst

.. include:: registers/xnco.rst

.. include:: registers/tcd.rst

.. include:: registers/racq.rst

.. include:: registers/rdll.rst

.. include:: registers/rgen.rst

.. include:: registers/dlmod.rst

.. include:: registers/meas.rst

.. include:: registers/sctc.rst
