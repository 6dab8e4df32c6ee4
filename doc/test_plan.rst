Top-level test plan
===================

The top-level testbench (``tb_top``) drives the whole core through its ports,
the way the drive firmware and the disk formatter do, and checks every packet
on ``m_axis`` against the bit-true reference model. It is written from the
interface specification, the register map and the datapath chapters, and never
from the RTL.

Testbench
---------

The bench is plain SystemVerilog classes connected by mailboxes. It runs in
Verilator with assertions on, from random initial state, on a fixed seed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - What it does
   * - Firmware model
     - APB4 reads and writes with a 64-cycle PREADY time-out, expected-error
       transfers, zone programming from a zone object, COMMIT, OPEN and CLOSE,
       table loads from the test case files, RETRY and RELEASE. Its register
       offsets are compared with the firmware register header at run time.
   * - Formatter model
     - Plays a continuous track of ADC samples from the model's channel
       generator and raises one read gate per sector, with at least 32 low
       cycles between gates. Sectors are built by the model (scrambler,
       optional block code, LDPC parity, preamble, marks, precoder). Tests can
       damage mark or codeword bits, drop a gate early or add a thermal
       asperity.
   * - Front-end model
     - The model's cycle-accurate front end runs in lockstep with the device,
       on the same ADC words and gate, and is given each sector's settings
       from the cycle after its gate edge. Its codeword beats and end-of-sector
       reports are the expected front-end results.
   * - Buffer monitor
     - Bound to ``wp_top``. It captures the codeword beats the framer hands to
       the buffer, the first-pass detector LLR words on ``dwr_*``, lead points,
       cut actions and decoder occupancy.
   * - Sink
     - Takes ``m_axis`` with random or scheduled backpressure, checks that the
       payload holds while TREADY is low, and drops a partial packet on reset.
   * - Scoreboard
     - Matches packets to read gates in order and checks each one as listed
       below.

Every test starts with a hard reset, runs under a cycle watchdog (600,000
cycles, 3,000,000 for the long tests) and fails if it ran no check. The bench
prints one ``TEST name PASS`` or ``FAIL`` line per test and ends with
``tb_top: N passed, N failed``.

Packet checks
-------------

Every packet is checked for the following.

* It belongs to the oldest read gate without a packet, and its sequence number
  is that gate's count since reset, modulo 256.
* It has 512 beats for a 4 KiB sector and 64 for a 512-byte sector.
* TUSER is known, bits 39 to 35 are zero, and every beat carries the TLAST
  beat's status apart from OUTCOME and INVALID.
* BACKUP and TA match the front-end model's end-of-sector report, and the
  framer's codeword beats match the model's beat for beat.
* A sector without a codeword carries the front end's outcome, zero data and
  zero iteration counts.
* A sector with a codeword is replayed by the model with the full budgets, or
  with the reported G and L if it was cut. G, L, the unsatisfied count, the
  outcome, the invalid-codeword flag and every data beat must match.
* Every first-pass LLR of the sector was written to the buffer and matches the
  model.
* In the clean tests the data must also equal the user data that was written.

Tests
-----

Run one test with ``+test=NAME``, several with a comma-separated list, a group
with a trailing ``*``, the CI set with ``+test=all`` (the default) and the long
tests with ``+test=long``.

