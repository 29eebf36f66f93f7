Power measurement (gdf_pwr)
===========================

``gdf_pwr`` turns the conditioned ADC samples and the eight measurement 20 MHz
legs of every chain into dB powers over a short window (events and gain loop,
sliding by one 20 Msps sample), a long window of 0.1 us antenna-referred
blocks (ED CCA) and a 12 us relock history read by gdf_gcl. Every sum is exact
and every dB value comes from one log converter, so the reference model
reproduces every output bit. Each chain has its own engine
(``gdf_pwr_engine``) and the engines run in lockstep from ``meas_valid``. Chain
combining, the subchannel sums, the 4 us history of the primary power and the
output registers are shared.

Quantities and notation
-----------------------

.. csv-table::
   :header-rows: 1

   symbol,meaning
   q-dB,"signed 0.25 dB units, Q.10 and Q.4 with 10 and 4 fractional bits"
   *C*,"``PWR_LOG2_Q10`` = 12330 = round(1024 x 40 log10 2), 3.01 dB in Q.10"
   "``>>>``, sat12","arithmetic right shift (floor), clamp to [-2048, 2047]"
   *L*,"``GDF_MEAS_LAT``, so a sample with ``meas_valid`` in *u* has its centre tap at ADC time *u* - *L*"
   *D*,floor(*L* / 16) updates from a centre tap to its sample
   *E*,"``PWR_FILL_LAT`` = ``GDF_ADC_LAT`` + ``GDF_MEAS_TREE_LAT`` + ``PWR_SPAN_OLD`` = 225, ADC port to the first leg sample whose oldest tap is at a given time"
   *W*,"``cfg_short_win`` clamped to [4, 32], also the ``short_win`` output for the load blank of ``gdf_evt``"
   "*K*, *R*","*K* = ceil(*E* / 32) + 2 = 10 and *R* = max(``cfg_long_win``, *K* + 2) - *K*, so a flushed ring reaches the output within one long window of a step"
   *p*,``cfg_primary``
   active chain,"*n* < ``NUM_CHAINS`` with bit *n* of ``cfg_chain_mask`` set"

``ts_now`` in cycle *c* is the timestamp of the ADC sample at the top port in
*c*, and ``adc_i``/``adc_q`` carry the ADC sample of *c* - 2. A leg sample
power is *P* = *I*\ :sup:`2` + *Q*\ :sup:`2` (32 bits). The ADC block power of
a ``meas_valid`` cycle *u* is the sum of *I*\ :sup:`2` + *Q*\ :sup:`2` over the
``adc_i``/``adc_q`` samples of cycles *u* - 15 to *u* (ADC samples *u* - 17 to
*u* - 2, 28 bits), and the first block after reset holds the samples since
reset.

Log converter
-------------

``gdf_pwr_log`` maps *X* > 0 and an offset *OFF* (Q.10) to

  sat12((*e* x *C* + ``TM``\ [*f*] - *OFF* + 512) >>> 10)

with *e* the leading-one position of *X* (0 for *X* = 1), *f* = floor(*X* x 2^8
/ 2^e) - 256 (the 8 bits below the leading one, truncated, zero-filled for *e*
< 8) and ``TM``\ [*f*] = round(1024 x 40 log10(1 + (*f* + 0.5)/256)). *X* = 0
gives -2048 with the zero-power flag. ``scripts/gen_pwr_tab.py`` generates the
tables into ``rtl/include/gdf_pwr_tab.vh`` (no value lands on .5). With
``TN``\ [*n*] = round(1024 x 40 log10 *n*), *n* = 1 to 63:

.. csv-table::
   :header-rows: 1

   value,*X*,*OFF*
   ``adc_dbfs`` (per chain),ADC window sum of *n* blocks,26 *C* + ``TN``\ [*n*]
   short leg dBFS (per chain and leg),leg window sum of *n* samples,30 *C* + ``TN``\ [*n*]
   "long leg power (per chain and leg, antenna-referred, before ``CAL``)",long window sum of *n* blocks,53 *C* + ``TN``\ [*n*]
   ``hist_dbfs``,history sum of *n* blocks,(31 + ``hist_bw``) *C* + ``TN``\ [*n*]

The offsets hold the full scale (2^22 for 16 ADC samples, 2^30 for a leg), the
long window's fixed point (22 *C*), two samples a block (*C*) and
10log10(BW/20) for the history.

Log-add and chain combining
---------------------------

