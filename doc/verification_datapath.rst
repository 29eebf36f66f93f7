Verification of the datapath
============================

The datapath units (``gdf_adc``, ``gdf_chz``, ``gdf_pwr``) are checked against
a C++ reference model written from the interface specification and the design
notes, without reference to the RTL (``dv/model/gdf_model.h`` with
``gdf_model_adc.cpp``, ``_chz.cpp``, ``_tree.cpp`` and ``_pwr.cpp``). It is
stepped one cycle at a time with the port values of the unit, and the
top-level testbench links it as well.

Expected values
---------------

- ``gdf_adc`` is modelled register by register from its notes.
- The data tree of ``gdf_chz`` is modelled in ADC time from the shipped
  coefficients (``dv/tests/cases/chz_coef.json``) and the tree notes. The
  measurement legs come from an integer model of the bank with the prototype
  of ``dv/tests/cases/meas_coef.json`` and rotation and twiddle tables
  computed from their definitions, and loading fails if the shipped tables
  differ. The rotation takes the width of the sample's cycle and the leg
  mapping the width of the cycle the beat is valid in. A ``clear`` with
  sample *t* on the input makes every sample up to *t* read as zero for the
  beats valid after it.
- The output stage keeps the port histories of theta and ``enable`` by
  timestamp and walks the event cursor L - 2 behind ``ts_now``, as in the
  output stage notes.
- ``gdf_pwr`` is modelled per update from the power notes, with the log and
  log-add tables computed from their formulas. We read the block centre as
  ``ts_now`` - *L* - 8, midway between the two centre taps. ``long_full`` is
  decided in the ``long_valid`` cycle from ``enable``, the block count and the
  cycles since the long restart. A ``clear`` drops ``short_full`` of the
  updates still on their way to ``short_valid``, and those updates enter the
  emptied ``p20_old_dbm`` ring as not full. A leg sample counts in the short
  window once its oldest tap follows the restart (*E* = 225 cycles from the
  ADC port), the long ring is *K* = 10 blocks shorter than the window, and a
  block is visible to a history request from *m* + 14.
- The floating-point references are independent of the model. The filter
  script runs the quantized taps in double precision with NumPy, and the
  power testbench forms 10log10 of the mean power of the samples it drives.

Tests
-----

