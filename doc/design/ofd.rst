OFDM short-training detector (gdf_ofd)
======================================

``gdf_ofd`` looks for the legacy short training field on the measurement
primary 20 MHz leg of every active chain. It runs two tests side by side:

- a delay-and-correlate at lag 16 (0.8 us) over a window of *W* samples,
  normalized by comparison against the powers of both halves, which must hold
  for *M* evaluated samples in a row (the plateau);
- a cross-correlation with the 16-tap template from ``TEMPLATE0..3``, which must
  peak *K* times at exactly 16-sample spacing.

Both are combined across active chains before any comparison. ``detect`` is a
level that rises when the plateau and a recent run of template peaks hold at
the same sample, and falls only on ``restart``, ``clear`` or ``enable`` low.

Every chain has its own engine (``gdf_ofd_chain``): one complex multiplier
built from three real products, time-shared over the 16 cycles of a 20 Msps
sample, a 128-word sample RAM behind ``gdf_ram_1r1w``, and one complex
template tap of 4 by 16 bits that steps through the 16 taps. The combine
stage and the decision logic are shared. A fine gain write does not restart
the detector: samples touched by the settle are left out of the window sums,
and every sample is referred to the gain at the first clean sample after the
restart, so a window can span the write.

Notation
--------

Sample *n* of chain *c* is the ``meas_p20`` word of chain *c* in the cycle
where ``meas_valid`` is high, counted from the last restart. All arithmetic is
two's complement and exact at the widths below unless a rounding is named.
``>>>`` is an arithmetic (floor) shift and ``>>`` a logical shift.

Active chains are those with ``c < NUM_CHAINS`` and ``cfg_chain_mask[c]`` set.
*A* is their number. Effective parameters:

- *We* = max(``cfg_ofd_win``, 1), in 1 to 63;
- *Me* = max(``cfg_ofd_plateau``, 1);
- *Ke* = max(``cfg_ofd_peaks``, 1).

Per-chain input
---------------

**Settle mask.** The mask leaves out only the samples that the gain transition
disturbs. A sample arriving in cycle *t* has its output centre at ADC time
*t* - ``GDF_MEAS_LAT``. ``python3 scripts/meas_step_span.py`` computes the
response of the shared prototype to a gain step at the ADC, driven by tones
across the L-STF band (-7.5 to +7.5 MHz). An output misses the old-gain value by more than -20 dB of the step when its
centre is at most 41 cycles before the first new-gain ADC sample, and it misses
the new-gain value by more than -20 dB when its centre is at most 39 cycles
after it. The prototype is symmetric, so the span lies evenly around the step.
The constants are ``DET_STEP_PRE`` = 41 and ``DET_STEP_POST`` = 39 in
``gdf_det_defs.vh``. A monotone gain ramp inside the settle is a sum of such
steps, so its error stays below the same bound outside the span.

An *event* on chain *c* is a cycle with ``settling`` high or with a ``rho``
field that differs from its value one cycle earlier. The previous rho is 0
after reset, so a non-zero rho is an event in the first cycle. The gain at the
ADC may change from the first event up to the cycle after the last one. Two
9-bit down counters per chain track this:

- the tail counter is loaded with ``DET_TAIL`` = ``GDF_MEAS_LAT`` + 40 = 170
  in every event cycle;
- an event in a cycle where the tail counter reads 0 *starts a cluster*. It
  loads the lead counter with ``DET_LEAD`` - 1, where ``DET_LEAD`` =
  ``GDF_MEAS_LAT`` - 41 = 89, and latches the previous cycle's rho as the
  *old rho*.

Both counters count down to 0 in cycles without a load. So a cluster with
first event *e1* and last event *e2* blanks cycles *e1* + 89 to *e2* + 170
(the lead counter reads 0 and the tail counter does not), and events less than
170 cycles apart fall into one cluster. The counters run every cycle and are
cleared only by reset.

A sample arriving before the blank was taken at the old gain. It is referred
with the old rho, that is with the previous rho in the cluster's first cycle
and with the latched old rho while the lead counter is non-zero. Every other
sample uses the current ``rho``. We call this rho the sample's *gain*.

