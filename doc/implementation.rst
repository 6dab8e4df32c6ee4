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
     - 89fbaf9
     - 10,827
     - 1,512
     - 151.9
     - 0.0
     - 81
     - 128
     - ``met_snap`` to ``u_fails.live_reg[20]``, 23 cells
   * - ``wp_cond``
     - 89fbaf9
     - 4,077
     - 530
     - 233.8
     - 0.0
     - 39
     - 112
     - ``fe_cfg[0]`` to ``dc_shift_reg[2]``, 20 cells
   * - ``wp_interp``
     - 89fbaf9
     - 39,608
     - 5,619
     - 237.2
     - 0.0
     - 300
     - 327
     - ``fe_cfg[25]`` to ``adj_reg[1]``, 23 cells
   * - ``wp_agc``
     - 89fbaf9
     - 6,403
     - 837
     - 182.8
     - 0.0
     - 55
     - 114
     - ``ip_data[28]`` to ``g_gain[3].product[18]``, 21 cells
   * - ``wp_timing_loop``
     - 89fbaf9
     - 5,624
     - 730
     - 285.1
     - 0.0
     - 43
     - 115
     - ``eq_data[10]`` to ``g_ted[2].late[12]``, 19 cells
   * - ``wp_eq``
     - 89fbaf9
     - 162,213
     - 21,507
     - 267.9
     - 0.0
     - 1227
     - 1253
     - ``u_fdts.bits[1]`` to ``target_delay_reg[6][2]``, 29 cells
   * - ``wp_frame``
     - 89fbaf9
     - 107,347
     - 13,717
     - 230.7
     - 0.0
     - 708
     - 584
     - ``fe_cfg[251]`` to ``lead_index_reg[6]``, 20 cells
   * - ``wp_sched``
     - 89fbaf9
     - 30,218
     - 4,230
     - 291.5
     - 0.0
     - 233
     - 190
     - ``dec_iter_cycles[0]`` to ``u_reserve.lbud_reg[0]``, 19 cells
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
     - ``s_bind[255]`` to ``emit_from_reg[14]``, 19 cells. Fails the memory rule (see below).
   * - ``wp_ldpc_dec``
     - 7611062
     - 473,696
     - 110,431
     - -4,071.8
     - -1,063,959
     - 2625
     - 2932
     - ``u_read.sweep_reg[1]`` to ``u_read.layer_valid_reg``, 6 cells. Fails the memory rule (see below).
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
     - d58c21a
     - 11,099
     - 6,586
     - 510.4
     - 0.0
     - 426
     - 143
     - ``enc_busy`` to ``enc_start``, 5 cells
   * - ``wp_ldpc_enc``
     - d58c21a
     - 21,248
     - 5,042
     - 539.0
     - 0.0
     - 100
     - 157
     - ``enc_abort`` to ``buf_en``, 4 cells
   * - ``wp_wout``
     - d58c21a
     - 11,604
     - 1,551
     - 291.6
     - 0.0
     - 64
     - 127
     - ``killed[2]`` to ``wphy_nrz[1]``, 9 cells

The revisions differ because the units were run as their sources landed.
``wp_sbuf``, ``wp_det`` and ``wp_sova`` were run before later changes to the
shared definitions, and ``wp_ctrl``, ``wp_release`` and ``wp_ldpc_dec``
before the last change to the write path, which does not touch their own
files. The rule above sees only a unit's top file, so for the three write units,
whose last changes are in their submodules, the column gives the commit that
was synthesized.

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
   * - ``wp_ldpc_dec``
     - 86 ``fakeregfile_128x64``, 61 ``fakeregfile_64x64``, 134
       ``fakeregfile_32x46``
   * - ``wp_release``
     - 16 ``fakeregfile_128x64``
   * - ``wp_wenc``
     - 12 ``fakeram7_128x64``, 4 ``fakeregfile_128x64``
   * - ``wp_ldpc_enc``
     - 8 ``fakeregfile_128x64``

Core cell count
---------------

The core is the sum of its units, with ``wp_det`` counted once for the array
logic and ``wp_sova`` counted eight times. Every figure is from the results
table above (``make synth``), so the total mixes the revisions given there.

