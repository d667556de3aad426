# Ratchaburi-XPDR

Ratchaburi-XPDR is the digital baseband of a TT&C transponder for an IHP SG13G2 ASIC. It runs on one 64 MHz clock, which is
also the ADC and DAC sample clock. It takes 14-bit IF samples at a quarter of the sample rate, finds and tracks the uplink
carrier with an FFT search and a third-order PLL, regenerates the PN ranging code, and drives a phase-modulated downlink at
exactly M/N times the uplink carrier phase to a 14-bit DAC. The RTL is Verilog-2005, and one source gives three builds through
the `BUILD` parameter of `rbx_top`.

```
adc_data ─► rbx_ddc ──8 Msps I/Q──► rbx_agc ──┬──► rbx_cpll ──wipe-off──┬──► rbx_rdll ◄──► rbx_racq
 64 Msps    DC removal, fs/4 mix,     │        │     40-bit NCO, PLL     │      code DLL     code acquisition
 real       CIC5, HB1, HB2         agc_gain    │       ▲   │ F, apply    │        │
                                               │       │   ▼             │        ▼
                        rbx_ddc branch ◄───────┘   rbx_acq  rbx_xnco     │    rbx_rgen (regenerated chips,
                        CIC4, HB3, 500 ksps ──────►  FFT     exact M/N   │     or transparent filter)
                                                                ▼        │        ▼
                                            dac_data ◄── rbx_dlmod ◄─────┼── ranging, telemetry ◄── tm_data, ─► tm_clk
                                                         PM, sin/cos     └──► rbx_tcd ─► tc_tdata, tc_bit, tc_clk, tc_lock
rbx_regs ◄─► APB4, irq, shadow and commit     rbx_meas ◄─ pps, live phases     rbx_rst_ctrl: core and APB resets
rbx_rx: one uplink channel, rbx_ddc to rbx_tcd, with its own channel reset

CHANNELS=2:  adc_data  ─► rbx_rx 0 ─► tc_*   ─┐ wipe-off, F, apply, lock  ┌─► rbx_xnco, rbx_rdll, rbx_rgen
             adc1_data ─► rbx_rx 1 ─► tc1_*  ─┴──► reference multiplexer ──┘   (the active reference's)
                                                         ▲ rbx_refsel: channel 0, channel 1 or automatic
```

## Features

- DC removal before an fs/4 mixer, a 5-stage CIC and two halfband filters to 8 Msps 16-bit I/Q, and a second branch to
  500 ksps for acquisition.
- Log-domain AGC driving an 8-bit VGA word, with the digital gain compensating each analog step at the same sample.
- FFT acquisition over plus or minus 200 kHz in 488 Hz bins (1024 points, 1 to 16 non-coherent blocks, two ping-pong sample
  RAMs and a power RAM on IHP SG13G2 single-port macros), handing its estimate to the carrier loop.
- Third-order carrier PLL on a 40-bit NCO with dumps of 2^d samples (d from 3 to 13), a sine detector normalized by the carrier
  amplitude, a coherent lock detector over at least 2^14 samples with an absolute power floor, a stepped hand-over from the
  pull-in set to the tracking set, a sideband false-lock detector at four programmable offsets, and Doppler and Doppler-rate
  readout.
- Downlink NCO at exactly M/N times the uplink NCO (M and N from 1 to 4095) by remainder arithmetic, with phase-continuous
  switching between coherent and non-coherent modes. After a commit the uplink NCO's next apply waits for the new ratio, so
  the relation holds from that apply on.
- Regenerative PN ranging: a carrier-aided second-order code DLL with band-limited replica edges, folding acquisition of up to six
  components of up to 64 chips, and chip regeneration with a fixed delay, gated by code lock, in which every chip edge
  is a band-limited step over 12 clocks placed to 2^-12 clock.
- Transparent ranging: interpolation of the wipe-off output by 4, phase demodulation at 32 Msps by a pipelined
  CORDIC, halfband decimation back to 8 Msps, a linear-phase turnaround filter, a gain and interpolation to 64 Msps
  with a fixed delay.