A restart close to a gain step marks a coarse step, and the samples before its
blank were taken at the gain that saturated. A 4-bit counter gives the cycles
since the last ``restart``, ``clear`` or ``enable`` low (saturating at 15, and
15 after reset). A *fresh* flag is set when a cluster starts in a flush cycle
or while this counter is below 15, and when a flush cycle finds the lead
counter non-zero. It is cleared at the end of a cycle in which the lead
counter reads 0 and it is not set again.

Chain *c* is *tainted* in cycle *t* when it is blanked, when the fresh flag is
set, or when a cluster starts in cycle *t* less than 15 cycles after a flush.

Sample *n* is *clean* when it is untainted.

**Gain reference.** After a restart the first clean sample latches its gain
into *ref*\ :sub:`c`. For every sample with gain *g*,
*d* = clamp(*ref* - *g*, -48, 47), with *ref* taken as *g* itself for the
latching sample. With *u* = *d* + 48, *q* = (*u* x 171) >> 10 and
*r* = *u* - 6 *q* (this is floor(*u*/6) and *u* mod 6 for *u* in 0 to 95). The
mantissa is

.. list-table::
   :header-rows: 1

   * - *r*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - *G*\ [*r*]
     - 4096
     - 4596
     - 5157
     - 5786
     - 6492
     - 7284

*G*\ [*r*] = round(4096 x 10^(*r*/20)). With *k* = 20 - *q* (5 to 20), the
referred sample is, for I and Q alike,

  *s* = sat16((*x* x *G*\ [*r*] + 2^(*k*-1)) >>> *k*)

where sat16 clamps to [-32768, 32767]. The scale is 10^(*d*/20) with 6 dB taken
as exactly 2, an error of 0.02 dB per 6 dB. At *d* = 0 the sample passes
unchanged. Samples are scaled up after a gain cut, which is safe because the
signal was below clipping at the reference gain.

Per-chain sums
--------------

Every sample is written to the chain RAM (I in bits 15:0, Q in 31:16). With
*s*\ [*n*] the referred samples:

- lag term *c*\ [*n*] = *s*\ [*n*] conj(*s*\ [*n*-*m*]), 33-bit I and Q;
- *p1*\ [*n*] = abs(*s*\ [*n*])^2 and *p2*\ [*n*] = abs(*s*\ [*n*-*m*])^2, 32-bit unsigned.

The partner distance *m* is 16, or 32 when *s*\ [*n*-16] is tainted and
*s*\ [*n*-32] is clean and post-restart. Term *n* is *valid* when *s*\ [*n*]
and its partner are both clean and post-restart. The far partner keeps the
window filling after a settle blank, since the L-STF repeats every 16 samples
and the sample one period before the blanked one is still in the RAM. It
*exists* when *s*\ [*n*-16] comes at or after the chain's
first clean sample since the restart, whether or not either sample is
tainted. Tainted samples in between do not matter, because both samples
are referred to the same gain. A 63-bit history of valid flags, and one of
the partner distance, are kept. The window sums are updated by adding term
*n* if it is valid and subtracting term *n* - *We* (recomputed from the RAM
copies of *s*\ [*n*-*We*] and its partner) if its flag is set. So, exactly,

- *C* = sum of valid terms *c*\ [*j*] over *j* in [*n*-*We*+1, *n*], 39-bit signed I and Q;
- *P1*, *P2* likewise, 37-bit unsigned;
- *V* = number of valid terms in the window, 6 bits;
- *E* = number of existing terms in the window, 6 bits. Once a term exists
  every later one does, so *E* is a count of existing terms saturating at
  *We*.

Because *C*, *P1* and *P2* cover the same terms, abs(*C*)^2 <= *P1* *P2* always.

The template window is the last 16 referred samples, with every tainted
sample taken as zero (*s'*). *P16* is the sum of abs(*s'*)^2 over those of
them that are post-restart (36-bit unsigned), and

  *X* = sum over *k* = 0..15 of conj(*t*\ :sub:`k`) *s'*\ [*n*-15+*k*]

