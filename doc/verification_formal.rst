Formal verification
===================

Every proof has its own formal top in ``dv/formal``. The top instantiates
the RTL unchanged at a small size, leaves every other input free, holds
reset for the first two cycles and states its properties as immediate
assertions in one clocked block. Targets are named ``p_*``. Helper
invariants that make an induction go through are named ``h_*`` and are
proven with the targets. Where a property needs history, the top keeps
it in its own counters and flags (a tracked word, an occupancy count, a
reception that is open), so each assertion is a single expression.

A tracked word stands for every word. A free input ``watch`` picks one
write, the top records what the word must carry and how many words are
ahead of it, and asserts what leaves when that count reaches zero.
Because the solver may pick any write, the proof covers every word: none
is lost, duplicated or reordered.

Jobs
----

``make formal`` runs every job and reports each on its own line.
``make formal-<job>`` runs one, and CI runs each job as its own entry
of ``dv/ci_checks.list``. Every proof is unbounded. The pdr jobs need
no helpers. The k-induction jobs pass both the base case and the
induction step, and the base-case depth is set so that the deliberate
test faults below give a counterexample rather than an undecided
induction.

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
     - ``tvalid`` matches the beats held, ``ovf_inc`` follows every dropped beat, and every written beat leaves in order with its own ``TS``, ``RX_NUM`` and lane (masked in the write cycle) and exactly the tags of the stream rules (``START``, ``tlast``, ``ABORT``, ``RELOCK``, ``OFDM_EN``, ``DSSS_EN``, ``GAP``)
   * - ``chz_evq``
     - ``gdf_chz_evq``, 11 entries
     - abc pdr
     - every lock and close is applied once, in order of arrival (a close ahead of a lock of the same cycle), with its number, kind and abort flag, and the cursor state follows the applied entries
   * - ``csr_swap``
     - ``gdf_csr``, one chain, free ``swap``, behind ``gdf_reset_sync``
     - k-induction, depth 10
     - no active field changes except in the cycle after a swap, a swap copies every program word as it was before a write of the same cycle, and no APB transfer completes in reset or in the first cycle after reset
   * - ``fsm_pair``
     - ``gdf_fsm``
     - abc pdr
     - ``rx_lock`` and ``rx_close`` alternate, ``rx_start`` and ``rx_end`` alternate, ``rx_start`` falls inside an open stream reception, a stream close while the MAC reception is open carries ``rx_end``, and ``ENABLE`` low ends an open reception in the next cycle (``rx_end`` with reason disable, and ``rx_close``)
   * - ``swap_idle``
     - ``gdf_fsm``, ``gdf_chz_evq`` and five ``gdf_chz_out`` (one chain each), free ``commit_pending``
     - abc pdr
     - a swap happens only with a pending commit, ``ENABLE`` set, the state machine in LISTEN or IGNORE, no stream or MAC reception open, the event queue empty, no reception open at the cursor, and no applied close that has not yet reached the FIFO, and a pending swap is taken in the first cycle in which all of these hold
   * - ``evq_bound``
     - ``gdf_fsm`` and ``gdf_chz_evq`` (11 entries), free detectors and reports, a timestamp that counts
     - abc pdr, with a k-induction engine of depth 52 beside it for counterexamples
     - no push into the event queue is ever lost (``queue_lost`` never high), whatever the detector timing

The k-induction jobs use yices through yosys-smtbmc, and the pdr jobs use
yosys-abc. A job that ends in anything but PASS fails, an undecided
induction and a time-out (``FORMAL_TIMEOUT``, 900 s) included. A missing
tool fails the job with ``missing tool``.

.. list-table:: proof times, one ``make formal`` run, jobs one after another
   :header-rows: 1

   * - job
     - wall time
   * - ``agc_lock``
     - 2 s
   * - ``fsm_loss``
     - 2 s
   * - ``chz_fifo``
     - 1 s
   * - ``chz_fifo16``
     - 32 s
   * - ``chz_out``
     - 13 s
   * - ``chz_evq``
     - 1 s
   * - ``csr_swap``
     - 6 s (depth 10, ``make formal-csr_swap``)
   * - ``fsm_pair``
     - 4 s
   * - ``swap_idle``
     - 7 s
   * - ``evq_bound``
     - 10 s

The whole ``make formal`` took 75 s before ``evq_bound`` was added and the
``fsm_loss`` depth went to 6. The last run with both, on a loaded machine,
took 160 s (``fsm_loss`` 4 s, ``evq_bound`` 10 s, the other times longer than
above).

Reception tags end to end
-------------------------

The delivery of the ``START`` and ``tlast`` tags of every reception is
proven in three parts, split at the unit ports:

- ``fsm_pair`` guarantees that ``rx_lock`` and ``rx_close`` alternate, a
  close first when both come in one cycle;
- ``chz_evq`` assumes that alternation and a queue that never overflows,
  and guarantees that ``cursor_start`` and ``cursor_last`` come once per
  lock and close, in the same order, and alternate;
- ``chz_out`` assumes nothing of the cursor, and guarantees that the
  tags in the window of every admitted beat reach exactly one word, the
  beat itself or the next written beat after a drop.

