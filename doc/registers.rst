The register block is an APB4 slave with a 16-bit byte address and 32-bit
data. It holds the global control registers, three zone register sets, the
channel-quality metrics and the write-only table windows.

Register map
~~~~~~~~~~~~

Every register is 32 bits wide at a word-aligned address. Bits not listed
read as zero and ignore writes. The reset value of every register and field
is zero unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 58

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x5750_0100.
   * - 0x004
     - CTRL
     - RW
     - [0] HOLD_EN, retry hold. [1] FLUSH, write 1 to flush the datapath,
       reads as 0.
   * - 0x008
     - CMD
     - WO
     - [3:0] OP, [5:4] TABLE, [6] BANK. See `Commands`_.
   * - 0x00C
     - STATUS
     - RO
     - [0] ARMED, [1] HELD, [2] BUSY, [8:3] BANK_OPEN, [9] TBLERR,
       [23:16] HELD_SEQ.
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - [7:0] one sticky bit per interrupt cause.
   * - 0x014
     - IRQ_ENABLE
     - RW
     - [7:0] one enable per interrupt cause.
   * - 0x018
     - WSTATUS
     - RO
     - Write-path state. See `Write-path registers`_.
   * - 0x01C
     - WFAULT
     - RW1C
     - Write faults and packet-length errors. See `Write-path registers`_.
   * - 0x100 to 0x16C
     - Zone shadow set
     - RW
     - See `Zone registers`_.
   * - 0x200 to 0x26C
     - Active set
     - RO
     - The active zone, at the shadow offsets plus 0x100.
   * - 0x310 to 0x330
     - Retry set
     - RW
     - Z_DDNP0 to Z_DDNP7 and Z_DET, at the shadow offsets plus 0x200.
   * - 0x400 to 0x47C
     - Metrics
     - RO, MET_CTRL WO
     - See `Metrics`_.
   * - 0x1000 to 0x17FC
     - EDGE window
     - WO
     - Edge-list entries 0 to 511 of the open edge-list bank.
   * - 0x1800 to 0x1BFC
     - CODEBOOK window
     - WO
     - Codebook entries 0 to 255 of the open codebook bank.
   * - 0x1C00 to 0x1C4C
     - BRANCH window
     - WO
     - Branch-enable positions 0 to 19 of the open branch-table bank.
   * - 0x1D00
     - EDGE_PARAM
     - WO
     - [8:0] PSHIFT, [18:16] PROW of the open edge-list bank.

STATUS fields are live. ARMED is set while a committed set waits for a gate
edge. HELD and HELD_SEQ show the sector held for firmware and its sequence
number, and HELD_SEQ reads as zero while HELD is clear. BUSY is set while any read sector is in flight. A read whose
setup phase ends three or more edges after the first edge that samples
``rgate`` high returns it set, and a read whose setup phase ends three or more
edges after the edge that takes the TLAST beat of the last read sector in
flight returns it clear. BANK_OPEN bit ``2t + b``
is set while bank ``b`` of table ``t`` is open, with tables numbered 0 for the
edge list, 1 for the codebook and 2 for the branch table. TBLERR is set while
an open bank has a load error.

The interrupt causes in IRQ_STATUS and IRQ_ENABLE use the bit numbers of the
interrupt table in this specification. ``irq`` is the OR of
IRQ_STATUS AND IRQ_ENABLE, registered, so it follows a change of either
register one cycle later.

Transfers
~~~~~~~~~

Every transfer completes with no wait state, except RETRY and RELEASE, which
hold PREADY low until the scheduler has answered. The slave drives PREADY and
PSLVERR only in the access phase. A write takes effect at the clock edge that
ends its setup phase, and a read returns the value the register held in the
setup phase. PPROT is ignored.