.. list-table::
   :header-rows: 1
   :widths: 20 58 12 10

   * - Test
     - Stimulus and checks
     - Review rows
     - Set
   * - ``apb_reset``
     - Register header agreement, reset value of every register, ``irq`` and
       ``m_axis_tvalid`` low.
     -
     - CI
   * - ``apb_shadow_commit``
     - Shadow readback, ARMED, active set unchanged until a gate edge, kept
       without a COMMIT, retry set separate from the active set.
     -
     - CI
   * - ``apb_errors``
     - Every PSLVERR case of the register map, load errors (out-of-order
       entry, 65 edges in a layer, nine layers, missing layer end, duplicate
       codeword), reopen, TBLERR and ``irq``, reads of write-only registers,
       FLUSH reading as zero.
     - DR-8
     - CI
   * - ``apb_bank_in_use``
     - OPEN refused for the armed zone's bank, the active zone's bank and a
       bank only a sector in flight uses, accepted for the other bank while
       traffic runs.
     - DR-4
     - CI
   * - ``apb_reset_edges``
     - Accesses during reset, in the first cycle after reset, and a transfer
       whose setup phase fell in reset.
     - DR-5
     - CI
   * - ``clean_2g2_512``, ``clean_2g2_4k``, ``clean_1g5_512``,
       ``clean_0g9_512``
     - Noiseless tanh channel, PR(12321), data back exactly.
     -
     - CI
   * - ``long_clean_0g9_4k``, ``long_clean_1g5_4k``, ``long_clean_eepr4``
     - The rest of the zone table, EEPR4 on the Lorentzian channel at density
       2.5.
     -
     - long
   * - ``zone_change``
     - Alternating 512-byte and 4 KiB zones on two edge banks, changed through
       the shadow set between sectors.
     - DR-4
     - CI
   * - ``long_use_case_1``
     - Sixteen back-to-back 4 KiB sectors at 2.2 Gb/s with noise, a damaged
       sector every eighth. Prints each hard sector's finish time in sector
       times and the detector and decoder utilization, and checks that no hard
       sector was cut.
     - DR-9
     - long
   * - ``cut_pressure``
     - Damaged 512-byte sectors back to back with large budgets. Expects cuts
       in a decode and in a detector pass, replays each cut sector with its
       reported counts, and checks that every cut action follows a lead point
       with four sectors in flight.
     - DR-1
     - CI
   * - ``never_converge``
     - A sector beyond repair leaves not converged with G and L at their
       budgets, and the next sector is unharmed.
     -
     - CI
   * - ``thermal_asperity``
     - An asperity in the middle of a sector sets TA and decodes bit-exact.
     -
     - CI
   * - ``sync_marks``
     - A damaged primary mark is found by the backup, and a sector with both
       marks damaged leaves as no sync with the NOSYNC interrupt.
     -
     - CI
   * - ``mark_last_window``
     - The primary mark position is measured on the model, then SYNC_WIN is
       set so that the mark ends on the last position of the window.
     -
     - CI
   * - ``gate_drop``
     - The gate falls in the middle of a codeword, the sector leaves
       truncated, and the next one decodes.
     -
     - CI
   * - ``overrun``
     - TREADY held low for 40,000 cycles under 16 sectors. Overruns are
       recorded, every gate still gives one packet in order, OVERRUN is
       raised.
     - DR-2
     - CI
   * - ``retry_hold``
     - HOLD_EN with a failing sector, STATUS.HELD and HELD_SEQ, RETRY with a
       different retry set replayed by the model, RELEASE of a second held
       sector, RELEASE with nothing held refused.
     - DR-2, DR-3, R-1
     - CI
   * - ``flush_beat_200``
     - FLUSH while beat 200 of a 4 KiB packet waits with TREADY low. The packet
       completes with TLAST and zero data, every other sector leaves flushed,
       FLUSH is raised, and a later sector decodes.
     - DR-5
     - CI
   * - ``reset_traffic``
     - Hard reset with sectors in flight, a STATUS read in the first cycle
       after it, then decoding with the tables loaded before the reset.
     - DR-5
     - CI
   * - ``long_sync_statistic``
     - 1,000 trials on a 128-bit preamble with random phase and a frequency
       offset within 0.3%. Each gate falls soon after the codeword starts. At
       least 99% must find the primary mark, and every miss is printed.
     -
     - long

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Where it is reached
   * - Every outcome code
     - good and not converged in most tests, no sync in ``sync_marks``,
       truncated in ``gate_drop`` and ``long_sync_statistic``, overrun in
       ``overrun``, flushed in ``flush_beat_200``.
   * - BACKUP, TA, RETRY, CUT and INVALID bits
     - ``sync_marks``, ``thermal_asperity``, ``retry_hold``, ``cut_pressure``.
       INVALID needs a block-coded zone, which no test uses yet.
   * - Cut in a decode and in a detector pass
     - ``cut_pressure`` counts both kinds of cut action.
   * - Both sector sizes and three rates
     - the clean tests and ``zone_change``.
   * - Every PSLVERR case
     - ``apb_errors`` and ``apb_reset_edges``.

