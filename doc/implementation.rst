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
the worst path. The source revision is the last commit that changed
``rtl/wp_defs.vh`` or the file of a module that is left in the unit after
elaboration, with a ``+`` when the working tree differs from it. Because
``read_slang`` flattens the unit, that file is the unit's top file (and the
file of a black-boxed engine), so a change to a submodule alone does not move
the revision.

A unit fails when synthesis or timing exits with an error, runs past its time
limit (one hour each, three hours for ``wp_ldpc_dec``, or ``UNIT_TIMEOUT``
seconds when set) or its memory limit (12 GB), leaves a report line that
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

Macro controls
--------------

A macro is a black box to ABC, so ABC sizes a gate that drives macro pins as
if it drove one small load. A control net into a hundred macros then gets a
weak driver and no buffer tree, and fails by several nanoseconds. Every wide
memory of the decoder is therefore driven from registered copies of its
controls. The RAM wrapper ``wp_ram_1r1w`` takes ``COPIES`` copies of its
enables and addresses, and copy *k* drives the macro columns from
*k* x ``GROUP`` onward, where ``GROUP`` is the column count divided by
``COPIES`` and rounded up. The client forms each control a cycle ahead and
registers it once per copy, so the macros see the same enables and addresses
in the same cycles as before and the decoder keeps its cycle counts. Write
data and read data need no copies, because each bit meets one macro pin.

.. list-table:: Control copies of the decoder memories
   :header-rows: 1
   :widths: 30 25 15 30

   * - Memory
     - Macros
     - Copies
     - Macro pins per control net
   * - APP (``u_app``)
     - 54 ``fakeregfile_128x64``
     - 7
     - 8
   * - Edge signs (``u_read.u_signs``)
     - 24 ``fakeregfile_128x64`` in 4 rows
     - 3
     - 8 (enables 2, after the row decode)
   * - Check messages (``u_read.u_messages``)
     - 134 ``fakeregfile_32x46``
     - 17
     - 8
   * - Write-back buffer (``u_write.u_buffer``)
     - 61 ``fakeregfile_64x64``
     - 8
     - 8
   * - Edge table (``u_edges.u_table``)
     - 8 ``fakeregfile_128x64`` in 8 rows
     - 1
     - 8 (enables 1, after the row decode)

The APP read enable cannot be formed a cycle ahead, because it depends on the
issue decision of the layer interlock. Its copies are asserted in every cycle
of the states that read (layer iterations, syndrome sweep and final pass), and
the read data is used only in the cycles after an issued read. The APP macros
therefore read in stall cycles too, which costs read power but no cycles.

The copies are marked ``(* keep *)``. The slang frontend attaches the
attribute to the register's wire only, and Yosys would merge the equal flops
again, so the synthesis script moves the attribute onto the flops before
synthesis.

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
     - 500 ps (30% of the period), driven by ``BUFx2_ASAP7_75t_R``, except
       where a budget split gives the arrival (Paths between units)
   * - Output delay
     - 500 ps, with a 3 fF load, except where a budget split gives the
       period less the arrival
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
A path that starts or ends at a unit port carries the assumed budget at that
port, while a register-to-register path is complete within the unit.

Results
-------

Every unit was synthesized and timed with ``make synth`` on revision bc2b037,
at the slow corner and 1,667 ps, with the budget splits of the unit
constraints in place (Paths between units). In the ten units with a split the
worst slack is the margin of an output or input-to-output path against its
split, and the register-to-register figure is given beside it. The run time
is given as synthesis plus timing. The 17 units ran in three invocations of
``taskset -c 2-7 make synth SYNTH_UNITS=...`` side by side on six cores of a
shared machine, under a load average of 9 to 15, and the whole set took
16 minutes of wall time. The times vary with the load. Cells, area, worst
slack, TNS and worst path of every unit are the same as in the earlier runs
of each unit's RTL at revisions 2ab5c4e, 409f109, c94d55a and e1fc30f.

.. list-table:: Unit results at the slow corner, 1,667 ps, revision bc2b037 (make synth)
   :header-rows: 1
   :widths: 13 9 9 8 7 10 7 37

   * - Unit
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - TNS (ps)
     - Run time (s)
     - Peak memory (MB)
     - Worst path
   * - ``wp_ctrl``
     - 11,812
     - 1,636
     - 27.3
     - 0.0
     - 7 + 4
     - 129
     - ``s_apb_paddr[3]`` to ``met_rd_addr[1]`` against its 550 ps split.
       Register to register 1,135.4 ps
   * - ``wp_metrics``
     - 10,827
     - 1,512
     - 44.4
     - 0.0
     - 9 + 4
     - 127
     - ``ta_snap[0]`` to ``met_rd_data[0]`` against its 150 ps split.
       Register to register 548.2 ps
   * - ``wp_cond``
     - 4,570
     - 595
     - 112.1
     - 0.0
     - 5 + 3
     - 113
     - ``fe_cfg[5]`` to ``corr3_reg[21]``, 26 cells
   * - ``wp_interp``
     - 46,058
     - 6,342
     - 193.9
     - 0.0
     - 63 + 15
     - 347
     - ``tl_lock`` to ``step_reg_nco[19]``, 21 cells
   * - ``wp_agc``
     - 6,559
     - 851
     - 230.7
     - 0.0
     - 7 + 3
     - 114
     - ``ip_data[14]`` to ``g_gain[1].product[18]``, 20 cells
   * - ``wp_timing_loop``
     - 6,509
     - 823
     - 265.6
     - 0.0
     - 7 + 4
     - 117
     - ``eq_ideal[28]`` to ``g_ted[3].late[15]``, 22 cells
   * - ``wp_eq``
     - 97,568
     - 13,172
     - 376.1
     - 0.0
     - 149 + 24
     - 730
     - ``u_fdts.bits[3]`` to ``target_delay_reg[6][29]``, 26 cells
   * - ``wp_frame``
     - 78,543
     - 10,242
     - 153.8
     - 0.0
     - 125 + 19
     - 469
     - ``fe_cfg[161]`` to ``g_mark[1].u_score.g_lane[0].g_tap[11].g_digit[3].digit[2]``, 21 cells
   * - ``wp_sched``
     - 33,022
     - 4,566
     - 39.2
     - 0.0
     - 37 + 9
     - 206
     - ``job_slot`` from its flop against its 150 ps split. Register to
       register 320.9 ps
   * - ``wp_sbuf``
     - 294,812
     - 368,993
     - 151.8
     - 0.0
     - 225 + 264
     - 1,253
     - ``dwr_ready[1]`` from its flop against its 450 ps split. Register to
       register 675.9 ps
   * - ``wp_det``
     - 41,055
     - 4,914
     - 38.1
     - 0.0
     - 37 + 94
     - 514
     - ``s_carry_valid`` of engine 2 from its flop against its 150 ps split.
       Register to register 681.0 ps
   * - ``wp_sova``
     - 230,428
     - 30,053
     - 30.3
     - 0.0
     - 373 + 65
     - 1,397
     - ``u_out.out_head_reg[1]`` to ``m_wr_data[181]`` against its 550 ps
       split, 11 cells. ``s_seam_valid`` to ``m_table_enable`` has 44.5 ps
       against its 650 ps split. Register to register 516.6 ps, in the DDNP
       arithmetic
   * - ``wp_ldpc_dec``
     - 460,276
     - 109,882
     - 451.9
     - 0.0
     - 451 + 218
     - 3,047
     - ``dec_start_valid`` to ``u_edges.addr_reg[8]``, 17 cells
   * - ``wp_release``
     - 27,516
     - 7,936
     - 29.4
     - 0.0
     - 37 + 8
     - 510
     - ``m_axis_tready`` to ``rel_done`` against its 600 ps split.
       Register to register 706.1 ps
   * - ``wp_wenc``
     - 10,310
     - 6,529
     - 754.9
     - 0.0
     - 15 + 5
     - 148
     - ``enc_buf_en``, arriving at 650 ps, to the enable of an encoder
       buffer macro, 4 cells
   * - ``wp_ldpc_enc``
     - 21,256
     - 5,038
     - 21.1
     - 0.0
     - 15 + 7
     - 156
     - ``enc_start`` to ``enc_busy`` against its 250 ps split, 4 cells.
       Register to register 964.0 ps
   * - ``wp_wout``
     - 11,604
     - 1,551
     - 29.4
     - 0.0
     - 10 + 5
     - 128
     - ``out_busy`` against its 250 ps split, 4 cells. Register to register
       815.6 ps

Every unit meets the clock. The source revision that ``summary.txt`` gives
for each unit is the last commit up to bc2b037 that changed the unit's files,
as defined above, so it differs from unit to unit (for example 43a6b56 for
``wp_det``, fbc76b3 for ``wp_frame``, c94d55a for ``wp_eq`` and e1fc30f for
``wp_timing_loop``).

.. list-table:: Units changed since bc2b037, this revision's RTL (make synth)
   :header-rows: 1
   :widths: 13 9 9 8 7 10 7 37

   * - Unit
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - TNS (ps)
     - Run time (s)
     - Peak memory (MB)
     - Worst path
   * - ``wp_ctrl``
     - 13,790
     - 1,880
     - 30.0
     - 0.0
     - 15
     - 133
     - ``s_apb_paddr[2]`` to ``met_rd_addr[0]`` against its 550 ps split
   * - ``wp_sched``
     - 33,034
     - 4,573
     - 38.0
     - 0.0
     - 58
     - 207
     - ``job_slot[1]`` from its flop against its 150 ps split
   * - ``wp_wenc``
     - 19,339
     - 8,734
     - 677.5
     - 0.0
     - 39
     - 164
     - ``tbl_wr_addr[5]`` to the flop copy of the codebook's low entries.
       Register to register 847.5 ps
   * - ``wp_frame``
     - 81,014
     - 10,515
     - 199.9
     - 0.0
     - 203
     - 460
     - ``fe_cfg[166]`` to a digit flop of the backup mark's correlator
   * - ``wp_sbuf``
     - 294,101
     - 368,938
     - 182.7
     - 0.0
     - 583
     - 1,237
     - ``dwr_ready[0]`` from its flop against its 450 ps split
   * - ``wp_ldpc_dec``
     - 497,260
     - 113,626
     - 303.6
     - 0.0
     - 1,168
     - 3,301
     - ``dec_start_valid`` to ``u_edges.addr_reg[4]``, 16 cells. Register
       to register 595.2 ps, from the APP read to the final-pass queue
   * - ``wp_ldpc_enc``
     - 23,248
     - 5,232
     - 15.5
     - 0.0
     - 28
     - 163
     - ``state_reg[2]`` to ``enc_busy`` against its 250 ps split, 4 cells
       behind the flop. Register to register 1,005.4 ps

These five units were synthesized again after the changes of this revision
(the front-end settings held from the read gate edge and the bank use of a
parked sector in ``wp_ctrl`` and ``wp_sched``, the FAIL interrupt from the
packet as it leaves, the sixteen-bit block encoding of the write intake, the
framer's check of the backup mark, and the buffer's load-response drop at a
flush), one after the other on a machine shared with a layout and the test
builds. The run time is synthesis and timing together. Every one meets the
clock. The linked core of ``make sta-core`` was not timed again with their
netlists.

``wp_ldpc_dec`` and ``wp_ldpc_enc`` were synthesized again after the parity
pattern was added, with ``make synth SYNTH_UNITS="wp_ldpc_enc wp_ldpc_dec"``,
and both meet the clock. ``summary.txt`` gives revision 2ca6cf8 for the
encoder and 21770c8 for the decoder. The decoder netlist was made from
revision b0b477b, which differs from 2ca6cf8 in the encoder alone, and had
490,061 cells, 112,818 µm² and 368.0 ps of worst slack. The pattern adds
about 29,800 cells to the decoder for the negation of the load responses,
the swapped subtractor operands of the final pass and the two copies of the
mask. The load path from ``dld_rsp_data`` to the capture register is not
among the 200 worst endpoints, so it has at least 593.5 ps of slack. The
worst path of the decoder does not pass through the pattern logic. In the
encoder the buffer address is taken from the edge entry before the
systematic column compare, which drives only ``buf_en`` (44.3 ps of slack
against its 650 ps split), because the address through the compare missed
that split by 31.1 ps.

The decoder was synthesized once more after a zero APP value was made to
satisfy no check row, with ``make synth SYNTH_UNITS=wp_ldpc_dec``.
``summary.txt`` gives revision d8ff83f, where the zero mark of the read side
feeds only the syndrome pass and the stop rule takes a zero value at the
write-back alone. The run took 607 s of synthesis and 194 s of timing on a
shared machine. The netlist had 493,562 cells, 113,225 µm² and 352.0 ps of
worst slack, 3,501 cells and 407 µm² more than that of b0b477b, with the
same macros. The zero marks of the read side and the flags that the zero
test of the write side loads are not among the 200 worst endpoints, so the
logic in front of them has at least 604.8 ps of slack. The worst path still
runs from ``dec_start_valid`` to the edge-table address and does not pass
through the changed logic, so its loss of 16.0 ps comes from the mapping
alone.

The decoder's row in the table above is its run after a zero APP value in a
column outside every check row was counted as an unsatisfied check, with
``make synth SYNTH_UNITS=wp_ldpc_dec``. ``summary.txt`` gives revision
0bc2777. The change adds a register of the columns that the issued edges
name, a zero flag for each group of eight lanes of the final-pass APP word,
registered behind the macro output, and one more step of the unsatisfied
count. The netlist has 3,698 cells (146 of them flops) and 401 µm² more than
that of d8ff83f, with the same 281 macros. The run took 865 s of synthesis
and 303 s of timing on a machine shared with other builds. The d8ff83f RTL,
synthesized again just before on the same machine, gave the cells, area,
slack and worst path of its earlier run in 816 s and 337 s. None of the new
flops is among the 200 worst endpoints, the last of which has 602.7 ps of
slack. Timed on their own with OpenSTA on the same netlist and constraints,
the zero flags have 1,156.6 ps of slack from the APP macro output, the count
827.8 ps from the zero flags and the coverage register 806.0 ps from the
edge queue. The worst path still runs from ``dec_start_valid`` to the
edge-table address through none of the new cells. Its first gate, the start
decode, now also drives the clear of the coverage register, and the restart
logic behind it is mapped differently, which costs 48.4 ps. The linked core
of ``make sta-core`` was not timed again with this netlist.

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
     - 12 ``fakeram7_128x64``, 8 ``fakeregfile_128x64``
   * - ``wp_ldpc_enc``
     - 8 ``fakeregfile_128x64``

Core cell count
---------------

