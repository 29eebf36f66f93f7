OFDM short-training detector (gdf_ofd)
======================================

``gdf_ofd`` looks for the legacy short training field on the measurement
primary 20 MHz leg of every active chain. A delay-and-correlate at lag 16 over
*W* samples must pass its power test for *M* evaluated samples in a row (the
plateau), and a cross-correlation with the 16-tap template of
``TEMPLATE0..3`` must peak *K* times at exactly 16-sample spacing. Both are
combined across active chains before any comparison. ``detect`` rises when the
plateau and a recent run of peaks hold at the same sample, and falls only on
``restart``, ``clear`` or ``enable`` low.

Each chain engine (``gdf_ofd_chain``) has one complex multiplier of three real
products, time-shared over the 16 cycles of a sample, a 128-word sample RAM
(``gdf_ram_1r1w``) and one 4 by 16 bit complex template tap stepping through
the 16 taps. The combine stage and the decision are shared. A fine gain write
does not restart the detector: the samples it disturbs are left out and every
sample is referred to one gain.

Notation
--------

Sample *n* of chain *c* is its ``meas_p20`` word in a ``meas_valid`` cycle,
counted from the last restart. Arithmetic is two's complement and exact at the
widths given unless a rounding is named. ``>>>`` is an arithmetic (floor)
shift and ``>>`` a logical shift. Active chains have ``c < NUM_CHAINS`` and
``cfg_chain_mask[c]`` set, and *A* is their number. *We* = max(``cfg_ofd_win``,
1) in 1 to 63, *Me* = max(``cfg_ofd_plateau``, 1) and *Ke* =
max(``cfg_ofd_peaks``, 1).

Per-chain input
---------------

**Settle mask.** A sample arriving in cycle *t* has its output centre at ADC
time *t* - ``GDF_MEAS_LAT``. An output whose centre lies at most
``DET_STEP_PRE`` = 41 cycles before or ``DET_STEP_POST`` = 39 cycles after the
first new-gain ADC sample misses its value by more than -20 dB of the step
(``scripts/meas_step_span.py``, L-STF tones of -7.5 to +7.5 MHz through the
prototype, constants in ``gdf_det_defs.vh``).

An *event* on chain *c* is a cycle with ``settling`` high or with a ``rho``
that differs from the cycle before (the previous rho is 0 after reset). Two
9-bit down counters per chain, which run every cycle and are cleared only by
reset, track the events:

- the tail counter loads ``DET_TAIL`` = ``GDF_MEAS_LAT`` + 40 = 170 in every
  event cycle;
- an event with the tail counter at 0 *starts a cluster*, loads the lead
  counter with ``DET_LEAD`` - 1 (``DET_LEAD`` = ``GDF_MEAS_LAT`` - 41 = 89)
  and latches the previous cycle's rho as the *old rho*.

A cluster with events *e1* to *e2* blanks cycles *e1* + 89 to *e2* + 170, and
events less than 170 cycles apart share a cluster. A sample before the blank
is referred with the old rho (the previous rho in the cluster's first cycle,
the latched one while the lead counter is non-zero), and every other sample
with the current ``rho``. This rho is the sample's *gain*.

A flush cycle is one with ``restart``, ``clear`` or ``enable`` low, and a 4-bit
counter gives the cycles since the last one (saturating at 15, 15 after reset).
A *fresh* flag is set when a cluster starts in a flush cycle or while this
counter is below 15, or when a flush cycle finds the lead counter non-zero. It
is cleared at the end of a cycle with the lead counter at 0 where it is not set
again, and marks the samples of a coarse step taken at the gain that saturated.
Chain *c* is *tainted* in cycle *t* when it is blanked, when the fresh flag is
set, or when a cluster starts in *t* less than 15 cycles after a flush. A
sample is *clean* when it is untainted.

