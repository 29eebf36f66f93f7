Control path verification
=========================

The control units (``gdf_evt``, ``gdf_cca``, ``gdf_gcl``, ``gdf_fsm``) and the
two detectors (``gdf_ofd``, ``gdf_dss``) are checked against an event-exact
C++ model written from their design notes and the interface specification.
Of the RTL only the port lists and include files were read.

Model
-----

The model is in ``dv/model/ctl``. Each unit is one class with an input struct
of every input port for one cycle, ``step(in)`` for one rising edge, and
``out()`` (or ``out(in)`` where an output is combinational) for the outputs of
the current cycle.

.. list-table::
   :header-rows: 1

   * - class
     - file
     - combinational outputs
   * - ``EvtModel``
     - ``gdf_ctl_evt.cpp``
     - none
   * - ``CcaModel``
     - ``gdf_ctl_cca.cpp``
     - none
   * - ``GclModel``
     - ``gdf_ctl_gcl.cpp``
     - ``settled``, and the hold part of ``dc_freeze`` from the chain mask of the current cycle
   * - ``FsmModel``
     - ``gdf_ctl_fsm.cpp``
     - ``swap``
   * - ``OfdModel``, ``DssModel``
     - ``gdf_ctl_det.cpp``
     - none

Every rule is coded directly: pipeline registers where the notes name a stage,
timers that hold T in the first cycle of their state, signed arithmetic as
plain integers, and timestamps compared as signed 24-bit differences. The
detector models are bit-exact per sample and raise ``detect`` 18 cycles after
``meas_valid`` for ``gdf_ofd`` and 17 for ``gdf_dss``, with the settle mask
constants of ``gdf_det_defs.vh``.

Testbenches
-----------

The benches in ``dv/unit/ctl_model`` build each unit with Verilator and its
bound checker, drive the unit and the model with the same inputs and compare
the outputs in every cycle. A field qualified by a strobe (``hist_ts``,
``relock_ts``, ``rx_lock_ts``, ``rx_close_ts``, ``rx_end_reason``, the relock
times) is compared while its strobe is high. Each test has a fixed seed, a
cycle watchdog and a coverage floor, so a quiet run cannot pass:

- at least 20 rises of every ``gdf_evt`` level, 100 qualified samples with
  ``p20_old_dbm`` = +2047 and 200 on which ``p20_dbm`` and ``loss_dbm`` judge
  loss differently;
- in each random state machine test 20 locks and 10 neighbour blocks taken by
  the lock rules, 5 of them with a detector high;
- in every gain control random and script test 10 fine writes that move the
  LNA state and 1,000 chain cycles with the DC loop held outside a settle.