with tap *k* in ``cfg_ofd_tmpl[8k+7:8k]``, I the signed low nibble and Q the
signed high nibble. *X* is 25-bit signed in I and Q. The template is
*evaluable* for the chain when all 16 samples of the window are post-restart
and at most 4 of them are tainted. The template energy is
*Et* = sum of *tI*\ ^2 + *tQ*\ ^2 over the 16 taps (at most 2048).

Combining and comparison
------------------------

Over active chains we form *Cs* (41-bit), *P1s*, *P2s* (39-bit), *P16s*
(38-bit), *Vs*, *Es* and *X2s* = sum of *XI*\ ^2 + *XQ*\ ^2 (49-bit unsigned).

**Plateau test.** *B* is the bit length of (*P1s* | *P2s*) (0 for zero) and
*sp* = max(*B* - 16, 0). Then *P1'* = *P1s* >> *sp*, *P2'* = *P2s* >> *sp*,
*CI'* = *CsI* >>> *sp*, *CQ'* = *CsQ* >>> *sp* (17-bit signed). The sample is
a plateau sample when

  256 (*CI'*\ ^2 + *CQ'*\ ^2) >= ``cfg_ofd_thresh`` x *P1'* x *P2'*

and *P1s* and *P2s* are both non-zero. Both sides are exact (42 bits). The
plateau test is *evaluated* only when *A* > 0, 2 *Es* >= *We* x *A* and
4 *Vs* >= *We* x *A*. The first condition waits until the combined window is
half filled after the first clean sample, as a fresh window must be. The
second lets the test run through a settle blank as long as a quarter of the
window is valid. A floor is needed because a window of a few terms meets
any ``THRESH`` often. When no sample
after the first clean one is tainted, *Vs* = *Es* and the rule reduces to
2 *Vs* >= *We* x *A*.

**Template test.** *Bx* is the bit length of *P16s* and *sx* = max(*Bx* - 18, 0).
With *P16'* = *P16s* >> *sx* and *X2'* = *X2s* >> *sx*, the sample is a peak
when

  256 *X2'* >= (``cfg_ofd_xthresh`` x *Et*) x *P16'*

and *P16s* is non-zero. The template test is evaluated only when *A* > 0 and
the template is evaluable on every active chain.

Decision
--------

Three pieces of state are updated once per sample, in this order of
dependence:

- **Plateau run** *R* (6 bits, saturating at 63). An evaluated sample sets *R*
  to *R* + 1 on a plateau sample and to 0 otherwise. A sample that is not
  evaluated leaves *R* unchanged.
- **Peak chains.** A 16-entry delay line holds a chain length *L* (4 bits) for
  each of the last 16 samples. For an evaluated sample the new entry is
  min(*L*\ [*n*-16] + 1, 15) on a peak and 0 otherwise. For a sample that is
  not evaluated the entry is *L*\ [*n*-16], so a run of peaks bridges a settle
  without losing its 16-sample phase. A *hit* is an evaluated peak whose new
  entry is >= *Ke*.
- **Peak age** *H* (5 bits, saturating at 31) is 0 on a hit and *H* + 1
  otherwise. It starts at 31.

``detect`` is set at a sample where *R* >= *Me* and *H* <= 15, both as
updated by that sample. Requiring the two at once keeps a noise plateau and an
unrelated noise peak far apart from adding up to a detection in LISTEN.

Restart, clear, enable and settling
-----------------------------------

``restart``, ``clear`` and ``enable`` low have the same effect: in the next
cycle every sum, count, flag, history, the gain reference and ``detect`` are
0 (*H* is 31), and any sample in flight is dropped. A sample whose
``meas_valid`` falls in such a cycle is discarded. RAM words are not cleared,
since nothing written before the restart is ever read as valid. Only ``clear``
and reset also return the RAM write pointer to 0, which has no visible effect.

A fine gain write on chain *c* therefore:

- drops from the sums the terms that touch a blanked sample (the blank of a
  64-cycle settle covers 145 cycles, 9 or 10 samples at 20 Msps), while a
  term whose two samples lie on either side of the blank stays valid;
- keeps the terms from before the write, which are referred to the same
  reference as the terms after it;
