Verification of the datapath
============================

The datapath (``gdf_adc``, ``gdf_chz`` and ``gdf_pwr``) is checked against a
C++ reference model written from the interface specification and the design
notes of the three units, without reference to their RTL. The model lives in
``dv/model`` (``gdf_model.h`` with ``gdf_model_adc.cpp``,
``gdf_model_chz.cpp``, ``gdf_model_tree.cpp`` and ``gdf_model_pwr.cpp``). It
is driven one cycle at a time with the same port values as the unit and gives
the outputs of that cycle, so the top-level testbench can link it as well.

Expected values
---------------

- ``gdf_adc`` is modelled register by register from the ADC conditioning note.
- ``gdf_chz`` is modelled in ADC time. The data tree computes every leg sample
  from the shipped integer coefficients (``dv/tests/cases/chz_coef.json``)
  with the rotations, rounding and saturation of the tree note, including the
  second rounding of the stage A sum that gives the ``w160`` word two bits
  below the ADC LSB. The measurement legs come from an integer model of the
  filter bank written from the bank arithmetic of the tree note: the
  half-subchannel rotation, the 16 branch sums, the 4 x 4 DFT with its rounded
  twiddle step, the output rounding and saturation and the bin of each leg.
  The prototype is read from ``dv/tests/cases/meas_coef.json``, while the
  rotation and twiddle tables are computed from their definitions, and loading
  fails if the shipped tables differ from them. A beat is formed from the
  rotated samples kept by timestamp, so the rotation takes the width of the
  sample's cycle and the leg mapping the width of the cycle the beat is valid
  in. A ``clear`` with sample *t* on the input makes every sample up to *t*
  read as zero for the beats valid after it, and leaves earlier beats alone.
  The output stage keeps
  the port histories of theta and ``enable`` by timestamp, applies the relock
  register, walks the event cursor L - 2 behind ``ts_now`` and fills a 16-beat
  FIFO per stream, as the output stage note describes.
- ``gdf_pwr`` is modelled per update from the power note: window sums, the log
  converter and log-add tables computed from their formulas, the deferred
  rho and ``CAL`` capture of the combiner, the long-window pseudo-floats and
  the relock history. We read the block centre of the note as ``ts_now`` - *L*
  - 8, midway between the two centre taps. ``long_full`` is decided in the
  ``long_valid`` cycle from ``enable``, the block count and the cycles since
  the long restart. A ``clear`` drops ``short_full`` of the updates still on
  their way to ``short_valid``, and those updates enter the emptied
  ``p20_old_dbm`` ring as not full. A leg sample counts in the short window
  once its oldest tap follows the restart (*E* = 225 cycles from the ADC
  port), and the long ring is *K* = 10 blocks shorter than the window. A block
  is visible to a history request from *m* + 14.
- The floating-point references are independent of the model. The filter
  script runs the quantized taps in double precision with NumPy, and the power
  testbench forms 10log10 of the mean sample power of the very samples it
  drives.

Tests
-----

The targets below are the requirement figures. Each test prints every figure
next to its target and ends with one ``PASS`` or ``FAIL`` line.

