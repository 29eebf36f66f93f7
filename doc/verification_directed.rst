Directed top-level tests
========================

The directed tests drive ``gdf_top`` on the harness of "Top-level
verification", one test for each corner case of the requirements, case of the
design review and sweep of the configuration. They are in
``dv/tb/test_directed.cpp``, ``test_directed_corner.cpp``,
``test_directed_drain.cpp`` and ``test_directed_sweep.cpp`` and listed in
``dv/tb/directed.list`` as ``top-dir-*`` with fixed seeds. One test runs alone
with::

    make tb-top
    build/tb-top/Vgdf_top --test dir-relock-80 --name top-dir-relock-80 --seed 49

The list also holds ``top-evq-burst`` (stream notes, Reception events),
``top-dir-stream-merge`` (stream notes, Beat tags) and
``top-dir-neighbour-40``, ``-80``, ``-160``, ``-onset``, ``-mask-*`` and
``-wide-*`` (events notes, "Top-level verification").

Times are ADC times in cycles (320 per microsecond, L = 1216). "The first beat
at or after *t*" on a stream of spacing *s* is the beat whose ``TS`` is the
smallest multiple of *s* not below *t*. Every test runs under the monitors of
the harness and every bound checker, and most take their swap from LISTEN
(``bring_up_running``).

Second-review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - test
     - stimulus and checks
     - measured
   * - ``dir-primary-swap``
     - 80 MHz, primary 0, a duplicated 100 us legacy packet at -68 dBm with ``PRIMARY`` = 3 committed 40 us in, beside a second model on the same seed without the commit. The swap (``SWAPPED`` polled every 3 cycles) comes within 40 cycles after the last ``tlast`` entered its FIFO, every ``p20`` and ``p80`` beat up to ``tlast`` equals the reference run, no DETECT, RISE, SAT or lock follows, and primary CCA is busy from the swap and idle once within the long window plus 0.4 us
     - swap 1 cycle after, 2001 ``p20`` and 8001 ``p80`` beats equal, idle at 4.08 us
   * - ``dir-sig-not-ok``, ``dir-sig-timeout``, ``dir-loss-before-sig``
     - -78 dBm legacy packet that locks and fails before ``rx_start`` (L-SIG ok = 0, no report for 80 us, or the signal cut at 12 us), then a -66 dBm packet 0.5 us after OFDM_SIG is left. No ``rx_start``, ``ABORT`` and ``tlast`` on every stream (at ``SIG_TO`` after the lock for the timeout), the next ``START`` with the next ``RX_NUM`` and a normal end, SIG_FAIL or TIMEOUT once, LOSS at least once
     - OFDM_SIG left 10240 cycles after entry on the timeout and 27.8 us after on the loss, next ``START`` 5.55, 5.15 and 5.30 us after the abort
   * - ``dir-htsig-timeout``
     - -68 dBm HT-MF packet whose HT-SIG report never comes: ``rx_start`` on the L-SIG report, ``rx_end`` reason timeout, TIMEOUT once, ``ABORT`` and ``tlast`` on every stream
     -
   * - ``dir-late-ack``
     - 24 us legacy ACK at -70 dBm, decode latency 2 us: ``rx_start`` and ``rx_end`` END in the next cycle, ``tlast`` without ``ABORT`` on the first beat at or after the PPDU end
     - report 1.76 us after the ACK ended
   * - ``dir-lock-extremes``
     - four legacy packets at -10 dBm and four at +5 dBm with multipath and CFO, each from reset: lock within 4.8 us, normal receptions
     - 3.91 to 4.09 us at -10 dBm, 4.37 to 4.43 us at +5 dBm
   * - ``dir-enable-backpressure``
     - -68 dBm packet with ``tready`` low from 0.6 us before to 0.2 us after the ``tlast`` offer, then one with a 3 us hold, each from reset. ``OFDM_EN`` is set exactly on the accepted beats from ``START`` to ``tlast``, ``ofdm_en`` is one interval from the ``START`` beat's ``TS`` + L (within one ``w160`` beat) to PPDU end + L, and ``tlast`` is on the first accepted beat at or after the end
     - ``START`` ``TS`` + L - 1 to PPDU end + L in both holds
   * - ``dir-relock-40``, ``-80``, ``-160``, ``-htmf``
     - VHT 40 MHz (primary 1), HE-SU 80 MHz (primary 2), VHT 160 MHz (primary 5), HT-MF 40 MHz (primary 0) at -68 dBm, decode latency 3.0 us, 4 dB stronger from the STF on. ``RELOCK`` on the first beat at or after the first LTF sample, no LATE_RELOCK, no strobe in the lock window, normal end, the STF at the old theta at least 2.5 dB over TD, and the reported leg within 1.5 dB of TD on every chain before the relock (6 us after the lock to the STF) and after it
     - at most 0.31, 0.23, 0.34, 0.24 dB before and 0.02, 0.04, 0.04, 0.03 dB after, STF 3.98 to 4.24 dB over TD at 40 MHz, report at field end + L + 952