The core is the sum of its units, with ``wp_det`` counted once for the array
logic and ``wp_sova`` counted eight times. Every figure is from the results
table above (``make synth``), of revision bc2b037.

.. list-table:: Cells of the core (make synth)
   :header-rows: 1
   :widths: 50 25 25

   * - Part
     - Cells
     - Share
   * - Eight detector engines (8 x 230,428)
     - 1,843,424
     - 61.3%
   * - ``wp_ldpc_dec``
     - 460,276
     - 15.3%
   * - ``wp_sbuf``
     - 294,812
     - 9.8%
   * - ``wp_eq``
     - 97,568
     - 3.2%
   * - ``wp_frame``
     - 78,543
     - 2.6%
   * - ``wp_interp``
     - 46,058
     - 1.5%
   * - ``wp_det`` array logic
     - 41,055
     - 1.4%
   * - ``wp_sched``
     - 33,022
     - 1.1%
   * - ``wp_release``
     - 27,516
     - 0.9%
   * - ``wp_ldpc_enc``
     - 21,256
     - 0.7%
   * - ``wp_ctrl``
     - 11,812
     - 0.4%
   * - ``wp_wout``
     - 11,604
     - 0.4%
   * - ``wp_metrics``
     - 10,827
     - 0.4%
   * - ``wp_wenc``
     - 10,310
     - 0.3%
   * - ``wp_agc``, ``wp_timing_loop``, ``wp_cond``
     - 17,638
     - 0.6%
   * - Total
     - 3,005,721
     - 100%

The eight detector engines are about three fifths of the core. Each engine
holds 22,760 flops, most of them in the path memory and its reliabilities,
and the branch-metric and ACS arithmetic of a 16-state trellis.

Equalizer and framing size
--------------------------

The equalizer and the framer are much larger than a 10-tap FIR with LMS and a
sync correlator would suggest. Synthesizing their submodules on their own
(``make synth SYNTH_UNITS=...``, same flow and constraints) and the
word-level breakdown (``SYNTH_HIER=1``) show where the cells go. Counts of
submodules synthesized on their own are not exactly additive with the flat
unit, because logic on the boundary merges in the flat run. A submodule run
times its inputs with the 500 ps port budget, even where the unit feeds them
from flops.

.. list-table:: Submodules synthesized on their own (make synth)
   :header-rows: 1
   :widths: 22 10 12 12 44

   * - Module
     - Revision
     - Cells
     - Worst slack (ps)
     - Content
   * - ``wp_eq_fdts``
     - 4938b71
     - 46,898
     - 165.8
     - Tentative decisions. Per beat 28 products, 128 near differences,
       64 pair tests, 64 pair sums and 256 threshold comparisons, 2,453
       flops.
   * - ``wp_eq_const``
     - c5c2764
     - 16,985
     - 679.8
     - Thresholds from the target. 25 products, 32 near thresholds,
       16 pair thresholds and 12 far thresholds, 2,562 flops, none with a
       reset.
   * - ``wp_frame_score``
     - cc4e808
     - 24,203
     - 172.3
     - One mark correlator (two in the unit). 320 Booth digit rows per beat,
       summed over pairs of taps, 782 flops.
   * - ``wp_frame_ref``
     - 8eb754f
     - 9,628
     - 315.2
     - One mark reference (two in the unit). The response and its Booth
       digits, 16 squares of 8-bit magnitudes, the row offset and the
       threshold product, 607 flops.
   * - ``wp_frame_deliver``
     - 7611062
     - 911
     - 804.7
     - Codeword delivery.

Tentative detector
~~~~~~~~~~~~~~~~~~

The detector must be large. A decision needs the four decisions before it,
and with one beat per cycle the newest of them are formed only two stages
later than the thresholds are compared. Every lane therefore decides for all
16 feedback patterns at once and picks the outcome with the decisions just
taken.

The metric of a hypothesis is its correlation less a feedback term and its
energy. The feedback term splits into a near part, set by the two newest
fed-back decisions, and a far part, set by the two older ones. The far part
is equal for the two hypotheses of a pair, so it cannot change which of them
is larger, and it can be applied after the pair has been reduced. Stage 3
therefore takes the pair maxima and minima on the near part alone, once for
each of the four near patterns, and stage 4 forms the four sums of a pair
maximum and a pair minimum and compares each with one of three far
thresholds per far pattern. Every test is a comparison, so no difference is
formed only for its sign, and only the four distinct pair thresholds of each
pair are kept. Stage 3 forms 128 differences per beat in place of 512 and
registers 64 pair metrics in place of 256, and stage 4 makes 256
comparisons with 64 shared sums in place of 256 sums with a zero test.

The widths follow from the sample range (at most 128 in magnitude) and the
target tap range (at most 32). The hypothesis weights are then at most 32,
64 and 96, so twice a correlation is at most 49,152, the near part of the
feedback term at most 24,576 and a hypothesis energy at most 14,336. A pair
metric is therefore at most 88,064 in magnitude and takes 18 bits, and the
sum of two takes 19 bits. The far thresholds are at most 16,384. The RTL
derives these widths from the two ranges with the same bounds.

The registers of ``wp_eq_const`` have no reset. They hold only values
computed from the equalizer's target register, which is reset and loaded at
the gate edge, and they are recomputed in every cycle, so they settle within
six cycles after reset. A beat presented in the first cycle after reset meets
the hypothesis weights four cycles later and the near, pair and far
thresholds six and seven cycles later, each formed from the target register
as it stood after reset. Neither the decisions nor the quiet test and the
LMS update that read them therefore see a constant that has not settled. The
data registers of the detector pipeline have no reset either. Each is loaded
only with a beat, and what it feeds is used only while the valid flag of its
stage, which is reset, is set.

The decisions are unchanged. The detector went from 111,472 to 46,898 cells,
its thresholds from 31,283 to 16,985 and the whole equalizer from 163,153 to
95,695, more than the 30,000 to 40,000 cells first expected, because the
pair reduction is now shared across the far patterns as well.

Mark correlators
~~~~~~~~~~~~~~~~

In the framer the two mark correlators dominate. At revision 89fbaf9 the
word-level breakdown (``SYNTH_HIER=1 make synth SYNTH_UNITS=wp_frame``) gave
each correlator 84 multiply-add cells (the 64 products of 9 by 8 bits and
the adder tree) and each reference 43, against 10 in the rest of the unit,
and the correlators took about 83,000 of the unit's 107,347 cells.

The score of a lane is the sum of 2ry - y² over its 16 window positions. The
sum of y², the window energy, is formed once per lane for both marks and
subtracted from each lane's total. The 13 squares in the middle of the window
are common to all four lanes, so the four energies take 27 additions. The
reference squares are formed from 8-bit magnitudes (a response is at most
160). These two changes took the unit from 107,347 to 94,906 cells.

The 128 products per beat are needed, because every new sample meets all 16
reference values of both marks, whether the form is direct, transposed or
systolic. Their references are now stored in radix-4 Booth digits.
``wp_frame_ref`` recodes each 9-bit response at the gate edge into five
digits from -2 to 2, so that a product becomes five rows, each the sample,
its double or zero, complemented for a negative digit. This cuts a product
from 72 partial-product bits to 45. Each row enters the sum as an unsigned
9-bit number with its sign bit flipped. The biases this leaves and the ones
that the complements leave out depend only on the digits, so
``wp_frame_ref`` sums them once per sector into a row offset. The correlator
adds the ten rows of each pair of taps in stage 1 and registers these 8 sums
per lane in place of 16 products, and stage 2 adds them and the offset modulo
2^21. A score always fits 22 bits, so the wrap-around is exact and the scores
are unchanged. Sums over four taps (20 rows) left the correlator 99.9 ps short
of the clock from its input ports at revision 8eb754f, so pairs are used.

The four-parallel fast FIR form was not tried. Its pre-additions widen the
sub-filter products to 10 by 9 and 11 by 10 bits, so its 36 products carry
about two thirds of the partial-product bits of the 64 direct products,
against five eighths for the Booth rows, before its pre-additions,
post-additions and delayed sub-filter outputs, which would also have to be
cleared at every gate edge.

The squares, partial energies, energy, threshold and row offset of
``wp_frame_ref`` have no reset. They are recomputed in every cycle from the
response and digit registers, which are reset and loaded at the gate edge,
and they settle within four cycles after reset. The framer sees its first
beat no earlier than nine cycles after reset, the equalizer latency, so the
hit test never reads a threshold that has not settled.

The correlator went from 35,684 to 24,203 cells, and the reference from
8,461 to 9,628, which is the cost of the digit registers and the offset. The
framer unit went from 94,906 to 79,878 cells. The references change only
at the gate edge, so one multiplier could also form their squares in turn,
provided that the threshold is not needed in the first 16 cycles after the
gate, which has not been checked.

Measurements
~~~~~~~~~~~~

Each figure below was measured with ``make synth SYNTH_UNITS=<module>``, one
synthesis at a time, at the slow corner and 1,667 ps. The figures before are
at revision 8b452c1. The script labels ``wp_eq`` and ``wp_frame`` with the
last change to their top file only (c5c2764 and 8eb754f), because their
submodules are flattened before the module list is written, so the table
gives the last change to any of their files.

Both units stay bit-exact. At revision 4938b71 ``make bench-tb_timing``, which
compares the equalizer and framer outputs with the model bit for bit, prints
the same result line for every test as at revision 8b452c1 (19 passed, and
``freq_acq_worst_phase`` fails as a known issue with 87 of 96 trials in both),
and ``make bench-tb_top PLUSARGS=+test=ci`` passes 18 of 18 tests. No bench
drives a target with taps at the ends of their range, so the widths rest on
the bounds above.

.. list-table:: Bit-exact savings in the equalizer and the framer (make synth)
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Module
     - Cells before
     - Slack before (ps)
     - Revision after
     - Cells after
     - Slack after (ps)
     - Area after (µm²)
   * - ``wp_eq_fdts``
     - 111,472
     - 91.4
     - 4938b71
     - 46,898
     - 165.8
     - 6,047
   * - ``wp_eq_const``
     - 31,283
     - 447.5
     - c5c2764
     - 16,985
     - 679.8
     - 2,655
   * - ``wp_eq``
     - 163,153
     - 344.4
     - 4938b71
     - 95,695
     - 284.5
     - 12,950
   * - ``wp_frame_score``
     - 35,684
     - 228.0
     - cc4e808
     - 24,203
     - 172.3
     - 3,217
   * - ``wp_frame_ref``
     - 8,461
     - 312.8
     - 8eb754f
     - 9,628
     - 315.2
     - 1,259
   * - ``wp_frame``
     - 94,906
     - 228.5
     - cc4e808
     - 79,878
     - 178.0
     - 10,369

Timing fixes
------------

Every unit in the results table meets the clock at the slow corner. Three
units failed at earlier revisions and were fixed in the RTL.

``wp_sbuf`` failed by 233.3 ps at revision 89fbaf9 (291,807 cells). The path
ran from the front-end bank compare through the engine read arbiter to the
engine ready, which left the unit in the same cycle, and its
register-to-register form ended at a macro address pin (-217.2 ps). Two gates
drove 21 macro enable pins and 15 macro address pins. Every macro's enable,
write enable and address now comes straight from flops, one copy per store and
bank, the engine arbiters decide one cycle ahead, and the engine ready comes
from a flop. The engine-side rule that this changes is given in the scheduler
chapter. At revision 2ab5c4e the unit had 346.7 ps of slack with 500 ps
port budgets, and at bc2b037 it has 151.8 ps with the budget splits.

``wp_ldpc_dec`` failed by 4,076.4 ps at revision 89fbaf9 (460,272 cells), on
the same kind of path: one AND3 drove the read enables of the 134
check-message macros, 134 of the 200 worst endpoints were message-macro read
enables, and the worst input path (``dld_rsp_valid`` to an APP macro read
enable) failed by 820.4 ps. With the control copies described under Macro
controls the unit met the clock at revision 1806eea (worst slack 355.1 ps, on
an input path, and 670.4 ps from register to register), and its cycle counts
are unchanged (``make bench-tb_ldpc``: 285 cycles per local iteration and
1,960 cycles per global iteration on the 4 KiB code). At revision bc2b037 it
has 451.9 ps. ``wp_det`` failed by 499.8 ps at revision b90d186 on the window
dispatch, which has since been restructured. It had 333.5 ps at revision
409f109 with 500 ps port budgets (``clk`` to the clock pin of a black-boxed
engine, which counts as a unit output), and has 38.1 ps at bc2b037 with the
budget splits.

No unit in the results table holds an array of more than 4,096 bits outside
the RAM wrappers. The two that did, the path memory reliabilities of
``wp_sova`` (``u_pm.rel_reg``, 16 x 520 bits, at revision b90d186) and the
final-pass queue of ``wp_ldpc_dec`` (``u_final.queue_reg``, 6 x 2,695 bits, at
revision 7611062), are now kept in registers. No unit reports a large memory
at revision bc2b037.

Constant tables without a write port are not counted as memories, because
they map to logic. ``wp_interp`` holds eight such tables of polyphase
coefficients, one per FIR lane. The four lanes of the preview path select
from 128 entries of 80 bits (tables ``h`` and ``hb``), and the four of the
main path from the 64 entries of ``h``. The OpenROAD flow may count them against its own
memory limit, which has to be checked when the design is placed.

Paths between units
-------------------

Every unit is timed on its own, so each unit port carries a budget: the time
after the clock edge at which the signal is valid at the boundary. The
receiving unit takes the budget as its input delay, and the driving unit must
deliver the signal by then. The default budget is 500 ps (30% of the period).
It holds for an output driven from a flop, but not always for an output behind
logic or behind a path from an input (a ready computed from a valid, a mux on
a registered bus). Where it does not hold, the constraints split the period
differently for that connection, as given in the next section.
``make sta-core`` checks the budgets on the netlists of ``make synth`` and
then times the whole core:

.. code-block:: sh

   make synth
   make sta-core
   make sta-core STA_CORE_STEPS=boundary

Budget splits
~~~~~~~~~~~~~

A split gives one connection an arrival other than 500 ps. The receiving unit
is timed with that arrival as its input delay, and the driving unit with the
rest of the period as its output delay, so the driving unit's own timing
fails if the output is later than the split. Earlier arrivals are given to
flop outputs that feed a path to another output, so that the path fits the
500 ps of that output. Later arrivals are given where the output is late by
structure, and the receiver has the time to spare. Each split is one call of
``wp_split`` in ``syn/synth/wp_unit.sdc``, with its reason on the line above.

