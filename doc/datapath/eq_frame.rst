Equalizer and framing
=====================

The equalizer (``wp_eq``) shapes the gain-corrected samples to the zone's
five-tap partial-response target, takes tentative bit decisions and forms the
ideal sample of every equalized sample. It also flags the beats that look like
the preamble tone. The framer (``wp_frame``) qualifies the preamble from those
flags, finds a sync mark by comparing the equalized samples with the ideal
response of each mark, and delivers the codeword to the sector buffer in
beat-aligned beats with one end-of-sector report per read gate. Both units are fixed-latency pipelines that take a beat in any cycle and
never stall.

This chapter defines both units bit-true. Every number is a two's-complement
integer, every shift right (``>>>``) is arithmetic and rounds toward minus
infinity, and ``clamp(v, lo, hi)`` limits ``v`` to the closed range.

Equalizer
---------

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fe_cfg``
     - in
     - 288
     - Front-end settings of the latest read gate. The equalizer reads
       EQ_TAPS, EQ_MU, EQ_FREEZE, EQ_GEAR, EQ_GLEN, TARGET and ACQ_LEN.
   * - ``ag_valid``
     - in
     - 1
     - A beat of four samples is present.
   * - ``ag_data``
     - in
     - 32
     - Samples ``x``, 8-bit signed, sample 0 (earliest) in [7:0].
   * - ``ag_erase``
     - in
     - 4
     - Erasure flag of each sample.
   * - ``ag_gate``
     - in
     - 1
     - Read-gate level, sampled in every cycle.
   * - ``eq_valid``
     - out
     - 1
     - An output beat is present.
   * - ``eq_data``
     - out
     - 32
     - Equalized samples ``y``, 8-bit signed.
   * - ``eq_ideal``
     - out
     - 32
     - Ideal samples ``z``, 8-bit signed, aligned with ``eq_data``.
   * - ``eq_dec``
     - out
     - 4
     - Tentative NRZ decisions, aligned with ``eq_data``.
   * - ``eq_erase``
     - out
     - 4
     - Erasure flags, aligned with ``eq_data``.
   * - ``eq_tone``
     - out
     - 1
     - Tone flag of the beat (see Tone flag).
   * - ``eq_gate``
     - out
     - 1
     - Read-gate level, delayed with the data.
   * - ``eq_base_valid``
     - out
     - 1
     - The baseline error is valid (see Baseline error), one cycle after its
       output beat.
   * - ``eq_base_error``
     - out
     - 11
     - Baseline error ``E``, signed, 0 when not valid.

Sample numbering
~~~~~~~~~~~~~~~~

Every input beat counts, whether the gate is high or low. Input beats are
numbered ``n = 0, 1, 2, ...`` from reset, and input beat ``n`` carries samples
``x[4n]`` to ``x[4n+3]`` in lanes 0 to 3 with erasure flags ``e[4n+j]``. All
history (sample delay line, decisions) starts from zero at reset. A decision of
zero before the first real decision is taken as the NRZ bit 0.

Output beat ``n`` carries samples ``4n-2`` to ``4n+1``, so lane ``j`` of output
beat ``n`` holds ``y``, ``z``, the decision ``d`` and ``e`` of sample
``4n-2+j``. The two-sample shift is what the tentative detector needs to see
two samples past each decision, and it keeps the latency fixed in cycles. The
framer and the timing loop treat the output as a plain stream of samples, so
the grouping does not matter to them. Output beat ``n`` carries the gate level
of input beat ``n``. Samples -2 and -1, in lanes 0 and 1 of output beat 0, are
not decided. They carry ``y = 0``, ``e = 0`` and ``d = 0``, and their ideal
samples follow from those decisions like any other.

FIR
~~~

The equalizer has ten taps ``W[0]`` to ``W[9]``, each 10-bit signed with value
``W/128``. ``W[0]`` multiplies the newest sample.

