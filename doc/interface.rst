Gigue-DFE interface specification
=================================

Gigue-DFE is the receive digital front end of a four-chain 802.11ax access
point. It takes complex samples from four 320 Msps ADCs, drives the RFIC gain,
delivers five AXI4-Stream sample streams to the OFDM and 802.11b demodulators,
takes decoded values back from them, and reports CCA and rx_start/rx_end to the
MAC. This specification covers what is seen at the ports of ``gdf_top`` and in
its registers. The testbench and the reference model are written from it, and
the internal arithmetic that a bit-exact model needs is in the design notes.

Clock, reset and build size
---------------------------

Every port, APB4 included, runs on one clock ``clk`` at 320 MHz. The block has
no clock crossing.

``rst_n`` is active low. It is asserted asynchronously and released through a
three-stage reset synchronizer. Cycle 1 starts at the first rising edge of
``clk`` that samples ``rst_n`` high. Every unit and the APB port leave reset
on the third such edge, which makes cycle 3 the first cycle after reset. Reset
returns every register to its reset value, every counter and the timestamp
counter to 0 and the receive state machine to INIT. An assertion of ``rst_n``
abandons an open reception with no ``rx_end``, ``tlast`` or ``ABORT``, so the
MAC, the demodulators and the APB master are reset with the block or take its
reset as the end of the reception.

======================== ============================================ ====================================================
port                     in reset and to the end of cycle 2           from cycle 3
======================== ============================================ ====================================================
ADC input                ignored                                      the sample of cycle 3 is taken with timestamp 0
output streams           ``tvalid`` low, ``tready`` ignored           ``tready`` is sampled. No beat is offered before
                                                                      ``CTRL.ENABLE`` is set
feedback port            ignored                                      a report is taken (and dropped as stale, because no
                                                                      reception is open)
RFIC gain port           ``rfic_gain_strobe`` low,                    driven. No strobe comes before ``CTRL.ENABLE`` is
                         ``rfic_gain_index`` and ``rfic_lna_state`` 0 set
MAC outputs              ``rx_start`` and ``rx_end`` low,             driven. No ``rx_start`` comes before ``CTRL.ENABLE``
                         ``rx_end_reason`` 0, ``cca_primary_busy`` 1, is set
                         ``cca_ed_bitmap`` 0, secondary busy outputs
                         0
``ofdm_en``, ``dsss_en`` low                                          driven
APB4                     ``pready`` and ``pslverr`` low, so no        an access phase in cycle 3 completes there with no
                         transfer completes                           wait state. A write takes effect at the end of the
                                                                      cycle and a read returns the value of the cycle
                                                                      (``TIMESTAMP`` reads 0)
======================== ============================================ ====================================================

``CTRL.ENABLE`` resets to 0, and the front end stays idle until software sets
it.

The product build has four chains. The parameter ``NUM_CHAINS`` (default 4) is
lowered only for the layout run of one chain with the shared control. With
fewer chains the missing chains read as inactive everywhere: their stream lanes
are zero and their status registers read 0.

Timestamps
----------

A 24-bit counter (``TIMESTAMP``) counts ``clk`` cycles from 0 in the first
cycle after reset and wraps. The ADC sample presented in cycle *c* has ADC
timestamp *c*. Every time on the streams and on the feedback port is an ADC
timestamp. Timestamps are compared modulo 2^24 over a signed difference, so a
time up to 2^23 cycles (26 ms) in the past or the future is ordered correctly.

ADC input
---------

==================== === =============== ========================================================
port                 dir width           description
==================== === =============== ========================================================
``adc_valid``        in  NUM_CHAINS      sample valid, one bit per chain
``adc_i``, ``adc_q`` in  12 x NUM_CHAINS two's complement I and Q, chain *n* in bits [12n+11:12n]
==================== === =============== ========================================================

The block takes one sample per chain in every cycle and never stalls.

- A cycle with ``adc_valid`` low on a chain is processed as a zero sample on
  both rails. It is never a clip and it increments that chain's
  ``ADC_INVALID`` counter.
- A sample with either rail at -2048 or +2047 is a clip and increments the
  chain's ``CLIP`` counter.
- Chains cleared in ``MODE.CHAIN_MASK`` are still conditioned and counted, but
  take no part in any decision, and their stream lanes read zero.

While ``ADC.DC_EN`` is set, a DC-offset loop with a time constant of
2^``DC_SHIFT`` cycles runs on every chain. It is frozen from a gain write of
the chain to the end of its settle, and while a packet is acquired. With
``ADC.DC_ACQ`` also set (the reset value) an acquisition follows every settle,
and the loop is also frozen while the state machine holds the gain (OFDM_SIG,
RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and IGNORE), so the estimate of the
acquisition is subtracted unchanged through the packet and after it until the
next gain write.
Let *e* be the first cycle in which the new gain is assumed (see RFIC gain
port) and *A* = 2^``DC_ACQ_LEN.LOG2`` (256, one L-STF period, at reset). The
mean of the *A* samples taken at the ADC port in cycles *e* to *e* + *A* - 1
replaces the estimate, and the first sample it is subtracted from is the one
taken in cycle *e* + *A* + 1. A gain write of the chain discards its estimate.
With the strobe in cycle *s*, nothing is subtracted from the samples taken in
cycles *s* to *e* - 1, and unless the loop is held it starts again from zero
with the sample taken in cycle *e* - 1, so the estimate of the old gain is
never subtracted after the write. A clip or an invalid sample among the *A*,
or a new gain write, abandons the acquisition, and the loop goes on from the
value it has reached. The length in force at *e* holds for the whole
acquisition, even when a swap falls inside it. With ``DC_ACQ`` = 0 the
estimate is frozen through the settle and kept.

An acquisition that takes packet samples (an L-STF with a large CFO, the
L-LTF, data or DSSS chips) can be tens of LSB from the offset, and that error
stays in the legs until the next gain write. The loss decision does not read
it (see Loss power).

The estimate *E* is kept with 16 fraction bits, and floor(*E* + 1/2) is
subtracted from the sample of every cycle on each rail. While *E* is held
this leaves a constant offset of at most half an LSB, which the loss power
leaves out.

No short-window event is taken on a window that holds samples from both sides
of a gain write or of an acquisition load. Absolute detect, relative rise and
loss skip the updates that leave the power unit up to 27 cycles after the last
cycle of a gain write or settle, and the first ``SHORT_WIN`` + 15 updates
after an acquisition load of any chain. The DC load of the rise wait (see
Neighbour guard, Settle, and ``RISE_WAIT``) is the acquisition load. The relative rise waits longer (see Neighbour guard, Settle).
The neighbour level block keeps acting on the skipped updates.

RFIC gain port
--------------

==================== === ============== =====================================================
port                 dir width          description
==================== === ============== =====================================================
``rfic_gain_index``  out 7 x NUM_CHAINS gain index in 1 dB steps, chain *n* in bits [7n+6:7n]
``rfic_lna_state``   out 2 x NUM_CHAINS LNA state 0 to 3
``rfic_gain_strobe`` out NUM_CHAINS     one-cycle write strobe
==================== === ============== =====================================================

Index and LNA state change only in a cycle with the strobe high. With the
strobe in cycle *s*, the chain settles in cycles *s* to
*s* + max(``SETTLE``, 1) - 1, and *s* + max(``SETTLE``, 1) is the first cycle
in which the new gain is assumed at the ADC. The gain in dB seen by the block
is rho = index + ``LNA_GAIN`` of the LNA state.
Strobes on different chains may fall in the same cycle, and every chain
written in one gain step is written in the same cycle. No strobe is issued
while a lock window is open (from the rise of the OFDM or DSSS lock to the end
of that reception), because relock is digital.

**Lock latency.** The lock latency of an OFDM PPDU runs from its first L-STF
sample at the ADC to the lock time *t0* of its reception (see Output streams).
The demodulator synchronizes on the L-STF after *t0*, and its coarse CFO and
timing estimate needs the last two L-STF periods (1.6 us, 32 samples at 20
Msps). A PPDU locked later than 6.4 us is therefore lost at its SIG. For PPDUs
from -82 to -10 dBm of total power at the antenna, of any width, the target is
4.8 us for at least 99% of packets with ``RFIC.SETTLE`` at its reset value of
64 cycles or below. Every gain write settles before the next measurement, so a
longer settle count adds its excess once for every gain write before the lock:

  T_lock <= min(4.8 us + k x max(0, ``SETTLE`` - 64) / 320 MHz, 6.4 us)