Terms are 18-bit Q.4 words with a zero-power flag. LA(*a*, *b*) is zero power
when both are, the other term when one is, and otherwise max(*a*, *b*) +
``TL``\ [min(abs(*a* - *b*) >> 2, 511)] with ``TL``\ [*i*] = round(16 x 40
log10(1 + 10^(-*i*/160))). The chain mean over *c* included chains (the others
zero power) is

  sat12((LA(LA(*t*\ :sub:`0`, *t*\ :sub:`1`), LA(*t*\ :sub:`2`, *t*\ :sub:`3`))
  - ``TC``\ [*c*] + 8) >>> 4)

with ``TC``\ [*c*] = round(16 x 40 log10 *c*) = 0, 193, 305, 385, and -2048
when *c* = 0 or every term is zero power. The pairing is part of the bit-exact
definition. A per-chain term is an integer q-dB value times 16, zero power
when its window sum was 0.

Short window
------------

Every ``meas_valid`` is one update, adding the new ADC block and the new
sample of each leg. A window holds the last *W* values counted since the last
restart, in a 32-entry ring per stream with an incremental 38-bit sum.

**Restart.** A chain restarts in every cycle with its ``settling`` or
``settle_end`` high, every chain on ``clear``, and reset counts as a restart
one cycle before the first cycle after reset. After the last restart in
*t*\ :sub:`r` an ADC block of update cycle *u* is counted when *u* - 17 >=
*t*\ :sub:`r`, and a leg sample when *u* - *E* >= *t*\ :sub:`r` (its oldest tap
at or after the restart). An update in a restart cycle counts nothing, and a
restart in the 16 cycles up to and including an update cycle empties the
chain's sums and fill counts before that update.

**Fill.** Each chain has an ADC and a measurement fill count (0 to *W*, the
second shared by its legs). A counted value increments the count below *W*,
and only a full window subtracts its oldest value. A value is the mean over
the *n* values held, and *n* = 0 reads -2048 as zero power.

.. csv-table::
   :header-rows: 1

   output,value
   ``adc_dbfs[n]``,log converter on the ADC window sum of chain *n*
   ``p20_dbfs[n]``,short leg dBFS of leg *p* of chain *n*
   ``sub_dbm[k]``,chain mean of (leg-*k* dBFS - 4 rho + ``CAL``) over active chains with ``short_fill``
   ``p20_dbm``,``sub_dbm[p]``
   ``p20_old_dbm``,"``p20_dbm`` of 80 updates earlier, or +2047 when that update had ``short_full`` low or fewer than 80 updates have been made since ``clear`` or reset"
   ``short_fill[n]``,measurement fill count of chain *n* >= 1
   ``short_full``,every active chain has both fill counts equal to *W*

The ``sub_dbm`` term uses the rho of the update's ``meas_valid`` cycle *m* and
the sign-extended 12-bit ``CAL`` of cycle *m* + 9 + *j* for leg *j*, and a leg
dBFS of -2048 is zero power. A write raises ``settling`` in its own cycle, so
an update in flight at a write (cycles *m* + 1 to *m* + 16) is referred with
the gain of its own samples and the next update leaves the chain out.
``p20_old_dbm`` reads +2047 after a ``clear`` and for 4 us after every
settle.

Loss power
----------

The loss decision of ``gdf_evt`` reads ``loss_dbm``, the primary power with the
window's component at the ADC's zero frequency taken out. For leg *p* each
chain keeps the complex sum *Y* of *s*\ :sub:`j` (*I*\ :sub:`j` + j
*Q*\ :sub:`j`) over the samples of the primary window, counted, restarted and
subtracted by the same rules as its power sum *S*\ :sub:`p` (the sum behind
``p20_dbfs``). The sign *s*\ :sub:`j` is +1 when ``cfg_bw`` = 0 and
alternates with every ``meas_valid`` otherwise, so that an offset at the ADC,
which lands on the band edge of the legs beside the centre in the shifted
bank, adds a common term. Only the signs within a window matter, because
abs(*Y*)\ :sup:`2` is unchanged by a common sign. Each rail of *Y* is 21 bits.
With *n* the window count:

.. csv-table::
   :header-rows: 1

   window,*X*,*OFF*
   "full (*n* = *W*)","*n* x *S*\ :sub:`p` - Re(*Y*)\ :sup:`2` - Im(*Y*)\ :sup:`2` (41 bits, never negative)",30 *C* + 2 ``TN``\ [*n*]
   "not full","*S*\ :sub:`p`",30 *C* + ``TN``\ [*n*]

