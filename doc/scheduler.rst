Sector buffer and iteration scheduler
=====================================

The back end of the read path keeps up to four sectors in working slots and moves
each of them through global iterations until it converges, runs out of budget or
is cut. The scheduler (``wp_sched``) owns every decision about which sector gets
a slot, an engine pass, the decoder, a decision store and the release. The
sector buffer (``wp_sbuf``) holds the data and serves the front end, the
detector engines, the decoder and the release through banked single-port RAMs.
This document gives the rules that decide what every packet on ``m_axis``
reports, so that you can predict each one from the sectors you send.

Sector buffer
-------------

Each of the four working slots holds three stores in media order: the
equalized samples with their erasure flags, the detector output LLRs (the
decoder input) and the decoder extrinsic LLRs (the detector a priori). Six
decision stores hold the hard decisions of finished sectors until release.

Every slot store is split into 16 banks by the low four bits of the word
index, so the 12 words of one column block always fall in 12 different banks.
The decision stores use 8 banks of 64-bit words in the same way. Each RAM is
single-ported, and every cycle each bank serves one request in this order of
priority:

.. list-table::
   :header-rows: 1

   * - Store
     - First
     - Second
     - Third
   * - Samples
     - front-end word write
     - engine read (round robin)
     -
   * - Detector LLRs
     - decoder block read (``dld``)
     - engine write (round robin)
     -
   * - Extrinsic LLRs
     - decoder block write (``dext``)
     - engine read (round robin)
     -
   * - Decisions
     - decoder decision write (``ddec``)
     - release read (``rrd``)
     -

An engine read takes the sample bank and the extrinsic bank of one word in the
same cycle, so it waits while either is taken. The front end is never stalled
and never loses a beat. It gathers eight beats into one 32-sample word and
writes the word in the cycle after its last beat.

The enable, write enable and address of every macro come straight from flops,
with one copy per store and bank. The engine arbiters therefore decide one
cycle ahead of the access. They see the front-end and decoder accesses of the
next cycle from the ports, and an engine request is granted at the earliest in
the cycle after it is accepted. Its ready is taken from a flop as well and is
low while the request waits in its buffer.

The decoder and decision write ports are always ready. The ports have these
latencies from the accepting cycle to the response:

.. list-table::
   :header-rows: 1

   * - Port
     - Ready
     - Response
   * - ``drd`` engine read
     - one request buffer per engine, ready while it is empty
     - 4 cycles or more, in order per engine
   * - ``dwr`` engine write
     - as ``drd``, and high again in the cycle in which the waiting word is
       written
     - written 2 cycles or more after acceptance
   * - ``dld`` block read
     - always
     - exactly 3 cycles, unless dropped by a flush
   * - ``dext`` block write
     - always
     - written 1 cycle after acceptance
   * - ``ddec`` decision write
     - always
     - written 1 cycle after acceptance
   * - ``rrd`` release read
     - one request buffer, ready while it is empty or being served
     - 3 cycles or more, in order

A read accepted in or after the cycle in which a write to the same word was
written returns the new data.

A flush drops the decoder loads in flight, because the decoder leaves its
decode in the flush cycle. A load taken in cycle ``T`` is answered in cycle
``T + 3`` unless ``dp_flush`` is high in cycle ``T``, ``T + 1`` or ``T + 2``.
In that case its banks are still read and no answer comes. Engine reads and
release reads are answered after a flush as usual, because the detector array
counts its reads in flight and the release reads a flushed packet to its end.

An engine issues at most one read every second cycle and uses or fills one
word in 32 trellis steps. The cycle a request spends in its buffer therefore
costs a window a few cycles at most, at its first read and at its last writes,
where the engine's output queue drains at one word every second cycle. A
grant in the cycle of acceptance would pass the ready and the macro controls
through the arbiter in one cycle, which does not meet the clock at the slow
corner.

Write and read order
--------------------