A transfer ends with PSLVERR, and has no effect, in these cases.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Examples
   * - Address not in the map
     - Gaps at 0x138 to 0x13C, 0x300 to 0x30C, 0x1C50 to
       0x1CFC. Any address with bits [1:0] not zero.
   * - Write to a read-only register
     - ID, STATUS, WSTATUS, the active set, the metrics other than MET_CTRL.
   * - Write with PSTRB not all ones
     - Any partial write.
   * - Unknown CMD operation
     - OP of 0 or 6 to 15, or TABLE = 3 with OPEN or CLOSE.
   * - Refused command
     - See `Commands`_.
   * - Table window write with no open bank of that table
     - EDGE_PARAM while no edge-list bank is open.
   * - Any access while ``rst_n`` is low
     - The slave answers PREADY = 1 and PSLVERR = 1.
   * - Access phase with no setup phase after reset
     - A transfer whose setup phase fell in reset.

Reads of CMD and of the table windows return zero with no error.

Commands
~~~~~~~~

A write to CMD issues one command. TABLE and BANK matter only to OPEN and
CLOSE.

.. list-table::
   :header-rows: 1
   :widths: 8 14 40 38

   * - OP
     - Command
     - Effect
     - Refused when
   * - 1
     - COMMIT
     - Copies the shadow set to the armed set, replacing any set already
       armed.
     - The shadow set names an open bank: EBANK, or BC_BANK with BC_EN set, or
       BT_BANK with BT_EN set.
   * - 2
     - OPEN
     - Opens bank BANK of table TABLE for loading and starts its load again.
     - A sector in flight, the active zone or the armed zone uses the bank, or
       the other bank of the table is open. The interface chapter gives under
       Tables how long a sector uses its banks.
   * - 3
     - CLOSE
     - Closes the bank, so that a zone can name it.
     - The bank is not open, or has a load error. For the edge list, no entry
       was written or the last entry written has no layer-end flag.
   * - 4
     - RETRY
     - Reprocesses the held sector with the retry set's tuning fields.
     - The scheduler answers not OK, for example because no sector is held.
   * - 5
     - RELEASE
     - Releases the held sector as failed.
     - The scheduler answers not OK.

A zone uses its edge-list bank EBANK always, its codebook bank BC_BANK only
with BC_EN set and its branch-table bank BT_BANK only with BT_EN set. After
reset no zone is active, so no bank is in use. The first gate edge after a
COMMIT makes a zone active. A read gate that rises, or a write packet whose
first beat is accepted, before any COMMIT binds all-zero settings.

COMMIT does not compare the zone's MB and NB with the edge list in bank EBANK,
because you may load the bank after the commit. A zone that does not fit its
list is committed like any other. If the list has fewer than MB layers, or its
first MB layers name a column at or beyond NB, every decode of the zone's read
sectors ends with an edge-list error in its first local iteration and the
sector leaves flagged not converged. A write sector of the zone whose list has
fewer than MB layers sets WFAULT.EDGE. The interface chapter describes both
under Error cases. A smaller MB, or a larger NB, than the loaded code uses is
not an error, because the first MB layers over NB columns are then a code of
their own. A column of such a zone that none of those layers names lies in no
check row, so its bits are decided from their input LLRs alone, and a zero
LLR among them keeps the sector from leaving good (interface chapter, Soft
information and decoding).

OPEN of a bank that is already open is accepted. It clears the bank's load
error and entry count and, for a codebook bank, the valid flags of its inverse
table again, so you can restart a failed load. RETRY and RELEASE send the
command to the scheduler, wait for its answer and end with PSLVERR if the
answer is not OK. RETRY takes the retry set at the moment the command reaches
the scheduler.

Zone registers
~~~~~~~~~~~~~~

