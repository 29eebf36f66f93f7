Formal verification
===================

Every proof has its own formal top in ``dv/formal``, which instantiates the
RTL unchanged at a small size, leaves every other input free, holds reset for
the first two cycles and states its properties as immediate assertions.
Targets are named ``p_*``, and helper invariants that make an induction go
through are named ``h_*`` and proven with them. The five tops that hold
``gdf_fsm`` include its instance from ``dv/formal/gdf_fsm_formal_inst.svh``,
which takes the inputs by name from the top and leaves ``evt_nbr_seen`` free.

A FIFO or queue property is stated on a tracked word. A free input ``watch``
picks one write, the top records what that word must carry and how many words
are ahead of it, and asserts what leaves when that count reaches zero. The
solver may pick any write, so no word is lost, duplicated or reordered.

Jobs
----

``make formal`` runs every job and reports each on its own line, ``make
formal-<job>`` runs one, and CI runs each job as its own entry of
``dv/ci_checks.list``. Every proof is unbounded. The pdr jobs (yosys-abc) need
no helpers. The k-induction jobs (yices through yosys-smtbmc) pass the base
case and the induction step, with a base-case depth set so that the
deliberate test faults give a counterexample rather than an undecided
induction. A job passes only on PASS. An undecided induction, a time-out
(``FORMAL_TIMEOUT``, 900 s) and a missing tool fail it.

.. list-table::
   :header-rows: 1

   * - job
     - RTL and size
     - engine
     - proven
   * - ``agc_lock``
     - ``gdf_gcl`` (two chains) and ``gdf_fsm``, configuration held constant
     - k-induction, depth 10
     - lock only when settled, no gain strobe while a stream reception is open
   * - ``fsm_loss``
     - ``gdf_fsm``
     - k-induction, depth 6
     - return from a loss within the bound of the decode limit, from IGNORE in the next cycle, and the IGNORE loss level (``ign_loss_en`` only in IGNORE, ``ign_loss_dbm`` the reference minus 20 dB limited at -2048, the reference only rising or restarting)
   * - ``chz_fifo``
     - ``gdf_chz_fifo``, 4 words of 4 bits
     - abc pdr
     - ``empty`` and ``full`` match the words held, every word leaves in order of writing with its data
   * - ``chz_fifo16``
     - ``gdf_chz_fifo``, 16 words of 8 bits (the stream depth)
     - k-induction, depth 40
     - the same, with helpers on the pointers and the slot of the tracked word
   * - ``chz_out``
     - ``gdf_chz_out``, one chain, its 16-word FIFO
     - k-induction, depth 24
     - ``tvalid`` matches the beats held, ``ovf_inc`` follows every dropped beat, and every written beat leaves in order with its own ``TS``, ``RX_NUM`` and lane (masked in the write cycle) and exactly the tags of the stream rules, the starts and lasts behind it read in cursor order (``START``, ``tlast``, ``ABORT``, ``RELOCK``, ``OFDM_EN``, ``DSSS_EN``, ``GAP``)
   * - ``chz_evq``
     - ``gdf_chz_evq``, 11 entries
     - abc pdr
     - every lock and close is applied once, in order of arrival (a close ahead of a lock of the same cycle), with its number, kind and abort flag, and the cursor state follows the applied entries
   * - ``csr_swap``
     - ``gdf_csr``, one chain, free ``swap``, behind ``gdf_reset_sync``
     - k-induction, depth 10
     - no active field changes except in the cycle after a swap, a swap copies every program word as it was before a write of the same cycle, the registers and the APB port leave reset together on the third edge after the reset input rises, no APB transfer completes in reset, and an access phase in the first cycle after reset completes there
   * - ``fsm_pair``
     - ``gdf_fsm``
     - abc pdr
     - ``rx_lock`` and ``rx_close`` alternate, ``rx_start`` and ``rx_end`` alternate, ``rx_start`` falls inside an open stream reception, a stream close while the MAC reception is open carries ``rx_end``, and ``ENABLE`` low ends an open reception in the next cycle (``rx_end`` with reason disable, and ``rx_close``)
   * - ``swap_idle``
     - ``gdf_fsm``, ``gdf_chz_evq`` and five ``gdf_chz_out`` (one chain each), free ``commit_pending``
     - abc pdr
     - a swap happens only with a pending commit, ``ENABLE`` set, the state machine in LISTEN or IGNORE, no stream or MAC reception open, the event queue empty, no reception open at the cursor, and no applied close not yet written to its FIFO (also behind dropped beats), and a pending swap is taken in the first cycle in which all of these hold
   * - ``evq_bound``
     - ``gdf_fsm`` and ``gdf_chz_evq`` (11 entries), free detectors and reports, a timestamp that counts
     - abc pdr, with a k-induction engine of depth 52 beside it for counterexamples
     - no push into the event queue is ever lost (``queue_lost`` never high), whatever the detector timing