.. code-block:: text

   acc[k] = sum over i = 0..9 of W[i] * x[k-i]
   y[k]   = clamp((acc[k] + 64) >>> 7, -128, 127)

All four outputs of an input beat use the same tap values, the values held when
the beat enters the multiplier (see Adaptation for when an update lands).

Tentative decisions
~~~~~~~~~~~~~~~~~~~

The decisions come from a fixed-delay tree search with decision feedback and a
delay of two bits. Decision ``d[k]`` is the NRZ bit of sample ``k``, and
``a[k] = 2*d[k] - 1`` is its bipolar form. Let ``g0`` to ``g4`` be the target
taps. With the four previous decisions known, the residuals of the three
samples that ``d[k]`` reaches first are

.. code-block:: text

   r0 = y[k]   - (g1*a[k-1] + g2*a[k-2] + g3*a[k-3] + g4*a[k-4])
   r1 = y[k+1] - (g2*a[k-1] + g3*a[k-2] + g4*a[k-3])
   r2 = y[k+2] - (g3*a[k-1] + g4*a[k-2])

For each of the eight hypotheses ``(b0, b1, b2)`` in {-1, +1} for
``(a[k], a[k+1], a[k+2])`` the distance is

.. code-block:: text

   s0 = g0*b0
   s1 = g1*b0 + g0*b1
   s2 = g2*b0 + g1*b1 + g0*b2
   D(b0, b1, b2) = (r0 - s0)^2 + (r1 - s1)^2 + (r2 - s2)^2

``d[k] = 1`` if the smallest ``D`` with ``b0 = +1`` is strictly smaller than
the smallest ``D`` with ``b0 = -1``, otherwise ``d[k] = 0``. Only ``d[k]`` is
kept. ``d[k+1]`` is decided in the next step with ``a[k]`` fed back. The
arithmetic is exact, and no intermediate value is rounded or saturated.

The hardware evaluates this rule in an equivalent linear form. It precomputes
the outcome for all 16 combinations of the four fed-back decisions and picks
one with the decisions just taken, so four decisions are made per cycle. You
only need the rule above to model it.

Preamble training
~~~~~~~~~~~~~~~~~

Over most of the preamble the decisions are not searched. They follow the
written pattern ``1100``, and only its phase is taken from the equalized
samples. The reason is the PR(12321) target, which passes the preamble tone at
a ninth of its peak and gives the tone and the pattern ``0101`` ideal samples
of the same size. The tree search then often settles on the wrong pattern, and
its ideal samples would mislead the adaptation and the timing loop just when
they acquire.

Input beats are numbered ``n`` as in `Sample numbering`_, and the gated input
beats of a sector ``m = 0, 1, 2, ...`` as in `Tone flag`_. Output beat ``n`` is
trained when all of these hold for input beat ``n``:

* it is gated beat ``m`` of its sector with ``m >= 4`` and ``4*m < ACQ_LEN``,
* the target taps in force for the beat give ``Hr`` and ``Hi`` (below) that
  are not both zero.

The phase comes from the equalized samples of input beats ``n - 3`` to ``n``
(samples ``4n-12`` to ``4n+3``), whether or not those beats were gated. A
sample before sample 0 counts as ``y = 0``.

.. code-block:: text

   I  = sum over j = n-3..n of (y[4j]   - y[4j+2])
   Q  = sum over j = n-3..n of (y[4j+1] - y[4j+3])
   Hr = g0 - g2 + g4
   Hi = g3 - g1
   A  = Hi*I + Hr*Q
   B  = Hr*I - Hi*Q
   r  = 0 if A >= 0 and B >= 0
        1 if A <  0 and B >= 0
        2 if A <= 0 and B <  0
        3 if A >  0 and B <  0

All four decisions of a trained output beat (samples ``k = 4n-2`` to
``4n+1``) are

.. code-block:: text

   d[k] = 1 if (k + r) mod 4 < 2, else 0

