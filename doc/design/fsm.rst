Receive state machine (gdf_fsm)
===============================

The state machine follows the flow of "Digital RF front end compatible with
various WiFi protocols", section 1.3, with the IGNORE state, the stream-open
and rx-open bits and the digital relock of this design. State codes are
``GDF_ST_*`` in ``gdf_defs.vh``, and the externally visible rules are in the
interface specification (Output streams, Demodulator feedback port, MAC
outputs, Ignored packets, Lock deferral).

Timing conventions
------------------

A decision in cycle *c* changes the state at the end of *c*, and its
registered pulses (``cmd_*``, ``corr_restart``, ``rx_lock``, ``rx_close``,
``rx_start``, ``rx_end``, ``cnt_inc``) are high in *c* + 1. Only ``swap`` is
combinational, high in the decision cycle. A timer loaded with T on entry
expires in the decision of cycle entry + T. ``ts_now`` times are compared as
signed 24-bit differences.

Stream-open and rx-open bits
----------------------------

- ``rx_lock`` sets the stream-open bit and ``rx_close`` (exactly one per
  ``rx_lock``) clears it. ``rx_lock_ts`` is the ``rx_lock`` cycle and
  ``rx_lock_num`` = ``rx_num``.
- ``rx_start`` sets the rx-open bit and ``rx_end`` clears it.
- Every exit with the stream-open bit set sends ``rx_close``, with
  ``rx_close_abort`` and ``rx_close_ts`` as the interface specification gives
  the close (Output streams, Receptions), and every exit with the rx-open bit
  set sends ``rx_end`` with a reason.
- PD busy is set with the lock and cleared on every close and every entry to
  INIT or IGNORE.
- ``cmd_hold`` is high in OFDM_SIG, RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and
  IGNORE while ``enable`` is high.

States
------

In every state ``enable`` low goes first to INIT (reason DISABLE), and then
the swap goes to INIT, taken in LISTEN or IGNORE when ``commit_pending`` and
``streams_idle`` are high and the stream-open bit is clear. The flush counter
is loaded with ``cfg_flush`` at a swap and in the first cycle with ``enable``
high after reset or after ``enable`` was low. ``flushing`` is high exactly
while it is not 0, and ``gdf_top`` drives the ``enable`` of ``gdf_evt`` low
with it.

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
     - acquisition exits (below). After ``gcl_settle_done`` (seen from the second cycle): ``evt_sat`` steps again, or ``short_full`` goes to FINE with ``cmd_fine``
   * - FINE
     - acquisition exits. ``evt_sat`` and step < 3: COARSE, a restart at step 0. Loop mode with ``gcl_settled`` (not in the ``cmd_fine`` cycle): lock rules. Count mode: ``cmd_fine`` in the first cycle with ``short_full`` once at least ``cfg_fine_wait`` ``short_valid`` have been counted since entry. Full mode: ``cmd_fine`` when ``short_full``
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
     - loss: INIT. Timer ``cfg_rifs_wait`` from entry, then at each ``short_valid`` the RIFS match (below): FINE in loop mode with ``cmd_fine`` (RIFS counted, watchdog loaded), INIT or wait
   * - IGNORE
     - loss against the IGNORE loss level: INIT. Stored end reached or timer ``cfg_ign_max``: INIT. Entered on the neighbour block and ``evt_nbr_quiet``: INIT. Rising edge of ``evt_sat`` with step < 3: COARSE. Rising edge of the capture rise: FINE, count mode, ``corr_restart``. ``evt_detect`` is not used

- The acquisition exits of COARSE, FINE and CLASSIFY come first: a fresh loss
  goes to INIT, the watchdog at 0 to IGNORE (WATCHDOG), and ``ofd_detect``
  past the lock deadline to IGNORE (LOCK_LATE).
- Entering COARSE issues ``cmd_coarse`` and ``corr_restart``. With the step
  already 3 the machine counts SAT_STEP3 and goes to FINE instead, in full mode
  after a coarse step and in count mode from LISTEN or IGNORE.
- An acquisition begins at the exit from LISTEN, IGNORE or RIFS, and again at
  a restart, a saturation in FINE or CLASSIFY while ``gcl_step`` is 0 (the
  cycle two cycles before the strobe of coarse step 1). Each beginning loads
  the watchdog with ``cfg_wdog``, the lock deadline, the neighbour level and
  the packet references, and forgets the stored end, because the saturating
  packet need not be the one the running acquisition found. The watchdog runs
  through COARSE, FINE and CLASSIFY. A step to coarse step 2 or 3 loads
  nothing, and as only INIT writes step 0, an acquisition restarts at most
  once.
