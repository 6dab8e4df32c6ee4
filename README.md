# Waipu-RDC

Waipu-RDC is the read/write channel digital core of a nearline
perpendicular-recording disk SoC. It runs on one 600 MHz clock, takes four
6-bit ADC samples per cycle, and delivers each sector's user data on a 64-bit
AXI4-Stream port with the sector's status in TUSER. The write path takes user
data on a second AXI4-Stream port and hands the encoded sector to the write
PHY four NRZ bits at a time. Firmware programs the core over APB4.

```
adc_data ─► wp_cond ─► wp_interp ─► wp_agc ─► wp_eq ─► wp_frame ─► wp_sbuf ◄──► wp_det (8 SOVA + DDNP)
 4 x 6 b    DC, MRA,   NCO, 64-phase  gain    10 taps,  preamble,   4 slots        ▲
            TA flag    polyphase, ZPS         LMS       sync marks  6 stores  ◄──► wp_ldpc_dec (384 lanes)
                          ▲                     │                       │
                          └── wp_timing_loop ◄──┘                       ▼
                                               wp_sched (order queue,  wp_release ─► m_axis (64 b, TUSER)
                                               budgets, cut, hold)     (block decode, descramble)

s_axis ─► wp_wenc (scrambler, block encoder, 2 write buffers) ◄──► wp_ldpc_enc (dual-diagonal parity)
               └─► wp_wout (layout, precoder, precompensation, rate FIFO) ─► wphy_nrz, wphy_precomp

apb ─► wp_ctrl (registers, zone shadow, table banks, interrupt), wp_metrics
```

## Features

- Sample conditioning with DC and baseline correction, MR-asymmetry correction
  and a thermal-asperity flag that becomes an erasure.
- Interpolated timing recovery (64-phase polyphase, 0 to 4 samples per cycle,
  zero-phase start, second-order loop) and AGC, for zone rates of 0.9 to
  2.2 Gb/s.
- 10-tap four-parallel equalizer, LMS-adapted to a five-tap target. LMS, AGC
  tracking and the timing loop skip beats without transitions, such as the
  zero pad of a sector.
- Preamble qualification, error-tolerant primary and backup sync marks,
  sector and parity layout counters.
- Eight 16-state max-log SOVA engines with data-dependent noise prediction and
  a branch-enable table indexed by position in the modulation codeword.
- 384-lane layered min-sum LDPC decoder for base matrices up to 8 x 96,
  loaded at run time, with exact early stop.
- Four-slot sector buffer with six decision stores, global and local iteration
  budgets, deadline cut under buffer pressure, retry hold with stored-sample
  reprocessing, datapath flush, in-order release.
- Write path: scrambler, table-driven block encoder, QC-LDPC encoder from the
  dual-diagonal parity part, two write buffers, sector layout emission,
  precoder, pattern-dependent precompensation and a rate FIFO prefilled before
  the write gate.
- Two banks of every table, per-zone shadow settings bound per sector, and
  channel-quality metrics with a snapshot rule.

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Ports, sector format, code conventions, TUSER, zone and table rules, write path, error cases |
| `doc/registers.rst` | Register map and command rules (included in the interface specification) |
| `doc/architecture.rst` | Microarchitecture, unit interfaces and budgets |
| `doc/scheduler.rst` | Buffer, iteration scheduling, cut, retry hold, flush |
| `doc/datapath/*.rst` | Bit-true definitions of timing and gain, equalizer and framing, detector, LDPC decoder |
| `doc/design_review.rst` | Review findings and the test that covers each |
| `doc/verification.rst` | Reference model, channel model, test inputs |
| `doc/test_plan.rst` | Top-level tests |
| `doc/formal.rst` | Scheduler proofs |
| `doc/implementation.rst` | Unit synthesis and slow-corner timing |
| `sw/wp_regs.h` | Firmware register header |

## Build and test

The build needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
a C compiler, GNU make, Python 3 and, optionally, ccache. The test command is

```
make lint elab test mutants-ci
```