This is the rotation of ``1100`` whose unclamped ideal response correlates
best with the 16 samples, taking the smallest ``r`` when two correlations are
equal. With ``C_r`` the correlation of rotation ``r``, ``2*A = C_0 - C_1`` and
``2*B = C_0 + C_1``. ``Hr`` and ``Hi`` are the reference of the zero-phase
start in the timing chapter.

Trained decisions are used like searched ones. They give the ideal samples,
enter the quiet test and are fed back, so the search that follows the last
trained beat starts from four trained decisions. The other outputs of the beat
do not change. The rotation can change from beat to beat, for example when the
zero-phase start skips a preamble bit.

Training needs the read gate placed as in `Read gate placement`_ and ACQ_LEN
no larger than the preamble length minus 12. The last trained sample then lies
in the preamble, well before the sync mark. With ACQ_LEN at most 16 no beat is
trained.

Ideal samples
~~~~~~~~~~~~~

.. code-block:: text

   z[k] = clamp(g0*a[k] + g1*a[k-1] + g2*a[k-2] + g3*a[k-3] + g4*a[k-4], -128, 127)

Adaptation
~~~~~~~~~~

The taps adapt by sign-error LMS toward the target. Each tap has a 28-bit
signed accumulator ``A[i]``, and ``W[i] = A[i] >>> 18``, so the accumulator
carries 18 fraction bits below the applied tap. For output beat ``n`` the
update is computed from its four samples ``k = 4n-2 .. 4n+1``:

.. code-block:: text

   sgn[k] = 0 if e[k] = 1, else sign(y[k] - z[k])   (sign is -1, 0 or +1)
   G[i]   = sum over the four k of sgn[k] * x[k-i]
   h      = EQ_GEAR if output beat n tracks, else 0
   A[i]   = clamp(A[i] - G[i] * 2^(EQ_MU + 4 - h), -2^27, 2^27 - 1)

Output beat ``n`` tracks when input beat ``n`` is gated beat ``m`` of its
sector (numbered as in `Tone flag`_) with ``m >= 32*EQ_GLEN``. The step
therefore shifts down by EQ_GEAR (0 to 3) once the taps have converged, which
lowers the tap noise of sign-error LMS by the same factor. EQ_GEAR = 0 keeps
one step for the whole sector, and EQ_GLEN = 0 with EQ_GEAR set uses the small
step from the gate edge.

``x[k-i]`` is the same input sample that produced ``acc[k]``. An update is
applied only when all of these hold for output beat ``n``:

* its gate level is high,
* EQ_FREEZE is 0 in the settings in force for the beat,
* the beat is not quiet (see Quiet beats),
* no gate rising edge has reached the equalizer input in a cycle after the
  one in which input beat ``n`` was presented.

An update from the input beat presented in cycle ``t`` changes the taps used by
every input beat presented in cycle ``t + 10`` or later, and by none presented
earlier. Erased samples keep the decisions and ideal samples running but add
nothing to ``G``, so the taps hold over an erasure.

Baseline error
~~~~~~~~~~~~~~

The equalizer reports a decision-directed measure of the DC left in its
output, which the conditioning stage integrates into its baseline loop (see
DC and baseline correction in the timing chapter). For output beat ``n``

.. code-block:: text

   E = sum over the four k of (y[k] - z[k])

with the clamped 8-bit ``y`` and ``z``. ``E`` is valid when all of these
hold for output beat ``n``:

* its gate level is high,
* the beat is not quiet,
* no sample of the beat is erased,
* input beat ``n`` is gated beat ``m`` of its sector with ``4*m >= ACQ_LEN``,
  in the settings in force for the beat.

The acquisition beats are left out, because the gain and the timing are still
settling there. ``eq_base_valid`` and ``eq_base_error`` carry ``E`` of the
output beat presented in cycle ``t`` in cycle ``t + 1``, and are 0 in every
other cycle.

Quiet beats
~~~~~~~~~~~

