LDPC decoder
============

The LDPC decoder (``wp_ldpc_dec``) runs the local iterations of one sector at a
time. It loads the detector LLRs of a working slot into its posterior (APP)
memory, runs layered normalized min-sum over the edge list bound to the sector,
and ends with a final pass that writes the extrinsic LLRs back to the slot and
the hard decisions to the sector's decision store. The arithmetic is the one
given in the interface specification, section Soft information and decoding,
and the decoder matches the reference model bit for bit.

The datapath is 384 lanes wide, one lane per row of a circulant, and takes one
edge (one circulant) per cycle. Each cycle one column block is read from the
APP memory, rotated into check-row order, reduced by its old check message and
fed to the check-node update of all 384 rows. When a layer has been read, a
second pipeline adds the new messages, rotates the values back and writes them
to the APP memory while the next layer is being read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``wp_ldpc_dec``
     - Decode sequence, load and final-pass ports, layer interlock, stop
       rule, counters.
   * - ``wp_ldpc_edges``
     - Both edge-list banks, table-bus writes, edge prefetch with position and
       layer numbering.
   * - ``wp_ldpc_read``
     - Read half of the layer pipeline: rotation, old message, check-node
       update, row parity, edge signs and compressed check messages.
   * - ``wp_ldpc_write``
     - Write-back buffer and write half: new message, APP update, inverse
       rotation, changed hard decisions.
   * - ``wp_ldpc_rotate``, ``wp_ldpc_rotate_stage``
     - Barrel rotation by 0 to 383 lanes in three registered stages of three
       levels each.
   * - ``wp_ldpc_layout``
     - Media block to column mapping, pad position and parity index, stepped
       once per block.
   * - ``wp_ldpc_mask``, ``wp_ldpc_pattern``
     - Lanes of a parity block that the parity pattern inverts, from the
       pattern table that ``rtl/gen/gen_parity_pattern.py`` generates. The
       encoder uses the same mask.
   * - ``wp_ldpc_final``
     - Extrinsic and hard decision of a block, zero flags of its APP word and
       the six-entry output queue.
   * - ``wp_ldpc_popcount``
     - Count of unsatisfied rows of a layer.

Decode sequence
---------------

A decode starts when ``dec_start_valid`` is accepted. The decoder takes the
slot, the decision store and the binding fields NB, MB, PPER, EBANK, CODED and
LBUD, and clears its check messages. It then runs the following phases.

#. Load. The decoder requests every media block of the slot on ``dld_*`` in
   media order and writes each response to the APP word of the block's column.
   A lane of a parity block whose pattern bit is one (interface
   specification, Parity pattern) loads the negated LLR. Pad bits (systematic
   positions at or beyond CODED) load +255.
#. Iterate. The layers run in order, one local iteration after the other,
   until the stop rule holds, LBUD iterations have run, or the current
   iteration ends after ``dec_stop`` was seen.
#. Syndrome pass. If the decode did not stop on the rule, the decoder reads
   every edge once more without writing and counts the unsatisfied rows, those
   with odd parity or a zero APP value.
   A decode that stops on the rule has no unsatisfied row, so it skips this
   pass. A zero LBUD goes from the load straight to this pass.
#. Final pass. The decoder requests the slot's LLRs again on ``dld_*`` and
   reads the APP word of each block's column as its response arrives. It
   writes ``sat6(APP - LLR)`` (+31 on pad bits) on ``dext_*``, with the LLR
   and the result both negated in the lanes that the load negated, and the
   signs of the APP values on ``ddec_*``, block by block in media order. It
   also tests each APP word for zero values (see `Unsatisfied count`_).

An entry of the edge list that the bound code cannot use ends the decode
early, as described in `Edge-list errors`_.

