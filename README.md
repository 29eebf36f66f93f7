# Gigue-DFE

Gigue-DFE is the receive digital front end of a four-chain 802.11ax access
point. It takes 12-bit I/Q from four 320 Msps ADCs, channelizes the 160 MHz
band into 160, 80, 40 and 20 MHz legs and runs the AGC that drives the RFIC
gain. It detects and classifies OFDM and DSSS packets, runs the receive state
machine, reports CCA for every 20 MHz subchannel and rx_start and rx_end to
the MAC, and delivers five AXI4-Stream sample streams to the demodulators.
The design is Verilog-2005 with bound SystemVerilog checkers and targets
ASAP7 at 320 MHz, one complex sample per chain per cycle, with APB4 on the
same clock.

Release 1.0 is the RTL of commit b35c547, and this revision adds to it the
receive-path changes of note 1. The `VERSION` register reads 0x00010000. The
known issues are listed in `doc/known_issues.rst`, among them ED changes
inside the hysteresis in 2 of 68 CCA holds, and primary PPDUs that start
while a neighbour's acquisition is under way and lock after 4.8 us or not at
all (6 of 14 cases of `top-recv-nbr-lead`).

```
 ADC x4 --> gdf_adc x4 --> gdf_chz data tree (A 320>160, B >80, C >40, D >20 x2)
                 |            |  fs/4 rotations, delay to L, theta, 5 FIFOs
                 |            +--> p20  s20  p40  p80  w160  (AXI4-Stream, tuser tags)
                 |            |
                 |            +--> measurement filter bank, 8 x 20 MHz legs per chain
                 |                      |
                 +-- clips, samples --> gdf_pwr --> gdf_evt --+
                                        gdf_ofd -------------+--> gdf_fsm <-- demodulator feedback
                                        gdf_dss -------------+      |   |
                                                    gdf_cca <-------+   +--> rx_start, rx_end
                                                    gdf_gcl <-----------+--> RFIC gain x4, theta
                                                    gdf_csr (APB4, shadow copies, counters)
```

## Features

- Four chains at 320 Msps, one sample per chain per cycle, no stall but the
  stream `tready`.
- Linear-phase polyphase half-band data tree with exact fs/4 rotations for every width
  (20, 40, 80, 160 MHz) and primary index.
- Critically sampled polyphase filter bank per chain (192-tap prototype,
  16 branches, 16-point DFT, half-subchannel rotation) for all eight 20 MHz measurement legs, 0.405 us
  from the ADC.
- One latency L (1216 cycles, 3.8 us) on every leg. `tuser` carries the ADC
  timestamp, the reception number, the start, relock, gap and abort tags and
  the OFDM and DSSS enables. 16-beat FIFOs with sticky tags.
- Sliding-window power in 0.25 dB, per chain and combined, antenna-referred,
  with a long CCA window stored at the gain of capture.
- Saturation, absolute detect, relative rise, neighbour blocking, and loss
  judged on the primary power less its component at the ADC's zero frequency,
  so that no DC offset holds off the end of a reception.
- L-STF delay-and-correlate and template detector and Barker-11 detector, each
  on one shared multiplier per chain.
- Four coarse gain steps, fine gain and the settle-and-track digital loop of
  "Adaptive automatic gain control for OFDM receivers" (section 3.3) with its
  settled flag, digital relock on HT, VHT and HE STFs, and an RFIC sequencer
  with settle timing.
- Receive state machine with greenfield, RIFS, OBSS-PD early termination,
  IGNORE, watchdogs, loss and timeouts, and rx-open and stream-open bits.
- Per-20 MHz ED bitmap with hysteresis, preamble CCA, secondary 20/40/80 CCA.
- APB4 registers with program and active copies swapped at idle, 37 counters
  and a C header (`sw/gdf_regs.h`).

## Build and test

We use Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys,
Python 3 with NumPy and SciPy, and a C++17 compiler. CI runs

