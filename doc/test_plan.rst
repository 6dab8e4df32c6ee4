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
Verilator from random initial state, on a fixed seed, with every bound checker
of ``dv/assert`` compiled in. The bench raises Verilator's error limit so that
a failed assertion does not end the run, and a test fails if any assertion
failed while it ran.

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
       damage mark or codeword bits, write the primary mark late or as
       preamble, write the backup mark late, pin coded bits through the user
       data, add white noise, drop a gate early or add a thermal asperity.
   * - Front-end model
     - The model's cycle-accurate front end runs in lockstep with the device,
       on the same ADC words and gate, and is given each sector's settings
       from the cycle after its gate edge. Its codeword beats and end-of-sector
       reports are the expected front-end results.
   * - Buffer monitor
     - Bound to ``wp_top``. It captures the codeword beats the framer hands to
       the buffer, the first-pass detector LLR words on ``dwr_*``, lead points,
       cut actions, decoder occupancy, the front end's done reports
       (``fe_done_valid``) and the release handshakes on ``rel_*``. It also compares the outputs of the
       front-end stages (``cnd_*``, ``ip_*``, ``ag_*``, ``eq_*``, ``tl_adj``
       and ``tl_lock``) with the front-end model cycle by cycle, and prints
       the first cycle at which each output departs in each sector, so a
       mismatch is traced to the first stage that causes it. These prints are
       diagnostics and do not fail a test by themselves.
   * - Sink
     - Takes ``m_axis`` with random or scheduled backpressure, checks that the
       payload holds while TREADY is low, and drops a partial packet on reset.
   * - Scoreboard
     - Matches packets to read gates in order and checks each one as listed
       below.
   * - Interrupt rule
     - Samples ``irq``, ``rst_n`` and the APB ports at every rising edge.
       Each rise of ``rst_n`` starts the rule, and ``irq`` must then be low in
       every cycle until an IRQ_ENABLE write completes without PSLVERR,
       because reset clears IRQ_STATUS and IRQ_ENABLE. An unknown ``irq``
       fails at any time out of reset. Each test prints how many cycles the
       rule checked, and how many of them followed a reset within the test.

Every test starts with a hard reset, runs under a cycle watchdog and fails if
it ran no check. The watchdog allows 3,000,000 cycles to a test whose name
begins with ``long_`` and 600,000 to every other test, including the write
tests of the long set (``write_readback_4k``, ``write_back_to_back``,
``write_full_rate``). The bench
prints one ``TEST name PASS`` or ``FAIL`` line per test and ends with
``tb_top: N passed, N failed``.

Packet checks
-------------

Every packet is checked for the following.

* It belongs to the oldest read gate without a packet, and its sequence number
  is that gate's count since reset, modulo 256.
* RETRY is set exactly for the sectors that the test retried, and a sector
  reported good has UNSAT = 0.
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
* If the framer's beats differ from the model's, the model also replays the
  sector on the samples the device delivered. Data, counts and first-pass LLRs
  must match that replay too, which tells a back-end fault from a front-end
  one. The LLRs are then compared with that replay only.
* In the clean tests the data must also equal the user data that was written.
* A packet reported good must come from a decision store whose last decode
  has zero syndrome, as described below.

Every decode is also checked at the decoder's boundary. Two passive monitors
are bound to ``wp_ldpc_dec`` and ``wp_release`` (``tb_inv_mon.sv``). The first
collects the hard decisions of each decode's final pass from ``ddec_*`` in
media order and computes the syndrome itself, from the first MB layers of the
edge list that the bench loaded into the bank named by the binding, and from
the layout rule of the interface specification. ``dec_done_unsat`` must be
at least that count, because a row with a zero final APP value is
unsatisfied whatever its parity and the decisions do not show such values.
``dec_done_conv`` must be set exactly when ``dec_done_unsat`` is zero, so a
converged decode has zero syndrome. Neither check applies after an edge-list
error. The second monitor notes which decision store each release job reads.
At the top level every packet is paired with its release job in order, and a
packet whose TUSER outcome is good must come from a store whose last decode
had zero syndrome. The check runs in every top-level test.

Tests
-----