``make formal`` passed every job in 112 s of wall time on the RTL of commit
8b4ce31, on a shared machine. A job expected to fail would be listed in
``dv/known_failures.txt`` as ``formal-<job>`` and reported as ``KNOWN``. No
job is listed.

Reception tags end to end
-------------------------

The delivery of the ``START`` and ``tlast`` tags of every reception is proven
in three parts, split at the unit ports:

- ``fsm_pair`` guarantees that ``rx_lock`` and ``rx_close`` alternate, a close
  first when both come in one cycle;
- ``chz_evq`` assumes that alternation and a queue that never overflows, and
  guarantees that ``cursor_start`` and ``cursor_last`` come once per lock and
  close, in the same order, and alternate;
- ``chz_out`` assumes nothing of the cursor, and guarantees that the starts
  and lasts in the window of every admitted beat reach exactly one word (the
  beat itself, or the next written beat after a drop), with the tags of the
  merged-tag rule of the interface specification (the first event a last
  gives ``tlast``, the latest a start gives ``START``).

Together they give the merged cases their order. A close and the next lock on
one beat read as the close first, and a reception whose lock and close both
reach one word shows no tag and is seen through ``RX_NUM``. The bound checker
of each stream adds the demodulator's view in simulation: a ``START`` alone
finds the stream closed, a ``tlast`` finds it open, and a beat without
``START`` carries the kind of the reception open before it.

Assumptions and limits
----------------------

- ``chz_evq`` and ``swap_idle`` assume ``queue_lost`` low. ``evq_bound``
  discharges that for the state machine of the design with free detectors,
  because a lock is taken only with room for it and its close (``evq_room``).
- ``fsm_loss`` proves the IGNORE exit from ``evt_loss`` and the level handed
  to ``gdf_evt``. That ``gdf_evt`` raises loss from that level within
  ``LOSS_HOLD`` + 3 cycles is checked in simulation only (``evt_ign_loss``,
  ``evt_random``), and the bound from the end of a packet also rests on the
  power unit and the leg delay, which no proof covers.
- ``swap_idle`` restates the ``streams_idle`` expression over its own five
  streams, because ``gdf_chz`` with its trees is too large for the proof. The
  expression in ``gdf_chz`` is checked in simulation only (``a_idle_drained``).
- ``fsm_pair`` proves only the end of a reception by ``ENABLE`` low. A normal
  end comes at the reported PPDU end, up to 2^23 cycles ahead, so it has no
  bound in cycles, and a loss ends a reception within the bound of
  ``fsm_loss``.
- The FIFO proofs run with words of 4 and 8 bits. Every bit of a word is
  handled alike, so the width is not expected to matter.
- ``csr_swap`` takes its reset through ``gdf_reset_sync``, so the registers
  and the APB port leave reset together in cycle 5. The solver cannot show a
  metastable first stage, but it shows that the release copy equals the
  synchronized reset in every cycle, so a copy from the first or the third
  stage fails (faults 10 and 11).
- Gating the APB logic of ``gdf_csr`` with the synchronized reset instead of
  the copy behaves the same, so no proof or simulation can catch it (as a
  fault on ``csr_swap`` it passes). Only the timing report of ``make synth``
  shows the data logic on the reset net.
