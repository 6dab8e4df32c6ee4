Interface specification
=======================

Waipu-RDC is the read/write channel core of a perpendicular-recording disk
controller. It takes four 6-bit ADC samples per cycle, recovers timing and
gain, equalizes, frames each sector, detects it with soft-output detectors and
decodes it with an LDPC decoder, iterating between the two, and hands the user
data out on a 64-bit AXI4-Stream port with the sector's status in TUSER. The
write path encodes user data from a second AXI4-Stream port for the write PHY.
Firmware programs the core through APB4.

This document defines everything that you can see at the ports and registers.
The arithmetic of each processing stage, which the bit-true model follows, is
defined in the datapath chapters listed under `Processing definitions`_, and the
iteration and release rules in the scheduler chapter.

Clock and reset
---------------

The core has one clock, ``clk``, at 600 MHz (period 1,667 ps). Every port is
synchronous to its rising edge. There is one reset, ``rst_n``, which is
synchronous and active low. The core has no other clock domain, so a reset of
``rst_n`` is the reset of the whole block.

While ``rst_n`` is low the core accepts no transfer on any port.

* ``m_axis_tvalid`` and ``irq`` are low.
* ``s_axis_tready`` is low.
* ``wphy_valid`` is low.
* An APB access completes with ``s_apb_pready`` and ``s_apb_pslverr`` high and
  has no effect.

Reset clears every register to the value in the register map, closes every
table bank, discards every sector in flight and restarts the sector sequence
number at zero. It does not clear the table memories. A packet that was in
progress on ``m_axis`` simply stops, without TLAST, so the receiver must drop a
partial packet when it sees the core go through reset. The first cycle after
``rst_n`` rises is a normal cycle in which every port can transfer, and an APB
access in that cycle behaves like any other.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Core clock, 600 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``adc_data``
     - in
     - 24
     - Four two's-complement 6-bit ADC samples per cycle, always valid. Sample
       0, the earliest, is in bits [5:0].
   * - ``rgate``
     - in
     - 1
     - Read gate from the formatter. Each rising edge starts one sector.
   * - ``wgate``
     - in
     - 1
     - Write gate from the formatter. Each rising edge starts one written
       sector.
   * - ``m_axis_tdata``
     - out
     - 64
     - Read user data. Stream bit ``i`` of a sector is bit ``i mod 64`` of
       beat ``floor(i/64)``.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a sector.
   * - ``m_axis_tuser``
     - out
     - 40
     - Sector status, see `Sector status`_.
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake.
   * - ``s_axis_tdata``, ``s_axis_tlast``
     - in
     - 64, 1
     - Write user data, one packet per sector, same bit order as ``m_axis``.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - AXI4-Stream handshake.
   * - ``wphy_pull``
     - in
     - 1
     - The write PHY takes the four bits on ``wphy_nrz`` in this cycle.
   * - ``wphy_valid``
     - out
     - 1
     - ``wphy_nrz`` and ``wphy_precomp`` hold data.
   * - ``wphy_nrz``
     - out
     - 4
     - Four NRZ bits, bit 0 written first.
   * - ``wphy_precomp``
     - out
     - 12
     - A 3-bit precompensation code for each bit, bit ``i``'s code in
       ``[3i+2:3i]``.
   * - ``s_apb_*``
     - in/out
     -
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr`` (16 bits, byte
       address), ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3, ignored),
       ``prdata`` (32), ``pready``, ``pslverr``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is pending.

Both AXI4-Stream ports follow the AXI4-Stream rules. ``m_axis_tvalid`` never
waits for ``m_axis_tready``, and the payload is stable while TVALID is high and
TREADY is low. The core has no TKEEP, TSTRB, TID or TDEST, and every beat is a
full 64-bit beat.

Port timing
~~~~~~~~~~~

The latest times count from the rising edge of ``clk`` at the core's ``clk``
port, before the core's clock tree. The earliest input change counts from the
clock of the core's earliest flop.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Ports
     - Requirement
     - Time after the rising edge of ``clk``
   * - Every input but ``clk``
     - Latest arrival (setup)
     - 500 ps (30% of the period) after the edge at the ``clk`` port
   * - Every input but ``clk``
     - Earliest change (hold)
     - 5 ps, counted from the clock of the core's earliest flop at the fast
       corner
   * - Every output
     - Stable by
     - 1,167 ps (the period less 500 ps) after the edge at the ``clk`` port
   * - Every output
     - Earliest change
     - 0 ps

The latest times were signed off unit by unit, each unit with its own clock
tree. At the slow corner these trees delay the edge from the ``clk`` port to
the flops by 75 to 426 ps as estimated after clock tree synthesis, and by
somewhat less once routed (implementation chapter, Clock insertion delay). The figures therefore assume that the core's clock
tree delays the edge to each unit's flops as that unit's own tree does. Where
it delays the edge more, the inputs of that unit gain the difference and its
outputs come that much later, and where it delays the edge less, the reverse
holds. A flop of yours that sees the edge one insertion delay after the core's
``clk`` port has 500 ps less that delay to deliver an input.