Every store is written by one unit and read by another, and a read must never
be taken before the write of the same word. The ports do not give that order
by themselves, because an engine write can wait in its buffer for any number
of cycles while decoder block reads and other engines take its bank. The
units keep the order by the rules below.

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - Store
     - Write, then read
     - Rule that orders them
   * - Detector LLRs
     - engine writes of a pass, then the decoder's load
     - The detector array reports a pass done, answers a cancel and takes a
       job only when the buffer has written every word of that slot. It keeps
       each engine's last accepted word until ``dwr_ready`` is high again,
       which the buffer does in the cycle in which it writes the word. The
       decode of a slot is offered only after ``job_done_valid`` of its pass.
   * - Detector LLRs
     - the decoder's load, then engine writes of the next pass
     - The next job of a slot is offered only after ``dec_done_valid``, which
       follows the last load.
   * - Extrinsic LLRs
     - decoder writes of a decode, then engine reads of the next pass
     - A ``dext`` block is written in the cycle after it is taken, and no
       engine read is granted on its banks in the cycle it is taken.
       ``dec_done_valid`` comes only after every ``dext`` block of the decode
       has been taken and written (below), and the next job of the slot is
       offered only after it.
   * - Samples
     - front-end words, then engine reads
     - ``slot_words`` counts a word in the cycle after it is written, and a
       window starts only when the count covers its last word.
   * - Decisions
     - decoder writes, then release reads
     - A ``ddec`` block is written in the cycle after it is taken, and a
       release read waits while that write holds its bank. ``dec_done_valid``
       comes only after every ``ddec`` block of the decode has been taken and
       written (below). A sector is offered for release only after its last
       decode has reported, and its store is given to another decode only
       after ``rel_done``.

The decoder keeps the same rule as the detector array. A decode writes every
column block of its slot's extrinsic LLRs on ``dext`` and of its decision
store on ``ddec`` exactly once, in media order from block 0, and offers no
block before its start or after its report. It raises ``dec_done_valid`` only
in a cycle after the last block has been taken on both ports, never while a
block is still offered and never in the cycle in which one is taken. The
buffer writes a decoder block in the cycle after it takes it, and a read
accepted in or after that cycle returns the new word. Every word of the
decode can therefore be read from the cycle of ``dec_done_valid`` on, which is
what the next detector pass and the release rely on.

Column block ``b`` covers words ``12b`` to ``12b + 11`` (``drd_word``,
``dwr_word``) of a slot store and release words ``6b`` to ``6b + 5``
(``rrd_addr``) of a decision store. Release word ``6b + k`` holds bits
``64k`` to ``64k + 63`` of the ``ddec_data`` of block ``b``.

A flush does not reach a word that the buffer has already taken. That word is
still written, and the detector array takes no job of its slot until it is, so
it can never land over a word of the next sector in that slot.

Assertions check the first rule where the units meet, in every ``tb_top``
test. In the detector array, ``a_done_written``, ``a_cancel_written`` and
``a_job_written`` fail if a pass is reported, a cancel answered or a job
taken while a word of its slot was accepted in that cycle or waits unwritten.
In the buffer, ``a_dwr_waits`` and ``a_dwr_written`` check the ready rule that
the array relies on, and ``a_dld_after_dwr`` fails if a decoder load of a slot
is taken while an engine word of that slot is accepted or waiting. The buffer
also checks that no engine read of a slot is open while the decoder writes
the slot's extrinsic LLRs (``a_dext_apart``), and that no release read of a
store is open while the decoder writes its decisions (``a_ddec_apart``). The
scheduler's share of the order, a decode only after its pass and a pass only
after the decode (``a_dec_after_pass``, ``a_pass_after_dec``), is proved in
the formal work task.

Two checkers read only unit ports, so they stay bound when a unit is replaced
by its netlist. ``wp_ldpc_dec_order_chk``, bound to the decoder in ``tb_top``
and ``tb_ldpc``, follows each decode from its start. It fails if a block is
offered outside the decode or for another slot or store
(``a_dext_in_decode``, ``a_ddec_in_decode``), if the blocks are not taken in
media order from 0 (``a_dext_media_order``, ``a_ddec_media_order``), and if
``dec_done_valid`` comes while a block of its slot or store is offered or not
yet written, or before NB blocks have been taken on each port
(``a_done_ext_written``, ``a_done_ddec_written``, ``a_done_all_blocks``).
``wp_sbuf_order_chk``, bound to the buffer in ``tb_top``, works per column
block. It fails if a read is taken within the write latency of a write of
its block, or a write is taken while a read of its block is open, for engine
reads against ``dext`` writes (``a_drd_after_dext``, ``a_dext_after_drd``),
release reads against ``ddec`` writes (``a_rrd_after_ddec``,
``a_ddec_after_rrd``) and decoder loads against engine writes
(``a_dld_after_dwr_word``, ``a_dwr_after_dld``). It also keeps a copy of
every decision word written and checks that each release read returns the
word last written before the read was taken (``a_rrd_data``). The scheduler
takes a packet from a store only while no decode of that store is open, and
starts a decode on a store only while no packet of it is out
(``a_rel_after_dec``, ``a_dec_after_rel`` in its bound checker).

