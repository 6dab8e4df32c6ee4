Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show, each with its failing case. The plan was then fixed. A
second review of the plan added the cases R-1 to R-6. Four faults found
later at the ports changed the sector format, a budget, the decoder's stop
rule and its count of unsatisfied checks, so they are kept here as F-1 to
F-4. This table keeps the result. The
last column names the test or run that covers each row, or says plainly that
nothing covers it yet.

.. list-table::
   :header-rows: 1
   :widths: 7 8 30 30 25

   * - Row
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - All four slots hold unfinished sectors when the next read gate rises.
       The oldest sector needs about 1,090 cycles to free its slot, but the new
       sector's data arrives about 41 cycles after the gate. A sector in a
       detector pass has no local iteration to finish.
     - The cut acts on a deadline, when the newest sector reaches the lead
       point. Queued windows are cancelled, running windows aborted, a decode
       stops after its current local iteration, and a sector in a detector
       pass leaves with its last completed decode. Decisions move to the pool
       of six stores, so release is out of the cut path.
     - ``tb_top`` tests ``cut_pressure`` and ``hold_cut``, and the cut
       accounting of every test that checks cuts, which matches each cut
       sector with its cancel, its stop or its wait for the decoder.
   * - DR-2
     - high
     - With retry hold, the pressure rule could release a held sector that a
       later retry names. Long backpressure adds overrun entries without bound.
     - A held sector is never cut. RETRY or RELEASE without a held sector ends
       with PSLVERR. A run of overruns is a count on one order-queue entry.
     - ``tb_top`` tests ``overrun``, ``overrun_sizes``, ``hold_release`` and
       ``retry_hold``, and the ``order`` proof of ``make formal``.
   * - DR-3
     - medium
     - Retry settings through the zone shadow would also reach streaming
       sectors, and a zone change to another sector size before the retry
       would decode the held sector with the wrong code.
     - A separate retry register set holds the tuning fields and is bound at
       the command. The format fields keep the sector's binding.
     - ``tb_top`` tests ``hold_retry`` and ``retry_hold``.
   * - DR-4
     - medium
     - A gate rises while a table is half loaded, and its sector binds a torn
       edge list.
     - Two banks per table, named per zone and bound per sector. OPEN is
       refused while any sector or zone uses the bank, and a COMMIT naming an
       open bank is refused.
     - ``tb_top`` tests ``apb_bank_in_use`` and ``open_after_gate_commit``.
   * - DR-5
     - medium
     - A flush at beat 200 with TREADY low drops TVALID without TLAST, so the
       next sector joins the open packet, and discarded sectors leave no
       record.
     - The flush completes the open packet to full length as flushed, and
       every other discarded sector leaves as a zero-payload flushed packet.
       Reset drops TVALID, and the receiver drops a partial packet.
     - ``tb_top`` tests ``flush_beat_200`` and ``reset_traffic``.
   * - DR-6
     - high
     - A zone change between encoding and the write gate frames a sector with
       a layout it was not encoded for.
     - Each write buffer binds the whole setting set at its first beat.
     - ``tb_top`` test ``write_zone_change`` (``make test-full``), which
       commits a 4 KiB zone on the other edge bank after the first beat of a
       512-byte sector and reads both sectors back under their own zones.
       It passes.
   * - DR-7
     - medium
     - The rate FIFO fills only on the write gate, so a PHY pulling from the
       first cycle faults on every sector.
     - The FIFO is prefilled before the gate and tagged by sector.
     - ``tb_top`` tests ``write_gate_pull`` (gates raised on the
       specification's prefill bound and pulled from their first cycle, one
       dropped mid-sector), ``write_fault_drop`` (in CI) and
       ``write_back_to_back`` (``make test-long``, pulling at the bit rate).
       All three pass.
   * - DR-8
     - medium
     - Unwritten inverse-table entries read X after reset, and words of an
       earlier codebook still decode as valid.
     - A valid flag per inverse entry in flops, cleared at OPEN. A duplicate
       codeword is a load error. An invalid word decodes to zeros and is
       flagged.
     - ``tb_top`` test ``mtr_invalid``.
   * - DR-9
     - high
     - Later detector passes of a hard sector wait for engines that run newer
       windows, so it finishes at about 3.97 sector times against a cut at 4.
     - While the oldest sector decodes, an engine takes a newer window only if
       it ends before that decode could end with its full budget.
     - ``tb_top`` tests ``long_use_case_1`` and ``long_use_case_1_full``
       (``make test-long``, revision e0a89d5). The two four-iteration
       sectors start their release 4.35 and 4.41 sector times after their
       gates and end it at 4.40 and 4.46 (4.53 and 4.58 at full load), later
       than the architecture's estimate of about 3.8, and none is cut.
   * - DR-10
     - medium
     - Interlock stalls depend on the loaded edge order, and a bad order gives
       about 4,400 cycles per global iteration instead of 2,600.
     - An edge-ordering rule in the specification, test codes that follow it,
       a stall metric, and budgets from measured figures.
     - ``tb_ldpc`` test ``bad_order``, which prints the stall cycles per layer.
   * - DR-11
     - medium
     - The ACS loop with a modulo add followed by a compare has two carry
       chains and may miss 1,667 ps.
     - Decision from the sign of the summed differences through a 3:2
       compressor, valid flags, registered decisions, path memory one step
       behind, and a slice synthesis before the engine is written.
     - ``make acs-slice``, and ``make synth`` of one whole engine
       (``wp_sova``), which meets 1,667 ps at the slow corner.
   * - DR-12
     - low
     - Release cannot decode two codewords per cycle from a one-port inverse
       table.
     - One codeword per cycle is budgeted.
     - ``tb_top`` ``mtr_clean`` measures the release of a 512-byte MTR
       packet with TREADY high.
   * - DR-13
     - medium
     - The rate-7/8 MTR code of the reference cannot be a block code under its
       own rule.
     - The tests build two 64-word codebooks by enumeration and load the exact
       branch exclusions.
     - ``model_selftest`` codebook and branch-table checks, the ``tb_sova``
       MTR tests, and ``tb_top`` ``mtr_clean``, ``mtr_noisy``,
       ``mtr_checker_catch`` and ``long_mtr_noisy`` with the branch-table
       checker on the detector output and the decision check of every pass.
   * - DR-14
     - low
     - Full 4 KiB sectors at 0.9 Gb/s cost about 25 M simulated cycles.
     - CI runs mostly at 2.2 Gb/s and 512-byte sectors, and longer runs have a
       separate make target.
     - CI wall time printed by ``make test``.
   * - R-1
     - high
     - With retry hold, a held sector keeps one decision store, five followers
       take the rest, and the next sector occupies the only decoder while it
       waits for a store. A retry of the held sector then deadlocks.
     - A decode starts only with a reserved decision store, and one store is
       kept for the head sector.
     - ``tb_top`` test ``hold_retry``.
   * - R-2
     - medium
     - A flush in the middle of an ``s_axis`` packet shifts the data of every
       later written sector.
     - After a flush the write path discards beats up to the interrupted
       packet's TLAST, and a sector starts only after a TLAST.
     - ``tb_top`` tests ``write_flush_mid_packet`` (flush after beat 200 of a
       4 KiB packet) and ``write_fault_early`` (EARLY gate after beat 20 of a
       packet), in ``make test-full``. Both pass.
   * - R-3
     - high
     - With retry hold, a cut sector fails, is held and keeps its slot, so the
       next sector overruns and the cut condition stays false.
     - Cut when no working slot is free, cut the oldest sector that is not
       held, and release a sector cut for pressure without holding it.
     - ``tb_top`` test ``hold_cut`` and the ``held`` proof of ``make
       formal``.
   * - R-4
     - high
     - Two independently decided windows can join into a sequence the branch
       table forbids at their seam.
     - The later window reports the four bits before the boundary, and the
       earlier window steers its last eight emissions toward that state with
       an end mask, so the state is always valid at its last step. In later
       passes every eighth window continues from the free end state of the
       window before it.
     - ``tb_sova`` tests ``seam_case``, ``seam_later_noisy``,
       ``seam_later_mtr`` and ``pass_4k``, the ``model_selftest`` later-pass
       seam checks, and the seam checkers and the decision check of every
       pass in ``tb_top`` (``long_mtr_seams``, ``long_eepr4_seams``,
       ``mtr_noisy_25db`` and ``long_mtr_noisy_25db_seeds``).
       ``metrics_stalls`` and ``mtr_noisy_25db`` found conflicts under the
       rule without the mask.
   * - R-5
     - medium
     - Entries that take neither slot nor store overflow a bounded order
       queue, and merged overruns of different sector sizes share one length.
     - A nearly full queue counts as an overrun, and a change of sector size
       starts a new overrun entry.
     - The ``order`` and ``size`` proofs of ``make formal``, which assume the
       specification's limit of 4 x 65,535 waiting overruns, and the
       ``fullgate`` task, which drops that assumption and checks to depth 24
       that every read gate is recorded, including a gate that follows a
       flush of a full queue. Beyond the limit a gate is lost (see the known
       issues).
   * - R-6
     - medium
     - The next read gate changes front-end settings while the previous
       sector's tail is still in the pipeline.
     - The gate edge travels with the samples, and each stage takes its new
       settings when the edge reaches it.
     - The ``wp_interp`` checker asserts the gate spacing, and ``tb_top`` test
       ``zone_change`` changes zones between sectors. ``zone_commit_wgate``
       activates a new zone with a ``wgate`` edge while a read sector's edge
       is still in the front end, and the ``wp_ctrl`` checker asserts that
       ``fe_cfg`` changes only after an ``rgate`` edge.
   * - F-1
     - high
     - A mark hit ``d`` bits off, by the primary or the backup mark, frames a
       codeword whose blocks are all rotated by ``d`` bits. That is again a
       codeword of the quasi-cyclic code, with at most ``d`` wrong bits at
       each block boundary, so the decoder converges and the sector leaves
       good with other data.
     - The parity blocks are written inverted where a fixed pattern is one
       (interface specification, Parity pattern), so a misframed codeword
       has about a third to a half of its parity bits wrong and does not
       converge. After a primary hit the framer also compares the backup
       mark one and two positions either side of its expected end and ends
       a sector whose marks disagree as no sync, without decoding it.
     - ``tb_top`` tests ``misframe_backup_late``, ``misframe_primary_late3``,
       ``misframe_late_mark`` and ``misframe_random_marks``, and the model
       self-test cases of the parity pattern and ``fe_late_primary_1``,
       ``fe_late_primary_2`` and ``float_fe_late_primary``.
   * - F-2
     - medium
     - A short packet with the block code on leaves its zero fill to the block
       encoder at one codeword per cycle after its last beat, so at BC_M 1
       ``wphy_valid`` of a 512-byte sector rises about 4,200 cycles after
       TLAST, against the PHY port bound of 1,000.
     - The intake encodes ``floor(16 / m)`` codewords a cycle from two copies
       of the codebook and a flop copy of its 32 low entries.
     - ``tb_top`` test ``write_short_packet_prefill``.
   * - F-3
     - high
     - A thermal asperity erases a codeword wholly or all but a few bits.
       Every erased bit loads APP 0, a min-sum message with a zero input has
       zero magnitude, so the values stay 0 and decide 0. The all-zero
       codeword satisfies every check, and the sector leaves good with the
       descrambled zero data.
     - A zero APP value decides no bit (interface specification, Soft
       information and decoding). A row holding one is unsatisfied and counts
       in UNSAT, and an iteration whose write-back writes a zero value does
       not converge, so such a codeword leaves not converged.
     - ``tb_top`` test ``asperity_erased_codeword``, the ``tb_ldpc`` erased
       cases, the model self-test's erased-codeword cases and the
       ``wp_ldpc_dec_chk`` assertion ``a_converged_nonzero``.
   * - F-4
     - high
     - A zone whose first MB layers name no edge in some column, which the
       register map allows, reads a sector whose asperity erases bits of that
       column. No check row reads the column, so nothing tests its zero APP
       values. The erased bits decide 0 and the sector leaves good with
       wrong data.
     - Every column outside all check rows whose final APP values include a
       zero counts as one unsatisfied check in UNSAT (interface
       specification, Soft information and decoding), so the sector leaves
       not converged.
     - ``tb_top`` test ``asperity_uncovered_column``, the ``tb_ldpc`` cases
       ``uncovered_column`` and ``uncovered_nb``, the model self-test's
       uncovered-column cases and the ``wp_ldpc_dec_chk`` assertions
       ``a_unsat_count`` and ``a_coverage_complete``.