The inputs include ``rst_n``, which is timed like any other input. The hold
figure assumes that the flops in your logic that launch the core's inputs hang
from the same balanced clock tree as the core's flops, receive the edge no
more than 35 ps before the core's earliest flop, and have a clock-to-output
time of at least 40 ps, both at the fast corner. Where a launching flop's
clock arrives earlier, you must add delay to its path. An output can change
at the edge itself, so your capturing flops must meet their hold time on
their own.

Sector format
-------------

A sector on the media is written and read as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Length
     - Content
   * - Preamble
     - PRE_LEN bits
     - Period-4 pattern ``1100`` repeated. The default length is 128 bits.
   * - Primary sync mark
     - 16 bits
     - SYNC_PRI, most significant bit first.
   * - Backup sync mark
     - 16 bits
     - SYNC_BAK, most significant bit first. It starts BAK_OFF bits after the
       start of the primary mark.
   * - Codeword
     - ``nb`` x 384 bits
     - The LDPC codeword in media order. Media bit 0 follows the last bit of
       the backup mark.
   * - Postamble
     - any
     - Ignored by the read path.

The read gate must rise while the first four preamble bits are on the head
(preamble bits 0 to 3), because the timing and framing stages measure the
preamble from the bits that follow. The framer searches for the
primary mark within SYNC_WIN bit positions after the preamble has been
qualified, and for the backup mark at its fixed offset. The codeword start is
derived from whichever mark is found first, with the primary mark preferred.
After a primary mark is found, the backup mark is also compared at its
expected place and at the two positions on either side. If it fits better one
or two bits away, the marks disagree and the sector has no sync, so that it
does not spend its iteration budget on a codeword that cannot decode (see
`Parity pattern`_). The exact rules are in the framing chapter.

Codeword layout
~~~~~~~~~~~~~~~

A codeword has ``nb`` column blocks of Z = 384 bits (``nb`` at most 96). Of
these, ``mb`` (at most 8) are parity blocks and the rest are systematic blocks.
The zone's parity period PPER places them in media order.

* With PPER = 0, the ``nb - mb`` systematic blocks come first and the ``mb``
  parity blocks follow.
* With PPER = P, one parity block follows every P systematic blocks until all
  parity blocks are placed. Parity blocks still unplaced when the systematic
  blocks run out follow at the end.

The LDPC column of a media block is its rank among the blocks of its kind.
Systematic blocks are columns 0 to ``nb - mb - 1`` and parity blocks are
columns ``nb - mb`` to ``nb - 1``, each in media order.

The systematic blocks, taken in media order, form the systematic region of
``(nb - mb) x 384`` bits. It holds CODED coded bits followed by zero pad up to
the end of the region. The decoder treats pad bits as known zeros.

Parity pattern
~~~~~~~~~~~~~~

The parity blocks are written inverted wherever a fixed pattern is one. Bit
``r`` of parity column ``nb - mb + j`` (``j`` from 0 to ``mb - 1``) goes to the
media as ``P_j(r) xor q(384 j + r)``. The pattern ``q`` comes from a 15-bit
Fibonacci LFSR that is loaded with ``15'h7FFF`` before ``q(0)``. ``q(n)`` is
bit 14 of the register before the n-th shift, and each shift moves the
register left by one and enters ``s[14] ^ s[13]`` into bit 0. The pattern is
the same in every sector and zone, whatever SCR_EN, BC_EN and PRE_EN are.

The pattern is needed because rotating every column block of a quasi-cyclic
codeword by the same amount gives another codeword, and the blocks lie on the
media one after another. A codeword framed ``d`` bits off would otherwise
differ from a codeword only in about ``d`` bits at each block boundary and
could decode as good with other data. With the pattern, about half of the
parity bits of such a codeword are wrong, so it does not converge and leaves
as not converged. Systematic bits are not inverted, because the block code
constrains them on the media.

Below, ``m(k)`` is media codeword bit ``k`` as written, that is ``c(k)`` in a
systematic block and ``c(k) xor q(384 j + r)`` at bit ``r`` of parity column
``nb - mb + j``. ``p(k)`` is 1 exactly for the parity bits with ``q = 1``.