Known limits
------------

The front-end settings in the bench (timing loop gains, AGC target and
equalizer taps) are starting values, not tuned presets. They give exact
decoding on the noiseless channels, but the damage levels of the hard sectors
in ``long_use_case_1`` and ``cut_pressure`` are not yet matched to a target
number of global iterations. The cut check is a necessary condition only. It
confirms a lead point just before each cut action and at least four sectors
with a codeword in flight, but it cannot see which of them still hold a
working slot. The write path is not built, so no test covers DR-6 and DR-7,
and use case 3 (MTR format) is not covered by this bench.

Back-end testbench
------------------

The back-end testbench (``tb_backend``) tests the scheduler, sector buffer,
detector array, LDPC decoder, release and control at the top level while the
front end is still being tuned. Its tests enter after the framer. The bench
instantiates the real ``wp_top`` and forces the framer outputs inside it
(``fe_beat_*``, ``fe_done_*``, ``fe_sync_err`` and ``fe_lead``), so the
conditioning, timing, equalizer and framing units run but their results are
not used. You drive ``rgate`` at the top port as the formatter would, and
program zones and load every table over APB as firmware would.

Stimulus
~~~~~~~~

Each sector is built by the reference model: random user data, scrambler,
optional block code, LDPC parity and, with PRE_EN, the precoder. The
equalized samples are the ideal response of the zone's target taps to the
NRZ bits, with the bits before media bit 0 taken from the detector start
state, plus white Gaussian noise of a chosen deviation, rounded and saturated
to 8 bits. The DDNP weights are set to 128 divided by that deviation.

The framer stand-in follows the framer interface at 2.2 Gb/s.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Gate period
     - 1,726 cycles for a 512-byte sector and 10,105 cycles for a 4 KiB
       sector, longer only where the codeword does not fit
   * - Gate low time
     - 32 cycles before the next rising edge
   * - First codeword beat
     - 40 cycles after the gate rises
   * - Beat rate
     - 11 beats in 12 cycles, beat ``b`` carrying media bits ``4b`` to
       ``4b + 3``
   * - ``fe_lead``
     - with the beat that holds bit ``nb x 384 - LEAD``
   * - ``fe_done_valid``
     - 3 cycles after the last beat, status ok, no sync or truncated
   * - ``fe_done_backup``
     - set on every second sector, to check that it reaches TUSER

The sink takes ``m_axis`` with TREADY high on 80% of cycles, or stalls it on
a schedule. The bench is built with ``--x-assign unique --x-initial unique``
and runs from random initial state with the bound checkers of the scheduler,
sector buffer, detector, SOVA engine, LDPC decoder, release and control.

Checks
~~~~~~

Every packet must belong to the oldest read gate without a packet, carry that
gate's sequence number, have the full length of its sector and repeat the
TLAST beat's status on every beat apart from OUTCOME and INVALID. A sector
with a codeword is replayed by the model with the G and L that its TUSER
reports. The replay must agree with those counts, and the outcome, the
unsatisfied-check count, the invalid-codeword flag and every data beat must
match. A sector that failed without a cut must report G = GBUD and L = LBUD.
The detector LLR words written on ``dwr_*`` are matched to their sector and
pass through ``job_seq`` and ``job_first``, and every pass up to G must have
written every LLR of the codeword, equal to the model's pass. An aborted pass
of a cut sector is compared where it was written.

Every cut action (``det_cancel`` or a rising ``dec_stop``) must follow an
``fe_lead`` pulse within 16 cycles, find at least four unfinished sectors
holding working slots, take the oldest unfinished sector that is not held and
end in a packet with the CUT bit. A sector counts as unfinished from its gate
until the decode that TUSER reports as its last, or until its cut.

Every test runs under a cycle watchdog (600,000 cycles, 4,000,000 for the
long test) and fails if it ran no check. The bench prints ``TEST name PASS``
or ``FAIL`` per test and ends with ``tb_backend: N passed, N failed``. Run one
test with ``+test=NAME``, the CI set with ``+test=all`` (the default) and the
long test with ``+test=long``.

