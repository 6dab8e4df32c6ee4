Formal proofs
=============

The order queue and the slot accounting of the iteration scheduler
(``wp_sched``) are checked with SymbiYosys at a reduced size. The checks cover
that the sector buffer neither loses, duplicates nor reorders sectors, that a
working slot and a decision store each belong to one sector at a time, and that
a held sector is never cut. The queue accounting, the read-gate order, the
rule that each packet waits for its own end report, the sector sizes of
zero-payload packets, the work handed to the neighbours, the cut rule and the
ownership of slots and decision stores are proved for every depth. The shared
oldest-first picker of the detector array
has a proof of its own, described at the end of this chapter. Every scheduler
property is written twice. The formal harness
``syn/formal/wp_sched_fv.sv`` holds it as an immediate assertion, which is the
form SymbiYosys accepts, and the bound checker ``dv/assert/wp_sched_chk.sv``
holds a concurrent twin of the same name that runs in Verilator.

Reduced size
------------

The scheduler takes its sizes as parameters, and the production values are the
defaults. The proofs use the smallest size at which sectors compete for every
resource: two sectors in slots while a third waits, more finished sectors than
free stores, and a queue that fills with overrun runs.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Production
     - Proof
   * - ``NS``
     - working slots
     - 4
     - 2
   * - ``NST``
     - decision stores
     - 6
     - 3
   * - ``QW``
     - order queue depth, as a power of two
     - 4 (16 entries, 12 normal)
     - 2 (4 entries, 3 normal)
   * - ``FQ_W``
     - read gates waiting for their end status, as a power of two
     - 3 (8)
     - 2 (4)
   * - ``RUN_W``
     - width of the overrun count of a run
     - 16
     - 2

The last quarter of the queue is kept for overrun runs at every size.

Neighbour rules
---------------

The front end, the detector array, the decoder, the release and the firmware
are free inputs. The harness constrains them only by the interface rules below,
so the proofs cover every behaviour of those units that keeps to the rules.

.. list-table::
   :header-rows: 1

   * - Neighbour
     - Rule assumed
   * - Front end
     - At most ``2**FQ_W`` read gates wait for their ``fe_done_valid``. A beat
       or an end status comes no sooner than eight cycles after its read-gate
       rising edge, and the first beat no sooner than eight cycles after the
       previous ``fe_done_valid``. A beat never shares a cycle with
       ``fe_done_valid``. A sector that delivered beats does not end with no
       sync, and a sector that delivered none does not end ok.
   * - Detector
     - ``job_done_valid`` names a slot with an accepted job that has not ended.
       ``det_cancel_done`` answers a ``det_cancel`` issued after the last
       ``dp_flush``, and no ``job_done_valid`` of that slot follows it. A pass
       of the sector that the front end is still delivering does not end,
       because its last window reads the last word.
   * - Decoder
     - ``dec_done_valid`` only while a decode is running. ``dp_flush`` ends it
       without a done pulse.
   * - Release
     - ``rel_done`` only while a packet is out.
   * - Anything else
     - Free, including ``fe_lead``, ``dp_flush``, ``hold_en``, commands, the
       binding fields and every ready.

The scheduler depends on the last detector rule. Without it a beat that
arrives after the pass has ended finds no slot taking samples, so the sector
is marked overrun while its slot still works on it. Its entry can then leave
the queue and be given to a new sector while the old slot still points to it.

