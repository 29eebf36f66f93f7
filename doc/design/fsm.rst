Receive state machine (gdf_fsm)
===============================

The state machine follows the flow of "Digital RF front end compatible with
various WiFi protocols", section 1.3, with the IGNORE state, the stream-open and
rx-open bits and the digital relock of this design. State codes are
``GDF_ST_*`` in ``gdf_defs.vh``.

Timing conventions
------------------

Every output is registered. A decision taken in cycle *c* from the inputs of
cycle *c* changes the state at the end of *c*, and its pulses (``cmd_*``,
``corr_restart``, ``rx_lock``, ``rx_close``, ``rx_start``, ``rx_end``,
``cnt_inc``) are high in cycle *c* + 1, the first cycle of the new state.
``swap`` is the only combinational output: it is high in the cycle the swap
condition holds, and that cycle is the decision.

A timer loaded on entry to a state holds the value T in the first cycle of the
state and counts down to 0, so it expires in the decision of cycle entry + T.
``ts_now`` times are compared as signed 24-bit differences, never for equality.

Stream-open and rx-open bits
----------------------------

The stream-open bit is set by ``rx_lock`` and cleared by ``rx_close``, which
is sent exactly once for each ``rx_lock``. ``rx_lock_ts`` is the timestamp of
the ``rx_lock`` cycle, ``rx_lock_num`` = ``rx_num`` = previous number + 1
(modulo 16), and PD busy is set with it. The rx-open bit is set by
``rx_start`` and cleared by ``rx_end``. Every exit from a reception with the
stream-open bit set sends ``rx_close``, with ``rx_close_abort`` = 0 and
``rx_close_ts`` = reported PPDU end for a normal end, else ``rx_close_abort`` =
1 and ``rx_close_ts`` = ``ts_now`` of the decision cycle. Every exit with the
rx-open bit set sends ``rx_end`` with a reason. PD busy is cleared on every
close and every entry to INIT or IGNORE.

``cmd_hold`` is high in OFDM_SIG, RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and IGNORE
while ``enable`` is high, so no gain write can happen in a lock window.

States
------

Global rules come first in every state: ``enable`` low goes to INIT (abort
with reason DISABLE), then the swap. The swap is taken in LISTEN or IGNORE
when ``commit_pending``, ``streams_idle`` and the stream-open bit is clear. It
goes to INIT. The flush counter is loaded with ``cfg_flush`` at a swap and in
the first cycle with ``enable`` high after it was low (or after reset). The
registered output ``flushing`` is high exactly while the counter is not 0.
``gdf_top`` drives the ``enable`` of ``gdf_evt`` low with it, so no event is
raised or counted during the flush, and the state machine waits in SETTLE for
the flush to end. The reset value of ``FLUSH`` (2560 cycles) is well above the
refill of the measurement path, 225 + 16 x 16 = 481 cycles for the default
short window after a clear.

.. list-table::
   :header-rows: 1

   * - state
     - behaviour, in priority order
   * - INIT
     - with ``enable`` high: go to SETTLE, ``cmd_init`` in its first cycle
   * - SETTLE
     - LISTEN with ``corr_restart`` once a ``gcl_settle_done`` has been seen after the first cycle and the flush counter is 0
   * - LISTEN
     - ``evt_sat``: COARSE (see below). ``evt_detect`` or ``evt_rise``: FINE, count mode. Both load the watchdog with ``cfg_wdog``
   * - COARSE
     - fresh loss: INIT. Watchdog 0: IGNORE, WATCHDOG. Lock deadline passed with ``ofd_detect``: IGNORE, LOCK_LATE. After ``gcl_settle_done`` (seen from the second cycle): ``evt_sat`` steps again, or ``short_full`` goes to FINE with ``cmd_fine``
   * - FINE
     - fresh loss: INIT. Watchdog: IGNORE. Lock deadline passed with ``ofd_detect``: IGNORE, LOCK_LATE. ``evt_sat`` and step < 3: COARSE. In loop mode with ``gcl_settled`` (not in the ``cmd_fine`` cycle): lock rules. Count mode: ``cmd_fine`` in the first cycle with ``short_full`` high once at least 16 ``short_valid`` pulses have been counted since entry. Full mode: ``cmd_fine`` when ``short_full``
   * - CLASSIFY
     - as FINE, with the lock rules on ``gcl_settled``
   * - OFDM_SIG
     - see below, SIG timer ``cfg_sig_to`` from the lock cycle
   * - RX_HOLD
     - reported end reached: normal end. Loss: INIT, reason LOSS. Relock reports while the relock is pending
   * - DSSS_SFD
     - loss: INIT. Timer ``cfg_sfd_to`` from lock: TIMEOUT, IGNORE. SFD report: ok goes to DSSS_HDR, not ok is SIG_FAIL and IGNORE
   * - DSSS_HDR
     - loss: INIT. Timer ``cfg_hdr_to`` from entry: TIMEOUT, IGNORE. Header ok: ``rx_start``, DSSS, end stored, RX_HOLD. Not ok: SIG_FAIL, IGNORE
   * - RIFS
     - loss: INIT. Timer ``cfg_rifs_wait`` from entry, then at each ``short_valid``: \|``p20_dbm`` - stored\| <= ``cfg_rifs_range`` goes to FINE (count mode, RIFS counted, watchdog loaded). After ``cfg_rifs_win`` samples (28 at reset, 0 acts as 1) without a match: INIT
   * - IGNORE
     - loss, judged against the IGNORE loss level (below): INIT. Stored end reached or timer ``cfg_ign_max``: INIT. Entered on the neighbour block and ``evt_nbr_quiet``: INIT. Rising edge of ``evt_sat`` with step < 3: COARSE. Rising edge of the capture rise (IGNORE capture, below): FINE, count mode, ``corr_restart``. ``evt_detect`` is not used