Register fields
---------------

``dir-tuned-fields`` commits every field of GUARD, MARGIN, LOCK_TIME,
DC_ACQ_LEN and SAMPLES away from its reset value (``LOG2`` 9, ``DEADLINE``
2200, ``HIST_WAIT`` 200, ``IGN_DROP`` 18 dB, ``CAP_MARGIN`` 7 dB and so on)
before ``ENABLE``, then sends a -72 dBm legacy PPDU with L-SIG reported not ok
and a -66 dBm VHT PPDU (decode latency 3.0 us). The active copies must read
the written values, the first packet must go through IGNORE with one SIG_FAIL,
and the VHT packet must lock and end normally with no LATE_RELOCK. The
scoreboard checks the fields, because the model runs on the same values.

Requirement and architecture cases
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - test
     - stimulus and checks
     - measured
   * - ``dir-rifs``
     - ``RIFS_EN`` = 1, legacy packets at -72 and -68 dBm 2 us apart: two normal receptions, RIFS once, no strobe in the 2 us hold, no step 0 between them, the second lock within 4.8 us and its ``START`` after the first ``tlast`` with the next ``RX_NUM``
     - second lock at 3.23 us, the late report of the first packet counted in STALE
   * - ``dir-plus5``
     - +5 dBm legacy burst without multipath: coarse steps 1, 2 and 3 once each, in order, on all chains in one cycle, lock within 4.8 us
     - steps at 0.02, 0.34 and 0.66 us, lock at 3.22 us
   * - ``dir-greenfield40``
     - HT-GF 40 MHz at -68 dBm, primary 1: ``rx_start`` on the HT-SIG report, ``rx_end`` END at the PPDU end, HT counted and LEGACY not, ``tlast`` at the end, no ``RELOCK``
     - ``rx_start`` 5.8 us after the HT-SIG end
   * - ``dir-obss``
     - ``COLOR_EN``, ``OBSS_EN``, own color 5, ``OBSS_THRESH`` -62 dBm, an HE-SU of color 9 at -75 dBm and 160 us, then an own-color one at -72 dBm. ``rx_end`` OBSS-PD within 8 cycles of the HE-SIG-A report, OBSS once, one lock, ``ABORT`` and ``tlast``, primary CCA idle within 4 cycles and not busy again while on air, and the own-color packet ends normally with ``RELOCK`` on the first HE-LTF beat
     - ``rx_end`` one cycle after the report
   * - ``dir-wander``
     - OFDM-like signal, 8 us at -60.5 dBm, 150 us of a random walk between -63 and -61 dBm, then 70 us between -69 and -67 dBm: primary CCA busy once and never idle while wandering, idle once after the drop, no PD
     - busy after 3.29 us, no change while wandering
   * - ``dir-range-weak`` (``top-dir-range-90``, ``-86``)
     - 100 us legacy packet at -90 or -86 dBm (below ``DET_THRESH``) with multipath and CFO, noise at -95 dBm per 20 MHz. On every full-window update of the model's primary short-window reading in LISTEN the rules are detect at ``DET_THRESH`` and rise at ``RISE_THRESH`` (6 dB) over the reading 4 us earlier. LISTEN is left within 16 cycles of the first update that meets a rule, with that event counted, and not before. Without one there is no event, lock, strobe, ``rx_start`` or PD. A lock ends normally, and the primary ED stays idle
     - both taken by rise (6.0 and 7.75 dB), locks at 4.37 and 3.67 us
   * - ``dir-range-strong`` (``top-dir-range-plus10``)
     - four +10 dBm legacy packets with multipath and CFO, each from reset: coarse steps 1, 2 and 3 once each, in order, on all chains in one cycle, lock within the strong-signal bound (6.3 us at the reset ``SETTLE``), normal end
     - steps at 0.02, 0.34 and 0.66 us, locks at 3.22 to 3.26 us
   * - ``dir-secondary-ed-step``
     - 40 MHz, primary 0, ``ED_THRESH`` and ``S20_THRESH`` at -75 dBm (a secondary above -62 dBm clips at coarse step 0), a steady OFDM-like signal at -70 dBm on subchannel 1 for 220 us, primary packets at -45 dBm (step 1) and -20 dBm (steps 1 and 2). ED bit 1 and ``cca_sec20_busy`` busy two long windows after the secondary starts and unchanged to its end (design review row 10)
     - no change, ``ED_POWER1`` -70.25 dBm, both packets received
   * - ``top-dir-secondary-ed-step-62``
     - the same with the reset thresholds and the secondary at -57 dBm, which takes steps of its own, so each packet need only take a coarse step
     - no change, and the -20 dBm packet arrived in an acquisition of the secondary, locked at 7.96 us and got no ``rx_start``, as the model does
   * - ``dir-secondary-only``
     - 40 MHz, primary 0, a -50 dBm 20 MHz packet on subchannel 1: no lock, DETECT, RISE or PD, ``cca_sec20_busy`` and ED bit 1 busy from 40 us into the packet to its end
     - busy over the whole packet (``ED_POWER1`` -50.00 dBm)
   * - ``dir-ed-reaction``
     - steps at the ADC from noise to -61, -66, -40 dBm and noise, 30 us apart: ED bit 0 follows each step within one long window
     - 2.99, 2.79, 1.19 and 3.49 us
   * - ``dir-late-relock``
     - VHT 20 MHz at -68 dBm, decode latency 1 us past the on-time limit: LATE_RELOCK once, ``RELOCK`` from report - L to 83 cycles plus one beat after it (the history read takes at most 59 cycles), normal end, no strobe in the lock window
     - report 308 cycles late, ``RELOCK`` 96 cycles after report - L
   * - ``dir-stale-report``
     - an L-SIG report in LISTEN, then one with ok = 0 and the previous ``RX_NUM`` 1 us into OFDM_SIG of a -68 dBm packet: STALE +1 for each, no state change or SIG_FAIL, the packet received normally
     -
   * - ``dir-commit-before-enable``
     - 40 MHz, primary 1, committed with ``ENABLE`` = 0, then enabled, then a -70 dBm packet: the swap takes the program copy, SWAP once, normal reception
     -