With a fault planted in a copy of the RTL that reports a pass once its last
window has started, ``clean_2g2_512`` fails on ``a_done_written``,
``a_dld_after_dwr`` and ``a_dext_apart``. The detector chapter gives the
faults that the ``tb_sova`` slow-writes cases catch. With only the
written-word rule of the detector array taken out, the whole ``tb_top`` CI set
passes with no assertion firing, so in those tests the array without that
rule keeps the order through the delay between its report and the decoder's
load alone.

Order queue
-----------

Every read-gate rising edge records one sector, with the next sequence number,
in an order queue of 16 entries. Sectors leave the queue, and appear on
``m_axis``, strictly in read-gate order. An entry records the sector's working
slot and decision store (either can be absent), its status and, for a run of
overruns, a count.

A sector is admitted as a normal entry while fewer than 12 entries are in use.
Beyond that it is an overrun, and the last four entries are kept for runs of
overruns. An overrun joins the newest entry if that entry is a run that holds
fewer than 65,535 sectors. Otherwise it starts a new run entry. The four newest
entries of a full queue are always runs, so an overrun is recorded whenever
fewer than 4 x 65,535 overruns wait. A run can mix sector sizes, because the
scheduler records the size of every read gate by its sequence number. Each
packet of a run therefore has its own sector's length as long as fewer than 256
sectors are outstanding, which is the range of the sequence number.

A sector of a run still waits for its own ``fe_done_valid``, like every other
sector. Each ``fe_done_valid`` of a gate that joined a run is counted on the
run's entry, and the run offers its next packet only while that count is above
zero. Each packet taken lowers both the count and the length of the run.

Slots and the front end
-----------------------

The binding is taken from ``zone_bind`` in the cycle of the read-gate rising
edge. The sector then waits for a working slot and takes the lowest free one, at
once if one is free. At most one sector waits at a time. A sector whose gate
rises while another is still waiting is an overrun with its own entry. A sector whose first beat arrives while it has no slot (and
``fe_wr_en`` is therefore low) is an overrun, and keeps its own entry with a
count of one. A beat already on its way to a slot in the cycle that
the slot is given to a new sector is dropped, so it never counts for that
sector.

The front-end sector is the oldest sector whose ``fe_done_valid`` has not yet
arrived. ``fe_wr_en`` and ``fe_wr_slot`` always name its slot, and each
``fe_done_valid`` is matched to the oldest read-gate edge that has not yet had
one. At most eight read gates can be waiting for their ``fe_done_valid``.
The first beat of a sector must come at least eight cycles after the previous
sector's ``fe_done_valid``.

``slot_words`` counts a word two cycles after the beat that completes it and is
reset to zero when the slot is given to a new sector. A held sector keeps its
count, so a retry can read its samples at once.

Global iterations
-----------------

A global iteration is a detector pass (one job) followed by a decode. The first
job of a sector is handed to the detector array at its first beat, with
``job_first`` set, and its windows start as words arrive. Later jobs follow the
end of the previous decode, with ``job_first`` clear.

A decode needs a decision store, which is taken when the decode is offered on
``dec_start`` and kept until the sector's packet has left. A sector without a
store may take one only if more stores are free than there are older
unfinished sectors that still have none. Every older sector can then always
get a store, so a held sector, a retry or the head of the queue never waits on
a newer sector. The decoder runs one sector at a time and is offered the
oldest sector that is ready and may take a store.

When the decode of global iteration g reports, the sector:

#. finishes as good if the decode converged,
#. finishes as not converged if it was cut, or if g has reached the global
   budget GBUD (a GBUD of zero counts as one),
#. otherwise starts global iteration g + 1.

