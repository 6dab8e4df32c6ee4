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

The table must not leave a valid state without an enabled outgoing branch, and
every state must be able to reach every other state within 12 steps. Both hold
for every table built from run-length limits on transitions.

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
first bit of the window for window 0, and with the fourth bit before the
window for every other window. Before that, ``V' = V``.

#. The preferred value is bit ``i`` of the survivor of the best state of step
   ``k - 2``.
#. If some valid state of step ``k`` has bit ``i`` equal to the preferred
   value, the emitted bit is the preferred value, and otherwise its inverse.
#. Every valid state whose survivor disagrees with the emitted bit is
   invalidated: ``V'(t) = V(t)`` and bit ``i`` of ``t`` equals the emitted
   bit.

The emitted bits are then a prefix of every valid survivor, so the emitted
sequence follows enabled branches only. The soft output of bit ``i`` is the
label and reliability of bit ``i`` in the survivor of the best state of step
``k``. The two-step delay of the preferred value is the pipeline of the best
state search, so the add-compare-select loop never waits for it.

Windows
-------

A codeword of ``N = 384 x NB`` bits has ``ceil(N / 512)`` windows. Window
``w`` outputs bits ``512w`` to ``min(512w + 512, N) - 1``. Its last step ``e``
is its last output bit.

* Window 0 starts at step 0 from the state START of the binding, with START as
  the only valid state and metric 0. START holds the last four bits of the
  sync mark, with the last one as bit 0.
* Every other window starts a warm-up of W = 32 steps before its first bit,
  with all 16 states valid and equal metrics (zero).
* After the emission of step ``e`` the state of step ``e`` is fixed to the
  seam state ``sigma`` and every other state is invalidated. The remaining
  ``L`` bits ``e - L + 1`` to ``e`` are then read from the survivor of
  ``sigma`` over ``L`` flush steps. No sample after step ``e`` is read.

For the last window of a sector ``sigma`` is the best state of step ``e``. For
every other window ``w``, ``sigma`` is the seam state reported by window
``w + 1``: the four bits that window ``w + 1`` emitted just before its own
first output bit, with the latest as bit 0. If that state is not valid after
the emission of step ``e``, window ``w`` uses its own best state instead and
the array reports a seam conflict (this cannot occur with a table that meets
the reachability rule above).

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
window 1 start with ``110...``, giving ``011110``. The seam rule above removes
this case. The later window decides the four bits before the boundary during
its warm-up and emits them like any other bits, so its output is consistent
with them. The earlier window fixes its end state to the same four bits, so
its output ends in a state from which the later window's output continues on
enabled branches. The rule depends on no timing, so a window that reaches its
last step before its neighbour has reported waits for it. Inside a window the
emission rule gives the same guarantee.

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
fewer than four jobs, no job of the same slot and no running cancel of that
slot. Jobs are ordered by age. A
job is older than another if its ``job_seq`` is behind the other's by less
than 128, modulo 256. Each cycle, a free engine takes the next window of the
oldest job whose next window may start. Windows of a job start in order, and
windows of the next job start as engines free up.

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

``job_done_valid`` pulses once per job when its last window has finished and
every LLR write of the job has been accepted. If two jobs finish in one cycle
the older reports first.

``det_cancel`` drops the queued windows of ``det_cancel_slot`` and aborts its
running windows. An aborting engine completes a write transfer already
offered and writes nothing more. ``det_cancel_done`` pulses once for every
``det_cancel`` when no engine holds a window of that slot, also if the slot
had no job, and no ``job_done_valid`` for that job follows. A second cancel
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
waits for a seam state. The stages are:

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
survivor exchange, the existence test and the filter. The worst path starts at
a decision register, fans out through the survivor select and ends in the
reliability update.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Worst path
     - 1,277 ps
   * - Worst setup slack at 1,667 ps
     - +360 ps
   * - Cells (flip-flops)
     - 114,093 (12,828)
   * - Area (Yosys ``stat``)
     - 12,226 um2

Neither run places or routes the design, so wire load and the buffer tree of
the step enable are not in these figures.

Verification
------------

The unit bench ``tb_sova`` drives the whole array (``wp_det`` with its eight
engines) from a behavioural sector buffer whose read and write ports are ready
at random and answer reads in order after three to six cycles. Each case is
built in C, and the bit-true model (``wp_det_pass``) gives the expected LLR of
every bit. The bench compares every LLR written by the array with the model
and checks that each bit is written exactly once. You run it with
``make bench-tb_sova``.

Two bound checkers run in every test. ``wp_sova_chk`` records the enables of
every step an engine takes and fails if an emitted decision, joined with the
decisions before it in the window and the seam or start state, takes a
disabled branch. It also fails on a seam conflict, an unstable read or write
offer, more than two reads in flight or a word buffer overflow.
``wp_det_chk`` checks the job handshake, the cancel protocol, that windows go
only to idle engines and the range of ``det_lowrel_inc``.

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
     - A 96-block pass of 72 windows with an always-ready buffer
     - 5,958 cycles against the budget of about 5,700

The 4 KiB pass takes about 5% more than the dispatch budget, because the last
window of each round of eight waits for the seam state of the first window of
the next round. The bench fails the test above 6,270 cycles.