- ``short_full`` can still be low after the count-mode wait (a window
  restarted by a settle), so the wait is a lower bound.
- The ``p20_dbm`` of the lock cycle is stored for RIFS and OBSS-PD.

The lock rules, with ``gcl_settled`` high, in priority order:

1. ``evt_nbr_block`` goes to IGNORE without a count. A bit marks this entry
   until IGNORE is left, and enables the exit on ``evt_nbr_quiet``.
2. The neighbour level over the packet reference (below) takes the same path.
3. ``ofd_detect``, or ``dss_detect`` with a DSSS lock allowed, with
   ``evq_room`` low defers the lock (Event queue room).
4. ``ofd_detect`` locks OFDM (OFDM_SIG, kind OFDM).
5. ``dss_detect`` locks DSSS (DSSS_SFD) in 2.4 GHz with ``cfg_dsss_en``. In
   5 GHz it counts DSSS_5G and goes to IGNORE, and with ``cfg_dsss_en`` clear
   it goes to IGNORE without a count.
6. FINE without a detector goes to CLASSIFY.

Neighbour level
---------------

The windows are empty for the settle span after every gain write, so a
neighbour can end unseen and let its ``evt_nbr_block`` hold run out before the
lock decision. The acquisition therefore keeps its highest neighbour level and
compares it with the packet reference (IGNORE loss level) at the lock decision.
Comparing with the packet rather than with the primary reading of the same
update keeps a neighbour that began before the primary packet from being
measured against the noise ahead of it. Three registers carry the rule.

- ``fsm_nbr_start_q`` (2 bits) shifts in ``nxt_load_wdog`` every cycle, so in
  cycle *t* it holds the start decisions of *t* - 1 and *t* - 2.
- ``fsm_nbr_level_q`` (12 bits, signed, 0.25 dB) is set to -2048 in every
  cycle with ``nxt_load_wdog`` (the decisions that load the watchdog, as the
  packet reference). Otherwise in cycle *t* it takes ``evt_nbr_level`` when
  ``evt_nbr_take`` is high, the state is COARSE, FINE or CLASSIFY,
  ``fsm_nbr_start_q`` is 0 and ``evt_nbr_level`` > ``fsm_nbr_level_q``.
- ``fsm_nbr_over_q`` is cleared in every cycle with ``nxt_load_wdog`` and
  otherwise set to ``fsm_nbr_level_q`` - ``fsm_ign_ref_q`` >
  ``cfg_nbr_margin``, formed in 13 bits with both values and the margin
  sign-extended, from the register values of the same cycle.

``evt_nbr_take`` and ``evt_nbr_level`` come two cycles after the
``short_valid`` of their update (events notes, Latency summary). The level
thus holds exactly the updates read in a cycle *u* > *d*, with *d* the latest
start decision, up to the cycle the acquisition leaves COARSE, FINE and
CLASSIFY, the same start as the packet reference. With *L* the cycle of a lock decision,
rule 2 reads ``fsm_nbr_over_q`` of *L*, which compares ``fsm_nbr_level_q`` and
``fsm_ign_ref_q`` of *L* - 1. That level holds the updates read up to *L* - 4,
and that reference the updates up to *L* - 2. A coarse step 2 or 3 keeps the
level, so a neighbour read while the primary window still held noise is
compared with the strong packet that joins the acquisition later.

``make unit-fsm`` test ``fsm_nbr_level`` drives ``evt_nbr_level`` and
``evt_nbr_take`` and keeps its own copy of the level and the reference. It
checks a level at the reference plus the margin (lock) and 0.25 dB above it
(IGNORE), a level without the take flag, levels that arrive 0, 1, 2 and 3
cycles after a detect decision (only the last is taken), the reset at a
restart at coarse step 1 and a level taken after it, and a level read on
primary noise followed by a coarse step 2 to a -20 dBm primary (lock) and to a
-75 dBm one (IGNORE).

OFDM_SIG
--------

Priority: reported end reached (rx-open only) gives a normal end, then loss
(see hold-off), the SIG timer (TIMEOUT, IGNORE) and reports. The first report
must be an L-SIG, or an HT-SIG with format HT-GF. The relock reports act with
the rx-open bit set, and in RX_HOLD until an OFDM reception has been relocked.
A report of any other kind counts STALE whatever its ok bit.