- ``csr_swap`` leaves ``swap`` free. That a swap needs a pending commit is
  proven in ``swap_idle``.

Equivalence of restructured RTL
-------------------------------

Restructured RTL is proved equivalent to the revision before it with eqy
(``make eqy-<proof>``, or ``make eqy`` for every proof of ``dv/eqy``).
``dv/eqy/run_eqy.sh`` takes ``rtl/`` of ``EQY_BASE`` as the gold design
(default ``d7bb93c``, the revision the clean-up was merged onto, whose commits
were first proved against ``89ecacf``). A proof passes only when every
partition is proved. Unchanged submodules are black boxes, and the script
fails the proof when one of their files differs from ``EQY_BASE``. Partitions
are per net, because whole units split per bit run for about an hour on a
loaded machine (``gdf_pwr`` at one chain gives 12,968 partitions).

.. list-table::
   :header-rows: 1

   * - proof
     - gold and gate
     - result
   * - ``evt``
     - ``gdf_evt`` fed ``cfg_short_win``, against the new ``gdf_evt`` fed the window clamped as ``gdf_pwr`` clamps it (``gdf_evt_gold.v`` and ``gdf_evt_gate.v`` hold the two with the old ports)
     - proved
   * - ``pwr``, ``pwr_one_chain``
     - ``gdf_pwr`` at four and one chains, engines, history, combiners and RAM wrapper as black boxes, the new ``short_win`` output against the old internal clamped window
     - proved
   * - ``ofd``, ``ofd_one_chain``
     - ``gdf_ofd`` at four and one chains, the chain engines and RAM wrapper as black boxes
     - proved
   * - ``gcl_chain``
     - ``gdf_gcl_chain``, whose LNA search loop index now has a default
     - proved

Together ``evt`` and ``pwr`` cover the move of the window clamp into
``gdf_pwr``. A copy with that clamp at 31, or with two lanes of a ``gdf_ofd``
sum swapped, fails its proof.

Concurrent checkers
-------------------

Each proven property is also written as concurrent SVA in a bound checker,
which runs with ``--assert`` in the unit tests named and in every top-level
test.

.. list-table::
   :header-rows: 1

   * - proof
     - checker and assertions
     - unit tests
   * - ``chz_fifo``
     - ``gdf_chz_fifo_sva``: ``a_words_held``, ``a_word_order`` (a shift-register model of the words)
     - ``chz``, ``chz_streams``
   * - ``chz_out``
     - ``gdf_chz_out_sva``: ``a_valid_held_beats``, ``a_beat_tags``, ``a_drop_rule``, and for merged tags ``a_start_after_last``, ``a_last_closes_open``, ``a_abort_on_last``, ``a_start_kind``, ``a_open_kind``
     - ``chz``, ``chz_streams``
   * - ``chz_evq``
     - ``gdf_chz_evq_sva``: ``a_queue_count``, ``a_one_applied``, ``a_entry_order``, ``a_lock_fields``, ``a_close_fields``, ``a_cursor_open``
     - ``chz``, ``chz_streams``
   * - ``csr_swap``
     - ``gdf_csr_sva``: ``a_active_only_on_swap``, ``a_swap_copies_program``, ``a_swap_needs_request``
     - ``csr``
   * - ``fsm_pair``
     - ``gdf_fsm_pair_sva``: ``a_lock_after_close``, ``a_close_after_lock``, ``a_start_after_end``, ``a_end_after_start``, ``a_start_in_stream``, ``a_end_with_close``, ``a_mac_in_stream``, ``a_disable_ends``, ``a_disable_closes``
     - ``fsm``
   * - ``swap_idle``
     - ``gdf_fsm_sva``: ``a_swap_gate``, and ``gdf_chz_sva``: ``a_idle_drained`` over all five streams
     - ``fsm``, ``chz``, ``chz_streams``
   * - ``fsm_loss`` (IGNORE)
     - ``gdf_fsm_sva``: ``a_ignore_loss_exit``, ``a_ignore_loss_en``, ``a_ignore_loss_level``
     - ``fsm``
   * - ``evq_bound``
     - ``gdf_fsm_sva``: ``a_lock_room``, ``a_defer_no_lock``, and ``gdf_top_sva``: ``evq_total_fits`` (queue count, pushes of the cycle and the close owed by an open stream at most eleven), ``lock_with_room``
     - ``fsm``, every top-level test

