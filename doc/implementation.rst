Implementation
==============

The core is synthesized and timed unit by unit at the ASAP7 slow corner, at
the one 600 MHz clock (1,667 ps). Each unit that ``rtl/wp_top.v``
instantiates is synthesized as its own top level, with every RAM wrapper
mapped to the ASAP7 fakeram and fakeregfile macros. The flattened top level
needs more than 13 GB in synthesis, so it is not synthesized as a whole.
Failing paths are fixed in the RTL, and the clock is never relaxed to meet
them.

Running the flow
----------------

You need Yosys with the slang frontend, OpenSTA (``sta``) and the OpenROAD
flow with its ASAP7 platform. Point ``FLOW_HOME`` at the flow directory and
run the whole set from the repository root:

.. code-block:: sh

   make synth

The target runs ``syn/synth/run.sh`` on every unit, or on the units you name
in ``SYNTH_UNITS``. Any module of the design can be named, so you can also
synthesize a submodule on its own to see what it costs. To time existing
netlists again after a change to the constraints, set ``SYNTH_STEP=sta``:

.. code-block:: sh

   make synth SYNTH_UNITS="wp_sched wp_release"
   SYNTH_STEP=sta sh syn/synth/run.sh wp_sched

Each unit gets its own folder under ``build/synth`` with the Yosys log, the
cell statistics, the netlist and the OpenSTA report. One line per unit is
collected in ``build/synth/summary.txt``. It gives the status, the run time,
cells, area, worst slack, TNS, peak synthesis memory, the source revision and
the worst path. The source revision is the last commit that changed one of
the unit's own files or ``rtl/wp_defs.vh``, with a ``+`` when the working
tree differs from it.

A unit fails when synthesis or timing exits with an error, runs past its time
limit (one hour) or its memory limit (12 GB), leaves a report line that
cannot be parsed, or holds an array of more than 4,096 bits outside the RAM
wrappers. The script then exits non-zero. Negative slack is reported but does
not fail the run, because the failing paths are tracked as RTL work.

To see where the cells of a unit go, set ``SYNTH_HIER=1``. The unit is then
elaborated with its hierarchy kept and stopped after coarse synthesis, and
``build/synth/<unit>.hier/coarse_stat.txt`` lists the word-level cells
(adders, multipliers, multiplexers, flops by width) of each module. Nothing
is timed in that mode.

Flow
----

Yosys elaborates the unit with ``read_slang`` from the file list
``rtl/wp_top.f`` and the define ``WP_ASAP7_MACROS``, so arrays over 4,096 bits
inside the RAM wrappers become macros. The macro Liberty files are read as
black-box timing models. After coarse synthesis every remaining memory is
listed with its size, and one over 4,096 bits is recorded as a failure,
because the OpenROAD flow refuses such an array. It is then mapped to flops so
that the unit can still be timed. The netlist is flattened, flops are mapped
to the RVT SEQ library, and ABC maps the logic to the RVT SIMPLE, AO, OA and
INVBUF libraries with a 1,667 ps delay target, then buffers high-fanout nets
and sizes the gates. The ``x1p`` and ``xp`` cells are not used, as in the
OpenROAD flow. OpenSTA then reads the same libraries and the macro models and
times the netlist.

.. list-table:: Units
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Synthesized as
   * - ``wp_ctrl``, ``wp_metrics``, ``wp_cond``, ``wp_interp``, ``wp_agc``,
       ``wp_timing_loop``, ``wp_eq``, ``wp_frame``, ``wp_sched``,
       ``wp_sbuf``, ``wp_ldpc_dec``, ``wp_release``, ``wp_wenc``,
       ``wp_ldpc_enc``, ``wp_wout``
     - Whole, at full size.
   * - ``wp_sova``
     - One whole detector engine.
   * - ``wp_det``
     - The array logic only. The eight ``wp_sova`` engines are black boxes,
       and their pins become unit ports, so paths into and out of an engine
       get the same port budget as the unit ports.

``rtl/wp_top.v`` itself holds only wiring and two small OR terms, which are
not synthesized.

Constraints
-----------

The constraints are in ``syn/synth/wp_unit.sdc``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Value
   * - Clock ``clk``
     - 1,667 ps, ideal (no clock tree before placement)
   * - Input delay, data inputs
     - 500 ps (30% of the period), driven by ``BUFx2_ASAP7_75t_R``
   * - Output delay
     - 500 ps, with a 3 fF load
   * - ``rst_n``
     - False path (see below)
   * - Corner
     - Slow (SS) RVT libraries, macros at their single corner