Each test prints every figure next to its target (the requirement figure) and
ends with one ``PASS`` or ``FAIL`` line. The measured column gives the last
run of each list, with the target in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - test (make target)
     - what it checks
     - measured (target)
   * - ``chz-bitexact-bw20``, ``-bw40``, ``-bw80``, ``-bw160`` (``unit-chz``)
     - every stream beat, ``ofdm_en``, ``dsss_en``, ``ovf_inc`` within one cycle and all eight measurement legs of four chains with their strobe, in every cycle from the clear of each segment, for every primary. Noise and tones with bursts, random theta, relocks early, on time and late, receptions of both kinds with aborts, soft stops, random ``tready`` and starvation over START and ``tlast`` beats, each of which must be moved by a drop at least once
     - 0 mismatches, 65,616 cycles at 160 MHz, all legs (0). Measurement-leg stamp latency 34 cycles on every width and leg (34, tree notes)
   * - ``chz-ovf-cycle`` (``unit-chz``)
     - ``ovf_inc`` exactly in the cycle after the write cycle of the dropped beat
     - pass
   * - ``chz-meas-latency`` (``unit-chz``)
     - measurement-leg delay from the ADC port, from the phase of tone pairs
     - 129.5 cycles (0.405 us) on every width and leg (0.6 us or less)
   * - ``chz-meas-stamp`` (``unit-chz``)
     - a bit-exact run at 160 MHz, primary 5, that also fails unless the measurement-leg stamp latency from the ADC port is that of the tree notes
     - 34 cycles (34)
   * - ``chz-filters-data`` (``unit-chz``, then ``dv/scripts/check_filters.py``)
     - data legs against the double-precision cascade: error, neighbour rejection and passband ripple, 28 legs over seven width and primary cases
     - error -66.16 to -66.48 dBc on ``w160``, -60.15 to -65.54 dBc on the 20 to 80 MHz legs, worst ``p80`` (-60 dBc or less). Neighbour rejection 52.20 dB at worst (45 dB or more). ``p20`` ripple over +/-9.53 MHz 2.02 dB p-p, channel-edge primary at 160 MHz (none given)
   * - ``chz-filters-meas`` (same)
     - measurement legs on every width and leg of the channel: rejection of every other subchannel and of filled slots outside the channel, stamp latency, delay, error against the double-precision bank, and power readings
     - rejection 44.50 dB from other subchannels, 44.43 dB from filled slots outside the channel (35 dB or more). Error -68.33 dBc on the tone sets at -15 dBFS, -61.53 dBc on L-STF noise at -15 dBFS shared by the legs at 160 MHz, each leg at -24 dBFS (-60 dBc or less). Reading against the leg gain of 8 +0.04, +0.00, -0.44 and -0.47 dB for L-STF, legacy, HE-STF and a filled HE subchannel on every width and leg, within 0.001 dB of the bank (0.02 dB from the bank). Stamp latency 34 cycles and delay 129.5 cycles on every width and leg
   * - ``chz_tree`` (``unit-chz_tree``)
     - bank legs against the double-precision bank, tone gain and rejection on every width and primary, every beat against the integer model across clears, width changes and output saturation, and a clear against a zero-history input
     - error -79.1 dB of a full-scale tone at worst, -84.4 dB after the clear (-60 dB or less). Tone gain (+2.5 MHz) within 0.003 dB of 8 x the tone, rejection in every other leg 41.86 dB at worst (35 dB or more). 0 of 799 beats differ from the integer model, 16 inside the clear reach and 1 saturated (0)
   * - ``chz_stage_a``, ``chz_stage_a_seed2`` (``unit-chz_stage_a``)
     - data stage A on constant multipliers against the time-shared stage with the same coefficients, every cycle of 40,000 cycles of noise, full-scale and square-wave input
     - pass
   * - ``adc-bitexact`` (``unit-adc_model``)
     - every output of ``gdf_adc`` for 400,000 cycles with DC offsets, every ``DC_SHIFT``, freeze, restores, settles with the DC acquisition on and off and ``DC_ACQ_LEN`` 0 to 15 in half of the phases, invalid cycles, clips, clip windows and clears, phases under ``gain_hold`` with a small input, pulse counts, the settled DC residual, at least 20 DC loads, 10,000 samples held by ``gain_hold`` and 20 held stretches of 64 samples within 32 LSB of their first
     - 0 mismatches (0). DC residual -0.01 LSB at ``DC_SHIFT`` 8 after eight time constants (1 LSB or less). 44,232 held samples and 447 held stretches
   * - ``pwr-random`` (``unit-pwr_model``)
     - every short update (``loss_dbm`` among its outputs), long block and history request against the model in the cycle of the power notes (*m* + 27, *m* + 37, *q* + 19 + *n*) and against the float estimate, with swaps, soft stops and gain writes at random phases. The loss power of every full chain window is also checked against *n* *S* - abs(*Y*)\ :sup:`2` of the driven primary samples, and a sum of 0 must read -2048
     - short 0 of 18,749, long 0 of 9,323, history 0 of 1,572 differ (0). Against float 0.134 dB per chain (0.25 dB), 0.243 dB combined short window and 0.234 dB combined long-window ED (0.5 dB), loss power 0.134 dB per chain and 0.257 dB combined
   * - ``pwr-gainstep`` (``unit-pwr_model``)
     - the same, and ED of a constant-envelope input across a 30 dB coarse step
     - short 0 of 3,749, long 0 of 1,870, history 0 of 334 differ (0). ED swing 0.00 dB (1 dB or less)
   * - ``pwr-change-timing`` (``unit-pwr_model``)
     - ``pwr-random`` with each ``clear`` at another offset from the updates and blocks (eight offsets), for results in flight across a configuration change
     - short 0 of 18,749, long 0 of 9,323, history 0 of 1,595 differ (0)
   * - ``pwr-winsweep`` (``unit-pwr_model``)
     - the same checks with a swap every 3,000 cycles that steps ``cfg_short_win`` and ``cfg_long_win`` together through 0 to 63
     - short 0 of 12,124, long 0 of 5,785, history 0 of 1,058 differ (0)
   * - ``pwr-rhophase`` (``unit-pwr_model``)
     - the same checks with a rho step of every chain, without a settle, *d* cycles after an update for *d* = 0 to 31 in turn, and the ``sub_dbm`` legs that differ for each *d*
     - short 0 of 4,374, long 0 of 2,182, history 0 of 389 differ (0)
   * - ``pwr-emptied`` (``unit-pwr_model``)
     - the same checks over 400,000 cycles with settles of 700 to 1,199 cycles that empty the ring, half of the writes INIT writes announced by ``gain_init``, writes inside a settle and stray ``gain_init`` pulses
     - short 0 of 24,999, long 0 of 12,428, history 0 of 2,149 differ (0). 667 blocks held, 24 full windows emptied with a step inside (at least 20 and 3)
   * - ``pwr-loss`` (``unit-pwr_model``)
     - ``pwr-random`` over 400,000 cycles with an offset on the primary leg of every chain, constant or of alternating sign to match ``cfg_bw`` and the other way round in a quarter of the segments, and no noise on the leg of a fifth of the chains. At least 1,000 chain windows whose loss power reads 10 dB or more under ``p20_dbfs`` and 100 with a loss sum of 0
     - short 0 of 24,999, long 0 of 12,428, history 0 of 2,145 differ (0). Loss power against float 0.133 dB per chain and 0.245 dB combined. 16,964 windows 10 dB or more under, 11,950 with a sum of 0, every one read as -2048
   * - ``pwr-loss-range`` (``unit-pwr_model``)
     - ``pwr-loss`` with every primary sample at -32768 - 32768j, and *W* = 32 and ``cfg_bw`` 1 to 3 after the first ``clear``, so a full window's loss sum is 2^41
     - fails, listed in the known issues: 21,461 of 24,999 short updates differ on ``loss_dbm`` alone (-2048 from the RTL), long and history 0 differ, loss power against float 0.010 dB per chain