User data, scrambler and block code
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sector carries D user bits, 32,768 for a 4 KiB sector (SIZE4K = 1) and 4,096
for a 512-byte sector. The user stream ``u(0) .. u(D-1)`` is scrambled into
``v(i) = u(i) xor s(i)``. The scrambler is a 16-bit Fibonacci LFSR that is
loaded with SCR_SEED before bit 0 (a zero seed loads ``16'hFFFF``). ``s(i)`` is
bit 15 of the register before the i-th shift. Each shift moves the register
left by one and enters ``s[15] ^ s[13] ^ s[12] ^ s[10]`` into bit 0. With
SCR_EN = 0 the scrambler is bypassed.

With BC_EN = 0 the coded bits are ``v(0) .. v(D-1)`` and CODED must equal D.
With BC_EN = 1 the stream ``v`` is cut into ``ceil(D/m)`` words of ``m`` bits,
the last one padded with zeros. The first bit of a word is its most significant
bit. The forward table maps each word to an ``n``-bit codeword whose most
significant bit is written first. CODED must then equal ``ceil(D/m) x n``,
which firmware computes. ``m`` is at most 8 and ``n`` at most 10.

On the read side the inverse table maps each received ``n``-bit word to ``m``
bits and a valid flag. A word that is not in the codebook decodes to ``m`` zero
bits and sets the invalid-codeword flag of the sector.

With PRE_EN = 1 the media carries the precoded sequence
``x(k) = m(k) xor x(k-1)``, with ``x(-1)`` taken from the last bit of the
backup mark, and with PRE_EN = 0 it carries ``x(k) = m(k)``. The detector
labels its branches with ``m`` and reports LLRs for ``m``. The decoder inverts
the LLRs of the bits with ``p(k) = 1`` as it loads them, so the decoder and
the release always work on codeword bits ``c``.

LDPC code conventions
~~~~~~~~~~~~~~~~~~~~~

The parity-check matrix is quasi-cyclic with circulants of size 384. A
circulant with shift ``s`` connects check row ``r`` of its block row to bit
``(r + s) mod 384`` of its column block.

The base matrix is loaded as an edge list in layer order, one entry per
non-zero circulant. Layer ``l`` is block row ``l``. Each entry holds the column
(0 to ``nb - 1``), the shift and a layer-end flag, which is set on the last
entry of each layer. A code has at most 512 edges, at most 64 edges in one
layer and at most ``mb`` = 8 layers. Every layer has at least two edges, and a
column appears at most once in a layer.

To decode a read sector, the decoder uses the first MB layers of the list in
bank EBANK. For the decoder the list ends at the entry after the one written
last, so the entries of an earlier, longer load never extend a shorter list.
If the list has fewer than MB layers, or its first MB layers name a column at
or beyond NB, list a column twice in one layer or hold a layer of one edge or
of more than 64 edges, every decode that uses the list ends with an edge-list
error (see `Error cases`_).

The parity part is dual-diagonal in the IEEE 802.11n form. Column ``nb - mb``
has weight 3 with the same shift PSHIFT in the first and last block rows and
shift 0 in block row PROW. Column ``nb - mb + j`` for ``j`` >= 1 has shift 0 in
block rows ``j - 1`` and ``j``. PSHIFT and PROW are loaded with the edge list.

The decoder's layer interlock stalls a layer that reads a column whose update
by the previous layer has not been written back. To keep these stalls short,
order the entries of each layer as follows. The column that the layer shares
with the next layer comes first, and the column it shares with the previous
layer comes last. A badly ordered edge list still decodes correctly, only more
slowly.

Soft information and decoding
-----------------------------

LLRs are 6-bit two's-complement values in the symmetric range -31 to +31. A
positive LLR favours bit 0, and the hard decision of an LLR or posterior value
is 1 exactly when it is negative.

The detector's output for a sector is its extrinsic LLR (a posteriori minus a
priori), one per codeword bit in media order. In the first global iteration its
a priori input is zero. In later global iterations the a priori input of bit
``k`` is ``sat6((e(k) x SDEC) >>> 3)``, where ``e(k)`` is the decoder's
extrinsic output of the previous global iteration, SDEC is the zone's 4-bit
unsigned scale and ``>>>`` is an arithmetic shift that rounds toward minus
infinity. ``sat6`` saturates to -31..+31.

The LDPC decoder is a layered normalized min-sum decoder with the following
exact arithmetic, which the reference model follows bit for bit.

* The posterior (APP) values are 9-bit two's complement, saturated to
  -255..+255. A decode loads each APP value from the input LLR of its bit,
  sign-extended. The input LLR is the detector LLR ``L(k)``, or ``-L(k)`` where
  ``p(k) = 1``. Pad bits load +255.
* Check messages are 6-bit two's complement and are zero at the start of every
  decode.
* Layers are processed in order. For each edge ``e`` = (column ``c``, shift
  ``s``) of a layer, in list order, and each row ``r``, the decoder reads
  ``q = APP[c][(r + s) mod 384]`` and forms ``t(e) = sat9(q - R(e,r))`` and
  ``mag(e) = min(|t(e)|, 31)``.
* Over the edges of the layer it finds ``min1``, the smallest magnitude, the
  first edge that attains it, ``min2``, the smallest magnitude over the other
  edges, and the product of the signs of ``t``.
* The new message of edge ``e`` has magnitude ``(3 x m) >> 2``, where ``m`` is
  ``min2`` for the edge that attained ``min1`` and ``min1`` for every other
  edge. Its sign is the sign product with the sign of ``t(e)`` removed.
* The decoder writes ``APP[c][(r + s) mod 384] = sat9(t(e) + R_new(e,r))``.

A zero APP value decides no bit. A row is satisfied when the hard decisions of
its APP values have even parity and none of those values is zero, so a row
that holds an erased bit (LLR 0) stays unsatisfied until the decode has given
that bit a nonzero value.

One local iteration processes every layer once. An iteration converges when
every row of every layer has even parity over the hard decisions of the ``q``
values it read, and no write-back in that iteration changed a hard decision or
wrote a zero APP value. Every value that a converged iteration writes keeps its
hard decision and is nonzero, so its rows are satisfied. A zero ``q`` whose
write-back is positive keeps its hard decision 0 and does not by itself keep
the iteration from converging. A decode ends at convergence, after LBUD
iterations, or after the current iteration when the scheduler cuts it.

