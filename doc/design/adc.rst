ADC input conditioning (gdf_adc)
================================

One ``gdf_adc`` sits on each chain. It registers the ADC word, flags clips
and invalid cycles, removes the DC offset with a leaky integrator per rail and
counts clips over a sliding window. Nothing in the unit stalls, and ``enable``
has no effect on it.

Pipeline
--------

Stage 1 (cycle *t* + 1 for the ADC sample of cycle *t*) holds the sample *x*
(both rails, 12-bit two's complement), its valid bit and its clip flag. An
invalid cycle loads *x* = 0 on both rails. Stage 2 (cycle *t* + 2, so
``GDF_ADC_LAT`` = 2) holds the outputs:

======================  ============================================================
output                  value in cycle *t* + 2
======================  ============================================================
``cond_i``, ``cond_q``  0 when the sample is invalid, else sat12(*x* - *d*)
``clip``, ``clip_inc``  1 when the sample is valid and either rail is -2048 or +2047
``invalid_inc``         1 when ``adc_valid`` was low
``clip_count``          clips among the last *W* samples, this one included
======================  ============================================================

``clip_inc`` is the pulse of the ``CLIP`` counter and ``invalid_inc`` that of
``ADC_INVALID``.

DC-offset loop
--------------

Each rail has a 28-bit signed accumulator *A* with 16 fraction bits and a
16-bit fraction register *r*, both reset to 0. In every cycle with
``cfg_dc_en`` set, the integer *d* = floor(*A* + *r*) is subtracted from the
sample in stage 1, and *r* takes the low 16 bits of *A* + *r*. *A* is the
accumulator in that cycle, before the sample updates it. *r* advances in every
cycle with ``cfg_dc_en`` set, also when the sample is invalid, and is kept
while ``cfg_dc_en`` is 0, when *d* = 0. With *A* steady the integers subtracted
average to *A*: their sum over any *n* cycles differs from *n* *A* by less than
1 LSB, so no fractional offset is left at DC. The subtraction is made on 13
bits and saturated to [-2048, 2047]. *d* can reach 2048 when *A* is near its
upper bound, which the 13 bits still hold.

Only the carry out of the 16-bit fraction add reaches the subtraction, as its
borrow, while the integer part of *A* goes to the subtractor straight from the
register. The path to the output register is therefore one 16-bit carry and
one 13-bit subtraction.

With *k* = ``cfg_dc_shift`` (0 to 15) a valid sample updates the accumulator
as

    *A* <= *A* + (*x* << (16 - *k*)) - (*A* >>> *k*)

with ``>>>`` an arithmetic shift (floor). This is a first-order loop with a
time constant of 2^k samples. The bounds -2048 x 2^16 <= *A* <= 2047 x 2^16 +
2^k - 1 hold for every input, so *A* never wraps, and a constant input *x*
settles to floor(*A*) = *x* for every *k*.

The accumulator is held when, in the cycle the sample sits in stage 1:

- ``dc_freeze`` is high (``gdf_gcl`` holds it from a gain strobe to the end of
  the settle, ``gdf_fsm`` while a packet is acquired), though a clear or a
  load still takes place;
- the sample is invalid, so a gap in the stream does not pull the estimate
  towards zero;
- the sample is a clip, because the mean of a packet clipped at too high a gain
  is far from the offset and would stay in the estimate after the gain steps
  down;
- ``gain_hold`` is high and ``cfg_dc_acq`` is set, so the estimate of the
  acquisition stands through the packet and after it for as long as the gain
  is held. ``gain_hold`` is ``cmd_hold`` of ``gdf_fsm``, high while the state
  machine holds the gain (OFDM_SIG, RX_HOLD, DSSS_SFD, DSSS_HDR, RIFS and
  IGNORE).

Two estimates are saved. Every 512 cycles from reset (counter at 0) the newer
moves to the older and the accumulator is saved as the newer. A ``dc_restore``
pulse from ``gdf_fsm`` loads the accumulator with the older one, which is 512
to 1023 cycles old and so predates the packet being acquired, and copies it
into the newer one. The restore takes precedence over the hold and the update,
and has no effect while ``cfg_dc_en`` is 0.

With ``cfg_dc_acq`` also set, the estimate lives from one gain write to the
next, and we relearn it after every settle (next section). The accumulator
takes, in this order of precedence, 0 while ``cfg_dc_en`` is 0, 0 in a settle
cycle, the acquisition load, the restore, and the hold or the update. The
saved estimates take the settle clear, then the load (both take the mean),
then the restore, then the 512-cycle move.

With ``cfg_dc_en`` = 0 the accumulator is loaded with 0 in every cycle, *d* =
0 and *r* is kept. When the loop is turned on again it starts from 0 with the
kept *r*.

Acquisition after a settle
--------------------------

Every gain write steps the analog offset, so an estimate learned at the old
gain is wrong at the new one. Kept through the write, it is subtracted from the
fine window of the next step, where it can be as large as the signal (a step-1
estimate that holds an L-STF residue taken at 30 dB more gain, for example).
While ``cfg_dc_acq`` and ``cfg_dc_en`` are both 1 the estimate of a chain is
therefore discarded at every gain write of that chain, and relearned after the
settle:

- In every cycle with ``settling`` high the accumulator and both saved
  estimates are set to 0. A clear in cycle *c* acts from cycle *c* + 1, where
  stage 1 holds ADC sample *c*, so with the strobe in cycle *s* nothing is
  subtracted from ADC samples *s* to *e* - 1 (floor(*r*) is 0). In cycle *e*
  the loop starts from 0 with ADC sample *e* - 1 unless ``dc_freeze`` holds
  it, and through a packet acquisition it stays at 0 until the load. A restore
  in that span returns 0.
- ``settle_end`` in cycle *e* (from ``gdf_gcl``, the first cycle of the new
  gain) clears two 22-bit sums and loads a count of *A* = 2^*n*, with *n* =
  ``cfg_dc_acq_len`` limited to 8 to 10 (8 at reset) and kept from *e*,
  because a swap can change the field inside an acquisition;
- in cycles *e* + 1 to *e* + *A* the sample in stage 1 (ADC samples *e* to
  *e* + *A* - 1) is added to the sums;
- in cycle *e* + *A* + 1 ``dc_load`` is high, and the accumulator and both
  saved estimates are loaded with sum << (16 - *n*), the mean with 16 fraction
  bits. ADC sample *e* + *A* + 1 (in stage 1 in cycle *e* + *A* + 2) is the
  first one it is subtracted from.

256 samples are one L-STF period, and 512 and 1024 are two and four, so at zero
CFO the L-STF adds nothing to the mean. A shorter length would leave L-STF
tones in the mean, which is why the field stops at 8. A clip, an invalid sample
or ``settling`` in stage 1 during the count abandons the acquisition without a
load, the loop goes on from where it is, and the next ``settle_end`` starts the
acquisition again. The saved estimates take the clear and the load too, so a
later restore never returns an estimate of the old gain. A load whose pulse
falls in a settle cycle still raises ``dc_load``, but the accumulator takes the
clear. With ``cfg_dc_acq`` or ``cfg_dc_en`` at 0 there is no clear, no
acquisition runs and no ``dc_load`` is raised, so the estimate is only frozen
through the settle. ``dc_load`` goes to ``gdf_evt``, which skips the short
windows that hold the load step (events notes).

Limits of the acquisition
-------------------------

The figures below are those of the reset length.

The fine window after a coarse step is not clean of the load. For a -10 dBm
packet with two coarse steps ``cmd_fine`` comes in cycle *e* + 496 of the last
coarse settle, the load in *e* + 257, and the first short window clean of it
ends near *e* + 753. The samples before the load carry the analog offset of
the new gain, since the estimate is cleared at the write. We accept this,
because waiting for a clean window would cost about 270 cycles per coarse step
and bring the largest settle count that meets the 6.4 us deadline below 192.
The post-lock RMS error stays within 1.5 dB after a late coarse step 2
(``top-recv-step2-rms``, at most 0.94 dB on RTL commit 624c59b). The
1,000-packet runs of ``make top-lock-full`` ran on RTL without the clear
(known issues).

With CFO the L-STF is not mean-free over 256 samples, and the estimate loaded
after the fine settle is subtracted from the start of the reception. The table
gives the residual offset at the lock (RFIC offset less the estimate, worst
chain, relative to TA) for 50 locked packets from -82 to -10 dBm at ``BW`` =
20, measured with ``Vgdf_top --test lock --seed 300 --packets 40 --fixed=10
--cfo=F``, and with ``--dc_acq=0`` for the last column.

========  ================================  ================================
CFO       ``DC_ACQ`` = 1, mean / max (dBc)  ``DC_ACQ`` = 0, mean / max (dBc)
========  ================================  ================================
0         -29.7 / -20.6                     -27.9 / -25.1
+100 kHz  -25.5 / -22.1                     -27.4 / -24.5
-100 kHz  -26.7 / -21.6                     -28.4 / -25.0
+236 kHz  -20.6 / -17.2                     -26.4 / -22.2
-236 kHz  -19.8 / -16.0                     -27.2 / -23.3
========  ================================  ================================

At 100 kHz and above the acquisition leaves a larger offset than the analog
step it replaces. The post-lock RMS error does not move (at most 0.95 dB in
every run above). The offset stays through the packet and after it while the
gain is held, because the loop is held with the gain, and only the loop once
the gain is released or the next acquisition removes it (known issues).

An acquisition that takes packet samples (the L-LTF, data, DSSS chips, or an
L-STF with a large CFO) can load an estimate tens of LSB from the offset, and
the error is subtracted unchanged until the next gain write or the release of
the gain. The loss decision does not see it, because it is judged on the loss
power, which leaves out an offset that is constant over its window (power
notes, Loss power). Every other short-window reading still holds it.

Clip window
-----------

*W* = ``cfg_clip_win`` (1 to 255, 0 behaves as 1). A 256-entry bit history
takes the clip flag of every sample, valid or not, one entry per cycle, and the
count is kept as *count* <= *count* + clip(new) - clip(*W* samples ago). So
``clip_count`` in the cycle of a sample counts the clips among that sample and
the *W* - 1 before it, an invalid cycle being a sample that never clips. The
count is 8 bits and cannot overflow because *W* <= 255. A change of
``cfg_clip_win`` is meaningful only with a ``clear`` in the same cycle, which
the shadow swap gives.

Clear and reset
---------------

The swap pulse ``clear`` empties the clip window: every history bit and the
count are 0 in the cycle after the pulse, so the sample in stage 1 during the
pulse is the first one counted after it. The DC accumulator is not cleared,
because the offset belongs to the analog chain and not to the configuration.

Reset clears the accumulators, the history, the count and both stages, so the
outputs read 0 and no pulse is given. Stage 1 carries a bit that is 0 in reset
and 1 from the first clock edge after it, so the reset value of stage 1 is not
counted as an invalid sample and ``invalid_inc`` stays low in the first two
cycles after reset.
