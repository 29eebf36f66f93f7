Events (gdf_evt)
================

``gdf_evt`` turns the clip counts of ``gdf_adc`` and the short-window powers of
``gdf_pwr`` into the six levels the state machine acts on: saturation,
absolute detect, relative rise, loss, the neighbour block and neighbour quiet.
It also pulses four event counters and hands the state machine the neighbour
level of each update. Every path is one add and one compare on
8-bit counts or 12-bit dB values, in two pipeline stages.

We write *ok(c)* for ``enable`` high and ``clear`` low in cycle *c*. A cycle
without *ok* forces every level and pipeline register to 0 at the next edge.
dB values are 12-bit two's complement in 0.25 dB, and every sum or difference
is formed one bit wider, so nothing wraps or saturates.

Saturation
----------

Chain *n* hits in cycle *c* when ``n < NUM_CHAINS``, ``cfg_chain_mask[n]`` is
set and ``clip_count[n] >= cfg_sat_thresh`` (unsigned 8-bit, so a threshold of
0 hits on every active chain). A 9-bit down counter *m* masks clip windows
that hold samples from before the new gain:

- *m*\ (*c*\ +1) = 0 when ``clear`` is high in *c*;
- else ``cfg_clip_win`` + 2 when ``gain_write`` or ``settling`` is high in *c*;
- else *m*\ (*c*) - 1 when *m*\ (*c*) > 0, else 0.

The mask is ``gain_write`` | ``settling`` | (*m* != 0). With *e* the first
cycle with ``settling`` low after a write, the counts of *e* to *e* +
``cfg_clip_win`` + 1 are masked, and the 2 covers ``GDF_ADC_LAT``. *m* is
cleared only by ``clear``, not by ``enable`` low. The level is

  ``sat``\ (*c*\ +2) = any hit in *c* & !mask(*c*) & *ok*\ (*c*) & *ok*\ (*c*\ +1)

Detect, rise and neighbour block
--------------------------------

These levels change only on a ``short_valid`` sample. A sample in cycle *t*
with *ok*\ (*t*) and *ok*\ (*t*\ +1) sets them in *t* + 2. Any other sample is
lost.

Stage 1 registers from cycle *t*:

- the qualifier *q* = ``short_full`` & !*wb* & !*lb* (Blanks);
- the rise qualifier *a* = (*w* = 0) & !``gain_write`` & !``settling`` (Rise
  wait);
- *det* = ``p20_dbm`` >= ``cfg_det_thresh``;
- the fresh bit *fr* = !*wb*;
- *d* = ``p20_dbm`` - ``p20_old_dbm`` (13 bits);
- *r* = ``p20_dbm`` + ``cfg_nbr_margin`` (13 bits, margin signed);
- *r*\ :sub:`o` = ``p20_old_dbm`` + ``cfg_nbr_margin`` (13 bits);
- *r*\ :sub:`n` = ``p20_old_dbm`` + ``cfg_nbr_margin`` - ``cfg_onset_drop``
  (14 bits, drop 44 at reset);
- the eight ``sub_dbm`` values and *f* = ``short_full``;
- the halves *m*\ :sub:`lo` and *m*\ :sub:`hi` of the neighbour level, the
  signed maximum of ``sub_dbm[k]`` over *k* = 0 to 3 and *k* = 4 to 7, where
  a *k* that is outside the channel or is ``cfg_primary`` (both read in *t*)
  counts as -2048.

Stage 2 forms in *t* + 1, with in-channel *k* < 2^``cfg_bw``, *k* other than
``cfg_primary`` (both read in *t* + 1):

- *rise* = *d* >= ``cfg_rise_thresh`` + *u* (13 bits), with *u* =
  ``cfg_rise_one`` when exactly one chain *n* < ``NUM_CHAINS`` has its mask bit
  set, else 0;
- *over* = *f* & OR of ``sub_dbm[k]`` > *r*;
- *over*\ :sub:`o` and *near*, the same OR against *r*\ :sub:`o` and
  *r*\ :sub:`n`;
- *nbr* = *over* | (*h* != 0), with *h* a 5-bit hold count;
- *quiet* = !*over* & (*h* <= ``cfg_nbr_hold`` - min(``cfg_nbr_quiet``,
  ``cfg_nbr_hold``)), 16 at reset;
- *guard* = *nbr* | *over*\ :sub:`o` | (*near* & (*o* != ``cfg_onset_wait``)),
  with *o* a 3-bit onset count;