Run one test with ``+test=NAME``, several with a comma-separated list, a group
with a trailing ``*``, the CI set with ``+test=ci``, every directed test with
``+test=all`` (the default) and the long tests with ``+test=long``. The CI set
runs mostly at 2.2 Gb/s on 512-byte sectors. ``make coverage-ci`` runs it with
``write_mtr`` and ``write_wrong_length`` added, because the CI set alone leaves
the block decode and the write intake below the line target. Add ``+list`` to print the
selected names, one ``TESTLIST name`` line each, without running them.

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
   * - ``apb_duplicate_close``
     - A duplicate codeword in each codebook bank, written back to back or
       after idle cycles, followed by a CLOSE of that bank, a STATUS read or
       the CLOSE of another table's open bank, back to back and after one to
       five idle cycles. The CLOSE is refused, STATUS shows TBLERR with the
       bank still open, and the other bank closes. Once the error has
       settled, IRQ_STATUS holds TBLERR, ``irq`` is high and reopening the
       bank clears the error.
     - DR-8
     - CI
   * - ``apb_duplicate_irq``
     - The same placements with an IRQ_STATUS read as the follower, which
       must hold TBLERR from the transfer after the duplicate write on.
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
   * - ``apb_irq_reset``
     - TBLERR, from an edge-list entry written out of order, and FLUSH, from a
       flush with nothing in flight, are raised and enabled, and reset is
       applied with ``irq`` high, each cause once for one cycle and once for
       three or eight. ``irq`` must be low in every cycle of the reset, in the
       first cycle after it and in each of the next 23, and IRQ_STATUS,
       IRQ_ENABLE and STATUS read zero. Enabling both causes after a reset
       leaves ``irq`` low until one is raised again. ``irq`` takes its new
       level in the cycle after the access phase of each IRQ_ENABLE or
       IRQ_STATUS write and of the edge-list write that raises TBLERR, and in
       the access phase of each IRQ_STATUS read after a flush it must match
       the enabled causes that the read returns. An IRQ_ENABLE write whose
       access phase falls in a reset of four cycles or of one ends with
       PSLVERR and has no effect.
     - reset
     - CI
   * - ``clean_2g2_512``, ``clean_2g2_4k``
     - Noiseless tanh channel, PR(12321), data back exactly.
     -
     - CI
   * - ``clean_1g5_512``, ``clean_0g9_512``
     - The same at 1.5 and 0.9 Gb/s.
     -
     - all
   * - ``long_clean_0g9_4k``, ``long_clean_1g5_4k``, ``long_clean_eepr4``
     - The rest of the zone table, EEPR4 on the Lorentzian channel at density
       2.5.
     -
     - long
   * - ``zone_change``
     - Alternating 512-byte and 4 KiB zones on two edge banks, changed through
       the shadow set between sectors.
     - DR-4
     - all
   * - ``zone_commit_wgate``
     - A 512-byte sector of zone A (2.2 Gb/s, PR(12321)) with zone B
       (1.5 Gb/s, EEPR4) committed after its ``rgate`` edge and made active
       by a 20-cycle ``wgate`` pulse with no write sector, 24 to 54 cycles
       after the edge. Each sector reads back exactly with zone A, the active
       set reads zone B and WFAULT shows EARLY. A zone that a ``wgate`` edge
       alone makes active is then used by the next read sector.
     - R-6
     - all
   * - ``open_after_gate_commit``
     - A COMMIT of zone B (edge bank 1) in the cycle of the ``rgate`` edge of a
       zone A sector (edge bank 0), a ``wgate`` edge in the next cycle, and an
       OPEN of bank 0 two, three or four cycles after the ``rgate`` edge. Each
       OPEN is refused, zone B is active, and the sectors read back exactly.
     - DR-4
     - all
   * - ``noisy_512``
     - Six 512-byte sectors back to back on the tanh channel at 21 dB with
       10% DC offset and 15% jitter, TREADY high on 80% of cycles. Prints the
       global iterations of every sector and expects some sector to need more
       than one.
     -
     - CI
   * - ``long_use_case_1``
     - Use case 1 on the outer zone of the zone table
       (``tanh_2200_4k.zone``): sixteen back-to-back 4 KiB sectors at
       2.2 Gb/s on the tanh channel at 32 dB with 10% DC offset and 15%
       jitter, and a hard sector every eighth. A hard sector carries a thermal
       asperity in its middle and its own count of written-in errors. Before
       the first gate the model runs alone over
       the whole track and must decode every normal sector in one global
       iteration within the local budget and every hard sector in exactly
       four. The device must then match the model bit for bit, decode the same
       way, cut nothing and lose no sector. The run prints each hard sector's
       release time against the lead pulse of its third follower, and the
       detector and decoder utilization. The release time is printed, not
       checked, because the decision stores keep the cut away from a hard
       sector whose followers finish.
     - DR-9
     - long
   * - ``long_use_case_1_full``
     - Use case 1 at full load on the same zone file, track and SNR. Every
       normal sector has 75 media bits flipped, so that it needs all five
       local iterations of its one global iteration, and the sector every
       eighth carries an asperity of nine times the settled signal level and
       its own count of written-in errors, and needs four global iterations.
       The model runs alone over the track
       first and must decode every sector that way. The device must then match the model bit for bit (data,
       status and first-pass LLRs), decode the same way, leave every sector
       once and in order, cut nothing and overrun nothing. The run prints
       detector and decoder utilization and each hard sector's finish against
       its third follower's lead point.
     - DR-9
     - long
   * - ``long_use_case_1_op``
     - Use case 1 near the operating point: 24 undamaged 4 KiB sectors on
       the outer zone file. The run starts at 28 dB, where the
       floating-point chain reaches a sector failure rate of 1e-2 on
       512-byte sectors (verification chapter, Fixed-point loss), and lowers
       the SNR in 1 dB steps until the model alone fails at least one sector
       of the track, because 24 sectors rarely show a failure rate of 1e-2.
       Every failed sector must leave once, in order, flagged not converged,
       and every other sector must decode as the model did, with its planned
       global iterations and no cut.
     - DR-9
     - long
   * - ``cut_pressure``
     - Damaged 512-byte sectors back to back with large budgets. Expects cuts
       in a decode and in a detector pass, replays each cut sector with its
       reported counts, and checks that every cut action follows a lead point
       with four sectors in flight. Every cut sector must be matched with its
       cut (see the cut accounting below).
     - DR-1
     - CI
   * - ``never_converge``
     - A sector beyond repair leaves not converged with G and L at their
       budgets, and the next sector is unharmed.
     -
     - all
   * - ``thermal_asperity``
     - An asperity in the middle of a sector sets TA and decodes bit-exact.
     -
     - all
   * - ``sync_marks``
     - A damaged primary mark is found by the backup, and a sector with both
       marks damaged leaves as no sync with the NOSYNC interrupt.
     -
     - all
   * - ``mark_last_window``
     - Plays one track from reset and measures on the model where the primary
       mark ends (``k``). Plays the same track from reset with SYNC_WIN = k,
       where the mark must be found on the last window position and the
       sector decoded, and again with SYNC_WIN = k - 1, where the model and
       the device must both report no sync.
     -
     - all
   * - ``misframe_late_mark``
     - The 2.2 Gb/s Lorentzian zone file with EEPR4 on the 14-block code
       (NB 14, MB 3) and SYNC_TOL 2, on its noiseless channel with white
       noise of 0.3 ADC steps added over every sector. Five sectors have
       their primary mark, with the four bits before it, written one bit
       late, while the backup mark and the codeword stay in place. The user
       data of the first give every systematic block a first coded bit of 0
       and every parity block a first bit of 1. The other four carry random
       data whose last coded bit and the first bit of its block are 0. Read
       one bit late, each of these codewords differs from the written one
       rotated inside every block in at most one bit per systematic block,
       and in about half of its parity bits because of the parity pattern.
       Each late sector must leave as no sync with the
       NOSYNC interrupt, the clean sectors before and after them must return
       their data exactly, and every packet reported good must carry the
       written data.
     -
     - CI
   * - ``misframe_random_marks``
     - 48 sectors on the 2.2 Gb/s tanh zone file with PR(12321), each with
       its own zone committed before its gate: random primary and backup
       marks, SYNC_TOL drawn from 5 to 7, START from the backup mark and
       GBUD 1, so that the sectors that fail never cut later ones. White
       noise of 0.3 ADC steps lies over every sector and a burst of
       4 ADC steps over its primary mark and the four bits before it, so
       that some primary hits land one bit off. The user data are random
       with the last coded bit and the first bit of its block at 0. Every
       packet reported good must carry the written data, and at least one
       sector must leave as no sync.
     -
     - all
   * - ``misframe_backup_late``
     - The EEPR4 zone file at 2.2 Gb/s on the 14-block code (NB 14, MB 3),
       with the scrambler on, no block code, no precoder, PRE_LEN 128,
       SYNC_TOL 2, SYNC_WIN 125, BAK_OFF 40 and the marks F9D3 and 3754, on
       its noiseless channel with white noise of 0.3 ADC steps added over
       every sector, one sector per gate. Eight sectors have their primary
       mark written as preamble and their backup mark one bit late, so that
       the last mark bit takes the place of codeword bit 0. Four carry data
       whose first coded bit of every systematic block is 0, and four carry
       random data. Every late sector must leave as not converged or no sync,
       never good, and a clean sector before and after them must return its
       data exactly. Every packet reported good must carry the written data.
       The test prints for each sector which mark hit where, the offset at
       which the codeword was framed, the outcome and the flags, and for a
       good packet with other data how its decided codeword relates to the
       written one.
     -
     - CI
   * - ``misframe_primary_late3``
     - The zone, channel and noise of ``misframe_backup_late``. Four sectors
       have their primary mark written three bits late, over the first three
       gap bits, with the gap, the backup mark and the codeword in place, and
       carry data whose first three coded bits of every systematic block are
       0. The backup mark fits best outside the positions that the framer
       compares after a primary hit. Every late sector must leave as not
       converged or no sync, never good, and the checks and prints are those
       of ``misframe_backup_late``.
     -
     - CI
   * - ``asperity_erased_codeword``
     - The zone, channel and noise of ``misframe_backup_late`` with TA_THR 45,
       then, after a reset, the same fields on the 2.2 Gb/s tanh zone file
       with PR(12321) and its noiseless channel. On each target four sectors,
       with TA_EXT 8, 17, 27 and 37, carry a thermal asperity that starts at
       codeword bit 8, rises by 200 ADC steps with a time constant of 20 bits
       and decays by a factor of five over the codeword and postamble, so
       every cycle hits the threshold until after the end of the codeword.
       Their user data are random except that the first 16 coded bits are 0,
       so the few bits left unerased agree with the all-zero codeword. The
       erasure that the model's front end reports must run without a gap
       from one of these 16 bits to the last of the 5,376 codeword bits.
       Every erased sector must leave not converged with TA set, G at its
       budget and UNSAT nonzero, never good. A normal sector follows each
       erased one once the asperity has decayed, and it must return its data
       exactly with no bit erased. The test prints for each erased sector the
       erased bits, the outcome, G, L, UNSAT and TA, and how many bits of the
       codeword that carries the returned data differ from the written
       codeword.
     -
     - CI
   * - ``asperity_uncovered_column``
     - The zone fields of ``misframe_backup_late`` with TA_THR 45, TA_EXT 200,
       GBUD 3, LBUD 5, EQ_MU 3 with EQ_FREEZE set and a scrambler seed drawn
       from the test's seed, on ``code_512_nb14_uncovered``. That edge list is
       the 14-block code with every edge of column 0 removed, so codeword bits
       0 to 383 lie in no check row. The test runs on EEPR4 and on PR(12321)
       at 2.2 Gb/s from their zone files and at 1.2 Gb/s from the 1.5 Gb/s
       zone files with STEP and LEAD set for the lower rate, each on its zone
       file's noiseless channel with white noise of 0.3 ADC steps and after a
       reset. In each of the four runs three sectors of random data carry a
       thermal asperity that starts at codeword bit 8, rises by 200 ADC steps
       within a few bits and decays with a time constant of 60 bits, and a
       normal sector follows them. The erasure that the model's front end
       reports must run without a gap from one of the first 16 bits to a bit
       no later than 383. Every erased sector must leave not converged with TA
       set, G at its budget and UNSAT nonzero, never good, and the normal
       sector must return its data exactly with no bit erased. The test prints
       the same figures as ``asperity_erased_codeword``.
     -
     - CI
   * - ``gate_drop``
     - The gate falls in the middle of a codeword, the sector leaves
       truncated, and the next one decodes.
     -
     - all
   * - ``recovery_traffic``
     - Twelve back-to-back sectors with backpressure: two clean sectors, then a
       thermal asperity, a damaged primary mark, a sector that never
       converges and a gate dropped mid-codeword, each followed by clean
       sectors. Every gate gives one packet in order, good sectors have zero
       syndrome, and every sector matches the model.
     -
     - all
   * - ``overrun``
     - TREADY held low for 30,000 cycles under 15 sectors. Overruns are
       recorded, every gate still gives one packet in order, OVERRUN is
       raised.
     - DR-2
     - CI
   * - ``overrun_sizes``
     - TREADY held low while sixteen 512-byte sectors and, after a zone
       change, two 4 KiB sectors arrive. While the sink is stalled the cut
       keeps freeing working slots, so overruns begin only when the order
       queue holds its twelve normal entries, and the 4 KiB gates join the
       same run. Overruns of both sizes leave in order with their own
       lengths, and the monitor checks that every release handshake follows
       its sector's front-end done report.
     - DR-2
     - all
   * - ``hold_release``
     - HOLD_EN with a failing sector and two clean sectors behind it. RELEASE
       with nothing held is refused, HOLD, STATUS.HELD and HELD_SEQ are
       checked, nothing leaves while the sector is held, and RELEASE lets it
       leave as not converged.
     - DR-2
     - CI
   * - ``retry_hold``
     - HOLD_EN with a failing sector, RETRY with a different retry set
       replayed by the model, RELEASE of a second held sector, RELEASE with
       nothing held refused.
     - DR-2, DR-3, R-1
     - all
   * - ``hold_retry``
     - A held sector with five followers waiting is retried with a different
       retry set while a 4 KiB zone is armed. It keeps its 512-byte format,
       carries RETRY and matches the replay with the retry tuning.
     - DR-3
     - all
   * - ``hold_cut``
     - A held sector with five sectors beyond repair streaming behind it on a
       zone with budgets of 7 and 15. The held sector is never cut, and a cut
       acts under buffer pressure before the held sector is released. The
       test sets its own sector seeds.
     - DR-2
     - all
   * - ``edge_list_short``
     - Edge bank 1 holds the first two layers of the 512-byte code, and a
       zone with MB 4 names it, between sectors of a zone on a full list.
       Both zones are the 2.2 Gb/s tanh zone file with its baseline loop, on
       its AFE scale, because the channel carries a DC share of 10%.
       The affected sector leaves once, in order, not converged with LOCAL 0,
       UNSAT 4,095, G at the budget and the FAIL interrupt, and its data are
       the model's replay with a local budget of zero. The sectors around it
       decode exactly. Bank 1 is then loaded in full and the zone decodes.
     -
     - all
   * - ``edge_list_nb``
     - Edge bank 1 holds the 4 KiB code, whose columns reach 95, and a zone
       with the 512-byte code's NB of 16 names it. COMMIT accepts the zone,
       and its sector leaves once, in order, as an edge-list error (not
       converged, LOCAL 0, UNSAT 4,095, G at the budget, the model's replay
       with a local budget of zero, FAIL interrupt). The sectors around it
       decode exactly.
     -
     - all
   * - ``retry_repeat``
     - A held sector is retried with one retry set, fails and is held again,
       and is retried with a larger set. After RELEASE it leaves with RETRY
       and the G and L of the last retry alone, and RELEASE with nothing held
       is refused.
     -
     - all
   * - ``retry_stream``
     - A held sector with eight 512-byte followers arriving at the full
       2.2 Gb/s rate. RETRY is issued while followers still arrive, the retry
       fails and the sector is held again, then RELEASE. Every gate gives one
       packet in order, the held sector leaves first with RETRY and the retry
       budget, and the followers match the model whether they decode, are
       cut or overrun.
     - R-1, DR-2
     - all
   * - ``retry_zone_change``
     - A 512-byte sector is held, a 4 KiB zone on the other edge bank is
       committed and made active by the next gate, OPEN of the held sector's
       bank is refused, and RETRY is issued during the 4 KiB sector. The
       retried sector keeps its 512-byte format and runs the retry tuning,
       and the 4 KiB sector decodes exactly.
     - DR-3
     - all
   * - ``retry_pslverr``
     - RETRY and RELEASE with nothing held, RETRY in the first cycle after a
       reset, and RETRY after a flush has discarded the held sector all end
       with PSLVERR. The flushed sector leaves as flushed and a later sector
       decodes.
     - DR-2
     - all
   * - ``mtr_invalid``
     - MTR zone (block code m = 6, n = 8, branch table, precoder) with
       codebook bank 0 loaded with the first MTR codebook and then with the
       second. Sectors written with the first codebook are flagged invalid and
       match the model's release through the second.
     - DR-8
     - all
   * - ``flush_beat_200``
     - FLUSH while beat 200 of a 4 KiB packet waits with TREADY low. The packet
       completes with TLAST and zero data, every other sector leaves flushed,
       FLUSH is raised, and a later sector decodes.
     - DR-5
     - CI
   * - ``flush_fail``
     - FLUSH while a 512-byte packet is in the release: mid-packet with TREADY
       high, with TREADY low from before the release until 60 cycles after the
       flush, and while its TLAST beat waits with TREADY low. The first two
       leave flushed and the third leaves good with its data. DONE and FLUSH
       are set each time, and FAIL only for a packet that left other than
       good.
     - DR-5
     - all
   * - ``overrun_no_slot``
     - HOLD_EN with GBUD 1 and LBUD 1, and four sectors beyond repair spaced so
       that each ends not converged before the next lead point. They keep
       every working slot and none can be cut, so the three followers have
       no slot at their first beat and take their own overrun entries. The
       second follower's gate falls mid-sector. The held sectors are released
       in read-gate order with HELD_SEQ checked, and the last follower reaches
       the head before its front-end done report. The followers, the dropped
       one included, leave as overruns with zero data because each delivered
       a beat without a slot. No cut acts, every release follows its sector's
       done report, and the event counters match the packets.
     - DR-2
     - CI
   * - ``flush_no_slot``
     - The same four sectors and three followers, then FLUSH with HOLD_EN
       still set while the held sector waits and the last follower is on the
       media. Every sector gated before the flush leaves flushed with zero
       data, zero counts and CUT, BACKUP and TA clear. STATUS.HELD is clear
       after the flush and RELEASE ends with PSLVERR. FLUSH is raised, two
       later sectors decode exactly, and the event counters, kept across the
       flush, match the packets.
     - DR-5
     - CI
   * - ``flush_overrun_run``
     - TREADY held low while sixteen 512-byte sectors arrive, so the order
       queue ends in a run of overruns. FLUSH while the first packet waits on
       ``m_axis`` and the newest sector of the run is still on the media, then
       three more gates with the sink still stalled. The sixteen leave
       flushed, the first with zero data after its first beat and the others
       with zero data and counts. The three later gates join the run and
       leave behind them as overruns. FLUSH and OVERRUN are raised, a later
       sector decodes exactly, and MET_SECTORS, MET_FAILS and MET_OVERRUNS
       count every packet across the flush.
     - DR-2, DR-5
     - CI
   * - ``no_slot_reports``
     - The same four sectors keep every slot. Then a gate over blank track,
       a sector whose gate rises 34 cycles after the blank one falls, three
       sectors whose gates fall 55, 70 and 100 cycles after they rise, and a
       last full sector. A follower that delivered a beat must leave as an
       overrun, and one that delivered none with the front-end model's
       outcome (no sync or truncated). The held sectors are then released,
       a later sector decodes exactly, no cut acts, and the event counters,
       MET_SYNC_MISS included, match the packets and reports.
     - DR-2
     - CI
   * - ``flush_waiting``
     - The same four sectors keep every slot, and a gate over blank track
       waits for a slot. FLUSH 100 cycles after that gate rises, before its
       no-sync report. Every sector gated before the flush, the waiting one
       included, leaves flushed with zero data and counts, the waiting one
       after its report. FLUSH is raised and two later sectors decode
       exactly.
     - DR-5
     - CI
   * - ``report_edge``
     - The test first measures how many cycles after a gate drop in
       mid-codeword the front-end model reports the sector. Seven sectors are
       then dropped 600 cycles after their gates rise, each followed by a
       150-cycle gate over the rest of its media, timed so that the dropped
       sector's report falls from three cycles before to three cycles after
       that gate's rising edge. This is run once with free slots, where the
       dropped sectors leave truncated, and once behind four sectors that
       keep every slot under hold, where they leave as overruns. A second
       gate leaves with the front-end model's outcome, or as an overrun if it
       found twelve entries of the order queue in use. The test checks that
       one report met a rising edge in each part, and the event counters of
       each part.
     - DR-2
     - CI
   * - ``release_report``
     - The test measures the report latency of a 150-cycle gate over blank
       track. Four sectors then keep every slot under hold, and in each of 17
       rounds a blank gate waits for a slot while RELEASE of the held sector
       is issued at a different time, in steps of 12 cycles from 190 cycles
       before to 2 cycles after the blank gate's predicted no-sync report. A
       new sector beyond repair takes the freed slot for the next round. Every blank gate leaves with the outcome
       that the front-end model and the queue rule give, every held sector
       leaves not converged after its RELEASE, and two later sectors decode
       exactly.
     - DR-2
     - all
   * - ``reset_traffic``
     - Hard reset with five sectors in flight and TREADY high on 70% of cycles.
       A sector's gate is high in the first cycle after reset and an ID read
       starts in that cycle. The gate counts as a rising edge, binds the
       all-zero settings and leaves as no sync with sequence number 0. Three
       sectors then decode with the tables loaded before the reset.
     - DR-5
     - CI
   * - ``sync_statistic``, ``long_sync_statistic``
     - 40 (CI) or 1,000 (long) trials on a 128-bit preamble of the noiseless
       tanh channel at 2.2 Gb/s, with random phase and a frequency offset
       within 0.3%. Each gate falls soon after the codeword starts. At least
       99% must find the primary mark, and every miss is printed.
     -
     - CI, long
   * - ``long_sync_0g9``, ``long_sync_1g5``, ``long_sync_2g2``
     - Use case 2 on each zone rate: 1,000 trials of EEPR4 on the Lorentzian
       channel at density 2.5 and 26 dB, random phase, a frequency offset of
       +0.3% or -0.3% in turn, a 128-bit preamble. The zone's equalizer taps
       and AGC target are designed by the model for the channel, and the
       timing gains are those of the timing bench. Each gate falls 440 bits
       after it rises. The fraction found at the first opportunity is printed
       against 99%, with every miss.
     -
     - long
   * - ``long_sync_tanh_0g9_20db``, ``long_sync_tanh_1g5_20db``,
       ``long_sync_tanh_2g2_20db``, ``long_sync_tanh_0g9``,
       ``long_sync_tanh_1g5``, ``long_sync_tanh_2g2``
     - Use case 2 on the committed 512-byte tanh zone files at 0.9, 1.5 and
       2.2 Gb/s: 1,000 trials of PR(12321) on the tanh channel at density 1.5
       with the zone's ADC scale, 10% DC offset and 15% jitter, at the zone
       table's reference noise of 20 dB (``_20db``) and at 28 dB. Each trial
       has a random phase, a frequency offset of +0.3% or -0.3% in turn and a
       128-bit preamble, and its gate falls 440 bits after it rises. The
       fraction found at the first opportunity is printed against 99%, with
       every miss, and every packet is checked against the model.
     -
     - long
   * - ``long_sync_lorentz_0g9_20db``, ``long_sync_lorentz_1g5_20db``,
       ``long_sync_lorentz_2g2_20db``
     - The same trials on the committed 512-byte Lorentzian zone files with
       EEPR4 at the zone table's reference noise of 20 dB.
     -
     - long
   * - ``long_sync_op_tanh_0g9``, ``long_sync_op_tanh_1g5``,
       ``long_sync_op_tanh_2g2``, ``long_sync_op_lorentz_0g9``,
       ``long_sync_op_lorentz_1g5``, ``long_sync_op_lorentz_2g2``
     - The same trials on each 512-byte zone file at its operating point
       (see Operating points). A zone without a measured operating point
       fails its test.
     -
     - long
   * - ``next_sector_4k``
     - Four 4 KiB sectors on the tanh zone file at 2.2 Gb/s and 30 dB. The
       codeword samples of the second carry added white noise of half the ADC
       scale, so that it fails. The third and fourth must find their primary
       mark and return their data exactly, and every packet is checked
       against the model.
     -
     - all
   * - ``dc_offset_tanh``
     - 32 back-to-back sectors on the 512-byte tanh zone file at 2.2 Gb/s
       with the channel's 10% DC share, at the zone's operating point, with
       a frequency offset of 0.15%. The zone must turn the baseline loop on,
       every packet is checked against the model, and at most two sectors
       may fail (three or more have a probability of about 0.4% at a failure
       rate of 1e-2).
     -
     - all
   * - ``mra_tanh``
     - Six back-to-back sectors on the 512-byte tanh zone file at 2.2 Gb/s
       and the zone's operating point, read through a head with MR
       asymmetry (the channel model adds 0.12 ``y^2`` to the head signal
       ``y``). The zone's MRA is set to the value that cancels it,
       ``0.12 * 2^12`` over the zone's ADC scale (23). Every packet is
       checked against the model. Before the first gate the model runs
       alone over the same track with that MRA and with MRA 0. The device
       must decode every uncut sector as the first run did, and the second
       run must leave a larger mean square equalizer error than the first.
       Both runs print their error, failed sectors and local iterations.
       On this revision (``make bench-tb_top PLUSARGS=+test=mra_tanh``) the
       model alone gave a mean square error of 26.33 with MRA 23 against
       39.74 with MRA 0, and 8 against 13 local iterations over the six
       sectors, with no sector failing in either run.
     -
     - CI
   * - ``loaded_target``
     - The loaded target of `Loaded target`_ on the tanh channel at
       2.2 Gb/s, with the equalizer taps and AGC target designed by the
       model, LMS on (EQ_MU 3) and the PR(12321) tracking gains. Two
       noiseless sectors must return their data exactly, then three sectors
       at 26 dB are read on a new track. Every packet is checked against the
       model.
     -
     - CI
   * - ``metrics_frontend``
     - Six 512-byte sectors (two clean, a damaged primary mark, an asperity,
       both marks damaged, clean). After each front-end done report the
       front-end metric group is read over APB and compared with the sums the
       bench computes from the front-end model's equalizer and timing outputs.
       A snapshot is then compared with the interval's packets and reports
       (sectors, fails, cuts, overruns, missed marks, backup marks, TA) and
       with the model's count of low-reliability LLRs over every detector
       pass. The counters must read the old snapshot while new sectors run,
       one decode alone must give MET_STALL_TOTAL = MET_STALL_LAST, MET_ITER
       must equal the last packet's TUSER fields, and an empty interval reads
       zero.
     -
     - CI
   * - ``metrics_events``
     - The counter snapshot over three intervals: noisy sectors needing
       several global iterations, hard sectors forcing cuts, and overruns
       under long backpressure. MET_LOWREL is compared with the model only
       in intervals without a cut or a retry.
     -
     - all
   * - ``metrics_lowrel_globals``
     - Lone 512-byte sectors with a local budget of one or two and a global
       budget of six, on a noisy, a noiseless and a mildly noisy track.
       MET_LOWREL of each sector's interval is compared with the model's count
       over every detector pass, and at least two sectors of two or more
       global iterations must be compared.
     -
     - all
   * - ``metrics_snapshot_edge``
     - A SNAP write whose access phase falls in the cycle of a front-end done
       report (a no-sync report, and a truncated report with the backup mark
       and TA), and one cycle before and after it. The report must count in
       the new interval when it is in the copy cycle or later, and in the
       closed one otherwise. Packet counters are checked over both intervals
       together, because the ports do not show the cycle of a packet event.
     -
     - all
   * - ``metrics_stalls``
     - MET_STALL_LAST and MET_STALL_TOTAL of lone sectors on the ordered and
       badly ordered 512-byte codes and the 4 KiB code, against the bench's
       own stall count from the edge list and the interlock rules of the LDPC
       chapter. Snapshots every 300 cycles during a sector of five decodes
       must each hold whole decodes.
     -
     - all
   * - ``format_scrambler_off``
     - Two noiseless 512-byte sectors at 2.2 Gb/s on PR(12321) with the
       scrambler bypassed (SCR_EN 0). Data, status and LLRs bit-exact with the
       model.
     -
     - CI
   * - ``format_scrambler_off_noisy``
     - Four 512-byte sectors with SCR_EN 0 on the tanh channel at 21 dB with
       10% DC offset and 15% jitter, TREADY high in 80% of cycles, bit-exact
       with the model's replay.
     -
     - all
   * - ``format_scrambler_switch``
     - Four clean sectors whose zone changes SCR_EN and SCR_SEED between
       sectors through the shadow set (off, on with a zero seed that loads
       0xFFFF, on with 0xFFFF, off with a zero seed), each bound to its own
       setting.
     -
     - all

   * - ``noiseless_zones_512``
     - Every 512-byte zone file of the zone table (tanh with PR(12321) and
       Lorentzian with EEPR4, each at 0.9, 1.5 and 2.2 Gb/s) on its own
       noiseless channel at the file's ADC scale. One sector per zone, with
       the scrambler as the file sets it (on) and switched off on every other
       zone. The data must come back exactly and match the model.
     -
     - CI
   * - ``noiseless_zones_512_swap``
     - The same with the other scrambler setting on each zone, so that the
       two tests together read every 512-byte zone both ways.
     -
     - all
   * - ``noiseless_zones_4k``
     - Every 4 KiB zone file, one sector with the scrambler on and one with
       it off.
     -
     - all
   * - ``noiseless_mtr``
     - The MTR zone of ``mtr_invalid`` (block code m = 6, n = 8, branch table,
       precoder, PPER 4) on the noiseless tanh channel. Two sectors with the
       scrambler on and two with it off, data back exactly.
     -
     - all
   * - ``noiseless_parity_split``
     - The rate-8/10 code of ``split.cb`` with the branch table of
       ``split_branch.bt`` (BT_LEN 10, no precoder) on the 20-block MTR code
       with PPER 4, so that each of the three inner parity blocks splits a
       codeword. Two sectors with the scrambler on and two with it off on the
       noiseless tanh channel, data back exactly, and the branch-table checker
       finds no violation.
     -
     - all
   * - ``iteration_budgets``
     - One hopeless 512-byte sector (1,200 flipped media bits) for every
       pair of GBUD 1 to 4 and LBUD 1 to 5, each drained before the next so
       that none is cut. Each must leave not converged, uncut, with G equal to
       GBUD and L equal to LBUD, and match the model's replay.
     -
     - all
   * - ``good_syndrome_count``
     - Three clean sectors. The syndrome monitors must have paired exactly
       three good packets with their decodes, which shows that the
       good-sector check runs.
     -
     - CI
   * - ``read_zone_wgate_edge``
     - The 512-byte Lorentzian zone file at 2.2 Gb/s with EEPR4 (zone A) is
       armed, and a sector written with it is read. After its read gate edge
       the same format at 1.5 Gb/s on PR(12321) (zone B) is committed, and
       ``wgate`` rises for 20 cycles with no write sector, 22 to 56 cycles
       after the read gate edge in steps of 2 and once 400 cycles after it.
       One more sector is read with no ``wgate``. Each ``wgate`` must be an
       EARLY fault that makes zone B active, and every sector must return its
       data exactly and match the model run with zone A.
     - zone binding
     - CI
   * - ``flush_release_fail``
     - The Lorentzian EEPR4 zone at 2.2 Gb/s on the three-layer 14-block code
       with GBUD 1 and LBUD 3, on the noiseless channel. A clean sector gives
       the cycles of its first and last beats on ``m_axis`` after its read
       gate edge. One sector per point is then flushed at a fixed distance
       from its own read gate edge, from 8 cycles before that first beat to 4
       cycles after the last in steps of 6 with TREADY high, and 15, 65, 115,
       165 and 215 cycles after the first beat with TREADY low from 40 cycles
       before it until 60 cycles after the flush. Beats before the flush must
       carry the written data with outcome good and the later beats zero data
       with outcome flushed. At least four flushes must fall inside the
       packet, and each stalled packet must turn flushed at beat 1. After
       every packet DONE and FLUSH must be set, and FAIL and ``irq`` (FAIL
       alone enabled) exactly when it left flushed. Each flush's distance from
       the model's front-end report is printed. Two later sectors decode
       exactly.
     - DR-5
     - CI
   * - ``flush_decode_phases``
     - The zone and the measured first beat of ``flush_release_fail``. One
       sector per point is flushed from 200 to 8 cycles before the first beat
       in steps of 4, which covers the decoder's load and its final pass. Every
       packet must leave flushed with zero data, with FAIL and FLUSH set, and no
       bound assertion may fail around any flush. Two later sectors decode
       exactly.
     - DR-5
     - all
   * - ``reset_one_cycle``
     - ``rst_n`` is held low for exactly one cycle at six points: 300 cycles
       into a write gate with the PHY pulling, 400 and 41 cycles after a read
       gate edge with the gate high through the reset, 40 and 501 cycles after
       a read gate falls, and after beat 20 of a packet on ``m_axis``. An ID
       read or an IRQ_ENABLE write starts in the first cycle after each reset
       and must complete, and ``m_axis_tvalid`` must be low. A read gate high
       across the reset is a new sector with the settings of reset and leaves
       as no sync. The write gate across the reset is an EARLY fault with
       ``wphy_valid`` low, WDONE reads zero, and a sector written afterwards
       reads back. A clean sector after each read reset decodes exactly, and
       no bound assertion may fail.
     - reset
     - CI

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
     - ``sync_marks``, ``thermal_asperity``, ``retry_hold``, ``cut_pressure``,
       ``mtr_invalid``.
   * - Cut in a decode and in a detector pass
     - ``cut_pressure`` counts both kinds of cut action.
   * - Both sector sizes and three rates
     - the clean tests and ``zone_change``.
   * - Every PSLVERR case
     - ``apb_errors`` and ``apb_reset_edges``.
   * - Every channel-quality metric read against the model
     - ``metrics_frontend``, ``metrics_events``, ``metrics_lowrel_globals``
       and, for MET_STALL_LAST and MET_STALL_TOTAL, ``metrics_stalls``.