Filter figures
~~~~~~~~~~~~~~

- **Error.** Four tones in the leg's occupied band at -15 dBFS in total
  (``TA``) go through the RTL and the double-precision cascade at theta 0. The
  error is the power of the difference over that of the reference, over every
  beat at least 1,400 cycles from the ends of the record.
- **Neighbour rejection.** Chain 0 carries noise over the leg's occupied band
  (+/-9.53, 19.06, 39.06 and 79.06 MHz by width), chains 1 and 2 noise of equal
  power and width one leg width below and above, cut at +/-160 MHz for
  ``w160``. The figure is the output power of chain 0 over that of chain 1
  or 2.
- **Measurement-leg rejection.** Chain 0 carries L-STF band noise
  (+/-7.5 MHz) on every subchannel of the channel, and each other chain noise
  over one 20 MHz slot (+/-9.53 MHz) at the power of one subchannel, with slot
  centres every 5 MHz from -150 to +150 MHz. The figure is the leg power of
  chain 0 over that of a slot, for every slot centred 20 MHz or more from the
  leg centre, with slots inside and outside the channel reported apart.
- **Stamp latency and delay.** The stamp latency is the lag at which the RTL
  leg matches the double-precision bank, and must be the 34 cycles of the
  tree notes. The delay adds the largest group delay of the prototype over
  the L-STF band. ``chz-meas-latency`` measures the delay on the RTL alone.
- **Double-precision bank.** The input mixed down by the leg centre, filtered
  with the quantized prototype (SciPy ``lfilter``) at a gain of 8 and taken at
  the beat timestamps.
- **Measurement-leg readings.** One leg at a time carries, on four chains, the
  L-STF tones, the HE-STF tones (+/-8.75 MHz), 52 legacy tones or a filled HE
  subchannel (245 tones over +/-9.53 MHz) at -15 dBFS, every tone a multiple
  of 320/4096 MHz. The reading is the leg power over 4096 cycles against the
  leg gain of 8 (64 x the power at the ADC). It has no target and must lie
  within 0.02 dB of the double-precision bank.
