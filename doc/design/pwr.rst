Power measurement (gdf_pwr)
===========================

``gdf_pwr`` turns the conditioned ADC samples and the eight measurement 20 MHz
legs of every chain into powers in dB, in three kinds of windows:

- a short window for the gain loop and the events, sliding by one 20 Msps
  sample (16 cycles);
- a long window for energy-detect CCA, of 0.1 us blocks (two measurement
  samples) stored antenna-referred;
- a 12 us relock history of block powers, read on request by gdf_gcl.

Every window sum is exact and every dB value comes from one log converter, so
the reference model reproduces every output bit. Each chain has its own engine
(``gdf_pwr_engine``) that squares, sums and converts its samples, and the
engines run in lockstep from one schedule started by ``meas_valid``. Chain
combining, the subchannel sums, the 4 us history of the primary power and the
output registers are shared.

Quantities and notation
-----------------------

- dB values are signed 0.25 dB units (q-dB). Q.10 and Q.4 are q-dB with 10
  and 4 fractional bits.
- *C* = ``PWR_LOG2_Q10`` = 12330 = round(1024 x 40 log10 2), the Q.10 value of
  3.01 dB.
- ``>>>`` is an arithmetic right shift (floor). sat12 clamps to [-2048, 2047].
- ``ts_now`` in cycle *c* is the timestamp of the ADC sample at the top port in
  *c*. The conditioned sample on ``adc_i``/``adc_q`` in *c* is the ADC sample
  of *c* - 2. A measurement sample with ``meas_valid`` in cycle *u* has its
  centre tap at ADC time *u* - *L*, with *L* = ``GDF_MEAS_LAT`` and *D* =
  floor(*L* / 16) updates from a centre tap to its sample.
- *E* = ``PWR_FILL_LAT`` = ``GDF_ADC_LAT`` + ``GDF_MEAS_TREE_LAT`` +
  ``PWR_SPAN_OLD`` = 225 cycles from the ADC port to the first leg sample
  whose oldest tap is at a given ADC time.
- *W* = ``cfg_short_win`` clamped to [4, 32], also the ``short_win`` output
  that ``gdf_evt`` uses for its load blank.
- *K* = ceil(*E* / 32) + 2 = 10 and *R* = max(``cfg_long_win``, *K* + 2) -
  *K*. *K* covers the first block clear of a step plus two blocks of alignment
  and pipeline, so a flushed ring reaches the output within one window of the
  step at the ADC.
- *p* = ``cfg_primary``. Chain *n* is active when bit *n* of
  ``cfg_chain_mask`` is set and *n* < ``NUM_CHAINS``.

Sample powers
-------------

A leg sample power is *P* = *I*\ :sup:`2` + *Q*\ :sup:`2`, exact and 32-bit
unsigned. The ADC block power *A* is the exact sum of *I*\ :sup:`2` +
*Q*\ :sup:`2` over the conditioned samples of cycles *u* - 15 to *u* of a
``meas_valid`` cycle *u* (28 bits), that is ADC samples *u* - 17 to *u* - 2.
The first ADC block after reset holds the samples since reset.

Log converter
-------------

``gdf_pwr_log`` converts an unsigned *X* > 0 with an offset *OFF* (Q.10):

1. *e* = position of the leading one of *X* (0 for *X* = 1);
2. *f* = floor(*X* x 2^8 / 2^e) - 256, the 8 bits below the leading one,
   truncated (zero-filled on the right when *e* < 8);
3. *L* = *e* x *C* + ``TM``\ [*f*], with ``TM``\ [*f*] = round(1024 x 40
   log10(1 + (*f* + 0.5)/256));
4. *y* = *L* - *OFF*;
5. result = sat12((*y* + 512) >>> 10).

*X* = 0 gives -2048, flagged as zero power. ``scripts/gen_pwr_tab.py``
generates the tables into ``rtl/include/gdf_pwr_tab.vh``, and no table value
lands exactly on .5. With ``TN``\ [*n*] = round(1024 x 40 log10 *n*) for *n* =
1 to 63 the offsets are:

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

Combining works on 18-bit Q.4 words with a zero-power flag. The log-add LA of
*a* and *b* is zero power when both are, the other term when one is, and else
*h* + ``TL``\ [*i*] with *h* = max(*a*, *b*), *i* = min(abs(*a* - *b*) >> 2,
511) and ``TL``\ [*i*] = round(16 x 40 log10(1 + 10^(-i/160))).