```
make ci
```

which ends in one line `N passed, N failed` and covers the targets below.
`make` alone runs lint, elab and test.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the four-chain and one-chain builds (every waiver has its reason in the source), then `make format` against `verible-verilog-format` |
| `make elab` | Yosys `read_slang` of both builds, `check -assert`, no latch |
| `make formal` | the ten SymbiYosys proofs of `doc/verification_formal.rst` (`formal-<job>` for one) |
| `make test` | every unit and top-level test, after building them |
| `make coverage` | line and branch coverage of `rtl/gdf.f` over `dv/coverage/tests.list`, and the cover points (`doc/verification_coverage.rst`) |
| `make mutants` | the 32 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy |

Every top-level test runs the reference model beside the design and fails on
any divergence of a stream beat, RFIC write, MAC or CCA output or APB read
("Top-level verification", section "Reference model and scoreboard").

`make ci` runs on `JOBS` workers (`nproc` unless set) in two stages. The
first runs `dv/ci_checks.list`: the coverage run, which gives the result of
the 198 tests of the coverage set, the builds of the other tests, elab, the
proofs and lint. The second runs the remaining tests and the mutants, the
sharded runs first. `.ci/run` installs NumPy, SciPy and ccache and checks the
tools before it. A test listed in `dv/known_failures.txt` is reported apart
and not counted as failed only when every failure line of its log matches the
pattern of its line there. Any other failure, a time-out or a crash counts.

Outside CI are the 1,000-packet runs `make top-lock-full`, `-40`, `-80`,
`-160` (`LOCK_SEED` picks the seeds) and `make top-detect-full`, whose CI
shards `top-lock` (120 packets), `top-lock-40`, `-80`, `-160` (48 each) and
`top-detect` (100) run with the scoreboard on. Also outside CI are the long
runs of "Top-level verification", section "Targeted runs outside CI", and the
synthesis, netlist check and layout targets of the synthesis and timing notes
(`doc/timing.rst`): `make synth`, `make synth-unit-<unit>`, `make gate` and
`make pnr`.

`make pnr` lays out the one-chain build unit by unit, from the one config and
SDC of synthesis, because the one-chain top is 662,259 cells (RTL 9248615)
and about 60,000 cells take 18 GB of our 24 GB. No size was reduced. These go
whole: `gdf_gcl`, `gdf_cca`, `gdf_adc`, `gdf_csr`, `gdf_evt`, `gdf_fsm`,
`gdf_reset_sync`, the power unit (56,542 cells and 11 RAM macros at RTL
9248615), the OFDM detector (45,365) and the DSSS detector (24,873). One chain of the
channelizer (about 561,000 cells) goes as its 15 modules that hold logic,
each below 60,000 cells. Their cells and slacks are in the timing notes,
section "Channelizer units", and the state of every layout in section
"Layout".

## Measured results

Each figure names the make target or test that measured it, and the RTL
commit where it was not measured on this revision. Targets are the
requirements' figures. Lock times in brackets are the median, the 99th
percentile and the maximum.