Swap against full stream FIFOs
------------------------------

``dir-swap-drain`` commits a new ``MODE`` in 5 GHz at 20 MHz (mask 0xF to
0xD), 40 MHz (primary 0 to 1), 80 MHz (1 to 2) and 160 MHz (5 to 2) in
RX_HOLD of a -68 dBm legacy PPDU, with every ``tready`` low from 3 us before
the ``tlast`` offer (PPDU end + L) to 10 us after it. Two more cases commit in
LISTEN 2 us into an 8 us hold that starts after the ``tlast`` was taken
(20 MHz mask 0xF to 0xD, 160 MHz primary 2 to 7). After the hold ``tready`` is
high, or high 30% of the cycles for 8 us. It checks:

- in RX_HOLD, no swap inside the hold, then the swap no earlier than the
  ``tlast`` beat's entry (``TS`` + L) on every stream and within 40 cycles of
  the last one, so at 20 MHz that beat keeps the lane of the masked chain;
- in LISTEN, the swap within 40 cycles of the commit, inside the hold;
- after the hold, exactly 16 beats without ``GAP`` on every stream, then a
  ``GAP`` beat with ``tlast`` and ``OFDM_EN`` and no ``ABORT`` (no tag in
  LISTEN);
- each OVF counter equal to the beats missing from its ``TS`` sequence,
  ``STATUS.OVF`` set and cleared by W1C, SWAP once, the active ``MODE``;
- at 20 MHz, held ``p20`` beats keep the masked chain's lane and every beat
  written after the swap reads zero there;
- a normal reception before the swap and one on the new configuration, with
  the next ``RX_NUM``.

It takes 19 to 26 s of one core.

Configuration sweep
-------------------

``dir-sweep`` (``top-dir-sweep-1`` to ``-4``) takes every valid (BW, BAND,
PRIMARY) with the chain masks 0xF, 0x1, 0x5 and 0x8, 72 combinations. Each is
committed with the front end running, then a duplicated legacy packet of
24 us at -70 dBm is sent. It checks the swap (SWAP and the active ``MODE``),
the lock, a normal ``rx_start`` and ``rx_end``, no strobe on an inactive
chain, ``START`` on the first ``p20`` beat at or after the lock, the OFDM tag,
``RX_NUM`` against ``RX_STATUS``, ``tlast`` at the PPDU end on every stream,
and ``p20`` lanes zero exactly for the inactive chains. Measured: 72 of 72
locked at 2.08 to 2.34 us.

