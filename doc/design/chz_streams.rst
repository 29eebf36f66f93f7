Channelizer output stage (gdf_chz)
===================================

``gdf_chz`` holds one data tree (``gdf_chz_tree``) and one measurement bank
(``gdf_chz_meas``) per chain, and behind the data trees the output stage
(``gdf_chz_streams``) that turns the five data legs into the ``p20``,
``s20``, ``p40``, ``p80`` and ``w160`` streams. The output stage delays every
leg to the common latency L, applies theta, attaches the timestamp and the
reception tags, and buffers each stream in a 16-beat FIFO. Every leg reaches
its FIFO L cycles after its timestamp, so one cursor in ADC time decides the
tags of every stream and one delayed copy of theta serves every leg.

Measurement outputs
-------------------

The measurement path is not registered in ``gdf_chz``, so ``GDF_MEAS_LAT`` is
the latency of ``gdf_chz_meas`` alone. ``meas_valid`` is the valid of chain 0
(the chains run in lockstep). ``meas_i`` and ``meas_q`` carry chain *n* in bits
[128n+127:128n], and ``meas_p20_i``/``meas_p20_q`` of chain *n* is its leg
``cfg_primary``. ``clear`` goes to the measurement trees only.

Latency and timestamps
----------------------

The conditioned sample of ADC time *ts* reaches ``gdf_chz`` in cycle
*ts* + ``GDF_ADC_LAT``, and the tree gives the leg sample whose centre tap it
is ``GDF_TREE_LAT_<leg>`` cycles later (channelizer tree notes). The timestamp
of a beat is computed from ``ts_now``, never carried through the delays.

One complex multiplier per chain applies theta to all five legs. The legs of
one timestamp leave their delay lines staggered by *s*, so the 16 beats of a
chain in 16 cycles use the multiplier in 16 different cycles:

===========  ===========  =================================
leg          stagger *s*  multiplier cycles (ts mod 16 + s)
===========  ===========  =================================
``p20``      0            0
``s20``      8            8
``p40``      4            4, 12
``p80``      2            2, 6, 10, 14
``w160``     1            odd
===========  ===========  =================================

=====================================================  ================================================
step (ADC port to the beat offered)                    cycles
=====================================================  ================================================
conditioning (``gdf_adc``)                             ``GDF_ADC_LAT`` = 2
data tree                                              ``GDF_TREE_LAT_<leg>``
delay line, with its registered read                   *D* = L - 11 - *s* - ``GDF_TREE_LAT_<leg>``
theta multiplier                                       7
realignment after the multiplier                       *s*
tag register, FIFO write                               1 + 1
total, beat offered with the FIFO empty                L = ``GDF_DATA_LAT`` = 1216
=====================================================  ================================================

A beat with timestamp *ts* is written to its FIFO in cycle *ts* + L - 1 and is
offered from cycle *ts* + L. Every *D* must be at least 2, so the ``p20`` tree
latency may be at most L - 21 = 1195 cycles, and the bound checker stops the
simulation at time 0 when a delay is shorter (``a_delay_budget``).

A delay line holds only the beats of its leg (``NUM_CHAINS`` x 32 bits per
beat) as a ring of ceil((*D* - 1) / spacing) + 1 words. Lines over 4,096 bits
use ``gdf_ram_1r1w``, which with four chains makes the ``w160``, ``p80`` and
``p40`` lines and the theta line RAMs and the 20 MHz lines registers. The lines
of all chains share one control, so the strobes of all chains must match
(``a_lockstep``).

Theta
-----

The theta port and ``enable`` (``NUM_CHAINS`` x 10 + 1 bits) are delayed by
L - 18 cycles in a RAM ring, so the port value of cycle *c* serves the beats
with timestamp *c*. Beats with a timestamp before the first cycle after reset
read theta 0 and ``enable`` 0.

For a beat of chain *n* with timestamp *ts* the gain index is the 11-bit signed
*t* = theta\ :sub:`n`\ (*ts*) + *off* in 0.25 dB, with *off* = 0 for ``p20``
and ``s20``, 12 for ``p40``, 24 for ``p80`` and -12 for ``w160``.
theta\ :sub:`n`\ (*ts*) is the port value of cycle *ts* unless a relock
overrides it. The gain is 2^(*k* - 22) x *M*\ [*m*] / 2^15 with:

- *u* = *t* + 528 (4 to 1063);
- *k* = floor(*u* / 24), computed as (*u* x 2731) >> 16, exact for *u* < 2048;
- *m* = *u* - 24 *k*;
- *M*\ [*m*] = round(2^15 x 10^(*m* / 80)), 16 bits unsigned, in
  ``rtl/include/gdf_chz_theta_tab.vh`` written by ``scripts/gen_chz_theta.py``.

==========  ==============================================
*m*         *M*\ [*m*]
==========  ==============================================
0 to 5      32768, 33725, 34710, 35723, 36766, 37840
6 to 11     38945, 40082, 41252, 42457, 43697, 44973
12 to 17    46286, 47638, 49029, 50460, 51934, 53450
18 to 23    55011, 56617, 58271, 59972, 61723, 63526
==========  ==============================================

Theta 0 is a gain of exactly 1. Each 24 steps of *t* double the gain (6.02 dB),
and the gain of index *t* differs from 10^(*t* / 80) by 0.0206 dB x
floor(*t* / 24). The ``w160`` offset of -12 is 48 steps below the +36 of a word
at ADC scale, so it has the same *m*, a *k* smaller by two and exactly a
quarter of the gain (design overview, Leg scale). A tone of *A* LSB at the ADC
gives 4\ *A* x 0.70627 on ``w160`` at theta 0.

Each rail *x* (16-bit signed) of the leg sample becomes *y* = floor(*P* / 2^*s*
+ 1/2) with *P* = *x* x *M*\ [*m*] (exact, 33-bit signed) and *s* = 37 - *k*
limited to 32, so every *k* < 5 gives *y* = 0. The output is *y* saturated to
-32768 .. 32767. The multiplier has seven registers, which hold in turn the leg
select with *t*, *k*, *m* with *s*, *M*, *P*, the shifted product and the
rounded and saturated sample.

Relock
------

A ``relock_valid`` pulse in cycle *c* with ``relock_ts`` *r* records the theta
port value of cycle *c* (new) and of cycle *c* - 1 (old, 0 after reset). The
delayed theta is then replaced for the beat timestamps *ts*:

- by new for *r* <= *ts* < *c*, when *r* is before *c*;
- by old for *c* <= *ts* < *r*, when *r* is after *c*.

Timestamps are compared over a signed 24-bit difference, so every beat with
*ts* >= *r* gets the relocked theta and every earlier beat the theta before it.
The theta line first reads the relock register for the beat timestamp
*c* - L + 19, so a late relock (*r* earlier than that) starts the new theta at
*ts* = *c* - L + 19. ``RELOCK`` is raised at time max(*r*, *c* - L + 19), on
the first beat of every stream with the new theta. A relock pulse while a
window is open replaces it, so pulses must be at least L cycles apart. The
bound checker asserts this at the port (``a_relock_spacing``), and the state
machine notes (Relock spacing) show why the pulses keep it.

Reception events
----------------

``rx_lock`` and ``rx_close`` are written to an event queue of eleven entries in
arrival order, a close before a lock of the same cycle. A lock entry holds its
kind, number and time (``rx_lock_ts``), a close entry its abort flag and time
(``rx_close_ts``).

``evq_room`` is computed from registers only and is high when the queue count
plus ``rx_lock`` plus ``rx_close`` of the cycle is at most nine, two below the
depth. The state machine takes a lock only with ``evq_room`` high and defers it
otherwise (state machine notes, Event queue room), so a lock and its close
always find a free entry. A push to a full queue is flagged by the bound
checker (``a_queue_never_lost``), and ``make formal-evq_bound`` proves that it
never happens.