- keeps evaluating the plateau while a quarter of the window is valid. The
  terms whose near partner is blanked take the far partner where that one is
  clean, so a blank of up to 16 samples that follows at least 16 clean
  samples leaves no run of invalid terms after it;
- evaluates a template window with at most ``cfg_tmpl_miss`` tainted samples
  (4 at reset, ``SAMPLES.TMPL_MISS``) and holds the
  test on a window with more, with the peak chains bridged as described
  above. The tainted samples add nothing to *X* or *P16*, while *Et* stays the
  energy of all 16 taps, so a partial window has to correlate better to pass.

A coarse step comes with a ``restart`` from the state machine and clears
everything.

Timing
------

The engine runs a fixed schedule from the ``meas_valid`` cycle (cycle 0 of a
sample). The multiplier is busy in cycles 2 to 9 and the last sum is final
at the end of cycle 10. It registers *c*\ (*a* + *b*), *b*\ (*d* - *c*) and
*a*\ (*c* + *d*) for (*a* + j\ *b*) times the conjugate of (*c* + j\ *d*), and
the real and imaginary parts are the sum of the first two and the difference
of the first and the third. A power takes the same form with *c* = *a* and
*d* = *b*, and the gain scaling with *d* = 0. The shared combine works in cycles 6 to 16 and
the decision registers update at the end of cycle 17. ``detect`` therefore
rises in cycle 18 after the ``meas_valid`` of the sample that completes the
detection.

The referred sample enters the template line at the end of cycle 3, and the
template tap then runs one step a cycle for 16 cycles. The first step
multiplies tap 15 with the new sample, and *X* is final at the end of cycle 5.
The other 15 steps multiply taps 0 to 14 with the samples that the next
sample's window shares with this one, and their sum waits in an accumulator
for the next sample's first step. The last of them can fall in the cycle in
which the next sample enters the line, which still reads the old line. The
steps are started by the line shift itself and run through a flush, so the
accumulator always belongs to the line. The taps are read at every step, so a
change of ``TEMPLATE0..3`` is complete from the second sample after it. In the
block the template changes only at a configuration swap, which restarts the
detector.

A bound checker (``gdf_ofd_chain_sva``) asserts that a line shift never comes
before the 16 steps of the previous one have ended. It also compares *X* with
the template sum over the line after every sample whose template has stood
since the shift before it.

