Conditioning, timing and gain
=============================

The read front end takes four 6-bit ADC samples in every cycle (2.4 GS/s) and
turns them into beats of four bit-rate samples for the equalizer. Sample
conditioning (``wp_cond``) removes the DC offset, corrects MR asymmetry and
flags thermal asperities. The interpolator (``wp_interp``) resamples the
stream at the bit instants given by its numerically controlled oscillator
(NCO), 0 to 4 samples per cycle, and packs them into beats. A preview copy of
the NCO and FIR runs on the undelayed stream and measures the phase and
frequency of the preamble, and the main NCO, which runs 32 cycles behind it,
takes the correction before it reaches the sync mark (zero-phase start, ZPS).
The AGC (``wp_agc``) scales the beats, and the timing loop
(``wp_timing_loop``) corrects the NCO from the equalized samples, with its
gains shifted in three gears from the preamble through the sync mark to the
data. None of these units can stall.

This chapter defines all four units bit-true. Every number is a
two's-complement integer. ``>>>`` is an arithmetic shift right, which rounds
toward minus infinity, and ``>>`` is the same shift on a non-negative value.
``sat_w(v)`` limits ``v`` to the range of a ``w``-bit signed number, and
``clamp(v, lo, hi)`` limits ``v`` to the closed range. ``low_w(v)`` is
``v mod 2^w`` (the ``w`` low bits, unsigned).

Units and formats
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Quantity
     - Format
     - Meaning
   * - ADC sample ``a``
     - 6-bit signed
     - ``adc_data`` lane ``i`` at [6i+5:6i].
   * - Front-end sample
     - 8-bit signed
     - ``cnd_data``, ``ip_data``, ``ag_data``, lane ``i`` at [8i+7:8i].
   * - STEP
     - 16-bit unsigned
     - ADC samples per bit times 2^14. The supported range is 1.09 to 2.67.
   * - NCO position, step
     - unsigned
     - ADC samples times 2^21.
   * - Step correction
     - 24-bit signed
     - ADC samples per bit times 2^21 (``tl_adj``, ``ip_zps_freq``).
   * - Phase
     - signed
     - Bits times 2^12. A full turn of the preamble tone is 4 bits.
   * - AGC gain
     - 20-bit unsigned
     - Gain times 2^16. ``agc_gain`` shows bits [19:8].

Pipeline and gate marker
------------------------

The read gate travels with the samples as a level. Each unit keeps its own
copy of the settings it uses and loads it from ``fe_cfg`` when the gate rising
edge reaches the pipeline stage that uses the setting, so every sample is
processed with the settings of its own sector. A rising edge at a unit input
is a cycle whose gate level is high after a cycle whose level was low. The
level before the first cycle after reset counts as low.

``wp_cond`` registers ``rgate`` with the samples and reads ``fe_cfg`` from the
cycle after the ``rgate`` edge. ``wp_ctrl`` loads ``fe_cfg`` only at an
``rgate`` edge and holds it until the next one, and the equalizer, the framer
and the timing loop take the settings about 57 cycles after the edge. The
bound checker of ``wp_ctrl`` asserts that ``fe_cfg`` changes in no other
cycle. The read gate must stay low for at least 32 cycles between sectors, and
two rising edges must be at least 64 cycles apart. This guarantees that every
stage has taken its settings before the next edge, and that the timing loop
and AGC have finished the previous sector before the next one reaches the main
NCO, which the sector hand-over rules below rely on. The bound checker of
``wp_interp`` asserts both rules.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Latency
   * - ``adc_data`` to ``cnd_data``
     - 5 cycles. Port cycle ``n`` leaves as ``cnd`` beat ``n`` in cycle ``n + 5``.
   * - ``cnd`` beat to preview NCO
     - The preview NCO handles the instants of ``cnd`` beat ``n`` in cycle
       ``n + 1``.
   * - ``cnd`` beat to main NCO
     - The main NCO handles the instants of ``cnd`` beat ``n`` in cycle
       ``n + 33``, after a delay line of 32 cycles.
   * - NCO to FIR output beat
     - 7 cycles in both paths. A beat completed by the instants handled in
       cycle ``c`` leaves in cycle ``c + 7``.
   * - ``adc_data`` to ``ip_data``
     - 45 cycles. ``ip_gate`` is ``rgate`` delayed by 45 cycles.
   * - ``ip_data`` to ``ag_data``
     - 2 cycles, with ``ag_gate`` and ``ag_erase`` delayed alike.
   * - ``eq_*`` to ``tl_adj``
     - 5 cycles (see Timing loop).
   * - ``tl_adj`` to main NCO
     - The main NCO uses ``tl_adj`` of the cycle in which the beat enters
       the path (see NCO).

Sample conditioning
-------------------

Let ``a[n][i]`` be lane ``i`` of ``adc_data`` in port cycle ``n`` and ``G[n]``
the ``rgate`` level. All state below is reset to zero.

DC and baseline correction
~~~~~~~~~~~~~~~~~~~~~~~~~~

A 24-bit signed accumulator ``D`` holds the DC estimate times 2^16. Two loops
add to it. The mean loop integrates the corrected samples themselves and suits
a channel without DC response, such as the Lorentzian channel with EEPR4. The
baseline loop integrates the equalizer's decision-directed error (see Baseline
error in the equalizer chapter) and suits a channel that passes DC, such as
the tanh channel with PR(12321), whose data carries DC content of its own.
Cycle ``n`` is corrected with the value that includes the updates from cycles
up to ``n - 4``:

.. code-block:: text

   b[n][i] = sat_8(4*a[n][i] - (D[n-4] >>> 16))
   s[n]    = b[n][0] + b[n][1] + b[n][2] + b[n][3]
   u[n]    = (s[n] * 2^12) >>> DC_SHIFT     if DC_SHIFT != 0 and not hold[n]
           = 0                              otherwise
   w[n]    = (E[n] * 2^12) >>> BLC_SHIFT    if BLC_SHIFT != 0, E[n] is valid and R[n] >= 256
           = 0                              otherwise
   v[n]    = 0      if D[n-1] - D0 >= 2^18 and w[n] > 0, or D[n-1] - D0 < -2^18 and w[n] < 0
           = w[n]   otherwise
   D[n]    = clamp(D[n-1] + u[n] + v[n], -2^20, 2^20 - 1)

``D[n]`` is the value after the update from cycle ``n``, and ``D[n] = 0`` for
``n`` before reset. ``R[n]`` counts the cycles up to and including ``n`` in
which ``G`` has been high without a break (0 if ``G[n] = 0``). ``D0`` is
``D[n0 - 1]``, the value before the update of the sector's marked cycle
``n0`` (see Settings), and 0 before the first marked cycle. ``hold[n]`` is
set if any sample of cycle ``n`` is flagged by the TA detector. ``E[n]`` is the baseline error that the equalizer presents
with its output beat in cycle ``n + 2``, an 11-bit signed sum of four
equalized errors. It is valid only if the equalizer marks it so, and the
equalizer already leaves out erased, quiet and acquisition beats, so ``hold``
does not apply to it. With both shifts 0 the accumulator keeps its value (zero
after reset). DC_SHIFT = ``k`` gives the mean loop a gain of 2^-(k+2) per
cycle. BLC_SHIFT = ``k`` moves the correction by ``E/2^(k+4)`` of a sample
step per valid beat.

The baseline loop closes through the interpolator, the AGC and the equalizer,
and a change of ``D`` reaches ``E`` about 60 cycles later. Its loop gain per
beat is 2^-(BLC_SHIFT+4) times the DC gain from ``b`` to the equalized samples
(the AGC gain times the sum of the equalizer taps). On the tanh channel a long
run reaches the saturation level, so with PR(12321) that gain is about
72 / (4 * ADC scale), where the ADC scale is the saturation level in ADC
steps. Choose BLC_SHIFT for a loop gain near 2^-8 per beat, which settles in
a few hundred beats, and never above 2^-7, to avoid overshoot. A target
without DC response (EEPR4) gives the baseline loop nothing to measure, so set
BLC_SHIFT to 0 there. Both loops run on across the gate edges, because the
offset of a head and its preamplifier changes slowly from sector to sector.

The baseline loop waits 256 cycles after the gate rising edge, so its first
error comes from samples about 200 cycles into the sector (720 bits at
2.2 Gb/s, 290 bits at 0.9 Gb/s), past the preamble, the sync marks and the
pad between them. These short patterns carry DC content of their own that
the target matches less well than random data, and an error taken from them
moves ``D`` away from the channel's DC. With the loop running from the gate
edge, a run of short gates (sync trials on the tanh channel at 20 dB, where
each gate ends soon after the backup mark) walked ``D`` further with every
gate until no preamble qualified.

Within a sector the baseline loop may move ``D`` by about one ADC step
(2^18) from ``D0``. Once outside that window it may only step back toward
``D0``, so it can leave the window by at most one update. A sector whose
decisions noise has spoiled then cannot hand the next sector more than about
a step of extra offset. The offset of a head changes slowly from sector to
sector, but from reset a DC of 10% of a saturation level near 21 ADC steps
takes about three sectors to correct. The mean loop has no window.

The correction is bounded to 4 ADC steps either way (``D >>> 16`` from -16
to 15 quarter steps). A decision-directed loop can run away when noise
corrupts its decisions, because the offset it builds then biases the
decisions that should measure it, and without a bound the runaway carried
into every later sector. Within the bound a clean sector makes enough
correct decisions to pull ``D`` back. The bound still covers a DC offset of
10% of any saturation level the ADC can carry.

MR asymmetry
~~~~~~~~~~~~

MRA is a 6-bit signed coefficient:

.. code-block:: text

   c[n][i] = sat_8(b[n][i] - ((MRA * b[n][i] * b[n][i]) >>> 14))

``c`` is the conditioned sample (``cnd_data``).

Thermal asperity
~~~~~~~~~~~~~~~~

A cycle hits when the mean of its four corrected samples exceeds the threshold
TA_THR, a 6-bit unsigned count of half ADC steps. TA_THR = 0 turns detection
off. Each hit flags its own samples and the next TA_EXT samples. ``cnt`` is an
8-bit counter, zero after reset:

.. code-block:: text

   hit[n]     = (TA_THR != 0) and (|s[n]| > 8*TA_THR)
   flag[n][i] = hit[n] or (i < cnt[n])
   cnt[n+1]   = TA_EXT                  if hit[n]
              = max(cnt[n] - 4, 0)      otherwise
   hold[n]    = flag[n][0] or flag[n][1] or flag[n][2] or flag[n][3]