where *k* is the number of strobe cycles at the RFIC port from the first L-STF
sample to *t0*. The 99% target applies for ``SETTLE`` up to 192 cycles (see
Largest settle count). Above that count a PPDU whose first term exceeds 6.4 us
either locks within 6.4 us or is not received, and no fraction of such PPDUs
is required to lock. It is not received when it reaches the lock deadline
(``LOCK_LATE``), when nothing detects it (``WATCHDOG``), or when it locks
inside the deadline but later than 6.4 us (``SIG_FAIL``). All three end in
IGNORE (see Ignored packets).

**Lock deadline.** An OFDM lock time is at most ``LOCK_TIME.DEADLINE`` + 1
cycles (2048, 6.4 us, at reset) after the decision that began the
acquisition. That decision is the exit from LISTEN, IGNORE or RIFS, or a
saturation in FINE or CLASSIFY while the chains are at coarse step 0. Either
way a packet that saturates has its decision two cycles before the strobe of
coarse step 1. The decision starts a new acquisition: the watchdog, the lock
deadline, the neighbour level (see Neighbour guard) and the packet reference
(see Ignored packets) all start again from it, because the saturating packet
need not be the one that began the running acquisition. A saturation that
writes coarse step 2 or 3 is part of the running acquisition and keeps all
four. When the OFDM detection is high in COARSE, FINE or CLASSIFY in the cycle of
the deadline or later, the packet is not received. The state machine goes to
IGNORE and counts ``LOCK_LATE``, with no lock, no ``START`` tag, no
``rx_start`` and nothing on the streams for it, and IGNORE ends by its own
rules (see Ignored packets).

The decision comes at least ``SAT_THRESH`` cycles after the first L-STF sample
for a packet that saturates, and later for one that clips only on its peaks or
is detected, so the deadline leaves the demodulator 1.6 us less that delay. A
PPDU that meets 6.4 us in the limit above is never refused by the deadline.
One locked close to the deadline can still be too late for the demodulator: a
weak PPDU detected about 1 us into its L-STF can lock up to about 7.4 us after
its start and is lost at its SIG.

With the last sample of the packet in cycle *e* and noise after it that reads
below the loss level, the state machine is back in LISTEN no later than cycle

  *e* + ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 260 + max(``SETTLE``, 1),

1,860 cycles (5.81 us) after *e* at the reset values and 2,819 cycles
(8.81 us) at ``SETTLE`` = 1023. It holds for any DC offset at the ADC with
``DC_EN`` clear, and with ``DC_EN`` and ``DC_ACQ`` set, because the loss power
leaves out an offset that stays constant over its window (see Loss power for
the rounding of the wider channels). Noise that reads below the loss level
includes the ADC's own quantization, which at a low gain can toggle a
fractional offset by one LSB and read above it.
With ``DC_EN`` set and ``DC_ACQ`` clear the loop keeps moving after *e* and no
bound is given. The constant is the worst case of the loss path, reached when
the last leg sample that holds *e* falls on an update, and it has no margin
there. Every other phase of *e* against the 16-cycle update beat reaches
LISTEN 1 to 15 cycles earlier. With ``DC_EN`` set the bound runs from the
latest of *e*, *d* + 240 and *h*, where *d* is the first cycle in which the
estimate of the last DC acquisition is subtracted (see ADC input) and *h* the
cycle in which the state machine enters the first state that holds the gain.
Loss skips the windows that hold samples from both sides of the load, and
until *h* the loop still moves the estimate, so both matter only for a PPDU
whose energy ends before its lock. This is the IGNORE bound (see Ignored packets) with the INIT write and its
settle.

When a loss waits for the first report of an OFDM reception (see MAC
outputs), the bound runs from the later of *e* and the cycle *r* in which that
report is accepted. ``rx_start`` follows in *r* + 1, ``rx_end`` with reason
loss and INIT in *r* + 2, and LISTEN by *r* + 6 + max(``SETTLE``, 1).

An acquisition without an OFDM detection goes on to a DSSS lock, a DSSS
detection or the watchdog. At long settle counts the L-STF of a PPDU can end
inside the settles of its coarse steps, so that nothing detects it. Such a
PPDU is not received either. The watchdog sends the state machine to IGNORE
and counts ``WATCHDOG``, and the LISTEN bound above holds from the later of
*e* and the first cycle of that IGNORE.

**Largest settle count.** A PPDU that takes every coarse step (three coarse
writes and the fine write, *k* = 4) meets the first term of the limit within
6.4 us while 4.8 us + 4 x (*S* - 64) / 320 MHz <= 6.4 us, that is for
``SETTLE`` up to *S* = 192 cycles. A PPDU of the range that takes two coarse
steps and the fine write (*k* = 3, -10 dBm) does so up to 234 cycles. Above
these counts such a PPDU may reach the deadline and is then not received.

**Strong signals.** Above the range a PPDU takes every coarse step. One that
clips at coarse step 2 only now and then, such as a 160 MHz PPDU at -10 dBm
in every 20 MHz part (-1 dBm in all), can take the third step as late as the
end of the fine measurement window at step 2, one window wait (1.5 us at the
reset values) later than the range allows. Its limit is

  T_lock <= min(6.3 us + k x max(0, ``SETTLE`` - 64) / 320 MHz, 6.4 us)

so its first term stays within 6.4 us for ``SETTLE`` up to 72 cycles.

Output streams
--------------

There are five AXI4-Stream masters with the same signals:

======== =================================================== ========= =====================
stream   leg                                                 beat rate beat spacing (cycles)
======== =================================================== ========= =====================
``p20``  primary 20 MHz                                      20 Msps   16
``s20``  secondary 20 MHz (the other half of the primary 40) 20 Msps   16
``p40``  primary 40 MHz                                      40 Msps   8
``p80``  primary 80 MHz                                      80 Msps   4
``w160`` full 160 MHz band                                   160 Msps  2
======== =================================================== ========= =====================

============== === ===== ================================================================
signal         dir width description
============== === ===== ================================================================
``<s>_tvalid`` out 1     beat valid
``<s>_tready`` in  1     demodulator ready
``<s>_tdata``  out 128   lane *n* in bits [32n+31:32n] is {Q[15:0], I[15:0]} of chain *n*
``<s>_tuser``  out 34    beat tags, below
``<s>_tlast``  out 1     last beat of a reception
============== === ===== ================================================================

Lanes of chains cleared in ``CHAIN_MASK`` are zero, and samples saturate to 16
bits. The mask is applied as a beat enters its FIFO, so a swap in cycle *c*
that changes ``CHAIN_MASK`` applies to the beats from ``TS`` = *c* - L + 2 on,
including those that were in the delay at the swap. Legs outside the operating
channel (for example ``p80`` when the channel is 20 MHz wide) still run and
carry no meaning.

A data leg rejects an adjacent channel of its own width by at least 45 dB,
and its error against a double-precision model of the shipped coefficients is
at most -60 dBc. Its passband ripple has no limit of its own. Over the
occupied band the largest ripple is 2.02 dB p-p, on the 20 MHz leg at either
edge of a 160 MHz channel over +/-9.53 MHz (``p20`` at primary 0 and 7,
``chz-filters-data``).

.. table:: tuser fields

   ===== =========== =====================================================================
   bits  field       meaning
   ===== =========== =====================================================================
   23:0  ``TS``      ADC timestamp of the sample at the centre tap of the leg's filters
   27:24 ``RX_NUM``  number of the latest reception whose lock time is at or before ``TS``
   28    ``START``   first beat of a reception, the first sample at locked gain
   29    ``RELOCK``  first beat at the relocked digital gain
   30    ``GAP``     one or more beats were dropped just before this beat
   31    ``ABORT``   the reception ended abnormally, set on its ``tlast`` beat
   32    ``OFDM_EN`` the beat belongs to an OFDM reception
   33    ``DSSS_EN`` the beat belongs to a DSSS reception
   ===== =========== =====================================================================

