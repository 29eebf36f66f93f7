# Gigue-DFE

Gigue-DFE is the receive digital front end of a four-chain 802.11ax access
point. It takes 12-bit I/Q from four 320 Msps ADCs, channelizes the 160 MHz band
into 160, 80, 40 and 20 MHz legs, runs the AGC that drives the RFIC gain,
detects and classifies OFDM and DSSS packets, runs the receive state machine,
reports CCA for every 20 MHz subchannel and rx_start/rx_end to the MAC, and
delivers five AXI4-Stream sample streams to the demodulators. It is written in
Verilog-2005 with bound SystemVerilog checkers and targets ASAP7 at 320 MHz,
one complex sample per chain per cycle, with APB4 on the same clock.

This is release 1.0, and the `VERSION` register reads 0x00010000. The
measured results below are those of this release, except where a row names
an earlier RTL commit, and the known issues list what is not met.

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

- Four chains at 320 Msps, one sample per chain per cycle, no stall anywhere
  but the stream `tready`.
- Linear-phase polyphase half-band data tree with exact fs/4 rotations for
  every width (20, 40, 80, 160 MHz) and primary index.
- A critically sampled polyphase filter bank per chain (192-tap prototype,
  16 branches, 16-point DFT, half-subchannel rotation) for all eight 20 MHz
  measurement legs, 0.405 us from the ADC.
- One common latency L (1216 cycles, 3.8 us) on every leg, so theta, tags and
  demodulator enables line up on every stream. `tuser` carries the ADC
  timestamp, the reception number, start, relock, gap and abort tags, and the
  OFDM and DSSS enable bits. 16-beat FIFOs with sticky tags.
- Sliding-window power in 0.25 dB, per chain and chain-combined,
  antenna-referred, with a long CCA window stored at the gain of capture.
- Saturation, absolute detect, relative rise, loss and neighbour blocking.
- L-STF delay-and-correlate plus template detector and Barker-11 detector,
  each on one shared multiplier per chain.
- Four coarse gain steps, fine gain, the settle-and-track digital loop of
  "Adaptive automatic gain control for OFDM receivers" (section 3.3) with its
  settled flag, digital relock on HT, VHT and HE STFs, RFIC sequencer with
  settle timing.
- Receive state machine with greenfield, RIFS, OBSS-PD early termination,
  IGNORE, watchdogs, loss and timeouts, rx-open and stream-open bits.
- Per-20 MHz ED bitmap with hysteresis, preamble CCA, secondary 20/40/80 CCA.
- APB4 registers with program and active copies swapped at idle, 37 counters,
  and a C header (`sw/gdf_regs.h`).

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys, Python 3 with NumPy and SciPy, and a C++17 compiler. The CI command is

```
make ci
```

which runs, in one summary ending with `N passed, N failed`:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the four-chain and the one-chain build, every waiver in the source with its reason, then `make format`: every file of `rtl/`, `syn/units/` and `dv/sva/` exactly as `verible-verilog-format` writes it |
| `make elab` | Yosys `read_slang` of both builds, then `check -assert` and no latch |
| `make formal` | the ten SymbiYosys proofs of `doc/verification_formal.rst`, each also a CI entry of its own (`formal-<job>`) |
| `make test` | every unit and top-level test (builds first) |
| `make coverage` | Verilator line and branch coverage of `rtl/gdf.f` over the unit and top-level tests of `dv/coverage/tests.list`, with the cover points of `dv/sva/gdf_cover.sv`, see `doc/verification_coverage.rst` |
| `make mutants` | the thirty deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy |

Every top-level test runs the whole-block reference model beside the design
and compares every stream beat, RFIC write, MAC and CCA output and APB read
in every cycle (see "Top-level verification", section "Reference model and
scoreboard"). A divergence fails the test.

The top-level suite also sweeps the 270 allowed combinations of chain mask,
band, width and primary (`top-sweep`), measures the CCA reaction and release
on every width and primary, and runs a random test on three seeds. The long
runs outside CI are listed in "Top-level verification", section "Targeted
runs outside CI".

Synthesis, timing and the netlist check run outside CI: `make synth` (four
chains, timed with the channelizer trees as timing models), `make
synth-unit-<unit>`, `make gate` and `make gate-short` on the one-chain netlist
of `make synth SYN_CHAINS=1`, and `make synth-frontend-check`. The synthesis
and timing notes (`doc/timing.rst`) give their figures.

`make pnr` lays out the one-chain build with the shared control unit by unit,
from the one config and SDC of synthesis (`make pnr-unit-<unit>` for one
unit). The one-chain top is 672,702 cells (RTL 8dc4ec3), and about 60,000 cells take 18 GB
of the 24 GB on our machines, so the top is not laid out whole. These units
go whole, each far below that size: `gdf_gcl`, `gdf_cca`, `gdf_adc`,
`gdf_csr`, `gdf_evt`, `gdf_fsm` and `gdf_reset_sync`. One chain of the
channelizer is about 561,000 cells, so it goes as the 15 units below, every
module of it that holds logic, each below 60,000 cells in its own synthesis
run (`make synth-unit-<unit>`, RTL commit 7683db2, slack at 3125 ps at the
slow corner). A unit named in `syn/units` is a wrapper holding one instance
with the parameters of the one-chain build. The power unit (50,252 cells and
11 RAM macros at one chain), the OFDM detector (45,365) and the DSSS detector
(24,873) go whole. The port delays of every unit are taken from the clock
of one of its own flops, because the unit that drives it sits on the same
clock tree (timing notes, section "Port budgets and reset"). The last column
gives the layout of each channelizer unit on this revision, and the timing
notes (section "Layout") give the figures of every unit.

| unit | instances a chain | cells | worst slack (ps) | layout at RTL 8dc4ec3 |
|---|---|---|---|---|
| `gdf_chz_a_line` (`syn/units`) | 2 | 31,485 | +2249.5 | not run |
| `gdf_chz_a_sum0` (`syn/units`) | 2 | 37,399 | +1737.1 | not run |
| `gdf_chz_a_sum1` (`syn/units`) | 2 | 23,600 | +1847.5 | meets |
| `gdf_chz_a_out` (`syn/units`) | 1 | 1,683 | +2220.3 | meets |
| `gdf_chz_b_seq` (`syn/units`) | 1 | 48 | +2333.8 | meets |
| `gdf_chz_b_rail` (`syn/units`) | 2 | 54,676 | +1751.7 | not run |
| `gdf_chz_c` (`syn/units`) | 1 | 44,751 | +2101.5 | not run |
| `gdf_chz_d` (`syn/units`) | 2 | 31,741 | +2121.8 | not run |
| `gdf_chz_tree_rot` | 1 | 1,319 | +1527.7 | meets |
| `gdf_chz_meas_seq` | 1 | 40 | +1845.1 | meets |
| `gdf_chz_meas_rot` | 1 | 8,522 | +1875.8 | meets |
| `gdf_chz_meas_seg` | 12 | 1,294 | +2363.9 | meets |
| `gdf_chz_meas_branch` | 1 | 39,338 | +1490.2 | not run |
| `gdf_chz_meas_out` (`syn/units`) | 1 | 33,575 | +1545.6 | not run |
| `gdf_chz_streams` | 1 | 58,799 | +1785.4 | not run |

No size was reduced. A leaf mapped alone comes out larger than its stage
mapped whole (stage A 186,651 cells in parts against 140,490), so the
four-chain `make synth` maps each data-tree stage as one module (timing
notes, Full design and Channelizer units).
`make pnr-report` writes the table of the runs, which the timing notes give.

Tests that fail and are kept are listed with a reason in
`dv/known_failures.txt`; the runner reports them apart and does not count them
as failed. `doc/known_issues.rst` is the one list of failing tests, missed
targets and features not yet built.

### CI stages

`make ci` runs on `JOBS` workers (`nproc` unless set), and `.ci/run` calls it
after installing NumPy, SciPy and ccache and checking the tools. It has two
stages:

1. The checks of `dv/ci_checks.list`, the coverage run first: the coverage
   run, the ordinary builds that the remaining tests need (`tb-top` and the
   benches of `chz`, `chz_tree`, `pwr_model` and `ram_map`), elab, the ten
   proofs and lint.
2. Every test without a result from stage 1 and the thirty mutants, the
   sharded runs (`top-lock`, `top-detect`, `top-noise`, `top-sweep`) first.

The 198 tests of the coverage set run once, in the coverage build, and that
run gives their pass or fail (see "Coverage", section "Use in CI"). A sharded
run keeps to `JOBS` processes, and the runner prints the wall and CPU seconds
of every check. Every Verilator build compiles through ccache when it is
installed (`build/ccache`, base directory the tree, so a mutant copy under
`build/mutants/` hits on the testbench, model and runtime objects).
`top-lock` and `top-detect` run 100 packets in CI with the scoreboard on, and
`top-noise` and `top-sweep` keep their 3.2 million cycles and 270
combinations, because those counts are the figures they check. The CI time by
part is in "Coverage", section "CI time".

## Measured results

Each figure names the make target or test that measured it, and the RTL
commit where it was not measured on this revision. Targets are the
requirements' figures.

| figure | measured | target | measured by |
|---|---|---|---|
| OFDM gain lock within 4.8 us at 20 MHz, 1,000 packets at -82 to -10 dBm, four chains, multipath, CFO, AWGN | 99.8% on seed 1000 (median 3.94 us, 99th percentile 4.49 us, max 5.40 us, scoreboard on), RTL commit 8dc4ec3; 99.6% on seed 5000 (median 3.92 us, 99th percentile 4.54 us, max 5.13 us) and 99.5% on seed 6000 (median 3.90 us, 99th percentile 4.53 us, max 5.17 us) on RTL commit 6204321, not repeated | at least 99% | `make top-lock-full` (`LOCK_SEED=1000`, `5000`, `6000`) |
| OFDM gain lock within 4.8 us at 40 MHz, 1,000 packets at -82 to -10 dBm total, primary and PPDU width (20 or 40 MHz) drawn, multipath, CFO, AWGN | 99.7% on seed 1000 (median 3.93 us, 99th percentile 4.50 us, max 4.88 us, scoreboard on), 99.5% on seed 5000 (median 3.92 us, 99th percentile 4.57 us, max 5.27 us) and 99.5% on seed 6000 (median 3.94 us, 99th percentile 4.53 us, max 5.30 us), RTL commit 8dc4ec3, scoreboard off on seeds 5000 and 6000 | at least 99% | `make top-lock-full-40` (`LOCK_SEED=1000`, `5000`, `6000`) |
| the same at 80 MHz, PPDU width 20 to 80 MHz | 99.6% on seed 1000 (median 3.94 us, 99th percentile 4.55 us, max 5.19 us, scoreboard on) and 99.8% on seed 5000 (median 3.84 us, 99th percentile 4.53 us, max 5.04 us), RTL commit 8dc4ec3, scoreboard off on seed 5000; 99.8% on seed 6000 (median 3.84 us, 99th percentile 4.50 us, max 5.60 us) on RTL commit 5c40962, not repeated | at least 99% | `make top-lock-full-80` (`LOCK_SEED=1000`, `5000`, `6000`) |
| the same at 160 MHz, PPDU width 20 to 160 MHz | 99.8% on seed 1000 (median 3.95 us, 99th percentile 4.54 us, max 4.91 us, scoreboard on) and 99.8% on seed 5000 (median 3.92 us, 99th percentile 4.52 us, max 5.18 us), RTL commit 8dc4ec3, scoreboard off on seed 5000; 99.4% on seed 6000 (median 3.95 us, 99th percentile 4.55 us, one -80.4 dBm 160 MHz PPDU not locked) on RTL commit 5c40962, not repeated | at least 99% | `make top-lock-full-160` (`LOCK_SEED=1000`, `5000`, `6000`) |
| lock at -10 dBm / +5 dBm total, 40, 80 and 160 MHz | 40 MHz: max 4.08 / 4.39 us on seed 1000, 4.47 / 4.43 us on seed 5000, 4.16 / 4.47 us on seed 6000; 80 MHz: max 4.46 / 4.44 us on seed 1000, 4.46 / 4.35 us on seed 5000; 160 MHz: max 4.49 / 4.47 us on seed 1000, 4.47 / 4.46 us on seed 5000 (10 of 10 within 4.8 us in each run), RTL commit 8dc4ec3 | 4.8 us | `make top-lock-full-40`, `-80`, `-160` |
| lock at -10 dBm / +5 dBm | max 4.14 / 4.58 us on seed 1000 (10 of 10 within 4.8 us), RTL commit 8dc4ec3; the other seeds not repeated | 4.8 us | `make top-lock-full` |
| lock at -10 dBm / +5 dBm, four packets each from reset | max 4.37 us / max 4.43 us | 4.8 us | `top-dir-lock-extremes` |
| OFDM lock with `RFIC.SETTLE` 0, 64, 192, 256, 640 and 1023 at -82 and -50 dBm per 20 MHz and -10 dBm in all, every width | 72 of 72 cases met: 53 locked within the limit with at least 1.6 us of L-STF left (max 6.26 us, at 1023 and -82 dBm), 16 not received past the deadline with LOCK_LATE, 3 locked too late for the demodulator and lost with SIG_FAIL (1023 and -82 dBm at 40 to 160 MHz), LISTEN at most 8.53 us after the packet end, 0 divergences | min(4.8 us + k x (`SETTLE` - 64) cycles, 6.4 us) for k gain writes, lock deadline 6.4 us from the acquisition start, LISTEN within 8.71 us at 1023 | `top-lock-settle-20` to `-160` |
| strong 160 MHz PPDU (-1 dBm in all), the same settle counts | locked at 3.43, 4.80 and 5.99 us at 0, 64 and 192; not received at 256, 640 and 1023 (LOCK_LATE) | min(6.3 us + k x (`SETTLE` - 64) cycles, 6.4 us), the same deadline | `top-lock-settle-strong-160` |
| post-lock ADC RMS within 1.5 dB of TA | none of 1,010 outside on seed 1000 (max 1.29 dB), RTL commit 8dc4ec3; seeds 5000 and 6000 on RTL commit 6204321: none of 1,010 outside (max 1.40 and 1.20 dB); none of 110 in the CI shards (max 1.13 dB) | every packet | `make top-lock-full`, `top-lock` |
| post-lock ADC RMS within 1.5 dB of TA, 40, 80 and 160 MHz | 40 MHz: none of 1,010 outside on seeds 1000, 5000 and 6000 (max 1.19, 1.39 and 1.20 dB); 80 MHz: none of 1,010 outside on seeds 1000 and 5000 (max 1.08, 1.26 dB); 160 MHz: none of 1,010 outside on seeds 1000 and 5000 (max 1.11, 1.21 dB), RTL commit 8dc4ec3, with the DC acquisition; seed 6000 at 80 and 160 MHz not repeated since RTL commit 5c40962, before the acquisition (2 to 7 outside a run then); none of 144 in the CI shards | every packet | `make top-lock-full-40`, `-80`, `-160`, `top-lock-40`, `-80`, `-160` |
| lock of a 160 MHz PPDU at -10 dBm in every 20 MHz part (-1 dBm total, above the range), from reset, primaries 0, 3, 7 | 4.56, 4.83 and 4.49 us, RTL commit 5c40962 | 6.3 us at the reset settle count | `top-lock-strong-160` |
| DSSS lock from SYNC start, 2.4 GHz | max 9.36 us | 23 us | `top-dsss` |
| OFDM and DSSS detected and typed at 10 dB SNR | 1,000 of 1,000 at RTL commit 5c40962; 100 of 100 in the CI shards | at least 99% | `make top-detect-full`, `top-detect` |
| false triggers on noise, 3.2 million cycles | 0 | at most 5 | `top-noise` |
| false triggers on noise with one active chain (`CHAIN_MASK` 0x1), 3.2 million cycles | 0 | at most 5 | `top-noise-mask1` |
| OFDM and DSSS detected and typed at 10 dB SNR with one active chain | 99 of 100 (one OFDM packet at -85 dBm missed) | at least 99% | `top-detect-mask1` |
| false triggers on noise with two active chains (`CHAIN_MASK` 0x3) and at 160 MHz, 3.2 million cycles each | 0 and 0 | at most 5 | `top-noise-mask3`, `top-noise-160` |
| weak legacy PPDU at -90 and -86 dBm, reset thresholds | both taken by the relative rise, as the rules give from the model's readings (highest -89.5 dBm, under `DET_THRESH`), locked at 4.37 and 3.67 us and received | leave LISTEN exactly when a rule holds | `top-dir-range-90`, `top-dir-range-86` |
| lock at +10 dBm, four packets from reset | coarse steps 1, 2, 3 in order on every chain, locked at 3.22 to 3.26 us | 6.3 us (strong-signal bound) | `top-dir-range-plus10` |
| secondary ED across a coarse step of a primary packet (-70 dBm secondary at lowered thresholds, -57 dBm at reset thresholds) | ED bit and `cca_sec20_busy` unchanged through every step | no change | `top-dir-secondary-ed-step`, `-62` |
| every stream and measurement leg against the C++ model, every width and primary | 0 mismatches | exact | `chz-bitexact-bw20` to `-bw160` |
| data-leg error against a double-precision model of the shipped coefficients | -60.15 dBc worst (p80), w160 -66.2 dBc | at most -60 dBc | `chz-filters-data` |
| adjacent-channel rejection, data legs | at least 52.2 dB | at least 45 dB | `chz-filters-data` |
| measurement-leg rejection by power, other subchannels of the channel / filled 20 MHz slots outside the channel | 44.50 dB / 44.43 dB | at least 35 dB, from the interface specification (Measurement legs); the 45 dB of use case 4 applies to the five stream legs | `chz-filters-meas` |
| measurement-leg delay from the ADC, largest group delay over the L-STF band | 0.405 us (129.5 cycles) | at most 0.6 us | `chz-meas-latency` |
| common latency L of every stream | 1216 cycles (3.8 us) | | `chz_streams_timing` |
| CCA ED reaction to steps 1 dB past the thresholds and from -40 dBm to noise | 2.94, 2.74, 0.54, 3.44 us | one 4 us window | `top-dir-ed-reaction` |
| CCA ED reaction on all 18 widths and primaries: steps to ED_THRESH + 1 dB, to ED_THRESH - HYST - 1 dB, to -40 dBm, to noise | max 3.90, 3.28, 1.21, 3.57 us on the filter bank, and 2 ED changes in 68 steps held inside the hysteresis or below the threshold (known failure, the spread of the 3 us reading) | one 4 us window, no change | `top-cca-reaction` |
| configuration sweep: 270 combinations of chain mask, band, width and primary, each with a swap, noise, a full-width PPDU with a power per subchannel and a secondary-only PPDU, against the model | 270 of 270 pass, 0 divergences from the model (filter bank) | every allowed combination | `top-sweep` |
| the configuration sweep with relock, interferers and 40 us of noise a combination | 270 of 270 pass, 4 DETECT or RISE and no lock in 3,975,750 cycles of noise after the flushes, RTL commit 8dc4ec3 | every allowed combination | `make top-sweep-full` |
| random test, 20 seeds of 80 packets with swaps, resets, ENABLE toggles and SIG failures | 15 of 20 seeds run on RTL commit 8dc4ec3 (9001 to 9011, 9017 to 9020): 14 passed; 9010 failed on the test's own clean-packet check (a drawn `tready` hold dropped the START beat), since fixed in the test; 9012 to 9016 not run | every seed | `make top-random-full` |
| CCA release after a reception, all 18 widths and primaries | max 3.21 us on the filter bank | one 4 us window | `top-cca-release` |
| neighbour guard: a legacy packet at -82 to -20 dBm on every other subchannel, every primary at 40, 80 and 160 MHz (490 packets) | no primary lock, PD, DETECT or RISE, every ED bit set where wanted, RTL commit 8dc4ec3 (16 dB margin) | no DETECT, RISE, PD or lock on the primary | `make top-neighbour-full` |
| neighbour with splatter at the 802.11 transmit spectrum mask, -62 to -20 dBm on every other subchannel at 40, 80 and 160 MHz | no primary DETECT, RISE, PD or lock; the primary reads 25.25 to 26.5 dB under an adjacent neighbour; ED bitmap against the rule on the model's long-window powers: 195,964 block comparisons, 0 differ | no DETECT, RISE, PD or lock; ED as the splatter's own power | `top-dir-neighbour-mask-40`, `-80`, `-160` |
| neighbour of 20, 40 and 80 MHz with splatter at the transmit mask of its width, 1 ms at -55 dBm per 20 MHz next to the primary, 16 dB margin | no primary DETECT, RISE, PD or lock; the primary reads 25.75 to 26.0, 23.0 and 21.5 dB under one 20 MHz part; ED bitmap against the rule on the model's long-window powers: 384,560 block comparisons, 0 differ | no DETECT, RISE, PD or lock | `top-dir-neighbour-wide-40`, `-80`, `-160` |
| the same at every primary of 40, 80 and 160 MHz with every bordering 20, 40 and 80 MHz neighbour (32 cases) | none reached the primary; 2,145,440 ED block comparisons, 0 differ, RTL commit 8dc4ec3 | no DETECT, RISE, PD or lock | `make top-neighbour-wide-full` |
| CCA on an idle medium through the INIT write with SETTLE 1023, six rounds | idle from 3.3 to 3.5 us after each PPDU, no busy cycle through the INIT write and its settle | CCA idle on an idle medium | `top-cca-settle-idle` |
| ED of a signal begun in the INIT settle at SETTLE 1023, ten rounds | set at most 4.17 us after the strobe; one block idle at -59 dBm after the fine settle (known failure) | SETTLE + 326 cycles (4.22 us) | `top-cca-settle-arrival` |
| relock of VHT 40, HE-SU 80, VHT 160 and HT-MF 40 MHz at the 3.0 us decode latency, output RMS against TD | at most 0.31, 0.23, 0.34 and 0.24 dB before the relock and 0.03 to 0.04 dB after it | 1.5 dB | `top-dir-relock-40`, `-80`, `-160`, `-htmf` |
| settled before lock, and no gain strobe inside a lock window | proved (k-induction) | | `make formal` (`agc_lock`) |
| return to INIT or IGNORE after loss, and INIT from IGNORE in the next cycle | proved within the stated bound | | `make formal` (`fsm_loss`) |
| event queue never full at a push, any detector timing | proved (pdr) | | `make formal` (`evq_bound`) |
| IGNORE over after the signal that caused it ends, SIG failure at -60 to +5 dBm, SIG timeout, watchdog, 5 GHz DSSS, 20 MHz | 5.15 to 5.31 us after the signal end, RTL commit 5c40962 | 5.49 us, the bound of the interface specification at the reset values | `top-ignore-strong`, `top-ignore-bound` |
| the same at 40, 80 and 160 MHz (SIG failure at -60 and -20 dBm, SIG timeout, watchdog, 5 GHz DSSS, primary drawn) | 5.25 to 5.30, 5.20 to 5.30 and 5.30 us after the signal end, RTL commit 5c40962 | 5.49 us | `top-ignore-bound-40`, `-80`, `-160` |
| lock and close events pending at once in the event queue, RIFS burst of short packets | 10, locks 288 cycles apart, every reception with START and tlast or shown lost whole by RX_NUM, no divergence | | `top-evq-burst` |
| merged reception tags: lock and close in one beat window, a reception dropped whole, a close and the next START on one beat, a close, a whole reception and the next START on one beat | every case produced (3 of 3 in one `p20` window, the others on 5 of 5 streams), 4,465 beats checked against the rule, no divergence | every beat as the merged-tag rule of the specification gives | `top-dir-stream-merge` |
| stream FIFO, stream tags and event queue: nothing lost, duplicated or reordered | proved (pdr, k-induction) | | `make formal` (`chz_fifo`, `chz_fifo16`, `chz_out`, `chz_evq`) |
| active copy changes only on a swap, a swap only when idle and drained | proved (k-induction, pdr) | | `make formal` (`csr_swap`, `swap_idle`) |
| lock and close, rx_start and rx_end alternate | proved (pdr) | | `make formal` (`fsm_pair`) |
| unit synthesis at 3125 ps, slow corner, before placement, one chain | every unit run meets, least slack +1270.5 ps (`gdf_ofd`, RTL commit bac3677); the 15 channelizer units meet, least slack +1490.2 ps (`gdf_chz_meas_branch`), largest 58,799 cells (`gdf_chz_streams`) at RTL commit 7683db2 | 3125 ps | `make synth-unit-<unit>`, see `doc/timing.rst` |
| unit layout at 3125 ps, one chain, slow and fast corners | 13 units with the port delays taken from a reference flop's clock, 12 of them on this revision (`gdf_reset_sync`, `gdf_cca`, `gdf_fsm`, `gdf_gcl`, `gdf_adc` and the channelizer units `gdf_chz_meas_seq`, `gdf_chz_b_seq`, `gdf_chz_meas_seg`, `gdf_chz_tree_rot`, `gdf_chz_a_out`, `gdf_chz_meas_rot`, `gdf_chz_a_sum1`) and `gdf_evt` on RTL commit 8dc4ec3: every net routed, no DRC violation, least setup slack +943.7 ps (`gdf_gcl`, slow), least hold slack +3.4 ps (`gdf_chz_a_sum1`, slow); `gdf_csr` and `gdf_dss` met on earlier RTL and port delays; `gdf_ofd` not finished (detailed routing); the power unit and eight channelizer units not laid out | no negative slack, no DRC violation | `make pnr-unit-<unit>`, `make pnr-report`, see `doc/timing.rst` |
| line and branch coverage of the design, every unit at least 90% | 99.3% of lines, 97.8% of branches in the last `.ci/run` (least: gdf_chz 97.2% of lines and 93.7% of branches) | 90% | `make coverage` |
| cover points of the test plan | 243 of 270 hit, 27 excluded, none missed in the last `.ci/run` | every point | `make coverage` |
| full design synthesis, four chains | 2,363,785 cells, 69 RAM macros, worst setup slack +844.0 ps before placement (RTL commit 9955895, each data-tree stage mapped as one module); 2,208,207 cells and +831.5 ps at 772431d before the channelizer split | at most 2.5 million cells, 3125 ps | `make synth`, `make synth-timing-hier`, `make synth-area` |
| one-chain design synthesis and netlist check | 672,702 cells, 28 RAM macros, worst setup slack +1223.7 ps (RTL 8dc4ec3); `make gate` passes on it: reset values, every control output known in each of 4,100 cycles, APB, the swap after `COMMIT`, and beats on all five streams (p20 174, s20 174, p40 348, p80 696, w160 1392) at `TS` + L | 3125 ps | `make synth SYN_CHAINS=1`, `make gate` |
| RAM wrapper macro mapping against the behavioural model, 13 shapes | no mismatch | | `ram_map_*` (`make test`) |
| mutants caught | 27 of 30 caught by a test, row 37 proved equivalent by eqy, rows 18 and 40 waived, in the last `.ci/run` | 30, at most two waived | `make mutants` |
| simulation rate of the full top, four chains | 7,206 cycles/s with the scoreboard and 12,731 without, in one back-to-back run on a machine loaded 12 to 20 (commit dc91f76) | | `make top-rate` |
| CI time (`.ci/run` on 8 cores: lint, elab, formal, builds, coverage, every test and the mutants) | 23 min 48 s and 8,183 CPU seconds on a clean clone with an empty HOME (code commit 0e582ea), 360 passed, 0 failed, 5 known failures, with a layout run and other work on the machine | about 30 minutes | `.ci/run` |
| CI time on 2 cores | about 68 minutes, estimated as half the 8,183 CPU seconds of the 8-core run above | 120 minutes, the project's limit on 2 cores | `make ci` stages, see "CI stages and time" |

The DSSS figure comes from the CI shards (6 packets). The 1,000-packet lock
and detection runs are `make top-lock-full`, `make top-lock-full-40`, `-80`
and `-160` and `make top-detect-full`, outside CI. The CI shards `top-lock`,
`top-lock-40`, `-80` and `-160` run 120 and 48 packets with the scoreboard on.


## Known issues

See `doc/known_issues.rst`.