.. list-table::
   :header-rows: 1

   * - test (make target)
     - what it checks
   * - ``chz-bitexact-bw20``, ``-bw40``, ``-bw80``, ``-bw160`` (``unit-chz``)
     - every stream beat (``tvalid``, ``tdata``, ``tuser``, ``tlast``),
       ``ofdm_en``, ``dsss_en``, ``ovf_inc`` within one cycle, and all eight
       measurement legs of four chains with their strobe, in every cycle from
       the clear cycle of each segment on, for every primary of the width. Random noise and tones with bursts, random
       theta, relocks early, on time and late, receptions of both kinds with
       aborts, a soft stop in every other segment, random ``tready`` and
       directed starvation over START and ``tlast`` beats. The test fails unless
       a START and a ``tlast`` were each moved by a drop at least once.
   * - ``chz-ovf-cycle`` (``unit-chz``)
     - ``ovf_inc`` exactly in the cycle after the write cycle of the dropped beat, as the output stage notes give it
   * - ``chz-meas-latency`` (``unit-chz``)
     - measurement-leg delay from the ADC port against 0.6 us
   * - ``chz-filters-data`` (``unit-chz``, then ``dv/scripts/check_filters.py``)
     - data legs against the double-precision cascade: error, neighbour
       rejection and passband ripple, 28 legs over seven width and primary cases
   * - ``chz-filters-meas`` (same)
     - measurement legs on every width and leg of the channel: rejection of
       every other subchannel and of filled slots outside the channel, stamp
       latency, delay, error against the double-precision bank and power
       readings
   * - ``chz_tree`` (``unit-chz_tree``)
     - bank legs against the double-precision bank and tone gain and
       rejection on every width and primary, every beat against the integer
       model across clears, width changes and output saturation, and the
       clear against a zero-history input
   * - ``chz_stage_a``, ``chz_stage_a_seed2`` (``unit-chz_stage_a``)
     - both words and the strobe of data stage A on constant multipliers
       against the time-shared stage with the same coefficients, in every
       cycle, 40,000 cycles of noise, full-scale and square-wave input
   * - ``adc-bitexact`` (``unit-adc_model``)
     - every output of ``gdf_adc`` for 400,000 cycles with DC offsets, every
       ``DC_SHIFT``, freeze, restores, settles with the DC acquisition on and
       off, invalid cycles, clips, clip windows and clears; pulse counts, the
       settled DC residual and at least 20 DC loads
   * - ``pwr-random`` (``unit-pwr_model``)
     - every short update, long block and history request against the model,
       each in the cycle the power note gives it (*m* + 27, *m* + 37 and
       *q* + 19 + *n*), and the float estimate, with swaps, soft stops and gain
       writes at random phases
   * - ``pwr-gainstep`` (``unit-pwr_model``)
     - the same, and ED of a constant-envelope input across a 30 dB coarse step
   * - ``pwr-change-timing`` (``unit-pwr_model``)
     - ``pwr-random`` with each ``clear`` at another offset from the updates and
       blocks, for the flags of results in flight across a configuration change
   * - ``pwr-winsweep`` (``unit-pwr_model``)
     - the same checks with a swap every 3,000 cycles that steps
       ``cfg_short_win`` and ``cfg_long_win`` together through 0 to 63
   * - ``pwr-rhophase`` (``unit-pwr_model``)
     - the same checks with a rho step of every chain, without a settle, *d*
       cycles after an update for *d* = 0 to 31 in turn, and the ``sub_dbm``
       legs that differ for each *d*

Filter figures are measured as follows:

- **Error.** Four tones inside the leg's occupied band at -15 dBFS in total
  (the ADC target ``TA``) go through the RTL and through the double-precision
  cascade, theta 0 (the leg offsets apply). The error is the power of the
  difference over the power of the reference, over every beat at least 1,400
  cycles away from the ends of the record.
- **Neighbour rejection.** Chain 0 carries band-limited noise over the leg's
  occupied band (+/-9.53, 19.06, 39.06 and 79.06 MHz by width), chains 1 and 2
  noise of equal power and width centred one leg width below and above. The
  figure is the output power of chain 0 over that of chain 1 or 2. The
  neighbours of ``w160`` lie at the band edge and are cut at +/-160 MHz.
- **Measurement legs.** Chain 0 carries L-STF band noise (+/-7.5 MHz) on every
  subchannel of the channel. The other chains each carry noise over the
  occupied band (+/-9.53 MHz) of one 20 MHz slot, at the power of one wanted
  subchannel, with slot centres every 5 MHz from -150 to +150 MHz so that
  every slot lies inside +/-160 MHz. The rejection is the leg power of chain 0
  over that of the slot, for every slot centred 20 MHz or more from the leg
  centre (its nearest edge at 10.47 MHz or more). The slots on other
  subchannels of the channel and all others, outside the channel, are
  reported apart. The stamp latency is the lag at which the RTL leg matches
  the double-precision bank, and it must be the 34 cycles of the tree note.
  The delay is that lag plus the largest group delay of the prototype over
  the L-STF band. ``chz-meas-latency`` measures the delay on the RTL alone
  from the phase of tone pairs.
- **Double-precision bank.** The reference leg mixes the 12-bit input down by
  the leg centre, filters it with the quantized prototype in double
  precision (SciPy ``lfilter``) at a gain of 8 and takes the beat timestamps.
  The error is the power of the difference over the power of the reference,
  on the wanted noise of the rejection runs and on the tone sets below.
- **Measurement-leg readings.** One leg at a time carries, on four chains, the
  L-STF tones, the HE-STF tones (+/-8.75 MHz), 52 legacy tones and a filled
  HE subchannel (245 tones over +/-9.53 MHz), every tone a multiple of
  320/4096 MHz, at -15 dBFS. The reading is the leg power over a 4096-cycle
  window against the leg gain of 8, that is 64 x the power at the ADC. It has
  no target and is printed. It must lie within 0.02 dB of the double-precision
  bank, which covers the rounding in the bank.