Output beat ``n`` is quiet when the 16 decisions of output beats ``n - 3`` to
``n`` (samples ``4n-14`` to ``4n+1``) are all equal. Decisions of samples
before 0 count as 0, and the test runs on across gate edges like the decision
history. A quiet beat lies in a run of at least 16 equal bits, such as the
1,024-bit zero pad of a 4 KiB sector. A run carries neither timing nor shape
information, and on a channel with DC it sits at a level that the taps were not
fitted to, so adapting on it bends every tap toward the run level. The
equalizer adaptation, the AGC tracking and the timing loop therefore skip
quiet beats. The AGC and the timing loop form the same test from ``eq_dec``.

Settings at the gate edge
~~~~~~~~~~~~~~~~~~~~~~~~~

A gate rising edge reaches the equalizer in the first cycle in which
``ag_gate`` is high after a cycle in which it was low, with or without a beat.
The previous level is taken as low after reset, so a gate that is high in the
first cycle after reset counts as a rising edge.

At that edge the accumulators are loaded with the EQ_TAPS field half an
applied step up, ``A[i] = tap_i * 2^20 + 2^17`` (so ``W[i] = 4 * tap_i``, and
a register tap of 32 is a gain of 1). The half step makes the truncated gain
``A[i] >>> 18`` round the accumulator from the start of the sector. A load
exactly on a step would let the first update that lowers a tap by any amount
lower its gain by a whole step, while a rise has to build up a whole step, so
the small symmetric tap noise of sign-error LMS at the large step would become
one-sided steps down in the first bits of the sector. Every input beat presented in that cycle or later uses the new
taps. EQ_MU, EQ_FREEZE, EQ_GEAR, EQ_GLEN, ACQ_LEN and the target taps are
taken from ``fe_cfg`` in the same cycle. Each pipeline stage keeps its own copy and switches when the beat
presented in the edge cycle reaches it, so every output beat is computed
entirely with the settings in force when its input beat was presented. Output
beat ``n`` thus uses the new target for all four of its samples, although two
of them came from input beat ``n - 1``. Decision history and the sample delay
line run on across the edge.

The rule that drops updates from before the edge assumes that the gate level
never changes twice within 12 cycles. The bound checker asserts this.

Tone flag
~~~~~~~~~

The equalizer tests its input, not its output, for the period-4 preamble tone.
At the input the tone carries most of the preamble's energy whatever the
target, whereas a target such as PR(12321) passes the tone at only a ninth of
its peak and the equalized noise then dominates.

Input beats with ``ag_valid`` and ``ag_gate`` both high are the gated beats.
They are numbered ``m = 0, 1, 2, ...`` from the gate rising edge, and a beat
presented in the edge cycle is beat 0. For gated beat ``m`` with samples
``x0`` to ``x3``:

.. code-block:: text

   i[m] = x0 - x2
   q[m] = x1 - x3
   e[m] = x0^2 + x1^2 + x2^2 + x3^2
   I = i[m-3] + i[m-2] + i[m-1] + i[m]          (Q and P alike from q and e)
   tone[m] = 1 if m >= 3 and I^2 + Q^2 > 4*P, else 0

A pure period-4 tone gives ``I^2 + Q^2 = 8*P`` at any phase and white noise
about ``P``, so the test passes when the tone holds more than about half of the
energy of the last 16 samples. Erasure flags do not take part. ``eq_tone`` of
output beat ``n`` is ``tone`` of input beat ``n``, and 0 if input beat ``n``
was not gated.

Latency
~~~~~~~

Output beat ``n`` is presented exactly 9 cycles after input beat ``n``, and
``eq_gate`` is ``ag_gate`` delayed by 9 cycles. A sample in lanes 0 and 1 of
an input beat leaves 9 cycles later in lanes 2 and 3. A sample in lanes 2 and
3 leaves in lanes 0 and 1 of the next output beat, which is 9 cycles after the
next input beat. The timing loop sees a sample's ideal value after this delay.

Target scaling
~~~~~~~~~~~~~~

