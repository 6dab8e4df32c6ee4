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

- Sample conditioning with a mean DC loop and a decision-directed baseline loop
  driven by the equalizer's error, MR-asymmetry correction and a
  thermal-asperity flag that becomes an erasure.
- Interpolated timing recovery (64-phase polyphase, 0 to 4 samples per cycle,
  zero-phase start on a band-limited preview at the slower rates,
  second-order loop with gains in three gears and a loop delay of 24 cycles)
  and AGC, for zone rates of 0.9 to 2.2 Gb/s.
- 10-tap four-parallel equalizer, LMS-adapted to a five-tap target, with
  18 fraction bits below the applied taps and a step gear for tracking. Its
  tentative decisions follow the known preamble pattern during acquisition.
  LMS, AGC tracking and the timing loop skip beats without transitions, such
  as the zero pad of a sector.
- Preamble qualification, error-tolerant primary and backup sync marks,
  sector and parity layout counters.
- Eight 16-state max-log SOVA engines with data-dependent noise prediction and
  a branch-enable table indexed by position in the modulation codeword.
- 384-lane layered min-sum LDPC decoder for base matrices up to 8 x 96,
  loaded at run time, with exact early stop. An edge list that does not fit
  the zone ends the decode at once and the sector leaves as failed.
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
| `doc/formal.rst` | Scheduler and job picker proofs |
| `doc/implementation.rst` | Unit synthesis and slow-corner timing |
| `sw/wp_regs.h` | Firmware register header |

## Build and test

The build needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla,
a C compiler, GNU make, Python 3 and, optionally, ccache. The test command is

```
make lint elab test mutants-ci
```