.. list-table:: Cells of the core (make synth)
   :header-rows: 1
   :widths: 50 25 25

   * - Part
     - Cells
     - Share
   * - Eight detector engines (8 x 226,857)
     - 1,814,856
     - 59.2%
   * - ``wp_ldpc_dec``
     - 473,696
     - 15.4%
   * - ``wp_sbuf``
     - 291,807
     - 9.5%
   * - ``wp_eq``
     - 162,213
     - 5.3%
   * - ``wp_frame``
     - 107,347
     - 3.5%
   * - ``wp_interp``
     - 39,608
     - 1.3%
   * - ``wp_det`` array logic
     - 37,361
     - 1.2%
   * - ``wp_sched``
     - 30,218
     - 1.0%
   * - ``wp_release``
     - 27,516
     - 0.9%
   * - ``wp_ldpc_enc``
     - 21,248
     - 0.7%
   * - ``wp_ctrl``
     - 11,591
     - 0.4%
   * - ``wp_wout``
     - 11,604
     - 0.4%
   * - ``wp_wenc``
     - 11,099
     - 0.4%
   * - ``wp_metrics``
     - 10,827
     - 0.4%
   * - ``wp_agc``, ``wp_timing_loop``, ``wp_cond``
     - 16,104
     - 0.5%
   * - Total
     - 3,067,095
     - 100%

The eight detector engines are about three fifths of the core. Each engine
holds 22,725 flops, most of them in the path memory and its reliabilities,
and the branch-metric and ACS arithmetic of a 16-state trellis.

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
158,094 cells, against 162,213 for the whole equalizer, so the FIR, LMS and
tone test are a small part of the unit. They have not been measured on their
own.

The detector must be large. A decision needs the four decisions before it,
and with one beat per cycle the newest of them are formed only two stages
later than the thresholds are compared. Every lane therefore evaluates all 16
feedback patterns with four hypotheses each, which is 256 pattern and
hypothesis pairs per beat, each needing two subtractions, a pair test and a
sum. Savings that keep the decisions bit-exact are still possible. They are
to test signs with comparators instead of full differences, to narrow the 21-bit metrics to 19 bits (which the tap and
sample ranges allow), to keep only the four distinct pair thresholds, and to
drop the reset from the per-sector constants. Together they are expected to
save 30,000 to 40,000 cells, not to change the order of the unit.

In the framer the two mark correlators take about 83,000 cells and their
references about 21,000. Each correlator multiplies 64 samples by the
reference every cycle. The square term of the score is the same for both
marks and can be formed once per lane, the products can be factored through
the five target taps, and the reference squares change only at the gate edge,
so one multiplier could form them in turn. Neither unit has been changed for
these savings yet.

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
       address pins take 1,030 ps of it. 128 of the 200 worst endpoints fail.
       Registering each bank's macro controls, and taking the ready from
       flops only, is expected to remove both paths.
   * - ``wp_ldpc_dec``
     - ``u_read.sweep_reg[1]``
     - ``u_read.layer_valid_reg``
     - -4,071.8
     - Six cells, but one AND3 drives the read enables of 136 message-memory
       macros and takes 4,325 ps. 180 of the 200 worst endpoints are macro
       pins, and every one of the 200 fails. The worst input path
       (``dld_rsp_valid`` to an APP macro read enable) fails by 825.8 ps for
       the same reason. Driving each group of macro enables from its own
       register copy is expected to remove these paths.

ABC sizes gates without the load of the macro pins, because a macro is a black
box to it, so a net into many macro pins gets a small driver and no buffer
tree. The ``wp_sbuf`` and ``wp_ldpc_dec`` figures therefore overstate these
paths, and buffering at placement will recover part of them. The logic that
remains is listed above, and these units count as failing until a placed run
shows otherwise.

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

Constant tables without a write port are not counted as memories, because
they map to logic. ``wp_interp`` holds eight such tables of 64 x 66 bits (its
polyphase coefficients). The OpenROAD flow may count them against its own
memory limit, which has to be checked when the design is placed.

What was not done
-----------------

* The units were not all run on one revision, as the results table shows.
  The final-pass queue of ``wp_ldpc_dec`` was rewritten as flop rows (eb1d72a)
  after its run and has not been synthesized since, so its entry in the
  memory table describes the earlier source.
* The top level is not synthesized as a whole, because it needs more than
  13 GB flattened.
* Only the slow corner is timed. Hold, the fast corner, wire parasitics and
  the clock tree come with placement and are not covered here.