Streams run continuously while ``CTRL.ENABLE`` is 1. A demodulator sees noise
between receptions, and a beat is offered whether or not a reception is open.
Successive beats of one stream differ in ``TS`` by the beat spacing unless
beats were dropped, and ``TS`` is a multiple of the beat spacing. The handshake
is AXI4-Stream: once ``tvalid`` is high it stays high, with ``tdata``,
``tuser`` and ``tlast`` stable, until ``tready`` is high.

**Common latency.** Every leg is delayed to one latency L = 1216 cycles
(3.8 us). With ``tready`` high and the FIFO empty, the beat with timestamp *ts*
is offered (``tvalid`` high) in cycle *ts* + L.

**Receptions.** A reception starts when the state machine locks (the OFDM or
DSSS enable rises) in cycle *t0*. Its lock time is *t0* and its number is the
previous number plus one, modulo 16. The reception is closed at a close time
*t1* in ADC time. *t1* is the reported PPDU end for a normal end, or the cycle
of the decision for an abnormal one, but never earlier than *t0* + 1 and never
more than L - 4 cycles (1212) before the cycle of the decision that closes the
reception. The second bound moves the close of a short packet whose report
came late, because a close reaches the streams in the cycle after its decision
and is placed no more than L - 2 cycles back from the cycle after that. On
every stream (merged tags below give the order when one beat stands for more
than one lock or close):

- ``START`` is set on the first beat with ``TS`` >= *t0*.
- ``tlast`` is set on the first beat with ``TS`` >= *t1*, and ``ABORT`` with it
  when the end is abnormal.
- ``OFDM_EN`` or ``DSSS_EN`` is set on every beat from the ``START`` beat to the
  ``tlast`` beat inclusive.
- ``RELOCK`` is set on the first beat with ``TS`` >= the relock time (the first
  LTF sample).

Every reception that got a ``START`` beat gets a ``tlast`` beat, whether or not
the MAC saw ``rx_start``, unless ``rst_n`` is asserted before the demodulator
has taken that beat. ``START`` of the next reception never comes before
``tlast`` of the previous one. Two receptions may be in flight in the delay at
once (a RIFS burst), and the tags of both are delivered.

**Merged tags.** A beat can stand for more than one lock or close: those in its
window (the ADC times after the previous beat up to its own ``TS``) and, after a
``GAP``, those in the windows of the beats dropped before it. The events of a
beat are read in ADC-time order, a close before a lock of the same time, and
its tags say:

- ``tlast``: the first event is a close, the close of the reception that was
  open on the stream before this beat, and ``ABORT`` is that close's flag.
- ``START``: the last event is a lock, and this beat is the first beat of
  reception ``RX_NUM``, which is open after it.
- ``OFDM_EN`` and ``DSSS_EN``: on a ``START`` beat the kind of the reception it
  starts, otherwise the kind of the reception that was open before the beat.

A beat with both ``tlast`` and ``START`` therefore closes the previous
reception and then starts reception ``RX_NUM`` with itself. A reception whose
lock and close both fall in the events of one beat has no beat of its own on
that stream and is lost whole there, with no ``START``, no ``tlast`` and no tag
of its own. ``RX_NUM`` shows it: a number that ``RX_NUM`` passes over without a
``START`` beat of its own is a reception lost whole on that stream. On a
``START`` beat the lost receptions are those numbered between the previous
``START`` and ``RX_NUM``, and on another beat those after the previous
``START`` up to ``RX_NUM``. Without ``GAP`` a beat passes over at most one
number. Behind a ``GAP`` more than 15 lost receptions are counted modulo 16. A
demodulator that follows these rules keeps every beat of a reception that
reached the stream and never joins two receptions.

**Demodulator enables.** ``ofdm_en`` and ``dsss_en`` are levels in ADC time plus
L: ``ofdm_en`` is high in cycle *c* exactly when *c* - L lies in [*t0*, *t1*] of
an OFDM reception, and likewise ``dsss_en``. With ``tready`` held high they are
high from the cycle the ``START`` beat is offered to the cycle the ``tlast``
beat is offered. Under backpressure a demodulator must qualify the beats by
their ``OFDM_EN`` and ``DSSS_EN`` tuser bits, which travel with them.

**FIFO and overflow.** Each stream has a FIFO of 16 beats, and nothing upstream
ever waits. The beat with timestamp *ts* reaches its FIFO in cycle
*ts* + L - 1. It is dropped when the FIFO is full after that cycle's pop, and
then the stream's ``OVF`` counter increments and its ``STATUS.OVF`` bit is
set. A beat that arrives in the cycle the demodulator takes one from a full
FIFO is kept. The next accepted beat carries ``GAP``. The locks and closes of
a dropped beat are read with those of the next accepted beat by the rule of
merged tags, so a ``tlast`` or ``START`` that falls on a dropped beat moves to
the next accepted beat. ``RELOCK`` of a dropped beat is ORed into it.

**ENABLE = 0.** ``CTRL.ENABLE`` falls or rises in the cycle after the access
phase of the APB write that changes it, which is the first cycle in which CTRL
reads the new value. When it falls in cycle *d*, an open reception is closed
with close time *d* (abort), or *d* + 1 when it was locked in cycle *d* (the
close is never earlier than *t0* + 1). Beats up to and including the first
beat with ``TS`` >= *d* are still delivered, and after it every beat whose
window holds a close, so the closing ``tlast`` beat reaches the demodulator.
No other beat with a later ``TS`` enters a FIFO until ``ENABLE`` is set
again. When ``ENABLE`` rises in cycle *e*, beats resume from ``TS`` >= *e*.

Demodulator feedback port
-------------------------

================ === ===== ==========================================================================
port             dir width description
================ === ===== ==========================================================================
``fb_valid``     in  1     one report in this cycle, never back-pressured
``fb_rx_num``    in  4     reception number of the beats the report was decoded from
``fb_kind``      in  3     0 L-SIG, 1 HT-SIG, 2 VHT-SIG-A, 3 HE-SIG-A, 4 HE-SIG-B, 5 DSSS SFD, 6 DSSS
                           header
``fb_ok``        in  1     1 field found and valid, 0 not found or check failed
``fb_format``    in  3     0 legacy, 1 HT-MF, 2 HT-GF, 3 VHT, 4 HE-SU, 5 HE-ER-SU, 6 HE-MU, 7 DSSS
``fb_bw``        in  2     PPDU bandwidth, 0 to 3 for 20, 40, 80 and 160 MHz
``fb_bss_color`` in  6     BSS color, with HE-SIG-A
``fb_ppdu_end``  in  24    ADC timestamp of the first sample after the PPDU
``fb_field_end`` in  24    ADC timestamp of the first sample after the reported field
================ === ===== ==========================================================================

A report is accepted only from the lock cycle *t0* of a reception up to the
cycle before the decision that closes it (see the cases below), and only if
``fb_rx_num`` equals that reception's number. Any other report is dropped and
counts in ``STALE``. An accepted report of a kind the reception is not waiting
for changes nothing and counts ``STALE``. An OFDM reception waits for an
L-SIG, or an HT-SIG of format HT-GF, and then, until it has relocked, for
HT-SIG, VHT-SIG-A, HE-SIG-A or HE-SIG-B. A DSSS reception waits for the SFD
and then the header. So an L-SIG in a DSSS reception, an SFD report in an
OFDM one and a second L-SIG all count ``STALE``. Times are ADC timestamps
read from ``tuser`` and stay exact when beats are dropped. Each kind carries
these fields:

=================== ====================================================================
kind                fields used
=================== ====================================================================
L-SIG               ok, format (legacy, or the format the demodulator has found so far),
                    ppdu_end, field_end
HT-SIG              ok, format (HT-MF or HT-GF), bw, field_end, and ppdu_end for HT-GF
VHT-SIG-A, HE-SIG-A ok, format, bw, bss_color (HE), field_end
HE-SIG-B            ok, field_end (HE-MU)
DSSS SFD            ok
DSSS header         ok, ppdu_end
=================== ====================================================================