Entering COARSE issues ``cmd_coarse`` and ``corr_restart``. When the step is
already 3, it instead counts SAT_STEP3 and goes to FINE, in full mode after a
coarse step and in count mode from LISTEN or IGNORE. The watchdog runs once
from LISTEN, IGNORE or RIFS through COARSE, FINE and CLASSIFY, and is not
reloaded inside that phase. The count-mode wait of ``cfg_fine_wait`` samples
(16 at reset, the default short window) lets the window after a detect hold
only packet samples, so it should be kept at ``SHORT_WIN`` or above. The wait
is a lower bound, because ``short_full`` can still be low after the last
sample of the wait (a window restarted by a settle), and the fine command then
follows the rise of ``short_full``.

Lock rules, with ``gcl_settled`` high:

- ``evt_nbr_block`` goes to IGNORE without a count, because a neighbouring
  subchannel leads the primary by more than the margin and the packet is not
  ours. A bit records this entry and is cleared when the state leaves IGNORE,
  and such an IGNORE is left for INIT when ``evt_nbr_quiet`` is high (eight
  updates after the neighbour fell below the margin, 16 updates before the
  guard opens, at the reset ``NBR_QUIET`` and ``NBR_HOLD``). A strong neighbour leaves the gain at coarse step 2 or 3,
  where the primary noise reads about -83 dBm, so without this exit the
  machine would stay deaf until ``cfg_ign_max``.
- A second bit, cleared at the start of every acquisition (the watchdog load)
  and set by ``evt_nbr_seen`` in COARSE, FINE or CLASSIFY, takes the same
  IGNORE path. It covers a neighbour that saturated the ADC and ended while
  the windows were empty after a gain write, so that no refilling update
  restarted its hold (design review L-4). A packet that saturates reaches FINE
  through COARSE, where the block has not gated it.
- Otherwise, when ``ofd_detect``, or ``dss_detect`` with a DSSS lock allowed,
  is high while ``evq_room`` is low, the lock is deferred (see Event queue
  room).
- Otherwise ``ofd_detect`` locks OFDM (OFDM_SIG, kind OFDM), and
  ``dss_detect`` in 2.4 GHz with ``cfg_dsss_en`` locks DSSS (DSSS_SFD).
  ``dss_detect`` in 5 GHz counts DSSS_5G and goes to IGNORE, and in 2.4 GHz
  with ``cfg_dsss_en`` clear it goes to IGNORE without a count.

FINE without a detector goes to CLASSIFY. The ``p20_dbm`` of the lock cycle,
a window of L-STF taken after the fine write, is stored for RIFS and OBSS-PD,
because a window at the HE-SIG-A report holds data or HE-STF samples and
spreads by about +/-3 dB.

OFDM_SIG
--------OFDM_SIG
--------

Priority: reported end reached (rx-open only) gives a normal end. Then loss
(see hold-off), the SIG timer (TIMEOUT, IGNORE), and reports.

The first report must be an L-SIG or an HT-SIG with format HT-GF:

- ok = 0: SIG_FAIL, close abort, IGNORE.
- HT-SIG (HT-GF): ``rx_start``, HT, end stored, RX_HOLD. No STF follows an
  HT-GF HT-SIG, so the reception counts as relocked and a later relock report
  in RX_HOLD is stale.
- L-SIG with format HT-MF, VHT, HE-SU, HE-ER-SU or HE-MU: ``rx_start`` (HT
  counted for HT-MF), end stored, SIG timer reloaded, stay in OFDM_SIG.
- L-SIG with any other format: ``rx_start``, LEGACY, end stored, RX_HOLD.

With the rx-open bit set (and in RX_HOLD until a relock has been done on an
OFDM reception) the relock reports (HT-SIG, VHT-SIG-A, HE-SIG-A and HE-SIG-B)
act. A report of any other kind, such as a DSSS header, does not act and counts
STALE whatever its ok bit.

- ok = 0: SIG_FAIL, ``rx_end`` SIG error, close abort, IGNORE.
- HT-SIG: relock with ``fb_bw``.
- VHT-SIG-A: VHT, relock with ``fb_bw``.
- HE-SIG-A: HE. OBSS-PD when ``cfg_color_en``, ``cfg_obss_en``,
  ``fb_bss_color`` != ``cfg_bss_color`` and the ``p20_dbm`` stored at the lock
  < ``cfg_obss_thresh`` (signed): OBSS, ``rx_end`` OBSS, close abort, IGNORE. Else HE-MU stores
  ``fb_bw`` and waits for HE-SIG-B (SIG timer reloaded), other formats relock.
- HE-SIG-B: relock with the stored bandwidth.

A relock sends ``cmd_relock`` with ``cmd_stf_ts`` = ``fb_field_end`` and
``cmd_ltf_ts`` = ``fb_field_end`` + 1280, and goes to RX_HOLD. ``gcl_relock_late``
counts LATE_RELOCK one cycle later.

**Loss hold-off.** In OFDM_SIG before the first accepted report, loss is
ignored while the hold-off counter, loaded at lock with
6400 + L + ``cfg_decode_max`` (L = 1216) and counting down, is not 0. 6400
cycles (20 us) bound the end of the L-SIG after the lock, because the L-STF
starts before the lock, so any L-SIG report arrives before the hold-off ends.
A 24 us ACK with a 2 us report latency therefore gets ``rx_start`` and a
normal ``rx_end``.

**Short packets.** The stored end is kept as end - 1, and "end reached" is
``ts_now`` - (end - 1) >= 0, so ``rx_end`` falls in the cycle ``ts_now`` =
end. When the end has already passed at the report, ``rx_start`` is followed
by ``rx_end`` (reason END) in the next cycle, and the close time is the
reported end. The end test comes before loss in OFDM_SIG and RX_HOLD.

**Normal end.** ``rx_end`` END, ``rx_close`` normal, then RIFS (timer
``cfg_rifs_wait``, ``corr_restart``) if ``cfg_rifs_en``, else INIT.

DC loop hold
------------

``dc_hold`` holds the DC-offset loop of every chain while a packet is
acquired. It is high in the cycle after a decision whose next state is COARSE
or FINE in count or full mode, in the cycle after ``nxt_fine`` is decided, and
in the two cycles after ``cmd_fine``. In the cycle after that the fine write
lands, and its strobe brings the settle freeze of gdf_gcl. ``dc_hold`` is 0
while ``enable`` is low. gdf_top ORs it into the ``dc_freeze`` of every chain.
``dc_restore`` pulses in the first cycle of every hold, and every gdf_adc then
returns its estimate to the one it saved before the packet.

The short-term mean of a strong packet is not the offset: the loop (time
constant 1024 cycles at ``DC_SHIFT`` = 10) follows the lowest L-STF tones at
1.25 MHz about 28 dB down, so an estimate learned near the saturation level
stays far too large after a 30 dB coarse step. The hold alone does not help,
because the estimate has already followed the packet while it was being
detected, so the estimate saved before the packet is restored. The loop runs
again from the fine write on, and the hold does not stop the DC acquisition
of gdf_adc after each settle (ADC notes).

Feedback reports
----------------Feedback reports
----------------