``dec_done_valid`` pulses once in the cycle after the last block has been taken
on both output ports, and ``dec_start_ready`` is high again in that cycle, so
a waiting start is taken at once.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Signal
     - Direction
     - Meaning
   * - ``dec_start_valid``, ``dec_start_ready``, ``dec_slot``, ``dec_store``,
       ``dec_bind``
     - in, out
     - Start handshake. Ready is high only while the decoder is idle and out
       of reset.
   * - ``dec_stop``
     - in
     - Level, sampled every cycle of a decode. Once seen, the decode ends at
       the end of the local iteration in progress, or after the first local
       iteration if it is seen during the load.
   * - ``dec_done_valid``
     - out
     - One-cycle pulse per decode. Never raised for a decode ended by
       ``dp_flush`` or reset.
   * - ``dec_done_conv``, ``dec_done_iters``, ``dec_done_unsat``
     - out
     - Converged (no unsatisfied check), local iterations run, and the
       count of unsatisfied checks: the unsatisfied rows plus the columns
       outside all check rows whose final APP word holds a zero, or 4,095
       after an edge-list error. Valid from the done pulse until the next
       start.
   * - ``dec_done_stalls``
     - out
     - Interlock stall cycles of the decode, saturating at 65,535.
   * - ``dec_iter_cycles``
     - out
     - Cycles of the last completed local iteration.
   * - ``dld_*``
     - out, in
     - Block requests with valid/ready. Responses come in request order, one
       per cycle at most, and are always accepted.
   * - ``dext_*``, ``ddec_*``
     - out, in
     - Extrinsic block and decision block with valid/ready. Both ports
       present the same block, each may take it in a different cycle, and the
       next block follows when both have taken it.
   * - ``tbl_wr_*``
     - in
     - Edge-list writes (``tbl_wr_sel`` = 0), entry index in ``tbl_wr_addr``.
   * - ``dp_flush``
     - in
     - Ends the decode in the next cycle with no done pulse. The edge lists
       are kept.

In the final pass the decoder holds at most six blocks between a request and
its delivery, so a response never finds the output queue full. The pass moves
one block per cycle when each load response arrives at most three cycles after
its request was taken, which is the latency of the sector buffer. With a
longer latency ``L`` it moves six blocks every ``L + 3`` cycles.

The parity pattern costs no cycle in either pass. ``wp_ldpc_layout`` gives the
parity index of the block that the next response belongs to, and the decoder
negates the patterned lanes of the response before its capture register. The
captured LLRs are therefore the decoder's input LLRs in both passes. In the
patterned lanes the final pass swaps the operands of its subtractor and forms
``sat6(input - APP)``, which equals ``-sat6(APP - input)`` because the
saturation is symmetric.

A flush ends the loads in flight with the decode. The decoder ignores a load
response that arrives in the ``dp_flush`` cycle, and no response may arrive
after that cycle for a load taken in it or before it. The sector buffer drops
these responses (scheduler chapter, Sector buffer), so a decode started in the
cycle after the flush counts only its own blocks.

Layer pipeline
--------------

Stage numbers count cycles from the cycle in which an edge is issued (its APP
read is sent to the memory). The write half starts when the last edge of a
layer leaves the check-node update.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Issue the edge: APP read of its column, set its scoreboard bit.
   * - 1, 2, 3
     - Rotate the column by the edge shift (levels 0-2, 3-5, 6-8). In cycle 2
       read the edge's message signs and, for the first edge of a layer, the
       layer's compressed messages. In cycle 3 rebuild the old message.
   * - 4
     - ``t = sat9(q - R)`` and ``min(|t|, 31)``. Push ``t``, the hard decision
       of ``q`` and the edge fields into the write-back buffer. Add the hard
       decision into the row parity of the layer. In the syndrome pass, also
       mark the row if ``q`` is zero.
   * - 5
     - Update min1, min2, index and sign product. On the last edge of the
       layer, scale both magnitudes by 3/4, hand the result to the write half,
       store the scaled magnitudes and the index in the message memory and
       test the row parity.
   * - 5 + p
     - Write half, edge ``p`` of the layer: read the write-back buffer.
   * - 6 + p
     - New message, ``sat9(t + R_new)``, changed hard decision or zero
       result.
   * - 7 + p
     - Store the message signs of the edge. Inverse rotation levels 0-2.
   * - 8 + p, 9 + p
     - Inverse rotation levels 3-5 and 6-8.
   * - 10 + p
     - APP write of the column, clear its scoreboard bit.