| figure | measured | target | measured by |
|---|---|---|---|
| OFDM lock within 4.8 us, 20 MHz, 1,000 packets at -82 to -10 dBm, four chains, multipath, CFO, AWGN | 99.6% (3.94, 4.51, 5.40 us, scoreboard on) on seed 1000, RTL 9248615, the same as on RTL 410b72e and 0a72ef7. Seeds 5000 and 6000 gave 99.6% (3.92, 4.54, 5.13 us) and 99.5% (3.90, 4.53, 5.17 us) on RTL 6204321, not repeated | at least 99% | `make top-lock-full` (`LOCK_SEED` 1000, 5000, 6000) |
| the same at 40 MHz, -82 to -10 dBm total, primary and PPDU width (20 or 40 MHz) drawn | 99.7% (3.93, 4.49, 4.88 us, scoreboard on) on seed 1000, RTL 0a72ef7. 99.5% (3.92, 4.57, 5.27 us) on 5000 and 99.5% (3.94, 4.53, 5.30 us) on 6000, RTL 8dc4ec3, scoreboard off | at least 99% | `make top-lock-full-40` |
| the same at 80 MHz, PPDU width 20 to 80 MHz | 99.6% (3.93, 4.55, 5.19 us, scoreboard on) on seed 1000, RTL 0a72ef7, and 99.8% (3.84, 4.53, 5.04 us, scoreboard off) on 5000, RTL 8dc4ec3. Seed 6000 gave 99.8% (3.84, 4.50, 5.60 us), RTL 5c40962, not repeated | at least 99% | `make top-lock-full-80` |
| the same at 160 MHz, PPDU width 20 to 160 MHz | 99.8% (3.95, 4.52, 4.91 us, scoreboard on) on seed 1000, RTL 0a72ef7, and 99.8% (3.92, 4.52, 5.18 us, scoreboard off) on 5000, RTL 8dc4ec3. Seed 6000 gave 99.4% (median 3.95, 99th percentile 4.55 us, one -80.4 dBm 160 MHz PPDU not locked), RTL 5c40962, not repeated | at least 99% | `make top-lock-full-160` |
| lock at -10 and +5 dBm total, 40, 80, 160 MHz, 10 packets each | 10 of 10 within 4.8 us in every run, seed 1000 on RTL 0a72ef7, seeds 5000 and 6000 on RTL 8dc4ec3. Max at -10 / +5 dBm: 40 MHz 4.08 / 4.39, 4.47 / 4.43, 4.16 / 4.47 us on seeds 1000, 5000, 6000, 80 MHz 4.46 / 4.44, 4.46 / 4.35 us and 160 MHz 4.49 / 4.47, 4.47 / 4.46 us on seeds 1000, 5000 | 4.8 us | `make top-lock-full-40`, `-80`, `-160` |
| lock at -10 and +5 dBm, 20 MHz, 10 packets each | max 4.14 / 4.58 us on seed 1000 (10 of 10 within 4.8 us), RTL 9248615, other seeds not repeated | 4.8 us | `make top-lock-full` |
| lock at -10 and +5 dBm, four packets each from reset | max 4.10 / 4.43 us, RTL 0a72ef7 | 4.8 us | `top-dir-lock-extremes` |
| OFDM lock with `RFIC.SETTLE` 0, 64, 192, 256, 640, 1023 at -82 and -50 dBm per 20 MHz and -10 dBm in all, every width | 72 of 72 met. 53 locked and received (max 6.27 us, 20 MHz at 1023 and -82 dBm), 8 not received past the deadline (LOCK_LATE), 8 given up by the watchdog without a detection, 3 lost with SIG_FAIL after a lock too late for the demodulator (1023 at -82 dBm, 40 to 160 MHz). LISTEN 7.24 to 8.53 us after the packet end, 0 divergences, RTL 0a72ef7 | min(4.8 us + k x (`SETTLE` - 64) cycles, 6.4 us) for k gain writes, deadline 6.4 us from the acquisition start, LISTEN within 8.81 us at 1023 | `top-lock-settle-20` to `-160` |
| strong 160 MHz PPDU (-1 dBm in all), the same settle counts | locked at 3.43, 4.80, 6.00 and 6.12 us at 0, 64, 192 and 256, given up by the watchdog without a detection at 640 and 1023, RTL 0a72ef7 | min(6.3 us + k x (`SETTLE` - 64) cycles, 6.4 us), the same deadline | `top-lock-settle-strong-160` |
| post-lock ADC RMS within 1.5 dB of TA, 20 MHz | none of 1,010 outside on seed 1000 (max 1.29 dB), RTL 9248615. None of 1,010 on 5000 and 6000 (max 1.40, 1.20 dB), RTL 6204321. None of 110 in the CI shards (max 1.10 dB), RTL 0a72ef7 | every packet | `make top-lock-full`, `top-lock` |
| post-lock ADC RMS within 1.5 dB of TA, 40, 80, 160 MHz | none of 1,010 outside, seed 1000 on RTL 0a72ef7 and the others on RTL 8dc4ec3, at 40 MHz on seeds 1000, 5000, 6000 (max 1.19, 1.39, 1.20 dB), 80 MHz on 1000, 5000 (1.08, 1.26 dB), 160 MHz on 1000, 5000 (1.11, 1.21 dB). Seed 6000 at 80 and 160 MHz only on RTL 5c40962, before the acquisition (2 to 7 outside a run). None of 132 in the CI shards (44 a width, max 0.86, 0.82, 0.81 dB), RTL 0a72ef7 | every packet | `make top-lock-full-40`, `-80`, `-160`, `top-lock-40`, `-80`, `-160` |
| 160 MHz PPDU at -10 dBm in every 20 MHz part (-1 dBm total), from reset, primaries 0, 3, 7 | locked at 4.56, 4.83, 4.49 us, RTL 0a72ef7 | 6.3 us at the reset settle count | `top-lock-strong-160` |
| DSSS lock from SYNC start, 2.4 GHz | max 9.38 us (6 packets), RTL 0a72ef7 | 23 us | `top-dsss` |
| RIFS PPDU 2 us after another, within `RANGE` (6 to 9 dB weaker or stronger and within 4 dB), 13 pairs | taken from RIFS to FINE, received, locked 2.81 to 4.30 us after its start, RTL 410b72e | 4.8 us | `top-recv-rifs-lock` |
| LISTEN after a strong PPDU cut short, loss with the DC loop on, RFIC offsets stepped at every gain write and none | rx_end LOSS on every PPDU, LISTEN by the bound on all 34 with the DC loop on and all 6 with it off (RX_STATUS read in the bound cycle, at least 1,837 cycles after *e*) | *e* + 1,860, the interface specification's bound at reset, with the DC loop on or off | `top-recv-dc-cut-short`, `-dc-off`, `-steps`, `-steps-whole`, `-chains` |
| loss and IGNORE after a DC acquisition on packet samples: a DSSS PPDU cut in DSSS_SFD or DSSS_HDR, a dropout in the data, a -90 dBm tone near the carrier after the energy, an IGNORE after an acquisition across the L-STF end, a 5 GHz DSSS PPDU | every case by its bound, 0 divergences: LISTEN at *e* + 1,746 to 1,808 after a cut, IGNORE left at *e* + 1,662 to 1,715 and LISTEN by *e* + 1,783 after an IGNORE, loss at the dropout with LISTEN by *e* + 2,549 at `LOSS_HOLD` 2,020 | *e* + 1,860 (LISTEN) and *e* + 1,792 (IGNORE) at reset | `top-recv-dc-loss-dsss`, `-dropout`, `-tone`, `-tone-sweep`, `top-recv-dc-ignore-enable`, `-ltf`, `-dsss-5g` |
| the LISTEN and IGNORE bounds over widths, levels, chains, offsets and cut points with the DC loop on and off | 151 of 176 cases judged, every one by its bound, the least slack 0 cycles (4 cases), 25 after PPDUs of -20.7 to -15.1 dBm not judged because their ADC words after *e* read above the loss level. Of 48 cuts around the last DC load, 29 judged, all by the bound | the bounds of the interface specification | `top-recv-loss-dc-sweep`, `top-recv-loss-dc-late-load` |
| primary PPDU after a saturating neighbour 3 to 7 dB stronger, 100 to 250 cycles ahead, 40 and 80 MHz | 37 of 37 locked within 4.8 us and received (at most 3.86 us), RTL 410b72e | 4.8 us | `top-recv-nbr-after-sat`, `-sweep` |
| OFDM and DSSS detected and typed at 10 dB SNR | 1,000 of 1,000 on seed 2000 and 100 of 100 in the CI shards, RTL 0a72ef7 | at least 99% | `make top-detect-full`, `top-detect` |
| the same with one active chain | 99 of 100 (one OFDM packet at -85 dBm missed), RTL 0a72ef7 | at least 99% | `top-detect-mask1` |
| false triggers on noise, 3.2 million cycles | 0, RTL 0a72ef7 | at most 5 | `top-noise` |
| the same with `CHAIN_MASK` 0x1, with 0x3, and at 160 MHz | 0, 0, 0, RTL 0a72ef7 | at most 5 | `top-noise-mask1`, `top-noise-mask3`, `top-noise-160` |
| weak legacy PPDU at -90 and -86 dBm, reset thresholds | both taken by the relative rise as the rules give from the model's readings (highest -89.5 dBm, under `DET_THRESH`), locked at 4.62 and 3.67 us and received, RTL 0a72ef7 | leave LISTEN exactly when a rule holds | `top-dir-range-90`, `top-dir-range-86` |
| lock at +10 dBm, four packets from reset | coarse steps 1, 2, 3 in order at 0.02, 0.34 and 0.66 us, locked at 3.22 to 3.26 us, RTL 0a72ef7 | 6.3 us (strong-signal bound) | `top-dir-range-plus10` |
| secondary ED across a coarse step of a primary packet, -70 dBm at lowered and -57 dBm at reset thresholds | ED bit and `cca_sec20_busy` unchanged through every step, RTL 0a72ef7 | no change | `top-dir-secondary-ed-step`, `-62` |
| every stream and measurement leg against the C++ model, every width and primary | 0 mismatches, RTL 0a72ef7 | exact | `chz-bitexact-bw20` to `-bw160` |
| data-leg error against a double-precision model of the shipped coefficients | -60.15 dBc worst (p80), w160 -66.2 dBc, RTL 0a72ef7 | at most -60 dBc | `chz-filters-data` |
| adjacent-channel rejection, data legs | at least 52.2 dB, RTL 0a72ef7 | at least 45 dB | `chz-filters-data` |
| measurement-leg rejection by power, of other subchannels of the channel and of filled 20 MHz slots outside it | 44.50 and 44.43 dB, RTL 0a72ef7 | at least 35 dB (interface specification, Measurement legs), the 45 dB of use case 4 being for the stream legs | `chz-filters-meas` |
| measurement-leg delay from the ADC, largest group delay over the L-STF band | 0.405 us (129.5 cycles), RTL 0a72ef7 | at most 0.6 us | `chz-meas-latency` |
| common latency L of every stream | 1216 cycles (3.8 us), every beat checked, RTL 0a72ef7 | | `chz_streams_timing` |
| CCA ED reaction to steps 1 dB past the thresholds and from -40 dBm to noise | 2.99, 2.79, 1.19, 3.49 us, RTL 0a72ef7 | one 4 us window | `top-dir-ed-reaction` |
| CCA ED reaction on all 18 widths and primaries to ED_THRESH + 1 dB, ED_THRESH - HYST - 1 dB, -40 dBm and noise | max 3.90, 3.28, 1.21, 3.57 us on the filter bank. 2 ED changes in the 68 steps held inside the hysteresis or below the threshold (known failure, spread of the 3 us reading), RTL 0a72ef7 | one 4 us window, no change | `top-cca-reaction` |
| CCA release after a reception, all 18 widths and primaries | max 3.21 us on the filter bank, RTL 0a72ef7 | one 4 us window | `top-cca-release` |
| CCA on an idle medium through the INIT write with SETTLE 1023, six rounds | idle 3.3 to 3.5 us after each PPDU, no busy cycle through the INIT write and its settle, RTL 0a72ef7 | CCA idle | `top-cca-settle-idle` |
| ED of a signal begun in the INIT settle at SETTLE 1023, ten rounds | set at most 4.17 us after the strobe, no idle cycle after any of the 10 arrivals, RTL 0a72ef7 | SETTLE + 326 cycles (4.22 us) | `top-cca-settle-arrival` |
| configuration sweep, 270 combinations of chain mask, band, width and primary, each with a swap, noise, a full-width PPDU and a secondary-only PPDU | 270 of 270 pass, no divergence from the model (filter bank), RTL 0a72ef7 | every allowed combination | `top-sweep` |
| the sweep with relock, interferers and 40 us of noise a combination | 270 of 270 pass, 4 DETECT or RISE and no lock in 3,975,750 cycles of noise after the flushes, RTL 8dc4ec3 | every allowed combination | `make top-sweep-full` |
| random test, 20 seeds of 80 packets with swaps, resets, ENABLE toggles and SIG failures | 15 of 20 seeds run on RTL 8dc4ec3 (9001 to 9011, 9017 to 9020), 14 passed. 9010 failed on the test's own clean-packet check (a drawn `tready` hold dropped the START beat), since fixed in the test. 9012 to 9016 not run | every seed | `make top-random-full` |
| neighbour guard, legacy packet at -82 to -20 dBm on every other subchannel, every primary at 40, 80, 160 MHz (490 packets) | no primary lock, PD, DETECT or RISE, every ED bit set where wanted, RTL 8dc4ec3 (16 dB margin) | no DETECT, RISE, PD or lock on the primary | `make top-neighbour-full` |
| neighbour with splatter at the 802.11 transmit mask, -62 to -20 dBm on every other subchannel, 40, 80, 160 MHz | no primary DETECT, RISE, PD or lock, primary 25.25 to 26.5 dB under an adjacent neighbour, 195,964 ED block comparisons against the rule on the model's long-window powers, 0 differ, RTL 0a72ef7 | no DETECT, RISE, PD or lock, ED as the splatter's own power | `top-dir-neighbour-mask-40`, `-80`, `-160` |
| 20, 40 and 80 MHz neighbour with splatter at the mask of its width, 1 ms at -55 dBm per 20 MHz next to the primary, 16 dB margin | no primary DETECT, RISE, PD or lock, primary 25.75 to 26.0, 23.0 and 21.5 dB under one 20 MHz part, 384,560 ED block comparisons, 0 differ, RTL 0a72ef7 | no DETECT, RISE, PD or lock | `top-dir-neighbour-wide-40`, `-80`, `-160` |
| the same at every primary of 40, 80, 160 MHz with every bordering 20, 40, 80 MHz neighbour (32 cases) | none reached the primary, 2,145,440 ED block comparisons, 0 differ, RTL 8dc4ec3 | no DETECT, RISE, PD or lock | `make top-neighbour-wide-full` |
| relock of VHT 40, HE-SU 80, VHT 160 and HT-MF 40 MHz at the 3.0 us decode latency, output RMS against TD | at most 0.31, 0.23, 0.34, 0.24 dB before the relock, 0.01 to 0.04 dB after, RTL 0a72ef7 | 1.5 dB | `top-dir-relock-40`, `-80`, `-160`, `-htmf` |
| end of IGNORE after the signal that caused it, 20 MHz, SIG failure at -60 to +5 dBm, SIG timeout, watchdog, 5 GHz DSSS | 5.14 to 5.31 us after the signal end, RTL 0a72ef7 | 5.60 us (interface specification, at the reset values) | `top-ignore-strong`, `top-ignore-bound` |
| the same at 40, 80, 160 MHz, primary drawn, SIG failure at -60 and -20 dBm | 5.24 to 5.29, 5.19 to 5.29 and 5.29 us, RTL 0a72ef7 | 5.60 us | `top-ignore-bound-40`, `-80`, `-160` |
| lock and close events pending at once, RIFS burst of short packets | 10, locks 288 cycles apart, every reception with START and tlast or shown lost whole by RX_NUM, no divergence, RTL 0a72ef7 | | `top-evq-burst` |
| merged reception tags, four merge cases (stream notes, Beat tags) | every case produced (3 of 3 in one `p20` window, the others on 5 of 5 streams), 10,263 beats checked, no divergence, RTL 0a72ef7 | the merged-tag rule of the specification | `top-dir-stream-merge` |
| settled before lock, no gain strobe inside a lock window | proved (k-induction), RTL 0a72ef7 | | `make formal` (`agc_lock`) |
| return to INIT or IGNORE after loss, INIT from IGNORE in the next cycle | the bound proved (k-induction), RTL 0a72ef7 | | `make formal` (`fsm_loss`) |
| event queue never full at a push, any detector timing | proved (pdr), RTL 0a72ef7 | | `make formal` (`evq_bound`) |
| stream FIFO, stream tags and event queue lose, duplicate and reorder nothing | proved (pdr, k-induction), RTL 0a72ef7 | | `make formal` (`chz_fifo`, `chz_fifo16`, `chz_out`, `chz_evq`) |
| active copy changes only on a swap, a swap only when idle and drained | proved (k-induction, pdr), RTL 0a72ef7 | | `make formal` (`csr_swap`, `swap_idle`) |
| lock and close, rx_start and rx_end alternate | proved (pdr), RTL 0a72ef7 | | `make formal` (`fsm_pair`) |
| RAM wrapper macro mapping against the behavioural model, 13 shapes | no mismatch, in the `.ci/run` of code commit 1ddb238 | | `ram_map_*` (`make test`) |
| line and branch coverage, every unit at least 90% | 99.4% of lines, 97.9% of branches in the `.ci/run` of code commit 1ddb238 (least `gdf_chz`, 97.2% and 93.7%) | 90% | `make coverage` |
| cover points of the test plan | 243 of 270 hit, 27 excluded, none missed in the `.ci/run` of code commit 1ddb238 | every point | `make coverage` |
| mutants caught | 29 of 32 caught by a test, rows 18 and 43 proved equivalent by netlist identity and row 37 by eqy, none waived, in the `.ci/run` of code commit 1ddb238 | every row, at most two waived | `make mutants` |
| unit synthesis at 3125 ps, slow corner, before placement, one chain | every unit meets, least slack +1270.5 ps (`gdf_ofd`, RTL bac3677). The 15 channelizer units meet, least slack +1490.2 ps (`gdf_chz_meas_branch`), largest 58,799 cells (`gdf_chz_streams`), RTL 7683db2 | 3125 ps | `make synth-unit-<unit>` |
| full design synthesis, four chains | 2,337,714 cells, 69 RAM macros, worst setup slack +1184.3 ps before placement (`gdf_ofd`, register to register, with the channelizer trees as timing models), RTL 9248615 (41 minutes with the report, on a loaded machine). RTL 410b72e gave +696.6 ps on a `gdf_pwr` path and RTL 0a72ef7 +1003.9 ps with that unit unchanged, so the mapping of that unit varies by about 300 ps between runs | at most 2.5 million cells, 3125 ps | `make synth`, `make synth-timing-hier`, `make synth-area` |
| one-chain synthesis and netlist check | 662,259 cells, 28 RAM macros, worst setup slack +1217.3 ps (`gdf_ofd`), RTL 9248615. `make gate` passes on it (39 minutes in Icarus on a loaded machine): reset values, every control output known in each of 4,100 cycles, APB, the swap after `COMMIT`, and beats on all five streams (p20 174, s20 174, p40 348, p80 696, w160 1392) at `TS` + L | 3125 ps | `make synth SYN_CHAINS=1`, `make gate` |
| unit layout at 3125 ps, one chain, slow and fast corners | 21 of 25 units meet with port delays from a reference flop's clock, each on RTL this revision holds: `gdf_adc`, `gdf_evt` and `gdf_pwr` laid out on RTL 9248615 (`gdf_pwr` 67,317 cells, +1012.1 ps setup at the slow corner, 19.5 GB, 114 minutes), `gdf_fsm`, `gdf_ofd` and `gdf_chz_meas_out` on RTL 410b72e, and `gdf_reset_sync`, `gdf_cca`, `gdf_gcl`, `gdf_csr`, `gdf_dss`, `gdf_chz_streams`, `gdf_chz_a_line`, `gdf_chz_d`, `gdf_chz_meas_seq`, `gdf_chz_b_seq`, `gdf_chz_meas_seg`, `gdf_chz_tree_rot`, `gdf_chz_a_out`, `gdf_chz_meas_rot`, `gdf_chz_a_sum1` on earlier RTL that they share with it: no DRC violation, every net routed where counted (not recorded for `gdf_csr`), least setup slack +689.0 ps (`gdf_chz_a_line`, slow), hold slack 0.0 ps on a feedthrough wire of `gdf_chz_streams` and at least +0.1 ps through logic (`gdf_fsm`, slow). Four channelizer units not run (timing notes, Layout). No ECO was used | no negative slack, no DRC violation | `make pnr-unit-<unit>`, `make pnr-report` |
| simulation rate of the four-chain top | 7,206 cycles/s with the scoreboard and 12,731 without, one back-to-back run on a machine loaded 12 to 20 (commit dc91f76) | | `make top-rate` |
| CI time on 8 cores (lint, elab, formal, builds, coverage, every test, the mutants) | 33 min 7 s and 12,370 CPU seconds on a clean clone with an empty HOME (code commit 1ddb238), 478 passed, 0 failed, 4 known failures, `mutants: 29 caught, 3 proved, 0 waived, 0 survived`, with a layout and two syntheses running on the machine. 15 min 48 s on an idle machine for code commit 2b65cd2 | about 30 minutes | `.ci/run` |
| CI time on 2 cores | about 103 minutes, estimated as half the 12,370 CPU seconds of the 8-core run of 1ddb238 (which shared the machine, so the estimate is high) | 120 minutes, the project's limit on 2 cores | `make ci` ("Coverage", section "CI time") |