The functional covergroups of the verification chapter are read from the
merged data of ``make coverage``. The table gives every bin of the crosses and
of the action, error and corner groups, its hits over ``+test=all`` in the
coverage run of revision 06a6dc5, and the first two of the tests that hit it,
as the report names them from each test's ``cover`` lines. ``write_underrun``
is never hit, because UNDERRUN cannot be raised from the ports while the core
works as specified, and the exclusion list gives that reason.

.. list-table::
   :header-rows: 1
   :widths: 52 10 38

   * - Bin
     - Hits
     - Tests that hit it
   * - ``cg_action.cut``
     - 42
     - ``cut_pressure``, ``format_scrambler_off_noisy``
   * - ``cg_action.flush``
     - 31
     - ``flush_beat_200``, ``flush_no_slot``
   * - ``cg_action.hold``
     - 46
     - ``hold_cut``, ``hold_release``
   * - ``cg_action.retry``
     - 5
     - ``hold_retry``, ``retry_hold``
   * - ``cg_corner.budget_buffer_full``
     - 36
     - ``hold_cut``, ``metrics_events``
   * - ``cg_corner.interp_skip_window_edge``
     - 1094
     - ``apb_bank_in_use``, ``clean_0g9_512``
   * - ``cg_corner.parity_splits_codeword``
     - 4
     - ``noiseless_parity_split``
   * - ``cg_corner.retry_zone_change``
     - 1
     - ``retry_zone_change``
   * - ``cg_corner.sync_last_window``
     - 1
     - ``mark_last_window``
   * - ``cg_error.backup_sync``
     - 4
     - ``metrics_frontend``, ``metrics_snapshot_edge``
   * - ``cg_error.edge_list_error``
     - 2
     - ``edge_list_nb``, ``edge_list_short``
   * - ``cg_error.no_sync``
     - 40
     - ``apb_shadow_commit``, ``mark_last_window``
   * - ``cg_error.thermal_asperity``
     - 5
     - ``metrics_frontend``, ``metrics_snapshot_edge``
   * - ``cg_error.write_drop``
     - 2
     - ``write_fault_drop``, ``write_gate_pull``
   * - ``cg_error.write_early``
     - 4
     - ``write_fault_early``, ``write_reset_gate``
   * - ``cg_error.write_edge``
     - 2
     - ``write_edge_list_short``
   * - ``cg_error.write_long``
     - 1
     - ``write_wrong_length``
   * - ``cg_error.write_short``
     - 1
     - ``write_wrong_length``
   * - ``cg_error.write_underrun``
     - 0
     - none (excluded, see below)
   * - ``cg_format.x_format.rate_0g9_x_size_4k_x_eepr4``
     - 2
     - ``noiseless_zones_4k``
   * - ``cg_format.x_format.rate_0g9_x_size_4k_x_pr12321``
     - 2
     - ``noiseless_zones_4k``
   * - ``cg_format.x_format.rate_0g9_x_size_512_x_eepr4``
     - 3
     - ``noiseless_zones_512``, ``noiseless_zones_512_swap``
   * - ``cg_format.x_format.rate_0g9_x_size_512_x_pr12321``
     - 3
     - ``clean_0g9_512``, ``noiseless_zones_512``
   * - ``cg_format.x_format.rate_1g5_x_size_4k_x_eepr4``
     - 2
     - ``noiseless_zones_4k``
   * - ``cg_format.x_format.rate_1g5_x_size_4k_x_pr12321``
     - 2
     - ``noiseless_zones_4k``
   * - ``cg_format.x_format.rate_1g5_x_size_512_x_eepr4``
     - 2
     - ``noiseless_zones_512``, ``noiseless_zones_512_swap``
   * - ``cg_format.x_format.rate_1g5_x_size_512_x_pr12321``
     - 3
     - ``clean_1g5_512``, ``noiseless_zones_512``
   * - ``cg_format.x_format.rate_2g2_x_size_4k_x_eepr4``
     - 2
     - ``noiseless_zones_4k``
   * - ``cg_format.x_format.rate_2g2_x_size_4k_x_pr12321``
     - 14
     - ``clean_2g2_4k``, ``flush_beat_200``
   * - ``cg_format.x_format.rate_2g2_x_size_512_x_eepr4``
     - 2
     - ``noiseless_zones_512``, ``noiseless_zones_512_swap``
   * - ``cg_format.x_format.rate_2g2_x_size_512_x_pr12321``
     - 356
     - ``apb_bank_in_use``, ``clean_2g2_512``
   * - ``cg_iterations.x_iterations.glob_1_x_loc_1``
     - 154
     - ``apb_bank_in_use``, ``clean_1g5_512``
   * - ``cg_iterations.x_iterations.glob_1_x_loc_2``
     - 119
     - ``apb_bank_in_use``, ``clean_0g9_512``
   * - ``cg_iterations.x_iterations.glob_1_x_loc_3``
     - 12
     - ``iteration_budgets``, ``metrics_events``
   * - ``cg_iterations.x_iterations.glob_1_x_loc_4``
     - 5
     - ``cut_pressure``, ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_1_x_loc_5``
     - 6
     - ``cut_pressure``, ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_2_x_loc_1``
     - 4
     - ``iteration_budgets``, ``metrics_events``
   * - ``cg_iterations.x_iterations.glob_2_x_loc_2``
     - 2
     - ``iteration_budgets``, ``metrics_events``
   * - ``cg_iterations.x_iterations.glob_2_x_loc_3``
     - 5
     - ``hold_cut``, ``hold_release``
   * - ``cg_iterations.x_iterations.glob_2_x_loc_4``
     - 2
     - ``iteration_budgets``, ``thermal_asperity``
   * - ``cg_iterations.x_iterations.glob_2_x_loc_5``
     - 8
     - ``iteration_budgets``, ``metrics_events``
   * - ``cg_iterations.x_iterations.glob_3_x_loc_1``
     - 5
     - ``format_scrambler_off_noisy``, ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_3_x_loc_2``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_3_x_loc_3``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_3_x_loc_4``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_3_x_loc_5``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_4_x_loc_1``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_4_x_loc_2``
     - 2
     - ``iteration_budgets``, ``mtr_noisy_25db``
   * - ``cg_iterations.x_iterations.glob_4_x_loc_3``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_4_x_loc_4``
     - 1
     - ``iteration_budgets``
   * - ``cg_iterations.x_iterations.glob_4_x_loc_5``
     - 14
     - ``format_scrambler_off_noisy``, ``iteration_budgets``

