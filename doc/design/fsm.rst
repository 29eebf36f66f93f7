Receive state machine (gdf_fsm)
===============================

The state machine follows the flow of "Digital RF front end compatible with
various WiFi protocols", section 1.3, with the IGNORE state, the stream-open
and rx-open bits and the digital relock of this design. State codes are
``GDF_ST_*`` in ``gdf_defs.vh``.

Timing conventions
------------------

A decision taken in cycle *c* from the inputs of *c* changes the state at the
end of *c*. Every output is registered, so the pulses (``cmd_*``,
``corr_restart``, ``rx_lock``, ``rx_close``, ``rx_start``, ``rx_end``,
``cnt_inc``) are high in *c* + 1, the first cycle of the new state. Only
``swap`` is combinational and high in the decision cycle. A timer loaded with
T on entry reads T in the first cycle and expires in the decision of cycle
entry + T. ``ts_now`` times are compared as signed 24-bit differences, never
for equality.

Stream-open and rx-open bits
----------------------------

- ``rx_lock`` sets the stream-open bit and ``rx_close``, sent exactly once per
  ``rx_lock``, clears it. ``rx_lock_ts`` is the timestamp of the ``rx_lock``
  cycle and ``rx_lock_num`` = ``rx_num`` = previous number + 1 (modulo 16).
- ``rx_start`` sets the rx-open bit and ``rx_end`` clears it.
- An exit with the stream-open bit set sends ``rx_close``. A normal end has
  ``rx_close_abort`` = 0 and the reported PPDU end as ``rx_close_ts``, and any
  other exit ``rx_close_abort`` = 1 and ``ts_now`` of the decision cycle.
- An exit with the rx-open bit set sends ``rx_end`` with a reason.
- PD busy is set with the lock and cleared on every close and every entry to
  INIT or IGNORE.
- ``cmd_hold`` is high in OFDM_SIG, RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and
  IGNORE while ``enable`` is high, so no gain write falls in a lock window.

States
------

In every state ``enable`` low goes first to INIT (abort, reason DISABLE). Then
the swap is taken, in LISTEN or IGNORE only, when ``commit_pending`` and
``streams_idle`` are high and the stream-open bit is clear. It goes to INIT.

The flush counter is loaded with ``cfg_flush`` at a swap and in the first
cycle with ``enable`` high after reset or after ``enable`` was low. The
registered ``flushing`` is high exactly while it is not 0, and ``gdf_top``
drives the ``enable`` of ``gdf_evt`` low with it. The reset ``FLUSH`` of 2560
cycles is well above the refill of the measurement path (225 + 16 x 16 = 481
cycles at the default short window).

.. list-table::
   :header-rows: 1

   * - state
     - behaviour, in priority order
   * - INIT
     - with ``enable`` high: SETTLE, ``cmd_init`` in its first cycle
   * - SETTLE
     - LISTEN with ``corr_restart`` once a ``gcl_settle_done`` has been seen after the first cycle and the flush counter is 0
   * - LISTEN
     - ``evt_sat``: COARSE. ``evt_detect`` or ``evt_rise``: FINE, count mode. Both load the watchdog with ``cfg_wdog``
   * - COARSE
     - fresh loss: INIT. Watchdog 0: IGNORE, WATCHDOG. Lock deadline passed with ``ofd_detect``: IGNORE, LOCK_LATE. After ``gcl_settle_done`` (seen from the second cycle): ``evt_sat`` steps again, or ``short_full`` goes to FINE with ``cmd_fine``
   * - FINE
     - fresh loss: INIT. Watchdog: IGNORE. Lock deadline passed with ``ofd_detect``: IGNORE, LOCK_LATE. ``evt_sat`` and step < 3: COARSE. Loop mode with ``gcl_settled`` (not in the ``cmd_fine`` cycle): lock rules. Count mode: ``cmd_fine`` in the first cycle with ``short_full`` once at least ``cfg_fine_wait`` ``short_valid`` have been counted since entry. Full mode: ``cmd_fine`` when ``short_full``
   * - CLASSIFY
     - as FINE, with the lock rules on ``gcl_settled``
   * - OFDM_SIG
     - see OFDM_SIG, SIG timer ``cfg_sig_to`` from the lock cycle
   * - RX_HOLD
     - reported end reached: normal end. Loss: INIT, reason LOSS. Relock reports while the relock is pending
   * - DSSS_SFD
     - loss: INIT. Timer ``cfg_sfd_to`` from lock: TIMEOUT, IGNORE. SFD report ok: DSSS_HDR, not ok: SIG_FAIL, IGNORE
   * - DSSS_HDR
     - loss: INIT. Timer ``cfg_hdr_to`` from entry: TIMEOUT, IGNORE. Header ok: ``rx_start``, DSSS, end stored, RX_HOLD. Not ok: SIG_FAIL, IGNORE
   * - RIFS
     - loss: INIT. Timer ``cfg_rifs_wait`` from entry, then at each ``short_valid``: \|``p20_dbm`` - stored\| <= ``cfg_rifs_range`` goes to FINE (count mode, RIFS counted, watchdog loaded). ``cfg_rifs_win`` samples (28 at reset, 0 acts as 1) without a match: INIT
   * - IGNORE
     - loss against the IGNORE loss level: INIT. Stored end reached or timer ``cfg_ign_max``: INIT. Entered on the neighbour block and ``evt_nbr_quiet``: INIT. Rising edge of ``evt_sat`` with step < 3: COARSE. Rising edge of the capture rise: FINE, count mode, ``corr_restart``. ``evt_detect`` is not used

