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
  rotations, rounding and saturation of the tree note. The output stage keeps
  the port histories of theta and ``enable`` by timestamp, applies the relock
  register, walks the event cursor L - 2 behind ``ts_now`` and fills a 16-beat
  FIFO per stream, as the output stage note describes.
- ``gdf_pwr`` is modelled per update from the power note: window sums, the log
  converter and log-add tables computed from their formulas, the deferred
  rho and ``CAL`` capture of the combiner, the long-window pseudo-floats and
  the relock history.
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
   * - ``adc-bitexact`` (``unit-adc_model``)
     - every output of ``gdf_adc`` for 400,000 cycles with DC offsets, every
       ``DC_SHIFT``, freeze, invalid cycles, clips, clip windows and clears; pulse
       counts and the settled DC residual
   * - ``pwr-random`` (``unit-pwr_model``)
     - every short update, long block and history request against the model,
       and the float estimate, with swaps, soft stops and gain writes
   * - ``pwr-gainstep`` (``unit-pwr_model``)
     - the same, and ED of a constant-envelope input across a 30 dB coarse step
   * - ``pwr-change-timing`` (``unit-pwr_model``)
     - ``pwr-random`` without the exclusion of results in flight across a swap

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
- **Measurement legs.** The same with the L-STF band (+/-7.5 MHz) for the wanted
  signal and the neighbours. The delay is the lag that aligns the RTL leg with
  the double-precision leg for full-band noise.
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
   * - data-leg error, worst (``w160``)
     - -58.25 dBc
     - -60 dBc or less
     - ``chz-filters-data``
   * - data-leg error, 20 to 80 MHz legs
     - -60.15 to -65.30 dBc
     - -60 dBc or less
     - ``chz-filters-data``
   * - data-leg neighbour rejection, worst
     - 51.37 dB
     - 45 dB or more
     - ``chz-filters-data``
   * - ``p20`` ripple over +/-9.53 MHz, channel-edge primary at 160 MHz
     - 2.02 dB p-p
     - none given
     - ``chz-filters-data``
   * - measurement-leg rejection, worst
     - 41.01 dB
     - 35 dB or more
     - ``chz-filters-meas``
   * - measurement-leg delay from the ADC port
     - 253 cycles, 0.79 us
     - 0.6 us or less
     - ``chz-filters-meas``, ``chz-meas-latency``
   * - ``gdf_adc`` outputs against the model
     - 1 mismatch (cycle 1 after reset)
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
     - 0.262 dB
     - 0.5 dB or less
     - ``pwr-random``
   * - combined long-window ED against float
     - 0.253 dB
     - 0.5 dB or less
     - ``pwr-random``
   * - ED swing across a 30 dB coarse step (RTL)
     - 0.00 dB
     - 1 dB or less
     - ``pwr-gainstep``
   * - ``gdf_pwr`` outputs against the model
     - short 33 of 18,748, long 7,385 of 9,271, history 805 of 1,545 differ
     - 0
     - ``pwr-random``

The chz tests take about 25 s of simulation and 85 s of filter checks on one
core each.

Open mismatches
---------------

Each is listed in ``dv/known_failures.txt``.

- The measurement tree delay is 0.79 us against 0.6 us. The tree note states
  that linear phase at 35 dB cannot meet it, and ``GDF_MEAS_LAT`` is 253.
- ``w160`` shows -58.3 dBc at -15 dBFS. Stage A rounds to one ADC LSB at unit
  gain, so its rounding noise sits about 59 dB below a -15 dBFS signal.
- ``gdf_adc`` gives an ``invalid_inc`` pulse in the second cycle after reset for
  the reset content of stage 1, which counts a cycle spent in reset in
  ``ADC_INVALID``.
- ``gdf_pwr``: after a swap to one active chain (seed 31, cycle 60,008, mask 2,
  160 MHz, primary 2, ``LONG_WIN`` 40), ``ed_dbm`` differs by up to 9 q-dB from
  the first block on; ``hist_dbfs`` differs by 1 to 3 q-dB in about half of the
  requests, which points at the edges of the counted block range; in one update
  ``sub_dbm`` of leg 7 used the rho of the cycle before the one the note gives
  (*m* + 24).

Weaknesses and questions
------------------------

- With a neighbour that fills the HE 20 MHz band (+/-9.53 MHz), the
  measurement legs reject only 21.8 dB. The default ``NBR_MARGIN`` of 25 dB is
  larger, so the data part of a strong 20 MHz neighbour can show on the
  primary without the neighbour block.
- A ``p20`` leg on a subchannel at the edge of a wider channel has its outer
  HE tones (9.53 MHz from its centre) in the transition band of stage A, B or C,
  which were sized for the wide occupied edges. The droop reaches 2 dB at 160 MHz.
- For full-band noise at -15 dBFS the 20 MHz legs carry only 1/8 of the power,
  and their error rises to about -53 dB of the leg power.
- The power notes do not say which chain mask, primary and window length an
  update in flight across a swap uses, nor the cycle in which a block becomes
  visible to a history request. The power testbench skips results in the 48
  cycles before a swap or an ``enable`` edge, and places requests 50 cycles
  after a block. ``pwr-change-timing`` runs without the exclusion.
- The output stage note asks for relock pulses at least L apart. For a relock
  time after the pulse, the window stays open until the cursor passes it, so
  the testbench spaces pulses L after the later of the two times.
- ``streams_idle`` is not checked, because the note gives only a bound.
- ``gdf_pwr`` is not tested with ``enable`` low for long, nor with a history
  request abandoned by a new one.