Operating points
----------------

A zone's operating point is the SNR at which its floating-point chain reaches
a sector failure rate of 1e-2. The tests take the first point of the zone's
pilot in ``make accuracy`` (2 dB steps from 18 dB) at which the
floating-point chain failed no sector, which is the rule the sweep itself
applies when its pilot is too small to see 1e-2. On the tanh zone at
2.2 Gb/s the main run of the sweep then shows a floor of 1% to 3% from 26 to
35 dB, so no SNR of that zone reaches 1e-2 and 28 dB is used. The main run of
the Lorentzian zone at 2.2 Gb/s put its crossing at 22.9 dB, below the
pilot's 24 dB.

.. list-table::
   :header-rows: 1

   * - Zone file
     - Operating point
     - Pilot
   * - ``tanh_0900_512``
     - 28 dB
     - 30 sectors a point, ``--zone tanh_0g9_512 --pilot --pilot-sectors 30``
   * - ``tanh_1500_512``
     - 28 dB
     - 30 sectors a point, ``--zone tanh_1g5_512 --pilot --pilot-sectors 30``
   * - ``tanh_2200_512``
     - 28 dB
     - 60 sectors a point, the pilot of ``make accuracy``
   * - ``lorentz_0900_512``
     - 28 dB
     - 30 sectors a point, ``--zone lorentz_0g9_512 --pilot --pilot-sectors 30``
   * - ``lorentz_1500_512``
     - 22 dB
     - 30 sectors a point, ``--zone lorentz_1g5_512 --pilot --pilot-sectors 30``
   * - ``lorentz_2200_512``
     - 24 dB
     - 60 sectors a point, the pilot of ``make accuracy``