.. list-table::
   :header-rows: 1

   * - report
     - action
   * - first report, ok = 0
     - SIG_FAIL, close abort, IGNORE
   * - first report HT-SIG, format HT-GF
     - ``rx_start``, HT, end stored, RX_HOLD, counted as relocked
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

OBSS-PD holds with ``cfg_color_en`` and ``cfg_obss_en`` set, ``fb_bss_color``
!= ``cfg_bss_color`` and the stored lock ``p20_dbm`` < ``cfg_obss_thresh``
(signed). A relock sends ``cmd_relock`` with ``cmd_stf_ts`` = ``fb_field_end``
and ``cmd_ltf_ts`` = ``fb_field_end`` + 1280 and goes to RX_HOLD.
``gcl_relock_late`` counts LATE_RELOCK one cycle later.

- **Loss hold-off.** Before the first accepted report, a loss in cycle *x*
  ends the reception at once when *x* - *t0* < ``cfg_loss_hold`` + 4416 (*t0*
  the lock time), and is ignored from then until *x* - *t0* = 6400 + L +
  ``cfg_decode_max`` (L = 1216), so that the late L-SIG report of a short
  PPDU still gives ``rx_start`` and its ``rx_end``. A PPDU locked more than
  2048 cycles after its start is lost at its SIG, so the energy of one that
  can still be received lasts to *t0* + 4351 or later. Its loss comes at
  least ``cfg_loss_hold`` + 65 cycles after its last sample (newest leg tap
  34 cycles after the ADC port, update 27, loss 3, plus one), and an earlier
  loss cannot be followed by its L-SIG. ``fsm_holdoff_q`` is loaded in the
  lock decision with 6400 + L + ``cfg_decode_max`` and counts down to 0. The
  load less the count is the age of the lock, and the loss waits while the
  count is not 0 and the age is at least ``cfg_loss_hold`` + 4416.
- **End.** The end is stored as end - 1 and is reached when ``ts_now`` - (end
  - 1) >= 0, so ``rx_end`` falls in the cycle ``ts_now`` = end. An end already
  past at the report gives ``rx_end`` (END) in the cycle after ``rx_start``,
  with the reported end as close time. The end test comes before loss in
  OFDM_SIG and RX_HOLD.
- **Normal end.** ``rx_end`` END and a normal ``rx_close``, then RIFS (timer
  ``cfg_rifs_wait``, ``corr_restart``) with ``cfg_rifs_en``, else INIT.

RIFS match
----------

RIFS holds the gain of the ended PPDU and compares the next packet with the
``p20_dbm`` stored at the lock. The compare is made only on a window that
holds the new packet alone. For a while after the end the windows still hold
the tail of the ended PPDU, and around the new packet's start they are still
filling with it. A match on either would let ``cfg_rifs_range`` bound the new
packet from one side only.

Two registers carry the rule. Both run in every state, so a report that comes
well after the reported end loses nothing.

- ``fsm_rifs_run_q`` counts consecutive updates (``short_valid``) with
  \|``p20_dbm`` - stored\| <= ``cfg_rifs_range``, each compared with the value
  stored in its own cycle. It saturates at 63 and clears on an update outside
  the range.
- ``fsm_rifs_clean_q`` is high in cycle *c* when ``ts_now`` - end >= 32W +
  448, with end the reported PPDU end (``fsm_end_q``, the value as reported)
  and *W* the ``short_win`` of gdf_pwr (4 to 32). It is registered from
  ``end_diff`` of the cycle before.

Once the timer has run out, every update in RIFS is decided in this order:

- in range, with at least *W* + 12 updates in range before it and
  ``fsm_rifs_clean_q`` high: FINE in loop mode with ``cmd_fine``, RIFS
  counted, watchdog and lock deadline loaded;
- out of range, from the ``cfg_rifs_win``-th update after the timer ran out
  on (0 acts as 1): INIT;
- otherwise RIFS goes on.

