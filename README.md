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
  driven by the equalizer's error, bounded to 4 ADC steps, MR-asymmetry
  correction and a thermal-asperity flag that becomes an erasure.
- Interpolated timing recovery (64-phase polyphase, 0 to 4 samples per cycle,
  band-limited at the slower rates, zero-phase start on a preview path,
  second-order loop whose gains count in bits at every rate, in three gears,
  with a loop delay of 24 cycles) and AGC, for zone rates of 0.9 to 2.2 Gb/s.
- 10-tap four-parallel equalizer, LMS-adapted to a five-tap target, with
  18 fraction bits below the applied taps and a step gear for tracking. Its
  tentative decisions follow the known preamble pattern during acquisition.
  LMS, AGC tracking and the timing loop skip beats without transitions, such
  as the zero pad of a sector.
- Preamble qualification, error-tolerant primary and backup sync marks,
  sector and parity layout counters.
- Eight 16-state max-log SOVA engines with data-dependent noise prediction and
  a branch-enable table indexed by position in the modulation codeword. The
  windows of a pass join at their seams without a disabled branch, through an
  end mask over the last eight steps and, in later passes, a carried window in
  every eight. Jobs are picked oldest first.
- 384-lane layered min-sum LDPC decoder for base matrices up to 8 x 96,
  loaded at run time, with exact early stop. An edge list that does not fit
  the zone ends the decode at once and the sector leaves as failed.
- Four-slot sector buffer with six decision stores, global and local iteration
  budgets, deadline cut under buffer pressure, retry hold with stored-sample
  reprocessing, datapath flush, in-order release.
- Write path: scrambler, table-driven block encoder, QC-LDPC encoder from the
  dual-diagonal parity part, two write buffers, sector layout emission,
  precoder, pattern-dependent precompensation and a rate FIFO prefilled before
  the write gate. A write whose edge list ends before MB layers raises a
  write fault (WFAULT.EDGE) and never takes parity from older entries.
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
| `doc/implementation.rst` | Unit synthesis and slow-corner timing, layout and gate-level simulation |
| `sw/wp_regs.h` | Firmware register header |

## Build and test

The build needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla,
a C compiler, GNU make, Python 3 and, optionally, ccache. The test command is

```
make lint elab formal test mutants-ci
```

which `.ci/run` calls on a clean clone, with lint, elaboration and the proofs
running beside the tests. The other targets are listed below.
`make synth`, `make pnr` and `make gate-sim` also need the OpenROAD flow
with its ASAP7 platform (set `FLOW_HOME` to its `flow` directory), OpenSTA
and, for the gate-level runs, Icarus Verilog 13.