Loaded target
-------------

The loaded target is 4, 14, 22, 20, 10 (TARGET field ``0x0A51_6384``), a
target that is not symmetric, near the response of the tanh channel at density
1.5. It tests what the two standard targets cannot, and it meets the rules of
the equalizer chapter. Every tap fits 6 bits, and the magnitudes sum to 70,
close to 72. The preamble reference (``Hr = -8``, ``Hi = 6``) is nonzero in
both parts, whereas each standard target has one part zero, so preamble
training and the zero-phase start see the tone in a general quadrant, at a
larger amplitude than with PR(12321) (10 against 8). Every ideal sample lies
within 70, so no ideal sample of the equalizer is clamped, and the branch
ideals of the detector stay well inside the range that its metric arithmetic
takes for any 6-bit target.

Known limits
------------

The front-end settings in the bench (timing loop gains, AGC target and
equalizer taps) are starting values, not tuned presets. They give exact
decoding on the noiseless channels. ``long_use_case_1`` reads its settings from
the zone file, and the per-zone sync tests design their equalizer taps and AGC
target with the model and take the timing bench's loop gains.

The operating point of ``long_use_case_1`` was chosen with the model alone,
running the channel, the front end and the back end over the test's own track
layout. On the outer zone file, 384 normal 4 KiB sectors at 32 dB (three
tracks) all decoded in one global iteration with at most two local
iterations. With an earlier revision of the zone file (KI_TRK 10, no preamble
training), 1 sector in 96 failed at 30 dB, 1 in 128 at 31 dB and 1 in 256 at
34 dB, each after the full budget of global iterations. At every SNR tried, a
normal sector either decoded in the first global iteration or failed, so the
load of four global iterations cannot come from noise alone. A hard sector
therefore carries a thermal asperity of six times the settled signal level
(nine times in ``long_use_case_1_full``) in its middle (rising over 20 bits, decaying over 200), which the zone's asperity
threshold turns into erasures. Before the front end gained its baseline loop,
the model decoded 52% of 212 such sectors at 32 dB on this track in one
global iteration, 16% in two, 1.4% in three, 1.4% in four and 0.5% in five
to eight, and failed 29% within eight.