- **Ripple** is the peak-to-peak gain of the leg cascade over its occupied band.
  The specification has no ripple target, so it is printed only.

Power tolerances come from the log converter: the final rounding is half a
0.25 dB step and the 8-bit mantissa adds at most 0.01 dB, so a per-chain value
must lie within 0.25 dB of the float estimate. A chain mean adds one more
rounding and the log-add index step of 1/16 dB, so it must lie within 0.5 dB.
ED steadiness across a coarse step is held to 1 dB, the margin the CCA
reaction rule assumes for a step that ends 1 dB past a threshold.

Results
-------

From the last run of the lists in ``dv/unit/chz`` and ``dv/unit/chz_tree`` on
the filter bank (RTL at commit 5337a89) and of ``dv/unit/pwr_model`` on the
power unit of commit 8f24f42 (output centre ``GDF_MEAS_LAT`` = 130, fill from
the oldest tap). The ``gdf_adc`` rows are from the last run of
``dv/unit/adc_model``, whose unit and model did not change with the bank:

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
     - test
   * - stream beats and measurement legs against the model
     - 0 mismatches (65,616 cycles at 160 MHz, all legs)
     - 0
     - ``chz-bitexact-*``
   * - data-leg error, ``w160``
     - -66.16 to -66.48 dBc
     - -60 dBc or less
     - ``chz-filters-data``
   * - data-leg error, 20 to 80 MHz legs (worst ``p80``)
     - -60.15 to -65.54 dBc
     - -60 dBc or less
     - ``chz-filters-data``
   * - data-leg neighbour rejection, worst
     - 52.20 dB
     - 45 dB or more
     - ``chz-filters-data``
   * - ``p20`` ripple over +/-9.53 MHz, channel-edge primary at 160 MHz
     - 2.02 dB p-p
     - none given
     - ``chz-filters-data``
   * - measurement-leg rejection by power, worst, other subchannels of the
       channel / filled 20 MHz slots outside the channel
     - 44.50 dB / 44.43 dB
     - 35 dB or more
     - ``chz-filters-meas``
   * - measurement-leg power reading against the leg gain of 8, L-STF /
       legacy / HE-STF / filled HE subchannel
     - +0.04 / +0.00 / -0.44 / -0.47 dB on every width and leg, within
       0.001 dB of the double-precision bank
     - none given, 0.02 dB from the bank
     - ``chz-filters-meas``
   * - measurement-leg error against the double-precision bank, tone sets at
       -15 dBFS / L-STF noise at -15 dBFS shared by the legs of the channel
     - -68.33 dBc / -61.53 dBc (160 MHz, each leg at -24 dBFS)
     - -60 dBc or less
     - ``chz-filters-meas``
   * - measurement-leg error against the double-precision bank, relative to a
       full-scale tone of the leg
     - -79.1 dB at worst on every width and primary, -84.4 dB after a clear
       against the zero-history input
     - -60 dB or less
     - ``chz_tree``
   * - measurement-leg tone gain against 8 x the tone (+2.5 MHz) / rejection of
       that tone in every other leg of the channel
     - within 0.003 dB / 41.86 dB at worst
     - none given / 35 dB or more
     - ``chz_tree``
   * - measurement legs against the integer bank model across clears, width
       changes at a clear and output saturation
     - 0 of 799 beats differ (16 beats inside the clear reach, 1 saturated)
     - 0
     - ``chz_tree``
   * - measurement-leg stamp latency, ADC port to the beat timestamp
     - 34 cycles on every width and leg
     - 34 cycles (tree note)
     - ``chz-filters-meas``, ``chz-bitexact-*``
   * - measurement-leg delay from the ADC port
     - 129.5 cycles (0.405 us) on every width and leg, by the RTL and by the
       prototype group delay
     - 0.6 us or less
     - ``chz-meas-latency``, ``chz-filters-meas``
   * - ``gdf_adc`` outputs against the model
     - 0 mismatches (400,000 cycles)
     - 0
     - ``adc-bitexact``
   * - DC residual, ``DC_SHIFT`` 8, after eight time constants
     - -0.02 LSB
     - 1 LSB or less
     - ``adc-bitexact``
   * - per-chain short-window power against float
     - 0.134 dB
     - 0.25 dB or less
     - ``pwr-random``
   * - combined short-window power against float
     - 0.243 dB
     - 0.5 dB or less
     - ``pwr-random``
   * - combined long-window ED against float
     - 0.234 dB
     - 0.5 dB or less
     - ``pwr-random``
   * - ED swing across a 30 dB coarse step (RTL)
     - 0.00 dB
     - 1 dB or less
     - ``pwr-gainstep``
   * - ``gdf_pwr`` outputs against the model
     - short 0 of 18,749, long 0 of 9,323, history 0 of 1,572 differ
     - 0
     - ``pwr-random``
   * - ``gdf_pwr`` outputs against the model
     - short 0 of 3,749, long 0 of 1,870, history 0 of 334 differ
     - 0
     - ``pwr-gainstep``
   * - ``gdf_pwr`` outputs against the model, clears at eight offsets from the
       updates
     - short 0 of 18,749, long 0 of 9,323, history 0 of 1,595 differ
     - 0
     - ``pwr-change-timing``
   * - ``gdf_pwr`` outputs against the model, rho steps at every offset
     - short 0 of 4,374, long 0 of 2,182, history 0 of 389 differ
     - 0
     - ``pwr-rhophase``
   * - ``gdf_pwr`` outputs against the model, window sweep
     - short 0 of 12,124, long 0 of 5,785, history 0 of 1,058 differ
     - 0
     - ``pwr-winsweep``