Before placement you time data pins only. The synchronous reset input reaches
every control flop without buffering until the reset tree is built at
placement, so a figure for it now would describe the missing tree rather than
the logic. This is the only timing exception. No wire parasitics are applied,
so the slack after placement will be smaller. Hold is not checked, because
the clock is ideal.

The report splits the worst slack by path class (register to register, input
to register, register to output, input to output) in lines marked ``CLASS``.
A path that starts or ends at a unit port carries the assumed 500 ps budget at
that port, while a register-to-register path is complete within the unit.

Results
-------

Every figure below was measured with ``make synth`` (or ``SYNTH_UNITS`` set
to the unit) at the slow corner and 1,667 ps. The revision column gives the
source revision as defined above. All revisions named here are on the main
branch.

.. list-table:: Unit results at the slow corner, 1,667 ps (make synth)
   :header-rows: 1
   :widths: 13 9 9 10 8 9 7 7 28

   * - Unit
     - Revision
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - TNS (ps)
     - Synthesis (s)
     - Peak memory (MB)
     - Worst path
   * - ``wp_ctrl``
     - 7611062
     - 11,591
     - 1,601
     - 528.9
     - 0.0
     - 49
     - 127
     - ``s_apb_penable`` to ``s_apb_pready``, 5 cells
   * - ``wp_metrics``
     - b90d186
     - 3,830
     - 560
     - 436.8
     - 0.0
     - 52
     - 108
     - ``det_lowrel_inc[0]`` to ``lowrel_reg[28]``, 15 cells
   * - ``wp_cond``
     - see note
     - 4,028
     - 526
     - 302.0
     - 0.0
     - 11
     - 108
     - ``fe_cfg[0]`` to ``dc_offset[0]``, 19 cells
   * - ``wp_interp``
     - see note
     - 39,392
     - 5,597
     - 151.1
     - 0.0
     - 123
     - 328
     - ``fe_cfg[24]`` to ``adj_reg[3]``, 24 cells
   * - ``wp_agc``
     - see note
     - 6,403
     - 837
     - 182.8
     - 0.0
     - 16
     - 113
     - ``ip_data[28]`` to ``g_gain[3].product[18]``, 21 cells
   * - ``wp_timing_loop``
     - see note
     - 5,686
     - 739
     - 323.3
     - 0.0
     - 14
     - 111
     - ``eq_data[18]`` to ``g_ted[3].late[15]``, 18 cells
   * - ``wp_eq``
     - see note
     - 161,994
     - 21,537
     - 328.1
     - 0.0
     - 452
     - 1240
     - ``u_fdts.bits[2]`` to ``target_delay_reg[6][4]``, 29 cells
   * - ``wp_frame``
     - see note
     - 107,347
     - 13,717
     - 230.7
     - 0.0
     - 373
     - 587
     - ``fe_cfg[251]`` to ``lead_index_reg[6]``, 20 cells
   * - ``wp_sched``
     - see note
     - 25,755
     - 3,701
     - 235.3
     - 0.0
     - 76
     - 178
     - ``dec_iter_cycles[0]`` to ``res_lbud_reg[1]``, 21 cells
   * - ``wp_sbuf``
     - b90d186
     - 291,807
     - 368,806
     - -233.3
     - -20,626
     - 1333
     - 1253
     - ``fe_word_index_reg[2]`` to ``drd_ready[3]``, 14 cells
   * - ``wp_det``
     - b90d186
     - 37,361
     - 4,437
     - -499.8
     - -33,352
     - 317
     - 469
     - ``res_cycles[7]`` to ``next_cycles_reg[2][15]``, 36 cells
   * - ``wp_sova``
     - b90d186
     - 226,857
     - 29,696
     - 435.7
     - 0.0
     - 2357
     - 2068
     - ``s_bind[255]`` to ``emit_from_reg[14]``, 19 cells. Fails the
       memory rule (see below).
   * - ``wp_ldpc_dec``
     -
     - not measured
     -
     -
     -
     -
     -
     - See below.
   * - ``wp_release``
     - 7611062
     - 27,516
     - 7,936
     - 151.2
     - 0.0
     - 249
     - 501
     - ``tbl_wr_data[0]`` to ``tbl_dup_err``, 15 cells
   * - ``wp_wenc``
     - 7611062
     - 10,652
     - 6,533
     - 557.5
     - 0.0
     - 85
     - 142
     - ``dp_flush`` to ``enc_abort``, 3 cells
   * - ``wp_ldpc_enc``
     - 7611062
     - 21,248
     - 5,042
     - 539.0
     - 0.0
     - 94
     - 156
     - ``enc_abort`` to ``buf_en``
   * - ``wp_wout``
     - 7611062
     - 11,425
     - 1,520
     - 312.7
     - 0.0
     - 69
     - 126
     - ``killed[3]`` to ``wphy_precomp[10]``, 9 cells