A column that no edge of the first MB layers names lies in no check row. Its
APP values stay the input LLRs, and they are tested only when the decode
ends. A decode reports the iterations run and its count of unsatisfied checks
(UNSAT). The count is the number of the ``mb x 384`` check rows that the final
APP values leave unsatisfied, plus one for every column outside all check rows
whose final APP values include a zero. The decode has converged when the count
is zero. The stop rule looks at the check rows alone, so a decode that stops
on it reports a nonzero count when such a column holds a zero value. More
iterations would not change that column.

The final pass writes the extrinsic LLR of every bit in media order and the
hard decisions of every bit (codeword bits ``c``) to the sector's decision
store. The extrinsic LLR of bit ``k`` is ``e(k) = sat6(APP - input)``, +31 for
pad bits, and ``e(k) = -sat6(APP - input)`` where ``p(k) = 1``, so that it
refers to the written bit ``m(k)`` as the detector's a priori input does.

Read data and sector status
---------------------------

Every rising edge of ``rgate`` produces exactly one packet on ``m_axis``, and
packets leave in read-gate order. A packet always has the full length of its
sector, 512 beats for a 4 KiB sector and 64 beats for a 512-byte sector,
whatever its outcome. Sectors that carry no data (no sync, truncated, overrun,
cut before their first decode, flushed) leave with all-zero data.

Sector status
~~~~~~~~~~~~~

TUSER carries the sector's status on every beat of its packet. The status is
the same on every beat except for the invalid-codeword flag, which reports the
codewords released so far, and the outcome after a flush, which changes to
flushed on the beats that appear after the flush cycle (see `Datapath
flush`_). You should take a sector's status from its TLAST beat.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [2:0]
     - OUTCOME
     - 0 good, 1 not converged, 2 no sync, 3 truncated, 4 overrun,
       5 flushed.
   * - [3]
     - CUT
     - The sector was cut short by buffer pressure.
   * - [4]
     - BACKUP
     - The codeword start came from the backup mark.
   * - [5]
     - TA
     - A thermal asperity erased part of the codeword.
   * - [6]
     - RETRY
     - The sector was reprocessed by a firmware retry.
   * - [7]
     - INVALID
     - At least one received word was outside the codebook.
   * - [15:8]
     - SEQ
     - Sequence number in read-gate order, zero after reset, wrapping at 256.
   * - [18:16]
     - GLOBAL
     - Global iterations run (detector pass plus decode).
   * - [22:19]
     - LOCAL
     - Local iterations of the last decode.
   * - [34:23]
     - UNSAT
     - Unsatisfied checks of the last decode (see `Soft information and
       decoding`_), or 4,095 if that decode ended with an edge-list error.
   * - [39:35]
     -
     - Zero.

A sector is reported good only if UNSAT is zero, that is, its hard decisions
satisfy every parity check and no codeword bit has a zero APP value, in a
column that a check row reads or in one that none reads. GLOBAL and LOCAL are
enough for the reference model to replay the sector's processing exactly.

Backpressure and overrun
~~~~~~~~~~~~~~~~~~~~~~~~

The read front end cannot be stalled, because the ADC runs freely. Finished
sectors wait in six decision stores for their turn on ``m_axis``, so short
backpressure costs nothing. When backpressure lasts long enough that a new read
gate finds no free working slot, that sector is an overrun. It still produces
its packet, in order, with outcome overrun and zero data.

Write path
----------

The write path takes one sector of user data per ``s_axis`` packet, scrambles
and block-encodes it, computes the LDPC parity, and hands the written sector to
the write PHY four NRZ bits at a time with a precompensation code for each bit.
Sectors are written in packet order. Each rising edge of ``wgate`` writes the
oldest sector that has not yet been written.

A write sector is in flight from its first accepted beat until its last group
of four bits has been pulled, or until it is drained after a fault, a datapath
flush or a reset. It holds one of the two write buffers from its first beat
until its codeword has been read out towards the rate FIFO, or until it is
drained.
``s_axis_tready`` is low while both write buffers are held and the intake has
no packet open, and while ``rst_n`` is low. Otherwise the core may still hold
TREADY low for some cycles, so you must not assume a fixed intake rate.

Packets and binding
~~~~~~~~~~~~~~~~~~~

A packet carries a sector of D user bits, 512 beats for a 4 KiB sector and 64
beats for a 512-byte sector. User bit ``u(64j + b)`` is bit ``b`` of beat
``j``, the same order as ``m_axis``. A sector starts on the first beat accepted
after reset, after a beat with TLAST, or after the end of a discard (see
below).

The first beat of a sector binds the whole zone setting set in force in the
cycle of its transfer, which is the armed set if one is armed and otherwise
the active set. Binding a set does not arm or activate anything. The bound
fields decide the sector's length, scrambler, block code, layout, LDPC code,
sector framing, precoder and precompensation, whatever is committed later. A
write sector that holds a write buffer uses the edge-list bank EBANK, and the
codebook bank BC_BANK if BC_EN is set, in the same way as a read sector, so
OPEN of either bank is refused until the sector has released its buffer. The write path does not read CODED.