**Relock.** The last SIG field before an STF (HT-SIG for HT-MF, VHT-SIG-A for
VHT, HE-SIG-A for HE-SU and HE-ER-SU, HE-SIG-B for HE-MU) starts a relock. Its
``field_end`` is the first sample of the STF, and the first LTF sample follows
4 us later.

- A relock is on time when its ``RELOCK`` tag and new digital gain land on the
  first LTF beat of every stream, which the block guarantees for a report that
  arrives no later than cycle ``field_end`` + L + 960 (3.0 us of decode
  latency).
- Any other relock misses that beat on at least one stream, lands where the
  history read allows (below) and increments ``LATE_RELOCK``.
- A relock whose history read has not completed ``LOCK_TIME.HIST_WAIT`` + 1
  cycles (256 at reset) after the report is dropped. The digital gain is kept,
  no ``RELOCK`` tag is sent and ``LATE_RELOCK`` increments.

The on-time limit is not a register, because the block compares no time
against it. With the history read complete in cycle *v* - 1, the new gain and
``RELOCK`` are placed from the first beat with ``TS`` >= max(*l*, *v* - L +
19) of each stream, where *l* = ``field_end`` + 1280 is the first LTF sample.
Every beat has an even ``TS``, so the relock is late exactly when *v* - L + 19
is later than the first even time at or after *l*. For a report by
``field_end`` + L + 960 the read completes within 61 cycles, so *v* - L + 19
stays at least 239 cycles before *l*.

**OBSS-PD.** An accepted HE-SIG-A with ``COLOR_EN`` and ``OBSS_EN`` set, a
BSS color other than ``BSS_COLOR``, and a primary power below ``OBSS_THRESH``
ends the reception early: ``rx_end`` with reason 2, ``OBSS`` counted, PD
cleared and the state machine in IGNORE. The power compared is the
chain-combined primary 20 short-window power in the cycle of the lock, taken on
the L-STF, not the power at the report.

**Report against state change.** A report can meet the lock or the close of a
reception in one cycle:

============== =========================================== ========================================================
report meets   cycle                                       outcome
============== =========================================== ========================================================
abnormal close the decision cycle of an exit caused by     the exit takes precedence, and the report is dropped and
               ``ENABLE`` = 0, loss, a timeout or a        counted in ``STALE``
               watchdog (the cycle before its ``rx_end``,
               when the MAC saw ``rx_start``)
normal end     the decision cycle of the normal end, the   the normal end takes precedence, and a report in that
               cycle before the timestamp counter reaches  cycle or later is dropped and counted in ``STALE``. A
               the reported PPDU end (and before           report one cycle earlier (two cycles before ``rx_end``)
               ``rx_end``)                                 is accepted
lock           the lock cycle *t0*, with the number of the the report is accepted for the new reception (an
               new reception in ``fb_rx_num``              accepted L-SIG gives ``rx_start`` in *t0* + 1). A report
                                                           in *t0* - 1 is dropped and counted in ``STALE``
============== =========================================== ========================================================

MAC outputs
-----------

==================== === ===== ======================================================================
port                 dir width description
==================== === ===== ======================================================================
``rx_start``         out 1     one-cycle pulse, a PPDU was accepted (L-SIG, HT-SIG for greenfield, or
                               DSSS header)
``rx_end``           out 1     one-cycle pulse, the PPDU accepted by ``rx_start`` has ended
``rx_end_reason``    out 3     valid with ``rx_end``: 0 end, 1 loss, 2 OBSS-PD termination, 3 SIG
                               error, 4 timeout, 5 disable
``cca_primary_busy`` out 1     primary 20 busy, ED or preamble
``cca_ed_bitmap``    out 8     bit *k* is the energy-detect state of 20 MHz subchannel *k*
``cca_sec20_busy``   out 1     secondary 20 busy
``cca_sec40_busy``   out 1     secondary 40 busy
``cca_sec80_busy``   out 1     secondary 80 busy
==================== === ===== ======================================================================

Subchannel *k* of an operating channel of width W is centred at -W/2 + 10 + 20k
MHz from the LO. The primary is subchannel ``PRIMARY``. The secondary 20 is the
other subchannel of the primary 40, the secondary 40 the other 40 of the
primary 80, and the secondary 80 the other half of the 160. Bits of
``cca_ed_bitmap`` at or above W/20 read 0, and a secondary that the width does
not have reads idle.

``rx_end`` never occurs without a preceding ``rx_start``, and every
``rx_start`` is followed by exactly one ``rx_end`` unless ``rst_n`` is asserted
first. A normal ``rx_end`` is emitted in the cycle the timestamp counter
reaches the reported PPDU end, or in the cycle after ``rx_start`` when that
end has already passed (a short packet whose report arrives after it ended).

A loss ends an open reception at once, with one exception that serves the
late report above. Before the first report of an OFDM reception is accepted, a
loss in a cycle from *t0* + ``LOSS_HOLD`` + 4416 to *t0* + 6400 + L +
``DECODE_MAX`` - 1 waits for the report, and one that still stands in cycle
*t0* + 6400 + L + ``DECODE_MAX`` (8,896 cycles after *t0* at reset) ends the
reception. A loss before *t0* + ``LOSS_HOLD`` + 4416 (5,696 cycles at reset)
cannot follow an L-SIG: a PPDU locked more than 6.4 us after its start is
lost at its SIG (see RFIC gain port), so a PPDU that can still be received
has energy up to *t0* + 4351, its last L-SIG sample, and its loss comes at
least ``LOSS_HOLD`` + 65 cycles after its last sample.

**Energy detect.** The ED state of a subchannel is computed on the
chain-combined, antenna-referred power of that 20 MHz subchannel, averaged over
the last ``LONG_WIN`` - 10 blocks of 0.1 us (3 us at reset), not over the whole
long window. The ten blocks left out are the delay from the ADC to a counted
block, which keeps the reaction to a step within one long window. A burst
shorter than the long window therefore reads above its long-window power. The
state becomes busy when the power is at or above ``ED_THRESH`` and idle when it
is below ``ED_THRESH`` - ``HYST``. For an input step at the ADC that ends at
least 1 dB past the threshold it crosses, the ED state follows within one long
window. The secondary 20, 40 and 80 busy outputs use the same rule on the
secondary 20 power, the sum of the secondary 40's two subchannels and the sum
of the secondary 80's four, with ``S20_THRESH``, ``S40_THRESH`` and
``S80_THRESH`` and the same ``HYST``.

The long window is kept in 0.1 us blocks. A block is left out of a chain's
window when a settle of that chain falls within the span of ADC samples that
carry its measurement (all but -60 dB of the leg's impulse response, about
0.65 us around the block), so a gain write neither moves the ED state nor holds
the power from before it. A window with no block left on any active chain is
judged by the gain writes whose settles left its blocks out:

- When every one of them is an INIT write (coarse step 0 on every active
  chain, issued on entry to INIT), the ED and secondary states and the
  ``ED_DBM`` readings of the last window with a counted block are held until a
  block is counted again. CCA is thus kept across the gain restore after an
  ignored or received PPDU.
- When any block of the window was left out for another gain write (a coarse
  or fine step of an acquisition), the window is handled like a refilling
  window (see Validity), because the acquisition has found a signal.

A signal that begins in the settle of an INIT write, or less than about 0.75 us
before its strobe, is followed by the ED state only from the first block after
the settle. That result reaches the CCA outputs no later than ``SETTLE`` + 326
cycles after the strobe (4.2 us at ``SETTLE`` = 1023).

**Preamble detect.** PD busy is set when the state machine classifies a packet
(OFDM or DSSS detected on the primary). It is cleared at ``rx_end``, at SIG
failure, at loss, at OBSS-PD termination, on every entry to INIT or IGNORE and
when ``ENABLE`` falls. ``cca_primary_busy`` is ED of the primary OR PD.

**Validity.** The CCA outputs read busy (``cca_primary_busy`` 1, the
in-channel bits of ``cca_ed_bitmap`` 1 and each secondary the width has busy)
in three cases:

- while ``ENABLE`` is 0
- after ``ENABLE`` rises or a configuration swap, until the long window has
  refilled with samples taken under the new configuration and holds a counted
  block on an active chain
- while no active chain has a block left in its long window, unless the window
  is held as above

