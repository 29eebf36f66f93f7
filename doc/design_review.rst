Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case.
The table keeps the case, its severity, the fix now in the design, and the test
or run in this repository that covers it. A second review of the plan added
the rows marked R2. The rows marked R3 come from a review of the
minimum-phase measurement tree, given only the requirements and the changed
notes. The review rebuilt the levels in SciPy from the band edges and tap
counts in the notes, so its figures are close to, but not taken from, the
shipped table.
The rows marked R4 come from a review of the later RTL changes: the
long-window drop span of the power unit, the time-shared detector chains, the
shared multiplier of the OFDM decision and the registered reset release. The
R4 cases were run on the top-level testbench where a row names a test.
The rows marked R5 come from a review of the measurement filter bank and the
units that depend on its timing, given the requirements and the changed
notes. Its figures come from Python on the shipped integer prototype.
The rows marked R6 come from checks of the lock bound at long settle counts
against the coarse-step schedule and of the CCA reading and neighbour guard.
The rows marked L come from failures of the long runs outside CI and of
tests kept as known failures, each reproduced on the testbench its row names.
The rows marked V are findings of the top-level verification runs, kept here
with their case and fix. The rows marked R7 come from a review of the lock
deadline, the DC acquisition, the neighbour guard and the CCA reading, given
the requirements and the changed notes. Its mask, CFO and reading figures come
from NumPy with an ideal leg edge and Gaussian OFDM-like signals.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 34 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - HT-MF or VHT packet: the last SIG report leaves the data tree and the
       decoder after the STF has started, so an analog relock lands in the LTF.
       HE-SU the same 4 us later.
     - high
     - Relock is digital. A 12 us relock history lets the STF be measured
       after the report arrives, and the new theta applies from the first LTF
       sample through the common latency. Analog gain is frozen for the whole
       lock window. A report later than the on-time limit is counted.
     - ``top-dir-relock-40``, ``top-dir-relock-80``, ``top-dir-relock-160``, ``top-dir-late-relock``, ``fsm_relock_htmf``, ``fsm_relock_vht``, ``fsm_relock_hesu``, ``fsm_relock_hemu``, ``gcl_relock``, proof ``agc_lock`` and the block checker ``no_strobe_in_window``
   * - 2
     - Legacy packet: the enable rises while the beat leaving p20 is still
       noise, and drops while the last 3.4 us of the packet are still in the
       tree.
     - high
     - Every leg is delayed to one latency L. The level enables are the state
       machine's enables delayed by L, and the tuser enable bits travel with
       the beats.
     - ``top-dir-enable-backpressure``, ``chz_streams_timing``, ``chz_streams_tags``, ``chz-bitexact-bw20`` to ``-bw160``
   * - 3
     - Other-color HE packet terminated early re-triggers absolute detect on
       the same PPDU. A +10 dBm burst saturates at step 3 forever. A 5 GHz DSSS
       signal loops and is counted many times.
     - high
     - Watchdog on every state between LISTEN and lock. IGNORE after early
       termination, SIG failure, timeouts and 5 GHz DSSS, with absolute detect
       off and exits on loss, PPDU end, maximum duration, saturation or rise.
       Saturation at step 3 goes on to FINE and is counted.
     - ``fsm_watchdog``, ``fsm_dsss_5g``, ``fsm_obss``, ``top-step3``, ``top-dsss-5g``, ``top-obss``, ``top-dir-obss``, ``top-sig-not-found``
   * - 4
     - DSSS packet whose SFD is missed leaves PD-CCA set. ENABLE = 0 in
       RX_HOLD leaves rx_start without rx_end. Loss before rx_start emits
       rx_end without rx_start.
     - high
     - An rx-open bit set at rx_start. Every exit with it set emits rx_end
       with a reason code, and every started stream reception gets an abort
       tag and tlast. PD-CCA clears on every entry to INIT or IGNORE and on
       disable.
     - ``fsm_loss``, ``fsm_disable``, ``fsm_sig_fail``, ``top-sfd-timeout``, ``top-hdr-timeout``, ``top-loss-before-start``, ``top-loss-after-start``, ``top-disable-hold``, block checkers ``end_after_start`` and ``start_when_closed``
   * - 5
     - The demodulator holds tready low for 0.5 us, the FIFO drops the start
       beat, and times counted from start are off. A late report of packet N
       is taken during packet N+1.
     - high
     - tuser carries a 24-bit ADC timestamp and a reception number. Reports
       echo both and mismatches are dropped and counted. FIFOs hold 16 beats.
       Tags and tlast are sticky across drops.
     - ``chz_streams_backpressure``, ``chz-bitexact-bw20`` to ``-bw160`` (forced drops of the start and tlast beats), ``top-overflow``, ``top-backpressure``, ``top-dir-stale-report``, ``top-dir-rifs`` (a late report during the next packet), ``fsm_stale``
   * - 6
     - VHT80 relock measured on the 80 MHz leg lowers the 80 leg by 6 dB (9 dB
       at 160).
     - medium
     - Relock uses the power per 20 MHz, Cd = P_bw - 10log10(BW/20), on the
       sum of the 20 MHz measurement legs.
     - ``top-dir-relock-40``, ``top-dir-relock-80``, ``top-dir-relock-160`` (output RMS against TD after relock), ``gcl_relock``, ``pwr_hist``
   * - 7
     - 40 MHz BSS with a -50 dBm OBSS packet only on the secondary: the
       measurement leg leaks it onto the primary and detect fires.
     - medium
     - Measurement tree at 35 dB, passband only the L-STF tones. Primary
       detection and lock are blocked while a neighbouring subchannel is
       stronger by more than a programmable margin (25 dB), held for 1.2 us.
       The minimum-phase legs reject a neighbour that fills its whole
       subchannel by at least 40 dB.
     - ``top-secondary-only``, ``top-dir-secondary-only``, ``top-dir-neighbour-40``, ``-80``, ``-160``, ``fsm_nbr_lock``, ``evt_detect``, ``chz-filters-meas``
   * - 8
     - Lock budget: saturation judged on the 0.8 us window and the digital
       loop without the tree delay put +5 dBm at 4.9 us or more.
     - high
     - COARSE uses its own 0.1 us clip window, windows restart when a settle
       ends, and the correlator runs through the fine write.
     - ``top-lock``, ``top-plus5``, ``top-dir-plus5``, ``top-dir-lock-extremes``, ``ofd_gain_down``, ``ofd_gain_up``, ``ofd_coarse_restart``
   * - 9
     - The correlators need about 21 (OFDM) and 22 (DSSS) operations per
       20 Msps sample against 16 cycles on one MAC.
     - high
     - Each chain engine keeps one multiplier time-shared over the 16 cycles
       of a sample. The OFDM template sum runs as one stepped complex tap with
       an accumulator, 16 steps a sample, and the Barker filter is updated in
       place by one adder per part in eight steps. The OFDM decision stages
       share one 24 by 18 bit multiplier. The OFDM chain's complex multiplier
       forms three real products, and the DSSS threshold product is
       accumulated a nibble a cycle.
     - ``ofd_full_rate``, ``dss_full_rate`` with the schedule checkers of ``gdf_ofd_sva``, ``gdf_dss_sva`` and ``gdf_ofd_chain_sva``, the product checkers of ``gdf_ofd_chain_sva`` and ``gdf_dss_sva`` and the sum checkers of ``gdf_ofd_chain_sva`` and ``gdf_dss_chain_sva``
   * - 10
     - CCA release from -40 dBm takes 4.4 us on a 4 us window, and a 30 dB
       coarse step moves a secondary's reading for 3.9 us.
     - high
     - Long-window blocks are stored antenna-referred with the rho at capture,
       settle blocks are dropped, and the ring is the window less the
       measurement latency.
     - ``pwr_ed_rho_step``, ``pwr_ed_react_up``, ``pwr_ed_react_down``, ``top-ed-steps``, ``top-dir-ed-reaction``
   * - 11
     - CI time: the acceptance runs are about 24 million cycles with 2,000
       multiplies per cycle.
     - medium
     - Runs are sharded across processes with fixed seeds and packets end soon
       after their SIG. The simulation rate is measured and CI is planned from
       it.
     - ``make top-rate`` and the CI time in the README
   * - 12
     - Primary moved from 0 to 3 at 80 MHz: the rise history still holds the
       old primary and fires at once, and hysteresis keeps a moved secondary
       busy.
     - medium
     - The swap clears the measurement tree, power rings and histories,
       correlators and hysteresis states. Detection stays off for the flush
       time and CCA reads busy until the long window refills.
     - ``top-primary-change``, ``top-dir-primary-swap``, ``cca_refill``, ``fsm_swap_coarse``, ``top-commit-mid-packet``
   * - R2-1
     - A new primary committed in mid-packet: the swap at about the end plus
       0.2 us changes the rotations under the last 3 us of the packet still in
       the data tree.
     - high
     - The swap also waits until the last reception's tlast has entered every
       stream FIFO (streams idle), so the old configuration applies up to
       tlast.
     - ``top-dir-primary-swap`` (beats up to tlast equal to a run without the commit), ``top-commit-mid-packet``, ``chz_streams_tags``
   * - R2-2
     - A reception that locks and then fails before rx_start (SIG not found,
       SIG, SFD or header timeout, loss) never gets abort or tlast, so the
       demodulator's stream packet stays open.
     - high
     - A stream-open bit set with the start tag. Every exit with it set sends
       abort and tlast. rx-open stays for rx_end only.
     - ``top-dir-sig-not-ok``, ``top-dir-sig-timeout``, ``top-dir-loss-before-sig``, ``fsm_sig_fail``, ``fsm_timeouts``
   * - R2-3
     - A 24 us ACK: the L-SIG report arrives after the packet has ended, so
       loss fires first, or RX_HOLD waits for an end in the past.
     - high
     - Loss is held off in OFDM_SIG for the report latency, an end already
       past gives rx_start then a normal rx_end at once, and tlast is placed
       by timestamp within L.
     - ``top-dir-late-ack``, ``top-short-ack``, ``fsm_short_ack``
   * - R2-4
     - OFDM detection at -10 dBm: blanking the windows that straddle the fine
       write delays detection to about 4.5 us, and a 0.4 us measurement tree
       is too short for 35 dB.
     - high
     - The correlator drops only the products that touch samples disturbed by
       the gain step (the span is computed from the tree's step response) and
       refers older samples to one gain. The measurement tree is budgeted at
       0.6 us and measures 0.592 us with minimum-phase levels.
     - ``top-dir-lock-extremes``, ``top-lock``, ``ofd_gain_down``, ``ofd_gain_up``, ``ofd_gain_down_mid``, ``ofd_gain_up_mid``, ``chz-meas-latency``
   * - R2-5
     - A level enable delayed by L falls before the demodulator takes the last
       beats held in a back-pressured FIFO.
     - medium
     - The OFDM and DSSS enables travel through each FIFO as tuser bits that
       qualify the beats. The level outputs are defined in ADC time plus L
       only.
     - ``top-dir-enable-backpressure``, ``chz_streams_tags``
   * - R2-6
     - 160 MHz HE relock: with unity-gain half-bands, Cd = P_bw - 9 dB and the
       +9 dB on w160 drive the leg 18 dB over target.
     - medium
     - The leg scale is fixed so that each half-band below w160 has a passband
       gain of 2. With that scale the +3 dB per doubling and Cd = P_bw -
       10log10(BW/20) bring the reported leg to its target, and the
       specification states the scale.
     - ``top-dir-relock-40``, ``top-dir-relock-80``, ``top-dir-relock-160``, ``chz_streams_gain``
   * - R3-1
     - A strong neighbour packet with a 100 ns ramp at 160 MHz: at its onset and its end the neighbour leads the primary leg by only 18.7 to 22.9 dB while the primary reads -79 to -66 dBm, so the guard opens for up to 0.75 us and DETECT and RISE fire on the primary.
     - high
     - The end is covered by a hold of 24 short-window updates (1.2 us) after the last blocking sample. Refilling windows after a gain write count it down too, because a hold of full updates only kept the block to the lock decision of full-width packets (35 of 270 ``top-sweep`` combinations). The refilled windows carry no settle transient, because the power unit counts a leg sample only once its oldest tap follows the settle. The onset is covered on the rise, which the leakage produces first: a neighbour that exceeds the primary's 4 us reference by the margin blocks the rise, and one within 15 dB of that blocks the first four updates. A rise also waits 82 updates after every gain write or settle. An IGNORE entered on the block is left once the neighbour has been under the margin for eight updates, so the gain is restored before the guard opens. Detect keeps the level rule.
     - ``top-dir-neighbour-40``, ``-80``, ``-160``, ``top-dir-secondary-only``, ``evt`` unit tests (``evt_rise_wait``, ``evt_nbr_quiet``, ``evt_nbr_rise``), ``fsm_nbr_quiet``
   * - R3-2
     - 160 MHz channel, a -40 dBm BSS 90 MHz from the LO: stage A' passes it and it aliases onto leg 0 about 30 dB down, reads -70 dBm, keeps its 0.8 us STF period and can lead to a lock. The guard looks only inside the operating channel.
     - high
     - Fixed by the measurement filter bank that replaced the tree. Every leg is the same 192-tap prototype shifted in frequency, whose stopband (41.3 dB) starts 10.47 MHz from the leg centre, so a BSS anywhere outside the channel is rejected like an in-channel neighbour: 44.43 dB at worst for a filled slot outside the channel on the RTL.
     - ``chz-filters-meas``, ``top-outside-20``, ``-40``, ``-80``
   * - R3-3
     - Content at a subchannel edge (a 26-tone unit next to the primary, or a CW 1 MHz outside a 40 MHz channel) leaks at 24 to 28 dB, below the 35 dB band-average figure and the 25 dB guard margin.
     - medium
     - Fixed by the filter bank for content outside the leg's own subchannel: a CW 10.47 MHz or more from the leg centre is at least 41.3 dB down, so a CW 1 MHz outside the channel edge lies in the stopband. Content between 9.53 and 10.47 MHz from the centre falls in the transition and is not specified.
     - ``chz-filters-meas``, ``top-outside-20``, ``-40``, ``-80``
   * - R3-4
     - The minimum-phase passband weights the HE STF tones at +/-8.75 MHz lower than the L-STF tones, so an HE relock reads 0.45 to 0.7 dB differently from the initial lock at the same power.
     - medium
     - Not fixed, because no leg gain changes the ratio. On the shipped table the L-STF tone set reads 0.46 to 0.52 dB above the HE-STF set on every leg. A D' pass edge at 8.75 MHz narrows the spread only to 0.48 dB and drops the adjacent rejection to 27 dB. The testbench builds every STF from the L-STF tones, so the relock tests cannot show the difference. Listed as a weakness.
     - ``top-dir-relock-40``, ``-80``, ``-160`` and the figure of ``scripts/gen_chz_coef.py``
   * - R3-5
     - The lock budget was not in the notes given to the reviewer. Worked through from them, a packet with one coarse step locks at 4.85 us.
     - medium
     - The budget term by term is in the state machine notes (3.7 us and 4.0 us with the 0.59 us tree). The measured figures disagree with the worked case: 99.6% within 4.8 us on seed 1000 and +5 dBm at 4.43 us at most.
     - ``make top-lock-full``, ``top-dir-lock-extremes``
   * - R3-6
     - A flat 20 MHz signal reads 0.41 to 0.53 dB low on the new legs, so a step to threshold + 1 dB may cross after 3.8 to 3.95 us of the 4 us window.
     - medium
     - Not changed, and not the cause of the failing CCA and OBSS tests. On the shipped table a filled HE subchannel reads -0.36 to -0.49 dB and HE-STF tones -0.28 to -0.44 dB, while legacy OFDM reads +0.00 to +0.10 dB and L-STF tones +0.08 to +0.18 dB. The testbench sends only legacy tones, so its ED steps were never read low. With the earlier long-window drop span, the failures of ``top-cca-reaction`` were ED bits set while the level was held 1 dB below the threshold (9 of 68 steps), and a D' gain of +0.154 dB, which centres every reading within +/-0.34 dB, raised them to 19. It was not kept. ``top-obss`` fails on the spread of the 0.8 us power at the HE-SIG-A decision, not on the leg scale (the packet reads -83.7 to -83.9 dBm on average). Listed as a weakness.
     - ``chz-filters-meas`` (readings on the RTL), ``top-cca-reaction`` and ``top-obss`` (listed as failing)
   * - R3-7
     - The 16-tap template correlation loses 0.5 to 1.0 dB on an outer 160 MHz leg, because the template has no leg phase built in.
     - low
     - The filter bank gives every leg the same linear-phase response, so the template sees the same waveform on every leg. The loss on the bank was not measured on its own.
     - ``top-detect``
   * - R3-8
     - After a -30 dB coarse step the leg error stays above -20 dB for 249 cycles, against a blank span derived from a turn-on step.
     - low
     - Not fixed. Listed as a weakness together with the early start of the span.
     - ``ofd_gain_down``, ``ofd_gain_up``
   * - R3-9
     - The notes still place the beat timestamp at the filter's centre tap, while the minimum-phase energy lies 27 to 108 cycles before it. A relock window read from a field end can read 1.6 dB low when the STF is 6 dB above the field before it.
     - low
     - Fixed by the filter bank: its legs are linear phase, the output centre is the middle of the prototype (96 cycles before the beat timestamp, ``GDF_MEAS_LAT`` = 130), and a history block sits at the centre of its energy without an offset.
     - ``chz-meas-stamp``, ``top-dir-relock-40``, ``-80``, ``-160``
   * - R3-10
     - With a 40 ppm offset at 5.8 GHz the outer L-STF tone sees 196.5 cycles of delay, over the 192-cycle target.
     - low
     - Fixed by the filter bank: the delay is 129.5 cycles at every frequency of the leg, so a carrier offset does not change it.
     - ``chz-meas-latency``
   * - R4-1
     - A 40 MHz PPDU at -50 dBm with ``RFIC.SETTLE`` = 1023: each gain write drops every block of the long window on every chain, ``ed_dbm`` reads -2048 while ``long_full`` stays high, and gdf_cca reads it as idle. Both ED bits and ``cca_sec20_busy`` are idle for 14.25 us in six gaps inside the PPDU. With ``RFIC.SETTLE`` = 640 the gaps add up to 7.8 us, and a -20 dBm interferer with no PD leaves ``cca_primary_busy`` idle 4.00 to 7.95 us after it starts. A refilling window is forced busy, an emptied one reads idle.
     - high
     - Fixed: long_full needs a counted block. ``long_full`` is set only when an active chain has a counted block in the window, so gdf_cca forces an emptied window busy as it does a refilling one.
     - ``top-review-ed-settle1023``, ``top-review-ed-settle640``, ``top-review-ed-interferer-settle1023``, ``top-review-ed-interferer``
   * - R4-2
     - A 40 MHz PPDU at +5 dBm with ``RFIC.SETTLE`` = 300: gain writes at 0.03, 1.08 and 2.14 us drop every packet block until the last span ends, the noise blocks leave the ring first, and the ED bits turn busy 4.55 us after the PPDU start, past the 4 us window. At the reset settle count (64) the same packet is busy within the window.
     - medium
     - Fixed: long_full needs a counted block. The window that holds only dropped packet blocks from 4.0 us is forced busy.
     - ``top-review-ed-settle300-plus5``, ``top-review-ed-plus5``
   * - R4-3
     - ``gdf_reset_sync`` feeds the second stage and the ``rst_done`` copy from the first stage, the flop that can go metastable at the reset release. If the copy resolves a cycle early, an APB access completes while the CSR flops are still in reset (write lost, read 0). If it resolves late, ``pready`` is low in the first cycle after reset.
     - medium
     - Fixed: the synchronizer has three stages. The third drives the reset net, and the copy samples the settled second stage on the same edge, so it rises with the synchronized reset and an access phase in the first cycle after reset completes there (interface specification, section "Clock, reset and build size"). A first fix took the copy from the second stage of two, which put its D pin on the reset net. The bound checkers, the CSR unit bench and the ``csr_swap`` proof take the copy equal to the synchronized reset.
     - ``csr_reset``, ``top-reset-traffic``, ``top-reset-random-1``, ``-2``, ``top-reset-points``, ``formal-csr_swap`` (faults 10, 11 and 14)
   * - R4-4
     - After a run of settles the long-window reading rests on one or two blocks of two samples per chain. The OFDM envelope over 0.1 us is common to the chains, so with one counted block a level 1 dB above ``ED_THRESH`` reads below ``ED_THRESH`` - ``HYST`` (4 dB low) in about one case of five.
     - low
     - Not fixed. Listed. Worked from the drop rule, not measured on its own.
     - no test; the ED changes of ``top-cca-reaction`` have another cause (row R6-2)
   * - R4-5
     - A 40 MHz PPDU at -50 dBm with ``RFIC.SETTLE`` = 1023 is never locked: the machine goes from FINE back to INIT 4.8 to 5.3 us after entering it, twice in the 68 us PPDU. Before the neighbour-guard, flush, OBSS-PD and one-squarer changes the same test locked at 10.17 us, and with ``RFIC.SETTLE`` = 640 the lock moved from 7.53 to 35.7 us. A PPDU start 2 cycles later locks at 10.96 us, and taking out the one-squarer change of the OFDM detector changes nothing. ``P20_POWER`` reads -53.75 dBm just before the first return to INIT, so a loss is unlikely, and a short IGNORE on the neighbour block left at once on ``nbr_quiet`` was not ruled out. The cause was not found.
     - medium
     - Cause, found by tracing the reference model (0 divergences from the RTL) on a copy of commit fe6cae5: the neighbour block of ``gdf_evt`` was high from before the fine write (first seen 4.4 us into the PPDU, while the window refilled after the step-1 settle), with the subchannels within 4 dB of each other. Its 24-update hold counted only updates of a full window, so it was still high at the lock decision about ten full updates after the 1023-cycle fine settle. The decision went to IGNORE on the block and to INIT in the next cycle on ``nbr_quiet``, and INIT restarted the acquisition inside the PPDU. At 640 the fourth acquisition, begun 7.3 us earlier in the data, locked at 35.7 us on an OFDM detection of the data and ended on SIG failure. Fixed: the hold starts only on a full window and counts every update, so the return to INIT no longer occurs. With the lock deadline (R6-1) the 1023 case is not received (IGNORE at 7.9 us, the deadline), and the 640 case locks at 7.17 us. The deadline runs from the start of each acquisition, so it would not have stopped the 35.7 us lock; a restart inside a PPDU still ends on SIG failure.
     - ``top-review-ed-settle1023``, ``top-review-ed-settle640``, ``top-lock-settle-40``
   * - R5-1
     - Detector settle mask with the spans of the earlier tree (``DET_STEP_PRE`` = 160, ``DET_STEP_POST`` = 12): with ``GDF_MEAS_LAT`` = 130 the lead is -30, the 9-bit counter loads 481, a 64-cycle settle blanks nothing, and samples at the new gain are referred with the old rho.
     - high
     - Fixed: the spans come from the bank's prototype (``scripts/meas_step_span.py``), 41 and 39 cycles, so ``DET_LEAD`` = 89 and ``DET_TAIL`` = 170, a 145-cycle blank for a 64-cycle settle. The script fails when the lead is not positive.
     - ``ofd_gain_down``, ``ofd_gain_up``, ``ofd_gain_down_mid``, ``ofd_gain_up_mid``, ``ofd_coarse_restart``, ``dss_gain_*``, ``ctlm_ofd_settle``
   * - R5-2
     - Abrupt neighbour turn-on: for about 100 cycles both legs are formed from the same head of the shared prototype, so *over* and *near* stay low while the primary window rises. A float model gave RISE in 8 of 40 trials at -65 dBm and DETECT in 17 of 40 at -60 dBm (40 MHz, primary 0, legacy OFDM on subchannel 1).
     - medium
     - Not changed. The top-level test of the same case (36 turn-ons at -65, -60 and -55 dBm) counted no DETECT, RISE, PD or lock on the primary. Listed as a weakness.
     - ``top-dir-neighbour-onset``, ``top-dir-neighbour-40``, ``-80``, ``-160``
   * - R5-3
     - Long ring with *K* = ceil(*L* / 32) + 2 = 7: the bank's response ends 225 cycles after the ADC sample, not at the output centre, so with *R* = 33 a release from -10 dBm reaches the ED state up to 1336 cycles after the step, against the 1280-cycle window.
     - medium
     - Fixed: *K* = ceil(*E* / 32) + 2 = 10 with *E* = 225, so *R* = 30 at the reset window.
     - ``top-cca-reaction``, ``top-cca-release``
   * - R5-4
     - Long-window drop constants of the earlier tree (*A* = 81, spans 31 and 302, *F* = 3, *T* = 24): with the bank *F* = 3 leaves the newest 14 taps of a block unchecked, and a settle there stores the block with the old rho.
     - medium
     - Fixed: spans 0 and 191 from the bank's prototype (``scripts/gen_pwr_tab.py``), *A* = 34, *F* = 2, *T* = 15, 8 or 9 blocks dropped for a 64-cycle settle.
     - ``pwr-random``, ``pwr-gainstep``, ``pwr_ed_rho_step``, ``top-cca-reaction``
   * - R5-5
     - Notes that still carry figures of the earlier tree: the lock budget, the neighbour rationale, the detector blank and its walkthrough, the power test table and the ED drop span of the interface specification.
     - low
     - Rewritten for the bank. The lock budget now also carries the 225-cycle wait of the short window after a settle.
     - ``top-lock``, ``ofd_gain_*_mid``, ``pwr`` unit tests
   * - R6-1
     - Every gain write must settle before the next measurement, so a lock that follows *k* writes is late by *k* x (``SETTLE`` - 64) cycles at best, while the interface specification allowed that excess once. With ``SETTLE`` = 1023 a level that needs a coarse step locked 9.9 to 14.1 us after the L-STF start, after the L-STF, so the demodulator found no L-SIG.
     - medium
     - The specification now gives 4.8 us plus (``SETTLE`` - 64) cycles for each gain write before the lock, and 6.3 us in place of 4.8 us for a strong PPDU that clips at coarse step 2 only now and then. An OFDM lock time is at most 6.4 us after the decision that began the acquisition (row R7-4). An OFDM detection past that deadline goes to IGNORE and counts LOCK_LATE (counter 36), so no late lock is streamed. A PPDU that takes every coarse step locks before the deadline up to ``SETTLE`` = 192.
     - ``top-lock-settle-20``, ``-40``, ``-80``, ``-160``, ``top-lock-settle-strong-160``, ``fsm_lock_deadline``, ``ctlm_fsm_random_1`` to ``_3``
   * - R6-2
     - ``top-cca-reaction``: with the level held at ``ED_THRESH`` - 1 dB after an idle step, an ED bit goes busy once, 9 to 10 us into the 12 us step (2.4 GHz, 40 MHz, primary 0, subchannel 1; 160 MHz, primary 7, subchannel 7). The blocks and readings dumped from the reference model, which the design matches, show all 30 blocks of every chain counted, no gain write and no settle in the step. The reading of the 30-block ring (60 leg samples of an OFDM signal common to the four chains) wanders from -63.75 to -62.00 dBm around a mean of -62.9 to -63.0 dBm (standard deviation 0.37 and 0.45 dB), so the cause is the spread of the reading, not the drop rule.
     - medium
     - Not fixed. A longer ring would hold the reading (in NumPy on the testbench OFDM a 12 us hold reads 0.875 dB high at least once in 15% of holds with 60 samples and in 1% with 80), but the reaction within one window bounds the ring: at *R* = 30 a step from noise to ``ED_THRESH`` + 1 dB already takes up to 3.90 us, and a 5 dB fall from ``ED_THRESH`` + 1 dB to ``ED_THRESH`` - ``HYST`` - 1 dB needs 88% of the ring replaced. Restarting the ring at a detected step was modelled in NumPy and gave more changes inside the hysteresis, not fewer. Listed. On seed 271 one busy reaction at ``ED_THRESH`` + 1 dB took 4.075 us, so the reaction side also misses now and then.
     - ``top-cca-reaction`` (listed as failing)
   * - R6-3
     - ``make top-neighbour-full``: a primary DETECT at the end of a -52 dBm packet on subchannel 2 next to primary 3 (80 and 160 MHz). The gain is restored to the top step about 1 us before the packet ends, and the neighbour clips there. Its windows refill across its end, and the turn-off splatter reads 17 to 23 dB under it in the primary. The hold had counted down through the refilling updates after the gain writes, so the first full window (primary -84 to -85 dBm, at ``DET_THRESH``) raised DETECT with the neighbour under the margin.
     - medium
     - Fixed: a refilling update with a subchannel over ``NBR_MARGIN`` restarts a running hold (``gdf_evt``, interface specification, section Neighbour guard). The 20 dB margin of row R6-4 alone left the 160 MHz case.
     - ``make top-neighbour-full``, ``evt_nbr_rise``
   * - R6-4
     - A neighbour at the limit of the 802.11 transmit spectrum mask puts its splatter into the adjacent subchannel's leg 25.0 to 26.5 dB under its own level (long-window power of the reference model over the packet), at the default margin of 25 dB. With such a neighbour at -62 to -20 dBm the primary counted DETECT 2 to 6 times a packet at 40, 80 and 160 MHz.
     - high
     - Fixed: the default ``NBR_MARGIN`` is 20 dB, 5 dB inside the splatter and 15 dB inside the 35 dB leg rejection. A primary packet with a neighbour more than 20 dB stronger is now not received, where its signal-to-splatter ratio at the mask would be at most about 5 dB. The generator makes a 20 MHz PPDU with splatter at the mask limit.
     - ``top-dir-neighbour-mask-40``, ``-80``, ``-160``
   * - L-1
     - ``make top-sweep-full`` fails 23 of 270 combinations, each the first 40 MHz combination with primary 0 of a band or the first 80 MHz one in its shard: the machine is not back in LISTEN 100 us after the noise that follows the swap. The sweep sent its two interferers for 400 us while a combination lasts about 140 us, so those of the narrower combination before were still on the air inside the new channel (the slots at -20 and +20 MHz of a 20 MHz channel, at -30 and +30 MHz of a 40 MHz one). Primary 0 read -81 to -91 dBm against ``DET_THRESH`` (-85 dBm) and was acquired, and the machine went to IGNORE after a watchdog or a failed L-SIG and stayed there while the signal read above the IGNORE loss level, as the interface specification requires (section "Ignored packets"). The whole-block model did the same.
     - low (testbench)
     - The sweep ends its interferers with their combination. The RTL is unchanged. A directed test carries such an interferer over the swap on purpose and checks that IGNORE ends within the bound of the specification after it.
     - ``make top-sweep-full``, ``top-dir-sweep-carry``
   * - L-2
     - ``ofd_at_restart`` (STF already on the air at a restart, ``PEAKS`` = 2) fails against 530 cycles, 1.6 us plus the pipeline. That limit came from the OFDM detector note, not from the interface specification, which sets no bound on the detector alone. Two peaks at 16-sample spacing need the second full template window at the STF phase, which ends 16 samples after the first, between samples 31 and 46 after the restart.
     - low (test)
     - The test budget adds one STF period (0.8 us) for every peak after the first, 786 cycles at ``PEAKS`` = 2 and 530 at 1. The RTL is unchanged. The bound of the specification is the lock latency.
     - ``ofd_at_restart``, ``ofd_at_restart_k1``
   * - L-3
     - With the interferers ended, ``make top-sweep-full`` failed one combination (160 MHz, primary 4, mask 0x1) on the idle check of the noise: the machine locked on noise 2.6 us before the end of the noise window and PD set primary busy. The sweep leaves that check out after a lock on noise, but it took the lock from the stream enable, which comes L (3.8 us) after the lock.
     - low (testbench)
     - The sweep also takes a lock from the PD bit of ``RX_STATUS`` in the noise window, and tallies it as a lock on noise.
     - ``make top-sweep-full``
   * - L-4
     - ``top-sweep`` shard 2 (160 MHz, primary 7): a -48.7 dBm packet on subchannel 2 alone ended 9 cycles after the settle of a fine write. After a settle the short windows refill for about 250 cycles, so no refilling update saw the neighbour over the margin, the hold ran out 24 updates after the last full window, and a lock decision 274 cycles later locked on the primary 1.9 us after the neighbour ended, with PD busy.
     - high
     - Fixed: ``gdf_evt`` reports every update that shows a subchannel over the margin on a window taken after the last gain write (``nbr_seen``), and ``gdf_fsm`` keeps a bit, cleared at every acquisition start, that sends a lock decision after such an update to IGNORE (interface specification, section Neighbour guard).
     - ``top-dir-sweep-neighbour-end``, ``top-sweep``
   * - V-1
     - ``LOSS_HOLD`` = 0, a -57 dBm legacy PPDU that saturates at step 0: the updates of ``gdf_pwr`` in flight at the coarse write hold noise from before the packet and arm the loss during the settle, so LOSS counts and the packet is taken again from INIT (1 count at 20 MHz, 2 at 160 MHz). The default hold hid it.
     - medium
     - Fixed in ``gdf_evt``: detect, rise and loss skip every update that leaves ``gdf_pwr`` up to 27 cycles after the last cycle of a gain write or settle, so no window of the old gain is judged. The update in flight was already referred with the rho of its samples.
     - ``top-loss-gain-step`` (every width, a case at each coarse step and at the fine write, ``LOSS_HOLD`` = 0), ``evt_write_blank``
   * - V-2
     - Post-lock ADC RMS more than 1.5 dB from TA on 4 to 7 of 1,010 packets per seed: every gain write steps the analog DC offset, the loop keeps the estimate of the old gain until the fine write, and the residual reads as signal in the fine window (Ca high, fine gain below TA).
     - medium
     - Fixed in ``gdf_adc``: after every settle the mean of the next 256 samples (one L-STF period) is loaded into the loop (``ADC.DC_ACQ``, on at reset). ``gdf_evt`` skips the short windows that hold the load step for detect, rise and loss, and restarts the rise wait after them, so the load raises no DETECT or RISE at a neighbour's turn-on.
     - ``make top-lock-full`` (post-lock RMS), ``top-lock``, ``top-dir-neighbour-onset``, ``-40``, ``-80``, ``-160``, ``adc_dc_acquire``, ``adc-bitexact``, ``evt_load_blank``
   * - V-3
     - Noise alone with ``CHAIN_MASK`` 0x1 (20 MHz, every other register at reset): 68 false triggers in 3,200,592 cycles (RISE 46, locks 22), against at most 5 for use case 3. One chain's short window holds 16 samples, so the difference of two readings 4 us apart spreads by about 1.5 dB and reaches the 6 dB ``RISE_THRESH``. The acquisition that follows runs the plateau test on the 16 terms of one chain, which holds for 8 samples on noise often enough to lock about every second time. Two and four chains counted 0.
     - high
     - Fixed for one active chain only, so two to four chains keep their behaviour exactly. In ``gdf_evt`` the rise threshold is ``RISE_THRESH`` + ``RISE_ONE`` (DETECT[31:28], 2 dB at reset). In ``gdf_ofd`` the plateau test takes ``THRESH_ONE`` (OFDM_X[15:8], 0.5 at reset) in place of ``THRESH``, so an acquisition that something else starts does not lock on the noise either (``ofd_noise_one``: 22 false detects in 3.2 million cycles at 0.25, 0 at 0.5).
     - ``top-noise-mask1``, ``top-detect-mask1``, ``evt_rise_one``, ``ofd_noise_one``, ``ofd_detect_10db_one``
   * - R7-4
     - A lock at the 7.8 us deadline leaves the demodulator 0.2 us of L-STF, 4 samples at 20 Msps, too few for coarse CFO and timing. From the L-LTF alone the CFO is known only to +/-156 kHz, while +/-20 ppm at each end reaches 236 kHz at 5.9 GHz. The specification did not say what the demodulator needs.
     - medium
     - Fixed: the specification gives the demodulator the last two L-STF periods (1.6 us) after the lock, and the deadline is 6.4 us (2048 cycles) from the acquisition start. The largest settle counts are 192 (four writes), 234 (three) and 72 (strong case). The testbench demodulator needs 512 cycles of L-STF after the lock and reports L-SIG not found otherwise.
     - ``top-lock-settle-20`` to ``-160``, ``top-lock-settle-strong-160``, ``fsm_lock_deadline``
   * - R7-5
     - With the range in total power, an 80 or 160 MHz PPDU at -82 dBm reads 3 to 6 dB under ``DET_THRESH`` in the primary 20, so only the relative rise can start its acquisition.
     - medium
     - Not changed: use case 1 states the range as the total power at the antenna. The lock figure at each width shows what the rise leaves.
     - ``make top-lock-full-80``, ``make top-lock-full-160``, ``top-lock-80``, ``top-lock-160``
   * - R7-7
     - "The 0.2 us covers the delay to the saturation event" fails for a large ``SAT_THRESH`` (128 with ``CLIP_WIN`` 255): a packet locked at the deadline then locks inside the L-LTF.
     - low
     - Fixed in the specification: the deadline leaves 1.6 us less the delay from the first L-STF sample to the decision that starts the acquisition, at least ``SAT_THRESH`` cycles after a saturation and about 1 us for a weak packet found by detect. A packet whose limit lies past 6.4 us can therefore also be lost at its SIG, which the specification names. The timer was not shortened, because no fixed reduction covers a packet found late.
     - ``top-lock-settle-40``, ``-80``, ``-160`` (1023 and -82 dBm end in SIG_FAIL)
   * - R7-9
     - Above the largest settle count the lock-latency formula and the deadline gave two pass criteria (``SETTLE`` = 500, -10 dBm: 8.89 us by the formula, refused at 7.8 us).
     - low
     - Fixed: the limit is min(formula, 6.4 us), and the 99% target applies up to ``SETTLE`` = 192. Above it a packet whose limit exceeds 6.4 us may be lost with LOCK_LATE, WATCHDOG or SIG_FAIL, each ending in IGNORE.
     - ``top-lock-settle-20`` to ``-160``
   * - R7-2
     - The fine window after a coarse step straddles the DC load: the load applies from *e* + 257 after the settle end *e*, ``cmd_fine`` is taken at about *e* + 496 on the first full short window, and the first window clean of the load would end near *e* + 753. Confirmed on the reference model (-10 dBm, two coarse steps: load at *e* + 257, fine command at *e* + 496 and *e* + 497).
     - medium
     - Not changed. Waiting for a clean window costs about 270 cycles for each coarse step and would take the largest settle count that meets the 6.4 us deadline below 192, while the post-lock RMS target is met on every packet of seeds 1000, 5000 and 6000 (worst 1.40 dB). Written in the ADC notes (Limits of the acquisition) and the known issues.
     - ``make top-lock-full`` (post-lock RMS), ``top-lock``
   * - R7-3
     - With CFO the L-STF is not mean-free over 256 samples, so the acquisition after the fine write loads part of the packet as DC. On the lock test at 20 MHz (40 packets) the offset left at the lock was -20.6 / -17.2 dB (mean / worst, relative to the gain target) at +236 kHz with the acquisition on, against -26.4 / -22.2 dB with it off. The post-lock RMS error did not change (worst 0.95 dB).
     - medium
     - Not changed. Leaving out the acquisition after the fine write needs a fine-settle signal from ``gdf_gcl`` into ``gdf_adc``. Listed in the known issues with these figures.
     - ``top-lock`` with ``--cfo`` and ``--dc_acq`` (command in the ADC notes)
   * - R7-10
     - The ADC notes left out the ``DC_ACQ`` gating, and the notes and the interface specification placed the first corrected sample differently.
     - low
     - Fixed in the notes and the specification: with ``cfg_dc_acq`` or ``cfg_dc_en`` at 0 no acquisition runs, and the first corrected sample is the one taken in cycle *e* + 257, *e* being the first cycle after the settle count.
     - ``adc-bitexact`` (``DC_ACQ`` drawn at random against the model)
   * - R7-1
     - A neighbour wider than 20 MHz at its mask limit reads closer to the primary than a 20 MHz one: the primary leg reads 23.0 dB under one 20 MHz part of a 40 MHz neighbour and 21.5 dB under an 80 MHz one (model long-window power, median), against 25.75 to 26.0 dB for 20 MHz. With the 20 dB margin and the short-window spread the hold ran out, and an 80 MHz neighbour at -55 dBm per 20 MHz next to primary 3 at 160 MHz counted a primary DETECT in 1 ms.
     - high
     - Fixed: the default ``NBR_MARGIN`` is 16 dB (5.5 dB, about 3.4 standard deviations of the short-window difference, inside the 80 MHz figure). The onset rule keeps its absolute level, 5 dB over the rise reference, so it now sits 11 dB under the margin. A primary packet with a neighbour more than 16 dB stronger is not received. The generator shapes 40 and 80 MHz neighbours to their own mask.
     - ``top-dir-neighbour-wide-40``, ``-80``, ``-160``, ``make top-neighbour-wide-full``, ``top-dir-neighbour-mask-40``, ``-80``, ``-160``
   * - R7-6
     - A level held 1 dB under ``ED_THRESH`` reads at the threshold now and then (0.4 dB standard deviation) and, with 3 dB of hysteresis, then stays busy to the end of the signal: about 87% of 1 ms signals by that estimate.
     - medium
     - Not fixed. A state change taken only after two readings past the threshold does not fit the one-window reaction, which already takes up to 3.90 us of the 4 us window. Listed in the known issues with ``top-cca-reaction``.
     - ``top-cca-reaction`` (listed as failing)
   * - R7-8
     - With ``SETTLE`` around 784 cycles or more, one INIT gain write empties the ED ring of every chain, and the validity rule then read every in-channel subchannel busy on an idle medium after each such write.
     - low
     - Not fixed. Holding the last counted window through a window emptied by settles kept CCA idle on the idle medium, but it also held an idle ED through the settles of a packet's own coarse steps, so ``top-review-ed-settle1023`` and ``top-review-ed-interferer-settle1023`` (ED busy within one window of a packet at ``SETTLE`` 1023, rows R4) failed, and the change was taken out. Listed in the known issues.
     - ``top-cca-settle-idle`` (listed as failing)