A column written back by edge ``p`` of one layer can therefore be read again
at the earliest 11 + ``p`` cycles after the last edge of that layer was
issued. The check messages are kept compressed per layer and lane (the two
scaled magnitudes and the index, 16 bits) with one sign per edge and lane. A
layer's messages count as zero until the layer has been written back once in
the decode, so the memories are never cleared.

Layer interlock
---------------

An edge waits at issue, and the cycle counts as a stall, while any of these
holds.

* Scoreboard. Its column was read by an earlier edge whose write-back has not
  landed.
* Layer end. It is the last edge of a layer and the write half has not yet
  finished the previous layer. This keeps the held result of the previous
  layer until its last edge has used it, and costs a stall only where a layer
  has fewer edges than the layer before it.
* Iteration decision. It is the last edge of layer 0 in an iteration whose
  predecessor has not been decided, and the decision is more than four
  cycles away. The first layer of the next iteration is read while the
  previous iteration is written back, and nothing of it is handed over or
  written until the stop rule has been evaluated. A decode that stops drops
  these reads. The decision comes three cycles after the write half reads
  its last entry of the iteration, and the hold ends one cycle before that
  read.
* Buffer full. The write-back buffer (64 entries) holds an entry for every
  edge issued and not yet taken by the write half. It holds at most about ten
  entries more than the longest layer, so this stall only occurs in layers of
  more than about 54 edges. An entry counts from the end of its issue cycle
  to the end of the cycle in which the write half reads it, and the stall
  holds in a cycle that starts with 64 entries counted.

``dec_done_stalls`` counts the cycles of the iteration phase in which the
entry at the head of the prefetch queue is not issued. The iteration phase
starts two cycles after the last load response and ends with the cycle of the
stop decision, both included. Reads of the next iteration that wait and are
then dropped by the stop therefore count up to and including the decision
cycle. The load, the drain and the syndrome pass count nothing, and the first
reads after the load never wait on its APP writes, which have all landed. In
a decode that ends with an edge-list error, the cycle in which the error entry
is at the head counts once. A decode ended by ``dp_flush`` or reset has no
done pulse and reports nothing, and a decode ended by ``dec_stop`` reports its
stalls with its done pulse. The metrics MET_STALL_LAST and MET_STALL_TOTAL take
``dec_done_stalls`` in the cycle of the done pulse.

The messages of a layer are stored five cycles after its last edge is issued
and read again two cycles after its next first edge. Every layer has at least
two edges of the dual-diagonal part and a code has at least three layers, so
at least four other edges lie between the two and no hold is needed. The
checker asserts this order.

The ordering rule of the edge list (the column a layer shares with the next
layer first, the column it shares with the previous layer last) keeps the
scoreboard stalls of the dual-diagonal part at zero. Each column may appear
only once in a layer. A column listed twice is an edge-list error, because its
second read would wait for a write-back that needs the whole layer to be read.

Stop rule and cut
-----------------

The decoder evaluates the stop rule when the last edge of the last layer has
passed the new-message stage. The rule holds when no layer read an odd row
parity in the iteration and no write-back changed a hard decision or wrote a
zero APP value. A decode that stops on the rule therefore ends with every APP
value of its rows nonzero and every row satisfied. The
decoder then also ends the decode if LBUD iterations have run or ``dec_stop``
has been seen since the start. ``dec_stop`` raised while the reads of the next
iteration have already begun still ends the decode after the iteration being
written back, because those reads are dropped.

The rule looks at the check rows alone. A column that no edge of the first MB
layers names is neither read nor written by the layers and keeps its input
LLRs, so more iterations cannot change it. A decode that stops on the rule
still reports a nonzero count when such a column holds a zero value.

Unsatisfied count
-----------------

The count on ``dec_done_unsat`` is the number of unsatisfied rows that the
syndrome pass finds plus one for every block of the final pass whose APP word
holds a zero value in a column outside all check rows. A decode that stops on
the rule has no syndrome pass, and its count comes from the final pass alone.
``dec_done_conv`` is high when the count is zero.

