Formal verification
===================

Every proof has its own formal top in ``dv/formal``. It holds the RTL
unchanged at a small size, leaves every other input free, holds reset for two
cycles and states immediate assertions, targets ``p_*`` and induction helpers
``h_*`` (proven with them). The five tops with ``gdf_fsm`` include
``dv/formal/gdf_fsm_formal_inst.svh``, which leaves ``evt_nbr_seen`` free.
A FIFO or queue property tracks one word picked by a free input ``watch``, and
checks what leaves when the count of words ahead of it reaches zero.

Jobs
----

``make formal`` runs every job, ``make formal-<job>`` one, and CI runs each
as an entry of ``dv/ci_checks.list``. Every proof is unbounded. The pdr jobs
(yosys-abc) need no helpers. The k-induction jobs (yices through
yosys-smtbmc) have a base-case depth at which the deliberate test faults give a
counterexample. A job passes only on PASS, and an undecided induction, a
time-out (``FORMAL_TIMEOUT``, 900 s) or a missing tool fails it.

.. csv-table::
   :header: "job", "RTL and size", "engine", "proven"

   "``agc_lock``", "``gdf_gcl`` (two chains) and ``gdf_fsm``, configuration held constant", "k-induction, depth 10", "lock only when settled, no gain strobe while a stream reception is open"
   "``fsm_loss``", "``gdf_fsm``", "k-induction, depth 6", "return from a loss within the bound of the decode limit, from OFDM_SIG in the next cycle for a loss before the L-SIG can have ended (at the reset ``LOSS_HOLD``), from IGNORE in the next cycle, and the IGNORE loss level (``ign_loss_en`` only in IGNORE, ``ign_loss_dbm`` the reference minus 20 dB limited at -2048, the reference only rising or restarting)"
   "``chz_fifo``", "``gdf_chz_fifo``, 4 words of 4 bits", "abc pdr", "``empty`` and ``full`` match the words held, every word leaves in order of writing with its data"
   "``chz_fifo16``", "``gdf_chz_fifo``, 16 words of 8 bits (the stream depth)", "k-induction, depth 40", "the same, with helpers on the pointers and the slot of the tracked word"
   "``chz_out``", "``gdf_chz_out``, one chain, its 16-word FIFO", "k-induction, depth 24", "``tvalid`` matches the beats held, ``ovf_inc`` follows every dropped beat, and every written beat leaves in order with its own ``TS``, ``RX_NUM`` and lane (masked in the write cycle) and exactly the tags of the stream rules, the starts and lasts behind it read in cursor order (``START``, ``tlast``, ``ABORT``, ``RELOCK``, ``OFDM_EN``, ``DSSS_EN``, ``GAP``)"
   "``chz_evq``", "``gdf_chz_evq``, 11 entries", "abc pdr", "every lock and close is applied once, in order of arrival (a close ahead of a lock of the same cycle), with its number, kind and abort flag, and the cursor state follows the applied entries"
   "``csr_swap``", "``gdf_csr``, one chain, free ``swap``, behind ``gdf_reset_sync``", "k-induction, depth 10", "no active field changes except in the cycle after a swap, a swap copies every program word as it was before a write of the same cycle, the registers and the APB port leave reset together on the third edge after the reset input rises, no APB transfer completes in reset, and an access phase in the first cycle after reset completes there"
   "``fsm_pair``", "``gdf_fsm``", "abc pdr", "``rx_lock`` and ``rx_close`` alternate, ``rx_start`` and ``rx_end`` alternate, ``rx_start`` falls inside an open stream reception, a stream close while the MAC reception is open carries ``rx_end``, and ``ENABLE`` low ends an open reception in the next cycle (``rx_end`` with reason disable, and ``rx_close``)"
   "``swap_idle``", "``gdf_fsm``, ``gdf_chz_evq`` and five ``gdf_chz_out`` (one chain each), free ``commit_pending``", "abc pdr", "a swap happens only with a pending commit, ``ENABLE`` set, the state machine in LISTEN or IGNORE, no stream or MAC reception open, the event queue empty, no reception open at the cursor, and no applied close not yet written to its FIFO (also behind dropped beats), and a pending swap is taken in the first cycle in which all of these hold"
   "``evq_bound``", "``gdf_fsm`` and ``gdf_chz_evq`` (11 entries), free detectors and reports, a timestamp that counts", "abc pdr, with a k-induction engine of depth 52 beside it for counterexamples", "no push into the event queue is ever lost (``queue_lost`` never high), whatever the detector timing"

``make formal`` passed every job in 112 s of wall time on the RTL of commit
8b4ce31. No whole run on the current RTL is recorded, where ``fsm_loss``,
``chz_out`` and ``swap_idle`` hold the receive-path rules of the state machine
and the stream output. No job is listed in ``dv/known_failures.txt``.