The layout takes the small units whole. `wp_det` is laid out as its array
logic, with a flow script (`syn/pnr/wp_det/engines.tcl`) that turns the
engine pins into unit ports. The five large units are represented by one
slice each, and the `wp_sova` slice is the ACS timing harness in `syn/acs`.
Neither the script nor the harness is part of the shipped RTL. The
implementation chapter lists the slices and what each leaves out.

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
| `make accuracy` | Loss sweep of the bit-true chain against the floating-point chain, front end included, on one worker process per core. Set the worker count with `ACCURACY_ARGS="--workers N"` on a shared machine, and the CPU budget per zone with `--budget SECONDS` (4,000 by default; 2,000 took about 100 minutes on three workers of a shared machine) |
| `make acs-slice` | Synthesis and timing of one 16-state ACS slice |
| `make synth` | Unit synthesis and slow-corner timing |
| `make pnr` | Unit layout with the OpenROAD flow at both corners, one unit at a time, then the layout report (`PNR_UNITS` picks units or slices, `make pnr-report` prints the report again, `PNR_BUILD` reads another build folder) |
| `make gate-sim` | Routed netlists simulated from unknown values in Icarus Verilog against the RTL (`GATE_UNITS` picks units) |
| `make pnr-synth`, `make gate-sim-synth` | The flow's synthesis step alone, and the same gate-level check on its netlists |
| `make formal` | SymbiYosys proofs of the scheduler and of the detector array's job picker, with one closing count and a limit of 900 s a task |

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
| `.ci/run` on a clean clone, two cores (`taskset -c 0,1 .ci/run`, other work kept off both cores) | 30.3 minutes (1,818 s): `make test` 636 s (322 passed, 0 failed) with `make lint` 104 s, `make formal` 273 s and `make elab` 331 s beside it, then `make mutants-ci` 1,182 s, on the revision before the last mutant waiver, where M37 and M38 still counted as failures | about 60 minutes on two cores, aim of half an hour | `.ci/run` |
| `.ci/run` on a clean clone, six cores (cores 2 to 7) beside a layout run | 23.2 minutes (1,394 s), passed: `make test` 719 s (322 passed, 0 failed) with `make lint` 209 s, `make formal` 429 s and `make elab` 571 s beside it, then `make mutants-ci` 675 s (29 passed, M38 a known failure). Only documents changed after this run | aim of half an hour | `.ci/run` |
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
| Equalizer and timing with LMS on, noiseless 4 KiB at 2.2 Gb/s | error 2.65 rms in the first window, 2.68 in the last, tracking within 0.150 bit | no drift | `make bench-tb_timing` |
| Baseline loop and LMS gear on, tanh channel at 26 dB with 10% DC, four zone rates | bit-exact with the model in 4 of 4 trials (BLC_SHIFT 5 beside DC_SHIFT 8, EQ_GEAR 2 from gated beat 32), including the baseline error at the equalizer port | | `make bench-tb_timing` (`bitexact_adapt`) |
| 1,024-bit zero pad run, 2.2 Gb/s | error 2.53 rms before, 3.03 after | | `make bench-tb_timing` |
| Trained preamble decisions, tanh channel with PR(12321), 2.2 Gb/s, 20 dB, 40 trials | bit-exact with the model; 39 of 40 trials with at least 90% of the judged decisions equal to the written preamble (97.7% overall), against 0 of 40 (57.2%) without training | | `make bench-tb_timing` |
| Sync mark at first opportunity, Lorentzian 2.5 with EEPR4, random phase, +-0.3% | 1,000 of 1,000 at 2.2, 1.5 and 0.9 Gb/s at 26 dB; 1,000, 999 and 999 at 20 dB (997, 995 and 997 on the previous revision) | 99% | `make bench-tb_timing` |
| Sync mark at first opportunity, tanh 1.5 with PR(12321), random phase, +-0.3%, 20 dB | 997, 1,000 and 1,000 of 1,000 at 2.2, 1.5 and 0.9 Gb/s (997, 950 and 910 without band-limiting the main path) | 99% | `make bench-tb_timing` (`sync_tanh_*_20db`) |
| Timing slips per 1,000 sectors (mark in place, codeword lost), Lorentzian trials at 20 dB | 0, 1 and 1 at 2.2, 1.5 and 0.9 Gb/s, against 3, 5 and 3 on the previous revision | | `make bench-tb_timing` |
| Frequency acquisition, tanh channel at 26 dB, +-0.3%, 16 starting phases over one bit at each of 2.2, 1.5 and 0.9 Gb/s | 96 of 96 bit-exact, synced at the first opportunity and within 0.15 bit at the mark and 0.2 bit tracking, worst mark error 0.108 bit (87 of 96 and 0.482 bit on the previous revision) | all | `make bench-tb_timing` (`freq_acq_worst_phase`) |
| Sync mark at first opportunity at the top level | 1,000 of 1,000 on each tanh zone file with PR(12321) at the zone table's 20 dB (`long_sync_tanh_0g9_20db`, `_1g5_20db`, `_2g2_20db`; 985, 986 and 999 two revisions ago) and on the Lorentzian zone file at 2.2 Gb/s (`long_sync_lorentz_2g2_20db`), bit-exact with the model in every trial. Not rerun on this revision: 1,000 of 1,000 on the noiseless tanh channel at 2.2 Gb/s (`long_sync_statistic`), on each Lorentzian zone with EEPR4 at 26 dB (`long_sync_0g9`, `_1g5`, `_2g2`) and on each tanh zone file at 28 dB (`long_sync_tanh_0g9`, `_1g5`, `_2g2`) | 99% | `make test-long` |
| Sync mark at first opportunity with the zone files, model, 300 trials at the 20 dB reference noise | mark in 98.0%, 99.7%, 100% (tanh) and 99.7%, 100%, 100% (Lorentzian) at 0.9, 1.5, 2.2 Gb/s; timing held over the whole codeword in 50.3%, 59.7%, 47.0% (tanh) and 86.7%, 84.7%, 87.0% (Lorentzian); all twelve noiseless sectors exact | 99% | `gen_zones --check --trials 300` (see the verification chapter) |
| Use case 1 at 32 dB on the outer zone file, a four-iteration sector every eighth (previous front-end rules; fails on this revision, see the failing tests) | 16 of 16 sectors bit-exact, no stall, no cut; the hard sectors start their release 4.37 and 4.49 sector times after their gates, against the third follower's lead point at 3.95; detector utilization 58.1%, decoder 13.9% over 174,571 cycles | hard sector about 3.8 sector times (DR-9) | `make test-long` (`long_use_case_1`) |
| Fixed-point loss, front end included, tanh 2.2 Gb/s, 512 bytes, 9,169 sectors from 25 to 35 dB (three workers, 2,000 CPU seconds a zone), previous front-end rules and zone files, not rerun | no crossing of either target in any chain: a floor of 1% to 3% failed sectors and a detector BER near 1e-2 from 26 to 35 dB, before the ADC as well, caused by the mark gear (MRK_LEN 0 gave no failure in 300 sectors at 32 and 34 dB) | 0.3 dB | `make accuracy ACCURACY_ARGS="--workers 3 --budget 2000"` |
| Fixed-point loss, tanh 2.2 Gb/s, 4 KiB, 1,732 sectors from 24 to 34 dB (same run), previous front-end rules and zone files, not rerun | 0.25 dB at detector BER 1e-3 (95% interval 0.10 to 2.12); 2.21 dB at sector failure rate 1e-2 (0.27 to 4.98); both crossings behind the same floor | 0.3 dB | `make accuracy ACCURACY_ARGS="--workers 3 --budget 2000"` |
| Fixed-point loss, Lorentzian EEPR4 2.2 Gb/s, 512 bytes, 15,183 sectors from 21 to 25 dB (same run), previous front-end rules and zone files, not rerun | -0.01 dB at detector BER 1e-3 (95% interval -0.39 to 0.34, open); 0.00 dB at sector failure rate 1e-2 (-0.17 to 0.17); ADC cost 0.12 and 0.23 dB | 0.3 dB | `make accuracy ACCURACY_ARGS="--workers 3 --budget 2000"` |
| Fixed-point loss at detector BER 1e-3 in the pilots of the slower tanh zones (30 sectors a point), previous front-end rules and zone files, not rerun | 0.03 dB at 0.9 Gb/s (95% interval -0.15 to 0.21), -0.07 dB at 1.5 Gb/s (-0.73 to 0.79); ADC cost 0.35 and 0.20 dB; neither pilot resolves sector failure rate 1e-2 | 0.3 dB | `build/accuracy/wp_accuracy tests/cases --zone tanh_0g9_512 --pilot --pilot-sectors 30` (and `tanh_1g5_512`) |
| Recovery after a 4 KiB sector with noise of half the ADC scale over its codeword, tanh 2.2 Gb/s at 30 dB | the noisy sector ends as truncated, and the next two clean sectors decode (good in one global iteration), bit-exact with the model | both later sectors decode | `make test-full` (`next_sector_4k`) |
| Sync mark at first opportunity at the top level, each 512-byte zone file at its operating point (see the test plan) | 1,000 of 1,000 on tanh 2.2 Gb/s at 28 dB (581 on the previous revision), bit-exact with the model in every trial. The other five zones (1,000 of 1,000 each on the previous revision) were not all rerun, see below | 99% | `make test-long` (`long_sync_op_*`) |
| DC offset, 32 sectors on the tanh zone at 2.2 Gb/s, 10% DC, operating point 28 dB | 32 of 32 decoded, every packet bit-exact with the model (30 of 32 on the previous revision) | at most 2 failed | `make test-full` (`dc_offset_tanh`) |
| Sync with one front end carried across trials, model, 300 trials at 20 dB | mark at the first opportunity in 98.7% (`tanh_0900_512`), 99.7% (`tanh_2200_512`) and 100% (`lorentz_2200_512`), against 28.3%, 89.7% and 100% before the baseline wait and window | 99% | `gen_zones --check --carry --trials 300` |
| Detector decisions of every pass against the branch table | `long_mtr_seams`: 24 sectors at 21 dB, 7 of them with several global iterations, 40 passes (16 later) and 307,200 decisions with no violation; `long_eepr4_seams`: eight 4 KiB sectors at 26 dB on the Lorentzian zone file with 150 flipped bits each, 5 with several global iterations, 20 passes (12 later) and 737,280 decisions with no violation; no assertion fired in either | no violation | `make test-long` (`long_mtr_seams`, `long_eepr4_seams`) |
| MTR and seam runs after the end mask and carried windows | `mtr_clean`, `mtr_noisy`, `mtr_noisy_25db`, `mtr_checker_catch`, `metrics_stalls` and `long_mtr_noisy` pass, and `long_mtr_noisy_25db_seeds` passes from all eight inherited seeds (187,034 cycles), each run on its own | | `make test-full`, `make test-long` |
| Cut accounting of `long_mtr_noisy` | 17 cut sectors against 17 cut actions, 11 cut in a detector pass and 6 in a decode, each matched by the test (18 against 18 before the faster detector turnaround, which moves the cut points). An earlier front-end revision gave 19 against 18, where one sector was cut while it waited for the decoder, which the scheduler chapter gives no port action | every cut sector matched | `make test-long` (`long_mtr_noisy`) |
| Use case 1 at full load on the outer zone file, 16 back-to-back 4 KiB sectors at 2.2 Gb/s, 32 dB (previous front-end rules; fails on this revision, see the failing tests) | every normal sector in one global iteration with all five local iterations, the hard sectors 3 and 11 in four; 16 of 16 bit-exact in data, status and first-pass LLRs, in order, no overrun, no cut; gates every 10,176 cycles; both hard sectors start their release 4.55 and end it 4.60 sector times after their gates, against the third follower's lead point at 3.95; detector utilization 57.4%, decoder 22.4% over 176,696 cycles | one global plus five local iterations per sector at 2.2 Gb/s, a four-global sector every eighth, no stall; hard sector about 3.8 sector times (DR-9) | `make test-long` (`long_use_case_1_full`) |
| Use case 1 near the operating point, 24 undamaged 4 KiB sectors on the outer zone file | the model decodes every sector at 28 to 25 dB and fails 2 of 24 at 24 dB. There the device leaves sector 19 truncated (its front end lost the sector) and sector 20 not converged after four global iterations, each once and in order and bit-exact with the model, and the other 22 decode bit-exact with no cut. One `det_cancel` ends the pass of the truncated sector, which the test tells from a cut. Detector utilization 47.6%, decoder 10.1% over 260,853 cycles | failed sectors leave once, in order, flagged | `make test-long` (`long_use_case_1_op`) |
| BER cost of path memory 24 against 64 | 3.85% over 4,000 MTR sectors (95% interval 3.21% to 4.49%, one-sided upper bound 4.39%); 4.1% over the 300 sectors of the self-test | 5% | `make path-memory`, `make model-selftest` |
| Units meeting 1,667 ps at the slow corner | all 17, at mixed revisions (`wp_ldpc_dec` +451.9 ps, `wp_eq` +344.4 ps, `wp_sched` +241.2 ps, `wp_cond` +145.5 ps, `wp_interp` +160.3 ps, `wp_timing_loop` +303.9 ps, `wp_sova` +211.5 ps, `wp_det` +333.5 ps on this revision) | all | `make synth` |
| Core size, eight engines counted | 3,082,283 cells (engines 60%), units at mixed revisions | | `make synth` |
| Scheduler and picker proofs | 10 of 10 tasks pass: order, size, held, work, slot and store proved for every depth (slot and store without any rule on read-gate edges), fullgate to depth 24, all nine scheduler covers reached; the detector picker proved for every spread, four covers reached; 273 s in CI on two cores | | `make formal` |
| RAM wrapper shapes | the four `wp_ram_sp` and seven `wp_ram_1r1w` shapes of `wp_top`, macro-mapped and behavioural, each match a reference memory (22 of 22, bounded at six cycles from any contents, 24 minutes on a shared machine) | | `make ram-macros` |
| Mutants | All 30 rows run in `make mutants-ci`: 26 killed, M14 proved equivalent (`make mutant-proofs`), M07 and M37 waived with their reasons in `dv/mutants/waivers.txt`, and M38 survives (listed in the known issues). M08, M10 and M32 left the table because their coefficient lines are gone, and M36 to M38 were drawn in their place. M12 now runs `cut_pressure`, because `noisy_512` no longer cancels a detector pass on the current front end | 30 rows, at most two waived | `make mutants-ci`, `make mutant-proofs` |
| Units routed at 1,667 ps on ASAP7 | `wp_agc`, `wp_metrics`, `wp_sched` and `wp_release` meet sign-off: worst setup +191.1, +75.4, +79.0 and +35.6 ps at the slow corner, worst hold +17.9, +21.5, +34.6 and +36.3 ps at the fast corner, 7,129, 12,362, 40,521 and 32,816 cells, no router DRC violation, no open net, 34, 44, 81 and 70 minutes each. They were laid out from revision c00ffa0. The files of `wp_agc`, `wp_metrics` and `wp_release` equal this revision's (only `fe_cfg` of `wp_agc` has grown by 16 bits it does not read), and `wp_sched_front.v` has changed by one line since. The other units and slices were not laid out (see known issues) | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | `make pnr`, `make pnr-report` |
| Gate-level runs from unknown values, 3,000 random cycles in four phases against the RTL | the routed netlists of `wp_agc` and `wp_metrics` pass, with 0 of 453 and 85 of 1,325 flops unknown after reset and none of them read by a control decision. The routed and the synthesized netlists of `wp_sched` fail the check: every control output is known after reset and no known output differs from the RTL, but data outputs stay unknown as in the RTL (see known issues) | every control output known after reset | `make gate-sim`, `make gate-sim-synth` |
| Code and functional coverage of `tb_top` over `+test=all` (66 tests, each in its own process) | lines 96.6% (2,754 of 2,851 line and branch points), toggles 93.9%; 63 of 66 units at 90% of lines, below it `wp_sched_queue` 88.9%, `wp_metrics_count` 88.9% (one saturation line) and `wp_ram_sp` 22.7% (shape functions evaluated at elaboration); 65 of 66 cover points hit, all but `write_underrun`. The run of 65 tests took 40 minutes, two at a time on a shared 8-core machine; `noiseless_zones_4k` (8.2 minutes) and the new `iteration_budgets` (4.1 minutes) were then run on the next bench build and merged, with the RTL unchanged | 90% of lines in every unit, every cover point | `make coverage` |
| A sector reported good has zero syndrome | checked by the bench's own syndrome on every good packet of all 66 tests of the coverage run, with no violation; `good_syndrome_count` shows the check runs | every good sector | `make coverage` |
| Noiseless input decodes exactly | every zone file of the zone table (both sector sizes, both channels, three rates) with the scrambler on and off, the MTR format and the rate-8/10 format whose codewords parity splits, each data back exactly and equal to the model: `noiseless_zones_512`, `noiseless_zones_512_swap`, `noiseless_zones_4k`, `noiseless_mtr`, `noiseless_parity_split` pass | exact | `make coverage` (zone files of the previous revision) |
| Top-level tests outside CI | On this revision, each run alone (`make bench-tb_top PLUSARGS=+test=NAME`): `long_use_case_1_op` passes, and `long_use_case_1_full` and `long_use_case_1` fail as listed. With the same RTL, before the last test changes: `make bench-tb_timing` (23 of 23), the CI set (20 of 20), `dc_offset_tanh`, `next_sector_4k`, `write_eepr4_0g9` and `long_sync_tanh_2g2_20db` pass. With the same front end but before the merge of the equalizer, framer and detector changes: `long_sync_tanh_0g9_20db`, `_1g5_20db`, `long_sync_lorentz_*_20db`, `long_eepr4_seams`, `long_sync_op_tanh_*` and `long_sync_op_lorentz_2g2` pass. The seam, MTR and cut-accounting figures above were measured on the detector's own revision, before the merge of the front-end rules and the picker change, and were not rerun. The other tests of `+test=all` and `+test=long` were not run on this revision | | `make test-full`, `make test-long` |