**Measurement legs.** Power, events, detection and CCA are taken on one 20 MHz
measurement leg per subchannel and chain. Two figures of a leg are specified,
both for a single chain with every other chain idle:

- Rejection is the leg's output power for noise that fills its own L-STF band
  (+/-7.5 MHz from its centre), divided by its output power for noise of equal
  power that fills the occupied band (+/-9.53 MHz) of another 20 MHz slot. It
  is at least 35 dB for every other subchannel of the operating channel and
  for anything outside the operating channel, that is a filled 20 MHz slot
  anywhere in +/-160 MHz whose nearest edge is at least 10.47 MHz from the leg
  centre.
- Delay is the largest group delay of the leg over its L-STF band, from the ADC
  input port to the leg, in cycles: the slope of the phase of the leg output
  against the tone frequency, for tones within +/-7.5 MHz of the leg centre. It
  is at most 0.6 us (192 cycles). The legs need not have linear phase.

**Neighbour guard.** The guard compares, on each short-window update, the
chain-combined short-window power of every other subchannel of the operating
channel with the primary's. It acts on the events of the primary by four
rules:

- **Level.** The primary is blocked while a subchannel exceeds the primary by
  more than ``NBR_MARGIN`` (default 16 dB) on an update with a full short
  window, and for ``NBR_HOLD`` more updates (24, 1.2 us at the reset values)
  after the last such update. Updates of a refilling window after a gain
  change do not start the block, but they count toward the hold, so a block
  raised before a gain write has ended by the lock decision that follows it. A
  refilling update on which a subchannel exceeds the primary by more than
  ``NBR_MARGIN`` restarts a block that is still running, so a neighbour that
  ends during the refill stays covered for ``NBR_HOLD`` updates.
- **Reference.** A relative rise is also blocked while a subchannel exceeds the
  primary's power of 4 us earlier (the rise reference) by more than
  ``NBR_MARGIN``.
- **Onset.** While a subchannel exceeds the rise reference by more than
  ``NBR_MARGIN`` - ``ONSET_DROP`` (11 dB at reset), a relative rise is taken
  only from update ``ONSET_WAIT`` + 1 (the fifth at reset) of a run of such
  updates without a level or reference block. ``ONSET_WAIT`` = 0 turns the
  onset rule off.
- **Settle.** A relative rise is taken only from update ``RISE_WAIT`` + 1 (the
  83rd at reset) after the last gain write or settle, or after the updates
  skipped at a DC load (see ADC input), so that its reference was measured at
  the current gain and offset.

While the primary is blocked, no detect or relative-rise event is raised on it,
so the DETECT and RISE counters do not count, and the state machine does not
lock. A lock decision taken while blocked goes to IGNORE. PD stays idle and no
``rx_start`` follows. That IGNORE is left for INIT once the subchannels have
stayed within the margin for ``NBR_QUIET`` updates (eight at reset), so the
gain is restored before the level block ends. A ``NBR_QUIET`` above
``NBR_HOLD`` acts as ``NBR_HOLD``.

An acquisition also does not lock when its neighbour level exceeds the packet
reference (see Ignored packets) by more than ``NBR_MARGIN`` at the lock
decision. The neighbour level is the highest short-window power of any other
subchannel of the operating channel read on an update of the acquisition (after
its start, see RFIC gain port, Lock deadline) on which the level rule acts,
that is with a full window, or with a refilling one while a level block is
running, and outside the 27 cycles after a gain write or settle. It starts
again from the lowest value at every start. Its lock decision goes to IGNORE in
the same way even when the level block has ended by then. This rule is needed
because the short windows are empty for about 0.8 us after every settle, so the
hold of a neighbour that ends in that span can run out before the lock
decision. It compares the neighbour with the packet and not with the primary
reading of the same update, because a neighbour that began before the primary
packet, even one that began the acquisition, must not be compared with the
noise that preceded the packet.

A packet on another subchannel shows on the primary leg at least 35 dB below
its own level, 19 dB beyond the default margin. The splatter that a transmitter
at the limit of the 802.11 transmit spectrum mask puts into the leg of the
subchannel next to it lies below the level of one 20 MHz part of its PPDU by
the figures below. They come from the median of the primary's long-window power
over a 1 ms neighbour at -55 dBm per 20 MHz (``top-dir-neighbour-wide-160``).

============== ==================================== =========================
neighbour PPDU splatter in the adjacent primary leg beyond the default margin
============== ==================================== =========================
20 MHz         25.75 dB                             9.75 dB
40 MHz         23.0 dB                              7.0 dB
80 MHz         21.5 dB                              5.5 dB
============== ==================================== =========================

The reference and onset rules cover the turn-on of such a neighbour, whose
splatter reaches the primary window before the subchannel's own window has
filled, and the level hold covers its end. While it is on the air and up to
10 us after it ends, it must not lead to a lock, a PD busy or a DETECT or RISE
count on the primary. This holds for a turn-on no steeper than the 100 ns
transition of IEEE 802.11, 17.3.2.5. A steeper turn-on can count DETECT or
RISE on the primary and start an acquisition, which then sees the neighbour
above the margin and goes to IGNORE at its lock decision. Saturation events
and ED CCA are not blocked. A primary packet with a neighbour more than
``NBR_MARGIN`` stronger is not received, and one whose neighbour exceeds the
rise reference by more than ``NBR_MARGIN`` is taken by absolute detect only.

Ignored packets
---------------

The state machine goes to IGNORE (state 11) when a packet is acquired but not
received:

- on a watchdog expiry
- on an OFDM detection past the lock deadline (see RFIC gain port)
- on a SIG failure, or a SIG, SFD or header timeout
- on an OBSS-PD termination
- on a DSSS detection in 5 GHz or with DSSS off
- on a lock decision blocked by the neighbour guard

Absolute detect is off in IGNORE, and a saturation edge still captures a new
packet. A relative rise captures one only when it is raised while the primary
power is at least ``CAP_MARGIN`` (6 dB at reset) above the capture reference,
in a cycle after one in which that did not hold. The capture reference is the
packet reference (below) as it stands when IGNORE is entered, and it is held
while the state machine stays in IGNORE. The margin is needed because a 0.8 us
window of OFDM data spreads by several dB and raises the relative rise alone
now and then within a long packet.

IGNORE ends at the end reported for the packet, after ``IGNORE_MAX`` cycles,
on the neighbour rule (see Neighbour guard), or at loss. In IGNORE the loss
level is the higher of ``LOSS_THRESH`` and the packet reference minus
``IGN_DROP`` (20 dB at reset). The packet reference is the highest
chain-combined primary short-window power read on an update with a full window
and no settle since the acquisition of the packet began (see RFIC gain port,
Lock deadline).

If the last sample of the packet enters the ADC port in cycle *e* and nothing
but noise follows, the state machine leaves IGNORE no later than cycle

    *e* + ``LOSS_HOLD`` + 16 x ``SHORT_WIN`` + 256,

1,792 cycles (5.6 us) after *e* at the reset values, whatever gain the coarse
steps and the fine write left, provided the noise alone reads below the loss
level in force. Like the LISTEN bound (see RFIC gain port) the constant is the
worst case of the loss path with no margin, and it holds under the same DC
settings, from the same latest cycle. It goes to INIT, which writes coarse step 0.

**Other signals.** The detectors can take a signal that is not 802.11. A
steady tone about 2.9 to 3.4 MHz above the primary centre passes both OFDM
tests at the reset template and thresholds, and a narrowband interferer can
pass the OFDM or the DSSS test. A signal that passes is locked like a packet.
No SIG, SFD or header is found in it, so the reception ends in IGNORE by a SIG
failure or a SIG or SFD timeout, with an abort ``tlast`` and no ``rx_start``.
A signal that no detector takes ends its acquisition at the watchdog. IGNORE
then lasts while the signal reads above the IGNORE loss level, at most
``IGNORE_MAX``, and the INIT that follows can acquire it again. A signal
closer to the ADC's zero frequency than 20/``SHORT_WIN`` MHz can pass absolute
detect on ``P20_POWER`` and read below the loss level in the loss power, so
its acquisition can end by loss before the watchdog and start again from
LISTEN.

RIFS
----