Because ``s`` is 16 times the cycle mean in ADC steps, the largest threshold
(TA_THR = 63, a mean of 31.5 steps) lies above the ADC's largest output, and
every threshold the ADC can reach is available. Choose the zone's AFE scale so
that the largest normal cycle mean (the saturation level plus three deviations
of the noise on a four-sample mean) lies near 26 ADC steps, and TA_THR about
15% above it (about 60). An asperity then drives the samples into the ADC
limit and the cycle mean above the threshold until it has decayed to about the
saturation level.

``flag`` is the erase bit (``cnd_erase``). It travels with the sample through
every later stage and holds the mean loop, the AGC, the timing loop and the
equalizer adaptation.

Settings
~~~~~~~~

MRA, DC_SHIFT, BLC_SHIFT, TA_THR and TA_EXT are taken at the marked cycle,
the first cycle ``n`` with ``G[n] = 1`` after ``G[n-1] = 0``. Cycle ``n`` and
all later cycles use the new values, and earlier cycles the old ones. An error
``E[n]`` uses the BLC_SHIFT in force for cycle ``n``, even when it comes from
a beat of the previous sector. ``D`` and ``cnt`` run on across the edge.
``cnd_gate`` of beat ``n`` is ``G[n]``.

Interpolator
------------

Let ``x[4n+i]``, ``e[4n+i]`` and ``H[n]`` be lane ``i`` of ``cnd_data``, of
``cnd_erase`` and the ``cnd_gate`` level of beat ``n`` (the beat present in
cycle ``n``).

The interpolator has two NCO and FIR paths of the same structure. The preview path takes
``cnd`` beat ``n`` in cycle ``n`` and feeds only the ZPS. The main path takes
the same beat from the delay line in cycle ``n + 32`` and drives ``ip_*``. The
rules below are written for one path on its own input beats. The preview path
never has a step correction or a jump (``C = J = 0``), so it samples the
preamble at the nominal step. Both paths start with ``p = 0`` on the same
sample, so the main path repeats the preview's instants exactly until it takes
the first correction. The preview path takes STEP and the target taps at its
marked beat, and the main path takes STEP at its own.

Sector start
~~~~~~~~~~~~

A sector starts at the marked beat ``n0`` (``H[n0] = 1`` after
``H[n0-1] = 0``). The path loads its settings from ``fe_cfg`` in the cycle in
which beat ``n0`` enters it, and the NCO restarts with ``p[n0] = 0``, so the first instant of the
sector falls exactly on sample ``4*n0``. The sector bit counter restarts with
``K[n0] = 0``, the packer is emptied, the ZPS state is cleared and the step
correction is turned off. Beats with ``H[n] = 0`` produce no instants.

NCO
~~~

For every beat ``n >= n0`` with ``H[n] = 1``:

.. code-block:: text

   S[n]    = clamp(STEP * 2^7 + C[n], 2^21, 2^23 - 1)
   t_j     = p[n] + j * S[n]                         for j = 0..3
   k[n]    = number of j in 0..3 with t_j < 4 * 2^21
   p[n+1]  = p[n] + k[n] * S[n] - 4 * 2^21 + J[n]
   K[n+1]  = K[n] + k[n]

Beat ``n`` has ``k[n]`` output instants, ``t_0`` to ``t_(k-1)``, which are the
sector bits ``K[n]`` to ``K[n] + k[n] - 1`` in order. An instant that falls
exactly on the start of the next beat (``t_j = 4 * 2^21``) belongs to the next
beat, where it is ``p[n+1] = 0`` with phase 0 on sample ``4(n+1)``. With the
clamped step, a beat has 1 to 4 instants in steady state. It has none when the
gate is low or when a ZPS jump has left ``p`` at or beyond ``4 * 2^21``.
``J[n]`` is zero except in the jump beat (see Zero-phase start).

The step correction ``C[n]`` is zero until the ZPS frequency estimate ``F`` is
known. From the beat ``n_F`` given below on, it is ``tl_adj`` if the timing
loop signals ``tl_lock``, and otherwise ``F``. Both ports are sampled in cycle
``n``, the cycle in which beat ``n`` is present at the path input:

.. code-block:: text

   C[n] = 0                         for n < n_F
        = tl_adj(cycle n)           for n >= n_F, if tl_lock(cycle n) = 1
        = F                         for n >= n_F, otherwise

Earlier revisions registered the two ports once more inside the interpolator
and sampled them in cycle ``n - 1``. The step sum now takes ``tl_adj``
straight from the timing loop's output register, which removes one cycle
from the loop delay.

Polyphase FIR
~~~~~~~~~~~~~

Instant ``t`` of beat ``n`` has base sample ``m = 4n + (t >> 21)`` and phase
``phi = (t >> 15) mod 64``, the six bits below the binary point. The output
sample and its erase flag are:

.. code-block:: text

   acc = sum over q = 0..7 of h[phi][q] * x[m - 3 + q]
   y   = sat_8((acc + 128) >>> 8)
   er  = e[m] or e[m+1]

``h`` is a table of 64 phases by 8 taps, 10-bit signed, with 256 for a gain of
one. For phase ``phi`` let ``mu = phi / 64`` and ``d_q = q - 3 - mu``. The
coefficients are a Hann-windowed sinc:

.. code-block:: text

   w_q = sinc(d_q) * (0.5 + 0.5 * cos(pi * d_q / 4)),  sinc(0) = 1
   h[phi][q] = round(256 * w_q / (w_0 + ... + w_7))     (halves away from zero)

