Design review
=============

Each row is one fault with its fix and the test or run that shows it. Rows 1
to 12 come from the review of the plan, R2 from its second review, R3 from the
review of the minimum-phase measurement tree (figures rebuilt in SciPy), R4
from the review of the long-window drop span, the time-shared detectors and
the reset release, R5 from the review of the measurement filter bank (figures
from the shipped prototype), R6 from the lock bound at long settle counts and
the CCA reading, R7 from the review of the lock deadline, the DC
acquisition, the neighbour guard and the CCA reading (NumPy, ideal leg edge),
and R8 from the review of the loss power (NumPy with an approximate
prototype, the probes of the loss bounds and the model bench).
Rows L come from long runs and known failures, V from the top-level runs, A1
from an audit of the RTL constants against the run-time configuration
requirement, and A2 and A3 from an audit of the stream interface.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 34 24

   * - #
     - fault
     - severity
     - fix
     - shown by
   * - 1
     - HT-MF or VHT: the last SIG report comes after the STF has started, so an analog relock lands in the LTF.
     - high
     - Digital relock from a 12 us history, applied from the first LTF sample. Analog gain frozen in the lock window, late reports counted.
     - ``top-dir-relock-40``, ``-80``, ``-160``, ``-htmf``, ``top-dir-late-relock``, ``fsm_relock_htmf``, ``fsm_relock_vht``, ``fsm_relock_hesu``, ``fsm_relock_hemu``, ``gcl_relock``, proof ``agc_lock``, checker ``no_strobe_in_window``
   * - 2
     - Legacy packet: the enable rises while the p20 beat is still noise and drops with 3.4 us still in the tree.
     - high
     - Every leg delayed to one latency L, level enables delayed by L, and the tuser enable bits travel with the beats.
     - ``top-dir-enable-backpressure``, ``chz_streams_timing``, ``chz_streams_tags``, ``chz-bitexact-bw20`` to ``-bw160``
   * - 3
     - An other-color HE packet ended early re-triggers on the same PPDU, a +10 dBm burst stays at step 3, and 5 GHz DSSS loops.
     - high
     - Watchdog between LISTEN and lock, IGNORE with detect off after early termination, SIG failure, timeouts and 5 GHz DSSS, and step 3 goes on to FINE and is counted.
     - ``fsm_watchdog``, ``fsm_dsss_5g``, ``fsm_obss``, ``top-step3``, ``top-dsss-5g``, ``top-obss``, ``top-dir-obss``, ``top-sig-not-found``
   * - 4
     - A missed SFD leaves PD-CCA set, ENABLE = 0 in RX_HOLD gives no rx_end, and loss before rx_start gives rx_end alone.
     - high
     - An rx-open bit, so every exit with it set gives rx_end with a reason. Every started stream reception gets abort and tlast. PD-CCA clears on INIT, IGNORE and disable.
     - ``fsm_loss``, ``fsm_disable``, ``fsm_sig_fail``, ``top-sfd-timeout``, ``top-hdr-timeout``, ``top-loss-before-start``, ``top-loss-after-start``, ``top-disable-hold``, checkers ``end_after_start``, ``start_when_closed``
   * - 5
     - tready low for 0.5 us drops the start beat, and a late report of packet N is taken in packet N+1.
     - high
     - 24-bit ADC timestamp and reception number in tuser, echoed by reports, mismatches dropped and counted. 16-beat FIFOs with sticky tags.
     - ``chz_streams_backpressure``, ``chz-bitexact-bw20`` to ``-bw160``, ``top-overflow``, ``top-backpressure``, ``top-dir-stale-report``, ``top-dir-rifs``, ``fsm_stale``
   * - 6
     - A VHT80 relock on the 80 MHz leg lowers it by 6 dB (9 dB at 160).
     - medium
     - Relock on the power per 20 MHz, Cd = P_bw - 10log10(BW/20), from the sum of the 20 MHz legs.
     - ``top-dir-relock-40``, ``-80``, ``-160``, ``-htmf`` (RMS against TD), ``gcl_relock``, ``pwr_hist``
   * - 7
     - 40 MHz BSS, -50 dBm OBSS packet on the secondary only: the leg leaks it onto the primary and detect fires.
     - medium
     - Measurement legs of at least 35 dB rejection, and the neighbour guard (interface specification, section Neighbour guard).
     - ``top-secondary-only``, ``top-dir-secondary-only``, ``top-dir-neighbour-40``, ``-80``, ``-160``, ``fsm_nbr_lock``, ``evt_detect``, ``chz-filters-meas``
   * - 8
     - Saturation judged on the 0.8 us window and a loop that ignores the tree delay put +5 dBm at 4.9 us or more.
     - high
     - COARSE has its own 0.1 us clip window, windows restart at settle end, and the correlator runs through the fine write.
     - ``top-lock``, ``top-plus5``, ``top-dir-plus5``, ``top-dir-lock-extremes``, ``ofd_gain_down``, ``ofd_gain_up``, ``ofd_coarse_restart``
   * - 9
     - The correlators need about 21 (OFDM) and 22 (DSSS) operations a 20 Msps sample against 16 cycles on one MAC.
     - high
     - One multiplier per chain engine, shared over the 16 cycles of a sample (detector notes, Timing).
     - ``ofd_full_rate``, ``dss_full_rate``, the schedule, product and sum checkers of ``gdf_ofd_sva``, ``gdf_dss_sva``, ``gdf_ofd_chain_sva`` and ``gdf_dss_chain_sva``
   * - 10
     - CCA release from -40 dBm takes 4.4 us on a 4 us window, and a 30 dB coarse step moves a secondary's reading for 3.9 us.
     - high
     - Blocks stored antenna-referred with the rho at capture, settle blocks dropped, ring the window less the measurement latency.
     - ``pwr_ed_rho_step``, ``pwr_ed_react_up``, ``pwr_ed_react_down``, ``top-ed-steps``, ``top-dir-ed-reaction``, ``top-dir-secondary-ed-step``
   * - 11
     - CI time: the acceptance runs are about 24 million cycles at 2,000 multiplies a cycle.
     - medium
     - Sharded runs with fixed seeds, packets that end soon after their SIG, CI planned from the measured rate.
     - ``make top-rate`` and the CI time in the README
   * - 12
     - Primary moved from 0 to 3 at 80 MHz: the old rise history fires at once, and hysteresis keeps a moved secondary busy.
     - medium
     - The swap clears tree, rings, histories, correlators and hysteresis. Detection off for the flush, CCA busy until the window refills.
     - ``top-primary-change``, ``top-dir-primary-swap``, ``cca_refill``, ``fsm_swap_coarse``, ``top-commit-mid-packet``
   * - R2-1
     - A primary committed mid-packet changes the rotations under the last 3 us still in the tree.
     - high
     - The swap also waits until the last tlast has entered every stream FIFO.
     - ``top-dir-primary-swap``, ``top-commit-mid-packet``, ``chz_streams_tags``
   * - R2-2
     - A reception that locks and fails before rx_start never gets abort or tlast.
     - high
     - A stream-open bit set with the start tag, and every exit with it set sends abort and tlast.
     - ``top-dir-sig-not-ok``, ``top-dir-sig-timeout``, ``top-dir-loss-before-sig``, ``fsm_sig_fail``, ``fsm_timeouts``
   * - R2-3
     - 24 us ACK: the L-SIG report comes after the packet, so loss fires first or RX_HOLD waits for a past end.
     - high
     - Loss held off in OFDM_SIG for the report latency, a past end gives rx_start then a normal rx_end, tlast placed by timestamp.
     - ``top-dir-late-ack``, ``top-short-ack``, ``fsm_short_ack``
   * - R2-4
     - OFDM at -10 dBm: blanking windows that straddle the fine write delays detection to about 4.5 us, and a 0.4 us tree is too short for 35 dB.
     - high
     - The correlator drops only products that touch disturbed samples. Measurement delay budgeted at 0.6 us.
     - ``top-dir-lock-extremes``, ``top-lock``, ``ofd_gain_down``, ``ofd_gain_up``, ``ofd_gain_down_mid``, ``ofd_gain_up_mid``, ``chz-meas-latency``
   * - R2-5
     - A level enable delayed by L falls before the demodulator takes the last beats of a back-pressured FIFO.
     - medium
     - Enables travel through each FIFO as tuser bits, and the level outputs are defined in ADC time plus L only.
     - ``top-dir-enable-backpressure``, ``chz_streams_tags``
   * - R2-6
     - 160 MHz HE relock: unity-gain half-bands with Cd and the +9 dB of w160 put the leg 18 dB over target.
     - medium
     - Each half-band below w160 has a passband gain of 2 (design overview, Leg scale).
     - ``top-dir-relock-40``, ``-80``, ``-160``, ``chz_streams_gain``
   * - R3-1
     - A strong 160 MHz neighbour with a 100 ns ramp leads the primary leg by only 18.7 to 22.9 dB at onset and end, so DETECT and RISE fire.
     - high
     - A hold of 24 updates (1.2 us) for the end, reference and onset rules on the rise (also after every gain write) for the onset. IGNORE on the block ends after eight quiet updates.
     - ``top-dir-neighbour-40``, ``-80``, ``-160``, ``top-dir-secondary-only``, ``evt_rise_wait``, ``evt_nbr_quiet``, ``evt_nbr_rise``, ``fsm_nbr_quiet``
   * - R3-2
     - 160 MHz channel: a -40 dBm BSS 90 MHz from the LO aliases onto leg 0 about 30 dB down, outside the guard's view.
     - high
     - Fixed by the filter bank: stopband 41.3 dB from 10.47 MHz, 44.43 dB at worst for a filled slot outside the channel.
     - ``chz-filters-meas``, ``top-outside-20``, ``-40``, ``-80``
   * - R3-3
     - Content at a subchannel edge (a 26-tone unit, a CW 1 MHz outside a 40 MHz channel) leaks at 24 to 28 dB.
     - medium
     - Fixed by the filter bank from 10.47 MHz (41.3 dB). 9.53 to 10.47 MHz is transition band and not specified.
     - ``chz-filters-meas``, ``top-outside-20``, ``-40``, ``-80``
   * - R3-4
     - The passband weights the HE-STF tones (+/-8.75 MHz) below the L-STF tones, so an HE relock reads differently.
     - medium
     - Not fixed, because no leg gain changes the ratio (known issues). The testbench builds every STF from L-STF tones.
     - ``top-dir-relock-40``, ``-80``, ``-160``, ``chz-filters-meas``
   * - R3-5
     - Worked from the notes, a packet with one coarse step locks at 4.85 us.
     - medium
     - Budget term by term in the state machine notes (Lock budget). The measured lock meets 4.8 us for at least 99%.
     - ``make top-lock-full``, ``top-dir-lock-extremes``
   * - R3-6
     - A flat 20 MHz signal reads 0.41 to 0.53 dB low on the legs, so a step to threshold + 1 dB may cross late.
     - medium
     - Not changed. On the bank legacy OFDM reads 0.00 dB, L-STF +0.04 dB and HE content 0.44 to 0.47 dB low (known issues).
     - ``chz-filters-meas``, ``top-cca-reaction``
   * - R3-7
     - The 16-tap template loses 0.5 to 1.0 dB on an outer 160 MHz leg, having no leg phase built in.
     - low
     - The filter bank gives every leg the same linear phase. The loss on the bank was not measured alone.
     - ``top-detect``
   * - R3-8
     - After a -30 dB coarse step the leg error stays above -20 dB for 249 cycles, against a blank derived from a turn-on step.
     - low
     - Not fixed, listed in the known issues.
     - ``ofd_gain_down``, ``ofd_gain_up``
   * - R3-9
     - The beat timestamp sat at the centre tap while the minimum-phase energy lay 27 to 108 cycles earlier, so a relock window could read 1.6 dB low.
     - low
     - Fixed by the filter bank: linear-phase legs, output centre 96 cycles before the beat timestamp (``GDF_MEAS_LAT`` = 130).
     - ``chz-meas-stamp``, ``top-dir-relock-40``, ``-80``, ``-160``
   * - R3-10
     - With a 40 ppm offset at 5.8 GHz the outer L-STF tone sees 196.5 cycles of delay, over the 192-cycle target.
     - low
     - Fixed by the filter bank: 129.5 cycles at every frequency of the leg.
     - ``chz-meas-latency``
   * - R4-1
     - ``SETTLE`` 1023, 40 MHz PPDU at -50 dBm: each write drops every long-window block, ``ed_dbm`` reads -2048 with ``long_full`` high, and ED and ``cca_sec20_busy`` are idle for 14.25 us in the PPDU (7.8 us at 640, and a -20 dBm interferer reads idle 4.00 to 7.95 us after its start).
     - high
     - ``long_full`` is set only when an active chain has a counted block, so ``gdf_cca`` forces an emptied window busy.
     - ``top-review-ed-settle1023``, ``top-review-ed-settle640``, ``top-review-ed-interferer-settle1023``, ``top-review-ed-interferer``
   * - R4-2
     - ``SETTLE`` 300, 40 MHz PPDU at +5 dBm: the writes drop every packet block, and ED turns busy 4.55 us after the start.
     - medium
     - As R4-1.
     - ``top-review-ed-settle300-plus5``, ``top-review-ed-plus5``
   * - R4-3
     - ``gdf_reset_sync`` took the ``rst_done`` copy from the metastable first stage, so APB could complete with the CSR flops in reset, or ``pready`` be low in the first cycle after reset.
     - medium
     - Three stages, the third drives the reset net and the copy samples the second (interface specification, "Clock, reset and build size").
     - ``csr_reset``, ``top-reset-traffic``, ``top-reset-random-1``, ``-2``, ``top-reset-points``, ``formal-csr_swap`` (faults 10, 11 and 14)
   * - R4-4
     - After a run of settles the reading rests on one or two blocks, and with one block a level 1 dB over ``ED_THRESH`` reads under ``ED_THRESH`` - ``HYST`` about one time in five.
     - low
     - Not fixed, listed in the known issues (worked from the drop rule).
     - ``top-cca-settle-arrival`` (known failure)
   * - R4-5
     - ``SETTLE`` 1023, 40 MHz PPDU at -50 dBm never locks, and at 640 a fourth acquisition locks at 35.7 us on the data, because the neighbour hold, counting only full windows, was still high at the lock decision.
     - medium
     - The hold starts only on a full window and counts every update. With the deadline (R6-1) the 1023 case is not received and the 640 case locks at 7.17 us.
     - ``top-review-ed-settle1023``, ``top-review-ed-settle640``, ``top-lock-settle-40``
   * - R5-1
     - Detector settle mask with the spans of the earlier tree: at ``GDF_MEAS_LAT`` = 130 the lead is negative, so a 64-cycle settle blanks nothing.
     - high
     - Spans from the prototype (``scripts/meas_step_span.py``, 41 and 39 cycles), ``DET_LEAD`` = 89, ``DET_TAIL`` = 170. The script fails on a lead that is not positive.
     - ``ofd_gain_down``, ``ofd_gain_up``, ``ofd_gain_down_mid``, ``ofd_gain_up_mid``, ``ofd_coarse_restart``, ``dss_gain_*``, ``ctlm_ofd_settle``
   * - R5-2
     - Abrupt neighbour turn-on: both legs come from the same prototype head for about 100 cycles. A float model gave RISE in 8 of 40 trials at -65 dBm and DETECT in 17 of 40 at -60 dBm.
     - medium
     - Not changed, because 36 turn-ons on the RTL counted no DETECT, RISE, PD or lock (known issues).
     - ``top-dir-neighbour-onset``, ``top-dir-neighbour-40``, ``-80``, ``-160``
   * - R5-3
     - A long ring of *K* = ceil(*L* / 32) + 2 = 7 misses the 225 cycles of the bank's response, so a release from -10 dBm reaches ED up to 1336 cycles after the step, against 1280.
     - medium
     - *K* = ceil(*E* / 32) + 2 = 10 with *E* = 225, so *R* = 30 at the reset window.
     - ``top-cca-reaction``, ``top-cca-release``
   * - R5-4
     - Drop constants of the earlier tree leave the newest 14 taps of a block unchecked, so a settle there stores the block with the old rho.
     - medium
     - Spans 0 and 191 from the prototype (``scripts/gen_pwr_tab.py``), *A* = 34, *F* = 2, *T* = 15, 8 or 9 blocks dropped a 64-cycle settle.
     - ``pwr-random``, ``pwr-gainstep``, ``pwr_ed_rho_step``, ``top-cca-reaction``
   * - R5-5
     - Notes still carried figures of the earlier tree.
     - low
     - Rewritten for the bank. The lock budget carries the 225-cycle short-window wait after a settle.
     - ``top-lock``, ``ofd_gain_*_mid``, ``pwr`` unit tests
   * - R6-1
     - A lock after *k* gain writes is late by *k* x (``SETTLE`` - 64) cycles, where the specification allowed that excess once. At 1023 a packet with a coarse step locked after its L-STF.
     - medium
     - The excess is given per write (6.3 us in place of 4.8 us for a strong PPDU), with a lock deadline after which an OFDM detection goes to IGNORE with LOCK_LATE (interface specification, RFIC gain port).
     - ``top-lock-settle-20``, ``-40``, ``-80``, ``-160``, ``top-lock-settle-strong-160``, ``fsm_lock_deadline``, ``ctlm_fsm_random_1`` to ``_3``
   * - R6-2
     - ``top-cca-reaction``: a level held at ``ED_THRESH`` - 1 dB after an idle step goes busy once, 9 to 10 us in, with every block counted. The 30-block reading (60 samples of OFDM common to four chains) wanders from -63.75 to -62.00 dBm around -62.9 dBm (standard deviation 0.37 and 0.45 dB).
     - medium
     - Not fixed, because the one-window reaction bounds the ring. A 12 us hold would read 0.875 dB high at least once in 15% of holds with 60 samples, 1% with 80.
     - ``top-cca-reaction`` (known failure)
   * - R6-3
     - ``make top-neighbour-full``: a primary DETECT at the end of a -52 dBm packet on subchannel 2 next to primary 3, whose hold ran out in refilling updates.
     - medium
     - A refilling update with a subchannel over ``NBR_MARGIN`` restarts a running hold.
     - ``make top-neighbour-full``, ``evt_nbr_rise``
   * - R6-4
     - A neighbour at the transmit mask limit puts its splatter 25.0 to 26.5 dB under its level into the adjacent leg, inside a 25 dB margin, and the primary counted DETECT 2 to 6 times a packet.
     - high
     - Default margin lowered (16 dB, R7-1), and the generator makes 20 MHz splatter at the mask limit.
     - ``top-dir-neighbour-mask-40``, ``-80``, ``-160``
   * - L-1
     - ``make top-sweep-full`` failed 23 of 270: interferers of the previous combination stayed on air inside the wider channel and held IGNORE, as the specification requires.
     - low (testbench)
     - The sweep ends its interferers with their combination. ``top-dir-sweep-carry`` carries one over on purpose.
     - ``make top-sweep-full``, ``top-dir-sweep-carry``
   * - L-2
     - ``ofd_at_restart`` (``PEAKS`` = 2) failed against 530 cycles, a limit of the detector note, not of the specification.
     - low (test)
     - The test budget adds 0.8 us for every peak after the first (786 cycles at ``PEAKS`` = 2).
     - ``ofd_at_restart``, ``ofd_at_restart_k1``
   * - L-3
     - ``make top-sweep-full`` failed the noise idle check after a lock on noise, which it took from the stream enable, L late.
     - low (testbench)
     - The sweep also takes a lock from the PD bit of ``RX_STATUS``.
     - ``make top-sweep-full``
   * - L-4
     - ``top-sweep`` shard 2 (160 MHz, primary 7): a -48.7 dBm packet on subchannel 2 ended 9 cycles after a fine settle, unseen by any refilling update, and the primary locked 1.9 us later.
     - high
     - ``gdf_evt`` flags every update after the last gain write with a subchannel over the margin (``nbr_seen``), and ``gdf_fsm`` sends such a lock decision to IGNORE.
     - ``top-dir-sweep-neighbour-end``, ``top-sweep``
   * - V-1
     - ``LOSS_HOLD`` 0, -57 dBm PPDU saturating at step 0: updates in flight at the coarse write hold noise and arm the loss in the settle.
     - medium
     - Detect, rise and loss skip every update that leaves ``gdf_pwr`` up to 27 cycles after a gain write or settle.
     - ``top-loss-gain-step``, ``evt_write_blank``
   * - V-2
     - Post-lock ADC RMS more than 1.5 dB from TA on 4 to 7 of 1,010 packets a seed: each gain write steps the analog DC offset.
     - medium
     - DC acquisition after every settle (``ADC.DC_ACQ``), whose load step ``gdf_evt`` skips.
     - ``make top-lock-full``, ``top-lock``, ``top-dir-neighbour-onset``, ``-40``, ``-80``, ``-160``, ``adc_dc_acquire``, ``adc-bitexact``, ``evt_load_blank``
   * - V-3
     - With the R7-8 hold, a signal begun in a 1023-cycle INIT settle is seen only from the first block after it (-59 dBm at the strobe set ED 4.17 us later).
     - low
     - Not changed, because nothing is measured in the settle. The specification bounds it at ``SETTLE`` + 326 cycles (Energy detect), and a coarse step sets it sooner (3.61 us at -55 dBm).
     - ``top-cca-settle-arrival`` (known failure for R4-4)
   * - V-4
     - ``CHAIN_MASK`` 0x1, noise at 20 MHz: 68 false triggers in 3.2 million cycles (RISE 46, locks 22) against at most 5, because two 16-sample readings 4 us apart spread by about 1.5 dB and the plateau test on 16 terms passes noise at 0.25.
     - high
     - For one active chain only, the rise threshold is ``RISE_THRESH`` + ``RISE_ONE`` (DETECT[31:28], 2 dB at reset) and the plateau threshold ``THRESH_ONE`` (OFDM_X[15:8], 0.5 at reset). ``ofd_noise_one`` gives 22 false detects at 0.25, 0 at 0.5.
     - ``top-noise-mask1``, ``top-detect-mask1``, ``evt_rise_one``, ``ofd_noise_one``, ``ofd_detect_10db_one``
   * - R7-1
     - A wider neighbour at its mask reads closer (23.0 dB at 40 MHz, 21.5 dB at 80 MHz), and an 80 MHz one at -55 dBm a part counted DETECT at a 20 dB margin.
     - high
     - Default ``NBR_MARGIN`` 16 dB, onset level 11 dB under the margin, wider neighbours shaped to their own mask.
     - ``top-dir-neighbour-wide-40``, ``-80``, ``-160``, ``make top-neighbour-wide-full``, ``top-dir-neighbour-mask-40``, ``-80``, ``-160``
   * - R7-2
     - The fine window after a coarse step straddles the DC load (load at *e* + 257, ``cmd_fine`` near *e* + 496, first clean window near *e* + 753).
     - medium
     - Not changed, because a clean window costs about 270 cycles a coarse step and the RMS target is met (ADC notes, Limits of the acquisition).
     - ``make top-lock-full``, ``top-lock``
   * - R7-3
     - With CFO the L-STF is not mean-free over 256 samples, so the acquisition loads part of the packet as DC (-20.6 / -17.2 dB at +236 kHz, -26.4 / -22.2 dB without it).
     - medium
     - Not changed, listed in the known issues.
     - ``top-lock`` with ``--cfo`` and ``--dc_acq`` (ADC notes)
   * - R7-4
     - A lock at a 7.8 us deadline leaves 0.2 us of L-STF, too little for coarse CFO and timing.
     - medium
     - The demodulator gets the last 1.6 us of L-STF, deadline 6.4 us. The testbench demodulator needs 512 cycles of L-STF after the lock.
     - ``top-lock-settle-20`` to ``-160``, ``top-lock-settle-strong-160``, ``fsm_lock_deadline``
   * - R7-5
     - With the range in total power, an 80 or 160 MHz PPDU at -82 dBm reads 3 to 6 dB under ``DET_THRESH`` in the primary, so only the rise can start it.
     - medium
     - Not changed, because use case 1 gives total power. The lock figure at each width shows the result.
     - ``make top-lock-full-80``, ``-160``, ``top-lock-80``, ``top-lock-160``
   * - R7-6
     - A level held 1 dB under ``ED_THRESH`` reads at the threshold now and then and stays busy (about 87% of 1 ms signals).
     - medium
     - Not fixed, listed with ``top-cca-reaction``.
     - ``top-cca-reaction`` (known failure)
   * - R7-7
     - The deadline margin assumed a short delay to the saturation event, which fails for a large ``SAT_THRESH``.
     - low
     - The specification gives the margin as 1.6 us less the delay to the decision and names the loss at SIG.
     - ``top-lock-settle-40``, ``-80``, ``-160``
   * - R7-8
     - With ``SETTLE`` about 784 or more one INIT write empties every ring, and the Validity rule read every subchannel busy on an idle medium.
     - low
     - ``gdf_pwr`` marks blocks dropped for a step settle (a write in the cycle after ``cmd_init`` is the INIT write). A window emptied with no marked block keeps ``long_full`` and its powers, and one with a marked block reads busy.
     - ``top-cca-settle-idle``, ``top-review-ed-settle1023``, ``top-review-ed-interferer-settle1023``, ``pwr-emptied``
   * - R7-9
     - Above the largest settle count the lock formula and the deadline gave two pass criteria.
     - low
     - The limit is min(formula, 6.4 us), and the 99% target applies up to ``SETTLE`` = 192.
     - ``top-lock-settle-20`` to ``-160``
   * - R7-10
     - The ADC notes left out the ``DC_ACQ`` gating and placed the first corrected sample differently from the specification.
     - low
     - Notes and specification agree: no acquisition with ``DC_ACQ`` or ``DC_EN`` at 0, first corrected sample in *e* + 257.
     - ``adc-bitexact``
   * - R8-1
     - With the quiet runs gone, the estimate of an acquisition on packet samples is held after a strong PPDU until the INIT write, so ED reads it past one long window after a PPDU that ends in IGNORE, RIFS or by loss.
     - medium
     - None in this change, because a relearn after the energy would step the DC inside the windows that loss judges. Listed in the known issues.
     - ``top-recv-ed-after-acq``
   * - R8-2
     - A steady signal within 20/``SHORT_WIN`` MHz of the ADC's zero frequency passes absolute detect on P20 but reads low in the loss power, so its acquisition ends by loss and starts again from LISTEN (estimated for a -70 dBm tone 40 kHz off the carrier).
     - medium
     - None. Other signals in the interface specification states it, and the known issues list it.
     - not run
   * - R8-3
     - At a low gain thermal noise far below an LSB turns a fractional offset into ADC words that toggle by one LSB, which reads above ``LOSS_THRESH``, so the proviso of the loss bounds fails after a strong PPDU.
     - medium
     - None. The bounds keep their proviso, and the known issues give the cases.
     - ``top-recv-loss-dc-sweep`` (cases not judged, -25 to -15 dBm)
   * - R8-4
     - The *d* + 240 start of the bounds after a late DC load double-counts the filter span.
     - low
     - Not taken, because the late-load probe needed up to *d* + 223. It also found that until the gain is held the loop still moves the estimate, so the bounds run from the latest of *e*, *d* + 240 and the entry to the first state that holds the gain.
     - ``top-recv-loss-dc-late-load``
   * - R8-5
     - The noise reading of the loss power given as 10log10(1 - 1/``SHORT_WIN``) ignores the shape of the leg's noise near the ADC's zero frequency.
     - low
     - The specification gives about 0.3 dB at 20 MHz and less in wider channels.
     - estimate only
   * - R8-6
     - The loss difference *X* of a window of -32768 - 32768j samples under the alternating sign is 2^41, one past its 41 bits.
     - low
     - *X* is kept in 42 bits.
     - ``pwr-loss-range``
   * - R8-7
     - The carried fraction of the subtraction turns a held fractional estimate into whole-LSB steps whose lines reach the legs of 40 MHz and wider channels, where the loss power reads them after a strong PPDU.
     - medium
     - The estimate is rounded and subtracted whole, which leaves a constant offset of at most half an LSB.
     - ``top-recv-loss-dc-residue``, ``top-recv-loss-dc-sweep``
   * - A1
     - Thirteen thresholds, windows and steps were constants (neighbour hold 24, quiet count 8, rise wait 82, onset drop 11 dB and wait 4, IGNORE drop 20 dB, capture margin 6 dB, lock deadline 2047, history wait 255, DC acquisition 256, fine wait 16, RIFS window 28, template allowance 4).
     - medium
     - Shadowed fields in GUARD, MARGIN, LOCK_TIME, DC_ACQ_LEN and SAMPLES (0x194 to 0x1A4), reset to these values. The relock on-time limit stays fixed, because nothing is compared against it.
     - ``csr_regs``, ``top-regs``, ``top-dir-tuned-fields``, random ``ctlm_evt``, ``ctlm_fsm``, ``ctlm_gcl``, ``ctlm_ofd``, ``adc-bitexact``
   * - A2
     - The stream rules ORed the tags of a window and of dropped beats, so a lock and close in one window, or a reception dropped whole, took a neighbour's tags.
     - high
     - Events of a beat are read in time order and a reception without a beat is shown by ``RX_NUM``. ``gdf_chz_out`` combines event summaries, and the model, checker and ``chz_out`` proof follow.
     - ``top-dir-stream-merge``, ``chz_streams_merge``, ``make formal-chz_out``
   * - A3
     - Nothing asserted that relock pulses are at least L apart, which the channelizer needs.
     - medium
     - ``a_relock_spacing`` in the channelizer checker. The state machine notes (Relock spacing) show why the pulses keep it.
     - every top-level test, ``chz`` and ``chz_streams`` unit tests
