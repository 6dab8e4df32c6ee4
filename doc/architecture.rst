Architecture
============

Waipu-RDC runs on one 600 MHz clock with one synchronous reset, so it has no
clock-domain crossing. The read path is a fixed-latency stream from the ADC to
the sector buffer, followed by an elastic, scheduled back end from the buffer
to AXI4-Stream.

.. code-block:: text

   adc_data ─► wp_cond ─► wp_interp ─► wp_agc ─► wp_eq ─► wp_frame ─► wp_sbuf (4 slots, 6 stores)
   (4 x 6 b)   DC, MRA,   64 phases,   gain      10 taps,   preamble,        │ ▲        │
               TA flag    0..4 / cycle           LMS        sync marks,      ▼ │        ▼
                              ▲                     │       layout       wp_det       wp_release ─► m_axis
                              └── wp_timing_loop ◄──┘                    (8 SOVA)     (block decode,
                                                                           │ ▲         descramble)
                                        wp_sched (order queue,             ▼ │
                                        jobs, budgets, cut, hold)     wp_ldpc_dec (384 lanes)

   s_axis ─► wp_wenc (scrambler, block encoder, 2 write buffers) ◄──► wp_ldpc_enc (dual-diagonal parity)
                  │
                  ▼
             wp_wout (layout, precoder, precompensation, rate FIFO) ─► wphy_nrz, wphy_precomp

   wp_ctrl (APB4, zone shadow, table banks, interrupt) and wp_metrics sit beside the datapath.

Between the interpolator and the sector buffer the samples travel in beats of
four bit-rate samples with a valid strobe. At 2.2 Gb/s about 92% of cycles
carry a beat and at 0.9 Gb/s about 38%. Nothing upstream of the sector buffer
can stall, so the buffer's front-end write port has fixed priority.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Modules
     - Work per cycle
   * - Sample conditioning
     - ``wp_cond``
     - Four ADC samples. DC and baseline correction, MR-asymmetry correction,
       thermal-asperity flag that becomes an erasure.
   * - Timing and gain
     - ``wp_interp``, ``wp_timing_loop``, ``wp_agc``
     - NCO with the zone's step, 64-phase polyphase interpolator with 0 to 4
       outputs, packer, decision-directed timing loop with zero-phase start,
       AGC.
   * - Equalizer
     - ``wp_eq``
     - One beat. 10-tap FIR with four outputs, LMS toward the zone's five-tap
       target.
   * - Framing
     - ``wp_frame``
     - Preamble qualification, primary and backup sync-mark correlators,
       codeword alignment, sector bit counter and lead point.
   * - Sector buffer
     - ``wp_sbuf``
     - Four working slots and six decision stores in SRAM macros.
   * - Iteration scheduler
     - ``wp_sched``
     - Order queue, slot and store allocation, detector and decoder jobs,
       budgets, cut, retry hold, flush.
   * - Detector array
     - ``wp_det``, ``wp_sova``, ``wp_ddnp``, ``wp_branch_table``
     - Eight radix-2 16-state max-log SOVA engines, one trellis step each.
   * - LDPC decoder
     - ``wp_ldpc_dec``
     - Layered normalized min-sum, 384 lanes, one circulant.
   * - Release
     - ``wp_release``
     - One 64-bit beat, or one codeword with the block code.
   * - Write encoders
     - ``wp_wenc``, ``wp_ldpc_enc``
     - One ``s_axis`` beat with the block code bypassed. With the block code,
       ``floor(16 / m)`` codewords, which take 12 to 16 data bits. The first
       two look up a forward codebook held twice and the rest a flop copy of
       its 32 low entries. Two write buffers in media order, parity blocks
       from the edge list.
   * - Write output
     - ``wp_wout``
     - Sector layout, optional precoder, a precompensation code per bit, and
       the rate FIFO that the PHY pulls four bits at a time.
   * - Control
     - ``wp_ctrl``, ``wp_metrics``
     - APB4 registers, zone shadow and binding, table banks, interrupt,
       channel-quality metrics.

Every RAM sits behind ``wp_ram_sp`` (single port) or ``wp_ram_1r1w`` (one read
and one write port). Both have a one-cycle read latency. With the synthesis
define ``WP_ASAP7_MACROS``, arrays over 4,096 bits map to the ASAP7 fakeram
macros (single port, no write mask) or fakeregfile macros (one read and one
write port). Smaller arrays stay in flops, and simulation uses the wrappers'
own models.

Unit interfaces
---------------