A sector whose first beat finds no slot (because its slot was given to it in
the same cycle) is dropped as an overrun, and its slot is freed. The beat
after it was steered to that slot two cycles earlier and is still in flight.
The front-end tracker clears the enable of a registered beat whose slot is
given to a sector in the same cycle, so a waiting sector that takes the slot
never counts that beat as its own (``a_beat_owner``). Before this rule a
bounded run of ``a_beat_owner`` alone failed at step 33, with a read gate held
for one cycle and the next gate rising in the cycle of its sector's first beat.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Property
     - Task
   * - ``a_one_record``
     - Every read-gate rising edge either creates exactly one queue entry or
       joins exactly one overrun run.
     - order, size, fullgate
   * - ``a_packet_size``
     - A zero-payload packet carries the sector size of the read gate with its
       sequence number.
     - size, fullgate
   * - ``a_accounting``
     - The sectors recorded in the queue, counting each run by its length,
       equal the read gates seen minus the packets taken.
     - order, size, fullgate
   * - ``a_one_release``
     - The release is offered a packet only while no packet is out.
     - order, size, fullgate
   * - ``a_run_counted``
     - An overrun run in the queue holds at least one sector.
     - order, size, fullgate
   * - ``a_seq_order``
     - The n-th packet taken carries sequence number n, modulo 256.
     - order, size
   * - ``a_head_seq``, ``a_seq_chain``
     - The head holds the next sequence number and every entry follows its
       predecessor by the predecessor's sector count.
     - order, size
   * - ``a_release_after_done``
     - A packet is taken only after the ``fe_done_valid`` of its own sector,
       overrun runs included. It is counted at the ports, as the end reports
       received less the packets taken.
     - order, size, fullgate
   * - ``a_run_ended``
     - An overrun run has counted no more end reports than it holds sectors.
     - order, size, fullgate
   * - ``a_slot_owner``, ``a_pend_owner``
     - No two slots, and no slot and the waiting sector, hold the same entry.
     - slot
   * - ``a_slot_in_queue``, ``a_pend_in_queue``
     - A slot in use and the waiting sector point to a live normal entry.
     - slot
   * - ``a_job_owned``, ``a_dec_owned``, ``a_cancel_owned``
     - Work out at the detector or decoder belongs to the sector in the slot,
       so a slot is never reused while a neighbour still works on it.
     - work
   * - ``a_job_offer``, ``a_dec_offer``
     - A job or decode is offered only for a slot waiting for that offer.
     - work
   * - ``a_dec_after_pass``, ``a_pass_after_dec``
     - A decode is offered for a slot only when no pass of that slot is open,
       and a job only when no decode of its slot is running. The sector buffer
       therefore serves a slot's detector pass and its decode one after the
       other, which is the scheduler's part of the write and read order in
       the scheduler chapter.
     - work
   * - ``a_cancel_after_flush``
     - No cancel pulse leaves in the cycle after ``dp_flush``, so every cancel
       reaches the detector after the flush and its answer closes only that
       cancel.
     - work
   * - ``a_fe_write_owner``
     - A front-end beat is written only into a free slot or the slot of the
       sector being delivered.
     - slot
   * - ``a_beat_owner``
     - A registered front-end beat counts only for the slot of the sector
       being delivered.
     - slot, store
   * - ``a_held_not_cut``, ``a_cut_not_hold``
     - The cut never picks a held or free slot, and a cut sector is never
       held.
     - held
   * - ``a_store_exclusive``
     - Two different sectors never refer to the same decision store. The
       references are the slots, the pending finish reports, the queue entries
       and the packet in the release.
     - store
   * - ``a_store_named``
     - A store is marked taken exactly when some sector refers to it, so none
       is lost or taken twice.
     - store
   * - ``a_dec_store``, ``a_rel_store``
     - A decode and a packet with payload use a taken store.
     - store
   * - ``a_rel_after_dec``, ``a_dec_after_rel``
     - A packet with payload is taken only while no decode of its store is
       open, and a decode is offered a store only while no packet of that
       store is out. The decoder's writes and the release's reads of a
       decision store therefore never overlap, which is the scheduler's part
       of the decision order in the scheduler chapter.
     - store
   * - ``a_head_progress``
     - A non-empty queue never goes 49 cycles without a packet being taken.
     - progress

Strengthening invariants
------------------------

The order, size, slot and store tasks are proved by k-induction, which needs
every fact that a step relies on to be asserted itself. The invariants below make the
properties above inductive. Each is a property of its own in the harness and
has its concurrent twin in the bound checker, where it runs in ``tb_top`` and
in the scheduler's random bench. The harness also keeps ``a_fq_bound`` on its
own model of the front-end rules, and the twin checks the part of it that the
ports show.