The window of an update in cycle *c* holds ADC samples *c* - 16W - 236 to *c*
- 61 (power notes, *E* = 225 plus the 27 cycles of the update). The oldest of
the *W* + 13 updates of a match therefore starts 32W + 448 - 16(W + 12) - 16W
- 236 = 20 cycles after the end. It read in range, so it already held the new
packet, because noise more than ``cfg_rifs_range`` below the stored level
reads out of range. The newest window starts 16(W + 12) - 16W - 175 = 17 cycles after the
newest sample of that oldest window, so it holds nothing but the new packet.
A packet more than ``cfg_rifs_range`` away passes through the range for fewer
than *W* + 13 updates while its window fills, and the first update out of
range after ``cfg_rifs_win`` sends it to INIT. A run in range that has begun
by then goes on to its match, so RIFS lasts at most ``cfg_rifs_win`` + *W* +
12 updates after the wait, or up to the first clean update when that is
later. Noise that reads within range of a weak stored level is matched as
before.

The match takes the fine gain at once, as the exit from COARSE does, because
the run and clean rules already keep every sample but the new packet's out of
its window. ``cmd_fine`` is high in the cycle after the matching update, with
``cmd_hold`` already low, and gdf_pwr holds the reading of that update until
the next one 16 cycles later, so gdf_gcl computes the write from it. No
``cfg_fine_wait`` updates are counted. The DC loop hold is that of any fine
write (below). There is no ``corr_restart``, because the correlator restarted
at the RIFS entry, and no ``short_full`` test, because no gain is written in
RIFS and so no settle restarts the windows. ``make unit-fsm`` tests
``fsm_rifs_fine``, ``fsm_rifs`` and ``fsm_rifs_window`` check the write in the
first FINE cycle, and ``fsm_rifs_fine`` also checks the hold and a single
write.

At the reset values a legacy PPDU 2 us after the end is matched 1.9 to 2.2 us
after its start in ``top-dir-rifs``. A PPDU 14 dB stronger goes to
INIT 1078 cycles after the end (``top-probe-rifs-strong``), and with
``cfg_rifs_wait`` 0 and noise after the end RIFS goes to INIT on the
``cfg_rifs_win``-th update (``top-probe-rifs-tail``). ``make unit-fsm`` test
``fsm_rifs_window`` works the rule update by update for a tail, a rising
stronger packet, steps within range at *W* = 4, 16 and 32, a level held
through the end and a report 1500 cycles after the end. Three of its cases
hold the level and place an update exactly 32W + 447 (*W* = 4 and 16) or
32W + 448 cycles after the end, one cycle short of the clean bound and on
it.

DC loop hold
------------

``dc_hold`` is high in the cycle after a decision whose next state is COARSE or
FINE in count or full mode, in the cycle after ``nxt_fine`` is decided (the
exit from COARSE, the RIFS match and the count and full mode writes) and in
the two cycles after ``cmd_fine``, and 0 while ``enable`` is low. gdf_top ORs
it into the ``dc_freeze`` of every chain, and the settle freeze of gdf_gcl
follows from the fine write in the next cycle. ``dc_restore`` pulses in the
first cycle of every hold, and every gdf_adc returns to the estimate saved
before the packet, because the loop has followed the lowest L-STF tones while
the packet was detected. The hold does not stop the DC acquisition after a
settle (ADC notes).

Feedback reports
----------------

Reports are accepted and counted STALE as the interface specification gives
(Demodulator feedback port). A swap or a normal end in the report cycle also
makes it STALE. IGNORE leaves at the end stored from an accepted L-SIG, HT-SIG
or header of the reception that entered it, and every watchdog load forgets
the stored end.

Loss bound
----------

A bit is set in every cycle with ``evt_loss`` low and cleared in every cycle
with ``evt_loss`` high outside COARSE, FINE and CLASSIFY. In those three
states only a fresh loss (``evt_loss`` with the bit set) acts, and the later
states act on ``evt_loss`` directly. The bounds:

- a fresh loss in COARSE, FINE or CLASSIFY, and loss in RX_HOLD, DSSS_SFD,
  DSSS_HDR, RIFS and OFDM_SIG outside the hold-off, reaches INIT or IGNORE
  within 2 cycles;
- no loss stays high in a state after detect for more than 6400 + 1216 +
  ``cfg_decode_max`` + 3 cycles (73154 for the largest ``DECODE_MAX``),
  counted from the later of the lock and the first cycle of a fresh loss;
- a stale loss holds COARSE, FINE or CLASSIFY for at most ``cfg_wdog`` + 1
  cycles after the latest watchdog load (2^20 for the largest watchdog), then
  the watchdog goes to IGNORE and the loss to INIT. In the block a restart
  writes the gain, which clears the loss level (events notes, Loss), so no
  stale loss spans a restart;