All interfaces are defined in ``rtl/wp_defs.vh`` and connected by name in
``rtl/wp_top.v``. A valid/ready pair transfers when both are high, and a valid
holds its payload until it is taken. A response without a ready must be taken
in the cycle it appears, so its requester reserves room before it asks.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Interface
     - Between
     - Content
   * - ``fe_cfg``
     - ctrl to front end
     - Front-end settings bound at the latest ``rgate`` edge. Each stage keeps
       its own copy, loaded when the gate edge reaches it in the sample
       stream.
   * - ``cnd_*``, ``ip_*``, ``ag_*``, ``eq_*``
     - front-end stages
     - Beats of four samples with erase flags and the read-gate level.
   * - ``eq_base_*``
     - equalizer to conditioning
     - Decision-directed baseline error of each settled output beat, which
       closes the baseline loop around the interpolator, AGC and equalizer.
   * - ``fe_beat_*``, ``fe_done_*``, ``fe_lead``
     - framer to buffer and scheduler
     - Beat-aligned codeword beats (beat ``b`` carries media bits ``4b`` to
       ``4b + 3``), one end report per read gate, the cut lead point.
   * - ``job_*``, ``slot_words``, ``res_*``, ``det_cancel*``
     - scheduler to detector array
     - One detector pass per job, the buffer fill level per slot, the engine
       reservation while the oldest sector decodes, cancel for the cut.
   * - ``drd_*``, ``dwr_*``
     - engines to buffer
     - 32-position words. A read returns samples with erase flags and a priori
       LLRs, a write stores 32 output LLRs.
   * - ``dec_*``
     - scheduler to decoder
     - One decode with its slot, its reserved decision store and its binding,
       the stop request for the cut, the decode report.
   * - ``dld_*``, ``dext_*``, ``ddec_*``
     - decoder to buffer
     - One column block (384 LLRs or decisions) per transfer.
   * - ``rel_*``, ``rrd_*``
     - scheduler and buffer to release
     - One packet per job with its store and prebuilt status, the outcome
       of its TLAST beat back to the scheduler, 64-bit decision-store reads.
   * - ``tbl_*``
     - ctrl to table owners
     - Table writes and bank opens. The decoder holds the edge lists, the
       release the inverse codebooks, the detector array the branch tables.

Sector buffer and scheduling
----------------------------

The buffer has four working slots and six decision stores. A working slot
holds, in media order, the equalized samples with their erase flags, the
detector output LLRs and the decoder's extrinsic LLRs. Detector input and
output are separate memories, so an engine that reads its a priori input during
its warm-up never sees a neighbour's new output. A decision store holds one
sector's hard decisions until its release ends, so a finished sector frees its
working slot at once.

The order queue holds every sector from its read-gate edge until it has left,
in read-gate order. The scheduler serves the oldest unfinished sector first on
both the detector array and the decoder. While the oldest sector decodes, an
engine takes a newer sector's window only if that window ends before the decode
could end with its full local budget. The buffer-pressure cut, the retry hold
and the flush are described in the scheduler chapter.

Detector array
--------------

Windows are 512 output bits. An engine runs a warm-up of 32 bits before the
window with equal state metrics, the window, and a tail equal to the path
memory L (16 to 64). A sector's first window starts from the state given by the
last four bits of the backup mark and has no warm-up, and its last window ends
at the codeword end and decides from the best state. A dispatcher hands windows
to free engines, oldest job first, so engines work on two sectors at once near
a sector boundary.

Neighbouring windows must join on enabled branches. The later window reports
the four bits it decided before the boundary, and the earlier window steers its
last eight decisions toward that state. In a later pass every eighth window
instead continues from the end state of the window before it, which ends free,
so the last window of a round of eight never waits for the next round. The
detector chapter gives both rules.

Each engine has its own data-dependent noise-predictive branch-metric unit. The
ACS loop takes each decision from the sign of ``(m_a - m_b) + (bm_a - bm_b)``,
formed through a 3:2 compressor in parallel with the two new metrics, so the
loop holds one carry chain. Each state metric carries a valid flag for the
pruned trellis. Decisions are registered, and the path memory and soft-output
update run one step behind.

LDPC decoder
------------

The decoder holds one sector at a time. It loads the slot's detector LLRs into
the APP memory, one column block per cycle, then runs layers at one edge per
cycle. The write-back half of a layer overlaps the read half of the next, and a
scoreboard of columns still in flight stalls a read of such a column until its
write lands. Check messages are stored compressed per layer and lane. The final
pass writes the extrinsic LLRs and the hard decisions in media order.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Item
     - Figure
     - Basis
   * - Sector time, 4 KiB
     - 24,700, 14,820, 10,105 cycles
     - 37,050 media bits at 0.9, 1.5 and 2.2 Gb/s
   * - Sector time, 512 bytes
     - 4,220, 2,532, 1,726 cycles
     - A 16-block code
   * - Detector pass, 4 KiB
     - about 5,700 cycles
     - 72 windows in 9 rounds of 8 engines
   * - Detector load in use case 1
     - about 78%
     - 11 passes per 8 sectors
   * - LDPC global iteration, 4 KiB, 5 local iterations
     - about 2,600 cycles
     - Load 96, five times (edges plus stalls), final pass 96
   * - Hard sector (4 global iterations) in use case 1
     - about 3.8 sector times
     - The cut cannot reach it before about 6 sector times
   * - Cut lead, 4 KiB at 2.2 Gb/s
     - about 700 cycles
     - One local iteration, final pass, front-end latency
   * - Block encoding after a one-beat packet
     - 256 to 342 cycles (512 bytes), 2,048 to 2,731 cycles (4 KiB)
     - ``ceil(D / (m x floor(16 / m)))`` cycles, the most at m = 6
   * - ACS loop
     - one 3:2 compressor, one add, one select
     - One 16-state slice measures 1,206 ps (slack +434 ps) at the slow corner
       with the loop closed through the path memory (``TOP=wp_acs_loop make
       acs-slice``), and the slice alone 1,115 ps (slack +531 ps, ``make
       acs-slice``)
   * - SRAM
     - about 4.3 Mbit
     - Slots, stores, APP, check messages, write buffers, tables

These figures are the design's estimates. Each measured figure is listed with
the make target that measured it, in the README for the targets of the
requirements and in the verification chapter (Measured results) for the rest.