Further rules of the acquisition:

- Entering COARSE issues ``cmd_coarse`` and ``corr_restart``. With the step
  already 3 the machine counts SAT_STEP3 and goes to FINE instead, in full mode
  after a coarse step and in count mode from LISTEN or IGNORE.
- The watchdog runs once from LISTEN, IGNORE or RIFS through COARSE, FINE and
  CLASSIFY and is not reloaded inside that phase.
- The count-mode wait ``cfg_fine_wait`` (16 samples at reset) should be at
  least ``SHORT_WIN``, so the window holds only packet samples. It is a lower
  bound, because ``short_full`` can still be low after it (a window restarted
  by a settle).
- The ``p20_dbm`` of the lock cycle, an L-STF window after the fine write, is
  stored for RIFS and OBSS-PD.

The lock rules, with ``gcl_settled`` high, in priority order:

- ``evt_nbr_block`` goes to IGNORE without a count. A bit records this entry
  until IGNORE is left, and such an IGNORE goes to INIT on ``evt_nbr_quiet``
  (events notes), so the gain a strong neighbour left is restored.
- A second bit, cleared at every watchdog load and set by ``evt_nbr_seen`` in
  COARSE, FINE or CLASSIFY, takes the same path. It covers a neighbour that
  saturated the ADC and ended while the windows were empty after a write
  (design review L-4).
- ``ofd_detect``, or ``dss_detect`` with a DSSS lock allowed, while
  ``evq_room`` is low defers the lock (Event queue room).
- ``ofd_detect`` locks OFDM (OFDM_SIG, kind OFDM).
- ``dss_detect`` locks DSSS (DSSS_SFD) in 2.4 GHz with ``cfg_dsss_en``. In
  5 GHz it counts DSSS_5G and goes to IGNORE, and with ``cfg_dsss_en`` clear
  it goes to IGNORE without a count.
- FINE without a detector goes to CLASSIFY.

OFDM_SIG
--------

Priority: reported end reached (rx-open only) gives a normal end, then loss
(see hold-off), the SIG timer (TIMEOUT, IGNORE) and reports. The first report
must be an L-SIG, or an HT-SIG with format HT-GF. The relock reports follow.