The chain mean of terms *t*\ :sub:`0` .. *t*\ :sub:`3` (excluded chains are
zero power) is

    *s* = LA(LA(*t*\ :sub:`0`, *t*\ :sub:`1`), LA(*t*\ :sub:`2`, *t*\ :sub:`3`))

    result = sat12((*s* - ``TC``\ [*c*] + 8) >>> 4)

with *c* the number of included chains and ``TC``\ [*c*] = round(16 x 40
log10 *c*) (0, 193, 305, 385). With *c* = 0, or every included term zero
power, the result is -2048. The pairing is fixed and part of the bit-exact
definition. A per-chain term is an integer q-dB value times 16, zero power
when its window sum was 0.

Short window
------------

Every ``meas_valid`` is one short update, in which each chain adds the new ADC
block and the new sample of each of its eight legs. A window holds the last
*W* values counted since the last restart, in a 32-entry ring per stream with
an incremental 38-bit sum.

**Restart.** A chain restarts in every cycle with its ``settling`` or
``settle_end`` high, and every chain on ``clear``. Reset counts as a restart
in the cycle before the first cycle after reset. After the last restart in
*t*\ :sub:`r`:

- an ADC block of update cycle *u* is counted when *u* - 17 >= *t*\ :sub:`r`;
- a measurement sample of update cycle *u* is counted when *u* - *E* >=
  *t*\ :sub:`r`, so no energy of the gain ramp reaches the gain loop.

An update in a restart cycle counts nothing. A restart in any of the 16 cycles
up to and including an update cycle empties the chain's windows (sums and fill
counts) before that update. The first sample after a settle leaves the bank
*E* cycles after the settle ends.

**Fill.** Each chain has an ADC and a measurement fill count (0 to *W*, the
second shared by its eight legs). A counted value increments the count below
*W*, and only a full window subtracts its oldest value. Values are the mean
over the values held, *n* being the fill count, and a count of 0 reads -2048
as zero power.

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - ``adc_dbfs[n]``
     - log converter on the ADC window sum of chain *n*
   * - ``p20_dbfs[n]``
     - short leg dBFS of leg *p* of chain *n*
   * - ``sub_dbm[k]``
     - chain mean of (leg-*k* dBFS - 4 rho + ``CAL``) over active chains with
       ``short_fill``
   * - ``p20_dbm``
     - ``sub_dbm[p]``
   * - ``p20_old_dbm``
     - ``p20_dbm`` of 80 updates earlier, or +2047 when that update had
       ``short_full`` low or fewer than 80 updates have been made since
       ``clear`` or reset
   * - ``short_fill[n]``
     - measurement fill count of chain *n* >= 1
   * - ``short_full``
     - every active chain has both fill counts equal to *W*

The ``sub_dbm`` term is the integer leg dBFS minus 4 x rho plus the
sign-extended 12-bit ``CAL``, with the rho of the update's ``meas_valid``
cycle *m* and ``CAL`` of cycle *m* + 9 + *j* for leg *j*. A leg dBFS of -2048
is a zero-power term. A gain write raises ``settling`` in its own cycle and
empties the window, so every sample of a non-empty window was taken under the
rho of *m*. An update in flight at a write (cycles *m* + 1 to *m* + 16) is
referred with the gain of its own samples, and the next update leaves the
chain out of the mean. ``p20_old_dbm`` reads +2047 after a ``clear`` and for
4 us after every settle.

Long window
-----------

**Blocks.** The counted measurement samples are paired into blocks. A long
restart (``clear``, or ``enable`` rising) empties the long windows, resets the
pairing and ignores samples whose centre tap is before the restart (update
cycle *u* < *t* + *L* for a restart in *t*). The first counted sample after
a restart is the first half of a block. The block power of leg *k* is *B*
= *P*\ :sub:`1` + *P*\ :sub:`2` (33 bits), and its centre timestamp is the
``ts_now`` of the second sample's ``meas_valid`` cycle minus *L* - 8.

