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
- ``gdf_chz`` is modelled in ADC time. The trees compute every leg sample from
  the shipped integer coefficients (``dv/tests/cases/chz_coef.json``) with the
  rotations, rounding and saturation of the tree note, including the second
  rounding of the stage A sum that gives the ``w160`` word two bits below the
  ADC LSB. The output stage keeps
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
  ``p20_old_dbm`` ring as not full. A block is visible to a history request
  from *m* + 14.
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
       measurement legs of four chains with their strobe, in every cycle, for
       every primary of the width. Random noise and tones with bursts, random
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
     - measurement legs: neighbour rejection and delay
   * - ``chz_stage_a``, ``chz_stage_a_seed2`` (``unit-chz_stage_a``)
     - both words and the strobe of data stage A on constant multipliers
       against the time-shared stage with the same coefficients, in every
       cycle, 40,000 cycles of noise, full-scale and square-wave input
   * - ``adc-bitexact`` (``unit-adc_model``)
     - every output of ``gdf_adc`` for 400,000 cycles with DC offsets, every
       ``DC_SHIFT``, freeze, invalid cycles, clips, clip windows and clears; pulse
       counts and the settled DC residual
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
  20 MHz position and each other chain noise over the occupied band of one
  position, at the power of one wanted position. The figure is the output power
  of chain 0 over that of the interferer, for the adjacent positions and every
  other subchannel of the channel. The delay is the lag that aligns the RTL leg
  with the double-precision leg, less the A' centre tap, plus the largest group
  delay of the leg cascade over the L-STF band. ``chz-meas-latency`` measures
  the same delay on the RTL alone from the phase of tone pairs.
- **Measurement-leg readings.** One leg at a time carries, on four chains, the
  L-STF tones, the HE-STF tones (+/-8.75 MHz), 52 legacy tones and 242 HE
  tones, every tone a multiple of 320/4096 MHz. The reading is the leg power
  over a 4096-cycle window against 8 x the power at the ADC. It has no target
  and is printed. It must lie within 0.02 dB of the double-precision cascade,
  which covers the rounding in the tree.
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

From the last run of the lists in ``dv/unit/chz``, ``dv/unit/adc_model`` and
``dv/unit/pwr_model`` on the committed RTL:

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
   * - measurement-leg rejection, worst, adjacent / other subchannels of the channel
     - 40.76 dB / 36.13 dB
     - 35 dB or more
     - ``chz-filters-meas``
   * - measurement-leg power reading against 8 x the input, L-STF / legacy /
       HE-STF / 242 HE tones
     - +0.08 to +0.18 / +0.00 to +0.10 / -0.44 to -0.28 / -0.51 to -0.37 dB,
       within 0.002 dB of the cascade
     - none given, 0.02 dB from the cascade
     - ``chz-filters-meas``
   * - measurement-leg delay from the ADC port
     - 188.5 cycles by the cascade, 189.3 cycles (0.592 us) on the RTL
     - 0.6 us or less
     - ``chz-filters-meas``, ``chz-meas-latency``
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
     - 0.249 dB
     - 0.5 dB or less
     - ``pwr-random``
   * - combined long-window ED against float
     - 0.244 dB
     - 0.5 dB or less
     - ``pwr-random``
   * - ED swing across a 30 dB coarse step (RTL)
     - 0.00 dB
     - 1 dB or less
     - ``pwr-gainstep``
   * - ``gdf_pwr`` outputs against the model
     - short 0 of 18,748, long 0 of 9,277, history 0 of 1,600 differ
     - 0
     - ``pwr-random``
   * - ``gdf_pwr`` outputs against the model
     - short 0 of 3,748, long 0 of 1,866, history 0 of 343 differ
     - 0
     - ``pwr-gainstep``
   * - ``gdf_pwr`` outputs against the model, clears at eight offsets from the
       updates
     - short 0 of 18,748, long 0 of 9,278, history 0 of 1,612 differ
     - 0
     - ``pwr-change-timing``
   * - ``gdf_pwr`` outputs against the model, rho steps at every offset
     - short 0 of 4,373, long 0 of 2,178, history 0 of 381 differ
     - 0
     - ``pwr-rhophase``
   * - ``gdf_pwr`` outputs against the model, window sweep
     - short 0 of 12,123, long 0 of 5,557, history 0 of 1,064 differ
     - 0
     - ``pwr-winsweep``

The chz tests take about 25 s of simulation and 85 s of filter checks on one
core each.

Open mismatches
---------------

None of the tests of these lists fails at present.

Weaknesses and questions
------------------------

- Subchannels outside the operating channel that are not adjacent to a
  measurement leg are rejected by 29.7 dB at worst. The specification gives no
  target for them.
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
  log (21 in ``pwr-random``, 224 in ``pwr-winsweep``).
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
