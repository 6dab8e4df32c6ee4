Detector array
==============

The detector array (``wp_det``) turns the equalized samples of a sector into
extrinsic LLRs for the LDPC decoder. It holds eight engines (``wp_sova``), each
a radix-2, 16-state max-log soft-output Viterbi detector that takes one trellis
step per cycle. Every engine has its own data-dependent noise-predictive branch
metric unit (``wp_ddnp``) and its own add-compare-select array (``wp_acs``).
The array splits each detector pass (a job) into windows of 512 output bits,
hands the windows to free engines oldest job first, and reads and writes the
sector buffer through one read port and one write port per engine. The job
table and window dispatch sit in ``wp_det_jobs``. Inside an engine, the layout
walk (``wp_sova_walk``), the input word reads (``wp_sova_in``), the path memory
(``wp_sova_pm``) and the extrinsic output (``wp_sova_out``) are separate
modules. The branch-enable tables (``wp_branch_table``) are shared by all
engines.

This chapter defines the arithmetic bit for bit. A reference model written
from it gives the same LLRs as the hardware for every window, whatever the
order and timing in which the engines run.

Trellis
-------

The trellis runs over the NRZ bits ``x(k)`` that were written to the media.
The state after step ``k`` is the 4-bit number with ``x(k)`` as bit 0,
``x(k-1)`` as bit 1, ``x(k-2)`` as bit 2 and ``x(k-3)`` as bit 3. Branch ``j``
of step ``k`` is the 5-bit number with ``x(k-i)`` as bit ``i`` for ``i`` = 0
to 4, which is also the index into the branch-enable table. State ``t`` is
entered from predecessor ``a = t >> 1`` on branch ``t`` (``x(k-4)`` = 0) and
from predecessor ``b = (t >> 1) + 8`` on branch ``t + 16`` (``x(k-4)`` = 1).

Each branch carries a label bit ``u``. With PRE_EN = 0 the label is ``x(k)``.
With PRE_EN = 1 the label is the precoder input ``c(k) = x(k) xor x(k-1)``,
so the a priori term, the soft output and the LLRs all refer to codeword bits.

The ideal sample of branch ``j`` is

``yh(j) = g0*s0 + g1*s1 + g2*s2 + g3*s3 + g4*s4``, with ``si = 2*x(k-i) - 1``,

where ``g0`` to ``g4`` are the target taps of the binding (6-bit signed).

Branch metrics
--------------

A branch metric depends on the bit ``z = x(k-5)`` as well, which is older than
the state. The unit therefore computes 64 candidate metrics ``BM(j, z)`` per
step, and the add-compare-select picks one of each pair with the survivor
decision of the predecessor state (which is ``z`` of its survivor).

The DDNP set ``n`` of a branch is ``j & 7``, the three newest bits. Set ``n``
holds a predictor ``p`` (6-bit signed), a weight ``w`` (6-bit unsigned) and a
bias ``q`` (6-bit signed). With ``y(k)`` the sample of step ``k`` and
``jp = (z << 4) | (j >> 1)`` the branch of the previous step, the metric is
computed exactly as follows, where ``>>>`` is an arithmetic shift that rounds
toward minus infinity:

#. ``e1 = y(k) - yh(j)`` and ``e0 = y(k-1) - yh(jp)``.
#. ``E = 32*e1 - p*e0``.
#. ``v = (E * w) >>> 9``, saturated to -127..+127.
#. ``N = ((v * v) >> 4) + q``, or ``N = 0`` if the sample of step ``k`` is
   erased.
#. ``BM(j, z) = N + 4*A(k)`` if the label ``u`` of branch ``j`` is 1, and
   ``BM(j, z) = N`` if it is 0.

``A(k)`` is the a priori LLR of bit ``k``. It is zero in a job with
``job_first`` set, and otherwise ``sat6((e(k) * SDEC) >>> 3)`` of the stored
decoder extrinsic ``e(k)``. An erased sample keeps its a priori term.