and updates:

- ``nbr_block`` = *nbr*, with no qualifier;
- ``detect`` = *det* & *q* & !*nbr*;
- ``rise`` = *rise* & *q* & *a* & !*guard*;
- ``nbr_quiet`` = *quiet*;
- ``nbr_level`` = max(*m*\ :sub:`lo`, *m*\ :sub:`hi`), held until the next
  sample;
- ``nbr_take`` = *fr* & (*f* | (*h* > 0)), a one-cycle pulse, with *h* as it
  stands before this sample;
- *h* = ``cfg_nbr_hold`` when *over* or *again*, else *h* - 1 when *h* > 0,
  where *again* is !*f* & (*h* > 0) & OR of ``sub_dbm[k]`` > *r*;
- *o* = 0 when *nbr*, *over*\ :sub:`o` or !*near*, else *o* + 1 when *o* !=
  ``cfg_onset_wait``.

*h* and *o* are cleared in every cycle without *ok*, and ``nbr_level`` is then
set to -2048. The block of a sample gates detect and rise of the same sample
(the neighbour guard of the interface specification).

``nbr_take`` marks the updates on which the level rule acts, a full window or
a refilling one while a hold runs, outside the write blank. It is set whatever
the neighbour reads against the primary, because the state machine compares
the level with the packet reference and not with the primary of the same
update (state machine notes, Neighbour level). With ``cfg_bw`` = 20 MHz there
is no other subchannel and the level reads -2048. The maximum of seven values
is split over the two stages (two compare levels in stage 1, one in stage 2)
to keep each stage within the 320 MHz cycle.

The guard rules and the margin are those of the interface specification (MAC
outputs, Neighbour guard). At the reset values (hold 24, quiet 8, onset wait
4, onset drop 11 dB, margin 16 dB):

- The block holds for 24 updates (1.2 us). ``scripts/meas_step_span.py`` puts
  band noise 70 dB above the primary noise on the adjacent subchannel and
  stops it at once, after which the primary reads more than 3 dB above its
  noise for at most 15 updates.
- The restart of a hold by a refilling update (*again*) covers a neighbour
  that ends during the refill after a gain write
  (``make top-neighbour-full``).
- The reference and near rules cover a neighbour's turn-on, when both legs are
  formed from the same short head of the prototype for about 100 cycles (in
  steady state the adjacent leg rejects filled band noise by 45 dB,
  ``scripts/gen_meas_coef.py``). A primary rise near an onset is 0.2 us late.
- ``nbr_quiet`` rises with the ninth update below the margin, 16 updates before
  the block ends.

``top-dir-neighbour-40``, ``-80`` and ``-160`` check the rules at the top
level, and ``top-dir-neighbour-onset`` the abrupt turn-on of the adjacent
subchannel of a 40 MHz channel at -65, -60 and -55 dBm.

One-chain rise margin
---------------------

``cfg_rise_one`` (2 dB at reset) raises the rise threshold when exactly one
chain is active, because one chain's readings spread more on noise (design
review, row V-4). Two to four chains keep their behaviour exactly.

Blanks
------

Two blanks keep detect, rise and loss off windows that hold samples of two
gains or two DC estimates. The saturation mask and the neighbour block ignore
them.

- Write blank *wb* = ``gain_write`` | ``settling`` | (*f* != 0). The 5-bit
  count *f* loads ``PWR_SHORT_LAT`` (27) in every cycle with ``gain_write`` or
  ``settling`` and counts down otherwise, covering the updates in flight at a
  write.
- Load blank *lb* = ``dc_load`` | (*b* != 0). The 6-bit count *b* is cleared by
  ``clear``, loads *W* + 15 on ``dc_load`` (*W* = ``short_win``) and counts
  down on ``short_valid``. The load does not restart the windows, and the
  (*W* + 16)-th ``short_valid`` after it is the first whose window is clean of
  it (*E* + 16 (*W* - 1) cycles, *E* = 225 of the power notes, plus the 27 of
  the update).

Rise wait
---------

A rise compares the window with the one 80 updates (4 us) back, and
``p20_old_dbm`` reads +2047 while that one was refilling. A 7-bit count *w*
also holds the rise off for the windows in flight at a write and the settle
transient:

- *w*\ (*c*\ +1) = max(``cfg_rise_wait``, 82) when !*ok*\ (*c*),
  ``gain_write``, ``settling`` or *lb*\ (*c*) is high;