**Gain reference.** The first clean sample after a restart latches its gain as
*ref*\ :sub:`c`. A sample with gain *g* has *d* = clamp(*ref* - *g*, -48, 47)
(0 for the latching sample), *u* = *d* + 48, *q* = (*u* x 171) >> 10 and *r* =
*u* - 6\ *q* (floor(*u*/6) and *u* mod 6 for *u* in 0 to 95). With
*G*\ [*r*] = round(4096 x 10^(*r*/20)):

.. csv-table::
   :header-rows: 1

   *r*,0,1,2,3,4,5
   *G*\ [*r*],4096,4596,5157,5786,6492,7284

and *k* = 20 - *q* (5 to 20), the referred sample is, in I and Q,

  *s* = sat16((*x* x *G*\ [*r*] + 2^(*k*-1)) >>> *k*)

with sat16 clamping to [-32768, 32767]. 6 dB is taken as exactly 2 (0.02 dB
error per 6 dB), and *d* = 0 passes the sample unchanged.

Per-chain sums
--------------

Every sample is written to the chain RAM (I in bits 15:0, Q in 31:16). The
terms of sample *n* are

- *c*\ [*n*] = *s*\ [*n*] conj(*s*\ [*n*-*m*]), 33-bit I and Q;
- *p1*\ [*n*] = abs(*s*\ [*n*])^2 and *p2*\ [*n*] = abs(*s*\ [*n*-*m*])^2,
  32-bit unsigned.

The partner distance *m* is 16, or 32 when *s*\ [*n*-16] is tainted and
*s*\ [*n*-32] is clean and post-restart. Term *n* is *valid* when
*s*\ [*n*] and its partner are clean and post-restart. 63-bit histories of
the valid flags and of the partner distance are kept, and each sum adds term
*n* if valid and subtracts term *n* - *We* (recomputed from the RAM) if its
flag is set. So, exactly:

- *C* = sum of valid *c*\ [*j*] over *j* in [*n*-*We*+1, *n*], 39-bit signed I
  and Q;
- *P1*, *P2* likewise, 37-bit unsigned, so abs(*C*)^2 <= *P1* *P2*;
- *V* = number of valid terms in the window, 6 bits.

The template window is the last 16 referred samples with every tainted sample
taken as zero (*s'*). *P16* is the sum of abs(*s'*)^2 over its post-restart
samples (36-bit unsigned), and

  *X* = sum over *k* = 0..15 of conj(*t*\ :sub:`k`) *s'*\ [*n*-15+*k*]

with tap *k* in ``cfg_ofd_tmpl[8k+7:8k]`` (I the signed low nibble, Q the
signed high nibble) and *X* 25-bit signed in I and Q. The template is
*evaluable* when all 16 samples are post-restart and at most
``cfg_tmpl_miss`` (4 at reset, ``SAMPLES.TMPL_MISS``) are tainted. *Et* is
the sum of *tI*\ ^2 + *tQ*\ ^2 over the 16 taps (at most 2048).

Combining and comparison
------------------------

Over active chains we form *Cs* (41-bit), *P1s*, *P2s* (39-bit), *P16s*
(38-bit), *Vs* and *X2s* = sum of *XI*\ ^2 + *XQ*\ ^2 (49-bit unsigned).

**Plateau test.** *B* is the bit length of (*P1s* | *P2s*) (0 for zero) and
*sp* = max(*B* - 16, 0). *P1'* = *P1s* >> *sp*, *P2'* = *P2s* >> *sp*,
*CI'* = *CsI* >>> *sp* and *CQ'* = *CsQ* >>> *sp* (17-bit signed). A plateau
sample has *P1s* and *P2s* non-zero and

  256 (*CI'*\ ^2 + *CQ'*\ ^2) >= *T* x *P1'* x *P2'*

exactly (42 bits). The register threshold *Tr* is ``cfg_ofd_thresh``, or
``cfg_ofd_thresh_one`` when exactly one chain is active (sized in the
interface specification, Register map). The plateau test is *evaluated* when
*A* > 0, term *n* is valid on every active chain and 2 *Vs* >= *We* x *A*,
that is with at least half of the terms of the active windows valid. The
window is *partial* when *Vs* < *We* x *A*, and then *T* = 128 + floor(*Tr*/2)
(the 8-bit value {1, *Tr*\ [7:1]}), otherwise *T* = *Tr*.