The rounding residue ``256 - sum_q h[phi][q]`` is then added to tap 3 for
``phi < 32`` and to tap 4 otherwise, so every phase has a DC gain of exactly
one. Phase 0 is the pure delay ``(0, 0, 0, 256, 0, 0, 0, 0)``. The table is
generated in double precision by ``rtl/gen/gen_interp_coef.py``, which also
writes it out in full in `Coefficient table`_. No value lies within 10^-6 of a
rounding tie.

Both paths of a zone with STEP >= 24576 (1.5 ADC samples per bit or more)
filter with a second table ``hb`` in place of ``h``. Each path chooses by the
STEP it took at its own marked beat. ``hb`` is built like
``h``, with the same window, scaling, rounding and residue rule, but with the
sinc stretched to half the ADC bandwidth:

.. code-block:: text

   w_q = sinc(d_q / 2) * (0.5 + 0.5 * cos(pi * d_q / 4)),  sinc(x) = sin(pi x) / (pi x), sinc(0) = 1
   hb[phi][q] = round(256 * w_q / (w_0 + ... + w_7))     (halves away from zero)

Phase 0 of ``hb`` is ``(-4, 0, 69, 126, 69, 0, -4, 0)``, and no value lies
within 10^-6 of a rounding tie. The same script generates it and lists it in
`Coefficient table`_.

The ZPS measures a tone at a quarter of the bit rate, and the noise in its
samples is that of the band the FIR passes. With ``h`` that is the whole ADC
band, which is 2.7 times the bit rate at 0.9 Gb/s, so the slow zones lose
preamble SNR to noise that a bit-rate channel never sees. ``hb`` passes the
tone with a gain of 0.95 at 0.9 Gb/s and 0.82 at 1.5 Gb/s, with a phase error
below 0.006 rad, and lets through 0.39 of the white noise power against 0.79
to 1 with ``h``. The preamble SNR of the ZPS rises by about 3 dB at 0.9 Gb/s
and 2 dB at 1.5 Gb/s. The two 32-bit windows 64 bits apart are already the
best split of the 96 usable preamble bits for a two-window estimate, and a
least-squares slope over all of them would gain less than 5% in variance, so
the windows stay as they are.

The main path band-limits for the same reason. The bit-rate samples of a
slow zone otherwise carry the white noise of the whole ADC band, 2.7 times
the power a bit-rate channel passes at 0.9 Gb/s, and the tentative
decisions that the framer and the timing loop use suffer from it. The
roll-off of ``hb`` above a quarter of the ADC rate lies where the PR(12321)
and EEPR4 targets carry little energy, and the equalizer makes up the rest
(see `Measured results`_ for the sync trials with and without it).

Packer
~~~~~~

The instants of a beat join a queue of at most three leftover samples in
order. Whenever the queue holds four or more, the four oldest leave as one
``ip`` beat, so beat ``b`` of a sector carries sector bits ``4b`` to ``4b+3``.
The queue is emptied at the sector start. A partial beat left when the gate
falls is discarded at the next sector start. ``ip_gate`` is ``cnd_gate``
delayed by 8 cycles, and ``ip_valid`` is only set while it is high.

Zero-phase start
~~~~~~~~~~~~~~~~

The preamble (pattern ``1100``) is a tone with a period of 4 bits. Its phase
at the sampling instants, compared with the phase the target gives at the
ideal instants, is the timing error modulo one bit. The ZPS measures it in two
windows of 32 bits, 64 bits apart, from the preview beats, derives the
frequency error from the difference, and corrects both. It works on the
preview path, not on the equalized stream, because the round trip through the
AGC and the equalizer is longer than the time the preamble allows. Shorter or
closer windows are not enough, because the 6-bit ADC quantization alone gives
the frequency estimate from two 16-bit windows an error near 0.1% that grows to
a quarter bit by the sync mark.

For preview beat ``b`` of the sector with samples ``y_0`` to ``y_3``:

.. code-block:: text

   window A: beats 1..8,    IA = sum (y_0 - y_2),  QA = sum (y_3 - y_1)
   window B: beats 17..24,  IB = sum (y_0 - y_2),  QB = sum (y_3 - y_1)
   reference: Hr = g0 - g2 + g4,  Hi = g3 - g1
              (RU, RV) = (Hr + Hi, Hi - Hr)

``g0`` to ``g4`` are the target taps of the sector. Each of the three vectors
``(4*IA, 4*QA)``, ``(4*IB, 4*QB)`` and ``(16*RU, 16*RV)`` goes through the same
vectoring CORDIC on 16-bit signed ``x``, ``y`` and ``z`` (no value overflows):

.. code-block:: text

   fold:   if x >= 0:       z = 0
           else if y >= 0:  (x, y) = (y, -x),  z = 4096
           else:            (x, y) = (-y, x),  z = -4096
   for i = 0..7:
           if y >= 0:  (x, y, z) = (x + (y >>> i), y - (x >>> i), z + A[i])
           else:       (x, y, z) = (x - (y >>> i), y + (x >>> i), z - A[i])
   A = (2048, 1209, 639, 324, 163, 81, 41, 20)

Both updates of an iteration use the ``x`` and ``y`` from before it. The
results are the angles ``zA``, ``zB`` and ``zR`` in bits times 2^12.
``wrap(v) = low_12(v + 2048) - 2048`` reduces an angle to one bit. The phase
and frequency, both negated, and the step correction follow:

.. code-block:: text

   nt = wrap(zR - zB)              minus the phase at the centre of window B
   nd = wrap(zA - zB)              minus the phase drift over 64 bits
   F  = (nd * STEP) >>> 11         step correction, sign-extended to 24 bits

If any sample of beats 1 to 8 was erased, ``nt``, ``nd`` and ``F`` are zero.
The phase drifts by ``-nd / 64`` per bit around the centre of window B, which
is bit 83.5. ``F`` stops the drift from beat ``n_F`` of the main path on. The
remaining phase error at the first instant of that beat is removed by a
forward jump of less than one bit in the jump beat ``n_J``:

.. code-block:: text

   P = nd * (2*K[n_F] - 167)
   u = low_12(nt + (P >>> 7))
   J[n_J] = (u * STEP) >> 5

``K`` is the main path's bit counter. Because the main path runs 32 cycles
behind, ``K[n_F]`` usually lies before bit 83.5, and the same formula then
takes the phase back to that bit.

A forward jump of ``u`` bits (times 2^-12) is equivalent to a backward jump of
``1 - u`` bits with one preamble bit skipped, which does not matter before the
sync mark.

The cycles follow from the cycle ``w`` in which preview beat 24 leaves the
preview path. The main NCO uses ``F`` from cycle ``n_F = w + 12`` on and jumps
in cycle ``n_J = w + 15``, so the jump changes the main instants handled in
cycle ``w + 16`` and later. In cycle ``w + 17`` the interpolator pulses
``ip_zps_valid`` with ``ip_zps_bit = K[w + 16]`` (the first main sector bit
after the jump) and ``ip_zps_freq = F``. Each step of this sequence happens
only if the preview gate level has been high in every cycle from ``w + 1`` on,
so a gate that falls during the sequence ends it. The main path clears the
correction at its own marked beat, so the tail of the previous sector keeps its
correction while the preview path already measures the next one.

For the ZPS to see a clean tone, bits 4 to 99 of the sector must lie in the
preamble and clear of the intersymbol interference from the bits before it, so
the read gate must rise within the first 24 bits of a 128-bit preamble. The
main path takes the correction near bit 66 at 2.2 Gb/s, bit 78 at 1.5 Gb/s and
bit 88 at 0.9 Gb/s, which leaves the equalizer and the framer at least 36
corrected preamble bits before the sync mark.

AGC
---

The AGC multiplies every ``ip`` sample by its gain ``g`` (20-bit, 1.0 =
2^16), which is 2^16 after reset and runs on across sectors:

.. code-block:: text

   ag = sat_8((ip * (g >> 8) + 128) >>> 8)

The gain used is the value of ``g`` in the cycle the beat is on ``ip``.
ACQ_LEN, AGC_TGT (7-bit unsigned) and AGC_SHIFT are loaded at the ``ip_gate``
rising edge. Let ``L = ACQ_LEN >> 2``. The gain is updated once per error
value:

.. code-block:: text

   acquisition, ag beat b < L of the sector, no erased sample:
       err = 4 * AGC_TGT^2 - (ag_0^2 + ag_1^2 + ag_2^2 + ag_3^2)
   tracking, gated eq beat b >= L + 1 of the sector, no erased sample, not quiet:
       err = sum over lanes of z * (z - y)      (z = eq_ideal, y = eq_data)
   update:
       g = clamp(g + (err >>> AGC_SHIFT), 2^14, 2^20 - 1)

Acquisition drives the mean square of the ``ag`` samples to AGC_TGT^2, which
does not depend on the sampling phase of the preamble tone. Tracking drives the
equalized samples to the ideal ones. Gated eq beats are counted from the
``eq_gate`` rising edge like the framer counts them. An acquisition error from
the ``ag`` beat in cycle ``c`` changes the gain used from cycle ``c + 4`` on,
and a tracking error from the eq beat in cycle ``v`` from cycle ``v + 5`` on.
The two kinds never meet in one cycle. ``agc_gain`` is ``g >> 8``. A quiet
eq beat is defined in the equalizer chapter (16 equal decisions on ``eq_dec``
over the beat and the three eq beats before it). Skipping it keeps a long run
on a channel with DC, such as the zero pad, from pulling the gain toward the
run level.

Timing loop
-----------

The timing loop is a second-order loop driven by a decision-directed
Mueller and Muller detector on the equalized samples ``y`` (``eq_data``) and
their ideal values ``z`` (``eq_ideal``). It counts positions from the
``eq_gate`` rising edge like the framer, so position ``p`` is lane ``p mod 4``
of gated beat ``p >> 2``, and it loads KP_ACQ, KI_ACQ, KP_TRK, KI_TRK,
ACQ_LEN, MRK_LEN and STEP at that edge.

Sector start
~~~~~~~~~~~~

At the ``eq_gate`` rising edge the loop clears its state: integrator ``f = 0``,
proportional term ``r = 0``, ``tl_adj = 0`` and ``tl_lock = 0``. When
``ip_zps_valid`` arrives in cycle ``v`` while ``eq_gate`` is high and the loop
is not locked, the loop loads ``f = ip_zps_freq``, ``r = 0`` and
``B = ip_zps_bit``. At 2.2 Gb/s the pulse comes in the cycle of the rising
edge itself, and it is then taken after the clearing. From cycle ``v + 1`` on,
``tl_lock`` is set, ``tl_adj`` shows ``sat_24(f + r)``, which is ``F``, and
``tl_freq`` shows ``sat_16(F >>> 5)``, so the NCO keeps the ZPS correction
until the first update. The equalizer shifts its output by two samples, so position ``p``
holds sector bit ``p - 2``. The detector runs on a gated beat whose first
position ``4b`` satisfies ``4b >= B + 12``, which leaves the equalizer ten bits
to flush the samples from before the jump.

