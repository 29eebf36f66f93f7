Events (gdf_evt)
================

``gdf_evt`` turns the clip counts of ``gdf_adc`` and the short-window powers of
``gdf_pwr`` into the six levels the state machine acts on: saturation,
absolute detect, relative rise, loss, the neighbour block and neighbour quiet.
It also pulses
the four event counters. Everything is a compare on 8-bit counts or 12-bit
two's complement dB values, so each path is one add and one compare deep and
the unit has two pipeline stages.

We write *ok(c)* for ``enable`` high and ``clear`` low in cycle *c*. A cycle
without *ok* forces every level and every pipeline register to 0 at the next
edge. All dB quantities are 12-bit two's complement in 0.25 dB, and every sum
or difference is formed one bit wider, so nothing wraps or saturates.

Saturation
----------

Chain *n* hits in cycle *c* when ``n < NUM_CHAINS``, ``cfg_chain_mask[n]`` is
set and ``clip_count[n] >= cfg_sat_thresh`` (unsigned 8-bit). With a threshold
of 0 every active chain hits.

The mask keeps out a clip window that holds samples taken before the new gain
was in force. A 9-bit down counter *m* does the timing:

- *m*\ (*c*\ +1) = 0 when ``clear`` is high in *c*;
- otherwise *m*\ (*c*\ +1) = ``cfg_clip_win`` + 2 when ``gain_write`` or ``settling`` is high in *c*;
- otherwise *m*\ (*c*\ +1) = *m*\ (*c*) - 1 when *m*\ (*c*) > 0, else 0.

The mask in cycle *c* is ``gain_write`` | ``settling`` | (*m*\ (*c*) != 0). If
*e* is the first cycle with ``settling`` low after a write, the clip counts of
cycles *e* to *e* + ``cfg_clip_win`` + 1 are masked and the count of cycle
*e* + ``cfg_clip_win`` + 2 is the first one used. The 2 covers the ADC lag
(``GDF_ADC_LAT``) of the clip count behind the ADC port. The mask counter is
not cleared by ``enable`` low, only by ``clear``.

The level is

  ``sat``\ (*c*\ +2) = any hit in *c* & !mask(*c*) & *ok*\ (*c*) & *ok*\ (*c*\ +1)

so ``sat`` follows ``clip_count`` two cycles later.

Detect, rise and neighbour block
--------------------------------

These four levels change only on a ``short_valid`` sample. For a sample in
cycle *t* with *ok*\ (*t*) and *ok*\ (*t*\ +1), the levels take their new value
in cycle *t* + 2. A sample in a cycle without *ok*, or followed by one, is lost.

Stage 1 registers, from the values in cycle *t*:

- the qualifier *q* = ``short_full`` & !*wb* & !*lb*, with the write blank
  *wb* and the load blank *lb* of cycle *t* (see Blanks);
- the rise qualifier *a* = (*w* = 0) & !``gain_write`` & !``settling``, with
  *w* the rise wait count of cycle *t* (see Rise wait);
- *det* = ``p20_dbm`` >= ``cfg_det_thresh``;
- the fresh bit *fr* = !*wb*, set on a window taken after the last gain write;
- the 13-bit difference *d* = ``p20_dbm`` - ``p20_old_dbm``;
- the 13-bit reference *r* = ``p20_dbm`` + ``cfg_nbr_margin`` (the margin is signed);
- the 13-bit rise reference *r*\ :sub:`o` = ``p20_old_dbm`` + ``cfg_nbr_margin``;
- the 14-bit near reference *r*\ :sub:`n` = ``p20_old_dbm`` + ``cfg_nbr_margin`` - ``cfg_onset_drop`` (44 at reset);
- the eight ``sub_dbm`` values and *f* = ``short_full``.

Stage 2 forms, in cycle *t* + 1:

- *rise* = *d* >= ``cfg_rise_thresh`` (sign-extended to 13 bits);
- *over* = *f* & OR over in-channel *k* other than ``cfg_primary`` of ``sub_dbm[k]`` > *r*, where in-channel means *k* < 2^``cfg_bw``;
- *over*\ :sub:`o` and *near*, the OR alone against *r*\ :sub:`o` and *r*\ :sub:`n`;
- *nbr* = *over* | (*h* != 0), where *h* is a 5-bit hold count;
- *quiet* = !*over* & (*h* <= ``cfg_nbr_hold`` - min(``cfg_nbr_quiet``, ``cfg_nbr_hold``)), 16 at reset;
- *guard* = *nbr* | *over*\ :sub:`o` | (*near* & (*o* != ``cfg_onset_wait``)), where *o* is a
  3-bit onset count;

and updates the levels and the count:

- ``nbr_block`` = *nbr*;
- ``detect`` = *det* & *q* & !*nbr*;
- ``rise`` = *rise* & *q* & *a* & !*guard*;
- ``nbr_quiet`` = *quiet*;
- ``nbr_seen`` = *fr* & (*over* | *again*), a one-cycle pulse, where *again* is the refilling restart of *h* below;
- *h* = ``cfg_nbr_hold`` when *over*, or when !*f*, *h* > 0 and some in-channel ``sub_dbm[k]`` other than the primary is > *r*; else *h* - 1 when *h* > 0;
- *o* = 0 when *nbr*, *over*\ :sub:`o` or !*near*, else *o* + 1 when *o* != ``cfg_onset_wait``.

The quiet level is formed from the two fields alone, so it adds a 5-bit
subtract beside the stage-2 compare and nothing to its path. The figures below
are those of the reset values (hold 24, quiet 8, onset wait 4, onset drop
11 dB, rise wait 82).

*h* and *o* are cleared in every cycle without *ok*. The block holds for the
24 updates (1.2 us at the default window) after the last update over the
margin. The hold covers the neighbour's leakage and edge splatter that stay
in the primary window after the neighbour's own window has fallen below the
margin at the end of its packet. ``scripts/meas_step_span.py`` drives band
noise that fills the adjacent subchannel and stops at once, 70 dB above the
primary noise, through the prototype and the default window. The primary
window then reads more than 3 dB above its noise for at most 15 updates after
the last update over the default margin of 16 dB (21 at 20 dB), so 24 leaves
nine updates of margin. A
refilling window never starts a hold, but its updates count down a running
one, because a hold that counted full updates only lasted through the
settle to the lock decision of full-width packets. A refilling update with a
subchannel over the margin restarts a running hold (*h* = 24). Without it, a
neighbour that ended during the refill after a gain write near its end left
its turn-off splatter in the first full primary window with the hold already
spent, and a DETECT followed (``make top-neighbour-full``, 160 MHz, primary
3, -52 dBm on subchannel 2). A refilled window carries
no settle transient, because ``gdf_pwr`` counts a leg sample only once its
oldest tap follows the settle.

The default margin of 16 dB sits under the lead that a neighbour at the limit
of the transmit spectrum mask keeps over its own splatter in the adjacent
leg. That lead shrinks with the neighbour's width, to 21.5 dB for an 80 MHz
PPDU against one of its 20 MHz parts (``top-dir-neighbour-wide-160``). The
difference of two short-window readings spreads by about 1.6 dB, so at a
20 dB margin a run of 25 updates at or under the margin outlasted the hold,
and a 1 ms 80 MHz neighbour counted a primary DETECT. At 16 dB the 80 MHz
lead is about 3.4 standard deviations over the margin.

The neighbour block of a sample gates detect and rise of the same sample, not
of the next one. This is the neighbour guard of the interface
specification. ``nbr_block`` itself has no qualifier. ``cfg_bw`` and
``cfg_primary`` are read in cycle *t* + 1.

The level rule alone does not hold at a neighbour's turn-on. The turn-on
splatters into the primary window at once, while the neighbour's own window
fills over one window length. For about 100 cycles after the start both legs
are formed from the same short head of the shared prototype, so the
neighbour leads the primary by only a few dB while the primary has already
risen. In steady state the adjacent leg rejects filled band noise by 45 dB
(``scripts/gen_meas_coef.py``). Two rules
act on the rise only, because a rise is what the leakage produces first:

- *over*\ :sub:`o` compares the neighbour with the rise reference, that is,
  with the primary before the neighbour started. A neighbour that has risen
  more than the margin above it blocks the rise for as long as the reference
  predates the neighbour;
- *near* marks a neighbour that exceeds the rise reference by more than the
  margin less 11 dB, 5 dB at the default margin. The first four such updates in a row cannot raise a
  rise, so the splatter of the first updates is dropped, and the neighbour
  crosses *r*\ :sub:`o` before the wait ends.

Detect keeps the level rule alone, so that a primary packet up to the margin
below a neighbour is still received. A primary packet whose neighbour has
risen above the rise reference by the margin is detected by the absolute
threshold only, and one near an onset has its rise four updates (0.2 us) late.
The directed tests ``top-dir-neighbour-40``, ``-80`` and ``-160`` check the rules
at the top level, and ``top-dir-neighbour-onset`` repeats the abrupt turn-on of
the adjacent subchannel of a 40 MHz channel at -65, -60 and -55 dBm.

``nbr_quiet`` rises with the ninth update below the margin, while the block
still holds for 16 more updates. The state machine uses it to leave an IGNORE
entered on the block and restore the gain before the guard opens (see the
state machine notes).

Blanks
------

Two blanks keep detect, rise and loss off windows that hold samples of two
gains or two DC estimates. They leave the saturation mask and the neighbour
block alone, so a neighbour hit on such a window still blocks.

- The write blank *wb*\ (*c*) = ``gain_write`` | ``settling`` | (*f*\ (*c*)
  != 0). The 5-bit count *f* loads ``PWR_SHORT_LAT`` (27) in every cycle with
  ``gain_write`` or ``settling`` and counts down to 0 otherwise. Updates of ``gdf_pwr`` taken
  before a write leave it up to 27 cycles later with full windows of the old
  gain, after a settle shorter than that as well. Later updates were emptied
  by the restart at the settle.
- The load blank *lb*\ (*c*) = ``dc_load`` | (*b*\ (*c*) != 0). The 6-bit
  count *b* is cleared by ``clear``, loads *W* + 15 on ``dc_load``
  (*W* = ``short_win``, the window of ``gdf_pwr``) and counts down on
  ``short_valid``. The load of ``gdf_adc`` does not restart the windows. A
  window is clean of it once its oldest leg sample has its oldest tap after
  the load, *E* + 16 (*W* - 1) cycles after it (*E* = 225, see the power
  notes), and the update then needs 27 more cycles to arrive. The first
  ``short_valid`` after ``dc_load`` belongs to an update at most 26 cycles
  before the load, so the (*W* + 16)-th is the first clean one.

Rise wait
---------

A rise compares the window with the one 80 updates (4 us) back. Both must be
taken at one gain and after the last settle, or the gain step and the settle
transient read as a rise. ``gdf_pwr`` marks a refilling window with
``p20_old_dbm`` = +2047, but two other cases reach the comparison:

- the updates in flight at a gain write leave ``gdf_pwr`` after the write
  with windows of the old gain (referred with the rho of their samples), and
  80 updates later they are the reference;
- the first full windows after a settle still hold the settle transient
  through the tail of the measurement filter and read several dB high.

A 7-bit count *w* therefore holds the rise off:

- *w*\ (*c*\ +1) = max(``cfg_rise_wait``, 82) when !*ok*\ (*c*), ``gain_write``, ``settling`` or *lb*\ (*c*) is high in *c*;
- otherwise *w*\ (*c*\ +1) = *w*\ (*c*) - 1 on ``short_valid`` when *w*\ (*c*) > 0.

*w* resets to 82. A wait below 82 is raised to 82, because a shorter one takes
a reference from before the write. The first 82 samples after the last cycle with a write, a
settle or the load blank have *a* = 0, so the first sample that can raise ``rise`` has its
reference at least two updates after that cycle, past the update in flight.
The count depends on the ``gdf_pwr`` pipeline (``short_valid``
``PWR_SHORT_LAT`` = 27 cycles after ``meas_valid``), not on the leg response. Detect and loss do not wait.

Loss
----