With ``MODE.RIFS_EN`` set, a normal end takes the state machine to RIFS
(state 10) in the cycle after the end decision. The gain is held, the
correlator restarts and a timer runs ``RIFS.WAIT`` cycles. A packet that
follows within ``RANGE`` of the level of the ended one is taken straight to
FINE, counts ``RIFS`` and starts a new acquisition, as an exit from LISTEN
does (see RFIC gain port, Lock deadline). Otherwise the state machine goes to
INIT. The match uses these values:

- an update is a cycle with a new short-window reading of ``P20_POWER``, one
  every 16 cycles;
- *S* is the primary power read in the cycle of the latest lock decision;
- *W* is ``SHORT_WIN`` as it acts (4 to 32);
- *t*\ :sub:`end` is the PPDU end of the report that gave ``rx_start``, as
  reported, even when it lies before the lock;
- an update is near when abs(``P20_POWER`` - *S*) <= ``RANGE``, with the *S*
  in force in its own cycle;
- the run of an update is the number of consecutive near updates up to and
  including it, counted on every update in every state and saturating at 63;
- an update in cycle *c* is clean when ``TIMESTAMP``\ (*c*) - *t*\ :sub:`end`
  >= 32 x *W* + 448 (signed 24-bit difference).

On every update in RIFS once the timer has run out, in this order:

- a near and clean update with a run of at least *W* + 13 is a match and goes
  to FINE, where the fine gain is taken from the reading of that update with no
  ``FINE_WAIT`` count, because its window holds only samples of the new packet;
- an update that is not near, from the ``RIFS_WIN``-th update after the timer
  ran out on (0 acts as 1), goes to INIT;
- any other update leaves the state machine in RIFS.

The window of an update in cycle *c* holds ADC samples *c* - 16 x *W* - 236 to
*c* - 61. A clean match therefore has the oldest window of its run wholly
after *t*\ :sub:`end` and its own window wholly after the newest sample of that
oldest window, so neither the tail of the ended PPDU nor a window still
filling with the new packet is matched, and ``RANGE`` bounds the new packet
from both sides. Noise that reads within ``RANGE`` of *S* can still be
matched. A run under way at the ``RIFS_WIN``-th update goes on to its match,
so RIFS ends at most ``RIFS_WIN`` + *W* + 12 updates after the wait, or on the
first clean update when that is later.

Lock deferral
-------------

Every lock and every close is queued for the streams in a queue of eleven
entries. A lock is taken only while the queue has room for it and for its
close, that is, while the queued entries and the lock and close being written
number at most nine. A lock decision without that room is deferred. The state
machine waits in CLASSIFY and locks once room is free while a detector is
still high, or the watchdog or the lock deadline sends it to IGNORE. Each run
of deferred lock decisions counts ``LOCK_DEFER`` once. No queue entry, and so
no ``START``, ``tlast`` or ``ABORT`` tag, is ever lost to a full queue. With
the detector timing of the design a deferral cannot occur.

APB4 register port
------------------

=========== === ===== ==================================================================
port        dir width description
=========== === ===== ==================================================================
``psel``    in  1     APB4 select
``penable`` in  1     APB4 enable
``pwrite``  in  1     APB4 write
``paddr``   in  12    byte address, bits [1:0] ignored
``pwdata``  in  32    write data
``prdata``  out 32    read data, 0 outside the access phase of a read
``pstrb``   in  4     write byte strobes, a byte whose strobe is 0 keeps its value
``pprot``   in  3     ignored
``pready``  out 1     high in every access phase once out of reset (no wait states), low
                      outside the access phase and in reset
``pslverr`` out 1     high in the access phase of an access to an unmapped address
=========== === ===== ==================================================================

A read of an unmapped address returns 0, and a write to one changes nothing.
Writes to read-only registers are ignored without error. Fields not listed read
0.

**Shadowing.** Every configuration register (0x100 to 0x1A4) has a program
copy, which APB reads and writes at the addresses of the map, and an active
copy, which the hardware uses. The active copy is read-only at the same offset
plus 0x200 (0x300 to 0x3A4), with the fields and reset values of the program
copy. Writing ``CTRL.COMMIT`` requests a swap, and the request is checked
first. It is refused when the program copy has no active chain
(``CHAIN_MASK`` & ((1 << NUM_CHAINS) - 1) = 0), an 80 or 160 MHz width with
``BAND`` = 2.4 GHz, or ``PRIMARY`` >= W/20. A refused request sets
``STATUS.REFUSED``, increments ``REFUSED`` and keeps the active copy. An
accepted request sets ``STATUS.COMMIT_PENDING``.

The swap takes place in the first cycle in which the state machine is in
LISTEN or IGNORE, no reception is open on the streams, and the ``tlast`` beat
of the last reception has entered every stream FIFO. In that cycle:

- every active field takes the value of its program copy
- ``STATUS.SWAPPED`` is set and ``SWAP`` increments
- the state machine goes to INIT
- the measurement tree, power windows and histories, correlators and every
  hysteresis state are cleared

Detection then stays off for ``FLUSH`` cycles, and CCA reads busy until the
long window refills (see Validity).

Meeting cases on one register or resource:

=========================================================== =======================================================================
case                                                        outcome
=========================================================== =======================================================================
counter clear and increment in the same cycle               the clear wins and the counter reads 0
``COMMIT`` written while a commit is pending                no effect beyond the pending request, one swap follows
``COMMIT`` written in the swap cycle                        the swap completes and a new request is checked and made pending
program field written while a commit is pending             the swap copies the program copy as it is in the swap cycle. A write in
                                                            the swap cycle itself is not copied
program write that makes a pending request invalid          the request is withdrawn, ``STATUS.REFUSED`` is set and ``REFUSED``
                                                            increments
``STATUS`` W1C write in the cycle a sticky bit is set again the bit stays set
``ENABLE`` cleared while a commit is pending                the request stays pending, and the swap happens after ``ENABLE`` is set
                                                            again
``ENABLE`` cleared in any state                             the state machine goes to INIT and waits there. An open reception gets
                                                            ``rx_end`` with reason disable and an abort ``tlast`` beat, and PD busy
                                                            clears. The RFIC gain is left as it is, and no strobe is issued until
                                                            ``ENABLE`` is set again, when INIT writes coarse step 0
=========================================================== =======================================================================

Register map
~~~~~~~~~~~~

Access is RO read-only, RW read-write, W1 write 1 to act (reads 0 unless
stated) or W1C write 1 to clear. dB fields are two's complement in 0.25 dB.
Cycle counts are in ``clk`` cycles (320 per microsecond). Chains are *n* = 0 to
3 and subchannels *k* = 0 to 7.

========== ============== ============== ===== ====== ========== ============================================================
address    register       field          bits  access reset      description
========== ============== ============== ===== ====== ========== ============================================================
0x000      ID             ID             31:0  RO     0x47444645 block identifier
0x004      VERSION        VERSION        31:0  RO     0x00010000 register map version
0x008      CTRL           ENABLE         0     RW     0          run the front end, not shadowed, in effect from the cycle
                                                                 after the write (see Output streams, ENABLE = 0)
\                         COMMIT         1     W1     0          request a configuration swap, reads as ``COMMIT_PENDING``
\                         CNT_CLEAR      2     W1     0          clear every counter
0x00C      STATUS         COMMIT_PENDING 0     RO     0          a swap request is pending
\                         REFUSED        1     W1C    0          a commit was refused
\                         SWAPPED        2     W1C    0          a swap has taken place
\                         OVF            7:3   W1C    0          stream overflow, bit 3 p20, 4 s20, 5 p40, 6 p80, 7 w160
0x010      RX_STATUS      STATE          3:0   RO     0          receive state (table below)
\                         RX_NUM         7:4   RO     0          number of the latest reception
\                         RX_OPEN        8     RO     0          a reception accepted by ``rx_start`` is open
\                         SETTLED        9     RO     0          digital gain loop settled
\                         OFDM_EN        10    RO     0          ``ofdm_en`` output
\                         DSSS_EN        11    RO     0          ``dsss_en`` output
\                         PD_BUSY        12    RO     0          preamble-detect CCA
0x014      TIMESTAMP      TS             23:0  RO     0          timestamp counter
0x018      CCA_STATUS     PRIMARY        0     RO     1          ``cca_primary_busy``
\                         SEC20          1     RO     0          ``cca_sec20_busy``
\                         SEC40          2     RO     0          ``cca_sec40_busy``
\                         SEC80          3     RO     0          ``cca_sec80_busy``
\                         ED_BITMAP      15:8  RO     0          ``cca_ed_bitmap``
0x01C      P20_POWER      P20_DBM        11:0  RO     0          combined primary 20 power, short window, dBm
0x020 + 4n CHAIN_GAIN[n]  INDEX          6:0   RO     0          gain index of chain *n*
\                         LNA            9:8   RO     0          LNA state of chain *n*
\                         THETA          25:16 RO     0          digital gain of chain *n*, dB
0x030 + 4n CHAIN_POWER[n] ADC_DBFS       11:0  RO     0          ADC short-window power of chain *n*, dBFS
\                         P20_DBFS       27:16 RO     0          measurement primary 20 short-window power of chain *n*, dBFS
0x040 + 4k ED_POWER[k]    ED_DBM         11:0  RO     0          combined power of subchannel *k* over the last
                                                                 ``LONG_WIN`` - 10 blocks, dBm