Note 1: The release RTL is that of commit b35c547. RTL 9248615 is the RTL of
this revision. It differs from RTL 410b72e in the loss power of `gdf_pwr`
(judged by `gdf_evt` for loss), the quiet runs removed from `gdf_adc` and its
estimate subtracted rounded in place of with a carried fraction, and the
wiring of `gdf_top`. The acquisition, detection and gain rules are
unchanged, but the rounded subtraction moves the conditioned samples by less
than one LSB, so a figure of RTL 410b72e or earlier was not measured on this
revision unless its row says so. RTL
410b72e differs from the release in `gdf_adc`, `gdf_chz_out`, `gdf_evt`,
`gdf_fsm`, `gdf_gcl`, `gdf_ofd` and `gdf_top` (the receive-path rules of the
interface specification), and from RTL 0a72ef7 in the DC loop held under a
held gain, the plateau rule of `gdf_ofd`, the neighbour level of `gdf_evt`
and `gdf_fsm`, and the fine write at a RIFS match, so a figure of RTL 0a72ef7
was not measured on this revision. RTL 8b4ce31 differs from the release in one change
of the power unit (a settle end drops the short-window full flag for the
updates in flight, as a clear does), which acts only when `RFIC.SETTLE` is
shorter than the power pipeline, while the long runs use the reset count of
64. On seed 1000 the 40, 80 and 160 MHz runs lock the same packets late on
RTL 8b4ce31 and 0a72ef7. At 20 MHz two more packets lock after 4.8 us on
0a72ef7 (known issues).

## Known issues

`doc/known_issues.rst` is the one list of failing tests, missed targets,
weaknesses and features not yet built.