Detector and filter
~~~~~~~~~~~~~~~~~~~

For a gated beat ``b`` with samples ``y_0..y_3``, ``z_0..z_3`` and the last
sample ``y_-1``, ``z_-1`` of the previous beat:

.. code-block:: text

   E = sum over j = 0..3 of (y_j * z_(j-1) - y_(j-1) * z_j)

The gains ``KP`` and ``KI`` of a beat are shifted in three gears by the
position ``4b`` of its first sample:

.. code-block:: text

   gear          positions                               KP                    KI
   acquisition   4b < ACQ_LEN                            KP_ACQ                KI_ACQ
   mark          ACQ_LEN <= 4b < ACQ_LEN + 64*MRK_LEN    max(KP_TRK - 1, 0)    max(KI_TRK - 2, 0)
   tracking      ACQ_LEN + 64*MRK_LEN <= 4b              KP_TRK                KI_TRK

MRK_LEN (4-bit unsigned) is the length of the mark gear in units of 64 bits,
and MRK_LEN = 0 leaves the mark gear out. Over the acquisition beats, from
gated beat 4 on, the equalizer takes its decisions from the written preamble
pattern (see Preamble training in the equalizer chapter), so ``z`` is the
ideal preamble response during acquisition. A beat on which the detector runs
updates the filter with the detector output scaled by the bit period:

.. code-block:: text

   s = STEP >> 10                       ADC samples per bit times 16
   h = 2^(KI - 1), or 0 when KI = 0
   r = sat_24((E * s * 2^4) >>> KP)
   f = sat_24(f + ((E * s + h) >>> KI))
   tl_adj = sat_24(f + r)

The correction ``tl_adj`` is counted in ADC samples per bit, so a correction
of a given size moves the sampling phase by a smaller fraction of a bit in a
slow zone. Scaling ``E`` by ``s`` gives the loop the same gain in bits at
every zone rate, within 6% over the supported STEP range, and one set of
gains suits the whole zone table. Without it the loop at 0.9 Gb/s was 2.4
times slower than at 2.2 Gb/s and could not pull in the frequency error that
the zero-phase start leaves before the phase had moved by more than a tenth
of a bit. ``s`` is 17 at 2.2 Gb/s, 25 at 1.5 Gb/s and 42 at 0.9 Gb/s, and
``s = 16`` gives the filter of earlier revisions.

The integral step is rounded to the nearest value (``h``). Truncated, it
would lower ``f`` by half an LSB per beat on average. The loop can cancel that
only with a standing detector output, that is a standing phase error, and with
LMS on the equalizer keeps adapting its taps to remove it, so the sampling
phase walks the same way over the whole sector. Over a quiet run, where
``r = 0``, the biased ``f`` would also drift the phase. Measured results
below gives the size of both.

A beat with an erased sample in ``y_-1`` to ``y_3``, or a quiet beat (see the
equalizer chapter), updates nothing and sets ``r = 0``, so the loop holds
during a thermal asperity and over a long run. On a run the settling channel
response still moves the samples, which the detector would read as a phase
error. The proportional term
acts as a step change until the next update, which is about four bits. The
updates from an eq beat presented in cycle ``v`` appear on ``tl_adj`` and
``tl_freq`` in cycle ``v + 5`` (one cycle earlier than in earlier revisions).
``tl_freq`` is ``sat_16(f >>> 5)``, the frequency correction in ADC samples
per bit times 2^16.

The mark gear doubles the proportional gain of tracking and quadruples its
integral gain, which keeps the damping of the loop. It is meant for the
frequency error that the ZPS leaves (about 0.1% rms at 20 dB), which the
tracking gains pull in only over thousands of bits while the phase runs ahead
by more than half a bit. The stronger gear pulls it in while the sync mark
and the first codeword bits pass, and the weaker tracking gear then keeps the
phase noise of the long data run low.

From an NCO instant to the step correction its sample causes, the loop delay
is 24 cycles: 7 to the FIR output beat, 2 through the AGC, 9 through the
equalizer, 5 in the loop and 1 into the NCO step register.

At the ``eq_gate`` falling edge the loop clears ``f``, ``r``, ``tl_adj`` and
``tl_lock`` again. An edge in cycle ``v`` shows the cleared ``tl_adj`` and
``tl_lock`` from cycle ``v + 1``, and drops every update still in the loop
(those that would appear in cycle ``v + 1`` or later). ``tl_freq`` therefore
keeps the value it shows in the cycle of the falling edge until the next
lock.

Ports
-----