.. list-table::
   :header-rows: 1

   * - Name
     - Invariant
     - Task
   * - ``a_fq_bound``, ``a_fq_pending``
     - The read gates still waiting for their end report, counted at the
       ports, number at most ``2**FQ_W`` and equal the front end's list plus
       the gate edge in flight, less an end report in flight.
     - order, size, fullgate
   * - ``a_fq_typed``, ``a_fq_waiting``
     - Every gate in the front end's list points to a live entry of its own
       kind, and each entry has exactly as many gates in the list as it has
       sectors without an end report (its count less its end reports for a
       run, and one or none for a sector).
     - order, size, fullgate
   * - ``a_unended``, ``a_none_lost``
     - The list holds one gate for every sector without an end report, and
       no gate that found no entry. The fullgate task, where such a gate is
       possible, counts it instead.
     - order, size, fullgate
   * - ``a_rel_ended``, ``a_rel_seq``
     - While a packet is offered, the head holds it, its sector (or one sector
       of its run) has ended, and the offer carries the head's sequence
       number.
     - order, size, fullgate
   * - ``a_rel_busy``
     - The release's busy flag covers the packet out and its registered done
       pulse, and no packet is offered while it is set.
     - order, size, fullgate
   * - ``a_gate_seq``, ``a_tail_seq``
     - The next sequence number equals the packets taken plus the sectors
       recorded, and follows the newest entry by its sector count.
     - order, size
   * - ``a_size_seq``, ``a_size_seen``, ``a_size_map``, ``a_size_kept``,
       ``a_size_offer``
     - The watched gate (below) has been seen while its sequence number is
       outstanding, and its size is kept in the run size map, in its entry
       and in the offer.
     - size
   * - ``a_slot_undone``, ``a_fin_owner``, ``a_pend_undone``
     - A working slot's entry is not done until its finish report lands. A
       held slot's entry is done and held, or its report is on the way. A
       finish report names a live normal entry that no other slot, report or
       the waiting sector holds. The waiting sector's entry is not done, has
       no end report and no store.
     - slot, store
   * - ``a_slot_streaming``, ``a_first_beat``, ``a_beats_head``
     - A slot's own end-report flag equals its entry's. A sector without its
       end report that has left the fill state is the front end's sector, is
       still in its first detector pass, has had beats, and is neither cut nor
       truncated. A sector still waiting for a slot or a first beat has had
       none, but for one registered in this cycle. Beats are counted only
       while a gate waits for its report.
     - slot, store
   * - ``a_fe_status_beats``, ``a_fe_status_none``, ``a_rel_ready``
     - The registered end report follows the front-end rules on beats, and
       the release is offered only a ready head.
     - slot, store
   * - ``a_store_kept``, ``a_rel_offer_store``, ``a_dec_offer_store``
     - An entry's store is the one its slot or its finish report holds, a
       slot in the fill state holds none, and a held slot and its entry agree.
       The release offer carries the head's store and the decode offer its
       slot's store.
     - store
   * - ``a_dec_open_store``, ``a_rel_open_store``
     - The open decode's slot is decoding and holds the decode's store, and
       the packet out holds the store that the release marks busy, or none.
       These two have no twin in the bound checker.
     - store

The size task follows one sequence number, chosen freely at the start and then
held, instead of a table of all 256. Because the choice is free, the proof
covers every sequence number, and it checks what the table did: a
zero-payload packet carries the size of the last read gate with its sequence
number. The count of outstanding sectors stays far below 256, so that gate is
always the packet's own.

Results
-------

