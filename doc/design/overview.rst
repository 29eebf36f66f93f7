Design overview
===============

The front end runs on one 320 MHz clock and takes one complex sample per chain
in every cycle. Nothing in the datapath stalls. The only backpressure is the
``tready`` of the five output streams, which their FIFOs absorb.

===============================  =========================================================  =====================================
unit                             function                                                   notes
===============================  =========================================================  =====================================
``gdf_adc`` (per chain)          clip flags and counts, DC-offset loop                      ``adc.rst``
``gdf_chz``                      data trees, measurement banks, output stage, streams       ``chz_tree.rst``, ``chz_streams.rst``
``gdf_pwr``                      short, long and history powers in dB                       ``pwr.rst``
``gdf_evt``                      saturation, detect, rise, loss, neighbour levels           ``evt.rst``
``gdf_ofd``, ``gdf_dss``         OFDM and DSSS preamble detectors                           ``ofd.rst``, ``dss.rst``
``gdf_fsm``                      receive state machine                                      ``fsm.rst``
``gdf_gcl``                      RFIC gain, settle sequencer, fine gain, theta loop         ``gcl.rst``
``gdf_cca``                      energy-detect, primary and secondary CCA                   ``cca.rst``
``gdf_csr``, ``gdf_reset_sync``  APB4 registers, shadow copies, counters, timestamp, reset  ``csr.rst``
===============================  =========================================================  =====================================

Conventions shared by every unit
--------------------------------

- **ADC time.** Times are the ADC timestamps of the interface specification,
  section "Timestamps". A decision taken in cycle *c* applies to every stream
  beat whose ``TS`` is at or after *c*. Relock and the reported PPDU end carry
  their own timestamps.
- **Unit latencies.** ``gdf_adc`` delivers the conditioned sample of ADC cycle
  *c* in cycle *c* + ``GDF_ADC_LAT`` (2). A measurement 20 MHz leg sample whose
  centre tap is ADC sample *c* leaves ``gdf_chz`` in cycle *c* +
  ``GDF_MEAS_LAT`` (130). A data-leg beat with ``TS`` = *c* reaches its
  stream FIFO in cycle *c* + L - 1 and is offered from *c* + L
  (``GDF_DATA_LAT``, L = 1216). The constants are in ``gdf_defs.vh``.
- **Leg scale.** Every leg sample is a 16-bit two's complement word. Stage A
  has unit passband gain and each later half-band stage a gain of 2, so an ADC
  tone of *A* LSB in a leg's passband appears as 2\ *A* on ``p80``, 4\ *A* on
  ``p40`` and 8\ *A* on ``p20``, ``s20`` and every measurement 20 MHz leg.
  The ``w160`` word is a second rounding of the stage A sum with two bits below
  the ADC LSB, so it carries 4\ *A*, while stage B takes the unit-gain word.
  Theta adds 3 dB per doubling of bandwidth, which gives a flat signal the
  same power per sample on every leg. The ``w160`` theta offset is two octaves
  of the theta table (48 steps) lower for the two extra bits, so the stream
  has exactly the gain of a unit-scale word. The relock rule
  Cd = P_bw - 10log10(BW/20) on the sum of 20 MHz powers brings the reported
  leg to its target.
- **dBFS.** Power in dB is 10log10 of the mean of I^2 + Q^2 over the window,
  relative to a full-scale complex tone (2^22 for a 12-bit ADC word, 2^30 for a
  16-bit leg word), in two's complement 0.25 dB units (12 bits). A window with
  zero energy reads -2048.
- **dBm.** rho is the gain in whole dB (gain index plus the ``LNA_GAIN`` of the
  LNA state). The antenna-referred power of a 20 MHz leg, or of a sum of 20 MHz
  legs, is dBFS - 4 rho + ``CAL`` in 0.25 dB, with the rho in force when the
  samples were taken. Chains are combined by the linear mean over the active
  chains.