The target taps are 6-bit signed. Scale the shape by the integer that makes
``|g0| + |g1| + |g2| + |g3| + |g4|`` close to 72. The ideal peak then uses
about 57% of the 8-bit range and leaves room for noise and overshoot. The two
standard targets are these.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Target
     - Scale
     - g0 .. g4
     - TARGET field
   * - PR(12321)
     - 8
     - 8, 16, 24, 16, 8
     - 0x0841_8408
   * - EEPR4
     - 12
     - 12, 24, 0, -24, -12
     - 0x34A0_060C

Program the AGC target for the same amplitude, because the equalizer taps only
shape the response.

Framing
-------

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``fe_cfg``
     - in
     - 288
     - Front-end settings of the latest read gate. The framer reads PRE_LEN,
       SYNC_PRI, SYNC_BAK, SYNC_TOL, SYNC_WIN, BAK_OFF, LEAD, NB and TARGET.
   * - ``eq_*``
     - in
     -
     - Equalizer output beats. ``eq_data`` drives the mark search and
       travels to the buffer with ``eq_erase``. ``eq_tone`` drives the
       preamble qualification, and ``eq_dec`` only the mismatch count.
   * - ``fe_beat_valid``
     - out
     - 1
     - A codeword beat is present. It must be accepted (no ready).
   * - ``fe_beat_data``
     - out
     - 32
     - Equalized samples of codeword bits ``4i`` to ``4i+3``.
   * - ``fe_beat_erase``
     - out
     - 4
     - Erasure flags of those samples.
   * - ``fe_beat_index``
     - out
     - 14
     - Beat index ``i``, from 0 to ``nb*96 - 1``.
   * - ``fe_beat_last``
     - out
     - 1
     - Set on beat ``nb*96 - 1``.
   * - ``fe_done_valid``
     - out
     - 1
     - One pulse per gate rising edge, in order.
   * - ``fe_done_status``
     - out
     - 2
     - 0 ok, 1 no sync, 2 truncated. Valid with the pulse.
   * - ``fe_done_backup``
     - out
     - 1
     - The codeword start came from the backup mark.
   * - ``fe_done_ta``
     - out
     - 1
     - An erased sample was delivered in the codeword.
   * - ``fe_sync_err``
     - out
     - 4
     - Bit mismatches of the mark that was used, 0 for no sync.
   * - ``fe_lead``
     - out
     - 1
     - One pulse per sector at the lead point.

Bit positions
~~~~~~~~~~~~~

The framer works on the beats whose ``eq_gate`` is high and ignores every
other beat. At each gate rising edge (the first cycle with ``eq_gate`` high
after a low cycle, with or without a beat) it starts a new sector, loads its
settings from ``fe_cfg`` in that cycle and clears its sample and decision
history to zeros. The first gated beat after the edge carries positions 0 to
3, the next 4 to 7, and so on, so position ``p`` is lane ``p mod 4`` of gated
beat ``p / 4``. ``y[p]`` and ``d[p]`` are the equalized sample and the decision
at position ``p``, and both are 0 for negative ``p``.

Preamble qualification
~~~~~~~~~~~~~~~~~~~~~~

A run counts consecutive gated beats whose ``eq_tone`` is set, up to 7, and
restarts at zero on a gated beat whose flag is clear. The preamble is qualified
on the first gated beat ``b`` after which the run is at least
``QUAL = PRE_LEN >> 5`` (4 for the default preamble), and the qualification
position is ``q = 4b + 3``. With ``QUAL = 0`` this is gated beat 0, so
``q = 3``. Qualification happens once per sector. The tentative decisions take
no part, so a target that passes the tone weakly qualifies as well as any
other.

Sync-mark search
~~~~~~~~~~~~~~~~

The search compares the last 16 equalized samples with the ideal response of
each mark. The reference ``r_M[0..15]`` of mark ``M`` is the target response of
its 16 bits, given the four bits written before it. For the primary mark these
are the end of the preamble, ``1100``, and for the backup mark they are the
zero filler that follows the primary mark, which requires BAK_OFF to be at
least 20. With ``a[-4..-1]`` those four bits and ``a[i] = M[15-i]`` for ``i``
in 0..15 (most significant bit first):

