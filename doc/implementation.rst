Implementation
==============

The core is synthesized and timed unit by unit at the ASAP7 slow corner, at
the one 600 MHz clock (1,667 ps). Each unit that ``rtl/wp_top.v`` instantiates
is synthesized as its own top level, with every RAM wrapper mapped to the
ASAP7 fakeram and fakeregfile macros. The flattened top level needs more than
13 GB in synthesis, so it is not synthesized as a whole. Failing paths are
fixed in the RTL, and the clock is never relaxed to meet them.

Running the flow
----------------

You need Yosys with the slang frontend, OpenSTA (``sta``) and the OpenROAD
flow with its ASAP7 platform. Point ``FLOW_HOME`` at the flow directory and
run the whole set from the repository root:

.. code-block:: sh

   make synth

The target runs ``syn/synth/run.sh``, which you can also call with a list of
units. To time existing netlists again after a change to the constraints, set
``SYNTH_STEP=sta``:

.. code-block:: sh

   sh syn/synth/run.sh wp_sched wp_release
   SYNTH_STEP=sta sh syn/synth/run.sh wp_sched

Each unit gets its own folder under ``build/synth`` with the Yosys log, the
cell statistics, the netlist and the OpenSTA report. One line per unit is
collected in ``build/synth/summary.txt``. A unit fails when synthesis or
timing exits with an error, runs past its time limit (one hour), runs out of
its memory limit (12 GB) or leaves a report line that cannot be parsed. The
script then exits non-zero. Negative slack is reported but does not fail the
run, because the failing paths are tracked as RTL work.

Flow
----

Yosys elaborates the unit with ``read_slang`` from the file list
``rtl/wp_top.f`` and the define ``WP_ASAP7_MACROS``, so arrays over 4,096 bits
become macros. The macro Liberty files are read as black-box timing models.
The netlist is flattened, flops are mapped to the RVT SEQ library, and ABC
maps the logic to the RVT SIMPLE, AO, OA and INVBUF libraries with a 1,667 ps
delay target, then buffers high-fanout nets and sizes the gates. The ``x1p``
and ``xp`` cells are not used, as in the OpenROAD flow. OpenSTA then reads the
same libraries and the macro models and times the netlist.

.. list-table:: Units
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Synthesized as
   * - ``wp_ctrl``, ``wp_metrics``, ``wp_cond``, ``wp_interp``, ``wp_agc``,
       ``wp_timing_loop``, ``wp_eq``, ``wp_frame``, ``wp_sched``,
       ``wp_sbuf``, ``wp_ldpc_dec``, ``wp_release``
     - Whole, at full size.
   * - ``wp_sova``
     - One whole detector engine.
   * - ``wp_det``
     - The array logic only. The eight ``wp_sova`` engines are black boxes,
       and their pins become unit ports, so paths into and out of an engine
       get the same port budget as the unit ports.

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

Results
-------

.. list-table:: Unit results at the slow corner, 1,667 ps (make synth)
   :header-rows: 1
   :widths: 14 9 10 9 9 9 9 31

   * - Unit
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - TNS (ps)
     - Synthesis (s)
     - Peak memory (MB)
     - Worst path
   * - ``wp_ctrl``
     - 11,032
     - 1,495
     - 529.4
     - 0.0
     - 19
     - 124
     - ``s_apb_penable`` to ``s_apb_pready``, 4 cells
   * - ``wp_metrics``
     - 3,830
     - 560
     - 436.8
     - 0.0
     - 9
     - 108
     - ``det_lowrel_inc[0]`` to ``lowrel_reg[28]``, 15 cells
   * - ``wp_cond``
     - 4,028
     - 526
     - 302.0
     - 0.0
     - 11
     - 108
     - ``fe_cfg[0]`` to ``dc_offset[0]``, 19 cells
   * - ``wp_interp``
     - 39,392
     - 5,597
     - 151.1
     - 0.0
     - 123
     - 328
     - ``fe_cfg[24]`` to ``adj_reg[3]``, 24 cells
   * - ``wp_agc``
     - 6,403
     - 837
     - 182.8
     - 0.0
     - 16
     - 113
     - ``ip_data[28]`` to ``g_gain[3].product[18]``, 21 cells
   * - ``wp_timing_loop``
     - 5,686
     - 739
     - 323.3
     - 0.0
     - 14
     - 111
     - ``eq_data[18]`` to ``g_ted[3].late[15]``, 18 cells
   * - ``wp_eq``
     - 161,994
     - 21,537
     - 328.1
     - 0.0
     - 452
     - 1240
     - ``u_fdts.bits[2]`` to ``target_delay_reg[6][4]``, 29 cells
   * - ``wp_frame``
     - 107,347
     - 13,717
     - 230.7
     - 0.0
     - 373
     - 587
     - ``fe_cfg[251]`` to ``lead_index_reg[6]``, 20 cells
   * - ``wp_sched``
     - 25,755
     - 3,701
     - 235.3
     - 0.0
     - 76
     - 178
     - ``dec_iter_cycles[0]`` to ``res_lbud_reg[1]``, 21 cells
   * - ``wp_release``
     - 27,513
     - 7,923
     - -352.5
     - -352.5
     - 97
     - 507
     - ``tbl_wr_data[0]`` to ``tbl_dup_err``, 15 cells

Area is the cell area from Yosys, with flops mapped to ``DFFHQx4_ASAP7_75t_R``
and macros at their Liberty area. A register name in the worst path column is
the name of the net next to the flop in the netlist. The full reports are in
``build/synth/<unit>/sta.log``, with the 200 worst endpoints listed one per
line and marked ``PATH``.

Units without a row were not measured, and their timing is open (see below).

Failing paths
-------------

Each failing path is listed with the unit, its start and end points, the
slack at the slow corner and the logic on the path.

.. list-table:: Failing paths (make synth)
   :header-rows: 1
   :widths: 14 20 16 10 40

   * - Unit
     - Start point
     - End point
     - Slack (ps)
     - Logic on the path
   * - ``wp_release``
     - ``tbl_wr_data[0]`` (input)
     - ``tbl_dup_err`` (output)
     - -352.5
     - The table write data fans out to the bank and entry decode, then the
       duplicate check selects one valid flag out of the codebook flags in
       an OR tree (OA211, OR5, AO22, OR5, AO22, OR4, AND2) and drives the
       output with no flop. Fifteen cells in all. The port budget leaves
       667 ps for a path from input to output. Registering the duplicate
       flag removes the path.

What was not done
-----------------

* ``wp_sova``, ``wp_det``, ``wp_sbuf`` and ``wp_ldpc_dec`` have no results
  in the table above. The ``wp_sova`` run was stopped while Yosys was still in
  generic synthesis after seven minutes, and the other three were not
  started. Their timing is open until ``make synth`` has finished for them.
* The top level is not synthesized as a whole, because it needs more than
  13 GB flattened.
* Only the slow corner is timed. Hold, the fast corner, wire parasitics and
  the clock tree come with placement and are not covered here.
* ``wp_cond`` declares one loop index for two processes, and Yosys warns of
  multiple drivers on it. The loop index carries no logic, so the netlist is
  not affected.