Run the proofs with ``make formal``, which runs every task below one after the
other, each with a time limit (``FORMAL_LIMIT``, 1,800 s), and closes with a
pass/fail count. ``.ci/run`` runs it beside the tests. A counterexample, an undecided proof, an error, a
bounded run that stops short of its depth and a time-out each count as a
failure. You can run one task alone with
``sby -f syn/formal/sched.sby <task> -d build/formal/<task>``. The times are
the wall-clock times reported by ``make formal`` on a shared machine that was
running other jobs at a load of about 20 to 25, before slot and store dropped
their rule on read-gate edges. The whole run took 511 s, and each task uses
one core. These whole-run figures are from the revision before the progress
task was added. In ``.ci/run`` on two cores, beside the tests, lint and
elaboration, the whole run of eleven tasks took 1,147 s on this revision, of
which the progress task took 695 s. The
progress time below was measured alone with ``make formal
FORMAL_JOBS=sched:progress`` at a load of 13 to 17, and three runs took
410 s to 478 s.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Depth
     - Wall clock
   * - order
     - smtbmc yices, k-induction
     - proved
     - unbounded (k = 16)
     - 27 s
   * - size
     - smtbmc yices, k-induction
     - proved
     - unbounded (k = 16)
     - 41 s
   * - held
     - abc pdr
     - proved
     - unbounded
     - 3 s
   * - work
     - abc pdr
     - proved
     - unbounded
     - 4 s (9 s with ``a_dec_after_pass`` and ``a_pass_after_dec``, alone)
   * - slot
     - smtbmc yices, k-induction
     - proved
     - unbounded (k = 16)
     - 85 s
   * - store
     - smtbmc yices, k-induction
     - proved
     - unbounded (k = 16)
     - 151 s (201 s with ``a_rel_after_dec`` and ``a_dec_after_rel``)
   * - fullgate
     - smtbmc yices
     - passed
     - 24 cycles
     - 167 s
   * - reach
     - smtbmc yices (cover)
     - all 11 covers reached
     - 29 cycles
     - 23 s (56 s with the two store covers)
   * - progress
     - abc bmc3
     - passed
     - 73 cycles
     - 478 s

The order task holds the queue, order and release properties and their
invariants, so there is no separate queue task. The slot and store tasks carry
the order task's properties as well, because slot ownership rests on the queue
invariants, and the store task carries the slot invariants for the same
reason. The fullgate task stays bounded by design, as explained under Limits.
The progress task is a bounded run and is described under Progress below.

The reach task shows that the neighbour rules leave the interesting cases
reachable within the bounded depth: a packet with payload, a cut, a held sector
and its retry, an overrun joining a run, a packet taken from a run of two or
more sectors (at step 26), a flush while a packet with a store is out, two
slots in use at once and a completed cancel. Two covers show that the store
order properties are not empty: a packet with payload taken while a decode is
open (step 29), and a decode started while a packet with payload is out
(step 28).

Progress
--------

The progress task checks that the queue keeps moving. Its property
``a_head_progress`` asserts that a non-empty queue never goes 49 cycles
without a packet being taken. A bound can only hold if every neighbour answers
in time, so the task adds the rules below to the neighbour rules above.

.. list-table::
   :header-rows: 1

   * - Neighbour
     - Rule added
   * - Front end
     - ``fe_done_valid`` within three cycles once the oldest waiting read gate
       is eight cycles old.
   * - Detector
     - ``job_ready`` within three cycles of an offer and ``det_cancel_done``
       within three cycles of ``det_cancel``. A pass ends within three cycles
       of its acceptance, except a pass of the sector that the front end is
       still delivering. Because only one pass can end in a cycle, a pass
       that is due is answered before any other.
   * - Decoder
     - ``dec_start_ready`` within three cycles of an offer and
       ``dec_done_valid`` within three cycles of the start.
   * - Release
     - ``rel_ready`` within three cycles of an offer and ``rel_done`` within
       three cycles of the take.
   * - Firmware
     - A command within three cycles of ``sch_held``, and never a retry.
       At most one ``dp_flush`` between two packets taken, because every
       flush withdraws the release offer.
   * - Zone
     - A global budget of one iteration (``zone_gbud`` of 0 or 1).

Within the depth of the run, 49 cycles is the tightest bound for these
rules. With the bound set to 48 the task fails at step 52. In that trace the
head sector waits the eight cycles of the front end for its first beat, most
answers take their full three cycles, firmware releases the sector after it is
held, and a flush withdraws the release offer, which is then made again.