- else *w*\ (*c*) - 1 on ``short_valid`` when *w*\ (*c*) > 0.

*w* resets to 82, and the first sample that can raise ``rise`` has its
reference at least two updates after the last write, settle or load blank.
Detect and loss do not wait.

Loss
----

Loss uses the stage 1 registers and the qualifier *q* of cycle *t* with *low* =
``loss_dbm`` < ``cfg_loss_thresh``, or ``ign_loss_en`` high and ``loss_dbm`` <
``ign_loss_dbm`` (signed, from cycle *t*). ``loss_dbm`` is the loss power of
the power unit (power notes, Loss power), sampled into stage 1 with
``p20_dbm`` on ``short_valid``. The state machine drives ``ign_loss_en`` in
IGNORE (state machine notes, IGNORE loss level). A sample with *q* low is not
judged. With *arm* a stage 1 sample with *q* that is low and *restart* one
with *q* that is not low, in cycle *c*:

- *below*\ (*c*\ +1) = 0 on !*ok*\ (*c*), *restart* or ``gain_write``; 1 on
  *arm*; else *below*\ (*c*);
- *n*\ (*c*\ +1) = 0 on !*ok*\ (*c*), *restart*, ``gain_write`` or
  !*below*\ (*c*); else *n*\ (*c*) + 1 when ``settling`` is low, ``short_full``
  is high and *n*\ (*c*) < 65535; else *n*\ (*c*);
- ``loss``\ (*c*\ +1) = 0 on !*ok*\ (*c*), *restart* or ``gain_write``; else
  *below*\ (*c*) & (*n*\ (*c*) >= ``cfg_loss_hold``).

A gain write restarts the measurement, so loss rises again at the earliest
``cfg_loss_hold`` + 3 cycles after a low sample of the refilled window.
Without a write the hold count stops while settling or refilling.

Counter pulses
--------------

``cnt_inc`` bits 0 to 3 belong to ``sat``, ``detect``, ``rise`` and ``loss``.
A bit is high in the first cycle its level reads 1 after reading 0, aligned
with the level. A level that is cleared and rises again pulses again.

Latency summary
---------------

.. csv-table::
   :header-rows: 1

   input,output,latency (cycles)
   "``clip_count``, ``gain_write``, ``settling`` in *c*",``sat``,2
   ``short_valid`` sample in *t*,"``detect``, ``rise``, ``nbr_block``, ``nbr_quiet``, ``nbr_level``, ``nbr_take``",2
   "``short_valid`` sample in *t*, first low sample",``loss``,3 + ``cfg_loss_hold`` with no settling (``below`` at 2)
   "``short_valid`` sample in *t*, high sample",``loss`` low,2
   level rise,``cnt_inc``,0
   ``clear`` or ``enable`` low in *c*,every level low,1
   ``gain_write`` in *c*,``loss`` low,1

Reset
-----

Every level, counter pulse, stage register and the mask counter reset to 0,
the rise wait count to 82 and the onset count to 0. ``nbr_level`` and its
stage 1 halves reset to -2048.

Verification
------------

``make unit-evt`` builds the unit with its bound checker and runs thirteen tests
against a cycle model of these notes in the testbench, which compares every
output in every cycle. The directed cases cover the mask timing (clip windows
of 1 to 255, settles of 0 to 300 cycles), every compare at and around its
threshold with the 12-bit overflow of the rise difference, the one-chain
margin on every mask, the neighbour rules (primary and out-of-channel
exclusion, quiet, reference, near, onset wait, a hold over refilling updates),
the neighbour level and its take flag (a full window, a refilling one with and
without a hold, writes 0 to 28 cycles before the update, a settle, 20 MHz),
the rise wait after reset, writes, settles of 0 to 300 cycles, ``enable`` low
and ``clear``, the loss hold with settle and refill, the write blank 1 to 40
cycles after a write without a settle, the load blank for windows of 0 to 63,
the IGNORE loss level on and off, below and above ``cfg_loss_thresh``, and
loss judged on ``loss_dbm`` apart from ``p20_dbm`` (each above one level while
the other is below it, for both levels, with ``loss_dbm`` changed between
samples, and detect and rise kept on ``p20_dbm``). 400,000 random cycles
follow, with random configuration, IGNORE level, ``loss_dbm`` at and around
``p20_dbm``, ``clear`` and ``enable``.