``dir-sweep-invalid`` commits all 46 invalid (BW, BAND, PRIMARY) with every
chain on, and ``CHAIN_MASK`` = 0, and expects each refused (``REFUSED`` set
and counted, no pending request, active ``MODE`` kept, no swap), then a valid
commit to go through. Measured: 47 of 47 refused.

``dir-sweep-carry`` (``dv/tb/test_sweep.cpp``) carries an interferer over the
swap into the primary (top-level notes, section "Configuration sweep").
``top-dir-sweep-neighbour-end`` runs the sweep shard of seed 602 that ends
with 160 MHz, primary 7, chain 2 and a saturating -48.7 dBm packet alone on
subchannel 2 (design review L-4). The seed is pinned because the case needs
the draws of the combinations before it.

Port tests
----------

The ``top-port-*`` lines (``dv/tb/test_ports.cpp``) drive each port of the
block at the edges of its rule, with the whole-block model beside the design.
The swap and drop cycles of a case are taken from the model in a first run on
the same seed, so a design that moved them shows as a divergence.

.. csv-table::
   :header: "test", "stimulus", "checks"

   "``top-port-apb``", "every word address with random ``pprot``, 400 random writes with every ``pstrb``, partial MODE writes against a pending request", "``pslverr`` from the map, unmapped words read 0, read-only words unchanged, strobed bytes only, VERSION 0x00010000"
   "``top-port-meet``", "a DETECT write, COMMIT, invalid MODE write, SWAPPED clear and counter clear 2 and 1 cycles before, in and after the swap cycle; an OVF clear in a drop cycle", "the meeting table of the specification in all 20 placements"
   "``top-port-streams``", "``tready`` toggling every cycle, long low stretches over START, ``tlast``, a whole reception and RELOCK, ENABLE low for 2 to 2,000 cycles, a chain-mask swap", "no drop while toggling, START and ``tlast`` moved with GAP, RX_NUM passed over for a lost reception, each OVF counter equal to the missing beats"
   "``top-port-rfic``, ``-settle0``", "SETTLE 1023 and 0, a STEP table with LNA-only and index-only steps, TA at both ends, per-chain levels", "one strobe cycle per step, masked chains never written, strobes at least max(SETTLE, 1) apart, a fine write at least max(SETTLE, 1) + 16 x SHORT_WIN after the write before it, index clamps at 0 and 127"
   "``top-port-cca``", "steady signals at +30 and +50 MHz through width and primary swaps and ENABLE low", "the exact ED and secondary word after each refill, busy from the swap to the refill"
   "``top-port-adc``", "single invalid cycles and stretches, full-scale bursts on a masked chain, three and four clips in a window", "CLIP and ADC_INVALID exact, invalid samples not clips, SAT on four clips only, none from a masked chain"
   "``top-port-fields-low``, ``-high``, ``-field-each-1`` to ``-3``", "every field at an end of its range at once, then 24 fields one at a time", "the swap of every word and every port against the model"
   "``top-port-commit-busy``, ``-enable-commit``, ``-fb-meet``", "COMMIT in COARSE, FINE, OFDM_SIG and IGNORE, across ENABLE low with FLUSH 0, an L-SIG against the ENABLE fall", "the swap only idle and drained, rx_end DISABLE, a report in or after the fall cycle STALE"

``top-port-rfic-settle0`` found a fault at ``SETTLE`` 0: COARSE left for FINE on
a short-window full flag that the 27-cycle power pipeline had not yet dropped
for the write, so the fine write was computed from the noise before the step.
A settle end now drops the flag for the updates in flight, as a clear does
(power notes), and the unit bench checks it with settles of 1 to 40 cycles
(``pwr-shortsettle``).

Control probes
--------------

The ``top-probe-*`` lines (``dv/tb/test_probe.cpp``) place a report, a write
or a packet in the exact cycle of a state change, found from a first run on
the same seed, and end each case with an audit of the 20 packet-type, exit and
swap counters.