Let L be the sector's length in beats. The packet length is checked against L
as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Packet
     - Outcome
   * - TLAST on beat L - 1
     - Normal.
   * - TLAST on beat ``j`` < L - 1 (short)
     - The sector ends with beat ``j``. Beats ``j + 1`` to L - 1 are taken as
       zero user data, and the sector is encoded and written normally.
       WFAULT.SHORT and the WFAULT interrupt are set.
   * - No TLAST on beat L - 1 (long)
     - The sector ends with beat L - 1 and is encoded and written normally.
       The beats that follow are accepted and discarded up to and including
       the next beat with TLAST. WFAULT.LONG and the WFAULT interrupt are set.

Scrambler and block code
~~~~~~~~~~~~~~~~~~~~~~~~

The user bits are scrambled and block-encoded exactly as defined in `User data,
scrambler and block code`_, with the bound SCR_EN, SCR_SEED, BC_EN, BC_M, BC_N
and BC_BANK. The scrambler starts again from its seed for every sector. The
forward table is the CODEBOOK window of bank BC_BANK: data word ``w`` (its
first bit as the most significant bit) selects entry ``w``, and the low BC_N
bits of the entry are the codeword. The number of coded bits is ``D`` with the
block code bypassed and ``ceil(D / BC_M) x BC_N`` with it. A data word whose
entry was never loaded gives an unspecified codeword, and BC_M or BC_N outside
the ranges in `Zone registers`_ gives unspecified coded bits. In every case the
sector is still written with its full length.

Codeword
~~~~~~~~

The coded bits fill the systematic region, followed by zero pad, and the
systematic and parity blocks are placed in media order by the bound NB, MB and
PPER, as in `Codeword layout`_. Coded bits beyond the end of the systematic
region are dropped.

The parity blocks are computed from the edge list of bank EBANK and the PSHIFT
and PROW stored with that bank. Let ``K = NB - MB`` and let ``b_c`` be the 384
bits of column block ``c``. For every layer ``l`` from 0 to MB - 1 the encoder
forms the layer sum over the layer's entries whose column is below ``K``:

``lambda_l(r) = XOR over entries (c, s) of layer l with c < K of b_c((r + s) mod 384)``

Entries whose column is ``K`` or more are skipped. The parity columns are then,
for ``r`` from 0 to 383:

* ``P_0(r) = lambda_0(r) xor lambda_1(r) xor ... xor lambda_(MB-1)(r)``
* ``P_1(r) = lambda_0(r) xor P_0((r + PSHIFT) mod 384)``
* ``P_(j+1)(r) = lambda_j(r) xor P_j(r) xor (P_0(r) if j = PROW)``, for ``j``
  from 1 to MB - 2

``P_j`` is column block ``K + j``, and it is written with the `Parity
pattern`_ applied. When the parity part of the edge list has
the dual-diagonal form of `LDPC code conventions`_ with 1 <= PROW <= MB - 2,
the result satisfies every check. With any other table the parity is still
computed by these formulas.

For the encoder, as for the decoder, the list ends at the entry after the one
written last. If the list ends before MB layers have closed, every layer from
the one in progress onward takes only the entries loaded for it, and a layer
with none has ``lambda_l = 0``. The entries of an earlier, longer load
therefore never reach the parity. WFAULT.EDGE and the WFAULT interrupt are set
before the sector's ``wphy_valid`` rises, and the sector is written with its
full length.

Written sector
~~~~~~~~~~~~~~

The written sector is a sequence of S NRZ bits ``w(0) .. w(S-1)``, built from
the bound framing fields:

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Field
     - Length
     - Bits
   * - Preamble
     - PRE_LEN
     - ``w(k) = 1`` for ``k mod 4`` in {0, 1}, else 0.
   * - Primary sync mark
     - 16
     - SYNC_PRI, most significant bit first.
   * - Gap
     - G = max(BAK_OFF, 16) - 16
     - Zeros.
   * - Backup sync mark
     - 16
     - SYNC_BAK, most significant bit first.
   * - Codeword
     - NB x 384
     - ``x(k)``, the media codeword bits ``m(k)`` (codeword bits with the
       `Parity pattern`_ applied) in media order, precoded with PRE_EN as in
       `User data, scrambler and block code`_, with ``x(-1)`` equal to bit 0
       of SYNC_BAK.
   * - Postamble
     - 16 + T
     - Bit ``i`` of the postamble is 1 for ``i mod 4`` in {0, 1}, else 0.

T is the number from 0 to 3 that makes S a multiple of 4, that is
``T = (4 - (PRE_LEN + G) mod 4) mod 4``. The precoder acts on the codeword
only.

Precompensation
~~~~~~~~~~~~~~~

Every bit ``w(k)`` of the sector gets a 3-bit precompensation code from the
bound zone's table of 16 codes in Z_PCOMP0 and Z_PCOMP1. The code of ``w(k)``
is entry

``i = 8 w(k-2) + 4 w(k-1) + 2 w(k) + w(k+1)``

where ``w(j)`` is taken as 0 for ``j < 0`` and ``j >= S``. Entry ``i`` is at
bits ``[3i+2:3i]`` of Z_PCOMP0 for ``i`` < 8, and at bits ``[3(i-8)+2:3(i-8)]``
of Z_PCOMP1 for ``i`` >= 8. The code is passed to the PHY and has no other
effect.

