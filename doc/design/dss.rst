DSSS detector (gdf_dss)
=======================

``gdf_dss`` finds the 1 Mbps Barker-11 SYNC of an 802.11b preamble on the
measurement primary 20 MHz leg. Every active chain runs a 20-tap matched
filter of +/-1 taps and a differential product at the symbol lag of 20
samples, which removes both the DBPSK data and the carrier phase.
The magnitudes of the products are summed over active chains and accumulated
into 20 leaky bins, one per sample position in the 1 us symbol. ``detect``
rises when the strongest bin stands above the mean of the bins by
``DSSS.THRESH``/16 for ``DSSS.SYMS`` symbols in a row, with the peak moving by
at most one bin from symbol to symbol.

Each chain has its own engine (``gdf_dss_chain``) with one real 18 by 18 bit
multiplier, used in six cycles of every sample: twice to refer the I and Q of
the new sample to the gain reference and four times for the lag product. The
matched filter is updated in place by one adder per part. The bins, the peak
tracking and the decision are shared.

Notation
--------

Samples, active chains, *A*, ``>>>`` and ``>>`` are as in the OFDM detector
notes. *Ke* = max(``cfg_dss_syms``, 1).

Per-chain datapath
------------------

**Settle mask and gain reference.** The settle mask, with its clusters,
blank, old rho and fresh flag, the sample's gain, the clean run *run*
(saturating at 127) and the gain reference are those of the OFDM detector
(OFDM short-training detector, Per-chain input). Every sample *x* is referred
to the gain latched by the first clean sample after the restart, with the
same mantissa table and rounding, before it enters the filter, so the bins of
one restart stay on one scale across gain writes.

**Matched filter.** The 11 chips of 1/11 us are resampled to 20 taps by taking,
for tap *j* = 0..19, chip floor((2 *j* + 1) x 11 / 40) of the Barker sequence
+1 -1 +1 +1 -1 +1 +1 +1 -1 -1 -1. Chips 2 and 8 appear once and every other
chip twice. The taps *h*\ [0..19] are

  \+ \+ \- \- \+ \+ \+ \- \- \+ \+ \+ \+ \+ \+ \- \- \- \- \-

and the filter output is

  *y*\ [*n*] = sum over *j* = 0..19 of *h*\ [*j*] *x*\ [*n*-19+*j*]

in I and Q separately, 21-bit signed, over the referred samples. It is
truncated to *yt* = *y* >>> 3, 18-bit signed.

The engine updates the sum in place:

  *y*\ [*n*\ +1] - *y*\ [*n*] = *h*\ [19] *x*\ [*n*\ +1] - *h*\ [0] *x*\ [*n*-19]
  + sum over *j* = 0..18 of (*h*\ [*j*] - *h*\ [*j*\ +1]) *x*\ [*n*-18+*j*]

and *h*\ [*j*] - *h*\ [*j*\ +1] is non-zero (+2 or -2) only at the five sign
changes of the taps (*j* = 1, 3, 6, 8 and 14). An accumulator per part holds
*y*, and after every shift of the sample line it takes the new sample and then
the six terms that prepare the next sample, one term a cycle. The sums are
exact modulo 2^21, so the accumulator equals the tap sum over the line as long
as every shift is followed by all seven steps, which the shift itself starts
and which run through a flush.

**Differential product.** *z*\ [*n*] = *yt*\ [*n*] conj(*yt*\ [*n*-20]), I and Q
37-bit signed. Its magnitude is the cheap estimate

  *m* = max(abs(*zI*), abs(*zQ*)) + (min(abs(*zI*), abs(*zQ*)) >> 1)

36-bit unsigned, which reads between 1 and 1.118 times abs(*z*).

**Validity.** *z*\ [*n*] is valid when *run* >= 40 after sample *n*, so that
*x*\ [*n*-39..*n*] are all clean and post-restart.

Bins and symbols
----------------

The bin index *b* counts samples modulo 20 from the restart (the first
post-restart sample has *b* = 0). A *visit* to bin *b* happens at every
sample. It is *valid* when *A* > 0 and *z* is valid on every active chain.
With *mt* the sum of *m* over active chains (38 bits), a valid visit updates

  *Q*\ [*b*] = *Q*\ [*b*] - (*Q*\ [*b*] >> 2) + *mt*

