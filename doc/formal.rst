Formal proofs of the scheduler
==============================

The order queue and the slot accounting of the iteration scheduler
(``wp_sched``) are checked with SymbiYosys at a reduced size. The checks cover
that the sector buffer neither loses, duplicates nor reorders sectors, that a
working slot and a decision store each belong to one sector at a time, and that
a held sector is never cut. The queue accounting and the cut rule are proved
for every depth, and the rest to the depth given with each result. Every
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
     - queue
   * - ``a_packet_size``
     - A zero-payload packet carries the sector size of the read gate with its
       sequence number.
     - fullgate
   * - ``a_accounting``
     - The sectors recorded in the queue, counting each run by its length,
       equal the read gates seen minus the packets taken.
     - queue
   * - ``a_one_release``
     - The release is offered a packet only while no packet is out.
     - queue
   * - ``a_run_counted``
     - An overrun run in the queue holds at least one sector.
     - queue
   * - ``a_seq_order``
     - The n-th packet taken carries sequence number n, modulo 256.
     - order
   * - ``a_head_seq``, ``a_seq_chain``
     - The head holds the next sequence number and every entry follows its
       predecessor by the predecessor's sector count.
     - order
   * - ``a_release_after_done``
     - A packet is taken only after the ``fe_done_valid`` of its own sector,
       overrun runs included. It is counted at the ports, as the end reports
       received less the packets taken.
     - order, fullgate
   * - ``a_run_ended``
     - An overrun run has counted no more end reports than it holds sectors.
     - order, fullgate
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
   * - ``a_cancel_after_flush``
     - No cancel pulse leaves in the cycle after ``dp_flush``, so every cancel
       reaches the detector after the flush and its answer closes only that
       cancel.
     - work
   * - ``a_fe_write_owner``
     - A front-end beat is written only into a free slot or the slot of the
       sector being delivered.
     - slot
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

Results
-------

Run each proof from the repository root with
``sby -f syn/formal/sched.sby <task> -d build/formal/<task>``. The times are
the wall-clock and process times reported by SymbiYosys on a shared machine
that was running other jobs, so expect shorter wall-clock times on an idle one.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Result
     - Depth
     - Wall clock
     - Process
   * - queue
     - abc pdr
     - proved
     - unbounded
     - 191 s
     - 108 s
   * - order
     - smtbmc yices
     - passed
     - 28 cycles
     - 3,411 s
     - 1,980 s
   * - slot
     - smtbmc yices
     - passed
     - 20 cycles
     - 77 s
     - 37 s
   * - held
     - abc pdr
     - proved
     - unbounded
     - 13 s
     - 5 s
   * - work
     - smtbmc yices
     - passed
     - 32 cycles
     - 35 s
     - 16 s
   * - store
     - smtbmc yices
     - passed
     - 26 cycles
     - 272 s
     - 76 s
   * - reach
     - smtbmc yices (cover)
     - all 9 covers reached
     - 26 cycles
     - 110 s
     - 55 s
   * - fullgate
     - smtbmc yices
     - passed
     - 24 cycles
     - 2,041 s
     - 861 s

``make formal`` runs every task of the table, fullgate included.

The order, slot, work and store tasks are bounded. Their unbounded forms
(``order_pdr``, ``slot_pdr``, ``work_pdr``, ``store_pdr``) and the progress
task were
stopped before they finished, as listed below, so they are not part of the
results and should not be run in a time-limited target.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Status
   * - order_pdr
     - abc pdr
     - undecided, stopped after 18 minutes, before the run release checks
       joined it (not run since)
   * - slot_pdr
     - abc pdr
     - undecided, stopped after 24 minutes (with the held and work checks
       still in the task)
   * - work_pdr
     - abc pdr
     - undecided, stopped after 11 minutes
   * - store_pdr
     - abc pdr
     - undecided, stopped after 23 minutes
   * - progress
     - abc pdr
     - undecided, stopped after 21 minutes

The progress task assumes that every neighbour answers within three cycles
(ready, done, cancel done, end status, and a firmware command to a held
sector, with at most one retry per sector), and asserts that a non-empty queue
never goes 200 cycles without a packet being taken. A narrower form, with
answers within two cycles, one global iteration and no retry
(``-DWP_FV_ANSWER=2 -DWP_FV_ONE_GLOBAL`` and a bound of 60 cycles), was also
stopped undecided after 12 minutes.

The run release checks (``a_release_after_done`` and ``a_run_ended``) were
first placed in the queue task. The unbounded proof then no longer closed,
and it was stopped undecided after about an hour (15 minutes of process time).
The likely reason is that the count of end reports ahead of the packets is a
sum over the whole queue. The checks were moved to the bounded order and fullgate tasks,
and the queue task without them is proved as listed above.

The reach task shows that the neighbour rules leave the interesting cases
reachable within the bounded depth: a packet with payload, a cut, a held sector
and its retry, an overrun joining a run, a packet taken from a run of two or
more sectors (at step 26), a flush while a packet with a store is out, two
slots in use at once and a completed cancel.

Limits
------

The queue and order proofs assume that no read gate rises while the queue is
completely full and its newest run already counts ``2**RUN_W - 1`` sectors.
This is the specification's limit of 4 x 65,535 waiting overruns, and the
scheduler has no entry for a further gate. The fullgate task drops the
assumption and widens the count to four bits, which puts the limit beyond its
depth. It then checks that every read gate is recorded, including a gate that
follows a flush of a full queue and overruns of both sizes at a full queue,
and that every zero-payload packet carries the size of its own read gate.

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
     - store
     - fails ``a_store_named`` in 17 cycles
   * - The cut may pick a held slot
     - held, as a bounded run of 26 cycles
     - fails ``a_held_not_cut`` in 20 cycles. The unbounded held task did not
       find it within 10 minutes.
   * - The waiting sector is given a slot when none is free
     - slot
     - passes. The busy slot ignores the allocation, so ownership holds. The
       sector is lost to an overrun, which these checks do not cover.
   * - An overrun run is offered to the release as soon as it reaches the
       head, without waiting for its end reports
     - order
     - fails ``a_release_after_done`` in 25 cycles. The random bench fails
       the same twin at both sizes.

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
-DWP_SIM_STALL=4000`` to run it at the production size with long release
stalls, which fill the queue.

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
the longest wait seen was 193 cycles.

What the proofs leave out
-------------------------

* The sizes are reduced. The queue pointers, the sequence numbers and the
  cut rule are the same logic at every size, but a fault that needs more than
  two slots, three stores or four queue entries is not covered.
* The bounded tasks cover only runs of up to their depth from reset.
* The binding is free, so the proofs do not check that a packet carries the
  right binding, only that it leaves once and in order.
* The reservation for the oldest sector (``res_active``, ``res_cycles``) and
  ``slot_words`` are outputs to the detector and are not checked.
* The rule that every packet of a run waits for its own end report is
  checked only to the depths of the order and fullgate tasks and by the
  random bench, not for every depth.
* Progress is not proved. The simulation twin checks it against random
  neighbours only.