``make -f dv/unit/ctl_model/unit.mk ROOT=$PWD unit-ctl_model`` builds the six
benches, and those of ``gdf_evt``, ``gdf_gcl``, ``gdf_ofd`` and ``gdf_dss`` a
second time with ``NUM_CHAINS`` = 1 (tests ``ctlm1_*``, a subset of the same
stimulus). ``CTLM_TRACE=a:b`` prints a trace of the ``gdf_gcl`` and
``gdf_fsm`` benches.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``ctlm_evt_random_1..3``
     - 60 segments of 4,000 cycles, each with a random configuration (every threshold over its full range, ``loss_hold`` up to 65535, every GUARD field and ``ONSET_DROP`` in half of the segments), powers walking around the detect and loss thresholds, neighbours at the margin, clip counts at the saturation threshold, gain writes with settles of 0 to 300, refills, ``p20_old_dbm`` at +2047 for up to 1,280 cycles, ``loss_dbm`` a few q-dB or up to 100 dB under ``p20_dbm`` or at any value, ``enable`` drops, ``clear`` and a reset
   * - ``ctlm_evt_directed``
     - settle mask and clip burst, detect with and without a neighbour block, loss through a settle and an ``enable`` drop, loss with ``loss_dbm`` under ``LOSS_THRESH`` and ``p20_dbm`` over it and none the other way round, and the IGNORE level on ``loss_dbm``
   * - ``ctlm_cca_random_1..2``
     - 80 segments with random width, primary, thresholds and hysteresis of 0 to 255, powers across each threshold and band, regular and irregular ``long_valid``, ``long_full`` refills, ``pd_busy``, ``enable``, ``clear`` and a reset
   * - ``ctlm_cca_hyst``
     - every width and primary, powers up to, inside and below the band
   * - ``ctlm_gcl_script_1..2``
     - commands as the state machine issues them (init, zero to five coarse steps, fine, loop until settled, hold, relock answered after 1 to 60 cycles, around the 256-cycle limit of the reset ``HIST_WAIT`` or never, late and on-time LTF times), random registers a segment (``HIST_WAIT`` in half of them), a timestamp wrap and a reset
   * - ``ctlm_gcl_random_1..4``
     - the script with random init, coarse and fine commands added
   * - ``ctlm_gcl_fine_cancel``
     - a fine write followed by fine, init, coarse or hold at *c* + 1 and *c* + 2
   * - ``ctlm_gcl_relock_wait``
     - ``hist_done`` at the last cycle of the wait and one cycle later, and a relock answered in the cycle of another command
   * - ``ctlm_fsm_random_1..4``
     - 400,000 cycles of random events, detectors, gain control and reports that react to the commands (every format, wrong numbers, SIG failures, short packets, stray reports, neighbour blocks, ``enable`` drops, swaps, in half of them ``DEADLINE``, ``IGN_DROP``, ``CAP_MARGIN``, ``FINE_WAIT`` and ``RIFS_WIN`` drawn and in half of them ``LOSS_HOLD`` up to 4,000, event queue room low in 30% of cycles) and a reset
   * - ``ctlm_fsm_stray_2``, ``ctlm_fsm_stray_fail``
     - stray reports more often and with ok = 0, and a DSSS header with ok = 0 in RX_HOLD of a legacy reception and in OFDM_SIG of a VHT one
   * - ``ctlm_fsm_nbr_block``
     - ``evt_nbr_block`` at the settled decision over ``ofd_detect``, over ``dss_detect``, in CLASSIFY and after COARSE, and a lock without it
   * - ``ctlm_fsm_count_full``
     - FINE in count mode while the short window refills
   * - ``ctlm_ofd_random_1..3``, ``ctlm_dss_random_1..3``
     - 40 segments of 20,000 cycles with random registers (``TMPL_MISS`` in half of them), noise, a 16-sample periodic field and Barker symbols on four chains with random gains and phases, samples 16 to 40 cycles apart, gain writes with settles of 1 to 80 cycles, restarts, clears, ``enable`` drops and a reset
   * - ``ctlm_ofd_nogain_1..3``, ``ctlm_dss_nogain_1..3``, ``ctlm_ofd_rho_only_1``
     - the same with no gain write, or with rho steps without a settle
   * - ``ctlm_ofd_settle``, ``ctlm_ofd_coarse``
     - one rho step of -12 to +9 dB with and without a 20-cycle settle, a rho step 0 to 20 cycles after a restart, and a restart inside a step's lead

Results
-------

Every test of ``dv/unit/ctl_model/tests.list`` passed on the RTL and model
of commit 8b4ce31, 38 four-chain tests and 12 ``ctlm1_*`` tests (``python3
dv/scripts/run_tests.py --jobs 1 dv/unit/ctl_model/tests.list``, 38 CPU
seconds). All 52 tests, 40 four-chain and 12 ``ctlm1_*``, passed again on the
RTL of commit edc440e (``gdf_evt`` judging loss on ``loss_dbm``). In
``ctlm_fsm_random_1`` to ``_4`` the state machine deferred 11, 8, 13 and 9
locks, took 42, 25, 56 and 51 neighbour blocks to IGNORE, and saw 3, 4, 13
and 8 OFDM detections past the lock deadline.

Open questions
--------------