PHY port
~~~~~~~~

The sector leaves in S/4 groups. Group ``g`` carries ``w(4g + i)`` on
``wphy_nrz[i]`` and its code on ``wphy_precomp[3i+2:3i]``. A group transfers
in a cycle where ``wgate``, ``wphy_valid`` and ``wphy_pull`` are all high.
``wphy_pull`` is ignored while ``wgate`` is low. While ``wphy_valid`` is low,
``wphy_nrz`` and ``wphy_precomp`` are zero.

``wphy_valid`` follows these rules.

* Outside a gate it rises once the oldest write sector not yet written has
  been encoded and its first groups have been prefilled into the rate FIFO,
  and it then stays high until that sector's gate. The PHY may pull from the
  first cycle of the gate.
* During a gate it stays high until the sector's last group has been pulled,
  as long as no fault has occurred, so the core supplies one group per cycle
  if the PHY pulls one per cycle.
* During a gate, after the sector's last group has been pulled or after a
  fault, it is low in every cycle in which ``wgate`` is still high.
* In the cycle in which ``wgate`` falls, its level is not specified. It can
  be high there after a dropped gate, and a pull in that cycle is ignored.

The next sector's ``wphy_valid`` rises no later than the later of these two
times: 4,000 cycles (1,000 for a 512-byte sector) after its last beat was
accepted, and 64 cycles after the previous gate fell. You must keep ``wgate``
low for at least 64 cycles between two sectors, and you should raise it only
after ``wphy_valid`` has risen or the bounds above have passed.

Write faults
~~~~~~~~~~~~

A gate has at most one fault. Each fault sets its bit in WFAULT and the
WFAULT interrupt, no later than 4 cycles after the cycle named below.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Fault
     - Cycle
     - Effect
   * - EARLY
     - The first cycle of a gate has ``wphy_valid`` low.
     - If a write sector is in flight, the oldest one is drained, including
       any beats of its packet not yet received, which are accepted and
       discarded up to and including the next beat with TLAST. With no sector
       in flight, nothing is drained. A sector is in flight at the gate if its
       first beat was accepted before the gate's first cycle.
   * - UNDERRUN
     - A later cycle of the gate has ``wphy_pull`` high and ``wphy_valid``
       low, before the sector's last group was pulled.
     - The sector's remaining groups are drained.
   * - DROP
     - The gate is low before the sector's last group was pulled.
     - The sector's remaining groups are drained.

UNDERRUN guards the core itself. Because ``wphy_valid`` rises only once the
sector can be supplied at one group per cycle, a pull with ``wphy_valid`` low
inside a gate can only follow an earlier fault, in which case it is ignored, so
a correctly working core never raises UNDERRUN from any sequence at its ports.

SHORT and LONG are length errors of a packet, not faults of a gate. Their bit
and the WFAULT interrupt are set no later than 4 cycles after the beat with the
early TLAST, or beat L - 1 without TLAST. EDGE is an edge-list error of a write
sector, as described under `Codeword`_, and is not a fault of a gate either.

Draining a sector discards its data and frees its write buffer. The beats
discarded while a packet is drained or flushed are not checked for length, so
they never set SHORT or LONG. After a fault
``wphy_valid`` stays low, and pulls are ignored, until the gate falls. The
sectors behind the drained one are not affected, and the next gate writes the
next one. A gate that stays high after the sector's last group has been pulled
is not a fault, and pulls in it are ignored.

Flush and reset
~~~~~~~~~~~~~~~

A datapath flush drains every write sector in flight and empties the rate
FIFO. The flush cycle is the cycle after the CTRL write takes effect, the same
cycle in which the read path acts. If a packet is open at the start of the
flush cycle (its first beat was accepted earlier and its TLAST was not, or
its beats are being discarded), the beats from the flush cycle on are
accepted and discarded up to and including the next beat with TLAST, and the
sector after it starts on the following beat. If no packet is open, a beat in
the flush cycle starts a new sector that is not flushed. A gate that is high
in the flush cycle is ignored until it falls, with no output and no fault.
The level of ``wphy_valid`` in the flush cycle is not specified. From the next
cycle it stays low until the oldest sector that the flush did not drain is
ready under the rules of `PHY port`_.

Reset drains every write sector, empties the rate FIFO, ends any discard and
clears WFAULT and the WSTATUS count. The first beat accepted after reset starts
a sector. A gate counts as low during reset, so a gate that is high in the
first cycle after reset is a rising edge with no sector ready, which is an
EARLY fault.

Write status
~~~~~~~~~~~~

WSTATUS (0x018) shows the write path's state and WFAULT (0x01C) latches its
faults, as listed in `Write-path registers`_. STATUS.BUSY covers read sectors
only.