The synthesis figures are per unit, before placement, with the revision of
each unit given in `doc/implementation.rst`. The SNR of the channel model is
10 log10 of one over the total noise power (DC offset, jitter and white noise
together), with the tanh saturation level or the Lorentzian pulse peak as one.

## Known issues

Each line gives the issue and its reason. Tests that fail are also listed in
`dv/known_failures.txt`, so that `make test` and `make mutants-ci` report them
without failing.

Features not yet complete:

- Layout (`make pnr`) was run for `wp_agc`, `wp_metrics`, `wp_sched` and `wp_release`, from revision c00ffa0. `wp_sched_front.v` has changed by one line since (a beat in flight to a slot that is given to a new sector in the same cycle is dropped), so `wp_sched` is not laid out on this revision. The layout run was stopped in `wp_wout`, and `wp_wenc` had not started. The routed `wp_release` netlist has no gate-level run. `wp_cond`, `wp_timing_loop`, `wp_interp`, `wp_ctrl` and `wp_ldpc_enc` were not laid out, because their RTL changed during this revision. `wp_det` (array logic) and the slices of `wp_sova`, `wp_ldpc_dec`, `wp_sbuf` and `wp_frame` have configurations but were not run, because one layout runs at a time and a unit takes 34 to 81 minutes. None of the five large units is laid out whole, and the `wp_eq` slice (`wp_eq_fdts`) is too large for the flow on this machine.
- The gate-level check covers the routed netlists of `wp_agc`, `wp_metrics` and `wp_sched` (each against the RTL of its layout revision) and the synthesized netlist of `wp_sched` only. No top-level test has been run on a netlist.