which `.ci/run` calls on a clean clone, with lint and elaboration running
beside the tests. The other targets are listed below.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/wp_top.f`) |
| `make elab` | Yosys elaboration of the design, module by module, failing on a latch, loop, undriven or multiply driven net, then a loop check of the flattened design |
| `make test` | Model self-test, `tb_ldpc`, `tb_timing`, `tb_sova` and the CI selection of `tb_top` (`+test=ci`), with one closing count |
| `make mutants-ci` | Every row of the mutant table (deliberate test bugs), each on a copy of the tree and run against the bench and test its row names |
| `make mutant-proofs` | The equivalence proofs of the mutant rows listed in `dv/mutants/proofs.txt` |
| `make ram-macros` | Bounded check of every RAM wrapper shape (single port and one read one write), macro-mapped and behavioural, against a reference memory |
| `make path-memory` | The long path-memory comparison of the model (4,000 MTR sectors, about 15 minutes) |
| `make test-full` | Every bench, with `tb_top` running all directed tests (`+test=all`) |
| `make test-long` | The long top-level runs (`+test=long`) |
| `make mutants` | Every row of the mutant table |
| `make coverage` | Line, toggle and functional coverage of `tb_top` over `+test=all` in its own build (`build/cov`), one test per process, with the report in `build/cov/coverage_report.txt` |
| `make bench-tb_ldpc` (or another bench) | Build and run one bench, with `PLUSARGS` passed to it |
| `make model-selftest` | The reference model's own checks |
| `make accuracy` | Loss sweep of the bit-true chain against the floating-point chain, front end included (about 15 minutes) |
| `make acs-slice` | Synthesis and timing of one 16-state ACS slice |
| `make synth` | Unit synthesis and slow-corner timing |
| `make formal` | SymbiYosys proofs of the scheduler and of the detector array's job picker, with one closing count |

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
| `.ci/run` on a clean clone, 8 cores | 18.4 minutes (1,106 s) on an otherwise idle machine: `make test` 447 s (292 passed, 0 failed, 2 known failures) with `make lint` 97 s and `make elab` 381 s beside it, then `make mutants-ci` 659 s | about 10 minutes | `.ci/run` |
| `tb_top` C++ compile | 233 s cold, 6 s from ccache, earlier revision (was about 35 minutes) | | `make build-tb_top` |
| ACS slice worst path at the slow corner | 1,143 ps (slack +491 ps), earlier revision; 1,206 ps (slack +434 ps) with the loop closed through the path memory | 1,667 ps | `make acs-slice`, `TOP=wp_acs_loop make acs-slice` |
| LDPC local iteration, 4 KiB code | 285 cycles, 0.5 stall cycles per layer | | `make bench-tb_ldpc` |
| LDPC local iteration, 512-byte code | 76 cycles, 7.8 stall cycles per layer | | `make bench-tb_ldpc` |
| LDPC local iteration, badly ordered 4 KiB code | 634 cycles, 44.1 stall cycles per layer | decodes correctly | `make bench-tb_ldpc` |
| LDPC global iteration, 4 KiB, five local iterations | 1,960 cycles | about 2,600 | `make bench-tb_ldpc` |
| LDPC decode ending on an edge-list error | 86 to 727 cycles with random buffer ports, no hang | | `make bench-tb_ldpc` |
| LDPC encoder, 4 KiB sector at 2.2 Gb/s, TLAST to `wphy_valid` (encoding and FIFO prefill) | 377 cycles, parity spread and parity at the end | under half a sector time (about 5,050 cycles) | `make test` (`tb_top` `write_encode_time`) |
| Detector pass, 4 KiB | 5,783 cycles for a later pass, no engine waiting for a seam (5,958 before carried windows, 5,824 before the faster window turnaround) | about 5,700 | `make bench-tb_sova` (`pass_4k`) |
| Release of a 512-byte MTR packet, TREADY high | 673 cycles from first to last beat for 683 block codewords | one codeword per cycle | `make test-full` (`tb_top` `mtr_clean`) |
| Timing lock on the tanh channel at 26 dB, random phase, +-0.3% | 24 of 24 trials within 0.15 bit at the mark and 0.2 bit tracking | all | `make bench-tb_timing` |
| Equalizer and timing with LMS on, noiseless 4 KiB at 2.2 Gb/s | error 2.63 rms in the first window, 2.44 in the last | no drift | `make bench-tb_timing` |
| Baseline loop and LMS gear on, tanh channel at 26 dB with 10% DC, four zone rates | bit-exact with the model in 4 of 4 trials (BLC_SHIFT 5 beside DC_SHIFT 8, EQ_GEAR 2 from gated beat 32), including the baseline error at the equalizer port | | `make bench-tb_timing` (`bitexact_adapt`) |
| 1,024-bit zero pad run, 2.2 Gb/s | error 2.53 rms before, 2.90 after | | `make bench-tb_timing` |
| Trained preamble decisions, tanh channel with PR(12321), 2.2 Gb/s, 20 dB, 40 trials | bit-exact with the model; 39 of 40 trials with at least 90% of the judged decisions equal to the written preamble (97.7% overall), against 0 of 40 (57.2%) without training | | `make bench-tb_timing` |
| Sync mark at first opportunity, Lorentzian 2.5 with EEPR4, random phase, +-0.3% | 1,000 of 1,000 at 2.2, 1.5 and 0.9 Gb/s at 26 dB; 997, 998 and 996 at 20 dB (985, 995 and 987 on the previous revision) | 99% | `make bench-tb_timing` |
| Timing slips per 1,000 sectors (mark in place, codeword lost), same trials at 20 dB | 3, 2 and 3 at 2.2, 1.5 and 0.9 Gb/s, against 15, 5 and 13 on the previous revision | | `make bench-tb_timing` |
| Frequency acquisition, tanh channel at 26 dB, +-0.3%, 16 starting phases over one bit at each of 2.2, 1.5 and 0.9 Gb/s | 96 of 96 bit-exact and synced at the first opportunity; 89 within 0.15 bit at the mark and 0.2 bit tracking (87 on the previous revision), worst mark error 0.435 bit at 0.9 Gb/s | all | `make bench-tb_timing` (`freq_acq_worst_phase`) |
| Sync mark at first opportunity at the top level | 1,000 of 1,000 on the noiseless tanh channel at 2.2 Gb/s (`long_sync_statistic`); 1,000 of 1,000 on each Lorentzian zone with EEPR4 at 26 dB (`long_sync_0g9`, `_1g5`, `_2g2`); 1,000 of 1,000 on each tanh zone file with PR(12321) at 28 dB (`long_sync_tanh_0g9`, `_1g5`, `_2g2`), and 985, 986 and 999 at the zone table's 20 dB (`long_sync_tanh_*_20db`) | 99% | `make test-long` |
| Sync mark at first opportunity with the zone files, model | at 28 dB 100% on all six zones, timing held over the whole codeword in 97.8%, 99.3%, 98.9% (tanh) and 99.9%, 99.8%, 99.8% (Lorentzian) at 0.9, 1.5, 2.2 Gb/s; at the 20 dB reference noise the mark in 93.2%, 95.3%, 99.0% (tanh) and 99.9%, 100%, 100% (Lorentzian) | 99% | `gen_zones --check` (see the verification chapter) |
| Use case 1 at 32 dB on the outer zone file, a four-iteration sector every eighth | 16 of 16 sectors bit-exact, no stall, no cut; the hard sectors start their release 4.35 and 4.41 sector times after their gates, against the third follower's lead point at 3.95; detector utilization 58.2%, decoder 13.9% over 174,296 cycles | hard sector about 3.8 sector times (DR-9) | `make test-long` (`long_use_case_1`) |
| Detector decisions of every pass against the branch table | `long_mtr_seams`: 24 sectors at 21 dB, 7 of them with several global iterations, 40 passes (16 later) and 307,200 decisions with no violation; `long_eepr4_seams`: eight 4 KiB sectors at 26 dB on the Lorentzian zone file with 150 flipped bits each, 5 with several global iterations, 20 passes (12 later) and 737,280 decisions with no violation; no assertion fired in either | no violation | `make test-long` (`long_mtr_seams`, `long_eepr4_seams`) |
| MTR and seam runs after the end mask and carried windows | `mtr_clean`, `mtr_noisy`, `mtr_noisy_25db`, `mtr_checker_catch`, `metrics_stalls` and `long_mtr_noisy` pass, and `long_mtr_noisy_25db_seeds` passes from all eight inherited seeds (187,034 cycles), each run on its own | | `make test-full`, `make test-long` |
| Cut accounting of `long_mtr_noisy` | 17 cut sectors against 17 cut actions, 11 cut in a detector pass and 6 in a decode, each matched by the test (18 against 18 before the faster detector turnaround, which moves the cut points). An earlier front-end revision gave 19 against 18, where one sector was cut while it waited for the decoder, which the scheduler chapter gives no port action | every cut sector matched | `make test-long` (`long_mtr_noisy`) |
| Use case 1 at full load on the outer zone file, 16 back-to-back 4 KiB sectors at 2.2 Gb/s, 32 dB | every normal sector in one global iteration with all five local iterations, the hard sectors 3 and 11 in four; 16 of 16 bit-exact in data, status and first-pass LLRs, in order, no overrun, no cut; gates every 10,176 cycles; both hard sectors start their release 4.53 and end it 4.58 sector times after their gates, against the third follower's lead point at 3.95; detector utilization 57.4%, decoder 22.4% over 176,527 cycles | one global plus five local iterations per sector at 2.2 Gb/s, a four-global sector every eighth, no stall; hard sector about 3.8 sector times (DR-9) | `make test-long` (`long_use_case_1_full`) |
| Use case 1 near the operating point, 24 undamaged 4 KiB sectors on the outer zone file | the model decodes every sector at 28 to 24 dB and fails 2 of 24 at 23 dB, where the device leaves the same 2 not converged after four global iterations, once and in order, and the other 22 bit-exact with no cut; detector utilization 54.9%, decoder 15.1% over 251,887 cycles | failed sectors leave once, in order, flagged | `make test-long` (`long_use_case_1_op`) |
| Fixed-point loss, front end included, tanh 2.2 Gb/s, 512 bytes, 2,400 sectors | 0.58 dB at sector failure rate 1e-2 (spread about +-1 dB, 800 sectors at each crossing); 2.17 dB at detector BER 1e-3 (700 and 400 sectors), set by one slipped sector | 0.3 dB | `make accuracy` |
| BER cost of path memory 24 against 64 | 3.85% over 4,000 MTR sectors (95% interval 3.21% to 4.49%, one-sided upper bound 4.39%); 4.1% over the 300 sectors of the self-test | 5% | `make path-memory`, `make model-selftest` |
| Units meeting 1,667 ps at the slow corner | all 17, at mixed revisions (`wp_ldpc_dec` +451.9 ps, `wp_eq` +344.4 ps, `wp_sched` +241.2 ps, `wp_cond` +145.5 ps, `wp_interp` +160.3 ps, `wp_timing_loop` +303.9 ps, `wp_sova` +211.5 ps, `wp_det` +333.5 ps on this revision) | all | `make synth` |
| Core size, eight engines counted | 3,082,283 cells (engines 60%), units at mixed revisions | | `make synth` |
| Scheduler and picker proofs | 10 of 10 tasks pass in 511 s on one core each: order, size, held, work, slot and store proved for every depth, fullgate to depth 24, all nine scheduler covers reached; the detector picker proved for every spread, four covers reached | | `make formal` |
| RAM wrapper shapes | the four `wp_ram_sp` and seven `wp_ram_1r1w` shapes of `wp_top`, macro-mapped and behavioural, each match a reference memory (22 of 22, bounded at six cycles from any contents, 24 minutes on a shared machine) | | `make ram-macros` |
| Mutants | All 30 rows run in `make mutants-ci`: 28 killed, M14 proved equivalent (`make mutant-proofs`), M07 waived with its reason in `dv/mutants/waivers.txt`. The `tb_top` rows run the test their row names, and M27 is killed by the RAM wrapper check. M16 left the table because its line is gone and M35 was drawn in its place | 30 rows, at most two waived | `make mutants-ci`, `make mutant-proofs` |
| Code and functional coverage of `tb_top` over `+test=all` (66 tests, each in its own process) | lines 96.6% (2,754 of 2,851 line and branch points), toggles 93.9%; 63 of 66 units at 90% of lines, below it `wp_sched_queue` 88.9%, `wp_metrics_count` 88.9% (one saturation line) and `wp_ram_sp` 22.7% (shape functions evaluated at elaboration); 65 of 66 cover points hit, all but `write_underrun`. The run of 65 tests took 40 minutes, two at a time on a shared 8-core machine; `noiseless_zones_4k` (8.2 minutes) and the new `iteration_budgets` (4.1 minutes) were then run on the next bench build and merged, with the RTL unchanged | 90% of lines in every unit, every cover point | `make coverage` |
| Noiseless input decodes exactly | every zone file of the zone table (both sector sizes, both channels, three rates) with the scrambler on and off, the MTR format and the rate-8/10 format whose codewords parity splits, each data back exactly and equal to the model: `noiseless_zones_512`, `noiseless_zones_512_swap`, `noiseless_zones_4k`, `noiseless_mtr`, `noiseless_parity_split` pass | exact | `make coverage` |
| A sector reported good has zero syndrome | checked by the bench's own syndrome on every good packet of all 66 tests of the coverage run, with no violation; `good_syndrome_count` shows the check runs | every good sector | `make coverage` |
| Top-level tests outside CI | the 53 tests of `+test=all` and `+test=long` outside the CI set, each in its own process from the CI build: 52 pass, and `metrics_stalls` failed on the seam conflict that the end mask has since removed. On this revision `metrics_stalls`, `mtr_noisy_25db`, `mtr_noisy`, `mtr_clean`, `long_mtr_noisy`, `long_mtr_noisy_25db_seeds`, `long_mtr_seams`, `long_eepr4_seams` and the three use case 1 runs pass, each run on its own (`make bench-tb_top PLUSARGS=+test=NAME`). The CI selection and the other directed tests of `+test=all` were run in two processes of many tests each, and all pass except `edge_list_short`. The other long tests were not rerun. The six tanh-zone sync tests, added after that run, were run each in its own process: 4 pass, and the 20 dB runs at 0.9 and 1.5 Gb/s fail as listed | | `make test-full`, `make test-long` |

The synthesis figures are per unit, before placement, with the revision of
each unit given in `doc/implementation.rst`. The SNR of the channel model is
10 log10 of one over the total noise power (DC offset, jitter and white noise
together), with the tanh saturation level or the Lorentzian pulse peak as one.

## Known issues

Each line gives the issue and its reason. Tests that fail are also listed in
`dv/known_failures.txt`, so that `make test` and `make mutants-ci` report them
without failing.

Features not yet complete:

- Place and route (`make pnr`) and gate-level simulation from X are not built.

Failing tests:


- `tb_timing.freq_acq_worst_phase`: 89 of 96 trials meet the lock tolerances (0.15 bit at the mark, 0.2 bit tracking). Every trial is bit-exact and finds the mark at the first opportunity, but at 0.9 Gb/s six trials settle up to 0.44 bit away from the phase the zero-phase start chose while the mark passes, and one trial at 2.2 Gb/s tracks within 0.23 bit.
- `tb_top.edge_list_short`: two sectors that the test expects to decode at 30 dB leave not converged with most beats wrong (`before_0`, also on the revision before the faster detector turnaround, and `full_list`, whose place on the track moves with the detector timing). Their data and status match the model's replay, so they fail in the model's own chain as well, and the cause was not analysed.
- `tb_top.long_sync_tanh_0g9_20db` and `tb_top.long_sync_tanh_1g5_20db`: 985 and 986 of 1,000 marks at the first opportunity on the tanh zone files at the zone table's 20 dB. 29 of the 30 misses are syncs on the backup mark and one is a no-sync, because the zero-phase start leaves 0.07% to 0.18% rms frequency error at this noise. These runs are from the revision before the band-limited preview table and were not repeated. At 28 dB every tanh zone finds all 1,000.

Targets missed:

- Line coverage of `wp_sched_queue` is 88.9% against 90%. No test flushes while an overrun run is queued, or drops an entry whose front-end report waits. `wp_metrics_count` (88.9%) misses one saturation line, and `wp_ram_sp` counts its elaboration-time shape functions as lines. The verification chapter gives the reason for every uncovered line.
- The cover point `write_underrun` is never hit, because UNDERRUN cannot be raised from the ports.
- `make coverage` is not part of `.ci/run`. It takes about 50 minutes on its own, two tests at a time.

- Sync at the zone table's 20 dB: the tanh zones miss 99% for the mark (985 and 986 of 1,000 at 0.9 and 1.5 Gb/s at the top level, 93.2%, 95.3%, 99.0% in the model's own trials), and on both channels the timing slips after the mark in many trials, for the same reason. At 28 dB, where the floating-point chain reaches a sector failure rate of 1e-2, every zone finds the mark in every trial. The requirements give no noise level for this statistic, and 20 dB is kept as the reference. At 0.9 Gb/s the bit-rate samples also carry about 2.7 times the noise an anti-alias filter at the bit rate would pass.
- The fixed-point loss misses 0.3 dB at both points. A split chain (floating-point detector and decoder on the bit-true front end's samples) puts the whole gap in the front end, where the failed sectors are timing slips. With the equalizer taps frozen the gap fell to 0.27 and 0.21 dB on an earlier zone revision, so sign-error LMS in fixed point is the main cause. The failure-rate gap is not resolved within about 1 dB at this sample size.
- The hard sector of use case 1 finishes at about 4.5 sector times (4.58 at full load) against the architecture's estimate of about 3.8. Nothing is cut, because finished followers wait in the decision stores.
- The top-level bench's share of CI was not measured on two cores, against the aim of about six minutes there. On 8 cores its eight shards simulate for 220 s together, and its build comes on top.
- CI takes 18.4 minutes against its ten-minute aim. `make mutants-ci` is the longest step, because each `tb_sova` row rebuilds the detector engine and each `tb_top` row rebuilds the whole design.
- The detector pass takes 5,783 cycles against the budget of about 5,700. No window waits for a seam any more, but every window spends about 30 cycles beyond its steps and its flush against the 25 of the budget, and the first round starts its eight windows five cycles apart, which the last engine carries to the end of the pass.

Design weaknesses found by review, proof or probe:

- The last bits of the window before a carried window (one seam in eight of a later pass) are decided from the samples up to the seam only, as at the end of a sector, which costs some detection quality there. Its effect on the error rate was not measured.
- The end mask relies on the branch table's reachability rule of the detector chapter (every state reaches every reachable state in exactly eight steps). Its generator checks it for the rate-6/8 test table, and it holds for any table with every branch enabled, but the core does not check a loaded table against it. A table that breaks it can still give a seam conflict, which the array reports.
- The model self-test runs 40 noisy MTR later passes and a 4 KiB later pass through the end mask and carried windows without a seam conflict, but with the end mask taken out of a copy of the model, 400 such passes gave no conflict either. The need for the mask is therefore shown not by the self-test but by the top-level runs that saw conflicts before it (`metrics_stalls`, `mtr_noisy_25db`) and by the `tb_sova` cases `seam_later_noisy` and `seam_later_mtr`. A search of the model without the end mask found them among four conflicting seeds in 3,000 without the table and two in 3,000 with it, and the design before the mask stopped on `a_seam` in the first of them.
- The zero-phase start is near the best a two-window estimate can do with the 96 usable preamble bits, so at 20 dB its frequency error stays near 0.1% rms at 2.2 Gb/s, where the band-limited preview table does not apply. The loop pulls the rest in after the mark.
- The mark gear is fixed at twice the tracking gain and four times its integral gain. With tracking gains that are already strong it makes the loop noisy: in `tb_timing` at 20 dB and 2.2 Gb/s, MRK_LEN 4 with the bench's KP_TRK 5 and KI_TRK 8 found the mark with an intact codeword in 741 of 1,000 trials (`make bench-tb_timing PLUSARGS="+only=sync_2g2_20db +mrk_len=4"`). Zones must pick MRK_LEN from sync trials, and the bench runs with MRK_LEN 0.

- The 6-bit ADC costs 3.0 to 3.8 dB in the loss sweep. The zone's ADC scale puts the tanh saturation level at about a quarter of the ADC range, because the TA_THR field must clear the largest normal level.
- The baseline loop measures the DC through the equalizer, so it sees nothing on a target without DC response (EEPR4), where the mean loop (DC_SHIFT) must be used. Its gain depends on the AGC gain and the equalizer's DC gain, so BLC_SHIFT must be chosen per zone, and a shift that is too small makes the loop ring.
- TA_THR counts half ADC steps of the cycle mean and reaches 31.5 steps, above the ADC's range. Detection still looks at one cycle's four samples, so with the saturation level near the top of the ADC range an asperity is flagged only in cycles whose mean it drives past the threshold, and TA_EXT must bridge the cycles between hits. This follows from the rule and was not measured at a full-range zone scale.
- The floating-point chain's sector failure rate of 1e-2 was measured on 512-byte sectors (28.0 dB), not on the 4 KiB outer zone. On that zone the model fails none of the 24 sectors of `long_use_case_1_op` from 28 down to 24 dB, so the run lowers the SNR until the model fails a sector and runs at 23 dB (2 of 24 failing), below the zone's unmeasured operating point.
- Only the use case 1 runs and `long_eepr4_seams` load a zone file. The other top-level tests program the bench's own starting settings, which give exact decoding on noiseless channels but are not tuned.
- In the model, a 4 KiB sector with heavy extra noise over its whole codeword can leave the front end unable to sync the next sector. This was seen with a probe and not run on the device.
- Noise alone did not give use case 1 a sector that needs exactly four global iterations (sectors decode in one or fail), so its hard sectors carry a mid-sector thermal asperity, six times the settled level in `long_use_case_1` and nine times at full load, with seeds picked by the model. The plan depends on the front end, so a front-end change can move a hard sector off four global iterations, as the baseline loop did to the second hard sector of `long_use_case_1`. The tests then fail on the model's plan before the first gate, and `+test=uc1_search` (with `+uc1_plain` for `long_use_case_1`) finds new seeds.
- With the block code on, write intake runs at one codeword per cycle, so a 64-bit beat takes about 64/m cycles. `wphy_valid`, `wphy_nrz` and `wphy_precomp` come combinationally from the rate FIFO head, and the write-path units have no placed timing.
- UNDERRUN cannot be raised from the ports while the core works as specified, so no test raises it.
- The write path keeps its own copy of the edge list (about 17 kbit) beside the decoder's. Both copies mark the end of the list the same way, but nothing checks that they hold the same entries.
- Engine writes to the sector buffer land two cycles after acceptance. The decoder's read of a sector's LLRs is ordered after them only by the delay between the end of a detector pass and the start of its decode.
- The decoder's APP macros read in every cycle of the reading states, stall cycles included, which costs read power but no cycles. Assertions compare the registered control copies of the decoder's macros, and the other units' copies are not compared.
- A read gate is lost only once more than 4 x 65,535 overruns wait at a full order queue, and overrun packet lengths are exact only while fewer than 256 sectors are outstanding.
- The TBLERR interrupt bit sets one cycle after the duplicate codeword is written, which the specification leaves open.
- MET_LOWREL is compared over several global iterations only on lone sectors, which all ran their full budget. The snapshot rule for packet events cannot be seen from the ports, so those counters are checked over two neighbouring intervals together. The bench's stall count does not cover layers of more than 54 edges or decodes that were cut, flushed or ended by an edge-list error.
- COMMIT does not compare a zone's MB and NB with its edge bank. A list with fewer than MB layers, or with a column at or beyond NB in its first MB layers, ends every decode in its first local iteration, but a zone with a smaller MB or a larger NB than the loaded code is decoded as the code that its first MB layers over NB columns form, and its sectors leave as that code decodes them.
- Progress is not proved. `make formal` takes about 9 minutes on a shared machine and is not part of CI.
- When the detector array's jobs spread over more than half the sequence space, it orders them by acceptance instead of by age, so the oldest sector can lose its priority for as long as the spread lasts. No test reaches such a spread.
- The one-read one-write RAM check compares the wide register files (over 128 bits) only at the edges of every possible macro column, 46 and 64 bits wide, because the whole word makes the bounded proof take hours.