In the first step of every run (step 0 of the first window, or the first
warm-up step of any other window) the previous sample ``y(k-1)`` is taken as
zero and every predecessor decision as zero, so ``z = 0``.

The metric unit is one eighth of a nat when the weight is ``w = 128 / sigma``
for noise of standard deviation ``sigma`` in sample units, and one LLR unit is
four metric units. ``BM`` lies in -156..1163.

Branch-enable table
-------------------

The table gives 32 enables for each of up to 20 positions. Bit ``j`` of the
entry at position ``P`` enables branch ``j`` at a step whose newest bit sits at
position ``P``. Positions count the coded bits of the systematic region in
media order. The systematic index ``s`` of a bit is its index within the
systematic region (systematic blocks in media order), and the bit is coded if
``s`` < CODED. Parity bits and pad bits are not coded.

With BT_EN = 1, step ``k`` is constrained if the five bits ``k-4`` to ``k`` are
all coded. Its position is then ``s(k) mod BT_LEN`` and its enables are the
entry of bank BT_BANK at that position. Every other step is unconstrained and
has all 32 branches enabled. This suspends the table over parity, pad and the
sync mark, and for the four steps after them whose branch still reaches back
into such bits. A codeword that is split by a parity block therefore resumes at
its own position after the block. BT_LEN must be 1 to 20.

For the rate-7/8 MTR format of "PRML detection with modified trellis for MTR
code" (section 3), BT_LEN is 8, position 0 is the first bit of a codeword, and
the table disables the six j = 2 branches at every position except 0, 1 and 2,
where it enables the extra branches of equations (1) to (8).

The table must not leave a valid state without an enabled outgoing branch,
and it must meet the reachability rule of the seams. For every step ``k``,
every state of step ``k - 8`` from which a path of eight enabled branches
leaves must reach, over exactly eight enabled branches of steps ``k - 7`` to
``k``, every state that a path of enabled branches reaches at step ``k``. A
table with every branch enabled meets the rule, because any four steps lead
from any state to any state. The rate-6/8 table of the test format meets it
at every position and across the switches between constrained and
unconstrained steps, where six steps are already enough, and its generator
(``dv/gen/gen_mtr.py``) checks this.

Add-compare-select
------------------

State metrics are 16-bit two's complement values that wrap around, and every
state carries a valid flag. For state ``t`` at step ``k``, with predecessors
``a`` and ``b`` and their previous decisions ``da`` and ``db``:

* ``Ca = M(a) + BM(t, da)`` and ``Cb = M(b) + BM(t + 16, db)``, modulo 2^16.
* ``va = V'(a)`` and branch ``t`` enabled, ``vb = V'(b)`` and branch ``t + 16``
  enabled, where ``V'`` is the valid flag after the emission rule below.
* ``S = Cb - Ca``, modulo 2^16, read as a signed number.
* The decision is ``d(t) = vb and (not va or S < 0)``. A tie goes to ``a``.
* ``M(t) = Cb`` if ``d(t)`` else ``Ca``, and ``V(t) = va or vb``.
* The metric difference is ``D(t) = min(|S|, 255)`` if ``va`` and ``vb``,
  else 255.

The hardware forms the sign of ``S`` as the sign of ``(M(b) - M(a)) + (BM(b) -
BM(a))``, with the branch metric differences precomputed and the sum taken
through a 3:2 compressor, so the loop has one carry chain. Because every valid
metric stays within 12 x 1,319 of the best one, the 16-bit wrap-around
comparison is exact.

The best state of a step is the valid state (after the emission rule) with the
smallest metric, compared by the sign of the 16-bit difference, with ties to
the lower state number.

Path memory and soft output
---------------------------

Every state keeps the NRZ bits of its survivor and one 8-bit reliability per
bit, for the newest ``L + 1`` bits, where ``L`` is the path memory PMEM (16 to
64). A new bit enters with reliability 255. At step ``k`` the survivor of ``t``
is the survivor of the chosen predecessor with ``x(k)`` appended. Every bit of
it whose label differs between the two candidate paths, with both candidates
valid, takes the smaller of its reliability and ``D(t)`` (Hagenauer update).
The label of a bit is computed from the bits of the same path.