- a loss in OFDM_SIG before the first report and before *t0* +
  ``cfg_loss_hold`` + 4416 reaches INIT in the next cycle;
- in IGNORE, loss reaches INIT in the next cycle.

``make formal`` proves these bounds and the IGNORE loss level rules
(``dv/formal/fsm_loss.sby``, k-induction of depth 6, the early loss at the
reset ``cfg_loss_hold``), and the bound checker asserts them.

IGNORE loss level
-----------------

The packet reference ``fsm_ign_ref_q`` is set to -2048 in every cycle that
loads the watchdog, and otherwise takes ``p20_dbm`` when that is higher in a
cycle with ``short_valid`` and ``short_full`` high and ``gcl_settle_busy`` low.
``ign_loss_dbm`` is the reference of the cycle before minus ``cfg_ign_drop``,
limited to -2048, and ``ign_loss_en`` is high in IGNORE (events notes, Loss).

After a -20 dBm packet the primary noise reads -90.00 to -85.50 dBm, above
``cfg_loss_thresh``, so IGNORE needs this level. Noise reads below it because
the packet set the gain: the packet is within a few dB of TA at the ADC after
a fine write and at least about -30 dBFS after a coarse step, more than 40 dB
above the ADC noise in a 20 MHz leg.

**Bound.** No gain write happens in IGNORE. The last packet sample is at the
ADC port in cycle *e* and is taken at the edge that ends it. The leg sample of
a ``meas_valid`` cycle *u* is made of the ADC samples *u* - 225 to *u* - 34
(*E* of the power notes, the 34 cycles to the beat timestamp and the 192-tap
prototype), so the last leg sample that holds packet energy is that of the
last ``meas_valid`` cycle at or before *e* + 225. The steps from it are:

.. csv-table::
   :header-rows: 1

   step,cycles after the step before
   "last leg sample with packet energy, ``meas_valid`` cycle *e* + 225 - *k* (*k* = 0 to 15)",225 - *k* after *e*
   first update with noise alone in the short window,16 x ``SHORT_WIN``
   its ``short_valid``,27
   ``evt_loss`` high (stage 1 register, the armed flag and ``cfg_loss_hold`` counts),``cfg_loss_hold`` + 3
   first INIT cycle,1
   ``rfic_strobe`` of coarse step 0,2
   ``settle_done``,"max(``cfg_settle``, 1)"
   ``fsm_settle_seen_q``,1
   first LISTEN cycle,1

The worst case is *k* = 0, an *e* with *e* + 225 on a ``meas_valid`` cycle,
and the other 15 phases of *e* come 1 to 15 cycles earlier. INIT then follows
*e* by ``cfg_loss_hold`` + 16 x ``SHORT_WIN`` + 256 at most, the IGNORE bound
of the interface specification (Ignored packets), and LISTEN by
``cfg_loss_hold`` + 16 x ``SHORT_WIN`` + 260 + max(``cfg_settle``, 1), the
LISTEN bound (RFIC gain port). A packet strong enough that its last window
still reads above the loss level meets both bounds with no cycle to spare.
Loss in RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and OFDM_SIG outside the hold-off
reaches INIT by the same bound.

A read of ``RX_STATUS`` in the access phase of cycle *c* shows the state of
cycle *c* - 1. A testbench that polls every two cycles therefore sees a LISTEN
entered on the bound one cycle after it when its samples fall on the other
parity, and its check must allow that cycle.

A loss that waits for the first report of an OFDM reception acts once the
report is taken. With the report accepted in cycle *r*, ``rx_start`` comes in
*r* + 1, RX_HOLD (or OFDM_SIG for an HT-MF, VHT or HE L-SIG) decides the loss
in *r* + 1, ``rx_end`` and the first INIT cycle come in *r* + 2, the strobe in
*r* + 4 and LISTEN in *r* + 6 + max(``cfg_settle``, 1).

Loss reads the loss power of the power unit, which a DC offset constant over
its window leaves unchanged, so both bounds hold with the DC loop off or held
whatever the offset. A DC acquisition load makes ``gdf_evt`` skip the windows
that straddle it, which moves the start of a bound past *e* when the load comes
late (interface specification, RFIC gain port).

IGNORE capture
--------------

The capture reference ``fsm_cap_ref_q`` follows the next value of
``fsm_ign_ref_q`` outside IGNORE and holds in IGNORE. IGNORE goes to FINE on
the rising edge (``fsm_cap_rise_q`` holds the previous value) of

  ``evt_rise`` & (``p20_dbm`` - ``fsm_cap_ref_q`` >= ``cfg_cap_margin``)