The decoder knows the columns outside the check rows from a coverage register
of one bit per column. The start clears the register, and every edge issued in
the iteration or syndrome phase sets the bit of its column. Before the final
pass, every decode without an edge-list error has issued each edge of the
first MB layers, in its first local iteration or in the syndrome pass. This
holds for a zero LBUD, which runs the syndrome pass, and for a decode that
stops in its first iteration, on the rule or on ``dec_stop`` seen during the
load, because the decision follows the last edge of that iteration. Issued
edges come only from the first MB layers, so the register then holds exactly
their columns.

The zero test is split over two cycles behind the APP read, to keep it off the
path from the APP macro through the final-pass subtractors.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Load response of the block, APP read of its column.
   * - 1
     - The block enters the output queue. Register one zero flag per group of
       eight lanes and the coverage bit of the column.
   * - 2
     - Add one to the count if a flag is set and the column is not covered.
       The entry leaves the queue in this cycle at the earliest.
   * - 3
     - Earliest done pulse, which follows the pop of the last entry.

The count of the last block is therefore in place by the done pulse whatever
the output ports do. Pad lanes load +255 and are never zero in a column that
the layers do not write.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Memory
     - Words x bits
     - Contents
   * - APP
     - 96 x 3,456
     - Posterior values of a column, lane ``r`` at bits ``9r+8:9r``.
   * - Write-back buffer
     - 64 x 3,867
     - ``t`` and the hard decision of ``q`` per lane, with column, shift,
       edge index and layer flags. The position of an entry in its layer is
       counted by the write half, which reads a layer in order.
   * - Message signs
     - 512 x 384
     - Sign of the newest message of each edge and lane.
   * - Check messages
     - 8 x 6,144
     - Scaled min1 and min2 and the index of each layer and lane.
   * - Edge lists
     - 1,024 x 17
     - Both banks, bank in the top address bit.

Every memory sits behind ``wp_ram_1r1w``. In no cycle are one address of a
memory both read and written. The final-pass queue (6 x 2,695 bits) and the
coverage register (96 bits) are held in flops.

Edge lists
----------