.. code-block:: text

   r_M[i] = g0*A[i] + g1*A[i-1] + g2*A[i-2] + g3*A[i-3] + g4*A[i-4],   A = 2*a - 1
   E_M    = r_M[0]^2 + ... + r_M[15]^2

``r_M`` is not clamped and ``E_M`` is the energy of the reference. Both are
formed from the settings loaded at the gate edge. At every position ``p`` the
framer forms the score

.. code-block:: text

   S_M(p) = sum over i = 0..15 of (2*r_M[i]*y[p-15+i] - y[p-15+i]^2)

which is ``E_M`` minus the squared distance between the samples and the
reference, so a larger score is a better fit. ``S_M(p)`` is 0 for negative
``p``. Mark ``M`` hits at ``p`` when both of these hold:

* the fit is close enough, ``8*S_M(p) >= (8 - SYNC_TOL) * E_M``, which is the
  squared distance being at most ``SYNC_TOL/8`` of ``E_M``,
* the score is a clear local maximum, ``S_M(p) > S_M(p-1)``,
  ``S_M(p) > S_M(p-2)``, ``S_M(p) >= S_M(p+1)`` and ``S_M(p) >= S_M(p+2)``.

A position is therefore decided only when the gated beat holding ``p + 2`` has
arrived. Let ``k = p - q`` for positions after qualification. The search
windows are

* primary, ``1 <= k <= SYNC_WIN``, for SYNC_PRI ending at ``p``,
* backup, ``BAK_OFF + 1 <= k <= BAK_OFF + SYNC_WIN``, for SYNC_BAK ending at
  ``p``.

Both windows include their last position, so a mark that ends on the last
position of its window is found. The framer takes the first position, in order,
at which either mark hits in its window. If both hit at the same position, the
primary wins. The search then stops for the sector.

* A primary hit at ``p`` gives codeword start ``s = p + BAK_OFF + 1``, the bit
  after the expected end of the backup mark ``e = p + BAK_OFF``, unless the
  marks disagree.
* A backup hit at ``p`` gives ``s = p + 1`` and sets ``fe_done_backup``.

The marks disagree when the backup mark fits (the first condition above) at a
position ``x`` in ``{e - 2, e - 1, e + 1, e + 2}`` with ``S_B(x) > S_B(e)``.
The backup window does not limit ``x``, and the fit at ``e`` itself is not
needed. The sector then ends with status no sync at position ``e + 2``, and no
beat is delivered. As for any no-sync sector, ``fe_sync_err``,
``fe_done_backup`` and ``fe_done_ta`` are 0. A codeword framed at a wrong
offset is far from every codeword because of the parity pattern (interface
specification, Parity pattern) and ends not converged, so the check only ends
such a sector at once instead of after its whole iteration budget. A primary hit that is one or two bits off never
frames a codeword while the backup mark is readable at its true position.

The check is decided with the gated beat that holds ``e + 2``, which is never
later than the beat that releases codeword beat 0 (the one holding
``s + 3 = e + 4``), so the decision is in place before any beat could leave.
If the gate falls before that beat arrives, the sector ends as truncated,
because a mark was found. The check needs BAK_OFF of at least 20, as the
backup reference does, and its outcome is not defined for a smaller offset.

``fe_sync_err`` reports the mismatches of the tentative decisions against the
mark that hit, ``min(mism, 15)`` with

.. code-block:: text

   mism(M, p) = number of i in 0..15 with d[p-15+i] != M[15-i]

It is a quality metric and does not decide a hit. If no hit has occurred when
``k`` reaches ``max(BAK_OFF + SYNC_WIN, 1)``, the sector ends with status no
sync at that position, and no beat is delivered.