Emission rule
-------------

At step ``k`` the engine emits bit ``i = k - L``. Emission starts with the
first bit of the window for window 0 and for a carried window (see Windows),
and with the fourth bit before the window for every other window. Before
that, ``V' = V``, except at the last warm-up step of a carried window.

#. The preferred value is bit ``i`` of the survivor of the best state of step
   ``k - 2``.
#. If some valid state of step ``k`` in the seam mask ``Q(k)`` has bit ``i``
   equal to the preferred value, the emitted bit is the preferred value, and
   otherwise its inverse.
#. Every valid state whose survivor disagrees with the emitted bit is
   invalidated: ``V'(t) = V(t)`` and bit ``i`` of ``t`` equals the emitted
   bit.

The seam mask ``Q(k)`` is the end mask of the step (see Windows) where the
window applies one and at least one valid state of step ``k`` lies in it.
Otherwise ``Q(k)`` holds all 16 states. The mask only steers the choice of
the emitted bit. It invalidates nothing by itself, so states outside it keep
competing in the add-compare-select and in the flush.

The emitted bits are then a prefix of every valid survivor, so the emitted
sequence follows enabled branches only. The soft output of bit ``i`` is the
label and reliability of bit ``i`` in the survivor of the best state of step
``k``. The two-step delay of the preferred value is the pipeline of the best
state search, so the add-compare-select loop never waits for it.

Windows
-------

A codeword of ``N = 384 x NB`` bits has ``ceil(N / 512)`` windows. Window
``w`` outputs bits ``s = 512w`` to ``min(512w + 512, N) - 1``. Its last step
``e`` is its last output bit.

* Window 0 starts at step 0 from the state START of the binding, with START as
  the only valid state and metric 0. START holds the last four bits of the
  sync mark, with the last one as bit 0.
* Every other window starts a warm-up of W = 32 steps at step ``s - 32``,
  with all 16 states valid and equal metrics (zero).
* After the emission of step ``e`` the state of step ``e`` is fixed to the end
  state ``sigma`` and every other state is invalidated. The remaining ``L``
  bits ``e - L + 1`` to ``e`` are then read from the survivor of ``sigma``
  over ``L`` flush steps. No sample after step ``e`` is read.

In a job without ``job_first``, every window ``w`` > 0 whose index is a
multiple of 8 is a carried window. A first pass has no carried windows. The
end state ``sigma`` of a window is found as follows:

.. list-table::
   :header-rows: 1

   * - Window
     - End
     - ``sigma``
   * - Last window of the sector
     - free
     - best state of step ``e``
   * - Window just before a carried window
     - free
     - best state of step ``e``
   * - Every other window
     - given
     - seam state reported by window ``w + 1``

The seam state of a window that is neither window 0 nor carried is the four
bits it emitted for bits ``s - 4`` to ``s - 1``, with bit ``s - 1`` as bit 0.
Carried windows and window 0 report no seam state.

End mask
~~~~~~~~

A window with a given end applies an end mask to its last eight steps,
``e - 7`` to ``e``. The mask of step ``e`` holds ``sigma`` alone. The mask of
step ``k - 1`` holds every state ``a`` with an enabled branch of step ``k``
into a state of the mask of step ``k``, where branch ``j = 2a + x`` (``x`` =
0 or 1) leads from ``a`` into state ``j mod 16``. The mask enters only the
emission rule, as ``Q(k)``. If ``sigma`` is not valid after the emission of
step ``e``, the window ends in its own best state instead and the array
reports a seam conflict. This cannot occur with a table that meets the
reachability rule.

Carried start
~~~~~~~~~~~~~

The start state ``rho`` of a carried window is the end state ``sigma`` of
window ``w - 1``, which is that window's best state of step ``e``. The carried
window runs its warm-up like any other window and emits nothing before bit
``s``. After the add-compare-select of its last warm-up step ``s - 1``, every
state other than ``rho`` is invalidated. If ``rho`` is not valid at that
step, no state is invalidated and the array reports a seam conflict. This
cannot occur, because window ``w - 1`` reached ``rho`` over enabled branches
that cover the whole warm-up.