The rows marked "see note" come from an earlier run of the same flow,
recorded with the revision at c541d15, and were not run again on the revision
above. ``wp_cond``, ``wp_agc`` and ``wp_frame`` have not changed since then
except for shared definitions. ``wp_interp``, ``wp_timing_loop``, ``wp_eq``
(its tentative detector) and ``wp_sched`` have changed since, so their rows
describe the earlier RTL. The ``wp_metrics`` row was measured on b90d186,
before the metrics unit was extended, so it also describes earlier RTL.

Area is the cell area from Yosys, with flops mapped to ``DFFHQx4_ASAP7_75t_R``
and macros at their Liberty area. A register name in the worst path column is
the name of the net next to the flop in the netlist. Run times and memory were
measured on a shared machine and vary with its load. The full reports are in
``build/synth/<unit>/sta.log``, with the 200 worst endpoints listed one per
line and marked ``PATH``.

.. list-table:: Macros per unit (make synth)
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Macros
   * - ``wp_sbuf``
     - 280 ``fakeram7_128x64``, 160 ``fakeram7_64x256``
   * - ``wp_release``
     - 16 ``fakeregfile_128x64``
   * - ``wp_wenc``
     - 12 ``fakeram7_128x64``, 4 ``fakeregfile_128x64``
   * - ``wp_ldpc_enc``
     - 8 ``fakeregfile_128x64``

Core cell count
---------------

The core is the sum of its units, with ``wp_det`` counted once for the array
logic and ``wp_sova`` counted eight times.

.. list-table:: Cells of the core (make synth)
   :header-rows: 1
   :widths: 50 25 25

   * - Part
     - Cells
     - Share
   * - Eight detector engines (8 x 226,857)
     - 1,814,856
     - 70.3%
   * - ``wp_sbuf``
     - 291,807
     - 11.3%
   * - ``wp_eq``
     - 161,994
     - 6.3%
   * - ``wp_frame``
     - 107,347
     - 4.2%
   * - ``wp_interp``
     - 39,392
     - 1.5%
   * - ``wp_det`` array logic
     - 37,361
     - 1.4%
   * - ``wp_release``
     - 27,516
     - 1.1%
   * - ``wp_sched``
     - 25,755
     - 1.0%
   * - ``wp_ldpc_enc``
     - 21,248
     - 0.8%
   * - ``wp_ctrl``
     - 11,591
     - 0.4%
   * - ``wp_wout``
     - 11,425
     - 0.4%
   * - ``wp_wenc``
     - 10,652
     - 0.4%
   * - ``wp_agc``, ``wp_timing_loop``, ``wp_cond``, ``wp_metrics``
     - 19,947
     - 0.8%
   * - Total without ``wp_ldpc_dec``
     - 2,580,891
     - 100%

``wp_ldpc_dec`` is missing from the total (see below), so the total is a lower
bound. The figures mix the revisions of the results table, and the rows marked
there "see note" describe earlier RTL.

Equalizer and framing size
--------------------------

The equalizer and the framer are much larger than a 10-tap FIR with LMS and a
sync correlator would suggest. Synthesizing their submodules on their own
(``make synth SYNTH_UNITS=...``, same flow and constraints) and the
word-level breakdown (``SYNTH_HIER=1``) show where the cells go. Counts of
submodules synthesized on their own are not exactly additive with the flat
unit, because logic on the boundary merges in the flat run.

.. list-table:: Submodules synthesized on their own (make synth)
   :header-rows: 1
   :widths: 22 10 12 12 44

   * - Module
     - Revision
     - Cells
     - Worst slack (ps)
     - Content
   * - ``wp_eq_fdts``
     - bdb6ae4
     - 121,888
     - 129.7
     - Tentative decisions. 768 subtractors of 20 bits, 256 adders of 21 bits,
       256 multiplexers of 21 bits and 6,278 flops.
   * - ``wp_eq_const``
     - 7611062
     - 36,206
     - 447.5
     - Per-pattern thresholds from the target. 27 multipliers, 288 adders and
       3,728 flops, all with synchronous reset.
   * - ``wp_frame_score``
     - 7611062
     - 41,301
     - 159.2
     - One mark correlator (two in the unit). 64 products of 9 by 8 bits,
       64 subtractions and a 16-input adder tree per lane, 1,568 flops.
   * - ``wp_frame_ref``
     - 7611062
     - 10,275
     - 359.7
     - One mark reference (two in the unit). 16 squares of 9 bits and the
       threshold product, formed every cycle.
   * - ``wp_frame_deliver``
     - 7611062
     - 911
     - 804.7
     - Codeword delivery.