Erased samples take part like any other. The local-maximum rule keeps a hit
off the two positions on either side of the true one. Choose the marks and
SYNC_TOL so that, at every other offset, the squared distance from each
reference to the ideal samples of the preamble, of the preamble running into
the mark, or of the other mark stays well above ``SYNC_TOL/8`` of ``E_M``. A
hit can then only land on the true mark position. Other marks and tolerances
are legal, and the framer processes them by the same rules, with more false
hits.

Codeword delivery
~~~~~~~~~~~~~~~~~

Codeword bit ``b`` is position ``s + b``. Beat ``i`` carries codeword bits
``4i`` to ``4i+3`` (lane ``j`` holds bit ``4i+j``) with the equalized sample
and erasure flag of each position. Beat ``i`` leaves with the gated input beat
that holds position ``s + 4i + 3`` (see Latency), so from the first codeword
beat on, each gated input beat gives exactly one codeword beat. After a backup
hit the first codeword beat can leave with the gated beat that decided the hit.
The sector ends with status ok on beat ``nb*96 - 1``, which also carries
``fe_beat_last`` and ``fe_done_valid`` in the same cycle.

``fe_done_ta`` is set if any delivered sample of the sector is erased.
``nb`` is the NB field in force for the sector.

Lead point
~~~~~~~~~~

``fe_lead`` pulses with the delivered beat whose index is

.. code-block:: text

   clamp((nb*384 - LEAD) >>> 2, 0, nb*96 - 1)

so it marks the beat that holds codeword bit ``nb*384 - LEAD`` and falls on the
last beat when LEAD is 0. A truncated sector that ends before that beat has no
lead pulse.

Gate falls and new gates
~~~~~~~~~~~~~~~~~~~~~~~~

A gate falling edge ends the sector if it has not ended yet. The status is
truncated if a mark was found, even if no beat was delivered, and no sync
otherwise. The done pulse follows every beat delivered before the edge. The rest of a partly
collected beat is dropped.

The gate is a level, so a new gate cannot rise before the previous one has
fallen. A gate that falls before the codeword end therefore ends its sector
as truncated, and the next rising edge starts a new sector with its own search
and beat indices from 0. Gated beats that arrive after a sector has ended with
ok or no sync are ignored until the next rising edge. A gate that is high
in the first cycle after reset counts as a rising edge, and a gate pulse that
carries no beat ends as no sync. Every gate rising edge thus gives exactly
one ``fe_done_valid``.

Read gate placement
~~~~~~~~~~~~~~~~~~~

Raise the read gate while the head is over the first four bits of the
preamble, so that sector bit 0 is preamble bit 0 to 3. Do not raise it earlier.
The zero-phase start of the timing loop measures sector bits 4 to 35, which
must be preamble with at least four preamble bits ahead of them to be clear of
the intersymbol interference from the bits written before the preamble. It
must not rise later either, because at 2.2 Gb/s the zero-phase jump lands only
a few bits ahead of the primary mark of a 128-bit preamble.

The framer itself tolerates an early gate, since the tone flags stay clear over
data and the run starts with the preamble. With the gate placed as above, the
earliest qualification is at ``q = 4*QUAL + 11`` and the primary mark ends
near position ``PRE_LEN + 17``. Choose SYNC_WIN so that the primary window
covers that position with a few bits to spare, and BAK_OFF + SYNC_WIN so that
the backup window ends before the codeword would run into a second search.

Latency
~~~~~~~

The framer's pipeline is 7 cycles deep. A codeword beat, the done pulse of an
ok sector and the lead pulse leave 7 cycles after the equalizer beat that
completes them. A done pulse for a falling edge, for the end of the search or
for disagreeing marks leaves 7 cycles after that edge or that beat.

Mark correlator
~~~~~~~~~~~~~~~