The hard sectors are searched one at a time, the second with the first
already in place, because the front end carries its state from sector to
sector. Under the current front-end rules and zone file an asperity alone
rarely gives four global iterations. Over 40 seeds of sector 3 at each of
eight levels from four to fourteen times the settled level, none decoded in
exactly four. With 5 to 80 flipped media bits beside an asperity of two to
nine times the level (15 pairs of 40 or 80 seeds), 1 of 800 sectors did. Most
decoded in one or two global iterations or failed. These counts come from
``make bench-tb_top`` with ``+test=uc1_search +uc1_plain +uc1_survey``, which
tries every seed of the last searched sector and prints how often each
outcome came up.

The flips of ``damage_sector`` are drawn in a fixed order from the sector's
seed, so a larger count keeps every flip of a smaller one, and the decoding
load tends to grow with the count, though not strictly. Near the largest
count that the model still decodes, a single flip can add a global iteration. Sector 3 of
``long_use_case_1`` at seed 7415, for example, needed two global iterations with 13 flips, three with 14, four with
15, and failed with 16 before the accumulator load and the integral step of the timing loop changed. ``+test=uc1_search`` with ``+uc1_flip_edge=64``
therefore finds that count by bisection for each hard-sector seed it tries and
takes the seed if the sector then needs exactly four global iterations. Each
hard sector keeps its own count. In ``long_use_case_1`` sector 3 (seed 9003)
needs four with 9 flipped bits and sector 11 (seed 10197) with 41. In
``long_use_case_1_full`` sector 3 (seed 9098) needs four with 27 and sector 11
(seed 10065) with 31, from the searches after a zero APP value stopped
satisfying a check row. Because the load is not monotonic in the count, the
bisection can pass over a count that gives four. With sector 3 at seed 7415
and 23 flips, for example, sector 11 at seed 10053 decoded in one global
iteration with 6 or 7 flips, in two with 0 or 14 and in three with 2 or 13,
and failed with every other count up to 40. The searches made before the
accumulator load and the integral step of the timing loop changed tried 96
hard-sector seeds. Of them, 24 failed with no flip, and at the edge 40
decoded in one global iteration, 20 in two, 7 in three and 5 in four.