.. list-table:: Budget splits (syn/synth/wp_unit.sdc)
   :header-rows: 1
   :widths: 14 24 14 10 38

   * - Driving unit
     - Outputs
     - Receiving unit
     - Arrival (ps)
     - Reason
   * - ``wp_ctrl``
     - ``dp_flush``
     - ``wp_sched``, ``wp_det``, ``wp_wenc``
     - 150
     - Flop output (106 ps) that reaches ``job_valid``, ``job_ready`` and ``enc_abort`` through logic
   * - ``wp_sched``
     - ``job_slot``
     - ``wp_det``
     - 150
     - Flop output (111 ps) that reaches ``job_ready``
   * - ``wp_ldpc_enc``
     - ``enc_busy``
     - ``wp_wenc``
     - 250
     - Flop behind one gate (229 ps) that reaches ``enc_start``
   * - ``wp_wout``
     - ``out_busy``
     - ``wp_wenc``
     - 250
     - Flop behind two gates (221 ps) that reaches ``out_start``
   * - ``wp_wout``
     - ``phy_seq``, ``wdone``
     - ``wp_wenc``
     - 150
     - Flop outputs (114 ps) that reach ``wr_status``
   * - ``wp_det``
     - ``s_seam_valid``, ``s_carry_valid`` of every engine
     - ``wp_sova``
     - 150
     - Flop outputs (112 ps) that reach ``m_table_enable``
   * - ``wp_metrics``
     - ``met_rd_data``
     - ``wp_ctrl``
     - 150
     - Flop output (106 ps) that reaches ``s_apb_prdata``
   * - ``wp_sova``
     - ``m_rd_valid``, ``m_rd_slot``, ``m_rd_word``, ``m_wr_valid``, ``m_wr_slot``
     - ``wp_det``
     - 450
     - Flop outputs (193 ps at most) that ``wp_det`` passes on to ``wp_sbuf`` through its port buffers (11 ps)
   * - ``wp_sbuf``
     - ``drd_ready``, ``drd_rsp_data``, ``drd_rsp_valid``, ``dwr_ready``
     - ``wp_det``
     - 450
     - Flop outputs (298 ps at most) that ``wp_det`` passes on to the engines (11 ps)
   * - ``wp_ldpc_enc``
     - ``buf_addr``, ``buf_en``
     - ``wp_wenc``
     - 650
     - Edge-table macro read and address decode (617 ps)
   * - ``wp_ldpc_enc``
     - ``enc_list_short``
     - ``wp_ctrl`` (``wr_fault_set[5]``)
     - 650
     - Follows the edge-table read (556 ps) and ``enc_abort`` (619 ps)
   * - ``wp_sova``
     - ``m_table_enable``
     - ``wp_det``
     - 650
     - Decoded from the engine state (585 ps) and from ``s_seam_valid`` (606 ps)
   * - ``wp_sova``
     - ``m_wr_data``, ``m_wr_word``
     - ``wp_det``
     - 550
     - Selected behind the output head register (520 ps)
   * - ``wp_det``
     - ``dwr_data``, ``dwr_word``
     - ``wp_sbuf``
     - 600
     - The engine write buses at 550 ps, passed through the port buffers (11 ps)
   * - ``wp_release``
     - ``rel_done``
     - ``wp_sched``
     - 600
     - Passes ``m_axis_tready``, a core input at 500 ps, through 71 ps of logic
   * - ``wp_ctrl``
     - ``met_rd_addr``
     - ``wp_metrics``
     - 550
     - Passes ``s_apb_paddr``, a core input at 500 ps, through 23 ps of logic

Outputs that leave the core (``m_axis_*``, ``s_axis_tready``, ``wphy_*``,
``s_apb_*`` and ``irq``) have an arrival of 1,167 ps, because the core's own
output budget of 500 ps applies to them. Their output delay stays 500 ps.
No output has been registered for the budget. A register would add a cycle of
latency to a handshake or a table read, and every split above leaves the
receiver the time it needs, as the unit results show.

Output arrival
~~~~~~~~~~~~~~

In the first step OpenSTA reads each unit netlist with the unit constraints
and lists, for every output bus, the latest arrival from a flop or macro and,
for every input bus that reaches the output without a flop, the arrival at
the output from that input's own input delay. Each line carries the budget of
its output, and ``build/sta_core/boundary_summary.txt`` lists every output
later than its budget. The lists are in ``build/sta_core/boundary.txt``. A
report that is older than its netlist, the constraints or the script is made
again, and a newer one is kept.

Linked core
~~~~~~~~~~~

In the second step Yosys synthesizes ``wp_top`` with every unit as a black
box, which leaves the unit instances and six ``OR2x2`` cells of the table-bank
OR. The ``wp_det`` netlist has its engine pins as ports, so
``syn/synth/core_det.py`` wraps it with eight instances of the one ``wp_sova``
netlist. OpenSTA then links every netlist under ``wp_top``, with the macros as
their Liberty models, and times the core with the core's own port budgets:
one ideal 1,667 ps clock, 500 ps in and out, and the false path from
``rst_n``. The budget splits do not apply inside the linked core, which times
the real arrivals. OpenSTA runs with a limit of 16 GB of address space
(``CORE_MEMORY``).

The core step reports the worst slack and TNS, and then the worst path that
crosses a unit boundary. A path filter over the whole core (``-from`` all
registers, or ``-through`` the pins of a unit) did not finish within 15
minutes, so the crossing paths are found from the slacks of the base timing
instead. For every output bit of every unit instance (the detector array and
its eight engines counted as units), the script takes every leaf load on that
net that lies outside the driving unit. Every path through such a load
crosses the boundary, so the worst slack of those loads is the slack of the
worst crossing path. Loads on the clock network are skipped, because the
engine clock pins of the detector array are outputs of its netlist and join
the clock net. The lines marked ``CROSS`` give the worst per pair of
driving and receiving unit, sorted in ``build/sta_core/crossing.txt``. Only
the worst crossing path is then reported in full, through its load pin.

A step fails when OpenSTA fails, a report is missing or a line cannot be
parsed. Negative slack and late outputs are reported but do not fail the run.

Results
~~~~~~~

The output arrivals are of the netlists in the results table, all of
revision bc2b037 (``make sta-core``, boundary step). With the splits in place
no unit output arrives later than its budget. The boundary step lists 120
input-to-output paths, most of them the buses that ``wp_det`` passes between
the engines and ``wp_sbuf``, and every one of them fits the budget of its
output. Every margin under 35 ps is listed below. An engine output of
``wp_det`` stands for all eight engines, whose margins differ by 0.2 ps at
most.

.. list-table:: Output margins under 35 ps against the budget (make sta-core)
   :header-rows: 1
   :widths: 16 24 24 12 12 12

   * - Unit
     - Output
     - From
     - Arrival (ps)
     - Budget (ps)
     - Margin (ps)
   * - ``wp_ldpc_enc``
     - ``enc_busy``
     - flop
     - 228.9
     - 250
     - 21.1
   * - ``wp_ctrl``
     - ``met_rd_addr``
     - ``s_apb_paddr``
     - 522.7
     - 550
     - 27.3
   * - ``wp_det``
     - ``job_ready``
     - ``dp_flush``
     - 471.0
     - 500
     - 29.0
   * - ``wp_release``
     - ``rel_done``
     - ``m_axis_tready``
     - 570.6
     - 600
     - 29.4
   * - ``wp_wout``
     - ``out_busy``
     - flop
     - 220.6
     - 250
     - 29.4
   * - ``wp_sova``
     - ``m_wr_data``
     - flop
     - 519.7
     - 550
     - 30.3
   * - ``wp_det``
     - engine ``s_wr_ready``
     - ``dwr_ready``
     - 469.6
     - 500
     - 30.4
   * - ``wp_ldpc_dec``
     - ``ddec_block``, ``dext_block``
     - flop
     - 469.0
     - 500
     - 31.0
   * - ``wp_ldpc_enc``
     - ``enc_list_short``
     - ``enc_abort``
     - 618.6
     - 650
     - 31.4
   * - ``wp_det``
     - ``dwr_valid``
     - engine ``m_wr_valid``
     - 467.5
     - 500
     - 32.5
   * - ``wp_ldpc_enc``
     - ``buf_addr``
     - flop
     - 616.8
     - 650
     - 33.2

The receiving side of every late split has time to spare in its unit timing:
``wp_wenc`` has 754.9 ps from ``enc_buf_en`` at 650 ps, ``wp_det`` at least
840.4 ps on every path from ``m_table_enable`` at 650 ps, and
``wp_sbuf`` at least 346.7 ps on every input path with ``dwr_data`` at 600 ps.