A report is accepted when the stream-open bit is set and ``fb_rx_num`` equals
``rx_num``. Every report that does not act (refused, of a kind the state does
not expect, or in a cycle with another exit, including ``enable`` low, loss,
a timeout, a watchdog, a normal end or a swap) counts STALE. IGNORE leaves at
the end stored from an accepted L-SIG, HT-SIG or header of the reception that
entered it. The stored end is forgotten whenever the watchdog is loaded, so
an IGNORE entered by the watchdog after a capture from IGNORE does not leave at
the end of the reception before the capture.

Loss bound
----------

Loss is armed after detect, so a loss level carried in from LISTEN is stale.
The machine keeps a bit that is set in every cycle with ``evt_loss`` low and
cleared in every cycle with ``evt_loss`` high outside COARSE, FINE and
CLASSIFY. In those three states only a fresh loss (``evt_loss`` with the bit
set) is acted on. In practice a stale loss ends at the first gain write,
because ``gdf_evt`` restarts the loss measurement there. The later states act
on ``evt_loss`` directly, since the fine write always precedes a lock.

In COARSE, FINE, CLASSIFY (fresh loss), RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and OFDM_SIG
outside the hold-off, loss reaches INIT or IGNORE within 2 cycles (one, or a
normal end through RIFS and then INIT). With the hold-off, a loss that stays
high in a state after detect for more than 6400 + 1216 + ``cfg_decode_max`` + 3
cycles never occurs, at most 73154 cycles for the largest ``DECODE_MAX``.
The run is counted from the later of the lock and the first cycle of a fresh
loss. A stale loss that never falls keeps the machine in COARSE, FINE or
CLASSIFY for at most ``cfg_wdog`` + 1 cycles (2^20 for the largest
watchdog), after which the watchdog sends it to IGNORE and the loss to INIT.
In IGNORE, loss reaches INIT in the next cycle, and ``ign_loss_en`` and
``ign_loss_dbm`` follow the rules of the IGNORE loss level. ``make formal``
proves these bounds (``dv/formal/fsm_loss.sby``, k-induction of depth 6), and
the bound checker carries them as assertions.

IGNORE loss level
-----------------

After a strong packet the coarse steps and the fine write leave a gain at which
the primary noise floor reads above ``cfg_loss_thresh`` (-90.00 to -85.50 dBm
after a -20 dBm packet). Loss judged against ``cfg_loss_thresh`` alone then
never ends an IGNORE entered on a watchdog, a SIG failure, a timeout or a
5 GHz DSSS detection, and the machine stays deaf until ``cfg_ign_max``. In
IGNORE we therefore also judge loss against the power of the packet that was
being acquired.

The machine keeps a reference ``fsm_ign_ref_q``, the highest ``p20_dbm`` of
the packet:

- it is set to -2048 in every cycle that loads the watchdog, that is, at the
  start of every acquisition from LISTEN, IGNORE or RIFS;
- otherwise, in a cycle with ``short_valid`` and ``short_full`` high and
  ``gcl_settle_busy`` low, it takes ``p20_dbm`` when that is higher.

The registered output ``ign_loss_dbm`` is the reference minus ``cfg_ign_drop``
(80, 20 dB at reset), limited to -2048, taken from the reference of the cycle
before.
``ign_loss_en`` is high while the state is IGNORE. ``gdf_evt`` reads a full
short-window sample as low when ``p20_dbm`` < ``cfg_loss_thresh``, or when
``ign_loss_en`` is high and ``p20_dbm`` < ``ign_loss_dbm``, both in the
``short_valid`` cycle. The hold and the ``loss`` level then follow the event
notes unchanged, and ``loss`` in IGNORE goes to INIT, whose write returns the
gain to coarse step 0.

The 20 dB of the reset value are far enough below the packet that a packet still on the air never
reads low (a window of OFDM data spreads by about +/-3 dB), and far enough
above the noise at the gain the packet chose. The gain was set for the packet,
so its level at the ADC is within a few dB of TA after a fine write and at
least about -30 dBFS after a coarse step, while the ADC noise in a 20 MHz leg
is more than 40 dB lower. A weak packet that takes no coarse step leaves the
gain near step 0, where the noise reads below ``cfg_loss_thresh``.

**Bound.** No gain write happens in IGNORE (``cmd_hold``). Let the last sample
of the packet enter the ADC port in cycle *e*. Its last trace in the primary
measurement leg is gone by *e* + 192 (the leg delay of the interface
specification), the ``SHORT_WIN`` samples after that fill the short window by
*e* + 192 + 16 x ``SHORT_WIN``, and the update follows 27 cycles later. Loss
rises ``cfg_loss_hold`` + 3 cycles after the first low update and the state is
INIT one cycle after that. IGNORE therefore ends by

    *e* + ``cfg_loss_hold`` + 16 x ``SHORT_WIN`` + 223,

