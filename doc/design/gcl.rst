Gain control (gdf_gcl)
======================

The unit holds the RFIC gain of every chain, writes it through a per-chain
sequencer, computes the fine gain and runs the digital loop that sets theta.
``gdf_gcl`` holds the commands, the coarse step, the settle counter and the
relock, and one ``gdf_gcl_chain`` per chain the gain registers, the fine
arithmetic and the loop. dB quantities are two's complement in 0.25 dB, rho
and the gain index whole dB. ``cfg_bw`` is not used.

The unit runs while ``run`` = ``enable`` and not ``clear`` (the swap pulse).
When ``run`` is low, theta, settled, the loop, the settle counter and any
relock in progress return to their reset values in the next cycle, and no
strobe is issued. The RFIC index, LNA state, rho and ``step`` are kept, so the
RFIC word is left as it is. The INIT write of the state machine reloads
step 0.

Commands
--------

A command is taken only while ``run`` is high and ``cmd_hold`` is low, except
``cmd_relock``, which is taken whenever ``run`` is high. The priority is
``cmd_init``, ``cmd_coarse``, ``cmd_fine``, and ``cmd_coarse`` at step 3 is
ignored (no strobe, no settle).

===========================  ===================================================================================
command in cycle *c*         visible effect
===========================  ===================================================================================
``cmd_init``                 cycle *c* + 1: strobe on every active chain, index and LNA of step 0, rho,
                             ``step`` = 0, theta = 0
``cmd_coarse`` (step < 3)    cycle *c* + 1: strobe on every active chain with step + 1, theta = 0
``cmd_fine``                 cycle *c* + 3: new index and LNA state (strobe only on chains where either
                             changed) and new theta on every active chain
``cmd_relock``               cycle *c* + 1: ``hist_req`` pulse, theta at ``hist_done`` + 1
===========================  ===================================================================================

Step *s* uses index ``cfg_step_index[7s+6:7s]`` and LNA state
``cfg_step_lna[2s+1:2s]``. rho = index + ``LNA_GAIN[lna]``, saturated at 255.
rho, index and LNA state change in the strobe cycle and hold otherwise.
Inactive chains (``cfg_chain_mask`` bit clear) are never written and keep
theta = 0.

Settle sequencer
----------------

One counter serves every chain, because all chains of one write are strobed in
the same cycle. A write (an init or coarse command, or a fine write with at
least one strobe) loads S = max(``cfg_settle``, 1) in its strobe cycle *s*,
and an init or coarse write runs the counter even when no chain is active.

- ``settling[n]`` is high in cycles *s* to *s* + S - 1 for each chain written.
- ``settle_end[n]`` and ``settle_done`` pulse in cycle *s* + S, the first
  cycle with the new gain at the ADC.
- ``dc_freeze`` = ``settling``, and ``settle_busy`` is the OR of ``settling``.

A new write during a settle restarts the count. ``settle_done`` is one pulse
per write and is not given for a fine command without a strobe.

Fine gain
---------

``cmd_fine`` in cycle *c* samples, per chain, Ca = ``adc_dbfs[n]`` and
Cd = ``p20_dbfs[n]`` of cycle *c*. With TA = ``cfg_ta`` and TD = ``cfg_td``
(12-bit signed):

1. d = floor((TA - Ca + 2) / 4), the change in whole dB rounded half up
   (14-bit sum, arithmetic shift by 2).
2. When 0 <= index + d <= 127, index' = index + d and the LNA state is kept.
3. Otherwise the LNA state moves so that rho' = index + d + G(lna) can be
   reached, with G(s) = ``LNA_GAIN[s]``. Below 0, lna' is the highest state
   s < lna with G(s) <= rho', or 0 when there is none. Above 127, lna' is the
   lowest state s > lna with rho' - G(s) <= 127, or 3 when there is none. Then
   index' = clamp(rho' - G(lna'), 0, 127).
4. theta = sat10(TD - Cd - 4 (index' + G(lna') - index - G(lna))), with sat10
   saturating to -512..511.

Index, LNA state, rho, the strobe (if index' or lna' differs) and theta all
change in cycle *c* + 3. An init or coarse command or a new ``cmd_fine`` taken
in cycle *c* + 1 or *c* + 2 cancels the whole write, and so does ``cmd_hold``
high in cycle *c* + 2. A second ``cmd_fine`` then starts its own write, which
lands three cycles after it.

Digital loop
------------

This is the two-step loop of "Adaptive automatic gain control for OFDM
receivers", section 3.3, in the dB domain. The loop of chain *n* starts after
the fine write, in the cycle after ``settle_end[n]`` if the chain was strobed
and in cycle *c* + 3 otherwise. It stops at any init, coarse or fine command
and while ``run`` is low.

A sample is taken in a cycle *t* with ``short_valid``, ``short_fill[n]``, the
loop started, ``cmd_hold`` low, and either settled[n] low or ``cfg_track_en``
high:

1. e = TD - ``p20_dbfs[n]`` - theta (14-bit signed), in cycle *t*.
2. k = ``cfg_loop_large`` while settled[n] is low, else ``cfg_loop_small``.
   step = e if k = 0, else (e + 2^(k-1)) >> k (arithmetic shift, so rounded
   half up). within = \|e\| <= ``cfg_loop_dev``.
3. theta = sat10(theta + step) in cycle *t* + 3.

A relock, a fine write or ``cmd_hold`` in cycle *t* + 1 or *t* + 2 discards the
sample. While settled[n] is low, a 6-bit run counter (saturating at 63) counts
consecutive samples with within set and clears on any other sample. settled[n]
is set in cycle *t* + 3 when the counter reaches max(``cfg_loop_n``, 1), and
the sample that completes the run is applied with the large step. Once set,
settled[n] stays until the next init, coarse or fine command, and theta is
frozen unless ``cfg_track_en`` is set, when the small step keeps running.
``settled`` is high when at least one chain is active and every active chain
has settled[n].

Relock
------

Relock is digital and never strobes. ``cmd_relock`` in cycle *r* registers
``cmd_relock_bw``, ``cmd_stf_ts`` and ``cmd_ltf_ts`` and pulses ``hist_req``
in cycle *r* + 1 with ``hist_bw`` and ``hist_ts`` = the STF time. When
``hist_done`` is high in cycle *h* (``hist_dbfs`` valid in that cycle), cycle
*v* = *h* + 1 carries theta = sat10(TD - ``hist_dbfs[n]``) on every active
chain and pulses ``relock_valid`` and ``relock_done`` together. The history
places a block at the centre of its symmetric leg response, so the 4 us window
from the STF time needs no offset.

The theta line of gdf_chz first reads the relock for the beat time *v* - L +
19 (channelizer stream notes, Relock, L = ``GDF_DATA_LAT`` = 1216), and every
stream beat has an even ``TS``. The relock is therefore late, with its tag and
theta past the first LTF beat of some stream, when (*v* - L + 19) - ltf_ts,
taken as a signed 24-bit difference, is above ltf_ts mod 2. Then
``relock_late`` pulses in cycle *v* and ``relock_ts`` = *v* - L + 19, else
``relock_ts`` = ltf_ts. A ``hist_done`` without a pending request is ignored.

A pending relock ends without effect when:

- an init, coarse or fine command is taken in any cycle from *r* + 1 on,
  including the ``hist_done`` cycle, where the command wins (an init there
  gives theta = 0 and no ``relock_valid``);
- a new ``cmd_relock`` arrives in the ``hist_done`` cycle or before it, and
  replaces the old request, while a ``hist_done`` in that cycle belongs to the
  old one and is not taken;
- no ``hist_done`` has come by cycle *r* + *W* + 1, with *W* =
  ``cfg_hist_wait`` (255 at reset). The relock is dropped in that cycle, theta
  is kept, no ``relock_valid`` is given, and ``relock_late`` pulses alone in
  cycle *r* + *W* + 2, so the state machine counts LATE_RELOCK.

The power unit answers within 59 cycles of ``hist_req`` or abandons the read at
a long restart, which also stops this unit, so the wait limit is reached only
when the history is lost. A *W* below 59 drops relocks whose read is merely
slow, and is used as written.

Verification
------------

``make -f dv/unit/gcl/unit.mk ROOT=$PWD unit-gcl`` builds the unit with its
bound checker, and ``dv/unit/gcl/tests.list`` runs six tests against a model
written from these notes:

- ``gcl_coarse``: init and every coarse step with one chain masked (strobe,
  step, index, LNA state, rho, ``settling``, ``dc_freeze``, ``settle_busy``
  and the one-cycle ``settle_end`` and ``settle_done``), step 3 ignored, and a
  command blocked by ``cmd_hold``;
- ``gcl_fine``: 400 fine writes from every coarse step with random TA, TD and
  measurements, nothing before cycle *c* + 3, then index, LNA state, rho,
  theta and the strobe mask;
- ``gcl_loop`` and ``gcl_loop_track``: the loop on two chains, one strobed by
  the fine write, with theta after every sample, ``settled``, and theta frozen
  under ``cmd_hold``, once with ``cfg_track_en`` low and once high;
- ``gcl_relock``: an on-time and a late relock (``hist_req`` and its fields,
  ``relock_valid``, ``relock_done``, ``relock_late``, ``relock_ts``, theta of
  active and inactive chains, no strobe), and ``clear`` returning theta to 0;
- ``gcl_relock_edge``: 26 relocks whose first theta-line beat lies 6 before to
  6 after the LTF time, each offset once with an even and once with an odd LTF
  time, with the lateness worked out from the tag placement on every stream's
  beat grid.

The random command tests of the control model are described in the control
path verification notes.