0x200 + 4i COUNTER[i]     COUNT          31:0  RO     0          32-bit saturating counter *i*, *i* = 0 to 36 (table below)
========== ============== ============== ===== ====== ========== ============================================================

Every field of the configuration registers is RW and shadowed.

========== =========== =========== ===== ============ ================================================================
address    register    field       bits  reset        description
========== =========== =========== ===== ============ ================================================================
0x100      MODE        CHAIN_MASK  3:0   0xF          active chains
\                      BW          5:4   0            operating width: 0 20, 1 40, 2 80, 3 160 MHz
\                      BAND        6     0            0 2.4 GHz, 1 5 GHz
\                      PRIMARY     10:8  0            primary subchannel index
\                      DSSS_EN     11    1            DSSS detection (2.4 GHz only)
\                      RIFS_EN     12    0            RIFS handling
\                      TRACK_EN    13    0            digital gain keeps tracking after settled
\                      COLOR_EN    14    0            check the HE BSS color
\                      OBSS_EN     15    0            OBSS-PD early termination
\                      BSS_COLOR   21:16 0            own BSS color
0x104      ADC         DC_EN       0     1            DC-offset loop on
\                      DC_ACQ      1     1            DC acquisition after every settle (with DC_EN)
\                      DC_SHIFT    7:4   10           DC loop time constant 2^DC_SHIFT cycles
\                      CLIP_WIN    15:8  32           clip window, cycles (1 to 255, 0 acts as 1)
\                      SAT_THRESH  23:16 4            saturation when the clips in the window reach this count
0x108      RFIC        SETTLE      9:0   64           gain settle count, cycles
0x10C      LNA_GAIN    G0          7:0   0            LNA gain of state 0, whole dB
\                      G1          15:8  15           LNA gain of state 1, whole dB
\                      G2          23:16 30           LNA gain of state 2, whole dB
\                      G3          31:24 45           LNA gain of state 3, whole dB
0x110 + 4s STEP[s]     INDEX       6:0   30, 15, 0, 0 gain index of coarse step *s*, *s* = 0 to 3
\                      LNA         9:8   3, 2, 1, 0   LNA state of coarse step *s*
0x120 + 4n CAL[n]      CAL         11:0  104          antenna calibration of chain *n*, dB
0x130      WINDOW      SHORT_WIN   5:0   16           short window in 20 Msps samples (4 to 32, a smaller value acts
                                                      as 4 and a larger one as 32)
\                      LONG_WIN    13:8  40           long window in 0.1 us blocks (12 to 63, a smaller value acts
                                                      as 12). CCA reacts within it and averages its last
                                                      ``LONG_WIN`` - 10 blocks
0x134      DETECT      DET_THRESH  11:0  -340         absolute detect threshold, dBm
\                      RISE_THRESH 27:16 24           relative rise threshold, dB
\                      RISE_ONE    31:28 8            added to ``RISE_THRESH`` with one active chain, 0.25 dB
                                                      (unsigned)
0x138      LOSS        LOSS_THRESH 11:0  -360         loss threshold, dBm
\                      LOSS_HOLD   31:16 1280         loss hold time, cycles
0x13C      NEIGHBOR    NBR_MARGIN  11:0  64           neighbour guard margin, dB (see Neighbour guard)
0x140      TARGET      TA          11:0  -60          ADC target, dBFS
\                      TD          27:16 -60          digital target at the primary 20 leg, dBFS
0x144      LOOP        N           5:0   16           consecutive samples within DEV to settle (1 to 63, 0 acts as 1)
\                      DEV         15:8  6            deviation D, dB (unsigned)
\                      LARGE       19:16 1            large step 2^-LARGE
\                      SMALL       23:20 4            small step 2^-SMALL
0x148      OFDM        WIN         5:0   16           delay-and-correlate window W, samples (1 to 63, 0 acts as 1)
\                      PLATEAU     13:8  8            plateau length M, samples (1 to 63, 0 acts as 1)
\                      PEAKS       19:16 1            template peaks K at 16-sample spacing (1 to 15, 0 acts as 1)
\                      THRESH      31:24 64           plateau threshold: abs(C)^2 >= THRESH/256 x P1 x P2
0x14C      OFDM_X      XTHRESH     7:0   64           template peak threshold: abs(X)^2 >= XTHRESH/256 x E_t x P_16
\                      THRESH_ONE  15:8  128          plateau threshold in place of ``OFDM.THRESH`` with one active
                                                      chain
0x150      TEMPLATE[0] TAP         31:0  0xF7CF0A22   template taps 0 to 3. In TEMPLATE[r] tap 4r + *t* is in bits
                                                      [8t+7:8t] as {Q[3:0], I[3:0]}
0x154      TEMPLATE[1] TAP         31:0  0x0ACFF705   template taps 4 to 7
0x158      TEMPLATE[2] TAP         31:0  0x7FFCA022   template taps 8 to 11
0x15C      TEMPLATE[3] TAP         31:0  0xA0FC7F50   template taps 12 to 15
0x160      DSSS        THRESH      7:0   48           peak bin over mean: peak >= THRESH/16 x mean
\                      SYMS        11:8  4            consecutive symbols K (1 to 15, 0 acts as 1)
0x164      WATCHDOG    WDOG        19:0  7680         watchdog between LISTEN and lock, cycles
0x168      SIG_TIMEOUT SIG_TO      19:0  10240        SIG report timeout from lock, cycles
0x16C      SFD_TIMEOUT SFD_TO      19:0  51200        DSSS SFD report timeout from lock, cycles
0x170      HDR_TIMEOUT HDR_TO      19:0  20480        DSSS header report timeout from SFD, cycles
0x174      IGNORE_MAX  IGN_MAX     23:0  1760000      longest stay in IGNORE, cycles
0x178      RIFS        RANGE       11:0  40           RIFS power range, dB (unsigned)
\                      WAIT        27:16 640          RIFS gain hold, cycles
0x17C      FLUSH       FLUSH       15:0  2560         detection off after a swap or enable, cycles
0x180      DECODE      DECODE_MAX  15:0  1280         longest report latency after a field leaves the streams, cycles
0x184      CCA_ED      ED_THRESH   11:0  -248         ED threshold, dBm
\                      HYST        23:16 12           hysteresis, dB (unsigned)
0x188      CCA_SEC     S20_THRESH  11:0  -248         secondary 20 threshold, dBm
\                      S40_THRESH  27:16 -236         secondary 40 threshold, dBm
0x18C      CCA_SEC80   S80_THRESH  11:0  -224         secondary 80 threshold, dBm
0x190      OBSS_PD     OBSS_THRESH 11:0  -328         OBSS-PD threshold, dBm
0x194      GUARD       NBR_HOLD    4:0   24           neighbour level hold, short updates (0 to 31)
\                      NBR_QUIET   12:8  8            updates within the margin that end a neighbour IGNORE (0 to
                                                      ``NBR_HOLD``, a larger value acts as ``NBR_HOLD``)
\                      ONSET_WAIT  18:16 4            onset updates a relative rise waits out (0 to 7, 0 turns the
                                                      onset rule off)
