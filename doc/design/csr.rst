Registers (gdf_csr)
===================

``gdf_csr`` is the APB4 slave of the block. It holds the program and active
copies of the configuration registers, the control and sticky status bits,
the timestamp counter and the 37 event counters, and it reads back the status
of the other units. The register map and the meeting cases are in the
interface specification, section "APB4 register port". These notes give the
cycle timing a reference model needs.

APB4 timing
-----------

Every transfer has zero wait states. ``pready`` is ``psel`` & ``penable`` &
``rst_done``. ``rst_done`` is a flop of ``gdf_reset_sync`` beside the third
synchronizer stage, which drives the reset of every register. Both sample the
second stage on the same edge, so ``rst_done`` rises with the synchronized
reset. ``pready`` is therefore low in reset, and an access phase in the first
cycle after reset (cycle 3 after ``rst_n`` rises) completes in that cycle.
The copy keeps the data logic off the reset net. It must not sample the first
stage, which can go metastable at the release, because two flops that sample
it can resolve a cycle apart. It holds itself once set, which keeps synthesis
from merging it into the third stage.

``pslverr`` is high in the access phase of an access to an address outside
the map. ``prdata`` is driven in the access phase of a read and is 0
otherwise. A write takes effect at the end of its access phase, so a read in
the next cycle returns the new value. The mapped word addresses are
0x000 to 0x05C, 0x100 to 0x190, 0x200 to 0x288 and 0x300 to 0x390.
``paddr[1:0]`` and ``pprot`` are ignored. ``pstrb`` gates each byte of a
program register. On CTRL and STATUS every bit lies in byte 0, so a write with
``pstrb[0]`` low has no effect there.

Read-back timing
----------------

.. list-table::
   :header-rows: 1

   * - register
     - value returned in an access phase in cycle *c*
   * - TIMESTAMP
     - the counter value of cycle *c*, which is the ADC timestamp of cycle *c*
   * - RX_STATUS, CCA_STATUS, P20_POWER, CHAIN_GAIN, CHAIN_POWER, ED_POWER
     - the value of the source signal in cycle *c* - 1
   * - STATUS, CTRL, counters, program and active copies
     - the register value in cycle *c*

The status sources are registered once on entry to keep the read mux on
short paths. Their capture registers reset to the reset values of the map,
which puts 1 in ``CCA_STATUS.PRIMARY``. ``CHAIN_GAIN[n]`` and
``CHAIN_POWER[n]`` read 0 for *n* >= ``NUM_CHAINS``.

Timestamp
---------

``ts_now`` is 0 in the first cycle after reset and adds 1 in every cycle,
wrapping at 2^24. It does not stop while ``CTRL.ENABLE`` is 0.

Commit and swap
---------------

A request is checked against the program copy of MODE: it is refused when
``CHAIN_MASK`` & (2^``NUM_CHAINS`` - 1) is 0, when ``BW`` is 80 or 160 MHz
with ``BAND`` = 2.4 GHz, or when ``PRIMARY`` >= 2^``BW``. ``NUM_CHAINS`` is a
parameter of ``gdf_csr`` (default 4). For an APB write in cycle *c*:

- ``COMMIT`` (``pwdata[1]`` with ``pstrb[0]``): a valid program copy sets ``commit_pending`` from cycle *c* + 1. An invalid one sets ``STATUS.REFUSED`` and pulses the REFUSED counter, both seen from *c* + 1, and leaves ``commit_pending`` as it was.
- A write to MODE while ``commit_pending`` is high and ``swap`` is low: the check runs on the merged value (old value with the written bytes replaced). If it fails, ``commit_pending`` is 0 from *c* + 1 and REFUSED is set and counted as above.

``swap`` is a one-cycle input from the state machine. In a cycle *s* with
``swap`` high:

- every active register takes the program value it has in cycle *s*, seen from *s* + 1, so a program write in cycle *s* lands only in the program copy;
- ``STATUS.SWAPPED`` is set and the SWAP counter increments, seen from *s* + 1;
- ``commit_pending`` is 0 from *s* + 1, unless ``COMMIT`` is written in *s* and the check passes, when it stays 1;
- a MODE write in *s* never withdraws, because the request it would withdraw is the one being swapped.

``swap`` is expected only while ``commit_pending`` is high (a bound assertion
checks this). If it comes without a request the copy is still made.

``CTRL.COMMIT`` reads as ``commit_pending``. ``CTRL.ENABLE`` is not shadowed
and drives ``cfg_enable`` directly from the cycle after the write. Every other
``cfg_*`` output is the active copy.

Status bits
-----------

``STATUS.REFUSED``, ``STATUS.SWAPPED`` and ``STATUS.OVF`` are sticky. In each
cycle a bit is set when its event occurs (a refusal, a swap, a pulse on
``st_ovf[i]`` for ``OVF`` bit 3 + *i*) and cleared by a write of 1 with
``pstrb[0]``. A set and a clear in one cycle leave the bit set.

Counters
--------

Counter *i* (0 to 35) is a 32-bit register. In cycle *c* it increments when
its event pulses (``cnt_inc[i]`` for *i* < 33, a refusal for 33, a swap for
34, ``lock_defer_inc`` for 35) and it is below 2^32 - 1. It stays at 2^32 -
1 once there. A write of ``CTRL.CNT_CLEAR`` in cycle *c* sets every counter
to 0 from *c* + 1 and drops any increment of cycle *c*. Several counters may
increment in one cycle.

Verification
------------

``make unit-csr`` lints the unit and runs the register testbench, whose
expected reset values and field positions are typed from the register map.
It covers every reset value, reads and writes whose access phase or setup
phase is the first cycle after reset (no wait state), reset during an
access, read-write, read-only and W1C behaviour with every byte strobe
pattern, PSLVERR on unmapped addresses, every ``cfg_*`` output after a
swap, the commit check over every width, band and primary, each meeting case,
random counter pulses, clear against increment and the timestamp wrap. The
same testbench runs on a two-chain build. Counter saturation is run on the
counter bank alone at a 4-bit width, because 2^32 increments are out of reach
in simulation.