.. list-table::
   :header-rows: 1
   :widths: 20 58 12 10

   * - Test
     - Stimulus and checks
     - Review rows
     - Set
   * - ``clean``
     - Three noiseless 512-byte sectors, then two 4 KiB sectors after a zone
       change, back to back. Each is good in one global and one local
       iteration and returns the written data.
     -
     - CI
   * - ``noisy_512``
     - Ten noisy 512-byte sectors at the full sector rate. Some need several
       global iterations, every packet matches the replay.
     -
     - CI
   * - ``cut_pressure``
     - Fourteen hard 512-byte sectors with GBUD 7 and LBUD 15. Expects cuts
       both in a decode and in a detector pass, each under buffer pressure.
     - DR-1
     - CI
   * - ``overrun``
     - TREADY low while sixteen 512-byte sectors and, after a zone change,
       three 4 KiB sectors arrive. Overruns of both sizes are recorded, leave
       in order with their own lengths, and OVERRUN is raised.
     - DR-2
     - CI
   * - ``hold_release``
     - With HOLD_EN, a failing sector is held (HOLD, STATUS.HELD,
       HELD_SEQ), nothing leaves behind it, and RELEASE lets it leave as not
       converged. RELEASE with nothing held is refused.
     - DR-2
     - CI
   * - ``hold_retry``
     - A held sector with five followers in the other decision stores is
       retried with a different retry set while a 4 KiB zone is armed. It
       keeps its 512-byte format, carries RETRY and matches the replay with
       the retry tuning.
     - DR-3
     - CI
   * - ``hold_cut``
     - A held sector with hard sectors streaming behind it. Cuts take the
       oldest sector that is not held, and the held sector is never cut.
     - DR-2
     - CI
   * - ``flush_200``
     - FLUSH while beat 200 of a 4 KiB packet waits with TREADY low. That
       packet completes with TLAST and zero data from the flush on, the other
       sector in flight leaves as a zero-payload flushed packet, FLUSH is
       raised and a later sector decodes.
     - DR-5
     - CI
   * - ``mtr_invalid``
     - MTR zone (block code m = 6, n = 8, branch table) with codebook bank 0
       loaded with the first MTR codebook and then with the second. Sectors
       encoded with the first codebook are flagged invalid and decode to
       zeros where their words are not in the second, including a failed
       sector.
     - DR-8
     - CI
   * - ``reset_traffic``
     - Hard reset with sectors in flight, an ID read whose setup phase is in
       the first cycle after reset, then traffic with the tables loaded before
       the reset and sequence numbers from zero.
     - DR-5
     - CI
   * - ``long_use_case_1``
     - Sixteen back-to-back 4 KiB sectors at 2.2 Gb/s, sectors 3 and 11
       chosen by the model to need four global iterations. No sector may be
       cut. Prints each hard sector's finish time in sector times and the
       detector and decoder utilization.
     - DR-9
     - long

Write-path tests
----------------

The write-path tests (``tb_tests_write.svh``) send user data on ``s_axis``,
raise ``wgate`` and pull ``wphy_*`` as the write PHY does, and compare the
written stream with the reference model's write chain. The PHY model pulls at
the zone's bit rate (a pull in a fraction rate/2.4 of the cycles, from the
first cycle of the gate) or in every cycle, and it keeps ``wgate`` low for 64
cycles between sectors. The s_axis driver inserts random gaps in TVALID.

Every written sector is checked for the following.

* Its NRZ bits and precompensation codes at the PHY port match the model bit
  for bit. The model computes the parity by Gaussian elimination over GF(2) on
  the expanded parity part, not by the dual-diagonal recursion, and its
  self-test compares the two.
* The codeword taken from the written stream (precoder undone) has zero
  syndrome. The bench computes H·c itself from the edge list in the code file
  that was loaded and from the layout rule, independently of both encoders.