Both the detector array and the decoder serve the oldest sector first. While
the decoder runs the oldest unfinished sector, and that decode is not its last
global iteration, ``res_active`` is set with ``res_slot`` naming it.
``res_cycles`` reads zero for three cycles after the ``dec_start``
handshake, then takes the value LBUD x ``dec_iter_cycles`` + 2 x NB + 32
(saturated to 65,535) and counts down by one each cycle to zero.

Cut
---

The cut frees a working slot for the next sector. It is checked on each
``fe_lead`` pulse. If no working slot is free and no cut is already running,
the oldest sector that holds a slot, is unfinished, has had its
``fe_done_valid`` and is neither held nor being retried is cut. If there is no
such sector nothing is cut.

.. list-table::
   :header-rows: 1

   * - State of the cut sector
     - Effect
     - Packet
   * - waiting for or in a detector pass of global iteration 1
     - windows cancelled (``det_cancel``)
     - zero payload, not converged, G = 0
   * - waiting for or in a detector pass of global iteration g > 1
     - windows cancelled
     - decisions of decode g - 1, not converged, G = g - 1
   * - waiting for the decoder after pass g
     - none
     - as the row above
   * - offered to or in decode g
     - ``dec_stop`` held until the decode reports
     - decisions of decode g, good if it converged, G = g

A cut sector always carries the cut bit and is never held. Its slot is free
once the cancel has completed or the decode has reported. You must set LEAD so
that this happens before the next sector's first beat, or that sector is an
overrun.

A sector whose ``fe_done_valid`` reports truncated while its first detector
pass runs has its windows cancelled the same way (``det_cancel``). That cancel
is not a cut. The packet leaves as truncated, with zero payload and without the
cut bit.

Hold, retry and release
-----------------------

With HOLD_EN set, a sector that ends not converged at its global budget (and
was not cut) keeps its working slot and its decision store. When it reaches
the head of the queue it is held: ``sch_held`` rises, ``sch_held_seq`` gives
its sequence number and the HOLD event pulses. HOLD_EN is sampled when the
sector ends, and a held sector stays held until a command, even if HOLD_EN is
cleared.

Every ``sch_cmd_valid`` is answered two cycles later by one ``sch_cmd_done``
pulse. ``sch_cmd_ok`` is low when no sector is held, and the command then has
no effect.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - RETRY
     - The held sector restarts at global iteration 1 with zero a priori, its
       format binding and the tuning part taken from ``retry_tune`` in the
       command cycle. It keeps its slot and store, its packet carries the retry
       bit, and G and L count the retry alone.
   * - RELEASE
     - The held sector leaves with its decisions and status, and its slot is
       freed.

A retried sector that ends not converged at the retry's global budget is held
again if HOLD_EN is set at that moment, and raises HOLD again. You can then
retry it with another retry set or release it. Because the format part and the
table banks of a held sector stay bound to it, and stay marked in
``bank_use``, a zone change to another sector size or another bank while a
retry is pending does not reach the held sector.

Later sectors keep running while a sector is held. They finish into the
decision stores and wait there, so you should stop reading on the HOLD
interrupt.

Packets
-------

A sector leaves when it is at the head of the queue, has finished, has had its
``fe_done_valid`` and is not held. Every sector of an overrun run is finished
from its gate, so a run gives one packet for each ``fe_done_valid`` counted on
it, in read-gate order. The release is given one job at a time and
the next is offered after ``rel_done``. ``rel_zero`` is set for every sector
without a decision store. A packet with a payload carries the format part of
its binding on ``rel_bind``, and a zero-payload packet carries only SIZE4K.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Cause
     - Payload
     - G, L, unsatisfied
   * - good (0)
     - last decode converged
     - decisions
     - of the last decode
   * - not converged (1)
     - budget reached, or cut
     - decisions, or zero if cut before the first decode
     - of the last decode, or zero
   * - no sync (2)
     - ``fe_done_status`` no sync
     - zero
     - zero
   * - truncated (3)
     - ``fe_done_status`` truncated
     - zero
     - zero
   * - overrun (4)
     - no slot at the first beat, or queue nearly full at the gate
     - zero
     - zero
   * - flushed (5)
     - in flight at a datapath flush
     - zero, or the beats sent before the flush for the packet in the release
     - zero, or of the last decode for the packet in the release