Eleven is the number of events that can be pending while the detectors keep
to their notes. An entry waits at most L - 1 = 1215 cycles. Locks and closes
alternate, and every path from a close to the next lock restarts the
correlators (``enable`` low, INIT and LISTEN after a disable or loss,
``corr_restart`` on the way to RIFS, COARSE or FINE from IGNORE). The OFDM
detector has no valid term before sample 16 and rises no earlier than
16 x 16 + 18 = 274 cycles after a restart, and the DSSS detector needs 39
samples. Two lock decisions are therefore at least 275 cycles apart, and 1215
cycles hold at most five locks (4 x 275 = 1100) and six closes for every
register setting. At a lock decision at most nine events are pending, because
ten and a new lock would make six locks within L - 1 cycles, so the room rule
never defers a lock. ``ENABLE`` toggled after each lock,
back-to-back aborts, RIFS and short packets only move events inside this
pattern. ``top-evq-burst`` keeps ten events within L - 1 cycles, with locks
every 288 cycles closed at once by ``ENABLE`` = 0 or by the report of a PPDU
that has already ended, and requires every reception to get a ``START`` and a
``tlast`` or to be shown lost whole by ``RX_NUM``.

A cursor walks ADC time one step per cycle at *T* = ``ts_now`` - (L - 2). At
each *T* the head entry is applied when its time *e* satisfies *T* - *e* >= 0
(signed 24-bit), at most one entry per *T*. Entry *k* is therefore applied at
*A*\ :sub:`k` = max(*e*\ :sub:`k`, *A*\ :sub:`k-1` + 1, arrival + 1 - (L - 2)),
which is its own time whenever the events are ordered and at least one cycle
apart. The cursor keeps *open* (0 after reset, set by an applied lock, cleared
by an applied close) and the *kind* and *num* of the last applied lock (0 after
reset). At each cursor time *T* it gives:

==========  ====================================================================
signal      value at *T*
==========  ====================================================================
start       a lock is applied at *T*
last        a close is applied at *T*, open or not
abort       a close with the abort flag is applied at *T*
ofdm        a lock of kind OFDM is applied at *T*, or *open* before *T* with kind OFDM
dsss        the same for kind DSSS
rx_num      *num* after the lock applied at *T*, if any
relock      the ``RELOCK`` time of the last relock is *T*
en          ``enable`` in cycle *T* (0 before the first cycle after reset)
fall        ``en`` was 1 at *T* - 1 and is 0 at *T*
==========  ====================================================================

The ofdm and dsss levels include the close time, so they cover [*t0*, *t1*].
``ofdm_en`` in cycle *c* is ofdm at *T* = *c* - L, and ``dsss_en`` likewise.

Beat tags
---------

The window of a beat is the set of cursor times after the previous beat of the
same stream up to and including its own timestamp (from reset for the first
beat). A beat is admitted when en is 1 at its timestamp, or when fall is 1 or
a close is applied anywhere in its window. It carries ``TS``, ``RX_NUM`` (rx_num
at its timestamp), ``RELOCK`` (the OR of relock over its window), ``GAP`` (FIFO
rule below), and ``START``, ``tlast``, ``ABORT``, ``OFDM_EN`` and ``DSSS_EN``
from the events of its window.

The close term matters only with ``enable`` low. A lock in the cycle of the fall
is closed one cursor time later, because the queue applies one entry per cursor
time. When that lock lies on a beat of a stream, its ``START`` beat is the first
beat at or after the fall and the close lies in the window of the next beat,
which is admitted to carry the abort ``tlast``. Every other close of a fall
lies at or before the fall, so the beats delivered around a fall stay one run.

Each stream keeps a summary of the open window, updated at every cursor time:
whether a start or last came, whether the first was a last and its abort, the
OR of ofdm and dsss up to the first event (and at it when it is a last), and
whether the latest was a start and its kind. A start and a last at one cursor
time count as the last first. ``tlast`` is the first event being a last,
``ABORT`` its abort, ``START`` the latest event being a start, and the enable
bits are the kind of that start on a ``START`` beat and the OR up to the first
event otherwise. Two summaries in a row combine into one, which is how the FIFO
stage adds the events of dropped beats.

These summaries give the placement and merged-tag rules of the interface
specification (Output streams), and the admission rule gives its beats around
``ENABLE`` = 0. The queue is applied in order, so a close whose lock has
not yet been applied waits for it and the stream gets ``START`` and then
``tlast``. The tags in the windows of beats not admitted are discarded.

``top-dir-stream-merge`` runs a RIFS burst of ten receptions on the top-level
bench. Three end at once, so their lock and close tend to share a ``p20``
window, and ``tready`` is held low on every stream over a whole reception, over
a close and the next lock, and over a close, a whole reception and the next
lock. Every delivered beat is checked against the rule worked from the lock
and close times that ``ofdm_en`` shows, and each merged case must appear on
every stream (the one-window case on ``p20``).