.. csv-table::
   :header: "test", "stimulus", "checks"

   "``top-probe-fb-exit-order``, ``-fb-meet-loss``", "a report in the decision cycle of a SIG timeout, an ENABLE fall or a loss, and one cycle earlier", "STALE in the decision cycle, accepted one cycle earlier"
   "``top-probe-fb-end``, ``-fb-meet-end``", "an L-SIG around the end of a 24 us ACK; a VHT-SIG-A at *E* - 2 to *E* + 1 of a VHT cut at *E*", "rx_end at max(*e*, rx_start + 1); the report STALE from the normal-end decision cycle *E* - 1"
   "``top-probe-fb-meet-lock``", "an L-SIG with the new number in *t0* - 1, *t0* and *t0* + 1", "STALE before the lock, accepted from the lock cycle"
   "``top-probe-relock-edge``, ``-formats``", "a VHT-SIG-A at field end + L + 960 with HIST_WAIT 255, 64, 0; one PPDU of each OFDM format", "RELOCK on the first LTF beat or LATE_RELOCK, one type counter each"
   "``top-probe-obss-edge``", "an other-color HE-SU at the OBSS threshold and 0.25 dB above, OBSS_EN clear, own color", "OBSS-PD exit within 8 cycles of the report only above the threshold"
   "``top-probe-rifs-range``, ``-window``, ``-strong``, ``-tail``", "a second legacy PPDU 2 us after the first at -13 to +14 dB, RIFS_WIN 0, WAIT 0", "RIFS only within RANGE, no match on the PPDU that just ended"
   "``top-probe-swap-wait``, ``-commit-swap``", "a primary change committed in RX_HOLD of a RIFS pair and in OFDM_SIG, a second COMMIT around the swap cycle", "the swap after the last ``tlast`` entry, one or two swaps as the map gives"
   "``top-probe-dsss-fail``, ``-dsss-off``", "DSSS with SFD or header not found, DSSS in 5 GHz and with DSSS_EN clear", "no rx_start, abort ``tlast``, IGNORE, STALE and DSSS_5G counts"
   "``top-probe-lock-window``, ``-loss-bound``", "0 dBm bursts inside a lock window with CHAIN_GAIN read back; loss at SHORT_WIN 4 and 32 with LOSS_HOLD 0 to 65535", "no analog change in the window, THETA only at the relock; INIT within LOSS_HOLD + 16 x SHORT_WIN + 223 of the loss"
   "``top-probe-enable-lock``", "``ENABLE`` falling in *t0* - 1, *t0* and *t0* + 1 of a legacy lock and of a DSSS lock on a p80 and a w160 beat, then a legacy PPDU", "no lock with ``ENABLE`` low, START and an abort ``tlast`` or the reception lost whole, nothing after the first beat at or after the fall but the beat whose window holds the close"
   "``top-probe-gf40-24``, ``-strong-counts``, ``-ed-rule``", "a 24 us HT-GF NDP, +5 and +25 dBm bursts, a level wandering across ED_THRESH with HYST 0 and 255", "the late-close ``tlast`` rule, coarse steps 1 to 3, the ED rule on every full block"

Results
-------

The 48 lines of the list other than ``top-probe-*`` and ``top-port-*`` pass
on the RTL of commit 8b4ce31 (``python3 dv/scripts/run_tests.py --jobs 2
dv/tb/directed.list``, 861 CPU seconds on a machine shared with layout runs),
and the measured figures above are from that run. It also gave:

- ``top-evq-burst``: 10 events pending at once, locks 288 cycles apart;
- ``top-dir-neighbour-40``, ``-80``, ``-160`` and ``-onset``: 7, 21, 49 and
  36 neighbour packets with no primary DETECT, RISE, lock or PD and each ED
  bit set;
- ``top-dir-swap-drain``: the swap 3 to 5 cycles after the last ``tlast``
  entry, no divergence;
- ``top-dir-sweep-carry``: IGNORE left 5.16 us after the interferer against a
  bound of 5.49 us.

Limits of these tests
---------------------

- The swap cycle is known only between two ``STATUS`` reads 3 cycles apart,
  and the reference comparison of ``dir-primary-swap`` covers ``p20`` and
  ``p80`` only.
- The CCA refill bound after a swap (long window plus 0.4 us) and the 83
  cycles plus one beat of ``dir-late-relock`` are our readings, because the
  specification gives no cycle.
- ``dir-lock-extremes`` has four packets a level, so its figures are worst
  cases of a small sample.
- Relock RMS is measured without multipath, from the first LTF to the end.
- ED reaction is timed from the first sample of the new waveform, and the
  stimulus ramps the level in over about 0.3 us, which counts against the
  design.
- The ``dir-wander`` walk stays 2 dB from the idle threshold, because a 4 us
  estimate of this signal spreads by about 0.5 dB, so it does not show
  chatter within 1 dB of the threshold.
- Greenfield, OBSS, RIFS, stale, relock and sweep packets stay below about
  -66 dBm so that they do not saturate. Saturating packets are the subject of
  ``dir-lock-extremes``, ``dir-plus5``, ``dir-wander`` and ``dir-ed-reaction``.
- The sweep sends OFDM only, so DSSS is not swept over the 2.4 GHz
  combinations.