**Drop.** For each ``meas_valid`` cycle *u*\ :sub:`j` the unit records
*g*\ :sub:`j`, the OR of the chain's ``settling`` over *u*\ :sub:`j` - 15 to
*u*\ :sub:`j`, and rho\ :sub:`j`, its rho in *u*\ :sub:`j`. A block whose
second sample arrives in update *j* is dropped when any of *g*\ :sub:`j-T` ..
*g*\ :sub:`j-F` is set, with

    *A* = ``GDF_ADC_LAT`` + ``GDF_MEAS_TREE_LAT`` = 34 (ADC port to the beat
    timestamp of a leg sample)

    *F* = floor((*A* - ``PWR_SPAN_NEW``) / 16) = 2

    *T* = floor((16 + *A* + ``PWR_SPAN_OLD``) / 16) = 15

``PWR_SPAN_NEW`` (0) and ``PWR_SPAN_OLD`` (191) bound the cycles after and
before the beat timestamp outside which a leg keeps less than -60 dB of its
impulse energy. The prototype's end taps are too large to cut, so the span is
all 192 taps. ``scripts/gen_pwr_tab.py`` computes it from
``dv/tests/cases/meas_coef.json`` into ``gdf_pwr_tab.vh`` and must be rerun
when the prototype changes. The groups cover every ADC sample with weight in
the block, from *u*\ :sub:`j` - 241 to *u*\ :sub:`j` - 34. The block's rho is
rho\ :sub:`j-D`, equal to the rho of every group of a block that is kept.
Updates before the first ``meas_valid`` after reset read *g* = 0 and rho = 0.
With the shipped settle of 64 cycles a gain write drops 8 or 9 blocks.

**Antenna reference.** With ``GE``\ [r] = ceil(r log2(10)/10) and ``GM``\ [r] =
round(2^15 x 2^(``GE`` - r log2(10)/10)) (at most 65535) from the generated
table, a clean block is stored as:

1. *Z* = *B* x ``GM``\ [rho] (49 bits);
2. *q* = leading-one position of *Z*, *m* = *Z* >> max(*q* - 15, 0) (16 bits,
   truncated) and *s* = max(*q* - 15, 0) + 7 - ``GE``\ [rho];
3. the word (*m*, *s*) if *s* >= 0, else (*m* >> -*s*, 0), with 0 for -*s* >=
   16. *Z* = 0 gives (0, 0).

The word stands for *m* x 2^s, floor-close to *B* x 10^(-rho/10) x 2^22 in leg
LSB\ :sup:`2`. A dropped block is stored as (0, 63), which no clean block
produces (*s* <= 40). It adds nothing and is not counted.

**Ring and sum.** Each chain and leg keeps the last *R* words in a 64-entry ring
with their exact 62-bit sum *S* = sum of *m* x 2^s. The block count *n* (0 to
*R*) is shared by all chains and legs, and each chain counts *c* (0 to *n*),
its words that are not dropped. A dropped block still takes its slot, so the
window always spans *R* blocks.

**Outputs.** The long term of leg *k* of a chain is the log converter of *S*
with *OFF* = 53 *C* + ``TN``\ [*c*], plus the chain's ``CAL`` (14-bit signed
sum). ``ed_dbm[k]`` is the chain mean of these terms over active chains with
*c* >= 1, and -2048 when there is none. On the 12-bit ``ed_dbm`` values times
16, with -2048 as zero power:

- ``s40_dbm`` = LA of ``ed_dbm`` of the subchannels ((*p* xor 2) and 6) plus 0
  and 1, rounded as sat12((*s* + 8) >>> 4);
- ``s80_dbm`` = LA(LA(*e*\ :sub:`0`, *e*\ :sub:`1`), LA(*e*\ :sub:`2`,
  *e*\ :sub:`3`)) over the subchannels ((*p* xor 4) and 4) plus 0 to 3,
  rounded the same way.

Below 80 and 160 MHz these values come from legs with no meaning.

**Held windows.** A gain write in the cycle after ``gain_init`` (the
``cmd_init`` of the state machine) is an INIT write, and every other one a
step. Each settle cycle takes the kind of the latest write, and after reset the
kind is step. A block is stepped when a settle cycle of a step on an active
chain falls in its groups *j* - *T* .. *j* - *F*, and one mark serves every
chain.