The loss dBFS of a chain is the log converter on *X* with *OFF*, and *X* = 0
reads -2048 as zero power, so a window that is not full reads as
``p20_dbfs``. ``loss_dbm`` is the chain mean of (loss dBFS - 4 rho + ``CAL``)
over the active chains with ``short_fill``, with the rho of ``sub_dbm`` (cycle
*m*) and the ``CAL`` of cycle *m* + 18. It enters the combiner in a tenth slot
after stream 8 and is committed with the other short outputs. An update in
which no active chain has a full window gives ``loss_dbm`` = ``p20_dbm``.

We keep the raw primary samples as a tenth stream of the short ring, so that
the oldest sample of *Y* can be subtracted. A sample is negated when
``cfg_bw`` is not 0 and its ring pointer is odd, and the sign of the oldest
sample follows from its pointer and *W*. *Y* and *S*\ :sub:`p` therefore hold
the same *n* samples, so *X* of a full window is never negative (asserted).

Long window
-----------

**Blocks.** Counted leg samples are paired into blocks, *B* = *P*\ :sub:`1` +
*P*\ :sub:`2` (33 bits) per leg, centred at the ``ts_now`` of the second
sample's ``meas_valid`` minus *L* - 8. A long restart (``clear``, or
``enable`` rising) in cycle *t* empties the long windows, ignores samples of
update cycles *u* < *t* + *L* and makes the next counted sample the first of a
block.

