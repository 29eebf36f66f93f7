Control path verification
=========================

The control units (``gdf_evt``, ``gdf_cca``, ``gdf_gcl`` and ``gdf_fsm``) and
the two detectors (``gdf_ofd``, ``gdf_dss``) are checked against an
event-exact C++ model written from their design notes and
``doc/interface.rst``. Only the port lists and the include files of the RTL
were read to write it.

Model
-----

The model lives in ``dv/model/ctl``. Each unit is one class with an input
struct holding every input port of one cycle (configuration included),
``step(in)``, which applies one rising edge, and ``out()`` (or ``out(in)``
where an output is combinational), which returns the outputs of the current
cycle.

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
     - ``settled``, and the hold part of ``dc_freeze``, formed from the chain
       mask of the current cycle
   * - ``FsmModel``
     - ``gdf_ctl_fsm.cpp``
     - ``swap``
   * - ``OfdModel``, ``DssModel``
     - ``gdf_ctl_det.cpp``
     - none

Every rule is coded directly: pipeline registers where the notes name a stage,
timers that hold T in the first cycle of their state, 13- and 14-bit signed
arithmetic as plain integers, and timestamps compared as signed 24-bit
differences. ``EvtModel`` has no history check of its own, because ``gdf_pwr``
gives ``p20_old_dbm`` = +2047 while it has no full reference. The detector
models are bit-exact per sample (referred samples, window sums, normalized
compares, peak chains, leaky bins) and raise ``detect`` 18 cycles after
``meas_valid`` for ``gdf_ofd`` and 17 for ``gdf_dss``. The settle mask follows
the cluster rules of the notes with the constants of ``gdf_det_defs.vh``.

Testbenches
-----------

The testbenches in ``dv/unit/ctl_model`` build each unit with Verilator and its
bound checker from ``dv/sva``, drive the DUT and the model with the same inputs
and compare the outputs in every cycle. A field qualified by a strobe
(``hist_ts``, ``relock_ts``, ``rx_lock_ts``, ``rx_close_ts``,
``rx_end_reason``, the relock times) is compared while its strobe is high.
Each test runs on a fixed seed (printed in the log), has a cycle watchdog and
fails below a coverage floor, so a quiet run cannot pass:

- at least 20 rises of every ``gdf_evt`` level and 100 qualified samples with
  ``p20_old_dbm`` = +2047;
- in each random state machine test 20 locks and 10 neighbour blocks taken by
  the lock rules, 5 of them with a detector high;
- in every gain control random and script test 10 fine writes that move the
  LNA state and 1,000 chain cycles with the DC loop held outside a settle.