Flush reliability
~~~~~~~~~~~~~~~~~

Over the flush, each bit takes as its reliability the smaller of its own
reliability in the survivor of ``sigma`` and, for every other state ``t``
valid at step ``e`` whose survivor has a different label at that bit,
``M(t) - M(sigma)`` (a signed 16-bit difference) limited to 0..255.

Window seams
~~~~~~~~~~~~

Two engines that decide the two sides of a window boundary independently can
emit a forbidden sequence between them. With the j = 2/j = 3 table and 8-bit
codewords, the seam at bit 512 is a codeword boundary, where a run of three
transitions is legal and four is not. Window 0 might end in ``...011`` and
window 1 start with ``110...``, giving ``011110``.

At a given end, the later window decides the four bits before the boundary
during its warm-up and emits them like any other bits, so its output is
consistent with them. The earlier window must then end in the same four bits.
Fixing its end state is not enough on its own, because each state keeps one
survivor and the emission rule invalidates every survivor that disagrees with
an emitted bit. The survivor into ``sigma`` can lose to a path that the
emission rule later drops, and ``sigma`` is then invalid at step ``e`` although
a path into it agrees with every emitted bit. A priori LLRs of later passes
make this more likely, and ``tb_top`` saw it in later passes of noisy 4 KiB
and MTR sectors.

The end mask closes this gap by construction. By the reachability rule, a
valid state of step ``e - 8`` with eight enabled steps ahead of it reaches
``sigma`` over enabled branches of steps ``e - 7`` to ``e``, so its successor
on that path is a valid state of step ``e - 7`` in its mask. Each emission
then picks a bit that a masked valid state holds, so that state stays valid,
and its successor on the way to ``sigma`` is valid and masked at the next
step. At step ``e`` this leaves ``sigma`` valid. The mask
steers only the emitted bits, so the add-compare-select, the Hagenauer update
and the flush see every valid state as before.

At a carried start, the earlier window ends free and the later window
continues from its end state. Every output survivor of the carried window
passes through ``rho`` at step ``s - 1``, so its output continues on enabled
branches from the earlier window's last four bits. Inside a window the
emission rule gives the same guarantee. Neither rule depends on timing. A
window with a given end waits for its seam state before it reads the last
step, and a carried window waits for ``rho`` before its last warm-up step.

The carried windows cost detection quality at one seam in eight of a later
pass. The last bits of the window before a carried window are decided from
the samples up to step ``e`` only, as at the end of a sector, and the carried
window cannot correct them. They remove the wait of the last window of each
round of eight (see Pass time).

Output
------

For each output bit ``i`` with label ``u``, reliability ``r`` and a priori
``A(i)``:

* ``P = r`` if ``u`` = 0, and ``P = -r`` if ``u`` = 1.
* ``X = P - 4*A(i)``.
* The LLR is ``sat6((X * SDET) >>> 5)``, or 0 if the sample of bit ``i`` is
  erased.

The engine writes the LLRs of each 32-bit word of the window with one
``dwr`` transfer, in word order.

Array operation
---------------

The array accepts a job on ``job_valid`` and ``job_ready`` while it holds
fewer than four jobs, no job of the same slot, no running cancel of that slot
and no unwritten word of that slot (below). Jobs are ordered by age. A
job is older than another if its ``job_seq`` is behind the other's by 1 to
127, modulo 256. Of two jobs with equal numbers, or numbers exactly 128 apart,
the one in the lower entry is older. While the jobs held lie within half the
sequence space of each other this is a total order. An overrun run between two
working sectors can spread them further, and three jobs can then each be older
than the next. In that case, and only then, the array orders the jobs by the
cycle in which each was accepted instead, so that some job is always the
oldest. The order used in a cycle is that of the jobs held in the previous
cycle. Each cycle, a free engine takes the next window of the oldest job whose
next window may start. Windows of a job start in order, and windows of the
next job start as engines free up.

