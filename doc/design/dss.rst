DSSS detector (gdf_dss)
=======================

``gdf_dss`` finds the 1 Mbps Barker-11 SYNC of an 802.11b preamble on the
measurement primary 20 MHz leg. Every active chain runs a 20-tap +/-1 matched
filter and a differential product at the symbol lag of 20 samples, which
removes the DBPSK data and the carrier phase. The product magnitudes, summed
over active chains, feed 20 leaky bins, one per sample position of the 1 us
symbol. ``detect`` rises when the strongest bin stands above the bin mean by
``DSSS.THRESH``/16 (48, 3.0 at reset) for ``DSSS.SYMS`` (4) symbols in a row,
with the peak moving by at most one bin between symbols.

Each chain engine (``gdf_dss_chain``) has one real 18 by 18 bit multiplier,
used in six cycles of a sample (I and Q gain referral, four lag product
parts), and updates the filter in place with one adder per part. The bins,
peak tracking and decision are shared.

Notation
--------

Samples, active chains, *A*, ``>>>`` and ``>>`` are as in the OFDM detector
notes. *Ke* = max(``cfg_dss_syms``, 1).

Per-chain datapath
------------------

**Settle mask and gain reference.** The settle mask (clusters, blank, old rho,
fresh flag, sample gain) and the gain reference with its mantissa table and
rounding are those of the OFDM detector (OFDM short-training detector,
Per-chain input). Every sample *x* is referred to the gain of the first clean
sample after the restart before it enters the filter. The clean run *run*
counts clean post-restart samples in a row, saturating at 127.

**Matched filter.** Tap *j* = 0..19 is chip floor((2\ *j* + 1) x 11 / 40) of
the Barker sequence +1 -1 +1 +1 -1 +1 +1 +1 -1 -1 -1, so the taps
*h*\ [0..19] are

  \+ \+ \- \- \+ \+ \+ \- \- \+ \+ \+ \+ \+ \+ \- \- \- \- \-

and *y*\ [*n*] = sum over *j* of *h*\ [*j*] *x*\ [*n*-19+*j*] in I and Q
(21-bit signed), truncated to *yt* = *y* >>> 3 (18-bit signed). The
accumulator of each part is updated in place by

  *y*\ [*n*\ +1] - *y*\ [*n*] = *h*\ [19] *x*\ [*n*\ +1] - *h*\ [0] *x*\ [*n*-19]
  + sum over *j* = 0..18 of (*h*\ [*j*] - *h*\ [*j*\ +1]) *x*\ [*n*-18+*j*]

whose middle terms are +/-2 at the five sign changes (*j* = 1, 3, 6, 8, 14).
Every line shift starts seven steps, one a cycle, which run through a flush:
the new sample, then the six terms that prepare the next sample. The sums are
exact modulo 2^21.

**Differential product.** *z*\ [*n*] = *yt*\ [*n*] conj(*yt*\ [*n*-20]) (37-bit
signed I and Q) with the magnitude *m* = max(abs(*zI*), abs(*zQ*)) +
(min(abs(*zI*), abs(*zQ*)) >> 1) (36-bit unsigned, 1 to 1.118 times
abs(*z*)). *z*\ [*n*] is valid when *run* >= 40 after sample *n*.

Bins and symbols
----------------

The bin index *b* counts samples modulo 20 from the restart (0 first). The
visit of bin *b* is valid when *A* > 0 and *z* is valid on every active chain,
and then updates

  *Q*\ [*b*] = *Q*\ [*b*] - (*Q*\ [*b*] >> 2) + *mt*

with *mt* the 38-bit sum of *m* over active chains (40-bit bins, no
overflow). An invalid visit leaves the bin, and bins are 0 after a restart.

A symbol is the 20 visits *b* = 0 to 19. Over it we keep the 45-bit sum *S* of
the bin values after each visit and the peak *Pk* with its index *I* (the
first visit sets them, a strictly greater value replaces them). A symbol is
evaluated when all 20 visits were valid, and at its visit *b* = 19:

- it *passes* when 320 *Pk* >= ``cfg_dss_thresh`` x *S* and *S* > 0;
- its peak is *stable* when *I* is within circular distance 1 (19 and 0
  adjacent) of the peak index of the previous passing symbol.