- Telecommand demodulator: 3-stage CIC to 1 Msps, a carrier-aided Costas loop on the subcarrier, a DTTL, integrate-and-dump
  detection, bit lock that needs both subcarrier and symbol-timing lock, loops that hold while the carrier is unlocked, an
  Eb/N0 estimate, 6-bit soft bits on an AXI4-Stream behind a 16-entry FIFO, and a serial bit, clock and
  lock for the command decoder. Bit rates 4 bit/s to 32 kbit/s on subcarriers of 2 kHz to 64 kHz.
- Measurement latch: carrier cycles and fraction, code phases, chip count, Doppler, Doppler rate and a time tag taken on one
  clock on PPS or a register latch, with a sequence number and an overrun flag.
- PM downlink of ranging and telemetry (direct or on a sine subcarrier) with 10-bit indices, a quarter-wave sin/cos table with
  interpolation and a registered 14-bit DAC word.
- APB4 register file with shadow, committed and active copies of every unit's settings, sticky flags and a level interrupt, and a
  C header in `sw/include/rbx_regs.h`.

The builds are the regenerative transponder (`BUILD=0`), the transparent-ranging transponder (`BUILD=1`) and the command
receiver (`BUILD=2`). The parameter `CHANNELS` (default 1) adds a second uplink channel for cross-strapped receivers to
any build: a second receive chain on `adc1_data` with its own telecommand ports and register pages at 0x1000, a
reference selection (channel 0, channel 1, or automatic and non-revertive with a preferred channel) that the turnaround,
ranging and transparent units follow, a switch that keeps the downlink phase continuous and the exact M/N relation from
the first load after it, and a reset bit per channel that lets an offered stream beat and serial bit finish.
Every failing test, every missed or unmeasured target and every known weakness is listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Release 1.1

Release 1.1 is the tree before the changes below, and its ID register reads version 0x11 (0x52421110 in the regenerative build with one uplink
channel, 0x52421120 with two). It has the three builds of release 1.0, each with one or two uplink channels through
`CHANNELS`.

| build | `BUILD` | units |
|---|---|---|
| regenerative transponder | 0 | down-converter, AGC, FFT acquisition, carrier loop, turnaround NCO, code DLL, code acquisition, chip regeneration, telecommand demodulator, measurement latch, PM downlink, registers |
| transparent-ranging transponder | 1 | the same without the code DLL and code acquisition, and with the transparent turnaround path (interpolation, angle at 32 Msps, decimation, filter, gain, interpolation) in place of chip regeneration |
| command receiver | 2 | down-converter, AGC, FFT acquisition, carrier loop, telecommand demodulator, measurement latch, registers, with no downlink |

With `CHANNELS = 2` a build adds a second receive chain `rbx_rx` (down-converter to telecommand demodulator, three SRAM
macros) on `adc1_data` and the `tc1_*` ports, channel 1's register pages at 0x1000, the reference selection
`rbx_refsel` and the multiplexers that give the turnaround, ranging and transparent units the active reference. The
two-channel regenerative build and the two-channel command receiver (`regen2` and `cmdrx2` in the make targets) are
synthesized, laid out and run at gate level, and their figures are below. Their netlists are not proved equal to the RTL. The two-channel transparent build is tested in
simulation only (`dual_transp_switch`).