The four units share ``clk``, ``rst_n`` and ``fe_cfg``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Unit
     - Width
     - Meaning
   * - ``adc_data``, ``rgate``
     - cond in
     - 24, 1
     - Four ADC samples and the read gate, every cycle.
   * - ``eq_base_valid``, ``eq_base_error``
     - cond in
     - 1, 11
     - Baseline error from the equalizer, one cycle after its output beat.
   * - ``cnd_data``, ``cnd_erase``, ``cnd_gate``
     - cond out
     - 32, 4, 1
     - Conditioned samples, TA flags and gate, every cycle.
   * - ``ip_valid``, ``ip_data``, ``ip_erase``, ``ip_gate``
     - interp out
     - 1, 32, 4, 1
     - Bit-rate beats.
   * - ``ip_zps_valid``, ``ip_zps_bit``, ``ip_zps_freq``
     - interp out
     - 1, 16, 24
     - ZPS done, first bit after the jump, step correction ``F``.
   * - ``tl_adj``, ``tl_lock``
     - loop out
     - 24, 1
     - Step correction and its valid level.
   * - ``tl_freq``
     - loop out
     - 16
     - Frequency correction for the metrics.
   * - ``ag_valid``, ``ag_data``, ``ag_erase``, ``ag_gate``
     - AGC out
     - 1, 32, 4, 1
     - Gain-corrected beats.
   * - ``agc_gain``
     - AGC out
     - 12
     - Current gain, 1.0 = 256.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Unit
     - Use
   * - DC_SHIFT
     - cond
     - Mean loop gain 2^-(DC_SHIFT+2) per cycle, 0 turns the loop off.
   * - BLC_SHIFT
     - cond
     - Baseline loop step 2^-(BLC_SHIFT+4) of the baseline error, 0 turns the
       loop off.
   * - MRA
     - cond
     - Quadratic asymmetry coefficient, value/2^14.
   * - TA_THR, TA_EXT
     - cond
     - TA threshold on the cycle mean in half ADC steps, 0 turns detection
       off, and the flag extension in samples.
   * - STEP
     - interp, loop
     - ADC samples per bit, U2.14.
   * - TARGET
     - interp
     - Reference phase of the preamble tone for the ZPS.
   * - ACQ_LEN
     - AGC, eq, loop
     - Bits of acquisition and preamble training after the gate edge.
   * - AGC_TGT, AGC_SHIFT
     - AGC
     - Acquisition amplitude (RMS of ``ag``) and the update shift.
   * - KP_ACQ, KI_ACQ, KP_TRK, KI_TRK
     - loop
     - Shifts of the proportional and integral gains.
   * - MRK_LEN
     - loop
     - Length of the mark gear in units of 64 bits, 0 leaves it out.

``fe_cfg`` is 288 bits wide. The fields added for the baseline loop, the
LMS gear and the mark gear sit after those of earlier revisions: BLC_SHIFT at
[275:272], EQ_GEAR at [277:276], EQ_GLEN at [283:278] and MRK_LEN at
[287:284].

Recommended zone values
-----------------------

Start a zone from these values and trim them on the drive.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Value
     - Reason
   * - KP_ACQ, KI_ACQ
     - 5, 9
     - Pulls the residual ZPS error in within about 100 bits.
   * - KP_TRK, KI_TRK
     - 5, 8 with PR(12321), 6, 12 with EEPR4
     - The gains count in bits at every zone rate, so they follow the target
       and not the rate. The timing detector has a higher gain with EEPR4
       than with PR(12321), so the EEPR4 zones take weaker shifts. The
       integral gain must pull in the frequency error that the zero-phase
       start leaves, about 0.1% at 20 dB, within the first few hundred bits.
       With PR(12321), a weaker integral gain (KI_TRK 10) lets the phase ramp
       away while the equalizer adaptation takes up part of the ramp, and a
       weaker proportional gain (KP_TRK 6) lets the phase run off while the
       frequency is pulled in. With EEPR4 at 20 dB, KP_TRK 5 lets more noise
       into the phase and missed 4 to 10 marks or codewords per 1,000 trials
       in ``tb_timing``, against 0 or 1 with KP_TRK 6.
   * - MRK_LEN
     - 0
     - With the gains above, the mark gear (MRK_LEN 2 or 4) raised the misses
       of the 20 dB sync trials with EEPR4 at every rate and failed lock
       trials with PR(12321) in ``tb_timing``, so it is left out. It stays
       available for a zone whose own sync trials show fewer misses with it.
   * - ACQ_LEN
     - preamble length minus 16
     - Ends AGC acquisition and the equalizer's preamble training before the
       sync mark, because the mean-square rule and the trained pattern only
       hold on the preamble.
   * - AGC_TGT
     - RMS of the preamble at the equalizer input
     - The equalizer taps then only shape the response.

The read gate must rise within the first 24 bits of the preamble (see
Zero-phase start).

Measured results
----------------