FIFO and handshake
------------------

Each stream has a 16-beat FIFO in registers. The tag register offers an
admitted beat in cycle ``TS`` + L - 1. When the FIFO holds 16 beats and
``tvalid`` and ``tready`` are not both high in that cycle, the beat is dropped:
``ovf_inc`` of the stream is high in the next cycle (once per dropped beat), a
GAP flag is set, and the beat's summary is added behind the pending summary.
The next written beat carries ``GAP`` if the flag is set and the tags of the
pending summary followed by its own, and both are cleared. ``TS`` and
``RX_NUM`` are always the beat's own. The pending summary survives a period
with ``enable`` low.

Lane *n* is written as {Q, I} in bits [32n+31:32n], and is zero when bit *n* of
``cfg_chain_mask`` in the write cycle is 0, or when *n* >= ``NUM_CHAINS``.
``tvalid`` is high while the FIFO is not empty, and ``tdata``, ``tuser`` and
``tlast`` show the oldest beat until ``tready`` takes it. Reset empties every
FIFO and clears the pending summaries, so ``tvalid`` is low in reset and in the
first cycle after it.

Stream idle
-----------

``streams_idle`` is high when the event queue is empty, no reception is open at
the cursor, no applied close is still waiting (in a window, in the tag register
or in a pending summary) for its beat to be written, and neither ``rx_lock``
nor ``rx_close`` is high. Apart from those two inputs it is computed from
registers. When a close with time *t1* is the last event and is pushed before
cycle *t1* + L - 2, ``streams_idle`` rises by cycle *t1* + L + 15, the cycle the
``p20`` ``tlast`` beat is offered. A dropped ``tlast`` holds it low until the
next written beat carries it, so a configuration swap never comes before the
``tlast`` has entered every FIFO (interface specification, Shadowing). A stream
whose ``tready`` stays low after a dropped ``tlast`` holds off every swap.

Unit tests
----------

``make -f dv/unit/chz_streams/unit.mk unit-chz_streams`` builds ``gdf_chz``
with the trees and the bound checkers and runs nine tests. The expected values
come from the interface rules and the formulas above, computed in the
testbench.

============================  ===================================================================================
test                          checks
============================  ===================================================================================
``chz_streams_timing``        first beat after ``enable`` rises, ``TS`` spacing and multiples, every beat offered
                              in cycle ``TS`` + L, an ADC impulse peaking at its own timestamp on every stream,
                              a masked lane reading zero
``chz_streams_tags``          ``START``, ``tlast``, ``ABORT``, ``RELOCK``, enable bits and ``RX_NUM`` on every
                              beat of all five streams over five receptions (two in flight at once, a close
                              before and after its push, a late relock and a relock after its pulse),
                              ``ofdm_en`` and ``dsss_en`` in every cycle, and ``streams_idle`` never high
                              before a ``tlast`` is offered
``chz_streams_backpressure``  random ``tready`` with the FIFOs forced full at a ``START`` and at a ``tlast``
                              beat: ``GAP``, tags of dropped beats on the next beat, one ``ovf_inc`` per
                              missing beat
``chz_streams_merge``         ``tready`` low over a whole reception, over a close and the next lock, and over
                              a close, a whole reception and the next lock, and a lock and close inside one
                              ``p20`` window: the tags of every beat from the events behind it in time order
``chz_streams_enable``        the beats delivered around an ``enable`` fall and rise, with the abort
                              ``tlast`` at the fall
``chz_streams_enable_lock``   ``enable`` falling in the cycle of a lock on a beat of every stream, and of one
                              on a ``p80`` and ``w160`` beat only: the beat after the ``START`` beat admitted
                              with the abort ``tlast``, and every ``START`` closed before the next one
``chz_streams_theta``         theta steps, saturation and the zero region, and both relock windows, sample by
                              sample against a second instance held at unit gain
``chz_streams_gain``          amplitude of a 2.5 MHz tone on every stream at theta 0 within 0.2 dB of the leg
                              scale times the theta gain of the leg offset
``chz_streams_wrap``          the tags test with the timestamp wrapping in the middle
============================  ===================================================================================
