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
- 10-tap four-parallel equalizer, LMS-adapted to a five-tap target.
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

which `.ci/run` calls on a clean clone. The other targets are listed below.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/wp_top.f`) |
| `make elab` | Yosys elaboration of the whole design, failing on a latch, loop, undriven or multiply driven net |
| `make test` | Model self-test, `tb_ldpc`, `tb_timing`, `tb_sova` and the CI selection of `tb_top` (`+test=ci`), with one closing count |
| `make mutants-ci` | The deliberate test bugs of the LDPC decoder, SOVA engine and timing recovery rows, each on a copy of the tree |
| `make test-full` | Every bench, with `tb_top` running all directed tests (`+test=all`) |
| `make test-long` | The long top-level runs (`+test=long`) |
| `make mutants` | Every row of the mutant table |
| `make bench-tb_ldpc` (or another bench) | Build and run one bench, with `PLUSARGS` passed to it |
| `make model-selftest` | The reference model's own checks |
| `make accuracy` | Fixed-point loss sweep of the model (about 15 minutes) |
| `make acs-slice` | Synthesis and timing of one 16-state ACS slice |
| `make synth` | Unit synthesis and slow-corner timing |
| `make formal` | SymbiYosys proofs of the scheduler |

The detector engine is verilated once into a library that its eight instances
share, because Verilator otherwise emits the engine's code once per instance.

## Measured results

Targets are those of the requirements and the architecture budgets. A figure
that was not measured on this revision says so.

| Item | Measured | Target or budget | Make target |
| --- | --- | --- | --- |
| `.ci/run` on a clean clone, 8 cores | 55 minutes: `make test` 40 minutes, `make mutants-ci` 7 minutes, lint and elaboration the rest | about 10 minutes | `.ci/run` |
| ACS slice worst path at the slow corner | 1,143 ps (slack +491 ps), earlier revision | 1,667 ps | `make acs-slice` |
| LDPC local iteration, 4 KiB code | 285 cycles, 0.5 stall cycles per layer | | `make bench-tb_ldpc` |
| LDPC local iteration, 512-byte code | 76 cycles, 7.8 stall cycles per layer | | `make bench-tb_ldpc` |
| LDPC local iteration, badly ordered 4 KiB code | 634 cycles, 44.1 stall cycles per layer | decodes correctly | `make bench-tb_ldpc` |
| LDPC global iteration, 4 KiB, five local iterations | 1,960 cycles | about 2,600 | `make bench-tb_ldpc` |
| Detector pass, 4 KiB | 5,958 cycles | about 5,700 | `make bench-tb_sova` |
| Sync mark at first opportunity, Lorentzian 2.5 with EEPR4, 26 dB, random phase, +-0.3% | 1,000 of 1,000 at 0.9, 1.5 and 2.2 Gb/s | 99% | `make bench-tb_timing` |
| Sync mark at first opportunity at the top level, 2.2 Gb/s | 40 of 40 trials, tanh channel at density 1.5, noiseless, random phase | 99% | `make test` (`tb_top` `sync_statistic`) |
| Fixed-point loss at detector BER 1e-3 | 0.05 dB, earlier revision | 0.3 dB | `make accuracy` |
| Fixed-point loss at sector failure rate 1e-2 | -0.11 dB, earlier revision | 0.3 dB | `make accuracy` |
| BER cost of path memory 24 against 64 (300 MTR sectors) | 4.1% (95% interval upper bound 6.1%) | 5% | `make model-selftest` |
| Units meeting 1,667 ps at the slow corner | 13 of 16 (`wp_det`, `wp_sbuf` and `wp_ldpc_dec` fail) | all | `make synth` |
| Core size, eight engines counted | 3,066,757 cells (engines 59%), units at mixed revisions | | `make synth` |
| Scheduler proofs, all eight tasks pass in 7 minutes | queue and hold rules unbounded, order, slot, work and store bounded at depth 28, 20, 32 and 26, all eight covers reached | | `make formal` |
| Gate after a flush of a full queue, mixed sizes | proved to depth 24 | | `make formal` (task `fullgate`) |
| Mutants killed | 19 of the 23 rows caught by `tb_ldpc`, `tb_sova` and `tb_timing`; the 7 rows caught by `tb_top` not run | 30 rows, at most two waived | `make mutants-ci` |

The fixed-point loss sweep uses known bit instants, a fixed gain and frozen
equalizer taps on 512-byte sectors, so it does not include the loss of timing
recovery, AGC and LMS. The synthesis figures are per unit, before placement,
with the revision of each unit given in `doc/implementation.rst`.

## Known issues

Each line gives the issue and its reason. Tests that fail are also listed in
`dv/known_failures.txt`, so that `make test` and `make mutants-ci` report them
without failing.

Features not yet complete:

- Place and route (`make pnr`), gate-level simulation from X and coverage are not built.
- The channel-quality metrics are specified and readable over APB, but no test checks any of them against the model.
- The LDPC encoder's time for a 4 KiB sector is not measured by any make target (the budget is under about 5,000 cycles).

Failing tests:

- `tb_timing.lock_noisy`: 15 of 24 noisy trials on the tanh channel at 26 dB settle within the limit. The tracking gains do not pull in the remaining frequency error of the zero-phase start.
- `tb_timing.lms_drift`: with LMS on (EQ_MU 4) the equalizer and the timing loop drift together on a noiseless 4 KiB sector at 2.2 Gb/s, the error growing from 2.6 to 5.3 rms and the phase by 0.5 bit. Freezing the taps holds the error at 2.9 rms, so the adaptation is what drifts.
- `tb_top.write_flush_mid_packet` and `tb_top.write_fault_early`: after a flush or an EARLY write fault in mid-packet, the write path takes the rest of the interrupted packet as a new, SHORT sector instead of discarding it up to its TLAST, so the next written sector is shifted (R-2 not met).
- `tb_top.write_back_to_back`: the test reloads edge bank 0 while the active zone names it, so OPEN is refused as specified and the 4 KiB sectors run on the 512-byte code. The test must load the other bank.
- `tb_top.overrun_sizes`: a 4 KiB overrun packet leaves before the front-end model has finished its sector, and the run records no 512-byte overrun, so the check for overruns of both sizes fails. Not yet traced to the test or the design.
- Mutant survivors M04, M07, M14 and M26 of the table in `dv/mutants/mutants.tsv`, which lists deliberate test bugs. Each is listed as `mutants.Mxx` in `dv/known_failures.txt` with its reason, and none has yet a new test or an equivalence proof.

Tests not yet run on this revision:

- The long selection (`make test-long`): 4 KiB sectors at 0.9 and 1.5 Gb/s, EEPR4 on the Lorentzian channel, use case 1 and the 1,000-trial sync statistic. The DR-9 finish time and the detector and decoder utilization are therefore not measured.
- The seven mutant rows caught by `tb_top` (`make mutants`).
- `make accuracy`, `make acs-slice` and, for the units changed since, `make synth`.
- The tests of `+test=all` outside the CI set and the write-path tests were run once on this revision from one `tb_top` build, in groups of up to four tests per run: 27 of 31 pass, with the four failures listed above. `write_full_rate` and `write_fault_drop` pass on their own but fail when they follow `write_back_to_back` in one run, because the LDPC decoder's stall assertion (`a_stall_bound`) keeps firing across the hard reset that starts each test. Whether reset leaves decoder or checker state behind has not been traced.

Targets missed:

- With the committed zone files at 20 dB, the C reference finds the sync mark at its first opportunity in 58.7% to 99.1% of 1,000 trials per zone (tanh 0.9 Gb/s 58.7%, tanh 1.5 Gb/s 74.6%, tanh 2.2 Gb/s 83.1%, Lorentzian 0.9, 1.5 and 2.2 Gb/s 91.8%, 97.3% and 99.1%), against the 99% required. The misses are a missed primary mark or a one-bit slip just after the mark at that noise level (`gen_zones --check`). The 1,000-trial top-level statistic (`long_sync_statistic`) has not been run.
- CI takes 55 minutes on 8 cores against its ten-minute aim (measured while other simulations shared the machine for part of the run). Most of it is one generated file of `tb_top`: Verilator turns the bench's test tasks into one coroutine of about 77,000 lines, which GCC compiles in about 30 minutes at -O2 and in 1.5 minutes at -O0. Yosys elaboration of the whole design takes several minutes more.
- `wp_det` misses 1,667 ps by 499.8 ps (register to register -103.8 ps) on the window dispatch path, `wp_sbuf` by 233.3 ps and `wp_ldpc_dec` by 4,071.8 ps, the last two mostly on unbuffered nets into macro pins, which ABC sizes without the macro pin loads (`make synth`). The dispatch path has since been restructured in the RTL and the final-pass queue of `wp_ldpc_dec` moved into flops, but neither has been synthesized again.
- `wp_sova` holds an 8,320-bit array in its path memory in the synthesized revision, above the flow's 4,096-bit limit for arrays outside the RAM wrappers. The RTL now keeps each reliability in its own register, which has not been synthesized again.
- The detector pass takes 5,958 cycles against the budget of about 5,700. The last window of the first round waits for the seam of the next round's first window, and that lag of about 180 cycles carries to the end of the pass.
- The path-memory target is met on the point estimate only (4.1%, 95% upper bound 6.1%, `make model-selftest`).
- `wp_sched.v` has about 690 lines of logic, above the 600-line guide for one file.

Design weaknesses found by review, proof or probe:

- The equalizer's decision feedback is not trained on the known preamble. With PR(12321) its tentative decisions can lock onto 0101 during the preamble, which feeds the timing loop, AGC and LMS there.
- The 6-bit TA_THR field reaches only about 15.75 ADC steps, while ordinary long runs at an ADC scale of 16 reach about 16, so no threshold separates an asperity from data at that scale. The asperity tests run at ADC scale 12.
- With the block code on, write intake runs at one codeword per cycle, so a 64-bit beat takes about 64/m cycles. `wphy_valid`, `wphy_nrz` and `wphy_precomp` come combinationally from the rate FIFO head, and the write-path units have no placed timing.
- The write path keeps its own copy of the edge list (about 17 kbit) beside the decoder's.
- A read gate is lost only once more than 4 x 65,535 overruns wait at a full order queue, and overrun packet lengths are exact only while fewer than 256 sectors are outstanding.
- The TBLERR interrupt bit now sets one cycle after the duplicate codeword is written, which the specification leaves open.
- The release rate (DR-12) is measured in no committed test.
- The unbounded forms of the order, slot, store and work proofs and the progress proof did not finish, so those properties hold only to the stated depths.