``make -f dv/unit/ctl_model/unit.mk ROOT=$PWD unit-ctl_model`` builds the six
testbenches into ``build/unit-ctl_model``, and the units that take
``NUM_CHAINS`` (``gdf_evt``, ``gdf_gcl``, ``gdf_ofd``, ``gdf_dss``) a second
time with ``NUM_CHAINS`` = 1. Tests of the one-chain build are named
``ctlm1_*`` and rerun a subset of the same stimulus, with the chain mask still
drawn on four bits. ``CTLM_TRACE=a:b`` prints a per-cycle trace of the
``gdf_gcl`` and ``gdf_fsm`` benches.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``ctlm_evt_random_1..3``
     - 60 segments of 4,000 cycles, each with a new random configuration (chain
       mask, width, primary, every threshold over its full signed range,
       ``loss_hold`` up to 65535, and in half of the segments every GUARD
       field and ``ONSET_DROP`` over its whole range), short samples every 16 cycles, powers
       walking around the detect and loss thresholds, neighbour powers at the
       margin, clip counts at the saturation threshold, gain writes with settle
       counts of 0 to 300, window refills, ``p20_old_dbm`` held at +2047 for up
       to 1,280 cycles after a clear or a settle, ``enable`` drops, ``clear``
       pulses and a reset in mid-run
   * - ``ctlm_evt_directed``
     - settle mask and clip burst, detect with and without a neighbour block,
       loss through a settle and through an ``enable`` drop
   * - ``ctlm_cca_random_1..2``
     - 80 segments with random width, primary (in and out of the width),
       thresholds and hysteresis of 0 to 255, powers walking across each
       threshold and its hysteresis band, regular and irregular
       ``long_valid``, ``long_full`` refills, ``pd_busy``, ``enable``,
       ``clear`` and a reset in mid-run
   * - ``ctlm_cca_hyst``
     - every width and primary with powers stepped up to, inside and below the
       hysteresis band
   * - ``ctlm_gcl_script_1..2``
     - commands as the state machine issues them (init, zero to five coarse
       steps including steps past 3, fine, loop until settled, hold, relock
       with the history answered after 1 to 60 cycles, around the 256-cycle
       wait limit of the reset ``HIST_WAIT`` or never, and late and on-time
       LTF times), random registers per segment (``HIST_WAIT`` drawn in half
       of them) (one in ten with ``loop_n`` = 63 and every sample within), a
       timestamp wrap and a reset in mid-run
   * - ``ctlm_gcl_random_1..4``
     - the script above with random init, coarse and fine commands added
   * - ``ctlm_gcl_fine_cancel``
     - a fine write followed by fine, init, coarse or hold at *c* + 1 and
       *c* + 2
   * - ``ctlm_gcl_relock_wait``
     - ``hist_done`` at the last cycle of the wait and one cycle later, and a
       relock answered in the cycle of ``cmd_init``, ``cmd_fine`` or a new
       ``cmd_relock``, each also checked against values from the notes
   * - ``ctlm_fsm_random_1..4``
     - 400,000 cycles of random event, detector, gain-control and demodulator
       behaviour that reacts to the state machine's commands: reports with
       right and wrong reception numbers for legacy, HT-MF, HT-GF, VHT, HE-SU,
       HE-ER-SU, HE-MU and DSSS receptions, SIG failures, short packets, stray
       reports, neighbour blocks (more frequent in FINE and CLASSIFY),
       ``enable`` drops, configuration swaps with new random registers (in half
       of them ``DEADLINE``, ``IGN_DROP``, ``CAP_MARGIN``, ``FINE_WAIT`` and
       ``RIFS_WIN`` over their whole range), event
       queue room low in 30% of cycles (at least 5 lock deferrals a run) and a
       reset in mid-run. OFDM detections past the lock deadline are printed:
       7, 1, 2 and 0 on seeds 1 to 4
   * - ``ctlm_fsm_stray_2``
     - the same with stray reports more frequent and allowed to carry
       ``ok`` = 0
   * - ``ctlm_fsm_stray_fail``
     - a DSSS header report with ``ok`` = 0 in RX_HOLD of a legacy reception
       and in OFDM_SIG of a VHT reception
   * - ``ctlm_fsm_nbr_block``
     - ``evt_nbr_block`` at the settled decision of FINE over ``ofd_detect``,
       over ``dss_detect`` (2.4 GHz, DSSS enabled), in CLASSIFY, after a
       saturating start through COARSE, and a lock without the block as a
       control
   * - ``ctlm_fsm_count_full``
     - FINE entered in count mode while the short window refills, with
       ``short_full`` rising after the 16th ``short_valid``
   * - ``ctlm_ofd_random_1..3``, ``ctlm_dss_random_1..3``
     - 40 segments of 20,000 cycles with random registers (window, plateau,
       peaks, thresholds, template matched to the field or random, DSSS
       threshold and symbols, ``TMPL_MISS`` 0 to 31 in half of them), noise, a 16-sample periodic training field and
       Barker-spread symbols on four chains with random gains and phases,
       samples 16 to 40 cycles apart, gain writes with settles of 1 to 80
       cycles and rho steps, restarts, clears, ``enable`` drops and a reset in
       mid-run
   * - ``ctlm_ofd_nogain_1..3``, ``ctlm_dss_nogain_1..3``
     - the same with no gain write
   * - ``ctlm_ofd_rho_only_1``
     - the same with rho steps that come without a settle cycle
   * - ``ctlm_ofd_settle``
     - a training field with one rho step of -12 to +9 dB on chain 0, with no
       settle and with a 20-cycle settle
   * - ``ctlm_ofd_coarse``
     - a rho step 0 to 20 cycles after a restart, and a restart inside the
       lead of a step

Results
-------

Every test of ``dv/unit/ctl_model/tests.list`` passes: 38 tests of the
four-chain build and 12 ``ctlm1_*`` tests, run by ``python3
dv/scripts/run_tests.py --jobs 2 dv/unit/ctl_model/tests.list`` on the RTL of
commit 5c40962 (25 s wall, 34 s CPU, after ``make -f
dv/unit/ctl_model/unit.mk ROOT=$PWD unit-ctl_model``). None is listed in
``dv/known_failures.txt``. In ``ctlm_fsm_random_1..4`` the state machine
deferred 7 to 18 locks and took 39 to 49 neighbour blocks to IGNORE per run.

Open questions
--------------