The shadow, active and retry sets share one layout. The shadow set is
read/write and COMMIT arms it. The armed set becomes the active set at the next
rising edge of ``rgate`` or ``wgate``. A gate edge is a cycle with the gate
high whose previous cycle had it low, where the gate counts as low during
reset. A read gate binds the armed set if one is armed, otherwise the active
set, and takes its front-end settings from the same set.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Offset
     - Name
     - Fields
   * - 0x00
     - Z_FORMAT
     - [0] SIZE4K, [7:1] NB, [11:8] MB, [18:12] PPER, [19] EBANK, [20] BC_EN,
       [21] BC_BANK, [22] BT_EN, [23] BT_BANK, [24] SCR_EN, [25] PRE_EN.
   * - 0x04
     - Z_BCODE
     - [3:0] BC_M, [7:4] BC_N, [12:8] BT_LEN, [31:16] SCR_SEED.
   * - 0x08
     - Z_CODED
     - [15:0] CODED.
   * - 0x0C
     - Z_TARGET
     - Target taps g0 to g4, 6-bit signed, g\ :sub:`i` at [6i+5:6i].
   * - 0x10 to 0x2C
     - Z_DDNP0 to Z_DDNP7
     - DDNP set ``c`` at 0x10 + 4c: [5:0] predictor (signed, value/32),
       [11:6] weight, [17:12] bias (signed).
   * - 0x30
     - Z_DET
     - [6:0] PMEM, [10:7] SDET, [14:11] SDEC, [17:15] GBUD, [21:18] LBUD.
   * - 0x34
     - Z_ADAPT
     - [1:0] EQ_GEAR, [7:2] EQ_GLEN.
   * - 0x40
     - Z_COND
     - [3:0] DC_SHIFT, [9:4] MRA, [15:10] TA_THR, [23:16] TA_EXT,
       [27:24] BLC_SHIFT.
   * - 0x44
     - Z_TIMING
     - [15:0] STEP, [19:16] KP_ACQ, [23:20] KI_ACQ, [27:24] KP_TRK,
       [31:28] KI_TRK.
   * - 0x48
     - Z_GAIN
     - [7:0] ACQ_LEN, [14:8] AGC_TGT, [18:15] AGC_SHIFT, [22:19] EQ_MU,
       [23] EQ_FREEZE, [27:24] MRK_LEN.
   * - 0x4C to 0x54
     - Z_EQTAP0 to Z_EQTAP2
     - Equalizer taps, 8-bit signed, tap ``4i + j`` at [8j+7:8j] of
       Z_EQTAP\ ``i``. Taps 8 and 9 are in Z_EQTAP2 [15:0].
   * - 0x60
     - Z_SYNC
     - [15:0] primary mark, [31:16] backup mark.
   * - 0x64
     - Z_FRAME
     - [7:0] PRE_LEN, [10:8] SYNC_TOL, [18:11] SYNC_WIN, [26:19] BAK_OFF.
   * - 0x68
     - Z_LEAD
     - [15:0] LEAD.
   * - 0x6C
     - Z_START
     - [3:0] detector start state.

The retry set has only Z_DDNP0 to Z_DDNP7 and Z_DET. The block code must have
BC_M from 1 to 8 and BC_N from BC_M to 10. Other values give wrong data but
never stall the release. The LDPC code must have MB from 3 to 8 and NB from
MB + 1 to 96. An edge list in bank EBANK that does not fit MB and NB gives an
edge-list error in each decode, as the interface chapter describes under
Error cases.

Tables
~~~~~~

A table window write goes to the one open bank of its table. Each write is
passed to the table's owner in the cycle after its setup phase.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - Window
     - Entry
     - Data
   * - EDGE
     - ``(address - 0x1000) / 4``
     - [8:0] shift, [22:16] column, [31] layer end.
   * - EDGE_PARAM
     - none
     - [8:0] PSHIFT, [18:16] PROW.
   * - CODEBOOK
     - Data word, 0 to 255
     - [9:0] its codeword.
   * - BRANCH
     - Position, 0 to 19
     - 32 enables, bit ``k`` enables branch ``k``.

Edge-list entries must be written in ascending order from entry 0, one after
the other. The register block counts the entries, the layers closed by a
layer-end flag and the entries of the open layer. A write sets the bank's load
error if its entry is not the next one, if it would open a ninth layer or if it
would put a 65th entry in a layer. The write still reaches the owner and ends
without PSLVERR. A codebook write whose codeword is already valid in the
bank's inverse table also sets the load error. Each load error sets the TBLERR
interrupt.

