Known issues
============

This is the one list of failing tests, missed targets, weaknesses and work
not done. Every failing test kept in the suite is also named in
``dv/known_failures.txt`` with a pattern that every failure line of its log
must match. The test runner reports a listed test apart, without failing CI,
only when it exits with the failure verdict and each failure line matches.
Any other failure, an assertion, a divergence, a crash or a time-out, fails.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``top-recv-nbr-lead``
     - 6 of 14 primary PPDUs that follow a -56 dBm neighbour by 3 to 8 us, after the neighbour began an acquisition, miss (seed 184). Five lock 4.81 to 5.56 us after their start, because the neighbour's acquisition is refused on its neighbour level or leaves for INIT, and the primary is then acquired again from LISTEN. One -30 dBm primary at 5 GHz 40 MHz saturates inside the neighbour's acquisition, writes coarse step 2 and so keeps its lock deadline (interface specification, Lock deadline), and ends LOCK_LATE. The model gives the same cycles, 0 divergences. The two cases with a neighbour more than ``NBR_MARGIN`` stronger are refused as required.
   * - ``top-cca-reaction``
     - 2 of the 68 holds at ``ED_THRESH`` - 1 dB after an idle step change the ED bit (2.4 GHz 40 MHz primary 0 subchannel 1, 160 MHz primary 7 subchannel 7) with every block counted and no gain write, because the 3 us reading of OFDM common to the chains spreads by 0.37 to 0.45 dB (design review R6-2). Every reaction meets the window, 0 divergences.
   * - ``top-recv-loss-dc-residue``
     - 1 of 24 PPDUs with ``DC_EN`` 1 misses the LISTEN bound with every ADC word after *e* at 0 (seed 214), at 40 MHz on primary 0 with one chain. The held estimate (6.866, -2.687) leaves the constant word (-7, 3). Worked from the arithmetic of the tree notes (Measurement filter bank), its band-edge line reaches the primary leg as (-4, 2) and (4, -1) in turn, because the half-up roundings of the bank are not odd-symmetric, so the leg keeps half an LSB at its centre on Q. The loss power does not take that out and reads -88.25 dBm against ``LOSS_THRESH`` -90 dBm, so LISTEN comes by *e* + 10,968, at the SIG timeout. The interface specification (Loss power) says such an offset adds nothing, so the design must change. The other 40 MHz PPDUs read up to -90.25 dBm and those at 80 MHz up to -93.00 dBm. 0 divergences
   * - ``top-recv-ed-after-acq``
     - 2 of 24 PPDUs leave the ED bit of the primary busy past one long window (seed 213): -40 dBm legacy PPDUs acquired again after an ``ENABLE`` toggle, idle at *e* + 2,251 and *e* + 2,176 against 1,280. Their estimate, up to 22 LSB off after an acquisition on packet samples, is held at the IGNORE gain, so ED reads it until the INIT write at *e* + 1,700 and the refill after it. The -59.7 dBm case of the same toggle goes idle at *e* + 814 to 1,005

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - target
     - best figure
     - make target
     - reason
   * - measurement 20 MHz legs at most 0.4 us from the ADC (the architecture's figure, rebudgeted to 0.6 us by the second design review)
     - 0.405 us (129.5 cycles) on every width and leg
     - ``chz-meas-latency``
     - the group delay of the symmetric 192-tap prototype (95.5 samples) behind 34 cycles of pipeline, while the 0.6 us of the specification is met with 62.5 cycles to spare
   * - the 4 us power window of the CCA decision
     - the CCA power averages ``LONG_WIN`` - 10 blocks (3 us at reset, 0.2 us at the least ``LONG_WIN`` of 12). At ``LONG_WIN`` 40 a 20-block burst at -60 dBm, whose 4 us power is -63.0 dBm, averages -61.76 dBm over the 30-block ring and sets the ED bit (``ED_THRESH`` -62 dBm)
     - none, worked from the ring length (power notes, *K* and *R*)
     - kept, because the ten blocks from the ADC to a counted block are taken off the ring so that ED releases from -40 dBm to noise within one 4 us window. Averaging the whole window would release ED about ``LONG_WIN`` + 10 blocks after a step (5 us at reset)
   * - use case 5: CCA ED within one long window (4 us) of a step, and no change while the level stays inside the hysteresis
     - busy at ``ED_THRESH`` + 1 dB after 4.075 us on seed 271, and 2 of 68 holds changed state on the CI seed
     - ``top-cca-reaction`` (``--seed 271`` for the reaction)
     - the spread of the 3 us reading of OFDM common to the chains (design review R6-2 and R7-6)

Weaknesses
----------

Lock and gain
~~~~~~~~~~~~~

- At 20 MHz two packets of seed 1000 that locked within 4.8 us on RTL 8b4ce31 lock at 4.82 and 4.88 us on RTL 0a72ef7 (``make top-lock-full``, packets 766 and 780, -29.9 and -59.9 dBm). In both the lock decision after the fine write comes 112 and 128 cycles later, where the plateau run waits for samples with a new term on every chain. Packet 780 also first enters FINE without a gain write and then saturates at coarse step 0, which restarts the acquisition. The run gives 99.6% against the 99% target, and the 40, 80 and 160 MHz runs lock the same packets late on both revisions. Neither cause was traced further.
- The 1,000-packet lock runs at 40, 80 and 160 MHz (``make top-lock-full-40``, ``-80``, ``-160``) were not run on RTL 9248615 or 410b72e. ``make top-lock-full`` at 20 MHz gave the same figures on RTL 9248615, 410b72e and 0a72ef7 (99.6%, 3.94, 4.51, 5.40 us), and the CI shard ``top-lock-40`` the same lock times as before the plateau change.
- Seeds 5000 and 6000 were not repeated on RTL 0a72ef7 (20 MHz on RTL 6204321, 40 to 160 MHz on RTL 8dc4ec3, seed 6000 at 80 and 160 MHz on RTL 5c40962, before the DC acquisition, then 2 to 7 packets a run outside the RMS target).
- The lock deadline cannot see the first L-STF sample, so a lock near it leaves the demodulator 1.6 us less the detection delay (at least ``SAT_THRESH`` cycles when saturating, about 1 us for a weak packet) and is lost at SIG. Only ``SETTLE`` above 192 comes that close (``top-lock-settle-40`` to ``-160`` at 1023 and -82 dBm lock at 6.77 to 6.93 us, SIG_FAIL).
- A PPDU whose L-STF ends inside the settles of its gain writes is never detected and is given up by the watchdog (24 us at reset, WATCHDOG, not LOCK_LATE), because giving up every 5 GHz acquisition at the deadline would count late DSSS and noise as LOCK_LATE. ``top-lock-settle-20`` to ``-160`` show it in 8 of their 72 cases (``SETTLE`` 1023, where a fine write settles until the end of the L-STF), and ``top-lock-settle-strong-160`` at ``SETTLE`` 640 and 1023. The tests allow it, because their lock target is above 6.4 us there.
- The deadline runs from each acquisition start, so an acquisition restarted inside a PPDU can lock on its data and fail its SIG (design review R4-5). A PPDU that saturates inside an acquisition begun by another packet and writes coarse step 2 or 3 keeps that acquisition's deadline and can end LOCK_LATE (``top-recv-nbr-lead``).
- A steady tone about 2.9 to 3.4 MHz above the primary centre passes the plateau and the template tests of the reset template in every trial (for a tone near +3.1 MHz the template sum reaches 0.30 of *Et* x *P16*, over the 0.25 of ``XTHRESH``), and QPSK interferers of 1.25 to 10 Msym/s with square pulses passed the OFDM test at some offsets and, at 5 and 10 Msym/s, the DSSS test now and then. Such a signal is locked and ends in IGNORE (interface specification, Ignored packets, Other signals). This was run on ``gdf_ofd`` and ``gdf_dss`` alone (four chains, 10 to 40 dB SNR, tones every 0.1 MHz over +/-9.5 MHz). At the top level a 100 us tone at +3.1 MHz (-60 and -75 dBm, reset configuration, one probe run outside the test lists) was locked once and ended in IGNORE by SIG_FAIL with no divergence from the model, and one at +1.7 MHz ended at the watchdog. No listed test drives an in-channel tone at these offsets.
- With ``OFDM.PEAKS`` = 2 detection after a coarse step comes up to 0.8 us later (``ofd_at_restart``), and ``top-lock --peaks=2`` locked 99 of 100 within 4.8 us (one at 5.04 us, -30.7 dBm). No larger run was made.
- With CFO the L-STF leaks into the 256-sample DC acquisition, so at -236 kHz the residual at the lock is -19.8 dBc of TA on average (at most -16.0 dBc) against -27.2 dBc with ``DC_ACQ`` = 0. The post-lock RMS is unchanged (ADC notes, Limits of the acquisition).
- The fine window after a coarse step holds samples from before the DC load (``cmd_fine`` at *e* + 496, first clean window near *e* + 753). The estimate is cleared through the settle, so these samples carry the analog offset of the new gain with nothing subtracted. Waiting for a clean window would cost about 270 cycles of lock budget per coarse step (ADC notes, Limits of the acquisition).
- Only detect, rise and loss of ``gdf_evt`` skip the DC load. The detectors, the digital loop, the IGNORE reference and the ED blocks take it as it comes, with no effect seen and none measured.
- The RFIC model draws a new DC offset at every gain write, even when the setting is unchanged.
- The detectors' settle span assumes a monotone gain change within the settle count, so an overshooting RFIC transient would disturb more samples.
- The detector settle blank is derived from a turn-on step, and a -30 dB coarse step was not run against it on the filter bank (design review R3-8).
- The OFDM plateau counts a sample on windows that hold at least half of their terms valid, and while any term is not valid it takes the raised threshold *T* (160 of 256 at reset, 0.625). A signal whose partial windows pass *T* on a run of ``OFDM.PLATEAU`` samples after a blank can still be detected as OFDM. No top-level test drives one (see Verification), and the unit cases ``ofd_partial_raised`` and ``ofd_blank_refill`` check the rule.
- With the raised threshold on partial windows one case of ``top-lock-settle-20`` (``SETTLE`` 1023, -82 dBm) locks 0.2 us later than before, at 6.47 us, and is lost at its SIG. Above ``SETTLE`` 192 no fraction of PPDUs is required to lock (interface specification, Largest settle count).
- The leg power reading depends on the spectrum (L-STF +0.04 dB, legacy 0.00 dB, HE-STF -0.44 dB, filled HE subchannel -0.47 dB), so an HE relock reads about 0.48 dB off the L-STF lock and an HE step to ``ED_THRESH`` + 1 dB reads 0.47 dB short. The testbench sends no HE tone set (design review R3-4, R3-6).
- The ``p80`` leg meets the -60 dBc error target with only 0.15 dB to spare.

IGNORE
~~~~~~

- An acquisition that takes packet samples (an L-STF with a large CFO, the L-LTF, data or DSSS chips), or one abandoned on a clip, leaves its error in the legs while the gain is held, tens of LSB in the worst cases (interface specification, ADC input). Loss reads the loss power, which leaves a constant offset out, but ``P20_POWER``, absolute detect, the relative rise, the neighbour rules, the IGNORE reference and ED CCA still read it.
- The IGNORE bound (interface specification, Ignored packets) assumes that noise reads below the IGNORE loss level at the packet's gain (worked by hand in the state machine notes). We measured 5.15 to 5.31 us at 20 MHz and 5.20 to 5.30 us at 40 to 160 MHz against 5.60 us (RTL commit 5c40962), at the reset register values only.
- A transient that reads above the packet on a full window outside a settle (a DC step through the 20 MHz primary leg, for example) raises the IGNORE reference, so IGNORE can end early on a packet still on the air. No test drives it.
- An acquisition without a full window outside a settle keeps the reference at -2048, so its IGNORE is judged on ``LOSS_THRESH`` alone and can last to ``IGNORE_MAX``. A full window is expected with the default watchdog and window, but this was not checked.
- A weaker packet that starts inside the IGNORE of a strong one and reads more than 20 dB under it ends that IGNORE with the strong packet and is then not received.
- A primary signal that is acquired but never received holds IGNORE while it reads above the IGNORE loss level, up to ``IGNORE_MAX`` (5.5 ms), as the specification requires (``top-dir-sweep-carry``).

Loss
~~~~

- After a strong PPDU the noise alone can read above the loss level, so the LISTEN and IGNORE bounds are not given and loss comes at the SIG or SFD timeout or not at all in an open reception. In ``top-recv-loss-dc-sweep`` (seed 211) this holds for 25 of 176 cases, all at -20.7 to -15.1 dBm: thermal noise far below an ADC LSB turns a fractional RFIC offset into words that toggle by one LSB, reading -82.8 to -72.4 dBm over the whole band, with ``DC_EN`` 0 and 1 alike. The specification states the bounds for any DC offset.
- The IGNORE bound is never reached at the reset ``IGN_DROP``. The IGNORE loss level lies 20 dB under the packet, so the tail of the packet drops below it before the window is clean, and the slack was at least 88 cycles in 30 IGNORE cases (``top-recv-loss-dc-sweep``). The LISTEN bound was met with no slack on 4 of 151 cases.
- Every cut after the lock falls at least 239 cycles after *d*, so the *d* + 240 and *h* terms of the LISTEN bound apply only to a PPDU that ends before its lock. In ``top-recv-loss-dc-late-load`` (seed 212) 15 of 22 such cases reach LISTEN after *e* + 1,860 and 3 after *d* + 240 + 1,860, and all meet the bound from *h*.
- A steady signal closer to the ADC's zero frequency than 20/``SHORT_WIN`` MHz reads in ``P20_POWER`` but little in the loss power, so it can pass absolute detect and then end its acquisition by loss and be acquired again from LISTEN, counting DETECT and LOSS each time (interface specification, Other signals). This was reasoned in the review of the loss power (design review R8-2), not run.
- A constant word at the ADC port can read in the loss power at 40 MHz and wider, where its line falls on the band edge of the primary leg, because the roundings of the measurement bank leave a small part of it at the leg centre (``top-recv-loss-dc-residue``, up to -88.25 dBm with one chain).

CCA and energy detect
~~~~~~~~~~~~~~~~~~~~~

- A level 1 dB under ``ED_THRESH`` reads at the threshold now and then (about 0.4 dB standard deviation, some 333 readings a millisecond) and then stays busy, because clearing needs a reading ``HYST`` (3 dB) under. About 87% of 1 ms signals latch by that estimate, which is the cause of ``top-cca-reaction`` (design review R7-6).
- A change taken only after two readings past the threshold would not fit the one-window reaction, which already takes up to 3.90 us at ``ED_THRESH`` + 1 dB. On other seeds of ``top-cca-reaction``, 171 gave one ED change in a hold and 271 gave three and one reaction of 4.075 us (5 GHz, 80 MHz, primary 0, subchannel 0).
- With few counted blocks the long-window reading rests on one or two blocks of two samples a chain and spreads by several dB (one block: 10% below -5.8 dB, worked from the drop rule). ``top-cca-settle-arrival`` read -59 dBm at -63.25 dBm after a 1023-cycle fine settle on RTL commit 8b4ce31, and passes on RTL commit 3d6e26d, whose figures were not recorded.
- One gain write at the reset settle count drops 8 or 9 of the 30 blocks of the long-window ring, because a block is dropped whenever its 192-tap measurement reaches a settle.
- A window emptied by INIT settles also holds a busy state. With ``SETTLE`` 1023 and a -20 dBm PPDU ignored at the coarse gain (``cca-settle-idle --dbm=-20``, seed 73) the INIT write came before ED went idle in four of six rounds, and CCA went idle 8.3 to 9.5 us after the PPDU, at the first block after the settle.
- A signal that begins in an INIT settle longer than the ring, or less than about 0.75 us before its strobe, sets ED only from the first block after the settle, up to ``SETTLE`` + 326 cycles after the strobe and past one long window of the signal (4.17 us at -59 dBm in ``top-cca-settle-arrival`` on RTL commit 8b4ce31, design review V-3).
- The drop span and the detector spans are generated from ``dv/tests/cases/meas_coef.json`` (``scripts/gen_pwr_tab.py``, ``scripts/meas_step_span.py``), and nothing checks that ``gdf_pwr_tab.vh``, ``gdf_det_defs.vh``, ``GDF_MEAS_LAT`` and the model constants follow a prototype change.
- ``top-sweep`` starts its idle checks after a reception one settle count and one block past one long window, a margin kept from the half-band tree, while its busy and refill checks use the plain window.
- At 20 MHz the sweep's packet just outside the channel is checked only for an idle ED bitmap and idle secondaries, because the specification says nothing of a preamble that leaks in from outside the channel.

Neighbour guard
~~~~~~~~~~~~~~~

- The onset rules act on the rise only, so a turn-on whose splatter alone lifts the primary over the detect threshold while the neighbour leads by less than the margin would count DETECT. The directed tests at -82 to -20 dBm did not show it, and no turn-on steeper than the generator's was driven (design review R3-1).
- At an abrupt turn-on both legs come from the same head of the prototype for about 100 cycles, and a float model gave RISE in 8 of 40 trials at -65 dBm and DETECT in 17 of 40 at -60 dBm. ``top-dir-neighbour-onset`` (36 turn-ons) counted none, but its onsets were not compared with the model's (design review R5-2).
- The hold of 24 updates is not derived for ``SHORT_WIN`` above 16 (``scripts/meas_step_span.py`` gives 15 at the default window and margin), and only the default window was run.
- A neighbour at the transmit mask limit reads 25.75, 23.0 and 21.5 dB above its splatter in the adjacent leg (20, 40 and 80 MHz), so the 16 dB margin leaves 5.5 dB (about 3.4 standard deviations) at 80 MHz. A neighbour with more splatter, or one that clips the ADC, can come within it.
- A primary packet next to a neighbour more than ``NBR_MARGIN`` stronger is not received, as the specification states.
- The neighbour level is the highest reading of the acquisition, so a neighbour that began it and is refused on it sends the acquisition to IGNORE, and a primary that starts meanwhile is acquired again only after the IGNORE or INIT that follows (``top-recv-nbr-lead``, locks up to 5.56 us).
- A neighbour whose hold ran out before its refilling windows held a sample, and which ends before they are full, is blocked only by the level rule on the full windows that follow.

Streams and control
~~~~~~~~~~~~~~~~~~~

- No top-level lock falls on a p20, s20 or p40 beat. OFDM locks fall at TS 1 mod 16 whether the detection or the settled flag comes last (``LOOP.N`` 16 and 32 in ``top-recv-enable-close``), and DSSS locks at 4 mod 16 over 16 start shifts each. The fall of ``ENABLE`` in a lock cycle on a beat is therefore driven at the top with a DSSS lock and shown on p80 and w160 only. ``chz_streams_enable_lock`` drives it on every stream.
- A RIFS PPDU outside ``RANGE`` waits ``WAIT`` plus ``RIFS_WIN`` updates (3.4 us at reset) before INIT, so a legacy PPDU 13 dB weaker 2 us after another locks at 6.58 us and is lost at its L-SIG (``top-probe-rifs-range``). ``top-recv-rifs-range`` shows the same on the stronger side. A second PPDU 8 to 14 dB stronger that is detected rather than saturated locks 6.82 to 6.85 us after its start and fails its L-SIG (3 of 10 pairs), while those that saturate lock within 5.7 us.
- Relock pulses stay more than L apart only while the demodulator names a reception after its ``START`` beat (state machine notes, Relock spacing). A demodulator that reported ahead of its beats could bring two within L, which ``a_relock_spacing`` flags in simulation and nothing in the design prevents.
- A stream whose ``tready`` stays low after its ``tlast`` beat was dropped holds off every swap until a beat is written to it, because the Shadowing rule waits for that ``tlast`` to enter every FIFO.
- A reception lost whole on a stream is shown only by ``RX_NUM`` passing its number (interface specification, merged tags), and behind a ``GAP`` that hides more than 15 receptions the count is known only modulo 16.
- The end of a reception at the reported PPDU end is not proven, because it has no bound in cycles. The ``rx_start`` and ``rx_end`` pairing and the end at ``ENABLE`` low are (``fsm_pair``).
- No top-level test reaches the lock deferral, because the detector timing keeps the queue to ten entries. It is covered by ``fsm_lock_defer``, ``ctlm_fsm_random_1..4`` (8 to 13 deferrals a run), the ``evq_bound`` proof and the assertions of every top-level test.

Verification
~~~~~~~~~~~~

- With one active chain, detection at 10 dB SNR rests on the 100 packets of ``top-detect-mask1`` at 20 MHz (99 of 100, the target exactly), and no 1,000-packet run on one chain was made. The miss (OFDM, -85 dBm) is found with ``RISE_ONE`` at 0, so the 2 dB one-chain rise margin costs it, likely through a later rise in its L-STF (not traced).
- At the top level only the raised-cosine chips of ``top-recv-dsss-typed`` reach the new-term rule of the OFDM plateau test. With the low-passed rectangular chips of ``top-dsss`` and ``top-detect`` the window held through the fine write's blank reads at most 0.62 of the plateau threshold (model trace, 25 PPDUs), so those tests do not depend on the rule.
- No top-level test shows the DSSS typing fault that the half-valid rule and the raised threshold of the OFDM plateau mend. ``top-recv-dsss-typed`` and the ``top-recv-dsss-chains`` lines pass on the RTL before and after them. In the model trace of the earlier RTL the run that starts when the windows resume after the fine write's blank reaches 8 or 9 at about 1,085 cycles after the SYNC start, then ends as the windows fill (about 0.3 to 0.7 of the threshold on full windows), three samples before the template hit near 1,135 cycles, so no detection follows. A probe outside the test lists drove 162 DSSS PPDUs at -57.6 to -55.6 dBm on that RTL (seeds 118 and 181 to 186, two to four chains at 20 and 40 MHz, roll-off 0 to 1, the 3-tap channel with CFO and a flat channel alike on every chain with carrier phases 0 to 75 degrees, power fixed at either end of the range), and none was typed OFDM. The rule is checked by the unit cases ``ofd_partial_raised`` and ``ofd_blank_refill``, which fail on the RTL before it.
- ``top-recv-dc-ignore-enable`` cannot place the acquisition after its last gain write across the L-STF end. LISTEN follows the rise of ``ENABLE`` by ``FLUSH`` (2,560 cycles at reset), so with the rise after *p* every write comes after *p* + 2,560. ``top-recv-dc-ignore-ltf`` sets ``ENABLE`` again before the PPDU to reach that acquisition. At the reset configuration a lock can follow only when the acquisition holds at most about 25 L-LTF samples, and its eight reset-configuration cases (six of them locked) pass on the RTL before the loss-power mend (estimates of 12 to 43 LSB at the gain hold, IGNORE left in time). Only the cases with ``WATCHDOG`` 600, which enter IGNORE just after the load, fail there. In runs of the same stimulus outside the test lists on that RTL at the reset configuration (seeds 301 to 303 at -59.7 dBm and 307 at -65 dBm), 1 of 60 straddling cases, 29 of them locked, held IGNORE past its bound, and so did 2 of 43 locked cases whose acquisition ended before the L-STF end, where the loop ran on the L-LTF up to the lock. A PPDU weak enough to be detected late was not tried, because below -70 dBm its IGNORE loss level is ``LOSS_THRESH`` (-90 dBm), which a residual 20 dB under the packet does not reach.
- ``top-recv-dc-cut-short-chains`` (no RFIC offset, four chains and one) passes on the RTL before the DC-loop hold as well, so the estimate dragged by the packet, which kept 2 of 12 such PPDUs past the LISTEN bound in an earlier probe, is not shown at the top level. ``top-recv-dc-cut-short-steps`` fails on that RTL.
- ``make eqy-evt`` no longer elaborates, because its wrappers name the ``nbr_seen`` output that the neighbour level replaced (formal notes). It is outside CI and was not run.
- ``make eqy-ofd`` and ``eqy-ofd_one_chain`` fail at their black-box check, because ``gdf_ofd_chain.v`` differs from ``EQY_BASE`` with the new-term output. They proved the four-lane restructuring of the ``gdf_ofd`` sums on the RTL before the plateau new-term rule, and nothing proves the current ``gdf_ofd`` against a base (formal notes, Equivalence of restructured RTL).
- The loss of an OFDM reception before its report rises at *x* - *t0* - *E* = 15 mod 16 (state machine notes, Loss hold-off) in 47 of the 48 losses of the ``top-recv-loss-early-bound`` lines, so these reach *E* - 1 (at once) and *E* + 15 (waits) but never a loss at *x* - *t0* = *E* itself, the first cycle that waits. The unit test ``fsm_loss_early`` drives a loss in that cycle at the reset values.
- ``a_run_needs_term`` takes the every-chain new-term flag from ``gdf_ofd`` itself, so a fault in that reduction escapes it. At the top level every gain write strobes all active chains in one cycle, so ``top-recv-dsss-typed`` cannot reach such a fault either. Only ``ofd_blank_plateau_chain`` and ``ofd_blank_one_chain`` see it (Deliberate test bugs in the top-level verification notes).
- ``top-recv-step2-rms`` sees a DC estimate kept through a gain write on 2 of its 56 PPDUs, one of them at 1.50 dB. Its margin against that fault rests on the few late steps 2 of its seed, and ``adc_dc_settle_clear`` is the direct check.
- ``top-recv-late-relock`` takes the expected LATE_RELOCK count from where the ``RELOCK`` tags land. The placement against the history read, an internal time, is checked only by the scoreboard against the model and by ``gcl_relock_edge``.
- Verilator 5.052 reads the first instance's signal for ``$past()`` inside a generate loop, so the checkers keep explicit previous-value registers.
- Counter saturation is tested at 4 bits on the counter bank, not on the 32-bit counters, which have no preset path. Their saturation cover points are excluded.
- ``make ci`` runs the coverage-set tests only in the ``-O1`` coverage build, so a fault seen only at ``-O2`` would be missed there. ``make test`` runs them on the ordinary builds.
- The scoreboard does not compare ``tdata`` of legs outside the channel or of beats within 1300 cycles of a reset or a route change, which the specification leaves undefined, and it runs on the four-chain build only.
- The whole-block model shares the unit notes' reading, so a fault that a note and its model share is not caught at the top (``top-cca-reaction`` and the neighbour tests are such cases).
- The sweep, CCA and random tests compare ports with the model only through the scoreboard.
- The random test keeps ``ENABLE`` low for at least L + 1 us, so a short ``ENABLE`` pulse is not drawn, because the stream monitor allows one ``TS`` jump per fall of ``ENABLE``.
- The control model and the RTL of ``gdf_gcl`` differ for a write that strobes exactly in the settle-end cycle *s* + S of the previous one (the model pulses ``settle_end`` and ``settle_done`` of the previous write), so the random stimulus avoids that cycle and it is not checked.
- The control model cancels a pending fine write of ``gdf_gcl`` when ``run`` is low in *c* + 1 or *c* + 2 and the RTL does not, so the random stimulus avoids it and the case is not checked.
- For an HE-SIG-B without an accepted HE-SIG-A, ``gdf_fsm`` relocks with bandwidth 0 where the control model takes the last stored one, because the notes leave it open, so the stimulus never sends it.
- IGNORE reached by a watchdog of a phase that started from IGNORE drops the end stored by the earlier reception in the control model and keeps it in the RTL, so the state machine test holds ``evt_sat`` and ``evt_rise`` steady in IGNORE while an end is stored.

Synthesis and layout
~~~~~~~~~~~~~~~~~~~~

- Four layout units are above the 40,000 cells past which the requirements take a block in parts (``gdf_ofd`` 49,715, ``gdf_pwr`` 59,375, ``gdf_chz_b_rail`` 54,676 at synthesis, ``gdf_chz_streams`` 64,274 cells with tap cells after layout). They go whole and are not split into their submodules, because each routes within the memory of our machines (``gdf_chz_streams`` took 20.6 GB of 24 GB).
- Synthesis reads the design with the yosys frontend while every other tool uses slang and Verilator, and only the channelizer is compared (``make synth-frontend-check``).
- The netlist check compares zero lanes for a zero input, so it finds unknown or stuck lanes but not a wrong coefficient.
- Timing before placement sees nets between kept modules unbuffered, so a high fan-out net of the top (the swap strobe, the configuration fields) carries its full load on one driver.
- A data-tree stage mapped in its layout units is larger than mapped whole (stage A 186,651 against 140,490 cells, stage B 110,389 against 75,070), so ``make synth`` maps each stage whole (2,363,785 cells at RTL commit 9955895, 2,551,123 with every leaf kept at 4c77337). An area-only abc mapping left the split within 4% to 8% but was not adopted, because it changes every unit.
- A unit laid out alone takes its port delays from the clock of the first register OpenSTA lists, so a flop whose clock arrives earlier sees its input hold check read optimistic by up to the unit's clock arrival spread (90.2 to 180.2 ps over both corners in the routed ``gdf_chz_a_sum1``, one corner alone not measured).
- The skew between the reference flops of two neighbouring units in the chip is not budgeted and is left to the clock tree of the chip.
- The fast library drops a non-unate arc of XOR, XNOR and half-adder cells in OpenSTA, so a fast-corner hold slack of a few picoseconds through such cells can read about 1 ps per cell optimistic.

Not yet done
------------

- The four-chain design is not timed flat, because OpenSTA stopped at 16.8 GB. ``make synth-timing-hier`` times the trees alone and the rest with timing models, within 1.6 ps of flat on the one-chain netlist.
- The four-chain margin of +696.6 ps before placement (``make synth-timing-hier``, RTL commit 410b72e, a ``gdf_pwr`` path that read +1003.9 ps in the run of RTL 0a72ef7 with the unit unchanged) was not checked after placement.
- No unit was synthesized alone after the GUARD, MARGIN, LOCK_TIME, DC_ACQ_LEN and SAMPLES fields were added. The one-chain synthesis of RTL commit 410b72e times them in place, every unit at least +1226.2 ps (``gdf_ofd``, ``make synth SYN_CHAINS=1``).
- ``make pnr`` lays out the one-chain build unit by unit, and 21 of its 25 units meet every layout check at both corners on RTL this revision holds (``gdf_reset_sync``, ``gdf_cca``, ``gdf_csr``, ``gdf_dss``, ``gdf_evt``, ``gdf_fsm``, ``gdf_gcl``, ``gdf_adc``, ``gdf_ofd``, ``gdf_pwr``, ``gdf_chz_streams``, ``gdf_chz_a_line``, ``gdf_chz_d``, ``gdf_chz_meas_seq``, ``gdf_chz_b_seq``, ``gdf_chz_meas_seg``, ``gdf_chz_tree_rot``, ``gdf_chz_a_out``, ``gdf_chz_meas_rot``, ``gdf_chz_a_sum1``, ``gdf_chz_meas_out``). The hold slack of ``gdf_fsm`` at the slow corner is +0.1 ps.
- The four larger channelizer units ``gdf_chz_a_sum0``, ``gdf_chz_b_rail``, ``gdf_chz_c`` and ``gdf_chz_meas_branch`` have no layout run on the release RTL or later. Each takes one to two hours and 7 to 16 GB here, so two at most run side by side.
- The data tree stages B to D keep their time-shared generic multipliers.
- The two chain combiners of ``gdf_pwr`` are not shared, because one would move ``long_valid`` by three cycles, nor the two log converters of an engine, because a sample that closes a long block needs 17 conversions in 16 cycles (power notes, section "Resources").
- The complex multiplier of ``gdf_ofd_chain`` keeps three real products, because the 18 real products of a sample must end in cycle 9.
- Two windows stay fixed without a register, the 4 us age of the rise reference (80 short updates, the depth of the power unit's delay line) and the 512-cycle spacing of the saved DC estimates. Fields for them would need a read offset into the power history and a programmable snapshot counter.