Both use case 1 runs at 32 dB repeat the model run before their first gate,
so a change of the model or of the zone file that moves the plan shows up as
a failed check and not as a silent change of load. A single flip separates
four global iterations from a failure, so such a change is likely to move
the plan, and the search must then be run again with ``+uc1_flip_edge=64``
(and ``+uc1_plain`` for ``long_use_case_1``).

The seeds of the normal sectors of ``long_use_case_1_full`` come from the
same search, which picks each sector's seed with the sectors before it in
place and takes one that needs one global and five local iterations with 75
flipped bits.

The write and read order of the sector buffer (scheduler chapter) is
checked in every test by the assertions of the detector array and the buffer,
but no test controls how long an engine write waits for its bank. The
``tb_sova`` slow-writes cases hold every write for eight cycles.

The cut check is a necessary condition only. It confirms a lead
point just before each cut action and at least four sectors with a codeword in
flight, but it cannot see which of them still hold a working slot.

Every test that checks cuts also accounts for them. The buffer monitor notes
the sequence number of the sector that each cut action acts on, from the slot
of ``det_cancel`` or of the decode that ``dec_stop`` stops, and the sectors that
wait for the decoder (their pass has reported done and their decode has not
started) at each lead point. The scheduler chapter gives a cut of a sector
that waits for the decoder no action at the ports. The count of cut sectors
therefore equals the cuts in a detector pass, plus the cuts in a decode, plus
the cuts of waiting sectors, and the test checks this. Every cut action must
act on a sector that leaves with the cut bit, no sector may take two, and a
sector cut with no action must have waited at a lead point and report as G
exactly the decodes it started. On an earlier front-end revision this
explained the count of ``long_mtr_noisy``, which reported one cut sector more
than cut actions, because that sector was cut while it waited for the decoder.
DR-6 and DR-7
are covered by the write-path tests below. Use case 3 is covered at
the top level by the MTR format tests below and by ``mtr_invalid``. The
path-memory comparison runs in the model, not at the top level.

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
* The codeword taken from the written stream (precoder undone, then the
  parity pattern taken off the parity blocks) has zero syndrome. The bench
  computes H·c itself from the edge list in the code file that was loaded,
  from the layout rule and from its own generator of the parity pattern,
  independently of both encoders. The same bits with the pattern left on
  must fail some checks, which shows that the written parity carries it.
* No pull in the gate finds ``wphy_valid`` low, ``wphy_valid`` is low in
  every cycle the gate stays high after the last group, and ``wphy_nrz`` and
  ``wphy_precomp`` are zero while ``wphy_valid`` is low.
* The written stream is put on the track through the channel model and read
  back through the ADC and the whole read path, and the packet must carry the
  user data sent, with outcome good. These read-backs check the data only and
  do not compare the read path with the model.

WFAULT, the WFAULT interrupt and WSTATUS are read after each step. With the
WFAULT interrupt enabled, the bench also records the cycle in which ``irq``
rises and checks that it is no later than 4 cycles after the cycle that the
specification names for each fault and length error.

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
     - all
   * - ``write_gate_pull``
     - Four 512-byte sectors. Each gate rises when the specification's prefill
       bound has passed, without looking at ``wphy_valid``, and the PHY pulls
       from the gate's first cycle. ``wphy_valid`` must be high in that cycle.
       The third gate is dropped after 100 cycles, which must give DROP and
       leave the fourth sector whole.
     - DR-7
     - all
   * - ``write_readback_4k``
     - Two 4 KiB sectors at 2.2 Gb/s, tanh channel, PR(12321), PPER 11.
     - use case 6
     - long
   * - ``write_readback_512``
     - Three 512-byte sectors at 2.2 Gb/s with the precoder on.
     - use case 6
     - all
   * - ``write_eepr4_0g9``
     - A 512-byte sector at 0.9 Gb/s on the Lorentzian channel at density 2.5
       with the EEPR4 target, the equalizer taps and loop gains designed by
       the model.
     - use case 6
     - all
   * - ``write_mtr``
     - Two precoded 512-byte sectors with the MTR codebook, branch table and
       PPER 4.
     - use case 6
     - all
   * - ``write_back_to_back``
     - Six 512-byte sectors on edge bank 0, then three 4 KiB sectors on edge
       bank 1, back to back at the bit rate with 20 to 30% gaps in TVALID.
       The 4 KiB code goes into the other bank because OPEN of a bank that
       the active zone names is refused.
     - use case 6
     - long
   * - ``write_zone_change``
     - A COMMIT of a 4 KiB zone (other edge bank, seed and precompensation)
       after the first beat of a 512-byte sector and before its gate. The
       sector is written with the 512-byte settings and both sectors read back
       under their own zones.
     - DR-6
     - all
   * - ``write_fault_early``
     - A gate with no sector (EARLY), a gate two cycles after a TLAST (EARLY
       if ``wphy_valid`` was low, else a normal write), and a gate in the
       middle of a packet, whose remaining beats must be accepted and
       discarded. The next sector is written and read back exactly.
     - faults
     - all
   * - ``write_full_rate``
     - A 4 KiB sector pulled in every cycle, which must take S/4 cycles with
       no fault, then a sector at the bit rate.
     - faults
     - long
   * - ``write_fault_drop``
     - A gate dropped after 300 cycles (DROP), a gate held 40 cycles after the
       last group with pulls (no fault), and a normal sector after them.
     - DR-7, faults
     - CI
   * - ``write_flush_mid_packet``
     - FLUSH after beat 200 of a 4 KiB packet. DISCARD is set, the other 312
       beats are accepted and discarded, and the next packet is written and
       read back exactly.
     - R-2
     - all
   * - ``write_wrong_length``
     - A packet with TLAST on beat 40 of 64 (SHORT, the rest written as zero
       data) and one with six beats past the end (LONG, the extra beats
       discarded), then a normal sector.
     - length rules
     - all
   * - ``write_reset_traffic``
     - Reset in the middle of a gate and of a packet. TREADY and
       ``wphy_valid`` stay low in reset with a beat and a pull offered, a
       WSTATUS read in the first cycle after reset returns zero, and a sector
       written afterwards with the tables loaded before the reset reads back.
     - reset
     - all
   * - ``write_then_read``
     - Two written sectors read back among two sectors built by the model.
     - use case 6
     - all
   * - ``write_encode_time``
     - Two 4 KiB sectors at 2.2 Gb/s (PPER 11 and PPER 0), each sent at full
       rate with no sector waiting. It prints the cycles from the TLAST
       transfer to the rise of ``wphy_valid`` (encoding and prefill), and
       checks them against the specification's 4,000 cycles and against the
       budget of half a sector time at 2.2 Gb/s (S x 3 / 22 cycles, about
       5,050). Both sectors are then written and checked, without read-back.
     - encoder budget
     - CI
   * - ``write_edge_list_short``
     - A 512-byte sector written on the whole code in bank 1, then twice more
       with the same data on the first two of its four layers, loaded once
       over the rest of the same code and once over the 4 KiB code. A write
       on bank 0 before each load frees bank 1 for it. The short
       writes set WFAULT.EDGE and the WFAULT interrupt, every bit outside the
       parity blocks matches the model, and the two parity regions are equal.
     - write faults
     - all
   * - ``write_reset_gate``
     - A prefilled sector waits while reset is applied with ``wgate`` high
       and the PHY pulling. ``wphy_valid`` stays low in reset and in the gate
       that spans it, an IRQ_ENABLE write in the first cycle after reset
       completes, the gate is an EARLY fault with nothing written, and a
       sector written afterwards reads back.
     - reset
     - all
   * - ``write_early_while_encoding``
     - 512-byte sectors with the rate-one codebooks of BC_M = BC_N from 4 to
       8. For each BC_M, an EARLY gate rises once in mid-packet or next to
       the TLAST beat and twice between 2 and 15 cycles after it, while the
       sector is block-encoded. Each gate must drain the sector with EARLY and
       nothing written, and leave WSTATUS idle. A whole sector sent after the
       gate has fallen must raise ``wphy_valid`` within 1,000 cycles of its
       TLAST beat, be written as the model writes it and leave WSTATUS idle
       with WDONE counting it.
     - write faults
     - CI
   * - ``write_flush_while_encoding``
     - The same sweep with a CTRL.FLUSH write in place of the gate, once in
       mid-packet or next to the TLAST beat and twice between 3 and 10 cycles
       after it. Each flush must set the FLUSH interrupt and no WFAULT bit,
       and the sector behind it is checked as above.
     - R-2
     - CI
   * - ``write_short_packet_prefill``
     - Short packets with no gate waiting: five 512-byte sectors with BC_M =
       BC_N from 1 to 4 and 1 to 32 beats, and a 4 KiB sector of one beat
       with BC_M = BC_N = 5. ``wphy_valid`` must rise within 1,000 cycles
       (4,000 for 4 KiB) of the TLAST beat, SHORT must be set, and the sector
       must be written as the model writes it with the missing beats as zero
       data.
     - PHY port
     - CI