An edge-list write with ``tbl_wr_addr`` below 512 stores shift, column and
layer-end flag at that entry of bank ``tbl_wr_bank``. Other addresses are
ignored, including the EDGE_PARAM word (``tbl_wr_addr`` = 10'h3FF), because
the decoder needs neither PSHIFT nor PROW. The prefetch reads entries from 0
and counts layer ends, and after the MB-th layer end it continues from entry
0, so entries beyond the last layer are never read. The control unit keeps a
bank from being loaded while a decode uses it.

In the cycle after each edge-list write to entry ``k`` below 511, the decoder
writes an end marker (column 127, shift 0, no layer-end flag) to entry
``k + 1`` of the same bank. Entries are loaded in ascending order, so the next
write of the load replaces the marker, and a loaded list is followed by a
marker unless it fills the bank. A list with fewer layers than MB therefore
ends on the marker and not on the entries of an older, longer list. The
marker's valid bit has no reset term, so the marker is still written when
reset starts in the cycle after its entry.

Edge-list errors
----------------

The prefetch checks every entry it reads against the bound NB and the
entries before it in the same layer. The entry is an edge-list error when

* its column is NB or more (the end marker included),
* its column was read earlier in the same layer,
* it is the 64th entry of its layer and has no layer-end flag, or
* it ends a layer of one entry.

These are the lists with which the decoder would otherwise stall for good or
read messages out of order. Because MB is at most 8 and a layer is cut at 64
entries, the walk meets an error before it could pass the end of the bank.

A flagged entry is never issued. When it reaches the head of the prefetch
queue in the iteration or syndrome phase, the decoder ends the decode at once.
It drops the reads in the layer pipeline and the write half, reloads the
slot's LLRs into the APP memory and runs the final pass on them. The outputs
on ``dext_*`` and ``ddec_*`` are those of a decode with an LBUD of zero, and
``dec_done`` reports not converged, zero local iterations and a count of
4,095. No decode can reach that count, which is at most
8 x 384 + 96 = 3,168. The error entry lies ahead of the last edge of the first
iteration, so the decode always ends in its first local iteration. The list
does not change while a zone uses its bank, so every decode of the sector
ends in the same way.

Measured figures
----------------

The figures below are printed by ``make bench-tb_ldpc``. The budget runs use
buffer ports that are always ready with a load latency of three cycles. The
stalls per layer are all interlock stalls of the decode divided by the layers
run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test code
     - Edges
     - Cycles per local iteration
     - Stalls per layer
   * - 4 KiB (8 x 96), ordered
     - 281
     - 285
     - 0.5
   * - 512 bytes (4 x 16), ordered
     - 45
     - 76
     - 7.8
   * - 4 KiB, badly ordered
     - 281
     - 634
     - 44.1
   * - 512 bytes, badly ordered
     - 45
     - 126
     - 20.1

For the ordered 4 KiB code the four stalls of an iteration are one layer-end
stall and three cycles of iteration decision, with no scoreboard stall. For
the ordered 512-byte code they are 31 scoreboard stalls, because its short
layers share most systematic columns with their neighbours.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Decode
     - Cycles
   * - 4 KiB, one global of five local iterations that does not converge
     - 1,960 (load 100, iterations 1,464, drain 3, syndrome 290, final 101)
   * - 4 KiB, converging after three local iterations
     - 1,100
   * - 512 bytes, one global of five local iterations that does not converge
     - 491

The architecture budget of about 2,600 cycles for a 4 KiB global with five
local iterations is met. A 4 KiB decode that does not converge spends one
extra iteration time on the syndrome pass.

Verification
------------

The unit bench ``tb_ldpc`` drives the decoder with random ready on all buffer
ports and random load latency, compares every extrinsic LLR, every hard
decision, the iteration count, the unsatisfied-row count and the converged
flag with the reference model, and checks that every block is written once
on each port. It covers noiseless sectors, noisy sectors that converge and
that do not, sectors erased to LLR 0 wholly or all but their first bits, which
must end not converged, noisy sectors with an erased burst that the decode
recovers, two noisy sectors that converge only after a late write-back has
left a zero APP value, random LLRs, a stop request, a zero local budget, back-to-back
decodes, a flush and a reset in mid-decode followed by a start in the first
cycle after them, other parity periods and pad lengths, a slow buffer, an
edge-list load into the other bank during a decode, both badly ordered codes,
and a code at the edge limits (eight layers of 64 edges, 512 edges) that the
bench builds itself.

Three tests load lists that break the rules of `Edge-list errors`_ and
compare the outputs with the model's decode with an LBUD of zero.
``list_short`` loads lists of fewer layers than MB over an older list of the
same code and over a 4 KiB list, with a zero and a nonzero budget, and a list
cut by reset in the cycle after its last entry write. ``list_column`` names
column NB in a middle layer of the 512-byte code and column 100 in the last
entry of the 4 KiB code. ``list_layers`` lists a column twice in a layer, a
layer of one edge and a layer of 65 edges. Each test then reloads the test
codes and decodes a sector normally. The checker ``wp_ldpc_dec_chk`` asserts
the handshakes, a single done pulse, the binding limits, the scoreboard (no
column read before its write-back), the order of message writes and reads,
the write-back handover, the buffer and queue bounds and the absence of
read-write collisions in the memories. It asserts that a decode reported
converged read no zero APP value in its final pass. It rebuilds
the edge-list rules from the issued edges, checks that no issued edge lies
beyond the entry last written to its bank on the table bus, and checks the
report of an edge-list error. It also asserts that the registered control
copies of the APP, sign, message and write-back buffer macros agree, because
the simulation model of the RAM wrapper uses only the first copy, and that no
load response holds the LLR -32, whose negation would overflow. The checker
``wp_ldpc_mask_chk`` rebuilds the parity pattern from its LFSR and compares
the mask of the load, of the final pass and of the encoder with it. The bench
also writes the other tables during a decode and checks that the edge lists
are unchanged.

The bench does not cover a binding outside the limits (MB below 3 or above 8,
NB above 96 or not above MB). The checker flags such a binding.