The run is bounded to a depth of 73 cycles from reset, the deepest that
finishes in about ten minutes on one core. The assertion can first fire at
step 53, so the check covers every wait that starts within the first 20
cycles after reset, with the queue, slots and stores in any state reachable by
then. PDR (``abc pdr``) did not decide the property within 17 minutes at a
bound of 50, and k-induction would need a depth beyond the bound, so no
unbounded form is run.

Larger budgets and retries lengthen the wait, because every global iteration
of the head sector adds a detector pass and a decode, each with its own
answers, and a retry runs the budget again. With budgets of up to seven
iterations and one retry, a bounded run with the bound set to 120 fails at
step 124. In that trace the head sector runs its iterations, is held, is
retried, runs them again, is held again and is released, and a flush then
withdraws its release offer. With the bound set to 200, the same run had not
passed step 204 after seven minutes, so no bound is checked for the full
budgets.

Limits
------

The order and size proofs assume that no read gate rises while the queue is
completely full and its newest run already counts ``2**RUN_W - 1`` sectors.
This is the specification's limit of 4 x 65,535 waiting overruns, and the
scheduler has no entry for a further gate. The fullgate task drops the
assumption and widens the count to four bits, which puts the limit beyond its
depth. It then checks that every read gate is recorded, including a gate that
follows a flush of a full queue and overruns of both sizes at a full queue,
and that every zero-payload packet carries the size of its own read gate.
Without the assumption the order task would fail by design, because the
``2**RUN_W``-th overrun at a full queue finds no entry, so the fullgate task
stays bounded. Its properties are false beyond the limit, so no unbounded form
of it can hold. Below the limit they are the order and size tasks' properties,
which are proved for every depth.

Planted faults
--------------

Each fault below was applied to a copy of the RTL and run against the task
named, to show that the checks can fail.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Result
   * - A store taken for a decode is not marked busy
     - store, as a bounded run of 24 cycles
     - fails ``a_ref_range`` and ``a_store_named`` at step 17
   * - The head is offered to the release before its finish report, so a
       working slot's entry can leave
     - slot, as a bounded run of 24 cycles
     - fails ``a_slot_in_queue`` at step 15. The scheduler's random bench
       fails the same twin at cycle 199.
   * - A waiting sector whose first beat is dropped still gets a slot
     - slot
     - the induction step fails on ``a_slot_undone``. A bounded run of 24
       cycles does not reach it.
   * - The tracker keeps the enable of a beat whose slot is given to a
       sector in the same cycle
     - slot
     - the induction step fails on ``a_beat_owner``
   * - The cut may pick a held slot
     - held, as a bounded run of 26 cycles
     - fails ``a_held_not_cut`` in 20 cycles. The unbounded held task did not
       find it within 10 minutes.
   * - The waiting sector is given a slot when none is free
     - slot, as a bounded run of 20 cycles
     - passes. The busy slot ignores the allocation, so ownership holds. The
       sector is lost to an overrun, which these checks do not cover.
   * - An overrun run is offered to the release as soon as it reaches the
       head, without waiting for its end reports
     - order
     - fails ``a_release_after_done`` in 25 cycles as a bounded run. The
       unbounded order task does not prove it, because the induction step
       fails on ``a_rel_ended`` and ``a_release_after_done``. The random bench
       fails the same twin at both sizes.
   * - A cancel may leave in the cycle after ``dp_flush``
     - work
     - fails ``a_cancel_after_flush`` (within the joined output of the PDR
       task) at step 15
   * - An accepted job moves its slot straight on to wait for the decoder,
       so the decode is offered while the pass runs
     - work, and a bounded run of 24 cycles of the work properties as
       separate assertions
     - the work task fails (116 s). In the bounded run ``a_job_owned`` fails
       first, at step 14, and with it and ``a_dec_owned`` taken out of the
       copy, ``a_dec_after_pass`` fails at step 15
   * - An accepted decode sends its slot back to wait for a job, so the next
       pass is offered while the decode runs
     - bounded run of 24 cycles of the work properties as separate
       assertions
     - ``a_dec_owned`` fails first, at step 18, and with it and
       ``a_job_owned`` taken out of the copy, ``a_pass_after_dec`` fails at
       step 19. The PDR work task had not ended after 172 s and was stopped
   * - The progress bound is lowered from 49 to 48 cycles
     - progress
     - fails ``a_head_progress`` at step 52
   * - A firmware command to the held sector is taken only during a flush
     - progress
     - fails ``a_head_progress`` at step 53
   * - The decoder stays busy after every decode of slot 1
     - progress
     - passes at the depth of 73. The fault stalls only a decode that
       follows one from slot 1, and such a stall does not reach 49 cycles
       within that depth.