(40-bit unsigned, no overflow since the steady state is 4 *mt*). An invalid
visit leaves the bin unchanged. Bins are 0 after a restart.

A symbol is the 20 visits with *b* = 0 to 19. Over those visits we keep the
running sum *S* of the bin values after the visit (45-bit), and the peak *Pk*
and its index *I*: the first visit of the symbol sets them, and a later visit
replaces them when its value is strictly greater. So *Pk* is the largest bin
and *I* the lowest index holding it. A symbol is *evaluated* when all 20 of its
visits were valid. At the visit with *b* = 19 of an evaluated symbol:

- the symbol *passes* when 320 *Pk* >= ``cfg_dss_thresh`` x *S* and *S* > 0
  (that is *Pk* >= THRESH/16 x *S*/20);
- the peak is *stable* when the circular distance between *I* and the peak
  index of the previous passing symbol is at most 1 (indices 19 and 0 are
  adjacent).

The symbol run *N* (4 bits, saturating at 15) becomes *N* + 1 for a passing
symbol that is stable with *N* > 0, 1 for a passing symbol otherwise, and 0
for a failing symbol. A passing symbol records *I* as the previous peak index.
A symbol that is not evaluated leaves *N* and the previous index unchanged.
``detect`` is set when *N* >= *Ke*.

After a restart the first two symbols cannot be evaluated (the first valid *z*
is at sample 39), so the earliest detection with *K* = 4 is at the end of
symbol 5, 6 us after the first clean sample.

Restart, clear, enable and settling
-----------------------------------

``restart``, ``clear`` and ``enable`` low clear, in the next cycle, the
clean runs, the gain references, the bins, the symbol state and ``detect``,
and drop any sample in flight. A sample whose ``meas_valid`` falls in such a
cycle is discarded. The sample line, the filter accumulator and the lag line
keep their contents, which no valid product reads.

A gain write during a SYNC blanks the bins for the visits whose products
touch a tainted sample and freezes the symbol run over the affected symbols.
A 64-cycle settle taints at most 10 samples, so at most 49 visits in a row
are invalid and at most four symbols are not evaluated.

Timing
------

The schedule from the ``meas_valid`` cycle (cycle 0):

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 1 to 3
     - mantissa look-up, then I and Q scaled by the multiplier
   * - 4, 5
     - referred sample into the sample line, *y* of I and then of Q final
   * - 5 to 9
     - four real parts of the lag product (*zI* final in 7, *zQ* in 9), *yt* into the lag line in 8
   * - 6 to 11
     - filter steps for the next sample, magnitude final in 11
   * - 12 to 15
     - chain sum, bin write, running peak and sum, threshold products (one 4 by 40 bit multiplier, the low nibble of ``THRESH`` in 14 and the high nibble in 15)
   * - 16
     - *N* and ``detect`` update, so ``detect`` rises in cycle 17

Each cycle number is the end of the cycle in which the value is registered.
The bins form a ring that rotates by one place at every visit, so the bin of
the visit is always read and written in the same place. A flush zeroes the
ring with the bin index.

A bound checker asserts that ``meas_valid`` never arrives within 15 cycles of
the previous one. A second one (``gdf_dss_chain_sva``) asserts that a line shift never comes before the seven steps of the
previous one have ended, that the accumulator equals the sum of taps 0 to 18
over the line in every cycle between the steps, and that *yt* of I and Q
equals the full tap sum over the line after every sample. It is built into
``unit-dss``, ``unit-dss_exact`` and the top-level testbench.

Defaults
--------

``THRESH`` = 48 (3.0) and ``SYMS`` = 4. The settle mask counter runs every
cycle and is cleared only by reset.

Verification
------------

``make -f dv/unit/dss/unit.mk ROOT=$PWD unit-dss`` builds a Verilator
testbench (``dv/unit/dss/tb_dss.cpp``) with the bound checker and the same C++
stimulus as the OFDM detector (11 Mchip/s Barker DBPSK sampled at 20 Msps with
a random chip phase, CFO up to 60 kHz, four chains with gains spread over
12 dB). Every test runs four chains at one sample per 16 cycles.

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