Where the notes leave a choice, the model takes the reading below. Where the
RTL reads the other way, the case is kept out of the random stimulus, as
noted, and listed in the known issues.

- ``gdf_gcl``: a write that strobes in the settle-end cycle *s* + S of the
  previous one pulses that write's ``settle_end`` and ``settle_done`` in the
  model only. Avoided.
- ``gdf_gcl``: ``run`` low in *c* + 1 or *c* + 2 cancels a pending fine write
  in the model only. Avoided.
- ``gdf_gcl``: ``cmd_coarse`` at step 3 is ignored (no loop stop, no cancel of
  a pending fine write, ``settled`` kept).
- ``gdf_gcl``: after a fine write restarts a settle, ``settling`` follows only
  the chains of the new write.
- ``gdf_gcl``: ``settled[n]`` drops in the cycle after an init, coarse or fine
  command, and ``settled`` follows ``cfg_chain_mask`` in the same cycle.
- ``gdf_gcl``: the LNA search uses ``LNA_GAIN`` as written, in any order.
- ``gdf_gcl``: "a relock in *t* + 1 or *t* + 2" is ``cmd_relock`` or the relock
  theta landing in those cycles, and a relock theta wins over a loop sample of
  the same cycle.
- ``gdf_fsm``: "once a ``gcl_settle_done`` has been seen" and "once 16
  ``short_valid`` pulses have been counted" count pulses before the decision
  cycle, so the move comes one cycle after the pulse, as in the RTL.
- ``gdf_fsm``: HE-SIG-B without an accepted HE-SIG-A relocks with the last
  stored bandwidth in the model, with 0 in the RTL. Avoided.
- ``gdf_fsm``: IGNORE reached by a watchdog of a phase started from IGNORE
  drops the end stored by the earlier reception in the model and keeps it in
  the RTL. Avoided by holding ``evt_sat`` and ``evt_rise`` steady in IGNORE
  while an end is stored.
- ``gdf_fsm``: the relock reports act in RX_HOLD "until a relock has been
  done" also after a legacy or HT-GF start. Not sent there.
- ``gdf_fsm``: a first report that is an HT-SIG of a format other than HT-GF
  is unexpected (STALE). Not sent.
- ``gdf_fsm``: "before the first accepted report" in the loss hold-off is the
  first report that acted.
- ``gdf_fsm``: the fresh-loss bit resets to 0 and acts from the cycle after
  the ``evt_loss`` value that sets or clears it.
- ``gdf_fsm``: the neighbour block is read only by the lock rules, at a
  decision with ``gcl_settled`` high outside the ``cmd_fine`` cycle. In FINE
  the fresh loss, the watchdog and ``evt_sat`` at step < 3 come first, and
  IGNORE entered by the block loads ``cfg_ign_max``.
- ``gdf_fsm``: ``gcl_settle_busy`` and ``gcl_relock_done`` are used by no rule
  of the notes, and the model ignores them.
- ``gdf_cca``: ``clear``, ``enable`` low or ``long_full`` low in the cycle after
  a ``long_valid`` forces the states idle, ahead of the update.
- ``gdf_ofd``, ``gdf_dss``: the flush counter reads 1 in the cycle after a
  flush, so "less than 15 cycles after a flush" is a reading below 15, and
  ``gdf_dss`` ``detect`` stays high until a restart.

Not covered
-----------

- The detector tests use synthetic fields (a random 16-sample period, an ideal
  Barker symbol), so they check the model against the RTL, not the detection
  figures.
- The one-chain build runs a subset, with no random-command test of
  ``gdf_gcl``.
- In the state machine test the other units are behavioural stand-ins, and
  timers are drawn from short ranges (watchdog up to 6,000 cycles, IGNORE up
  to 30,000), so the 20- and 24-bit limits and the longest loss hold-off
  (73,154 cycles) are not reached.
- Configuration changes only with ``clear`` or at a swap.
- Coverage is judged from the counts each test prints and its floors, without
  line or toggle coverage.
