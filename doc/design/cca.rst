Clear-channel assessment (gdf_cca)
==================================

``gdf_cca`` keeps one energy-detect state per 20 MHz subchannel and one each
for the secondary 20, 40 and 80, updates them with hysteresis at every
``long_valid``, and drives the MAC outputs from them. The powers are the
long-window chain-combined values of ``gdf_pwr``, 12-bit two's complement dBm
in 0.25 dB.

Hysteresis states
-----------------

Each of the eleven states compares a power *x* with a threshold *T*:

==============  ===========================  ==================
state           power *x*                    threshold *T*
==============  ===========================  ==================
*ed[k]*, k < 8  ``ed_dbm[k]``                ``cfg_ed_thresh``
*s20*           ``ed_dbm[cfg_primary ^ 1]``  ``cfg_s20_thresh``
*s40*           ``s40_dbm``                  ``cfg_s40_thresh``
*s80*           ``s80_dbm``                  ``cfg_s80_thresh``
==============  ===========================  ==================

For a ``long_valid`` in cycle *t* with ``long_full`` and ``enable`` high and
``clear`` low in *t*, stage 1 registers the 13-bit difference *d* = *x* - *T*
of the values in *t*. In cycle *t* + 1 each state becomes busy (1) when
*d* >= 0, idle (0) when *d* + ``cfg_cca_hyst`` < 0 (the hysteresis unsigned,
so *x* < *T* - hyst), and stays as it was otherwise. The new state is seen from
cycle *t* + 2, and a hysteresis of 0 gives a plain threshold.

A ``long_valid`` with ``long_full`` low updates nothing. When gain-write drops
leave no counted block on any active chain and only INIT writes dropped the
window's blocks, ``gdf_pwr`` keeps ``long_full`` high and holds its powers, so
the states stay as they were. A window emptied with an acquisition step among
its drops has ``long_full`` low and is treated like a refilling one.

Every state is forced idle and a *fresh* flag cleared at the edge after any
cycle with ``clear`` high, ``enable`` low or ``long_full`` low. The first state
update after that sets *fresh*, so the first full window after a refill decides
the states on the busy threshold alone.

Outputs
-------

The outputs are registered. In cycle *c* we compute *force* = !``enable`` |
``clear`` | !``long_full`` | !*fresh*, and with *W*/20 = 2^``cfg_bw`` the
outputs of cycle *c* + 1 are as below, with every input, ``cfg_bw`` and
``cfg_primary`` taken in *c*. A secondary that the width does not have reads 0,
forced or not.

===============================  ============  ===============================
output                           with *force*  otherwise
===============================  ============  ===============================
``primary_busy``                 1             *ed[cfg_primary]* | ``pd_busy``
``ed_bitmap[k]``, *k* < *W*/20   1             *ed[k]*
``ed_bitmap[k]``, *k* >= *W*/20  0             0
``sec20_busy`` (*W* >= 40)       1             *s20*
``sec40_busy`` (*W* >= 80)       1             *s40*
``sec80_busy`` (*W* = 160)       1             *s80*
===============================  ============  ===============================

=================================================  =======  ================
from                                               to       latency (cycles)
=================================================  =======  ================
``long_valid`` sample in *t*                       state    2
``long_valid`` sample in *t*                       outputs  3
``pd_busy``, ``enable``, ``long_full``, ``clear``  outputs  1
=================================================  =======  ================

The outputs stay busy from the fall of ``long_full`` to the output update that
follows the first full ``long_valid`` (cycle *t* + 3), so they never show an
idle state that was not decided on a full window.

In reset ``primary_busy`` is 1, ``ed_bitmap`` and the secondary outputs are 0,
and the states and *fresh* are 0. With ``enable`` low after reset the outputs
take their forced values from the second cycle after reset, which at the
default 20 MHz width sets ``ed_bitmap[0]``.

Verification
------------

``make unit-cca`` builds the unit with its bound checker and runs three tests
against a cycle model of these notes: power wandering around -62 dBm with the
default 3 dB hysteresis (one transition, no chatter), every width and primary
with refill, clear and out-of-channel bits, and 300,000 random cycles.