The backup and TA bits come from the sector's ``fe_done_valid`` and are zero
for a sector recorded on an overrun run. This holds for every outcome,
including an overrun with its own entry and a flushed packet. The
invalid-codeword bit is added by the release.

Datapath flush
--------------

``dp_flush`` ends every sector in flight. The packet that the release has
accepted finishes as flushed in the release, unless its TLAST beat is already
on ``m_axis``, and its store stays taken until ``rel_done``. It keeps every
status field but the outcome, and its first beat can still be several
cycles away (interface specification, Datapath flush). Every other sector
in the queue, runs included, becomes a zero-payload flushed packet and still
waits for its ``fe_done_valid``. A run keeps the number of its flushed sectors,
and overruns that join it after the flush leave behind them as overrun packets.
Slots, stores, the waiting sector, holds, cancels and ``slot_words`` are
cleared, and any offer on ``job``, ``dec_start`` or ``rel`` is withdrawn
without a handshake, so none completes in the flush cycle or the cycle after.
No ``det_cancel`` is sent in those two cycles either, so every cancel pulse
reaches the detector after the flush has cleared it and is answered. A sector
whose read gate rises in the flush cycle is not flushed. A command in the flush
cycle is answered with ``sch_cmd_ok`` low.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses when
   * - DONE
     - ``rel_done`` of any packet
   * - FAIL
     - ``rel_done`` of a packet whose TLAST beat carries an outcome other
       than good (``rel_outcome``)
   * - HOLD
     - a sector becomes held
   * - OVERRUN
     - a sector is recorded as an overrun
   * - NOSYNC
     - ``fe_done_valid`` reports no sync
   * - FLUSH
     - two cycles after ``dp_flush``

``met_sec_valid`` pulses once per packet when the release accepts it, with its
G, L and whether its outcome at that hand-over is not good. ``sch_busy`` is set while the queue
holds a sector or a packet is in the release. ``bank_use`` marks every table
bank named by a sector that holds a slot or a store, or waits for a slot (the
codebook and branch banks only when enabled). A new sector's banks are marked
from the second cycle after its read-gate edge. Until then the active or
armed set names them, so a bank that a read gate binds counts as in use from
the edge even when a COMMIT and a ``wgate`` edge replace both sets right after
it.

Interface assumptions
---------------------

The scheduler relies on these behaviours of the neighbouring units.

* ``det_cancel_done`` pulses once for every ``det_cancel``, including when the
  job has already ended, and no ``job_done_valid`` for that slot follows it.
  After ``dp_flush`` neither pulse comes for work issued before the flush.
* ``dec_done_valid`` comes in a cycle after the last ``dext`` and ``ddec``
  transfer of the decode, once every block of it has been written.
* ``rel_outcome`` is the outcome field of the beat on ``m_axis`` and is read
  in the cycle of ``rel_done``.
* ``fe_done_valid`` comes after the last beat of its sector.
* ``job_done_valid`` and ``det_cancel_done`` come after the buffer has written
  every engine word of the slot.

Cases settled in review
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Rule
     - Status
   * - A held sector keeps a store while newer sectors fill the rest and one
       of them holds the decoder waiting for a store
     - A store is taken before a decode is offered, and only while more stores
       are free than older sectors without one.
     - fixed
   * - With hold on, a held sector keeps its slot so the cut never sees four
       unfinished sectors
     - The cut fires when no slot is free, takes the oldest sector that is not
       held, and a cut sector is never held.
     - fixed
   * - The queue fills with no-sync sectors, and merged overruns lose their
       size
     - Normal entries stop at 12 of 16, and the size of every sector is kept
       by sequence number.
     - fixed
   * - A flush of a full queue closes its runs, and the next read gate finds
       no entry
     - A run keeps a count of its flushed sectors and takes overruns after
       the flush.
     - fixed
   * - A cancel chosen in the ``dp_flush`` cycle leaves in the cycle after,
       and its late answer closes a newer cancel
     - No cancel is issued in the ``dp_flush`` cycle.
     - fixed
   * - A run of overruns reaches the head while its sectors are still on the
       media, and a 4 KiB packet of the run is released before its
       ``fe_done_valid``
     - A run counts the ``fe_done_valid`` reports of its gates, and each of its
       packets waits for its own.
     - fixed