The raised threshold is there because a correlation over few terms spreads
widely. At the reset values a partial window must reach 0.625 against 0.25 on
a full one, which keeps a DSSS preamble from passing on the windows that
refill after a fine write. After a restart the windows are half valid from
sample 15 + *We*/2 and full from sample 15 + *We*.

A blanked sample adds no term, so *V* drops on its chain and stays below *We*
until the last blanked term has left the window, *We* samples after the blank.
A sample without a new term on every active chain, or with fewer than half of
the window terms valid, is not evaluated and neither extends nor breaks the
run.

**Template test.** *Bx* is the bit length of *P16s* and *sx* = max(*Bx* - 18,
0). With *P16'* = *P16s* >> *sx* and *X2'* = *X2s* >> *sx*, a peak has *P16s*
non-zero and

  256 *X2'* >= (``cfg_ofd_xthresh`` x *Et*) x *P16'*

The template test is evaluated when *A* > 0 and the template is evaluable on
every active chain.

Decision
--------

Per sample, in order of dependence:

- **Plateau run** *R* (6 bits, saturating at 63): an evaluated sample sets it
  to *R* + 1 on a plateau sample and to 0 otherwise. Other samples leave it.
- **Peak chains.** A 16-entry delay line holds a chain length *L* (4 bits) per
  sample. An evaluated sample enters min(*L*\ [*n*-16] + 1, 15) on a peak and 0
  otherwise, and any other sample enters *L*\ [*n*-16], so a run of peaks
  bridges a settle at its 16-sample phase. A *hit* is an evaluated peak whose
  new entry is >= *Ke*.
- **Peak age** *H* (5 bits, saturating at 31, 31 at the start) is 0 on a hit
  and *H* + 1 otherwise.

``detect`` is set at a sample where *R* >= *Me* and *H* <= 15 as updated by
that sample, so an unrelated noise plateau and noise peak far apart never add
up to a detection.

Restart, clear, enable and settling
-----------------------------------

``restart``, ``clear`` and ``enable`` low clear in the next cycle every sum,
count, flag, history, the gain reference and ``detect`` (*H* to 31), and drop
any sample in flight, including one whose ``meas_valid`` falls in such a
cycle. RAM words are not cleared, since nothing written before the restart is
read as valid. Only ``clear`` and reset return the RAM write pointer to 0. A
coarse step comes with a ``restart`` and clears everything.

A fine gain write keeps the earlier terms, which are referred to the same
reference, and drops the terms that touch a blanked sample (a 64-cycle settle
blanks 145 cycles, 9 or 10 samples). A term whose two samples lie on either
side of the blank stays valid, and a blank of up to 16 samples after at least
16 clean samples leaves no run of invalid terms, because the far partner is
clean. The plateau run keeps its count through the blank and goes on once the
windows are half valid again, at the raised threshold until they have
refilled.

Timing
------

The engine runs a fixed schedule from the ``meas_valid`` cycle (cycle 0). The
multiplier is busy in cycles 2 to 9 and the last sum is final at the end of
cycle 10. The shared combine works in cycles 6 to 16, the decision registers
update at the end of cycle 17, and ``detect`` rises in cycle 18 after the
``meas_valid`` of the completing sample.

The referred sample enters the template line at the end of cycle 3, and the
line shift starts 16 tap steps, one a cycle, which run through a flush. The
first multiplies tap 15 with the new sample, so *X* is final at the end of
cycle 5. The other 15 multiply taps 0 to 14 with the samples the next window
shares, into an accumulator for the next sample. The last can fall in the
cycle the next sample enters the line, which still reads the old line. A
change of ``TEMPLATE0..3`` is complete from the second sample after it.