These parts do not make every reception show as its own ``START`` and
``tlast`` pair on a stream. The stream rules merge tags in two places.
Two cursor events in the window of one beat fall on that beat, and the
tags of dropped beats are ORed into the next written beat. A reception
whose lock and close both fall inside the window of one beat, or whose
beats are all dropped, therefore shares its ``START`` and ``tlast`` with
the beat that carries the neighbouring reception's tags.

Assumptions and limits
----------------------

- ``chz_evq`` and ``swap_idle`` assume ``queue_lost`` low. ``evq_bound``
  discharges that assumption for the state machine of the design: a lock
  is taken only with room for it and its close (``evq_room``), so the
  queue cannot fill whatever the detectors do. The proof needs no
  detector timing. Before the room rule it assumed 274 quiet cycles after
  each restart and did not decide in 20 minutes.
- ``fsm_loss`` proves the IGNORE exit from ``evt_loss`` and the level
  the state machine hands to ``gdf_evt``. That ``gdf_evt`` raises loss
  from that level within ``LOSS_HOLD`` + 3 cycles is checked by the unit
  bench of ``gdf_evt`` against its cycle model (``evt_ign_loss``,
  ``evt_random``), not proven. The bound from the end of a packet also
  rests on the power unit and the leg delay, which no proof covers.
- ``swap_idle`` restates the ``streams_idle`` expression of ``gdf_chz``
  over its own five streams, because ``gdf_chz`` with its trees is too
  large for the proof. The expression in ``gdf_chz`` itself is checked
  only in simulation (``a_idle_drained``).
- Of the ways a reception ends, ``fsm_pair`` proves only the one for
  ``ENABLE`` low. A normal end comes at the reported PPDU end, which the demodulator may put
  up to 2^23 cycles ahead, so there is no bound in cycles to prove. A loss
  ends it within the bound that ``fsm_loss`` proves.
- The FIFO proofs run with words of 4 and 8 bits. Every bit of a word is
  handled alike, so the width is not expected to matter.
- ``csr_swap`` takes its reset through ``gdf_reset_sync``, so the
  registers leave reset in cycle 4 and the APB port in cycle 5. The solver
  cannot show a metastable first stage. It shows that the port releases one
  cycle after the registers, which covers the case where the first stage
  resolves late for one of its two loads.
- ``csr_swap`` leaves ``swap`` free. That a swap needs a pending commit
  is proven in ``swap_idle``, where the state machine drives it.

Known failures
--------------

A job that is expected to fail is listed in ``dv/known_failures.txt`` as
``formal-<job>`` with its reason, and in the known issues. ``make formal``
then reports it as ``KNOWN`` and does not fail, and the CI runner does
the same for the job's own entry. No job is listed today.

Concurrent checkers
-------------------

Each proven property is also written as concurrent SVA in a bound
checker, which runs with ``--assert`` in the unit tests named and in
every top-level test.

.. list-table::
   :header-rows: 1

   * - proof
     - checker and assertions
     - unit tests
   * - ``chz_fifo``
     - ``gdf_chz_fifo_sva``: ``a_words_held``, ``a_word_order`` (a shift-register model of the words)
     - ``chz``, ``chz_streams``
   * - ``chz_out``
     - ``gdf_chz_out_sva``: ``a_valid_held_beats``, ``a_beat_tags``, ``a_drop_rule``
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
``dv/formal/faults.tsv``. ``make formal-faults`` applies each to a copy of
the tree under ``build/formal_faults/<id>/``, never to the product, and
runs the job named. A fault counts as caught only when the job ends in
FAIL with a counterexample. The last run of all of them caught the first
nine. Faults 10 and 11 were added with the reset release of the register
port, and faults 5, 9, 10 and 11 were then run again
(``python3 dv/formal/run_faults.py 5 9 10 11``) and caught. Faults 12 and 13
were added with the IGNORE loss level and the event queue room, and run
alone (``python3 dv/formal/run_faults.py 12 13``) and caught. Fault 12
takes about 4 minutes, the time the k-induction engine needs to reach the
overflow at step 49, and fault 13 needed the ``fsm_loss`` depth of 6. A helper
that fails in the base case is a real trace that breaks an invariant
written from the stream rules, so it counts as well.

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
     - ``p_no_transfer_at_release``
   * - 11
     - ``csr_swap``
     - ``gdf_csr`` gates APB with the synchronized reset instead of the release copy
     - ``p_no_transfer_at_release``
   * - 12
     - ``evq_bound``
     - ``gdf_fsm`` locks without looking at ``evq_room``
     - ``p_queue_never_lost``
   * - 13
     - ``fsm_loss``
     - ``gdf_fsm`` drops the limit of the IGNORE loss level at -2048
     - ``p_ignore_loss_level``

Three of the faults were also applied by hand to copies of the tree and
run in simulation, to show that the concurrent checkers fail on them.

.. list-table::
   :header-rows: 1

   * - fault
     - test
     - failed assertion
   * - 2
     - ``chz_streams_backpressure``
     - ``a_beat_tags``
   * - 5
     - ``csr_commit``
     - ``a_active_only_on_swap``
   * - 6
     - ``fsm_loss``, built without ``gdf_fsm_sva`` (its ``a_abort_count`` fails first otherwise)
     - ``a_end_after_start``