.. list-table::
   :header-rows: 1

   * - report
     - action
   * - first report, ok = 0
     - SIG_FAIL, close abort, IGNORE
   * - first report HT-SIG, format HT-GF
     - ``rx_start``, HT, end stored, RX_HOLD. It counts as relocked, so a later relock report is stale
   * - first report L-SIG, format HT-MF, VHT, HE-SU, HE-ER-SU or HE-MU
     - ``rx_start`` (HT counted for HT-MF), end stored, SIG timer reloaded, stay
   * - first report L-SIG, any other format
     - ``rx_start``, LEGACY, end stored, RX_HOLD
   * - relock report, ok = 0
     - SIG_FAIL, ``rx_end`` SIG error, close abort, IGNORE
   * - HT-SIG
     - relock with ``fb_bw``
   * - VHT-SIG-A
     - VHT, relock with ``fb_bw``
   * - HE-SIG-A, OBSS-PD
     - HE, OBSS, ``rx_end`` OBSS, close abort, IGNORE
   * - HE-SIG-A otherwise
     - HE. HE-MU stores ``fb_bw`` and waits for HE-SIG-B (SIG timer reloaded), other formats relock
   * - HE-SIG-B
     - relock with the stored bandwidth

The relock reports act with the rx-open bit set, and in RX_HOLD until an OFDM
reception has been relocked. Any other kind (a DSSS header, for example)
counts STALE whatever its ok bit. OBSS-PD holds when ``cfg_color_en`` and
``cfg_obss_en`` are set, ``fb_bss_color`` != ``cfg_bss_color`` and the stored
lock ``p20_dbm`` < ``cfg_obss_thresh`` (signed). A relock sends ``cmd_relock``
with ``cmd_stf_ts`` = ``fb_field_end`` and ``cmd_ltf_ts`` = ``fb_field_end`` +
1280 and goes to RX_HOLD. ``gcl_relock_late`` counts LATE_RELOCK one cycle
later.

**Loss hold-off.** Before the first accepted report, loss is ignored while the
hold-off counter is not 0. It is loaded at the lock with 6400 + L +
``cfg_decode_max`` (L = 1216) and counts down. The L-STF starts before the
lock, so the L-SIG ends within 6400 cycles (20 us) and its report arrives
inside the hold-off.

**Short packets.** The end is stored as end - 1 and is reached when
``ts_now`` - (end - 1) >= 0, so ``rx_end`` falls in the cycle ``ts_now`` = end. An end
already past at the report gives ``rx_start`` and, in the next cycle,
``rx_end`` (END) with the reported end as close time. The end test comes
before loss in OFDM_SIG and RX_HOLD.

**Normal end.** ``rx_end`` END and a normal ``rx_close``, then RIFS (timer
``cfg_rifs_wait``, ``corr_restart``) if ``cfg_rifs_en``, else INIT.

DC loop hold
------------

``dc_hold`` is high in the cycle after a decision whose next state is COARSE or
FINE in count or full mode, in the cycle after ``nxt_fine`` is decided and in
the two cycles after ``cmd_fine``. The fine write lands in the next cycle and
its strobe brings the settle freeze of gdf_gcl. ``dc_hold`` is 0 while
``enable`` is low, and gdf_top ORs it into the ``dc_freeze`` of every chain.
``dc_restore`` pulses in the first cycle of every hold, and every gdf_adc then
returns to the estimate saved before the packet, because the loop has
followed the lowest L-STF tones while the packet was detected. The loop runs
again from the fine write on, and the hold does not stop the DC acquisition of
gdf_adc after each settle (ADC notes).

Feedback reports
----------------

A report is accepted when the stream-open bit is set and ``fb_rx_num`` equals
``rx_num``. Every report that does not act counts STALE: refused, of a kind
the state does not expect, or in a cycle with another exit (``enable`` low,
loss, a timeout, a watchdog, a normal end or a swap). IGNORE leaves at the end
stored from an accepted L-SIG, HT-SIG or header of the reception that entered
it, and the stored end is forgotten at every watchdog load.

Loss bound
----------

A bit is set in every cycle with ``evt_loss`` low and cleared in every cycle
with ``evt_loss`` high outside COARSE, FINE and CLASSIFY. In those three
states only a fresh loss (``evt_loss`` with the bit set) acts, because a level
carried in from LISTEN is stale. The later states act on ``evt_loss``
directly. The bounds:

- a fresh loss in COARSE, FINE or CLASSIFY, and loss in RX_HOLD, DSSS_SFD,
  DSSS_HDR, RIFS and OFDM_SIG outside the hold-off, reaches INIT or IGNORE
  within 2 cycles (one, or a normal end through RIFS and then INIT);