The run *N* (4 bits, saturating at 15) becomes *N* + 1 for a passing stable
symbol with *N* > 0, 1 for another passing symbol and 0 for a failing one. A
passing symbol records *I* as the previous peak index, and a symbol not
evaluated leaves *N* and that index. ``detect`` is set when *N* >= *Ke*. The
first valid *z* is at sample 39, so the earliest detection with *K* = 4 is at
the end of symbol 5, 6 us after the first clean sample.

Restart, clear, enable and settling
-----------------------------------

``restart``, ``clear`` and ``enable`` low clear in the next cycle the clean
runs, gain references, bins, symbol state and ``detect``, and drop any sample
in flight, including one whose ``meas_valid`` falls in such a cycle. The
sample line, filter accumulator and lag line keep their contents, which no
valid product reads. A 64-cycle settle taints at most 10 samples, so at most 49
visits in a row are invalid and at most four symbols are not evaluated, over
which the run is frozen.

Timing
------

Cycle numbers count from the ``meas_valid`` cycle (0) and give the end of the
cycle in which a value is registered.

.. csv-table::
   :header-rows: 1

   cycle,step
   1 to 3,"mantissa look-up, then I and Q scaled by the multiplier"
   "4, 5","referred sample into the sample line, *y* of I and then of Q final"
   5 to 9,"four real parts of the lag product (*zI* final in 7, *zQ* in 9), *yt* into the lag line in 8"
   6 to 11,"filter steps for the next sample, magnitude final in 11"
   12 to 15,"chain sum, bin write, running peak and sum, threshold products (one 4 by 40 bit multiplier, the low nibble of ``THRESH`` in 14 and the high nibble in 15)"
   16,"*N* and ``detect`` update, so ``detect`` rises in cycle 17"

The bins form a ring that rotates by one place at every visit, and a flush
zeroes it with the bin index. A bound checker asserts that ``meas_valid`` never
comes within 15 cycles of the previous one. ``gdf_dss_chain_sva``, built into
``unit-dss``, ``unit-dss_exact`` and the top-level testbench, asserts that a
line shift never comes before the seven steps of the previous one have ended,
that the accumulator equals the sum of taps 0 to 18 over the line in every
cycle between the steps, and that *yt* equals the full tap sum after every
sample.

Verification
------------

``make -f dv/unit/dss/unit.mk ROOT=$PWD unit-dss`` builds a Verilator testbench
(``dv/unit/dss/tb_dss.cpp``) with the bound checker and the C++ stimulus of
the OFDM detector (11 Mchip/s Barker DBPSK at 20 Msps with a random chip phase,
CFO up to 60 kHz, four chains with gains spread over 12 dB). Every test runs
four chains at one sample per 16 cycles.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result (``unit-dss``)
   * - dss_detect_10db
     - 200 SYNCs at 10 dB SNR after 10 to 60 noise samples
     - 200 detected, 3.05 to 5.90 us from the SYNC start, median 4.65 us
   * - dss_noise
     - 3.2 million cycles of noise at 600 and then 20 LSB rms
     - 0 false detects
   * - dss_ofdm_reject
     - 100 OFDM packets (STF and 20 symbols) at 10 dB SNR
     - 0 detects
   * - dss_restart
     - restart, ``enable`` low and clear on a running SYNC
     - re-detection 6.00 us after the first post-restart sample
   * - dss_gain_down, dss_gain_up
     - -12 and +9 dB gain write 3 us into the SYNC, 64-cycle settle, leg
       samples inside the step span random, -20 dB error 64 cycles beyond it,
       each trial also run without the write
     - 30 of 30 detected, 9.00 us from the SYNC start, 4.00 us later than
       without the write against the four-symbol allowance
   * - dss_gain_cut20, dss_gain_cut30
     - -20 and -30 dB write 1 us into the SYNC after 5 us of noise, the bins
       holding noise taken at the old gain
     - 30 of 30 detected, 3.00 to 4.00 us later than without the write
       against the four-symbol allowance
   * - dss_full_rate
     - 25,000 samples with random restarts
     - no assertion