A window may start when all of the following hold:

* its job was accepted at least two cycles earlier;
* every word it reads has been written (``slot_words`` of its slot in the
  previous cycle is larger than the index of its last word, ``floor(e / 32)``);
* its job is not being cancelled;
* the layout cursor of its job has been advanced past the previous window,
  which takes three cycles after window 0 starts and four after any other;
* the reservation rule allows it. While ``res_active`` is set, a window of a
  slot other than ``res_slot`` starts only if its cycle estimate is smaller
  than the value of ``res_cycles`` in the previous cycle. The estimate is the
  window's steps (warm-up and output bits), plus ``L``, plus 64.

The word count and the reservation are compared one cycle ahead to keep the
dispatch within one clock. Because ``res_cycles`` counts down by one, the
reservation test equals "at most ``res_cycles``" except in the cycle after it
is loaded, when a newer window waits one more cycle.

A window reads the words ``floor(f / 32)`` to ``floor(e / 32)``, where ``f``
is its first step, with at most two reads outstanding.

The buffer may hold an accepted ``dwr`` word for several cycles before it
writes it, and it raises that engine's ``dwr_ready`` again in the cycle in
which it writes the word. The array therefore keeps each engine's last
accepted word, with its slot, as unwritten up to and including the first
later cycle in which ``dwr_ready`` is high. A flush leaves this record alone, because the buffer
still writes a word that it has taken.

``job_done_valid`` pulses once per job when its last window has finished and
no word of its slot is unwritten, which is at least two cycles after the
cycle in which the last word was written. The decoder's load of the slot,
which follows the report, therefore reads every word of the pass. If two
jobs finish in one cycle the older reports first.

``det_cancel`` drops the queued windows of ``det_cancel_slot`` and aborts its
running windows. An aborting engine completes a write transfer already
offered and writes nothing more. ``det_cancel_done`` pulses once for every
``det_cancel`` when no engine holds a window of that slot and no word of the
slot is unwritten, also if the slot had no job, and no ``job_done_valid`` for
that job follows. A second cancel
waits until the first has reported.

``dp_flush`` aborts every engine and drops every job and pending report at
once, including an offered write. Neither ``job_done_valid`` nor
``det_cancel_done`` follows for work issued before it. The array expects the
buffer to answer every read it has accepted, also after a flush. An engine
drops those answers and takes no new window until all of them have come.

``det_lowrel_inc`` gives, each cycle, the number of LLRs with magnitude below
4 among those whose words were accepted. Each engine adds at most one per
cycle, drained from the count of its accepted words.

Branch tables are written from the table bus with ``tbl_wr_sel`` = 2. The
entry index ``tbl_wr_addr`` (0 to 19) selects the position, ``tbl_wr_bank``
the bank, and the 32 data bits are the enables. Each engine reads the table
one cycle ahead of the step that uses it, so a table must not be written while
a sector bound to its bank is in flight.

Engine pipeline
---------------

Each engine advances its whole datapath by one step per cycle, or holds it
all when its input word buffer is empty, its output buffer is full or it
waits for a seam state. A window with a given end holds before it feeds step
``e`` until its seam state has arrived, because the end masks of steps
``e - 7`` to ``e`` are formed in the cycles in which those steps move from
the differences stage to the path memory, from the seam state and the enables
of the steps behind them. A carried window holds before it feeds step ``s -
1`` until ``rho`` has arrived. The stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Position
     - Layout walk, systematic index, table position, coded flags
   * - Table and input
     - Branch-table read, a priori scaling
   * - DDNP 1 to 5
     - Errors, prediction, weighting, squaring, bias and a priori term
   * - Differences
     - Branch metric differences for the compare
   * - ACS
     - One step of the add-compare-select loop
   * - Path memory
     - Survivor exchange, Hagenauer update, emission rule
   * - Best state
     - Pairwise compare, then one-hot select
   * - Output
     - Soft-output select, flush minimum, scaling and saturation