``long_full`` is high when ``enable`` is high, *n* = *R* and an active chain
has *c* >= 1. A window whose every block was dropped keeps its flag when none
of its blocks is stepped, and while that flag is high ``ed_dbm``, ``s40_dbm``
and ``s80_dbm`` hold, so gdf_cca keeps its states through an INIT write. A
window emptied with a stepped block is not full, so gdf_cca reads it busy.
After a long restart the flag stays low until a block is counted.
``long_valid`` pulses once per block, also for a block whose second sample came
before a long restart and that leaves the pipeline after it. Such a block uses
the windows and counts from before the restart and reaches neither the
history nor the new windows.

Relock history
--------------

Per chain, every block (clean or not, raw, not antenna-referred) adds a word of
four group sums of the leg block powers *B*: ``g20`` = *B* of leg *p*, ``g40``
the two legs with index >> 1 equal to *p* >> 1, ``g80`` the four with index >>
2 equal to *p* >> 2, and ``g160`` all eight (36 bits). Each sum *G* is stored
as *m* x 2^e with *q* its leading-one position, *e* = max(*q* - 15, 0) and *m*
= *G* >> *e*.

The RAM holds 128 blocks, of which the last 120 (12 us) are readable. It is
emptied by ``clear`` and by a long restart, and a block whose second sample
came before the restart is not written. A block is written in cycle *m* + 13
after the ``meas_valid`` *m* of its second sample, so a request in *m* + 14 or
later counts it.

**Request.** ``hist_req`` carries ``hist_bw`` and ``hist_ts``. With *T* the
centre timestamp of the latest block at capture, *d* = *T* - ``hist_ts`` as a
signed 24-bit difference and block *i* the *i*-th before the latest, a block
counts when its centre lies in [``hist_ts``, ``hist_ts`` + 1280), that is for
*i* from max(*d* >>> 5 - 39, 0) to min(*d* >>> 5, *h* - 1, 119), with *h* the
blocks written since the history was emptied. For *n* counted blocks (0 to 40)
with the exact sum *S* of their ``hist_bw`` group (0 to 3 for ``g20`` to
``g160``), ``hist_dbfs`` is the log converter of *S* with *OFF* = (31 +
``hist_bw``) *C* + ``TN``\ [*n*], and -2048 when *n* = 0 or *S* = 0. This is
Cd = 10log10(mean power of the sum) - 10log10(BW/20) in dBFS of a 20 MHz leg.

Schedule and port timing
------------------------

All engines run one schedule. For a ``meas_valid`` cycle *m* the engine
captures the eight leg samples and takes stream *j* (legs 0 to 7, then the ADC
block as stream 8) through its pipeline from *m* + 1 + *j*. A stream uses one
short-ring read, one write and one log conversion, so a chain needs 9
conversions per 16 cycles for the short window and 8 per 32 cycles for the
long window, on two converters. The combiners take one stream per cycle.

.. list-table::
   :header-rows: 1

   * - output
     - timing
   * - ``short_valid``
     - *m* + 27 (``PWR_SHORT_LAT``) for every ``meas_valid`` cycle *m*
   * - ``short_win``
     - *W*, from ``cfg_short_win`` in the same cycle
   * - ``adc_dbfs``, ``p20_dbfs``, ``sub_dbm``, ``p20_dbm``, ``p20_old_dbm``,
       ``short_fill``, ``short_full``
     - change only in the ``short_valid`` cycle, holding the update of *m*
       (the sample of *m* and the ADC block ending in *m*)
   * - ``long_valid``
     - *m* + 37 for the ``meas_valid`` of a block's second sample
   * - ``ed_dbm``, ``s40_dbm``, ``s80_dbm``
     - change only in the ``long_valid`` cycle
   * - ``long_full``
     - set in the ``long_valid`` cycle when the count since the last long
       restart equals *R* and an active chain has a counted block, and only
       when *v* - *t* >= 32 x ``cfg_long_win`` (clamped as for *R*) for that
       ``long_valid`` in *v* and the restart in *t* (*t* = 0 for the first
       cycle after reset). Kept through a held window, cleared in the cycle
       after ``enable`` is low or a long restart
   * - ``hist_done``
     - *q* + 19 + *n* for a request in *q* with *n* counted blocks, at most
       *q* + 59