The whole core was timed with the crossing report on the netlists of the
results table, all of revision bc2b037, with all eight engines and no unit
left empty. The run (``make sta-core``, both steps, under a load average of 7
to 10) took 11.0 minutes, of which the boundary step took 4.6 minutes and
OpenSTA on the linked core 6.3 minutes with a peak of 12.8 GB. The linked core
has 3,005,752 instances. Its worst slack is +269.5 ps, register to register
inside ``wp_timing_loop`` (``early_reg[33]`` to ``err_scaled[23]``, the
unit's own worst register-to-register path), and its TNS is 0.0 ps. The worst
path that crosses a unit boundary is +382.4 ps, from ``wp_ldpc_dec`` to
``wp_sbuf``. Every path of the core, the crossing paths of all eight engines
included, therefore has at least 269.5 ps of slack.

The worst crossing path starts at ``u_final.read_ptr_reg[2]`` of
``wp_ldpc_dec``, leaves it on ``dext_block[0]`` at 456 ps and ends at
``rd_req_bank_reg[3]`` of ``wp_sbuf`` at 1,264 ps. Its second half is the
worst input path of ``wp_sbuf`` (+346.7 ps from the 500 ps budget of
``dext_block``), and its first half is the output of ``wp_ldpc_dec`` with the
smallest margin at the boundary (469.0 ps against 500 ps in the unit
netlist). The next is +521.4 ps through ``fe_cfg[5]`` from ``wp_ctrl`` into
``wp_cond``, whose worst path in the results table starts at that input
(+112.1 ps from the 500 ps budget). The smallest crossing slacks per pair of
units are these, out of the 101 pairs in ``build/sta_core/crossing.txt``:

.. list-table:: Worst crossing slack per pair of units (make sta-core)
   :header-rows: 1
   :widths: 22 22 16 40

   * - Driving unit
     - Receiving unit
     - Slack (ps)
     - Through
   * - ``wp_ldpc_dec``
     - ``wp_sbuf``
     - 382.4
     - ``dext_block[0]``
   * - ``wp_ctrl``
     - ``wp_cond``
     - 521.4
     - ``fe_cfg[5]``
   * - ``wp_ctrl``
     - ``wp_frame``
     - 558.4
     - ``fe_cfg[162]``
   * - ``wp_det`` array
     - ``wp_metrics``
     - 558.7
     - ``det_lowrel_inc[0]``
   * - ``wp_ctrl``
     - ``wp_metrics``
     - 567.8
     - ``met_snap``
   * - ``wp_frame``
     - ``wp_metrics``
     - 588.4
     - ``fe_done_valid``
   * - ``wp_timing_loop``
     - ``wp_interp``
     - 593.9
     - ``tl_lock``
   * - ``wp_ldpc_dec``
     - ``wp_metrics``
     - 596.3
     - ``dec_done_stalls[1]``
   * - ``wp_sova`` (engine 1)
     - ``wp_det`` array
     - 623.7
     - ``m_busy``
   * - ``wp_sched``
     - ``wp_metrics``
     - 625.9
     - ``met_sec_valid``
   * - ``wp_ctrl``
     - ``wp_interp``
     - 626.8
     - ``fe_cfg[24]``
   * - ``wp_release``
     - ``wp_sched``
     - 627.9
     - ``rel_ready``
   * - ``wp_interp``
     - ``wp_agc``
     - 637.3
     - ``ip_data[8]``
   * - ``wp_ldpc_dec``
     - ``wp_sched``
     - 641.2
     - ``dec_iter_cycles[2]``
   * - ``wp_eq``
     - ``wp_timing_loop``
     - 645.7
     - ``eq_data[19]``
   * - ``wp_ldpc_enc``
     - ``wp_wenc``
     - 811.1
     - ``buf_addr[4]``

The other engines reach the array logic with +648.7 ps (engine 0) to
+813.6 ps (engine 7) on ``m_busy``.

The budgets bound each unit's timing on its own, and the linked core times
the real arrivals. A flop output that feeds another unit arrives at about
100 ps, far ahead of the 500 ps budget, so the crossing paths in the linked
core have more slack than the unit timing gives the same paths, as the worst
one shows. The split outputs keep their margin in the core too (``buf_addr``
+811.1 ps). The split ports themselves carry the smallest margins of the unit
timing, 21.1 to 44.5 ps.

When less memory is free, the core step can be run on a partial link, with
units left empty (``CORE_BOXES``) and fewer engines kept (``CORE_ENGINES``):

.. code-block:: sh

   make sta-core STA_CORE_STEPS=core CORE_ENGINES=1 CORE_BOXES="wp_ldpc_dec wp_eq"

An empty unit has its ports and nothing behind them, so no path into or out of
it is timed, and a partial link names the worst crossing path only among the
pairs of units it holds. The command above linked 835,873 instances in
3.6 GB at revision 2ab5c4e.

Layout
------

Units are laid out one at a time with the stock OpenROAD flow and its ASAP7
platform, at the same 1,667 ps clock, from synthesis to routed and filled
layout. Each unit is laid out as its own top level, with its RAM wrappers
mapped to the fakeram and fakeregfile macros as in ``make synth``. The small
units are laid out whole. ``wp_det`` is laid out as its array logic, with the
engines cut out. Each of the five large units is represented by one repeated
slice, because the whole unit needs more memory than the flow can have here.

Running the layout
~~~~~~~~~~~~~~~~~~

Point ``FLOW_HOME`` at the flow directory and run from the repository root:

.. code-block:: sh

   make pnr
   make pnr PNR_UNITS="wp_cond wp_agc"
   make pnr PNR_UNITS="wp_acs_slice wp_ldpc_read wp_sbuf_arb_slice wp_frame_score"
   make pnr-report PNR_UNITS=wp_cond
   make pnr-report PNR_BUILD=../other/build PNR_UNITS=wp_agc
   make pnr PNR_UNITS=wp_cond PNR_TARGET=cts
   make pnr-clock PNR_UNITS=wp_cond

``make pnr`` runs ``syn/pnr/run.sh`` on each unit in turn and then
``syn/pnr/report.py``, which prints one line per unit. ``make pnr-report``
prints the table again from existing runs, and ``PNR_BUILD`` points it at
another build folder (``make gate-sim`` reads its netlists from there too).
``make pnr`` lays out every unit of the sign-off list (``PNR_ALL``) unless
you name units, and ``PNR_SLICES`` names the slices. Each unit gets its own
flow folder under ``build/pnr/<unit>``, with the flow's ``logs``,
``reports``, ``results`` and ``objects`` folders and the whole flow output
in ``flow.log``. The flow uses four threads (set ``NUM_CORES`` to change that).
About 60,000 cells take 18 GB.

``PNR_TARGET`` stops each flow at another target of the flow, such as
``cts`` after the clock tree. The report then marks the unit as failed,
because it has no sign-off files. ``make pnr-clock`` measures the clock
insertion delay of such a run as the sign-off report does (see Sign-off
report), on the flow's database after the clock tree and its repair
(``4_cts.odb``), timed with placement parasitics. It runs
``syn/pnr/clock_stage.tcl`` through the flow's ``run`` target, writes
``4_cts_clock.rpt`` into the unit's report folder and prints its lines.
Set ``CLOCK_STAGE`` to measure another database of the results folder, and
``PNR_BUILD`` to read another build folder.

Flow settings
~~~~~~~~~~~~~

Every unit folder under ``syn/pnr`` holds a ``config.mk`` that names the unit
and includes ``syn/pnr/common.mk``. A unit can set its own utilization and
placement density ahead of the include, top parameters
(``VERILOG_TOP_PARAMS``) and sources outside the RTL file list
(``WP_EXTRA_FILES``).

.. list-table:: Flow settings (syn/pnr/common.mk)
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Frontend
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, the file list
       ``rtl/wp_top.f`` with ``WP_ASAP7_MACROS`` defined, and an empty
       ``ADDER_MAP_FILE``
   * - Corners
     - ``CORNER = WC`` and ``CORNERS = WC BC``, each with the RVT NLDM
       libraries and the macro Liberty files
   * - Macros
     - The eight fakeram and fakeregfile shapes through ``ADDITIONAL_LEFS``
       and ``ADDITIONAL_LIBS``, ``MACRO_PLACE_HALO = 2 2`` and
       ``GDS_ALLOW_EMPTY = fake.*``
   * - Floorplan
     - 40% core utilization and placement density 0.55, or the unit's own
       values (``wp_cond`` sets 45% and 0.60)
   * - Repair after the clock tree
     - ``SKIP_CTS_REPAIR_TIMING = 1`` and ``POST_CTS_TCL`` running
       ``syn/pnr/cts_repair.tcl``. The script counts the minimum input delays
       from the earliest flop clock (see Constraints), then runs the flow's
       own repair with a buffer budget of 60% of the cells instead of 20% and
       the unit's ``HOLD_SLACK_MARGIN`` (0 ps unless set). ``wp_wenc`` sets
       ``CTS_ARGS`` with ``-macro_clustering_size 2`` and
       ``HOLD_SLACK_MARGIN = 10``, and ``wp_ldpc_enc`` sets
       ``HOLD_SLACK_MARGIN = 10``
   * - Sign-off report
     - ``POST_FINAL_REPORT_TCL`` runs ``syn/pnr/signoff.tcl``

Constraints
~~~~~~~~~~~

Every unit uses ``syn/pnr/wp_unit.sdc``. It has no timing exception. Unlike
the synthesis constraints, the reset input is timed as a data input, because
the flow builds its buffer tree before it reports timing.

.. list-table:: Layout constraints (syn/pnr/wp_unit.sdc)
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Value
   * - Clock ``clk``
     - 1,667 ps, propagated after clock tree synthesis
   * - Virtual clock ``clk_io``
     - 1,667 ps, the launching edge of the maximum input delays
   * - Input delay, every input but ``clk``
     - 500 ps maximum on ``clk_io``, 5 ps minimum on ``clk``, counted from
       the earliest flop clock pin after clock tree synthesis, driven by
       ``BUFx2_ASAP7_75t_R``
   * - Output delay
     - 500 ps maximum, 0 ps minimum, with a 3 fF load

The maximum delays leave 30% of the period to the logic outside the unit, as
in synthesis, and count from the ideal clock edge. OpenSTA keeps one
reference pin for both delays of a port on one clock, so the maximum input
delays are given on the virtual clock ``clk_io``. A minimum output delay of
0 ps asks that an output does not change before the clock edge at the
receiving flop, which holds for units that register their inputs.

The minimum input delay models the flop in the neighbouring unit that
launches the input. Every unit hangs from the same balanced clock tree, so
that flop's clock arrives no earlier than the earliest flop clock of the
receiving unit, less the skew between units, which is taken as 35 ps at the
fast corner (the largest flop skew measured inside a laid-out unit is 33 ps).
The delay is the flop's fastest clock-to-output time of 40 ps less that skew,
which gives 5 ps. While the clocks are ideal it counts from the clock edge.
After clock tree synthesis, ``syn/pnr/cts_repair.tcl`` finds the flop clock
pin with the earliest arrival at the fast corner and counts the minimum input
delays from it, so the launching clock follows the tree at both corners. The
SDC that the flow writes keeps the reference pin for the later stages. A
clock tree of the whole core must keep the skew between units within the
35 ps, which is not checked here, because the core is not laid out whole. The
core's own ports follow the same rule, with the launching and capturing flops
in the integrator's logic, as the interface specification gives under Port
timing.

The layouts of ``wp_cond`` and ``wp_wout``, and of
``wp_agc``, ``wp_metrics`` and ``wp_release`` (revision c00ffa0), were made
with a minimum input delay of 40 ps counted from the ideal clock edge. That delay leaves out
the insertion delay of the receiving flop's clock, so every flop or macro pin
that loads a port was given hold buffers for it. Against that delay, the
constraint above only raises the hold slack of input paths, so these layouts
meet it as well, but they carry hold buffers that it does not need (about
3,200 in ``wp_wout``). With the 40 ps delay, ``wp_wenc`` stopped twice in
the repair after the clock tree (``RSZ-0060``, buffer budget exhausted), the
last time with -98.2 ps of hold slack after 7,995 hold buffers, on the
write-data pins of its buffer macros and on flops that load the ``s_axis``
data straight. Its macro clock pins also arrived up to 50 ps after the flops
that drive their write data, against the macros' 50 ps hold time, because the
flow put up to four macros on one leaf of the tree, hence its
``-macro_clustering_size 2``.

Detector array logic
~~~~~~~~~~~~~~~~~~~~

``syn/pnr/wp_det/config.mk`` lays out ``wp_det`` without its eight engines.
The flow reads ``wp_sova`` as a black box (``SYNTH_BLACKBOXES``), and
``syn/pnr/wp_det/engines.tcl`` runs in the flow's first synthesis step
(``SYNTH_CANONICALIZE_TCL``). It turns every engine pin into a unit port, as
``make synth`` does, so that a path into or out of an engine gets the port
budget of the SDC. Two kinds of engine pin are then removed again:

* The engine clock pins, because a clock that leaves the unit as an output
  would be timed as data.
* The sector-buffer read and write buses (``drd_*`` and ``dwr_*`` on the unit,
  the matching pins on each engine), with the engine's ``dp_flush`` and
  ``rst_n`` pins. They pass through ``wp_det`` without any logic, and their
  11,264 pins would not fit on the edge of the unit.

The remaining engine ports are renamed from ``g_engine[3].u_sova.s_bind`` to
``engine3_s_bind`` and so on. The unit keeps 3,931 port pins, so its core
utilization is set to 30% to give the pins room.

Slices of the large units
~~~~~~~~~~~~~~~~~~~~~~~~~

``wp_sova``, ``wp_ldpc_dec``, ``wp_sbuf``, ``wp_eq`` and ``wp_frame`` have
about 95,000 to 460,000 cells in synthesis, and 60,000 cells already take about
18 GB in the flow. Each is represented by the largest repeated slice that
still holds the structure that limits its timing. A slice is laid out with
the same flow, SDC and sign-off as a unit. ``PNR_SLICES`` in
``syn/pnr/pnr.mk`` lists the slices.

.. list-table:: Layout slices of the large units
   :header-rows: 1
   :widths: 14 18 68

   * - Unit
     - Slice
     - Content and limits
   * - ``wp_sova``
     - ``wp_acs_slice``
     - The 16-state ACS array with registered inputs, from the timing harness
       in ``syn/acs``, which is not part of the shipped RTL. The harness that
       adds the path memory (``wp_acs_loop``, 114,745 cells with
       ``make acs-slice``) is too large, and the path memory has no size
       parameter, so its rows are not in the slice.
   * - ``wp_ldpc_dec``
     - ``wp_ldpc_read``
     - The read side of the layered decoder for 48 of the 384 lanes (one
       eighth), set through ``VERILOG_TOP_PARAMS``. It holds the circulant
       rotator, the check-node update and the sign and check-message macros
       of those lanes (4 ``fakeregfile_128x64`` and 17 ``fakeregfile_32x46``),
       each control copy driving about eight macro pins as in the whole
       decoder. The APP macros and the layer interlock stay in
       ``wp_ldpc_dec`` and are not in the slice. A rotation stage takes its
       step modulo the lane count by one subtraction, which is exact above
       128 lanes only, so at 48 lanes the steps of 128 and 256 lanes read
       past the last lane. Those two levels are left undefined in the slice,
       and its gate-level run cannot compare them. A slice of 128 lanes is
       exact but was judged too large for the memory here.
   * - ``wp_sbuf``
     - ``wp_sbuf_arb_slice``
     - The engine bank arbiter (eight requesters, 16 banks), which was on the
       path that failed timing at revision 89fbaf9, with its requests and
       bank uses registered in the harness
       ``syn/pnr/wp_sbuf_arb_slice/wp_sbuf_arb_slice.v``, because the sector
       buffer drives them from flops (the bank uses through a few gates).
       The outputs keep the port budget for the enables and address muxes
       that follow in the unit. The harness is not part of the shipped RTL.
       The bank controls and macros are written inline in ``wp_sbuf``, so no
       slice with macros exists without copying RTL.
   * - ``wp_frame``
     - ``wp_frame_score``
     - One mark correlator of the two, with its four lanes of 16 products
       and adder trees.
   * - ``wp_eq``
     - ``wp_eq_fdts``
     - The tentative detector. Its four lanes are joined by the decision
       feedback, so one lane cannot be cut out. It had 121,888 cells before
       the savings described under Tentative detector and has 46,898 now
       (``make synth``), about the size of ``wp_interp``.

Sign-off report
~~~~~~~~~~~~~~~

After the flow's own final report, ``syn/pnr/signoff.tcl`` writes
``6_signoff.rpt`` and ``6_power_wc.json`` into the unit's report folder. It
times the routed layout with the extracted parasitics at both corners, counts
cells and cell area without fill, tap and decap cells, and counts signal nets
that have no route. ``syn/pnr/report.py`` reads these two files and the DRC
count of the detailed router from ``5_2_route.json``.

The report also gives the clock insertion delay of each corner, which
``syn/pnr/clock_insertion.tcl`` measures. It is the earliest and the latest
arrival of the rising clock edge from the ``clk`` port, taken once over the
clock pins of the flops and once over those of the macros, with the number
of pins of each. A unit without macros has no macro arrivals. The earliest
arrival is the smallest minimum arrival of the pins and the latest the
largest maximum arrival, so they bound the tree at that corner.

.. list-table:: Columns of the layout report
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Meaning
   * - WC WNS, WC TNS
     - Worst and total negative setup slack at the slow corner (ps)
   * - BC hold
     - Worst hold slack at the fast corner (ps)
   * - others
     - The worse of hold at the slow corner and setup at the fast corner (ps)
   * - cells, core, util
     - Logic cells, core area (µm²) and cell area over core area
   * - power
     - Total power at the slow corner with the flow's default switching
       activity (mW)
   * - DRC, open
     - Detailed-router violations and signal nets without a route
   * - min
     - Run time of the flow in minutes
   * - clock (line below the unit)
     - Earliest and latest clock arrival at the flop clock pins and at the
       macro clock pins (``none`` without macros), at the slow and at the
       fast corner (ps)

A unit meets sign-off when all four worst slacks are zero or more, the router
leaves no violation and every net is routed. The report exits non-zero when a
unit misses sign-off, when its flow failed, or when a report is missing or
holds a line it cannot parse or lacks a figure, the clock arrivals
included.

Layout results
~~~~~~~~~~~~~~

Every figure below was measured with ``make pnr`` and printed by
``make pnr-report``. The revision column gives the commit that was laid out.
The RTL of every unit in the table but ``wp_frame_score`` equals this
revision's. The correlator has since gained its score valid (one flop and
its port), which the layout does not hold.
``wp_timing_loop``, ``wp_ctrl``, ``wp_sched``, ``wp_wenc`` and
``wp_ldpc_enc`` were laid out on this revision's RTL, one after the other with four threads on a machine
shared with the test builds. ``wp_timing_loop`` replaces its layout of
revision 10f8f17, made before its integral step rounded (setup +182.1 ps,
hold +13.1 ps, 7,161 cells). ``wp_ctrl`` and ``wp_sched`` replace their
layouts of 99e4ebb and a879ccb (setup +199.1 and +75.0 ps, hold +22.0 and
+37.7 ps), made before the front-end settings were held from the read gate
edge, before FAIL was taken from the packet as it leaves and before the bank
use of a parked sector. ``wp_wenc`` replaces its layout of 06a6dc5 (setup
+174.8 ps, hold +17.6 ps, 13,252 cells), made before its sixteen-bit block
encoding and its abort clear. ``wp_ldpc_enc`` replaces its layout of
3649904 (setup +104.5 ps, hold +3.6 ps, 28,902 cells with about 6,000 hold
buffers from the 40 ps minimum input delay), made before the parity pattern
and the early block address. Its first run on this revision, without a hold
margin, missed hold at the fast corner by 3.5 ps (TNS -9.4 ps) on five
edge-table macro pins, the read address and write enable, which flops drive
straight. On the worst of them the macro's read clock arrived 9.4 ps after
the launching flop's clock, against the macro's 50 ps hold time. Setup
(+53.4 ps), routing and DRC were clean. The row is its second run, with
``HOLD_SLACK_MARGIN = 10``, which added 86 hold buffers in the repair after
the clock tree against 46 in the first run.
``wp_interp`` was laid out on revision 2ab5c4e, whose ``wp_interp`` RTL is
this revision's, in 189 minutes on a machine loaded to about 20 on eight
cores. Its detailed routing peaked at 14.8 GB. ``wp_cond`` and ``wp_wout``
have not changed since their layouts, and ``wp_agc``,
``wp_metrics`` and ``wp_release`` have not changed since c00ffa0 (only the
``fe_cfg`` input of ``wp_agc`` has grown, by 16 bits that it does not read).
``wp_ctrl``, ``wp_wout``, ``wp_ldpc_enc``, ``wp_sched`` and ``wp_wenc`` were
laid out with the repair script of Flow settings, and the cell count of
``wp_wout`` includes about 3,200 hold buffers.
``wp_acs_slice``, ``wp_frame_score`` and ``wp_sbuf_arb_slice`` are the
slices of ``wp_sova``, ``wp_frame`` and ``wp_sbuf``. The framer's check of
the backup mark and the buffer's flush input lie outside these slices, so
their layouts stand. The first run of the bank arbiter slice laid
out the bare arbiter (``wp_sbuf_arb``, revision 3ac0c0e, 2,705 cells, 5
minutes) and missed setup by 79.8 ps (TNS -740.3 ps) on combinational paths
from ``req_bank`` to ``grant``, which then had 500 ps of input and 500 ps of
output budget, although in the unit those inputs come from flops. Hold
(+21.7 ps), routing and DRC were clean. The row is its second run, with the
harness that registers the inputs. ``wp_cond``, ``wp_wout``,
``wp_agc``, ``wp_metrics`` and ``wp_release`` were laid out with the 40 ps
minimum input delay from the ideal clock edge, and every other row with the
delay of Constraints. The run times were measured with four threads on a
shared machine under load.