Loss uses the same stage 1 registers with *low* = ``p20_dbm`` <
``cfg_loss_thresh``, or ``ign_loss_en`` high and ``p20_dbm`` <
``ign_loss_dbm`` (both signed, taken in the ``short_valid`` cycle *t*), and
the qualifier *q* of cycle *t*. The state machine drives
``ign_loss_en`` in IGNORE, where the gain a strong packet left can put the
noise above ``cfg_loss_thresh`` (see the state machine notes, IGNORE loss
level). A sample with *q* low is ignored by loss, so a window refilling, taken
before a write or holding a DC load is never judged. With *arm* a stage 1
sample with *q* that is low and *restart* one with *q* that is not low, in
cycle *c*:

- *below*\ (*c*\ +1) = 0 on !*ok*\ (*c*), *restart* or ``gain_write``; 1 on *arm*; else *below*\ (*c*);
- *n*\ (*c*\ +1) = 0 on !*ok*\ (*c*), *restart*, ``gain_write`` or !*below*\ (*c*); else *n*\ (*c*) + 1 when ``settling`` is low, ``short_full`` is high and *n*\ (*c*) < 65535 in *c*; else *n*\ (*c*);
- ``loss``\ (*c*\ +1) = 0 on !*ok*\ (*c*), *restart* or ``gain_write``; else *below*\ (*c*) & (*n*\ (*c*) >= ``cfg_loss_hold``).

A gain write restarts the loss measurement, because a low verdict taken at
the old gain is stale. Loss can only rise again from a low sample of the
refilled window, at ``cfg_loss_hold`` + 3 cycles after it at the earliest.
Without a write, the hold count stops while the chain is settling or the short
window is refilling, and counts on afterwards. For a first low sample at *t* with no settling, ``below`` rises at
*t* + 2 and ``loss`` at *t* + 3 + ``cfg_loss_hold``. A full sample at or above
the threshold drops ``loss`` at *t* + 2, the same latency as detect.

Counter pulses
--------------

``cnt_inc`` bits 0 to 3 belong to ``sat``, ``detect``, ``rise`` and ``loss``.
A bit is high for one cycle in the first cycle its level reads 1 after reading
0, so it is aligned with the level and not one cycle behind it. A level that
is cleared and rises again pulses again.

Latency summary
---------------

.. list-table::
   :header-rows: 1

   * - input
     - output
     - latency (cycles)
   * - ``clip_count``, ``gain_write``, ``settling`` in *c*
     - ``sat``
     - 2
   * - ``short_valid`` sample in *t*
     - ``detect``, ``rise``, ``nbr_block``, ``nbr_quiet``, ``nbr_seen``
     - 2
   * - ``short_valid`` sample in *t*, first low sample
     - ``loss``
     - 3 + ``cfg_loss_hold`` with no settling
   * - ``short_valid`` sample in *t*, high sample
     - ``loss`` low
     - 2
   * - level rise
     - ``cnt_inc``
     - 0
   * - ``clear`` or ``enable`` low in *c*
     - every level low
     - 1
   * - ``gain_write`` in *c*
     - ``loss`` low
     - 1

Reset
-----

Every level, counter pulse, stage register and the mask counter reset to 0.
The rise wait count resets to 82 and the onset count to 0.

Verification
------------

``make unit-evt`` builds the unit with its bound checker and runs ten tests.
The testbench carries its own cycle model of these notes and compares every
output in every cycle, over directed cases (mask timing for clip windows of 1
to 255 and settle counts of 0 to 300, thresholds at and around each compare,
12-bit overflow of the rise difference, neighbour exclusion of the primary and
of out-of-channel subchannels, the rise wait after reset, writes, settles of 0
to 300 cycles, ``enable`` low and ``clear``, ``nbr_quiet`` against the hold,
the rise reference and near levels at and around their compare, the onset
wait, a hold that skips refilling updates,
loss hold timing with settle and refill, the write blank at 1 to 40 cycles
after a write without a settle, the load blank for windows of 0 to 63 on
detect, loss and the rise wait, the IGNORE loss level on and off
and below and above ``cfg_loss_thresh``) and 400,000 random cycles with
random configuration, IGNORE level, ``clear`` and ``enable``.