Pass time
---------

A later pass of a 4 KiB sector has 72 windows, which run in nine rounds of
eight. The windows of the first round start five cycles apart, as the layout
cursor advances. Inside a round every seam is a given end, and the window
after the seam reports its seam state about ``W + L`` plus 18 cycles after it
starts, long before its neighbour reaches step ``e``. The last window of a
round ends free, because the first window of the next round is carried. That carried
window starts when the first window of the round frees its engine, after the
last window of the round has reached step ``e``, so ``rho`` is ready when it
is needed. No engine waits in a later pass, and a round takes about one window
time, which is the warm-up, the 512 steps, the ``L`` flush steps and the
pipeline.

An engine offers its first read in the cycle after it takes a window, starts
the flush in the cycle after its end state is fixed, and is offered its next
window in the cycle in which it reports the previous one done, so the window
starts one cycle later. The end state's metric
and the offsets of the other states are formed during the first two flush
steps, before the first flushed bit reaches the flush minimum.

In a first pass the windows start as their sample words arrive, so the window
after a seam starts well before its neighbour reaches step ``e``, and the
given ends do not wait either.

Slice timing
------------

One 16-state ACS slice (``wp_acs`` with registered inputs and outputs) was
synthesized with Yosys and timed with OpenSTA against the ASAP7 RVT slow-corner
libraries at a 1,667 ps clock. The emission mask ``s_keep`` is given an input
delay of 400 ps to stand for the emission logic that drives it in the engine.
The step enable is tied high in the slice, because its buffer tree is built in
place and route. You repeat the run with ``syn/acs/run.sh`` (or ``make acs-slice``), which
finds the libraries through ``FLOW_HOME`` and writes its netlist and reports
under the build folder.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Worst path (decision register, branch metric select, compare, select)
     - 1,143 ps
   * - Worst setup slack at 1,667 ps
     - +491 ps
   * - Cells (flip-flops)
     - 13,638 (3,012, of which 768 are the harness input registers)
   * - Area (Yosys ``stat``)
     - 2,067 um2

A second harness (``wp_acs_loop``, run with ``TOP=wp_acs_loop``) closes the
real loop. It connects ``wp_acs`` to the path memory ``wp_sova_pm`` with a
path memory of up to 64, so the emission mask reaches the compare through the
survivor exchange, the existence test and the filter. The end mask and the
carried start state enter the existence test and the filter from registers of
the harness. On the revision before the end mask the worst path started at a
decision register, fanned out through the survivor select and ended in the
reliability update. The figures below are from the current path memory, with
the end mask and the shorter flush start (``TOP=wp_acs_loop make
acs-slice``). Its worst path runs from a decision register of ``wp_acs`` to a
state metric register.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Worst path
     - 1,206 ps
   * - Worst setup slack at 1,667 ps
     - +434 ps
   * - Cells (flip-flops)
     - 114,511 (12,848)
   * - Area (Yosys ``stat``)
     - 12,249 um2

A variant that took the competitor mask of the flush minimum into the first
compare stage saved one cycle per window, but its worst path, from the flush
marker through that stage, left only +234 ps, so it was not kept.

Neither run places or routes the design, so wire load and the buffer tree of
the step enable are not in these figures.

Verification
------------

The unit bench ``tb_sova`` drives the whole array (``wp_det`` with its eight
engines) from a behavioural sector buffer whose read and write ports are ready
at random (except in the slow-writes cases) and answer reads in order after
three to six cycles. Each case is
built in C, and the bit-true model (``wp_det_pass``) gives the expected LLR of
every bit. The bench compares every LLR written by the array with the model
and checks that each bit is written exactly once. You run it with
``make bench-tb_sova``.