The combine has one squarer, one 24 by 18 bit unsigned multiplier, one
bit-length encoder and one logical and one arithmetic shifter, with every
result registered. The products are formed as (``XTHRESH`` x *Et*) x *P16'*
and (*T* x *P1'*) x *P2'*, and both comparisons are made in cycle 16.

.. csv-table::
   :header-rows: 1

   cycle,squarer,encoder and shifters,multiplier
   6 to 13,*XI*\ ^2 and *XQ*\ ^2 of chain *c* in cycles 6 + 2\ *c* and 7 + 2\ *c*,"*P16s* formed in cycle 8, *sx* in cycle 9",
   10,,*P16'*,``XTHRESH`` x *Et*
   11,,"*Cs*, *P1s*, *P2s*, *Vs* and the new-term flag formed",x *P16'*
   12,,"*sp*, evaluate and partial flags",
   13,,"*CI'*, *P1'*",
   14,*CI'*\ ^2,"*CQ'*, *P2'*",*T* x *P1'* (*T* from the partial flag of cycle 12)
   15,*CQ'*\ ^2,*X2'*,x *P2'*

Samples must be at least 16 cycles apart, and a bound checker asserts that
``meas_valid`` never comes within 15 cycles of the previous one, and that a
sample without a new term on every active chain leaves *R* as it stood.
``gdf_ofd_chain_sva`` asserts that a line shift never comes before the 16
steps of the previous one have ended, and that *X* equals the template sum
over the line after every sample whose template has stood since the shift
before it.

Defaults and figures
--------------------

The reset template is the first 16 samples of the legacy STF quantized to
4 bits (*Et* = 478), and the other reset values are in the register map of the
interface specification. For an STF already on the air at a restart, terms
become valid at sample 16, the plateau is first evaluated at sample 23 and *R*
reaches 8 at sample 30 when the partial windows pass the raised threshold. The
*K*-th aligned template window ends between samples 15 + 16 (*K* - 1) and
30 + 16 (*K* - 1), so detection comes at sample 30 at *K* = 1 (the reset
value, 497 cycles after the first clean sample) and by sample 46 at *K* = 2
(753 cycles). These are the test budgets. The
specification bounds only the lock latency (for ``PEAKS`` = 2 see the known
issues).

Verification
------------

``make -f dv/unit/ofd/unit.mk ROOT=$PWD unit-ofd`` builds a Verilator
testbench (``dv/unit/ofd/tb_ofd.cpp``) with the bound checker. Its C++ stimulus
is the legacy STF from its frequency-domain definition, random QPSK OFDM
symbols, Barker DBPSK, AWGN, a CFO up to 200 kHz and four chains with gains
spread over 12 dB and random phases, at one sample per 16 cycles. Tests ending
in ``_one`` activate chain 0 alone. The checks are the figures of the
requirements, not a bit-exact model. Where a test expects an exact detection
sample or a budget, the bench works it out from the plateau and peak rules
above (``Rule`` in the testbench) for the clean samples of the trial, which it
finds from the meas_valid and strobe cycles. Where the bench hands it the
samples it works out the plateau test from them in floating point against the
threshold of the window (full or partial), and otherwise takes the test to
pass on every counted window whose valid terms are all STF terms. It takes a
peak at every evaluated aligned template window. Latencies are in cycles from the first STF sample unless
stated.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result (``unit-ofd``)
   * - ofd_detect_10db
     - 300 STFs at 10 dB SNR after 24 to 80 noise samples
     - 300 detected, 513 in every case
   * - ofd_detect_20db
     - 100 STFs at 20 dB SNR
     - 100 detected, 513
   * - ofd_at_restart
     - restart with the STF on the air, random phase, ``PEAKS`` = 2, budget 753
     - 100 of 100 within the budget, median 657, maximum 753
   * - ofd_at_restart_k1
     - the same with ``PEAKS`` = 1, budget 497
     - 99 of 100 within the budget, median 497, maximum 673
   * - ofd_aligned_restart
     - restart at the template phase (window ending at sample 15 aligned),
       20 dB SNR, ``PEAKS`` = 2
     - 100 of 100 detected at 513 (sample 31)
   * - ofd_from_reset
     - the same from reset with no flush, 20 trials
     - 20 of 20 detected at 513
   * - ofd_noise, ofd_noise_k1
     - 3.2 million cycles of noise at 600 and then 20 LSB rms, restart after
       every detect
     - 0 false detects with ``PEAKS`` = 2 and with 1
   * - ofd_dsss_reject
     - 100 DSSS bursts of 40 us at 10 dB SNR
     - 0 detects
   * - ofd_restart
     - restart, clear and ``enable`` low on a running STF
     - detect drops in the next cycle, re-detection 753 after the first
       post-restart sample, not before the earliest sample of the rule
   * - ofd_gain_down, ofd_gain_up
     - -12 and +9 dB fine write at STF sample 8, 64-cycle settle, leg samples
       inside the step span random, -20 dB error 64 cycles beyond it
     - 50 of 50 detected inside the STF, 769
   * - ofd_gain_down_mid, ofd_gain_up_mid
     - the same write at STF sample 24, budget from the rule on the samples of
       each trial
     - 50 of 50 detected within the budget, 769 to 865, median 769
   * - ofd_coarse_restart
     - -24 dB step one cycle after a restart at STF sample 8, every old-gain
       sample saturated
     - 50 of 50 detected, 865
   * - ofd_full_rate
     - 25,000 samples with random restarts
     - no assertion
   * - ofd_blank_plateau
     - STF cut after post-restart sample 20 (``PEAKS`` = 1), a fine write
       blanking samples 21 to 29 or 30, zero input after it
     - 0 of 50 detected
   * - ofd_blank_one_chain
     - restart at the template phase with the STF on the air (``PEAKS`` = 1),
       a fine write on chain 0 alone blanking its samples 10 to 18 or 19
     - 50 of 50 detected at the sample of the rule, 609 (sample 37). A quarter
       of the terms valid gives sample 36 and full windows give 54
   * - ofd_blank_plateau_chain
     - the same with the write and its blank on one active chain only (chain
       *p* mod 4 in trial *p*), the other chains taking new zero terms
     - 0 of 50 detected
   * - ofd_blank_refill
     - as ofd_blank_one_chain with ``PLATEAU`` = 14 and the write on every
       chain, blanking samples 36 to 44 or 45 after a run of 5 (samples 31 to
       35)
     - 50 of 50 detected at the sample of the rule, 63 (1025 cycles), the
       windows half valid again from sample 52 or 53. A quarter of the terms
       valid gives sample 45 or 46 and full windows give 68 or 69
   * - ofd_partial_raised
     - restart, ``PLATEAU`` = 1, ``PEAKS`` = 1, ``XTHRESH`` = 0, chains of
       constant magnitude with sign flips on terms 16 and 24, 8 trials
     - detected at sample 31 as the rule gives. The partial windows of
       samples 23 to 30 hold 79 to 144 (of 256), passing ``THRESH`` (64) and
       failing *T* (160)
   * - ofd_partial_pass
     - the same without flips
     - detected at sample 23 as the rule gives, the correlation at 256
   * - ofd_detect_10db_one, ofd_noise_one, ofd_dsss_reject_one
     - the 10 dB, noise (``PEAKS`` = 1) and DSSS tests with ``CHAIN_MASK`` 0x1
     - 300 of 300 detected (median 545, maximum 593), 0 false detects (22 with
       ``THRESH_ONE`` at 64) and 0 DSSS detects

Detection at sample *s* reads *s* x 16 + 17 cycles (513 at sample 31, 769 at
47). With the write at STF sample 24 the blank covers STF samples 22 to 30,
so the aligned template window ending at sample 31 holds too many tainted
samples and the hit comes at sample 47. The run has reached 8 by then in most
trials, and otherwise goes on at the raised threshold and reaches 8 by sample
53.