whatever the gain, provided the noise alone reads below the loss level in
force. This is the bound of the interface specification (section Ignored
packets). The stored end, ``cfg_ign_max`` and the neighbour exit still apply.
A new packet above the loss level keeps the machine in IGNORE, and a
saturation edge or a capture rise (below) takes it.

IGNORE capture
--------------

A relative rise compares one short window with the one 4 us before it. A
0.8 us window of OFDM data spreads by about +/-3 dB, so inside a long packet
two windows 4 us apart now and then differ by ``cfg_rise_thresh`` (6 dB at
reset). In IGNORE we therefore take a rise only when it also stands above the
packet that is being ignored.

The machine keeps a capture reference ``fsm_cap_ref_q``. Outside IGNORE it
takes the next value of ``fsm_ign_ref_q`` in every cycle, and in IGNORE it is
held, so it is the packet reference as it stood at the entry. The capture rise
is

  ``evt_rise`` & (``p20_dbm`` - ``fsm_cap_ref_q`` >= 24)

with the difference formed in 13 bits, and IGNORE goes to FINE on its rising
edge (``fsm_cap_rise_q`` holds the value of the cycle before). The edge is
taken on the combined condition, because at the start of a stronger packet
``evt_rise`` is usually raised before the window has climbed 6 dB above the
reference. A reference of -2048 (no full window read since the acquisition
began) lets every rise through.

The capture margin is ``cfg_cap_margin`` (24, 6 dB at reset), compared in
13 bits with the field zero-extended. A window of the ignored packet exceeds
the reference by 6 dB only when it
reads four times the highest window of the packet before IGNORE, which the data
spread does not reach. A stronger packet is captured once the two packets
together read 6 dB above the reference. With the reference about 2 dB above the
mean of the ignored packet, that takes a packet about 7 dB stronger.

Lock deadline
-------------

The deadline timer ``fsm_late_q`` is loaded with ``cfg_lock_deadline`` (*D*,
2047 at reset) in every cycle that loads the watchdog and counts down to 0, so
it reads 0 in the decision of cycle *a* + *D* + 1, where *a* is the decision
that began the acquisition. The last lock it allows is decided in cycle
*a* + *D*, with lock time *a* + *D* + 1 (6.4 us at reset), the limit of the
interface specification (RFIC gain port, Lock deadline). In COARSE, FINE and CLASSIFY, after the loss
and watchdog rules, ``ofd_detect`` with the timer at 0 goes to IGNORE and
pulses ``lock_late_inc`` (counter 36, LOCK_LATE) in the first cycle of
IGNORE. The rule does not wait for ``gcl_settled``, so a packet that would
lock late leaves as soon as the detection and the deadline meet, and a fine
write in flight is cancelled by ``cmd_hold``. Without ``ofd_detect`` the
acquisition goes on, because a DSSS lock (a long preamble) may still come and
the watchdog bounds the rest.

The watchdog, and with it the timer, is loaded by every exit towards a lock:
detect or rise in LISTEN, saturation in LISTEN or IGNORE, the capture rise in
IGNORE and the match in RIFS. A capture out of IGNORE or RIFS therefore gets
a full deadline. ``fsm_deadline_reload`` checks this after a watchdog expiry,
a reception and a SIG failure, and ``top-ignore-capture`` and
``top-dir-rifs`` check it on the whole block.

The timer cannot see the first L-STF sample, so a lock at the deadline leaves
1.6 us less the delay from that sample to *a*. That delay is at least
``SAT_THRESH`` cycles after a saturation and about 1 us for a weak packet
found by detect. Only a packet whose lock limit lies past 6.4 us, at settle
counts above 192, comes that close, and the demodulator then fails its SIG.

IGNORE follows its own rules after this exit, and the packet reference keeps
taking full windows outside a settle there.

Event queue room
----------------

The reception event queue of ``gdf_chz`` holds eleven entries. A lock pushes
its own entry and, later, its close, so it needs two free entries.
``evq_room`` from ``gdf_chz`` is high when the queue count plus the
``rx_lock`` and ``rx_close`` pulses of the cycle is at most nine. When the
lock rules would lock with ``evq_room`` low, the machine defers the lock:

- it stays in CLASSIFY (FINE goes to CLASSIFY), so the lock rules run again
  in every cycle and the lock is taken as soon as ``evq_room`` is high with a
  detector still high;