.. list-table:: Routed units at 1,667 ps (make pnr)
   :header-rows: 1
   :widths: 15 9 7 6 7 7 8 8 6 7 5 5 6

   * - Unit
     - Revision
     - WC WNS (ps)
     - WC TNS (ps)
     - BC hold (ps)
     - Others (ps)
     - Cells
     - Core (µm²)
     - Util
     - Power (mW)
     - DRC
     - Open
     - Run (min)
   * - ``wp_cond``
     - 68c7b78
     - 170.3
     - 0.0
     - 21.1
     - 12.6
     - 5,311
     - 1,474
     - 46.0%
     - 1.19
     - 0
     - 0
     - 16
   * - ``wp_timing_loop``
     - 332f5c7
     - 235.9
     - 0.0
     - 14.7
     - 31.8
     - 6,842
     - 2,162
     - 40.3%
     - 3.03
     - 0
     - 0
     - 8
   * - ``wp_ctrl``
     - c839398
     - 168.4
     - 0.0
     - 11.9
     - 25.6
     - 14,196
     - 4,718
     - 41.7%
     - 2.86
     - 0
     - 0
     - 19
   * - ``wp_agc``
     - c00ffa0
     - 191.1
     - 0.0
     - 17.9
     - 15.8
     - 7,129
     - 2,215
     - 41.3%
     - 2.58
     - 0
     - 0
     - 34
   * - ``wp_metrics``
     - c00ffa0
     - 75.4
     - 0.0
     - 21.5
     - 40.1
     - 12,362
     - 3,975
     - 42.0%
     - 4.88
     - 0
     - 0
     - 44
   * - ``wp_wout``
     - 35d804b
     - 54.0
     - 0.0
     - 27.4
     - 48.3
     - 15,020
     - 3,971
     - 47.1%
     - 2.66
     - 0
     - 0
     - 32
   * - ``wp_ldpc_enc``
     - 2ca6cf8
     - 53.1
     - 0.0
     - 6.1
     - 43.5
     - 23,837
     - 13,143
     - 41.2%
     - 30.70
     - 0
     - 0
     - 34
   * - ``wp_release``
     - c00ffa0
     - 35.6
     - 0.0
     - 36.3
     - 95.4
     - 32,816
     - 20,108
     - 42.2%
     - 60.50
     - 0
     - 0
     - 70
   * - ``wp_wenc``
     - e06503e
     - 219.1
     - 0.0
     - 7.5
     - 55.7
     - 23,264
     - 22,992
     - 40.9%
     - 54.50
     - 0
     - 0
     - 59
   * - ``wp_acs_slice``
     - 60bd206
     - 394.9
     - 0.0
     - 1.4
     - 2.8
     - 18,768
     - 6,491
     - 43.8%
     - 6.10
     - 0
     - 0
     - 17
   * - ``wp_frame_score``
     - 3ac0c0e
     - 82.2
     - 0.0
     - 14.6
     - 32.3
     - 27,669
     - 8,348
     - 42.0%
     - 30.40
     - 0
     - 0
     - 22
   * - ``wp_sbuf_arb_slice``
     - 60bd206
     - 44.1
     - 0.0
     - 16.3
     - 29.8
     - 2,072
     - 568
     - 40.8%
     - 0.23
     - 0
     - 0
     - 6
   * - ``wp_sched``
     - c839398
     - 50.8
     - 0.0
     - 7.7
     - 27.0
     - 33,435
     - 11,922
     - 40.7%
     - 8.13
     - 0
     - 0
     - 61
   * - ``wp_interp``
     - 2ab5c4e
     - 169.3
     - 0.0
     - 12.4
     - 29.8
     - 47,576
     - 16,880
     - 40.1%
     - 15.00
     - 0
     - 0
     - 189

Every unit in the table meets sign-off: no negative setup or hold slack at
either corner, no router violation and every net routed. The cell counts are
higher than in synthesis because of the clock tree, the reset and fanout
buffers and the hold buffers.

Clock insertion delay
~~~~~~~~~~~~~~~~~~~~~

The clock insertion delay of a unit is the time from the rising edge at its
``clk`` port to the clock pins of its flops and macros. The maximum input
delays count from the ideal edge on ``clk_io`` (see Constraints), so a
layout credits every input path with the insertion delay of its capturing
clock pin, and every output path starts that much after the edge at the
port. The table below gives the earliest and latest arrival at each corner,
measured as in the sign-off report (see Sign-off report).

Only ``wp_ldpc_enc`` has routed figures, from the sign-off report of its
layout in the results table. The routed databases of the other layouts were
not kept, so each unit was run again up to the clock tree
(``PNR_TARGET=cts``) on RTL equal to that of its layout, and
``make pnr-clock`` measured that database. These rows are therefore figures
of a second run at the clock tree stage, not of the routed trees of the
signed-off layouts. Revisions a15edfc and 2ca6cf8 hold the same RTL of every
unit in the table but ``wp_ldpc_enc``. The second run of ``wp_frame_score``
holds the correlator's score valid, one flop more than its layout. The run
time is that of the flow up to the clock tree, or of the whole flow for
``wp_ldpc_enc``, with four threads on a shared machine.

The clock tree stage times the tree with placement parasitics, which give a
later clock than the extracted parasitics of the routed layout. In
``wp_ldpc_enc`` the routing leaves the tree as it is: the routed database,
timed with placement parasitics, gives the figures of the clock tree stage
to 0.01 ps. With the extracted parasitics every figure of that unit is 46 to
68 ps earlier, which is 16% to 29% of the figure (flop clocks 60.6 to
64.0 ps earlier at the slow corner and 54.4 to 59.8 ps at the fast corner).
How much the clock tree stage overstates the tree of the other units was not
measured.

.. list-table:: Clock insertion delay from the clk port (ps)
   :header-rows: 1
   :widths: 16 9 9 7 11 11 6 11 11 6

   * - Unit
     - Stage
     - Revision
     - Flops
     - WC flops
     - BC flops
     - Macro clock pins
     - WC macros
     - BC macros
     - Run (min)
   * - ``wp_sbuf_arb_slice``
     - Clock tree
     - a15edfc
     - 59
     - 74.8 to 82.6
     - 41.0 to 45.8
     - 0
     - None
     - None
     - 1.5
   * - ``wp_timing_loop``
     - Clock tree
     - a15edfc
     - 412
     - 122.0 to 146.5
     - 72.2 to 93.1
     - 0
     - None
     - None
     - 2.4
   * - ``wp_cond``
     - Clock tree
     - a15edfc
     - 392
     - 139.7 to 165.0
     - 75.3 to 94.5
     - 0
     - None
     - None
     - 2.6
   * - ``wp_acs_slice``
     - Clock tree
     - a15edfc
     - 3,012
     - 208.6 to 248.7
     - 133.7 to 166.7
     - 0
     - None
     - None
     - 5.8
   * - ``wp_ctrl``
     - Clock tree
     - a15edfc
     - 2,320
     - 187.9 to 214.9
     - 118.3 to 139.2
     - 0
     - None
     - None
     - 5.0
   * - ``wp_frame_score``
     - Clock tree
     - a15edfc
     - 783
     - 137.8 to 187.0
     - 85.8 to 129.3
     - 0
     - None
     - None
     - 7.5
   * - ``wp_agc``
     - Clock tree
     - 2ca6cf8
     - 453
     - 130.0 to 158.2
     - 78.2 to 102.0
     - 0
     - None
     - None
     - 2.3
   * - ``wp_wout``
     - Clock tree
     - 2ca6cf8
     - 1,857
     - 184.7 to 218.7
     - 113.4 to 139.9
     - 0
     - None
     - None
     - 3.7
   * - ``wp_metrics``
     - Clock tree
     - 2ca6cf8
     - 1,325
     - 167.6 to 203.2
     - 101.9 to 129.9
     - 0
     - None
     - None
     - 3.8
   * - ``wp_wenc``
     - Clock tree
     - 2ca6cf8
     - 2,079
     - 265.1 to 337.5
     - 174.9 to 236.5
     - 28
     - 254.2 to 320.8
     - 178.8 to 242.9
     - 13.5
   * - ``wp_sched``
     - Clock tree
     - 2ca6cf8
     - 5,664
     - 282.8 to 325.1
     - 189.1 to 223.4
     - 0
     - None
     - None
     - 11.2
   * - ``wp_release``
     - Clock tree
     - 2ca6cf8
     - 3,865
     - 363.2 to 425.5
     - 246.8 to 296.7
     - 32
     - 317.3 to 398.2
     - 222.7 to 304.8
     - 8.6
   * - ``wp_interp``
     - Clock tree
     - 2ca6cf8
     - 5,310
     - 322.1 to 364.7
     - 220.6 to 254.9
     - 0
     - None
     - None
     - 10.7
   * - ``wp_ldpc_enc``
     - Clock tree
     - 2ca6cf8
     - 2,799
     - 295.2 to 345.7
     - 191.9 to 230.7
     - 16
     - 285.3 to 335.9
     - 184.0 to 230.7
     - 34
   * - ``wp_ldpc_enc``
     - Routed
     - 2ca6cf8
     - 2,799
     - 234.6 to 281.7
     - 137.5 to 170.9
     - 16
     - 239.6 to 268.1
     - 137.4 to 163.8
     - 34

Units not laid out
~~~~~~~~~~~~~~~~~~

.. list-table:: Units and slices without a layout on this revision
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Reason
   * - ``wp_det`` (array logic)
     - Queued behind the units above, one layout at a time, and not reached
       when this revision was recorded. Its RTL has changed since its last
       synthesis in the flow.
   * - ``wp_ldpc_read``, ``wp_eq_fdts``
     - The slices of ``wp_ldpc_dec`` and ``wp_eq`` have configurations but
       were not run, for the same reason. None of the five
       large units is laid out whole.

Gate-level simulation
---------------------

``make gate-sim`` simulates the routed netlist (``6_final.v``) of each unit
in ``GATE_UNITS`` (by default those of ``PNR_UNITS``) in Icarus Verilog from
unknown initial values, and the unit's RTL on the same stimulus. The netlist
runs with the ASAP7 RVT cell models and ``empty.v`` from the flow's platform
folder and with the macro models in ``syn/models/asap7_macros.v``, which the
RTL run uses too. The flop outputs of the cell models are delayed by 10 ps in
a copy under ``build/gate_sim/models``, because the netlist's clock tree has
no delay in simulation and a flop on a short clock branch would otherwise
race the data into a flop on a long one.

``syn/pnr/gate_sim.py`` writes one bench per unit from the netlist's port
list. It holds reset for 16 cycles and then drives every input with random
values from a fixed seed (``GATE_SEED``, 1) for 3,000 cycles
(``GATE_CYCLES``). The inputs are drawn in the order of their names, so a
routed netlist and a synthesized one with their ports in another order get
the same stimulus. Settings inputs (names with ``cfg``, ``bind``, ``tune``,
``_sel`` or ``bank``) are held, and flush, abort, snapshot, gate and release
inputs change in about one cycle of 32. The run is split into four phases
(``GATE_PHASES``), and each later phase begins with another 16 cycles of
reset and a new draw of the settings. Before the first reset ends, the bench
opens every table bank and writes each of its entries with random data,
because a bank holds unknown data after power-up and must be loaded before a
zone names it (Register map, Tables). Every output is traced at the falling
edge of each cycle outside reset.

The write buffers of ``wp_wenc`` hold unknown data until an entry is
written, and random reads would return it. The bench therefore drives the
buffer ports of ``wp_wenc`` from models of the LDPC encoder and the output
stage, which follow the start, busy, done and release handshakes of the two
stages. Between its start and its done the encoder model writes the sector's
parity blocks (NB - MB to NB - 1) and reads only blocks that the intake or
it has written. Between its start and its release the output model reads
blocks 0 to NB - 1. Both models read the unit's outputs at the clock edge and
answer from the next falling edge. The same bench draws the write settings
with MB from 3 to 8 and NB from MB + 1 to 96 (Register map), gives a flush
as a single cycle (Interface specification, Flush and reset) in about one
cycle of 1,024, and drains a sector in about one cycle of 256, so that most
sectors reach both stages. In the run of the synthesized netlist six sectors
were encoded and five were read out.

A unit passes when every traced output of the netlist is known in every cycle
after reset and equals the RTL's. The only exception is a data output that
the specification leaves undefined while its valid is low. The script lists
each such port, with its valid and the reason, in one table
(``QUALIFIED``), and it passes unknown bits of the port only in cycles where
the valid is known and low. The valid must be known in every cycle, and the
port must equal the RTL's in every cycle, valid or not. The table holds one
port, ``m_score`` of ``wp_frame_score`` with ``m_valid`` (Equalizer and
framing, Mark correlator), because the correlator's data pipeline has no
reset and the framer reads a score only with its valid.

The bench also reads every flop of the netlist. It lists the flops that
reset leaves unknown, and it fails the unit when a flop that was known after
reset turns unknown later, because that means a control decision read a flop
without reset. The target exits non-zero
when a unit fails or has no routed netlist, and it prints a pass and fail
count.

The RTL run takes the settings of the unit's flow configuration. A slice
with top parameters is instantiated with the same parameters, and a slice
from ``syn/acs`` is built with its harness source. ``wp_det`` has no RTL with
ports at its engine pins, so its RTL run uses Yosys's elaboration of the same
sources with ``syn/pnr/wp_det/engines.tcl`` applied, written out before any
optimization (``elaborated.v`` in the run folder).