Failing tests:

- `make gate-sim` and `make gate-sim-synth` fail for `wp_sched`, on the routed and on the synthesized netlist. Every output with a known value equals the RTL's in every cycle, and every control output is known after reset, but twenty data outputs stay unknown while their valid is low (and `rel_store` on zero-payload releases), as they do in the RTL run from unknown values, and the eight reset flops of `u_report.sch_held_seq` load unknown sequence numbers while no sector is held. The check requires every output known, which is stricter than the requirement's control outputs.
- `tb_top.long_use_case_1`: with the new front-end rules and zone gains the model no longer decodes the committed hard sectors in exactly four global iterations (sector 3 in two, sector 11 not converged after four), and the device follows the model. The seed search (`+test=uc1_search +uc1_plain`) found no seed for sector 3 in 687 trials with the asperity at six times the settled level (171 not converged after four global iterations, none converged in exactly four) nor in 800 trials at five times (159 not converged, 3 in three global iterations, none in four). The plan needs another hard-sector stimulus.
- `tb_top.long_use_case_1_full`: under the five front-end rules and the regenerated zone file the model no longer follows the committed plan. Normal sectors 8 and 12 do not converge after four global iterations, hard sector 3 does not converge and hard sector 11 needs two, and the device follows the model in data and status (sector 12 is cut under the resulting buffer pressure, with its cut matched). The seed search (`+test=uc1_search`) found a new seed for sector 3 in 164 trials at nine times the settled asperity, but none for sector 11 in 422 trials, and none for sector 3 in 340 trials at eight times. Sectors decode in one or two global iterations or fail, and exactly four is rare. The test needs another hard-sector stimulus. On the revision before the five rules it passed (row above).
- `tb_top.edge_list_short`: two sectors that the test expects to decode at 30 dB leave not converged with most beats wrong (`before_0`, also on the revision before the faster detector turnaround, and `full_list`, whose place on the track moves with the detector timing). Their data and status match the model's replay, so they fail in the model's own chain as well, and the cause was not analysed. With the five front-end rules only `full_list` fails (62 of 64 beats differ).