- **Ripple** is the peak-to-peak gain of the leg cascade over its occupied
  band. The specification gives no target, so it is printed only.

A per-chain power must lie within 0.25 dB of the float estimate (half a
0.25 dB step of final rounding, at most 0.01 dB from the 8-bit mantissa), and
a chain mean within 0.5 dB (one more rounding and the 1/16 dB log-add step).
ED across a coarse step is held to 1 dB, the margin the CCA reaction rule
assumes for a step that ends 1 dB past a threshold.

Results
-------

The figures were first measured on the RTL of commit 5337a89 (``dv/unit/chz``,
``dv/unit/chz_tree``) and 8f24f42 (``dv/unit/pwr_model``). We ran the lists of
``dv/unit/chz``, ``chz_tree``, ``pwr_model`` and ``adc_model`` again on the
RTL of commit 8b4ce31 (``python3 dv/scripts/run_tests.py``), and every test
passed with the figures of the table. The ``pwr_model`` and ``adc_model``
lists passed again with the figures of the table on the RTL of commits
22089a6 (``gdf_pwr`` with ``loss_dbm``) and a5caf5f (``gdf_adc`` without the
quiet runs). The chz
tests take 1 to 5 s each on one core, ``chz-meas-latency`` 21 s,
``chz-filters-data`` 30 s and ``chz-filters-meas`` 94 s, on a machine shared
with layout runs.

Weaknesses and questions
------------------------

- The bank error on L-STF noise shared by eight legs at 160 MHz (-24 dBFS in
  each leg) is -61.53 dBc, 1.5 dB inside the target. The roundings set a fixed
  floor, so a weaker leg signal reads a larger error. For full-band noise at
  -15 dBFS the 20 MHz legs carry 1/8 of the power and their error rises to
  about -53 dB of the leg power.
- Slots between the 5 MHz rejection scan points are covered only by the
  prototype stopband figure of the tree notes (41.3 dB from 10.47 MHz on).
- ``chz_tree`` drives output saturation on one beat of one leg only (a burst
  phased onto leg 1 at 20 MHz).
- A ``p20`` leg at the edge of a wider channel has its outer HE tones
  (9.53 MHz from its centre) in the transition band of stage A, B or C, which
  were sized for the wide occupied edges. The droop reaches 2 dB at 160 MHz.
- Updates whose ``meas_valid`` comes in the 26 cycles before a configuration
  change, and blocks whose second sample comes in the 36 cycles before it,
  have no defined dB values (power notes, Special cases). The testbench
  compares only their ``short_full``, ``short_fill`` and ``long_full`` and
  counts them in the log (21 in ``pwr-random``, 160 in ``pwr-winsweep``). A
  result whose valid pulse falls in the ``clear`` cycle itself keeps its
  values and is compared in full. A
  change is a ``clear`` with a different ``cfg_chain_mask``, ``cfg_primary``,
  ``cfg_short_win``, ``cfg_long_win`` or ``cfg_cal``. Nothing else is
  excluded, and ``enable`` edges are compared in full.
- History requests come 40 cycles after a block. ``pwr-random`` with
  ``+req_offset=13`` and ``14``, on both sides of the write in *m* + 13 (power
  notes, Relock history), passed by hand but is not in the list.
- ``long_full`` set and cleared in one cycle is not reached, because
  ``long_valid`` and the ``enable`` edges of the testbench fall on different
  phases of the 16-cycle period.
- ``streams_idle`` is not checked here, because the output stage notes give
  only a bound. ``gdf_pwr`` is not tested with ``enable`` low for long, nor
  with a history request abandoned by a new one.
- Verilator keeps the bits of a C++ value above a port's width, so the power
  testbench cuts ``cfg_short_win`` and ``cfg_long_win`` to six bits (a drawn
  ``LONG_WIN`` of 68 reaches the RTL and the model as 4).