formed in 13 bits with the margin zero-extended. A reference of -2048 lets
every rise through.

Lock deadline
-------------

``fsm_late_q`` is loaded with ``cfg_lock_deadline`` (*D*) at every watchdog
load and reads 0 in the decision of cycle *a* + *D* + 1, where *a* is the
decision that began the acquisition, so the last lock is decided in *a* + *D*
with lock time *a* + *D* + 1 (interface specification, RFIC gain port).

- In COARSE, FINE and CLASSIFY, after the loss and watchdog rules,
  ``ofd_detect`` with the timer at 0 goes to IGNORE and pulses
  ``lock_late_inc`` in the first cycle of IGNORE, without waiting for
  ``gcl_settled``. ``cmd_hold`` cancels a fine write in flight.
- Without ``ofd_detect`` the acquisition goes on to a DSSS lock or the
  watchdog.
- Every beginning of an acquisition loads the timer (detect or rise in
  LISTEN, saturation in LISTEN or IGNORE, the capture rise, the RIFS match and
  the restart at coarse step 1). A saturation in IGNORE loads it at any step
  below 3, so a capture at coarse step 1 or 2 starts its own acquisition.
  ``fsm_deadline_reload`` (with captures out of IGNORE at steps 0, 1 and 2),
  ``fsm_sat_restart``, ``top-ignore-capture`` and ``top-dir-rifs`` check the
  reload.

Event queue room
----------------

``evq_room`` from ``gdf_chz`` is high when the queue count plus the
``rx_lock`` and ``rx_close`` pulses of the cycle is at most nine (eleven
entries, two per lock). A deferred lock stays in CLASSIFY (FINE goes to
CLASSIFY) with the lock rules run in every cycle and the watchdog running.
``lock_defer_inc`` pulses in the cycle after the first deferred decision of a
run. Locks and closes alternate and a lock needs a closed stream, so the queue
count plus the pending pulses plus one for an open stream is at most eleven in
every cycle (``make formal-evq_bound``).

Relock spacing
--------------

Two ``relock_valid`` pulses must be at least L apart (channelizer notes,
Relock). The machine gives at most one ``cmd_relock`` per reception
(``fsm_relocked_q``, cleared at the lock), from a report taken while the
reception is open. Its ``relock_valid`` comes at most
``LOCK_TIME.HIST_WAIT`` + 2 cycles (257 at most) after the command, so at most
257 cycles after the close. The next OFDM lock comes at least 274 cycles after
the close (correlator restart), and the next relock report no earlier than L
after that lock (its ``START`` beat). The pulses are therefore at least
L + 274 + 2 - 257 cycles apart, which ``a_relock_spacing`` asserts in every
simulation.

Counters
--------

``cnt_inc`` bit *j* drives counter 4 + *j* (interface specification, table
Counters, 4 to 19) as a one-cycle pulse registered with its event.
``lock_defer_inc`` drives counter 35 (LOCK_DEFER) and ``lock_late_inc``
counter 36 (LOCK_LATE).

Lock budget
-----------

The budget is derived, not measured, from the rules at the defaults (settle 0.2 us, clip
window 0.1 us, short window 0.8 us, N = 16), with the wait *E* (225 cycles,
power notes) twice after each settle. ``top-lock`` measures the lock.

.. csv-table::
   :header-rows: 1

   "step, us",two coarse steps (-10 dBm),every coarse step (+5 dBm)
   first saturation,0.1,0.1
   "coarse steps, settle plus clip window each",0.6,0.9
   window full after the last settle (short window plus wait),1.5,1.5
   fine write (3 cycles) and settle,0.2,0.2
   "digital loop, wait plus N samples",1.5,1.5
   settled and locked,3.9,4.2

Without saturation the lock follows detect by about 2.5 us, if every sample
after the fine write is within DEV. Every write adds *S* - 64 cycles at settle
count *S* (interface specification, RFIC gain port). ``top-dir-plus5`` measured
3.22 us, so the budget's window waits are longer than the design's. The fine
write does not restart the OFDM detector, whose peak runs bridge its blank
(OFDM detector notes, Decision), so the budget holds for ``PEAKS`` = 1 and 2.
The second peak costs its 16-sample period only after a restart (LISTEN or a
coarse step).