\                      RISE_WAIT   30:24 82           updates a relative rise waits after a gain write, settle or DC
                                                      load (82 to 127, a smaller value acts as 82)
0x198      MARGIN      ONSET_DROP  7:0   44           onset level below ``NBR_MARGIN``, dB (unsigned, 0 to 63.75)
\                      IGN_DROP    15:8  80           IGNORE loss level below the packet reference, dB (unsigned, 0 to
                                                      63.75)
\                      CAP_MARGIN  23:16 24           IGNORE capture level above the capture reference, dB (unsigned,
                                                      0 to 63.75)
0x19C      LOCK_TIME   DEADLINE    11:0  2047         OFDM lock deadline less one, cycles (0 to 4095)
\                      HIST_WAIT   23:16 255          relock history wait less one, cycles (64 to 255, see below)
0x1A0      DC_ACQ_LEN  LOG2        3:0   8            DC acquisition of 2^LOG2 samples (8 to 10, a smaller value acts
                                                      as 8 and a larger one as 10)
0x1A4      SAMPLES     FINE_WAIT   4:0   16           short updates after a detect before the fine measurement (0 to
                                                      31)
\                      RIFS_WIN    12:8  28           short updates after ``RIFS.WAIT`` after which RIFS ends at
                                                      the first reading outside ``RANGE`` (1 to 31, 0 acts as 1,
                                                      see RIFS)
\                      TMPL_MISS   20:16 4            tainted samples a 16-sample OFDM template window may hold and
                                                      still be evaluated (0 to 16, a larger value acts as 16)
========== =========== =========== ===== ============ ================================================================

The reset coarse steps aim at -70, -40, -10 and +5 dBm: rho = 75, 45, 15 and
0 dB with ``CAL`` = 26 dB and ``TA`` = -15 dBFS.

A field with a range in the map is used as written over that range, and a
value outside it acts as stated there. Three fields need a note:

- ``RISE_WAIT`` stops at 82 because the rise reference is 80 updates old and
  two more updates leave the power unit with windows of the old gain after a
  write, so a shorter wait would compare against the old gain.
- The history read of a relock answers within 59 cycles, so a ``HIST_WAIT``
  below 64 is taken as written but drops relocks that are merely slow.
- ``FINE_WAIT`` should be at least ``SHORT_WIN``, so that the fine window holds
  only samples of the packet.

These times are not registers:

===================================================== ====================================================================
value                                                 reason
===================================================== ====================================================================
relock on-time limit, ``field_end`` + L + 960         the block judges where the tag lands, not the report time (see
                                                      Demodulator feedback port)
4 us of the rise reference and of the relock history  depth of the power-unit histories, fixed by their memories. The rise
                                                      wait minimum follows from it
updates skipped after a gain write, settle or DC load up to 27 cycles after a gain write or settle and ``SHORT_WIN`` + 15
                                                      updates after a DC load, the pipeline latencies of the power unit
L-SIG end 20 us and LTF 4 us after the STF            preamble timing of IEEE 802.11
===================================================== ====================================================================

**Relative rise.** A relative rise is raised when the chain-combined primary
short-window power exceeds its value 4 us earlier by at least ``RISE_THRESH``,
or by at least ``RISE_THRESH`` + ``RISE_ONE`` when exactly one chain is active
(8 dB against 6 dB at reset). One chain needs the higher threshold because
the difference of its readings spreads more on noise (about 1.5 dB, one
standard deviation, against 1.1 dB with two chains).

**Loss power.** Loss is judged on the loss power, not on ``P20_POWER``. For
each active chain it is the primary short-window power less the power of the
window's component at the frequency where the ADC's zero frequency falls on
the primary leg: the window mean in 20 MHz operation, and in 40, 80 and 160
MHz operation the mean of the samples taken with alternating sign, because the
ADC's zero frequency is then the band edge of the two subchannels beside the
centre. It is antenna-referred and combined over the active chains as
``P20_POWER`` is. A window that is not full reads as it does in
``P20_POWER``. An offset at the ADC, or what the DC loop leaves of it, adds
nothing while it is constant over the window, except that in 40, 80 and 160
MHz operation the rounding of the measurement bank leaves up to half a leg
LSB of it at the leg centre, which reads near ``LOSS_THRESH`` at a gain below
about 30 dB. Noise reads a little below
``P20_POWER``, by the share of one window sample in the noise near that
frequency (about 0.3 dB at 20 MHz and reset, less in 40, 80 and 160 MHz
operation, where that frequency lies on the leg's band edge). A signal closer
to that frequency than 20/``SHORT_WIN`` MHz (1.25 MHz at reset) reads below
its power, and a steady tone exactly there reads as nothing.

**OFDM plateau.** The plateau test compares the correlation of the active
chains, summed over the window, with ``OFDM.THRESH``/256 of the product of the
two summed powers. A sample counts toward the ``OFDM.PLATEAU`` samples of a
plateau only when a new term has entered the window of every active chain on
that sample and at least half of the terms of those windows, summed over the
active chains, are valid (none taken in a settle blank or before a restart).
Any other sample, such as one blanked by a gain settle on any active chain,
neither extends nor breaks the run. While any term of those windows is not
valid, the test takes the threshold *T* = 128 + floor(``OFDM.THRESH``/2)
(160 at reset) in place of ``OFDM.THRESH``, because a correlation of few terms
spreads widely and a DSSS preamble near -56 dBm would otherwise pass it on the
windows that refill after the fine write. With exactly one active chain
``OFDM_X.THRESH_ONE`` takes the place of ``OFDM.THRESH`` in both. On noise the
normalized correlation of *n* terms passes a threshold *a* with a probability
of about (1 - *a*)^(*n* - 1), so the 16 terms of one chain pass 0.25 now and
then. The reset 128 (0.5) keeps the one-chain noise rate below that of two
chains at 0.25 and still passes an L-STF at 10 dB SNR (squared correlation
0.83).

A read of ``RX_STATUS`` in the access phase of cycle *c* returns the state of
cycle *c* - 1.

.. table:: Receive states (``RX_STATUS.STATE``)

   ==== ========
   code state
   ==== ========
   0    INIT
   1    SETTLE
   2    LISTEN
   3    COARSE
   4    FINE
   5    CLASSIFY
   6    OFDM_SIG
   7    RX_HOLD
   8    DSSS_SFD
   9    DSSS_HDR
   10   RIFS
   11   IGNORE
   ==== ========

.. table:: Counters

   ======== =========== =============================================================
   i        name        increments on
   ======== =========== =============================================================
   0        SAT         rising edge of the saturation event
   1        DETECT      rising edge of the absolute detect event
   2        RISE        rising edge of the relative rise event
   3        LOSS        rising edge of the loss event
   4        LEGACY      rx_start of a legacy OFDM PPDU
   5        HT          rx_start of an HT PPDU
   6        VHT         a VHT-SIG-A accepted
   7        HE          an HE-SIG-A accepted
   8        DSSS        rx_start of a DSSS PPDU
   9        DSSS_5G     a DSSS detection in 5 GHz, once per entry to IGNORE
   10       WATCHDOG    a watchdog expiry
   11       SIG_FAIL    a SIG report with ok = 0
   12       TIMEOUT     a SIG, SFD or header timeout
   13       OBSS        an OBSS-PD early termination
   14       STALE       a feedback report dropped, or accepted and not used
   15       LATE_RELOCK a relock whose ``RELOCK`` misses the first LTF beat of a stream,
                        or a dropped relock
   16       SAT_STEP3   saturation still present at coarse step 3
   17       RX_START    ``rx_start``
   18       RX_ABORT    ``rx_end`` with a reason other than end
   19       RIFS        a RIFS packet taken straight to FINE
   20 to 24 OVF         a dropped beat on p20, s20, p40, p80, w160
   25 to 28 CLIP        a clipped sample on chain 0 to 3
   29 to 32 ADC_INVALID a cycle with ``adc_valid`` low on chain 0 to 3
   33       REFUSED     a refused commit
   34       SWAP        a configuration swap
   35       LOCK_DEFER  a run of lock decisions deferred for lack of event queue room
   36       LOCK_LATE   an OFDM acquisition given up at the lock deadline
   ======== =========== =============================================================