* No pull in the gate finds ``wphy_valid`` low, ``wphy_valid`` is low in
  every cycle the gate stays high after the last group, and ``wphy_nrz`` and
  ``wphy_precomp`` are zero while ``wphy_valid`` is low.
* The written stream is put on the track through the channel model and read
  back through the ADC and the whole read path, and the packet must carry the
  user data sent, with outcome good. These read-backs check the data only and
  do not compare the read path with the model.

WFAULT, the WFAULT interrupt and WSTATUS are read after each step.

.. list-table::
   :header-rows: 1
   :widths: 25 55 10 10

   * - Test
     - What it checks
     - Covers
     - Set
   * - ``write_encode_512``
     - One 512-byte sector at 2.2 Gb/s with PPER 3 and a precompensation
       table that uses every code. WDONE counts it.
     - use case 6
     - CI
   * - ``write_gate_pull``
     - Four 512-byte sectors. Each gate rises when the specification's prefill
       bound has passed, without looking at ``wphy_valid``, and the PHY pulls
       from the gate's first cycle. ``wphy_valid`` must be high in that cycle.
       The third gate is dropped after 100 cycles, which must give DROP and
       leave the fourth sector whole.
     - DR-7
     - CI
   * - ``write_readback_4k``
     - Two 4 KiB sectors at 2.2 Gb/s, tanh channel, PR(12321), PPER 11.
     - use case 6
     - long
   * - ``write_readback_512``
     - Three 512-byte sectors at 2.2 Gb/s with the precoder on.
     - use case 6
     - long
   * - ``write_eepr4_0g9``
     - A 512-byte sector at 0.9 Gb/s on the Lorentzian channel at density 2.5
       with the EEPR4 target.
     - use case 6
     - long
   * - ``write_mtr``
     - Two precoded 512-byte sectors with the MTR codebook, branch table and
       PPER 4.
     - use case 6
     - long
   * - ``write_back_to_back``
     - Six 512-byte and three 4 KiB sectors back to back at the bit rate, with
       20 to 30% gaps in TVALID.
     - use case 6
     - long
   * - ``write_zone_change``
     - A COMMIT of a 4 KiB zone (other edge bank, seed and precompensation)
       after the first beat of a 512-byte sector and before its gate. The
       sector is written with the 512-byte settings and both sectors read back
       under their own zones.
     - DR-6
     - long
   * - ``write_fault_early``
     - A gate with no sector (EARLY), a gate two cycles after a TLAST (EARLY
       if ``wphy_valid`` was low, else a normal write), and a gate in the
       middle of a packet, whose remaining beats must be accepted and
       discarded. The next sector is written and read back exactly.
     - faults
     - long
   * - ``write_full_rate``
     - A 4 KiB sector pulled in every cycle, which must take S/4 cycles with
       no fault, then a sector at the bit rate.
     - faults
     - long
   * - ``write_fault_drop``
     - A gate dropped after 300 cycles (DROP), a gate held 40 cycles after the
       last group with pulls (no fault), and a normal sector after them.
     - DR-7, faults
     - long
   * - ``write_flush_mid_packet``
     - FLUSH after beat 200 of a 4 KiB packet. DISCARD is set, the other 312
       beats are accepted and discarded, and the next packet is written and
       read back exactly.
     - R-2
     - long
   * - ``write_wrong_length``
     - A packet with TLAST on beat 40 of 64 (SHORT, the rest written as zero
       data) and one with six beats past the end (LONG, the extra beats
       discarded), then a normal sector.
     - length rules
     - long
   * - ``write_reset_traffic``
     - Reset in the middle of a gate and of a packet. TREADY and
       ``wphy_valid`` stay low in reset with a beat and a pull offered, a
       WSTATUS read in the first cycle after reset returns zero, and a sector
       written afterwards with the tables loaded before the reset reads back.
     - reset
     - long
   * - ``write_then_read``
     - Two written sectors read back among two sectors built by the model.
     - use case 6
     - long

UNDERRUN cannot be reached from the ports as the specification stands,
because ``wphy_valid`` stays high in a gate until the last group unless a
fault has already occurred. ``write_full_rate`` checks that pulling in every
cycle raises no fault.