The chz tests take about 25 s of simulation, 61 s for ``chz-filters-data``
and 120 to 225 s for ``chz-filters-meas`` (about 160 captures of 8,192
cycles) on one core each, depending on the load of the machine.

Open mismatches
---------------

None of the tests of these lists fails at present.

Weaknesses and questions
------------------------

- The bank error on L-STF noise shared by eight legs at 160 MHz (-24 dBFS in
  each leg) is -61.53 dBc, 1.5 dB inside the target. The rotation and output
  roundings set a fixed floor, so a weaker leg signal reads a larger error.
- The rejection scan places slot centres every 5 MHz. Slots between the scan
  points are not measured, and the prototype stopband figure of the tree note
  (41.3 dB from 10.47 MHz on) is what covers them.
- ``chz_tree`` reaches output saturation on one leg of one beat (a burst
  phased onto leg 1 at 20 MHz). Saturation of the other bins is not driven.
- A ``p20`` leg on a subchannel at the edge of a wider channel has its outer
  HE tones (9.53 MHz from its centre) in the transition band of stage A, B or C,
  which were sized for the wide occupied edges. The droop reaches 2 dB at 160 MHz.
- For full-band noise at -15 dBFS the 20 MHz legs carry only 1/8 of the power,
  and their error rises to about -53 dB of the leg power.
- Updates whose ``meas_valid`` comes in the 27 cycles before a configuration
  change and blocks whose second sample comes in the 37 cycles before it have
  no defined dB values (Special cases, Configuration change). The power
  testbench does not compare their dB values, ``p20_old_dbm`` included, and
  compares their ``short_full``, ``short_fill`` and ``long_full``. A change is
  a ``clear`` with a different ``cfg_chain_mask``, ``cfg_primary``,
  ``cfg_short_win``, ``cfg_long_win`` or ``cfg_cal``. Nothing else is excluded,
  and ``enable`` edges are compared in full. Such results are counted in the
  log (21 in ``pwr-random``, 160 in ``pwr-winsweep``).
- The testbench places each history request 40 cycles after a block. Runs of
  ``pwr-random`` by hand with ``+req_offset=13`` and ``+req_offset=14`` put
  the requests on both sides of the write in *m* + 13 (Relock history) and
  pass, but they are not in the test list.
- ``long_full`` set and cleared in the same cycle (``enable`` low in the cycle
  before a ``long_valid`` and high in it) is not reached, because
  ``long_valid`` and the ``enable`` edges of the testbench fall on different
  phases of the 16-cycle period.
- The output stage note asks for relock pulses at least L apart. For a relock
  time after the pulse, the window stays open until the cursor passes it, so
  the testbench spaces pulses L after the later of the two times.
- ``streams_idle`` is not checked, because the note gives only a bound.
- ``gdf_pwr`` is not tested with ``enable`` low for long, nor with a history
  request abandoned by a new one.
- Verilator keeps the bits of a C++ value above a port's width, so the power
  testbench cuts ``cfg_short_win`` and ``cfg_long_win`` to six bits before
  driving them (a drawn ``LONG_WIN`` of 68 reaches the RTL and the model as 4).