Simulation twins
----------------

The concurrent twins in the bound checker run in every bench that compiles the
scheduler with ``dv/assert/wp_sched_chk.sv``. You can also run them alone
against random neighbours that keep to the rules above with

.. code-block:: sh

   verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -Wno-lint -Wno-style -Irtl -DWP_SCHED_CHK_HEAD_WAIT=200 \
     rtl/wp_sched_slot.v rtl/wp_sched_queue.v rtl/wp_sched_front.v \
     rtl/wp_sched_reserve.v rtl/wp_sched_report.v rtl/wp_sched_pick.v \
     rtl/wp_sched_store.v rtl/wp_sched.v \
     dv/assert/wp_sched_chk.sv syn/formal/wp_sched_sim.sv \
     --top-module wp_sched_sim -Mdir build/formal/sim
   build/formal/sim/Vwp_sched_sim +verilator+rand+reset+2 +verilator+seed+1

The bench runs 200,000 cycles and then drains the queue. Firmware retries a
held sector up to three times before it releases it. The bench fails if any
twin fires, if the packet count differs from the read-gate count, or if a cut,
a hold, a retry, a repeated retry, an overrun run, a flush, a good sector, a run
at the head waiting for an end report or a flushed packet of a run was never
seen. When release stalls are enabled, the front end also holds back its end
reports now and then, as it does while a long sector is still on the media, so
that a run can reach the head before its sectors have ended. Add
``-DWP_SIM_NS=4 -DWP_SIM_QW=4 -DWP_SIM_NST=6 -DWP_SIM_FQ_W=3 -DWP_SIM_RUN_W=16
-DWP_SIM_STALL=4000``, and drop ``-DWP_SCHED_CHK_HEAD_WAIT=200``, to run it at
the production size with long release stalls, which fill the queue.

.. list-table::
   :header-rows: 1

   * - Size
     - Read gates
     - Packets
     - Cut
     - Held
     - Retried
     - Run joins
     - Flushes
     - Run waits (cycles)
     - Flushed run packets
     - Result
   * - reduced
     - 4,589
     - 4,589
     - 257
     - 224
     - 104 (31 repeated)
     - 47
     - 49
     - 674
     - 1
     - pass
   * - production
     - 4,475
     - 4,475
     - 18
     - 251
     - 119 (26 repeated)
     - 154
     - 43
     - 132
     - 9
     - pass

``WP_SCHED_CHK_HEAD_WAIT`` sets the progress twin, which fails when a
non-empty queue goes that many cycles without a packet being taken. It is off
(zero) unless defined, because a bench that holds a sector for firmware can
wait for as long as it likes. The reduced run above sets it to 200 cycles, and
the longest wait seen was 193 cycles. The production run leaves it unset,
because its long release stalls hold the head for up to 1,461 cycles. Both runs
above include the twins of the strengthening invariants.

What the proofs leave out
-------------------------

* The sizes are reduced. The queue pointers, the sequence numbers and the
  cut rule are the same logic at every size, but a fault that needs more than
  two slots, three stores or four queue entries is not covered.
* The fullgate task is bounded and covers only runs of up to its depth from
  reset.
* The binding is free, so the proofs do not check that a packet carries the
  right binding, only that it leaves once and in order.