The random stimulus does not reach every gate. In a copy of the routed
``wp_agc`` netlist, an output buffer changed to an inverter failed the run in
the first cycle. One XOR of the gain arithmetic changed to an XNOR passed
3,000 cycles with a single draw of the settings, which is why the run now has
four phases, and with them it fails. The run shows that reset leaves every
output known and that the netlist matches the RTL on this stimulus. It is not
an equivalence check.

``make gate-sim-synth`` runs the same check on the netlist of the flow's
synthesis step (``1_2_yosys.v``), which ``make pnr-synth`` writes under
``build/pnr_synth`` without laying the unit out. Where that folder has no
netlist of the unit, the target takes the one of the layout run under
``build/pnr``, which exists from the first minutes of a layout. That netlist has no clock
tree, reset tree or hold buffers, so it is a weaker check, but it reaches
units that have no layout.

.. list-table:: Gate-level runs from unknown values, 3,000 cycles (make gate-sim, make gate-sim-synth)
   :header-rows: 1
   :widths: 16 12 8 14 50

   * - Unit
     - Netlist
     - Result
     - Flops unknown after reset
     - Registers without reset that a control decision reads, and what guards them
   * - ``wp_agc``
     - Routed, c00ffa0
     - Pass
     - 0 of 453
     - None
   * - ``wp_metrics``
     - Routed, c00ffa0
     - Pass
     - 85 of 1,325
     - ``prev_erase_reg``, read only with ``prev_valid_reg``, which is reset
       and set by the gated beat that loads it. ``term_reg`` and the
       ``y_last`` and ``z_last`` registers of the first lane hold data only.
   * - ``wp_cond``
     - Routed
     - Pass
     - 0 of 392
     - None
   * - ``wp_timing_loop``
     - Routed, 332f5c7
     - Pass
     - 0 of 412
     - None
   * - ``wp_wout``
     - Routed
     - Pass
     - 672 of 1,857
     - The rate FIFO's storage (``u_phy.mem``), whose tag, first and last
       fields are read behind ``count_reg``
   * - ``wp_sched``
     - Routed, c839398
     - Pass
     - 4,321 of 5,664
     - Queue entries (``e_count``, ``e_ended``, ``e_flushed``) behind
       ``e_run`` and the queue count, the front-end queue's ``fq_ignore`` and
       ``fq_run`` behind its count, the slot budget behind the slot state and
       the ``fin_*`` fields behind ``fin_valid``, ``pend_entry_reg`` behind
       ``pend_valid_reg``, the store's ``rel_busy_store`` behind
       ``rel_busy_reg`` and ``store_fmt`` behind ``store_busy``
   * - ``wp_release``
     - Synthesized
     - Pass
     - 980 of 3,865
     - The inverse codebook flags (``inv_valid_reg``), which are table state
       cleared by OPEN, and the output FIFO's fields behind its count
   * - ``wp_wenc``
     - Routed, e06503e
     - Pass
     - 143 of 2,079
     - The codebook RAMs' read rows (``rrow_reg``) and the intake's read
       words of the low-entry copy (``low_word_reg``), which hold data only
       and are loaded before they are used
   * - ``wp_wenc``
     - Synthesized, b3fee53
     - Pass
     - 2 of 1,067
     - None. The two flops are the codebook RAM's read row
       (``rrow_reg``), which selects read data only and is loaded by the
       first read
   * - ``wp_wenc``
     - Routed, 06a6dc5, earlier bench
     - Fail
     - 2 of 1,067
     - None. The data outputs ``out_rd_data`` and ``enc_buf_rdata`` were
       unknown in 356 cycles from cycle 2,645, and unknown in the RTL run in
       the same cycles, because the random stimulus of the earlier bench read
       buffer entries that it never wrote. No known value differed from the
       RTL, and every control output was known
   * - ``wp_ldpc_enc``
     - Routed, 2ca6cf8
     - Pass
     - 3 of 2,799
     - The edge table's read row (``u_edges.g_macro.rrow_reg``), which
       selects read data only and is loaded by the first read
   * - ``wp_ctrl``
     - Routed, c839398
     - Pass
     - 0 of 2,320
     - None
   * - ``wp_interp``
     - Routed, 2ab5c4e
     - Pass
     - 44 of 5,310
     - The same registers as in the synthesized run below
   * - ``wp_interp``
     - Synthesized, 2ab5c4e
     - Pass
     - 44 of 5,310
     - The zero-phase start's ``ref_angle_reg``, ``a_angle_reg``,
       ``phase_reg`` and ``jump_phase_reg``, read only while ``jump_valid`` is
       set, by which time the gated run has loaded them
   * - ``wp_frame_score``
     - Synthesized, b3fee53
     - Pass
     - 172 of 783
     - None. The unknown flops are the data registers ``b_half_reg`` and
       ``c_score_reg`` (``m_score``), read only behind the reset valid
       chain. ``m_score`` is unknown in cycles 1 to 4 after reset, in the RTL
       run as well, while ``m_valid`` is low
   * - ``wp_frame_score``
     - Routed, 3ac0c0e, earlier bench
     - Fail
     - 172 of 782
     - None. The data output ``m_score`` was unknown in cycles 1 and 2 after
       reset, in the RTL run as well, because the correlator's data pipeline
       has no reset and the slice had no valid output then. It was known from
       cycle 3 on and never differed from the RTL
   * - ``wp_sbuf_arb_slice``
     - Routed, 60bd206
     - Pass
     - 0 of 59
     - None
   * - ``wp_acs_slice``
     - Routed, 60bd206
     - Pass
     - 0 of 3,012
     - None
   * - ``wp_det``
     - Synthesized
     - Pass
     - 1,084 of 4,123
     - The job table's binding records (``u_jobs.job_bind_reg``), read only
       for accepted entries
   * - ``wp_ldpc_read``
     - Synthesized, d8ff83f
     - Fail
     - 914 of 2,968
     - The row parities (``parity_reg``), which the stop rule reads only
       with ``m_ho_valid``, after the first edge of the layer has loaded
       them. The check-node accumulators, the zero marks and the sign
       memory's read row hold data only. The run fails on data outputs that
       differ from the RTL run in unknown bits only (see below)