- with the hold-off, loss never stays high in a state after detect for more
  than 6400 + 1216 + ``cfg_decode_max`` + 3 cycles (73154 for the largest
  ``DECODE_MAX``), counted from the later of the lock and the first cycle of a
  fresh loss;
- a stale loss that never falls holds COARSE, FINE or CLASSIFY for at most
  ``cfg_wdog`` + 1 cycles (2^20 for the largest watchdog), then the watchdog
  goes to IGNORE and the loss to INIT;
- in IGNORE, loss reaches INIT in the next cycle.

``make formal`` proves these bounds and the rules of the IGNORE loss level
(``dv/formal/fsm_loss.sby``, k-induction of depth 6), and the bound checker
carries them as assertions.

IGNORE loss level
-----------------

The gain a strong packet leaves can put the primary noise above
``cfg_loss_thresh`` (-90.00 to -85.50 dBm after a -20 dBm packet), so in
IGNORE loss is also judged against the packet. The packet reference
``fsm_ign_ref_q`` is set to -2048 in every cycle that loads the watchdog.
Otherwise it takes ``p20_dbm`` when that is higher, in a cycle with
``short_valid`` and ``short_full`` high and ``gcl_settle_busy`` low.

The registered ``ign_loss_dbm`` is the reference of the cycle before minus
``cfg_ign_drop`` (80, 20 dB at reset), limited to -2048, and ``ign_loss_en``
is high in IGNORE. ``gdf_evt`` reads a sample below it as low (events notes,
Loss), and the loss goes to INIT, whose write returns to coarse step 0.

The noise stays below this level because the packet set the gain. The packet
is within a few dB of TA at the ADC after a fine write and at least about
-30 dBFS after a coarse step, more than 40 dB above the ADC noise in a 20 MHz
leg. A weak packet leaves the gain near step 0, where noise reads below
``cfg_loss_thresh``.

**Bound.** No gain write happens in IGNORE. With the last packet sample at the
ADC port in cycle *e*, its trace leaves the primary leg by *e* + 192, the
short window is full of noise by *e* + 192 + 16 x ``SHORT_WIN``, the update
follows 27 cycles later, loss rises ``cfg_loss_hold`` + 3 cycles after it and
INIT one cycle after that. IGNORE therefore ends by

    *e* + ``cfg_loss_hold`` + 16 x ``SHORT_WIN`` + 223

whatever the gain, if the noise reads below the loss level in force. This is
the bound of the interface specification (Ignored packets).

IGNORE capture
--------------

The capture reference ``fsm_cap_ref_q`` follows the next value of
``fsm_ign_ref_q`` outside IGNORE and holds in IGNORE. The capture rise is

  ``evt_rise`` & (``p20_dbm`` - ``fsm_cap_ref_q`` >= ``cfg_cap_margin``)

with the difference in 13 bits and the margin (24, 6 dB at reset)
zero-extended. IGNORE goes to FINE on its rising edge (``fsm_cap_rise_q``
holds the previous value), taken on the combined condition because
``evt_rise`` usually rises before the window is 6 dB above the reference. A
reference of -2048 lets every rise through. With the reference about 2 dB
above the mean of the ignored packet, a packet about 7 dB stronger is
captured.

Lock deadline
-------------

``fsm_late_q`` is loaded with ``cfg_lock_deadline`` (*D*, 2047 at reset) at
every watchdog load and reads 0 in the decision of cycle *a* + *D* + 1, where
*a* is the decision that began the acquisition. The last lock is decided in
*a* + *D*, with lock time *a* + *D* + 1 (6.4 us at reset), the limit of the
interface specification (RFIC gain port, Lock deadline).

- In COARSE, FINE and CLASSIFY, after the loss and watchdog rules,
  ``ofd_detect`` with the timer at 0 goes to IGNORE and pulses
  ``lock_late_inc`` in the first cycle of IGNORE. The rule does not wait for
  ``gcl_settled``, and ``cmd_hold`` cancels a fine write in flight.
- Without ``ofd_detect`` the acquisition goes on to a DSSS lock or the
  watchdog.