* The reservation for the oldest sector (``res_active``, ``res_cycles``) and
  ``slot_words`` are outputs to the detector and are not checked.
* Progress is checked only as a bounded run, with a budget of one global
  iteration and no retry. Waits under larger budgets and retries are checked
  by the simulation twin against random neighbours only.

Detector job picker
-------------------

The detector array (``wp_det_jobs``) keeps up to four jobs and picks, in every
cycle, the oldest job whose next window may start and the oldest job that has
finished. It orders the jobs by sequence number while that order is total, and
by acceptance once the jobs spread over more than half the sequence space, as
the detector chapter describes. The proof in ``syn/formal/det_pick.sby`` binds
``syn/formal/wp_det_jobs_fv.sv`` into the unit, leaves every input free, and
compares both picks in every cycle with a reference written from the detector
chapter. The reference keeps its own record of the jobs each job found in the
array when it was accepted, checks the sequence order of the previous cycle's
jobs for transitivity over every three of them, and picks the candidate that
no other candidate is ahead of in the order that applies.

.. list-table::
   :header-rows: 1

   * - Name
     - Property
   * - ``a_window_found``, ``a_report_found``
     - Whenever a job may start a window, or has finished, one is picked, so
       the order is total for every spread of sequence numbers.
   * - ``a_window_pick``, ``a_report_pick``
     - Both picks equal the reference.
   * - ``a_candidate_held``
     - A candidate was held in the previous cycle with the same sequence
       number, so the registered order covers it.
   * - ``a_earlier_one_way``, ``a_earlier_chain``, ``a_arrival_kept``
     - The acceptance order of the jobs held is a strict total order, and the
       array's own copy of it agrees with the reference.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Wall clock
   * - prove
     - smtbmc yices, k-induction
     - proved, unbounded (k = 4)
     - 3 s
   * - reach
     - smtbmc yices (cover)
     - four covers reached: three eligible jobs, a pick across the wrap of
       the sequence numbers, two finished jobs, and a pick among three
       eligible jobs by acceptance order
     - 5 s

The bound checker ``dv/assert/wp_det_jobs_chk.sv`` holds a concurrent twin of
each property in the table above, under the same name, and also checks that
each pick is a candidate. Like the harness, it keeps its own record of the jobs
each job found held when it was accepted and picks by the same rule, so both
picks are compared with the reference in every cycle of ``tb_top`` and
``tb_sova``. Unlike the harness, its record is reset. No bench reaches a spread
of more than half the sequence space, so in simulation the picks are compared
in the sequence order only, while ``a_arrival_kept`` still checks the array's
copy of the acceptance order in every cycle. No bench has two finished jobs in
one cycle, so ``a_report_pick`` compares a single candidate or none. With the
twins on, all 28 tests of ``make bench-tb_sova`` pass, and so do
``make bench-tb_top PLUSARGS=+test=noisy_512`` and ``+test=cut_pressure``.

Each fault below was applied to a copy of the RTL and run in simulation with
the twins.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - The sequence order is reversed
     - fails ``a_window_pick`` in ``tb_sova`` and in both ``tb_top`` tests,
       while the data still match the model
   * - An accepted job is ranked ahead of the jobs held
     - ``tb_sova`` fails ``a_arrival_kept``
   * - A job may start a window in the cycle after its acceptance
     - ``tb_sova`` fails ``a_candidate_held``
   * - A job is reported before it finishes
     - ``tb_sova`` fails ``a_report_pick``
   * - An acceptance marks every free entry as held
     - ``tb_sova`` fails ``a_earlier_one_way``
   * - An acceptance also marks as held each free entry that held a job before
     - ``noisy_512`` and ``cut_pressure`` fail ``a_earlier_chain``

Each fault below was applied to a copy of the RTL and run through the proof.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - The sequence order is used even when it goes round in a circle
     - the induction step fails on ``a_window_pick``, and a bounded run of 10
       cycles fails it at step 5
   * - An accepted job is not ranked behind the jobs already held
     - a bounded run of 10 cycles fails ``a_arrival_kept`` at step 3