The rho of ``sub_dbm`` is held per chain until the last leg has entered the
combiner in *m* + 16. The combiner takes eight cycles, so the mean of leg *j*
is ready in *m* + 17 + *j*, the update is committed in *m* + 26
(``PWR_COMMIT_LAT``) and ``short_valid`` follows in *m* + 27. Both constants
are derived from these stages in ``gdf_pwr_defs.vh``. The counts assume
``meas_valid`` exactly every 16 cycles, which a checker asserts.

Special cases
-------------

- **Clear** restarts every short window, the long windows and the pairing,
  empties the history and the ``p20_old_dbm`` ring and drops ``short_full`` at
  once. ``p20_old_dbm`` reads +2047 until 80 updates have been committed after
  it. An update already in the pipeline still reaches the outputs with
  ``short_full`` low and counts among the 80, and it enters the ring as not
  full, so the update 80 commits after it also reads +2047.
- **Configuration change.** ``cfg_chain_mask``, ``cfg_primary``,
  ``cfg_short_win``, ``cfg_long_win`` and ``cfg_cal`` may change only in a
  ``clear`` cycle *c* or the cycle after. At the top the swap is that ``clear``
  and the new copy is seen from *c* + 1. An update whose ``meas_valid`` comes
  in the 26 cycles before *c*, or a block whose second sample comes in the 36
  cycles before *c*, gives its valid pulse after *c* as usual, with undefined
  dB values, ``short_full`` and ``long_full`` low and no effect on later
  results. A result whose valid pulse falls in *c* itself keeps its values and
  flags.
- **Enable.** While ``enable`` is low the windows and outputs keep updating
  but ``long_full`` is low. The rising edge is a long restart.
- **History request while busy.** A new ``hist_req`` abandons the read in
  progress and starts over. A long restart abandons the read without
  ``hist_done``.
- **Reset.** dB outputs read -2048 except ``p20_old_dbm`` (+2047), and flags
  and pulses are 0. The short windows start as after a restart one cycle
  before the first cycle after reset, and the long guard counts from that
  first cycle.
- **Chain mask and NUM_CHAINS.** Inactive chains are computed but left out of
  every chain mean. ``cfg_bw`` does not change the arithmetic.

Resources
---------

Per chain, the short ring (9 streams x 32 entries x 32 bits), the long ring
(8 legs x 64 entries x 22 bits) and the history (128 entries x 84 bits) are
``gdf_ram_1r1w`` instances, and the ``p20_old_dbm`` ring is one 128 x 12 RAM.
Every ring is read at least one cycle before the same address is written, and
a read and a write never meet on one address in a cycle (asserted). Every
multiplier output is registered and no stage has more than two adds. The log
converter forms the rounding half minus the offset beside the leading-one
search and has a latency of five cycles.

The three secondary sums of a long update share two log-adds: the two S80 pairs
in the cycle after the last ED leg is staged, the S40 pair one cycle later
(with the primary of the cycle before), and the S80 pair sums three cycles
after the start. The short and long combiners stay apart, because the long
legs reach the combiner five cycles after the short legs of the same update
and one combiner would move ``long_valid`` by three cycles. The two converters
of an engine stay apart, because a sample that closes a long block needs nine
short and eight long conversions in its 16 cycles.

Verification
------------

``make -f dv/unit/pwr/unit.mk ROOT=$PWD unit-pwr`` builds the testbench with
the bound checkers. Expectations are computed in floating point from the
driven sample powers, within 1 q-dB for per-chain values and 1.5 q-dB for
chain means.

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

Known limitations
-----------------

- The ring of *R* = 30 blocks holds 60 leg samples a chain, and a signal common
  to the chains gains nothing from the chain mean, so the testbench OFDM reads
  with a standard deviation of about 0.4 dB and a level 1 dB under
  ``ED_THRESH`` now and then reads at the threshold (``top-cca-reaction``). A
  longer ring would miss the one-window reaction.
- Settles of one chain that follow each other for longer than the ring (3 us
  at the defaults, for example four coarse steps and the fine write of a
  +5 dBm packet) leave no block of that chain counted. With every active chain
  so and a step among the writes, gdf_cca reads every in-channel subchannel
  busy until a block is counted (interface specification, Validity). A run of
  INIT settles alone holds the outputs.
- ``short_fill`` of an update in flight when ``clear`` arrives shows the fill
  counts from before the ``clear``.
- The unit tests do not cover ``cfg_short_win`` and ``cfg_long_win`` sweeps,
  fewer than four chains, or ``clear`` during a history read.