Reset closes every bank and clears the load errors and entry counts. It does
not clear the table memories, nor the valid flags of the inverse codebook, so
the tables loaded before a reset stay usable. An edge-list load cut short by
reset keeps the entries written before it, and the bank's list ends after the
last of them. After power-up every table bank
holds unknown data and must be opened and loaded before a zone names it.

Metrics
~~~~~~~

The metrics describe the channel quality that you use to tune a zone. They
come in three groups, and each group has its own update rule so that the
values you read together always belong together.

* The front-end values describe the last sector that the front end finished.
  All of them are updated in the same cycle, a few cycles after the sector's
  front-end done report, so they always describe one sector.
* The decode values describe the last sector released on ``m_axis`` and the
  last decode. MET_ITER is updated when the scheduler hands a packet to the
  release.
* The event counters count since the previous snapshot. You read them as a
  snapshot: writing one to MET_CTRL.SNAP copies every counter into its
  snapshot register and restarts every counter from zero in the same cycle,
  so no event is lost or counted twice. An event in the cycle of the copy is
  counted in the new interval. The snapshot is taken at the clock edge that
  ends the access phase of the write, so a read in any later transfer returns
  it.

Every sum and counter is 32 bits wide and saturates at 0xFFFF_FFFF. Reset
clears every metric and every snapshot. A datapath flush keeps them.
Addresses 0x448 to 0x478 read as zero, and MET_CTRL reads as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Address
     - Name
     - Group
     - Contents
   * - 0x400
     - MET_EQ_ERR_SUM
     - front end
     - Sum of ``(eq_data - eq_ideal)^2`` over the non-erased equalized samples
       of the sector.
   * - 0x404
     - MET_EQ_ERR_COUNT
     - front end
     - Number of samples in MET_EQ_ERR_SUM. The mean-square error is the sum
       divided by this count.
   * - 0x408
     - MET_SYNC_ERR
     - front end
     - [3:0] bit mismatches of the sync mark that the sector used, or 0 for
       a sector with status no sync.
   * - 0x40C
     - MET_FREQ
     - front end
     - [15:0] ``tl_freq`` at the sector's front-end done report, the timing
       loop's frequency correction.
   * - 0x410
     - MET_AGC_GAIN
     - front end
     - [11:0] AGC gain at the sector's front-end done report.
   * - 0x42C
     - MET_PHASE_ERR_SUM
     - front end
     - Sum of ``|E|`` over the counted beats of the sector, where ``E`` is the
       timing-detector output defined below.
   * - 0x430
     - MET_PHASE_ERR_COUNT
     - front end
     - Number of beats in MET_PHASE_ERR_SUM.
   * - 0x418
     - MET_ITER
     - decode
     - [2:0] global iterations, [11:8] local iterations and [27:16]
       unsatisfied checks of the last sector released, as in its TUSER.
   * - 0x424
     - MET_STALL_LAST
     - decode
     - [15:0] LDPC interlock stall cycles of the last decode.
   * - 0x414
     - MET_LOWREL
     - counter
     - Low-reliability detector LLRs.
   * - 0x41C
     - MET_SECTORS
     - counter
     - Packets handed to the release.
   * - 0x420
     - MET_FAILS
     - counter
     - Packets handed to the release with an outcome other than good. The
       outcome is the one at the hand-over, so a good packet that a flush
       turns to flushed on ``m_axis`` is not counted.
   * - 0x434
     - MET_CUTS
     - counter
     - Packets with the CUT bit.
   * - 0x438
     - MET_OVERRUNS
     - counter
     - Packets with outcome overrun.
   * - 0x43C
     - MET_SYNC_MISS
     - counter
     - Front-end done reports with status no sync.
   * - 0x440
     - MET_SYNC_BACKUP
     - counter
     - Front-end done reports with the backup flag.
   * - 0x444
     - MET_TA
     - counter
     - Front-end done reports with the TA flag (sectors with a thermal
       asperity).
   * - 0x428
     - MET_STALL_TOTAL
     - counter
     - LDPC interlock stall cycles.
   * - 0x47C
     - MET_CTRL
     - control
     - [0] SNAP, write one to take a snapshot of the counters.