**Drop.** Per ``meas_valid`` cycle *u*\ :sub:`j` the unit records
*g*\ :sub:`j` (the OR of the chain's ``settling`` over *u*\ :sub:`j` - 15 to
*u*\ :sub:`j`) and rho\ :sub:`j`. A block whose second sample is update *j* is
dropped when any of *g*\ :sub:`j-T` .. *g*\ :sub:`j-F` is set, with

  *A* = ``GDF_ADC_LAT`` + ``GDF_MEAS_TREE_LAT`` = 34 (ADC port to a leg
  sample's beat timestamp), *F* = floor((*A* - ``PWR_SPAN_NEW``) / 16) = 2,
  *T* = floor((16 + *A* + ``PWR_SPAN_OLD``) / 16) = 15.

``PWR_SPAN_NEW`` (0) and ``PWR_SPAN_OLD`` (191) bound the taps outside which a
leg keeps less than -60 dB of its impulse energy (all 192 here).
``scripts/gen_pwr_tab.py`` computes them from ``dv/tests/cases/meas_coef.json``
into ``gdf_pwr_tab.vh`` and must be rerun when the prototype changes. The
groups span *u*\ :sub:`j` - 241 to *u*\ :sub:`j` - 34, and a kept block takes
rho\ :sub:`j-D`. Updates before the first ``meas_valid`` after reset read *g*
= 0 and rho = 0. A 64-cycle settle drops 8 or 9 blocks.

**Antenna reference.** With ``GE``\ [r] = ceil(r log2(10)/10) and ``GM``\ [r] =
round(2^15 x 2^(``GE`` - r log2(10)/10)) (at most 65535), a clean block is
stored as the word (*m*, *s*) for *m* x 2^s, floor-close to *B* x 10^(-rho/10)
x 2^22 in leg LSB\ :sup:`2`:

  *Z* = *B* x ``GM``\ [rho] (49 bits), *q* = leading-one position of *Z*, *m* =
  *Z* >> max(*q* - 15, 0) (16 bits, truncated), *s* = max(*q* - 15, 0) + 7 -
  ``GE``\ [rho]

and (*m* >> -*s*, 0) when *s* < 0 (0 for -*s* >= 16). *Z* = 0 gives (0, 0),
and a dropped block is stored as (0, 63), which no clean block produces (*s*
<= 40), adds nothing and is not counted.

**Ring and sum.** Each chain and leg keeps its last *R* words in a 64-entry
ring with the exact 62-bit sum *S*. The block count *n* (0 to *R*) is shared,
and each chain counts *c* (0 to *n*), its words not dropped. A dropped block
keeps its slot, so the window always spans *R* blocks.

**Outputs.** A chain's long term of leg *k* is the log converter of *S* with
*OFF* = 53 *C* + ``TN``\ [*c*], plus its ``CAL`` (14-bit signed sum).
``ed_dbm[k]`` is the chain mean over active chains with *c* >= 1, and -2048
without one. On the 12-bit ``ed_dbm`` times 16 (-2048 as zero power),
``s40_dbm`` = LA of subchannels ((*p* xor 2) and 6) + 0 and + 1, and
``s80_dbm`` = LA(LA(*e*\ :sub:`0`, *e*\ :sub:`1`), LA(*e*\ :sub:`2`,
*e*\ :sub:`3`)) of subchannels ((*p* xor 4) and 4) + 0 to 3, both rounded as
sat12((*s* + 8) >>> 4). Below 80 and 160 MHz they come from legs without
meaning.

**Held windows.** A write in the cycle after ``gain_init`` (``cmd_init``) is
an INIT write and every other write a step. Each settle cycle takes the kind
of the latest write (step after reset), and a block is stepped when a settle
cycle of a step on an active chain falls in its drop groups (one mark for
every chain). ``long_full`` is high when ``enable`` is high, *n* = *R* and an
active chain has *c* >= 1. A window whose every block was dropped keeps its
flag when none is stepped, and ``ed_dbm``, ``s40_dbm`` and ``s80_dbm`` then
hold. A window emptied with a stepped block is not full, and after a long
restart the flag stays low until a block is counted. ``long_valid`` pulses
for every block, also for one closed before a long restart, which is computed
from the old windows and counts and reaches neither the history nor the new
windows.

Relock history
--------------

Per chain, every block (clean or not, raw, not antenna-referred) adds four
group sums *G* of the leg powers *B*: ``g20`` of leg *p*, ``g40`` of the legs
whose index >> 1 is *p* >> 1, ``g80`` of those whose index >> 2 is *p* >> 2 and
``g160`` of all eight (36 bits). Each is stored as *m* x 2^e with *q* its
leading-one position, *e* = max(*q* - 15, 0) and *m* = *G* >> *e*. The RAM
holds 128 blocks, the last 120 (12 us) readable. It is emptied by ``clear`` and
a long restart, and a block closed before the restart is not written. A block
is written in *m* + 13 after the ``meas_valid`` *m* of its second sample, so a
request from *m* + 14 counts it.

**Request.** With *T* the centre of the latest block at the capture of
``hist_req``, *d* = *T* - ``hist_ts`` (signed 24 bits), *h* the blocks written
since the history was emptied and block *i* the *i*-th before the latest, the
blocks *i* = max(*d* >>> 5 - 39, 0) to min(*d* >>> 5, *h* - 1, 119) count,
those centred in [``hist_ts``, ``hist_ts`` + 1280). For *n* counted blocks (0
to 40) with the exact sum *S* of their ``hist_bw`` group (0 to 3 for ``g20`` to
``g160``), ``hist_dbfs`` is the log converter of *S* with *OFF* = (31 +
``hist_bw``) *C* + ``TN``\ [*n*], -2048 when *n* = 0 or *S* = 0, that is Cd =
10log10(mean power) - 10log10(BW/20) in dBFS of a 20 MHz leg.

Schedule and port timing
------------------------

For a ``meas_valid`` cycle *m* every engine takes stream *j* (legs 0 to 7,
then the ADC block as stream 8) from *m* + 1 + *j*, each with one short-ring
read, one write and one log conversion, and the loss power takes a tenth short
conversion, so a chain needs 10 conversions per 16 cycles (short) and 8 per 32
(long) on its two converters. The rho of ``sub_dbm`` is held until the last
leg enters the combiner in *m* + 16, the combiner takes eight cycles, the mean
of leg *j* is ready in *m* + 17 + *j* and the update is committed in *m* + 26
(``PWR_COMMIT_LAT``). Both constants are derived in ``gdf_pwr_defs.vh``, and
the counts assume ``meas_valid`` exactly every 16 cycles, which a checker
asserts.

The loss power runs beside the streams in each engine:

- *m*: the oldest primary sample is read from the ring, at the pointer of the
  update less *W*. No stream reads the ring in this cycle.
- *m* + 1: the new primary sample is written to the ring, and *Y* is updated
  with the restart, count and full flags of the legs' sums.
- *m* + 2 to *m* + 5: one 21 x 11 multiplier takes each rail *r* as *r* x
  *r*\ [9:0] and *r* x *r*\ [20:10], real rail first, and abs(*Y*)\ :sup:`2`
  is ready in *m* + 7.
- *m* + 3 + *p*: *S*\ :sub:`p` is taken from the primary's own slot.
- *m* + 11: the long-window multiplier, which scales no block in the slot of
  stream 8, forms *n* x *S*\ :sub:`p`\ [36:4], and a 6 x 4 multiplier forms
  *n* x *S*\ :sub:`p`\ [3:0].
- *m* + 12: *X* and *OFF* enter the short converter.
- *m* + 18: the loss dBFS enters the combiner, with the rho of *m*, which is
  held one update longer for it. Its slot keeps the side band of stream 8,
  from which the commit takes the ADC full flags.
- *m* + 26: the loss mean leaves the combiner and is committed.

.. list-table::
   :header-rows: 1

   * - output
     - timing
   * - ``short_valid``
     - *m* + 27 (``PWR_SHORT_LAT``)
   * - ``short_win``
     - *W*, from ``cfg_short_win`` in the same cycle
   * - ``adc_dbfs``, ``p20_dbfs``, ``sub_dbm``, ``p20_dbm``, ``p20_old_dbm``,
       ``loss_dbm``, ``short_fill``, ``short_full``
     - change only with ``short_valid``, holding the update of *m*
   * - ``long_valid``
     - *m* + 37 for the ``meas_valid`` of a block's second sample
   * - ``ed_dbm``, ``s40_dbm``, ``s80_dbm``
     - change only with ``long_valid``
   * - ``long_full``
     - set with ``long_valid`` in *v* when the count since the last long
       restart (in *t*, 0 for the first cycle after reset) equals *R*, an
       active chain has a counted block and *v* - *t* >= 32 x
       ``cfg_long_win`` (clamped as for *R*). Kept through a held window,
       cleared in the cycle after ``enable`` is low or a long restart
   * - ``hist_done``
     - *q* + 19 + *n* for a request in *q* with *n* counted blocks, at most
       *q* + 59

Special cases
-------------

- **Clear** restarts every window and the pairing, empties the history and
  the ``p20_old_dbm`` ring and drops ``short_full`` at once. ``p20_old_dbm``
  reads +2047 until 80 updates have been committed after it. An update already
  in the pipeline still reaches the outputs with ``short_full`` low, counts
  among the 80 and enters the ring as not full, so the update 80 commits after
  it also reads +2047.
- **Configuration change.** ``cfg_chain_mask``, ``cfg_bw``, ``cfg_primary``,
  ``cfg_short_win``, ``cfg_long_win`` and ``cfg_cal`` may change only in a
  ``clear`` cycle *c* (the swap at the top, the new copy seen from *c* + 1) or
  the cycle after. An update whose ``meas_valid`` comes in the 26 cycles before
  *c*, or a block whose second sample comes in the 36 cycles before *c*, gives
  its valid pulse as usual with undefined dB values, ``short_full`` and
  ``long_full`` low and no effect on later results. A result whose valid pulse
  falls in *c* keeps its values and flags.
- **Enable low** keeps the windows and outputs running with ``long_full``
  low, and its rising edge is a long restart.
- **History request while busy.** A new ``hist_req`` restarts the read. A long
  restart abandons it without ``hist_done``.
- **Reset.** dB outputs read -2048 except ``p20_old_dbm`` (+2047), and flags
  and pulses are 0. The long guard counts from the first cycle after reset.
- Inactive chains are computed but left out of every chain mean, and
  ``cfg_bw`` changes only the signs of the loss sum.

Resources
---------

Per chain, the short ring (10 streams x 32 entries x 32 bits, the tenth for
the primary samples of the loss sum), the long ring (8 legs x 64 x 22 bits) and
the history (128 x 84 bits) are ``gdf_ram_1r1w`` instances, and the
``p20_old_dbm`` ring is one 128 x 12 RAM. Every ring is read at least one cycle
before the same address is written, and a read and a write never meet on one
address in a cycle (asserted). Every multiplier output is registered, no
stage has more than two adds besides the update of *Y*, a four-term add of 21
bits, and the log converter takes five cycles. The loss power adds per chain
one 21 x 11 multiplier for abs(*Y*)\ :sup:`2` and a 6 x 4 multiplier, and
shares the long-window multiplier and the short converter. The three secondary
sums share two log-adds. The short and long combiners are not shared, because
the long legs arrive five cycles after the short legs and one combiner would
move ``long_valid`` by three cycles, nor are the two converters of an engine,
because a sample that closes a long block needs ten short and eight long
conversions in its 16 cycles.

Verification
------------

``make -f dv/unit/pwr/unit.mk ROOT=$PWD unit-pwr`` builds the testbench with
the bound checkers. Expectations are computed in floating point from the
driven sample powers, within 1 q-dB per chain and 1.5 q-dB for chain means.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``pwr_tone``, ``pwr_noise``
     - ``adc_dbfs``, ``p20_dbfs`` and ``sub_dbm`` of all chains at rho 30 to 60
       and different ``CAL``, tones and noise, every update
   * - ``pwr_settle``
     - windows restart at a settle, ``short_fill`` at the first counted sample
       (236 cycles after the settle end with *E* = 225, full after 476), mean
       over *n* < *W* samples, ``short_full`` after *W* samples
   * - ``pwr_ed_rho_step``
     - ``ed_dbm`` within 2 q-dB across a 30 dB rho step with garbage samples
       during the settle
   * - ``pwr_ed_react_up``, ``pwr_ed_react_down``
     - ED reaction to a step to -61 dBm (915 cycles) and from -40 to -66 dBm
       (1139 cycles) against the 1280-cycle window, *K* = 10
   * - ``pwr_hist``
     - ``hist_dbfs`` of all four widths for a 4 us interval, 59 cycles to done
   * - ``pwr_gain_in_flight``
     - ``sub_dbm`` and ``p20_dbm`` of every update at constant antenna power
       across 17 gain writes of 20 dB (one at each cycle 1 to 16 after an
       update and one in an update cycle), each sample referred with the rho
       at its centre tap. The update in flight reads the antenna power and the
       next one is empty
   * - ``pwr_loss_dc``
     - a steady offset per chain about 21 dB above Gaussian noise, *W* = 16:
       ``loss_dbm`` of every update against the definition of the loss power
       computed from the driven samples, at least 15 dB under ``p20_dbm``,
       mean within 0.5 dB of the noise times (1 - 1/*W*), mean ``p20_dbm``
       within 0.25 dB of offset and noise
   * - ``pwr_loss_bw40``
     - the same with ``cfg_bw`` = 1, primary 1, *W* = 32 and an offset whose
       sign alternates from sample to sample, as an offset at the ADC gives a
       leg beside the centre
   * - ``pwr_loss_tone``
     - a tone 1.1 MHz off the primary centre, rho moving between updates:
       ``loss_dbm`` against the definition, and ``loss_dbm`` - ``p20_dbm``
       within 0.5 dB of 10log10(1 - *D*\ :sup:`2`) with *D* the window mean
       of the tone
   * - ``pwr_loss_fill``
     - *W* = 8 with an alternating offset: ``loss_dbm`` against the
       definition after reset, a settle of one chain and a settle of all, and
       ``loss_dbm`` = ``p20_dbm`` whenever no active chain is full
   * - ``pwr_loss_restart``
     - *W* = 5, ``cfg_bw`` = 3, chain 2 inactive: ``loss_dbm`` -2048 from
       reset, changing only with ``short_valid``, against the definition
       across a settle, a clear between updates and a clear in an update
       cycle
   * - ``pwr_loss_range``
     - *W* = 32: samples alternating between +32767 and -32768 (*X* near its
       41-bit limit, ``loss_dbm`` within 1 q-dB of ``p20_dbm``), then
       -32768 - 32768j on every sample (*X* = 0, ``loss_dbm`` -2048), then
       random rails from -2 to 2 (*X* of a few thousand), each against the
       definition

Known limitations
-----------------

- The ring of *R* = 30 blocks holds 60 leg samples a chain, and a signal common
  to the chains gains nothing from the chain mean, so the testbench OFDM reads
  with a standard deviation of about 0.4 dB and a level 1 dB under
  ``ED_THRESH`` now and then reads at the threshold (``top-cca-reaction``). A
  longer ring would miss the one-window reaction.
- Settles of one chain that follow each other for longer than the ring (3 us
  at the defaults, for example the four coarse steps and fine write of a
  +5 dBm packet) leave no block of that chain counted, and CCA then reads
  busy or holds as the interface specification gives (MAC outputs, Energy
  detect and Validity).
- ``short_fill`` of an update in flight when ``clear`` arrives shows the fill
  counts from before the ``clear``.
- The unit tests do not cover ``cfg_short_win`` and ``cfg_long_win`` sweeps,
  fewer than four chains, or ``clear`` during a history read.