UNDERRUN cannot be reached from the ports as the specification stands,
because ``wphy_valid`` stays high in a gate until the last group unless a
fault has already occurred. ``write_full_rate`` checks that pulling in every
cycle raises no fault, and ``write_fault_early`` and ``write_reset_gate``
check that pulls with ``wphy_valid`` low after an EARLY fault leave WFAULT at
EARLY alone.

MTR format tests
----------------

The MTR tests (``tb_tests_mtr.svh``) read 512-byte sectors in the rate-6/8
MTR format of use case 3 through the ADC at 2.2 Gb/s. The zone uses the
20-block code in edge bank 0, the block code with m = 6 and n = 8, the
branch table of the j = 2/j = 3 rule in branch bank 0 with BT_LEN = 8, and
the precoder. Codebook A is loaded in codebook bank 0 and codebook B in bank
1, and the tests change between them through the shadow set between sectors.
Every packet gets the full packet checks above, so data, status and the
first-pass LLRs are compared with the model bit for bit.

Every MTR test starts from the same sector seed, so it builds the same
sectors whichever tests ran before it in the process. The noise of
``mtr_noisy`` and ``long_mtr_noisy`` can be changed with ``+mtr_snr=DB``. The branch-table checker (``wp_mtr_bound_chk``, described in
the verification chapter) runs in every test. The MTR tests clear its totals at
the start and check at the end that it ran on every first pass, that most of
the LLRs it saw were decided, and that it found no violation.

.. list-table::
   :header-rows: 1
   :widths: 22 58 10 10

   * - Test
     - What it checks
     - Covers
     - Set
   * - ``mtr_clean``
     - Two sectors with codebook A (PPER 4), then two with codebook B (PPER
       0), on the noiseless tanh channel. Data back exactly, at least 95% of
       the checked LLRs decided. With TREADY always high, each packet's 64
       beats must leave within 683 cycles, one block codeword per cycle.
     - use case 3, DR-12
     - all
   * - ``mtr_noisy``
     - Three sectors with codebook A (PPER 3) and three with codebook B (PPER
       5) back to back on the tanh channel at 21 dB with 10% DC offset and 15%
       jitter, TREADY high on 80% of cycles. Some sector must need more than
       one global iteration, and cuts may act only under buffer pressure.
     - use case 3
     - all
   * - ``mtr_noisy_25db``
     - The same sectors at 25 dB. Before the end mask and carried windows of
       the detector chapter, the seam-conflict assertions of ``wp_det_chk``
       and ``wp_sova_chk`` failed here once, in the second detector pass of a
       sector that did not converge, when the test inherited other sector
       seeds (see ``long_mtr_noisy_25db_seeds``).
     - use case 3
     - all
   * - ``mtr_checker_catch``
     - Shows that the checker can fail. It is given a reference table for
       branch bank 0 that also disables, at y7, the runs of three transitions
       that only codebook A writes, while the detector keeps the loaded
       table. Two clean codebook A sectors must then fail the checker in
       every first pass, counted as expected failures. Two codebook B sectors
       against the same reference table and two codebook A sectors against
       the loaded table must give no violation.
     - use case 3
     - all
   * - ``long_mtr_noisy``
     - Twenty-four sectors at 22 dB, alternating four with codebook A (PPER
       1) and four with codebook B (PPER 2). Each sector crosses 14 window
       seams, and each of its four parity blocks sits between coded bits, so
       codewords meet the suspended table on both sides of a parity block.
     - use case 3, parity between codewords
     - long
   * - ``long_mtr_noisy_25db_seeds``
     - ``mtr_noisy_25db`` from eight other sector seeds (4, 6, 10, 16, 24,
       36, 52 and 76), each after a device reset. These are the seeds the
       test inherits when tests run before it in one process without a reset
       of the seed.
     - use case 3
     - long
   * - ``long_mtr_seams``
     - Twenty-four sectors at 21 dB, three with codebook A (PPER 3) and three
       with codebook B (PPER 5) in each of four rounds, TREADY high on 80% of
       cycles. At least four sectors must need several global iterations,
       and the decision check must cover at least twelve later passes with
       no violation and no assertion firing.
     - use case 3, detector seams
     - long
   * - ``long_eepr4_seams``
     - Eight 4 KiB sectors at 26 dB on the Lorentzian zone file at 2.2 Gb/s
       with the EEPR4 target, whose table enables every branch, each with
       150 media bits flipped. Each pass has 72 windows with a carried window
       every eighth in later passes. At least four sectors must need several
       global iterations, the decision check must cover at least ten later
       passes, and no assertion may fire. At 20 and 24 dB the
       front end lost the sync of most sectors after the first noisy one, and
       at 26 dB undamaged sectors decoded in one global iteration.
     - detector seams
     - long

With 8-bit codewords and 384-bit blocks a parity block always starts on a
codeword boundary, so at the top level a parity block lies between two
codewords and never splits one. Codewords split by parity are run by the
``mtr_parity_split`` case of ``tb_sova``.

The seam rule of the detector is covered below the top level as well. The
``tb_sova`` cases ``seam_later_noisy`` and ``seam_later_mtr`` run later passes
in which a window found its seam state invalid under the rule without the end
mask, and ``pass_4k`` runs a later pass of 72 windows with eight carried
windows. The detector chapter lists them with their results. At the top level
the seam checkers hold in every test, and ``mtr_noisy_25db`` and
``metrics_stalls`` each ran a later pass that had raised a seam conflict
before the end mask.