Two bound checkers run in every test. ``wp_sova_chk`` records the enables of
every step an engine takes and fails if an emitted decision, joined with the
decisions before it in the window and the seam or start state, takes a
disabled branch. The start state is START for window 0, the reported seam
state for a window with a seam, and ``rho`` for a carried window. It also
fails on a seam conflict (``a_no_conflict``, at a given end or a carried
start), an unstable read or write offer, more than two reads in flight or a
word buffer overflow. ``wp_det_chk`` checks the job handshake, the cancel
protocol, that windows go only to idle engines and the range of
``det_lowrel_inc``, and fails on a seam conflict of any engine (``a_seam``).
It also fails if a pass is reported, a cancel answered or a job taken while a
word of that slot was accepted in the same cycle or has not seen its
``dwr_ready`` return (``a_done_written``, ``a_cancel_written``,
``a_job_written``). The bench itself makes the same check at the ports.

The bench results below were measured with ``make bench-tb_sova`` (seed 1).

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - Result
   * - ``noiseless``, ``noiseless_precoder``
     - Noiseless input decodes exactly, with and without the precoder
     - pass, 0 mismatches
   * - ``noisy_pmem16`` to ``noisy_pmem64``
     - Path memories 16, 24, 40 and 64, prediction, erasures, a priori
     - pass, 0 mismatches
   * - ``noisy_pmem40_arriving``
     - Windows start as sample words arrive
     - pass
   * - ``mtr_parity_split``, ``mtr_low_snr``
     - MTR table with parity blocks splitting codewords
     - pass, decisions obey the table
   * - ``seam_case``
     - A sector (search seed 1002) in which windows decided on their own
       join into a forbidden run at bit 514
     - pass, the seam rule removes it
   * - ``concurrent_slot0`` to ``2``
     - Three jobs of 9, 3 and 7 windows offered out of age order
     - pass
   * - ``reservation_holds``, ``reservation_release``
     - No read for a newer slot while the estimate exceeds ``res_cycles``
     - pass
   * - ``cancel``, ``cancel_idle``, ``after_cancel``
     - One cancel done per cancel, no job done, the next job is clean
     - pass
   * - ``flush``, ``after_flush``
     - No report after a flush, the next job is clean
     - pass
   * - ``pass_4k``
     - A later pass of 96 blocks (72 windows, eight of them carried) with an
       always-ready buffer
     - pass, 5,783 cycles against the budget of about 5,700
   * - ``slow_writes``, ``slow_writes_after_cancel``, ``slow_writes_order``
     - A buffer that holds every accepted word for eight cycles before it
       writes it and raises ``dwr_ready`` again, with a pass, a cancel in mid
       pass and a pass of the cancelled slot. The order row counts, over the
       whole run, the reports, cancel answers and accepted jobs of a slot
       with a word not yet written
     - pass, 0 mismatches, no report or job ahead of a word. With the
       written-word rule taken out of a copy of the RTL, or with a word
       counted as written in the cycle after its acceptance, the order row
       fails with two pass reports and one cancel answer ahead of a word, and
       ``a_done_written`` and ``a_cancel_written`` fire. No other case fires
       them, and ``slow_writes`` takes 7 cycles more with the rule (634
       against 627)
   * - ``seam_later_noisy``, ``seam_later_mtr``
     - Later passes of 12 blocks (seeds 2597 and 2184, without and with the MTR
       table) in which window 1 found the seam state of window 2 invalid
       under the seam rule without the end mask, found by a search over
       seeds of the model of that rule
     - pass, 0 mismatches, no conflict in the design or the model, and the
       MTR decisions obey the table. The design before the end mask stopped
       on ``a_seam`` in ``seam_later_noisy``.

The bench fails ``pass_4k`` above 5,900 cycles, which a wait of the last
window of a round for the next round would exceed (the pass took 5,958 cycles
with that wait, and 5,824 before the faster window turnaround). The pass
still takes about 1.5% more than the budget. Each engine starts a window of
a later round every 637 or 638 cycles, so every window spends about 30 cycles
beyond its 608 steps and flush steps (the first read with the bench's read
latency of three to six cycles, the pipeline to the path memory, the end
state, the output pipeline, the last write and the next dispatch) against the
25 of the budget. The first round starts its eight windows five cycles apart,
and the last engine carries that offset to the end of the pass.