Reception tags end to end
-------------------------

The ``START`` and ``tlast`` tags are proven in three parts split at the unit
ports:

- ``fsm_pair``: ``rx_lock`` and ``rx_close`` alternate, a close first in one
  cycle.
- ``chz_evq``: assuming that and no overflow, ``cursor_start`` and
  ``cursor_last`` come once per lock and close, in order, and alternate.
- ``chz_out``: with a free cursor, the starts and lasts of every admitted beat
  reach exactly one word (the beat, or the next written one after a drop) with
  the merged-tag rule of the interface specification.

A lock and close that reach one word show no tag and are seen through
``RX_NUM``. The bound checker of each stream adds the demodulator's view in
simulation (a ``START`` finds the stream closed, a ``tlast`` open, a beat
without ``START`` the kind of the open reception).

Assumptions and limits
----------------------

- ``chz_evq`` and ``swap_idle`` assume ``queue_lost`` low, which ``evq_bound`` discharges.
- ``gdf_evt`` raising loss within ``LOSS_HOLD`` + 3 cycles of the ``fsm_loss`` level is simulated only (``evt_ign_loss``, ``evt_random``), and no proof covers the power unit and leg delay in the bound from a packet's end.
- ``swap_idle`` restates ``streams_idle`` over its own five streams (``gdf_chz`` is too large). The ``gdf_chz`` expression is simulated only (``a_idle_drained``).
- ``fsm_pair`` bounds only the end by ``ENABLE`` low. A normal end (up to 2^23 cycles ahead) has no bound, and loss is in ``fsm_loss``.
- The FIFO proofs use words of 4 and 8 bits, which we expect not to matter.
- ``csr_swap`` runs behind ``gdf_reset_sync`` (registers and APB leave reset in cycle 5). It cannot show a metastable first stage, only that the release copy equals the synchronized reset (faults 10 and 11).
- APB logic gated by the synchronized reset instead of the copy behaves alike and passes ``csr_swap``. Only the ``make synth`` timing report shows it.
- ``csr_swap`` leaves ``swap`` free. A swap needing a pending commit is proven in ``swap_idle``.

Equivalence of restructured RTL
-------------------------------

``make eqy-<proof>`` (``make eqy`` for all of ``dv/eqy``) runs
``dv/eqy/run_eqy.sh``, which proves restructured RTL equivalent to ``rtl/`` of
``EQY_BASE`` (default ``d7bb93c``, itself proved
against ``89ecacf``). A proof passes only when every partition is proved.
Unchanged submodules are black boxes, and the script fails when one of their
files differs from ``EQY_BASE``. Partitions are per net, because a split per
bit runs about an hour (12,968 partitions for ``gdf_pwr`` at one chain).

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
     - fails at the black-box check (known issues)
   * - ``gcl_chain``
     - ``gdf_gcl_chain``, whose LNA search loop index now has a default
     - proved

A copy with the window clamp at 31, or two lanes of a ``gdf_ofd`` sum
swapped, fails its proof.

The new-term condition of the OFDM plateau test (OFDM detector notes,
Combining and comparison) changes the behaviour of ``gdf_ofd`` and adds an
output to ``gdf_ofd_chain``, so ``eqy-ofd`` and ``eqy-ofd_one_chain`` stop at
the black-box check, where the chain file differs from ``EQY_BASE``. They
proved the four-lane restructuring of the sums on the RTL before that
condition and are kept for that. In the same way the wrappers of ``eqy-evt``
still name the ``nbr_seen`` output that the neighbour level replaced, so that
proof no longer elaborates. It proved the ``gdf_evt`` restructuring on the RTL
before the neighbour level.

Concurrent checkers
-------------------

Each proven property is also a concurrent assertion of a bound checker, run
in the unit tests named and in every top-level test.