Each mark has a correlator of its own (``wp_frame_score``), which forms
``S_M`` at the four positions of a gated beat in three pipeline stages. It is
laid out and simulated at gate level as a unit, so its ports are given here.

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid``
     - in
     - 1
     - A gated beat enters, with its samples in ``s_window``.
   * - ``s_window``
     - in
     - 152
     - The 19 equalized samples (8-bit) that the four windows of the beat
       span, oldest at the lowest bits.
   * - ``ref_booth``, ``ref_offset``
     - in
     - 240, 21
     - Booth digits of the mark reference and the offset of their rows,
       formed at the gate edge and held over the sector.
   * - ``s_energy``
     - in
     - 76
     - Energy of each of the four windows (19 bits each), given two cycles
       after the beat.
   * - ``m_valid``
     - out
     - 1
     - High three cycles after ``s_valid``. It is low in reset.
   * - ``m_score``
     - out
     - 88
     - ``S_M`` of the four windows of that beat (22 bits each, window 0 at
       the lowest bits). The value is undefined while ``m_valid`` is low, and
       the data pipeline has no reset, so it is unknown after reset until the
       first ``m_valid``. The framer reads a score only with its
       ``m_valid``.

Settings used
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Register
     - Use
   * - EQ_TAPS
     - Z_EQTAP
     - Initial taps, 8-bit signed, gain ``tap/32``.
   * - EQ_MU
     - Z_GAIN
     - Adaptation step, the update is scaled by ``2^EQ_MU``.
   * - EQ_FREEZE
     - Z_GAIN
     - 1 holds the taps at their loaded values.
   * - ACQ_LEN
     - Z_GAIN
     - End of the preamble training, ``4*m < ACQ_LEN``.
   * - TARGET
     - Z_TARGET
     - Taps ``g0`` to ``g4``, 6-bit signed, ``g0`` at the lowest bits.
   * - PRE_LEN
     - Z_FRAME
     - Preamble length in bits, sets the run of tone beats
       ``QUAL = PRE_LEN >> 5``.
   * - SYNC_PRI, SYNC_BAK
     - Z_SYNC
     - Primary and backup marks, most significant bit first on the media.
   * - SYNC_TOL
     - Z_FRAME
     - Squared distance accepted in a mark, in eighths of the reference
       energy, 0 to 7.
   * - SYNC_WIN
     - Z_FRAME
     - Window length in positions after qualification.
   * - BAK_OFF
     - Z_FRAME
     - Start of the backup mark relative to the start of the primary mark.
   * - LEAD
     - Z_LEAD
     - Lead point in bits before the codeword end.
   * - NB
     - Z_FORMAT
     - Column blocks in the codeword.
   * - TARGET
     - Z_TARGET
     - Target taps for the mark references.

The detector's first window starts from the state fixed by the last four bits
of the backup mark, because the codeword always starts right after it. Set
START from ``SYNC_BAK[3:0]`` for that reason.

Checks
------

Neither unit has a testbench of its own. Both run in the top-level bench, and
their bound checkers are active in every bench that includes them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Checker
     - Properties
   * - ``wp_eq_chk``
     - ``eq_valid`` and ``eq_gate`` follow the input by exactly 9 cycles,
       outputs are known on every beat, the tone flag is clear on the first
       three gated beats of a sector, and the gate holds each level for at
       least 12 cycles. A trained beat is a gated beat ``m`` with ``m >= 4``
       and ``4*m < ACQ_LEN``, and its four decisions are a rotation of
       ``1100``.
   * - ``wp_frame_chk``
     - Exactly one done pulse per gate rising edge, each within 9 cycles of
       the gate falling. No beat is delivered before qualification. Beat indices run from 0 without gaps and stay within
       ``nb*96 - 1``. ``fe_beat_last`` comes exactly with the done pulse of an
       ok sector. At most one lead pulse per sector, on a delivered beat. A
       no-sync sector delivers no beat and reports ``fe_sync_err`` and
       ``fe_done_backup`` as 0. After a primary hit the backup check is
       decided before beat 0 leaves.

The acquisition target of the requirements (the mark found at its first
opportunity in at least 99% of 1,000 trials) depends on the timing loop and
the channel, so it is measured only at the top level.