The combine has one squarer, one unsigned multiplier of 24 by 18 bits,
one bit-length encoder, one logical and one arithmetic shifter, each used in
the cycles below. Every result is registered at the end of its cycle. The
threshold products are formed as (``XTHRESH`` x *Et*) x *P16'* and
(``THRESH`` x *P1'*) x *P2'*, which are the exact values of the comparisons
above. Both comparisons are made in cycle 16.

.. list-table::
   :header-rows: 1

   * - cycle
     - squarer
     - encoder and shifters
     - multiplier
   * - 6 to 13
     - *XI*\ ^2 and *XQ*\ ^2 of chain *c* in cycles 6 + 2\ *c* and 7 + 2\ *c*
     - *P16s* formed in cycle 8, *sx* in cycle 9
     -
   * - 10
     -
     - *P16'*
     - ``XTHRESH`` x *Et*
   * - 11
     -
     - *Cs*, *P1s*, *P2s*, *Vs*, *Es* formed
     - x *P16'*
   * - 12
     -
     - *sp*
     -
   * - 13
     -
     - *CI'*, *P1'*
     -
   * - 14
     - *CI'*\ ^2
     - *CQ'*, *P2'*
     - ``THRESH`` x *P1'*
   * - 15
     - *CQ'*\ ^2
     - *X2'*
     - x *P2'*

Samples must be at least 16 cycles apart. A bound checker asserts that
``meas_valid`` never arrives within 15 cycles of the previous one, which is
the condition for no sample being skipped or overlapped.

Defaults and figures
--------------------

Registers at their reset values: *W* = 16, *M* = 8, *K* = 1, ``THRESH`` = 64
(0.25), ``XTHRESH`` = 64 (0.25), template the first 16 samples of the legacy
STF quantized to 4 bits, *Et* = 478.

In an STF that is already on the air at the restart, terms become valid at
sample 16, the plateau test is first evaluated at sample 23 and *R* reaches 8
at sample 30. The first full template window at the STF phase ends between
samples 15 and 30, so with *K* = 1 detection is expected at sample 30
(497 cycles after the first clean sample), within 1.6 us plus the pipeline.
Every further peak needs the next window at the same phase, 16 samples
later, so the *K*-th aligned window ends between samples 15 + 16 (*K* - 1)
and 30 + 16 (*K* - 1). The test budget is therefore 1.6 us plus 0.8 us for
every peak after the first, plus the pipeline (530 cycles at *K* = 1, 786 at
*K* = 2). The specification sets no bound on the detector alone, only the
lock latency (for ``PEAKS`` = 2 see the known issues).

Verification
------------

``make -f dv/unit/ofd/unit.mk ROOT=$PWD unit-ofd`` builds a Verilator
testbench (``dv/unit/ofd/tb_ofd.cpp``) with the bound checker. Its stimulus
is synthesized in C++: the legacy STF from its frequency-domain definition,
random QPSK OFDM symbols, Barker DBPSK, AWGN, a CFO up to 200 kHz and four
chains with gains spread over 12 dB and random phases. The checks are the
figures of the requirements, not a bit-exact model. Every test runs four
chains at one sample per 16 cycles.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result (``unit-ofd``)
   * - ofd_detect_10db
     - 300 STFs at 10 dB SNR after 24 to 80 noise samples
     - 300 detected, latency 513 cycles from the first STF sample in every case (sample 31 plus 17)
   * - ofd_detect_20db
     - 100 STFs at 20 dB SNR
     - 100 detected, 513 cycles
   * - ofd_at_restart
     - restart with the STF already on the air, random phase, ``PEAKS`` = 2,
       budget 786 cycles
     - 100 of 100 within the budget, median 657, maximum 753 (sample 46
       plus 17)
   * - ofd_at_restart_k1
     - the same with ``PEAKS`` = 1, budget 530 cycles
     - 99 of 100 within the budget, median 497, maximum 673
   * - ofd_aligned_restart
     - restart with the STF on the air at the template phase, so the window
       ending at post-restart sample 15 is aligned, 20 dB SNR, ``PEAKS`` = 2
     - 100 of 100 detected at 513 cycles (sample 31 plus 17)
   * - ofd_noise, ofd_noise_k1
     - 3.2 million cycles of noise at 600 and then 20 LSB rms, restart after every detect
     - 0 false detects with ``PEAKS`` = 2 and with 1
   * - ofd_dsss_reject
     - 100 DSSS bursts of 40 us at 10 dB SNR
     - 0 detects
   * - ofd_restart
     - restart, clear and ``enable`` low on a running STF
     - detect drops in the next cycle, re-detection 753 cycles after the first post-restart sample
   * - ofd_gain_down, ofd_gain_up
     - -12 and +9 dB fine write at STF sample 8 with a 64-cycle settle, leg
       samples inside the step span random, -20 dB error 64 cycles beyond it
     - 50 of 50 detected inside the STF, 769 cycles from the first STF sample
       (sample 47 plus 17)
   * - ofd_gain_down_mid, ofd_gain_up_mid
     - the same write at STF sample 24, detection expected by sample 48
     - 50 of 50 detected, 769 cycles in every trial (sample 47 plus 17)
       against 786, see below
   * - ofd_coarse_restart
     - -24 dB step one cycle after a restart at STF sample 8, every old-gain
       sample saturated
     - 50 of 50 detected, 769 cycles
   * - ofd_full_rate
     - 25,000 samples with random restarts
     - no assertion

With the write at STF sample 24 the blank takes in STF samples 22 to 30, so
the aligned template window ending at sample 31 holds more tainted samples
than the template allows, and the hit comes at sample 47 (769 cycles). The
blank of a 64-cycle settle is at most 10 samples, so it can taint two
neighbouring aligned template windows only when it straddles the end of one.

A template window counted while still filling after a restart would detect
sooner, but a window of two samples passes the template test for about three
quarters of random inputs, so the design keeps full windows.