- Every exit towards a lock loads the timer (detect or rise in LISTEN,
  saturation in LISTEN or IGNORE, the capture rise and the RIFS match), so a
  capture gets a full deadline. ``fsm_deadline_reload``,
  ``top-ignore-capture`` and ``top-dir-rifs`` check this.

Event queue room
----------------

The reception event queue of ``gdf_chz`` holds eleven entries, and a lock
needs two (its own and its close). ``evq_room`` is high when the queue count
plus the ``rx_lock`` and ``rx_close`` pulses of the cycle is at most nine. A
lock with ``evq_room`` low is deferred:

- FINE goes to CLASSIFY and CLASSIFY stays, the lock rules run in every cycle
  and the lock is taken once ``evq_room`` is high with a detector still high;
- the watchdog keeps running, so a long deferral ends in IGNORE (WATCHDOG);
- ``lock_defer_inc`` pulses in the cycle after the first deferred decision of
  a run.

Locks and closes alternate and a lock is taken only with the stream closed, so
the queue count plus the pending pulses plus one for an open stream is at most
eleven in every cycle for any detector timing (``make formal-evq_bound``). A
deferral is not expected in operation (stream notes, Reception events).

Relock spacing
--------------

Two ``relock_valid`` pulses at the channelizer must be at least L apart
(channelizer notes, Relock). The machine gives at most one ``cmd_relock`` per
reception (``fsm_relocked_q``, cleared at the lock), only from a report taken
while the reception is open. ``gdf_gcl`` pulses ``relock_valid`` at most
``LOCK_TIME.HIST_WAIT`` + 2 cycles (257 at most) after the command, so at most
257 cycles after the close. The next OFDM lock comes at least 274 cycles after
the close (correlator restart), and its relock report needs the ``START`` beat,
offered no earlier than L after the lock. The next pulse therefore comes at
least L + 274 + 2 - 257 cycles after the first. ``a_relock_spacing`` of the
channelizer checker asserts the spacing in every simulation.

Counters
--------

``cnt_inc`` bit *j* is counter 4 + *j*, one-cycle pulses registered with their
event: LEGACY, HT, VHT, HE, DSSS and RX_START with ``rx_start`` or the report,
DSSS_5G, WATCHDOG, SIG_FAIL, TIMEOUT, OBSS, STALE, LATE_RELOCK, SAT_STEP3,
RX_ABORT (``rx_end`` with a reason other than END) and RIFS.
``lock_defer_inc`` drives counter 35 (LOCK_DEFER) and ``lock_late_inc``
counter 36 (LOCK_LATE).

Lock budget
-----------

The budget is derived from the rules at the defaults (settle 0.2 us, clip
window 0.1 us, short window 0.8 us, N = 16), not measured. The wait of *E*
(225 cycles, power notes) after each settle enters twice. ``top-lock``
measures the lock.

.. csv-table::
   :header-rows: 1

   "step, us",two coarse steps (-10 dBm),every coarse step (+5 dBm)
   first saturation,0.1,0.1
   "coarse steps, settle plus clip window each",0.6,0.9
   window full after the last settle (short window plus wait),1.5,1.5
   fine write (3 cycles) and settle,0.2,0.2
   "digital loop, wait plus N samples",1.5,1.5
   settled and locked,3.9,4.2

Without saturation the lock follows detect by about 2.5 us (16 samples, fine
write and settle, loop), if every sample after the fine write is within DEV.
Each write adds *S* - 64 cycles at settle count *S*. A packet that takes every
coarse step at once locks about 4\ *S* + 1049 cycles after its saturation
(2 x (*S* + 38), then *S* + 483 and *S* + 490), 4.1 us at *S* = 64, and
reaches the 2048-cycle deadline at *S* = 250. ``top-dir-plus5`` measured
3.22 us, so the budget's window waits are longer than the design's. The 192 of
the specification comes from the 4.8 us limit, not from this budget.

The fine write does not restart the OFDM detector (``corr_restart`` only on
entry to LISTEN, COARSE and RIFS and at the capture rise). A run of template
peaks bridges its blank at the 16-sample phase (OFDM detector notes,
Decision), so the budget holds for ``PEAKS`` = 1 and 2, and the second peak
costs its period only after a restart.