Synthesized on their own, the tentative detector and its thresholds come to
158,000 cells, against 162,000 for the whole equalizer in its last flat run,
so the FIR, LMS and tone test are a small part of the unit. They have not been
measured on their own. The detector must be large. A decision needs the four decisions before it, and
with one beat per cycle the newest of them are formed only two stages later
than the thresholds are compared. Every lane therefore evaluates all 16
feedback patterns with four hypotheses each, which is 256 pattern and
hypothesis pairs per beat, each needing two subtractions, a pair test and a
sum. Savings that keep the decisions bit-exact have been sent to the
equalizer design. They are to test signs with comparators instead of full
differences, to narrow the 21-bit metrics to 19 bits (which the tap and
sample ranges allow), to keep only the four distinct pair thresholds, and to
drop the reset from the per-sector constants. Together they are expected to
save 30,000 to 40,000 cells, not to change the order of the unit.

In the framer the two mark correlators take about 83,000 cells and their
references about 21,000. Each correlator multiplies 64 samples by the
reference every cycle. The square term of the score is the same for both
marks and can be formed once per lane, the products can be factored through
the five target taps, and the reference squares change only at the gate edge.
These changes have also been sent to the framing design. Neither unit has
been changed yet, and the results table gives their last measured size.

Failing paths
-------------

Each failing path is listed with the unit, its start and end points, the
slack at the slow corner and the logic on the path.

.. list-table:: Failing paths (make synth)
   :header-rows: 1
   :widths: 12 18 20 9 41

   * - Unit
     - Start point
     - End point
     - Slack (ps)
     - Logic on the path
   * - ``wp_det``
     - ``res_cycles[7]`` (input)
     - ``next_cycles_reg[2][15]``
     - -499.8
     - Window dispatch. The compare of each job's cycle estimate with
       ``res_cycles`` feeds the eligibility of each job, the oldest-first
       pick, the multiplexer of the picked job's window start and end, the
       next window's start, end and span, and the new cycle estimate, 36
       cells in all. The register-to-register form of the same path, from
       ``job_slot_reg[1][1]``, fails by 103.8 ps. 160 of the 200 worst
       endpoints fail. Preparing each job's next window in its own entry a
       cycle ahead, and registering the eligibility tests, is expected to
       remove the path.
   * - ``wp_sbuf``
     - ``fe_word_index_reg[2]``
     - ``drd_ready[3]`` (output)
     - -233.3
     - The front-end bank compare marks banks taken, the engine read arbiter
       grants, and the grant leaves as the engine ready in the same cycle.
       The register-to-register form ends at a macro address pin and fails by
       217.2 ps. Two gates that drive 21 macro enable pins and 15 macro
       address pins take 1,030 ps of it, because ABC sizes gates without the
       macro pin loads. 128 of the 200 worst endpoints fail. Registering each
       bank's macro controls, and taking the ready from flops only, is
       expected to remove both paths.

.. list-table:: Arrays over 4,096 bits outside the RAM wrappers (make synth)
   :header-rows: 1
   :widths: 15 30 15 40

   * - Unit
     - Array
     - Size
     - Note
   * - ``wp_sova``
     - ``u_pm.rel_reg``
     - 16 x 520 bits
     - The path memory reliabilities. Every element is written every step
       with constant indices, so it is flops by nature. Written as an
       unpacked array, it reaches Yosys as a memory.
   * - ``wp_ldpc_dec``
     - ``u_final.queue_reg``
     - 6 x 2,695 bits
     - The output queue of the final pass, read asynchronously at its head.

What was not done
-----------------

* ``wp_ldpc_dec`` has not been measured. Its coarse synthesis took about
  19 minutes on the shared machine before the memory check, and the full run
  was not finished for this revision.
* ``wp_interp``, ``wp_timing_loop``, ``wp_eq``, ``wp_frame``, ``wp_sched``,
  ``wp_metrics``, ``wp_cond`` and ``wp_agc`` were not run again on the
  revision of the other units. Their rows are from earlier runs, as noted.
* The top level is not synthesized as a whole, because it needs more than
  13 GB flattened.
* Only the slow corner is timed. Hold, the fast corner, wire parasitics and
  the clock tree come with placement and are not covered here.