``make bench-tb_timing`` runs these trials against the channel model at
26 dB with the default noise mix, the recommended loop gains of each target
(MRK_LEN 0) and SYNC_TOL 3. The sync trials run again at 20 dB, the
reference noise of the zone table. They use random phase and alternating
offsets of +0.3% and -0.3% on a 128-bit preamble. A trial counts when the
framer finds the primary mark and the delivered codeword samples agree with
the written bits, so a timing slip later in the codeword also counts as a
miss.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Trial set
     - Requirement
     - Result
   * - Sync, Lorentzian channel with EEPR4, 26 dB, 1,000 trials at each of
       2.2, 1.5 and 0.9 Gb/s
     - at least 99%
     - 100%, 100%, 100%
   * - Sync, Lorentzian channel with EEPR4, 20 dB, 1,000 trials at each
       rate
     - at least 99%
     - 100%, 99.9%, 100% (mark in place in all 3,000)
   * - Sync, tanh channel with PR(12321), 20 dB, 1,000 trials at each rate
     - at least 99%
     - 99.7%, 100%, 100%
   * - Lock, tanh channel, noiseless, 24 trials
     - mark within 0.15 bit, tracking within 0.2 bit
     - 24 of 24
   * - Lock, tanh channel, 26 dB, 24 trials
     - mark within 0.15 bit, tracking within 0.2 bit
     - 24 of 24
   * - Frequency acquisition, tanh channel, 26 dB, +0.3% and -0.3%,
       16 starting phases 1/16 bit apart at each of 2.2, 1.5 and 0.9 Gb/s
       (96 trials)
     - bit-exact with the model, sync at the first opportunity, mark within
       0.15 bit, tracking within 0.2 bit
     - 96 of 96, worst mark error 0.109 bit
   * - Mark gear (MRK_LEN 2), Lorentzian channel, 4 trials at the four
       bench steps
     - bit-exact with the model
     - bit-exact
   * - Equalizer adaptation (EQ_MU 4) with the loop, noiseless 4 KiB
       sector at 2.2 Gb/s
     - error in the last window at most 1.25 times the first plus 0.25,
       tracking within 0.2 bit
     - 2.65 and 2.58 rms, 0.064 bit
   * - Zero run of 1,024 bits (the 4 KiB pad) in a noiseless sector at
       2.2 Gb/s, EQ_MU 4, AGC_SHIFT 1, DC loop off
     - error after the run at most 1.25 times the start plus 0.25, tracking
       within 0.2 bit
     - 2.50 and 2.94 rms, 0.081 bit
   * - One 4,224-bit codeword on the tanh channel at 2.2 Gb/s, 24 dB,
       offset -0.3%, that slipped with the accumulators loaded on a step
       (``slip_tanh_24db``)
     - bit-exact with the model, sync at the first opportunity with the
       codeword intact
     - bit-exact, codeword match 1.000
   * - Preamble decisions, tanh channel with PR(12321), 2.2 Gb/s, 20 dB,
       40 trials
     - bit-exact with the model, and at least 90% of the judged trained
       decisions equal to the written preamble in at least 95% of trials
     - bit-exact, 39 of 40 trials (97.8% of 3,080 judged decisions, worst
       trial 89.4%). Without training 0 of 40 (57.2%)

MR-asymmetry correction and the loaded target run on the tanh channel with
the mean loop alone (DC_SHIFT 8), at the four bench steps with an offset of
+0.3%.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Trial set
     - Requirement
     - Result
   * - MR asymmetry (``bitexact_mra``): MRA 31, -32, 13 and -7, each on
       the channel asymmetry it cancels (0.121, -0.125, 0.051, -0.027 of
       ``y^2`` at an ADC scale of 16), noiseless and at 26 dB. Every sector
       is read again with MRA 0 and with the extreme MRA of the opposite
       sign. A last sector at an ADC scale of 28 with asymmetry 0.121 is
       read with MRA -32 and with MRA 0
     - bit-exact with the model in every run, less mean square equalizer
       error with the cancelling MRA than with MRA 0 over the noiseless
       sectors, and conditioned samples at the ends of their range in the
       last sector with MRA -32 and none with MRA 0
     - 26 of 26 runs bit-exact. Lower error on all four noiseless sectors,
       8.14 against 12.31 (40.64 against 46.20 at 26 dB). 54 conditioned
       samples saturated in the last sector
   * - Loaded target 4, 14, 22, 20, 10 (``bitexact_loaded``), four sectors
       noiseless and four at 26 dB
     - bit-exact with the model, and the noiseless sectors synced at the
       first opportunity
     - 8 of 8 bit-exact, all 8 synced at the first opportunity

The phase errors of the lock trials are taken against the mean phase of the
tracked data, so a trial also fails when the loop settles away from the phase
the ZPS chose.

The timing slips at 20 dB, counted as Lorentzian trials with the mark in
place whose codeword is lost, fell from 3, 5 and 3 per 1,000 sectors at 2.2,
1.5 and 0.9 Gb/s on the previous revision (unscaled loop, ``h`` in the main
path, KP_TRK 5 and KI_TRK 8 on both channels) to 0, 1 and 1. On that
revision the frequency acquisition sweep met the tolerances in 87 of 96
trials, with a worst mark error of 0.482 bit at 0.9 Gb/s, where the loop was
2.4 times slower than at 2.2 Gb/s and pulled in the frequency error of the
ZPS (up to 0.16% at 26 dB) over about 500 bits. The scaled loop alone gave
93 of 96. With the scaled loop and ``h`` in the main path, the tanh channel
at 20 dB found the mark at its first opportunity in 997, 950 and 910 of 1,000
trials at 2.2, 1.5 and 0.9 Gb/s. Most misses were syncs on the backup mark,
and neither the loop gains nor the scaling changed these counts.
Band-limiting the main path raised them to 1,000 and 1,000 at the two slow
rates.

The preamble trials run the tanh channel with the PR(12321) target at
2.2 Gb/s, 20 dB, random phase and offsets of +0.3% and -0.3%, and compare every
output with the cycle model. Each trained decision is compared with the
written bit its sample stands for, found from the instant of the main NCO and
the cursor delay of the equalizer design. A decision whose instant lies within
0.2 bit of a bit boundary could stand for either bit and is not judged.

Coefficient table
-----------------

.. include:: timing_coef.rst