which `.ci/run` calls on a clean clone, with lint and elaboration running
beside the tests. The other targets are listed below.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/wp_top.f`) |
| `make elab` | Yosys elaboration of the design, module by module, failing on a latch, loop, undriven or multiply driven net |
| `make test` | Model self-test, `tb_ldpc`, `tb_timing`, `tb_sova` and the CI selection of `tb_top` (`+test=ci`), with one closing count |
| `make mutants-ci` | The deliberate test bugs of the rows caught by `tb_ldpc`, `tb_sova` and `tb_timing`, each on a copy of the tree |
| `make mutant-proofs` | The equivalence proofs of the mutant rows listed in `dv/mutants/proofs.txt` |
| `make test-full` | Every bench, with `tb_top` running all directed tests (`+test=all`) |
| `make test-long` | The long top-level runs (`+test=long`) |
| `make mutants` | Every row of the mutant table |
| `make bench-tb_ldpc` (or another bench) | Build and run one bench, with `PLUSARGS` passed to it |
| `make model-selftest` | The reference model's own checks |
| `make accuracy` | Loss sweep of the bit-true chain against the floating-point chain, front end included (about 20 minutes) |
| `make acs-slice` | Synthesis and timing of one 16-state ACS slice |
| `make synth` | Unit synthesis and slow-corner timing |
| `make formal` | SymbiYosys proofs of the scheduler |

Verilator only generates the C++ of a bench, and `dv/bench.mk` compiles the
testbench's own classes at -O0 and the design at -O2, because the top-level
bench's test tasks become one coroutine that GCC takes about half an hour to
optimize. The detector engine is verilated once into a library in
`build/engine` that `tb_sova` and `tb_top` share, because Verilator otherwise
emits the engine's code once per instance.

## Measured results

Targets are those of the requirements and the architecture budgets. A figure
that was not measured on this revision says so.

| Item | Measured | Target or budget | Make target |
| --- | --- | --- | --- |
| `.ci/run` on a clean clone, 8 cores | 15.7 minutes (942 s) while a whole-design mutant run shared the machine: `make test` 379 s (283 passed, 0 failed, 2 known failures) with `make lint` 136 s and `make elab` 433 s beside it, then `make mutants-ci` 509 s | about 10 minutes | `.ci/run` |
| `tb_top` C++ compile | 233 s cold, 6 s from ccache, on a shared machine (was about 35 minutes) | | `make build-tb_top` |
| ACS slice worst path at the slow corner | 1,143 ps (slack +491 ps), earlier revision | 1,667 ps | `make acs-slice` |
| LDPC local iteration, 4 KiB code | 285 cycles, 0.5 stall cycles per layer | | `make bench-tb_ldpc` |
| LDPC local iteration, 512-byte code | 76 cycles, 7.8 stall cycles per layer | | `make bench-tb_ldpc` |
| LDPC local iteration, badly ordered 4 KiB code | 634 cycles, 44.1 stall cycles per layer | decodes correctly | `make bench-tb_ldpc` |
| LDPC global iteration, 4 KiB, five local iterations | 1,960 cycles | about 2,600 | `make bench-tb_ldpc` |
| LDPC encoder, 4 KiB sector at 2.2 Gb/s, TLAST to `wphy_valid` (encoding and FIFO prefill) | 377 cycles, parity spread and parity at the end | under half a sector time (about 5,050 cycles) | `make test` (`tb_top` `write_encode_time`) |
| Detector pass, 4 KiB | 5,958 cycles | about 5,700 | `make bench-tb_sova` |
| Timing lock on the tanh channel at 26 dB, random phase, +-0.3% | 24 of 24 trials within 0.15 bit at the mark and 0.2 bit tracking | all | `make bench-tb_timing` |
| Equalizer and timing with LMS on, noiseless 4 KiB at 2.2 Gb/s | error 2.65 rms in the first window, 2.38 in the last | no drift | `make bench-tb_timing` |
| 1,024-bit zero pad run, 2.2 Gb/s | error 2.58 rms before, 2.94 after | | `make bench-tb_timing` |
| Sync mark at first opportunity, Lorentzian 2.5 with EEPR4, random phase, +-0.3% | 999, 1,000 and 1,000 of 1,000 at 2.2, 1.5 and 0.9 Gb/s at 26 dB; 988, 994 and 982 at 20 dB | 99% | `make bench-tb_timing` |
| Sync mark at first opportunity at the top level | 1,000 of 1,000 on each Lorentzian zone with EEPR4 at 26 dB (`long_sync_0g9`, `_1g5`, `_2g2`), 1,000 of 1,000 on the noiseless tanh channel at 2.2 Gb/s (`long_sync_statistic`) | 99% | `make test-long` |
| Sync mark at first opportunity with the zone files at 20 dB, model | Lorentzian 99.6%, 100%, 100%, tanh 91.5%, 95.7%, 98.6% at 0.9, 1.5, 2.2 Gb/s; timing also held over the first block in 82.4%, 92.6%, 94.0% and 46.7%, 62.0%, 70.0% | 99% | `gen_zones --check` (see the verification chapter) |
| Use case 1 at 22 dB | detector utilization 65.2%, decoder 23.1% over 227,888 cycles; the DR-9 finish time is not reached (see known issues) | | `make test-long` (`long_use_case_1`) |
| Fixed-point loss at detector BER 1e-3 and sector failure rate 1e-2, front end included | not determined on this revision (see known issues) | 0.3 dB | `make accuracy` |
| BER cost of path memory 24 against 64 (300 MTR sectors) | 4.1% (95% interval upper bound 6.1%) | 5% | `make model-selftest` |
| Units meeting 1,667 ps at the slow corner | all 17, at mixed revisions (`wp_ldpc_dec` +355.1 ps, `wp_sbuf` +346.7 ps) | all | `make synth` |
| Core size, eight engines counted | 3,092,446 cells (engines 60%), units at mixed revisions | | `make synth` |
| Scheduler proofs | all eight tasks pass on the split scheduler (23 minutes on a loaded machine); queue and hold rules unbounded, order, slot, work and store bounded at depth 28, 20, 32 and 26 | | `make formal` |
| Mutants | The 24 rows caught by `tb_ldpc`, `tb_sova` and `tb_timing`: 22 killed, M14 proved equivalent (`make mutant-proofs`), M07 waived with its reason in `dv/mutants/waivers.txt`. M16 left the table because its line is gone and M35 was drawn in its place. Of the 6 rows caught by `tb_top`, run once outside CI, M01, M12 and M30 are killed, M09 and M27 survive, and M17 had not finished | 30 rows, at most two waived | `make mutants-ci`, `make mutant-proofs` |
| Top-level tests outside CI | the 42 tests of `+test=all` and `+test=long` outside the CI set, each in its own process: 39 pass, and `hold_cut`, `overrun_sizes` and `long_use_case_1` fail as listed below | | `make test-full`, `make test-long` |

The synthesis figures are per unit, before placement, with the revision of
each unit given in `doc/implementation.rst`.

## Known issues

Each line gives the issue and its reason. Tests that fail are also listed in
`dv/known_failures.txt`, so that `make test` and `make mutants-ci` report them
without failing.

Features not yet complete:

- Place and route (`make pnr`), gate-level simulation from X and coverage are not built.
- The six mutant rows caught by `tb_top` (M01, M09, M12, M17, M27, M30) are not in CI, because each needs a whole-design build and a run of the whole default selection. In their first run M01, M12 and M30 were killed and M17 had not finished. M09 (the release's descrambler enable with OR in place of AND) survives with no new test or proof yet, and M27 (a macro depth in the single-port RAM wrapper) survives because simulation does not use the macro mapping, so it needs a synthesis-level check or a waiver. Both are listed in `dv/known_failures.txt`.

Failing tests:

- `tb_top.overrun_sizes`: the run of overruns is released before its sectors' front-end done reports (a 4 KiB packet of the run is accepted while its sector is still on the media), against the Packets rule of the scheduler chapter. The scheduler's bound checker encodes the early release, so either the checker and the RTL or the chapter must change.
- `tb_top.long_use_case_1`: at 22 dB most sectors do not converge within four global iterations and are cut, and the damaged sectors need only one or two, so the DR-9 finish time is never reached. Data, status and first-pass LLRs match the model bit for bit.
- `tb_timing.sync_2g2_20db` and `tb_timing.sync_0g9_20db`: 988 and 982 of 1,000 at the zone table's 20 dB. The mark is in place in every trial, but the timing slips later in the codeword, because the zero-phase start leaves 0.07% to 0.18% rms frequency error at this noise, which the loop pulls in too slowly.
- `tb_top.hold_cut`: the test takes its sector seed from the tests run before it in the same process. Run on its own, as the split runner does, its hard sectors converge in one global iteration, the buffer never needs a cut and the check of a cut while a sector is held fails. It passes in the `+test=all` order.
- `make accuracy` fails both of its checks (see targets missed).

Targets missed:

- Sync at the zone table's 20 dB: the tanh zones miss 99% for the mark, and on both channels the timing slips after the mark in 6% to 53% of trials, for the reason above. At 0.9 Gb/s the bit-rate samples also carry about 2.7 times the noise an anti-alias filter at the bit rate would pass.
- The fixed-point loss, front end included, is not determined. On the zone file with KI_TRK 6 that the gain pick chose (since restored to 7), `make accuracy` failed about 95% of sectors at every SNR from 26 to 44 dB in the bit-true and both floating-point chains. With the loop delay of the timing chapter (26 cycles) that tracking gain makes the second-order loop unstable, so the phase holds after the zero-phase start and then runs away over the sector. In the model, KI_TRK 7 to 12 with KP_TRK 5 loses at most one sector of 24 at 30 and 40 dB, and KI_TRK 9 holds the phase within 0.05 bit over whole sectors. The generator judges the tracking over the first 376 codeword bits only, which does not show a slowly growing oscillation. `make accuracy` has not been run on the restored zone file, and its plan of 26 to 44 dB will not bracket a sector failure rate of 1e-2 once the loop holds.
- The committed zone files are not what `gen_zones` writes today. They were generated before the quiet-beat rule entered the model, and a new run picks KI_TRK 6 on the tanh zones at 0.9 and 2.2 Gb/s, with which the noiseless tanh sector at 2.2 Gb/s fails to sync (4 KiB) and to decode (512 bytes). The gain pick must judge the whole codeword and check the noiseless sector before the files can be regenerated.
- CI takes longer than its ten-minute aim (see the table). `make mutants-ci` rebuilds the detector engine for each of its `tb_sova` rows and is now the longest step.
- The detector pass takes 5,958 cycles against the budget of about 5,700. The last window of the first round waits for the seam of the next round's first window, and that lag of about 180 cycles carries to the end of the pass.
- The path-memory target is met on the point estimate only (4.1%, 95% upper bound 6.1%, `make model-selftest`).

Design weaknesses found by review, proof or probe:

- A zone whose MB exceeds the layers of the edge list in its bank EBANK, or whose list names a column at or beyond NB, makes the LDPC decoder read past the list, and the layer interlock then waits for good, so the read gate gets no packet until reset. The specification does not yet define this firmware error.
- The equalizer's decision feedback is not trained on the known preamble. With PR(12321) its tentative decisions agree with the preamble in only 70% to 83% of bits on the tanh channel. Training on the known pattern raised that to 87% to 100% in the model but changed the sync counts by at most 4 in 400, so it was not built.
- The DC loop of the conditioning stage has no decisions and is not held over long runs of equal bits, so zones on a channel with DC content must keep DC_SHIFT at 0 or small.
- The 6-bit TA_THR field reaches only about 15.75 ADC steps, while ordinary long runs at an ADC scale of 16 reach about 16, so no threshold separates an asperity from data at that scale. The asperity tests run at ADC scale 12.
- With the block code on, write intake runs at one codeword per cycle, so a 64-bit beat takes about 64/m cycles. `wphy_valid`, `wphy_nrz` and `wphy_precomp` come combinationally from the rate FIFO head, and the write-path units have no placed timing.
- UNDERRUN cannot be raised from the ports while the core works as specified, so no test raises it.
- The write path keeps its own copy of the edge list (about 17 kbit) beside the decoder's.
- Engine writes to the sector buffer land two cycles after acceptance. The decoder's read of a sector's LLRs is ordered after them only by the delay between the end of a detector pass and the start of its decode.
- The decoder's APP macros read in every cycle of the reading states, stall cycles included, which costs read power but no cycles. The simulation model of the RAM wrapper reads only the first of the registered control copies, and no assertion compares the copies.
- A read gate is lost only once more than 4 x 65,535 overruns wait at a full order queue, and overrun packet lengths are exact only while fewer than 256 sectors are outstanding.
- The TBLERR interrupt bit sets one cycle after the duplicate codeword is written, which the specification leaves open.
- The release rate (DR-12) is measured in no committed test.
- `make elab` keeps the hierarchy and checks module by module, so a combinational loop that passes through module ports would not be found.
- The stall metrics have no model and the specification gives them no tolerance, so they are checked only against each other. MET_LOWREL has not been compared over several global iterations, and an event in the cycle of a snapshot is not tested.
- The unbounded forms of the order, slot, store and work proofs and the progress proof did not finish, so those properties hold only to the stated depths. The shared oldest-first picker of the detector array is checked by the benches, not by an equivalence proof.
- `syn/synth/run.sh` names a unit's revision from its top file only, so a change in a submodule alone is not seen in the revision column.