| two-channel build | regenerative (`regen2`) | command receiver (`cmdrx2`) | measured by |
|---|---|---|---|
| cells synthesized, registers | 393,835, 55,006 | 316,247, 44,734 | `make synth-regen2`, `make synth-cmdrx2` |
| cells after layout, SRAM macros | 516,840, 7 | 408,099, 6 | `make pnr-regen2`, `make pnr-cmdrx2` |
| die | 3.91 mm square | 3.55 mm square | the same |
| setup at the slow corner, hold at the fast corner (64 MHz) | +0.972 ns, +0.122 ns | +0.916 ns, +0.107 ns | the same |
| recovery, removal after routing | +3.07 ns, +0.275 ns | +2.65 ns, +0.294 ns | the same |
| router DRC, antenna violations | 0, 0 | 0, 0 | the same |
| power at the slow and fast corners (flow's vectorless estimate) | 128 mW, 200 mW | 103 mW, 161 mW | the same |
| synthesized and routed netlists equal to the RTL | not proved: no answer within the one-hour budget (342,763 compare points of the synthesized netlist left undecided) | not proved: no answer within the one-hour budget (12 compare points of the synthesized netlist left undecided) | `make equiv-regen2`, `make equiv-cmdrx2`, each also with `EQUIV_NETLIST=routed` |
| gate-level test on the synthesized netlist | `gate_dual_switch` passed: both channels lock, the reference moves to channel 1 when channel 0's antenna is blocked, EXACT back 102 clocks after the switch, downlink within 0.00065 cycle of 880/749 times the reference, 541,803 clocks equal to the RTL's, every control output known | `gate_dual_tc` passed: both channels lock and deliver 66 and 82 bits with no error, 549,183 clocks equal to the RTL's, every control output known | `make gate-sim-regen2`, `make gate-sim-cmdrx2` |

Both layouts met every target in their first run, with the settings of release 1.0 (`syn/layout/regen2`,
`syn/layout/cmdrx2`). Their netlists were synthesized from the RTL of the release 1.1 tree with ID.VERSION still at 0x10, the
only difference in the RTL, which changes a few constant bits of the register file's ID word. The carrier phase error, the telecommand loss and the turnaround delay after an automatic switch
on channel 1 are in the table of measured results.

Changes since release 1.0:

- A turnaround commit is never taken on an apply clock, and a commit that reruns the divider is never taken late in a
  held apply, whether the turnaround NCO is enabled or not. Every case of a commit against a word, an apply and a held
  apply is one row of a table in the specification (Turnaround), and the return proof holds without any spacing of the
  commits.
- The transparent path interpolates the wipe-off output by 4 and takes its angle at 32 Msps, which removes the
  arrival-phase swing of the 8 Msps angle. Its nominal delay is 592.5 clocks, and the specification asks for a tracking
  set of 50 Hz or narrower below 300 kchip/s.
- The register file refuses a hand-over settling count below 16, a carrier commit whose K1 pair lies outside the
  range the hand-over is proved for, and range-clock indices 6 and 7.
- The parameter `CHANNELS` adds a second uplink channel (section Second uplink channel of the specification): the
  receive chain `rbx_rx` per channel, channel 1's register pages, the reference selection `rbx_refsel`, the switch as
  rows T12 to T16 of the turnaround table, a channel reset bit per channel, both channels' carrier fields in the
  measurement latch, and `paddr` of 13 bits in every build. ID.CHANNELS reads the channel count and ID.VERSION 0x11.

## Changes since release 1.1

This tree is release 1.1 with the changes below. Its ID register still reads version 0x11.

- Each regenerated chip edge is the integral of a raised-cosine pulse over 12 clocks, read from a generated table
  and placed to 2^-12 clock, in place of one interpolated sample. On the real fs/4 downlink the sharp edge's image
  had moved the turnaround delay at zero Doppler by up to half a clock with the sub-clock arrival phase. The
  nominal regenerative turnaround delay is now 158.5 clocks (interface specification, Turnaround), and the
  numerics section on the turnaround delay gives the edge model and the delay budget by cause.
- The channel reset net is the output of a flop in a reset wrapper, `rbx_chan_rst`, which releases a clock after
  the core reset, and each channel's units load their committed groups on the first clock after their own reset
  net releases. `tc_clk` and `tc_bit` are flops, no `tc_clk` phase is shorter than its floor in any hold and
  release case, and a serial bit that has not risen at a release is dropped rather than counted as clocked.
- The transparent path's CORDIC is one unrolled pipeline and its halfband accumulators are split, and the
  reciprocal of regeneration splits its trial subtraction, so no path of `rbx_rgen` fails before repair by its
  logic depth in `make synth-regen` or `make synth-transp`.
- Each telecommand loop limits its proportional term to a quarter and its integrator to 1/128 of the nominal word,
  so no update can stop the symbol or subcarrier NCO, and a full dump above four times the amplitude estimate
  restarts the amplitude, so that a command that starts after the carrier, or during a false bit lock, meets the
  loops at their designed gain (interface specification, Start-up and carrier drop).
- The serial stage gives each phase of `tc_clk` a floor measured with the committed SYM_FREQ word, 115/128 of half a
  nominal symbol before a rise and 123/128 after it, so DTTL steering on a bit lock on noise can no longer cut the
  setup of `tc_bit` below 14 us at 32 kbit/s. A bit decided while a floor still holds an edge does not enter the
  outputs (interface specification, Serial output).
- The turnaround NCO's STATE.BUSY and STATE.READY show only a division whose result will be loaded, the code
  acquisition leaves the fold bins of components of length 0 and 1 alone and restarts its window on a length
  change, and the AGC converts dB with the constant 87082 x 2^-19.
- Logic of one reset domain reads the other domain's registers, and logic outside a channel reads the channel's
  outputs, through flops that change on the reset's own edge. The layouts time paths through preset and clear
  arcs from placement on, with two exceptions whose reasons are in `syn/rbx_reset.sdc`, and sign-off reports and
  judges setup and hold at both corners for every path group and every port.
- The serial-output checker bounds each phase by the floors of the committed rate and accepts the cuts that the
  specification allows.
- The suppressed-carrier telecommand mode is specified (interface specification, Suppressed-carrier telecommand)
  and modelled (`make sctc-model`), and most of `rbx_sctc` is written as separate modules with bit-exact unit
  benches: derotation, halfband cascade, low-pass FIR, Farrow interpolator, matched filter, Gardner detector,
  timing and carrier loops, symbol lock, Eb/N0 and soft bits. Its sequencer, registers, the M-th power search and
  the shared output stage are not built, none of it is in a build yet, and its registers are reserved.

The figures below name the tree they were measured on: "release 1.0 tree" and "release 1.1 tree" for those not
repeated since, and "this tree" for the rest. All five builds were laid out again from the RTL of commit b27331a
(`syn/README.rst`), with setup and hold judged at both corners and the paths through preset and clear pins timed, and
all five meet 64 MHz. A status read in the first clock of a core reset or a channel hold now reads the reset values
from constants selected by live flops, so it no longer runs through the reset trees. The netlists pass their
gate-level tests, but no equivalence check of this tree gave an answer. Every other target is met. Paths that fail before repair by their logic depth remain in the carrier loop, the code
acquisition and the telecommand lock detector, and no layout misses timing on them. Every mutant is killed by a test
or proved equivalent, and none is waived, except three open survivors: M179 and M184 in the suppressed-carrier
derotator and halfband cascade, which survive their unit tests while their miters show them not equivalent, and M188
in the serial stage, whose change no test of the specified demodulator can reach. These and every
other open point are in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| target | required | measured | measured by |
|---|---|---|---|
| carrier phase-error RMS against linear PLL theory, 300 Hz and 3 kHz, loop SNR 10, 20 and 30 dB, 10 kHz/s ramp | within 10% | ratio 0.991 to 1.066 (4 s runs at 300 Hz, 1 s at 3 kHz, estimate spread 1.4% and 0.9%), on the release 1.0 tree | `make bench-cpll` |
| the same at short length | within 10% plus the stated margin | ratio 0.975 to 1.212 (0.2 s and 0.15 s, spread 6.4% and 2.3%), on the release 1.0 tree | `make test` (`cpll_pll_*`) |
| the same at the top level through the ADC, DDC and AGC, 3 kHz, loop SNR 20 dB | within 10% | ratio 1.013 over 4 s (estimate spread 0.45%), on the release 1.0 tree | `make bench-top-cpll` |
| the same on channel 1 of the two-channel regenerative build, channel 0's antenna with the same uplink and noise of its own, its receiver off | within 10% | ratio 0.995 over 4 s (estimate spread 0.45%); measured once, on the release 1.1 tree | `make bench-top-cpll CHANNEL=1` |
| downlink SFDR at the DAC | at least 75 dBc | 106.9 to 108.3 dBc carrier only, 102.2 to 105.4 dBc with telemetry on a subcarrier, 94.4 to 98.9 dBc with transparent ranging after the angle moved to 32 Msps (94.1 to 99.2 dBc on the release 1.0 tree), Verilator's runs, from another start state, giving the lower figures; the rest on the release 1.0 tree; 100.8 and 102.5 dBc with regenerative ranging at 2 Mchip/s and the shaped chip edge, on this tree | `make test` (`sfdr_carrier`, `sfdr_tm`, `transp_sfdr`, `sfdr_ranging`) |
| downlink phase equal to M/N times uplink phase | exact | no failure of the bound checker, which tests the relation in integer arithmetic on every coherent clock, also for commits at every distance to the next apply, on a held carrier word, for pairs and triples of commits 4 to 30 clocks apart and for random commit streams checked against a model of the downlink NCO; the unit test from random start states passes with its own seed and seeds 2, 4 and 5; a disable late in a held apply followed by a commit into coherent mode, and a shadow write in the clock after a late take, checked at the top level; 10,001 random commits in each engine in `make test-long` (`xnco_random_long`); with two channels across reference switches at every clock offset to both channels' words and applies, with and without a pending M and N commit (`xnco_switch`), and at the top level after automatic, fixed-policy and channel-reset switches, from the first load after each; the step relation proved by induction for the turnaround unit with its ratio unit as a contract, and the return of the exact flag from the first apply after a commit proved for commits at any clock; the relation against the new reference from the first load after a reference switch, and the switch rows T12 to T16, proved by induction with the ratio unit as a contract (`xnco_switch_step`, `xnco_switch_return`), and a bounded proof over 64 clocks with 8-bit words (`xnco_switch`); on the release 1.1 tree | `make test` (`lock_track_*`, `coh_switch`, `rng_coh_switch`, `transp_coh_switch`, `review_xnco_sweep`, `review_xnco_held`, `xnco_pairs_*`, `xnco_random*`, `xnco_apply_limit`, `xnco_exact*`, `xnco_commits`, `xnco_disable_held`, `xnco_write_after_take`, `xnco_switch`, `dual_fade_switch`, `dual_fixed_switch`, `dual_switch_rows`, `dual_commits_after_switch`, `dual_hold_other`), `make test-long`, `make formal` (`xnco`, `xnco_return`, `xnco_algebra`, `commit`, `xnco_switch_step`, `xnco_switch_return`, `xnco_switch`) |
| mean turnaround delay, regenerative build, Doppler -200 to +200 kHz at 0.1 to 2 Mchip/s | within 2 ns of the nominal 158.5 clocks (150 clocks before the shaped edge) | over 32 quarter-clock arrival phases at zero Doppler and carrier phases 0 and 45 degrees -0.49 to +0.36 ns at 2 Mchip/s (standard error at most 0.006 ns a point) and +0.37 to +0.57 ns at 100 kchip/s (at most 0.09 ns); the 20 Doppler and rate points through a 0.37-clock path -0.24 to +0.59 ns; 0.79 ns range over eight whole-clock arrival steps (1.59 ns with the one-sample edge, which read -7.70 to +7.61 ns over the same sweep); on this tree | `make rng-delay-full` (`rng_arrival_*`, `rng_delay_sub_*`), `make test` (`rng_arrival_2m_*`, `rng_delay_sub_*_2m`, `rng_phase_sweep`, `rng_delay_*`) |
| the same after an automatic switch of the reference to channel 1, two-channel regenerative build, -200, 0 and +200 kHz at 2 Mchip/s, channel 1's antenna 3 ns or a quarter clock further | within 2 ns of 158.5 clocks plus the path | -0.07 ns at -200 kHz, +0.41 ns at 0 Hz and -0.14 ns at +200 kHz with 3 ns, +0.40 ns at 0 Hz with a quarter clock; on this tree (+3.92 ns at 0 Hz with the one-sample edge) | `make test` (`dual_fade_switch_m200k`, `dual_fade_switch_0`, `dual_fade_switch_p200k`, `dual_fade_switch_0_q`) |
| mean turnaround delay, transparent build, Doppler -200 to +200 kHz, PN at 100 kchip/s to 2 Mchip/s and a tone | within 2 ns of the nominal 592.5 clocks | -0.41 to +0.38 ns at the 20 points from 500 kchip/s to 2 Mchip/s and on the tone; 0.11 ns range over one sample of arrival phase at 2 Mchip/s and zero Doppler; at 100 kchip/s over 0.5 s records -1.00 to -0.58 ns, the worst -1.00 ns at 0 Hz (standard error 0.06 ns); after the angle moved to 32 Msps | `make test` (`transp_delay_*`, `transp_short_0_100k`), `make transp-delay-full` (`transp_delay_*`, `transp_long_*_100k`, `transp_arrival_sweep`) |
| DLL code jitter at 50 dBHz | within 15% of theory | ratio 1.018 to 1.028 (170 M to 775 M clocks, 95% interval 1.1% to 1.6%), on the release 1.0 tree | `make -C dv/bench/rdll full` |
| the same at short length | within 15% | ratio 0.982 and 1.038 (10 M clocks, interval 8.4% and 6.3%), on the release 1.0 tree | `make test` (`rdll_jitter_q`, `rdll_jitter_h`) |
| the same at the top level, range clock at 500 kchip/s | within 15% | ratio 1.046 in the simulator and in Verilator (6.4 M clocks, interval 4.2%), on the release 1.0 tree | `make test` (`rng_jitter_top`), and its Verilator run in `make test-long` |
| telecommand Eb/N0 loss against ideal coherent BPSK at BER 1e-3, 32 kbit/s, all loops closed | at most 0.5 dB | BER 5.7e-4 at 7.29 dB by the paired estimate (loss 0.06 dB, one-sided 95% bound 0.17 dB) over 100,000 bits, on the release 1.0 tree | `make bench-tcd` (`tcd_bench_ber_full`) |
| the same at short length | at most 0.5 dB | loss -0.07 dB (one-sided 95% bound 0.15 dB) over 40,000 bits, on the release 1.0 tree | `make test` (`tcd_bench_ber`) |
| the same at 4 bit/s | listed once | not measured as a BER (a 95% bound at 1e-3 needs 1.0e11 clocks); estimated at 0.20 dB on 2 kHz and 0.21 dB on 64 kHz from the Costas and DTTL jitter over 6 s of signal at 7 dB, on the release 1.0 tree | `make bench-tcd-4bps` |
| the same at the top level through the ADC, DDC and AGC | at most 0.5 dB | BER 5.4e-4 by the paired estimate (loss 0.01 dB, one-sided 95% bound 0.12 dB) over 100,000 bits, on the release 1.0 tree | `make bench-top-tcd` |
| the same on channel 1 of the two-channel regenerative build, channel 0's antenna with the same uplink and noise of its own, its receiver off | at most 0.5 dB | BER 5.7e-4 by the paired estimate (loss 0.06 dB, one-sided 95% bound 0.20 dB) over 100,000 bits; measured once, on the release 1.1 tree | `make bench-top-tcd CHANNEL=1` |
| line and branch coverage of the RTL by the tests | at least 90% | 99.5% of lines, 98.8% of branches, 28 of 28 cover points, on this tree (99.1%, 98.6% and 25 of 25 on the release 1.1 tree) | `make coverage` |
| no setup, hold, recovery or removal violation at 64 MHz after routing, no DRC, setup and hold at the slow and fast corners for every path group, port and reset arc | met | regenerative: setup +0.567 ns (slow corner), hold +0.127 ns (fast corner), recovery +7.12 ns and removal +0.198 ns routed, no DRC or antenna violation (309,173 cells, die 3.04 mm square); transparent: +0.319 ns, +0.127 ns, +7.94 ns, +0.220 ns, none (287,369 cells, 2.92 mm); command receiver: +1.444 ns, +0.136 ns, +7.04 ns, +0.173 ns, none (205,887 cells, 2.53 mm); two-channel regenerative: +0.493 ns, +0.128 ns, +7.61 ns, +0.144 ns, none (512,890 cells, 3.56 mm); two-channel command receiver: +0.777 ns, +0.091 ns, +7.53 ns, +0.180 ns, none (415,000 cells, 3.56 mm); every reset arc met (+0.455 ns or more at the slow corner); new layouts of the RTL of commit b27331a, on this tree | `make pnr-regen`, `make pnr-transp`, `make pnr-cmdrx`, `make pnr-regen2`, `make pnr-cmdrx2` |
| synthesized and routed netlists equal to the RTL | proved | not proved on this tree: the checks of the synthesized netlists of all five builds, from the RTL of commit b27331a, ended after 31 to 40 minutes of their 40-minute budget with no answer (`cmdrx` with the resets held), with the open points, where named, at the output register of the telecommand serial stage; the routed netlists not checked; equivalent in all three one-channel builds, both netlists, on the release 1.0 tree (see the known issues) | `make equiv`, and `make equiv-BUILD EQUIV_NETLIST=routed` for each build |
| gate-level top-level test | passes | carrier lock and exact turnaround in the transponder builds, 64 error-free commands in the command receiver, both channels locked and a reference switch with EXACT back in the two-channel regenerative build, commands on both channels in the two-channel command receiver, every control output known after reset and every output bit equal to the RTL's, on the netlists of this tree's layouts of all five builds | `make gate-sim` |

The carrier phase error, the DLL jitter and the telecommand loss are measured on benches of the units at 8 Msps and repeated
at a shorter length in `make test`. The carrier phase error and the telecommand loss are also measured at full length at the
top level, through the down-converter and the AGC, on channel 0 and, with `CHANNEL=1`, on channel 1. Coverage and the formal proofs are reported by `make coverage` and `make formal`, and
their figures are in [doc/verification.rst](doc/verification.rst).

### Area

Cells of each unit at the IHP SG13G2 slow corner, before the units were pipelined for 64 MHz (`make synth`) and on the
release 1.0 tree (`make layout-synth-regen` and `make layout-synth-transp`, which synthesize with the same settings). The
pipelining added registers in most units. The time-shared CORDIC, the narrower DLL loop multiplier, the shared
rounding shifter of the carrier loop and the one loop multiplier shared by the Costas loop and the DTTL took some of
that back. The command receiver has 157,111 cells on the release 1.0 tree (158,255 before the telecommand loops shared
their multiplier).

| unit | regenerative before | regenerative now | transparent before | transparent now |
|---|---|---|---|---|
| rbx_ddc | 27,807 | 28,856 | 28,341 | 28,793 |
| rbx_agc | 10,302 | 10,915 | 10,583 | 10,896 |
| rbx_acq | 9,863 | 10,517 | 10,166 | 10,510 |
| rbx_cpll | 46,501 | 47,703 | 47,931 | 47,679 |
| rbx_xnco | 4,847 | 6,313 | 4,943 | 6,288 |
| rbx_rdll | 20,819 | 19,285 | | |
| rbx_racq | 24,635 | 26,021 | | |
| rbx_rgen | 4,486 | 4,724 | 20,627 | 16,583 |
| rbx_tcd | 44,480 | 45,540 | 46,289 | 45,664 |
| rbx_dlmod | 9,950 | 10,180 | 10,176 | 10,192 |
| rbx_meas | 1,680 | 1,730 | 1,256 | 1,361 |
| rbx_regs | 23,643 | 22,732 | 15,756 | 15,309 |
| whole build | 229,240 | 234,644 | 196,192 | 193,333 |

## Using it

`make ci` is the test command. It runs lint (Verilator and slang on each of the three builds, with one and with two uplink
channels), elaboration of the same six combinations by the synthesis lint with the chip rules, every self-checking test
in `dv/tests/tests.list` in the simulator and in Verilator from a random start state, line, branch and cover-point coverage of the Verilator runs, the formal proofs in `dv/formal`, the
mutants of `dv/mutants/ci.list`, and the model cross-check, and ends with a line `N passed, M failed`. `.ci/run` installs
what CI needs and calls it. A full `.ci/run` of this tree from a fresh clone with an empty home folder took 45.7 minutes (2,744 s) on two cores (`taskset -c 0,1`, 469 checks passed, none failed) with the rest of the machine idle. The runs that do not fit CI's time on two cores carry `long=` in `dv/tests/tests.list` or stand in
`dv/tests/long.list`, and run with `make test-long`. `make help` lists the other targets, among them `make synth`,
`make pnr`, `make equiv`, `make gate-sim`, `make mutants-full`, `make formal-long` and the full-length benches. The
two-channel builds go by `regen2` and `cmdrx2` in the synthesis, layout, equivalence and gate-level targets (for
example `make pnr-regen2`), and `CHANNEL=1` moves `make bench-top-cpll` and `make bench-top-tcd` to channel 1. The tools, their versions and
which one runs each step are in [tools/README.rst](tools/README.rst).

| folder | contents |
|---|---|
| `rtl/` | the RTL (`rbx_top.v`, with `rtl/units/rbx_rx.v` instanced once per uplink channel), include files in `rtl/include/`, file lists `rbx_regen.f`, `rbx_transp.f` and `rbx_cmdrx.f` (built from `rbx_core.f`, `rbx_downlink.f` and `rbx_ranging.f`), `rbx_ram_models.f` (SRAM simulation models) |
| `dv/` | unit and top-level testbenches, bound checkers, the uplink generator, the reference model, the NumPy model, benches, mutants, formal proofs, the gate-level wrapper and the coverage report |
| `doc/` | the [interface specification](doc/interface.rst), [numerics and error budget](doc/numerics.rst), [verification plan](doc/verification.rst), [design review](doc/design_review.rst) and [known issues](doc/known_issues.rst) |
| `syn/` | timing constraints, and the layout settings of each build in `syn/layout/` |
| `sw/include/` | C register header |