Where the notes leave a choice, the model takes the reading below. Cases where
the RTL reads the other way are kept out of the random stimulus, as noted.

- ``gdf_gcl``: a new write that strobes exactly in the settle-end cycle
  *s* + S of the previous one. The model pulses ``settle_end`` and
  ``settle_done`` of the previous write, the RTL does not. Avoided.
- ``gdf_gcl``: ``run`` low in *c* + 1 or *c* + 2 cancels a pending fine write
  in the model. Avoided.
- ``gdf_gcl``: ``cmd_coarse`` at step 3 is fully ignored (no loop stop, no
  cancel of a pending fine write, ``settled`` kept).
- ``gdf_gcl``: after a fine write restarts a settle, ``settling`` follows only
  the chains of the new write.
- ``gdf_gcl``: ``settled[n]`` drops in the cycle after an init, coarse or fine
  command, and ``settled`` follows ``cfg_chain_mask`` in the same cycle.
- ``gdf_gcl``: the LNA search of a fine write uses ``LNA_GAIN`` as written, and
  the random registers draw gains in any order.
- ``gdf_gcl``: "a relock in *t* + 1 or *t* + 2" is ``cmd_relock`` in those
  cycles or the relock theta landing in them. A relock theta and a loop sample
  in the same cycle are not ordered by the notes, and the model lets the
  relock win.
- ``gdf_fsm``: "once a ``gcl_settle_done`` has been seen" (SETTLE, COARSE) and
  "once 16 ``short_valid`` pulses have been counted" count pulses before the
  decision cycle, so the move comes one cycle after the pulse. The RTL agrees,
  and the notes should say which is meant.
- ``gdf_fsm``: HE-SIG-B without an accepted HE-SIG-A of the same reception
  relocks with the last stored bandwidth in the model and with 0 in the RTL.
  Avoided.
- ``gdf_fsm``: IGNORE reached by a watchdog of a phase that started from
  IGNORE. The model drops the end stored by the earlier reception, the RTL
  keeps it. Avoided by holding ``evt_sat`` and ``evt_rise`` steady in IGNORE
  while an end is stored.
- ``gdf_fsm``: the relock reports act in RX_HOLD "until a relock has been done"
  also after a legacy or HT-GF start. Not sent there.
- ``gdf_fsm``: a first report that is an HT-SIG with a format other than HT-GF
  is unexpected (STALE). Not sent.
- ``gdf_fsm``: "before the first accepted report" in the loss hold-off is the
  first report that acted.
- ``gdf_fsm``: the bit that marks a fresh loss resets to 0 and acts from the
  cycle after the ``evt_loss`` value that sets or clears it.
- ``gdf_fsm``: the neighbour block is read only by the lock rules, at a
  decision with ``gcl_settled`` high outside the ``cmd_fine`` cycle. In FINE
  the fresh loss, the watchdog and ``evt_sat`` at step < 3 come first, and
  IGNORE entered by the block loads ``cfg_ign_max``. The RTL agrees over the
  random tests.
- ``gdf_fsm``: ``gcl_settle_busy`` and ``gcl_relock_done`` are used by no rule
  of the notes. The model ignores them.
- ``gdf_cca``: ``clear``, ``enable`` low or ``long_full`` low in the cycle after
  a ``long_valid`` forces the states idle, ahead of the update.
- ``gdf_ofd``, ``gdf_dss``: the flush counter reads 1 in the cycle after a
  ``restart``, ``clear`` or ``enable`` low, so "less than 15 cycles after a
  flush" is a reading below 15. ``gdf_dss`` ``detect`` stays high until a
  restart, as in ``gdf_ofd``.

Not covered
-----------

- The detector tests use synthetic fields (a random 16-sample period, an ideal
  Barker symbol), not the standard L-STF or 802.11b waveforms. They check the
  model against the RTL, not the detection figures.
- The one-chain build runs a subset, with no random-command test of
  ``gdf_gcl``.
- In the state machine test the other units are behavioural stand-ins that
  react to the model's commands, not the RTL units. Timers are drawn from short
  ranges (watchdog up to 6,000 cycles, IGNORE up to 30,000), so the 20- and
  24-bit limits and the longest loss hold-off (73,154 cycles) are not reached.
- Configuration changes only with ``clear`` (``gdf_evt``, ``gdf_cca``,
  ``gdf_gcl``) or at a swap (``gdf_fsm``), never in other cycles.
- Coverage is judged from the counts each test prints and from its coverage
  floors. No line or toggle coverage is collected for these benches.