Requests that meet on the write path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - First beat of a sector and a gate edge (``rgate`` or ``wgate``)
     - The beat binds the armed set if one is armed, which is the set that the
       edge activates, and otherwise the active set.
   * - First beat of a sector and COMMIT
     - The beat binds the set armed before the COMMIT, or the active set if
       none was armed.
   * - First beat of a sector and OPEN of a bank it would bind
     - The beat can only bind a bank that the active or armed zone names, and
       OPEN of such a bank is refused, so the order is free.
   * - Beat and the flush cycle
     - Decided by whether a packet was open at the start of the flush cycle,
       as above. A TLAST beat in the flush cycle ends the discard.
   * - ``wgate`` edge and the end of the sector's encoding
     - Decided by ``wphy_valid`` in the gate's first cycle.
   * - ``wgate`` edge with no sector in flight and the first beat of a sector
     - The gate is an EARLY fault and drains nothing. The new sector is
       written by the next gate.
   * - ``wgate`` edge and the flush cycle
     - The gate is ignored until it falls.
   * - Last pull and ``wgate`` falling
     - A pull in a cycle with ``wgate`` low is ignored, so the sector is
       dropped unless its last group was pulled in an earlier cycle.
   * - Fault and IRQ_STATUS write clearing WFAULT
     - The new cause is set, as for every interrupt cause.
   * - WFAULT write and a new fault of the same bit
     - The bit stays set.
   * - Hard reset and any transfer
     - Reset wins. No beat, pull or APB access is accepted while ``rst_n`` is
       low.

Zone settings
-------------

The zone settings are written to a shadow set and armed by a COMMIT command.
The armed set becomes the active set at the next rising edge of ``rgate`` or
``wgate``. Zones therefore change between sectors, and a commit never changes
a sector in flight.

A read gate binds the settings that are in force after its edge. In the cycle
of the edge, that is the armed set if one is armed, and otherwise the active
set. The back-end part of the binding (size, layout, banks, block code,
scrambler, precoder, detector settings, budgets and scales) stays with the
sector until it leaves. The front-end settings of the sector are the same
binding. They are held from the read gate's edge, so a later ``wgate`` edge
that makes an armed set active does not change them, and each front-end
stage takes them when the gate edge, which travels with the samples, reaches
that stage.
The tail of the previous sector is therefore finished with the previous
settings. The formatter must keep ``rgate`` low for at least 32 cycles between
two sectors and space two rising edges at least 64 cycles apart, so that every
front-end stage has taken its settings before the next edge. It must also keep
``rgate`` high for at least 12 cycles. These rules apply to ``rgate`` alone.
``wgate`` may rise at any time relative to ``rgate``, and a read sector in
flight keeps its settings whatever ``wgate`` does.

Retry settings
~~~~~~~~~~~~~~

A retry reprocesses a held sector from its stored samples. It takes the tuning
fields (DDNP sets, path memory, LLR scales, budgets) from the retry register set
when the command is issued, and keeps the sector's format binding. A zone
change and a pending retry therefore never disturb each other.

Tables
------

Three tables are loaded at run time, each in two banks: the LDPC edge list with
its parity parameters, the block codebook with its inverse, and the
branch-enable table. A zone names the bank of each table that it uses, so one
bank can be reloaded while the other carries traffic.

To load a bank, you open it with an OPEN command, write its entries through
the table window, and close it with CLOSE. OPEN is refused while any sector in
flight, the active zone or the armed zone uses the bank, and while the other
bank of the same table is open. A read sector uses the banks of its binding
from its gate edge for as long as it holds or waits for a working slot or
holds a decision store. A sector that holds neither, such as a no-sync sector
waiting for its turn on ``m_axis``, uses no bank. A write sector uses its
banks while it holds a write buffer, as described under `Packets and
binding`_. A COMMIT that names an open bank is refused. Writes to a table
window while no bank of that table is open end with PSLVERR and have no
effect.

Edge-list entries must be written in ascending order from entry 0. A write out
of order, or a list that exceeds the limits of the code conventions, marks the
bank with a load error. Writing a codeword that is already in the codebook
also marks a load error, because its inverse entry would be ambiguous. CLOSE
is refused while the bank has a load error, and for an edge list whose last
entry has no layer-end flag. Reopening an open bank clears its error and lets
you start again.

Opening a codebook bank clears the valid flags of its inverse table, so a word
from an earlier codebook never decodes as valid.

Retry hold
----------

With CTRL.HOLD_EN set, a sector that fails stays at the head of the release
order, keeps its working slot and raises the HOLD interrupt. A held sector is
never cut. Firmware then either releases it with RELEASE, so that it leaves as
failed, or reprocesses it with RETRY. Later sectors keep streaming through the
other working slots and wait behind the held sector for release. The formatter
is expected to stop reading on the HOLD interrupt, because once the decision
stores fill, later sectors overrun. A RETRY or RELEASE while no sector is held
ends with PSLVERR. The detailed rules are in the scheduler chapter.

Interrupt
---------

IRQ_STATUS latches each cause. You clear a cause by writing one to its bit.
``irq`` is high while any cause is set whose bit in IRQ_ENABLE is set.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Bit
     - Cause
     - Set when
   * - 0
     - DONE
     - A sector has left on ``m_axis``.
   * - 1
     - FAIL
     - A sector has left with an outcome other than good.
   * - 2
     - HOLD
     - A failed sector is held for firmware.
   * - 3
     - OVERRUN
     - A read gate found no free working slot.
   * - 4
     - NOSYNC
     - A sector's sync marks were not found, or they disagreed.
   * - 5
     - TBLERR
     - A table load error was detected.
   * - 6
     - WFAULT
     - A write fault occurred.
   * - 7
     - FLUSH
     - A datapath flush has completed.