- the watchdog keeps running, so a deferral longer than the watchdog ends in
  IGNORE with WATCHDOG counted;
- ``lock_defer_inc`` pulses in the cycle after the first deferred decision
  of a run of deferred decisions (a decision that does not defer ends the run).

Locks and closes alternate, and a lock is only taken where the stream is
closed, so the queue count plus the pending pulses plus one for an open
stream is at most eleven in every cycle, for any detector timing (``make
formal-evq_bound``). With the detector timing the deferral is not expected
in operation (stream notes, Reception events).

Relock spacing
--------------

Two ``relock_valid`` pulses at the channelizer must be at least L apart,
because a pulse replaces a relock window that is still open (channelizer
notes, Relock). The machine gives at most one ``cmd_relock`` per reception
(``fsm_relocked_q`` is cleared at the lock and set by the relock), only from a
report taken while the reception is open, and ``gdf_gcl`` pulses
``relock_valid`` at most ``LOCK_TIME.HIST_WAIT`` + 2 cycles (257 at its largest
value) after the command, so the pulse of reception *n* comes at most 257
cycles after its close. The next OFDM lock
comes at least 274 cycles after that close (correlator restart), and the
relock report of the next reception names its number, which the demodulator
reads from its ``START`` beat, offered no earlier than L after the lock. The
next pulse therefore comes at least L + 274 + 2 - 257 cycles, more than L,
after the first. ``a_relock_spacing`` of the channelizer checker asserts the
spacing in every simulation.

Counters
--------

``cnt_inc`` bit *j* is counter 4 + *j*, one-cycle pulses registered with the
event they count: LEGACY, HT, VHT, HE, DSSS and RX_START with ``rx_start`` or
the report as above, DSSS_5G, WATCHDOG, SIG_FAIL, TIMEOUT, OBSS, STALE,
LATE_RELOCK, SAT_STEP3, RX_ABORT (``rx_end`` with a reason other than END) and
RIFS. ``lock_defer_inc`` drives counter 35, LOCK_DEFER, and ``lock_late_inc``
counter 36, LOCK_LATE.

Lock budget
-----------

Defaults: settle 0.2 us, clip window 0.1 us, short window 0.8 us, N = 16.
After every settle the short window counts a leg sample only once its oldest
tap follows the settle, 225 cycles (0.70 us) after it (*E* of the power
notes), and that wait enters twice. The figures are derived from the rules,
not measured (``top-lock`` measures the lock).

.. list-table::
   :header-rows: 1

   * - step
     - two coarse steps (-10 dBm), us
     - every coarse step (+5 dBm), us
   * - first saturation
     - 0.1
     - 0.1
   * - coarse steps, settle plus clip window each
     - 0.6
     - 0.9
   * - window full after the last settle (short window plus wait)
     - 1.5
     - 1.5
   * - fine write (3 cycles) and settle
     - 0.2
     - 0.2
   * - digital loop, wait plus N samples
     - 1.5
     - 1.5
   * - settled and locked
     - 3.9
     - 4.2

Detect without saturation: detect, 16 samples (0.8 us), fine write and
settle (0.2 us), loop (1.5 us), so lock follows detect by about 2.5 us,
assuming every sample after the fine write is within DEV.

With a settle count *S* every write waits *S* cycles, so each write adds
*S* - 64 cycles to the figures above. By this budget a packet that takes
every coarse step at once locks about 4*S* + 1049 cycles after its
saturation: two steps of *S* + 38 cycles up to the next saturation decision,
the third step and its window (*S* + 483), then the fine write and the loop
(*S* + 490). That is 4.1 us at *S* = 64, and it reaches the 2048-cycle lock
deadline at *S* = 250. ``top-dir-plus5`` measured the lock at 3.22 us, so the
window waits of the budget are longer than those of the design. The largest
count of the specification (192) comes from the 4.8 us limit, not from this
budget.

The fine write does not restart the OFDM detector (``corr_restart`` is sent
only on entry to LISTEN and COARSE, at the capture rise in IGNORE and on entry
to RIFS). Its settle only blanks samples, and a run of template peaks bridges
the blank at its 16-sample phase (OFDM detector notes, Decision). With
``PEAKS`` = 2 the fine settle therefore adds no new 256-cycle search, and the
budget above holds for both values. The second peak costs its extra period
only after a restart, that is after LISTEN or a coarse step.