.. csv-table::
   :header: "proof", "checker and assertions", "unit tests"

   "``chz_fifo``", "``gdf_chz_fifo_sva``: ``a_words_held``, ``a_word_order`` (a shift-register model of the words)", "``chz``, ``chz_streams``"
   "``chz_out``", "``gdf_chz_out_sva``: ``a_valid_held_beats``, ``a_beat_tags``, ``a_drop_rule``, ``a_close_admitted``, and for merged tags ``a_start_after_last``, ``a_last_closes_open``, ``a_abort_on_last``, ``a_start_kind``, ``a_open_kind``", "``chz``, ``chz_streams``"
   "``chz_evq``", "``gdf_chz_evq_sva``: ``a_queue_count``, ``a_one_applied``, ``a_entry_order``, ``a_lock_fields``, ``a_close_fields``, ``a_cursor_open``", "``chz``, ``chz_streams``"
   "``csr_swap``", "``gdf_csr_sva``: ``a_active_only_on_swap``, ``a_swap_copies_program``, ``a_swap_needs_request``", "``csr``"
   "``fsm_pair``", "``gdf_fsm_pair_sva``: ``a_lock_after_close``, ``a_close_after_lock``, ``a_start_after_end``, ``a_end_after_start``, ``a_start_in_stream``, ``a_end_with_close``, ``a_mac_in_stream``, ``a_disable_ends``, ``a_disable_closes``", "``fsm``"
   "``swap_idle``", "``gdf_fsm_sva``: ``a_swap_gate``, and ``gdf_chz_sva``: ``a_idle_drained`` over all five streams", "``fsm``, ``chz``, ``chz_streams``"
   "``fsm_loss`` (IGNORE)", "``gdf_fsm_sva``: ``a_ignore_loss_exit``, ``a_ignore_loss_en``, ``a_ignore_loss_level``", "``fsm``"
   "``evq_bound``", "``gdf_fsm_sva``: ``a_lock_room``, ``a_defer_no_lock``, and ``gdf_top_sva``: ``evq_total_fits`` (queue count, pushes of the cycle and the close owed by an open stream at most eleven), ``lock_with_room``", "``fsm``, every top-level test"

Deliberate test faults
----------------------

These deliberate test bugs of ``dv/formal/faults.tsv`` are one line each.
``make formal-faults`` applies each to a copy under
``build/formal_faults/<id>/`` and runs its job, and a fault is caught only by
FAIL with a counterexample (a helper failing in the base case counts). Every
fault was caught in its last run (``python3 dv/formal/run_faults.py <ids>``).
Fault 12 takes about 4 minutes (overflow at step 49), and fault 13 needs the
``fsm_loss`` depth of 6.

.. csv-table::
   :header: "fault", "job", "change", "failed assertions"

   "1", "``chz_fifo``", "``gdf_chz_fifo`` writes the slot at the read pointer", "``p_token_order``, ``h_slot``"
   "2", "``chz_out``", "``gdf_chz_out`` keeps the tags of a written beat pending", "``h_pending``"
   "3", "``chz_out``", "``gdf_chz_out`` drops a beat into a full FIFO that pops in the same cycle", "``p_drop_counted``, ``h_count``, ``h_pointers``, ``h_pending``"
   "4", "``chz_evq``", "``gdf_chz_evq`` writes a lock into the slot of a close of the same cycle", "``p_last_open``"
   "5", "``csr_swap``", "``gdf_csr`` copies program to active on any configuration write", "``p_active_on_swap``"
   "6", "``fsm_pair``", "``gdf_fsm`` gives ``rx_end`` on every abnormal end", "``p_end_open``"
   "7", "``swap_idle``", "``gdf_chz_out`` no longer counts a close in the tag register as waiting", "``p_swap_drained``"
   "8", "``chz_fifo16``", "as fault 1", "``h_slot``"
   "9", "``csr_swap``", "``gdf_csr`` copies a program write of the swap cycle", "``p_swap_copies``"
   "10", "``csr_swap``", "``gdf_reset_sync`` takes the release copy from the first stage", "``p_release_with_reset``"
   "11", "``csr_swap``", "``gdf_reset_sync`` takes the release copy from the third stage, the reset net", "``p_release_with_reset``"
   "12", "``evq_bound``", "``gdf_fsm`` locks without looking at ``evq_room``", "``p_queue_never_lost``"
   "13", "``fsm_loss``", "``gdf_fsm`` drops the limit of the IGNORE loss level at -2048", "``p_ignore_loss_level``"
   "14", "``csr_swap``", "``gdf_reset_sync`` drives the reset net from the second stage", "``p_release_third_edge``, ``p_release_with_reset``"
   "15", "``chz_out``", "``gdf_chz_out`` keeps a start through a later last when it merges events, so a reception locked and closed before a beat still raises ``START``", "``h_offer``"
   "16", "``swap_idle``", "``gdf_chz_out`` no longer counts a close behind dropped beats as waiting", "``p_swap_drained``"
   "17", "``chz_out``", "``gdf_chz_out`` admits no beat after the first at or after a fall of ``enable``, even one whose window holds a close", "``h_offer``, ``p_close_admitted``"

Applied by hand to copies in simulation, fault 2 fails ``a_beat_tags`` in
``chz_streams_backpressure``, fault 5 ``a_active_only_on_swap`` in
``csr_commit`` and fault 6 ``a_end_after_start`` in ``fsm_loss`` (built
without ``gdf_fsm_sva``, whose ``a_abort_count`` fails first).