The front-end sums cover every equalized beat from the previous front-end done
report to this one, which includes the preamble and the sync marks, and they
start again from zero after each report. The counted beats of
MET_PHASE_ERR_SUM are the beats with ``eq_gate`` high whose four samples and
the last sample of the previous gated beat are not erased, where that previous
beat must be in the same gate high period. For such a beat with equalized
samples ``y_0`` to ``y_3``, ideal values ``z_0`` to ``z_3`` and the previous
beat's last sample ``y_-1``, ``z_-1``,

.. code-block:: text

   E = sum over j = 0..3 of (y_j * z_(j-1) - y_(j-1) * z_j)

which is the timing-detector output of the timing loop, taken on every counted
beat whether or not the loop is locked. A beat presented in or before the
cycle of a front-end done report counts into that report's sector. The decode values and counters change
only on the events named, and MET_ITER reads zero until the first packet.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - COMMIT and a gate edge
     - The edge activates the set armed before the COMMIT, or keeps the active
       set if none was armed. The COMMIT's set stays armed for the next edge.
   * - Shadow write and a gate edge
     - The edge does not read the shadow set, so they are independent.
   * - OPEN and a gate edge
     - The edge can only bind a bank that the active or armed zone names, and
       OPEN of such a bank is refused, so the order is free.
   * - OPEN, COMMIT or CLOSE and a table load
     - They are APB transfers, which never meet.
   * - CLOSE and a duplicate codeword found for the previous write
     - The error is seen first, so the CLOSE is refused.
   * - STATUS or IRQ_STATUS read and a duplicate codeword found for the
       previous write
     - The error is seen first. TBLERR reads as set in both registers.
   * - RETRY or RELEASE and a buffer-pressure cut
     - A held sector is never cut. The scheduler decides and answers not OK if
       no sector is held.
   * - Table write and traffic
     - A write reaches only an open bank, and no sector or zone uses an open
       bank.
   * - IRQ_STATUS write and a new cause
     - The new cause is set. Writing one clears only causes that are not set
       again in the same cycle.

Write-path registers
~~~~~~~~~~~~~~~~~~~~

The write path adds two global registers and two words to every zone set.
The zone words are read/write in the shadow set and read-only in the active
set (0x258 and 0x25C). The retry set has no copy of them.

.. list-table::
   :header-rows: 1
   :widths: 14 18 10 58

   * - Address
     - Name
     - Access
     - Contents
   * - 0x018
     - WSTATUS
     - RO
     - [0] WBUSY, [2:1] WSECTORS, [3] DISCARD, [31:16] WDONE.
   * - 0x01C
     - WFAULT
     - RW1C
     - [0] EARLY, [1] UNDERRUN, [2] DROP, [3] SHORT, [4] LONG, [5] EDGE.
   * - Zone 0x58
     - Z_PCOMP0
     - RW
     - Precompensation codes 0 to 7, code ``i`` at [3i+2:3i].
   * - Zone 0x5C
     - Z_PCOMP1
     - RW
     - Precompensation codes 8 to 15, code ``i`` at [3(i-8)+2:3(i-8)].

WSTATUS fields are live. WBUSY is set while any write sector is in flight and
WSECTORS counts the write buffers held (0 to 2). DISCARD is set while the intake accepts and
discards the beats of a packet after a flush, a drain or a long packet. WDONE
counts the sectors whose last group was pulled since reset, wrapping at
65,536. A flush keeps WDONE.

Each WFAULT bit latches one write fault or packet-length error, as defined in
the write-path chapter of this specification, and the WFAULT interrupt cause is
set with it. You clear a bit by writing one to it. A flush keeps WFAULT and
reset clears it.

EDGE_PARAM is stored with the open edge-list bank, so each bank keeps its own
PSHIFT and PROW. Like the edge list itself, they are not cleared by reset or by
OPEN, so you must write EDGE_PARAM in every load of a bank.