The routed netlists of ``wp_agc`` and ``wp_metrics`` come from the layout run
of revision c00ffa0, whose RTL of the two units equals this revision's except
that the ``fe_cfg`` input of ``wp_agc`` has since grown from 272 to 288 bits,
which the unit does not read. They were run with the bench as it was then
(without the table load). The synthesized ``wp_wenc`` and
``wp_frame_score`` (revision b3fee53) and the synthesized ``wp_interp`` (the
synthesis step of the layout run of revision 2ab5c4e, whose RTL of the unit
is this revision's) were run with this revision's bench. The other rows were
run with the earlier bench, which drew the inputs in the netlist's port order
and drove the buffer ports of ``wp_wenc`` at random, except the routed
``wp_timing_loop``, ``wp_ctrl``, ``wp_sched``, ``wp_wenc`` and
``wp_ldpc_enc`` of this revision's layouts, which were run with this
revision's bench. The
synthesized ``wp_wenc`` of revision b3fee53 predates its sixteen-bit block
encoding. The new rows were run with ``make pnr-synth`` and ``make
gate-sim-synth`` with ``PNR_UNITS`` and ``GATE_UNITS`` naming ``wp_wenc`` and
``wp_frame_score``, and with ``make gate-sim-synth GATE_UNITS=wp_interp`` with
``PNR_BUILD`` naming the build folder of the layout run. With the same bench
the synthesized netlists of ``wp_cond``, ``wp_timing_loop``, ``wp_agc``,
``wp_ctrl``, ``wp_wout``, ``wp_ldpc_enc``, ``wp_metrics``, ``wp_release``
and ``wp_sched`` of revision bc4c4b4 pass as well, with the same counts of flops unknown after
reset as in the table except ``wp_sched`` (4,051 of 5,664, against 4,322 in
its routed run), and are not listed in it. In the ``wp_wout`` run its
672 rate FIFO flops stay unknown to the end, so that run never writes the
FIFO.
Every control output
of every unit in the table is known from the first cycle after reset, and
every known value equals the RTL's. The two routed runs that fail were of the
earlier bench and RTL. The routed ``wp_wenc`` of this revision's layout
passes with this revision's bench. The routed ``wp_frame_score`` was not
kept, so its fix has been run on its synthesized netlist only.

The slice ``wp_ldpc_read`` was run with ``make pnr-synth`` and ``make
gate-sim-synth`` naming it, on revision d8ff83f (28,663 cells in the flow's
synthesis). Its control outputs (the valids, ``m_ho_last_pos`` and
``m_ho_iter_last``) are known in every cycle after reset, no known value
differs from the RTL and no reset flop turns unknown. The run fails all the
same, because the RTL run leaves the data outputs unknown in 2,960 of the
3,000 cycles. The random shifts select the steps of 128 and 256 lanes, which
the slice leaves undefined (Slices of the large units), and the netlist
gives those steps values, so the two runs differ in unknown bits in almost
every cycle. In a copy of the generated bench with every shift drawn below
128, the RTL run has unknown outputs in 11 cycles and the two traces differ
in 12 cycles, in unknown bits only. In the netlist run a data output is
unknown in 12 cycles, 3 of them with its valid set (``m_ho_message`` in
cycle 7, ``m_wb_data`` in cycles 1,078 and 1,080). The RTL run of the copied
bench leaves ``m_wb_data`` unknown in the same two cycles.
``m_ho_parity_odd`` and ``m_sweep_unsatisfied`` are unknown in the first six
cycles after reset while their valids are low, because the row parities and
zero marks have no reset.

Four units needed RTL changes to pass, all of them resets of small registers
and none of a storage array, and the mark correlator gained a valid:

* ``wp_sched``: the output-stage registers (job, decode, cancel, release
  offer, metrics, ``res_slot``) are reset, ``held_seq_reg`` loads the head's
  sequence number only while the head is held, and a zero-payload packet
  carries store 0.
* ``wp_wenc``: the buffer read data is masked until the buffer's first read
  after reset (two flops).
* ``wp_interp``: the zero-phase start's drift register is reset (12 flops),
  which keeps ``ip_zps_freq`` known from reset.
* ``wp_frame_score``: the correlator has an ``m_valid`` output (one reset
  flop), three cycles after ``s_valid``, and the framer loads each mark's
  previous scores with it, so the scores are qualified by a valid at the
  slice's ports (Equalizer and framing, Mark correlator). The 88 score flops
  are not reset, because the framer never reads a score without its valid.
  The bound checker of ``wp_frame`` asserts that both valids equal the
  stage-4 beat. ``tb_timing`` (25 tests) and the CI selection of ``tb_top``
  (30 tests), with ``sync_marks`` and ``recovery_traffic``, pass bit-exact on
  revision b3fee53.
* ``wp_det``: every job-table field but the binding record, the descriptor
  outputs, ``cancel_slot_reg``, ``done_slot_reg`` and the engine bookkeeping
  (engine job and window, seam and carry state) are reset. The netlist read
  the fields of free entries and idle engines in the pick, report and routing
  logic, where the RTL's conditions hide them. The unit grew from 41,998 to
  43,661 cells in the flow's synthesis, and its worst slack at the
  floorplan step (ideal clock) fell from 417.0 to 367.6 ps.

``wp_release`` has a layout of revision c00ffa0 but its routed netlist was
not kept, so it was run from its synthesized netlist only. The routed netlist
of ``wp_sched`` (revision c00ffa0) was not kept either, and the units laid out
after this table was recorded have no gate-level run.

Gate-level top-level test
-------------------------

``make gate-top`` builds the top-level testbench ``tb_top`` with the units
named in ``GATE_TOP_UNITS`` (by default ``wp_agc``, ``wp_cond`` and
``wp_timing_loop``) replaced by their netlists from the OpenROAD flow, and
runs the top-level tests named in ``GATE_TOP_TEST`` (by default
``clean_2g2_512``, or a list separated by commas) with all their checks.
The bench, the model and every other unit are unchanged. By default the
netlist is the one of the flow's synthesis step (``1_2_yosys.v``), which
``make pnr-synth`` writes under ``build/pnr_synth``. Set
``GATE_TOP_STAGE=final`` to take the routed netlist (``6_final.v``) of
``make pnr``, and ``PNR_BUILD`` to read the netlists from another build
folder.

``GATE_TOP_STAGE=unit`` takes the netlists of ``make synth`` instead
(``build/synth/<unit>/<unit>.v``), which are the netlists timed in the unit
results above. The stage is there for ``wp_eq``, ``wp_frame``, ``wp_sbuf``,
``wp_ldpc_dec``, ``wp_det`` and ``wp_sova``, because these units have no
flow configuration of their own, only slices. The stage checks
neither a flow configuration nor its parameters, since ``make synth``
synthesizes every unit with its default parameters.

.. code-block:: sh

   make pnr-synth PNR_UNITS="wp_agc wp_cond wp_timing_loop"
   make gate-top JOBS=2
   make gate-top GATE_TOP_UNITS="wp_cond wp_timing_loop" GATE_TOP_STAGE=final
   make gate-top GATE_TOP_TEST=clean_2g2_512,write_encode_time \
     GATE_TOP_UNITS="wp_sched wp_release wp_metrics wp_agc wp_cond wp_timing_loop wp_ctrl wp_wout wp_wenc wp_ldpc_enc"
   make synth SYNTH_UNITS="wp_det wp_sova"
   make gate-top GATE_TOP_STAGE=unit GATE_TOP_UNITS="wp_det wp_sova" JOBS=3
   make gate-top GATE_TOP_STAGE=unit GATE_TOP_UNITS=wp_frame \
     GATE_TOP_TEST=clean_2g2_512,noisy_512 JOBS=3

``syn/pnr/gate_top.py`` first checks that each netlist stands for the unit
that ``rtl/wp_top.v`` instantiates. The unit's flow configuration must set no
top parameters and no black boxes, because ``wp_top`` instantiates every unit
with its default parameters. The netlist must define the unit's module alone,
and its ports must equal the RTL's in name, direction and width, as Yosys
reads them from the netlist and from the RTL through ``read_slang``. The
script then takes the bench's file list, removes the file of each replaced
unit and adds the netlists, written as described under Cell models, and the
macro models in ``syn/models/asap7_macros.v``. The RTL files of a unit's
submodules stay in the list, but nothing instantiates them.

Cell models
~~~~~~~~~~~

By default (``GATE_TOP_CELLS=liberty``) each netlist is rewritten from the
cell functions of the Liberty files before Verilator sees it. Yosys reads the
five RVT slow-corner cell libraries with ``read_liberty -ignore_miss_func``,
which turns every cell into a module of AND, OR and NOT gates and every flop
into a rising-edge register loaded from its ``next_state``. It then reads the
netlist, flattens it, removes the gates and nets that drive nothing
(``opt_clean -purge``), gives the internal nets short names and writes one
plain Verilog module, ``build/gate_top/<unit>_flat.v``. No other pass runs,
so the logic is that of the netlist's cells, gate for gate. The RAM macros
are read as black boxes and stay instances of their simulation models.

The script checks the result and fails the target when one of these holds:

* Yosys finds an undriven or multiply driven net (``check -assert``) or a
  cell that is not defined. The Liberty files give the clock-gating cells no
  function, so those cells are not defined.
* The flat module holds a cell other than an AND, OR, NOT or XOR gate, a
  rising-edge flop or a RAM macro.
* A flop is clocked by anything other than the unit's ``clk`` port.

Every flop is written as ``always @(posedge clk) q <= d`` on the port net
that also clocks the RTL, so Verilator orders netlist and RTL flops on one
edge as it orders RTL flops, and the flop-output delay of the UDP models
below is not needed. Verilator is two-state. Every netlist flop, like every
RTL register, starts from a random value (``--x-initial unique``,
``+verilator+rand+reset+2``, seed 1), and a flop without reset holds a random
value until it is loaded. Unknown values are therefore not propagated in this
test. ``make gate-sim`` runs the netlists from unknown values in Icarus
Verilog for that.

Yosys needs more than 4 GB to read a netlist of the size of ``wp_ldpc_dec``
(460,276 cells, 195 MB of Verilog). For such a unit, set
``GATE_TOP_FLATTEN=stream``. The script then reads the netlist line by line
and writes each cell as one ``assign`` of its Liberty output function, with
the connected nets in place of the pins, and each flop as a rising-edge
register loaded from the ``next_state`` of its ``ff`` group. The RAM macros
stay instances, and escaped net names are given short ones. Only the net
names are held in memory, so ``wp_ldpc_dec`` is rewritten in under 30 s with
0.3 GB, and the proof of its cell types below takes a few seconds. The ports
are read from the netlist's declarations instead of from Yosys. The target
fails when one of these holds:

* A cell has no Liberty file entry, or an output that the script cannot
  translate.
* A sequential cell is not a plain flop (its ``ff`` group holds more than a
  clock and a next state, or the cell has a latch or a clock-gating group), or
  its clock pin is not on ``clk``.
* A net has two drivers, or a net that is read is driven by no cell, macro
  output, ``assign`` or input port.
* The rewrite of the cell types differs from the Yosys flattening. The
  script writes a netlist with one cell of every type that the unit uses,
  flattens it both ways and has Yosys prove the two equal from equal flop
  states (``sat -tempinduct``). In a trial with one AND of the ``AO21x1``
  function changed to an OR, the proof failed.

The stream rewrite holds the same logic as the Yosys flattening, written per
cell instead of per gate, so Verilator reads one assignment per cell (397,057
for ``wp_ldpc_dec``) instead of one per AND, OR and NOT gate, and fewer nets.

A flat module is compiled with the rest of the bench at ``-O2`` by default.
On a 1 MB file that Verilator wrote for a generated gate netlist, GCC took
34 s of processor time at ``-O2``, 13 s at ``-O1`` and 2 s at ``-O0``, and
Verilator writes 184 files for the class of ``wp_ldpc_dec``. Set
``GATE_TOP_NETLIST_OPT=-O0`` (or ``-O1``) to keep each flat module in a
class of its own (a ``no_inline`` line in ``build/gate_top/netlist_class.vlt``)
and to compile only that class at the level given, through the make fragment
``build/gate_top/netlist_class.mk`` that the bench's make reads through
``MAKEFILES``. Those files include the Verilator
headers as text, because the precompiled header is built at ``-O2``. The
target fails when no object of the class is built. The level changes the
speed of the simulation, not what it computes.

When the flat module of a unit exists and was written from the same netlist
by the same Yosys script, the Yosys flattening reuses it.

``GATE_TOP_CELLS=udp`` takes the platform's cell models instead, with the
``verilog/stdcell`` RVT files and ``empty.v`` from the platform folder and
the flop-output delay described below. Verilator evaluates their UDP tables,
which it builds slowly for a large netlist (see Large units). The rows of
the first results table below were run with these models.

Detector array and engines
~~~~~~~~~~~~~~~~~~~~~~~~~~

Unit synthesis reads the engines of ``wp_det`` as black boxes and turns
their pins into ports of the array (``g_engine[3].u_sova.s_bind``), so the
array netlist is not the unit. With ``GATE_TOP_STAGE=unit`` the script
checks every such port against the port of the same name in the ``wp_sova``
RTL, with the opposite direction and the same width, and requires every pin
of each engine. The ports that remain must equal the ``wp_det`` RTL ports.
The netlist is then written under the name ``wp_det_array``, and a wrapper
named ``wp_det`` with the RTL ports instantiates it and eight ``wp_sova``
engines, each pin joined to its port of the array. Both files are in the
build folder (``wp_det_array.v`` and ``wp_det_wrapper.v``). With the Liberty
models the array netlist is flattened first, and the flat module is the one
renamed.

The engines are the RTL engine library of the bench unless ``wp_sova`` is
named too. Then the ``make synth`` netlist of ``wp_sova`` is verilated once
into the engine library (``ENGINE_SOURCES``) with the cell and macro models,
and the eight engines share its code, as they share the RTL engine's. The
library is built with ``--no-timing``, so with the UDP models the 10 ps
flop-output delay described below is dropped inside it. All its flops sit on one ideal clock,
and the library wrapper samples the engine outputs at the clock edge as it
does for the RTL engine, so no race between RTL and netlist flops can occur
at the engine pins. ``wp_sova_chk`` reads engine internals and is left out
with a netlist engine.

A bound checker that reads signals inside a replaced unit cannot bind into
its netlist. Such a bind is left out of a copy of its bench file in
``build/gate_top/bench``, and the run prints one line for each bind left out
and each bind kept. A bind into a replaced unit is kept when it reads the
unit's ports only, and a bind into a module that exists only inside replaced
units is left out. A kept checker is left out as well when it calls a DPI
function of the same C file as a checker that is left out, because that file
can hold a store that only the left-out checker fills.
``wp_mtr_bound_chk`` reads only the ``wp_det`` ports, but its decision check
reads the engine decisions that ``wp_sova_chk`` stores in
``dv/assert/wp_det_path.c``, so it is left out with a netlist engine and kept
with RTL engines.

.. list-table:: Bound checkers in the gate-level build
   :header-rows: 1
   :widths: 22 30 48

   * - Replaced unit
     - Bind
     - Outcome
   * - ``wp_sched``
     - ``wp_sched_chk``
     - Left out (queue, slot and store registers)
   * - ``wp_release``
     - ``wp_release_chk``
     - Left out (output credit and beat registers)
   * - ``wp_release``
     - ``tb_rel_mon``
     - Kept, reads the release handshake ports
   * - ``wp_ctrl``
     - ``wp_ctrl_chk``
     - Left out (bank use, command and interrupt registers)
   * - ``wp_agc``
     - ``wp_agc_chk``
     - Left out (``gain_reg``)
   * - ``wp_cond``
     - ``wp_cond_chk``
     - Kept, ports only
   * - ``wp_timing_loop``
     - ``wp_timing_loop_chk``
     - Kept, ports only
   * - ``wp_wenc``
     - ``wp_wenc_chk``
     - Left out (buffer allocation and state)
   * - ``wp_ldpc_enc``
     - ``wp_ldpc_enc_chk``
     - Left out (code size registers, layer sum accesses)
   * - ``wp_ldpc_enc``
     - ``wp_ldpc_mask_chk``
     - Left out (parity pattern index and mask)
   * - ``wp_wout``
     - ``wp_wout_chk`` (bound into ``wp_wout_phy``)
     - Left out, ``wp_wout_phy`` exists only inside ``wp_wout``
   * - ``wp_metrics``
     - None
     -
   * - ``wp_interp``
     - ``wp_interp_chk``
     - Left out (``u_main.lane_valid_reg``, ``step_reg_nco``)
   * - ``wp_det``
     - ``wp_det_chk``, ``wp_det_jobs_chk``
     - Left out (``eng_start_reg``, ``u_jobs.cancel_pending_reg`` and other registers)
   * - ``wp_det``
     - ``wp_mtr_bound_chk``
     - Kept with RTL engines (ports only), left out with netlist engines
       (decision store of ``wp_sova_chk``)
   * - ``wp_sova``
     - ``wp_sova_chk``
     - Left out (``pm_out_bit``, ``u_out.out_pos_reg`` and other engine internals)

The bench is built by the project's own bench rule, with the same Verilator
options (``--x-initial unique``, random initial values from seed 1) and two
more warnings turned off. The UDP cell models have ``specify`` blocks, which
Verilator ignores, and a ```timescale`` that the rest of the design does not
have. Verilator 5.052 evaluates the UDP tables of those models, the flops of
the SEQ library included. The target fails when a netlist is missing or fails a
check above, when the build fails or warns of a missing pin or a duplicate
module, or when the run does not end with a pass line for every test named
and no failure. Note that the bench is verilated with ``-Wno-lint``, which
turns off the missing-pin warning (``PINMISSING``), so that part of the
check cannot fail. A netlist instance has every pin connected because its
ports equal the RTL's, which the port check above compares.

With ``GATE_TOP_CELLS=udp`` the flop outputs of the SEQ models are delayed by
10 ps in a copy under ``build/gate_top/models``, as in ``make gate-sim``. Without the delay,
Verilator can update a netlist flop before an RTL flop on the same clock edge
has sampled it. In a build with all ten units below and the models
unchanged, ``wp_eq_chk`` reported ``a_valid_latency`` failures, although
``wp_eq`` is RTL and its valid pipeline is a plain delay of ``ag_valid``, and
the front end left the model 38 cycles after each read gate. Two RTL flops
that sample one net at one edge can only disagree through such a race. With
the delay, the three front-end units pass the same test.

Results
~~~~~~~

Every run below used ``JOBS=2`` on the netlists that ``make pnr-synth`` wrote
from revision 68c7b78, with the bench of that revision, except where the
netlist column names another revision, or on the routed
netlists of ``make pnr`` where the netlist column says so (a layout run
whose RTL of the two units equals that of 68c7b78), with the test ``clean_2g2_512`` (two clean 512-byte sectors at
2.2 Gb/s, read, decoded and released, with the model comparing the front-end
stages, the data and the status) and, where named, the write test
``write_encode_time`` (the encoding time of two 4 KiB sectors, one with its
parity spread and one with its parity at the end). Build and run times were measured on a shared machine under heavy
load. These runs used the UDP cell models (now ``GATE_TOP_CELLS=udp``).

.. list-table:: Top-level tests on unit netlists (make gate-top)
   :header-rows: 1
   :widths: 34 11 17 10 14 14

   * - Replaced units
     - Netlist
     - Tests
     - Result
     - Build (min)
     - Run (s)
   * - ``wp_agc``, ``wp_cond``, ``wp_timing_loop``
     - Synthesized
     - ``clean_2g2_512``
     - Pass, 119 checks
     - 10
     - 14
   * - ``wp_cond``, ``wp_timing_loop``
     - Routed
     - ``clean_2g2_512``
     - Pass, 119 checks
     - 11
     - 14
   * - ``wp_sched``, ``wp_release``, ``wp_ctrl``
     - Synthesized, no delay
     - ``clean_2g2_512``
     - Pass, 119 checks
     - 21
     - 60
   * - ``wp_metrics``
     - Synthesized, no delay
     - ``clean_2g2_512``
     - Pass, 119 checks
     - 12
     - 4
   * - ``wp_sched``, ``wp_release``, ``wp_metrics``, ``wp_agc``,
       ``wp_cond``, ``wp_timing_loop``, ``wp_ctrl``, ``wp_wout``,
       ``wp_wenc``, ``wp_ldpc_enc``
     - Synthesized
     - ``clean_2g2_512``, ``write_encode_time``
     - Pass, 119 and 370 checks
     - 43
     - 1,385
   * - ``wp_sched``, ``wp_release``, ``wp_metrics``, ``wp_agc``,
       ``wp_cond``, ``wp_timing_loop``, ``wp_ctrl``, ``wp_wout``,
       ``wp_wenc``, ``wp_ldpc_enc``, ``wp_interp``
     - Synthesized, a879ccb
     - ``clean_2g2_512``, ``write_encode_time``, ``noisy_512``
     - Pass, 119, 370 and 212 checks
     - 60
     - 2,739
   * - ``wp_timing_loop``
     - Routed, 332f5c7
     - ``clean_2g2_512``, ``noisy_512``
     - Pass, 119 and 162 checks
     - 11
     - 10
   * - ``wp_timing_loop``, ``wp_ctrl``, ``wp_sched``
     - Routed, 332f5c7 and c839398
     - ``clean_2g2_512``, ``noisy_512``, ``write_encode_time``,
       ``read_zone_wgate_edge``
     - Pass, 119, 162, 370 and 852 checks
     - 16
     - 40
   * - ``wp_wenc``
     - Routed, e06503e
     - ``write_encode_time``, ``write_early_while_encoding``,
       ``write_short_packet_prefill``, ``clean_2g2_512``
     - Pass, 370, 1,106, 631 and 71 checks
     - 10
     - 38
   * - ``wp_ldpc_enc``
     - Routed, 2ca6cf8
     - ``write_encode_time``, ``write_readback_512``, ``clean_2g2_512``
     - Pass, 372, 144 and 71 checks
     - 13
     - 16

The routed ``wp_ldpc_enc`` was run with the Liberty cell models
(``GATE_TOP_CELLS=liberty``, the default), ``GATE_TOP_STAGE=final`` and
``JOBS=2``, with ``wp_ldpc_enc_chk`` and ``wp_ldpc_mask_chk`` left out,
because they read nets inside the encoder. Its row was
run on the bench whose syndrome check takes the parity pattern off the
written codeword. On the bench before that check, both write tests failed
the syndrome check alone (2 of 370 and 3 of 141 checks, with 1,507 and 741
unsatisfied rows), and so did the RTL bench with the same tests, while every
comparison with the model passed. The synthesized netlist of the same layout
run gave the same counts on that bench.

With all ten units replaced, ``write_encode_time`` measured 377 cycles from
TLAST to ``wphy_valid`` for both sectors, as the RTL does, and so it did with
the eleven units of the row of revision a879ccb, whose netlists predate this
revision's changes to ``wp_ctrl``, ``wp_sched`` and ``wp_wenc``. The last rows
hold the routed netlists of this revision's layouts, whose RTL is this
revision's, on this revision's bench. In that build ``wp_interp_chk``
is left out (it reads ``u_main.lane_valid_reg`` and ``step_reg_nco``), and
the front-end stage comparison of ``tb_top_mon`` still checks the
``wp_interp`` outputs against the model. The earlier build
of the same ten units without the flop-output delay failed
``clean_2g2_512`` as described above.

The bench binaries of the first two builds also ran the CI tests
``noisy_512``, ``metrics_frontend`` and ``sync_statistic`` with the same
arguments as the target, and passed all three (212, 353 and 635 checks).

A planted fault shows that the test reads the netlist. In a copy of the
synthesized ``wp_release`` netlist, the flop of ``m_axis_tdata`` bit 5 was
changed to the inverting flop (``DFFHQNx1`` driving the port from ``QN``).
``clean_2g2_512`` then failed on both packets, with all 64 beats differing
from the written data and from the model. That run, and the rows marked
"no delay", used the cell models before the flop-output delay was added.

Large units
~~~~~~~~~~~

The large units were run with the netlists of ``make synth``
(``GATE_TOP_STAGE=unit``) and the Liberty cell models, one large unit per
build and every other unit RTL, with the tests ``clean_2g2_512`` and
``noisy_512`` and ``JOBS=3``, on three cores of a shared machine at a load
of about 6 to 8 on eight cores. The bench and the RTL are those of revision
409f109. The ``wp_frame`` and ``wp_det`` netlists were synthesized from
409f109, and the ``wp_eq`` netlist from 2ab5c4e, whose ``wp_eq`` RTL is that
of 409f109. The rows of ``wp_sbuf`` and ``wp_det`` with ``wp_sova`` were
run on the bench and the RTL of revision 4ca5dbf, with netlists synthesized
from it, at a load of about 10 to 30.
Its ``wp_det`` RTL is that of 409f109 and its ``wp_sova`` RTL that of
2ab5c4e, and both netlists have the cells, area and worst slack of the
results table. The ``wp_ldpc_dec`` row was run on the RTL of revision
0bc2777 with ``JOBS=3`` (see below). The flat module of each unit holds as
many flops as its netlist holds ``DFFHQx4_ASAP7_75t_R`` cells.

.. list-table:: Large units on their unit synthesis netlists (make gate-top GATE_TOP_STAGE=unit)
   :header-rows: 1
   :widths: 18 12 28 10 10 22

   * - Replaced unit
     - Cells
     - Flat module
     - Build (min)
     - Peak memory (GB)
     - Result
   * - ``wp_frame``
     - 78,543
     - 115,393 AND, 66,447 OR, 78,615 NOT, 4,193 flops (42 s)
     - 14
     - 4.0
     - Pass, 119 and 162 checks, 20 s
   * - ``wp_det`` array, RTL engines
     - 41,055
     - 48,344 AND, 24,802 OR, 15,855 NOT, 4,147 flops (16 s)
     - 9
     - 4.0
     - Pass, 119 and 162 checks, 19 s
   * - ``wp_eq``
     - 95,695
     - 142,620 AND, 81,440 OR, 77,885 NOT, 7,653 flops (51 s)
     - 13 + 19
     - 1.9
     - Pass, 119 and 162 checks, 39 s
   * - ``wp_sbuf`` (4ca5dbf)
     - 294,812
     - 361,838 AND, 214,800 OR, 143,492 NOT, 11,783 flops, 440 RAM macros (133 s)
     - 29
     - 4.3
     - Pass, 119 and 162 checks, 13 s
   * - ``wp_det`` with ``wp_sova``
     - 41,055 and 230,428
     - Engine 312,899 AND, 190,326 OR, 115,361 NOT, 22,760 flops (99 s, 4.2 GB in Yosys)
     - 30
     - 4.2
     - Pass, 119 and 162 checks, 59 s
   * - ``wp_ldpc_dec``, 0bc2777
     - 497,260
     - 433,193 cell functions, 63,786 flops, 281 RAM macros, rewritten line by line (67 s with the cell proof)
     - 40
     - 5.0
     - Pass, 119, 162, 831 and 721 checks, 833 s

The build time is the wall time of the target without the test run, so with
the flattening, the engine library, Verilator and the C++ compile. The
peak memory is the largest resident set of one process of the target, as
GNU ``time`` reports it. The ``wp_eq`` build was first started with
``JOBS=1`` and stopped after 13 minutes, then started again with ``JOBS=3``,
which reused the 111 objects already compiled and took 19 minutes. Its peak
memory is that of the second build only. In each build ``wp_frame_chk``,
``wp_eq_chk`` (it reads ``dec_trained``), ``wp_det_chk`` and
``wp_det_jobs_chk`` were left out for the replaced unit. With RTL engines
``wp_mtr_bound_chk`` was kept, because it reads the array's ports only.

With its eight engines on the ``wp_sova`` netlist, ``wp_det`` passed both
tests. The array was flattened in 14 s and the engine in 99 s with 4.2 GB
in Yosys, the largest process of the build. Verilator wrote the engine
library in 204 s with 3.3 GB (131 C++ files), the library took 15 minutes to
compile at ``JOBS=3``, up to 2 minutes a file at ``-O2``, and the bench
took 8 minutes more. The port checks passed for the array, its 392 engine
pins (49 on each of eight engines) and the engine. A file of the flattened
array compiled only 13% faster at ``-O1`` than at ``-O2``, so the build
options were left as they are. The run took 59 s, against 13 s for the RTL run of the same tests,
and the eight engines ran from the one library.

The first build failed both tests on one check each, ``no bound assertion
failed``, with 10 and 42 failures of ``wp_mtr_bound_chk``. Each detector
pass was reported with all its 6,144 decisions missing and with labels
against the LLR signs. Every other check passed, and the run printed the
same packets, iteration counts, cut sectors and cycle counts (4,823 and
22,784) as the RTL run. The front-end stages, the first-pass LLRs at the
buffer and the released data matched the model, so no unit boundary
departed from the RTL run. The checker had been kept because it reads the
array's ports, but its decision check reads the store that ``wp_sova_chk``
fills from the engine's path memory, and ``wp_sova_chk`` is left out with a
netlist engine. The script now leaves out a checker that reads such a store
(Detector array and engines), and the second build, which took 13
minutes because it reused the unchanged objects of the first, passed. In
it ``wp_det_chk``, ``wp_det_jobs_chk``, ``wp_sova_chk`` and
``wp_mtr_bound_chk`` were left out, so the branch-table check of the
detector decisions and the engine assertions did not check the netlist.

An earlier build on another machine kept the engine netlist hierarchical,
with one Verilog module per Liberty cell, and had not finished the engine
library in Verilator after 11.5 minutes at 3.7 GB. The next, flattened as
above, was stopped at the end of its working time with 55 of the 131 library
files compiled.

Earlier builds of ``wp_eq``, ``wp_frame`` and ``wp_det`` with ``wp_sova`` on
the UDP cell models, on the 2ab5c4e netlists and a machine loaded to 23 to
27, did not reach their tests. Verilator took 50 and 31 minutes for the first
two, and their C++ had not finished compiling 131 and 102 minutes after the
start. The engine library of the third had been in Verilator for 41 minutes
when it was stopped.

``wp_sbuf`` was run on the bench and RTL of revision 4ca5dbf, with a
netlist that ``make synth`` wrote from that revision. Its RTL is that of
2ab5c4e, and the netlist has the cells, area and slack of the unit results
above. The machine was loaded to about 18 to 24 on eight cores. Of the
29-minute build, the port checks took 46 s, the flattening 133 s and
Verilator 302 s. The peak of 4.3 GB (4,485,092 kB in GNU ``time``) is that
of Verilator. The C++ compile took the other 21 minutes, and about 20 of
them went to one file. It holds a function of 6,400 lines that commits the
clocked updates of the design at the edge, most of them netlist flops and
macro writes, and it is compiled at ``-O2`` like the rest of the design.
The build script was not changed for this unit. The two tests ran in 13 s,
as long as on the RTL build of the same revision.

The 440 macros are the 280 RAMs of 128 x 64 bits of the sample and decision
banks and the 160 RAMs of 64 x 256 bits of the two LLR banks, and they ran
as instances of their simulation models. The bench builds ``wp_ram_sp``
without ``WP_ASAP7_MACROS``, so the RTL run reads and writes one array per
bank, while this run goes through the macro tiling of each bank (three rows
of five macros for the samples, five rows of one for the others, with a
registered row select). ``wp_sbuf_chk`` was left out, because it reads the
unit's bank controls, grants and request registers (``ddec_bank_used``,
``det_en_reg``, ``det_sel_reg``, ``det_we_reg`` and others), and no bind
into ``wp_sbuf`` was kept.

``wp_ldpc_dec`` was run with the netlist of the unit results table, which
``make synth`` wrote from revision 0bc2777, on that RTL and on the bench that
adds the test ``asperity_uncovered_column``. The row runs it beside
``clean_2g2_512``, ``noisy_512`` and ``asperity_erased_codeword``:

.. code-block:: sh

   make gate-top GATE_TOP_UNITS=wp_ldpc_dec GATE_TOP_STAGE=unit \
     GATE_TOP_FLATTEN=stream GATE_TOP_NETLIST_OPT=-O0 JOBS=3 \
     GATE_TOP_TEST=clean_2g2_512,noisy_512,asperity_erased_codeword,asperity_uncovered_column

The stream rewrite and the ``-O0`` class (see Cell models) are used because
Yosys cannot read the netlist in 4 GB. Of the 40-minute build, Verilator
took 15 minutes with 4.0 GB and wrote 205 files for the decoder's class. The
peak memory is 4,968,484 kB in GNU ``time``. The machine was loaded to about
8 to 13 on eight cores. The four tests printed the same lines as the RTL
bench of the same revision and ran the same number of cycles (4,823, 23,831,
70,180 and 50,532), in 833 s against 93 s. That is 5.6 ms a cycle on the
netlist, against 0.9 ms in the run of d8ff83f below, and the cause was not
looked into. In ``asperity_erased_codeword`` all eight erased sectors left
not converged with 1,152 unsatisfied checks, G 4 and L 5. In
``asperity_uncovered_column`` the twelve sectors whose erasure lies in
column 0, which no check row of its code covers, left not converged with
one unsatisfied check, G 3, L 1 and TA set. Every sector after an erased
one left good in one iteration.

``wp_ldpc_dec_chk`` and ``wp_ldpc_mask_chk`` were left out, because they
read the decoder's state, its RAM controls and its mask (``state_reg``,
``app_ren``, ``response_mask`` and others), and ``tb_dec_mon`` and
``wp_ldpc_dec_order_chk`` were kept, because they read the decoder's ports
only. The converged-decode check of ``wp_ldpc_dec_chk``, which reads the
final-pass APP words, therefore did not run on the netlist. ``tb_dec_mon``
checked that each decode reports at least as many unsatisfied checks as the
decisions at the ports leave odd rows, and reports convergence exactly when
it reports none.

The netlist of revision d8ff83f (493,562 cells) passed ``clean_2g2_512``,
``noisy_512`` and ``asperity_erased_codeword`` (119, 162 and 831 checks) on
the bench and RTL of revision 543e9ae, which holds the RTL of d8ff83f, with
``JOBS=2`` on a machine loaded to about 5 to 9. Of its 25-minute build, Verilator took 11 minutes
with 3.9 GB, and the peak was 4,770,148 kB. The tests printed the same lines
and cycle counts as the RTL bench, in 89 s against 36 s.

An earlier decoder netlist of revision 4ca5dbf (460,276 cells) passed both
tests on the bench and RTL of that revision, in a build of 24 + 11 minutes
with a peak of 4.0 GB, after a first build limited to 4.0 GB of address
space failed in the compile of the bench's test tasks.

A planted fault shows that the test reads the decoder netlist. In a copy of
the netlist of revision 4ca5dbf, the ``AO221x1`` cell that drives
``ddec_data[5]`` was changed to an ``OA221x2`` with the same pins, and the
same build was run with ``PNR_BUILD`` on the copy. ``clean_2g2_512`` then
failed 8 of its 119 checks: both decodes reported convergence while
``tb_dec_mon`` counted 11 and 20 unsatisfied rows in the decisions, and 3
and 6 beats of the two packets differed from the written data and from the
model.

What was not done
-----------------

* The simulation model of ``wp_ram_1r1w`` reads only the first control copy,
  so simulation would not show a copy that differs from the others. The
  copies are registered from one signal each, and no assertion compares them.
* The top level is not synthesized as a whole, because it needs more than
  13 GB flattened. Its unit netlists are timed together instead (see Paths
  between units).
* Synthesis times the slow corner only. Hold, the fast corner, wire
  parasitics and the clock tree are covered by the layout, for the units
  that were laid out.
* Several units have no layout on this revision (see Units not laid out).
  The gate-level run from unknown values does not cover the slice of
  ``wp_eq``, and the slice of ``wp_ldpc_dec`` fails it on the rotation steps
  that the slice leaves undefined. Of the synthesized netlists, those of
  ``wp_det`` and the slices other than ``wp_frame_score`` were not run with
  this revision's bench. The routed ``wp_frame_score`` was not kept.
* The top-level test on netlists replaces eleven units at most. The large
  units ran one per build: ``wp_frame``, ``wp_eq``, ``wp_sbuf``, the
  ``wp_det`` array with RTL engines and ``wp_det`` with its eight ``wp_sova``
  netlist engines passed. ``wp_ldpc_dec`` passed on its own, rewritten line by
  line from the cell functions, with ``wp_ldpc_dec_chk`` left out (see Large
  units), so its converged-decode assertion and its checks of the coverage
  register and of the unsatisfied count did not run on the netlist. With
  netlist engines the branch-table checker ``wp_mtr_bound_chk`` and the
  engine assertions do not run.
* The runs on the Liberty cell models are two-state, with every flop started
  from a random value, so they do not show a flop that is read before it is
  loaded unless the random value changes the result.
* The top-level runs on routed netlists replaced ``wp_timing_loop``,
  ``wp_ctrl`` and ``wp_sched`` together, ``wp_wenc`` and ``wp_ldpc_enc``
  alone, and ``wp_cond`` with an earlier ``wp_timing_loop``.
* Only the tests named in the gate-level results were run on netlists, not
  the rest of the CI set. The checkers left out of the gate-level build did
  not check the replaced units.
* The netlists run at zero delay apart from the 10 ps flop outputs of the
  UDP models, so the runs check function, not timing.