Deliberate test faults
----------------------

These are deliberate test bugs, one line each, listed in
``dv/formal/faults.tsv``. ``make formal-faults`` applies each to a copy of the
tree under ``build/formal_faults/<id>/``, never to the product, and runs the
job named. A fault is caught only when the job ends in FAIL with a
counterexample. A helper that fails in the base case is a real trace that
breaks an invariant written from the stream rules, so it counts as well.

Every fault was caught in its last run (``python3 dv/formal/run_faults.py
<ids>``). Fault 12 takes about 4 minutes, for the k-induction engine to reach
the overflow at step 49, and fault 13 needs the ``fsm_loss`` depth of 6.

.. list-table::
   :header-rows: 1

   * - fault
     - job
     - change
     - failed assertions
   * - 1
     - ``chz_fifo``
     - ``gdf_chz_fifo`` writes the slot at the read pointer
     - ``p_token_order``, ``h_slot``
   * - 2
     - ``chz_out``
     - ``gdf_chz_out`` keeps the tags of a written beat pending
     - ``h_pending``
   * - 3
     - ``chz_out``
     - ``gdf_chz_out`` drops a beat into a full FIFO that pops in the same cycle
     - ``p_drop_counted``, ``h_count``, ``h_pointers``, ``h_pending``
   * - 4
     - ``chz_evq``
     - ``gdf_chz_evq`` writes a lock into the slot of a close of the same cycle
     - ``p_last_open``
   * - 5
     - ``csr_swap``
     - ``gdf_csr`` copies program to active on any configuration write
     - ``p_active_on_swap``
   * - 6
     - ``fsm_pair``
     - ``gdf_fsm`` gives ``rx_end`` on every abnormal end
     - ``p_end_open``
   * - 7
     - ``swap_idle``
     - ``gdf_chz_out`` no longer counts a close in the tag register as waiting
     - ``p_swap_drained``
   * - 8
     - ``chz_fifo16``
     - as fault 1
     - ``h_slot``
   * - 9
     - ``csr_swap``
     - ``gdf_csr`` copies a program write of the swap cycle
     - ``p_swap_copies``
   * - 10
     - ``csr_swap``
     - ``gdf_reset_sync`` takes the release copy from the first stage
     - ``p_release_with_reset``
   * - 11
     - ``csr_swap``
     - ``gdf_reset_sync`` takes the release copy from the third stage, the reset net
     - ``p_release_with_reset``
   * - 12
     - ``evq_bound``
     - ``gdf_fsm`` locks without looking at ``evq_room``
     - ``p_queue_never_lost``
   * - 13
     - ``fsm_loss``
     - ``gdf_fsm`` drops the limit of the IGNORE loss level at -2048
     - ``p_ignore_loss_level``
   * - 14
     - ``csr_swap``
     - ``gdf_reset_sync`` drives the reset net from the second stage
     - ``p_release_third_edge``, ``p_release_with_reset``
   * - 15
     - ``chz_out``
     - ``gdf_chz_out`` keeps a start through a later last when it merges events, so a reception locked and closed before a beat still raises ``START``
     - ``h_offer``
   * - 16
     - ``swap_idle``
     - ``gdf_chz_out`` no longer counts a close behind dropped beats as waiting
     - ``p_swap_drained``

Faults 2, 5 and 6 were also applied by hand to copies of the tree and run in
simulation, where the concurrent checkers fail on them: fault 2 in
``chz_streams_backpressure`` (``a_beat_tags``), fault 5 in ``csr_commit``
(``a_active_only_on_swap``) and fault 6 in ``fsm_loss`` built without
``gdf_fsm_sva``, whose ``a_abort_count`` fails first otherwise
(``a_end_after_start``).