Datapath flush
--------------

Writing one to CTRL.FLUSH discards every sector in flight and keeps registers
and tables. The flush cycle is the access phase of that write. The packet on
``m_axis`` at that moment is completed to its full length with TLAST. Its
beats that appear after the flush cycle carry zero data and outcome flushed,
and its other status fields stay those of its decode. A beat that is on
``m_axis`` in the flush cycle keeps its data and outcome, so a packet whose
TLAST beat is on ``m_axis`` then is complete and keeps its outcome.

A packet counts as being on ``m_axis`` from the cycle in which the release
takes it, some cycles before its first beat appears: 10 cycles with the block
code bypassed, 10 + ``ceil(64/m)`` cycles with it, and 5 cycles for a packet
without data, plus one cycle for each cycle that the first read of its
decision store waits for a decoder write. A packet whose first beat appears
one to eight cycles after the flush cycle therefore keeps its CUT, BACKUP, TA,
RETRY, GLOBAL, LOCAL and UNSAT, and one whose first beat appears later may
keep them or have them as below.

Every other sector in flight leaves as a packet with zero data, outcome
flushed, and CUT, RETRY, INVALID, GLOBAL, LOCAL and UNSAT zero. Its BACKUP and
TA come from its framing, and its first beat appears no sooner than nine
cycles after the flush cycle. Every read gate still gives exactly one packet,
and sequence numbers continue.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests in the same cycle
     - Outcome
   * - COMMIT and a gate rising edge
     - The edge activates the set that was armed before (or keeps the active
       set). The commit's set is armed for the following edge.
   * - COMMIT naming a bank and OPEN of that bank
     - They are APB writes and cannot meet. Whichever comes first wins, and the
       other is refused.
   * - OPEN and a read gate binding the same bank
     - The OPEN is refused if the gate edge is in the same cycle, because the
       binding counts as use from the edge.
   * - RETRY and a buffer-pressure cut
     - A held sector is never cut, so they never act on the same sector.
   * - Table write and traffic
     - A write can only reach an open bank, and no sector uses an open bank, so
       traffic never sees a partial table.
   * - FLUSH and a read gate edge
     - The flush acts on the sectors already in flight. A sector whose gate
       rises in the cycle the flush takes effect is processed normally.
   * - Hard reset and any transfer
     - Reset wins. No transfer is accepted while ``rst_n`` is low.

Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - No sync mark in the window
     - Outcome no sync, zero data, NOSYNC and FAIL interrupts.
   * - Primary mark found, backup mark fits better one or two bits from its
       expected place
     - Outcome no sync, zero data, NOSYNC and FAIL interrupts, BACKUP clear.
   * - Primary mark missed, backup found
     - Decoded normally, BACKUP set in TUSER.
   * - Thermal asperity
     - Samples are erased and carry zero LLR. The loops hold while the
       asperity lasts. TA is set in TUSER. A codeword whose erased bits the
       decoder cannot give nonzero values, for example one erased wholly or
       all but a few bits, or erased in a column that no check row reads,
       leaves not converged.
   * - Read gate dropped mid-sector
     - Outcome truncated, zero data.
   * - Never converges
     - Outcome not converged after the global budget, data from the last
       decode, UNSAT nonzero.
   * - Edge-list error (the list of bank EBANK does not fit the zone, see
       `LDPC code conventions`_)
     - Every decode of the sector ends in its first local iteration and passes
       on the detector's LLRs as a decode with an LBUD of zero would. The
       sector leaves as not converged, with the hard decisions of the last
       detector pass, LOCAL = 0 and UNSAT = 4,095, after its global budget or
       when it is cut. FAIL interrupt. Other sectors are not affected.
   * - Buffer-pressure cut
     - CUT set. The sector leaves with its last completed decode, or with zero
       data and outcome not converged if it was cut before any decode.
   * - Overrun
     - Outcome overrun, zero data, OVERRUN interrupt.
   * - Datapath flush
     - Outcome flushed as described above, FLUSH interrupt.
   * - Write faults
     - WFAULT interrupt, the sector's remaining bits drained.
   * - Edge list of a write sector shorter than MB layers
     - WFAULT.EDGE and the WFAULT interrupt. The missing layers count as
       empty, and the sector is written in full.
   * - Table-load errors
     - TBLERR interrupt and STATUS.TBLERR, CLOSE refused until the bank is
       reopened.
   * - APB errors
     - PSLVERR and no effect, as listed in the register map.

Registers
---------

.. include:: registers.rst

Processing definitions
----------------------

The bit-true arithmetic of each stage is defined in these chapters.

* Timing and gain (conditioning, interpolator, timing loop, AGC):
  ``datapath/timing.rst``.
* Equalizer and framing: ``datapath/eq_frame.rst``.
* Detector array: ``datapath/detector.rst``.
* LDPC decoder: ``datapath/ldpc.rst``.
* Iteration scheduling, cut, hold and release order: ``scheduler.rst``.
