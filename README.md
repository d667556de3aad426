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
                        rbx_ddc branch ◄───────┘   rbx_acq  rbx_xnco     │    rbx_rgen (regenerated chips)
                        CIC4, HB3, 500 ksps ──────►  FFT     exact M/N   │        │
                                                                ▼        │        ▼
                                            dac_data ◄── rbx_dlmod ◄─────┼── ranging, telemetry ◄── tm_data, ─► tm_clk
                                                         PM, sin/cos     └──► (telecommand: not built yet)
rbx_regs ◄─► APB4, irq, shadow and commit          rbx_rst_ctrl: core and APB resets
```

## Features

- DC removal before an fs/4 mixer, a 5-stage CIC and two halfband filters to 8 Msps 16-bit I/Q, and a second branch to
  500 ksps for acquisition.
- Log-domain AGC driving an 8-bit VGA word, with the digital gain compensating each analog step at the same sample.
- FFT acquisition over plus or minus 200 kHz in 488 Hz bins (1024 points, 1 to 16 non-coherent blocks, two ping-pong sample
  RAMs and a power RAM on IHP SG13G2 single-port macros), handing its estimate to the carrier loop.
- Third-order carrier PLL on a 40-bit NCO with dumps of 2^d samples (d from 3 to 13), a sine detector normalized by the carrier
  amplitude, a pull-in and a tracking coefficient set, a coherent lock detector over at least 2^14 samples, a sideband
  false-lock detector at four programmable offsets, and Doppler and Doppler-rate readout.
- Downlink NCO at exactly M/N times the uplink NCO (M and N from 1 to 4095) by remainder arithmetic, with phase-continuous
  switching between coherent and non-coherent modes.
- Regenerative PN ranging: a carrier-aided second-order code DLL with band-limited replica edges, folding acquisition of up to six
  components of up to 64 chips, and chip regeneration with a fixed delay, gated by code lock.
- PM downlink of ranging and telemetry (direct or on a sine subcarrier) with 10-bit indices, a quarter-wave sin/cos table with
  interpolation and a registered 14-bit DAC word.
- APB4 register file with shadow, committed and active copies of every unit's settings, sticky flags and a level interrupt, and a
  C header in `sw/include/rbx_regs.h`.

The builds are the regenerative transponder (`BUILD=0`), the transparent-ranging transponder (`BUILD=1`) and the command
receiver (`BUILD=2`). The telecommand demodulator, the measurement latch and the transparent turnaround filter are not built
yet, so the telecommand outputs are held low and the transparent build carries no ranging. Everything that is not built yet,
and every failing test, is listed in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| target | required | measured | measured by |
|---|---|---|---|
| carrier phase-error RMS against linear PLL theory, 300 Hz and 3 kHz, loop SNR 10, 20 and 30 dB, 10 kHz/s ramp | within 10% | ratio 0.991 to 1.065 (4 s runs at 300 Hz, 1 s at 3 kHz, estimate spread 1.4% and 0.9%) | `make bench-cpll` |
| the same at short length | within 10% plus the stated margin | ratio 0.975 to 1.213 (0.2 s and 0.15 s, spread 6.4% and 2.3%) | `make test` (`cpll_pll_*`) |
| downlink SFDR at the DAC | at least 75 dBc | 106.9 to 108.3 dBc carrier only, 102.2 to 105.4 dBc with telemetry on a subcarrier | `make test` (`sfdr_carrier`, `sfdr_tm`) |
| downlink phase equal to M/N times uplink phase | exact | no failure of the bound checker, which tests the relation in integer arithmetic on every coherent clock | `make test` (`lock_track_*`, `coh_switch`) |
| mean turnaround delay, Doppler -200 to +200 kHz at 2 Mchip/s and 0.1 to 2 Mchip/s at zero Doppler | within 2 ns of the nominal 150 clocks | 149.97 to 150.06 clocks (at most 0.97 ns off), 1.66 ns range over eight arrival phases in one sample | `make test` (`rng_delay_*`, `rng_phase_sweep`) |
| DLL code jitter at 50 dBHz | within 15% of theory | ratio 1.018 to 1.028 (170 M to 775 M clocks, 95% interval 1.1% to 1.6%) | `make -C dv/bench/rdll full` |
| the same at short length | within 15% | ratio 0.982 and 1.038 (10 M clocks, interval 8.4% and 6.3%) | `make test` (`rdll_jitter_q`, `rdll_jitter_h`) |

The DLL jitter is measured on a bench of the DLL and regeneration, not yet at the top level, and the telecommand loss target
waits for the telecommand demodulator.

## Using it

`make ci` is the test command. It runs lint (Verilator and slang on each of the three builds), elaboration of each build by the synthesis lint
with the chip rules, every self-checking test in `dv/tests/tests.list` in the simulator and in Verilator (the top-level ranging tests in the
simulator only) from a random start
state, the mutants of `dv/mutants/mutants.tsv`, and the model cross-check, and ends with a line `N passed, M failed`.
`.ci/run` installs what CI needs and calls it. `make help` lists the other targets. The tools, their versions and which one
runs each step are in [tools/README.rst](tools/README.rst).

| folder | contents |
|---|---|
| `rtl/` | the RTL, include files in `rtl/include/`, file lists `rbx_regen.f`, `rbx_transp.f` and `rbx_cmdrx.f` (built from `rbx_core.f`, `rbx_downlink.f` and `rbx_ranging.f`), `rbx_ram_models.f` (SRAM simulation models) |
| `dv/` | unit and top-level testbenches, bound checkers, the uplink generator, the reference model, the NumPy model, benches and mutants |
| `doc/` | the [interface specification](doc/interface.rst), [numerics and error budget](doc/numerics.rst), [verification plan](doc/verification.rst), [design review](doc/design_review.rst) and [known issues](doc/known_issues.rst) |
| `syn/` | timing constraints |
| `sw/include/` | C register header |