Targets missed:

- Line coverage of `wp_sched_queue` is 88.9% against 90%. No test flushes while an overrun run is queued, or drops an entry whose front-end report waits. `wp_metrics_count` (88.9%) misses one saturation line, and `wp_ram_sp` counts its elaboration-time shape functions as lines. The verification chapter gives the reason for every uncovered line.
- The cover point `write_underrun` is never hit, because UNDERRUN cannot be raised from the ports.
- `make coverage` is not part of `.ci/run`. It takes about 50 minutes on its own, two tests at a time.
- Mutant row M38 survives. It moves the same-cycle duplicate flag of a codebook bank to the next bank, which differs from the design only in the one cycle in which the duplicate check reports, before the bank's error bit is set. No test places a CLOSE command or a STATUS read in that cycle. It is listed in `dv/known_failures.txt`.
- Sync at the zone table's 20 dB in the model's zone check, which starts every trial from a reset front end: the mark is found in 98.0% of 300 trials on the tanh zone at 0.9 Gb/s, and on every zone the timing holds over the whole codeword in only 47% to 87% of the trials (see the verification chapter). At the top level the same zone files find all 1,000 marks at 20 dB. The requirements give no noise level for this statistic, and 20 dB is kept as the reference.
- The fixed-point loss was not measured under the timing chapter's five new front-end rules or on the regenerated zone files. Its figures above come from the previous rules.
- The fixed-point loss misses 0.3 dB at both points. A split chain (floating-point detector and decoder on the bit-true front end's samples) puts the whole gap in the front end, where the failed sectors are timing slips. With the equalizer taps frozen the gap fell to 0.27 and 0.21 dB on an earlier zone revision, so sign-error LMS in fixed point is the main cause. The failure-rate gap is not resolved within about 1 dB at this sample size.
- The hard sector of use case 1 finishes at about 4.5 sector times (4.58 at full load) against the architecture's estimate of about 3.8. Nothing is cut, because finished followers wait in the decision stores.
- `.ci/run` takes 30.3 minutes on two cores against the aim of half an hour (23.2 minutes on six cores). `make mutants-ci` is the longest step (1,182 s on two cores), because each `tb_sova` row rebuilds the detector engine and each `tb_top` row rebuilds the whole design. Coverage is not part of it (see below).
- The detector pass takes 5,783 cycles against the budget of about 5,700. No window waits for a seam any more, but every window spends about 30 cycles beyond its steps and its flush against the 25 of the budget, and the first round starts its eight windows five cycles apart, which the last engine carries to the end of the pass.

Design weaknesses found by review, proof or probe:

- The last bits of the window before a carried window (one seam in eight of a later pass) are decided from the samples up to the seam only, as at the end of a sector, which costs some detection quality there. Its effect on the error rate was not measured.
- The end mask relies on the branch table's reachability rule of the detector chapter (every state reaches every reachable state in exactly eight steps). Its generator checks it for the rate-6/8 test table, and it holds for any table with every branch enabled, but the core does not check a loaded table against it. A table that breaks it can still give a seam conflict, which the array reports.
- The model self-test runs 40 noisy MTR later passes and a 4 KiB later pass through the end mask and carried windows without a seam conflict, but with the end mask taken out of a copy of the model, 400 such passes gave no conflict either. The need for the mask is therefore shown not by the self-test but by the top-level runs that saw conflicts before it (`metrics_stalls`, `mtr_noisy_25db`) and by the `tb_sova` cases `seam_later_noisy` and `seam_later_mtr`. A search of the model without the end mask found them among four conflicting seeds in 3,000 without the table and two in 3,000 with it, and the design before the mask stopped on `a_seam` in the first of them.
- The zero-phase start is near the best a two-window estimate can do with the 96 usable preamble bits, so at 20 dB its frequency error stays near 0.1% rms at 2.2 Gb/s, where the band-limited preview table does not apply. The loop pulls the rest in after the mark.
- The mark gear is fixed at twice the tracking gain and four times its integral gain, which makes the loop noisy with the recommended gains: in `tb_timing` at 20 dB with EEPR4 (KP_TRK 6, KI_TRK 12), MRK_LEN 4 found the mark with an intact codeword in 997, 998 and 996 of 1,000 trials at 2.2, 1.5 and 0.9 Gb/s against 1,000, 999 and 1,000 without it (`make bench-tb_timing PLUSARGS="+only=sync_2g2_20db,sync_1g5_20db,sync_0g9_20db +mrk_len=4"`). Zones must pick MRK_LEN from sync trials, and the bench runs with MRK_LEN 0.
- The 6-bit ADC cost was measured only at detector BER 1e-3 in the 30-sector pilots of the slower tanh zones, 0.35 dB at 0.9 Gb/s (95% interval 0.18 to 0.56) and 0.20 dB at 1.5 Gb/s (0.04 to 0.39), against 3.0 to 3.8 dB on the previous zone files. The zone at 2.2 Gb/s gives no figure because of its floor.
- The baseline loop measures the DC through the equalizer, so it sees nothing on a target without DC response (EEPR4), where the mean loop (DC_SHIFT) must be used. Its gain depends on the AGC gain and the equalizer's DC gain, so BLC_SHIFT must be chosen per zone, and a shift that is too small makes the loop ring.
- TA_THR counts half ADC steps of the cycle mean and reaches 31.5 steps, above the ADC's range. Detection still looks at one cycle's four samples, so with the saturation level near the top of the ADC range an asperity is flagged only in cycles whose mean it drives past the threshold, and TA_EXT must bridge the cycles between hits. This follows from the rule and was not measured at a full-range zone scale.
- The zone check (`gen_zones --check`) starts every trial from a reset front end unless `--carry` is given, so by default it cannot see state held across read gates. The loss sweep also starts every sector from a reset front end, so the baseline loop's carry-over does not enter its figures.
- The operating points of the tanh zones are the first 2 dB pilot point without a failed sector in the floating-point chain (30 or 60 sectors a point), so they are coarse.
- The floating-point chain's sector failure rate of 1e-2 was measured on 512-byte sectors (28.0 dB), not on the 4 KiB outer zone. On that zone the model fails none of the 24 sectors of `long_use_case_1_op` from 28 down to 25 dB, so the run lowers the SNR until the model fails a sector and runs at 24 dB (2 of 24 failing), below the zone's unmeasured operating point.
- Only the use case 1 runs, `next_sector_4k`, `dc_offset_tanh`, `long_eepr4_seams` and the sync tests on zone files load a zone file. The other top-level tests program the bench's own starting settings, which give exact decoding on noiseless channels but are not tuned.
- The zone generator designs the equalizer on plain bit-rate samples, so at 0.9 and 1.5 Gb/s, where both interpolator paths filter with `hb`, the taps start a little off and the LMS takes up the roll-off above a quarter of the ADC rate.
- With the timing chapter's recommended EEPR4 gains (KP_TRK 6, KI_TRK 12) the noiseless 4 KiB sector of the Lorentzian zone at 2.2 Gb/s does not converge in the model (nor with KP_TRK 5, or KI_TRK 11 to 14). The generator weakens KP_TRK to 7 there, with which both noiseless sectors decode exactly.
- The floating-point front end follows the scaled loop, `hb` band-limiting (in the zero-phase start as well), the baseline wait and the baseline window, but not the 4-step bound, which is a fixed-point limit. It takes the wait as samples from 200 cycles into the gate, the figure the timing chapter gives, and the window around zero, because every sector of the loss sweep starts from a reset front end.
- Noise alone did not give use case 1 a sector that needs exactly four global iterations (sectors decode in one or fail), so its hard sectors carry a mid-sector thermal asperity, six times the settled level in `long_use_case_1` and nine times at full load, with seeds picked by the model. The plan depends on the front end, so a front-end change can move a hard sector off four global iterations, as the baseline loop did to the second hard sector of `long_use_case_1`. The tests then fail on the model's plan before the first gate, and `+test=uc1_search` (with `+uc1_plain` for `long_use_case_1`) finds new seeds.
- With the block code on, write intake runs at one codeword per cycle, so a 64-bit beat takes about 64/m cycles. `wphy_valid`, `wphy_nrz` and `wphy_precomp` come combinationally from the rate FIFO head, and the write-path units have no placed timing.
- UNDERRUN cannot be raised from the ports while the core works as specified, so no test raises it.
- The write path keeps its own copy of the edge list (about 17 kbit) beside the decoder's. Both copies mark the end of the list the same way, but nothing checks that they hold the same entries.
- Engine writes to the sector buffer land two cycles after acceptance. The decoder's read of a sector's LLRs is ordered after them only by the delay between the end of a detector pass and the start of its decode.
- The decoder's APP macros read in every cycle of the reading states, stall cycles included, which costs read power but no cycles. Assertions compare the registered control copies of the decoder's macros, and the other units' copies are not compared.
- A read gate is lost only once more than 4 x 65,535 overruns wait at a full order queue, and overrun packet lengths are exact only while fewer than 256 sectors are outstanding.
- The TBLERR interrupt bit sets one cycle after the duplicate codeword is written, which the specification leaves open.
- The gate-level runs drive random inputs with four draws of the settings, so they do not reach every gate and are no equivalence check. In a copy of the routed `wp_agc` netlist an XOR of the gain arithmetic changed to an XNOR passed 3,000 cycles with one draw of the settings and fails with four.
- MET_LOWREL is compared over several global iterations only on lone sectors, which all ran their full budget. The snapshot rule for packet events cannot be seen from the ports, so those counters are checked over two neighbouring intervals together. The bench's stall count does not cover layers of more than 54 edges or decodes that were cut, flushed or ended by an edge-list error.
- COMMIT does not compare a zone's MB and NB with its edge bank. A list with fewer than MB layers, or with a column at or beyond NB in its first MB layers, ends every decode in its first local iteration, but a zone with a smaller MB or a larger NB than the loaded code is decoded as the code that its first MB layers over NB columns form, and its sectors leave as that code decodes them.
- Progress is not proved. The progress task of `syn/formal/sched.sby` stopped undecided after 25 minutes of PDR, so `make formal` does not run it.
- When the detector array's jobs spread over more than half the sequence space, it orders them by acceptance instead of by age, so the oldest sector can lose its priority for as long as the spread lasts. No test reaches such a spread.
- The one-read one-write RAM check compares the wide register files (over 128 bits) only at the edges of every possible macro column, 46 and 64 bits wide, because the whole word makes the bounded proof take hours.
- The tentative detector's 18-bit pair metrics and 19-bit sums rest on the bound that the equalizer chapter derives from the tap and sample ranges. No bench drives a target or taps at the ends of their ranges.
